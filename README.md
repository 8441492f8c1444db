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

CI runs `make lint test elab formal coverage mutants-npt` through `.ci/run`. The tools are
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

RESULTS_TABLE

## Known issues

Each line gives the open item and its reason. The block is not yet a release, because layout
has been run on one unit only and the gate-level test has not run.

KNOWN_ISSUES
