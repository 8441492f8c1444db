-- Bridge message protocol, reads and writes from side A to side B

-- Side A's host writes and reads B's memory through bn_ord_ab, bn_npt_ab
-- and B's link. B's completer answers over B's link, and the completions
-- return through bn_ord_ba, where B's host also posts writes toward A.
-- A round ends when everything is quiet and the budgets are spent, and the
-- next round starts from the initial state.

const
  NUM_TAGS: 2;
  HOST_TAGS: 2;
  AB_CAP: 2;                     -- bn_ord_ab entries, P and NP
  BA_CAP: 2;                     -- bn_ord_ba entries, P and Cpl
  LINK_CAP: 2;                   -- TLPs in flight on B's link, each way
  READ_UNITS: 2;                 -- a read is split into at most two parts
  A_BUDGET: 2;                   -- requests from A per round
  VER_MAX: 2;                    -- A's writes per round at most
  NUM_REQS: 2;                   -- requester IDs on side A

type
  tag_t: 0..NUM_TAGS-1;
  htag_t: 0..HOST_TAGS-1;
  ver_t: 0..VER_MAX;
  units_t: 0..READ_UNITS;
  req_t: 0..NUM_REQS-1;
  kind_t: enum { K_P, K_NP, K_CPL };
  status_t: enum { SC, UR, CA };
  tag_state_t: enum { FREE, BUSY, ORPHAN, OWED, QUAR };

  -- One TLP, fields a kind does not use stay undefined
  msg_t: record
    kind: kind_t;
    ver: ver_t;                  -- P payload, Cpl data
    htag: htag_t;                -- NP and Cpl toward A
    req: req_t;                  -- requester of a P or NP from A
    ido: boolean;                -- NP
    tag: tag_t;                  -- bridge tag on B's link
    units: units_t;              -- Cpl data units
    last: boolean;               -- Cpl ends the request
    status: status_t;
    ro: boolean;
    stale: boolean;              -- NP whose requester went down
    bw_snap: 0..1;               -- ghost, B writes posted before this Cpl
  end;

  tag_entry_t: record
    state: tag_state_t;
    htag: htag_t;                -- undefined when FREE or QUAR
    rem: units_t;                -- undefined when FREE or QUAR
  end;

  host_read_t: record
    busy: boolean;
    exp: ver_t;                  -- A writes issued before the read
    got: units_t;
  end;

var
  ab: array [0..AB_CAP-1] of msg_t;
  ab_cnt: 0..AB_CAP;
  ba: array [0..BA_CAP-1] of msg_t;
  ba_cnt: 0..BA_CAP;
  to_b: array [0..LINK_CAP-1] of msg_t;
  to_b_cnt: 0..LINK_CAP;
  from_b: array [0..LINK_CAP-1] of msg_t;
  from_b_cnt: 0..LINK_CAP;
  tags: array [tag_t] of tag_entry_t;
  host: array [htag_t] of host_read_t;
  ph_credit: 0..1;
  nph_credit: 0..1;
  b_mem: ver_t;
  a_ver: ver_t;
  req_ver: array [req_t] of ver_t;   -- last write of each requester
  a_issued: 0..A_BUDGET;
  b_writes: 0..1;
  a_recv_bw: 0..1;
  b_down: boolean;
  b_down_used: boolean;
  a_down: boolean;
  a_down_used: boolean;
  p_lost: boolean;               -- ghost, a write from A was dropped this round

procedure clear_msg(var m: msg_t);
begin
  undefine m;
end;

procedure init_round();
begin
  undefine ab;
  ab_cnt := 0;
  undefine ba;
  ba_cnt := 0;
  undefine to_b;
  to_b_cnt := 0;
  undefine from_b;
  from_b_cnt := 0;
  for t: tag_t do
    tags[t].state := FREE;
    undefine tags[t].htag;
    undefine tags[t].rem;
  end;
  for h: htag_t do
    host[h].busy := false;
    undefine host[h].exp;
    undefine host[h].got;
  end;
  ph_credit := 1;
  nph_credit := 1;
  b_mem := 0;
  a_ver := 0;
  for r: req_t do
    req_ver[r] := 0;
  end;
  a_issued := 0;
  b_writes := 0;
  a_recv_bw := 0;
  b_down := false;
  b_down_used := false;
  a_down := false;
  a_down_used := false;
  p_lost := false;
end;

procedure ab_remove(pos: 0..AB_CAP-1);
begin
  for k: 0..AB_CAP-1 do
    if k >= pos & k < AB_CAP-1 then
      ab[k] := ab[k+1];
    end;
  end;
  undefine ab[AB_CAP-1];
  ab_cnt := ab_cnt - 1;
end;

procedure ba_remove(pos: 0..BA_CAP-1);
begin
  for k: 0..BA_CAP-1 do
    if k >= pos & k < BA_CAP-1 then
      ba[k] := ba[k+1];
    end;
  end;
  undefine ba[BA_CAP-1];
  ba_cnt := ba_cnt - 1;
end;

procedure to_b_pop();
begin
  for k: 0..LINK_CAP-1 do
    if k < LINK_CAP-1 then
      to_b[k] := to_b[k+1];
    end;
  end;
  undefine to_b[LINK_CAP-1];
  to_b_cnt := to_b_cnt - 1;
end;

procedure from_b_pop();
begin
  for k: 0..LINK_CAP-1 do
    if k < LINK_CAP-1 then
      from_b[k] := from_b[k+1];
    end;
  end;
  undefine from_b[LINK_CAP-1];
  from_b_cnt := from_b_cnt - 1;
end;

-- Completion toward A's host, made by the bridge or forwarded
procedure ba_push_cpl(htag: htag_t; status: status_t; units: units_t; last: boolean;
                      ver: ver_t; ro: boolean);
begin
  ba[ba_cnt].kind := K_CPL;
  ba[ba_cnt].htag := htag;
  ba[ba_cnt].status := status;
  ba[ba_cnt].units := units;
  ba[ba_cnt].last := last;
  if status = SC then
    ba[ba_cnt].ver := ver;
  end;
  ba[ba_cnt].ro := ro;
  ba[ba_cnt].bw_snap := b_writes;
  ba_cnt := ba_cnt + 1;
end;

-- Position of the first entry of a kind in bn_ord_ab, AB_CAP if none
function ab_first(kind: kind_t): 0..AB_CAP;
begin
  for k: 0..AB_CAP-1 do
    if k < ab_cnt then
      if ab[k].kind = kind then
        return k;
      end;
    end;
  end;
  return AB_CAP;
end;

function ba_first(kind: kind_t): 0..BA_CAP;
begin
  for k: 0..BA_CAP-1 do
    if k < ba_cnt then
      if ba[k].kind = kind then
        return k;
      end;
    end;
  end;
  return BA_CAP;
end;

function tag_in_flight(t: tag_t): boolean;
begin
  for k: 0..LINK_CAP-1 do
    if k < to_b_cnt then
      if to_b[k].kind = K_NP & to_b[k].tag = t then
        return true;
      end;
    end;
    if k < from_b_cnt then
      if from_b[k].tag = t then
        return true;
      end;
    end;
  end;
  return false;
end;

function quiet(): boolean;
begin
  if ab_cnt > 0 | ba_cnt > 0 | to_b_cnt > 0 | from_b_cnt > 0 then
    return false;
  end;
  for t: tag_t do
    if tags[t].state != FREE then
      return false;
    end;
  end;
  for h: htag_t do
    if host[h].busy then
      return false;
    end;
  end;
  return !a_down & !b_down;
end;

startstate
begin
  init_round();
end;

-- A's host

ruleset r: req_t do
rule "A posts a write"
  !a_down & a_issued < A_BUDGET & ab_cnt < AB_CAP & a_ver < VER_MAX
==>
begin
  a_ver := a_ver + 1;
  req_ver[r] := a_ver;
  a_issued := a_issued + 1;
  ab[ab_cnt].kind := K_P;
  ab[ab_cnt].ver := a_ver;
  ab[ab_cnt].req := r;
  ab_cnt := ab_cnt + 1;
end;
end;

-- An IDO read need only see the earlier writes of its own requester
ruleset h: htag_t; r: req_t; ido: boolean do
rule "A issues a read"
  !a_down & a_issued < A_BUDGET & ab_cnt < AB_CAP & !host[h].busy
==>
begin
  a_issued := a_issued + 1;
  host[h].busy := true;
  host[h].exp := ido ? req_ver[r] : a_ver;
  host[h].got := 0;
  ab[ab_cnt].kind := K_NP;
  ab[ab_cnt].htag := h;
  ab[ab_cnt].req := r;
  ab[ab_cnt].ido := ido;
  ab[ab_cnt].stale := false;
  ab_cnt := ab_cnt + 1;
end;
end;

-- The first NP may leave when no P is ahead of it, or with IDO when no P
-- of its own requester is ahead of it
function np_may_leave(): boolean;
var
  pos: 0..AB_CAP;
begin
  pos := ab_first(K_NP);
  if pos = AB_CAP then
    return false;
  end;
  for k: 0..AB_CAP-1 do
    if k < pos then
      if !ab[pos].ido | ab[k].req = ab[pos].req then
        return false;
      end;
    end;
  end;
  return true;
end;

-- bn_ord_ab egress toward B

rule "ord_ab sends or drops the first P"
  ab_first(K_P) < AB_CAP &
  (b_down | (ph_credit = 1 & to_b_cnt < LINK_CAP))
==>
var
  pos: 0..AB_CAP;
begin
  pos := ab_first(K_P);
  if !b_down then
    ph_credit := 0;
    to_b[to_b_cnt] := ab[pos];
    to_b_cnt := to_b_cnt + 1;
  else
    p_lost := true;
  end;
  ab_remove(pos);
end;

ruleset t: tag_t do
rule "ord_ab sends the first NP with a tag"
  np_may_leave() & !b_down & !ab[ab_first(K_NP)].stale &
  tags[t].state = FREE & nph_credit = 1 & to_b_cnt < LINK_CAP
==>
var
  pos: 0..AB_CAP;
begin
  pos := ab_first(K_NP);
  tags[t].state := BUSY;
  tags[t].htag := ab[pos].htag;
  tags[t].rem := READ_UNITS;
  nph_credit := 0;
  to_b[to_b_cnt].kind := K_NP;
  to_b[to_b_cnt].tag := t;
  to_b_cnt := to_b_cnt + 1;
  ab_remove(pos);
end;
end;

rule "ord_ab refuses the first NP during containment"
  np_may_leave() & b_down & !ab[ab_first(K_NP)].stale & ba_cnt < BA_CAP
==>
var
  pos: 0..AB_CAP;
begin
  pos := ab_first(K_NP);
  ba_push_cpl(ab[pos].htag, UR, 0, true, 0, false);
  ab_remove(pos);
end;

rule "ord_ab discards an NP whose requester went down"
  ab_first(K_NP) < AB_CAP & ab[ab_first(K_NP)].stale
==>
begin
  ab_remove(ab_first(K_NP));
end;

-- B's completer

rule "B applies a write"
  to_b_cnt > 0 & to_b[0].kind = K_P
==>
begin
  b_mem := to_b[0].ver;
  ph_credit := 1;
  to_b_pop();
end;

ruleset split: boolean; status: status_t; ro: boolean do
rule "B answers a read"
  to_b_cnt > 0 & to_b[0].kind = K_NP & status != CA &
  from_b_cnt + (split & status = SC ? 2 : 1) <= LINK_CAP
==>
var
  t: tag_t;
begin
  t := to_b[0].tag;
  from_b[from_b_cnt].kind := K_CPL;
  from_b[from_b_cnt].tag := t;
  from_b[from_b_cnt].status := status;
  from_b[from_b_cnt].ro := ro;
  if status = SC then
    from_b[from_b_cnt].ver := b_mem;
    from_b[from_b_cnt].units := split ? 1 : READ_UNITS;
  else
    from_b[from_b_cnt].units := 0;
  end;
  from_b_cnt := from_b_cnt + 1;
  if split & status = SC then
    from_b[from_b_cnt].kind := K_CPL;
    from_b[from_b_cnt].tag := t;
    from_b[from_b_cnt].status := SC;
    from_b[from_b_cnt].ro := ro;
    from_b[from_b_cnt].ver := b_mem;
    from_b[from_b_cnt].units := 1;
    from_b_cnt := from_b_cnt + 1;
  end;
  nph_credit := 1;
  to_b_pop();
end;
end;

-- bn_npt_ab, completion match by tag

rule "npt takes a completion from B"
  from_b_cnt > 0 &
  (tags[from_b[0].tag].state = BUSY -> ba_cnt < BA_CAP)
==>
var
  t: tag_t;
  m: msg_t;
  done: boolean;
begin
  m := from_b[0];
  t := m.tag;
  switch tags[t].state
  case FREE:
    error "completion for a free tag";
  case OWED:
    error "completion for a tag flushed by link down";
  case QUAR:
    -- late completion after a timeout, dropped as unexpected
  case ORPHAN, BUSY:
    assert m.units <= tags[t].rem "completion larger than the tag's remaining count";
    tags[t].rem := tags[t].rem - m.units;
    done := tags[t].rem = 0 | m.status != SC;
    if tags[t].state = BUSY then
      ba_push_cpl(tags[t].htag, m.status, m.units, done, m.ver, m.ro);
    end;
    if done then
      tags[t].state := FREE;
      undefine tags[t].htag;
      undefine tags[t].rem;
    end;
  end;
  from_b_pop();
end;

ruleset t: tag_t do
rule "npt times out a tag"
  (tags[t].state = BUSY & ba_cnt < BA_CAP) | tags[t].state = ORPHAN
==>
begin
  if tags[t].state = BUSY then
    ba_push_cpl(tags[t].htag, CA, 0, true, 0, false);
  end;
  tags[t].state := QUAR;
  undefine tags[t].htag;
  undefine tags[t].rem;
end;

rule "npt completes an owed tag"
  tags[t].state = OWED & (a_down | ba_cnt < BA_CAP)
==>
begin
  if !a_down then
    ba_push_cpl(tags[t].htag, UR, 0, true, 0, false);
  end;
  tags[t].state := QUAR;
  undefine tags[t].htag;
  undefine tags[t].rem;
end;

-- The completer answers within two timeout intervals, so quarantine ends
-- only once nothing for the tag is left on the link.
rule "npt ends a quarantine"
  tags[t].state = QUAR & !tag_in_flight(t)
==>
begin
  tags[t].state := FREE;
end;
end;

-- bn_ord_ba egress toward A, Cpl waits for earlier P unless RO

rule "ord_ba delivers the first P to A"
  !a_down & ba_first(K_P) < BA_CAP
==>
begin
  a_recv_bw := a_recv_bw + 1;
  ba_remove(ba_first(K_P));
end;

rule "ord_ba delivers the first Cpl to A"
  !a_down & ba_first(K_CPL) < BA_CAP &
  (ba_first(K_CPL) < ba_first(K_P) | ba[ba_first(K_CPL)].ro)
==>
var
  m: msg_t;
begin
  m := ba[ba_first(K_CPL)];
  if !host[m.htag].busy then
    error "completion for a read that is not outstanding";
  end;
  if !m.ro then
    assert a_recv_bw >= m.bw_snap "completion passed an earlier posted write";
  end;
  if m.status = SC then
    assert p_lost | m.ver >= host[m.htag].exp "read returned data older than an earlier write";
    host[m.htag].got := host[m.htag].got + m.units;
    if m.last then
      assert host[m.htag].got = READ_UNITS "last completion before all data";
    end;
  end;
  if m.last then
    host[m.htag].busy := false;
    undefine host[m.htag].exp;
    undefine host[m.htag].got;
  end;
  ba_remove(ba_first(K_CPL));
end;

rule "B posts a write toward A"
  b_writes = 0 & ba_cnt < BA_CAP
==>
begin
  b_writes := 1;
  if !a_down then
    ba[ba_cnt].kind := K_P;
    ba[ba_cnt].ver := 0;
    ba_cnt := ba_cnt + 1;
  else
    a_recv_bw := 1;
  end;
end;

-- Link events, at most one of each per round

rule "B's link goes down"
  !b_down & !b_down_used
==>
begin
  b_down := true;
  b_down_used := true;
  if to_b_cnt > 0 then
    p_lost := true;
  end;
  undefine to_b;
  to_b_cnt := 0;
  undefine from_b;
  from_b_cnt := 0;
  ph_credit := 1;
  nph_credit := 1;
  for t: tag_t do
    if tags[t].state = BUSY then
      tags[t].state := OWED;
    elsif tags[t].state = ORPHAN then
      tags[t].state := QUAR;
      undefine tags[t].htag;
      undefine tags[t].rem;
    end;
  end;
end;

rule "B's link returns to L0"
  b_down
==>
begin
  b_down := false;
end;

rule "A's link goes down"
  !a_down & !a_down_used
==>
begin
  a_down := true;
  a_down_used := true;

  -- egress toward A discards everything queued
  for k: 0..BA_CAP-1 do
    if k < ba_cnt then
      if ba[k].kind = K_P then
        a_recv_bw := 1;
      end;
    end;
  end;
  undefine ba;
  ba_cnt := 0;

  -- NP already queued in bn_ord_ab lose their requester
  for k: 0..AB_CAP-1 do
    if k < ab_cnt then
      if ab[k].kind = K_NP then
        ab[k].stale := true;
      end;
    end;
  end;

  -- tags in use become orphans, owed completions are discarded
  for t: tag_t do
    if tags[t].state = BUSY then
      tags[t].state := ORPHAN;
      undefine tags[t].htag;
    elsif tags[t].state = OWED then
      tags[t].state := QUAR;
      undefine tags[t].htag;
      undefine tags[t].rem;
    end;
  end;

  -- A's host forgets its reads
  for h: htag_t do
    host[h].busy := false;
    undefine host[h].exp;
    undefine host[h].got;
  end;
end;

rule "A's link returns to L0"
  a_down
==>
begin
  a_down := false;
end;

rule "round ends"
  quiet() & a_issued = A_BUDGET & b_writes = 1
==>
begin
  assert a_recv_bw = 1 "a posted write toward A was lost";
  init_round();
end;

invariant "credits held only by TLPs on the link"
  (ph_credit = 0 -> exists k: 0..LINK_CAP-1 do k < to_b_cnt & to_b[k].kind = K_P end) &
  (nph_credit = 0 -> exists k: 0..LINK_CAP-1 do k < to_b_cnt & to_b[k].kind = K_NP end);

invariant "every busy tag serves an outstanding read"
  forall t: tag_t do
    tags[t].state = BUSY -> host[tags[t].htag].busy
  end;

invariant "a host tag is held by at most one bridge tag"
  forall t: tag_t do
    forall u: tag_t do
      (t < u & (tags[t].state = BUSY | tags[t].state = OWED) &
       (tags[u].state = BUSY | tags[u].state = OWED)) -> tags[t].htag != tags[u].htag
    end
  end;
