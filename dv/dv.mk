# Top-level testbench: make test-top

DV_BUILD := $(BUILD)/dv
DV_JOBS ?= $(shell nproc)
DV_LIMIT_US ?= 1500
DV_KNOWN := dv/tests/known_issues.txt

DV_TB_FILES := dv/tb/bn_tb_side_if.sv dv/tb/bn_tb_pkg.sv
DV_TB_DEPS := $(DV_TB_FILES) $(wildcard dv/tb/*.svh dv/tests/*.svh) dv/tb/bn_tb_top.sv
DV_CHK_FILES = $(wildcard rtl/bn_*_chk.sv) dv/chk/bn_ord_prop_chk.sv dv/chk/bn_npt_prop_chk.sv
DV_VERILATOR := verilator -j 2 --binary --timing --assert --timescale 1ns/1ps -Wno-fatal \
  -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique -y rtl \
  -Irtl -Idv/tb -Idv/tests

# Every build carries line, branch and user coverage and the test plan's cover
# points, so make coverage reads the data files of the test-top runs
DV_COVERAGE := --coverage-line --coverage-user
DV_COV_FILES := dv/coverage/bn_cov.vlt dv/coverage/bn_cov.sv

# Build the model code at -O1. It compiles in less than half the time of -O2 with
# coverage on, and the long random and throughput runs still run about five times
# faster than at -O0. The model functions are split at 1,000 statements, because
# the alias walk of GCC grows faster than linearly with function size. The split
# takes about half off the compile and leaves the runs as fast.
DV_SPLIT := --output-split-cfuncs 1000
DV_CXX := $(DV_SPLIT) -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Build the plain and narrow sets and the reference check at -O0 as one translation
# unit, because their runs are short and the build is most of their time. One unit
# parses the model header once, where a split build makes two precompiled headers.
DV_CXX_O0 := $(DV_SPLIT) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 VM_PARALLEL_BUILDS=0"
DV_CXX_plain := $(DV_CXX_O0)
DV_CXX_narrow := $(DV_CXX_O0)

# Parameter sets, each a separate build. The small and large builds sweep the
# tag, segment and requester-ID counts together. Every build but plain shortens
# the completion timeout, because the post-reset read quarantine lasts 8 ticks
# of it (10 ms at the reset value). The plain build keeps every default to
# check that value, and its sweep skips the quarantine, so its reads end in UR.
DV_FAST_TIMEOUT := -GCPL_TIMEOUT_RESET=64
DV_CONFIGS := default small large plain
DV_PARAMS_default := $(DV_FAST_TIMEOUT)
DV_PARAMS_small := -GNUM_TAGS=8 -GNUM_SEGS=4 -GNUM_RIDS=8 $(DV_FAST_TIMEOUT)
DV_PARAMS_large := -GNUM_TAGS=128 -GNUM_SEGS=64 -GNUM_RIDS=64 $(DV_FAST_TIMEOUT)
DV_PARAMS_plain :=

# The min build sets every queue depth to the smallest the specification allows, for the
# local containment bound. It is not in DV_CONFIGS: make DV_CONFIGS=min test-top runs it.
DV_PARAMS_min := -GP_HDR_DEPTH=4 -GP_DATA_BEATS=16 -GNP_DEPTH=8 -GCPL_HDR_DEPTH=6 \
  -GCPL_DATA_BEATS=12 $(DV_FAST_TIMEOUT)

# Reads refused as the far link goes down, from each side, with the clocks 0.5% apart and
# with either clock 25% slower than the other
DV_RUNS_REFUSAL := refusal:64:refusal_window+refusal_window_ba \
  refusal_slow_a:65:refusal_window+refusal_window_ba refusal_slow_b:66:refusal_window+refusal_window_ba
DV_ARGS_refusal_slow_a := +A_PERIOD_NS=2.778 +B_PERIOD_NS=2.222
DV_ARGS_refusal_slow_b := +A_PERIOD_NS=2.222 +B_PERIOD_NS=2.778

# Simulations of each build as name:seed:tests, tests joined by +
DV_RUNS_default := posted:11:posted cross_4k:15:cross_4k perf:19:perf power:25:power \
  regs:24:regs reset_mid:18:reset_mid credits:27:credits \
  xlat:20:xlat_vectors+window_end+rid_miss cfg:20:poison+cfg_b2b reads:20:reads+rid_rewrite \
  read_perf:20:read_perf tags_busy:20:tags_busy link:20:l1_reads+link_down \
  arrival:41:np_arrival ido:42:ido_held+ido_fill ido_fast:43:ido_fill \
  down:44:split_down+down_owed timeout:45:cpl_timeout+read_leak \
  peer:46:peer_reads_full+bme_clear+msix l1:48:l1_doorbell gaps:49:idle_gaps \
  ro_cpl:51:ro_cpl+cpl_reg_mix stopped:52:stopped_clock power_mixed:53:power_mixed \
  reset_first:54:reset_first_cycle held_edge:55:reset_held_edge \
  down_drain:56:down_drain reset_skew:57:reset_first_cycle+reset_held_edge \
  l1_offsets:58:l1_every_offset \
  reg_upper:52:reg_upper \
  l1_peer_reset:53:l1_peer_reset cpl_flush:54:cpl_flush \
  np_discard:55:np_discard cpl_flush_short:56:cpl_flush_short \
  credit_tight:57:credit_tight cpl_glitch:58:cpl_glitch gen_burst:59:gen_burst \
  cpl_glitch_short:60:cpl_glitch_short rr_np_credit:61:rr_np_credit cpl_gap_down:62:cpl_gap_down \
  stopped_reset:63:stopped_reset $(DV_RUNS_REFUSAL) \
  stopped_handshake:65:stopped_handshake hold_late_header:66:hold_late_header \
  egress_bme_held:67:egress_bme_held timeout_at_port:68:timeout_at_port
DV_RUNS_SWEEP := sweep:31:posted+cross_4k+window_end+rid_miss+cfg_b2b
DV_RUNS_small := $(DV_RUNS_SWEEP) tags:47:cpl_timeout+read_leak+tags_busy+reads \
  reset_first:54:reset_first_cycle+reset_held_edge stopped_reset:63:stopped_reset \
  timeout_at_port:68:timeout_at_port egress_requester_down:69:egress_requester_down
DV_RUNS_large := $(DV_RUNS_SWEEP) tags:50:cpl_timeout+tags_busy+reads \
  reset_first:54:reset_first_cycle+reset_held_edge
DV_RUNS_plain := $(DV_RUNS_SWEEP) timeout_reset:33:cpl_timeout_reset
DV_RUNS_min := $(DV_RUNS_SWEEP) down_drain:56:down_drain down:44:split_down+down_owed \
  link:20:link_down flush:54:cpl_flush+np_discard+cpl_flush_short refusal:64:refusal_window

# Cycle rules of requests that meet, both directions, with the clocks 0.5% apart in the small build
DV_RUNS_MEET := meet:81:meet_cpl_down+meet_timeout_down+meet_timeout_bme+meet_timeout_discard
DV_RUNS_default += $(DV_RUNS_MEET)
DV_RUNS_small += $(DV_RUNS_MEET)
DV_ARGS_small_meet = $(DV_SKEW_AB)

# The narrow build runs at DATA_W 128, where a write of the largest payload has 32 beats
DV_CONFIGS += narrow
DV_PARAMS_narrow := -GDATA_W=128 $(DV_FAST_TIMEOUT)
DV_RUNS_narrow := posted:11:posted hold_late_header:66:hold_late_header \
  review_malformed:83:review_cpl_malformed+review_cpl_overlong+review_cpl_split_malformed

# The macro build sets SYNTHESIS, so the ordering data arrays run as tiled fakeregfile
# macros, the completion buffer as fakeram macros and the clock gates as ICG cells, each
# through its model in dv/gl. tx_stall, posted, reads, perf and the random runs stall TX
# inside TLPs while a beat waits in the read register of a data array.
DV_GL_MODELS := dv/gl/fakeram7_models.v dv/gl/fakeregfile_models.v dv/gl/asap7_icg.v
DV_CONFIGS += macro
DV_PARAMS_macro := -DSYNTHESIS $(DV_FAST_TIMEOUT) $(DV_GL_MODELS)
DV_RUNS_macro := posted:11:posted reads:20:reads+ro_cpl stall:21:tx_stall perf:19:perf \
  read_perf:20:read_perf power:25:power power_mixed:53:power_mixed random13:113:random \
  random14:114:random
DV_ARGS_random13 := +RANDOM_CYCLES=40000
DV_ARGS_random14 = $(DV_SKEW_AB) +RANDOM_CYCLES=40000
$(DV_BUILD)/macro/Vbn_tb_top: $(DV_GL_MODELS)

# The npdeep build runs the refusal runs at NP_DEPTH 32, four times the smallest depth,
# because the parameter table sets no largest. make DV_CONFIGS=npdeep test-top runs it,
# outside CI.
DV_PARAMS_npdeep := -GNP_DEPTH=32 $(DV_FAST_TIMEOUT)
DV_RUNS_npdeep := $(DV_RUNS_REFUSAL)

# Random mixed traffic on fixed seeds, with clocks apart in some runs. The large
# build runs fewer cycles to stay within about a minute per seed.
DV_RUNS_RANDOM_default := random1:101:random random2:102:random random3:103:random \
  random4:104:random random5:105:random random6:106:random
DV_RUNS_RANDOM_small := random7:107:random random8:108:random random9:109:random
DV_RUNS_RANDOM_large := random10:110:random random11:111:random random12:112:random
DV_RUNS_default += $(DV_RUNS_RANDOM_default)
DV_RUNS_small += $(DV_RUNS_RANDOM_small)
DV_RUNS_large += $(DV_RUNS_RANDOM_large)

# Transmit port, generated completions and L1 permit. The power-up with one side's clock
# stopped runs from four random initial states of every flop, two with each side stopped.
DV_RUNS_default += cpl_held_l1:71:cpl_held_l1 tx_ready_pulse:72:tx_ready_pulse \
  ur_cpl_types:73:ur_cpl_types ep_read:74:ep_read l1_hyst_raise:75:l1_hyst_raise \
  l1_peer_unclocked:76:l1_peer_unclocked l1_unclocked_2:77:l1_peer_unclocked \
  l1_unclocked_3:78:l1_peer_unclocked l1_unclocked_4:79:l1_peer_unclocked \
  reset_held_writes:80:reset_held_writes
DV_ARGS_l1_peer_unclocked := +verilator+rand+reset+2 +verilator+seed+76
DV_ARGS_l1_unclocked_2 := +verilator+rand+reset+2 +verilator+seed+77
DV_ARGS_l1_unclocked_3 := +verilator+rand+reset+2 +verilator+seed+78 +UNCLOCKED_SIDE=0
DV_ARGS_l1_unclocked_4 := +verilator+rand+reset+2 +verilator+seed+79 +UNCLOCKED_SIDE=0
DV_ARGS_random2 = $(DV_SKEW_AB)
DV_ARGS_random5 := +A_PERIOD_NS=2.211 +B_PERIOD_NS=2.233
DV_ARGS_random8 = $(DV_SKEW_AB)
DV_ARGS_random10 := +RANDOM_CYCLES=60000
DV_ARGS_random11 := +A_PERIOD_NS=2.222 +B_PERIOD_NS=2.233 +RANDOM_CYCLES=60000
DV_ARGS_random12 := +RANDOM_CYCLES=60000

# Short runs of the transmit unit's held-request rules for the mutant rows: the bus master
# enable, a requester that goes down, a completion held off the port as the link goes to L1,
# and writes of several beats dropped by the bus master enable
DV_RUNS_default += egress_bme_short:81:egress_bme_short requester_down_ready:82:requester_down_ready \
  cpl_withdrawn_l1:83:cpl_withdrawn_l1
DV_RUNS_default += egress_bme_long:89:egress_bme_long egress_bme_long_ready:90:egress_bme_long_ready

# Design review cases at the transmit port and on the completion path
DV_RUNS_default += review_b2b:81:review_tx_back_to_back review_credit:82:review_credit_window \
  review_malformed:83:review_cpl_malformed review_flush:84:review_flush_offsets \
  review_orphan:85:review_orphan_late review_timeout:86:review_timeout_flush \
  review_overlong:87:review_cpl_overlong review_split:88:review_cpl_split_malformed

# Rules of the specification that the tests above leave unchecked: controller configuration
# inputs, BAR sizes, the error report queue, read order, register byte enables, tags, and the
# local containment bound while the other side still writes a TLP with gaps between its beats,
# and the same write met by the shortest link down, delivered or dropped whole
DV_RUNS_default += rules:91:tag_order+cfg_ports+bar_sizes+err_overflow+np_order+reg_bytes
DV_RUNS_default += drain_gapped:94:drain_gapped drain_gapped_short:95:drain_gapped_short
DV_RUNS_narrow += drain_gapped_short:95:drain_gapped_short

# Classification of malformed and locked completions, the requester-ID table, register reset
# values and the beat and ready rules of both ports
DV_RUNS_default += rules_port:95:malformed_kinds+cpl_lock_poison+rid_lowest+tx_beats+rx_ready_hold+rx_ready_other+table_hold+reset_values

# One random seed with the knobs at their edges, the clocks at 455 and 360 MHz
DV_RUNS_default += random_edge:4021:random
DV_ARGS_random_edge := +RANDOM_STRESS +RANDOM_STOP_CLOCK +A_PERIOD_NS=2.198 +B_PERIOD_NS=2.778
DV_RUNS_small += rules:92:tag_order+bar_sizes+reg_bytes
DV_RUNS_large += rules:93:tag_order+bar_sizes+reg_bytes

# L1 permit while a read of a side's hosts is owed. The default build runs it with the clocks
# equal, 0.5% apart, and at 455 and 360 MHz each way round, the small build with the clocks apart
DV_OWED_TESTS := owed_peer_read+owed_bar2_read+owed_hyst0+owed_peer_writes
DV_RUNS_default += owed:91:$(DV_OWED_TESTS) owed_skew:96:$(DV_OWED_TESTS) \
  owed_fast_a:97:$(DV_OWED_TESTS) owed_fast_b:98:$(DV_OWED_TESTS)
DV_RUNS_small += owed_skew:96:$(DV_OWED_TESTS) owed_fast_a:97:$(DV_OWED_TESTS) \
  owed_fast_b:98:$(DV_OWED_TESTS)
DV_RUNS_narrow += owed:91:owed_bar2_read
DV_ARGS_owed_skew = $(DV_SKEW_AB)
DV_ARGS_owed_fast_a := +A_PERIOD_NS=2.198 +B_PERIOD_NS=2.777
DV_ARGS_owed_fast_b := +A_PERIOD_NS=2.777 +B_PERIOD_NS=2.198

# Accesses of one side's hosts to that side's own scratchpads leave the other side idle and
# asleep. The default build runs them at the owed tests' clock settings, the small build with
# the clocks apart and the narrow build one direction with the clocks equal.
DV_OWN_TESTS := own_regs_idle+own_regs_idle_ba
DV_RUNS_default += own:131:$(DV_OWN_TESTS) own_skew:132:$(DV_OWN_TESTS) \
  own_fast_a:133:$(DV_OWN_TESTS) own_fast_b:134:$(DV_OWN_TESTS)
DV_RUNS_small += own_skew:132:$(DV_OWN_TESTS)
DV_RUNS_narrow += own:131:own_regs_idle
DV_ARGS_own_skew = $(DV_SKEW_AB)
DV_ARGS_own_fast_a := +A_PERIOD_NS=2.198 +B_PERIOD_NS=2.777
DV_ARGS_own_fast_b := +A_PERIOD_NS=2.777 +B_PERIOD_NS=2.198

# Requests toward a side that wait in the crossing for its credits withhold its L1 permit
DV_RUNS_default += busy_credit:135:busy_credit

# More seeds outside CI: make test-random SEEDS=N runs seeds 1000 and up on the default
# build. SEED_FIRST moves the first seed, RANDOM_CONFIG picks another build of DV_CONFIGS,
# and RANDOM_ARGS adds plusargs (the clock periods), with RANDOM_NAME naming the runs apart.
SEEDS ?= 4
SEED_FIRST ?= 1000
RANDOM_CONFIG ?= default
RANDOM_NAME ?= seed
DV_RANDOM_ARGS_large := +RANDOM_CYCLES=60000
RANDOM_ARGS ?=
DV_RANDOM_MORE = $(foreach n,$(shell seq $(SEED_FIRST) $$(($(SEED_FIRST) + $(SEEDS) - 1))),$(RANDOM_NAME)$(n):$(n):random)
DV_RANDOM_RESULTS = $(foreach r,$(DV_RANDOM_MORE),$(DV_BUILD)/$(RANDOM_CONFIG)/$(call dv_word,$(r),1).result)

# The throughput and read tests run with the clocks 0.5% apart
DV_SKEW_AB := +A_PERIOD_NS=2.233 +B_PERIOD_NS=2.222
DV_ARGS_perf := +A_PERIOD_NS=2.222 +B_PERIOD_NS=2.233
DV_ARGS_xlat := $(DV_SKEW_AB)
DV_ARGS_cfg := $(DV_SKEW_AB)
DV_ARGS_reads := $(DV_SKEW_AB)
DV_ARGS_read_perf := $(DV_SKEW_AB)
DV_ARGS_tags_busy := $(DV_SKEW_AB)
DV_ARGS_link := $(DV_SKEW_AB)
DV_ARGS_ido_fast := +A_PERIOD_NS=2.211 +B_PERIOD_NS=2.222
DV_ARGS_reset_skew := $(DV_SKEW_AB)
DV_ARGS_refusal := $(DV_SKEW_AB)
DV_ARGS_plain_sweep := +NO_READ_WAIT
DV_ARGS_plain_timeout_reset := +NO_READ_WAIT

# Requests that stay at their own side leave the other side idle in L0 and in L1. The default
# build runs them with the clocks equal and 0.5% apart, the small build with its short tables.
DV_STAY_TESTS := stay_regs+stay_refused+stay_types+stay_malformed+stay_cpl+stay_quarantine
DV_RUNS_default += stay:121:$(DV_STAY_TESTS) stay_skew:122:$(DV_STAY_TESTS)
DV_RUNS_small += stay:121:$(DV_STAY_TESTS)
DV_ARGS_stay_skew = $(DV_SKEW_AB)

# Reads of a side across its link down and return, with the other side's clock stopped at
# points through the down
DV_RUNS_default += down_orphan:7:down_return_first+down_peer_stopped

# Non-posted requests of a side whose link goes down, in the default build and in the reduced
# build at the sizes of the synthesis runs. The reads taken after the return also run with
# either clock at 455 MHz and the other at 360 MHz. The reduced build takes its completion
# buffer size through the gate-level comparison's bind, and its runs pass the queue depths
# to the tests for the local containment bound.
DV_ORPHAN_TESTS := orphan_read+orphan_bme+orphan_peer+orphan_return
DV_REDUCED_DEPTHS := P_HDR_DEPTH=4 P_DATA_BEATS=40 CPL_HDR_DEPTH=6 CPL_DATA_BEATS=40
DV_CONFIGS += reduced
DV_PARAMS_reduced := -GDATA_W=128 -GNUM_TAGS=8 -GNUM_SEGS=4 -GNUM_RIDS=8 -GNP_DEPTH=8 \
  $(addprefix -G,$(DV_REDUCED_DEPTHS)) $(DV_FAST_TIMEOUT) +define+BN_GL_CBUF_BYTES=8192 \
  dv/gl/bn_gl_rtl_sizes.sv
DV_RUNS_reduced := orphan:141:$(DV_ORPHAN_TESTS)
DV_ARGS_reduced_orphan := $(addprefix +,$(DV_REDUCED_DEPTHS))
DV_RUNS_default += orphan:141:$(DV_ORPHAN_TESTS) orphan_fast_a:142:orphan_return \
  orphan_fast_b:143:orphan_return
DV_ARGS_orphan_fast_a := +A_PERIOD_NS=2.198 +B_PERIOD_NS=2.777
DV_ARGS_orphan_fast_b := +A_PERIOD_NS=2.777 +B_PERIOD_NS=2.198
$(DV_BUILD)/reduced/Vbn_tb_top: dv/gl/bn_gl_rtl_sizes.sv

# A forwarded write cut between beats by a link down of its egress side, for the shortest
# down the controller may make, a few cycles more, and 4 cycles
DV_RUNS_default += down_cut_posted:151:down_cut_posted

# Downs of a side that start and end while the other side's clock is stopped, in the default
# build and in the reduced build, whose run passes its queue depths for the containment bound
DV_STOPDOWN_TESTS := stopdown_cpl+stopdown_owed+stopdown_event+stopdown_four
DV_RUNS_default += stopdown:161:$(DV_STOPDOWN_TESTS)
DV_RUNS_reduced += stopdown:161:$(DV_STOPDOWN_TESTS)
DV_ARGS_reduced_stopdown := $(addprefix +,$(DV_REDUCED_DEPTHS))

# Every down of a side reaches the other side: a read outstanding on the other side's link
# across downs of 1 cycle and of 2 to 4 cycles, and four downs in a row with reads outstanding,
# queued and taken between them, in rows of long and mixed downs and in a row of downs of 1 to
# 3 cycles, run 48 times with its first down 0 to 47 cycles later. The default build runs them
# with the clocks equal, 0.5% apart and at 455 and 360 MHz both ways, the small build with the
# clocks apart. short_down_one runs first, so its rounds with x B keep the times, and so the
# clock phases at the down, that they had at the start of short_down_seen.
DV_DOWNS_TESTS := short_down_one+short_down_seen+downs_in_row+downs_in_row_short
DV_RUNS_default += downs:161:$(DV_DOWNS_TESTS) downs_skew:162:$(DV_DOWNS_TESTS) \
  downs_fast_a:163:$(DV_DOWNS_TESTS) downs_fast_b:164:$(DV_DOWNS_TESTS)
DV_RUNS_small += downs_skew:162:$(DV_DOWNS_TESTS)
DV_ARGS_downs_skew = $(DV_SKEW_AB)
DV_ARGS_downs_fast_a := +A_PERIOD_NS=2.198 +B_PERIOD_NS=2.777
DV_ARGS_downs_fast_b := +A_PERIOD_NS=2.777 +B_PERIOD_NS=2.198

# Answers toward a side that the other side was about to hand on as its clock stopped, with
# that side's down starting and ending in the stop, in the default and reduced builds
DV_STALE_TESTS := stale_peer_read+stale_cpl_data+stale_owed_sweep
DV_RUNS_default += stale:171:$(DV_STALE_TESTS)
DV_RUNS_reduced += stale:171:$(DV_STALE_TESTS)
DV_ARGS_reduced_stale := $(addprefix +,$(DV_REDUCED_DEPTHS))

dv_word = $(word $(2),$(subst :, ,$(1)))

DV_RESULTS := $(DV_BUILD)/ref/ref_xlat.result \
  $(foreach c,$(DV_CONFIGS),$(foreach r,$(DV_RUNS_$(c)),$(DV_BUILD)/$(c)/$(call dv_word,$(r),1).result))

.PHONY: test-top dv-results

test-top:
	@mkdir -p $(DV_BUILD)
	@rm -f $(DV_RESULTS) $(DV_RESULTS:.result=.dat)
	@echo "test-top: $(words $(DV_RESULTS)) simulations in $(words $(DV_CONFIGS)) builds, $(DV_JOBS) jobs"
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(DV_JOBS) dv-results
	@grep -h '^MEASURE' $(DV_BUILD)/*/*.log 2>/dev/null | sort || true
	@dv/tests/summary.sh $(DV_KNOWN) $(DV_RESULTS)

# Start the random runs first, so that a parallel make does not end on one of them
dv-results: $(filter $(DV_BUILD)/%/random%.result,$(DV_RESULTS)) $(DV_RESULTS)

# Reference model against the translation vectors, no design needed
$(DV_BUILD)/ref/Vbn_tb_ref_check: $(DV_TB_DEPS) dv/tb/bn_tb_ref_check.sv dv/tests/cases/xlat_vectors.hex
	@mkdir -p $(@D)
	@echo "build ref"
	@$(DV_VERILATOR) $(DV_CXX_O0) --top-module bn_tb_ref_check --Mdir $(@D) rtl/bn_pkg.sv $(DV_TB_FILES) \
	  dv/tb/bn_tb_ref_check.sv > $(@D)/build.log 2>&1 || echo "build ref failed, see $(@D)/build.log"

$(DV_BUILD)/ref/ref_xlat.result: $(DV_BUILD)/ref/Vbn_tb_ref_check
	@if [ -x $< ] && $< > $(@D)/ref_xlat.log 2>&1 && grep -q '^PASSED ref_xlat' $(@D)/ref_xlat.log; \
	  then echo "PASSED ref ref_xlat" | tee $@; \
	  else echo "BROKEN ref ref_xlat ($(@D)/ref_xlat.log)" | tee $@; fi

# One Verilator build per parameter set
define DV_BUILD_RULE
$(DV_BUILD)/$(1)/Vbn_tb_top: $(DV_TB_DEPS) $(RTL_FILES) $$(DV_CHK_FILES) $(DV_COV_FILES)
	@rm -rf $$(@D)
	@mkdir -p $$(@D)
	@echo "build $(1)"
	@TIMEFORMAT="build $(1): %0R s, %0U s user, %0S s system"; time { \
	  $(DV_VERILATOR) $(DV_COVERAGE) $(or $(DV_CXX_$(1)),$(DV_CXX)) --top-module bn_tb_top $(DV_PARAMS_$(1)) \
	  --Mdir $$(@D) dv/coverage/bn_cov.vlt $(RTL_FILES) $$(DV_CHK_FILES) dv/coverage/bn_cov.sv \
	  $(DV_TB_FILES) dv/tb/bn_tb_top.sv > $$(@D)/build.log 2>&1 \
	  || echo "build $(1) failed, see $$(@D)/build.log"; } 2>&1
	@sed -n 's/^- Verilator: Walltime [0-9.]* s (\(.*\)); cpu \([0-9.]*\) s.*/build $(1): verilation \2 CPU-s, wall times \1 s/p' \
	  $$(@D)/build.log
endef

# One simulation per run
define DV_RUN_RULE
$(DV_BUILD)/$(1)/$(2).result: $(DV_BUILD)/$(1)/Vbn_tb_top dv/dv.mk dv/tests/run_sim.sh \
  dv/tests/cases/xlat_vectors.hex
	@echo "run $(1) $(2) seed $(3): $(subst +, ,$(4))"
	@dv/tests/run_sim.sh $(DV_BUILD)/$(1) $(1) $(2) $(3) $(subst +,$(dv_comma),$(4)) \
	  $(or $(DV_LIMIT_$(2)),$(DV_LIMIT_US)) +VECTORS=$(CURDIR)/dv/tests/cases/xlat_vectors.hex \
	  $(DV_ARGS_$(2)) $(DV_ARGS_$(1)_$(2))
endef

.PHONY: test-random dv-random-results

test-random:
	@mkdir -p $(DV_BUILD)
	@rm -f $(DV_RANDOM_RESULTS)
	@echo "test-random: $(SEEDS) seeds from $(SEED_FIRST) on the $(RANDOM_CONFIG) build, $(DV_JOBS) jobs"
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(DV_JOBS) dv-random-results
	@dv/tests/summary.sh $(DV_KNOWN) $(DV_RANDOM_RESULTS)

dv-random-results: $(DV_RANDOM_RESULTS)

dv_comma := ,
$(foreach c,$(DV_CONFIGS),$(eval $(call DV_BUILD_RULE,$(c))))
$(foreach c,$(DV_CONFIGS),$(foreach r,$(DV_RUNS_$(c)),$(eval $(call DV_RUN_RULE,$(c),$(call dv_word,$(r),1),$(call dv_word,$(r),2),$(call dv_word,$(r),3)))))
$(foreach r,$(DV_RANDOM_MORE),$(eval DV_ARGS_$(call dv_word,$(r),1) := $(DV_RANDOM_ARGS_$(RANDOM_CONFIG)) $(RANDOM_ARGS)))
$(foreach r,$(DV_RANDOM_MORE),$(eval $(call DV_RUN_RULE,$(RANDOM_CONFIG),$(call dv_word,$(r),1),$(call dv_word,$(r),2),$(call dv_word,$(r),3))))
