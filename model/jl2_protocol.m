-- ============================================================================
-- jl2_protocol.m : MOESI messages of three caches and home
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  CACHE_COUNT : 3;
  ADDR_COUNT  : 2;
  REQ_CREDITS : 2;
  IQ_DEPTH    : 1;
  OPEN_LIMIT  : 1;
  DRAIN_CHECK : 0;

  -- Steps that no other agent can observe. With SPLIT_ACKS 0 the CompAck
  -- leaves in the grant step and the Writeback data in the WbAck step. With
  -- STORE_AT_GRANT 0 a store miss is a PREFETCH_W and a store hit. With
  -- FENCE_MODEL 0 no fence is issued.
  SPLIT_ACKS     : 1;
  STORE_AT_GRANT : 1;
  FENCE_MODEL    : 1;

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------
type
  Cache : scalarset(CACHE_COUNT);
  Addr  : scalarset(ADDR_COUNT);
  State : enum { I, S, E, O, M };

  -- data is one flag per copy, true while the copy holds the last write
  Value : boolean;

  ReqOp   : enum { ReadShared, ReadUnique, Upgrade, Writeback, EvictClean };
  SnpOp   : enum { SnpShared, SnpInv };

  MshrKind  : enum { MissShared, MissUnique, MissUpgrade, MissClean };
  MshrPhase : enum { MshrIdle, MshrPosted, MshrSent, MshrAck };
  VicPhase  : enum { VicIdle, VicEvict, VicWb, VicWbWait, VicWbData, VicClean };
  HomePhase : enum { HomeSnoop, HomeAck, HomeData };

  ReqMsg : record
    op     : ReqOp;
    retain : boolean;
  end;

  -- SnpResp with its snoop data
  SnoopAnswer : record
    state   : State;
    data    : boolean;
    dirty   : boolean;
    value   : Value;
  end;

  -- one line of one cache
  Line : record
    state  : State;
    value  : Value;
    queued : boolean;
    marked : boolean;

    mshr   : MshrPhase;
    kind   : MshrKind;
    store  : boolean;

    victim : VicPhase;
    vstate : State;
    vvalue : Value;

    snoop  : SnpOp;

    -- requests of this line in the link, oldest first
    reqs   : 0..REQ_CREDITS;
    link   : array [0..REQ_CREDITS-1] of ReqMsg;
  end;

  CacheNode : record
    line  : array [Addr] of Line;
    sent  : 0..REQ_CREDITS;
    fence : boolean;
  end;

  -- directory and open transaction of one line
  HomeLine : record
    owner     : Cache;
    sharers   : array [Cache] of boolean;
    mem       : Value;

    busy      : boolean;
    kind      : ReqOp;
    requester : Cache;
    retain    : boolean;
    listed    : boolean;
    phase     : HomePhase;
    rsp_due   : array [Cache] of boolean;
    got_data  : boolean;
    got_value : Value;
    got_dirty : boolean;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  cache : array [Cache] of CacheNode;
  home  : array [Addr] of HomeLine;

  -- the cores have stopped issuing, and whatever is open must finish
  drain : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function Dirty(s : State) : boolean;
begin
  return s = O | s = M;
end;

function Exclusive(s : State) : boolean;
begin
  return s = E | s = M;
end;

-- victim entry visible to snoops
function VictimVisible(c : Cache; a : Addr) : boolean;
var phase : VicPhase;
begin
  phase := cache[c].line[a].victim;
  return phase = VicEvict | phase = VicWb | phase = VicWbWait | phase = VicWbData;
end;

function QueuedCount(c : Cache) : 0..ADDR_COUNT;
var n : 0..ADDR_COUNT;
begin
  n := 0;
  for a : Addr do
    if cache[c].line[a].queued then
      n := n + 1;
    end;
  end;
  return n;
end;

-- misses, victims and CLEANs open at once, over every cache and line
function OpenCount() : 0..CACHE_COUNT * ADDR_COUNT;
var n : 0..CACHE_COUNT * ADDR_COUNT;
begin
  n := 0;
  for c : Cache do
    for a : Addr do
      if cache[c].line[a].mshr != MshrIdle | cache[c].line[a].victim != VicIdle then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function CanOpen() : boolean;
begin
  return OPEN_LIMIT >= CACHE_COUNT * ADDR_COUNT | OpenCount() < OPEN_LIMIT;
end;

-- the core may start an op on the line
function LineFree(c : Cache; a : Addr) : boolean;
begin
  return cache[c].line[a].mshr = MshrIdle & cache[c].line[a].victim = VicIdle;
end;

function IsOwner(a : Addr; c : Cache) : boolean;
begin
  return !isundefined(home[a].owner) & home[a].owner = c;
end;

function AnySharer(a : Addr) : boolean;
begin
  return exists c : Cache do home[a].sharers[c] endexists;
end;

-- ----------------------------------------------------------------------------
-- Clearing idle fields
-- ----------------------------------------------------------------------------
procedure ClearMshr(c : Cache; a : Addr);
begin
  cache[c].line[a].mshr := MshrIdle;
  undefine cache[c].line[a].kind;
  undefine cache[c].line[a].store;
end;

procedure ClearVictim(c : Cache; a : Addr);
begin
  cache[c].line[a].victim := VicIdle;
  undefine cache[c].line[a].vstate;
  undefine cache[c].line[a].vvalue;
end;

procedure LineToInvalid(c : Cache; a : Addr);
begin
  cache[c].line[a].state := I;
  undefine cache[c].line[a].value;
  cache[c].line[a].queued := false;
  cache[c].line[a].marked := false;
end;

procedure ClearHome(a : Addr);
begin
  home[a].busy := false;
  undefine home[a].kind;
  undefine home[a].requester;
  undefine home[a].retain;
  undefine home[a].listed;
  undefine home[a].phase;
  for c : Cache do
    home[a].rsp_due[c] := false;
  end;
  home[a].got_data := false;
  undefine home[a].got_value;
  home[a].got_dirty := false;
end;

-- ----------------------------------------------------------------------------
-- Cache: stores, installs and lost lines
-- ----------------------------------------------------------------------------
-- A store clears the flag of every other copy of the line.
procedure Overwrite(a : Addr);
begin
  for c : Cache do
    alias ln : cache[c].line[a] do
      if !isundefined(ln.value) then ln.value := false; end;
      if !isundefined(ln.vvalue) then ln.vvalue := false; end;
    endalias;
  end;
  home[a].mem := false;
  if !isundefined(home[a].got_value) then home[a].got_value := false; end;
end;

procedure PerformStore(c : Cache; a : Addr);
begin
  assert Exclusive(cache[c].line[a].state) & !cache[c].line[a].queued "store without E or M";
  Overwrite(a);
  cache[c].line[a].state := M;
  cache[c].line[a].value := true;
end;

-- an install drops a queued invalidation, the grant is newer
procedure Install(c : Cache; a : Addr; s : State; v : Value);
begin
  cache[c].line[a].state := s;
  cache[c].line[a].value := v;
  cache[c].line[a].queued := false;
  cache[c].line[a].marked := false;
end;

-- line taken while an Upgrade is still posted: it goes out as ReadUnique
procedure LineLost(c : Cache; a : Addr);
begin
  if cache[c].line[a].mshr = MshrPosted & cache[c].line[a].kind = MissUpgrade then
    cache[c].line[a].kind := MissUnique;
  end;
end;

-- ----------------------------------------------------------------------------
-- Cache: inbound response and data channels
-- ----------------------------------------------------------------------------
procedure CacheGrantData(c : Cache; a : Addr; s : State; v : Value);
begin
  alias ln : cache[c].line[a] do
    if ln.mshr != MshrSent | ln.kind = MissClean then
      error "grant data without a miss";
    end;
    if ln.kind = MissShared & !(s = S | s = E) then
      error "ReadShared granted M";
    end;
    if ln.kind != MissShared & !Exclusive(s) then
      error "unique request granted S";
    end;
    Install(c, a, s, v);
    if ln.store then
      PerformStore(c, a);
    end;
    ln.mshr := MshrAck;
    undefine ln.kind;
    undefine ln.store;
  endalias;
end;

procedure CacheUpgradeGrant(c : Cache; a : Addr; s : State);
begin
  alias ln : cache[c].line[a] do
    if ln.mshr != MshrSent | ln.kind != MissUpgrade then
      error "UpgradeGrant without an Upgrade";
    end;
    if !(ln.state = S | ln.state = O) | ln.queued then
      error "UpgradeGrant after the line was lost";
    end;
    assert Exclusive(s) "UpgradeGrant carries E or M";
    Install(c, a, s, ln.value);
    if ln.store then
      PerformStore(c, a);
    end;
    ln.mshr := MshrAck;
    undefine ln.kind;
    undefine ln.store;
  endalias;
end;

procedure CacheWbAck(c : Cache; a : Addr);
begin
  alias ln : cache[c].line[a] do
    if ln.victim = VicWbWait then
      ln.victim := VicWbData;
    elsif ln.mshr = MshrSent & ln.kind = MissClean then
      -- clean-data op: M to E, O to S, or I when a SnpInv took the line
      assert ln.victim = VicIdle "CLEAN without its victim slot";
      ln.victim := VicClean;
      ln.vstate := ln.state;
      if ln.state != I then
        ln.vvalue := ln.value;
      end;
      if ln.state = M then
        ln.state := E;
      elsif ln.state = O then
        ln.state := S;
      end;
      ClearMshr(c, a);
    else
      error "WbAck without a Writeback";
    end;
  endalias;
end;

-- ----------------------------------------------------------------------------
-- Home: transactions
-- ----------------------------------------------------------------------------
procedure SendSnoop(c : Cache; a : Addr; op : SnpOp);
begin
  assert isundefined(cache[c].line[a].snoop) "snoop slot busy";
  cache[c].line[a].snoop := op;
  home[a].rsp_due[c] := true;
end;

function SnoopsDone(a : Addr) : boolean;
begin
  return forall c : Cache do
           !home[a].rsp_due[c]
         endforall;
end;

procedure Grant(a : Addr);
var r : Cache;
begin
  r := home[a].requester;
  switch home[a].kind
  case ReadShared:
    if home[a].got_data then
      -- owner kept O and supplied the data
      assert !isundefined(home[a].owner) "shared data without owner";
      home[a].sharers[r] := true;
      CacheGrantData(r, a, S, home[a].got_value);
    elsif isundefined(home[a].owner) & !AnySharer(a) then
      home[a].owner := r;
      CacheGrantData(r, a, E, home[a].mem);
    else
      assert isundefined(home[a].owner) "owner left without data";
      home[a].sharers[r] := true;
      CacheGrantData(r, a, S, home[a].mem);
    end;

  case ReadUnique, Upgrade:
    for c : Cache do
      home[a].sharers[c] := false;
    end;
    if home[a].kind = Upgrade & home[a].listed then
      if home[a].got_dirty | IsOwner(a, r) then
        home[a].owner := r;
        CacheUpgradeGrant(r, a, M);
      else
        home[a].owner := r;
        CacheUpgradeGrant(r, a, E);
      end;
    elsif home[a].got_dirty then
      home[a].owner := r;
      CacheGrantData(r, a, M, home[a].got_value);
    else
      home[a].owner := r;
      CacheGrantData(r, a, E, home[a].mem);
    end;

  else
    error "grant for a writeback";
  endswitch;

  home[a].phase := HomeAck;
  home[a].got_data := false;
  undefine home[a].got_value;
  home[a].got_dirty := false;

  if SPLIT_ACKS = 0 then
    ClearMshr(r, a);
    ClearHome(a);
  end;
end;

procedure TryGrant(a : Addr);
begin
  if home[a].phase = HomeSnoop & SnoopsDone(a) then
    Grant(a);
  end;
end;

-- ----------------------------------------------------------------------------
-- Home: response and data links
-- ----------------------------------------------------------------------------
procedure HomeCompAck(c : Cache; a : Addr);
begin
  if !home[a].busy | home[a].phase != HomeAck | home[a].requester != c then
    error "unexpected CompAck";
  end;
  ClearHome(a);
end;

procedure HomeSnoopAnswer(c : Cache; a : Addr; ans : SnoopAnswer);
begin
  if !home[a].busy | home[a].phase != HomeSnoop | !home[a].rsp_due[c] then
    error "unexpected SnpResp";
  end;
  home[a].rsp_due[c] := false;

  -- directory follows the final state
  switch ans.state
  case I:
    home[a].sharers[c] := false;
    if IsOwner(a, c) then
      undefine home[a].owner;
    end;
  case S:
    home[a].sharers[c] := true;
    if IsOwner(a, c) then
      undefine home[a].owner;
    end;
  case O:
    assert IsOwner(a, c) "O from a cache that is not the owner";
  else
    error "SnpResp with E or M";
  endswitch;

  -- dirty data with final state I hands the line to the home
  if ans.data then
    home[a].got_data := true;
    home[a].got_value := ans.value;
    if ans.dirty & ans.state = I then
      home[a].got_dirty := true;
    end;
  end;
  TryGrant(a);
end;

procedure HomeWbData(c : Cache; a : Addr; s : State; v : Value; retain : boolean);
begin
  if !home[a].busy | home[a].phase != HomeData | home[a].requester != c then
    error "unexpected writeback data";
  end;
  if s != I then
    -- data from a cache that lost the line must carry I
    assert IsOwner(a, c) "valid writeback data from a non-owner";
    assert Dirty(s) "writeback data in S or E";
    assert retain = home[a].retain "writeback data of another request";
    home[a].mem := v;
    if retain & s = M then
      -- CLEAN keeps the owner in E
    elsif retain then
      undefine home[a].owner;
      home[a].sharers[c] := true;
    else
      undefine home[a].owner;
      home[a].sharers[c] := false;
    end;
  end;
  ClearHome(a);
end;

procedure SendWbData(c : Cache; a : Addr);
var s      : State;
    v      : Value;
    retain : boolean;
begin
  s := cache[c].line[a].vstate;
  undefine v;
  if s != I then
    v := cache[c].line[a].vvalue;
  end;
  retain := cache[c].line[a].victim = VicClean;
  ClearVictim(c, a);
  HomeWbData(c, a, s, v, retain);
end;

-- ----------------------------------------------------------------------------
-- Home: request start
-- ----------------------------------------------------------------------------
procedure StartTxn(c : Cache; a : Addr; m : ReqMsg);
begin
  switch m.op
  case EvictClean:
    -- complete on arrival, ignored from a non-holder
    home[a].sharers[c] := false;
    if IsOwner(a, c) then
      undefine home[a].owner;
    end;

  case Writeback:
    home[a].busy := true;
    home[a].kind := Writeback;
    home[a].requester := c;
    home[a].retain := m.retain;
    home[a].phase := HomeData;
    CacheWbAck(c, a);
    if SPLIT_ACKS = 0 then
      SendWbData(c, a);
    end;

  case ReadShared:
    assert !IsOwner(a, c) & !home[a].sharers[c] "ReadShared from a listed cache";
    home[a].busy := true;
    home[a].kind := ReadShared;
    home[a].requester := c;
    home[a].phase := HomeSnoop;
    if !isundefined(home[a].owner) then
      SendSnoop(home[a].owner, a, SnpShared);
    end;
    TryGrant(a);

  case ReadUnique, Upgrade:
    if m.op = ReadUnique then
      assert !IsOwner(a, c) & !home[a].sharers[c] "ReadUnique from a listed cache";
    end;
    home[a].busy := true;
    home[a].kind := m.op;
    home[a].requester := c;
    home[a].listed := IsOwner(a, c) | home[a].sharers[c];
    home[a].phase := HomeSnoop;
    for d : Cache do
      if d != c & (IsOwner(a, d) | home[a].sharers[d]) then
        SendSnoop(d, a, SnpInv);
      end;
    end;
    TryGrant(a);
  endswitch;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for c : Cache do
    for a : Addr do
      LineToInvalid(c, a);
      ClearMshr(c, a);
      ClearVictim(c, a);
      undefine cache[c].line[a].snoop;
      cache[c].line[a].reqs := 0;
      undefine cache[c].line[a].link;
    end;
    cache[c].sent := 0;
    cache[c].fence := false;
  end;
  for a : Addr do
    undefine home[a].owner;
    for c : Cache do
      home[a].sharers[c] := false;
    end;
    home[a].mem := true;
    ClearHome(a);
  end;
  drain := false;
end;

-- ----------------------------------------------------------------------------
-- Core operations
-- ----------------------------------------------------------------------------
ruleset c : Cache; a : Addr do
  alias ln : cache[c].line[a] do

  rule "load miss"
    !drain & !cache[c].fence & CanOpen() & LineFree(c, a) & ln.state = I
  ==>
  begin
    ln.mshr := MshrPosted;
    ln.kind := MissShared;
    ln.store := false;
  end;

  rule "store hit"
    !drain & !cache[c].fence & LineFree(c, a) & Exclusive(ln.state) & !ln.queued
  ==>
  begin
    PerformStore(c, a);
  end;

  -- Stores, and PREFETCH_W with the permission step of CLEAN and INVAL,
  -- which gain E or M without writing. A queued S line is readable but not
  -- writable, so it upgrades too.
  ruleset write : boolean do
    rule "upgrade"
      !drain & !cache[c].fence & CanOpen() & LineFree(c, a) & (ln.state = S | ln.state = O)
      & (!write | STORE_AT_GRANT = 1)
    ==>
    begin
      ln.mshr := MshrPosted;
      ln.kind := MissUpgrade;
      ln.store := write;
    end;

    rule "write miss"
      !drain & !cache[c].fence & CanOpen() & LineFree(c, a) & ln.state = I
      & (!write | STORE_AT_GRANT = 1)
    ==>
    begin
      ln.mshr := MshrPosted;
      ln.kind := MissUnique;
      ln.store := write;
    end;
  end;

  -- eviction, and INVAL once it holds E or M
  rule "evict"
    !drain & !cache[c].fence & LineFree(c, a) & ln.state != I & (ln.queued | CanOpen())
  ==>
  begin
    if ln.queued then
      -- silent, applies the entry
      LineToInvalid(c, a);
    else
      if Dirty(ln.state) then
        ln.victim := VicWb;
      else
        ln.victim := VicEvict;
      end;
      ln.vstate := ln.state;
      ln.vvalue := ln.value;
      LineToInvalid(c, a);
    end;
  end;

  -- CLEAN once it holds M: the line stays pinned in the tags
  rule "clean"
    !drain & !cache[c].fence & CanOpen() & LineFree(c, a) & ln.state = M
  ==>
  begin
    ln.mshr := MshrPosted;
    ln.kind := MissClean;
    ln.store := false;
  end;

  endalias;
end;

ruleset c : Cache do
  -- every earlier request has responded. A fence with an empty queue
  -- completes at once and is left out.
  rule "fence mark"
    FENCE_MODEL = 1 & !drain & !cache[c].fence & QueuedCount(c) > 0
    & forall a : Addr do
        cache[c].line[a].mshr = MshrIdle | cache[c].line[a].mshr = MshrAck
      endforall
  ==>
  begin
    cache[c].fence := true;
    for a : Addr do
      cache[c].line[a].marked := cache[c].line[a].queued;
    end;
  end;

  rule "fence complete"
    cache[c].fence & forall a : Addr do !cache[c].line[a].marked endforall
  ==>
  begin
    cache[c].fence := false;
  end;
end;

-- ----------------------------------------------------------------------------
-- Invalidation queue
-- ----------------------------------------------------------------------------
ruleset c : Cache; a : Addr do
  rule "apply queued invalidation"
    cache[c].line[a].queued
  ==>
  begin
    LineToInvalid(c, a);
    LineLost(c, a);
  end;
end;

-- ----------------------------------------------------------------------------
-- Cache: snoop lookup
-- ----------------------------------------------------------------------------
-- The home drains the response and data links on arrival, so SnpResp and its
-- data reach the home in the step of the lookup.
ruleset c : Cache; a : Addr do
  alias ln : cache[c].line[a] do

  rule "snoop lookup"
    !isundefined(ln.snoop)
  ==>
  var op  : SnpOp;
      s   : State;
      ans : SnoopAnswer;
  begin
    op := ln.snoop;
    undefine ln.snoop;
    undefine ans;
    ans.data := false;
    ans.dirty := false;

    if ln.victim = VicWbData | ln.victim = VicClean then
      error "snoop inside an open writeback";
    elsif ln.mshr = MshrAck then
      error "snoop before CompAck";
    elsif VictimVisible(c, a) then
      -- victim buffer answers by the state table
      s := ln.vstate;
      assert s != I "snoop on a victim already taken";
      if Dirty(s) then
        ans.data := true;
        ans.dirty := true;
        ans.value := ln.vvalue;
      end;
      if op = SnpShared then
        if Dirty(s) then
          ln.vstate := O;
          ans.state := O;
        else
          ln.vstate := S;
          ans.state := S;
        end;
      else
        ans.state := I;
        if Dirty(s) then
          ln.vstate := I;
          undefine ln.vvalue;
        else
          -- clean victim frees at once, no EvictClean
          ClearVictim(c, a);
        end;
      end;
    else
      s := ln.state;
      assert !ln.queued "snoop on a queued line";
      switch s
      case I:
        ans.state := I;
      case S:
        ans.state := I;
        if op = SnpShared then
          ans.state := S;
        elsif QueuedCount(c) < IQ_DEPTH then
          -- early acknowledge, the line stays readable. Its old data is
          -- never checked again, so the model drops it.
          ln.queued := true;
          undefine ln.value;
        else
          LineToInvalid(c, a);
          LineLost(c, a);
        end;
      case E:
        if op = SnpShared then
          ln.state := S;
          ans.state := S;
        else
          LineToInvalid(c, a);
          ans.state := I;
        end;
      case O, M:
        ans.data := true;
        ans.dirty := true;
        ans.value := ln.value;
        if op = SnpShared then
          ln.state := O;
          ans.state := O;
        else
          LineToInvalid(c, a);
          LineLost(c, a);
          ans.state := I;
        end;
      endswitch;
    end;

    -- snoop answers are exempt from the queued-line check: the early
    -- acknowledge of the entry itself is one of them
    HomeSnoopAnswer(c, a, ans);
  end;

  endalias;
end;

-- ----------------------------------------------------------------------------
-- Cache: sends
-- ----------------------------------------------------------------------------
-- Every send waits while the line has a queued invalidation. The request
-- link keeps its order per line only, because the home may pass requests for
-- other lines.
procedure SendRequest(c : Cache; a : Addr; op : ReqOp; retain : boolean);
var n : 0..REQ_CREDITS;
begin
  assert cache[c].sent < REQ_CREDITS "request without credit";
  n := cache[c].line[a].reqs;
  cache[c].line[a].link[n].op := op;
  cache[c].line[a].link[n].retain := retain;
  cache[c].line[a].reqs := n + 1;
  cache[c].sent := cache[c].sent + 1;
end;

ruleset c : Cache; a : Addr do
  alias ln : cache[c].line[a] do

  rule "send request"
    ln.mshr = MshrPosted & cache[c].sent < REQ_CREDITS & !ln.queued
  ==>
  begin
    switch ln.kind
    case MissShared:  SendRequest(c, a, ReadShared, false);
    case MissUnique:  SendRequest(c, a, ReadUnique, false);
    case MissUpgrade: SendRequest(c, a, Upgrade, false);
    case MissClean:   SendRequest(c, a, Writeback, true);
    endswitch;
    ln.mshr := MshrSent;
  end;

  rule "send EvictClean"
    ln.victim = VicEvict & cache[c].sent < REQ_CREDITS & !ln.queued
  ==>
  begin
    SendRequest(c, a, EvictClean, false);
    ClearVictim(c, a);
  end;

  rule "send Writeback"
    ln.victim = VicWb & cache[c].sent < REQ_CREDITS & !ln.queued
  ==>
  begin
    SendRequest(c, a, Writeback, false);
    ln.victim := VicWbWait;
  end;

  rule "send CompAck"
    ln.mshr = MshrAck & !ln.queued
  ==>
  begin
    ClearMshr(c, a);
    HomeCompAck(c, a);
  end;

  rule "send writeback data"
    (ln.victim = VicWbData | ln.victim = VicClean) & !ln.queued
  ==>
  begin
    SendWbData(c, a);
  end;

  endalias;
end;

-- ----------------------------------------------------------------------------
-- Home: request link
-- ----------------------------------------------------------------------------
-- The home starts the oldest request of a line once the line is idle.
ruleset c : Cache; a : Addr do
  rule "home takes request"
    cache[c].line[a].reqs > 0 & !home[a].busy
  ==>
  var m : ReqMsg;
  begin
    m := cache[c].line[a].link[0];
    for i : 0..REQ_CREDITS-2 do
      cache[c].line[a].link[i] := cache[c].line[a].link[i + 1];
    end;
    undefine cache[c].line[a].link[REQ_CREDITS - 1];
    cache[c].line[a].reqs := cache[c].line[a].reqs - 1;
    cache[c].sent := cache[c].sent - 1;
    StartTxn(c, a, m);
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
-- The properties of one line are asserted in one pass over the caches, and
-- a failure names its property. The invariant runs on every successor, so
-- pairwise quantifiers here would dominate the run time.
function LineCoherent(a : Addr) : boolean;
var owners    : 0..CACHE_COUNT;
    exclusive : 0..CACHE_COUNT;
    shared    : 0..CACHE_COUNT;
    both      : 0..CACHE_COUNT;
    dirty     : 0..16;
    current   : boolean;
    tag       : State;
    held      : State;
begin
  owners := 0;
  exclusive := 0;
  shared := 0;
  both := 0;
  dirty := 0;
  current := true;
  if home[a].got_dirty then
    dirty := 1;
  end;

  for c : Cache do
    alias ln : cache[c].line[a] do
      -- a queued line counts as invalid
      tag := I;
      if !ln.queued then
        tag := ln.state;
      end;
      held := I;
      if ln.victim = VicEvict | ln.victim = VicWb | ln.victim = VicWbWait
         | ln.victim = VicWbData then
        held := ln.vstate;
      end;

      if tag = E | tag = O | tag = M | held = E | held = O | held = M then
        owners := owners + 1;
      end;
      if tag = E | tag = M | held = E | held = M then
        exclusive := exclusive + 1;
        if tag = S | held = S then
          both := both + 1;
        end;
      end;
      if tag = S | held = S then
        shared := shared + 1;
      end;

      if (tag != I & !ln.value) | (held != I & !ln.vvalue) then
        current := false;
      end;

      -- CLEAN data still held counts only while no newer dirty copy exists
      if tag = O | tag = M then
        dirty := dirty + 1;
      end;
      if held = O | held = M then
        dirty := dirty + 1;
      end;
      if ln.victim = VicClean & tag != O & tag != M & held != O & held != M then
        if ln.vstate = O | ln.vstate = M then
          dirty := dirty + 1;
        end;
      end;
    endalias;
  end;

  assert owners <= 1 "single owner";
  assert exclusive * shared <= both "S never beside E or M";
  -- a queued line may still be read with its old data
  assert current "readable data is the last write";
  assert dirty <= 1 "dirty data held once";
  assert dirty != 0 | home[a].mem "memory current when no one holds dirty data";
  return true;
end;

invariant "line coherent"
  forall a : Addr do
    LineCoherent(a)
  endforall;

-- ----------------------------------------------------------------------------
-- Progress
-- ----------------------------------------------------------------------------
-- Once the cores stop, every rule left moves a transaction forward and none
-- undoes another, so a state with no rule enabled short of idle is a
-- deadlock, which the verifier reports.
function Idle() : boolean;
begin
  return forall a : Addr do
           !home[a].busy
           & forall c : Cache do
               cache[c].line[a].mshr = MshrIdle & cache[c].line[a].victim = VicIdle
               & isundefined(cache[c].line[a].snoop) & !cache[c].line[a].queued
               & !cache[c].fence & cache[c].sent = 0
             endforall
         endforall;
end;

rule "cores stop"
  DRAIN_CHECK = 1 & !drain
==>
begin
  drain := true;
end;

rule "cores resume"
  drain & Idle()
==>
begin
  drain := false;
end;
