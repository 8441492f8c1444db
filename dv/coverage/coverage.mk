# Line, branch and cover point coverage: make coverage

COV_BUILD := $(BUILD)/coverage
COV_JOBS ?= $(shell nproc)
COV_FLAGS := --coverage-line --coverage-user
COV_SOURCES := dv/coverage/bn_cov.vlt dv/coverage/bn_cov.sv

# The sweep simulations take seconds, so their C++ is built without optimization
COV_CXX_FAST := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
$(foreach c,$(filter-out default,$(DV_CONFIGS)),$(eval COV_CXX_$(c) := $(COV_CXX_FAST)))

# Shipped RTL, without the package, the interfaces and the checkers
COV_RTL := $(filter-out rtl/bn_pkg.sv %_if.sv %_chk.sv,$(RTL_FILES))

# Data files of the top-level runs, the same list and seeds as test-top
COV_TOP_DATA := $(foreach c,$(DV_CONFIGS),$(foreach r,$(DV_RUNS_$(c)),$(COV_BUILD)/$(c)/$(call dv_word,$(r),1).dat))
COV_UNIT_DATA := $(foreach c,$(NPT_UNIT_CONFIGS),$(COV_BUILD)/npt-$(c)/run.dat)

.PHONY: coverage cov-data

coverage:
	@mkdir -p $(COV_BUILD)
	@rm -f $(COV_TOP_DATA) $(COV_UNIT_DATA) $(COV_BUILD)/merged.dat
	@python3 dv/coverage/cov_report.py --exclusions dv/coverage/bn_cov.vlt --check-exclusions
	@echo "coverage: $(words $(COV_TOP_DATA)) top-level runs and $(words $(COV_UNIT_DATA)) unit runs, $(COV_JOBS) jobs"
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(COV_JOBS) cov-data
	@echo "coverage: merging"
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_TOP_DATA) $(COV_UNIT_DATA)
	verilator_coverage --report summary $(COV_BUILD)/merged.dat > $(COV_BUILD)/summary.txt
	@rm -rf $(COV_BUILD)/annotated
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat \
	  > $(COV_BUILD)/annotate.log
	@grep -h '^FAILED' $(COV_TOP_DATA:.dat=.result) || true
	@echo "coverage: top-level tests $$(cat $(COV_TOP_DATA:.dat=.result) | grep -c '^PASSED') passed," \
	  "$$(cat $(COV_TOP_DATA:.dat=.result) | grep -c '^FAILED') failed"
	@python3 dv/coverage/cov_report.py --summary $(COV_BUILD)/summary.txt \
	  --covers dv/coverage/bn_cov.sv --exclusions dv/coverage/bn_cov.vlt \
	  --files $(COV_RTL) --top $(COV_TOP_DATA) --unit $(COV_UNIT_DATA) | tee $(COV_BUILD)/report.txt; \
	  exit $${PIPESTATUS[0]}

cov-data: $(COV_TOP_DATA) $(COV_UNIT_DATA)

# One instrumented build per parameter set of the top-level testbench
define COV_BUILD_RULE
$(COV_BUILD)/$(1)/Vbn_tb_top: $(DV_TB_DEPS) $(RTL_FILES) $$(DV_CHK_FILES) $(COV_SOURCES)
	@rm -rf $$(@D)
	@mkdir -p $$(@D)
	@echo "coverage: build $(1)"
	@$(DV_VERILATOR) $(COV_FLAGS) $(COV_CXX_$(1)) --top-module bn_tb_top $(DV_PARAMS_$(1)) --Mdir $$(@D) \
	  dv/coverage/bn_cov.vlt $(RTL_FILES) $$(DV_CHK_FILES) dv/coverage/bn_cov.sv $(DV_TB_FILES) \
	  dv/tb/bn_tb_top.sv \
	  > $$(@D)/build.log 2>&1 || { tail -20 $$(@D)/build.log; echo "coverage: build $(1) failed"; exit 1; }
endef

# A run that writes no data file fails the target, a failing test only loses its pass line
define COV_RUN_RULE
$(COV_BUILD)/$(1)/$(2).dat: $(COV_BUILD)/$(1)/Vbn_tb_top
	@echo "coverage: run $(1) $(2) seed $(3)"
	@rm -f $$@ $(COV_BUILD)/$(1)/$(2).result
	@cd $(COV_BUILD)/$(1) && stdbuf -oL ./Vbn_tb_top \
	  +TEST=$(subst +,$(dv_comma),$(4)) +SEED=$(3) +LIMIT_US=$(or $(DV_LIMIT_$(2)),$(DV_LIMIT_US)) \
	  +VECTORS=$(CURDIR)/dv/tests/cases/xlat_vectors.hex $(DV_ARGS_$(2)) $(DV_ARGS_$(1)_$(2)) \
	  +verilator+coverage+file+$(2).dat > $(2).log 2>&1 || true
	@for t in $(subst +, ,$(4)); do \
	  if grep -q "^PASSED $$$$t$$$$" $(COV_BUILD)/$(1)/$(2).log; \
	  then echo "PASSED $(1) $$$$t"; else echo "FAILED $(1) $$$$t ($(COV_BUILD)/$(1)/$(2).log)"; fi; \
	done > $(COV_BUILD)/$(1)/$(2).result
	@test -s $$@ || { echo "coverage: run $(1) $(2) wrote no coverage data"; exit 1; }
	@echo "coverage: run $(1) $(2) done, $$$$(grep -c '^PASSED' $(COV_BUILD)/$(1)/$(2).result) passed"
endef

# The bn_npt unit testbench, built as test-npt builds it
define COV_UNIT_RULE
$(COV_BUILD)/npt-$(1)/Vtb_npt: $(NPT_UNIT_RTL) $(NPT_UNIT_TB) $(COV_SOURCES)
	@rm -rf $$(@D)
	@mkdir -p $$(@D)
	@echo "coverage: build npt $(1)"
	@verilator $(NPT_UNIT_FLAGS) $(COV_FLAGS) $(NPT_UNIT_PARAMS_$(1)) --Mdir $$(@D) -o Vtb_npt \
	  dv/coverage/bn_cov.vlt $(NPT_UNIT_RTL) dv/coverage/bn_cov.sv dv/unit/npt/tb_npt.sv \
	  > $$(@D)/build.log 2>&1 || { tail -20 $$(@D)/build.log; echo "coverage: build npt $(1) failed"; exit 1; }

$(COV_BUILD)/npt-$(1)/run.dat: $(COV_BUILD)/npt-$(1)/Vtb_npt
	@echo "coverage: run npt $(1)"
	@rm -f $$@
	@cd $$(@D) && ./Vtb_npt +verilator+seed+1 +verilator+coverage+file+run.dat > run.log 2>&1 || true
	@test -s $$@ || { echo "coverage: run npt $(1) wrote no coverage data"; exit 1; }
	@echo "coverage: run npt $(1) done, $$$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$(@D)/run.log | tail -1)"
endef

$(foreach c,$(DV_CONFIGS),$(eval $(call COV_BUILD_RULE,$(c))))
$(foreach c,$(DV_CONFIGS),$(foreach r,$(DV_RUNS_$(c)),$(eval $(call COV_RUN_RULE,$(c),$(call dv_word,$(r),1),$(call dv_word,$(r),2),$(call dv_word,$(r),3)))))
$(foreach c,$(NPT_UNIT_CONFIGS),$(eval $(call COV_UNIT_RULE,$(c))))
