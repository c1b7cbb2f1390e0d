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

  -- request link, cache to home, ordered
  ReqMsg : record
    op     : ReqOp;
    addr   : Addr;
    retain : boolean;
  end;

  ReqLink : record
    count : 0..REQ_CREDITS;
    slot  : array [0..REQ_CREDITS-1] of ReqMsg;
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
  end;

  CacheNode : record
    line  : array [Addr] of Line;
    req   : ReqLink;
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
function Valid(s : State) : boolean;
begin
  return s != I;
end;

function Dirty(s : State) : boolean;
begin
  return s = O | s = M;
end;

function Exclusive(s : State) : boolean;
begin
  return s = E | s = M;
end;

function Owning(s : State) : boolean;
begin
  return s = E | s = O | s = M;
end;

-- line state seen by coherence: a queued line counts as invalid
function Held(c : Cache; a : Addr) : State;
begin
  if cache[c].line[a].queued then
    return I;
  end;
  return cache[c].line[a].state;
end;

-- victim entry visible to snoops
function VictimVisible(c : Cache; a : Addr) : boolean;
var phase : VicPhase;
begin
  phase := cache[c].line[a].victim;
  return phase = VicEvict | phase = VicWb | phase = VicWbWait | phase = VicWbData;
end;

function VictimHeld(c : Cache; a : Addr) : State;
begin
  if VictimVisible(c, a) then
    return cache[c].line[a].vstate;
  end;
  return I;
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
  return OpenCount() < OPEN_LIMIT;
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
end;

procedure TryGrant(a : Addr);
begin
  if home[a].phase = HomeSnoop & SnoopsDone(a) then
    Grant(a);
  end;
end;

procedure StartTxn(c : Cache; m : ReqMsg);
var a : Addr;
begin
  a := m.addr;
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
    end;
    cache[c].req.count := 0;
    undefine cache[c].req.slot;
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
    ==>
    begin
      ln.mshr := MshrPosted;
      ln.kind := MissUpgrade;
      ln.store := write;
    end;

    rule "write miss"
      !drain & !cache[c].fence & CanOpen() & LineFree(c, a) & ln.state = I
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
    !drain & !cache[c].fence & QueuedCount(c) > 0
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
-- Every send waits while the line has a queued invalidation.
ruleset c : Cache; a : Addr do
  alias ln : cache[c].line[a] do

  rule "send request"
    ln.mshr = MshrPosted & cache[c].req.count < REQ_CREDITS & !ln.queued
  ==>
  var n : 0..REQ_CREDITS;
  begin
    n := cache[c].req.count;
    cache[c].req.slot[n].addr := a;
    cache[c].req.slot[n].retain := false;
    switch ln.kind
    case MissShared:  cache[c].req.slot[n].op := ReadShared;
    case MissUnique:  cache[c].req.slot[n].op := ReadUnique;
    case MissUpgrade: cache[c].req.slot[n].op := Upgrade;
    case MissClean:
      cache[c].req.slot[n].op := Writeback;
      cache[c].req.slot[n].retain := true;
    endswitch;
    cache[c].req.count := n + 1;
    ln.mshr := MshrSent;
  end;

  rule "send EvictClean"
    ln.victim = VicEvict & cache[c].req.count < REQ_CREDITS & !ln.queued
  ==>
  var n : 0..REQ_CREDITS;
  begin
    n := cache[c].req.count;
    cache[c].req.slot[n].op := EvictClean;
    cache[c].req.slot[n].addr := a;
    cache[c].req.slot[n].retain := false;
    cache[c].req.count := n + 1;
    ClearVictim(c, a);
  end;

  rule "send Writeback"
    ln.victim = VicWb & cache[c].req.count < REQ_CREDITS & !ln.queued
  ==>
  var n : 0..REQ_CREDITS;
  begin
    n := cache[c].req.count;
    cache[c].req.slot[n].op := Writeback;
    cache[c].req.slot[n].addr := a;
    cache[c].req.slot[n].retain := false;
    cache[c].req.count := n + 1;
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
  var s      : State;
      v      : Value;
      retain : boolean;
  begin
    s := ln.vstate;
    undefine v;
    if s != I then
      v := ln.vvalue;
    end;
    retain := ln.victim = VicClean;
    ClearVictim(c, a);
    HomeWbData(c, a, s, v, retain);
  end;

  endalias;
end;

-- ----------------------------------------------------------------------------
-- Home: request link
-- ----------------------------------------------------------------------------
-- The home starts the oldest request of a line once the line is idle, and may
-- pass requests for other lines.
ruleset c : Cache; i : 0..REQ_CREDITS-1 do
  rule "home takes request"
    i < cache[c].req.count
    & !home[cache[c].req.slot[i].addr].busy
    & forall j : 0..REQ_CREDITS-1 do
        j >= i | cache[c].req.slot[j].addr != cache[c].req.slot[i].addr
      endforall
  ==>
  var m : ReqMsg;
  begin
    m := cache[c].req.slot[i];
    for j : 0..REQ_CREDITS-1 do
      if j >= i & j < REQ_CREDITS - 1 then
        cache[c].req.slot[j] := cache[c].req.slot[j + 1];
      end;
    end;
    undefine cache[c].req.slot[REQ_CREDITS - 1];
    cache[c].req.count := cache[c].req.count - 1;
    StartTxn(c, m);
  end;
end;

-- ----------------------------------------------------------------------------
-- Dirty data accounting
-- ----------------------------------------------------------------------------
-- Places that answer for the dirty line. CLEAN data that is still held
-- counts only while its cache has no newer dirty copy.
function DirtyHolders(a : Addr) : 0..16;
var n : 0..16;
    newer : boolean;
begin
  n := 0;
  if home[a].got_dirty then
    n := n + 1;
  end;
  for c : Cache do
    newer := Dirty(Held(c, a)) | Dirty(VictimHeld(c, a));
    if Dirty(Held(c, a)) then n := n + 1; end;
    if Dirty(VictimHeld(c, a)) then n := n + 1; end;
    if cache[c].line[a].victim = VicClean & Dirty(cache[c].line[a].vstate) & !newer then
      n := n + 1;
    end;
  end;
  return n;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "single owner"
  forall a : Addr do
    forall c : Cache do
      forall d : Cache do
        c = d
        | (!Owning(Held(c, a)) & !Owning(VictimHeld(c, a)))
        | (!Owning(Held(d, a)) & !Owning(VictimHeld(d, a)))
      endforall
    endforall
  endforall;

invariant "S never beside E or M"
  forall a : Addr do
    forall c : Cache do
      forall d : Cache do
        c = d
        | !(Exclusive(Held(c, a)) | Exclusive(VictimHeld(c, a)))
        | (Held(d, a) != S & VictimHeld(d, a) != S)
      endforall
    endforall
  endforall;

-- a queued line may still be read with its old data
invariant "readable data is the last write"
  forall a : Addr do
    forall c : Cache do
      (Valid(Held(c, a)) -> cache[c].line[a].value)
      & (Valid(VictimHeld(c, a)) -> cache[c].line[a].vvalue)
    endforall
  endforall;

invariant "dirty data held once"
  forall a : Addr do
    DirtyHolders(a) <= 1
  endforall;

invariant "memory current when no one holds dirty data"
  forall a : Addr do
    DirtyHolders(a) = 0 -> home[a].mem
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
               & !cache[c].fence & cache[c].req.count = 0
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
