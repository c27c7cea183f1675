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

The model allows a read any byte value that no write known to be older has
replaced, so writes in flight together all stay allowed. Atomics tell us
more, because each returns the value it replaced. When exactly one allowed
write can have left the byte that an AMO or a successful CAS read, that
write is older than the atomic and is no longer allowed for reads issued
after the atomic's answer. A counter driven by concurrent AMOs therefore
has exactly one allowed final value. For example, if the AMOADDs that
wrote 3526, 3527 and 3528 overlapped, a final read of 3527 is still
flagged, because the AMO that wrote 3528 returned 3527.

Errors are injected through hierarchical references into the simulation
models of the array macros, between clock edges. The testbench finds a
line's set and way by reading the tag array and then flips one or two bits
of a data codeword (check bits above the 64 data bits, row ``{set, way}``
of bank ``k``) or one bit of the directory entry. The same path reads a
word's stored check bits back. The product has no port or mode for this.
The backdoor reaches each macro by its full hierarchical path, because a
function in a generate block that calls a function of a nested generate
block stops Verilator 5.052 with an internal fault.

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
       FULL_INVAL flag and the FULL_INVAL mark on a freed entry.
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
       longest wait).
     - Arrival order per line
     - passes
   * - pipe (unit)
     - Directed pipeline cases. For directory parity: a cleanup dropped, a
       request opening the FULL_INVAL and waiting, the second error waiting
       in the FULL_INVAL class (open slot, held slot, the operation directly
       ahead on another line), the coherence table class, the line lock
       checked before parity, a flush and a miss over a bad victim.
     - Directory rules
     - passes
   * - pipe_random (unit)
     - Random pipeline traffic with flush operations against a directory
       model. Directory bits are flipped every 250 cycles, and every
       FULL_INVAL opened, wait and parity report is checked. A cleanup is
       judged against the table as its P1 lookup saw it, so one whose
       FULL_INVAL closes before it reaches P3 is still expected dropped.
     - Directory rules, one FULL_INVAL at a time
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
     - Shared writes in both modes at thresholds 1 to 4, message counts
       compared with the reference model.
     - Counting rules
     - passes
   * - test_write_ack_latency
     - Cycles from the last coherence ack to the write ack for every shared
       write.
     - 4 cycles
     - passes
   * - test_crossing_cleanup_latency
     - Transactions completed by a cleanup that went through the pipeline,
       cycles from its P2 to the write ack.
     - 4 cycles
     - passes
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
     - A double-bit error followed by a partial write, a full-word write, an
       AMO, a CAS, an SC and a scrub.
     - Poison never laundered
     - planned; tb_fel_data covers the merge rules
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
       which slow answers keep open while 18 writes fill the wait buffer.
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
       waves while the FULL_INVAL collects its answers. 32 rounds at varied
       offsets, and a probe counts FULL_INVALs that close with a cleanup of
       their line in each queue.
     - No protocol error, one FULL_INVAL per round
     - passes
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
     - Done only after every B
     - passes
   * - test_flush_under_traffic
     - Flush while L1s keep reading and writing the range.
     - All three invariants
     - passes
   * - test_flush_tag_equals_way
     - Eight sets filled with dirty lines whose tags are 0 to 15, then a
       whole flush while six L1s read and write those lines and miss on
       others of the sets against slow memory. At least one request must
       enter the wait buffer unheld while a flush operation of its set
       whose way equals its tag waits there (read inside the slice). A
       second flush with the L1s quiet must leave memory equal to the
       lines read just before it.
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
     - bounded proofs pass (make formal); depths and gaps in the Formal
       section
   * - gate-level top-level test
     - The synthesized netlist runs test_shared_random briefly and, started
       from X, leaves reset with every control output known.
     - Reset rules
     - planned
   * - timing at 533 MHz
     - Synthesis and layout at the slow and fast corners.
     - 533 MHz
     - synthesis estimate meets it at the slow corner (make synth); layout
       planned

Formal
======

The formal harness (``fel_l2_formal``) wraps the whole slice at reduced
sizes and builds every input of the slice from a free input, folding
illegal values into legal ones instead of assuming them away. The same
harness therefore runs under the solver (``make formal``) and under the
simulator with random inputs (the unit test ``formal``). Under the solver
each property is an immediate assertion of one expression, and in
simulation it is the concurrent assertion written beside it.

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
   * - Miss tracker, line buffers, pending writes
     - 2, 2, 2
     - 24, 8, 28
   * - Coherence table, wait buffer, response slots
     - 2, 4, 2
     - 16, 16, 8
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
out of depth long before a miss completes, so two narrower environments
are built from the same harness by a define. Both replace inputs by
constants instead of assuming them, which lets the solver drop the logic
behind them, and both are formal-only. The simulation run always uses the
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

In both restricted environments the data array, the miss tracker's line
data, the write-back buffer's line data and the response slots' data are
cut out of the model (the ``cutpoint`` command in the job script), so
every read of them returns a fresh free value. The properties do not look
at data, and a free value is a superset of the real one, so an assertion
that holds on the cut model holds on the slice. The cost is that the
SECDED decoders see arbitrary words, so corrected and uncorrectable errors,
scrubs and poisoned responses can occur at any read. A cover point reached
on the cut model is reachable in the slice only if its trace does not rely
on such an error, which we checked in the story traces listed below.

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
       (reported, or waiting in the table's error backlog) or one of the
       two specified drops.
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

Results
-------

``make formal`` starts its six jobs at once, one core each, and fails if
any of them fails, is undecided or times out (10 minutes each). The
figures below are from one ``make formal`` on 8 cores, which took 5
minutes 44 seconds in all. The cover jobs stop once every cover point is
reached.

.. list-table::
   :header-rows: 1
   :widths: 16 18 40 13

   * - Job
     - Engine
     - Result
     - Run time
   * - bmc
     - abc bmc3
     - No counterexample to any property up to depth 14 from reset
     - 172 s
   * - cover
     - btormc
     - Every cover point reached, the last at step 12
     - 175 s
   * - line_bmc
     - abc bmc3
     - No counterexample to any property up to depth 20 from reset
     - 174 s
   * - line_cover
     - btormc
     - The miss's AR, the last R beat of its fill and the fill in P3
       reached at steps 11, 15 and 19
     - 190 s
   * - story_bmc
     - abc bmc3
     - No counterexample to any property up to depth 44 from reset
     - 142 s
   * - story_cover
     - btormc
     - A fill's line response, an acked UPDATE's WACK and a cleanup
       retiring a registration reached at steps 29, 34 and 40
     - 343 s

With all six jobs running at once, the front end (reading and flattening
the slice, and for the abc jobs writing the AIGER model) takes about 35
seconds in the btormc jobs and 2 to 2.5 minutes in the abc jobs. The rest
is the solver, which took 13 s in ``bmc``, 45 s in ``line_bmc`` and 6 s
in ``story_bmc``, where the fixed story leaves the solver almost
nothing to search. In the free and one-line jobs the solver time roughly
doubles with each frame past these depths.

The story's cover job checks its cover points from step 27 on only
(``skip`` in the job), because proving them unreachable at every earlier
step costs more than the whole rest of the job. None of the three can
happen before step 27, since the first line response needs the miss, its
four R beats and the fill pass. The traces show both line responses,
then L1 0's WACK after the acks of its UPDATEs, then L1 1's cleanup
writing the directory. The last flit of every response in these traces
carries no poison, and no scrub is requested, so they do not rely on the
cut data.

What the proof covers and what it does not:

* In the free environment, every property holds for 14 steps, which is
  about 9 cycles of traffic. That reaches error responses, protocol errors
  and the first AXI reads, but no fill.
* On one line with free timing of reads, writes, acks and cleanups, every
  property holds for 20 steps. That reaches a fill in P3, but no line
  response, UPDATE or directory registration.
* On the story, every property holds for 44 steps, which takes a miss with
  two readers through its fill and both line responses, an UPDATE to each
  of the two copies with its ack, the WACK, and a cleanup that retires a
  registration. The story fixes the requests and the acks, so it checks
  one order of events, with the data, the ECC outcomes and the AXI write
  side left free.
* No job reaches an eviction, a write-back, an INVAL or BCAST_INVAL, a
  FULL_INVAL, an atomic, a flush or an APB access after a fill. Nor does
  any job cover a cleanup or an ack racing a fill or an UPDATE with free
  timing beyond depth 20. These are checked only by the concurrent twins
  in simulation.

We have no full proof. A trial of ``abc pdr`` on the free model, outside
the target, timed out after 5 minutes undecided, and we claim nothing from
it. Solver trials of ``smtbmc`` with yices, bitwuzla and boolector on the
one-line and story models were slower than btormc at every depth, and we
dropped them.

The unit test ``formal`` runs the harness for 20,000 cycles on seed 1 with
random data and a reset in mid-traffic. It passes (583 responses, 4,010
acks and cleanups) with every twin and every assertion of
the slice on. The run does not measure how often the deeper cases occur.

Cover points
============

Each cover point is collected in the top-level tests and must be hit at
least once for coverage to pass.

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
     - not hit, the atomics are not built
   * - An atomic that wrote nothing on a line with copies
     - test_atomic_update_messages
     - not hit, the atomics are not built
   * - An atomic's line evicted under atomics
     - test_evict_behind_amo
     - not hit, the atomics are not built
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

The last ``make coverage`` run gave the figures below, over 13 unit
testbenches and 82 top-level tests (the two runs that failed left no
data). Every file in ``rtl/`` except the macro models reached 95% of
lines or more. Two exclusions are in force: the simulation models of the
SRAM macros, which the layout replaces, and the named property
declarations of the concurrent assertions, which Verilator counts as
lines that no run can reach.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - Figure
     - Measured (make coverage)
     - Target
     - State
   * - Lines of the RTL
     - 99.1% (1,371 of 1,384)
     - 90%
     - met
   * - Branches of the RTL
     - 99.6% (805 of 808)
     - 90%
     - met
   * - Cover points of ``dv/cover_points.txt`` hit
     - 16 of 16
     - 16
     - met
   * - Top-level tests and unit testbenches passing in Verilator
     - 96 of 96
     - every test
     - met

The lines not reached are five lines of the request classifier in the
ingress, seven lines of the wait buffer's wake-up rule and one line of the
tag and directory unit. The branches not reached are one each in the
coherence table, the ingress and the pipeline's decision stage. We have
not yet checked whether each of them can be reached at the ports.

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
