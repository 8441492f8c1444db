# Timing of the synthesized netlist with its hold buffers

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth_hold.odb 1_synth.sdc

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

# Find unclocked registers and unconstrained endpoints
check_setup -verbose -unconstrained_endpoints -no_clock -generated_clocks -loops

# Count cells, flops and macros
set rams 0
set regfiles 0
set flops 0
set cells [get_cells *]
foreach cell $cells {
  set ref [get_property $cell ref_name]
  if {[string match fakeram* $ref]} {
    incr rams
  } elseif {[string match fakeregfile* $ref]} {
    incr regfiles
  } elseif {[string match DFF* $ref]} {
    incr flops
  }
}
set hold_buffers [llength [get_cells -quiet hold*]]
puts "synth: [llength $cells] cells, $flops flops, $rams SRAM macros, $regfiles register file\
 macros, $hold_buffers hold buffers"

# Name what this run cannot see
puts "synth: not timed before placement: clock tree latency and skew (the clocks are ideal,\
 and only the clock uncertainty stands for them), wire delay, the buffering of high-fanout\
 nets and the reset tree"
if {[llength [get_clocks -quiet {clk_a clk_b}]] == 2} {
  puts "synth: hold is checked on every register to register path of the top, including the\
 port to port paths of the units, which their own layouts leave unchecked"
}

# Report the worst setup paths
foreach clock [all_clocks] {
  puts "synth: worst setup paths into [get_name $clock]"
  report_checks -path_delay max -to $clock -scenes WC -format full -digits 1
  report_checks -path_delay max -to $clock -scenes WC -group_path_count 20 \
    -endpoint_path_count 1 -format end -digits 1
}

# Count the hold misses by endpoint kind
# Output ports miss against their hold budget and macro pins against the macro's own hold
# time.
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
      puts [format "synth: %s hold missed at %d %s, worst %.1f ps" $corner $count \
        $kind [dict get $worst $kind]]
    }
  }
}

# Check setup and hold at each corner
if {![info exists ::env(CORNERS)] || [llength $::env(CORNERS)] == 0} {
  puts "synth: FAIL CORNERS is not set"
  exit 1
}
set negative 0
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set setup [sta::worst_slack_scene $scene max]
  set hold [sta::worst_slack_scene $scene min]
  puts [format "synth: %s worst setup slack %s ps, worst hold slack %s ps" $corner \
    [sta::format_time $setup 1] [sta::format_time $hold 1]]
  if {$setup < 0} {
    puts "synth: FAIL $corner setup slack negative"
    report_checks -path_delay max -scenes $corner -group_path_count 10 -format end -digits 1
    incr negative
  }
  if {$hold < 0} {
    puts "synth: FAIL $corner hold slack negative"
    report_checks -path_delay min -scenes $corner -format full -digits 1
    bn_hold_misses $corner
    incr negative
  }
}
if {$negative > 0} {
  puts "synth: timing failed"
  exit 1
}
puts "synth: timing passed"
