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

# The neighbours of the block launch and capture on clk_i in registers close
# to the boundary, so each side of a port path gets 30% of the period late
# and a short hold window early.
set input_delay_max  [expr {0.30 * $clock_period}]
set input_delay_min  50
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk_i -max $input_delay_max  $data_inputs
set_input_delay  -clock clk_i -min $input_delay_min  $data_inputs
set_output_delay -clock clk_i -max $output_delay_max [all_outputs]
set_output_delay -clock clk_i -min $output_delay_min [all_outputs]

# drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# ============================================================================
# Reset
# ============================================================================

# rst_ni is asynchronous and has no buffer tree before placement, so recovery
# and removal at the asynchronous pins of the registers are not timed here.
# The reset port keeps its input delays, and any data pin that it reaches is
# timed as usual.
set_false_path -to [all_registers -async_pins]
