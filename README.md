# Felling-L2

Felling-L2 is one slice of a shared, inclusive L2 cache for a many-core chip: 256 KiB, 16 ways, the home of one
line-interleaved share of memory, with a distributed directory for 512 write-through L1 caches. A write updates the
registered copies by multicast while a line has few sharers and switches to a counted broadcast invalidation above a
run-time threshold. Misses go to memory over a 128-bit AXI4 master port, DMA engines read and write the slice's lines
coherently over a 128-bit AXI4 slave port, and software configures the slice over APB4. Software can also limit the
ways that each of four requester classes may fill, so that streaming or DMA traffic does not evict the working set of
latency-critical cores.

```
            direct req     cleanup   coherence ack
                |             |            |
                v             v            v
          +-------------+   +------------------+
          |  ingress    |<--| ack and cleanup  |
          | wait buffer |   |      sink        |
          | scrub queue |   +--------+---------+
          +------+------+            | decrements
                 | P0                v
   +-------------------------+  +-------------------+   +-----------------+
   | pipeline P0..P3         |->| coherence table   |-->| coherence       |--> coherence req
   | tag + directory arrays  |  | (16 transactions) |   | request engine  |
   | reservation table       |  +---------+---------+   +-----------------+
   +---+-------+-------+-----+            | completions
       |       |       |                  v
       v       v       v              +--------------------+
  +---------+ +------+ +-----------+  | response formatter |--> direct rsp
  | data    | | miss | | write-back|  +--------------------+
  | array   | | trk. | |  buffer   |
  | SECDED  | +--+---+ +-----+-----+
  | merge + |    |  AR/R     | AW/W/B        +-----------+
  | atomic  |    +-----+-----+               | registers |<-- APB4, --> irq
  | ALU     |          v                     +-----------+
  +----+----+        AXI4
       | read buffer beats, write buffer rows
  +----+-----------------------------+
  | DMA read side   | DMA write side |<--> AXI4 slave (DMA)
  | 32-line buffer  | 8-line buffer  |--> DMA_RD and DMA_WR offers to the ingress
  +----------------------------------+
```

## Features

Built and wired into the top (the Felling-L2 slice interface document in doc/ gives the behaviour at the ports):

- 256 sets of 16 ways, 64-byte lines, 40-bit physical addresses, tree pseudo-LRU that skips locked ways.
- Directory entry per line: 10-bit registration count, mode bit and four 9-bit L1 pointers, with parity.
- Multicast UPDATE to the pointers up to a threshold of 1 to 4 sharers, counted broadcast invalidation above it.
- 24 outstanding misses with merged readers, an 8-line write-back buffer and a 28-entry pending-write list. A
  25-place wait buffer holds the writes that wait for their fills, and the data array's write slot is kept only
  for a pass that writes, so write misses reach the same rate as read misses.
- A 16-entry coherence table; the write acknowledgment leaves when the last answer is counted.
- LL/SC with a 32-entry reservation table, compare-and-swap and the RISC-V AMOs on 32 and 64 bits, executed in an
  ALU stage of the data path at the pipeline rate.
- SECDED per 64-bit word, corrected words scrubbed through a four-entry scrub queue, poison carried to memory on the
  AXI user signals.
- A directory parity error starts a FULL_INVAL of the line, one at a time, with an 8-bit epoch on every line response.
- Way partitioning by requester class: a 2-bit class per L1 and per DMA ARID and AWID, a WAY_MASK per class of the
  four that limits the ways its misses and installs may fill, and a saturating miss count per class. Lookups are not
  limited. A released way is held for the oldest waiting miss of its set whose mask holds it. A write that would open
  a coherence transaction on a line in a held way waits until the miss has taken the way, and a woken way waiter
  waits at most nine cycles at P0 for its set's write passes while new read-modify-writes are held, so neither a
  stream of atomics nor a stream of writes to a shared line in a small mask keeps the miss waiting.
- An I/O-coherent AXI4 DMA slave port with 4-bit IDs for bursts inside one line (INCR and FIXED, WRAP of 2 to 16
  beats, 1 to 16 bytes a beat). A DMA read registers no sharer and is served as a hit or through the miss path, up to
  four DMA reads on one miss. A DMA write invalidates every L1 copy before its B, so a B means the write is visible to
  every L1, and a whole-line write that misses installs the line without reading memory. R keeps per-ARID order and
  writes keep per-AWID order, through a 32-line read buffer and an 8-line write buffer. Bursts to another slice's line
  get DECERR and bursts that leave their line SLVERR, both counted in DMA_ERR_COUNT with the first address captured.
  A DMA offer enters the pipeline within 159 cycles, and one that has waited 32 cycles closes the direct request port
  and goes ahead of woken waiters until it has entered.
- Flush by address range or whole slice, ECC log by byte address, error counters and interrupt in the APB register
  block. A flush operation keeps its way out of victim choice while it waits, so it waits for at most one fill
  however many misses reach its set. A way that a flush operation keeps is held for no request until the operation
  leaves, and a woken flush operation replays ahead of woken requests, so no waiter of its set keeps it out of the
  pipeline. FLUSH_CTRL and the range registers ignore writes while a flush runs. A flush is done once the walk is over, its invalidations have completed and the
  write-backs it waits for have their B: those in the slice at START and those of lines in range begun while the walk
  runs. Misses that go on after the walk do not hold it.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog of the slice, one module per file; `fel_l2.f` lists the synthesizable design, `macros_sim.f` the simulation models of the SRAM macros |
| rtl/include/ | C register header for software |
| dv/ | top-level testbench, reference model, test lists, unit testbenches, formal harness (dv/formal/) and mutant table |
| doc/ | interface specification, design description, design review, test plan, protocol models |
| model/ | protocol models for the rumur model checker |
| syn/ | timing constraints, and the layout configuration and its scripts (syn/pnr/) |
| tools/ | everything specific to the team's simulator and synthesis tools |
| scripts/ | test runner, open-simulator wrapper, coverage summary, mutant draw and run, layout figures |

## Running the checks

The test command, also run by CI:

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator (-Wall) and slang on the design. `make elab` reads the whole design with synthesis and
refuses latches, combinational loops, undriven and multiply driven nets. `make test` runs the unit testbenches and the
top-level tests on fixed seeds in the team simulator, and eight of them again from a random register state.
`make coverage` runs every unit and top-level test in Verilator and fails below 90% of RTL lines or branches (every
exclusion is in dv/coverage_waivers.txt with its reason). `make formal` runs the SymbiYosys jobs of dv/formal/ at three
L1s and two sets of two ways. `make mutants` runs every deliberate one-line fault of dv/mutants/table.tsv against its
test. `make test-open` runs the unit testbenches and a subset of the top-level tests in Verilator without coverage.
`make model`, `make synth`, `make pnr` (synthesis, layout at both corners, the equivalence check of the routed
netlist and the gate-level test) and `make mutant-equivalence` (the proofs of the surviving mutants listed as
equivalent) run outside CI. The README in tools/ names the tools behind each target. The CI run on a
clean clone with an empty HOME on 8 cores (commit bf271dc, lint, elab, test, coverage, formal and mutants) took 25.3
minutes.

## Measured results

Figures from `make test` (top-level tests on fixed seeds; the test that printed each figure is named), `make coverage`,
`make formal`, `make mutants`, and from `make synth` and `make model`, which run outside CI. A figure is the
specification's target only where the last column says so.

| Figure | Measured | Specification | Target |
|---|---|---|---|
| Hit, first beat after acceptance (test_hit_latency) | 6 cycles | at most 8 | met |
| All-hit read stream from eight L1s, response beats busy (test_hit_stream_bandwidth) | 100% | at least 90% | met |
| Misses in flight, 80-cycle memory, read misses (test_miss_throughput) | peak 24 | 24 | met |
| Lines per cycle, 80-cycle memory returning whole bursts, dirty victims, read misses (test_miss_throughput, seed 9) | 0.250 over the steady middle half of 2,048 lines | 0.25 | met |
| Misses in flight and lines per cycle, the same memory, one-flit writes that all miss with dirty victims, twelve L1s (test_write_miss_throughput, seed 98) | peak 24, 0.250 over the steady middle half of 2,048 lines, four P0 passes per line, 24.1 of 25 wait places in use | 24, 0.25 | met |
| Lines per cycle, 80-cycle memory with interleaved R beats (test_miss_throughput, seed 81) | 0.249 | not specified | |
| Lines per cycle, 200-cycle memory (test_miss_throughput, seed 10) | 0.114 | not specified | |
| Miss entry lifetime, whole bursts (test_miss_throughput, seed 9) | AR 0, first R 86.1, last R 3.0, free 3.0, next allocation 4.0 cycles | | |
| Write ack after the handshake of the last UPDATE ack or of the last cleanup that a BCAST_INVAL counts, both modes at thresholds 1 to 4, no other completion in between (test_message_counts, test_crossing_cleanup_latency) | 3 cycles | at most 4 | met |
| Write ack after its own last answer in random traffic at threshold 4 (test_write_ack_latency) | at most 4 cycles over 510 UPDATE writes and over 67 broadcast writes, up to two completions in a window | at most 4 | met |
| Write acks of two writes whose last answers, an UPDATE ack and a counted cleanup, are taken in one cycle (test_write_ack_pair) | 3 and 4 cycles (3 of 34 rounds had both in one cycle) | at most 4 | met |
| Write acks of four writes whose last answers are taken two in one cycle and two in the next (test_write_ack_burst, a known issue) | 3, 4, 4 and 5 cycles in each of the 3 rounds that met the pattern | at most 4 | not met |
| Write ack after a cleanup counted in the pipeline, broadcast mode (test_crossing_cleanup_latency) | 13 cycles after the cleanup's handshake, 3 after its P2 | at most 9 after the cleanup's handshake, plus the cycles in which the pipeline gives way to other operations as the interface specification's section Ports lists them | met, checked as at most 4 after its P2 |
| Worst request, contention test with 64-cycle hops and 200-cycle memory (test_contention_latency) | 574 cycles | at most 4,000 | met |
| DMA line reads, one ARID, all hit, R beats busy (test_dma_read_hit_bandwidth) | 100% | at least 90% | met |
| DMA line reads, one ARID, all miss, 80-cycle memory (test_dma_read_miss_throughput) | 0.250 lines per cycle, 24 misses in flight | at least 0.2 | met |
| DMA line writes hitting lines without copies, one AWID (test_dma_write_hit_throughput, seed 142) | 0.200 lines per cycle | at least 0.15 | met |
| DMA line writes hitting lines without copies, four AWIDs, W beats busy (test_dma_write_hit_throughput, seed 143) | 100% | at least 90% | met |
| DMA line writes all missing, four AWIDs (test_dma_write_miss_throughput) | 0.250 lines per cycle, no memory read | at least 0.2, no AR | met |
| L1 hit, first beat after acceptance, beside seven kinds of DMA stream (test_dma_hit_latency_beside_stream) | at most 8 cycles (8 beside read misses, write misses, partial writes and mixed traffic) | at most 8 | met |
| Worst request, contention test with a DMA master (test_dma_contention_latency, seed 151) | L1 request 534 cycles, DMA read 348 and DMA write 821 cycles | at most 4,000 | met |
| Worst request, contention test with every ARID and AWID kept busy (test_dma_contention_latency, seed 162) | L1 request 524 cycles, DMA read 2,069 and DMA write 1,001 cycles, histograms printed | at most 4,000 | met |
| Longest wait of a DMA offer to enter the pipeline, cleanup floods, woken requests and fills beside saturated offers of both kinds (test_dma_wait_bound, seed 178) | 54 cycles for reads and 55 for writes, seen at the ports | at most 159 | met |
| Scrub of a corrected word that a DMA read met, after the read's last R beat (test_dma_scrub_bound) | at most 10 cycles over seven burst shapes | at most 10 | met |
| L1 stores and AMOADDs beside partial DMA writes, short hops (test_dma_partial_write_cost, seed 171) | stores 10.8% fewer per cycle, AMOADDs 18.2% fewer, write ack at most 3 cycles after the last UPDATE ack | write ack at most 4 | met |
| Isolation: class A (four L1s, ways 0 to 3) beside class B (eight L1s and the DMA port, ways 4 to 15) streaming misses over the same sets (test_partition_isolation) | class A took 32 ways in its first pass and none after it, CLASS_MISS_COUNT agrees, every victim in its class's mask over 3,541 installs | no miss of class A after warm-up | met |
| Hit, first beat after acceptance, four classes on disjoint masks (test_partition_hit_latency) | 6 cycles | at most 8 | met |
| Lines per cycle, 80-cycle memory, four classes on disjoint masks (test_partition_w4_miss_throughput) | 0.250, peak 24 misses | 0.25 | met |
| Worst request, contention test with a one-way class (test_partition_contention_one_way) | 2,138 cycles, histogram printed, at most 5 misses of the class outstanding in one set | at most 4,000 | met |
| Worst request, contention test with a one-way class and an AMO stream to a line in its way (test_partition_contention_amo) | 2,283 cycles, histogram printed | at most 4,000 | met |
| Miss of a one-way class beside 480 AMOs from eight L1s to a line in its way (test_partition_w2_amo_stream, test_partition_write_waiter) | at most 102 cycles | at most 4,000 | met |
| AMOADD to one word from eight L1s (test_amo_rate) | 0.167 per cycle | not specified | |
| AMOADD to eight different lines (test_amo_rate) | 0.474 per cycle | not specified | |
| Ports ready after reset (test_reset_clear) | 259 cycles | not specified | |
| RTL lines and branches covered over every test in Verilator (make coverage) | lines 100.0% (2,045 of 2,045), branches 100.0% (1,076 of 1,076), 33 of 33 counted cover points; four exclusions with their reasons (the SRAM macro models, property declarations and two default arms that cannot run). From the CI run of commit bf271dc | at least 90% | met |
| Deliberate one-line faults killed by their tests (make mutants) | 158 of 164, two waived (M61, a default arm that cannot run, and M147, a change to the class lookup's id register in cycles in which no request waits for it), four proved equivalent (make mutant-equivalence: M124, M126, M131 and M177); 8 on the lines of the completion bypass and the close-order retirement (six drawn, M194 and M195 written on the bypass's own conditions), all killed; M62 retired because its line was rewritten under another name, M175 kept as a comment beside M154, whose fault it repeats. From the CI run of commit bf271dc | 30 drawn, at most two waived | met |
| Clock at the slow corner, full size (make synth, built for a period 100 ps shorter than the clock to leave room for the layout) | 1,876 ps met with 78 ps to spare by the synthesis estimate, latest path u_data.stage_req_r to u_data.result_r (a data lane's atomic ALU into the answer register); 435,694 cells of which 96,869 registers, 485 register bits constant (dead fields of whole command types, the DMA fields of direct requests and of the fill register, and the age-matrix diagonals of the 25 wait slots and the 16 coherence table entries, each group with a comment in the RTL, and six more bits with way partitioning that were not traced one by one). The latest path and its margin move by tens of picoseconds with changes that keep the logic equal, so the margin is not a stable figure | 533 MHz | met by the estimate |
| Clock at the slow corner, synthesis for layout (make pnr, commit 5653bf8) | 1,876 ps met with 78 ps to spare by the synthesis estimate, 435,694 cells of which 96,869 registers | 533 MHz | met by the estimate |
| Layout of the whole slice at WC and BC (make pnr, commit 5653bf8) | completed to GDS, every net routed (0 unrouted nets), 0 router violations, no slew, capacitance or fanout limit violated; 640 s of layout on 5 cores of a machine shared with other runs | every net routed, no router violation | met |
| Worst slack after routing, extracted parasitics (make pnr) | setup +81.4 ps at WC and +451.9 ps at BC, hold +39.5 ps at WC and +10.0 ps at BC, no failing end; by path group in the next table | no negative slack at 1,876 ps | met |
| Clock tree after routing (make pnr) | 96,937 sinks, latency 458.7 to 585.5 ps at WC (mean 561.8 ps, 327.0 ps at BC), worst skew between a launching and a capturing register 152.2 ps; the constraints' port clock latency of 540 ps is 21.8 ps below the WC mean (at most 50 ps allowed) | | |
| Hold buffers inserted by the layout (make pnr) | 5,738 (4,056 after the clock tree, 1,682 after global routing), 5,731 of them in the routed netlist; counted by the register group of their final loads, 3,766 go to output ports, 612 to the data array, 392 to the pipeline, 279 to the coherence table, 114, 104 and 46 to three data banks, 74 to the DMA write buffer and 344 to 18 other groups | | |
| Size after routing (make pnr) | 498,035 standard cells (clock tree and hold buffers included, taps and fillers left out) and 68 macros, 186,765 um2 of cells and macros, 56.8% of a 329,034 um2 core (577.8 um square die) | | |
| Equivalence of the routed netlist with the RTL (make pnr) | equivalent, whole slice, with every unknown of the RTL reference taken as a free input (the reference's only unknowns are the default inputs of eight multiplexers in front of registers that hold their value, which those registers never load), 294 s | equivalent | met |
| Gate-level test of the synthesized netlist from unknown register values (make pnr) | test_hit_latency passed, every control output known after reset | | met |

Timing of the routed slice by path group (`make pnr` on commit 5653bf8, extracted parasitics, 1,876 ps). The ports are timed against a
virtual clock whose latency stands for the tree's mean at WC (the constraints say why), and at BC once more against
the BC tree's mean, the last rows. A path that starts or ends at a macro counts in the macro group only.

| Corner, check | Input to register | Register to register | Register to output | Input to output | Macro |
|---|---|---|---|---|---|
| WC setup | +81.4 ps | +109.3 ps | +441.6 ps | +176.0 ps | +132.6 ps |
| WC hold | +86.4 ps | +39.5 ps | +416.5 ps | +461.6 ps | +98.0 ps |
| BC setup | +489.1 ps | +967.1 ps | +1,095.5 ps | +451.9 ps | +662.0 ps |
| BC hold | +295.8 ps | +10.0 ps | +32.9 ps | +322.2 ps | +26.9 ps |
| BC setup, port clock at the BC tree | +702.1 ps | | +882.4 ps | +451.9 ps | |
| BC hold, port clock at the BC tree | +82.8 ps | | +245.9 ps | +322.2 ps | |

Every group has zero total negative slack and no failing end. The groups hold 29,599 input-to-register ends,
103,491 register-to-register, 765 register-to-output, 16 input-to-output and 32,540 macro ends.

The shared random tests (test_shared_random) print a write-ack figure of up to 6 cycles because their response port
is randomly held not ready, which the 4-cycle bound excludes.

Protocol models (`make model`, run outside CI; the document Protocol and pipeline models says what each leaves out):

| Configuration | States | Time | Result |
|---|---|---|---|
| Message model, 3 L1s, 2 lines, threshold 2, one directory parity fault | 1,154,066 | 66 s | no error, no deadlock |
| Message model, 2 L1s, 2 lines, threshold 1, writes, LL, SC checked against its LL, CAS and AMO, one parity fault | 1,405,739 | 55 s | no error, no deadlock |
| Message model, 3 L1s, 2 lines, threshold 2, writes, CAS, AMO and SC without reservations (every SC succeeds) | 552,323 | 34 s | no error, no deadlock |
| Message model, 2 L1s, 3 lines, threshold 1, two parity faults | 966,732 | 49 s | no error, no deadlock |
| Message model, 3/3/3 with evictions | 2,551,799 | 182 s | no error, no deadlock |
| Message model, 4/2/2 | 836,482 | 74 s | no error, no deadlock |
| Message model, 3/2/2 with a DMA agent, both lines in the slice | 479,116 | 50 s | no error, no deadlock, message passing holds |
| Message model, 3/2/2 with a DMA agent, the flag line homed in a second slice | 453,242 | 44 s | no error, no deadlock, message passing holds |
| Pipeline model, three live requests, way locks by transactions of resident lines, at most two lost ways per waiter (tiny) | 1,763,731 | 163 s | no error, no deadlock, no write asleep in the hold class beside a way free of holds |
| Pipeline model, two live requests, drain check, at most two lost ways per waiter (tiny_drain) | 766,915 | 45 s | no error, no deadlock, drains |
| Pipeline model, two requester classes with masks of one or both ways, masks written while the slice is empty, write passes, two live requests, no write transactions (classes) | 4,660,602 | 268 s | no error, no deadlock, every victim in its mask, every held way owned once, no waiter asleep beside a free way of its mask, at most two lost ways per waiter |
| Pipeline model, two live requests, drain check, write transactions beside 2-edge write passes, at most two lost ways per waiter (updates) | 871,097 | 48 s | no error, no deadlock, drains, no waiter loses its held way to new writes more than twice |

Formal jobs (`make formal`, three L1s, two sets of two ways; the test plan's Formal section gives the environments and
the chain of unit assumptions):

| Job | Result |
|---|---|
| Coherence table with the sink (coh_kind) | proved by k-induction: every ack or cleanup takes exactly one count of the entry it names or is counted as a protocol error, and a transaction retires exactly once, at zero |
| Response formatter (rsp_kind) | proved by k-induction: exactly one last flit for every target of every command and completion |
| Wait buffer (wait_kind) | proved by k-induction: no operation lost or duplicated between its slot and leaving P2, a freed resource wakes a waiter of its class in the next cycle, a flush operation holds no way token and its way is reported kept exactly while it waits; with free class masks and mask writes, every held way has one owner whose class mask holds it, and a lone release or hand-off with an eligible waiter is held by such a waiter in the next cycle; a write parked in the hold class owns no token, waits on the way its outcome named, is woken in the cycle after no slot holds that way and no hand-off carries it, and is not woken while the way is held; a woken flush operation is the replay candidate, and no release or hand-off gives a hold on a way that a flush operation keeps |
| Ingress (ingress_kind) | proved by k-induction: every request taken at the port gets a wait slot exactly once, in order and made of its own flits, and every cleanup taken from the sink enters P0 exactly once, in order and unchanged |
| Ingress issue into P0 with the flush walker (issue_kind) | proved by k-induction: wait slots, operations into P0, fills and response credits in the form the wait buffer, pipeline, miss tracker and formatter proofs take |
| Pipeline P0 to P3 (pipe_kind) | proved by k-induction: one answer in P3 for every request that leaves P2, none for a parked one, every cleanup ends once, and the table opens, response commands, P2 outcomes and miss tracker commands in the form the other unit proofs take; every victim that a miss or install takes lies in the mask its class had at P0 and was not locked, kept or held for another waiter, and every such victim is counted once for its class; no write opens a transaction in a way held for another waiter or in hand-off at its P2 |
| DMA write side (dma_wr_kind) | proved by k-induction: every B answers the oldest unanswered write of its AWID with the response the burst rules give, so each accepted AW gets one B in AW order per AWID; an offer to the ingress is of a write whose W beats are in and whose earlier writes of its AWID have completed; a slot is free exactly when its B is taken and the data unit's read window is over |
| DMA read side (dma_rd_kind) | proved by k-induction: every R beat is the next beat of the oldest read of its ARID with RLAST on the last alone, so every AR gets AxLEN + 1 beats in AR order per ARID; refused bursts carry their error on every beat; a slot is in use exactly from its AR to its last beat |
| Miss tracker and write-back buffer (mshr_kind) | proved by k-induction: every target taken by an allocation or merge is answered exactly once by its entry's fill pass, never after the entry frees, and a fill from a line still in the write-back buffer is copied exactly once |
| Register block (csr_kind) | proved by k-induction: L1_PRESENT stays between 1 and the L1 count, and RANGE, FLUSH_BASE and FLUSH_LIMIT do not change while FLUSH_BUSY is set, under legal APB transfers |
| Free environment, bounded model check (bmc) | every property holds to depth 14 |
| One line, bounded model check (line_bmc) | every property holds to depth 24, which reaches a fill in P3 |
| Fixed story (two reads, a write, an UPDATE ack, a cleanup), bounded model check | every property holds to depth 44 |
| DMA master beside an L1 read on one line, bounded model check (dma_bmc) | every property holds to depth 20, with the master's R and B checks; an accepted burst first answers after step 20, so accepted bursts are reached only by the cover job |
| DMA cover job (dma_cover) | a refused read and write answered (step 20), an accepted write's B (21) and an accepted read's last beat (26) |
| Cover jobs (slice and units) | every cover point reached, among them a completed fill with its line response, an acked UPDATE with its write ack, a cleanup retiring a registration, an AMOADD that missed, a line response and an INVAL answered after a flush with free timing (flush_cover, step 28), and a retired FULL_INVAL (on the coherence unit only) |

## Release 1.0

Version 1.0 is commit `f7c0613` ("Read every path group of the sign-off report through one function") on main, with
every unit built and wired into the top and every use case of the specification passing its acceptance test. The
annotated tag `v1.0` points at it, so `git push --follow-tags` carries it with the branch, but a clone made without
tags finds the release by this hash. It was released when `make lint elab test coverage formal mutants` had passed
on a clean clone with an empty HOME (`.ci/run`) and `make pnr` had passed on a clean clone at both corners. Up to the
release commit, the commits after the layout's change no file in rtl/, syn/ or tools/, and those after that CI run
change only this README, the test plan, the interface's paragraph on port timing and the layout figures script,
whose output on the release layout is the same.

The commits from `3854e9c` to `3cb6b30` that follow the release change only tests, documents and the layout's
report script: the memory model and three port-level flush tests (test_flush_parked_request,
test_flush_writeback_chain, test_flush_error_b), the message model's SC check with its figures, this README and the
test plan, and the sign-off report script, whose output on the release layout is the same (`git diff --stat
f7c0613 3cb6b30` lists them). A later CI run passed with the flush tests. After them, the protocol error counter's
increment was narrowed to that counter's own width, which changes no count, and the layout figures check the
constraints' port clock latency against the tree.

After those commits main adds the I/O-coherent DMA slave port, the first item of the later work, as one feature with
its specification, model, reviews, RTL, tests, coverage, mutants and layout, then closes its proofs, wait bound and
loose checks, and then adds way partitioning by requester class, the second item, in the same way. The figures in
Measured results are those of the slice with both, and the table below keeps the release's own.

| Figure | Release 1.0 | Specification | Measured by |
|---|---|---|---|
| Hit, first beat after acceptance | 6 cycles | at most 8 | make test |
| All-hit read stream from eight L1s, response beats busy | 100% | at least 90% | make test |
| Misses in flight and lines per cycle, 80-cycle memory, dirty victims | 24, 0.250 | 24, 0.25 | make test |
| Write ack after the last coherence ack | 4 cycles | at most 4 | make test |
| Worst request of the contention test | 489 cycles | at most 4,000 | make test |
| Lines and branches covered | 100.0% and 100.0%, 16 of 16 cover points | at least 90% | make coverage |
| Deliberate one-line faults killed | 98 of 99, one waived | at most two waived | make mutants |
| Exactly-once accounting | proved by k-induction unit by unit, slice bounded (see Known issues) | | make formal |
| Protocol models | no error and no deadlock in every configuration | | make model |
| Clock after routing, WC and BC | 533 MHz met, worst setup +155.6 ps, worst hold +7.0 ps | 533 MHz | make pnr |
| Routed layout | 0 router violations, 0 unrouted nets, routed netlist equivalent to the RTL | | make pnr |

The known issues below are those of the release and of the slice as it stands now. None of them is a data
corruption or a hang: they are checks run
short of the whole slice (formal chain, model sizes, DRC and LVS), gaps in the tests, and notes on how the figures
were taken.

## Known issues

Targets and checks not met:

- The write acknowledgment is not always offered within four cycles of the write's last answer. Entries of the
  coherence table retire one a cycle and the response port sends one completion a cycle, the first 3 cycles after its
  answer, so a write is late when more than n + 1 table entries become ready in n consecutive cycles. The ack and
  cleanup ports can close two entries a cycle. test_write_ack_burst (four writes whose last answers come two in one
  cycle and two in the next) answers the fourth after 5 cycles and fails. By the design document's reasoning, 16
  writes completed from the ports in eight cycles would answer the last after 11 cycles; no test drives that. Two
  writes completed in one cycle (test_write_ack_pair) and the random traffic of test_write_ack_latency meet the 4
  cycles.
- No DRC or LVS beyond the router's own check was run on the layout. The layout figures come from one run of make pnr
  on 5 cores on a worktree of commit 5653bf8.
- The constraints' port clock latency (540 ps) stands for the clock tree's mean at WC, and the layout figures fail
  when the two are more than 50 ps apart. The tree's mean moves by tens of picoseconds between layouts of the same RTL
  and falls as the latency that the constraints give rises. Three layouts of the present RTL built means of 580.0,
  516.1 and 561.8 ps with 490, 580 and 540 ps, and the first two missed the window by 90.0 and 63.9 ps while meeting
  every timing group. So the window is narrow and a layout can miss it with no change to the RTL.
- The port clock keeps the slow corner's latency at both corners, which is pessimistic for output hold and
  optimistic for input hold at BC, where the tree is about 40% shallower. The sign-off report therefore times the
  ports at BC a second time with the port clock at the BC tree's mean, and both timings must pass. The worst input
  path has +81.4 ps of WC setup left.
- The estimated clock wires of global routing are slower than the routed ones, and an output's hold at BC depends on
  the tree's absolute latency, so output hold at BC shrinks between the estimate and the extracted layout. The layout
  therefore repairs hold after the clock tree with 80 ps more uncertainty from the slice clock to the port clock. For
  the repair after global routing it times the ports against the mean WC latency that the clock tree step estimates
  and lowers that uncertainty by the same amount, so the outputs' hold is checked as before and the inputs are checked
  against the tree they will see. Both are taken back before detailed routing.
- The worst register-to-register hold slack at BC is +10.0 ps, and no hold margin was kept there beyond the repair's
  own zero. The higher port clock latency of the present constraints puts 3,766 hold buffers on the output ports,
  where a layout of the same RTL with 490 ps put 2,308.
- At BC the timer passes over one A-to-Y timing group of each XOR2 and XNOR2 cell, which the fast Liberty has and
  the slow one lacks. What this leaves out of the BC figures was not checked.
- The gate-level test runs on the synthesized netlist only. In a gate-level run the testbench skips its backdoor
  directory check and its probes inside the slice, and the tests that need them stop with a fatal error.
- Formal: the exactly-once accounting is proved without a bound unit by unit (coherence table with sink, ingress,
  wait buffer, pipeline, miss tracker with write-back buffer, response formatter), but not on the whole slice. The
  claim for the slice rests on the test plan's chain of assumptions, which names for every input assumption of these
  proofs the unit and job that prove it. Five assumptions that the accounting needs are not proved and are checked
  only by the bounded slice jobs (14, 24 and 44 steps) and in simulation: a table open for a line with no open entry,
  the open counts that come from the directory, and the atomic values and response beats that the data array sends.
  Two links between units are checked the same way only: a cleanup's source and line through the sink's queue, and
  the response command that a fill pass sends for its targets. The miss tracker proof also takes the victim's
  notification and beats without proof (its properties held without them in a trial run) and sees no data. Where two
  unit proofs each take a fact of the other (ingress and pipeline, pipeline and coherence table), the composition is
  argued from the RTL and not proved. abc pdr on the
  coherence unit was undecided after ten minutes. With free timing the free and one-line jobs reach no completed line
  response, and no slice job reaches an eviction with write-back, a BCAST_INVAL answered or a FULL_INVAL. The flush
  job (flush_cover) reaches a line response and an answered INVAL with free timing, on one line with L1 0 alone, and
  checks no assertion. It is fragile: the point is reached only when the solver is asked at step 28 itself, and asked
  from step 27 it had not answered after 10 minutes, so a change to the slice can make it time out. The replay of a
  woken waiter within the specification's bound is asserted in simulation only, because credit backpressure leaves no
  provable bound.
- `make formal` runs its 27 jobs one per core (make's job count, the number of cores by default), the longest first.
  flush_cover took 567 s in the CI run of the release, and dma_bmc took 536 s of wall time on a loaded machine, so
  those two and dma_cover have a 20-minute time-out instead of the others' 10 minutes.
- The models are cut down to fit the specification's five-minute limit on two threads (times from one `make model`
  run, one configuration at a time). Reservations, and with them the check that an SC finds its reservation exactly
  when its LL still stands, run only at two L1s. At 3/2/2 with reservations the atomics model took 475 s, so 3/2/2
  runs atomics with every SC succeeding and checks no clearing rule. Atomics with a parity fault run only at two L1s
  (4,369,738 states in 233 s at three, too close to the limit), the parity fault is not run at 3/3/3 or 4/2/2, those
  two use one-deep coherence channels, and the pipeline model checks that it drains only with two live requests.
  3/3/3 took 182 s, so under heavier load it can reach the limit and fail. The pipeline model's classes configuration
  took 268 s on a lightly loaded machine and was stopped by the limit at a load average near 10. The pipeline model does not include flush
  operations, so the flush wait bound is checked by the RTL's assertions, the unit proof of the wait buffer,
  test_flush_starve_set and test_flush_miss_ahead only.
- A flush waits only for the write-backs that carry the flush-wait bit. The bit is checked against a model in the axi
  unit testbench, where a stand-in drives the walker's mark and tracking, including flushes that end while the miss
  stream keeps the pending-write list full, and test_flush_under_miss_stream runs a range flush under a steady miss
  stream on the whole slice. The walker's mark and tracking outputs have no unit testbench and no drawn mutants. Three
  top-level tests cover them from the ports: test_flush_parked_request parks a request to the range behind a full miss
  tracker while the walk passes its set, test_flush_writeback_chain keeps four write-backs of one line of the range in
  series past the walk's last write-back, and test_flush_error_b answers SLVERR to two write-backs the flush waits for.

- The DMA read buffer (32 lines in four beat banks, 16,640 bits with the poison bits) is built of flip-flops and not
  of SRAM macros, because a fill writes each beat into the rows of up to four DMA reads at once, which a macro's one
  write port cannot take. The write buffer's banks (8 rows of 128 bits each) sit behind the RAM wrapper but are
  below its macro threshold, so they are flip-flops too. Both buffers therefore add about 28,000 registers to the
  slice (make synth), where the plan had them in macros.
- The two DMA units are proved by k-induction on their own (dma_rd_kind, dma_wr_kind), with the ingress and the data
  unit as free environments. Two of those environment assumptions are proved only in part: that P3 opens a coherence
  entry for a DMA write reported without its B, and that the data unit writes each read buffer bank once. Both are
  checked in simulation by assertions. The proofs are safety properties, so that every AW gets its B and every
  complete read starts on R follows from their invariants and is not stated as liveness.
- The slice job with a DMA master (dma_bmc) is bounded at 20 steps, where an accepted write's B first comes at step
  21 and an accepted read's last beat at 26. So in the slice job the port checks cover refused bursts, acceptance,
  offers, and DMA operations beside L1 reads in the pipeline, while accepted bursts are covered by the unit proofs,
  the cover job (dma_cover, which reaches both) and simulation. The other slice jobs still tie the DMA port off. The
  pipeline model leaves DMA operations out (the models document says what the message model's DMA agent leaves out).
- Four drawn mutants (M124, M126 and M131, reset values of registered flags of the DMA rules, and M177, the reset
  value of the class lookup's due flag) survive their test and are proved equal to the RTL at every signal but the
  registers they change by `make mutant-equivalence`, which runs Yosys's equivalence passes in seconds each and is
  not part of CI.
- The direct request port opens one cycle after the DMA address channels, the coherence acknowledgment and cleanup
  ports when the array clear ends (the interface document states it).

Weaknesses found by tests or reasoning and not fixed:

- M147 survives its test and is waived: it changes the class lookup's id register only in cycles in which no
  request waits for the lookup, so no test can see it, and Yosys's equivalence passes do not prove it. M148 (the
  second-oldest pick of a second way release in one set) survives seed 1 of the ingress unit test and is run
  against seed 3, which kills it.
- The pipeline model does not hand on a way that is still locked, so it cannot reach the case that the top-level test
  test_partition_hold_write_stream found in the RTL (a way holder woken in the outcome in which it parked for the
  way again lost its hold to nobody, and a write to the shared line in that way opened a new UPDATE at each
  completion). The rule that fixed it, that such a holder keeps its hold, is checked by that test, by
  test_partition_hold_line_order and by the ingress unit testbench's model, and not by the pipeline model or a proof.
- The model's classes configuration writes masks only while the slice is empty and leaves out write transactions,
  three live requests, flush operations and the FULL_INVAL class, to stay within the five-minute limit (mask writes
  at any cycle with the drain check passed 5.2 million states in 600 s and were stopped).
- Every wake-up source reports each lock end on a way, not only its last one, so a hold can land on a way that is
  still locked, for example by an UPDATE that a write opened just before the hold was raised. The holder then
  replays and parks again every few cycles until the lock ends, and each replay stops new read-modify-writes for up
  to nine cycles. A third or later way release in one set in one cycle, or a hand-off in the same cycle as another
  release of its set, wakes the waiters without a hold (the giver of the hand-off among them), and a write to a
  shared line in that way can then open a transaction before them. Such coincidences would have to repeat at every release to keep a miss waiting; no test
  drives them.
- The ingress proof ties the class maps to zero, so the class a request takes at acceptance is checked only by the
  ingress unit test and the top-level tests. The slice formal jobs tie the held ways and masks to their reset values,
  and the wait buffer's unit testbench draws no random masks: only its directed case of a hand-off giver uses a
  one-way mask (the wait buffer proof takes them free).
- The victim check of the top-level tests accepts any mask written up to the cycle in which the tag array shows the
  new line, which is looser than the interface's rule, counted from acceptance.
- A direct read accepted behind a read-modify-write that a woken way waiter holds back can miss the 8-cycle hit
  latency. The interface states this exception.
- A DMA offer enters the pipeline within 159 cycles (the interface's section Entry into the pipeline), which the
  ingress asserts in every simulation. The bound counts from the offer's first cycle, which the ports do not show, so
  test_dma_wait_bound checks the port-visible consequence over every possible offer delay. A DMA operation that has
  parked and been woken keeps the waiters' rules and has no derived bound of its own, and a woken flush operation
  can wait for one urgent DMA offer on top of its nine cycles. The bound was not proved formally, because a bounded
  proof would need more than 160 steps of the ingress.
- A partial DMA write holds every other read-modify-write (L1 writes, atomics, scrubs) out of P0 for two cycles.
  Beside a stream of partial DMA writes with short hops, L1 stores fell from 0.388 to 0.346 a cycle (10.8%) and
  AMOADDs from 0.110 to 0.090 (18.2%), and the contention test's hops hid the cost (test_dma_partial_write_cost).
- The interface's figure for direct traffic beside DMA does not exclude a read of a line that a partial DMA write has
  just entered the pipeline for, which waits out that write's same-line hold and can miss 8 cycles. The hit latency
  figure also does not say that it assumes no maintenance at the end of its patience.
- With every ARID and AWID kept busy, DMA reads of the contention test took up to 2,069 cycles, within the 4,000-cycle
  bound but well above the DMA writes' 1,001, because the read and write turns favour writes under that load.
- The L1 hit latency beside a DMA stream is at the limit of 8 cycles beside read misses, write misses, partial writes
  and mixed traffic, with no cycle to spare.
- The scrub of a corrected word that a DMA read met is rewritten exactly 10 cycles after the read's last R beat in
  the one-beat case, the interface's limit, with no cycle to spare. The flush beside a stream of DMA write misses
  prints its bound and relies on the testbench's watchdog.
- Counted as lines that are neither blank nor comments before a module's checks, every unit is below the 600-line
  guideline except the top level (941 lines, nearly all of them instances and port connections); the largest units
  are the P2 decision (591) and the register block (558). The data unit, the miss tracker, the ingress and its wait
  buffer were split into units of their own and the P2 correction for the operation ahead moved out of the P2
  decision, each proved equal to the unit before by Yosys's equivalence passes.

- The flush wait bound in the interface document is stated in events inside the slice (a flush operation waits for at
  most one fill), so test_flush_starve_set and test_flush_miss_ahead read wait-buffer and pipeline state to check it
  and break on a rename.
- The three port-level flush tests do not fail on the flush-wait mutants M101 and M102 on their own, whose faults only
  the RTL's assertions catch there (the axi unit test kills both), and test_flush_parked_request reads the walk's
  progress from the order of write-backs at the AXI port, taking the walk to go through the sets in ascending order,
  which the interface document does not state.
- test_flush_miss_ahead never met a line that a miss filled before the flush operation of its way came (0 on its
  three seeds), so that case of the Flush section is not exercised.

- The pipeline model's hand-off passes the giver over unless no other waiter can use the way, and has no rule for a
  hand-off whose other candidate a release of the same cycle took. In the RTL such a giver is woken without a hold,
  which only the ingress unit test's directed case checks.
- A flush operation that waits for the transaction of the line in its way is not put at the head of the line's
  waiters, so it can wait for one transaction more for each request to the line that was accepted before it parked
  there (at most the wait buffer's places less one). The interface states the bound that way.
- While flush operations are woken, each of them replays ahead of woken requests, so a woken request can wait about
  ten cycles for each flush operation woken before it replays. The walk is finite, so the wait is too, but no test
  prints it.
- test_flush_thrash_one_way reaches the livelock that it guards against only for some offsets between the write
  stream and the walk's arrival at the set, so it sweeps the offset over four rounds. A change of timing could let it
  pass without the rule that it checks. The ingress unit test and the wait buffer proof check the rule directly.
- During a write-miss stream at the full rate 24.1 of the wait buffer's 25 places are in use, so a parked read, a
  scrub or a flush operation in the buffer at the same time costs rate. test_write_miss_throughput runs the stream
  alone.
- The check of a write ack after a cleanup counted in the pipeline reads that cleanup's P2 inside the slice and allows
  4 cycles from it. It does not count at the ports the cycles in which the pipeline gives way, so the figure from the
  cleanup's handshake is printed but not checked against the interface's bound.

One run is listed as failing in dv/known_issues.txt, in the open simulator only: test_partition_hold_across_mshr
seed 230 misses its own setup condition (the miss tracker full at the miss's acceptance in two of three rounds) there.
