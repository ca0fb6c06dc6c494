-- Cycle model of the Manresa-HN lookup pipeline, filter write queue and tracker chains.

-- Scaled down from the specification: two requesters, one filter set of two
-- ways holding three lines, four tracker entries with one kept for
-- back-invalidations, a chain cap of two (specification: four of 128
-- entries), a write queue of two rows (specification: eight) and, with
-- CREDITS set, one grant counting at a time (specification: two).
--
-- Left out: the protocol behind the three requests (snoops, answers, data,
-- unique and dirty states), posted writes and collapse, silent drops of clean
-- copies, pseudo-LRU state (any way the rules allow may be taken), other
-- filter sets and banks, the release sweep, atomic operand slots, credit
-- timeouts and, unless CREDITS is set, credited requests. A holder is a
-- requester with a copy, so the owner field is checked only for presence.
-- Three requesters and unique holder states were left out for run time. A
-- requester has at most two requests outstanding and there are at most three
-- in all. Four in all (MAXALL 4) takes about a third longer.

const
  NR: 2;            -- requesters
  NL: 3;            -- lines, all in one filter set
  NW: 2;            -- ways
  NT: 4;            -- tracker entries
  BIRES: 1;         -- entries kept for back-invalidations
  CAP: 2;           -- a request is retried when its line has this many entries
  QCAP: 2;          -- filter write queue rows
  MAXREQ: 2;        -- outstanding requests per requester
  MAXALL: 3;        -- outstanding requests in all
  CREDITS: 0;       -- 1: retried requesters get credits and send credited requests
  MAXGRANTS: 1;     -- grants counting at once

type
  Node: scalarset(NR);
  Line: scalarset(NL);
  Entry: scalarset(NT);
  Way: scalarset(NW);
  QIdx: 0..QCAP-1;
  QCnt: 0..QCAP;
  Count: 0..NT;
  Op: enum { RdShared, RdUnique, WriteBack };   -- WriteBack stands for Evict too
  EState: enum { Idle, Wait, Ready, Look, Active, BiActive };
  L1Kind: enum { NoRequest, Replay, Link, Launch, Retry, Stall };
  L4Kind: enum { NoLookup, Hit, Alloc, Evict, Redo };

  -- FILTER
  WayEntry: record
    v: boolean;
    tag: Line;
    pres: array [Node] of boolean;
    ownv: boolean;
    own: Node;
  end;
  Row: array [Way] of WayEntry;
  Pins: array [Way] of boolean;

  -- TRACKER
  TrackerEntry: record
    st: EState;
    line: Line;
    req: Node;
    op: Op;
    cred: boolean;      -- credited request not yet head of its chain
    nextv: boolean;
    next: Entry;
    wayv: boolean;      -- way recorded after L3, pinned while active
    way: Way;
    pend: array [Node] of boolean;   -- holders invalidated at completion
  end;

  -- PIPELINE
  Ingress: record v: boolean; r: Node; a: Line; o: Op; cr: boolean; end;
  Slot: record v: boolean; e: Entry; ram: Row; end;   -- RAM row read in L1
  Stage: record v: boolean; e: Entry; row: Row; pin: Pins; end;

var
  ram: Row;
  wq: array [QIdx] of Row;
  wqn: QCnt;
  l0: Ingress;
  l2: Slot;
  l3: Stage;
  l4: Stage;
  ent: array [Entry] of TrackerEntry;
  holds: array [Node] of array [Line] of boolean;   -- requester copies
  owed: array [Node] of boolean;     -- retried, owed a protocol credit
  grantv: boolean;                   -- granted credit not yet used
  grantee: Node;

-- FILTER HELPERS

-- the RAM row overlaid by the newest queued row
function view(): Row;
begin
  if wqn > 0 then return wq[wqn - 1]; endif;
  return ram;
end;

function hits(row: Row; x: Line): boolean;
begin
  for w: Way do
    if row[w].v then
      if row[w].tag = x then return true; endif;
    endif;
  endfor;
  return false;
end;

function hitWay(row: Row; x: Line): Way;
begin
  for w: Way do
    if row[w].v then
      if row[w].tag = x then return w; endif;
    endif;
  endfor;
  error "line not in the row";
end;

function hasFree(row: Row): boolean;
begin
  for w: Way do
    if !row[w].v then return true; endif;
  endfor;
  return false;
end;

function allPinned(pin: Pins): boolean;
begin
  for w: Way do
    if !pin[w] then return false; endif;
  endfor;
  return true;
end;

-- ways held by chain heads that finished their lookup
function pinned(): Pins;
var pin: Pins;
begin
  for w: Way do pin[w] := false; endfor;
  for e: Entry do
    if ent[e].st = Active then
      if ent[e].wayv then pin[ent[e].way] := true; endif;
    endif;
  endfor;
  return pin;
end;

-- TRACKER HELPERS

function freeCount(): Count;
var n: Count;
begin
  n := 0;
  for e: Entry do
    if ent[e].st = Idle then n := n + 1; endif;
  endfor;
  return n;
end;

function chainCount(x: Line): Count;
var n: Count;
begin
  n := 0;
  for e: Entry do
    if ent[e].st != Idle then
      if ent[e].line = x then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- grants that count against the limit: unused, in the ingress register, or
-- held by an entry that is not yet head of its chain
function grants(): Count;
var n: Count;
begin
  n := 0;
  if grantv then n := n + 1; endif;
  if l0.v then
    if l0.cr then n := n + 1; endif;
  endif;
  for e: Entry do
    if ent[e].st = Wait then
      if ent[e].cred then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- a new request from r fits the requester limits
function requestRoom(r: Node): boolean;
var own: Count; all: Count;
begin
  own := 0;
  all := 0;
  for e: Entry do
    if ent[e].st = Wait | ent[e].st = Ready | ent[e].st = Look |
       ent[e].st = Active then
      all := all + 1;
      if ent[e].req = r then own := own + 1; endif;
    endif;
  endfor;
  return own < MAXREQ & all < MAXALL;
end;

-- the ingress register is empty whenever this is asked
function outstanding(r: Node; x: Line): boolean;
begin
  for e: Entry do
    if ent[e].st = Wait | ent[e].st = Ready | ent[e].st = Look |
       ent[e].st = Active then
      if ent[e].req = r & ent[e].line = x then return true; endif;
    endif;
  endfor;
  return false;
end;

-- PIPELINE DECISIONS (from the state at the start of the cycle)

function inFlight(): Count;
var n: Count;
begin
  n := 0;
  if l2.v then n := n + 1; endif;
  if l3.v then n := n + 1; endif;
  if l4.v then n := n + 1; endif;
  return n;
end;

-- same-set rule: with one set, any lookup in L2, L3 or L4 holds L1
function setBusy(): boolean;
begin
  return l2.v | l3.v | l4.v;
end;

-- each lookup in flight may still push a row, so count them against the queue
function queueRoom(): boolean;
begin
  return wqn + inFlight() + 1 <= QCAP;
end;

function canLaunch(): boolean;
begin
  return !setBusy() & queueRoom();
end;

-- replays win L1 over new requests
function replayOK(p: Entry): boolean;
begin
  return ent[p].st = Ready & canLaunch();
end;

-- each line has at most one head, so the inputs name lines
function activeOf(x: Line): boolean;
begin
  for e: Entry do
    if ent[e].st = Active | ent[e].st = BiActive then
      if ent[e].line = x then return true; endif;
    endif;
  endfor;
  return false;
end;

function replayOf(x: Line): boolean;
begin
  for e: Entry do
    if ent[e].st = Ready then
      if ent[e].line = x then return replayOK(e); endif;
    endif;
  endfor;
  return false;
end;

function anyReplay(): boolean;
begin
  if !canLaunch() then return false; endif;
  for e: Entry do
    if ent[e].st = Ready then return true; endif;
  endfor;
  return false;
end;

-- with every way pinned or no entry for the back-invalidation, nothing is
-- written and the head looks the line up again later
function l4Outcome(): L4Kind;
var e: Entry;
begin
  if !l4.v then return NoLookup; endif;
  e := l4.e;
  if ent[e].op = WriteBack | hits(l4.row, ent[e].line) then return Hit; endif;
  if hasFree(l4.row) then return Alloc; endif;
  if allPinned(l4.pin) | freeCount() = 0 then return Redo; endif;
  return Evict;
end;

function wayChoice(): boolean;
var k: L4Kind;
begin
  k := l4Outcome();
  return k = Alloc | k = Evict;
end;

-- an invalid way first, else a way not pinned at L2
function wayOK(w: Way): boolean;
begin
  switch l4Outcome()
  case Alloc: return !l4.row[w].v;
  case Evict: return !l4.pin[w];
  else return false;
  endswitch;
end;

-- what the request in the ingress register does when no replay takes L1
function l0Kind(): L1Kind;
var free: Count; chain: Count;
begin
  if !l0.v then return NoRequest; endif;
  free := freeCount();
  chain := chainCount(l0.a);
  if l0.cr then
    if l4Outcome() = Evict then free := free - 1; endif;
    if free = 0 then return Stall; endif;
  else
    if grantv & free > 0 then free := free - 1; endif;   -- entry reserved by the grant
    if free <= BIRES | chain >= CAP then return Retry; endif;
  endif;
  if chain > 0 then return Link; endif;
  if canLaunch() then return Launch; endif;
  return Stall;
end;

function l1Kind(doReplay: boolean): L1Kind;
begin
  if doReplay then return Replay; endif;
  return l0Kind();
end;

-- the bank read in L1 blocks a write from the queue
function drainOK(doReplay: boolean; drain: boolean): boolean;
var k: L1Kind;
begin
  if !drain then return true; endif;
  k := l1Kind(doReplay);
  return k != Replay & k != Launch;
end;

function opAllowed(held: boolean; o: Op): boolean;
begin
  if o = WriteBack then return held; endif;
  return !held;
end;

-- TRACKER UPDATES

procedure clearEntry(e: Entry);
begin
  undefine ent[e];
  ent[e].st := Idle;
end;

procedure wake(e: Entry);
begin
  assert ent[e].st = Wait "woken entry was not waiting";
  ent[e].st := Ready;
  ent[e].cred := false;
end;

-- the entry leaves and the next one becomes head in the same cycle
procedure release(e: Entry);
begin
  if ent[e].nextv then wake(ent[e].next); endif;
  clearEntry(e);
end;

procedure complete(c: Entry);
var x: Line;
begin
  x := ent[c].line;
  if ent[c].st = BiActive | ent[c].op = RdUnique then
    for n: Node do
      if ent[c].pend[n] then holds[n][x] := false; endif;
    endfor;
  endif;
  if ent[c].st = Active then
    holds[ent[c].req][x] := (ent[c].op != WriteBack);
  endif;
  release(c);
end;

procedure newEntry(n: Entry; a: Line; r: Node; o: Op; cr: boolean);
begin
  undefine ent[n];
  ent[n].st := Wait;
  ent[n].line := a;
  ent[n].req := r;
  ent[n].op := o;
  ent[n].cred := cr;
  ent[n].nextv := false;
  ent[n].wayv := false;
end;

-- Back-invalidation entry through the second CAM port. It goes ahead of every
-- entry of the victim line that has not looked up. A victim line has no
-- entry that finished its lookup, because its way would be pinned, so the
-- back-invalidation always becomes the head.
procedure insertBackInv(b: Entry; y: Line; pres: array [Node] of boolean);
var h: Entry; found: boolean;
begin
  undefine ent[b];
  ent[b].st := BiActive;
  ent[b].line := y;
  ent[b].pend := pres;
  ent[b].cred := false;
  ent[b].wayv := false;

  found := false;
  for e: Entry do
    if e != b & ent[e].st != Idle then
      if ent[e].line = y then
        assert ent[e].st != Look "lookup of the victim line slipped past the eviction";
        assert ent[e].st != Active "victim line has an entry that finished its lookup";
        assert ent[e].st != BiActive "victim line already under back-invalidation";
        if ent[e].st = Ready then h := e; found := true; endif;
      endif;
    endif;
  endfor;
  ent[b].nextv := found;
  if found then
    ent[b].next := h;
    ent[h].st := Wait;
  endif;
end;

-- filter update and entry state at L4
procedure lookupDone(e: Entry; k4: L4Kind; w: Way; var row: Row;
                     var free: array [Entry] of boolean);
var x: Line; rq: Node; hw: Way; hasWay: boolean; b: Entry; got: boolean;
begin
  x := ent[e].line;
  rq := ent[e].req;
  hasWay := true;
  switch k4
  case Alloc:
    hw := w;
  case Evict:
    hw := w;
    got := false;
    for f: Entry do
      if free[f] & !got then b := f; got := true; endif;
    endfor;
    assert got "no entry for the back-invalidation";
    free[b] := false;
    insertBackInv(b, row[w].tag, row[w].pres);
  else
    hasWay := hits(row, x);
    if hasWay then hw := hitWay(row, x); endif;
  endswitch;

  for m: Node do ent[e].pend[m] := false; endfor;
  if k4 = Alloc | k4 = Evict then
    -- the new line takes the way
    undefine row[hw];
    row[hw].v := true;
    row[hw].tag := x;
    for m: Node do row[hw].pres[m] := (m = rq); endfor;
    row[hw].ownv := (ent[e].op = RdUnique);
    if ent[e].op = RdUnique then row[hw].own := rq; endif;
  else
    switch ent[e].op
    case RdShared:
      -- the owner keeps its record and the requester is added
      row[hw].pres[rq] := true;
    case RdUnique:
      for m: Node do
        ent[e].pend[m] := (m != rq & row[hw].pres[m]);
        row[hw].pres[m] := (m = rq);
      endfor;
      row[hw].ownv := true;
      row[hw].own := rq;
    case WriteBack:
      ent[e].pend[rq] := true;
      if hasWay then
        row[hw].pres[rq] := false;
        if row[hw].ownv then
          if row[hw].own = rq then
            row[hw].ownv := false;
            undefine row[hw].own;
          endif;
        endif;
        if !exists m: Node do row[hw].pres[m] endexists then
          undefine row[hw];
          row[hw].v := false;
        endif;
      endif;
    endswitch;
  endif;

  ent[e].st := Active;
  ent[e].wayv := hasWay;
  if hasWay then ent[e].way := hw; endif;
end;

-- STEP OF ONE CYCLE

procedure cycle(doComplete: boolean; cl: Line; doReplay: boolean; pl: Line;
                w: Way; drain: boolean);
var
  c: Entry;
  p: Entry;
  k1: L1Kind;
  k4: L4Kind;
  free: array [Entry] of boolean;
  snap: Row;
  pins: Pins;
  push: boolean;
  row: Row;
  e: Entry;
  n: Entry;
  got: boolean;
  t: Entry;
  tail: boolean;
  i: QCnt;
begin
  -- decisions from the registered state
  for f: Entry do
    if ent[f].st = Active | ent[f].st = BiActive then
      if doComplete then
        if ent[f].line = cl then c := f; endif;
      endif;
    elsif ent[f].st = Ready then
      if doReplay then
        if ent[f].line = pl then p := f; endif;
      endif;
    endif;
  endfor;
  k4 := l4Outcome();
  k1 := l1Kind(doReplay);
  for f: Entry do free[f] := (ent[f].st = Idle); endfor;
  if l2.v then
    -- RAM data from the L1 read, forwarding from the queue
    if wqn > 0 then snap := wq[wqn - 1]; else snap := l2.ram; endif;
    pins := pinned();
  endif;
  push := false;

  -- COMPLETION
  if doComplete then complete(c); endif;

  -- L4
  if k4 != NoLookup then
    e := l4.e;
    switch k4
    case Redo:
      ent[e].st := Ready;
    else
      row := l4.row;
      lookupDone(e, k4, w, row, free);
      push := true;
    endswitch;
  endif;

  -- SHIFT
  l4 := l3;
  if l2.v then
    l3.v := true;
    l3.e := l2.e;
    l3.row := snap;
    l3.pin := pins;
  else
    undefine l3;
    l3.v := false;
  endif;
  undefine l2;
  l2.v := false;

  -- L1
  switch k1
  case Replay:
    ent[p].st := Look;
    l2.v := true;
    l2.e := p;
    l2.ram := ram;
  case Link, Launch:
    got := false;
    for f: Entry do
      if free[f] & !got then n := f; got := true; endif;
    endfor;
    assert got "no free entry for an accepted request";
    newEntry(n, l0.a, l0.r, l0.o, l0.cr);
    if k1 = Launch then
      ent[n].st := Look;
      ent[n].cred := false;
      l2.v := true;
      l2.e := n;
      l2.ram := ram;
    else
      -- link behind the tail as it stands after this cycle's releases
      tail := false;
      for f: Entry do
        if f != n & ent[f].st != Idle then
          if ent[f].line = l0.a & !ent[f].nextv then t := f; tail := true; endif;
        endif;
      endfor;
      if tail then
        ent[t].nextv := true;
        ent[t].next := n;
      else
        ent[n].st := Ready;
        ent[n].cred := false;
      endif;
    endif;
    undefine l0;
    l0.v := false;
  case Retry:
    if CREDITS = 1 then owed[l0.r] := true; endif;
    undefine l0;
    l0.v := false;
  else
  endswitch;

  -- WRITE QUEUE
  if drain then
    ram := wq[0];
    for j: QIdx do
      if j + 1 < wqn then wq[j] := wq[j + 1]; endif;
    endfor;
    wqn := wqn - 1;
    undefine wq[wqn];
  endif;
  if push then
    assert wqn < QCAP "filter write queue overflow";

    -- Older copies of the row are shadowed by this one and never read again,
    -- so they are left undefined. A read of one would stop the search.
    undefine ram;
    for j: QIdx do
      if j < wqn then undefine wq[j]; endif;
    endfor;
    i := wqn;
    wq[i] := row;
    wqn := wqn + 1;
  endif;
end;

-- START STATE

startstate
begin
  for w: Way do
    undefine ram[w];
    ram[w].v := false;
  endfor;
  undefine wq;
  wqn := 0;
  undefine l0;
  l0.v := false;
  undefine l2;
  l2.v := false;
  undefine l3;
  l3.v := false;
  undefine l4;
  l4.v := false;
  for e: Entry do clearEntry(e); endfor;
  for n: Node do
    for x: Line do holds[n][x] := false; endfor;
    owed[n] := false;
  endfor;
  grantv := false;
  undefine grantee;
end;

-- ONE RULE PER CLOCK CYCLE
-- The parameters are the inputs of the cycle: the line whose active entry
-- completes its outstanding work, the line whose replay the arbiter picks,
-- whether the queue head drains and, when L4 takes a way for a new line,
-- which one. Cheap conditions come first in each guard, because every guard
-- is tried on a copy of the state.

ruleset drain: boolean do

  rule "cycle"
    (!drain | wqn > 0) &
    !anyReplay() &
    !wayChoice() &
    drainOK(false, drain)
  ==>
  var c: Line; p: Line; w: Way;
  begin
    cycle(false, c, false, p, w, drain);
  end;

  ruleset w: Way do
    rule "cycle with way choice"
      (!drain | wqn > 0) &
      !anyReplay() &
      wayOK(w) &
      drainOK(false, drain)
    ==>
    var c: Line; p: Line;
    begin
      cycle(false, c, false, p, w, drain);
    end;
  end;

  ruleset p: Line do
    rule "cycle with replay"
      (!drain | wqn > 0) &
      replayOf(p) &
      !wayChoice() &
      drainOK(true, drain)
    ==>
    var c: Line; w: Way;
    begin
      cycle(false, c, true, p, w, drain);
    end;
  end;

  ruleset p: Line; w: Way do
    rule "cycle with replay, way choice"
      (!drain | wqn > 0) &
      replayOf(p) &
      wayOK(w) &
      drainOK(true, drain)
    ==>
    var c: Line;
    begin
      cycle(false, c, true, p, w, drain);
    end;
  end;

  ruleset c: Line do
    rule "cycle with completion"
      (!drain | wqn > 0) &
      activeOf(c) &
      !anyReplay() &
      !wayChoice() &
      drainOK(false, drain)
    ==>
    var p: Line; w: Way;
    begin
      cycle(true, c, false, p, w, drain);
    end;
  end;

  ruleset c: Line; w: Way do
    rule "cycle with completion, way choice"
      (!drain | wqn > 0) &
      activeOf(c) &
      !anyReplay() &
      wayOK(w) &
      drainOK(false, drain)
    ==>
    var p: Line;
    begin
      cycle(true, c, false, p, w, drain);
    end;
  end;

  ruleset c: Line; p: Line do
    rule "cycle with completion, replay"
      (!drain | wqn > 0) &
      activeOf(c) &
      replayOf(p) &
      !wayChoice() &
      drainOK(true, drain)
    ==>
    var w: Way;
    begin
      cycle(true, c, true, p, w, drain);
    end;
  end;

  ruleset c: Line; p: Line; w: Way do
    rule "cycle with completion, replay, way choice"
      (!drain | wqn > 0) &
      activeOf(c) &
      replayOf(p) &
      wayOK(w) &
      drainOK(true, drain)
    ==>
    begin
      cycle(true, c, true, p, w, drain);
    end;
  end;

end;

-- REQUESTS AND CREDITS
-- A request is written into the ingress register at a clock edge, so a rule
-- that fills the empty register between two cycles reaches the same states as
-- a request input of the cycle that empties it. A credited request spends
-- the granted credit of its requester.

ruleset r: Node; a: Line; o: Op; cr: 0..CREDITS do
  rule "request reaches the ingress register"
    !l0.v & opAllowed(holds[r][a], o) & requestRoom(r) & !outstanding(r, a) &
    (cr = 0 | (grantv & grantee = r))
  ==>
  begin
    l0.v := true;
    l0.r := r;
    l0.a := a;
    l0.o := o;
    l0.cr := (cr = 1);
    if cr = 1 then
      grantv := false;
      undefine grantee;
    endif;
  end;
end;

-- PCrdGrant reserves an entry beyond the back-invalidation reserve
ruleset r: Node do
  rule "protocol credit granted"
    owed[r] & grants() < MAXGRANTS & freeCount() > BIRES
  ==>
  begin
    owed[r] := false;
    grantv := true;
    grantee := r;
  end;
end;

-- CHECK HELPERS

-- one head per line, every waiting entry linked from exactly one entry of its
-- line, and the walk from the head reaches every entry of the line
function chainsOK(): boolean;
var
  entries: array [Line] of Count;
  heads: array [Line] of Count;
  preds: array [Entry] of Count;
  st: EState;
  f: Entry;
  n: Count;
begin
  for x: Line do entries[x] := 0; heads[x] := 0; endfor;
  for e: Entry do preds[e] := 0; endfor;
  for e: Entry do
    st := ent[e].st;
    if st != Idle then
      entries[ent[e].line] := entries[ent[e].line] + 1;
      if st = Ready | st = Look | st = Active | st = BiActive then
        heads[ent[e].line] := heads[ent[e].line] + 1;
      endif;
      if ent[e].nextv then
        f := ent[e].next;
        if ent[f].st != Wait then return false; endif;
        if ent[f].line != ent[e].line then return false; endif;
        preds[f] := preds[f] + 1;
      endif;
    endif;
  endfor;
  for x: Line do
    if entries[x] > 0 & heads[x] != 1 then return false; endif;
  endfor;
  for e: Entry do
    st := ent[e].st;
    if st = Wait then
      if preds[e] != 1 then return false; endif;
    elsif st != Idle then
      if preds[e] != 0 then return false; endif;
      n := 1;
      f := e;
      while ent[f].nextv & n < NT do
        f := ent[f].next;
        n := n + 1;
      endwhile;
      if ent[f].nextv | n != entries[ent[e].line] then return false; endif;
    endif;
  endfor;
  return true;
end;

function oneActive(): boolean;
var act: array [Line] of boolean; st: EState;
begin
  for x: Line do act[x] := false; endfor;
  for e: Entry do
    st := ent[e].st;
    if st = Active | st = BiActive then
      if act[ent[e].line] then return false; endif;
      act[ent[e].line] := true;
    endif;
  endfor;
  return true;
end;

function stagesOK(): boolean;
var n: Count;
begin
  n := 0;
  for e: Entry do
    if ent[e].st = Look then n := n + 1; endif;
  endfor;
  if n != inFlight() then return false; endif;
  if l2.v then
    if ent[l2.e].st != Look then return false; endif;
    if l3.v then if l2.e = l3.e then return false; endif; endif;
    if l4.v then if l2.e = l4.e then return false; endif; endif;
  endif;
  if l3.v then
    if ent[l3.e].st != Look then return false; endif;
    if l4.v then if l3.e = l4.e then return false; endif; endif;
  endif;
  if l4.v then
    if ent[l4.e].st != Look then return false; endif;
  endif;
  return true;
end;

-- filter view: a line in one way at most, and an owner that is present
function rowOK(): boolean;
var row: Row;
begin
  row := view();
  for w: Way do
    if row[w].v then
      if row[w].ownv then
        if !row[w].pres[row[w].own] then return false; endif;
      endif;
      for v: Way do
        if w != v & row[v].v then
          if row[w].tag = row[v].tag then return false; endif;
        endif;
      endfor;
    endif;
  endfor;
  return true;
end;

-- Every holder is present in the filter view, unless an active or
-- back-invalidation entry still has to invalidate it.
function holdersCovered(): boolean;
var
  row: Row;
  w: Way;
  st: EState;
  pending: array [Line] of array [Node] of boolean;
begin
  for x: Line do
    for n: Node do pending[x][n] := false; endfor;
  endfor;
  for e: Entry do
    st := ent[e].st;
    if st = BiActive | (st = Active & ent[e].op != RdShared) then
      for n: Node do
        if ent[e].pend[n] then pending[ent[e].line][n] := true; endif;
      endfor;
    endif;
  endfor;
  row := view();
  for x: Line do
    for n: Node do
      if holds[n][x] & !pending[x][n] then
        if !hits(row, x) then return false; endif;
        w := hitWay(row, x);
        if !row[w].pres[n] then return false; endif;
      endif;
    endfor;
  endfor;
  return true;
end;

-- INVARIANTS

invariant "no entry lost from a chain, one head per chain"
  chainsOK();

invariant "at most one active entry per line"
  oneActive();

invariant "every lookup sits in exactly one stage"
  stagesOK();

invariant "grants counting stay within the limit"
  grants() <= MAXGRANTS;

invariant "a line sits in one way at most and its owner is present"
  rowOK();

invariant "filter and pending invalidations are a superset of the holders"
  holdersCovered();

liveness "every entry retires"
  !l0.v & forall e: Entry do ent[e].st = Idle endforall;
