# Mutant equivalence runs: make mutants-eqy
#
# Each row is applied to a copy of its file, and eqy compares the copy with
# the original through dv/mutants/eqy/<file>.eqy. A waived row must prove
# equivalent. A control row is a killed fault in the same file and must fail,
# so a setup that cannot tell two designs apart fails the target.

SHELL := /bin/bash
BUILD ?= build
EQY_BUILD := $(BUILD)/mutants-eqy
EQY_EQUAL := m20 m21
EQY_CONTROL := m16

.PHONY: mutants-eqy

mutants-eqy: $(foreach id,$(EQY_EQUAL) $(EQY_CONTROL),$(EQY_BUILD)/$(id).result)
	@cat $^
	@! grep -qv '^PASSED' $^

# Apply the row where its old text stands, or at the nearest same line within 30 lines
$(EQY_BUILD)/%.result: dv/mutants/mutants.tsv $(wildcard dv/mutants/eqy/*) $(RTL_FILES)
	@rm -rf $(EQY_BUILD)/$* && mkdir -p $(EQY_BUILD)/$*/mutant
	@ln -s $(CURDIR)/rtl $(CURDIR)/dv $(EQY_BUILD)/$*/
	@IFS=$$'\t' read -r _ file line _ old new _ < <(awk -F'\t' '$$1 == "$*"' dv/mutants/mutants.tsv); \
	at=$$(awk -v old="$$old" -v line=$$line '{ sub(/^ */, "") } $$0 == old { d = NR - line; if (d < 0) d = -d; \
	  if (d <= 30 && (best == "" || d < bestd)) { best = NR; bestd = d } } END { print best }' $$file); \
	config=dv/mutants/eqy/$$(basename $$file .sv).eqy; \
	echo "mutants-eqy: $* $$file:$$at with $$config"; \
	[ -n "$$at" ] && [ -f $$config ] || { echo "FAILED $* (no line or no eqy config)" > $@; exit 0; }; \
	NEW=$$new awk -v line=$$at 'NR == line { match($$0, /^ */); $$0 = substr($$0, 1, RLENGTH) ENVIRON["NEW"] } 1' \
	  $$file > $(EQY_BUILD)/$*/mutant/$$(basename $$file); \
	(cd $(EQY_BUILD)/$* && eqy -j 2 -d run $(CURDIR)/$$config > eqy.log 2>&1); \
	if [ -f $(EQY_BUILD)/$*/run/PASS ]; then verdict=equivalent; \
	elif [ -f $(EQY_BUILD)/$*/run/FAIL ]; then verdict=different; else verdict="no verdict"; fi; \
	case "$(filter $*,$(EQY_EQUAL)) $$verdict" in \
	  "$* equivalent" | " different") echo "PASSED $* $$verdict" > $@ ;; \
	  *) echo "FAILED $* $$verdict (see $(EQY_BUILD)/$*/eqy.log)" > $@ ;; \
	esac
