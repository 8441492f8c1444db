# Bernina-NTB timing constraints

# Create the controller clocks
# Time both at 2,220 ps and put the step to 455 MHz in the setup uncertainty, because each
# controller clock may run anywhere from 360 to 455 MHz.
set clk_period 2220
create_clock -name clk_a -period $clk_period [get_ports a_clk]
create_clock -name clk_b -period $clk_period [get_ports b_clk]

# Set the clock uncertainty
# Setup takes 22 ps for the step to the 2,198 ps of 455 MHz and 50 ps of assumed controller
# clock jitter. Hold takes 20 ps for tree skew and for the on-chip variation that no derate
# covers.
set_clock_uncertainty -setup 72 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Budget the ports
set input_max [expr {0.25 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.25 * $clk_period}]
set output_min [expr {-0.05 * $clk_period}]

# Sort the ports by side
# Stop on a port of neither side, because it would go untimed. The resets get budgets too, so
# that every port has both delays, and the false path below overrides them.
proc bn_port_side {name} {
  if {![regexp {^([ab])_} $name -> side]} {
    error "constraints: port $name belongs to neither side"
  }
  return $side
}

set ports [dict create a_in {} a_out {} b_in {} b_out {}]
foreach port [all_inputs -no_clocks] {
  dict lappend ports [bn_port_side [get_full_name $port]]_in $port
}
foreach port [all_outputs] {
  dict lappend ports [bn_port_side [get_full_name $port]]_out $port
}

# Apply the budgets per side
foreach side {a b} {
  set inputs [dict get $ports ${side}_in]
  set outputs [dict get $ports ${side}_out]
  set_input_delay -clock clk_$side -max $input_max $inputs
  set_input_delay -clock clk_$side -min $input_min $inputs
  set_output_delay -clock clk_$side -max $output_max $outputs
  set_output_delay -clock clk_$side -min $output_min $outputs
}

# Drive and load the ports
# The controller pins are taken as 130 um of wire away, so an output drives 24 fF (the wire at
# 0.17 fF/um and the pin), and every input, clocks included, arrives with the 90 ps transition
# of a BUFx4 into that load at the slow corner.
set_load 24 [all_outputs]
set_input_transition 90 [all_inputs]

# Leave the reset inputs untimed
# They have no fixed phase to either clock and reach only the reset synchronizers, which
# assert at once and release on their own clock.
set_false_path -from [get_ports {a_rst_n b_rst_n}]

# Collect the crossing registers
proc bn_crossing_cells {patterns} {
  set cells {}
  foreach pattern $patterns {
    set matched [get_cells -quiet $pattern]
    if {[llength $matched] == 0} {
      error "constraints: no register matches $pattern"
    }
    set cells [concat $cells $matched]
  }
  return $cells
}

# List the receivers on side A
set crossing_a [bn_crossing_cells {
  u_sync_to_a.* u_sync_cfg_to_a.* u_catch_*_to_a.* u_owed_a.u_sync.*
  u_ord_ab.u_*_rel_sync.* u_ord_ab.u_sent_sync.* u_ord_ab.u_hold_wr.u_sync_peer.*
  u_ord_ba.u_*_pub_sync.* u_ord_ba.u_busy_sync.* u_ord_ba.u_hold_rd.u_sync_peer.*
  u_ord_ba.*_array.rdata*
}]

# List the receivers on side B
set crossing_b [bn_crossing_cells {
  u_sync_to_b.* u_sync_cfg_to_b.* u_catch_*_to_b.* u_owed_b.u_sync.*
  u_ord_ba.u_*_rel_sync.* u_ord_ba.u_sent_sync.* u_ord_ba.u_hold_wr.u_sync_peer.*
  u_ord_ab.u_*_pub_sync.* u_ord_ab.u_busy_sync.* u_ord_ab.u_hold_rd.u_sync_peer.*
  u_ord_ab.*_array.rdata*
}]

# Hold the crossings to 1,750 ps
# Every path between the clocks ends at the first stage of a bn_sync, at the set chain of a
# bn_catch or at the read register of a flop array. The chain reaches its own bn_sync
# through its set pins, so that bn_sync's first stage is a receiver too.
# 1,750 ps of data path delay leaves 448 ps of the 2,198 ps source period for jitter, the
# clock latencies left out at both ends and the receiver's setup. A Gray count then changes
# one bit at a time at its receivers, and array data settle before the count that releases
# their read has crossed. The fakeregfile data arrays have no arc between their clocks and
# end no crossing path.
set crossing_max 1750
set_max_delay -ignore_clock_latency -from [get_clocks clk_b] -to $crossing_a $crossing_max
set_max_delay -ignore_clock_latency -from [get_clocks clk_a] -to $crossing_b $crossing_max

# Skip hold on the same paths
# The two clock trees are unrelated, so a hold check between them has no meaning.
set_false_path -hold -from [get_clocks clk_b] -to $crossing_a
set_false_path -hold -from [get_clocks clk_a] -to $crossing_b
