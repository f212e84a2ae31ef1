+incdir+rtl/include
rtl/pkg/cfy_pkg.sv
rtl/core/cfy_node_sum.sv
rtl/core/cfy_node_search.sv
rtl/core/cfy_node_stage.sv
rtl/core/cfy_node.sv
dv/unit/node/tb_node_top.sv
