# Timing constraints of a one-clock unit laid out alone

# Unit clock
# Timed at 2,220 ps, with the step to the shortest period (2,198 ps) in the setup uncertainty
set clk_period 2220
create_clock -name clk -period $clk_period [get_ports clk]

# Gated copies of the unit clock
# At the top these come out of the power manager's clock gates on the same clock, so each
# one a unit takes as a port is declared with the same period and phase and timed
# synchronously with clk.
foreach name {clk_ing clk_egr} {
  set port [get_ports -quiet $name]
  if {[llength $port] > 0} {
    create_clock -name $name -period $clk_period $port
  }
}

# Clock uncertainty
# Setup takes 22 ps for the step to the shortest period and 50 ps for the controllers' clock
# jitter. Hold takes 20 ps for the skew between this unit's tree and its neighbours' at the
# top, which a unit laid out alone cannot see, and for the on-chip variation that no derate
# covers.
set_clock_uncertainty -setup 72 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Port budgets
# The unit's ports are timed as if they met registers of the neighbouring units, so each
# side of a connection gets a quarter of the period for setup. For hold, a port is owed the
# clock-to-output time of a neighbouring register (1% of the period) and owes the same,
# which a register driving a port meets without padding. The top-level budgets of 5% are
# for the controllers' ports and would pad every registered unit output with buffers.
set input_max [expr {0.25 * $clk_period}]
set input_min [expr {0.01 * $clk_period}]
set output_max [expr {0.25 * $clk_period}]
set output_min [expr {-0.01 * $clk_period}]

# Gated clock outputs (bn_pm's clk_ing and clk_egr) are clocks of the neighbouring units,
# not data, so they take no output delay.
set data_outputs {}
foreach port [all_outputs] {
  if {![string match "clk_*" [get_full_name $port]]} {
    lappend data_outputs $port
  }
}

# Take the budgets from the clock at one of the unit's own registers
# At the top, the neighbouring registers sit at the ends of the same clock tree as this
# unit's registers. Budgets taken from the ideal clock edge would make the layout fix hold
# on every input against a tree latency that the real launch has as well.
set reference [lindex [all_registers -clock_pins -clock [get_clocks clk]] 0]
if {$reference eq ""} {
  error "unit constraints: no register on clk to reference the port budgets to"
}

set_input_delay -clock clk -reference_pin $reference -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -reference_pin $reference -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -reference_pin $reference -max $output_max $data_outputs
set_output_delay -clock clk -reference_pin $reference -min $output_min $data_outputs

# Take the queue inputs of bn_tx from the egress clock
# bn_tx captures p_in, np_in and cpl_in in holding buffers on clk_egr. At the top, clk_egr
# leaves the power manager's clock gate on a tree balanced with clk's, but a unit laid out
# alone gets two trees of different latency, so these budgets start at a clk_egr register.
set egr_clock [get_clocks -quiet clk_egr]
set queue_inputs [get_ports -quiet -regexp {(p|np|cpl)_in\..*}]
if {[llength $egr_clock] > 0 && [llength [get_ports -quiet -regexp {p_in\..*}]] > 0} {
  set egr_reference [lindex [all_registers -clock_pins -clock $egr_clock] 0]
  set_input_delay -clock clk_egr -reference_pin $egr_reference -max $input_max $queue_inputs
  set_input_delay -clock clk_egr -reference_pin $egr_reference -min $input_min $queue_inputs
}

# Drive and load every port as a neighbouring unit would
# An output drives 12 fF, about 60 um of wire at 0.17 fF/um and a few cell pins, and an input
# arrives with 50 ps, the transition of a BUFx4 into that load at the slow corner. The gated
# clock outputs and the clock inputs take the same values.
set_load 12 [all_outputs]
set_input_transition 50 [all_inputs]

# Check the hold of port to port paths at the top
# Such a path meets the neighbouring units' registers at both ends, and the two budgets leave
# it no hold slack beyond its own delay, so a unit alone would pad each one with buffers that
# the top does not need. make synth checks these paths whole, register to register, at both
# corners of the top netlist.
set_false_path -hold -from [all_inputs -no_clocks] -to [all_outputs]
