=============
Design review
=============

Bernina-NTB handles each case below by a rule of its design or of its
specification. A row gives the case and what it breaks in a design without
the rule, its severity, the rule, and the make target with the test,
assertion or proof task that runs it. The rules are stated in the
Bernina-NTB interface specification, and the results of the runs are given
in the Bernina-NTB test plan. A case that no directed test reaches is marked
as not yet covered.

Queues, tags, power and reset
=============================

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Case
     - Severity
     - Rule
     - Test or run
   * - D-1
     - Ingress goes idle and its clock enable falls. If receive ready is
       qualified by that enable, every ready drops, the controller never
       raises valid, and the enable, which only a valid can raise, never
       rises again. Register-file completions and the completion-buffer
       drain, whose producers sit in another gated group, lock the same way.
     - Hang
     - Receive ready comes from free-running admission counters. Beats land
       in a register outside the gated groups. Every producer into a gated
       group requests its enable and holds its item until the enable is up.
     - make test-top: power, regs, idle_gaps (gaps of 0 to 40 cycles on
       every channel). Clock gating is on in every top-level test
   * - D-2
     - If header and payload share one path, the ingress enable at 10% load
       stays on for four beats plus the receive, translation, write and
       count stages and the fall delay, 12 to 14 cycles per write against
       the 12 allowed.
     - Target missed
     - Header and payload take separate paths. Payload goes from the landing
       register straight into the queue array, so the wide path is clocked
       about once per beat. An enable falls in the cycle after its last
       request clears.
     - make test-top: power
   * - D-3
     - A read of A's hosts is outstanding at B, nothing is queued toward A,
       and L1 is permitted. The link still reads L0 during the L1 entry
       handshake, so the completion that arrives then raises no wake, and
       it is stranded once the link reaches L1. A doorbell toward a side
       entering L1 is lost the same way.
     - Hang
     - L1 permit also requires that no read of the side's hosts is
       outstanding on the other side. Wake is a level, asserted while work is
       pending toward a side whose link is in L1, and held until L0.
     - make test-top: power (write and doorbell toward a side in L1),
       l1_reads, l1_doorbell (every third offset of a 48-cycle L1 entry
       handshake), l1_every_offset (a doorbell, a write and a completion at
       every offset 0 to 48, both sides)
   * - D-4
     - Waiting requests and completions that compare a snapshot of the
       posted sequence number with a finite sent count can hang or pass
       writes they must follow. A read that waits 675 cycles for a tag sees
       83 writes pass a 4-bit count and stays blocked, or a plain compare
       lets it pass two earlier writes. An ID-based ordering entry left
       alone during a long burst wraps the same way.
     - Hang or ordering violation
     - Sequence numbers are log2(posted capacity) + 2 bits wide. Each waiting
       entry has a cleared flag, set by parallel compares with every
       departing posted TLP. Requester-ID entries have pending bits cleared
       the same way.
     - make model (bn_ord_sel). make formal: bn_ord one_clock. make
       test-top: tags_busy
   * - D-5
     - Software moves a requester-ID table entry while writes of that
       requester are queued. An IDO completion reads the stale entry, or
       misses the table, and passes those writes.
     - Ordering violation
     - Any requester-ID table write marks every entry pending at the last
       posted TLP written and sets a miss barrier that a missing ID must
       wait for.
     - make model (bn_ord_sel). make test-top: rid_rewrite
   * - D-6
     - A host writes a segment base and then writes through that segment.
       If the register commits at the end of the header pipeline, the data
       write is translated with the old base and lands in the old buffer.
       Enabling a segment or adding a requester ID and using it at once
       gives a false unsupported request.
     - Data corruption
     - A BAR0 write to a register that admission or translation reads holds
       every receive ready low until it has taken effect.
     - make test-top: cfg_b2b
   * - D-7
     - A 2-byte read gets a completion with Byte Count 2 and Length 1 DW. A
       rule that ends the read when the byte count equals the completion's
       length never frees the tag, which later times out and sends a
       Completer Abort to a reused tag of the requester.
     - Protocol violation, data corruption
     - The expected byte count is computed at issue from Length and both
       byte enables. A completion ends the read when it brings that count to
       zero.
     - make test-npt: small_reads. make test-top: reads
   * - D-8
     - A reset of side A holds the read half of the A-to-B crossing while
       B's transmit port is two beats into a four-beat write, so the port
       stalls mid-TLP or the next TLP fills the tail. A held write half takes
       the tail of a cut TLP and publishes it with a stale header.
     - Data corruption, protocol violation
     - The held reset applies only at TLP boundaries. A read half finishes
       its TLP, and a write half rolls back an incomplete one and ignores
       beats until a start of TLP. While the other half is held, posted
       requests toward it are dropped and counted and non-posted ones get
       UR at ingress. Local BAR0 traffic is served.
     - make test-top: reset_mid, reset_first_cycle (both transmit ports
       inside a multi-beat TLP when the reset hits, an access in the first
       cycle after it). make formal: bn_ord two_clock, bn_ord hold
   * - D-9
     - Side A is reset alone with its link up while a 512-byte read from B
       is outstanding on A's link. The restarted free list issues tag 0 to a
       4-byte read, and the late 512-byte completion matches it, delivers
       wrong data and overruns its one-line reservation. A timed-out tag
       reused under load meets its late completion the same way.
     - Data corruption
     - A timed-out tag is quarantined for a second timeout interval. After
       reset every tag starts quarantined and reads toward that link get UR
       until it ends. Each completion is checked against its tag's remaining
       bytes and reserved lines and dropped as unexpected if it does not fit.
     - make test-npt: late_after_timeout, reset_owed, unexpected. make
       test-top: cpl_timeout
   * - D-10
     - A UR or CA completion, a timeout or a link-down flush stores no data,
       and an unaligned read answered by one completion stores 8 of its 9
       reserved lines. The rest never returns, so after 64 failed reads or
       512 unaligned ones the buffer has no free line.
     - Hang
     - Each tag counts reserved and stored lines, and freeing a tag returns
       the lines reserved but never written. Free, reserved-unwritten and
       stored lines add up to the buffer size in every cycle, as an
       assertion.
     - Line-count assertion in the bn_npt checker, on in every test.
       make test-npt: leak_then_burst. make test-top: read_leak
   * - D-11
     - A posted queue sized as round trip plus one TLP holds 8 beats, but the
       reservation loop takes 21 to 23 cycles, so only two writes are in
       flight and posted throughput reaches about 75%. A completion queue of
       4 headers reaches 74% of the read target with 64-byte completions.
       Deeper posted queues break the latency target when full.
     - Target missed
     - Posted data holds MPS/64 + 8 beats and at least 4 headers, and space
       returns per beat. The completion queue holds at least 12 beats and 6
       headers. Deeper storage is capped by the read-side backlog.
     - make test-top: perf, read_perf
   * - D-12
     - A link-down drain bound that counts one beat per cycle cannot be
       proved, because synthesized completions leave at the requester
       side's rate, and not at all while that side is in L1 or has no
       credits.
     - Proof cannot pass
     - The drain is stated in two parts. Local containment of the failed
       side is bounded in its own cycles. Delivery of owed completions is
       bounded in the requester side's cycles that have ready, credits and
       L0.
     - make formal: bn_ord contain, bn_npt contain (bounded, the local bound
       of bn_ord lies beyond the depth). make test-top: link_down, down_drain
       (delivery of owed completions timed against its bound, and the
       a_drain_bound assertion on the local bound)
   * - R-1
     - A read is outstanding when its requester's side goes down or is
       reset. Its completion comes late, after the tag was freed and the
       requester restarted, and is delivered to a requester that never
       issued it.
     - Data corruption
     - When the requester's side goes down or is reset, every read of that
       side becomes orphaned. Its completions are discarded however late
       they come, and the tag is freed or quarantined as after a timeout.
     - make test-npt: requester_down. make test-top: split_down. make
       model (bn_msgs)
   * - R-2
     - Side A is reset while posted writes from B are in the crossing. The
       published and released counts, cleared by the reset, can reach the
       other half before its reset request, so B's half sees stale space or
       A's half sees an old count and sends an old posted write again.
     - Data corruption
     - The crossing counts are frozen at the reset, and cleared only after
       the other half acknowledges that it has stopped, so a count never
       arrives ahead of the reset request.
     - make formal: bn_ord two_clock. make test-top: reset_mid
   * - R-3
     - Hosts on both sides read the other side's scratchpads at once. Each
       register file waits to send its answer through a completion queue
       that is full of answers waiting behind the other side's reads, and
       the bridge deadlocks.
     - Hang
     - An internal read is selected only after it has reserved a response
       slot in the register file of the side it reads.
     - make test-top: peer_reads_full, regs
   * - R-4
     - A link-down flush frees every outstanding tag at once. A tag whose
       UR completion is still owed returns to the free list, is reissued,
       and its owed completion is lost or goes out with the new read's
       state.
     - Data corruption
     - An owed tag stays out of the free list until its synthesized
       completion has entered the completion queue, and is then quarantined
       as after a timeout.
     - make formal: bn_npt tags. make test-npt: link_down
   * - R-5
     - A read or a completion waits at the shared transmit port for its own
       channel's ready or credits, and every posted write behind it waits
       too, which breaks the rule that posted writes are never blocked.
     - Hang
     - The queues feed the transmit unit as separate posted, non-posted and
       completion streams. A first beat not yet taken stays on the port for
       16 cycles and is then withdrawn, at most once, if another channel
       has a TLP to start. Its channel is passed over until its ready rises
       again.
     - make formal: bn_ord one_clock. make test-top: tags_busy, and the
       bn_tx checker's assertions in every test
   * - R-6
     - Software clears bus master enable on one side while writes toward it
       are queued, and the bridge still sends them upstream, which that
       function is no longer allowed to do.
     - Protocol violation
     - Forwarded posted writes toward a side whose bus master enable is clear
       are dropped and counted at egress, and reads toward it get UR.
       Internal operations and completions continue.
     - make test-top: bme_clear
   * - L-1
     - Side B's clock has not run since power-up, so B's write half of the
       B-to-A crossing still holds its power-up state, which may read as
       ready with a nonzero published count. A's read half, out of reset,
       sees that state, leaves its held reset and sends TLPs that were
       never written on A's link.
     - Data corruption
     - A half leaves its held state only after it has seen the other half
       pass through its reset states, and the crossing counts are cleared
       in reset. A side whose clock is stopped counts as in reset.
     - make formal: bn_ord stopped_clock. make test-top: stopped_clock (a
       side held in reset with its clock stopped from power-up and in
       mid-traffic, with and without an edge after the reset)
   * - L-2
     - A write is taken at A in the last cycle that the A-to-B crossing is
       held, so it reserves nothing and is dropped. Its header is still in
       the receive and translation stages when the hold ends, and the write
       half takes it as the header of the first write admitted after the
       release, whose data then leaves under the wrong header.
     - Data corruption
     - The header of a TLP taken while the crossing is held carries a
       no-reservation mark, and the write half ignores it. The write half
       also reports no room for QUIET_CYCLES cycles after the release, so
       those headers drain before the next admission.
     - make test-top: reset_mid, reset_held_edge (a one-dword write taken
       every cycle across the hold, its release and the quiet period)
   * - T-1
     - Side B's reset asserts and its clock stops in the same instant, so
       B's hold state never shows STOP. A's write half waits for it, and
       A's posted ready stays low for good, so not even local BAR0 writes
       are taken.
     - Hang
     - Each hold state machine also stops on the other side's reset,
       synchronized into its own clock. Leaving STOP still waits for the
       other half's own reset states.
     - make test-top: stopped_clock
   * - T-2
     - A read waits at the head of the non-posted queue for a tag when the
       link toward it goes down. Every tag is quarantined after the flush,
       so the read stays queued past the local containment bound, and a
       read discarded for a requester that went down still takes a tag and
       later times out.
     - Bound missed, false timeout
     - A read waiting for its tag turns into a refusal once containment
       starts, and into a discard, without a tag, when its requester goes
       down.
     - make test-top: down_drain, random (a_drain_bound and a_alloc_refused
       assertions), orphan_read
   * - T-3
     - Side A is held in reset. B's read half of the A-to-B crossing is
       held with stale published counts, which read as queued work, so B
       never gets its L1 permit.
     - Power target missed
     - A held read half counts as empty when bn_pm asks what is queued.
     - make test-top: l1_peer_reset
   * - T-4
     - If the side-down status crosses to the other clock as the OR of the
       reset and a decode of the link-state port, a glitch of that gate can
       be captured by the synchronizer.
     - Metastability hazard
     - The link state is registered in its own clock, and reset and link
       state cross as separate bits, combined after the synchronizer.
     - make elab: every bn_sync data input is driven by a flop or a port.
       make test-top: link_down, down_drain, stopped_clock
   * - T-5
     - Writes already handed to bn_tx when the link goes down are discarded.
       If bn_tx does not report them, CNT_PEER_DROP reads 1 for 3 lost
       writes.
     - Wrong count
     - bn_tx reports each write it discards at its last beat, and bn_regs
       counts it in CNT_PEER_DROP.
     - make test-top: down_drain
   * - P-1
     - A reset that hits a held-reset handshake in progress can make the
       next handshake take 18 cycles, and with two clocks a single reset can
       take 17 cycles of each clock, against the 16 of the specification.
     - Bound missed
     - A half leaves CLEAR as soon as it sees the other half outside STOP
       with its reset low, and falls back on that reset. The write half
       waits a fixed drain of 12 cycles after it stops or leaves reset
       before it may run.
     - make formal: bn_ord_hold single and one_clock (proofs), single_two
       and two_clock (bounded at 48). make test-top: reset_mid,
       reset_held_edge, stopped_clock
   * - P-2
     - At the smallest queue depths, a link down meets a full non-posted
       queue toward the down side. A refusal queue of two entries in
       bn_npt_drain that waits behind synthesized completions refuses reads
       past the local containment bound.
     - Bound missed
     - The refusal queue holds NP_DEPTH entries, and refusals and
       synthesized completions take turns at TLP boundaries.
     - make test-npt: refuse_during_flush. make formal: bn_npt_drain
       refuse (proof). make DV_CONFIGS=min test-top: down_drain
   * - P-3
     - With a 128-bit data bus, a full completion buffer takes four beats
       per 64-byte line, so it cannot drain within a delivery bound that
       counts CBUF_BYTES / 64 cycles.
     - Bound wrongly stated
     - The specification states the delivery bound in beats of the
       buffer, CBUF_BYTES × 8 / DATA_W.
     - make test-top and make test-npt (a_delivery_bound assertion)
   * - P-4
     - The read half's clock stops through a whole reset of the write
       half and then runs again without a reset of its own. The read half
       still holds the write half's READY from before that reset and runs
       on it once. The write half, out of reset, takes the read half's
       CLEAR from before its clock stopped as an answer, clears its counts
       while the read half runs, and the next handshake ends on a READY
       that followed no clear.
     - Stale state
     - Each side's reset is caught once in the other clock, in a chain of
       three flops that the reset sets at once and a two-stage synchronizer
       (bn_catch in bn_top). A half whose clock returns still acts for
       two edges on what it sampled before the stop, so after its own reset
       the other half ignores the returning half's hold state until the
       returning side's catch chain of that reset has cleared, and one
       cycle more, unless a reset of the returning side overlapped its own.
       The chain clears only after the returning half has seen the reset,
       so none of its stale steps is taken as an answer, and no count is
       cleared while they may read it. The asynchronous set reaches no
       logic except the synchronizers.
     - make formal: bn_ord_hold stopped_clock (proof), recover_wr and
       recover_rd. make test-top: stopped_handshake
   * - P-5
     - Side A's clock stops, and side B is reset, or B's link goes down and
       returns, from start to end while it is stopped. If A sees B's reset
       or link state only through a synchronizer sample, which a stopped
       clock never takes, B's reads outstanding on A's link are not
       orphaned, and after A's clock returns their completions, or the UR
       completions that A's own flush owes them, reach B under tags that
       B's hosts may have used again. A never raises the link event, and
       after four downs a read queued toward A from before them leaves.
     - Stale state
     - Each side's reset and registered link-down flag reach the other side
       through a bn_catch, whose set chain holds a level that rose and fell
       while the clock was stopped until the clock returns. Every unit of
       the other side sees it through one synchronous signal, so the reads
       are orphaned, owed completions discarded, queued reads discarded
       and the link event raised. A's units still act for two edges on what
       they sampled before the stop, so every completion toward B carries
       B's link-down count as A saw it when A took the completion, or, for
       a register answer, its read, and B drops one whose count is not its
       own.
     - make test-top: stopped_reset, stopdown_cpl, stopdown_owed,
       stopdown_event, stopdown_four, stale_peer_read, stale_cpl_data,
       stale_owed_sweep, short_down_seen, downs_in_row
   * - P-6
     - A refusal queue of NP_DEPTH entries has room only if the other side
       sees the link down before the slots freed by refusals reach it,
       which no rule enforces at every clock ratio. Refusals made while bus
       mastering is off also stay queued while the requester takes no
       completions. Either way a read refused at the start of containment
       can find the queue full and wait on the requester side, past the
       local containment bound.
     - Bound missed
     - A read refused toward a requester that is up keeps its non-posted
       slot until its UR completion leaves bn_npt. bn_ord returns these
       slots on a count of their own, apart from the retired count that
       keeps the write half busy. The queue then never holds more refusals
       than NP_DEPTH, and bn_npt takes every refusal at once.
     - make test-npt: refuse_slots, refuse_during_flush (a_refuse_fits
       assertion). make test-top: refusal_window, down_drain

Register-file macros
====================

Under synthesis the posted and completion data arrays of bn_ord are built
from the ASAP7 register-file macro fakeregfile_64x64. D-13 and D-14 are
rules of the specification and of the tests, and D-15 needs no change of the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Case
     - Severity
     - Rule
     - Test or run
   * - D-13
     - B's transmit ready drops in the middle of a four-beat posted write.
       Beat 2 has been read and waits in the read register while the egress
       clock keeps running with the read enable low. A macro model that
       drives unknown data or changes its output on such a cycle sends
       beat 2 as unknown or stale data. Reading the word again instead can
       return a beat of a new TLP, because the space was returned to the
       write half at the read.
     - Data corruption
     - The specification states the contract of bn_rf_2c (Queue storage).
       Read data changes only at a read clock edge with the read enable
       high and holds otherwise. The macro model holds its output, and a
       memory that does not hold would get a holding register inside the
       wrapper. bn_ord_data_chk asserts that every data beat in an output
       stage comes from one read of a word written since its last read,
       and still equals what was written.
     - make test-top: tx_stall, posted, reads, random13 and random14 in
       the macro build, with transmit backpressure inside TLPs.
       bn_ord_data_chk in every top-level build
   * - D-14
     - If the macro branch of bn_rf_2c is selected only under synthesis,
       every test build runs the flop array. Swapped write and read clocks,
       a mis-sliced 64-bit lane or a read enable tied high then pass every
       CI target and reach layout unseen.
     - Fault not caught
     - The macro build of the top-level tests sets the SYNTHESIS define
       and compiles the models of the fakeregfile and fakeram macros and of
       the ICG cell, so the tests run the tiled macros. make lint reads the
       same branches at the reduced size.
     - make test-top: every run of the macro build. make lint: macro
       configuration. make gl-test (posted, reads and tx_stall with
       transmit backpressure) on the reduced top netlist with the macros
   * - D-15
     - At DATA_W 128, a posted queue of MPS/64 + 8 beats holds 12 beats,
       less than one 256-byte write, so admission never fits and receive
       ready stays low.
     - None in the RTL
     - The RTL sizes the data queues in bytes, P_DATA_BEATS =
       8 × MPS / DATA_W + 8, which is 40 beats at DATA_W 128 and fits the
       64 words of one macro, two macros wide.
     - make lint: macro configuration (DATA_W 128, 40-beat queues). make
       synth 'TOP_PARAMS=$(GL_TOP_PARAMS)' and make gl-test at these sizes

Ports, transmit unit and implementation
=======================================

Each of S-1 to S-10 has a directed test that was shown to fail on the
design without its rule and that passes with it. Where the rule is part of
the specification, the row names its section.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Case
     - Severity
     - Rule
     - Test or run
   * - S-1
     - A posted write is admitted at A one cycle before B is reset. Its
       beats keep arriving after the hold and the quiet period have ended,
       and a second write is admitted after its last beat. The first write's
       header reaches the write half while the second write's admission is
       open and is taken for it, so B sends the first header with the second
       write's payload.
     - Data corruption
     - A header that was in the receive stages at any cycle while the
       crossing was held carries the no-reservation mark, so the write half
       ignores it. A TLP still arriving when the crossing becomes held is
       lost whole (Reset of one side).
     - make test-top: hold_late_header (default and narrow builds).
       a_header_marked_if_held, a_p_header_admitted
   * - S-2
     - Reads wait at B's transmit port for the non-posted ready while their
       tags time out and pass their quarantine. The reads then leave with
       those tags, and the tags are granted again to new reads while the
       first ones are still outstanding on the link.
     - Data corruption
     - A read whose tag times out while it waits in the transmit unit never
       leaves. The unit marks it from the tag's live bit and drops it, and
       the requester receives only the Completer Abort (Completion timeout
       and quarantine).
     - make test-top: timeout_at_port (default and small builds). make
       test-npt: cancel_held. bn_tx_hold_chk
   * - S-3
     - Writes and reads held in B's transmit unit for credits or for the
       ready leave after B's bus master enable has cleared, and reads of A
       held there leave after A's link has gone down, with their answers
       reaching A after its link returns.
     - Protocol violation
     - Every egress rule applies to every request between the queue head
       and the port. Held writes are dropped and counted, held reads are
       refused through their tag with a UR completion, and requests of a
       requester that went down are discarded with their tags quarantined
       (Link-down containment, Orphaned reads).
     - make test-top: egress_bme_held, egress_requester_down (small
       build). bn_tx_hold_chk: no forwarded start after a cycle with bus
       mastering off
   * - S-4
     - A completion waits at A's transmit port for its ready, and nothing
       else is queued toward A. If a TLP held in the transmit unit is not
       counted as work, A's L1 permit rises and wake stays low in L1.
     - Hang
     - Every TLP held in the transmit unit counts as work toward its side
       (Power management).
     - make test-top: cpl_held_l1. bn_tx_pm_chk
   * - S-5
     - A controller raises a transmit ready in one cycle of every two,
       whatever valid. A bridge that shows a first beat only after a cycle
       with ready high, and withdraws it when ready is low, never sends
       anything on that channel.
     - Hang
     - A first beat is shown whatever the ready and stays until taken or
       for 16 cycles. It may then be withdrawn once for another channel, and
       its channel is passed over until its ready rises (Transmit port).
     - make test-top: tx_ready_pulse, rr_np_credit. a_first_kept,
       a_retry_after_ready
   * - S-6
     - A UR completion made at ingress as a Cpl with the byte count of a
       read is wrong for other requests. A locked read needs CplLk,
       configuration and IO requests a Byte Count of 4 and AtomicOps their
       operand size.
     - Protocol violation
     - The completion type and Byte Count follow the request type
       (Completions made by the bridge).
     - make test-top: ur_cpl_types
   * - S-7
     - A read received with EP set leaves the other side with EP still set,
       although a transmitter sets EP only on a TLP with data.
     - Protocol violation
     - EP is cleared on every forwarded request and completion without
       data (Header rewrite at egress).
     - make test-top: ep_read, poison
   * - S-8
     - L1_HYST is raised while the permit is high and a write is still in
       the receive and translation stages. If those stages do not count as
       activity, the permit rises again against the old value.
     - Target missed
     - A TLP is a datapath request from its first beat until it has left
       the translation stages (Power management).
     - make test-top: l1_hyst_raise. a_stages_request
   * - S-9
     - At power-up with B's clock stopped and its reset held, A's permit
       never rises when status bits from B's unreset flops reach A's busy
       vector.
     - Target missed
     - Status from the other domain is masked while that domain's reset is
       caught, in both directions.
     - make test-top: l1_peer_unclocked (random power-up states).
       a_a_status_masked, a_b_status_masked
   * - S-10
     - A status level that crosses into the other clock as an OR of gates
       can be captured mid-hazard as a one-cycle false idle.
     - Hang
     - Each status level is registered in its own domain before it
       crosses.
     - make elab: every bn_sync data input is driven by a flop or a port
   * - S-11
     - Timing constraints without clock uncertainty, input transition or
       output load, without a port-to-port hold check and with the
       crossings held to a full period, more than the shortest source
       period, leave timing faults unseen.
     - Fault not caught
     - Uncertainty, transitions and loads are set, the synthesis report
       checks hold at both corners, the crossings are held to 1,750 ps and
       make pnr-check rejects a larger limit.
     - make synth, make pnr-check
   * - S-12
     - bn_npt_tags takes the tag interface as a modport whose refusal
       report is an output. If it leaves that output undriven while
       bn_npt_drain drives the same net, simulation takes the one driver,
       but synthesis resolves the conflict to a constant, removes the
       non-posted slot release and leaves NP receive ready low after the
       first reads of the gate-level test.
     - Hang
     - bn_npt_tags drives the report from the drain's output, so the net has
       one driver.
     - make gl-test (reads) on the reduced top netlist

Rules of the specification
==========================

V-1 and V-2 are rules of the design. The others are statements of the
specification only.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Case
     - Severity
     - Rule
     - Test or run
   * - V-1
     - A read leaves a few cycles before its tag times out. If the age runs
       from the grant alone, the tag returns after its quarantine while the
       completer may still answer the read, and a new read with the same
       tag is sent.
     - Data corruption
     - The age starts again when the read's first beat is taken at the
       port. A take in the cycle the age reaches its limit wins over the
       timeout.
     - make test-top: timeout_at_port (late-leaving rounds). make test-npt:
       age_restart. make formal: bn_npt age. a_sent_in_use, a_sent_restart
   * - V-2
     - A channel's ready is high once in every 20 cycles while posted
       writes keep arriving. A first beat that can be withdrawn at every
       pass is never taken.
     - Hang
     - A first beat is withdrawn at most once. When it is presented again
       it stays until taken or cancelled.
     - make test-top: tx_ready_pulse (ready gaps of 17, 20 and 24 cycles)
   * - V-3
     - A cancel by an egress rule and the take of the same first beat meet
       in one cycle, and only one outcome may apply.
     - Ambiguity
     - A cancelled request is never presented, so a cancel never applies
       to a first beat taken in its cycle (Link-down containment).
     - a_sent_in_use, a_np_sent
   * - V-4
     - A held read's tag times out in the cycle of a bus master enable
       refusal, a requester-down discard or a link-down flush, and each
       pair of events needs a rank.
     - Ambiguity
     - Requests that meet names the outcome of each pair.
     - make test-top: meet_timeout_down, meet_timeout_bme,
       meet_timeout_discard
   * - V-5
     - The cycle at which the write half is held, and the outcome of a
       complete TLP whose header is still in the receive stages then, must
       be stated.
     - Ambiguity
     - The write half is held at once, and every TLP admitted before the
       hold and not yet in the crossing is lost whole (Reset of one side).
     - make test-top: hold_late_header
   * - V-6
     - Writes of x wait complete in y's transmit unit when x is reset, and
       the specification does not state their fate.
     - Ambiguity
     - Open. The design discards them when they wait for credits and
       delivers them, with the handshake open, when they wait for the
       ready. The case is listed among the known issues.
     - make test-top: reset_held_writes accepts both outcomes
   * - V-7
     - The stopped-clock tests and Reset of one side stop a clock with its
       reset high, which a clock stop allowed only in reset would forbid.
     - Ambiguity
     - The controller keeps its clock running in L1 and may stop it in any
       other state.
     - make test-top: stopped_clock, stopped_reset, stopped_handshake
   * - V-8
     - The minimum link-state durations bind the controller, and a shorter
       down needs a stated outcome.
     - Ambiguity
     - Requirements on the controller states them, and Link-down
       containment gives the outcome of a shorter down.
     - make test-top: cpl_glitch, cpl_glitch_short
   * - V-9
     - A posted write can wait at the transmit port behind a read or a
       completion that waits for its ready, and the latency target assumes
       given transmit readies.
     - Ambiguity
     - The feature list and the latency target state the wait at the
       port, and the latency target names the readies it assumes.
     - make test-top: perf
   * - V-10
     - Classification row 1 must name the request types of its checks, and
       the poisoned completion rule must agree with the EP rule.
     - Ambiguity
     - Row 1 names MRd and MWr, and a poisoned completion keeps EP only
       with data.
     - make test-top: ur_cpl_types, ep_read
   * - V-11
     - The outcome of a completion taken just before the link reads down
       depends on the cycle of the link-down flush, which must be stated.
     - Ambiguity
     - The flush starts in the cycle after the port first shows down, and
       the outcome is given for each offset (Requests that meet).
     - make test-top: meet_cpl_down

Transmit port and completion path
=================================

A review of the transmit, tag and ordering units against the specification
found these cases.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 28 20

   * - Id
     - Case
     - Severity
     - Rule
     - Test or run
   * - U-1
     - One-dword writes wait at side B's posted ready. When it rises, they
       leave in two of every three cycles, because a header slot freed by a
       take is refilled a cycle later. The completion channel does the same.
     - Throughput
     - The posted and completion holding buffers of bn_tx have three header
       slots, so one-beat TLPs of one channel leave every cycle.
     - make test-top: review_tx_back_to_back
   * - U-2
     - A TLP whose credits fit exactly waits two more cycles after a take of
       its class, because the arbiter counts the credits of the last two
       takes again after the egress counts have taken them off.
     - Throughput
     - A candidate is checked against the egress counts and the first beat
       on show alone.
     - make test-top: review_credit_window. a_p_credits, a_np_credits,
       a_cpl_credits
   * - U-3
     - A completion whose payload is shorter or longer than its Length
       changes its tag at the first beat and is forwarded, so the requester
       gets a malformed completion and the proper one is dropped as
       unexpected.
     - Data corruption
     - A completion is matched at its first beat and changes its tag at its
       last beat, only when it is well formed and its tag stayed in use. A
       malformed one is dropped whole and raises only ERR_MALFORMED.
     - make test-top: review_cpl_malformed, review_cpl_overlong,
       review_cpl_split_malformed. a_malformed_dropped
   * - U-4
     - A completion of an orphaned read arrives after the tag timed out. One
       rule discards every completion of an orphaned read, another drops a
       completion that meets a quarantined tag as unexpected.
     - Ambiguity
     - Orphaned reads discards completions without a report only while the
       tag is in use. A later one meets the quarantined tag as for any read.
     - make test-top: review_orphan_late
   * - U-5
     - The transmit valids follow ``x_link_state`` in the same cycle, while
       the specification said that every valid comes from a register.
     - Ambiguity
     - Transmit port names the link state as the only same-cycle input of
       a valid.
     - Not yet covered by a directed test
   * - U-6
     - The NP and Cpl receive readies are low inside a posted TLP although
       their queues have room, while the specification said a ready never
       depends on another channel.
     - Ambiguity
     - Receive port states that the other channels' readies are low inside
       a TLP, where no other valid may rise.
     - make test-top: rx_ready_other
   * - U-7
     - A write still arriving at y with gaps between its beats, or a stream
       of writes that y keeps taking, keeps the write half of the crossing
       toward x busy past the local containment bound, and an internal read
       at the head of the queue toward x waits for a peer read response
       slot that only y's completion path frees.
     - Ambiguity
     - Link-down containment bounds the TLPs queued when it starts. A TLP
       still arriving is discarded or delivered whole once it has arrived,
       and the wait of an internal read for a response slot is not counted.
     - make test-top: drain_gapped, drain_gapped_short, random_edge.
       a_drain_bound
   * - U-8
     - A read of x's hosts waits in the crossing toward y behind a write
       that waits at y's transmit port, or a peer register read is between
       the crossing and y's register file. If x counts a read only from its
       tag grant at y or once its answer is queued toward x, x has no busy
       term while it waits. Side x is then granted L1, and every such read
       pays an L1 exit.
     - Power
     - A read of x's hosts keeps x busy from the cycle it is taken at x's
       receive port until its completion has left x's transmit port, or
       until it ends without one at a link down or reset (Power
       management).
     - make test-top: owed_peer_read, owed_bar2_read, owed_hyst0,
       owed_peer_writes, and the owed-read monitor of every test. make
       formal: bn_ord owed, owed_contain, owed_legal
   * - U-9
     - Y's hosts access y's own registers every 16 to 40 cycles. If the
       crossing toward x counts every request from the room it reserves at
       the first beat, and a local write counts until x's read half skips
       it, x is busy after each access. Its L1 permit then misses the
       64-cycle target, and x's link is woken from L1.
     - Target missed
     - A request counts toward x once its header leaves y's translation
       stages with a route toward x. bn_ord counts forwarded and internal
       writes taken against those sent or dropped and reads taken against
       those retired, so a request that stays at y, whether local, refused,
       dropped or malformed, is no work toward x (Power management).
     - make test-top: own_regs_idle, own_regs_idle_ba, stay_regs,
       stay_refused, stay_types, stay_malformed, stay_cpl, stay_quarantine.
       make formal: bn_ord busy, busy_cover, busy_hold
   * - U-10
     - X takes a read in the last cycles before its link goes down, while
       y has no non-posted credit. Its header is still in x's receive and
       translation stages, or in the crossing, when y sees the down. If the
       read half counts the entries to discard once, at the edge of the down
       level, the read is not among them. It leaves y's port once the
       credits return after x's link is back, and x takes its completion for
       a new read with the same tag. A discard on the level alone misses
       entries that arrive after y's clock stopped during the down.
     - Data corruption
     - Every non-posted entry carries the count of its requester's link
       downs at admission, and the read half discards every entry of an
       earlier count at the head of its queue (Orphaned reads).
     - make test-top: orphan_read, orphan_bme, orphan_peer, orphan_return
       (default and reduced builds, either clock faster),
       down_return_first, down_peer_stopped, and the forgotten-request
       monitor of every test. make formal: bn_ord down, down_cover, level,
       level_cover
