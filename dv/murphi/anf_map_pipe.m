-- anf_map pipeline model, one rule per clock

const
  NLINE: 2;
  NVAL: 2;
  UNMAPPED: NVAL;
  NMSHR: 3;
  NLIST: 3;
  NINPUT: 4;

  -- Set to false to reproduce the counterexamples
  FORWARD_ALL: true;
  REPLAY_FIRST: true;
  FREE_AFTER_P2: true;

type
  line_t: 0..NLINE-1;
  val_t: 0..NVAL;
  mshr_t: 0..NMSHR-1;
  list_t: 0..NLIST-1;

  op_t: enum {OP_LOOKUP, OP_SET, OP_MOVE, OP_CLEAN};
  req_rec: record
    op: op_t;
    line: line_t;
    new: val_t;
    expect: val_t;
    old: val_t;
  end;

  set_rec: record
    valid: boolean;
    tag: line_t;
    dirty: boolean;
    data: val_t;
  end;

  slot_kind_t: enum {S_NONE, S_REQ, S_REPLAY, S_FILL, S_CLEAN};
  stage_rec: record
    kind: slot_kind_t;
    req: req_rec;
    mshr: mshr_t;
    read: set_rec;
  end;

  write_rec: record
    valid: boolean;
    set: set_rec;
  end;

  mshr_state_t: enum {M_FREE, M_PEND, M_READY, M_FILLING, M_REPLAY};
  mshr_rec: record
    st: mshr_state_t;
    line: line_t;
    data: val_t;
    cnt: 0..NLIST;
    list: array [list_t] of req_rec;
  end;

  wb_rec: record
    valid: boolean;
    line: line_t;
    data: val_t;
  end;

var
  ram: set_rec;
  p1: stage_rec;
  p2: stage_rec;
  p3: write_rec;
  w1: write_rec;
  w2: write_rec;
  mshr: array [mshr_t] of mshr_rec;
  ar_cnt: 0..NMSHR;
  ar_q: array [mshr_t] of mshr_t;
  wb: wb_rec;
  dram: array [line_t] of val_t;
  ghost: array [line_t] of val_t;
  inputs: 0..NINPUT;
  clean_in: boolean;

function cas(r: req_rec; cur: val_t): val_t;
begin
  if r.op = OP_SET then
    return r.new;
  elsif r.op = OP_MOVE & cur = r.expect then
    return r.new;
  else
    return cur;
  end;
end;

function mshr_of(l: line_t): 0..NMSHR;
begin
  for m: mshr_t do
    if mshr[m].st != M_FREE & mshr[m].line = l then
      return m;
    end;
  end;
  return NMSHR;
end;

function free_mshrs(): 0..NMSHR;
var n: 0..NMSHR;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].st = M_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Requests in flight that may still need an MSHR or a list entry
function new_in_flight(): 0..2;
var n: 0..2;
begin
  n := 0;
  if p1.kind = S_REQ then n := n + 1; end;
  if p2.kind = S_REQ then n := n + 1; end;
  return n;
end;

-- The lists share one pool of NLIST waiting entries
function list_room(): boolean;
var n: 0..NLIST;
begin
  n := 0;
  for m: mshr_t do
    n := n + mshr[m].cnt;
  end;
  return n + new_in_flight() < NLIST;
end;

function wb_users_in_flight(): boolean;
begin
  return p1.kind = S_FILL | p1.kind = S_CLEAN | p2.kind = S_FILL | p2.kind = S_CLEAN;
end;

function locked(l: line_t): boolean;
var m: 0..NMSHR;
begin
  m := mshr_of(l);
  return m != NMSHR & mshr[m].st = M_REPLAY;
end;

-- Youngest copy of the set for the request in P2
function current_set(): set_rec;
begin
  if p3.valid then
    return p3.set;
  end;
  if FORWARD_ALL & w1.valid then
    return w1.set;
  end;
  if FORWARD_ALL & w2.valid then
    return w2.set;
  end;
  return p2.read;
end;

procedure clear_stage(var s: stage_rec);
begin
  s.kind := S_NONE;
  undefine s.req;
  undefine s.mshr;
  undefine s.read;
end;

procedure clear_write(var w: write_rec);
begin
  w.valid := false;
  undefine w.set;
end;

procedure free_entry(m: mshr_t);
begin
  mshr[m].st := M_FREE;
  undefine mshr[m].line;
  undefine mshr[m].data;
  mshr[m].cnt := 0;
  undefine mshr[m].list;
end;

procedure check_result(r: req_rec; cur: val_t);
begin
  if r.op != OP_CLEAN & r.old != cur then
    error "result differs from the arrival-order map";
  end;
end;

function fill_blocked(): boolean;
var c: set_rec;
begin
  if p2.kind != S_FILL then
    return false;
  end;
  c := current_set();
  return c.valid & locked(c.tag);
end;

startstate
begin
  ram.valid := false;
  undefine ram.tag;
  undefine ram.dirty;
  undefine ram.data;
  clear_stage(p1);
  clear_stage(p2);
  clear_write(p3);
  clear_write(w1);
  clear_write(w2);
  for m: mshr_t do
    free_entry(m);
  end;
  ar_cnt := 0;
  undefine ar_q;
  wb.valid := false;
  undefine wb.line;
  undefine wb.data;
  for l: line_t do
    dram[l] := UNMAPPED;
    ghost[l] := UNMAPPED;
  end;
  inputs := NINPUT;
  clean_in := true;
end;

-- One clock. Inputs: a new request (or none), and whether DRAM answers the
-- oldest read and the write-back this cycle. Sets write 0 or unmapped and
-- only moves write 1, which reaches every value with less branching. A walk
-- step may come with its turn, which puts it ahead of fills.
ruleset op: op_t; l: line_t; v: val_t; give: boolean; turn: boolean; r_ret: boolean; b_ret: boolean do
  rule "clock"
    (give -> (inputs > 0 & (op != OP_CLEAN | clean_in)))
    & (turn -> (give & op = OP_CLEAN))
    & (!give -> (op = OP_LOOKUP & l = 0 & v = 0))
    & ((op = OP_LOOKUP | op = OP_CLEAN) -> v = 0)
    & (op = OP_MOVE -> v = 1)
    & (op = OP_SET -> v != 1)
    & (op = OP_CLEAN -> l = 0)
    & (r_ret -> ar_cnt > 0)
    & (b_ret -> wb.valid)
  ==>
  var cur: set_rec;
  var nxt: set_rec;
  var q: req_rec;
  var m: 0..NMSHR;
  var n0: stage_rec;
  var wr: write_rec;
  var took_input: boolean;
  var picked: boolean;
  begin
    -- Stage P0 decides on the state at the start of the cycle: replays first,
    -- then a walk step on its turn, then fills, then new requests, then the walk
    clear_stage(n0);
    picked := false;
    took_input := false;
    for i: mshr_t do
      if !picked & REPLAY_FIRST & mshr[i].st = M_REPLAY & mshr[i].cnt > 0 then
        n0.kind := S_REPLAY;
        n0.req := mshr[i].list[0];
        n0.mshr := i;
        for j: list_t do
          if j < NLIST - 1 then
            mshr[i].list[j] := mshr[i].list[j + 1];
          end;
        end;
        undefine mshr[i].list[NLIST - 1];
        mshr[i].cnt := mshr[i].cnt - 1;
        picked := true;
      end;
    end;
    if !picked & turn & !wb_users_in_flight() & !wb.valid then
      n0.kind := S_CLEAN;
      picked := true;
      took_input := true;
      clean_in := false;
    end;
    for i: mshr_t do
      if !picked & mshr[i].st = M_READY & !wb_users_in_flight() & !wb.valid then
        n0.kind := S_FILL;
        n0.mshr := i;
        mshr[i].st := M_FILLING;
        picked := true;
      end;
    end;
    for i: mshr_t do
      if !picked & !REPLAY_FIRST & mshr[i].st = M_REPLAY & mshr[i].cnt > 0 then
        n0.kind := S_REPLAY;
        n0.req := mshr[i].list[0];
        n0.mshr := i;
        for j: list_t do
          if j < NLIST - 1 then
            mshr[i].list[j] := mshr[i].list[j + 1];
          end;
        end;
        undefine mshr[i].list[NLIST - 1];
        mshr[i].cnt := mshr[i].cnt - 1;
        picked := true;
      end;
    end;
    if !picked & give & op != OP_CLEAN
       & free_mshrs() > new_in_flight() & list_room() then
      n0.kind := S_REQ;
      n0.req.op := op;
      n0.req.line := l;
      if op = OP_SET then
        n0.req.new := v;
        undefine n0.req.expect;
      elsif op = OP_MOVE then
        n0.req.new := 1;
        n0.req.expect := 0;
      else
        undefine n0.req.new;
        undefine n0.req.expect;
      end;
      -- Arrival order defines the expected result
      n0.req.old := ghost[l];
      ghost[l] := cas(n0.req, ghost[l]);
      picked := true;
      took_input := true;
    end;
    if !picked & give & op = OP_CLEAN & !wb_users_in_flight() & !wb.valid then
      n0.kind := S_CLEAN;
      picked := true;
      took_input := true;
      clean_in := false;
    end;
    if took_input then
      inputs := inputs - 1;
    end;

    -- Stage P2: compare, compare-and-swap, table updates
    clear_write(wr);
    if p2.kind != S_NONE then
      cur := current_set();
      nxt := cur;
      if p2.kind = S_FILL then
        m := p2.mshr;
        if mshr[m].st != M_FILLING then
          error "fill for an MSHR that is not filling";
        end;
        if cur.valid & cur.tag = mshr[m].line then
          error "fill of a cached line";
        end;
        if cur.valid & locked(cur.tag) then
          -- Every way is held by a replay, so try again later
          mshr[m].st := M_READY;
        else
          if cur.valid & cur.dirty then
            if wb.valid then
              error "write-back buffer overrun";
            end;
            wb.valid := true;
            wb.line := cur.tag;
            wb.data := cur.data;
          end;
          nxt.valid := true;
          nxt.tag := mshr[m].line;
          nxt.dirty := false;
          nxt.data := mshr[m].data;
          mshr[m].st := M_REPLAY;
          undefine mshr[m].data;
          wr.valid := true;
          wr.set := nxt;
        end;
      elsif p2.kind = S_CLEAN then
        if cur.valid & cur.dirty then
          if wb.valid then
            error "write-back buffer overrun";
          end;
          wb.valid := true;
          wb.line := cur.tag;
          wb.data := cur.data;
          nxt.dirty := false;
          wr.valid := true;
          wr.set := nxt;
        end;
      else
        q := p2.req;
        m := mshr_of(q.line);
        if p2.kind = S_REQ & m != NMSHR then
          if mshr[m].cnt = NLIST then
            error "replay list overrun";
          end;
          mshr[m].list[mshr[m].cnt] := q;
          mshr[m].cnt := mshr[m].cnt + 1;
        elsif cur.valid & cur.tag = q.line then
          check_result(q, cur.data);
          nxt.data := cas(q, cur.data);
          if nxt.data != cur.data then
            nxt.dirty := true;
          end;
          wr.valid := true;
          wr.set := nxt;
        elsif p2.kind = S_REPLAY then
          error "replayed request missed";
        else
          m := NMSHR;
          for i: mshr_t do
            if m = NMSHR & mshr[i].st = M_FREE then
              m := i;
            end;
          end;
          if m = NMSHR then
            error "MSHR overrun";
          end;
          mshr[m].line := q.line;
          mshr[m].cnt := 1;
          mshr[m].list[0] := q;
          if wb.valid & wb.line = q.line then
            mshr[m].data := wb.data;
            mshr[m].st := M_READY;
          else
            mshr[m].st := M_PEND;
            ar_q[ar_cnt] := m;
            ar_cnt := ar_cnt + 1;
          end;
        end;
      end;
    end;

    -- DRAM answers
    if r_ret then
      m := ar_q[0];
      mshr[m].data := dram[mshr[m].line];
      mshr[m].st := M_READY;
      for i: mshr_t do
        if i < NMSHR - 1 & i + 1 < ar_cnt then
          ar_q[i] := ar_q[i + 1];
        end;
      end;
      undefine ar_q[ar_cnt - 1];
      ar_cnt := ar_cnt - 1;
    end;
    if b_ret then
      dram[wb.line] := wb.data;
      wb.valid := false;
      undefine wb.line;
      undefine wb.data;
    end;

    -- Free an MSHR once its list is empty and its last replay has passed P2.
    -- A newer request of the line can sit ahead of that replay and must still
    -- find the MSHR and join the list.
    for i: mshr_t do
      if mshr[i].st = M_REPLAY & mshr[i].cnt = 0
         & (!FREE_AFTER_P2
            | (!(p1.kind = S_REPLAY & p1.mshr = i)
               & !(n0.kind = S_REPLAY & n0.mshr = i))) then
        free_entry(i);
      end;
    end;

    -- Stage P3 writes the RAM, the history shifts, P0 reads the RAM
    if n0.kind != S_NONE then
      n0.read := ram;
    end;
    if p3.valid then
      ram := p3.set;
    end;
    w2 := w1;
    w1 := p3;
    p3 := wr;
    p2 := p1;
    p1 := n0;
  end;
end;

rule "idle"
  inputs = 0
  & p1.kind = S_NONE & p2.kind = S_NONE & !p3.valid
  & forall m: mshr_t do mshr[m].st = M_FREE end
  & !wb.valid
==>
begin
end;

liveness "every request completes"
  p1.kind = S_NONE & p2.kind = S_NONE & !p3.valid
  & forall m: mshr_t do mshr[m].st = M_FREE end
  & !wb.valid & ar_cnt = 0;

invariant "a line is never both pending and cached"
  forall m: mshr_t do
    (mshr[m].st = M_PEND) -> !(ram.valid & ram.tag = mshr[m].line & !p3.valid & !w1.valid & !w2.valid)
  end;

invariant "DRAM holds the line or a newer copy exists"
  forall l: line_t do
    (!(ram.valid & ram.tag = l) & !p3.valid & !w1.valid & !w2.valid
     & !(wb.valid & wb.line = l) & mshr_of(l) = NMSHR
     & p1.kind = S_NONE & p2.kind = S_NONE)
    -> dram[l] = ghost[l]
  end;

cover "a fill waits on a locked way" fill_blocked();
cover "a miss is served from the write-back buffer"
  exists m: mshr_t do mshr[m].st = M_READY end & ar_cnt = 0 & wb.valid;
cover "the waiting pool is full"
  exists m: mshr_t do mshr[m].cnt = NLIST end;
