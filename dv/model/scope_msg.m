-- Scope protocol of the slice at the level of messages.
--
-- Left out, and why:
--   * Pipeline timing. A request is accepted and ordered in one step, and a
--     response reaches its requester at once; the pipeline model covers the
--     cycles in between.
--   * Byte masks. A write covers whole sectors, so a partial write to a sector
--     being filled is modelled as a write target over that sector.
--   * Sets, ways and replacement. Any line without an allocating entry may be
--     evicted at any step, which covers every victim choice.
--   * Epoch wrap and the scrubber. G counts to GMAX and never wraps.
--   * Conservative and no-merge modes, R errors, fairness, table sizes. Of the
--     errors only a BRESP error on an eviction or a walk write-back is
--     modelled. It enters the line in the failed-write table, which is never
--     cleared here, and a read that reaches issue while its line is in the
--     table completes as a failed fill, which poisons its fetched sectors and
--     writes no data. A read of a valid poisoned sector gets an error at any
--     scope.
--   * Write scope on AWUSER. Memory is one store that every write reaches, and
--     a memory write and its B are one step.
--   * Each requester has one request outstanding, so a read against its own
--     later write is not explored.
--   * Remote writes never race a local write of the same line that is still
--     on its way to memory; that race has no defined outcome.
--   * Policy changes: only write-back to write-through, once, on the data line.
--   * Drops name whole sectors, take the drop's write buffer entry and its
--     answer in one step, and count for releases until that step.

const
  NREQ: 2;
  NLINE: 2;
  NSECT: 2;
  NENT: 3;
  NWB: 2;
  OPS: 3;          -- requests of all requesters together
  CONFIG: 1;       -- data line 1: write-through, 2: streaming or uncached, 3: write-back, 4: uncached
  VMAX: 7;         -- write versions per line
  GMAX: 2;         -- device and system acquires

  DIE: 0;
  DEVICE: 1;
  SYSTEM: 2;

  -- Rule switches. The defaults are the settled rules, and the other values
  -- reproduce counterexamples.
  SUPERSEDE: 1;        -- 0: no superseding
  CLOSE_SAME: 1;       -- 0: a new entry leaves older open entries of its scope open
  SUP_UNION: 1;        -- 0: superseding entry fetches only its own stale sectors
  SUP_ARRAY: 1;        -- 0: superseded targets read only the fill buffer
  NA_WAIT: 0;          -- 1: writes wait for no-allocate entries, as the slice does
  NA_CLOSE: 1;         -- 0: writes leave open no-allocate entries open
  WRITE_FIRST: 1;      -- 0: reads may pass a write that waits for a named entry
  POLICY_DRAIN: 1;     -- 0: leaving write-back takes effect at once
  POLICY_CHANGES: 1;   -- policy changes per run
  OVERTAKE_MAX: 1;     -- reads accepted after a queued write that may allocate past it
  READ_AT_ACQ: 1;      -- 0: an acquire at S covers reads at any scope >= the release's
  DROPS: 1;            -- 0: no drops are issued
  DROP_WAIT_LINE: 1;   -- 0: a drop waits only for entries that fetch, read or hold its sectors
  FORWARD: 1;          -- 0: a read waits for every write of its line
  FWD_OTHERS: 1;       -- 0: the read of the sectors not forwarded passes older writes of the line
  WB_ERRORS: 1;        -- write-back B errors per run
  FAIL_ZEROES: 0;      -- 1: a failed fill writes zero bytes into the sectors it poisons

type
  scope_t: 0..2;
  req_t: scalarset(NREQ);
  line_t: 0..NLINE-1;
  sect_t: 0..NSECT-1;
  ent_t: scalarset(NENT);
  wb_t: scalarset(NWB);
  ver_t: 0..VMAX;
  epoch_t: 0..GMAX;
  ops_t: 0..OPS;
  tidx_t: 0..NREQ-1;
  tcnt_t: 0..NREQ;
  fcnt_t: 0..NENT;
  wcnt_t: 0..NWB;
  ovt_t: 0..2;

  op_t: enum { RD, WR, ACQ, REL, DRP };
  pol_t: enum { WB, WT, ST, UC };
  mask_t: array [sect_t] of boolean;
  vals_t: array [sect_t] of ver_t;

  -- where a requester's one request is
  rph_t: enum {
    R_IDLE,      -- nothing outstanding
    R_IN,        -- accepted, not yet ordered
    R_QUEUED,    -- in the replay queue
    R_TARGET,    -- a target of an MSHR entry
    R_FENCE,     -- acquire waiting on its counter
    R_RELWAIT,   -- release waiting for its writes
    R_DROPWAIT   -- drop waiting for its write buffer entry
  };

  wake_t: enum { W_ENTRY, W_NAMED, W_WB, W_WRITE };

  req_rec: record
    ph: rph_t;
    op: op_t;
    sc: scope_t;
    ln: line_t;
    m: mask_t;
    pol: pol_t;        -- captured at acceptance
    wake: wake_t;
    went: ent_t;       -- W_NAMED: the entry
    wreq: req_t;       -- W_WRITE: the queued write
    ver: ver_t;        -- write version, given at ordering
    lb: vals_t;        -- ghost: oldest version the read may return
    after_rel: boolean;  -- ghost: acquire accepted after the remote release
    synced: array [scope_t] of boolean;  -- ghost: acquired after the release
    after: array [req_t] of boolean;     -- ghost: accepted after that request
    ovt: ovt_t;        -- ghost: newer reads that allocated past this write
    wcnt: wcnt_t;      -- counted writes and drops not yet complete
    dfl: vals_t;       -- ghost, drop: oldest version memory may hold at its answer
    rdata: vals_t;     -- read response
    err: boolean;      -- the response carries an error
  end;

  est_t: enum { E_NEW, E_AR, E_R, E_WALK };

  ent_rec: record
    v: boolean;
    ln: line_t;
    alloc: boolean;    -- owns a way of the array
    sc: scope_t;
    ep: epoch_t;
    closed: boolean;
    sup: boolean;      -- superseded
    fetch: mask_t;
    have: mask_t;      -- no-allocate: sectors copied at T2
    st: est_t;
    fb: boolean;       -- fill went to the fill buffer
    part: boolean;     -- sectors taken from an eviction, the others still to read
    fwd: mask_t;       -- sectors taken from an eviction
    err: boolean;      -- failed fill
    data: vals_t;      -- fill buffer, or R data in flight
    nt: tcnt_t;
    tgt: array [tidx_t] of req_t;
    wt: mask_t;        -- sectors with write-target bytes
    wait: array [req_t] of boolean;   -- fence wait mask
    older: array [req_t] of boolean;  -- ghost: older than that acquire
    wbseen: array [wb_t] of boolean;  -- ghost: writes live at AR issue
  end;

  line_rec: record
    pres: boolean;
    sc: scope_t;
    ep: epoch_t;
    vld: mask_t;
    dty: mask_t;
    psn: mask_t;       -- poisoned by a failed fill
    val: vals_t;
  end;

  wb_rec: record
    v: boolean;
    ln: line_t;
    m: mask_t;
    val: vals_t;
    counted: boolean;
    req: req_t;
    behind: boolean;   -- an older write of the line is still live
    prior: array [wb_t] of boolean;  -- older live writes of the line
    drop: boolean;     -- the entry answers a drop
  end;

  pch_t: enum { P_NONE, P_DRAIN, P_WALK, P_WAITB, P_DONE };

var
  tick: boolean;
  left: ops_t;
  rq: array [req_t] of req_rec;
  ent: array [ent_t] of ent_rec;
  fcnt: array [req_t] of fcnt_t;
  cache: array [line_t] of line_rec;
  wb: array [wb_t] of wb_rec;
  fwt: array [line_t] of boolean;     -- failed-write table
  errs: 0..WB_ERRORS;                 -- write-back errors still allowed
  mem: array [line_t] of vals_t;
  nextv: array [line_t] of ver_t;
  acked: array [line_t] of vals_t;   -- ghost: newest acknowledged write
  dlb: array [line_t] of vals_t;     -- ghost: lower bound of reads after an answered drop
  G: epoch_t;
  pol: array [line_t] of pol_t;
  pch: pch_t;                         -- policy change in progress
  pch_ln: line_t;
  pch_left: 0..POLICY_CHANGES;
  rw_pc: 0..2;                        -- remote writer: data, flag, done
  rw_sc: scope_t;
  rw_ver: ver_t;                      -- ghost: released data version

-- HELPERS

function overlap(a: mask_t; b: mask_t): boolean;
begin
  return exists s: sect_t do a[s] & b[s] endexists;
end;

function fresh(l: line_t; s: sect_t; sc: scope_t): boolean;
begin
  if !cache[l].pres | !cache[l].vld[s] then return false; endif;
  if cache[l].dty[s] | sc = DIE then return true; endif;
  return cache[l].sc >= sc & cache[l].ep = G;
end;

-- a dirty sector that an eviction writes back; a poisoned one is dropped
function dirty(l: line_t; s: sect_t): boolean;
begin
  return cache[l].pres & cache[l].vld[s] & cache[l].dty[s] & !cache[l].psn[s];
end;

function allocating(p: pol_t): boolean;
begin
  return p = WB | p = WT;
end;

-- the region's policy as the remote writer may rely on it
function remote_ok(l: line_t): boolean;
begin
  if pol[l] = WB then return false; endif;
  if pch != P_NONE & pch != P_DONE & pch_ln = l then return false; endif;
  return !exists w: wb_t do wb[w].v & wb[w].ln = l endexists;
end;

function filled(e: ent_t): boolean;
begin
  return ent[e].st = E_WALK;
end;

function free_entry(): boolean;
begin
  return exists e: ent_t do !ent[e].v endexists;
end;

function free_wb(): boolean;
begin
  return exists w: wb_t do !wb[w].v endexists;
end;

function busy(r: req_t): boolean;
begin
  return rq[r].ph != R_IDLE;
end;

procedure finish(r: req_t);
begin
  rq[r].ph := R_IDLE;
  undefine rq[r].op;
  undefine rq[r].sc;
  undefine rq[r].ln;
  undefine rq[r].m;
  undefine rq[r].pol;
  undefine rq[r].wake;
  undefine rq[r].went;
  undefine rq[r].wreq;
  undefine rq[r].ver;
  undefine rq[r].lb;
  undefine rq[r].after_rel;
  undefine rq[r].after;
  undefine rq[r].ovt;
  undefine rq[r].rdata;
  undefine rq[r].dfl;
  undefine rq[r].err;
end;

-- an error response: a write takes no effect, a read returns nothing
procedure respond_error(r: req_t; o: op_t);
begin
  assert busy(r) "response to a requester that expects none";
  assert rq[r].op = o "response of the wrong kind";
  assert o = RD | o = WR "error response of the wrong kind";
  finish(r);
end;

procedure respond(r: req_t; o: op_t);
begin
  assert busy(r) "response to a requester that expects none";
  assert rq[r].op = o "response of the wrong kind";
  if o = WR then
    for s: sect_t do
      if rq[r].m[s] & acked[rq[r].ln][s] < rq[r].ver then
        acked[rq[r].ln][s] := rq[r].ver;
      endif;
    endfor;
  endif;
  if o = RD then
    for s: sect_t do
      if rq[r].m[s] then
        assert rq[r].rdata[s] >= rq[r].lb[s] "stale read";
      endif;
    endfor;
  endif;
  if o = ACQ & rq[r].after_rel then
    rq[r].synced[rq[r].sc] := true;
  endif;
  if o = DRP then
    for s: sect_t do
      if rq[r].m[s] then
        -- a failed earlier write of the line is reported through the table alone
        assert fwt[rq[r].ln] | mem[rq[r].ln][s] >= rq[r].dfl[s]
          "drop answered before memory holds the line's writes";
        if dlb[rq[r].ln][s] < rq[r].dfl[s] then dlb[rq[r].ln][s] := rq[r].dfl[s]; endif;
      endif;
    endfor;
  endif;
  finish(r);
end;

procedure queue(r: req_t; w: wake_t);
begin
  rq[r].ph := R_QUEUED;
  rq[r].wake := w;
  undefine rq[r].went;
  undefine rq[r].wreq;
end;

procedure queue_named(r: req_t; e: ent_t);
begin
  queue(r, W_NAMED);
  rq[r].went := e;
end;

procedure add_target(e: ent_t; r: req_t);
begin
  ent[e].tgt[ent[e].nt] := r;
  ent[e].nt := ent[e].nt + 1;
  rq[r].ph := R_TARGET;
  undefine rq[r].wake;
  undefine rq[r].went;
  undefine rq[r].wreq;
end;

procedure clear_entry(e: ent_t);
begin
  undefine ent[e];
  ent[e].v := false;
end;

procedure clear_wb(w: wb_t);
begin
  undefine wb[w];
  wb[w].v := false;
  for x: wb_t do
    if wb[x].v then wb[x].prior[w] := false; endif;
  endfor;
end;

-- order a new write buffer entry of line l behind the live ones
procedure link_wb(w: wb_t; l: line_t);
begin
  wb[w].behind := exists x: wb_t do x != w & wb[x].v & wb[x].ln = l endexists;
  for x: wb_t do
    wb[w].prior[x] := x != w & wb[x].v & wb[x].ln = l;
  endfor;
end;

-- the entry has sectors to write; a drop's entry may have none, and then it
-- only waits for the older writes of its line and is no write of its own
function wb_writes(w: wb_t): boolean;
begin
  return exists s: sect_t do wb[w].m[s] endexists;
end;

-- a write of line l still waits for its B
function wb_live(l: line_t): boolean;
begin
  return exists w: wb_t do wb[w].v & wb[w].ln = l & wb_writes(w) endexists;
end;

-- a write of line l that waits for its B holds one of the sectors
function wb_holds(l: line_t; m: mask_t): boolean;
begin
  return exists x: wb_t do wb[x].v & wb[x].ln = l & overlap(wb[x].m, m) endexists;
end;

-- no newer write of its line waits for its B
function wb_newest(w: wb_t): boolean;
begin
  return !exists x: wb_t do wb[x].v & wb[x].ln = wb[w].ln & wb[x].prior[w] & wb_writes(x) endexists;
end;

-- the sectors of entry e that write w does not hold
function rest_of(e: ent_t; w: wb_t): mask_t;
var m: mask_t;
begin
  for s: sect_t do
    m[s] := ent[e].fetch[s] & !wb[w].m[s];
  endfor;
  return m;
end;

-- the sectors of entry e still to be read from memory
function unread(e: ent_t): mask_t;
var m: mask_t;
begin
  for s: sect_t do
    m[s] := ent[e].fetch[s] & !ent[e].fwd[s];
  endfor;
  return m;
end;

-- close every open entry of the line and scope
procedure close_same(l: line_t; sc: scope_t);
begin
  for e: ent_t do
    if ent[e].v & ent[e].ln = l & ent[e].sc = sc then
      ent[e].closed := true;
    endif;
  endfor;
end;

-- a new entry; the caller fills in fetch, have and data
procedure new_entry(e: ent_t; r: req_t; l: line_t; al: boolean; sc: scope_t; cl: boolean);
begin
  undefine ent[e];
  ent[e].v := true;
  ent[e].ln := l;
  ent[e].alloc := al;
  ent[e].sc := sc;
  ent[e].ep := G;
  ent[e].closed := cl;
  ent[e].sup := false;
  ent[e].st := E_NEW;
  ent[e].fb := !al;
  ent[e].part := false;
  ent[e].err := false;
  ent[e].nt := 0;
  for s: sect_t do
    ent[e].fwd[s] := false;
    ent[e].fetch[s] := false;
    ent[e].have[s] := false;
    ent[e].wt[s] := false;
  endfor;
  for x: req_t do
    ent[e].wait[x] := false;
    ent[e].older[x] := false;
  endfor;
  for w: wb_t do
    ent[e].wbseen[w] := false;
  endfor;
  add_target(e, r);
end;

-- a read of sector s at a queued write blocks (the write-first rule)
function write_queued(r: req_t): boolean;
begin
  return exists x: req_t do
    x != r & rq[x].ph = R_QUEUED & rq[x].op = WR & rq[x].wake = W_NAMED &
    rq[x].ln = rq[r].ln & overlap(rq[x].m, rq[r].m)
  endexists;
end;

-- ORDERING POINT

procedure do_read(r: req_t);
var l: line_t;
    sc: scope_t;
    hit: boolean;
    found: boolean;
    ok: boolean;
    e: ent_t;
    nsc: scope_t;
    wx: req_t;
begin
  l := rq[r].ln;
  sc := rq[r].sc;

  -- a poisoned sector
  if cache[l].pres & exists s: sect_t do rq[r].m[s] & cache[l].vld[s] & cache[l].psn[s] endexists then
    respond_error(r, RD);
    return;
  endif;

  -- hit
  hit := true;
  for s: sect_t do
    if rq[r].m[s] then
      if rq[r].pol = UC then
        if !(cache[l].pres & cache[l].vld[s] & cache[l].dty[s]) then hit := false; endif;
      else
        if !fresh(l, s, sc) then hit := false; endif;
      endif;
    endif;
  endfor;
  if hit then
    for s: sect_t do
      if rq[r].m[s] then rq[r].rdata[s] := cache[l].val[s]; else undefine rq[r].rdata[s]; endif;
    endfor;
    respond(r, RD);
    return;
  endif;

  -- behind a queued write of the same sectors
  if WRITE_FIRST = 1 & write_queued(r) then
    for x: req_t do
      if x != r & rq[x].ph = R_QUEUED & rq[x].op = WR & rq[x].wake = W_NAMED &
         rq[x].ln = l & overlap(rq[x].m, rq[r].m) then
        wx := x;
      endif;
    endfor;
    queue(r, W_WRITE);
    rq[r].wreq := wx;
    return;
  endif;

  -- a miss on a line in the failed-write table
  if fwt[l] then
    respond_error(r, RD);
    return;
  endif;

  -- merge
  found := false;
  for x: ent_t do
    if !found & ent[x].v & ent[x].ln = l & !ent[x].closed & !filled(x) & ent[x].sc >= sc &
       ent[x].alloc = allocating(rq[r].pol) & rq[r].pol != UC then
      ok := true;
      for s: sect_t do
        if rq[r].m[s] then
          if ent[x].alloc then
            if !ent[x].fetch[s] & !fresh(l, s, sc) then ok := false; endif;
          elsif !ent[x].fetch[s] & !ent[x].have[s] & (ent[x].st != E_NEW | ent[x].part) then
            ok := false;
          endif;
        endif;
      endfor;
      if ok then found := true; e := x; endif;
    endif;
  endfor;
  if found then
    if !ent[e].alloc then
      for s: sect_t do
        if rq[r].m[s] & !ent[e].have[s] then ent[e].fetch[s] := true; endif;
      endfor;
    endif;
    add_target(e, r);
    return;
  endif;

  -- no new entry over pending write targets
  for x: ent_t do
    if ent[x].v & ent[x].ln = l & overlap(ent[x].wt, ent[x].wt) then
      if allocating(rq[r].pol) | overlap(ent[x].wt, rq[r].m) then
        queue_named(r, x);
        return;
      endif;
    endif;
  endfor;

  -- allocate
  if !free_entry() then
    queue(r, W_ENTRY);
    return;
  endif;
  for x: ent_t do
    if !ent[x].v then e := x; endif;
  endfor;

  if allocating(rq[r].pol) then
    nsc := sc;
    if cache[l].pres & exists s: sect_t do cache[l].vld[s] endexists &
       (cache[l].sc = DIE | cache[l].ep = G) & cache[l].sc > sc then
      nsc := cache[l].sc;
    endif;
    if CLOSE_SAME = 1 then close_same(l, nsc); endif;
    if !cache[l].pres then
      cache[l].pres := true;
      cache[l].sc := DIE;
      cache[l].ep := G;
      for s: sect_t do
        cache[l].vld[s] := false;
        cache[l].dty[s] := false;
        cache[l].psn[s] := false;
        undefine cache[l].val[s];
      endfor;
    endif;
    new_entry(e, r, l, true, nsc, false);
    for s: sect_t do
      ent[e].fetch[s] := !fresh(l, s, nsc);
    endfor;
    if SUPERSEDE = 1 then
      for x: ent_t do
        if x != e & ent[x].v & ent[x].ln = l & ent[x].alloc & !filled(x) then
          -- an entry superseded before has no array writes left to take over
          for s: sect_t do
            if ent[x].fetch[s] & !ent[e].fetch[s] & !ent[x].sup then
              if SUP_UNION = 1 then
                ent[e].fetch[s] := true;
              else
                error "superseding entry does not fetch a sector of the older entry";
              endif;
            endif;
          endfor;
          ent[x].sup := true;
          ent[x].fb := true;
        endif;
      endfor;
    endif;
  else
    if CLOSE_SAME = 1 then close_same(l, sc); endif;
    new_entry(e, r, l, false, sc, rq[r].pol = UC);
    for s: sect_t do
      if rq[r].m[s] then
        if (rq[r].pol = UC & cache[l].pres & cache[l].vld[s] & cache[l].dty[s]) |
           (rq[r].pol = ST & fresh(l, s, sc)) then
          ent[e].have[s] := true;
          ent[e].data[s] := cache[l].val[s];
        else
          ent[e].fetch[s] := true;
        endif;
      endif;
    endfor;
  endif;

  -- ghost: a newer read passed a queued write
  for x: req_t do
    if x != r & rq[x].ph = R_QUEUED & rq[x].op = WR & rq[x].wake = W_NAMED & rq[r].after[x] &
       rq[x].ln = l & overlap(rq[x].m, rq[r].m) & rq[x].ovt < 2 then
      rq[x].ovt := rq[x].ovt + 1;
    endif;
  endfor;
end;

-- the entry that blocks a write, if any
function write_blocker(r: req_t; var e: ent_t): boolean;
var l: line_t;
begin
  l := rq[r].ln;
  for x: ent_t do
    if ent[x].v & ent[x].ln = l then
      if ent[x].alloc & !ent[x].sup & !filled(x) & overlap(ent[x].fetch, rq[r].m) then
        e := x; return true;
      endif;
      if ent[x].alloc & !ent[x].fb then
        for t: tidx_t do
          if t < ent[x].nt then
            if rq[ent[x].tgt[t]].op = RD & overlap(rq[ent[x].tgt[t]].m, rq[r].m) then
              e := x; return true;
            endif;
          endif;
        endfor;
      endif;
      if ent[x].sup & SUP_ARRAY = 1 then
        -- superseded targets still read unfetched sectors from the array
        for t: tidx_t do
          if t < ent[x].nt then
            if rq[ent[x].tgt[t]].op = RD & overlap(rq[ent[x].tgt[t]].m, rq[r].m) then
              e := x; return true;
            endif;
          endif;
        endfor;
      endif;
      if !ent[x].alloc & NA_WAIT = 1 & (overlap(ent[x].fetch, rq[r].m) | overlap(ent[x].have, rq[r].m)) then
        e := x; return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- no read target of any pending entry of the line covers the sectors
function no_read_cover(r: req_t): boolean;
begin
  return !exists x: ent_t do
    ent[x].v & ent[x].ln = rq[r].ln &
    exists t: tidx_t do
      t < ent[x].nt & rq[ent[x].tgt[t]].op = RD & overlap(rq[ent[x].tgt[t]].m, rq[r].m)
    endexists
  endexists;
end;

procedure do_write(r: req_t);
var l: line_t;
    e: ent_t;
    w: wb_t;
    blocked: boolean;
    merged: boolean;
begin
  l := rq[r].ln;
  blocked := write_blocker(r, e);

  if blocked then
    -- join the newest allocating entry as a write target
    merged := false;
    if rq[r].pol = WB & no_read_cover(r) then
      for x: ent_t do
        if !merged & ent[x].v & ent[x].ln = l & ent[x].alloc & !ent[x].sup & !filled(x) &
           overlap(ent[x].fetch, rq[r].m) then
          merged := true;
          e := x;
        endif;
      endfor;
      -- every blocker must be that entry
      if merged then
        for x: ent_t do
          if x != e & ent[x].v & ent[x].ln = l then
            if !ent[x].alloc & NA_WAIT = 1 & (overlap(ent[x].fetch, rq[r].m) | overlap(ent[x].have, rq[r].m)) then
              merged := false;
            endif;
          endif;
        endfor;
      endif;
    endif;
    if !merged then
      queue_named(r, e);
      return;
    endif;
    nextv[l] := nextv[l] + 1;
    rq[r].ver := nextv[l];
    for s: sect_t do
      if rq[r].m[s] then
        if ent[e].fetch[s] then
          ent[e].wt[s] := true;
        else
          cache[l].vld[s] := true;
          cache[l].dty[s] := true;
          cache[l].psn[s] := false;
        endif;
        cache[l].val[s] := rq[r].ver;
      endif;
    endfor;
    add_target(e, r);
    return;
  endif;

  if rq[r].pol != WB & !free_wb() then
    queue(r, W_WB);
    return;
  endif;

  nextv[l] := nextv[l] + 1;
  rq[r].ver := nextv[l];

  if rq[r].pol = WB then
    if !cache[l].pres then
      cache[l].pres := true;
      cache[l].sc := DIE;
      cache[l].ep := G;
      for s: sect_t do
        cache[l].vld[s] := false;
        cache[l].dty[s] := false;
        cache[l].psn[s] := false;
        undefine cache[l].val[s];
      endfor;
    endif;
    for s: sect_t do
      if rq[r].m[s] then
        cache[l].vld[s] := true;
        cache[l].dty[s] := true;
        cache[l].psn[s] := false;
        cache[l].val[s] := rq[r].ver;
      endif;
    endfor;
  else
    if cache[l].pres then
      for s: sect_t do
        if rq[r].m[s] & cache[l].vld[s] then
          cache[l].val[s] := rq[r].ver;
          cache[l].psn[s] := false;
        endif;
      endfor;
    endif;
    for x: wb_t do
      if !wb[x].v then w := x; endif;
    endfor;
    wb[w].v := true;
    wb[w].ln := l;
    wb[w].m := rq[r].m;
    for s: sect_t do
      if rq[r].m[s] then wb[w].val[s] := rq[r].ver; else undefine wb[w].val[s]; endif;
    endfor;
    wb[w].counted := true;
    wb[w].req := r;
    wb[w].drop := false;
    link_wb(w, l);
    rq[r].wcnt := rq[r].wcnt + 1;
    if NA_CLOSE = 1 then
      for x: ent_t do
        if ent[x].v & ent[x].ln = l & !ent[x].alloc & (overlap(ent[x].fetch, rq[r].m) | overlap(ent[x].have, rq[r].m)) then
          ent[x].closed := true;
        endif;
      endfor;
    endif;
  endif;
  respond(r, WR);
end;

-- the entry a drop waits for, if any
function drop_blocker(r: req_t; var e: ent_t): boolean;
begin
  for x: ent_t do
    if ent[x].v & ent[x].ln = rq[r].ln then
      if DROP_WAIT_LINE = 1 then
        e := x; return true;
      endif;
      if !filled(x) & overlap(ent[x].fetch, rq[r].m) | overlap(ent[x].wt, rq[r].m) then
        e := x; return true;
      endif;
      if ent[x].alloc & !ent[x].sup &
         exists t: tidx_t do
           t < ent[x].nt & rq[ent[x].tgt[t]].op = RD & overlap(rq[ent[x].tgt[t]].m, rq[r].m)
         endexists then
        e := x; return true;
      endif;
    endif;
  endfor;
  return false;
end;

procedure do_drop(r: req_t);
var l: line_t;
    e: ent_t;
    w: wb_t;
begin
  l := rq[r].ln;
  if drop_blocker(r, e) then
    queue_named(r, e);
    return;
  endif;
  if !free_wb() then
    queue(r, W_WB);
    return;
  endif;
  for x: wb_t do
    if !wb[x].v then w := x; endif;
  endfor;
  wb[w].v := true;
  wb[w].ln := l;
  for s: sect_t do
    wb[w].m[s] := rq[r].m[s] & dirty(l, s);
    if wb[w].m[s] then wb[w].val[s] := cache[l].val[s]; else undefine wb[w].val[s]; endif;
  endfor;
  wb[w].counted := true;
  wb[w].req := r;
  wb[w].drop := true;
  link_wb(w, l);
  rq[r].wcnt := rq[r].wcnt + 1;
  if cache[l].pres then
    for s: sect_t do
      if rq[r].m[s] then
        cache[l].vld[s] := false;
        cache[l].dty[s] := false;
        cache[l].psn[s] := false;
        undefine cache[l].val[s];
      endif;
    endfor;
  endif;
  rq[r].ph := R_DROPWAIT;
  undefine rq[r].wake;
  undefine rq[r].went;
  undefine rq[r].wreq;
end;

procedure do_acquire(r: req_t);
var sc: scope_t;
    n: fcnt_t;
begin
  sc := rq[r].sc;
  for e: ent_t do
    if ent[e].v & ent[e].sc >= sc then
      ent[e].closed := true;
    endif;
  endfor;
  if sc >= DEVICE then
    G := G + 1;
  endif;
  n := 0;
  for e: ent_t do
    if ent[e].v & !filled(e) & ent[e].sc >= sc then
      ent[e].older[r] := true;
      ent[e].wait[r] := true;
      n := n + 1;
    endif;
  endfor;
  if n = 0 then
    respond(r, ACQ);
  else
    fcnt[r] := n;
    rq[r].ph := R_FENCE;
  endif;
end;

procedure do_release(r: req_t);
begin
  if rq[r].wcnt = 0 then
    respond(r, REL);
  else
    rq[r].ph := R_RELWAIT;
  endif;
end;

procedure t2(r: req_t);
begin
  switch rq[r].op
  case RD: do_read(r);
  case WR: do_write(r);
  case ACQ: do_acquire(r);
  case REL: do_release(r);
  case DRP: do_drop(r);
  endswitch;
end;

function wake_ready(r: req_t): boolean;
begin
  switch rq[r].wake
  case W_ENTRY: return free_entry();
  case W_WB: return free_wb();
  case W_NAMED: return !ent[rq[r].went].v;
  case W_WRITE: return rq[rq[r].wreq].ph != R_QUEUED;
  endswitch;
  return false;
end;

-- RESET

ruleset p0: pol_t; p1: pol_t; rs: scope_t do
startstate "reset"
begin
  undefine rq;
  for r: req_t do
    rq[r].ph := R_IDLE;
    rq[r].wcnt := 0;
    for s: scope_t do rq[r].synced[s] := false; endfor;
  endfor;
  for e: ent_t do clear_entry(e); endfor;
  for r: req_t do fcnt[r] := 0; endfor;
  undefine wb;
  for w: wb_t do wb[w].v := false; endfor;
  errs := WB_ERRORS;
  for l: line_t do
    fwt[l] := false;
    undefine cache[l];
    cache[l].pres := false;
    for s: sect_t do
      mem[l][s] := 0;
      acked[l][s] := 0;
      dlb[l][s] := 0;
    endfor;
    nextv[l] := 0;
  endfor;
  G := 0;
  pol[0] := p0;
  pol[1] := p1;
  pch := P_NONE;
  undefine pch_ln;
  pch_left := POLICY_CHANGES;
  rw_pc := 0;
  rw_sc := rs;
  undefine rw_ver;
  left := OPS;
  tick := false;
  assume rs != DIE;
  assume CONFIG != 1 | p0 = WT & p1 = WT;
  assume CONFIG != 2 | (p0 = ST | p0 = UC) & p1 = WT;
  assume CONFIG != 3 | p0 = WB & p1 = WT;
  assume CONFIG != 4 | p0 = UC & p1 = WT;
end;
endruleset;

-- REQUESTERS

function acq_pending(): 0..NREQ;
var n: 0..NREQ;
begin
  n := 0;
  for x: req_t do
    if (rq[x].ph = R_IN | rq[x].ph = R_QUEUED) & rq[x].op = ACQ then
      if rq[x].sc >= DEVICE then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

ruleset r: req_t; o: op_t; sc: scope_t; l: line_t; m0: boolean; m1: boolean do
  -- replays enter the pipeline ahead of new requests
  rule "issue"
    rq[r].ph = R_IDLE & left > 0 &
    !exists x: req_t do rq[x].ph = R_QUEUED & wake_ready(x) endexists &
    (m0 | m1) & (l = 0 | m0 & !m1 & CONFIG != 4) &
    (o = RD | o = WR | o = DRP | ((l = 0) & m0 & !m1)) &
    (o != DRP | DROPS = 1 & sc = DIE) &
    (o != WR | sc = DIE) &
    (o != REL | sc = DIE) &
    (o != ACQ | sc = DIE | G + acq_pending() < GMAX)
  ==>
  begin
    left := left - 1;
    rq[r].op := o;
    rq[r].sc := sc;
    rq[r].ln := l;
    rq[r].m[0] := m0;
    rq[r].m[1] := m1;
    rq[r].pol := pol[l];
    rq[r].ovt := 0;
    undefine rq[r].ver;
    undefine rq[r].rdata;
    for x: req_t do
      rq[r].after[x] := (x != r & busy(x));
      if x != r then rq[x].after[r] := false; endif;
    endfor;
    if o = ACQ | o = REL then
      undefine rq[r].ln;
      undefine rq[r].m;
      undefine rq[r].pol;
    endif;
    if o = WR | o = DRP then
      undefine rq[r].sc;
    endif;
    -- ghost bounds of a read
    undefine rq[r].lb;
    if o = RD then
      for s: sect_t do
        if m0 & s = 0 | m1 & s = 1 then
          rq[r].lb[s] := acked[l][s];
          if rq[r].lb[s] < dlb[l][s] then rq[r].lb[s] := dlb[l][s]; endif;
          if l = 0 & rw_pc = 2 then
            for a: scope_t do
              if rq[r].synced[a] & (READ_AT_ACQ = 1 & sc >= a | READ_AT_ACQ = 0 & sc >= rw_sc) &
                 rq[r].lb[s] < rw_ver then
                rq[r].lb[s] := rw_ver;
              endif;
            endfor;
          endif;
        endif;
      endfor;
    endif;
    -- a drop's answer bounds memory by the acknowledged writes and the remote release
    undefine rq[r].dfl;
    if o = DRP then
      for s: sect_t do
        if m0 & s = 0 | m1 & s = 1 then
          rq[r].dfl[s] := acked[l][s];
          if l = 0 & rw_pc = 2 & rq[r].dfl[s] < rw_ver then rq[r].dfl[s] := rw_ver; endif;
        endif;
      endfor;
    endif;
    undefine rq[r].after_rel;
    if o = ACQ then
      rq[r].after_rel := (rw_pc = 2 & sc >= rw_sc);
    endif;
    rq[r].ph := R_IN;
    t2(r);
  end;
endruleset;

ruleset r: req_t do
  rule "replay"
    rq[r].ph = R_QUEUED & wake_ready(r)
  ==>
  begin
    t2(r);
  end;

  rule "release done"
    rq[r].ph = R_RELWAIT & rq[r].wcnt = 0
  ==>
  begin
    respond(r, REL);
  end;

endruleset;

-- MSHR ENTRIES AND MEMORY

ruleset e: ent_t do
  -- A read with no write of its line outstanding.
  rule "AR issue"
    ent[e].v & ent[e].st = E_NEW & !ent[e].part & exists s: sect_t do ent[e].fetch[s] endexists &
    !wb_live(ent[e].ln) & !fwt[ent[e].ln]
  ==>
  begin
    for w: wb_t do
      ent[e].wbseen[w] := false;
    endfor;
    ent[e].st := E_AR;
  end;

  -- A read that reaches issue while its line is in the failed-write table, or
  -- that waited for the write that failed, completes as a failed fill.
  rule "AR refused"
    ent[e].v & ent[e].st = E_NEW & !ent[e].part & exists s: sect_t do ent[e].fetch[s] endexists &
    fwt[ent[e].ln]
  ==>
  begin
    ent[e].err := true;
    ent[e].st := E_R;
  end;

  -- The sectors not taken from the eviction are read once no write of the
  -- line that is still outstanding holds one of them.
  rule "AR of the other sectors"
    ent[e].v & ent[e].st = E_NEW & ent[e].part &
    (FWD_OTHERS = 0 | !wb_holds(ent[e].ln, unread(e)))
  ==>
  begin
    for w: wb_t do
      ent[e].wbseen[w] := wb[w].v & wb[w].ln = ent[e].ln & overlap(wb[w].m, unread(e));
    endfor;
    ent[e].st := E_AR;
  end;

  -- The newest outstanding write of the line is an eviction or a walk
  -- write-back that holds a fetched sector: those sectors are taken from it,
  -- and the others are read from memory without waiting for its B when no
  -- other outstanding write of the line holds one of them.
  ruleset w: wb_t do
    rule "forward from an eviction"
      FORWARD = 1 & ent[e].v & ent[e].st = E_NEW & !ent[e].part & !fwt[ent[e].ln] &
      wb[w].v & wb[w].ln = ent[e].ln & !wb[w].counted & !wb[w].drop & wb_newest(w) &
      overlap(ent[e].fetch, wb[w].m) &
      (FWD_OTHERS = 0 | !wb_holds(ent[e].ln, rest_of(e, w)))
    ==>
    begin
      for s: sect_t do
        if ent[e].fetch[s] & wb[w].m[s] then
          ent[e].data[s] := wb[w].val[s];
          ent[e].fwd[s] := true;
        endif;
      endfor;
      if exists s: sect_t do ent[e].fetch[s] & !ent[e].fwd[s] endexists then
        ent[e].part := true;
      else
        ent[e].st := E_R;
      endif;
    end;
  endruleset;

  rule "memory read"
    ent[e].v & ent[e].st = E_AR
  ==>
  begin
    for s: sect_t do
      if ent[e].fetch[s] & !ent[e].fwd[s] then ent[e].data[s] := mem[ent[e].ln][s]; endif;
    endfor;
    ent[e].st := E_R;
  end;

  rule "fill"
    ent[e].v & ent[e].st = E_R
  ==>
  var l: line_t;
  begin
    l := ent[e].ln;
    if ent[e].err then
      -- A failed fill poisons its sectors and writes no data, so the targets
      -- of other entries that read them from the array still find their bytes.
      if ent[e].alloc & !ent[e].fb then
        assert cache[l].pres "fill of an allocating entry without its way";
        for s: sect_t do
          if ent[e].fetch[s] then
            cache[l].vld[s] := true;
            cache[l].dty[s] := ent[e].wt[s];
            cache[l].psn[s] := true;
            if FAIL_ZEROES = 1 then cache[l].val[s] := 0; endif;
          endif;
        endfor;
        cache[l].sc := ent[e].sc;
        cache[l].ep := ent[e].ep;
      endif;
    elsif ent[e].alloc & !ent[e].fb then
      assert cache[l].pres "fill of an allocating entry without its way";
      for s: sect_t do
        if ent[e].fetch[s] then
          if ent[e].wt[s] then
            cache[l].vld[s] := true;
            cache[l].dty[s] := true;
            cache[l].psn[s] := false;
          elsif !(cache[l].vld[s] & cache[l].dty[s]) then
            cache[l].vld[s] := true;
            cache[l].dty[s] := false;
            cache[l].psn[s] := false;
            cache[l].val[s] := ent[e].data[s];
          endif;
        endif;
      endfor;
      cache[l].sc := ent[e].sc;
      cache[l].ep := ent[e].ep;
    endif;
    ent[e].st := E_WALK;
    ent[e].closed := true;
    for r: req_t do
      ent[e].older[r] := false;
      if ent[e].wait[r] then
        ent[e].wait[r] := false;
        assert fcnt[r] > 0 "fence counter underflow";
        fcnt[r] := fcnt[r] - 1;
        if fcnt[r] = 0 then
          assert !exists x: ent_t do ent[x].v & ent[x].older[r] endexists
            "acquire acknowledged while an older entry of its scope is unfilled";
          respond(r, ACQ);
        endif;
      endif;
    endfor;
  end;

  rule "walk"
    ent[e].v & ent[e].st = E_WALK & ent[e].nt > 0
  ==>
  var t: req_t;
      l: line_t;
  begin
    t := ent[e].tgt[0];
    l := ent[e].ln;
    assert rq[t].ph = R_TARGET "walk answers a requester that is not a target";
    if ent[e].err then
      respond_error(t, rq[t].op);
    elsif rq[t].op = RD then
      for s: sect_t do
        if rq[t].m[s] then
          if !ent[e].fb then
            assert cache[l].pres & cache[l].vld[s] "walk reads an invalid sector";
            rq[t].rdata[s] := cache[l].val[s];
          elsif ent[e].fetch[s] | ent[e].have[s] then
            rq[t].rdata[s] := ent[e].data[s];
          elsif SUP_ARRAY = 1 & ent[e].sup & cache[l].pres & cache[l].vld[s] then
            rq[t].rdata[s] := cache[l].val[s];
          else
            error "target needs a sector that its entry does not hold";
          endif;
        else
          undefine rq[t].rdata[s];
        endif;
      endfor;
      respond(t, RD);
    else
      respond(t, WR);
    endif;
    -- next target
    for i: tidx_t do
      if i + 1 < ent[e].nt then ent[e].tgt[i] := ent[e].tgt[i + 1]; endif;
    endfor;
    undefine ent[e].tgt[ent[e].nt - 1];
    ent[e].nt := ent[e].nt - 1;
    if ent[e].nt = 0 then
      clear_entry(e);
    endif;
  end;
endruleset;

ruleset w: wb_t do
  rule "memory write and B"
    wb[w].v & !wb[w].behind
  ==>
  var l: line_t;
  begin
    for s: sect_t do
      if wb[w].m[s] then
        assert wb[w].val[s] >= mem[wb[w].ln][s] "write to memory loses a newer write";
        mem[wb[w].ln][s] := wb[w].val[s];
      endif;
    endfor;
    l := wb[w].ln;
    if wb[w].counted then
      rq[wb[w].req].wcnt := rq[wb[w].req].wcnt - 1;
    endif;
    if wb[w].drop then
      assert rq[wb[w].req].ph = R_DROPWAIT "drop entry of a requester that waits for none";
      respond(wb[w].req, DRP);
    endif;
    clear_wb(w);
    for x: wb_t do
      if wb[x].v & wb[x].ln = l then wb[x].behind := false; endif;
    endfor;
  end;

  -- A BRESP error on an eviction or a walk write-back: memory keeps its old
  -- bytes and the line enters the failed-write table. Reads that wait for the
  -- write then fail at issue, and reads that took sectors from it keep them.
  rule "failed write-back"
    wb[w].v & !wb[w].behind & errs > 0 & !wb[w].counted & !wb[w].drop
  ==>
  var l: line_t;
  begin
    l := wb[w].ln;
    errs := errs - 1;
    fwt[l] := true;
    clear_wb(w);
    for x: wb_t do
      if wb[x].v & wb[x].ln = l then wb[x].behind := false; endif;
    endfor;
  end;
endruleset;

-- EVICTION

ruleset l: line_t do
  rule "evict"
    cache[l].pres &
    !exists e: ent_t do ent[e].v & ent[e].ln = l & ent[e].alloc endexists &
    (!exists s: sect_t do dirty(l, s) endexists | free_wb())
  ==>
  var w: wb_t;
  begin
    if exists s: sect_t do dirty(l, s) endexists then
      for x: wb_t do
        if !wb[x].v then w := x; endif;
      endfor;
      wb[w].v := true;
      wb[w].ln := l;
      for s: sect_t do
        wb[w].m[s] := dirty(l, s);
        if wb[w].m[s] then wb[w].val[s] := cache[l].val[s]; else undefine wb[w].val[s]; endif;
      endfor;
      wb[w].counted := false;
      wb[w].drop := false;
      undefine wb[w].req;
      link_wb(w, l);
      endif;
    undefine cache[l];
    cache[l].pres := false;
  end;
endruleset;

-- REGION POLICY

rule "leave write-back"
  pch_left > 0 & pol[0] = WB & pch = P_NONE
==>
begin
  pch_left := pch_left - 1;
  pol[0] := WT;
  pch_ln := 0;
  if POLICY_DRAIN = 1 then
    pch := P_DRAIN;
  else
    pch := P_DONE;
  endif;
end;

rule "policy drained"
  pch = P_DRAIN &
  !exists r: req_t do busy(r) & (rq[r].op = RD | rq[r].op = WR) & rq[r].ln = pch_ln & rq[r].pol = WB endexists
==>
begin
  pch := P_WALK;
end;

-- one dirty sector group per step, each to the write buffer
rule "policy walk"
  pch = P_WALK &
  (free_wb() | !exists s: sect_t do dirty(pch_ln, s) endexists)
==>
var l: line_t;
    w: wb_t;
begin
  l := pch_ln;
  if exists s: sect_t do dirty(l, s) endexists then
    if free_wb() then
      for x: wb_t do
        if !wb[x].v then w := x; endif;
      endfor;
      wb[w].v := true;
      wb[w].ln := l;
      for s: sect_t do
        wb[w].m[s] := dirty(l, s);
        if wb[w].m[s] then wb[w].val[s] := cache[l].val[s]; else undefine wb[w].val[s]; endif;
        cache[l].dty[s] := false;
      endfor;
      wb[w].counted := false;
      wb[w].drop := false;
      undefine wb[w].req;
      link_wb(w, l);
      endif;
  else
    if cache[l].pres then
      for s: sect_t do cache[l].dty[s] := false; endfor;
    endif;
    pch := P_WAITB;
  endif;
end;

rule "policy change done"
  pch = P_WAITB & !exists w: wb_t do wb[w].v & wb[w].ln = pch_ln endexists
==>
begin
  pch := P_DONE;
end;

-- REMOTE WRITER

rule "remote write and release"
  rw_pc = 0 & remote_ok(0) & nextv[0] < VMAX
==>
begin
  nextv[0] := nextv[0] + 1;
  for s: sect_t do mem[0][s] := nextv[0]; endfor;
  rw_ver := nextv[0];
  rw_pc := 2;
end;

-- QUIESCENT

function quiet(): boolean;
begin
  return forall r: req_t do rq[r].ph = R_IDLE endforall &
         forall e: ent_t do !ent[e].v endforall &
         forall w: wb_t do !wb[w].v endforall &
         (pch = P_NONE | pch = P_DONE);
end;

-- The finished state toggles a flag so that the deadlock check, which
-- flags a state whose every successor is itself, passes over it.
rule "quiet"
  quiet() & left = 0
==>
begin
  tick := !tick;
end;

-- PROPERTIES

invariant "at most one merge-open entry per line and scope"
  forall a: ent_t do forall b: ent_t do
    a = b | !(ent[a].v & ent[b].v & ent[a].ln = ent[b].ln & ent[a].sc = ent[b].sc &
              !ent[a].closed & !ent[b].closed & !filled(a) & !filled(b))
  endforall endforall;

invariant "no fill overtakes a write of its line"
  forall e: ent_t do
    !(ent[e].v & (ent[e].st = E_AR) &
      exists w: wb_t do ent[e].wbseen[w] & wb[w].v endexists)
  endforall;

function waiting(r: req_t): fcnt_t;
var n: fcnt_t;
begin
  n := 0;
  for e: ent_t do
    if ent[e].v then
      if ent[e].wait[r] then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

invariant "fence counter matches wait masks"
  forall r: req_t do fcnt[r] = waiting(r) endforall;

invariant "a queued write is passed by a bounded number of newer reads"
  forall r: req_t do
    rq[r].ph != R_QUEUED | rq[r].op != WR | rq[r].wake != W_NAMED | rq[r].ovt < OVERTAKE_MAX
  endforall;
