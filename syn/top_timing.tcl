# ============================================================================
# top_timing.tcl : timing of the assembled cfy_top before placement
# ============================================================================

# Libraries and netlist
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design cfy_top
read_sdc $::env(SDC_FILE)

# Reset pins and paths from the reset synchronizer are not timed, as in the
# unit runs, because the reset net is not buffered before placement.
set sta_recovery_removal_checks_enabled 0
set reset_sync [get_cells -quiet *rst_sync.sync_q*]
if {[llength $reset_sync] > 0} {
  set_false_path -from $reset_sync
}

# Path groups
set units {}
set own {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend units $cell
  } else {
    lappend own $cell
  }
}

# A module missing from the netlist would be timed as an empty black box
foreach cell $own {
  if {[get_property $cell liberty_cell] in {"" NULL}} {
    puts "Error: [get_full_name $cell] has no module or liberty cell [get_property $cell ref_name]"
    exit 1
  }
}

foreach unit $units {
  set name [get_full_name $unit]
  set leaves($name) [get_cells $name/*]
  group_path -name $name -to $leaves($name)
}
group_path -name cfy_top -to [concat $own [all_outputs]]

# Header
set rpt $::env(REPORTS_DIR)/cfy_timing.rpt
set fh [open $rpt w]
puts $fh "design cfy_top"
set netlist [open $::env(RESULTS_DIR)/1_2_yosys.v]
gets $netlist stamp
close $netlist
puts $fh "stamp [string trimleft $stamp {/ }]"
foreach unit $units {
  puts $fh "instance [get_full_name $unit] [get_property $unit ref_name]"
}

# Corners
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts $fh "corner $corner"
  puts $fh "worst setup [sta::format_time [sta::worst_slack_scene $scene max] 1]"
  puts $fh "worst hold [sta::format_time [sta::worst_slack_scene $scene min] 1]"
  puts $fh "tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene max] 1]"
  close $fh
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count $::env(CFY_PATHS) \
      -endpoint_path_count 1 -no_line_splits -digits 1 >> $rpt
  }
  set fh [open $rpt a]
}

# Paths from each unit into the others, one per end group
foreach {corner delay} {WC max BC min} {
  foreach unit $units {
    set name [get_full_name $unit]
    puts $fh "cross $corner $delay $name"
    close $fh
    report_checks -path_delay $delay -scenes $corner -from $leaves($name) -group_path_count 1 \
      -endpoint_path_count 1 -no_line_splits -digits 1 >> $rpt
    set fh [open $rpt a]
  }
}
puts $fh "end"
close $fh
