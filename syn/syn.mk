# Synthesis and layout targets

SYN_WORK ?= $(abspath $(BUILD))/syn
SYN_DESIGN ?= bn_top
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(SYN_DESIGN)/base
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(SYN_DESIGN)/base
SYN_LOGS = $(SYN_WORK)/logs/asap7/$(SYN_DESIGN)/base
ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) DESIGN_NAME=$(SYN_DESIGN) \
  $(if $(NUM_CORES),NUM_CORES=$(NUM_CORES)) \
  $(if $(TOP_PARAMS),VERILOG_TOP_PARAMS="$(TOP_PARAMS)")

# Synthesize the full design, pad hold and time the netlist at both corners
synth:
	@test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@echo "synth: yosys on $(SYN_DESIGN), log in $(SYN_WORK)/synth.log"
	$(ORFS) synth > $(SYN_WORK)/synth.log 2>&1 || { tail -40 $(SYN_WORK)/synth.log; exit 1; }
	@grep -E "Chip area|cells$$" $(SYN_REPORTS)/synth_stat.txt
	@echo "synth: constraint check and hold buffers, log in $(SYN_WORK)/synth_hold.log"
	$(ORFS) run RUN_SCRIPT=$(abspath syn/synth_hold.tcl) RUN_LOG_NAME_STEM=synth_hold \
	  > $(SYN_WORK)/synth_hold.log 2>&1 \
	  || { grep -E "^synth:" $(SYN_WORK)/synth_hold.log; tail -20 $(SYN_WORK)/synth_hold.log; exit 1; }
	@grep -E "^synth:|RSZ-" $(SYN_WORK)/synth_hold.log
	@echo "synth: timing at both corners, report in $(SYN_WORK)/synth_timing.log"
	$(ORFS) run RUN_SCRIPT=$(abspath syn/synth_report.tcl) RUN_LOG_NAME_STEM=synth_report \
	  > $(SYN_WORK)/synth_timing.log 2>&1 \
	  || { grep -E "^synth:|^(Startpoint|Endpoint)|VIOLATED" $(SYN_WORK)/synth_timing.log; \
	    tail -20 $(SYN_WORK)/synth_timing.log; exit 1; }
	@grep -E "^synth:|slack \(|^Startpoint|^Endpoint|VIOLATED" $(SYN_WORK)/synth_timing.log

# Count cells and flops per unit instance, with the ASAP7 flops of the last make synth
units:
	@mkdir -p $(SYN_WORK)/units
	@echo "units: yosys on bn_top without flattening, log in $(SYN_WORK)/units/yosys.log"
	UNITS_DIR=$(SYN_WORK)/units \
	  $(if $(wildcard $(SYN_RESULTS)/1_2_yosys.v),UNITS_NETLIST=$(SYN_RESULTS)/1_2_yosys.v) \
	  yosys -q -l $(SYN_WORK)/units/yosys.log -c syn/units.tcl

# Lay out every unit alone and check each layout
# bn_npt is laid out at the reduced size of PNR_PARAMS_bn_npt.
PNR_UNITS ?= bn_pm bn_owed bn_rx bn_xlat bn_regs bn_tx bn_npt bn_ord
PNR_PARAMS_bn_npt = DATA_W 128 NUM_TAGS 8 CBUF_BYTES 8192 NP_DEPTH 8

pnr:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@rm -f $(SYN_WORK)/pnr_summary.txt
	@$(foreach unit,$(PNR_UNITS),$(MAKE) --no-print-directory pnr-unit SYN_DESIGN=$(unit) \
	  TOP_PARAMS="$(PNR_PARAMS_$(unit))" || echo "pnr: $(unit) FAILED" >> $(SYN_WORK)/pnr_summary.txt;)
	@cat $(SYN_WORK)/pnr_summary.txt
	@test $$(grep -c "passed$$" $(SYN_WORK)/pnr_summary.txt) -eq $(words $(PNR_UNITS))

# Run the layout flow on SYN_DESIGN at both corners, then check the result
# TOP_PARAMS sets its parameters. The flow does not notice a change of parameters, so a layout
# left in SYN_WORK with other parameters stops the run.
PNR_STAMP = $(SYN_WORK)/pnr_params_$(SYN_DESIGN).txt

pnr-unit:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@if test -f $(PNR_STAMP) && test "$$(cat $(PNR_STAMP))" != "$(TOP_PARAMS)"; then \
	  echo "pnr: $(SYN_DESIGN) in $(SYN_WORK) was run with other parameters, use another BUILD"; \
	  exit 1; fi
	@echo "$(TOP_PARAMS)" > $(PNR_STAMP)
	@echo "pnr: OpenROAD flow on $(SYN_DESIGN), log in $(SYN_WORK)/pnr_$(SYN_DESIGN).log"
	@$(ORFS) finish > $(SYN_WORK)/pnr_$(SYN_DESIGN).log 2>&1 \
	  || { tail -40 $(SYN_WORK)/pnr_$(SYN_DESIGN).log; exit 1; }
	@$(MAKE) --no-print-directory pnr-check
	@echo "pnr: $(SYN_DESIGN) passed" >> $(SYN_WORK)/pnr_summary.txt

# Read the routed layout's reports and time it at each corner
pnr-check:
	@test -d "$(FLOW_HOME)" || { echo "pnr-check: FLOW_HOME is not set"; exit 1; }
	@echo "pnr-check: reports of $(SYN_DESIGN) in $(SYN_WORK), log in $(SYN_WORK)/pnr_check_$(SYN_DESIGN).log"
	@$(ORFS) run RUN_SCRIPT=$(abspath syn/pnr_check.tcl) RUN_LOG_NAME_STEM=pnr_check \
	  > $(SYN_WORK)/pnr_check_$(SYN_DESIGN).log 2>&1 || true
	@grep -E "^pnr_check:|^(Startpoint|Endpoint)|VIOLATED" $(SYN_WORK)/pnr_check_$(SYN_DESIGN).log \
	  || { tail -20 $(SYN_WORK)/pnr_check_$(SYN_DESIGN).log; echo "pnr-check: no result"; exit 1; }
	@grep -q "^pnr_check: passed" $(SYN_WORK)/pnr_check_$(SYN_DESIGN).log

# Gate-level runs of the reduced top, outside CI
# Point SYN_WORK at a synthesis or layout run of GL_TOP_PARAMS. GL_NETLIST can name the
# routed netlist (6_final.v) instead of the synthesized one.
# Every size is at the smallest value the parameter table allows.
GL_TOP_PARAMS ?= DATA_W 128 NUM_TAGS 8 NUM_SEGS 4 NUM_RIDS 8 CBUF_BYTES 8192 P_HDR_DEPTH 4 \
  NP_DEPTH 8 CPL_HDR_DEPTH 6 P_DATA_BEATS 40 CPL_DATA_BEATS 40 CPL_TIMEOUT_RESET 64
GL_NETLIST ?= $(SYN_RESULTS)/1_2_yosys.v
GL_BUILD = $(abspath $(BUILD))/gl
GL_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_MODELS = dv/gl/fakeram7_models.v dv/gl/fakeregfile_models.v
GL_LIBS = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GL_CELL_LIBS = $(foreach group,AO INVBUF OA SIMPLE SEQ,$(wildcard $(GL_LIBS)/asap7sc7p5t_$(group)_RVT_TT_nldm_2*.lib*))
# The testbench passes its queue depths to bn_top, so the netlist takes them as parameters too
GL_TB_NAMES := DATA_W NUM_TAGS NUM_SEGS NUM_RIDS P_HDR_DEPTH P_DATA_BEATS NP_DEPTH CPL_HDR_DEPTH \
  CPL_DATA_BEATS CPL_TIMEOUT_RESET
gl_value = $(shell set -- $(GL_TOP_PARAMS); while [ $$# -gt 1 ]; do \
  [ "$$1" = $(1) ] && echo $$2; shift 2; done)
GL_TB_PARAMS = $(foreach name,$(GL_TB_NAMES),-G$(name)=$(call gl_value,$(name)))

.PHONY: gl-netlist gl-cells gl-flat gl-test gl-rtl gl-compare gl-xcheck

# Check the netlist and cell models, and give the netlist the testbench's parameters
gl-netlist:
	@test -d "$(FLOW_HOME)" || { echo "gl: FLOW_HOME is not set"; exit 1; }
	@test -n "$(GL_MODELS)" || { echo "gl: no fakeram7 models in dv/gl"; exit 1; }
	@for file in $(GL_CELLS)/empty.v $(GL_MODELS); do \
	  test -f $$file || { echo "gl: missing $$file"; exit 1; }; done
	@ls $(GL_CELLS)/*RVT*.v > /dev/null || { echo "gl: no RVT cell models in $(GL_CELLS)"; exit 1; }
	@test -f $(GL_NETLIST) || { echo "gl: missing $(GL_NETLIST)"; exit 1; }
	@width=$(call gl_value,DATA_W); grep -Eq "input +\[$$((width - 1)):0\] +a_rx_data;" $(GL_NETLIST) \
	  || { echo "gl: $(GL_NETLIST) is not a DATA_W $$width netlist"; exit 1; }
	@mkdir -p $(GL_BUILD)
	@dv/gl/prepare_netlist.sh $(GL_NETLIST) $(GL_BUILD)/bn_top_netlist.v \
	  $(foreach name,$(GL_TB_NAMES),$(name)=$(call gl_value,$(name)))

# Write plain cell models from the Liberty functions of the cells
# Verilator stalls on the platform's Verilog models, whose flops are UDPs with timing checks.
# The Liberty files hold the same functions as assignments and flops. The clock gate is
# described by a state table, which Yosys skips, so dv/gl models it.
gl-cells:
	@test -n "$(word 5,$(GL_CELL_LIBS))" || { echo "gl: missing TT Liberty files in $(GL_LIBS)"; exit 1; }
	@mkdir -p $(GL_BUILD)
	@echo "gl-cells: cell models from Liberty, log in $(GL_BUILD)/cells.log"
	@yosys -q -l $(GL_BUILD)/cells.log -p "$(foreach lib,$(GL_CELL_LIBS),read_liberty -ignore_miss_func $(lib);) \
	  opt_clean -purge; write_verilog -noattr $(GL_BUILD)/asap7_cells.v" > /dev/null \
	  || { tail -20 $(GL_BUILD)/cells.log; echo "gl-cells: yosys failed"; exit 1; }

# Flatten the netlist onto the cell functions, keeping the clock gates and macros
# Verilator had not finished elaborating the 296,000 cell instances of an earlier netlist
# after 50 minutes, and it reads the same logic as one module of gates in about 10. The nets
# that the testbench watches are kept by name, and the parameters go back on the module line.
# Yosys warns of a complex asynchronous reset in the set-reset flop of the reset synchronizers,
# and it keeps the Liberty priority of set over reset.
GL_WATCHED = a_rst b_rst a_ing_en a_egr_en b_ing_en b_egr_en ab_quarantine_in_a ba_quarantine_in_b

gl-flat: gl-netlist gl-cells
	@echo "gl-flat: yosys flattens the netlist, log in $(GL_BUILD)/flat.log"
	@yosys -q -l $(GL_BUILD)/flat.log -p "read_verilog $(GL_BUILD)/asap7_cells.v; \
	  read_verilog -sv -lib dv/gl/asap7_icg.v $(GL_MODELS); read_verilog $(GL_BUILD)/bn_top_netlist.v; \
	  hierarchy -top bn_top; proc; flatten; hierarchy -top bn_top; \
	  setattr -set keep 1 $(addprefix w:,$(GL_WATCHED)); opt_clean -purge; stat; \
	  write_verilog -noattr $(GL_BUILD)/bn_top_flat.v" > /dev/null \
	  || { tail -20 $(GL_BUILD)/flat.log; echo "gl-flat: yosys failed"; exit 1; }
	@header=$$(grep -o '^module bn_top #([^)]*)' $(GL_BUILD)/bn_top_netlist.v); \
	  sed -i "s/^module bn_top(/$$header (/" $(GL_BUILD)/bn_top_flat.v
	@for net in $(GL_WATCHED); do grep -Eq "^ *(wire|reg) $$net;" $(GL_BUILD)/bn_top_flat.v \
	  || { echo "gl-flat: net $$net lost in flattening"; exit 1; }; done
	@grep -E '^ +[0-9]+ +(cells|.(and|or|not|dff|dffsr))$$' $(GL_BUILD)/flat.log | tail -6

# Run top-level tests on the flattened netlist with Verilator
# The model is compiled at -O0. At -O1 the compiler had not finished the two 30 MB units
# after 10 minutes, and at -O0 it builds in 5 to 15 minutes and still simulates about
# 230 cycles a second under traffic beside other work.
# The default run takes writes and completions out through transmit channels that are ready
# in 70%, 80% and 25% of cycles, and it fails unless both kinds of TLP were held in mid-TLP.
# Each run prints its transmit cycles, which gl-compare checks against the RTL run.
GL_RUN ?= backpressure:11:posted+reads+tx_stall
GL_VERILATOR = verilator -j 2 --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint \
  -Wno-style -O1 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --x-assign unique --x-initial unique -Irtl -Idv/tb -Idv/tests --top-module bn_tb_top $(GL_TB_PARAMS)
GL_TB_SOURCES = dv/gl/bn_gl_stall_count.sv $(DV_TB_FILES) dv/tb/bn_tb_top.sv

# Run GL_RUN in one build folder, then check its verdicts and its stalls inside a TLP
define GL_RUN_CHECK
	@echo "$(1): run $(GL_RUN)"
	@dv/tests/run_sim.sh $(2) $(1) $(call dv_word,$(GL_RUN),1) $(call dv_word,$(GL_RUN),2) \
	  $(subst +,$(dv_comma),$(call dv_word,$(GL_RUN),3)) $(DV_LIMIT_US) \
	  +VECTORS=$(CURDIR)/dv/tests/cases/xlat_vectors.hex +GL_TRACE
	@log=$(2)/$(call dv_word,$(GL_RUN),1).log; result=$(2)/$(call dv_word,$(GL_RUN),1).result; \
	  grep -E "TLPs|scoreboard|^gl_stall" $$log | tail -8; \
	  grep -q "^PASSED" $$result && ! grep -qv "^PASSED" $$result || exit 1; \
	  awk '/^gl_stall:/ { posted += $$4; completion += $$6; lines++ } \
	    END { printf "$(1): %d posted and %d completion cycles stalled inside a TLP\n", \
	      posted, completion; exit !(lines == 2 && posted > 0 && completion > 0) }' $$log \
	  || { echo "$(1): FAIL the run held no posted or no completion TLP in mid-TLP"; exit 1; }
endef

gl-test: gl-flat
	@rm -rf $(GL_BUILD)/test
	@mkdir -p $(GL_BUILD)/test
	@echo "gl-test: verilator build, log in $(GL_BUILD)/test/build.log"
	@$(GL_VERILATOR) --Mdir $(GL_BUILD)/test rtl/bn_pkg.sv dv/gl/asap7_icg.v $(GL_MODELS) \
	  $(GL_BUILD)/bn_top_flat.v $(GL_TB_SOURCES) > $(GL_BUILD)/test/build.log 2>&1 \
	  || { tail -20 $(GL_BUILD)/test/build.log; echo "gl-test: build failed"; exit 1; }
	$(call GL_RUN_CHECK,gl-test,$(GL_BUILD)/test)

# Run the same test on the RTL at the netlist's sizes, for gl-compare
gl-rtl:
	@rm -rf $(GL_BUILD)/rtl
	@mkdir -p $(GL_BUILD)/rtl
	@echo "gl-rtl: verilator build, log in $(GL_BUILD)/rtl/build.log"
	@$(GL_VERILATOR) -y rtl +define+BN_GL_CBUF_BYTES=$(call gl_value,CBUF_BYTES) \
	  --Mdir $(GL_BUILD)/rtl $(RTL_FILES) $(DV_CHK_FILES) dv/gl/bn_gl_rtl_sizes.sv $(GL_TB_SOURCES) \
	  > $(GL_BUILD)/rtl/build.log 2>&1 \
	  || { tail -20 $(GL_BUILD)/rtl/build.log; echo "gl-rtl: build failed"; exit 1; }
	$(call GL_RUN_CHECK,gl-rtl,$(GL_BUILD)/rtl)

# Compare the transmit cycles of the last gl-test and gl-rtl runs
gl-compare:
	@run=$(call dv_word,$(GL_RUN),1); \
	  for dir in test rtl; do \
	    grep "^gl_trace:" $(GL_BUILD)/$$dir/$$run.log > $(GL_BUILD)/$$dir/$$run.trace || { \
	      echo "gl-compare: no transmit trace in $(GL_BUILD)/$$dir, run gl-test and gl-rtl first"; \
	      exit 1; }; \
	  done; \
	  if cmp -s $(GL_BUILD)/test/$$run.trace $(GL_BUILD)/rtl/$$run.trace; then \
	    cycles=$$(wc -l < $(GL_BUILD)/test/$$run.trace); \
	    echo "gl-compare: $$cycles cycles with a transmit valid, equal in both runs"; \
	  else \
	    diff $(GL_BUILD)/rtl/$$run.trace $(GL_BUILD)/test/$$run.trace | head -10; \
	    echo "gl-compare: FAIL the netlist and the RTL transmit in different cycles"; \
	    exit 1; \
	  fi

# Start the netlist from X in Icarus and check the control outputs after reset
gl-xcheck: gl-netlist
	@command -v iverilog > /dev/null || { echo "gl-xcheck: iverilog not found"; exit 1; }
	@mkdir -p $(GL_BUILD)/xcheck
	@echo "gl-xcheck: iverilog build, log in $(GL_BUILD)/xcheck/build.log"
	@iverilog -g2012 -s bn_gl_xcheck -P bn_gl_xcheck.DATA_W=$(call gl_value,DATA_W) \
	  -o $(GL_BUILD)/xcheck/xcheck.vvp $(GL_CELLS)/*RVT*.v $(GL_CELLS)/empty.v $(GL_MODELS) \
	  $(GL_BUILD)/bn_top_netlist.v dv/gl/bn_gl_xcheck.sv > $(GL_BUILD)/xcheck/build.log 2>&1 \
	  || { tail -20 $(GL_BUILD)/xcheck/build.log; echo "gl-xcheck: build failed"; exit 1; }
	@vvp -n $(GL_BUILD)/xcheck/xcheck.vvp 2>&1 | tee $(GL_BUILD)/xcheck/xcheck.log
	@grep -q "^PASSED gl_xcheck" $(GL_BUILD)/xcheck/xcheck.log
