// Comfrey-SCL shipped build: the whole design, top module cfy_top.
// Paths are relative to the repository root. Packages come first.
+incdir+rtl/include
rtl/pkg/cfy_pkg.sv
rtl/pkg/cfy_regs_pkg.sv
rtl/common/cfy_rst_sync.sv
rtl/common/cfy_fifo.sv
rtl/common/cfy_skid.sv
rtl/common/cfy_rr_arb.sv
rtl/common/cfy_ram_1p.sv
rtl/common/cfy_ram_1r1w.sv
rtl/common/cfy_lane_ram.sv
rtl/core/cfy_pu.sv
rtl/core/cfy_mpu.sv
rtl/core/cfy_l1_store.sv
rtl/core/cfy_lmem.sv
rtl/core/cfy_mask.sv
rtl/core/cfy_cmp_swap.sv
rtl/core/cfy_lpn_rank.sv
rtl/core/cfy_lpn_merge.sv
rtl/core/cfy_lpn_norm.sv
rtl/core/cfy_lpn.sv
rtl/core/cfy_ptr.sv
rtl/core/cfy_psum.sv
rtl/core/cfy_trace.sv
rtl/core/cfy_path.sv
rtl/core/cfy_crc.sv
rtl/core/cfy_node_sum.sv
rtl/core/cfy_node_search.sv
rtl/core/cfy_node_stage.sv
rtl/core/cfy_node.sv
rtl/core/cfy_seq_sched.sv
rtl/core/cfy_seq.sv
rtl/shell/cfy_regs.sv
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
rtl/shell/cfy_llrin_bank.sv
rtl/shell/cfy_llrin_route.sv
rtl/shell/cfy_llrin_comb.sv
rtl/shell/cfy_llrin_frame.sv
rtl/shell/cfy_llrin.sv
rtl/shell/cfy_pcms.sv
rtl/shell/cfy_enc_transform.sv
rtl/shell/cfy_enc_match.sv
rtl/shell/cfy_enc.sv
rtl/shell/cfy_top.sv
