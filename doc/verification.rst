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
test-top       Top-level tests, five parameter builds                           Every test prints its pass line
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
fixed seed, and tests that need forwarded reads share one simulation, because
every simulation first waits out the read quarantine that follows reset. A
test has passed only if its own ``PASSED`` line appears in the log.

=============== ========== ==== ===========================================================================
Test            Simulation Seed Checks
=============== ========== ==== ===========================================================================
posted          posted     11   Writes of every size through BAR2 and BAR4 both ways, random gaps, a 512-byte burst
cross_4k        cross_4k   15   Requests crossing a 4 KB boundary are malformed and dropped
perf            perf       19   Posted throughput and latency at link rate, clocks 0.5% apart, TX backpressure
power           power      25   Clock enable duty at 10% load, L1 permit after the last TLP, wake by a write and a doorbell
regs            regs       24   Register reads, doorbells after data writes, masked doorbells, peer scratchpads
reset_mid       reset_mid  18   Reset of each side under traffic and an access in the first cycle after release
credits         credits    27   Largest legal credit limits and a slow credit return
xlat_vectors    reads      20   Translated headers against vectors made with cocotbext-pcie
window_end      reads      20   Requests that end at or past a window's end
rid_miss        reads      20   Requester-ID table miss with the check on and off
poison          reads      20   Poisoned writes under both policies, poisoned register writes
cfg_b2b         reads      20   Table, limit and enable writes followed at once by traffic that uses them
reads           reads      20   Reads of every size split at 64 bytes, zero-length reads after writes, mixed traffic
read_perf       reads      20   512-byte reads at 1.5 us completer latency reach 90% of the link's completion rate
tags_busy       reads      20   More reads than tags, then a 300-write burst that passes the waiting reads, IDO and plain reads
rid_rewrite     reads      20   Requester-ID table rewrite with IDO completions behind queued writes
link_down       reads      20   Link down at side B with reads outstanding, traffic toward the down side, link return
=============== ========== ==== ===========================================================================

The read simulation runs with the clocks 0.5% apart. The sweep simulation
(seed 31) repeats posted, cross_4k, window_end, rid_miss and cfg_b2b with 4 and
64 segments and with 8 and 64 requester-ID entries, and skips the read
quarantine, so its reads end in Unsupported Request.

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

========== ========= ===== ===========================================================================
Harness    Task      Depth Properties
========== ========= ===== ===========================================================================
bn_ord     one_clock 34    P leave once and in order, NP and Cpl wait for the P they must follow, P never waits on NP
bn_ord     two_clock 60    The same with two asynchronous clocks
bn_ord     contain   36    Local containment ends within its bound after the last input
bn_npt     tags      32    Tags granted from the free list and freed exactly once, owned and free tags add up
bn_npt     contain   32    Owed completions delivered within stored lines plus NUM_TAGS ready cycles after link down
========== ========= ===== ===========================================================================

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

``make coverage`` rebuilds the top-level testbench in its five parameter sets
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

The last ``make coverage`` run measured the tests as they stand. Of the 38
top-level tests, 35 passed, and poison, read_perf and tags_busy failed. Every
unit test passed. The target failed, because four cover points were never
hit, while both totals are above 90%.

========== ==================== ====================
Figure     Shipped RTL          Target
========== ==================== ====================
Lines      96.3% (807 of 838)   90%
Branches   96.3% (670 of 696)   90%
========== ==================== ====================

These files are under 90% on their own.

================== ========= ========= ==============================================================
File               Lines     Branches  Never reached
================== ========= ========= ==============================================================
bn_rx.sv           82.8%     95.7%     Max payload 256 B, max read request 256 B to 2 KB, padding of a short posted TLP
bn_ord_hold.sv     58.3%     91.7%     Reset in READY, peer running again during CLEAR, peer starting over during READY
bn_ord_rd_cpl.sv   100.0%    84.6%     A completion dropped whole under containment
bn_regs_err.sv     81.8%     75.0%     Error reports from bn_npt, peer-drop counting, report overflow
================== ========= ========= ==============================================================

These cover points were never hit.

============================ ==============================================================
Cover point                  Needed
============================ ==============================================================
c_ido_cpl_passes_p           An IDO completion behind queued writes of another requester
c_ro_cpl_passes_p            A completion with RO set behind queued writes
c_coalesce_merge             A nonzero COALESCE and a second event during the hold-off
c_cpl_meets_reg_response     A register read while forwarded completions wait for the same port
============================ ==============================================================

c_timeout and c_tag_leaves_quarantine are hit only by the unit testbench, and
c_p_passes_waiting_np and c_ido_np_passes_p only once, in tags_busy.

The run took 12.5 minutes on a busy 8-core machine. The read simulation
takes about 5 minutes of it, most of which is the wait of 4.5 million cycles
for the read quarantine after reset.
