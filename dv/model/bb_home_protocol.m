-- Bushbaby home node message protocol

const
  CACHE_COUNT: 2;
  ADDRESS_COUNT: 2;
  STORE_ADDRESSES: 1;
  VALUE_COUNT: 2;
  CACHE_WAYS: 1;
  EVICT_DEPTH: 1;
  WRITE_DEPTH: 1;
  IO_REQUESTS: 0;
  RESETS: 0;
  DETACHES: 0;
  IDLE_EVICTS: true;
  SCRUB_WAITS: true;

type
  Cache: scalarset(CACHE_COUNT);
  Address: 0..ADDRESS_COUNT - 1;
  Value: scalarset(VALUE_COUNT);
  EvictIndex: 0..EVICT_DEPTH - 1;
  WriteIndex: 0..WRITE_DEPTH - 1;

  LineState: enum {I, S, E, O, M};

  RequestKind: enum {NoRequest, ReadShared, ReadUnique, Upgrade};
  EvictKind: enum {NoEviction, WriteBackDirty, EvictClean};
  PowerKind: enum {NoPower, Detach, Attach};
  SnoopKind: enum {NoSnoop, SnpShared, SnpInvalid};
  ResponseKind: enum {NoResponse, RspOwnedData, RspShared, RspInvalidData, RspInvalid, RspKilled};
  DataKind: enum {NoData, Fill, UpgradeGrant};
  PowerAckKind: enum {NoPowerAck, DetachAck, AttachAck};
  IoKind: enum {NoIo, ReadOnce, WriteUnique};

  MshrState: enum {MshrIdle, MshrReadShared, MshrReadUnique, MshrUpgrade, MshrFilled, MshrInstalled};
  VictimState: enum {VictimFree, VictimClean, VictimDirty};
  CachePower: enum {CacheAttached, CacheDetaching, CacheDetached, CacheReset, CacheAttaching};
  PortState: enum {PortAttached, PortDetached, PortReset};

  TransactionKind: enum {TxReadShared, TxReadUnique, TxUpgrade, TxReadOnce, TxWriteUnique,
                         TxBackInvalidate};
  TransactionPhase: enum {TxIdle, TxWaitWay, TxSnoop, TxMemory, TxAnswer, TxHold};
  SnoopStep: enum {StepNone, StepQueued, StepSent, StepDone};

  Line: record
    state: LineState;
    data: Value;
  end;

  Mshr: record
    state: MshrState;
    address: Address;
    store: boolean;
    -- Upgrade line invalidated by a snoop
    lost: boolean;
    grant: LineState;
    data: Value;
  end;

  Victim: record
    state: VictimState;
    address: Address;
    data: Value;
    -- ghost, entry holds the only dirty copy
    live: boolean;
  end;

  Request: record
    kind: RequestKind;
    address: Address;
  end;

  Eviction: record
    kind: EvictKind;
    address: Address;
    data: Value;
  end;

  Snoop: record
    kind: SnoopKind;
    address: Address;
  end;

  Response: record
    kind: ResponseKind;
    address: Address;
    data: Value;
  end;

  DataMessage: record
    kind: DataKind;
    address: Address;
    grant: LineState;
    data: Value;
  end;

  IoRequest: record
    kind: IoKind;
    address: Address;
    full: boolean;
    data: Value;
  end;

  -- one set with one way, owner is M, O or E and undefined when none
  Directory: record
    valid: boolean;
    line: Address;
    owner: Cache;
    -- owner's presence bit cleared by a scrub, the entry is marked lost
    ownerGone: boolean;
    sharer: array[Cache] of boolean;
  end;

  QueuedEviction: record
    kind: EvictKind;
    address: Address;
    data: Value;
  end;

  DecidedWrite: record
    valid: boolean;
    address: Address;
    data: Value;
    -- staging buffer of this port freed by the write
    staging: boolean;
    port: Cache;
  end;

  Transaction: record
    phase: TransactionPhase;
    kind: TransactionKind;
    requester: Cache;
    -- requester reset, complete without an answer
    gone: boolean;
    -- recorded owner reset or marked lost, memory is read after every other holder is invalid
    lost: boolean;
    step: array[Cache] of SnoopStep;
    snoopKind: array[Cache] of SnoopKind;
    reply: array[Cache] of ResponseKind;
    dataValid: boolean;
    data: Value;
    -- data is the only dirty copy and goes to memory unless granted M
    handoff: boolean;
    full: boolean;
    write: Value;
  end;

var
  -- cache side
  line: array[Cache] of array[Address] of Line;
  mshr: array[Cache] of Mshr;
  victim: array[Cache] of Victim;
  power: array[Cache] of CachePower;

  -- channels
  request: array[Cache] of Request;
  eviction: array[Cache] of Eviction;
  powerRequest: array[Cache] of PowerKind;
  snoop: array[Cache] of Snoop;
  response: array[Cache] of Response;
  dat: array[Cache] of DataMessage;
  evictAck: array[Cache] of boolean;
  powerAck: array[Cache] of PowerAckKind;
  ack: array[Cache] of array[Address] of boolean;
  io: IoRequest;

  -- home side
  port: array[Cache] of PortState;
  scrub: array[Cache] of boolean;
  attachWait: array[Cache] of boolean;
  staging: array[Cache] of boolean;
  evictQueue: array[Cache] of array[EvictIndex] of QueuedEviction;
  writeQueue: array[WriteIndex] of DecidedWrite;
  directory: Directory;
  transaction: array[Address] of Transaction;
  memory: array[Address] of Value;

  -- ghost
  latest: array[Address] of Value;
  written: array[Address] of boolean;
  lineLost: array[Address] of boolean;
  owed: array[Cache] of array[Address] of boolean;

  -- run bounds
  ioCount: 0..IO_REQUESTS;
  resetCount: 0..RESETS;
  detachCount: 0..DETACHES;

-- Look up lines, entries and holders

function Valid(state: LineState): boolean;
begin
  return state != I;
end;

function Dirty(state: LineState): boolean;
begin
  return state = M | state = O;
end;

-- Lines past STORE_ADDRESSES are only read and evicted, to compete for the way
function Storable(a: Address): boolean;
begin
  return a < STORE_ADDRESSES;
end;

function MshrFor(c: Cache; a: Address): boolean;
begin
  return mshr[c].state != MshrIdle & mshr[c].address = a;
end;

function VictimFor(c: Cache; a: Address): boolean;
begin
  return victim[c].state != VictimFree & victim[c].address = a;
end;

function ValidLines(c: Cache): 0..ADDRESS_COUNT;
var count: 0..ADDRESS_COUNT;
begin
  count := 0;
  for a: Address do
    if Valid(line[c][a].state) then
      count := count + 1;
    end;
  end;
  return count;
end;

function EntryFor(a: Address): boolean;
begin
  return directory.valid & directory.line = a;
end;

function RecordedOwner(a: Address; c: Cache): boolean;
begin
  return EntryFor(a) & !isundefined(directory.owner) & directory.owner = c;
end;

function IsOwner(a: Address; c: Cache): boolean;
begin
  return RecordedOwner(a, c) & !directory.ownerGone;
end;

function Holder(a: Address; c: Cache): boolean;
begin
  return EntryFor(a) & (directory.sharer[c] | IsOwner(a, c));
end;

function Present(a: Address; c: Cache): boolean;
begin
  return Holder(a, c) & port[c] = PortAttached;
end;

function NoHolder(): boolean;
begin
  return (isundefined(directory.owner) | directory.ownerGone)
    & forall c: Cache do !directory.sharer[c] end;
end;

-- The recorded owner was reset and not yet scrubbed, or the scrub marked the entry lost
function LostEntry(a: Address): boolean;
begin
  return exists c: Cache do
    RecordedOwner(a, c) & (directory.ownerGone | port[c] = PortReset)
  end;
end;

function EvictionQueued(a: Address): boolean;
begin
  return exists c: Cache do
    exists i: EvictIndex do
      evictQueue[c][i].kind != NoEviction & evictQueue[c][i].address = a
    end
  end;
end;

function WriteQueued(a: Address): boolean;
begin
  return exists i: WriteIndex do writeQueue[i].valid & writeQueue[i].address = a end;
end;

function WriteRoom(): boolean;
begin
  return !writeQueue[WRITE_DEPTH - 1].valid;
end;

function EvictRoom(c: Cache): boolean;
begin
  return evictQueue[c][EVICT_DEPTH - 1].kind = NoEviction;
end;

function Locked(a: Address): boolean;
begin
  return transaction[a].phase != TxIdle | EvictionQueued(a);
end;

function SnoopOutstanding(d: Cache): boolean;
begin
  return exists a: Address do transaction[a].step[d] = StepSent end;
end;

function SnoopsDone(a: Address): boolean;
begin
  return forall d: Cache do
    transaction[a].step[d] = StepNone | transaction[a].step[d] = StepDone
  end;
end;

function CacheRequest(kind: TransactionKind): boolean;
begin
  return kind = TxReadShared | kind = TxReadUnique | kind = TxUpgrade;
end;

function EvictionFrom(c: Cache; a: Address): boolean;
begin
  return exists i: EvictIndex do
    evictQueue[c][i].kind != NoEviction & evictQueue[c][i].address = a
  end;
end;

-- No request of the port is parked or in a slot
function PortQuiet(c: Cache): boolean;
begin
  return request[c].kind = NoRequest
    & forall a: Address do
        transaction[a].phase = TxIdle | transaction[a].phase = TxHold
        | !CacheRequest(transaction[a].kind) | transaction[a].requester != c
      end;
end;

-- Send, clear and free

procedure ClearRequest(c: Cache);
begin
  request[c].kind := NoRequest;
  undefine request[c].address;
end;

procedure ClearEviction(c: Cache);
begin
  eviction[c].kind := NoEviction;
  undefine eviction[c].address;
  undefine eviction[c].data;
end;

procedure SendRequest(c: Cache; a: Address; kind: RequestKind);
begin
  assert request[c].kind = NoRequest "REQ slot already in use";
  request[c].kind := kind;
  request[c].address := a;
end;

procedure SendSnoop(d: Cache; a: Address; kind: SnoopKind);
begin
  assert snoop[d].kind = NoSnoop "SNP sent without a credit";
  assert port[d] = PortAttached "snoop sent to a detached or reset cache";
  snoop[d].kind := kind;
  snoop[d].address := a;
end;

procedure ClearSnoop(c: Cache);
begin
  snoop[c].kind := NoSnoop;
  undefine snoop[c].address;
end;

procedure ClearResponse(c: Cache);
begin
  response[c].kind := NoResponse;
  undefine response[c].address;
  undefine response[c].data;
end;

procedure SendData(c: Cache; a: Address; kind: DataKind);
begin
  assert dat[c].kind = NoData "DAT slot already in use";
  dat[c].kind := kind;
  dat[c].address := a;
end;

procedure ClearData(c: Cache);
begin
  dat[c].kind := NoData;
  undefine dat[c].address;
  undefine dat[c].grant;
  undefine dat[c].data;
end;

procedure SendAck(c: Cache; a: Address);
begin
  assert !ack[c][a] "ACK slot already in use";
  ack[c][a] := true;
end;

procedure ClearIo();
begin
  io.kind := NoIo;
  undefine io.address;
  undefine io.full;
  undefine io.data;
end;

procedure FreeMshr(c: Cache);
begin
  undefine mshr[c];
  mshr[c].state := MshrIdle;
end;

procedure AllocateMshr(c: Cache; a: Address; kind: RequestKind; store: boolean);
begin
  mshr[c].address := a;
  mshr[c].store := store;
  mshr[c].lost := false;
  if kind = ReadShared then
    mshr[c].state := MshrReadShared;
  elsif kind = ReadUnique then
    mshr[c].state := MshrReadUnique;
  else
    mshr[c].state := MshrUpgrade;
  end;
  SendRequest(c, a, kind);
end;

procedure FreeVictim(c: Cache);
begin
  undefine victim[c];
  victim[c].state := VictimFree;
end;

procedure InvalidateLine(c: Cache; a: Address);
begin
  line[c][a].state := I;
  undefine line[c][a].data;
end;

procedure ClearDirectory();
begin
  directory.valid := false;
  undefine directory.line;
  undefine directory.owner;
  directory.ownerGone := false;
  for c: Cache do
    directory.sharer[c] := false;
  end;
end;

procedure FreeTransaction(a: Address);
begin
  undefine transaction[a];
  transaction[a].phase := TxIdle;
  for d: Cache do
    transaction[a].step[d] := StepNone;
  end;
end;

-- Free the way once no holder is recorded and the line is unlocked
procedure FreeIfEmpty(a: Address);
begin
  if EntryFor(a) & NoHolder() & transaction[a].phase = TxIdle then
    ClearDirectory();
  end;
end;

procedure RemoveHolder(a: Address; c: Cache);
begin
  if IsOwner(a, c) then
    undefine directory.owner;
  end;
  if EntryFor(a) then
    directory.sharer[c] := false;
  end;
end;

procedure ClearOwner();
begin
  undefine directory.owner;
  directory.ownerGone := false;
end;

procedure SetOnlyOwner(a: Address; c: Cache);
begin
  assert EntryFor(a) "grant recorded without a directory entry";
  directory.owner := c;
  directory.ownerGone := false;
  for d: Cache do
    directory.sharer[d] := false;
  end;
end;

-- Count a line in LINE_LOST
procedure CountLost(a: Address; c: Cache);
begin
  assert owed[c][a] "LINE_LOST counted for a line that was not lost, or twice";
  owed[c][a] := false;
  lineLost[a] := true;
end;

procedure Store(a: Address; value: Value);
begin
  latest[a] := value;
  written[a] := false;
end;

-- Decide a memory write, which leaves in decision order
procedure DecideWrite(a: Address; value: Value);
var slot: 0..WRITE_DEPTH;
begin
  assert value = latest[a] "memory write decided with a stale value";
  assert !written[a] "writeback duplicated";
  slot := WRITE_DEPTH;
  for i: WriteIndex do
    if slot = WRITE_DEPTH & !writeQueue[i].valid then
      slot := i;
    end;
  end;
  assert slot < WRITE_DEPTH "decided-write queue overflow";
  writeQueue[slot].valid := true;
  writeQueue[slot].address := a;
  writeQueue[slot].data := value;
  writeQueue[slot].staging := false;
  written[a] := true;
end;

-- Tie the newest decided write to the port's staging buffer
procedure StageWrite(c: Cache);
var slot: 0..WRITE_DEPTH;
begin
  slot := WRITE_DEPTH;
  for i: WriteIndex do
    if writeQueue[i].valid then
      slot := i;
    end;
  end;
  writeQueue[slot].staging := true;
  writeQueue[slot].port := c;
end;

procedure QueueSnoop(a: Address; d: Cache; kind: SnoopKind);
begin
  transaction[a].step[d] := StepQueued;
  transaction[a].snoopKind[d] := kind;
end;

-- Complete a snoop that was never answered as if it were Invalid, marked
-- when the cache lost its lines
procedure CancelSnoop(a: Address; d: Cache; killed: boolean);
begin
  transaction[a].step[d] := StepDone;
  if killed then
    transaction[a].reply[d] := RspKilled;
  else
    transaction[a].reply[d] := RspInvalid;
  end;
  undefine transaction[a].snoopKind[d];
end;

-- Look up a request that holds its line lock and queue its snoops
procedure Lookup(a: Address);
var kind: TransactionKind; r: Cache;
begin
  kind := transaction[a].kind;
  transaction[a].phase := TxSnoop;
  transaction[a].dataValid := false;
  transaction[a].handoff := false;
  transaction[a].lost := LostEntry(a);
  if CacheRequest(kind) then
    r := transaction[a].requester;
    if kind != TxUpgrade & Holder(a, r) then
      error "read request from a cache recorded as holder";
    end;
    if !EntryFor(a) then
      assert !directory.valid "way taken by another line at lookup";
      directory.valid := true;
      directory.line := a;
    end;
  end;
  for d: Cache do
    if Holder(a, d) & port[d] = PortDetached then
      error "lookup found a detached cache recorded";
    end;
    if Present(a, d) & !(CacheRequest(kind) & d = transaction[a].requester) then
      if (kind = TxReadShared | kind = TxReadOnce) & !transaction[a].lost then
        if IsOwner(a, d) then
          QueueSnoop(a, d, SnpShared);
        end;
      else
        QueueSnoop(a, d, SnpInvalid);
      end;
    end;
  end;
end;

-- Issue core loads, stores and evictions

ruleset c: Cache; a: Address do

  rule "load hit"
    power[c] = CacheAttached & Valid(line[c][a].state) & !MshrFor(c, a)
  ==>
  begin
    assert lineLost[a] | line[c][a].data = latest[a] "load returned a stale value";
  end;

  rule "load miss"
    power[c] = CacheAttached & line[c][a].state = I & mshr[c].state = MshrIdle & !VictimFor(c, a)
  ==>
  begin
    AllocateMshr(c, a, ReadShared, false);
  end;

  ruleset value: Value do
    rule "store hit"
      power[c] = CacheAttached & Storable(a) & (line[c][a].state = M | line[c][a].state = E)
      & !MshrFor(c, a)
    ==>
    begin
      line[c][a].state := M;
      line[c][a].data := value;
      Store(a, value);
    end;
  end;

  rule "store upgrade"
    power[c] = CacheAttached & Storable(a) & (line[c][a].state = S | line[c][a].state = O)
    & mshr[c].state = MshrIdle
  ==>
  begin
    AllocateMshr(c, a, Upgrade, true);
  end;

  rule "store miss"
    power[c] = CacheAttached & Storable(a) & line[c][a].state = I & mshr[c].state = MshrIdle
    & !VictimFor(c, a)
  ==>
  begin
    AllocateMshr(c, a, ReadUnique, true);
  end;

  -- A WriteBackDirty needs the REQ credits that the staging buffer holds
  rule "evict"
    Valid(line[c][a].state) & !MshrFor(c, a) & victim[c].state = VictimFree
    & eviction[c].kind = NoEviction & !(Dirty(line[c][a].state) & staging[c])
    & (IDLE_EVICTS | (mshr[c].state = MshrFilled & ValidLines(c) = CACHE_WAYS))
  ==>
  begin
    victim[c].address := a;
    eviction[c].address := a;
    if Dirty(line[c][a].state) then
      victim[c].state := VictimDirty;
      victim[c].data := line[c][a].data;
      victim[c].live := true;
      eviction[c].kind := WriteBackDirty;
      eviction[c].data := line[c][a].data;
    else
      victim[c].state := VictimClean;
      victim[c].live := false;
      eviction[c].kind := EvictClean;
    end;
    InvalidateLine(c, a);
  end;

end;

-- Install fills and retire MSHRs

ruleset c: Cache; a: Address do

  rule "install fill"
    MshrFor(c, a) & mshr[c].state = MshrFilled & ValidLines(c) < CACHE_WAYS
  ==>
  begin
    line[c][a].state := mshr[c].grant;
    line[c][a].data := mshr[c].data;
    undefine mshr[c].grant;
    undefine mshr[c].data;

    -- Acknowledge a Shared fill, then upgrade for its merged store
    if line[c][a].state = S & mshr[c].store then
      SendAck(c, a);
      mshr[c].state := MshrUpgrade;
      mshr[c].lost := false;
      SendRequest(c, a, Upgrade);
    else
      mshr[c].state := MshrInstalled;
    end;
  end;

  ruleset value: Value do
    rule "retire"
      MshrFor(c, a) & mshr[c].state = MshrInstalled
    ==>
    begin
      if mshr[c].store then
        assert line[c][a].state = M | line[c][a].state = E "merged store replayed without ownership";
        line[c][a].state := M;
        line[c][a].data := value;
        Store(a, value);
      end;
      SendAck(c, a);
      FreeMshr(c);
    end;
  end;

end;

-- Leave and rejoin coherence

ruleset c: Cache do

  rule "cache detach"
    power[c] = CacheAttached & ValidLines(c) = 0 & mshr[c].state = MshrIdle
    & victim[c].state = VictimFree & powerRequest[c] = NoPower & detachCount < DETACHES
  ==>
  begin
    detachCount := detachCount + 1;
    power[c] := CacheDetaching;
    powerRequest[c] := Detach;
  end;

  rule "cache attach"
    power[c] = CacheDetached & powerRequest[c] = NoPower
  ==>
  begin
    power[c] := CacheAttaching;
    powerRequest[c] := Attach;
  end;

  -- The REQ credits for Attach return only once the port's old requests have ended
  rule "cache attach after reset"
    power[c] = CacheReset & PortQuiet(c)
  ==>
  begin
    power[c] := CacheAttaching;
    powerRequest[c] := Attach;
  end;

  rule "cache power ack"
    powerAck[c] != NoPowerAck
  ==>
  begin
    if powerAck[c] = DetachAck & power[c] = CacheDetaching then
      power[c] := CacheDetached;
    elsif powerAck[c] = AttachAck & power[c] = CacheAttaching then
      power[c] := CacheAttached;
    else
      error "power acknowledgement in the wrong state";
    end;
    powerAck[c] := NoPowerAck;
  end;

end;

-- Answer a snoop

ruleset c: Cache do

  rule "cache snoop"
    snoop[c].kind != NoSnoop
  ==>
  var a: Address;
  begin
    a := snoop[c].address;
    assert response[c].kind = NoResponse "SRSP slot already in use";
    assert !(MshrFor(c, a) & (mshr[c].state = MshrFilled | mshr[c].state = MshrInstalled))
      "snoop reached a line whose fill is not acknowledged";
    assert !(dat[c].kind != NoData & dat[c].address = a) "snoop overtook a grant";
    response[c].address := a;

    -- Answer from the array state while the line is valid
    if Valid(line[c][a].state) then
      if snoop[c].kind = SnpShared then
        if Dirty(line[c][a].state) then
          response[c].kind := RspOwnedData;
          response[c].data := line[c][a].data;
          line[c][a].state := O;
        else
          response[c].kind := RspShared;
          line[c][a].state := S;
        end;
      else
        if Dirty(line[c][a].state) then
          response[c].kind := RspInvalidData;
          response[c].data := line[c][a].data;
        else
          response[c].kind := RspInvalid;
        end;
        InvalidateLine(c, a);
        if MshrFor(c, a) & mshr[c].state = MshrUpgrade then
          mshr[c].lost := true;
        end;
      end;

    -- Answer from the victim entry, which stays until its EvictAck
    elsif VictimFor(c, a) then
      if victim[c].state = VictimDirty then
        response[c].kind := RspInvalidData;
        response[c].data := victim[c].data;
        victim[c].live := false;
      else
        response[c].kind := RspInvalid;
      end;

    else
      response[c].kind := RspInvalid;
    end;

    ClearSnoop(c);
  end;

end;

-- Take a DAT message

ruleset c: Cache do

  rule "cache data"
    dat[c].kind != NoData
  ==>
  var a: Address;
  begin
    a := dat[c].address;
    if !MshrFor(c, a) then
      error "Fill or UpgradeGrant without an MSHR";
    end;
    if dat[c].kind = Fill then
      switch mshr[c].state
      case MshrReadShared:
        if dat[c].grant != S & dat[c].grant != E then
          error "ReadShared filled with a state other than S or E";
        end;
      case MshrReadUnique:
        if dat[c].grant != E & dat[c].grant != M then
          error "ReadUnique filled with a state other than E or M";
        end;
      case MshrUpgrade:
        if !mshr[c].lost then
          error "Fill for an Upgrade whose line is still valid";
        end;
        if dat[c].grant != E & dat[c].grant != M then
          error "Upgrade filled with a state other than E or M";
        end;
      else
        error "Fill reached an MSHR that expects none";
      end;
      mshr[c].state := MshrFilled;
      mshr[c].grant := dat[c].grant;
      mshr[c].data := dat[c].data;
    else
      if mshr[c].state != MshrUpgrade then
        error "UpgradeGrant without an Upgrade";
      end;
      if mshr[c].lost then
        error "UpgradeGrant for a line lost to a snoop";
      end;
      line[c][a].state := M;
      mshr[c].state := MshrInstalled;
    end;
    ClearData(c);
  end;

  rule "cache evict ack"
    evictAck[c]
  ==>
  begin
    if victim[c].state = VictimFree then
      error "EvictAck without a victim entry";
    end;
    FreeVictim(c);
    evictAck[c] := false;
  end;

end;

-- Reset one cache and the home's end of its port

ruleset c: Cache do

  rule "endpoint reset"
    resetCount < RESETS
  ==>
  begin
    resetCount := resetCount + 1;

    -- Record the lines the cache still owns, not given up by an eviction or a snoop answer
    for a: Address do
      owed[c][a] := owed[c][a]
        | (IsOwner(a, c) & !EvictionFrom(c, a)
           & !(transaction[a].step[c] = StepDone
               & (transaction[a].reply[c] = RspShared | transaction[a].reply[c] = RspInvalid
                  | transaction[a].reply[c] = RspInvalidData)));
    end;

    -- Clear the cache
    for a: Address do
      InvalidateLine(c, a);
      ack[c][a] := false;
    end;
    FreeMshr(c);
    FreeVictim(c);
    power[c] := CacheReset;

    -- Channels, a WriteBackDirty short of its last flit is dropped
    ClearRequest(c);
    ClearEviction(c);
    ClearSnoop(c);
    ClearResponse(c);
    ClearData(c);
    evictAck[c] := false;
    powerAck[c] := NoPowerAck;
    powerRequest[c] := NoPower;

    -- Home side
    port[c] := PortReset;
    scrub[c] := false;
    attachWait[c] := false;
    for a: Address do
      if transaction[a].phase = TxHold then
        if transaction[a].requester = c then
          FreeTransaction(a);
          FreeIfEmpty(a);
        end;
      elsif transaction[a].phase != TxIdle & CacheRequest(transaction[a].kind)
            & transaction[a].requester = c then
        transaction[a].gone := true;
      end;
      if transaction[a].step[c] = StepQueued | transaction[a].step[c] = StepSent then
        CancelSnoop(a, c, true);
      end;
    end;
  end;

end;

-- Take evictions at once and acknowledge them at queue entry

ruleset c: Cache do

  rule "home eviction"
    eviction[c].kind != NoEviction & EvictRoom(c)
  ==>
  var slot: 0..EVICT_DEPTH;
  begin
    slot := EVICT_DEPTH;
    for i: EvictIndex do
      if slot = EVICT_DEPTH & evictQueue[c][i].kind = NoEviction then
        slot := i;
      end;
    end;
    evictQueue[c][slot].kind := eviction[c].kind;
    evictQueue[c][slot].address := eviction[c].address;
    if eviction[c].kind = WriteBackDirty then
      evictQueue[c][slot].data := eviction[c].data;
      staging[c] := true;
    end;
    ClearEviction(c);
    assert !evictAck[c] "EvictAck slot already in use";
    evictAck[c] := true;
  end;

  -- Apply the head of the queue, whatever the state of its line
  rule "home eviction delta"
    evictQueue[c][0].kind != NoEviction
    & !(evictQueue[c][0].kind = WriteBackDirty & IsOwner(evictQueue[c][0].address, c) & !WriteRoom())
  ==>
  var a: Address;
  begin
    a := evictQueue[c][0].address;
    if evictQueue[c][0].kind = WriteBackDirty then
      if IsOwner(a, c) then
        DecideWrite(a, evictQueue[c][0].data);
        StageWrite(c);
        RemoveHolder(a, c);
        if VictimFor(c, a) then
          victim[c].live := false;
        end;
      elsif Holder(a, c) then
        error "WriteBackDirty from a cache recorded as sharer";
      else
        staging[c] := false;
      end;
    else
      RemoveHolder(a, c);
    end;
    FreeIfEmpty(a);

    for i: EvictIndex do
      if i < EVICT_DEPTH - 1 then
        evictQueue[c][i] := evictQueue[c][i + 1];
      end;
    end;
    undefine evictQueue[c][EVICT_DEPTH - 1];
    evictQueue[c][EVICT_DEPTH - 1].kind := NoEviction;
  end;

  -- DetachAck waits for the answer of a snoop that crossed the Detach
  rule "home detach"
    powerRequest[c] = Detach & !SnoopOutstanding(c)
  ==>
  begin
    assert port[c] = PortAttached "Detach from a port that is not attached";
    port[c] := PortDetached;
    for a: Address do
      if transaction[a].step[c] = StepQueued then
        CancelSnoop(a, c, false);
      end;
    end;
    powerRequest[c] := NoPower;
    assert powerAck[c] = NoPowerAck "power acknowledgement slot already in use";
    powerAck[c] := DetachAck;
  end;

  rule "home attach"
    powerRequest[c] = Attach
  ==>
  begin
    if port[c] = PortAttached then
      error "Attach from an attached port";
    end;
    scrub[c] := true;
    attachWait[c] := true;
    powerRequest[c] := NoPower;
  end;

  rule "home attach ack"
    attachWait[c] & !scrub[c]
  ==>
  begin
    for a: Address do
      assert !owed[c][a] "line lost by a reset left out of LINE_LOST";
    end;
    port[c] := PortAttached;
    attachWait[c] := false;
    assert powerAck[c] = NoPowerAck "power acknowledgement slot already in use";
    powerAck[c] := AttachAck;
  end;

  -- The walk starts once the port's queued evictions have been applied,
  -- because a writeback applied after it would be discarded as stale. With
  -- SCRUB_WAITS it also leaves a locked line to the slot that holds it, or
  -- LINE_LOST would depend on whether the scrub or the slot came first.
  rule "home scrub"
    scrub[c] & evictQueue[c][0].kind = NoEviction
    & !(SCRUB_WAITS & directory.valid & Holder(directory.line, c) & Locked(directory.line))
  ==>
  var a: Address;
  begin
    if directory.valid & Holder(directory.line, c) then
      a := directory.line;
      if IsOwner(a, c) then
        CountLost(a, c);
        directory.ownerGone := true;
      end;
      directory.sharer[c] := false;
      FreeIfEmpty(a);
    end;
    scrub[c] := false;
  end;

end;

-- Admit a request when its line is unlocked

function WayFree(a: Address; allocates: boolean): boolean;
begin
  return !allocates | !directory.valid | directory.line = a;
end;

function VictimUnlocked(a: Address): boolean;
begin
  return directory.valid & directory.line != a & !Locked(directory.line);
end;

procedure StartBackInvalidate(b: Address);
begin
  transaction[b].phase := TxSnoop;
  transaction[b].kind := TxBackInvalidate;
  transaction[b].gone := false;
  transaction[b].dataValid := false;
  transaction[b].handoff := false;
  transaction[b].lost := LostEntry(b);
  for d: Cache do
    if Present(b, d) then
      QueueSnoop(b, d, SnpInvalid);
    end;
  end;
end;

procedure Admit(a: Address; allocates: boolean);
begin
  transaction[a].dataValid := false;
  transaction[a].handoff := false;
  if WayFree(a, allocates) then
    Lookup(a);
  else
    transaction[a].phase := TxWaitWay;
    if VictimUnlocked(a) then
      StartBackInvalidate(directory.line);
    end;
  end;
end;

function CacheAllocates(c: Cache): boolean;
begin
  return request[c].kind != Upgrade | !Holder(request[c].address, c);
end;

ruleset c: Cache do

  rule "home admit"
    request[c].kind != NoRequest & port[c] = PortAttached & !Locked(request[c].address)
  ==>
  var a: Address; allocates: boolean;
  begin
    a := request[c].address;
    allocates := CacheAllocates(c);
    transaction[a].requester := c;
    transaction[a].gone := false;
    switch request[c].kind
    case ReadShared: transaction[a].kind := TxReadShared;
    case ReadUnique: transaction[a].kind := TxReadUnique;
    else transaction[a].kind := TxUpgrade;
    end;
    ClearRequest(c);
    Admit(a, allocates);
  end;

end;

rule "home admit io"
  io.kind != NoIo & !Locked(io.address)
==>
var a: Address;
begin
  a := io.address;
  transaction[a].gone := false;
  if io.kind = ReadOnce then
    transaction[a].kind := TxReadOnce;
  else
    transaction[a].kind := TxWriteUnique;
    transaction[a].full := io.full;
    transaction[a].write := io.data;
  end;
  Admit(a, false);
end;

ruleset a: Address do

  -- A full set starts a back-invalidation once the victim line is unlocked,
  -- and again when another request took the way first
  rule "home back-invalidate"
    transaction[a].phase = TxWaitWay & VictimUnlocked(a)
  ==>
  begin
    StartBackInvalidate(directory.line);
  end;

  rule "home lookup after back-invalidation"
    transaction[a].phase = TxWaitWay & !directory.valid
  ==>
  begin
    Lookup(a);
  end;

end;

-- Send snoops, one outstanding per cache

ruleset a: Address; d: Cache do

  rule "home send snoop"
    transaction[a].step[d] = StepQueued & !SnoopOutstanding(d) & snoop[d].kind = NoSnoop
  ==>
  begin
    SendSnoop(d, a, transaction[a].snoopKind[d]);
    transaction[a].step[d] := StepSent;
  end;

end;

ruleset d: Cache do

  rule "home snoop response"
    response[d].kind != NoResponse
  ==>
  var a: Address;
  begin
    a := response[d].address;
    if transaction[a].step[d] != StepSent then
      error "snoop response without a snoop";
    end;
    if transaction[a].snoopKind[d] = SnpInvalid & response[d].kind = RspOwnedData then
      error "owned response to SnpInvalid";
    end;
    transaction[a].step[d] := StepDone;
    transaction[a].reply[d] := response[d].kind;
    undefine transaction[a].snoopKind[d];
    if response[d].kind = RspOwnedData | response[d].kind = RspInvalidData then
      transaction[a].dataValid := true;
      transaction[a].data := response[d].data;
    end;
    ClearResponse(d);
  end;

end;

-- Apply the responses once all are in and no eviction of the line is queued

function NeedsData(a: Address): boolean;
var kind: TransactionKind;
begin
  kind := transaction[a].kind;
  if transaction[a].gone then
    return false;
  end;
  switch kind
  case TxReadShared, TxReadUnique, TxReadOnce:
    return true;
  case TxUpgrade:
    return !Holder(a, transaction[a].requester);
  case TxWriteUnique:
    return !transaction[a].full;
  else
    return false;
  end;
end;

ruleset a: Address do

  rule "home resolve"
    transaction[a].phase = TxSnoop & SnoopsDone(a) & !EvictionQueued(a)
  ==>
  begin
    for d: Cache do
      if transaction[a].step[d] = StepDone then
        -- An owner that the scrub marked lost still decides what its answer means
        switch transaction[a].reply[d]
        case RspShared:
          if RecordedOwner(a, d) then
            if IsOwner(a, d) then
              directory.sharer[d] := true;
            end;
            ClearOwner();
          end;
        case RspInvalidData:
          if RecordedOwner(a, d) then
            transaction[a].handoff := true;
            ClearOwner();
          end;
          RemoveHolder(a, d);
        case RspInvalid:
          if RecordedOwner(a, d) then
            ClearOwner();
          end;
          RemoveHolder(a, d);
        case RspKilled:
          if RecordedOwner(a, d) then
            transaction[a].lost := true;
          else
            RemoveHolder(a, d);
          end;
        else
        end;
        transaction[a].step[d] := StepNone;
        undefine transaction[a].reply[d];
      end;
    end;

    -- Drop the lost owner and its data, then invalidate the other holders
    if transaction[a].lost then
      transaction[a].dataValid := false;
      transaction[a].handoff := false;
      for d: Cache do
        if RecordedOwner(a, d) then
          if IsOwner(a, d) then
            CountLost(a, d);
          end;
          ClearOwner();
        end;
      end;
      for d: Cache do
        if Present(a, d) & !(CacheRequest(transaction[a].kind) & d = transaction[a].requester) then
          QueueSnoop(a, d, SnpInvalid);
        end;
      end;
    end;

    if SnoopsDone(a) then
      if NeedsData(a) & !transaction[a].dataValid then
        transaction[a].phase := TxMemory;
      else
        transaction[a].phase := TxAnswer;
      end;
    end;
  end;

  -- Read memory once no eviction or write of the line is queued or unfinished
  rule "home memory read"
    transaction[a].phase = TxMemory & !EvictionQueued(a) & !WriteQueued(a)
  ==>
  begin
    transaction[a].data := memory[a];
    if lineLost[a] then
      latest[a] := transaction[a].data;
      written[a] := true;
      lineLost[a] := false;
    end;
    assert transaction[a].data = latest[a] "memory read returned a stale value";
    transaction[a].dataValid := true;
    transaction[a].phase := TxAnswer;
  end;

end;

-- Answer and complete

function AnswerWrites(a: Address): boolean;
begin
  if !transaction[a].handoff then
    return false;
  end;
  switch transaction[a].kind
  case TxWriteUnique:
    return false;
  case TxReadUnique, TxUpgrade:
    return transaction[a].gone;
  else
    return true;
  end;
end;

ruleset a: Address do

  rule "home answer"
    transaction[a].phase = TxAnswer & !EvictionQueued(a)
    & (!(AnswerWrites(a) | transaction[a].kind = TxWriteUnique) | WriteRoom())
  ==>
  var r: Cache; grant: LineState;
  begin
    if AnswerWrites(a) then
      DecideWrite(a, transaction[a].data);
    end;

    switch transaction[a].kind
    case TxBackInvalidate:
      ClearDirectory();
      FreeTransaction(a);

    case TxReadOnce:
      assert lineLost[a] | transaction[a].data = latest[a] "ReadOnce returned a stale value";
      for c: Cache do
        if Valid(line[c][a].state) & line[c][a].data != transaction[a].data then
          error "ReadOnce and a cache read different values";
        end;
      end;
      ClearIo();
      FreeTransaction(a);
      FreeIfEmpty(a);

    case TxWriteUnique:
      if !transaction[a].full then
        assert lineLost[a] | transaction[a].data = latest[a] "partial write merged into a stale line";
      end;
      lineLost[a] := false;
      Store(a, transaction[a].write);
      DecideWrite(a, transaction[a].write);
      if EntryFor(a) then
        ClearDirectory();
      end;
      ClearIo();
      FreeTransaction(a);

    else
      r := transaction[a].requester;
      if transaction[a].gone then
        FreeTransaction(a);
        FreeIfEmpty(a);
      elsif transaction[a].kind = TxUpgrade & Holder(a, r) then
        -- Drop any handed-over data, the requester's copy is the same
        if lineLost[a] then
          latest[a] := line[r][a].data;
          written[a] := false;
          lineLost[a] := false;
        end;
        SetOnlyOwner(a, r);
        SendData(r, a, UpgradeGrant);
        transaction[a].phase := TxHold;
      else
        -- Count an owner that kept its data as a holder even when it has been
        -- reset, because that data is dirty and only the lost-line handling may drop it
        if transaction[a].kind = TxReadShared then
          if exists d: Cache do d != r & (Holder(a, d) | RecordedOwner(a, d)) end then
            grant := S;
            directory.sharer[r] := true;
          else
            grant := E;
            directory.owner := r;
          end;
        else
          if transaction[a].handoff then
            grant := M;
          else
            grant := E;
          end;
          SetOnlyOwner(a, r);
        end;
        SendData(r, a, Fill);
        dat[r].grant := grant;
        dat[r].data := transaction[a].data;
        transaction[a].phase := TxHold;
      end;
    end;

    if transaction[a].phase = TxHold then
      undefine transaction[a].kind;
      for d: Cache do
        undefine transaction[a].snoopKind[d];
        undefine transaction[a].reply[d];
      end;
      undefine transaction[a].gone;
      undefine transaction[a].lost;
      undefine transaction[a].dataValid;
      undefine transaction[a].data;
      undefine transaction[a].handoff;
      undefine transaction[a].full;
      undefine transaction[a].write;
    end;
  end;

end;

-- Release the line on its ACK

ruleset c: Cache; a: Address do

  rule "home ack"
    ack[c][a]
  ==>
  begin
    if !(transaction[a].phase = TxHold & transaction[a].requester = c) then
      error "ACK without a line held for it";
    end;
    ack[c][a] := false;
    FreeTransaction(a);
    FreeIfEmpty(a);
  end;

end;

-- Drain decided writes to memory in order

rule "memory write"
  writeQueue[0].valid
==>
var a: Address;
begin
  a := writeQueue[0].address;
  memory[a] := writeQueue[0].data;
  if writeQueue[0].staging then
    staging[writeQueue[0].port] := false;
  end;
  for i: WriteIndex do
    if i < WRITE_DEPTH - 1 then
      writeQueue[i] := writeQueue[i + 1];
    end;
  end;
  undefine writeQueue[WRITE_DEPTH - 1];
  writeQueue[WRITE_DEPTH - 1].valid := false;
end;

-- Issue I/O requests

ruleset a: Address do

  rule "io read"
    io.kind = NoIo & ioCount < IO_REQUESTS & Storable(a)
  ==>
  begin
    ioCount := ioCount + 1;
    io.kind := ReadOnce;
    io.address := a;
  end;

  ruleset value: Value; full: boolean do
    rule "io write"
      io.kind = NoIo & ioCount < IO_REQUESTS & Storable(a)
    ==>
    begin
      ioCount := ioCount + 1;
      io.kind := WriteUnique;
      io.address := a;
      io.full := full;
      io.data := value;
    end;
  end;

end;

-- Start attached, empty and idle

ruleset value: Value do
  startstate "reset"
  begin
    for c: Cache do
      for a: Address do
        InvalidateLine(c, a);
        ack[c][a] := false;
      end;
      FreeMshr(c);
      FreeVictim(c);
      power[c] := CacheAttached;
      ClearRequest(c);
      ClearEviction(c);
      powerRequest[c] := NoPower;
      ClearSnoop(c);
      ClearResponse(c);
      ClearData(c);
      evictAck[c] := false;
      powerAck[c] := NoPowerAck;
      port[c] := PortAttached;
      scrub[c] := false;
      attachWait[c] := false;
      staging[c] := false;
      for i: EvictIndex do
        undefine evictQueue[c][i];
        evictQueue[c][i].kind := NoEviction;
      end;
    end;
    for i: WriteIndex do
      undefine writeQueue[i];
      writeQueue[i].valid := false;
    end;
    ClearIo();
    ClearDirectory();
    ioCount := 0;
    resetCount := 0;
    detachCount := 0;
    for a: Address do
      FreeTransaction(a);
      memory[a] := value;
      latest[a] := value;
      written[a] := true;
      lineLost[a] := false;
      for c: Cache do
        owed[c][a] := false;
      end;
    end;
  end;
end;

-- Check single writer, multiple readers

invariant "single writer, multiple readers"
  forall a: Address do
    forall c: Cache do
      forall d: Cache do
        c = d
        | (((line[c][a].state = M | line[c][a].state = E) -> line[d][a].state = I)
           & !(Dirty(line[c][a].state) & Dirty(line[d][a].state)))
      end
    end
  end;

-- Check data values

invariant "no two caches read different values"
  forall a: Address do
    forall c: Cache do
      forall d: Cache do
        (Valid(line[c][a].state) & Valid(line[d][a].state)) -> line[c][a].data = line[d][a].data
      end
    end
  end;

invariant "every valid copy holds the latest value"
  forall a: Address do
    lineLost[a]
    | forall c: Cache do
        Valid(line[c][a].state) -> line[c][a].data = latest[a]
      end
  end;

function DirtyCopyExists(a: Address): boolean;
begin
  return
    (exists c: Cache do
         Dirty(line[c][a].state)
       | (VictimFor(c, a) & victim[c].state = VictimDirty & victim[c].live)
       | (response[c].kind = RspInvalidData & response[c].address = a)
       | (dat[c].kind != NoData & dat[c].address = a)
       | (MshrFor(c, a) & mshr[c].state = MshrFilled & mshr[c].grant = M)
       | (exists i: EvictIndex do
            evictQueue[c][i].kind = WriteBackDirty & evictQueue[c][i].address = a & IsOwner(a, c)
          end)
     end)
    | (transaction[a].phase != TxIdle & transaction[a].phase != TxHold & transaction[a].dataValid);
end;

function HomeValue(a: Address): Value;
var value: Value;
begin
  value := memory[a];
  for i: WriteIndex do
    if writeQueue[i].valid & writeQueue[i].address = a then
      value := writeQueue[i].data;
    end;
  end;
  return value;
end;

invariant "memory holds the latest value when no dirty copy exists"
  forall a: Address do
    lineLost[a] | LostEntry(a) | DirtyCopyExists(a) | HomeValue(a) = latest[a]
  end;

invariant "data in flight is the latest value"
  forall a: Address do
    lineLost[a]
    | (forall c: Cache do
          ((VictimFor(c, a) & victim[c].state = VictimDirty & victim[c].live) -> victim[c].data = latest[a])
        & (((response[c].kind = RspOwnedData | response[c].kind = RspInvalidData)
            & response[c].address = a) -> response[c].data = latest[a])
        & ((dat[c].kind = Fill & dat[c].address = a) -> dat[c].data = latest[a])
        & ((MshrFor(c, a) & mshr[c].state = MshrFilled) -> mshr[c].data = latest[a])
        & (forall i: EvictIndex do
             (evictQueue[c][i].kind = WriteBackDirty & evictQueue[c][i].address = a & IsOwner(a, c))
             -> evictQueue[c][i].data = latest[a]
           end)
      end
      & ((transaction[a].phase != TxIdle & transaction[a].phase != TxHold & transaction[a].dataValid)
         -> transaction[a].data = latest[a]))
  end;

-- Check that a cache may stop its clock once detached
invariant "a detached cache has no snoop to answer"
  forall c: Cache do
    power[c] = CacheDetached
    -> (snoop[c].kind = NoSnoop & response[c].kind = NoResponse & !SnoopOutstanding(c))
  end;

invariant "a recorded owner is the only holder"
  forall a: Address do
    forall c: Cache do
      !IsOwner(a, c) | !directory.sharer[c]
    end
  end;

-- Check that every entry can drain

ruleset c: Cache do
  liveness "MSHR retires" mshr[c].state = MshrIdle;
  liveness "victim entry frees" victim[c].state = VictimFree;
  liveness "cache attaches or detaches" power[c] = CacheAttached | power[c] = CacheDetached;
  liveness "every lost line is counted" forall a: Address do !owed[c][a] end;
end;

ruleset a: Address do
  liveness "line unlocks" !Locked(a);
end;

liveness "I/O request completes" io.kind = NoIo;

-- Reach the lost-line and back-invalidation cases

cover "a lookup finds a lost line"
  RESETS = 0 | exists a: Address do transaction[a].phase = TxSnoop & transaction[a].lost end;

cover "a killed answer of the recorded owner"
  RESETS = 0
  | exists a: Address do
      exists d: Cache do
        transaction[a].step[d] = StepDone & transaction[a].reply[d] = RspKilled & RecordedOwner(a, d)
      end
    end;

cover "the scrub leaves an entry marked lost"
  RESETS = 0 | (directory.ownerGone & exists d: Cache do directory.sharer[d] end);

cover "a line is counted lost"
  RESETS = 0 | exists a: Address do lineLost[a] end;

cover "a full set waits for a held victim line"
  ADDRESS_COUNT = 1
  | exists a: Address do
      transaction[a].phase = TxWaitWay & directory.valid & transaction[directory.line].phase = TxHold
    end;
