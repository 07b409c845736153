-- anf_map protocol model

const
  NLPN: 2;
  NPPA: 3;
  UNMAPPED: NPPA;
  NMSHR: 2;
  NLIST: 2;
  NREAD: 2;
  NCAM: 2;
  NEPOCH: 2;
  HOSTOPS: 3;
  GCRUNS: 1;

  -- Set either to false to reproduce the epoch counterexamples
  ADVANCE_WAITS_RESULTS: true;
  ADVANCE_NEEDS_DRAIN: true;

type
  lpn_t: 0..NLPN-1;
  ppa_t: 0..NPPA-1;
  pval_t: 0..NPPA;
  ver_t: 0..HOSTOPS;
  epoch_t: 0..NEPOCH-1;
  mshr_t: 0..NMSHR-1;
  read_t: 0..NREAD-1;
  cam_t: 0..NCAM-1;
  list_t: 0..NLIST-1;
  idx_t: 0..1;

  owner_kind_t: enum {O_LOOKUP, O_HOST, O_GC};
  owner_t: record
    kind: owner_kind_t;
    idx: idx_t;
  end;

  nand_state_t: enum {N_ERASED, N_PENDING, N_CLOSED};
  nand_t: record
    st: nand_state_t;
    pad: boolean;
    lpn: lpn_t;
    ver: ver_t;
  end;

  way_rec: record
    valid: boolean;
    tag: lpn_t;
    dirty: boolean;
    data: pval_t;
  end;

  mshr_state_t: enum {M_FREE, M_PEND, M_READY, M_REPLAY};
  mshr_rec: record
    st: mshr_state_t;
    line: lpn_t;
    data: pval_t;
    cnt: 0..NLIST;
    list: array [list_t] of owner_t;
  end;

  wb_rec: record
    valid: boolean;
    line: lpn_t;
    data: pval_t;
  end;

  read_state_t: enum {R_IDLE, R_WAIT, R_LOOKUP, R_INMAP, R_RESULT, R_HOLD};
  read_rec: record
    st: read_state_t;
    lpn: lpn_t;
    waitver: ver_t;
    mustver: ver_t;
    minver: ver_t;
    ppa: pval_t;
    epoch: epoch_t;
    expver: ver_t;
  end;

  entry_state_t: enum {E_WAIT, E_READY, E_FAILED, E_COMMIT, E_INMAP};
  entry_kind_t: enum {K_WRITE, K_TRIM};
  entry_rec: record
    st: entry_state_t;
    kind: entry_kind_t;
    ver: ver_t;
    ppa: pval_t;
  end;
  cam_rec: record
    cnt: 0..NCAM;
    e: array [cam_t] of entry_rec;
  end;

  gc_state_t: enum {G_IDLE, G_MOVE, G_CAS, G_INMAP, G_ADVWAIT, G_ADVANCED, G_DRAIN};
  gc_rec: record
    st: gc_state_t;
    victim: ppa_t;
    dest: ppa_t;
    lpn: lpn_t;
    eref: epoch_t;
  end;

var
  nand: array [ppa_t] of nand_t;
  dram: array [lpn_t] of pval_t;
  way: way_rec;
  mshr: array [mshr_t] of mshr_rec;
  wb: wb_rec;
  epoch: epoch_t;
  vc: array [ppa_t] of 0..NLPN;
  rd: array [read_t] of read_rec;
  cam: array [lpn_t] of cam_rec;
  gc: gc_rec;
  ops: 0..HOSTOPS;
  gcruns: 0..GCRUNS;
  nextver: ver_t;
  gver: array [lpn_t] of ver_t;
  gtrim: array [lpn_t] of boolean;
  acked: array [lpn_t] of ver_t;
  accver: array [lpn_t] of ver_t;

-- Authoritative entry: cache, then write-back buffer, then DRAM
function map_of(l: lpn_t): pval_t;
begin
  if way.valid & way.tag = l then
    return way.data;
  end;
  if wb.valid & wb.line = l then
    return wb.data;
  end;
  return dram[l];
end;

function owner_lpn(o: owner_t): lpn_t;
begin
  if o.kind = O_LOOKUP then
    return rd[o.idx].lpn;
  elsif o.kind = O_HOST then
    return o.idx;
  else
    return gc.lpn;
  end;
end;

-- Reads that hold a PPA of epoch e, as the holders count them
function epoch_count(e: epoch_t): 0..NREAD;
var n: 0..NREAD;
begin
  n := 0;
  for r: read_t do
    if rd[r].st = R_HOLD & rd[r].epoch = e then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Lookup results of epoch e not yet taken from the map
function results_out(e: epoch_t): boolean;
begin
  return exists r: read_t do rd[r].st = R_RESULT & rd[r].epoch = e end;
end;

function erased_pages(): 0..NPPA;
var n: 0..NPPA;
begin
  n := 0;
  for p: ppa_t do
    if nand[p].st = N_ERASED then
      n := n + 1;
    end;
  end;
  return n;
end;

function mshr_of(l: lpn_t): 0..NMSHR;
begin
  for m: mshr_t do
    if mshr[m].st != M_FREE & mshr[m].line = l then
      return m;
    end;
  end;
  return NMSHR;
end;

function free_mshr(): 0..NMSHR;
begin
  for m: mshr_t do
    if mshr[m].st = M_FREE then
      return m;
    end;
  end;
  return NMSHR;
end;

function cache_hit(l: lpn_t): boolean;
begin
  return way.valid & way.tag = l;
end;

-- Can the map take this request now
function can_accept(l: lpn_t): boolean;
var m: 0..NMSHR;
begin
  m := mshr_of(l);
  if m != NMSHR then
    return mshr[m].cnt < NLIST;
  end;
  if cache_hit(l) then
    return true;
  end;
  return free_mshr() != NMSHR;
end;

procedure set_vc(old: pval_t; new: pval_t);
begin
  if old != UNMAPPED then
    assert vc[old] > 0 "valid count underflow";
    vc[old] := vc[old] - 1;
  end;
  if new != UNMAPPED then
    vc[new] := vc[new] + 1;
  end;
end;

procedure free_read(r: read_t);
begin
  rd[r].st := R_IDLE;
  undefine rd[r].lpn;
  undefine rd[r].waitver;
  undefine rd[r].mustver;
  undefine rd[r].minver;
  undefine rd[r].ppa;
  undefine rd[r].epoch;
  undefine rd[r].expver;
end;

-- Release reads parked on a retiring entry
procedure release_reads(l: lpn_t; v: ver_t);
begin
  for r: read_t do
    if rd[r].st = R_WAIT & rd[r].lpn = l & rd[r].waitver = v then
      rd[r].st := R_LOOKUP;
      undefine rd[r].waitver;
    end;
  end;
end;

procedure pop_cam(l: lpn_t);
begin
  for i: cam_t do
    if i < NCAM - 1 then
      cam[l].e[i] := cam[l].e[i + 1];
    end;
  end;
  undefine cam[l].e[NCAM - 1];
  cam[l].cnt := cam[l].cnt - 1;
end;

-- Apply one request against the cached line
procedure apply(o: owner_t);
var l: lpn_t;
var old: pval_t;
var new: pval_t;
begin
  l := owner_lpn(o);
  if !cache_hit(l) then
    error "request applied to a line that is not cached";
  end;
  old := way.data;

  if o.kind = O_LOOKUP then
    if rd[o.idx].st != R_INMAP then
      error "lookup result for a read that is not waiting";
    end;
    if gver[l] < rd[o.idx].minver then
      error "lookup overtook an older update of its line";
    end;
    if old = UNMAPPED & !gtrim[l] then
      error "lookup returned unmapped for a written LPN";
    end;
    rd[o.idx].st := R_RESULT;
    rd[o.idx].ppa := old;
    rd[o.idx].epoch := epoch;
    rd[o.idx].expver := gver[l];
    undefine rd[o.idx].minver;

  elsif o.kind = O_HOST then
    if cam[l].cnt = 0 | cam[l].e[0].st != E_INMAP then
      error "update result for an entry that is not committing";
    end;
    if cam[l].e[0].ver <= gver[l] then
      error "updates of one LPN committed out of order";
    end;
    new := cam[l].e[0].ppa;
    way.data := new;
    way.dirty := true;
    set_vc(old, new);
    gver[l] := cam[l].e[0].ver;
    gtrim[l] := cam[l].e[0].kind = K_TRIM;
    acked[l] := cam[l].e[0].ver;
    if new != UNMAPPED then
      nand[new].st := N_CLOSED;
    end;
    release_reads(l, cam[l].e[0].ver);
    pop_cam(l);

  else
    if gc.st != G_INMAP then
      error "move result while GC is not moving";
    end;
    if old = gc.victim then
      way.data := gc.dest;
      way.dirty := true;
      set_vc(old, gc.dest);
    end;
    nand[gc.dest].st := N_CLOSED;
    gc.eref := epoch;
    gc.st := G_ADVWAIT;
    undefine gc.dest;
    undefine gc.lpn;
  end;
end;

procedure accept(o: owner_t);
var l: lpn_t;
var m: 0..NMSHR;
begin
  l := owner_lpn(o);
  m := mshr_of(l);
  if m != NMSHR then
    -- Join the replay list of the line
    mshr[m].list[mshr[m].cnt] := o;
    mshr[m].cnt := mshr[m].cnt + 1;
  elsif cache_hit(l) then
    apply(o);
  else
    -- Allocate, serving from the write-back buffer when it holds the line
    m := free_mshr();
    assert m != NMSHR "accepted without a free MSHR";
    mshr[m].line := l;
    mshr[m].cnt := 1;
    mshr[m].list[0] := o;
    if wb.valid & wb.line = l then
      mshr[m].data := wb.data;
      mshr[m].st := M_READY;
    else
      mshr[m].st := M_PEND;
    end;
  end;
end;

procedure free_mshr_entry(m: mshr_t);
begin
  mshr[m].st := M_FREE;
  undefine mshr[m].line;
  undefine mshr[m].data;
  mshr[m].cnt := 0;
  undefine mshr[m].list;
end;

startstate
begin
  for p: ppa_t do
    nand[p].st := N_ERASED;
    undefine nand[p].pad;
    undefine nand[p].lpn;
    undefine nand[p].ver;
    vc[p] := 0;
  end;
  for l: lpn_t do
    dram[l] := UNMAPPED;
    cam[l].cnt := 0;
    undefine cam[l].e;
    gver[l] := 0;
    gtrim[l] := true;
    acked[l] := 0;
    accver[l] := 0;
  end;
  way.valid := false;
  undefine way.tag;
  undefine way.dirty;
  undefine way.data;
  for m: mshr_t do
    free_mshr_entry(m);
  end;
  wb.valid := false;
  undefine wb.line;
  undefine wb.data;
  epoch := 0;
  for r: read_t do
    free_read(r);
  end;
  gc.st := G_IDLE;
  undefine gc.victim;
  undefine gc.dest;
  undefine gc.lpn;
  undefine gc.eref;
  ops := HOSTOPS;
  gcruns := GCRUNS;
  nextver := 0;
end;

-- Host commands

ruleset l: lpn_t; k: entry_kind_t do
  rule "host accepts a write or trim"
    ops > 0 & cam[l].cnt < NCAM
  ==>
  begin
    ops := ops - 1;
    nextver := nextver + 1;
    cam[l].e[cam[l].cnt].kind := k;
    cam[l].e[cam[l].cnt].ver := nextver;
    if k = K_WRITE then
      cam[l].e[cam[l].cnt].st := E_WAIT;
      undefine cam[l].e[cam[l].cnt].ppa;
    else
      cam[l].e[cam[l].cnt].st := E_READY;
      cam[l].e[cam[l].cnt].ppa := UNMAPPED;
    end;
    cam[l].cnt := cam[l].cnt + 1;
  end;
end;

ruleset l: lpn_t; r: read_t do
  rule "host accepts a read"
    ops > 0 & rd[r].st = R_IDLE
    & forall s: read_t do s < r -> rd[s].st != R_IDLE end
  ==>
  begin
    ops := ops - 1;
    rd[r].lpn := l;
    rd[r].mustver := acked[l];
    if cam[l].cnt > 0 then
      rd[r].st := R_WAIT;
      rd[r].waitver := cam[l].e[cam[l].cnt - 1].ver;
    else
      rd[r].st := R_LOOKUP;
    end;
  end;
end;

-- Program a write (in any order), or fail its data fetch. The last erased page is kept for GC.
ruleset l: lpn_t; i: cam_t; p: ppa_t do
  rule "write programs"
    i < cam[l].cnt & cam[l].e[i].st = E_WAIT & nand[p].st = N_ERASED
    & erased_pages() > 1
  ==>
  begin
    nand[p].st := N_PENDING;
    nand[p].pad := false;
    nand[p].lpn := l;
    nand[p].ver := cam[l].e[i].ver;
    cam[l].e[i].ppa := p;
    cam[l].e[i].st := E_READY;
  end;
end;

ruleset l: lpn_t; i: cam_t do
  rule "write fails its data fetch"
    i < cam[l].cnt & cam[l].e[i].st = E_WAIT
  ==>
  begin
    cam[l].e[i].st := E_FAILED;
  end;
end;

-- Commit in acceptance order
ruleset l: lpn_t do
  rule "oldest entry sends its update"
    cam[l].cnt > 0 & cam[l].e[0].st = E_READY
  ==>
  begin
    cam[l].e[0].st := E_COMMIT;
  end;

  rule "oldest failed entry retires"
    cam[l].cnt > 0 & cam[l].e[0].st = E_FAILED
  ==>
  begin
    release_reads(l, cam[l].e[0].ver);
    pop_cam(l);
  end;
end;

-- Map intake

ruleset r: read_t do
  rule "map takes a lookup"
    rd[r].st = R_LOOKUP & can_accept(rd[r].lpn)
  ==>
  var o: owner_t;
  begin
    rd[r].st := R_INMAP;
    rd[r].minver := accver[rd[r].lpn];
    o.kind := O_LOOKUP;
    o.idx := r;
    accept(o);
  end;
end;

ruleset l: lpn_t do
  rule "map takes a host update"
    cam[l].cnt > 0 & cam[l].e[0].st = E_COMMIT & can_accept(l)
  ==>
  var o: owner_t;
  begin
    cam[l].e[0].st := E_INMAP;
    accver[l] := cam[l].e[0].ver;
    o.kind := O_HOST;
    o.idx := l;
    accept(o);
  end;
end;

rule "map takes a GC move"
  gc.st = G_CAS & can_accept(gc.lpn)
==>
var o: owner_t;
begin
  gc.st := G_INMAP;
  o.kind := O_GC;
  o.idx := 0;
  accept(o);
end;

-- DRAM and fills

ruleset m: mshr_t do
  rule "DRAM returns a line"
    mshr[m].st = M_PEND
  ==>
  begin
    mshr[m].data := dram[mshr[m].line];
    mshr[m].st := M_READY;
  end;

  rule "fill installs the line"
    mshr[m].st = M_READY
    & !(way.valid & mshr_of(way.tag) != NMSHR)
    & !(way.valid & way.dirty & wb.valid)
  ==>
  begin
    if way.valid & way.tag = mshr[m].line then
      error "fill of a line that is already cached";
    end;
    if way.valid & way.dirty then
      wb.valid := true;
      wb.line := way.tag;
      wb.data := way.data;
    end;
    way.valid := true;
    way.tag := mshr[m].line;
    way.dirty := false;
    way.data := mshr[m].data;
    mshr[m].st := M_REPLAY;
    undefine mshr[m].data;
  end;

  rule "replay the oldest waiting request"
    mshr[m].st = M_REPLAY
  ==>
  var o: owner_t;
  begin
    if mshr[m].cnt = 0 then
      free_mshr_entry(m);
    else
      o := mshr[m].list[0];
      for i: list_t do
        if i < NLIST - 1 then
          mshr[m].list[i] := mshr[m].list[i + 1];
        end;
      end;
      undefine mshr[m].list[NLIST - 1];
      mshr[m].cnt := mshr[m].cnt - 1;
      apply(o);
    end;
  end;
end;

rule "DRAM completes the write-back"
  wb.valid
==>
begin
  dram[wb.line] := wb.data;
  wb.valid := false;
  undefine wb.line;
  undefine wb.data;
end;

rule "clean walk writes a dirty line back"
  way.valid & way.dirty & !wb.valid
==>
begin
  wb.valid := true;
  wb.line := way.tag;
  wb.data := way.data;
  way.dirty := false;
end;

-- Read results

ruleset r: read_t do
  rule "command queue takes a lookup result"
    rd[r].st = R_RESULT
  ==>
  begin
    if rd[r].expver < rd[r].mustver then
      error "read older than an acknowledged write";
    end;
    if rd[r].ppa = UNMAPPED then
      free_read(r);
    else
      rd[r].st := R_HOLD;
    end;
  end;

  rule "read reaches NAND"
    rd[r].st = R_HOLD
  ==>
  var p: ppa_t;
  begin
    p := rd[r].ppa;
    if nand[p].st = N_ERASED then
      error "read of an erased page";
    end;
    if nand[p].pad | nand[p].lpn != rd[r].lpn | nand[p].ver != rd[r].expver then
      error "read returned data other than its map entry";
    end;
    free_read(r);
  end;
end;

-- Garbage collection

ruleset p: ppa_t do
  rule "GC picks a victim"
    gc.st = G_IDLE & gcruns > 0 & nand[p].st = N_CLOSED
    & (vc[p] = 0 | erased_pages() > 0)
  ==>
  begin
    gc.victim := p;
    if vc[p] = 0 then
      gc.eref := epoch;
      gc.st := G_ADVWAIT;
    else
      gc.lpn := nand[p].lpn;
      gc.st := G_MOVE;
    end;
  end;

  rule "GC programs the moved slot"
    gc.st = G_MOVE & nand[p].st = N_ERASED
  ==>
  begin
    nand[p] := nand[gc.victim];
    nand[p].st := N_PENDING;
    gc.dest := p;
    gc.st := G_CAS;
  end;
end;

rule "GC advances the epoch"
  gc.st = G_ADVWAIT
  & (!ADVANCE_NEEDS_DRAIN | epoch_count((epoch + 1) % NEPOCH) = 0)
==>
begin
  assert epoch = gc.eref "epoch moved under GC";
  epoch := (epoch + 1) % NEPOCH;
  gc.st := G_ADVANCED;
end;

-- The map answers an advance once every older lookup result has been taken
rule "map answers the advance"
  gc.st = G_ADVANCED & (!ADVANCE_WAITS_RESULTS | !results_out(gc.eref))
==>
begin
  gc.st := G_DRAIN;
end;

rule "GC erases the drained victim"
  gc.st = G_DRAIN & epoch_count(gc.eref) = 0
==>
begin
  nand[gc.victim].st := N_ERASED;
  undefine nand[gc.victim].pad;
  undefine nand[gc.victim].lpn;
  undefine nand[gc.victim].ver;
  gcruns := gcruns - 1;
  gc.st := G_IDLE;
  undefine gc.victim;
  undefine gc.eref;
end;

-- Keep a drained end state from counting as a deadlock
rule "idle"
  ops = 0
  & forall r: read_t do rd[r].st = R_IDLE end
  & forall l: lpn_t do cam[l].cnt = 0 end
  & forall m: mshr_t do mshr[m].st = M_FREE end
  & (gc.st = G_IDLE)
  & !wb.valid
==>
begin
end;

-- Ownership and valid counts
invariant "each PPA has at most one owner and counts match"
  forall p: ppa_t do
    vc[p] <= 1
    & vc[p] = (exists l: lpn_t do map_of(l) = p end ? 1 : 0)
    & forall a: lpn_t do forall b: lpn_t do
        (a != b & map_of(a) = p) -> map_of(b) != p
      end end
  end;

invariant "a mapped page holds its own LPN"
  forall l: lpn_t do
    map_of(l) != UNMAPPED ->
      (nand[map_of(l)].st != N_ERASED
       & !nand[map_of(l)].pad
       & nand[map_of(l)].lpn = l)
  end;
