-- Message-level model of the Manresa-HN home: three caching requesters, two lines.

const
  NR: 3;            -- requesters
  NA: 2;            -- lines (the Makefile runs one)
  NV: 2;            -- data values
  OPSET: 0;         -- request family checked in this run, set by the Makefile
  MAXOUT: 2;        -- requests outstanding in the whole system

type
  Node: scalarset(NR);
  Addr: scalarset(NA);
  Val: 0..NV-1;
  QLen: 0..NR;
  CState: enum { I, SC, SD, UC, UCE, UD };
  Op: enum { RdShared, RdUnique, RdPrefUnique, RdOnce, RdOnceCI, RdOnceMI,
             MakeReadUnique, CleanUnique, MakeUnique, Evict, WBFull, WEFull,
             CleanShared, CleanSharedPersist, CleanInvalid, MakeInvalid,
             WUFull, Stash, Atomic, BackInv, StashRead };
  SnpOp: enum { SnpShared, SnpSharedFwd, SnpUnique, SnpUniqueFwd, SnpOnce,
                SnpOnceFwd, SnpCleanShared, SnpCleanInvalid, SnpMakeInvalid,
                SnpStash };
  NodeMsg: enum { MCompData, MComp, MCompDBID, MDBID };

  -- REQUESTER SIDE
  Line: record
    st: CState;
    val: Val;
    busy: boolean;      -- own request outstanding on this line
    op: Op;
    arg: Val;           -- value written by WUFull
    tgt: Node;          -- stash target
    pulling: boolean;   -- stashee waiting for pulled data
  end;

  -- CHANNEL SLOTS, one per requester and line
  ReqSlot: record v: boolean; op: Op; tgt: Node; end;
  SnpSlot: record v: boolean; op: SnpOp; fwdTo: Node; end;
  SnpRspSlot: record
    v: boolean; st: CState; data: boolean; pd: boolean; val: Val;
    fwded: boolean; pull: boolean;
  end;
  ToNodeSlot: record v: boolean; m: NodeMsg; st: CState; val: Val; end;
  ToHomeSlot: record v: boolean; ack: boolean; data: boolean; pd: boolean; val: Val; end;

  -- HOME SIDE
  Home: record
    pres: array [Node] of boolean;
    ownv: boolean;
    own: Node;
    mem: Val;
    pv: boolean;        -- posted write not yet in memory
    pval: Val;
    qlen: QLen;
    q: array [0..NR-1] of Node;   -- hazard chain in arrival order
    act: boolean;       -- a transaction of this line is past L4
    r: Node;
    op: Op;
    stgt: Node;
    grant: CState;
    snpPend: array [Node] of boolean;
    gotData: boolean;
    dirty: boolean;
    dval: Val;
    dataFrom: Node;
    onceV: boolean;     -- ghost: an owner kept its unique copy on SnpOnce
    onceVal: Val;       -- ghost: the newest value when it answered
    own0v: boolean;     -- owner recorded when the snoops were issued
    own0: Node;
    fwded: boolean;
    pull: boolean;
    needWr: boolean;    -- write data still expected
    wrVal: Val;
    needAck: boolean;   -- CompAck still expected
    respDone: boolean;  -- final response to the requester sent
    wantPersist: boolean;
  end;

var
  line: array [Node] of array [Addr] of Line;
  req: array [Node] of array [Addr] of ReqSlot;
  snp: array [Node] of array [Addr] of SnpSlot;
  srsp: array [Node] of array [Addr] of SnpRspSlot;
  tonode: array [Node] of array [Addr] of ToNodeSlot;
  tohome: array [Node] of array [Addr] of ToHomeSlot;
  home: array [Addr] of Home;
  newest: array [Addr] of Val;   -- ghost: the value every read must return
  trusted: array [Node] of boolean;   -- node-table trusted bit, one node is not

-- HELPERS

function memread(a: Addr): Val;
begin
  if home[a].pv then return home[a].pval; else return home[a].mem; endif;
end;

function isDirty(s: CState): boolean;
begin
  return s = UD | s = SD;
end;

function isUnique(s: CState): boolean;
begin
  return s = UC | s = UCE | s = UD;
end;

function allowedOp(s: CState; o: Op): boolean;
begin
  switch s
  case I:
    return o = RdShared | o = RdUnique | o = RdPrefUnique | o = RdOnce |
           o = RdOnceCI | o = RdOnceMI | o = CleanUnique | o = MakeUnique |
           o = CleanShared | o = CleanSharedPersist | o = CleanInvalid |
           o = MakeInvalid | o = WUFull | o = Stash | o = Atomic;
  case SC: return o = MakeReadUnique | o = CleanUnique | o = MakeUnique | o = Evict;
  case SD: return o = MakeReadUnique | o = CleanUnique | o = MakeUnique | o = WBFull;
  case UC: return o = Evict | o = WEFull;
  case UCE: return o = Evict;
  case UD: return o = WBFull;
  endswitch;
  return false;
end;

-- Each run checks one family of requests beside ReadShared, ReadUnique and
-- WriteBackFull, because all of them together do not finish within five
-- minutes. Back-invalidations run in a family of their own (OPSET 6).
function inOpSet(o: Op): boolean;
begin
  switch o
  case RdShared, RdUnique, WBFull:
    return true;
  case RdPrefUnique, RdOnce, Evict:
    return OPSET = 0;
  case MakeReadUnique, CleanUnique:
    return OPSET = 1;
  case WEFull, CleanShared, CleanSharedPersist:
    return OPSET = 2;
  case RdOnceCI, RdOnceMI, MakeInvalid, CleanInvalid:
    return OPSET = 3;
  case MakeUnique:
    return OPSET = 4;
  case WUFull:
    return OPSET = 8;
  case Atomic:
    return OPSET = 7;
  case Stash:
    return OPSET = 5;
  endswitch;
  return false;
end;

-- A requester has one request outstanding at a time, across both lines.
function nodeIdle(n: Node): boolean;
begin
  for b: Addr do
    if line[n][b].busy | line[n][b].pulling then return false; endif;
  endfor;
  return true;
end;

function outstanding(): 0..NR*NA;
var c: 0..NR*NA;
begin
  c := 0;
  for n: Node do
    for b: Addr do
      if line[n][b].busy | line[n][b].pulling then c := c + 1; endif;
    endfor;
  endfor;
  return c;
end;

function others(a: Addr; r: Node): boolean;
begin
  for n: Node do
    if n != r & home[a].pres[n] then return true; endif;
  endfor;
  return false;
end;

function othersBesidesOwner(a: Addr; r: Node): boolean;
begin
  for n: Node do
    if n != r & home[a].pres[n] & !(home[a].ownv & home[a].own = n) then
      return true;
    endif;
  endfor;
  return false;
end;

function anyPend(a: Addr): boolean;
begin
  for n: Node do
    if home[a].snpPend[n] then return true; endif;
  endfor;
  return false;
end;

function lineQuiet(a: Addr): boolean;
begin
  if home[a].act | home[a].qlen != 0 then return false; endif;
  for n: Node do
    if line[n][a].busy | line[n][a].pulling | req[n][a].v | snp[n][a].v | srsp[n][a].v |
       tonode[n][a].v | tohome[n][a].v then
      return false;
    endif;
  endfor;
  return true;
end;

procedure post(a: Addr; v: Val);
begin
  -- a newer whole line replaces a posted one that has not reached memory
  home[a].pv := true;
  home[a].pval := v;
end;

procedure sendNode(n: Node; a: Addr; m: NodeMsg; s: CState; v: Val);
begin
  assert !tonode[n][a].v "response slot to requester already full";
  tonode[n][a].v := true;
  tonode[n][a].m := m;
  tonode[n][a].st := s;
  tonode[n][a].val := v;
end;

procedure sendData(n: Node; a: Addr; s: CState; v: Val);
begin
  assert v = newest[a] "CompData does not carry the newest value";
  sendNode(n, a, MCompData, s, v);
end;

-- ReadOnce takes a snapshot: an owner that keeps its unique copy may store
-- after answering, so the value at its answer is also correct.
procedure sendOnceData(n: Node; a: Addr; v: Val);
begin
  assert v = newest[a] | (home[a].onceV & v = home[a].onceVal)
    "ReadOnce data is older than the owner's answer";
  sendNode(n, a, MCompData, I, v);
end;

procedure snoop(n: Node; a: Addr; s: SnpOp; f: Node);
begin
  assert !snp[n][a].v "snoop slot already full";
  snp[n][a].v := true;
  snp[n][a].op := s;
  snp[n][a].fwdTo := f;
  home[a].snpPend[n] := true;
end;

procedure snoopOthers(a: Addr; r: Node; s: SnpOp);
begin
  for n: Node do
    if n != r & home[a].pres[n] then snoop(n, a, s, r); endif;
  endfor;
end;

procedure clearTxn(a: Addr);
begin
  home[a].act := false;
  undefine home[a].r;
  undefine home[a].op;
  undefine home[a].stgt;
  undefine home[a].grant;
  undefine home[a].dval;
  undefine home[a].dataFrom;
  home[a].own0v := false;
  undefine home[a].own0;
  home[a].onceV := false;
  undefine home[a].onceVal;
  undefine home[a].wrVal;
  home[a].gotData := false;
  home[a].dirty := false;
  home[a].fwded := false;
  home[a].pull := false;
  home[a].needWr := false;
  home[a].needAck := false;
  home[a].respDone := false;
  home[a].wantPersist := false;
  for n: Node do home[a].snpPend[n] := false; endfor;
end;

procedure popHead(a: Addr);
begin
  for i: 0..NR-2 do
    if i + 1 < home[a].qlen then home[a].q[i] := home[a].q[i+1];
    else undefine home[a].q[i];
    endif;
  endfor;
  undefine home[a].q[NR-1];
  home[a].qlen := home[a].qlen - 1;
end;

-- L4 decision for a read that gives the requester a copy
procedure decideShared(a: Addr; r: Node);
var o: Node;
begin
  home[a].grant := SC;
  if home[a].ownv & home[a].own != r then
    o := home[a].own;
    if trusted[o] then snoop(o, a, SnpSharedFwd, r);
    else snoop(o, a, SnpShared, r);
    endif;
  elsif !others(a, r) & !home[a].ownv & trusted[r] then
    home[a].grant := UC;
  endif;
  home[a].pres[r] := true;
  if home[a].grant = UC then
    home[a].ownv := true;
    home[a].own := r;
  endif;
  home[a].needAck := true;
end;

procedure decideUnique(a: Addr; r: Node);
var o: Node;
begin
  home[a].grant := UC;
  if home[a].ownv & home[a].own != r & trusted[home[a].own] &
     !othersBesidesOwner(a, r) then
    o := home[a].own;
    snoop(o, a, SnpUniqueFwd, r);
  else
    snoopOthers(a, r, SnpUnique);
  endif;
  for n: Node do home[a].pres[n] := (n = r); endfor;
  home[a].ownv := true;
  home[a].own := r;
  home[a].needAck := true;
end;

procedure clearFilter(a: Addr);
begin
  for n: Node do home[a].pres[n] := false; endfor;
  home[a].ownv := false;
  undefine home[a].own;
end;

procedure dropHolder(a: Addr; r: Node);
begin
  home[a].pres[r] := false;
  if home[a].ownv & home[a].own = r then
    home[a].ownv := false;
    undefine home[a].own;
  endif;
end;

procedure startTxn(a: Addr; r: Node; o: Op; t: Node);
begin
  home[a].act := true;
  home[a].r := r;
  home[a].op := o;
  home[a].own0v := home[a].ownv;
  if home[a].ownv then home[a].own0 := home[a].own; endif;
  switch o
  case RdShared:
    decideShared(a, r);
  case RdUnique:
    decideUnique(a, r);
  case RdPrefUnique:
    if othersBesidesOwner(a, r) then decideShared(a, r);
    else decideUnique(a, r);
    endif;
  case RdOnce:
    home[a].needAck := true;
    home[a].grant := I;
    if home[a].ownv & home[a].own != r then
      if trusted[home[a].own] then snoop(home[a].own, a, SnpOnceFwd, r);
      else snoop(home[a].own, a, SnpOnce, r);
      endif;
    endif;
  case RdOnceCI:
    home[a].needAck := true;
    home[a].grant := I;
    snoopOthers(a, r, SnpCleanInvalid);
    clearFilter(a);
  case RdOnceMI:
    home[a].needAck := true;
    home[a].grant := I;
    snoopOthers(a, r, SnpUnique);
    clearFilter(a);
  case MakeReadUnique:
    if home[a].pres[r] then
      home[a].grant := UC;
      snoopOthers(a, r, SnpUnique);
      for n: Node do home[a].pres[n] := (n = r); endfor;
      home[a].ownv := true;
      home[a].own := r;
      home[a].needAck := true;
    else
      home[a].op := RdUnique;
      decideUnique(a, r);
    endif;
  case CleanUnique:
    home[a].grant := UC;
    snoopOthers(a, r, SnpCleanInvalid);
    for n: Node do home[a].pres[n] := (n = r); endfor;
    home[a].ownv := true;
    home[a].own := r;
    home[a].needAck := true;
  case MakeUnique:
    home[a].grant := UC;
    snoopOthers(a, r, SnpMakeInvalid);
    for n: Node do home[a].pres[n] := (n = r); endfor;
    home[a].ownv := true;
    home[a].own := r;
    home[a].needAck := true;
  case Evict:
    dropHolder(a, r);
    sendNode(r, a, MComp, I, 0);
    home[a].respDone := true;
  case WBFull, WEFull:
    home[a].dataFrom := r;
    home[a].gotData := home[a].ownv & home[a].own = r;  -- may pass dirty
    home[a].dirty := false;
    dropHolder(a, r);
    sendNode(r, a, MCompDBID, I, 0);
    home[a].needWr := true;
    home[a].respDone := true;
  case CleanShared, CleanSharedPersist:
    home[a].wantPersist := (o = CleanSharedPersist);
    snoopOthers(a, r, SnpCleanShared);
  case CleanInvalid:
    snoopOthers(a, r, SnpCleanInvalid);
    clearFilter(a);
  case MakeInvalid:
    snoopOthers(a, r, SnpMakeInvalid);
    clearFilter(a);
  case WUFull:
    snoopOthers(a, r, SnpMakeInvalid);
    clearFilter(a);
    sendNode(r, a, MDBID, I, 0);
    home[a].needWr := true;
  case Stash:
    -- Comp first, so later requests to the line wait behind the stash
    sendNode(r, a, MComp, I, 0);
    home[a].stgt := t;
    if !home[a].pres[t] & t != r then
      snoop(t, a, SnpStash, t);
    endif;
  case Atomic:
    snoopOthers(a, r, SnpUnique);
    clearFilter(a);
  endswitch;
end;

-- START STATE

ruleset u: Node do
startstate
begin
  for n: Node do trusted[n] := (n != u); endfor;
  for n: Node do
    for a: Addr do
      line[n][a].st := I;
      line[n][a].val := 0;
      line[n][a].busy := false;
      undefine line[n][a].op;
      undefine line[n][a].arg;
      undefine line[n][a].tgt;
      line[n][a].pulling := false;
      undefine req[n][a];
      req[n][a].v := false;
      undefine snp[n][a];
      snp[n][a].v := false;
      undefine srsp[n][a];
      srsp[n][a].v := false;
      undefine tonode[n][a];
      tonode[n][a].v := false;
      undefine tohome[n][a];
      tohome[n][a].v := false;
    endfor;
  endfor;
  for a: Addr do
    undefine home[a];
    for n: Node do home[a].pres[n] := false; endfor;
    home[a].ownv := false;
    home[a].mem := 0;
    home[a].pv := false;
    home[a].qlen := 0;
    clearTxn(a);
    newest[a] := 0;
  endfor;
end;
end;

-- REQUESTERS

ruleset n: Node; a: Addr; o: Op; t: Node; v: Val do
  rule "issue request"
    nodeIdle(n) & !req[n][a].v & outstanding() < MAXOUT &
    (o = Stash -> t != n) & (o = Stash | t = n) & v = (o = WUFull ? 1 : 0) &
    allowedOp(line[n][a].st, o) & inOpSet(o)
  ==>
  begin
    line[n][a].busy := true;
    line[n][a].op := o;
    -- a clean line is given up when its Evict is sent
    if o = Evict then
      line[n][a].st := I;
      line[n][a].val := 0;
    endif;
    if o = WUFull then line[n][a].arg := v; endif;
    if o = Stash then line[n][a].tgt := t; endif;
    req[n][a].v := true;
    req[n][a].op := o;
    if o = Stash then req[n][a].tgt := t; else undefine req[n][a].tgt; endif;
  end;
end;

ruleset n: Node; a: Addr do
  rule "store to a unique line"
    !line[n][a].busy & (line[n][a].st = UC | line[n][a].st = UD)
  ==>
  begin
    line[n][a].st := UD;
    line[n][a].val := (line[n][a].val + 1) % NV;
    newest[a] := line[n][a].val;
  end;

  rule "silent drop of a clean line"
    !line[n][a].busy & !line[n][a].pulling &
    (line[n][a].st = SC | line[n][a].st = UC | line[n][a].st = UCE)
  ==>
  begin
    line[n][a].st := I;
    line[n][a].val := 0;
  end;
end;

-- snoop answers: c picks one of the allowed answers
ruleset n: Node; a: Addr; c: 0..2 do
  rule "answer snoop"
    snp[n][a].v & !srsp[n][a].v
  ==>
  var s: CState; fin: CState; data: boolean; pd: boolean; fwd: boolean;
      ok: boolean; r: Node; give: CState;
  begin
    s := line[n][a].st;
    r := snp[n][a].fwdTo;
    fin := s; data := false; pd := false; fwd := false; ok := true;
    give := I;
    switch snp[n][a].op
    case SnpOnce:
      if isDirty(s) then
        if c = 0 then data := true;
        elsif c = 1 then fin := I; data := true; pd := true;
        else ok := false;
        endif;
      elsif c = 1 then fin := I;
      elsif c = 2 then ok := false;
      endif;
    case SnpOnceFwd:
      if s = I | s = UCE then
        fin := I; ok := (c = 0);
      elsif c = 0 then fwd := true; give := I;
      elsif c = 1 then
        fwd := true; give := I; fin := I;
        if isDirty(s) then data := true; pd := true; endif;
      else ok := false;
      endif;
    case SnpShared, SnpSharedFwd:
      if s = I | s = UCE then
        fin := I; ok := (c = 0);
      elsif isDirty(s) then
        if c = 0 then fin := SD;
        elsif c = 1 then fin := SC; data := true; pd := true;
        else fin := I; data := true; pd := true;
        endif;
        if snp[n][a].op = SnpShared & c = 0 then data := true; endif;
      else
        if c = 0 then fin := SC; elsif c = 1 then fin := I; else ok := false; endif;
      endif;
      if snp[n][a].op = SnpSharedFwd & s != I & s != UCE then
        fwd := true; give := SC;
      endif;
    case SnpUnique, SnpCleanInvalid:
      fin := I;
      if isDirty(s) then data := true; pd := true; ok := (c = 0);
      elsif s = UC | s = SC then data := (c = 1); ok := (c < 2);
      else ok := (c = 0);
      endif;
    case SnpUniqueFwd:
      fin := I;
      ok := (c = 0);
      if s != I & s != UCE then
        fwd := true;
        if isDirty(s) then give := UD; else give := UC; endif;
      endif;
    case SnpMakeInvalid:
      fin := I; ok := (c = 0);
    case SnpCleanShared:
      if isDirty(s) then
        data := true; pd := true;
        if c = 0 then fin := (s = UD ? UC : SC);
        elsif c = 1 then fin := SC;
        else fin := I;
        endif;
      elsif s = UC then
        if c = 0 then fin := UC; elsif c = 1 then fin := SC; else fin := I; endif;
      elsif s = SC then
        if c = 0 then fin := SC; elsif c = 1 then fin := I; else ok := false; endif;
      else
        fin := I; ok := (c = 0);
      endif;
    case SnpStash:
      fin := s;
      if c = 1 & s = I & !line[n][a].busy then
        line[n][a].pulling := true;
      elsif c != 0 then ok := false;
      endif;
    endswitch;
    -- a requester waiting for its dataless MakeReadUnique keeps its copy
    -- on every snoop that does not invalidate it
    if ok & line[n][a].busy & line[n][a].op = MakeReadUnique & s != I & fin = I &
       (snp[n][a].op = SnpOnce | snp[n][a].op = SnpOnceFwd | snp[n][a].op = SnpShared |
        snp[n][a].op = SnpSharedFwd | snp[n][a].op = SnpCleanShared) then
      ok := false;
    endif;
    if ok then
      if fwd then
        sendData(r, a, give, line[n][a].val);
      endif;
      if snp[n][a].op = SnpOnce | snp[n][a].op = SnpOnceFwd then
        home[a].onceV := true;
        home[a].onceVal := newest[a];
      endif;
      srsp[n][a].v := true;
      srsp[n][a].st := fin;
      srsp[n][a].data := data;
      srsp[n][a].pd := pd;
      if data then srsp[n][a].val := line[n][a].val; else undefine srsp[n][a].val; endif;
      srsp[n][a].fwded := fwd;
      srsp[n][a].pull := (snp[n][a].op = SnpStash & line[n][a].pulling);
      line[n][a].st := fin;
      if fin = I then line[n][a].val := 0; endif;
      undefine snp[n][a];
      snp[n][a].v := false;
    endif;
  end;
end;

ruleset n: Node; a: Addr do
  rule "requester takes a response"
    tonode[n][a].v & !tohome[n][a].v
  ==>
  var o: Op;
  begin
    -- a stashee receives pulled data with no request of its own
    if line[n][a].busy then o := line[n][a].op; else o := StashRead; endif;
    switch tonode[n][a].m
    case MCompData:
      if line[n][a].pulling then
        line[n][a].st := tonode[n][a].st;
        line[n][a].val := tonode[n][a].val;
        line[n][a].pulling := false;
        tohome[n][a].v := true; tohome[n][a].ack := true; tohome[n][a].data := false;
        tohome[n][a].pd := false;
      else
        assert line[n][a].busy "CompData for no request";
        if o = RdOnce | o = RdOnceCI | o = RdOnceMI then
          tohome[n][a].v := true; tohome[n][a].ack := true; tohome[n][a].data := false;
          tohome[n][a].pd := false;
        elsif o = Atomic then
          -- no CompAck for atomics
        else
          line[n][a].st := tonode[n][a].st;
          line[n][a].val := tonode[n][a].val;
          tohome[n][a].v := true; tohome[n][a].ack := true; tohome[n][a].data := false;
          tohome[n][a].pd := false;
        endif;
        line[n][a].busy := false;
        undefine line[n][a].op;
      endif;
    case MComp:
      assert line[n][a].busy "Comp for no request";
      switch o
      case MakeReadUnique:
        assert line[n][a].st = SC | line[n][a].st = SD "dataless MakeReadUnique without a copy";
        if tonode[n][a].st = UD | line[n][a].st = SD then line[n][a].st := UD;
        else line[n][a].st := UC;
        endif;
        tohome[n][a].v := true; tohome[n][a].ack := true; tohome[n][a].data := false;
        tohome[n][a].pd := false;
      case CleanUnique:
        if line[n][a].st = SC then line[n][a].st := UC;
        elsif line[n][a].st = SD then line[n][a].st := UD;
        else line[n][a].st := UCE;
        endif;
        tohome[n][a].v := true; tohome[n][a].ack := true; tohome[n][a].data := false;
        tohome[n][a].pd := false;
      case MakeUnique:
        -- the whole line is written at once
        line[n][a].st := UD;
        line[n][a].val := (newest[a] + 1) % NV;
        newest[a] := line[n][a].val;
        tohome[n][a].v := true; tohome[n][a].ack := true; tohome[n][a].data := false;
        tohome[n][a].pd := false;
      case Evict:
        line[n][a].st := I;
        line[n][a].val := 0;
      else
      endswitch;
      line[n][a].busy := false;
      undefine line[n][a].op;
      undefine line[n][a].tgt;
    case MCompDBID:
      assert o = WBFull | o = WEFull "CompDBIDResp for no write";
      tohome[n][a].v := true; tohome[n][a].ack := false;
      tohome[n][a].data := (line[n][a].st != I);
      tohome[n][a].pd := isDirty(line[n][a].st);
      if line[n][a].st != I then tohome[n][a].val := line[n][a].val;
      else undefine tohome[n][a].val;
      endif;
      line[n][a].st := I;
      line[n][a].val := 0;
      line[n][a].busy := false;
      undefine line[n][a].op;
    case MDBID:
      assert o = WUFull "DBIDResp for no write";
      tohome[n][a].v := true; tohome[n][a].ack := false; tohome[n][a].data := true;
      tohome[n][a].pd := false;
      tohome[n][a].val := line[n][a].arg;
    endswitch;
    undefine tonode[n][a];
    tonode[n][a].v := false;
  end;
end;

-- HOME

ruleset n: Node; a: Addr do
  rule "home takes a request into the chain"
    req[n][a].v & home[a].qlen < NR
  ==>
  begin
    home[a].q[home[a].qlen] := n;
    home[a].qlen := home[a].qlen + 1;
    req[n][a].v := false;
    undefine req[n][a].op;
    undefine req[n][a].tgt;
  end;
end;

ruleset a: Addr do
  rule "head of chain looks up the filter (L4)"
    !home[a].act & home[a].qlen > 0
  ==>
  var r: Node;
  begin
    r := home[a].q[0];
    if line[r][a].op = Stash then startTxn(a, r, Stash, line[r][a].tgt);
    else startTxn(a, r, line[r][a].op, r);
    endif;
  end;

  rule "back-invalidation of a line"
    OPSET = 6 & !home[a].act & exists n: Node do home[a].pres[n] endexists
  ==>
  begin
    home[a].act := true;
    home[a].op := BackInv;
    home[a].own0v := home[a].ownv;
    if home[a].ownv then home[a].own0 := home[a].own; endif;
    for n: Node do
      if home[a].pres[n] then snoop(n, a, SnpCleanInvalid, n); endif;
    endfor;
    clearFilter(a);
  end;

  rule "posted write reaches memory"
    home[a].pv
  ==>
  begin
    home[a].mem := home[a].pval;
    home[a].pv := false;
    undefine home[a].pval;
  end;
end;

ruleset n: Node; a: Addr do
  rule "home takes a snoop response"
    srsp[n][a].v
  ==>
  begin
    assert home[a].act & home[a].snpPend[n] "snoop response not expected";
    if srsp[n][a].pd then
      assert home[a].own0v & home[a].own0 = n "dirty claim the filter contradicts";
    endif;
    if srsp[n][a].data then
      home[a].gotData := true;
      home[a].dval := srsp[n][a].val;
      if srsp[n][a].pd then home[a].dirty := true; endif;
    endif;
    if srsp[n][a].fwded then home[a].fwded := true; endif;
    if srsp[n][a].pull then home[a].pull := true; endif;
    home[a].snpPend[n] := false;
    undefine srsp[n][a];
    srsp[n][a].v := false;
  end;

  rule "home takes CompAck or write data"
    tohome[n][a].v
  ==>
  begin
    assert home[a].act "message for an idle line";
    if tohome[n][a].ack then
      assert home[a].needAck & n = home[a].r "unexpected CompAck";
      home[a].needAck := false;
    else
      assert home[a].needWr & n = home[a].r "unexpected write data";
      home[a].needWr := false;
      if tohome[n][a].data then
        if home[a].op = WUFull then
          home[a].wrVal := tohome[n][a].val;
        elsif tohome[n][a].pd then
          -- dirty data is only accepted from the owner recorded at L4
          assert home[a].gotData "dirty write data the filter contradicts";
          post(a, tohome[n][a].val);
        elsif home[a].op = WEFull then
          post(a, tohome[n][a].val);
        endif;
      endif;
      home[a].gotData := false;
    endif;
    undefine tohome[n][a];
    tohome[n][a].v := false;
  end;
end;

-- completion after every snoop answer is in
ruleset a: Addr do
  rule "home completes the transaction"
    home[a].act & !anyPend(a) & !home[a].needWr & !home[a].respDone
  ==>
  var r: Node; o: Op; v: Val;
  begin
    o := home[a].op;
    if o != BackInv then r := home[a].r; endif;
    switch o
    case RdShared, RdUnique, RdPrefUnique, RdOnce, StashRead:
      if !home[a].fwded then
        if home[a].gotData then
          v := home[a].dval;
          if home[a].dirty & home[a].grant = UC & o != RdOnce & o != RdShared then
            home[a].grant := UD;
          elsif home[a].dirty then
            post(a, v);
          endif;
        else
          v := memread(a);
        endif;
        if o = RdOnce then sendOnceData(r, a, v);
        else sendData(r, a, home[a].grant, v);
        endif;
      elsif home[a].dirty then
        post(a, home[a].dval);
      endif;
      home[a].respDone := true;
    case RdOnceCI:
      if home[a].gotData then v := home[a].dval; if home[a].dirty then post(a, v); endif;
      else v := memread(a);
      endif;
      sendData(r, a, I, v);
      home[a].respDone := true;
    case RdOnceMI:
      if home[a].gotData then v := home[a].dval; else v := memread(a); endif;
      sendData(r, a, I, v);
      -- dirty data is dropped, as ReadOnceMakeInvalid permits
      newest[a] := memread(a);
      home[a].respDone := true;
    case MakeReadUnique:
      if home[a].dirty then sendNode(r, a, MComp, UD, 0);
      else sendNode(r, a, MComp, UC, 0);
      endif;
      home[a].respDone := true;
    case CleanUnique:
      if home[a].dirty then post(a, home[a].dval); endif;
      sendNode(r, a, MComp, UC, 0);
      home[a].respDone := true;
    case MakeUnique:
      sendNode(r, a, MComp, UC, 0);
      home[a].respDone := true;
    case CleanShared, CleanSharedPersist, CleanInvalid:
      if home[a].dirty then post(a, home[a].dval); home[a].dirty := false; endif;
      if !(home[a].wantPersist & home[a].pv) then
        if home[a].wantPersist then
          assert home[a].mem = newest[a] | exists m: Node do isDirty(line[m][a].st) endexists
            "persist completed before the newest data reached memory";
        endif;
        sendNode(r, a, MComp, I, 0);
        home[a].respDone := true;
      endif;
    case MakeInvalid:
      newest[a] := memread(a);
      sendNode(r, a, MComp, I, 0);
      home[a].respDone := true;
    case WUFull:
      post(a, home[a].wrVal);
      newest[a] := home[a].wrVal;
      sendNode(r, a, MComp, I, 0);
      home[a].respDone := true;
    case Atomic:
      if home[a].gotData then v := home[a].dval; else v := memread(a); endif;
      sendData(r, a, I, v);
      post(a, (v + 1) % NV);
      newest[a] := (v + 1) % NV;
      home[a].respDone := true;
    case BackInv:
      if home[a].dirty then post(a, home[a].dval); endif;
      home[a].respDone := true;
    case Stash:
      if home[a].pull then
        -- the stashee's read replays through the pipeline as its own lookup
        home[a].op := StashRead;
        home[a].r := home[a].stgt;
        home[a].respDone := false;
        home[a].pull := false;
        home[a].gotData := false;
        home[a].dirty := false;
        home[a].fwded := false;
        decideShared(a, home[a].stgt);
      else
        home[a].respDone := true;
      endif;
    endswitch;
  end;

  rule "home releases the line"
    home[a].act & !anyPend(a) & !home[a].needWr & !home[a].needAck &
    home[a].respDone
  ==>
  begin
    if home[a].op != BackInv then popHead(a); endif;
    clearTxn(a);
  end;
end;

-- INVARIANTS

-- A copy-back or eviction keeps its line held from L4 until the requester
-- has given it up, so its requester is covered while the filter drops it.
function coveredByOwnCopyBack(a: Addr; n: Node): boolean;
begin
  return home[a].act & !isundefined(home[a].r) & home[a].r = n &
         (home[a].op = WBFull | home[a].op = WEFull | home[a].op = Evict);
end;

invariant "single writer or many readers"
  forall a: Addr do forall n: Node do
    isUnique(line[n][a].st) ->
      forall m: Node do m != n -> line[m][a].st = I endforall
  endforall endforall;

invariant "filter is a superset of the holders"
  forall a: Addr do forall n: Node do
    line[n][a].st != I ->
      (home[a].pres[n] | home[a].snpPend[n] | coveredByOwnCopyBack(a, n))
  endforall endforall;

invariant "owner names every unique or dirty holder"
  forall a: Addr do forall n: Node do
    (isUnique(line[n][a].st) | line[n][a].st = SD) ->
      ((home[a].ownv & home[a].own = n) | home[a].snpPend[n] |
       coveredByOwnCopyBack(a, n))
  endforall endforall;

invariant "every valid copy holds the newest value"
  forall a: Addr do forall n: Node do
    (line[n][a].st = SC | line[n][a].st = SD | line[n][a].st = UC |
     line[n][a].st = UD) -> line[n][a].val = newest[a]
  endforall endforall;

invariant "no dirty data lost"
  forall a: Addr do
    (lineQuiet(a) & !exists n: Node do isDirty(line[n][a].st) endexists)
      -> memread(a) = newest[a]
  endforall;

-- Deadlock: while any transaction is under way, some protocol step other
-- than a requester's own store, drop or new request must be enabled.
function protocolCanMove(): boolean;
begin
  for a: Addr do
    if home[a].pv | (!home[a].act & home[a].qlen > 0) then return true; endif;
    if home[a].act & !anyPend(a) & !home[a].needWr & !home[a].respDone then
      return true;
    endif;
    if home[a].act & !anyPend(a) & !home[a].needWr & !home[a].needAck &
       home[a].respDone then
      return true;
    endif;
    for n: Node do
      if req[n][a].v | srsp[n][a].v | tohome[n][a].v |
         (snp[n][a].v & !srsp[n][a].v) | (tonode[n][a].v & !tohome[n][a].v) then
        return true;
      endif;
    endfor;
  endfor;
  return false;
end;

invariant "no deadlock"
  (exists a: Addr do !lineQuiet(a) endexists) -> protocolCanMove();
