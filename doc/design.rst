=======================
Felling-L2 slice design
=======================

The slice is built around one in-order pipeline. The ingress picks one
operation a cycle (a new request, a replayed request, a cleanup, a fill or a
maintenance operation), the pipeline looks up the tag and directory rows of
its set, decides what to do, and in the same pass makes every array update
the operation needs. Anything that has to outlive the pass is handed to one
of three tables: the miss tracker for lines coming from memory, the
write-back buffer for lines going to memory, and the coherence table for
lines waiting for L1 answers. The tables hold per-line locks, and a request
that meets a lock or a full table leaves the pipeline for the wait buffer and
is replayed later. The pipeline itself never stalls.

What the slice does at its ports is specified in the interface document
(Felling-L2 slice interface). This document explains how we build it.

Block diagram
=============

::

  DMA AR, AW, W      direct request        ack, cleanup                       APB
     |  ^ R, B            |                     |                              |
     v  |                 v                     v                              v
  +----------+      +------------+       +-------------+                +-------------+
  | DMA read |      |  ingress   |<------| ack and     |                |  control    |--> o_irq
  | and write|----->| wait buffer| clnup | cleanup     |                |  registers  |
  | sides,   | op   | scrub queue|       | sink        |                +-------------+
  | buffers  |      +------------+       +-------------+
  +----------+         |      ^ fill           | count
    ^   |  ^           v      |                v
    |   |  |        +------------+  open  +-------------+      +-------------+
  beats rows|       | P0..P3     |------->| coherence   |----->| coherence   |--> coherence
  from  to  |       | tag, dir,  |        | table       |      | request     |    request
  the data  |       | PLRU,      |        +-------------+      | engine      |
  array     |       | reservation|               | complete    +-------------+
  write done (P3),  | table      |               |
  B from the        +------------+               |
  coherence table      |     |    |              v
                       |     |    |        +-------------+
                       |     |    |        | response    |--> direct response
                       |     |    |        | formatter   |
                       |     |    |        +-------------+
                       |     |    v              ^ beats, results
                       |     |  +----------------+------+
                       |     |  | data array D0..D3,    |
                       |     |  | SECDED, merge lanes,  |
                       |     |  | atomic ALU stage      |
                       |     |  +-----------------------+
                       |     |        | victim    ^ fill data
                       |     v        v           |
                       |  +-------------+    +-------------+
                       |  | write-back  |--->| miss        |----+
                       |  | buffer,     |    | tracker     |    |
                       |  | pending     |    +-------------+    |
                       |  | writes      |      AR  |  ^ R       |
                       |  +-------------+          v  |         |
                       |     AW, W | ^ B        AXI4 master     |
                       |           v |                          |
                       |        AXI4 master                     |
                       +-------------- miss --------------------+

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Unit
     - Job
   * - Ingress
     - Reassembles two-flit writes, gives each request its class,
       arbitrates new requests, DMA operations, replays, cleanups, fills and
       maintenance operations into P0, holds the 25-entry wait buffer
       (``fel_ingress_wait``, whose tokens, way holds and table entry
       wake-ups sit in ``fel_wait_hold`` and ``fel_wait_table_wake``) and the
       credits for response slots and data slots, and keeps free the
       write-wave slot of each read-modify-write that writes. Request reassembly
       and classes sit in ``fel_ingress_request``, the flush and scrub
       candidate with its patience in ``fel_ingress_maint``, and the issue
       history behind the write-wave slot and the line holds in
       ``fel_ingress_history``. The DMA admission rules and their patience
       counts sit in ``fel_dma_admit``.
   * - Tag and directory
     - The 16-way lookup, directory parity check, tree pseudo-LRU victim
       choice that steers around locked ways, the directory update and the
       threshold crossing. This is the pipeline P0 to P3.
   * - Data array
     - Four banks, SECDED per 64-bit word, byte-masked writes and the
       scrub of corrected words. Each bank has a read-modify-write lane
       (``fel_data_lane``) with its merge stage (``fel_data_merge``), and
       the ECC events and scrub requests are collected in
       ``fel_data_ecc_report``.
   * - Miss tracker
     - 24 entries with up to four targets each (readers and DMA reads), and
       the AXI read engine (``fel_mshr_read``). An entry installing a whole-line DMA
       write issues no read. It also takes a line from the write-back buffer when the
       buffer still holds it (``fel_mshr_copy``). The fill request to the ingress and
       the release report sit in ``fel_mshr_fill``.
   * - Write-back buffer
     - Eight line buffers and the AXI write engine, plus the 28-entry
       pending-write list that holds each line address and flush-wait bit
       until its B response.
   * - Coherence table
     - 16 entries, one per open transaction, each with the line, type,
       expected count, pointer snapshot, UPDATE payload and the response,
       DMA B or miss tracker entry waiting on it.
   * - Coherence request engine
     - Walks the open entries round-robin and sends their UPDATE, INVAL,
       BCAST_INVAL and FULL_INVAL flits, one flit a cycle.
   * - Ack and cleanup sink
     - Decrements counts. Acks and flagged cleanups go by table index,
       plain cleanups by line, and a plain cleanup that matches no open
       invalidation goes to the pipeline as a directory update.
   * - Atomics
     - The atomic ALU in each data lane (``fel_atomic_alu``) and the
       32-entry reservation table (``fel_reservation_table``).
   * - Response formatter
     - Eight response slots and the completion queue, which drive the
       direct response port.
   * - Control registers
     - The APB block (``fel_csr``): threshold, L1 count, flush control and
       interrupt, with the error counters (``fel_error_counters``), the ECC
       log (``fel_ecc_log``), the DMA error log (``fel_dma_error_log``) and
       the class maps, way masks and class miss counts of way partitioning
       (``fel_class_regs``) in units of their own.
   * - Flush walker
     - Offers one flush operation per set and way to the ingress and tells
       the registers when the flush has drained.
   * - DMA read side
     - ``fel_dma_rd``: the AR and R channels, the burst check
       (``fel_dma_check``), the beat address step (``fel_dma_beat``), the
       32-line read buffer (``fel_dma_rbuf``) and the per-ARID return order.
   * - DMA write side
     - ``fel_dma_wr``: the AW, W and B channels, the burst check and beat
       address step it shares with the read side, the 8-line write buffer
       with its byte masks (``fel_dma_wbuf``), the per-AWID order and the B
       queue.

Pipeline
========

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - P0
     - The ingress picks one operation. Tag and directory RAM reads are
       issued, and the set is registered for the PLRU read. The set is
       compared with those of the P3 write and of the operation in P2, for
       the forwarding in P1.
   * - P1
     - RAM data arrives and the PLRU row is read. Tag compare, directory
       parity, lock lookups in the coherence table and miss tracker by line,
       way-lock masks for the set, victim first and second choice.
       Forwarding from P3 and from the previous cycle's P3 write.
   * - P2
     - Correction for the operation now in P3, the decision, the new
       directory entry, and the choice of table indices from the tables'
       free masks, less the index P3 is allocating and less held entries.
   * - P3
     - Tag, directory and PLRU write with a per-way mask. Commands to the
       miss tracker, write-back buffer, coherence table, response formatter
       and data array. The data command is valid in P3, which is D0.
   * - D0 to D3
     - Bank ``k`` is accessed in cycle D\ ``k``. Read data is corrected
       in the bank cycle and beat ``k`` reaches the response formatter in
       D0 + 1 + ``k``.

A hit read accepted in cycle 0 is in P0 in cycle 1, in P3 (D0) in cycle 4,
delivers beat 0 to the formatter in cycle 5, and the formatter drives the
first flit in cycle 6. The specified figure is 8 cycles, and we measure it
with no completions pending because completions have flit priority.

P1 cannot see what P2 is allocating in the same cycle, and forwarding it
would not fit the clock. So P2 corrects for the operation directly ahead of
it. If that operation has the same line, the one in P2 merges with it or
parks behind its new lock. If it took the first-choice victim, P2 uses the
second choice. P2 also repeats the lock check against the allocation
just made. Same-set traffic therefore never stalls.

Resources and credits
---------------------

An operation enters P0 only when it holds what it may need downstream, so
the pipeline never has to stall.

* A RD, WR, LL, SC, CAS, AMO, error answer or fill takes a response slot at
  P0. P2 returns it when no response command is sent at P3 (the operation
  parked, was deferred to the coherence table, or missed), and the formatter
  returns it when the slot's last flit leaves.
* A new direct request or maintenance operation takes a wait-buffer slot at
  P0, and the ingress writes the request into it. P2 reports each slotted
  operation's outcome, park (with class and key) or leave. A replay keeps
  its slot.
* Cleanups and fills never park, need no wait slot, and cleanups need no
  data or response slot.
* A DMA operation takes a wait-buffer slot at P0 like a new request, within
  its kind's cap, and no response slot. It holds its read buffer line, or
  its write buffer line and B entry, from before P0 (see DMA port).
* The coherence table retires its closed entries one a cycle, in the order
  they closed. Completions from it use their own queue, 16 deep, and take
  the next flit slot ahead of the response slots. A completion goes
  straight to the output register when the queue held nothing at the start
  of the cycle and the register is empty or its flit is taken in that
  cycle.

Tables allocate at P3 with the index chosen at P2. Each table exposes a free
mask and lookup ports (by line, and a way-lock mask by set) that are
combinational on the P1 register.

Locks and waiting
=================

A line is locked while it has an open coherence transaction or is being
fetched. A way is locked while it is reserved for a fill, while its line has
an open transaction, and while a write pass to it is in flight. Requests to
one line are performed in arrival order, and the wait buffer keeps that
order.

* A request whose line already has a waiter or an in-flight replay parks
  directly, without a pipeline pass.
* A read that misses on a line being fetched becomes one of the four targets
  of that miss. Other requests to the line park, and a read behind a parked
  write parks too.
* A request parks with a class (line, miss tracker, write-back buffer,
  coherence table, way, FULL_INVAL, hold) and a key (its line, or its set
  for the way class). Waiters replay oldest first and keep their age when they park
  again. The one exception is a woken flush operation, which replays ahead
  of every woken request (see Flush). Wake-ups for table entries and the
  passing on of holds go by true age.

Wake-up follows the resource that frees.

* A released line lock wakes the waiters of that line.
* A waiter that leaves the buffer wakes the next waiter of its line. This
  matters when a write waiting for a table entry finishes without opening a
  transaction, so the read behind it is not left asleep.
* A freed table entry wakes the oldest waiter for that kind of entry, and a
  released way wakes the oldest waiter for a way of that set (flush
  operations are woken differently, and a way that a flush operation keeps
  wakes nobody, see Flush). A way that the
  coherence table releases does so a cycle after the entry frees: P1 sees
  the way unlocked only from the cycle after the free, so the hold still
  stands before a P2 could take the way, and the table's retirement pick
  stays out of the wait buffer's way wake-up. A way that the miss tracker
  frees also counts a cycle after its report. The report comes as the fill
  enters P1 and the way stays locked until the fill leaves P3, so an
  operation that entered P0 just after the report would otherwise park on
  that lock and never see its release. A completed
  FULL_INVAL also wakes the oldest waiter of the FULL_INVAL class, since it
  frees the slice's one FULL_INVAL slot.
* A woken flush operation that waits at P0 for the write passes of its set
  stops read-modify-writes on the other port until it issues (see Flush).
* The freed entry, way or FULL_INVAL slot is held for the woken waiter until
  its replay passes P2, so a newcomer cannot take it.
* If the woken waiter passes P2 without taking the held entry or way (it
  now hits, or parks on a line lock), the hold passes to the next waiter of
  that resource class and wakes it. Without this the entry stays held and
  the next waiter sleeps. A way hold passes one cycle later than the
  others (see Waiting for a way).

Data array
==========

The data array has four banks, and bank ``k`` holds beat ``k`` of every line,
addressed by set and way. Every operation walks the banks in beat order, one
bank a cycle, so two operations issued in different cycles never meet in a
bank and one line operation can start every cycle.

Writes, atomics and scrubs are read-modify-write. The read wave runs D0 to
D3. Each bank has a lane behind it: the decoded beat is registered, the next
cycle picks the bytes of a WR or runs the atomic ALU on the word, and the
merge stage (``fel_data_merge``) lays them over the old beat. The write wave
starts at D0 + ``RMW_WAVE_GAP`` (4), so bank ``k`` is written at
D0 + 4 + ``k``. An operation that entered P0 in cycle ``t`` therefore
writes the banks in the read wave of whatever enters P0 in cycle ``t + 4``,
and the ingress keeps that slot free of data-array operations (cleanups,
which never reach the banks, may still take it). The data unit publishes the
ways with a write pass in flight, and victim choice treats them as locked,
so a same-set miss cannot copy a line to the write-back buffer before a
merge into it has landed.

The merge keeps poison. A word that decodes as uncorrectable stays poisoned
unless all eight of its bytes are written, and CAS, AMO and SC on it write
nothing and answer poisoned. The macros have no write mask, so every
read-modify-write writes the whole row back: a corrected word gets fresh
check bits and a poisoned word gets the poison pattern again. An atomic on
a poisoned word enables no byte of it, so that word goes back with the
poison pattern too.

A fill writes bank ``k`` in D\ ``k`` like any other operation, but the
beat comes from a register, not straight from the miss tracker's line
store, whose read is a 24-entry by 4-beat mux of 128-bit beats. The data
unit reads each beat a cycle ahead: beat 0 while the fill is in P2, which
the pipeline announces because a fill in P2 always sends its data command
from P3 in the next cycle, and beat ``k`` + 1 in D\ ``k``. The SECDED
encoder and the bank's write port then start from that register. A second
register holds the beat for the response port in D\ ``k`` + 1. Fills enter
at least four cycles apart, so the one read port of the line store serves
the four beats of one fill at a time.

The data command carries the line address as well as the set and way, so
the data unit can name the word of an ECC event by its byte address,
``{line, beat, word, 3'b000}``. Bank ``k`` decodes in D\ ``k``\ +1, which
is already a RAM read plus a SECDED decode, so we register the per-word
corrected and uncorrectable flags and the syndromes first. In the next
cycle we count the flags of all four banks (up to eight words of each
kind), pick the lowest bank and word of each kind for the log, and register
that too. The registers then register the counts once more before they add
them. A scrub operation's own read is left out of the flags, because the
read that queued it has already reported the error.

Write-wave slot
---------------

Only the data command sent from P3 says whether an operation writes a
second wave. The commands that do are ``DOP_RMW`` and ``DOP_SCRUB``, and P3
sends them for:

* a WR, a live SC, a CAS or an AMO that hits and goes ahead, whether it
  answers at once or opens an UPDATE or invalidation (a CAS whose compare
  fails and an atomic on a poisoned word still write the row back),
* a partial DMA write that hits, whose bytes come from the write buffer,
* a scrub of a present line with no open transaction and no fetch.

Every other pass sends no second wave: a RD, a LL, a failed SC, a fill, a
whole-line DMA write (a fill from the write buffer), a victim read, a flush
eviction, and any pass that misses, parks or is answered with an error. At
P0 the ingress cannot tell these apart from a write that will hit, so the
slot is kept free by two flags that must both be set in cycle ``t + 4``:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Flag
     - Unit
     - Set in cycle ``t + 4`` when
   * - ``issued_rmw_r[RMW_WAVE_GAP-1]``
     - ingress history
     - The operation issued at P0 in cycle ``t`` may write: a WR, an SC,
       CAS or AMO without an error, a partial DMA write or a scrub.
   * - ``o_wave_due`` (``wave_due_r``)
     - data unit
     - The data command in D0 in cycle ``t + 3`` is ``DOP_RMW`` or
       ``DOP_SCRUB``.

The operation in D0 in cycle ``t + 3`` is the one that entered P0 in cycle
``t``, so the two flags describe the same pass in the same cycle. The data
unit registers its flag from the valid command in D0, which comes from the
P3 register, so the ingress reads a flip-flop on its grant path and gains no
path through the pipeline. Like the history, the flag is cleared by reset.
It uses the same test as the write enables of the banks, so a write wave
cannot run without it. For example, a WR that misses in cycle ``t`` leaves
``issued_rmw_r`` set but sends at most a victim read from P3, so cycle
``t + 4`` is open to any operation that the same-line hold and the set
window below allow.

The ingress asserts that the data unit's flag is never set without the
history's, so the rule can only free slots that the history reserved. The
data unit asserts that no command enters D0 in the slot of a write wave and
that each bank sees at most one read, fill write or write wave per cycle.

The slot also keeps the write buffer's banks apart. A merged DMA write reads
write-buffer bank ``k`` in D0 + 2 + ``k``, the same cycle in which a
whole-line DMA write that entered P0 four cycles later reads it. The merged
read runs only for a ``DOP_RMW``, so a partial write that misses or parks
reads nothing and frees the slot safely.

Everything else that counts a write pass still counts every operation that
may write, from the history, because it is decided before the pass reaches
P3. These rules stay as they were:

* the same-line hold of ``RMW_WAVE_GAP`` + 1 cycles after issue,
* the set window of by-way operations (flush operations and way waiters),
  ``RMW_WAVE_GAP`` + ``BEATS`` + 1 cycles,
* the two-cycle spacing between partial DMA writes and other
  read-modify-writes,
* the DMA pass rule's look at the next two slots, and the fence that a way
  operation waiting out its set's write passes puts on the other port.

A write that misses therefore still holds operations to its line and set
for a few cycles. That costs a write miss stream nothing, because later
operations to the line park behind the miss anyway.

Scrub
-----

A read-modify-write rewrites every word of its line, so a WR or an atomic
that corrects a word has written it back by the time its write wave lands.
A plain read does not, so it queues a scrub. Each read ORs the corrected
flags of its banks into a bit that travels with it down the stages, and
after bank 3 the data unit sends the line to the ingress. Only one
operation finishes its read wave per cycle, so there is at most one request
a cycle. Victim reads queue nothing, because their line is leaving.

The ingress keeps the requests in a four-entry queue (``fel_ingress_scrub``).
A line already queued is merged, even when the queue is full. A new line
that finds it full is dropped and counted in ECC_SCRUB_DROP_COUNT, and the
next read of the word corrects it again. The head of the queue is offered
beside the flush walker on the maintenance path, and when both wait they
take turns. Like a flush operation, a scrub takes a wait-buffer slot and
goes ahead of new requests only after 32 cycles of waiting. Unlike a flush
operation, it carries its real line, so the wait buffer chains it behind
older requests to that line and a new request to the line follows it.

At P0 the ingress treats a scrub as a read-modify-write: it reserves the
write slot four cycles later, which stays free when P3 sends ``DOP_SCRUB``
(see Write-wave slot), and holds other operations to the line until the
write wave has landed. P2 decides from the lookup:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Line
     - Scrub
   * - Present, no open transaction, not being fetched
     - ``DOP_SCRUB`` of the way, a read-modify-write that writes no bytes.
       The tag is written back unchanged with the way lock set, like a
       WR, so a flush or a same-set miss right behind it treats the way as
       taken until the write pass is visible.
   * - Present but locked by a transaction or a fetch
     - Parks in the line class keyed by its line, and replays when the lock
       is released.
   * - Not present
     - Leaves without effect.

The scrub never touches the directory, so it finds no parity error, and it
takes no response slot and opens no transaction. Because its read reports
nothing and queues nothing, a stuck bit costs one scrub per plain read of
the line and never a loop of scrubs.

In an idle slice the line reaches the queue in D0 + 6 of the read, the scrub
can enter P0 one cycle later, and its write wave ends seven cycles after
its own D0. The specification allows 32 cycles from the last response flit.

A DMA read that corrects a word queues its line the same way, and its
reference point is the last R beat of its burst. Take a DMA_RD in P0 in
cycle 0 in an idle slice. The line reaches the queue in cycle 9, the scrub
enters P0 in cycle 10 and writes bank 3 in cycle 20. The read buffer line is
complete only after bank 3, whatever the burst's length, so the first R beat
leaves in cycle 10 at the earliest. The line is therefore rewritten at most
10 cycles after the last R beat, and later R beats (a longer burst, a low
``i_dma_rready``, older reads of the ARID) only shorten that.

Misses and write-backs
======================

A miss needs a miss tracker entry, a victim way that is not locked, a
write-back entry if the victim is dirty, and a coherence entry if the victim
has sharers. With all of them, one pass reserves the way, invalidates the
victim tag, sends dirty victim data to the write-back buffer, opens the
victim's invalidation and issues the AXI read. If the victim's directory
entry fails parity, the pass opens a FULL_INVAL of the victim line in place
of the invalidation, and the fill waits for it the same way.

When the line is in and the victim's invalidation is done, the fill pass
writes tag, directory and data, registers every reader target at once and
copies their answers into the response formatter, whose space it reserved
like a hit. A write, LL, SC or atomic that missed replays as a hit after the
fill.

The miss tracker hands an entry back in steps. While the fill is in P1 (one
cycle after the ingress took the fill request into P0) the tracker reports
the line to the wait buffer, and from the next cycle the entry shows as free.
The line lock and the way lock stay until the fill pass is in P3. The earliest operation
that can take the entry is the one right behind the fill, which allocates
in its own P3, after the fill's P3. The old line is therefore gone before
the new one arrives. The data array reads the fill's beats from the line
store from the fill's P2 to D2 (see Data array), so it reads the last beat
at least a cycle before a copy from the write-back buffer for the new
allocation can write it. A waiter woken by the report replays into P0
in the fill's P2 at the earliest and reaches P1 with the fill in P3, where
the tag bypass shows the new line and the fill-done correction drops the
entry's line match.

A replay that holds a freed miss tracker entry goes into P0 ahead of
cleanups, as long as the cleanup queue has room, because the entry earns
nothing until its AR is out. It never holds the cleanup port low.

A line buffer of the write-back buffer frees when its last W beat is
accepted, and the line address stays in the pending-write list (AWID is its
index) until the B response. A miss to a line in the list waits for its B
before it reads, so memory never sees a read overtake a write of the same
line. A miss to a line still in a line buffer takes the data from there
once the buffered line is complete. Two line buffers can hold one line when
the line was evicted, brought back (by a miss served from the buffer or by
a whole-line DMA write) and evicted again. The newer buffer then serves a
miss, because only it holds the latest data, and its AW waits for the B of
the older one.

Miss throughput
---------------

With 80 cycles to DRAM, one line every four cycles needs 20 lines in
flight, and 24 entries leave 16 cycles per miss for everything but the
memory. At that rate the AXI R and W channels, the fill port (one fill per
bank wave) and the direct-response port are all busy in every cycle, so a
lost cycle anywhere is a lost line. We measure the lifetime of an entry in
test_miss_throughput (``make test``) with the memory model returning each
burst whole 80 cycles after its AR, every victim dirty, over the middle
1,024 of 2,048 misses:

.. list-table:: Miss entry lifetime, 80-cycle memory (test_miss_throughput)
   :header-rows: 1
   :widths: 50 25 25

   * - Segment
     - Whole bursts
     - Interleaved beats
   * - Allocation to AR handshake
     - 0.00
     - 0.00
   * - AR to first R beat
     - 86.05
     - 81.52
   * - First to last R beat
     - 3.00
     - 4.74
   * - Last R beat to entry free
     - 3.00
     - 6.30
   * - Free to next allocation
     - 3.95
     - 3.98
   * - Lines per cycle, steady middle half
     - 0.250
     - 0.249

Allocation and free are read from the tracker's free mask, which is set
from the cycle after allocation until the fill is in P1. The AR leaves in
the cycle after the allocating P3, which the mask shows as zero cycles.
The memory model accepts an AR and drives its first beat 81 cycles later,
so about five cycles of the first segment are reads queued behind other
bursts on R. That queue is the slack of the loop. Before the entry was
handed back at P1 and the pending-write list was enlarged, the slice's own
share was 5 cycles from the last beat to the free and 6.5 from the free to
the next allocation, and the measured rate was 0.245.

The pending-write list has 28 entries. With every victim dirty, each miss
also takes a pending-write entry, which lives from the miss pass through the
W burst and the 80 cycles of memory latency to the B response, about 94
cycles, and then a few cycles until a waiting miss replays and takes it.
With 24 entries that held the rate at 0.245 lines per cycle, and every
waiting miss was parked for a pending-write entry. The eight line buffers
are not a limit because they free at the last W beat.

Write misses take more P0 cycles than read misses. A WR that misses passes
P0 once to open its miss and park on its line, the fill passes once, and the
write replays once as a hit, whose write wave keeps one more slot free. That
is four cycles a line against two for a read miss, so a stream of write
misses at 0.25 lines per cycle keeps P0 busy in every cycle. It fits only
because the pass that misses keeps no slot for a write wave (see Write-wave
slot), and only while no write parks for a tracker entry, which would cost a
fifth pass.

A missing write keeps its wait slot from its first pass until its replay
leaves at P2. That takes 3 cycles from P0 to the allocating P3, 87 of entry
life with no reads queued on R (81 to the first beat, 3 to the last and 3
to the free), and 5 from the fill's report to the replay's P2, because the
line lock holds until the fill leaves P3. At 0.25 lines per cycle these 95
cycles keep about 24 writes in the buffer. The 24 misses in flight need 24
places, and one more covers the write whose entry has just been freed and
whose replay has not left yet. The wait buffer therefore has 25 places. The
next write can enter only when the replayed write leaves, and by then the
entry is free, so it allocates at its first pass and never parks for the
tracker. With 24 places every line waits a few cycles for a place and the
rate stays below 0.25.

25 places leave no margin. test_write_miss_throughput measures 24 misses in
flight and 0.250 lines per cycle, like the read misses of
test_miss_throughput, with three P0 passes and one kept slot per line and
24.1 places in use on average. A scrub, a flush operation or a parked read
that holds a place during such a stream costs rate, and more places do not
raise the rate above 0.25, because P0 is then the limit.

Coherence table, engine and sink
================================

Each open transaction holds one coherence table entry: the line, the type
(``TX_UPDATE``, ``TX_INVAL``, ``TX_BCAST_INVAL``, ``TX_FULL_INVAL``), the
expected count, the pointer snapshot, the UPDATE payload and either the held
response or the miss tracker entry to notify. There is at most one entry per
line and one FULL_INVAL at a time.

The request engine sends one flit a cycle and depends on nothing but the
table and ``i_creq_ready``. The sink takes an ack every cycle outside reset.
It takes a cleanup whenever its small queue towards the ingress has room, and
the ingress drains that queue ahead of requests, so the cleanup port is low
only during a burst of plain cleanups and never because of other traffic. An ack
decrements its entry by index. A flagged cleanup decrements its FULL_INVAL
by index. A plain cleanup is matched by line. An open INVAL or BCAST_INVAL
counts it at once, an open FULL_INVAL drops it, and otherwise it goes into
the pipeline as a directory update. A cleanup that reaches P2 checks the
table again, so a transaction allocated after the sink's first look still
counts it, and counts it once.

A plain cleanup that the sink queued before a FULL_INVAL of its line opened
is the one case where the table could lose track of a cleanup. Its sender
is Invalid and answers the FULL_INVAL at once, and the sink counts that
flagged cleanup by index in the cycle after it arrives, while the plain one
may still wait in the sink queue or in the ingress cleanup queue (for
example behind the hold that keeps a cleanup five cycles clear of a write
wave to its line). With two or three L1s present the FULL_INVAL can reach
zero first. If it retired then, the plain cleanup would find an empty entry
and no transaction in P2 and count as a protocol error. So we keep a closed
FULL_INVAL from retiring while either queue holds a cleanup of its line.
The table registers the line of the open FULL_INVAL, the sink and the
ingress compare it with each occupied queue entry (four each) and register
the result, and the table leaves the FULL_INVAL out of the retirement
candidates while either flag is set. The sink drops every new plain cleanup
of the line while the entry is valid, so the queues only drain, and the
cleanup queues drain ahead of requests and never wait on a direct request,
so the wait adds no dependency. The flags lag the queues by one cycle. That
is enough because a cleanup in either queue in cycle ``t`` was already
queued in ``t - 1`` unless it then sat in the sink's port register, and in
that case its sender's answer came in behind it and cannot have closed the
entry by ``t``. A cleanup granted from the ingress queue looks the table up
in P1 in the next cycle, finds the entry, and P2 drops it. The compares run
beside the queue logic and stay off the sink's ready path.

When a count reaches zero the entry closes and its held response goes to
the formatter. The path is ack register (the count reaches zero), retirement
(the response is loaded into the formatter's output register) and the port,
so a write that completes alone is answered 3 cycles after the handshake of
its last ack. A plain cleanup that an open invalidation counts takes the
same path from the sink's port register. A cleanup that went through the
pipeline completes its entry at its own P2, and the cycles are counted from
there. It reaches P2 five cycles after its handshake at the earliest: port
register, sink queue, ingress cleanup queue (P0), P1 and P2.

Entries retire one a cycle and the port sends one completion a cycle. An
entry that has to wait for a retirement slot loses one cycle of its four,
so every write is answered within four cycles as long as at most ``n + 1``
entries become ready to retire in any ``n`` consecutive cycles. An entry
becomes ready when it closes, or later if it is an atomic still waiting for
its value or a FULL_INVAL waiting for queued cleanups. Entries that hold no
response (a DMA write's B, an eviction's invalidation) count too, because
they take a retirement slot. The table retires the ready entry that closed
first, and among entries that closed in one cycle the one with the lower
index, because every answer is due the same time after its entry closed.
An age matrix keeps that order. When entry ``j`` closes, its row is written
whole: bit ``i`` is set if entry ``i`` is already closed or closes in the
same cycle with a lower index, and cleared otherwise. Bit ``j`` of every
row whose entry does not close in that cycle is cleared. A ready entry is
picked when no other ready entry has its bit set in the entry's row.

The acks and cleanups of the ports can close two entries a cycle and the
pipeline a third, so bursts beyond that rule are possible, and the
four-cycle figure is then missed. For example, four writes whose last
answers are taken two in one cycle and two in the next are answered after
3, 4, 4 and 5 cycles. The worst case is all 16 entries closing from the
ports two a cycle, where the last of them is answered 11 cycles after the
handshake of its last answer.

Invalidations are answered by plain cleanups and not by indexed acks. A late
INVAL that reaches an L1 holding a newer copy of the line then acts as an
ordinary drop and retires the newer registration, instead of acking a table
index that may by then belong to another transaction.

Flush
=====

A START from the registers makes the walker offer one flush operation per
way on the ingress maintenance port, set 0 way 0 first, way by way and then
set by set, at up to one a cycle. The pipeline and the write-back buffer
read RANGE and the range registers directly while the flush runs, so the
register block ignores writes to FLUSH_CTRL and the four range registers
from the START write until FLUSH_BUSY clears. Each operation takes a
wait-buffer slot like a new request. The walker knows the set and the way but not the tag, so
an operation names its set and way (``by_way`` set, the way in
``maint_way``, the set in the line field, whose tag is zero). The wait
buffer chains operations by the key {``by_way``, line, way}, so a flush
operation is ordered only behind an older operation of the same set and way
and never meets a request, whatever the request's tag. A scrub operation
carries its real line with ``by_way`` clear and is chained by line like a
request.

The same-line hold at P0 cannot compare a flush operation by line, so the
ingress holds it until every read-modify-write of its set issued before it
has left the data unit. That is nine cycles after the write's own P0
(``RMW_WAVE_GAP`` + ``BEATS`` + 1), because the last bank is written in
P3 + 7 and the flush operation reads its way lock in P1. Its P1 read of the
way then sees the written data and no write pass, and an eviction never
copies a line whose write wave has not landed.

A hold by set alone would let a stream of writes to one set (for example
AMOs from several L1s to one line, one every six cycles) keep the window
open for ever, with the flush operation parking in the way class on every
pass. So while a flush operation waits out this window, the other ingress
port issues no read-modify-write. This applies to the replay candidate when
it is a flush operation, and to a new flush operation once it has waited
the 32 cycles of maintenance patience. A woken flush operation is always
the replay candidate, because the wait buffer picks woken flush operations,
oldest first, ahead of every woken request. Otherwise an older woken write
of the set would be picked first each time it was woken again, and its
replay would open the window anew. No write of the set can then enter
behind the flush operation, and it issues at most nine cycles after the
stop began (for a new operation, after its patience ran out), plus the
wait for one urgent DMA offer. The replay pick reads its own copy of the
age matrix, in which flush operations count as older than every request.
The copy is worked out from registers, so nothing is added behind the ready
flags. Nothing else reads it. A freed table entry still wakes its oldest
waiter and a hold still passes to the oldest other waiter, so a request
that parked for a write-back entry before the walk reached its set is not
passed there by the flush operations that park for entries after it.

A woken request does give way to every flush operation woken before it
issues. Each of them takes the replay port for at most ten cycles (nine of
window and its own issue), and each flush operation is woken a few times at
most, so a request woken during a whole flush can wait about ten cycles for
every flush operation woken meanwhile. The walk is finite, so this wait is
too. The stop
covers writes to every set, which keeps the rule a single gate on each port
and costs at most nine cycles of write issue each time a flush operation
waits on the window. A flush operation is woken only by events of its own
way or line or by a freed table entry (see below), so that happens a few
times per operation at most. The stop covers partial DMA_WRs too, new or
replayed, since they are read-modify-writes, and a new DMA offer is stopped
while a flush operation waits on the new-operation position as well. Full
DMA_WRs and DMA_RDs are not write passes and are not stopped.

In P1 a flush operation reads its own way instead of comparing tags. P1 also
registers whether the way is locked, whether the coherence table locks it
(the line there has an open transaction), and whether the line found there
lies between FLUSH_BASE and FLUSH_LIMIT (every line does for a whole-slice
flush). P2 adds the lock and the transaction the operation directly ahead
may have just opened, and decides.

.. list-table:: Flush operation in P2
   :header-rows: 1
   :widths: 40 60

   * - Way
     - Outcome
   * - Invalid and unlocked, or holding a line out of range
     - Leaves.
   * - Holding a line in range with an open coherence transaction
     - Parks in the line class, keyed by the line read from the tag, and
       replays when that transaction completes.
   * - Otherwise locked and not holding a line out of range
     - Parks in the way class and replays when a fill is written into its
       way.
   * - Valid, in range and unlocked
     - Evicted like a miss victim. The tag is invalidated, the directory
       written empty, an INVAL or BCAST_INVAL with the flush mark is opened
       when the count is not zero (a FULL_INVAL with the flush mark when the
       entry fails parity), and a dirty line goes to the write-back buffer.
       Without a free coherence or write-back entry, or the FULL_INVAL slot,
       it parks in that class instead.

A flush operation that waits for the transaction of the line in its way is
keyed by that line, so the completion wakes it like any waiter of the line,
including a FULL_INVAL opened for it. A locked invalid way is waited for
because a miss may be about to fill it with a line in range. We judge the
range in P1 on the tag just read, which keeps the 34-bit compares out of P2.
Two writes can change the tag between P1 and P2. A fill's way is still
locked by its miss when the flush operation reads it, so the operation
waits. A miss directly ahead that takes the way as its victim invalidates
the tag, and P2 sees an invalid way with the lock the miss has just taken,
so the operation waits for that miss's fill too. Either way the line that
arrives is judged on its own tag when the operation replays, and it is
evicted if it is in range.

Misses to the set must not be able to keep a flush operation waiting for
ever. When the fill of a reserved way releases it, another miss of the set
could choose the same way as its victim before the flush operation replays,
and then again after that miss's fill, for as long as misses to the set keep
coming. So a flush operation keeps its way out of victim choice while it is
in the slice. The wait buffer reports the set and way of every slot that
holds a flush operation, from the cycle after the operation first enters P0
until the cycle after its slot is freed by the pass that ends it. In P1 the
ways of the looked-up set that these slots name are added to the locked ways
that victim choice steers around, for both the first and the second choice.
The lock
checks of requests and the flush operation's own read of its way do not see
these ways.

A miss that entered P0 before the flush operation can still reserve the way,
because its P1 came before the slot was reported. P2 of the flush operation
then sees it as the operation directly ahead and parks. At most one miss can
do this, since a reserved way stays locked until its fill. Every other miss
that wants the way comes later and passes over it, so the flush operation
waits for one fill at most.

A kept way is free but unusable for a miss, which breaks an assumption of
the way tokens, so flush operations take no way token and are woken
differently. A flush operation that parks in the way class always waits for
a fill into its own way. The write passes of its set have landed before its
P1, a transaction on a valid line sends it to the line class, and so a way
that is locked while its tag is invalid has been reserved by a miss. The
pipeline therefore reports every fill pass with its set and way in P3, and
a fill into the way of a flush operation that waits in the way class wakes
that operation, without a token. The invalidation of the victim that the
miss took from the way does not lock the way past the fill, because the
miss tracker offers a fill only after the coherence table has reported
that invalidation retired (see Misses and write-backs). After the fill the
way is locked at most by a transaction on the new line, which sends the
operation to the line class keyed by that line. Way releases of the set wake requests
only, the oldest with the token as before (a scrub counts as a request
here), except that a kept way is held for nobody (see below). Like every
waiter, a flush
operation that parks is checked against the events since its P0, fills
included, so a fill directly ahead of it or during its pass wakes it at
once. A flush operation ignores request holds, which only keep misses off
a freed way.

A request cannot use a kept way, so a kept way is held for nobody. A
release of it by the coherence table, the miss tracker or a write pass
gives no token and wakes no waiter, like the release of a way that already
has an owner, and counts only in the park checks. A request may still hold
the way when the keep begins, or have claimed it just before. Its replay
then parks in the way class and gives the hold up, the hand-off finds the
way kept and gives it to nobody, and the kept-hold rule does not apply
(see Waiting for a way). Otherwise the holder, often the only waiter of
the set that can use the way, would get the way back through the hand-off
register after each pass and replay every ten cycles as a read-modify-write
of the set, which stops new writes each time and gains nothing while the
flush operation waits for its fill.

The free of the flush operation's slot is the release that hands the way
on. In the cycle after it, the ingress treats the free as a way release in
its set, which wakes the oldest request waiting for the way there and holds
the way for it. The keep report still stands in that cycle, so a miss whose
P1 falls in it passes over the way. The release falls inside that miss's
own park check, which covers every cycle from its P0 to the cycle its park
is recorded, so the miss is woken as it parks and claims the way. For
example, with the slot freed in cycle f, a miss with P0 in f and P1 in
f + 1 finds no way, and its park is recorded in f + 3 with the release of
f + 1 in its check.

The release that ends a keep is never judged kept by that same keep. The
kept flag comes from the slots in use, and the operation's slot is free
from the cycle after its last outcome, so only another flush operation of
the same set and way, chained behind the first, can still keep the way.
That operation's own end releases it in turn.

A flush operation that parks in the line class is keyed by the line in its
way. From then until it leaves, the wait buffer chains new requests to that
line behind it, as it would behind a request to the line. Otherwise a write
that arrives just as the transaction completes could take a pass before the
flush operation's replay and open the next transaction, and a stream of
writes from several L1s could repeat that for ever. A completion wakes every
head waiter keyed by the line, the flush operation included, and the flush
operation replays first. Requests to the line that entered the slice before
the operation parked on it are not chained behind it, though, and one of
them can be in flight or woken during the operation's pass. So each such
request can open one transaction ahead of the operation, and the operation
waits for the transaction it found and at most one more per such request.
That is at most one fewer than the wait buffer's slots. No miss can evict the
line from the kept way, so the requests behind the flush operation wait at
most for its eviction and then miss. The chain uses the line read from the
tag and never the operation's own set key, so a request still never waits
behind a flush operation because its tag equals the way.

For example, miss A to line X reserves way 3 of set 5. The walk's operation
for set 5 way 3 enters P0 and parks in the way class. Misses B and C to set
5 then choose among the other ways, and park in the way class if those are
all locked. When X has been filled into way 3, the fill wakes the flush
operation, which replays, finds X valid and unlocked, and evicts it. The
fill's release of way 3 gives B nothing, because way 3 is still kept, and B
sleeps on. The flush operation's slot is freed two cycles after its pass,
and the release in the next cycle wakes B with the token, so B may now take
way 3 (once the invalidation of X has completed, if X had copies).

The walker counts the operations it has handed over and not yet seen leave
P2. FLUSH_BUSY clears and FLUSH_DONE is raised one cycle after all of these
hold:

* the last operation has been taken by the ingress,
* no flush operation is in the pipeline or the wait buffer,
* no coherence entry with the flush mark is open,
* no pending-write entry carries the flush-wait bit.

The invalidation and the write-back of an eviction are issued in P3, one
cycle after the P2 pass that ends the operation, so the walker counts that
pass a cycle late and sees both before its count reaches zero.

Each pending-write entry has a flush-wait bit, which says that the flush
must see the B of that write before it is done. The bit is set in two ways:

* In the cycle after START, in every entry then in use, whatever its line.
  This covers a dirty victim that a miss evicted just before the walk, whose
  B may come after those of the flush.
* At allocation, for a line in range, while the walker tracks. The walker
  tracks from START until the last operation has been taken and its count
  is zero, which is the first two conditions above.

The bit clears when the entry frees at its B, whatever the response, so a
write-back that receives an error response ends the wait too. Its line is not
written again, and memory keeps older data for it at FLUSH_DONE, which
software learns from IRQ_STATUS.AXI_BERR.

Waiting for the whole write-back buffer and pending-write list to be empty
would not do. Under a steady stream of misses with dirty victims (one line
every four cycles, 80 cycles to memory) an entry lives about 94 cycles, so
about 24 are in use at any time, and misses parked for a free entry keep
the list close to its 28. A flush of a range would then not finish while
L1s kept missing outside it. A DMA write-miss stream with dirty victims at
0.2 lines per cycle keeps about 19 entries in use and would do the same.

The START mark and a B can meet on one entry. The mark is applied first and
the B's clear after it, so an entry that frees in the mark cycle ends up
clear, and the mark only touches entries that are valid in the write-back
buffer. An entry that the P2 decision keeps free for a woken waiter is not
valid there and gets no bit. An allocation writes the bit, set or clear,
and the done condition looks only at the bits of valid entries. An
assertion checks that no free entry holds the bit, because one left set
would keep FLUSH_BUSY high for ever in an idle slice.

A dirty line in range reaches the write-back buffer during the flush in one
of three ways. The walk evicts it, or a miss evicts it before the walk has
passed its way, and both happen while the walker tracks, so the entry gets
the bit. Or a miss evicts it after the walk has passed its way. That line
was fetched again after the walk passed, because the walk would otherwise
have evicted it, and the flush need not wait for it. The pipeline cannot
tell this case from the second one, so while the walker tracks it marks
these entries too, and the flush waits for the write-backs in range begun
near the end of the walk. A miss here is any miss pass, a DMA operation's
included, and a whole-line DMA write that installs its line after the walk
has passed its way brings the line back just as a fetch does.

A request or DMA operation that waits in the slice while the walk passes
its line (for example parked for a miss tracker entry behind misses to
other lines) can fetch the line again after the walk, even when nothing was
sent to the range after START. That is why the interface document asks,
for power-down, that every L1 has its answers and every DMA burst to the
range its last R beat or B before START.

A line written again after its write-back was issued takes a second entry,
which waits for the B of the first before its AW. When the second entry
has the bit, so does the first. If the second was marked at START, the
first was in use then and was marked with it. If the second was marked at
allocation, its line is in range, and the first, which is older, was
either in use at START or allocated while the walker tracked, with the same
line. So the flush never waits for a write that is itself waiting for a B
the flush does not wait for, which an assertion checks. The converse need not hold. A first entry
marked at START for a line out of range can be followed by a second entry
of that line without the bit, which the flush does not need.

The write engine picks the next AW round-robin by pending-write index
among the entries whose line buffer holds the whole line, whose AW has not
gone, and which wait for no earlier write of their line. W bursts follow in
AW order. An entry that waits for an earlier B is no candidate, so it holds
no one back, and a candidate gets its AW after at most 27 others. A marked
write therefore never waits behind unmarked ones beyond that. The order is
not the allocation order.

Line buffers carry no bit. A line buffer and its pending-write entry are
allocated in the same P3, and the line buffer frees at its last W beat,
which comes before the B that frees the entry. A miss tracker pin can keep
a line buffer past the B, but only to copy the line back into the cache,
and memory already holds it by then.

The write-back buffer compares the line of a new entry with FLUSH_BASE and
FLUSH_LIMIT as the allocation arrives from P3 (every line is in range for a
whole-slice flush). The path runs from the P3 register through the two
34-bit compares and the decode of the entry index to the bit, with nothing
in front of it. The P1 compare of a flush operation cannot be reused for a
miss, because the victim is picked in P1 behind the lock masks and again in
P2, where the second choice replaces the first when the operation ahead
took it, and a compare behind either pick
would lengthen the longest paths of the pipeline. A flush operation's own
eviction always compares in range, as its P1 compare said.

After the walker stops tracking, no entry gets the bit, so the flush waits
for at most the 28 entries then marked, and misses that go on cannot keep
it busy. Writes of different lines drain in parallel, but the writes of one
line drain in series. A chain of them forms when a line in range is
evicted dirty, written again from the line buffer, and evicted again while
the first write waits for its B. Every write of the chain except the
outstanding one holds a line buffer, so a chain is at most nine writes
long, and the drain can then take nine write lifetimes (about 850 cycles
with 80-cycle memory) instead of one. We state the drain in the interface
document in B responses for this reason.

For example, a range flush runs while eight L1s miss outside the range at
the full rate. About 24 entries get the bit at START and clear within a
write lifetime or so. During the walk the entries of victims out of range
get no bit, and those of dirty victims in range do. When the last
operation has left, the flush waits only for the write-backs in range begun
in the last write lifetime or so, while the list stays full of unmarked
entries. test_flush_under_miss_stream runs this case.

With no direct traffic the walk issues one operation a cycle, so a whole
slice takes 4,096 cycles plus the drain of the last write-backs and
invalidations. Direct requests go ahead of the walk, and a maintenance
operation that has waited 32 cycles goes ahead of them. A line fetched
again after the walk has passed its way stays valid.

Atomics
=======

Atomics run inside the normal pipeline, one per cycle like any request. An
LL is a read of one word, and an SC with a live reservation, a CAS or an AMO
is a write whose new word comes from the atomic ALU. P2 decides everything
that does not depend on the data: the reservation check, the directory
action and the transaction. The data array then supplies the old word, the
new word and the answer, which reach the response slot or the coherence
table entry a few cycles after P3.

.. list-table:: An atomic issued at P0 in cycle ``t``, word in beat ``k``
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Step
   * - ``t+1`` (P1)
     - Reservation lookup for (L1, line), corrected for the update of the
       operation in P3.
   * - ``t+2`` (P2)
     - Correction for the operation directly ahead, then the decision. An
       SC without a live reservation is answered here and clears its own
       entry. An AMO clears the line's reservations, an LL sets its own
       entry, both applied at P3.
   * - ``t+3`` (P3, D0)
     - Data command, response slot or coherence table entry opened with its
       value pending.
   * - ``t+4+k``
     - Bank ``k`` decoded, registered in lane ``k``.
   * - ``t+5+k``
     - ALU stage in lane ``k``.
   * - ``t+6+k``
     - Merge stage. The result moves with its operation to D0 + 6.
   * - ``t+7+k``
     - Write of bank ``k``.
   * - ``t+9`` (D0 + 6)
     - Answer and UPDATE payload written into the response slot or the
       table entry. A written SC or CAS word clears the line's
       reservations at the end of this cycle.

All atomics hand over their result in D0 + 6, whatever their beat, so one
answer leaves the data array a cycle and the response formatter and the
coherence table need one write port each. A table entry with its value
pending sends no flit and does not retire, even if crossing cleanups take
its count to zero first. Its held answer then leaves within the usual four
cycles of the last answer, because the value always lands before the
UPDATE flits go out.

The ALU splits the 64-bit add into two 32-bit halves, with the upper half
computed for both carries, and compares the halves side by side, so its
longest path is one 32-bit carry chain and a few multiplexers. A 32-bit
operation works on its half moved to the low 32 bits and puts the result
back.

How the second atomic sees the first
------------------------------------

There is no bypass. The ingress holds every operation to a line at P0 while
an RMW to that line is less than ``RMW_WAVE_GAP`` + 1 cycles old, so the
second atomic's read wave comes after the first one's write wave. An SC or
CAS clears reservations from the data path at the end of ``t+9``, so the
ingress holds requests to its line for eight cycles (``BEATS`` + 4) and the
next lookup, in P1 at ``t+10`` at the earliest, sees the clear. When the
line has copies, the second atomic also waits on the line lock until the
first one's transaction completes. With no copies registered, the hold
lets AMOs to one word from many L1s issue six cycles apart, and SCs and
CASes nine cycles apart. Atomics to different lines keep the pipeline rate,
less the write-wave slot each RMW reserves.

Reservation table
-----------------

The table is 32 entries of flops: L1, line, the cycle the entry was set, a
valid bit and an expired bit. Lookup compares all entries in parallel. A
15-bit cycle counter runs freely, and an entry expires in the cycle its age
passes ``RSV_TIMEOUT`` (16384), found by one equality compare per entry
against the counter less the timeout. An LL takes its own L1's entry, else
the lowest free entry, else the oldest expired entry. A 32 by 32 age matrix
(row ``i`` marks the entries set before entry ``i``) gives the oldest one
without a search. An LL to the line its entry already holds changes nothing,
so a holder that keeps re-arming still expires and a newcomer waits at most
16384 cycles. Clears act on the state before the set of the same cycle, so a
set never loses its new entry to a clear.

A failed SC clears only its own reservation, because clearing the line's
reservations would let two failing SCs kill each other. An SC that holds
its reservation clears its own entry at P3 whatever happens, and the rest of
the line only once its word is known not to be poisoned.

DMA port
========

The AXI4 DMA slave is built as two units, ``fel_dma_rd`` and ``fel_dma_wr``,
which sit side by side in the top. Each turns an accepted burst into one
pipeline operation on its line, DMA_RD or DMA_WR, and owns the buffers the AXI
side needs. An operation is offered to the ingress only once its read buffer
line, or its write buffer line with the B entry that goes with it, is held,
so nothing in the pipeline ever waits on ``i_dma_rready`` or
``i_dma_bready``. What the port does at its pins is specified in the
interface document (Felling-L2 slice interface, DMA slave port).

Both units check a burst in its AR or AW handshake cycle and register the
result with the burst. The check needs the address, length, size and burst
type only (Felling-L2 slice interface, Refused bursts), and each unit has
its own instance of one small unit, ``fel_dma_check``, because an AR and an
AW can arrive in the same cycle. A refused burst takes a buffer
line like an accepted one, so it keeps its place in the per-ID order, but it
never reaches the ingress. Each unit reports a refusal to the registers in
the cycle after its handshake, with its address, ID, kind and direction. The
registers take the reports into flops first, so they count both in
DMA_ERR_COUNT and capture the first in the second cycle after the handshake.

Read side
---------

``fel_dma_rd`` takes an AR when one of its 32 read buffer lines is free and
records the burst in that line's slot. ARREADY comes from the registered slot
flags, so a line freed by the handshake of its last R beat takes a new AR from
the next cycle on. Slots that wait for the pipeline are
offered to the ingress oldest first, one offer register at a time, as a
DMA_RD of the burst's line that names the slot.

The read buffer has four banks of 32 rows of flip-flops, one bank per beat.
A row holds a beat and its two poison bits. The data unit writes bank ``k``
in the cycle the beat leaves data bank ``k``, which is D0 + 1 + ``k`` for a
hit and for a fill alike. Every line operation walks the data banks in beat
order, one bank a cycle, so two operations never write the same buffer bank
in one cycle. This is why the buffer is banked by beat. With one write port
for the whole buffer, two hits a cycle or two apart would clash. A bank
write takes a mask of rows rather than one row index, and a fill writes its
beat into the rows of every DMA read it serves at once. With flip-flops the
mask costs no more than the row decode it replaces, and it lets a miss
serve up to four DMA reads. Each slot keeps a bit per bank that is set when
the beat is written.

The R engine starts a burst when its slot is complete and is the oldest
unsent one of its ARID. Of the slots that may start, the oldest goes first.
An accepted slot is complete when all four bank bits are set. A refused
slot sets all four in its AR handshake, because no beat will ever be
written for it, and it must still leave in its turn. Without this, a
refused AR would never start, every later read of its ARID would wait
behind it, and the read buffer would run out of free lines. The engine steps through the burst's beat addresses by
the AXI rules with ``fel_dma_beat``, which takes the beat's offset, the
size, the burst type and the low four bits of the length (the WRAP window
is ``N*S``) and gives the beat's active lanes and the next beat's offset. It
reads the bank of each beat a cycle ahead into a two-entry
output queue, and so sends the beats of consecutive bursts back to back at
one a cycle while RREADY is high. RRESP is SLVERR when an active lane of the
beat lies in a poisoned word of its row. A refused burst reads no bank and
sends its error with RDATA zero on every beat. A slot frees at the handshake of its last beat. We do not
interleave bursts, because a burst never starts before its whole line is in.

Write side
----------

``fel_dma_wr`` takes an AW when one of its 8 write buffer lines is free,
records the burst in that line's slot and clears the slot's 64-bit byte
mask. W beats fill the slots in AW order, so WREADY is high only while a
slot has taken its AW and still expects beats. A W beat that comes before
its AW waits on the port, which AXI4 allows. The address step that the R
engine uses (``fel_dma_beat``) gives the line beat and the active lanes of
each W beat. The beat is written into the slot's row of bank ``a[5:4]`` with the wrapper's segment
mask set to the active lanes that have their strobe, and those lanes are set
in the slot's mask. A later beat to the same bytes simply writes over them.
The beats of a refused burst are taken and dropped. After the last beat, as
counted by AWLEN, the slot is complete, and it is marked full when all 64 mask bits are
set.

The write buffer has four banks of 8 rows of 16 byte segments behind
``fel_ram_1r1w``, one per beat, and the masks are flops. The data unit reads
a row and its 16 mask bits two cycles before it writes the data bank of the
same beat (see Data path below).

A complete slot is offered to the ingress when every older slot of its AWID
has completed, oldest first among such slots, as a DMA_WR of its line that
names the slot and says whether it is full. A refused slot completes at that
point without the ingress. So an AWID has at most one write between the
ingress and its completion, and its completions come in AW order. The wait
happens here, before the write holds a wait slot or any other pipeline
resource. The offer register is loaded only while it is empty, so offers
are at least two cycles apart, and the ingress's grant stays off the path
that chooses the next slot. That is ample beside the three-cycle spacing of
partial writes. A refused slot does not use the offer register and does not
wait for it to empty, so a write held at the ingress by its cap or by a
flush delays no refused B of another AWID.

A write completes in the P3 of the pass that performs it when the line has
no copies, in the P3 of its fill pass for a whole-line write that missed,
or when its coherence transaction retires. A refused slot completes when
the offer logic reaches it, at most one a cycle. The B queue is a FIFO of 8
slot indices in completion order. It takes up to three completions a cycle,
pushed in the order coherence retirement, P3 report, refused slot. The three
always belong to different AWIDs, because an AWID has at most one write
between the offer and its completion, so the order among them is free and we
simply fix one. The queue never overflows, since every slot has at most one
entry, and it keeps AWID order because each AWID completes in order. The
head drives the B channel with the slot's ID and response.

A slot frees at its B handshake, but not before the data unit has read it
for the last time. That read is bank 3 of a merged write in P3 + 5, while
the B can be taken in P3 + 1. The pipeline reports every performed DMA
write in P3, and the unit keeps the slot until the B handshake and until
five cycles after the report have passed, whichever is later. The slot's
free flag is registered, so AWREADY for it rises in P3 + 6 at the earliest,
the cycle after the last read. The unit registers a row's mask bits in the
read cycle, beside the wrapper's registered read of the row, so the new
AW's clearing of the mask never reaches a read. For example, a partial
write with P3 in cycle 10 and its B taken in cycle 11 has its bank 3 read
in cycle 15, and the next AW for the slot can be taken in cycle 16.

With one AWID a write enters P0 at best five cycles after the previous one
(its P3 report, the registered completion, the offer register, then P0), so
line writes that hit reach 0.2 lines per cycle against the specified 0.15.
With four AWIDs the W channel is the limit, and eight slots cover the
roughly 15 cycles a slot lives from its AW to its reuse.

Entering the pipeline
---------------------

The ingress takes the two DMA offers beside the direct request queue, as
sources of new operations. The rules below sit in their own unit,
``fel_dma_admit``, which hands the ingress one DMA candidate a cycle, tells
it whether the candidate may pass the direct head, and closes the request
port. When both offers are candidates they alternate
by grant, so after a DMA_RD has entered P0 a waiting DMA_WR goes next, and
the other way round. An offer that is not a candidate leaves the position to
the other. Parked DMA operations replay from the wait buffer in age order
together with direct waiters, and one that holds a freed miss tracker entry
goes ahead of cleanups like any such replay. Maintenance operations treat a
waiting DMA offer like a waiting request.

DMA operations must not stretch the hit latency of a direct read, which has
two cycles of slack. A read that reaches the head of the direct queue in
cycle ``h`` must enter P0 by ``h + 2`` for its first flit to leave within 8
cycles of its acceptance. Besides a DMA operation, a fill (which goes first
but comes at most once in four cycles) and a cycle reserved for a write wave
can take P0 from it. Cleanups, replays and other direct requests ahead of it
can too, as without DMA, and the hit latency figure assumes none of them. So
every DMA operation, new or replayed, keeps four rules:

* It enters P0 ahead of a ready direct request only in the first cycle that
  request waits at the head, counted from its arrival there.
* It does not enter P0 ahead of a ready direct request when one of the next
  two cycles is reserved for a write wave.
* It enters P0 ahead of a ready direct request only while at least two wait
  slots are free, so that the request still finds a slot in the next cycle.
* A partial DMA_WR that enters in cycle ``t`` reserves ``t + 4``. It enters
  only when neither ``t + 2`` nor ``t + 3`` is reserved, and no other
  read-modify-write (an L1 WR, SC, CAS or AMO, a scrub or another partial
  DMA_WR) enters P0 in ``t + 1`` or ``t + 2``. So its reserved cycle is never
  next to another one, and partial DMA_WRs enter at least three cycles apart.

A direct request at the head is ready when it holds a response credit and a
wait slot is free. A head without either cannot enter P0, so it holds no
DMA operation back. A DMA operation also needs a free wait slot, like any new
operation. The ingress takes the head's first cycle, the reserved cycles,
the count of free slots and the last read-modify-writes from registers,
which keeps the rules off the grant path. The free slots are counted as in
the cycle before, less a slot given out in it, so a freed slot is seen a
cycle late.

A direct read at the head then loses at most two of its first three
cycles, a DMA operation and a fill, or a fill and a cycle reserved by a DMA
write, and enters P0 by ``h + 2``. For example, take an L1 read accepted in
cycle 0 beside a DMA read-miss stream. A fill takes cycle 1, so neither the
new DMA_RD on offer nor the parked DMA_RD that the fill woke may go ahead of
the read, and the read enters P0 in cycle 2. Without the rules the new
DMA_RD would take cycle 2 and the replay cycle 3, and the read's first flit
would leave in cycle 9. There are no turns between the direct side and the
DMA side. The rules look only at how long the direct head has waited, at the
reserved cycles and at the free slots, and a fill, a cleanup or a direct
replay uses up no DMA turn. The last rule matters when another
read-modify-write enters next to the DMA write. Take a scrub in cycle -2
(reserving cycle 2) and a partial DMA_WR in cycle -1 (reserving cycle 3),
then an L1 read accepted in cycle 0 and a fill in cycle 1. The read would
lose cycles 1 to 3 and enter P0 in cycle 4, so the DMA_WR must wait. The same
holds for a scrub entering one or two cycles after the DMA write, which the
rule therefore holds back.

While a flush operation waits out the write passes of its set, partial
DMA_WRs are stopped like every other read-modify-write (see Flush).

The rules cost the DMA side nothing while no direct request waits, and
under a steady direct stream it gets about every other position. The DMA
side still must not starve, so each DMA offer counts the cycles in which it
waits below its caps with a wait slot free, whatever holds it back: a ready
direct head, woken waiters, cleanups, fills, maintenance or a hold at P0.
The count restarts when the offer enters P0 or parks. When it reaches
``MAINT_PATIENCE`` (32), the ingress stops taking direct request flits at
its port until the offer has entered. The offer keeps all four rules, and
enters as soon as the requests already taken have entered P0 or are no
longer ready. So the hit latency of a read already taken is kept, and a read
that finds the port closed has not yet been accepted. An offer held back by
its cap, or with every wait slot taken, does not count, because only the
memory and the L1s can free those.

While such an urgent offer is below its caps with a wait slot free, woken
waiters do not replay at all, those that hold a freed miss tracker entry
included, and maintenance that has not waited out its own patience does not
take the new-operation position. Without this the closed port is not
enough. The offer would still wait behind woken waiters for as long as
wake-ups keep coming, and those follow memory and L1 answers, which the
ingress cannot bound. With it, everything that can still hold the offer runs
out by itself. Fills come at most once in four cycles, cleanups give way
after four in a row, the direct queue holds at most two requests and takes
no more, and every hold at P0 ends a fixed number of cycles after the
operation that set it. Note that a woken flush operation waiting on the
write passes of its set is stopped like any woken waiter, so it can wait for
one urgent offer on top of its nine cycles.

The oldest woken DMA operation keeps the older rule. Its count moves only
while a ready direct request holds the head, and holds while a direct waiter
is ahead of it in age order. At ``MAINT_PATIENCE`` it closes the port too,
but it does not stop the other woken waiters, so it has no derived bound. A
woken DMA operation held back by the rules also holds back the direct
waiters behind it in age order, which its count bounds.

Wait bound
~~~~~~~~~~

We count an offer's wait from the first cycle it is valid to the cycle it
enters P0 or parks in a wait slot. If it stays below its caps with a wait
slot free all that time, it enters within 159 cycles: 32 of patience, then
at most 127 with the port closed. The 127 cycles are the sum of everything
that can take or block the new-operation position after the close:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Cause after the close
     - Cycles at most
   * - Holds set before the close run out (write-wave slots, same-line and
       reservation-clear holds, a waiting flush operation's fence, the
       partial-write spacing)
     - 9
   * - Each other new operation that enters first: its own cycle and the
       holds it sets
     - 1 + 9
   * - Cleanups (four in a row) and fills (one in four cycles) ahead of each
       entry, the offer's own included
     - 4 + 2

The other new operations are the two direct requests queued at the close,
the other DMA offer once (the two offers alternate), and maintenance each
time it waits out its own patience, which is four times at most in 127
cycles. That gives 9 + 7 x (10 + 6) + 6 = 127. The terms overlap in real
traffic, so this is an upper bound and not a case we can drive exactly.

The slowest offer is a partial DMA_WR, the only kind that the partial-write
spacing and a flush operation's fence hold. It is pushed towards the bound
by a steady cleanup stream with fills every four cycles, woken waiters that
replay through its 32 cycles of patience, a running flush whose woken
operation waits on the write passes of its set, and at the close an SC to
the offer's line in the cycle before, two direct writes or atomics queued
to the offer's line or the flush operation's set, and a DMA read waiting on
the other offer with the turn. The ingress unit test saw 62 cycles at most
(``make test``). ``a_dma_rd_wait`` and ``a_dma_wr_wait`` in
``fel_dma_admit`` check the bound in every simulation. It is not proved
formally, because a bounded proof would need more than 160 steps of the
ingress, and an induction proof would need the relation of the wait count
to the whole arbitration state.

A DMA operation takes a wait-buffer slot at P0 and is chained by its line
like a direct request, so a DMA operation and a direct request to one line
are performed in the order they entered. DMA operations may hold at most
``DMA_WAIT_MAX`` (8) of the 25 slots, DMA reads at most ``DMA_RD_WAIT_MAX``
(6) of them and DMA writes at most ``DMA_WR_WAIT_MAX`` (6), counted over
every slot in flight or parked. The wait buffer marks the slots that hold
each kind, and an offer is not a candidate while its kind or the total is at
its cap. The ingress compares the counts of the masks registered a cycle
earlier, plus an offer it took then, so a freed slot lifts a cap one cycle
late. Each kind's cap leaves two slots of the total to the other kind, so
partial writes parked on misses never keep DMA reads out of P0, and reads
parked on a full miss tracker never keep writes out.

Parked DMA operations still count, because a parked operation keeps its
slot and the slots it may hold must be bounded. The caps are sized so that
the cases that park for long stay well below them. A DMA read of a line
being fetched merges into the miss and does not park (see Miss tracker), so
a line read as several bursts costs no slot for the round trip. A partial
write that misses parks until its fill, one per AWID at most, and with four
such writes parked, four slots remain for reads and the other AWIDs' writes.
Two reads parked on a FULL_INVAL leave four for others. What can still fill
a kind's share is six operations of that kind waiting on line locks or
tables at once, and those drain as the memory or the L1s answer. The ingress
checks at elaboration that ``DMA_WAIT_MAX`` is below the wait buffer size
and that each kind's cap is at most ``DMA_WAIT_MAX`` - 2. The reduced builds
of the proofs set all three caps to 1 and skip the second check, so there
the two kinds can keep each other out, which the proofs do not rely on. An
operation granted into P0 counts against the caps from the next cycle, when
its slot is marked.

A DMA operation needs no response credit, because it sends nothing to the
response formatter. A partial DMA_WR is a read-modify-write for the ingress.
It reserves the write-wave slot four cycles later and holds later operations
to its line like a WR. A full DMA_WR and a DMA_RD are ordinary data-array
operations, held behind a write wave of their line like any other.

Pipeline
--------

DMA_RD behaves like an RD that registers no sharer. DMA_WR behaves like a WR
whose transaction is always an invalidation.

.. list-table:: DMA_RD in P2
   :header-rows: 1
   :widths: 40 60

   * - Line
     - Outcome
   * - Open transaction, or present while the miss tracker still holds it
     - Parks in the line class.
   * - Present
     - ``DOP_READ`` of the way with the read buffer slot as destination.
       The PLRU is touched. Directory and reservations are left alone.
   * - Being fetched, and the entry accepts a target
     - Merged into the entry as a DMA target. No older request to the line
       can be waiting, because requests to one line are chained in the wait
       buffer and only the head of a chain reaches P2.
   * - Being fetched, otherwise
     - Parks in the line class and replays as a hit after the fill.
   * - Not present, with every resource of a miss
     - Miss pass as for an RD, with the DMA target in the allocation and no
       reader target.
   * - Not present, a resource missing
     - Parks in the class of that resource.

.. list-table:: DMA_WR in P2
   :header-rows: 1
   :widths: 40 60

   * - Line
     - Outcome
   * - Open transaction, being fetched, or present while the miss tracker
       still holds it
     - Parks in the line class.
   * - Present with copies and no free coherence entry
     - Parks in the coherence table class.
   * - Present
     - Tag written dirty and the line's reservations cleared, as for a WR. A full write sends ``DOP_FILL`` with the write
       buffer slot as its source, so it writes the four banks in D0 to D3
       without reading them. A partial write sends ``DOP_RMW`` with the slot
       as the source of its bytes. With count 0 the write completes in P3.
       Otherwise it opens ``TX_INVAL`` with the pointers in mode 0 or
       ``TX_BCAST_INVAL`` in mode 1, writes the entry empty and leaves its B
       in the entry. P3 reports the write as performed in both cases.
   * - Not present, partial, with every resource of a miss
     - Miss pass as for a WR. It parks in the line class and replays as a
       hit after the fill.
   * - Not present, full, with every resource of a miss
     - Miss pass whose allocation names the write buffer slot as its install
       source. The operation leaves the wait buffer. Its B follows the fill.
   * - Not present, a resource missing
     - Parks in the class of that resource.

The parity override of P2 applies to both kinds as to a request, so a DMA
operation that finds bad parity on its own line opens the FULL_INVAL and
parks. A DMA_RD does not need the entry, but keeping one rule for every kind
is simpler than an exception, and the next request would find the error
anyway.

A DMA write invalidates instead of updating for two reasons. Its B promises
that no L1 holds an older copy, and its payload of up to four beats does not
fit the UPDATE payload of a coherence entry, which holds two. The
invalidation is the one an eviction opens, except that the line stays in the
slice (``ctab_victim`` clear, no miss tracker to notify). The interface
already allows an INVAL that arrives late at an L1 that has re-read the
line, because writes in mode 1 leave their line in the slice too.

Miss tracker
------------

Each of an entry's four target places holds either a reader or a DMA read
(a flag and a read buffer slot), and the entry also has an install source
(a valid bit and a write buffer slot). An entry accepts a reader or a DMA
read while it holds fewer than four targets, so the lookup's one mergeable
answer serves both kinds. A DMA engine that reads a line as two or four
bursts then has every piece served by the one fill, instead of parking the
later pieces for a memory round trip. As for readers, an allocation
directly ahead is corrected for in P1 and P2. Today an allocation without a
reader target counts as a write's and takes no merge, which must change. An
allocation takes merges when it has a reader target, a DMA target or an
install source.

An entry with an install source issues no AR. It is complete at allocation,
even when its line still sits in a write-back line buffer or waits for a B,
because its fill overwrites every byte and the write-back buffer already
keeps two writes of one line apart. Its fill request goes out once the
victim's invalidation, if any, has completed and the usual settle cycles
have passed, so readers that merged in the meantime are in it. The fill
request carries the reader targets, a row mask of the DMA targets' slots
and the install source.

The fill pass is unchanged apart from three points. An install source writes
the tag dirty and makes the data unit take the line from the write buffer.
DMA targets make the data unit copy each beat into the rows of their read
buffer slots.
And P3 reports an install as a performed DMA write whose B is ready. The
directory registers the reader targets only. A fill with no reader target
(only DMA targets, or an install with no target at all) sends no response
and returns its response credit in P2. Fills keep their four-cycle spacing
whatever their source.

Data path
---------

For an operation with a read buffer destination, bank ``k``'s beat and its
poison bits go to bank ``k`` of the read buffer in D0 + 1 + ``k``, beside
the response port. A hit sends the decoded beat, and a fill sends the beat
from its response register. A fill from the write buffer has its beat in the
bank's encoder register in D0 + ``k``, and the fill's response register takes
it from there for the response port and the read buffer in D0 + 1 + ``k``.
The encoder register must not hold the beat a second cycle, because a
whole-line write that entered P0 one cycle after the fill loads it in
D0 + 1 + ``k``. The response register can serve both kinds of fill because
fills keep their four-cycle spacing and a whole-line DMA_WR that hits has no
destination. A DMA read reports ECC events and queues a scrub
exactly as an RD does.

The write buffer is read two cycles before each data bank is written. One
cycle is the wrapper's registered read and the other is a register in front
of the encoder or the merge stage. For a whole-line write (``DOP_FILL`` from
the write buffer) bank 0 is read while the operation is in P1, bank 1 in P2,
and banks 2 and 3 in D0 and D1. The pipeline announces the first two from
its P1 and P2 registers. Such a fill reads nothing from the miss tracker, so
P2 does not announce it as a miss tracker fill. A full DMA_WR is read there
before P2 has decided, and when it then misses or parks the reads are simply
not used. Each bank has its own register, unlike the single register of a
miss tracker fill, so whole-line writes can follow each other every cycle.
They write fresh check bits with no
poison. For a merged write (``DOP_RMW`` from the write buffer) bank ``k`` is
read in D0 + 2 + ``k``, and the row and its mask reach the lane's merge
stage in D0 + 3 + ``k`` in place of the request's bytes. The merge and its
poison rule are unchanged, and bank ``k`` is written in D0 + 4 + ``k``.

Two reads never meet in a write buffer bank. Each read of bank ``k`` belongs
to the write of data bank ``k`` two cycles later, and that bank is written by
at most one operation a cycle. An unused read of a full DMA_WR that misses
or parks falls in the cycle that belongs to its own D0 write, which no other
operation can use, since the only other candidate is a read-modify-write
issued four cycles earlier, and the write-wave slot keeps the DMA_WR out of
P0 then.

The tag write of a whole-line write in P3, dirty bit included, reaches an
operation one or two cycles behind through the lookup's bypass of P3 tag
writes, like every tag write. A whole-line write is not a write pass. It writes the banks in D0 to D3 like
a fill, and any operation that enters P0 later reads them after it, so its
data needs no way lock. A miss or a flush operation right behind it can take
the way as a victim and reads the written banks. P3 therefore locks the way
only when the write opens an invalidation, like any other pass that opens a
transaction on its line, so that a miss or a flush right behind sees the
transaction. Without one it sets no lock, because the ingress does not hold
a flush operation behind a whole-line write, and a flush that found its way
locked with no transaction on the line would wait in the way class for a
fill that never comes. A partial write is a write pass like a WR: the data unit publishes its way from P3 until its
write wave has landed in D0 + 7, and victim choice treats the way as locked
until then.

Coherence table
---------------

An entry opened by a DMA write holds the write buffer slot in ``dma_b`` and
no held response. The entry counts plain cleanups exactly as any
invalidation does. When it retires, the slot goes to ``fel_dma_wr`` in place
of a completion to the formatter. The B queue always has room, so such an
entry retires without waiting for the formatter's completion queue. The
table retires at most one entry a cycle, so ``fel_dma_wr`` takes at most one
such B a cycle. A closed DMA B entry can still wait for that turn behind a
completion that the table already offers to a formatter that is not ready.

Deadlock freedom of DMA operations
----------------------------------

A DMA operation enters the ingress holding its read buffer line, or its
write buffer line and B entry, so its progress never depends on RREADY or
BREADY. Its one wait outside the pipeline, behind an earlier write of its
AWID, happens in ``fel_dma_wr`` before it holds a wait slot or any other
pipeline resource, and that earlier write completes through a P3, a fill or
L1 answers. Inside the pipeline a DMA operation waits only as a request
does, for a line lock, a table entry, a way or the FULL_INVAL slot. The
invalidation a DMA write opens depends only on L1 cleanups, which never wait,
and a write that installs without a read depends only on its victim's
invalidation. DMA operations hold at most eight of the 25 wait slots, and no
direct request waits for the DMA buffers, so the arguments of the Deadlock
freedom section still hold for direct requests.

Models
------

The message model has a DMA agent. It reads lines without registering a
copy, and it writes lines with an invalidation of every copy, its writes of
one ID performed and answered in ID order under the interconnect rule of
the interface (no write of an ID to another slice while an earlier one waits
for its B). The mode-0 INVAL of a DMA write whose line stays in the slice is
part of it, and so is a late INVAL that reaches an L1 which has read the
line again. The model is checked at 3/2/2 for the data seen by reads, for
deadlock and for message passing (data line, then flag line, one ID), once
with both lines in the slice and once with the flag line homed in a second
slice. Both pass. The document Protocol and pipeline models gives what the
agent leaves out and the figures. The pipeline model keeps its request kinds. DMA_RD and DMA_WR pass P0
to P3 as an RD and a WR do, and what is their own (the DMA targets, the
install, the caps and the rules at P0) is checked by the unit tests of the
ingress and the miss tracker and by the slice tests.

Unit interfaces
---------------

.. list-table:: ``fel_dma_rd``
   :header-rows: 1
   :widths: 28 12 8 52

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - 1
     - in
     - Slice clock and reset.
   * - ``i_slice_id``
     - 6
     - in
     - Slice strap, for the DECERR check.
   * - ``i_ready``
     - 1
     - in
     - Array clear done. ARREADY and RVALID stay low until then.
   * - ``i_dma_ar*``, ``o_dma_arready``
     - see interface
     - in, out
     - AR channel: valid, ID, address, length, size and burst. The other AR
       inputs end at the top.
   * - ``o_dma_r*``, ``i_dma_rready``
     - see interface
     - out, in
     - R channel: valid, ID, data, response and last.
   * - ``o_op_valid``, ``i_op_ready``
     - 1
     - out, in
     - DMA_RD offer to the ingress, taken when both are high.
   * - ``o_op_line``
     - 34
     - out
     - Line of the offered read.
   * - ``o_op_slot``
     - 5
     - out
     - Read buffer slot of the offered read.
   * - ``i_rbuf_we``
     - 4
     - in
     - Bank ``k`` written this cycle, from the data unit in D0 + 1 + ``k``.
   * - ``i_rbuf_rows``
     - 4 x 32
     - in
     - Rows written in each bank, one for a hit and one or more for a
       fill.
   * - ``i_rbuf_data``
     - 4 x 128
     - in
     - Beat written in each bank.
   * - ``i_rbuf_poison``
     - 4 x 2
     - in
     - Poison bit per 64-bit word of that beat.
   * - ``o_err_valid``
     - 1
     - out
     - A burst was refused in the previous cycle's AR handshake. Registered.
   * - ``o_err_addr``, ``o_err_id``, ``o_err_slverr``
     - 40, 4, 1
     - out
     - Its AxADDR, ARID, and 1 for SLVERR or 0 for DECERR.
   * - ``o_idle``
     - 1
     - out
     - No slot in use, for the unit testbench.

.. list-table:: ``fel_dma_wr``
   :header-rows: 1
   :widths: 28 12 8 52

   * - Port
     - Width
     - Dir
     - Meaning
   * - ``i_clk``, ``i_rst_n``, ``i_slice_id``, ``i_ready``
     - 1, 1, 6, 1
     - in
     - As for ``fel_dma_rd``. AWREADY, WREADY and BVALID stay low until
       ``i_ready``.
   * - ``i_dma_aw*``, ``o_dma_awready``
     - see interface
     - in, out
     - AW channel: valid, ID, address, length, size and burst. The other AW
       inputs end at the top.
   * - ``i_dma_w*``, ``o_dma_wready``
     - see interface
     - in, out
     - W channel: valid, data and strobes. WLAST is not used.
   * - ``o_dma_b*``, ``i_dma_bready``
     - see interface
     - out, in
     - B channel: valid, ID and response.
   * - ``o_op_valid``, ``i_op_ready``
     - 1
     - out, in
     - DMA_WR offer to the ingress.
   * - ``o_op_line``, ``o_op_slot``, ``o_op_full``
     - 34, 3, 1
     - out
     - Line, write buffer slot, and every byte of the line enabled.
   * - ``i_wbuf_re``
     - 4
     - in
     - Read bank ``k`` this cycle, two cycles before the data unit writes
       data bank ``k``.
   * - ``i_wbuf_slot``
     - 4 x 3
     - in
     - Slot read in each bank.
   * - ``o_wbuf_data``
     - 4 x 128
     - out
     - Row read in each bank, in the cycle after its read.
   * - ``o_wbuf_be``
     - 4 x 16
     - out
     - Mask bits of that row, in the same cycle.
   * - ``i_done``
     - ``dma_wr_done_t`` (5)
     - in
     - A DMA write performed in P3, its slot, and whether its B is ready now.
   * - ``i_ctab_b_valid``, ``i_ctab_b_slot``
     - 1, 3
     - in
     - A coherence entry holding a DMA B retired this cycle.
   * - ``o_err_valid``, ``o_err_addr``, ``o_err_id``, ``o_err_slverr``
     - 1, 40, 4, 1
     - out
     - A refused burst, as for ``fel_dma_rd``: high in the cycle after its
       AW handshake.
   * - ``o_idle``
     - 1
     - out
     - No slot in use, for the unit testbench.

The existing units gain the connections below. Types are those of the
packages.

.. list-table:: New connections between existing units
   :header-rows: 1
   :widths: 30 22 48

   * - Signal
     - From, to
     - Meaning
   * - DMA read and write offers (valid, ready, line, slot, full)
     - DMA units, ingress
     - The two new sources of new operations.
   * - ``dma_op_t`` in ``req_t``
     - ingress, wait buffer, pipeline, data unit
     - Slot and full flag of a DMA operation.
   * - Slots holding DMA reads and writes (two ``WAIT_N`` masks)
     - wait buffer, ingress
     - For the caps.
   * - DMA merge target (``dma_target_t``), DMA target and install source
       in the allocation
     - pipeline (P3), miss tracker
     - As for reader targets.
   * - DMA target rows (``rbuf_mask_t``) and install source in
       ``fill_req_t``
     - miss tracker, ingress, pipeline
     - Carried by the fill pass.
   * - ``to_rbuf`` and ``from_wbuf`` in ``data_cmd_t``
     - pipeline, data unit
     - Destination and source of a DMA operation's beats.
   * - Write buffer reads announced in P1 and P2 (valid, slot)
     - pipeline, data unit
     - Banks 0 and 1 of a whole-line write from the write buffer.
   * - ``dma_b`` in ``ctab_open_t``
     - pipeline, coherence table
     - The B held by a DMA write's invalidation.
   * - ``dma_wr_done_t`` from P3
     - pipeline, ``fel_dma_wr``
     - Performed DMA writes.
   * - Refusals of both units
     - DMA units, registers
     - DMA_ERR_COUNT, the capture and ``IRQ_STATUS.DMA_ERR``.

Way partitioning
================

Way partitioning limits the ways that each requester class may fill. It
touches three places: the ingress gives every operation its class, the
pipeline masks the candidate ways of victim choice, and the wait buffer
hands released ways only to waiters that may use them. The directory, the
coherence messages and the order rules do not change, so the message model
is unchanged.

Classes and registers
---------------------

The register block holds a 2-bit class per L1 (CLASS_MAP, 1,024 flip-flops),
a class per ARID and per AWID (DMA_RD_CLASS, DMA_WR_CLASS), a 16-bit WAY_MASK
per class and a saturating CLASS_MISS_COUNT per class. Its outputs are
registered. A WAY_MASK write also pulses ``way_mask_write`` in the first cycle
in which the new mask is visible on ``way_mask``.

A direct request looks up its class from the map by ``src`` during
reassembly and carries it in ``req_t.req_class``. The DMA read and write
sides look up the class by ID at the AR or AW handshake and keep it with the
burst, and the ingress puts it into the operation it takes. From then on the
class travels in ``req_t`` through the request queue, the wait buffer and
every replay, so a map write never changes the class of an operation already
accepted. Fills, cleanups, scrubs and flush operations leave the field at 0
and never read it.

Victim choice
-------------

In P0 the operation's class selects one of the four masks, and the 16-bit
result is registered with the operation into P1. P1 ANDs it into the
eligible ways (not locked, not kept, not held) before the pseudo-LRU choice,
so the victim path gains one AND gate. Because the mask is applied before
the invalid-way preference, an invalid way outside the mask is never
preferred. The tree walk already steers past subtrees with no candidate, so
the choice inside a mask follows the shared tree. The second choice is drawn
from the same masked candidates, and P2 uses it exactly as before when the
operation directly ahead took the first.

With a small mask there is often no second choice. When the operation
directly ahead only wrote the first choice's tag or directory entry without
locking the way (a read that registered a sharer, for example), P2 keeps the
first choice and folds the ahead's writes into the victim's entry. Parking
instead would wait for a release that never comes, because nothing locked
the way. With all 16 ways eligible this differs from the old rule only when
every other way was locked.

A request or DMA operation whose hit line the operation directly ahead has
just evicted is a miss in P2. When the eviction opened an invalidation of
its line, it waits in the line class for it and misses when that completes.
Otherwise it takes a victim among the candidates of its own mask, or parks
in the way class keyed by its set when there is none, like any miss. It
never waits for the way it hit as such, because its mask may lack that way.
A cleanup in the same place is counted by the victim's invalidation as a
crossing cleanup, a scrub finds its line gone and leaves, and a flush
operation, which looks at its way and not at a line, sees the eviction.

P2 looks at the ways held for other waiters once more, because a hold can
be raised after P1 has looked, and refuses the chosen way only if it is one
of them. The refused miss parks for a way, and its park check sees the
release behind that hold, so it replays at once. We do not refuse every way
of a set that has a hold, because a miss whose mask lacks the held way would
then sleep through the holder's fill and wait for a release it never sees.

A mask write therefore applies to operations that enter P0 after the
register has changed. An operation already in P0, P1 or P2 chooses with the
old mask. That is at most three cycles of operations, and the wait buffer
handles them (see below). The interface allows 4 cycles.

When an operation takes a victim way in P3 (a miss allocation or a no-read
install), the pipeline sends one count with its class to the register block.
At most one operation passes P3 a cycle, so one counter increment a cycle is
enough.

Waiting for a way
-----------------

A miss that finds no eligible way in its mask parks in the way class keyed
by its set, as before, and its P2 outcome carries the mask it chose with
(``p2_outcome_t.mask_used``). The wait buffer reads a waiter's mask from the
current WAY_MASK of the class in its slot. If the mask in the outcome
differs from the current one when the park is recorded, the waiter is woken
at once, because it chose with a mask that a write has since replaced.

Every way event carries the way it frees. Every lock end counts as a
release, even when another lock of the way remains, because the sources do
not know of each other's locks. A waiter woken for a way that is still
locked finds it locked and waits again (see the known issues). The sources are a coherence table entry that retires
(any transaction of the line in the way, the victim invalidation of a miss
included), a miss tracker entry that frees (the fill, also one that ends in
an AXI error), the end of a write pass, a flush operation that stops keeping
its way, and a hold passed on. The rules are these.

* A released way wakes the oldest waiter of its set whose mask holds the
  way and that holds no way yet, and the way is held for that waiter. Each
  way has its own hold owner, so two ways released in one cycle go to two
  waiters. Waking the oldest waiter of the set regardless of its mask would
  hold the way for a waiter that cannot take it, while a younger waiter
  that can sleeps.
* The owner keeps the hold while it parks again for a miss tracker entry,
  a write-back line, a coherence table entry or the FULL_INVAL slot, since
  those free without any help from the set. Otherwise a holder could lose
  the way while it waits for an entry and the entry while it waits for the
  way, for ever.
* Any other P2 outcome of the owner's replay that does not take the held
  way (it took another way, hit, merged, was answered with an error, or
  parked in the way, line or hold class) passes the hold to the oldest other
  waiter of the set whose mask holds the way and that holds no way yet. If
  there is none, the way is released. A hold is never dropped without
  either, except on a way that a flush operation keeps, which the end of
  the keep releases. The hand-off happens one cycle after the outcome (see
  below).
* An owner that parks in the way class again and is woken at once, because
  a way of its set and mask was released during its flight, keeps its hold
  and replays with it, as long as its current mask still holds the way and
  no flush operation keeps it. It is then not a parked head, so handing its
  hold on would find nobody and release the way, and for that cycle a write to a shared line in the way
  could pass P2 and lock it again. With the release landing in the owner's
  flight at every completion of the line's UPDATE, the owner lost its way
  to a stream of such writes for ever. Only releases from the coherence
  table, the miss tracker and the end of a write pass count for the keep,
  and a hand-off that nobody takes in the cycle of the outcome does not.
  That one comes out of the age picks of the same cycle, and the keep must
  not wait for them, because it decides the hand-off register's enable. A
  WAY_MASK write cancels the hold in any case.
* A release of a way that already has an owner, the owner in flight
  included, gives no hold and wakes nobody for it. It counts only as an
  event for the park checks, so the owner, if it parks, is woken at once.
* A way that a flush operation keeps is held for nobody until the
  operation's slot frees (see Flush). A parker's claim passes over every
  way event that found its way kept. The kept flag of each event is worked
  out from the keeps of the slots in use beside the age picks and stored
  with the event, so the claim gains no compare. The hand-off register's
  report does not count, so neither a hand-off nor the end of a keep is
  judged kept by its own keep (the giver of a hand-off is a request, which
  keeps nothing). A keep that begins after the event is not seen by the
  claim, and the claimed hold then goes to nobody at the holder's next
  pass. A hold given before the keep began stands in the same way until
  its owner's next pass.
* A way event from a parker's P0 to the cycle its park is recorded, both
  included, is matched against the parker's mask, as the wait buffer already does for
  parkers of every class, so a release in that window wakes it. The
  ``way_mask_write`` pulse counts as an event on every way for this check.
  The woken parker also claims the latest such way, which is then held for
  it, unless another slot holds that way or a release of the same cycle
  gives it to another waiter. Without the claim it would replay without a
  hold, and a younger write could lock the way before it.
* A WAY_MASK write cancels every way hold and wakes every waiter in the way
  class, because the new mask may hold ways that are already free and will
  never be released again. The flush keeps are not touched.

A hold that its owner gives up, and the way of a flush operation that
leaves, are handed off through a register. The outcome's cycle only
records the set and way, and in the next cycle they count as a way release
of the set like the others. We do this for timing, because picking the next
owner in the outcome's own cycle put the registered outcome, the age picks
of every way release and the park claim in one path to the hold set. In
the cycle in between, the wait buffer reports the way as kept on the slot
that gave it, so no P1 can choose it and the hold stays reserved. The new
holder is therefore woken, and replays, one cycle later than it used to.

The registered outcome also keeps its slot one-hot beside the index, and
the outcome's fields and the replay candidate's fields are read through
one-hot masks, not through the index. With 25 places an indexed read needs
a decode of a 5-bit index in front of its mux, and on the path from the
outcome to the hold set that cost more than the clock had to spare.

Three details follow from the delay.

* The giver may already be parked again in the way class when its hand-off
  is made. It is skipped unless no other waiter of the set can use the way,
  and then it gets the way back, unless a flush operation keeps the way. A
  giver that parks with a way event of its own flight does not claim the
  way it is handing off.
* A hand-off that no waiter takes is a way event for parkers, as is a
  hand-off in the same cycle as another release of its set, where the age
  picks may leave the way unheld. The end of a keep is always such an
  event, and the hand-off of a way that a flush operation keeps never is.
* A giver that was skipped is woken without a hold when another release
  of its set comes in the cycle of the hand-off. That release may have
  taken the only other waiter that can use the way, and then the way is
  held for nobody. A giver whose mask holds only that way would sleep
  beside it for ever, because nothing else will release it. The wake does
  not wait for the age picks, which are close to the clock, so it also
  comes when the hand-off did find another waiter. The giver then replays
  once for nothing. The giver of a way that a flush operation keeps is not
  woken.

For example, request A of class 0 holds way 2 of set 9, replays and now
hits. Its outcome is acted on in cycle t, which registers the hand-off of
way 2. In cycle t + 1 way 2 is reported as kept on A's slot, and the
hand-off gives it to B, the oldest waiter of set 9 whose mask holds way 2.
From cycle t + 2 on B holds it, and B may replay in that cycle.

Now suppose that A parks for a way again instead, that A's class may fill
way 2 alone, and that B's mask holds ways 2 and 5. If a write pass of set 9
ends on way 5 in cycle t + 1, way 5 goes to B, and the hand-off skips A
because B could use way 2. It then finds nobody for way 2, and A is woken
in cycle t + 1 and may take way 2 on its replay.

Write passes and transactions of resident lines
-----------------------------------------------

Write passes and the transactions of resident lines lock a way without
choosing it as a victim, so a hold cannot keep them out. With a small mask a
stream of them (AMOs from several L1s to a counter, one every six cycles)
could lock the class's ways again before every replay of the waiter. We
reuse the rule of the woken flush operation. When the oldest woken waiter is
a way waiter or the owner of a way hold, the ingress keeps it at P0 until
every read-modify-write of its set issued before it has left the data unit,
and meanwhile the new-request port issues no read-modify-write. That is at
most nine cycles (``RMW_WAVE_GAP`` + ``BEATS`` + 1), and younger replays
wait behind the oldest woken waiter anyway. In P1 the waiter then sees no
write pass in its set.

The P0 stop covers write passes but not transactions. A write to a shared
line in the held way that is in P1 in the cycle the line's last transaction
completes sees no lock, so it would open a new transaction and lock the way
before the woken waiter reaches P2. The pipeline model found this, and
writes that arrive at each completion can repeat it without bound. So a
write must also respect the hold itself.

In P2, a write that would open a transaction on the line it hits parks if
the way it hits is held for another slot or is being handed on. These are
a WR, a live SC, a CAS, an AMO and a DMA_WR, partial or whole-line, that
hit a line with no line lock whose directory entry has copies, the same
condition under which they open an UPDATE, INVAL or BCAST_INVAL. The check
comes before the coherence entry check. It reads the same held ways as the
victim check of P2 (``held_p2``), to which the wait buffer adds the way in
its hand-off register, so a hold is visible without a gap while it passes
from one owner to the next. The owner of the hold may write its own held
way. Writes to lines without copies are left alone, because their write
passes are what the P0 stop already drains, and parking them would turn
each into a miss (an SC would then fail where it succeeded before). Reads,
LLs, failed SCs and scrubs lock no way for a transaction and are not
checked, and neither is a FULL_INVAL opened for a parity error, which
happens once per bad entry.

Such a write parks in its own class, the hold class, keyed by its line
with the way it hit (``p2_outcome_t.way``). It is woken in the first cycle
in which no slot holds that way of its set and the hand-off register does
not carry it. This is a level and not an event, so the park check needs no
history for this class. A hold that ends between the write's P2 and its
park record just wakes it at once. On its replay the write sees what
happened: it misses, waits as a line waiter for the victim's invalidation,
parks again for the next holder, or performs.

A transaction on the line in a held way therefore comes only from a write
that passed P2 before the hold was raised, from the hold's owner, or from
a parity error. The hold is raised at most two cycles after the release
(the coherence table's release is a cycle late, and the grant is
registered), so only the writes then in P2 and P3 can lock the way under
the hold. A hold that moves to another waiter stays visible throughout.
The exception is a release that the age picks leave unheld: a third
release of one set in one cycle, or a hand-off in the same cycle as
another release of its set. The waiters are then woken without a hold,
and a write can lock the way before them. This is listed among the known
issues.

The write waits while the way passes from waiter to waiter. Its wait ends
when a waiter takes the way, which evicts the line, or when no waiter that
can use the way is left. Every waiter of the set whose mask holds the way
can hold it once before that, and each waits for its own table entries
while it holds. A write that waits in the hold class keeps its place in its
line's chain, so later requests to the line, reads included, wait behind
it.

Example: class A has way 0 only, and way 0 of set 5 holds a counter that
L1s of every class update with AMOs. A class-A read misses on another line
of set 5 while an AMO's write pass is in flight, and parks. The write pass
ends and releases way 0 to the read, which becomes the oldest woken waiter.
The ingress keeps it at P0 while the AMOs already in the pipeline drain and
stops new ones, so in P1 the read finds way 0 free and evicts the counter
line. The next AMOs miss on the counter line and fetch it again, into a way
of their own class's mask.

Error handling
==============

Directory entries carry one parity bit over count, mode and pointers, and
P1 checks it on every way it reads. A bad entry has lost the registrations
it held, so the only safe repair is a FULL_INVAL of its line. It goes to
every L1, and every L1 answers it, whether it holds the line or not.

In P2 the parity path overrides the normal decision. A request that hits
its own line with bad parity, and finds no line lock there, does none of
its own work. It opens a ``TX_FULL_INVAL`` entry, writes the directory entry
empty with good parity, locks the way and parks in the line class. It is
replayed when the FULL_INVAL completes and is then performed on the empty
entry. Because this sits after the normal decision, it covers every request
kind, the atomics included. The line lock is checked first on purpose. A
line with an open UPDATE or invalidation must finish it before anyone looks
at the entry, otherwise the slice would hold two transactions for one line.
A miss whose victim fails parity and a flush of such a line evict as usual
and open the FULL_INVAL in place of the INVAL (with the flush mark for a
flush), so they do not park at all.

Only one FULL_INVAL may be open. The request engine puts the current epoch
on a FULL_INVAL flit, which is that FULL_INVAL's own epoch only while no
other has started, and the epoch bound in the interface rests on the same
rule. The coherence table keeps a flag while one is open, P1 adds the one that P3 is opening
that cycle, and P2 adds the one the operation directly ahead is opening, on
any line. A pass that finds bad parity while the slot is busy, or held for
an older waiter, parks in the FULL_INVAL class, and a pass that finds no
free coherence entry parks in the coherence table class. The count of the
FULL_INVAL is loaded from L1_PRESENT when the table opens the entry, so a
later write of the register does not change it.

The 8-bit epoch advances when a FULL_INVAL opens and rides on the
FULL_INVAL flit and on every line response, which lets a Pending L1 drop a
fill whose registration the FULL_INVAL wiped, without the FULL_INVAL waiting
for that read. This is what keeps FULL_INVAL from depending on direct
traffic.

A cleanup that an open transaction counts or drops never reaches the
directory, so a parity error under an open INVAL cannot lose its answer. A
plain cleanup that does reach a bad entry is dropped and leaves it
unwritten, so the next request repairs it. The error is reported (count,
interrupt and line address) only by a pass that opens the FULL_INVAL and by
such a cleanup. A pass that parks first reports nothing, which keeps the
count independent of how often a waiter is replayed.

An AXI read error installs the line with every word carrying the poison check
pattern, which decodes as uncorrectable. RUSER and WUSER carry poison per
64-bit word, so poison survives write-back and refetch.

Data errors go to the ECC log in the registers. Every word is counted, so
two banks that report in one cycle add two. The corrected log keeps the
last event, while the uncorrectable log keeps the first one since
ECC_CLEAR and sets ECC_UNCORR_OVERFLOW for any later one, including the
others of the capturing cycle. A clear that meets an event in the same
cycle clears first and then logs the event. Each kind of event sets its own
bit in IRQ_STATUS, which software clears by writing 1, and IRQ_ENABLE
selects the bits that drive ``o_irq``.

RAMs
====

Every array sits behind a wrapper that maps to ASAP7 SRAM macros in the
layout flow and to a behavioral model in simulation.

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - Array
     - Organization
     - ASAP7 macro
   * - Tag
     - 256 rows of 16 x 22 bits (valid, dirty, 20-bit tag), per-way write
       mask
     - ``fakeregfile_128x64`` (1R1W), 2 deep by 6 wide
   * - Directory
     - 256 rows of 16 x 48 bits (count, mode, four pointers, parity),
       per-way write mask
     - ``fakeregfile_128x64``, 2 deep by 12 wide
   * - Data
     - 4 banks of 4096 x 144 bits (two 72-bit code words)
     - ``fakeram7_2048x39``, 2 deep by 4 wide per bank
   * - PLRU
     - 256 x 15 bits
     - Flip-flops
   * - DMA read buffer
     - 4 banks of 32 x 130 bits (beat and two poison bits), row-mask write
     - Flip-flops
   * - DMA write buffer
     - 4 banks of 8 x 128 bits, byte write mask, and 8 x 64 mask bits
     - Flip-flops

Reset and array clear
=====================

Reset puts every table, queue, lock and counter in its empty state. The
arrays have no reset, so after ``i_rst_n`` rises a clear engine writes the
256 tag and directory rows invalid and empty, one row a cycle. The network
ports stay not ready and the output valids low until it is done, and
STATUS.READY tells software. Data contents are left as they are,
because an invalid tag makes them unreachable and a fill rewrites them. The
PLRU bits are flip-flops and are reset with the rest of the control state.

Deadlock freedom
================

Acks and cleanups are consumed without producing any output, so their
channels always drain. Coherence requests depend only on the coherence
table, and the L1s accept coherence requests and direct responses
unconditionally and answer them without waiting for their own requests,
FULL_INVAL included. AXI R and B are always accepted. Every wait inside the
slice is for a line lock or a table entry that frees through one of these
answers or through a memory response, and none of them waits for a direct
request. No cycle of waits can form.

DMA operations add no wait on a direct request and none on the DMA
port's own R and B channels (see Deadlock freedom of DMA operations).

The wait buffer can fill up, but then only new direct requests are refused.
Replays, cleanups and fills keep moving, and a woken waiter holds the entry
freed for it, so every waiter is eventually served. The hold pass-on rule
closes the last hole, where a woken waiter did not need the entry. The
message model and the pipeline model check these arguments at small sizes.

What is built
=============

Every unit above is built and wired into the top, with multicast update,
broadcast invalidation, misses and write-backs, flush, the scrub of corrected
words, the FULL_INVAL on a directory parity error, and the atomics with their
reservation table, and the DMA port with its read and write sides. The
known-issues list in the README says what is still missing or failing.
