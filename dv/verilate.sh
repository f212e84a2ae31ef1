#!/usr/bin/env bash
# ============================================================================
# verilate.sh : build and run one Verilator unit bench
# ============================================================================

set -euo pipefail

if [[ $# -lt 4 ]]; then
  echo "usage: dv/verilate.sh NAME FILELIST TOP TB.cpp... [-GP=V...] [verilator args] [-- sim args]" >&2
  exit 2
fi
name=$1 filelist=$2 top=$3
shift 3

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
cd "$root"

# Each -GP=V is also seen by the C++ as P_P
vargs=() sim_args=() cflags=()
while [[ $# -gt 0 ]]; do
  case $1 in
    --) shift; sim_args=("$@"); break ;;
    -G*=*)
      vargs+=("$1")
      kv=${1#-G}
      cflags+=(-CFLAGS "-DP_${kv%%=*}=${kv#*=}")
      ;;
    *.cpp)
      vargs+=("$1")
      cflags+=(-CFLAGS "-I$root/$(dirname "$1")")
      ;;
    *) vargs+=("$1") ;;
  esac
  shift
done

obj=build/$name
mkdir -p "$obj"

# Serialise builds of one NAME (several tests may share a build); runs are parallel.
(
  flock 9
  verilator --cc --exe --build -j 2 --assert -Wall --quiet \
    --x-initial unique --x-assign unique -O2 \
    +define+CFY_ASSERT_ON \
    --top-module "$top" --prefix Vdut -Mdir "$obj" -o "V$name" \
    "${cflags[@]}" \
    syn/lint_waivers.vlt syn/lint_waivers_alone.vlt -f "$filelist" "${vargs[@]}"
) 9>"$obj.lock"

[[ ${CFY_BUILD_ONLY:-0} == 1 ]] && exit 0

# Random initial state, seeded from the name and arguments unless CFY_SEED is set
seed=${CFY_SEED:-$(( $(printf '%s' "$name ${sim_args[*]}" | cksum | cut -d' ' -f1) % 2147483646 + 1 ))}
echo "SEED=$seed ($name; rerun with CFY_SEED=$seed)"
exec "$obj/V$name" +verilator+rand+reset+2 "+verilator+seed+$seed" "+seed=$seed" "${sim_args[@]}"
