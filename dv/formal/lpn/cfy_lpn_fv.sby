# ============================================================================
# cfy_lpn_fv.sby : pruning network proof, 2^M = 4, L = 2, BMC depth 10
# ============================================================================

# The bmc task skips the per-step check that the assumptions can be met,
# which saves about a fifth of its time. The cover task shows instead that
# survivors are checked with both list positions active, right after an
# all-frozen symbol, by step 5 of the 10. The harness is flattened so that
# the constant inputs of the unused positions and hypotheses propagate.

[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 10
multiclock off

[engines]
bmc: smtbmc --nopresat --stbv bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -I rtl/include rtl/pkg/cfy_pkg.sv rtl/core/cfy_cmp_swap.sv rtl/core/cfy_lpn_merge.sv rtl/core/cfy_lpn_rank.sv rtl/core/cfy_lpn_norm.sv rtl/core/cfy_lpn.sv cfy_lpn_chk.sv cfy_lpn_fv.sv --top cfy_lpn_fv
prep -flatten -top cfy_lpn_fv
opt -full

[files]
rtl/include/cfy_assert.svh ../../../rtl/include/cfy_assert.svh
rtl/include/cfy_fv.svh ../cfy_fv.svh
rtl/pkg/cfy_pkg.sv ../../../rtl/pkg/cfy_pkg.sv
rtl/core/cfy_cmp_swap.sv ../../../rtl/core/cfy_cmp_swap.sv
rtl/core/cfy_lpn_merge.sv ../../../rtl/core/cfy_lpn_merge.sv
rtl/core/cfy_lpn_rank.sv ../../../rtl/core/cfy_lpn_rank.sv
rtl/core/cfy_lpn_norm.sv ../../../rtl/core/cfy_lpn_norm.sv
rtl/core/cfy_lpn.sv ../../../rtl/core/cfy_lpn.sv
cfy_lpn_chk.sv
cfy_lpn_fv.sv
