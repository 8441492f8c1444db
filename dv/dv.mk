# Top-level testbench: make test-top

DV_BUILD := $(BUILD)/dv
DV_JOBS ?= $(shell nproc)
DV_LIMIT_US ?= 1500

DV_TB_FILES := dv/tb/bn_tb_side_if.sv dv/tb/bn_tb_pkg.sv
DV_TB_DEPS := $(DV_TB_FILES) $(wildcard dv/tb/*.svh dv/tests/*.svh) dv/tb/bn_tb_top.sv
DV_CHK_FILES = $(wildcard rtl/bn_*_chk.sv)
DV_VERILATOR := verilator -j 4 --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
  -Wno-lint -Wno-style -O2 -MAKEFLAGS OPT_FAST=-O2 --x-assign unique --x-initial unique -y rtl \
  -Irtl -Idv/tb -Idv/tests

# Parameter sets, each a separate build
DV_CONFIGS := default segs4 segs64 rids8 rids64
DV_PARAMS_default :=
DV_PARAMS_segs4 := -GNUM_SEGS=4
DV_PARAMS_segs64 := -GNUM_SEGS=64
DV_PARAMS_rids8 := -GNUM_RIDS=8
DV_PARAMS_rids64 := -GNUM_RIDS=64

# Simulations of each build as name:seed:tests, tests joined by +. Tests that
# need forwarded reads share one simulation, because every run first waits out
# the read quarantine that follows reset.
DV_RUNS_default := posted:11:posted cross_4k:15:cross_4k perf:19:perf power:25:power \
  regs:24:regs reset_mid:18:reset_mid credits:27:credits \
  reads:20:xlat_vectors+window_end+rid_miss+poison+cfg_b2b+reads+read_perf+tags_busy+rid_rewrite+l1_reads+link_down
DV_RUNS_SWEEP := sweep:31:posted+cross_4k+window_end+rid_miss+cfg_b2b
DV_RUNS_segs4 := $(DV_RUNS_SWEEP)
DV_RUNS_segs64 := $(DV_RUNS_SWEEP)
DV_RUNS_rids8 := $(DV_RUNS_SWEEP)
DV_RUNS_rids64 := $(DV_RUNS_SWEEP)

# The throughput tests run with the clocks 0.5% apart. The sweeps skip the
# read quarantine, so their reads are expected to end in UR.
DV_ARGS_perf := +A_PERIOD_NS=2.222 +B_PERIOD_NS=2.233
DV_ARGS_reads := +A_PERIOD_NS=2.233 +B_PERIOD_NS=2.222
DV_ARGS_sweep := +NO_READ_WAIT

# Simulated time limits in microseconds, past which a run fails
DV_LIMIT_reads := 14000

dv_word = $(word $(2),$(subst :, ,$(1)))
dv_comma := ,

DV_RESULTS := $(DV_BUILD)/ref/ref_xlat.result \
  $(foreach c,$(DV_CONFIGS),$(foreach r,$(DV_RUNS_$(c)),$(DV_BUILD)/$(c)/$(call dv_word,$(r),1).result))

.PHONY: test-top dv-results

test-top:
	@mkdir -p $(DV_BUILD)
	@rm -f $(DV_RESULTS)
	@echo "test-top: $(words $(DV_RESULTS)) simulations in $(words $(DV_CONFIGS)) builds, $(DV_JOBS) jobs"
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(DV_JOBS) dv-results
	@passed=$$(cat $(DV_RESULTS) | grep -c '^PASSED'); \
	  failed=$$(cat $(DV_RESULTS) | grep -c '^FAILED'); \
	  grep -h '^FAILED' $(DV_RESULTS) || true; \
	  grep -h '^MEASURE' $(DV_BUILD)/*/*.log 2>/dev/null | sort || true; \
	  echo "$$passed passed, $$failed failed"; \
	  test $$failed -eq 0

dv-results: $(DV_RESULTS)

# Reference model against the translation vectors, no design needed
$(DV_BUILD)/ref/Vbn_tb_ref_check: $(DV_TB_DEPS) dv/tb/bn_tb_ref_check.sv dv/tests/cases/xlat_vectors.hex
	@mkdir -p $(@D)
	@echo "build ref"
	@$(DV_VERILATOR) --top-module bn_tb_ref_check --Mdir $(@D) rtl/bn_pkg.sv $(DV_TB_FILES) \
	  dv/tb/bn_tb_ref_check.sv > $(@D)/build.log 2>&1 || echo "build ref failed, see $(@D)/build.log"

$(DV_BUILD)/ref/ref_xlat.result: $(DV_BUILD)/ref/Vbn_tb_ref_check
	@if [ -x $< ] && $< > $(@D)/ref_xlat.log 2>&1 && grep -q '^PASSED ref_xlat' $(@D)/ref_xlat.log; \
	  then echo "PASSED ref_xlat" | tee $@; else echo "FAILED ref_xlat ($(@D)/ref_xlat.log)" | tee $@; fi

# One Verilator build per parameter set
define DV_BUILD_RULE
$(DV_BUILD)/$(1)/Vbn_tb_top: $(DV_TB_DEPS) $(RTL_FILES) $$(DV_CHK_FILES)
	@rm -rf $$(@D)
	@mkdir -p $$(@D)
	@echo "build $(1)"
	@$(DV_VERILATOR) --top-module bn_tb_top $(DV_PARAMS_$(1)) --Mdir $$(@D) $(RTL_FILES) \
	  $$(DV_CHK_FILES) $(DV_TB_FILES) dv/tb/bn_tb_top.sv > $$(@D)/build.log 2>&1 \
	  || echo "build $(1) failed, see $$(@D)/build.log"
endef

# One simulation per run, and a test without its own PASSED line has failed
define DV_RUN_RULE
$(DV_BUILD)/$(1)/$(2).result: $(DV_BUILD)/$(1)/Vbn_tb_top
	@echo "run $(1) $(2) seed $(3): $(subst +, ,$(4))"
	@rm -f $$@
	@if [ -x $$< ]; then (cd $(DV_BUILD)/$(1) && stdbuf -oL ./Vbn_tb_top \
	  +TEST=$(subst +,$(dv_comma),$(4)) +SEED=$(3) +LIMIT_US=$(or $(DV_LIMIT_$(2)),$(DV_LIMIT_US)) \
	  +VECTORS=$(CURDIR)/dv/tests/cases/xlat_vectors.hex $(DV_ARGS_$(2)) > $(2).log 2>&1); fi; \
	for t in $(subst +, ,$(4)); do \
	  if grep -q "^PASSED $$$$t$$$$" $(DV_BUILD)/$(1)/$(2).log 2>/dev/null; \
	  then echo "PASSED $(1) $$$$t" | tee -a $$@; \
	  else echo "FAILED $(1) $$$$t ($(DV_BUILD)/$(1)/$(2).log)" | tee -a $$@; fi; \
	done
endef

$(foreach c,$(DV_CONFIGS),$(eval $(call DV_BUILD_RULE,$(c))))
$(foreach c,$(DV_CONFIGS),$(foreach r,$(DV_RUNS_$(c)),$(eval $(call DV_RUN_RULE,$(c),$(call dv_word,$(r),1),$(call dv_word,$(r),2),$(call dv_word,$(r),3)))))
