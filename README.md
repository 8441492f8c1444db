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
  or a completion.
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
| dv/gl | Memory models and the reset check for the gate-level runs |
| formal, model | SymbiYosys proofs and Murphi models |
| syn | Elaboration check, OpenROAD flow configuration, constraints and the layout report check |
| doc, sw | Documents and the C register header |

## Running

CI runs `make lint test elab formal coverage mutants-npt` through `.ci/run`. The last run took
14 minutes and 48 CPU-minutes on an 8-core machine that was also running a layout; it has not
been timed on two cores. The tools are
Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, ccache, rumur (Debian), Icarus
Verilog and the OpenROAD flow scripts at `$FLOW_HOME`.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the default, smallest and largest parameter sets |
| `make test` | Register map test, bn_npt unit tests and the top-level tests, including 12 random seeds |
| `make test-random SEEDS=N` | N more random seeds on the default build (outside CI) |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make coverage` | Line, branch and cover point totals of the instrumented `make test` runs |
| `make formal` | SymbiYosys proofs and bounded checks of bn_ord and bn_npt at small sizes |
| `make mutants` | Runs the whole mutant table against its catching tests (outside CI) |
| `make mutants-npt` | Runs the bn_npt share of the mutant table |
| `make model` | Murphi models of the ordering protocol (outside CI) |
| `make synth` | Full-size synthesis and slow-corner timing on ASAP7 (outside CI) |
| `make units` | Cells and flops per unit instance, after `make synth` (outside CI) |
| `make pnr` | The layout flow at both corners and the check of its reports (outside CI). `TOP_PARAMS` sets a reduced size, `SYN_DESIGN` lays out one unit alone |
| `make gl-xcheck`, `make gl-test` | The synthesized netlist of the reduced top leaving reset from X in Icarus, and one top-level test on it (outside CI) |

## Measured results

Every figure below was measured on this repository by the make target named beside it. The
targets are the requirements' figures.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Back-to-back 256-byte posted writes, both directions at link payload rate, clocks 0.5% apart, TX backpressure | at least 99% of offered | 99.95% both directions | `make test` (perf) |
| Posted write, header in to first beat out | at most 24 egress cycles | 22.2 (A to B), 20.5 (B to A) | `make test` (perf) |
| 512-byte reads, completer latency 1.5 us | at least 90% of the completion payload rate | 90.6% | `make test` (read_perf) |
| Datapath clock enables at 10% load, writes one way | active in under 15% of cycles | worst group 8.6% | `make test` (power) |
| Datapath clock enables at 10% load both ways, writes and 512-byte reads mixed | active in under 15% of cycles | worst group 12.2% (B egress), ingress 5.5% and 5.3% | `make test` (power_mixed) |
| L1 permit after the last TLP toward an idle side | within 64 cycles | 39 cycles (35 after the last completion), 44 and 35 under mixed load | `make test` (power, l1_reads, power_mixed) |
| Owed completions delivered after a link down | local bound plus delivery bound of the specification (72 + 616 cycles) | 81 cycles | `make test` (down_drain) |
| Top-level tests, four builds, with 12 random seeds | all pass | 87 passed, 0 failed, and 2 small-build random seeds failing as a listed known issue | `make test` (test-top) |
| bn_npt unit tests | all pass | 62 passed, 0 failed | `make test` (test-npt) |
| Register header against the RTL package | all agree | 369 passed, 0 failed | `make test` (test-regmap) |
| Line and branch coverage, test plan cover points | at least 90%, every cover point hit | 97.9% of lines (1,048 of 1,071), 99.0% of branches (2,299 of 2,322), 25 of 25 cover points hit | `make coverage` |
| Formal runs of bn_ord and bn_npt | all pass | 12 passed, 2 runs failing as listed known issues (the held-reset handshake), bounded depths 26 to 60 and 2 unbounded proofs | `make formal` |
| Murphi models | no error, no deadlock | 2 models clean, 4 fix-disabled runs find their counterexamples | `make model` |
| Mutants, bn_npt share | every mutant killed or waived | 5 killed, 2 waived as equivalent | `make mutants-npt` |
| Mutants, all 30 | every mutant killed or waived | 20 killed, 8 survived, 2 waived, before the last RTL fixes were merged | `make mutants` |
| Full-size synthesis on ASAP7 (DATA_W 512, 64 tags, 32 segments, 32 IDs, 32 KB buffers) | no negative slack at 450 MHz | 563,211 cells, 24 SRAM macros, 97,130 flops, worst setup slack +557.6 ps at the slow corner before placement | `make synth` |
| Layout of bn_regs at full size (36,630 cells after synthesis), both corners | every net routed, no DRC violation, no negative slack | not finished: after global route setup slack +489.9 ps and hold slack +40.3 ps (worst of both corners), detailed routing had not finished when these results were taken | `make pnr SYN_DESIGN=bn_regs` |
| Reduced top netlist from X in Icarus | every control output known after reset | passed, 0 unknown samples in 400 cycles after reset, on a netlist of the RTL before the last fixes | `make gl-xcheck` |

### Cells and flops per unit

`make units` maps the full-size design to generic Yosys gates without flattening and counts
each unit instance, including its submodules. The last column counts the ASAP7 flops of the
flattened `make synth` netlist by instance name. Both were run on the current RTL.

| Instance | Generic cells | Flops (bits) | ASAP7 flops |
|---|---|---|---|
| u_rx_a, u_rx_b | 2,495 | 1,221 | 1,217 and 1,168 |
| u_xlat_a, u_xlat_b | 7,819 and 7,795 | 1,254 | 1,114 and 1,163 |
| u_ord_ab, u_ord_ba | 61,529 and 61,525 | 26,314 | 22,570 |
| u_npt_ab, u_npt_ba | 54,620 and 54,521 | 11,998 | 11,653 |
| u_tx_a, u_tx_b | 26,526 and 26,520 | 7,008 | 6,662 |
| u_regs_a, u_regs_b | 22,520 and 22,469 | 5,273 | 5,270 |
| u_pm_a, u_pm_b | 83 | 10 | 10 |
| bn_top | 351,060 | 106,212 | 97,130 |

## Known issues

Each line gives the open item and its reason. The block is not yet a release, because layout
has not finished on any unit and the gate-level test has not run.

- Layout: the whole top cannot be laid out here. Even the reduced top of `GL_TOP_PARAMS`
  (128-bit data bus, 8 tags, 4 segments, 8 IDs, 8 KB buffers, smallest queues) synthesizes to
  271,248 cells, because every ordering queue keeps a 512-byte TLP in flops, and the flow here
  routes about 30,000 cells an hour. Only bn_regs has been taken into the flow at full size, and its detailed routing has not finished.
  bn_rx, bn_xlat, bn_ord, bn_npt, bn_tx and bn_pm have not been laid out, so the crossings and
  the top-level ports are timed only after synthesis (worst crossing 694 ps of its 2,220 ps).
- Gate-level test: `make gl-test` has no result. Verilator had not finished reading the
  271,248-cell netlist after 85 minutes. `make gl-xcheck` passed on the netlist of the RTL
  before the fixes of this release and has not been rerun since.
- Mutants: 8 of the 30 rows survive `make mutants` (m03, m11, m12, m13, m15, m24, m25, m29; the
  reasons are in the test plan). m11 and m12 are proved equivalent with eqy, but the two
  waivers are used by m20 and m21. The full run also takes about 26 minutes on two cores, so
  only the bn_npt share runs in CI. The figure was measured before the last RTL fixes of this
  release were merged and has not been rerun.
- Formal: only tag ownership and the single-reset handshake are unbounded proofs. The ordering
  properties of bn_ord and the drain bounds are bounded checks, no run wraps a sequence number
  or fills a data queue, and the local containment bound of bn_ord lies beyond every depth, so
  it is checked in simulation only (down_drain and the a_drain_bound assertion).
- The held-reset handshake misses the specification's 16 cycles in two cases that the
  handshake proof finds: a reset that hits a handshake in progress (18 cycles), and a single
  reset with two clocks (17 cycles of each clock). Both runs are listed known issues of
  `make formal`.
- Random test, small build: seeds 107 and 108 see several completion timeout reports that the
  reference model does not predict, on both sides, some time after a link goes down. The cause
  has not been analysed and may lie in the testbench, which holds every completer while it
  quiesces the ports before an event.
- The random test lets the receive ports go idle before a link or reset event, so TLPs that
  arrive in the cycle of the event are exercised only by the directed reset and link tests, and
  it checks the order of MSI-X behind writes only until the first event.
- The refusal queue of bn_npt_drain holds two entries and waits behind synthesized completions.
  At smaller queue depths than the defaults, reads queued toward a side whose link went down
  were refused past the local containment bound, because the queued completions of 40 flushed
  reads went first. At the default depths the down_drain test meets the bound.
- Flops: the full-size netlist holds 97,130 flops, against 98,126 before bn_tx kept one
  header per TLP. Cutting the posted and completion header queues to their minimum (4 and 6)
  brought it to 93,198 but broke the local containment bound, so those depths stay at 8.
- The bn_npt property checker is not bound in the bn_npt unit testbench, because its
  a_tag_returns assertion fails in the 128-tag chaos test and has not been analysed.
- bn_tx presents a first beat only on a channel that was ready in the previous cycle, so a
  controller that pulses ready for single cycles gets less than full rate.
- x_l1_permit and x_wake leave through about 25 logic levels from bn_tx's arbiter state without
  an output register. Synthesis shows +490 ps of slack on them before placement.
