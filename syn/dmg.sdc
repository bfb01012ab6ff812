# =============================================================================
# dmg.sdc : clock and port timing of the codec tops
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period [expr {1000.0 / 96.0}]

create_clock -name clk -period $clock_period [get_ports clk]

# Jitter and the skew of a clock tree that is not built yet
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold  0.10 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# The neighbours are registered and take 30 % of the period on either side.
set input_delay_max  [expr {0.30 * $clock_period}]
set input_delay_min  [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min 0.0

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock clk -max $input_delay_max  $data_inputs
set_input_delay  -clock clk -min $input_delay_min  $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.010 [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# rst_n takes the input delays above, so every path from it is timed. That
# covers recovery and removal at the registers and the reset term of
# s_info_tready. A step that runs before the reset tree is buffered cuts
# these paths in its own script.
