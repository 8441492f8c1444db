# Line, branch and cover point coverage: make coverage

COV_BUILD := $(BUILD)/coverage
COV_JOBS ?= $(DV_JOBS)

# Data files of the test-top and test-npt runs
COV_TOP_RESULTS := $(filter-out $(DV_BUILD)/ref/%,$(DV_RESULTS))
COV_DATA := $(COV_TOP_RESULTS:.result=.dat) $(NPT_UNIT_LOGS:.log=.dat)

.PHONY: coverage cov-runs

# Reuse the runs of a test-top or test-npt started in the same make, and never run beside them
coverage: | $(filter all test test-top test-npt,$(MAKECMDGOALS))
	@mkdir -p $(COV_BUILD)
	@rm -f $(COV_BUILD)/merged.dat $(COV_BUILD)/summary.txt $(COV_BUILD)/user.dat
	@python3 dv/coverage/cov_report.py --exclusions dv/coverage/bn_cov.vlt
	@echo "coverage: $(words $(COV_DATA)) runs of test-top and test-npt, missing ones run with $(COV_JOBS) jobs"
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(COV_JOBS) cov-runs
	@for file in $(COV_DATA); do \
	  test -s $$file || { echo "coverage: FAILED $$file is missing"; exit 1; }; \
	done
	@echo "coverage: top-level tests $$(cat $(COV_TOP_RESULTS) | grep -c '^PASSED') passed," \
	  "$$(cat $(COV_TOP_RESULTS) | grep -vc '^PASSED') not passed"
	@echo "coverage: merging"
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_DATA)
	verilator_coverage --report summary $(COV_BUILD)/merged.dat | tee $(COV_BUILD)/summary.txt
	verilator_coverage --filter-type user --write $(COV_BUILD)/user.dat $(COV_BUILD)/merged.dat
	@rm -rf $(COV_BUILD)/annotated
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat \
	  > $(COV_BUILD)/annotate.log
	@python3 dv/coverage/cov_report.py --exclusions dv/coverage/bn_cov.vlt \
	  --summary $(COV_BUILD)/summary.txt --user $(COV_BUILD)/user.dat --covers dv/coverage/bn_cov.sv \
	  | tee $(COV_BUILD)/report.txt; exit $${PIPESTATUS[0]}

cov-runs: $(COV_TOP_RESULTS) $(NPT_UNIT_LOGS)
