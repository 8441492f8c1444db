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
test-top       Top-level tests, seven parameter builds                          Every unlisted test passes
test-npt       bn_npt unit tests, four parameter builds                         Every build ends with 0 failed
test           test-regmap, test-npt and test-top
formal         SymbiYosys proofs of bn_ord and bn_npt                           Every run ends as its task expects
formal-deep    Drain bound and deep two-clock runs of bn_ord, outside CI        Every run ends as its task expects
model          Murphi models, outside CI                                        Clean runs clean, fix-off runs fail
coverage       test-top and test-npt runs, instrumented                         Lines and branches at least 90%, every cover point hit
============== ================================================================ ==========================

Top-level tests
===============

The testbench (``dv/tb``) contains a controller model per side, with credit
return, backpressure, link-state changes and a completer of configurable
latency, a scoreboard and the reference model. Tests live in
``dv/tests/bn_tests.svh`` and the files it includes by topic (posted writes and
translation, reads and completions, registers, power and link, reset, and the
random test). Each simulation runs one or more tests in turn on a
fixed seed, and every simulation runs as its own make job. A test has passed
only if its own ``PASSED`` line appears in the log.

The top-level tests run in seven builds. The default build has the default
parameters, small has 8 tags, 4 segments and 8 requester-ID entries, and large
has 128, 64 and 64. Every build but plain sets CPL_TIMEOUT_RESET to 64, so that
the read quarantine after reset lasts about 512 cycles. The plain build keeps
every parameter at its default and checks the reset value of CPL_TIMEOUT. The
macro build runs the macro models (see Macro build), and the narrow build
sets DATA_W to 128 for the posted and held-header tests. The reduced build has
the sizes of the reduced top of the gate-level runs (GL_TOP_PARAMS), a 128-bit
data bus with every other size at the smallest that the parameter table
allows, and runs the orphan, stopdown and stale tests. Its completion buffer size is set through
the same bind as in ``make gl-rtl``. The throughput, translation and read
tests run with the two clocks 0.5% apart.

Each controller model decides its transmit readies from a policy and the link
state alone, and never from the bridge's valids, as the transmit port rules
require of a controller. A test sets each channel's policy: ready high at
random in a given share of cycles, held low, or high for one cycle in every 2
to 8 cycles. The random policy never keeps ready low for more than 16 cycles
in a row. The model checks the rule at both ends of the port in every cycle,
and a breach is a protocol violation that fails the test:

* A first beat that was not taken stays on its channel, unchanged, in every
  following cycle in L0 until it has been presented for 16 cycles.
* Under a policy that does not hold ready low, each channel's ready must rise
  within 16 cycles, whether or not its valid is high.

Each test's log gives the number of waiting first beats checked at each side.
Both checks were shown to fail on scratch copies that were not kept. With
every ready of the model also waiting for its channel's valid, the second
check fired on all three channels of both sides 71 ns into posted, and posted
failed (plain build, seed 31). With the transmit arbiter withdrawing a first
beat after any cycle in which its ready was low, the first check fired 109
times in posted (default build, seed 11).

========================== ================================================================================
Test                       Checks
========================== ================================================================================
posted                     Writes of every size through BAR2 and BAR4 both ways, random gaps, a 512-byte burst
cross_4k                   Requests crossing a 4 KB boundary are malformed and dropped
perf                       Posted throughput and latency at link rate, clocks 0.5% apart, TX backpressure
power                      Clock enable duty at 10% load, L1 permit after the last TLP, wake by a write and a doorbell
regs                       Register reads, doorbells after data writes, masked doorbells, peer scratchpads
reset_mid                  Reset of each side under traffic and an access in the first cycle after release
credits                    Largest legal credit limits and a slow credit return
xlat_vectors               Translated headers against vectors made with cocotbext-pcie
window_end                 Requests that end at or past a window's end
rid_miss                   Requester-ID table miss with the check on and off
poison                     Poisoned writes under both policies, poisoned register writes
cfg_b2b                    Table, limit and enable writes followed at once by traffic that uses them
reads                      Reads of every size split at 64 bytes, zero-length reads after writes, mixed traffic
read_perf                  512-byte reads at 1.5 us completer latency reach 90% of the link's completion rate
tx_stall                   512 and 256-byte writes and unsplit 512-byte reads both ways with the P and Cpl transmit readies at 25%, and stalls inside TLPs seen on both streams of both sides
tags_busy                  Every tag in use, then a 300-write burst that passes the waiting reads, IDO and plain reads
rid_rewrite                Requester-ID table rewrite with IDO completions behind queued writes
l1_reads                   No L1 permit while a read of the side's hosts is outstanding
link_down                  Link down at side B with reads outstanding, traffic toward the down side, link return
np_arrival                 A read released at every offset around the send of the last posted write
ido_held                   IDO read and completion behind a write of their requester held at the TX port, table hit and miss
ido_fill                   One-dword writes of one requester fill the posted queue, then an IDO read, also with the clocks skewed
split_down                 Last part of a split completion after the requester's link went down, and a late completion after the original tag was reused
down_owed                  Link down with completions owed to a requester whose completion ready is low, then a new read
cpl_timeout                Completion timeout on every tag, late completions dropped and counted, then normal reads
read_leak                  Failed and unaligned reads, then a burst that needs every tag and line
peer_reads_full            Peer register reads from both hosts while both completion readies are low
bme_clear                  Bus master enable clear at the egress side, writes dropped and counted, internal operations delivered
msix                       MSI-X coalescing, masked doorbells, a doorbell behind data writes
l1_doorbell                A doorbell, a write and a completion at every offset of the controller's L1 entry
idle_gaps                  Idle gaps of 0 to 40 cycles between TLPs on every channel with clock gating
cpl_timeout_reset          Reset value of CPL_TIMEOUT in the plain build
stopped_clock              A side held in reset with its clock stopped, from power-up and in mid-traffic, with and without an edge after the reset, then clean traffic both ways
power_mixed                Clock enable duty at 10% load both ways with 256-byte writes and 512-byte reads mixed, and the L1 permit after the last TLP
reset_first_cycle          Reset of A, B or both with multi-beat TLPs in flight both ways, then a write, read or BAR0 read in the first cycle after the reset
reset_held_edge            One-dword writes taken every cycle across a held reset of the crossing, its release and the quiet period, then an idle reset of each side in which the P and NP readies of both sides rise in the same cycle after at least QUIET_CYCLES low cycles
down_drain                 Link down with reads outstanding and queued and writes queued toward the down side, timing the delivery of owed completions
l1_every_offset            A doorbell, a write and a completion toward a side at every cycle offset 0 to 48 of its L1 entry
reg_upper                  One-dword reads of the upper dword of each register pair
l1_peer_reset              L1 permit of one side while the other side is held in reset
cpl_flush                  Completions with data queued toward a side when its link goes down
np_discard                 Reads queued toward the other side when their requester's link goes down
cpl_flush_short            Single-beat completions queued toward a side when its link goes down
credit_tight               Single-beat TLPs back to back against a few header credits
cpl_glitch                 Link down for a few cycles in the middle of a completion
cpl_glitch_short           Link down for one cycle in the middle of a completion
gen_burst                  Completions made by the bridge queued behind a low completion ready, then sent back to back
rr_np_credit               A read with the last non-posted header credit against a stream of one-beat writes, at most one write starting once the read is ready to start
cpl_gap_down               Link down for one cycle in the middle of a completion, under completion backpressure and with writes in flight, 48 rounds
stopped_reset              A side's clock stopped between TLPs or inside one, under traffic both ways, for the whole of a reset of the other side, for each side, then the restart, what is lost or kept, and clean traffic both ways
stopped_handshake          A short reset of one side, the other side's clock stopped 0 to 15 of its edges later inside the held-reset handshake, a second whole reset of the first side during the stop, then the restart and clean traffic both ways, for each side (32 rounds, see below)
refusal_window             Reads from A fill the NP queue toward B and wait at A, B's NP ready rises for 2 to 5 cycles and B's link goes down 0 to 11 cycles later, with A's completion ready low, 24 rounds (see below)
refusal_window_ba          The same with the sides swapped, reads from B and A's link going down
hold_late_header           A write admitted before a reset of the other side, its last beat after the hold and quiet period, then a second write, both ways, with resets of 1 and 48 to 80 cycles (also in the narrow build at DATA_W 128)
timeout_at_port            Reads whose tags time out while they wait at the transmit port for its ready, then more reads, never two outstanding with one tag (default and small builds)
egress_bme_held            Writes and reads held in the transmit unit by credits or by its ready when the bus master enable falls, credits returned 50 to 2,000 cycles later
egress_bme_short           One round of egress_bme_held for writes and one for reads, with one request of four leaving before the enable falls and the credits back 50 cycles after it
egress_bme_long            Writes of 128, 256 and 512 bytes held toward each side by its posted header credits when its bus master enable falls, one of four leaving before it. The three held writes are dropped whole and counted once each, and writes of 512, 128, 256 and 16 bytes sent once the enable is set again leave whole and in order, both ways
egress_bme_long_ready      The same with the writes held by the P ready, so that the first one waits on show at the port, and all four dropped and counted
egress_requester_down      A read and a peer register read held toward B when A's link goes down for 1,000 cycles, neither they nor their answers reach B's link or A (small build)
requester_down_ready       Two reads of A wait at B's port for its NP ready when A's link goes down, and the ready returns while A is still down, so neither read leaves B
cpl_held_l1                A completion held at the requester side's port by its ready, while the link goes to L1, for a peer scratchpad read and a forwarded read
cpl_withdrawn_l1           A completion at A's port is withdrawn for a write from B and then waits off the port for its ready, with the permit low, and wake rises once the link goes to L1
tx_ready_pulse             Each transmit channel's ready high one cycle in every 2 to 5, whatever valid, eight TLPs each
ur_cpl_types               UR completions of MRdLk, configuration, IO and AtomicOp requests, their type and Byte Count
ep_read                    Reads received with EP set leave with EP clear, a poisoned write keeps it
l1_hyst_raise              L1_HYST raised to 255 while the permit is high, the permit waits for the new count
l1_peer_unclocked          Power-up with one side's clock stopped and its reset held, from random flop states, the other side idle permits L1
reset_held_writes          Writes of A held complete in B's transmit unit by credits or by the ready while A is reset, then a new write and an IDO read, delivered or discarded whole and never reordered
meet_cpl_down              The first or second half of a read's completion, or the whole of it in two beats 7 cycles apart, taken at the far side's receive port in each cycle from t - 4 to t + 1 of that side's link-down flush, both ways (see below)
meet_timeout_down          A read held at the transmit port or on the link, the link down from 2 cycles before its timeout cycle to 1 cycle after it, both ways
meet_timeout_bme           A held read whose side's bus master enable falls 40 cycles before its timeout cycle to 1 cycle after it, one completion and the report only with the Completer Abort, both ways
meet_timeout_discard       A held read whose requester's link goes down 40 cycles before its timeout cycle to that cycle, no completion and the report only when the timeout wins, both ways
cfg_ports                  RO and IDO enables clear at both sides, so forwarded requests leave with RO and IDO clear while completions keep them, a non-posted data credit limit of 0, a max payload code of 4096 bytes taken as 512, and writes and reads around a max payload size of 128 bytes and max read request sizes of 256 and 512 bytes, with their UR reports and counts
bar_sizes                  BAR2 and BAR4 at their smallest sizes at side A (4 KB BAR2 with a 3 KB limit, 4 KB segments) and at 256 MB at side B, with host address bits above the BAR set and requests at and past each limit and segment end (default, small and large builds)
err_overflow               Five error events while the report ready is low: the first four are reported in order once it rises, and the fifth sets ERR_STATUS.OVERFLOW, is counted and requests the error vector. Reports and MSI-X requests stay unchanged while their readies are low, and ERR_STATUS and CNT_UR clear only as their access types allow
np_order                   An IDO read and an IDO completion of other requesters pass writes held at the transmit port, a plain read waits for the writes, and a later IDO read waits behind the plain read
reg_bytes                  Byte enables of scratchpad, CTRL and DB_STATUS writes, reserved bits, unmapped offsets, entries past the segment and requester-ID tables, read-only registers, write-only and unmapped peer registers, and reads without side effects (default, small and large builds)
drain_gapped               A 512-byte write that one side admitted two cycles before the other side's link goes down, with 30 idle cycles between its beats, for each side. The write arrives after containment has started, so the local containment bound does not cover it. It is dropped whole and counted at the down side, and a_drain_bound checks the bound on what was queued at the start
drain_gapped_short         The same write with the down side's link back after the local containment bound, while the beats still arrive. At the down side's port it is delivered whole or dropped whole and counted, the port takes one posted first beat for it or none, and later writes and reads are exact (default and narrow builds)
down_cut_posted            A 512-byte write at x's port, whose P ready is high one cycle in four, cut 1 to 3 cycles after each of its beats but the last by a down of x lasting the local containment bound, 3 cycles more or 4 cycles, both ways (42 rounds). Nothing of it is presented after the return, it is counted once in x's CNT_PEER_DROP, and three writes sent after the return leave whole and in order. Only the 4-cycle downs, shorter than the controller may make, return before the rest of the write has been dropped
tag_order                  Bridge tags below NUM_TAGS, distinct and ascending after power-up, reused in the order they were freed, and timeouts reported 7 to 8 ticks after their reads left, lowest tag first within a tick (default, small and large builds)
review_tx_back_to_back     Six one-dword writes queued at side B behind a low posted ready leave in consecutive cycles once it rises
review_credit_window       Two 128-byte writes whose data credits fit exactly leave in consecutive cycles, as with credits to spare
review_cpl_malformed       A completion with Length 32 and 16 payload dwords is dropped with ERR_MALFORMED and no other report, and the proper completion then completes the read (default and narrow builds)
review_cpl_overlong        A completion whose payload runs past its Length is dropped the same way (default and narrow builds)
review_cpl_split_malformed A read completed in two parts, the second short, keeps the first part's bytes and is completed by the proper second part (default and narrow builds)
review_flush_offsets       Completions taken from the flush cycle to 8 cycles before it, delivered or dropped as unexpected with the flush's UR as Requests that meet gives
review_orphan_late         A completion of an orphaned read that arrives after its tag timed out is dropped as unexpected with ERR_UNEXP_CPL, and nothing reaches the requester
review_timeout_flush       48 reads held at the NP port whose timeout meets a link down or a bus master enable refusal, each with exactly one completion and the report only with the Completer Abort
malformed_kinds            At each side, writes, reads and register accesses on a channel other than their own, configuration, IO, message and AtomicOp requests on the wrong channel, an undefined type on the Cpl channel, and completions on P and NP or with a 4DW header. Each is dropped with ERR_MALFORMED carrying the header as received and counted in CNT_MALFORMED, no TLP leaves either side and no other counter moves. A 4DW copy of a held read's completion leaves the read to its proper completion
cpl_lock_poison            A CplDLk and a CplLk with the tag of a held read are dropped with ERR_UNEXP_CPL and leave the read to its proper completion, and a CplDLk with a 4DW header is malformed. A poisoned CplD leaves with EP set and a poisoned UR Cpl with EP clear, and neither raises an error, both ways
rid_lowest                 One requester in three entries of the requester-ID table. The hit index is not visible at the ports, so the test checks what it orders. An IDO read of every other requester in the table passes the requester's writes held at the transmit port, and the requester's own IDO read waits for them, both ways
reset_values               Every register and table entry set away from its reset value, one event of each counter, ERR_STATUS.OVERFLOW set and four reports queued, then a reset of that side alone and a read of every register as the reset ends, against the register table. The other side keeps its scratchpads and no queued report survives, for each side
tx_beats                   Writes of 5, 300 and 512 bytes, reads, unsplit completions, UR completions and register reads both ways with every transmit ready high one cycle in 2, 3 or 5. Every beat but the last is full, a TLP without payload is one beat of 0 dwords, and a presented beat stays unchanged until it is taken
rx_ready_hold              512-byte writes with idle cycles between their beats until the posted queue is full, and unsplit 512-byte completions sent the same way while the requester's completion ready is low, both ways. Each receive ready stays high from the first to the last beat of its TLP
rx_ready_other             The NP and Cpl receive readies while 512-byte writes with idle cycles between their beats fill the posted queue. They stay high between writes, and low inside a write
table_hold                 Writes of one and two dwords to CTRL, the BAR2 registers and the first and last entries of both tables hold all three receive readies low from the cycle after the take for 1 to 16 cycles (6 measured), at each side, also with every generated-completion and peer read response slot held by reads whose completion ready is low. Writes to six other registers leave the readies high
owed_peer_read             A one-dword peer register read of side A queued behind a write that waits at B's low posted ready. A's permit stays low from the second cycle after the take until the completion has left A's port (cycles 150 to 350 sampled), then A enters L1, wake rises once B's ready returns and the answer is exact, from each side. The permit is high while idle before and within 64 cycles after the answer. The owed tests run in the default build with the clocks equal, 0.5% apart and at 455 and 360 MHz both ways, and in the small build with the clocks apart
owed_bar2_read             The same with a 4-dword BAR2 read (also in the narrow build)
owed_hyst0                 L1_HYST 0 on both sides and 12 reads of each kind, one at a time: BAR2, BAR4, zero-length, peer register, refused for a clear bus master enable, refused while held at the far port, timed out, local register and unsupported at ingress, with the far side's readies or credits throttled at random. The permit is low in every cycle from the second after each take until the last completion beat leaves, and each answer matches the model
owed_peer_writes           With L1_HYST 0, a peer register read of side A with three peer writes ahead of or behind it, all held behind a write at B's low posted port. B's transmit unit hands the writes on first, so the read waits there after its slot has returned, and A's permit stays low until its answer has left, in four rounds
own_regs_idle              Side A idle for 100 cycles with L1_HYST at 0x20, then one 4-dword BAR2 write from B toward A while B's hosts read or write B's own scratchpads every 16 to 40 cycles, in eight rounds. The write is the only TLP at A's port, A's permit is low as it leaves, rises within 64 cycles and stays high through cycle 300, and every read is answered at B's port. Then A enters L1 and 300 cycles of the same accesses leave A's wake low and its link in L1, and a last forwarded write wakes A and arrives. The own-register tests run in the default build with the clocks equal, 0.5% apart and at 455 and 360 MHz both ways, in the small build with the clocks apart and in the narrow build (own_regs_idle only)
own_regs_idle_ba           The same with A and B swapped
busy_credit                Side x holds its posted or its non-posted header credits at 0 with L1_HYST 4, and y sends three writes or three reads toward it. x's permit is low in all 300 cycles sampled while they wait in the crossing, both ways
stay_regs                  Reads and writes of y's own registers in every group, table entries past NUM_SEGS and NUM_RIDS, unmapped offsets and zero-length reads, three of each with x idle in L0 and three with x in L1. x's permit stays high and its wake low, every answer and report at y matches the model, and a forwarded write at the end drops x's permit, wakes it and arrives, both ways. The stay tests run in the default build with the clocks equal and 0.5% apart and in the small build
stay_refused               The same for BAR2 and BAR4 requests that y refuses or drops (enables, a disabled segment, BAR2_LIMIT, a requester-ID miss, the far side's payload and read request sizes), BAR hits 1, 3, 5 and none, register accesses of the wrong size and poisoned writes that y drops
stay_types                 The same for IO, configuration, AtomicOp, locked read, message and undefined request types
stay_malformed             The same for malformed requests: payload against Length, 4 KB and segment crossings, the byte-enable rules, TLP prefixes and every class on a wrong channel
stay_cpl                   The same for Cpl, CplD, CplLk and CplDLk at y's completion port that meet no tag in use, each reported as unexpected at y
stay_quarantine            The same for reads that y refuses while x's tags are quarantined after a reset of x
orphan_read                A BAR2 read of x taken 1 to 20 cycles before x's link goes down, with y's NP header credits held, neither leaves y nor is answered, both ways (default and reduced builds, see below)
orphan_bme                 The same with y's bus master enable cleared after x's link returns
orphan_peer                A peer scratchpad read of x taken behind a write held at y's egress, 1 to 5 cycles before x's link goes down, is not answered, and the write leaves once
orphan_return              Reads of x taken 0 to 3 cycles after its link returns are answered, and the read taken before the down is not
down_return_first          Side A's link down for 300 cycles, then one read taken 0 to 3 cycles after the return, which leaves B and completes
down_peer_stopped          A read of A taken one cycle before A's link goes down, with B's clock stopped 0 to 12 of its cycles into the down and restarted after the return, neither leaves B nor is answered
stopdown_cpl               A BAR2 read of x outstanding on y's link while y's clock is stopped through a down of x. Its completion, returned after y's clock runs again, is discarded, and a new read of x with the same tag gets its own data, both ways (default and reduced builds, see below)
stopdown_owed              The same with y's link down and y's clock stopped 2 to 6 cycles into it, before the UR owed by y's flush is delivered. The UR never reaches x
stopdown_event             A BAR2 read of x held at y for NP header credits while y's clock is stopped through a down of x. It never leaves y, and y requests its link vector once its clock runs again
stopdown_four              The same through four downs of x
short_down_seen            A read of x outstanding on y's link while x's link goes down for 2, 3 or 4 cycles, four rounds of each length both ways. Its completion, returned after the link is back, never reaches x, y raises its link event, and a new read with the same requester tag, taken 0 or 1 cycles after the return or after the old completion, gets its own completion. A new read taken before x's down has crossed into y may instead be discarded. In half the rounds a second read held behind y's NP credits never leaves y (see below)
short_down_one             The rounds of short_down_seen with a down of one cycle
downs_in_row               Four downs of x in a row, 5 to 20 cycles of L0 apart, lasting the local containment bound or more, or a mix of such downs and downs of 1 or 3 cycles, both ways. No read taken before the last down is answered, a write of x held ahead of the reads leaves once, y raises its link event for every down that lasts the bound, and reads taken 0 to 2 cycles and 40 cycles after the last return are answered, unless taken before the last down has crossed into y (see below)
downs_in_row_short         The round of downs_in_row whose four downs last 1 to 3 cycles, 48 times both ways with the first down 0 to 47 cycles of x later, so that y's clock phase at x's downs moves across y's period when the clocks differ
stale_peer_read            A PEER_SPAD read of x with y's clock stopped 0 to 26 of its edges after the take, each edge of the answer's path to x's Cpl port, through a down of x. The answer leaves x before the down or never, and a new peer read of x with the same tag gets its own data, both ways (default and reduced builds, see below)
stale_cpl_data             A 64-byte BAR2 read of x answered by y's partner, with y's clock stopped 0 to 12 of its edges after the completion's take at y, or up to the completion's measured path to x's Cpl port when that is longer, through a down of x. The completion leaves x before the down or never, and a new read of x with the same tag gets its own data
stale_owed_sweep           The rounds of stopdown_owed with y's clock stopped 0 to 16 cycles into y's down. The owed UR leaves x before x's down or never
random                     Mixed traffic both ways for 100,000 cycles (60,000 in the large build), see below
========================== ================================================================================

The small, large and plain builds also run posted, cross_4k, window_end,
rid_miss and cfg_b2b, and small and large repeat the tag tests and the
first-cycle reset tests. Small also runs stopped_reset, timeout_at_port and
egress_requester_down, and plain runs cpl_timeout_reset. A further build, min,
sets every queue depth to the smallest the specification allows and runs the
sweep and the link-down, flush and refusal_window tests, so its a_drain_bound
assertion checks the local containment bound at those depths. It runs with
``make DV_CONFIGS=min test-top``, outside CI. A test listed in
``dv/tests/known_issues.txt`` still runs and prints its result, but its
failure does not fail the target.

An owed-read monitor (``dv/tb/bn_tb_owed.svh``) runs in every top-level test.
It follows each non-posted request taken at x's receive port, matched by
requester ID and tag, until the last beat of the completion that ends it has
left x's transmit port, and fails the test if ``x_l1_permit`` is high in any
cycle from the second after the take to that beat. A reset of x drops x's
reads. A read whose answer the specification leaves open (taken while x's link
is down or before x's down state has reached y's domain at the second edge of
y's clock after x's first down cycle, sent toward y as y resets, or taken
within 16 cycles of y's reset)
is judged only if its completion later leaves. Each test prints the permit
samples checked and the reads taken, answered, in doubt and still open per
side. The random test draws L1_HYST from 0 to 255 with small values most
often, writes it during traffic, and now and then pauses both drivers while
one side's non-posted ready is low, so that reads wait at that port while
their own side is idle. The monitor was shown to fail on a copy without
bn_owed, in ido_held, the refusal runs, egress_bme_held, timeout_at_port,
reset_held_writes, np_order, rid_lowest and 2 of 6 random seeds.

A forgotten-request monitor (``dv/tb/bn_tb_forgot.svh``) runs beside it in
every top-level test. A side forgets its outstanding requests when its link
goes down or its logic is reset, so the monitor opens a new epoch of x at the
first cycle in which x's link shows down and at every assertion of x's reset,
also one that starts and ends while x's clock is stopped. It records each
non-posted request taken at x's receive port by requester ID and tag, and
ends it at the last beat of the completion that ends it, or at its own last
beat if it is malformed. A new epoch forgets every request still open. The
first beat of every completion presented at x's transmit port, checked once
per presentation, must answer an open request of the current epoch, and a
completion for a forgotten request or for no request fails the test. Every
down opens an epoch, however short, because y acts on every down of x. The
specification still lets a completion that is queued toward x when a down
shorter than the local containment bound ends be delivered, and the monitor
would fail such a completion, so no test leaves a completion queued toward x
at a down that short. Each test prints per side the epochs it spanned, the
requests recorded in each, the completions checked, the reads answered, the
requests forgotten or malformed, those still open, and the completions for
forgotten requests and for no request.

The monitor fired in no test on the present RTL. In the random runs it did
not fire either on RTL whose read half discarded only the reads queued when
the requester's down state arrived, so only the directed orphan tests (see
Orphaned read tests) tell the two designs apart.

In each L1 episode of the random test, the other side's hosts make 2 to 6
accesses of their own registers once the testbench has seen 64 cycles without
work toward the sleeping side (no TLP at either receive port, no completion
planned, nothing open in the scoreboard and no MSI-X request of the sleeper
pending or in its hold-off). The sleeper's wake must stay low and its link in
L1 until the accesses have been answered and 64 quiet cycles have passed. An
episode whose link leaves L1 before the quiet stretch makes no accesses and
says so. The check failed on a copy whose status counted those accesses as
work toward the other side.

The beat rules of tx_beats and the ready rule of rx_ready_hold are checked by
monitors of both ports that run through all eight tests of the rules_port run
(default build). The saturation of the counters at 0xFFFFFFFF is not tested.
Any write to a counter clears it, so a test cannot preset one near the top, and
reaching the top takes 2^32 events, about 4.3 billion TLPs, far more than a
simulation can run.

Macro build
-----------

The macro build has the default sizes and CPL_TIMEOUT_RESET 64, and it sets
the SYNTHESIS define, so it runs the RTL that synthesis reads. The posted
and completion data arrays are then fakeregfile_64x64 macros (8 per array),
the completion buffer is fakeram7 macros and the clock gates are ICG cells,
each through its model in ``dv/gl``. The build runs tx_stall, posted, reads,
ro_cpl, perf, read_perf, power, power_mixed and two random seeds, 113 and
114, of 40,000 cycles each, the second with the clocks 0.5% apart. tx_stall,
posted, reads, perf and the random runs drop the transmit readies at random,
also in the middle of a TLP, so a beat waits in the read register of a data
array while the read enable is low.

In ``make DV_CONFIGS=macro test-top`` every test of the macro build passed,
and perf, read_perf, power and power_mixed gave the same figures as the
default build (99.95% posted throughput both ways, a worst posted latency of
15.0 cycles both ways, 90.8% of the read completion rate, worst enable duty
9.9% in power and 12.1% in power_mixed). tx_stall saw 413 and 382 posted
beats and 474 and 462 completion beats stalled inside a TLP at sides A and
B.

bn_ord_data_chk, which every build carries, checks each data array against a
shadow copy of its writes:

=================== ================================================================================
Assertion           Checks
=================== ================================================================================
a_read_written      A read is of a word written since its last read
a_read_clocked      Every read enable meets an edge of the array's gated read clock
a_read_after_take   A read happens only when the output stage holds no data beat or its beat leaves
a_use_after_read    A data beat in the output stage comes from a read
a_use_read_data     The read data under a data beat equal the word as written before its read
=================== ================================================================================

Its cover point c_held_inside_tlp counts the cycles in which a data beat other
than the first of its TLP waits with its ready low. In the same run of the
macro build it was hit 1,722 times in tx_stall, 66 in posted and 27 in reads.

Four deliberate faults of the macro branch were applied one at a time to
copies of the tree, never to the product, and each copy's macro build ran
posted with reads or tx_stall. Every fault failed every test that it ran, on
bn_ord_data_chk and the scoreboard:

============================================ ============================================================
Fault                                        Result
============================================ ============================================================
Model drives unknown data while re is low    posted and reads failed, a_use_read_data on the P and Cpl arrays, a_p_hold and a_cpl_hold
Read enable of every macro tied high         posted and reads failed, a_use_read_data on both arrays, a_p_hold and a_cpl_hold
Read data lanes rotated by one macro         posted and tx_stall failed, a_use_read_data on both arrays only
Write and read clocks swapped                posted and tx_stall failed, a_use_read_data on both arrays, a_p_hold and a_cpl_hold
============================================ ============================================================

Random test
-----------

The random test drives both sides at once. It sends posted writes of 1 to 512
bytes and reads of 0 to 4096 bytes, unaligned and with scattered byte enables,
to BAR2 and every BAR4 segment, past window ends and across 4 KB, and
translated on both sides of 4 GB. Requester-ID misses, RO, IDO, traffic
classes and poisoned TLPs are mixed in, with register, doorbell, scratchpad,
message, peer and table traffic. The completer model splits at RCB, reorders
tags, varies its latency and injects timeouts, late, unexpected, oversized,
poisoned, UR and CA completions. Transmit readies, credits and the MSI-X and
error-report readies are random, and now and then one transmit channel gets
the pulsed ready policy. Each side's link goes down and returns,
enters L1 and is woken, and is reset alone once, with accesses waiting for
the first cycle after the reset.

Every expectation comes from the reference model. The scoreboard checks
headers, data, PCIe order, a completion for every read, interrupts, error
reports and the counters at the end. Where the specification leaves two
outcomes open (a write taken as a reset ends is forwarded or dropped), the
test accepts exactly those and counts them.

Before a link or reset event the test stops new requests at both sides and
lets neither send table writes, then waits until the receive queue of the side
of the event holds only memory requests, malformed requests and completions.
Whatever the other side's controller holds stays queued. The test then queues
a burst of up to 10 TLPs at the other side and up to 4 at the side of the
event, and fires the event while both ports are at a first beat or in the
middle of a TLP, with earlier traffic still in the bridge. Each TLP of the
other side's burst is held back for a random time, up to 300 cycles for a link
event and up to the post-reset quarantine plus 400 cycles for a reset, so its
queue drains before, during and after the periods that the event starts. The
queue at the other side holds 2 to 80 TLPs when the event fires.

When a link goes down, its controller finishes the TLP whose first beat was
taken and discards every TLP it had not started, as a transaction layer does
when its link goes down. Through a reset of the bridge alone the controller
keeps its queue but gives up the TLP it presents, which is then lost whole. The
model classifies every queued TLP of the reset side again against the
registers as reset, so its BAR2 and BAR4 requests get UR because forwarding is
off, and its completions meet quarantined tags and are dropped as unexpected.

A TLP of the other side that was not taken at the event, or was taken within 8
cycles before it, may have the outcome from before or after the event. A TLP
taken more than 64 cycles after a link goes down or returns must have the
outcome from after it. A read of the side whose link went down that still
leaves at the other side within 64 cycles is orphaned, and its completions may
be discarded silently or dropped as unexpected. A request toward a reset side
must be refused when it is taken more than 64 cycles after the reset asserts
and before the reset is released, and forwarded when it is taken more than 128
cycles after the release, except a BAR2 or BAR4 read taken before the
quarantine below ends, which must get UR.

Around six in ten link downs of a side v, the other side o holds back its
header credit returns, for non-posted requests always and in four of ten of
those for posted requests as well. Before the down, v sends enough reads to
use up o's non-posted credit window, up to 24, and 2 to 8 more, with 2 to 6
writes when the posted credits are held. Some of v's reads are then still
queued in the crossing, or wait at o's port, when v's link goes down, and the
test prints how many were taken and not yet sent. The credits come back 20 to
300 cycles into the down, 0 to 20 cycles after the return or 20 to 400 cycles
after it, and at the latest 4 ticks of the completion timeout after the hold
began, because a read that waits for credits with its tag granted times out
from the seventh tick. In four of ten returns, o's bus master enable is
cleared 1 to 40 cycles after the return, for 20 to 300 cycles. V sends
nothing new meanwhile, so only TLPs taken before the clear meet it. Writes of
v toward o may then be dropped and counted at o, and v's reads toward o are
refused. Half of the orphaned reads that leave at o are answered 200 cycles
to 3 ticks after they leave, instead of 20 to 200 cycles, so that some answers
arrive after the requester's link has returned.

The model computes the read quarantine that follows a reset from the
specification. It ends 8 ticks of CPL_TIMEOUT_RESET cycles of the reset side's
clock after that side's internal reset is released, on the third clock edge
after its reset input rises. A read predicted within a margin of 16 cycles of
each clock on either side of that end may have either outcome, and exactly one
of them must be seen. Tests that wait for the quarantine wait for its end in
the model and then check that the bridge's quarantine flags are low.

After a reset the test writes CPL_TIMEOUT of the reset side ahead of the rest
of its configuration, because completions for reads issued on that side's
link queue behind the configuration at its controller. Until the side has
taken its configuration, the completer answers the reads that leave there
within 60 cycles and without faults.

After the traffic stops, the test waits until every expectation that no event
made optional is met, and at least 10 ticks of the completion timeout so that
the last timeouts and late completions arrive, before its final checks.

Every MSI-X event that the model knows will happen must be followed by a
request for its vector that comes after every forwarded write expected before
the event and taken by the controller, also across link events and resets. A
reset of a side drops the events pending at that side, and a peer write of the
other side still queued at the reset may reach the reset side's registers
after it, so its scratchpad value and its interrupt become possible. At the
other side, an event caused by the reset side becomes possible only, unless a
forwarded write sent after its cause has already left. Requests of one vector
merge, so a request that overtakes its writes is hidden when a later request
of that vector follows them.

Seeds 101 to 112 run in ``make test-top`` (six in the default build, three
each in small and large), and so do seeds 113 and 114 of the macro build.
Seed 4021 runs in the default build as random_edge, with +RANDOM_STRESS and
+RANDOM_STOP_CLOCK and the clocks at 455 and 360 MHz.
``make test-random SEEDS=N`` runs N more seeds from 1000 on the default build.
SEED_FIRST sets the first seed, RANDOM_CONFIG another build of DV_CONFIGS,
RANDOM_ARGS more plusargs such as the clock periods, and RANDOM_NAME the
prefix of the run names, so that runs with different clocks keep their own
logs. For example, ``make test-random SEEDS=8
SEED_FIRST=1200 RANDOM_CONFIG=large RANDOM_NAME=skew
RANDOM_ARGS='+A_PERIOD_NS=2.222 +B_PERIOD_NS=2.233'`` runs eight seeds of the
large build with B's clock 0.5% slower.

Four plusargs move the random test's knobs to their edges:

=================== ================================================================================
Plusarg             Effect
=================== ================================================================================
+RANDOM_STRESS      Transmit readies at 10% to 50%, one of them held low more often, credit limits of 2 header and 40 data credits per class returned after 60 to 300 cycles, MSI-X ready at 5% or 20%, error ready at 0% or 5%, and no gaps between requests
+RANDOM_STOP_CLOCK  The clock of the side being reset stops for 1 to 600 cycles of the other side inside its reset
+RANDOM_TICK=N      CPL_TIMEOUT of N cycles instead of 1,024
+RANDOM_NO_RESETS   No resets, only the link events and L1. The plain build runs the random test with it and +NO_READ_WAIT, because its post-reset quarantine lasts 4.5 million cycles, so there every BAR2 and BAR4 read gets UR and no read reaches the other side
=================== ================================================================================

The table gives the seeds run outside CI with ``make test-random`` on earlier
RTL, in which a refused read did not hold its non-posted slot, with the
transmit ready checks and the pulsed ready policy in place. Every row ran
without the third rule of the random test below, and the rows of seeds up to
1029 and of the small and large builds also without the first two. The rules
change only the test's bookkeeping, and each failing seed was run again with
its rule.

======= =============================== ============ ==================================================
Build   Clocks                          Seeds        Result
======= =============================== ============ ==================================================
default Equal                           1000 to 1019 18 passed, 1011 and 1018 failed on testbench faults
                                                     1 and 2 below, both pass after their fixes
default A 25% slower (2.778, 2.222 ns)  1020 to 1029 9 passed, 1024 failed on fault 2, passes after it
default B 25% slower (2.222, 2.778 ns)  1030 to 1039 10 passed
default Equal                           1040 to 1044 4 passed, 1043 failed on fault 3, passes after it
small   A 0.5% slower                   1100 to 1109 10 passed
large   B 0.5% slower                   1200 to 1207 8 passed
======= =============================== ============ ==================================================

The failures were faults of the random test, not of the design. The test
follows a rule against each of them:

1. A read that leaves at the far side is settled as forwarded. A read queued
   as the far link returns has two outcomes, and a read that is forwarded and
   then lost in a reset of the far side gets no timeout completion, which the
   refused outcome's bookkeeping would still expect.
2. Stray completions toward a side are held back until it has taken its
   configuration. A stray completion sent to a side that was reset, while its
   configuration is still queued, is otherwise counted after the
   configuration clears CNT_UNEXP_CPL but predicted before the count
   restarts, so the counter reads one above its range.
3. Each register write of the test has its own tag. With tag 0 on every
   register write, two peer writes to the same register have the same
   header. The refused outcome of a write met by a link return stays open,
   and a later refusal of an identical write in a reset of the other side
   matches it, so the write appears refused 115 cycles after the link
   returned. With a tag per write such a match is possible only for writes
   256 register writes apart.

On the present RTL these seeds ran with the plusargs above, named in the
table without their +RANDOM_ or + prefix. Clocks are the periods of A and B in
ns where they differ.

======= =================================================== ============ ========================================
Build   Plusargs and clocks                                 Seeds        Result
======= =================================================== ============ ========================================
default None                                                4000 to 4005 6 passed
default STRESS                                              4006 to 4013 8 passed
default STOP_CLOCK, A 2.778, B 2.198                        4014 to 4019 6 passed
default STOP_CLOCK, STRESS, A 2.198, B 2.778                4020 to 4023 4 passed
default TICK=512                                            4024 to 4027 4 passed
default STRESS, STOP_CLOCK, 300,000 cycles                  4028, 4029   2 passed
small   A 2.778, B 2.198                                    4100 to 4102 3 passed
small   STRESS, STOP_CLOCK, A 2.198, B 2.778                4103 to 4105 3 passed
large   None                                                4200, 4201   2 passed
large   STRESS, STOP_CLOCK, A 2.778, B 2.198                4202, 4203   2 passed, 4202 with rule 4 below
plain   NO_RESETS, NO_READ_WAIT                             4300, 4301   2 passed
plain   NO_RESETS, NO_READ_WAIT, STRESS, A 2.198, B 2.778   4302, 4303   2 passed, 4300 to 4303 with rule 5 below
macro   40,000 cycles                                       4400, 4401   2 passed
macro   40,000 cycles, STRESS, STOP_CLOCK, A 2.778, B 2.198 4402, 4403   2 passed
narrow  None                                                4500, 4501   2 passed
narrow  STRESS, STOP_CLOCK, A 2.198, B 2.778                4502, 4503   2 passed
======= =================================================== ============ ========================================

In seeds 4001 and 4023 the side whose link stays up keeps work toward the
down side past the local containment bound, and every scoreboard and port
check passes. In 4023 side B presents TLPs toward A for the whole bound. Each
of them takes a reservation in the write half of the crossing as it is
admitted, so the write half is never idle, as with the gapped write of
drain_gapped. In 4001 the non-posted lane toward B holds two internal reads of
B's registers. Each waits for a peer read response slot of B, while B's
register file waits to pass an earlier answer into the completion queue toward
A. a_drain_bound therefore counts the TLPs queued when containment starts,
from the publish counts of the write half, and a lane is clear once all of
them have left its queue and its output stage. The cycles in which an
internal read queued at the start waits at the head for a response slot are
not counted (Link-down containment in the interface specification).

The random test follows two more rules, each written after a seed failed on
a fault of the test:

4. Owed UR completions of a side's reads that wait in its own transmit unit
   for completion credits when the other side is reset are still delivered
   (seed 4202 of the large build). The test had dropped them as lost with the
   other side's domain. It now accepts one owed completion per requester key
   after such a reset and does not use that key again.
5. In the plain build every read meets the post-reset quarantine, so no read
   reaches either transmit port. The test no longer requires non-posted checks
   at a side while the quarantine of the reads toward it lasts.

Refusal window test
-------------------

When a link goes down, the reads queued toward it are refused by bn_npt,
whose refusal queue holds NP_DEPTH entries. A refused read keeps its
non-posted slot until its UR completion has left bn_npt, so the queue has room
for every refusal whatever the timing of the crossings. The a_refuse_fits
assertion of bn_npt checks that the queue never overflows, and the refusal
slot assertions of bn_top_chk check in every top-level run that bn_ord holds
exactly one slot per queued refusal. refusal_window tests the window in
which the slots and the link state cross to the requester side. Side B's NP
ready is held low, so the NP queue toward B fills and further reads wait at
side A. Side A's
completion ready is low, so no UR completion can leave toward A. B's NP ready
then rises for 2 to 5 cycles, which lets up to 4 reads leave at B and returns
their slots to A, and B's link goes down 0 to 11 B cycles later. A therefore
admits reads in the cycles in which the returned slots and the link state
cross into its domain. Each round sends NP_DEPTH, 2 x NP_DEPTH or 3 x NP_DEPTH
reads, and the last 12 rounds first leave 3 reads outstanding on B's link,
which the link-down flush owes a UR completion. Side B's completer holds every
read, so every read must get exactly one UR completion once A's completion
ready is high again, within 6,000 cycles. UR error reports at A are allowed
but not required, because the refusals at A's ingress and those of
containment cannot be told apart at the ports. After each round B's link
returns and two reads must complete normally.

refusal_window_ba runs the same rounds with the sides swapped, so the reads
come from B and A's link goes down. Each run of both tests uses one of three
clock settings: the clocks 0.5% apart, A's clock 25% slower than B's (2.778
and 2.222 ns), and B's clock 25% slower than A's. These three runs are part of
the default build in ``make test-top``, at NP_DEPTH 8, the smallest depth of
the parameter table. The parameter table gives no largest NP_DEPTH, so the
npdeep build runs them again at NP_DEPTH 32 with ``make DV_CONFIGS=npdeep
test-top``, outside CI.

The table gives the last results, with the clock periods in ns. The reads
column is the most reads of one round that the requesting side took before
the far link went down, and after it, for refusal_window and then
refusal_window_ba.

====================== ============ ======== ================================ ================
Build and run          Clocks A, B  NP_DEPTH Result                           Reads
====================== ============ ======== ================================ ================
default refusal        2.233, 2.222 8        Both passed, 481 checks each     15, 5 and 15, 5
default refusal_slow_a 2.778, 2.222 8        Both passed, 481 checks each     15, 5 and 16, 5
default refusal_slow_b 2.222, 2.778 8        Both passed, 481 checks each     16, 5 and 15, 5
npdeep refusal         2.233, 2.222 32       Both passed, 1,633 checks each   39, 5 and 39, 5
npdeep refusal_slow_a  2.778, 2.222 32       Both passed, 1,633 checks each   39, 5 and 40, 6
npdeep refusal_slow_b  2.222, 2.778 32       Both passed, 1,633 checks each   40, 5 and 39, 5
====================== ============ ======== ================================ ================

The default rows come from ``make test-top`` and the npdeep rows from ``make
DV_CONFIGS=npdeep test-top``. No round admitted more than 6 reads after the
far link went down.

Requests that meet tests
------------------------

The meet tests drive the cycle rules of the specification's table Requests
that meet at exact offsets. Each counts the cycles of the side y whose link,
tags or bus master enable are under test and samples y's ports at each edge,
as the bridge does. A change that the controller model makes just after an
edge is sampled two edges later, so a test places the link down, the first
beat of a completion or the take of a read in the cycle it names, and then
checks the cycle in which each was seen.

The timeout cycle of a tag is found at the ports. CPL_TIMEOUT of y is set to
64, and a read is held at y's NP channel with its ready low until its tag
times out. The last cycle in which its first beat is presented is its timeout
cycle, because a first beat can still be taken in the cycle in which the age
reaches 8 ticks, and every tag times out in the same phase of the tick. Later
reads are sent so that they reach the port half a tick away from that phase,
and a read that goes on the link is taken half a tick away from it. Its
timeout cycle is then the eighth cycle of that phase after its first
presentation, or after its take. The held reads whose link goes down one cycle
after the timeout confirm the predicted cycle. A read held back by the NP
header credits instead did not time out within 8 ticks and 400 more cycles and
was refused at the link down, as a read that waits before its grant is, so the
timeout rules are driven with reads held by the NP ready.

Every round checks the completions that reach the requester against the
reference model, whole header and data, the error reports at y and y's
CNT_TIMEOUT and CNT_UNEXP_CPL. Where the table allows either outcome, exactly
one completion (none for the discard) is required, with ERR_CPL_TIMEOUT and a
count of 1 only when it is the Completer Abort. The enable rounds also require
the refusal to win for every fall earlier than one that it wins for. The four
tests run in both directions, in the default build and, with the clocks 0.5%
apart, in the small build.

In the last run every offset had the outcome of the table in both builds. A
completion taken in cycle t - 2 or earlier was handled, and one taken in t - 1
or later was dropped. The refusal won when the enable was first seen clear 2
or more cycles before the timeout cycle, and the timeout won from 1 cycle
before. The requester-down discard won when the requester's link went down 4
or more cycles before the timeout cycle, and the timeout won from 2 cycles
before. Runs with either clock 25% slower than the other, outside CI, also
passed, and with A's clock slower the timeout won over the discard of A's
reads from 4 cycles before. In a scratch copy of the tests that was not kept,
each expected threshold was moved by one cycle (a completion handled only up
to t - 3, the Completer Abort only for a link down after the timeout cycle,
and the timeout required when the enable falls 2 cycles before it), and
meet_cpl_down, meet_timeout_down and meet_timeout_bme then failed in exactly
the rounds at the moved offset, both ways.

Stopped handshake test
----------------------

stopped_handshake stops one side's clock inside a held-reset handshake and
resets the other side from start to end while it is stopped. Each round first
sends six 512-byte writes each way, so the crossing counts are away from
zero, and drains them. It then resets side y for 8 cycles with nothing in
flight, and stops side x's clock 0 to 15 of x's edges after y's release, which
puts x's crossing halves at each step of the handshake in turn. Y is reset
again for 24 cycles, released and configured while x stays stopped, and a
256-byte write waits at each side's receive port as x restarts. Each write
must be forwarded or dropped with ERR_PEER_DROP exactly once. After the read
quarantine, 12 writes and 12 reads each way and a peer scratchpad write and
two reads must match the reference model exactly. The rounds stop side B for
offsets 0 to 15 and then side A, 32 rounds in all. The assertions of bn_ord
stay on, among them a_hold_bound, the simulation twin of the handshake bound.

The test runs in the default build of ``make test-top``. a_hold_bound
restarts both of its counts at any reset, so a stopped clock's count from a
handshake that the stop cut short is not carried into the next one. On RTL
whose handshake did not wait for the other clock's catch chain, the test
failed in rounds 4 and 20, where the stopped side restarts 4 edges into the
handshake. a_hold_bound fired 38 ns after the restart, in the crossing whose
read half had been stopped (u_ord_ab in round 4, u_ord_ba in round 20), so
neither half ran within 16 cycles of each clock after the release, while the
traffic checks passed in every round. Whether the read half first ran on a
READY from before the reset, as in the stopped-clock counterexample, was not
read from the waveform.

Orphaned read tests
-------------------

The orphan tests drive the rule of Orphaned reads in the interface
specification for a non-posted request of side x that is taken just before x's
link goes down. The write half of ``bn_ord`` writes every non-posted entry
with a two-bit count of x's link downs at its admission, and a read whose
header is still in x's receive and translation stages at the down keeps the
earlier count. The read half discards each entry that reaches the head with a
count other than the one it has received, or while x is down, and also the
entries queued when x's down state arrives, which covers a reset of x. The
assertion a_np_early_open of ``bn_ord_chk`` checks in every run that the reads
kept at the earlier count are among the admissions still waiting for their
header.

Each round counts the cycles of x from the take of the request at x's receive
port, which is cycle 0, and samples each side's ports at the edges of its own
clock. Y's NP header credits are held at their consumed count from before the
take, so the request stays inside the bridge until x's link has returned. X's
link goes down from cycle D and returns after the local containment bound of
the build plus 100 cycles. CPL_TIMEOUT is 256 cycles on both sides, so the tag
of a discarded read comes back within the round.

- orphan_read takes a 2-dword BAR2 read with a 4DW header, with D of 1, 2, 3,
  4, 5, 6, 8 and 20, from side B and then from side A. Y's credits return 150
  cycles after the link returns.
- orphan_bme runs the same rounds and clears y's bus master enable 100 cycles
  after the return, 50 cycles before the credits return.
- orphan_peer holds y's posted header credits as well, queues a BAR2 write of
  x at y's egress and then takes a peer scratchpad read of x behind it, with
  D of 1 to 5.
- orphan_return returns y's credits with the link and takes new BAR2 reads of
  x 0, 1, 2 or 3 cycles after the return, one per round with D of 2, and all
  four in one round with D of 1 and of 5.

In every round no read taken before the down may leave y's NP port and no
completion for it may reach x. X must make no error report and no MSI-X
request, ERR_STATUS, CNT_UR, CNT_UNEXP_CPL and CNT_TIMEOUT of x and
CNT_TIMEOUT and CNT_UNEXP_CPL of y must read 0, and the link must show down
and up in the cycles set. In orphan_peer the write must leave y exactly once
after its credits return. In orphan_return every read taken after the return
must leave y and be answered as the reference model predicts, and no
completion at x may carry the requester ID and tag of the read before the
down. The rounds of the other three tests end with a new read of the same
kind, which must be answered with one completion, and a peer scratchpad read
must return the value written at y.

The four tests run in the default build with the clocks equal and in the
reduced build, whose runs pass its queue depths to the tests for the
containment bound. orphan_return also runs in the default build with either
clock at 455 MHz and the other at 360 MHz. On RTL whose read half discarded
only the reads queued when the requester's down state arrived, orphan_read,
orphan_bme and orphan_peer failed in every round with D of 1 to 5 in both
builds, and orphan_read and orphan_bme passed with D of 6, 8 and 20. On the
same RTL orphan_return failed in every round with the clocks equal.

down_return_first and down_peer_stopped (run down_orphan of the default build)
check both sides of the rule at side A. down_return_first takes A's link down
for 300 cycles and then takes one read 0, 1, 2 or 3 cycles after the link
returns, which must leave B and complete at A. down_peer_stopped presents a
read at A one cycle before A's link goes down, so that its header is still in
A's receive and translation stages at the down. B's clock stops 0 to 12 of its
cycles after A's first down cycle, A's link returns 300 of A's cycles later
and B's clock restarts 50 cycles after that. The read is predicted as
forwarded, so B's completer would answer it if it left. It must not leave B,
no completion may reach A, and a read after the 13 rounds must complete.

The stopdown tests (run stopdown of the default and reduced builds) take x's
link down while y's clock is stopped low, with y's link in L0 and ``y_rst_n``
high, and run y's clock again only after x's link has returned. Every down
lasts the local containment bound of the build plus 100 cycles of x, and the
round counts x's cycles from the take of a 2-dword BAR2 read of x, as in the
orphan tests, with CPL_TIMEOUT at 256 cycles on both sides.

- stopdown_cpl holds the read at y's completer and stops y 20 cycles after the
  read left y. X's link goes down 20 cycles later, and y's clock runs again
  100 cycles after the return. Then y's partner returns the read's completion
  and x takes a new read with the same requester ID and tag, in either order.
  The new read is taken only after y's clock runs again, because a read that
  x takes while y is still stopped is discarded (Orphaned reads).
- stopdown_owed takes y's link down 20 cycles after the read left y and stops
  y 2 to 6 of its cycles into the down. The read's answer is lost with y's
  link. X's link goes down and returns as above, and y's link returns after
  the containment bound once y's clock runs again.
- stopdown_event holds y's NP header credits from before the take and stops y
  100 cycles after it. Y's credits return 50 cycles after its clock runs
  again.
- stopdown_four does the same with four downs of x, 100 cycles apart.

In every round y's clock must make no edge while it is stopped, the read must
leave y once (stopdown_cpl twice, the second time the new read, and none in
stopdown_event and stopdown_four), and the only completion at x must be the
new read's, with its own data. X must make no error report, ERR_STATUS,
CNT_UR, CNT_UNEXP_CPL and CNT_TIMEOUT of x and CNT_TIMEOUT and CNT_UNEXP_CPL
of y must read 0, and STATUS.PEER_DOWN of y must read 0 at the end. Y must
request VEC_LINK after its clock runs again. STATUS.PEER_DOWN of y is not
read while it is set, because it is high for a few cycles only. Each round
ends by counting the tags of direction xy. With y's completer holding its
reads, exactly NUM_TAGS of NUM_TAGS + 2 new reads of x must leave y, each with
its own tag, and all must be answered once the completer releases them.

On RTL that sampled x's down level in y's clock alone, every round of the four
tests failed in both builds. The stale completion or the owed UR reached x in
stopdown_cpl and stopdown_owed, y made no link request in any of them, and
the read left y after its credits returned in stopdown_four. With y's clock
left running through the same rounds, on the same RTL, stopdown_cpl,
stopdown_event and stopdown_four passed. With x's down caught in y's clock
but no link-down count on the completions, every round passed in both builds
except the stopdown_owed rounds in which y stops 4, 5 or 6 cycles into its
down. In those the owed UR still reached x, about 12 of x's cycles after y's
clock ran again, because y's drain handed it on in the first edges after its
clock returned. With the count, every round of the four tests passes in both
builds (make test-top, runs stopdown of the default and reduced builds).

Short and repeated down tests
-----------------------------

These tests check that y acts on every down of x, however short, while y's
clock runs. They use the round structure, port sampling and age tick of the
orphan tests, set COALESCE to 0 on both sides, and turn y's completer off, so
that the test returns each completion itself. Every round must see x's link
change in exactly the cycles set. Y must raise no link event in the round
before x's first down and at least one after it. A down that lasts the local
containment bound must raise at least one link event of its own, counted in
y's cycles from x's first down cycle to x's next down, because y raises the
event for every down (Link-down containment). Y's STATUS.PEER_DOWN must read 0
at the end of the round. The error checks of the orphan tests
apply, and every completion at x must belong to a read taken after the last
return.

A read that x takes after the return of a short down can still come before
x's down state has crossed into y's domain, at the second edge of y's clock
after x's first down cycle (Link-down containment). Orphaned reads lets such
a read be answered or discarded without a completion, so the tests time both
clocks' edges and accept either outcome, an answer only if it is exact. Every
read taken after the crossing must be answered.

short_down_seen waits until a BAR2 read of x of 64, 128 or 192 bytes has left
y, then takes x's link down for 2 to 4 cycles, 20 to 42 cycles later, and
short_down_one does the same with downs of one cycle. Each round keeps the
read size and down cycle of its place in the sweep of lengths 1 to 4, and
short_down_one runs first in its runs. Y's
completer returns the read's completions 100 cycles after the return, and
they must be discarded without a report. The new read, 32 bytes longer and
with the first read's requester ID and tag, is taken in the first cycle after
the return, in the second when a read is held, or 300 cycles after it, and
must leave y and be answered exactly. If it came before the crossing and was
discarded, one more such read follows 302 cycles after the return. In the rounds with a held read, y's NP
header credits are frozen after the first read has left, a second read of x
is taken before the down, and the credits return 150 cycles after the
return.

downs_in_row has three reads of x of 64, 128 and 256 bytes outstanding on y's
link before it freezes y's NP header credits, and in two rounds y's posted
header credits with a 256-byte write of x held ahead. Two reads are then
queued toward y, one is taken in the cycle before the first down, one in the
first cycle of the first gap and one in the last cycle of the second gap. The
completions of the outstanding reads return near the second and the third
down and 60 cycles after the last return, and must all be discarded. Two
reads with the requester tags of the first outstanding and the first queued read are taken
after the last return, and the credits return 150 cycles after it. In rounds
whose first down lasts 40 cycles or more, a read of y's STATUS 10 cycles into
it must be answered inside the down with PEER_DOWN set. downs_in_row runs
the rounds of long and mixed downs, and downs_in_row_short the round whose
downs last 1, 3, 2 and 1 cycles. downs_in_row_short runs that round 48 times
each way, with the first down, and everything after it, delayed by 0 to 47
cycles of x. Each round logs the time from x's last down edge to y's next
edge and from the crossing to the take of the first read after the return,
and at the end of each direction the test logs the range of phases met and
the delays of the failed rounds. The default build runs the four tests with
the clocks equal, 0.5% apart and at 455 and 360 MHz both ways, and the small
build with the clocks 0.5% apart.

With the clocks at 455 and 360 MHz, the side at 360 MHz as x and its link
down for one cycle, a read taken in the first cycle after the return was
discarded although it came after the crossing. In short_down_one of the
downs_fast_a run (x B, the first round) the first edge of A followed B's down
cycle by 0.168 ns, so the read was taken 0.41 ns after the crossing, and it
left neither A nor was it answered. The owed-read monitor also failed that
round, because B's L1 permit rose while the read was owed.

downs_in_row_short shows the same discard after the last of its four downs.
The results of its sweep are given in the table below. A round failed exactly
when the first read after the last return was taken after the crossing, that
is, when y's first edge followed x's last down edge by less than the
difference of the two periods. Such a read neither left y nor was answered,
and the owed-read monitor failed the round as well, because x's L1 permit
rose while the read was owed. Each failed round counted five errors, the
owed-read monitor's, the three checks of the reads after the last return and
the scoreboard's missing completion. With the faster side as x, the read
always came before the crossing. With the
clocks equal, every delay met the same phase.

======= ============ ==== ================ ================================ ============================
Build   Run          x    Phase met (ns)   Failed delays                    Read after the crossing (ns)
======= ============ ==== ================ ================================ ============================
default downs        B    1.522            none
default downs        A    0.700            none
default downs_skew   B    0.024 to 2.076   none
default downs_skew   A    0.002 to 2.150   31, 37                           0.004 to 0.010
default downs_fast_a B    0.034 to 2.186   1, 5, 13, 18, 21, 24, 25, 37, 43 0.052 to 0.546
default downs_fast_a A    0.192 to 2.740   none
default downs_fast_b B    0.088 to 2.706   none
default downs_fast_b A    0.044 to 2.178   4, 8, 9, 12, 16, 19, 20, 23, 27, 0.034 to 0.536
                                           28, 34, 38, 46, 47
small   downs_skew   B    0.030 to 2.228   none
small   downs_skew   A    0.058 to 2.194   none
======= ============ ==== ================ ================================ ============================

The phase is the time from x's last down edge to y's next edge. The widest
gap between the phases met in one direction was 0.128 to 0.274 ns in the runs
with the clocks apart. short_down_seen and downs_in_row passed in every run,
and short_down_one passed in every run but downs_fast_a (make test-top, runs
downs, downs_skew, downs_fast_a and downs_fast_b of the default build and
downs_skew of the small build).

The stale tests (run stale of the default and reduced builds) stop y's clock at
each point of the path of an answer toward x and take x's link down and back
while y is stopped, with the down length, cycle count and CPL_TIMEOUT of the
stopdown tests. X's link goes down 20 of its cycles after the stop, and y's
clock runs again 100 cycles after the return. In stale_peer_read and
stale_cpl_data each direction starts with a round in which both clocks run and
which measures the answer's path in y's edges.

- stale_peer_read takes a read of PEER_SPAD[1] at x and stops y 0 to L of its
  edges after the take, where L is the count of y's edges from the take to the
  answer's first beat at x's Cpl port (26 in both builds). After the round x
  reads PEER_SPAD[2] and [3] with the same requester ID and tag.
- stale_cpl_data holds a 64-byte BAR2 read at y's completer. Y's partner
  returns the completion 20 cycles after the read left y, and y stops 0 to 12
  of its edges after the completion's first beat is taken at y's Cpl receive
  port, or up to the measured path when that is longer (19 edges in the default
  build and 25 in the reduced). After the round x takes a new read with the
  same tag.
- stale_owed_sweep runs the stopdown_owed rounds with y stopped 0 to 16 of its
  cycles into its own down. From some point of the sweep on, y delivers the
  owed UR before it stops, and x's read is then answered before x's down.

An answer whose first beat is taken at x's Cpl port before the first cycle in
which x's link shows down is legal, because x has not yet forgotten the read.
It is then checked against the reference model. No answer may reach x from that
cycle on, and no other completion may reach x in the round. The other checks
are those of the stopdown tests, and the new read must be answered once with
its own data. The tags of direction xy are counted at the end of each round of
stale_cpl_data and stale_owed_sweep.

On the present RTL all three tests pass in both builds (make test-top, runs
stale of the default and reduced builds). The answer left x before the down
from 10 edges on in stale_cpl_data (16 in the reduced build), the owed UR
from 8 edges on in stale_owed_sweep, and the peer answer from 17 edges on in
stale_peer_read. With the count taken at the first beat of every completion,
also of the register file's answers, stale_peer_read failed in both builds
and both directions in one round, with y stopped 11 edges after the take. The
answer then waited in its slot through the stop and reached x's port 14 of
x's cycles after y's clock ran again. On RTL whose completions carried no
count of the requester's downs, all three tests failed in both builds. The stale answer or UR reached x in stale_peer_read with
y stopped 11 to 16 edges after the take, in stale_cpl_data 6 to 9 edges after
the completion's take (9 to 15 in the reduced build), and in stale_owed_sweep 4
to 7 cycles into y's down.

bn_npt unit tests
=================

``make test-npt`` builds ``dv/unit/npt/tb_npt.sv`` with 8, 64 and 128 tags
and with a 128-bit data bus at 8 tags, and runs every test of
``dv/unit/npt/npt_tests.svh`` in each build. The bound bn_npt assertions are on
throughout, and so is the bn_npt property checker of ``dv/chk``. The testbench
holds a non-posted slot for each refusal that bn_npt takes and frees it when
bn_npt reports the refusal sent on, as bn_ord does, offers a refused read only
while a slot is free, and checks every cycle that bn_npt's refusal queue holds
as many entries as there are held slots. The property checker counts
timer ticks only while a tag waits for its completions or is quarantined, and
bounds the flush, delivery and release steps in between in cycles.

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
cancel_held          A cancelled tag gives one UR completion, a second or late cancel changes nothing, an orphaned tag ends silently, a timing-out tag leaves the live vector a cycle early, and every tag returns after its quarantine
age_restart          A read that leaves one tick after its grant, or as its age reaches the limit, times out 7 to 8 ticks after it left, and its late answer within that window is delivered
reset_owed           Reset with completions still owed
random_backpressure  Random output backpressure
throughput           512-byte reads against a completer 1.5 us away at link rate (64 and 128 tags)
chaos                Random reads, completions, link drops, requester departures and resets
refuse_during_flush  A full non-posted queue of reads refused during a link-down flush with the output stalled, and every owed completion delivered within the delivery bound
refuse_slots         Refusals fill every slot with the output stalled before and through a link down, each taken at once, each slot freed as its completion leaves, and held slots returned silently when the requester leaves
==================== ===========================================================================

Formal proofs
=============

``make formal`` runs SymbiYosys on the harnesses in ``formal/`` at 4 tags, 4
segments and a 128-bit data bus unless the row says otherwise, two runs at a
time, each limited to 1,800 CPU-seconds. The bn_ord harness has 4 posted header
slots, 40 posted and 40 completion data beats, and 2 non-posted and 2
completion header slots. The last two are below the minimum of the parameter
table, which the RTL accepts, so the non-posted and completion pointers and
counts wrap after few TLPs. The runs named legal_* repeat those runs with 8
non-posted and 6 completion header slots, the smallest that the table allows.
The cover runs of bn_ord use a 256-bit data bus with 16-beat data queues, so
both data queues fill within their depth. A proof holds in every reachable
state. A bounded check covers every trace up to its depth in solver steps,
and a two-clock step is half a clock period. A cover run must reach each of
its cover statements within its depth. A run that
fails, times out or ends undecided fails the target. A run named in
``dv/tests/known_issues.txt`` may end with a counterexample, and it is then
listed apart.

============ ============== ====== ================ ======== ======================================================================
Harness      Task           Mode   Engine           Depth    Properties
============ ============== ====== ================ ======== ======================================================================
bn_npt       tags           prove  smtbmc yices     k = 4    Tags granted only from the free list and freed exactly once, also under cancels of any tag at any time and the take and drop reports of bn_tx, owned and free tags add up to NUM_TAGS
bn_npt       age            bmc    abc bmc3         46       An owned tag returns within 28 cycles of its grant or departure when the output is always taken, a read that left times out no sooner than 7 ticks later, and a read that bn_tx drops at least a cycle before its tag times out ends with the UR completion and no timeout
bn_npt       contain        bmc    abc bmc3         36       Owed completions leave within stored lines plus NUM_TAGS plus 5 ready cycles of link down
bn_npt       cover          cover  smtbmc bitwuzla  26       Every tag and line in use, a tag ended and granted again, the free-list index wraps, a drop report of bn_tx in the cycle its tag times out and in the cycle after
bn_ord       one_clock      prove  smtbmc bitwuzla  k = 1    One clock, one reset: P, NP and Cpl each leave once and in order, NP and Cpl wait for the P they must follow (IDO, RO), a P with a free output leaves within 8 cycles, a forwarded read is offered only while its tag has stayed live since its grant, and the in-flight bounds hold
bn_ord       two_clock      bmc    abc bmc3         52       P, NP and Cpl leave once and in order and NP and Cpl wait for the P they must follow, with two clocks of ratio at most 3
bn_ord       stopped_clock  bmc    abc bmc3         46       The same with either clock free to stop, no read half runs before its write half leaves reset
bn_ord       contain        bmc    abc bmc3         34       Ordering up to and through containment
bn_ord       hold           bmc    abc bmc3         40       After a reset request the read half stops within 16 of its cycles
bn_ord       cover          cover  smtbmc bitwuzla  36       All three header queues full, every header read pointer wrapped, both data queues full
bn_ord       legal_contain  bmc    abc bmc3         34       The properties of contain at 8 non-posted and 6 completion header slots
bn_ord       legal_hold     bmc    abc bmc3         40       The property of hold at the same size
bn_ord       legal_cover    cover  smtbmc bitwuzla  48       The covers of cover at the same size
bn_ord       legal_one      bmc    abc bmc3         36       The properties of one_clock at the same size
bn_ord       legal_two      bmc    abc bmc3         52       Outside CI: the properties of two_clock at the same size
bn_ord       legal_stopped  bmc    abc bmc3         46       Outside CI: the properties of stopped_clock at the same size
bn_ord       owed           prove  smtbmc bitwuzla  k = 1    One clock, refusals held in bn_npt for any number of cycles: wr_np_claimed is high while any read slot is claimed, rd_np_owed is high in every cycle a read leaves the read half, a slot is freed only by a read leaving unkept or by a refusal's completion, np_out.valid and rd_np_owed are high in the cycle after a tag grant or an internal start, a kept refusal holds a slot, and rd_np_owed is high exactly while the read half runs and holds a read
bn_ord       owed_contain   bmc    abc bmc3         34       The properties of owed up to and through containment
bn_ord       owed_cover     cover  smtbmc bitwuzla  30       A forwarded read and an internal read offered after their start, a refusal kept, a refusal completion freeing the last claimed slot while rd_np_owed is low, and wr_np_claimed still high in the cycle after the read half freed the last slot
bn_ord       owed_legal     bmc    abc bmc3         35       The properties of owed at 8 non-posted and 6 completion header slots
bn_ord       busy           prove  smtbmc bitwuzla  k = 1    One clock, refusals held: the write half's busy bit equals the forwarded or internal writes taken and not yet seen sent or dropped plus the reads taken and not yet seen retired, the forwarded-published count crosses exactly and lies between the sent and taken counts, the read half's posted and non-posted busy bits are high only while such a request is owed, any chosen request keeps the write half busy from the cycle after its header take and rd_queued from the fourth cycle until it is sent, dropped or passed on, and rd_queued is low within 5 cycles of the last counted request, so a discarded request alone never raises it
bn_ord       busy_cover     cover  smtbmc bitwuzla  40       rd_queued still low three cycles after a take, the full lag of 5 cycles after a refusal, and a discarded 8-beat posted write skipped by the read half while rd_queued has stayed low since reset
bn_ord       busy_hold      bmc    abc bmc3         40       After a hold, neither half's busy bit counts a request from before it
bn_ord       busy_two       bmc    abc bmc3         52       Outside CI: the properties of busy with two clocks
bn_ord       down           bmc    smtbmc bitwuzla  36       One clock, the requester's link flag free once both halves run (downs and ups of at least 4 cycles): a read admitted at or before a rise of the flag never leaves np_out, is granted a tag or refused, or starts on a peer slot from the third cycle after the rise (the bound is exact), a read admitted after the last rise is never discarded or withdrawn except for a tag that left use, and the properties of one_clock
bn_ord       down_cover     cover  smtbmc bitwuzla  40       A read whose header arrived after the rise discarded, a read admitted in the first cycle after the return leaving, a held read withdrawn, a waiting tag request dropped, a posted write leaving while the link is down, and the last cycles in which a read from before the rise can still leave or be granted
bn_ord       down_deep      bmc    smtbmc bitwuzla  40       Outside CI: the properties of down to depth 40
bn_ord       level          prove  smtbmc bitwuzla  k = 1    One clock, the requester-down level free in every cycle: no read offered, tag request, refusal or internal start while the requester is down, a discard after the down only of a read written before it rose, a read queued in the read half at a rise never sent however short the down, and the properties of one_clock
bn_ord       level_cover    cover  smtbmc bitwuzla  30       A read written after the rise discarded by the level, a counted read discarded after the fall, a waiting tag request and a held read withdrawn by the down, a posted write leaving during a down, and a read written after a rise leaving after the fall
bn_ord       deep_two       bmc    abc bmc3         150      Outside CI, not run to the end: the properties of two_clock at a 512-bit bus with 16 posted and 12 completion data beats
bn_ord       deep_cover     cover  smtbmc bitwuzla  150      Outside CI, not run to the end: at the size of deep_two, every queue full, every header and data pointer, every crossing count and the posted sequence number wrapped, three TLPs of each class gone
bn_ord_hold  cover          cover  smtbmc yices     40       One clock: the start handshake ends, and after a reset of each half and of both, the handshake ends
bn_ord_hold  cover_two      cover  smtbmc yices     40       Two clocks: the start handshake ends
bn_ord_hold  recover_wr     bmc    abc bmc3         60       Expected to fail, either clock free to stop: no handshake ends after a whole write-half reset between two edges of a read half that runs or is ready (fails at step 43)
bn_ord_hold  recover_rd     bmc    abc bmc3         60       Expected to fail, either clock free to stop: the same for a whole read-half reset and the write half (fails at step 39)
bn_ord_hold  single         prove  smtbmc yices     k = 26   One clock, one reset at a time: both halves run within 16 cycles of the later of release and read-half stop, each half steps once through STOP, CLEAR, READY and RUN, and no half runs on a value from before the other half's reset
bn_ord_hold  one_clock      prove  smtbmc yices     k = 26   One clock, resets at any time: the bound and the safety properties
bn_ord_hold  single_two     bmc    abc bmc3         48       Two clocks, ratio at most 3, one reset at a time: the properties of single
bn_ord_hold  two_clock      bmc    abc bmc3         48       Two clocks, resets at any time: the bound and the safety properties
bn_ord_hold  stopped_clock  prove  abc pdr          none     Either clock free to stop, resets at any time: the safety properties
bn_ord_hold  duration       prove  abc pdr          none     Outside CI, not run to the end: the properties of two_clock, the bound among them, with no depth limit
bn_catch     register       prove  abc pdr          none     Either clock free to stop, the level from a register of the other clock: the seen level is high at the second edge after every rise and for at least three cycles once it rises, high at the second to fourth edges after a fall and low from the fifth while the level stays low, falling only once the chain has cleared, and the chain is set in the step of a rise and clears at the third edge after a fall
bn_catch     reset          prove  abc pdr          none     The properties of register with the level free to change in any solver step, as a reset that asserts at once
bn_catch     cover          cover  smtbmc yices     30       Level free in any step: a pulse between two edges seen for exactly three cycles, a rise and a fall of the level in the step of an edge, and a fall of the seen level while the level is high again
bn_catch     cover_register cover  smtbmc yices     30       The covers of cover with the level from a register
bn_catch     short          bmc    abc bmc3         40       Expected to fail: the properties of reset on a chain of two stages (fails at step 4)
bn_ord_drain queues         prove  smtbmc bitwuzla  k = 1    One clock, smallest legal queues, tags leaving use in any cycle: the queue invariants the drain bound rests on, and the empty state kept for good once no TLP may enter
bn_ord_drain long           bmc    abc bmc3         58       Expected to fail: the queues toward a down link still busy 36 cycles after it went down
bn_ord_drain bound_cpl      bmc    abc bmc3         67       Outside CI, not run to the end: from every state that meets the invariants at the cycle the link goes down, the completion lane is empty within its share of the local bound
bn_ord_drain bound_pn       bmc    abc bmc3         67       Outside CI, not run to the end: the same for the posted and non-posted lane
bn_ord_drain short          bmc    abc bmc3         40       Outside CI, expected to fail: from the same start states, the queues still busy 36 cycles after the link goes down
bn_npt_drain refuse         prove  abc pdr          none     Reads refused at any time against held slots, granted reads taken and dropped at the port in any cycle: each refusal is taken in the cycle it is offered, and the refusal queue never overflows
bn_npt_drain cover          cover  smtbmc bitwuzla  44       Owed completions still held after 24 ready cycles of containment, and a drop report of bn_tx for a busy tag in the cycle of the flush
============ ============== ====== ================ ======== ======================================================================

The bn_npt and bn_npt_drain harnesses drive the take and drop reports of
bn_tx to the tag table under the rules that bn_tx keeps, and no others. A
granted read is held at the port until its first beat is taken, bn_tx drops
it, bn_ord cancels it or its tag leaves use. A held read can be taken in any
cycle outside containment, because a first beat starts only after a cycle of
L0. It can be dropped in any cycle, including the one in which its tag times
out or the link-down flush starts, but it is never taken and dropped in one
cycle. A drop is reported in the next cycle, and only for a read whose tag
stayed live up to the cycle before the drop, because bn_tx drops a read whose
tag left use without a report. Held reads leave in any order, which includes
the queue order of bn_tx. bn_ord reads neither report. They reach it only
through the live bits of the tags, which the bn_ord and bn_ord_drain
harnesses leave free in every cycle, so any granted tag can leave use at any
time, as a timeout, a flush or a cancel makes it. A forwarded read whose tag
left use is withdrawn from bn_ord's output and counted as gone. Two faults,
each applied to a copy of the RTL, show that these checks can fail: a tag
table in which a timeout wins over a cancel in the same cycle fails the age
run of bn_npt at step 25, and a bn_ord that keeps offering a read whose tag
left use fails the contain run of bn_ord at step 29.

The tags proof is strengthened by invariants proved with it: a tag is owned
exactly when its state is not free, the number of free tags equals the fill of
the free list, and each valid slot of the free list holds a free tag, each tag
once. The hold run of bn_ord checks that the read half reaches its TLP
boundary when its outputs are taken.

The bn_ord and bn_ord_drain harnesses tie the link-down counts that a
crossing's completions carry to zero, and hold the register file's answers
off, so every completion keeps a zero count and only containment drops one.
The proofs therefore say nothing about the completion count. It is checked in
simulation only, by the stopdown and stale tests and by row m60 of the mutant
table, and the list of the register file's stamps by the assertions of
bn_ord_chk.

The one-clock proof of bn_ord is strengthened by invariants proved with it,
so it closes by induction of length 1. With one clock and one reset, both
held-reset handshakes take the same steps every time, so the harness pins each
start-up step by its cycle count, along with every count, pointer and
synchronizer stage before traffic starts. Both halves run from the fourteenth
cycle after reset, and the quiet period ends a cycle later. If the handshake
changes, the induction step fails and the schedule must be read again from a
cover trace. Every count, Gray count and synchronizer stage of the three
queues is matched against a wider ghost count, because a count one bit wider
than its queue cannot order two counts. The ghost counts of each queue, from
admission to the released count seen by the write half, must stay in order,
and a count that steps by one at most per cycle must stay within one of the
count it follows. The harness walks the posted header queue from the output
stage to the newest entry, and each entry must carry the next serial number
and the beats admitted for it. Each non-posted and completion entry must
carry its serial number in its slot.

For ordering, the harness keeps beside each non-posted and completion entry
the last posted write it must see gone, as the specification defines it, and
an age. An order word in the crossing must carry a snapshot between that need
and its anchor, or no wait bit where the need is already met, and its anchor
may lag the posted count by no more than its age, which is fixed by the stage
the word has reached. A waiting entry's snapshot lies ahead of the sent count,
and a cleared entry's need is met. For ID-based ordering, the requester entry
of each requester ID is pending exactly when its sequence number lies ahead of
the write half's copy of the sent count, and then at or past the last write
of that requester. For the posted wait, the harness counts the cycles that
the oldest write not yet started needs to reach the output stage while the
output is free and nothing is owed at the ingress: publishing goes one entry a
cycle, the published count is visible to the read half three cycles later,
and each discard entry ahead of the write takes one cycle at the head. The
wait count plus that number must stay within the bound of 8 cycles.

Traffic in the one-clock proof starts once both halves run, and the bounded
runs (two_clock, contain) cover the cycles before that. Two faults, each
applied to a copy of the RTL, make the induction step fail: a tag request for
a forwarded read started without its cleared flag fails the invariant that a
read waiting for its tag is cleared, and a completion's first beat loaded
without its cleared flag fails the invariant that a completion starting at the
output has its need met. At length 1 a fault shows up this way rather than as
a trace from reset. The proof runs with bitwuzla, because with yices it gave
no result within 10 minutes of wall-clock time on a shared machine.

The tags proof, the one-clock proof of bn_ord, the one-clock handshake proofs
and the refusal proof are unbounded. With two clocks, ordering, loss and
duplication are bounded checks at 52 steps, about 26 cycles of each clock. In
one clock none of the data pointers, crossing counts or the posted sequence
number wraps within 36 steps, so none wraps in the two-clock run either. NP
and Cpl order across a wrap of the posted sequence number with two clocks is
checked in CI by simulation only (a_np_after_p, a_cpl_after_p). The bounds of
bn_npt are bounded checks as well. The proofs run with QUIET_CYCLES at 2,
because the default quiet period would put the first TLP beyond every bounded
depth.

At 8 non-posted and 6 completion header slots, legal_cover reaches all three
header queues full at step 28, both data queues full at step 35 and every
header read pointer wrapped at step 41. The one-clock bounded runs of that
size (legal_one to 36 steps, legal_contain to 34) can therefore reach full
queues but no wrap of the non-posted and completion pointers, which the runs
at 2 slots cover.

The one-clock proof has no version at that size, because its invariants are
written for small queues. The ghost serial numbers of the non-posted and
completion lanes are 4 bits wide, the width of the posted count. With 8 slots
the bounds on the links of a lane's chain of counts, from written to
released, add up to more than that range, so the chain no longer rules out a
wrapped count, and the induction step fails at length 1 with 8 slots in both
lanes. legal_one therefore checks the one-clock properties, the posted wait
among them, as a bounded run to depth 36. Run to depth 48, it had cleared 37
steps after about 360 CPU-seconds, the last step alone taking 200. On the
shared machine the CI runs legal_one, legal_contain, legal_hold and
legal_cover passed in 52, 15, 4 and 27 CPU-seconds, and legal_two and
legal_stopped, which run outside CI, in 231 and 104. The 43 runs of ``make
formal`` took 2,215 CPU-seconds in the last CI run, eight at a time on a
machine with nothing else running.

``make formal-deep`` runs the two-clock check and its covers to 150 steps,
outside CI, because each run takes hours of one core. It uses a 512-bit data
bus with 16 posted and 12 completion data beats, the smallest that the
parameter table allows at that width, so the fewest beats wrap the data
pointers. Its covers must reach every queue full, every header and data
pointer wrapped, every crossing count wrapped, the posted sequence number
wrapped and three TLPs of each class gone within that depth. The same covers
in one clock at that size reached all queues full at step 24, every header
write pointer wrapped at step 27, every header read pointer wrapped at step
31 and three TLPs of each class gone at step 41, and an earlier run of the
first three covers alone found both data queues full at step 48. The data
pointer, crossing count and sequence number covers were not reached by step
47, where that run was stopped. A two-clock step is half a clock period, so
150 steps allow about 75 cycles, which is not shown to be enough.
Neither deep run has been run to its end, so with two clocks nothing beyond
the 52 steps of two_clock is checked.

In the handshake runs a reset asserts at any step and is released on its own
clock, no earlier than its third edge, and steps in which neither clock moves
are skipped. The harness catches each reset in the other clock with
bn_catch, as bn_top does, and hands each half the other clock's catch
chain of its own reset. A half may run only if the other half has passed
CLEAR out of reset since that half's last reset and since this half last ran,
as sampled through the state synchronizer. With two clocks, a half that runs
must assert its stop request from its second edge after any reset of the
other half, even one that began and ended between two of its edges, because
the catch shows the reset only then. The one-clock proofs close by induction
of length 26 without added invariants. The stopped-clock proof closes with
PDR, with either clock free to stop for any number of steps. On RTL whose
handshake did not wait for the other clock's catch chain, PDR found
counterexamples of 41, 48 and 56 steps. In the first, the read half's clock
stops through a whole write-half reset. The read half enters RUN at its second
edge after the clock returns, with its stop request high, stops, and in the
next handshake runs on a write-half READY that came before it stopped. In the
56-step one, the write half, out of its reset, took the CLEAR that the stopped
read half had held since before that reset as its answer and cleared its
counts in the cycle in which the read half, just restarted, entered RUN on a
write-half READY from before the reset.

The two-clock checks of the bound are bounded at 48 steps. The clock fairness
lets one edge of the slower clock take up to 8 steps, so at a clock ratio near
3 the slower clock reaches its 17th edge after the start reset only at about
step 170, and a reset in mid-run adds its own handshake. Depth 48 reaches that
edge after the start reset at ratios up to about 1.2. The bound fails only
when the slower clock also reaches 17 edges, and a handshake step taken in the
faster domain lasts less than one cycle of the slower clock, so the handshake
is longest in cycles of the slower clock when the two clocks are equal. That
is an argument and not a proof. The bound after a reset in mid-run with two
clocks, and at larger ratios, is not checked by these runs. PDR ran 5 to 7
minutes of one core on single_two and on two_clock without closing, and
induction of length 40 on single_two had not finished after 13 minutes. A
bounded run of two_clock toward depth 170 needed about 50 seconds for each
step by step 48, so it was stopped there.

two_clock takes 429 s to depth 48, its last three steps 40 to 170 s each, and
single_two 66 s. The wait for the other clock's catch chain ends at once when
the other side's reset overlapped this side's. With the wait kept in that case
too, two_clock failed at step 47, where the start-up handshake took 17 cycles
of each clock with the two clocks nearly equal. The bound with two clocks and
no depth limit is the task duration of ``make formal-deep`` (PDR, the
two_clock harness). It was stopped at its limit of 5,400 CPU-seconds (5,716 s
of wall clock beside other work). PDR proved the six safety properties of the
run within frame 39, and the bound itself was still open at frame 41, so it
has no result.

The bn_catch harness checks the level catch of bn_top alone, with both
clocks free to stop for any number of steps. This side's reset covers its
first three edges, as bn_rst_sync releases it, and the chain and the
synchronizer start at any value, so the properties hold from power-up. An
edge in the step in which the level rises or falls comes before the change,
because the multiclock model samples every flop's input in the step before
its edge and keeps the chain set through an edge in the step of the release.
In silicon a change that close to an edge can fall on either side of it.

With that rule the RTL meets the figures of the specification (Reset of one
side). The seen level rises at the second edge after the level rises, falls
at the fifth edge after it falls and is high for at least three cycles, and
a pulse between two edges is seen for exactly three cycles. The seen level
falls at an edge only if the level was low from the step before the fourth
edge back through the step before the previous edge. A level that rises
again in the step of the fourth edge after its fall therefore still lets the
seen level fall at the fifth, as the cover run shows, and the seen level is
then low for one cycle. Both proofs close with PDR in under a second of CPU
time. A copy of the harness with any one of these edge counts made one edge
tighter fails the reset run, and so does a copy that counts an edge in the
step of a change as coming after it. A copy of bn_catch whose synchronizer
samples the level instead of the chain fails the reset run at step 9, and
its rise check alone at step 11, on a pulse that no edge samples.

Link-down drain bounds
----------------------

Neither drain bound is fully proved. For the local containment bound of
bn_ord the invariants it rests on are proved, and the completion lane's run
checks its share of the bound up to cycle 64 but has not decided cycle 65.
The posted and non-posted lane's run has no verdict, and the delivery bound
of bn_npt is checked in simulation only.

The bn_ord_drain harness runs one clock with the smallest queues the
specification allows at 512 bits (P_HDR_DEPTH 4, P_DATA_BEATS 16, NP_DEPTH 8,
CPL_HDR_DEPTH 6, CPL_DATA_BEATS 12), where the local bound is 62 cycles. The
link goes down once, at any cycle after both halves of the crossing first
run, and stays down, and containment follows it by one register. Posted,
non-posted and completion TLPs still enter for 4 cycles after the link goes
down, with payloads of 0 to 8 beats, and none after that. Under containment
the owed headers and payload beats arrive at once, and bn_tx, bn_npt and the
peer response slots take every item in the cycle it is offered, which the
refuse run proves for bn_npt. Completions may carry relaxed and ID-based
ordering. Reads carry neither, so the ID-based ordering table of bn_ord is
not covered.

The queues run proves by induction of length 1 that a set of invariants
holds in every reachable state. Every count of bn_ord is matched against a
wider ghost count, and the ghost counts are ordered along each queue,
through the crossing and back through the released counts. The harness walks
each header queue to add up real posted writes and payload beats, pins the
start-up handshake by its cycle count, and keeps the ordering snapshot of
every queued read between the sent and the written posted counts. The same
run proves that the empty state (nothing admitted, queued, in flight or
owed, and the busy synchronizer clear) is kept for good once no new TLP may
enter, that rd_queued is low in it, and how the posted and non-posted lane
and the completion lane make up rd_queued and the empty state.

The bound follows from bounded runs that start at the cycle the link goes
down, from any state that meets the invariants, and check that each lane is
empty by its share of the bound. Every reachable state meets the
invariants, so these runs cover every cycle at which the link can go down,
and once both lanes are empty the queues run keeps them empty. No bounded
run from reset can reach the bound at any size where it applies. The runs
belong to ``make formal-deep``, because each takes from minutes to hours of
one core. From every such state, bound_cpl must find the completion lane's
write-half busy bit clear from cycle 59, its read half idle from cycle 62
and the lane empty from cycle 65, and bound_pn the same for the posted and
non-posted lane. The short run starts from the same states and must find
the queues still busy 36 cycles after the link goes down, which shows that
the assumed start states do not contradict each other and include long
drains. The long run starts from reset and must find the queues still busy
36 cycles after the link went down, which shows a drain of at least 37
cycles. Its counterexample lands on step 55 of 58, so a later start-up would
turn it into an error of the run.

Note that an assertion inside a clocked block is checked one solver step
after the cycle whose values it reads, so each bound run needs a depth of
67 to check cycle 65.

The last runs, on the RTL before the non-posted slot release of the
refusal path was added, with each run started alone through
``formal/run.sh`` on a machine loaded to about 26 on 8 cores:

=========== =================================== ========== ==========================================================
Task        Result                              Wall (s)   Note
=========== =================================== ========== ==========================================================
bound_cpl   Stopped after 5,400 s               5,400      No counterexample in frames 0 to 65, so the busy bits are checked up to cycle 64, the empty lane at cycle 65 undecided
bound_pn    Stopped by hand                     4,976      About 28 CPU-minutes, frame 60 (the busy bit at cycle 59) undecided
short       Passed, counterexample as expected  509        The queues still busy at cycle 36
=========== =================================== ========== ==========================================================

With tags leaving use in any cycle, short passes with its counterexample at
frame 37, in 112 CPU-seconds. bound_cpl, run with a limit of 1,500
CPU-seconds, found no counterexample in frames 0 to 65 and was stopped in
frame 66, so the empty lane at cycle 65 is undecided. bound_pn has not been
run with the present harness.


Two other ways to the posted and non-posted lane do not work. Bounded runs
in stages, with the write half quiet by cycle 24 and the read half empty by
cycle 50, fail in the middle stage from start states in which every write
and read is still queued at cycle 24. No trace reaches such a state, but the
stages do not rule it out. A measure of the work left in the lane that falls
in every cycle of containment is not written, because the publish, crossing
and release steps overlap in time, and a sum of the work of every step
exceeds the bound.

The form of the bound is expected to carry over from the smallest size to
the default size. The default size at 512 bits adds 4 posted header slots,
2 completion header slots and 4 completion data beats, and 10 cycles to the
bound (72). The posted data beats and NP_DEPTH stay the same. Under
containment a completion header or data beat leaves its queue in one cycle,
and so does a posted header, except that a forwarded write waits up to 2
more cycles for an internal write ahead of it to be reported sent. The
publish, synchronizer, fetch and release latencies that the constant covers
do not depend on the depths, so the deeper queues add drain time of the
same order as the terms they add to the bound. Every top-level build checks
the bound in simulation with a_drain_bound of bn_ord.

Below the smallest legal queues the bound does not hold. With 2 header slots
in every queue and 8 data beats in P and Cpl, where the formula gives 38
cycles, a bounded check finds the queues still busy 38 cycles after the link
went down. The minimum depths of the parameter table are therefore part of
the bound.

The bn_npt_drain harness has 4 tags, a 128-byte buffer (8 beats at 128 bits)
and NP_DEPTH 8. The link goes down once, and no completion arrives after it.
Completions carry one beat. Under containment every read that bn_ord offers
is refused, at most NP_DEPTH in all and with any gaps between them. The
delivery count is the number of cycles in which bn_npt's output is ready and
bn_npt still holds an owed completion, with its bound of 52 at this size.
In the refuse run, reads are refused at any time, as with bus mastering off,
and the harness holds a non-posted slot for each refusal until bn_npt reports
it sent on, as bn_ord does. The run proves that every refused read is taken
in the cycle it is offered and that the refusal queue never overflows, so
local containment never waits on the requester side. The cover run reaches
24 counted cycles. The delivery bound itself is checked in simulation only,
by a_delivery_bound
of bn_npt and the down_drain test, which also times bn_ord's completion
queue and the transmit port toward the requester. The method used for
bn_ord does not carry over, because counted cycles may be separated by any
number of cycles without ready, so no bounded run from the start of
containment covers the bound. It needs a measure of the owed work that
falls in every counted cycle, which has not been written.

The same properties are written as concurrent SVA in ``dv/chk`` for
simulation, including the free-list invariants, the handshake bound and
both drain bounds (a_drain_bound of bn_ord, a_delivery_bound of bn_npt). The
bn_ord checker compares the header of every posted, non-posted and completion
TLP that leaves its queue with the one written (a_p_in_order, a_np_in_order,
a_cpl_in_order), so a lost or duplicated TLP fails at the next departure. A
completion leaves its queue when its first beat moves to the output stage or
when it is skipped under containment, and a_cpl_after_p checks its wait at
that point, because a later completion can be skipped while an earlier one
still waits in the output stage.

a_p_never_waits allows the oldest posted write of the read half 3 cycles to
move once it is visible with credits and a free output. A write that the read
half is to drop (a clear bus master enable) needs neither, and counts as
waiting only once every earlier posted write has been sent or dropped by the
transmit unit, because the order rules count a drop as sent. In
egress_bme_long_ready such a write waits up to 5 cycles behind the beats that
the transmit unit drops one a cycle. The formal runs that check the posted
wait hold the bus master enable set, so this case is checked in simulation
only.

Murphi models
=============

``make model`` runs the two models of ``model/`` with rumur. It is not part of
CI, and it fails when a clean run finds an error or runs past 300 seconds.

.. list-table::
   :header-rows: 1
   :widths: 14 28 30 28

   * - Model
     - Size
     - Checks
     - Leaves out
   * - bn_msgs
     - One direction of reads, 2 requester IDs and 2 host tags at x, 2
       queue entries each way, 2 bridge tags, 2 TLPs and one header credit
       each way on y's link, each link down once per round
     - Unexpected completions at the tag table and at the requester,
       byte counts, read data against earlier writes, non-RO completions
       against posted TLPs, tag ownership, credits, and that every round
       drains
     - Reads in the other direction, internal operations, buffer lines
       (a tag stands for its space), crossing timing. Quarantine is assumed
       to end only when nothing for the tag is left on the link
   * - bn_ord_sel
     - Cycle by cycle, 2 posted TLPs with 3-bit sequence numbers, up to 2
       posted TLPs held in the transmit unit, a sent count seen up to 2
       sends late, one waiting entry, 2 requester IDs and 2 table entries
     - Posted order, every waiting-entry rule of the
       specification's Ordering section (plain, RO, IDO, table
       writes at any cycle), that an uncleared entry always waits for an
       unsent posted TLP, and that every queue can drain
     - Two entries becoming visible in one cycle, containment and bus
       master enable drops, internal read slots, credit arithmetic, payload
       beats

Each fix of the selection model is then turned off once (the arrival
compare that counts a posted TLP sent in the same cycle, the miss barrier
moved by a missing posted TLP, clearing from the sent count, and clearing by
equality, named ARRIVAL_BYPASS, MISS_P_BARRIER, PEND_ON_SENT and PEND_EQUAL),
and that run must find its counterexample.

At these sizes bn_msgs finishes without error in 159,096 states and
bn_ord_sel in 351,060 states, about two minutes on eight threads
(``make model``).

Coverage
========

Every top-level build and every bn_npt unit build carries Verilator's line,
branch and user coverage and the cover points below, so ``make coverage``
reads the data files that ``test-top`` and ``test-npt`` leave and runs only
what is missing or out of date. ``dv/coverage/report.sh`` merges them with
``verilator_coverage`` and takes the line, branch and user totals from its
summary. It then annotates the cover points alone (``--filter-type user``) and
reads the mark on each cover point's line of ``bn_cov.sv``. Verilator keeps a
separate point for each parameter set of a module and for each testbench, so
bn_npt, for example, is counted once under its unit testbench and once per
top-level build. The target fails when a data file is missing, the summary
cannot be read, the line or branch total is under 90%, a cover point of the
table below was hit in no build, an exclusion has no reason, a line range no
longer starts with its match text, or a file pattern matches nothing.

Exclusions
----------

Exclusions are ``coverage_off`` entries of ``dv/coverage/bn_cov.vlt``, each
with its reason in the comment above it. A line range also carries the text
expected on its first line, and the target fails when that text is no longer
there, so an exclusion never drifts onto other code.

=========================== ==================================================================
Excluded                    Reason
=========================== ==================================================================
dv/tb, dv/tests, dv/unit    Testbench code, not design
dv/chk, rtl/\*_chk.sv       Assertion checkers, whose cover statements stay counted
dv/coverage                 Cover checkers, whose cover points stay counted
verilated_std.sv            Verilator's own mailbox and semaphore package
bn_credit.sv (2 ranges)     Arms of hdr_left and data_left that are return statements, never counted by Verilator 5.052
bn_regs_err.sv              Arms of counter_of that are return statements, never counted by Verilator 5.052
bn_ord_hold.sv              Default arm of a case that names all four two-bit hold states
bn_npt_tags.sv              Default arm of the tag state case, whose state only takes named values
=========================== ==================================================================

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
-------

The last ``make coverage`` run, in CI on an 8-core machine, read the data of
every top-level and unit run. Every cover point of the table was hit, and both
totals are above 90%, so the target passed.

========== ======================= ======
Figure     Measured                Target
========== ======================= ======
Lines      95.6% (1,820 of 1,903)  90%
Branches   95.0% (3,578 of 3,766)  90%
User       83.9% (78 of 93)        every cover point of the table hit
========== ======================= ======

The 15 unhit user points are copies of points in builds whose tests never
reach them, such as c_cbuf_full in builds that never fill the completion
buffer. Each point is hit in another build, which is what the cover point
check counts.

Synthesis checks
================

``make synth`` first checks the constraints of the synthesized netlist: every
input must have a delay, no endpoint may be unconstrained, and every path
between ``clk_a`` and ``clk_b`` must end at a crossing register under its
maximum delay. It then times hold at the slow and the fast corner with ideal
clocks, counts the misses at output ports, macro pins and register pins apart,
and fails on any register pin. Hold on the top
includes the port to port paths of every unit, which the unit layouts leave
to the top. The output ports and macro pins are driven by registers with
little more than their clock-to-output delay, so OpenROAD's ``repair_timing``
pads every endpoint under the layout's 10 ps hold margin with buffers
(``syn/synth_hold.tcl``). The padded netlist is timed for setup and hold at
both corners, and a negative slack fails the run.

The posted and completion data arrays of bn_ord are ``fakeregfile_64x64``
macros under synthesis, one per 64-bit lane. Their write pins are timed to
the write clock and ``rdata_out`` from the read clock, and the macro's Liberty
has no arc between the two clocks, so the array crossing is not a path in
the netlist. Only the header and order arrays, which stay in flops, still
end a crossing at a read register.

===================== ============================ ============================
Figure                Full size (``make synth``)   Reduced top (``GL_TOP_PARAMS``)
===================== ============================ ============================
Cells                 405,829                      195,273
Hold buffers          8,962                        4,345
Flops                 63,788                       33,684
SRAM macros           24                           32
Register file macros  32                           8
Setup, slow corner    +506.0 ps                    +494.3 ps
Setup, fast corner    +808.2 ps                    +826.9 ps
Hold, slow corner     +47.2 ps                     +47.2 ps
Hold, fast corner     +10.8 ps                     +10.5 ps
Crossing endpoints    483 each way, all excepted   481 each way, all excepted
===================== ============================ ============================

The reduced top was run with ``make synth 'TOP_PARAMS=$(GL_TOP_PARAMS)'``.
Before the hold buffers, both runs missed hold at top-level outputs driven
from registers against the controllers' 5% output hold budget (full size:
1,316 outputs at the slow corner, worst -8.4 ps, and 1,595 at the fast
corner, worst -71.1 ps) and at macro inputs driven from registers (3,744
macro pins at the fast corner, worst -21.6 ps), and no register pin missed
it. Both runs also list six endpoints that only the reset tree reaches (the
last two stages of each reset synchronizer and one ready flop of each bn_npt
ingress), which are left untimed before placement on purpose.

Gate-level runs
===============

The gate-level checks run outside CI on the synthesized netlist of the reduced
top, whose sizes are set by GL_TOP_PARAMS in ``syn/syn.mk``. Point SYN_WORK at
a ``make synth`` run of those sizes, or run ``make synth
'TOP_PARAMS=$(GL_TOP_PARAMS)'`` in the same build folder first. The Yosys step of
that synthesis took 497 CPU-seconds and 0.73 GB, and that of the full-size one
1,079 CPU-seconds and 1.4 GB.

``make gl-xcheck`` builds the netlist in Icarus with the platform's cell
models and the fakeram7 and fakeregfile models from ``dv/gl``. Both resets are
held for 16 cycles from an unknown state and then released, and the 12 control
outputs of each side are sampled before every rising edge for 400 cycles. The
check passes when no sample is unknown. The build and run take about 3
minutes and 3 GB.

``make gl-test`` writes plain cell models from the Liberty functions and
flattens the netlist onto them with Yosys. The clock gates and memory macros
stay as instances. The netlist takes the testbench's sizes, queue depths
included, as parameters at the values it was synthesized with. It then runs
GL_RUN in Verilator against the same reference model as the RTL runs. The
default run is the posted test, whose transmit channels are ready in 70% of
cycles, the reads test, whose channels are ready in 80% of cycles and whose
completions are split at 64 bytes, and tx_stall, whose posted and completion
channels are ready in 25% of cycles. A counter bound into each side of
the testbench counts the cycles in which a started posted or completion TLP
waits for ready, and the run fails unless both counts are above zero. The
gate-level build takes about 25 minutes and 4 GB, most of it in flattening and
Verilator.

``make gl-rtl`` runs the same tests on the RTL at the netlist's sizes. The
testbench passes no completion buffer size to bn_top, so ``dv/gl`` sets it
for this build alone. Both runs print every cycle in which a side presents a
transmit valid, with the valids, readies and end flag, and ``make
gl-compare`` fails unless the two lists are equal.

===================== ============================== ==============================
Figure                ``make gl-test`` (netlist)     ``make gl-rtl`` (RTL)
===================== ============================== ==============================
posted                passed, 216 TLPs matched       passed, 216 TLPs matched
reads                 passed, 588 TLPs matched       passed, 588 TLPs matched
tx_stall              passed, 144 TLPs matched       passed, 144 TLPs matched
Scoreboard errors     0                              0
Check failures        0                              0
Protocol violations   0                              0
Posted stalls         5,345 cycles                   5,345 cycles
Completion stalls     4,444 cycles                   4,444 cycles
===================== ============================== ==============================

``make gl-compare`` found the 19,058 cycles with a transmit valid equal in the
two runs. An RTL run left at the default 32 KB buffer differed from the
netlist in the reads test, where it forwarded a read about 185 cycles earlier
than the 8 KB netlist, which waited for buffer space.

``make gl-xcheck`` passed on the same netlist with 0 unknown samples in 400
cycles. Neither check has been run on a routed netlist or on the full-size
netlist.

A register array that is reset in a loop can be mapped by synthesis to a
memory whose reset is one of its write ports. Each flop then takes its reset
only under its write enable, and the gates built from that can keep an unknown
value through reset in a four-state simulator, although they give 0 in
silicon. The tag ages of bn_npt_tags are therefore a packed register of their
own, with the reset ahead of the counter, because as an array the next state
of some age bits reduces to ``age & ~age`` under reset and fails the X check.
The other arrays of this kind (the other tag fields, the drain queues of
bn_npt and queues of bn_ord, 1,902 flops in an earlier reduced netlist) pass
the check, but a later netlist can bring the same failure back on one of them,
so run the X check after every change that reaches synthesis.

Mutants
=======

``dv/mutants/mutants.tsv`` holds 30 one-line faults drawn by
``dv/mutants/draw.sh`` across the units in proportion to their size, half of
them on control lines, and 21 written by hand, five for single
assertions of the transmit unit, five for the owed-read status, six for the
busy status toward a side, two for the down count of non-posted entries, one
for the posted drop flag of the transmit unit and two for the down count of
completions (see below).
They are deliberate test bugs. ``dv/mutants/run.sh``
applies each to its own copy of the tree under ``build/`` and runs the run
named in its row (build and run, optionally with a subset of its tests), one
test at a time, and stops at the first failed check, assertion or testbench
time limit. A row whose text has moved is applied at the nearest line with the
same text within 30 lines. A mutant counts as killed when its test fails or
the testbench's watchdog fires, never when the build fails or the wall-clock
limit is reached. A bn_npt unit run is line buffered, so its first error ends
it. The unmutated tree runs the same tests first, unless ``make test`` has
already passed the same catching runs on the same sources and its results are
up to date. Top-level mutant builds compile their C++ at -O0 without coverage
and without Verilator's data-flow optimization, which numbers its temporaries
across the whole design, so that a changed line would rename them in the model
header and every file would be compiled again. Each generated file of the root
module is compiled alone. The class files outside it (testbench classes,
interfaces and the std package) are compiled as one unit per optimization
level, because each of them alone costs at least 0.7 CPU-seconds, and the
rows leave them as they were. Before the rows, the
unmutated tree of every top-level build that a row needs is compiled with the
same settings, also where ``make test`` stands in for its runs, so that ccache
holds its objects. The bn_npt unit builds of the mutants use the flags of
``make test`` and share its ccache, so they compile only what the mutant
changes. A top-level mutant then compiles only the C++ files that its line
changes.
Every row prints its wall and CPU time. A row stopped by the wall-clock limit
(MUTANT_LIMIT, one hour) has no verdict, fails the target and cannot be
waived. ``dv/mutants/waivers.tsv`` holds at most two waivers, each with its
reason.

Rows leave the table only when their line is gone or they do not build, and
each stays in it as a comment line, so ``draw.sh`` never draws its line again.
``draw.sh 1 <unit> <kind>`` draws a replacement from the same unit and kind,
numbered after the highest id.

===== ==================== ========= =============================================================
Row   File                 Replaced  Why it left
===== ==================== ========= =============================================================
m08   bn_ord_rd_np.sv      m31       A later fix rewrote its line
m29   bn_regs.sv           m32       Does not build, see below
m11   bn_ord_rd_out.sv     m33       Its reset was removed, see below
m12   bn_ord_wr_cpl.sv     m34       Its reset was removed, see below
m24   bn_tx_arb.sv         m40       The pending credit count it sat on was removed
m03   bn_rx.sv             m41       Its reset was removed, see below
m15   bn_credit.sv         m42       Its logic was removed, see below
m25   bn_tx.sv             m43       Its logic was removed, see below
m41   bn_rx.sv             m44       Its reset was removed, see below
m44   bn_rx.sv             m45       Its reset was removed, see below
===== ==================== ========= =============================================================

m29 runs the requester-ID generate loop of ``bn_regs.sv`` one pass further,
which drives entry MAX_RIDS of a packed array that has MAX_RIDS entries. slang
rejects that as an out-of-range index, so ``make lint``, ``make elab`` and
synthesis fail on it, and Verilator -Wall reports the array as driven twice.
Only the test build, which does not stop on warnings, accepts it and keeps one
of the two drivers.

m11 and m12 changed the reset value of a register that is read only while a
valid set together with it is high. The beat fields of ``bn_ord_rd_out``
(header, metadata, start, end and dword count, read only with out_valid) and
the publish fields of ``bn_ord_wr_cpl`` (order entry address, requester-ID
match, RO and IDO, read only with pub_q) were therefore taken out of reset,
which removes the reset gating of about 250 flops in each of the four read-half
output stages and 37 in each completion write half. They feed only storage
that is written under their valid, so the gate-level X check's sampled outputs
are unaffected. eqy compared each changed module with its previous version
through a shell that shows the qualified fields only while their valid is
high. The previous version starts from an unknown state, so its outputs count
only once a reset or a load has made them known. Both runs proved the two
versions equal. In the same setups, three wrong versions of the output stage
(end of TLP loaded from the start flag, start flag changed, out_valid not
reset) and two of the write half (IDO loaded from the RO bit, the stop of the
write half no longer clearing its state) failed. The runs are not kept,
because their reference is the RTL before the change.

``dv/mutants/waivers.tsv`` holds m20 and m21, both in ``bn_npt_tags.sv``,
where the mutated loop gets a pass that touches nothing. A waived row is not
simulated by ``make mutants`` and so not in CI. Its line is still looked up,
and the summary counts it as waived. Its equivalence is proved by
``make mutants-eqy`` instead, and ``dv/mutants/run.sh m20`` still simulates
it alone. ``make mutants-eqy`` (``dv/mutants/eqy/eqy.mk``, outside CI)
applies each waived row to a copy of its file and has eqy compare the copy
with the original through
``dv/mutants/eqy/bn_npt_tags.eqy``, at NUM_TAGS 8 and through a shell module
with flat ports. A killed row of the same file (m16) runs the same way as a
control and must come out different, so a setup that cannot tell two designs
apart fails the target.

=================== ===================================== ==========================================================
Target              Rows                                  Last result
=================== ===================================== ==========================================================
make mutants        All 39 rows before m50 was added,     The unmutated runs passed. 37 killed, 0 survived, m20 and
                    one at a time from an empty ccache    m21 waived, 1,330 CPU-seconds with the unmutated runs
                    and without ``make test`` results     simulated and the bn_npt unit builds compiled
dv/mutants/run.sh   m35 to m39, each alone, on the        The unmutated runs passed. 5 killed, 16 to 27 CPU-seconds a
                    present RTL                           row as printed in three runs, plus 0.7 to 1.8 of simulation
                                                          to the first failure, which the printed figure leaves out
dv/mutants/run.sh   m46 to m49, each alone, on the        The unmutated runs passed. 4 killed, 14 to 30 CPU-seconds a
                    present RTL                           row as printed in three runs, except m48 with 67 to 81
dv/mutants/run.sh   m50 alone, on the present RTL         The unmutated run passed. Killed, 97 CPU-seconds
dv/mutants/run.sh   m51 to m56, each alone, on the        The unmutated runs passed. 6 killed, 18 to 29 CPU-seconds a
                    present RTL                           row as printed, 121 for m56 from an empty ccache, plus up to
                                                          64 of simulation to the first failure for m55
dv/mutants/run.sh   m57 and m58, each alone, on the        2 killed, 174 and 123 CPU-seconds as printed
                    present RTL
dv/mutants/run.sh   m59 alone, on the present RTL         Killed, 153 CPU-seconds as printed, 23 in the last CI run
                                                          with the unmutated builds in ccache
dv/mutants/run.sh   m60 and m61, each alone, on the       2 killed, 79 and 80 CPU-seconds as printed, 33 and 110
                    present RTL                           in the last CI run
make mutants-eqy    m20, m21 and the control m16          Passed on the present RTL: m20 and m21 equivalent, m16
                                                          different
=================== ===================================== ==========================================================

m03, m15 and m25 left the table with the logic they sat on. The non-posted
data credit count of ``bn_credit`` (m15) could not move, because every
non-posted request the bridge sends is a read without data. The completion
drop flag that ``bn_tx`` set on a link down with no completion beat held (m25)
could not be reached, because the completion holding buffer keeps each beat
until the port takes it, and the assertion ``a_cpl_open_held`` now checks that
state in every top-level run. The completion forward flag of ``bn_rx`` (m03) is
read only with the landed valid, and the first beat that lands after reset
writes it in the same cycle as it raises that valid, so its reset value can
never be seen and the flag joined the unreset first-beat fields. m41 and m44
changed the reset values of two more landed fields of ``bn_rx`` (the write
flag and the end flag of the write stream), which are read only with the
landed valid as well and were equivalent, so every landed field except the
valid is now out of reset.

The drawn replacements are named by a run that kills them: m40 (the shown
count of a first beat never advances) by cpl_withdrawn_l1, m42 (completion
data credits counted down) by random_edge, and m43 (a first beat withdrawn
after one cycle) by tx_beats. small/sweep and default/credits, the runs that
draw.sh names for their units, passed with them.

Rows m35 to m39 were written to break the rule that one assertion of the
transmit unit guards, so that the assertion is shown to fire on a faulty
design. Each names a short run of the default build, and egress_bme_short,
requester_down_ready and cpl_withdrawn_l1 were added for them, because the
other tests reach the faulty state late (egress_bme_held) or never. In every
row the assertion fires in the first cycle in which the fault shows, and no
other check fails earlier.

===== ================= ============================================== ==================== ================================================================
Row   Line              Fault                                          Run                  First failure
===== ================= ============================================== ==================== ================================================================
m35   bn_top.sv 928     Side A's held-at-port busy bit tied low        cpl_withdrawn_l1     a_held_wake, 2 cycles after the link enters L1
m36   bn_tx.sv 417      The write cancel applies to internal writes    egress_bme_short     a_p_master, with a scoreboard error in the same cycle
m37   bn_tx.sv 420      The read cancel ignores the bus master enable  egress_bme_short     a_np_master, with a scoreboard error in the same cycle
m38   bn_tx_hold.sv 185 A read's dead mark is not set once it is held  timeout_at_port      a_np_tag_live, with a_sent_in_use of bn_npt in the same cycle
m39   bn_tx_hold.sv 184 A read's kill mark is not set once it is held  requester_down_ready a_np_requester_up, with a scoreboard error in the same cycle
===== ================= ============================================== ==================== ================================================================

a_held_wake, a_p_master, a_np_master, a_np_tag_live and a_np_requester_up
have thus been shown to fire. The take report of ``bn_tx_hold_chk``
(a_np_sent and a_np_sent_tag) has no row.

Note that cpl_held_l1 does not catch m35 with a_held_wake. A completion on
show at the port still requests the egress clock in the first cycle of L1,
because the arbiter sees the link state one cycle late, and that request
raises wake. a_held_no_permit fires instead, once the idle count has run out
in L1. Only a TLP held off the port, as in cpl_withdrawn_l1, relies on the
held-at-port bit for its wake.

Rows m51 to m56 were written for the busy status toward a side, which counts
a request from y's hosts only once its route toward x is decided (``bn_ord``)
and a completion at y only while its tag is in use (``bn_npt``).

===== ===================== ================================================= ======================
Row   Line                  Fault                                             Run and test
===== ===================== ================================================= ======================
m51   bn_ord_wr.sv 190      Every posted header slot marked forwarded         own/own_regs_idle
m52   bn_ord_wr.sv 316      The non-posted part counts reads before their     own/own_regs_idle
                            route is decided
m53   bn_ord_wr.sv 316      The posted part counts the header reservation     own/own_regs_idle
m54   bn_ord_wr.sv 206      The forwarded publish reads the next slot's mark  own/own_regs_idle
m55   bn_ord.sv 473         The forwarded-published count is never cleared    random_edge
m56   bn_npt_ingress.sv 382 Completions that meet no tag hold the owed status stay/stay_cpl
===== ===================== ================================================= ======================

The read half's forwarded-published term has no row. With it left out
(``busy`` of ``bn_ord_rd_p`` as ``!idle`` alone) every top-level test run
against it passed, because the write half's term covers a forwarded write
from its header take until its sent count has crossed back. A probe that
flagged any cycle in which the read half's term was the only busy term fired
once in nine runs, in reset_held_writes, as a reset of the write side reached
the read half while writes waited there for credits. The ``busy`` proof checks
the term (see Formal proofs).

Rows m57 and m58 were written for the down count that every non-posted entry
of ``bn_ord`` carries (see Orphaned read tests).

===== ================= ================================================= =============================
Row   Line              Fault                                             Run and test
===== ================= ================================================= =============================
m57   bn_ord_wr.sv 172  A read admitted before a down whose header is     down_orphan/down_peer_stopped
                        still in the receive or translation stages takes
                        the new count
m58   bn_ord.sv 434     The down count crosses in binary instead of Gray  orphan/orphan_read
                        code
===== ================= ================================================= =============================

Row m59 was written for a fault that passed every test: the transmit unit
leaves its posted drop flag unchanged when it drops a beat, so the rest of a
multi-beat write whose first beat it dropped is dropped only while the link
is down. egress_bme_short and egress_bme_held send one-beat writes, and every
down that the controller may make outlasts the beats of a cut write, so no
test reached it. egress_bme_long and down_cut_posted were added for it. On
the faulty copy the rest of the write stays at the head of the posted holding
buffer, so no later write leaves that side's port and the drop is never
counted, and both tests fail on those checks at the ports. With
down_cut_posted named in place of its run, the row is killed in the round of
a 4-cycle down of side A after beat 1 (141 CPU-seconds as printed).

===== ================= ================================================= =============================
Row   Line              Fault                                             Run and test
===== ================= ================================================= =============================
m59   bn_tx.sv 485      A dropped beat leaves the posted drop flag        egress_bme_long
                        unchanged
===== ================= ================================================= =============================

Row m60 takes the link-down count out of the completion read half, which
then drops only the completions toward a contained link. stopdown_owed is
its catching test, because the UR owed by y's flush that y hands on in the
first edges after its clock returns then reaches x. Row m61 stamps the
register file's answers with the count at their first beat instead of at
their read, so an answer that waits in its slot through the stop reaches x,
and stale_peer_read fails.

===== ================= ================================================= =============================
Row   Line              Fault                                             Run and test
===== ================= ================================================= =============================
m60   bn_ord_rd_cpl.sv  A completion with an earlier link-down count is   stopdown/stopdown_owed
      84                not dropped
m61   bn_ord_wr_cpl.sv  A register answer takes the count at its first    stale/stale_peer_read
      148               beat
===== ================= ================================================= =============================

Rows m46 to m50 were written for the status that keeps a side busy while a
read of its hosts is owed (``bn_owed`` and its inputs from ``bn_ord`` and
``bn_top``). Each names the first test of the default build's owed run that
kills it.

===== ================= ================================================= ====================== ================================================================
Row   Line              Fault                                             Run and test           First failure
===== ================= ================================================= ====================== ================================================================
m46   bn_owed.sv 84     The requester side's slot term is left out        owed/owed_hyst0        Side A's permit high from 8 cycles after the take of a BAR2 read
m47   bn_top.sv 897     Side A's internal-read count takes forwarded      owed/owed_peer_read    a_int_no_underflow as the peer read is handed to B's register
                        reads instead of internal ones                                           file
m48   bn_top.sv 927     Side A's owed-read bit tied low                   owed/owed_peer_read    Side A's permit high while the peer read waits behind the write
m49   bn_ord_wr.sv 320  The slot term tied low in the write half          owed/owed_hyst0        As m46
m50   bn_owed.sv 59     The internal-read count left out of the serving   owed/owed_peer_writes  Side A's permit high while the peer read waits in B's transmit
                        side's status                                                            unit behind the peer writes
===== ================= ================================================= ====================== ================================================================

m46 and m49 are the same fault, taken out at either end of the signal.
owed_peer_read and owed_bar2_read pass with them, because an L1_HYST of 8
outlasts the few cycles before the serving side's status reaches the
requester side. Only owed_hyst0 runs with L1_HYST 0. m47 is caught by the
checker of ``bn_owed``, because the uncounted peer read would take the count
below zero when it is handed on.

Two terms of the serving side have no row, because no test fails without
them. Each was left out of ``work_y`` and run against owed_peer_read and
owed_hyst0, the owed_skew, owed_fast_a and owed_fast_b runs of the default and
small builds, the narrow build's owed run, l1_reads and cpl_held_l1.

- The read-half term (np_queued, also tried in owed_peer_read as rd_np_owed
  of ``bn_ord`` tied low). The slot term covers a read until the read half has passed it on,
  and after that the read waits only in the output stage, which the
  transmit unit takes at once unless its non-posted buffer is full of reads
  that the other terms count. The hand-off between the two terms is inside
  the hold of ``bn_owed``. In the default build's owed run the owed status
  never changed without it.
- The register file's answer (int_answer). An answer waits only while the
  write half toward the requester side is busy, and the queued-toward bit of
  that side covers the write half. In the default build's owed run side A's
  owed status fell one cycle early 7 times, each with that bit high.

The internal-read count has its row, m50, caught by owed_peer_writes. The
transmit unit hands a posted internal operation to the register file ahead of
a read, so peer writes that arrive just behind a peer read keep the read in
its buffer after its slot has returned, and only the count covers it there.

A row that removes the last use of a signal from an expression changes the
members of the generated model header, so every C++ file is compiled again
and the row takes about 130 CPU-seconds instead of about 25. Every row of
m35 to m39 leaves each signal with a use, and each builds in 15 to 27
CPU-seconds, 8 to 15 of them in verilation. m48 removes the last use of side
A's owed-read bit, so ``u_owed_a`` leaves the model and the row takes 70 to
80 CPU-seconds. m47 inverts the route comparison rather than tying the count
input low, which keeps every signal in use and costs about 20 CPU-seconds
instead of 70.

m05 and m30 keep the completion of a peer register read from leaving the
bridge. Their catching run is cpl_held_l1, whose first round holds such a
completion at side A's port, and its L1 permit check fails 3 us into the run.
regs caught them only at its end (227 us), when its scoreboard found the
completions missing, which cost about 60 CPU-seconds of simulation per row.

CI runs the whole table through ``make ci-mutants`` (CI_MUTANTS in
``dv/mutants/mutants.mk``), so a surviving row fails CI. ``CI_MUTANTS=mutants-npt``
runs the bn_npt rows alone.

Continuous integration
======================

``.ci/run`` runs two lanes side by side. The simulation lane runs lint and
test, then coverage, then the whole mutant table, and the proof lane runs elab
and then formal. The simulation lane runs five nice levels below the niceness
that CI starts with, so that the formal runs keep their pace. Each lane stops
at its first failed step, and the run fails if either lane does. Every
top-level build prints its wall and CPU time and the CPU time of its
verilation, every simulation, formal run and mutant row prints its own, and
``.ci/run`` sums wall and CPU time per step and per lane and prints the load
average at the end.

The steps share work where a check allows it:

- Every top-level and bn_npt unit build carries coverage, so ``make coverage``
  reads the data files of the ``make test`` runs and builds nothing.
- The bn_npt unit builds of the mutants use the flags of ``make test`` and its
  ccache, so the unmutated unit builds cost only their verilation.
- The top-level mutant builds compile each C++ file of the root module alone
  and leave out the data-flow optimization, so a mutant compiles only the files
  that its line changes.
- Each mutant builds only the build of its catching run and stops at its first
  failed check.
- The formal runs that take longest start first. Each run is stopped after
  FORMAL_TIMEOUT (1,800) CPU-seconds or four times that in wall clock, so a
  loaded machine slows a run long before it stops it.

Every check of the steps is kept: the same tests, assertions, proofs with
their depths and unbounded modes, coverage figures and mutant rows.

The last complete measurement, ``.ci/run`` in a clean clone of the present
tree with an empty HOME on eight cores with nothing else running, passed in
1,059 s and 7,177 CPU-seconds. By that figure it needs close to an hour on two cores of its
own. It has not been run on two cores. The present tree passed again in 1,615 s and
7,396 CPU-seconds on eight cores beside a layout run.

=========== ======== ======= ======================================================================
Step        Wall (s) CPU (s) Result
=========== ======== ======= ======================================================================
lint, test  691      3,017   369, 78 and 278 passed, 0 failed, 4 known issues
coverage    2        2       Lines 1,843 of 1,915, branches 3,640 of 3,794, every cover point hit
mutants     366      1,928   49 killed, 0 survived, 2 waived
elab        14       14      Passed
formal      505      2,215   43 passed, 0 failed
whole run   1,059    7,177   Passed
=========== ======== ======= ======================================================================

The largest shares left are the seven top-level builds, the formal step and the
top-level simulations.
