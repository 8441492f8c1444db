# Slow-corner timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Check the top-level constraints before the reset paths are left out
# Every port must carry both delays, and every path between the two clocks must end at a
# crossing register under its maximum delay. A crossing missing from the lists would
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
# Before placement the synchronized resets are unbuffered nets with thousands of loads, so
# only data paths are timed here. The layout flow buffers and times them.
# A unit laid out alone takes its synchronized resets as ports (rst, wr_rst, rd_peer_rst).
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
puts "synth: [llength $cells] cells, $flops flops, $rams SRAM macros, $regfiles register file macros"

# Report the worst setup path of each clock
report_worst_slack -max -digits 1
foreach clock [all_clocks] {
  puts "synth: worst setup paths into [get_name $clock]"
  report_checks -path_delay max -to $clock -format full -digits 1
  report_checks -path_delay max -to $clock -group_path_count 20 \
    -endpoint_path_count 1 -format end -digits 1
}
