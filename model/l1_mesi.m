const
  -- design choices, true = fixed design
  MARK_LEAVING : true;   -- a line is marked leaving before its copy-out starts
  BOUNDED_HOLD : true;   -- a repeated LR never restarts a running hold
  ACK_AFTER_INSTALL : true;  -- GrantAck leaves only after the fill has set the state
  GRANTACK_WITH_ACKS : true; -- GrantAck travels with snoop responses, not requests
  ANSWER_IN_ORDER : true;    -- snoop answers leave in the order the snoops were taken
  L2_TAKES_ALL : true;       -- the L2 takes any request whose line is idle, not only the head
  STALE_PUTM_AT_ONCE : true; -- a PutM from a former owner is answered while its line is busy

  LINES : 2;
  WAYS : 1;
  HOLD_TICKS : 1;
  PEER_LINES : 1;            -- the peer shares line 0 only
  PEER_CACHE : true;         -- the peer cache takes part
  REQ_DEPTH : 4;
  RSP_DEPTH : 4;
  SNP_DEPTH : 2;
  ACK_DEPTH : 4;
  SNP_SLOTS : 2;             -- snoops held by the L1's snoop engine
  WB_BUFFERS : 1;            -- writeback buffers of the L1
  OUTSIDE : true;            -- an outside core writes the lines the peer does not share
  OUTSIDE_KEEPS : false;     -- the outside core may keep a line busy until it has taken another

type
  Line : 0..LINES-1;
  Value : 0..1;
  Agent : enum {LSU, PEER};
  Mesi : enum {I, S, E, M};

  ReqKind : enum {GetS, GetM, Upgrade, PutM, GrantAck};
  RspKind : enum {Data, UpgradeAck, PutAck};
  SnpKind : enum {SnpInv, SnpShared};
  AckKind : enum {Ack, AckData, SnpGrantAck};

  ReqMsg : record kind : ReqKind; line : Line; value : Value; end;
  RspMsg : record kind : RspKind; line : Line; value : Value; grant : Mesi; end;
  SnpMsg : record kind : SnpKind; line : Line; end;
  AckMsg : record kind : AckKind; line : Line; value : Value; end;

  ReqQueue : record count : 0..REQ_DEPTH; slot : array[0..REQ_DEPTH-1] of ReqMsg; end;
  RspQueue : record count : 0..RSP_DEPTH; slot : array[0..RSP_DEPTH-1] of RspMsg; end;
  SnpQueue : record count : 0..SNP_DEPTH; slot : array[0..SNP_DEPTH-1] of SnpMsg; end;
  AckQueue : record count : 0..ACK_DEPTH; slot : array[0..ACK_DEPTH-1] of AckMsg; end;

  -- LSU side
  MissKind : enum {NoMiss, MissS, MissM, MissUpgrade, MissUpgradeLost};
  CopyKind : enum {NoCopy, EvictCopy, SnoopCopy};
  LsuLine : record
    state : Mesi;
    value : Value;           -- undefined when I
    leaving : boolean;       -- marked before the first copy read
    copy : CopyKind;
    copied : Value;          -- words read so far by the copy
    miss : MissKind;
    filled : boolean;        -- Data in the fill buffer, not yet installed
    fillValue : Value;
    fillGrant : Mesi;
    wbBusy : boolean;        -- writeback buffer holds the line until PutAck
    wbValue : Value;
  end;

  SlotPhase : enum {Lookup, Copy, Answer};
  SnoopSlot : record
    phase : SlotPhase;
    kind : SnpKind;
    line : Line;
    ack : AckKind;           -- answer, once known
    value : Value;
    waited : 0..HOLD_TICKS+1;  -- hold ticks spent in lookup
  end;

  SbState : enum {SbEmpty, SbOpen, SbLocked};
  SbKind : enum {Store, Lr, Sc};
  StoreBuffer : record
    state : SbState;
    kind : SbKind;
    line : Line;
  end;

  -- peer cache
  PeerLine : record
    state : Mesi;
    value : Value;
    miss : MissKind;
    wbBusy : boolean;
    wbValue : Value;
  end;

  -- L2 directory
  DirBusy : enum {Idle, WaitSnoop, WaitGrantAck, Kept};
  DirLine : record
    ownerValid : boolean;    -- E or M holder as the L2 sees it
    owner : Agent;
    sharer : array[Agent] of boolean;
    value : Value;
    busy : DirBusy;
    requester : Agent;
    kind : ReqKind;          -- GetS, GetM, or Upgrade answered by UpgradeAck
    outside : boolean;       -- the snoop round is for the outside core
  end;

  -- snoops sent to one agent and not yet answered, oldest first
  SnoopOrder : record count : 0..LINES; line : array[0..LINES-1] of Line; end;

var
  reqQ : array[Agent] of ReqQueue;
  rspQ : array[Agent] of RspQueue;
  snpQ : array[Agent] of SnpQueue;
  ackQ : array[Agent] of AckQueue;

  lsu : array[Line] of LsuLine;
  sb : StoreBuffer;
  resValid : boolean;
  resLine : Line;
  resBroken : boolean;       -- the peer wrote the reserved line
  hold : 0..HOLD_TICKS;
  holdLine : Line;
  engineCount : 0..SNP_SLOTS;
  engine : array[0..SNP_SLOTS-1] of SnoopSlot;

  peer : array[Line] of PeerLine;
  dir : array[Line] of DirLine;
  sent : array[Agent] of SnoopOrder;

  latest : array[Line] of Value;  -- last write in coherence order

  keeping : boolean;         -- the outside core keeps keptLine until it has keptFor
  keptLine : Line;
  keptFor : Line;

-- CHANNELS

procedure SendReq(a : Agent; k : ReqKind; x : Line; v : Value);
begin
  assert reqQ[a].count < REQ_DEPTH "request channel overflow";
  reqQ[a].slot[reqQ[a].count].kind := k;
  reqQ[a].slot[reqQ[a].count].line := x;
  if k = PutM then reqQ[a].slot[reqQ[a].count].value := v; end;
  reqQ[a].count := reqQ[a].count + 1;
end;

procedure PopReqAt(a : Agent; i : 0..REQ_DEPTH-1);
begin
  for j := 0 to REQ_DEPTH-2 do
    if j >= i & j + 1 < reqQ[a].count then reqQ[a].slot[j] := reqQ[a].slot[j+1]; end;
  end;
  reqQ[a].count := reqQ[a].count - 1;
  undefine reqQ[a].slot[reqQ[a].count];
end;

procedure SendRsp(a : Agent; k : RspKind; x : Line; v : Value; g : Mesi);
begin
  assert rspQ[a].count < RSP_DEPTH "response channel overflow";
  rspQ[a].slot[rspQ[a].count].kind := k;
  rspQ[a].slot[rspQ[a].count].line := x;
  if k = Data then
    rspQ[a].slot[rspQ[a].count].value := v;
    rspQ[a].slot[rspQ[a].count].grant := g;
  end;
  rspQ[a].count := rspQ[a].count + 1;
end;

procedure PopRsp(a : Agent);
begin
  for i := 0 to RSP_DEPTH-2 do
    if i + 1 < rspQ[a].count then rspQ[a].slot[i] := rspQ[a].slot[i+1]; end;
  end;
  rspQ[a].count := rspQ[a].count - 1;
  undefine rspQ[a].slot[rspQ[a].count];
end;

-- A snoop for the L1 goes straight into a slot of its snoop engine, which has
-- room for one snoop per line.
procedure SendSnp(a : Agent; k : SnpKind; x : Line);
begin
  sent[a].line[sent[a].count] := x;
  sent[a].count := sent[a].count + 1;
  if a = LSU then
    assert engineCount < SNP_SLOTS "snoop engine overflow";
    for i := 0 to SNP_SLOTS-1 do
      if i < engineCount then
        assert engine[i].line != x "two snoops of one line in the engine";
      end;
    end;
    engine[engineCount].phase := Lookup;
    engine[engineCount].kind := k;
    engine[engineCount].line := x;
    engine[engineCount].waited := 0;
    engineCount := engineCount + 1;
    return;
  end;
  assert snpQ[a].count < SNP_DEPTH "snoop channel overflow";
  snpQ[a].slot[snpQ[a].count].kind := k;
  snpQ[a].slot[snpQ[a].count].line := x;
  snpQ[a].count := snpQ[a].count + 1;
end;

procedure PopSnp(a : Agent);
begin
  for i := 0 to SNP_DEPTH-2 do
    if i + 1 < snpQ[a].count then snpQ[a].slot[i] := snpQ[a].slot[i+1]; end;
  end;
  snpQ[a].count := snpQ[a].count - 1;
  undefine snpQ[a].slot[snpQ[a].count];
end;

procedure SendAck(a : Agent; k : AckKind; x : Line; v : Value);
begin
  assert ackQ[a].count < ACK_DEPTH "snoop response channel overflow";
  ackQ[a].slot[ackQ[a].count].kind := k;
  ackQ[a].slot[ackQ[a].count].line := x;
  if k = AckData then ackQ[a].slot[ackQ[a].count].value := v; end;
  ackQ[a].count := ackQ[a].count + 1;
end;

procedure PopAck(a : Agent);
begin
  for i := 0 to ACK_DEPTH-2 do
    if i + 1 < ackQ[a].count then ackQ[a].slot[i] := ackQ[a].slot[i+1]; end;
  end;
  ackQ[a].count := ackQ[a].count - 1;
  undefine ackQ[a].slot[ackQ[a].count];
end;

-- The L2 takes a snoop answer as the answer of its oldest open snoop.
function OldestSnoop(a : Agent) : Line;
begin
  return sent[a].line[0];
end;

procedure PopSent(a : Agent);
begin
  for i := 0 to LINES-2 do
    if i + 1 < sent[a].count then sent[a].line[i] := sent[a].line[i+1]; end;
  end;
  sent[a].count := sent[a].count - 1;
  undefine sent[a].line[sent[a].count];
end;

-- Every line may owe one GrantAck, so new requests leave that much room. A
-- dirty eviction takes its PutM slot before the copy starts, because a snoop
-- waiting on the copy must never wait on the request channel.
function ReqRoom(a : Agent) : boolean;
var pending : 0..LINES;
begin
  pending := 0;
  if a = LSU then
    for y : Line do
      if lsu[y].copy = EvictCopy then pending := pending + 1; end;
    end;
  end;
  if GRANTACK_WITH_ACKS then
    return reqQ[a].count + pending < REQ_DEPTH;
  else
    return reqQ[a].count + pending < REQ_DEPTH - LINES;
  end;
end;

procedure SendGrantAck(a : Agent; x : Line);
begin
  if GRANTACK_WITH_ACKS then
    SendAck(a, SnpGrantAck, x, 0);
  else
    SendReq(a, GrantAck, x, 0);
  end;
end;

function Other(a : Agent) : Agent;
begin
  if a = LSU then return PEER; else return LSU; end;
end;

-- LSU HELPERS

function Resident(x : Line) : boolean;
begin
  return lsu[x].state != I | lsu[x].copy != NoCopy;
end;

function FreeWay() : boolean;
var used : 0..LINES;
begin
  used := 0;
  for y : Line do
    if Resident(y) then used := used + 1; end;
  end;
  return used < WAYS;
end;

-- The LR hold, a pending Upgrade and the read-modify-write lock pin a way.
function Pinned(x : Line) : boolean;
begin
  return lsu[x].miss = MissUpgrade
       | (hold > 0 & holdLine = x)
       | (sb.state = SbLocked & sb.line = x);
end;

-- A buffer is taken when the eviction copy starts and freed by PutAck.
function WbFree() : boolean;
var used : 0..LINES;
begin
  used := 0;
  for y : Line do
    if lsu[y].wbBusy | lsu[y].copy = EvictCopy then used := used + 1; end;
  end;
  return used < WB_BUFFERS;
end;

function SnoopWaiting(x : Line) : boolean;
begin
  return exists i : 0..SNP_SLOTS-1 do
           i < engineCount & engine[i].phase = Lookup & engine[i].line = x end;
end;

function EngineCopying() : boolean;
begin
  return exists i : 0..SNP_SLOTS-1 do i < engineCount & engine[i].phase = Copy end;
end;

-- A line whose copy-out has started is not owned for drains and atomics.
function Owned(x : Line) : boolean;
begin
  return (lsu[x].state = M | lsu[x].state = E)
       & !(MARK_LEAVING & lsu[x].leaving);
end;

procedure ClearReservation(x : Line);
begin
  if resValid & resLine = x then
    resValid := false;
    undefine resLine;
    resBroken := false;
  end;
end;

procedure CloseSb();
begin
  sb.state := SbEmpty;
  undefine sb.kind;
  undefine sb.line;
end;

procedure LsuInvalidate(x : Line);
begin
  lsu[x].state := I;
  undefine lsu[x].value;
end;

procedure LsuInstall(x : Line);
begin
  lsu[x].state := lsu[x].fillGrant;
  lsu[x].value := lsu[x].fillValue;
  lsu[x].miss := NoMiss;
  lsu[x].filled := false;
  undefine lsu[x].fillValue;
  undefine lsu[x].fillGrant;
end;

-- L2 HELPERS

procedure DirGrant(x : Line; a : Agent; k : ReqKind);
var o : Agent;
begin
  o := Other(a);
  if k = GetS then
    if dir[x].sharer[o] | (dir[x].ownerValid & dir[x].owner = o) then
      dir[x].sharer[a] := true;
      SendRsp(a, Data, x, dir[x].value, S);
    else
      dir[x].ownerValid := true;
      dir[x].owner := a;
      dir[x].sharer[a] := false;
      SendRsp(a, Data, x, dir[x].value, E);
    end;
  else
    dir[x].ownerValid := true;
    dir[x].owner := a;
    dir[x].sharer[a] := false;
    dir[x].sharer[o] := false;
    if k = Upgrade then
      SendRsp(a, UpgradeAck, x, 0, I);
    else
      SendRsp(a, Data, x, dir[x].value, M);
    end;
  end;
  dir[x].busy := WaitGrantAck;
  dir[x].requester := a;
  undefine dir[x].kind;
end;

startstate
begin
  undefine reqQ; undefine rspQ; undefine snpQ; undefine ackQ;
  for a : Agent do
    reqQ[a].count := 0; rspQ[a].count := 0;
    snpQ[a].count := 0; ackQ[a].count := 0;
  end;
  undefine lsu; undefine peer; undefine dir;
  for x : Line do
    lsu[x].state := I; lsu[x].leaving := false; lsu[x].copy := NoCopy;
    lsu[x].miss := NoMiss; lsu[x].filled := false; lsu[x].wbBusy := false;
    peer[x].state := I; peer[x].miss := NoMiss; peer[x].wbBusy := false;
    dir[x].ownerValid := false;
    dir[x].sharer[LSU] := false; dir[x].sharer[PEER] := false;
    dir[x].value := 0; dir[x].busy := Idle; dir[x].outside := false;
    latest[x] := 0;
  end;
  undefine sb; sb.state := SbEmpty;
  resValid := false; undefine resLine; resBroken := false;
  hold := 0; undefine holdLine;
  engineCount := 0; undefine engine;
  undefine sent;
  for a : Agent do sent[a].count := 0; end;
  keeping := false; undefine keptLine; undefine keptFor;
end;

-- LSU LOADS

ruleset x : Line do

  rule "lsu load hit"
    lsu[x].state != I
  ==>
  begin
    assert lsu[x].value = latest[x] "load returned a stale value";
  end;

  rule "lsu load miss"
    lsu[x].state = I & lsu[x].copy = NoCopy & lsu[x].miss = NoMiss
    & ReqRoom(LSU)
  ==>
  begin
    lsu[x].miss := MissS;
    SendReq(LSU, GetS, x, 0);
  end;

end;

-- STORE BUFFER

ruleset x : Line; k : SbKind do
  rule "commit to store buffer"
    sb.state = SbEmpty & (k != Sc | resValid)
  ==>
  begin
    sb.state := SbOpen;
    sb.kind := k;
    sb.line := x;
  end;
end;

-- An SC without a reservation fails at once and needs no ownership.
rule "sc fails"
  sb.state = SbOpen & sb.kind = Sc & !(resValid & resLine = sb.line)
==>
begin
  CloseSb();
end;

rule "store buffer requests ownership"
  sb.state = SbOpen & (lsu[sb.line].state = S | lsu[sb.line].state = I)
  & lsu[sb.line].miss = NoMiss & ReqRoom(LSU)
  & (sb.kind != Sc | (resValid & resLine = sb.line))
==>
begin
  if lsu[sb.line].state = S then
    lsu[sb.line].miss := MissUpgrade;
    SendReq(LSU, Upgrade, sb.line, 0);
  else
    lsu[sb.line].miss := MissM;
    SendReq(LSU, GetM, sb.line, 0);
  end;
end;

-- two-step drain
rule "store drain read"
  sb.state = SbOpen & sb.kind = Store & Owned(sb.line)
==>
begin
  lsu[sb.line].state := M;
  sb.state := SbLocked;
end;

rule "store drain write"
  sb.state = SbLocked
==>
begin
  assert lsu[sb.line].state = M "drain wrote a line it does not own";
  lsu[sb.line].value := 1 - latest[sb.line];
  latest[sb.line] := 1 - latest[sb.line];
  CloseSb();
end;

rule "lr executes"
  sb.state = SbOpen & sb.kind = Lr & Owned(sb.line)
  & !(BOUNDED_HOLD & (SnoopWaiting(sb.line) & !(hold > 0 & holdLine = sb.line)))
==>
begin
  lsu[sb.line].state := M;
  assert lsu[sb.line].value = latest[sb.line] "LR returned a stale value";
  if !(BOUNDED_HOLD & hold > 0 & holdLine = sb.line) then
    hold := HOLD_TICKS;
    holdLine := sb.line;
  end;
  resValid := true;
  resLine := sb.line;
  resBroken := false;
  CloseSb();
end;

rule "sc succeeds"
  sb.state = SbOpen & sb.kind = Sc & resValid & resLine = sb.line
  & Owned(sb.line)
==>
begin
  assert !resBroken "SC succeeded after a peer write to the reserved line";
  lsu[sb.line].state := M;
  lsu[sb.line].value := 1 - latest[sb.line];
  latest[sb.line] := 1 - latest[sb.line];
  ClearReservation(sb.line);
  hold := 0;
  undefine holdLine;
  CloseSb();
end;

-- The hold counts down on its own. A snoop for the held line counts the ticks
-- it waited.
rule "lr hold tick"
  hold > 0
==>
begin
  for i := 0 to SNP_SLOTS-1 do
    if i < engineCount then
      if engine[i].phase = Lookup & engine[i].line = holdLine then
        engine[i].waited := engine[i].waited + 1;
      end;
    end;
  end;
  hold := hold - 1;
  if hold = 0 then undefine holdLine; end;
end;

-- EVICTION

ruleset x : Line do

  rule "lsu evict clean"
    (lsu[x].state = S | lsu[x].state = E) & lsu[x].copy = NoCopy & !Pinned(x)
  ==>
  begin
    LsuInvalidate(x);
    ClearReservation(x);
  end;

  rule "lsu evict dirty copy"
    lsu[x].state = M & lsu[x].copy = NoCopy & !Pinned(x) & !lsu[x].wbBusy
    & WbFree() & ReqRoom(LSU)
  ==>
  begin
    lsu[x].leaving := true;
    lsu[x].copy := EvictCopy;
    lsu[x].copied := lsu[x].value;
  end;

  rule "lsu evict dirty done"
    lsu[x].copy = EvictCopy
  ==>
  begin
    lsu[x].wbBusy := true;
    lsu[x].wbValue := lsu[x].copied;
    SendReq(LSU, PutM, x, lsu[x].copied);
    LsuInvalidate(x);
    ClearReservation(x);
    lsu[x].leaving := false;
    lsu[x].copy := NoCopy;
    undefine lsu[x].copied;
  end;

end;

-- LSU RESPONSES

rule "lsu response"
  rspQ[LSU].count > 0
==>
var x : Line;
begin
  x := rspQ[LSU].slot[0].line;
  switch rspQ[LSU].slot[0].kind
  case Data:
    if lsu[x].miss = MissS then
      if rspQ[LSU].slot[0].grant = M | rspQ[LSU].slot[0].grant = I then
        error "GetS answered with an unexpected grant";
      end;
    elsif lsu[x].miss = MissM | lsu[x].miss = MissUpgradeLost then
      if rspQ[LSU].slot[0].grant != M then
        error "GetM answered without M";
      end;
    else
      error "Data without a matching miss";
    end;
    if lsu[x].filled then error "second Data for one miss"; end;
    lsu[x].filled := true;
    lsu[x].fillValue := rspQ[LSU].slot[0].value;
    lsu[x].fillGrant := rspQ[LSU].slot[0].grant;
    if !ACK_AFTER_INSTALL then
      SendGrantAck(LSU, x);
    end;
  case UpgradeAck:
    if lsu[x].miss != MissUpgrade | lsu[x].state != S then
      error "UpgradeAck without an S copy and a pending Upgrade";
    end;
    lsu[x].state := M;
    lsu[x].miss := NoMiss;
    SendGrantAck(LSU, x);
  case PutAck:
    if !lsu[x].wbBusy then error "PutAck without a writeback"; end;
    lsu[x].wbBusy := false;
    undefine lsu[x].wbValue;
  end;
  PopRsp(LSU);
end;

-- Install needs a free way. The victim leaves through the eviction rules above.
ruleset x : Line do
  rule "lsu fill install"
    lsu[x].filled & lsu[x].state = I & lsu[x].copy = NoCopy & FreeWay()
  ==>
  begin
    LsuInstall(x);
    if ACK_AFTER_INSTALL then
      SendGrantAck(LSU, x);
    end;
  end;
end;

-- LSU SNOOPS

procedure SendAnswer(i : 0..SNP_SLOTS-1);
begin
  if engine[i].ack = AckData then
    SendAck(LSU, AckData, engine[i].line, engine[i].value);
  else
    SendAck(LSU, Ack, engine[i].line, 0);
  end;
  for j := 0 to SNP_SLOTS-2 do
    if j >= i & j + 1 < engineCount then engine[j] := engine[j+1]; end;
  end;
  engineCount := engineCount - 1;
  undefine engine[engineCount];
end;

-- The oldest slot answers at once, and takes the answers of younger slots
-- that were done before it with it.
procedure SnoopAnswer(i : 0..SNP_SLOTS-1; k : AckKind; v : Value);
begin
  engine[i].phase := Answer;
  engine[i].ack := k;
  if k = AckData then engine[i].value := v; end;
  undefine engine[i].waited;
  if i = 0 | !ANSWER_IN_ORDER then
    SendAnswer(i);
    if ANSWER_IN_ORDER then
      for j := 1 to SNP_SLOTS-1 do
        if engineCount > 0 then
          if engine[0].phase = Answer then SendAnswer(0); end;
        end;
      end;
    end;
  end;
end;

-- A slot looks up its line and changes it on its own. Only a dirty line is
-- copied, and the two slots share the copy reads.
ruleset i : 0..SNP_SLOTS-1 do

  rule "lsu snoop lookup"
    i < engineCount & engine[i].phase = Lookup
    & lsu[engine[i].line].copy != EvictCopy
    & !(sb.state = SbLocked & sb.line = engine[i].line)
    & !(hold > 0 & holdLine = engine[i].line)
    & !(lsu[engine[i].line].state = M & EngineCopying())
  ==>
  var x : Line; k : SnpKind;
  begin
    x := engine[i].line;
    k := engine[i].kind;
    if ACK_AFTER_INSTALL & lsu[x].filled then
      error "snoop between grant and GrantAck";
    end;
    if lsu[x].state = M then
      lsu[x].leaving := true;
      lsu[x].copy := SnoopCopy;
      lsu[x].copied := lsu[x].value;
      engine[i].phase := Copy;
      undefine engine[i].waited;
    elsif lsu[x].state = I then
      if lsu[x].wbBusy then
        SnoopAnswer(i, AckData, lsu[x].wbValue);
      else
        SnoopAnswer(i, Ack, 0);
      end;
    else
      SnoopAnswer(i, Ack, 0);
      if k = SnpInv then
        LsuInvalidate(x);
        ClearReservation(x);
        if lsu[x].miss = MissUpgrade then
          lsu[x].miss := MissUpgradeLost;
        end;
      else
        lsu[x].state := S;
      end;
    end;
  end;

  rule "lsu snoop copy done"
    i < engineCount & engine[i].phase = Copy
  ==>
  var x : Line; v : Value;
  begin
    x := engine[i].line;
    v := lsu[x].copied;
    if engine[i].kind = SnpInv then
      LsuInvalidate(x);
      ClearReservation(x);
    else
      lsu[x].state := S;
    end;
    lsu[x].leaving := false;
    lsu[x].copy := NoCopy;
    undefine lsu[x].copied;
    SnoopAnswer(i, AckData, v);
  end;

end;

-- PEER CACHE

ruleset x : 0..PEER_LINES-1 do

  rule "peer read"
    peer[x].state != I
  ==>
  begin
    assert peer[x].value = latest[x] "peer read a stale value";
  end;

  rule "peer get shared"
    PEER_CACHE & peer[x].state = I & peer[x].miss = NoMiss & ReqRoom(PEER)
  ==>
  begin
    peer[x].miss := MissS;
    SendReq(PEER, GetS, x, 0);
  end;

  rule "peer get modified"
    PEER_CACHE & (peer[x].state = I | peer[x].state = S) & peer[x].miss = NoMiss
    & ReqRoom(PEER)
  ==>
  begin
    peer[x].miss := MissM;
    SendReq(PEER, GetM, x, 0);
  end;

  rule "peer write"
    peer[x].state = M | peer[x].state = E
  ==>
  begin
    peer[x].state := M;
    peer[x].value := 1 - latest[x];
    latest[x] := 1 - latest[x];
    if resValid & resLine = x then resBroken := true; end;
  end;

  rule "peer evict"
    peer[x].state != I & peer[x].miss = NoMiss & !peer[x].wbBusy
    & (peer[x].state != M | ReqRoom(PEER))
  ==>
  begin
    if peer[x].state = M then
      peer[x].wbBusy := true;
      peer[x].wbValue := peer[x].value;
      SendReq(PEER, PutM, x, peer[x].value);
    end;
    peer[x].state := I;
    undefine peer[x].value;
  end;

end;

rule "peer response"
  rspQ[PEER].count > 0
==>
var x : Line;
begin
  x := rspQ[PEER].slot[0].line;
  switch rspQ[PEER].slot[0].kind
  case Data:
    if peer[x].miss = NoMiss then error "peer Data without a miss"; end;
    peer[x].state := rspQ[PEER].slot[0].grant;
    peer[x].value := rspQ[PEER].slot[0].value;
    peer[x].miss := NoMiss;
    SendGrantAck(PEER, x);
  case UpgradeAck:
    error "peer never sends Upgrade";
  case PutAck:
    if !peer[x].wbBusy then error "peer PutAck without a writeback"; end;
    peer[x].wbBusy := false;
    undefine peer[x].wbValue;
  end;
  PopRsp(PEER);
end;

rule "peer snoop"
  snpQ[PEER].count > 0
==>
var x : Line; k : SnpKind;
begin
  x := snpQ[PEER].slot[0].line;
  k := snpQ[PEER].slot[0].kind;
  if peer[x].state = M then
    SendAck(PEER, AckData, x, peer[x].value);
  elsif peer[x].state = I & peer[x].wbBusy then
    SendAck(PEER, AckData, x, peer[x].wbValue);
  else
    SendAck(PEER, Ack, x, 0);
  end;
  if peer[x].state != I then
    if k = SnpInv then
      peer[x].state := I;
      undefine peer[x].value;
    else
      peer[x].state := S;
    end;
  end;
  PopSnp(PEER);
end;

-- L2 DIRECTORY

-- With L2_TAKES_ALL the L2 takes every request at once and keeps those of
-- busy lines inside. The model lets it take the oldest request of any idle
-- line instead, which keeps the order within a line.
function FirstOfLine(a : Agent; i : 0..REQ_DEPTH-1) : boolean;
begin
  return !exists j : 0..REQ_DEPTH-1 do
            j < i & reqQ[a].slot[j].line = reqQ[a].slot[i].line end;
end;

ruleset a : Agent; i : 0..REQ_DEPTH-1 do

  rule "l2 request"
    i < reqQ[a].count & (i = 0 | (L2_TAKES_ALL & FirstOfLine(a, i)))
    & (reqQ[a].slot[i].kind = GrantAck | dir[reqQ[a].slot[i].line].busy = Idle
       | (STALE_PUTM_AT_ONCE & reqQ[a].slot[i].kind = PutM
          & !(dir[reqQ[a].slot[i].line].ownerValid
              & dir[reqQ[a].slot[i].line].owner = a)))
  ==>
  var x : Line; o : Agent; k : ReqKind;
  begin
    x := reqQ[a].slot[i].line;
    k := reqQ[a].slot[i].kind;
    o := Other(a);
    switch k
    case GrantAck:
      if dir[x].busy != WaitGrantAck | dir[x].requester != a then
        error "unexpected GrantAck";
      end;
      dir[x].busy := Idle;
      undefine dir[x].requester;
    case PutM:
      if dir[x].ownerValid & dir[x].owner = a then
        dir[x].value := reqQ[a].slot[i].value;
        dir[x].ownerValid := false;
        undefine dir[x].owner;
      end;
      SendRsp(a, PutAck, x, 0, I);
    case GetS:
      if dir[x].ownerValid & dir[x].owner = o then
        SendSnp(o, SnpShared, x);
        dir[x].busy := WaitSnoop;
        dir[x].requester := a;
        dir[x].kind := GetS;
      else
        DirGrant(x, a, GetS);
      end;
    case GetM, Upgrade:
      if k = Upgrade & !dir[x].sharer[a] then
        k := GetM;
      end;
      if dir[x].sharer[o] | (dir[x].ownerValid & dir[x].owner = o) then
        SendSnp(o, SnpInv, x);
        dir[x].busy := WaitSnoop;
        dir[x].requester := a;
        dir[x].kind := k;
      else
        DirGrant(x, a, k);
      end;
    end;
    PopReqAt(a, i);
  end;

end;

ruleset a : Agent do

  rule "l2 snoop response"
    ackQ[a].count > 0
  ==>
  var x : Line;
  begin
    x := ackQ[a].slot[0].line;
    if ackQ[a].slot[0].kind = SnpGrantAck then
      if dir[x].busy != WaitGrantAck | dir[x].requester != a then
        error "unexpected GrantAck";
      end;
      dir[x].busy := Idle;
      undefine dir[x].requester;
      PopAck(a);
      return;
    end;
    x := OldestSnoop(a);
    PopSent(a);
    if dir[x].busy != WaitSnoop | (!dir[x].outside & dir[x].requester = a) then
      error "unexpected snoop response";
    end;
    if ackQ[a].slot[0].kind = AckData then
      dir[x].value := ackQ[a].slot[0].value;
    end;
    dir[x].ownerValid := false;
    undefine dir[x].owner;
    dir[x].sharer[a] := dir[x].kind = GetS;
    if dir[x].outside then
      if dir[x].kind = GetM then
        dir[x].value := 1 - latest[x];
        latest[x] := dir[x].value;
      end;
      dir[x].busy := Idle;
      dir[x].outside := false;
      undefine dir[x].requester;
      undefine dir[x].kind;
    else
      DirGrant(x, dir[x].requester, dir[x].kind);
    end;
    PopAck(a);
  end;

end;

-- OUTSIDE CORE
-- Writes a line the peer does not share, after the L2 has taken it from the
-- L1 with SnpInv. Lines the L1 does not hold are left alone.

ruleset x : Line do
  rule "outside write"
    OUTSIDE & x >= PEER_LINES & dir[x].busy = Idle
    & (dir[x].ownerValid | dir[x].sharer[LSU])
  ==>
  begin
    SendSnp(LSU, SnpInv, x);
    dir[x].busy := WaitSnoop;
    dir[x].requester := LSU;
    dir[x].outside := true;
    dir[x].kind := GetM;
  end;
end;

-- The outside core's grant of one line can wait for its own request of
-- another, as when its fill needs a writeback buffer. It keeps only a line
-- the L2 no longer lists in the L1.
function ListedInL1(x : Line) : boolean;
begin
  return (dir[x].ownerValid & dir[x].owner = LSU) | dir[x].sharer[LSU];
end;

ruleset x : Line; y : Line do
  rule "outside keeps a line"
    OUTSIDE_KEEPS & !keeping & x >= PEER_LINES & y >= PEER_LINES & x != y
    & dir[x].busy = Idle & !ListedInL1(x)
  ==>
  begin
    dir[x].busy := Kept;
    keeping := true;
    keptLine := x;
    keptFor := y;
  end;
end;

rule "outside releases the kept line"
  keeping & dir[keptFor].busy = Idle & !ListedInL1(keptFor)
==>
begin
  dir[keptLine].busy := Idle;
  keeping := false;
  undefine keptLine;
  undefine keptFor;
end;

-- CHECKS

invariant "single writer"
  forall x : Line do
    !((lsu[x].state = M | lsu[x].state = E) & peer[x].state != I)
    & !((peer[x].state = M | peer[x].state = E) & lsu[x].state != I)
  end;

invariant "valid copies hold the latest value"
  forall x : Line do
    (lsu[x].state = I | lsu[x].value = latest[x])
    & (peer[x].state = I | peer[x].value = latest[x])
  end;

invariant "LR hold delays a snoop by at most one hold"
  forall i : 0..SNP_SLOTS-1 do
    i >= engineCount | engine[i].phase != Lookup | engine[i].waited <= HOLD_TICKS
  end;

liveness "every transaction completes"
  forall a : Agent do
    reqQ[a].count = 0 & rspQ[a].count = 0 & snpQ[a].count = 0 & ackQ[a].count = 0
  end
  & forall x : Line do
    dir[x].busy = Idle & lsu[x].miss = NoMiss & !lsu[x].wbBusy
    & lsu[x].copy = NoCopy & peer[x].miss = NoMiss & !peer[x].wbBusy
  end
  & sb.state = SbEmpty & engineCount = 0;
