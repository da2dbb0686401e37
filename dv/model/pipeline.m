-- T1/T2 request pipeline of the slice, one rule firing per clock cycle.
--
-- Left out, and why:
--   * One set with one way, two lines in it, two sectors per line: the
--     smallest cache in which a miss must take a way from the other line.
--     The way starts empty or holding line 0.
--   * Line 0 is write-through and line 1 write-back. Line 1 is written and
--     read in sector 0 only, so it has dirty data, write targets and an
--     eviction without a second data line. No-allocate entries are covered
--     by the message-level model.
--   * A write-back write to an invalid sector is partial: it allocates an
--     entry with itself as the write target, whose fill merges around it.
--     Write targets and fill merges are kept per sector, so the version of a
--     written sector stands for the write's bytes and the fill's other bytes.
--   * Target table and fill buffer sizes, the response port arbitration and
--     the bank scheduler. Responses leave in the cycle they are made.
--   * The T2 hold for a free entry and the fairness credits. Admission is
--     first come.
--   * Epoch wrap and the scrubber: G counts to GMAX and never wraps.
--   * Errors, poison, the failed-write table and mode changes. Acquires
--     wait in scoped mode only.
--   * The replay queue's capacity and the port stage. Whether an acquire
--     that is not sure finds a queue place is chosen freely each cycle, and
--     there is no acknowledgment queue to wait for.
--   * Memory is one store. Memory reads and B are asynchronous to the
--     clock, which covers every latency; AR issue is in the cycle after
--     allocation unless the write buffer holds a write of the line. A fill
--     of both sectors has two beats, the first asynchronous as well.
--   * Each requester has one request outstanding, so with two requesters
--     no acquire is ever sent back for the fence slot. NREQ=3 reaches it.

const
  NREQ: 2;
  NLINE: 2;
  NSECT: 2;
  NENT: 2;
  NWB: 1;
  OPS: 3;          -- requests of all requesters together
  VMAX: 6;
  GMAX: 2;

  DIE: 0;
  DEVICE: 1;
  SYSTEM: 2;

  -- Bypass switches. 1 is the settled rule. 0 drops the bypass and
  -- reproduces a counterexample.
  FWD_EPOCH: 1;    -- 0: an epoch advance is not forwarded to lookups in T1 or T2
  FWD_S0: 1;       -- 0: tag changes in a lookup's S0 cycle are not forwarded
  FWD_FILL: 1;     -- 0: a fill completing in a fence's T2 cycle is not forwarded

  -- Superseding switches. 1 is the settled rule.
  SUP_CLOSE: 1;    -- 0: a superseded entry stays open to merges
  SUP_WAIT: 0;     -- 1: a read waits for a started fill or for write targets
                   -- on its line instead of superseding
  FB_ALL: 1;       -- 0: only the beats of a superseded or no-allocate entry go
                   -- to the fill buffer line
  SUP_WT: 1;       -- 0: the new entry does not take over the write-target
                   -- sectors of the entries it supersedes
  SUP_WT_COPY: 1;  -- 0: the supersede copy leaves out write-target sectors
  WAIT_SUP: 1;     -- 0: a write does not wait for the fill of a superseded entry
  WAIT_WT: 1;      -- 0: a write does not wait for the write targets of a
                   -- filled entry
  WT_HOLD: 1;      -- 0: an entry that handed its write targets over walks at
                   -- its own fill, before the line holds their bytes

  -- 1: the way may start with a clean valid sector next to an invalid one, a
  -- state that whole-line fills never leave behind
  START_PARTIAL: 1;

type
  scope_t: 0..2;
  req_t: scalarset(NREQ);
  line_t: 0..NLINE-1;
  sect_t: 0..NSECT-1;
  ent_t: scalarset(NENT);
  wb_t: 0..NWB-1;
  ver_t: 0..VMAX;
  epoch_t: 0..GMAX;
  ops_t: 0..OPS;
  tidx_t: 0..NREQ-1;
  rmask_t: array [req_t] of boolean;
  tcnt_t: 0..NREQ;
  fcnt_t: 0..NENT;
  wcnt_t: 0..NWB;

  op_t: enum { RD, WR, ACQ, REL };
  mask_t: array [sect_t] of boolean;
  vals_t: array [sect_t] of ver_t;

  rph_t: enum {
    R_IDLE,
    R_PORT,      -- presented, not yet accepted
    R_PIPE,      -- in S0 to T2
    R_QUEUED,    -- replay queue
    R_TARGET,
    R_FENCE,
    R_RELWAIT
  };

  wake_t: enum { W_ENTRY, W_NAMED, W_WB, W_FENCE };

  req_rec: record
    ph: rph_t;
    op: op_t;
    sc: scope_t;
    ln: line_t;
    m: mask_t;
    wake: wake_t;
    went: ent_t;
    ver: ver_t;
    lb: vals_t;              -- ghost
    after_rel: boolean;      -- ghost
    synced: array [scope_t] of boolean;  -- ghost
    wcnt: wcnt_t;
    sure: boolean;           -- entered S0 without needing a queue place
  end;

  -- the tag and freshness state of the set's one way
  way_rec: record
    tv: boolean;
    tag: line_t;
    vld: mask_t;
    dty: mask_t;
    sc: scope_t;
    ep: epoch_t;
  end;

  look_rec: record
    v: boolean;
    r: req_t;
    snap: way_rec;    -- tag RAM data read in S0
    fwd: boolean;     -- a change was forwarded to this lookup
    g1: epoch_t;      -- G of the T1 freshness compare
  end;

  est_t: enum { E_NEW, E_AR, E_R, E_WALK };

  ent_rec: record
    v: boolean;
    ln: line_t;
    sc: scope_t;
    ep: epoch_t;
    closed: boolean;
    sup: boolean;
    fetch: mask_t;
    st: est_t;
    started: boolean; -- the first of two beats has arrived
    data: vals_t;     -- R data
    fb: vals_t;       -- fill buffer line
    fbv: mask_t;      -- sectors written into the fill buffer line
    wt: mask_t;       -- write-target sectors, kept by its fill
    hold: boolean;    -- handed its write targets over, walks after succ
    succ: ent_t;      -- the superseding entry that took them
    nt: tcnt_t;
    tgt: array [tidx_t] of req_t;
    wait: boolean;    -- bit of the one fence slot
    older: array [req_t] of boolean;  -- ghost
    wbseen: array [wb_t] of boolean;  -- ghost: writes of the line live at AR issue
  end;

  wb_rec: record
    v: boolean;
    ln: line_t;
    m: mask_t;
    val: vals_t;
    ev: boolean;      -- eviction of dirty sectors, counted for no requester
    req: req_t;
  end;

var
  tick: boolean;
  left: ops_t;
  rq: array [req_t] of req_rec;
  t1: look_rec;
  t2: look_rec;
  way: way_rec;
  arr: vals_t;                        -- data of the way
  ent: array [ent_t] of ent_rec;
  unf: array [scope_t] of fcnt_t;     -- unfilled entries per scope
  fslot: boolean;                     -- the fence slot is taken
  fowner: req_t;
  fcnt: fcnt_t;
  wb: array [wb_t] of wb_rec;
  mem: array [line_t] of vals_t;
  nextv: array [line_t] of ver_t;
  acked: array [line_t] of vals_t;    -- ghost
  G: epoch_t;
  rw_done: boolean;
  rw_sc: scope_t;
  rw_ver: ver_t;

-- HELPERS

function overlap(a: mask_t; b: mask_t): boolean;
begin
  return exists s: sect_t do a[s] & b[s] endexists;
end;

function fresh_in(w: way_rec; l: line_t; s: sect_t; sc: scope_t; g: epoch_t): boolean;
begin
  if !w.tv then return false; endif;
  if w.tag != l | !w.vld[s] then return false; endif;
  return w.dty[s] | sc = DIE | (w.sc >= sc & w.ep = g);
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
  return rq[r].ph != R_IDLE & rq[r].ph != R_PORT;
end;

function filled(e: ent_t): boolean;
begin
  return ent[e].st = E_WALK;
end;

function first_fetched(e: ent_t): sect_t;
begin
  if ent[e].fetch[0] then return 0; endif;
  return 1;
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
  if o = ACQ & rq[r].after_rel then
    rq[r].synced[rq[r].sc] := true;
  endif;
  rq[r].ph := R_IDLE;
  undefine rq[r].op;
  undefine rq[r].sc;
  undefine rq[r].ln;
  undefine rq[r].m;
  undefine rq[r].wake;
  undefine rq[r].went;
  undefine rq[r].ver;
  undefine rq[r].lb;
  undefine rq[r].after_rel;
  undefine rq[r].sure;
end;

procedure read_data(r: req_t; d: vals_t);
begin
  for s: sect_t do
    if rq[r].m[s] then
      assert d[s] >= rq[r].lb[s] "stale read";
    endif;
  endfor;
  respond(r, RD);
end;

procedure queue(r: req_t; w: wake_t);
begin
  rq[r].ph := R_QUEUED;
  rq[r].wake := w;
  undefine rq[r].went;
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
end;

function wake_ready(r: req_t): boolean;
begin
  switch rq[r].wake
  case W_ENTRY: return free_entry();
  case W_WB: return free_wb();
  case W_NAMED: return !ent[rq[r].went].v;
  case W_FENCE: return !fslot;
  endswitch;
  return false;
end;

function candidate(r: req_t): boolean;
begin
  return rq[r].ph = R_PORT | (rq[r].ph = R_QUEUED & wake_ready(r));
end;

-- S0 ADMISSION

-- unfilled entries of scope sc or wider
function pending(sc: scope_t): fcnt_t;
var n: fcnt_t;
begin
  n := 0;
  for s: scope_t do
    if s >= sc then n := n + unf[s]; endif;
  endfor;
  return n;
end;

-- Only a read or a write can allocate an entry between S0 and T2.
function may_allocate(lk: look_rec): boolean;
begin
  if !lk.v then return false; endif;
  return rq[lk.r].op = RD | rq[lk.r].op = WR;
end;

function empty_at_port(r: req_t): boolean;
begin
  return rq[r].ph = R_PORT & rq[r].op = ACQ & pending(rq[r].sc) = 0;
end;

-- Sure: nothing ahead can make the wait non-empty before T2, so the
-- acquire needs no queue place. It is judged on the counts and stages at
-- the start of the cycle, before this cycle's T2 decision.
function sure_at_port(r: req_t): boolean;
begin
  return empty_at_port(r) & !may_allocate(t1) & !may_allocate(t2);
end;

function held_at_port(r: req_t): boolean;
begin
  return rq[r].ph = R_PORT & rq[r].op = ACQ & !sure_at_port(r);
end;

function port_fence(r: req_t; room: boolean; sure: rmask_t): boolean;
begin
  return rq[r].ph = R_PORT & (rq[r].op = REL | (rq[r].op = ACQ & (room | sure[r])));
end;

-- S0 priority: a fence at the port, then a replay, then the port. An acquire
-- that is not sure enters only with a queue place (room) and otherwise holds
-- the port. While it holds the port with an empty wait, S0 takes no replay,
-- so that T1 and T2 drain and the acquire enters sure.
function s0_allowed(r: req_t; room: boolean; empty: rmask_t; sure: rmask_t): boolean;
begin
  if port_fence(r, room, sure) then
    return true;
  endif;
  if exists x: req_t do port_fence(x, room, sure) endexists then
    return false;
  endif;
  if rq[r].ph = R_QUEUED then
    return wake_ready(r) & (room | !exists x: req_t do empty[x] & !sure[x] endexists);
  endif;
  if rq[r].ph = R_PORT & rq[r].op != ACQ then
    return !exists x: req_t do rq[x].ph = R_PORT & rq[x].op = ACQ endexists &
           !exists x: req_t do rq[x].ph = R_QUEUED & wake_ready(x) endexists;
  endif;
  return false;
end;

-- T2 DECISION
--
-- The lookup uses its S0 tag data and T1 freshness unless a change was
-- forwarded, in which case it sees the way and G as they are now.

-- Allocation of an entry on line l for read or write r. The caller has
-- checked the merge, the wait rules and a free entry.
procedure allocate(r: req_t; look: way_rec; g: epoch_t; var changed: boolean);
var l: line_t;
    view: way_rec;
    sc: scope_t;
    e: ent_t;
    nsc: scope_t;
    ours: boolean;
    wr: boolean;
    nw: wb_t;
begin
  l := rq[r].ln;
  view := look;
  wr := rq[r].op = WR;
  if wr then sc := DIE; else sc := rq[r].sc; endif;
  ours := view.tv & view.tag = l;
  for x: ent_t do
    if !ent[x].v then e := x; endif;
  endfor;

  nsc := sc;
  if ours & exists s: sect_t do view.vld[s] endexists &
     (view.sc = DIE | view.ep = g) & view.sc > sc then
    nsc := view.sc;
  endif;

  -- tag write; a dirty victim goes to the write buffer
  if ours then
    assert way.tv & way.tag = l "allocation on a way that holds another line";
  else
    assert !exists x: ent_t do ent[x].v & way.tv & ent[x].ln = way.tag endexists
      "victim way is pinned by a pending entry";
    if way.tv & exists s: sect_t do way.dty[s] endexists then
      for x: wb_t do
        if !wb[x].v then nw := x; endif;
      endfor;
      wb[nw].v := true;
      wb[nw].ln := way.tag;
      wb[nw].ev := true;
      undefine wb[nw].req;
      for s: sect_t do
        wb[nw].m[s] := way.dty[s];
        if way.dty[s] then wb[nw].val[s] := arr[s]; else undefine wb[nw].val[s]; endif;
      endfor;
    endif;
    way.tv := true;
    way.tag := l;
    for s: sect_t do
      way.vld[s] := false;
      way.dty[s] := false;
      undefine arr[s];
    endfor;
    way.sc := DIE;
    way.ep := G;
    view := way;
    changed := true;
  endif;

  -- close the open entries of the line and scope
  for x: ent_t do
    if ent[x].v & ent[x].ln = l & ent[x].sc = nsc then ent[x].closed := true; endif;
  endfor;

  undefine ent[e];
  ent[e].v := true;
  ent[e].ln := l;
  ent[e].sc := nsc;
  ent[e].ep := G;
  ent[e].closed := false;
  ent[e].sup := false;
  ent[e].hold := false;
  ent[e].st := E_NEW;
  ent[e].started := false;
  for s: sect_t do
    ent[e].fbv[s] := false;
    ent[e].wt[s] := wr & rq[r].m[s];
  endfor;
  ent[e].nt := 0;
  ent[e].wait := false;
  for x: req_t do ent[e].older[x] := false; endfor;
  for x: wb_t do ent[e].wbseen[x] := false; endfor;
  for s: sect_t do
    -- fetch what is not fresh at the entry's scope, by the lookup's view
    ent[e].fetch[s] := !fresh_in(view, l, s, nsc, g);
  endfor;
  add_target(e, r);
  unf[nsc] := unf[nsc] + 1;
  if wr then
    -- the write's bytes go into the way now, and its fill merges around them
    nextv[l] := nextv[l] + 1;
    rq[r].ver := nextv[l];
    for s: sect_t do
      if rq[r].m[s] then arr[s] := rq[r].ver; endif;
    endfor;
  endif;

  -- supersede older pending entries of the line. A newly superseded entry
  -- is closed and takes a copy of the valid sectors it does not fetch and
  -- of its write-target sectors; the new entry takes over its fetch and its
  -- write targets.
  for x: ent_t do
    if x != e & ent[x].v & ent[x].ln = l & !filled(x) then
      assert !wr "a write allocation supersedes";
      if !ent[x].sup then
        for s: sect_t do
          if (!ent[x].fetch[s] & way.vld[s]) | (SUP_WT_COPY = 1 & ent[x].wt[s]) then
            ent[x].fb[s] := arr[s];
            ent[x].fbv[s] := true;
          endif;
        endfor;
        if SUP_WT = 1 & exists s: sect_t do ent[x].wt[s] endexists then
          ent[x].hold := true;
          ent[x].succ := e;
        endif;
      endif;
      ent[x].sup := true;
      if SUP_CLOSE = 1 then ent[x].closed := true; endif;
      for s: sect_t do
        if ent[x].fetch[s] & !way.dty[s] then ent[e].fetch[s] := true; endif;
        if SUP_WT = 1 & ent[x].wt[s] then ent[e].wt[s] := true; endif;
      endfor;
    endif;
  endfor;
end;

procedure t2_read(var lk: look_rec; var changed: boolean);
var r: req_t;
    l: line_t;
    sc: scope_t;
    view: way_rec;
    fr: mask_t;
    hit: boolean;
    found: boolean;
    ok: boolean;
    e: ent_t;
    ours: boolean;
    g: epoch_t;
begin
  r := lk.r;
  l := rq[r].ln;
  sc := rq[r].sc;
  if lk.fwd then
    view := way;
    g := G;
  else
    view := lk.snap;
    g := lk.g1;
  endif;
  for s: sect_t do fr[s] := fresh_in(view, l, s, sc, g); endfor;
  ours := view.tv & view.tag = l;

  -- hit
  hit := true;
  for s: sect_t do
    if rq[r].m[s] & !fr[s] then hit := false; endif;
  endfor;
  if hit then
    for s: sect_t do
      if rq[r].m[s] then
        assert way.tv & way.tag = l & way.vld[s] "hit reads a way that does not hold its line";
      endif;
    endfor;
    read_data(r, arr);
    return;
  endif;

  -- merge
  found := false;
  for x: ent_t do
    if !found & ent[x].v & ent[x].ln = l & !ent[x].closed & !filled(x) & ent[x].sc >= sc then
      ok := true;
      for s: sect_t do
        if rq[r].m[s] & !ent[x].fetch[s] & !fr[s] then ok := false; endif;
      endfor;
      if ok then found := true; e := x; endif;
    endif;
  endfor;
  if found then
    add_target(e, r);
    return;
  endif;

  -- the rule before this release: wait for a started fill or write targets
  if SUP_WAIT = 1 then
    for x: ent_t do
      if ent[x].v & ent[x].ln = l & !ent[x].sup & !filled(x) &
         (ent[x].started | exists s: sect_t do ent[x].wt[s] endexists) then
        queue_named(r, x);
        return;
      endif;
    endfor;
  endif;
  if !free_entry() then
    queue(r, W_ENTRY);
    return;
  endif;
  if !ours & view.tv then
    -- victim: the other line, unless a pending entry pins the way
    for x: ent_t do
      if ent[x].v & ent[x].ln = view.tag then
        queue_named(r, x);
        return;
      endif;
    endfor;
    if exists s: sect_t do view.dty[s] endexists & !free_wb() then
      queue(r, W_WB);
      return;
    endif;
  endif;
  allocate(r, view, g, changed);
end;

-- The newest unfilled entry of line l that is not superseded, which takes
-- write targets.
function writer(l: line_t; var w: ent_t): boolean;
var found: boolean;
begin
  found := false;
  for x: ent_t do
    if ent[x].v & ent[x].ln = l & !ent[x].sup & !filled(x) then
      assert !found "two writers on one line";
      found := true;
      w := x;
    endif;
  endfor;
  return found;
end;

procedure t2_write(var lk: look_rec; var changed: boolean);
var r: req_t;
    l: line_t;
    view: way_rec;
    w: wb_t;
    x: ent_t;
    blk: boolean;
    rdhit: boolean;
    ours: boolean;
    g: epoch_t;
begin
  r := lk.r;
  l := rq[r].ln;
  if lk.fwd then
    view := way;
    g := G;
  else
    view := lk.snap;
    g := lk.g1;
  endif;
  ours := view.tv & view.tag = l;

  -- a pending fill, a read target or a write target of the sector
  blk := false;
  rdhit := false;
  for y: ent_t do
    if ent[y].v & ent[y].ln = l then
      if (!filled(y) & (WAIT_SUP = 1 | !ent[y].sup) & overlap(ent[y].fetch, rq[r].m)) |
         ((WAIT_WT = 1 | !filled(y)) & overlap(ent[y].wt, rq[r].m)) then
        blk := true;
        x := y;
      endif;
      if !ent[y].sup &
         exists t: tidx_t do t < ent[y].nt & rq[ent[y].tgt[t]].op = RD &
                             overlap(rq[ent[y].tgt[t]].m, rq[r].m) endexists then
        blk := true;
        rdhit := true;
        x := y;
      endif;
    endif;
  endfor;

  if l = 1 then
    -- write-back: join the line's writer as a write target, or wait. Bytes
    -- of a write target must not be readable before the writer's fill.
    if blk then
      if !rdhit & writer(l, x) &
         forall s: sect_t do !rq[r].m[s] | (ent[x].fetch[s] & !(ours & view.vld[s])) endforall then
        nextv[l] := nextv[l] + 1;
        rq[r].ver := nextv[l];
        for s: sect_t do
          if rq[r].m[s] then
            assert way.tv & way.tag = l "write target on a way that does not hold its line";
            arr[s] := rq[r].ver;
            ent[x].wt[s] := true;
          endif;
        endfor;
        add_target(x, r);
      else
        queue_named(r, x);
      endif;
      return;
    endif;
    if ours & forall s: sect_t do !rq[r].m[s] | view.vld[s] endforall then
      -- write hit
      nextv[l] := nextv[l] + 1;
      rq[r].ver := nextv[l];
      for s: sect_t do
        if rq[r].m[s] then
          assert way.tv & way.tag = l & way.vld[s] "write hit on a way that does not hold its line";
          arr[s] := rq[r].ver;
          way.dty[s] := true;
        endif;
      endfor;
      changed := true;
      respond(r, WR);
      return;
    endif;
    -- a partial write to an invalid sector allocates
    if !free_entry() then
      queue(r, W_ENTRY);
      return;
    endif;
    if !ours & view.tv then
      for y: ent_t do
        if ent[y].v & ent[y].ln = view.tag then
          queue_named(r, y);
          return;
        endif;
      endfor;
    endif;
    allocate(r, view, g, changed);
    return;
  endif;

  if blk then
    queue_named(r, x);
    return;
  endif;

  if !free_wb() then
    queue(r, W_WB);
    return;
  endif;

  nextv[l] := nextv[l] + 1;
  rq[r].ver := nextv[l];
  for s: sect_t do
    if rq[r].m[s] & view.tv & view.tag = l & view.vld[s] then
      assert way.tv & way.tag = l & way.vld[s] "write updates a way that does not hold its line";
      arr[s] := rq[r].ver;
    endif;
  endfor;
  -- a valid sector the stale view missed keeps old data
  for s: sect_t do
    if rq[r].m[s] & way.tv & way.tag = l & way.vld[s] then
      assert arr[s] = rq[r].ver "write misses a valid sector of its line";
    endif;
  endfor;
  for y: wb_t do
    if !wb[y].v then w := y; endif;
  endfor;
  wb[w].v := true;
  wb[w].ln := l;
  wb[w].m := rq[r].m;
  for s: sect_t do
    if rq[r].m[s] then wb[w].val[s] := rq[r].ver; else undefine wb[w].val[s]; endif;
  endfor;
  wb[w].ev := false;
  wb[w].req := r;
  rq[r].wcnt := rq[r].wcnt + 1;
  respond(r, WR);
end;

procedure t2_acquire(var lk: look_rec; var gmoved: boolean; fill_now: boolean; var fill_e: ent_t);
var r: req_t;
    sc: scope_t;
    n: fcnt_t;
    counted: boolean;
begin
  r := lk.r;
  sc := rq[r].sc;

  -- per-scope counts decide whether the wait is empty
  n := pending(sc);
  if FWD_FILL = 0 & fill_now then
    if ent[fill_e].sc >= sc then n := n + 1; endif;
  endif;
  if n > 0 & fslot then
    queue(r, W_FENCE);
    return;
  endif;

  for e: ent_t do
    if ent[e].v & ent[e].sc >= sc then ent[e].closed := true; endif;
  endfor;
  if sc >= DEVICE then
    G := G + 1;
    gmoved := true;
  endif;
  for e: ent_t do
    if ent[e].v & !filled(e) & ent[e].sc >= sc then
      ent[e].older[r] := true;
    endif;
  endfor;
  if n = 0 then
    respond(r, ACQ);
    return;
  endif;
  fslot := true;
  fowner := r;
  fcnt := n;
  for e: ent_t do
    counted := ent[e].v & ent[e].sc >= sc & !filled(e);
    if FWD_FILL = 0 & fill_now then
      -- the completing fill already passed its decrement
      if e = fill_e then counted := false; endif;
    endif;
    if counted then ent[e].wait := true; endif;
  endfor;
  rq[r].ph := R_FENCE;
end;

procedure t2_release(var lk: look_rec);
var r: req_t;
begin
  r := lk.r;
  if rq[r].wcnt = 0 then
    respond(r, REL);
  else
    rq[r].ph := R_RELWAIT;
  endif;
end;

-- FILL COMPLETION AND WALK

procedure fill(e: ent_t; var changed: boolean);
var l: line_t;
begin
  l := ent[e].ln;
  -- the beats after the first: the way unless superseded, and the fill
  -- buffer line, both around the write-target sectors
  for s: sect_t do
    if ent[e].fetch[s] & !(ent[e].started & s = first_fetched(e)) & !ent[e].wt[s] then
      if !ent[e].sup then
        assert way.tv & way.tag = l "fill of a way that does not hold its line";
        arr[s] := ent[e].data[s];
      endif;
      if FB_ALL = 1 | ent[e].sup then
        ent[e].fb[s] := ent[e].data[s];
        ent[e].fbv[s] := true;
      endif;
    endif;
  endfor;
  if !ent[e].sup then
    for s: sect_t do
      if ent[e].fetch[s] then way.vld[s] := true; endif;
      if ent[e].wt[s] then
        way.vld[s] := true;
        way.dty[s] := true;
      endif;
    endfor;
    way.sc := ent[e].sc;
    way.ep := ent[e].ep;
    changed := true;
  endif;
  undefine ent[e].started;
  ent[e].st := E_WALK;
  -- the line now holds the handed-over bytes, so the older entry may walk
  if !ent[e].hold then
    for x: ent_t do
      if ent[x].v then
        if ent[x].hold then
          if ent[x].succ = e then
            ent[x].hold := false;
            undefine ent[x].succ;
          endif;
        endif;
      endif;
    endfor;
  endif;
  ent[e].closed := true;
  unf[ent[e].sc] := unf[ent[e].sc] - 1;
  for r: req_t do ent[e].older[r] := false; endfor;
  if ent[e].wait then
    ent[e].wait := false;
    fcnt := fcnt - 1;
    if fcnt = 0 then
      assert !exists x: ent_t do ent[x].v & ent[x].older[fowner] endexists
        "acquire acknowledged while an older entry of its scope is unfilled";
      respond(fowner, ACQ);
      fslot := false;
      undefine fowner;
    endif;
  endif;
end;

procedure walk(e: ent_t);
var t: req_t;
    l: line_t;
    d: vals_t;
begin
  t := ent[e].tgt[0];
  l := ent[e].ln;
  assert rq[t].ph = R_TARGET "walk answers a requester that is not a target";
  if rq[t].op = WR then
    respond(t, WR);
  else
  for s: sect_t do
    if rq[t].m[s] then
      if ent[e].sup then
        assert ent[e].fbv[s] "superseded entry answers from a fill buffer sector never written";
        d[s] := ent[e].fb[s];
      else
        assert way.tv & way.tag = l & way.vld[s] "walk reads a way that does not hold its line";
        d[s] := arr[s];
      endif;
    else
      undefine d[s];
    endif;
  endfor;
  read_data(t, d);
  endif;
  for i: tidx_t do
    if i + 1 < ent[e].nt then ent[e].tgt[i] := ent[e].tgt[i + 1]; endif;
  endfor;
  undefine ent[e].tgt[ent[e].nt - 1];
  ent[e].nt := ent[e].nt - 1;
  if ent[e].nt = 0 then
    undefine ent[e];
    ent[e].v := false;
  endif;
end;

-- accept a request into S0
procedure accept(r: req_t; sure: boolean);
begin
  if rq[r].ph = R_PORT then
    -- ghost bounds at acceptance
    undefine rq[r].lb;
    if rq[r].op = RD then
      for s: sect_t do
        if rq[r].m[s] then
          rq[r].lb[s] := acked[rq[r].ln][s];
          if rq[r].ln = 0 & rw_done then
            for a: scope_t do
              if rq[r].synced[a] & rq[r].sc >= a & rq[r].lb[s] < rw_ver then
                rq[r].lb[s] := rw_ver;
              endif;
            endfor;
          endif;
        endif;
      endfor;
    endif;
    if rq[r].op = ACQ then
      rq[r].after_rel := rw_done & rq[r].sc >= rw_sc;
    endif;
  endif;
  rq[r].sure := sure;
  rq[r].ph := R_PIPE;
  undefine rq[r].wake;
  undefine rq[r].went;
end;

-- RESET

-- The way starts empty or holding line 0, fresh at some scope in epoch 0,
-- so that short runs reach the hazards.
ruleset rs: scope_t; ws: scope_t; v0: boolean; v1: boolean do
startstate "reset"
begin
  left := OPS;
  tick := false;
  undefine rq;
  for r: req_t do
    rq[r].ph := R_IDLE;
    rq[r].wcnt := 0;
    for s: scope_t do rq[r].synced[s] := false; endfor;
  endfor;
  undefine t1;
  t1.v := false;
  undefine t2;
  t2.v := false;
  undefine way;
  undefine arr;
  way.tv := v0 | v1;
  if way.tv then
    way.tag := 0;
    way.vld[0] := v0;
    way.vld[1] := v1;
    way.dty[0] := false;
    way.dty[1] := false;
    way.sc := ws;
    way.ep := 0;
    if v0 then arr[0] := 0; endif;
    if v1 then arr[1] := 0; endif;
  endif;
  undefine ent;
  for e: ent_t do ent[e].v := false; endfor;
  for s: scope_t do unf[s] := 0; endfor;
  fslot := false;
  undefine fowner;
  fcnt := 0;
  undefine wb;
  for w: wb_t do wb[w].v := false; endfor;
  for l: line_t do
    for s: sect_t do
      mem[l][s] := 0;
      acked[l][s] := 0;
    endfor;
    nextv[l] := 0;
  endfor;
  G := 0;
  rw_done := false;
  rw_sc := rs;
  undefine rw_ver;
  assume rs != DIE;
  assume !(v0 | v1) & ws = DIE | v0 & ws = DEVICE;
  assume START_PARTIAL = 1 | v0 = v1;
end;
endruleset;

-- REQUESTERS

function acq_pending(): 0..NREQ;
var n: 0..NREQ;
begin
  n := 0;
  for x: req_t do
    if (rq[x].ph = R_PORT | rq[x].ph = R_PIPE | rq[x].ph = R_QUEUED) & rq[x].op = ACQ then
      if rq[x].sc >= DEVICE then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

ruleset r: req_t; o: op_t; sc: scope_t; l: line_t; m0: boolean; m1: boolean do
  rule "present"
    rq[r].ph = R_IDLE & left > 0 &
    (m0 | m1) & (l = 0 | m0 & !m1) &
    (o = RD | o = WR | ((l = 0) & m0 & !m1)) &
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
    undefine rq[r].ver;
    undefine rq[r].lb;
    undefine rq[r].after_rel;
    if o = ACQ | o = REL then
      undefine rq[r].ln;
      undefine rq[r].m;
    endif;
    if o = WR | o = REL then
      undefine rq[r].sc;
    endif;
    rq[r].ph := R_PORT;
  end;
endruleset;

ruleset r: req_t do
  rule "release done"
    rq[r].ph = R_RELWAIT & rq[r].wcnt = 0
  ==>
  begin
    respond(r, REL);
  end;
endruleset;

-- CLOCK
--
-- Order inside a cycle: fill completion, walk, T2, then T1 and S0 move on.
-- T2 sees the fill and walk of its own cycle (forwarded).

function pipe_busy(): boolean;
begin
  return t1.v | t2.v |
         exists e: ent_t do ent[e].v & ent[e].st != E_AR endexists |
         exists r: req_t do candidate(r) endexists;
end;

function n_ready(): 0..NENT;
var n: 0..NENT;
begin
  n := 0;
  for e: ent_t do
    if ent[e].v then
      if ent[e].st = E_R then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- An entry that handed its write targets over walks only after the
-- superseding entry has filled, unless the switch drops the rule.
function walkable(e: ent_t): boolean;
begin
  if ent[e].st != E_WALK then return false; endif;
  return WT_HOLD = 0 | !ent[e].hold;
end;

function n_walk(): 0..NENT;
var n: 0..NENT;
begin
  n := 0;
  for e: ent_t do
    if ent[e].v then
      if walkable(e) then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function n_s0(room: boolean): 0..NREQ;
var n: 0..NREQ;
    empty: rmask_t;
    sure: rmask_t;
begin
  for r: req_t do
    empty[r] := empty_at_port(r);
    sure[r] := sure_at_port(r);
  endfor;
  n := 0;
  for r: req_t do
    if candidate(r) then
      if s0_allowed(r, room, empty, sure) then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- f: which ready fill completes (NENT: none); w: which entry walks;
-- s0: which allowed candidate enters S0; room: whether the replay queue has
-- a place for an acquire that is not sure. The walk never idles, and S0
-- leaves a candidate waiting only while an acquire holds the port.
ruleset f: 0..NENT; w: 0..NENT; s0: 0..NREQ; room: boolean do
  rule "clock"
    pipe_busy() &
    (f = NENT | f < n_ready()) &
    (n_walk() = 0 & w = NENT | w < n_walk()) &
    (room | exists x: req_t do held_at_port(x) endexists) &
    (s0 = NREQ & n_s0(room) = 0 | s0 < NREQ & s0 < n_s0(room))
  ==>
  var changed: boolean;
      gmoved: boolean;
      g0: epoch_t;
      way0: way_rec;
      fe: ent_t;
      fill_now: boolean;
      pick: req_t;
      picked: boolean;
      nl: look_rec;
      k: 0..NENT;
      j: 0..NREQ;
      empty: rmask_t;
      sure: rmask_t;
  begin
    changed := false;
    gmoved := false;
    g0 := G;
    way0 := way;
    fill_now := false;
    for r: req_t do
      empty[r] := empty_at_port(r);
      sure[r] := sure_at_port(r);
    endfor;

    -- fill completion: the f-th entry with R data
    if f < NENT then
      k := 0;
      for e: ent_t do
        if ent[e].v & ent[e].st = E_R then
          if k = f then fe := e; fill_now := true; endif;
          k := k + 1;
        endif;
      endfor;
      if fill_now then fill(fe, changed); endif;
    endif;

    -- walk: one target of the w-th filled entry
    if w < NENT then
      k := 0;
      for e: ent_t do
        if ent[e].v & ent[e].nt > 0 then
          if walkable(e) then
            if k = w then walk(e); endif;
            k := k + 1;
          endif;
        endif;
      endfor;
    endif;

    -- T2
    if t2.v then
      if changed then t2.fwd := true; endif;
      switch rq[t2.r].op
      case RD: t2_read(t2, changed);
      case WR: t2_write(t2, changed);
      case ACQ: t2_acquire(t2, gmoved, fill_now, fe);
      case REL: t2_release(t2);
      endswitch;
      undefine t2;
      t2.v := false;
    endif;

    -- T1: freshness compare on the S0 data with the G of this cycle
    if t1.v then
      t1.g1 := g0;
      if changed | (FWD_EPOCH = 1 & gmoved) then t1.fwd := true; endif;
      t2 := t1;
      undefine t1;
      t1.v := false;
    endif;

    -- AR issue, held while the write buffer has a write of the line
    for e: ent_t do
      if ent[e].v & ent[e].st = E_NEW &
         !exists x: wb_t do wb[x].v & wb[x].ln = ent[e].ln endexists then
        for x: wb_t do
          ent[e].wbseen[x] := wb[x].v & wb[x].ln = ent[e].ln;
        endfor;
        ent[e].st := E_AR;
      endif;
    endfor;

    -- S0: the s0-th allowed candidate; its tag read sees the start of this cycle
    if s0 < NREQ then
      j := 0;
      picked := false;
      for r: req_t do
        if candidate(r) & s0_allowed(r, room, empty, sure) then
          if j = s0 then pick := r; picked := true; endif;
          j := j + 1;
        endif;
      endfor;
      if picked then
        accept(pick, sure[pick]);
        undefine nl;
        nl.v := true;
        nl.r := pick;
        nl.snap := way0;
        nl.fwd := (FWD_S0 = 1 & changed);
        t1 := nl;
      endif;
    endif;
  end;
endruleset;

-- MEMORY

ruleset e: ent_t do
  rule "memory read"
    ent[e].v & ent[e].st = E_AR
  ==>
  begin
    for s: sect_t do
      if ent[e].fetch[s] then ent[e].data[s] := mem[ent[e].ln][s]; endif;
    endfor;
    ent[e].st := E_R;
  end;
endruleset;

-- The first of two beats: an entry that is not superseded writes it into the
-- way, a superseded one into its fill buffer line. The last beat is the fill
-- completion in the clock rule.
ruleset e: ent_t do
  rule "first beat"
    ent[e].v & ent[e].st = E_R & !ent[e].started &
    forall s: sect_t do ent[e].fetch[s] endforall
  ==>
  begin
    ent[e].started := true;
    if !ent[e].wt[0] then
      if !ent[e].sup then
        assert way.tv & way.tag = ent[e].ln "beat into a way that does not hold its line";
        arr[0] := ent[e].data[0];
      endif;
      if FB_ALL = 1 | ent[e].sup then
        ent[e].fb[0] := ent[e].data[0];
        ent[e].fbv[0] := true;
      endif;
    endif;
  end;
endruleset;

ruleset x: wb_t do
  rule "memory write and B"
    wb[x].v
  ==>
  begin
    for s: sect_t do
      if wb[x].m[s] then
        assert wb[x].val[s] >= mem[wb[x].ln][s] "write to memory loses a newer write";
        mem[wb[x].ln][s] := wb[x].val[s];
      endif;
    endfor;
    if !wb[x].ev then
      rq[wb[x].req].wcnt := rq[wb[x].req].wcnt - 1;
    endif;
    undefine wb[x];
    wb[x].v := false;
  end;
endruleset;

rule "remote write and release"
  !rw_done & nextv[0] < VMAX &
  !exists x: wb_t do wb[x].v & wb[x].ln = 0 endexists
==>
begin
  nextv[0] := nextv[0] + 1;
  for s: sect_t do mem[0][s] := nextv[0]; endfor;
  rw_ver := nextv[0];
  rw_done := true;
end;

-- QUIESCENT

function quiet(): boolean;
begin
  return forall r: req_t do rq[r].ph = R_IDLE endforall &
         forall e: ent_t do !ent[e].v endforall &
         forall x: wb_t do !wb[x].v endforall &
         !t1.v & !t2.v;
end;

-- The finished state toggles a flag so that the deadlock check, which
-- flags a state whose every successor is itself, passes over it.
-- The newest acknowledged write of every sector is in the way or in memory.
function holds_acked(): boolean;
begin
  return forall l: line_t do forall s: sect_t do
    (way.tv & way.tag = l & way.vld[s] & arr[s] >= acked[l][s]) |
    (!(way.tv & way.tag = l & way.dty[s]) & mem[l][s] >= acked[l][s])
  endforall endforall;
end;

rule "quiet"
  quiet() & left = 0
==>
begin
  assert holds_acked() "an acknowledged write is lost";
  tick := !tick;
end;

-- PROPERTIES

function unfilled(sc: scope_t): fcnt_t;
var n: fcnt_t;
begin
  n := 0;
  for e: ent_t do
    if ent[e].v then
      if !filled(e) & ent[e].sc = sc then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function waiting(): fcnt_t;
var n: fcnt_t;
begin
  n := 0;
  for e: ent_t do
    if ent[e].v then
      if ent[e].wait then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

invariant "per-scope counts match the MSHR table"
  forall s: scope_t do unf[s] = unfilled(s) endforall;

invariant "fence counter matches wait masks"
  fcnt = waiting();

invariant "at most one merge-open entry per line and scope"
  forall a: ent_t do forall b: ent_t do
    a = b | !(ent[a].v & ent[b].v & ent[a].ln = ent[b].ln & ent[a].sc = ent[b].sc &
              !ent[a].closed & !ent[b].closed & !filled(a) & !filled(b))
  endforall endforall;

invariant "a pending allocating entry holds its way"
  forall e: ent_t do
    !ent[e].v | ent[e].sup | filled(e) | (way.tv & way.tag = ent[e].ln)
  endforall;

invariant "no fill overtakes a write of its line"
  forall e: ent_t do
    !(ent[e].v & ent[e].st = E_AR & exists x: wb_t do ent[e].wbseen[x] & wb[x].v endexists)
  endforall;

invariant "an acknowledged write is in the way, the write buffer or memory"
  forall l: line_t do forall s: sect_t do
    (way.tv & way.tag = l & way.vld[s] & arr[s] >= acked[l][s]) |
    (!(way.tv & way.tag = l & way.dty[s]) & mem[l][s] >= acked[l][s]) |
    (exists x: wb_t do wb[x].v & wb[x].ln = l & wb[x].m[s] & wb[x].val[s] >= acked[l][s] endexists)
  endforall endforall;

invariant "a sure acquire is never sent back"
  forall r: req_t do rq[r].ph != R_QUEUED | !rq[r].sure endforall;

invariant "a sure acquire is answered at its T2"
  forall r: req_t do rq[r].ph != R_FENCE | !rq[r].sure endforall;
