// cfy_jobq unit testbench build, paths from the repository root
+incdir+rtl/include
rtl/pkg/cfy_pkg.sv
rtl/pkg/cfy_regs_pkg.sv
rtl/common/cfy_fifo.sv
rtl/common/cfy_skid.sv
rtl/common/cfy_rr_arb.sv
rtl/common/cfy_ram_1r1w.sv
rtl/shell/cfy_axi_rd.sv
rtl/shell/cfy_axi_wr.sv
rtl/shell/cfy_jobq_desc.sv
rtl/shell/cfy_jobq_tcache.sv
rtl/shell/cfy_jobq_fload.sv
rtl/shell/cfy_jobq_tab.sv
rtl/shell/cfy_jobq_res.sv
rtl/shell/cfy_jobq_done.sv
rtl/shell/cfy_jobq_enc.sv
rtl/shell/cfy_jobq_comb.sv
rtl/shell/cfy_jobq.sv
+incdir+dv/formal
dv/formal/jobq/cfy_jobq_done_chk.sv
dv/formal/jobq/cfy_jobq_res_chk.sv
dv/formal/jobq/cfy_jobq_done_bind.sv
dv/formal/jobq/cfy_jobq_res_bind.sv
dv/unit/jobq/tb_jobq_top.sv
