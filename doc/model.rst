Protocol and pipeline models
============================

The coherence protocol and the slice pipeline are checked with two explicit-state
models written for the rumur model checker. The message model (``model/fel_msg.m``)
holds the L1s, the five network channels and the slice as atomic steps, and checks
the directory count, the data seen by reads, the one-response rule and progress.
The pipeline model (``model/fel_pipe.m``) holds P0 to P3 cycle by cycle with the
tag array, the miss tracker, the write-back buffer, the coherence table and the
wait buffer, and checks tags, locks, same-line order and lost wake-ups.

``make model`` builds and runs every configuration. Each model is copied into
``$(BUILD)/model`` with its constants replaced, translated to C by rumur, compiled
with ``-O2 -mcx16`` and run on two threads (``MODEL_THREADS``). The verifiers keep
their states unpacked (``--pack-state off``), which is faster, and the largest
configuration (3/3/3) needs about 300 MB. Every configuration
explores its whole state space, with no depth bound. A run is stopped after five
minutes (``MODEL_TIMEOUT``, the specification's limit for a model) and then
fails. The target also fails when rumur or the compiler fails, when a constant
of a configuration is not found in the model, or when a run reports an error, and
it prints one result line per configuration.

Message model
-------------

Every L1 line is Invalid, Valid or Pending, and a Pending line carries the
drop-on-fill mark and the epoch of the last FULL_INVAL it answered. The L1s answer
exactly as the specification requires: UPDATE always with an ack, INVAL and
BCAST_INVAL with a plain cleanup only when Valid, FULL_INVAL with a flagged cleanup
from every L1, and a drop of a Valid line with a plain cleanup. A core has at most
one write or atomic outstanding, which stands in for its store buffer, and it can
read any line at any time. A read of a Pending line without a mark waits for the
same fill.

Each L1 has five channels, each a bounded FIFO: direct request, direct response,
coherence request, ack and cleanup. A message is taken only from the head, so each
channel keeps its order and the channels are unordered against each other. Direct
channels are sized so that they cannot fill (one write and one read per line), and
the model reports an overflow as an error. The coherence request, ack and cleanup
channels apply back-pressure.

The slice performs one request per step. A line holds the directory (count, mode,
one pointer count per L1 with duplicates), its coherence table entry (type, expected
answers, pending sends, waiting response, whether it wrote, and whether an atomic's
value is still on its way) and a queue of waiting requests in arrival order. A
request to a line with an open transaction or older waiters joins the queue, and the
oldest waiter replays once the line is free.

A request that misses may pick any other present line as its victim, as long as that
line is unlocked and has copies or a bad entry. The miss pass opens the victim's
INVAL, BCAST_INVAL or FULL_INVAL and the request waits at the head of its own line.
When the victim's transaction completes the fill lands, and the request replays as a
hit. A line can also be evicted on its own, which stands for a flush of its way or a
miss to a line outside the model, and that costs an event of the episode. A miss that
needs no invalidation is performed at once.

The directory parity fault marks an entry bad, also while a transaction of the line
is open. Its acks and cleanups still retire their count in the table entry, and only
the directory writes are skipped. A pass checks the line lock before parity, so on a
locked line it waits for the lock. The next pass that reads the bad entry (the
oldest waiter of the line, a miss that picks it as victim, or an eviction) opens the
line's FULL_INVAL with the epoch advanced, and a waiter stays parked until it
completes. One FULL_INVAL is open at a time. A pass that finds a bad entry while the
slot is taken parks in a wait class of its own, in arrival order. When the open
FULL_INVAL completes, the slot is held for the oldest waiter of the class until that
pass replays. A woken pass that no longer needs the slot passes the hold on to the
next waiter. This happens to a miss that now picks another victim, or to an eviction
whose line has been repaired in the meantime.

LL sets its own reservation and registers no copy. An SC that still holds its
reservation, a CAS and an AMO are performed like a write, and on a line with copies
they always open a transaction, because the pass that opens it cannot know the
result. The model chooses freely whether the atomic writes. One that writes nothing
(a CAS that does not match, or a poisoned word) sends UPDATEs that change no byte, or
a BCAST_INVAL, and its response still waits for the count to reach zero. The
transaction sends no flit until the data path has returned the atomic's value. We
need no step for that return, because the model lets every send wait behind any
number of other steps, so crossing cleanups can already bring a BCAST_INVAL's count
to zero before the first flit leaves. Reservations are cleared as in the table: a
write clears every reservation on the line, as do a CAS that writes and every AMO,
while a poisoned SC clears only its own.

Once the slice performs a write or atomic, its kind no longer matters. The slice
checks the kind against the core's record at that point and then marks the core's
request as performed, and the response carries no kind. A CAS and an AMO that both
write then share their states until they complete.

With ``RESERVATIONS`` off, LL sets no reservation and every SC succeeds (it still
may write nothing). This covers every outcome that the reservation table allows,
because a failed SC only returns a response, as an LL does. The clearing rules and
the SC check below are then not exercised.

Data is abstracted as an age per copy. A copy in an L1 or in a line response is
current, behind (older than a write that is performed but not yet acknowledged) or
stale (older than an acknowledged write). A write makes every current copy behind,
its acknowledgment makes every behind copy stale, and an UPDATE brings a behind copy
back to current. A Pending line counts the acknowledgments since its latest waiting
read was issued, so a fill may be stale only if an acknowledgment came after that
read. A write acknowledgment is counted when the slice sends it, which is stronger
than when the writer receives it.

The properties are:

- The directory count equals the registrations. A registration is a Valid copy, a
  line response in flight that its L1 will keep or clean up (one older than the
  line's recorded FULL_INVAL epoch is not counted), or a plain cleanup in flight.
  In mode 0 each L1's pointer count equals its own registrations. While an INVAL or
  BCAST_INVAL is open the directory is empty and the expected count equals the
  registrations, and while a FULL_INVAL is open the expected count equals the
  flagged cleanups still to come. A bad entry is not checked, but the expected
  count of an open transaction on its line still is.
- Every write or atomic has exactly one request or response on its way, and every
  Pending line has exactly one read or line response on its way.
- The slice performs a write or atomic with the kind that its core issued, and a
  core receives a response only to a request that was performed.
- With reservations on, an SC finds its reservation exactly when its LL still
  stands (see below).
- An ack, cleanup or response that no state expects is an error, so every answer
  retires exactly one count.
- A Valid copy is never stale, and a fill never returns data older than a write
  acknowledged before the read was issued.
- One FULL_INVAL at a time, the slot is held only while no FULL_INVAL is open,
  a pass waits in the FULL_INVAL class only while the slot is taken, and a waiting
  fill has its victim's transaction open.
- From every reachable state the system returns to quiescence (no request
  outstanding, nothing in flight, no transaction open, no pass waiting for the
  FULL_INVAL slot) without new work from the cores.

The last property is checked with deadlock detection. A rule lets the cores stop
issuing for the rest of the episode in any state, and then only the protocol moves.
Every protocol rule retires a message, a waiter, a pending send or a hold and creates
only items of a lower rank (a request or waiter makes sends and responses, a send
makes a coherence request, a coherence request or response makes an answer). The
other rules can fire only once per item: a waiter enters the FULL_INVAL class or
evicts its victim, a Pending line moves to a newer read, or a parity fault strikes
(at most as often as the configuration allows). A drain therefore ends, and a state
where it ends that is not quiescent is reported as a deadlock. A request stuck
for ever fails in this way even though the cores could still issue work. We used to
check the same property with a rumur liveness statement, but its fixed-point pass over
the stored states took three quarters of the run time at 3/2/2 and did not fit at
the larger sizes.

The SC check compares the reservation table with a ghost that never reads it. For
each L1 the ghost holds the line of its last LL. The line is dropped when the slice
performs a WR, an AMO (also one that writes nothing), a CAS that writes or an SC
that writes on that line, when the line is evicted, and when the same L1 performs
any SC.
When the slice decides an SC, it must find a reservation on the SC's line if and
only if the ghost still holds that line. Both directions are checked, because the
specification lets an SC fail with a standing reservation in two cases only. A
poisoned word makes it fail after the lookup, which the model's choice of whether
an atomic writes stands for, and a full table cannot occur at one entry per L1.
In a correct model the ghost equals the table in every state, so it adds no states.

To see that the check can fail, we planted one bug at a time in a copy of the
``2_2_1_atomics`` model under ``build/``. Each run stopped with an error within a
second:

.. list-table::
   :header-rows: 1

   * - Planted bug
     - Error
     - States
     - Trace
   * - A performed write clears no reservation of other L1s
     - SC finds a reservation without a standing LL
     - 3,980
     - L1 0 LL, then L1 1 WR of the line, then L1 0 SC
   * - Every clear empties the whole table
     - SC finds no reservation although its LL stands
     - 5,010
     - L1 0 LL of one line, L1 1 WR of the other, then L1 0 SC
   * - An eviction leaves its line's reservations
     - SC finds a reservation without a standing LL
     - 5,494
     - LL, eviction of the line, SC
   * - An AMO clears reservations only when it writes
     - SC finds a reservation without a standing LL
     - 9,351
     - L1 1 LL, then a poisoned AMO of L1 0 on the line, then L1 1 SC

To bound the state space the cores issue work in episodes. Between two quiescent
states at most two events (reads that miss, writes, atomics, drops and evictions on
their own) are started in total. Everything they cause, including the victim
evictions of misses, runs with no limit, as do the parity faults up to their number.
Quiescence starts
the next episode with the L1 copies, directory and reservations carried over.

DMA agent
---------

With ``DMA_ON`` the message model gains a DMA agent beside the L1s. It issues
reads and writes of whole lines with one AWID and follows the DMA slave port of
the interface document as far as the protocol sees it. The constant is off in
every configuration that ran before. With the agent in the model, ``3_2_2``
still stores 1,154,066 states, and the other earlier configurations were not
run again.

A DMA read is accepted and reaches the slice in one step. It is then performed
like a read that registers no sharer: it waits behind the line's waiters, its
open transaction or a FULL_INVAL like any request, and may miss and evict a
victim. Its data leaves with the line's age at that point, and the agent takes
it in a later step. A DMA write is performed like a write of the whole line. It
empties the directory entry and opens an invalidation of every copy, an INVAL
to each L1 with a pointer in mode 0 (once per L1, as for an eviction) or a
BCAST_INVAL in mode 1, and the line stays in the slice. Its B is sent when the
last cleanup has been counted, or at once when the line has no copies. The next
write of the AWID enters a slice only after every earlier write of the ID in
that slice has completed. The agent takes B responses in order.

The data property covers DMA operations. A DMA read counts the writes
acknowledged (L1 writes) or completed (DMA writes) after its AR, and the data it
returns must not be older than any write completed before the AR. A DMA write's
B counts as the acknowledgment of its write, so a Valid L1 copy older than a
written line whose B has left fails the Valid-copy check.

Message passing is checked within an episode. The first DMA write of an episode
names the data line and a later write of the other line the flag. A copy, held
or in flight, is fresh when its read was performed after the episode's DMA write
of its line. An L1 has seen the new flag when it takes a fresh fill of the flag
or its core reads a fresh Valid copy of it. From then on it must not hold a
Valid copy of the data line that is not fresh, and a read of the data line that
its core issues or joins must be served by a fresh fill. L1 copies carried over
from earlier episodes give the old data.

With ``HOME_PER_LINE`` each line is homed in a slice of its own, so at two
lines the flag lives in a second slice. The second slice is the same line
machinery as the first, and the interconnect keeps its obligation: a write is
not sent to another slice while an earlier write of its ID waits for its B. A
miss then finds no victim among the modelled lines, and the eviction on its own
stands for every miss to a line outside the model. The FULL_INVAL slot and the
epoch stay shared between the two slices. That is exact with one parity fault
per run, and the two-home configuration runs without one.

To show that the checks can fail, we planted four bugs in scratch copies of the
model (never in the model itself) and ran them with the settings of the DMA
configurations and one parity fault. Each failed within 12,000 states.

.. list-table::
   :header-rows: 1

   * - Planted bug
     - Homes
     - Failing check
   * - The B and its acknowledgment leave when the invalidation is opened
     - two
     - Valid copy never older than an acknowledged write (147 states)
   * - The B leaves when the invalidation is opened, and the last cleanup is
       still counted as the acknowledgment
     - one and two
     - Message passing, an L1 holds old data after the new flag (8,796 and
       11,580 states)
   * - A DMA write leaves the copies and the directory alone
     - one and two
     - Valid copy never older than an acknowledged write (151 and 147
       states)
   * - The interconnect sends the flag's write before the data's B
     - two
     - Message passing (6,204 states)

For the second bug at two homes, L1 A reads the data line in one episode and
the flag line's read is issued in the next. The DMA agent writes the data line,
whose INVAL to A is still on its way when the B leaves, then the flag, which
has no copies and completes at once. A's read of the flag is performed and
returns the new flag while A still holds the old data.

Symmetry
--------

L1 ids and lines are rumur scalarsets, so states that differ only by a renaming of
L1s or of lines are stored once (rumur's heuristic reduction, its default). The
reduction is sound because the model uses an id only as an array index or in a test
for equality, which rumur enforces for scalarsets. Three parts of the protocol could
break it and are written so that they do not:

- The threshold compares the sharer count and never an id.
- The directory holds one pointer count per L1 instead of four pointer slots, so
  the order of the slots is not part of the state. The request engine sends to the
  pointers of an entry on separate channels, so their order has no effect on the
  protocol.
- The wait queues and the FULL_INVAL class keep their order by position and hold the
  ids as values, which rumur renames with the rest of the state.

The heuristic reduction sorts one scalarset after the other, each by comparing
the state in declaration order. It finds one representative per class only when
the first sort does not depend on how the other scalarset is named. We therefore
declare lines first and the slice as the first variable, with the directory count,
mode, wait count, fill victim and transaction kind ahead of every field that names
an L1, and rumur is told to keep fields in declaration order
(``--reorder-fields off``). Lines are then sorted on what a renaming of L1s leaves
alone, and L1s are sorted on a state whose lines are already in place. On a
3/2/2 run without parity fault and with one-deep coherence request channels this
stored 124,598 states, against 144,526 with L1s sorted first and 122,443 with
rumur's exhaustive reduction, which tries every renaming and took twice as long.

Every field that is not in use is undefined (an empty channel slot, a closed
transaction, an Invalid L1 line, a released reservation or its ghost, an empty
hold), so equal states compare equal. A bad directory entry is cleared when the
fault strikes, since nothing reads its sharers before the FULL_INVAL.

As a check we ran 2/2/1 with one parity fault by hand, with and without the
reduction. Both runs passed, with 88,828 and 337,866 states, which is close to the
factor of four that two L1s and two lines allow.

Pipeline model
--------------

The pipeline model runs one set of two ways with three lines, two miss tracker
entries, one write-back entry, one coherence table entry and a wait buffer of two.
Each clock edge moves every stage at once. P3 writes the tag array and allocates
table entries, P2 decides with the correction for the op in P3, P1 compares tags
after the P3 write of the same cycle and looks up the table locks as registered,
and P0 picks a fill, then the oldest woken waiter, then a new request. The
environment starts at most one event per clock edge: a new request, a memory
return, a write-back completion or a coherence completion. The event takes effect
at that edge. A step of the model is one clock edge together with the event before
it, if any, so the state between an event and its edge is never stored.

Requests are reads and writes. A read that misses allocates a miss entry, a victim
way and, if the victim needs it, the write-back entry and the coherence entry for
the victim's invalidation. A write that hits a shared line opens a coherence
transaction. A write that misses allocates the miss and waits for the fill. The
wait buffer keeps each request's age (its rank among live requests), its wait class
(line, miss entry, write-back entry, coherence entry, way of the set, hold of a
way) and whether it is woken. Every wake-up rule of the design is present: the
line lock release, the waiter that leaves, the freed entry or way held for the
woken waiter, the pass-on of a hold that the woken waiter did not take, and the
end of the hold that a write waits for.

The checks are: no two valid ways hold one line, no miss for a present line, no two
misses or transactions for one line, no entry or way allocated twice, same-line
requests performed in arrival order, and that the pipeline drains. A hit on a way
that does not hold the line, a merge into a miss that cannot take it and a
coherence or write-back entry taken twice are errors as well.

Draining is checked as in the message model. A rule lets new requests stop in any
state, after which only the pipeline and the environment's completions move, and a
second rule lets them arrive again once the pipeline, the wait buffer and every
table are empty. A state in which nothing can move and something is still held is
reported as a deadlock, and so is a state whose only moves lead back to itself
(see below). Unlike the message model, the pipeline model has no ranking argument
that a drain ends, so a request that replays for ever in a cycle of several states
would not be reported. The stop flag doubles the state space, which is why
the drain is checked only at two live requests (see below). We first kept the rumur
liveness statement (the pipeline can always return to empty), but its pass proved
about a hundred states per second on the two-request configuration and was
stopped.

Lines, ways and wait buffer slots are rumur scalarsets. The model picks the first
free slot, and a free slot is referred to by nothing, so any free slot does. It
picks the first invalid unreserved way as the victim, and such a way holds no data,
no hold and no reservation, so again any of them does. The LRU bit is a way, and
it is forgotten (undefined) while a way is invalid and unreserved, because the next
victim is then that way and the miss that takes it writes the bit again. Miss
tracker entries stay a plain range, because the fill pass and the entry choice
take the lowest-numbered entry among entries that are not interchangeable (one may
be held for a woken waiter), and renaming them would check a different choice.

Requester classes and way masks
-------------------------------

With ``CLASS_N`` at 2 the pipeline model adds way partitioning. Every request
arrives with one of two classes, and each class has a mask of one way or of both
ways, so the masks of the two classes may be equal, overlap or be disjoint. The
op in P0 reads the mask of its class and carries it to P1 and P2. P1 takes the
first and second choice only among the ways of that mask that are not locked,
invalid ways first. A way is locked while a fill is coming into it, while its
line has an open write transaction, and for ``WPASS_CYCLES`` clock edges after a
write hit leaves P3 (the write pass). P2 checks the choice again against the
registered locks and the op directly ahead, including a write hit ahead on the
same way.

A WAY_MASK write is an environment event that takes a class and a new mask. The
register changes at that edge, so the op then in P0 still carries the old mask.
The write pulse follows one edge later. It cancels every way hold, wakes every
way waiter and counts as a way event for the ops in P1 and P2. With
``MASK_WRITES`` the write can come at any edge, and with ``MASK_WRITES_IDLE``
only while the slice is empty, which sets up the masks for the traffic that
follows without the cost of writes under traffic.

A way is released when its last lock ends: a fill, the retirement of a coherence
entry (also a victim invalidation) and the end of a write pass. The released way
goes to the oldest way waiter whose mask holds it and that holds no way yet, and
is held for it. The owner keeps its hold while it parks for a miss entry, the
write-back entry or the coherence entry. A hold that its owner does not take
otherwise goes into a hand-off register at the owner's P2 edge. For one cycle
the way is then out of reach, so no miss takes it and no write in P2 locks it,
and at the next edge it is released by the same rule. The giver is passed over
there unless no other waiter can use the way. A park in the way class is woken
at once if a way event of its mask or a mask pulse came while it was in P1 or
P2, and also if the mask it chose with is no longer the mask of its class. When
the oldest woken waiter is a way waiter or owns a way hold, P0 takes nothing
(except fills) until no write is left in P1 to P3 and no write pass is running.

A write hit locks its way when it starts a write pass (every write hit, once
``WPASS_CYCLES`` is set) or opens a transaction (a write to a shared line). A
write that would open a transaction in a way held for another waiter, or in
the way in the hand-off register, parks in the hold class instead, keyed by
its line and the way it hit. A write that only starts a write pass is not
checked, as in the RTL, because the stop at P0 drains write passes. The
owner of the hold writes its own way as usual. A hold waiter is woken at the
first edge after which its way is neither held nor in hand-off. This is a level
taken from the state after the edge, so it needs no record of the releases
during the write's flight, and a hold that ended before the park was recorded
wakes the write at once. It keeps its place among the requests of its line, so
younger ones wait behind it.

A hit whose line the op directly ahead has just evicted is a miss in P2. If the
eviction opened an invalidation of the line, the request parks in the line
class and replays when the invalidation completes. Otherwise it goes on as a
miss with the first and second choice that P1 made among the ways of its own
mask, or parks for a way of its mask like any other miss. P1 therefore makes
the victim choice for hits as well, and we keep it only when the op then in P2
evicts the hit way.

The RTL raises and moves holds with registers that the model partly leaves
out. The table follows one release of each kind, in RTL cycles.

.. list-table::
   :header-rows: 1

   * - Release
     - Hold in the RTL
     - Hold in the model
     - Why the model may differ
   * - Coherence entry retires in cycle t
     - Way free for P1 from t + 1, hold from t + 2
     - Entry, lock and hold change together in t + 1
     - The RTL's P2 in t + 1 acts on the lookup that P1 made in t, which
       still shows the lock, so it parks and is woken at once. The model's P2
       repeats the lookup against the tables, so it needs the hold a cycle
       sooner. In both, the first P2 that sees the way free also sees the
       hold.
   * - Write pass reported done in its last cycle t
     - Hold from t + 1
     - Hold from t + 1
     - None. A write in P2 in cycle t sees no hold in either and may start a
       new pass, which is the loss that the bound allows for.
   * - Fill reported as it enters P1 in cycle t
     - Hold from t + 2, while the fill is in P3
     - Hold from t + 3, after the fill has left P3
     - The way stays reserved, and the filled line stays out of the tag
       array, until the fill leaves P3, so no P2 can see the difference.
   * - Owner's replay leaves P2 in cycle t without taking its way
     - Outcome register in t + 1, hand-off register in t + 2, new hold from
       t + 3
     - Hand-off register in t + 1, new hold from t + 2
     - The model has no outcome register. The way is out of reach throughout
       in both, so the new owner only replays a cycle sooner.

The missing outcome register also moves every park record a cycle earlier, and
the model checks a park against the way events of its own edge and of its
flight through P1 and P2. A parker woken by such an event replays without a
hold, where the RTL lets it claim the released way. A hold waiter that is woken
may enter P0 in the same cycle. With two ways the third release of one set in
a cycle, which the RTL wakes without a hold, cannot occur.

The model makes one choice that the design text does not, and has two
switches of its own:

- A way that is still locked is not handed on. Handing it on made two way
  waiters pass a way back and forth until its fill, each replay counting as a
  lost way. The RTL does hand such a way on, and a holder that parks for its
  way again and is woken in the same outcome keeps its hold there. The model
  never reaches that outcome, so that rule is checked by the top-level tests
  and the ingress unit testbench and not here.
- ``WRITE_UPDATES`` off turns off the transaction of a write to a shared line,
  so that a write hit is a write pass only. The ``classes`` configuration runs
  this way to stay within the time limit.
- ``REPARK_CHECK`` turns the bound on lost ways off, which also keeps the loss
  count out of the state. Every configuration now runs with it on.

The checks added are these.

- A victim lies in the mask its op chose with, and it is not reserved, not
  locked by a write pass or a transaction and not held for a waiter.
- A held way is held for one waiter whose current mask holds it, and that waiter
  is woken, replaying or parked for a table entry. The edge between a mask write
  and its pulse is skipped.
- No miss sleeps in the way class while a way of its mask is unlocked, not
  held and not in hand-off, unless the op in P3 is taking that way or writing
  to it. The edge between a mask write and its pulse is skipped.
- No write sleeps in the hold class while its way is neither held nor in
  hand-off.
- A replay that parks in the way class again although it owns a way hold, or
  although it waited for a way before and owns a table entry hold, has lost what
  it was given. More than ``REPARK_BOUND`` (2) such losses for one waiter is an
  error, and a mask write starts the count again.

``tiny_drain`` and ``updates`` also pass at bound 1, with the same states, so no
waiter loses twice there. At bound 0 both fail (643,801 and 659,816 states). In
the trace a read whose line the miss ahead evicts becomes a miss. Its one
candidate is the way just taken, because a transaction locks the other, so it
parks for a way. That transaction completes at the same edge, which wakes the
read at once but gives it no hold. It then parks for the write-back entry, and a
younger write to the line in the free way opens a transaction before the read
returns with the entry. The claim of the RTL would have given it a hold there.

``classes`` fails at bound 1 (4,397,844 states, 49 steps), so it needs the
bound of 2. A class-0 read whose mask holds way 1 only waits for a miss entry,
having waited for a way before. The fill that frees the entry also releases
way 1, but the read is not in the way class, so nobody gets a hold, and a
younger write to the filled line passes P2 at that edge and starts a pass on
way 1. The read finds the pass and parks for a way, its first loss. The end
of the pass wakes it without a hold, it parks for the write-back entry, and
another younger write to the same line starts a pass while it waits, which
is the second loss. The first loss follows the design's rules as they are. The
second would not happen with the claim, which would have given the read a
hold that it keeps while it waits for the entry, and the second write would
have parked in the hold class. Bound 1 was not run for ``tiny``.

To see each rule matter, we took it out of a scratch copy of the model and ran
the configuration named in the table.

.. list-table::
   :header-rows: 1

   * - Rule taken out
     - Configuration
     - Failing check
     - States
     - Trace
   * - A released way goes only to a waiter whose mask holds it
     - ``classes``
     - A held way is held for a waiter whose mask holds it
     - 520,338
     - Class 1 has way 1 only. A class-1 read misses while way 1 waits for a
       fill and way 0 runs a write pass. The pass ends and way 0 is held for
       the class-1 read.
   * - The oldest woken way waiter stops new writes at P0
     - ``classes``
     - A way waiter loses its way without bound
     - 945,675
     - One class with both ways. A read misses while way 0 waits for a fill
       and way 1 runs a write pass on line A. A write to A enters P0 as the
       pass ends, and the read, woken with way 1 held, enters right behind it.
       The write's new pass locks way 1 before the read's P2, and the read
       parks again. The next write to A does the same.
   * - The owner keeps its way hold while it parks for a table entry
     - ``classes``
     - A way waiter loses its way without bound
     - 4,452,108
     - A write miss holds way 0 and finds the write-back entry busy. It parks
       for the entry and drops the way. A younger write to the line in way 0
       is not stopped, since the waiter no longer owns a way hold, and its
       write pass locks way 0. The waiter is woken with the entry held, finds
       way 0 locked and parks for a way again, and this repeats (82 steps).
   * - A write that would open a transaction in a way held for another
       waiter parks in the hold class
     - ``tiny_drain``
     - A way waiter loses its way without bound
     - 661,023
     - Case 7 below, in 32 steps.
   * - A hit whose line the op ahead has just evicted is a miss (taken out,
       it parks for a way as the old text had it)
     - ``tiny_drain``
     - No way waiter sleeps while a way of its mask is free
     - 31,584
     - A read of B misses and takes way 1, whose line A is dirty and has no
       sharer, while way 0 holds C with a sharer. A read of A right behind it
       hits way 1 in P1 and parks for a way in P2, with way 0 free beside it
       (18 steps). ``classes`` fails the same check after 122,048 states.
   * - That miss first waits for the invalidation that the eviction opened
     - ``tiny_drain``
     - Two transactions or misses for one line
     - 84,437
     - A read of B misses and takes way 0, whose line A has a sharer, so its
       miss opens the invalidation of A. A read of A right behind it becomes a
       miss in P2 and allocates a miss entry for A while that invalidation is
       open (19 steps).

The first two rules were taken out of an earlier version of the bound that
counted only losses of a way hold (bound 1), and the third of the version
before the hold class (bound 2). The final model with these three taken out
was not run. The last three rows were run on the final model. Taken out of
``classes``, which has write passes but no write transactions, the hold rule
is not missed (4,660,602 states, pass). There the stop at P0 already keeps new
writes back while a way waiter is woken, and a pass that slipped in before
the stop ends on its own, so in the model the rule matters only for
transactions.

Taking out the wake of a park whose mask has changed gave no counterexample,
but that run is not complete. With mask writes at any edge, two classes, two
live requests and no write passes, it stopped at our ten-minute limit for
scratch runs. By reading, we expect none. A mask write moves the register one
edge before its pulse, so every op that chose with the old mask is in P1 or P2
at the pulse, and the pulse already counts as a way event for it. The compare
matters only if the RTL puts the pulse a cycle later than the design text
says.

Counterexamples in the partitioning rules
-----------------------------------------

The model found two cases that the design text did not cover. The
specification now has a rule for each, the model follows it, and every
configuration passes with it. Each case must become a directed test.

6. A hit parks for a way outside its mask and sleeps for ever (deadlock). Class
   0 has way 1 only and class 1 way 0 only, way 0 is invalid, and way 1 holds
   line A with a sharer. A class-0 read of line B misses and takes way 1 as its
   victim. A class-1 read of A directly behind it hits way 1 in P1, sees the
   victim ahead in P2 and parks in the way class. The victim invalidation and
   the fill of B release way 1, which goes only to waiters whose mask holds way
   1, so the class-1 read is never woken. Way 0 is free all along, but nothing
   releases it.

   The specification now makes a hit whose line the op directly ahead has just
   evicted a miss in P2 (Felling-L2 slice design, Victim choice). The
   class-1 read waits in the line class for the invalidation of A, then
   misses and takes way 0, the one way of its own mask. Had A no sharer, it
   would take way 0 at once. The model first let such a hit replay at once,
   and that choice is gone.
7. A way waiter loses its held way to younger writes for ever (one class with
   both ways, 32 steps). The write stop at P0 waits for the
   writes ahead of the waiter but not for the transaction that a write to a
   shared line opens, and it ends when the waiter enters P0.

   a. Way 1 waits for the fill of line B, and way 0 holds line A with a sharer.
      A write to A opens an UPDATE, and a read of line C that misses finds way
      0 locked by it and parks for a way.
   b. A second write to A arrives. The UPDATE completes while that write is in
      P1, so way 0 is held for the C read, which waits at P0 for the write.
   c. The write saw no lock in P1 and opens a new UPDATE. The C read then
      enters P0, finds way 0 locked, parks again and drops its hold.
   d. A third write to A arrives while the C read is in flight and is not
      stopped. The UPDATE completes while it is in P1, and steps b and c
      repeat.

   The design text then said that a transaction on the line of a held way is
   opened only by a write older than the waiter, but these writes are younger.
   They were neither stopped, because the waiter was parked or in flight when
   they entered, nor line waiters, because the lock was gone by their P1. An
   earlier version of the bound found the same case with two classes and write
   passes (the ``classes`` settings with write transactions on, 26 steps).
   Partitioning makes it worse, because a one-way class has no other way to
   take, but the case does not need it. The model before partitioning did not
   find it because it did not lock a way for a transaction of its line and let
   the miss wait for the coherence entry instead.

   The specification now makes such a write respect the hold (Felling-L2
   slice design, Write passes and transactions of resident lines). In step c
   the second write finds way 0 held for the C read and parks in the hold
   class rather than open an UPDATE. The C read takes way 0 and evicts A,
   which opens the invalidation of A and ends the hold, so the write is woken.
   It now misses, waits as a line waiter for the invalidation and fetches A
   again. The trace above is what ``tiny_drain`` reports with the hold rule
   taken out.

What the models leave out
-------------------------

The message model leaves out:

- The reservation table at three or more L1s. The ``3_2_2_atomics`` configuration
  runs plain writes, LL, SC, CAS and AMO at three L1s, two lines and threshold two
  with ``RESERVATIONS`` off, so every SC succeeds and no reservation is kept (see
  above). With reservations and one-deep coherence request channels the same
  configuration had 6,261,857 states and took 475 s on two threads, in a run by hand
  before the step for an atomic's value was dropped and the symmetry order was
  changed. Without reservations and with two-deep channels it has 552,323 states.
  We put most of the difference down to the reservations, which outlive their
  episode, so every quiescent state comes in a version for each way the three L1s
  can hold one. The ``2_2_1_atomics`` configuration keeps the reservations and the
  SC check at two L1s, two lines and threshold one, so both UPDATE and BCAST_INVAL
  transactions carry atomics there.
- Atomics together with the parity fault at three L1s. With one fault,
  ``3_2_2_atomics`` had 4,369,738 states and took 233 s on two threads in a run by
  hand, too close to the limit. ``2_2_1_atomics`` runs with one parity fault.
- The parity fault at 3/3/3 and 4/2/2, which also run with one-deep coherence request
  channels.
- A second parity fault at 3/2/2. There the fault strikes once, at any time, also
  under an open transaction. With two faults the state space grew past five
  minutes. The ``2_3_1_parity`` configuration (two L1s, three lines, threshold one)
  lets the fault strike twice, but only on a line without an open transaction
  (``FAULT_UNDER_TXN``). It covers a second bad entry waiting in the FULL_INVAL
  class and a miss that finds its victim bad while the slot is taken, which needs
  three lines (one under FULL_INVAL, the bad victim and the missing line).
- Runs with more than two events started between quiescent states, and the
  threshold register changing at run time.
- The reservation table filling up, because it has one entry per L1 at these sizes.
- The pipeline, so a request is performed in one step and the cleanup check at P2
  is not needed. The data-path clear of reservations and the same-line hold of
  atomics are pipeline timing and are left out with it.
- Data values, which are replaced by the ages above. The ages saturate at one
  acknowledged write, so a read that waited through an acknowledgment is not checked.
- A victim without copies and a good entry, which a miss evicts at once. Such an
  eviction is covered by the eviction on its own.
- In the DMA configurations, the parity fault, a second event of the L1s per
  episode beside the agent's two, and two-deep coherence request channels. With
  one parity fault ``3_2_2_dma`` was still running after 300 s on two threads
  with 3.66 million states, and with two L1 events per episode it had 2.04
  million states after 152 s with the queue still growing, so we stopped it. Message passing needs only one L1 event (the read
  of the flag), because the old data comes from an earlier episode, but a read
  of the data line that misses after the new flag, and an L1 write racing a
  DMA operation in the same episode as another L1 event, are not reached.
- The DMA port's own parts: bursts, byte strobes and partial writes, the read
  and write buffers, the B queue, refused bursts, more than one AWID, per-ARID
  order and more than one DMA read at a time. A DMA read that joins a miss and
  a whole-line write that installs its line without a read are not told apart
  from other misses, because the model has no miss tracker and no memory.

The pipeline model leaves out the data banks and the read-modify-write timing
(rule 6), cleanups as pipeline operations, atomics, DMA writes, scrubs, the
response credits and more than one set. Its write pass is two clock edges long,
not nine cycles, so passes overlap only when writes leave P3 on consecutive
edges, and flush operations, their kept ways and the FULL_INVAL class are not in
it. The outcome register and the claim of a way released during a park are left
out as well (see Requester classes and way masks). It runs in four
configurations, each with the bound on lost ways:

- ``tiny`` allows three live requests (at the door, in the pipeline or in the wait
  buffer) and checks the invariants and deadlock, but not that the pipeline
  drains. With the drain check it had 3,450,491 states and took 261 s on two
  threads in a run by hand before the hold class was added, too close to the
  limit.
- ``tiny_drain`` adds the drain check and allows two live requests. It leaves out
  a full wait buffer with a request waiting at the door, and any case that needs
  three requests at once. Every pipeline counterexample below needs only two.
- ``classes`` has two classes, masks written while the slice is empty, write
  passes and two live requests, without the drain check and without write
  transactions. It leaves out mask writes under traffic, a third live request,
  and any case with two way waiters on different missing lines, which needs
  four lines. Before the hold class, with mask writes at any edge and the
  drain check it had more than 5.2 million states when it was stopped after
  600 s, and with three live requests it had 1.2 million states after 54 s
  with 390,000 still queued, so we stopped it. With write transactions on, the
  final model had 4.86 million states after 300 s with about 190,000 still
  queued, and it was stopped. Run again by hand without the limit, it passed
  with 5,931,879 states in 334 s.
- ``updates`` is ``tiny_drain`` with write passes beside the write
  transactions, so both kinds of lock meet the hold rule under the drain
  check. Write transactions at two classes are left out with ``classes``.

Deadlock detection in the pipeline model reports a stuttering state, one whose
only moves lead back to itself, and not only a state with no move at all. We need
this because a request waiting at the door of a full wait buffer keeps the clock
running without changing the state, so a state with no move at all never appears
in ``tiny``. Before way partitioning, with ``SAME_EDGE_WAKE`` off and stuck
states only, ``tiny`` passed with 2,028,780 states, and with stuttering states
it reported the deadlock of case 5 (131,190 states).

Before these changes, the unbounded model had stored 10.5 million states after 214 s
on two threads with 1.2 million still queued, and ``make model`` ran it only to a
depth of 28 steps (14 cycles after reset).

Decisions
---------

The plan leaves these points open. The models take the following choices, and the
specification should state them.

- An INVAL is sent once per distinct pointer, not once per pointer. A duplicate
  registration is answered by its own cleanup, which is already in flight.
- A coherence table entry completes only when its count is zero and all its
  messages have been sent. A BCAST_INVAL can reach a zero count through crossing
  cleanups before its last message leaves.
- An SC waits for the line like every other request, and fails only when it is
  performed. Deciding it at arrival would break arrival order.
- An eviction of a line whose entry has a parity error opens the FULL_INVAL, and the
  line is invalid when it completes.
- A fill reads its target list in its own P3, so a read may still merge while the
  fill is in P0 or P1.
- P2 repeats the whole lock lookup against the registered tables and does not trust
  the lock bit from P1, because a lock can be released between the two stages.
- A hit whose line the op directly ahead has just evicted is a miss in P2. It
  first waits in the line class when the eviction opened an invalidation of its
  line (case 6).
- A write that would open a transaction in a way held for another waiter parks
  in the hold class until no waiter holds the way (case 7).
- A write that misses allocates the miss entry and parks on the line lock, and it
  replays as a hit after the fill.
- A new request parks directly behind a parked waiter or an in-flight replay of its
  line, but not behind a new request of the line still in the pipeline. That one is
  ordered by the P2 checks.
- Only the oldest waiter of a line with a bad entry enters the FULL_INVAL class.
  Younger requests of the line stay behind it in line order, so the class holds at
  most one pass per line and one per eviction.
- A woken pass that no longer needs the FULL_INVAL slot passes the hold on, like a
  freed table entry. A miss that now picks another victim does so, and so does a
  flush whose line a FULL_INVAL opened by the line's own request has repaired in the
  meantime.
- An atomic that writes nothing acknowledges no write. Its transaction refreshes no
  copy and makes none older, and its response still waits for the count.

Where the RTL takes another choice
----------------------------------

The RTL differs from the models on four of these points. Each difference keeps the
protocol safe by the argument given, but the models have not been run with it.

- The request engine sends INVAL once per pointer, duplicates included. The extra
  flit reaches an L1 that is already Invalid or marked drop-on-fill, which ignores
  it, so the cleanup count is unchanged.
- A transaction completes as soon as its count reaches zero, and invalidation flits
  not yet sent are dropped. A flit that is already on its way can reach an L1 that
  has read the line again since. That L1 invalidates and sends a plain cleanup,
  which retires its newer registration like any drop (test_late_inval_newer_copy).
- The miss tracker stops taking reader targets two cycles before it offers the fill,
  rather than at the fill's P3. A read that comes later waits on the line and is
  served as a hit after the fill.
- P2 uses the lookups of P1, corrected for the operation directly ahead. A lock
  released between P1 and P2 makes the operation park, and the ingress checks every
  parking operation against the releases from its P0 to one cycle after its P2, so
  it is woken at once.

Counterexamples and the rules they led to
-----------------------------------------

Each case below was found by a model, fixed in the rules, and must become a directed
test. In the pipeline model the constants ``VICTIM_STATE_CHECK``,
``REPLAY_ORDER_CHECK`` and ``SAME_EDGE_WAKE`` switch off the rules of cases 2, 4
and 5 to reproduce them. With each switched off, and with the P2 target check of
case 3 undone by hand, ``tiny_drain`` reports the case again: case 2 as a
coherence entry taken twice (324,179 states), case 3 as a merge into a miss that
cannot take it (8,587), case 4 as requests performed out of order (37,925) and
case 5 as a way waiter asleep beside a free way (1,437). Before way
partitioning brought that check, case 5 showed as a deadlock.

1. A read joins a fill that a FULL_INVAL has already wiped (message model, two L1s
   and one line). L1 B reads, and its line response leaves with epoch 0. A request
   from A finds a parity error, and the FULL_INVAL with epoch 1 reaches B while B is
   Pending, so B records the epoch and answers. The FULL_INVAL completes with an
   empty directory, and a write from A then completes at once because the count is
   zero. B's core reads the line, joins the Pending line and receives the old fill,
   which is older than the acknowledged write. Rule: a Pending line that answers a
   FULL_INVAL also takes the drop-on-fill mark, so a read issued after it waits for
   a new read.
2. A miss evicts a line that the op directly ahead has just made shared (pipeline
   model). A read hit on line 0 is in P3 and registers a sharer in way 1, while a
   read miss to line 1 in P2 chose way 1 as its victim from the P1 directory, which
   had no sharers. The miss needs no invalidation by its own view and the coherence
   entry it finds is already taken, so the victim would be dropped with a live copy.
   A write hit ahead sets the dirty bit in the same way and loses the write-back.
   Rule: P2 applies the directory and dirty update of the op directly ahead to its
   victim before it decides whether the victim needs a write-back or an
   invalidation.
3. Two reads merge into one miss entry in consecutive cycles and overflow its target
   list (pipeline model). The first merge is in P3 when the second decides in P2
   from the registered target count. Rule: P2 counts a merge by the op directly
   ahead when it checks the target list.
4. A younger read overtakes an older woken waiter of its line (pipeline model). Read
   A parks behind a coherence transaction on line 1, and read B to line 1 enters the
   pipeline right after it. The transaction completes and wakes A, A leaves the
   buffer for its replay, and B in P2 no longer sees an older waiter and performs
   first. Rule: a waiter counts as a waiter of its line until its replay has passed
   P2, so a younger request of the line parks behind it.
5. A request parks in the cycle its resource is released and is never woken
   (pipeline model, deadlock). Both ways are reserved by fills, a read to line 1
   finds no victim in P1, and it parks for a way in P2 in the cycle when a fill in
   P3 frees one way. The fill's wake-up looks at the wait buffer as registered and
   does not see the new waiter, and a second read of line 1 then parks behind it for
   ever. Rule: a request that parks in the cycle a resource of its class (or the
   lock of its line) is released parks already woken.

The FULL_INVAL wait class, the FULL_INVAL opened by a miss for its victim and the
transactions of atomics that write nothing gave no counterexample in the
configurations below.

Results
-------

The table gives the configurations that ``make model`` runs, with the states, the
rules fired and the wall time of each run on two threads. They were measured in
one ``make model`` run on the shared 8-thread machine, with a load average below 2
during the run. Under heavier load
the times grow, and 3/3/3 is the one closest to the limit. In earlier runs 3/2/2
took 207 s at a load average near 50, with 1,608,732 states before the changes
above. A time past five minutes fails the target. The SC check left the states of
``2_2_1_atomics`` unchanged, and run alone it took 49 s against 47 s without the
check.

.. list-table::
   :header-rows: 1

   * - Model
     - Configuration
     - Limits
     - States
     - Rules fired
     - Time
     - Result
   * - fel_msg
     - 3_2_2
     - 3 L1s, 2 lines, threshold 2, one parity fault, two events per episode
     - 1,154,066
     - 4,721,005
     - 66 s
     - pass
   * - fel_msg
     - 2_2_1_atomics
     - 2 L1s, 2 lines, threshold 1, writes, LL, SC, CAS and AMO with
       reservations, one parity fault
     - 1,405,739
     - 4,661,338
     - 55 s
     - pass
   * - fel_msg
     - 3_2_2_atomics
     - 3 L1s, 2 lines, threshold 2, writes, LL, SC, CAS and AMO without
       reservations, no parity fault
     - 552,323
     - 2,164,531
     - 34 s
     - pass
   * - fel_msg
     - 2_3_1_parity
     - 2 L1s, 3 lines, threshold 1, two parity faults on unlocked lines
     - 966,732
     - 3,210,338
     - 49 s
     - pass
   * - fel_msg
     - 3_3_3
     - 3 L1s, 3 lines, threshold 3, no parity fault, one-deep coherence
       requests
     - 2,551,799
     - 9,410,187
     - 182 s
     - pass
   * - fel_msg
     - 4_2_2
     - 4 L1s, 2 lines, threshold 2, no parity fault, one-deep coherence
       requests
     - 836,482
     - 3,896,658
     - 74 s
     - pass
   * - fel_msg
     - 3_2_2_dma
     - 3 L1s, 2 lines, threshold 2, DMA agent with two events and one L1 event
       per episode, no parity fault, one-deep coherence requests
     - 479,116
     - 2,102,382
     - 50 s
     - pass
   * - fel_msg
     - 3_2_2_dma_two_homes
     - as 3_2_2_dma with each line homed in a slice of its own
     - 453,242
     - 1,995,607
     - 44 s
     - pass
   * - fel_pipe
     - tiny
     - 1 set, 2 ways, 3 lines, 2 miss entries, wait buffer 2, 3 live requests,
       at most 2 lost ways per waiter,
       no drain check
     - 1,763,731
     - 6,080,907
     - 163 s
     - pass
   * - fel_pipe
     - tiny_drain
     - as tiny with 2 live requests and the drain check
     - 766,915
     - 2,210,873
     - 45 s
     - pass
   * - fel_pipe
     - classes
     - as tiny with 2 classes, masks written when empty, 2-edge write passes,
       2 live requests, no write transactions, no drain check
     - 4,660,602
     - 13,327,140
     - 268 s
     - pass
   * - fel_pipe
     - updates
     - as tiny_drain with 2-edge write passes
     - 871,097
     - 2,552,204
     - 48 s
     - pass

Every passing run explores the whole state space. The two DMA configurations
were measured in a later run of their own targets, at a load average near 11.
The four pipeline configurations were measured with the hold class as the RTL
has it, one at a time through their own targets (``make model-fel_pipe-tiny``
and so on). ``tiny``, ``tiny_drain`` and ``updates`` ran while other work kept
the load average near 10, and ``classes`` at a load average near 3. ``classes``
is the run closest to the limit: at a load average near 10 it was stopped by
the five-minute limit, so ``make model`` can fail on a loaded machine.
