#!/usr/bin/env bash
# ============================================================================
# ram_side.sh : RAM wrapper bench with the ASAP7 macro models
# ============================================================================

# usage: dv/unit/common/ram_side.sh flops|macros NAME TOP TB.cpp [-GP=V...] [verilator args]
# The wrapper is built with CFY_ASAP7_MACROS, and the build must have taken
# the named side of the flop limit before the bench runs.

set -euo pipefail

if [[ $# -lt 4 || ( $1 != flops && $1 != macros ) ]]; then
  echo "usage: dv/unit/common/ram_side.sh flops|macros NAME TOP TB.cpp [-GP=V...] [verilator args]" >&2
  exit 2
fi
side=$1 name=$2
shift 2

cd "$(dirname "${BASH_SOURCE[0]}")/../../.."

models=build/gate/asap7_macro_models.v
mkdir -p build/gate
(
  flock 9
  make -s "$models"
) 9>build/gate/asap7_macro_models.lock

CFY_BUILD_ONLY=1 dv/verilate.sh "$name" rtl/common.f "$@" +define+CFY_ASAP7_MACROS dv/unit/common/macro_models.vlt "$models"

# Side taken
if ! grep -q "__DOT__g_${side}__DOT__" build/"$name"/Vdut*.h; then
  echo "ram_side: FAIL $name did not build the $side side" >&2
  exit 1
fi
echo "ram_side: $name built the $side side"

exec dv/verilate.sh "$name" rtl/common.f "$@" +define+CFY_ASAP7_MACROS dv/unit/common/macro_models.vlt "$models"
