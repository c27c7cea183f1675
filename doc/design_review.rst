=============
Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the architecture description. They worked concrete
cases through it (operations meeting on the same state, full queues, errors
and resets in mid-operation) and recomputed its budgets. A second review
covered the changes made after the first, and a third covered the atomics
in the pipeline, the FULL_INVAL on a directory parity error, the scrub of
corrected words and the encoding of maintenance operations (rows 18 to
25). Rows 26 to 30 and row 40 come from measurements and tests of the
built slice. Row 31 is the wait bound of flush operations, and rows 32 to
39 come from the review of its design text. Row 41 is the flush completion
rule by flush-wait bits, and rows 42 to 46 come from the review of its
text. Rows 47 to 50 come from the review of the DMA port's plan, and rows
51 to 55 from a review of the DMA port's text in the interface and design
documents by a reviewer who had only the requirements and those two
documents. Rows 56 to 59 come from a second review of that text, rows 60
and 61 from building and testing the DMA units, and rows 62 to 65 from a
review of the text as the unit designers changed it. Rows 66 to 70 come
from the review of the plan for way partitioning, rows 71 to 81 from a
review of its interface and design text by a reviewer who had only the
requirements and that text, and rows 82 to 88 from a second such review of
the text as changed after the first. Rows 89 to 91 come from building and
testing way partitioning, and rows 92 and 93 from closing the DMA port's
wait bound and the layout's hold buffers. Rows 94 and 95 are the two cases
that the pipeline model found in way partitioning, and rows 96 to 102 come
from a review of the rule that closes the first of them, by a reviewer who
had only the requirements and the changed text. Row 103 comes from the
top-level tests of that rule. Row 104 is a whole flush that never ended
beside a class thrashing in its one way, and rows 105 to 109 come from a
review of its design text by a reviewer who had only the requirements, the
changed sections and the change. Row 110 was found by reasoning about the
hand-off register and then checked in the ingress unit test. Rows 111 to
114 come from a review of the write-wave slot change and the 25-place wait
buffer by a reviewer who had only the requirements, the changed sections
and the change. Rows 115 to 123 come from a review of the coherence
table's retirement in close order and the formatter's completion bypass,
by a reviewer who had only the requirements and the changed design text,
after the RTL of the change had been written.
Every finding below was fixed in the architecture, except rows 96, 100,
102, 107, 109, 111, 112 and 117, whose fix column says why not, and the
interface and design documents describe the fixed version. Rows 115, 118
and 120 to 123 found the text short of the RTL or of the interface, and
the fix is to the text. The state after each test is that of the last
``make test`` run, except in rows 41 to 46 and 104 to 114, which give the
state of the runs they name.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 32 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A Pending L1 answered a FULL_INVAL only after its fill arrived. With
       16 writes to the line filling the wait buffer, its read could not
       enter and the slice deadlocked.
     - high
     - Every L1 answers FULL_INVAL at once. An 8-bit epoch advances with
       each FULL_INVAL and rides on it and on every line response, so a
       Pending L1 drops a fill served before the FULL_INVAL without a
       cleanup. One FULL_INVAL runs at a time.
     - message model at 3/2/2 with a parity event (passes);
       test_full_inval_pending_read with the wait buffer full (passes)
   * - 2
     - A parity error on a victim's directory entry made the FULL_INVAL wait
       for an L1's read of the victim, which waited for the victim's lock.
     - high
     - Covered by 1, since FULL_INVAL waits for no request. The miss pass
       opens the FULL_INVAL for a bad victim entry.
     - unit tests pipe and pipe_random (pass); test_dir_parity_victim
       (passes)
   * - 3
     - A partial write or AMO into an uncorrectable word re-encoded it with
       fresh check bits, so later reads returned corrupt bytes as good data.
     - high
     - A merge keeps a word poisoned unless all 8 bytes are written. A scrub
       of a poisoned word writes nothing. CAS, AMO and SC on it answer
       poisoned and write nothing.
     - unit test tb_fel_data (passes); test_poison_writeback and
       test_amo_poisoned_word_stays_poisoned (pass)
   * - 4
     - Flush reported done at the B of the last write-back it issued, while
       B responses of other IDs and a dirty line evicted just before the
       walk were still outstanding.
     - medium
     - Done when the walk has finished, no invalidation it opened is
       running, and the write-back buffer and pending-write list are empty.
     - test_flush_out_of_order_b (passes)
   * - 5
     - A request waiting for a way in a set whose ways were all locked was
       never woken, because fills release a line and a table entry, not a
       set.
     - high
     - A wait class keyed by set. A released way wakes the oldest waiter of
       that set.
     - test_way_locked_set (passes); make formal at two sets of two ways
       passes but is bounded and not shown to reach this case
   * - 6
     - The wait buffer could be full when a request had to park at P2, and
       the pipeline cannot stall.
     - high
     - A new direct request or maintenance operation takes its wait slot at
       P0 and returns it at P2 if it does not park. A replay keeps its slot.
     - test_wait_buffer_full (passes); wait-buffer assertions in the
       ingress
   * - 7
     - A freed table entry or way could be taken by a newcomer ahead of the
       woken waiter, again and again, with no latency bound.
     - high
     - The freed entry or way is held for the woken waiter until its replay
       passes P2.
     - test_contention_latency and test_tables_full (pass)
   * - 8
     - The miss path could not sustain one line every four cycles. Entries
       lived 96 cycles, and write-back entries held until B allowed one
       dirty victim per 11 cycles.
     - high
     - The miss entry frees when its fill pass reaches P3, with the answers
       copied into reserved response space. Line buffers free at the last W
       beat, and a pending-write list holds the address until B. The list
       was later sized to 24 entries, because at one dirty victim every four
       cycles each entry lives about 95 cycles.
     - test_miss_throughput with dirty victims (passes its checks; the
       0.25 lines per cycle figure is not reached, see the README)
   * - 9
     - A transaction completed by a crossing cleanup acked about 7 cycles
       after the cleanup arrived, and several completions in one cycle
       competed for one flit slot.
     - medium
     - Completions are queued with ack-completed ones first, and an ack
       completes at most one entry a cycle. For a cleanup-completed
       transaction the bound is given from the cleanup's P2.
     - test_write_ack_latency, test_crossing_cleanup_latency (pass)
   * - 10
     - P1 could not see what P2 allocated in the same cycle. Two reads of
       one missing line took two miss entries and installed the line twice,
       and a read could register a copy of a line being evicted.
     - high
     - P1 computes a first and second victim choice. P2 corrects for the
       operation directly ahead and repeats the lock check against the
       allocation just made.
     - test_same_line_back_to_back, test_same_set_back_to_back (pass);
       pipeline assertion that no two valid ways of a set hold one tag
   * - 11
     - A partial write to a line with no copies held no lock, so a miss in
       the next cycle could pick its way and copy the line out before the
       merge landed.
     - high
     - Victim choice treats a way with a write pass in flight as locked.
     - test_partial_write_then_miss (passes)
   * - 12
     - A read parked behind a write that waited for a table entry was never
       woken when the write completed without opening a transaction.
     - medium
     - A waiter that leaves the buffer wakes the next waiter of its line.
     - test_table_full_waiter_chain (passes)
   * - 13
     - A late INVAL reached an L1 that had since re-read the line. The L1
       acked with the old table index, which could by then belong to
       another transaction and complete it early.
     - high
     - INVAL and BCAST_INVAL are answered by plain cleanups matched by line.
       A late INVAL retires the newer registration as an ordinary drop.
     - message model at 3/2/2 (passes), test_late_inval_newer_copy
       (passes)
   * - 14
     - A poisoned word written back to memory lost its poison, and the line
       came back from memory as good data.
     - high
     - WUSER and RUSER carry poison per 64-bit word, and the memory side
       stores it.
     - unit test axi for WUSER and RUSER (passes); test_poison_writeback
       (passes)
   * - 15
     - With more contending L1s than reservation entries, LRU replacement
       let each LL evict another L1's reservation before its SC, so no SC
       ever succeeded.
     - medium
     - A full table replaces only an entry older than 16384 cycles.
       Otherwise the LL gets no reservation.
     - test_reservation_table_full (passes)
   * - 16
     - A woken waiter whose replay did not use the entry or way held for it
       left the hold in place, and the next waiter slept.
     - high
     - The hold passes to the next waiter of that resource class, which is
       woken.
     - test_hold_pass_on (passes), unit test ingress (passes), pipeline
       model to a bounded depth (passes)
   * - 17
     - A failed SC cleared every reservation on its line, so two L1s
       alternating LL and SC could fail each other forever.
     - medium
     - A failed SC clears only its own L1's reservation.
     - test_sc_fail_own_only, test_lock_counter (pass)
   * - 18
     - A cleanup that met bad directory parity while a BCAST_INVAL of its
       line was open was dropped without counting, so the write was never
       answered and the line stayed locked.
     - high
     - A cleanup that an open transaction counts or drops never reads the
       entry. A request checks the line lock before parity, so the first
       pass after the transaction completes opens the FULL_INVAL.
     - unit test pipe (passes); test_dir_parity_during_bcast_inval and
       test_dir_parity_during_full_inval (pass)
   * - 19
     - A flush that opened a FULL_INVAL parked under a key that the
       completion of the FULL_INVAL never matched, so the flush never
       finished.
     - high
     - A flush of a line with bad parity evicts it at once and opens the
       FULL_INVAL with the flush mark, so it does not park.
     - unit test pipe (passes); test_flush_dir_parity (passes)
   * - 20
     - DIR_PARITY_COUNT counted every pass that met the error, so its value
       depended on how often waiters were replayed.
     - low
     - Only a pass that opens a FULL_INVAL and a plain cleanup dropped for
       bad parity report the error.
     - unit test pipe_random (passes); test_dir_parity_count_single_flip
       (passes)
   * - 21
     - A flush operation one to four cycles behind a write to the line in
       its way had no line address at P0, escaped the same-line hold and
       copied the line to the write-back buffer before the write wave
       landed.
     - high
     - The ingress holds an operation that names a set and way while a
       read-modify-write of its set is within the hold window.
     - ingress unit test (passes, checks the hold),
       test_flush_behind_write_same_line (passes)
   * - 22
     - A flush that found the line in its way under an open transaction
       waited in the way class, where any release in the set could wake
       it, and the text left its key open.
     - low
     - It parks in the line class keyed by the line read from the tag in
       P1, so the transaction's completion wakes it.
     - test_flush_behind_write_same_line (passes, parks on an open
       transaction), pipe_random (passes, checks every line-wait key)
   * - 23
     - An atomic that wrote nothing on an uncorrectable word could write the
       decoded word back with fresh check bits, so later reads returned
       corrupt data without poison.
     - medium
     - An atomic on a poisoned word enables no byte, so the merge writes the
       poison pattern back.
     - test_amo_poisoned_word_stays_poisoned (passes)
   * - 24
     - A scrub's own read corrected the same word again and queued its line
       once more, so one error was counted twice and a stuck bit was
       scrubbed for ever.
     - low
     - A scrub's read reports no event and queues no scrub.
     - test_ecc_single_bit_scrub_once (passes), unit test tb_fel_data
       (passes)
   * - 25
     - Thirty-two L1s re-arming their reservations with LL kept every entry
       young, so a 33rd L1 never got an entry and its SC never succeeded.
     - low
     - An LL to the line its own entry already holds keeps the entry's age,
       so a newcomer waits at most 16384 cycles.
     - test_resv_table_full_progress (passes), unit test
       reservation_table (passes)
   * - 26
     - The miss-throughput test read 256 lines in about 1,240 cycles, too
       short for a steady state, and the slice's own share of a miss entry's
       life (last R beat to the next allocation) was about 11 cycles, which
       held the rate at 0.245 lines per cycle.
     - medium
     - The test reads 2,048 lines and measures the middle half. The miss
       tracker frees an entry once its fill is in P1 and keeps the line and
       way locks until the fill's P3, a replay holding a freed entry goes
       ahead of cleanups while their queue has room, and the pending-write
       list has 28 entries.
     - test_miss_throughput (passes, 0.250 lines per cycle with whole
       bursts)
   * - 27
     - Flush operations carried their way number in the tag field of their
       line, so a request to a line whose tag equalled that way waited
       behind them in the wait buffer.
     - low
     - A flush operation carries its set and way with a by-way flag, and
       the wait buffer chains it by set and way in a key space of its own.
     - test_flush_tag_equals_way (passes), ingress unit test (passes)
   * - 28
     - A register of the tag and directory unit fed only an assertion but
       was part of the synthesized design, and a mutant on it could not be
       killed.
     - low
     - The check is written on the read strobe one cycle later, and the
       register is gone. Its mutant row and waiver left with the line.
     - make mutants (no waiver)
   * - 29
     - A flush operation waiting for its set's write passes to land could
       wait for as long as back-to-back AMOs to one line kept arriving.
     - medium
     - A waiting flush operation holds the other ingress port off
       read-modify-writes until it has issued, so it waits at most 9
       cycles.
     - test_evict_behind_amo (passes), ingress unit test (passes, checks
       the bound)
   * - 30
     - A plain cleanup queued in the slice before a FULL_INVAL of its line
       opened could be overtaken by its sender's flagged answer, so the
       FULL_INVAL completed first and the cleanup was reported as a
       protocol error.
     - low
     - A FULL_INVAL does not retire while a plain cleanup of its line waits
       in the sink or ingress cleanup queue.
     - test_full_inval_queued_cleanup (passes), unit test ctab (passes)
   * - 31
     - A flush operation whose way a miss had reserved could find the way
       taken again by the next miss of the set after each fill, so a stream
       of misses to one set could keep a flush from finishing.
     - high
     - While a flush operation is in the slice its way is kept out of
       victim choice, and it is woken by the fill into its own way. It
       waits for one fill into its way at most.
     - test_flush_starve_set (passes, no way filled by a later miss);
       unit tests pipe and pipe_random (pass, check that no miss takes a
       kept way); the pipeline's assertions that no later miss reserves
       the way and that at most one fill lands in it (hold in every test of
       make test)
   * - 32
     - A flush operation that read its way reserved while the fill was in
       the stage ahead could park after the release and sleep.
     - high
     - The fill into its way is a wake-up event, and the in-flight check of
       a parking slot covers it, so the operation is ready as it parks.
     - ingress unit test (passes, models the fill wake-up and the
       in-flight check); the pipeline's assertion that a flush operation
       waits in the way class only for a reserved way
   * - 33
     - A miss that met a kept way in P1 and parked as the flush operation's
       slot was freed could miss the release and sleep.
     - medium
     - The release at the end of a keep is a way release of the set and
       counts in the in-flight check of a parking request.
     - ingress unit test (passes, models the release and the kept ways)
   * - 34
     - The text did not say whether a request's way hold blocks a flush
       operation, which would leave it beside a free line.
     - high
     - A flush operation ignores request holds. A request woken for a kept
       way parks again and is woken by the release at the end of the keep.
     - unit test pipe_random (passes, flush operations under random holds);
       ingress unit test (passes)
   * - 35
     - A flush operation waiting on the transaction of the line in its way
       could be overtaken by each new write to the line, for ever.
     - high
     - Requests to that line that arrive after the operation parked on it
       queue behind it until it leaves.
     - ingress unit test (passes, requests queued behind such an
       operation); test_flush_behind_write_same_line and
       test_flush_under_traffic (pass)
   * - 36
     - Waking every flush operation at every way release of its set could
       stop read-modify-write issue about half the time while a fill was
       awaited.
     - medium
     - A flush operation in the way class is woken only by the fill into
       its own way.
     - ingress unit test (passes); test_evict_behind_amo (passes); the
       pipeline's assertion that a flush operation waits in the way class
       only for a reserved way
   * - 37
     - The text left open whether a woken request that parks again in the
       way class passes its token on or drops it.
     - medium
     - It drops the token, as every holder that parks again in its own
       class does, and the Flush section of the design says so.
     - ingress unit test (passes, models the token rules)
   * - 38
     - The design said only a fill can change the tag between a flush
       operation's P1 and P2, which missed a victim eviction directly ahead.
     - medium
     - The text now describes what P2 already does: the eviction ahead
       makes the way invalid and locked, so the operation waits for that
       miss's fill and judges the new line.
     - test_flush_range (passes); no test places a miss directly ahead of
       a flush operation over a line out of range
   * - 39
     - Wording: "held" for a kept way, the rules for a scrub waiting for a
       way, and when the nine cycles of a new flush operation start.
     - low
     - Kept ways are called kept, a scrub follows the request rules, and
       a new operation's nine cycles start when its patience runs out.
     - ingress unit test (passes, checks the nine-cycle bound)
   * - 40
     - The coherence table reported its protocol errors one a cycle through
       a backlog that saturated at 255, but a stray ack and a surplus
       cleanup can arrive in every cycle. With the response port held not
       ready and a closed BCAST_INVAL kept in the table, 400 cycles of both
       gave 800 errors and PROTO_ERR_COUNT rose by 655.
     - medium
     - The table registers the number of errors it finds in a cycle (at
       most one per answer source), and the register block adds that number
       to PROTO_ERR_COUNT and sets IRQ_STATUS.PROTO_ERR when it is not zero.
     - test_proto_error_backlog (passes, 800 of 800 counted) and the coherence
       unit proof (a_coh_answer_ends_once, proved by induction with no term
       for lost errors)
   * - 41
     - A range flush never finished under a steady stream of misses with
       dirty victims. FLUSH_BUSY waited for an empty write-back buffer and
       pending-write list, and the stream kept AXI writes outstanding in
       every cycle after the walk.
     - high
     - Each pending-write entry has a flush-wait bit, set at START on every
       entry in use and at allocation for a line in range while the walker
       tracks, and cleared at its B. The flush is done when no entry in
       use carries the bit.
     - test_flush_under_miss_stream on seeds 90 and 91 (pass, FLUSH_DONE
       535 and 541 cycles after the walker reached the last set); axi unit
       test (passes, checks the bits against its own model)
   * - 42
     - For power-down, software only stopped sending to the range. A write
       to a line in range that was accepted earlier but parked in the slice
       (all miss tracker entries busy elsewhere) could fetch the line again
       after the walk passed it, so memory was stale at FLUSH_DONE.
     - high
     - The interface document now asks that every L1 has received the
       answer to every request it sent to the range before START (a fence,
       for example) and sends none until FLUSH_DONE, and states what holds
       at FLUSH_DONE in port terms. No RTL change.
     - no test parks a request to the range across the walk;
       test_flush_under_miss_stream seed 91 (passes) leaves lines fetched
       again behind the walker in the slice, as allowed
   * - 43
     - Writes of one line in range can form a chain (evicted, written again
       from the line buffer, evicted again), each waiting for the B of the
       one before. The drain after the walk could then take several write
       lifetimes, not the one the design text claimed.
     - medium
     - The interface document states the drain in B responses (at most the
       28 of the pending-write list, in series within one line). The design
       document gives the chain limit (nine writes, one outstanding and one
       per line buffer) and the AW order (round-robin over entries ready to
       issue, none of which waits for a B). No RTL change.
     - no test builds a chain at the end of the walk; axi unit test
       (passes, with the write-back buffer's assertion that a marked write
       never waits for an unmarked one)
   * - 44
     - A START mark and a B on one entry in the same cycle, or an entry kept
       free for a woken waiter, could leave the bit on a free entry. Only
       an allocation rewrites the bit, so in an idle slice FLUSH_BUSY would
       never clear.
     - low
     - The RTL already applied the B's clear after the mark and marked only
       valid entries, and an allocation writes the bit. The done condition
       now also masks the bits with valid, and assertions check that no
       free entry holds the bit and that a B in the mark cycle leaves its
       entry clear.
     - axi unit test (passes, 21 B responses in a mark cycle, required by
       the test); make lint and make elab (pass)
   * - 45
     - A write-back of the walk whose B carried SLVERR ended the wait, but
       the line was not retried, while the text said memory held the last
       data of every line in range.
     - low
     - The interface and design documents make the exception, and
       power-down software checks IRQ_STATUS.AXI_BERR. No RTL change.
     - no test returns an error B on a write-back the flush waits for
   * - 46
     - Wording: exemptions stated only in events inside the slice, the AW
       order left open, "about 20 entries in use" (94 cycles at 0.25 lines a
       cycle gives about 24), and a claim about a second write of one line
       that is false when the first was marked at START out of range.
     - low
     - A port-level statement of what holds at FLUSH_DONE, the AW order as
       built, the corrected figure, and the argument now runs from a marked
       second write to its first.
     - text only
   * - 47
     - Data line in slice 3 and flag line in slice 4, both written with
       AWID 0 and both outstanding. Slice 4 has no copies and returns its B
       at once while slice 3 is still invalidating L1 17's copy of the
       data. Core 17 reads the new flag, then the old data from its copy.
     - high
     - A B means the write is visible everywhere. The interface obliges the
       interconnect not to send a write to another slice while an earlier
       write of the same ID waits for its B.
     - message model with a DMA agent at 3/2/2 with the flag line homed in
       a second slice (passes, and fails with a B sent before the last
       cleanup or without the interconnect rule);
       test_dma_write_invalidates (no B before the last answer);
       test_dma_message_passing with one and two IDs
   * - 48
     - Two DMA reads (ARID 2 and 5) of one missing line both became
       targets, and the fill had to write beat ``k`` into two slots of a
       read buffer with one write port in the same cycle. Two hits a cycle
       or two apart clashed the same way.
     - medium
     - The read buffer has four beat banks, and bank ``k`` is written when
       data bank ``k`` is read. The fix first allowed one DMA target per
       miss, and row 53 replaced that limit with row-mask writes.
     - test_dma_read_merge (two and four DMA reads of one missing line)
   * - 49
     - Four partial DMA writes to missing lines held all four DMA wait slots
       for a memory round trip, so no DMA read could enter P0 and R idled.
     - medium
     - Separate caps for DMA reads and writes, resized by row 53 so that
       each kind's cap leaves two slots of the DMA total to the other kind.
     - test_dma_parked_writes (partial writes parked on misses beside
       read hits of other IDs)
   * - 50
     - A 64-bit master's WRAP of 8 beats, a whole line critical word first,
       was refused with SLVERR though it stays in the line.
     - medium
     - WRAP of 2, 4, 8 or 16 beats is accepted when length times size is at
       most 64 bytes.
     - test_dma_wrap_critical (WRAP 8 x 8 bytes at line offset 0x28)
   * - 51
     - A refused read never started. The R engine waited for all four beats
       of its slot, and a refused AR never reaches the ingress. ARID 2 sent
       AR1 to another slice's line (DECERR), then AR2, a hit. AR2 waited
       behind AR1 for ever, and after 32 such reads ARREADY stayed low.
     - high
     - A refused read sets all four bank bits of its slot at its AR
       handshake and then starts in its ARID's turn, sending its error on
       every beat.
     - dma_rd unit test (40 refused reads in a row on one ARID);
       test_dma_refused
   * - 52
     - The 8-cycle hit latency broke beside a DMA read-miss stream. An L1
       read accepted in cycle 0 lost cycle 1 to a fill, cycle 2 to a new
       DMA_RD and cycle 3 to a parked DMA_RD that the fill had woken, and
       its first flit left in cycle 9. Cycles reserved for the write waves
       of partial DMA writes did the same.
     - medium
     - Every DMA operation, new or replayed, enters P0 ahead of a ready
       direct request only in that request's first cycle at the head, and
       not when one of the next two cycles is reserved for a write wave.
       Partial DMA writes enter P0 at least three cycles apart. The read
       then loses at most two of its first three cycles.
     - test_dma_hit_latency_beside_stream (seven kinds of DMA stream);
       ingress unit test, which checks the rules in every cycle
   * - 53
     - Parked DMA operations used up their kind's cap. A 64-bit master read
       each missing line as two 32-byte bursts, the second of each line
       parked because a miss took one DMA target, and with two parked no
       other DMA read entered for about 90 cycles (0.02 lines per cycle
       against 0.2). Four partial write misses on four AWIDs held back the
       write hits of the other AWIDs the same way.
     - medium
     - A miss takes up to four targets, readers and DMA reads alike, and
       the read buffer's banks take a row mask so one fill serves them all.
       The caps are 8 DMA slots in total and 6 per kind, so four parked
       write misses leave four slots for reads and other writes.
     - test_dma_read_merge; test_dma_parked_writes;
       test_dma_read_miss_throughput
   * - 54
     - A flush never finished beside a DMA write-miss stream with dirty
       victims, which keeps about 19 writes pending at all times, because
       FLUSH_DONE waited for an empty write-back buffer and pending-write
       list.
     - medium
     - Covered by row 41. A DMA miss's victim takes a pending-write entry
       like any other, and its flush-wait bit follows the same rule.
     - test_flush_under_miss_stream; test_dma_flush_under_write_miss_stream
   * - 55
     - Ambiguities in the DMA text: whether DMA turns count grants or
       cycles, AWREADY against the last read of a write slot, the B queue's
       pushes per cycle, whether the flush stop covers partial DMA writes,
       the order of a read whose last R beat left before a write, when a
       DMA write is accepted, which of two line buffers of one line serves
       a miss, the way lock of a whole-line write, whether the models
       include DMA, and the contention test with DMA.
     - low
     - The text now says each: the P0 rules of row 52 and reads and writes
       alternating by grant, slot reuse from P3 + 6 with the mask
       registered at the read, up to three B pushes a cycle in a fixed
       order, the stop covering partial DMA writes, the converse order,
       acceptance at the last W beat, the newer line buffer, no lock beyond
       P3 for a whole-line write, the models as in the design's Models
       section, and the contention test with a DMA master in the
       performance table.
     - test_dma_contention_latency; message model with DMA; dma_wr unit
       test

   * - 56
     - A fill from the write buffer (an install with an L1 reader and a DMA
       read merged) kept its beat in the bank's encoder register for the
       response port and the read buffer in D0 + 1 + ``k``, while a
       whole-line DMA write that entered P0 one cycle later loaded the same
       register then. The reader would have received the other line's bytes.
     - high
     - The fill's response register takes the beat from the encoder register
       and serves both kinds of fill, which keep four-cycle spacing, and a
       whole-line write that hits has no destination.
     - tb_fel_data (installs serving readers, whole-line writes back to
       back); test_dma_full_write_install
   * - 57
     - A DMA offer that had waited 32 cycles at its cap with no direct
       traffic became urgent and took P0 ahead of an L1 read in the read's
       second cycle at the head, after a fill and before a reserved cycle,
       and the read's first flit left 9 cycles after its acceptance.
     - medium
     - Urgency counts only cycles in which a ready direct request holds the
       head, and since row 62 it closes the request port instead of
       overriding the rules.
     - ingress unit test (directed_parked_cap)
   * - 58
     - A scrub entered in cycle -2 and a partial DMA write in cycle -1, so
       cycles 2 and 3 were reserved. An L1 read accepted in cycle 0 lost
       cycle 1 to a fill and entered P0 in cycle 4.
     - medium
     - A partial DMA write enters only when the two cycles before its
       reserved cycle are free (row 63 adds the two after it).
     - ingress unit test (directed_partial_neighbours)
   * - 59
     - Ambiguities in the DMA text: a refusal reported in the cycle of a
       DMA_ERR_CLEAR, the caps' check against the claim that each kind
       leaves two slots to the other, one burst check per unit, a DMA read
       merging past a parked write, a DMA write to a line still held by the
       miss tracker, the response credit of a fill with no reader, which
       operations may go ahead of the direct head, the cycle a granted
       operation counts against the caps, refused write slots behind the
       offer register, one DMA B a cycle from the coherence table, and
       outstanding bursts at a reset.
     - low
     - The text now says each: a refusal reaching the registers in the
       clear's cycle counts after it, each kind's cap is at most the total
       less two in full builds, each unit has its own check, chaining keeps
       the DMA read behind the write, such a DMA write parks, a fill with no
       reader returns its credit in P2, cleanups and replays may and the
       latency figure assumes none, a grant counts from the next cycle,
       refused slots do not wait for the offer register, the table retires
       one entry a cycle, and the interconnect is reset with the slice.
     - tb_fel_csr (a clear colliding with a refusal in either phase);
       test_dma_refused; test_dma_read_atomic
   * - 60
     - A whole-line DMA write to a line with copies took no way lock in P3,
       so a flush operation right behind it evicted the line while the
       write's invalidation was still open.
     - high
     - P3 locks the way when the write opens an invalidation, like any pass
       that opens a transaction on its line, and sets no lock otherwise.
     - pipe_random (whole-line writes followed by a flush of their way);
       pipe
   * - 61
     - A woken DMA operation could wait for a direct head that itself waited
       for a wait slot, and the rules did not say when a head counts.
     - medium
     - A direct request at the head is ready when it holds a response credit
       and a wait slot is free, and only a ready head holds DMA operations
       back.
     - ingress unit test
   * - 62
     - With urgency counted only while a ready head waits and restarted on an
       empty head, L1 write hits entering in cycles 0, 2, 5 and 7 of every 8
       left the head empty only in reserved cycles, and every head-first
       cycle had a reservation in the next two, so a DMA read never entered.
     - high
     - The count stops while the head is empty and restarts only when the
       operation enters. At 32 the ingress closes the direct request port
       until the operation has entered, and the operation keeps every rule.
     - ingress unit test (directed_reserved_pattern)
   * - 63
     - A partial DMA write entered in cycle 0 and reserved cycle 4, then a
       scrub entered in cycle 1 and reserved cycle 5. An L1 read at the head
       in cycle 3 lost cycle 3 to a fill and cycles 4 and 5 to the waves.
     - medium
     - No other read-modify-write enters P0 in the two cycles after a
       partial DMA write.
     - ingress unit test (directed_partial_neighbours)
   * - 64
     - 15 of the 16 wait slots were in use when an L1 read reached the head,
       and a DMA read took the last one in the read's first cycle there. The
       read then waited a memory round trip for a slot.
     - medium
     - A DMA operation goes ahead of a ready direct request only while at
       least two wait slots are free.
     - ingress unit test (directed_last_slot)
   * - 65
     - Ambiguities in the changed text: whether a DMA offer needs a free
       wait slot, whether a whole-line write's dirty bit reaches an
       operation right behind it, whether a held woken DMA operation holds
       back direct waiters, how many patience counts there are and when the
       head's first cycle starts.
     - low
     - The text now says each: it does, through the lookup's bypass of P3
       tag writes, it does and the count bounds it, one per offer and one
       for the oldest woken DMA operation, and from its arrival at the head.
     - pipe (a flush behind a whole-line write)
   * - 66
     - Class A and the DMA class share way 0. Way 0 is released and held for
       an older class-A waiter, then WAY_MASK[A] is rewritten to way 8,
       which is locked. The A waiter parks again and drops the hold without
       waking anyone, so way 0 stays free and the parked DMA read sleeps.
     - high
     - Every hand-off of a way hold goes to the oldest waiter of the set
       whose mask holds the way, a dropped hold with no such waiter is a
       release, and a WAY_MASK write cancels every hold and wakes every way
       waiter.
     - test_partition_w1_mask_write_hold
   * - 67
     - A one-way class has way 0, which holds a counter that L1s of every
       class update by AMO every six cycles. Each write pass keeps way 0
       locked, so the class's miss to another line of the set is never
       woken.
     - high
     - The end of a write pass is a way release, and the oldest woken way
       waiter waits at P0 for its set's write passes while no new
       read-modify-write issues, as a woken flush operation does.
     - test_partition_w2_amo_stream
   * - 68
     - A miss in P0 at a WAY_MASK write chooses with the old mask (way 0,
       locked by a long invalidation) after the write's wake-all has run.
       It parks, and the new ways 8 to 15 are free and never released.
     - high
     - The new mask applies to operations entering P0 after the write, and
       a park whose chosen mask differs from the class's current mask is
       woken at once.
     - test_partition_w3_mask_write_in_flight
   * - 69
     - The plan asked for 0.2 lines per cycle with disjoint masks, below
       the specified 0.25, although nothing in partitioning costs miss
       throughput.
     - medium
     - Every specified target holds for any masks, 0.25 lines per cycle with
       four disjoint masks.
     - test_partition_w4_miss_throughput
   * - 70
     - A packet engine in class B installs a line by a whole-line DMA write
       into a class-B way, class-A cores consume it, and class B's
       streaming misses evict it first.
     - low
     - DMA classes are looked up by AXI ID, separately for reads and
       writes, so writes can install into the consumers' ways.
     - test_partition_w5_dma_install
   * - 71
     - A write pass ends between a miss's P1 lock check and the cycle its
       park is recorded. The release finds no waiter, the miss sleeps, and
       a set gate on it would hold the set's writes for ever.
     - high
     - A way event between a parker's P1 and its recorded park is matched
       against the parker's mask and wakes it.
     - wait buffer unit test; test_partition_random
   * - 72
     - A held way is locked again by a write with sharers that hits its
       line and opens an UPDATE, before the holder replays. With writers
       taking turns the holder never gets the way.
     - high
     - New writes are stopped while the woken waiter waits at P0, and a
       write waiting on the line's transaction is woken by the completion
       that releases the way, so only writes older than the waiter can
       re-lock it. The interface states it.
     - test_partition_update_stream
   * - 73
     - A miss in P0 two cycles before a mask write parks in the write's
       cycle, after the wake-all, and no counted window catches it.
     - high
     - As row 68: the chosen mask travels with the park and is compared
       with the current one.
     - test_partition_w3_mask_write_in_flight
   * - 74
     - A gate at P0 from a waiter's park until its replay either let a RD
       overtake a held WR from the same L1 to one line, or stalled every
       request behind the held write for as long as the waiter waited.
     - high
     - No gate from the park. Writes are stopped only while the woken
       waiter waits at P0 for its set's write passes, at most nine cycles,
       and requests queued behind a stopped write wait with it in order.
     - test_partition_gate_order
   * - 75
     - A gate that lasts until the gated miss passes P2 holds the set's
       writes for a whole fill when an older waiter takes the released way.
     - medium
     - As row 74, the stop lasts at most nine cycles per woken waiter.
     - test_partition_w2_amo_stream
   * - 76
     - Scrubs and DMA writes also lock a way by write passes and were not
       held back.
     - medium
     - The stop covers every read-modify-write: WR, SC, CAS, AMO, partial
       DMA write and scrub.
     - test_partition_random
   * - 77
     - Twenty misses of a one-way class to twenty lines of one set are
       served one fill at a time, so the last waits about 4,000 cycles of
       memory latency alone.
     - high
     - No escape from the mask, because isolation is the feature. The
       interface specifies the latency bound for a class with at most 8
       outstanding misses per way of its mask in one set, and states the
       cost beyond it.
     - test_partition_contention_one_way
   * - 78
     - The list of way releases left out the completion of an UPDATE or a
       write's invalidation, a FULL_INVAL and a fill that ended in an AXI
       error, so a waiter slept while its way was free.
     - medium
     - A way is released by any event that ends its last lock, and every
       source carries its way.
     - test_partition_update_release
   * - 79
     - A fill and a write-pass end in one cycle released two ways to the same
       oldest waiter, and the second hold had no owner.
     - medium
     - Each way has its own hold owner, and a release skips waiters already
       woken.
     - wait buffer unit test
   * - 80
     - The LL/SC sizing advice counted one critical section, but two L1s of
       a one-way class looping on LL/SC to two lines of one set evict each
       other's reservations for ever.
     - medium
     - The interface counts the lines of all concurrent critical sections of
       a class and says that LL/SC progress is not guaranteed below that.
     - none (documented limit)
   * - 81
     - Ambiguities: the class map's timing against the registered outputs,
       the mask write's window in internal cycles, an SC that misses, two
       classes on one missing line, a refused mask write, flush operations
       and masks, and the pipeline model not rerun.
     - low
     - The interface gives the class and mask windows in cycles after the
       APB write at acceptance, says a missing SC fails without a way,
       gives the outcome of two classes on one line, says a refused write
       does nothing, and that flush operations ignore classes. The pipeline
       model was extended.
     - test_partition_two_classes_one_line; test_partition_registers;
       make model
   * - 82
     - A class-0 miss is between P1 and its recorded park when class 1's
       mask is written. The write cancels the hold of a way the class-0
       miss could use, the miss's own mask is unchanged so the mask compare
       does not wake it, and the way stays free.
     - high
     - The mask write pulse counts as an event on every way for the check
       of parkers between P1 and their recorded park.
     - wait buffer unit test; test_partition_random
   * - 83
     - The waiter that a set gate protected was itself a write of the gated
       set, so it either parked behind its own gate or ended the gate
       before taking the way.
     - high
     - The gate was removed. The woken waiter is the operation that the
       stop lets through, whatever its kind.
     - test_partition_write_waiter
   * - 84
     - A woken way waiter found the miss tracker full, parked for an entry
       and passed its way on. When the entry was held for it, the way was
       locked again, and the two alternated without end.
     - high
     - The owner keeps its way hold while it waits for a miss tracker
       entry, write-back line, coherence table entry or the FULL_INVAL
       slot.
     - test_partition_hold_across_mshr
   * - 85
     - Gated writes of one set, one every six cycles for a coherence round
       trip or a fill, filled the 16 wait slots and stopped every request
       of the slice.
     - medium
     - No gate. Writes are stopped at most nine cycles per woken way
       waiter.
     - test_partition_w2_amo_stream
   * - 86
     - A scrub of a gated set had no wait slot to park in.
     - medium
     - No gate. A scrub waits in the scrub queue while the write stop lasts.
     - ingress unit test
   * - 87
     - The delay a gate caused to writes of another class could not be
       seen at the ports or bounded from the text.
     - medium
     - The stop lasts at most nine cycles per woken way waiter, and the
       interface says which requests it delays and that the hit latency
       figure does not cover a read accepted behind a stopped write.
     - test_partition_w2_amo_stream
   * - 88
     - The interface said a mask write holds released ways for waiters
       while the design said it wakes them without a hold. Also unclear:
       reads that start a FULL_INVAL during a wait, the list of hand-off
       outcomes, and register details of the counters and of a write of an
       unchanged mask.
     - low
     - The interface now says a mask write holds no way. A FULL_INVAL is a
       transaction of a resident line and runs one at a time. The design
       lists every outcome that passes a hold on. The register map gives
       the counters' width and clear, and every accepted WAY_MASK write,
       even of the same value, wakes the waiters.
     - test_partition_w1_mask_write_hold; test_partition_registers
   * - 89
     - P2 refused every victim in the set of the oldest way holder. A class-2
       AMO to a counter (mask 0xFFFE) missed while class 1 held way 0 of the
       set, parked for a way although ways 1 to 15 were free, and no later
       release fell in its mask, so every AMO to the counter waited behind it.
     - high
     - P2 refuses a victim only if that exact way is held for another slot.
     - test_partition_write_waiter; test_partition_w2_amo_stream
   * - 90
     - The miss tracker reported a freed way when the fill entered P1, but the
       way stayed locked until the fill left P3. A DMA read that entered P0
       right after the report parked on the lock and never saw the release.
     - high
     - The wait buffer counts the miss tracker's way release one cycle later,
       as it already did for the coherence table.
     - test_partition_w1_mask_write_hold
   * - 91
     - With a one-way mask, P2 dropped the first choice because the operation
       directly ahead, a read registering a sharer, had written its directory
       entry. There was no second choice, so the miss parked for a way that
       nothing had locked and nothing would release.
     - high
     - P2 keeps the first choice when the operation ahead only wrote it
       without a lock, and folds that write into the victim's entry.
     - pipe_random; test_partition_random
   * - 92
     - A DMA offer that had waited out its patience closed the request port
       but still waited behind woken waiters, maintenance and cleanup bursts,
       whose wake-ups follow memory and L1 answers, so no bound followed from
       the rules. The patience counted only cycles lost to a ready direct
       request.
     - medium
     - Patience counts every cycle the offer waits below its caps with a wait
       slot free, and an offer at its limit goes ahead of woken waiters and of
       maintenance within its own patience. The interface gives 159 cycles.
     - test_dma_wait_bound; ingress unit test
   * - 93
     - The layout's hold repair after global routing timed the ports against
       the constraints' port clock while that step estimated the tree 100 to
       140 ps later, so short paths from the request port seemed to miss WC
       hold. It inserted 10,330 hold buffers, mostly into the request queue,
       and 18 of them on the worst setup path.
     - medium
     - For that repair the port clock follows the tree's estimated mean, with
       the output hold margin lowered by the same amount, and the constraints
       are restored before detailed routing.
     - make pnr
   * - 94
     - A waiting miss that was given a way lost it to a write to a shared line
       in that way, which entered P1 in the cycle the line's UPDATE completed,
       saw no lock and opened a new UPDATE before the miss reached P2. Writes
       arriving at each completion repeated this without bound (pipeline
       model, updates).
     - high
     - A write that would open a transaction on a line in a way held for
       another waiter parks in the hold class and is woken when no waiter
       holds the way.
     - test_partition_hold_write_stream; wait_kind; pipe_kind; make model
   * - 95
     - The pipeline model parked a hit whose line the miss directly ahead had
       just evicted in the way class, where a class whose mask lacks that way
       is never woken.
     - high
     - The specification now says what the RTL does: such a hit is a miss in
       its own mask, or a line waiter of the victim's invalidation. The
       model follows it.
     - test_partition_evicted_hit; make model
   * - 96
     - Every lock end reports a release, so a hold can land on a way that is
       still locked by a transaction opened just before the hold. The owner
       then replays and parks again every few cycles until the transaction
       ends, and each replay raises the P0 stop again.
     - medium
     - None. The hold stays visible throughout, so new writes still wait,
       and the replays end with the transaction. Listed among the known
       issues.
     - test_partition_hold_write_stream
   * - 97
     - Write passes one every six cycles overlap, so the way's last lock
       never ends and a waiter that needs the end of the last lock is never
       woken.
     - high
     - None needed in the RTL, which reports the end of every write pass as
       a release. The interface and design text said the last lock and now
       say every lock end.
     - test_partition_w2_amo_stream
   * - 98
     - The first version of the rule also held back writes to lines without
       copies. Each then became a miss once the holder evicted the line, and
       an SC that would have succeeded failed.
     - medium
     - Only writes that would open a transaction are held back. The P0 stop
       already drains write passes.
     - pipe unit test; test_partition_hold_write_stream
   * - 99
     - The text held back scrubs, which have no class and lock only for a
       write pass, and worded the rule for a hit on an evicted line for every
       operation, cleanups and flush operations included.
     - low
     - Scrubs are not held back. The rule for an evicted hit names requests
       and DMA operations, and says what a cleanup, scrub and flush operation
       do in its place.
     - pipe unit test; test_partition_evicted_hit
   * - 100
     - A release that the age picks leave unheld (a third release of one set
       in one cycle, or a hand-off with another release of its set) wakes the
       waiters without a hold, so a write can lock the way again, while the
       interface said no stream of writes could keep a miss waiting.
     - medium
     - The interface states the exception, and the known issues list it.
     - none
   * - 101
     - The text bounded a held-back write's wait by one holder's replay, but
       the hold passes from waiter to waiter, and the nine-cycle P0 stop
       applies once per woken way waiter.
     - low
     - The text gives both per waiter.
     - none (text)
   * - 102
     - A direct read queued behind a write that a woken way waiter holds
       back can take 6 + 9 cycles, past the 8 cycles of use case 4.
     - medium
     - None in this change. The interface states the exception, and the
       known issues list it.
     - test_partition_hit_latency
   * - 103
     - A way waiter holding a way replayed, parked for the way again because
       a write's UPDATE still locked it, and was woken in the same outcome by
       that UPDATE's completion. Its hold was handed on to nobody, since it
       was no longer a parked head, so the way was free of holds for a cycle,
       and the next write to the shared line passed P2 and opened a new
       UPDATE. With writes timed to every completion the miss waited for the
       whole stream.
     - high
     - An owner that parks in the way class and is woken at once by a way
       release of its set and mask keeps its hold and replays with it. A
       review of the rule added that the keep counts only the table, miss
       tracker and write-pass releases (a hand-off of the same cycle would
       put the age picks in front of the hand-off register), needs the
       owner's current mask to hold the way, and yields to a WAY_MASK write.
     - test_partition_hold_write_stream; test_partition_hold_line_order
   * - 104
     - WAY_MASK0 = 0x0001 and one L1 writing two lines of set 9 in turn,
       with a whole flush started beside them. The write that held way 0,
       which the flush operation of set 9 way 0 kept, parked for a way
       again on each pass and got the way back through the hand-off
       register. It replayed every ten cycles as a read-modify-write of the
       set and, as the older woken waiter, was picked ahead of the woken
       flush operation each time, whose P0 stayed held by the set's
       write-pass window. FLUSH_BUSY stayed set and two writes were never
       answered.
     - high
     - A way that a flush operation keeps is held for nobody. Its releases
       give no hold and wake nobody, its hand-off goes to nobody, the
       kept-hold rule and the park claim pass over it, and the release after
       the operation's slot frees hands it on. The replay pick also takes
       woken flush operations ahead of woken requests.
     - test_flush_thrash_one_way on seeds 252 and 253 (pass); ingress unit
       test on seeds 1 and 3 (pass); wait_kind with the replay and kept-way
       properties (pass)
   * - 105
     - Read literally, the text took the kept flag of the release that ends
       a keep, and of every hand-off, from keeps that still held the ending
       keep and the hand-off register's report. The release then woke
       nobody, and a miss whose class has only that way slept beside a free
       way for ever.
     - high
     - None needed in the RTL. The flag comes from the slots in use that
       hold a flush operation, without the hand-off register's report, and
       a slot is free from the cycle after its last outcome. The text now
       says so. Assertions check that the slot giving a way in hand-off
       keeps nothing, and that a release leaving an eligible waiter asleep
       without a hold found its way held, released twice or kept.
     - ingress unit test (pass); the top-level flush and partition tests
       with those assertions (pass)
   * - 106
     - The way-class rule gave the park check of a parker as the cycles
       after its P1, so the release at the end of a keep, in the cycle of a
       miss's P1 that still saw the keep, looked unseen.
     - medium
     - None needed in the RTL, whose park check covers every cycle from P0
       to the cycle the park is recorded. The text now says so, with the
       case of a P1 in the release's cycle as an example.
     - ingress unit test (pass); test_flush_thrash_one_way (pass)
   * - 107
     - A fill landing in a way while the invalidation of the line its miss
       evicted there is still open would leave the way locked after the
       fill, with the flush operation parked in the way class or keyed by
       the wrong line.
     - medium
     - None, because it cannot happen. The miss tracker offers a fill only
       once the coherence table's retire of that invalidation has set the
       entry's done flag. The design text now says that the victim's
       invalidation never locks the way past the fill.
     - none (text)
   * - 108
     - The text placed flush-first in the age matrix that also orders
       table entry wake-ups and hold hand-offs, so a request parked for a
       write-back entry before the walk could be passed by every flush
       operation of a whole flush.
     - medium
     - None needed in the RTL, whose replay pick reads its own copy of the
       matrix. The text now limits the order to the replay pick and bounds
       the wait of a woken request during a flush.
     - ingress unit test (pass); wait_kind (pass)
   * - 109
     - A flush operation keyed by a line can wait behind a transaction for
       each request to the line that entered before it parked there, not
       one.
     - medium
     - The flush operation is not chained at the head of its line. A
       completion wakes it with the line's oldest waiter and it replays
       first, but the design and interface texts now state the bound as the
       transaction found plus one for each earlier request to the line.
     - none (text)
   * - 110
     - A holder that parked for a way again handed its way on, and the
       hand-off skipped it because another waiter could use the way. When
       an earlier release of the set in the same cycle had given that
       waiter another way, the hand-off found nobody, and with three
       releases it woke the others only. The giver slept while its way was
       free, and with a one-way mask and no other traffic on the way it
       waited for ever, with every request behind it.
     - high
     - A skipped giver is also woken without a hold when another release of
       its set comes in the hand-off's cycle. The wake does not look at the
       age picks, so it sometimes costs the giver one replay. The assertion
       that a release giving no hold leaves no waiter of its way asleep now
       counts the giver too.
     - ingress unit test, seeds 1 and 3, directed case with a one-way
       class (failed before the change, passes after it); the top-level
       flush and partition tests with the stricter assertion (pass)
   * - 111
     - With the write-wave slot kept only for a pass that writes and a
       25-place wait buffer, a write miss that first parks for a miss
       tracker entry takes five P0 passes (park, miss, fill, replay and the
       replay's write slot), which holds a write-miss stream to 0.2 lines
       per cycle, and the text counted four.
     - high
     - None in the RTL. In the steady state no write parks for a tracker
       entry, because the next write takes a place only when the replayed
       write leaves, by which time its entry is free, so each line takes
       four P0 cycles. The text says so, and that a tracker park would
       cost a fifth pass. The test prints P0 use per line and the places in
       use.
     - test_write_miss_throughput (24 in flight, 0.250 lines per cycle,
       1.00 new pass, replay, fill and kept slot per line)
   * - 112
     - A write holds its place from P0 through its miss, the fill and its
       replay, about 95 cycles, so 0.25 lines per cycle needs about 24
       places busy, and the text's "24 for the misses and one for the next
       write" left no margin for other waiters.
     - medium
     - The text derives the size from that time and states that 25 places
       leave no margin. A parked read, a scrub or a flush operation during
       a write-miss stream costs rate, which the known issues list.
     - test_write_miss_throughput (24.1 of 25 places in use on average)
   * - 113
     - The text said that any operation may enter P0 in the freed slot,
       against the same-line hold and set window that still count the
       write, and that a missing write sends a victim read.
     - low
     - The text now names the slot as open to any operation that the
       same-line hold and the set window allow, and the missing write as
       sending at most a victim read.
     - none (text)
   * - 114
     - The text gave no reset value for the data unit's write-wave flag,
       whose unknown value after reset would fire the ingress's check that
       the flag never comes without the history's reservation.
     - low
     - The flag resets to 0 and is registered from the valid data command,
       as the RTL already did, and the text says so.
     - none (text); the check a_wave_in_rmw_slot in every simulation
   * - 115
     - The text said only which age bits a close sets. Read that way, a bit
       set while entry 5 was closed survives both entries' retirement, and
       when entries 3 and 5 later close in one cycle each blocks the other
       and the table stops retiring.
     - high (text)
     - The RTL already writes the closing entry's whole row and clears its
       bit in every other row. The text now says so.
     - a_close_order_antisymmetric and a_oldest_first in every simulation,
       a_coh_close_order proved by coh_kind, the ctab unit test's order
       check
   * - 116
     - An atomic that closes with its value pending, or a FULL_INVAL that
       waits for queued cleanups, becomes ready later than it closed and
       then retires first, so two writes that closed after it are answered
       after 4 and 5 cycles although the text's rule of n + 1 closes in n
       cycles holds.
     - medium
     - The rule now counts entries from the cycle they become ready to
       retire, and the text names both kinds. Retiring the late entry
       first is kept, because its answer is the one most overdue.
     - ctab unit test (order check with FULL_INVAL waits)
   * - 117
     - Acks and cleanups can close two entries a cycle from the ports, so
       16 writes completed in eight cycles leave one a cycle and the last
       is answered 11 cycles after its last answer, against the
       requirement's four cycles.
     - medium
     - Not fixable with one response flit a cycle. The design text gives
       the rule and the worst case, and the README lists the figure as not
       met with the case that shows it.
     - test_write_ack_burst (known issue, 5 cycles); test_write_ack_pair
       and test_write_ack_latency (4 cycles)
   * - 118
     - A completion that retires while the output register holds the first
       flit of a line response seemed to wait for the whole line.
     - medium (text)
     - None needed. Flits of different responses may interleave, which the
       interface states, and the completion takes the next flit cycle.
     - c_rsp_completion_between_beats (rsp_cover), the formatter unit test
   * - 119
     - The text did not say when the queue counts as empty and the
       register as free for the bypass. Read as after this cycle's pop, a
       completion would load the register together with the queue's last
       entry and one would be lost.
     - low
     - The bypass takes the queue as it was at the start of the cycle and
       the register as empty or being taken, as the RTL does, and the text
       says so.
     - a_cpl_taken and a_cpl_direct in every simulation, rsp_kind, the
       formatter unit test's timing of completions on a free port
   * - 120
     - A cleanup counted in the pipeline is timed from its P2, which the
       ports do not show.
     - medium (text)
     - The interface's Performance row gives the bound from the cleanup's
       handshake and lists, in port terms, what the pipeline gives way to.
     - test_crossing_cleanup_latency (13 cycles after the handshake)
   * - 121
     - The changed text said that the ack port is always ready, which would
       let it take an ack in reset.
     - medium (text)
     - None needed in the RTL. The interface states that the port is ready
       outside reset and the array clear only, and the review's text had
       left that out.
     - test_reset_clear, test_reset_mid_traffic
   * - 122
     - The text did not say that a held completion keeps its entry valid
       and that the miss tracker notice, the DMA B and the free happen once,
       when the formatter takes it.
     - low (text)
     - The table description states that retirement waits for the
       formatter and that the write side always has room for a B. The RTL
       gates all three on the retirement.
     - a_coh_one_completion, a_coh_hold and a_coh_one_b (coh_kind), the
       ctab unit test
   * - 123
     - A completion can overtake a line response to the same L1 waiting in
       a response slot.
     - low
     - None needed. The interface gives no order between responses to
       different requests except what follows from the perform order, and
       this was so before the change.
     - test_shared_random (reference model)

One assumption remains. The FULL_INVAL epoch is 8 bits and compared modulo
256, so a line response must be delivered before 128 later full
invalidations have started. Full invalidations happen only on directory
parity errors and run one at a time, so we do not check the bound in
hardware. The interface document states it as an obligation.
