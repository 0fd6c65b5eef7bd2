const
  LINE_COUNT: 2;         -- line addresses, all in one set
  MSHR_COUNT: 2;
  PB_SLOTS: 1;
  WAYS: 2;

  -- Decisions under check. Each is 1 in the design, and 0 gives the
  -- alternative that the note in doc/protocol_models.rst refutes.
  HELD_COUNTS_MSHR: 1;   -- CRRESP.IsShared counts a live MSHR of the line
  POISON_ON_SNOOP: 1;    -- an invalidating snoop poisons an MSHR of the line
  POISON_BLOCKS_LOOKUP: 1; -- a lookup that meets a poisoned MSHR waits for it

  -- Interconnect behaviour that the IFU relies on. 0 lets the interconnect
  -- snoop a line between its R data and the RACK.
  SNOOP_WAITS_FOR_RACK: 1;

type
  Line: scalarset(LINE_COUNT);
  MshrId: scalarset(MSHR_COUNT);
  Way: scalarset(WAYS);
  Slot: scalarset(PB_SLOTS);
  Beats: 0..2;
  QueueIndex: 0..MSHR_COUNT - 1;
  QueueCount: 0..MSHR_COUNT;

  -- stale is a checker field: a write by the other master, or a fence.i,
  -- has completed since these bytes were read from memory
  Holder: record
    valid: boolean;
    line: Line;
    stale: boolean;
  end;

  Mshr: record
    busy: boolean;
    line: Line;
    beats: Beats;          -- R beats received
    demand: boolean;       -- a fetch joined, so the line goes to the array
    poison: boolean;
    errored: boolean;
    stale: boolean;
  end;

  ClientKind: enum { FETCH, WALK };
  ClientState: enum { C_IDLE, C_LOOKUP, C_WAIT };
  Client: record
    state: ClientState;
    line: Line;
    mshr: MshrId;
  end;

  -- interconnect view of one ARID
  IcState: enum { IC_IDLE, IC_PEND, IC_DATA, IC_RACK };
  IcRead: record
    state: IcState;
    line: Line;
    beats: Beats;          -- beats still to send
    stale: boolean;
    errored: boolean;
  end;

  ArMessage: record
    valid: boolean;
    line: Line;
  end;

  -- the other master, one coherence transaction at a time
  OtherState: enum { OM_I, OM_S, OM_U };
  SnoopKind: enum { AC_INVALIDATE, AC_SHARED };
  TxnState: enum { T_IDLE, T_AC, T_CR };
  Txn: record
    state: TxnState;
    line: Line;
    kind: SnoopKind;
    shared: boolean;       -- CRRESP.IsShared
  end;

var
  ways: array [Way] of Holder;
  pb: array [Slot] of Holder;
  mshrs: array [MshrId] of Mshr;
  clients: array [ClientKind] of Client;

  ar: array [MshrId] of ArMessage;
  ic: array [MshrId] of IcRead;
  rlast_order: array [QueueIndex] of MshrId;   -- reads in RLAST order
  rlast_count: QueueCount;
  rack_in_flight: QueueCount;

  other: array [Line] of OtherState;
  txn: Txn;

-- HOLDER LOOKUP
function array_hit(a: Line): boolean;
begin
  return exists w: Way do ways[w].valid & ways[w].line = a end;
end;

function pb_hit(a: Line): boolean;
begin
  return exists s: Slot do pb[s].valid & pb[s].line = a end;
end;

function mshr_hit(a: Line): boolean;
begin
  return exists m: MshrId do mshrs[m].busy & mshrs[m].line = a end;
end;

function holder_count(a: Line): 0..(WAYS + PB_SLOTS + MSHR_COUNT);
var n: 0..(WAYS + PB_SLOTS + MSHR_COUNT);
begin
  n := 0;
  for w: Way do
    if ways[w].valid & ways[w].line = a then n := n + 1; end;
  end;
  for s: Slot do
    if pb[s].valid & pb[s].line = a then n := n + 1; end;
  end;
  for m: MshrId do
    if mshrs[m].busy & mshrs[m].line = a then n := n + 1; end;
  end;
  return n;
end;

function snoop_held(a: Line): boolean;
begin
  return array_hit(a) | pb_hit(a)
    | (HELD_COUNTS_MSHR = 1
       & exists m: MshrId do
           mshrs[m].busy & mshrs[m].line = a & !mshrs[m].poison
         end);
end;

-- CLIENTS
procedure deliver(k: ClientKind; stale: boolean; faulted: boolean);
begin
  if !faulted then
    assert !stale "stale data delivered";
  end;
  undefine clients[k];
  clients[k].state := C_IDLE;
end;

procedure free_mshr(m: MshrId);
begin
  undefine mshrs[m];
  mshrs[m].busy := false;
end;

procedure allocate(m: MshrId; a: Line);
begin
  assert !mshrs[m].busy "allocation of a busy MSHR";
  assert !ar[m].valid "AR with this ID still in the channel";
  undefine mshrs[m];
  mshrs[m].busy := true;
  mshrs[m].line := a;
  mshrs[m].beats := 0;
  mshrs[m].demand := false;
  mshrs[m].poison := false;
  mshrs[m].errored := false;
  mshrs[m].stale := false;
  ar[m].valid := true;
  ar[m].line := a;
end;

-- a write by the other master, or a fence.i, makes copies old
procedure mark_stale(a: Line; every: boolean);
begin
  for w: Way do
    if ways[w].valid then
      if every | ways[w].line = a then ways[w].stale := true; end;
    end;
  end;
  for s: Slot do
    if pb[s].valid then
      if every | pb[s].line = a then pb[s].stale := true; end;
    end;
  end;
  for m: MshrId do
    if mshrs[m].busy & mshrs[m].beats > 0 then
      if every | mshrs[m].line = a then mshrs[m].stale := true; end;
    end;
    if ic[m].state = IC_DATA then
      if every | ic[m].line = a then ic[m].stale := true; end;
    end;
  end;
end;

-- REQUESTS
ruleset k: ClientKind; a: Line do
  rule "client request"
    clients[k].state = C_IDLE
  ==>
  begin
    clients[k].state := C_LOOKUP;
    clients[k].line := a;
  end;
end;

-- a redirect or walk abort leaves the MSHR to finish alone
ruleset k: ClientKind do
  rule "client abandons"
    clients[k].state != C_IDLE
  ==>
  begin
    undefine clients[k];
    clients[k].state := C_IDLE;
  end;
end;

ruleset k: ClientKind do
  rule "lookup hits array"
    clients[k].state = C_LOOKUP & array_hit(clients[k].line)
  ==>
  var stale: boolean;
  begin
    for w: Way do
      if ways[w].valid & ways[w].line = clients[k].line then
        stale := ways[w].stale;
      end;
    end;
    deliver(k, stale, false);
  end;
end;

ruleset s: Slot do
  rule "walk lookup hits PB"
    clients[WALK].state = C_LOOKUP & pb[s].valid & pb[s].line = clients[WALK].line
  ==>
  begin
    deliver(WALK, pb[s].stale, false);
  end;
end;

-- fetch hit in the PB promotes the line over any victim way
ruleset s: Slot; w: Way do
  rule "fetch lookup hits PB and promotes"
    clients[FETCH].state = C_LOOKUP & pb[s].valid & pb[s].line = clients[FETCH].line
  ==>
  begin
    deliver(FETCH, pb[s].stale, false);
    ways[w] := pb[s];
    undefine pb[s];
    pb[s].valid := false;
  end;
end;

ruleset k: ClientKind; m: MshrId do
  rule "lookup merges into MSHR"
    clients[k].state = C_LOOKUP & !array_hit(clients[k].line) & !pb_hit(clients[k].line)
    & mshrs[m].busy & mshrs[m].line = clients[k].line
    & (!mshrs[m].poison | POISON_BLOCKS_LOOKUP = 0)
  ==>
  begin
    if k = FETCH then mshrs[m].demand := true; end;
    if mshrs[m].beats = 2 then
      deliver(k, mshrs[m].stale, mshrs[m].errored);
    else
      clients[k].state := C_WAIT;
      clients[k].mshr := m;
    end;
  end;
end;

-- a lookup that meets only a poisoned MSHR may allocate when the rule is off
ruleset k: ClientKind; m: MshrId do
  rule "lookup misses and allocates"
    clients[k].state = C_LOOKUP & !array_hit(clients[k].line) & !pb_hit(clients[k].line)
    & !mshrs[m].busy
    & (!mshr_hit(clients[k].line)
       | (POISON_BLOCKS_LOOKUP = 0
          & forall n: MshrId do
              !(mshrs[n].busy & mshrs[n].line = clients[k].line) | mshrs[n].poison
            end))
  ==>
  begin
    allocate(m, clients[k].line);
    if k = FETCH then mshrs[m].demand := true; end;
    clients[k].state := C_WAIT;
    clients[k].mshr := m;
  end;
end;

ruleset a: Line; m: MshrId do
  rule "prefetch probe misses and allocates"
    !array_hit(a) & !pb_hit(a) & !mshr_hit(a) & !mshrs[m].busy
  ==>
  begin
    allocate(m, a);
  end;
end;

-- FENCE.I
rule "fence.i"
  true
==>
var any_line: Line;
begin
  undefine any_line;
  mark_stale(any_line, true);
  for w: Way do
    undefine ways[w];
    ways[w].valid := false;
  end;
  for s: Slot do
    undefine pb[s];
    pb[s].valid := false;
  end;
  for m: MshrId do
    if mshrs[m].busy then mshrs[m].poison := true; end;
  end;
  for k: ClientKind do
    undefine clients[k];
    clients[k].state := C_IDLE;
  end;
end;

-- RETIREMENT
ruleset m: MshrId do
  rule "retire poisoned or errored MSHR"
    mshrs[m].busy & mshrs[m].beats = 2 & (mshrs[m].poison | mshrs[m].errored)
  ==>
  begin
    free_mshr(m);
  end;
end;

ruleset m: MshrId; w: Way do
  rule "retire MSHR into the array"
    mshrs[m].busy & mshrs[m].beats = 2 & !mshrs[m].poison & !mshrs[m].errored
    & mshrs[m].demand
  ==>
  begin
    ways[w].valid := true;
    ways[w].line := mshrs[m].line;
    ways[w].stale := mshrs[m].stale;
    free_mshr(m);
  end;
end;

ruleset m: MshrId; s: Slot do
  rule "retire MSHR into the PB"
    mshrs[m].busy & mshrs[m].beats = 2 & !mshrs[m].poison & !mshrs[m].errored
    & !mshrs[m].demand
  ==>
  begin
    pb[s].valid := true;
    pb[s].line := mshrs[m].line;
    pb[s].stale := mshrs[m].stale;
    free_mshr(m);
  end;
end;

-- INTERCONNECT: READS
ruleset m: MshrId do
  rule "interconnect accepts AR"
    ar[m].valid & ic[m].state = IC_IDLE
  ==>
  begin
    for n: MshrId do
      if n != m & ic[n].state != IC_IDLE & ic[n].state != IC_RACK
         & ic[n].line = ar[m].line then
        error "two reads of one line outstanding";
      end;
    end;
    ic[m].state := IC_PEND;
    ic[m].line := ar[m].line;
    undefine ar[m];
    ar[m].valid := false;
  end;
end;

-- the read is ordered here, after any earlier transaction to the line
ruleset m: MshrId; e: boolean do
  rule "interconnect serves read"
    ic[m].state = IC_PEND
    & !(txn.state != T_IDLE & txn.line = ic[m].line)
    & !(exists n: MshrId do
          n != m & (ic[n].state = IC_DATA | ic[n].state = IC_RACK)
          & ic[n].line = ic[m].line
        end)
  ==>
  begin
    if other[ic[m].line] = OM_U then other[ic[m].line] := OM_S; end;
    ic[m].state := IC_DATA;
    ic[m].beats := 2;
    ic[m].stale := false;
    ic[m].errored := e;
  end;
end;

ruleset m: MshrId do
  rule "R beat"
    ic[m].state = IC_DATA
  ==>
  begin
    if !mshrs[m].busy | mshrs[m].beats = 2 | mshrs[m].line != ic[m].line then
      error "R beat that no MSHR expects";
    end;
    mshrs[m].beats := mshrs[m].beats + 1;
    mshrs[m].stale := ic[m].stale;
    mshrs[m].errored := mshrs[m].errored | ic[m].errored;
    ic[m].beats := ic[m].beats - 1;
    if ic[m].beats = 0 then
      -- RLAST: the IFU sends RACK and hands the line to its waiters
      ic[m].state := IC_RACK;
      rlast_order[rlast_count] := m;
      rlast_count := rlast_count + 1;
      rack_in_flight := rack_in_flight + 1;
      for k: ClientKind do
        if clients[k].state = C_WAIT & clients[k].mshr = m then
          deliver(k, mshrs[m].stale, mshrs[m].errored);
        end;
      end;
    end;
  end;
end;

rule "interconnect takes RACK"
  rack_in_flight > 0
==>
var m: MshrId;
begin
  if rlast_count = 0 then error "RACK with no read to acknowledge"; end;
  m := rlast_order[0];
  if ic[m].state != IC_RACK then error "RACK for a read not at RLAST"; end;
  undefine ic[m];
  ic[m].state := IC_IDLE;
  for i: QueueIndex do
    if i < rlast_count - 1 then rlast_order[i] := rlast_order[i + 1]; end;
  end;
  undefine rlast_order[rlast_count - 1];
  rlast_count := rlast_count - 1;
  rack_in_flight := rack_in_flight - 1;
end;

-- INTERCONNECT: THE OTHER MASTER
-- a coherence transaction is not started while a read of the line has
-- returned data and has no RACK yet
function line_busy_in_ic(a: Line): boolean;
begin
  return SNOOP_WAITS_FOR_RACK = 1
    & exists m: MshrId do
        (ic[m].state = IC_DATA | ic[m].state = IC_RACK) & ic[m].line = a
      end;
end;

ruleset a: Line do
  rule "other master starts a write (invalidating snoop)"
    txn.state = T_IDLE & other[a] != OM_U & !line_busy_in_ic(a)
  ==>
  begin
    txn.state := T_AC;
    txn.line := a;
    txn.kind := AC_INVALIDATE;
  end;

  rule "other master reads (ReadShared snoop)"
    txn.state = T_IDLE & other[a] = OM_I & !line_busy_in_ic(a)
  ==>
  begin
    txn.state := T_AC;
    txn.line := a;
    txn.kind := AC_SHARED;
  end;

  rule "other master writes its unique line"
    txn.state = T_IDLE & other[a] = OM_U
  ==>
  begin
    mark_stale(a, false);
  end;

  rule "other master evicts"
    txn.state = T_IDLE & other[a] != OM_I
  ==>
  begin
    other[a] := OM_I;
  end;
end;

-- IFU SNOOP: lookup of tags, PB and MSHRs, then CR
rule "IFU answers AC"
  txn.state = T_AC
==>
var a: Line;
begin
  a := txn.line;
  if txn.kind = AC_INVALIDATE then
    for w: Way do
      if ways[w].valid & ways[w].line = a then
        undefine ways[w];
        ways[w].valid := false;
      end;
    end;
    for s: Slot do
      if pb[s].valid & pb[s].line = a then
        undefine pb[s];
        pb[s].valid := false;
      end;
    end;
    if POISON_ON_SNOOP = 1 then
      for m: MshrId do
        if mshrs[m].busy & mshrs[m].line = a then mshrs[m].poison := true; end;
      end;
    end;
    txn.shared := false;
  else
    txn.shared := snoop_held(a);
  end;
  txn.state := T_CR;
end;

rule "other master takes CR"
  txn.state = T_CR
==>
begin
  if txn.kind = AC_INVALIDATE then
    other[txn.line] := OM_U;
    mark_stale(txn.line, false);
  elsif txn.shared then
    other[txn.line] := OM_S;
  else
    other[txn.line] := OM_U;
  end;
  undefine txn;
  txn.state := T_IDLE;
end;

startstate
begin
  for w: Way do undefine ways[w]; ways[w].valid := false; end;
  for s: Slot do undefine pb[s]; pb[s].valid := false; end;
  for m: MshrId do
    undefine mshrs[m];
    mshrs[m].busy := false;
    undefine ar[m];
    ar[m].valid := false;
    undefine ic[m];
    ic[m].state := IC_IDLE;
  end;
  for k: ClientKind do undefine clients[k]; clients[k].state := C_IDLE; end;
  undefine rlast_order;
  rlast_count := 0;
  rack_in_flight := 0;
  for a: Line do other[a] := OM_I; end;
  undefine txn;
  txn.state := T_IDLE;
end;

-- PROPERTIES
invariant "a line has at most one holder"
  forall a: Line do holder_count(a) <= 1 end;

invariant "no stale line in the array or PB after its snoop"
  forall w: Way do !(ways[w].valid & ways[w].stale) end
  & forall s: Slot do !(pb[s].valid & pb[s].stale) end;

invariant "no requester waits on a complete MSHR"
  forall k: ClientKind do
    !(clients[k].state = C_WAIT & mshrs[clients[k].mshr].beats = 2)
  end;

invariant "RACK count matches reads at RLAST"
  rack_in_flight = rlast_count;

liveness "the IFU drains"
  forall m: MshrId do !mshrs[m].busy end
  & forall k: ClientKind do clients[k].state = C_IDLE end;
