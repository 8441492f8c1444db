=====================================
Bernina-NTB interface specification
=====================================

Bernina-NTB is a non-transparent bridge between two PCIe Gen4 x8 endpoint
controllers, called side A and side B. It connects to each controller at the
transaction layer and runs on that controller's user clock (about 450 MHz).
The two clocks are asynchronous. Each side has its own ports, its own BAR0
register block and its own reset, and every rule in this document applies to
both sides alike.

In the text, *x* is one side and *y* the other. A TLP that enters at x and
leaves at y travels in direction xy. The reads that x's hosts issue through
the bridge are sent on y's link and are tracked in y's clock domain.

Each side's controller exposes three BARs of the bridge function:

* BAR0 (8 KB) holds the registers of that side and a peer region through
  which the host reaches the other side's registers.
* BAR2 is the direct window. It forwards to one translation base.
* BAR4 is the segmented window. It is split into NUM_SEGS equal segments,
  each with its own translation base.

Requests through BAR2 and BAR4 are translated and forwarded to the other
link. Completions for forwarded reads are returned to the original
requester with its requester ID and tag restored.

.. contents::
   :local:
   :depth: 1

Parameters
==========

All parameters in the first table are set on ``bn_top``. The sizes in the
second table are fixed.

.. list-table::
   :header-rows: 1
   :widths: 18 12 20 50

   * - Parameter
     - Default
     - Range
     - Meaning
   * - DATA_W
     - 512
     - 128, 256, 512
     - Data bus width in bits
   * - NUM_TAGS
     - 64
     - 8 to 128
     - Outstanding forwarded reads per direction
   * - NUM_SEGS
     - 32
     - 4 to 64, power of two
     - BAR4 segments per side
   * - NUM_RIDS
     - 32
     - 8 to 64
     - Requester-ID table entries per side
   * - CBUF_BYTES
     - 32768
     - power of two, at least 8192
     - Completion buffer per direction, in 64-byte lines
   * - P_HDR_DEPTH
     - 8
     - at least 4
     - Posted header slots per direction
   * - P_DATA_BEATS
     - 4096 / DATA_W + 8
     - at least 8 x MPS / DATA_W + 8 (16 at 512 bits)
     - Posted data beats per direction
   * - NP_DEPTH
     - 8
     - at least 8
     - Non-posted header slots per direction
   * - CPL_HDR_DEPTH
     - 8
     - at least 6
     - Completion header slots per direction
   * - CPL_DATA_BEATS
     - 4096 / DATA_W + 8
     - at least 8 x MPS / DATA_W + 4 (12 at 512 bits)
     - Completion data beats per direction
   * - CPL_TIMEOUT_RESET
     - 0x089544
     - 1 to 2^24 - 1
     - Reset value of CPL_TIMEOUT, which also times the post-reset quarantine
       of the tags

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Fixed size
     - Value
     - Note
   * - Largest payload carried
     - 512 bytes
     - Write and completion payloads
   * - Largest read
     - 4096 bytes
     - Limited by the egress side's max read request size
   * - Doorbells, scratchpads, message registers
     - 32, 8, 4
     - Per side, inbound to their owner
   * - Error report queue
     - 4 entries
     - Per side
   * - Generated-completion slots
     - 4
     - Per side, for UR completions and local register reads
   * - Peer read response slots
     - 2
     - Per side, for reads of this side's registers by the other side

One parameter of ``bn_ord`` is not brought out to ``bn_top``, which leaves it
at its default.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Parameter
     - Default
     - Meaning
   * - QUIET_CYCLES
     - 2 x 4096 / DATA_W + 16 (32 at 512 bits)
     - Cycles after a reset or a held reset in which the write half of a
       crossing reports no room (Reset of one side). The default covers the
       largest payload arriving at half the beat rate plus the receive and
       translation stages

Ports
=====

Ports are flat. Every port of side x is prefixed ``x_`` (``a_`` or ``b_``),
and every port except ``x_rst_n`` is synchronous to ``x_clk``. Each
``x_clk`` runs at 360 to 455 MHz, independently of the other. DW_CNT_W is
``$clog2(DATA_W/32 + 1)``, which is 5 at the default width.

Clock and reset
---------------

================ ===== ===== ====================================================
Port             Dir   Width Meaning
================ ===== ===== ====================================================
x_clk            in    1     User clock of controller x
x_rst_n          in    1     Reset of side x, active low, asynchronous assertion
================ ===== ===== ====================================================

Receive stream (controller to bridge)
-------------------------------------

================ ===== ========= =================================================
Port             Dir   Width     Meaning
================ ===== ========= =================================================
x_rx_hdr         in    128       TLP header, valid with the first beat
x_rx_data        in    DATA_W    Payload beat
x_rx_sop         in    1         First beat of a TLP
x_rx_eop         in    1         Last beat of a TLP
x_rx_dw_count    in    DW_CNT_W  Valid payload dwords in this beat
x_rx_bar         in    3         BAR hit, 0 to 5, or 7 for none, with the first
                                 beat
x_rx_p_valid     in    1         Posted beat valid
x_rx_p_ready     out   1         Posted beat ready
x_rx_np_valid    in    1         Non-posted beat valid
x_rx_np_ready    out   1         Non-posted beat ready
x_rx_cpl_valid   in    1         Completion beat valid
x_rx_cpl_ready   out   1         Completion beat ready
================ ===== ========= =================================================

Transmit stream (bridge to controller)
--------------------------------------

================ ===== ========= =================================================
Port             Dir   Width     Meaning
================ ===== ========= =================================================
x_tx_hdr         out   128       TLP header, valid with the first beat
x_tx_data        out   DATA_W    Payload beat
x_tx_sop         out   1         First beat of a TLP
x_tx_eop         out   1         Last beat of a TLP
x_tx_dw_count    out   DW_CNT_W  Valid payload dwords in this beat
x_tx_p_valid     out   1         Posted beat valid
x_tx_p_ready     in    1         Posted beat ready
x_tx_np_valid    out   1         Non-posted beat valid
x_tx_np_ready    in    1         Non-posted beat ready
x_tx_cpl_valid   out   1         Completion beat valid
x_tx_cpl_ready   in    1         Completion beat ready
================ ===== ========= =================================================

Transmit credits (controller to bridge)
---------------------------------------

================== ===== ===== ===============================================
Port               Dir   Width Meaning
================== ===== ===== ===============================================
x_cred_ph_limit    in    8     Posted header credit limit
x_cred_pd_limit    in    12    Posted data credit limit
x_cred_nph_limit   in    8     Non-posted header credit limit
x_cred_npd_limit   in    12    Non-posted data credit limit, ignored
x_cred_cplh_limit  in    8     Completion header credit limit
x_cred_cpld_limit  in    12    Completion data credit limit
x_cred_ph_inf      in    1     Posted header credits are infinite
x_cred_pd_inf      in    1     Posted data credits are infinite
x_cred_nph_inf     in    1     Non-posted header credits are infinite
x_cred_npd_inf     in    1     Non-posted data credits are infinite, ignored
x_cred_cplh_inf    in    1     Completion header credits are infinite
x_cred_cpld_inf    in    1     Completion data credits are infinite
================== ===== ===== ===============================================

Sideband
--------

================== ===== ===== ===============================================
Port               Dir   Width Meaning
================== ===== ===== ===============================================
x_link_state       in    2     0 L0, 1 L1, 2 down (3 is not used)
x_l1_permit        out   1     The bridge allows the link to enter L1
x_wake             out   1     The bridge has work toward x while x is in L1
x_msix_valid       out   1     MSI-X vector request
x_msix_vector      out   11    Vector number, held with valid
x_msix_ready       in    1     The controller takes the request
x_err_valid        out   1     Error report
x_err_type         out   3     Error type (see Error report)
x_err_hdr          out   128   Header of the TLP concerned
x_err_ready        in    1     The controller takes the report
================== ===== ===== ===============================================

Configuration (controller to bridge)
------------------------------------

These come from the configuration space that controller x owns.

================== ===== ===== ===============================================
Port               Dir   Width Meaning
================== ===== ===== ===============================================
x_func_id          in    16    Bus, device and function number of the bridge
                               function on link x
x_bus_master_en    in    1     Bus master enable of that function
x_max_payload      in    3     Max payload size, PCIe encoding
x_max_read_req     in    3     Max read request size, PCIe encoding
x_ro_en            in    1     Relaxed ordering enable
x_ido_en           in    1     ID-based ordering enable
x_tag10_en         in    1     10-bit tag requester enable
================== ===== ===== ===============================================

The size encodings are 0 for 128 bytes up to 5 for 4096 bytes. A max payload
size above 512 bytes is treated as 512 bytes. The bridge issues tags below
NUM_TAGS only, so ``x_tag10_en`` does not change its behaviour.

``x_func_id``, ``x_max_payload`` and ``x_max_read_req`` are read by the other
side's logic through synchronizers, so you must change them only while no
traffic flows through the bridge. ``x_bus_master_en`` may change at any time.

Bus format
==========

Header dword *i* is ``hdr[32*i +: 32]``, and the first byte on the wire of
each dword is in bits 31:24, as in the figures of the PCIe Base
Specification. A 3DW header leaves ``hdr[127:96]`` zero. TLP prefixes and
ECRC are never carried.

Payload is packed from byte lane 0 of the first beat, whatever the address.
Payload dword *j* is ``data[32*(j mod (DATA_W/32)) +: 32]`` of beat
*j* / (DATA_W/32), with its first byte in bits 7:0. Every beat of a TLP
except the last is full. A TLP without payload is one beat with sop and eop
both high and ``dw_count`` 0. A beat carries at most one TLP, so a new TLP
always starts a new beat.

Handshakes
==========

Receive port
------------

A beat transfers when its channel's valid and ready are both high. The
controller raises at most one valid per cycle. It may withdraw a first beat
that has not been taken. Once a first beat is taken, the controller keeps the
TLP on that channel until its last beat is taken, and no other channel's
valid rises in between. Valid may be low between beats.

The bridge decides admission at the first beat and reserves room for the
whole TLP. A channel's ready depends only on registers, never on any valid,
and never on another channel's queues (the table-write hold below is the one
exception). Once the first beat of a TLP is taken, the bridge keeps that
channel's ready high until the last beat. The readies of the other two
channels are low from the cycle after that first beat to the cycle in which
the last beat is taken, because no other channel's valid may rise in
between.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Channel
     - Ready is high when
   * - P
     - The posted queue toward the other side has a free header slot and room
       for the largest write that the other side's max payload size allows
   * - NP
     - The non-posted queue toward the other side has a free slot and this
       side has a free generated-completion slot. A read refused at the
       other side's egress keeps its slot until its UR completion has left
       the other side's tracker toward this side.
   * - Cpl
     - The completion buffer of this side's link can take a beat

Every ready is low while its side is in reset. A TLP taken at cycle *t* is
accounted for in the readies of cycle *t* + 1.

Table-write hold
----------------

A local BAR0 write that the bridge performs, to CTRL (0x008), to 0x010 to
0x01F (BAR2 translation, limit and BAR sizes) or to 0x400 to 0x7FF (segment
and requester-ID tables), holds all three receive readies low from the cycle
after its beat is taken until the write has taken effect. The hold lasts at
most 16 cycles. Every TLP taken after the write therefore sees the new value,
and every TLP taken before it sees the old one. Other register writes do not
hold the port.

Transmit port
-------------

The bridge raises at most one valid per cycle. It raises a valid for a first
beat only while ``x_link_state`` is L0 and only when the transmit credits for
the whole TLP are available, whatever the channel's ready. Every valid comes
from a register, gated only by ``x_link_state`` of the same cycle, with no
path from any ready. Once a first beat is taken, no
other channel's valid rises until the last beat of that TLP is taken. Valid
may be low between beats.

A first beat, once presented, stays on the bus unchanged until it is taken,
except in the cases below. Every other beat, once presented, stays on the bus
unchanged until it is taken.

The bridge withdraws a first beat that has been presented for 16 cycles or
more without being taken, in the first such cycle in which another channel
has a TLP ready to start (its first beat queued, its credits available and
the channel not passed over). A ready that is high in that cycle still takes
the beat. Valid is low in the next cycle, and the next channel in round-robin
order that has a TLP ready to start is presented in the cycle after. The
channel whose first beat was withdrawn is then passed over until its ready
has been high in a later cycle, and its TLP is presented again at its
round-robin turn. A TLP is withdrawn at most once, so once presented again it
stays on the bus until it is taken.

A first beat not yet taken also leaves the bus while the link is not in L0,
and at once when the egress rules cancel its request (Link-down containment,
Completion timeout and quarantine, Orphaned reads). Its channel is not passed
over after such a cancel. A first beat that left while the link was in L1 is
presented again after the link returns to L0. That is not a withdrawal, and
its 16 cycles are counted afresh.

The controller's ready on each transmit channel must not wait for any valid
of the bridge. It may hold ready low for backpressure, but must raise it
again without waiting for a valid, because a TLP that is presented again
after a withdrawal holds the bus until its ready is high. A channel whose
ready is high at least once in every 16 cycles never has a first beat
withdrawn. A channel whose ready keeps returning high receives every TLP,
however long each stretch of low ready is. The first beat of a channel that
is the only one with a TLP to send stays on the bus until it is taken.

The delay that a channel waiting for its ready causes the others follows
from these rules. If a channel's ready is never low for G cycles in a row,
with G above 16, each of its TLPs is taken at its first or second
presentation, and it keeps the other channels off the bus for at most 17
cycles at its first presentation and at most G cycles at its second. A
channel whose ready stays low from the first presentation of a TLP onward
delays the other channels once, by at most 17 cycles.

The first beat of the next TLP can be presented in the cycle after the last
beat of the current one, so single-beat TLPs can leave every cycle.

A TLP whose first beat was taken is finished in L0 and in L1. When
``x_link_state`` becomes down, the bridge drops the TLP it is presenting at
once, even between beats, and the controller must discard a partial TLP.

The three channels are independent streams inside the bridge. Among the
channels that have a TLP ready to start, the bridge chooses round robin at TLP
boundaries, in the order P, NP, Cpl. Completions that the bridge generates
itself leave on the Cpl channel and take a turn of their own after forwarded
completions. A posted TLP is never kept off the port by a non-posted request
or a completion that is waiting for credits. It can still wait behind each
TLP ahead of it in round-robin order that is waiting for its ready, for at
most 17 cycles when that TLP is presented for the first time, and until that
TLP's ready is next high when it is presented again after a withdrawal.

Transmit credits
----------------

The limits follow the PCIe flow-control counters. The bridge keeps one
consumed counter per credit type, 8 bits for headers and 12 bits for data.
The counters are cleared by reset and held at zero while ``x_link_state`` is
down. A TLP that needs *n* credits of a type may start when::

   (limit - (consumed + n)) mod 2^W <= 2^(W-1)

where W is the counter width, or when that type's infinite flag is set. A
window of exactly 2^(W-1) credits (2048 data or 128 header credits) is
therefore usable in full. A TLP with payload needs one header credit and
ceil(payload bytes / 16) data credits of its class. A memory read needs one
non-posted header credit and no data credit. Credits are consumed in the
cycle the first beat is taken.
Every non-posted request that the bridge sends is a memory read, so it never
uses non-posted data credits, and ``x_cred_npd_limit`` and ``x_cred_npd_inf``
are ignored. They are kept so that the credit ports match the controller's
flow-control interface.
Operations between the two register files use no link credits.

The bridge's consumed counters start from zero after a reset of side x, even
when x's link stayed up, because the bridge cannot know which of its earlier
TLPs the link partner has already returned credits for. The controller must
therefore present limits counted from the same origin: while ``x_rst_n`` is
low, it restarts its limit counters at the credits currently available, as it
does when the link goes down. A controller that keeps advancing its limits
across a reset of the bridge alone can leave the limit more than 2^(W-1)
ahead of the consumed count, and the port then never starts another TLP.

Link state, L1 permit and wake
------------------------------

``x_l1_permit`` and ``x_wake`` are levels. The rules that drive them are in
Power management. The controller should enter L1 only while ``x_l1_permit``
is high. The permit may fall during the controller's L1 entry handshake, and
the bridge then raises ``x_wake`` once the link reports L1.

MSI-X requests
--------------

``x_msix_valid`` is held high with ``x_msix_vector`` stable until the cycle
``x_msix_ready`` is high, which takes the request. The controller sends the
MSI-X message for the vector from its own MSI-X table.

Error report
------------

``x_err_valid`` is held high with ``x_err_type`` and ``x_err_hdr`` stable
until the cycle ``x_err_ready`` is high. Reports come from a queue of four
entries. An event that finds the queue full is not reported, and it sets
ERR_STATUS.OVERFLOW. Every event is counted whether or not it is reported.

.. list-table::
   :header-rows: 1
   :widths: 8 20 47 25

   * - Type
     - Name
     - Raised by, on the side named
     - Counter
   * - 0
     - ERR_UR
     - An unsupported request received at this side
     - CNT_UR
   * - 1
     - ERR_MALFORMED
     - A malformed TLP received at this side
     - CNT_MALFORMED
   * - 2
     - ERR_POISONED
     - A poisoned write received at this side
     - CNT_POISONED
   * - 3
     - ERR_UNEXP_CPL
     - A completion received at this side that matches no tag or does not
       fit it
     - CNT_UNEXP_CPL
   * - 4
     - ERR_CPL_TIMEOUT
     - A read issued on this side's link that timed out
     - CNT_TIMEOUT
   * - 5
     - ERR_PEER_DROP
     - A posted request received at this side and dropped because the other
       side is unavailable
     - CNT_PEER_DROP

``x_err_hdr`` is the header as received at the receive port. For a timeout it
is the Completer Abort completion that the bridge synthesized, with the
requester ID and tag as issued on the link (the issuing side's function ID
and the bridge tag). Its completer ID is 0, and its TC and attributes are the
request's as received. Reads that time out on the same age tick are reported
one per cycle, lowest bridge tag first. Posted TLPs dropped at egress are
counted in CNT_PEER_DROP of the egress side and are not reported, because
their header is no longer held there.

Requirements on the controller
------------------------------

The bridge relies on the following behaviour of each controller. The
controller model in the testbench provides all of it.

* It orders an MSI-X message after every TLP already taken on its transmit
  posted channel, so a doorbell interrupt never overtakes the writes before
  it.
* It never presents a TLP with a payload over 512 bytes.
* Both controllers are configured with the same max payload size, because the
  bridge never splits a TLP.
* Its transmit readies do not wait for the bridge's valids (Transmit port).
* Its credit limits follow the PCIe rules.
* It keeps ``x_clk`` running while ``x_link_state`` is L1, because
  ``x_wake`` is driven from ``x_clk``. It may stop ``x_clk`` in any other
  state, with ``x_rst_n`` low or high (Reset of one side).
* Each value of ``x_link_state`` lasts at least 4 cycles of ``x_clk``, and
  down lasts at least the local containment bound (Link-down containment).
* It discards a partial TLP on its transmit port when the link goes down.

TLP handling
============

The bridge supports memory reads and writes (MRd, MWr, 3DW or 4DW) and
completions (Cpl, CplD). The P channel carries writes and messages, the NP
channel carries reads, IO, configuration, atomic and locked requests, and
the Cpl channel carries completions. A zero-length read (Length 1, First BE
0) is forwarded as a normal read and can be used as a flush.

Classification
--------------

Every TLP taken at the receive port is checked in the order of this table,
and the first matching row decides. Completions that pass row 1 go to the
completion path (see Non-posted path). The error is raised on the side that
received the TLP.

.. list-table::
   :header-rows: 1
   :widths: 5 43 17 18 17

   * - Order
     - Condition
     - Posted request
     - Non-posted request
     - Error
   * - 1
     - Malformed: a TLP prefix, a known type on a channel other than its
       own, a type other than Cpl, CplD, CplLk and CplDLk on the Cpl
       channel, a completion with a 4DW header, payload dwords received
       different from Length, an MRd or MWr crossing a 4 KB boundary, a
       1-DW MRd or MWr with a nonzero Last BE, or a multi-DW MRd or MWr
       with a zero First or Last BE. Locked reads (MRdLk) are not checked
       here and fall to row 2
     - Dropped
     - Dropped, no completion
     - ERR_MALFORMED (also for a completion)
   * - 2
     - Unsupported: IO, configuration, atomic, locked, message or any other
       type, BAR hit other than 0, 2 and 4, window disabled (CTRL.BAR2_EN,
       CTRL.BAR4_EN or segment enable clear), last byte past the window end,
       CTRL.FWD_EN clear for BAR2 or BAR4, requester-ID miss with
       CTRL.RID_CHECK_EN set for BAR2 or BAR4, a write longer than the other
       side's max payload size, a read longer than the other side's max read
       request size, a BAR0 access that is not one dword, or two dwords
       8-byte aligned
     - Dropped
     - UR completion
     - ERR_UR
   * - 3
     - Peer unavailable, for a BAR2 or BAR4 request or a BAR0 access at
       offset 0x1000 or above: the other side's link is down, its logic is
       in reset, or the crossing toward it is held after a reset. For a
       BAR2 or BAR4 read also: the tags of the other side's link are in
       their post-reset quarantine
     - Dropped
     - UR completion
     - ERR_PEER_DROP (posted), ERR_UR (non-posted)
   * - 4
     - Poisoned (EP set) write to BAR2 or BAR4
     - Forwarded with EP set, or dropped when CTRL.POISON_DROP is set
     - Not applicable
     - ERR_POISONED
   * - 4
     - Poisoned write to BAR0, either region
     - Dropped
     - Not applicable
     - ERR_POISONED
   * - 5
     - BAR2 or BAR4
     - Forwarded
     - Forwarded
     - None
   * - 5
     - BAR0 offset below 0x1000
     - Local register write
     - Local register read
     - None
   * - 5
     - BAR0 offset 0x1000 or above
     - Internal write to the other side's registers
     - Internal read of the other side's registers
     - None

A poisoned write that is forwarded leaves translated, with EP set. Its error
report still carries the header as received, because the translation stage
follows the forwarded header one cycle later with a log-only copy of the
received header, which only the register file uses. EP on a read is ignored,
and the read leaves with EP clear.
A poisoned completion raises no error. It is forwarded with EP set when it
carries data, and with EP clear when it does not. A CplLk or CplDLk that
passes row 1 is dropped and raises ERR_UNEXP_CPL, because the bridge never
forwards a locked read. A UR completion is sent on this side's transmit port
from a generated-completion slot reserved at admission.

Window arithmetic
-----------------

Every BAR is a naturally aligned power of two. The request's span is Length
x 4 bytes from its dword-aligned address. Byte enables do not enter the
window check.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Window
     - Offset and end check
     - Translated address
   * - BAR0
     - offset = address mod 8192
     - Not translated
   * - BAR2
     - offset = address mod 2^BAR_SIZE.BAR2_LOG2. Past the end when
       offset + span > BAR2_LIMIT
     - BAR2_XLAT + offset
   * - BAR4
     - offset = address mod 2^BAR_SIZE.BAR4_LOG2, segment size S =
       2^(BAR4_LOG2 - log2(NUM_SEGS)), segment = offset / S. Past the end
       when (offset mod S) + span > S
     - SEG_BASE[segment] + (offset mod S)

Software must keep S at 4 KB or more, so BAR4_LOG2 must be at least 12 +
log2(NUM_SEGS), and BAR2_LOG2 at least 12. Other values are not supported.
Segments are then at least 4 KB and aligned to their size, so a BAR4 request
that runs past the end of its segment always crosses a 4 KB boundary. It is
reported as malformed (row 1) and never reaches the end check of row 2. A
BAR2 request runs past the window when it reaches BAR2_LIMIT, and the reset
value of 0 makes every BAR2 request unsupported.

Translation bases are 4 KB aligned, so address bits 11:0, byte enables and
payload lane positions never change. When the translated address is at or
above 4 GB the forwarded header is 4DW, and below 4 GB it is 3DW, whatever
the format received. The processing hint bits move with the address.

Requester-ID table
------------------

The table has NUM_RIDS entries of {valid, requester ID}. All entries are
compared at once, and when several valid entries match, the lowest index is
used. The hit index is used for the requester check (row 2) and for
ID-based ordering.

Header rewrite at egress
------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - TLP
     - Fields changed on the way out of side y
   * - Forwarded request
     - Address translated and format set as above. Requester ID set to
       ``y_func_id``. For a read, Tag set to the bridge tag (bits 9:8 zero).
       RO cleared if ``y_ro_en`` is clear, IDO cleared if ``y_ido_en`` is
       clear. EP kept for a poisoned write and cleared on a request without
       data
   * - Forwarded completion
     - Completer ID set to ``y_func_id``. Requester ID and Tag restored to
       the original request's. EP cleared on a completion without data
   * - Other fields
     - Passed unchanged (Length, byte enables, TC, TD, NS, AT, status, Byte
       Count, Lower Address)

Completions made by the bridge
------------------------------

Every completion the bridge makes copies TC and the RO, NS and IDO attributes
of its request, and carries the completer ID of the side it leaves from.

.. list-table::
   :header-rows: 1
   :widths: 22 12 16 22 28

   * - Cause
     - Type
     - Status
     - Byte Count
     - Lower Address
   * - Unsupported request at ingress (rows 2 and 3)
     - Cpl, or CplLk for a locked read
     - UR
     - From Length and byte enables for a memory read (1 for a zero-length
       read). The operand size for an AtomicOp, which is 4 times Length for
       FetchAdd and Swap and 2 times Length for CAS. 4 for other requests
     - Request address bits 6:0 (bits 1:0 zero) for a memory read, locked
       or not, 0 for other requests
   * - Local or peer register read
     - CplD, 1 or 2 DW
     - SC
     - From Length and byte enables
     - Address of the first enabled byte
   * - Read refused at egress or lost to a link-down flush
     - Cpl
     - UR
     - Bytes still expected
     - Address of the first byte still expected, bits 6:0
   * - Read timed out
     - Cpl
     - CA
     - Bytes still expected
     - Address of the first byte still expected, bits 6:0

The byte count from Length and byte enables is the number of bytes from the
first enabled byte of the first dword to the last enabled byte of the last
dword, as the PCIe Base Specification defines it for a read completion.

Registers
=========

Each side's BAR0 is 8 KB. Offsets below 0x1000 are that side's own registers,
served in its own clock. Offsets from 0x1000 are the peer region, whose
accesses travel as internal operations to the other side's register file.

Accesses are one dword, or two dwords 8-byte aligned. A write updates only
the bytes whose byte enable is set. A two-dword access acts as two accesses
in address order. Unmapped offsets, including table entries at or above
NUM_SEGS or NUM_RIDS and unmapped offsets of the peer region, read 0 and
ignore writes. Reserved bits read 0 and ignore writes. Reads have no side
effects. Local accesses take effect in the order they are taken at the
receive port, so a read taken after a write returns the written value.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Access
     - Meaning
   * - RO
     - Read only
   * - RW
     - Read and write
   * - RW1C
     - Read. Writing 1 clears the bit
   * - W1S, W1C
     - Writing 1 sets or clears the bit in DB_MASK. Reads return DB_MASK
   * - WC
     - Read. A write with any byte enabled clears the whole register
   * - WO
     - Write only. Reads return 0

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 14 18 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x424E0100
     - Block ID and version
   * - 0x004
     - CAP
     - RO
     - see fields
     - Sizes of this build
   * - 0x008
     - CTRL
     - RW
     - 0x00000010
     - Forwarding controls
   * - 0x00C
     - STATUS
     - RO
     - see fields
     - Link status
   * - 0x010
     - BAR2_XLAT_LO
     - RW
     - 0
     - [31:12] BAR2 translation base bits 31:12, [11:0] read 0
   * - 0x014
     - BAR2_XLAT_HI
     - RW
     - 0
     - BAR2 translation base bits 63:32
   * - 0x018
     - BAR2_LIMIT
     - RW
     - 0
     - BAR2 window length in bytes
   * - 0x01C
     - BAR_SIZE
     - RW
     - 0x00001414
     - BAR sizes
   * - 0x020
     - CPL_TIMEOUT
     - RW
     - CPL_TIMEOUT_RESET
     - [23:0] clock cycles per completion age tick
   * - 0x024
     - L1_HYST
     - RW
     - 0x00000020
     - [7:0] idle cycles before L1 permit
   * - 0x028
     - COALESCE
     - RW
     - 0
     - [15:0] MSI-X hold-off cycles
   * - 0x02C
     - ERR_STATUS
     - RW1C
     - 0
     - [0] OVERFLOW, an error event found the report queue full
   * - 0x040
     - CNT_UR
     - WC
     - 0
     - ERR_UR events
   * - 0x044
     - CNT_MALFORMED
     - WC
     - 0
     - ERR_MALFORMED events
   * - 0x048
     - CNT_POISONED
     - WC
     - 0
     - ERR_POISONED events
   * - 0x04C
     - CNT_PEER_DROP
     - WC
     - 0
     - ERR_PEER_DROP events plus posted TLPs dropped at this side's egress
   * - 0x050
     - CNT_UNEXP_CPL
     - WC
     - 0
     - ERR_UNEXP_CPL events
   * - 0x054
     - CNT_TIMEOUT
     - WC
     - 0
     - ERR_CPL_TIMEOUT events
   * - 0x080
     - DB_STATUS
     - RW1C
     - 0
     - Inbound doorbells, set by the other side
   * - 0x084
     - DB_MASK
     - RW
     - 0
     - Doorbell masks, 1 is masked
   * - 0x088
     - DB_MASK_SET
     - W1S
     - 0
     - Sets DB_MASK bits
   * - 0x08C
     - DB_MASK_CLR
     - W1C
     - 0
     - Clears DB_MASK bits
   * - 0x090
     - MSG_STATUS
     - RW1C
     - 0
     - [3:0] inbound message *i* full
   * - 0x100 + 4i
     - VEC_MAP[i]
     - RW
     - i
     - [10:0] MSI-X vector of doorbell *i*, *i* < 32
   * - 0x200 + 4i
     - SPAD[i]
     - RW
     - 0
     - Scratchpad *i*, *i* < 8
   * - 0x240 + 4i
     - MSG_IN[i]
     - RO
     - 0
     - Inbound message *i*, *i* < 4
   * - 0x400 + 8s
     - SEG_LO[s]
     - RW
     - 0
     - [31:12] segment base bits 31:12, [0] EN, *s* < NUM_SEGS
   * - 0x404 + 8s
     - SEG_HI[s]
     - RW
     - 0
     - Segment base bits 63:32
   * - 0x600 + 4r
     - RID[r]
     - RW
     - 0
     - [31] VALID, [15:0] requester ID, *r* < NUM_RIDS
   * - 0x1000
     - PEER_DB_SET
     - WO
     -
     - Sets the other side's DB_STATUS bits written as 1
   * - 0x1200 + 4i
     - PEER_SPAD[i]
     - RW
     -
     - The other side's SPAD[i]
   * - 0x1240 + 4i
     - PEER_MSG[i]
     - WO
     -
     - Writes the other side's MSG_IN[i] and sets its MSG_STATUS bit *i*

All counters saturate at 0xFFFFFFFF. A counter counts every event of its
cycle, so two events in one cycle add two.

Register fields
---------------

.. list-table::
   :header-rows: 1
   :widths: 18 10 20 52

   * - Register
     - Bits
     - Field
     - Meaning
   * - CAP
     - 7:0
     - NUM_SEGS
     - BAR4 segments
   * - CAP
     - 15:8
     - NUM_RIDS
     - Requester-ID table entries
   * - CAP
     - 23:16
     - MAX_TAG
     - NUM_TAGS - 1 (0x003F2020 at the defaults)
   * - CTRL
     - 0
     - FWD_EN
     - Forward BAR2 and BAR4 requests
   * - CTRL
     - 1
     - BAR2_EN
     - BAR2 window enabled
   * - CTRL
     - 2
     - BAR4_EN
     - BAR4 window enabled
   * - CTRL
     - 3
     - POISON_DROP
     - Drop poisoned writes instead of forwarding them
   * - CTRL
     - 4
     - RID_CHECK_EN
     - Requests whose requester ID misses the table are unsupported
   * - STATUS
     - 1:0
     - LINK
     - This side's ``x_link_state``
   * - STATUS
     - 2
     - PEER_DOWN
     - The other side's link is down or its logic is in reset (1 after reset
       until the other side's state arrives)
   * - BAR_SIZE
     - 5:0
     - BAR2_LOG2
     - log2 of the BAR2 size in bytes, 20 (1 MB) at reset
   * - BAR_SIZE
     - 13:8
     - BAR4_LOG2
     - log2 of the BAR4 size in bytes, 20 (1 MB) at reset
   * - SEG_LO
     - 0
     - EN
     - Segment enabled
   * - SEG_LO
     - 31:12
     - BASE_LO
     - Segment base bits 31:12
   * - RID
     - 15:0
     - ID
     - Requester ID
   * - RID
     - 31
     - VALID
     - Entry valid

The reset value of CPL_TIMEOUT is the parameter CPL_TIMEOUT_RESET. Its
default of 0x089544 (562,500 cycles per tick) gives a completion timeout of
10 ms at 450 MHz. A CPL_TIMEOUT of 0 is not supported.

Peer operations
===============

A write to the peer region rings a doorbell, writes a scratchpad or sends a
message. It travels as an internal posted operation through the posted queue
toward the other side, in stream order with forwarded writes, and at y's
egress it is handed to y's register file instead of the link. An internal
operation uses no link credits and is delivered in any link state of y. A
doorbell therefore takes effect, and its MSI-X request is made, only after
every write that x sent before it has been taken by y's controller. The
controller then orders the MSI-X message behind those writes.

A read of PEER_SPAD travels as an internal non-posted operation. Y's register
file answers with a completion that returns through the completion queue
toward x, and x's transmit port sends it with the original requester ID and
tag. An internal read is selected only when y has a free peer read response
slot, so reads between the two hosts in both directions at once never
deadlock. Reads of WO peer registers return 0.

Doorbells
---------

DB_STATUS bit *i* is set by a PEER_DB_SET write from the other side with bit
*i* set, and cleared by a local write of 1. A doorbell event for bit *i* is
raised by every peer write that sets it while DB_MASK bit *i* is clear, and
by a DB_MASK write that clears bit *i* while DB_STATUS bit *i* is set. Each
event requests vector VEC_MAP[i].

Scratchpads and messages
------------------------

SPAD[i] can be written by its owner and by the other side through
PEER_SPAD[i]. A PEER_MSG[i] write stores the data in MSG_IN[i], sets
MSG_STATUS bit *i* and raises a message event, even when the bit is already
set (the older message is overwritten). Software clears MSG_STATUS bit *i*
when it has read the message.

MSI-X vectors and coalescing
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Source
     - Vector
     - Event
   * - Doorbell *i*
     - VEC_MAP[i]
     - As above
   * - Message
     - 32
     - A PEER_MSG write arrived
   * - Link
     - 33
     - STATUS.PEER_DOWN changed
   * - Error
     - 34
     - Any error event of this side, reported or not (posted TLPs dropped at
       egress raise none)

Each of the 35 sources has a pending bit. An event sets it, and pending
sources yield requests on ``x_msix_valid`` one at a time. When several
sources are pending, the order of their requests is free. Coalescing works
per vector. When a request is taken, every pending source mapped to that
vector is cleared by it, and every source mapped to that vector makes no new
request for COALESCE cycles. Events in that time merge into one request made
when the hold-off ends. With COALESCE at 0 there is no hold-off. A source
pending when its VEC_MAP entry is rewritten makes its request on the old
vector, the new one or both. A hold-off in progress ends by the COALESCE
value of each cycle. A doorbell
source that is pending when its DB_MASK bit is set makes no request until the
bit is cleared.

Ordering
========

The bridge keeps the PCIe ordering rules for each direction at one point, the
egress selection toward the transmit port. "Earlier" below means taken
earlier at x's receive port. A posted TLP counts as sent when its last beat
is taken by y's controller, handed to y's register file, or dropped at y's
egress.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - TLP
     - Rule
   * - Posted
     - Strictly first in, first out, forwarded and internal alike. RO does not
       let a write pass another. A posted TLP never waits for a non-posted
       request or a completion at admission or in the queues, and at the
       transmit port only as bounded in Transmit port
   * - Non-posted
     - Leave in arrival order. A request is put on its stream only after every
       earlier posted TLP has been sent. With IDO set it waits only for the
       earlier posted TLPs of the same requester ID
   * - Completion
     - Leave in the order they enter the completion queue. A completion waits
       for every earlier posted TLP. With RO set it waits for none, and with
       IDO set only for the earlier posted TLPs whose requester ID is its
       completer ID
   * - Posted and completion
     - Always may pass non-posted requests

Posted TLPs carry a sequence number of log2(P_HDR_DEPTH) + 2 bits. Each
non-posted and completion entry takes a snapshot when it is written, which
is the last posted TLP written for a plain entry and the last posted TLP of
its requester for an IDO entry. It also records the posted count at that
time, and carries a cleared flag. The flag is set when the entry becomes
visible in y's domain if every posted TLP up to the snapshot has been sent,
and otherwise by the compare against each departing posted TLP. The arrival
compare counts a posted TLP sent in the same cycle, because the departing
compare covers only entries that were already visible. It measures the
snapshot from the recorded count, so a snapshot taken from an old requester
entry is never misread after a wrap. Selection tests only the registered
flag. A flag set in one cycle allows selection in the next, and an entry
that waits without bound for a tag, buffer space or credits never compares
a sequence number that has wrapped.

The posted TLPs of one requester ID are found through the requester-ID table.
The write half keeps, for each table entry, a pending bit and the sequence
number of the last posted TLP of that requester. Every requester ID that
misses the table shares one more entry, the miss barrier. A posted TLP that
misses the table moves the miss barrier to itself, as a hit moves its own
entry, so an IDO request or completion that misses waits for every earlier
posted TLP from a missing requester. This holds with CTRL.RID_CHECK_EN clear
as well. Any write to the requester-ID table sets every entry, and the miss
barrier, to the last posted TLP taken before it, so an IDO request or
completion after the write waits for every posted TLP before the write.
Attributes are used as received, before the egress rewrite.

Pending bits and the miss barrier are cleared from the count of posted TLPs
sent at y's transmit port, which crosses back to x's domain. The count of
posted TLPs read out of the queue is not used, because a TLP read into the
transmit unit may still be waiting there. The write half steps its own copy
of the sent count by at most one per cycle toward the value that arrives,
and clears every entry whose sequence number equals the stepped value. A
modular compare would misread a lag of more than half the sequence space.
When an entry is set and cleared in one cycle, the set wins.

Whether a completion waits for a posted TLP that arrived at x's receive port
after the completion itself is free, because the order is fixed only when
the completion enters the completion queue. Completions of one request stay
in order. The order between completions for reads on the link and completions
for peer register reads, which enter the same queue from two producers, is
free.

Model checking
--------------

Two Murphi models check these rules (Bernina-NTB test plan, Murphi models).

Non-posted path
===============

Tags and buffer reservation
---------------------------

A forwarded read from x is issued on y's link with a bridge tag. Each
direction has NUM_TAGS tags in a first in, first out free list. When the
quarantine that follows reset ends, the tags join the list one per cycle in
ascending order, and a tag freed meanwhile joins it behind those already
there. A freed tag joins the tail, after its quarantine if it has
one, so a tag returns to use as late as possible.

A read is selected only when it gets a tag and buffer space for the worst
case of being split at every 64-byte boundary, that is one line per 64-byte
aligned block that its dword span touches. The buffer holds CBUF_BYTES / 64
lines. Each completion is stored from the start of a new line. The lines
reserved for a tag but never written return when the tag is freed, and
stored lines return as they drain toward x. The free lines, the reserved
lines not yet written and the stored lines always add up to the buffer size.

Completions
-----------

The expected byte count is computed when the read is issued, from its Length
and byte enables (1 for a zero-length read). A completion on y's Cpl channel
is matched by its tag alone. A completion fits its tag when the tag is in
use and not quarantined and the tag still has reserved room for the
completion's header and for its payload lines. A successful completion must
also carry data, and the bytes it carries must not exceed the bytes still
expected. A successful completion carries min(Byte Count, Length x 4 - Lower
Address bits 1:0) bytes, which are taken off the bytes expected.

A tag is freed exactly once, by the first of:

* a completion that brings the bytes expected to zero
* a completion with any status other than successful (it is forwarded)
* a timeout
* a link-down flush

Events on one tag that fall in one cycle are ranked in Requests that meet.
A completion that does not fit is dropped whole without changing the tag and
raises ERR_UNEXP_CPL at y.

A completion is matched and checked for fit at its first beat, and it changes
the tag at its last beat. A tag that leaves use between the two beats (by a
timeout, a flush or a cancel) no longer takes the completion, which is then
dropped as unexpected. A malformed completion (Classification, row 1) is
dropped whole without changing the tag and raises only ERR_MALFORMED.

Completion timeout and quarantine
---------------------------------

Every tag has an age counter, and all counters advance together on a tick
every CPL_TIMEOUT cycles of y's clock. The age starts at the grant of the tag
and starts again when the first beat of its read is taken at y's port. A tag
times out when its age reaches 8 ticks, so between 7 and 8 tick intervals
after its read left, or after the grant for a read that never left. The
bridge then synthesizes a Completer Abort completion toward x and raises
ERR_CPL_TIMEOUT at y. A timed-out tag stays quarantined for 8 more ticks
before it returns to the free list, so a late completion from a slow
completer meets a quarantined tag and is dropped as unexpected. The bridge
relies on time here. A completer that answers more than two timeout
intervals after the request can meet a reused tag, so you must not use the
bridge with one.

After the grant, a read can still wait in y's transmit unit for the NP ready
or for credits. A read whose tag times out while it waits never leaves
afterwards. It is removed from the transmit unit, and the requester receives
only the Completer Abort. The error report at y is the usual ERR_CPL_TIMEOUT
with the bridge tag, although the read never reached the link. A read whose
first beat is taken before its tag times out, or in the cycle its age
reaches 8 ticks, is outstanding with a new age, and its late completion
meets the quarantine.

After a reset of y, whatever the link state, power-up included, every tag of
direction xy starts quarantined for 8 ticks
of CPL_TIMEOUT_RESET cycles, whatever software writes to CPL_TIMEOUT in the
meantime. During that time forwarded reads from x
toward y are answered with UR at x's ingress (Classification, row 3).

Synthesized completions toward the requester leave one per cycle. For one
tag, a synthesized completion leaves after every stored completion of that
tag. Between tags the order is free.

Orphaned reads
--------------

When x's link goes down or x's logic is reset, every tag in use in direction
xy becomes orphaned. Its completions, received or synthesized, are
discarded without a report while the tag is in use, and the tag is freed by
the completion that ends it, or is quarantined as after a timeout if none
does. A completion that arrives after the tag timed out meets the quarantined
tag and is dropped as unexpected, as for any read (Completion timeout and
quarantine). A tag that a
link-down flush of y left owed a UR completion is orphaned as well. Its owed
completion is discarded and the tag is then quarantined, so x never receives
a completion for a read it has forgotten. Non-posted requests from x that
have not left y's port when x's down state has crossed, including those still
in x's receive and translation stages at the down, are discarded without a
completion when they reach the head of their queue. If ``y_clk`` was stopped
through x's down, this includes the requests that x took after its link
returned and before ``y_clk`` ran again, which then end at their requester's
completion timeout. A request that x takes after its link has returned but
before its down state has crossed, which only a down shorter than Requirements
on the controller allows, is either answered or discarded without a
completion.
Reads and internal register reads of x that have already left the queue and
wait in y's transmit unit are discarded there, so neither they nor their
answers reach y's link or x. The tag of a discarded read is quarantined as
after a timeout, without a completion or an error report.
Posted TLPs from x already queued toward y are still delivered.
Discarded completions of orphaned tags raise no error, but the timeout of an
orphaned tag raises ERR_CPL_TIMEOUT at y as usual.

X's link state and reset reach y's domain through a synchronizer, so a read
of x's hosts can still leave at y's port in the cycles before x's down state
has crossed. Such a read is outstanding as usual. Its tag is orphaned once
the down state has crossed, and its completion is discarded without an
error, so nothing reaches x.

Power management
================

Each side's wide datapath is clock gated in two groups, ingress and egress.
A group's enable is high while any producer feeding it requests it or any of
its stages holds a valid item, and falls in the cycle after the last request
clears. Control logic, queue counters, registers, tag tables and credit
counters stay on the free-running clock. The enables are
``u_pm_a.ing_en``, ``u_pm_a.egr_en``, ``u_pm_b.ing_en`` and
``u_pm_b.egr_en`` inside ``bn_top``, for measurement.

Side x is busy while any of the following holds:

* a TLP or internal operation is queued or in flight toward x, including one
  that waits at x's transmit port for its ready or credits
* a read of x's hosts has been taken at x's receive port and its completion
  has not left x's transmit port, unless the read has ended without one as
  given in Link-down containment and Reset of one side
* a generated completion or an MSI-X request of x is pending
* a read that the bridge issued on x's link is outstanding
* a read of x's hosts is outstanding on y's link, also after x's link went
  down or x was reset, until its completion or its timeout ends it at y

Status from y's domain reaches x through a synchronizer. The read condition
above stays true for two cycles of x after its terms have cleared, because
two terms that hand a read over to each other cross by separate
synchronizers, either of which can take a cycle longer. Side x can therefore
read busy for a few cycles after the last completion toward it has left its
transmit port.

A request from y's hosts counts toward x once its header leaves y's
translation stages with a route toward x. Side x can be granted L1 in the
cycles before that, and the wake rule below then brings it back. A request
that stays at y (a local register access, or a request that is refused,
dropped or malformed) never makes x busy, and neither does a completion at
y's port that meets no tag in use.

``x_l1_permit`` is high when the link is L0 or L1, x is not busy, x is not in
link-down containment, and x has been idle for L1_HYST cycles. Any busy
condition or datapath request restarts the idle count and drops the permit.
A TLP taken at x's receive port is a datapath request from its first beat
until it has left the translation stages, so a write to L1_HYST restarts the
count, which then runs against the new value.

``x_wake`` rises when the link is L1 and x is busy, and stays high until the
link reports L0. Work that arrives during the controller's L1 entry
handshake therefore wakes the link once it is in L1. A doorbell toward a
sleeping side wakes it in the same way. TLPs toward x start only in L0.

Both outputs are driven from registers, so each follows its conditions one
cycle late. The permit falls in the cycle after work appears, and wake rises
in the cycle after busy meets L1 and falls in the cycle after the link reports
L0. A controller that starts L1 entry in the one cycle in which the permit
still reads high after work has appeared is safe, because the work keeps x
busy until it leaves in L0, so wake is raised once the link reports L1, as for
any work that arrives during the entry handshake.

Performance targets
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Target
     - Conditions
   * - Posted throughput at least 99% of offered
     - Back-to-back 256-byte writes in both directions at link payload rate
       (one per 8.1 cycles), over 20,000 cycles, clocks 0.5% apart, with
       transmit backpressure
   * - Posted latency at most 24 cycles
     - From the cycle a write's first beat is taken at x's receive port to the
       cycle its first beat is taken at y's transmit port, in y's cycles, for
       the writes of the throughput target with no other traffic. Each
       transmit ready of y is high in each cycle with probability 0.8 and is
       never low for more than 16 cycles in a row, and y's posted credits
       never run short. A read or completion waiting for its ready at y's
       transmit port adds the waits given under Transmit port.
   * - Read throughput at least 90% of completion payload rate
     - 512-byte reads, completer latency 1.5 us
   * - Each enable active in under 15% of cycles
     - 10% load
   * - L1 permit within 64 cycles
     - After the last TLP taken at an idle side's transmit port, L1_HYST at
       its reset value

Link-down containment
=====================

When ``x_link_state`` becomes down, side x enters containment, which ends
when the link returns to L0. Containment has two parts with separate bounds.

Local containment is bounded in x's cycles and, apart from the internal
reads described below, independently of side y. It starts in the cycle after
the first one in which ``x_link_state`` shows down, and every tag
outstanding on x's link is marked as owed a UR completion in that cycle (the
flush). Every forwarded posted TLP and completion queued toward x is
discarded (posted ones are counted in x's CNT_PEER_DROP), and every
forwarded read queued toward x is refused. A TLP is queued once y has taken
its last beat and written it whole into the crossing toward x, and the bound
covers the TLPs queued when containment starts. A TLP that y is still
receiving then arrives at y's pace, so the bound does not cover it, and
neither does one that y takes later. It is discarded whole once it has
arrived if x is still in containment, and delivered whole otherwise. A
completion whose first beat y took before it had seen x's down is discarded
whole in either case, because it answers a read that x has forgotten. A
refusal is taken in the cycle it is offered, whatever y's completion path
does. A refused read keeps its non-posted slot until its UR completion has
left the tracker toward y, so the refusals held for y never outnumber
NP_DEPTH and always have room. Local containment ends within P_DATA_BEATS +
P_HDR_DEPTH + CPL_DATA_BEATS + CPL_HDR_DEPTH + NP_DEPTH + 16 cycles of
``x_clk`` after it starts.

Internal operations queued toward x are delivered to x's register file
instead (see below). An internal read at the head of its queue waits for a
free peer read response slot of x, and a slot is freed only when an earlier
answer has entered the completion queue toward y. The cycles of that wait
depend on y's completion path and are not counted in the bound. The reads
queued behind it are refused after it.

Delivery sends the owed completions toward y. They are the completions
stored before the link went down, the UR completions of the flushed tags and
those of the refused reads. An owed tag stays out of the free list until its
synthesized completion has entered the completion queue toward y, and is then
quarantined as after a timeout. Delivery ends within CBUF_BYTES × 8 / DATA_W
+ NUM_TAGS + NP_DEPTH + 32 cycles of ``y_clk`` in which y's link is L0, y's
Cpl ready is high, the completion at the head has its credits, and no other
transmit stream holds y's port. The first term is the buffer's size in beats,
which is CBUF_BYTES / 64 at the default width.

While x is down, y treats x as unavailable (Classification, row 3), and
internal operations already queued toward x are still delivered to x's
register file. The other side's STATUS.PEER_DOWN is set and raises the link
event. Side y acts on every down of x, also one that starts and ends while
``y_clk`` is stopped, once ``y_clk`` runs again, and raises the link event for
it. X's down state crosses like a reset of x (Reset of one side). It rises in
y's domain at the second edge of ``y_clk`` after x has registered its link as
down, or after ``y_clk`` returns, and falls at the fifth edge after x has
registered its link as up again. A completion for x that y hands toward x in
the first edges after ``y_clk`` returns, before y has acted on such a down,
is discarded in x's domain without a report. This holds unless x's link went
down a multiple of four times while ``y_clk`` was stopped.

If y's bus master enable is clear, forwarded writes toward y are dropped at
y's egress and counted in y's CNT_PEER_DROP, and forwarded reads toward y
are refused with a UR completion. Internal operations and completions toward
y continue.

These egress rules apply to every request held between the head of its queue
and y's port, including those already waiting in y's transmit unit for a
ready or for credits. No forwarded request starts at y's port in a cycle that
follows a cycle with y's bus master enable clear. A TLP whose first beat was
taken before that is finished. A refused read that already holds a bridge
tag is answered through its tag, with the UR completion of a link-down flush,
and the tag is then quarantined as after a timeout.

No cancel by these rules or by the requester-down discard (Orphaned reads)
applies to a request whose first beat is taken in the cycle of the cancel,
because the valid of a first beat is already low in the cycle in which a
rule first applies to it. Such a read is outstanding as usual, with its
normal timeout and quarantine.

A down shorter than Requirements on the controller allows still causes the
flush. Containment then ends when the link returns to L0, and whatever is
still queued toward x is delivered, apart from the completions that y took
before it had seen the down.

Reset of one side
=================

A reset of side x resets all of x's logic: its registers return to their
reset values (so forwarding is off), its counters clear, and everything held
in x's domain is lost. This includes the TLPs inside both crossings, the tags
of reads issued on x's link and the completions stored for them. While x's
logic is in reset, none of x's ports accepts or presents a transfer: every
ready, valid, ``x_l1_permit`` and ``x_wake`` is low. ``x_rst_n`` may assert
at any time. The internal reset asserts at once and is released on the third
rising edge of ``x_clk`` after ``x_rst_n`` rises.

Side y treats a reset of x like a link down of x, with these differences:

* The halves of the two crossings that lie in y's domain enter a held
  reset. The write half of the crossing toward x is held at once. The read
  half of the crossing from x is held only at a TLP boundary, so y's
  transmit port finishes the TLP it has started.
* Every TLP toward x that y admitted before the hold and that has not yet
  entered the crossing is lost whole. This covers a TLP still arriving at
  y's receive port, however late its last beat comes, and a complete TLP
  whose header is still in the receive or translation stages. Its channel's
  ready stays high until the last beat (Receive port), no part of it reaches
  x, and no error is reported for it.
* While the crossing toward x is held, y's admission reserves nothing in it.
  Posted requests from y toward x are dropped with ERR_PEER_DROP and
  non-posted ones get a UR completion. Local BAR0 accesses at y are served
  normally.
* Y's requests that were lost as above or inside x's domain (reads queued
  toward x or outstanding on x's link, completions on their way back, and
  peer reads of x's registers) get no completion from the bridge. They end
  at their requester's completion timeout.
* Reads of x's hosts outstanding on y's link become orphaned (see Orphaned
  reads).

The held halves leave reset through a handshake between the domains. A half
leaves its held state only after it has seen the other half pass through its
reset states, so a value that the other domain holds from before its reset,
or from before its clock first ran, never releases it. A side whose clock is
stopped therefore counts as in reset. This covers power-up, when one clock
can start later than the other, and a controller that stops ``x_clk``, with
``x_rst_n`` low or high. The halves in y's domain stay held until ``x_clk``
runs and x's halves have completed the handshake.

A reset of x is seen in y's domain even if it begins and ends while ``y_clk``
is stopped. X's internal reset sets a three-flop chain in y's domain at once,
and y samples that chain through a two-stage synchronizer (bn_catch).
Every unit in y's domain sees the same synchronous signal, which rises at the
second edge of ``y_clk`` after x's reset asserts, or after ``y_clk`` returns,
and falls at the fifth edge after x's internal reset is released. It is high
for at least three cycles of ``y_clk``. From then on, y treats x as down (its
requesters' reads outstanding on y's link are orphaned) and y's crossing
halves act as if x's reset had just asserted. A read half finishes the TLP it
has started and starts no other, and both halves wait for a new handshake.

Y's logic acts in the first two edges after ``y_clk`` returns on what it
sampled before the stop, so a reset of x that began and ended while ``y_clk``
was stopped reaches y's units from the third edge on. In those two edges a
half in y's domain can still run. A read half can start TLPs that x queued
before its reset, and sends each of them whole, and a write half can still
admit TLPs toward x, which are lost with the crossing. After its own reset,
each of x's halves waits until y's chain has cleared before it takes the hold
state of y's halves as an answer, unless a reset of y overlapped x's reset.
The chain clears only at the third edge of ``y_clk`` after x's reset ends,
when y's halves have seen the reset, so no state they took in those first two
edges counts as an answer, and x's crossing counts stay as they were until
y's halves have stopped.

The read half in y's domain enters its held state only at a TLP boundary, once
it has handed the TLP from x that it had started to y's transmit unit, and
that TLP drains only as fast as y's port takes it. The handshake ends within
16 cycles of each clock after the later of two events: the release of x's
internal reset, and the last beat of that TLP taken at y's transmit port. The
TLP has at most 4096 / DATA_W beats (8 at the default width), and each of them
waits for y's controller to assert that channel's ready, so the handshake
takes as long as y's controller holds the ready low. Until the handshake ends,
each side treats the other as unavailable. Local BAR0 accesses at x are served
from the first cycle its readies are high.

After the handshake, the write half of each crossing reports no room for
QUIET_CYCLES cycles of its own clock (32 at the default width), so neither
side starts a new TLP on its P or NP channel for that time. A TLP taken while
the crossing was held, even in its last held cycle, reserved nothing. Its
header, and the header of a TLP lost as above, carry a no-reservation mark
through the receive and translation stages, and the write half ignores
headers with that mark. A dropped or lost TLP's header is therefore never
taken as the header of a later TLP.

Reads from y toward x's link also get UR until the post-reset quarantine of
that direction ends.

Queue storage
=============

Every queue of a crossing is stored in bn_rf_2c, an array with a write port
on the clock of the write half and a registered read port on the clock of the
read half. The posted and completion data arrays run on the gated datapath
clocks (Power management), and the header and order arrays on the
free-running clocks. Whatever memory the wrapper is built from, it keeps this
contract:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Port
     - Rule
   * - Write
     - At a rising edge of ``wclk`` with ``we`` high, ``wdata`` is stored at
       ``waddr``. Every bit is written
   * - Read
     - At a rising edge of ``rclk`` with ``re`` high, ``rdata`` takes the word
       at ``raddr``. At every other edge of ``rclk``, and while ``rclk`` is
       stopped, ``rdata`` holds its value
   * - Both
     - A word is read only after the Gray count that publishes it has
       crossed, so no word is read at an edge that writes it

The read half relies on the hold. A beat of a posted write or a completion
is read into the register once and waits there while y's transmit port holds
its ready low, and its space is returned to the write half at the read, so
the word can be written again before the beat leaves. A memory whose output
does not hold while ``re`` is low, one that follows its address or drives
unknown data, must be placed behind a holding register inside bn_rf_2c that
loads only on a read.

Requests that meet
==================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A window, segment, limit, control or requester-ID table write and
       traffic that uses it
     - The table-write hold orders them. TLPs taken before the write use the
       old value, and TLPs taken after it use the new one
   * - A requester-ID table rewrite with traffic from the moved requester
       queued
     - Every IDO request or completion taken after the write waits for every
       posted TLP taken before it
   * - A peer doorbell set and a local write of 1 to the same bit in one
       cycle
     - The bit stays set and the event is raised
   * - A DB_MASK_SET and DB_MASK_CLR bit in one two-dword write
     - Address order, so the bit ends clear
   * - A peer scratchpad write and a local write to the same SPAD in one
       cycle
     - The peer's write is applied last, so its enabled bytes win
   * - A peer scratchpad read and a local write to the same SPAD
     - The order is free. The read returns the old or the new value
   * - A status bit set (MSG_STATUS, ERR_STATUS) and a write of 1 to it in
       one cycle
     - The bit stays set
   * - A counter event and a write to the counter in one cycle
     - The counter is cleared and then counts the event, so it reads 1
   * - Two error events in one cycle
     - Both are counted. Their order in the report queue is free, and when
       only one entry is free which one is lost is free
   * - A completion and a timeout on one tag in one cycle
     - The completion is taken first. If it ends the tag, no timeout is
       raised. Otherwise the Completer Abort carries the bytes still
       expected after it. Because the tick phase is not visible at the ports,
       a reference model should accept either outcome for a completion within
       one tick of the timeout, as long as the tag ends exactly once
   * - A completion taken at y's receive port near a link-down flush of y,
       where *t* is the first cycle in which ``y_link_state`` shows down
     - The completion reaches the tag table 3 cycles after its last beat
       is taken, and the flush is in cycle *t* + 1. A completion whose last
       beat is taken in cycle *t* - 3 or earlier is handled before the flush.
       One whose last beat is taken in cycle *t* - 2 meets the flush and is
       taken first, as for a timeout. One whose last beat is taken in cycle
       *t* - 1 or later is dropped as unexpected (ERR_UNEXP_CPL at y), and
       the UR completion of the flush covers its bytes
   * - A timeout and a link-down flush of y on one tag, whether its read
       waits in y's transmit unit or is on the link
     - A tag that times out no later than the first cycle in which
       ``y_link_state`` shows down ends with the Completer Abort and
       ERR_CPL_TIMEOUT at y. A tag that would time out later is flushed,
       and its read gets the UR completion of the flush without a report
   * - A timeout and y's bus master enable refusal on one held read
     - The refusal wins when it reaches the read at least one cycle before
       its tag times out. The read then gets a UR completion without a
       report. Otherwise the timeout wins, with the Completer Abort and
       ERR_CPL_TIMEOUT at y. Held reads are refused one per cycle from the
       head of the queue, so a reference model should accept either
       outcome, with exactly one completion
   * - A timeout and the requester-down discard on one held read
     - Either may win. No completion reaches x in either case, and
       ERR_CPL_TIMEOUT is raised at y only when the timeout wins
   * - Completions for link reads and for peer register reads into one
       completion queue
     - The order between the two producers is free. Each keeps its own order
   * - An MSI-X event during its vector's hold-off, or in the cycle its
       vector's request is taken
     - It merges into one request made when the hold-off ends
   * - An MSI-X event while a request for its vector waits to be taken
     - It merges into that request
   * - Several MSI-X sources pending
     - The order of their requests is free
   * - A PEER_MSG write to a message that is still full
     - The message is overwritten and a new event is raised
   * - Forwarded and internal reads in one direction
     - They leave in arrival order. An internal read at the head waits for a
       response slot at the other side
   * - A reset of x while y's transmit port is in the middle of a TLP from x
     - The TLP is finished, then the crossing is held
   * - A TLP taken at y in the last cycle that the crossing toward x is
       held, and the first TLP taken at y after the handshake
     - The first is handled as toward an unavailable side (Classification,
       row 3), and its header is ignored by the crossing. The second is
       queued with its own header after the quiet period
   * - A posted TLP taken at x and an IDO request or completion of the same
       requester ID taken after it, while the posted TLP waits in y's
       transmit unit
     - The IDO entry waits until the posted TLP is sent
