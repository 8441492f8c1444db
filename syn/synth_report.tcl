# Slow-corner timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Leave out the reset tree
# Before placement the synchronized resets are unbuffered nets with thousands of loads, so
# only data paths are timed here. The layout flow buffers and times them.
set_false_path -from [get_ports {a_rst_n b_rst_n}]
set_false_path -from [get_cells -quiet {u_rst_sync_a* u_rst_sync_b*}]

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
foreach clock {clk_a clk_b} {
  puts "synth: worst setup paths into $clock"
  report_checks -path_delay max -to [get_clocks $clock] -format full -digits 1
  report_checks -path_delay max -to [get_clocks $clock] -group_path_count 20 \
    -endpoint_path_count 1 -format end -digits 1
}
