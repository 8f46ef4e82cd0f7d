# Canterbury-EU timing constraints
# Time unit is the library's: picoseconds for ASAP7.

set clock_period 3000

# Core clock, 333 MHz
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 100 [get_clocks clk]

# Hold compares one edge, so jitter does not apply; 20 ps covers skew error
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
# Units are laid out one by one and every unit takes these same budgets, so a
# path between two units is timed only by them. Every output port and the
# input port it drives share one period: the sender's maximum output delay
# plus the receiver's maximum input delay is exactly the period.
# For hold, the receiver assumes no earlier arrival than the sender
# guarantees: the sender holds its data 50 ps past the edge (minimum output
# delay of -50 ps), and the receiver takes 50 ps as the earliest arrival.
# A path through a unit from input to output has no budget left and fails,
# so such a path must be registered in the RTL.
set input_max [expr {0.50 * $clock_period}]
set output_max [expr {$clock_period - $input_max}]
set input_min 50
set output_min [expr {-$input_min}]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Loads and drives at the boundary
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
