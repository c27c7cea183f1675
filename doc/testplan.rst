=========
Test plan
=========

The slice is verified against one transaction-level reference model written
from the interface document (Felling-L2 slice interface). The top-level
testbench contains behavioral models of the write-through L1s and their
cores, the five networks with random delay and backpressure, and an AXI
DRAM that stores poison. Expected values come from the reference model,
never from the design. Every test runs on fixed seeds with assertions on,
and the random ones also run with backpressure on every port. A state is
that of the last ``make test`` or ``make model`` run.

The three invariants of the interface document (Directory and answer
counting) are checked throughout by the reference model. At the end of
every top-level test, each L1 copy must match the slice and the directory
must match the copies. The directory is checked twice: the reads served
since each line's last FULL_INVAL, less the plain cleanups that retired
them, must equal the copies held, and every entry read through the
backdoor must have good parity, a count equal to the copies and, in mode 0,
pointers naming exactly the holders. A line whose entry still has bad
parity is read once first, which must repair it with one FULL_INVAL.

Poison follows the rules of the interface document (Data errors and
poison). The model keeps, for every word, its sources of poison (an
injected double-bit error, and each memory read whose RUSER or RRESP
poisons the word) and the writes that cover all 8 of its bytes. A read must
be poisoned when a source lies before it and no such write or clean memory
read can have come between, and it may be poisoned only when a source lies
before its end that no full-word write is known to have replaced. An atomic
answered poisoned writes nothing, and an SC answered poisoned must have
failed and must follow an LL of its L1 to the line. Every read-modify-write
rewrites its whole line, so one that read the line just before an injection
can write the clean word back. An injected error therefore counts as a
certain source only once the testbench has seen its codeword still stored
24 cycles later.

The model allows a read any byte value that no write known to be older has
replaced, so writes in flight together all stay allowed. Atomics tell us
more, because each returns the value it replaced. When exactly one allowed
write can have left the byte that an AMO or a successful CAS read, that
write is older than the atomic and is no longer allowed for reads issued
after the atomic's answer. A counter driven by concurrent AMOs therefore
has exactly one allowed final value. For example, if the AMOADDs that
wrote 3526, 3527 and 3528 overlapped, a final read of 3527 is still
flagged, because the AMO that wrote 3528 returned 3527.

The DMA port is driven by an AXI4 master model that sends the bursts a
test queues on independent AR, AW and W channels, offers W before or after
its AW and applies random R and B backpressure. It checks the order of R
and B per ID, RLAST, that R bursts are not interleaved, that no W is taken
before its AW and that valid and payload are held until ready. The response
expected for every burst comes from the burst rules of the interface
document (DMA slave port). The reference model records a DMA write at its
last W beat and acknowledges it at its B, so every DMA read accepted and
every L1 read performed after the B must see it. A DMA read is judged, once
every older atomic has answered, byte by byte against the values allowed
between its AR and its first R beat, and it must carry SLVERR on exactly
the beats whose active lanes hold a word that may be poisoned. At every B,
the copies the L1s still hold may carry only bytes that a read issued at
the B could return.

Errors are injected through hierarchical references into the simulation
models of the array macros, between clock edges. The testbench finds a
line's set and way by reading the tag array and then flips one or two bits
of a data codeword (check bits above the 64 data bits, row ``{set, way}``
of bank ``k``) or one bit of the directory entry. The same path reads a
word's stored check bits back. The product has no port or mode for this.
The backdoor reaches each macro by its full hierarchical path, because a
function in a generate block that calls a function of a nested generate
block stops Verilator 5.052 with an internal fault.

The reference model learns CLASS_MAP, DMA_RD_CLASS, DMA_WR_CLASS and the
four WAY_MASKs from the testbench's own APB writes, with the cycle in which
each write completed. A direct request gets its class when its first flit
is accepted and a DMA burst at its AR or AW handshake. Accepted more than 2
cycles after a map write, it must carry the new class, and earlier it may
carry either. Its victim may lie in the mask it met more than 4 cycles
after the last mask write of its class, or in any mask written after that
until the way shows up as taken.

The victim check reads the tag array through the backdoor after every
edge, for each set that has a request open, so every way taken is seen
when its line turns valid. Only a request open to that line (an SC
excepted) can have taken it, and the way must lie in a mask allowed to
one of their classes. A line filled with no request to it open is an
error too. The ways taken are counted per class, and CLASS_MISS_COUNT must
equal that count at the end of a test. When two classes could have taken
one way (two classes on one line, or a request in a class map's window),
the register may take either, and the sum must still be exact. The check
is switched on by the partition tests and off elsewhere, because reading
the tag array every cycle costs simulation time.

Tests
=====

.. list-table::
   :header-rows: 1
   :widths: 24 46 20 10

   * - Test
     - What it checks
     - Figure or invariant
     - State
   * - tb_fel_data (unit)
     - Data array unit: single and double errors in every bit position,
       byte-masked merges, poison kept through partial writes, scrub of a
       poisoned word writes nothing.
     - Poison never laundered
     - passes
   * - atomic_alu (unit)
     - Atomic ALU against a word model written in the testbench: SC, CAS
       and every AMO on 64-bit words and on both 32-bit halves, edge
       operands (zero, one, all ones, both sign boundaries, equal values and
       their neighbours), poison, the other half left unchanged, and 40,000
       random vectors on a fixed seed.
     - Atomic results
     - passes
   * - reservation_table (unit)
     - Reservation table against a model of its rules: set, move, lookup,
       one entry per L1, clears by line from both ports, clear of its own
       entry, a set in the cycle of a clear, the full table refusing until
       the oldest entry is older than 16384 cycles and then replacing
       exactly that one, re-armed entries keeping their age, and random
       sequences over 44 L1s under a cycle watchdog.
     - Expired-only replacement
     - passes
   * - coh and ctab (unit)
     - Coherence table and sink unit: acks by index, plain cleanups by line,
       flagged cleanups, counts to zero, completion order, the open
       FULL_INVAL flag and the FULL_INVAL mark on a freed entry. ctab checks
       that every retirement takes the eligible entry that closed first,
       against the close cycle that its model records, and fails unless an
       entry retires while one closed later waits. In its
       protocol-error phase coh also sends acks, plain cleanups and flagged
       cleanups to entries whose count the testbench's model has already
       taken to zero. Each one that reaches an open entry is a protocol
       error beyond the count (374 of 679 on seed 1), and the test fails if
       none does. A fault on a copy of the RTL that sets the table's excess
       of answers over the count to zero was run by the mutant script from a
       scratch table: coh then counted 400 protocol errors where 774 were
       expected and failed, while ctab also failed on it.
     - One count per answer
     - passes
   * - ingress (unit)
     - Ingress unit: wait classes (the FULL_INVAL class included),
       oldest-first replay, wake-up rules, holds and hold pass-on. Half the
       flush operations name a set and way; they must chain only with their
       own set and way, never with a request whose line field is equal, and
       wait at P0 until every write pass of their set has left. While a
       woken one waits there, no read-modify-write may pass it, and it must
       issue within nine cycles of its first wait (the testbench prints the
       longest wait). It runs on seeds 1 and 3, because seed 1 alone never
       brings the fill of a flush operation's own way while that operation
       is in the pipeline (a deliberate fault of that wake-up survived it).
       DMA read and write offers run in every random phase and in a heavy
       DMA phase, chained by line with direct requests. Every DMA operation
       entering P0, new or woken, is checked against the three P0 rules
       from the testbench's own view of the direct head and the reserved
       cycles, and may break them only after MAINT_PATIENCE cycles of
       waiting. The offers must take turns, the caps must hold over every
       slot and be reached, maintenance must wait for a DMA offer, and
       every taken offer gets exactly one slot in the same cycle. Directed
       phases check back-to-back alternation, partial writes exactly three
       cycles apart, each cap filled under held locks with a direct request
       still served, a direct read at the head entering P0 within two
       cycles beside a DMA stream, and DMA offers let in by patience alone
       under a cleanup storm. The testbench's pipeline sends a write wave
       for a read-modify-write pass that neither parks nor opens a miss
       (for three in four SCs and scrubs, the fourth standing for a failed
       SC or an absent line), and drives the confirmation four cycles after
       the pass entered P0. No data-array operation may enter in a
       confirmed slot, the model expects the others to use an unconfirmed
       one, and the test fails if no replay ever takes such a slot. In the
       last directed case a holder whose class may fill one way parks for a
       way again and hands that way on, while a write pass of its set gives
       another way to the only other waiter in the hand-off's cycle. The
       holder must wake and replay with its way held by nobody.
     - Arrival order per line, DMA rules at P0
     - passes
   * - pipe (unit)
     - Directed pipeline cases. For directory parity: a cleanup dropped, a
       request opening the FULL_INVAL and waiting, the second error waiting
       in the FULL_INVAL class (open slot, held slot, the operation directly
       ahead on another line), the coherence table class, the line lock
       checked before parity, a flush and a miss over a bad victim. For DMA
       operations: every row of the DMA_RD and DMA_WR tables, merges into
       an allocation with a DMA target or an install source one and two
       cycles ahead, fills with DMA rows, with a lone DMA target and with
       an install source, the P3 reports of performed writes, the write
       buffer announcements of P1 and P2, the parity override for both
       kinds, and a flush right behind a whole-line write with and without
       an invalidation.
     - Directory rules, DMA tables
     - passes
   * - pipe_random (unit)
     - Random pipeline traffic with flush operations against a directory
       model. Directory bits are flipped every 250 cycles, and every
       FULL_INVAL opened, wait and parity report is checked. A cleanup is
       judged against the table as its P1 lookup saw it, so one whose
       FULL_INVAL closes before it reaches P3 is still expected dropped. A
       quarter of the requests are DMA reads and writes with their own
       buffer slots, checked against the same model with DMA targets and
       install sources in the tracker, and half of the whole-line writes to
       a present line are followed by a flush of its way. The run must
       reach every DMA outcome and ten flushes right behind such a write.
     - Directory rules, one FULL_INVAL at a time, DMA tables
     - passes
   * - dma_rd (unit)
     - DMA read side against the testbench's model of the port's read
       rules, with a stand-in slice that takes the offers and writes bank
       ``k`` in D0 + 1 + ``k`` for hits and for fills of up to four reads.
       Every accepted kind (INCR, FIXED, WRAP of 2, 4, 8 and 16, every size,
       misaligned starts, long INCR and FIXED) and every refused kind, 40
       refused reads in a row on one ARID, a full buffer, backpressure on
       AR, R and the offer, exclusive reads, resets in mid-burst and an AR in
       the first cycle after reset. Every beat's data and RRESP, RLAST, the
       offer order, ARREADY against the free lines and each refusal report
       are checked. It runs on seeds 1 and 3.
     - Per-ARID order, whole line before the first beat
     - passes
   * - dma_wr (unit)
     - DMA write side against a model of the port written from the
       interface document, beside a stand-in of the slice that takes the
       offers with backpressure, parks some, reads the write buffer in the
       design's read cycles, reports in P3 and retires coherence Bs later.
       Random bursts of every kind the interface names (INCR, FIXED, WRAP
       of 2 to 16 beats, narrow, misaligned, sparse strobes, whole lines),
       every refused kind, exclusives, W before AW, backpressure on every
       channel, one AWID and all sixteen, and reset in mid-burst with an
       access in the first cycle after it. Every bank read must return the
       model's merged bytes and mask, AWREADY and WREADY must follow the
       model exactly, and offers and Bs must keep AWID order, with the
       oldest eligible write offered first. It runs on seeds 1 and 5.
     - AWID order, slot reuse from P3 + 6
     - passes
   * - test_reset_clear
     - Ports not ready and valids low during reset and the array clear,
       STATUS.READY, an access on every port in the first cycle after the
       clear, APB in the first cycle after reset.
     - Reset rules
     - passes
   * - test_reset_mid_traffic
     - Reset asserted under random traffic on every channel, then a
       second run from empty.
     - Reset rules
     - passes
   * - test_apb_registers
     - Reset values, access types, PSLVERR cases, W1C, interrupt level and
       enable.
     - Register map
     - passes
   * - test_request_errors
     - ERR_SLICE, ERR_ALIGN, ERR_OPCODE and their priority, a two-flit WR
       with an error answered once.
     - Request errors
     - passes
   * - test_protocol_errors
     - Acks and cleanups that match nothing are counted and dropped, and
       traffic continues.
     - PROTO_ERR_COUNT
     - passes
   * - test_proto_error_backlog
     - A stray ack and a surplus cleanup in every cycle for 400 cycles,
       while a closed BCAST_INVAL waits in the coherence table behind a
       full completion queue and the response port is not ready.
     - Every one counted in PROTO_ERR_COUNT
     - passes, 800 of 800 counted
   * - test_hit_latency
     - First beat of every hit with no completions pending.
     - 8 cycles
     - passes
   * - test_hit_stream_bandwidth
     - All-hit RD stream from eight L1s, ready always high.
     - 90% of response cycles busy
     - passes
   * - test_miss_throughput
     - 2,048 read misses over 128 sets whose every way is dirty, against
       80-cycle memory that returns each burst whole (seed 9) or
       interleaves beats of different bursts (seed 81), and 200-cycle
       memory (seed 10). Lines per cycle are measured between the 512th and
       the 1,536th completed read. The test prints the mean entry lifetime
       of the middle 1,024 misses in four segments: allocation to AR, AR to
       first R beat, first to last R beat, last R beat to entry free. Free
       and allocation are read from the miss tracker's free mask through a
       hierarchical reference, for the print only.
     - 24 misses in flight, 0.25 lines per cycle with whole bursts and
       80-cycle memory (checked); the other runs print their figure
     - passes
   * - test_write_miss_throughput
     - The miss figures on writes. Every way of 64 sets holds a dirty line,
       then twelve L1s, each with up to 40 requests outstanding, send
       one-flit WRs (beat 0, every strobe) to 2,048 new lines of those
       sets, so every write misses and evicts a dirty line. Memory answers
       as for test_miss_throughput on seed 9, and lines per cycle are
       measured between the same completed reads.
       Every line written back must match the reference model, and there
       must be exactly one write-back per miss. Over the same half it also
       prints the P0 passes of each kind and the cycles kept for a write
       wave per line, and the mean number of wait places in use.
     - 24 misses in flight, 0.25 lines per cycle (checked)
     - passes at 24 misses in flight and 0.250 lines per cycle, with one
       new pass, one replay, one fill and one kept cycle per line and 24.1
       of the 25 wait places in use on average
   * - test_merged_reads
     - Up to four RDs merged into a miss, a fifth waiting, RDs behind a
       waiting write.
     - Arrival order per line
     - passes
   * - test_shared_random
     - Twelve L1s, random traffic over few lines, every read checked. Two
       seeds (thresholds 2 and 4) put 10% atomics in the mix, and the
       reference model checks every old value and every successful SC.
     - All three invariants
     - passes on every seed
   * - test_message_counts
     - Shared writes in both modes at thresholds 1 to 4, one at a time and
       with no cleanup crossing them, message counts compared with the
       reference model. A write completed by UPDATE acks is timed from the
       handshake of the last ack, and one completed by a BCAST_INVAL from
       the handshake of the last cleanup of its line, each to the first
       offer of its ``DRSP_WACK``.
     - Counting rules, write ack within 4 cycles in both modes
     - passes, 3 cycles in both modes at every threshold
   * - test_write_ack_latency
     - Random traffic from twelve L1s at threshold 4 with the response port
       always ready. Every write completed by UPDATE acks or by cleanups of
       a BCAST_INVAL counted on arrival is timed from the handshake of its
       last ack or cleanup to the first offer of its answer, whatever other
       completions are sent in between. Writes whose last cleanup was
       counted in the pipeline are left out, as is any window with
       ``i_drsp_ready`` low, and the test fails unless writes of both modes
       are timed.
     - Write ack within 4 cycles
     - passes. The worst gap is 4 cycles over 510 writes in mode 0 and
       over 67 writes in mode 1, with up to two completions in a window.
   * - test_write_ack_pair
     - At threshold 1, an UPDATE ack from L1 0 is the last answer of a write
       to line A and a plain cleanup from L1 1 the last answer of a
       BCAST_INVAL of line B. The cleanup's delay is swept across the ack's
       over 34 rounds, so that in some rounds both are taken in one cycle.
       The test fails unless at least one round has them together.
     - Write ack within 4 cycles of its own last answer
     - passes. 3 of the 34 rounds have both last answers in one cycle, and
       their acks are offered 3 and 4 cycles after them. It failed on the
       RTL before the formatter's completion bypass (5 cycles).
   * - test_write_ack_burst
     - At threshold 1, UPDATE acks close lines A and C and plain cleanups
       close the BCAST_INVALs of lines B and D. Each round moves the answer
       delays by the distance of the last answers from their targets (B
       with A, C and D one cycle later), until three rounds have met that
       pattern or 80 rounds have run. The test fails unless one round met
       it.
     - Write ack within 4 cycles of its own last answer
     - fails, a known issue. Three of the first nine rounds met the
       pattern, and in each the acks were offered 3, 4, 4 and 5 cycles
       after their last answers. With entries closed by an ack retired
       first, as before the close order, the worst was 6.
   * - test_crossing_cleanup_latency
     - At thresholds 1 to 4, a sharer drops its copy 0 to 15 cycles after
       the write leaves its L1. This is done in mode 0, in mode 1 with other
       copies left to answer, and in mode 1 with the dropped copy the only
       one left. A write completed by a cleanup counted on arrival is timed
       from that cleanup's handshake. A cleanup that reached the slice
       before the transaction opened goes through the pipeline and is
       counted at its P2, which is read inside the slice, and the write is
       then timed from that P2. Writes completed by UPDATE acks are timed
       as in test_message_counts. The test fails unless both kinds of
       cleanup completion occur.
     - Write ack within 4 cycles of the last ack, of the last cleanup's
       handshake, or of the P2 of a cleanup counted in the pipeline
     - passes, 3 cycles for each kind at every threshold (5 writes a
       threshold completed in the pipeline, acked 13 cycles after the
       cleanup's handshake)
   * - test_lock_counter
     - Lock-and-counter on twelve L1s with LL/SC, CAS and AMOADD, at
       thresholds 4 and 1.
     - Exact final sum
     - passes
   * - test_amo_cas_ops
     - Every AMO and CAS on 64-bit words and both 32-bit halves with edge
       operands. A SWAP sets the old value and the next SWAP returns the
       result, which must equal the reference model's ALU. CAS compares
       that differ only outside the operand width.
     - Atomic results
     - passes
   * - test_atomic_update_messages
     - SC with and without a reservation, matching and non-matching CAS,
       AMO, LL, and SC, CAS and AMO on a poisoned word, on lines with one
       and three copies at thresholds 4 and 1. An SC that held its
       reservation, every CAS and every AMO must open a transaction (UPDATE
       with ``be`` = 0 and zero data when nothing is written, BCAST_INVAL in
       mode 1), the others none. Every copy read after the answer shows the
       new word.
     - Counting rules
     - passes
   * - test_amo_rate
     - AMOADD to one word from eight L1s, then to one line per L1, with
       short network hops. Prints the rate over the middle 60% of the
       answers and checks the final counters.
     - Operations per cycle
     - passes
   * - test_sc_evicted_reservation
     - An SC whose reservation died when the line was evicted.
     - SC fails, writes nothing
     - passes
   * - test_sc_fail_own_only
     - Two L1s alternating LL and SC on one line, one SC failing.
     - Other reservation survives
     - passes
   * - test_reservation_table_full
     - Forty L1s. An LL finds the full table 300 cycles before and after
       the oldest entry expires, only the oldest is replaced, and eight L1s
       without entries finish their LL/SC increments once the entries
       expire.
     - Expired-only replacement, forward progress
     - passes
   * - test_resv_table_full_progress
     - Thirty-two L1s keep re-arming reservations on their own lines while
       one more runs LL/SC increments. Each increment must finish within
       16384 cycles plus 2000.
     - Forward progress
     - passes
   * - test_evict_behind_amo
     - Seven L1s run AMOs on one line until a whole-slice flush is
       done, then AMOs and LL/SC increments run while two L1s miss in the
       same set. The flush must write the line back while the AMOs run,
       and a miss must evict it in the second phase. Evictions are counted
       as write-backs, because a re-miss is nearly always served from the
       write-back buffer without an AXI read. The final read is judged by
       the reference model and against the counted operations.
     - Exact final sum
     - passes
   * - test_amo_poisoned_word_stays_poisoned
     - AMO, CAS and SC on poisoned words of a line with a copy. Every
       answer is poisoned, the line keeps its poison in the slice, and a
       dirty write-back carries it to memory.
     - Poison never laundered
     - passes
   * - test_contention_latency
     - Hot lines with full tables, network hops up to 64 cycles and DRAM
       up to 200, prints the latency histogram.
     - 4,000 cycles
     - passes
   * - test_same_line_back_to_back
     - Requests to one line in consecutive cycles, hitting and missing.
     - No two ways hold one tag
     - passes
   * - test_same_set_back_to_back
     - Misses to one set in consecutive cycles with victim choices
       colliding.
     - No two ways hold one tag
     - passes
   * - test_partial_write_then_miss
     - A partial write followed by a same-set miss with every other way
       valid.
     - Write lands before eviction
     - passes
   * - test_way_locked_set
     - Every way of a set locked by misses and transactions, then one more
       miss to the set.
     - Waiter is served
     - passes
   * - test_wait_buffer_full
     - A long UPDATE on one hot line until the wait buffer fills.
     - Park never finds it full
     - passes
   * - test_tables_full
     - Miss tracker, write-back buffer and coherence table each kept full.
     - Arrival order, no loss
     - passes
   * - test_ll_miss_no_resource
     - An LL that misses while the miss tracker is full, and again while
       every way of its set is locked, followed by an SC.
     - LL value and SC outcome from the reference model
     - passes
   * - test_table_full_waiter_chain
     - Coherence table full, a write and a read to one line, the write's
       last sharer cleans up first.
     - Read is woken
     - passes
   * - test_hold_pass_on
     - A woken waiter that no longer needs the held entry.
     - Next waiter is woken
     - passes
   * - test_late_inval_newer_copy
     - An invalidation that completes on other answers while its INVAL is
       still on its way to an L1 that re-reads the line.
     - Count invariant
     - passes
   * - test_threshold_runtime
     - THRESHOLD changed under traffic, up and down.
     - Directory rules
     - passes
   * - test_mode1_back_to_mode0
     - A mode-1 entry drained by cleanups to zero, then registered again.
     - Directory rules
     - passes
   * - test_ecc_single_scrub
     - Single-bit errors injected in a data bit, a check bit and random bits
       of resident lines. Each read returns corrected data, the log holds
       the word's byte address and syndrome, ECC_CORR raises the interrupt,
       the backdoor shows the word rewritten with fresh check bits within
       32 cycles, and a second read reports nothing.
     - ECC log, scrub
     - passes
   * - test_ecc_single_bit_scrub_once
     - One corrected word, then 200 idle cycles. ECC_CORR_COUNT stays at 1,
       so the scrub does not queue itself again.
     - Scrub reads report nothing
     - passes
   * - test_ecc_double
     - Double-bit errors: only the bad word is poisoned, the L1 gets the
       poison bit, every read counts, the first address and syndrome are
       held with ECC_UNCORR_OVERFLOW set by the next event, ECC_CLEAR with
       bit 0 low does nothing and with it high clears and re-arms, a partial
       write keeps the poison and a full-word write removes it.
     - ECC log, poison never laundered
     - passes
   * - test_scrub_queue_full
     - Twelve lines with one corrected word each are read at once. The
       lines left unscrubbed equal ECC_SCRUB_DROP_COUNT, and a second read
       of each corrects it again and scrubs it.
     - Scrub queue of 4
     - passes
   * - test_error_registers
     - Each error kind sets only its own IRQ_STATUS bit, drives ``o_irq``
       through its enable and clears by writing 1. The counters and EPOCH
       are read-only and ECC_CLEAR leaves DIR_PARITY_COUNT and EPOCH alone.
     - Register map
     - passes
   * - test_ecc_poison_merge
     - Double-bit errors in resident lines. One word takes writes of one
       byte, seven bytes and two halves, which keep it poisoned, then a
       full-word write that clears it. Another, with a copy registered,
       takes LL, SC with and without its reservation, 64-bit and 32-bit
       CAS and AMOs on both halves, then a full-word write and an AMO. A
       third line has a corrected word beside the poisoned one, so a read
       queues a scrub, which must write the poisoned word back poisoned. A
       fourth is made dirty by a partial write and flushed, and its poison
       must reach memory and come back on the next read. Every result is
       judged by the reference model's poison rules.
     - Poison never laundered
     - passes
   * - test_poison_writeback
     - A poisoned word evicted and flushed, then read back from memory.
       Atomics on the poisoned word, an LL that reserves it, a poisoned SC
       that clears only its own reservation, a poisoned CAS that clears
       none and an AMO that clears the line.
     - WUSER and RUSER
     - passes
   * - test_axi_read_error
     - SLVERR and DECERR on one beat of a read burst.
     - Whole line poisoned
     - passes
   * - test_axi_write_error
     - SLVERR and DECERR on B.
     - AXI_BERR_COUNT
     - passes
   * - test_dir_parity
     - A parity error found by a read, a write from an outsider, a write
       from a sharer, a cleanup (dropped, counted, repaired by the next
       read) and a range flush, in both directory modes. One FULL_INVAL per
       error with the next epoch, every L1 copy dropped, the request
       answered after the FULL_INVAL completes, the entry written back with
       good parity.
     - FULL_INVAL, entry empty
     - passes
   * - test_dir_parity_victim
     - Every way of a set has bad parity and copies, a miss evicts one, and
       a read of the victim arrives while its FULL_INVAL runs.
     - No deadlock
     - passes
   * - test_full_inval_pending_read
     - A read served before the error is delivered after the FULL_INVAL,
       which slow answers keep open while writes fill the wait buffer. One
       L1 for every two places, plus one, sends three writes each (13 L1s
       and 39 writes for 25 places).
     - Epoch rule
     - passes
   * - test_full_inval_stale_fill
     - Message model counterexample 1 (see the model counterexamples below).
     - Epoch rule, read after a write's ack
     - passes
   * - test_dir_parity_second
     - Five lines with bad parity requested at once while each FULL_INVAL
       runs for 200 cycles.
     - One FULL_INVAL at a time
     - passes
   * - test_dir_parity_during_bcast_inval, test_dir_parity_during_full_inval
     - A directory bit flips while the line's BCAST_INVAL or FULL_INVAL
       waits for answers. The transaction still completes and the next
       request starts a FULL_INVAL.
     - One count per answer
     - pass
   * - test_flush_dir_parity
     - A range flush over four lines, one with bad parity and dirty.
     - Flush finishes, range empty
     - passes
   * - test_dir_parity_count_single_flip
     - One flipped entry met by a read, a cleanup and a write while another
       line's FULL_INVAL runs.
     - DIR_PARITY_COUNT, one FULL_INVAL per entry
     - passes
   * - test_full_inval_queued_cleanup
     - Three L1s present and one-cycle hops. One L1 drops a line with bad
       parity while another drops and rewrites four or seven lines, so the
       plain cleanup waits in the ingress or the sink queue behind write
       waves while the FULL_INVAL collects its answers. 64 rounds at varied
       offsets, and a probe counts FULL_INVALs that close with a cleanup of
       their line in each queue. The test fails unless both queues are met.
     - No protocol error, one FULL_INVAL per round
     - passes (31 closes with the cleanup in the ingress queue, 3 in the
       sink queue)
   * - test_error_random
     - Twelve L1s of random traffic at thresholds 2 and 4, with a
       correctable, uncorrectable or parity error injected every 200 to
       1200 cycles into a resident line.
     - All three invariants
     - passes at thresholds 2 and 4
   * - test_flush_whole
     - Whole-slice flush after random traffic, traffic stopped.
     - Memory equals the reference image, directory empty
     - passes
   * - test_flush_range
     - Range flush, lines outside the range stay.
     - Memory equals the reference image
     - passes
   * - test_flush_out_of_order_b
     - DRAM returns B out of order and a dirty eviction happens just before
       the walk.
     - Done only after the B of every write the flush waits for
     - passes
   * - test_flush_under_traffic
     - Flush while L1s keep reading and writing the range.
     - All three invariants
     - passes
   * - test_flush_tag_equals_way
     - Eight sets filled with dirty lines whose tags are 0 to 15, then a
       whole flush while six L1s read and write those lines and miss on
       others of the sets against slow memory. A flush operation passes the
       wait buffer in two or three cycles unless it parks, so as the walker
       enters each of seven sets, a slow L1 (acks after 800 cycles) reads
       five of its lines and another L1 writes them, and their flush
       operations park on the open UPDATEs. For every flush operation seen
       waiting (read inside the slice), one of six more L1s reads the line
       whose tag equals its way, again every 12 cycles up to 16 times. At
       least 20 requests must enter the wait buffer unheld while such a
       flush operation waits there (80 to 129 on eight seeds). A second
       flush with the L1s quiet must leave memory equal to the lines read
       just before it.
     - Flush operations never chained with requests; memory image
     - passes
   * - test_flush_behind_write_same_line
     - The same sets, written and read with slow acknowledgments while the
       walk passes. At least one flush operation must wait at P0 behind a
       write wave of its set and one must park on the open transaction of
       the line in its way (both read inside the slice). Memory is compared
       after a second flush.
     - No eviction before a write lands; memory image
     - passes
   * - test_flush_starve_set
     - Range flush of tags 0 to 15 of set 4, which were written and then
       left alone, while twelve L1s keep four reads each outstanding to 64
       other tags of set 4 (outside the range), so every miss takes a victim
       way of the set. The stream runs until the walker has passed set 4 and
       no flush operation of the set is left. At FLUSH_DONE, memory must
       equal the reference model's image of the range and no line of the
       range may be in the slice or an L1. Each flush operation of the set
       (its wait-buffer slot and first P2 pass, read inside the slice) must
       see no fill of its way (tag array) by a miss whose AR came after it
       entered, and must leave within 400 cycles of the last beat of the
       latest read burst of the set accepted before it entered. AR is always
       ready, so the AR of a miss follows its P0 by four cycles.
     - The flush wait bound: at most one fill per flush operation
     - passes (seed 85: 16 flush operations of the set, longest wait 136
       cycles, no way filled by a later miss)
   * - test_flush_request_race
     - 24 rounds, each a range flush of one line held by two L1s while a
       third L1 writes, reads or AMOs the line within a few cycles of the
       walk reaching its way (the walker's set read inside the slice). In
       two rounds of three a holder drops the line as the flush's INVAL to
       it leaves the slice, so its plain cleanup crosses the INVAL, and in
       the others at a random offset. At least 8 cleanups must cross an
       INVAL (11 to 17 on four seeds, with 1 to 8 writes or AMOs performed
       ahead of the eviction). A last whole flush with the L1s quiet must
       leave memory equal to the reference model's image.
     - Cleanup crossing an INVAL, all three invariants
     - passes
   * - test_flush_miss_ahead
     - 64 rounds, each a range flush of tags 0 to 3 of every set while
       every way of the round's set (16, 19, 22 and so on) holds a dirty
       line outside the range, a third of them with a copy. As the walk comes to the set, an L1
       misses on a line of that set, in the range in even rounds and
       outside it in odd ones, reading in two rounds of four and writing in
       the others. Three rounds in four aim the miss one to three cycles
       ahead of the flush operation of the way it will fill, from the
       victim way and latencies of the round before, and the fourth sends
       it at a random point. The P2 passes of both, the operation's
       wait-buffer slot and the fill (tag array) are read inside the slice.
       A miss is ahead when its first P2 pass comes before the operation's
       and issued its read. At FLUSH_DONE a line of the range filled by a
       miss that was ahead, or filled before the operation came, must be
       gone from the slice and every L1, memory must equal the reference
       model's image for it and for the lines of the range in the next two
       sets, and the tag array must hold no other line of the range. The
       line the miss replaced lies outside the range, so its write-back is
       not checked at FLUSH_DONE. A miss line outside the range, or one
       behind the operation, may stay. Both kinds of miss line must come
       directly ahead (P2 passes at most three cycles apart) at least once
       (3 to 6 times in the range and 6 to 10 outside on seeds 87 to 89). A
       copy of an earlier RTL in which a flush operation no longer waits
       for the fill of a reserved way failed it in the first round on those
       seeds, which the present stimulus keeps. No such copy was made of
       the present RTL.
     - The fill of a miss ahead of a flush operation is evicted if in range
     - passes
   * - test_flush_under_miss_stream
     - Eight L1s write new lines of the odd sets (tags 16 to 47), one
       offered every four cycles, against memory that answers in 80 cycles,
       so every write misses and evicts a dirty line. The slice takes about
       0.16 of these lines a cycle, so the request port never empties. Once
       every way of those sets is dirty, two more L1s write tags 0 and 1 of
       every set and read every eighth of them, and a range flush of tags 0
       to 3 starts with the stream still running. On seed 91 a quarter of
       the stream goes to tags 2 and 3 of sets the walker has passed (its
       set read inside the slice). FLUSH_DONE (the interrupt, then
       IRQ_STATUS and STATUS) must come within 205,030 cycles of START. We
       derive the bound from the interface document. A maintenance
       operation behind waiting requests enters the pipeline after at most
       32 cycles (Data errors and poison), and we allow it an 8-cycle pass
       (the hit latency target), which gives 163,840 cycles for the 256
       sets of 16 ways. The Flush section lets each operation wait for one
       fill, the transaction of its line that it found plus one for each
       earlier request to the line, and the entries of its eviction, but it
       also keeps waiting operations in the slice while the walk
       goes on, so only the last operation adds its fill (84 cycles), an
       invalidation (two 8-cycle hops) and a write-back (84 cycles). A
       quarter is added on top. The drain after the walk is bounded in B
       responses, up to the 28 of the pending-write list, and even 28
       write-backs in series (2,352 cycles) fit in that quarter. At
       FLUSH_DONE memory must equal the
       reference model's image of tags 0 and 1, no L1 may hold them, and
       the tag array may hold no line of the range but those the stream
       wrote behind the walker, which the Flush under traffic case lets
       stay. The stream must still be running, with at least 25 of its
       writes accepted and 25 AXI reads issued in the last 400 cycles and
       at least eight of its writes still waiting at the L1s. A run in
       which FLUSH_DONE does not come is ended by the testbench's cycle
       limit, which the test lowers to 256,287 cycles after START.
     - FLUSH_DONE while misses to the flushed sets go on; memory image and
       an empty range at FLUSH_DONE
     - passes: FLUSH_DONE 145,081 (seed 90) and 145,220 (seed 91) cycles
       after START, 535 and 541 cycles after the walker reached the last
       set, with at least 9 and 4 AXI writes outstanding in every cycle of
       the flush
   * - test_flush_parked_request
     - Range flush of tags 0 to 31 of every set, in two rounds. Each fills
       the miss tracker with 24 reads outside the range that the memory
       model holds back, and fills one set with dirty lines of the range (a
       few with copies). In round 0 an L1 writes a further line of that set
       (reads it on seed 93) and gets its answer before START, so the
       power-down precondition holds. In round 1 the same request goes to a
       line of the set that is not cached and is accepted before START, so
       it waits for a tracker entry. The memory lets the reads go once every
       dirty line of the set has been written back, which shows at the AXI
       port that the walk has passed the set, and the parked line's AR must
       come after that. Letting the reads go at START fails this check.
       At FLUSH_DONE memory must equal the reference image for every line
       of the range written before START (the parked line included in round
       0 only) and no L1 may hold one, and afterwards a read of each must go
       to memory. In round 1 the parked line may stay, but a write whose
       bytes are not in memory must still be in the slice.
     - What stays valid at FLUSH_DONE with the precondition kept and broken
     - passes. In round 1 the parked request was answered about 1,360
       cycles after START, and on seed 92 its write was not in memory at
       FLUSH_DONE.
   * - test_flush_writeback_chain
     - Range flush of tags 0 to 3 of every set, one dirty line in each. With
       the memory taking no AW or W, one line of the range is written and
       evicted by 24 reads of its set four times, so each refetch is served
       from the write-back buffer and four writes of the line wait in the
       slice at START. Each B of that line is held back 1,500 cycles. Three
       of the four must be evicted before the B of the one before, and at
       least two of their B responses must come after the walk's last
       write-back of another line. A copy of the RTL with mutant M101 (writes
       in the slice at START not marked) fails it.
     - FLUSH_DONE (the interrupt) after the chain's last B and at most 32
       cycles later, writes of the line in series, at most 28 B responses
       after the walk's last write-back, memory image
     - passes: FLUSH_DONE 4 cycles after the chain's last B, about 6,150
       cycles after START and 2,050 after the walk's last write-back
   * - test_flush_error_b
     - Range flush of tags 0 to 3 with a dirty line in every other set. The
       memory answers SLVERR to the write of two lines of the range. One is
       evicted just before START and its B is held back 1,500 cycles. The
       other is written back by the walk and its B is held back 6,000
       cycles, past the walk's last write-back, so the flush ends on an
       error response. Only AXI_BERR is enabled in IRQ_ENABLE.
     - FLUSH_DONE only after both B responses, AXI_BERR_COUNT 2, IRQ_STATUS
       with AXI_BERR and FLUSH_DONE, ``o_irq`` within 8 cycles of the first
       error B, ``o_irq`` following IRQ_STATUS and IRQ_ENABLE as bits are
       cleared and enabled. Both failing lines are written once (no retry)
       and leave the slice, and memory equals the reference image for every
       other line of the range. A copy of the RTL in which IRQ_STATUS ignores
       writes (mutant M28) fails it, and so does a run with the second line
       answered OKAY.
     - passes
   * - test_flush_regs_locked
     - Six L1s hold copies of 24 dirty lines spread over the sets, all inside
       the range 0x05_00abcdc0 to 0x07_0fffffc0, and a range flush of it is
       started. While STATUS reads FLUSH_BUSY before and after each write,
       FLUSH_BASE_LO/HI and FLUSH_LIMIT_LO/HI are written with an empty
       range and FLUSH_CTRL with 0. The second row (seed 251) starts a
       whole flush instead, adds eight dirty lines outside the range and
       writes FLUSH_CTRL with RANGE set.
     - No PSLVERR, the five registers read back their values at START on
       every poll until FLUSH_DONE, and at FLUSH_DONE every line of the
       flush is in memory as the reference model has it, in no L1 and not
       in the slice
     - passes
   * - test_flush_thrash_one_way
     - Slice 37 with memory answering 40 cycles late and every ready high.
       WAY_MASK0 is 0x0001 and L1 0 writes lines 0x04_8000_9940 (A) and
       0x04_8010_9940 (B) of set 9 in turn, at most two writes outstanding,
       so each write misses and evicts the other line. After A is made
       dirty, a stream of 40 writes begins 0 to 63 cycles later, and its
       first WR A and WR B are accepted in the two cycles before the access
       phase of a whole-flush START. Four rounds. The second row (seed
       253) runs three L1s of random reads and writes on four lines of one
       set, with a one-way class in the first round and a two-way class in
       the second, and two whole flushes in each round while the L1s are
       kept busy.
     - Every write answered and FLUSH_DONE set before the watchdog sees
       3,000 cycles without a handshake while anything is outstanding, then
       a quiet whole flush leaves the lines in memory as the reference model
       has them and in no L1, and the end checks pass
     - passes (each round of seed 252 answers its 40 writes about 2,180
       cycles after START and sees FLUSH_DONE about 4,380 cycles after it)
   * - test_flush_reread
     - A dirty line of set 40 (tag 5) with a copy is evicted by 24 reads of
       its set just after START, and the memory holds its B back 10,000
       cycles, past the end of the walk. The first row (seed 254) flushes
       an empty range (base above limit), the second (seed 255) the range
       of tags 0 to 3 with eight dirty lines in it, and the third (seed
       256) the whole slice. At FLUSH_DONE the probe L1 reads the line.
     - The write-back began after START. Only the whole flush waits for
       its B, so in the range rows the read is sent with the B still
       outstanding. The read returns the reference model's data, and an AR
       of the line, if any, comes after the B. Afterwards memory holds the
       line as the reference model has it, and the flushed lines of the
       range are fetched again when read.
     - passes: in the range rows FLUSH_DONE 4,168 cycles after START and
       the B 10,067, and the read was answered about 5,950 cycles after
       FLUSH_DONE from an AR 3 cycles after the B. The whole flush saw
       FLUSH_DONE 4 cycles after the B. A copy of the RTL with mutant M103
       (every write-back counted as in range) fails all three rows, and
       one with M105 (the range compare made an or) fails the two range
       rows. No other flush test that passes on the RTL fails on either.
   * - test_dma_refused
     - Every refused kind of the interface's table, as a read and as a
       write, to a line with two copies. The answer and the DMA error
       registers are checked after each, then DMA_ERR_CLEAR, a read and a
       write refused in one cycle (both counted, the read captured) and the
       interrupt. No coherence message, lost copy or memory access may result.
     - Refused bursts
     - passes
   * - test_dma_bursts
     - Narrow INCR of every size at many offsets, FIXED bursts of 16 beats,
       every legal WRAP, exclusive bursts, a W offered 40 cycles before its
       AW, and refused bursts among accepted ones of one ID. Every write is
       read back whole by DMA, and since no line has a copy, no coherence
       message may be sent.
     - Accepted bursts, per-ID order
     - passes
   * - test_dma_wrap_critical
     - A 64-bit master's WRAP of 8 beats at line offset 0x28, as a read hit,
       as a read miss (one memory read) and as a write to a line with two
       copies. The beats must carry the words at 0x28, 0x30, 0x38, 0x00 and
       so on to 0x20, and the write must land at the same offsets.
     - WRAP of 8 x 8 bytes accepted, critical word first
     - passes
   * - test_dma_read_merge
     - Five missing lines behind 300-cycle memory, each read at once by two
       line reads of two ARIDs, by four one-beat reads of four ARIDs or of
       one ARID, by five narrow reads, or by three DMA line reads and two L1
       reads. Each line must be read from memory exactly once.
     - A DMA read is a reader of the miss
     - passes
   * - test_dma_parked_writes
     - Partial writes of eight AWIDs park on misses of 800-cycle memory,
       then 48 line reads of present lines with ARIDs 0 to 3 are sent. Every
       read must finish before the first B of the parked writes, and the
       written lines are read back.
     - DMA caps per kind (Felling-L2 slice design, Entering the pipeline)
     - passes (seed 124: last read at cycle 3,913, first B at 4,488)
   * - test_dma_write_invalidates
     - Eight L1s answer 40 to 215 cycles late. Lines with 1, 2, 3, 4 and 6
       copies are written whole, by a random burst and by a burst with no
       strobe set. Mode 0 must send INVAL to exactly the holders, mode 1 one
       BCAST_INVAL, never UPDATE, and the B must follow the last cleanup. A
       write sent after an L1 store's UPDATE (threshold 4) must also wait for
       the UPDATE's acks.
     - B after the last answer of the invalidation
     - passes at thresholds 4 and 1
   * - test_dma_message_passing
     - Five rounds in which the DMA writes four data lines whole and then a
       flag line, while twelve L1s hold the data and spin on the flag, half
       of them without keeping it, and get coherence requests 30 to 118
       cycles late. With one AWID, a reader that sees the flag must read the
       new data. With a second AWID for the flag only the model's values
       hold. Half the readers must see their round's flag.
     - Per-AWID order, a B means visible
     - passes with one AWID (seed 127) and two (seed 128, with 138 reads
       of old data after the flag)
   * - test_dma_random
     - Twelve L1s run random programs on ten lines of two sets while the
       DMA master sends 300 bursts of every legal shape, one in 25 refused,
       with RREADY and BREADY high 80% of the cycles. Threshold 2 (seed
       129), threshold 4 with 10% atomics (130), and 500 bursts on twenty
       lines of one set with one memory read in ten failing (139). The end
       checks of test_shared_random apply.
     - All three invariants, DMA read values and SLVERR beats
     - passes on every seed, and from random register values (seed 133)
   * - test_dma_copies_and_reservations
     - Eight DMA reads of a line with two copies send no message and keep
       both copies, and a later store must UPDATE exactly those two. An SC
       after an LL and a DMA read of its line succeeds, and one after a DMA
       write of other bytes of the line fails.
     - A DMA read registers nothing, a DMA write clears reservations
     - passes
   * - test_dma_full_write_install
     - Writes that enable every byte of a missing line (INCR of 4 x 16, 64 x
       1 and 8 x 8 bytes, WRAP of 4 x 16 and 8 x 8 bytes) must install it
       without a memory read. A line write with one strobe clear and a
       one-beat write must fetch the line once.
     - Install without a memory read
     - passes
   * - test_dma_read_atomic
     - 60 rounds of whole-line writes of four AWIDs, each carrying its serial
       in every word, beside reads of four ARIDs on two lines, whole or as a
       WRAP of 8 x 8 bytes from a random word. Every read must find one
       serial in all eight words.
     - A DMA read takes its line at one point
     - passes
   * - test_dma_backpressure_isolation
     - RREADY and BREADY held low with 39 reads and 13 writes offered. The
       port must take exactly 32 ARs and 8 AWs, eight L1s must then finish
       random programs on the same lines, and every burst must complete once
       the channels are released.
     - The DMA port stalls only itself
     - passes (L1 programs done in 2,742 cycles)
   * - test_dma_flush_range
     - Twelve lines in the range of a flush of tags 1 and 2 are written by
       DMA, whole and in part, and some are read by L1s, all before START.
       DMA and six L1s keep using other lines during the flush. At
       FLUSH_DONE memory must equal the model's image of the range and no
       L1 may hold a line of it, and a later read of each must go to memory.
     - Flush under DMA traffic, memory image
     - passes
   * - test_dma_flush_under_traffic
     - Range flush of tags 0 to 3 of every set after DMA writes and L1 stores
       made its lines dirty. DMA bursts (a quarter of them whole-line writes
       of new lines that evict) and six L1 programs use other lines of the
       sets, and at least 20 bursts must complete during the flush. At
       FLUSH_DONE every older AXI write must have its B, and the range must
       be in memory and in neither the L1s nor the slice.
     - Flush under DMA traffic, an empty range at FLUSH_DONE
     - passes (1,571 bursts answered during the flush)
   * - test_dma_flush_after_walk
     - Every way of set 160 holds a dirty line of the range. Once their
       sixteen write-backs show at the AXI port, a whole-line and a partial
       DMA write bring two of them back. At FLUSH_DONE both must still be
       dirty in the slice, and reading them back must cost no memory read
       beyond the partial write's fetch.
     - A line written after the walk passed stays dirty
     - passes
   * - test_dma_flush_under_write_miss_stream
     - Whole-line writes of four AWIDs to new lines of the odd sets, each
       evicting a dirty line, run through a range flush of tags 0 to 3.
       FLUSH_DONE must come within 256,287 cycles of START, with memory
       holding the range, none of it in the slice, and at least 25 stream
       writes answered in the last 400 cycles.
     - FLUSH_DONE while DMA write-backs stay pending
     - passes (seed 161: FLUSH_DONE 12,471 cycles after START)
   * - test_dma_read_hit_bandwidth
     - 256 line reads of 64 present lines with one ARID and RREADY high. R
       beats are counted over the middle half of the stream, and no memory
       read may be issued.
     - At least 90% of cycles with an R beat
     - passes (100%)
   * - test_dma_read_miss_throughput
     - The same reads of 256 missing lines against the memory of the miss
       throughput figure. Lines per cycle are counted over the middle half,
       and each line must be read from memory once.
     - At least 0.2 lines per cycle
     - passes (0.250, 24 misses in flight)
   * - test_dma_write_hit_throughput
     - 256 line writes to 64 present lines without copies, W offered ahead
       of AW and BREADY high, with one AWID (seed 142) and four (seed 143).
       No memory read and no coherence message may be issued.
     - One AWID at least 0.15 lines per cycle, four AWIDs at least 90% of
       cycles with a W beat
     - passes (0.200 lines per cycle, and 100%)
   * - test_dma_write_miss_throughput
     - 256 line writes with four AWIDs to lines not in the slice, with the
       memory of the miss throughput figure.
     - At least 0.2 lines per cycle, no AXI read
     - passes (0.250)
   * - test_dma_hit_latency_beside_stream
     - 160 direct read hits from eight L1s, one at a time, beside a DMA
       stream of read misses, read hits, line write hits, line write misses,
       partial writes, mixed bursts, or mixed bursts with RREADY and BREADY
       low, which must fill all 32 read and 8 write buffer lines (seeds 145
       to 150 and 160). Three quarters must be accepted with bursts owed.
     - First beat within 8 cycles of acceptance
     - passes on every stream (at most 8 cycles)
   * - test_dma_contention_latency
     - The contention test of the interface's performance table: twelve L1s
       with 200 random operations each on 22 hot lines at threshold 2, hops
       up to 64 cycles and memory up to 200, and a DMA master on ARIDs and
       AWIDs 0 and 1 (two bursts per ID) sending line reads, line writes and
       one-beat writes in turn. It prints the latency histograms of L1
       requests, DMA reads and DMA writes.
     - No L1 request and no DMA burst over 4,000 cycles
     - passes (seed 151: longest L1 request 475 cycles, DMA read 487 and
       write 878)
   * - test_dma_contention_latency +EVERY_ID=1
     - The same run with all 16 ARIDs and all 16 AWIDs kept at two bursts
       queued or owed while the L1 programs run, line reads on the read side
       and line writes and one-beat writes in turn on the write side. The
       read buffer holds all 32 reads and the write buffer is full, so
       writes also wait for their AW handshake, which the bound does not
       count. Every ID must have at least 4 bursts of each direction served.
     - No L1 request and no DMA burst over 4,000 cycles from its address
       handshake
     - passes (seed 162: longest L1 request 638 cycles, DMA read 2,603 and
       write 1,124 over 340 reads and 237 writes, longest wait for an
       address handshake 2,478 cycles)
   * - test_dma_partial_write_cost
     - Six L1s stream stores to eight lines each and, one in eight, to four
       lines that two reader L1s hold (UPDATE transactions at threshold 4),
       while four L1s run AMOADDs on lines of their own and, one in four, on
       counters in those shared lines. The run is made once alone and once
       beside a stream of one-beat DMA writes with random strobes on all 16
       AWIDs, two AWs always queued, to lines without copies. Seed 171 uses
       hops of 1 to 2 cycles, so the request port is offered a request in
       99% of the cycles and the slice sets the pace. Seed 172 uses the hops
       and memory of the contention test.
     - Write ack within 4 cycles of the last UPDATE ack and no L1 request
       over 4,000 cycles in both runs, no partial DMA write over 4,000
       cycles from AW to B, and the exact AMOADD sums. The test prints the
       store and AMOADD throughput (answers per cycle over the middle 60%)
       and latency (acceptance to the answer at the L1) of both runs, and
       the share of cycles in which the request port takes a request.
     - passes. Seed 171: stores 0.381 per cycle alone and 0.341 beside
       0.043 partial DMA writes per cycle (10.5% fewer), the request port
       taking a request in 47% and 41% of the cycles, AMOADDs 0.097 in
       both, mean latencies unchanged within a cycle. Write ack at most 4
       cycles in both runs. Seed 172: no loss, the L1s being limited by
       their hops, longest request 1,447 cycles.
   * - test_dma_poison_read
     - Line, narrow and WRAP reads of a line with an uncorrectable word must
       carry SLVERR on exactly the beats with an active lane in it and be
       logged. A corrected word answers OKAY and is scrubbed. A line fetched
       with SLVERR answers SLVERR on every beat and one fetched with RUSER
       set only on its word's beat.
     - ECC log, SLVERR by active lane
     - passes
   * - test_dma_poison_merge
     - Writes of one byte, seven bytes and a line with one byte of the word
       unstrobed keep an uncorrectable word poisoned, and two 4-byte beats
       covering it clear it. A whole-line write clears a poisoned word and
       removes the copy. A word fetched poisoned stays so beside a partial
       write of its line until it is written whole.
     - Poison never laundered
     - passes
   * - test_dma_ecc_merge_log
     - Partial DMA writes into words with errors, each followed by a DMA or
       L1 read of the line: two bytes and then all 8 bytes (one 8-byte beat)
       of a word with a double-bit error, three bytes and then all 8 bytes
       (two 4-byte beats) of words with a single-bit error, and one beat
       beside a double-bit and a single-bit error in other words of the
       line. A partial write merges into the line it reads, so we expect
       every word with an error in the line to be logged once per write, as
       for any operation that reads the line. Whether a whole-line write
       reads its line is not stated, so no whole-line write is counted here.
     - After every step, all ECC registers (counts, last corrected address
       and syndrome, first uncorrectable address and syndrome, overflow,
       scrub drop count) and the two ECC bits of IRQ_STATUS against the log
       model. The poison stays until all 8 bytes are written (SLVERR on the
       word's beat), and a corrected word is written back within 32 cycles
       of the B. The data read back is checked by the reference model.
     - passes (seed 170). A copy of the RTL with mutant M32 or M33 failed
       it, and so does the test with the event of the 8-byte write left out
       of the expectation.
   * - test_dma_scrub_bound
     - On an idle slice, a single-bit error is injected into one word of a
       line and the line is read by DMA in one of seven shapes: a line read,
       an 8-byte read of the word, a WRAP from the word, a read of beat 0
       with the word in beat 3, a line read with RREADY high in 30% of the
       cycles, a FIXED one-byte read and two 8-byte beats ending in the
       word. The stored codeword is watched between clock edges.
     - The line is rewritten within 10 cycles of the burst's last R beat
       (Data errors and poison). The word is counted and logged once, and a
       DMA read after the rewrite reports no event.
     - passes on seeds 173 to 177. A one-beat read is rewritten exactly 10
       cycles after its R beat, a line read 6, and the rewrite comes 20
       cycles before the last beat when RREADY holds the beats back. With
       the limit set to 9 the test fails.
   * - test_dma_wait_bound
     - Both DMA sides saturated with two bursts always queued: line reads on
       ARID 0 and line or one-beat writes on AWIDs 0 to 3, all hits on lines
       without copies, each write line used again only after the write
       buffer has moved on. Beside them, eight rounds in which six L1s read
       30 lines each from four sets of 24 tags (a miss stream with fills),
       three L1s queue AMOADDs and one L1 stores behind UPDATE transactions
       of two hot lines whose holders ack 60 cycles late (woken requests
       replayed at each completion), and 120 cycles in every L1 drops a line
       per cycle for 48 cycles (cleanup floods). With +LONE_READS=1 a read
       is sent only when the last one has been answered, and at most eight
       direct requests are in the slice at once (three flood L1s, two AMOADD
       L1s, one outstanding request each), so that a place is always free.
     - What we measure at the ports is the time from the later of the
       burst's ready point (AR handshake, or last W beat) and the previous
       operation of its side showing (first RVALID, or BVALID), less the
       idle latency of its kind measured at the start, to its own showing.
       Because a side offers one operation at a time, this is an upper
       bound on the wait. It must stay within 159 cycles (DMA slave port,
       Entry into the pipeline). For a lone read, whose offer starts within
       the idle latency of its AR, ``o_dreq_ready`` must be low from 32
       cycles after that point (2 cycles allowed for the port's register)
       until the entry.
     - Seed 178 passes: longest wait 57 cycles for reads and for writes
       over 1,269 and 1,208 operations, beside 1,156 cleanups and 498
       memory reads. Seed 191 with lone reads passes (longest read wait 42
       cycles).
   * - test_dma_dir_parity
     - Bad directory parity met by DMA line reads, a line write and a
       partial write, on lines with two and four copies at threshold 2. Each
       must send one FULL_INVAL and nothing else and be answered after it,
       with every copy gone, DIR_PARITY_COUNT and EPOCH one higher and the
       interrupt set.
     - FULL_INVAL, a DMA read registers nothing
     - passes
   * - test_dma_reset_mid_burst
     - Reset in a cycle with AW, W, AR, R and B valid and a W burst part
       sent, beside four L1 programs. Then, with RREADY and BREADY low, the
       port must take exactly 32 ARs and 8 AWs, and 40 random bursts and the
       L1 programs must complete correctly.
     - Reset rules, no buffer line lost
     - passes on seeds 156 and 159
   * - test_dma_first_cycle_after_clear
     - A line read and a line write offered through the reset and the array
       clear must be taken in the first cycle after the clear and answered
       correctly, and a partial write and reads back by DMA and an L1 follow.
     - Reset rules
     - passes
   * - test_partition_isolation
     - Class A (four L1s, ways 0 to 3) reads a four-line working set in
       each of eight sets, then works on it with loads and stores while
       class B (eight L1s and every DMA ID, ways 4 to 15) streams 960 line
       reads and stores and 200 DMA bursts to new lines of the same sets.
       After the first pass class A must read none of its lines from
       memory, take no way, and leave its CLASS_MISS_COUNT unchanged.
     - Isolation target
     - passes
   * - test_partition_random
     - Random class maps for the L1s and both DMA maps, random masks that
       overlap (one in five has a single way), 200 random operations per L1
       on two sets of twelve lines (one set of twenty on seed 212) and 150
       DMA bursts, while a map or mask is rewritten every 20 to 400 cycles.
       Seeds 201 (threshold 2), 202 (threshold 4, 10% atomics) and 212
       (threshold 1, eight L1s). The end checks of test_shared_random
       apply.
     - Victim check, CLASS_MISS_COUNT, all three invariants
     - passes
   * - test_partition_w1_mask_write_hold
     - Class A and the DMA reads share way 0, and a held fill keeps way 8
       locked. Way 0 is released to a waiting class-A miss while a DMA read
       also waits for it, and class A's mask moves to way 8 from 0 to 19
       cycles after the release, one offset in each of 24 sets. The DMA
       read must finish within 3,000 cycles into way 0.
     - No held way lost
     - passes
   * - test_partition_w2_amo_stream
     - Class A has way 0 alone, where it brought a counter. Eight L1s of
       another class send 480 AMOADDs to the counter, and class A misses on
       another line of the set in the middle of the stream. Four sets.
     - Miss within 4,000 cycles, every AMO returns a distinct step
     - passes
   * - test_partition_w3_mask_write_in_flight
     - Way 0, class A's only way, holds a line with four sharers whose acks
       to an UPDATE are held back 1,500 cycles. Class A's mask moves to
       the free ways 8 to 15 while a class-A miss is sent from 8 cycles
       before to 8 cycles after the write, one offset in each of 17 sets.
     - Miss within 600 cycles of the later of the two, before the UPDATE ends
     - passes
   * - test_partition_w4_miss_throughput
     - test_miss_throughput at 80 cycles with whole bursts, with four
       classes of two L1s on masks of four ways each. Every class first
       fills its ways of 128 sets with dirty lines and then reads 512 new
       lines that evict them.
     - Miss throughput, at least 0.25 lines per cycle
     - passes
   * - test_partition_w5_dma_install
     - Whole-line DMA writes with AWIDs 0 to 3 in the consumers' class
       (ways 0 to 3) install 32 packets in eight sets while DMA reads of the
       other ARIDs (ways 4 to 15) stream 320 lines through the same sets.
       Each packet must be in ways 0 to 3 at its B, and the consumers must
       then read every packet without a memory read.
     - Install into the writer's class
     - passes
   * - test_partition_update_stream
     - Class A has way 0 alone, holding a line with four sharers. Four L1s
       of another class send 160 writes to it, each an UPDATE, and class A
       misses on another line of the set. Four sets.
     - Miss within 4,000 cycles
     - passes
   * - test_partition_gate_order
     - While a class-A miss waits behind an AMO stream in its only way,
       another L1 sends a WR of a whole beat and then a RD of a line of the
       same set, six pairs in each of four sets. The RD must return the
       written beat as it leaves the slice.
     - Per-line arrival order under the set gate
     - passes
   * - test_partition_update_release
     - Way 0, class A's only way, is locked by an UPDATE whose acks come
       600 cycles late, and a class-A miss waits for it. The UPDATE's
       completion is the only release of the way. Four sets.
     - Miss within 400 cycles of the WACK
     - passes
   * - test_partition_two_classes_one_line
     - A held fill locks way 0, class A's only way. A class-A read and then
       a class-B read of one missing line arrive. For 300 cycles neither
       may finish or reach memory, and after the release the line must be
       read once and go into way 0. Four sets.
     - Arrival order, the older request's class
     - passes
   * - test_partition_registers
     - All 32 CLASS_MAP registers, both DMA maps and the four WAY_MASKs are
       read at reset, written with random values and read back twice, all
       writes ahead of the reads. Writes that leave no way set (0 and
       0xFFFF0000) and writes to CLASS_MISS_COUNT must give PSLVERR and
       change nothing. Then each class takes a RD, WR, AMO, LL and CAS
       miss, a merged read, a DMA read miss, a whole-line DMA install and a
       partial DMA write miss, beside a hit, a failed SC and DMA accesses to
       present lines, and CLASS_MISS_COUNT must equal the count of the
       first kind after every class.
     - Register map, CLASS_MISS_COUNT rules
     - passes
   * - test_partition_flush
     - Twelve L1s and both DMA maps in four classes (one class with way 12
       alone, two sharing way 0). Lines of the range are made dirty by every
       class, some with copies, and a range flush runs while L1s and the DMA
       port work outside the range. Then other lines are made dirty and a
       whole-slice flush runs beside traffic on the first pool. A mask and a
       class map are rewritten during each walk.
     - Use case 7 at FLUSH_DONE for the lines not requested since START
       (memory, no L1 copy, not in the slice, every earlier AW answered),
       victim check
     - passes
   * - test_partition_parity
     - The one-way class misses in a set where its only way holds a line
       with three copies and a flipped directory bit, so the victim's entry
       has bad parity. A write of class 1 then meets bad parity on a line
       in class 0's ways. Then random traffic of the four classes with flips
       of resident entries every 200 to 1,200 cycles.
     - One FULL_INVAL of the victim and no other message, the miss in way
       12, DIR_PARITY_ADDR, DIR_PARITY_COUNT and EPOCH, the repaired line
       still in its class's ways, victim check
     - passes
   * - test_partition_reset
     - Reset under L1 and DMA traffic with every class on narrow masks (L1
       0, ARID 0 and class 0 with one way each). Four reads from L1 0 and a
       DMA read of ARID 0 to one set are offered through the reset. Also
       run from a random register start (seed 231).
     - Reset values of every partition register during the array clear, AR
       taken in the first cycle after the clear and the request one cycle
       later, all five lines in the slice at once, CLASS_MISS_COUNT of
       class 0 equal to 5
     - passes
   * - test_partition_hit_latency
     - Four classes on disjoint masks of four ways, two L1s each. Each class
       fills 16 lines into its ways, then 128 reads one at a time hit lines
       of another class and of their own.
     - Hit latency target, no memory read, every line still in its filler's
       ways
     - passes
   * - test_partition_group_miss_throughput
     - test_miss_throughput at 80 cycles with whole bursts, one class per
       pair of L1s on disjoint masks. Each class fills its ways of 128 sets
       with clean lines, the next pair's class makes them dirty by hits,
       and the owners then read 2,048 new lines.
     - Miss throughput, at least 0.25 lines per cycle, lines stay in their
       filler's ways, ways taken per class
     - passes
   * - test_partition_contention_one_way
     - test_contention_latency's traffic with L1s 0 and 1 in a class that
       has way 0 alone, beside classes of 7 and 8 ways. The two L1s use 4
       lines of set 150 and 8 of set 151, so the class never has more than
       8 misses in one set, and the test prints the most it had.
     - Latency bound, histogram printed, victim check
     - passes
   * - test_partition_contention_amo
     - As test_partition_contention_one_way, and three more L1s of the
       one-way class send 300 AMOADDs to a counter in set 151, which the
       class keeps bringing back into way 0.
     - Latency bound, histogram printed, every AMO returns a distinct step
     - passes
   * - test_partition_write_waiter
     - Class A has way 0 alone, where a counter receives 480 AMOADDs from
       eight L1s of another class, and class A misses on another line of the
       set with a WR (seed 228) or an AMO (seed 229). Four sets.
     - Waiter within 4,000 cycles of acceptance while the stream still
       runs, its line in way 0, every AMO returns a distinct step
     - passes
   * - test_partition_hold_across_mshr
     - As test_partition_write_waiter with a RD, while six L1s keep the miss
       tracker full with reads of other sets from 200-cycle memory. The
       tracker's free mask is read inside the slice to place the miss when
       every entry is taken. Three sets.
     - Miss within 4,000 cycles of acceptance while the AMO stream still
       runs, its line in way 0, every AMO returns a distinct step
     - passes
   * - test_partition_hold_write_stream
     - Class A has way 0 alone, where line A has one sharer whose acks come
       30 cycles late. Four L1s of another class write A one at a time,
       each write accepted a fixed delay after the sharer's ack of the
       previous write's UPDATE, while a class-A read of another line of the
       set waits for way 0. The delay runs from 6 cycles before the ack to
       6 after it, with one stream of WRs and one of AMOs per delay, each
       running 6,000 cycles past the read's acceptance. 26 sets.
     - Read within 4,000 cycles of acceptance while the stream still runs,
       its line in way 0, every AMO returns a distinct step
     - fails at WRs 3 cycles after the ack (known issue), where the read
       waits for the whole stream of 144 writes
   * - test_partition_evicted_hit
     - Class P has way 1 alone and class Q way 0 alone. Way 1 holds line A,
       with a sharer or without, dirty or clean, and a class-P read of
       another line evicts it while a class-Q read of A is accepted 0 to 3
       cycles behind. The P2 stage is read inside the slice to count the
       rounds in which the read of A came right behind the eviction. 32
       sets.
     - Both reads answered, A in way 0 with its latest data
     - passes, the read of A right behind the eviction in 8 sets
   * - test_partition_model_handoff_mask
     - The pipeline model's trace for handing a released way only to a
       waiter whose mask holds it. Class 1 has way 1 alone and class 2 ways
       0 and 1. A fill into way 1 is held at memory for 1,500 cycles, and
       way 0 is locked by an UPDATE whose ack comes 300 cycles late or by
       an AMO stream. A class-1 read and then a class-2 read of the set
       miss. Four sets.
     - Class-2 read in way 0 before the fill is let go, class-1 read in way
       1 after it and within 4,000 cycles, every AMO returns a distinct step
     - passes
   * - test_partition_model_write_stop
     - The model's trace for the stop of new writes at P0. A class with ways
       0 and 1 misses while way 0 waits for a fill held 2,500 cycles and
       eight L1s of another class send 480 AMOs to a line in way 1. Four
       sets.
     - Miss in way 1 before the fill is let go, while the stream still
       runs, every AMO returns a distinct step
     - passes
   * - test_partition_model_hold_table_wait
     - The model's trace for a hold kept while its owner waits for a table
       entry. 28 dirty lines are evicted with their B held back 1,500
       cycles, which fills the pending-write list, and a class-A WR misses
       on a set whose only class-A way holds a dirty line under an AMO
       stream from four L1s. Three sets.
     - Write miss within 4,000 cycles, after a B has freed an entry and
       while the stream still runs, its line in way 0
     - passes
   * - test_partition_hold_line_order
     - A class-A read waits for way 0, locked by an UPDATE of line A, and
       the miss tracker fills with 24 reads held at memory before the
       UPDATE completes. L1 Y then reads A, and L1 X sends a WR and a RD of
       A. The UPDATE's ack comes one cycle later in each of five sets.
     - Y's read is a hit within 8 cycles, the WR is answered only after the
       waiting read's memory read, X's RD returns the written beat
     - fails in the first two sets (known issue), where the WR is answered
       while the read waits for a tracker entry
   * - test_partition_map_window
     - An L1 moves between a class with way 2 and one with way 9 by
       CLASS_MAP writes, and its read of a missing line is accepted from 4
       cycles before to 6 cycles after each write completes. 36 sets.
     - Inside the window of 0 to 2 cycles either class's way, outside it
       the class in force, the window's cover point counted for each read
       inside it
     - passes
   * - message model at 3/2/2
     - Message-level protocol model, three L1s, two addresses, threshold
       two, with a parity event. Two L1s, two addresses and threshold one
       with writes, LL, SC, CAS and AMO. Two L1s, three addresses and
       threshold one with two parity events.
     - No deadlock, data and count invariants
     - passes (make model)
   * - message model at 3/3/3 and 4/2/2
     - The same model at the larger sizes, without the parity event, and
       at 3/3/3 without evictions on their own.
     - No deadlock, data and count invariants
     - passes, full state space (make model)
   * - pipeline model
     - Cycle-level model of the pipeline, its tables, stalls and bypasses.
     - No deadlock, arrival order
     - passes, full state space (make model)
   * - formal at 3 L1s, two sets of two ways
     - Proof on the RTL that every request gets exactly one response and
       every answer retires exactly one count, with its depth stated.
     - One response, one count
     - the accounting of the coherence table and sink, the formatter, the
       wait buffer, the pipeline, the ingress and the miss tracker proved
       by induction, the slice bounded (make formal); depths and gaps in
       the Formal section
   * - gate-level top-level test
     - The synthesized netlist runs test_hit_latency and, started from X,
       leaves reset with every control output known.
     - Reset rules
     - passes (make pnr)
   * - timing at 533 MHz
     - Synthesis and layout at the slow and fast corners, every path group
       with no negative slack, the ports at BC also against the BC tree.
     - 533 MHz
     - synthesis estimate meets it at the slow corner (make synth); the
       routed layout meets setup and hold at WC and BC (make pnr)

Formal
======

The formal harness (``fel_l2_formal``) wraps the whole slice at reduced
sizes and builds every input of the slice from a free input, folding
illegal values into legal ones instead of assuming them away. The same
harness therefore runs under the solver (``make formal``) and under the
simulator with random inputs (the unit test ``formal``). Under the solver
each property is an immediate assertion of one expression, and in
simulation it is the concurrent assertion written beside it. The slice
jobs are bounded. The accounting itself is proved unboundedly, by
induction, on the units that carry it, each in a harness of its own built
the same way. Most facts these proofs take of their inputs are proved on
the units that drive them, and the rest are listed as not proved (see Unit
proofs and Chain of assumptions below).

The sizes come in as defines that the package reads, from the harness's
own file list. The product build sets none of them.

.. list-table:: Sizes of the formal build
   :header-rows: 1
   :widths: 40 20 40

   * - Size
     - Value
     - Product
   * - L1s (L1 id width)
     - 3 (2 bits)
     - 512 (9 bits)
   * - Sets, ways
     - 2, 2
     - 256, 16
   * - Set and tag bits
     - ``addr[12]``, ``addr[39:13]``
     - ``addr[19:12]``, ``addr[39:20]``
   * - Miss tracker, line buffers, pending writes
     - 2, 2, 2
     - 24, 8, 28
   * - Coherence table, wait buffer, response slots
     - 2, 4, 2
     - 16, 25, 8
   * - Miss targets, reservations, reservation timeout
     - 2, 2, 16 cycles
     - 4, 32, 16384 cycles
   * - Transaction id width
     - 2 bits
     - 8 bits

At these sizes every array is below the macro threshold, so the wrappers
select their behavioral models and keep their ports.

Environment
-----------

The harness drives the ports as follows.

* Every channel keeps valid and its payload until the transfer, and reset
  of the slice resets the environment too (L1s, networks and memory).
* Direct requests come from L1s 0 to 2, to 8 lines of slice 0 (two sets,
  four tags), with any opcode including the two bad ones, any offset and
  any AMO code. Unused fields are zero. A WR has one or two flits, and the
  second carries the first's source, tid and address. A tid is not reused
  before the last flit of its response.
* Acks and cleanups are free apart from a source below 3 and a line of the
  slice. They need not answer anything, so every kind of protocol error is
  possible and no other L1 obligation is assumed.
* The memory side returns four R beats for an outstanding ARID and a B
  only for an outstanding AWID once every accepted AW has had its W burst.
  RRESP, RUSER and BRESP are free, so poisoned and failed lines are in.
* The APB port runs legal single accesses to any register offset below
  0x100, so thresholds, L1_PRESENT, flushes and ECC clears happen at any
  time.
* In the proof, write data, operands and read data are zero, because data
  values take no part in the properties and cost the solver most. Poison
  still arrives by RRESP and RUSER. The simulation run uses random data.

This free environment is what the ``bmc`` and ``cover`` jobs see. It runs
out of depth long before a miss completes, so narrower environments are
built from the same harness by a define. Both replace inputs by
constants instead of assuming them, which lets the solver drop the logic
behind them, and all are formal-only. The simulation run always uses the
free environment.

.. list-table:: Restricted environments
   :header-rows: 1
   :widths: 22 78

   * - Define (jobs)
     - Environment
   * - ``FEL_FORMAL_ONE_LINE`` (``line_bmc``, ``line_cover``)
     - Reset lasts exactly one cycle. The response and coherence networks
       never stall, AR is always ready and R beats flow whenever a read is
       open, RRESP and RUSER are zero, and the APB port is idle. Requests
       are single-flit RD or WR from L1 0 or 1, at any time, to line 0.
       Acks and plain cleanups from L1 0 or 1 for that line stay free, so
       protocol errors are still in. The AXI write side is as above.
   * - ``FEL_FORMAL_STORY`` (``story_bmc``, ``story_cover``)
     - As the one-line environment, but the requests are fixed: L1 0 reads
       (tid 0), L1 1 reads (tid 0) and L1 0 writes (tid 1, all bytes),
       each offered from reset until taken. An L1 that is sent an UPDATE
       acks it at once with the right index (the lowest such L1 first).
       L1 1 sends one plain cleanup as soon as its line response has
       ended. R beats answer the lowest open ARID. What is left free is
       the AXI write side and the data below.
   * - ``FEL_FORMAL_STORY_ATOMIC`` (``atomic_cover``)
     - As the story, but the one request is L1 0's 64-bit AMOADD (tid 0)
       to line 0.
   * - ``FEL_FORMAL_FLUSH`` (``flush_cover``)
     - As the one-line environment, but only L1 0 takes part: its
       requests are reads with tid 0, it sends no ack, and the APB port
       may start a write of FLUSH_CTRL with START (a whole-cache flush) at
       any time. When the reads come, when the flush starts and when L1 0
       sends a plain cleanup of the line are free.
   * - ``FEL_FORMAL_DMA`` (``dma_bmc``, ``dma_cover``)
     - As the flush environment without the flush: L1 0 reads line 0 with
       tid 0 whenever it likes, sends no ack and drops its copy by a plain
       cleanup at any time. A DMA master sends reads and writes with ID 0
       or 1, each an INCR of one to four 16-byte beats on line 0 from any
       beat of the line, or on the same line of slice 1 with its slice bit
       set. Bursts that run past the end of the line are refused with
       SLVERR and those of slice 1 with DECERR. W beats come before or
       after their AW, and RREADY and BREADY are free.

In all restricted environments the data array, the miss tracker's line
data, the write-back buffer's line data and the response slots' data are
cut out of the model (the ``cutpoint`` command in the job script), so
every read of them returns a fresh free value. The properties do not look
at data, and a free value is a superset of the real one, so an assertion
that holds on the cut model holds on the slice. The cost is that the
SECDED decoders see arbitrary words, so corrected and uncorrectable errors,
scrubs and poisoned responses can occur at any read. A cover point reached
on the cut model is reachable in the slice only if its trace does not rely
on such an error, which we checked in the story traces listed below.
The DMA jobs also cut the read buffer's data and poison and the write
buffer's rows, for the same reason.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - a_quiet_in_reset
     - While ``i_rst_n`` is low no ready and no valid of the slice is high,
       APB ``o_apb_pready`` included.
   * - a_quiet_in_clear
     - During the array clear after reset the slice takes no request, ack
       or cleanup and offers no response, coherence request or AXI
       transfer.
   * - a_response_expected
     - Every response flit goes to an L1 and tid with a request
       outstanding, has the kind that answers that request (or
       ``DRSP_ERROR``), and carries the next beat, with ``last`` on beat 3
       of a line and on every single flit. With the harness clearing the
       tid at the last flit, a second response is a failure.
   * - a_answer_ends_once
     - The acks and cleanups accepted equal those still held on the way
       (sink registers, the two cleanup queues, P1 to P3) plus those that
       have ended, where each ends in exactly one of a coherence table
       count, a directory registration written in P3, a protocol error
       (reported, or held for a cycle in the table's registered error
       count) or one of the two specified drops.
   * - a_cleanup_one_registration
     - A cleanup that writes its directory entry takes exactly one off the
       count read in P2.
   * - a_one_full_inval, a_one_transaction_per_line
     - At most one FULL_INVAL is open, and no two open transactions share a
       line.
   * - a_creq_legal
     - A coherence request goes to a present L1 or is a broadcast, for a
       line of the slice.
   * - a_drsp_held, a_creq_held
     - The slice keeps a stalled response or coherence request and its
       payload until it is taken.
   * - a_ar_line_once, a_ar_id_free, a_aw_id_free
     - No second read of a line in flight, and no ARID or AWID reused while
       in flight.
   * - a_ctab_open_legal, a_ctab_value_legal
     - The pipeline opens a transaction only in a free entry, for a line
       with no open transaction, with a count above zero (at most 4 for an
       UPDATE or INVAL), and no FULL_INVAL while one is open or with a held
       response. An atomic value goes only to an entry that waits for one.
   * - a_rsp_cmd_legal, a_rsp_beats_legal, a_rsp_value_legal
     - A response command goes to the free slot the formatter offers, with
       one target unless it is a line response, and a beat or an atomic
       value only to a slot that waits for it.
   * - a_rsp_credit_chain
     - The ingress's response credits, the operations in P1 and P2 that
       took one, an operation in P3 with a response command, the busy
       slots and a freed slot's pulse add up to the slot count.
   * - a_p2_outcome_timed, a_hold_unused_owned
     - Every operation that enters P0 with a wait slot has its P2 outcome
       two cycles later with that slot, and P2 reports unused only holds
       the slot has.
   * - a_wait_alloc_legal, a_one_grant, a_ops_classified
     - The ingress gives a wait slot only when one is free, parks at once
       only behind an older slot of the chain, and sends at most one
       operation into P0 a cycle, in the form the pipeline proof takes.
   * - a_pipe_request_answered_once, a_pipe_parked_unanswered,
       a_pipe_credit_once, a_pipe_open_placed, a_pipe_credit_carried,
       a_pipe_outcome_legal (simulation only)
     - The concurrent twins of the pipeline proof's properties of the same
       names.
   * - a_replay_in_bound (simulation only)
     - A woken waiter replays within the specification's latency bound of
       4,000 cycles.
   * - a_dma_r_expected
     - A DMA R beat is the next beat of the oldest read in flight of its
       ARID, with RLAST on its last beat alone. A refused read carries its
       error on every beat and an accepted one OKAY or SLVERR, and no
       beat of another burst comes while one is part way out. The
       expected error comes from the interface's burst rules.
   * - a_dma_b_expected
     - A DMA B answers the oldest write in flight of its AWID, only once
       all its W beats are in, with the response the burst rules give.
   * - a_dma_taken_legal
     - The slice takes no more DMA reads or writes than its buffer lines
       and no W beat without a write that waits for one.

Unit proofs
-----------

The slice as a whole is too large for induction, so the accounting is
split along the units that carry it (the coherence table with the sink,
the response formatter, the ingress with its wait buffer, the pipeline,
and the miss tracker with the write-back buffer), and each unit is proved
on its own by k-induction (the ``smtbmc`` engine with Yices) at the formal
sizes. Each unit harness in ``dv/formal/`` instantiates the unit, drives
every input from a free input and folds the few inputs that the unit
relies on into the form that the slice promises. The strengthening
invariants that make the accounting provable step by step are written as
assertions of their own, so the induction checks them too. The harnesses
of the table, the formatter, the wait buffer, the ingress and the miss
tracker (five harnesses) run in simulation with random inputs as the unit
test ``formal_units``, where every property is its concurrent twin. The
pipeline's harness is formal-only, because the pipeline's own assertions
refuse the illegal operations that random inputs make. The concurrent
twins of its properties run in the slice harness instead. Two more
harnesses prove what the others take of the units that drive their
inputs: the ingress's issue into P0 together with the flush walker, and
the register block's L1_PRESENT. Both are formal-only for the same
reason, and the twins of the issue properties are ``a_wait_alloc_legal``,
``a_one_grant``, ``a_ops_classified`` and ``a_rsp_credit_chain`` of the
slice harness. The two DMA harnesses (see DMA port) assume their
environment's rules instead of folding them, so they are formal-only too,
and the twins of their properties sit at the end of the two DMA units,
where the ``dma_rd`` and ``dma_wr`` unit tests and the top-level tests run
them.

Two harnesses hold the ingress, and they prove different facts of it.
``fel_ingress_formal`` follows every request, DMA offer and cleanup from
its port to a wait slot or into P0 (``ingress_kind``): none is lost,
duplicated, reordered or changed. Its DMA offers are held until taken, as
the DMA units hold them. ``fel_issue_formal`` adds the flush walker and
proves the form and timing of what enters P0, the use of wait slots and
the response credits (``issue_kind``), and also the DMA caps and the
spacing of partial DMA writes. Both also assert the wait buffer's
folds and the operation form, as ``a_ingress_alloc_legal`` and
``a_ingress_op_formed`` in the first and the ``a_issue_`` properties in
the second. The chain of assumptions cites ``issue_kind`` alone for these,
because its harness runs the walker instead of folding its operation and
its properties are the stronger ones (a park exactly when ordered, only a
flush operation by set and way). The two ``a_ingress_`` properties stay
as invariants of their own proof.

.. list-table:: Unit harnesses
   :header-rows: 1
   :widths: 18 22 60

   * - Harness
     - Units
     - Free inputs and folded inputs
   * - ``fel_coh_formal``
     - Coherence table and the ack and cleanup sink
     - Free: the ack and cleanup ports, the sink's ready, the pipeline's
       decrements (any index, any time), the pipeline's take of the
       sink's cleanup queue, the formatter's ready for completions, and
       the ingress's report of a queued cleanup of the FULL_INVAL line.
       Folded: an open goes to a free entry, for a line with no open
       entry, with a count of 1 to 4 for an UPDATE or INVAL and above zero
       otherwise, no FULL_INVAL while one is open and none holding a
       response. An atomic value goes only to an open entry that waits for
       one.
   * - ``fel_rsp_formal``
     - Response formatter
     - Free: commands of any kind with one to two targets (a line response)
       or one target (any other), beats, atomic values, completions and
       the response port's ready. Folded: a command comes only while the
       harness holds a response credit, which it takes per command and
       gets back from ``o_slot_free`` as the ingress does, and goes to the
       slot the formatter offers. A beat goes only to a live line slot that
       lacks it, and a value only to a slot that waits for one.
   * - ``fel_wait_formal``
     - Wait buffer of the ingress
     - Free: new operations (any of four lines in the two sets, ordered or
       not, by line or by set and way), replay grants, the P2 decision
       (leave or park, any class, any key, any subset of the holds it
       was replayed with reported unused), every wake-up event and the pipeline's
       report of a fill into any set and way. Folded: an operation is
       taken only with a free slot, parks at once only behind an older
       slot of its chain, and at most one operation enters P0 a cycle. A
       set-and-way operation parks keyed to a line of its own set, as the
       line it finds in its way is. The pipeline is a two-cycle delay from
       P0 to the P2 outcome of every slotted operation.
   * - ``fel_pipe_formal``
     - Pipeline P0 to P3 with the tag and directory arrays
     - Free: every input, so the tables' lookups, the miss tracker, the
       write-back buffer, the write passes, the kept ways and the array
       contents are arbitrary. Folded: operations come as the ingress sends them
       (requests, flushes and scrubs own a wait slot and fills and
       cleanups none, only a flush operation goes by set and way, a
       request without an error has a known opcode and AMO code, and an
       atomic is aligned). The table's free entries and
       FULL_INVAL flag change only as the table allows (an entry is taken
       and the flag raised only by the pipeline's open of the cycle
       before).
   * - ``fel_issue_formal``
     - Ingress with its queues and wait buffer, and the flush walker
     - Free: every input of the ingress and of the flush walker apart from
       the P2 outcome, so requests, cleanups, fills, scrubs, flushes,
       credits returned and wake-up events come at any time and with any
       payload. Folded: the P2 outcome of each slotted operation comes two
       cycles after it entered P0, with its slot, any class, key and park
       decision, and reports unused only holds the slot has.
   * - ``fel_csr_formal``
     - Register block
     - Free: every input, with the APB port running legal transfers (a
       setup cycle, then one access cycle with the same address,
       direction, data and strobes) to any address, of any data and
       strobes.
   * - ``fel_ingress_formal``
     - The whole ingress: request reassembly, request, cleanup and scrub
       queues, arbitration and wait buffer
     - Free: request flits, cleanups (any source and line, at any time),
       DMA read and write offers, held until taken,
       the FULL_INVAL line, fills, flush and scrub requests, the array
       clear's ready, credit returns, the P2 decision (leave or park, any
       class, key and unused holds), every wake-up event and fill report.
       Folded in the proof: the first four rows of the table below. The
       simulation also folds the last three, because the ingress's own
       assertions check those inputs.
   * - ``fel_mshr_formal``
     - Miss tracker and write-back buffer, with their line stores
     - Free: the lines, targets and read flag of requests, each request's
       choice to merge or allocate, the fill port's ready, AR, AW and W
       ready, RRESP, RUSER and the interleaving of R beats, and victims of
       any line. Read and victim data are zero. Folded, by the unit that
       drives the input in the slice:

       * Pipeline. Requests pass P1 to P3 one a cycle, and the tracker is
         looked up with the line in P1. A request merges in P3 only if
         that lookup, corrected as the pipeline corrects it for the
         commands of P3 in its P1 and P2, found the entry mergeable, and
         allocates only if it found no entry, taking an entry of the free
         mask of its P2 less the one P3 allocates then. P3 sends at most
         one command, and a fill reaches P3 three cycles after P0.
       * Pipeline. A victim takes a free line buffer and pending-write
         entry, picked from the P2 free masks.
       * Ingress. The fill request taken at the handshake enters P0 in the
         same cycle, as the tracker offers it.
       * Coherence table. An entry that waits for its victim's
         invalidation is notified once, after its allocation.
       * Data array. Each beat of a victim arrives once, after its
         buffer's allocation.
       * Memory, which is environment. An accepted AR gets exactly four R
         beats with RLAST on the fourth, and a B comes only for an AWID in
         flight once every accepted AW has had its W burst.

       The properties also hold with the notification and the victim
       beats left free (trial runs of ``mshr_kind`` with those two folds
       removed passed). The folds stay because the simulation run needs
       them to keep the tracker's and the buffer's own assertions quiet.
   * - ``fel_dma_rd_formal``
     - DMA read side with its read buffer
     - Free: the AR channel (any ID, address, length, size and burst, so
       refused bursts too), RREADY, the ingress's ready for offers and
       the read buffer's poison. Read data is zero. Assumed: AR keeps
       valid and payload until taken, the array clear ends once after
       reset, the slice id does not change, and the data unit writes each
       bank of a slot once, in a cycle after the ingress took the slot's
       offer.
   * - ``fel_dma_wr_formal``
     - DMA write side with its write buffer
     - Free: the AW and W channels (any burst, W before or after its AW,
       any strobes), BREADY, the ingress's ready for offers, the data
       unit's bank reads and the P3 report's B flag. Write data is zero.
       Assumed: AW and W keep valid and payload until taken, the array
       clear ends once after reset, the slice id does not change, P3
       reports a write once, in a cycle after the ingress took its offer,
       and the coherence table sends the B of a reported write whose B it
       holds, once.


The ingress harness builds its expected requests and cleanups from the
inputs, by the interface's rules, and never from the ingress. A request's
header and error come from its first flit, and each flit brings one data
part. A few more free bits serve the simulation only. One maps every line
input onto four lines of the slice, and with it a table or miss release
names the key of a parked waiter, so that lines meet and waiters wake. Two
bits each thin out fills, cleanups, flushes and scrubs, which would
otherwise keep requests out of P0. These bits only select, so every input
sequence stays possible for the solver.

.. list-table:: Folds of the ingress harness
   :header-rows: 1
   :widths: 40 20 40

   * - Fold
     - Driven by
     - Where it is checked
   * - The second flit of a WR follows its first at once and carries the
       first's ``src``, ``tid``, ``op`` and ``addr`` with ``last`` set.
       Only a WR has two flits.
     - L1s and the request network
     - In the proof, see Chain of assumptions
   * - The slice id does not change after reset.
     - The slice's strap input
     - In the proof, see Chain of assumptions
   * - A flush operation is the walker's: kind flush, by set and way, a
       line of tag zero in its set, all other fields zero.
     - Flush walker
     - In the proof, see Chain of assumptions
   * - Every slotted operation has its P2 outcome two cycles after P0,
       with its slot.
     - Pipeline
     - In the proof, see Chain of assumptions
   * - Simulation only: a fill is held until it is taken.
     - Miss tracker
     - The miss tracker's a_fill_stable and the ingress's a_fill_held, in
       simulation only
   * - Simulation only: no more response credits come back than were
       taken.
     - Pipeline (P2 return) and formatter (slot free)
     - In parts unbounded (a_pipe_credit_once, a_rsp_credits), as a whole
       a_rsp_credit_chain on the slice, bounded
   * - Simulation only: a P2 outcome has a known class, reports unused
       only holds the slot has, and keys a flush operation to a line of
       its own set.
     - Pipeline
     - The holds by a_hold_unused_owned on the slice, bounded, and the
       class by the wait buffer's own assertion in simulation. The key's
       set is not checked.

The proof needs the P2 timing, because an outcome for a slot that is not
in flight would bring a free slot into use with a stale operation. It does
not need the three simulation-only folds, which the solver does not see.

.. list-table:: Unit properties
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - a_coh_answer_ends_once
     - The acks and cleanups taken at the ports plus the pipeline's
       decrements equal those still in the sink (port registers and queue),
       plus those the pipeline took from the queue, plus those that ended
       in exactly one table count, one protocol error (reported, or held
       for a cycle in the table's registered error count), or the drop of a
       plain cleanup under a FULL_INVAL. No error is left out of the sum.
   * - a_coh_count_step
     - Each open entry's count in the next cycle is its count less the
       answers of the right kind addressed to it this cycle, and zero if
       they are more, computed by the harness from the sink's outputs.
   * - a_coh_zero_iff_closed, a_coh_retire_at_zero
     - An open entry is closed exactly when its count is zero, and an entry
       retires only closed, at zero and with no atomic value pending.
   * - a_coh_one_completion, a_coh_cpl_retires
     - The transactions opened with a held response equal the completions
       sent plus the open entries holding one, and a completion leaves
       only with its entry's retirement.
   * - a_coh_sink_one_outcome
     - A cleanup in the sink has at most one outcome (FULL_INVAL count,
       INVAL count, queue, protocol error, drop).
   * - a_coh_free_clean, a_coh_lines_unique, a_coh_full_once,
       a_coh_full_flag, a_coh_hold, a_coh_close_order, a_coh_sink_queue
     - Invariants: a free entry has count zero and is not closed, no two
       open entries share a line, at most one FULL_INVAL is open and the
       table's flag says so, a held completion belongs to one closed entry
       with a response, of any two closed entries exactly one is older in
       the age matrix, and the sink queue's pointers agree with its count.
   * - a_coh_taken_by_open, a_coh_full_by_open
     - An entry that was free is taken only by an open of it in the cycle
       before, and the FULL_INVAL flag rises only after an open of a
       FULL_INVAL in the cycle before.
   * - a_rsp_one_response
     - The targets of the accepted commands plus the accepted completions
       equal the last flits taken at the port plus those still owed by the
       busy slots (the head slot from its current target on), the
       completion queue and the output register.
   * - a_rsp_slot_offered_free, a_rsp_credits
     - A command never finds its offered slot busy, and the credits held,
       the busy slots and a freed slot's pulse add up to the slot count.
   * - a_rsp_order, a_rsp_order_distinct, a_rsp_head_state,
       a_rsp_busy_clean, a_rsp_cpl_count, a_rsp_free_pulse
     - Invariants: the send order holds every busy slot exactly once, the
       head's target and beat counters stay within its command, a busy
       slot holds a well-formed command, and the queue counts are in range.
   * - a_wait_no_op_lost
     - The operations given a slot equal those that left at P2 plus the
       slots in use.
   * - a_wait_carried_once, a_wait_flight_line
     - A slot is in flight exactly when one of P1, P2 or the registered
       outcome carries it, and that stage carries the slot's own line and
       the holds it was replayed with, which are still the slot's own.
   * - a_wait_issue_ready
     - A replay is always of a woken slot.
   * - a_wait_followers, a_wait_age_order, a_wait_line_keyed
     - Invariants: a follower waits only behind older used slots of its
       own line, or a request behind an older set-and-way operation of its
       set, and the age matrix is a strict, transitive order of the used
       slots. Only a set-and-way operation parked in the line class chains
       by its key, and a set-and-way operation's key stays in its own set.
   * - a_wait_chain_by_key
     - A new request chains behind a set-and-way operation only while that
       operation is parked in the line class on the request's line.
   * - a_wait_slot_held, a_wait_kept_way, a_wait_handoff
     - A slot is used exactly from its allocation to its leave at P2, as
       the harness counts them. The buffer reports a kept way for a slot
       exactly while a set-and-way operation holds it and in the cycle
       after it leaves, with the set and way the operation was given, and
       in the cycle after the slot hands a way hold on, with that way. The
       buffer's hand-off register agrees with these tails.
   * - a_wait_flush_no_way_token
     - A set-and-way operation never holds a way token.
   * - a_wait_replay_flush_first, a_wait_kept_no_owner
     - While a set-and-way operation is woken, the replay candidate is one,
       and no slot holds a way that a release or hand-off gave while a
       set-and-way operation kept it.
   * - a_wait_out_sel
     - The registered outcome's one-hot slot names the slot of its index.
   * - a_pipe_request_answered_once, a_pipe_parked_unanswered
     - A request that leaves at P2 is answered in P3 by exactly one of a
       response command, a transaction holding its response, a new miss
       that takes it as a target, or a merge into a miss. A request that
       parks is answered by none.
   * - a_pipe_clnup_carried, a_pipe_clnup_one_end
     - A cleanup that enters P0 is in P3 three cycles later and ends there
       in exactly one of a table decrement, a protocol error, the drop for
       bad parity, a directory write, or the drop under the FULL_INVAL that
       P2 found.
   * - a_pipe_p2_timed, a_pipe_credit_once
     - Every slotted operation has its P2 outcome two cycles after P0 with
       its own slot, and a request or fill in P2 either returns its
       response credit or has a response command in P3, never both.
   * - a_pipe_cmd_legal, a_pipe_open_legal
     - A response command has a defined kind and goes to the slot the
       formatter offers, with one target unless it is a line response, and
       a FULL_INVAL holds no response. Open counts come from the
       directory, whose contents are free here, so they are checked only
       on the slice.
   * - a_pipe_open_placed
     - An open goes to an entry the table reports free, and a FULL_INVAL
       opens only while the table reports none open.
   * - a_pipe_credit_carried
     - A request or fill is in P2 exactly two cycles after it entered P0.
   * - a_pipe_outcome_legal
     - A P2 outcome has a defined class, reports unused only holds its
       operation entered P0 with, and a set-and-way operation parks keyed
       to a line of its own set.
   * - a_pipe_mshr_cmd_looked, a_pipe_mshr_look_carried
     - P3 sends at most one command to the miss tracker. A merge goes to
       the entry that the operation's P1 lookup, corrected for the
       commands of P3 in its P1 and P2, found mergeable, and an allocation
       is for the line looked up, which that lookup found in no entry,
       into an entry of the free mask of its P2 less the one P3 allocated
       then. P2 registers the same corrected lookup.
   * - a_pipe_fill_carried, a_pipe_wb_alloc_picked
     - A fill that enters P0 frees its entry in P3 three cycles later, and
       nothing else does. A victim takes a line buffer and pending-write
       entry of the free masks of its P2 less those P3 took then. These
       four pipeline properties have no twin in the slice harness. The
       tracker's own assertions on its commands check their effect in
       every simulation.
   * - a_issue_alloc_legal, a_issue_one_into_p0, a_issue_p0_slot
     - The ingress gives a wait slot only when one is free, parks a new
       operation at once exactly when it is ordered behind an older slot,
       names a set and way only for a flush operation, sends at most one
       operation into P0 a cycle, and a slotted one is the replay or the
       new operation with its own slot, line, set-and-way flag and holds.
   * - a_issue_op_classified, a_issue_first_classified,
       a_issue_queue_classified, a_issue_slots_classified
     - An operation into P0 has a wait slot exactly when it is not a fill
       or a cleanup, goes by set and way only as a flush operation, and a
       request without an error has a known opcode and AMO code and is
       aligned if atomic. The same holds of the first flit of a write,
       every request in the request queue and every wait slot, whose kind
       is a request, flush or scrub.
   * - a_issue_flush_formed
     - The walker's flush operation is the tag-zero line of its set, by
       set and way, with every other field zero.
   * - a_issue_fill_into_p0
     - A fill taken at the ingress's fill port enters P0 in the same
       cycle, as offered, and no other fill enters P0.
   * - a_issue_credit_held
     - The ingress takes a response credit only while it holds one.
   * - a_issue_carried_once, a_issue_age_order, a_issue_queue_shape
     - Invariants: as in the wait buffer proof, a slot is in flight exactly
       when one stage carries it and age is a strict order, and the
       request queue's tail is a count past its head.
   * - a_ingress_req_once
     - The requests completed at the request port (a single flit, or the
       second flit of a WR) equal those given a wait slot plus those in
       the request queue.
   * - a_ingress_req_in_order, a_ingress_req_to_slot
     - A request given a slot is the oldest one not yet given one, and in
       every field it is the request the harness built from its own
       flits. It parks at once or enters P0 with that slot, and a slot
       was free.
   * - a_ingress_clnup_once, a_ingress_clnup_in_order
     - The cleanups taken at the ingress's cleanup port equal the cleanup
       operations sent into P0 plus those queued, and each one sent
       carries the source and line of the oldest one queued.
   * - a_ingress_full_queued
     - The ingress reports a queued cleanup of the FULL_INVAL line exactly
       when its queue held one in the cycle before.
   * - a_ingress_alloc_legal
     - The ingress gives a wait slot only when one is free, parks at once
       only an ordered operation behind its chain, and never sends a new
       operation and a replay in one cycle.
   * - a_ingress_op_formed
     - Every operation into P0 has the form the pipeline proof takes.
   * - a_ingress_first_flit, a_ingress_req_queue, a_ingress_clnup_queue,
       a_ingress_slot_formed, a_ingress_carried_once, a_ingress_age_order
     - Invariants: the ingress holds a first flit exactly when the harness
       does, as the request built from it. Both queues hold the harness's
       requests or cleanups in order, with pointers that agree with the
       count. Every used wait slot holds a request, flush or scrub in the
       pipeline's form. A slot is in flight exactly when P1, P2 or the
       registered outcome carries it, and the age matrix is a strict order
       of the used slots.
   * - a_mshr_target_once, a_mshr_tracked_once
     - The targets taken by allocations and merges equal those answered by
       fill passes in P3 plus those held by valid entries, counted in all
       and for one target value chosen freely at reset. No target is lost
       or answered twice.
   * - a_mshr_fill_targets, a_mshr_answer_live, a_mshr_fill_once
     - A fill pass answers exactly the targets its entry holds, and only
       for an allocated entry whose fill request was taken. The fill
       request of an allocation is taken once.
   * - a_mshr_merge_open, a_mshr_alloc_free
     - A merge finds a free target slot in a valid entry whose fill request
       has not been picked, and an allocation finds its entry idle. These
       are the tracker's own rules for its commands, so they follow here
       from the pipeline's timing.
   * - a_mshr_line_in, a_mshr_copy_once, a_mshr_copy_held, a_mshr_lb_held
     - A taken fill has its whole line, from exactly one copy of the line
       buffer that the allocation found, or else from exactly four R beats.
       That line buffer stays valid with the entry's line until the copy,
       and is complete when it is copied.
   * - a_mshr_ar_id_free
     - No AR goes out for an ARID with R beats still owed.
   * - a_mshr_fill_carried, a_mshr_fill_copy, a_mshr_settle,
       a_mshr_line_source, a_mshr_read_beats, a_mshr_lines_unique,
       a_mshr_lookup_held
     - Invariants: a picked fill request is carried by exactly one of the
       fill stage and P1 to P3 with its entry's line and targets, and the
       entry is released exactly while its fill is in P2 or P3. A picked
       entry is closed to merges and has its line in. The phase agrees
       with where the line comes from, and the R beats owed, staged and
       counted add up to one burst. No two valid entries, and no two
       newest line buffers, share a line. What P2 holds of its lookup, and
       what P3 commands, still agree with the entries.
   * - a_csr_l1_present_range
     - L1_PRESENT stays between 1 and the L1 count.
   * - a_csr_flush_range_held
     - RANGE, FLUSH_BASE and FLUSH_LIMIT keep their values in every cycle
       after one in which STATUS reads FLUSH_BUSY = 1, a START held by the
       array clear included.
   * - a_wait_line_wake_bound, a_wait_class_wake_bound
     - Progress: a head waiter parked in the line class is ready to replay
       in the cycle after its line's table entry or miss retires, and a
       freed table entry, miss, line buffer or FULL_INVAL slot leaves a
       waiter of its class ready in the next cycle whenever one waits.
   * - a_wait_fill_wake_bound, a_wait_keep_wake_bound
     - Progress: a set-and-way operation parked as a head waiter in the
       way class is ready in the cycle after a fill into its own way. The
       way of a set-and-way operation that leaves at P2 is released in the
       next cycle, and that leaves a head waiter of the way class in its
       set ready one cycle later whenever one waits then.
   * - a_dma_rd_beat_expected, a_dma_rd_no_interleave
     - An R beat is the next beat of the oldest read in flight of its
       ARID, with RLAST on its last beat alone, so every AR gets exactly
       AxLEN + 1 beats in AR order per ARID. A refused read carries its
       DECERR or SLVERR on every beat, an accepted one OKAY or SLVERR and
       only once all four banks of its line are in. No beat of another
       burst comes while one is part way out.
   * - a_dma_rd_offer_legal
     - An offer to the ingress is of a slot in use that was not refused
       and whose offer has not been taken.
   * - a_dma_rd_slots_kept, a_dma_rd_alloc_free
     - A read buffer slot is in use exactly from its AR to its last R
       beat, and an AR is never taken into a slot in use.
   * - a_dma_rd_inv_fields, a_dma_rd_inv_age, a_dma_rd_inv_chain,
       a_dma_rd_inv_beats, a_dma_rd_inv_queue
     - Invariants: each slot's burst fields, offer flag and banks agree
       with the harness's record, the age order is strict, a read waits
       on the youngest older unstarted read of its ARID and the tail of
       an ARID is its youngest unstarted read, the beats pushed and sent
       of each started slot add up to the engine's count or to the whole
       burst, and the output queue's beats carry their slot's ARID,
       RLAST and error, the part-sent burst at the head.
   * - a_dma_wr_b_expected
     - A B answers the oldest unanswered write of its AWID, which has
       completed (reported with its B due, given its B by the coherence
       table, or refused), with the response the burst rules give. So
       each accepted AW gets one B, in AW order per AWID.
   * - a_dma_wr_offer_ordered
     - An offer to the ingress is of a write with all its W beats in, not
       yet taken and not refused, whose earlier writes of the same AWID
       have all completed.
   * - a_dma_wr_slots_kept, a_dma_wr_alloc_free
     - A write buffer slot is free exactly when its B has been taken and
       the data unit's read window is over (from the offer's handshake to
       five cycles after the P3 report), and an AW is never taken into a
       slot in use.
   * - a_dma_wr_inv_fields, a_dma_wr_inv_flags, a_dma_wr_inv_age,
       a_dma_wr_inv_w_queue, a_dma_wr_inv_b_queue, a_dma_wr_inv_offer
     - Invariants: each slot's burst fields and flags agree with the
       harness's record, the age order is strict and a slot waits exactly
       on the older unfinished slots of its AWID, writes of one AWID
       complete in AW order, the W order queue holds the unfilled slots
       in AW order, and the B queue holds every completed unanswered
       write once, with its AWID and response, in AW order per AWID.

Chain of assumptions
--------------------

Every fold of a unit harness is an assumption of that unit's proof. The
table gives, for each one, the unit that drives the input in the slice
and the job that proves the guarantee. Where the guarantee is proved in a
harness that folds inputs of its own, those folds are rows of the table
too, so following the rows closes the chain. Two pairs of units lean on
each other. The two ingress proofs take the pipeline's P2 timing and the
pipeline proof takes the ingress's operation form, and the pipeline proof
takes the table's free entries while the table proof takes the
pipeline's opens. We take this to be sound because each guarantee at a
cycle depends on the other unit only at earlier cycles: an operation
takes two cycles from P0 to P2, the wait buffer registers the P2 outcome
before it acts on it, and an open changes the table only from the next
cycle. The argument is read from the RTL, and the composition itself is
not proved. The miss tracker proof takes the pipeline's commands, while
the pipeline's harness leaves the tracker free, so that link runs one
way only.

Where a row is not proved but a property of the slice harness covers it,
the slice jobs check it to their depths: 14 steps in ``bmc``, 24 in
``line_bmc`` and 44 in ``story_bmc``. The last two
were run before the write-back buffer's flush tracking and the split
register counters came in (see Results).

The response credits need a short argument, because no single unit holds
them. Take the ingress's credits, plus one for each request or fill in P1
and in P2, plus one for a P3 that sends a response command. The ingress
takes a credit exactly when it sends a request or fill into P0 and adds
back ``o_rsp_return`` and ``o_slot_free`` (its counter update, read from
the RTL). A request or fill reaches P2 two cycles after P0
(``a_pipe_credit_carried``) and there either returns its credit or sends
a command from P3, never both (``a_pipe_credit_once``), and a command
comes only from P3. So the sum drops by one at each command and grows by
one at each freed slot, and it starts at the slot count, which is exactly
the credit count that ``fel_rsp_formal`` keeps. A command always finds
the sum above zero, and the ingress takes a credit only while it holds
one (``a_issue_credit_held``).

.. list-table:: Assumptions of the unit proofs
   :header-rows: 1
   :widths: 40 20 40

   * - Assumption (harness)
     - Guaranteed by
     - Proved by
   * - L1_PRESENT is never zero (``fel_coh_formal``)
     - Register block
     - ``csr_kind`` (``a_csr_l1_present_range``), under the APB rows
       below
   * - APB transfers are legal: address, direction, data and strobes
       are held from the setup cycle through the access cycle
       (``fel_csr_formal``)
     - Environment
     - Interface document, section APB4 slave (standard APB4 access
       phases)
   * - An open goes to a free entry, and a FULL_INVAL only while none is
       open (``fel_coh_formal``)
     - Pipeline, P3
     - ``pipe_kind`` (``a_pipe_open_placed``), under the table row below
   * - An entry is taken, and the FULL_INVAL flag raised, only by an open
       of the cycle before (``fel_pipe_formal``)
     - Coherence table
     - ``coh_kind`` (``a_coh_taken_by_open``, ``a_coh_full_by_open``)
   * - A FULL_INVAL holds no response (``fel_coh_formal``)
     - Pipeline, P3
     - ``pipe_kind`` (``a_pipe_open_legal``)
   * - An open is for a line with no open entry (``fel_coh_formal``)
     - Pipeline, with the table's lookup and way locks and the tag array
     - Not proved without a bound. ``a_ctab_open_legal`` holds to depth 14
       (``bmc``), 24 (``line_bmc``) and 44 (``story_bmc``). The victim
       line of an eviction or a flush comes from the tag array, so the
       guarantee spans three units.
   * - An UPDATE or INVAL opens with a count of 1 to 4 equal to its
       pointer count, a BCAST_INVAL with a count above zero
       (``fel_coh_formal``)
     - Pipeline, with the directory array
     - Not proved without a bound, as the row above
       (``a_ctab_open_legal``). The pipeline opens only with a count
       above zero, but the upper limit rests on what the directory array
       holds, which no unit proof bounds.
   * - An atomic value goes only to an open entry that waits for one
       (``fel_coh_formal``)
     - Data array
     - Not proved without a bound. ``a_ctab_value_legal`` holds to the
       depths above.
   * - A response command has a defined kind, goes to the offered slot,
       has one target unless it is a line response, and waits for a value
       only as LL, SC or ATOMIC (``fel_rsp_formal``)
     - Pipeline, P3
     - ``pipe_kind`` (``a_pipe_cmd_legal``)
   * - A command comes only while a response credit is held, and credits
       come back by ``o_slot_free`` (``fel_rsp_formal``)
     - Ingress and pipeline
     - ``issue_kind`` (``a_issue_credit_held``) and ``pipe_kind``
       (``a_pipe_credit_carried``, ``a_pipe_credit_once``), with the
       argument above
   * - A beat goes only to a busy line slot that lacks it
       (``fel_rsp_formal``)
     - Data array
     - Not proved without a bound. ``a_rsp_beats_legal`` holds to the
       depths above.
   * - An atomic value goes only to a busy slot that waits for one
       (``fel_rsp_formal``)
     - Data array
     - Not proved without a bound. ``a_rsp_value_legal`` holds to the
       depths above.
   * - A new operation takes a slot only when one is free, parks at once
       exactly when it is ordered behind an older slot, and names a set
       and way only as a flush operation (``fel_wait_formal``)
     - Ingress, with the flush walker
     - ``issue_kind`` (``a_issue_alloc_legal``)
   * - At most one operation enters P0 a cycle, a replay only of the slot
       offered, and a slotted operation carries its slot, line, set and
       way flag and holds (``fel_wait_formal``)
     - Ingress
     - ``issue_kind`` (``a_issue_one_into_p0``, ``a_issue_p0_slot``)
   * - The P2 outcome of a slotted operation comes two cycles after P0
       with its slot (``fel_wait_formal``, ``fel_issue_formal``,
       ``fel_ingress_formal``)
     - Pipeline
     - ``pipe_kind`` (``a_pipe_p2_timed``)
   * - A P2 outcome has a defined class, a set-and-way operation parks
       keyed to a line of its own set, and the holds reported unused are
       among those the operation entered P0 with (``fel_wait_formal``,
       ``fel_issue_formal``)
     - Pipeline, P2
     - ``pipe_kind`` (``a_pipe_outcome_legal``). The holds an operation
       enters with are its slot's own until the outcome
       (``a_wait_flight_line``), which ``fel_issue_formal`` takes.
   * - An operation has a wait slot exactly when it is not a fill or a
       cleanup, goes by set and way only as a flush operation, and a
       request without an error has a known opcode and AMO code and, if
       atomic, is aligned (``fel_pipe_formal``)
     - Ingress, with the flush walker
     - ``issue_kind`` (``a_issue_op_classified``, with the same form
       proved of the first flit of a write, the request queue and the
       wait slots)
   * - The second flit of a WR follows its first at once, carries the
       first's ``src``, ``tid``, ``op`` and ``addr`` with ``last`` set,
       and only a WR has two flits (``fel_ingress_formal``)
     - Environment (L1s and the request network)
     - Interface document, sections Direct request and Requests and their
       order
   * - The slice id does not change after reset (``fel_ingress_formal``)
     - Environment (strap input)
     - Interface document, section Ports (``i_slice_id``)
   * - A flush operation is the walker's: kind flush, by set and way, the
       tag-zero line of its set, every other field zero
       (``fel_ingress_formal``)
     - Flush walker
     - ``issue_kind`` (``a_issue_flush_formed``)
   * - Requests pass P1 to P3 one a cycle with the tracker looked up in
       P1, a merge or an allocation in P3 follows that lookup corrected
       for the commands of P3 in its P1 and P2, an allocation takes an
       entry of its P2 free mask less the one P3 allocates then, P3 sends
       at most one command, and a fill reaches P3 three cycles after P0
       (``fel_mshr_formal``)
     - Pipeline, P1 to P3
     - ``pipe_kind`` (``a_pipe_mshr_cmd_looked``,
       ``a_pipe_mshr_look_carried``, ``a_pipe_fill_carried``)
   * - A victim takes a free line buffer and pending-write entry
       (``fel_mshr_formal``)
     - Pipeline, P2 and P3
     - ``pipe_kind`` (``a_pipe_wb_alloc_picked``)
   * - A fill request taken at the handshake enters P0 in the same cycle,
       as the tracker offers it (``fel_mshr_formal``)
     - Ingress
     - ``issue_kind`` (``a_issue_fill_into_p0``)
   * - An entry that waits for its victim's invalidation is notified
       once, after its allocation (``fel_mshr_formal``)
     - Coherence table
     - Not proved, and no slice property checks it. The tracker's own
       assertion (``a_notify_waiting``) checks it in every simulation.
       The ``mshr_kind`` properties do not rest on it: a trial run with
       the fold removed passed.
   * - Each beat of a victim arrives once, after its buffer's allocation
       (``fel_mshr_formal``)
     - Data array
     - Not proved, and no slice property checks it. The buffer's own
       assertion (``a_beat_expected``) checks it in every simulation, and
       a trial run of ``mshr_kind`` with the fold removed passed.
   * - An accepted AR gets exactly four R beats with RLAST on the fourth,
       and a B comes only for an AWID in flight once every accepted AW
       has had its W burst (``fel_mshr_formal``)
     - Environment (memory)
     - Interface document, section AXI4 master
   * - AR, AW and W keep valid and payload until taken
       (``fel_dma_rd_formal``, ``fel_dma_wr_formal``)
     - Environment (DMA master)
     - Interface document, section DMA slave port (standard AXI4
       handshakes)
   * - The array clear ends once after reset and the slice id does not
       change (``fel_dma_rd_formal``, ``fel_dma_wr_formal``)
     - Slice top (the clear's ready) and its strap input
     - The slice id by the interface document, section Ports. That the
       clear's ready stays high until the next reset is read from the
       RTL, not proved.
   * - The data unit writes each bank of a read buffer slot once, after
       the ingress took the slot's offer (``fel_dma_rd_formal``)
     - Ingress, pipeline, miss tracker and data array
     - In parts. A taken offer gets one wait slot (``ingress_kind``,
       ``a_ingress_dma_once``, ``a_ingress_dma_to_slot``), a DMA read
       leaving P2 is served once (``pipe_kind``,
       ``a_pipe_dma_rd_served_once``) and a DMA target once by its fill's
       row mask (``mshr_kind``, ``a_mshr_dma_once``). That the data array
       then writes each of the four banks once is not proved. The read
       side's own ``a_write_expected`` checks it in every simulation.
   * - P3 reports a DMA write once, after the ingress took its offer
       (``fel_dma_wr_formal``)
     - Ingress, pipeline and miss tracker
     - ``ingress_kind`` (``a_ingress_dma_once``,
       ``a_ingress_dma_to_slot``), ``pipe_kind``
       (``a_pipe_dma_wr_ended_once``, ``a_pipe_dma_wr_parked_unended``,
       ``a_pipe_fill_dma_carried``) and ``mshr_kind``
       (``a_mshr_install_once``)
   * - The coherence table sends a DMA B once, for a write reported
       without its B (``fel_dma_wr_formal``)
     - Coherence table, opened by the pipeline
     - In parts. ``coh_kind`` (``a_coh_one_b``) proves one B per entry
       opened with a DMA B, with its slot. That P3 opens such an entry
       exactly for a write reported without its B is not proved. The
       write side's own ``a_ctab_reported`` checks it in every
       simulation.

Three folds are restrictions of a harness rather than promises of the
slice, and are not proved. The wait buffer harness names only four lines
in the two sets (two tags), where the slice jobs use eight, and leaves the
request's fields other than its line at zero. The buffer compares lines
only for equality and by set and does not read the other fields, so we
expect no change from more tags, but no job shows it. The coherence and
formatter harnesses also drive zero into fields that the units only carry
(the held response, pointers, tids, data), which the counting and
retirement logic does not read (read from the RTL, not proved). The miss
tracker harness drives zero read and victim data, so its proof says
nothing of the data a fill delivers.

Some links of the slice's exactly-once accounting are no assumption of
any unit proof, because the harnesses on both sides leave them free.

* A cleanup is counted unboundedly up to the hand-over from the sink's
  queue (``coh_kind``) and from the ingress's cleanup port into P0, with
  its source and line (``ingress_kind``). No unit proof follows the source
  and line through the sink's queue. ``a_answer_ends_once`` on the slice
  does, to the depths above.
* A miss target is answered exactly once by its entry's fill pass
  (``mshr_kind``), but that the fill pass in P3 sends one response command
  with exactly those targets is not proved on the pipeline.
  ``a_response_expected`` checks it on the slice to the depths above.
* The table's protocol error count goes to PROTO_ERR_COUNT, which is
  checked in simulation only (the csr unit test and
  test_proto_error_backlog).

DMA port
--------

The slice harness drives the DMA port from a DMA master of its own in
the unit test ``formal`` and in the two DMA jobs, and ties it off in the
other slice jobs (AWVALID, WVALID and ARVALID low, RREADY and BREADY
high). The master keeps every AXI4 handshake rule by folding: a burst or W
beat it offers is held, with its payload, until the slice takes it. Its
own record of the bursts in flight, with the response that the
interface's burst rules give each one, is what ``a_dma_r_expected``,
``a_dma_b_expected`` and ``a_dma_taken_legal`` check the port against. The
reduced sizes give the DMA port two read and two write buffer lines and
set all three DMA caps to 1.

In simulation the master sends bursts of ID 0 or 1 to the eight lines of
the harness and to slice 1, mostly whole-line INCR bursts of 16-byte beats
and any shape now and then, with random R and B backpressure, beside the
free L1 traffic. The test fails unless DMA reads and writes completed. In
the ``dma_bmc`` and ``dma_cover`` jobs the master is narrowed to line 0
(``FEL_FORMAL_DMA`` in Restricted environments), so that a DMA write
meets an L1 copy and has to invalidate it before its B.

The DMA units themselves are proved by k-induction in harnesses of their
own, ``fel_dma_rd_formal`` (``dma_rd_kind``) and ``fel_dma_wr_formal``
(``dma_wr_kind``), with the rules of the AXI master, the ingress and the
data unit as assumptions (the harness table and the chain of assumptions
list them). Each harness keeps a record of every buffer slot from its AR
or AW to its release, from the ports alone, and checks the unit's
channels and slot life against it. Its strengthening invariants tie the
unit's slot flags, age order, ARID chains, output queue, W order queue
and B queue to that record. Both jobs run with ``smtbmc`` and Yices at
depth 12, deeper than the other unit jobs, so that the base case also
meets the short stories in which a wrong offer or B first shows. The
concurrent twins of the four main properties of each harness, built on
the same record, are the last assertions of ``fel_dma_rd`` and
``fel_dma_wr``. Their expected error comes from the unit's own burst
check, which the unit tests check against their model, where the harness
uses the interface's burst rules.

The proofs are of safety only. That a completed write reaches the B
channel, and that a read with its line in starts on R, follow from the
invariants and from the RTL (a B is offered in the cycle after it is
queued, and the engine takes the oldest complete head of an ARID when it
is idle), but no property states them.

DMA operations are proved on the units alone. The five unit jobs below
take DMA offers, operations, targets, installs and Bs among their free
inputs, and we ran each of them on the present RTL, where each passed at
its depth in Results. The DMA cover points of ``ingress_cover``,
``coh_cover`` and ``mshr_cover`` (fills that mix DMA reads and L1 readers,
two DMA reads in one fill, installs) were reached in the same run.

.. list-table:: What the unit proofs show of DMA operations
   :header-rows: 1
   :widths: 16 84

   * - Job
     - Proved
   * - ``ingress_kind``
     - Every DMA read or write offer taken is given a wait slot in the same
       cycle, as the operation it names (line, buffer slot and, for a write,
       the whole-line flag), and parks at once or enters P0 with that slot.
       No slot is given as a DMA operation without an offer
       (``a_ingress_dma_once``, ``a_ingress_dma_to_slot``,
       ``a_ingress_dma_count``).
   * - ``issue_kind``
     - DMA reads, DMA writes and both together hold no more wait slots than
       their caps (``a_issue_dma_caps``), which at the formal sizes means one
       DMA operation at a time. A partial DMA write enters P0 only when no
       read-modify-write entered in the two cycles before, and none enters
       in the two cycles after it (``a_issue_dma_spacing``). The flag of two
       free slots that lets a DMA operation pass a ready direct head is
       never set with fewer free (``a_issue_dma_free``).
   * - ``pipe_kind``
     - A DMA read that leaves at P2 is served in P3 by exactly one of a read
       into its read buffer row, a merge into a miss or a miss allocation
       that names it as a DMA target, and a parked one by none. A DMA write
       that leaves at P2 is reported performed or installs its line through
       a miss allocation exactly once, and a parked one does neither. A fill
       carries its DMA rows and install source to the data array and
       reports an install as a performed write with its B due
       (``a_pipe_dma_rd_served_once``, ``a_pipe_dma_rd_parked_unserved``,
       ``a_pipe_dma_wr_ended_once``, ``a_pipe_dma_wr_parked_unended``,
       ``a_pipe_fill_dma_carried``). An allocation directly ahead with a
       DMA target or an install source may take merges
       (``a_pipe_mshr_cmd_looked``).
   * - ``mshr_kind``
     - For a read buffer slot chosen freely at reset, and so for every slot,
       each DMA target taken by an allocation or merge is answered exactly
       once, by the slot's bit in a fill's row mask, and the slot is held
       exactly while it is in one place, P1 to P3 or a target place
       (``a_mshr_dma_once``, ``a_mshr_dma_slot``). Every install is filled
       exactly once with its write buffer slot and reads no line
       (``a_mshr_install_once``, ``a_mshr_line_in``). A fill request
       carries its entry's readers, DMA rows and install, and none is taken
       while its victim's invalidation is still owed
       (``a_mshr_fill_targets``, ``a_mshr_victim_first``).
   * - ``coh_kind``
     - Every entry opened with a DMA B sends exactly one B, with the write
       buffer slot it was opened with, at its retirement and never beside a
       completion, and holds no response or atomic value. A closed entry
       with a B retires when picked, whatever the formatter's ready
       (``a_coh_one_b``, ``a_coh_b_path``).

These proofs count outcomes only. Which outcome a DMA operation takes, the
data it reads or writes and the P0 rules that keep a direct read's hit
latency are checked in simulation (the ``pipe``, ``pipe_random``,
``ingress``, ``dma_rd`` and ``dma_wr`` unit tests and the top-level DMA
tests). Two DMA folds of the unit harnesses are now proved on the DMA
units. A DMA offer is held until taken (``fel_ingress_formal``), by
``a_dma_rd_offer_held`` and ``a_dma_wr_offer_held``. A DMA read enters the
miss tracker harness's pipeline only with a read buffer slot that no DMA
read in flight holds (``fel_mshr_formal``), because an AR never takes a
slot in use and a slot stays in use until its last R beat
(``a_dma_rd_alloc_free``, ``a_dma_rd_slots_kept``), which comes only after
all four banks of its line are in (``a_dma_rd_beat_expected``). A third
fold is not proved on the unit that drives it. A DMA B opens only an
INVAL or BCAST_INVAL with no response or atomic value
(``fel_coh_formal``), which the table's own ``a_dma_b_alone`` checks in
simulation.

Progress bounds
---------------

The wait buffer proof bounds the first half of a waiter's progress. A head
waiter parked in the line class is ready to replay in the cycle after its
line's transaction or miss retires, and a freed coherence table entry,
miss tracker entry, line buffer or FULL_INVAL slot leaves a head waiter
of its class ready in the next cycle, whenever one waits (a_wait_line_wake_bound and
a_wait_class_wake_bound, unbounded). In the way class, a flush operation
is ready in the cycle after a fill into its own way, and a flush
operation's leave wakes a way waiter of its set two cycles later
(a_wait_fill_wake_bound and a_wait_keep_wake_bound, unbounded). A way
waiter behind a set's write passes, a freed miss or a table entry's way
lock is not covered by these properties.

From ready to P0 the replay competes with fills, cleanups and maintenance
and needs a response credit, which the response network's backpressure
can withhold for any time. No bound of that wait follows from the slice
alone, so it is asserted in simulation only, with the specification's
latency bound of 4,000 cycles (a_replay_in_bound in the slice harness).
The unit test ``formal`` runs it on random traffic, where the longest wait
of a woken waiter was 25 cycles in the simulator of ``make test`` and 17
cycles in Verilator, whose random stream differs (seed 1 in both, with the
DMA master sending bursts beside the L1s).

Results
-------

``make formal`` runs its 27 jobs one per core (make's job count, the
number of cores by default), the longest first, each a single process,
and fails if any of them fails, is undecided or times out (10 minutes
each, 20 for ``flush_cover``). The ten slice jobs take one to nine
minutes each and the seventeen unit jobs seconds, apart from
``ingress_kind`` and ``dma_rd_kind`` at one to two minutes. The run times below were
measured by running the targets of ``make formal`` two at a time
(``make formal-JOB``) on a shared machine whose load average was between
7 and 10 on its 8 cores. The process time of each slice job was within
about a quarter of the wall time given here. The whole target's wall time on free cores
is bounded below by its longest job, ``flush_cover`` at about 8.6 minutes.

The rows give the runs named here, which came before the DMA port. On the
slice with the DMA port every job passed in one ``make formal`` run, taken
before the last changes to the ingress's DMA rules and to the reset term
of its request queue, in which ``flush_cover`` took 302 s, ``bmc`` 108 s,
``line_bmc`` 159 s and ``story_bmc`` 49 s at a load average near 10. The
unit jobs passed again after those changes. The other times were not taken
again.

With the DMA master in the slice harness (tied off outside the DMA jobs)
and the two DMA harnesses, every slice job and every unit job that reads
the formal package passed again, run by ``make formal-JOB`` two or three
at a time on a machine whose load average was between 14 and 33. Their
wall times were ``flush_cover`` 361 s, ``story_cover`` 238 s, ``line_bmc``
239 s, ``bmc`` 174 s, ``cover`` 180 s, ``atomic_cover`` 155 s,
``line_cover`` 142 s, ``story_bmc`` 71 s, ``ingress_kind`` 148 s and
seconds for the others. ``pipe_kind``, ``issue_kind`` and ``csr_kind`` read
none of the changed files and were not run again. The rows of the new jobs
below come from the same runs.

In the CI run of commit bf271dc on a clean clone (8 cores, ``make formal``
after the tests and coverage) all 27 jobs passed. The longest were
``flush_cover`` and ``dma_cover`` 398 s each, ``story_cover`` 235 s,
``dma_bmc`` 213 s and ``line_bmc`` 140 s, and every unit job took under
a minute (``ingress_kind`` 56 s, ``wait_kind`` 31 s).

The cover jobs stop once every cover point is reached. A k-induction job passes only when both the base
case and the induction step pass at its depth, and "unbounded" below
means exactly that.

.. list-table::
   :header-rows: 1
   :widths: 14 12 46 14 14

   * - Job
     - Engine
     - Result
     - Depth
     - Run time
   * - ``bmc``
     - abc bmc3
     - No counterexample to any property from reset
     - 14
     - 108 s
   * - ``cover``
     - btormc
     - Every cover point of the free environment reached, the last at step 12
     - 14
     - 89 s
   * - ``line_bmc``
     - abc bmc3
     - No counterexample to any property from reset
     - 24
     - 160 s
   * - ``line_cover``
     - btormc
     - The miss's AR, the last R beat of its fill and the fill in P3 reached at steps 11, 15 and 19
     - 22
     - 87 s
   * - ``story_bmc``
     - abc bmc3
     - No counterexample to any property from reset
     - 44
     - 57 s
   * - ``story_cover``
     - btormc
     - A fill's line response, an acked UPDATE's WACK and a cleanup retiring a registration reached at steps 29, 34 and 40
     - 42
     - 268 s
   * - ``atomic_cover``
     - btormc
     - The answer of an AMOADD that missed, without poison, reached at step 29
     - 30
     - 86 s
   * - ``flush_cover``
     - btormc
     - A completed line response and an INVAL answered after a flush, in one trace, reached at step 28
     - 30 (checked from step 28)
     - 514 s
   * - ``coh_kind``
     - smtbmc yices
     - Every coherence unit property proved
     - unbounded (induction, k = 3)
     - 4 s
   * - ``coh_cover``
     - btormc
     - An UPDATE closed by an ack, an INVAL closed by a sink cleanup, a FULL_INVAL retired, two answers to one entry in a cycle, an answer beyond the count, a held completion and entry 1 retired ahead of entry 0 that closed after it reached
     - 12
     - 2 s
   * - ``rsp_kind``
     - smtbmc yices
     - Every formatter property proved
     - unbounded (induction, k = 3)
     - 3 s
   * - ``rsp_cover``
     - btormc
     - Both slots busy, a second target's last flit, a completion between beats, a completion sent straight to the output register ahead of a slot's flit and a value for the head slot reached
     - 12
     - 4 s
   * - ``wait_kind``
     - smtbmc yices
     - Every wait buffer property proved
     - unbounded (induction, k = 3)
     - 5 s
   * - ``wait_cover``
     - btormc
     - A park and a replay in one cycle, a follower promoted, the buffer full, a parker woken by an event of its own flight, a set-and-way chain, a request chained behind a set-and-way operation parked on its line, a fill waking a set-and-way operation, and the leave of a set-and-way operation with a way waiter of its set reached
     - 12
     - 4 s
   * - ``pipe_kind``
     - smtbmc yices
     - Every pipeline property proved
     - unbounded (induction, k = 6)
     - 9 s
   * - ``issue_kind``
     - smtbmc yices
     - Every ingress issue property proved
     - unbounded (induction, k = 3)
     - 5 s
   * - ``csr_kind``
     - smtbmc yices
     - L1_PRESENT range and the flush range held while busy proved
     - unbounded (induction, k = 3)
     - 1 s
   * - ``ingress_kind``
     - smtbmc yices
     - Every ingress property proved
     - unbounded (induction, k = 3)
     - 73 s
   * - ``ingress_cover``
     - btormc
     - A reassembled WR given a slot and one parked at once, a cleanup
       sent into P0 with another queued, both queues full, a first flit
       waiting behind a queued request, and a queued cleanup of the
       FULL_INVAL line reported, all by step 6
     - 12
     - 5 s
   * - ``mshr_kind``
     - smtbmc yices
     - Every miss tracker property proved
     - unbounded (induction, k = 3)
     - 8 s
   * - ``mshr_cover``
     - btormc
     - A fill pass of an entry copied from a line buffer, of an entry that
       waited for the B of its line's write, and of an entry with two
       merged targets reached at steps 13, 15 and 20
     - 24
     - 15 s
   * - ``dma_rd_kind``
     - smtbmc yices
     - Every DMA read side property proved
     - unbounded (induction, k = 12)
     - 35 to 112 s
   * - ``dma_rd_cover``
     - btormc
     - A burst passing an older one of another ARID, two reads of one
       ARID with both lines in, an accepted burst's last beat and a
       refused burst's last beat reached at steps 5, 6, 6 and 9
     - 24
     - 11 s
   * - ``dma_wr_kind``
     - smtbmc yices
     - Every DMA write side property proved
     - unbounded (induction, k = 12)
     - 4 to 12 s
   * - ``dma_wr_cover``
     - btormc
     - A refused write's B with both slots in use, two filled writes of
       one AWID with the younger waiting, a slot released after its B
       and read window, a B sent by the coherence table, and offers of
       two AWIDs reached at steps 5, 6, 7, 8 and 11
     - 12
     - 2 s
   * - ``dma_bmc``
     - abc bmc3
     - No counterexample to any property from reset, with the DMA master
       on line 0
     - 20
     - 536 s (290 s of process time)
   * - ``dma_cover``
     - btormc
     - A refused read's last beat and a refused write's B (at the first
       step asked), an accepted write's B, and an accepted read's last
       beat without poison after L1 0's line response reached at steps
       20, 20, 21 and 26
     - 28 (checked from step 20)
     - 394 s

The DMA slice jobs show how far the bound reaches. Refused bursts are
answered by step 8 (a run of ``dma_cover`` without ``skip``), so
``dma_bmc`` checks the R and B properties on refused bursts and their
place in the per-ID order, and the slice properties with DMA operations
in the ingress, the pipeline and the miss tracker beside L1 0's reads.
An accepted write's B first comes at step 21 and an accepted read's last
beat at step 26, both past the depth of 20, so for accepted bursts the
port properties are checked by the unit proofs and in simulation only. A
depth of 21 would take about twice the process time of 20 (each step
roughly doubled it from step 16 on), which is past the 10-minute budget.
``dma_bmc`` uses ``abc bmc3`` after a ``techmap`` and ``setundef
-anyseq`` in its script, because the AIGER export otherwise stops on the
undefined bits that out-of-range part selects of the DMA units leave. A
free value in their place is a superset of the design's behaviour, so an
assertion that holds there holds on the slice.

To check that the DMA proofs are not vacuous, we ran them on scratch
copies of the RTL with one change each, and each failed from reset. With
the write side offering a write before an earlier write of its AWID had
completed, ``dma_wr_kind`` fails on ``a_dma_wr_b_expected`` at step 6.
With the read side's ARID chain cut, ``dma_rd_kind`` fails on
``a_dma_rd_inv_chain`` at step 4. With every refused read answered with
DECERR, it fails on ``a_dma_rd_beat_expected`` at step 5, with RLAST also
on beat 3 at step 8, and with a slot freed on a beat that is not the last
on ``a_dma_rd_slots_kept`` at step 7. The first change also makes the unit
test ``formal`` fail on ``a_dma_b_expected`` of the slice harness and on
``a_b_expected`` of the write side.

The k-induction depth of the unit jobs is the number of steps over which
the invariants are assumed before the step that must keep them. A trial
of ``abc pdr`` on the coherence unit, before its invariants were written,
timed out after 10 minutes undecided, and the unit jobs use ``smtbmc``
with Yices instead.

To check that the folds and properties added for the chain are not
vacuous, we ran the unit jobs on scratch copies of the harnesses with one
change each. With the table's free entries or FULL_INVAL flag left
unfolded in ``fel_pipe_formal``, ``pipe_kind`` fails on
``a_pipe_open_placed``. Without the fold of requests with an unknown
opcode into ``ERR_OPCODE`` it fails on ``a_pipe_request_answered_once``,
so the ingress's classification is really needed. With the APB data
allowed to change between setup and access, ``csr_kind`` fails on
``a_csr_l1_present_range``. On scratch copies of the RTL, flush registers
that take writes while FLUSH_BUSY is set make ``csr_kind`` fail on
``a_csr_flush_range_held``, a fill port
that also signals ready while a cleanup is granted makes ``issue_kind``
fail on ``a_issue_fill_into_p0``, a walker operation with a nonzero tag
on ``a_issue_flush_formed``, and a scrub sent by set and way on
``a_issue_op_classified``. Each failed in the induction step, since three
steps from reset reach none of these.

The flush job reaches its cover point only when the solver is asked at
the step of the trace itself (``skip`` in the job). Asked at step 27, it
had not answered after 10 minutes, while the same point with a crossing
cleanup allowed (one sent before the INVAL) was reached at step 27 in
5 minutes. With both L1s and any tid in the environment, a search from
step 22 timed out at step 22, and ``abc bmc3`` on an assertion that the
point is never reached had finished frame 22 after 4.7 minutes when we
stopped it. Before the DMA port the job took 514 s of its 600 s limit, up
from 317 s before the write-back buffer's flush tracking came in, so a
small change to the slice can push it past the time-out. In the trace of
the earlier run the line response ends at step 23, the INVAL goes out at step 24, L1 0's cleanup is taken at
step 25 and the entry retires at step 28, and no flit of the line
response is poisoned. The same sequence, driven in the simulator on the
slice without the data cut, retired the INVAL at step 27.

With all slice jobs running at once, the front end (reading and
flattening the slice, and for the abc jobs writing the AIGER model) takes
about 35 seconds in the btormc jobs and 2 to 2.5 minutes in the abc jobs.
In the free and one-line jobs the solver time grows by a factor of 1.3 to
1.6 with each frame past these depths. A trial of the free environment to
depth 21 reached frame 15 in 98 seconds and had not finished frame 16
after a further 2 minutes, and the one-line environment took 80 seconds
for frame 23 alone, so neither goes deeper within the time of CI.

The story's cover job checks its cover points from step 27 on only
(``skip`` in the job), because proving them unreachable at every earlier
step costs more than the whole rest of the job. None of the three can
happen before step 27, since the first line response needs the miss, its
four R beats and the fill pass. The traces show both line responses,
then L1 0's WACK after the acks of its UPDATEs, then L1 1's cleanup
writing the directory. The last flit of every response in these traces
carries no poison, and no scrub is requested, so they do not rely on the
cut data. The atomic's cover point asks for an answer without poison,
because the first trace found returned a poisoned word from the cut data.

The story's bmc job settles nearly every frame by simplification alone
(the solver reports a single variable per frame), since the story fixes
the requests and the acks. To check that the job is not vacuous we added,
in a scratch copy, an assertion that no line response is ever sent, and
the job refuted it at step 29.

What the proofs cover and what they do not:

* The units are proved for every input sequence that meets their folds.
  No ack or cleanup is lost or counted twice between the sink's ports and
  the coherence table, each answer takes exactly one count of the entry it
  names or is a protocol error, and a transaction retires only at zero and
  sends exactly one completion. The ingress gives every request taken at
  its port a wait slot exactly once, in order and as its own flits made
  it, and sends every cleanup taken at its cleanup port into P0 exactly
  once, in order and unchanged. The wait buffer neither loses nor
  duplicates an operation between its slot and its leaving at P2, reports
  a flush operation's way as kept exactly while the operation holds its
  slot, and gives a flush operation no way token. The pipeline answers
  every request that leaves P2 exactly once and ends every cleanup exactly
  once. The miss tracker answers every target it takes exactly once, in
  the fill pass of its entry, and an entry allocated on a line still in a
  line buffer is filled from exactly one copy of that buffer, which stays
  pinned until the copy. The formatter sends exactly one last flit for
  every target of every command and every completion.
* Most folds are proved on the units that drive them, by the ingress
  issue, pipeline, coherence table and register block proofs (see Chain
  of assumptions). Five that the accounting needs are not: an open for a
  line with no open entry, the open counts, the atomic value to the
  table, and the beats and atomic values to the formatter. These are
  checked only to the depths of the slice jobs and in simulation. Two
  folds of the miss tracker proof (the victim's notification and its
  beats) are not proved either, but its properties do not rest on them.
  Two links between units, the cleanup's source and line through the
  sink's queue and the fill pass's response command, are checked only on
  the slice. The slice as a whole is therefore proved only to the depths
  below.
* In the free environment, every property holds for 14 steps, which is
  about 9 cycles of traffic. That reaches error responses, protocol errors
  and the first AXI reads, but no fill.
* On one line with free timing of reads, writes, acks and cleanups, every
  property holds for 24 steps. That reaches the fill of a miss in P3 (step
  19 in the cover trace) and the first cycles after it, but no UPDATE or
  directory registration.
* On the story, every property holds for 44 steps, which takes a miss with
  two readers through its fill and both line responses, an UPDATE to each
  of the two copies with its ack, the WACK, and a cleanup that retires a
  registration. The story fixes the requests and the acks, so it checks
  one order of events, with the data, the ECC outcomes and the AXI write
  side left free.
* The atomic story reaches the answer of an AMOADD that missed, without
  poison, at step 29. Its cover job checks no assertion.
* An eviction story (L1 0 writes two lines of set 0 and reads a third)
  was tried as a cover job. It had not reached the write-back at depth 40
  after 18 minutes, so it is not in the target, and no slice job reaches
  an eviction or a write-back.
* The flush environment reaches, with free timing of the read, the flush
  and the cleanup, a completed line response and an INVAL that the flush
  sends to L1 0 and that retires after a cleanup taken once the INVAL was
  out has been counted (``flush_cover``, step 28). Its cover job checks no assertion, so
  no property is checked on this environment.
* No slice job reaches a BCAST_INVAL, a FULL_INVAL or an eviction. The
  free environment's cover job reaches neither a completed line response
  nor an answered INVAL at its depth of 14, and the one-line job reaches
  no line response at its depth of 22. The coherence unit's cover job
  reaches an INVAL closed by a crossing cleanup, a FULL_INVAL retired, an
  UPDATE closed by an ack and an answer beyond the count, but on the unit
  alone. At the slice these cases are checked only by the concurrent
  twins and the units' own assertions in simulation.

The unit test ``formal`` runs the slice harness for 20,000 cycles on seed
1 with random data and a reset in mid-traffic. It passes (613 responses,
3,913 acks and cleanups, 147 DMA reads and 88 DMA writes answered,
longest wait of a woken waiter 25 cycles) with every twin and every
assertion of the slice on, and in Verilator (571 responses, 130 DMA reads
and 88 DMA writes). The harness checks no DMA data, only the order,
counts and responses at the DMA port. The unit test
``formal_units`` runs the five simulated unit harnesses for 20,000 cycles
on seed 1 with random inputs and a reset in mid-traffic, and passes (4,954
acks, 8,482 responses, 5,754 replays, 109 two-flit WRs given a slot, 2,522
cleanups into P0, 844 fill passes with targets and 361 fill passes of
entries copied from a line buffer). Both ran in the simulator of ``make
test``, in about a second each. The miss tracker harness draws its lines
from four lines in two sets there, so that misses meet entries and line
buffers of their line. Neither run measures how often the deeper cases
occur.

Cover points
============

Each cover point is collected in the top-level tests and must be hit at
least once for coverage to pass. The last ``make coverage`` run hit every
one of the 25. The counts in the table come from several runs and are
indications only; that run's own counts are in its summary.

.. list-table::
   :header-rows: 1
   :widths: 40 42 18

   * - Cover point
     - Where it is expected
     - State
   * - Cleanup crossing an UPDATE
     - test_shared_random, test_message_counts
     - hit 206 times
   * - Cleanup crossing a BCAST_INVAL
     - test_shared_random, test_message_counts
     - hit 53 times
   * - Cleanup crossing an INVAL
     - test_shared_random, test_late_inval_newer_copy
     - hit 28 times
   * - A new sharer's read arriving during an UPDATE of its line
     - test_shared_random
     - hit 817 times
   * - A fifth sharer joining while an UPDATE is pending
     - test_message_counts
     - hit 21 times
   * - Every way of a set locked
     - test_way_locked_set
     - hit 16 times
   * - An SC whose reservation died in an L2 eviction
     - test_sc_evicted_reservation
     - hit once
   * - An atomic that wrote nothing on a line with copies
     - test_atomic_update_messages
     - hit 16 times
   * - An atomic's line evicted under atomics
     - test_evict_behind_amo
     - hit twice
   * - Wait buffer full
     - test_wait_buffer_full
     - hit (request port held with a full wait buffer owed)
   * - Miss tracker, write-back buffer and coherence table each full
     - test_tables_full
     - miss tracker 72 times, coherence table 48 times; the write-back buffer is not visible at the ports
   * - Threshold crossing on a read (mode 0 to mode 1)
     - test_message_counts, test_threshold_runtime
     - hit 1006 times
   * - Mode 1 back to mode 0 at count zero
     - test_mode1_back_to_mode0
     - checked by test_mode1_back_to_mode0, which passes
   * - FULL_INVAL with reads of the line pending
     - test_full_inval_pending_read, test_full_inval_stale_fill
     - hit
   * - Fill dropped on an older epoch
     - test_full_inval_pending_read, test_full_inval_stale_fill
     - hit
   * - Fill dropped on a drop-on-fill mark
     - test_shared_random
     - hit 2406 times
   * - Hold passed on to the next waiter
     - test_hold_pass_on
     - passes
   * - A DMA read of a line being fetched (a memory read of the line runs
       between its AR and its first R beat)
     - test_dma_read_merge, test_dma_read_miss_throughput, test_dma_random
     - hit 2,332 times
   * - An INVAL sent while a DMA write of its line is pending
     - test_dma_write_invalidates, test_dma_random
     - hit 740 times
   * - A BCAST_INVAL sent while a DMA write of its line is pending
     - test_dma_write_invalidates, test_dma_message_passing
     - hit 261 times
   * - A DMA W offered before its AW
     - test_dma_bursts, test_dma_write_hit_throughput
     - hit 1,828 times
   * - A refused DMA burst
     - test_dma_refused, test_dma_bursts, test_dma_random
     - hit 66 times
   * - A DMA write waiting behind an UPDATE of its line
     - test_dma_write_invalidates at threshold 4
     - hit once
   * - A flag written with a second AWID seen ahead of its data
     - test_dma_message_passing with two AWIDs
     - hit 138 times
   * - A DMA read of an uncorrectable word
     - test_dma_poison_read
     - hit once
   * - Reset with every DMA channel in flight
     - test_dma_reset_mid_burst
     - hit twice
   * - A way taken by a DMA read, and by a DMA write
     - test_partition_isolation, test_partition_w5_dma_install,
       test_partition_random
     - not hit, way partitioning not built
   * - A way taken by a class whose mask has one way
     - the W1, W2, W3 and order tests, test_partition_random
     - not hit, way partitioning not built
   * - A way taken that two classes' masks share, but not all four
     - test_partition_random, test_partition_w1_mask_write_hold
     - not hit, way partitioning not built
   * - A way taken by a request accepted within 2 cycles of a change of its
       class
     - test_partition_map_window
     - hit 9 times
   * - A line requested by two classes when it was filled
     - test_partition_two_classes_one_line, test_partition_random
     - not hit, way partitioning not built
   * - A WAY_MASK written while a request of its class is open, and a class
       map written while requests are open
     - test_partition_random, test_partition_w1_mask_write_hold,
       test_partition_w3_mask_write_in_flight
     - not hit, way partitioning not built

The counts of the DMA cover points are sums over the DMA tests of
``dv/tests.txt``, each run once on its seed in the simulator of ``make
test``, and do not come from a ``make coverage`` run.

Open simulator and coverage
===========================

Every testbench also builds in Verilator 5.052, which is the project's line
and branch coverage tool. ``scripts/verilator_sim.py`` takes the same
command line as the simulator of ``make test`` (file lists, top, seed and
plusargs). It builds each file list once under the build folder, with
``--timing`` and ``--assert`` so that immediate and concurrent assertions
are on, and then runs the model with the test's plusargs, its seed and
every variable without a reset value starting random. ``make test-open``
runs the unit testbenches and the top-level tests of ``dv/tests_open.txt``
this way, and CI runs it after ``make test``. The top-level tests are
methods of one class inside the testbench module, because Verilator
inlines module tasks into the one initial process, whose C++ then takes
the compiler tens of minutes. Known issues that concern Verilator alone
are listed with the prefix ``verilator:`` in ``dv/known_issues.txt``.

Note the differences from the simulator of ``make test``. Verilator
accepts the sequence operators ``or``, ``within`` and ``[->N]`` but does
not check them, so assertions written with them are checked only in
``make test``. It stops a run at its first ``$error``, so a failing log
shows the first failure alone. An unconnected input port is not left
floating, so unit testbenches tie off every input they do not drive. A
forked process gets its own copy of the locals of the task that forked
it, so a flag that stops forked processes must be a member of the test
class.
Testbenches that draw from ``$urandom`` get a different stream for the
same seed, so their Verilator runs are extra random cases rather than
replays.

``make coverage`` runs every unit testbench and every top-level test of
``dv/tests.txt`` in a build with ``--coverage-line`` (toggle coverage off),
merges the data with ``verilator_coverage`` (``coverage/merged.info`` in
the build folder is the lcov file) and counts lines and branches of the
files in ``rtl/``. A line is covered when a block that contains it ran, and
a branch is one arm of an ``if`` or of a conditional operator. Verilator
gives lines only to procedural code (``always`` blocks and functions), so
continuous assignments are not counted. A source line in several
instances counts once, and the lines and branches that no run reached are
listed in ``coverage/missed.txt`` of the build folder. Exclusions stand in
``dv/coverage_waivers.txt``, each with its reason, and a waiver that
matches nothing fails the target. The target is 90% of lines and of
branches, and ``make coverage`` exits non-zero below it unless
``COVERAGE_REPORT_ONLY=1`` is given. The same target sums the ``COVER``
lines of the top-level logs for the cover points of
``dv/cover_points.txt``, each of which must be hit.

The last ``make coverage`` run gave the figures below, over 19 unit
testbench runs and 138 top-level tests. A run that fails writes no coverage
data. Four exclusions are in force: the simulation models of the SRAM
macros, which the layout replaces, the named property declarations of the
concurrent assertions, which Verilator counts as lines that no run can
reach, and the default arms of the tag array's clear state machine and of
the wait buffer's wake-up match. Those two arms are kept for safety and
cannot run, because their registers only ever hold the named values.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Figure
     - Measured (make coverage)
     - Target
     - State
   * - Lines of the RTL
     - 100.0% (1,777 of 1,777)
     - 90%
     - met
   * - Branches of the RTL
     - 100.0% (944 of 944)
     - 90%
     - met
   * - Cover points of ``dv/cover_points.txt`` hit
     - 25 of 25
     - 25
     - met
   * - Top-level tests and unit testbenches passing in Verilator
     - 157 of 157
     - every test
     - met

Note that Verilator 5.052 does not count a branch of a function that ends
in ``return``, and counts the lines after such a branch even when the call
returned early. RTL functions therefore set a result and return it once at
the end, and ``make coverage`` fails on a ``return`` anywhere else.

Model counterexamples
=====================

Each counterexample of the protocol and pipeline models (see the model
document) has a directed top-level test, and the unit tests still cover
the pipeline cases.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Case
     - Covered by
     - State
   * - A read joins a Pending line after a FULL_INVAL and takes a fill older
       than an acknowledged write.
     - test_full_inval_stale_fill, test_full_inval_pending_read
     - pass
   * - A miss evicts a way that the operation directly ahead has just
       changed.
     - test_victim_changed_ahead (a hit or partial write directly ahead of
       a miss on the way a lone miss would take, 16 pairs in consecutive
       cycles), pipe_random (unit), test_same_set_back_to_back
     - passes; the RTL never evicted that way in the race, which the
       directory and memory checks accept
   * - Back-to-back merges overflow a miss entry's reader list.
     - test_merge_back_to_back (seven reads of one missing line in
       consecutive cycles, one memory read), pipe_random (unit)
     - passes
   * - A younger request overtakes an older woken waiter of its line.
     - test_woken_waiter_order (a write waits behind an UPDATE and a read
       arrives in a 24-cycle window around the last ack, and must see the
       write), ingress (unit)
     - passes
   * - A request parks in the cycle its resource is released and is never
       woken.
     - test_park_at_release (16 misses lock a set and two reads of a 17th
       line arrive across the first fills, 12 timings), ingress (unit)
     - passes
