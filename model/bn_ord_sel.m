-- bn_ord egress selection pipeline

-- One rule firing is one clock cycle of both halves. The NP/Cpl crossing and
-- the sent-count synchronizer advance by a free choice every cycle, which
-- covers any ratio of the two clocks. The NP and Cpl queues use the same
-- cleared-flag logic and never wait on each other, so one waiting queue
-- stands for either. Its entries are plain (NP or Cpl), IDO (NP or Cpl) or
-- RO (Cpl only).

const
  P_CAP: 2;                      -- P queue capacity in TLPs
  SEQ_N: 8;                      -- 2 ** (log2(P_CAP) + 2)
  SEQ_HALF: 4;
  W_CAP: 1;                      -- waiting queue, NP or Cpl
  TX_P_CAP: 2;                   -- P read from the queue, not yet sent by bn_tx
  SENT_LAG: 2;                   -- P sent, not yet seen by the write half
  UNSENT_MAX: 4;                 -- P_CAP + TX_P_CAP
  NUM_RIDS: 2;                   -- requester-ID table entries
  NUM_IDS: 2;                    -- requester IDs on the wire
  NUM_OPS: 13;

  -- Fixes, 1 enables each. Setting one to 0 reproduces its counterexample.
  ARRIVAL_BYPASS: 1;             -- arrival compare includes this cycle's p_sent
  MISS_P_BARRIER: 1;             -- a P that misses the table moves the barrier
  PEND_EQUAL: 1;                 -- pending cleared by equality with a stepping count
  PEND_ON_SENT: 1;               -- the write half counts P sent, not P read

type
  seq_t: 0..SEQ_N-1;
  id_t: 0..NUM_IDS-1;
  idx_t: 0..NUM_RIDS-1;
  unsent_t: 0..UNSENT_MAX;
  op_t: 0..NUM_OPS-1;
  attr_t: enum { PLAIN, RO, IDO };

  p_entry_t: record
    seq: seq_t;
    id: id_t;
  end;

  w_entry_t: record
    snap: seq_t;                 -- undefined once cleared
    clr: boolean;
    attr: attr_t;
    id: id_t;
    ahead: unsent_t;             -- ghost, earlier P still unsent
    since: 0..1;                 -- ghost, later P sent before arrival
  end;

  tab_t: record
    valid: boolean;
    id: id_t;                    -- undefined when not valid
  end;

var
  -- write half
  wr_seq: seq_t;                 -- sequence number of the last P written
  tab: array [idx_t] of tab_t;
  pend: array [idx_t] of boolean;
  last: array [idx_t] of seq_t;  -- undefined when not pending
  miss_pend: boolean;
  miss_last: seq_t;              -- undefined when not pending
  rel: seq_t;                    -- count seen by the write half

  -- queues, index 0 is the head, visible entries first
  pq: array [0..P_CAP-1] of p_entry_t;
  p_cnt: 0..P_CAP;
  wq: array [0..W_CAP-1] of w_entry_t;
  w_cnt: 0..W_CAP;
  w_vis: 0..W_CAP;

  -- read half and bn_tx
  sent: seq_t;                   -- rotated to zero after every cycle
  sel: seq_t;                    -- last P read from the queue
  tx_p: 0..TX_P_CAP;
  txq: array [0..TX_P_CAP-1] of id_t;  -- IDs of the P held by bn_tx, oldest first

-- Modular order, true when a is at or after b
function passed(a: seq_t; b: seq_t): boolean;
begin
  return ((a + SEQ_N - b) % SEQ_N) < SEQ_HALF;
end;

function lookup_hit(id: id_t): boolean;
begin
  for i: idx_t do
    if tab[i].valid then
      if tab[i].id = id then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Lowest matching index wins
function lookup_idx(id: id_t): idx_t;
var
  found: idx_t;
begin
  found := NUM_RIDS - 1;
  for i: idx_t do
    if tab[i].valid then
      if tab[i].id = id & i < found then
        found := i;
      end;
    end;
  end;
  return found;
end;

-- Write-half snapshot of an NP or Cpl
procedure take_snapshot(var e: w_entry_t; attr: attr_t; id: id_t);
var
  i: idx_t;
begin
  e.attr := attr;
  e.id := id;
  e.ahead := p_cnt + tx_p;
  e.since := 0;
  e.clr := false;
  if attr = RO then
    e.clr := true;
  elsif attr = IDO then
    if lookup_hit(id) then
      i := lookup_idx(id);
      if pend[i] then
        e.snap := last[i];
      else
        e.clr := true;
      end;
    elsif miss_pend then
      e.snap := miss_last;
    else
      e.clr := true;
    end;
  else
    e.snap := wr_seq;
  end;
end;

-- ID of the unsent P at a position, oldest first
function unsent_id(pos: unsent_t): id_t;
begin
  if pos < tx_p then
    return txq[pos];
  end;
  return pq[pos - tx_p].id;
end;

-- An unsent P of the entry's own ID was written before it
function same_ahead(e: w_entry_t): boolean;
begin
  for k: unsent_t do
    if k < e.ahead then
      if unsent_id(k) = e.id then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Ordering check when an entry is put on its egress stream
procedure check_order(e: w_entry_t);
begin
  if e.attr = IDO then
    assert !same_ahead(e) "IDO entry passed an earlier P of its own ID";
  elsif e.attr = PLAIN then
    assert e.ahead = 0 "entry passed an earlier P";
  end;
end;

-- Ghost update of one queued entry for one sent P
procedure ghost_sent(var e: w_entry_t; visible: boolean);
begin
  if e.ahead > 0 then
    e.ahead := e.ahead - 1;
  elsif !visible then
    assert e.since = 0 "environment let two later P go before an entry arrived";
    e.since := 1;
  end;
end;

-- Parallel compare of one waiting entry with the departing P
procedure depart_compare(var e: w_entry_t; departing: seq_t);
begin
  if !e.clr then
    if e.snap = departing then
      e.clr := true;
      undefine e.snap;
    end;
  end;
end;

-- Arrival compare of one entry
procedure arrive(var e: w_entry_t; sent_now: seq_t; sent_next: seq_t);
begin
  if !e.clr then
    if ARRIVAL_BYPASS = 1 then
      e.clr := passed(sent_next, e.snap);
    else
      e.clr := passed(sent_now, e.snap);
    end;
    if e.clr then
      undefine e.snap;
    end;
  end;
end;

-- A second later P may not be sent before an earlier entry arrives
function send_allowed(): boolean;
begin
  if tx_p = 0 then
    return false;
  end;
  for k: 0..W_CAP-1 do
    if k >= w_vis & k < w_cnt then
      if wq[k].ahead = 0 & wq[k].since = 1 then
        return false;
      end;
    end;
  end;
  return true;
end;

-- Gap between the counted P and what the write half has seen
function seen_gap(): seq_t;
begin
  if PEND_ON_SENT = 1 then
    return (sent + SEQ_N - rel) % SEQ_N;
  else
    return (sel + SEQ_N - rel) % SEQ_N;
  end;
end;

function head_clear(): boolean;
begin
  if w_vis = 0 then
    return false;
  end;
  return wq[0].clr;
end;

function op_valid(op: op_t): boolean;
begin
  if op >= 1 & op <= 2 then
    return p_cnt < P_CAP;
  elsif op >= 3 & op <= 8 then
    return w_cnt < W_CAP;
  else
    return true;
  end;
end;

procedure shift(var x: seq_t; offset: seq_t);
begin
  if !isundefined(x) then
    x := (x + SEQ_N - offset) % SEQ_N;
  end;
end;

-- Rotate every sequence number so that sent is zero. The design compares
-- only differences and equality, so no behaviour is lost.
procedure rotate(offset: seq_t);
begin
  shift(wr_seq, offset);
  shift(rel, offset);
  shift(sel, offset);
  shift(sent, offset);
  for j: idx_t do
    shift(last[j], offset);
  end;
  shift(miss_last, offset);
  for k: 0..P_CAP-1 do
    if k < p_cnt then
      shift(pq[k].seq, offset);
    end;
  end;
  for k: 0..W_CAP-1 do
    if k < w_cnt then
      shift(wq[k].snap, offset);
    end;
  end;
end;

startstate
begin
  wr_seq := 0;
  tab[0].valid := true;
  tab[0].id := 0;
  tab[1].valid := false;
  undefine tab[1].id;
  for i: idx_t do
    pend[i] := false;
    undefine last[i];
  end;
  miss_pend := false;
  undefine miss_last;
  rel := 0;
  undefine pq;
  p_cnt := 0;
  undefine wq;
  w_cnt := 0;
  w_vis := 0;
  sent := 0;
  sel := 0;
  tx_p := 0;
  undefine txq;
end;

-- Ingress op codes:
--   0 idle
--   1..2 P from ID op-1
--   3..8 NP or Cpl from ID (op-3)%2, plain 3-4, RO 5-6, IDO 7-8
--   9..12 table write of entry (op-9)%2 with ID (op-9)/2
-- A P is visible to the read half the cycle after it is written.
ruleset op: op_t; pub: boolean; go_p: boolean; go_w: boolean;
        send: boolean; step: boolean do
rule "cycle"
  op_valid(op) &
  (pub -> w_vis < w_cnt) &
  (go_p -> (p_cnt > 0 & tx_p < TX_P_CAP)) &
  (go_w -> head_clear()) &
  (send -> send_allowed()) &
  (step -> seen_gap() > 0) &
  (!step -> seen_gap() < SENT_LAG)
==>
var
  sent_now: seq_t;
  sent_next: seq_t;
  id: id_t;
  i: idx_t;
  attr: attr_t;
begin
  sent_now := sent;
  sent_next := sent;
  if send then
    sent_next := (sent + 1) % SEQ_N;
  end;

  -- Select the waiting head on its registered cleared flag
  if go_w then
    check_order(wq[0]);
    cover "IDO entry left while an earlier P of another ID was unsent"
      wq[0].attr = IDO & wq[0].ahead > 0;
    cover "RO entry left while an earlier P was unsent"
      wq[0].attr = RO & wq[0].ahead > 0;
  end;

  -- Compare waiting entries with the departing P
  if send then
    for k: 0..W_CAP-1 do
      if k < w_vis then
        depart_compare(wq[k], sent_next);
      end;
    end;
    for k: 0..W_CAP-1 do
      if k < w_cnt then
        ghost_sent(wq[k], k < w_vis);
      end;
    end;
    for k: 0..TX_P_CAP-1 do
      if k + 1 < tx_p then
        txq[k] := txq[k+1];
      else
        undefine txq[k];
      end;
    end;
    tx_p := tx_p - 1;
    sent := sent_next;
  end;

  -- Pop the selected entry
  if go_w then
    for k: 0..W_CAP-1 do
      if k < W_CAP-1 then
        wq[k] := wq[k+1];
      end;
    end;
    undefine wq[W_CAP-1];
    w_cnt := w_cnt - 1;
    w_vis := w_vis - 1;
  end;

  -- Read the P head into bn_tx
  if go_p then
    assert pq[0].seq = (sel + 1) % SEQ_N "P queue out of sequence";
    sel := pq[0].seq;
    txq[tx_p] := pq[0].id;
    for k: 0..P_CAP-1 do
      if k < P_CAP-1 then
        pq[k] := pq[k+1];
      end;
    end;
    undefine pq[P_CAP-1];
    p_cnt := p_cnt - 1;
    tx_p := tx_p + 1;
  end;

  -- Publish one waiting entry across the crossing
  if pub then
    arrive(wq[w_vis], sent_now, sent_next);
    w_vis := w_vis + 1;
  end;

  -- Step the count seen by the write half
  if step then
    rel := (rel + 1) % SEQ_N;
  end;

  -- Clear pending bits
  for j: idx_t do
    if pend[j] then
      if (PEND_EQUAL = 1 & last[j] = rel) | (PEND_EQUAL = 0 & passed(rel, last[j])) then
        pend[j] := false;
        undefine last[j];
      end;
    end;
  end;
  if miss_pend then
    if (PEND_EQUAL = 1 & miss_last = rel) | (PEND_EQUAL = 0 & passed(rel, miss_last)) then
      miss_pend := false;
      undefine miss_last;
    end;
  end;

  -- Accept the ingress op, a set wins over a clear in the same cycle
  if op >= 1 & op <= 2 then
    id := op - 1;
    wr_seq := (wr_seq + 1) % SEQ_N;
    pq[p_cnt].seq := wr_seq;
    pq[p_cnt].id := id;
    p_cnt := p_cnt + 1;
    if lookup_hit(id) then
      i := lookup_idx(id);
      pend[i] := true;
      last[i] := wr_seq;
    elsif MISS_P_BARRIER = 1 then
      miss_pend := true;
      miss_last := wr_seq;
    end;
  elsif op >= 3 & op <= 8 then
    if op <= 4 then
      attr := PLAIN;
    elsif op <= 6 then
      attr := RO;
    else
      attr := IDO;
    end;
    take_snapshot(wq[w_cnt], attr, (op - 3) % 2);
    w_cnt := w_cnt + 1;
  elsif op >= 9 then
    i := (op - 9) % 2;
    tab[i].valid := true;
    tab[i].id := (op - 9) / 2;

    -- Mark every entry pending at the last P written
    for j: idx_t do
      pend[j] := true;
      last[j] := wr_seq;
    end;
    miss_pend := true;
    miss_last := wr_seq;
  end;

  rotate(sent);
end;
end;

invariant "P sequence numbers consecutive after the last read"
  forall k: 0..P_CAP-1 do
    k < p_cnt -> pq[k].seq = (sel + 1 + k) % SEQ_N
  end;

invariant "read count ahead of sent count by the P in bn_tx"
  (sel + SEQ_N - sent) % SEQ_N = tx_p;

invariant "last P written is the tail"
  (wr_seq + SEQ_N - sel) % SEQ_N = p_cnt;

invariant "a waiting entry waits for a P not yet sent"
  forall k: 0..W_CAP-1 do
    (k < w_vis & !wq[k].clr) ->
      ((wq[k].snap + SEQ_N - sent) % SEQ_N >= 1 &
       (wq[k].snap + SEQ_N - sent) % SEQ_N <= UNSENT_MAX)
  end;

-- Every queue can drain from any reachable state
liveness "queues drain"
  p_cnt = 0 & w_cnt = 0 & tx_p = 0;
