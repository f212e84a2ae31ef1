# ============================================================================
# cfy_ptr_fv.sby : slot table and read pointer proof, L = 4, three levels
# ============================================================================

# k-induction of length 3 proves it in seconds with the lemmas of the
# harness. abc pdr runs beside it and does not need them, so a change of
# cfy_ptr that leaves the lemmas too weak for induction still ends in a
# proof, only later.

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla
abc pdr

[script]
read_slang -I include --top cfy_ptr_fv cfy_pkg.sv cfy_ptr.sv cfy_ptr_chk.sv cfy_ptr_fv.sv
prep -top cfy_ptr_fv

[files]
include/cfy_assert.svh ../../../rtl/include/cfy_assert.svh
cfy_pkg.sv ../../../rtl/pkg/cfy_pkg.sv
cfy_ptr.sv ../../../rtl/core/cfy_ptr.sv
include/cfy_fv.svh ../cfy_fv.svh
cfy_ptr_chk.sv cfy_ptr_chk.sv
cfy_ptr_fv.sv cfy_ptr_fv.sv
