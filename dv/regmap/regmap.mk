# Register header test

BUILD ?= build

REGMAP_DIR := $(BUILD)/regmap
REGMAP_SV := dv/regmap/regmap.vlt rtl/bn_pkg.sv rtl/bn_cfg_if.sv dv/regmap/bn_regmap_test.sv
REGMAP_OBJ := $(abspath $(REGMAP_DIR))/bn_regmap_dpi.o
REGMAP_BIN := $(REGMAP_DIR)/obj/Vbn_regmap_test

.PHONY: test-regmap

# Compile the header as plain C, link it into the test, run it and require a clean summary
test-regmap:
	@echo "test-regmap: checking that every header macro is in the test table"
	@missing=0; \
	for name in $$(sed -n 's/^#define \(BN_NTB_[A-Z0-9_]*\).*/\1/p' sw/bn_ntb_regs.h); do \
	  if [ "$$name" != BN_NTB_REGS_H ] && ! grep -q "$$name\b" dv/regmap/bn_regmap_dpi.c; then \
	    echo "FAIL $$name is not in dv/regmap/bn_regmap_dpi.c"; missing=1; \
	  fi; \
	done; \
	test $$missing = 0
	@echo "test-regmap: compiling the header in C"
	@mkdir -p $(REGMAP_DIR)
	cc -std=c11 -pedantic -Wall -Wextra -Werror -Isw -c dv/regmap/bn_regmap_dpi.c -o $(REGMAP_OBJ)
	@echo "test-regmap: building in $(REGMAP_DIR)"
	verilator --binary --assert -Wall --top-module bn_regmap_test --Mdir $(REGMAP_DIR)/obj \
	  $(REGMAP_SV) $(REGMAP_OBJ) > $(REGMAP_DIR)/build.log 2>&1 \
	  || { cat $(REGMAP_DIR)/build.log; exit 1; }
	@echo "test-regmap: running"
	@{ $(REGMAP_BIN) +verilator+quiet; echo $$? > $(REGMAP_DIR)/status; } | tee $(REGMAP_DIR)/run.log
	@test "$$(cat $(REGMAP_DIR)/status)" = 0
	@tail -n 1 $(REGMAP_DIR)/run.log | grep -Eq '^[1-9][0-9]* passed, 0 failed$$'
