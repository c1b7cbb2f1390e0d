-- ============================================================================
-- jl2_hn_pipeline.m : home request queue and H0 to H3, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
const
  REQ_DEPTH    : 3;
  TRACKERS     : 2;
  BINV         : 1;
  LINE_COUNT   : 3;
  SET_COUNT    : 2;
  STALL_LIMIT  : 10;
  ARRIVE_CODES : LINE_COUNT * 3;

  -- Two older requests of the holder's bank and the holder's own pass take
  -- four cycles each, and the update passes of both trackers may go first.
  HOLD_LIMIT   : 16;

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------
type
  LineId : 0..LINE_COUNT-1;
  SetId  : 0..SET_COUNT-1;
  Slot   : scalarset(REQ_DEPTH);
  Age    : 0..REQ_DEPTH-1;
  TrkId  : scalarset(TRACKERS);
  BinvId : scalarset(BINV);

  -- ReadShared, ReadUnique and Upgrade differ only in the tracker's plan
  ReqKind  : enum { ReqRead, ReqWriteback, ReqEvict };
  WaitKind : enum { WaitNone, WaitSlot, WaitTrk, WaitBinv };
  PassState : enum { PassNone, PassWanted, PassPipe, PassDone };

  Entry : record
    valid     : boolean;
    line      : LineId;
    kind      : ReqKind;
    age       : Age;
    wait      : WaitKind;
    wait_slot : Slot;
    wait_trk  : TrkId;
    wait_binv : BinvId;
    pipe      : boolean;
    lost      : boolean;
  end;

  -- one way per set, the line undefined when invalid
  SfSet : record
    valid : boolean;
    line  : LineId;
  end;

  Tracker : record
    busy  : boolean;
    line  : LineId;
    holds : boolean;
    pass  : PassState;
  end;

  Binv : record
    busy : boolean;
    line : LineId;
  end;

  -- H1 to H3: a request or an update pass with the set it read at H0
  Stage : record
    valid  : boolean;
    update : boolean;
    slot   : Slot;
    trk    : TrkId;
    set    : SetId;
    read   : SfSet;
    stale  : boolean;
  end;

  -- what a handle or slot reports to the queue in one cycle
  Broadcast : record
    leave      : boolean;
    leave_slot : Slot;
    leave_trk  : boolean;
    leave_idx  : TrkId;
    free       : boolean;
    free_binv  : boolean;
    free_trk   : TrkId;
    free_idx   : BinvId;
  end;

  EnvEvent : enum { EnvNone, EnvFreeTrk, EnvFreeBinv, EnvPass };
  EnvMove : record
    kind : EnvEvent;
    trk  : TrkId;
    binv : BinvId;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------
var
  queue : array [Slot] of Entry;
  sf    : array [SetId] of SfSet;
  trk   : array [TrkId] of Tracker;
  binv  : array [BinvId] of Binv;
  h1    : Stage;
  h2    : Stage;
  h3    : Stage;
  held  : 0..HOLD_LIMIT;

  drain : boolean;
  stall : 0..STALL_LIMIT;

-- ----------------------------------------------------------------------------
-- Address map
-- ----------------------------------------------------------------------------
-- Lines 0 and 1 share set 0, the last line has set 1. Each set is its own
-- bank, so the bank rule and the set rule coincide.
function SetOf(l : LineId) : SetId;
begin
  if l = LINE_COUNT - 1 then
    return SET_COUNT - 1;
  end;
  return 0;
end;

-- ----------------------------------------------------------------------------
-- Clearing idle fields
-- ----------------------------------------------------------------------------
procedure ClearEntry(s : Slot);
begin
  undefine queue[s];
  queue[s].valid := false;
end;

procedure ClearStage(var x : Stage);
begin
  undefine x;
  x.valid := false;
end;

procedure ClearTracker(t : TrkId);
begin
  undefine trk[t];
  trk[t].busy := false;
end;

procedure ClearBinv(b : BinvId);
begin
  undefine binv[b];
  binv[b].busy := false;
end;

procedure ClearWait(s : Slot);
begin
  queue[s].wait := WaitNone;
  undefine queue[s].wait_slot;
  undefine queue[s].wait_trk;
  undefine queue[s].wait_binv;
end;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function Count() : 0..REQ_DEPTH;
var n : 0..REQ_DEPTH;
begin
  n := 0;
  for s : Slot do
    if queue[s].valid then n := n + 1; end;
  end;
  return n;
end;

function Older(a : Slot; b : Slot) : boolean;
begin
  return queue[a].age < queue[b].age;
end;

function FreeTrackers() : 0..TRACKERS;
var n : 0..TRACKERS;
begin
  n := 0;
  for t : TrkId do
    if !trk[t].busy then n := n + 1; end;
  end;
  return n;
end;

function FreeBinv() : 0..BINV;
var n : 0..BINV;
begin
  n := 0;
  for b : BinvId do
    if !binv[b].busy then n := n + 1; end;
  end;
  return n;
end;

-- the way of set x is held by a live tracker
function WayHeld(x : SetId) : boolean;
begin
  return exists t : TrkId do
           trk[t].busy & trk[t].holds & SetOf(trk[t].line) = x
         endexists;
end;

function StageBusy(x : SetId) : boolean;
begin
  return (h1.valid & h1.set = x) | (h2.valid & h2.set = x) | (h3.valid & h3.set = x);
end;

procedure RemoveEntry(s : Slot);
begin
  for j : Slot do
    if queue[j].valid & queue[j].age > queue[s].age then
      queue[j].age := queue[j].age - 1;
    end;
  end;
  ClearEntry(s);
end;

-- ----------------------------------------------------------------------------
-- Wait records
-- ----------------------------------------------------------------------------
-- What a request for line l must wait on, from the state at the start of
-- the cycle: the youngest older request of the line, else the tracker or
-- entry holding it. The caller passes the slot itself for an arrival, which
-- is younger than every valid entry.
procedure WaitFor(s : Slot; l : LineId; arriving : boolean);
var found : boolean;
    best  : Slot;
begin
  ClearWait(s);
  found := false;
  for j : Slot do
    if j != s & queue[j].valid & queue[j].line = l & (arriving | Older(j, s)) then
      if !found | Older(best, j) then
        best := j;
        found := true;
      end;
    end;
  end;
  if found then
    queue[s].wait := WaitSlot;
    queue[s].wait_slot := best;
    return;
  end;
  for t : TrkId do
    if trk[t].busy & trk[t].line = l then
      queue[s].wait := WaitTrk;
      queue[s].wait_trk := t;
      return;
    end;
  end;
  for b : BinvId do
    if binv[b].busy & binv[b].line = l then
      queue[s].wait := WaitBinv;
      queue[s].wait_binv := b;
      return;
    end;
  end;
end;

-- A slot that leaves hands its waiter to the tracker it took, a freed
-- tracker or entry makes its waiters ready.
procedure Wakeup(cast : Broadcast);
begin
  for s : Slot do
    if queue[s].valid then
      if cast.leave & queue[s].wait = WaitSlot & queue[s].wait_slot = cast.leave_slot then
        ClearWait(s);
        if cast.leave_trk then
          queue[s].wait := WaitTrk;
          queue[s].wait_trk := cast.leave_idx;
        end;
      end;
      if cast.free & !cast.free_binv & queue[s].wait = WaitTrk
         & queue[s].wait_trk = cast.free_trk then
        ClearWait(s);
      end;
      if cast.free & cast.free_binv & queue[s].wait = WaitBinv
         & queue[s].wait_binv = cast.free_idx then
        ClearWait(s);
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- H3: recheck, snoop filter write, allocation
-- ----------------------------------------------------------------------------
-- The oldest request that lost for a resource holds the reservation.
function Holder(var h : Slot) : boolean;
var found : boolean;
begin
  found := false;
  for j : Slot do
    if queue[j].valid & queue[j].lost & (!found | Older(j, h)) then
      h := j;
      found := true;
    end;
  end;
  return found;
end;

-- A younger allocation must leave a tracker and an entry free, and take
-- no way of the holder's set, whatever the holder lacked when it lost. Its
-- needs change when an older request moves its line out of the set.
function LeavesEnough(s : Slot; victim : boolean; takes_way : boolean; x : SetId) : boolean;
var h : Slot;
begin
  if !Holder(h) | h = s | Older(s, h) then
    return true;
  end;
  if FreeTrackers() < 2 then
    return false;
  end;
  if (victim & FreeBinv() < 2) | FreeBinv() < 1 then
    return false;
  end;
  if takes_way & x = SetOf(queue[h].line) then
    return false;
  end;
  return true;
end;

-- The holder could allocate in the given view: its line is idle, and a
-- tracker, an entry and the way it needs now are free.
function HolderFree(h : Slot; t_view : array [TrkId] of Tracker; b_view : array [BinvId] of Binv;
                    f_view : array [SetId] of SfSet) : boolean;
var l        : LineId;
    x        : SetId;
    need_way : boolean;
begin
  l := queue[h].line;
  x := SetOf(l);
  if (exists t : TrkId do t_view[t].busy & t_view[t].line = l endexists)
     | (exists b : BinvId do b_view[b].busy & b_view[b].line = l endexists) then
    return false;
  end;
  need_way := queue[h].kind = ReqRead & !(f_view[x].valid & f_view[x].line = l);
  return (exists t : TrkId do !t_view[t].busy endexists)
         & (!(need_way & f_view[x].valid) | exists b : BinvId do !b_view[b].busy endexists)
         & (!need_way | !exists t : TrkId do
                           t_view[t].busy & t_view[t].holds & SetOf(t_view[t].line) = x
                         endexists);
end;

procedure FirstFreeTracker(var t : TrkId);
var got : boolean;
begin
  got := false;
  for i : TrkId do
    if !got & !trk[i].busy then
      t := i;
      got := true;
    end;
  end;
  assert got "no free tracker";
end;

procedure FirstFreeBinv(var b : BinvId);
var got : boolean;
begin
  got := false;
  for i : BinvId do
    if !got & !binv[i].busy then
      b := i;
      got := true;
    end;
  end;
  assert got "no free entry";
end;

-- Sets wrote when the stage writes its set. The allocation goes into
-- trk_next and binv_next, which the queue and H3 see from the next cycle.
procedure H3Request(var cast : Broadcast; var wrote : boolean;
                    var trk_next : array [TrkId] of Tracker;
                    var binv_next : array [BinvId] of Binv;
                    var sf_next : array [SetId] of SfSet;
                    env_evict : boolean);
var s        : Slot;
    l        : LineId;
    x        : SetId;
    hit      : boolean;
    victim   : boolean;
    ok       : boolean;
    t        : TrkId;
    b        : BinvId;
    h        : Slot;
    need_trk : boolean;
begin
  s := h3.slot;
  l := queue[s].line;
  x := h3.set;
  wrote := false;
  assert !h3.stale "set written from an overtaken read";
  queue[s].pipe := false;

  -- line busy: back to the queue, waiting on the holder
  if (exists i : TrkId do trk[i].busy & trk[i].line = l endexists)
     | (exists i : BinvId do binv[i].busy & binv[i].line = l endexists) then
    WaitFor(s, l, false);
    return;
  end;

  hit := h3.read.valid & h3.read.line = l;
  need_trk := queue[s].kind != ReqEvict;
  victim := queue[s].kind = ReqRead & !hit & h3.read.valid;

  -- resources, then the reservation
  ok := true;
  if need_trk & FreeTrackers() = 0 then ok := false; end;
  if victim & (FreeBinv() = 0 | WayHeld(x)) then ok := false; end;
  if ok & need_trk & !LeavesEnough(s, victim, hit | queue[s].kind = ReqRead, x) then
    cover "younger request held back by the reservation" true;
    ok := false;
  end;
  if !ok then
    queue[s].lost := true;
    return;
  end;

  -- per-line order
  assert !exists j : Slot do
            queue[j].valid & j != s & queue[j].line = l & Older(j, s)
          endexists "request served ahead of an older one of its line";

  if need_trk then
    FirstFreeTracker(t);
    trk_next[t].busy := true;
    trk_next[t].line := l;
    trk_next[t].holds := hit | queue[s].kind = ReqRead;
    trk_next[t].pass := PassNone;
  end;
  if victim then
    FirstFreeBinv(b);
    binv_next[b].busy := true;
    binv_next[b].line := h3.read.line;
  end;

  -- snoop filter write
  if queue[s].kind = ReqRead then
    sf_next[x].valid := true;
    sf_next[x].line := l;
    wrote := true;
  elsif queue[s].kind = ReqEvict & hit then
    if env_evict then
      undefine sf_next[x];
      sf_next[x].valid := false;
    end;
    wrote := true;
  elsif hit then
    wrote := true;
  end;

  -- a younger allocation must leave the holder what it needs
  if Holder(h) then
    if h = s then
      cover "reservation holder allocates" true;
      held := 0;
    elsif Older(h, s) & HolderFree(h, trk, binv, sf) then
      assert HolderFree(h, trk_next, binv_next, sf_next)
        "younger request took what the holder needs";
    end;
  end;

  cast.leave := true;
  cast.leave_slot := s;
  cast.leave_trk := need_trk;
  if need_trk then
    cast.leave_idx := t;
  end;
  RemoveEntry(s);
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for s : Slot do ClearEntry(s); end;
  for x : SetId do
    undefine sf[x];
    sf[x].valid := false;
  end;
  for t : TrkId do ClearTracker(t); end;
  for b : BinvId do ClearBinv(b); end;
  ClearStage(h1);
  ClearStage(h2);
  ClearStage(h3);
  held := 0;
  drain := false;
  stall := 0;
end;

-- ----------------------------------------------------------------------------
-- Clock edge
-- ----------------------------------------------------------------------------
function Idle() : boolean;
begin
  return Count() = 0 & !h1.valid & !h2.valid & !h3.valid
         & (forall t : TrkId do !trk[t].busy endforall)
         & (forall b : BinvId do !binv[b].busy endforall);
end;

function CanFreeTrk(t : TrkId) : boolean;
begin
  return trk[t].busy & (trk[t].pass = PassNone | trk[t].pass = PassDone);
end;

function CanPass(t : TrkId) : boolean;
begin
  return trk[t].busy & trk[t].holds & trk[t].pass = PassNone;
end;

-- while draining, a tracker or entry that can free does so
function EnvWork() : boolean;
begin
  return (exists t : TrkId do CanFreeTrk(t) endexists)
         | (exists b : BinvId do binv[b].busy endexists);
end;

-- arrive picks the line and kind of a new request, 0 for none. Line
-- LINE_COUNT-1 only reads.
function ArriveAllowed(arrive : 0..ARRIVE_CODES) : boolean;
begin
  return arrive = 0
         | (!drain & Count() < REQ_DEPTH
            & (arrive <= (LINE_COUNT - 1) * 3 | (arrive - 1) % 3 = 0));
end;

function EvictAllowed(evict : boolean) : boolean;
begin
  return !evict | (h3.valid & !h3.update & queue[h3.slot].kind = ReqEvict);
end;

-- One clock edge. The event names what the trackers and entries do, and
-- evict whether an EvictClean at H3 empties its entry.
procedure Cycle(arrive : 0..ARRIVE_CODES; env : EnvMove; evict : boolean);
var cast      : Broadcast;
    wrote     : boolean;
    wrote_set : SetId;
    trk_next  : array [TrkId] of Tracker;
    binv_next : array [BinvId] of Binv;
    sf_next   : array [SetId] of SfSet;
    queue0    : array [Slot] of Entry;
    pick      : Stage;
    n         : Slot;
    got       : boolean;
    best      : Slot;
    h         : Slot;
    progress  : boolean;
begin
  undefine cast;
  cast.leave := false;
  cast.free := false;
  queue0 := queue;
  trk_next := trk;
  binv_next := binv;
  sf_next := sf;
  wrote := false;
  progress := false;
  -- arrival: compare with the trackers, entries and older requests
  if arrive != 0 then
    got := false;
    for s : Slot do
      if !got & !queue[s].valid then
        n := s;
        got := true;
      end;
    end;
    queue[n].valid := true;
    queue[n].line := (arrive - 1) / 3;
    switch (arrive - 1) % 3
    case 0: queue[n].kind := ReqRead;
    case 1: queue[n].kind := ReqWriteback;
    else    queue[n].kind := ReqEvict;
    endswitch;
    queue[n].age := Count() - 1;
    queue[n].pipe := false;
    queue[n].lost := false;
    WaitFor(n, queue[n].line, true);
  end;

  -- H3
  if h3.valid then
    wrote_set := h3.set;
    if h3.update then
      assert !h3.stale "update pass written from an overtaken read";
      assert trk[h3.trk].pass = PassPipe "update pass without its tracker";
      trk_next[h3.trk].pass := PassDone;
      wrote := true;
    else
      H3Request(cast, wrote, trk_next, binv_next, sf_next, evict);
      if cast.leave then progress := true; end;
    end;
  end;

  -- trackers and entries: free one, or ask for an update pass
  switch env.kind
  case EnvFreeTrk:
    cast.free := true;
    cast.free_binv := false;
    cast.free_trk := env.trk;
    undefine trk_next[env.trk];
    trk_next[env.trk].busy := false;
    progress := true;
  case EnvFreeBinv:
    cast.free := true;
    cast.free_binv := true;
    cast.free_idx := env.binv;
    undefine binv_next[env.binv];
    binv_next[env.binv].busy := false;
    progress := true;
  case EnvPass:
    trk_next[env.trk].pass := PassWanted;
  endswitch;

  -- wakeup of the waiting requests
  for j : Slot do
    if queue[j].valid & cast.leave & queue[j].wait = WaitSlot
       & queue[j].wait_slot = cast.leave_slot & (arrive != 0 & j = n) then
      cover "arrival waits on a slot that leaves in its cycle" true;
    end;
    if queue[j].valid & cast.free & !cast.free_binv & queue[j].wait = WaitTrk
       & queue[j].wait_trk = cast.free_trk & (arrive != 0 & j = n) then
      cover "arrival waits on a tracker that frees in its cycle" true;
    end;
    if queue[j].valid & cast.free & cast.free_binv & queue[j].wait = WaitBinv
       & queue[j].wait_binv = cast.free_idx & h3.valid & !h3.update & h3.slot = j then
      cover "H3 loss to an entry that frees in its cycle" true;
    end;
  end;
  Wakeup(cast);

  -- H0: an update pass first, then the oldest ready request, on a bank
  -- that H1 to H3 do not hold
  ClearStage(pick);
  for t : TrkId do
    if !pick.valid & trk[t].busy & trk[t].pass = PassWanted & !StageBusy(SetOf(trk[t].line)) then
      pick.valid := true;
      pick.update := true;
      pick.trk := t;
      pick.set := SetOf(trk[t].line);
      trk_next[t].pass := PassPipe;
    end;
  end;
  if !pick.valid then
    got := false;
    for s : Slot do
      if queue0[s].valid & queue0[s].wait = WaitNone & !queue0[s].pipe & queue[s].valid
         & StageBusy(SetOf(queue[s].line)) then
        cover "ready request held by the bank rule" true;
      end;
      if queue0[s].valid & queue0[s].wait = WaitNone & !queue0[s].pipe & queue[s].valid
         & !StageBusy(SetOf(queue[s].line)) then
        if !got | Older(s, best) then
          best := s;
          got := true;
        end;
      end;
    end;
    if got then
      pick.valid := true;
      pick.update := false;
      pick.slot := best;
      pick.set := SetOf(queue[best].line);
      queue[best].pipe := true;
    end;
  end;
  if pick.valid then
    pick.read := sf[pick.set];
    pick.stale := false;
  end;

  -- a write marks every later read of its set
  if wrote then
    if h1.valid & h1.set = wrote_set then h1.stale := true; end;
    if h2.valid & h2.set = wrote_set then h2.stale := true; end;
    if pick.valid & pick.set = wrote_set then pick.stale := true; end;
  end;

  -- advance
  h3 := h2;
  h2 := h1;
  h1 := pick;
  trk := trk_next;
  binv := binv_next;
  sf := sf_next;

  -- cycles in which the holder could go and has not allocated
  if Holder(h) then
    if queue[h].wait = WaitNone & HolderFree(h, trk, binv, sf) then
      assert held < HOLD_LIMIT "reservation holder starved";
      held := held + 1;
    else
      held := 0;
    end;
  else
    held := 0;
  end;

  if drain then
    if progress then
      stall := 0;
    else
      assert stall < STALL_LIMIT "no progress while draining";
      stall := stall + 1;
    end;
  end;
end;

function DrainOk(kind : EnvEvent) : boolean;
begin
  return !drain | ((kind = EnvFreeTrk | kind = EnvFreeBinv | !EnvWork()) & !Idle());
end;

ruleset arrive : 0..ARRIVE_CODES; evict : boolean do
  rule "cycle"
    ArriveAllowed(arrive) & EvictAllowed(evict) & DrainOk(EnvNone)
  ==>
  var env : EnvMove;
  begin
    undefine env;
    env.kind := EnvNone;
    Cycle(arrive, env, evict);
  end;

  ruleset t : TrkId do
    rule "cycle, tracker frees"
      CanFreeTrk(t) & ArriveAllowed(arrive) & EvictAllowed(evict) & DrainOk(EnvFreeTrk)
    ==>
    var env : EnvMove;
    begin
      undefine env;
      env.kind := EnvFreeTrk;
      env.trk := t;
      Cycle(arrive, env, evict);
    end;

    rule "cycle, update pass wanted"
      CanPass(t) & ArriveAllowed(arrive) & EvictAllowed(evict) & DrainOk(EnvPass)
    ==>
    var env : EnvMove;
    begin
      undefine env;
      env.kind := EnvPass;
      env.trk := t;
      Cycle(arrive, env, evict);
    end;
  end;

  ruleset b : BinvId do
    rule "cycle, entry frees"
      binv[b].busy & ArriveAllowed(arrive) & EvictAllowed(evict) & DrainOk(EnvFreeBinv)
    ==>
    var env : EnvMove;
    begin
      undefine env;
      env.kind := EnvFreeBinv;
      env.binv := b;
      Cycle(arrive, env, evict);
    end;
  end;
end;

rule "arrivals stop"
  !drain
==>
begin
  drain := true;
  stall := 0;
end;

rule "arrivals resume"
  drain & Idle()
==>
begin
  drain := false;
  stall := 0;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "one transaction per line"
  forall i : TrkId do
    forall j : TrkId do
      i = j | !trk[i].busy | !trk[j].busy | trk[i].line != trk[j].line
    endforall
    & forall b : BinvId do
        !trk[i].busy | !binv[b].busy | trk[i].line != binv[b].line
      endforall
  endforall
  & forall a : BinvId do
      forall b : BinvId do
        a = b | !binv[a].busy | !binv[b].busy | binv[a].line != binv[b].line
      endforall
    endforall;

invariant "waits name a live holder"
  forall s : Slot do
    !queue[s].valid
    | (queue[s].wait = WaitNone)
    | (queue[s].wait = WaitSlot & queue[queue[s].wait_slot].valid
       & queue[queue[s].wait_slot].line = queue[s].line & Older(queue[s].wait_slot, s))
    | (queue[s].wait = WaitTrk & trk[queue[s].wait_trk].busy
       & trk[queue[s].wait_trk].line = queue[s].line)
    | (queue[s].wait = WaitBinv & binv[queue[s].wait_binv].busy
       & binv[queue[s].wait_binv].line = queue[s].line)
  endforall;

invariant "snoop filter lines stay in their set"
  forall x : SetId do
    !sf[x].valid | SetOf(sf[x].line) = x
  endforall;
