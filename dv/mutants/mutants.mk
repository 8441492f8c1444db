# Mutant run: make mutants
#
# Every row of dv/mutants/mutants.tsv is applied to its own copy of the tree
# and run against its test. MUTANT_JOBS and MUTANT_LIMIT (seconds of wall
# clock per row) can be set on the command line.

MUTANT_JOBS ?= $(shell nproc)
MUTANT_LIMIT ?= 1500

mutants:
	@MUTANT_BUILD=$(BUILD)/mutants MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_LIMIT=$(MUTANT_LIMIT) dv/mutants/run.sh
