# Slow-corner timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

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

# Count cells and macros
set macros 0
set cells [get_cells *]
foreach cell $cells {
  if {[string match fakeram* [get_property $cell ref_name]]} {
    incr macros
  }
}
puts "synth: [llength $cells] cells, $macros macros"

# Report the worst setup path of each clock
report_worst_slack -max -digits 1
foreach clock [all_clocks] {
  puts "synth: worst setup paths into [get_name $clock]"
  report_checks -path_delay max -to $clock -format full -digits 1
  report_checks -path_delay max -to $clock -group_path_count 20 \
    -endpoint_path_count 1 -format end -digits 1
}
