-- Felling-L2 coherence protocol, message level

const
  L1_N: 3;
  ADDR_N: 2;
  THRESHOLD: 2;
  FAULT_N: 1;
  FAULT_UNDER_TXN: true;
  PTR_N: 4;
  COH_DEPTH: 2;
  ANSWER_DEPTH: 1;
  ATOMICS: false;
  RESERVATIONS: true;
  EVICT_ON: true;
  DIRECT_DEPTH: ADDR_N + 1;
  QUEUE_DEPTH: 2 * L1_N;
  COUNT_MAX: L1_N * (ANSWER_DEPTH + 1);
  ACK_SAT: 1;
  CAS_ON: false;
  AMO_ON: false;
  EPISODE_EVENTS: 2;
  FULL_QUEUE_DEPTH: 2 * ADDR_N;
  DMA_ON: false;
  DMA_EVENTS: 2;
  DMA_WRITES: 2;
  HOME_PER_LINE: false;

type
  -- rumur's symmetry reduction sorts the scalarsets in this order and compares
  -- the state in declaration order (with the fields kept in place, see model.mk).
  -- Lines are sorted first, on slice fields that name no L1, so that the order it
  -- picks does not depend on how the L1s are named.
  Addr: scalarset(ADDR_N);
  L1: scalarset(L1_N);
  Epoch: 0..FAULT_N;
  Count: 0..COUNT_MAX;
  Pointers: 0..PTR_N;
  AckCount: 0..ACK_SAT;

  -- Age of a copy against the writes performed and acknowledged at the slice
  Datum: enum { CURRENT, BEHIND, STALE };

  -- A write or atomic the slice has performed is RQ_DONE to its core, whatever its
  -- kind, and every response to it is RS_DONE
  ReqKind: enum { RQ_RD, RQ_WR, RQ_LL, RQ_SC, RQ_CAS, RQ_AMO, RQ_DONE,
                  RQ_DMA_RD, RQ_DMA_WR };
  RspKind: enum { RS_LINE, RS_DONE };
  CohKind: enum { CR_UPDATE, CR_INVAL, CR_BCAST, CR_FULL };
  TxnKind: enum { TX_NONE, TX_UPDATE, TX_INVAL, TX_BCAST, TX_FULL };
  LineState: enum { L1_I, L1_V, L1_P };

  -- A DMA write is held by the port or the interconnect, then in the slice, then
  -- completed with its B on the way
  DmaWriteStage: enum { DW_PORT, DW_SLICE, DW_DONE };
  DmaReadStage: enum { DR_NONE, DR_SLICE, DR_R };

  DirectRequest: record
    kind: ReqKind;
    addr: Addr;
  end;

  DirectResponse: record
    kind: RspKind;
    addr: Addr;
    datum: Datum;
    epoch: Epoch;
    fresh: boolean;
  end;

  CoherenceRequest: record
    kind: CohKind;
    addr: Addr;
    epoch: Epoch;
  end;

  Cleanup: record
    addr: Addr;
    flagged: boolean;
  end;

  DirectRequestQueue: record
    count: 0..DIRECT_DEPTH;
    slot: array [0..DIRECT_DEPTH-1] of DirectRequest;
  end;

  DirectResponseQueue: record
    count: 0..DIRECT_DEPTH;
    slot: array [0..DIRECT_DEPTH-1] of DirectResponse;
  end;

  CoherenceQueue: record
    count: 0..COH_DEPTH;
    slot: array [0..COH_DEPTH-1] of CoherenceRequest;
  end;

  AckQueue: record
    count: 0..ANSWER_DEPTH;
    slot: array [0..ANSWER_DEPTH-1] of Addr;
  end;

  CleanupQueue: record
    count: 0..ANSWER_DEPTH;
    slot: array [0..ANSWER_DEPTH-1] of Cleanup;
  end;

  Waiter: record
    who: L1;
    kind: ReqKind;
  end;

  Transaction: record
    kind: TxnKind;
    expect: Count;
    evict: boolean;
    wrote: boolean;
    to_send: array [L1] of Pointers;
    requester: L1;
    dma: boolean;
  end;

  -- A pass waiting for the one FULL_INVAL slot: the oldest waiter of a line, or an
  -- eviction from outside the modelled lines
  FullWaiter: record
    line: Addr;
    evict: boolean;
  end;

  SliceLine: record
    present: boolean;
    corrupt: boolean;
    count: Count;
    broadcast: boolean;
    waiters: 0..QUEUE_DEPTH;
    fill_victim: Addr;
    txn: Transaction;
    pointer: array [L1] of Pointers;
    queue: array [0..QUEUE_DEPTH-1] of Waiter;
  end;

  L1Line: record
    state: LineState;
    datum: Datum;
    mark: boolean;
    full_epoch: Epoch;
    acks: AckCount;
    fresh: boolean;
    need: boolean;
  end;

  DmaWrite: record
    line: Addr;
    stage: DmaWriteStage;
  end;

  DmaRead: record
    stage: DmaReadStage;
    line: Addr;
    datum: Datum;
    acks: AckCount;
  end;

var
  slice: array [Addr] of SliceLine;
  dreq: array [L1] of DirectRequestQueue;
  drsp: array [L1] of DirectResponseQueue;
  creq: array [L1] of CoherenceQueue;
  cack: array [L1] of AckQueue;
  clnup: array [L1] of CleanupQueue;

  reservation: array [L1] of Addr;
  linked: array [L1] of Addr;
  epoch: Epoch;
  full_busy: boolean;
  full_waiters: 0..FULL_QUEUE_DEPTH;
  full_queue: array [0..FULL_QUEUE_DEPTH-1] of FullWaiter;
  full_holder: FullWaiter;
  faults_left: 0..FAULT_N;

  l1: array [L1] of array [Addr] of L1Line;
  core_op: array [L1] of ReqKind;
  issued: 0..EPISODE_EVENTS;

  -- DMA agent with one AWID, in AW order, and one read
  dma_writes: 0..DMA_WRITES;
  dma_wr: array [0..DMA_WRITES-1] of DmaWrite;
  dma_rd: DmaRead;
  dma_issued: 0..DMA_EVENTS;

  -- Message passing within an episode: the first DMA write names the data line
  -- and a later write to the other line the flag. A copy is fresh when its read
  -- was performed after the episode's DMA write of its line.
  mp_data: Addr;
  mp_flag: Addr;
  mp_written: array [Addr] of boolean;
  mp_saw_flag: array [L1] of boolean;

-- Channel helpers

procedure PushRequest(i: L1; kind: ReqKind; a: Addr);
begin
  if dreq[i].count = DIRECT_DEPTH then
    error "direct request channel overflow";
  end;
  dreq[i].slot[dreq[i].count].kind := kind;
  dreq[i].slot[dreq[i].count].addr := a;
  dreq[i].count := dreq[i].count + 1;
end;

procedure PopRequest(i: L1);
begin
  for k := 0 to DIRECT_DEPTH - 1 do
    if k + 1 < dreq[i].count then
      dreq[i].slot[k] := dreq[i].slot[k + 1];
    end;
  end;
  dreq[i].count := dreq[i].count - 1;
  undefine dreq[i].slot[dreq[i].count];
end;

procedure PushResponse(i: L1; kind: RspKind; a: Addr);
begin
  if drsp[i].count = DIRECT_DEPTH then
    error "direct response channel overflow";
  end;
  drsp[i].slot[drsp[i].count].kind := kind;
  drsp[i].slot[drsp[i].count].addr := a;
  if kind = RS_LINE then
    drsp[i].slot[drsp[i].count].datum := CURRENT;
    drsp[i].slot[drsp[i].count].epoch := epoch;
    if DMA_ON then
      drsp[i].slot[drsp[i].count].fresh := mp_written[a];
    end;
  end;
  drsp[i].count := drsp[i].count + 1;
end;

procedure PopResponse(i: L1);
begin
  for k := 0 to DIRECT_DEPTH - 1 do
    if k + 1 < drsp[i].count then
      drsp[i].slot[k] := drsp[i].slot[k + 1];
    end;
  end;
  drsp[i].count := drsp[i].count - 1;
  undefine drsp[i].slot[drsp[i].count];
end;

procedure PushCoherence(i: L1; kind: CohKind; a: Addr);
begin
  assert creq[i].count < COH_DEPTH "coherence request channel overflow";
  creq[i].slot[creq[i].count].kind := kind;
  creq[i].slot[creq[i].count].addr := a;
  if kind = CR_FULL then
    creq[i].slot[creq[i].count].epoch := epoch;
  end;
  creq[i].count := creq[i].count + 1;
end;

procedure PopCoherence(i: L1);
begin
  for k := 0 to COH_DEPTH - 1 do
    if k + 1 < creq[i].count then
      creq[i].slot[k] := creq[i].slot[k + 1];
    end;
  end;
  creq[i].count := creq[i].count - 1;
  undefine creq[i].slot[creq[i].count];
end;

procedure PushAck(i: L1; a: Addr);
begin
  assert cack[i].count < ANSWER_DEPTH "ack channel overflow";
  cack[i].slot[cack[i].count] := a;
  cack[i].count := cack[i].count + 1;
end;

procedure PopAck(i: L1);
begin
  for k := 0 to ANSWER_DEPTH - 1 do
    if k + 1 < cack[i].count then
      cack[i].slot[k] := cack[i].slot[k + 1];
    end;
  end;
  cack[i].count := cack[i].count - 1;
  undefine cack[i].slot[cack[i].count];
end;

procedure PushCleanup(i: L1; a: Addr; flagged: boolean);
begin
  assert clnup[i].count < ANSWER_DEPTH "cleanup channel overflow";
  clnup[i].slot[clnup[i].count].addr := a;
  clnup[i].slot[clnup[i].count].flagged := flagged;
  clnup[i].count := clnup[i].count + 1;
end;

procedure PopCleanup(i: L1);
begin
  for k := 0 to ANSWER_DEPTH - 1 do
    if k + 1 < clnup[i].count then
      clnup[i].slot[k] := clnup[i].slot[k + 1];
    end;
  end;
  clnup[i].count := clnup[i].count - 1;
  undefine clnup[i].slot[clnup[i].count];
end;

-- Data ages

function Age(d: Datum): AckCount;
begin
  return d = STALE ? 1 : 0;
end;

function Older(d: Datum): Datum;
begin
  return d = CURRENT ? CURRENT : STALE;
end;

function IsFlag(a: Addr): boolean;
begin
  return !isundefined(mp_flag) & mp_flag = a;
end;

function IsData(a: Addr): boolean;
begin
  return !isundefined(mp_flag) & mp_data = a;
end;

-- With HOME_PER_LINE every line is homed in a slice of its own
function SameHome(a: Addr; b: Addr): boolean;
begin
  return !HOME_PER_LINE | a = b;
end;

procedure ClearReservations(a: Addr);
begin
  for i: L1 do
    if !isundefined(reservation[i]) then
      if reservation[i] = a then
        undefine reservation[i];
      end;
    end;
  end;
end;

-- Reservation ghost

-- The line of the L1's last LL, kept until a write, an AMO or an eviction of that
-- line or an SC of the same L1. It follows the specification's rules apart from the
-- reservation table, and at these sizes the table never fills, so an SC must
-- hold its reservation exactly when its line is linked.
function Linked(i: L1; a: Addr): boolean;
begin
  if isundefined(linked[i]) then
    return false;
  end;
  return linked[i] = a;
end;

procedure Unlink(a: Addr);
begin
  for i: L1 do
    if Linked(i, a) then
      undefine linked[i];
    end;
  end;
end;

procedure FollowLink(a: Addr; who: L1; kind: ReqKind; writes: boolean);
begin
  switch kind
  case RQ_LL:
    linked[who] := a;
  case RQ_SC:
    if Linked(who, a) & writes then
      Unlink(a);
    end;
    undefine linked[who];
  case RQ_WR, RQ_AMO:
    Unlink(a);
  case RQ_CAS:
    if writes then
      Unlink(a);
    end;
  end;
end;

-- Every copy of the line, held or in flight, falls behind the new value
procedure WritePerformed(a: Addr);
begin
  for i: L1 do
    if l1[i][a].state = L1_V & l1[i][a].datum = CURRENT then
      l1[i][a].datum := BEHIND;
    end;
    for k := 0 to DIRECT_DEPTH - 1 do
      if k < drsp[i].count then
        if drsp[i].slot[k].kind = RS_LINE & drsp[i].slot[k].addr = a
           & drsp[i].slot[k].datum = CURRENT then
          drsp[i].slot[k].datum := BEHIND;
        end;
      end;
    end;
  end;
  if dma_rd.stage = DR_R & dma_rd.line = a & dma_rd.datum = CURRENT then
    dma_rd.datum := BEHIND;
  end;

  ClearReservations(a);
end;

-- Copies that missed the write become stale, and pending reads see one more ack
procedure WriteAcknowledged(a: Addr);
begin
  for i: L1 do
    if l1[i][a].state = L1_V then
      l1[i][a].datum := Older(l1[i][a].datum);
    end;
    if l1[i][a].state = L1_P & l1[i][a].acks < ACK_SAT then
      l1[i][a].acks := l1[i][a].acks + 1;
    end;
    for k := 0 to DIRECT_DEPTH - 1 do
      if k < drsp[i].count then
        if drsp[i].slot[k].kind = RS_LINE & drsp[i].slot[k].addr = a then
          drsp[i].slot[k].datum := Older(drsp[i].slot[k].datum);
        end;
      end;
    end;
  end;

  -- A DMA read counts the writes completed since its AR was accepted
  if dma_rd.stage != DR_NONE & dma_rd.line = a then
    if dma_rd.stage = DR_R then
      dma_rd.datum := Older(dma_rd.datum);
    end;
    if dma_rd.acks < ACK_SAT then
      dma_rd.acks := dma_rd.acks + 1;
    end;
  end;
end;

-- Directory and transactions

procedure ClearDirectory(a: Addr);
begin
  slice[a].count := 0;
  slice[a].broadcast := false;
  for i: L1 do
    slice[a].pointer[i] := 0;
  end;
end;

procedure ClearTransaction(a: Addr);
begin
  undefine slice[a].txn;
  slice[a].txn.kind := TX_NONE;
end;

procedure OpenTransaction(a: Addr; kind: TxnKind; expect: Count);
begin
  slice[a].txn.kind := kind;
  slice[a].txn.expect := expect;
  slice[a].txn.evict := false;
  slice[a].txn.wrote := false;
  slice[a].txn.dma := false;
  for i: L1 do
    slice[a].txn.to_send[i] := 0;
  end;
end;

-- FULL_INVAL slot and its wait class

function FullQueued(a: Addr; evict: boolean): boolean;
begin
  for k := 0 to FULL_QUEUE_DEPTH - 1 do
    if k < full_waiters then
      if full_queue[k].line = a & full_queue[k].evict = evict then
        return true;
      end;
    end;
  end;
  return false;
end;

function FullHeldFor(a: Addr; evict: boolean): boolean;
begin
  if isundefined(full_holder.line) then
    return false;
  end;
  return full_holder.line = a & full_holder.evict = evict;
end;

-- The slot is free, or held for this pass since its wake-up
function FullSlotFor(a: Addr; evict: boolean): boolean;
begin
  if full_busy then
    return false;
  end;
  return isundefined(full_holder.line) | FullHeldFor(a, evict);
end;

procedure FullPark(a: Addr; evict: boolean);
begin
  if full_waiters = FULL_QUEUE_DEPTH then
    error "full invalidation wait class overflow";
  end;
  full_queue[full_waiters].line := a;
  full_queue[full_waiters].evict := evict;
  full_waiters := full_waiters + 1;
end;

-- Hold the slot for the oldest waiter of the class, or free it
procedure FullWake();
begin
  undefine full_holder;
  if full_waiters > 0 then
    full_holder := full_queue[0];
    for k := 0 to FULL_QUEUE_DEPTH - 1 do
      if k + 1 < full_waiters then
        full_queue[k] := full_queue[k + 1];
      end;
    end;
    full_waiters := full_waiters - 1;
    undefine full_queue[full_waiters];
  end;
end;

-- A woken pass that does not open a FULL_INVAL passes the hold on
procedure FullRelease(a: Addr; evict: boolean);
begin
  if FullHeldFor(a, evict) then
    FullWake();
  end;
end;

procedure StartFullInval(a: Addr; evict: boolean);
begin
  assert !full_busy "second full invalidation";
  undefine full_holder;
  epoch := epoch + 1;
  full_busy := true;
  OpenTransaction(a, TX_FULL, L1_N);
  slice[a].txn.evict := evict;
  for i: L1 do
    slice[a].txn.to_send[i] := 1;
  end;
  ClearDirectory(a);
  slice[a].corrupt := false;
end;

-- The one DMA write in a slice completes, and its B may leave
procedure DmaComplete(a: Addr);
begin
  for k := 0 to DMA_WRITES - 1 do
    if k < dma_writes then
      if dma_wr[k].stage = DW_SLICE then
        assert dma_wr[k].line = a "DMA write completes on another line";
        dma_wr[k].stage := DW_DONE;
        return;
      end;
    end;
  end;
  error "DMA write completes with none in the slice";
end;

procedure TryComplete(a: Addr);
begin
  if slice[a].txn.expect != 0 then
    return;
  end;
  for i: L1 do
    if slice[a].txn.to_send[i] != 0 then
      return;
    end;
  end;

  if slice[a].txn.kind = TX_FULL then
    full_busy := false;
    FullWake();
  end;
  if !isundefined(slice[a].txn.requester) then
    if slice[a].txn.wrote then
      WriteAcknowledged(a);
    end;
    PushResponse(slice[a].txn.requester, RS_DONE, a);
  end;
  if slice[a].txn.dma then
    WriteAcknowledged(a);
    DmaComplete(a);
  end;
  if slice[a].txn.evict then
    slice[a].present := false;
    slice[a].corrupt := false;
    ClearDirectory(a);
    for b: Addr do
      if !isundefined(slice[b].fill_victim) then
        if slice[b].fill_victim = a then
          undefine slice[b].fill_victim;
          slice[b].present := true;
          ClearDirectory(b);
        end;
      end;
    end;
  end;
  ClearTransaction(a);
end;

-- A write, or an atomic that may write nothing (a CAS that does not match or a
-- poisoned word). Either opens the same transaction on a line with copies.
-- An atomic's transaction sends nothing before the data path returns the value.
-- That return needs no step of its own, because every send can already wait
-- behind any number of other steps.
procedure Write(a: Addr; who: L1; writes: boolean);
begin
  if writes then
    WritePerformed(a);
  end;
  if slice[a].count = 0 then
    if writes then
      WriteAcknowledged(a);
    end;
    PushResponse(who, RS_DONE, a);
    return;
  end;

  if !slice[a].broadcast then
    OpenTransaction(a, TX_UPDATE, slice[a].count);
    for i: L1 do
      slice[a].txn.to_send[i] := slice[a].pointer[i];
    end;
  else
    OpenTransaction(a, TX_BCAST, slice[a].count);
    for i: L1 do
      slice[a].txn.to_send[i] := 1;
    end;
    ClearDirectory(a);
  end;
  slice[a].txn.requester := who;
  slice[a].txn.wrote := writes;
end;

-- Evict a present line with the transaction its copies need
procedure Evict(a: Addr);
begin
  ClearReservations(a);
  if RESERVATIONS then
    Unlink(a);
  end;
  if slice[a].corrupt then
    StartFullInval(a, true);
  elsif slice[a].count = 0 then
    slice[a].present := false;
    ClearDirectory(a);
  elsif !slice[a].broadcast then
    OpenTransaction(a, TX_INVAL, slice[a].count);
    slice[a].txn.evict := true;
    for i: L1 do
      if slice[a].pointer[i] > 0 then
        slice[a].txn.to_send[i] := 1;
      end;
    end;
    ClearDirectory(a);
  else
    OpenTransaction(a, TX_BCAST, slice[a].count);
    slice[a].txn.evict := true;
    for i: L1 do
      slice[a].txn.to_send[i] := 1;
    end;
    ClearDirectory(a);
  end;
end;

-- One request performed on a line with no lock and a good directory entry. An
-- atomic that writes nothing still opens its transaction, because the pass that
-- opens it cannot know the result.
procedure Perform(a: Addr; who: L1; kind: ReqKind; writes: boolean);
var
  standing: boolean;
begin
  -- Past this point the kind makes no difference, so it is checked against the
  -- core's record here and then forgotten
  if kind != RQ_RD then
    if isundefined(core_op[who]) then
      error "write or atomic performed with no request from its core";
    end;
    if core_op[who] != kind then
      error "write or atomic performed with another kind than its core issued";
    end;
    core_op[who] := RQ_DONE;
  end;

  if !slice[a].present then
    slice[a].present := true;
    ClearDirectory(a);
  end;

  standing := false;
  if RESERVATIONS then
    standing := Linked(who, a);
    FollowLink(a, who, kind, writes);
  end;

  switch kind
  case RQ_RD:
    if !slice[a].broadcast then
      if slice[a].count < THRESHOLD then
        slice[a].pointer[who] := slice[a].pointer[who] + 1;
      else
        slice[a].broadcast := true;
        for i: L1 do
          slice[a].pointer[i] := 0;
        end;
      end;
    end;
    slice[a].count := slice[a].count + 1;
    PushResponse(who, RS_LINE, a);

  case RQ_WR:
    Write(a, who, true);

  case RQ_LL:
    if RESERVATIONS then
      reservation[who] := a;
    end;
    PushResponse(who, RS_DONE, a);

  -- Without reservations an SC always succeeds. A failed SC does nothing that an
  -- LL does not do as well.
  case RQ_SC:
    if !RESERVATIONS then
      Write(a, who, writes);
      return;
    end;
    -- An SC that held its reservation and writes nothing found its word poisoned
    if !isundefined(reservation[who]) then
      if reservation[who] = a then
        if !standing then
          error "SC finds a reservation without a standing LL";
        end;
        undefine reservation[who];
        Write(a, who, writes);
        return;
      end;
    end;
    if standing then
      error "SC finds no reservation although its LL stands";
    end;
    undefine reservation[who];
    PushResponse(who, RS_DONE, a);

  case RQ_CAS:
    Write(a, who, writes);

  case RQ_AMO:
    ClearReservations(a);
    Write(a, who, writes);
  end;
end;

-- A DMA read registers no sharer. Its data leaves with the line's value now.
procedure DmaReadPerform(a: Addr);
begin
  assert dma_rd.stage != DR_R & dma_rd.line = a "DMA read performed twice";
  if !slice[a].present then
    slice[a].present := true;
    ClearDirectory(a);
  end;
  dma_rd.stage := DR_R;
  dma_rd.datum := CURRENT;
end;

-- A DMA write replaces the line and invalidates every copy, INVAL to each
-- pointer in mode 0 and BCAST_INVAL in mode 1. The entry is emptied at once and
-- the B waits for the last cleanup. The line stays in the slice.
procedure DmaWritePerform(a: Addr);
begin
  if !slice[a].present then
    slice[a].present := true;
    ClearDirectory(a);
  end;
  WritePerformed(a);
  mp_written[a] := true;

  if slice[a].count = 0 then
    WriteAcknowledged(a);
    DmaComplete(a);
    return;
  end;

  if !slice[a].broadcast then
    OpenTransaction(a, TX_INVAL, slice[a].count);
    for i: L1 do
      if slice[a].pointer[i] > 0 then
        slice[a].txn.to_send[i] := 1;
      end;
    end;
  else
    OpenTransaction(a, TX_BCAST, slice[a].count);
    for i: L1 do
      slice[a].txn.to_send[i] := 1;
    end;
  end;
  ClearDirectory(a);
  slice[a].txn.dma := true;
end;

procedure Dequeue(a: Addr);
begin
  for k := 0 to QUEUE_DEPTH - 1 do
    if k + 1 < slice[a].waiters then
      slice[a].queue[k] := slice[a].queue[k + 1];
    end;
  end;
  slice[a].waiters := slice[a].waiters - 1;
  undefine slice[a].queue[slice[a].waiters];
end;

function Locked(a: Addr): boolean;
begin
  return slice[a].txn.kind != TX_NONE;
end;

-- Invariant helpers. Each scans every channel and queue once, because the
-- invariants are checked in every state and dominate the run time otherwise.

-- A registration is a Valid copy, a line response its L1 will keep or clean up,
-- or a plain cleanup. A FULL_INVAL answer is a flagged cleanup still to come.
function DirectoryMatches(): boolean;
var
  held: array [Addr] of array [L1] of Count;
  due: array [Addr] of array [L1] of Count;
  total: 0..L1_N * COUNT_MAX;
  n: 0..DIRECT_DEPTH;
  b: Addr;
begin
  for a: Addr do
    for i: L1 do
      held[a][i] := (l1[i][a].state = L1_V ? 1 : 0);
      due[a][i] := 0;
    end;
  end;

  for i: L1 do
    n := drsp[i].count;
    for k := 0 to DIRECT_DEPTH - 1 do
      if k < n then
        if drsp[i].slot[k].kind = RS_LINE then
          b := drsp[i].slot[k].addr;
          if isundefined(l1[i][b].full_epoch) then
            held[b][i] := held[b][i] + 1;
          elsif drsp[i].slot[k].epoch >= l1[i][b].full_epoch then
            held[b][i] := held[b][i] + 1;
          end;
        end;
      end;
    end;
    for k := 0 to COH_DEPTH - 1 do
      if k < creq[i].count then
        if creq[i].slot[k].kind = CR_FULL then
          b := creq[i].slot[k].addr;
          due[b][i] := due[b][i] + 1;
        end;
      end;
    end;
    for k := 0 to ANSWER_DEPTH - 1 do
      if k < clnup[i].count then
        b := clnup[i].slot[k].addr;
        if clnup[i].slot[k].flagged then
          due[b][i] := due[b][i] + 1;
        else
          held[b][i] := held[b][i] + 1;
        end;
      end;
    end;
  end;

  -- A bad entry says nothing, but the table entry of an open transaction must
  -- still count its answers
  for a: Addr do
    total := 0;
    switch slice[a].txn.kind
    case TX_FULL:
      for i: L1 do
        total := total + slice[a].txn.to_send[i] + due[a][i];
      end;
      if !(slice[a].corrupt | slice[a].count = 0) | slice[a].txn.expect != total then
        return false;
      end;

    case TX_INVAL, TX_BCAST:
      for i: L1 do
        total := total + held[a][i];
      end;
      if !(slice[a].corrupt | slice[a].count = 0) | slice[a].txn.expect != total then
        return false;
      end;

    else
      if !slice[a].corrupt then
        for i: L1 do
          total := total + held[a][i];
          if !slice[a].broadcast & slice[a].pointer[i] != held[a][i] then
            return false;
          end;
        end;
        if slice[a].count != total then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

-- Requests and responses on their way, per L1 for writes and atomics and per L1
-- and line for reads
function RequestsMatch(): boolean;
var
  writes: array [L1] of 0..DIRECT_DEPTH + 2 * QUEUE_DEPTH + ADDR_N;
  reads: array [L1] of array [Addr] of 0..DIRECT_DEPTH * 2 + QUEUE_DEPTH;
  n: 0..QUEUE_DEPTH + DIRECT_DEPTH;
  i: L1;
begin
  for j: L1 do
    writes[j] := 0;
    for a: Addr do
      reads[j][a] := 0;
    end;
  end;

  for j: L1 do
    n := dreq[j].count;
    for k := 0 to DIRECT_DEPTH - 1 do
      if k < n then
        if dreq[j].slot[k].kind = RQ_RD then
          reads[j][dreq[j].slot[k].addr] := reads[j][dreq[j].slot[k].addr] + 1;
        else
          writes[j] := writes[j] + 1;
        end;
      end;
    end;
    n := drsp[j].count;
    for k := 0 to DIRECT_DEPTH - 1 do
      if k < n then
        if drsp[j].slot[k].kind = RS_LINE then
          reads[j][drsp[j].slot[k].addr] := reads[j][drsp[j].slot[k].addr] + 1;
        else
          writes[j] := writes[j] + 1;
        end;
      end;
    end;
  end;

  for a: Addr do
    n := slice[a].waiters;
    for k := 0 to QUEUE_DEPTH - 1 do
      if k < n then
        switch slice[a].queue[k].kind
        case RQ_DMA_RD, RQ_DMA_WR:
        case RQ_RD:
          i := slice[a].queue[k].who;
          reads[i][a] := reads[i][a] + 1;
        else
          i := slice[a].queue[k].who;
          writes[i] := writes[i] + 1;
        end;
      end;
    end;
    if !isundefined(slice[a].txn.requester) then
      i := slice[a].txn.requester;
      writes[i] := writes[i] + 1;
    end;
  end;

  for j: L1 do
    if writes[j] != (isundefined(core_op[j]) ? 0 : 1) then
      return false;
    end;
    for a: Addr do
      if reads[j][a] != (l1[j][a].state = L1_P ? 1 : 0) then
        return false;
      end;
    end;
  end;
  return true;
end;

function Quiescent(): boolean;
begin
  for i: L1 do
    if dreq[i].count + drsp[i].count + creq[i].count + cack[i].count
       + clnup[i].count != 0 then
      return false;
    end;
    if !isundefined(core_op[i]) then
      return false;
    end;
    for a: Addr do
      if l1[i][a].state = L1_P then
        return false;
      end;
    end;
  end;
  for a: Addr do
    if slice[a].txn.kind != TX_NONE | slice[a].waiters != 0 then
      return false;
    end;
  end;
  if dma_writes != 0 | dma_rd.stage != DR_NONE then
    return false;
  end;
  return full_waiters = 0 & isundefined(full_holder.line);
end;

-- Each DMA operation in the slice is in exactly one place: a waiter of its line,
-- or for a write the transaction that holds its B
function DmaPlaced(): boolean;
var
  read_waiters: 0..QUEUE_DEPTH * ADDR_N;
  write_places: 0..(QUEUE_DEPTH + 1) * ADDR_N;
  in_slice: 0..DMA_WRITES;
begin
  read_waiters := 0;
  write_places := 0;
  for a: Addr do
    for k := 0 to QUEUE_DEPTH - 1 do
      if k < slice[a].waiters then
        if slice[a].queue[k].kind = RQ_DMA_RD then
          if dma_rd.stage != DR_SLICE | dma_rd.line != a then
            return false;
          end;
          read_waiters := read_waiters + 1;
        elsif slice[a].queue[k].kind = RQ_DMA_WR then
          write_places := write_places + 1;
        end;
      end;
    end;
    if slice[a].txn.kind != TX_NONE then
      if slice[a].txn.dma then
        write_places := write_places + 1;
      end;
    end;
  end;
  in_slice := 0;
  for k := 0 to DMA_WRITES - 1 do
    if k < dma_writes then
      if dma_wr[k].stage = DW_SLICE then
        in_slice := in_slice + 1;
      end;
    end;
  end;
  return read_waiters = (dma_rd.stage = DR_SLICE ? 1 : 0)
         & write_places = in_slice & in_slice <= 1;
end;

-- Initial state

startstate
begin
  for i: L1 do
    undefine dreq[i];
    dreq[i].count := 0;
    undefine drsp[i];
    drsp[i].count := 0;
    undefine creq[i];
    creq[i].count := 0;
    undefine cack[i];
    cack[i].count := 0;
    undefine clnup[i];
    clnup[i].count := 0;
    undefine reservation[i];
    undefine linked[i];
    undefine core_op[i];
    for a: Addr do
      undefine l1[i][a];
      l1[i][a].state := L1_I;
    end;
  end;

  for a: Addr do
    undefine slice[a];
    slice[a].present := false;
    slice[a].corrupt := false;
    slice[a].waiters := 0;
    ClearDirectory(a);
    ClearTransaction(a);
  end;

  issued := 0;
  dma_writes := 0;
  undefine dma_wr;
  undefine dma_rd;
  dma_rd.stage := DR_NONE;
  dma_issued := 0;
  undefine mp_data;
  undefine mp_flag;
  for a: Addr do
    mp_written[a] := false;
  end;
  for i: L1 do
    mp_saw_flag[i] := false;
  end;
  epoch := 0;
  full_busy := false;
  full_waiters := 0;
  undefine full_queue;
  undefine full_holder;
  faults_left := FAULT_N;
end;

-- Cores and L1s

ruleset i: L1; a: Addr do

  rule "core read misses"
    l1[i][a].state = L1_I & dreq[i].count < DIRECT_DEPTH
    & issued < EPISODE_EVENTS
  ==>
  begin
    PushRequest(i, RQ_RD, a);
    issued := issued + 1;
    l1[i][a].state := L1_P;
    l1[i][a].mark := false;
    l1[i][a].acks := 0;
    if DMA_ON then
      l1[i][a].need := mp_saw_flag[i] & IsData(a);
    end;
  end;

  -- A read issued while the line is pending and unmarked waits for the same fill.
  -- After the new flag it must bring the new data.
  rule "core read joins pending fill"
    l1[i][a].state = L1_P & !l1[i][a].mark
    & (l1[i][a].acks != 0
       | (DMA_ON & mp_saw_flag[i] & IsData(a) & !l1[i][a].need))
  ==>
  begin
    l1[i][a].acks := 0;
    if DMA_ON & mp_saw_flag[i] & IsData(a) then
      l1[i][a].need := true;
    end;
  end;

  rule "core reads new flag from its copy"
    DMA_ON & IsFlag(a) & l1[i][a].state = L1_V & !mp_saw_flag[i]
    & l1[i][a].fresh
  ==>
  begin
    mp_saw_flag[i] := true;
  end;

  rule "L1 drops valid line"
    l1[i][a].state = L1_V & clnup[i].count < ANSWER_DEPTH
    & issued < EPISODE_EVENTS
  ==>
  begin
    issued := issued + 1;
    undefine l1[i][a];
    l1[i][a].state := L1_I;
    PushCleanup(i, a, false);
  end;

  ruleset kind: ReqKind do
    rule "core issues write or atomic"
      kind != RQ_RD & kind != RQ_DONE & (ATOMICS | kind = RQ_WR)
      & (CAS_ON | kind != RQ_CAS) & (AMO_ON | kind != RQ_AMO)
      & isundefined(core_op[i]) & dreq[i].count < DIRECT_DEPTH
      & issued < EPISODE_EVENTS
    ==>
    begin
      core_op[i] := kind;
      issued := issued + 1;
      PushRequest(i, kind, a);
    end;
  end;

end;

function EpisodeStarted(): boolean;
begin
  return issued != 0 | (DMA_ON & dma_issued != 0);
end;

function EpisodeOpen(): boolean;
begin
  return issued != EPISODE_EVENTS | (DMA_ON & dma_issued != DMA_EVENTS);
end;

rule "cores may issue again once the system is quiet"
  EpisodeStarted() & Quiescent()
==>
begin
  issued := 0;
  if DMA_ON then
    dma_issued := 0;
    undefine mp_data;
    undefine mp_flag;
    for a: Addr do
      mp_written[a] := false;
      for i: L1 do
        if l1[i][a].state = L1_V then
          l1[i][a].fresh := false;
        end;
      end;
    end;
    for i: L1 do
      mp_saw_flag[i] := false;
    end;
  end;
end;

-- Once the cores stop, the state must drain to quiescence, or deadlock detection
-- reports where it got stuck
rule "cores stop issuing until the system is quiet"
  EpisodeStarted() & EpisodeOpen() & !Quiescent()
==>
begin
  issued := EPISODE_EVENTS;
  if DMA_ON then
    dma_issued := DMA_EVENTS;
  end;
end;

ruleset i: L1 do

  rule "L1 takes direct response"
    drsp[i].count > 0
    & (drsp[i].slot[0].kind != RS_LINE | clnup[i].count < ANSWER_DEPTH)
  ==>
  var
    m: DirectResponse;
  begin
    m := drsp[i].slot[0];
    PopResponse(i);

    if m.kind != RS_LINE then
      if isundefined(core_op[i]) then
        error "response with no request waiting for it";
      end;
      if core_op[i] != RQ_DONE then
        error "response before its request was performed";
      end;
      undefine core_op[i];
      return;
    end;

    alias line: l1[i][m.addr] do
      if line.state != L1_P then
        error "line data for a line that is not pending";
      end;
      if Age(m.datum) > line.acks then
        error "read returned data older than an acknowledged write";
      end;
      if DMA_ON then
        if line.need & !m.fresh then
          error "L1 saw the new flag and then read old data";
        end;
        if IsFlag(m.addr) & m.fresh then
          mp_saw_flag[i] := true;
        end;
      end;

      if !isundefined(line.full_epoch) & m.epoch < line.full_epoch then
        undefine line;
        line.state := L1_I;
      elsif line.mark then
        undefine line;
        line.state := L1_I;
        PushCleanup(i, m.addr, false);
      else
        undefine line;
        line.state := L1_V;
        line.datum := m.datum;
        if DMA_ON then
          line.fresh := m.fresh;
        end;
      end;
    end;
  end;

  rule "L1 takes coherence request"
    creq[i].count > 0
    & (creq[i].slot[0].kind != CR_UPDATE | cack[i].count < ANSWER_DEPTH)
    & (creq[i].slot[0].kind = CR_UPDATE | clnup[i].count < ANSWER_DEPTH)
  ==>
  var
    m: CoherenceRequest;
  begin
    m := creq[i].slot[0];
    PopCoherence(i);

    alias line: l1[i][m.addr] do
      switch m.kind
      case CR_UPDATE:
        if line.state = L1_V & line.datum = BEHIND then
          line.datum := CURRENT;
        elsif line.state = L1_P then
          line.mark := true;
        end;
        PushAck(i, m.addr);

      case CR_INVAL, CR_BCAST:
        if line.state = L1_V then
          undefine line;
          line.state := L1_I;
          PushCleanup(i, m.addr, false);
        elsif line.state = L1_P then
          line.mark := true;
        end;

      case CR_FULL:
        if line.state = L1_V then
          undefine line;
          line.state := L1_I;
        elsif line.state = L1_P then
          line.full_epoch := m.epoch;
          line.mark := true;
        end;
        PushCleanup(i, m.addr, true);
      end;
    end;
  end;

end;

-- Slice

-- An atomic may write nothing: a CAS that does not match, or a poisoned word
function WritesChoice(kind: ReqKind; writes: boolean): boolean;
begin
  return writes | kind = RQ_SC | kind = RQ_CAS | kind = RQ_AMO;
end;

-- A line whose own oldest waiter may replay, or a new request may be performed
function LineFree(a: Addr): boolean;
begin
  return !Locked(a) & !slice[a].corrupt & isundefined(slice[a].fill_victim)
         & !FullQueued(a, false);
end;

-- A miss that needs its victim evicted with a transaction first
function VictimNeedsTxn(a: Addr; v: Addr): boolean;
begin
  return v != a & SameHome(a, v) & !slice[a].present & slice[v].present & !Locked(v)
         & (slice[v].corrupt | slice[v].count != 0);
end;

-- The miss pass evicts its victim, and the fill waits for the victim's transaction.
-- With a bad victim entry and the FULL_INVAL slot taken, the miss parks for the slot.
procedure MissEvicts(a: Addr; v: Addr);
begin
  if slice[v].corrupt & !FullSlotFor(a, false) then
    FullPark(a, false);
    return;
  end;
  FullRelease(a, false);
  Evict(v);
  slice[a].fill_victim := v;
end;

procedure Enqueue(a: Addr; who: L1; kind: ReqKind);
begin
  if slice[a].waiters = QUEUE_DEPTH then
    error "wait queue overflow";
  end;
  slice[a].queue[slice[a].waiters].who := who;
  slice[a].queue[slice[a].waiters].kind := kind;
  slice[a].waiters := slice[a].waiters + 1;
end;

procedure EnqueueDma(a: Addr; kind: ReqKind);
begin
  if slice[a].waiters = QUEUE_DEPTH then
    error "wait queue overflow";
  end;
  slice[a].queue[slice[a].waiters].kind := kind;
  slice[a].waiters := slice[a].waiters + 1;
end;

ruleset i: L1; writes: boolean do

  rule "slice takes direct request"
    dreq[i].count > 0 & WritesChoice(dreq[i].slot[0].kind, writes)
  ==>
  var
    m: DirectRequest;
  begin
    m := dreq[i].slot[0];
    PopRequest(i);

    if slice[m.addr].waiters = 0 & LineFree(m.addr) then
      Perform(m.addr, i, m.kind, writes);
    else
      Enqueue(m.addr, i, m.kind);
    end;
  end;

  ruleset v: Addr do
    rule "slice takes direct request that misses and evicts a victim"
      dreq[i].count > 0 & WritesChoice(dreq[i].slot[0].kind, writes)
      & slice[dreq[i].slot[0].addr].waiters = 0
      & VictimNeedsTxn(dreq[i].slot[0].addr, v)
      & writes
    ==>
    var
      m: DirectRequest;
    begin
      m := dreq[i].slot[0];
      PopRequest(i);
      Enqueue(m.addr, i, m.kind);
      MissEvicts(m.addr, v);
    end;
  end;

end;

ruleset a: Addr; writes: boolean do

  rule "slice replays oldest waiter"
    slice[a].waiters > 0 & LineFree(a)
    & WritesChoice(slice[a].queue[0].kind, writes)
  ==>
  var
    w: Waiter;
  begin
    w := slice[a].queue[0];
    Dequeue(a);
    FullRelease(a, false);
    if w.kind = RQ_DMA_RD then
      DmaReadPerform(a);
    elsif w.kind = RQ_DMA_WR then
      DmaWritePerform(a);
    else
      Perform(a, w.who, w.kind, writes);
    end;
  end;

end;

ruleset a: Addr do

  ruleset v: Addr do
    rule "oldest waiter misses and evicts a victim"
      slice[a].waiters > 0 & LineFree(a) & VictimNeedsTxn(a, v)
    ==>
    begin
      MissEvicts(a, v);
    end;
  end;

  rule "request finds directory parity error"
    slice[a].waiters > 0 & !Locked(a) & slice[a].corrupt & !FullQueued(a, false)
  ==>
  begin
    if FullSlotFor(a, false) then
      StartFullInval(a, false);
    else
      FullPark(a, false);
    end;
  end;

  -- The fault can strike an entry under an open transaction. Its answers still
  -- retire their count in the table, and only directory writes are skipped. Nothing
  -- reads a bad entry's sharers before the FULL_INVAL clears them, so they are
  -- cleared at once to keep one state for every old content.
  rule "directory parity fault"
    slice[a].present & !slice[a].corrupt & faults_left > 0
    & (FAULT_UNDER_TXN | !Locked(a))
  ==>
  begin
    faults_left := faults_left - 1;
    slice[a].corrupt := true;
    ClearDirectory(a);
  end;

  -- A flush of the way, or a miss to a line outside the model
  rule "slice evicts line"
    EVICT_ON & slice[a].present & !Locked(a) & issued < EPISODE_EVENTS
    & (!slice[a].corrupt | FullSlotFor(a, true) | !FullQueued(a, true))
  ==>
  begin
    issued := issued + 1;
    if slice[a].corrupt & !FullSlotFor(a, true) then
      FullPark(a, true);
    else
      Evict(a);
    end;
  end;

  -- The outside pass picks another victim if the line was repaired meanwhile
  rule "woken eviction replays"
    FullHeldFor(a, true)
  ==>
  begin
    if slice[a].present & slice[a].corrupt & !Locked(a) then
      Evict(a);
    else
      FullWake();
    end;
  end;

end;

ruleset a: Addr; i: L1 do

  rule "slice sends coherence request"
    Locked(a) & slice[a].txn.to_send[i] > 0 & creq[i].count < COH_DEPTH
  ==>
  begin
    switch slice[a].txn.kind
    case TX_UPDATE:
      PushCoherence(i, CR_UPDATE, a);
    case TX_INVAL:
      PushCoherence(i, CR_INVAL, a);
    case TX_BCAST:
      PushCoherence(i, CR_BCAST, a);
    case TX_FULL:
      PushCoherence(i, CR_FULL, a);
    end;
    slice[a].txn.to_send[i] := slice[a].txn.to_send[i] - 1;
    TryComplete(a);
  end;

end;

ruleset i: L1 do

  rule "slice takes ack"
    cack[i].count > 0
  ==>
  var
    a: Addr;
  begin
    a := cack[i].slot[0];
    PopAck(i);
    if slice[a].txn.kind != TX_UPDATE then
      error "ack with no update waiting for it";
    end;
    if slice[a].txn.expect = 0 then
      error "ack beyond the expected count";
    end;
    slice[a].txn.expect := slice[a].txn.expect - 1;
    TryComplete(a);
  end;

  rule "slice takes cleanup"
    clnup[i].count > 0
  ==>
  var
    m: Cleanup;
  begin
    m := clnup[i].slot[0];
    PopCleanup(i);

    alias line: slice[m.addr] do
      if m.flagged then
        if line.txn.kind != TX_FULL | line.txn.expect = 0 then
          error "flagged cleanup with no full invalidation waiting for it";
        end;
        line.txn.expect := line.txn.expect - 1;
        TryComplete(m.addr);
        return;
      end;

      switch line.txn.kind
      case TX_INVAL, TX_BCAST:
        if line.txn.expect = 0 then
          error "cleanup beyond the expected count";
        end;
        line.txn.expect := line.txn.expect - 1;
        TryComplete(m.addr);

      case TX_FULL:

      else
        if !line.present then
          error "cleanup for a line the slice does not hold";
        end;
        if line.corrupt then
          return;
        end;
        if !line.broadcast then
          if line.pointer[i] = 0 then
            error "cleanup from an L1 with no pointer";
          end;
          line.pointer[i] := line.pointer[i] - 1;
          line.count := line.count - 1;
        else
          if line.count = 0 then
            error "cleanup with a zero count";
          end;
          line.count := line.count - 1;
          if line.count = 0 then
            line.broadcast := false;
          end;
        end;
      end;
    end;
  end;

end;

-- DMA agent

function DmaFirstHeld(): 0..DMA_WRITES;
begin
  for k := 0 to DMA_WRITES - 1 do
    if k < dma_writes then
      if dma_wr[k].stage = DW_PORT then
        return k;
      end;
    end;
  end;
  return DMA_WRITES;
end;

-- A write enters its slice once every earlier write of its ID there has
-- completed. The interconnect sends no write to another slice while an earlier
-- one waits for its B.
function DmaMayEnter(k: 0..DMA_WRITES): boolean;
begin
  if k = DMA_WRITES then
    return false;
  end;
  for j := 0 to DMA_WRITES - 1 do
    if j < k then
      if dma_wr[j].stage != DW_DONE
         | !SameHome(dma_wr[j].line, dma_wr[k].line) then
        return false;
      end;
    end;
  end;
  return true;
end;

procedure DmaEnter(k: 0..DMA_WRITES);
var
  a: Addr;
begin
  a := dma_wr[k].line;
  dma_wr[k].stage := DW_SLICE;
  if slice[a].waiters = 0 & LineFree(a) then
    DmaWritePerform(a);
  else
    EnqueueDma(a, RQ_DMA_WR);
  end;
end;

ruleset a: Addr do

  -- A write that may enter its slice at once does so. Holding it in the port
  -- first would only add states that a later issue gives as well.
  rule "DMA issues write"
    DMA_ON & dma_writes < DMA_WRITES & dma_issued < DMA_EVENTS
  ==>
  begin
    dma_issued := dma_issued + 1;
    dma_wr[dma_writes].line := a;
    dma_wr[dma_writes].stage := DW_PORT;
    dma_writes := dma_writes + 1;
    if DmaMayEnter(dma_writes - 1) then
      DmaEnter(dma_writes - 1);
    end;
    if isundefined(mp_data) then
      mp_data := a;
    elsif isundefined(mp_flag) & mp_data != a then
      mp_flag := a;
    end;
  end;

  rule "DMA issues read"
    DMA_ON & dma_rd.stage = DR_NONE & dma_issued < DMA_EVENTS
  ==>
  begin
    dma_issued := dma_issued + 1;
    dma_rd.line := a;
    dma_rd.acks := 0;
    if slice[a].waiters = 0 & LineFree(a) then
      DmaReadPerform(a);
    else
      dma_rd.stage := DR_SLICE;
      EnqueueDma(a, RQ_DMA_RD);
    end;
  end;

  ruleset v: Addr do
    rule "DMA issues read that misses and evicts a victim"
      DMA_ON & dma_rd.stage = DR_NONE & dma_issued < DMA_EVENTS
      & slice[a].waiters = 0 & VictimNeedsTxn(a, v)
    ==>
    begin
      dma_issued := dma_issued + 1;
      dma_rd.line := a;
      dma_rd.acks := 0;
      dma_rd.stage := DR_SLICE;
      EnqueueDma(a, RQ_DMA_RD);
      MissEvicts(a, v);
    end;
  end;

end;

rule "DMA write enters the slice"
  DMA_ON & DmaMayEnter(DmaFirstHeld())
==>
begin
  DmaEnter(DmaFirstHeld());
end;

ruleset v: Addr do
  rule "DMA write enters the slice, misses and evicts a victim"
    DMA_ON & DmaMayEnter(DmaFirstHeld())
    & slice[dma_wr[DmaFirstHeld()].line].waiters = 0
    & VictimNeedsTxn(dma_wr[DmaFirstHeld()].line, v)
  ==>
  var
    k: 0..DMA_WRITES;
    a: Addr;
  begin
    k := DmaFirstHeld();
    a := dma_wr[k].line;
    dma_wr[k].stage := DW_SLICE;
    EnqueueDma(a, RQ_DMA_WR);
    MissEvicts(a, v);
  end;
end;

rule "DMA takes B"
  DMA_ON & dma_writes > 0 & dma_wr[0].stage = DW_DONE
==>
begin
  for k := 0 to DMA_WRITES - 1 do
    if k + 1 < dma_writes then
      dma_wr[k] := dma_wr[k + 1];
    end;
  end;
  dma_writes := dma_writes - 1;
  undefine dma_wr[dma_writes];
end;

rule "DMA takes R"
  DMA_ON & dma_rd.stage = DR_R
==>
begin
  if Age(dma_rd.datum) > dma_rd.acks then
    error "DMA read returned data older than a write completed before its AR";
  end;
  undefine dma_rd;
  dma_rd.stage := DR_NONE;
end;

-- Properties

invariant "directory count equals registrations"
  DirectoryMatches();

invariant "valid copy is never older than an acknowledged write"
  forall i: L1 do forall a: Addr do
    l1[i][a].state != L1_V | Age(l1[i][a].datum) = 0
  end end;

invariant "every write, atomic and pending read has exactly one message on its way"
  RequestsMatch();

invariant "every DMA operation in the slice is in exactly one place"
  !DMA_ON | DmaPlaced();

invariant "an L1 that saw the new flag holds no old copy of the data"
  forall i: L1 do forall a: Addr do
    !mp_saw_flag[i] | !IsData(a) | l1[i][a].state != L1_V | l1[i][a].fresh
  end end;

invariant "one full invalidation at a time"
  (exists a: Addr do slice[a].txn.kind = TX_FULL end) = full_busy;

invariant "full invalidation slot held only while free"
  isundefined(full_holder.line) | !full_busy;

invariant "full invalidation waiters have a slot to wait for"
  full_waiters = 0 | full_busy | !isundefined(full_holder.line);

invariant "a waiting fill has its victim transaction open"
  forall a: Addr do
    isundefined(slice[a].fill_victim)
    | (!slice[a].present & slice[a].waiters > 0
       & slice[slice[a].fill_victim].txn.kind != TX_NONE
       & slice[slice[a].fill_victim].txn.evict)
  end;

