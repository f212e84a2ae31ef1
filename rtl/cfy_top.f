// Comfrey-SCL shipped build: the whole design, top module cfy_top.
// Paths are relative to the repository root. Order matters (packages first).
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
rtl/core/cfy_mpu.sv
rtl/core/cfy_lmem.sv
rtl/core/cfy_mask.sv
rtl/core/cfy_lpn.sv
rtl/core/cfy_ptr.sv
rtl/core/cfy_path.sv
rtl/core/cfy_crc.sv
rtl/core/cfy_seq.sv
rtl/core/cfy_core.sv
rtl/shell/cfy_regs.sv
rtl/shell/cfy_jobq.sv
rtl/shell/cfy_axi_rd.sv
rtl/shell/cfy_axi_wr.sv
rtl/shell/cfy_llrin.sv
rtl/shell/cfy_pcms.sv
rtl/shell/cfy_enc.sv
rtl/shell/cfy_top.sv
