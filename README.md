# Bernina-NTB

Bernina-NTB is a two-port PCIe Gen4 x8 non-transparent bridge in SystemVerilog. It joins two
PCIe endpoint controllers at the transaction layer, one per host SoC, and forwards memory
reads and writes between them through translated windows. Each side runs on its own
controller's user clock (about 450 MHz), and the two clocks are asynchronous.

```
            a_clk domain                     :                b_clk domain
                                             :
 A RX --> bn_rx_a --> bn_xlat_a --> bn_ord_ab (write) ~~> (read) --> bn_tx_b --> B TX
             |            |                  :              |  ^        |
             |            v                  :              v  |        v
             |        bn_regs_a              :         bn_npt_ab |   bn_regs_b
             |            |                  :          (tags,   |
             v            v                  :           cbuf) <-+---- bn_rx_b <-- B RX
 A TX <-- bn_tx_a <-- bn_ord_ba (read) <~~ (write) <-- bn_npt_ab, bn_regs_b, bn_rx_b
                                             :
 bn_pm_a (enables, L1 permit, wake)          :          bn_pm_b
```

The picture shows the paths that serve side A's requests. Side B's requests take the mirror
paths. `~~>` is the only asynchronous crossing of TLP traffic.

## Features

- Per side: a BAR2 direct window, a BAR4 window of NUM_SEGS equal segments (default 32) with
  their own 64-bit translation bases, and a BAR0 register block with a peer region.
- Requester-ID table of NUM_RIDS entries (default 32), checked by a parallel compare.
- 3DW to 4DW promotion when a translated address lands at or above 4 GB, and demotion below.
- Posted, non-posted and completion queues per direction across one store-and-forward crossing,
  with PCIe ordering (relaxed and ID-based ordering). A posted write never waits behind a read
  or a completion that lacks transmit credits. At the transmit port it can wait behind one that
  is waiting for its controller ready, as long as the Transmit port section of the interface
  specification allows.
- NUM_TAGS outstanding forwarded reads per direction (default 64) with a 32 KB completion
  buffer in SRAM macros, space reserved per read, byte counting across split completions,
  a programmable completion timeout with quarantine, and synthesized completions.
- 32 doorbells with mask, 8 scratchpads and 4 message registers per side, MSI-X requests with
  per-vector coalescing.
- Two clock-gated datapath groups per side, L1 permit and wake tied to the link state,
  link-down containment and a reset of one clock domain alone.

The ports, registers and rules are specified in [doc/interface.rst](doc/interface.rst). The
units are described in [doc/architecture.rst](doc/architecture.rst), the test plan in
[doc/verification.rst](doc/verification.rst) and the design review in
[doc/design_review.rst](doc/design_review.rst). Software sees the registers through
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
Each lane stops at its own first failure, and a surviving mutant fails CI. `.ci/run` prints the
wall and CPU time of every step and lane, and every top-level build, simulation, formal run and
mutant row prints its own. `CI_MUTANTS=mutants-npt .ci/run` runs only the bn_npt rows of the
table. A formal run is limited in CPU time (1,800 s), not in wall clock. The tools are
Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, ccache, rumur (Debian), Icarus
Verilog and the OpenROAD flow scripts at `$FLOW_HOME`.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the default, smallest and largest parameter sets and on the macro branches |
| `make test` | Register map test, bn_npt unit tests and the top-level tests in six builds, including 14 random seeds |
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
| `make synth` | Full-size synthesis on ASAP7 and its setup and hold timing at both corners (outside CI) |
| `make units` | Cells, flops and macros per unit instance, after `make synth` (outside CI) |
| `make pnr` | The layout flow at both corners and the check of its reports (outside CI). `TOP_PARAMS` sets a reduced size, `SYN_DESIGN` lays out one unit alone |
| `make gl-xcheck`, `make gl-test`, `make gl-rtl`, `make gl-compare` | The synthesized netlist of the reduced top leaving reset from X in Icarus, the posted, reads and tx_stall tests under transmit backpressure on it in Verilator, the same tests on the RTL at its sizes, and a cycle comparison of the two runs' transmit ports (outside CI) |
| `make DV_CONFIGS=min test-top` | The link-down and flush tests at the smallest queue depths (outside CI) |

## Measured results

Every figure below was measured on this repository by the make target named beside it. The
targets are the requirements' figures.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Back-to-back 256-byte posted writes, both directions at link payload rate, clocks 0.5% apart, TX backpressure | at least 99% of offered | 99.95% both directions | `make test` (perf) |
| Posted write, header in to first beat out | at most 24 egress cycles | 15.0 both directions | `make test` (perf) |
| 512-byte reads, completer latency 1.5 us | at least 90% of the completion payload rate | 90.6% | `make test` (read_perf) |
| Datapath clock enables at 10% load, writes one way | active in under 15% of cycles | worst group 9.9% (A ingress) | `make test` (power) |
| Datapath clock enables at 10% load both ways, writes and 512-byte reads mixed | active in under 15% of cycles | worst group 12.2% (B egress), A egress 11.9%, ingress 8.1% and 7.4% | `make test` (power_mixed) |
| L1 permit after the last TLP toward an idle side | within 64 cycles | 40 cycles (36 after the last completion), 45 and 36 under mixed load | `make test` (power, l1_reads, power_mixed) |
| Owed completions delivered after a link down | local bound plus delivery bound of the specification (72 + 616 cycles) | 81 cycles, 88 at the smallest queue depths | `make test` (down_drain), `make DV_CONFIGS=min test-top` |
| Top-level tests, five builds (the macro build among them), with 14 random seeds | all pass | 111 passed, 0 failed | `make test` (test-top) |
| Random test, 67 more seeds (1000 to 1044 on the default build with equal clocks and either clock 25% slower, 1100 to 1109 small and 1200 to 1207 large with the clocks 0.5% apart) | all pass | all passed after three testbench fixes, on the RTL before the refusal slot change and the handshake change, not run again since | `make test-random` |
| Random test, 20 more seeds (3000 to 3019) on the default build, present RTL | all pass | 20 passed, 0 failed | `make test-random SEEDS=20 SEED_FIRST=3000` |
| Reads admitted as the far link goes down with the requester's completion ready low (refusal_window and refusal_window_ba, 24 rounds each, up to 3 x NP_DEPTH reads, clocks 0.5% apart and either clock 25% slower) | every read gets one completion, nothing hangs | passed in both directions at every clock setting, 481 checks each at NP_DEPTH 8. Passed at NP_DEPTH 32 in both directions at every clock setting | `make test` (refusal, refusal_slow_a, refusal_slow_b), `make DV_CONFIGS=npdeep test-top` |
| One side's clock stopped through a whole reset of the other side, under traffic both ways, both sides, between TLPs and inside one (stopped_reset) | as the specification states | passed on the default and small builds, 121 checks each, 0 scoreboard errors | `make test` (stopped_reset) |
| One side's clock stopped 0 to 15 edges into a held-reset handshake through a whole reset of the other side, both sides, 32 rounds (stopped_handshake) | as the specification states, handshake within its bound | passed on the default build, 289 checks, 0 assertion failures. On the RTL before the catch wait it failed in 2 rounds (a_hold_bound) | `make test` (stopped_handshake) |
| bn_npt unit tests | all pass | 70 passed, 0 failed | `make test` (test-npt) |
| Register header against the RTL package | all agree | 369 passed, 0 failed | `make test` (test-regmap) |
| Line and branch coverage, test plan cover points | at least 90%, every cover point hit | 98.3% of lines (1,153 of 1,173), 99.0% of branches (2,389 of 2,412), 25 of 25 cover points hit | `make coverage` |
| Formal runs of bn_ord, bn_ord_hold, bn_npt and the drain harnesses | all pass | 23 passed, none failing. Unbounded proofs: tag ownership, every one-clock ordering property of bn_ord (P, NP and Cpl order, no loss or duplication, posted wait within 8 cycles), the one-clock handshake (two runs), the handshake safety with either clock free to stop, the queue invariants behind the local drain bound and the refusal of reads under containment. Bounded depths 34 to 60, covers at 26 to 40 | `make formal` |
| Murphi models | no error, no deadlock | 2 models clean, 4 fix-disabled runs find their counterexamples | `make model` |
| Mutants, all 27 rows | every mutant killed or waived | 25 killed, 0 survived, 2 waived (m20, m21). m03, m15 and m25 left the table with the logic they sat on | `make mutants` |
| Mutant waivers | each waiver proved equivalent | m20 and m21 equivalent (1,421 partitions each), the control m16 different | `make mutants-eqy` |
| CI with the whole mutant table on two cores | within 30 minutes | passed in 556 s on eight otherwise idle cores, 3,740 CPU-seconds: simulation lane 2,717 (lint and test 1,448, mutants 1,268), proof lane 1,023 (formal 1,009). So at least 32 minutes on two cores, over the target. Not run on two cores to its end | `.ci/run` |
| Full-size synthesis on ASAP7 (DATA_W 512, 64 tags, 32 segments, 32 IDs, 32 KB buffers) | no negative slack at 450 MHz | 384,413 cells, 62,958 flops, 24 SRAM macros and 32 register file macros, worst setup slack +550.4 ps at the slow corner before placement, 465 crossing endpoints each way all under their exceptions | `make synth` |
| Reduced top synthesis on ASAP7 (`GL_TOP_PARAMS`: DATA_W 128, 8 tags, 4 segments, 8 IDs, 8 KB buffers, smallest queues) | every port with both delays, every crossing under its exception, no negative slack at 450 MHz | 183,523 cells, 32,916 flops, 32 SRAM macros and 8 register file macros, worst setup slack +593.9 ps at the slow corner before placement, 464 crossing endpoints each way all under their exceptions | `make synth 'TOP_PARAMS=$(GL_TOP_PARAMS)'` |
| Posted, reads and tx_stall tests on the reduced top netlist (seed 11), transmit ready in 70%, 80% and 25% of cycles | pass as on the RTL, with posted and completion TLPs stalled in mid-TLP | passed, 216, 585 and 144 TLPs and reports matched, 0 scoreboard errors, 0 check failures, 0 protocol violations, 5,099 posted and 4,751 completion cycles stalled inside a TLP | `make gl-test` |
| The same tests on the RTL at the netlist's sizes | the same transmit cycles as the netlist | passed with the same figures, and all 19,133 cycles with a transmit valid equal | `make gl-rtl`, `make gl-compare` |
| Reduced top netlist from X in Icarus | every control output known after reset | passed, 0 unknown samples in 400 cycles, with the register file macros | `make gl-xcheck` |
| Layout of each unit, both corners | every net routed, no DRC violation, no negative slack | see the layout table below | `make pnr SYN_DESIGN=<unit>` |

### Layout

Each unit is laid out alone with `syn/unit.sdc` (bn_ord with `syn/ord.sdc`), whose port budgets
are taken from the clock at one of the unit's own registers. The queue inputs of bn_tx take
theirs from a register on the egress clock, because its holding buffers capture them on
clk_egr, whose tree a unit laid out alone builds apart from clk's. The flow here routes about
30,000 cells an hour, and detailed routing took 7 to 15 GB for every unit run so far (14.7 GB
for bn_tx) except bn_ord, which passed 17.6 GB, so at most one detailed route runs at a time
beside other work. Every figure in the
table comes from `make pnr SYN_DESIGN=<unit>` (with `TOP_PARAMS` for a reduced size), read by
its `make pnr-check` where the run finished and from the flow's stage reports where it did not.

bn_ord keeps its P and Cpl data arrays in 16 fakeregfile_64x64 macros. `syn/ord_macros.tcl`
places them by hand in four columns at the centre of the core, and the die side of 194.4 um is
set by its 7,321 pins. `make pnr-check` also checks bn_ord's crossings: every path from the
write clocks to the read clocks, or back, must end under the max delay of `syn/ord.sdc`, and
none may carry a hold check.

| Unit and size | Cells after synthesis | Result | Worst slack, slow corner (setup, hold) | Worst slack, fast corner (setup, hold) |
|---|---|---|---|---|
| bn_pm, full size | 87 | passed: every net routed, 0 DRC violations | +882.6 ps, +96.5 ps | +1,004.9 ps, +11.8 ps |
| bn_xlat, full size | 8,879 | passed: every net routed, 0 DRC violations | +789.6 ps, +10.1 ps | +1,350.0 ps, +29.1 ps |
| bn_rx, full size | 5,788 | passed: every net routed, 0 DRC violations | +512.7 ps, +37.2 ps | +827.1 ps, +29.2 ps |
| bn_tx, full size | 40,988 | passed: every net routed, 0 DRC violations | +207.0 ps, +38.2 ps | +694.1 ps, +24.8 ps |
| bn_regs, full size | 36,294 | not finished: detailed routing stopped at 20% of its first pass for lack of time | +545.1 ps, +40.7 ps after global routing | not read |
| bn_npt, DATA_W 128, 8 tags, 8 KB buffer, NP_DEPTH 8 | 22,856 | failed by 0.9 ps: every net routed and 0 DRC violations, but three err outputs miss hold at the fast corner against the 5% hold budget it ran with | +206.5 ps, +95.9 ps | +707.6 ps, −0.9 ps (total −2.2 ps) |
| bn_ord, full size, 16 macros | 49,340 (8,912 flops) | not finished: clock tree synthesis and global routing passed (53,893 cells, 0 overflow), and detailed routing ran out of memory at 17.6 GB in its first pass | +157.4 ps, at least +16.3 ps after global routing | at least +157.4 ps, +16.3 ps after global routing |

bn_tx failed clock tree synthesis three times before the egress budgets, each time because the
resizer reached its buffer limit repairing hold: against budgets from the ideal clock edge,
against 5% hold budgets, and against the present 1% budgets taken from a clk register, where
5,263 endpoints of the holding buffers missed hold by up to 92 ps. With the egress budgets it
needed 134 hold buffers, and its detailed route took 57 minutes on four threads and 14.7 GB. bn_xlat and bn_regs ran with port budgets taken from the ideal clock edge and
hold budgets of 5% of the period, which are stricter for hold and looser for input setup than
the present ones. bn_pm and bn_npt took their budgets from the clock at one of their registers
with 5% hold budgets, and bn_rx ran with the present constraints from clock tree synthesis on.
bn_pm needed three attempts: the first, on the RTL before its outputs were registered, failed
hold at its gated clock outputs, which now take no output delay, and the second ended 2 ps short
of hold at the fast corner, which a 20 ps hold margin for bn_pm closed. Every run used the RTL
of its unit as it is now, except bn_npt, whose run predates a declaration reorder in
bn_npt_drain and the rewrite of its tag ages, which an equivalence run showed to be equal, and
bn_ord and bn_tx. Their runs predate the refusal slot count, which adds a Gray count from the
read half to the write half of bn_ord, and the removal of the non-posted data credit from the
egress interface and of a completion drop flag from bn_tx.

bn_ord took three attempts at full size. The first, on the die of the default utilization
(175.7 um), was stopped before pin placement, because that die has about 7,230 pin places for
its 7,321 pins. In the second, the macro placer spread the macros along the die edges, where one
clock buffer drove four to nine macros across the die. The read clock reached the macros with up
to 343 ps of skew, hold missed by up to 266 ps before repair, and clock tree synthesis stopped
because 19 of the hold buffers added near the macros could not be legally placed. The third, with
the macros placed by hand, passed clock tree synthesis with 136 hold buffers and then global
routing. Its detailed route grew to 17.6 GB within the first 40% of its first pass and was
killed by the kernel for lack of memory. Started again on two threads, it had grown to 7.4 GB
before 10% of the first pass, about as fast as on four, and a later start on four threads
reached 16.5 GB soon after 20%. Both were stopped, because a layout can take at most 12 GB on
this machine beside other work. A smaller bn_ord cannot be laid out alone. Its ports are
interfaces, which keep their default DATA_W of 512 when bn_ord is the top, so
`TOP_PARAMS="DATA_W 256"` gave 49,370 cells with the same 7,321 pins and only 8 macros.

The whole top cannot be laid out here at any size in the parameter table, because the reduced
top of `GL_TOP_PARAMS` synthesizes to 183,523 cells. The crossings and top-level ports of the whole block are therefore timed only after synthesis,
where `make synth` stops if a port lacks either delay or a path between the two clocks ends
outside the crossing lists of `syn/constraints.sdc`.

### Cells, flops and macros per unit

`make units` maps the full-size design to generic Yosys gates without flattening and counts
each unit instance, including its submodules. The ASAP7 flops are counted in the flattened
`make synth` netlist by instance name, and its macros per instance agree with the generic
count. Of the 142 ASAP7 flops outside the units, 52 are the top's synchronizers, reset catches
and link-down registers, and 90 lost their names in synthesis.

| Instance | Generic cells | Flops (bits) | Macros | ASAP7 flops |
|---|---|---|---|---|
| u_rx_a, u_rx_b | 2,495 | 1,221 | 0 | 1,217 and 1,168 |
| u_xlat_a, u_xlat_b | 7,819 and 8,037 | 1,254 | 0 | 1,114 and 1,163 |
| u_ord_ab, u_ord_ba | 21,497 | 8,912 | 16 fakeregfile_64x64 | 5,160 and 5,164 |
| u_npt_ab, u_npt_ba | 55,367 and 54,855 | 12,583 | 8 fakeram7_256x32, 4 fakeram7_256x256 | 11,972 |
| u_tx_a, u_tx_b | 26,526 and 26,520 | 7,008 | 0 | 6,662 |
| u_regs_a, u_regs_b | 22,444 and 22,436 | 5,273 | 0 | 5,270 |
| u_pm_a, u_pm_b | 85 | 11 | 0 | 11 |
| bn_top | 272,224 | 72,584 | 56 | 62,958 |

Before its data arrays became macros, each bn_ord took 61,529 generic cells, 26,314 flop bits
and 22,570 ASAP7 flops, and bn_top 351,060 generic cells and 97,130 ASAP7 flops, measured by
the same targets on the RTL before the last bn_npt, bn_pm and handshake fixes.

## Known issues

Each line gives the open item and its reason. The block is not a release, because layout has
not passed on every unit.

- Layout: bn_pm, bn_xlat, bn_rx and bn_tx pass at full size, bn_tx on the RTL before the
  removal of the non-posted data credit and of a completion drop flag (not run again).
  bn_regs stopped in detailed routing. bn_npt at a reduced size routed cleanly but missed hold by 0.9 ps at three err
  outputs at the fast corner, against the 5% output hold budget of the constraints it started
  with. The present constraints owe 1% there, and bn_npt has not been run again with them. bn_ord at full size passed clock tree synthesis
  and global routing with +157.4 ps setup and +16.3 ps hold, but its detailed route grew past
  17.6 GB in its first pass, more than a layout can take on this machine, and a smaller bn_ord
  cannot be laid out alone because its interface ports keep their default widths. The whole
  top cannot be laid out here at any size in the parameter table, so its crossings and
  top-level ports are timed only after synthesis (see the layout table).
- Formal: the link-down drain bounds are not fully proved. For bn_ord's local bound the queue
  invariants are proved at the smallest queues. The completion lane's run (bound_cpl of
  `make formal-deep`) checks its share of the bound up to cycle 64 after the link goes down,
  but was stopped after 5,400 s before deciding the empty lane at cycle 65, and the posted and
  non-posted lane's run (bound_pn) gave no verdict on its first checked cycle in 83 minutes.
  Both ran on the RTL before the non-posted slot release of the refusal path. bn_npt's
  delivery bound is checked in simulation only (a_drain_bound, a_delivery_bound, down_drain). With two clocks, NP and
  Cpl order, loss and duplication are bounded at 52 steps, where no data pointer, crossing
  count or the posted sequence number wraps, and the deep two-clock runs of `make formal-deep`
  (150 steps, 512-bit bus) have not been run to their end. The bn_ord proofs use 2 non-posted
  and 2 completion header slots, below the parameter table's minimum. The two-clock handshake
  runs are bounded at 48 steps, which reach the bound after the start reset only at clock
  ratios up to about 1.2, and the run without a depth limit in `make formal-deep` has no
  result yet.
- Formal time limit: a formal run is stopped at 1,800 CPU-seconds (FORMAL_TIMEOUT), counted
  over all of its processes, or at four times that in wall clock. Under the former limit of
  1,800 s of wall clock, on four cores shared with other work (load average 21 to 35), seven
  runs reached it in one CI run with about a twentieth of a core each (bn_ord two_clock,
  stopped_clock and one_clock, bn_ord_hold one_clock, single and two_clock, bn_ord_drain
  queues). Under the CPU limit, on two cores shared with the same work, bn_ord two_clock passed
  in 2,149 s of wall clock and 440 CPU-seconds (`.ci/run`).
- CI time: `.ci/run` with the whole mutant table used 3,740 CPU-seconds on eight idle cores
  (lint and test 1,448, mutants 1,268, formal 1,009), so it needs at least 32 minutes on two
  cores of its own, over the half hour. It has not been run to its end on two cores.
- Gate-level X check: `make gl-xcheck` passes, but 1,902 flops of an earlier reduced top netlist
  (counted before the last reset changes and not counted again) sit in
  register arrays reset in a loop (the other tag fields and the drain queues of bn_npt, and
  queues of bn_ord). Synthesis maps such an array to a memory with reset as a write port, so each
  flop takes its reset only under its write enable. The tag ages failed the check in that form
  and were moved out of the tag arrays. The others pass today, but a later netlist can hold one
  of them unknown through reset in a four-state simulator.
- Gate-level test: `make gl-test` runs the posted, reads and tx_stall tests on the synthesized
  netlist of the reduced top only. The full-size and routed netlists have not been simulated.
- Refusal slots: bn_ord counts the non-posted slots that refusals hold, and bn_npt_drain counts
  its queued refusals. The two counts agree because both units see the same requester-down
  signal in the same clock, and a reset of the requester side raises that signal before the
  read half runs again. bn_top_chk compares the two counts in simulation only, and the bn_ord
  proofs return every refusal at once, so they never hold a slot.
- The build at the smallest queue depths runs outside CI.
- Flops: the full-size netlist holds 62,958 flops now that the ordering data arrays are register
  file macros. Cutting the posted and completion header queues to their minimum (4 and 6) took
  an earlier netlist from 97,130 to 93,198 flops but broke the local containment bound at that
  time, so those depths stay at 8.
