# Murphi models of the ordering protocol, run outside CI

MODEL_DIR := $(BUILD)/model
MODEL_TIMEOUT ?= 300
MODEL_CC := cc -O2 -mcx16
MODEL_FIXES := ARRIVAL_BYPASS MISS_P_BARRIER PEND_EQUAL PEND_ON_SENT

.PHONY: model

# Each model must finish clean within the time limit. Each fix of the
# selection model is then turned off once, and that run must find its
# counterexample, so the model keeps catching the faults the fixes remove.
model:
	@command -v rumur >/dev/null || { apt-get update && apt-get install -y rumur; }
	@mkdir -p $(MODEL_DIR)
	@pass=0; fail=0; \
	run() { \
	  name=$$1; src=$$2; expect=$$3; \
	  echo "model: $$name"; \
	  if ! rumur --output $(MODEL_DIR)/$$name.c $$src > $(MODEL_DIR)/$$name.gen.log 2>&1 || \
	     ! $(MODEL_CC) -o $(MODEL_DIR)/$$name $(MODEL_DIR)/$$name.c -lpthread; then \
	    echo "model: $$name FAILED to build"; fail=$$((fail + 1)); return; \
	  fi; \
	  start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$$name > $(MODEL_DIR)/$$name.log 2>&1; rc=$$?; \
	  secs=$$(( $$(date +%s) - start )); \
	  states=$$(grep -o '[0-9]* states' $(MODEL_DIR)/$$name.log | tail -1); \
	  if [ $$rc -eq 124 ]; then \
	    echo "model: $$name FAILED, past $(MODEL_TIMEOUT) s"; fail=$$((fail + 1)); \
	  elif [ $$expect = clean ] && [ $$rc -eq 0 ] && grep -q 'No error found' $(MODEL_DIR)/$$name.log; then \
	    echo "model: $$name passed, $$states in $$secs s"; pass=$$((pass + 1)); \
	  elif [ $$expect = error ] && [ $$rc -ne 0 ] && grep -q 'error trace' $(MODEL_DIR)/$$name.log; then \
	    echo "model: $$name found its counterexample as expected, $$states in $$secs s"; pass=$$((pass + 1)); \
	  else \
	    echo "model: $$name FAILED, see $(MODEL_DIR)/$$name.log"; fail=$$((fail + 1)); \
	  fi; \
	}; \
	run bn_msgs model/bn_msgs.m clean; \
	run bn_ord_sel model/bn_ord_sel.m clean; \
	for fix in $(MODEL_FIXES); do \
	  sed "s/^  $$fix: 1;/  $$fix: 0;/" model/bn_ord_sel.m > $(MODEL_DIR)/bn_ord_sel_no_$$fix.m; \
	  run bn_ord_sel_no_$$fix $(MODEL_DIR)/bn_ord_sel_no_$$fix.m error; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
