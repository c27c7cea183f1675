==========================
Felling-L2 slice interface
==========================

A Felling-L2 slice is the home of one line-interleaved share of physical
memory. It holds 256 KiB in 256 sets of 16 ways of 64-byte lines, it always
holds the latest value of every line it caches, and it keeps a directory of
the copies held by up to 512 write-through L1 caches. A write to a line with
few copies is sent to them as a multicast update, and a write to a line with
more copies than the threshold invalidates them with a broadcast. In both
cases the slice counts the answers before it acknowledges the write. LL/SC,
compare-and-swap and the RISC-V AMOs execute in the slice.

This document specifies what is seen at the ports and registers. The names of
fields, messages and sizes are those of the package ``fel_pkg``. Everything
runs on one clock, ``i_clk``, and is reset by one synchronous active-low
reset, ``i_rst_n``.

Addresses
=========

A physical address is 40 bits. A line is 64 bytes, or four 128-bit beats,
and beat ``k`` holds bytes ``16k`` to ``16k+15`` of the line. Within a beat,
byte ``i`` is ``data[8i+7:8i]`` and 64-bit word ``w`` is
``data[64w+63:64w]``.

.. list-table:: Address fields
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Name
     - Use
   * - [5:0]
     - offset
     - Byte in the line. [5:4] is the beat, [3:0] the byte in the beat.
   * - [11:6]
     - slice
     - Must equal ``i_slice_id``.
   * - [19:12]
     - set
     - One of 256 sets.
   * - [39:20]
     - tag
     - 20 bits.

A line address (``line_t``, 34 bits) is ``addr[39:6]``. Its low six bits are
the slice field. A build with fewer sets takes its set from the low bits of
the set field (``addr[12]`` with two sets) and gives the bits above them to
the tag.

Ports
=====

The five network channels, the AXI4 master, the DMA slave and the APB4 slave use the usual
valid/ready rule. A transfer happens in a cycle in which valid and ready are
both high. Once the sender raises valid it keeps valid high and the payload
stable until the transfer. The receiver may make ready depend on valid.

.. list-table:: Ports of ``fel_l2``
   :header-rows: 1
   :widths: 24 8 10 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock for the slice and every port (533 MHz in the reference flow).
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``i_slice_id``
     - in
     - 6
     - Static strap. The slice owns the lines whose address bits [11:6]
       equal it.
   * - ``i_dreq_valid``, ``o_dreq_ready``, ``i_dreq_flit``
     - in, out, in
     - 1, 1, 212
     - Direct request, L1 to slice (``dreq_flit_t``).
   * - ``o_drsp_valid``, ``i_drsp_ready``, ``o_drsp_flit``
     - out, in, out
     - 1, 1, 163
     - Direct response, slice to L1 (``drsp_flit_t``).
   * - ``o_creq_valid``, ``i_creq_ready``, ``o_creq_flit``
     - out, in, out
     - 1, 1, 205
     - Coherence request, slice to L1s (``creq_flit_t``).
   * - ``i_cack_valid``, ``o_cack_ready``, ``i_cack_flit``
     - in, out, in
     - 1, 1, 13
     - Coherence acknowledgment, L1 to slice (``cack_flit_t``).
   * - ``i_clnup_valid``, ``o_clnup_ready``, ``i_clnup_flit``
     - in, out, in
     - 1, 1, 48
     - Cleanup, L1 to slice (``clnup_flit_t``).
   * - ``o_axi_*``, ``i_axi_*``
     - out, in
     - see `AXI4 master`_
     - AXI4 master to the memory controller.
   * - ``i_dma_*``, ``o_dma_*``
     - in, out
     - see `DMA slave port`_
     - AXI4 slave for DMA reads and writes of this slice's lines.
   * - ``i_apb_*``, ``o_apb_*``
     - in, out
     - see `APB4 slave`_
     - Configuration registers.
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``.

Outside reset and the array clear, ``o_cack_ready`` is always high, because
an acknowledgment only decrements a table entry. ``o_clnup_ready`` is high
whenever the slice's cleanup queue has room. A cleanup that no open
invalidation counts goes through the pipeline, which takes queued cleanups
ahead of requests and gives way only to a fill, to one other operation after
four cleanups in a row, for 5 cycles after each WR, SC, CAS, AMO, partial
DMA write or scrub of the same line enters the pipeline, and, while the
queue has room, to the requests that hold a miss tracker entry freed by a
fill. A fill, and the entry it frees, follow the last beat (RLAST) of an AXI
read burst. The port is therefore low only while a burst of plain cleanups
arrives faster than that. No protocol state and no other port keeps it low,
which is what the deadlock argument needs.
``o_dreq_ready`` can be low at any time, and the slice makes no promise about
when it returns high other than the latency bound in `Performance`_.
While ``i_drsp_ready`` is low and every response slot is full, the slice
performs no new write to a line with copies, so it sends no new coherence
request until the direct response port drains. The coherence requests of
writes already performed never wait for that port.

Every port belongs to ``i_clk`` (533 MHz, 1,876 ps), and ``i_slice_id`` is a
static strap. The port budgets count from the clock edge at the neighbouring
unit's flops, which sit at the end of the same tile clock tree as the slice's
own registers. An input changes between 5% and 30% of the period after that
edge. Between an output pin and the neighbour's flops the neighbour's logic
takes between 5% and 30% of the period, and the output drives a load of
about four buffer inputs within the library's transition limit.

Direct request
--------------

.. list-table:: ``dreq_flit_t`` (212 bits, first field at the top)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``src``
     - [211:203]
     - Sending L1, 0 to 511. Responses go back to it.
   * - ``tid``
     - [202:195]
     - Transaction id, chosen by the L1.
   * - ``op``
     - [194:192]
     - ``DREQ_RD``, ``DREQ_WR``, ``DREQ_LL``, ``DREQ_SC``, ``DREQ_CAS``,
       ``DREQ_AMO`` (0 to 5). Values 6 and 7 are bad opcodes.
   * - ``amo``
     - [191:188]
     - ``AMO_SWAP``, ``AMO_ADD``, ``AMO_AND``, ``AMO_OR``, ``AMO_XOR``,
       ``AMO_MIN``, ``AMO_MAX``, ``AMO_MINU``, ``AMO_MAXU`` (0 to 8).
   * - ``size64``
     - [187]
     - Word size of LL, SC, CAS and AMO: 0 for 32 bits, 1 for 64 bits.
   * - ``addr``
     - [186:147]
     - Byte address.
   * - ``beat``
     - [146:145]
     - Beat of the line written by this flit (WR only).
   * - ``last``
     - [144]
     - 1 on the final flit of the request.
   * - ``be``
     - [143:128]
     - Byte mask of this flit (WR only). Bit ``i`` enables byte ``i``.
   * - ``data``
     - [127:0]
     - Write data or operands.

.. list-table:: Valid fields per request (others must be driven to zero)
   :header-rows: 1
   :widths: 12 10 78

   * - ``op``
     - Flits
     - Fields and meaning
   * - RD
     - 1
     - ``src``, ``tid``, ``addr``, ``last`` = 1. Reads the line holding
       ``addr``, whose offset is ignored. Registers ``src`` as a sharer.
   * - WR
     - 1 or 2
     - ``src``, ``tid``, ``addr``, ``beat``, ``last``, ``be``, ``data``.
       Each flit writes the bytes of beat ``beat`` enabled by ``be``. Both
       flits of a two-flit write carry the same ``src``, ``tid``, ``op`` and
       ``addr``, flit 0 has ``last`` = 0 and flit 1 has ``last`` = 1. The
       offset of ``addr`` is ignored. A flit with ``be`` = 0 writes nothing
       but the request is still a write. If both flits name the same beat,
       they are applied in order.
   * - LL
     - 1
     - ``src``, ``tid``, ``size64``, ``addr``, ``last`` = 1. Reads the word
       and sets a reservation. Does not register a sharer.
   * - SC
     - 1
     - As LL, plus the store value in ``data[63:0]`` (32-bit:
       ``data[31:0]``).
   * - CAS
     - 1
     - As LL, plus the compare value in ``data[63:0]`` and the new value in
       ``data[127:64]`` (32-bit: ``data[31:0]`` and ``data[95:64]``).
   * - AMO
     - 1
     - As LL, plus ``amo`` and the operand in ``data[63:0]`` (32-bit:
       ``data[31:0]``).

LL, SC, CAS and AMO need ``addr`` naturally aligned to the word size. The
slice frames requests by ``last``. Only a WR may have two flits, and a
request of any other length is outside this specification.

Direct response
---------------

.. list-table:: ``drsp_flit_t`` (163 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``dst``
     - [162:154]
     - The ``src`` of the request.
   * - ``tid``
     - [153:146]
     - The ``tid`` of the request.
   * - ``op``
     - [145:143]
     - ``DRSP_LINE``, ``DRSP_WACK``, ``DRSP_LL``, ``DRSP_SC``,
       ``DRSP_ATOMIC``, ``DRSP_ERROR``.
   * - ``err``
     - [142:141]
     - ``ERR_SLICE``, ``ERR_ALIGN`` or ``ERR_OPCODE`` on ``DRSP_ERROR``,
       ``ERR_NONE`` otherwise.
   * - ``beat``
     - [140:139]
     - Beat number, 0 on single-flit responses.
   * - ``last``
     - [138]
     - 1 on the final flit of the response.
   * - ``poison``
     - [137:136]
     - Bit ``w`` set: 64-bit word ``w`` of this beat is uncorrectable and
       its data bits are meaningless.
   * - ``epoch``
     - [135:128]
     - FULL_INVAL epoch current when the read was served (``DRSP_LINE``).
   * - ``data``
     - [127:0]
     - Line beat or result.

.. list-table:: Responses
   :header-rows: 1
   :widths: 16 10 74

   * - ``op``
     - Flits
     - Content
   * - ``DRSP_LINE``
     - 4
     - Answer to RD. Beats 0, 1, 2, 3 in that order, ``last`` = 1 on beat
       3, ``poison`` per beat, the same ``epoch`` on every beat.
   * - ``DRSP_WACK``
     - 1
     - Answer to WR, sent when the write is complete (see
       `Directory and answer counting`_).
   * - ``DRSP_LL``
     - 1
     - ``data[63:0]`` holds the word, a 32-bit word zero-extended.
       ``poison[0]`` is set when the word is uncorrectable.
   * - ``DRSP_SC``
     - 1
     - ``data[0]`` is 0 on success and 1 on failure, following the RISC-V
       ``sc`` convention. ``poison[0]`` is set when an SC that held its
       reservation found its word uncorrectable.
   * - ``DRSP_ATOMIC``
     - 1
     - Answer to CAS and AMO. ``data[63:0]`` holds the old value, a 32-bit
       value zero-extended. CAS returns the old value whether or not it
       matched. ``poison[0]`` as for LL.
   * - ``DRSP_ERROR``
     - 1
     - ``err`` gives the reason (see `Errors`_).

Single-flit responses have ``beat`` = 0 and ``last`` = 1. Fields not listed
for a response are zero. Flits of different responses may interleave on the
port in any way, and the L1 reassembles a line by ``tid``. The four beats of
one line keep their order. The slice gives no order between responses to
different requests, even from one L1 to one line, except what follows from
the order in which the requests are performed.

Coherence request
-----------------

.. list-table:: ``creq_flit_t`` (205 bits)
   :header-rows: 1
   :widths: 14 14 72

   * - Field
     - Bits
     - Meaning
   * - ``dst``
     - [204:196]
     - Destination L1 when ``bcast`` = 0.
   * - ``bcast``
     - [195]
     - 1: the network delivers the flit to every present L1.
   * - ``op``
     - [194:193]
     - ``CREQ_UPDATE``, ``CREQ_INVAL``, ``CREQ_BCAST_INVAL``,
       ``CREQ_FULL_INVAL``.
   * - ``line``
     - [192:159]
     - Line address.
   * - ``idx``
     - [158:155]
     - Coherence table index, echoed in the answer (UPDATE, FULL_INVAL).
   * - ``beat``
     - [154:153]
     - Beat written by this UPDATE flit.
   * - ``last``
     - [152]
     - 1 on the final flit of the message.
   * - ``be``
     - [151:136]
     - Bytes written by this UPDATE flit.
   * - ``data``
     - [135:8]
     - Written bytes, in their byte lanes.
   * - ``epoch``
     - [7:0]
     - New FULL_INVAL epoch (FULL_INVAL).

.. list-table:: Coherence messages
   :header-rows: 1
   :widths: 18 10 30 42

   * - ``op``
     - Flits
     - Valid fields
     - Answer
   * - ``CREQ_UPDATE``
     - 1 or 2
     - ``dst``, ``line``, ``idx``, ``beat``, ``last``, ``be``, ``data``
     - One ack per message, after its last flit.
   * - ``CREQ_INVAL``
     - 1
     - ``dst``, ``line``, ``last`` = 1
     - A plain cleanup from a Valid line only.
   * - ``CREQ_BCAST_INVAL``
     - 1
     - ``bcast`` = 1, ``line``, ``last`` = 1
     - A plain cleanup from every Valid line only.
   * - ``CREQ_FULL_INVAL``
     - 1
     - ``bcast`` = 1, ``line``, ``idx``, ``epoch``, ``last`` = 1
     - A flagged cleanup from every L1, at once.

Fields not listed for a message are zero. An UPDATE for a WR carries the same flits as the write (same ``beat``,
``be`` and ``data``), with ``last`` on the final one. An UPDATE for an SC,
CAS or AMO is one flit: ``beat`` is ``addr[5:4]``, ``be`` covers the 4 or 8
bytes of the word, the new value sits in those byte lanes and the other
lanes carry no meaning. When the atomic writes nothing (a CAS that does not
match, or a poisoned word), its UPDATE flit has ``be`` = 0 and ``data`` = 0
and is acked like any other. An L1 named twice by the directory gets two
UPDATE messages and answers both.

Coherence acknowledgment and cleanup
------------------------------------

.. list-table:: ``cack_flit_t`` (13 bits) and ``clnup_flit_t`` (48 bits)
   :header-rows: 1
   :widths: 22 14 64

   * - Field
     - Bits
     - Meaning
   * - ``cack_flit_t.src``
     - [12:4]
     - Answering L1.
   * - ``cack_flit_t.idx``
     - [3:0]
     - ``idx`` of the UPDATE answered.
   * - ``clnup_flit_t.src``
     - [47:39]
     - L1 that dropped the line.
   * - ``clnup_flit_t.line``
     - [38:5]
     - Line address.
   * - ``clnup_flit_t.answer``
     - [4]
     - 1: answer to a FULL_INVAL (flagged cleanup). 0: plain cleanup.
   * - ``clnup_flit_t.idx``
     - [3:0]
     - ``idx`` of the FULL_INVAL when ``answer`` = 1, zero otherwise.

Obligations of the L1, the network and the DMA interconnect
===========================================================

The protocol is correct only if every L1, the network and the DMA
interconnect keep the rules below. The L1 models of the testbench follow them, and an integrator's L1
must too.

L1 line states
--------------

An L1 line is Invalid, Valid or Pending. Pending means the L1 has sent an RD
for the line and has not yet received its last beat. A Pending line can
carry a drop-on-fill mark and can hold the epoch of the last FULL_INVAL it
saw for the line.

.. list-table:: L1 reaction to coherence requests
   :header-rows: 1
   :widths: 16 28 28 28

   * - Message
     - Valid
     - Pending
     - Invalid
   * - UPDATE
     - Apply the bytes, send an ack.
     - Set drop-on-fill, send an ack.
     - Send an ack.
   * - INVAL, BCAST_INVAL
     - Invalidate, send a plain cleanup.
     - Set drop-on-fill, no answer.
     - Ignore.
   * - FULL_INVAL
     - Invalidate, send a flagged cleanup.
     - Record ``epoch``, set drop-on-fill, send a flagged cleanup.
     - Send a flagged cleanup.

The rules for a Pending line's fill are these.

* A fill whose ``epoch`` is older than the recorded FULL_INVAL epoch
  satisfies the core reads that were waiting for it, is not kept, and sends
  no cleanup, because the FULL_INVAL wiped its registration. Epoch ``e`` is
  older than ``r`` when ``(r - e) mod 256`` lies in 1 to 127.
* Otherwise a fill with the drop-on-fill mark satisfies the core reads that
  were waiting for it, is not kept, and sends a plain cleanup. Core reads
  issued after the mark was set wait for a new RD.

The mark matters after a FULL_INVAL too. Without it, a core read issued after
the FULL_INVAL could join the Pending line and take a fill that is older than
a write acknowledged in the meantime, because the FULL_INVAL emptied the
directory and the write found no copy to update.
* Otherwise the line becomes Valid.

An L1 must also keep these rules.

* Dropping a Valid line for any reason of its own (replacement, a core's
  invalidate) sends a plain cleanup for it.
* The L1 never writes its own copy of a line. A writer that holds the line
  receives its own UPDATE, in order with the other L1s, and serves its core's
  reads of pending writes from its store buffer until the ``DRSP_WACK``.
* Coherence requests and direct responses are accepted and answered whatever
  the L1's own requests are waiting for. An answer never waits for a direct
  response.
* A ``tid`` is not reused by one L1 until the last flit of the response to
  it has arrived.
* A line is read with RD only while it is Invalid in the L1. An L1 with a
  Pending line does not send a second RD for it.

The network must keep these rules.

* Each of the five channels delivers flits from one source to one
  destination in the order they were sent. There is no order between
  channels, or between different source and destination pairs.
* The two flits of a WR are delivered back to back, with no other flit
  between them on the slice's request port. Idle cycles may come between
  them. The flits of one UPDATE reach their L1 back to back.
* A flit with ``bcast`` = 1 is delivered exactly once to every present L1.
  The number of present L1s must equal the L1_PRESENT register.
* Every flit is delivered within a bounded time, and the network never drops
  or duplicates a flit.

The DMA interconnect must keep these rules, besides those of AXI4.

* It splits bursts at line boundaries and sends each piece to the home
  slice of its line. A piece that reaches the wrong slice or leaves its line
  is refused (see `Refused bursts`_).
* It does not send a write with an ID to a slice while an earlier write with
  that ID, sent to another slice, still waits for its B. The slice orders the
  writes of one ID only among themselves. Without this rule a DMA engine
  that writes data to line X (slice 3) and then a flag to line Y (slice 4),
  both with AWID 0, could see the flag's B at once while slice 3 is still
  invalidating L1 17's copy of X. L1 17 could then read the new flag and
  the old data from its copy.
* It accepts every R beat and B response within a bounded time, whatever
  the slice's other ports are doing, and it delivers the W beats of every
  AW the slice has taken.

Requests and their order
========================

A request is performed at one point inside the slice. A read takes the line's
value and registers its sender at that point. A write (WR, successful SC, CAS
that matches, AMO) changes the line's value there. The reference model can
treat every request as atomic at its perform point.

Requests to one line are performed in the order in which their last flits
were accepted at ``o_dreq_ready``. DMA operations take their place in that
order as the `DMA slave port`_ section says. Requests to different lines are performed
in any order. A write that finds registered copies opens a transaction for
its line, and the line stays locked until the transaction completes. No
other request to the line is performed while it is locked, so a read
performed after a write always sees it, and the write's ``DRSP_WACK`` leaves
only after every copy has been updated or invalidated. A transaction is also
opened by an eviction or flush of a line with copies, and by a directory
parity error. A miss locks its line from the lookup to the fill.

.. list-table:: Where requests meet
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Several requests to one line
     - Performed in arrival order.
   * - Reads to a line being fetched
     - Up to four RDs that arrive while the line is being fetched, and that
       have no older request for the line waiting, are merged into the miss
       and served at the fill in arrival order. A fifth RD, and any RD
       behind a waiting non-read, waits and is performed after the fill in
       arrival order.
   * - WR, LL, SC, CAS or AMO to a line being fetched
     - Waits for the fill and is then performed as a hit, in arrival order.
   * - WR, LL, SC, CAS or AMO during an UPDATE or invalidation of the line
     - Waits for the transaction to complete, then is performed in arrival
       order. Each write opens its own transaction.
   * - A new sharer's RD during an UPDATE
     - Waits, is served after the UPDATE completes with the updated data and
       is registered then. If the reader is still named by a pointer from
       an earlier registration and the UPDATE reaches it while its RD is
       outstanding, the line takes the drop-on-fill mark, so the fill is
       dropped with a cleanup.
   * - A fifth sharer joining while an UPDATE is pending
     - The RD waits for the UPDATE to complete and is then registered by the
       directory rules. From count 4 in mode 0 this always switches the entry
       to mode 1 with count 5, whatever the threshold.
   * - Cleanup crossing an UPDATE
     - The UPDATE still expects one ack per pointer. The cleanup updates the
       directory as if no transaction were open.
   * - Cleanup crossing an INVAL or BCAST_INVAL
     - Counted as one answer of the invalidation.
   * - Cleanup crossing a FULL_INVAL
     - A plain cleanup for the line that an L1 sent before its flagged
       cleanup answering the FULL_INVAL is dropped, even when the answer
       arrives right behind it. It is not a protocol error.
   * - Late INVAL meeting a newer copy
     - If an invalidation completes on other answers and its INVAL reaches an
       L1 after that L1 has re-read the line, the L1 invalidates its new copy
       (or marks it drop-on-fill if it is still Pending) and sends a plain
       cleanup. The cleanup retires the new registration as an ordinary
       drop.
   * - LL and SC against a WR, CAS, AMO or another SC on the line
     - Performed in arrival order. A write performed between an LL and its
       SC clears the reservation and the SC fails. Of two SCs holding
       reservations on one line, the first to arrive succeeds and the second
       fails. A CAS that does not match and a failed SC of another L1 leave
       the reservation alone.
   * - Eviction or flush of a reserved line
     - Clears every reservation on the line, and the next SC to it fails.
   * - Every way of a set locked
     - A miss to that set waits until a way of the set is released, then is
       performed in order. No error is reported.
   * - Miss tracker, write-back buffer or coherence table full
     - The request waits for an entry and keeps its place among requests to
       its line.
   * - Wait buffer full
     - ``o_dreq_ready`` stays low until a slot frees. Acks and cleanups are
       still accepted.
   * - Eviction of a line with copies
     - The victim is invalidated before its way is refilled. Requests to the
       victim line wait for the invalidation and then miss.
   * - Flush under traffic
     - A flush operation names a set and way and is not ordered with
       requests. A line in range that is valid when the walk reaches its way
       is evicted once its open coherence transaction, if any, has
       completed. A request waiting in the slice when the walk passes its
       line may fetch the line again, and a line fetched again after the
       walk passed it may stay valid at the end of the flush.
   * - Threshold written while reads are in flight
     - A read accepted after the APB write has completed uses the new value.
       A read accepted earlier uses either value. Entries keep their mode
       until their count reaches zero.
   * - L1_PRESENT written while a FULL_INVAL runs
     - The running FULL_INVAL keeps the count it started with.
   * - Request to a line whose directory entry has bad parity
     - Starts the line's FULL_INVAL, waits for it and is then performed in
       arrival order.
   * - Parity error found while a FULL_INVAL of another line runs
     - Waits for it to complete, then starts its own FULL_INVAL. Several
       such waiters go oldest first.

Directory and answer counting
=============================

Every cached line has a directory entry with a 10-bit count, a mode bit and
four 9-bit pointers. The count is the number of registrations, one per served
RD, not yet retired by a cleanup or an invalidation. In mode 0 (multicast)
each registration has a pointer, duplicates allowed, so the count equals the
number of pointers and is at most four. In mode 1 (broadcast) only the count
is kept. The threshold ``T`` is the THRESHOLD register, 1 to 4.

.. list-table:: Directory rules
   :header-rows: 1
   :widths: 28 36 36

   * - Event
     - Mode 0
     - Mode 1
   * - RD from X served
     - If count < T, add pointer X. Otherwise switch to mode 1 and drop the
       pointers. Count + 1.
     - Count + 1.
   * - Plain cleanup from X, no invalidation or FULL_INVAL of the line open
     - Remove one pointer equal to X, count - 1. With no such pointer, or a
       line not cached, it is a protocol error and is dropped.
     - Count - 1. Back to mode 0 with no pointers when the count reaches
       zero. With count 0 or a line not cached it is a protocol error.
   * - WR, SC holding its reservation, CAS or AMO with count > 0
     - UPDATE to every pointer. Expect count acks. Directory unchanged.
     - BCAST_INVAL. Expect count cleanups. Directory emptied.
   * - Eviction or flush with count > 0
     - INVAL to every pointer. Expect count cleanups. Directory emptied.
     - BCAST_INVAL. Expect count cleanups. Directory emptied.
   * - Directory parity error found by a request, a flush or a miss on its
       victim
     - FULL_INVAL. Expect L1_PRESENT flagged cleanups. Entry written empty.
     - Same.

UPDATE and INVAL go once to every pointer, duplicates included, so an L1
named twice gets two messages. An emptied entry has count 0, mode 0 and no
pointers. A fill registers its
merged readers as if each were served in turn, so ``k`` readers give mode 0
with ``k`` pointers when ``k <= T`` and mode 1 with count ``k`` otherwise. A
write with count 0 completes at once. An SC without a reservation, LL, and
every error answer leave the directory alone and open no transaction. An
atomic's transaction does not depend on its data, so a CAS that does not
match and an SC, CAS or AMO on a poisoned word open theirs all the same (see
`Atomics`_).

.. list-table:: What each transaction counts
   :header-rows: 1
   :widths: 22 26 26 26

   * - Transaction
     - Ack with its ``idx``
     - Plain cleanup for its line
     - Flagged cleanup with its ``idx``
   * - UPDATE
     - Counts one.
     - Not counted. Updates the directory.
     - Protocol error.
   * - INVAL, BCAST_INVAL
     - Protocol error.
     - Counts one.
     - Protocol error.
   * - FULL_INVAL
     - Protocol error.
     - Dropped.
     - Counts one.

A transaction completes when its count reaches zero. The slice holds at most
one transaction per line and at most one FULL_INVAL at a time. Acks and
flagged cleanups find their transaction by ``idx``, plain cleanups by line.
An ack or cleanup that matches nothing expected, including one whose ``idx``
names a free entry, a flagged cleanup whose ``line`` differs from its
FULL_INVAL's, or one that would take a count below zero, increments
PROTO_ERR_COUNT, sets ``IRQ_STATUS.PROTO_ERR`` and is otherwise dropped.

When a write's transaction completes, its ``DRSP_WACK`` (or the ``DRSP_SC``
or ``DRSP_ATOMIC``) is sent. The write itself was performed in the array when
the transaction opened.

Correctness rests on three invariants, which the reference model checks.

* For every line with no FULL_INVAL open, the directory count plus the
  remaining count of an open INVAL or BCAST_INVAL equals the number of Valid
  L1 copies, plus the reads served since the line's last FULL_INVAL whose
  fill has not yet reached its L1, plus the plain cleanups in flight.
* No read issued after a write's acknowledgment returns older data.
* Every request gets exactly one response, every accepted or refused AR its
  AxLEN + 1 R beats, every AW one B, and every ack or cleanup retires
  exactly one count or is reported as a protocol error. The exceptions are
  plain cleanups dropped under a FULL_INVAL of their line or for bad parity,
  which retire none.

The first invariant is suspended for a line while its FULL_INVAL is open.
The entry is then empty, while copies registered before the FULL_INVAL and
the flagged cleanups that answer it are still outstanding. The line is
locked, so no read registers a copy meanwhile. When the FULL_INVAL completes
every L1 has dropped its copy (a Pending L1 drops its fill by the epoch
rule), and the invariant holds again from a count of zero.

FULL_INVAL epoch
----------------

An 8-bit epoch counter (register EPOCH, reset 0) is incremented when a
FULL_INVAL starts, and the FULL_INVAL carries the new value. Every
``DRSP_LINE`` carries the value current when its read was served. A Pending
L1 that sees a FULL_INVAL for its line records the epoch and later drops a
fill served before it without a cleanup (see `L1 line states`_). Epochs are
compared modulo 256, so a line response must be delivered before 128 later
full invalidations have started. Full invalidations happen only on directory
parity errors and run one at a time, so the slice itself does not enforce
this bound.

Examples
--------

**Shared write in mode 0.** The threshold is 4 and L1s 3, 7 and 9 have read
line L, so its entry is count 3, mode 0, pointers 3, 7, 9. L1 12 sends a
one-flit WR of 8 bytes. The slice writes the bytes into the array, opens
table entry 5 as an UPDATE expecting 3 acks, and sends one UPDATE flit to
each of L1s 3, 7 and 9 with ``idx`` = 5 and the write's ``beat``, ``be`` and
``data``. Each L1 applies the bytes and acks with ``idx`` = 5. On the third
ack the count reaches zero and ``DRSP_WACK`` goes to L1 12. The messages are
1 request, 3 coherence requests, 3 acks and 1 response. If L1 7 had dropped
L just before the UPDATE reached it, its plain cleanup passes through the
pipeline and leaves the entry at count 2, pointers 3 and 9, while L1 7 still
acks the UPDATE from its Invalid line and the transaction still takes 3
acks.

**Shared write in mode 1.** The threshold is 2. RDs from L1s 3, 7 and 9 give
pointer 3 (count 1), pointer 7 (count 2), then mode 1 (count 3). A WR from
L1 12 sends one BCAST_INVAL flit, which the network replicates to every
present L1, and empties the entry. L1s 3, 7 and 9 invalidate and send plain
cleanups, the others ignore it. The third cleanup completes the
transaction and ``DRSP_WACK`` goes to L1 12. The messages are 1 request, 1
coherence request (one delivery per present L1), 3 cleanups and 1 response.

**Cleanup crossing an invalidation.** Line L has count 2, mode 0, pointers 3
and 7, and is chosen as a victim. At the same time L1 3 drops L and sends a
plain cleanup. The miss opens an INVAL expecting 2 cleanups, empties the
entry and sends INVAL to L1s 3 and 7. L1 3 is Invalid and ignores its INVAL.
The crossing cleanup from L1 3 counts as one answer and L1 7 answers its
INVAL with the second, which completes the invalidation and lets the fill
use the way. Had the cleanup been processed before the miss looked up the
entry, the INVAL would have expected 1 cleanup and been sent to L1 7 alone.
The reference model must accept both.

Atomics
=======

LL, SC, CAS and AMO act on one naturally aligned 32-bit or 64-bit word.
A 32-bit AMO acts on the 32-bit word alone, with MIN and MAX signed on 32
bits, and leaves the other half of its 64-bit word as it was. CAS compares
the word with the compare value on the operand width and writes its new
value only when they are equal. An AMO always writes, even when the value
does not change. SC, CAS and AMO are performed like a WR of their word: at
the perform point, under the line lock and in arrival order with every other
request to the line. The next request to the line sees the result, and so
does the next atomic from any L1.

.. list-table:: Outcome of each atomic
   :header-rows: 1
   :widths: 18 28 27 27

   * - Request
     - Writes
     - Answer
     - Line with copies
   * - LL
     - Nothing
     - ``DRSP_LL`` with the word, at once
     - Nothing sent
   * - SC, no reservation
     - Nothing
     - ``DRSP_SC``, ``data[0]`` = 1, at once
     - Nothing sent
   * - SC, reservation
     - The store value
     - ``DRSP_SC``, ``data[0]`` = 0
     - Transaction
   * - CAS
     - The new value if the word matches
     - ``DRSP_ATOMIC`` with the old word
     - Transaction
   * - AMO
     - The AMO result
     - ``DRSP_ATOMIC`` with the old word
     - Transaction

An SC, CAS or AMO on a line with count 0 is answered once its word has been
read. On a line with copies it opens a transaction exactly as a WR does
(UPDATE of its word at or below the threshold, BCAST_INVAL above it, see
`Directory and answer counting`_), and its answer leaves when the count
reaches zero. The transaction does not depend on the data: a CAS that does
not match and an atomic on a poisoned word still send their UPDATE flits,
with ``be`` = 0 and ``data`` = 0, or their BCAST_INVAL. A copy never returns
the old value after the answer has left.

Reservations
------------

The slice keeps a reservation table of 32 entries, at most one per L1, each
with a line address and the cycle it was set. Reservations are kept per line.

* LL reads the word and sets a reservation for its L1 on its line, moving
  that L1's own entry if it has one. An LL to the line that its L1's entry
  already holds keeps the entry and the cycle it was set.
* If the table is full and the L1 has no entry, the LL replaces the oldest
  entry older than 16384 cycles. If no entry is that old, the LL returns its
  data without a reservation and its SC will fail.
* SC succeeds only when its L1 holds a reservation on the SC's line.
* An SC without one fails, writes nothing, clears only its own L1's entry
  (wherever it is) and is answered at once, whether the line is cached or
  not. An SC to a line that is locked (being fetched, or with a transaction
  open) waits for the lock like a write and then is decided.
* A successful SC, any WR, a CAS that writes, any AMO (even on a poisoned
  word), and any eviction or flush of the line clear every reservation on
  the line.
* A CAS that does not match, or that finds its word poisoned, clears no
  reservation. An SC that held its reservation but finds its word poisoned
  fails and clears only its own L1's entry.

Evictions are not visible at the ports in every case (a clean line with no
copies leaves silently), so the reference model must accept a failed SC
wherever the line could have been evicted since the LL. It flags an SC that
succeeds without a reservation the model allows. Because an eviction clears
reservations, an SC to a line not cached in the slice always fails. The
order of an LL against a reservation cleared on another line in the same
cycle is free, so a full table may refuse an LL that arrives just as an
entry is cleared.

Errors
======

Request errors
--------------

A request with an error is answered by one ``DRSP_ERROR`` flit with the
request's ``tid`` and changes no state. Its order against other responses is
free. A two-flit WR with an error is answered once, after both flits. When
more than one error applies, the first in this table is reported.

.. list-table:: Request errors
   :header-rows: 1
   :widths: 20 80

   * - ``err``
     - Cause
   * - ``ERR_OPCODE``
     - ``op`` is 6 or 7, or an AMO has ``amo`` above 8.
   * - ``ERR_SLICE``
     - ``addr[11:6]`` differs from ``i_slice_id``.
   * - ``ERR_ALIGN``
     - LL, SC, CAS or AMO whose ``addr`` is not aligned to its word size.

Data errors and poison
----------------------

Data is protected by a SECDED (72,64) code per 64-bit word. An operation
that reads a line from the data array decodes all four beats, and each word
with an error is an event for the ECC log. Every request and DMA operation
performed on a line in the slice reads it, except an SC without a
reservation, which fails without reading, and a whole-line DMA write, which
replaces the line. A line
that leaves dirty (a victim or a flushed line) is read too. A line that
leaves clean is not read, and neither is a reader served at the fill. The
log gives the byte address of the word, which is
``{line, beat, word, 3'b000}``. For example, word 1 of beat 2 of the line at
``0x12_3456_7840`` is logged as ``0x12_3456_7868``.

* A single-bit error, in a data bit or a check bit, is corrected on the way
  out, counted in ECC_CORR_COUNT and logged in ECC_CORR_ADDR and
  ECC_CORR_SYND, which hold the last corrected word.
* A double-bit error, or a word stored with the poison pattern, returns the
  word with its ``poison`` bit and is counted in ECC_UNCORR_COUNT. The
  address and syndrome of the first such word since the last ECC_CLEAR are
  held in ECC_UNCORR_ADDR and ECC_UNCORR_SYND. Every later one sets
  ECC_UNCORR_OVERFLOW. When several are decoded in the cycle that captures
  the first, the one in the lowest beat (then the lower word) is held and the
  others set the overflow flag.
* Every word is counted, also when several words or several operations
  report in one cycle. A faulty word read by several operations before its
  scrub lands is counted once per read, and a poisoned word on every read.

A corrected word is written back by a scrub, which rewrites the whole line
with fresh check bits.

* A WR, SC, CAS or AMO rewrites every word of its line in its own
  read-modify-write, so the corrected word is written back at once.
* A RD or LL that corrects a word queues its line for a scrub. A queue of 4
  lines holds the scrubs. A line already queued is merged with its entry and
  not counted. A new line that finds the queue full is dropped and counted in
  ECC_SCRUB_DROP_COUNT, the word stays as it is, and the next read corrects
  it again and queues it again.
* A dirty victim or flushed line is written back with its corrected data
  and is not scrubbed.
* A scrub waits behind earlier requests to its line and for the line's open
  transaction or fetch, like a request. If the line has left the slice by
  then, the scrub does nothing. A word found uncorrectable is written back
  with the poison pattern.
* The scrub's own read reports no event and queues no scrub.
* A scrub changes no data, so its order against requests to the line cannot
  be seen at the ports. It sends no flit and takes no response slot.
* When the slice is otherwise idle, the line has been rewritten within 32
  cycles of the last flit of the response that found the error. A read after
  that reports no event for the word unless a new error has arisen.
* For a word that a DMA read corrected, the reference point is the last R
  beat of that burst. When the slice is otherwise idle, the line has been
  rewritten within 10 cycles of that beat.
* Queued scrubs compete with new requests for the pipeline like flush
  operations. They go first only when no request waits or after waiting 32
  cycles, and they take turns with a running flush.

Poison travels with the data and is never laundered.

* A merge into a poisoned word keeps it poisoned unless all 8 bytes of the
  word are written.
* A scrub writes a poisoned word back with the poison pattern, so it stays
  poisoned.
* An SC that holds its reservation, a CAS or an AMO on a poisoned word
  answers with ``poison[0]`` set and writes nothing, so the stored word
  keeps its poison. On a line with copies it still runs its transaction
  (see `Atomics`_). Such an SC also reports failure. An SC without a
  reservation reads nothing and answers without poison. LL on a poisoned
  word answers poisoned and sets its reservation as usual.
* A line written back to memory carries ``WUSER[w]`` = 1 for each poisoned
  word ``w`` of the beat. The memory side must store it and return it on
  ``RUSER``. A read beat with ``RUSER[w]`` = 1 installs that word poisoned,
  without an error count.
* A read burst with an RRESP other than OKAY on any beat installs the whole
  line poisoned, increments AXI_RERR_COUNT once and sets
  ``IRQ_STATUS.AXI_RERR``. Readers get the line with every ``poison`` bit
  set.
* A BRESP other than OKAY increments AXI_BERR_COUNT and sets
  ``IRQ_STATUS.AXI_BERR``. The line's data is not retried.

The L1 copies a word's poison bit with its fill, and the reference model
treats a word as poisoned until all 8 of its bytes are written.

Directory parity
----------------

Every directory entry has a parity bit over its count, mode and pointers. A
request, a flush operation or a miss that finds bad parity on the entry it
reads (for a miss, the entry of its victim) writes the entry empty with good
parity and starts a FULL_INVAL of the line. Every present L1 answers the
FULL_INVAL with a flagged cleanup. The FULL_INVAL completes once it has
counted as many of them as L1_PRESENT held when it started and has dropped
every plain cleanup of the line sent before those answers. The line is
locked until then.

.. list-table:: Where a parity error is found
   :header-rows: 1
   :widths: 34 66

   * - Found by
     - Outcome
   * - RD, WR, LL, SC, CAS or AMO hitting its own line
     - The request does nothing else in that pass. It waits under the line
       lock and is performed after the FULL_INVAL completes, in arrival
       order with the other requests to the line.
   * - Miss, on its victim
     - The victim is evicted as usual (tag invalidated, a dirty line written
       back), and the fill waits for the FULL_INVAL as it would for an
       invalidation of the victim.
   * - Flush operation
     - The line is evicted as usual. The FULL_INVAL counts as an
       invalidation opened by the flush, so FLUSH_BUSY stays set until it
       completes.
   * - Plain cleanup with no transaction open on its line
     - The cleanup is dropped and the entry is left unwritten, so the next
       request to the line repairs it.

A line lock comes before parity. A request to a line with an open
transaction or a miss waits for it as usual, and the first request performed
after the lock is released finds the error. A cleanup that an open INVAL,
BCAST_INVAL or FULL_INVAL counts or drops never reads the entry, so it is
handled the same way whatever the entry's parity.

At most one FULL_INVAL is open in the slice. An operation that finds a
parity error while a FULL_INVAL of any line is open waits until that one
completes. Such operations go on oldest first, one FULL_INVAL after the
other. An operation that finds the error when no coherence table entry is
free waits for one. While a FULL_INVAL runs, requests to its line wait and
the FULL_INVAL itself waits for no request.

DIR_PARITY_COUNT is incremented, ``IRQ_STATUS.DIR_PARITY`` is set and
DIR_PARITY_ADDR takes the line address once for each FULL_INVAL started and
once for each plain cleanup dropped for bad parity. An operation that finds
the error but has to wait reports nothing, so one flipped entry that no
cleanup meets before the next request to the line is counted exactly once.

For example, line L is registered by L1s 3 and 7 (count 2, mode 0) when a
bit of its entry flips. An RD from L1 9 finds the error. The slice writes the
entry empty, raises EPOCH from ``e`` to ``e + 1`` and sends one FULL_INVAL
flit with ``epoch`` = ``e + 1``. L1s 3 and 7 invalidate their copies, every
present L1 sends a flagged cleanup, and after the last one the RD is
performed on the empty entry. L1 9 is then the only registration.

AXI4 master
===========

.. list-table:: AXI4 signals (``AXI_ID_W`` = 5, ``AXI_USER_W`` = 2)
   :header-rows: 1
   :widths: 30 12 58

   * - Signals
     - Width
     - Value
   * - ``o_axi_awvalid``, ``i_axi_awready``, ``o_axi_wvalid``,
       ``i_axi_wready``, ``i_axi_bvalid``, ``o_axi_bready``,
       ``o_axi_arvalid``, ``i_axi_arready``, ``i_axi_rvalid``,
       ``o_axi_rready``
     - 1
     - Handshakes of the five AXI channels.
   * - ``i_axi_bid``, ``i_axi_rid``
     - 5
     - ID of the write or read the response belongs to.
   * - ``o_axi_wlast``, ``i_axi_rlast``
     - 1
     - Set on beat 3 of a burst.
   * - ``o_axi_arid``, ``o_axi_awid``
     - 5
     - ARID is the miss tracker index (0 to 23). AWID is the pending-write
       list index (0 to 27).
   * - ``o_axi_araddr``, ``o_axi_awaddr``
     - 40
     - Line-aligned address of a line of this slice.
   * - ``o_axi_arlen``, ``o_axi_awlen``
     - 8
     - 3 (four beats).
   * - ``o_axi_arsize``, ``o_axi_awsize``
     - 3
     - 4 (16 bytes).
   * - ``o_axi_arburst``, ``o_axi_awburst``
     - 2
     - INCR.
   * - ``o_axi_arcache``, ``o_axi_awcache``
     - 4
     - 4'b0011.
   * - ``o_axi_arprot``, ``o_axi_awprot``
     - 3
     - 3'b000.
   * - ``o_axi_wdata``, ``i_axi_rdata``
     - 128
     - Beat ``k`` of the burst is beat ``k`` of the line.
   * - ``o_axi_wstrb``
     - 16
     - All ones.
   * - ``o_axi_wuser``, ``i_axi_ruser``
     - 2
     - Bit ``w`` is the poison of 64-bit word ``w`` of the beat.
   * - ``i_axi_rresp``, ``i_axi_bresp``
     - 2
     - OKAY is success and any other response is an error. The slice
       issues no exclusive access, so an AXI4 memory never returns EXOKAY.

``o_axi_rready`` and ``o_axi_bready`` are high in every cycle outside reset,
so R beats and B responses are always accepted. R beats of different IDs may
interleave, and B responses may return in any order. The memory side must
return exactly four R beats per read, with RLAST on the fourth, and one B per
write. The slice may offer W beats before their AW is accepted, as AXI4
allows, so the memory side must not require AW first.

The slice guarantees this order on the memory side.

* At most one read of a line is outstanding.
* No two writes of one line are outstanding.
* No read of a line is issued while a write of it is outstanding. A miss to
  such a line waits for the B response.
* A miss to a line still held in the write-back buffer is served from the
  buffer without an AXI read.

Memory contents are the backing store of the slice. With no flush, memory can
hold stale data for any line the slice holds dirty.

DMA slave port
==============

The DMA port is an AXI4 slave on ``i_clk`` through which the chip's DMA
engines read and write the lines of this slice coherently with the L1s. The
chip's DMA interconnect splits every burst at line boundaries and sends each
piece to the line's home slice, so the port takes bursts that stay inside one
64-byte line. The slice turns each accepted burst into one operation on the
whole line: a DMA read takes the line as a hit or through the miss path but
registers no sharer, and a DMA write changes the enabled bytes and removes
every L1 copy before its B is sent.

.. list-table:: DMA signals (``DMA_ID_W`` = 4)
   :header-rows: 1
   :widths: 34 8 10 48

   * - Signals
     - Dir
     - Width
     - Use
   * - ``i_dma_awvalid``, ``o_dma_awready``, ``i_dma_wvalid``,
       ``o_dma_wready``, ``o_dma_bvalid``, ``i_dma_bready``,
       ``i_dma_arvalid``, ``o_dma_arready``, ``o_dma_rvalid``,
       ``i_dma_rready``
     - in/out
     - 1
     - Handshakes of the five channels.
   * - ``i_dma_awid``, ``i_dma_arid``, ``o_dma_bid``, ``o_dma_rid``
     - in, in, out, out
     - 4
     - Transaction ID.
   * - ``i_dma_awaddr``, ``i_dma_araddr``
     - in
     - 40
     - Byte address of the first beat.
   * - ``i_dma_awlen``, ``i_dma_arlen``
     - in
     - 8
     - Beats less one.
   * - ``i_dma_awsize``, ``i_dma_arsize``
     - in
     - 3
     - Bytes per beat, 1 to 16 (0 to 4).
   * - ``i_dma_awburst``, ``i_dma_arburst``
     - in
     - 2
     - FIXED, INCR or WRAP.
   * - ``i_dma_awlock``, ``i_dma_arlock``
     - in
     - 1
     - Exclusive access, served as a normal one.
   * - ``i_dma_awcache``, ``i_dma_arcache``, ``i_dma_awqos``,
       ``i_dma_arqos``, ``i_dma_awregion``, ``i_dma_arregion``
     - in
     - 4
     - Ignored.
   * - ``i_dma_awprot``, ``i_dma_arprot``
     - in
     - 3
     - Ignored.
   * - ``i_dma_wdata``, ``o_dma_rdata``
     - in, out
     - 128
     - Data. Byte ``i`` of the bus is byte lane ``i``.
   * - ``i_dma_wstrb``
     - in
     - 16
     - Write strobes.
   * - ``i_dma_wlast``, ``o_dma_rlast``
     - in, out
     - 1
     - Last beat of a burst. The slice counts W beats by AWLEN and does not
       check WLAST.
   * - ``o_dma_bresp``, ``o_dma_rresp``
     - out
     - 2
     - OKAY, SLVERR or DECERR. EXOKAY is never returned.

Accepted bursts
---------------

A burst of ``N`` = AxLEN + 1 beats of ``S`` = 2^AxSIZE bytes at address
``A`` is accepted when AxSIZE is 4 or less and its bytes stay inside the line
of ``A``:

* INCR of any length whose last byte, at ``floor(A/S)*S + N*S - 1``, lies in
  the line of ``A``. For example, 64 single-byte beats from the start of a
  line, or two 16-byte beats from offset 0x20.
* FIXED of any length. AXI4 limits FIXED bursts to 16 beats, and the port
  does not check that limit.
* WRAP of 2, 4, 8 or 16 beats with ``A`` aligned to ``S`` and ``N*S`` at
  most 64 bytes. A 64-bit master's WRAP of 8 beats, which fetches a whole
  line critical word first, is accepted.

Beat ``i`` of an INCR burst lies at ``floor(A/S)*S + i*S`` for ``i`` > 0
and beat 0 at ``A``. Every beat of a FIXED burst lies at ``A``. Beat ``i`` of
a WRAP burst lies at ``B + ((A - B + i*S) mod N*S)`` with
``B = floor(A/(N*S))*N*S``. A beat at address ``a`` carries the bytes from
``a`` to the end of its ``S``-aligned container, in the byte lanes of their
address (lane ``a mod 16`` first). These are the beat's active lanes.

A W beat writes each active lane whose strobe is set. Strobes of other
lanes are ignored. When two beats of one burst write the same byte (a FIXED
burst, for example) the later beat wins. An R beat drives the 16 bytes of
line beat ``a[5:4]``, so the active lanes hold the requested bytes and the
other lanes hold the rest of that line beat.

Refused bursts
--------------

A burst that is not accepted is answered with an error and has no effect on
the slice. When more than one cause applies, the first in the table is
reported.

.. list-table:: Refused bursts
   :header-rows: 1
   :widths: 55 15 30

   * - Cause
     - Response
     - Example
   * - ``A[11:6]`` differs from ``i_slice_id``
     - DECERR
     - A line of another slice
   * - AxSIZE above 4
     - SLVERR
     - 32-byte beats
   * - AxBURST = 3 (reserved)
     - SLVERR
     -
   * - INCR whose last byte lies past the line of ``A``
     - SLVERR
     - Four 16-byte beats from offset 0x10
   * - WRAP of a length other than 2, 4, 8 or 16 beats, or with ``A`` not
       aligned to ``S``, or with ``N*S`` above 64 bytes
     - SLVERR
     - WRAP of 16 beats of 8 bytes

A refused read returns ``N`` R beats with that RRESP, RDATA zero and RLAST on
the last. A refused write takes its ``N`` W beats, drops them and returns one
B with that BRESP. Refused bursts keep their place in the per-ID order below.
Each one increments DMA_ERR_COUNT and sets ``IRQ_STATUS.DMA_ERR``, and the
first one since reset or the last DMA_ERR_CLEAR is captured in
DMA_ERR_ADDR_LO and DMA_ERR_ADDR_HI. A read and a write refused in the same
cycle are both counted, and the read is captured.

Handshakes and order
--------------------

The slice takes an AR or AW when it has a free read buffer line or write
buffer line for it (32 and 8 lines), whether or not the burst is accepted.
It takes the W beats of a write from the cycle after the write's AW
handshake, in AW order. A master may offer W before or with its AW, as AXI4
allows, and those beats then wait until the AW has been taken, so AW must
never wait for WREADY. An exclusive access (AxLOCK = 1) is performed like a
normal one and answered OKAY.

Reads return their beats in AR order per ARID, and reads of different ARIDs
may pass each other. The beats of one burst are sent back to back, and
bursts are not interleaved. Writes of one AWID are performed one after the
other in AW order, and their B responses return in that order. Writes of
different AWIDs, and reads against writes, have no order.

A DMA read takes the whole line at one point between its AR handshake and
its first R beat, so a burst never mixes the values of two writes. An R beat
carries RRESP SLVERR when one of its active lanes lies in a 64-bit word that
is uncorrectable (see `Data errors and poison`_). That word's data bits are
meaningless, and the word is logged like any read. A read of a line whose
memory fetch returned an error therefore returns SLVERR on every beat.

A DMA write changes its bytes at one point between the handshake of its last
W beat and its B. That point comes only after every earlier write of its
AWID to this slice has completed, which is the moment from which a write's B
may be sent. The B (OKAY) leaves only when every L1 copy of the line that
existed at the write's point has been invalidated. From the B on, every DMA
read accepted later and every L1 read performed later returns the written
bytes, unless a later write has changed them. In the same way, a DMA read
accepted after a ``DRSP_WACK``, ``DRSP_SC`` or ``DRSP_ATOMIC`` has left the
slice sees that write. A write is always answered OKAY unless it was
refused, also when it merged into a poisoned word.

A DMA operation and a direct request to one line are performed in the order
in which they reach the slice's pipeline. At the ports this means that an
operation whose last response left before the other was accepted is
performed first, and otherwise the order is free. A DMA read is accepted at
its AR handshake and a DMA write at the handshake of its last W beat. The
reference model treats a DMA read or write as atomic on the whole line at its
perform point.

.. list-table:: Where DMA operations meet
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - DMA write to a line with registered copies
     - In mode 0, an INVAL to every pointer, whatever the threshold. In mode
       1, a BCAST_INVAL. The entry is emptied and the line stays locked until
       the last plain cleanup, after which the B leaves. DMA writes never
       send UPDATE. Requests to the line wait for the lock as for any write.
   * - DMA write to a line with no copies
     - Performed and acknowledged without a coherence message.
   * - DMA read of a line with copies
     - Served from the slice. Copies and directory are left alone.
   * - DMA operation during an UPDATE, invalidation or FULL_INVAL of the line
     - Waits for the transaction to complete, then is performed in arrival
       order.
   * - DMA read of a line being fetched
     - Joins the miss and is served at the fill when the miss has fewer than
       four readers and no older request to the line waits. Otherwise it
       waits and is performed after the fill as a hit. A DMA read counts as
       one of the four readers of a miss, so the pieces of a line read as
       two or four bursts are all served by one fill.
   * - DMA write to a line being fetched
     - Waits for the fill, then is performed as a hit.
   * - DMA write enabling every byte of a line not in the slice
     - Installs the line dirty without reading memory, once the victim's
       copies (if any) have been invalidated. Its B leaves after the
       install. Up to four RDs and DMA reads that arrive meanwhile join it
       and are served the written line.
   * - Other DMA write to a line not in the slice
     - The line is fetched, then the write is performed as a hit.
   * - DMA write against an LL and SC
     - Clears every reservation on the line, so the next SC fails. A DMA
       read leaves reservations alone.
   * - Two DMA writes to one line
     - Same AWID: performed in AW order. Different AWIDs: either order,
       unless one's B left before the other was accepted.
   * - DMA read against a DMA write
     - Either order, unless the write's B left before the read was
       accepted, or the read's last R beat left before the write was
       accepted.
   * - Flush under DMA traffic
     - As for direct requests. A line written by DMA after the walk has
       passed its way stays valid and dirty at the end of the flush.
   * - DMA operation that finds bad directory parity on its line
     - Starts the line's FULL_INVAL, waits for it and is then performed, as
       a direct request does. A DMA read registers no copy and carries no
       epoch, so a FULL_INVAL never concerns its data.
   * - DMA read of a word with a corrected error
     - Counted and logged, and the line is queued for a scrub, as for an RD.
   * - DMA write into an uncorrectable word
     - The word stays poisoned unless all eight of its bytes are written. A
       write of the whole line leaves no poisoned word.
   * - Read or write buffer full
     - ``o_dma_arready`` or ``o_dma_awready`` stays low until a line frees. A
       read buffer line frees at the handshake of its last R beat, a write
       buffer line at its B handshake or up to five cycles after it. Direct
       requests are not affected.

The direct-request port never waits for the DMA port. Every buffer that a
DMA operation needs on its way out is held before the operation enters the
pipeline, so ``i_dma_rready`` and ``i_dma_bready`` held low stall only the
DMA port itself.

Entry into the pipeline
-----------------------

Each accepted burst becomes one operation on its line, which the read side
or the write side offers to the slice's pipeline, one offer per side at a
time. An offered operation shares the pipeline with direct requests,
cleanups, fills, woken requests and maintenance. The DMA port may hold at
most 8 of the 25 places in which operations wait inside the slice, and at
most 6 of them for reads and 6 for writes. While its kind and the port are
below these shares and a place is free, an offered operation enters the
pipeline within 159 cycles of the first cycle it is offered. After it has
waited 32 of them, the slice keeps ``o_dreq_ready`` low and replays no woken
request until the operation has entered.

For a DMA master this means that direct traffic can delay a burst but never
stall it. While the port is below its share, a stream of L1 requests,
cleanups or woken requests delays each offered operation by at most 159
cycles.

APB4 slave
==========

.. list-table:: APB4 signals
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Width
     - Use
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - 1
     - Standard APB4 access phases.
   * - ``i_apb_paddr``
     - 12
     - Byte address. Bits [1:0] are ignored.
   * - ``i_apb_pwdata``, ``o_apb_prdata``
     - 32
     - Data.
   * - ``i_apb_pstrb``
     - 4
     - Byte strobes. A write changes only the strobed bytes of a read-write register.
   * - ``i_apb_pprot``
     - 3
     - Ignored.
   * - ``o_apb_pready``
     - 1
     - 1 outside reset, no wait states.
   * - ``o_apb_pslverr``
     - 1
     - Set on an access to an unmapped address, a write to a read-only
       register, a write of an out-of-range value to THRESHOLD or
       L1_PRESENT, and a write that leaves a WAY_MASK with no way set. The
       access has no effect and a read returns 0.

Registers
---------

Fields not listed read 0 and ignore writes. Counters saturate at
0xFFFFFFFF and are cleared only by reset, except the ECC counters
(ECC_CORR_COUNT, ECC_UNCORR_COUNT and ECC_SCRUB_DROP_COUNT), which ECC_CLEAR
also clears, and DMA_ERR_COUNT, which DMA_ERR_CLEAR also clears. A line address (the flush range and DIR_PARITY_ADDR) is 34
bits, split into a low register holding ``addr[31:6]`` in bits [31:6] (bits
[5:0] read 0) and a high register holding ``addr[39:32]`` in bits [7:0].

.. list-table:: Register map
   :header-rows: 1
   :widths: 9 20 8 12 51

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and side effects
   * - 0x000
     - ID
     - RO
     - 0x464C3201
     - Block identifier.
   * - 0x004
     - SLICE
     - RO
     - strap
     - [5:0] ``i_slice_id``.
   * - 0x008
     - THRESHOLD
     - RW
     - 4
     - [2:0] multicast threshold, 1 to 4. Any other value of the field
       gives PSLVERR and the register keeps its value.
   * - 0x00C
     - L1_PRESENT
     - RW
     - 512
     - [9:0] number of present L1s, 1 to 512, the answer count of a
       FULL_INVAL. Any other value of the field gives PSLVERR. A build
       with fewer L1s resets it to its L1 count and refuses a larger
       value.
   * - 0x010
     - STATUS
     - RO
     - 0
     - [0] READY, set when the array clear after reset is done. [1]
       FLUSH_BUSY.
   * - 0x014
     - IRQ_STATUS
     - W1C
     - 0
     - [0] PROTO_ERR, [1] ECC_CORR, [2] ECC_UNCORR, [3] AXI_RERR,
       [4] AXI_BERR, [5] FLUSH_DONE, [6] DIR_PARITY, [7] DMA_ERR. A bit is
       set by each event of its kind and cleared by writing 1. An event in
       the cycle of the clear leaves the bit set.
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS.
   * - 0x01C
     - PROTO_ERR_COUNT
     - RO
     - 0
     - Unexpected acks and cleanups.
   * - 0x020
     - FLUSH_CTRL
     - RW
     - 0
     - [0] START, write 1 to start a flush, reads 0. [1] RANGE, 1 flushes
       only lines with FLUSH_BASE <= line address <= FLUSH_LIMIT, 0 flushes
       the whole slice. Writes to this register and the four range
       registers are ignored while FLUSH_BUSY is set.
   * - 0x024, 0x028
     - FLUSH_BASE_LO, FLUSH_BASE_HI
     - RW
     - 0
     - First line address of the range.
   * - 0x02C, 0x030
     - FLUSH_LIMIT_LO, FLUSH_LIMIT_HI
     - RW
     - 0
     - Last line address of the range.
   * - 0x040
     - ECC_CORR_COUNT
     - RO
     - 0
     - Corrected words, every word counted.
   * - 0x044, 0x048
     - ECC_CORR_ADDR_LO, ECC_CORR_ADDR_HI
     - RO
     - 0
     - Byte address of the last corrected word, ``addr[31:0]`` (bits [2:0]
       read 0) and ``addr[39:32]`` in bits [7:0].
   * - 0x04C
     - ECC_CORR_SYND
     - RO
     - 0
     - [7:0] syndrome of the last corrected word.
   * - 0x050
     - ECC_UNCORR_COUNT
     - RO
     - 0
     - Uncorrectable words read, every word counted.
   * - 0x054, 0x058
     - ECC_UNCORR_ADDR_LO, ECC_UNCORR_ADDR_HI
     - RO
     - 0
     - Byte address of the first uncorrectable word since the last clear,
       split as for ECC_CORR_ADDR.
   * - 0x05C
     - ECC_UNCORR_SYND
     - RO
     - 0
     - [7:0] syndrome of that word.
   * - 0x060
     - ECC_CLEAR
     - WO
     - 0
     - Writing 1 to [0] clears the registers 0x040 to 0x05C,
       ECC_UNCORR_OVERFLOW and ECC_SCRUB_DROP_COUNT, and re-arms the
       first-error capture. An event in the cycle of the clear is logged
       after it. Reads 0.
   * - 0x064
     - AXI_RERR_COUNT
     - RO
     - 0
     - Read bursts with an error response.
   * - 0x068
     - AXI_BERR_COUNT
     - RO
     - 0
     - Write responses with an error.
   * - 0x06C
     - DIR_PARITY_COUNT
     - RO
     - 0
     - Directory parity errors, counted as the Directory parity section
       says.
   * - 0x070
     - EPOCH
     - RO
     - 0
     - [7:0] current FULL_INVAL epoch.
   * - 0x074, 0x078
     - DIR_PARITY_ADDR_LO, DIR_PARITY_ADDR_HI
     - RO
     - 0
     - Line address of the last directory parity error counted,
       ``addr[31:6]`` in bits [31:6] of LO and ``addr[39:32]`` in bits [7:0]
       of HI.
   * - 0x07C
     - ECC_UNCORR_OVERFLOW
     - RO
     - 0
     - [0] set when an uncorrectable word is decoded while the first one is
       held, or with it in the same cycle.
   * - 0x080
     - ECC_SCRUB_DROP_COUNT
     - RO
     - 0
     - Scrubs dropped at a full scrub queue.
   * - 0x084
     - DMA_ERR_COUNT
     - RO
     - 0
     - DMA bursts refused with DECERR or SLVERR, one per burst.
   * - 0x088
     - DMA_ERR_ADDR_LO
     - RO
     - 0
     - ``addr[31:0]`` of the first refused burst since reset or the last
       DMA_ERR_CLEAR (AxADDR as received).
   * - 0x08C
     - DMA_ERR_ADDR_HI
     - RO
     - 0
     - [7:0] ``addr[39:32]`` of that burst, [8] WRITE (1 for an AW),
       [9] SLVERR (0 for DECERR), [19:16] its AxID, [31] VALID, set while a
       burst is captured.
   * - 0x090
     - DMA_ERR_CLEAR
     - WO
     - 0
     - Writing 1 to [0] clears DMA_ERR_COUNT, DMA_ERR_ADDR_LO and
       DMA_ERR_ADDR_HI and re-arms the capture. A refusal reaches the
       registers in the second cycle after its AR or AW handshake, and one
       that reaches them in the cycle of the clear is counted and captured
       after it. Reads 0.
   * - 0x100 + 4n
     - CLASS_MAP n, n = 0 to 31
     - RW
     - 0
     - Class of L1 16n + k in bits [2k+1:2k]. The bits of L1s at or above
       the build's L1 count read 0 and ignore writes.
   * - 0x180
     - DMA_RD_CLASS
     - RW
     - 0
     - Class of ARID i in bits [2i+1:2i].
   * - 0x184
     - DMA_WR_CLASS
     - RW
     - 0
     - Class of AWID i in bits [2i+1:2i].
   * - 0x190 + 4c
     - WAY_MASK c, c = 0 to 3
     - RW
     - 0xFFFF
     - [15:0] ways that class c may fill, one bit per way (a build with
       fewer ways has fewer bits, all set at reset). A write that leaves no
       way set gives PSLVERR and the register keeps its value.
   * - 0x1A0 + 4c
     - CLASS_MISS_COUNT c, c = 0 to 3
     - RO
     - 0
     - Misses and installs of class c that took a victim way.

Writing ECC_CLEAR or DMA_ERR_CLEAR with [0] = 0 has no effect. A read of a WO register
returns 0 without PSLVERR.

Interrupt
---------

``o_irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. It
is a level, so software clears the status bits it has handled.

Flush
-----

A flush walks every set and way of the slice as maintenance operations. Each
valid line in range is evicted: its copies are invalidated as the directory
rules say, its reservations are cleared, and a dirty line is written back
with its poison. A START written during the array clear after reset begins
its walk when the clear is done.

STATUS.FLUSH_BUSY is set from the START write until all of the following
hold. FLUSH_BUSY then clears and ``IRQ_STATUS.FLUSH_DONE`` is set.

* The walk has finished and every flush operation has left the slice.
* Every invalidation the flush opened has completed.
* Every write-back the flush waits for has received its B response.

The flush waits for two kinds of write-back: those in the slice when START
is written, whatever their line, and those of lines in range that begin
after START and before the last flush operation has left, whether the walk
or a miss evicted the line. A miss of a DMA operation counts like that of
an L1 request. No other write-back holds FLUSH_DONE back.

At FLUSH_DONE, memory holds the last data written to every line in range
except a line that the slice fetched again into a way after the walk had
passed that way. A whole-line DMA write that installs its line without
reading memory counts as a fetch here. Every invalidation of a line in range that the flush
opened has completed, and the directory holds no entry in range except for
such lines fetched again. A line fetched again may be dirty at FLUSH_DONE,
and its write-back is not waited for. A line in range that was evicted
dirty by a miss before the walk reached its way is included, whether the
eviction came before or after START. A write-back whose B carries an error
response also ends the wait for it, but its line is not written again, so
memory may hold older data for that line (see `Data errors and poison`_).

Whether a line was fetched again depends on events inside the slice. The
reference model checks the following at FLUSH_DONE, which follows from the
rules above and is stated at the ports only. Here a request to a line is
open at START when it was accepted before the START write and the last
flit of its answer had not been sent by then. A DMA burst is a request to
its line here. It is accepted as `Handshakes and order`_ says, and its last
R beat or its B is the last flit of its answer.

* Every AW of the AXI4 master accepted before the START write has received
  its B.
* Every line in range that had no request open at START and received no
  request accepted at or after the START write matches the reference
  image in memory, poison included, unless an AXI write of that line
  received an error response after START. The slice holds no registration
  of it, and no L1 holds a valid copy of it.

Lines in range that were requested during the flush, and lines of other
slices, are not checked.

Neither misses nor writes can hold a flush back indefinitely. The walk's
operation for a set and way is in the slice from its first pass through the
pipeline until it has evicted the line in its way or found nothing to do
there. In that time no miss that enters the pipeline (new or replayed)
chooses that way as its victim. An operation that finds its way reserved by
a miss therefore waits for one fill into its way at most, by the miss that
reserved the way before the operation's first pass, and evicts the line
that fill brings if it is in range. An operation that finds the line in its
way with an open transaction waits for that transaction, and requests to
that line that arrive after that wait began queue behind the operation, so
later writes cannot keep the line locked. Each request to the line accepted
before that wait began can still open one more transaction ahead of the
operation. In short, each flush operation waits at most for one fill into
its way, the transaction of the line there that it found plus one for each
request to that line accepted before it waited, and the table entries that
its eviction needs. The bound is counted in
events. A miss to a set whose ways are all reserved or kept by waiting
flush operations waits in the slice until one of them is free. A way that a
flush operation keeps is held for no miss, and when the operation has
left, it is held for the oldest waiting miss of the set whose mask holds
it.

The drain after the walk is bounded in the same way. Once the last flush
operation has left, no further write-back is added to those the flush waits
for, so it waits at most for the B responses of the 28 writes the
pending-write list can hold and for the invalidations it opened. Writes of
one line go out one at a time, each AW after the B of the one before, so
when several of those 28 are writes of one line their B responses come in
series. A write the flush waits for never waits for the B of a write it
does not wait for. Misses that go on, in range or out of it, and the
write-backs of their victims add nothing to that wait. Both bounds hold
for any memory and network latency, as long as every AXI read returns,
every AXI write receives its B and every flit is delivered in bounded time
(see `Obligations of the L1, the network and the DMA interconnect`_). At
the ports it means that a flush finishes while misses to its sets and
writes to its lines go on, from L1s and from the DMA port alike.

For power-down, every L1 must have received the answer to every request it
sent to the range (``DRSP_LINE``, ``DRSP_WACK``, ``DRSP_LL``, ``DRSP_SC``,
``DRSP_ATOMIC`` or ``DRSP_ERROR``) before software writes START, for
example through a fence in each core that used the range, and no L1 sends
a request to the range until FLUSH_DONE. In the same way, every DMA burst
to the range must have received its last R beat or its B before START, and
no DMA burst to the range is sent until FLUSH_DONE. It is not enough to
stop sending. A request or DMA operation accepted earlier can still wait in
the slice (for example for a miss tracker entry) while the walk passes its
line, and then fetch the line again. With this precondition no request to
the range is open at START and none is accepted during the flush, so at FLUSH_DONE
memory equals the reference image for every line in range and the
directory holds no entry in range. The exception is a line whose
write-back received an error response, so power-down software also checks
``IRQ_STATUS.AXI_BERR``. Traffic outside the range may go on.

Way partitioning
================

Software can limit the ways that each class of requester may fill, so that a
streaming or DMA workload does not evict the working set of latency-critical
cores. Every requester belongs to one of four classes (``CLASS_N``). An L1
takes its class from CLASS_MAP by its L1 id, a DMA read from DMA_RD_CLASS by
its ARID and a DMA write from DMA_WR_CLASS by its AWID. Each class has a
WAY_MASK that names the ways its misses may fill. Lookups are not limited, so
every requester hits in every way. At reset every requester is in class 0 and
every mask holds all 16 ways, which is the behaviour of the slice without
partitioning.

Victim choice
-------------

A RD, WR, LL, CAS or AMO that misses, a DMA read or partial DMA write that
misses, and a whole-line DMA write that installs its line take a victim way
only among the ways of their class's mask that are not locked and not held
for another request. Among those they take an invalid way first, and
otherwise follow the pseudo-LRU tree, which every class shares and every hit
touches. An invalid way outside the mask is never taken, because it belongs
to another class. An SC that misses fails without taking a way (see
Reservations). A RD or DMA read that merges into a miss already under way
takes no way, so the first miss's class decides where the line goes. A line
that one class filled stays in its way when another class hits it, and only
a miss of a class whose mask holds that way can evict it. Flush operations,
scrubs and cleanups choose no victim and have no class.

A direct request takes its class when its first flit is accepted at
``o_dreq_ready``, a DMA operation at its AR or AW handshake. It keeps that
class while it waits and when it is replayed.

A way is locked while a fill is coming into it, while the line it holds has
an open coherence transaction (an UPDATE or an invalidation, including the
victim invalidation of a miss), and while a write pass to it is in flight (a
WR, SC, CAS, AMO, partial DMA write or scrub of its line, for up to 9 cycles
after the operation enters the pipeline). A miss whose mask has no way that
is free waits, as in the case of every way of a set locked. A way is
released by every event that ends one of its locks, even when another lock
remains: a fill that completes, a coherence transaction of its line that
completes, a write pass that ends, and a flush operation that stops keeping
it. The released way is held for
the oldest waiting miss of the set whose mask holds it, and no other miss
can take it meanwhile. The miss keeps the held way while it also waits for a
miss tracker entry, a write-back line, a coherence table entry or the
FULL_INVAL slot, and takes it when it has them. If it no longer needs the
way (it now hits, merges or takes another way), the way passes to the next
such waiter, or is released when there is none. A WAY_MASK write cancels
every held way and makes every waiting miss choose again with the new mask.
So no miss waits while a way of its mask is free and not held.

Write passes and the transactions of resident lines lock a way without
choosing it as a victim, for example a stream of AMOs from several L1s to a
counter in the only way of a class. Two rules keep them from taking a held
way away from its miss for ever.

* A WR, SC holding its reservation, CAS, AMO or DMA write that would open
  a coherence transaction (its line is present and has copies in L1s)
  while its line lies in a way held for another request waits, and is not
  performed, until no request holds that way. By then a miss has usually
  evicted the line, so the write is then performed as a miss, after the
  eviction's invalidation. Requests to the line accepted after the write
  wait behind it, in arrival order. A write to a line without copies is not
  held, because its write pass is covered by the next rule.
* A miss that holds a way, or that was woken for one, enters the pipeline
  only once the write passes of its set that began before it have ended, and
  while it waits for them, which takes at most 9 cycles, no new WR, SC, CAS,
  AMO, partial DMA write or scrub enters the pipeline. This is the rule that
  a waiting flush operation already follows.

A transaction of the line in a held way can then come only from a write
that was already in the pipeline when the way was released, from the miss
that holds it, or from a directory parity error on the line. Each such
write costs the miss one more wait for the way, so a stream of new writes
cannot keep it waiting. The exception is a way released in the same cycle
as two other ways of its set, or as a hold passed on in its set, which
wakes the waiting misses without holding the way for one of them.

CLASS_MISS_COUNT of a class counts the operations of the class that took a
victim way (an invalid one included), once each, when the way is taken. A
hit, a merge into a miss under way, a failed SC and a DMA write to a present
line are not counted.

Register writes under traffic
-----------------------------

.. list-table:: Where partitioning meets operations in flight
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - CLASS_MAP, DMA_RD_CLASS or DMA_WR_CLASS written while requests are in
       flight
     - A request whose first flit, AR or AW is accepted more than 2 cycles
       after the APB write has completed takes the new class. One accepted
       earlier takes either class, and keeps it through every wait and
       replay.
   * - WAY_MASK written while misses are in flight
     - A request accepted more than 4 cycles after the APB write has
       completed chooses its victim with the new mask. A request accepted
       earlier, and a miss waiting for a way at the write, may choose with
       either mask. A miss that chose with the old mask and found no free
       way chooses again with the new one. A WAY_MASK write holds no way for
       anyone, so a woken miss can find its new ways taken by a younger miss
       and wait again.
   * - WAY_MASK written to remove ways that hold a class's lines
     - The lines stay where they are and keep being hit. They leave only
       when a class whose mask holds their way evicts them, or by a flush.
   * - WAY_MASK written with no way set
     - PSLVERR, the register keeps its value, and nothing else happens.
   * - Two classes with overlapping masks
     - Both fill the shared ways. A released shared way goes to the oldest
       waiting miss of either class.
   * - Requests of two classes to one missing line
     - Performed in arrival order. If the older request waits for a way of
       its mask, the younger one waits behind it, even when its own class
       has free ways, and the line goes to a way of the older request's
       class.
   * - A flush under partitioned traffic
     - Flush operations name their way and ignore classes and masks.
       A WAY_MASK write does not change what a flush operation waits for.
   * - A write to a set in which a miss waits for a way
     - For each such miss woken ahead of it, every WR, SC, CAS, AMO, partial
       DMA write and scrub, of any set, can be held for up to 9 cycles before
       it enters the pipeline, and requests queued behind it wait with it. The hit
       latency figure does not cover a direct read accepted behind such a
       write.
   * - A write that would open a transaction on a line in a way held for
       a waiting miss
     - The write waits while any miss holds the way, then is performed as
       a hit, or as a miss when the line was evicted meanwhile. Requests to
       the line accepted after it, reads included, are performed after it. A
       read of the line accepted before the write is not held back, since a
       read locks no way.

Sizing the masks
----------------

A class whose mask holds fewer ways than the lines its requesters use in one
set thrashes within its ways. Each of its misses in that set evicts another of
its own lines, although ways of other classes may be free. The slice stays
correct, but the class's hit rate drops, and its misses to one set are
served one fill per way at a time. The latency bound of the Performance
section is specified for a class with at most 8 of its misses outstanding
per way of its mask in one set, which the contention test respects. A miss
beyond that waits one fill time (up to the memory latency plus the victim's
write-back or invalidation) for each miss ahead of it in its class and set.

Reservations die with their line, so LL/SC shares the risk. If the L1s of a
class together keep more lines of one set between their LLs and SCs than the
class has ways, each LL can evict another L1's reserved line, and the SCs can
fail every time. Software should give a class at least as many ways as the
lines that all its concurrent critical sections touch in one set. Below that,
LL/SC forward progress is not guaranteed.

Reset
=====

A reset empties the slice. Every line becomes invalid, every directory entry
empty, every table and the reservation table empty, the epoch 0 and every
register its reset value. After ``i_rst_n`` rises the slice clears its tag
and directory arrays, which takes 256 cycles plus a few. STATUS.READY is set
when the clear is done.

In every cycle in which ``i_rst_n`` is low, and during the array clear,
``o_dreq_ready``, ``o_cack_ready`` and ``o_clnup_ready`` are low, and
``o_drsp_valid``, ``o_creq_valid`` and every AXI valid are low. So are
``o_dma_awready``, ``o_dma_wready``, ``o_dma_arready``, ``o_dma_bvalid`` and
``o_dma_rvalid``, and the DMA port takes no transfer until the clear is
done. ``o_dma_arready`` and ``o_dma_awready`` rise in the first cycle after
the clear, together with ``o_cack_ready`` and ``o_clnup_ready``, and
``o_dreq_ready`` rises one cycle later. This holds
from the first cycle of reset, before any register has been reset, so no
port accepts a transfer while the logic behind it is in reset.
``o_axi_rready``, ``o_axi_bready`` and ``o_apb_pready`` are low in every
cycle in which ``i_rst_n`` is low. A transfer offered in the first cycle
after the clear is accepted normally. The APB port works from the first
cycle after reset, during the array clear included.

Data in the slice is lost by a reset, dirty lines included. A slice reset is
only meaningful together with a reset of every L1 (every line Invalid,
nothing outstanding, recorded epochs cleared), of the five networks (no flit
in flight), of the memory side's outstanding AXI transactions, and of the
DMA interconnect's outstanding transactions to the slice. Memory
contents may stay.

Performance
===========

These figures are the specification's targets. They are measured by the
tests named in the test plan and are not claimed here as met.

.. list-table:: Performance targets
   :header-rows: 1
   :widths: 45 55

   * - Figure
     - Target
   * - Clock
     - 533 MHz in the ASAP7 reference flow, slow and fast corners.
   * - Hit latency
     - First ``DRSP_LINE`` beat offered within 8 cycles of the request's
       acceptance, with ``i_drsp_ready`` high and no completions pending.
   * - Hit bandwidth
     - An all-hit RD stream from eight L1s, with ``i_drsp_ready`` high,
       keeps at least 90% of the direct-response cycles carrying a beat in
       steady state.
   * - Outstanding misses
     - 24.
   * - Miss throughput
     - 0.25 lines per cycle in steady state, with every victim dirty, AXI
       ready always high, and memory that returns each read burst whole
       (four beats in consecutive cycles) 80 cycles after its AR and each B
       80 cycles after the last W beat.
   * - Write acknowledgment
     - ``DRSP_WACK`` (or the SC or atomic answer) is offered at most 4
       cycles after the handshake of the last coherence ack, or of the last
       cleanup that an open INVAL or BCAST_INVAL counts. A cleanup whose
       handshake came before its invalidation's first flit was sent may be
       counted in the pipeline instead, which it reaches 5 cycles after the
       handshake. The answer is then offered at most 9 cycles after that
       handshake, plus the cycles in which the pipeline gives way to other
       operations as `Ports`_ lists them: up to 5 cycles after each
       read-modify-write of the line that enters the pipeline (the
       invalidation's own write included), one cycle for each cleanup queued
       ahead and one for every four of those, and, after each RLAST on the
       AXI port, one cycle for the fill and one for each request that takes
       its turn with the miss tracker entry the fill frees. The number of
       such requests is free. These bounds hold while ``i_drsp_ready`` is
       high.
   * - Latency bound
     - No request over 4,000 cycles in the contention test, with network
       hops up to 64 cycles and DRAM latency up to 200 cycles. A request's
       cycles count from the cycle the L1 sends the request to the cycle
       the last flit of its answer reaches the L1, network hops included.
   * - DMA read bandwidth, hits
     - Line reads (INCR of four 16-byte beats from a line's start) with one
       ARID, every line present, ``i_dma_rready`` high: at least 90% of the
       cycles carry an R beat in steady state.
   * - DMA read throughput, misses
     - The same reads with every line missing: at least 0.2 lines per
       cycle, with the memory of the miss throughput figure.
   * - DMA write throughput, hits
     - Line writes (INCR of four 16-byte beats, every strobe set) to present
       lines without copies, ``i_dma_bready`` high, AW and W offered
       independently: at least 0.15 lines per cycle with one AWID, and at
       least 90% of the cycles carrying a W beat with four AWIDs.
   * - DMA write throughput, misses
     - The same writes with four AWIDs to lines not in the slice: at least
       0.2 lines per cycle, with no AXI read issued for them.
   * - Latency bound beside DMA
     - The contention test (12 L1s with 200 random operations each, half
       of them writes, on 22 hot lines, 4 in one set and 18 in another,
       threshold 2, with the hop and DRAM latencies of the latency bound)
       is run again with a DMA master added. It uses ARIDs 0
       and 1 and AWIDs 0 and 1, with at most two bursts outstanding per ID,
       and sends line reads, line writes with every strobe set and partial
       writes (one 16-byte beat, every strobe set) in equal parts, to lines
       chosen at random among the hot lines, for as long as the L1 programs
       run. ``i_dma_rready`` and ``i_dma_bready`` are high. No L1 request
       takes over 4,000 cycles, and no DMA burst takes over 4,000 cycles
       from its AR or AW handshake to its last R beat or its B.
   * - Direct traffic beside DMA
     - With any of the DMA streams above running, or partial DMA writes of
       any AWIDs, the hit latency figure holds for a direct read that has
       no other direct operation ahead of it.
   * - Targets with way partitioning
     - Every figure above holds for any class maps and masks, apart from
       the thrash within a class that the section Way partitioning
       describes. With four classes on disjoint masks, the hit latency and
       the miss throughput figures are unchanged.
   * - Isolation
     - Class A (four L1s) with ways 0 to 3 and a working set of four lines
       in each of several sets, class B (eight L1s and the DMA port on its
       IDs) with ways 4 to 15 streaming misses over the same sets: after the
       first pass over its working set class A takes no miss, and every
       victim lies in its own class's mask.
   * - Latency bound with a one-way class
     - The contention test, with one class limited to one way beside
       others, and again with a stream of AMOs to a line in that way: no
       request over 4,000 cycles.
