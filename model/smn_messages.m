-- Protocol messages between one slice, two cores and the I/O agent on one set

const
  -- one way and two lines, so every miss evicts the other line
  CoreCount: 2;
  LineCount: 2;
  WayCount: 1;

  -- The I/O agent's ReadOnce is left out of the regular run to keep it
  -- within five minutes. CleanShared takes the same snoop path.
  IoSendsReadOnce: false;

  -- Protocol rules. Each is set false only to show what fails without it.
  LockUntilCompAck: true;
  WriteBackDataOnlyToOwner: true;
  CleanUniqueNeedsValidBit: true;
  DeclineStashWhenBusy: true;
  HoldRequestsDuringStash: true;
  AnswerLateStashAccept: true;
  CleanMissWaitsForWrite: true;
  CleanCompAfterWrite: true;
  SnoopRequesterToo: true;

type
  Core: scalarset(CoreCount);
  Line: scalarset(LineCount);
  Way: scalarset(WayCount);

  CacheState: enum { Invalid, Shared, Exclusive, Modified };
  CorePending: enum {
    NoPending,
    PendingReadShared,
    PendingReadUnique,
    PendingCleanUnique,
    PendingEvictClean,
    PendingWriteBack,
    PendingWriteBackSnooped,
    PendingCleanShared,
    PendingCleanInvalid,
    PendingAtomic
  };
  IoPending: enum { IoIdle, IoReadOnce, IoStash };

  RequestKind: enum {
    NoRequest,
    ReadSharedReq,
    ReadUniqueReq,
    CleanUniqueReq,
    EvictCleanReq,
    WriteBackDirtyReq,
    ReadOnceReq,
    WriteStashReq,
    CleanSharedReq,
    CleanInvalidReq,
    AtomicReq
  };
  ResponseKind: enum { Comp, DBIDResp };
  Grant: enum { NoGrant, GrantShared, GrantExclusive };
  SnoopKind: enum { NoSnoop, SnpInvalidate, SnpShared, SnpStash };
  SnoopResponseKind: enum {
    NoSnoopResponse,
    RespInvalid,
    RespShared,
    RespInvalidData,
    RespSharedData,
    StashAccept,
    StashDecline
  };

  -- Data is one bit per copy, true while the copy holds the latest write.

  -- private cache line and the channel slots between one core and the slice
  CoreLine: record
    state: CacheState;
    data: boolean;
    pending: CorePending;
    stashWait: boolean;
    writeback: boolean;
    request: RequestKind;
    readGrant: Grant;
    readData: boolean;
    snoop: SnoopKind;
    snoopResponse: SnoopResponseKind;
    writeValid: boolean;
    writeData: boolean;
  end;

  IoLine: record
    pending: IoPending;
    request: RequestKind;
    target: Core;
    writeValid: boolean;
  end;

  LlcState: enum { LlcInvalid, LlcClean, LlcDirty };
  Entry: record
    state: LlcState;
    tag: Line;
    valid: array[Core] of boolean;
    owned: boolean;
    data: boolean;
  end;

  Flow: enum {
    Idle,
    FlowReadShared,
    FlowReadUnique,
    FlowCleanUnique,
    FlowReadOnce,
    FlowWriteBack,
    FlowWriteStash,
    FlowCleanShared,
    FlowCleanInvalid,
    FlowAtomic
  };
  Step: enum { Collect, Offer, WaitAck, Writing };

  -- A tracker is named by the line it locks. A request for a locked line
  -- stays in its REQ slot, and any waiting request may go next.
  Tracker: record
    flow: Flow;
    step: Step;
    requester: Core;
    target: Core;
    way: Way;
    fill: boolean;
    memoryWait: boolean;
    memoryData: boolean;
    victimWait: boolean;
    writeWait: boolean;
    writeData: boolean;
    snoopWait: array[Core] of boolean;
  end;

  Eviction: record
    busy: boolean;
    forLine: Line;
    dirty: boolean;
    data: boolean;
    snoopWait: array[Core] of boolean;
  end;

  WritebackEntry: record
    busy: boolean;
    data: boolean;
  end;

  -- An offer that lapsed while its answer was still owed
  Lapse: record
    owed: boolean;
    target: Core;
  end;

var
  cores: array[Core] of array[Line] of CoreLine;
  io: array[Line] of IoLine;
  directory: array[Way] of Entry;
  memory: array[Line] of boolean;
  trackers: array[Line] of Tracker;
  evictions: array[Line] of Eviction;
  writebacks: array[Line] of WritebackEntry;
  lapses: array[Line] of Lapse;
  draining: boolean;

-- lookups

function Present(x: Line): boolean;
begin
  for w: Way do
    if directory[w].state != LlcInvalid then
      if directory[w].tag = x then return true; end;
    end;
  end;
  return false;
end;

function WayOf(x: Line): Way;
begin
  for w: Way do
    if directory[w].state != LlcInvalid then
      if directory[w].tag = x then return w; end;
    end;
  end;
  error "line not present";
end;

-- A line whose lapsed offer still owes its answer takes no new tracker, so
-- that the stale SnpStash never meets a later snoop in the core's slot.
function LineFree(x: Line): boolean;
begin
  return trackers[x].flow = Idle & !evictions[x].busy & !writebacks[x].busy
         & !lapses[x].owed;
end;

function FreeWayExists(): boolean;
begin
  for w: Way do
    if directory[w].state = LlcInvalid then return true; end;
  end;
  return false;
end;

-- An invalid way is taken first, else any way whose line is not locked.
-- That covers every victim order.
function VictimAllowed(w: Way): boolean;
begin
  if directory[w].state = LlcInvalid then return true; end;
  if FreeWayExists() then return false; end;
  return trackers[directory[w].tag].flow = Idle;
end;

function HoldsLine(c: Core; x: Line): boolean;
begin
  return cores[c][x].state != Invalid;
end;

-- A write makes every other copy of the line stale.
procedure NewVersion(x: Line);
begin
  memory[x] := false;
  for w: Way do
    if directory[w].state != LlcInvalid then
      if directory[w].tag = x & !isundefined(directory[w].data) then
        directory[w].data := false;
      end;
    end;
  end;
  for c: Core do
    if !isundefined(cores[c][x].data) then cores[c][x].data := false; end;
    if !isundefined(cores[c][x].writeback) then cores[c][x].writeback := false; end;
    if !isundefined(cores[c][x].readData) then cores[c][x].readData := false; end;
    if !isundefined(cores[c][x].writeData) then cores[c][x].writeData := false; end;
  end;
  if !isundefined(writebacks[x].data) then writebacks[x].data := false; end;
  if !isundefined(evictions[x].data) then evictions[x].data := false; end;
  if !isundefined(trackers[x].memoryData) then trackers[x].memoryData := false; end;
  if !isundefined(trackers[x].writeData) then trackers[x].writeData := false; end;
end;

-- Only one clean or atomic is outstanding at a time, and none is sent while
-- the I/O agent waits for its Comp or a stash offer runs, to keep the run
-- short. The I/O agent sends its next WriteStash only once the last offer
-- has finished.
function StashOfferRunning(): boolean;
begin
  return exists x: Line do trackers[x].flow = FlowWriteStash end;
end;

function CleanOrAtomicOutstanding(): boolean;
begin
  for c: Core do
    for x: Line do
      switch cores[c][x].pending
      case PendingCleanShared, PendingCleanInvalid, PendingAtomic:
        return true;
      else
      end;
    end;
  end;
  return false;
end;

-- The I/O agent keeps one request outstanding at a time, to keep the run
-- short. A lapsed offer that still owes its answer counts as outstanding,
-- which also holds back cleans and atomics.
function IoBusy(): boolean;
begin
  return exists x: Line do io[x].pending != IoIdle | io[x].writeValid | lapses[x].owed end;
end;

procedure ClearTracker(x: Line);
begin
  undefine trackers[x];
  trackers[x].flow := Idle;
end;

-- message sends

procedure SendSnoop(c: Core; x: Line; kind: SnoopKind);
begin
  assert cores[c][x].snoop = NoSnoop "two snoops for one line to one core";
  cores[c][x].snoop := kind;
end;

procedure SendRead(c: Core; x: Line; grant: Grant; data: boolean);
begin
  assert cores[c][x].readGrant = NoGrant "two RDAT lines for one line to one core";
  cores[c][x].readGrant := grant;
  cores[c][x].readData := data;
end;

procedure SendSnoopResponse(c: Core; x: Line; kind: SnoopResponseKind);
begin
  assert cores[c][x].snoopResponse = NoSnoopResponse "two SRSP for one line from one core";
  cores[c][x].snoopResponse := kind;
end;

procedure SendWrite(c: Core; x: Line; data: boolean);
begin
  assert !cores[c][x].writeValid "two WDAT lines for one line from one core";
  cores[c][x].writeValid := true;
  cores[c][x].writeData := data;
end;

-- CompAck is taken by the slice in the step in which the core takes its
-- data or its Comp. The line stays locked in between, so nothing else can
-- happen to it there.
procedure CompAck(c: Core; x: Line);
begin
  if trackers[x].flow != Idle & trackers[x].step = WaitAck then
    if trackers[x].flow = FlowWriteStash then
      assert trackers[x].target = c "CompAck from a core that was not offered the stash";
    elsif LockUntilCompAck then
      assert trackers[x].requester = c "CompAck from a core that did not ask";
    end;
    if trackers[x].flow = FlowWriteStash | trackers[x].requester = c then
      ClearTracker(x);
    end;
  elsif LockUntilCompAck then
    error "CompAck without a tracker waiting";
  end;
end;

-- RSP is taken by the agent in the step that sends it. While its RSP is on
-- the way an agent can do nothing more with the line, so a delay there would
-- only narrow what the agents may do.
procedure SendResponse(c: Core; x: Line; kind: ResponseKind);
begin
  alias line: cores[c][x] do
    switch line.pending
    case PendingEvictClean:
      assert kind = Comp "EvictClean answered with DBIDResp";
      line.pending := NoPending;
    case PendingCleanUnique:
      assert kind = Comp "CleanUnique answered with DBIDResp";
      assert line.state = Shared "CleanUnique upgrade without a copy";
      line.state := Exclusive;
      line.pending := NoPending;
      CompAck(c, x);
    case PendingWriteBack, PendingWriteBackSnooped:
      if kind = DBIDResp then
        SendWrite(c, x, line.writeback);
      end;
      undefine line.writeback;
      line.pending := NoPending;
    case PendingCleanShared, PendingCleanInvalid:
      assert kind = Comp "clean answered with DBIDResp";
      line.pending := NoPending;
    case PendingAtomic:
      -- the operand carries no line data, so it is taken with its DBIDResp
      assert kind = DBIDResp "atomic answered with Comp";
    else
      error "RSP without a request outstanding";
    end;
  end;
end;

-- The old value ends the atomic, and the core takes it in the step that
-- sends it, as it takes an RSP.
procedure SendAtomicResult(c: Core; x: Line);
begin
  assert cores[c][x].pending = PendingAtomic "atomic result without an atomic outstanding";
  cores[c][x].pending := NoPending;
end;

-- Memory must hold the latest write by the time a clean completes.
procedure CleanComp(c: Core; x: Line);
begin
  assert memory[x] "memory lacks the latest write at the Comp of a clean";
  SendResponse(c, x, Comp);
end;

procedure SendIoResponse(x: Line; kind: ResponseKind);
begin
  assert io[x].pending = IoStash "RSP to the I/O agent without WriteStash";
  if kind = DBIDResp then
    assert !io[x].writeValid "second DBIDResp for one WriteStash";
    io[x].writeValid := true;
  else
    io[x].pending := IoIdle;
  end;
end;

-- tracker setup

procedure StartTracker(x: Line; flow: Flow);
begin
  undefine trackers[x];
  trackers[x].flow := flow;
  trackers[x].step := Collect;
  trackers[x].fill := false;
  trackers[x].memoryWait := false;
  trackers[x].victimWait := false;
  trackers[x].writeWait := false;
  for c: Core do trackers[x].snoopWait[c] := false; end;
end;

-- The way takes the new tag at once and stays locked through the line lock.
-- The old line's directory state moves to an eviction that back-invalidates it.
procedure Allocate(x: Line; w: Way);
var victim: Line;
begin
  if directory[w].state != LlcInvalid then
    victim := directory[w].tag;
    assert trackers[victim].flow = Idle & !evictions[victim].busy & !writebacks[victim].busy
           "victim line locked";
    evictions[victim].busy := true;
    evictions[victim].forLine := x;
    evictions[victim].dirty := directory[w].state = LlcDirty;
    evictions[victim].data := directory[w].data;
    for c: Core do
      evictions[victim].snoopWait[c] := directory[w].valid[c];
      if directory[w].valid[c] then
        SendSnoop(c, victim, SnpInvalidate);
      end;
    end;
    trackers[x].victimWait := true;
  end;
  undefine directory[w];
  directory[w].state := LlcClean;
  directory[w].tag := x;
  for c: Core do directory[w].valid[c] := false; end;
  directory[w].owned := false;
  trackers[x].way := w;
end;

procedure SnoopOthers(x: Line; w: Way; kind: SnoopKind; requester: Core);
begin
  for c: Core do
    if directory[w].valid[c] & c != requester then
      trackers[x].snoopWait[c] := true;
      SendSnoop(c, x, kind);
    end;
  end;
end;

procedure SnoopHolders(x: Line; w: Way; kind: SnoopKind; requester: Core);
begin
  for c: Core do
    if directory[w].valid[c] & (c != requester | SnoopRequesterToo) then
      trackers[x].snoopWait[c] := true;
      SendSnoop(c, x, kind);
    end;
  end;
end;

procedure StartRead(x: Line; flow: Flow; c: Core; w: Way; miss: boolean);
begin
  StartTracker(x, flow);
  trackers[x].requester := c;
  if miss then
    Allocate(x, w);
    trackers[x].fill := true;
    trackers[x].memoryWait := true;
  else
    trackers[x].way := w;
    assert !directory[w].valid[c] "read from a core that is already valid";
    if flow = FlowReadShared then
      if directory[w].owned then
        SnoopOthers(x, w, SnpShared, c);
      end;
    else
      SnoopOthers(x, w, SnpInvalidate, c);
    end;
  end;
end;

-- The answer to a lapsed offer, and the slice's reply to a late accept, are
-- taken in the step that sends the answer. The line takes no tracker until
-- then, so nothing can overtake them. The reply is RDAT with state I, which
-- ends the hold of rule 8 without a CompAck. A late decline is dropped.
-- Returns whether the core still waits for stash data.
function SendStashAnswer(c: Core; x: Line; kind: SnoopResponseKind): boolean;
begin
  if lapses[x].owed & lapses[x].target = c then
    undefine lapses[x];
    lapses[x].owed := false;
    return kind = StashAccept & !AnswerLateStashAccept;
  end;
  SendSnoopResponse(c, x, kind);
  return kind = StashAccept;
end;

-- core agents

ruleset c: Core; x: Line do
  alias line: cores[c][x] do

  rule "core sends ReadShared"
    !draining & line.state = Invalid & line.pending = NoPending
    & (!line.stashWait | !HoldRequestsDuringStash)
  ==>
  begin
    assert line.request = NoRequest "REQ slot busy";
    line.request := ReadSharedReq;
    line.pending := PendingReadShared;
  end;

  rule "core sends ReadUnique"
    !draining & line.state = Invalid & line.pending = NoPending
    & (!line.stashWait | !HoldRequestsDuringStash)
  ==>
  begin
    assert line.request = NoRequest "REQ slot busy";
    line.request := ReadUniqueReq;
    line.pending := PendingReadUnique;
  end;

  rule "core sends CleanUnique"
    !draining & line.state = Shared & line.pending = NoPending
  ==>
  begin
    line.request := CleanUniqueReq;
    line.pending := PendingCleanUnique;
  end;

  rule "core sends CleanShared"
    !draining & line.pending = NoPending & !CleanOrAtomicOutstanding() & !IoBusy()
    & !StashOfferRunning()
    & (!line.stashWait | !HoldRequestsDuringStash)
  ==>
  begin
    assert line.request = NoRequest "REQ slot busy";
    line.request := CleanSharedReq;
    line.pending := PendingCleanShared;
  end;

  rule "core sends CleanInvalid"
    !draining & line.pending = NoPending & !CleanOrAtomicOutstanding() & !IoBusy()
    & !StashOfferRunning()
    & (!line.stashWait | !HoldRequestsDuringStash)
  ==>
  begin
    assert line.request = NoRequest "REQ slot busy";
    line.request := CleanInvalidReq;
    line.pending := PendingCleanInvalid;
  end;

  rule "core sends Atomic"
    !draining & line.pending = NoPending & !CleanOrAtomicOutstanding() & !IoBusy()
    & !StashOfferRunning()
    & (!line.stashWait | !HoldRequestsDuringStash)
  ==>
  begin
    assert line.request = NoRequest "REQ slot busy";
    line.request := AtomicReq;
    line.pending := PendingAtomic;
  end;

  rule "core evicts a clean line"
    !draining & (line.state = Shared | line.state = Exclusive) & line.pending = NoPending
  ==>
  begin
    line.state := Invalid;
    undefine line.data;
    line.request := EvictCleanReq;
    line.pending := PendingEvictClean;
  end;

  rule "core evicts a dirty line"
    !draining & line.state = Modified & line.pending = NoPending
  ==>
  begin
    line.state := Invalid;
    line.writeback := line.data;
    undefine line.data;
    line.request := WriteBackDirtyReq;
    line.pending := PendingWriteBack;
  end;

  -- A clean or an atomic of the core's own does not stop its stores until
  -- the snoop it brings arrives.
  rule "core stores"
    !draining & (line.state = Exclusive | line.state = Modified)
    & (line.pending = NoPending | line.pending = PendingCleanShared
       | line.pending = PendingCleanInvalid | line.pending = PendingAtomic)
  ==>
  begin
    NewVersion(x);
    line.state := Modified;
    line.data := true;
  end;

  rule "core takes RDAT"
    line.readGrant != NoGrant
  ==>
  begin
    assert line.state = Invalid "RDAT for a line the core holds";
    if line.stashWait then
      assert line.readGrant = GrantExclusive "stash granted below E";
      line.stashWait := false;
    else
      switch line.pending
      case PendingReadShared:
        assert line.readGrant = GrantShared "ReadShared granted E";
      case PendingReadUnique, PendingCleanUnique:
        assert line.readGrant = GrantExclusive "ReadUnique granted S";
      else
        error "RDAT without a read outstanding";
      end;
      line.pending := NoPending;
    end;
    if line.readGrant = GrantShared then
      line.state := Shared;
    else
      line.state := Exclusive;
    end;
    line.data := line.readData;
    line.readGrant := NoGrant;
    undefine line.readData;
    CompAck(c, x);
  end;

  -- A snoop is answered whatever the core's own request is doing. Dirty
  -- data goes on WDAT beside the SRSP that says it follows.
  rule "core answers snoop"
    line.snoop = SnpInvalidate | line.snoop = SnpShared
  ==>
  begin
    if line.pending = PendingWriteBack then
      SendSnoopResponse(c, x, RespInvalidData);
      SendWrite(c, x, line.writeback);
      line.pending := PendingWriteBackSnooped;
    elsif line.pending = PendingWriteBackSnooped then
      error "second snoop after the writeback was taken";
    elsif line.state = Modified then
      SendWrite(c, x, line.data);
      if line.snoop = SnpInvalidate then
        SendSnoopResponse(c, x, RespInvalidData);
        line.state := Invalid;
        undefine line.data;
      else
        SendSnoopResponse(c, x, RespSharedData);
        line.state := Shared;
      end;
    elsif line.state = Exclusive then
      if line.snoop = SnpInvalidate then
        SendSnoopResponse(c, x, RespInvalid);
        line.state := Invalid;
        undefine line.data;
      else
        SendSnoopResponse(c, x, RespShared);
        line.state := Shared;
      end;
    elsif line.state = Shared then
      assert line.snoop = SnpInvalidate "SnpShared to a core in S";
      SendSnoopResponse(c, x, RespInvalid);
      line.state := Invalid;
      undefine line.data;
    elsif line.pending = PendingEvictClean then
      SendSnoopResponse(c, x, RespInvalid);
    else
      error "snoop to a core that holds nothing";
    end;
    line.snoop := NoSnoop;
  end;

  -- A core in E or M may also give the line up on SnpShared.
  rule "core gives up line on SnpShared"
    line.snoop = SnpShared & (line.state = Exclusive | line.state = Modified)
  ==>
  begin
    if line.state = Modified then
      SendWrite(c, x, line.data);
      SendSnoopResponse(c, x, RespInvalidData);
    else
      SendSnoopResponse(c, x, RespInvalid);
    end;
    line.state := Invalid;
    undefine line.data;
    line.snoop := NoSnoop;
  end;

  rule "core accepts stash"
    line.snoop = SnpStash
    & ((line.pending = NoPending & !line.stashWait) | !DeclineStashWhenBusy)
  ==>
  begin
    assert line.state = Invalid "stash offered to a core that holds the line";
    assert !line.stashWait "second stash offer";
    line.stashWait := SendStashAnswer(c, x, StashAccept);
    line.snoop := NoSnoop;
  end;

  rule "core declines stash"
    line.snoop = SnpStash
  ==>
  begin
    assert line.state = Invalid "stash offered to a core that holds the line";
    if SendStashAnswer(c, x, StashDecline) then
      error "declined stash left waiting";
    end;
    line.snoop := NoSnoop;
  end;

  end;
end;

-- I/O agent

ruleset x: Line do
  rule "I/O sends ReadOnce"
    IoSendsReadOnce & !draining & !IoBusy()
  ==>
  begin
    io[x].request := ReadOnceReq;
    io[x].pending := IoReadOnce;
  end;

  ruleset t: Core do
    rule "I/O sends WriteStash"
      !draining & !IoBusy() & !CleanOrAtomicOutstanding() & !StashOfferRunning()
    ==>
    begin
      io[x].request := WriteStashReq;
      io[x].target := t;
      io[x].pending := IoStash;
    end;
  end;
end;

-- For the deadlock check the agents may stop at any point. From then on the
-- slice must reach quiescence. A state with nothing left to do short of
-- that is reported as a deadlock.
rule "agents stop"
  !draining
==>
begin
  draining := true;
end;

-- slice requests

ruleset c: Core; x: Line do
  alias line: cores[c][x] do

  rule "slice takes core request"
    line.request != NoRequest & line.request != AtomicReq
    & (LineFree(x)
       | (!CleanMissWaitsForWrite & !Present(x)
          & (line.request = CleanSharedReq | line.request = CleanInvalidReq)
          & trackers[x].flow = Idle & !evictions[x].busy))
    & (Present(x) | line.request = EvictCleanReq | line.request = WriteBackDirtyReq
       | line.request = CleanSharedReq | line.request = CleanInvalidReq)
  ==>
  var w: Way;
  begin
    switch line.request
    case ReadSharedReq:
      StartRead(x, FlowReadShared, c, WayOf(x), false);
    case ReadUniqueReq:
      StartRead(x, FlowReadUnique, c, WayOf(x), false);
    case CleanUniqueReq:
      -- served as ReadUnique once the core-valid bit is gone
      w := WayOf(x);
      if directory[w].valid[c] | !CleanUniqueNeedsValidBit then
        assert !(directory[w].valid[c] & directory[w].owned) "CleanUnique from the owner";
        StartTracker(x, FlowCleanUnique);
        trackers[x].requester := c;
        trackers[x].way := w;
        SnoopOthers(x, w, SnpInvalidate, c);
      else
        StartRead(x, FlowReadUnique, c, w, false);
      end;
    case EvictCleanReq:
      if Present(x) then
        w := WayOf(x);
        if directory[w].valid[c] then
          directory[w].valid[c] := false;
          directory[w].owned := false;
        end;
      end;
      SendResponse(c, x, Comp);
    case WriteBackDirtyReq:
      -- DBIDResp only to the current owner, Comp only otherwise
      if Present(x) then
        w := WayOf(x);
        if (directory[w].owned & directory[w].valid[c]) | !WriteBackDataOnlyToOwner then
          StartTracker(x, FlowWriteBack);
          trackers[x].requester := c;
          trackers[x].way := w;
          trackers[x].writeWait := true;
          SendResponse(c, x, DBIDResp);
        else
          assert !directory[w].valid[c] "WriteBackDirty from a valid core that is not the owner";
          SendResponse(c, x, Comp);
        end;
      else
        SendResponse(c, x, Comp);
      end;
    case CleanSharedReq, CleanInvalidReq:
      -- A miss needs nothing but memory, which already holds the line once
      -- any write of it has had its B.
      if Present(x) then
        w := WayOf(x);
        if line.request = CleanSharedReq then
          StartTracker(x, FlowCleanShared);
          if directory[w].owned then
            SnoopHolders(x, w, SnpShared, c);
          end;
        else
          StartTracker(x, FlowCleanInvalid);
          SnoopHolders(x, w, SnpInvalidate, c);
        end;
        trackers[x].requester := c;
        trackers[x].way := w;
      else
        CleanComp(c, x);
      end;
    else
      error "unknown request";
    end;
    line.request := NoRequest;
  end;

  ruleset w: Way do
    rule "slice takes core read miss"
      (line.request = ReadSharedReq | line.request = ReadUniqueReq
       | line.request = CleanUniqueReq)
      & LineFree(x) & !Present(x) & VictimAllowed(w)
    ==>
    begin
      if line.request = ReadSharedReq then
        StartRead(x, FlowReadShared, c, w, true);
      else
        StartRead(x, FlowReadUnique, c, w, true);
      end;
      line.request := NoRequest;
    end;
  end;

  -- Every holder goes before the atomic runs, the requester included.
  rule "slice takes Atomic hit"
    line.request = AtomicReq & LineFree(x) & Present(x)
  ==>
  var w: Way;
  begin
    w := WayOf(x);
    StartTracker(x, FlowAtomic);
    trackers[x].requester := c;
    trackers[x].way := w;
    SnoopHolders(x, w, SnpInvalidate, c);
    SendResponse(c, x, DBIDResp);
    line.request := NoRequest;
  end;

  ruleset w: Way do
    rule "slice takes Atomic miss"
      line.request = AtomicReq & LineFree(x) & !Present(x) & VictimAllowed(w)
    ==>
    begin
      StartTracker(x, FlowAtomic);
      trackers[x].requester := c;
      Allocate(x, w);
      trackers[x].fill := true;
      trackers[x].memoryWait := true;
      SendResponse(c, x, DBIDResp);
      line.request := NoRequest;
    end;
  end;

  end;
end;

ruleset x: Line do
  alias line: io[x] do

  rule "slice takes ReadOnce hit"
    line.request = ReadOnceReq & LineFree(x) & Present(x)
  ==>
  var w: Way;
  begin
    StartTracker(x, FlowReadOnce);
    w := WayOf(x);
    trackers[x].way := w;
    if directory[w].owned then
      for c: Core do
        if directory[w].valid[c] then
          trackers[x].snoopWait[c] := true;
          SendSnoop(c, x, SnpShared);
        end;
      end;
    end;
    line.request := NoRequest;
  end;

  ruleset w: Way do
    rule "slice takes ReadOnce miss"
      line.request = ReadOnceReq & LineFree(x) & !Present(x) & VictimAllowed(w)
    ==>
    begin
      StartTracker(x, FlowReadOnce);
      Allocate(x, w);
      trackers[x].fill := true;
      trackers[x].memoryWait := true;
      line.request := NoRequest;
    end;
  end;

  rule "slice takes WriteStash hit"
    line.request = WriteStashReq & LineFree(x) & Present(x)
  ==>
  var w: Way;
  begin
    StartTracker(x, FlowWriteStash);
    trackers[x].target := line.target;
    w := WayOf(x);
    trackers[x].way := w;
    for c: Core do
      if directory[w].valid[c] then
        trackers[x].snoopWait[c] := true;
        SendSnoop(c, x, SnpInvalidate);
      end;
    end;
    trackers[x].writeWait := true;
    SendIoResponse(x, DBIDResp);
    line.request := NoRequest;
    undefine line.target;
  end;

  ruleset w: Way do
    rule "slice takes WriteStash miss"
      line.request = WriteStashReq & LineFree(x) & !Present(x) & VictimAllowed(w)
    ==>
    begin
      StartTracker(x, FlowWriteStash);
      trackers[x].target := line.target;
      Allocate(x, w);
      trackers[x].writeWait := true;
      SendIoResponse(x, DBIDResp);
      line.request := NoRequest;
      undefine line.target;
    end;
  end;

  end;
end;

-- memory and writeback buffer

ruleset x: Line do
  rule "memory returns read data"
    trackers[x].flow != Idle & trackers[x].memoryWait
  ==>
  begin
    assert !writebacks[x].busy "memory read passed a writeback";
    trackers[x].memoryData := memory[x];
    trackers[x].memoryWait := false;
  end;

  rule "memory completes a clean's write"
    trackers[x].flow != Idle & trackers[x].step = Writing
  ==>
  begin
    memory[x] := trackers[x].writeData;
    if CleanCompAfterWrite then
      CleanComp(trackers[x].requester, x);
    end;
    ClearTracker(x);
  end;

  rule "memory completes writeback"
    writebacks[x].busy
  ==>
  begin
    memory[x] := writebacks[x].data;
    undefine writebacks[x];
    writebacks[x].busy := false;
  end;

  rule "eviction completes"
    evictions[x].busy
    & forall c: Core do !evictions[x].snoopWait[c] end
  ==>
  var requester: Line;
  begin
    requester := evictions[x].forLine;
    if evictions[x].dirty then
      assert !writebacks[x].busy "two writebacks of one line";
      writebacks[x].busy := true;
      writebacks[x].data := evictions[x].data;
    end;
    undefine evictions[x];
    evictions[x].busy := false;
    assert trackers[requester].victimWait "eviction without a waiting tracker";
    trackers[requester].victimWait := false;
  end;
end;

-- snoop responses and WDAT

ruleset c: Core; x: Line do
  alias line: cores[c][x] do
  alias tracker: trackers[x] do

  -- Snoop data lands in the sink reserved for it. The tracker needs the SRSP
  -- and the data before it moves on, so they are taken together here.
  rule "slice takes SRSP"
    line.snoopResponse != NoSnoopResponse
  ==>
  var w: Way;
      withData: boolean;
  begin
    withData := line.snoopResponse = RespInvalidData | line.snoopResponse = RespSharedData;
    assert !withData | line.writeValid "SRSP says data follows but no WDAT";
    if evictions[x].busy & evictions[x].snoopWait[c] then
      -- back-invalidation of a victim
      switch line.snoopResponse
      case RespInvalid:
      case RespInvalidData:
        evictions[x].data := line.writeData;
        evictions[x].dirty := true;
      else
        error "victim snoop answered with a valid final state";
      end;
      evictions[x].snoopWait[c] := false;
    elsif tracker.flow != Idle & tracker.snoopWait[c] then
      w := tracker.way;
      switch line.snoopResponse
      case RespInvalid, RespInvalidData:
        directory[w].valid[c] := false;
      case RespShared, RespSharedData:
        if tracker.flow != FlowReadShared & tracker.flow != FlowReadOnce
           & tracker.flow != FlowCleanShared then
          error "SnpInvalidate answered with final state S";
        end;
      else
        error "unexpected answer to a snoop";
      end;
      -- WriteStash overwrites the whole line, so its snooped data is dropped
      if withData & tracker.flow != FlowWriteStash then
        directory[w].data := line.writeData;
        directory[w].state := LlcDirty;
      end;
      directory[w].owned := false;
      tracker.snoopWait[c] := false;
    elsif tracker.flow = FlowWriteStash & tracker.step = Offer & tracker.target = c then
      switch line.snoopResponse
      case StashAccept:
        w := tracker.way;
        directory[w].valid[c] := true;
        directory[w].owned := true;
        SendRead(c, x, GrantExclusive, directory[w].data);
        tracker.step := WaitAck;
      case StashDecline:
        ClearTracker(x);
      else
        error "unexpected answer to SnpStash";
      end;
    else
      error "unexpected SRSP";
    end;
    if withData then
      line.writeValid := false;
      undefine line.writeData;
    end;
    line.snoopResponse := NoSnoopResponse;
  end;

  rule "slice takes writeback WDAT"
    line.writeValid & line.snoopResponse = NoSnoopResponse
  ==>
  var w: Way;
  begin
    if tracker.flow = FlowWriteBack & tracker.requester = c & tracker.writeWait then
      w := tracker.way;
      directory[w].data := line.writeData;
      directory[w].state := LlcDirty;
      directory[w].valid[c] := false;
      directory[w].owned := false;
      tracker.writeWait := false;
    else
      error "unexpected WDAT";
    end;
    line.writeValid := false;
    undefine line.writeData;
  end;

  end;
  end;
end;

ruleset x: Line do
  rule "slice takes I/O WDAT"
    io[x].writeValid
  ==>
  begin
    if trackers[x].flow = FlowWriteStash then
      assert trackers[x].writeWait "second I/O WDAT";
      trackers[x].writeWait := false;
    else
      error "unexpected I/O WDAT";
    end;
    io[x].writeValid := false;
  end;
end;

-- tracker completion

ruleset x: Line do
  alias tracker: trackers[x] do

  rule "tracker has all it waited for"
    tracker.flow != Idle & tracker.step = Collect
    & !tracker.memoryWait & !tracker.victimWait & !tracker.writeWait
    & forall c: Core do !tracker.snoopWait[c] end
  ==>
  var w: Way;
      c: Core;
  begin
    w := tracker.way;
    if tracker.fill then
      directory[w].data := tracker.memoryData;
      undefine tracker.memoryData;
    end;
    switch tracker.flow
    case FlowReadShared:
      c := tracker.requester;
      directory[w].valid[c] := true;
      SendRead(c, x, GrantShared, directory[w].data);
      tracker.step := WaitAck;
    case FlowReadUnique:
      c := tracker.requester;
      directory[w].valid[c] := true;
      directory[w].owned := true;
      SendRead(c, x, GrantExclusive, directory[w].data);
      tracker.step := WaitAck;
    case FlowCleanUnique:
      c := tracker.requester;
      directory[w].valid[c] := true;
      directory[w].owned := true;
      tracker.step := WaitAck;
      SendResponse(c, x, Comp);
    case FlowReadOnce:
      -- the I/O agent keeps no copy, so its data is checked as it leaves
      assert directory[w].data "ReadOnce returned stale data";
      assert io[x].pending = IoReadOnce "RDAT to the I/O agent without ReadOnce";
      io[x].pending := IoIdle;
      ClearTracker(x);
    case FlowWriteBack:
      ClearTracker(x);
    case FlowWriteStash:
      -- Every private copy is gone and the I/O data is in, so the write happens here.
      NewVersion(x);
      directory[w].data := true;
      directory[w].state := LlcDirty;
      for d: Core do directory[w].valid[d] := false; end;
      directory[w].owned := false;
      SendIoResponse(x, Comp);
      SendSnoop(tracker.target, x, SnpStash);
      tracker.step := Offer;
    case FlowCleanShared, FlowCleanInvalid:
      -- A Dirty line goes to memory, and the Comp waits for the B.
      c := tracker.requester;
      if directory[w].state = LlcDirty then
        tracker.writeData := directory[w].data;
        tracker.step := Writing;
      end;
      if tracker.flow = FlowCleanShared then
        directory[w].state := LlcClean;
      else
        assert forall d: Core do !directory[w].valid[d] end "CleanInvalid left a holder";
        undefine directory[w];
        directory[w].state := LlcInvalid;
      end;
      if tracker.step != Writing then
        CleanComp(c, x);
        ClearTracker(x);
      elsif !CleanCompAfterWrite then
        CleanComp(c, x);
      end;
    case FlowAtomic:
      assert directory[w].data "atomic operated on a stale line";
      NewVersion(x);
      directory[w].data := true;
      directory[w].state := LlcDirty;
      for d: Core do directory[w].valid[d] := false; end;
      directory[w].owned := false;
      SendAtomicResult(tracker.requester, x);
      ClearTracker(x);
    end;
    if !LockUntilCompAck & tracker.flow != Idle & tracker.step = WaitAck then
      ClearTracker(x);
    end;
  end;

  -- RegTimeout ends the offer while the SnpStash still waits for the core.
  -- The offer counts as declined and the line is released.
  rule "stash offer lapses"
    tracker.flow = FlowWriteStash & tracker.step = Offer
    & cores[tracker.target][x].snoop = SnpStash
  ==>
  begin
    lapses[x].owed := true;
    lapses[x].target := tracker.target;
    ClearTracker(x);
  end;

  end;
end;

-- start state

startstate
begin
  for c: Core do
    for x: Line do
      undefine cores[c][x];
      cores[c][x].state := Invalid;
      cores[c][x].pending := NoPending;
      cores[c][x].stashWait := false;
      cores[c][x].request := NoRequest;
      cores[c][x].readGrant := NoGrant;
      cores[c][x].snoop := NoSnoop;
      cores[c][x].snoopResponse := NoSnoopResponse;
      cores[c][x].writeValid := false;
    end;
  end;
  for x: Line do
    undefine io[x];
    io[x].pending := IoIdle;
    io[x].request := NoRequest;
    io[x].writeValid := false;
    memory[x] := true;
    ClearTracker(x);
    undefine evictions[x];
    evictions[x].busy := false;
    undefine writebacks[x];
    writebacks[x].busy := false;
    undefine lapses[x];
    lapses[x].owed := false;
  end;
  for w: Way do
    undefine directory[w];
    directory[w].state := LlcInvalid;
  end;
  draining := false;
end;

-- checks

function Quiescent(): boolean;
begin
  for x: Line do
    if trackers[x].flow != Idle | evictions[x].busy | writebacks[x].busy
       | io[x].pending != IoIdle | io[x].writeValid | lapses[x].owed then
      return false;
    end;
    for c: Core do
      alias line: cores[c][x] do
        if line.pending != NoPending | line.stashWait | line.readGrant != NoGrant
           | line.snoop != NoSnoop | line.snoopResponse != NoSnoopResponse
           | line.writeValid then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

function SingleOwner(x: Line): boolean;
var holders: 0..CoreCount;
    owners: 0..CoreCount;
begin
  holders := 0;
  owners := 0;
  for c: Core do
    switch cores[c][x].state
    case Invalid:
    case Shared:
      holders := holders + 1;
    else
      holders := holders + 1;
      owners := owners + 1;
    end;
  end;
  return owners = 0 | holders = 1;
end;

function PrivateDataLatest(x: Line): boolean;
begin
  for c: Core do
    alias line: cores[c][x] do
      if line.state != Invalid then
        if !line.data then return false; end;
      end;
      if line.readGrant != NoGrant then
        if !line.readData then return false; end;
      end;
    end;
  end;
  return true;
end;

-- A victim's private copies are covered by its eviction until they answer.
function Included(x: Line): boolean;
var present: boolean;
    w: Way;
begin
  present := Present(x);
  if present then w := WayOf(x); end;
  for c: Core do
    if cores[c][x].state != Invalid then
      if !(present & directory[w].valid[c])
         & !(evictions[x].busy & evictions[x].snoopWait[c]) then
        return false;
      end;
    end;
  end;
  return true;
end;

invariant "single owner"
  forall x: Line do SingleOwner(x) end;

invariant "private copies hold the latest data"
  forall x: Line do PrivateDataLatest(x) end;

invariant "inclusion"
  forall x: Line do Included(x) end;

invariant "an owner is the only valid core"
  forall w: Way do
    (directory[w].state != LlcInvalid & directory[w].owned)
    -> exists c: Core do
         directory[w].valid[c]
         & forall d: Core do d = c | !directory[w].valid[d] end
       end
  end;

function ExactAtRest(x: Line): boolean;
var w: Way;
    owners: 0..CoreCount;
begin
  owners := 0;
  for c: Core do
    if cores[c][x].state = Exclusive | cores[c][x].state = Modified then
      owners := owners + 1;
    end;
  end;
  if !Present(x) then
    return forall c: Core do !HoldsLine(c, x) end;
  end;
  w := WayOf(x);
  return (forall c: Core do directory[w].valid[c] = HoldsLine(c, x) end)
         & directory[w].owned = (owners > 0);
end;

function LatestAtRest(x: Line): boolean;
var w: Way;
begin
  if exists c: Core do cores[c][x].state = Modified end then return true; end;
  if !Present(x) then return memory[x]; end;
  w := WayOf(x);
  return directory[w].data & (directory[w].state = LlcDirty | memory[x]);
end;

-- Every quiescent state is seen here once the agents have stopped.
rule "agents resume"
  draining & Quiescent()
==>
begin
  for x: Line do
    assert ExactAtRest(x) "core-valid bits or owner not exact at quiescence";
    assert LatestAtRest(x) "latest data lost at quiescence";
  end;
  draining := false;
end;
