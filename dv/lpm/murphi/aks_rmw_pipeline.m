-- ============================================================================
-- aks_rmw_pipeline.m
-- Cycle model of the range-write read-modify-write pipeline
-- ============================================================================
--
-- One rule is one clock. Every stage reads the state of the previous edge.
-- The table is two first-level beats F0 and F1 of two entries each (lane 0
-- and lane 1) and one group of two beats of two entries, reached from lane 0
-- of F0. The memory answers any read and returns any write response in any
-- cycle, and may refuse AW and W. Every beat is taken to sit on its own port,
-- so write responses keep their order only within one beat and one AWID.
-- Commands come from a scripted FIFO chosen at reset.
--
-- Blind writes (fill, pointer and collapse) go through a blind queue of their
-- own, which AW and W take ahead of the write queue. Fill writes go first for
-- the context whose read of e was answered first.
--
-- Scope left out: the write queues of the ports are one queue, and so are
-- the blind queues. A read of e takes a write-buffer entry and a place in
-- the update read queue, which the RTL does not need, because it has a
-- queue and AXI IDs of its own at each port. Lookups are not modelled. Two contexts stand for four. Memory errors and
-- group exhaustion are left to the message-level model, as are the epoch
-- tracker and the default route.

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  NCTX    : 2;                   -- command contexts
  NWB     : 2;                   -- write-buffer entries
  NBQ     : 2;                   -- blind queue
  NARQ    : 2;                   -- update read queue
  NMW     : 3;                   -- writes held by the memory
  NVISIT  : 2;                   -- visit-list places per context
  NLANE   : 2;                   -- entries per beat
  NCMD    : 4;                   -- commands per scenario

type
  CtxId   : 0..NCTX-1;
  CtxSel  : 0..NCTX;             -- NCTX selects none
  WbId    : 0..NWB-1;
  WbSel   : 0..NWB;              -- NWB selects none
  WbCount : 0..NWB;
  BqIdx   : 0..NBQ-1;
  BqCount : 0..NBQ;
  ArqIdx  : 0..NARQ-1;
  ArqCount: 0..NARQ;
  MwIdx   : 0..NMW-1;
  MwSel   : 0..NMW;              -- NMW selects none
  MwCount : 0..NMW;
  Lane    : 0..NLANE-1;
  VCount  : 0..NVISIT;
  CmdIdx  : 0..NCMD-1;
  CmdCount: 0..NCMD;
  Count   : 0..7;

  Beat : enum { BT_F0, BT_F1, BT_G0, BT_G1 };

  -- Entry: invalid, a direct route, or the pointer to the group
  Ent : enum { EN_NONE, EN_R22, EN_R23, EN_R24A, EN_R24B, EN_R25, EN_EXT };
  Line : array[Lane] of Ent;
  Strb : array[Lane] of boolean;

  Op : enum { OP_ADD, OP_DEL };
  Cmd : record
    op          : Op;
    route       : Ent;
    cover_route : Ent;
  end;

  -- Context phases
  Phase : enum { PH_IDLE, PH_RANGE, PH_READ_E, PH_FILL, PH_PTR,
                 PH_COLLAPSE, PH_COLL_PTR, PH_DRAIN };

  Context : record
    phase    : Phase;
    cmd      : Cmd;
    fl_todo  : array[Beat] of boolean;  -- first-level reads to issue
    grp_todo : array[Beat] of boolean;  -- group beat operations to issue
    visit    : VCount;           -- groups on the visit list
    visit_rsv: VCount;           -- places reserved by reads in flight
    rd_out   : Count;            -- reads issued, response not yet modified
    wr_out   : Count;            -- writes issued, B not yet returned
    blind    : boolean;          -- group operations are blind writes
    deeper   : boolean;
    parent   : Ent;
  end;

  WbState : enum { WB_FREE, WB_READ, WB_WRITE };
  WbEntry : record
    st   : WbState;
    ctx  : CtxId;
    beat : Beat;
    data : Line;
    strb : Strb;
  end;

  MemWrite : record
    ctx  : CtxId;
    beat : Beat;
    data : Line;
    strb : Strb;
  end;

  RBeat : record
    valid : boolean;
    wb    : WbId;
    data  : Line;
  end;

  State : record
    mem      : array[Beat] of Line;
    cmds     : array[CmdIdx] of Cmd;
    head     : CmdCount;
    hz_valid : boolean;
    hz_q     : boolean;
    ctx      : array[CtxId] of Context;
    rr       : CtxId;
    first    : CtxId;                    -- context whose fill goes first
    wb       : array[WbId] of WbEntry;
    at_mem   : array[WbId] of boolean;   -- read accepted by the memory
    arq      : array[ArqIdx] of WbId;
    arq_n    : ArqCount;
    wq       : array[WbId] of WbId;
    wq_n     : WbCount;
    bq       : array[BqIdx] of MemWrite;
    bq_n     : BqCount;
    mw       : array[MwIdx] of MemWrite;
    mw_n     : MwCount;
    rsp      : RBeat;
    done     : CmdCount;
  end;

var
  s : State;

-- ----------------------------------------------------------------------------
-- Routes
-- ----------------------------------------------------------------------------
function depth_of(e: Ent): 0..32;
begin
  switch e
  case EN_R22:  return 22;
  case EN_R23:  return 23;
  case EN_R24A: return 24;
  case EN_R24B: return 24;
  case EN_R25:  return 25;
  else          return 0;
  end;
end;

function is_fl(bt: Beat): boolean;
begin
  return bt = BT_F0 | bt = BT_F1;
end;

-- First-level entries in the range of a command
function in_range(c: Cmd; bt: Beat; l: Lane): boolean;
begin
  switch c.route
  case EN_R22:  return is_fl(bt);
  case EN_R23:  return bt = BT_F0;
  case EN_R24B: return bt = BT_F0 & l = 1;
  else          return bt = BT_F0 & l = 0;
  end;
end;

function is_long(c: Cmd): boolean;
begin
  return depth_of(c.route) > 24;
end;

-- Add and delete rules on one entry
function rule_of(c: Cmd; e: Ent): Ent;
begin
  if e = EN_EXT then
    return e;
  end;
  if c.op = OP_ADD then
    if e = EN_NONE | depth_of(e) <= depth_of(c.route) then
      return c.route;
    end;
    return e;
  end;
  if e = EN_NONE then
    return e;
  end;
  if depth_of(e) = depth_of(c.route) & e = c.route then
    return c.cover_route;
  end;
  return e;
end;

-- Commands whose first-level ranges overlap
function overlap(a: Cmd; b: Cmd): boolean;
begin
  return exists bt: Beat do exists l: Lane do
           in_range(a, bt, l) & in_range(b, bt, l)
         end end;
end;

-- ----------------------------------------------------------------------------
-- Reference table: plain longest-prefix match over the routes present
-- ----------------------------------------------------------------------------
function present(r: Ent): boolean;
var here: boolean;
begin
  here := false;
  for k: CmdIdx do
    if s.cmds[k].route = r then
      here := s.cmds[k].op = OP_ADD;
    end;
  end;
  return here;
end;

-- Best route of length 24 or less for a first-level entry
function best_short(bt: Beat; l: Lane): Ent;
begin
  if bt = BT_F0 & l = 0 & present(EN_R24A) then return EN_R24A; end;
  if bt = BT_F0 & l = 1 & present(EN_R24B) then return EN_R24B; end;
  if bt = BT_F0 & present(EN_R23) then return EN_R23; end;
  if present(EN_R22) then return EN_R22; end;
  return EN_NONE;
end;

procedure check_table();
begin
  for bt: Beat do
    for l: Lane do
      if bt = BT_F0 & l = 0 & present(EN_R25) then
        assert s.mem[bt][l] = EN_EXT "entry does not point to the group";
        assert s.mem[BT_G0][0] = EN_R25 & s.mem[BT_G0][1] = EN_R25
          "group beat 0 lost a write";
        assert s.mem[BT_G1][0] = best_short(bt, l) &
               s.mem[BT_G1][1] = best_short(bt, l)
          "group beat 1 lost a write";
      elsif is_fl(bt) then
        assert s.mem[bt][l] = best_short(bt, l) "first-level entry lost a write";
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function free_wb(n: State): WbSel;
begin
  for k: WbId do
    if n.wb[k].st = WB_FREE then return k; end;
  end;
  return NWB;
end;

function ctx_quiet(c: Context): boolean;
begin
  return c.rd_out = 0 & c.wr_out = 0 &
         forall b: Beat do !c.fl_todo[b] & !c.grp_todo[b] end;
end;

procedure wq_push(var n: State; k: WbId);
begin
  assert n.wq_n < NWB "write queue overflow";
  n.wq[n.wq_n] := k;
  n.wq_n := n.wq_n + 1;
end;

procedure bq_push(var n: State; c: CtxId; bt: Beat; data: Line; strb: Strb);
begin
  assert n.bq_n < NBQ "blind queue overflow";
  n.bq[n.bq_n].ctx := c;
  n.bq[n.bq_n].beat := bt;
  n.bq[n.bq_n].data := data;
  n.bq[n.bq_n].strb := strb;
  n.bq_n := n.bq_n + 1;
end;

procedure idle_ctx(var c: Context);
begin
  undefine c;
  c.phase := PH_IDLE;
end;

-- ----------------------------------------------------------------------------
-- Clock
-- ----------------------------------------------------------------------------
-- Each beat sits on its own port, so writes stay in order only within one
-- beat and one AWID
function may_return(m: MwIdx): boolean;
begin
  return m < s.mw_n &
         forall j: MwIdx do
           !(j < m & s.mw[j].beat = s.mw[m].beat & s.mw[j].ctx = s.mw[m].ctx)
         end;
end;

-- r selects the read answered this cycle, b the write that returns B, and
-- aw whether the memory takes AW and W
ruleset r: WbSel; b: MwSel; aw: boolean do
  rule "clock"
    s.done < NCMD &
    (r = NWB | s.at_mem[r]) &
    (b = NMW | may_return(b)) &
    (!aw | ((s.wq_n > 0 | s.bq_n > 0) & s.mw_n < NMW))
  ==>
  var n: State;
      k: WbSel;
      c: CtxId;
      w: MemWrite;
      fresh: Line;
      strb: Strb;
      any: boolean;
      picked: CtxSel;
      took: boolean;
  begin
    n := s;

    -- Memory B response, applied under WSTRB
    if b != NMW then
      w := s.mw[b];
      c := w.ctx;
      for l: Lane do
        if w.strb[l] then
          n.mem[w.beat][l] := w.data[l];
        end;
      end;
      if w.beat = BT_F0 & w.strb[0] & s.ctx[c].phase = PH_PTR then
        for l: Lane do
          assert s.mem[BT_G0][l] = s.ctx[c].cmd.route &
                 s.mem[BT_G1][l] = s.ctx[c].parent
            "pointer written before the group fill";
        end;
      end;
      if w.beat = BT_F0 & w.strb[0] & s.ctx[c].phase = PH_COLL_PTR then
        for bt: Beat do
          for l: Lane do
            assert is_fl(bt) | depth_of(s.mem[bt][l]) <= 24
              "collapse written before the group writes";
          end;
        end;
      end;
      for m: MwIdx do
        if m >= b & m + 1 < s.mw_n then
          n.mw[m] := s.mw[m + 1];
        end;
      end;
      undefine n.mw[s.mw_n - 1];
      n.mw_n := s.mw_n - 1;
      n.ctx[c].wr_out := n.ctx[c].wr_out - 1;
    end;

    -- Memory R: the beat enters the modify stage register
    undefine n.rsp;
    n.rsp.valid := false;
    if r != NWB then
      n.rsp.valid := true;
      n.rsp.wb := r;
      n.rsp.data := s.mem[s.wb[r].beat];
      n.at_mem[r] := false;
      -- An answered read of e puts its context behind the other
      if s.wb[r].beat = BT_F0 & s.ctx[s.wb[r].ctx].phase = PH_READ_E then
        n.first := (s.wb[r].ctx + 1) % NCTX;
      end;
    end;

    -- Modify stage, one beat per cycle, never stalls
    if s.rsp.valid then
      k := s.rsp.wb;
      c := s.wb[k].ctx;
      alias x: n.ctx[c]; cmd: s.ctx[c].cmd; wbe: s.wb[k] do
        assert wbe.st = WB_READ "response without a reserved write-buffer entry";
        x.rd_out := x.rd_out - 1;
        fresh := s.rsp.data;
        any := false;
        for l: Lane do
          strb[l] := false;
        end;
        if wbe.beat = BT_F0 & x.phase = PH_READ_E then
          -- Read of e by a command longer than /24
          if s.rsp.data[0] = EN_EXT then
            if cmd.op = OP_ADD then
              x.grp_todo[BT_G0] := true;
            else
              x.grp_todo[BT_G0] := true;
              x.grp_todo[BT_G1] := true;
              x.deeper := false;
            end;
            x.blind := false;
            x.phase := cmd.op = OP_ADD ? PH_DRAIN : PH_COLLAPSE;
          elsif cmd.op = OP_ADD then
            x.parent := s.rsp.data[0];
            x.grp_todo[BT_G0] := true;
            x.grp_todo[BT_G1] := true;
            x.blind := true;
            x.phase := PH_FILL;
          else
            x.phase := PH_DRAIN;
          end;
        elsif is_fl(wbe.beat) then
          -- First-level read-modify-write
          x.visit_rsv := x.visit_rsv - NLANE;
          for l: Lane do
            if in_range(cmd, wbe.beat, l) then
              if s.rsp.data[l] = EN_EXT then
                assert x.visit < NVISIT "visit list full at the modify stage";
                x.visit := x.visit + 1;
              else
                fresh[l] := rule_of(cmd, s.rsp.data[l]);
                if fresh[l] != s.rsp.data[l] then
                  strb[l] := true;
                  any := true;
                end;
              end;
            end;
          end;
        else
          -- Group read-modify-write, every entry of the beat is in range
          for l: Lane do
            fresh[l] := rule_of(cmd, s.rsp.data[l]);
            if fresh[l] != s.rsp.data[l] then
              strb[l] := true;
              any := true;
            end;
            if depth_of(fresh[l]) > 24 then
              x.deeper := true;
            end;
          end;
        end;
        if any then
          n.wb[k].st := WB_WRITE;
          n.wb[k].data := fresh;
          n.wb[k].strb := strb;
          x.wr_out := x.wr_out + 1;
        else
          undefine n.wb[k];
          n.wb[k].st := WB_FREE;
        end;
      end;
    end;

    -- AW and W from the head of the blind queue, else of the write queue
    if aw & s.bq_n > 0 then
      n.mw[n.mw_n] := s.bq[0];
      n.mw_n := n.mw_n + 1;
      for m: BqIdx do
        if m + 1 < s.bq_n then
          n.bq[m] := s.bq[m + 1];
        end;
      end;
      undefine n.bq[s.bq_n - 1];
      n.bq_n := s.bq_n - 1;
    elsif aw then
      k := s.wq[0];
      c := s.wb[k].ctx;
      n.mw[n.mw_n].ctx := c;
      n.mw[n.mw_n].beat := s.wb[k].beat;
      n.mw[n.mw_n].data := s.wb[k].data;
      n.mw[n.mw_n].strb := s.wb[k].strb;
      n.mw_n := n.mw_n + 1;
      undefine n.wb[k];
      n.wb[k].st := WB_FREE;
      for m: WbId do
        if m + 1 < s.wq_n then
          n.wq[m] := s.wq[m + 1];
        end;
      end;
      undefine n.wq[s.wq_n - 1];
      n.wq_n := s.wq_n - 1;
    end;
    -- The modify stage's write joins the queue behind it
    if s.rsp.valid then
      if n.wb[s.rsp.wb].st = WB_WRITE then
        wq_push(n, s.rsp.wb);
      end;
    end;

    -- AR from the head of the update read queue
    if s.arq_n > 0 then
      n.at_mem[s.arq[0]] := true;
      for m: ArqIdx do
        if m + 1 < s.arq_n then
          n.arq[m] := s.arq[m + 1];
        end;
      end;
      undefine n.arq[s.arq_n - 1];
      n.arq_n := s.arq_n - 1;
    end;

    -- Blind fill write of one context, by the order of their reads of e
    picked := NCTX;
    for step: CtxId do
      c := (s.first + step) % NCTX;
      if picked = NCTX & s.ctx[c].phase != PH_IDLE & s.ctx[c].blind then
        alias y: s.ctx[c] do
          for bt: Beat do
            if picked = NCTX & !is_fl(bt) & y.grp_todo[bt] & n.bq_n < NBQ then
              picked := c;
              n.ctx[c].grp_todo[bt] := false;
              for l: Lane do
                strb[l] := true;
                fresh[l] := bt = BT_G0 ? y.cmd.route : y.parent;
              end;
              bq_push(n, c, bt, fresh, strb);
              n.ctx[c].wr_out := n.ctx[c].wr_out + 1;
            end;
          end;
        end;
      end;
    end;

    -- Read of one context, round robin, group beats first
    k := free_wb(s);
    picked := NCTX;
    if k != NWB then
      for step: CtxId do
        c := (s.rr + step) % NCTX;
        if picked = NCTX & s.ctx[c].phase != PH_IDLE then
          alias y: s.ctx[c] do
            for bt: Beat do
              if picked = NCTX & !is_fl(bt) & y.grp_todo[bt] & !y.blind &
                 n.arq_n < NARQ then
                picked := c;
                n.ctx[c].grp_todo[bt] := false;
                n.wb[k].ctx := c;
                n.wb[k].beat := bt;
                n.wb[k].st := WB_READ;
                n.arq[n.arq_n] := k;
                n.arq_n := n.arq_n + 1;
                n.ctx[c].rd_out := n.ctx[c].rd_out + 1;
              end;
            end;
            for bt: Beat do
              if picked = NCTX & y.fl_todo[bt] & n.arq_n < NARQ &
                 (is_long(y.cmd) | y.visit + y.visit_rsv + NLANE <= NVISIT) then
                picked := c;
                n.ctx[c].fl_todo[bt] := false;
                if !is_long(y.cmd) then
                  n.ctx[c].visit_rsv := y.visit_rsv + NLANE;
                end;
                n.wb[k].st := WB_READ;
                n.wb[k].ctx := c;
                n.wb[k].beat := bt;
                n.arq[n.arq_n] := k;
                n.arq_n := n.arq_n + 1;
                n.ctx[c].rd_out := n.ctx[c].rd_out + 1;
              end;
            end;
          end;
        end;
      end;
      if picked != NCTX then
        n.rr := (picked + 1) % NCTX;
      end;
    end;

    -- Pointer and collapse writes are blind writes of lane 0 of F0
    for cc: CtxId do
      alias y: s.ctx[cc] do
        if n.bq_n < NBQ &
           ((y.phase = PH_FILL & ctx_quiet(y)) |
            (y.phase = PH_COLLAPSE & ctx_quiet(y) & !y.deeper)) then
          fresh[0] := y.phase = PH_FILL ? EN_EXT : y.cmd.cover_route;
          fresh[1] := EN_NONE;
          strb[0] := true;
          strb[1] := false;
          bq_push(n, cc, BT_F0, fresh, strb);
          n.ctx[cc].wr_out := n.ctx[cc].wr_out + 1;
          n.ctx[cc].phase := y.phase = PH_FILL ? PH_PTR : PH_COLL_PTR;
        end;
      end;
    end;

    -- Visit list: each group found becomes reads of its beats
    for cc: CtxId do
      alias y: s.ctx[cc] do
        if y.phase = PH_RANGE & y.visit > 0 &
           forall bt: Beat do !y.grp_todo[bt] end then
          n.ctx[cc].visit := n.ctx[cc].visit - 1;
          n.ctx[cc].grp_todo[BT_G0] := true;
          n.ctx[cc].grp_todo[BT_G1] := true;
        end;
      end;
    end;

    -- A context ends once every response is back
    for cc: CtxId do
      alias y: s.ctx[cc] do
        if y.phase != PH_IDLE & y.phase != PH_READ_E & y.phase != PH_FILL &
           !(y.phase = PH_COLLAPSE & !y.deeper) &
           ctx_quiet(y) & y.visit = 0 & y.visit_rsv = 0 &
           ctx_quiet(n.ctx[cc]) & n.ctx[cc].visit = 0 then
          idle_ctx(n.ctx[cc]);
          n.done := n.done + 1;
        end;
      end;
    end;

    -- Command issue from the hazard result registered last cycle
    took := false;
    if s.head < NCMD then
      if s.hz_valid & !s.hz_q then
        for cc: CtxId do
          if !took & s.ctx[cc].phase = PH_IDLE then
            took := true;
            alias y: n.ctx[cc] do
              y.cmd := s.cmds[s.head];
              for bt: Beat do
                y.fl_todo[bt] := is_fl(bt) &
                                 (is_long(y.cmd) & bt = BT_F0 |
                                  exists l: Lane do in_range(y.cmd, bt, l) end);
                y.grp_todo[bt] := false;
              end;
              y.visit := 0;
              y.visit_rsv := 0;
              y.rd_out := 0;
              y.wr_out := 0;
              y.blind := false;
              y.deeper := false;
              y.phase := is_long(y.cmd) ? PH_READ_E : PH_RANGE;
            end;
          end;
        end;
      end;
      if took then
        n.head := s.head + 1;
        n.hz_valid := false;
        undefine n.hz_q;
      else
        n.hz_valid := true;
        n.hz_q := exists cc: CtxId do
          s.ctx[cc].phase != PH_IDLE & overlap(s.ctx[cc].cmd, s.cmds[s.head])
        end;
      end;
    end;

    s := n;
    if s.done = NCMD then
      check_table();
    end;
  end;
end;

rule "all commands done"
  s.done = NCMD
==>
begin
end;

-- ----------------------------------------------------------------------------
-- Scenarios
-- ----------------------------------------------------------------------------
procedure set_cmd(k: CmdIdx; op: Op; route: Ent; cover_route: Ent);
begin
  s.cmds[k].op := op;
  s.cmds[k].route := route;
  s.cmds[k].cover_route := cover_route;
end;

-- 0: group-creating /25 on lane 0 beside a /24 on lane 1 of the same beat,
--    a /22 over both beats and the group, then the collapsing delete
-- 1: /24 adds on both lanes and a /25 over lane 0, then its delete
-- 2: a /22 and a /25 under it, then the collapsing delete beside a /24 add
--    on lane 1 of the same beat
ruleset scenario: 0..2 do
  startstate "reset"
  begin
    undefine s;
    for bt: Beat do
      for l: Lane do
        s.mem[bt][l] := EN_NONE;
      end;
    end;
    if scenario = 0 then
      set_cmd(0, OP_ADD, EN_R25, EN_NONE);
      set_cmd(1, OP_ADD, EN_R24B, EN_NONE);
      set_cmd(2, OP_ADD, EN_R22, EN_NONE);
      set_cmd(3, OP_DEL, EN_R25, EN_R22);
    elsif scenario = 1 then
      set_cmd(0, OP_ADD, EN_R24A, EN_NONE);
      set_cmd(1, OP_ADD, EN_R25, EN_NONE);
      set_cmd(2, OP_ADD, EN_R24B, EN_NONE);
      set_cmd(3, OP_DEL, EN_R25, EN_R24A);
    else
      set_cmd(0, OP_ADD, EN_R22, EN_NONE);
      set_cmd(1, OP_ADD, EN_R25, EN_NONE);
      set_cmd(2, OP_DEL, EN_R25, EN_R22);
      set_cmd(3, OP_ADD, EN_R24B, EN_NONE);
    end;
    s.head := 0;
    s.hz_valid := false;
    for c: CtxId do
      idle_ctx(s.ctx[c]);
    end;
    s.rr := 0;
    s.first := 0;
    s.bq_n := 0;
    for k: WbId do
      s.wb[k].st := WB_FREE;
      s.at_mem[k] := false;
    end;
    s.arq_n := 0;
    s.wq_n := 0;
    s.mw_n := 0;
    s.rsp.valid := false;
    s.done := 0;
  end;
end;

-- ----------------------------------------------------------------------------
-- Checks
-- ----------------------------------------------------------------------------
invariant "write-buffer entries match the reads and writes that own them"
  forall c: CtxId do
    s.ctx[c].phase = PH_IDLE ->
      forall k: WbId do !(s.wb[k].st != WB_FREE & s.wb[k].ctx = c) end
  end;

invariant "blind queue entries belong to busy contexts"
  forall k: BqIdx do
    k < s.bq_n -> s.ctx[s.bq[k].ctx].phase != PH_IDLE
  end;

invariant "overlapping commands never run together"
  forall a: CtxId do forall b: CtxId do
    (a != b & s.ctx[a].phase != PH_IDLE & s.ctx[b].phase != PH_IDLE) ->
      !overlap(s.ctx[a].cmd, s.ctx[b].cmd)
  end end;

liveness "every command completes"
  s.done = NCMD;
