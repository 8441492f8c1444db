# Bernina-NTB timing constraints

# User clocks of the two controllers, 450 MHz
set clk_period 2220
create_clock -name clk_a -period $clk_period [get_ports a_clk]
create_clock -name clk_b -period $clk_period [get_ports b_clk]

# The two clocks come from separate controllers with no fixed phase. Every signal between the
# domains passes a bn_sync synchronizer, a Gray-coded count or a dual-clock array whose read is
# held off by such a count, so no path between them is timed.
set_clock_groups -asynchronous -group [get_clocks clk_a] -group [get_clocks clk_b]

# Port budgets, as a fraction of the period
set input_max [expr {0.25 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.25 * $clk_period}]
set output_min [expr {-0.05 * $clk_period}]

# Apply the budgets to every port of a side against its own clock
foreach side {a b} {
  set inputs {}
  set outputs {}
  foreach port [all_inputs -no_clocks] {
    if {[string match "${side}_*" [get_full_name $port]]} {
      lappend inputs $port
    }
  }
  foreach port [all_outputs] {
    if {[string match "${side}_*" [get_full_name $port]]} {
      lappend outputs $port
    }
  }
  set_input_delay -clock clk_$side -max $input_max $inputs
  set_input_delay -clock clk_$side -min $input_min $inputs
  set_output_delay -clock clk_$side -max $output_max $outputs
  set_output_delay -clock clk_$side -min $output_min $outputs
}
