-- Credit protocol, loss handling and session restart

const
  -- sizes
  NSRC       : 1;
  NPLANE     : 2;
  SEQ_MOD    : 16;
  CNT_MOD    : 16;
  CNT_BASE   : 14;
  POOL       : 2;
  CAP        : 2;
  WINDOW     : 2;
  LIMIT      : 3;
  SEG_MAX    : 2;
  VOQ_SEGS   : 2;
  FIFO_CELLS : 2;

  -- time, in ticks
  TIMED      : 1;
  TRANSIT    : 1;
  TIMED_ENTRIES : 0;
  NEWS_ONLY  : 1;
  QUIET      : 3;
  SETTLE     : 2;
  TIMEOUT    : 2;
  RECLAIM    : 2;
  HOLD       : 3;

  -- environment budgets per run
  TRAFFIC    : 2;
  CELL_LOSS  : 1;
  LINK_FAILS : 1;
  RETURNS    : 1;
  SRC_RESETS : 0;
  DST_RESETS : 0;
  SRC_DEATHS : 0;

  OTHER      : 1;
  NONE       : 4;

type
  src_t    : scalarset(NSRC);
  plane_t  : scalarset(NPLANE);
  seq_t    : 0..SEQ_MOD-1;
  cnt_t    : 0..CNT_MOD-1;
  epoch_t  : 0..3;
  pair_t   : 0..NONE;
  age_t    : 0..TRANSIT;
  state_t  : enum { QUIET_ST, SYNC_ST, UP_ST };
  slot_t   : 0..1;
  fslot_t  : 0..FIFO_CELLS-1;
  lslot_t  : 0..LIMIT-1;
  segsz_t  : 1..SEG_MAX;
  segix_t  : 0..VOQ_SEGS-1;
  cells_t  : 0..SEG_MAX * VOQ_SEGS;

  -- sep/spair and dep/dpair are ghost fields: the sender's session epoch and
  -- the epoch of the peer session it is paired with
  request_t : record
    total   : cnt_t;
    seg_end : cnt_t;
    sep     : epoch_t;
    spair   : pair_t;
    age     : age_t;
  end;

  status_t : record
    ret   : cnt_t;
    nxt   : seq_t;
    sep   : epoch_t;
    spair : pair_t;
    age   : age_t;
  end;

  discard_t : record
    a     : seq_t;
    b     : seq_t;
    bv    : boolean;
    sep   : epoch_t;
    spair : pair_t;
    age   : age_t;
  end;

  grant_t : record
    total : cnt_t;
    dep   : epoch_t;
    dpair : pair_t;
    age   : age_t;
  end;

  -- a session entry with up set is an answer
  sync_t : record
    ack : boolean;
    up  : boolean;
    age : age_t;
  end;

  cell_t : record
    seq    : seq_t;
    sop    : boolean;
    eop    : boolean;
    dep    : epoch_t;
    queued : boolean;
    age    : age_t;
  end;

  wait_t : record
    seq : seq_t;
    sop : boolean;
    eop : boolean;
  end;

  fifo_t : record
    n : 0..FIFO_CELLS;
    c : array [fslot_t] of cell_t;
  end;

  list_t : record
    n : 0..LIMIT;
    c : array [lslot_t] of wait_t;
  end;

  source_t : record
    st   : state_t;
    qt   : 0..QUIET + SETTLE;
    seen : boolean;
    ep   : epoch_t;
    pair : pair_t;
    dead : boolean;
    link : array [plane_t] of boolean;
    ut   : 0..RECLAIM;
    nseg : 0..VOQ_SEGS;
    seg  : array [segix_t] of segsz_t;
    head : 0..SEG_MAX-1;
    left : 0..TRAFFIC;
    sent : cnt_t;
    req  : cnt_t;
    gs   : cnt_t;
    ret  : cnt_t;
  end;

  flow_t : record
    st   : state_t;
    qt   : 0..QUIET + SETTLE;
    seen : boolean;
    ep   : epoch_t;
    pair : pair_t;
    ut   : 0..RECLAIM;
    g    : cnt_t;
    rv   : cnt_t;
    ev   : cnt_t;
    retv : cnt_t;
    nv   : seq_t;
    out  : 0..POOL;
    e    : seq_t;
    list : array [plane_t] of list_t;
    bt   : 0..TIMEOUT;
    disc : array [seq_t] of boolean;
    inc  : 0..SEG_MAX;
    skip : boolean;
    lost : 0..POOL;
  end;

var
  src      : array [src_t] of source_t;
  dst      : array [src_t] of flow_t;
  ready    : 0..LIMIT;
  isolated : boolean;
  hold     : 0..HOLD;
  up_req   : array [src_t] of request_t;
  up_stat  : array [src_t] of status_t;
  up_disc  : array [src_t] of discard_t;
  up_sync  : array [src_t] of array [slot_t] of sync_t;
  dn_grant : array [src_t] of grant_t;
  dn_sync  : array [src_t] of array [slot_t] of sync_t;
  fifo     : array [src_t] of array [plane_t] of fifo_t;
  fails    : 0..LINK_FAILS;
  returns  : 0..RETURNS;
  sresets  : 0..SRC_RESETS;
  dresets  : 0..DST_RESETS;
  deaths   : 0..SRC_DEATHS;
  other    : 0..POOL;

---------------------------------------------------------------------------
-- modular counters

function dist(a : cnt_t; b : cnt_t) : cnt_t;
begin
  return (b - a + CNT_MOD) % CNT_MOD;
end;

function ahead(old : cnt_t; new : cnt_t) : boolean;
var d : cnt_t;
begin
  d := dist(old, new);
  return d >= 1 & d <= CNT_MOD / 2 - 1;
end;

function cadd(a : cnt_t; b : 0..CNT_MOD) : cnt_t;
begin
  return (a + b) % CNT_MOD;
end;

function sdist(a : seq_t; b : seq_t) : seq_t;
begin
  return (b - a + SEQ_MOD) % SEQ_MOD;
end;

function sahead(old : seq_t; new : seq_t) : boolean;
var d : seq_t;
begin
  d := sdist(old, new);
  return d >= 1 & d <= SEQ_MOD / 2 - 1;
end;

---------------------------------------------------------------------------
-- source queue positions
-- Positions count grants. Cell k of the queue (k from 1) sits at position
-- base + k, where base covers every cell sent and every credit returned.

function base(s : src_t) : cnt_t;
begin
  return (src[s].ret + src[s].sent - src[s].head + CNT_MOD) % CNT_MOD;
end;

function segs_through(s : src_t; i : segix_t) : cells_t;
var sum : cells_t;
begin
  sum := 0;
  for j : segix_t do
    if j <= i then sum := sum + src[s].seg[j]; end;
  end;
  return sum;
end;

function queued_cells(s : src_t) : cells_t;
begin
  if src[s].nseg = 0 then return 0; end;
  return segs_through(s, src[s].nseg - 1);
end;

function requested(s : src_t) : cnt_t;
begin
  return dist(base(s), src[s].req);
end;

function granted(s : src_t) : cnt_t;
begin
  return dist(base(s), src[s].gs);
end;

function balance(s : src_t) : cnt_t;
begin
  return dist(cadd(src[s].ret, src[s].sent), src[s].gs);
end;

function is_seg_end(s : src_t; off : cnt_t) : boolean;
begin
  for i : segix_t do
    if i < src[s].nseg then
      if segs_through(s, i) = off then return true; end;
    end;
  end;
  return false;
end;

-- oldest requested segment end above the grant total seen
function seg_end_field(s : src_t) : cnt_t;
var off : cells_t;
begin
  for i : segix_t do
    if i < src[s].nseg then
      off := segs_through(s, i);
      if off > granted(s) & off <= requested(s) then
        return cadd(base(s), off);
      end;
    end;
  end;
  return src[s].req;
end;

function started_cells(s : src_t) : cells_t;
begin
  if src[s].head > 0 then return src[s].seg[0]; end;
  return 0;
end;

procedure pop_segment(s : src_t);
begin
  for i : segix_t do
    if i < VOQ_SEGS - 1 then
      if isundefined(src[s].seg[i + 1]) then
        undefine src[s].seg[i];
      else
        src[s].seg[i] := src[s].seg[i + 1];
      end;
    end;
  end;
  undefine src[s].seg[VOQ_SEGS - 1];
  src[s].nseg := src[s].nseg - 1;
end;

---------------------------------------------------------------------------
-- reachability

function cut_off(s : src_t) : boolean;
begin
  return src[s].dead | isolated | forall p : plane_t do !src[s].link[p] end;
end;

function src_linked(s : src_t) : boolean;
begin
  return !src[s].dead & exists p : plane_t do src[s].link[p] end;
end;

---------------------------------------------------------------------------
-- destination occupancy

function pool_used() : 0..POOL * (NSRC + 1);
var sum : 0..POOL * (NSRC + 1);
begin
  sum := other;
  for s : src_t do sum := sum + dst[s].out; end;
  return sum;
end;

function egress_used() : 0..LIMIT * 4;
var sum : 0..LIMIT * 4;
begin
  sum := ready;
  for s : src_t do
    sum := sum + dst[s].inc;
    for p : plane_t do sum := sum + dst[s].list[p].n; end;
  end;
  return sum;
end;

function grant_fits(s : src_t; target : cnt_t) : boolean;
var u : cnt_t;
begin
  u := dist(dst[s].g, target);
  return pool_used() + u <= POOL & dst[s].out + u <= CAP
       & pool_used() + egress_used() + u <= LIMIT;
end;

function grant_target(s : src_t; to_total : boolean) : cnt_t;
begin
  if to_total then return dst[s].rv; end;
  return dst[s].ev;
end;

---------------------------------------------------------------------------
-- resequencer state

function expected_waiting(s : src_t) : boolean;
begin
  return exists p : plane_t do
    dst[s].list[p].n > 0 & dst[s].list[p].c[0].seq = dst[s].e
  end;
end;

function blocked(s : src_t) : boolean;
begin
  return dst[s].st = UP_ST & sahead(dst[s].e, dst[s].nv) & !expected_waiting(s);
end;

procedure update_block(s : src_t);
begin
  if TIMED = 0 then
    -- no timer without time
  elsif blocked(s) then
    if isundefined(dst[s].bt) then dst[s].bt := 0; end;
  else
    undefine dst[s].bt;
  end;
end;

function expected_in_flight(s : src_t) : boolean;
begin
  return exists p : plane_t do exists i : fslot_t do
    i < fifo[s][p].n & fifo[s][p].c[i].seq = dst[s].e & fifo[s][p].c[i].dep = dst[s].ep
  end end;
end;

---------------------------------------------------------------------------
-- channels

function overdue() : boolean;
begin
  return exists s : src_t do
       (exists p : plane_t do exists i : fslot_t do
          i < fifo[s][p].n & fifo[s][p].c[i].age = TRANSIT end end)
     | (TIMED_ENTRIES = 1 &
         ((!isundefined(up_req[s].age) & up_req[s].age = TRANSIT)
        | (!isundefined(up_stat[s].age) & up_stat[s].age = TRANSIT)
        | (!isundefined(up_disc[s].age) & up_disc[s].age = TRANSIT)
        | (!isundefined(dn_grant[s].age) & dn_grant[s].age = TRANSIT)
        | (exists i : slot_t do !isundefined(up_sync[s][i].age) & up_sync[s][i].age = TRANSIT end)
        | (exists i : slot_t do !isundefined(dn_sync[s][i].age) & dn_sync[s][i].age = TRANSIT end)))
  end;
end;

function sync_kind(m : sync_t) : 0..2;
begin
  if m.up then return 2; end;
  if m.ack then return 1; end;
  return 0;
end;

-- session entries can overtake each other, so they get two slots, kept
-- sorted so that equal contents give one state
procedure sort_syncs(var ch : array [slot_t] of sync_t);
var t : sync_t;
begin
  if !isundefined(ch[1].age) then
    if sync_kind(ch[0]) > sync_kind(ch[1])
       | (sync_kind(ch[0]) = sync_kind(ch[1]) & ch[0].age > ch[1].age) then
      t := ch[0]; ch[0] := ch[1]; ch[1] := t;
    end;
  end;
end;

procedure put_sync(var ch : array [slot_t] of sync_t; ack : boolean; up : boolean);
var m : sync_t;
begin
  m.ack := ack;
  m.up := up;
  m.age := 0;
  if !exists i : slot_t do
       !isundefined(ch[i].age) & ch[i].ack = ack & ch[i].up = up & ch[i].age = 0
     end then
    if isundefined(ch[0].age) then ch[0] := m; else ch[1] := m; end;
    sort_syncs(ch);
  end;
end;

procedure drop_sync(var ch : array [slot_t] of sync_t; i : slot_t);
begin
  if i = 0 then
    if isundefined(ch[1].age) then undefine ch[0]; else ch[0] := ch[1]; end;
  end;
  undefine ch[1];
end;

procedure drop_cell(s : src_t; p : plane_t; i : fslot_t);
begin
  for j : fslot_t do
    if j >= i & j < FIFO_CELLS - 1 then
      if isundefined(fifo[s][p].c[j + 1].age) then
        undefine fifo[s][p].c[j];
      else
        fifo[s][p].c[j] := fifo[s][p].c[j + 1];
      end;
    end;
  end;
  undefine fifo[s][p].c[FIFO_CELLS - 1];
  fifo[s][p].n := fifo[s][p].n - 1;
end;

-- A cell of the destination's current session that will never arrive stays
-- counted here until the destination declares it lost.
procedure lose_cell(s : src_t; c : cell_t);
begin
  if c.dep = dst[s].ep & dst[s].st = UP_ST then
    dst[s].lost := dst[s].lost + 1;
  end;
end;

procedure discard_queued(s : src_t; p : plane_t; var m : discard_t; var n : 0..FIFO_CELLS);
var c : cell_t;
begin
  n := 0;
  for k : fslot_t do
    for i : fslot_t do
      if i < fifo[s][p].n then
        if fifo[s][p].c[i].queued then
          c := fifo[s][p].c[i];
          lose_cell(s, c);
          if src[s].st = UP_ST & c.dep = src[s].pair then
            if n = 0 then
              m.a := c.seq; m.b := 0; m.bv := false;
            else
              m.b := c.seq; m.bv := true;
            end;
            n := n + 1;
          end;
          drop_cell(s, p, i);
        end;
      end;
    end;
  end;
end;

---------------------------------------------------------------------------
-- session changes

procedure flush_source(s : src_t; wipe : boolean);
begin
  if wipe then
    src[s].nseg := 0;
    for i : segix_t do undefine src[s].seg[i]; end;
  elsif src[s].head > 0 then
    -- the rest of a segment that was partly sent cannot complete its packet
    pop_segment(s);
  end;
  src[s].head := 0;
  src[s].sent := 0;
  src[s].req := 0;
  src[s].gs := 0;
  src[s].ret := 0;
  src[s].st := QUIET_ST;
  src[s].qt := QUIET;
  undefine src[s].seen;
  src[s].ep := (src[s].ep + 1) % 4;
  src[s].pair := NONE;
end;

-- Ghost epochs of a flow are kept relative to the destination's current
-- session, so a new destination session moves every other label back by one.
procedure shift_epochs(s : src_t);
begin
  src[s].ep := (src[s].ep + 3) % 4;
  if src[s].pair != NONE then src[s].pair := (src[s].pair + 3) % 4; end;
  if !isundefined(up_req[s].age) then
    up_req[s].sep := (up_req[s].sep + 3) % 4;
    if up_req[s].spair != NONE then up_req[s].spair := (up_req[s].spair + 3) % 4; end;
  end;
  if !isundefined(up_stat[s].age) then
    up_stat[s].sep := (up_stat[s].sep + 3) % 4;
    if up_stat[s].spair != NONE then up_stat[s].spair := (up_stat[s].spair + 3) % 4; end;
  end;
  if !isundefined(up_disc[s].age) then
    up_disc[s].sep := (up_disc[s].sep + 3) % 4;
    if up_disc[s].spair != NONE then up_disc[s].spair := (up_disc[s].spair + 3) % 4; end;
  end;
  if !isundefined(dn_grant[s].age) then
    dn_grant[s].dep := (dn_grant[s].dep + 3) % 4;
    if dn_grant[s].dpair != NONE then dn_grant[s].dpair := (dn_grant[s].dpair + 3) % 4; end;
  end;
  for p : plane_t do
    for i : fslot_t do
      if i < fifo[s][p].n then
        fifo[s][p].c[i].dep := (fifo[s][p].c[i].dep + 3) % 4;
      end;
    end;
  end;
end;

procedure flush_destination(s : src_t);
begin
  dst[s].g := 0;
  dst[s].rv := 0;
  dst[s].ev := 0;
  dst[s].retv := 0;
  dst[s].nv := 0;
  dst[s].out := 0;
  dst[s].e := 0;
  for p : plane_t do
    dst[s].list[p].n := 0;
    for i : lslot_t do undefine dst[s].list[p].c[i]; end;
  end;
  undefine dst[s].bt;
  for q : seq_t do dst[s].disc[q] := false; end;
  dst[s].inc := 0;
  dst[s].skip := false;
  dst[s].lost := 0;
  dst[s].st := QUIET_ST;
  dst[s].qt := QUIET;
  undefine dst[s].seen;
  shift_epochs(s);
  dst[s].pair := NONE;
end;

-- ghost checks that both ends pair one session with one session

procedure accept_at_destination(s : src_t; sep : epoch_t; spair : pair_t);
begin
  assert spair = NONE | spair = dst[s].ep "destination took an entry of another session";
  if dst[s].pair = NONE then
    dst[s].pair := sep;
  else
    assert dst[s].pair = sep "destination took entries of two source sessions";
  end;
end;

procedure accept_at_source(s : src_t; dep : epoch_t; dpair : pair_t);
begin
  assert dpair = NONE | dpair = src[s].ep "source took an entry of another session";
  if src[s].pair = NONE then
    src[s].pair := dep;
  else
    assert src[s].pair = dep "source took grants of two destination sessions";
  end;
end;

---------------------------------------------------------------------------
-- session answers

-- An UP end answers every session entry with ACK that is not an answer, so
-- answers are never answered.
function answered(ack : boolean; up : boolean) : boolean;
begin
  return ack & !up;
end;

-- The answer is sent in the step that takes the entry. With both slots of
-- the channel taken it is lost, as any entry may be.
procedure put_answer(var ch : array [slot_t] of sync_t);
begin
  if isundefined(ch[1].age) then put_sync(ch, true, true); end;
end;

---------------------------------------------------------------------------
-- entries at the destination

procedure take_request(s : src_t; m : request_t);
begin
  accept_at_destination(s, m.sep, m.spair);
  if dist(m.seg_end, m.total) >= CNT_MOD / 2 then
    error "request with its segment end above its total";
  end;
  if ahead(dst[s].rv, m.total) then
    if dist(dst[s].g, m.total) > WINDOW then
      error "request beyond the request window";
    end;
    dst[s].rv := m.total;
  end;
  if ahead(dst[s].ev, m.seg_end) then
    dst[s].ev := m.seg_end;
  end;
end;

procedure take_status(s : src_t; m : status_t);
var back : cnt_t;
begin
  accept_at_destination(s, m.sep, m.spair);
  if ahead(dst[s].retv, m.ret) then
    back := dist(dst[s].retv, m.ret);
    if back > dst[s].out then error "return of more credit than is outstanding"; end;
    dst[s].out := dst[s].out - back;
    dst[s].retv := m.ret;
  end;
  if sahead(dst[s].nv, m.nxt) then
    if sdist(dst[s].e, m.nxt) > LIMIT & sdist(dst[s].e, m.nxt) < SEQ_MOD / 2 then
      error "next sequence number beyond the credit of the flow";
    end;
    dst[s].nv := m.nxt;
  end;
  update_block(s);
end;

procedure take_discard_number(s : src_t; q : seq_t);
var d : seq_t;
begin
  d := sdist(dst[s].e, q);
  if d < LIMIT then
    dst[s].disc[q] := true;
  elsif d < SEQ_MOD / 2 then
    error "discard names a number beyond the reorder window";
  end;
end;

procedure take_discard(s : src_t; m : discard_t);
begin
  accept_at_destination(s, m.sep, m.spair);
  take_discard_number(s, m.a);
  if m.bv then take_discard_number(s, m.b); end;
  update_block(s);
end;

-- A session that has just come up ignores session entries for SETTLE ticks,
-- because the peer's older entries without ack may still be on their way.
procedure destination_up(s : src_t);
begin
  dst[s].st := UP_ST;
  undefine dst[s].seen;
  if TIMED = 1 then dst[s].qt := SETTLE; end;
end;

-- An entry other than a session entry also completes the handshake of a
-- destination that has seen the source's session entry.
procedure destination_hears(s : src_t);
begin
  if dst[s].st = SYNC_ST & dst[s].seen then destination_up(s); end;
end;

---------------------------------------------------------------------------
-- entries at the source

procedure take_grant(s : src_t; m : grant_t);
var off : cnt_t;
begin
  accept_at_source(s, m.dep, m.dpair);
  if ahead(src[s].gs, m.total) then
    off := dist(base(s), m.total);
    if off > requested(s) then error "grant beyond the request"; end;
    if !is_seg_end(s, off) then error "grant ends inside a segment"; end;
    src[s].gs := m.total;
  end;
end;

procedure source_up(s : src_t);
begin
  src[s].st := UP_ST;
  undefine src[s].seen;
  if TIMED = 1 then src[s].qt := SETTLE; end;
end;

procedure source_hears(s : src_t);
begin
  if src[s].st = SYNC_ST & src[s].seen then source_up(s); end;
end;

---------------------------------------------------------------------------
-- egress side of a released or lost cell

procedure deliver(s : src_t; w : wait_t);
begin
  if dst[s].skip & !w.sop then
    -- rest of a packet that lost a cell
  else
    dst[s].skip := false;
    if w.sop & dst[s].inc > 0 then error "packet start inside an open packet"; end;
    if !w.sop & dst[s].inc = 0 then error "packet continuation with no open packet"; end;
    dst[s].inc := dst[s].inc + 1;
    if w.eop then
      ready := ready + dst[s].inc;
      dst[s].inc := 0;
    end;
  end;
end;

procedure declare_lost(s : src_t);
begin
  assert !expected_in_flight(s) "intact cell declared lost";
  assert dst[s].lost > 0 "cell declared lost that was never lost";
  assert dst[s].out > 0 "cell declared lost without outstanding credit";
  dst[s].lost := dst[s].lost - 1;
  dst[s].disc[dst[s].e] := false;
  dst[s].out := dst[s].out - 1;
  dst[s].e := (dst[s].e + 1) % SEQ_MOD;
  dst[s].skip := true;
  dst[s].inc := 0;
  undefine dst[s].bt;
  update_block(s);
end;

---------------------------------------------------------------------------
-- time

rule "tick"
  TIMED = 1 & !overdue()
==>
begin
  for s : src_t do
    if TIMED_ENTRIES = 1 then
      if !isundefined(up_req[s].age) then up_req[s].age := up_req[s].age + 1; end;
      if !isundefined(up_stat[s].age) then up_stat[s].age := up_stat[s].age + 1; end;
      if !isundefined(up_disc[s].age) then up_disc[s].age := up_disc[s].age + 1; end;
      if !isundefined(dn_grant[s].age) then dn_grant[s].age := dn_grant[s].age + 1; end;
      for i : slot_t do
        if !isundefined(up_sync[s][i].age) then up_sync[s][i].age := up_sync[s][i].age + 1; end;
        if !isundefined(dn_sync[s][i].age) then dn_sync[s][i].age := dn_sync[s][i].age + 1; end;
      end;
      sort_syncs(up_sync[s]);
      sort_syncs(dn_sync[s]);
    end;
    for p : plane_t do
      for i : fslot_t do
        if i < fifo[s][p].n then fifo[s][p].c[i].age := fifo[s][p].c[i].age + 1; end;
      end;
    end;

    if !isundefined(src[s].qt) & !src[s].dead then
      src[s].qt := src[s].qt - 1;
      if src[s].qt = 0 then
        undefine src[s].qt;
        if src[s].st = QUIET_ST then
          src[s].st := SYNC_ST;
          src[s].seen := false;
        end;
      end;
    end;
    if !isundefined(dst[s].qt) then
      dst[s].qt := dst[s].qt - 1;
      if dst[s].qt = 0 then
        undefine dst[s].qt;
        if dst[s].st = QUIET_ST then
          dst[s].st := SYNC_ST;
          dst[s].seen := false;
        end;
      end;
    end;

    if cut_off(s) then
      if src[s].ut < RECLAIM then src[s].ut := src[s].ut + 1; end;
      if dst[s].ut < RECLAIM then dst[s].ut := dst[s].ut + 1; end;
      if src[s].ut = RECLAIM & src[s].st = UP_ST & !src[s].dead then
        flush_source(s, false);
      end;
      if dst[s].ut = RECLAIM & dst[s].st = UP_ST & !isolated then
        flush_destination(s);
      end;
    else
      src[s].ut := 0;
      dst[s].ut := 0;
    end;

    if !isundefined(dst[s].bt) then
      if dst[s].bt < TIMEOUT then dst[s].bt := dst[s].bt + 1; end;
    end;
  end;
  if isolated & hold > 0 then hold := hold - 1; end;
end;

---------------------------------------------------------------------------

ruleset s : src_t do

  -- host traffic

  ruleset size : segsz_t do
    rule "host enqueues a segment"
      !src[s].dead & src[s].left > 0 & src[s].nseg < VOQ_SEGS
    ==>
    begin
      src[s].left := src[s].left - 1;
      src[s].seg[src[s].nseg] := size;
      src[s].nseg := src[s].nseg + 1;
    end;
  end;

  -- source

  rule "source requests the next segment"
    src[s].st = UP_ST & !src[s].dead
    & exists i : segix_t do
        i < src[s].nseg & segs_through(s, i) > requested(s)
        & dist(src[s].gs, cadd(base(s), segs_through(s, i))) <= WINDOW
      end
  ==>
  var off : cells_t;
      done : boolean;
  begin
    done := false;
    for i : segix_t do
      if !done & i < src[s].nseg then
        off := segs_through(s, i);
        if off > requested(s) then
          done := true;
          if dist(src[s].gs, cadd(base(s), off)) <= WINDOW then
            src[s].req := cadd(base(s), off);
          end;
        end;
      end;
    end;
  end;

  rule "source sends a request entry"
    src[s].st = UP_ST & src_linked(s) & isundefined(up_req[s].age)
    & (NEWS_ONLY = 0 | ahead(dst[s].rv, src[s].req) | ahead(dst[s].ev, seg_end_field(s)))
  ==>
  begin
    up_req[s].total := src[s].req;
    up_req[s].seg_end := seg_end_field(s);
    up_req[s].sep := src[s].ep;
    up_req[s].spair := src[s].pair;
    up_req[s].age := 0;
  end;

  rule "source sends a status entry"
    src[s].st = UP_ST & src_linked(s) & isundefined(up_stat[s].age)
    & (NEWS_ONLY = 0 | ahead(dst[s].retv, src[s].ret) | sahead(dst[s].nv, src[s].sent % SEQ_MOD))
  ==>
  begin
    up_stat[s].ret := src[s].ret;
    up_stat[s].nxt := src[s].sent % SEQ_MOD;
    up_stat[s].sep := src[s].ep;
    up_stat[s].spair := src[s].pair;
    up_stat[s].age := 0;
  end;

  rule "source sends a session entry"
    src[s].st = SYNC_ST & src_linked(s) & isundefined(up_sync[s][1].age)
  ==>
  begin
    put_sync(up_sync[s], src[s].seen, false);
  end;

  -- A grant may be returned only when everything requested has been granted,
  -- because returning shifts the positions of every cell behind it.
  rule "source returns an unused grant"
    src[s].st = UP_ST & !src[s].dead & returns < RETURNS & src[s].req = src[s].gs
    & granted(s) > started_cells(s)
  ==>
  begin
    returns := returns + 1;
    src[s].ret := cadd(src[s].ret, granted(s) - started_cells(s));
  end;

  ruleset p : plane_t do

    rule "source sends a cell"
      src[s].st = UP_ST & !src[s].dead & src[s].link[p] & !isolated
      & balance(s) > 0 & fifo[s][p].n < FIFO_CELLS
    ==>
    var c : cell_t;
    begin
      assert src[s].nseg > 0 "credit with no queued cell";
      assert src[s].pair != NONE "credit with no grant";
      c.seq := src[s].sent % SEQ_MOD;
      c.sop := src[s].head = 0;
      c.eop := src[s].head + 1 = src[s].seg[0];
      c.dep := src[s].pair;
      c.queued := fails < LINK_FAILS;
      c.age := 0;
      fifo[s][p].c[fifo[s][p].n] := c;
      fifo[s][p].n := fifo[s][p].n + 1;
      src[s].sent := cadd(src[s].sent, 1);
      if c.eop then
        pop_segment(s);
        src[s].head := 0;
      else
        src[s].head := src[s].head + 1;
      end;
    end;

    rule "plane link takes a cell"
      exists i : fslot_t do i < fifo[s][p].n & fifo[s][p].c[i].queued end
    ==>
    var done : boolean;
    begin
      done := false;
      for i : fslot_t do
        if !done & i < fifo[s][p].n then
          if fifo[s][p].c[i].queued then
            fifo[s][p].c[i].queued := false;
            done := true;
          end;
        end;
      end;
    end;

    rule "plane link goes down"
      !src[s].dead & src[s].link[p] & fails < LINK_FAILS
    ==>
    var m : discard_t;
        n : 0..FIFO_CELLS;
    begin
      fails := fails + 1;
      src[s].link[p] := false;
      discard_queued(s, p, m, n);
      if n > 0 & isundefined(up_disc[s].age) & src_linked(s) then
        m.sep := src[s].ep;
        m.spair := src[s].pair;
        m.age := 0;
        up_disc[s] := m;
      end;
    end;

    rule "plane link comes back up"
      !src[s].dead & !src[s].link[p]
    ==>
    begin
      src[s].link[p] := true;
      if !isolated then
        src[s].ut := 0;
        dst[s].ut := 0;
      end;
    end;

    ruleset i : fslot_t do
      rule "plane drops a cell"
        (CELL_LOSS = 1 | isolated) & i < fifo[s][p].n & !fifo[s][p].c[i].queued
      ==>
      begin
        lose_cell(s, fifo[s][p].c[i]);
        drop_cell(s, p, i);
      end;
    end;

    -- destination

    rule "destination receives a cell"
      !isolated & fifo[s][p].n > 0 & !fifo[s][p].c[0].queued
    ==>
    var c : cell_t;
        w : wait_t;
        n : 0..LIMIT;
    begin
      c := fifo[s][p].c[0];
      drop_cell(s, p, 0);
      if dst[s].st = UP_ST then
        assert c.dep = dst[s].ep "destination took a cell of another session";
        if sdist(dst[s].e, c.seq) >= LIMIT then
          error "cell outside the reorder window (late, duplicate or unknown)";
        end;
        if dst[s].out = 0 then error "cell with no outstanding credit"; end;
        for q : plane_t do
          for j : lslot_t do
            if j < dst[s].list[q].n then
              if dst[s].list[q].c[j].seq = c.seq then error "duplicate cell"; end;
            end;
          end;
        end;
        n := dst[s].list[p].n;
        if n > 0 then
          if sdist(dst[s].e, dst[s].list[p].c[n - 1].seq) >= sdist(dst[s].e, c.seq) then
            error "cells of one plane out of order";
          end;
        end;
        dst[s].out := dst[s].out - 1;
        w.seq := c.seq;
        w.sop := c.sop;
        w.eop := c.eop;
        dst[s].list[p].c[n] := w;
        dst[s].list[p].n := n + 1;
        update_block(s);
      else
        assert c.dep != dst[s].ep "cell of the current session outside its session";
      end;
    end;

    rule "resequencer releases a cell"
      dst[s].st = UP_ST & dst[s].list[p].n > 0 & dst[s].list[p].c[0].seq = dst[s].e
    ==>
    var w : wait_t;
    begin
      w := dst[s].list[p].c[0];
      for j : lslot_t do
        if j < LIMIT - 1 then
          if isundefined(dst[s].list[p].c[j + 1].seq) then
            undefine dst[s].list[p].c[j];
          else
            dst[s].list[p].c[j] := dst[s].list[p].c[j + 1];
          end;
        end;
      end;
      undefine dst[s].list[p].c[LIMIT - 1];
      dst[s].list[p].n := dst[s].list[p].n - 1;
      dst[s].e := (dst[s].e + 1) % SEQ_MOD;
      deliver(s, w);
      undefine dst[s].bt;
      update_block(s);
    end;

  end;

  -- entries lost or taken

  rule "request entry lost"
    !isundefined(up_req[s].age)
  ==>
  begin undefine up_req[s]; end;

  rule "status entry lost"
    !isundefined(up_stat[s].age)
  ==>
  begin undefine up_stat[s]; end;

  rule "discard entry lost"
    !isundefined(up_disc[s].age)
  ==>
  begin undefine up_disc[s]; end;

  rule "grant entry lost"
    !isundefined(dn_grant[s].age)
  ==>
  begin undefine dn_grant[s]; end;

  ruleset i : slot_t do
    rule "source session entry lost"
      !isundefined(up_sync[s][i].age)
    ==>
    begin drop_sync(up_sync[s], i); end;

    rule "destination session entry lost"
      !isundefined(dn_sync[s][i].age)
    ==>
    begin drop_sync(dn_sync[s], i); end;

    rule "destination receives a session entry"
      !isolated & !isundefined(up_sync[s][i].age)
    ==>
    var ack : boolean;
        up : boolean;
    begin
      ack := up_sync[s][i].ack;
      up := up_sync[s][i].up;
      drop_sync(up_sync[s], i);
      if dst[s].st = SYNC_ST then
        dst[s].seen := true;
        if ack then destination_up(s); end;
      elsif dst[s].st = UP_ST & !ack & isundefined(dst[s].qt) then
        flush_destination(s);
      end;
      if dst[s].st = UP_ST & answered(ack, up) & src_linked(s) then
        put_answer(dn_sync[s]);
      end;
    end;

    rule "source receives a session entry"
      src_linked(s) & !isundefined(dn_sync[s][i].age)
    ==>
    var ack : boolean;
        up : boolean;
    begin
      ack := dn_sync[s][i].ack;
      up := dn_sync[s][i].up;
      drop_sync(dn_sync[s], i);
      if src[s].st = SYNC_ST then
        src[s].seen := true;
        if ack then source_up(s); end;
      elsif src[s].st = UP_ST & !ack & isundefined(src[s].qt) then
        flush_source(s, false);
      end;
      if src[s].st = UP_ST & answered(ack, up) then
        put_answer(up_sync[s]);
      end;
    end;
  end;

  rule "destination receives a request entry"
    !isolated & !isundefined(up_req[s].age)
  ==>
  var m : request_t;
  begin
    m := up_req[s];
    undefine up_req[s];
    destination_hears(s);
    if dst[s].st = UP_ST then take_request(s, m); end;
  end;

  rule "destination receives a status entry"
    !isolated & !isundefined(up_stat[s].age)
  ==>
  var m : status_t;
  begin
    m := up_stat[s];
    undefine up_stat[s];
    destination_hears(s);
    if dst[s].st = UP_ST then take_status(s, m); end;
  end;

  rule "destination receives a discard entry"
    !isolated & !isundefined(up_disc[s].age)
  ==>
  var m : discard_t;
  begin
    m := up_disc[s];
    undefine up_disc[s];
    destination_hears(s);
    if dst[s].st = UP_ST then take_discard(s, m); end;
  end;

  rule "source receives a grant entry"
    src_linked(s) & !isundefined(dn_grant[s].age)
  ==>
  var m : grant_t;
  begin
    m := dn_grant[s];
    undefine dn_grant[s];
    source_hears(s);
    if src[s].st = UP_ST then take_grant(s, m); end;
  end;

  -- destination

  rule "destination sends a grant entry"
    dst[s].st = UP_ST & !isolated & src_linked(s) & isundefined(dn_grant[s].age)
    & (NEWS_ONLY = 0 | ahead(src[s].gs, dst[s].g))
  ==>
  begin
    dn_grant[s].total := dst[s].g;
    dn_grant[s].dep := dst[s].ep;
    dn_grant[s].dpair := dst[s].pair;
    dn_grant[s].age := 0;
  end;

  rule "destination sends a session entry"
    dst[s].st = SYNC_ST & !isolated & src_linked(s) & isundefined(dn_sync[s][1].age)
  ==>
  begin
    put_sync(dn_sync[s], dst[s].seen, false);
  end;

  -- the scheduler grants up to the segment end or up to the request total,
  -- whichever it can fit
  ruleset to_total : boolean do
    rule "destination grants"
      dst[s].st = UP_ST & !isolated
      & ahead(dst[s].g, grant_target(s, to_total)) & grant_fits(s, grant_target(s, to_total))
    ==>
    var t : cnt_t;
    begin
      t := grant_target(s, to_total);
      dst[s].out := dst[s].out + dist(dst[s].g, t);
      dst[s].g := t;
    end;
  end;

  rule "destination declares a discarded cell lost"
    blocked(s) & dst[s].disc[dst[s].e]
  ==>
  begin
    declare_lost(s);
  end;

  rule "destination declares a cell lost that every plane has passed"
    blocked(s) & forall p : plane_t do dst[s].list[p].n > 0 end
  ==>
  begin
    declare_lost(s);
  end;

  rule "destination declares a cell lost at the timeout"
    blocked(s) & !isundefined(dst[s].bt) & dst[s].bt >= TIMEOUT
  ==>
  begin
    declare_lost(s);
  end;

  -- sessions

  rule "source resets"
    !src[s].dead & sresets < SRC_RESETS
  ==>
  begin
    sresets := sresets + 1;
    flush_source(s, true);
  end;

  rule "source dies"
    !src[s].dead & deaths < SRC_DEATHS
  ==>
  var m : discard_t;
      n : 0..FIFO_CELLS;
  begin
    deaths := deaths + 1;
    for p : plane_t do
      discard_queued(s, p, m, n);
      src[s].link[p] := false;
    end;
    flush_source(s, true);
    src[s].dead := true;
    undefine src[s].qt;
    src[s].left := 0;
  end;

end;

-- another source, always in session, that takes any credit the pool has left
rule "destination grants to another source"
  OTHER = 1 & !isolated & pool_used() < POOL & pool_used() + egress_used() < LIMIT
==>
begin
  other := other + 1;
end;

rule "another source's cell arrives and drains"
  other > 0
==>
begin
  other := other - 1;
end;

rule "destination drains a cell to a host port"
  ready > 0
==>
begin
  ready := ready - 1;
end;

rule "destination resets"
  !isolated & dresets < DST_RESETS
==>
begin
  dresets := dresets + 1;
  for s : src_t do flush_destination(s); end;
  ready := 0;
  other := 0;
  isolated := true;
  hold := HOLD;
end;

rule "destination links come up after reset"
  isolated & hold = 0
==>
begin
  isolated := false;
  undefine hold;
  for s : src_t do
    if !cut_off(s) then
      src[s].ut := 0;
      dst[s].ut := 0;
    end;
  end;
end;

---------------------------------------------------------------------------
-- The first session is already up, with every count near the wrap.

startstate
begin
  for s : src_t do
    src[s].st := UP_ST;
    undefine src[s].qt;
    undefine src[s].seen;
    src[s].ep := 0;
    src[s].pair := 0;
    src[s].dead := false;
    for p : plane_t do src[s].link[p] := true; end;
    src[s].ut := 0;
    src[s].nseg := 0;
    for i : segix_t do undefine src[s].seg[i]; end;
    src[s].head := 0;
    src[s].left := TRAFFIC;
    src[s].sent := CNT_BASE;
    src[s].req := CNT_BASE;
    src[s].gs := CNT_BASE;
    src[s].ret := 0;

    dst[s].st := UP_ST;
    undefine dst[s].qt;
    undefine dst[s].seen;
    dst[s].ep := 0;
    dst[s].pair := 0;
    dst[s].ut := 0;
    dst[s].g := CNT_BASE;
    dst[s].rv := CNT_BASE;
    dst[s].ev := CNT_BASE;
    dst[s].retv := 0;
    dst[s].nv := CNT_BASE % SEQ_MOD;
    dst[s].out := 0;
    dst[s].e := CNT_BASE % SEQ_MOD;
    for p : plane_t do
      dst[s].list[p].n := 0;
      for i : lslot_t do undefine dst[s].list[p].c[i]; end;
    end;
    undefine dst[s].bt;
    for q : seq_t do dst[s].disc[q] := false; end;
    dst[s].inc := 0;
    dst[s].skip := false;
    dst[s].lost := 0;

    undefine up_req[s];
    undefine up_stat[s];
    undefine up_disc[s];
    undefine dn_grant[s];
    for i : slot_t do
      undefine up_sync[s][i];
      undefine dn_sync[s][i];
    end;
    for p : plane_t do
      fifo[s][p].n := 0;
      for i : fslot_t do undefine fifo[s][p].c[i]; end;
    end;
  end;
  ready := 0;
  isolated := false;
  undefine hold;
  fails := 0;
  returns := 0;
  sresets := 0;
  dresets := 0;
  deaths := 0;
  other := 0;
end;

---------------------------------------------------------------------------
-- properties

invariant "credit pool and total limit never exceeded"
  pool_used() <= POOL & pool_used() + egress_used() <= LIMIT;

-- Credit of an older destination session that can still put a cell into
-- the fabric counts against the pool as well.
function stale_credit() : 0..POOL * 8;
var sum : 0..POOL * 8;
begin
  sum := 0;
  for s : src_t do
    for p : plane_t do
      for i : fslot_t do
        if i < fifo[s][p].n then
          if fifo[s][p].c[i].dep != dst[s].ep then sum := sum + 1; end;
        end;
      end;
    end;
    if !src[s].dead & src[s].pair != NONE & src[s].pair != dst[s].ep then
      sum := sum + balance(s);
    end;
  end;
  return sum;
end;

invariant "cells in flight never exceed the pool"
  pool_used() + stale_credit() <= POOL;

function current_cells(s : src_t) : 0..FIFO_CELLS * NPLANE;
var sum : 0..FIFO_CELLS * NPLANE;
begin
  sum := 0;
  for p : plane_t do
    for i : fslot_t do
      if i < fifo[s][p].n then
        if fifo[s][p].c[i].dep = dst[s].ep then sum := sum + 1; end;
      end;
    end;
  end;
  return sum;
end;

-- granted = received + declared lost + returned + in flight, where in flight
-- is a grant on its way, unused credit at the source, a cell on its way or
-- lost and not yet declared, or a return on its way
invariant "credit conserved per flow"
  forall s : src_t do
    (dst[s].st = UP_ST & !src[s].dead & dst[s].pair = src[s].ep
     & (src[s].pair = NONE | src[s].pair = dst[s].ep))
    ->
      (dist(src[s].gs, dst[s].g) <= POOL
       & balance(s) <= POOL
       & dist(dst[s].retv, src[s].ret) <= POOL
       & dst[s].out = dist(src[s].gs, dst[s].g) + balance(s) + current_cells(s)
                      + dst[s].lost + dist(dst[s].retv, src[s].ret))
  end;

invariant "source queue consistent"
  forall s : src_t do
    (src[s].st = UP_ST & !src[s].dead) ->
      (granted(s) <= requested(s) & requested(s) <= queued_cells(s)
       & src[s].head <= granted(s))
  end;

-- Both ends of a flow can always come UP again, also when neither has any
-- other entry to send.
liveness "sessions come up"
  forall s : src_t do
    src[s].dead | (src[s].st = UP_ST & dst[s].st = UP_ST)
  end;

liveness "traffic completes"
  forall s : src_t do
    (src[s].dead | src[s].nseg = 0)
    & (forall p : plane_t do fifo[s][p].n = 0 & dst[s].list[p].n = 0 end)
    & dst[s].out = 0 & dst[s].inc = 0
  end
  & ready = 0 & !isolated;
