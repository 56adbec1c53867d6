const
  -- design choices, set as in the fixed design
  OFFSET_AT_S1 : true;       -- SQ takes page offset and mask at the end of S1
  SB_FORWARD_FLAG : true;    -- a store buffer forward is a flag, not a ROB id
  HOLD_PROBED_LOADS : true;  -- a load to a line with a pending probe replays
  SAME_LINE_ORDER : true;    -- a line search needs an older pending load on the same line
  SNAPSHOT_READ : 0;         -- read at the event: 0 data by the end of the cycle,
                             -- 1 past a stage 2 hit, 2 also in a stage 2 hit
  HOLD_WRITE : true;         -- a sibling write's entry is held until its write-complete report

  OPS : 3;
  LINES : 2;
  ROB_SPACE : 8;             -- wraps, window of WINDOW ops in flight
  WINDOW : 4;
  GAP : 5;                   -- allocation gap that leaves the window
  EVENTS : 1;                -- line events per program
  PROGRESS : true;           -- liveness check, too slow with two events
  MAX_DELAY : 3;             -- cycles from line event to line search
  PROBE_DEPTH : 2;
  WORDS : 2;                 -- words of a line
  REPORT_DELAY : 2;          -- cycles from the last word write to the write-complete report

type
  OpId : 0..OPS-1;
  OpOrNone : 0..OPS;         -- OPS means none
  Line : 0..LINES-1;
  Seq : 0..(OPS-1)*GAP;
  Rob : 0..ROB_SPACE-1;
  Pos : 0..OPS+EVENTS;
  Word : 0..WORDS-1;
  Words : array[Word] of Pos;   -- per word, the write that wrote it last
  Kind : enum {Load, Store};
  Source : enum {NoSource, FromCache, FromSq, FromSb};

  Op : record
    kind : Kind;
    line : Line;
    seq : Seq;
    stage : 0..5;            -- 0 when not in a pipe
    done : boolean;          -- load executed at stage 4, store complete at S5
    committed : boolean;

    -- load
    hit : boolean;           -- stage 2 tag hit
    sqMatch : OpOrNone;      -- youngest older SQ store found at stage 2
    sbMatch : OpOrNone;      -- youngest store buffer entry found at stage 2
    read : boolean;
    source : Source;
    readPos : Words;
    fwdStore : OpId;
    fwdRob : Rob;
    inFilter : boolean;

    -- store
    offsetValid : boolean;
    addrValid : boolean;
    probeHit : boolean;
    victim : OpOrNone;       -- oldest stale load found by the S4 CAM
    drained : boolean;
    writePos : Pos;
  end;

  ProbeEntry : record
    line : Line;
    delay : 1..MAX_DELAY;
    readSet : array[OpId] of boolean;
    pending : array[OpId] of boolean;
    searched : boolean;
    writing : boolean;       -- held for a sibling write until its report
  end;

  -- Memory holds write memPos in every word but those a sibling write has
  -- still to write, which hold the write before it.
  SiblingWrite : record
    active : boolean;
    line : Line;
    next : 1..WORDS;         -- next word to write, WORDS once all are in
    report : 0..REPORT_DELAY;
  end;

var
  op : array[OpId] of Op;
  memPos : array[Line] of Pos;   -- writes so far, in coherence order
  present : array[Line] of boolean;
  cacheWords : array[Line] of Words; -- data array contents, kept after invalidation
  sibling : SiblingWrite;
  filter : array[Line] of 0..OPS;
  probeCount : 0..PROBE_DEPTH;
  probe : array[0..PROBE_DEPTH-1] of ProbeEntry;
  events : 0..EVENTS;
  issueLoad : array[0..1] of OpOrNone;  -- this cycle's issue, chosen before the clock
  issueStore : OpOrNone;
  inputsReady : boolean;

-- HELPERS

function RobOf(i : OpId) : Rob;
begin
  return op[i].seq % ROB_SPACE;
end;

-- Wrap-aware age as the hardware computes it.
function RobYounger(a : Rob; b : Rob) : boolean;
var d : 0..ROB_SPACE-1;
begin
  d := (a + ROB_SPACE - b) % ROB_SPACE;
  return d >= 1 & d < ROB_SPACE / 2;
end;

function Allocated(i : OpId) : boolean;
begin
  for j : OpId do
    if op[j].seq < op[i].seq & op[j].seq + WINDOW <= op[i].seq & !op[j].committed then
      return false;
    end;
  end;
  return true;
end;

function CanIssue(i : OpId) : boolean;
begin
  return op[i].stage = 0 & !op[i].done & !op[i].committed & Allocated(i);
end;

procedure ClearLoad(i : OpId);
begin
  op[i].stage := 0;
  op[i].done := false;
  op[i].read := false;
  op[i].source := NoSource;
  undefine op[i].hit;
  undefine op[i].sqMatch;
  undefine op[i].sbMatch;
  undefine op[i].readPos;
  undefine op[i].fwdStore;
  undefine op[i].fwdRob;
end;

procedure ClearStore(i : OpId);
begin
  op[i].stage := 0;
  op[i].done := false;
  op[i].offsetValid := false;
  op[i].addrValid := false;
  undefine op[i].probeHit;
  undefine op[i].victim;
end;

procedure EndSiblingWrite();
begin
  sibling.active := false;
  undefine sibling.line;
  undefine sibling.next;
  undefine sibling.report;
end;

procedure FillLine(x : Line);
begin
  for w : Word do cacheWords[x][w] := memPos[x]; end;
end;

function SiblingBusy(x : Line) : boolean;
begin
  return sibling.active & sibling.line = x;
end;

function LoadInStage3(x : Line) : boolean;
begin
  return exists l : OpId do op[l].kind = Load & op[l].stage = 3 & op[l].line = x end;
end;

procedure Init();
begin
  for x : Line do
    memPos[x] := 0;
    present[x] := true;
    filter[x] := 0;
    FillLine(x);
  end;
  EndSiblingWrite();
  probeCount := 0;
  undefine probe;
  events := 0;
  inputsReady := false;
  undefine issueLoad;
  undefine issueStore;
  for i : OpId do
    op[i].committed := false;
    if op[i].kind = Load then
      ClearLoad(i);
      op[i].inFilter := false;
      undefine op[i].offsetValid; undefine op[i].addrValid;
      undefine op[i].probeHit; undefine op[i].victim;
      undefine op[i].drained; undefine op[i].writePos;
    else
      ClearStore(i);
      op[i].drained := false;
      undefine op[i].writePos;
      undefine op[i].hit; undefine op[i].sqMatch; undefine op[i].sbMatch;
      undefine op[i].read; undefine op[i].source; undefine op[i].readPos;
      undefine op[i].fwdStore; undefine op[i].fwdRob; undefine op[i].inFilter;
    end;
  end;
end;

-- Youngest store in program order older than load i on its line.
function YoungestOlderStore(i : OpId) : OpOrNone;
var best : OpOrNone;
begin
  best := OPS;
  for j : OpId do
    if op[j].kind = Store & op[j].line = op[i].line & op[j].seq < op[i].seq then
      if best = OPS then best := j;
      elsif op[j].seq > op[best].seq then best := j;
      end;
    end;
  end;
  return best;
end;

-- Reference check of a committed load against RVWMO
procedure CheckCommittedLoad(i : OpId);
var s : OpOrNone;
begin
  s := YoungestOlderStore(i);
  assert op[i].read "load committed without data";
  if op[i].source = FromSq | op[i].source = FromSb then
    assert s != OPS & op[i].fwdStore = s
      "stale load committed: forwarded from the wrong store";
  else
    for w : Word do
      assert s = OPS | (op[s].drained & op[s].writePos <= op[i].readPos[w])
        "stale load committed: read memory before an older store";
    end;
    for j : OpId do
      if op[j].kind = Load & op[j].committed & op[j].line = op[i].line
         & op[j].seq < op[i].seq & op[j].source = FromCache then
        for w : Word do
          assert op[j].readPos[w] <= op[i].readPos[w]
            "stale load committed: same-address loads went backward";
        end;
      end;
    end;
  end;
end;

-- The oldest of two candidate victims.
function Older(a : OpOrNone; b : OpOrNone) : OpOrNone;
begin
  if a = OPS then return b; end;
  if b = OPS then return a; end;
  if op[a].seq <= op[b].seq then return a; else return b; end;
end;

-- PROGRAMS

-- Op 0 is on line 0, and the others pick kind, line and allocation gap. Only
-- a store outlives its window (in the store buffer), so only a store is
-- followed by a gap. Programs whose ops 1 and 2 are both stores have no load
-- younger than a store or than another load, so they are left out.
ruleset k0 : Kind; k1 : Kind; k2 : Kind; l1 : Line; l2 : Line;
        g1 : boolean; g2 : boolean do
  startstate "program"
  begin
    assume (!g1 | k0 = Store) & (!g2 | k1 = Store) & (k1 = Load | k2 = Load);
    undefine op;
    op[0].kind := k0; op[0].line := 0; op[0].seq := 0;
    op[1].kind := k1; op[1].line := l1;
    op[2].kind := k2; op[2].line := l2;
    if g1 then op[1].seq := GAP; else op[1].seq := 1; end;
    if g2 then op[2].seq := op[1].seq + GAP; else op[2].seq := op[1].seq + 1; end;
    Init();
  end;
end;

rule "program done, run it again"
  forall i : OpId do op[i].committed & (op[i].kind = Load | op[i].drained) end
==>
begin
  Init();
end;

-- CLOCK

-- A cycle is two rule firings: the issue choice, then the clock with the
-- other inputs (a line event with its search delay, the number of ops the
-- core commits, whether the store buffer drains, and whether a sibling write
-- writes its next word).
ruleset load0 : OpOrNone; load1 : OpOrNone; store : OpOrNone do
rule "issue"
  !inputsReady
  & (load0 = OPS | (op[load0].kind = Load & CanIssue(load0)))
  & (load1 = OPS | (op[load1].kind = Load & load1 > load0 & CanIssue(load1)))
  & (store = OPS | (op[store].kind = Store & CanIssue(store)))
==>
begin
  issueLoad[0] := load0;
  issueLoad[1] := load1;
  issueStore := store;
  inputsReady := true;
end;
end;

ruleset event : 0..2*LINES; delay : 1..MAX_DELAY; commits : 0..2; drain : boolean;
        word : boolean do
rule "clock"
  inputsReady
  & (event = 0 | events < EVENTS)
  & (event != 0 | delay = 1)
  & (event = 0 | !SiblingBusy((event - 1) % LINES))
  & (event <= LINES | (!sibling.active & !LoadInStage3(event - 1 - LINES)))
  & (!word | (sibling.active & sibling.next < WORDS & !LoadInStage3(sibling.line)))
  & (!drain | exists s : OpId do op[s].kind = Store & op[s].committed & !op[s].drained end)
  & (commits = 0 | exists i : OpId do !op[i].committed & op[i].done
                   & forall j : OpId do op[j].committed | op[j].seq >= op[i].seq end end)
==>
var
  old : array[OpId] of Op;
  oldFilter : array[Line] of 0..OPS;
  oldProbeCount : 0..PROBE_DEPTH;
  oldProbe : array[0..PROBE_DEPTH-1] of ProbeEntry;
  oldPresent : array[Line] of boolean;
  oldCacheWords : array[Line] of Words;
  oldSibling : SiblingWrite;
  victim : OpOrNone;
  best : OpOrNone;
  stale : boolean;
  older : boolean;
  eventLine : Line;
  head : OpOrNone;
  drainStore : OpOrNone;
  searchProbe : boolean;
  bankBusy : boolean;
  slot : 0..PROBE_DEPTH;
  kept : 0..PROBE_DEPTH;
begin
  old := op;
  oldFilter := filter;
  oldProbeCount := probeCount;
  oldProbe := probe;
  oldPresent := present;
  oldCacheWords := cacheWords;
  oldSibling := sibling;
  victim := OPS;

  -- STORE PIPE
  for s : OpId do
    if old[s].kind = Store & old[s].stage > 0 then
      switch old[s].stage
      case 1:
        if OFFSET_AT_S1 then op[s].offsetValid := true; end;
      case 2:
        op[s].offsetValid := true;
        op[s].addrValid := true;
      case 3:
        op[s].probeHit := oldFilter[old[s].line] > 0;
      case 4:
        best := OPS;
        if old[s].probeHit then
          for l : OpId do
            if old[l].kind = Load & old[l].done & !old[l].committed
               & old[l].line = old[s].line
               & RobYounger(RobOf(l), RobOf(s)) then
              if old[l].source = FromCache then
                stale := true;
              elsif old[l].source = FromSb & SB_FORWARD_FLAG then
                stale := true;
              else
                stale := !(old[l].fwdRob = RobOf(s) | RobYounger(old[l].fwdRob, RobOf(s)));
              end;
              if stale then best := Older(best, l); end;
            end;
          end;
        end;
        op[s].victim := best;
      case 5:
        victim := Older(victim, old[s].victim);
        op[s].done := true;
      end;
      if old[s].stage = 5 then
        op[s].stage := 0;
        undefine op[s].probeHit;
        undefine op[s].victim;
      else
        op[s].stage := old[s].stage + 1;
      end;
    end;
  end;

  -- LOAD PIPES
  for l : OpId do
    if old[l].kind = Load & old[l].stage > 0 then
      switch old[l].stage
      case 1:
        op[l].stage := 2;
      case 2:
        op[l].hit := oldPresent[old[l].line];
        best := OPS;
        for s : OpId do
          if old[s].kind = Store & !old[s].committed & old[s].offsetValid
             & old[s].line = old[l].line & RobYounger(RobOf(l), RobOf(s)) then
            if best = OPS then best := s;
            elsif RobYounger(RobOf(s), RobOf(best)) then best := s;
            end;
          end;
        end;
        op[l].sqMatch := best;
        best := OPS;
        for s : OpId do
          if old[s].kind = Store & old[s].committed & !old[s].drained
             & old[s].line = old[l].line then
            if best = OPS then best := s;
            elsif old[s].seq > old[best].seq then best := s;
            end;
          end;
        end;
        op[l].sbMatch := best;
        op[l].stage := 3;
      case 3:
        if !old[l].inFilter then
          filter[old[l].line] := filter[old[l].line] + 1;
          op[l].inFilter := true;
        end;
        searchProbe := false;
        for p := 0 to PROBE_DEPTH-1 do
          if p < oldProbeCount then
            if oldProbe[p].line = old[l].line then searchProbe := true; end;
          end;
        end;
        if HOLD_PROBED_LOADS & searchProbe then
          ClearLoad(l);
        elsif old[l].sqMatch != OPS & !old[old[l].sqMatch].committed then
          assert old[old[l].sqMatch].addrValid "stage 3 PA compare before the SQ holds the PA";
          op[l].read := true;
          op[l].source := FromSq;
          op[l].fwdStore := old[l].sqMatch;
          op[l].fwdRob := RobOf(old[l].sqMatch);
          op[l].stage := 4;
        elsif old[l].sqMatch != OPS then
          -- the store left for the store buffer since stage 2
          ClearLoad(l);
        elsif old[l].sbMatch != OPS & !old[old[l].sbMatch].drained then
          op[l].read := true;
          op[l].source := FromSb;
          op[l].fwdStore := old[l].sbMatch;
          op[l].fwdRob := RobOf(old[l].sbMatch);
          op[l].stage := 4;
        elsif old[l].sbMatch != OPS then
          ClearLoad(l);
        elsif old[l].hit then
          op[l].read := true;
          op[l].source := FromCache;
          op[l].readPos := oldCacheWords[old[l].line];
          op[l].stage := 4;
        else
          -- a miss fills the line at the end of this cycle
          ClearLoad(l);
          present[old[l].line] := true;
          FillLine(old[l].line);
        end;
        undefine op[l].hit;
        undefine op[l].sqMatch;
        undefine op[l].sbMatch;
      case 4:
        op[l].done := true;
        op[l].stage := 0;
      end;
    end;
  end;

  -- COMMIT
  for n := 1 to 2 do
    if n <= commits then
      head := OPS;
      for i : OpId do
        if !old[i].committed & !op[i].committed then
          if head = OPS then head := i;
          elsif old[i].seq < old[head].seq then head := i;
          end;
        end;
      end;
      if head != OPS then
        if old[head].done then
          op[head].committed := true;
          if old[head].kind = Load then
            CheckCommittedLoad(head);
            filter[old[head].line] := filter[old[head].line] - 1;
            op[head].inFilter := false;
            for p := 0 to PROBE_DEPTH-1 do
              if p < probeCount then
                if !probe[p].searched then
                  probe[p].readSet[head] := false;
                  probe[p].pending[head] := false;
                end;
              end;
            end;
          end;
        end;
      end;
    end;
  end;

  -- LINE SEARCH
  -- Only the oldest entry not yet searched counts down. A searched entry of a
  -- sibling write stays, and keeps loads replaying, until the write's report.
  slot := PROBE_DEPTH;
  for p := 0 to PROBE_DEPTH-1 do
    if p < oldProbeCount & slot = PROBE_DEPTH then
      if !oldProbe[p].searched then slot := p; end;
    end;
  end;
  if slot < PROBE_DEPTH then
    if oldProbe[slot].delay > 1 then
      probe[slot].delay := oldProbe[slot].delay - 1;
    else
      best := OPS;
      if oldFilter[oldProbe[slot].line] > 0 then
        for l : OpId do
          if oldProbe[slot].readSet[l] then
            older := false;
            for m : OpId do
              if oldProbe[slot].pending[m] & old[m].seq < old[l].seq
                 & (!SAME_LINE_ORDER | old[m].line = oldProbe[slot].line) then
                older := true;
              end;
            end;
            if older then best := Older(best, l); end;
          end;
        end;
      end;
      victim := Older(victim, best);
      probe[slot].searched := true;
      undefine probe[slot].delay;
      undefine probe[slot].readSet;
      undefine probe[slot].pending;
    end;
  end;

  -- WRITE COMPLETE REPORT
  if oldSibling.active & oldSibling.next = WORDS then
    if oldSibling.report <= 1 then
      for p := 0 to PROBE_DEPTH-1 do
        if p < probeCount then
          if probe[p].line = oldSibling.line then probe[p].writing := false; end;
        end;
      end;
      EndSiblingWrite();
    else
      sibling.report := oldSibling.report - 1;
    end;
  end;

  -- ENDED ENTRIES
  kept := 0;
  for p := 0 to PROBE_DEPTH-1 do
    if p < probeCount then
      if !(probe[p].searched & !probe[p].writing) then
        if kept != p then probe[kept] := probe[p]; end;
        kept := kept + 1;
      end;
    end;
  end;
  for p := 0 to PROBE_DEPTH-1 do
    if p >= kept then undefine probe[p]; end;
  end;
  probeCount := kept;

  -- WORD WRITE
  -- The last word starts the count to the write-complete report.
  if word then
    cacheWords[sibling.line][sibling.next] := memPos[sibling.line];
    sibling.next := sibling.next + 1;
    if sibling.next = WORDS then sibling.report := REPORT_DELAY; end;
  end;

  -- LINE EVENT
  -- 1..LINES snoop invalidation, LINES+1..2*LINES sibling store buffer write.
  -- A load counts as read if it has its data by the end of the event cycle,
  -- so a stage 3 load that forwards or hits now is read, one that replays is not.
  if event != 0 then
    eventLine := (event - 1) % LINES;
    assert probeCount < PROBE_DEPTH "probe queue overflow";
    probe[probeCount].line := eventLine;
    probe[probeCount].delay := delay;
    probe[probeCount].searched := false;
    probe[probeCount].writing := HOLD_WRITE & event > LINES;
    for l : OpId do
      probe[probeCount].readSet[l] := false;
      probe[probeCount].pending[l] := false;
      if old[l].kind = Load & !op[l].committed then
        if (SNAPSHOT_READ = 0 & op[l].read)
           | (SNAPSHOT_READ > 0 & (old[l].read | (old[l].stage = 3 & old[l].hit)))
           | (SNAPSHOT_READ = 2 & old[l].stage = 2 & oldPresent[old[l].line]) then
          probe[probeCount].readSet[l] := old[l].line = eventLine;
        else
          probe[probeCount].pending[l] := true;
        end;
      end;
    end;
    probeCount := probeCount + 1;
    events := events + 1;
    if event <= LINES then
      memPos[eventLine] := memPos[eventLine] + 1;
      present[eventLine] := false;
    else
      -- a sibling write owns the line, and writes word 0 in the event cycle
      if !present[eventLine] then
        FillLine(eventLine);
        present[eventLine] := true;
      end;
      memPos[eventLine] := memPos[eventLine] + 1;
      cacheWords[eventLine][0] := memPos[eventLine];
      sibling.active := true;
      sibling.line := eventLine;
      sibling.next := 1;
      if WORDS = 1 then sibling.report := REPORT_DELAY; end;
    end;
  end;

  -- FLUSH
  if victim != OPS then
    assert !op[victim].committed "violation raised for a committed load";
    for i : OpId do
      if old[i].seq >= old[victim].seq then
        if old[i].kind = Load then
          if op[i].inFilter then
            filter[old[i].line] := filter[old[i].line] - 1;
            op[i].inFilter := false;
          end;
          ClearLoad(i);
        else
          ClearStore(i);
        end;
        for p := 0 to PROBE_DEPTH-1 do
          if p < probeCount then
            if !probe[p].searched then
              probe[p].readSet[i] := false;
              probe[p].pending[i] := false;
            end;
          end;
        end;
      end;
    end;
  end;

  -- STORE BUFFER DRAIN
  -- A drain yields the bank to a load in stage 3 on the same line.
  if drain then
    drainStore := OPS;
    for s : OpId do
      if old[s].kind = Store & old[s].committed & !old[s].drained then
        if drainStore = OPS then drainStore := s;
        elsif old[s].seq < old[drainStore].seq then drainStore := s;
        end;
      end;
    end;
    if drainStore != OPS & !SiblingBusy(old[drainStore].line) then
      bankBusy := false;
      for l : OpId do
        if old[l].kind = Load & old[l].stage = 3 & old[l].line = old[drainStore].line then
          bankBusy := true;
        end;
      end;
      if !bankBusy then
        memPos[old[drainStore].line] := memPos[old[drainStore].line] + 1;
        FillLine(old[drainStore].line);
        op[drainStore].drained := true;
        op[drainStore].writePos := memPos[old[drainStore].line];
        present[old[drainStore].line] := true;
      end;
    end;
  end;

  -- ISSUE
  -- Ops killed by this cycle's flush are not issued.
  for p := 0 to 1 do
    if issueLoad[p] != OPS then
      if !(victim != OPS & old[issueLoad[p]].seq >= old[victim].seq) then
        op[issueLoad[p]].stage := 1;
      end;
    end;
  end;
  if issueStore != OPS then
    if !(victim != OPS & old[issueStore].seq >= old[victim].seq) then
      op[issueStore].stage := 1;
    end;
  end;
  undefine issueLoad;
  undefine issueStore;
  inputsReady := false;
end;
end;

-- CHECKS

liveness "every program finishes"
  !PROGRESS | forall i : OpId do op[i].committed & (op[i].kind = Load | op[i].drained) end;
