-- Bushbaby home directory pipeline

const
  CACHE_COUNT: 2;
  LINE_COUNT: 3;
  WAY_COUNT: 2;
  ENTRY_COUNT: 3;
  SLOT_COUNT: 2;
  QUEUE_DEPTH: 2;
  ACK_WAITS: 3;
  WRITE_DEPTH: 3;
  REQUEST_OPS: 2;
  EVICT_OPS: 1;
  -- Rules the specification had left open, each false in the copy that shows its case
  EARLY_ACK: true;
  EVICT_KEEPS_WAY: true;
  ROW_DROPS_DONE: true;

type
  Cache: scalarset(CACHE_COUNT);
  Line: scalarset(LINE_COUNT);
  Way: 0..WAY_COUNT-1;
  EntryId: 0..ENTRY_COUNT-1;
  SlotId: 0..SLOT_COUNT-1;
  QueueIndex: 0..QUEUE_DEPTH-1;
  QueueCount: 0..QUEUE_DEPTH;
  WriteIndex: 0..WRITE_DEPTH-1;
  WriteCount: 0..WRITE_DEPTH;
  AckCount: 0..ACK_WAITS;
  History: 0..1;

  Presence: array[Cache] of boolean;

  RequestKind: enum {ReadShared, ReadUnique};
  EvictKind: enum {EvictClean, WriteBackDirty};
  OwnerOp: enum {OwnerKeep, OwnerSet, OwnerClear};
  -- Directory input queues in priority order
  Source: enum {SrcDelta, SrcEvict, SrcLookup};
  Answer: enum {AnsOwnedData, AnsShared, AnsInvalidData, AnsInvalid};
  Junk: enum {JunkOld, JunkNew, JunkFree, JunkHit};
  Holding: enum {HoldNone, HoldShared, HoldOwner};
  SlotPhase: enum {SlotIdle, SlotLookup, SlotBusy, SlotPushed, SlotApplied};
  EvictPhase: enum {EvictFree, EvictQueued, EvictIssued};
  WritePhase: enum {WriteQueued, WriteData, WriteResponse};

  -- owner is defined only while owned and some presence bit is set, tag only while not free
  DirEntry: record
    tag: Line;
    presence: Presence;
    owned: boolean;
    owner: Cache;
  end;

  Delta: record
    remove: Presence;
    add: Presence;
    ownerOp: OwnerOp;
    owner: Cache;
  end;

  DirOp: record
    valid: boolean;
    source: Source;
    line: Line;
    slot: SlotId;
    cache: Cache;
    delta: Delta;
  end;

  Stage: record
    op: DirOp;
    raw: array[Way] of DirEntry;
    hit: array[Way] of boolean;
  end;

  Written: record
    valid: boolean;
    way: Way;
    data: DirEntry;
  end;

  LookupResponse: record
    valid: boolean;
    slot: SlotId;
    full: boolean;
    presence: Presence;
    owned: boolean;
    owner: Cache;
  end;

  SlotPulse: record
    valid: boolean;
    slot: SlotId;
  end;

  EvictResponse: record
    valid: boolean;
    cache: Cache;
    recorded: boolean;
  end;

  Header: record
    valid: boolean;
    cache: Cache;
    kind: RequestKind;
    line: Line;
  end;

  Entry: record
    valid: boolean;
    cache: Cache;
    kind: RequestKind;
    line: Line;
    depends: array[EntryId] of boolean;
    admitted: boolean;
    acked: boolean;
  end;

  AckFlit: record
    valid: boolean;
    line: Line;
  end;

  Slot: record
    phase: SlotPhase;
    entry: EntryId;
    cache: Cache;
    kind: RequestKind;
    line: Line;
    snooping: boolean;
    target: Cache;
    targetOwner: boolean;
    answered: boolean;
    answer: Answer;
    readWait: boolean;
    reading: boolean;
    writeWait: boolean;
    writing: boolean;
    delta: Delta;
    grant: Holding;
  end;

  EvictHeader: record
    valid: boolean;
    kind: EvictKind;
    line: Line;
  end;

  -- wasPresent and wasOwner are ghost copies of the reference before the entry took effect
  EvictEntry: record
    phase: EvictPhase;
    kind: EvictKind;
    line: Line;
    wasPresent: boolean;
    wasOwner: boolean;
  end;

  MemWrite: record
    phase: WritePhase;
    line: Line;
    fromSlot: boolean;
    slot: SlotId;
  end;

var
  -- snoop filter
  ways: array[Way] of DirEntry;
  d1: Stage;
  d2: Stage;
  recent: array[History] of Written;
  queue: array[Source] of array[QueueIndex] of DirOp;
  queueCount: array[Source] of QueueCount;
  queueReady: array[Source] of boolean;
  toDir: array[Source] of DirOp;
  lookupRsp: LookupResponse;
  deltaDone: SlotPulse;
  evictRsp: EvictResponse;

  -- request table
  reqIn: Header;
  entry: array[EntryId] of Entry;
  ackWait: array[Cache] of array[Line] of boolean;
  ackReady: boolean;
  ackIn: array[Cache] of AckFlit;

  -- engine
  slot: array[SlotId] of Slot;

  -- eviction path
  evictIn: array[Cache] of EvictHeader;
  evq: array[Cache] of EvictEntry;

  -- memory port
  readPending: array[SlotId] of boolean;
  readOut: array[SlotId] of boolean;
  readLast: array[SlotId] of boolean;
  writeQueue: array[WriteIndex] of MemWrite;
  writeCount: WriteCount;
  writeLast: boolean;
  writeB: boolean;

  -- caches
  holding: array[Cache] of array[Line] of Holding;
  ackOwed: array[Cache] of array[Line] of boolean;
  requestBudget: 0..REQUEST_OPS;
  evictBudget: 0..EVICT_OPS;

  -- ghost
  ref: array[Line] of DirEntry;
  lineBusy: array[Line] of boolean;

-- Entry queries

function NoPresence(x: DirEntry): boolean;
begin
  return forall c: Cache do !x.presence[c] end;
end;

function Free(x: DirEntry): boolean;
begin
  return !x.owned & NoPresence(x);
end;

function Holds(x: DirEntry; l: Line): boolean;
begin
  return !Free(x) & x.tag = l;
end;

function Owns(x: DirEntry; c: Cache): boolean;
begin
  if x.owned & !NoPresence(x) then
    return x.owner = c;
  end;
  return false;
end;

function SameEntry(x: DirEntry; y: DirEntry): boolean;
begin
  if Free(x) | Free(y) then
    return Free(x) & Free(y);
  end;
  if x.tag != y.tag | x.owned != y.owned then
    return false;
  end;
  if exists c: Cache do x.presence[c] != y.presence[c] end then
    return false;
  end;
  if x.owned & !NoPresence(x) then
    return x.owner = y.owner;
  end;
  return true;
end;

procedure Normalize(var x: DirEntry);
begin
  if Free(x) then
    undefine x.tag;
    undefine x.owner;
  elsif !x.owned | NoPresence(x) then
    undefine x.owner;
  end;
end;

procedure MakeFree(var x: DirEntry);
begin
  undefine x;
  x.owned := false;
  for c: Cache do
    x.presence[c] := false;
  end;
end;

-- presence = (presence & ~remove) | add, the owner cleared when its bit is removed
procedure ApplyDelta(var x: DirEntry; d: Delta);
var ownerGone: boolean;
begin
  ownerGone := false;
  if x.owned & !NoPresence(x) then
    ownerGone := d.remove[x.owner];
  elsif x.owned then
    -- A reserved way carries no owner, so a delta that keeps the owner records none
    x.owned := false;
  end;
  for c: Cache do
    x.presence[c] := (x.presence[c] & !d.remove[c]) | d.add[c];
  end;
  switch d.ownerOp
  case OwnerSet:
    x.owned := true;
    x.owner := d.owner;
  case OwnerClear:
    x.owned := false;
  else
    if ownerGone then
      x.owned := false;
    end;
  end;
  if NoPresence(x) then
    x.owned := false;
  end;
  Normalize(x);
end;

procedure ApplyEvict(var x: DirEntry; c: Cache);
begin
  if x.presence[c] & Owns(x, c) then
    x.owned := false;
  end;
  x.presence[c] := false;
  Normalize(x);
end;

-- Flop queries

function EvictPending(l: Line): boolean;
begin
  return exists c: Cache do evq[c].phase != EvictFree & evq[c].line = l end;
end;

function AckLocked(l: Line): boolean;
begin
  return exists c: Cache do ackWait[c][l] end;
end;

function SlotFree(): boolean;
begin
  return exists s: SlotId do slot[s].phase = SlotIdle end;
end;

function SlotHolds(l: Line): boolean;
begin
  return exists s: SlotId do slot[s].phase != SlotIdle & slot[s].line = l end;
end;

-- Lines whose lookup has answered and whose delta has not yet been sent
function AwaitsDelta(l: Line): boolean;
begin
  if lookupRsp.valid & !lookupRsp.full then
    if slot[lookupRsp.slot].line = l then
      return true;
    end;
  end;
  return exists s: SlotId do slot[s].phase = SlotBusy & slot[s].line = l end;
end;

function OpOf(op: DirOp; l: Line): boolean;
begin
  return op.valid & op.line = l;
end;

function DirBusy(l: Line): boolean;
begin
  return OpOf(d1.op, l) | OpOf(d2.op, l)
         | (exists k: Source do
              OpOf(toDir[k], l)
              | exists i: QueueIndex do i < queueCount[k] & OpOf(queue[k][i], l) end
            end);
end;

function WriteHazard(l: Line): boolean;
begin
  return exists i: WriteIndex do i < writeCount & writeQueue[i].line = l end;
end;

function HeaderEntry(): EntryId;
begin
  for e: EntryId do
    if !entry[e].valid then
      return e;
    end;
  end;
  error "request table full";
end;

function HeaderDepends(x: EntryId): boolean;
begin
  return entry[x].valid & entry[x].line = reqIn.line;
end;

-- Candidates of this cycle, with an arriving header bypassed into its entry
function Candidate(e: EntryId): boolean;
var l: Line;
begin
  if !(queueReady[SrcLookup] & SlotFree()) then
    return false;
  end;
  if reqIn.valid & !entry[e].valid & HeaderEntry() = e then
    if exists x: EntryId do HeaderDepends(x) end then
      return false;
    end;
    l := reqIn.line;
  elsif entry[e].valid & !entry[e].admitted then
    if exists x: EntryId do entry[e].depends[x] end then
      return false;
    end;
    l := entry[e].line;
  else
    return false;
  end;
  return !AckLocked(l) & !EvictPending(l);
end;

function PickAllowed(pick: EntryId): boolean;
begin
  return Candidate(pick) | !exists e: EntryId do Candidate(e) end;
end;

function EvictPickAllowed(pick: Cache): boolean;
begin
  return (evq[pick].phase = EvictQueued & queueReady[SrcEvict])
         | !exists c: Cache do evq[c].phase = EvictQueued & queueReady[SrcEvict] end;
end;

function DirInput(): boolean;
begin
  return exists k: Source do toDir[k].valid | queueCount[k] > 0 end;
end;

-- Clearing

procedure ClearOp(var op: DirOp);
begin
  undefine op;
  op.valid := false;
end;

procedure ClearStage(var stage: Stage);
begin
  undefine stage;
  stage.op.valid := false;
end;

procedure ClearSlot(s: SlotId);
begin
  undefine slot[s];
  slot[s].phase := SlotIdle;
end;

procedure ClearEntry(e: EntryId);
begin
  undefine entry[e];
  entry[e].valid := false;
end;

procedure ClearEvict(c: Cache);
begin
  undefine evq[c];
  evq[c].phase := EvictFree;
end;

procedure NoDelta(var d: Delta);
begin
  undefine d;
  for c: Cache do
    d.remove[c] := false;
    d.add[c] := false;
  end;
  d.ownerOp := OwnerKeep;
end;

-- Directory state of a line as the arrays hold it
function LineEntry(l: Line): DirEntry;
var x: DirEntry;
begin
  for w: Way do
    if Holds(ways[w], l) then
      return ways[w];
    end;
  end;
  MakeFree(x);
  return x;
end;

function MatchesReference(l: Line): boolean;
var x: DirEntry;
begin
  x := LineEntry(l);
  return SameEntry(x, ref[l]);
end;

function Absent(l: Line): boolean;
begin
  return forall w: Way do !Holds(ways[w], l) end;
end;

-- The entry a lookup reads must be the reference, except for the bits of caches whose
-- eviction of the line is queued and may not have been applied yet
procedure CheckLookup(op: DirOp; seen: DirEntry);
var expect: DirEntry;
begin
  expect := ref[op.line];
  for c: Cache do
    if !(evq[c].phase != EvictFree & evq[c].line = op.line) then
      assert seen.presence[c] = expect.presence[c] "lookup reads a holder other than the reference";
      assert Owns(seen, c) = Owns(expect, c) "lookup reads an owner other than the reference";
    end;
  end;
  for s: SlotId do
    assert s = op.slot | slot[s].phase = SlotIdle | slot[s].line != op.line
      "lookup of a line that another slot holds";
  end;
end;

-- One clock cycle

procedure Cycle(pick: EntryId; evictPick: Cache; junk: Junk);
var
  -- sampled flops
  admit: boolean;
  header: EntryId;
  row: array[EntryId] of boolean;
  wasValid: array[EntryId] of boolean;
  idle: array[SlotId] of boolean;
  pending: array[Line] of boolean;
  hazard: array[Line] of boolean;
  evictFree: array[Cache] of boolean;

  -- snoop filter
  op: DirOp;
  x: DirEntry;
  merged: array[Way] of DirEntry;
  hit: array[Way] of boolean;
  found: boolean;
  way: Way;
  spare: boolean;
  spareWay: Way;
  recorded: boolean;
  wrote: boolean;
  wroteWay: Way;
  wroteData: DirEntry;
  chosen: boolean;
  from: Source;
  fromQueue: boolean;
  n: QueueCount;
  nextD1: Stage;
  nextLookup: LookupResponse;
  nextDone: SlotPulse;
  nextEvict: EvictResponse;
  nextDir: array[Source] of DirOp;

  -- engine
  s: SlotId;
  r: Cache;
  l: Line;
  others: boolean;
  pushed: boolean;
  engineWrite: boolean;
  engineSlot: SlotId;
  engineLine: Line;
  pulse: array[SlotId] of boolean;
  done: array[SlotId] of boolean;
  retry: array[SlotId] of boolean;
  writeDoneSlot: SlotPulse;

  -- eviction path
  evictWrite: boolean;
  evictLine: Line;
  freed: array[Cache] of boolean;

  -- memory port
  issued: boolean;
  inData: boolean;
  count: 0..WRITE_DEPTH+2;

  -- request table
  e: EntryId;
  waits: AckCount;
begin
  -- Sample the flops that this cycle's decisions use
  admit := Candidate(pick);
  if reqIn.valid then
    header := HeaderEntry();
  end;
  for y: EntryId do
    wasValid[y] := entry[y].valid;
    row[y] := reqIn.valid & HeaderDepends(y);
  end;
  for t: SlotId do
    idle[t] := slot[t].phase = SlotIdle;
    pulse[t] := false;
    done[t] := false;
    retry[t] := false;
  end;
  for y: Line do
    pending[y] := EvictPending(y);
    hazard[y] := WriteHazard(y);
  end;
  for c: Cache do
    evictFree[c] := evq[c].phase = EvictFree;
    freed[c] := false;
  end;
  undefine nextLookup;
  nextLookup.valid := false;
  undefine nextDone;
  nextDone.valid := false;
  undefine nextEvict;
  nextEvict.valid := false;
  for k: Source do
    ClearOp(nextDir[k]);
  end;

  -- D2: forward the last two writes, decide and write
  wrote := false;
  if d2.op.valid then
    op := d2.op;
    merged := d2.raw;
    hit := d2.hit;
    if recent[1].valid then
      merged[recent[1].way] := recent[1].data;
      hit[recent[1].way] := Holds(recent[1].data, op.line);
    end;
    if recent[0].valid then
      merged[recent[0].way] := recent[0].data;
      hit[recent[0].way] := Holds(recent[0].data, op.line);
    end;
    found := false;
    spare := false;
    for y: Way do
      assert SameEntry(merged[y], ways[y]) "D2 reads a stale entry";
      assert hit[y] = Holds(merged[y], op.line) "D2 hit vector disagrees with its entries";
      if hit[y] then
        assert !found "two ways hold one line";
        found := true;
        way := y;
      end;
      if !spare & Free(merged[y]) then
        spare := true;
        spareWay := y;
      end;
    end;

    switch op.source
    case SrcLookup:
      nextLookup.valid := true;
      nextLookup.slot := op.slot;
      nextLookup.full := false;
      nextLookup.owned := false;
      for c: Cache do
        nextLookup.presence[c] := false;
      end;
      if found then
        CheckLookup(op, merged[way]);
        nextLookup.presence := merged[way].presence;
        if merged[way].owned & !NoPresence(merged[way]) then
          nextLookup.owned := true;
          nextLookup.owner := merged[way].owner;
        end;
      else
        MakeFree(x);
        CheckLookup(op, x);
        if spare then
          x.tag := op.line;
          x.owned := true;
          wrote := true;
          wroteWay := spareWay;
          wroteData := x;
        else
          nextLookup.full := true;
        end;
      end;

    case SrcDelta:
      nextDone.valid := true;
      nextDone.slot := op.slot;
      assert found | !exists c: Cache do op.delta.add[c] end
        "completion delta finds no way for its line";
      if found then
        x := merged[way];
        ApplyDelta(x, op.delta);
        wrote := true;
        wroteWay := way;
        wroteData := x;
      end;

    case SrcEvict:
      recorded := false;
      if found then
        x := merged[way];
        recorded := x.presence[op.cache];
        ApplyEvict(x, op.cache);
        -- Keep the way reserved for a slot of the line, whose delta would find no way otherwise
        if EVICT_KEEPS_WAY & Free(x) & AwaitsDelta(op.line) then
          cover true "eviction leaves the way reserved for a slot";
          x.tag := op.line;
          x.owned := true;
        end;
        wrote := true;
        wroteWay := way;
        wroteData := x;
      end;
      assert recorded = evq[op.cache].wasPresent "eviction records a holder other than the reference";
      nextEvict.valid := true;
      nextEvict.cache := op.cache;
      nextEvict.recorded := recorded;
    end;
  end;

  -- D0: pick the op, deltas first, and read the macros
  chosen := false;
  for k: Source do
    if !chosen then
      if queueCount[k] > 0 then
        chosen := true;
        from := k;
        fromQueue := true;
        op := queue[k][0];
      elsif toDir[k].valid then
        chosen := true;
        from := k;
        fromQueue := false;
        op := toDir[k];
      end;
    end;
  end;
  ClearStage(nextD1);
  if chosen then
    nextD1.op := op;
    for y: Way do
      -- A read of the way that D2 writes at the same edge returns an undefined value
      if wrote & wroteWay = y then
        switch junk
        case JunkOld:
          nextD1.raw[y] := ways[y];
        case JunkNew:
          nextD1.raw[y] := wroteData;
        case JunkFree:
          MakeFree(nextD1.raw[y]);
        case JunkHit:
          cover true "read collides with a write";
          nextD1.raw[y].tag := op.line;
          for c: Cache do
            nextD1.raw[y].presence[c] := true;
          end;
          nextD1.raw[y].owned := true;
          nextD1.raw[y].owner := op.cache;
        end;
      else
        nextD1.raw[y] := ways[y];
      end;
      nextD1.hit[y] := Holds(nextD1.raw[y], op.line);
    end;
  end;

  -- Move the input flops into their queues
  for k: Source do
    n := queueCount[k];
    if chosen & from = k & fromQueue then
      for i: QueueIndex do
        if i + 1 < n then
          queue[k][i] := queue[k][i + 1];
        end;
      end;
      n := n - 1;
      ClearOp(queue[k][n]);
    end;
    if toDir[k].valid & !(chosen & from = k & !fromQueue) then
      assert n < QUEUE_DEPTH "directory input queue overflows";
      queue[k][n] := toDir[k];
      n := n + 1;
    end;
    queueCount[k] := n;
  end;

  -- Engine: take the lookup response
  if lookupRsp.valid then
    s := lookupRsp.slot;
    assert slot[s].phase = SlotLookup "lookup response for a slot that waits for none";
    if lookupRsp.full then
      retry[s] := true;
    else
      r := slot[s].cache;
      others := exists c: Cache do c != r & lookupRsp.presence[c] end;
      slot[s].phase := SlotBusy;
      NoDelta(slot[s].delta);
      slot[s].delta.add[r] := true;
      if slot[s].kind = ReadShared & lookupRsp.owned & lookupRsp.owner != r then
        slot[s].snooping := true;
        slot[s].target := lookupRsp.owner;
        slot[s].targetOwner := true;
      elsif slot[s].kind = ReadShared then
        pulse[s] := true;
        slot[s].reading := true;
        if others then
          slot[s].grant := HoldShared;
        else
          slot[s].delta.ownerOp := OwnerSet;
          slot[s].delta.owner := r;
          slot[s].grant := HoldOwner;
        end;
      else
        slot[s].delta.ownerOp := OwnerSet;
        slot[s].delta.owner := r;
        slot[s].grant := HoldOwner;
        slot[s].targetOwner := false;
        for c: Cache do
          if c != r & lookupRsp.presence[c] then
            slot[s].snooping := true;
            slot[s].target := c;
            slot[s].delta.remove[c] := true;
            slot[s].targetOwner := lookupRsp.owned & lookupRsp.owner = c;
          end;
        end;
        if !slot[s].targetOwner then
          pulse[s] := true;
          slot[s].reading := true;
        end;
      end;
    end;
  end;

  -- Engine: delta applied
  if deltaDone.valid then
    assert slot[deltaDone.slot].phase = SlotPushed "delta done for a slot with no delta";
    slot[deltaDone.slot].phase := SlotApplied;
  end;

  -- Engine: snoop answers and read data
  for t: SlotId do
    if slot[t].phase = SlotBusy & slot[t].snooping & slot[t].answered then
      slot[t].snooping := false;
      if slot[t].kind = ReadShared then
        switch slot[t].answer
        case AnsOwnedData:
          slot[t].grant := HoldShared;
        case AnsShared:
          slot[t].delta.ownerOp := OwnerClear;
          slot[t].readWait := true;
          slot[t].grant := HoldShared;
        case AnsInvalid:
          slot[t].delta.remove[slot[t].target] := true;
          slot[t].delta.ownerOp := OwnerSet;
          slot[t].delta.owner := slot[t].cache;
          slot[t].readWait := true;
          slot[t].grant := HoldOwner;
        case AnsInvalidData:
          slot[t].delta.remove[slot[t].target] := true;
          slot[t].delta.ownerOp := OwnerSet;
          slot[t].delta.owner := slot[t].cache;
          slot[t].writeWait := true;
          slot[t].grant := HoldOwner;
        end;
      elsif slot[t].targetOwner & slot[t].answer = AnsInvalid then
        slot[t].readWait := true;
      end;
      slot[t].answered := false;
      undefine slot[t].answer;
    end;
    if readLast[t] then
      readLast[t] := false;
      readOut[t] := false;
      slot[t].reading := false;
    end;
    if slot[t].phase = SlotBusy & slot[t].readWait & !pending[slot[t].line] then
      slot[t].readWait := false;
      slot[t].reading := true;
      pulse[t] := true;
    end;
  end;

  -- Engine: one delta and one memory write per cycle, none while an eviction of the line is queued
  pushed := false;
  engineWrite := false;
  for t: SlotId do
    if slot[t].phase != SlotIdle then
      l := slot[t].line;
    end;
    if !pushed & slot[t].phase = SlotBusy & !slot[t].snooping & !slot[t].readWait
       & !slot[t].reading & queueReady[SrcDelta] & !pending[l] then
      pushed := true;
      nextDir[SrcDelta].valid := true;
      nextDir[SrcDelta].source := SrcDelta;
      nextDir[SrcDelta].line := l;
      nextDir[SrcDelta].slot := t;
      nextDir[SrcDelta].cache := slot[t].cache;
      nextDir[SrcDelta].delta := slot[t].delta;
      slot[t].phase := SlotPushed;
      x := ref[l];
      ApplyDelta(x, slot[t].delta);
      if !Free(x) then
        x.tag := l;
      end;
      ref[l] := x;
      -- The Fill leaves after the push
      holding[slot[t].cache][l] := slot[t].grant;
      ackOwed[slot[t].cache][l] := true;
    end;
    if !engineWrite & slot[t].phase != SlotIdle & slot[t].writeWait & !pending[l] then
      engineWrite := true;
      engineSlot := t;
      engineLine := l;
      slot[t].writeWait := false;
      slot[t].writing := true;
    end;
  end;

  -- Engine: end the slots that are complete
  for t: SlotId do
    if slot[t].phase = SlotApplied & !slot[t].writeWait & !slot[t].writing & ackReady then
      done[t] := true;
    end;
  end;

  -- Eviction path: response, drain, queue entry
  evictWrite := false;
  if evictRsp.valid then
    assert evq[evictRsp.cache].phase = EvictIssued "eviction response for no issued entry";
    if evq[evictRsp.cache].kind = WriteBackDirty & evictRsp.recorded then
      evictWrite := true;
      evictLine := evq[evictRsp.cache].line;
    end;
    freed[evictRsp.cache] := true;
  end;
  if evq[evictPick].phase = EvictQueued & queueReady[SrcEvict] then
    evq[evictPick].phase := EvictIssued;
    nextDir[SrcEvict].valid := true;
    nextDir[SrcEvict].source := SrcEvict;
    nextDir[SrcEvict].line := evq[evictPick].line;
    nextDir[SrcEvict].cache := evictPick;
  end;
  for c: Cache do
    if evictIn[c].valid & evictFree[c] then
      l := evictIn[c].line;
      evq[c].phase := EvictQueued;
      evq[c].kind := evictIn[c].kind;
      evq[c].line := l;
      evq[c].wasPresent := ref[l].presence[c];
      evq[c].wasOwner := Owns(ref[l], c);
      ApplyEvict(ref[l], c);
      undefine evictIn[c];
      evictIn[c].valid := false;
    end;
    if freed[c] then
      ClearEvict(c);
    end;
  end;

  -- Memory port: B, last W beat, next burst on W
  undefine writeDoneSlot;
  writeDoneSlot.valid := false;
  if writeB then
    writeB := false;
    assert writeQueue[0].phase = WriteResponse "B for a write with no W";
    for i: WriteIndex do
      if i + 1 < writeCount then
        writeQueue[i] := writeQueue[i + 1];
      end;
    end;
    writeCount := writeCount - 1;
    undefine writeQueue[writeCount];
  end;
  inData := false;
  for i: WriteIndex do
    if i < writeCount & writeQueue[i].phase = WriteData then
      if writeLast then
        writeLast := false;
        writeQueue[i].phase := WriteResponse;
        if writeQueue[i].fromSlot then
          writeDoneSlot.valid := true;
          writeDoneSlot.slot := writeQueue[i].slot;
        end;
      else
        inData := true;
      end;
    end;
  end;
  for i: WriteIndex do
    if !inData & i < writeCount & writeQueue[i].phase = WriteQueued then
      inData := true;
      writeQueue[i].phase := WriteData;
    end;
  end;

  -- Memory port: one read to AR, a read pulsed in this cycle included
  issued := false;
  for t: SlotId do
    if pulse[t] then
      assert !readPending[t] & !readOut[t] "second read of a slot";
      readPending[t] := true;
    end;
    if readPending[t] then
      l := slot[t].line;
    end;
    if !issued & readPending[t] & !hazard[l] & !pending[l] then
      issued := true;
      readPending[t] := false;
      readOut[t] := true;
      assert !WriteHazard(l) & !(evictWrite & evictLine = l) & !(engineWrite & engineLine = l)
        "read issued while a write of the line is queued or unanswered";
      assert !pending[l] "read issued while an eviction of the line is queued";
      assert !exists u: SlotId do slot[u].phase != SlotIdle & slot[u].line = l & slot[u].writeWait end
        "read issued while a decided write of the line waits";
    end;
  end;

  -- Memory port: take the pushed writes, the eviction path first
  count := writeCount;
  if evictWrite then
    assert count < WRITE_DEPTH "write queue overflows";
    writeQueue[count].phase := WriteQueued;
    writeQueue[count].line := evictLine;
    writeQueue[count].fromSlot := false;
    count := count + 1;
  end;
  if engineWrite then
    assert count < WRITE_DEPTH "write queue overflows";
    writeQueue[count].phase := WriteQueued;
    writeQueue[count].line := engineLine;
    writeQueue[count].fromSlot := true;
    writeQueue[count].slot := engineSlot;
    count := count + 1;
  end;
  writeCount := count;

  -- Request table: ACKs
  for c: Cache do
    if ackIn[c].valid then
      l := ackIn[c].line;
      if ackWait[c][l] then
        ackWait[c][l] := false;
        lineBusy[l] := false;
      elsif EARLY_ACK & exists y: EntryId do
              entry[y].valid & entry[y].admitted & entry[y].cache = c & entry[y].line = l
            end then
        -- The ACK can overtake the end of its slot, which waits for the memory write
        cover true "ACK before the end of its slot";
        for y: EntryId do
          if entry[y].valid & entry[y].admitted & entry[y].cache = c & entry[y].line = l then
            entry[y].acked := true;
          end;
        end;
      else
        error "ACK matching nothing";
      end;
      undefine ackIn[c];
      ackIn[c].valid := false;
    end;
  end;

  -- Request table: enter the arriving header
  if reqIn.valid then
    entry[header].valid := true;
    entry[header].cache := reqIn.cache;
    entry[header].kind := reqIn.kind;
    entry[header].line := reqIn.line;
    entry[header].admitted := false;
    entry[header].acked := false;
    for y: EntryId do
      entry[header].depends[y] := row[y];
      if ROW_DROPS_DONE & row[y] then
        for t: SlotId do
          if done[t] & slot[t].entry = y then
            entry[header].depends[y] := false;
          end;
        end;
      end;
    end;
    undefine reqIn;
    reqIn.valid := false;
  end;

  -- Request table: admit one candidate into the lowest free slot
  if admit then
    l := entry[pick].line;
    assert !lineBusy[l] "same-line admission overlaps another";
    lineBusy[l] := true;
    entry[pick].admitted := true;
    s := 0;
    for t: SlotId do
      if idle[t] & !idle[s] then
        s := t;
      end;
    end;
    assert idle[s] "admission with no free slot";
    slot[s].phase := SlotLookup;
    slot[s].entry := pick;
    slot[s].cache := entry[pick].cache;
    slot[s].kind := entry[pick].kind;
    slot[s].line := l;
    slot[s].snooping := false;
    slot[s].answered := false;
    slot[s].readWait := false;
    slot[s].reading := false;
    slot[s].writeWait := false;
    slot[s].writing := false;
    nextDir[SrcLookup].valid := true;
    nextDir[SrcLookup].source := SrcLookup;
    nextDir[SrcLookup].line := l;
    nextDir[SrcLookup].slot := s;
    nextDir[SrcLookup].cache := entry[pick].cache;
  end;

  -- Request table: slot ends and retries
  for t: SlotId do
    if writeDoneSlot.valid & writeDoneSlot.slot = t then
      slot[t].writing := false;
    end;
    if done[t] then
      e := slot[t].entry;
      l := slot[t].line;
      if entry[e].acked then
        lineBusy[l] := false;
      else
        assert !ackWait[entry[e].cache][l] "second ACK wait for one line";
        ackWait[entry[e].cache][l] := true;
      end;
      ClearEntry(e);
      for y: EntryId do
        if wasValid[y] & y != e then
          entry[y].depends[e] := false;
        end;
      end;
      ClearSlot(t);
    end;
    if retry[t] then
      e := slot[t].entry;
      entry[e].admitted := false;
      lineBusy[slot[t].line] := false;
      ClearSlot(t);
    end;
  end;
  waits := 0;
  for c: Cache do
    for y: Line do
      if ackWait[c][y] then
        waits := waits + 1;
      end;
    end;
  end;
  ackReady := ACK_WAITS - waits >= SLOT_COUNT;

  -- Clock the directory
  if wrote then
    ways[wroteWay] := wroteData;
    recent[1] := recent[0];
    recent[0].valid := true;
    recent[0].way := wroteWay;
    recent[0].data := wroteData;
  end;
  d2 := d1;
  d1 := nextD1;
  for k: Source do
    queueReady[k] := QUEUE_DEPTH - queueCount[k] >= 2;
  end;
  toDir := nextDir;
  lookupRsp := nextLookup;
  deltaDone := nextDone;
  evictRsp := nextEvict;
end;

ruleset pick: EntryId; evictPick: Cache; junk: Junk do
  rule "cycle"
    PickAllowed(pick) & EvictPickAllowed(evictPick) & (junk = JunkOld | (d2.op.valid & DirInput()))
  ==>
  begin
    Cycle(pick, evictPick, junk);
  end;
end;

-- Caches

ruleset c: Cache; l: Line; kind: RequestKind do
  rule "cache request"
    requestBudget > 0 & !reqIn.valid & holding[c][l] = HoldNone & !ackOwed[c][l]
    & !(evictIn[c].valid & evictIn[c].line = l)
    & !exists e: EntryId do entry[e].valid & entry[e].cache = c & entry[e].line = l end
  ==>
  begin
    requestBudget := requestBudget - 1;
    reqIn.valid := true;
    reqIn.cache := c;
    reqIn.kind := kind;
    reqIn.line := l;
  end;
end;

ruleset c: Cache; l: Line; kind: EvictKind do
  rule "cache eviction"
    evictBudget > 0 & !evictIn[c].valid & holding[c][l] != HoldNone
    & (kind = EvictClean | holding[c][l] = HoldOwner)
  ==>
  begin
    evictBudget := evictBudget - 1;
    evictIn[c].valid := true;
    evictIn[c].kind := kind;
    evictIn[c].line := l;
    holding[c][l] := HoldNone;
  end;
end;

ruleset c: Cache; l: Line do
  rule "cache ACK"
    ackOwed[c][l] & !ackIn[c].valid
  ==>
  begin
    ackOwed[c][l] := false;
    ackIn[c].valid := true;
    ackIn[c].line := l;
  end;
end;

-- A cache that no longer holds the line answers from its victim buffer or with Invalid. A
-- dirty victim is live until its EvictAck, which leaves when the eviction is queued.
function AnswerAllowed(s: SlotId; answer: Answer): boolean;
var hold: Holding;
begin
  hold := holding[slot[s].target][slot[s].line];
  if evictIn[slot[s].target].valid & evictIn[slot[s].target].line = slot[s].line
     & evictIn[slot[s].target].kind = WriteBackDirty then
    return answer = AnsInvalidData;
  end;
  if slot[s].kind = ReadShared then
    return hold = HoldOwner | answer = AnsInvalid | answer = AnsInvalidData;
  end;
  return answer = AnsInvalid | (answer = AnsInvalidData & slot[s].targetOwner);
end;

ruleset s: SlotId; answer: Answer do
  rule "snoop answer"
    slot[s].phase = SlotBusy & slot[s].snooping & !slot[s].answered & AnswerAllowed(s, answer)
  ==>
  var c: Cache;
  begin
    c := slot[s].target;
    slot[s].answered := true;
    slot[s].answer := answer;
    if answer = AnsInvalid | answer = AnsInvalidData then
      holding[c][slot[s].line] := HoldNone;
    elsif answer = AnsShared then
      holding[c][slot[s].line] := HoldShared;
    end;
  end;
end;

-- Memory

ruleset s: SlotId do
  rule "memory read data"
    readOut[s] & !readLast[s]
  ==>
  begin
    readLast[s] := true;
  end;
end;

rule "memory last W beat"
  !writeLast & exists i: WriteIndex do i < writeCount & writeQueue[i].phase = WriteData end
==>
begin
  writeLast := true;
end;

rule "memory B"
  !writeB & writeCount > 0 & writeQueue[0].phase = WriteResponse
==>
begin
  writeB := true;
end;

-- Reset, with the clear walk done

startstate "reset"
begin
  for w: Way do
    MakeFree(ways[w]);
  end;
  ClearStage(d1);
  ClearStage(d2);
  for h: History do
    undefine recent[h];
    recent[h].valid := false;
  end;
  for k: Source do
    for i: QueueIndex do
      ClearOp(queue[k][i]);
    end;
    queueCount[k] := 0;
    queueReady[k] := true;
    ClearOp(toDir[k]);
  end;
  undefine lookupRsp;
  lookupRsp.valid := false;
  undefine deltaDone;
  deltaDone.valid := false;
  undefine evictRsp;
  evictRsp.valid := false;
  undefine reqIn;
  reqIn.valid := false;
  for e: EntryId do
    ClearEntry(e);
  end;
  ackReady := true;
  for c: Cache do
    undefine ackIn[c];
    ackIn[c].valid := false;
    undefine evictIn[c];
    evictIn[c].valid := false;
    ClearEvict(c);
    for l: Line do
      ackWait[c][l] := false;
      holding[c][l] := HoldNone;
      ackOwed[c][l] := false;
    end;
  end;
  for s: SlotId do
    ClearSlot(s);
    readPending[s] := false;
    readOut[s] := false;
    readLast[s] := false;
  end;
  undefine writeQueue;
  writeCount := 0;
  writeLast := false;
  writeB := false;
  requestBudget := REQUEST_OPS;
  evictBudget := EVICT_OPS;
  for l: Line do
    MakeFree(ref[l]);
    lineBusy[l] := false;
  end;
end;

-- Directory

invariant "a line with nothing in flight holds the reference entry"
  forall l: Line do
    SlotHolds(l) | EvictPending(l) | DirBusy(l) | MatchesReference(l)
  end;

invariant "one way per line"
  forall x: Way do
    forall y: Way do
      x >= y | Free(ways[x]) | Free(ways[y]) | ways[x].tag != ways[y].tag
    end
  end;

invariant "a reserved way belongs to a slot"
  forall x: Way do
    !(ways[x].owned & NoPresence(ways[x])) | SlotHolds(ways[x].tag)
  end;

-- Two requests never fill the set, and rumur counts a cover that is never hit as an error
cover "lookup finds the set full"
  REQUEST_OPS < 3 | (lookupRsp.valid & lookupRsp.full);

-- Progress

function Quiet(): boolean;
begin
  return !reqIn.valid
         & (forall e: EntryId do !entry[e].valid end)
         & (forall s: SlotId do slot[s].phase = SlotIdle end)
         & (forall c: Cache do !evictIn[c].valid & evq[c].phase = EvictFree end)
         & writeCount = 0;
end;

-- Without back-invalidation a request for a line that the full set does not hold retries
-- until a cache gives up a line
function Blocked(): boolean;
begin
  return !reqIn.valid
         & (forall s: SlotId do slot[s].phase = SlotIdle end)
         & (forall c: Cache do !evictIn[c].valid & evq[c].phase = EvictFree end)
         & writeCount = 0 & evictBudget = 0
         & (forall w: Way do !NoPresence(ways[w]) end)
         & (forall e: EntryId do !entry[e].valid | Absent(entry[e].line) end);
end;

liveness "every request and eviction completes"
  Quiet() | Blocked();
