// Common cells only (unit benches, lint-common, elab-common).
// Paths are relative to the repository root.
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
