// cfy_regs unit testbench build, paths from the repository root
+incdir+rtl/include
rtl/pkg/cfy_pkg.sv
rtl/pkg/cfy_regs_pkg.sv
rtl/shell/cfy_regs.sv
