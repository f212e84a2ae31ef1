#!/usr/bin/env bash
# ============================================================================
# psum_xbit_equiv.sh : prove mutant m28 of cfy_psum equivalent
# ============================================================================

set -euo pipefail
cd "$(dirname "${BASH_SOURCE[0]}")/../../.."

# The harness copies the lines of cfy_psum, so first check they still match.
grep -qF "2'd1: x_bits[s] = {2'b00, upd_hyp_i[s][1], ^upd_hyp_i[s][1:0]};" rtl/core/cfy_psum.sv
grep -qF "(cfg_i.m_log2 == 2'd1) ? x_bits[s][b%2] : x_bits[s][b%4];" rtl/core/cfy_psum.sv

yosys -q -p "read_slang dv/mutants/tests/cfy_psum_xbit_equiv.sv --top cfy_psum_xbit_equiv; \
  proc; opt; sat -prove x_bit_o x_bit_mutant_o -verify"
echo "PASS psum_xbit_equiv"
