# Felling-L2

Felling-L2 is one slice of a shared, inclusive L2 cache for a many-core chip: 256 KiB, 16 ways, the home of one
line-interleaved share of memory, with a distributed directory for 512 write-through L1 caches. A write updates the
registered copies by multicast while a line has few sharers and switches to a counted broadcast invalidation above a
run-time threshold. Misses go to memory over a 128-bit AXI4 master port, and software configures the slice over APB4.

```
            direct req     cleanup   coherence ack
                |             |            |
                v             v            v
          +-----------+   +------------------+
          |  ingress  |<--| ack and cleanup  |
          | wait buf  |   |      sink        |
          +-----+-----+   +--------+---------+
                | P0               | decrements
                v                  v
   +------------------------+  +-------------------+   +-----------------+
   | pipeline P0..P3        |->| coherence table   |-->| coherence       |--> coherence req
   | tag + directory arrays |  | (16 transactions) |   | request engine  |
   +---+-------+-------+----+  +---------+---------+   +-----------------+
       |       |       |                 | completions
       v       v       v                 v
  +--------+ +------+ +-------------+  +--------------------+
  |  data  | | miss | | write-back  |  | response formatter |--> direct rsp
  | array  | | trk. | |   buffer    |  +--------------------+
  | SECDED | +--+---+ +------+------+
  +--------+    |  AR/R      | AW/W/B        +-----------+
                +-----+------+               | registers |<-- APB4, --> irq
                      v                      +-----------+
                    AXI4
```

## Features

Specified (the Felling-L2 slice interface document in doc/ gives the behaviour at the ports):

- 256 sets of 16 ways, 64-byte lines, 40-bit physical addresses, tree pseudo-LRU that skips locked ways.
- Directory entry per line: 10-bit registration count, mode bit and four 9-bit L1 pointers, with parity.
- Multicast UPDATE to the pointers up to a threshold of 1 to 4 sharers, counted broadcast invalidation above it.
- 24 outstanding misses with merged readers, an 8-line write-back buffer and a 24-entry pending-write list.
- A 16-entry coherence table; the write acknowledgment leaves when the last answer is counted.
- LL/SC with a 32-entry reservation table, compare-and-swap and the RISC-V AMOs on 32 and 64 bits.
- SECDED per 64-bit word with scrub, poison carried to memory on the AXI user signals.
- Flush by address range or whole slice, ECC log and interrupt in the APB register block.

The known-issues list below says which of these the RTL does not implement yet.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | SystemVerilog of the slice, one module per file; `fel_l2.f` lists the synthesizable design, `macros_sim.f` the simulation models of the SRAM macros |
| rtl/include/ | C register header for software |
| dv/ | top-level testbench, reference model, test list and unit testbenches |
| doc/ | interface specification, design description, design review, test plan, protocol models |
| model/ | protocol models for the rumur model checker |
| syn/ | synthesis constraints |
| tools/ | everything specific to the team's simulator and synthesis tools |
| scripts/ | test runner |

## Running the checks

The test command, also run by CI:

```
make lint elab test mutants
```

`make lint` runs Verilator (-Wall) and slang on the design, `make elab` reads the whole design with synthesis and
refuses latches, combinational loops, undriven and multiply driven nets, and `make test` runs the unit testbenches and
the top-level tests on fixed seeds. `make model` runs the protocol models outside CI. The README in tools/ names the tools
behind each target.

## Measured results

Figures from `make test` (top-level tests on fixed seeds; the test that printed each figure is named) and from
`make synth` and `make model`, which run outside CI. A figure is the specification's target only where the last
column says so.

| Figure | Measured | Specification | Target |
|---|---|---|---|
| Hit, first beat after acceptance (test_hit_latency) | 6 cycles | at most 8 | met |
| All-hit read stream from eight L1s, response beats busy (test_hit_stream_bandwidth) | 100% | at least 90% | met |
| Misses in flight, 80-cycle memory (test_miss_throughput) | peak 24 | 24 | met |
| Lines per cycle, 80-cycle memory, dirty victims (test_miss_throughput) | 0.206 whole run, 0.242 middle half | 0.25 | not met |
| Lines per cycle, 200-cycle memory, dirty victims (test_miss_throughput) | 0.104 whole run, 0.107 middle half | not specified | |
| Lines per cycle, miss tracker and write-back buffer alone (unit test axi) | 0.250 | 0.25 | met by the units |
| Write ack after the last coherence ack (test_write_ack_latency, test_message_counts) | 4 cycles | at most 4 | met |
| Write ack after a crossing cleanup's P2 (test_crossing_cleanup_latency) | 4 cycles after the cleanup | at most 4 after its P2 | met |
| Worst request, contention test with 64-cycle hops and 200-cycle memory (test_contention_latency) | 627 cycles | at most 4,000 | met |
| Ports ready after reset (test_reset_clear) | 259 cycles | not specified | |
| Clock at the slow corner, full size (make synth) | 1,876 ps met by the synthesis estimate, about 186,000 cells | 533 MHz | met before layout; layout not run |
| Message model 3 L1s, 2 lines, threshold 2 (make model) | 1,089,387 states, no error | deadlock free | met |

The shared random tests (test_shared_random) print a write-ack figure of up to 7 cycles because their response port
is randomly held not ready, which the 4-cycle bound excludes. The document Protocol and pipeline models gives the results of the other model
configurations and what each leaves out.

## Known issues

Features not built yet (the Felling-L2 slice interface specifies them):

- Atomics: LL, SC, CAS and the AMOs are answered with `DRSP_ERROR` and `ERR_OPCODE`, and there is no reservation
  table. The tests test_lock_counter, test_amo_cas_ops, test_sc_evicted_reservation, test_sc_fail_own_only,
  test_reservation_table_full, test_poison_writeback (whose atomic part needs them) and the test_shared_random run
  with atomics in its mix fail for this reason.
- FULL_INVAL: a directory parity error is counted and the entry is used as empty, but no FULL_INVAL is sent, so the
  copies registered in a corrupted entry are lost from the directory. This is a known data-coherence hole until the
  FULL_INVAL path is built.
- ECC: words are corrected and poisoned, but corrected words are not scrubbed, and the ECC log reports a location as
  {set, way, beat, word} instead of the byte address. One corrected and one uncorrectable event are reported per cycle.

Targets not met:

- Miss throughput with 80-cycle memory: 0.242 lines per cycle over the middle of test_miss_throughput against 0.25.
  The testbench's memory interleaves the beats of different read bursts, so a line takes about 7.6 cycles to arrive,
  and the fills then queue behind the four-cycle spacing that the single fill read port needs. With bursts returned
  whole, the same RTL reached 0.246 to 0.250 in a trial outside the repository.

Checks not run yet: line and branch coverage, formal proofs, gate-level simulation, layout and equivalence checks
(the release flow). The message model runs 3/3/3 and 4/2/2 and the pipeline model only to a bounded depth. The
top-level testbench builds in Verilator, where smoke, test_hit_latency and test_shared_random were run by hand, but
CI runs it only in the team simulator. ECC and directory parity have no error-injection tests yet, because the
interface gives no injection point.

Tests listed in the known-issues file of dv/ run in `make test` and are reported there, but do not fail it. `make test` also
runs six of the top-level tests with every register of the slice starting from a random value.
