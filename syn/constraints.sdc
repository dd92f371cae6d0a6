# ============================================================================
# constraints.sdc : clock and port timing of the LLC and its slice
# ============================================================================

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# standard cell libraries.

# ============================================================================
# Clock
# ============================================================================

set clock_period 2600

create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk_i]
set_clock_uncertainty -hold  20 [get_clocks clk_i]
set_clock_transition 20 [get_clocks clk_i]

# ============================================================================
# Ports
# ============================================================================

# Every port is launched or captured by a register of a neighbouring unit on
# the same clock tree. A flop of this unit stands in for it: port delays
# count from the clock's arrival at its clock pin, which follows the tree at
# each corner and is the ideal clock before the tree is built. The macros are
# left out because the tree clocks them early for their own insertion delay.
# The skew between that flop and the others (about 70 ps at WC in tsp_mshr)
# is left to repair.
set neighbour_clock_pin [lindex [get_pins -filter "lib_pin_name == CLK" \
  [all_registers -edge_triggered -clock_pins]] 0]
if {$neighbour_clock_pin eq ""} {
  error "constraints.sdc: no register to time the ports from"
}

# The neighbour's logic takes up to 30% of the period on either side of a
# port. The fastest input is a register's clock-to-output at the fast corner
# (about 38 ps for DFFASRHQNx1) over a short wire, and the fastest output
# path is a short wire into a register, whose delay is taken to equal that
# register's hold time.
set input_delay_max  [expr {0.30 * $clock_period}]
set input_delay_min  30
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_i -reference_pin $neighbour_clock_pin -max $input_delay_max  $data_inputs
set_input_delay  -clock clk_i -reference_pin $neighbour_clock_pin -min $input_delay_min  $data_inputs
set_output_delay -clock clk_i -reference_pin $neighbour_clock_pin -max $output_delay_max [all_outputs]
set_output_delay -clock clk_i -reference_pin $neighbour_clock_pin -min $output_delay_min [all_outputs]

# drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ============================================================================
# Reset
# ============================================================================

# rst_ni is asynchronous and has no buffer tree before placement, so recovery
# and removal at the asynchronous pins of the registers are left out here.
# The layout times them from clock tree synthesis on, after the flow has
# buffered the reset net (syn/reset_timing.tcl). The reset port keeps its
# input delays, and any data pin that it reaches is timed as usual.
set_false_path -to [all_registers -async_pins]
