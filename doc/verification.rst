=========================
Bernina-NTB test plan
=========================

Bernina-NTB is verified at four levels. A directed and random top-level
testbench drives both sides through controller models and checks every TLP,
register access and sideband event against a transaction-level reference model
written from the Bernina-NTB interface specification. The tag tracker and
completion buffer (bn_npt) have a unit testbench of their own. SymbiYosys
proves ordering, ownership and bounded progress of bn_ord and bn_npt at small
sizes, and two Murphi models check the ordering protocol itself. Coverage of
the RTL and of the cover points below is collected from the two testbenches.

Every check is started by a make target from the top of the repository, and
all outputs go under ``build/``.

============== ================================================================ ==========================
Target         What it runs                                                     Passes when
============== ================================================================ ==========================
test-top       Top-level tests, four parameter builds                           Every unlisted test passes
test-npt       bn_npt unit tests, four parameter builds                         Every build ends with 0 failed
test           test-regmap, test-npt and test-top
formal         SymbiYosys proofs of bn_ord and bn_npt                           Every run ends in PASS
model          Murphi models, outside CI                                        Clean runs clean, fix-off runs fail
coverage       test-top and test-npt runs, instrumented                         Lines and branches at least 90%, every cover point hit
============== ================================================================ ==========================

Top-level tests
===============

The testbench (``dv/tb``) contains a controller model per side, with credit
return, backpressure, link-state changes and a completer of configurable
latency, a scoreboard and the reference model. Tests live in
``dv/tests/bn_tests.svh``. Each simulation runs one or more tests in turn on a
fixed seed, and every simulation runs as its own make job. A test has passed
only if its own ``PASSED`` line appears in the log.

The top-level tests run in four builds. The default build has the default
parameters, small has 8 tags, 4 segments and 8 requester-ID entries, large has
128, 64 and 64, and these three set CPL_TIMEOUT_RESET to 64 so that the read
quarantine after reset lasts about 512 cycles. The plain build keeps every
parameter at its default and checks the reset value of CPL_TIMEOUT. The
throughput, translation and read tests run with the two clocks 0.5% apart.

=================== ================================================================================
Test                Checks
=================== ================================================================================
posted              Writes of every size through BAR2 and BAR4 both ways, random gaps, a 512-byte burst
cross_4k            Requests crossing a 4 KB boundary are malformed and dropped
perf                Posted throughput and latency at link rate, clocks 0.5% apart, TX backpressure
power               Clock enable duty at 10% load, L1 permit after the last TLP, wake by a write and a doorbell
regs                Register reads, doorbells after data writes, masked doorbells, peer scratchpads
reset_mid           Reset of each side under traffic and an access in the first cycle after release
credits             Largest legal credit limits and a slow credit return
xlat_vectors        Translated headers against vectors made with cocotbext-pcie
window_end          Requests that end at or past a window's end
rid_miss            Requester-ID table miss with the check on and off
poison              Poisoned writes under both policies, poisoned register writes
cfg_b2b             Table, limit and enable writes followed at once by traffic that uses them
reads               Reads of every size split at 64 bytes, zero-length reads after writes, mixed traffic
read_perf           512-byte reads at 1.5 us completer latency reach 90% of the link's completion rate
tags_busy           Every tag in use, then a 300-write burst that passes the waiting reads, IDO and plain reads
rid_rewrite         Requester-ID table rewrite with IDO completions behind queued writes
l1_reads            No L1 permit while a read of the side's hosts is outstanding
link_down           Link down at side B with reads outstanding, traffic toward the down side, link return
np_arrival          A read released at every offset around the send of the last posted write
ido_held            IDO read and completion behind a write of their requester held at the TX port, table hit and miss
ido_fill            One-dword writes of one requester fill the posted queue, then an IDO read, also with the clocks skewed
split_down          Last part of a split completion after the requester's link went down, and a late completion after the original tag was reused
down_owed           Link down with completions owed to a requester whose completion ready is low, then a new read
cpl_timeout         Completion timeout on every tag, late completions dropped and counted, then normal reads
read_leak           Failed and unaligned reads, then a burst that needs every tag and line
peer_reads_full     Peer register reads from both hosts while both completion readies are low
bme_clear           Bus master enable clear at the egress side, writes dropped and counted, internal operations delivered
msix                MSI-X coalescing, masked doorbells, a doorbell behind data writes
l1_doorbell         A doorbell, a write and a completion at every offset of the controller's L1 entry
idle_gaps           Idle gaps of 0 to 40 cycles between TLPs on every channel with clock gating
cpl_timeout_reset   Reset value of CPL_TIMEOUT in the plain build
=================== ================================================================================

The small, large and plain builds also run posted, cross_4k, window_end,
rid_miss and cfg_b2b, and small and large repeat the tag tests. A test listed
in ``dv/tests/known_issues.txt`` still runs and prints its result, but its
failure does not fail the target.

bn_npt unit tests
=================

``make test-npt`` builds ``dv/unit/npt/tb_npt.sv`` with 8, 64 and 128 tags
and with a 128-bit data bus at 8 tags, and runs every test of
``dv/unit/npt/npt_tests.svh`` in each build. The bound bn_npt assertions are on
throughout.

==================== ===========================================================================
Test                 Checks
==================== ===========================================================================
small_reads          1, 2 and 3-byte, zero-length and partial last-dword reads, split and unsplit
large_reads          Reads up to 4 KB split at every 64 bytes
interleaved          Completions of several tags interleaved
all_tags_busy        Requests wait with every tag in use and go on as tags free
buffer_full          Requests wait for completion-buffer space with tags free
status               Busy and held status outputs
unexpected           Completions for unused or quarantined tags, and oversized ones, are dropped and reported
timeout_race         A completion arriving in the cycle of its read's timeout
late_after_timeout   A late completion after a timeout finds its tag quarantined
leak_then_burst      Many failed and unaligned reads, then a burst that needs the whole buffer
link_down            Link-down flush synthesizes UR completions for every outstanding read
requester_down       Completions of an absent requester are discarded and tags freed
reset_owed           Reset with completions still owed
random_backpressure  Random output backpressure
throughput           512-byte reads against a completer 1.5 us away at link rate (64 and 128 tags)
chaos                Random reads, completions, link drops, requester departures and resets
==================== ===========================================================================

Formal proofs
=============

``make formal`` runs SymbiYosys on the harnesses in ``formal/`` at 4 tags, 4
segments and a narrow data bus. All runs are bounded model checks, and each
reports the depth it reached.

========== ============= ===== ===========================================================================
Harness    Task          Depth Properties
========== ============= ===== ===========================================================================
bn_ord     reach         34    Expected to fail: two P, one NP and one Cpl leave, so the proofs see traffic
bn_ord     one_clock     39    P leave once and in order, NP and Cpl wait for the P they must follow, P never waits on NP
bn_ord     two_clock     54    The same with two asynchronous clocks
bn_ord     stopped_clock 50    A read half never runs against a write half whose clock has not run since reset
bn_ord     contain       38    Local containment ends within the specification's bound after the link goes down
bn_npt     reach         24    Expected to fail: completions are stored and drained
bn_npt     tags          32    Tags granted from the free list and freed exactly once, owned and free tags add up
bn_npt     contain       32    Owed completions delivered within stored lines plus NUM_TAGS ready cycles after link down
========== ============= ===== ===========================================================================

The proofs run with bn_ord's QUIET_CYCLES at 2, because the default quiet
period would put the first TLP beyond every reachable depth. The contain task
of bn_ord does not reach its bound (104 cycles at the proof size) within depth
38, so that bound is checked in simulation only. The two-clock task sees its
first posted TLP leave at step 52.

The same properties are written as concurrent SVA in ``dv/chk`` for
simulation.

Murphi models
=============

``make model`` runs the two models of ``model/`` with rumur. It is not part of
CI.

=========== ====================================================================================
Model       Checks
=========== ====================================================================================
bn_msgs     Reads and writes from side A to side B through both ordering units, bn_npt and B's link
bn_ord_sel  The egress selection pipeline cycle by cycle, with plain, IDO and RO entries
=========== ====================================================================================

Each fix of the selection model (ARRIVAL_BYPASS, MISS_P_BARRIER, PEND_EQUAL,
PEND_ON_SENT) is then turned off once, and that run must find its
counterexample.

Coverage
========

``make coverage`` rebuilds the top-level testbench in its four parameter sets
and the bn_npt unit testbench in its four, with Verilator's line, branch and
user coverage. It runs the same simulations as test-top and test-npt, with the
same seeds and arguments, and merges their data files with
``verilator_coverage``. A test that fails still contributes the coverage it
gathered up to the failure, because the coverage builds let ``$fatal`` end the
simulation normally. As in test-top, a simulation still stops at its first
failure. A run that writes no data file fails the target, and test results are
listed but do not decide it.

Figures are counted over the shipped RTL, that is every file of
``rtl/bn_top.f`` except the package, the interfaces and the checkers. A line is
a source line of a procedural statement that Verilator instruments (continuous
assignments carry no points), and a branch is one arm of an ``if`` or of a
conditional operator. Verilator makes one copy of a point for every parameter
set and generate instance, and the report folds the copies, so a line or arm
is hit when any copy of it is. The totals of the raw points are checked
against ``verilator_coverage --report summary`` before anything is printed.
The target fails when the line or branch total is under 90%, when any cover
point below was never hit, or when a figure cannot be computed. The script
``dv/coverage/cov_report.py`` prints one row per file, the total and the cover
point counts, and the whole report is kept in ``build/coverage/report.txt``.
You can find the annotated sources in ``build/coverage/annotated``, where every
line with an unhit point starts with ``%``.

Exclusions
----------

Exclusions are ``coverage_off`` entries of ``dv/coverage/bn_cov.vlt``. Each
has its reason in the comment above it and the text expected on its first
line. The target checks that text before the builds start and again in the
report, and fails when it is no longer there, so an exclusion never drifts onto
other code.

================== ==================================================================
File               Excluded code and reason
================== ==================================================================
bn_credit.sv       Arms of hdr_left that are return statements, never counted by Verilator 5.052
bn_credit.sv       Arms of data_left that are return statements, never counted by Verilator 5.052
bn_regs_err.sv     Arms of counter_of that are return statements, never counted by Verilator 5.052
bn_ord_hold.sv     Default arm of a case that names all four two-bit hold states
bn_npt_tags.sv     Default arm of the tag state case, whose state only takes named values
================== ==================================================================

The first three are a tool limitation and not a design property. A function
that assigns its result to a variable instead of returning from inside an
``if`` or ``case`` is counted normally, and those exclusions can then be
removed.

Cover points
------------

The cover points are in ``dv/coverage/bn_cov.sv``, bound into the units. Each
is counted in the top-level runs and in the unit runs separately.

============================ =========== ==========================================================================
Cover point                  Unit        Shows
============================ =========== ==========================================================================
c_p_passes_waiting_np        bn_ord      A P is sent while an NP that may leave waits at the head for a tag, space or credits
c_np_held_by_snapshot        bn_ord      An NP at the head waits because earlier P are unsent
c_ido_np_passes_p            bn_ord      An IDO NP leaves while an earlier P of another requester is unsent
c_ido_cpl_passes_p           bn_ord      An IDO Cpl leaves while an earlier P of another requester is unsent
c_ro_cpl_passes_p            bn_ord      A Cpl with RO leaves while an earlier P is unsent
c_held_reset_at_boundary     bn_ord      The read half enters the held reset at a TLP boundary
c_held_reset_waits_for_tlp   bn_ord      A held reset request waits for the TLP in progress to end
c_table_write_hold           bn_rx       A TLP waits at the receive port behind a table-write hold
c_promote_3dw_to_4dw         bn_xlat     A 3DW request translated to 4 GB or above leaves as 4DW
c_demote_4dw_to_3dw          bn_xlat     A 4DW request translated below 4 GB leaves as 3DW
c_rid_miss                   bn_xlat     A window request misses the requester-ID table with the check on
c_read_split                 bn_npt      A completion leaves its read with bytes still owed
c_all_tags_busy              bn_npt      A read waits with every tag in use
c_cbuf_full                  bn_npt      A read waits with a tag free but too little buffer space
c_timeout                    bn_npt      A read times out and gets a Completer Abort completion
c_tag_leaves_quarantine      bn_npt      A tag quarantined after a timeout or flush returns to the free list
c_link_down_flush            bn_npt      A read outstanding at link down gets its UR completion
c_l1_permit                  bn_pm       L1 permit is asserted while the link is in L0
c_wake                       bn_pm       Wake is asserted while the link is in L1
c_msix_doorbell              bn_regs     A doorbell vector is sent
c_msix_message               bn_regs     The message vector is sent
c_msix_link                  bn_regs     The peer link-change vector is sent
c_msix_error                 bn_regs     The error vector is sent
c_coalesce_merge             bn_regs     An event of a pending source merges into its request during the hold-off
c_cpl_meets_reg_response     bn_tx       A forwarded completion and a register read response are both ready
============================ =========== ==========================================================================

Results
=======

The last ``make coverage`` run measured the tests as they stand. Every
top-level and unit test passed, every cover point was hit, and both totals are
above 90%, so the target passed.

========== ==================== ====================
Figure     Shipped RTL          Target
========== ==================== ====================
Lines      97.0% (814 of 839)   90%
Branches   97.3% (677 of 696)   90%
========== ==================== ====================

These files are under 90% on their own.

================== ========= ========= ==============================================================
File               Lines     Branches  Never reached
================== ========= ========= ==============================================================
bn_rx.sv           82.8%     95.7%     Max payload 256 B, max read request 256 B to 2 KB, padding of a short posted TLP
bn_ord_hold.sv     58.3%     91.7%     Reset in READY, peer running again during CLEAR, peer starting over during READY
bn_ord_rd_np.sv    100.0%    83.3%     Parts of the discard of reads queued when their requester went down
bn_ord_rd_cpl.sv   100.0%    84.6%     A completion dropped whole under containment
bn_regs_err.sv     81.8%     92.9%     Peer-drop counting and report overflow
================== ========= ========= ==============================================================

The run took about 7 minutes on an 8-core machine that was also running
other builds.

Mutants
=======

``dv/mutants/mutants.tsv`` holds 30 one-line faults drawn by
``dv/mutants/draw.sh`` across the units in proportion to their size, half of
them on control lines. They are deliberate test bugs. ``dv/mutants/run.sh``
applies each to its own copy of the tree under ``build/`` and runs the test
named in its row. A row whose text has moved is applied at the nearest line
with the same text within 30 lines. A mutant counts as killed when its test
fails or the testbench's watchdog fires, never when the build fails or the
wall-clock limit is reached. ``dv/mutants/waivers.tsv`` holds at most two
waivers, each with its reason.

=================== ===================================== ====================================
Target              Rows                                  Last result
=================== ===================================== ====================================
make mutants-npt    The seven bn_npt rows (test-npt)      5 killed, 2 waived as equivalent
make mutants        All 30 rows                           14 killed, 16 survived
=================== ===================================== ====================================

Only ``make mutants-npt`` runs in CI. Most of the survivors of the full run
sit in bn_ord's non-posted and completion paths, whose rows name the sweep
simulation, which sends no reads. Those rows need a catching test that
exercises their lines before the other units' shares can join CI.
