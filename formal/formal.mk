# Formal proofs with SymbiYosys

FORMAL_DIR := $(abspath $(BUILD))/formal
FORMAL_TIMEOUT ?= 1800
FORMAL_RUNS := bn_ord:reach bn_ord:one_clock bn_ord:two_clock bn_ord:stopped_clock bn_ord:contain \
               bn_npt:reach bn_npt:tags bn_npt:contain

.PHONY: formal

# Every run must end with the status its sby file expects. A failed, undecided or
# timed-out run fails the target. A reach run expects a counterexample, so it
# fails when the traffic it looks for cannot happen within its depth.
formal:
	@mkdir -p $(FORMAL_DIR)
	@pass=0; fail=0; \
	for run in $(FORMAL_RUNS); do \
	  file=$${run%%:*}; task=$${run##*:}; name=$${file}_$$task; \
	  echo "formal: $$file $$task"; \
	  start=$$(date +%s); \
	  (cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$$name $$file.sby $$task) \
	    > $(FORMAL_DIR)/$$name.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  mode=$$(grep -o 'mode [a-z]*' $(FORMAL_DIR)/$$name/config.sby 2>/dev/null | head -1); \
	  depth=$$(grep -o 'depth [0-9]*' $(FORMAL_DIR)/$$name/config.sby 2>/dev/null | head -1); \
	  if [ $$rc -eq 0 ] && grep -q 'DONE (' $(FORMAL_DIR)/$$name.log; then \
	    echo "formal: $$file $$task passed, $$mode $$depth, $$secs s"; pass=$$((pass + 1)); \
	  else \
	    echo "formal: $$file $$task FAILED (rc $$rc), see $(FORMAL_DIR)/$$name.log"; \
	    grep -h 'failed assertion\|summary: engine\|DONE' $(FORMAL_DIR)/$$name.log | tail -3; \
	    fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
