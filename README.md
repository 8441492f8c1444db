# Bernina-NTB

Bernina-NTB is a two-port PCIe Gen4 x8 non-transparent bridge in SystemVerilog. It joins two
PCIe endpoint controllers at the transaction layer, one per host SoC, and forwards memory
reads and writes between them through translated windows. Each side runs on its own
controller's user clock (about 450 MHz), and the two clocks are asynchronous.

```
            a_clk domain                     :                b_clk domain
                                             :
 A RX --> u_rx_a --> u_xlat_a --> u_ord_ab (write) ~~> (read) --> u_tx_b --> B TX
             |            |                  :              |  ^        |
             |            v                  :              v  |        v
             |        u_regs_a               :          u_npt_ab |   u_regs_b
             |            |                  :          (tags,   |
             v            v                  :           cbuf) <-+---- u_rx_b <-- B RX
 A TX <-- u_tx_a <-- u_ord_ba (read) <~~ (write) <-- u_npt_ab, u_regs_b, u_rx_b
                                             :
 u_pm_a (enables, L1 permit, wake)           :          u_pm_b
```

The picture shows the unit instances of bn_top on the paths that serve side A's requests. Side
B's requests take the mirror paths. `~~>` is the only asynchronous crossing of TLP traffic.

## Features

- Per side: a BAR2 direct window, a BAR4 window of NUM_SEGS equal segments (default 32) with
  their own 64-bit translation bases, and a BAR0 register block with a peer region.
- Requester-ID table of NUM_RIDS entries (default 32), checked by a parallel compare.
- 3DW to 4DW promotion when a translated address lands at or above 4 GB, and demotion below.
- Posted, non-posted and completion queues per direction across one store-and-forward crossing,
  with PCIe ordering (relaxed and ID-based ordering). A posted write never waits behind a read
  or a completion that lacks transmit credits. At the transmit port it can wait behind one that
  waits for its ready, as long as the Bernina-NTB interface specification allows (Transmit
  port).
- NUM_TAGS outstanding forwarded reads per direction (default 64) with a 32 KB completion
  buffer in SRAM macros, space reserved per read, byte counting across split completions,
  a programmable completion timeout with quarantine, and synthesized completions.
- 32 doorbells with mask, 8 scratchpads and 4 message registers per side, MSI-X requests with
  per-vector coalescing.
- Two clock-gated datapath groups per side, L1 permit and wake tied to the link state,
  link-down containment and a reset of one clock domain alone.

The ports, registers and rules are specified in the
[Bernina-NTB interface specification](doc/interface.rst). The units are described in
[Bernina-NTB architecture](doc/architecture.rst), the tests in the
[Bernina-NTB test plan](doc/verification.rst) and the review cases in the
[Design review](doc/design_review.rst). Software sees the registers through
[sw/bn_ntb_regs.h](sw/bn_ntb_regs.h).

## Repository

| Path | Content |
|---|---|
| rtl/ | RTL, `bn_top.f` (synthesis file list), checker modules `*_chk.sv`, `bn_lint.vlt` |
| dv/tb, dv/tests | Top-level testbench, controller models, reference model and tests |
| dv/unit/npt | Unit testbench of bn_npt |
| dv/regmap | Test that the register header and the RTL package agree |
| dv/chk, dv/coverage | Bound property checkers, cover points and the coverage target |
| dv/mutants | Mutant table (deliberate test bugs) and its scripts |
| dv/gl | Memory models, the reset check and the transmit stall counter of the gate-level runs |
| formal, model | SymbiYosys proofs and Murphi models |
| syn | Elaboration check, OpenROAD flow configuration, constraints and the layout report check |
| doc, sw | Documents and the C register header |

## Running

CI runs `make lint test elab formal coverage mutants` through `.ci/run`, which installs what
Debian serves of the tools it uses and passes with an empty HOME. It runs two lanes side by
side. One runs lint, test, coverage and the whole mutant table, and the other runs elab and
formal, so that the proofs keep both cores busy while the test builds wait on each other.
Each lane stops at its own first failure, and a surviving mutant fails CI. The two waived rows
are listed but not simulated, and `make mutants-eqy` proves them equivalent. `.ci/run` prints
the wall and CPU time of every step and lane, and every top-level build, simulation, formal run
and mutant row prints its own. `CI_MUTANTS=mutants-npt .ci/run` runs only the bn_npt rows of
the table. A formal run is stopped after 1,800 CPU-seconds (FORMAL_TIMEOUT) or four times that
in wall clock. The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, ccache,
rumur (Debian), Icarus Verilog and the OpenROAD flow scripts at `$FLOW_HOME`.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the default, smallest and largest parameter sets and on the macro branches |
| `make test` | Register map test, bn_npt unit tests and the top-level tests in seven builds, including 15 random seeds |
| `make test-random SEEDS=N` | N more random seeds on the default build (outside CI) |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make coverage` | Line, branch and cover point totals of the instrumented `make test` runs |
| `make formal` | SymbiYosys proofs and bounded checks of bn_ord and bn_npt at small sizes |
| `make formal-deep` | Drain bound runs of bn_ord's lanes, deep two-clock bounded and cover runs and the two-clock handshake bound without a depth limit, minutes to hours of one core each (outside CI) |
| `make mutants` | Runs the whole mutant table against its catching tests (in CI) |
| `make mutants-npt` | Runs the bn_npt share of the mutant table |
| `make mutants-eqy` | eqy runs of the waived mutant rows and a killed control row (outside CI) |
| `make ci-mutants` | Runs the share named by CI_MUTANTS, `mutants` (the whole table) by default |
| `make model` | Murphi models of the ordering protocol (outside CI) |
| `make synth` | Full-size synthesis on ASAP7, hold buffers for the ideal-clock netlist, and its setup and hold timing at both corners (outside CI) |
| `make units` | Cells, flops and macros per unit instance, after `make synth` (outside CI) |
| `make pnr` | The layout flow of every unit at both corners, the check of each layout's reports and a summary that fails unless every unit passed (outside CI, hours) |
| `make pnr-unit SYN_DESIGN=<unit>` | The layout and check of one unit, `TOP_PARAMS` sets its size (outside CI) |
| `make gl-xcheck`, `make gl-test`, `make gl-rtl`, `make gl-compare` | The synthesized netlist of the reduced top leaving reset from X in Icarus, the posted, reads and tx_stall tests under transmit backpressure on it in Verilator, the same tests on the RTL at its sizes, and a cycle comparison of the two runs' transmit ports (outside CI) |
| `make DV_CONFIGS=min test-top` | The sweep, link-down, flush and refusal_window tests at the smallest queue depths (outside CI) |
| `make DV_CONFIGS=npdeep test-top` | refusal_window and refusal_window_ba at NP_DEPTH 32, at three clock settings (outside CI) |

## Measured results

Every figure below was measured on this repository by the make target named beside it, on the
present RTL unless the row says otherwise. The targets are the requirements' figures, and the
performance rows are measured in the default build (DATA_W 512).

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Back-to-back 256-byte posted writes, both directions at link payload rate, clocks 0.5% apart, TX backpressure | at least 99% of offered | 99.95% both directions | `make test` (perf) |
| Posted write, header in to first beat out | at most 24 egress cycles | 15.0 both directions | `make test` (perf) |
| 512-byte reads, completer latency 1.5 us | at least 90% of the completion payload rate | 90.8% | `make test` (read_perf) |
| Datapath clock enables at 10% load, writes one way | active in under 15% of cycles | worst group 9.9% (A ingress), B egress 8.6% | `make test` (power) |
| Datapath clock enables at 10% load both ways, writes and 512-byte reads mixed | active in under 15% of cycles | worst group 12.1% (B egress), A egress 11.9%, ingress 8.1% and 7.4% | `make test` (power_mixed) |
| L1 permit after the last TLP toward an idle side | within 64 cycles | 39 cycles (36 after the last completion), 45 and 36 under mixed load, 38 to 40 while the other side's hosts access their own registers | `make test` (power, l1_reads, power_mixed, own_regs_idle, own_regs_idle_ba) |
| Owed completions delivered after a link down | local bound plus delivery bound of the specification (72 + 616 cycles) | 70 cycles, 88 at the smallest queue depths (14 passed, 0 failed in that build) | `make test` (down_drain), `make DV_CONFIGS=min test-top` |
| Top-level tests, seven builds (the macro, narrow and reduced builds among them), with 15 random seeds | all pass | 278 passed, 0 failed, and 4 listed as known issues that fail (short_down_one in the downs_fast_a run, downs_in_row_short in the downs_skew, downs_fast_a and downs_fast_b runs, see Known issues), each with the owed-read and forgotten-request monitors | `make test` (test-top) |
| Random test, 20 more seeds (3000 to 3019) on the default build | all pass | 20 passed, 0 failed, with the owed-read and forgotten-request monitors and with the other side's credits held and its bus master enable cleared around link downs, 447 CPU-seconds of simulation. Earlier seeds (1000 to 1209, 4000 to 4503, 5000 to 5009 and 6000 to 6009, see the Bernina-NTB test plan) passed on earlier RTL and an earlier random test, and were not run again | `make test-random SEEDS=20 SEED_FIRST=3000` |
| Reads admitted as the far link goes down with the requester's completion ready low (refusal_window and refusal_window_ba, 24 rounds each, clocks 0.5% apart and either clock 25% slower) | every read gets one completion, nothing hangs | passed in both directions at every clock setting at NP_DEPTH 8 and at NP_DEPTH 32 (1,633 checks each) | `make test` (refusal, refusal_slow_a, refusal_slow_b), `make DV_CONFIGS=npdeep test-top` |
| bn_npt unit tests | all pass | 78 passed, 0 failed | `make test` (test-npt) |
| Register header against the RTL package | all agree | 369 passed, 0 failed | `make test` (test-regmap) |
| Line and branch coverage, test plan cover points | at least 90%, every cover point hit | 96.2% of lines (1,843 of 1,915), 95.9% of branches (3,640 of 3,794), every cover point of the test plan hit (81 of 98 copies across the builds) | `make coverage` |
| Formal runs of bn_ord, bn_ord_hold, bn_catch, bn_npt and the drain harnesses | all pass | 43 passed, none failing, with the transmit unit's take and drop reports driven in any cycle and tags leaving use in any cycle. Unbounded proofs: tag ownership, every one-clock ordering property of bn_ord (P, NP and Cpl order, no loss or duplication, posted wait within 8 cycles), bn_ord's read status toward the owed-read tracker, the busy status toward the read side, the read half's discard while the requester is down and of the entries queued when it went down, the one-clock handshake (two runs), the handshake safety with either clock free to stop, the level catch of resets and link downs with either clock free to stop, the queue invariants behind the local drain bound and the refusal of reads under containment. Bounded: the discard by link-down count to 36 steps (no read admitted before a down leaves from the third cycle after it, no later read discarded), and other depths 34 to 60, covers at 26 to 48 | `make formal` |
| Murphi models | no error, no deadlock | 2 models clean (159,096 and 351,060 states), 4 fix-disabled runs find their counterexamples. The models cover the ordering protocol of bn_ord, not the transmit port | `make model` |
| Mutants, the whole table (30 drawn rows and 21 written: five for assertions of the transmit unit, m35 to m39, five for the owed-read status, m46 to m50, six for the busy status, m51 to m56, two for the link-down count, m57 and m58, one for the posted drop flag of the transmit unit, m59, and two for the link-down count of completions, m60 and m61) | every mutant killed or waived | 49 killed, 0 survived, 2 waived (m20 and m21, not simulated in CI) | `make mutants` |
| Mutant waivers | each waiver proved equivalent | m20 and m21 equivalent, the control m16 different | `make mutants-eqy` |
| CI with the whole mutant table on two cores | within 30 minutes | passed in 1,059 s on eight cores with nothing else running, 7,177 CPU-seconds: simulation lane 4,947 (lint and test 3,017, coverage 2, mutants 1,928), proof lane 2,229 (elab 14, formal 2,215). Not run on two cores. The present tree passed again in 1,615 s and 7,396 CPU-seconds on eight cores beside a layout run. By its CPU time it would take about an hour on two cores, see Known issues | `.ci/run` |
| Full-size synthesis on ASAP7 (DATA_W 512, 64 tags, 32 segments, 32 IDs, 32 KB buffers) | no negative slack at 450 MHz, every crossing under its exception | passed with 405,829 cells, 8,962 of them hold buffers. Setup +506.0 ps and hold +47.2 ps at the slow corner, setup +808.2 ps and hold +10.8 ps at the fast corner, before placement. 483 crossing endpoints each way, all under their exceptions. The run took 32 minutes, and the test plan (Synthesis checks) gives the rest | `make synth` |
| Reduced top synthesis on ASAP7 (`GL_TOP_PARAMS`: DATA_W 128, 8 tags, 4 segments, 8 IDs, 8 KB buffers, smallest queues) | the same | passed with 195,273 cells, 4,345 of them hold buffers. Setup +494.3 ps and hold +47.2 ps at the slow corner, setup +826.9 ps and hold +10.5 ps at the fast corner, before placement. 481 crossing endpoints each way, all under their exceptions | `make synth 'TOP_PARAMS=$(GL_TOP_PARAMS)'` |
| Posted, reads and tx_stall tests on the reduced top netlist (seed 11), transmit ready in 70%, 80% and 25% of cycles | pass as on the RTL, with posted and completion TLPs stalled in mid-TLP | passed, 216, 588 and 144 TLPs and reports matched, 0 scoreboard errors, 0 check failures, 0 protocol violations, 5,345 posted and 4,444 completion cycles stalled inside a TLP | `make gl-test` |
| The same tests on the RTL at the netlist's sizes | the same transmit cycles as the netlist | passed with the same figures, and all 19,058 cycles with a transmit valid equal | `make gl-rtl`, `make gl-compare` |
| Reduced top netlist from X in Icarus | every control output known after reset | passed, 0 unknown samples in 400 cycles, with the register file macros | `make gl-xcheck` |
| Layout of every unit, both corners | every net routed, no DRC violation, no negative slack, the stated clock, both delays on every port | see the layout table below | `make pnr`, `make pnr-unit` |

### Timing constraints

Both clocks are timed at 2,220 ps. The setup uncertainty of 72 ps covers the step to the
specification's fastest clock (455 MHz, 2,198 ps) and 50 ps of controller clock jitter, which
no document gives and which is an assumption. The hold uncertainty is 20 ps. The top ports take
90 ps input transitions and 24 fF loads, and a unit laid out alone takes 50 ps and 12 fF at its
ports. Every path between the two clocks ends at a synchronizer or a dual-clock array read
register under a 1,750 ps max delay, below the fastest source period, and carries no hold check.
Layout repairs hold with a 10 ps margin, and 20 ps in bn_ord.

`make synth` first times hold at both corners with ideal clocks and fails if a register pin
misses it, which covers the port to port paths of every unit. The top-level outputs, whose 5%
hold budget and hold uncertainty ask for 131 ps after the clock edge, and the macro pins miss
it, because their registers drive them with little more than the clock-to-output delay.
`syn/synth_hold.tcl` then pads every endpoint under the layout's 10 ps margin with hold buffers,
and the padded netlist must show no negative setup or hold slack at either corner. Before
placement `make synth` cannot see clock tree latency and skew, wire delay, high-fanout
buffering or the reset tree.

### Layout

`make pnr` lays out the design unit by unit, as the requirements allow for a block past 40,000
cells. The top has 396,867 cells before its hold buffers, and the flow here routes about 30,000
cells an hour. It runs the OpenROAD flow on each unit of PNR_UNITS in turn (bn_pm, bn_owed,
bn_rx, bn_xlat, bn_regs, bn_tx, bn_npt and bn_ord), reads each routed layout with
`make pnr-check`, carries on after a failed unit and fails unless every unit passed. The
verdicts are listed in `build/syn/pnr_summary.txt`. Every unit is laid out at full size except
bn_npt, which has 80,112 cells at full size and is laid out at DATA_W 128, 8 tags, an 8 KB
buffer and NP_DEPTH 8 (PNR_PARAMS_bn_npt in `syn/syn.mk`). The synchronizers, catches and reset
synchronizers of the top and the wires between the units are timed by `make synth` alone.
`make pnr-unit SYN_DESIGN=<unit>` lays out one unit, and TOP_PARAMS sets its size. A build
folder holds one size of each unit, and `make pnr-unit` stops if it finds the unit laid out
there with other parameters.

`make pnr-check` passes a layout only if every net is routed, the router and its DRC report
show no violation, no setup or hold slack is negative at the slow or the fast corner, every
clock has the 2,220 ps period, every data port has both a minimum and a maximum delay, and
every path between two clocks ends under a max delay of at most 1,750 ps with no hold check.

Each unit is laid out alone with `syn/unit.sdc` (bn_ord with `syn/ord.sdc`, bn_owed with
`syn/owed.sdc`), whose port budgets are taken from the clock at one of the unit's own
registers. The queue inputs of bn_tx take theirs from a register on the egress clock, because
its holding buffers capture them on clk_egr, whose tree a unit laid out alone builds apart from
clk's. A unit leaves the hold of its port to port paths to the top, where `make synth` checks
them. bn_ord keeps its data arrays in 16 fakeregfile_64x64 macros, which `syn/ord_macros.tcl`
places by hand at the centre of a die of 194.4 um, set by its 7,452 pins, and repairs hold with
a 20 ps margin instead of 10 ps. The fakeram and fakeregfile Liberty files have one corner, so
the same file serves both corners.

Detailed routing takes memory by thread and by pin. `syn/config.mk` therefore sets the thread
counts of bn_rx (4), bn_regs (4), bn_tx (6), bn_npt (3) and bn_ord (2), and the other units take
every core. With these counts bn_ord's layout takes 21.6 GB and every other layout at most
16 GB, which needs a 24 GB machine with nothing else running. `make pnr` takes about 11 hours in
all, by the times in the table below.

| Unit and size | Cells after synthesis | Result | Slow corner (setup, hold) | Fast corner (setup, hold) | Run |
|---|---|---|---|---|---|
| bn_pm, full size | 87 | passed: every net routed, 0 DRC violations | +796.4 ps, +56.0 ps | +920.1 ps, +32.6 ps | 7 minutes on eight threads, 3.0 GB |
| bn_owed | 50 | passed: every net routed, 0 DRC violations, its one crossing endpoint under the 1,750 ps max delay with +1,602.1 ps of slack | +847.0 ps, +49.1 ps | +945.6 ps, +28.9 ps | 2 minutes on eight threads, 2.0 GB |
| bn_xlat, full size | 8,879 | passed: every net routed, 0 DRC violations | +724.4 ps, +25.0 ps | +1,183.7 ps, +16.2 ps | 25 minutes on eight threads beside CI, detailed routing 10 minutes, 7.0 GB |
| bn_regs, full size | 36,294 | passed: every net routed, 0 DRC violations | +268.9 ps, +32.9 ps | +801.1 ps, +18.9 ps | 93 minutes on four threads, 13.0 GB |
| bn_rx, full size | 5,805 | passed: every net routed, 0 DRC violations, 5 hold buffers | +465.0 ps, +38.6 ps | +780.8 ps, +23.7 ps | 34 minutes on four threads beside other runs, detailed routing 23 minutes, 10.4 GB |
| bn_tx, full size | 44,420 | passed: every net routed, 0 DRC violations, 131 hold buffers | +127.2 ps, +28.2 ps | +636.8 ps, +16.4 ps | 69 minutes on six threads beside other runs, detailed routing 40 minutes, 15.7 GB |
| bn_npt, DATA_W 128, 8 tags, 8 KB buffer, NP_DEPTH 8 | 23,039 | passed: every net routed, 0 DRC violations, 1,898 hold buffers | +183.9 ps, +39.7 ps | +629.2 ps, +6.1 ps | 3 hours 34 minutes on three threads on a shared machine, detailed routing 2 hours 37 minutes, 12.1 GB |
| bn_ord, full size | 50,072 | passed: every net routed, 0 DRC violations, 817 hold buffers, 797 and 34 crossing endpoints under the 1,750 ps max delay | +126.4 ps, +47.6 ps | +652.7 ps, +11.2 ps | 3 hours 48 minutes on two threads, beside other runs for its first hour, detailed routing 2 hours 24 minutes, 21.6 GB |

Every run in the table used the present RTL of its unit and the present constraints, die and
thread count. The runs of bn_pm, bn_owed, bn_rx, bn_xlat, bn_tx and bn_ord were made with the
present flow settings and read by the present `make pnr-check`. The bn_npt and bn_regs rows
give earlier runs, which were read by a `make pnr-check` that did not yet check the clock period
and both delays on every port. They were not laid out again after the change of the layout
targets, because a run of bn_regs takes about an hour and a half and one of bn_npt three and a
half. bn_regs' RTL has changed since its layout only in taking INT_RD_SLOTS from the package.
Its elaborated netlist is identical to that of the laid-out RTL, compared by reading both in
Yosys (read_slang, proc, opt_clean, write_verilog), which is not a make target. The bn_pm,
bn_owed, bn_rx, bn_tx and bn_ord runs gave the same slacks as their earlier runs on the same
RTL.

### Cells, flops and macros per unit

`make units` maps the full-size design to generic Yosys gates without flattening and counts
each unit instance, including its submodules. The ASAP7 flops are counted in the flattened
`make synth` netlist by instance name.

| Instance | Generic cells | Flops (bits) | Macros | ASAP7 flops |
|---|---|---|---|---|
| u_rx_a, u_rx_b | 2,516 | 1,227 | 0 | 1,172 |
| u_xlat_a, u_xlat_b | 7,819 and 7,853 | 1,254 | 0 | 1,162 |
| u_ord_ab, u_ord_ba | 22,053 and 22,051 | 9,028 | 16 fakeregfile_64x64 | 5,280 and 5,282 |
| u_npt_ab, u_npt_ba | 56,137 and 55,381 | 12,588 | 8 fakeram7_256x32, 4 fakeram7_256x256 | 11,977 |
| u_tx_a, u_tx_b | 29,953 and 29,858 | 7,286 | 0 | 6,939 |
| u_regs_a, u_regs_b | 22,480 and 22,406 | 5,273 | 0 | 5,270 |
| u_pm_a, u_pm_b | 85 | 11 | 0 | 11 |
| u_owed_a, u_owed_b | 37 | 9 | 0 | 9 |
| bn_top | 281,349 | 73,412 | 56 | 63,788 |

The generic cell counts of u_xlat_b and u_npt differ by a few hundred from the previous
measurement, although their RTL did not change, and the split of the ASAP7 flops between u_rx
and u_xlat moves by about 50 between two runs of `make synth` on one RTL. Neither cause was looked
into. The other 146 ASAP7 flops of the netlist sit outside the units: the top's synchronizers, the
catches of resets and link downs, reset synchronizers and link-down registers, and flops that
lost their names in synthesis.

## Known issues

Each line gives the open item and its reason. The block is not a release, because the tests
listed below as failing still fail, CI needs about an hour on two cores, and `make pnr` has not
been run from start to end on the present tree (see the layout table).

- Layout: the top is laid out unit by unit and bn_npt at a reduced size only (see Layout). No
  layout of the whole top exists, and the wires between the units are timed before placement
  only. bn_ord's layout and the time of `make pnr` are given under Layout.
- Cross-unit timing: the live bits of the tags (NUM_TAGS wide) go from bn_npt_tags into bn_tx
  and bn_ord without a register, and the report of a read taken at the transmit port goes from
  the port's ready through bn_tx into the tag ages. Both are timed in the top synthesis only,
  not in any unit layout.
- Reset of x while x's complete writes wait in y's transmit unit: the specification does not
  state their fate. The design discards them when they wait for credits and delivers them when
  they wait for the ready, with the held-reset handshake open for as long as they wait (over
  900 cycles in reset_held_writes), so new writes of x are dropped meanwhile. reset_held_writes
  accepts both outcomes and checks that nothing is reordered.
- Local containment: an internal read queued toward the down side waits at the head of its
  queue for a peer read response slot, which only y's completion path frees, and the forwarded
  reads behind it are refused after it. The specification (Link-down containment) leaves that
  wait out of the bound, so the bound is independent of y only when no internal read is queued.
- A peer register read handed to y's register file just before x's down state reaches y: its
  answer carries the link-down count of x as y saw it when its read was taken, and x drops it.
  This is shown with `y_clk` stopped through the down (stale_peer_read), not with both clocks
  running.
- Four downs while the other clock is stopped: a completion for x that y hands toward x in the
  first edges after `y_clk` returns is dropped in x's domain by the link-down count it carries,
  which wraps after four downs. If x's link went down a multiple of four times while `y_clk` was
  stopped, such a completion can still reach x. Found by reading the RTL, not shown in a test.
- Reads taken after a down while the other clock is stopped: if `y_clk` is stopped through a
  down of x, y discards on its return every request of x still queued toward y, also those that
  x took after its link came back, as Orphaned reads states. They end at their requester's
  completion timeout. Telling them apart needs the link-down count of their admission, which
  wraps after four downs. No test takes such a read, so this discard is not shown in a test.
- A request that x's controller presents while x's link is down is taken by bn_rx. The
  specification does not say what happens to it. It is discarded when it reaches the head of the
  queue toward y while x's down state is still high in y's clock, which is the case for all but
  those taken in the last few cycles of the down, and the rest are served after the return.
- A read taken in the first L0 cycle after a one-cycle down, far shorter than the controller may
  make, can be discarded without a completion, so it ends at its requester's completion timeout.
  This happens when the other side's first clock edge follows the down edge by less than the
  difference of the two clock periods, so the read comes after the down state has crossed.
  short_down_one fails so in the downs_fast_a run, and downs_in_row_short, which sweeps the
  clock phase at its downs, fails so in the downs_skew, downs_fast_a and downs_fast_b runs of
  the default build (all listed in dv/tests/known_issues.txt). Seen at the ports only, the cause
  is not analysed.
- bn_rx counts a header as ingress activity for four cycles after it leaves decode, the depth
  of bn_xlat, which is not visible to it. A change of that depth must change the count.
- Formal: the link-down drain bounds are not fully proved. For bn_ord's local bound the queue
  invariants are proved at the smallest queues. The deep runs of `make formal-deep` (the
  completion and posted lane bounds, 150-step two-clock runs, the handshake bound without a
  depth limit and the deeper link-down run) were not run on the present RTL. On earlier RTL the
  handshake bound ran 5,400 CPU-seconds without closing, and the completion lane bound found no
  counterexample to frame 65 in 1,500 CPU-seconds and was stopped undecided. bn_npt's delivery
  bound is checked in simulation only (a_drain_bound, a_delivery_bound, down_drain). With two
  clocks, NP and Cpl order, loss and duplication are bounded at 52 steps. Most bn_ord runs in
  CI use 2 non-posted and 2 completion header slots, below the parameter table's minimum. At
  the minimum (8 and 6) the one-clock properties are a bounded run of 36 steps, not an
  induction, and the two-clock and stopped-clock runs of that size are in `make formal-deep`.
  The proofs of the read half's discard toward a requester that went down are one-clock only:
  the link-down count is a bounded run of 36 steps, and the down level with the entries queued
  at its edge is an induction, each with the other held still. The bn_npt proofs send only
  one-beat, well-formed completions, so a completion that changes its tag at a later last beat
  and a malformed one are checked in simulation only. The model of the transmit unit in the
  proofs bounds neither the depth nor the order of its held reads. The runs that check the
  posted wait hold the bus master enable set, so the wait of a write that the read half drops
  for a clear enable is checked in simulation only (a_p_never_waits).
- CI time: the last `.ci/run` used 7,177 CPU-seconds on eight cores with nothing else running,
  so it needs close to an hour on two cores of its own, about twice its 30-minute aim. CI has not been
  run on two cores.
- Gate-level X check: register arrays reset in a loop (the tag fields and drain queues of
  bn_npt, and queues of bn_ord) are mapped by synthesis to logic that takes its reset only
  under its write enable, and a four-state simulator can hold such a flop unknown through
  reset. A state register whose reset value depends on its own state can be folded the same
  way, which is why bn_ord_hold resets its state through the next-state logic. The present
  netlist passes, but the check depends on how synthesis maps these registers, and earlier
  netlists of the reduced top failed it.
- Gate-level test: `make gl-test` runs the posted, reads and tx_stall tests on the synthesized
  netlist of the reduced top only. The full-size and routed netlists have not been simulated.
- Refusal slots: bn_ord counts the non-posted slots that refusals hold, and bn_npt_drain counts
  its queued refusals. The two counts agree because both units see the same requester-down
  signal in the same clock. bn_top_chk compares them in simulation only.
- Suspected, not confirmed by a test: a held read dropped in the cycle its tag is freed would
  cancel the tag a cycle late, because bn_tx reads the dead mark of its holding buffer one cycle
  after the tag state, and no path to that case was found. A read of x can still be taken in
  the first cycle in which y sees x down, because the kill mark is registered, which the ports
  cannot show.
- After a cancel, bn_tx keeps a withdrawn channel passed over until its ready rises. The
  specification's Transmit port can be read either way on this point.
- bn_ord_wr_cpl finds the lowest matching requester-ID entry with a 64-deep priority chain in
  one cycle, where bn_npt_tags uses a log-depth prefix for the same job. The top synthesis meets
  setup with it, but it is the deepest logic of the write half.
- Some header fields are written by bit position rather than by name (the RO, IDO and EP bits
  in bn_tx, the attribute bits in bn_tx_gen and bn_npt_tags, and the completion entry layout of
  bn_npt).
- Rules without a test: counters saturating at 0xFFFFFFFF (a write clears a counter, so a test
  would need 2^32 events), and which of several matching requester-ID entries wins, which the
  ports do not show (rid_lowest checks only what the match orders). No test sends one-beat
  completions back to back on one channel, and drain_gapped_short only reaches the outcome in
  which the gapped write is delivered whole.
- L1 permit in short gaps, found by reading the RTL and shown in a scratch simulation with
  L1_HYST 0: a doorbell or message from y handed to x's register file while y's reset is caught
  leaves no busy term of x high in the second cycle after the hand-off, because x's queued-toward
  term is masked during y's reset and the MSI-X request is pending a cycle later. A completion
  timeout of a read on x's link and an unexpected completion at x's completion port pass
  three registers on their way to the MSI-X request that count as no work, so the permit can
  read high for two cycles. By reading, the PEER_DOWN link event does the same. The busy list
  of the specification (Power management) does not name these reports. Wake covers an L1 entry
  made in those cycles.
- L1 after a down or reset with reads outstanding: a read of x's hosts that is outstanding on
  y's link when x's link goes down or x resets keeps x busy, and so withholds x's L1 permit,
  until its completion or its timeout ends it at y. At the reset CPL_TIMEOUT that can take
  about 10 ms. Power management states it.
- The owed-read status of bn_owed is proved only in its bn_ord inputs, on one clock with the
  requester side always up, by induction at 2 non-posted slots and by a 35-step bounded run at
  8. Its hold of two cycles across the crossing rests on the design argument in Power
  management and on simulation, which has no metastability, so no test can fail on a hold that
  is too short.
- A failing `abc bmc3` run of the bn_ord harness ends as an sby error without a trace, because
  the trace conversion stops on an assertion. The run still fails the target. Re-running its
  task with `smtbmc bitwuzla` gives the trace.
- The build at the smallest queue depths and the NP_DEPTH 32 build run outside CI.
- Flops: the full-size netlist holds 63,722 flops, with the ordering data arrays in register
  file macros. Cutting the posted and completion header queues to their minimum (4 and 6)
  broke the local containment bound on earlier RTL, so those depths stay at 8.
