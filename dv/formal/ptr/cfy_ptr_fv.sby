# ============================================================================
# cfy_ptr_fv.sby : slot table and read pointer proof, L = 4, three levels
# ============================================================================

[options]
mode prove

[engines]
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
