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
# every port. The minimum delays stand for one register clock-to-q, so hold is
# checked against a fast but real launch or capture.
set io_max [expr {0.30 * $clk_period}]
set io_min 40

# Port delays count from the clock at one of our own registers. The
# neighbours hang on the same clock tree, so once the tree is built their
# launch and capture move with its insertion delay. Counted from the clock
# port instead, every input path of a unit laid out alone fails hold by the
# whole insertion delay. Before the tree is built the two are the same.
set io_ref [lindex [all_registers -clock_pins] 0]

set_input_delay  -max $io_max -clock clk -reference_pin $io_ref [all_inputs -no_clocks]
set_input_delay  -min $io_min -clock clk -reference_pin $io_ref [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk -reference_pin $io_ref [all_outputs]
set_output_delay -min $io_min -clock clk -reference_pin $io_ref [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# rst_ni is asynchronous and only reaches the reset synchronizer.
set_false_path -from [get_ports rst_ni]
