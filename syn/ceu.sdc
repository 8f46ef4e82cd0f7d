# Canterbury-EU timing constraints
# Time unit is the library's: picoseconds for ASAP7.

set clock_period 3000
set input_max [expr {0.30 * $clock_period}]
set input_min 50
set output_max [expr {0.30 * $clock_period}]
set output_min 50

# Core clock, 333 MHz
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 100 [get_clocks clk]

# Hold compares one edge, so jitter does not apply; 20 ps covers skew error
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port delays, separate minimum and maximum
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Loads and drives at the boundary
set_load 2 [all_outputs]
