# Constraint check and hold buffers of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Check the top-level constraints
# Run this before the reset paths are left out. A crossing missing from the lists would
# otherwise be timed as if the two clocks were one.
if {[llength [get_clocks -quiet {clk_a clk_b}]] == 2} {
  set problems 0
  if {![check_setup -verbose -unconstrained_endpoints -no_input_delay -no_clock -loops]} {
    puts "synth: FAIL a port without delays, an unconstrained endpoint or an unclocked register"
    incr problems
  }
  foreach {from to} {clk_a clk_b clk_b clk_a} {
    set ends [find_timing_paths -path_delay max -from [get_clocks $from] -to [get_clocks $to] \
      -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
    set unlisted 0
    foreach end $ends {
      if {![$end is_path_delay]} {
        puts "synth: FAIL $from to $to path into [get_full_name [$end pin]] has no crossing exception"
        incr unlisted
      }
    }
    puts "synth: [llength $ends] endpoints from $from to $to, $unlisted without a crossing exception"
    incr problems $unlisted
  }
  if {$problems > 0} {
    puts "synth: constraint check failed"
    exit 1
  }
}

# Leave out the reset tree
# Before placement the synchronized resets are unbuffered nets with thousands of loads, and
# the layout flow buffers and times them. A unit laid out alone takes them as ports (rst,
# wr_rst, rd_peer_rst).
set reset_ports [get_ports -quiet {*rst_n *rst}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
set reset_cells [get_cells -quiet {u_rst_sync_a* u_rst_sync_b*}]
if {[llength $reset_cells] > 0} {
  set_false_path -from $reset_cells
}

# Count the hold misses by endpoint kind
proc bn_hold_misses {corner} {
  set ends [find_timing_paths -path_delay min -scenes $corner -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1]
  set counts [dict create "output ports" 0 "macro pins" 0 "register pins" 0]
  set worst [dict create]
  foreach end $ends {
    set pin [get_property $end endpoint]
    if {[string first / [get_full_name $pin]] < 0} {
      set kind "output ports"
    } elseif {[string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
      set kind "macro pins"
    } else {
      set kind "register pins"
    }
    dict incr counts $kind
    set slack [get_property $end slack]
    if {![dict exists $worst $kind] || $slack < [dict get $worst $kind]} {
      dict set worst $kind $slack
    }
  }
  dict for {kind count} $counts {
    if {$count > 0} {
      puts [format "synth: %s hold missed before padding at %d %s, worst %.1f ps" $corner \
        $count $kind [dict get $worst $kind]]
    }
  }
  return [dict get $counts "register pins"]
}

# Stop on a register pin that misses hold
# Padding is meant for the output ports and macro pins only, so a register to register miss
# fails here rather than be hidden by buffers. This covers the port to port paths of every
# unit, which the unit layouts leave to the top.
if {![info exists ::env(CORNERS)] || [llength $::env(CORNERS)] == 0} {
  puts "synth: FAIL CORNERS is not set"
  exit 1
}
set register_misses 0
foreach corner $::env(CORNERS) {
  incr register_misses [bn_hold_misses $corner]
}
if {$register_misses > 0} {
  puts "synth: FAIL a register pin misses hold before padding"
  exit 1
}

# Pad hold
# The clocks are ideal before placement, so a register drives an output port or a macro pin
# with little more than its clock-to-output delay, short of the outputs' 111 ps hold budget and
# of the macros' hold time. Every endpoint under the layout's hold margin gets buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN)
write_db $::env(RESULTS_DIR)/1_synth_hold.odb
write_sdc -no_timestamp $::env(RESULTS_DIR)/1_synth_hold.sdc
