-- ============================================================================
-- aks_update_protocol.m
-- Message-level model of hitless route update
-- ============================================================================
--
-- One first-level entry e of one VRF and two groups. The slot of stream 0
-- looks up address A, covered by a /28 (LONG), and the slot of stream 1
-- address B in the same /24 and outside it. The /16 (SHORT) covers both. The
-- group beats holding A and B are written separately. Every command overlaps
-- e, so the range hazard check lets one context run at a time, and one
-- context is modelled. Any write may get SLVERR, written or not.
--
-- Scope left out: each stream has one slot, because two slots in stream 0
-- did not finish within five minutes, so order inside one stream's slot ring
-- is not covered. The sequence numbers are modelled by their meaning (the set
-- of lookups taken before a quarantine push that have not yet retired), so
-- the 12-bit modular compare is left to the epoch tracker testbench. Read
-- errors are left out. The host keeps at most one route command and one
-- default-route command outstanding.

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  SLOTS0 : 1;                    -- completion slots of stream 0
  SLOTS1 : 1;                    -- completion slots of stream 1
  NLOOK  : SLOTS0 + SLOTS1;
  NGROUP : 2;
  QDEPTH : 2;                    -- quarantine FIFO entries
  CQDEPTH: 1;                    -- command FIFO entries
  WRITE_ERRORS : true;           -- any write may get SLVERR

type
  StreamId : 0..1;
  LookupId : 0..NLOOK-1;
  GroupId  : scalarset(NGROUP);
  QIndex   : 0..QDEPTH-1;
  QCount   : 0..QDEPTH;
  CqIndex  : 0..CQDEPTH-1;
  CqCount  : 0..CQDEPTH;
  GCount   : 0..NGROUP;

  Addr   : enum { ADDR_A, ADDR_B };
  Route  : enum { R_NONE, R_SHORT, R_LONG };
  Result : enum { RES_MISS, RES_DFLT, RES_SHORT, RES_LONG };
  ResultSet : array[Result] of boolean;

  -- First-level entry
  Entry : record
    ext   : boolean;
    route : Route;
    group : GroupId;
  end;

  -- Beats written or read by the context
  Beat : enum { BT_FL, BT_A, BT_B };

  Op : enum { OP_ADD_LONG, OP_DEL_LONG, OP_ADD_SHORT, OP_DEL_SHORT,
              OP_DFLT_ADD, OP_DFLT_DEL };

  Cmd : record
    op    : Op;
    cover_route : Route;
    retry : boolean;
  end;

  Code : enum { ST_OK, ST_NOT_FOUND, ST_NO_GROUP, ST_MEMORY_ERROR };

  LkState : enum { LK_IDLE, LK_FL, LK_GRP, LK_DONE };
  Lookup : record
    st    : LkState;
    addr  : Addr;
    group : GroupId;
    route : Route;
    ok    : ResultSet;
  end;

  ReadKind : enum { RD_FIRST, RD_GROUP };
  LkRead : record
    valid : boolean;
    kind  : ReadKind;
    group : GroupId;
    addr  : Addr;
  end;

  CxPhase : enum { CX_IDLE, CX_READ_E, CX_ALLOC, CX_FILL, CX_PTR, CX_RMW,
                   CX_COLL_RMW, CX_COLL_RSV, CX_COLL_WAIT, CX_COLL_PTR,
                   CX_REREAD, CX_DRAIN };
  Reread : enum { RR_PTR, RR_COLL };
  Context : record
    phase   : CxPhase;
    cmd     : Cmd;
    g       : GroupId;
    parent  : Route;
    err     : boolean;
    changed : boolean;
    deeper  : boolean;
    rsv     : boolean;
    reread  : Reread;
  end;

  IsPhase : enum { IS_IDLE, IS_WAIT_IDLE, IS_MARK };

  -- Group life as seen by the memory: G_LIVE from the pointer write on
  GState : enum { G_FREE, G_FILL, G_LIVE, G_QUAR };

  QEntry : record
    marker : boolean;
    group  : GroupId;
    wait   : array[LookupId] of boolean;
  end;

  Routes : record
    long  : boolean;
    short : boolean;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  -- Memory contents
  fl  : Entry;
  grp : array[GroupId] of array[Addr] of Route;

  -- Requests held by the memory
  lk_rd  : array[LookupId] of LkRead;
  cx_rd  : array[Beat] of boolean;
  cw_req : array[Beat] of boolean;
  cw_fl  : Entry;
  cw_grp : array[Addr] of Route;

  -- Lookups and their streams
  lk        : array[LookupId] of Lookup;
  alloc_pos : array[StreamId] of LookupId;
  rel_pos   : array[StreamId] of LookupId;

  -- Command FIFO, issue and context
  cq       : array[CqIndex] of Cmd;
  cq_count : CqCount;
  is_phase : IsPhase;
  is_cmd   : Cmd;
  cx       : Context;
  dflt_reg : boolean;

  -- Allocator and epoch tracker
  free      : array[GroupId] of boolean;
  free_cnt  : GCount;
  alloc_cnt : GCount;
  quar_cnt  : GCount;
  q         : array[QIndex] of QEntry;
  q_count   : QCount;
  q_rsv     : QCount;
  passed    : array[StreamId] of QCount;
  gstate    : array[GroupId] of GState;

  -- Host and reference
  draining  : boolean;
  h_routes  : Routes;
  h_dflt    : boolean;
  route_out : boolean;
  dflt_out  : boolean;
  retry_owed: boolean;
  retry_cmd : Cmd;
  ref       : Routes;
  ref_next  : Routes;
  route_busy: boolean;
  route_first: boolean;
  route_loose: boolean;
  ref_dflt  : boolean;
  dflt_next : boolean;
  dflt_busy : boolean;

-- ----------------------------------------------------------------------------
-- Streams
-- ----------------------------------------------------------------------------
function stream_base(s: StreamId): LookupId;
begin
  return s = 0 ? 0 : SLOTS0;
end;

function stream_slots(s: StreamId): LookupId;
begin
  return s = 0 ? SLOTS0 : SLOTS1;
end;

function stream_of(i: LookupId): StreamId;
begin
  return i < SLOTS0 ? 0 : 1;
end;

-- ----------------------------------------------------------------------------
-- Reference match
-- ----------------------------------------------------------------------------
function match(r: Routes; d: boolean; a: Addr): Result;
begin
  if a = ADDR_A & r.long then return RES_LONG; end;
  if r.short then return RES_SHORT; end;
  if d then return RES_DFLT; end;
  return RES_MISS;
end;

-- Results allowed for a lookup to address a in the current state. The host
-- applies its commands in push order, so while both kinds of command are in
-- progress only the states of that order exist. A route command that failed
-- and waits for its retry can fall either side of the default-route command.
procedure allow(var ok: ResultSet; a: Addr);
begin
  ok[match(ref, ref_dflt, a)] := true;
  if route_busy & (!dflt_busy | route_first | route_loose) then
    ok[match(ref_next, ref_dflt, a)] := true;
  end;
  if dflt_busy & (!route_busy | !route_first | route_loose) then
    ok[match(ref, dflt_next, a)] := true;
  end;
  if route_busy & dflt_busy then
    ok[match(ref_next, dflt_next, a)] := true;
  end;
end;

-- A hit is checked when its entry is read, and a lookup that read an invalid
-- entry keeps only the results that the default route can give
procedure trim(i: LookupId);
begin
  if lk[i].st = LK_DONE then
    undefine lk[i].ok[RES_LONG];
    undefine lk[i].ok[RES_SHORT];
    if lk[i].route != R_NONE then
      undefine lk[i].ok;
      undefine lk[i].addr;
    end;
  end;
end;

procedure widen_all();
begin
  for i: LookupId do
    if lk[i].st = LK_FL | lk[i].st = LK_GRP |
       (lk[i].st = LK_DONE & lk[i].route = R_NONE) then
      allow(lk[i].ok, lk[i].addr);
      trim(i);
    end;
  end;
end;

procedure lk_done(i: LookupId; r: Route);
begin
  switch r
  case R_LONG:
    assert lk[i].ok[RES_LONG] "result matches no route set during the lookup";
  case R_SHORT:
    assert lk[i].ok[RES_SHORT] "result matches no route set during the lookup";
  else
  end;
  lk[i].st := LK_DONE;
  lk[i].route := r;
  trim(i);
end;

procedure route_start(c: Cmd);
begin
  ref_next := ref;
  switch c.op
  case OP_ADD_LONG:  ref_next.long := true;
  case OP_DEL_LONG:  ref_next.long := false;
  case OP_ADD_SHORT: ref_next.short := true;
  case OP_DEL_SHORT: ref_next.short := false;
  else error "route_start: not a route command";
  end;
  route_busy := true;
  widen_all();
end;

-- ----------------------------------------------------------------------------
-- Table rules
-- ----------------------------------------------------------------------------
function depth_of(r: Route): 0..32;
begin
  switch r
  case R_NONE:  return 0;
  case R_SHORT: return 16;
  case R_LONG:  return 28;
  end;
end;

-- New value of a direct entry under command c
function apply_rule(c: Cmd; r: Route): Route;
begin
  switch c.op
  case OP_ADD_LONG:
    return R_LONG;
  case OP_ADD_SHORT:
    if r = R_NONE | depth_of(r) <= 16 then return R_SHORT; end;
    return r;
  case OP_DEL_LONG:
    if r = R_LONG then return c.cover_route; end;
    return r;
  case OP_DEL_SHORT:
    if r = R_SHORT then return c.cover_route; end;
    return r;
  else
    error "apply_rule: not a route command";
  end;
end;

-- ----------------------------------------------------------------------------
-- Allocator and epoch tracker
-- ----------------------------------------------------------------------------
procedure alloc_take(g: GroupId);
begin
  assert free[g] "allocator hands out a group that is not free";
  for i: LookupId do
    assert !(lk[i].st = LK_GRP & lk[i].group = g)
      "group reused while a lookup holds it";
  end;
  free[g] := false;
  free_cnt := free_cnt - 1;
  alloc_cnt := alloc_cnt + 1;
  gstate[g] := G_FILL;
end;

-- Return of a group that was never published
-- A free group reads as poison, which no route writes and the fill replaces
procedure poison(g: GroupId);
begin
  for a: Addr do
    grp[g][a] := R_LONG;
  end;
end;

procedure alloc_rw_free(g: GroupId);
begin
  assert !free[g] "double free";
  assert gstate[g] = G_FILL "free of a group that may be published";
  poison(g);
  free[g] := true;
  alloc_cnt := alloc_cnt - 1;
  free_cnt := free_cnt + 1;
  gstate[g] := G_FREE;
end;

procedure q_reserve();
begin
  assert q_count + q_rsv < QDEPTH "reservation without room";
  q_rsv := q_rsv + 1;
end;

procedure q_release();
begin
  assert q_rsv > 0 "release without reservation";
  q_rsv := q_rsv - 1;
end;

-- The entry waits for every lookup taken and not yet retired
procedure q_push_entry();
begin
  assert q_rsv > 0 "push without reservation";
  q_rsv := q_rsv - 1;
  for i: LookupId do
    q[q_count].wait[i] := lk[i].st != LK_IDLE;
  end;
  q_count := q_count + 1;
end;

procedure q_push_marker();
begin
  q[q_count].marker := true;
  q_push_entry();
end;

-- A quarantined group that no lookup holds can't be read until it is filled
-- again, so its contents are set to poison to merge equivalent states
procedure settle(g: GroupId);
begin
  if gstate[g] = G_QUAR &
     forall i: LookupId do !(lk[i].st = LK_GRP & lk[i].group = g) end then
    poison(g);
  end;
end;

procedure q_push_group(g: GroupId);
begin
  assert gstate[g] = G_LIVE "quarantine of a group that is not published";
  q[q_count].marker := false;
  q[q_count].group := g;
  alloc_cnt := alloc_cnt - 1;
  quar_cnt := quar_cnt + 1;
  gstate[g] := G_QUAR;
  q_push_entry();
  settle(g);
end;

procedure q_pop();
begin
  for k: QIndex do
    if k + 1 < q_count then
      q[k] := q[k + 1];
    end;
  end;
  undefine q[q_count - 1];
  q_count := q_count - 1;
  for s: StreamId do
    passed[s] := passed[s] - 1;
  end;
end;

-- ----------------------------------------------------------------------------
-- Command completion and the host
-- ----------------------------------------------------------------------------
procedure host_status(c: Cmd; code: Code);
begin
  switch c.op
  case OP_DFLT_ADD, OP_DFLT_DEL:
    assert code = ST_OK "default-route command failed";
    dflt_out := false;
    route_first := false;
  else
    if code = ST_OK | (code = ST_NOT_FOUND & c.retry &
                       (c.op = OP_DEL_LONG | c.op = OP_DEL_SHORT)) then
      -- A retried delete whose first attempt took effect ends NOT_FOUND
      ref := ref_next;
      route_busy := false;
      route_loose := false;
      route_first := false;
      route_out := false;
      retry_owed := false;
    elsif code = ST_NO_GROUP & c.op = OP_ADD_LONG then
      route_busy := false;
      route_loose := false;
      route_first := false;
      undefine ref_next;
      h_routes.long := false;
      route_out := false;
      retry_owed := false;
    elsif code = ST_MEMORY_ERROR then
      route_loose := true;
      widen_all();
      retry_owed := true;
      retry_cmd := c;
      retry_cmd.retry := true;
    else
      error "unexpected command status";
    end;
  end;
end;

procedure cx_finish(code: Code);
begin
  assert !cx.rsv "context ends holding a quarantine reservation";
  host_status(cx.cmd, code);
  undefine cx;
  cx.phase := CX_IDLE;
end;

function cx_quiet(): boolean;
begin
  return forall b: Beat do !cx_rd[b] & !cw_req[b] end;
end;

procedure cx_write_fl(e: Entry);
begin
  assert !cw_req[BT_FL] "second write of the first-level beat in flight";
  cw_fl := e;
  cw_req[BT_FL] := true;
end;

function beat_of(a: Addr): Beat;
begin
  return a = ADDR_A ? BT_A : BT_B;
end;

procedure cx_write_grp(a: Addr; r: Route);
begin
  assert !cw_req[beat_of(a)] "second write of a group beat in flight";
  cw_grp[a] := r;
  cw_req[beat_of(a)] := true;
end;

procedure cx_read(b: Beat);
begin
  assert !cx_rd[b] "second read of a beat in flight";
  cx_rd[b] := true;
end;

-- ----------------------------------------------------------------------------
-- Responses delivered to the context
-- ----------------------------------------------------------------------------
procedure cx_first_response(e: Entry);
var fresh: Entry;
begin
  switch cx.phase
  case CX_READ_E:
    switch cx.cmd.op
    case OP_ADD_LONG:
      if e.ext then
        cx.g := e.group;
        route_start(cx.cmd);
        cx_read(BT_A);
        cx.phase := CX_RMW;
      else
        cx.parent := e.route;
        cx.phase := CX_ALLOC;
      end;
    case OP_DEL_LONG:
      if e.ext then
        cx.g := e.group;
        cx.deeper := false;
        cx_read(BT_A);
        cx_read(BT_B);
        cx.phase := CX_COLL_RMW;
      else
        cx_finish(ST_NOT_FOUND);
      end;
    case OP_ADD_SHORT, OP_DEL_SHORT:
      if e.ext then
        cx.g := e.group;
        cx_read(BT_A);
        cx_read(BT_B);
      else
        fresh.ext := false;
        fresh.route := apply_rule(cx.cmd, e.route);
        if fresh.route != e.route then
          cx.changed := true;
          cx_write_fl(fresh);
        end;
      end;
      cx.phase := CX_RMW;
    else
      error "context holds a default-route command";
    end;
  case CX_REREAD:
    switch cx.reread
    case RR_PTR:
      if !(e.ext & e.group = cx.g) then
        alloc_rw_free(cx.g);
      end;
    case RR_COLL:
      if e.ext & e.group = cx.g then
        q_release();
      else
        q_push_group(cx.g);
      end;
      cx.rsv := false;
    end;
    cx_finish(ST_MEMORY_ERROR);
  else
    error "unexpected first-level response at the context";
  end;
end;

procedure cx_group_response(a: Addr; r: Route);
var fresh: Route;
begin
  switch cx.phase
  case CX_RMW, CX_COLL_RMW:
    fresh := apply_rule(cx.cmd, r);
    if fresh != r & !cx.err then
      cx.changed := true;
      cx_write_grp(a, fresh);
    end;
    if cx.phase = CX_COLL_RMW & fresh = R_LONG then
      cx.deeper := true;
    end;
  else
    error "unexpected group response at the context";
  end;
end;

procedure cx_write_response(b: Beat; err: boolean);
begin
  if err then
    cx.err := true;
  end;
  switch cx.phase
  case CX_FILL, CX_RMW, CX_COLL_RMW, CX_COLL_RSV, CX_COLL_WAIT, CX_DRAIN:
    if b = BT_FL & cx.phase != CX_RMW then
      error "unexpected first-level write response";
    end;
  case CX_PTR:
    assert b = BT_FL "unexpected group write response at pointer write";
    if err then
      cx_read(BT_FL);
      cx.reread := RR_PTR;
      cx.phase := CX_REREAD;
    else
      cx_finish(ST_OK);
    end;
  case CX_COLL_PTR:
    assert b = BT_FL "unexpected group write response at collapse write";
    if err then
      cx_read(BT_FL);
      cx.reread := RR_COLL;
      cx.phase := CX_REREAD;
    else
      q_push_group(cx.g);
      cx.rsv := false;
      cx_finish(ST_OK);
    end;
  else
    error "unexpected write response at the context";
  end;
end;

-- ----------------------------------------------------------------------------
-- Responses delivered to a lookup
-- ----------------------------------------------------------------------------
procedure lk_first_response(i: LookupId; e: Entry);
begin
  alias l: lk[i] do
    if l.st = LK_FL then
      if e.ext then
        l.st := LK_GRP;
        l.group := e.group;
        lk_rd[i].valid := true;
        lk_rd[i].kind := RD_GROUP;
        lk_rd[i].group := e.group;
        lk_rd[i].addr := l.addr;
      else
        lk_done(i, e.route);
      end;
    else
      error "unexpected first-level response at a lookup";
    end;
  end;
end;

procedure lk_group_response(i: LookupId; r: Route);
var g: GroupId;
begin
  alias l: lk[i] do
    if l.st = LK_GRP then
      g := l.group;
      undefine l.group;
      lk_done(i, r);
      settle(g);
    else
      error "unexpected group response at a lookup";
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Host
-- ----------------------------------------------------------------------------
procedure cq_push(c: Cmd);
begin
  cq[cq_count] := c;
  cq_count := cq_count + 1;
end;

procedure cq_pop();
begin
  for k: CqIndex do
    if k + 1 < cq_count then
      cq[k] := cq[k + 1];
    end;
  end;
  undefine cq[cq_count - 1];
  cq_count := cq_count - 1;
end;

function is_dflt(c: Cmd): boolean;
begin
  return c.op = OP_DFLT_ADD | c.op = OP_DFLT_DEL;
end;

function host_may(op: Op): boolean;
begin
  switch op
  case OP_ADD_LONG:  return !route_out & !h_routes.long;
  case OP_DEL_LONG:  return !route_out & h_routes.long;
  case OP_ADD_SHORT: return !route_out & !h_routes.short;
  case OP_DEL_SHORT: return !route_out & h_routes.short;
  case OP_DFLT_ADD:  return !dflt_out & !h_dflt;
  case OP_DFLT_DEL:  return !dflt_out & h_dflt;
  end;
end;

ruleset op: Op do
  rule "host pushes a command"
    !draining & cq_count < CQDEPTH & host_may(op)
  ==>
  var c: Cmd;
  begin
    c.op := op;
    c.retry := false;
    c.cover_route := R_NONE;
    switch op
    case OP_ADD_LONG:  h_routes.long := true;
    case OP_DEL_LONG:
      h_routes.long := false;
      if h_routes.short then c.cover_route := R_SHORT; end;
    case OP_ADD_SHORT: h_routes.short := true;
    case OP_DEL_SHORT: h_routes.short := false;
    case OP_DFLT_ADD:  h_dflt := true;
    case OP_DFLT_DEL:  h_dflt := false;
    end;
    if is_dflt(c) then
      dflt_out := true;
      route_first := route_out;
    else
      route_out := true;
      route_first := !dflt_out;
    end;
    cq_push(c);
  end;
end;

rule "host retries a failed command"
  retry_owed & cq_count < CQDEPTH
==>
begin
  cq_push(retry_cmd);
  retry_owed := false;
  undefine retry_cmd;
end;

-- ----------------------------------------------------------------------------
-- Command issue
-- ----------------------------------------------------------------------------
-- The head overlaps every busy context, so it waits for the context to end
rule "context takes the head command"
  cq_count > 0 & !is_dflt(cq[0]) & is_phase = IS_IDLE & cx.phase = CX_IDLE
==>
begin
  cx.cmd := cq[0];
  cq_pop();
  cx.err := false;
  cx.changed := false;
  cx.rsv := false;
  if cx.cmd.op != OP_ADD_LONG then
    route_start(cx.cmd);
  end;
  cx_read(BT_FL);
  cx.phase := CX_READ_E;
end;

rule "issue takes a default-route command"
  cq_count > 0 & is_dflt(cq[0]) & is_phase = IS_IDLE
==>
begin
  is_cmd := cq[0];
  cq_pop();
  is_phase := IS_WAIT_IDLE;
end;

rule "default-route command places its marker"
  is_phase = IS_WAIT_IDLE & cx.phase = CX_IDLE & q_count + q_rsv < QDEPTH
==>
begin
  q_reserve();
  q_push_marker();
  dflt_next := is_cmd.op = OP_DFLT_ADD;
  dflt_busy := true;
  widen_all();
  is_phase := IS_MARK;
end;

procedure marker_done();
begin
  if is_phase != IS_MARK then
    error "unexpected marker completion";
  end;
  dflt_reg := is_cmd.op = OP_DFLT_ADD;
  ref_dflt := dflt_reg;
  dflt_busy := false;
  undefine dflt_next;
  host_status(is_cmd, ST_OK);
  undefine is_cmd;
  is_phase := IS_IDLE;
end;

-- ----------------------------------------------------------------------------
-- Context steps that wait for outstanding responses
-- ----------------------------------------------------------------------------
ruleset g: GroupId do
  rule "context allocates a group"
    cx.phase = CX_ALLOC & free[g]
  ==>
  begin
    alloc_take(g);
    cx.g := g;
    route_start(cx.cmd);
    cx_write_grp(ADDR_A, R_LONG);
    cx_write_grp(ADDR_B, cx.parent);
    cx.phase := CX_FILL;
  end;
end;

rule "context finds no group"
  cx.phase = CX_ALLOC & forall g: GroupId do !free[g] end
==>
begin
  cx_finish(ST_NO_GROUP);
end;

rule "fill written"
  cx.phase = CX_FILL & cx_quiet()
==>
var ptr: Entry;
begin
  if cx.err then
    alloc_rw_free(cx.g);
    cx_finish(ST_MEMORY_ERROR);
  else
    ptr.ext := true;
    ptr.group := cx.g;
    undefine ptr.route;
    cx_write_fl(ptr);
    cx.phase := CX_PTR;
  end;
end;

rule "read-modify-write done"
  (cx.phase = CX_RMW | cx.phase = CX_DRAIN) & cx_quiet()
==>
begin
  if cx.err then
    cx_finish(ST_MEMORY_ERROR);
  elsif cx.cmd.op = OP_DEL_SHORT & !cx.changed then
    cx_finish(ST_NOT_FOUND);
  else
    cx_finish(ST_OK);
  end;
end;

rule "collapse pass read"
  cx.phase = CX_COLL_RMW & !cx_rd[BT_A] & !cx_rd[BT_B]
==>
begin
  if cx.err | cx.deeper then
    cx.phase := CX_DRAIN;
  else
    cx.phase := CX_COLL_RSV;
  end;
end;

rule "collapse reserves a quarantine entry"
  cx.phase = CX_COLL_RSV & q_count + q_rsv < QDEPTH
==>
begin
  q_reserve();
  cx.rsv := true;
  cx.phase := CX_COLL_WAIT;
end;

rule "collapse writes the first-level entry"
  cx.phase = CX_COLL_WAIT & cx_quiet()
==>
var e: Entry;
begin
  if cx.err then
    q_release();
    cx.rsv := false;
    cx_finish(ST_MEMORY_ERROR);
  else
    e.ext := false;
    e.route := cx.cmd.cover_route;
    cx_write_fl(e);
    cx.phase := CX_COLL_PTR;
  end;
end;

-- ----------------------------------------------------------------------------
-- Memory: holds every request and answers them in any order
-- ----------------------------------------------------------------------------
ruleset i: LookupId do
  rule "memory answers a lookup read"
    lk_rd[i].valid
  ==>
  var kind: ReadKind;
      r: Route;
  begin
    kind := lk_rd[i].kind;
    if kind = RD_GROUP then
      r := grp[lk_rd[i].group][lk_rd[i].addr];
    end;
    undefine lk_rd[i];
    lk_rd[i].valid := false;
    if kind = RD_FIRST then
      lk_first_response(i, fl);
    else
      lk_group_response(i, r);
    end;
  end;
end;

ruleset b: Beat do
  rule "memory answers a context read"
    cx_rd[b]
  ==>
  begin
    cx_rd[b] := false;
    switch b
    case BT_FL: cx_first_response(fl);
    case BT_A:  cx_group_response(ADDR_A, grp[cx.g][ADDR_A]);
    case BT_B:  cx_group_response(ADDR_B, grp[cx.g][ADDR_B]);
    end;
  end;

  -- Outcome 0 is written, 1 is SLVERR and written, 2 is SLVERR and dropped
  ruleset fail: 0..2 do
    rule "memory answers a context write"
      cw_req[b] & (fail = 0 | WRITE_ERRORS)
    ==>
    begin
      if fail != 2 then
        switch b
        case BT_FL:
          fl := cw_fl;
          if fl.ext then
            gstate[fl.group] := G_LIVE;
          end;
        case BT_A:  grp[cx.g][ADDR_A] := cw_grp[ADDR_A];
        case BT_B:  grp[cx.g][ADDR_B] := cw_grp[ADDR_B];
        end;
      end;
      cw_req[b] := false;
      if b = BT_FL then
        undefine cw_fl;
      else
        undefine cw_grp[b = BT_A ? ADDR_A : ADDR_B];
      end;
      cx_write_response(b, fail != 0);
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Lookups
-- ----------------------------------------------------------------------------
-- Slot 1 looks up address B and every other slot address A
function addr_of(i: LookupId): Addr;
begin
  return i = 1 ? ADDR_B : ADDR_A;
end;

ruleset s: StreamId do
  rule "key taken"
    !draining & lk[stream_base(s) + alloc_pos[s]].st = LK_IDLE
  ==>
  var i: LookupId;
      a: Addr;
  begin
    i := stream_base(s) + alloc_pos[s];
    a := addr_of(i);
    lk[i].st := LK_FL;
    lk[i].addr := a;
    for res: Result do
      lk[i].ok[res] := false;
    end;
    allow(lk[i].ok, a);
    lk_rd[i].valid := true;
    lk_rd[i].kind := RD_FIRST;
    lk_rd[i].addr := a;
    alloc_pos[s] := alloc_pos[s] + 1 = stream_slots(s) ? 0 : alloc_pos[s] + 1;
  end;
end;

ruleset s: StreamId do
  rule "result released"
    lk[stream_base(s) + rel_pos[s]].st = LK_DONE
  ==>
  var i: LookupId;
      res: Result;
  begin
    i := stream_base(s) + rel_pos[s];
    if lk[i].route = R_NONE then
      res := dflt_reg ? RES_DFLT : RES_MISS;
      assert lk[i].ok[res] "result matches no route set during the lookup";
    end;
    undefine lk[i];
    lk[i].st := LK_IDLE;
    for k: QIndex do
      if k < q_count then
        q[k].wait[i] := false;
      end;
    end;
    rel_pos[s] := rel_pos[s] + 1 = stream_slots(s) ? 0 : rel_pos[s] + 1;
  end;
end;

-- ----------------------------------------------------------------------------
-- Epoch tracker
-- ----------------------------------------------------------------------------
ruleset s: StreamId do
  rule "stream passes the entry at its pointer"
    passed[s] < q_count &
    forall i: LookupId do
      stream_of(i) != s | !q[passed[s]].wait[i]
    end
  ==>
  begin
    passed[s] := passed[s] + 1;
  end;
end;

rule "head entry leaves"
  q_count > 0 & forall s: StreamId do passed[s] > 0 end
==>
var g: GroupId;
begin
  if q[0].marker then
    q_pop();
    marker_done();
  else
    g := q[0].group;
    assert !free[g] "double free from quarantine";
    assert gstate[g] = G_QUAR "free of a group not in quarantine";
    q_pop();
    poison(g);
    free[g] := true;
    quar_cnt := quar_cnt - 1;
    free_cnt := free_cnt + 1;
    gstate[g] := G_FREE;
  end;
end;

-- ----------------------------------------------------------------------------
-- Reset state
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  draining := false;
  fl.ext := false;
  fl.route := R_NONE;
  undefine fl.group;
  -- Stale contents that no route writes, so a read of an unfilled group shows
  for g: GroupId do
    for a: Addr do
      grp[g][a] := R_LONG;
    end;
    free[g] := true;
    gstate[g] := G_FREE;
  end;
  for i: LookupId do
    undefine lk[i];
    lk[i].st := LK_IDLE;
    undefine lk_rd[i];
    lk_rd[i].valid := false;
  end;
  for b: Beat do
    cx_rd[b] := false;
    cw_req[b] := false;
  end;
  undefine cw_fl;
  undefine cw_grp;
  for s: StreamId do
    alloc_pos[s] := 0;
    rel_pos[s] := 0;
    passed[s] := 0;
  end;
  undefine cq;
  cq_count := 0;
  is_phase := IS_IDLE;
  undefine is_cmd;
  undefine cx;
  cx.phase := CX_IDLE;
  dflt_reg := false;
  free_cnt := NGROUP;
  alloc_cnt := 0;
  quar_cnt := 0;
  undefine q;
  q_count := 0;
  q_rsv := 0;
  h_routes.long := false;
  h_routes.short := false;
  h_dflt := false;
  route_out := false;
  dflt_out := false;
  retry_owed := false;
  undefine retry_cmd;
  ref.long := false;
  ref.short := false;
  undefine ref_next;
  route_busy := false;
  route_first := false;
  route_loose := false;
  ref_dflt := false;
  undefine dflt_next;
  dflt_busy := false;
end;

-- ----------------------------------------------------------------------------
-- Invariants
-- ----------------------------------------------------------------------------
function count_free(): GCount;
var n: GCount;
begin
  n := 0;
  for g: GroupId do
    if free[g] then n := n + 1; end;
  end;
  return n;
end;

function count_quarantined(): GCount;
var n: GCount;
begin
  n := 0;
  for k: QIndex do
    if k < q_count then
      if !q[k].marker then n := n + 1; end;
    end;
  end;
  return n;
end;

-- ----------------------------------------------------------------------------
-- Checks
-- ----------------------------------------------------------------------------
invariant "allocated, free and quarantined groups sum to the total"
  free_cnt + alloc_cnt + quar_cnt = NGROUP;

invariant "free count matches the free bitmap"
  free_cnt = count_free();

invariant "quarantined count matches the quarantine FIFO"
  quar_cnt = count_quarantined();

invariant "a group held by a lookup is neither free nor refilled"
  forall i: LookupId do
    lk[i].st = LK_GRP -> (gstate[lk[i].group] = G_LIVE |
                          gstate[lk[i].group] = G_QUAR)
  end;

invariant "a published group is neither free nor quarantined"
  fl.ext -> gstate[fl.group] = G_LIVE;

invariant "quarantine entries and reservations fit the FIFO"
  q_count + q_rsv <= QDEPTH;

invariant "stream pointers stay inside the FIFO"
  forall s: StreamId do passed[s] <= q_count end;

-- ----------------------------------------------------------------------------
-- Progress
-- ----------------------------------------------------------------------------
-- From any state the host and the key source may stop. Every path then ends,
-- so the verifier's deadlock check fails any end state that is not idle.
function quiescent(): boolean;
begin
  return cx.phase = CX_IDLE & is_phase = IS_IDLE & cq_count = 0 &
         !retry_owed & q_count = 0 & q_rsv = 0 &
         forall i: LookupId do lk[i].st = LK_IDLE end;
end;

rule "inputs stop"
  !draining
==>
begin
  draining := true;
end;

rule "inputs resume once idle"
  draining & quiescent()
==>
begin
  draining := false;
end;
