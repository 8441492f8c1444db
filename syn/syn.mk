# Synthesis and layout targets

SYN_WORK = $(abspath $(BUILD))/syn
SYN_REPORTS = $(SYN_WORK)/reports/asap7/bn_top/base
ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) \
  $(if $(TOP_PARAMS),VERILOG_TOP_PARAMS="$(TOP_PARAMS)")

# Synthesize the full design and time the netlist at the slow corner
synth:
	@test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@echo "synth: yosys on bn_top, log in $(SYN_WORK)/synth.log"
	$(ORFS) synth > $(SYN_WORK)/synth.log 2>&1 || { tail -40 $(SYN_WORK)/synth.log; exit 1; }
	@grep -E "Chip area|cells$$" $(SYN_REPORTS)/synth_stat.txt
	@echo "synth: slow-corner timing, report in $(SYN_WORK)/synth_timing.log"
	$(ORFS) run RUN_SCRIPT=$(abspath syn/synth_report.tcl) RUN_LOG_NAME_STEM=synth_report \
	  > $(SYN_WORK)/synth_timing.log 2>&1 || { tail -40 $(SYN_WORK)/synth_timing.log; exit 1; }
	@grep -E "^synth:|^worst slack|slack \(|^Startpoint|^Endpoint|VIOLATED" $(SYN_WORK)/synth_timing.log

# Run the whole layout flow at both corners
# This stays outside CI and takes hours. TOP_PARAMS (for example "DATA_W 128 NUM_TAGS 8")
# builds a reduced size from the same config and constraints.
pnr:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@echo "pnr: OpenROAD flow on bn_top, log in $(SYN_WORK)/pnr.log"
	$(ORFS) finish > $(SYN_WORK)/pnr.log 2>&1 || { tail -40 $(SYN_WORK)/pnr.log; exit 1; }
	@grep -E -A3 "report_(tns|wns|worst_slack)" $(SYN_REPORTS)/6_finish.rpt
