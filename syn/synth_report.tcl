# Timing of the synthesized netlist with its hold buffers

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth_hold.odb 1_synth_hold.sdc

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

# Report the worst setup paths
foreach clock [all_clocks] {
  puts "synth: worst setup paths into [get_name $clock]"
  report_checks -path_delay max -to $clock -scenes WC -format full -digits 1
  report_checks -path_delay max -to $clock -scenes WC -group_path_count 20 \
    -endpoint_path_count 1 -format end -digits 1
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
    report_checks -path_delay min -scenes $corner -group_path_count 20 \
      -endpoint_path_count 1 -format end -digits 1
    incr negative
  }
}
if {$negative > 0} {
  puts "synth: timing failed"
  exit 1
}
puts "synth: timing passed"
