# CLOCK
# ASAP7 libraries work in picoseconds.
set clock_period 2500
create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks i_clk]

# PORT DELAYS
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.2 * $clock_period}] -clock i_clk $data_inputs
set_input_delay -min [expr {0.02 * $clock_period}] -clock i_clk $data_inputs
set_output_delay -max [expr {0.2 * $clock_period}] -clock i_clk [all_outputs]
set_output_delay -min [expr {0.02 * $clock_period}] -clock i_clk [all_outputs]

# RESET BEFORE PLACEMENT
# The reset net gets its buffer tree during placement. Until then it is one
# net with thousands of loads, so synthesis leaves it untimed when
# UNBUFFERED_RESET is set in the environment.
if {[info exists ::env(UNBUFFERED_RESET)]} {
  set_false_path -from [get_ports i_rst_n]
}
