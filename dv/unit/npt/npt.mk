# Unit testbench of bn_npt

BUILD ?= build
NPT_UNIT_DIR := $(BUILD)/npt-unit
NPT_UNIT_JOBS ?= $(or $(DV_JOBS),4)
NPT_UNIT_RTL := rtl/bn_pkg.sv rtl/bn_beat_if.sv rtl/bn_npt_alloc_if.sv rtl/bn_cfg_if.sv \
  rtl/bn_ram_1p.sv rtl/bn_clk_gate.sv rtl/bn_npt_timer.sv rtl/bn_npt_tags.sv \
  rtl/bn_npt_ingress.sv rtl/bn_npt_cbuf.sv rtl/bn_npt_drain.sv rtl/bn_npt.sv rtl/bn_npt_chk.sv
NPT_UNIT_CHK := dv/chk/bn_npt_prop_chk.sv
NPT_UNIT_TB := dv/unit/npt/tb_npt.sv dv/unit/npt/npt_tests.svh

# The simulation takes a second, so the C++ is built without optimization. Each
# build carries coverage, and make coverage reads the data files of these runs.
# OPT_SLOW is left empty, which is -O0 as well, so that the two precompiled
# headers get separate ccache entries and the mutant builds find the objects.
NPT_UNIT_FLAGS := --binary --assert --timing -O1 -j 2 -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW= OPT_GLOBAL=-O0" --top-module tb_npt -Idv/unit/npt \
  --coverage-line --coverage-user
NPT_UNIT_COV := dv/coverage/bn_cov.vlt dv/coverage/bn_cov.sv

# Parameter sets, each a separate build
NPT_UNIT_CONFIGS := tags8 tags64 tags128 narrow
NPT_UNIT_PARAMS_tags8 := -GNUM_TAGS=8 -GRUN_THROUGHPUT=0
NPT_UNIT_PARAMS_tags64 := -GNUM_TAGS=64
NPT_UNIT_PARAMS_tags128 := -GNUM_TAGS=128
NPT_UNIT_PARAMS_narrow := -GNUM_TAGS=8 -GDATA_W=128 -GRUN_THROUGHPUT=0
NPT_UNIT_LOGS := $(foreach config,$(NPT_UNIT_CONFIGS),$(NPT_UNIT_DIR)/$(config)/run.log)

.PHONY: test-npt npt-unit-builds npt-unit-runs

$(NPT_UNIT_DIR)/%/Vtb_npt: $(NPT_UNIT_RTL) $(NPT_UNIT_CHK) $(NPT_UNIT_TB) $(NPT_UNIT_COV)
	@echo "test-npt: building $*"
	@mkdir -p $(@D)
	@verilator $(NPT_UNIT_FLAGS) $(NPT_UNIT_PARAMS_$*) --Mdir $(@D) -o Vtb_npt \
	  dv/coverage/bn_cov.vlt $(NPT_UNIT_RTL) $(NPT_UNIT_CHK) dv/coverage/bn_cov.sv dv/unit/npt/tb_npt.sv \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

# Run one build, keeping its log and coverage data
$(NPT_UNIT_DIR)/%/run.log: $(NPT_UNIT_DIR)/%/Vtb_npt dv/unit/npt/npt.mk
	@echo "test-npt: running $*"
	@rm -f $@ $(@D)/run.dat
	@cd $(@D) && ./Vtb_npt +verilator+seed+1 +verilator+coverage+file+run.dat > run.log.part 2>&1; \
	  mv run.log.part run.log

npt-unit-builds: $(foreach config,$(NPT_UNIT_CONFIGS),$(NPT_UNIT_DIR)/$(config)/Vtb_npt)

npt-unit-runs: $(NPT_UNIT_LOGS)

# Build every configuration before the first run, then run them side by side and add up the results
test-npt:
	@rm -f $(NPT_UNIT_LOGS)
	@$(MAKE) --no-print-directory -f dv/unit/npt/npt.mk -j$(NPT_UNIT_JOBS) BUILD=$(BUILD) npt-unit-builds
	@$(MAKE) --no-print-directory -f dv/unit/npt/npt.mk -j$(NPT_UNIT_JOBS) BUILD=$(BUILD) npt-unit-runs
	@pass=0; fail=0; \
	for config in $(NPT_UNIT_CONFIGS); do \
	  echo "test-npt: results of $$config"; \
	  log=$(NPT_UNIT_DIR)/$$config/run.log; \
	  grep -E '^(running|PASS|FAIL|  )' $$log; \
	  result=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -1); \
	  if [ -z "$$result" ]; then \
	    echo "test-npt: $$config stopped early"; \
	    grep -m5 -E 'Assertion|Error|error' $$log; \
	    fail=$$((fail + 1)); \
	  else \
	    pass=$$((pass + $$(echo $$result | cut -d' ' -f1))); \
	    fail=$$((fail + $$(echo $$result | cut -d' ' -f3))); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
