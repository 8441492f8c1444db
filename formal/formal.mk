# Formal proofs with SymbiYosys

FORMAL_DIR := $(abspath $(BUILD))/formal
# Each run gets 1,800 CPU-s, well over the 400 CPU-s of the two-clock run of bn_ord.
# formal/run.sh counts CPU time, because on a loaded machine that run has taken over
# 1,800 s of wall clock.
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS ?= 2
FORMAL_KNOWN := dv/tests/known_issues.txt
FORMAL_RUNS := bn_ord:two_clock bn_ord:cover bn_ord:one_clock bn_ord:stopped_clock bn_ord:contain \
               bn_ord:hold bn_ord:legal_one bn_ord:legal_contain bn_ord:legal_hold bn_ord:legal_cover \
               bn_ord:owed bn_ord:owed_contain bn_ord:owed_cover bn_ord:owed_legal \
               bn_ord:busy bn_ord:busy_cover bn_ord:busy_hold bn_ord:down bn_ord:down_cover \
               bn_ord:level bn_ord:level_cover \
               bn_ord_hold:cover bn_ord_hold:cover_two bn_ord_hold:recover_wr bn_ord_hold:recover_rd \
               bn_ord_hold:single bn_ord_hold:one_clock \
               bn_ord_hold:single_two bn_ord_hold:two_clock bn_ord_hold:stopped_clock \
               bn_catch:register bn_catch:reset bn_catch:cover bn_catch:cover_register bn_catch:short \
               bn_npt:cover bn_npt:tags bn_npt:age bn_npt:contain \
               bn_ord_drain:queues bn_ord_drain:long \
               bn_npt_drain:refuse bn_npt_drain:cover
# Runs outside CI, because each takes from minutes to hours of one core: the drain
# bound of each bn_ord lane from the cycle the link goes down, the check that those
# start states include long drains, the deep two-clock runs, the handshake bound
# with two clocks and no depth limit, the bn_ord runs at the smallest header queues
# of the parameter table that do not fit the CI time, the busy status of bn_ord
# with two clocks, and the link-down discard of bn_ord four cycles deeper than in CI
FORMAL_DEEP_RUNS := bn_ord_drain:bound_cpl bn_ord_drain:short bn_ord_drain:bound_pn \
                    bn_ord:deep_two bn_ord:deep_cover bn_ord_hold:duration \
                    bn_ord:legal_two bn_ord:legal_stopped bn_ord:busy_two bn_ord:down_deep
FORMAL_DEEP_TIMEOUT ?= 28800
FORMAL_RESULTS := $(foreach r,$(FORMAL_RUNS),$(FORMAL_DIR)/$(subst :,_,$(r)).result)
FORMAL_DEEP_RESULTS := $(foreach r,$(FORMAL_DEEP_RUNS),$(FORMAL_DIR)/$(subst :,_,$(r)).result)

.PHONY: formal formal-results formal-deep formal-deep-results

# Every run must end with the status its sby file expects. A failed, undecided
# or timed-out run fails the target, and so does a run that left no result.
# A run listed in the known issues as FILE_TASK may end with a counterexample
# and is then counted apart, but never with an error or a time-out. The runs go
# on after a failure so that the summary lists all of them.
formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_RESULTS)
	@echo "formal: $(words $(FORMAL_RUNS)) runs, $(FORMAL_JOBS) at a time, $(FORMAL_TIMEOUT) CPU-s each"
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(FORMAL_JOBS) formal-results || true
	@echo "formal: summary"
	@pass=0; fail=0; known=0; \
	for result in $(FORMAL_RESULTS); do \
	  name=$$(basename $$result .result); \
	  if grep -q '^PASSED' $$result 2>/dev/null; then pass=$$((pass + 1)); \
	  elif grep -q 'sby FAIL,' $$result 2>/dev/null && grep -q "^$$name " $(FORMAL_KNOWN); then \
	    known=$$((known + 1)); echo "known issue: $$name"; \
	  else fail=$$((fail + 1)); fi; \
	  cat $$result 2>/dev/null || echo "MISSING $$result"; \
	done; \
	echo "$$pass passed, $$known known issues, $$fail failed"; \
	[ $$fail -eq 0 ]

# Start the longest runs first, so that the last of them does not run alone. In CPU
# time these took 440, 322, 195, 151, 143 and 119 s in the last CI run on two cores.
FORMAL_FIRST := bn_ord:two_clock bn_ord_hold:one_clock bn_ord_hold:single bn_ord_drain:queues \
                bn_ord:stopped_clock bn_ord:one_clock
formal-results: $(filter $(foreach r,$(FORMAL_FIRST),$(FORMAL_DIR)/$(subst :,_,$(r)).result),$(FORMAL_RESULTS)) \
                $(FORMAL_RESULTS)

formal-deep:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DEEP_RESULTS)
	@echo "formal-deep: $(words $(FORMAL_DEEP_RUNS)) runs, $(FORMAL_JOBS) at a time, $(FORMAL_DEEP_TIMEOUT) CPU-s each"
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(FORMAL_JOBS) \
	  FORMAL_TIMEOUT=$(FORMAL_DEEP_TIMEOUT) formal-deep-results || true
	@pass=0; fail=0; \
	for result in $(FORMAL_DEEP_RESULTS); do \
	  if grep -q '^PASSED' $$result 2>/dev/null; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	  cat $$result 2>/dev/null || echo "MISSING $$result"; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

formal-deep-results: $(FORMAL_DEEP_RESULTS)

# One rule per run, always rerun
define FORMAL_RUN_RULE
$(FORMAL_DIR)/$(1)_$(2).result: FORCE_FORMAL
	@formal/run.sh $(1) $(2) $(FORMAL_DIR) $(FORMAL_TIMEOUT)
endef

.PHONY: FORCE_FORMAL
FORCE_FORMAL:

$(foreach r,$(FORMAL_RUNS) $(FORMAL_DEEP_RUNS),$(eval $(call FORMAL_RUN_RULE,$(word 1,$(subst :, ,$(r))),$(word 2,$(subst :, ,$(r))))))
