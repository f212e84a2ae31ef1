+incdir+rtl/include
rtl/pkg/cfy_pkg.sv
rtl/common/cfy_fifo.sv
rtl/common/cfy_skid.sv
rtl/common/cfy_lane_ram.sv
rtl/shell/cfy_llrin_bank.sv
rtl/shell/cfy_llrin_route.sv
rtl/shell/cfy_llrin_comb.sv
rtl/shell/cfy_llrin_frame.sv
rtl/shell/cfy_llrin.sv
rtl/shell/cfy_pcms.sv
dv/unit/llrin/tb_llrin_top.sv
