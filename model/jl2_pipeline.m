-- ============================================================================
-- jl2_pipeline.m : request pipeline of one cache, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  LINE_COUNT   : 2;
  WAYS         : 1;
  MSHRS        : 1;
  REPLAY_DEPTH : 2;
  IQ_DEPTH     : 1;
  STALL_LIMIT  : 8;

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------
type
  LineId : 0..LINE_COUNT-1;
  Way    : 0..WAYS-1;
  MshrId : 0..MSHRS-1;
  Slot   : 0..REPLAY_DEPTH-1;
  State  : enum { I, S, E, O, M };
  SnpOp  : enum { SnpShared, SnpInv };

  -- what the home and the fabric interface do in one cycle
  HomeEvent : enum { HomeNone, SendRequest, HomeOpens, GrantLow, GrantHigh,
                     SendCompAck, SendEvictClean, SendWriteback, HomeWbAck,
                     SendWbData };

  OpKind : enum { OpLoad, OpStore, OpInstall, OpSnoop, OpApply };

  -- one way of the single set, line undefined when I
  TagEntry : record
    line  : LineId;
    state : State;
  end;
  Row : array [Way] of TagEntry;

  -- an op in P0 to P3 with the row it reads
  Op : record
    valid : boolean;
    kind  : OpKind;
    line  : LineId;
    slot  : Slot;
    mshr  : MshrId;
    snoop : SnpOp;
    row   : Row;
  end;

  MshrKind  : enum { MissShared, MissUnique, MissUpgrade };
  MshrPhase : enum { MshrFree, MshrPosted, MshrSent, MshrOpen, MshrGranted,
                     MshrInstall, MshrDrain, MshrAck };
  Mshr : record
    phase  : MshrPhase;
    kind   : MshrKind;
    line   : LineId;
    way    : Way;
    grant  : State;
    upgrade_grant : boolean;
  end;

  VicPhase : enum { VicFree, VicEvict, VicWb, VicWbWait, VicWbData };
  Victim : record
    phase : VicPhase;
    line  : LineId;
    state : State;
  end;

  -- parked or in-flight core request, oldest first
  ReplayState : enum { ReplayFree, ReplayPipe, ReplayParked };
  Replay : record
    state : ReplayState;
    kind  : OpKind;
    line  : LineId;
    age   : Slot;
  end;

  -- snoop of one line, from arrival to its answer
  SnoopPhase : enum { SnoopFree, SnoopArrived, SnoopRead, SnoopPipe };
  Snoop : record
    phase : SnoopPhase;
    op    : SnpOp;
  end;

  -- lookup stage of the snoop engine
  Lookup : record
    valid : boolean;
    line  : LineId;
    row   : Row;
  end;

  -- occupancy, to tell progress while draining
  Progress : record
    replays : 0..REPLAY_DEPTH;
    queued  : 0..LINE_COUNT;
    mshrs   : 0..MSHRS;
    victim  : boolean;
    snoops  : 0..LINE_COUNT;
  end;

  -- tag write of one cycle
  TagWrite : record
    valid : boolean;
    row   : Row;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  core_tags  : Row;
  snoop_tags : Row;
  last_write : TagWrite;

  p1 : Op;
  p2 : Op;
  p3 : Op;

  mshr     : array [MshrId] of Mshr;
  victim   : Victim;
  queued   : array [LineId] of boolean;
  replay   : array [Slot] of Replay;
  snoop    : array [LineId] of Snoop;
  lookup   : Lookup;

  -- home directory entry for this cache
  listed   : array [LineId] of boolean;

  -- core and home have stopped sending work, cycles without progress
  drain    : boolean;
  stall    : 0..STALL_LIMIT;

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

function HitWay(r : Row; l : LineId; var w : Way) : boolean;
begin
  for i : Way do
    if Valid(r[i].state) & r[i].line = l then
      w := i;
      return true;
    end;
  end;
  return false;
end;

function InTags(r : Row; l : LineId) : boolean;
var w : Way;
begin
  return HitWay(r, l, w);
end;

function Holds(v : Victim; l : LineId) : boolean;
begin
  return v.phase != VicFree & Valid(v.state) & v.line = l;
end;

function VictimHolds(l : LineId) : boolean;
begin
  return Holds(victim, l);
end;

function QueuedCount() : 0..LINE_COUNT;
var n : 0..LINE_COUNT;
begin
  n := 0;
  for l : LineId do
    if queued[l] then n := n + 1; end;
  end;
  return n;
end;

function MshrFor(l : LineId; var m : MshrId) : boolean;
begin
  for i : MshrId do
    if mshr[i].phase != MshrFree & mshr[i].line = l then
      m := i;
      return true;
    end;
  end;
  return false;
end;

function HasMshr(l : LineId) : boolean;
var m : MshrId;
begin
  return MshrFor(l, m);
end;

function WayReserved(w : Way) : boolean;
begin
  return exists i : MshrId do mshr[i].phase != MshrFree & mshr[i].way = w endexists;
end;

-- home transaction open for the line: no snoop until it ends
function HomeBusy(l : LineId) : boolean;
begin
  return (exists i : MshrId do
            mshr[i].phase != MshrFree & mshr[i].line = l
            & mshr[i].phase != MshrPosted & mshr[i].phase != MshrSent
          endexists)
         | (victim.phase = VicWbData & victim.line = l);
end;

-- a message for a queued line waits, which promotes the apply
function MessageWaits(l : LineId) : boolean;
begin
  return (exists i : MshrId do
            (mshr[i].phase = MshrPosted | mshr[i].phase = MshrAck) & mshr[i].line = l
          endexists)
         | ((victim.phase = VicEvict | victim.phase = VicWb) & victim.line = l);
end;

procedure ApplyWrite(var r : Row; w : TagWrite);
begin
  if w.valid then
    r := w.row;
  end;
end;

procedure ClearOp(var x : Op);
begin
  undefine x;
  x.valid := false;
end;

procedure ClearMshr(i : MshrId);
begin
  undefine mshr[i];
  mshr[i].phase := MshrFree;
end;

procedure ClearVictim();
begin
  undefine victim;
  victim.phase := VicFree;
end;

procedure ClearSnoop(l : LineId);
begin
  undefine snoop[l];
  snoop[l].phase := SnoopFree;
end;

procedure SetWay(var r : Row; w : Way; l : LineId; s : State);
begin
  if Valid(s) then
    r[w].line := l;
    r[w].state := s;
  else
    undefine r[w].line;
    r[w].state := I;
  end;
end;

-- ----------------------------------------------------------------------------
-- Replay queue
-- ----------------------------------------------------------------------------
-- age 0 is the oldest request
function OlderForLine(k : Slot; l : LineId) : boolean;
begin
  return exists j : Slot do
           replay[j].state != ReplayFree & replay[j].line = l
           & replay[j].age < replay[k].age
         endexists;
end;

function StoreAhead(k : Slot; l : LineId) : boolean;
begin
  return exists j : Slot do
           replay[j].state != ReplayFree & replay[j].line = l
           & replay[j].kind = OpStore & replay[j].age < replay[k].age
         endexists;
end;

function ReplayCount() : 0..REPLAY_DEPTH;
var n : 0..REPLAY_DEPTH;
begin
  n := 0;
  for j : Slot do
    if replay[j].state != ReplayFree then n := n + 1; end;
  end;
  return n;
end;

procedure ReplayRemove(k : Slot);
begin
  for j : Slot do
    if replay[j].state != ReplayFree & replay[j].age > replay[k].age then
      replay[j].age := replay[j].age - 1;
    end;
  end;
  undefine replay[k];
  replay[k].state := ReplayFree;
end;

function ReplayFreeSlot(var k : Slot) : boolean;
begin
  for j : Slot do
    if replay[j].state = ReplayFree then
      k := j;
      return true;
    end;
  end;
  return false;
end;

-- a parked request may go again once nothing ahead of it for its line is
-- waiting and the line is no longer held by a miss or a victim
function ReplayReady(k : Slot) : boolean;
var l : LineId;
    m : MshrId;
begin
  if replay[k].state != ReplayParked then
    return false;
  end;
  l := replay[k].line;
  if OlderForLine(k, l) | VictimHolds(l) then
    return false;
  end;
  if MshrFor(l, m) then
    return mshr[m].phase = MshrDrain;
  end;
  return true;
end;

-- ----------------------------------------------------------------------------
-- P3: execute
-- ----------------------------------------------------------------------------
-- Park the request of op x in its replay slot.
procedure Park(x : Op);
begin
  replay[x.slot].state := ReplayParked;
end;

procedure Retire(x : Op);
begin
  ReplayRemove(x.slot);
end;

-- MSHR allocation with way reservation and victim handoff
procedure Allocate(x : Op; kind : MshrKind; var w : TagWrite);
var m    : MshrId;
    way  : Way;
    free : boolean;
    got  : boolean;
begin
  -- free MSHR
  got := false;
  for i : MshrId do
    if !got & mshr[i].phase = MshrFree then
      m := i;
      got := true;
    end;
  end;
  if !got then
    Park(x);
    return;
  end;

  -- way: an invalid unreserved way first, then a valid unreserved one
  free := false;
  for i : Way do
    if !free & !WayReserved(i) & !Valid(core_tags[i].state) then
      way := i;
      free := true;
    end;
  end;
  if !free then
    for i : Way do
      if !free & !WayReserved(i) then
        way := i;
        free := true;
      end;
    end;
  end;
  if !free then
    Park(x);
    return;
  end;

  -- victim handoff in the same cycle
  if Valid(core_tags[way].state) then
    if queued[core_tags[way].line] then
      -- silent eviction applies the entry
      queued[core_tags[way].line] := false;
    elsif victim.phase != VicFree then
      Park(x);
      return;
    else
      victim.line := core_tags[way].line;
      victim.state := core_tags[way].state;
      if Dirty(victim.state) then
        victim.phase := VicWb;
      else
        victim.phase := VicEvict;
      end;
    end;
    w.valid := true;
    w.row := core_tags;
    SetWay(w.row, way, x.line, I);
  end;

  mshr[m].phase := MshrPosted;
  mshr[m].kind := kind;
  mshr[m].line := x.line;
  mshr[m].way := way;

  -- the install answers a load, a store waits in the replay queue
  if x.kind = OpLoad then
    Retire(x);
  else
    Park(x);
  end;
end;

procedure ExecuteCore(x : Op; var w : TagWrite);
var way : Way;
    hit : boolean;
    m   : MshrId;
begin
  hit := HitWay(core_tags, x.line, way);

  -- per-line order and open transactions come first
  if OlderForLine(x.slot, x.line) | VictimHolds(x.line) then
    Park(x);
    return;
  end;
  if MshrFor(x.line, m) then
    if mshr[m].phase != MshrDrain then
      Park(x);
      return;
    end;
    if x.kind = OpStore & !(hit & (core_tags[way].state = E | core_tags[way].state = M)) then
      -- needs an upgrade once the open miss retires
      Park(x);
      return;
    end;
  end;

  if x.kind = OpLoad then
    if hit then
      Retire(x);
    else
      Allocate(x, MissShared, w);
    end;
  else
    if hit & (core_tags[way].state = E | core_tags[way].state = M) & !queued[x.line] then
      w.valid := true;
      w.row := core_tags;
      SetWay(w.row, way, x.line, M);
      Retire(x);
    elsif hit then
      -- S or O: the Upgrade reserves the way holding the line
      if exists i : MshrId do mshr[i].phase = MshrFree endexists then
        for i : MshrId do
          if mshr[i].phase = MshrFree & !HasMshr(x.line) then
            mshr[i].phase := MshrPosted;
            mshr[i].kind := MissUpgrade;
            mshr[i].line := x.line;
            mshr[i].way := way;
          end;
        end;
      end;
      Park(x);
    else
      Allocate(x, MissUnique, w);
    end;
  end;
end;

procedure ExecuteInstall(x : Op; var w : TagWrite);
var i : MshrId;
begin
  i := x.mshr;
  assert mshr[i].phase = MshrInstall "install without a grant";
  w.valid := true;
  w.row := core_tags;
  SetWay(w.row, mshr[i].way, mshr[i].line, mshr[i].grant);
  queued[mshr[i].line] := false;
  mshr[i].phase := MshrDrain;
end;

-- snoop op: state decided at P2 from the forwarded core row
procedure ExecuteSnoop(x : Op; var w : TagWrite);
var way : Way;
    s   : State;
begin
  if !HitWay(x.row, x.line, way) then
    -- the line left for the victim buffer, look it up again
    snoop[x.line].phase := SnoopArrived;
    return;
  end;
  s := x.row[way].state;
  if x.snoop = SnpShared then
    if s = E then s := S; elsif s = M then s := O; end;
  else
    s := I;
    queued[x.line] := false;
    listed[x.line] := false;
  end;
  w.valid := true;
  w.row := core_tags;
  SetWay(w.row, way, x.line, s);
  if s = I then
    for i : MshrId do
      if mshr[i].phase = MshrPosted & mshr[i].line = x.line & mshr[i].kind = MissUpgrade then
        mshr[i].kind := MissUnique;
      end;
    end;
  end;
  ClearSnoop(x.line);
end;

procedure ExecuteApply(x : Op; var w : TagWrite);
var way : Way;
begin
  if HitWay(core_tags, x.line, way) & queued[x.line] then
    w.valid := true;
    w.row := core_tags;
    SetWay(w.row, way, x.line, I);
    for i : MshrId do
      if mshr[i].phase = MshrPosted & mshr[i].line = x.line & mshr[i].kind = MissUpgrade then
        mshr[i].kind := MissUnique;
      end;
    end;
  end;
  queued[x.line] := false;
end;

-- ----------------------------------------------------------------------------
-- Snoop engine lookup
-- ----------------------------------------------------------------------------
-- Samples the forwarded snoop row, the victim buffer and the queue in one
-- cycle. Answers are posted at once. E, O and M, and S when the queue is full,
-- go through the pipeline as snoop ops.
procedure LookupDecide(l : LineId; victim0 : Victim; queued0 : array [LineId] of boolean;
                       var push : boolean);
var way : Way;
    op  : SnpOp;
    n   : 0..LINE_COUNT;
begin
  op := snoop[l].op;
  push := false;
  if Holds(victim0, l) then
    assert !InTags(lookup.row, l) "line in the tags and the victim buffer";
    if op = SnpShared then
      if Dirty(victim.state) then victim.state := O; else victim.state := S; end;
    else
      victim.state := I;
      listed[l] := false;
      if victim.phase = VicEvict then
        ClearVictim();
      end;
    end;
    ClearSnoop(l);
  elsif !HitWay(lookup.row, l, way) then
    listed[l] := false;
    ClearSnoop(l);
  else
    assert !queued0[l] "snoop on a queued line";
    n := 0;
    for j : LineId do
      if queued0[j] then n := n + 1; end;
    end;
    if lookup.row[way].state = S & op = SnpShared then
      ClearSnoop(l);
    elsif lookup.row[way].state = S & n < IQ_DEPTH & op = SnpInv then
      push := true;
      listed[l] := false;
      ClearSnoop(l);
    else
      snoop[l].phase := SnoopPipe;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for w : Way do
    SetWay(core_tags, w, core_tags[w].line, I);
  end;
  snoop_tags := core_tags;
  undefine last_write;
  last_write.valid := false;
  ClearOp(p1);
  ClearOp(p2);
  ClearOp(p3);
  for i : MshrId do ClearMshr(i); end;
  ClearVictim();
  for l : LineId do
    queued[l] := false;
    listed[l] := false;
    ClearSnoop(l);
  end;
  for k : Slot do
    undefine replay[k];
    replay[k].state := ReplayFree;
  end;
  undefine lookup;
  lookup.valid := false;
  drain := false;
  stall := 0;
end;

-- ----------------------------------------------------------------------------
-- Environment: home and fabric interface
-- ----------------------------------------------------------------------------
function SnoopAllowed(kind : 0..2; l : LineId) : boolean;
begin
  if kind = 0 then
    return l = 0;
  end;
  return snoop[l].phase = SnoopFree & listed[l] & !HomeBusy(l);
end;

-- The fabric interface sends when a credit is there and the line has no
-- queued invalidation. At most one fabric event is taken per cycle.
function HomeAllowed(e : HomeEvent; i : MshrId) : boolean;
begin
  switch e
  case HomeNone:       return i = 0;
  case SendRequest:    return mshr[i].phase = MshrPosted & !queued[mshr[i].line];
  case HomeOpens:      return mshr[i].phase = MshrSent & snoop[mshr[i].line].phase = SnoopFree;
  case GrantLow, GrantHigh:
                       return mshr[i].phase = MshrOpen;
  case SendCompAck:    return mshr[i].phase = MshrAck & !queued[mshr[i].line];
  case SendEvictClean: return i = 0 & victim.phase = VicEvict & !queued[victim.line];
  case SendWriteback:  return i = 0 & victim.phase = VicWb & !queued[victim.line];
  case HomeWbAck:      return i = 0 & victim.phase = VicWbWait;
  case SendWbData:     return i = 0 & victim.phase = VicWbData;
  endswitch;
end;

-- while draining the home answers as soon as it can
function HomeWork() : boolean;
begin
  return exists i : MshrId do
           exists e : HomeEvent do
             e != HomeNone & HomeAllowed(e, i)
           endexists
         endexists;
end;

procedure HomeStep(e : HomeEvent; i : MshrId);
var way : Way;
    g   : State;
begin
  switch e
  case HomeNone:
  case SendRequest:
    mshr[i].phase := MshrSent;
  case HomeOpens:
    mshr[i].phase := MshrOpen;
  case GrantLow, GrantHigh:
    -- ReadShared gets S or E, the others E or M
    if mshr[i].kind = MissShared then
      if e = GrantLow then g := S; else g := E; end;
    else
      if e = GrantLow then g := E; else g := M; end;
    end;
    mshr[i].grant := g;
    -- an Upgrade from a cache that lost the line is answered with data
    mshr[i].upgrade_grant := mshr[i].kind = MissUpgrade
                             & HitWay(core_tags, mshr[i].line, way)
                             & !queued[mshr[i].line];
    if mshr[i].upgrade_grant then
      assert way = mshr[i].way "Upgrade line outside its reserved way";
    end;
    mshr[i].phase := MshrGranted;
    listed[mshr[i].line] := true;
  case SendCompAck:
    ClearMshr(i);
  case SendEvictClean:
    listed[victim.line] := false;
    ClearVictim();
  case SendWriteback:
    victim.phase := VicWbWait;
  case HomeWbAck:
    victim.phase := VicWbData;
  case SendWbData:
    listed[victim.line] := false;
    ClearVictim();
  endswitch;
end;

-- ----------------------------------------------------------------------------
-- Clock edge
-- ----------------------------------------------------------------------------
-- ----------------------------------------------------------------------------
-- Progress
-- ----------------------------------------------------------------------------
function Idle() : boolean;
begin
  return !p1.valid & !p2.valid & !p3.valid & !lookup.valid
         & victim.phase = VicFree
         & (forall i : MshrId do mshr[i].phase = MshrFree endforall)
         & (forall k : Slot do replay[k].state = ReplayFree endforall)
         & (forall l : LineId do !queued[l] & snoop[l].phase = SnoopFree endforall);
end;

function Snapshot() : Progress;
var n : Progress;
begin
  n.replays := ReplayCount();
  n.queued := QueuedCount();
  n.mshrs := 0;
  for i : MshrId do
    if mshr[i].phase != MshrFree then n.mshrs := n.mshrs + 1; end;
  end;
  n.victim := victim.phase != VicFree;
  n.snoops := 0;
  for l : LineId do
    if snoop[l].phase != SnoopFree then n.snoops := n.snoops + 1; end;
  end;
  return n;
end;

function Finished(b : Progress) : boolean;
var n : Progress;
begin
  n := Snapshot();
  return n.replays < b.replays | n.queued < b.queued | n.mshrs < b.mshrs
         | (b.victim & !n.victim) | n.snoops < b.snoops;
end;

-- One clock edge: the home and the core act, then every stage advances.
-- A core request that P0 does not take is dropped and offered again later.
ruleset ck : 0..2; cl : LineId; sk : 0..2; sl : LineId; he : HomeEvent; hi : MshrId do
rule "cycle"
  (ck != 0 | cl = 0) & SnoopAllowed(sk, sl) & HomeAllowed(he, hi)
  & (!drain | (ck = 0 & sk = 0 & !Idle() & (he != HomeNone | !HomeWork())))
==>
var w      : TagWrite;
    x0     : Op;
    picked : boolean;
    k      : Slot;
    ready  : boolean;
    push   : boolean;
    victim0 : Victim;
    queued0 : array [LineId] of boolean;
    before  : Progress;
begin
  before := Snapshot();
  if sk != 0 then
    snoop[sl].phase := SnoopArrived;
    if sk = 1 then snoop[sl].op := SnpShared; else snoop[sl].op := SnpInv; end;
  end;
  HomeStep(he, hi);

  undefine w;
  w.valid := false;
  victim0 := victim;
  queued0 := queued;

  -- snoop lookup compares the row read last cycle, forwarding that cycle's
  -- write, with the victim buffer and the queue as they stand at the edge
  if lookup.valid then
    ApplyWrite(lookup.row, last_write);
    assert lookup.row = snoop_tags "snoop lookup on a stale row";
  end;

  -- P3: older op writes both tag copies at the end of the cycle
  if p3.valid then
    assert p3.row = core_tags "op acts on stale tags";
    switch p3.kind
    case OpLoad, OpStore: ExecuteCore(p3, w);
    case OpInstall:       ExecuteInstall(p3, w);
    case OpSnoop:         ExecuteSnoop(p3, w);
    case OpApply:         ExecuteApply(p3, w);
    endswitch;
  end;

  if lookup.valid then
    LookupDecide(lookup.line, victim0, queued0, push);
    if push then
      queued[lookup.line] := true;
    end;
    undefine lookup;
    lookup.valid := false;
  end;

  -- snoop lookup reads one arrived snoop
  for l : LineId do
    if !lookup.valid & snoop[l].phase = SnoopArrived then
      lookup.valid := true;
      lookup.line := l;
      lookup.row := snoop_tags;
      snoop[l].phase := SnoopRead;
    end;
  end;

  -- MSHR drain: CompAck once every target the grant can serve has passed
  -- P3. Under an S grant only the loads ahead of the first store count,
  -- because the loads behind it wait for the store and its Upgrade.
  for i : MshrId do
    if mshr[i].phase = MshrDrain then
      ready := true;
      for j : Slot do
        if replay[j].state != ReplayFree & replay[j].line = mshr[i].line
           & (mshr[i].grant != S
              | (replay[j].kind = OpLoad & !StoreAhead(j, mshr[i].line))) then
          ready := false;
        end;
      end;
      if ready then
        mshr[i].phase := MshrAck;
      end;
    end;
  end;

  -- P0 arbitration: snoop ops, installs, promoted applies, replays, core,
  -- idle applies
  ClearOp(x0);
  picked := false;
  for l : LineId do
    if !picked & snoop[l].phase = SnoopPipe
       & !(p1.valid & p1.kind = OpSnoop & p1.line = l)
       & !(p2.valid & p2.kind = OpSnoop & p2.line = l)
       & !(p3.valid & p3.kind = OpSnoop & p3.line = l) then
      x0.kind := OpSnoop;
      x0.line := l;
      x0.snoop := snoop[l].op;
      picked := true;
    end;
  end;
  for i : MshrId do
    if !picked & mshr[i].phase = MshrGranted then
      x0.kind := OpInstall;
      x0.line := mshr[i].line;
      x0.mshr := i;
      mshr[i].phase := MshrInstall;
      picked := true;
    end;
  end;
  for l : LineId do
    if !picked & queued[l] & MessageWaits(l)
       & !(p1.valid & p1.kind = OpApply & p1.line = l)
       & !(p2.valid & p2.kind = OpApply & p2.line = l)
       & !(p3.valid & p3.kind = OpApply & p3.line = l) then
      x0.kind := OpApply;
      x0.line := l;
      picked := true;
    end;
  end;
  for j : Slot do
    if !picked & ReplayReady(j) then
      x0.kind := replay[j].kind;
      x0.line := replay[j].line;
      x0.slot := j;
      replay[j].state := ReplayPipe;
      picked := true;
    end;
  end;
  if !picked & ck != 0 & ReplayFreeSlot(k) then
    if ck = 1 then x0.kind := OpLoad; else x0.kind := OpStore; end;
    x0.line := cl;
    x0.slot := k;
    replay[k].state := ReplayPipe;
    replay[k].kind := x0.kind;
    replay[k].line := cl;
    replay[k].age := ReplayCount() - 1;
    picked := true;
  end;
  for l : LineId do
    if !picked & queued[l]
       & !(p1.valid & p1.kind = OpApply & p1.line = l)
       & !(p2.valid & p2.kind = OpApply & p2.line = l)
       & !(p3.valid & p3.kind = OpApply & p3.line = l) then
      x0.kind := OpApply;
      x0.line := l;
      picked := true;
    end;
  end;
  if picked then
    x0.valid := true;
    -- P0 issues the read, which returns the row before this cycle's write
    x0.row := core_tags;
  end;

  -- P2 takes the newer row from the write at P3 in this cycle
  if p2.valid then
    ApplyWrite(p2.row, w);
  end;

  -- P1 takes the newer row from last cycle's write and this cycle's
  if p1.valid then
    ApplyWrite(p1.row, last_write);
    ApplyWrite(p1.row, w);
  end;

  -- advance
  p3 := p2;
  p2 := p1;
  p1 := x0;

  if w.valid then
    core_tags := w.row;
    snoop_tags := w.row;
  end;
  last_write := w;

  -- while draining, some request, miss, victim, entry or snoop must finish
  -- within STALL_LIMIT cycles
  if drain then
    if Finished(before) | he != HomeNone then
      stall := 0;
    else
      assert stall < STALL_LIMIT "no progress while draining";
      stall := stall + 1;
    end;
  end;
end;
end;

rule "core and home stop"
  !drain
==>
begin
  drain := true;
  stall := 0;
end;

rule "core and home resume"
  drain & Idle()
==>
begin
  drain := false;
  stall := 0;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "tag copies agree"
  core_tags = snoop_tags;

invariant "line in exactly one place"
  forall l : LineId do
    !(InTags(core_tags, l) & VictimHolds(l))
    & forall a : Way do
        forall b : Way do
          a = b | !Valid(core_tags[a].state) | !Valid(core_tags[b].state)
          | core_tags[a].line != core_tags[b].line
        endforall
      endforall
  endforall;

-- A push in the cycle that hands the line to the victim buffer leaves the
-- entry beside a clean victim, whose EvictClean then waits for the apply.
invariant "queued lines are S in the tags or the victim buffer"
  forall l : LineId do
    queued[l] -> ((exists w : Way do
                     core_tags[w].state = S & core_tags[w].line = l
                   endexists)
                  | (victim.phase = VicEvict & victim.line = l & victim.state = S))
  endforall;

invariant "one miss per line"
  forall i : MshrId do
    forall j : MshrId do
      i = j | mshr[i].phase = MshrFree | mshr[j].phase = MshrFree
      | mshr[i].line != mshr[j].line
    endforall
  endforall;
