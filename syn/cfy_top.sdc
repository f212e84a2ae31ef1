# ============================================================================
# cfy_top.sdc : 450 MHz clock and port delays
# ============================================================================

# ----------------------------------------------------------------------------
# Clock (ASAP7 libraries are in ps)
# ----------------------------------------------------------------------------

set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk_i]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# The neighbouring blocks are assumed to use 30% of the cycle on their side of
# every port. An input's minimum delay is one register clock-to-q, the
# fastest launch a neighbour can make. An output's minimum delay is minus the
# hold time of the capturing register (DFFHQNx1, BC, rounded up), so the hold
# check at an output port can fail.
set io_max    [expr {0.30 * $clk_period}]
set io_min_in 40
set io_hold   25

# Port delays count from the clock at one of our own registers. The
# neighbours hang on the same clock tree, so once the tree is built their
# launch and capture move with its insertion delay. Counted from the clock
# port instead, every input path of a unit laid out alone fails hold by the
# whole insertion delay. Before the tree is built the two are the same.
set io_ref [lindex [all_registers -clock_pins] 0]

set_input_delay  -max $io_max -clock clk -reference_pin $io_ref [all_inputs -no_clocks]
set_input_delay  -min $io_min_in -clock clk -reference_pin $io_ref [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk -reference_pin $io_ref [all_outputs]
set_output_delay -min [expr {-$io_hold}] -clock clk -reference_pin $io_ref [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# At the top, rst_ni is asynchronous and reaches only the reset synchronizer.
# A unit laid out alone gets the synchronized reset on rst_ni, which is timed
# like any other input, so recovery, removal and reset-to-data paths are
# checked there.
if {[current_design] eq "cfy_top"} {
  set_false_path -from [get_ports rst_ni]
}
