========================
Bernina-NTB architecture
========================

Bernina-NTB joins two PCIe endpoint controllers, side A and side B, at the
transaction layer. Each side runs on its own controller's user clock, and the
two clocks are asynchronous. TLP traffic crosses between them only inside the
queue unit of each direction, so every other unit runs on one clock. The
ports, registers and rules that you see from outside are given in the
Bernina-NTB interface specification, and the units are described below for
integration and debug.

Block diagram
=============

::

               a_clk domain              :              b_clk domain
                                         :
  A RX -> u_rx_a -> u_xlat_a -> u_ord_ab ~~> u_ord_ab ---> u_tx_b ------> B TX
                       |        (write)  :   (read)          |
                       v                 :     |             v
                   u_regs_a              :     | tag and   u_regs_b
                                         :     v space       |
                                         :   u_npt_ab <------|------ B RX (u_rx_b, Cpl)
                                         :     |             |
                                         :     v             v
  A TX <- u_tx_a <------------- u_ord_ba <~~ u_ord_ba <------+
                                (read)   :   (write)
                                         :
  u_pm_a                                 :   u_pm_b

The picture is symmetric, and only the paths that serve A's requests are
drawn. B's own requests take the mirror path from u_rx_b through u_xlat_b
into u_ord_ba. The suffix ``ab`` names traffic that enters at side A and
leaves at side B. u_npt_ab tracks the reads that A's hosts issue through the
bridge. It runs in ``b_clk`` because those reads are issued on B's link and
B's completions arrive there. u_tx_b hands A's internal operations (peer
doorbells, scratchpads and messages) to u_regs_b instead of B's link. The
completions that u_npt_ab stores, and u_regs_b's answers to A's peer register
reads, return to A through the completion queue of u_ord_ba. u_pm_a and
u_pm_b watch the traffic toward their own side.

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Instance
     - Clock
     - Function
   * - u_rx_a, u_rx_b
     - own side
     - Header decode, BAR hit, length, 4 KB and window checks,
       classification, poisoned-TLP policy, unsupported-request detection,
       per-channel admission
   * - u_xlat_a, u_xlat_b
     - own side
     - BAR2 and BAR4 windows, requester-ID table, 64-bit translation in two
       stages, 3DW and 4DW header format
   * - u_ord_ab, u_ord_ba
     - write half in the ingress clock, read half in the egress clock
     - Posted, non-posted and completion queues across one asynchronous
       crossing, PCIe ordering, egress credit accounting and selection
   * - u_npt_ab, u_npt_ba
     - egress side of the request
     - Tag remapping, completion buffer in SRAM macros, space reservation,
       byte counting, completion timeout, synthesized completions
   * - u_tx_a, u_tx_b
     - own side
     - Header rewrite, requester ID and tag restoration, arbitration among
       forwarded TLPs, generated completions and register read responses,
       hand-off of internal operations to the register file
   * - u_regs_a, u_regs_b
     - own side
     - BAR0 register file of one side, doorbells, scratchpads, messages,
       tables, error report, MSI-X requests with coalescing
   * - u_owed_a, u_owed_b
     - serving half in the other side's clock, requester half in its own
     - Status of the reads that a side's hosts send through the bridge,
       from their admission until their completions enter the crossing
       back toward that side
   * - u_pm_a, u_pm_b
     - own side
     - Idle detection, datapath clock enables, L1 permit, wake, link-down
       containment

Every unit is a module of the same name, without the instance suffix. The
units are connected through SystemVerilog interfaces, and the ports of
``bn_top`` are flat. The file list is ``rtl/bn_top.f``. bn_xlat, bn_owed and
bn_pm are single modules, and the other units contain these submodules, one
per file:

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Unit
     - Submodule
     - Function
   * - bn_rx
     - bn_rx_dec
     - Header decode, classification and the outcome of each TLP
   * - bn_ord
     - bn_ord_wr
     - Posted and non-posted write half, admission counts, post-reset
       quiet period
   * - bn_ord
     - bn_ord_wr_cpl
     - Completion write half
   * - bn_ord
     - bn_ord_ido
     - Last posted write of each requester-ID entry and the miss barrier,
       with the pending bits
   * - bn_ord
     - bn_ord_gray, bn_ord_gray_sync
     - Gray-coded count of complete TLPs, sending and receiving end
   * - bn_ord
     - bn_ord_hold
     - Held-reset handshake of one crossing half
   * - bn_ord
     - bn_ord_rd_p, bn_ord_rd_np, bn_ord_rd_cpl
     - Posted, non-posted and completion read halves and their egress
       streams
   * - bn_ord
     - bn_ord_rd_out
     - Output register of the posted and completion streams, one instance
       in each of bn_ord_rd_p and bn_ord_rd_cpl
   * - bn_ord
     - bn_ord_clr
     - Cleared flags of waiting non-posted and completion entries
   * - bn_ord
     - bn_credit
     - Transmit credit counters of the egress side
   * - bn_npt
     - bn_npt_tags
     - Bridge tag table, free list, quarantine and buffer line accounting
   * - bn_npt
     - bn_npt_timer
     - Completion timeout prescaler and age tick
   * - bn_npt
     - bn_npt_ingress
     - Completion match against its tag and buffer write
   * - bn_npt
     - bn_npt_cbuf
     - Completion buffer banks in bn_ram_1p
   * - bn_npt
     - bn_npt_drain
     - Completion drain toward the requester and synthesized completions
   * - bn_tx
     - bn_tx_hold
     - Holding buffer of each egress stream, with one header per TLP, and
       the marks that keep a held read from leaving once its tag has left use
       or its requester has gone down
   * - bn_tx
     - bn_tx_arb
     - Round-robin choice among the streams at TLP boundaries, credit
       check, output register and transmit port
   * - bn_tx
     - bn_tx_gen
     - Generated UR completions and register read responses
   * - bn_regs
     - bn_regs_err
     - Error counters and report queue
   * - bn_regs
     - bn_regs_irq
     - MSI-X requests with coalescing

The assertions of each unit are placed in a bound checker module named after
it (bn_rx_chk, bn_xlat_chk, bn_ord_chk, bn_ord_rd_out_chk, bn_npt_chk,
bn_tx_chk, bn_tx_arb_chk, bn_regs_chk, bn_owed_chk and bn_pm_chk), which
simulation compiles and synthesis never reads. bn_tx_hold_chk is also bound
into bn_tx and checks the held requests against the egress rules, and
bn_ord_data_chk is bound twice into bn_ord, once for each data array.
bn_tx_pm_chk is bound into bn_top once per side and checks the L1 permit and
wake against the TLPs held in bn_tx. bn_top_chk checks the refusal slots and
the status masks across the units.

Storage, clock gates and synchronizers are placed only through these
wrappers:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Wrapper
     - Use
   * - bn_ram_1p
     - One-port SRAM macro, the completion buffer data and header stores
   * - bn_rf_2c
     - Dual-clock array with a registered read, the queue storage of each
       crossing, built from flop arrays of at most 4,096 bits or from
       register-file macros
   * - bn_clk_gate
     - Integrated clock gate of one datapath group
   * - bn_sync
     - Level synchronizer for status bits and Gray-coded counts
   * - bn_rst_sync
     - Reset synchronizer, asynchronous assertion and synchronous release
   * - bn_catch
     - A reset or link-down level of the other domain, caught in a set chain
       and synchronized

Under synthesis (the SYNTHESIS define) the posted and completion data arrays
of bn_ord are built from the ASAP7 register file fakeregfile_64x64, which
has 64 words of 64 bits, separate write and read clocks and a registered read
with a read enable. The array is DATA_W / 64 macros side by side, with the
write mask held at all ones and the words past the queue depth left unused.
At full size that is 8 macros per array and 16 per bn_ord, and at the reduced
size of ``GL_TOP_PARAMS`` (DATA_W 128, 40 beats) 2 per array. The header and
order arrays stay flops, and so does a data array deeper than 64 beats or
one whose width is not a multiple of 64. The model of the macro in
``dv/gl/fakeregfile_models.v`` is written from its Liberty pins and holds its
output while the read enable is low, as the Bernina-NTB interface
specification requires of bn_rf_2c (Queue storage). The macro build of the top-level
tests sets the same define, so the tiled macros also run in CI.

Clock domains
=============

Each side has one clock and one reset. Only bn_ord carries TLPs between the
domains. Its crossings are store-and-forward, and Gray-coded counts of
complete TLPs cross through bn_sync, so a TLP becomes visible on the far side
only after its last beat is written. A few level status bits cross as well:
whether the other side is down or in reset, its tag quarantine, whether the
write half of a crossing has work toward the other side, whether reads of
this side's hosts are still owed their completions in the other domain, and
the other side's bus master enable and size settings.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Clock
     - Logic
   * - ``a_clk``
     - u_rx_a, u_xlat_a, u_regs_a, u_tx_a, u_pm_a, u_npt_ba, write half of
       u_ord_ab, read half of u_ord_ba, requester half of u_owed_a, serving
       half of u_owed_b
   * - ``b_clk``
     - u_rx_b, u_xlat_b, u_regs_b, u_tx_b, u_pm_b, u_npt_ab, write half of
       u_ord_ba, read half of u_ord_ab, requester half of u_owed_b, serving
       half of u_owed_a
   * - ``a_clk`` gated, ingress
     - Payload writes from the landing register into the posted queue,
       completion writes into the buffer of u_npt_ba
   * - ``a_clk`` gated, egress
     - Queue array reads toward A, completion buffer drain, completion
       queue writes, transmit payload pipeline

``b_clk`` is gated the same way. Control state (valids, counters, registers,
tag tables, credit counters and synchronizers) stays on the free-running
clock, so a gated group never holds up its own wake-up.

The work queued toward B is the status of u_ord_ab (rd_queued, the
queued-toward term of u_pm_b), and it covers only requests routed toward B.
The write half counts a request from the cycle its header leaves u_xlat_a
with a forwarded or internal route, and not from the room that admission
reserves at its first beat, because the route is not known then. Its posted
part compares the requester table's posted count, which steps for every
forwarded or internal write taken, with the sent count that crosses back from
the read half. Its non-posted part is the reads taken less those the read
half has retired, and its completion part is every entry of the completion
queue. The write half registers this status and passes it to ``b_clk``
through one bn_sync. In ``b_clk`` the non-posted and completion read halves
count the entries published and not yet retired. The posted read half
compares the forwarded and internal writes published, which cross as a Gray
count of their own beside the published count, with the writes it has sent or
dropped. Each read half also counts a TLP that it is still handing to u_tx_b.
A posted entry that stays at A (a local register write, or a write that is
refused, dropped or malformed) still passes through the crossing, because the
read half frees its payload beats as it skips it, but it enters none of these
counts and is no work toward B. u_ord_ba reports the work toward A in the
same way.

A read of A's hosts keeps A busy through a chain of status terms, in which
each stage holds its term until the next stage has taken the read over. The
read's slot in the write half of u_ord_ab is the term in ``a_clk``. In
``b_clk`` the read half of u_ord_ab, the tag of u_npt_ab and its completion
store follow, or for a peer register read u_tx_b and the answer of u_regs_b.
u_owed_a combines the ``b_clk`` terms into one register, which also spans the
one-cycle gap left where a stage raises its term a cycle late, passes it to
``a_clk`` through one bn_sync and ORs it with the slot term. Once the
completion has entered u_ord_ba, the queue status of u_ord_ba and u_tx_a keep
A busy as for any TLP toward A. The reads of B's hosts take the mirror path
through u_owed_b.

A link down of A reaches the read half of u_ord_ab as a count, not only as a
level. The write half counts the rising edges of A's registered link-down flag
in two bits, which cross in Gray code beside the published counts, and writes
every non-posted entry with the count at its admission. A read whose header
was still in u_rx_a or u_xlat_a when the down was counted keeps the earlier
count, because headers leave those stages in admission order and the write
half knows how many admissions still wait for their header. The read half
discards every entry at the head whose count differs from the one it has
received, and withdraws its tag request or its output register on the same
test. The decision thus travels with the entry and depends neither on when
the down level reaches ``b_clk`` nor on whether ``b_clk`` ran during the down.
The count wraps after four downs, and such entries are then discarded on the
level below, which also reaches ``b_clk`` when ``b_clk`` was stopped through
the downs. A reset of A
does not step the count, so the read half also discards while A's down state
(link down or reset) is high in ``b_clk``, and the entries queued when it
rose, until the held-reset handshake clears the queue. Reads that have
left the read half are discarded by u_tx_b, and their tags orphaned by
u_npt_ab, on the level of A's down state in ``b_clk``.

A's registered link-down flag reaches ``b_clk`` through a bn_catch, as A's
reset does (below). A down that starts and ends while ``b_clk`` is stopped
therefore still raises A's down state in ``b_clk`` for at least three cycles
once ``b_clk`` returns, and every unit of B acts on it as on any other down.
A sampled level would miss such a down, and the reads of A's hosts that had
left B's port would not be orphaned.

B's units act for two edges after ``b_clk`` returns on what they sampled
before the stop, so a completion for A that u_npt_ab or u_regs_b hands to
u_ord_ba in those edges would escape every discard in ``b_clk``. Each
completion entry of u_ord_ba therefore carries A's link-down count as
``b_clk`` sees it, taken from u_ord_ab and delayed by two edges behind A's
down level there. A completion from u_npt_ab takes the count at its first
beat. An answer of u_regs_b takes the count of the cycle in which u_regs_b
took its read, because the answer can wait in its slot for as long as
``b_clk`` is stopped. u_ord_ba keeps those counts in a list of INT_RD_SLOTS
entries beside the slots, which u_regs_b fills and empties in the same
order. The read half of u_ord_ba,
in ``a_clk``, drops whole a completion whose count differs from the count of
u_ord_ab's write half, as it does for a contained link. The count wraps after
four downs, so a completion taken in those edges still reaches A if its link
went down four times, or a multiple of four, while ``b_clk`` was stopped.

Each side's reset is released through bn_rst_sync and used synchronously. A
reset of one side is seen by the other side as a link down of that side, and
the halves of the crossings in the other domain enter a held reset at a TLP
boundary. A held half is released only after it has seen the other half pass
through its reset states (bn_ord_hold), so a domain whose clock has not run
keeps the other domain's halves held. The other domain's internal reset is
caught by a bn_catch in bn_top, one per direction, which sets a chain of
three flops at once and samples it through a bn_sync. Every unit of a side,
the crossing halves included, sees that one synchronized signal. A reset that
starts and ends while the local clock is stopped is then still seen, for at
least three cycles, when the clock returns, and no logic samples the
asynchronous set directly.

A half whose clock returns acts for two edges on what it sampled before the
stop, because every signal from the other domain reaches it through two
synchronizer stages. Those edges can step it forward on the other half's state
from before a reset that it has not yet seen. The other half therefore does not
take its hold state as an answer right after a reset of its own. It reads the
catch chain of its reset from the other domain through its own synchronizer and
waits until the chain has cleared, which needs three edges of the other clock
after the reset ends, and one cycle more, because the chain and the hold state
cross as separate bits. Every state it then takes as an answer comes from a
step of the other half that saw the reset, so a stale step is never answered,
and the crossing counts are not cleared while a stale step may still read them.
The wait also ends when the half's own catch of the other side's reset is still
high two cycles after its release. The other side's reset then overlapped its
own, and a half that was reset has reset its synchronizers too, so it has
nothing stale to act on. Both halves then leave reset without the wait, which
keeps the start-up handshake within its bound.

For timing, the two clocks have no paths between them except into bn_sync,
the set chains of bn_catch and the read registers of dual-clock arrays
built from flops. Each such path is held to a maximum delay below the
shortest source period and carries no hold check.
