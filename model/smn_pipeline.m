-- Slice pipeline, line locks and waiter chains, cycle by cycle

const
  AgentCount: 2;
  TrackerCount: 3;
  WritebackCount: 1;
  BufferSize: 1;
  WayCount: 1;
  SetCount: 2;
  BankCount: 2;
  -- lines 0 and 1 share set 0, line 2 is alone in set 1
  LineCount: 3;
  FirstSetLines: 2;

  -- Lock rules. Each is set false only to show what fails without it.
  ReplayOnRelease: true;
  SeparateVictimLink: true;
  WritebackLinksSuccessor: true;

type
  Agent: scalarset(AgentCount);
  TrackerId: scalarset(TrackerCount);
  WritebackId: scalarset(WritebackCount);
  LineId: 0..LineCount-1;
  SetId: 0..SetCount-1;
  WayId: 0..WayCount-1;
  BankId: 0..BankCount-1;
  StageId: 1..5;

  Operation: enum { ReadOp, EvictOp };

  BufferEntry: record
    agent: Agent;
    line: LineId;
    operation: Operation;
  end;

  LockState: enum { Unlocked, Waiting, Held };
  TrackerState: enum { Free, InPipe, Parked, Retry, Busy };
  CompletionState: enum { NoCompletion, CompletionWanted, CompletionIssued };

  -- requested line lock and victim line lock, each with a successor link
  Tracker: record
    state: TrackerState;
    agent: Agent;
    operation: Operation;
    line: LineId;
    requestLock: LockState;
    requestNext: TrackerId;
    victimLine: LineId;
    victimLock: LockState;
    victimNext: TrackerId;
    memoryWait: boolean;
    evictWait: boolean;
    ackWait: boolean;
    completion: CompletionState;
  end;

  Writeback: record
    busy: boolean;
    line: LineId;
    next: TrackerId;
  end;

  Decision: enum { Serve, ParkRequest, ParkWay, Allocate, Complete };

  -- Lookup results are taken in T2 and carried to T5.
  Pass: record
    busy: boolean;
    tracker: TrackerId;
    set: SetId;
    decision: Decision;
    waitLine: LineId;
    predecessorIsWriteback: boolean;
    predecessor: TrackerId;
    predecessorWriteback: WritebackId;
    way: WayId;
    replay: boolean;
  end;

var
  buffer: array[0..BufferSize-1] of BufferEntry;
  bufferCount: 0..BufferSize;
  trackers: array[TrackerId] of Tracker;
  writebacks: array[WritebackId] of Writeback;
  stage: array[StageId] of Pass;
  tags: array[SetId] of array[WayId] of LineId;
  victimOrder: array[SetId] of WayId;
  outstanding: array[Agent] of array[LineId] of boolean;
  draining: boolean;

-- addressing

function SetOf(x: LineId): SetId;
begin
  if x < FirstSetLines then return 0; end;
  return 1;
end;

function BankOf(s: SetId): BankId;
begin
  return s % BankCount;
end;

function TrackerSet(t: TrackerId): SetId;
begin
  return SetOf(trackers[t].line);
end;

-- lock table

function TrackerHolds(t: TrackerId; x: LineId): boolean;
begin
  if trackers[t].state = Free then return false; end;
  if trackers[t].line = x & trackers[t].requestLock != Unlocked then return true; end;
  if trackers[t].victimLock != Unlocked then
    if trackers[t].victimLine = x then return true; end;
  end;
  return false;
end;

function WritebackHolds(b: WritebackId; x: LineId): boolean;
begin
  return writebacks[b].busy & writebacks[b].line = x;
end;

function LineLocked(x: LineId): boolean;
begin
  return (exists t: TrackerId do TrackerHolds(t, x) end)
         | (exists b: WritebackId do WritebackHolds(b, x) end);
end;

-- With one shared link a tracker keeps a single successor for both of its lines.
function UsesRequestLink(t: TrackerId; x: LineId): boolean;
begin
  if !SeparateVictimLink then return true; end;
  return trackers[t].line = x & trackers[t].requestLock != Unlocked;
end;

function TrackerHasNext(t: TrackerId; x: LineId): boolean;
begin
  if UsesRequestLink(t, x) then
    return !isundefined(trackers[t].requestNext);
  end;
  return !isundefined(trackers[t].victimNext);
end;

function TrackerLinksTo(t: TrackerId; x: LineId; p: TrackerId): boolean;
begin
  if !TrackerHolds(t, x) then return false; end;
  if UsesRequestLink(t, x) then
    if isundefined(trackers[t].requestNext) then return false; end;
    return trackers[t].requestNext = p;
  end;
  if isundefined(trackers[t].victimNext) then return false; end;
  return trackers[t].victimNext = p;
end;

function WritebackLinksTo(b: WritebackId; x: LineId; p: TrackerId): boolean;
begin
  if !WritebackHolds(b, x) then return false; end;
  if isundefined(writebacks[b].next) then return false; end;
  return writebacks[b].next = p;
end;

function WaitLine(t: TrackerId): LineId;
begin
  if trackers[t].requestLock = Waiting then return trackers[t].line; end;
  return trackers[t].victimLine;
end;

-- newest holder of a line, the one with no successor
procedure SetPredecessor(i: StageId; x: LineId);
begin
  for b: WritebackId do
    if WritebackHolds(b, x) & isundefined(writebacks[b].next) then
      stage[i].predecessorIsWriteback := true;
      stage[i].predecessorWriteback := b;
      return;
    end;
  end;
  for t: TrackerId do
    if TrackerHolds(t, x) & !TrackerHasNext(t, x) then
      stage[i].predecessorIsWriteback := false;
      stage[i].predecessor := t;
      return;
    end;
  end;
  error "locked line without a newest holder";
end;

-- releases

-- A release is compared with the passes in T2 to T5. One that would park
-- behind the line replays instead, because its holder may be the one leaving.
procedure CompareRelease(x: LineId);
begin
  for i: StageId do
    if i >= 2 & stage[i].busy then
      if (stage[i].decision = ParkRequest | stage[i].decision = ParkWay)
         & stage[i].waitLine = x & ReplayOnRelease then
        stage[i].replay := true;
      end;
    end;
  end;
end;

procedure Wake(s: TrackerId; x: LineId);
begin
  if trackers[s].state != Parked then
    error "successor is not parked";
  end;
  if trackers[s].requestLock = Waiting & trackers[s].line = x then
    trackers[s].requestLock := Held;
  elsif trackers[s].victimLock = Waiting & trackers[s].victimLine = x then
    trackers[s].victimLock := Held;
  else
    error "successor does not wait for the line";
  end;
  if trackers[s].requestLock != Waiting & trackers[s].victimLock != Waiting then
    trackers[s].state := Retry;
  end;
end;

procedure ReleaseRequest(t: TrackerId);
var x: LineId;
begin
  x := trackers[t].line;
  CompareRelease(x);
  if !isundefined(trackers[t].requestNext) then
    Wake(trackers[t].requestNext, x);
  end;
  trackers[t].requestLock := Unlocked;
  undefine trackers[t].requestNext;
end;

procedure ReleaseVictim(t: TrackerId);
var x: LineId;
begin
  x := trackers[t].victimLine;
  CompareRelease(x);
  if SeparateVictimLink then
    if !isundefined(trackers[t].victimNext) then
      Wake(trackers[t].victimNext, x);
    end;
  elsif !isundefined(trackers[t].requestNext) then
    Wake(trackers[t].requestNext, x);
    undefine trackers[t].requestNext;
  end;
  trackers[t].victimLock := Unlocked;
  undefine trackers[t].victimLine;
  undefine trackers[t].victimNext;
end;

procedure FreeTracker(t: TrackerId);
begin
  undefine trackers[t];
  trackers[t].state := Free;
end;

procedure Retire(t: TrackerId);
begin
  assert trackers[t].victimLock = Unlocked "tracker retires holding its victim";
  ReleaseRequest(t);
  FreeTracker(t);
end;

procedure Respond(t: TrackerId);
begin
  outstanding[trackers[t].agent][trackers[t].line] := false;
end;

-- An agent sends its next request for a line once it has the response to
-- the last one, which may be before that tracker retires.
procedure CheckOrder(t: TrackerId);
begin
  for u: TrackerId do
    if u != t & trackers[u].state != Free then
      assert !(trackers[u].agent = trackers[t].agent & trackers[u].line = trackers[t].line)
        "request served before an earlier one from its agent for its line retired";
    end;
  end;
end;

-- The fill is written only after the victim has left its way. The data then
-- goes to the requester and the tracker waits for CompAck.
procedure TryFill(t: TrackerId);
begin
  if !trackers[t].memoryWait & !trackers[t].evictWait then
    Respond(t);
    trackers[t].ackWait := true;
  end;
end;

-- T2 lock lookup, T3 compare and T4 victim choice

procedure Lookup();
var t: TrackerId;
    x: LineId;
    s: SetId;
    hit: boolean;
    found: boolean;
    w: WayId;
begin
  t := stage[2].tracker;
  x := trackers[t].line;
  s := SetOf(x);
  hit := false;
  for v: WayId do
    if !isundefined(tags[s][v]) then
      if tags[s][v] = x then hit := true; end;
    end;
  end;
  stage[2].replay := false;

  if trackers[t].requestLock = Unlocked & LineLocked(x) then
    stage[2].decision := ParkRequest;
    stage[2].waitLine := x;
    SetPredecessor(2, x);
    return;
  end;

  if hit | trackers[t].operation = EvictOp then
    stage[2].decision := Serve;
    return;
  end;

  -- a miss woken from a way's chain takes that way
  if trackers[t].victimLock = Held then
    for v: WayId do
      if !isundefined(tags[s][v]) then
        if tags[s][v] = trackers[t].victimLine then
          stage[2].decision := Allocate;
          stage[2].way := v;
          return;
        end;
      end;
    end;
    error "held victim line left its set";
  end;

  for v: WayId do
    if isundefined(tags[s][v]) then
      stage[2].decision := Allocate;
      stage[2].way := v;
      return;
    end;
  end;

  found := false;
  w := victimOrder[s];
  for k: WayId do
    if !found & !LineLocked(tags[s][w]) then
      found := true;
      stage[2].decision := Allocate;
      stage[2].way := w;
    end;
    w := (w + 1) % WayCount;
  end;
  if found then return; end;

  -- Every way is locked. Wait behind the line of the way the victim order
  -- would pick, so later requests for that line queue behind this miss.
  stage[2].decision := ParkWay;
  stage[2].waitLine := tags[s][victimOrder[s]];
  SetPredecessor(2, stage[2].waitLine);
end;

-- T5 row write and tracker update

procedure Link(i: StageId; t: TrackerId);
var p: TrackerId;
    x: LineId;
begin
  x := stage[i].waitLine;
  if stage[i].predecessorIsWriteback then
    if WritebackLinksSuccessor then
      writebacks[stage[i].predecessorWriteback].next := t;
    end;
  else
    p := stage[i].predecessor;
    if trackers[p].state != Free & UsesRequestLink(p, x) then
      trackers[p].requestNext := t;
    elsif trackers[p].state != Free then
      trackers[p].victimNext := t;
    else
      -- Only without the replay rule can the predecessor have gone. The link
      -- then lands in a free tracker.
      trackers[p].requestNext := t;
    end;
  end;
end;

procedure StageFive();
var t: TrackerId;
    x: LineId;
    s: SetId;
    w: WayId;
begin
  t := stage[5].tracker;
  x := trackers[t].line;
  s := SetOf(x);

  if stage[5].decision = Complete then
    trackers[t].completion := NoCompletion;
    Retire(t);
    return;
  end;

  if stage[5].replay then
    trackers[t].state := Retry;
    return;
  end;

  switch stage[5].decision
  case ParkRequest:
    Link(5, t);
    trackers[t].requestLock := Waiting;
    trackers[t].state := Parked;

  case ParkWay:
    Link(5, t);
    trackers[t].requestLock := Held;
    trackers[t].victimLine := stage[5].waitLine;
    trackers[t].victimLock := Waiting;
    trackers[t].state := Parked;

  case Serve:
    assert trackers[t].victimLock = Unlocked "hit served while holding a victim line";
    CheckOrder(t);
    Respond(t);
    if trackers[t].operation = EvictOp then
      if trackers[t].requestLock = Held then
        ReleaseRequest(t);
      end;
      FreeTracker(t);
    else
      trackers[t].requestLock := Held;
      trackers[t].state := Busy;
      trackers[t].memoryWait := false;
      trackers[t].evictWait := false;
      trackers[t].ackWait := true;
    end;

  case Allocate:
    CheckOrder(t);
    w := stage[5].way;
    trackers[t].requestLock := Held;
    trackers[t].state := Busy;
    trackers[t].memoryWait := true;
    trackers[t].ackWait := false;
    if isundefined(tags[s][w]) then
      trackers[t].evictWait := false;
    else
      if trackers[t].victimLock = Unlocked then
        trackers[t].victimLine := tags[s][w];
        trackers[t].victimLock := Held;
      end;
      assert trackers[t].victimLine = tags[s][w] "victim is not the held line";
      trackers[t].evictWait := true;
    end;
    tags[s][w] := x;
    victimOrder[s] := (w + 1) % WayCount;
  end;
end;

procedure Clock();
begin
  if stage[5].busy then
    StageFive();
  end;
  stage[5] := stage[4];
  stage[4] := stage[3];
  stage[3] := stage[2];
  stage[2] := stage[1];
  undefine stage[1];
  stage[1].busy := false;
  if stage[2].busy & isundefined(stage[2].decision) then
    Lookup();
  end;
end;

-- stage A

-- No pass goes to a set held in T1 to T5, and no T1 read meets a T5 write on
-- its bank. Both are judged for the cycle in which the new pass is in T1.
function SetFree(s: SetId): boolean;
begin
  for i: StageId do
    if i <= 4 & stage[i].busy then
      if stage[i].set = s then return false; end;
    end;
  end;
  if stage[4].busy then
    if BankOf(stage[4].set) = BankOf(s) then return false; end;
  end;
  return true;
end;

function CompletionReady(t: TrackerId): boolean;
begin
  return trackers[t].state = Busy & trackers[t].completion = CompletionWanted
         & SetFree(TrackerSet(t));
end;

function RetryReady(t: TrackerId): boolean;
begin
  return trackers[t].state = Retry & SetFree(TrackerSet(t));
end;

function AnyCompletionReady(): boolean;
begin
  return exists t: TrackerId do CompletionReady(t) end;
end;

function AnyTrackerReady(): boolean;
begin
  return exists t: TrackerId do CompletionReady(t) | RetryReady(t) end;
end;

-- the oldest entry whose set is free, never passing an older entry for its line
function EntryReady(i: 0..BufferSize-1): boolean;
begin
  if i >= bufferCount then return false; end;
  if !SetFree(SetOf(buffer[i].line)) then return false; end;
  for j: 0..BufferSize-1 do
    if j < i then
      if buffer[j].line = buffer[i].line then return false; end;
    end;
  end;
  return true;
end;

function AnyEntryReady(): boolean;
begin
  return exists i: 0..BufferSize-1 do EntryReady(i) end;
end;

procedure IssueTracker(t: TrackerId; completion: boolean);
begin
  undefine stage[1];
  stage[1].busy := true;
  stage[1].tracker := t;
  stage[1].set := TrackerSet(t);
  stage[1].replay := false;
  if completion then
    stage[1].decision := Complete;
    trackers[t].completion := CompletionIssued;
  else
    trackers[t].state := InPipe;
  end;
end;

function OldestReadyEntry(): 0..BufferSize-1;
begin
  for i: 0..BufferSize-1 do
    if EntryReady(i) then return i; end;
  end;
  error "no buffer entry ready";
end;

procedure IssueEntry(t: TrackerId; i: 0..BufferSize-1);
begin
  undefine trackers[t];
  trackers[t].state := InPipe;
  trackers[t].agent := buffer[i].agent;
  trackers[t].operation := buffer[i].operation;
  trackers[t].line := buffer[i].line;
  trackers[t].requestLock := Unlocked;
  trackers[t].victimLock := Unlocked;
  trackers[t].completion := NoCompletion;
  for j: 0..BufferSize-1 do
    if j >= i & j + 1 < BufferSize then buffer[j] := buffer[j + 1]; end;
  end;
  undefine buffer[BufferSize - 1];
  bufferCount := bufferCount - 1;
  undefine stage[1];
  stage[1].busy := true;
  stage[1].tracker := t;
  stage[1].set := TrackerSet(t);
  stage[1].replay := false;
end;

-- clock rules

ruleset t: TrackerId do
  rule "clock, completion pass issued"
    CompletionReady(t)
  ==>
  begin
    Clock();
    IssueTracker(t, true);
  end;

  rule "clock, retry issued"
    RetryReady(t) & !AnyCompletionReady()
  ==>
  begin
    Clock();
    IssueTracker(t, false);
  end;

  rule "clock, new request issued"
    trackers[t].state = Free & !AnyTrackerReady() & AnyEntryReady()
  ==>
  var i: 0..BufferSize-1;
  begin
    i := OldestReadyEntry();
    Clock();
    IssueEntry(t, i);
  end;
end;

rule "clock, nothing issued"
  !AnyTrackerReady()
  & (!AnyEntryReady() | !exists t: TrackerId do trackers[t].state = Free end)
==>
begin
  Clock();
end;

-- agents

ruleset a: Agent; x: LineId; o: Operation do
  rule "agent sends request"
    !draining & !outstanding[a][x] & bufferCount < BufferSize
  ==>
  begin
    buffer[bufferCount].agent := a;
    buffer[bufferCount].line := x;
    buffer[bufferCount].operation := o;
    bufferCount := bufferCount + 1;
    outstanding[a][x] := true;
  end;
end;

-- For the deadlock check the agents may stop at any point. From then on the
-- slice must drain. A state in which every clock and event leaves it
-- unchanged short of that is reported as a deadlock.
rule "agents stop"
  !draining
==>
begin
  draining := true;
end;

-- memory, snoops and CompAck, with any delay

ruleset t: TrackerId do
  alias tracker: trackers[t] do

  -- With a victim, the read data is taken to return as the victim leaves.
  -- Between the two the tracker holds only its line, as it does after the
  -- fill, so nothing is lost for the lock chains.
  rule "memory returns read data"
    tracker.state = Busy & tracker.memoryWait & !tracker.evictWait
  ==>
  begin
    tracker.memoryWait := false;
    TryFill(t);
  end;

  rule "clean victim leaves"
    tracker.state = Busy & tracker.evictWait
  ==>
  begin
    ReleaseVictim(t);
    tracker.evictWait := false;
    tracker.memoryWait := false;
    TryFill(t);
  end;

  -- The victim lock moves to the writeback entry with its successor link.
  -- A pass that found this tracker as the newest holder replays.
  ruleset b: WritebackId do
    rule "dirty victim moves to the writeback buffer"
      tracker.state = Busy & tracker.evictWait & !writebacks[b].busy
    ==>
    begin
      CompareRelease(tracker.victimLine);
      writebacks[b].busy := true;
      writebacks[b].line := tracker.victimLine;
      if SeparateVictimLink & WritebackLinksSuccessor then
        if !isundefined(tracker.victimNext) then
          writebacks[b].next := tracker.victimNext;
        end;
      end;
      tracker.victimLock := Unlocked;
      undefine tracker.victimLine;
      undefine tracker.victimNext;
      tracker.evictWait := false;
      tracker.memoryWait := false;
      TryFill(t);
    end;
  end;

  rule "CompAck arrives"
    tracker.state = Busy & tracker.ackWait
  ==>
  begin
    tracker.ackWait := false;
    Retire(t);
  end;

  -- snoop answers changed the final state, so a completion pass writes it
  rule "CompAck arrives, completion pass needed"
    tracker.state = Busy & tracker.ackWait
  ==>
  begin
    tracker.ackWait := false;
    tracker.completion := CompletionWanted;
  end;

  end;
end;

ruleset b: WritebackId do
  rule "memory returns B"
    writebacks[b].busy
  ==>
  var x: LineId;
  begin
    x := writebacks[b].line;
    CompareRelease(x);
    if !isundefined(writebacks[b].next) then
      Wake(writebacks[b].next, x);
    end;
    undefine writebacks[b];
    writebacks[b].busy := false;
  end;
end;

-- start state

startstate
begin
  undefine buffer;
  bufferCount := 0;
  for t: TrackerId do FreeTracker(t); end;
  for b: WritebackId do
    undefine writebacks[b];
    writebacks[b].busy := false;
  end;
  for i: StageId do
    undefine stage[i];
    stage[i].busy := false;
  end;
  undefine tags;
  for s: SetId do victimOrder[s] := 0; end;
  draining := false;
  for a: Agent do
    for x: LineId do
      outstanding[a][x] := false;
    end;
  end;
end;

-- checks

function TrackerWaitsOn(p: TrackerId; x: LineId): boolean;
begin
  if trackers[p].state != Parked then return false; end;
  return WaitLine(p) = x;
end;

function OneActiveHolder(): boolean;
var held: array[LineId] of 0..TrackerCount + WritebackCount;
begin
  for x: LineId do held[x] := 0; end;
  for t: TrackerId do
    alias tracker: trackers[t] do
      if tracker.state != Free then
        if tracker.requestLock = Held then
          if held[tracker.line] > 0 then return false; end;
          held[tracker.line] := held[tracker.line] + 1;
        end;
        if tracker.victimLock = Held then
          if held[tracker.victimLine] > 0 then return false; end;
          held[tracker.victimLine] := held[tracker.victimLine] + 1;
        end;
      end;
    end;
  end;
  for b: WritebackId do
    if writebacks[b].busy then
      if held[writebacks[b].line] > 0 then return false; end;
      held[writebacks[b].line] := held[writebacks[b].line] + 1;
    end;
  end;
  return true;
end;

-- Every link leads to a request parked on that line, and each line has at
-- most one holder that nobody links to.
function OneChainPerLine(): boolean;
var holders: array[LineId] of 0..TrackerCount * 2 + WritebackCount;
    links: array[LineId] of 0..TrackerCount * 2 + WritebackCount;
    x: LineId;
begin
  for y: LineId do
    holders[y] := 0;
    links[y] := 0;
  end;
  for t: TrackerId do
    alias tracker: trackers[t] do
      if tracker.state != Free then
        if tracker.requestLock != Unlocked then
          x := tracker.line;
          holders[x] := holders[x] + 1;
          if UsesRequestLink(t, x) & !isundefined(tracker.requestNext) then
            if !TrackerWaitsOn(tracker.requestNext, x) then return false; end;
            links[x] := links[x] + 1;
          end;
        end;
        if tracker.victimLock != Unlocked then
          x := tracker.victimLine;
          holders[x] := holders[x] + 1;
          if SeparateVictimLink & !isundefined(tracker.victimNext) then
            if !TrackerWaitsOn(tracker.victimNext, x) then return false; end;
            links[x] := links[x] + 1;
          end;
        end;
      end;
    end;
  end;
  for b: WritebackId do
    if writebacks[b].busy then
      x := writebacks[b].line;
      holders[x] := holders[x] + 1;
      if !isundefined(writebacks[b].next) then
        if !TrackerWaitsOn(writebacks[b].next, x) then return false; end;
        links[x] := links[x] + 1;
      end;
    end;
  end;
  for y: LineId do
    if holders[y] > links[y] + 1 then return false; end;
  end;
  return true;
end;

function LinkedTo(x: LineId; p: TrackerId): boolean;
begin
  return (exists t: TrackerId do TrackerLinksTo(t, x, p) end)
         | (exists b: WritebackId do WritebackLinksTo(b, x, p) end);
end;

function OnePassPerSet(): boolean;
var seen: array[SetId] of boolean;
begin
  for s: SetId do seen[s] := false; end;
  for i: StageId do
    if stage[i].busy then
      if seen[stage[i].set] then return false; end;
      seen[stage[i].set] := true;
    end;
  end;
  return true;
end;

invariant "every parked request has a live predecessor"
  forall t: TrackerId do
    trackers[t].state = Parked -> LinkedTo(WaitLine(t), t)
  end;

invariant "at most one active holder per line"
  OneActiveHolder();

invariant "holders of one line form one chain"
  OneChainPerLine();

invariant "no T1 read meets a T5 write on its bank"
  (stage[1].busy & stage[5].busy) -> BankOf(stage[1].set) != BankOf(stage[5].set);

invariant "no two passes to one set"
  OnePassPerSet();

function Idle(): boolean;
begin
  return bufferCount = 0
         & (forall t: TrackerId do trackers[t].state = Free end)
         & (forall b: WritebackId do !writebacks[b].busy end)
         & (forall i: StageId do !stage[i].busy end);
end;

rule "agents resume"
  draining & Idle()
==>
begin
  draining := false;
end;

-- the design review's cases are reachable
cover "a request parked on its own line replays after a release"
  exists i: StageId do
    stage[i].busy & stage[i].replay & stage[i].decision = ParkRequest
  end;

cover "a miss waiting for a way replays after a release"
  exists i: StageId do
    stage[i].busy & stage[i].replay & stage[i].decision = ParkWay
  end;

cover "a miss has waiters on both of its lines"
  exists t: TrackerId do
    trackers[t].state = Busy & trackers[t].victimLock = Held
    & !isundefined(trackers[t].requestNext) & !isundefined(trackers[t].victimNext)
  end;

cover "a request waits behind a writeback entry"
  exists b: WritebackId do writebacks[b].busy & !isundefined(writebacks[b].next) end;

cover "a miss waits for a way"
  exists t: TrackerId do trackers[t].state = Parked & trackers[t].victimLock = Waiting end;
