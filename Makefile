# Bernina-NTB build targets

SHELL := /bin/bash
BUILD ?= build
export TMPDIR := /tmp

# Cache the C++ compiles of Verilator builds in the build folder, when ccache is installed.
# The mutant builds share the cache, so the paths are taken relative to the tree and the
# generated headers count even when they are newer than the compile.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

RTL_FILES := $(shell sed 's/\#.*//' rtl/bn_top.f)
LINT_CONFIGS := default small large macro
LINT_PARAMS_default :=
LINT_PARAMS_small := -GNUM_TAGS=8 -GNUM_SEGS=4 -GNUM_RIDS=8
LINT_PARAMS_large := -GNUM_TAGS=128 -GNUM_SEGS=64 -GNUM_RIDS=64

# Lint the macro branches at the reduced synthesis size, with the platform models
LINT_PARAMS_macro := -DSYNTHESIS -GDATA_W=128 -GCBUF_BYTES=8192 -GNUM_TAGS=8 -GNUM_SEGS=4 -GNUM_RIDS=8
LINT_FILES_macro := dv/gl/fakeram7_models.v dv/gl/fakeregfile_models.v dv/gl/asap7_icg.v

.PHONY: all lint test elab clean

all: lint test elab

include dv/regmap/regmap.mk
include dv/unit/npt/npt.mk
include dv/dv.mk
include dv/coverage/coverage.mk
include formal/formal.mk
include model/model.mk
include syn/syn.mk
include dv/mutants/mutants.mk
include dv/mutants/eqy/eqy.mk

test: test-regmap test-npt test-top

# Lint each shipped build with Verilator -Wall and slang
lint: $(addprefix lint-,$(LINT_CONFIGS))

lint-%:
	@mkdir -p $(BUILD)/lint
	@echo "lint: verilator -Wall, $* configuration"
	verilator --lint-only -Wall --top-module bn_top $(LINT_PARAMS_$*) rtl/bn_lint.vlt $(LINT_FILES_$*) \
	  $(RTL_FILES) > $(BUILD)/lint/verilator_$*.log 2>&1 || { cat $(BUILD)/lint/verilator_$*.log; exit 1; }
	@echo "lint: slang, $* configuration"
	slang --top bn_top $(LINT_PARAMS_$*) $(LINT_FILES_$*) $(RTL_FILES) > $(BUILD)/lint/slang_$*.log 2>&1 \
	  || { cat $(BUILD)/lint/slang_$*.log; exit 1; }
	@grep -q "0 errors, 0 warnings" $(BUILD)/lint/slang_$*.log \
	  || { cat $(BUILD)/lint/slang_$*.log; echo "lint: slang reported warnings"; exit 1; }
	@echo "lint: $* configuration clean"

# Read the whole design in Yosys and check for latches, loops and bad nets
elab:
	@mkdir -p $(BUILD)/elab
	yosys -l $(BUILD)/elab/yosys.log -s syn/elab.ys > /dev/null
	@echo "elab: passed"

clean:
	rm -rf $(BUILD)
