# Hold buffers for the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Pad hold
# The clocks are ideal before placement, so a register drives a top-level output or a macro pin
# with no more than its clock-to-output delay and the gates after it. That falls short of the
# outputs' 111 ps hold budget and of the macros' hold time at the fast corner. Hold buffers pad
# these paths with the margin of a layout, and make synth times the padded netlist.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN)
write_db $::env(RESULTS_DIR)/1_synth_hold.odb
write_verilog $::env(RESULTS_DIR)/1_synth_hold.v
