# ============================================================================
# cfy_jobq_res_fv.sby : result write-back order proof, two-entry queues
# ============================================================================

# The request task is unbounded. The order and summary tasks are bounded,
# because abc pdr does not converge on them within a few minutes, and depth
# 12 reaches a summary with a failed write at step 8 in the cover task.
# bitwuzla is faster than abc bmc3 on the summary task and slower on the
# order task.

[tasks]
request
order
summary
cover

[options]
request: mode prove
order: mode bmc
order: depth 12
summary: mode bmc
summary: depth 12
cover: mode cover
cover: depth 12

[engines]
request: abc pdr
order: abc bmc3
summary: smtbmc bitwuzla
cover: smtbmc yices

[script]
request: read_slang -G ORDER=0 -G SUMMARY=0 -I include --top cfy_jobq_res_fv cfy_pkg.sv cfy_fifo.sv cfy_jobq_res.sv cfy_jobq_fv_wr.sv cfy_jobq_res_fv.sv
order: read_slang -G REQUEST=0 -G SUMMARY=0 -I include --top cfy_jobq_res_fv cfy_pkg.sv cfy_fifo.sv cfy_jobq_res.sv cfy_jobq_fv_wr.sv cfy_jobq_res_fv.sv
summary: read_slang -G REQUEST=0 -G ORDER=0 -I include --top cfy_jobq_res_fv cfy_pkg.sv cfy_fifo.sv cfy_jobq_res.sv cfy_jobq_fv_wr.sv cfy_jobq_res_fv.sv
cover: read_slang -I include --top cfy_jobq_res_fv cfy_pkg.sv cfy_fifo.sv cfy_jobq_res.sv cfy_jobq_fv_wr.sv cfy_jobq_res_fv.sv
prep -flatten -top cfy_jobq_res_fv

[files]
include/cfy_assert.svh ../../../rtl/include/cfy_assert.svh
include/cfy_fv.svh ../cfy_fv.svh
cfy_pkg.sv ../../../rtl/pkg/cfy_pkg.sv
cfy_fifo.sv ../../../rtl/common/cfy_fifo.sv
cfy_jobq_res.sv ../../../rtl/shell/cfy_jobq_res.sv
cfy_jobq_fv_wr.sv cfy_jobq_fv_wr.sv
cfy_jobq_res_fv.sv cfy_jobq_res_fv.sv
