# Owed-read tracker constraints

# Create the side clocks
set clk_period 2220
create_clock -name clk_x -period $clk_period [get_ports clk_x]
create_clock -name clk_y -period $clk_period [get_ports clk_y]

# Set the clock uncertainty
set_clock_uncertainty -setup 72 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Budget the ports
set input_max [expr {0.25 * $clk_period}]
set input_min [expr {0.01 * $clk_period}]
set output_max [expr {0.25 * $clk_period}]
set output_min [expr {-0.01 * $clk_period}]

# Apply the budgets per side
# Reference them to a register of the side, as for the other units laid out alone.
set side_ports {
  x {inputs {rst_x np_claimed peer_rst_in_x} outputs {owed}}
  y {inputs {rst_y np_queued tags_busy cpl_held int_take int_given int_dropped int_answer}
     outputs {}}
}
dict for {side lists} $side_ports {
  set reference [lindex [all_registers -clock_pins -clock [get_clocks clk_$side]] 0]
  if {$reference eq ""} {
    error "owed constraints: no register on clk_$side to reference the port budgets to"
  }
  set inputs [get_ports [dict get $lists inputs]]
  set_input_delay -clock clk_$side -reference_pin $reference -max $input_max $inputs
  set_input_delay -clock clk_$side -reference_pin $reference -min $input_min $inputs
  set outputs [dict get $lists outputs]
  if {[llength $outputs] > 0} {
    set_output_delay -clock clk_$side -reference_pin $reference -max $output_max [get_ports $outputs]
    set_output_delay -clock clk_$side -reference_pin $reference -min $output_min [get_ports $outputs]
  }
}

# Drive and load the ports
set_load 12 [all_outputs]
set_input_transition 50 [all_inputs]

# Hold the crossing to 1,750 ps
# The only path between the clocks ends at the first stage of the synchronizer, held as at the
# top level, with no hold check between the unrelated trees.
set crossing_x [get_cells -quiet u_sync.*]
if {[llength $crossing_x] == 0} {
  error "owed constraints: no register matches u_sync.*"
}
set_max_delay -ignore_clock_latency -from [get_clocks clk_y] -to $crossing_x 1750
set_false_path -hold -from [get_clocks clk_y] -to $crossing_x
