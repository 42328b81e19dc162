-- Egress credit scheduler pipeline, cycle by cycle

const
  NFLOW    : 2;
  CNT_MOD  : 8;
  POOL     : 2;
  LIMIT    : 3;
  CAP      : 2;
  WINDOW   : 2;
  SEG_MAX  : 2;
  REQUESTS : 3;
  FLUSHES  : 1;

type
  flow_t : 0..NFLOW-1;
  pick_t : 0..NFLOW;
  cnt_t  : 0..CNT_MOD-1;
  seg_t  : 1..SEG_MAX;

  -- request port stage 2
  req_stage_t : record
    f     : flow_t;
    zero  : boolean;
    total : cnt_t;
    seg   : cnt_t;
    moved : boolean;
  end;

  -- resolve port stage 2 (a cell written into the egress buffer, or a loss)
  res_stage_t : record
    f     : flow_t;
    zero  : boolean;
    value : cnt_t;
    cell  : boolean;
  end;

  -- status port stage 2
  ret_stage_t : record
    f     : flow_t;
    zero  : boolean;
    value : cnt_t;
    back  : 0..POOL;
  end;

  -- scheduler stage 2: table data read in stage 1
  decide_t : record
    f     : flow_t;
    flush : boolean;
    total : cnt_t;
    seg   : cnt_t;
    g     : cnt_t;
    res   : cnt_t;
    ret   : cnt_t;
    stale : boolean;
  end;

  -- scheduler stage 3: table write
  write_t : record
    f     : flow_t;
    flush : boolean;
    g     : cnt_t;
    total : cnt_t;
    stale : boolean;
  end;

var
  -- tables, each with one writer
  req_total : array [flow_t] of cnt_t;
  req_seg   : array [flow_t] of cnt_t;
  grant     : array [flow_t] of cnt_t;
  resolved  : array [flow_t] of cnt_t;
  returned  : array [flow_t] of cnt_t;

  -- flops
  want      : array [flow_t] of boolean;
  open      : array [flow_t] of boolean;
  flushing  : array [flow_t] of boolean;
  zero_req  : array [flow_t] of boolean;
  zero_res  : array [flow_t] of boolean;
  zero_ret  : array [flow_t] of boolean;
  pool_used : 0..POOL;
  egress    : 0..LIMIT;

  -- pipeline registers, undefined when empty
  rq : req_stage_t;
  rs : res_stage_t;
  rt : ret_stage_t;
  c2 : decide_t;
  c3 : write_t;

  -- ghost: what the source requested and what is really outstanding
  src_total : array [flow_t] of cnt_t;
  src_ends  : array [flow_t] of array [cnt_t] of boolean;
  true_g    : array [flow_t] of cnt_t;
  true_out  : array [flow_t] of 0..POOL;
  charged   : array [flow_t] of boolean;
  true_res  : array [flow_t] of cnt_t;
  true_ret  : array [flow_t] of cnt_t;
  requests  : 0..REQUESTS;
  flushes   : 0..FLUSHES;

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

function true_pool() : 0..POOL * NFLOW;
var sum : 0..POOL * NFLOW;
begin
  sum := 0;
  for f : flow_t do sum := sum + true_out[f]; end;
  return sum;
end;

function holds(v : boolean; g : flow_t; f : flow_t) : boolean;
begin
  return v & g = f;
end;

-- oldest requested segment end above the grant total
function oldest_end(f : flow_t) : cnt_t;
var p : cnt_t;
begin
  for k : 1..CNT_MOD / 2 do
    p := cadd(true_g[f], k);
    if dist(true_g[f], p) <= dist(true_g[f], src_total[f]) & src_ends[f][p] then
      return p;
    end;
  end;
  return src_total[f];
end;

---------------------------------------------------------------------------
-- One rule is one clock cycle. The rule parameters are the inputs of the
-- cycle: a request entry, a resolved cell, a return, a host drain, a session
-- flush, and the flow the arbiter picks.

ruleset in_req : pick_t; seg : seg_t; in_res : pick_t;
        in_ret : pick_t; drain : boolean; in_flush : pick_t; pick : pick_t do
rule "cycle"
  -- inputs that the fabric can produce in this state
    (in_req != NFLOW | seg = 1)
  & (in_req = NFLOW | (open[in_req] & requests < REQUESTS
       & dist(true_g[in_req], cadd(src_total[in_req], seg)) <= WINDOW))
  & (in_res = NFLOW | (open[in_res] & true_out[in_res] > 0))
  & (in_ret = NFLOW | (open[in_ret] & true_out[in_ret] > 0 & in_ret != in_res))
  & (!drain | egress > 0)
  & (in_flush = NFLOW | (open[in_flush] & flushes < FLUSHES))
  & (in_res != NFLOW | in_ret != NFLOW | in_req != NFLOW | in_flush != NFLOW | pick != NFLOW
     | drain | !isundefined(rq.f) | !isundefined(rs.f) | !isundefined(rt.f)
     | !isundefined(c2.f) | !isundefined(c3.f))
==>
var
  pool_next   : -POOL * 4..POOL * 4;
  egress_next : -LIMIT..LIMIT * 2;
  nrq : req_stage_t;
  nrs : res_stage_t;
  nrt : ret_stage_t;
  nc2 : decide_t;
  nc3 : write_t;
  u   : cnt_t;
  out : cnt_t;
  t   : cnt_t;
  old_total : cnt_t;
  old_seg   : cnt_t;
  old_value : cnt_t;
  req_writes : pick_t;
begin
  pool_next := pool_used;
  egress_next := egress;
  undefine nrq; undefine nrs; undefine nrt; undefine nc2; undefine nc3;

  -- note which flow the request port writes this cycle
  if isundefined(rq.f) then req_writes := NFLOW; else req_writes := rq.f; end;

  -- scheduler stage 2: decide
  if !isundefined(c2.f) then
    nc3.f := c2.f;
    nc3.flush := c2.flush;
    nc3.total := c2.total;
    nc3.stale := c2.stale | req_writes = c2.f;
    if c2.flush then
      out := dist(cadd(c2.res, c2.ret), c2.g);
      pool_next := pool_next - out;
      charged[c2.f] := false;
      nc3.g := 0;
    else
      nc3.g := c2.g;
      for k : 0..1 do
        if k = 0 then t := c2.seg; else t := c2.total; end;
        u := dist(c2.g, t);
        -- the gate is checked again here, because a flush may have closed it
        -- after stage 1 picked the flow
        if nc3.g = c2.g & open[c2.f] & ahead(c2.g, t)
           & pool_used + u <= POOL
           & pool_used + egress + u <= LIMIT
           & dist(cadd(c2.res, c2.ret), c2.g) + u <= CAP then
          -- grant decided: check it against what the source asked for
          assert c2.g = true_g[c2.f] "decision on a stale grant total";
          assert dist(true_g[c2.f], t) <= dist(true_g[c2.f], src_total[c2.f])
            "grant beyond the request";
          assert src_ends[c2.f][t] "grant ends inside a segment";
          nc3.g := t;
          pool_next := pool_next + u;
          true_g[c2.f] := t;
          true_out[c2.f] := true_out[c2.f] + u;
          for q : cnt_t do
            if dist(q, t) < CNT_MOD / 2 then src_ends[c2.f][q] := false; end;
          end;
        end;
      end;
    end;
  end;

  -- scheduler stage 1: select and read
  if pick != NFLOW then
    if !holds(!isundefined(c2.f), c2.f, pick) & !holds(!isundefined(c3.f), c3.f, pick) then
      if flushing[pick] then
        -- a flush waits until no port holds the flow, so the counts it reads are final
        if !holds(!isundefined(rq.f), rq.f, pick) & !holds(!isundefined(rs.f), rs.f, pick)
           & !holds(!isundefined(rt.f), rt.f, pick)
           & !zero_req[pick] & !zero_res[pick] & !zero_ret[pick]
           & !(grant[pick] = 0 & resolved[pick] = 0 & returned[pick] = 0 & req_total[pick] = 0) then
          nc2.f := pick;
          nc2.flush := true;
          nc2.total := req_total[pick];
          nc2.seg := req_seg[pick];
          nc2.g := grant[pick];
          nc2.res := resolved[pick];
          nc2.ret := returned[pick];
          nc2.stale := false;
        end;
      elsif want[pick] & open[pick] then
        nc2.f := pick;
        nc2.flush := false;
        nc2.total := req_total[pick];
        nc2.seg := req_seg[pick];
        nc2.g := grant[pick];
        nc2.res := resolved[pick];
        nc2.ret := returned[pick];
        nc2.stale := req_writes = pick;
      end;
    end;
  end;

  -- port stage 1: read, with forwarding from stage 2 of the same port
  for f : flow_t do
    if zero_req[f] & isundefined(nrq.f) & in_req = NFLOW then
      nrq.f := f; nrq.zero := true; nrq.total := 0; nrq.seg := 0; nrq.moved := false;
      zero_req[f] := false;
    end;
    if zero_res[f] & isundefined(nrs.f) & in_res = NFLOW then
      nrs.f := f; nrs.zero := true; nrs.value := 0; nrs.cell := false;
      zero_res[f] := false;
    end;
    if zero_ret[f] & isundefined(nrt.f) & in_ret = NFLOW then
      nrt.f := f; nrt.zero := true; nrt.value := 0; nrt.back := 0;
      zero_ret[f] := false;
    end;
  end;

  if in_req != NFLOW then
    requests := requests + 1;
    src_total[in_req] := cadd(src_total[in_req], seg);
    src_ends[in_req][src_total[in_req]] := true;
    if holds(!isundefined(rq.f), rq.f, in_req) then
      old_total := rq.total; old_seg := rq.seg;
    else
      old_total := req_total[in_req]; old_seg := req_seg[in_req];
    end;
    nrq.f := in_req;
    nrq.zero := false;
    nrq.total := old_total;
    nrq.seg := old_seg;
    nrq.moved := false;
    if ahead(old_total, src_total[in_req]) then
      nrq.total := src_total[in_req];
      nrq.moved := true;
    end;
    if ahead(old_seg, oldest_end(in_req)) then
      nrq.seg := oldest_end(in_req);
      nrq.moved := true;
    end;
  end;

  if in_res != NFLOW then
    true_out[in_res] := true_out[in_res] - 1;
    true_res[in_res] := cadd(true_res[in_res], 1);
    if holds(!isundefined(rs.f), rs.f, in_res) then
      old_value := rs.value;
    else
      old_value := resolved[in_res];
    end;
    nrs.f := in_res;
    nrs.zero := false;
    nrs.value := cadd(old_value, 1);
    nrs.cell := true;
  end;

  if in_ret != NFLOW then
    true_out[in_ret] := true_out[in_ret] - 1;
    true_ret[in_ret] := cadd(true_ret[in_ret], 1);
    if holds(!isundefined(rt.f), rt.f, in_ret) then
      old_value := rt.value;
    else
      old_value := returned[in_ret];
    end;
    nrt.f := in_ret;
    nrt.zero := false;
    nrt.value := cadd(old_value, 1);
    nrt.back := 1;
  end;

  if drain then egress_next := egress_next - 1; end;

  -- session flush: the flow stops taking entries and cells at once
  if in_flush != NFLOW then
    flushes := flushes + 1;
    open[in_flush] := false;
    flushing[in_flush] := true;
    want[in_flush] := false;
    true_out[in_flush] := 0;
    charged[in_flush] := true;
  end;

  -- port stage 2 and scheduler stage 3 write at the end of the cycle
  if !isundefined(rq.f) then
    if rq.zero then
      req_total[rq.f] := 0;
      req_seg[rq.f] := 0;
    else
      req_total[rq.f] := rq.total;
      req_seg[rq.f] := rq.seg;
      if rq.moved then want[rq.f] := true; end;
    end;
  end;
  if !isundefined(rs.f) then
    resolved[rs.f] := rs.value;
    if !rs.zero then
      pool_next := pool_next - 1;
      if rs.cell then egress_next := egress_next + 1; end;
    end;
  end;
  if !isundefined(rt.f) then
    returned[rt.f] := rt.value;
    if !rt.zero then pool_next := pool_next - rt.back; end;
  end;

  -- scheduler stage 3: write the grant table
  if !isundefined(c3.f) then
    grant[c3.f] := c3.g;
    if c3.flush then
      zero_req[c3.f] := true;
      zero_res[c3.f] := true;
      zero_ret[c3.f] := true;
    elsif c3.g = c3.total & !c3.stale & req_writes != c3.f then
      -- A request written after stage 1 read the table keeps want set.
      want[c3.f] := false;
    end;
  end;

  -- a flush is over once every table of the flow is zero and nothing holds it
  for f : flow_t do
    if flushing[f] & !zero_req[f] & !zero_res[f] & !zero_ret[f]
       & grant[f] = 0 & resolved[f] = 0 & returned[f] = 0 & req_total[f] = 0
       & !holds(!isundefined(rq.f), rq.f, f) & !holds(!isundefined(rs.f), rs.f, f)
       & !holds(!isundefined(rt.f), rt.f, f) & !holds(!isundefined(c2.f), c2.f, f)
       & !holds(!isundefined(c3.f), c3.f, f)
       & !holds(!isundefined(nrq.f), nrq.f, f) & !holds(!isundefined(nrs.f), nrs.f, f)
       & !holds(!isundefined(nrt.f), nrt.f, f) & !holds(!isundefined(nc2.f), nc2.f, f)
       & !holds(!isundefined(nc3.f), nc3.f, f) then
      flushing[f] := false;
      charged[f] := false;
      open[f] := true;
      src_total[f] := 0;
      for q : cnt_t do src_ends[f][q] := false; end;
      true_g[f] := 0;
      true_res[f] := 0;
      true_ret[f] := 0;
    end;
  end;

  if pool_next > POOL then error "pool counter above the pool"; end;
  if pool_next < 0 then error "pool counter below zero"; end;
  if egress_next > LIMIT then error "egress above the total limit"; end;
  pool_used := pool_next;
  egress := egress_next;
  rq := nrq; rs := nrs; rt := nrt; c2 := nc2; c3 := nc3;
end;
end;

startstate
begin
  for f : flow_t do
    req_total[f] := 0;
    req_seg[f] := 0;
    grant[f] := 0;
    resolved[f] := 0;
    returned[f] := 0;
    want[f] := false;
    open[f] := true;
    flushing[f] := false;
    zero_req[f] := false;
    zero_res[f] := false;
    zero_ret[f] := false;
    src_total[f] := 0;
    for q : cnt_t do src_ends[f][q] := false; end;
    true_g[f] := 0;
    true_out[f] := 0;
    charged[f] := false;
    true_res[f] := 0;
    true_ret[f] := 0;
  end;
  pool_used := 0;
  egress := 0;
  undefine rq; undefine rs; undefine rt; undefine c2; undefine c3;
  requests := 0;
  flushes := 0;
end;

---------------------------------------------------------------------------
-- properties

function port_pending() : 0..POOL * 4;
var sum : 0..POOL * 4;
begin
  sum := 0;
  if !isundefined(rs.f) then
    if !rs.zero & !flushing[rs.f] then sum := sum + 1; end;
  end;
  if !isundefined(rt.f) then
    if !rt.zero & !flushing[rt.f] then sum := sum + rt.back; end;
  end;
  return sum;
end;

function flush_pending() : 0..POOL * 4;
var sum : 0..POOL * 4;
begin
  sum := 0;
  for f : flow_t do
    if charged[f] then
      if holds(!isundefined(c3.f), c3.f, f) then
        sum := sum + dist(cadd(resolved[f], returned[f]), c3.g);
      else
        sum := sum + dist(cadd(resolved[f], returned[f]), grant[f]);
      end;
    end;
  end;
  return sum;
end;

invariant "pool counter never below the credit really outstanding"
  pool_used >= true_pool();

invariant "pool counter exact"
  pool_used = true_pool() + port_pending() + flush_pending();

invariant "grant table matches the grants decided"
  forall f : flow_t do
    !flushing[f] ->
      (grant[f] = true_g[f] | (holds(!isundefined(c3.f), c3.f, f) & c3.g = true_g[f]))
  end;

invariant "resolve and return tables exact"
  forall f : flow_t do
    !flushing[f] ->
      ((resolved[f] = true_res[f] | (holds(!isundefined(rs.f), rs.f, f) & rs.value = true_res[f]))
       & (returned[f] = true_ret[f] | (holds(!isundefined(rt.f), rt.f, f) & rt.value = true_ret[f])))
  end;

invariant "no request left without want"
  forall f : flow_t do
    (open[f] & ahead(grant[f], req_total[f])) ->
      (want[f] | holds(!isundefined(c2.f), c2.f, f) | holds(!isundefined(c3.f), c3.f, f)
       | holds(!isundefined(rq.f), rq.f, f))
  end;

liveness "every request granted"
  forall f : flow_t do
    open[f] & src_total[f] = true_g[f]
  end;
