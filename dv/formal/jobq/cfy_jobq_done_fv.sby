# ============================================================================
# cfy_jobq_done_fv.sby : job completion order proof, four-slot ring
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I include --top cfy_jobq_done_fv cfy_pkg.sv cfy_fifo.sv cfy_rr_arb.sv cfy_jobq_done.sv cfy_jobq_fv_wr.sv cfy_jobq_done_fv.sv
prep -top cfy_jobq_done_fv

[files]
include/cfy_assert.svh ../../../rtl/include/cfy_assert.svh
include/cfy_fv.svh ../cfy_fv.svh
cfy_pkg.sv ../../../rtl/pkg/cfy_pkg.sv
cfy_fifo.sv ../../../rtl/common/cfy_fifo.sv
cfy_rr_arb.sv ../../../rtl/common/cfy_rr_arb.sv
cfy_jobq_done.sv ../../../rtl/shell/cfy_jobq_done.sv
cfy_jobq_fv_wr.sv cfy_jobq_fv_wr.sv
cfy_jobq_done_fv.sv cfy_jobq_done_fv.sv
