const
  LINE_COUNT: 2;         -- line addresses, all in one set and one tag bank
  MSHR_COUNT: 2;
  PB_SLOTS: 1;
  WAYS: 2;

  -- Decisions under check. Each is 1 in the design, and 0 gives the
  -- alternative that the note in doc/protocol_models.rst refutes.
  COMPARE_IN_FLIGHT: 1;        -- L0 sees the MSHR that L1 allocates in the same cycle
  COMPARE_MOVING_LINE: 1;      -- L0 sees lines written, moved or cleared in the same cycle
  SNOOP_SEES_MOVING_LINE: 1;   -- S1 cancels an install or promotion of its line in the same cycle
  FENCE_CLEARS_MOVING_LINE: 1; -- fence.i clears a line installed in the same cycle
  TAG_WRITE_BYPASS: 1;         -- a tag read in the cycle of a write to its row returns the new tag
  INSTALL_YIELDS_TO_READ: 1;   -- an install waits while L1 reads data from its way
  MERGE_SEES_LAST_BEAT: 1;     -- a merge in the cycle of RLAST is served from that beat
  MEMO_CLEAR_ON_INSTALL: 1;    -- install or promotion into the set clears the line memo
  MEMO_CLEAR_ON_SNOOP: 1;      -- an invalidating snoop to its line clears the line memo
  MEMO_CLEAR_WINS: 1;          -- a memo clear and a memo set in one cycle leave it clear

  -- Scope. ReadShared snoops (CRRESP.IsShared) are left out of the default
  -- run to keep it under five minutes.
  SHARED_SNOOPS: 0;

type
  Line: scalarset(LINE_COUNT);
  MshrId: scalarset(MSHR_COUNT);
  Way: scalarset(WAYS);
  Slot: scalarset(PB_SLOTS);
  Beats: 0..2;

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
    beats: Beats;
    demand: boolean;
    poison: boolean;
    stale: boolean;
  end;

  Kind: enum { K_FETCH, K_WALK, K_PROBE };
  ClientKind: enum { FETCH, WALK };
  ClientState: enum { C_IDLE, C_REQ, C_PIPE, C_WAIT };
  Client: record
    state: ClientState;
    line: Line;
    mshr: MshrId;
  end;

  -- where the L0 compare found the line
  Found: enum { F_MISS, F_WAY, F_PB, F_MSHR };
  Lookup: record
    valid: boolean;
    kind: Kind;
    line: Line;
    found: Found;
    way: Way;
    slot: Slot;
    mshr: MshrId;
  end;

  MemoKind: enum { MEMO_WAY, MEMO_MSHR };
  Memo: record
    valid: boolean;
    line: Line;
    kind: MemoKind;
    way: Way;
    mshr: MshrId;
  end;

  SnoopKind: enum { AC_INVALIDATE, AC_SHARED };
  Snoop: record
    valid: boolean;
    line: Line;
    kind: SnoopKind;
    tag_hit: boolean;    -- S0 tag read
    way: Way;
    shared: boolean;     -- CRRESP.IsShared, formed in S1
  end;

  IcState: enum { IC_IDLE, IC_PEND, IC_DATA, IC_RACK };
  IcRead: record
    state: IcState;
    line: Line;
    beats: Beats;
    stale: boolean;
  end;

  OtherState: enum { OM_I, OM_S, OM_U };
  TxnState: enum { T_IDLE, T_AC, T_SNOOP };
  Txn: record
    state: TxnState;
    line: Line;
    kind: SnoopKind;
  end;

  Event: enum { EV_NONE, EV_REDIRECT, EV_FENCE };
  Source: enum { SRC_NONE, SRC_FETCH, SRC_WALK, SRC_PROBE };

  -- holders and lookups as one value, so that a cycle can build its next state
  Holders: record
    ways: array [Way] of Holder;
    pb: array [Slot] of Holder;
    mshrs: array [MshrId] of Mshr;
  end;

var
  h: Holders;
  memo: Memo;
  l1: Lookup;
  s1: Snoop;
  s2: Snoop;
  clients: array [ClientKind] of Client;
  ic: array [MshrId] of IcRead;
  rack_valid: boolean;
  rack_id: MshrId;
  other: array [Line] of OtherState;
  txn: Txn;

-- HELPERS
function way_holds(x: Holders; a: Line): boolean;
begin
  return exists w: Way do x.ways[w].valid & x.ways[w].line = a end;
end;

function pb_holds(x: Holders; a: Line): boolean;
begin
  return exists s: Slot do x.pb[s].valid & x.pb[s].line = a end;
end;

function mshr_holds(x: Holders; a: Line): boolean;
begin
  return exists m: MshrId do x.mshrs[m].busy & x.mshrs[m].line = a end;
end;

function holder_count(a: Line): 0..(WAYS + PB_SLOTS + MSHR_COUNT);
var n: 0..(WAYS + PB_SLOTS + MSHR_COUNT);
begin
  n := 0;
  for w: Way do
    if h.ways[w].valid & h.ways[w].line = a then n := n + 1; end;
  end;
  for s: Slot do
    if h.pb[s].valid & h.pb[s].line = a then n := n + 1; end;
  end;
  for m: MshrId do
    if h.mshrs[m].busy & h.mshrs[m].line = a then n := n + 1; end;
  end;
  return n;
end;

function client_of(k: Kind): ClientKind;
begin
  if k = K_FETCH then return FETCH; else return WALK; end;
end;

procedure client_idle(k: ClientKind);
begin
  undefine clients[k];
  clients[k].state := C_IDLE;
end;

-- data handed to a requester must be its own line and current
procedure deliver(k: ClientKind; valid: boolean; a: Line; stale: boolean);
begin
  assert valid "data read from an empty holder";
  assert a = clients[k].line "data of another line delivered";
  assert !stale "stale data delivered";
  client_idle(k);
end;

-- a write by the other master or a fence.i makes every copy old
procedure mark_stale(a: Line; every: boolean);
begin
  for w: Way do
    if h.ways[w].valid & (every | h.ways[w].line = a) then h.ways[w].stale := true; end;
  end;
  for s: Slot do
    if h.pb[s].valid & (every | h.pb[s].line = a) then h.pb[s].stale := true; end;
  end;
  for m: MshrId do
    if h.mshrs[m].busy & h.mshrs[m].beats > 0 & (every | h.mshrs[m].line = a) then
      h.mshrs[m].stale := true;
    end;
    if ic[m].state = IC_DATA & (every | ic[m].line = a) then ic[m].stale := true; end;
  end;
end;

function line_busy_in_ic(a: Line): boolean;
begin
  return exists m: MshrId do
    (ic[m].state = IC_DATA | ic[m].state = IC_RACK) & ic[m].line = a
  end;
end;

-- CLIENTS AND INTERCONNECT (between clock edges)
ruleset k: ClientKind; a: Line do
  rule "client request"
    clients[k].state = C_IDLE
  ==>
  begin
    clients[k].state := C_REQ;
    clients[k].line := a;
  end;
end;

ruleset m: MshrId do
  rule "interconnect orders read"
    ic[m].state = IC_PEND
    & !(txn.state != T_IDLE & txn.line = ic[m].line)
    & !line_busy_in_ic(ic[m].line)
  ==>
  begin
    -- the other master is downgraded, to I when S would mean the same
    if other[ic[m].line] = OM_U then
      if SHARED_SNOOPS = 1 then other[ic[m].line] := OM_S; else other[ic[m].line] := OM_I; end;
    end;
    ic[m].state := IC_DATA;
    ic[m].beats := 2;
    ic[m].stale := false;
  end;
end;

ruleset a: Line; kind: SnoopKind do
  rule "other master starts a transaction"
    txn.state = T_IDLE & !line_busy_in_ic(a)
    & (kind = AC_INVALIDATE & other[a] != OM_U
       | SHARED_SNOOPS = 1 & kind = AC_SHARED & other[a] = OM_I)
  ==>
  begin
    txn.state := T_AC;
    txn.line := a;
    txn.kind := kind;
  end;
end;

ruleset a: Line do
  rule "other master writes its unique line"
    txn.state = T_IDLE & other[a] = OM_U
  ==>
  begin
    mark_stale(a, false);
  end;

  rule "other master evicts"
    txn.state = T_IDLE & other[a] != OM_I & SHARED_SNOOPS = 1
  ==>
  begin
    other[a] := OM_I;
  end;
end;

-- CLOCK CYCLE
-- Inputs of the cycle: src and probe_line (a new lookup at L0), take_ac,
-- beat and beat_id (an R beat), retire and retire_id, victim (way for an
-- install or promotion), alloc_id (MSHR for an L1 miss) and event.
ruleset src: Source; probe_line: Line; take_ac: boolean;
        beat: boolean; beat_id: MshrId; retire: boolean; retire_id: MshrId;
        victim: Way; alloc_id: MshrId; event: Event do
  rule "cycle"
    (src = SRC_NONE | src = SRC_PROBE
     | src = SRC_FETCH & clients[FETCH].state = C_REQ
     | src = SRC_WALK & clients[WALK].state = C_REQ)
    & (!take_ac | txn.state = T_AC & !s1.valid & !s2.valid)
    & (!beat | ic[beat_id].state = IC_DATA)
    & (!retire | h.mshrs[retire_id].busy & h.mshrs[retire_id].beats = 2)
    -- unused inputs are tied to one value, to avoid duplicate firings
    & (beat | beat_id = retire_id)
    & (retire | retire_id = alloc_id)
    & (l1.valid & l1.found = F_MISS | alloc_id = beat_id)
    & (src = SRC_PROBE | event = EV_FENCE | txn.state = T_IDLE | probe_line = txn.line)
    & (src = SRC_NONE | !take_ac & event = EV_NONE)
  ==>
  var
    pre: Holders;        -- flops at the start of the cycle
    post: Holders;       -- flops at the end of the cycle
    view: Holders;       -- what the L0 compare sees
    tags: Holders;       -- what a tag read returns
    pre_l1: Lookup;
    next_l1: Lookup;
    pre_s1: Snoop;
    pre_memo: Memo;
    kill: boolean;
    reading: boolean;    -- L1 reads data from a way or PB slot
    promote: boolean;    -- L1 fetch hit in the PB moves the line to the array
    promote_line: Line;
    promote_stale: boolean;
    retire_drop: boolean;
    install_way: boolean;
    install_pb: boolean;
    install_line: Line;
    install_stale: boolean;
    cancel_way: boolean;
    cancel_pb: boolean;
    allocated: boolean;
    last_beat: boolean;
    data_valid: boolean;
    data_line: Line;
    data_stale: boolean;
    l0_line: Line;
    l0_kind: Kind;
    memo_clear: boolean;
    memo_set: boolean;
    new_memo: Memo;
  begin
    pre := h;
    pre_l1 := l1;
    pre_s1 := s1;
    pre_memo := memo;
    kill := event != EV_NONE;
    reading := pre_l1.valid & !kill & pre_l1.kind != K_PROBE
               & (pre_l1.found = F_WAY | pre_l1.found = F_PB);
    promote := pre_l1.valid & !kill & pre_l1.kind = K_FETCH & pre_l1.found = F_PB;
    retire_drop := false;
    install_way := false;
    install_pb := false;
    cancel_way := false;
    cancel_pb := false;
    allocated := false;
    last_beat := false;
    memo_clear := kill;
    memo_set := false;
    undefine new_memo;
    undefine next_l1;
    next_l1.valid := false;

    -- RACK for the RLAST of the previous cycle
    if rack_valid then
      if ic[rack_id].state != IC_RACK then error "RACK for a read not at RLAST"; end;
      undefine ic[rack_id];
      ic[rack_id].state := IC_IDLE;
      undefine rack_id;
      rack_valid := false;
    end;

    -- RETIREMENT: one array write per cycle, promotion first
    if promote then
      promote_line := pre.pb[pre_l1.slot].line;
      promote_stale := pre.pb[pre_l1.slot].stale;
    end;
    if retire then
      alias m: retire_id do
        if pre.mshrs[m].poison then
          retire_drop := true;
        elsif pre.mshrs[m].demand then
          install_way := !promote
            & (INSTALL_YIELDS_TO_READ = 0
               | !(reading & pre_l1.found = F_WAY & pre_l1.way = victim));
        else
          install_pb := INSTALL_YIELDS_TO_READ = 0 | !(reading & pre_l1.found = F_PB);
        end;
        if install_way | install_pb then
          install_line := pre.mshrs[m].line;
          install_stale := pre.mshrs[m].stale;
        end;
        if retire_drop | install_way | install_pb then
          undefine h.mshrs[m];
          h.mshrs[m].busy := false;
        end;
      end;
    end;

    -- R BEAT
    if beat then
      alias m: beat_id do
        if !pre.mshrs[m].busy | pre.mshrs[m].beats = 2 | pre.mshrs[m].line != ic[m].line then
          error "R beat that no MSHR expects";
        end;
        h.mshrs[m].beats := pre.mshrs[m].beats + 1;
        h.mshrs[m].stale := ic[m].stale;
        ic[m].beats := ic[m].beats - 1;
        if ic[m].beats = 0 then
          last_beat := true;
          undefine ic[m].beats;
          ic[m].state := IC_RACK;
          rack_valid := true;
          rack_id := m;
          for k: ClientKind do
            if clients[k].state = C_WAIT & clients[k].mshr = m then
              deliver(k, true, pre.mshrs[m].line, ic[m].stale);
            end;
          end;
        end;
      end;
    end;

    -- L1: DATA READ FROM A WAY OR THE PB
    -- A read of a way or slot that is written in the same cycle returns the
    -- new line, the worst of what the RAM may return.
    if reading then
      if pre_l1.found = F_WAY then
        if install_way & victim = pre_l1.way then
          data_valid := true; data_line := install_line; data_stale := install_stale;
        else
          data_valid := pre.ways[pre_l1.way].valid;
          if data_valid then
            data_line := pre.ways[pre_l1.way].line;
            data_stale := pre.ways[pre_l1.way].stale;
          end;
        end;
      else
        if install_pb then
          data_valid := true; data_line := install_line; data_stale := install_stale;
        else
          data_valid := pre.pb[pre_l1.slot].valid;
          if data_valid then
            data_line := pre.pb[pre_l1.slot].line;
            data_stale := pre.pb[pre_l1.slot].stale;
          end;
        end;
      end;
      deliver(client_of(pre_l1.kind), data_valid, data_line, data_stale);
      if pre_l1.kind = K_FETCH then
        memo_set := true;
        new_memo.kind := MEMO_WAY;
        if pre_l1.found = F_WAY then new_memo.way := pre_l1.way; else new_memo.way := victim; end;
      end;
    end;

    -- L1: MERGE OR ALLOCATION
    if pre_l1.valid & !kill & pre_l1.found = F_MSHR then
      alias m: pre_l1.mshr do
        if !pre.mshrs[m].busy | pre.mshrs[m].line != pre_l1.line then
          error "merge into an MSHR that no longer holds the line";
        end;
        if pre_l1.kind != K_PROBE then
          if pre_l1.kind = K_FETCH then
            h.mshrs[m].demand := true;
            memo_set := true;
            new_memo.kind := MEMO_MSHR;
            new_memo.mshr := m;
          end;
          if pre.mshrs[m].beats = 2
             | (MERGE_SEES_LAST_BEAT = 1 & last_beat & beat_id = m) then
            if h.mshrs[m].busy then
              deliver(client_of(pre_l1.kind), true, pre.mshrs[m].line, h.mshrs[m].stale);
            else
              deliver(client_of(pre_l1.kind), true, pre.mshrs[m].line, pre.mshrs[m].stale);
            end;
          else
            clients[client_of(pre_l1.kind)].state := C_WAIT;
            clients[client_of(pre_l1.kind)].mshr := m;
          end;
        end;
      end;
    end;
    if pre_l1.valid & !kill & pre_l1.found = F_MISS then
      if !pre.mshrs[alloc_id].busy & ic[alloc_id].state != IC_IDLE then
        error "ARID reused before the RACK of its last read";
      end;
      if pre.mshrs[alloc_id].busy then
        -- no MSHR: demand and walk replay, a probe is dropped
        if pre_l1.kind != K_PROBE then
          clients[client_of(pre_l1.kind)].state := C_REQ;
        end;
      else
        allocated := true;
        undefine h.mshrs[alloc_id];
        h.mshrs[alloc_id].busy := true;
        h.mshrs[alloc_id].line := pre_l1.line;
        h.mshrs[alloc_id].beats := 0;
        h.mshrs[alloc_id].demand := pre_l1.kind = K_FETCH;
        h.mshrs[alloc_id].poison := false;
        h.mshrs[alloc_id].stale := false;
        ic[alloc_id].state := IC_PEND;
        ic[alloc_id].line := pre_l1.line;
        if pre_l1.kind != K_PROBE then
          clients[client_of(pre_l1.kind)].state := C_WAIT;
          clients[client_of(pre_l1.kind)].mshr := alloc_id;
        end;
        if pre_l1.kind = K_FETCH then
          memo_set := true;
          new_memo.kind := MEMO_MSHR;
          new_memo.mshr := alloc_id;
        end;
      end;
    end;
    if memo_set then
      new_memo.valid := true;
      new_memo.line := pre_l1.line;
    end;

    -- S1: SNOOP ACTION ON TAGS, PB, MSHRS AND THE MOVING LINES
    if pre_s1.valid then
      alias a: pre_s1.line do
        if pre_s1.kind = AC_INVALIDATE then
          if pre_s1.tag_hit & pre.ways[pre_s1.way].valid then
            undefine h.ways[pre_s1.way];
            h.ways[pre_s1.way].valid := false;
          end;
          for s: Slot do
            if pre.pb[s].valid & pre.pb[s].line = a then
              undefine h.pb[s];
              h.pb[s].valid := false;
            end;
          end;
          for m: MshrId do
            if h.mshrs[m].busy & pre.mshrs[m].busy & pre.mshrs[m].line = a then
              h.mshrs[m].poison := true;
            end;
          end;
          if SNOOP_SEES_MOVING_LINE = 1 then
            cancel_way := install_way & install_line = a | promote & promote_line = a;
            cancel_pb := install_pb & install_line = a;
          end;
          if MEMO_CLEAR_ON_SNOOP = 1 & pre_memo.valid & pre_memo.line = a then
            memo_clear := true;
          end;
          s1.shared := false;
        else
          s1.shared := (pre_s1.tag_hit & pre.ways[pre_s1.way].valid)
            | pb_holds(pre, a)
            | (exists m: MshrId do
                 pre.mshrs[m].busy & pre.mshrs[m].line = a & !pre.mshrs[m].poison
               end)
            | (SNOOP_SEES_MOVING_LINE = 1 & (install_way | install_pb) & install_line = a);
        end;
      end;
    end;

    -- INSTALL AND PROMOTION: the whole line in one write
    if pre_s1.valid & pre_s1.kind = AC_INVALIDATE
       & (install_way & !cancel_way | install_pb & !cancel_pb)
       & pre_s1.line = install_line then
      error "an MSHR poisoned in this cycle installs";
    end;
    if pre_s1.valid & pre_s1.kind = AC_INVALIDATE & promote & !cancel_way
       & pre_s1.line = promote_line then
      error "a PB line invalidated in this cycle is promoted";
    end;
    if promote then
      undefine h.pb[pre_l1.slot];
      h.pb[pre_l1.slot].valid := false;
      if cancel_way then
        undefine h.ways[victim];
        h.ways[victim].valid := false;
      else
        h.ways[victim].valid := true;
        h.ways[victim].line := promote_line;
        h.ways[victim].stale := promote_stale;
      end;
    end;
    if install_way then
      if cancel_way then
        undefine h.ways[victim];
        h.ways[victim].valid := false;
      else
        h.ways[victim].valid := true;
        h.ways[victim].line := install_line;
        h.ways[victim].stale := install_stale;
      end;
    end;
    if install_pb then
      for s: Slot do
        if cancel_pb then
          undefine h.pb[s];
          h.pb[s].valid := false;
        else
          h.pb[s].valid := true;
          h.pb[s].line := install_line;
          h.pb[s].stale := install_stale;
        end;
      end;
    end;
    if MEMO_CLEAR_ON_INSTALL = 1 then
      if promote | install_way then memo_clear := true; end;
      -- a retirement of the memo line to the PB or to nowhere clears it too
      if (retire_drop | install_pb)
         & (pre_memo.valid & pre_memo.line = pre.mshrs[retire_id].line
            | memo_set & new_memo.line = pre.mshrs[retire_id].line) then
        memo_clear := true;
      end;
    end;

    -- FENCE.I: clear valid bits and PB, poison every MSHR
    if event = EV_FENCE then
      for w: Way do
        if FENCE_CLEARS_MOVING_LINE = 1 | !((install_way | promote) & w = victim) then
          undefine h.ways[w];
          h.ways[w].valid := false;
        end;
      end;
      for s: Slot do
        if FENCE_CLEARS_MOVING_LINE = 1 | !install_pb then
          undefine h.pb[s];
          h.pb[s].valid := false;
        end;
      end;
      for m: MshrId do
        if h.mshrs[m].busy then h.mshrs[m].poison := true; end;
      end;
    end;
    if kill then
      for k: ClientKind do client_idle(k); end;
    end;

    post := h;

    -- L0: PB, MSHR and memo compare, tag read, for the lookup accepted now.
    -- A snoop accepted in this cycle takes the tag read port.
    if src != SRC_NONE & !kill & !take_ac then
      if src = SRC_FETCH then
        l0_kind := K_FETCH; l0_line := clients[FETCH].line;
      elsif src = SRC_WALK then
        l0_kind := K_WALK; l0_line := clients[WALK].line;
      else
        l0_kind := K_PROBE; l0_line := probe_line;
      end;
      if COMPARE_MOVING_LINE = 1 then view := post; else view := pre; end;
      if COMPARE_IN_FLIGHT = 1 & allocated then
        view.mshrs[alloc_id] := post.mshrs[alloc_id];
      end;
      if COMPARE_IN_FLIGHT = 0 & allocated & COMPARE_MOVING_LINE = 1 then
        view.mshrs[alloc_id] := pre.mshrs[alloc_id];
      end;
      if TAG_WRITE_BYPASS = 1 then tags := post; else tags := pre; end;
      -- valid bits are flops, so the tag compare uses the view of them
      for w: Way do
        tags.ways[w].valid := tags.ways[w].valid & view.ways[w].valid;
      end;

      next_l1.valid := true;
      next_l1.kind := l0_kind;
      next_l1.line := l0_line;
      next_l1.found := F_MISS;
      -- the memo compare sees the clears of this cycle
      if l0_kind = K_FETCH & pre_memo.valid & pre_memo.line = l0_line
         & !(COMPARE_MOVING_LINE = 1 & memo_clear) then
        -- a later chunk of the memo line skips the tag read
        if pre_memo.kind = MEMO_WAY then
          next_l1.found := F_WAY;
          next_l1.way := pre_memo.way;
        else
          next_l1.found := F_MSHR;
          next_l1.mshr := pre_memo.mshr;
        end;
      else
        for s: Slot do
          if view.pb[s].valid & view.pb[s].line = l0_line then
            next_l1.found := F_PB;
            next_l1.slot := s;
          end;
        end;
        for m: MshrId do
          if view.mshrs[m].busy & view.mshrs[m].line = l0_line then
            next_l1.found := F_MSHR;
            next_l1.mshr := m;
          end;
        end;
        if next_l1.found = F_MISS then
          for w: Way do
            if tags.ways[w].valid & tags.ways[w].line = l0_line then
              next_l1.found := F_WAY;
              next_l1.way := w;
            end;
          end;
        end;
      end;

      if next_l1.found = F_WAY & !(l0_kind = K_FETCH & pre_memo.valid & pre_memo.line = l0_line) then
        assert !view.ways[next_l1.way].stale "lookup issued after the CR hits the line";
      end;
      if next_l1.found = F_PB then
        assert !view.pb[next_l1.slot].stale "lookup issued after the CR hits the line";
      end;
      if next_l1.found = F_MSHR & view.mshrs[next_l1.mshr].poison then
        -- a poisoned MSHR takes no merge: demand and walk wait, a probe is dropped
        undefine next_l1;
        next_l1.valid := false;
      elsif next_l1.found = F_MISS & l0_kind = K_PROBE
            & !(exists m: MshrId do !post.mshrs[m].busy end) then
        -- a probe with no free MSHR is dropped, and the PFE probes again
        undefine next_l1;
        next_l1.valid := false;
      elsif l0_kind != K_PROBE then
        clients[client_of(l0_kind)].state := C_PIPE;
      end;
      if next_l1.valid then
        if next_l1.found != F_WAY then undefine next_l1.way; end;
        if next_l1.found != F_PB then undefine next_l1.slot; end;
        if next_l1.found != F_MSHR then undefine next_l1.mshr; end;
      end;
    end;
    l1 := next_l1;

    -- SNOOP PIPELINE: S2 answers on CR, S1 moves on, S0 reads the tags
    if s2.valid then
      if s2.kind = AC_INVALIDATE then
        other[s2.line] := OM_U;
        mark_stale(s2.line, false);
      elsif s2.shared then
        other[s2.line] := OM_S;
      else
        other[s2.line] := OM_U;
      end;
      undefine txn;
      txn.state := T_IDLE;
    end;
    s2 := s1;
    undefine s1;
    s1.valid := false;
    if take_ac then
      s1.valid := true;
      s1.line := txn.line;
      s1.kind := txn.kind;
      s1.tag_hit := false;
      if TAG_WRITE_BYPASS = 1 then tags := post; else tags := pre; end;
      for w: Way do
        if tags.ways[w].valid & tags.ways[w].line = txn.line then
          s1.tag_hit := true;
          s1.way := w;
        end;
      end;
      txn.state := T_SNOOP;
    end;

    -- LINE MEMO: a clear in the same cycle wins over a set
    if memo_clear & !(MEMO_CLEAR_WINS = 0 & memo_set) then
      undefine memo;
      memo.valid := false;
    elsif memo_set then
      memo := new_memo;
      if memo.kind = MEMO_WAY then undefine memo.mshr; else undefine memo.way; end;
    end;

    if event = EV_FENCE then mark_stale(probe_line, true); end;
  end;
end;

startstate
begin
  for w: Way do undefine h.ways[w]; h.ways[w].valid := false; end;
  for s: Slot do undefine h.pb[s]; h.pb[s].valid := false; end;
  for m: MshrId do
    undefine h.mshrs[m];
    h.mshrs[m].busy := false;
    undefine ic[m];
    ic[m].state := IC_IDLE;
  end;
  undefine memo;
  memo.valid := false;
  undefine l1;
  l1.valid := false;
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.valid := false;
  for k: ClientKind do undefine clients[k]; clients[k].state := C_IDLE; end;
  undefine rack_id;
  rack_valid := false;
  for a: Line do other[a] := OM_I; end;
  undefine txn;
  txn.state := T_IDLE;
end;

-- PROPERTIES
invariant "a line has at most one holder"
  forall a: Line do holder_count(a) <= 1 end;

invariant "no stale line in the array or PB"
  forall w: Way do !(h.ways[w].valid & h.ways[w].stale) end
  & forall s: Slot do !(h.pb[s].valid & h.pb[s].stale) end;

invariant "a waiting requester has a live MSHR of its line"
  forall k: ClientKind do
    clients[k].state != C_WAIT
    | (h.mshrs[clients[k].mshr].busy & h.mshrs[clients[k].mshr].line = clients[k].line
       & h.mshrs[clients[k].mshr].beats < 2)
  end;

invariant "the line memo names a holder of its line"
  !memo.valid
  | (memo.kind = MEMO_WAY & h.ways[memo.way].valid & h.ways[memo.way].line = memo.line)
  | (memo.kind = MEMO_MSHR & h.mshrs[memo.mshr].busy & h.mshrs[memo.mshr].line = memo.line);

liveness "the IFU drains"
  forall m: MshrId do !h.mshrs[m].busy end
  & forall k: ClientKind do clients[k].state = C_IDLE end
  & !l1.valid;
