# ============================================================================
# unit_ports.tcl : unit interfaces as cfy_top instantiates them
# ============================================================================

# Sourced by the flow after elaboration of the black-boxed top. The ports of
# every unit netlist are later checked against this file.
select {*}[lmap unit $::env(SYNTH_BLACKBOXES) { string cat "=" $unit }]
write_verilog -blackboxes -selected -noattr $::env(RESULTS_DIR)/cfy_unit_ports.v
select -clear
