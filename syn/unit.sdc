# Constraints of a unit laid out alone

# Create the unit clock
set clk_period 2220
create_clock -name clk -period $clk_period [get_ports clk]

# Create the gated clocks
# Declare each gated clock port with the period and phase of clk, because at the top it
# leaves a clock gate on that same clock.
foreach name {clk_ing clk_egr} {
  set port [get_ports -quiet $name]
  if {[llength $port] > 0} {
    create_clock -name $name -period $clk_period $port
  }
}

# Set the clock uncertainty
# Setup takes 22 ps for the step to 2,198 ps and 50 ps of controller clock jitter, as at the
# top. Hold takes 20 ps for the skew to the neighbouring units' trees, which a unit alone
# cannot see, and for on-chip variation.
set_clock_uncertainty -setup 72 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Budget the ports
# Give each side of a connection between units a quarter of the period for setup, and 1% for
# hold, the clock-to-output time of a neighbouring register. The 5% of the top-level ports
# would pad every registered unit output with buffers.
set input_max [expr {0.25 * $clk_period}]
set input_min [expr {0.01 * $clk_period}]
set output_max [expr {0.25 * $clk_period}]
set output_min [expr {-0.01 * $clk_period}]

# Leave out the gated clock outputs
# bn_pm's clk_ing and clk_egr clock the neighbouring units, so they take no output delay.
set data_outputs {}
foreach port [all_outputs] {
  if {![string match "clk_*" [get_full_name $port]]} {
    lappend data_outputs $port
  }
}

# Reference the budgets to a unit register
# Budgets from the ideal clock edge would make the layout fix hold on every input against a
# tree latency that the neighbouring registers share at the top.
set reference [lindex [all_registers -clock_pins -clock [get_clocks clk]] 0]
if {$reference eq ""} {
  error "unit constraints: no register on clk to reference the port budgets to"
}

set_input_delay -clock clk -reference_pin $reference -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $reference -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -reference_pin $reference -max $output_max $data_outputs
set_output_delay -clock clk -reference_pin $reference -min $output_min $data_outputs

# Reference the bn_tx queue inputs to clk_egr
# bn_tx captures p_in, np_in and cpl_in on clk_egr, whose tree a unit alone builds apart from
# clk's, so these budgets start at a clk_egr register.
set egr_clock [get_clocks -quiet clk_egr]
set queue_inputs [get_ports -quiet -regexp {(p|np|cpl)_in\..*}]
if {[llength $egr_clock] > 0 && [llength [get_ports -quiet -regexp {p_in\..*}]] > 0} {
  set egr_reference [lindex [all_registers -clock_pins -clock $egr_clock] 0]
  set_input_delay -clock clk_egr -reference_pin $egr_reference -max $input_max $queue_inputs
  set_input_delay -clock clk_egr -reference_pin $egr_reference -min $input_min $queue_inputs
}

# Drive and load the ports
# 12 fF is about 60 um of wire at 0.17 fF/um and a few cell pins, and 50 ps is the transition
# of a BUFx4 into that load at the slow corner. The clock ports take the same values.
set_load 12 [all_outputs]
set_input_transition 50 [all_inputs]

# Leave port to port hold to the top
# The two budgets leave such a path no hold slack beyond its own delay, so a unit alone would
# pad it with buffers that the top does not need. make synth checks these paths register to
# register at both corners.
set_false_path -hold -from [all_inputs -no_clocks] -to [all_outputs]
