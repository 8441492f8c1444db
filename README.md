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
| formal, model | SymbiYosys proofs and Murphi models |
| syn | Elaboration check, OpenROAD flow configuration and constraints |
| doc, sw | Documents and the C register header |

## Running

CI runs `make lint test elab formal coverage mutants-npt` through `.ci/run`. The tools are Verilator 5.052, slang, Yosys
with read_slang, SymbiYosys, rumur (Debian) and the OpenROAD flow scripts at `$FLOW_HOME`.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the default, smallest and largest parameter sets |
| `make test` | Register map test, bn_npt unit tests and the top-level tests |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make coverage` | Line, branch and cover point coverage of both testbenches |
| `make formal` | SymbiYosys proofs of bn_ord and bn_npt at small sizes |
| `make mutants` | Runs the whole mutant table against its catching tests (outside CI) |
| `make mutants-npt` | Runs the bn_npt share of the mutant table |
| `make model` | Murphi models of the ordering protocol (outside CI) |
| `make synth` | Full-size synthesis and slow-corner timing on ASAP7 (outside CI) |
| `make pnr` | The full layout flow (outside CI) |

## Measured results

Every figure below was measured on this repository by the make target named beside it. The
targets are the requirements' figures.

| Figure | Target | Measured | Target run |
|---|---|---|---|
| Back-to-back 256-byte posted writes, both directions at link payload rate, clocks 0.5% apart, TX backpressure | at least 99% of offered | 99.95% both directions | `make test` (perf) |
| Posted write, header in to first beat out | at most 24 egress cycles | 22.2 (A to B), 20.5 (B to A) | `make test` (perf) |
| 512-byte reads, completer latency 1.5 us | at least 90% of the completion payload rate | 90.8% | `make test` (read_perf) |
| Datapath clock enables at 10% load | active in under 15% of cycles | worst group 8.6% | `make test` (power) |
| L1 permit after the last TLP toward an idle side | within 64 cycles | 39 cycles (35 after the last completion) | `make test` (power, l1_reads) |
| Top-level tests | all pass | 57 passed, 0 failed | `make test` (test-top) |
| bn_npt unit tests | all pass | 62 passed, 0 failed | `make test` (test-npt) |
| Register header against the RTL package | all agree | 369 passed, 0 failed | `make test` (test-regmap) |
| Line and branch coverage of the RTL, test plan cover points | at least 90%, every cover point hit | 97.0% of lines, 97.3% of branches, 25 of 25 cover points hit | `make coverage` |
| Bounded proofs of bn_ord and bn_npt | all pass | 8 of 8 runs pass, depths 24 to 54 | `make formal` |
| Murphi models | no error, no deadlock | 2 models clean, 4 fix-disabled runs find their counterexamples | `make model` |
| Mutants, bn_npt share | every mutant killed or waived | 5 killed, 2 waived as equivalent | `make mutants-npt` |
| Mutants, all 30 | every mutant killed | 14 killed, 16 survived | `make mutants` |
| Full-size synthesis on ASAP7 (DATA_W 512, 64 tags, 32 segments, 32 IDs, 32 KB buffers) | no negative slack at 450 MHz | 580,273 cells, 24 SRAM macros, worst setup slack +479 ps at the slow corner before placement | `make synth` |

The synthesis figure is from the RTL as of the commit that added the no-reservation mark on
dropped headers. Synthesis is timed before placement with ideal wires, so it is optimistic.

## Known issues

Each line gives the open item and its reason. None of them is a known data corruption, but
the block is not yet a release, because layout and the gate-level check have not been run.

- Layout (`make pnr`) has not been run. The full-size design has 580,273 cells, far beyond what
  the flow routes here in a session, and no reduced-size layout has been run either.
- The gate-level check (a synthesized netlist running one top-level test, and leaving reset from
  X in Icarus with every control output known) has not been run.
- Mutants: 16 of the 30 rows survive their catching tests in the last full run (`make mutants`),
  so only the bn_npt share runs in CI. Most survivors sit in bn_ord's non-posted and completion
  paths, which the sweep run used as their catching test does not exercise. The table was drawn
  from the working tree while the ingress units were still uncommitted, and it was committed
  after that first run had started.
- Formal: every proof is a bounded model check. The contain task of bn_ord cannot reach the
  specification's drain bound (104 cycles at the proof size) within its depth of 38, so the drain
  bound is checked only in simulation. The two-clock task sees its first posted TLP leave at step
  52 of 54, and the post-reset quiet period of bn_ord's write half is shortened in the proofs and
  left to simulation.
- No top-level test stops one clock through the other side's reset. That case is covered only by
  the stopped_clock proof.
- The duration of the held-reset handshake is stated in the specification but not proved.
- bn_tx presents a first beat only on a channel that was ready in the previous cycle, so a
  controller that pulses ready for single cycles gets less than full rate.
- The full-size netlist holds about 97,000 flops. Their split among the units has not been
  reviewed for savings.
