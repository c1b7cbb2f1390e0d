-- ============================================================================
-- jl2_hn_protocol.m : L2 caches over the snoop filter home
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  CACHE_COUNT : 3;
  ADDR_COUNT  : 2;
  REQ_CREDITS : 2;
  IQ_DEPTH    : 1;
  OPEN_LIMIT  : 2;
  DRAIN_CHECK : 1;

  TRACKERS    : 2;
  BINV        : 1;
  MEM_ERRORS  : 1;

  -- Steps that no other agent can observe, as in the L2 protocol model
  SPLIT_ACKS     : 1;
  STORE_AT_GRANT : 0;
  FENCE_MODEL    : 0;

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------
type
  Cache : scalarset(CACHE_COUNT);
  Addr  : scalarset(ADDR_COUNT);
  State : enum { I, S, E, O, M };

  -- one flag per copy, true while the copy holds the last write
  Value : boolean;

  ReqOp   : enum { ReadShared, ReadUnique, Upgrade, Writeback, EvictClean };
  SnpOp   : enum { SnpShared, SnpInv };

  MshrKind  : enum { MissShared, MissUnique, MissUpgrade, MissClean };
  MshrPhase : enum { MshrIdle, MshrPosted, MshrSent, MshrAck };
  VicPhase  : enum { VicIdle, VicEvict, VicWb, VicWbWait, VicWbData, VicClean };

  ReqMsg : record
    op     : ReqOp;
    retain : boolean;
  end;

  SnoopAnswer : record
    state   : State;
    data    : boolean;
    dirty   : boolean;
    value   : Value;
  end;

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

    reqs   : 0..REQ_CREDITS;
    link   : array [0..REQ_CREDITS-1] of ReqMsg;
  end;

  CacheNode : record
    line  : array [Addr] of Line;
    sent  : 0..REQ_CREDITS;
    fence : boolean;
  end;

  -- single snoop filter way shared by both lines
  SfWay : record
    valid   : boolean;
    line    : Addr;
    owner   : Cache;
    present : array [Cache] of boolean;
  end;

  TrkKind  : enum { TrkGrant, TrkUpgrade, TrkWbKeep, TrkWbDrop };
  TrkPhase : enum { TrkSnoop, TrkMemory, TrkAck, TrkData };

  -- tracker of the open transaction of one line
  Tracker : record
    busy        : boolean;
    kind        : TrkKind;
    op          : ReqOp;
    requester   : Cache;
    retain      : boolean;
    phase       : TrkPhase;
    rsp_due     : array [Cache] of boolean;
    got_data    : boolean;
    got_value   : Value;
    got_dirty   : boolean;
    mem_rd      : boolean;
    state       : State;
    state_dirty : State;
    owner_upd   : boolean;
    owner       : Cache;
    acked       : boolean;

    -- update pass still to run before the tracker frees
    upd             : boolean;
    upd_clear_owner : boolean;
    upd_remove      : array [Cache] of boolean;
  end;

  -- back-invalidation entry of one victim line
  BinvEntry : record
    busy      : boolean;
    rsp_due   : array [Cache] of boolean;
    got_dirty : boolean;
    got_value : Value;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  cache : array [Cache] of CacheNode;
  sf    : SfWay;
  trk   : array [Addr] of Tracker;
  binv  : array [Addr] of BinvEntry;
  mem   : array [Addr] of Value;

  -- the cores have stopped issuing, and whatever is open must finish
  drain : boolean;

-- ----------------------------------------------------------------------------
-- Cache helpers
-- ----------------------------------------------------------------------------
function Dirty(s : State) : boolean;
begin
  return s = O | s = M;
end;

function Exclusive(s : State) : boolean;
begin
  return s = E | s = M;
end;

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

function LineFree(c : Cache; a : Addr) : boolean;
begin
  return cache[c].line[a].mshr = MshrIdle & cache[c].line[a].victim = VicIdle;
end;

-- the cache holds the line in its tags or its victim buffer
function Holds(c : Cache; a : Addr) : boolean;
begin
  alias ln : cache[c].line[a] do
    return (ln.state != I & !ln.queued) | (VictimVisible(c, a) & ln.vstate != I);
  endalias;
end;

function HoldsOwned(c : Cache; a : Addr) : boolean;
begin
  alias ln : cache[c].line[a] do
    return (ln.state != S & ln.state != I & !ln.queued)
           | (VictimVisible(c, a) & ln.vstate != S & ln.vstate != I);
  endalias;
end;

-- an EvictClean or Writeback of the line is on its way to the home
function Leaving(c : Cache; a : Addr) : boolean;
begin
  alias ln : cache[c].line[a] do
    return exists i : 0..REQ_CREDITS-1 do
             i < ln.reqs & (ln.link[i].op = EvictClean | ln.link[i].op = Writeback)
           endexists;
  endalias;
end;

-- ----------------------------------------------------------------------------
-- Home helpers
-- ----------------------------------------------------------------------------
function Busy(a : Addr) : boolean;
begin
  return trk[a].busy | binv[a].busy;
end;

function Hit(a : Addr) : boolean;
begin
  return sf.valid & sf.line = a;
end;

function Listed(a : Addr; c : Cache) : boolean;
begin
  return Hit(a) & sf.present[c];
end;

function IsOwner(a : Addr; c : Cache) : boolean;
begin
  return Hit(a) & !isundefined(sf.owner) & sf.owner = c;
end;

function TrackersUsed() : 0..ADDR_COUNT;
var n : 0..ADDR_COUNT;
begin
  n := 0;
  for a : Addr do
    if trk[a].busy then n := n + 1; end;
  end;
  return n;
end;

function BinvUsed() : 0..ADDR_COUNT;
var n : 0..ADDR_COUNT;
begin
  n := 0;
  for a : Addr do
    if binv[a].busy then n := n + 1; end;
  end;
  return n;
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

procedure ClearTracker(a : Addr);
begin
  undefine trk[a];
  trk[a].busy := false;
  for c : Cache do
    trk[a].rsp_due[c] := false;
  end;
  trk[a].got_data := false;
  trk[a].got_dirty := false;
  trk[a].owner_upd := false;
  trk[a].acked := false;
  trk[a].upd := false;
  trk[a].upd_clear_owner := false;
  for c : Cache do
    trk[a].upd_remove[c] := false;
  end;
end;

procedure ClearBinv(a : Addr);
begin
  undefine binv[a];
  binv[a].busy := false;
  for c : Cache do
    binv[a].rsp_due[c] := false;
  end;
  binv[a].got_dirty := false;
end;

procedure ClearWay();
begin
  undefine sf;
  sf.valid := false;
  for c : Cache do
    sf.present[c] := false;
  end;
end;

-- ----------------------------------------------------------------------------
-- Cache: stores, installs and lost lines
-- ----------------------------------------------------------------------------
procedure Overwrite(a : Addr);
begin
  for c : Cache do
    alias ln : cache[c].line[a] do
      if !isundefined(ln.value) then ln.value := false; end;
      if !isundefined(ln.vvalue) then ln.vvalue := false; end;
    endalias;
  end;
  mem[a] := false;
  if !isundefined(trk[a].got_value) then trk[a].got_value := false; end;
  if !isundefined(binv[a].got_value) then binv[a].got_value := false; end;
end;

procedure PerformStore(c : Cache; a : Addr);
begin
  assert Exclusive(cache[c].line[a].state) & !cache[c].line[a].queued "store without E or M";
  Overwrite(a);
  cache[c].line[a].state := M;
  cache[c].line[a].value := true;
end;

procedure Install(c : Cache; a : Addr; s : State; v : Value);
begin
  cache[c].line[a].state := s;
  cache[c].line[a].value := v;
  cache[c].line[a].queued := false;
  cache[c].line[a].marked := false;
end;

procedure LineLost(c : Cache; a : Addr);
begin
  if cache[c].line[a].mshr = MshrPosted & cache[c].line[a].kind = MissUpgrade then
    cache[c].line[a].kind := MissUnique;
  end;
end;

-- ----------------------------------------------------------------------------
-- Cache: inbound response and data channels
-- ----------------------------------------------------------------------------
-- Grant data in state I is the L2's BAD_STATE case: the MSHR installs
-- nothing, answers ERROR, and still sends its CompAck.
procedure CacheGrantData(c : Cache; a : Addr; s : State; v : Value);
begin
  alias ln : cache[c].line[a] do
    if ln.mshr != MshrSent | ln.kind = MissClean then
      error "grant data without a miss";
    end;
    if s = I then
      ln.mshr := MshrAck;
      undefine ln.kind;
      undefine ln.store;
      return;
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
-- Home: snoop filter writes
-- ----------------------------------------------------------------------------
-- An entry whose last cache leaves is invalidated in the same write, so a
-- valid way always lists someone and its eviction always has snoops to send.
procedure Delist(c : Cache);
begin
  sf.present[c] := false;
  if !isundefined(sf.owner) & sf.owner = c then
    undefine sf.owner;
  end;
  if forall d : Cache do !sf.present[d] endforall then
    ClearWay();
  end;
end;

procedure SendSnoop(c : Cache; a : Addr; op : SnpOp);
begin
  assert isundefined(cache[c].line[a].snoop) "snoop slot busy";
  cache[c].line[a].snoop := op;
end;

-- Moves the other line out of the way into a back-invalidation entry,
-- which snoops every cache it lists.
procedure TakeWay(a : Addr);
var b : Addr;
begin
  if sf.valid then
    b := sf.line;
    assert b != a & !Busy(b) "victim way held";
    assert exists d : Cache do sf.present[d] endexists "victim way lists no cache";
    binv[b].busy := true;
    for d : Cache do
      if sf.present[d] then
        SendSnoop(d, b, SnpInv);
        binv[b].rsp_due[d] := true;
      end;
    end;
  end;
  ClearWay();
  sf.valid := true;
  sf.line := a;
end;

procedure UpdatePass(a : Addr);
begin
  assert Hit(a) "update pass without its entry";
  if trk[a].upd_clear_owner then
    undefine sf.owner;
  end;
  for c : Cache do
    if trk[a].upd_remove[c] then
      Delist(c);
    end;
    trk[a].upd_remove[c] := false;
  end;
  trk[a].upd := false;
  trk[a].upd_clear_owner := false;
end;

-- ----------------------------------------------------------------------------
-- Home: trackers
-- ----------------------------------------------------------------------------
procedure TryFree(a : Addr);
begin
  if trk[a].acked & !trk[a].upd then
    ClearTracker(a);
  end;
end;

function SnoopsDone(a : Addr) : boolean;
begin
  return forall c : Cache do !trk[a].rsp_due[c] endforall;
end;


-- grant data or UpgradeGrant once every answer and beat is in
procedure Grant(a : Addr; v : Value; error_grant : boolean);
var r : Cache;
    s : State;
begin
  r := trk[a].requester;
  if trk[a].got_data then
    s := trk[a].state_dirty;
  else
    s := trk[a].state;
  end;

  if trk[a].kind = TrkUpgrade then
    if s = M then
      assert cache[r].line[a].state = O | trk[a].got_dirty "UpgradeGrant M for a clean line";
    end;
    CacheUpgradeGrant(r, a, s);
  elsif error_grant then
    -- the requester leaves, every other holder stays listed
    trk[a].upd := true;
    trk[a].upd_remove[r] := true;
    CacheGrantData(r, a, I, v);
  else
    if trk[a].op = ReadShared & s = E then
      assert forall d : Cache do d = r | !Holds(d, a) endforall "E granted beside a holder";
    end;
    CacheGrantData(r, a, s, v);
  end;

  trk[a].phase := TrkAck;
  trk[a].got_data := false;
  undefine trk[a].got_value;
  trk[a].got_dirty := false;

  if SPLIT_ACKS = 0 then
    ClearMshr(r, a);
    trk[a].acked := true;
    TryFree(a);
  end;
end;

procedure TryGrant(a : Addr);
begin
  if trk[a].phase = TrkSnoop & SnoopsDone(a) then
    if trk[a].kind = TrkUpgrade | trk[a].got_data then
      Grant(a, trk[a].got_value, false);
    else
      trk[a].phase := TrkMemory;
    end;
  end;
end;

procedure TrackerAnswer(c : Cache; a : Addr; ans : SnoopAnswer);
begin
  if trk[a].phase != TrkSnoop | !trk[a].rsp_due[c] then
    error "unexpected SnpResp";
  end;
  trk[a].rsp_due[c] := false;

  if trk[a].owner_upd then
    -- ReadShared with the owner snooped
    switch ans.state
    case O:
      assert ans.data "O answer without data";
    case S:
      trk[a].upd := true;
      trk[a].upd_clear_owner := true;
    case I:
      trk[a].upd := true;
      trk[a].upd_clear_owner := true;
      trk[a].upd_remove[c] := true;
    else
      error "SnpResp with E or M";
    endswitch;
  elsif ans.state != I then
    error "SnpInv answered with a valid state";
  end;

  if ans.data then
    if trk[a].mem_rd then
      error "snoop data beside a memory read";
    end;
    trk[a].got_data := true;
    trk[a].got_value := ans.value;
    if ans.dirty & ans.state = I then
      trk[a].got_dirty := true;
    end;
  end;
  TryGrant(a);
end;

procedure BinvAnswer(c : Cache; a : Addr; ans : SnoopAnswer);
begin
  if !binv[a].rsp_due[c] then
    error "unexpected SnpResp to a back-invalidation";
  end;
  if ans.state != I then
    error "back-invalidation answered with a valid state";
  end;
  binv[a].rsp_due[c] := false;
  if ans.data then
    assert !binv[a].got_dirty "second dirty copy";
    binv[a].got_dirty := true;
    binv[a].got_value := ans.value;
  end;

  -- memory write and its response merged with the last answer
  if forall d : Cache do !binv[a].rsp_due[d] endforall then
    if binv[a].got_dirty then
      mem[a] := binv[a].got_value;
    end;
    ClearBinv(a);
  end;
end;

procedure HomeSnoopAnswer(c : Cache; a : Addr; ans : SnoopAnswer);
begin
  if binv[a].busy then
    BinvAnswer(c, a, ans);
  elsif trk[a].busy then
    TrackerAnswer(c, a, ans);
  else
    error "SnpResp for an idle line";
  end;
end;

procedure HomeCompAck(c : Cache; a : Addr);
begin
  if !trk[a].busy | trk[a].phase != TrkAck | trk[a].requester != c | trk[a].acked then
    error "unexpected CompAck";
  end;
  trk[a].acked := true;
  TryFree(a);
end;

procedure HomeWbData(c : Cache; a : Addr; s : State; v : Value; retain : boolean);
begin
  if !trk[a].busy | trk[a].phase != TrkData | trk[a].requester != c then
    error "unexpected writeback data";
  end;
  assert retain = trk[a].retain "writeback data of another request";
  if trk[a].kind = TrkWbKeep then
    if s = I then
      error "owner Writeback data in state I";
    end;
    assert Dirty(s) "writeback data in S or E";
    mem[a] := v;
    if retain & s = O then
      cover "CLEAN data in O" true;
      trk[a].upd := true;
      trk[a].upd_clear_owner := true;
    end;
  else
    if s != I then
      error "valid Writeback data dropped";
    end;
  end;

  -- memory write response merged with the last beat
  trk[a].acked := true;
  TryFree(a);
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
-- Home: request start (H0 to H3 in one step)
-- ----------------------------------------------------------------------------
function NeedsWay(c : Cache; a : Addr; m : ReqMsg) : boolean;
begin
  return (m.op = ReadShared | m.op = ReadUnique | m.op = Upgrade) & !Hit(a);
end;

-- a request that cannot allocate stays in the queue
function CanStart(c : Cache; a : Addr; m : ReqMsg) : boolean;
begin
  if Busy(a) then
    return false;
  end;
  if m.op != EvictClean & TrackersUsed() >= TRACKERS then
    return false;
  end;
  if NeedsWay(c, a, m) & sf.valid then
    return !Busy(sf.line) & BinvUsed() < BINV;
  end;
  return true;
end;

procedure OpenTracker(c : Cache; a : Addr; m : ReqMsg; kind : TrkKind);
begin
  trk[a].busy := true;
  trk[a].kind := kind;
  trk[a].op := m.op;
  trk[a].requester := c;
  trk[a].retain := m.retain;
  trk[a].mem_rd := false;
end;

procedure StartTxn(c : Cache; a : Addr; m : ReqMsg);
var owner : Cache;
begin
  assert !Busy(a) "second transaction on a line";
  switch m.op
  case EvictClean:
    if Listed(a, c) then
      Delist(c);
    end;

  case Writeback:
    if IsOwner(a, c) then
      OpenTracker(c, a, m, TrkWbKeep);
      if !m.retain then
        Delist(c);
      end;
    else
      cover "Writeback dropped" true;
      OpenTracker(c, a, m, TrkWbDrop);
    end;
    trk[a].phase := TrkData;
    CacheWbAck(c, a);
    if SPLIT_ACKS = 0 then
      SendWbData(c, a);
    end;

  case ReadShared:
    assert !Listed(a, c) "ReadShared from a listed cache";
    OpenTracker(c, a, m, TrkGrant);
    trk[a].phase := TrkSnoop;
    trk[a].state_dirty := S;
    if !Hit(a) then
      TakeWay(a);
      sf.present[c] := true;
      sf.owner := c;
      trk[a].state := E;
      trk[a].mem_rd := true;
    elsif !isundefined(sf.owner) then
      owner := sf.owner;
      sf.present[c] := true;
      trk[a].state := S;
      trk[a].owner_upd := true;
      trk[a].owner := owner;
      SendSnoop(owner, a, SnpShared);
      trk[a].rsp_due[owner] := true;
    else
      sf.present[c] := true;
      trk[a].state := S;
      trk[a].mem_rd := true;
    end;
    TryGrant(a);

  case ReadUnique, Upgrade:
    if m.op = ReadUnique then
      assert !Listed(a, c) "ReadUnique from a listed cache";
    end;
    if m.op = Upgrade & Listed(a, c) then
      OpenTracker(c, a, m, TrkUpgrade);
      if IsOwner(a, c) then
        trk[a].state := M;
      else
        trk[a].state := E;
      end;
    else
      OpenTracker(c, a, m, TrkGrant);
      trk[a].state := E;
      trk[a].mem_rd := !Hit(a) | isundefined(sf.owner);
    end;
    trk[a].state_dirty := M;
    trk[a].phase := TrkSnoop;
    if !Hit(a) then
      TakeWay(a);
    else
      for d : Cache do
        if d != c & sf.present[d] then
          SendSnoop(d, a, SnpInv);
          trk[a].rsp_due[d] := true;
        end;
      end;
    end;
    for d : Cache do
      sf.present[d] := d = c;
    end;
    sf.owner := c;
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
  ClearWay();
  for a : Addr do
    ClearTracker(a);
    ClearBinv(a);
    mem[a] := true;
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

  rule "evict"
    !drain & !cache[c].fence & LineFree(c, a) & ln.state != I & (ln.queued | CanOpen())
  ==>
  begin
    if ln.queued then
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
          -- early acknowledge, the stale copy is no longer checked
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

    HomeSnoopAnswer(c, a, ans);
  end;

  endalias;
end;

-- ----------------------------------------------------------------------------
-- Cache: sends
-- ----------------------------------------------------------------------------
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
-- Home: request queue, memory and update passes
-- ----------------------------------------------------------------------------
-- Any cache's oldest request for a line may go next, which covers every
-- arrival order across caches.
ruleset c : Cache; a : Addr do
  rule "home takes request"
    cache[c].line[a].reqs > 0 & CanStart(c, a, cache[c].line[a].link[0])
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

ruleset a : Addr; fail : boolean do
  rule "memory read"
    trk[a].busy & trk[a].phase = TrkMemory & (!fail | MEM_ERRORS = 1)
  ==>
  begin
    if fail then
      Grant(a, mem[a], true);
    else
      Grant(a, mem[a], false);
    end;
  end;
end;

ruleset a : Addr do
  rule "update pass"
    trk[a].busy & trk[a].upd
  ==>
  begin
    UpdatePass(a);
    TryFree(a);
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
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
  if trk[a].got_dirty then
    dirty := dirty + 1;
  end;
  if binv[a].got_dirty then
    dirty := dirty + 1;
  end;

  for c : Cache do
    alias ln : cache[c].line[a] do
      tag := I;
      if !ln.queued then
        tag := ln.state;
      end;
      held := I;
      if VictimVisible(c, a) then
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
  assert current "readable data is the last write";
  assert dirty <= 1 "dirty data held once";
  assert dirty != 0 | mem[a] "memory current when no one holds dirty data";
  return true;
end;

-- While no tracker or entry holds the line, every holder is listed and an
-- owner in E, O or M is the owner field. A listed cache that no longer holds
-- the line must have its EvictClean or Writeback on the way.
function FilterExact(a : Addr) : boolean;
begin
  if Busy(a) then
    return true;
  end;
  for c : Cache do
    if Holds(c, a) then
      assert Listed(a, c) "snoop filter misses a holder";
    end;
    if HoldsOwned(c, a) then
      assert IsOwner(a, c) "owner field misses the owner";
    end;
    if Listed(a, c) then
      assert Holds(c, a) | Leaving(c, a) "stale snoop filter bit";
    end;
    if IsOwner(a, c) then
      assert HoldsOwned(c, a) | Leaving(c, a) "stale owner field";
    end;
  end;
  return true;
end;

invariant "line coherent"
  forall a : Addr do
    LineCoherent(a) & FilterExact(a)
  endforall;

invariant "resources"
  TrackersUsed() <= TRACKERS & BinvUsed() <= BINV
  & forall a : Addr do !(trk[a].busy & binv[a].busy) endforall;

-- ----------------------------------------------------------------------------
-- Progress
-- ----------------------------------------------------------------------------
-- Once the cores stop, a state short of idle with no rule enabled is a
-- deadlock, which the verifier reports.
function Idle() : boolean;
begin
  return forall a : Addr do
           !Busy(a)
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

-- ----------------------------------------------------------------------------
-- Races reached
-- ----------------------------------------------------------------------------
cover "back-invalidation while the victim's Writeback waits"
  exists a : Addr do exists c : Cache do
    binv[a].busy & cache[c].line[a].victim = VicWbWait
  endexists endexists;

cover "back-invalidation snoops a pinned CLEAN"
  exists a : Addr do exists c : Cache do
    binv[a].busy & cache[c].line[a].mshr = MshrSent & cache[c].line[a].kind = MissClean
    & !isundefined(cache[c].line[a].snoop)
  endexists endexists;

cover "back-invalidation beside an EvictClean in the link"
  exists a : Addr do exists c : Cache do
    binv[a].busy & binv[a].rsp_due[c] & Leaving(c, a)
  endexists endexists;

cover "back-invalidation holds dirty data"
  exists a : Addr do binv[a].got_dirty endexists;

cover "request waits for a back-invalidation"
  exists a : Addr do exists c : Cache do
    binv[a].busy & cache[c].line[a].reqs > 0
  endexists endexists;

cover "Upgrade answered as ReadUnique"
  exists a : Addr do trk[a].busy & trk[a].op = Upgrade & trk[a].kind = TrkGrant endexists;

cover "owner answers SnpShared with S"
  exists a : Addr do
    trk[a].busy & trk[a].upd & trk[a].upd_clear_owner & trk[a].op = ReadShared
    & forall c : Cache do !trk[a].upd_remove[c] endforall
  endexists;

cover "grant in state I after a read error"
  exists a : Addr do exists c : Cache do
    trk[a].busy & trk[a].phase = TrkAck & trk[a].requester = c & trk[a].upd
    & trk[a].upd_remove[c]
  endexists endexists;

cover "read error after the owner answered I"
  exists a : Addr do
    trk[a].busy & trk[a].owner_upd & trk[a].upd_remove[trk[a].owner]
    & trk[a].upd_remove[trk[a].requester]
  endexists;

cover "listed cache left with its EvictClean queued"
  exists a : Addr do exists c : Cache do
    !Busy(a) & Listed(a, c) & !Holds(c, a)
  endexists endexists;
