# Line, branch and cover point coverage: make coverage

COV_BUILD := $(BUILD)/coverage
COV_JOBS ?= $(DV_JOBS)

# Data files of the test-top and test-npt runs
COV_TOP_RESULTS := $(filter-out $(DV_BUILD)/ref/%,$(DV_RESULTS))
COV_DATA := $(COV_TOP_RESULTS:.result=.dat) $(NPT_UNIT_LOGS:.log=.dat)

.PHONY: coverage cov-runs

# Reuse the runs of a test-top or test-npt started in the same make, and never run beside them
coverage: | $(filter all test test-top test-npt,$(MAKECMDGOALS))
	@rm -rf $(COV_BUILD)
	@mkdir -p $(COV_BUILD)
	@echo "coverage: $(words $(COV_DATA)) runs of test-top and test-npt, missing ones run with $(COV_JOBS) jobs"
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(COV_JOBS) cov-runs
	@for file in $(COV_DATA); do \
	  test -s $$file || { echo "coverage: FAILED $$file is missing"; exit 1; }; \
	done
	@echo "coverage: top-level tests $$(cat $(COV_TOP_RESULTS) | grep -c '^PASSED') passed," \
	  "$$(cat $(COV_TOP_RESULTS) | grep -vc '^PASSED') not passed"
	@dv/coverage/report.sh $(COV_BUILD) $(COV_DATA) | tee $(COV_BUILD)/report.txt; exit $${PIPESTATUS[0]}

cov-runs: $(COV_TOP_RESULTS) $(NPT_UNIT_LOGS)
