# Bernina-NTB timing constraints

# User clocks of the two controllers
# Each clock may run at 360 to 455 MHz. Both are timed at 2,220 ps, and the setup uncertainty
# carries the step to the shortest period.
set clk_period 2220
create_clock -name clk_a -period $clk_period [get_ports a_clk]
create_clock -name clk_b -period $clk_period [get_ports b_clk]

# Clock uncertainty
# Setup takes 22 ps for the step from 2,220 ps to the 2,198 ps of 455 MHz and 50 ps for the
# period jitter of the controllers' clocks, for which no figure is given. Hold takes
# 20 ps for the skew between leaves of a clock tree that is never built here, and for the
# on-chip variation that no derate covers.
set_clock_uncertainty -setup 72 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Port budgets, as a fraction of the period
set input_max [expr {0.25 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.25 * $clk_period}]
set output_min [expr {-0.05 * $clk_period}]

# Sort the ports by side
# A port of neither side stops the run, because it would go untimed. The reset inputs get
# budgets as well, so that every port has both delays, and the false path below overrides them.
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

# Apply the budgets to every port of a side against its own clock
foreach side {a b} {
  set inputs [dict get $ports ${side}_in]
  set outputs [dict get $ports ${side}_out]
  set_input_delay -clock clk_$side -max $input_max $inputs
  set_input_delay -clock clk_$side -min $input_min $inputs
  set_output_delay -clock clk_$side -max $output_max $outputs
  set_output_delay -clock clk_$side -min $output_min $outputs
}

# Drive and load every port as the controller would
# The controllers sit outside the bridge, so their pins are taken to be about 130 um of wire
# away. An output then drives 24 fF (the wire at 0.17 fF/um and the controller's own pin),
# and an input, clocks included, arrives with the 90 ps transition of a BUFx4 into that load
# at the slow corner.
set_load 24 [all_outputs]
set_input_transition 90 [all_inputs]

# Reset inputs
# The resets have no fixed phase to either clock and reach only the reset synchronizers,
# which assert at once and release on their own clock, so no path from them is timed.
set_false_path -from [get_ports {a_rst_n b_rst_n}]

# Collect the crossing registers of one capture clock, and stop if a name no longer matches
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

# Receivers on side A: the peer's state and configuration, the released and sent counts
# of the A-to-B queues, and the published counts and array reads of the B-to-A queues
set crossing_a [bn_crossing_cells {
  u_sync_to_a.* u_sync_cfg_to_a.* u_catch_rst_to_a.*
  u_ord_ab.u_*_rel_sync.* u_ord_ab.u_sent_sync.* u_ord_ab.u_hold_wr.u_sync_peer.*
  u_ord_ba.u_*_pub_sync.* u_ord_ba.u_busy_sync.* u_ord_ba.u_hold_rd.u_sync_peer.*
  u_ord_ba.*_array.rdata*
}]

# Receivers on side B, the mirror image
set crossing_b [bn_crossing_cells {
  u_sync_to_b.* u_sync_cfg_to_b.* u_catch_rst_to_b.*
  u_ord_ba.u_*_rel_sync.* u_ord_ba.u_sent_sync.* u_ord_ba.u_hold_wr.u_sync_peer.*
  u_ord_ab.u_*_pub_sync.* u_ord_ab.u_busy_sync.* u_ord_ab.u_hold_rd.u_sync_peer.*
  u_ord_ab.*_array.rdata*
}]

# Clock domain crossings
# The clocks come from separate controllers with no fixed phase. Every path between them
# ends at the first stage of a bn_sync (a Gray-coded count, a level or a quasi-static
# configuration bit), at the set chain of a bn_rst_catch, or at the read register of a
# dual-clock array built from flops. The set chain reaches its own bn_sync through its set
# pins, so the first stage of that bn_sync is a receiver too. The lists hold every
# synchronizer stage, but only the chain and the first stage after it have a path from the
# other clock.
# These paths are held to 1,750 ps of data path delay, without clock latency. That is
# 448 ps short of the shortest source period (2,198 ps), which is left for the source
# clock's jitter, the clock latencies that the max delay leaves out at both ends and the
# receiver's setup time. The bits of a Gray count then reach their receivers less than one
# source period apart, so the count changes there one bit at a time, and array data have
# settled before the published count that releases their read has passed the receiver's two
# synchronizer stages.
# The posted and completion data arrays are fakeregfile macros. Their write pins are timed
# to wclk and rdata_out from rclk, and their Liberty has no arc from one clock to the
# other, so they end no crossing path. The same published count guards their reads.
set crossing_max 1750
set_max_delay -ignore_clock_latency -from [get_clocks clk_b] -to $crossing_a $crossing_max
set_max_delay -ignore_clock_latency -from [get_clocks clk_a] -to $crossing_b $crossing_max

# Skip hold on the same paths
# The two clock trees are unrelated, so a hold check between them has no meaning.
set_false_path -hold -from [get_clocks clk_b] -to $crossing_a
set_false_path -hold -from [get_clocks clk_a] -to $crossing_b
