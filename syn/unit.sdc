# Timing constraints of a one-clock unit laid out alone

# Unit clock at 450 MHz
set clk_period 2220
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets, as in the top-level constraints
# The unit's ports are timed as if they met registers of the neighbouring units, so each
# side of a connection gets a quarter of the period.
set input_max [expr {0.25 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.25 * $clk_period}]
set output_min [expr {-0.05 * $clk_period}]

set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
