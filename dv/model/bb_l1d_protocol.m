-- Bushbaby-L1D message protocol

-- Three addresses, one value and no error fills check the eviction deadlock
-- across the victim buffer, which one address cannot show. That run takes
-- about eleven minutes, so make model-full runs it and make model does not.
const
  CACHE_COUNT: 2;
  ADDRESS_COUNT: 1;
  VALUE_COUNT: 2;
  WAY_COUNT: 1;
  ERROR_FILLS: true;

type
  Cache: scalarset(CACHE_COUNT);
  Address: scalarset(ADDRESS_COUNT);
  Value: scalarset(VALUE_COUNT);

  LineState: enum {I, S, E, O, M};

  RequestKind: enum {NoRequest, ReadShared, ReadUnique, Upgrade, WriteBackDirty, EvictClean};
  SnoopKind: enum {NoSnoop, SnpShared, SnpInvalid};
  ResponseKind: enum {NoResponse, RspOwnedData, RspShared, RspInvalidData, RspInvalid};
  DataKind: enum {NoData, Fill, UpgradeGrant, EvictAck};

  MshrState: enum {MshrIdle, MshrReadShared, MshrReadUnique, MshrUpgrade, MshrFilled, MshrInstalled};
  VictimState: enum {VictimFree, VictimClean, VictimDirty};
  HomeState: enum {HomeIdle, HomeSnoop, HomeHold};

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
    -- fill waiting for its way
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
    grant: LineState;
    failed: boolean;
    data: Value;
  end;

  -- owner is M, O or E and undefined when none
  Directory: record
    owner: Cache;
    sharer: array[Cache] of boolean;
  end;

  Transaction: record
    state: HomeState;
    requester: Cache;
    kind: RequestKind;
    pending: array[Cache] of boolean;
    dataValid: boolean;
    -- responder stays owner of the snooped data
    dataKept: boolean;
    data: Value;
  end;

var
  -- cache side
  line: array[Cache] of array[Address] of Line;
  mshr: array[Cache] of Mshr;
  victim: array[Cache] of Victim;

  -- channels, one slot per cache and address except SNP and SRSP
  request: array[Cache] of array[Address] of Request;
  snoop: array[Cache] of Snoop;
  response: array[Cache] of Response;
  dat: array[Cache] of array[Address] of DataMessage;
  ack: array[Cache] of array[Address] of boolean;

  -- home side
  memory: array[Address] of Value;
  directory: array[Address] of Directory;
  transaction: array[Address] of Transaction;

  -- ghost
  latest: array[Address] of Value;

-- Look up lines, entries and holders

function Valid(state: LineState): boolean;
begin
  return state != I;
end;

function Dirty(state: LineState): boolean;
begin
  return state = M | state = O;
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

function IsOwner(a: Address; c: Cache): boolean;
begin
  return !isundefined(directory[a].owner) & directory[a].owner = c;
end;

function Holder(a: Address; c: Cache): boolean;
begin
  return directory[a].sharer[c] | IsOwner(a, c);
end;

function OtherHolder(a: Address; c: Cache): boolean;
begin
  return exists d: Cache do d != c & Holder(a, d) end;
end;

function AllResponded(a: Address): boolean;
begin
  return forall d: Cache do !transaction[a].pending[d] end;
end;

-- Send, clear and free

procedure SendRequest(c: Cache; a: Address; kind: RequestKind);
begin
  assert request[c][a].kind = NoRequest "REQ slot already in use";
  request[c][a].kind := kind;
end;

procedure ClearRequest(c: Cache; a: Address);
begin
  request[c][a].kind := NoRequest;
  undefine request[c][a].data;
end;

procedure SendSnoop(d: Cache; a: Address; kind: SnoopKind);
begin
  assert snoop[d].kind = NoSnoop "SNP sent without a credit";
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
  assert dat[c][a].kind = NoData "DAT slot already in use";
  dat[c][a].kind := kind;
end;

procedure ClearData(c: Cache; a: Address);
begin
  dat[c][a].kind := NoData;
  undefine dat[c][a].grant;
  undefine dat[c][a].failed;
  undefine dat[c][a].data;
end;

procedure SendAck(c: Cache; a: Address);
begin
  assert !ack[c][a] "ACK slot already in use";
  ack[c][a] := true;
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

procedure FreeTransaction(a: Address);
begin
  undefine transaction[a];
  transaction[a].state := HomeIdle;
end;

procedure RemoveHolder(a: Address; c: Cache);
begin
  if IsOwner(a, c) then
    undefine directory[a].owner;
  end;
  directory[a].sharer[c] := false;
end;

procedure SetOnlyOwner(a: Address; c: Cache);
begin
  directory[a].owner := c;
  for d: Cache do
    directory[a].sharer[d] := false;
  end;
end;

procedure WriteMemory(a: Address; value: Value);
begin
  assert value = latest[a] "memory overwritten with a stale value";
  memory[a] := value;
end;

-- Issue core loads, stores and evictions

ruleset c: Cache; a: Address do

  rule "load hit"
    Valid(line[c][a].state) & !MshrFor(c, a)
  ==>
  begin
    assert line[c][a].data = latest[a] "load returned a stale value";
  end;

  rule "load miss"
    line[c][a].state = I & mshr[c].state = MshrIdle & !VictimFor(c, a)
  ==>
  begin
    AllocateMshr(c, a, ReadShared, false);
  end;

  ruleset value: Value do
    rule "store hit"
      (line[c][a].state = M | line[c][a].state = E) & !MshrFor(c, a)
    ==>
    begin
      line[c][a].state := M;
      line[c][a].data := value;
      latest[a] := value;
    end;
  end;

  rule "store upgrade"
    (line[c][a].state = S | line[c][a].state = O) & mshr[c].state = MshrIdle
  ==>
  begin
    AllocateMshr(c, a, Upgrade, true);
  end;

  rule "store miss"
    line[c][a].state = I & mshr[c].state = MshrIdle & !VictimFor(c, a)
  ==>
  begin
    AllocateMshr(c, a, ReadUnique, true);
  end;

  rule "store merge"
    MshrFor(c, a) & !mshr[c].store
    & (mshr[c].state = MshrReadShared | mshr[c].state = MshrFilled)
  ==>
  begin
    mshr[c].store := true;
  end;

  rule "evict"
    Valid(line[c][a].state) & !MshrFor(c, a) & victim[c].state = VictimFree
  ==>
  begin
    victim[c].address := a;
    if Dirty(line[c][a].state) then
      victim[c].state := VictimDirty;
      victim[c].data := line[c][a].data;
      victim[c].live := true;
      SendRequest(c, a, WriteBackDirty);
      request[c][a].data := line[c][a].data;
    else
      victim[c].state := VictimClean;
      victim[c].live := false;
      SendRequest(c, a, EvictClean);
    end;
    InvalidateLine(c, a);
  end;

end;

-- Install fills and retire MSHRs

ruleset c: Cache; a: Address do

  rule "install fill"
    MshrFor(c, a) & mshr[c].state = MshrFilled & ValidLines(c) < WAY_COUNT
  ==>
  begin
    line[c][a].state := mshr[c].grant;
    line[c][a].data := mshr[c].data;
    undefine mshr[c].grant;
    undefine mshr[c].data;

    -- Acknowledge a Shared fill, then upgrade for its merged store
    if line[c][a].state = S & mshr[c].store then
      cover true "Shared fill under a merged store";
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
        latest[a] := value;
      end;
      SendAck(c, a);
      FreeMshr(c);
    end;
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
          cover true "snoop takes the line of a pending Upgrade";
          mshr[c].lost := true;
        end;
      end;

    -- Answer from the victim entry, which stays until its EvictAck
    elsif VictimFor(c, a) then
      if victim[c].state = VictimDirty then
        cover true "snoop hits a dirty victim entry";
        response[c].kind := RspInvalidData;
        response[c].data := victim[c].data;
        victim[c].live := false;
      else
        cover true "snoop hits a clean victim entry";
        response[c].kind := RspInvalid;
      end;

    else
      cover MshrFor(c, a) "snoop misses while a fill is outstanding";
      response[c].kind := RspInvalid;
    end;

    ClearSnoop(c);
  end;

end;

-- Take a DAT message

ruleset c: Cache; a: Address do

  rule "cache data"
    dat[c][a].kind != NoData
  ==>
  begin
    switch dat[c][a].kind
    case EvictAck:
      if !VictimFor(c, a) then
        error "EvictAck without a victim entry";
      end;
      FreeVictim(c);

    case Fill:
      if !MshrFor(c, a) then
        error "Fill without an MSHR";
      end;
      switch mshr[c].state
      case MshrReadShared:
        if !dat[c][a].failed & dat[c][a].grant != S & dat[c][a].grant != E then
          error "ReadShared filled with a state other than S or E";
        end;
      case MshrReadUnique:
        if !dat[c][a].failed & dat[c][a].grant != E & dat[c][a].grant != M then
          error "ReadUnique filled with a state other than E or M";
        end;
      case MshrUpgrade:
        if !mshr[c].lost then
          error "Fill for an Upgrade whose line is still valid";
        end;
        if !dat[c][a].failed & dat[c][a].grant != E & dat[c][a].grant != M then
          error "Upgrade filled with a state other than E or M";
        end;
      else
        error "Fill reached an MSHR that expects none";
      end;

      -- Drop the stores of an error fill and install nothing
      if dat[c][a].failed then
        SendAck(c, a);
        FreeMshr(c);
      else
        mshr[c].state := MshrFilled;
        mshr[c].grant := dat[c][a].grant;
        mshr[c].data := dat[c][a].data;
      end;

    case UpgradeGrant:
      if !(MshrFor(c, a) & mshr[c].state = MshrUpgrade) then
        error "UpgradeGrant without an Upgrade";
      end;
      if mshr[c].lost then
        error "UpgradeGrant for a line lost to a snoop";
      end;
      assert line[c][a].state = S | line[c][a].state = O "UpgradeGrant on a line not in S or O";
      line[c][a].state := M;
      mshr[c].state := MshrInstalled;

    else
      error "unknown DAT message";
    end;

    ClearData(c, a);
  end;

end;

-- Take a request at the home

ruleset c: Cache; a: Address do

  -- Process evictions at once, even on an address held for an ACK
  rule "home eviction"
    request[c][a].kind = WriteBackDirty | request[c][a].kind = EvictClean
  ==>
  begin
    cover transaction[a].state = HomeHold & transaction[a].requester = c "eviction overtakes its own ACK";
    cover transaction[a].state = HomeHold & transaction[a].requester != c "eviction while held for another ACK";
    cover transaction[a].state = HomeSnoop & transaction[a].pending[c] "eviction crosses a snoop";
    if request[c][a].kind = WriteBackDirty then
      cover !Holder(a, c) "stale writeback discarded";
      if IsOwner(a, c) then
        WriteMemory(a, request[c][a].data);
        undefine directory[a].owner;
      elsif directory[a].sharer[c] then
        error "WriteBackDirty from a cache recorded as sharer";
      end;
      if VictimFor(c, a) then
        victim[c].live := false;
      end;
    else
      RemoveHolder(a, c);
    end;
    ClearRequest(c, a);
    SendData(c, a, EvictAck);
  end;

  rule "home start"
    (request[c][a].kind = ReadShared | request[c][a].kind = ReadUnique | request[c][a].kind = Upgrade)
    & transaction[a].state = HomeIdle
    & forall d: Cache do d = c | !Holder(a, d) | snoop[d].kind = NoSnoop end
  ==>
  begin
    if request[c][a].kind != Upgrade & Holder(a, c) then
      error "read request from a cache recorded as holder";
    end;
    transaction[a].state := HomeSnoop;
    transaction[a].requester := c;
    transaction[a].kind := request[c][a].kind;
    transaction[a].dataValid := false;

    -- Snoop every other holder
    for d: Cache do
      transaction[a].pending[d] := d != c & Holder(a, d);
      if transaction[a].pending[d] then
        if request[c][a].kind = ReadShared then
          SendSnoop(d, a, SnpShared);
        else
          SendSnoop(d, a, SnpInvalid);
        end;
      end;
    end;

    ClearRequest(c, a);
  end;

end;

-- Collect snoop responses

ruleset d: Cache do

  rule "home snoop response"
    response[d].kind != NoResponse
  ==>
  var a: Address;
  begin
    a := response[d].address;
    if !(transaction[a].state = HomeSnoop & transaction[a].pending[d]) then
      error "snoop response without a snoop";
    end;
    transaction[a].pending[d] := false;

    switch response[d].kind
    case RspOwnedData:
      if transaction[a].kind != ReadShared then
        error "owned response to SnpInvalid";
      end;
      transaction[a].dataValid := true;
      transaction[a].data := response[d].data;
      -- A writeback of the responder can overtake this response. The
      -- responder stays owner only if the directory still records it.
      transaction[a].dataKept := IsOwner(a, d);
      cover !IsOwner(a, d) "owned response after the writeback";

    case RspShared:
      if IsOwner(a, d) then
        undefine directory[a].owner;
        directory[a].sharer[d] := true;
      end;

    case RspInvalidData:
      transaction[a].dataValid := true;
      transaction[a].data := response[d].data;
      transaction[a].dataKept := false;
      RemoveHolder(a, d);

    case RspInvalid:
      RemoveHolder(a, d);

    else
      error "unknown SRSP message";
    end;

    ClearResponse(d);
  end;

end;

-- Answer once every snoop has responded

function AnswerAllowed(a: Address; grant: LineState; fail: boolean): boolean;
var c: Cache;
begin
  c := transaction[a].requester;
  if transaction[a].kind = Upgrade & Holder(a, c) then
    return grant = M & !fail;
  elsif fail then
    return ERROR_FILLS & grant = S;
  elsif transaction[a].kind = ReadShared then
    return grant = S | (grant = E & !OtherHolder(a, c));
  else
    return grant = E | grant = M;
  end;
end;

ruleset a: Address; grant: LineState; fail: boolean do

  rule "home answer"
    transaction[a].state = HomeSnoop & AllResponded(a) & AnswerAllowed(a, grant, fail)
  ==>
  var c: Cache; value: Value; handoff: boolean;
  begin
    c := transaction[a].requester;
    handoff := transaction[a].dataValid & !transaction[a].dataKept;
    if transaction[a].dataValid then
      value := transaction[a].data;
    else
      value := memory[a];
    end;

    -- Grant an Upgrade to a holder and drop any handed-over data, because
    -- the requester's copy is the same
    if transaction[a].kind = Upgrade & Holder(a, c) then
      SetOnlyOwner(a, c);
      SendData(c, a, UpgradeGrant);
    else
      cover transaction[a].kind = Upgrade "Upgrade answered with a Fill";
      -- Write handed-over dirty data to memory unless granting M
      if handoff & (fail | grant != M) then
        WriteMemory(a, value);
      end;
      -- Record the grant now, not at the ACK, because the requester's
      -- writeback can overtake its ACK.
      if !fail then
        if grant = S then
          directory[a].sharer[c] := true;
        elsif transaction[a].kind = ReadShared then
          directory[a].owner := c;
        else
          SetOnlyOwner(a, c);
        end;
      end;
      SendData(c, a, Fill);
      dat[c][a].failed := fail;
      if !fail then
        dat[c][a].grant := grant;
        dat[c][a].data := value;
      end;
    end;

    -- Hold the address until the ACK
    transaction[a].state := HomeHold;
    undefine transaction[a].kind;
    undefine transaction[a].pending;
    undefine transaction[a].dataValid;
    undefine transaction[a].dataKept;
    undefine transaction[a].data;
  end;

end;

-- Release the address on its ACK

ruleset c: Cache; a: Address do

  rule "home ack"
    ack[c][a]
  ==>
  begin
    if !(transaction[a].state = HomeHold & transaction[a].requester = c) then
      error "ACK without an address held for it";
    end;
    ack[c][a] := false;
    FreeTransaction(a);
  end;

end;

-- Reset to I and idle

ruleset value: Value do
  startstate "reset"
  begin
    for c: Cache do
      for a: Address do
        InvalidateLine(c, a);
        ClearRequest(c, a);
        ClearData(c, a);
        ack[c][a] := false;
      end;
      FreeMshr(c);
      FreeVictim(c);
      ClearSnoop(c);
      ClearResponse(c);
    end;
    for a: Address do
      memory[a] := value;
      latest[a] := value;
      undefine directory[a].owner;
      for c: Cache do
        directory[a].sharer[c] := false;
      end;
      FreeTransaction(a);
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

invariant "every valid copy holds the latest value"
  forall a: Address do
    forall c: Cache do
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
       | (dat[c][a].kind = Fill & !dat[c][a].failed & dat[c][a].grant = M)
       | dat[c][a].kind = UpgradeGrant
       | (MshrFor(c, a) & mshr[c].state = MshrFilled & mshr[c].grant = M)
     end)
    | (transaction[a].state = HomeSnoop & transaction[a].dataValid & !transaction[a].dataKept);
end;

invariant "memory holds the latest value when no dirty copy exists"
  forall a: Address do
    DirtyCopyExists(a) | memory[a] = latest[a]
  end;

invariant "data in flight is the latest value"
  forall a: Address do
    forall c: Cache do
        ((VictimFor(c, a) & victim[c].state = VictimDirty & victim[c].live) -> victim[c].data = latest[a])
      & (((response[c].kind = RspOwnedData | response[c].kind = RspInvalidData)
          & response[c].address = a) -> response[c].data = latest[a])
      & ((dat[c][a].kind = Fill & !dat[c][a].failed) -> dat[c][a].data = latest[a])
      & ((MshrFor(c, a) & mshr[c].state = MshrFilled) -> mshr[c].data = latest[a])
    end
    & ((transaction[a].state = HomeSnoop & transaction[a].dataValid) -> transaction[a].data = latest[a])
  end;

-- Check that every entry can drain

ruleset c: Cache do
  liveness "MSHR retires" mshr[c].state = MshrIdle;
  liveness "victim entry frees" victim[c].state = VictimFree;
end;

ruleset a: Address do
  liveness "home goes idle" transaction[a].state = HomeIdle;
end;
