-- Felling-L2 slice pipeline P0..P3, cycle level

const
  LINE_N: 3;
  WAY_N: 2;
  MSHR_N: 2;
  WAIT_N: 2;
  TARGET_N: 2;
  LIVE_MAX: 3;
  AGE_N: 8;
  DRAIN_CHECK: true;
  HIT_WAY_CHECK: true;
  RELEASE_CHECK: true;
  VICTIM_STATE_CHECK: true;
  REPLAY_ORDER_CHECK: true;
  SAME_EDGE_WAKE: true;
  CLASS_N: 1;
  MASK_WRITES: false;
  MASK_WRITES_IDLE: false;
  WPASS_CYCLES: 0;
  REPARK_BOUND: 2;
  REPARK_CHECK: true;
  WRITE_UPDATES: true;

type
  Line: scalarset(LINE_N);
  Way: scalarset(WAY_N);
  MissIndex: 0..MSHR_N - 1;
  Slot: scalarset(WAIT_N);
  Age: 0..AGE_N - 1;
  Requester: scalarset(CLASS_N);
  Mask: array [Way] of boolean;
  PassStage: 0..1;

  OpKind: enum { OP_RD, OP_WR, OP_FILL };
  Action: enum { ACT_HIT, ACT_WRITE_TXN, ACT_MISS, ACT_MERGE, ACT_FILL };
  WaitClass: enum { CL_LINE, CL_MSHR, CL_WB, CL_CTAB, CL_WAY, CL_HOLD };

  Op: record
    valid: boolean;
    kind: OpKind;
    line: Line;
    age: Age;
    slot: Slot;
    replay: boolean;
    entry: MissIndex;
    requester: Requester;
    mask: Mask;
    way_event: boolean;
    -- lookup results
    hit: boolean;
    hit_way: Way;
    locked: boolean;
    first: Way;
    second: Way;
    -- decision
    action: Action;
    victim: Way;
  end;

  Waiter: record
    valid: boolean;
    kind: OpKind;
    line: Line;
    age: Age;
    class: WaitClass;
    woken: boolean;
    inflight: boolean;
    replay: boolean;
    requester: Requester;
    way_waiter: boolean;
    reparked: 0..REPARK_BOUND;
    hold_way: Way;
  end;

  TagEntry: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    sharers: boolean;
  end;

  MissEntry: record
    valid: boolean;
    line: Line;
    way: Way;
    targets: 0..TARGET_N;
    returned: boolean;
    fill_sent: boolean;
    inval_wait: boolean;
  end;

  CoherenceEntry: record
    valid: boolean;
    line: Line;
    victim: boolean;
  end;

var
  p0: Op;
  p1: Op;
  p2: Op;
  p3: Op;

  tag: array [Way] of TagEntry;
  lru: Way;
  mshr: array [MissIndex] of MissEntry;
  wb_busy: boolean;
  ctab: CoherenceEntry;

  waiting: array [Slot] of Waiter;
  mshr_hold: array [MissIndex] of Slot;
  wb_hold: Slot;
  ctab_hold: Slot;
  way_hold: array [Way] of Slot;
  handoff_way: Way;
  handoff_giver: Slot;
  way_mask: array [Requester] of Mask;
  write_pass: array [Way] of array [PassStage] of boolean;

  incoming: Op;
  ctab_finish: boolean;
  wb_finish: boolean;
  stopped: boolean;

  -- resources released at this clock edge
  released_line: array [Line] of boolean;
  released_class: array [WaitClass] of boolean;
  way_event: array [Way] of boolean;
  mask_pulse: boolean;

  -- WAY_MASK write that takes effect at this clock edge
  mask_write: boolean;
  mask_write_class: Requester;
  mask_write_value: Mask;

-- Helpers

procedure ClearOp(var op: Op);
begin
  undefine op;
  op.valid := false;
end;

procedure ClearWaiter(s: Slot);
begin
  undefine waiting[s];
  waiting[s].valid := false;
end;

function LineLocked(l: Line): boolean;
begin
  for k: MissIndex do
    if mshr[k].valid & mshr[k].line = l then
      return true;
    end;
  end;
  return ctab.valid & ctab.line = l;
end;

function WayReserved(w: Way): boolean;
begin
  for k: MissIndex do
    if mshr[k].valid & mshr[k].way = w then
      return true;
    end;
  end;
  return false;
end;

function PassInFlight(w: Way): boolean;
begin
  return exists t: PassStage do write_pass[w][t] end;
end;

function TransactionLocks(w: Way): boolean;
begin
  return ctab.valid & !ctab.victim & tag[w].valid & tag[w].line = ctab.line;
end;

-- A way is locked by a fill, a transaction of its line or a write pass
function WayLocked(w: Way): boolean;
begin
  return WayReserved(w) | PassInFlight(w) | TransactionLocks(w);
end;

function HoldsEntry(s: Slot): boolean;
begin
  return exists k: MissIndex do !isundefined(mshr_hold[k]) & mshr_hold[k] = s end
    | !isundefined(wb_hold) & wb_hold = s
    | !isundefined(ctab_hold) & ctab_hold = s;
end;

function HoldsAnyWay(s: Slot): boolean;
begin
  return exists w: Way do !isundefined(way_hold[w]) & way_hold[w] = s end;
end;

function SameMask(a: Mask; b: Mask): boolean;
begin
  return forall w: Way do a[w] = b[w] end;
end;

function IsRequest(op: Op): boolean;
begin
  return op.valid & op.kind != OP_FILL;
end;

function LiveRequests(): 0..LIVE_MAX + 8;
var
  n: 0..LIVE_MAX + 8;
begin
  n := 0;
  if incoming.valid then n := n + 1; end;
  if IsRequest(p0) then n := n + 1; end;
  if IsRequest(p1) then n := n + 1; end;
  if IsRequest(p2) then n := n + 1; end;
  if IsRequest(p3) then n := n + 1; end;
  for s: Slot do
    if waiting[s].valid & !waiting[s].inflight then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Ages are ranks among live requests, so equal histories give equal states
procedure CompactAges();
var
  used: boolean;
begin
  for v := AGE_N - 2 to 0 by -1 do
    used := false;
    if IsRequest(p0) & p0.age = v then used := true; end;
    if IsRequest(p1) & p1.age = v then used := true; end;
    if IsRequest(p2) & p2.age = v then used := true; end;
    if IsRequest(p3) & p3.age = v then used := true; end;
    if incoming.valid & incoming.age = v then used := true; end;
    for s: Slot do
      if waiting[s].valid & waiting[s].age = v then
        used := true;
      end;
    end;
    if !used then
      if IsRequest(p0) & p0.age > v then p0.age := p0.age - 1; end;
      if IsRequest(p1) & p1.age > v then p1.age := p1.age - 1; end;
      if IsRequest(p2) & p2.age > v then p2.age := p2.age - 1; end;
      if IsRequest(p3) & p3.age > v then p3.age := p3.age - 1; end;
      if incoming.valid & incoming.age > v then incoming.age := incoming.age - 1; end;
      for s: Slot do
        if waiting[s].valid & waiting[s].age > v then
          waiting[s].age := waiting[s].age - 1;
        end;
      end;
    end;
  end;
end;

-- Oldest parked waiter of a class, and of one line for line waiters
function Parked(s: Slot; class: WaitClass): boolean;
begin
  return waiting[s].valid & !waiting[s].inflight & !waiting[s].woken
         & waiting[s].class = class;
end;

-- Oldest parked waiter of a class, and of one line for line waiters. Ages are
-- unique, so the result does not depend on the slot order.
procedure OldestWaiter(class: WaitClass; var found: boolean; var best: Slot);
begin
  found := false;
  for s: Slot do
    if Parked(s, class) then
      if !found then
        found := true;
        best := s;
      elsif waiting[s].age < waiting[best].age then
        best := s;
      end;
    end;
  end;
end;

procedure OldestLineWaiter(l: Line; var found: boolean; var best: Slot);
begin
  found := false;
  for s: Slot do
    if Parked(s, CL_LINE) & waiting[s].line = l then
      if !found then
        found := true;
        best := s;
      elsif waiting[s].age < waiting[best].age then
        best := s;
      end;
    end;
  end;
end;

procedure WakeLine(l: Line);
var
  found: boolean;
  s: Slot;
begin
  released_line[l] := true;
  OldestLineWaiter(l, found, s);
  if found then
    waiting[s].woken := true;
  end;
end;

-- Wake the oldest waiter of the class and hold the released resource for it
procedure WakeForHold(class: WaitClass; var hold: Slot);
var
  found: boolean;
  s: Slot;
begin
  released_class[class] := true;
  OldestWaiter(class, found, s);
  if found then
    waiting[s].woken := true;
    hold := s;
  end;
end;

function InHandoff(w: Way): boolean;
begin
  return !isundefined(handoff_way) & handoff_way = w;
end;

-- A released way goes to the oldest way waiter whose mask holds it and that
-- holds no way yet, other than the skipped slot if another can take it. A way
-- that is still locked is not handed on. Its last lock will release it, and
-- handing it on now makes two waiters pass it back and forth until then.
procedure GrantWay(w: Way; skip: boolean; skipped: Slot);
var
  found: boolean;
  best: Slot;
  fallback: boolean;
begin
  way_event[w] := true;
  if !isundefined(way_hold[w]) | WayLocked(w) then
    return;
  end;
  found := false;
  fallback := false;
  for s: Slot do
    if Parked(s, CL_WAY) & way_mask[waiting[s].requester][w] & !HoldsAnyWay(s) then
      if skip & s = skipped then
        fallback := true;
      elsif !found then
        found := true;
        best := s;
      elsif waiting[s].age < waiting[best].age then
        best := s;
      end;
    end;
  end;
  if !found & fallback then
    found := true;
    best := skipped;
  end;
  if found then
    waiting[best].woken := true;
    way_hold[w] := best;
  end;
end;

procedure WayRelease(w: Way);
var
  none: Slot;
begin
  undefine none;
  GrantWay(w, false, none);
end;

-- The hand-off registered at the last edge counts as a release now. Its giver
-- gets the way back only if no other waiter can use it.
procedure FinishHandoff();
var
  w: Way;
  giver: Slot;
begin
  if isundefined(handoff_way) then
    return;
  end;
  w := handoff_way;
  giver := handoff_giver;
  undefine handoff_way;
  undefine handoff_giver;
  GrantWay(w, true, giver);
end;

function HoldsFor(h: Slot; op: Op): boolean;
begin
  if isundefined(h) then
    return false;
  end;
  return op.replay & h = op.slot;
end;

function FreeFor(h: Slot; op: Op): boolean;
begin
  return isundefined(h) | HoldsFor(h, op);
end;

-- A woken waiter that did not take its held resource passes the hold on. The
-- owner of a way hold keeps it while it parks for a table entry, because the
-- entry frees on its own and losing the way meanwhile could repeat for ever.
procedure PassHolds(op: Op; keep_way: boolean);
begin
  if !op.replay then
    return;
  end;
  for k: MissIndex do
    if HoldsFor(mshr_hold[k], op) then
      undefine mshr_hold[k];
      WakeForHold(CL_MSHR, mshr_hold[k]);
    end;
  end;
  if HoldsFor(wb_hold, op) then
    undefine wb_hold;
    WakeForHold(CL_WB, wb_hold);
  end;
  if HoldsFor(ctab_hold, op) then
    undefine ctab_hold;
    WakeForHold(CL_CTAB, ctab_hold);
  end;
  if keep_way then
    return;
  end;
  -- a way hold is handed on through a register, so it counts as released at
  -- the next edge and stays out of reach meanwhile
  for w: Way do
    if HoldsFor(way_hold[w], op) then
      undefine way_hold[w];
      handoff_way := w;
      handoff_giver := op.slot;
    end;
  end;
end;

function OtherWay(w: Way): Way;
begin
  for v: Way do
    if v != w then
      return v;
    end;
  end;
  return w;
end;

-- Lookup in P1: tags after the P3 write of this cycle, table locks as registered

procedure Lookup(var op: Op; locked: boolean; reserved: array [Way] of boolean);
var
  candidate: Mask;
begin
  op.hit := false;
  undefine op.hit_way;
  for w: Way do
    if tag[w].valid & tag[w].line = op.line then
      op.hit := true;
      op.hit_way := w;
    end;
  end;
  -- the lock bit from P1 is read only without the repeated lookup in P2
  if !RELEASE_CHECK then
    op.locked := locked;
  end;

  -- invalid ways of the mask first, then the LRU way. A hit keeps them for P2 in
  -- case the op ahead evicts its line.
  for w: Way do
    candidate[w] := op.mask[w] & !reserved[w];
  end;
  undefine op.first;
  undefine op.second;
  for w: Way do
    if candidate[w] & !tag[w].valid & isundefined(op.first) then
      op.first := w;
    end;
  end;
  if isundefined(op.first) & !isundefined(lru) then
    if candidate[lru] then
      op.first := lru;
    end;
  end;
  for w: Way do
    if candidate[w] & isundefined(op.first) then
      op.first := w;
    end;
  end;
  for w: Way do
    if candidate[w] & !isundefined(op.first) then
      if w != op.first & isundefined(op.second) then
        op.second := w;
      end;
    end;
  end;
end;

-- Decision in P2, with the correction for the op directly ahead in P3

function Dirty(w: Way): boolean;
begin
  return tag[w].valid & tag[w].dirty;
end;

function Shared(w: Way): boolean;
begin
  return tag[w].valid & tag[w].sharers;
end;

-- Victim state including the directory write of the op directly ahead
function VictimDirty(w: Way; ahead: Op): boolean;
begin
  if VICTIM_STATE_CHECK & ahead.valid & ahead.kind = OP_WR
     & (ahead.action = ACT_HIT | ahead.action = ACT_WRITE_TXN) & ahead.hit_way = w then
    return true;
  end;
  return Dirty(w);
end;

function VictimShared(w: Way; ahead: Op): boolean;
begin
  if VICTIM_STATE_CHECK & ahead.valid & ahead.kind = OP_RD
     & ahead.action = ACT_HIT & ahead.hit_way = w then
    return true;
  end;
  return Shared(w);
end;

function Usable(w: Way; op: Op; ahead: Op): boolean;
begin
  if !op.mask[w] | WayLocked(w) then
    return false;
  end;
  if ahead.valid & ahead.action = ACT_MISS & ahead.victim = w then
    return false;
  end;
  if WPASS_CYCLES > 0 & ahead.valid & ahead.kind = OP_WR
     & (ahead.action = ACT_HIT | ahead.action = ACT_WRITE_TXN) & ahead.hit_way = w then
    return false;
  end;
  return FreeFor(way_hold[w], op) & !InHandoff(w);
end;

function FreeMissEntry(op: Op; ahead: Op): 0..MSHR_N;
begin
  for k: MissIndex do
    if !mshr[k].valid & FreeFor(mshr_hold[k], op) then
      if !(ahead.valid & ahead.action = ACT_MISS & ahead.entry = k) then
        return k;
      end;
    end;
  end;
  return MSHR_N;
end;

function EvictedAhead(w: Way; ahead: Op): boolean;
begin
  return ahead.valid & ahead.action = ACT_MISS & ahead.victim = w;
end;

-- Returns the class to park on, or undefined when the op goes on
procedure Decide(var op: Op; ahead: Op; var park: WaitClass);
var
  k: 0..MSHR_N;
  v: Way;
  ahead_line_busy: boolean;
begin
  undefine park;
  if op.kind = OP_FILL then
    op.action := ACT_FILL;
    return;
  end;

  -- older waiters of the line go first
  for s: Slot do
    if waiting[s].valid & waiting[s].line = op.line & s != op.slot
       & (REPLAY_ORDER_CHECK | !waiting[s].inflight) then
      if waiting[s].age < op.age then
        park := CL_LINE;
        return;
      end;
    end;
  end;

  -- same line as the op ahead
  ahead_line_busy := ahead.valid & ahead.line = op.line
    & (ahead.action = ACT_MISS | ahead.action = ACT_WRITE_TXN
       | ahead.action = ACT_MERGE | (RELEASE_CHECK & ahead.action = ACT_FILL));
  if ahead_line_busy then
    if ahead.action = ACT_MERGE & op.kind = OP_RD then
      if mshr[ahead.entry].targets + 1 < TARGET_N then
        op.action := ACT_MERGE;
        op.entry := ahead.entry;
        return;
      end;
    end;
    if ahead.action = ACT_MISS & op.kind = OP_RD & ahead.kind = OP_RD
       & TARGET_N > 1 then
      op.action := ACT_MERGE;
      op.entry := ahead.entry;
      return;
    end;
    if RELEASE_CHECK & ahead.action = ACT_FILL then
      park := CL_LINE;
      return;
    end;
    park := CL_LINE;
    return;
  end;

  -- lock check repeated against the allocation just made
  if (!RELEASE_CHECK & op.locked) | LineLocked(op.line) then
    if op.kind = OP_RD then
      for m: MissIndex do
        if mshr[m].valid & mshr[m].line = op.line & mshr[m].targets < TARGET_N then
          op.action := ACT_MERGE;
          op.entry := m;
          return;
        end;
      end;
    end;
    park := CL_LINE;
    return;
  end;

  -- A hit whose line the op ahead has just evicted is a miss. It waits for the
  -- invalidation of its line if the eviction opened one.
  if op.hit & HIT_WAY_CHECK & EvictedAhead(op.hit_way, ahead) then
    if Shared(ahead.victim) then
      park := CL_LINE;
      return;
    end;
    op.hit := false;
    undefine op.hit_way;
  end;

  if op.hit then
    -- a write that would open a transaction in a way held for another waiter
    -- waits for the hold to end; a write pass alone is left to the P0 stop
    if op.kind = OP_WR & WRITE_UPDATES & tag[op.hit_way].sharers
       & (!FreeFor(way_hold[op.hit_way], op) | InHandoff(op.hit_way)) then
      park := CL_HOLD;
      return;
    end;
    if WRITE_UPDATES & op.kind = OP_WR & tag[op.hit_way].sharers then
      if ctab.valid | !FreeFor(ctab_hold, op)
         | (ahead.valid & (ahead.action = ACT_WRITE_TXN
                           | (ahead.action = ACT_MISS & Shared(ahead.victim)))) then
        park := CL_CTAB;
        return;
      end;
      op.action := ACT_WRITE_TXN;
      return;
    end;
    op.action := ACT_HIT;
    return;
  end;

  -- miss: entry, victim, then the victim's write-back and invalidation
  k := FreeMissEntry(op, ahead);
  if k = MSHR_N then
    park := CL_MSHR;
    return;
  end;
  if !isundefined(op.first) & Usable(op.first, op, ahead) then
    v := op.first;
  elsif !isundefined(op.second) & Usable(op.second, op, ahead) then
    v := op.second;
  else
    park := CL_WAY;
    return;
  end;
  if VictimDirty(v, ahead) then
    if wb_busy | !FreeFor(wb_hold, op)
       | (ahead.valid & ahead.action = ACT_MISS & Dirty(ahead.victim)) then
      park := CL_WB;
      return;
    end;
  end;
  if VictimShared(v, ahead) then
    if ctab.valid | !FreeFor(ctab_hold, op)
       | (ahead.valid & (ahead.action = ACT_WRITE_TXN
                         | (ahead.action = ACT_MISS & Shared(ahead.victim)))) then
      park := CL_CTAB;
      return;
    end;
  end;
  op.action := ACT_MISS;
  op.entry := k;
  op.victim := v;
end;

-- P3 commit

procedure CheckOrder(op: Op);
begin
  for s: Slot do
    if waiting[s].valid & waiting[s].line = op.line & waiting[s].age < op.age then
      error "same-line requests performed out of arrival order";
    end;
  end;
  if IsRequest(p2) & p2.line = op.line & p2.age < op.age then
    error "same-line requests performed out of arrival order";
  end;
  if IsRequest(p1) & p1.line = op.line & p1.age < op.age then
    error "same-line requests performed out of arrival order";
  end;
  if IsRequest(p0) & p0.line = op.line & p0.age < op.age then
    error "same-line requests performed out of arrival order";
  end;
end;

procedure StartWritePass(w: Way);
begin
  if WPASS_CYCLES > 0 then
    write_pass[w][WPASS_CYCLES - 1] := true;
  end;
end;

-- Age the write passes
procedure AgeWritePasses();
var
  ending: boolean;
begin
  for w: Way do
    ending := write_pass[w][0];
    write_pass[w][0] := write_pass[w][1];
    write_pass[w][1] := false;
    if ending then
      WayRelease(w);
    end;
  end;
end;

procedure Commit(op: Op);
var
  k: MissIndex;
begin
  switch op.action
  case ACT_HIT, ACT_WRITE_TXN:
    if !tag[op.hit_way].valid | tag[op.hit_way].line != op.line then
      error "hit on a way that does not hold the line";
    end;
    CheckOrder(op);
    if op.kind = OP_RD then
      tag[op.hit_way].sharers := true;
    else
      tag[op.hit_way].dirty := true;
      StartWritePass(op.hit_way);
    end;
    if op.action = ACT_WRITE_TXN then
      if ctab.valid then
        error "coherence entry taken twice";
      end;
      ctab.valid := true;
      ctab.line := op.line;
      ctab.victim := false;
    end;
    lru := OtherWay(op.hit_way);

  case ACT_MERGE:
    k := op.entry;
    if !mshr[k].valid | mshr[k].line != op.line | mshr[k].targets = TARGET_N then
      error "merge into a miss that cannot take it";
    end;
    CheckOrder(op);
    mshr[k].targets := mshr[k].targets + 1;

  case ACT_MISS:
    k := op.entry;
    if mshr[k].valid | WayReserved(op.victim) then
      error "miss entry or victim way taken twice";
    end;
    if PassInFlight(op.victim) | TransactionLocks(op.victim) then
      error "victim way locked";
    end;
    if !isundefined(way_hold[op.victim]) then
      error "victim way held for a waiter";
    end;
    if LineLocked(op.line) then
      error "two transactions or misses for one line";
    end;
    if op.kind = OP_RD then
      CheckOrder(op);
    end;
    mshr[k].valid := true;
    mshr[k].line := op.line;
    mshr[k].way := op.victim;
    mshr[k].targets := (op.kind = OP_RD ? 1 : 0);
    mshr[k].returned := false;
    mshr[k].fill_sent := false;
    mshr[k].inval_wait := false;
    if tag[op.victim].valid then
      if tag[op.victim].dirty then
        if wb_busy then
          error "write-back entry taken twice";
        end;
        wb_busy := true;
      end;
      if tag[op.victim].sharers then
        if ctab.valid then
          error "coherence entry taken twice";
        end;
        ctab.valid := true;
        ctab.line := tag[op.victim].line;
        ctab.victim := true;
        mshr[k].inval_wait := true;
      end;
    end;
    undefine tag[op.victim];
    tag[op.victim].valid := false;
    lru := OtherWay(op.victim);

  case ACT_FILL:
    k := op.entry;
    for w: Way do
      if tag[w].valid & tag[w].line = op.line then
        error "two ways hold one line";
      end;
    end;
    tag[mshr[k].way].valid := true;
    tag[mshr[k].way].line := op.line;
    tag[mshr[k].way].dirty := false;
    tag[mshr[k].way].sharers := mshr[k].targets > 0;
    undefine mshr[k];
    mshr[k].valid := false;
    WakeLine(op.line);
    WakeForHold(CL_MSHR, mshr_hold[k]);
    WayRelease(op.victim);
  end;
end;

-- Holds taken by an op that leaves P2 with its action

procedure TakeHolds(op: Op);
begin
  if !op.replay then
    return;
  end;
  if op.action = ACT_MISS then
    if HoldsFor(mshr_hold[op.entry], op) then
      undefine mshr_hold[op.entry];
    end;
    if HoldsFor(way_hold[op.victim], op) then
      undefine way_hold[op.victim];
    end;
    if tag[op.victim].valid & tag[op.victim].dirty & HoldsFor(wb_hold, op) then
      undefine wb_hold;
    end;
    if tag[op.victim].valid & tag[op.victim].sharers & HoldsFor(ctab_hold, op) then
      undefine ctab_hold;
    end;
  end;
  if op.action = ACT_WRITE_TXN & HoldsFor(ctab_hold, op) then
    undefine ctab_hold;
  end;
  PassHolds(op, false);
end;

-- A hold waiter wakes in the first cycle in which its way is held for nobody. This
-- is a level, so it needs no record of the releases during its flight.
procedure WakeHoldWaiters();
begin
  for s: Slot do
    if Parked(s, CL_HOLD) then
      if isundefined(way_hold[waiting[s].hold_way]) & !InHandoff(waiting[s].hold_way) then
        waiting[s].woken := true;
      end;
    end;
  end;
end;

-- Writes issued ahead of this cycle whose pass has not ended
function WritePassesPending(): boolean;
begin
  if exists w: Way do PassInFlight(w) end then
    return true;
  end;
  if IsRequest(p3) & p3.kind = OP_WR
     & (p3.action = ACT_HIT | p3.action = ACT_WRITE_TXN) then
    return true;
  end;
  return (IsRequest(p2) & p2.kind = OP_WR) | (IsRequest(p1) & p1.kind = OP_WR);
end;

-- P0 selection: fills, then the oldest woken waiter, then a new request

procedure Select();
var
  found: boolean;
  best: Slot;
  parks: boolean;
begin
  ClearOp(p0);

  for k: MissIndex do
    if !p0.valid & mshr[k].valid & mshr[k].returned & !mshr[k].fill_sent
       & !mshr[k].inval_wait then
      p0.valid := true;
      p0.kind := OP_FILL;
      p0.line := mshr[k].line;
      p0.entry := k;
      p0.victim := mshr[k].way;
      p0.replay := false;
      mshr[k].fill_sent := true;
    end;
  end;
  if p0.valid then
    return;
  end;

  found := false;
  for s: Slot do
    if waiting[s].valid & waiting[s].woken & !waiting[s].inflight then
      if !found then
        found := true;
        best := s;
      elsif waiting[s].age < waiting[best].age then
        best := s;
      end;
    end;
  end;
  if found then
    -- a way waiter or hold owner stays at P0 until the write passes issued
    -- before it have ended, and nothing enters behind it meanwhile
    if (waiting[best].class = CL_WAY | HoldsAnyWay(best)) & WritePassesPending() then
      return;
    end;
    waiting[best].inflight := true;
    waiting[best].replay := true;
    waiting[best].woken := false;
    undefine waiting[best].class;
    undefine waiting[best].hold_way;
    p0.valid := true;
    p0.kind := waiting[best].kind;
    p0.line := waiting[best].line;
    p0.age := waiting[best].age;
    p0.requester := waiting[best].requester;
    p0.slot := best;
    p0.replay := true;
    return;
  end;

  if !incoming.valid then
    return;
  end;
  -- free slots hold no reference, so any of them will do
  found := false;
  parks := false;
  for s: Slot do
    if !waiting[s].valid & !found then
      found := true;
      best := s;
    end;
    if waiting[s].valid & waiting[s].line = incoming.line
       & (!waiting[s].inflight | waiting[s].replay) then
      parks := true;
    end;
  end;
  if !found then
    return;
  end;

  waiting[best].valid := true;
  waiting[best].kind := incoming.kind;
  waiting[best].line := incoming.line;
  waiting[best].age := incoming.age;
  waiting[best].woken := false;
  waiting[best].replay := false;
  waiting[best].requester := incoming.requester;
  waiting[best].way_waiter := false;
  waiting[best].reparked := 0;
  if parks then
    waiting[best].inflight := false;
    waiting[best].class := CL_LINE;
  else
    waiting[best].inflight := true;
    p0 := incoming;
    p0.slot := best;
    p0.replay := false;
  end;
  ClearOp(incoming);
end;

-- Initial state

startstate
begin
  ClearOp(p0);
  ClearOp(p1);
  ClearOp(p2);
  ClearOp(p3);
  ClearOp(incoming);
  for w: Way do
    undefine tag[w];
    tag[w].valid := false;
    undefine way_hold[w];
  end;
  undefine handoff_way;
  undefine handoff_giver;
  undefine lru;
  for k: MissIndex do
    undefine mshr[k];
    mshr[k].valid := false;
    undefine mshr_hold[k];
  end;
  wb_busy := false;
  undefine wb_hold;
  undefine ctab;
  ctab.valid := false;
  undefine ctab_hold;
  for s: Slot do
    ClearWaiter(s);
  end;
  ctab_finish := false;
  wb_finish := false;
  stopped := false;
  for l: Line do
    released_line[l] := false;
  end;
  for c: WaitClass do
    released_class[c] := false;
  end;
  for w: Way do
    way_event[w] := false;
    for t: PassStage do
      write_pass[w][t] := false;
    end;
  end;
  for c: Requester do
    for w: Way do
      way_mask[c][w] := true;
    end;
  end;
  mask_pulse := false;
  mask_write := false;
  undefine mask_write_class;
  undefine mask_write_value;
end;

procedure FinishWriteBack();
begin
  wb_busy := false;
  wb_finish := false;
  WakeForHold(CL_WB, wb_hold);
end;

procedure FinishCoherence();
var
  l: Line;
  freed: array [Way] of boolean;
begin
  l := ctab.line;
  for w: Way do
    freed[w] := TransactionLocks(w);
  end;
  for k: MissIndex do
    if mshr[k].valid & mshr[k].inval_wait then
      mshr[k].inval_wait := false;
      freed[mshr[k].way] := true;
    end;
  end;
  undefine ctab;
  ctab.valid := false;
  for w: Way do
    if freed[w] then
      WayRelease(w);
    end;
  end;
  ctab_finish := false;
  WakeLine(l);
  WakeForHold(CL_CTAB, ctab_hold);
end;

-- The LRU bit is read only when no way is free, and a free way is taken by a miss
-- that sets the bit, so we forget it while a way is free to merge equal states
procedure ForgetLru();
begin
  for w: Way do
    if !tag[w].valid & !WayReserved(w) then
      undefine lru;
    end;
  end;
end;

-- Clock edge

procedure Clock();
var
  x: Op;
  y: Op;
  z: Op;
  park: WaitClass;
  locked: boolean;
  reserved: array [Way] of boolean;
  allocation: Op;
  chosen_mask: Mask;
  woken: boolean;
begin
  x := p1;
  y := p2;
  z := p3;
  ClearOp(allocation);

  -- the op in P0 selects its mask before a write at this edge changes it
  undefine chosen_mask;
  if IsRequest(p0) then
    chosen_mask := way_mask[p0.requester];
  end;

  if x.valid then
    locked := LineLocked(x.line);
    for w: Way do
      reserved[w] := WayLocked(w);
    end;
  end;

  if y.valid then
    Decide(y, z, park);
  end;

  for l: Line do
    released_line[l] := false;
  end;
  for c: WaitClass do
    released_class[c] := false;
  end;
  for w: Way do
    way_event[w] := false;
  end;

  AgeWritePasses();
  if z.valid then
    Commit(z);
  end;
  if wb_finish then
    FinishWriteBack();
  end;
  if ctab_finish then
    FinishCoherence();
  end;
  FinishHandoff();

  -- The write pulse comes in the first cycle with the new mask visible
  if mask_pulse then
    for w: Way do
      undefine way_hold[w];
    end;
    for s: Slot do
      if Parked(s, CL_WAY) then
        waiting[s].woken := true;
      end;
      if waiting[s].valid then
        waiting[s].reparked := 0;
      end;
    end;
  end;

  -- P2 outcome
  if y.valid & y.kind != OP_FILL then
    if isundefined(park) & y.action = ACT_MISS & !y.mask[y.victim] then
      error "victim outside the mask of its class";
    end;
    if y.kind = OP_WR & isundefined(park) & y.action = ACT_MISS then
      -- the write allocates the miss and waits for the fill
      allocation := y;
      park := CL_LINE;
      TakeHolds(y);
      waiting[y.slot].way_waiter := false;
      waiting[y.slot].reparked := 0;
    end;
    if !isundefined(park) then
      -- the wake-up of this edge did not see this park, so it parks woken
      woken := false;
      if SAME_EDGE_WAKE then
        if park = CL_LINE then
          woken := released_line[y.line];
        elsif park = CL_WAY then
          woken := y.way_event | mask_pulse
                   | exists w: Way do way_event[w] & y.mask[w] end;
        else
          woken := released_class[park];
        end;
      end;
      if park = CL_WAY & !SameMask(y.mask, way_mask[y.requester]) then
        woken := true;
      end;

      -- A replay that was given a way, or that waited for a way before and
      -- now holds a table entry, and parks for a way again has lost what it
      -- was given. Each loss counts towards the bound.
      if REPARK_CHECK & park = CL_WAY & y.replay
         & (HoldsAnyWay(y.slot) | waiting[y.slot].way_waiter & HoldsEntry(y.slot)) then
        if waiting[y.slot].reparked = REPARK_BOUND then
          error "a way waiter loses its way without bound";
        end;
        waiting[y.slot].reparked := waiting[y.slot].reparked + 1;
      end;

      if !allocation.valid then
        PassHolds(y, park = CL_MSHR | park = CL_WB | park = CL_CTAB);
      end;
      waiting[y.slot].inflight := false;
      waiting[y.slot].replay := false;
      waiting[y.slot].age := y.age;
      waiting[y.slot].woken := woken;
      waiting[y.slot].class := park;
      if park = CL_WAY then
        waiting[y.slot].way_waiter := true;
      end;
      if park = CL_HOLD then
        waiting[y.slot].hold_way := y.hit_way;
      end;
      y := allocation;
    else
      TakeHolds(y);
      ClearWaiter(y.slot);
      if y.replay then
        WakeLine(y.line);
      end;
    end;
  end;

  if x.valid & x.kind != OP_FILL then
    Lookup(x, locked, reserved);
    x.way_event := mask_pulse | exists w: Way do way_event[w] & x.mask[w] end;
    if x.hit & !EvictedAhead(x.hit_way, y) then
      undefine x.first;
      undefine x.second;
      undefine x.mask;
      undefine x.way_event;
      undefine x.requester;
    end;
  end;

  -- only the decision travels on to P3
  if y.valid then
    undefine y.hit;
    undefine y.locked;
    undefine y.first;
    undefine y.second;
    undefine y.slot;
    undefine y.replay;
    undefine y.requester;
    undefine y.mask;
    undefine y.way_event;
    if y.action != ACT_HIT & y.action != ACT_WRITE_TXN then
      undefine y.hit_way;
    end;
  end;

  p3 := y;
  p2 := x;
  p1 := p0;
  if IsRequest(p1) then
    p1.mask := chosen_mask;
  end;

  -- mask register now, write pulse at the next edge
  mask_pulse := false;
  if mask_write then
    way_mask[mask_write_class] := mask_write_value;
    mask_pulse := true;
    mask_write := false;
    undefine mask_write_class;
    undefine mask_write_value;
  end;

  WakeHoldWaiters();
  Select();
  CompactAges();

  for l: Line do
    released_line[l] := false;
  end;
  for c: WaitClass do
    released_class[c] := false;
  end;
  for w: Way do
    way_event[w] := false;
  end;
  ForgetLru();
end;

-- Environment, at most one event per clock edge

function Active(): boolean;
begin
  return p0.valid | p1.valid | p2.valid | p3.valid | incoming.valid | ctab_finish
    | wb_finish | mask_pulse | !isundefined(handoff_way)
    | exists w: Way do PassInFlight(w) end
    | exists s: Slot do waiting[s].valid & waiting[s].woken end
    | exists k: MissIndex do mshr[k].valid & mshr[k].returned & !mshr[k].fill_sent
                             & !mshr[k].inval_wait end;
end;

rule "clock edge"
  Active()
==>
begin
  Clock();
end;

ruleset kind: OpKind; l: Line; c: Requester do
  rule "request arrives"
    kind != OP_FILL & !incoming.valid & LiveRequests() < LIVE_MAX & !stopped
  ==>
  begin
    incoming.valid := true;
    incoming.kind := kind;
    incoming.line := l;
    incoming.age := AGE_N - 1;
    incoming.requester := c;
    CompactAges();
    Clock();
  end;
end;

ruleset k: MissIndex do
  rule "memory returns line"
    mshr[k].valid & !mshr[k].returned
  ==>
  begin
    mshr[k].returned := true;
    Clock();
  end;
end;

rule "write-back completes"
  wb_busy & !wb_finish
==>
begin
  wb_finish := true;
  Clock();
end;

rule "coherence transaction completes"
  ctab.valid & !ctab_finish
==>
begin
  ctab_finish := true;
  Clock();
end;

-- Once no new request arrives, the pipeline must drain, or deadlock detection
-- reports where it got stuck
function Drained(): boolean;
begin
  return !incoming.valid & !p0.valid & !p1.valid & !p2.valid & !p3.valid
    & !wb_busy & !ctab.valid & !mask_pulse & isundefined(handoff_way)
    & forall w: Way do !PassInFlight(w) end
    & forall s: Slot do !waiting[s].valid end
    & forall k: MissIndex do !mshr[k].valid end;
end;

-- Every non-empty mask: one way, or that way and the other
ruleset c: Requester; w: Way; both: boolean do
  rule "WAY_MASK written"
    (MASK_WRITES | MASK_WRITES_IDLE & Drained()) & !stopped
  ==>
  begin
    mask_write := true;
    mask_write_class := c;
    for v: Way do
      mask_write_value[v] := v = w | both;
    end;
    Clock();
  end;
end;

rule "requests stop until the pipeline drains"
  DRAIN_CHECK & !stopped & !Drained()
==>
begin
  stopped := true;
end;

rule "requests may arrive again once drained"
  stopped & Drained()
==>
begin
  stopped := false;
end;

-- Properties

invariant "no two valid ways hold one line"
  forall v: Way do forall w: Way do
    v = w | !tag[v].valid | !tag[w].valid | tag[v].line != tag[w].line
  end end;

invariant "no two misses for one line"
  forall j: MissIndex do forall k: MissIndex do
    j = k | !mshr[j].valid | !mshr[k].valid | mshr[j].line != mshr[k].line
  end end;

invariant "no miss for a line that is present"
  forall k: MissIndex do forall w: Way do
    !mshr[k].valid | !tag[w].valid | tag[w].line != mshr[k].line
  end end;

invariant "no write transaction and miss for one line"
  forall k: MissIndex do
    !mshr[k].valid | !ctab.valid | ctab.victim | ctab.line != mshr[k].line
  end;

-- A mask write changes the register one edge before its pulse cancels the holds
-- and wakes the way waiters, so the checks below skip that edge.

function HeldForMask(w: Way): boolean;
var
  s: Slot;
begin
  if isundefined(way_hold[w]) | mask_pulse then
    return true;
  end;
  s := way_hold[w];
  if !waiting[s].valid | !way_mask[waiting[s].requester][w] then
    return false;
  end;
  if !waiting[s].inflight & !waiting[s].woken
     & (waiting[s].class = CL_WAY | waiting[s].class = CL_LINE | waiting[s].class = CL_HOLD) then
    return false;
  end;
  return forall v: Way do v = w | isundefined(way_hold[v]) | way_hold[v] != s end;
end;

invariant "a held way is held for one waiter whose mask holds it"
  forall w: Way do HeldForMask(w) end;

function TakenAhead(w: Way): boolean;
begin
  if !IsRequest(p3) then
    return false;
  end;
  if p3.action = ACT_MISS then
    return p3.victim = w;
  end;
  return WPASS_CYCLES > 0 & p3.kind = OP_WR
         & (p3.action = ACT_HIT | p3.action = ACT_WRITE_TXN) & p3.hit_way = w;
end;

invariant "no way waiter sleeps while a way of its mask is free"
  mask_pulse
  | forall s: Slot do forall w: Way do
      !Parked(s, CL_WAY) | !way_mask[waiting[s].requester][w] | WayLocked(w)
      | !isundefined(way_hold[w]) | InHandoff(w) | TakenAhead(w)
    end end;

invariant "a hold waiter sleeps only while its way is held"
  forall s: Slot do
    !Parked(s, CL_HOLD) | !isundefined(way_hold[waiting[s].hold_way])
    | InHandoff(waiting[s].hold_way)
  end;
