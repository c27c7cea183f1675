// Flush registers written while a flush runs, and flushes beside a class thrashing in its ways

// Range of the register test and the values written over it while the flush is busy. The new
// range is empty (base above limit).
localparam addr_t LOCK_BASE = 40'h05_00ab_cdc0;
localparam addr_t LOCK_LIMIT = 40'h07_0fff_ffc0;
localparam addr_t LOCK_EMPTY_BASE = 40'hff_ffff_ffc0;
localparam addr_t LOCK_EMPTY_LIMIT = 40'h01_0000_0040;
localparam int unsigned LOCK_LINES = 24;
localparam int unsigned LOCK_OUTSIDE_LINES = 8;
localparam int unsigned LOCK_L1S = 6;

// FLUSH_CTRL as read: START reads 0
localparam bit [31:0] CTRL_RANGE = 32'h2;

function automatic bit [31:0] range_lo(addr_t addr);
  return {addr[31:6], 6'd0};
endfunction

function automatic bit [31:0] range_hi(addr_t addr);
  return 32'(addr[39:32]);
endfunction

function automatic bit line_in_range(line_key_t line, addr_t base, addr_t limit);
  return line_addr(line) >= line_addr(base[ADDR_W-1:OFFSET_W]) &&
      line_addr(line) <= line_addr(limit[ADDR_W-1:OFFSET_W]);
endfunction

// STATUS.FLUSH_BUSY, which must still be set at every read of the test
task automatic expect_busy(string when);
  bit [31:0] status;
  apb_read(REG_STATUS, status);
  tb_log::check(status[1], $sformatf("STATUS.FLUSH_BUSY clear %s, before the writes were done", when
                ));
endtask

task automatic expect_flush_registers(bit [31:0] ctrl, addr_t base, addr_t limit, string when);
  apb_expect(REG_FLUSH_CTRL, ctrl, {"FLUSH_CTRL ", when});
  apb_expect(REG_FLUSH_BASE_LO, range_lo(base), {"FLUSH_BASE_LO ", when});
  apb_expect(REG_FLUSH_BASE_HI, range_hi(base), {"FLUSH_BASE_HI ", when});
  apb_expect(REG_FLUSH_LIMIT_LO, range_lo(limit), {"FLUSH_LIMIT_LO ", when});
  apb_expect(REG_FLUSH_LIMIT_HI, range_hi(limit), {"FLUSH_LIMIT_HI ", when});
endtask

// 24 dirty lines of the range with L1 copies, spread over the sets so that the walk reaches most
// of them after the writes below. A range flush is started and then, while FLUSH_BUSY reads 1,
// the four range registers are written with an empty range and FLUSH_CTRL with 0. The whole
// variant starts a whole flush instead, adds eight dirty lines outside the range and writes
// FLUSH_CTRL with RANGE set. Every one of those writes must be ignored until FLUSH_DONE.
task automatic test_flush_regs_locked(bit whole);
  line_list_t lines;
  line_list_t outside;
  line_list_t flushed;
  bit [31:0] ctrl_started = whole ? 32'h0 : CTRL_RANGE;
  bit [31:0] status;
  longint started;
  int unsigned polls = 0;
  int unsigned held = 0;
  start(LOCK_L1S, 4);
  for (int i = 0; i < LOCK_L1S; i++) env.l1s[i].capacity = 16;

  // Lines of the range, and for the whole flush some outside it
  for (int i = 0; i < LOCK_LINES; i++) lines.push_back(pool_line(8 + 10 * i, 'h6000 + 19 * i));
  if (whole)
    for (int i = 0; i < LOCK_OUTSIDE_LINES; i++)
      outside.push_back(pool_line(13 + 29 * i, 'h100 + i));
  foreach (lines[i])
    tb_log::check(line_in_range(lines[i], LOCK_BASE, LOCK_LIMIT), $sformatf(
                  "line %h of the test lies outside the flush range", lines[i]));
  foreach (outside[i])
    tb_log::check(!line_in_range(outside[i], LOCK_BASE, LOCK_LIMIT), $sformatf(
                  "line %h meant to lie outside the range lies in it", outside[i]));
  flushed = lines;
  foreach (outside[i]) flushed.push_back(outside[i]);

  // Dirty lines with one or two copies, written again over the copies
  foreach (flushed[i]) begin
    env.l1s[i%LOCK_L1S].workload.push_back(random_store(flushed[i], 50));
    run_programs();
    env.l1s[(i+1)%LOCK_L1S].workload.push_back(load_op(flushed[i], 0));
    if (i % 2 == 0) env.l1s[(i+2)%LOCK_L1S].workload.push_back(load_op(flushed[i], 1));
    run_programs();
    env.l1s[(i+3)%LOCK_L1S].workload.push_back(random_store(flushed[i], 50));
  end
  run_programs();
  foreach (flushed[i]) if (holder_count(flushed[i]) != 0) held++;
  tb_log::check(held == flushed.size(), $sformatf(
                "%0d of %0d lines have an L1 copy at START", held, flushed.size()));

  write_flush_range(LOCK_BASE, LOCK_LIMIT);
  expect_flush_registers(32'h0, LOCK_BASE, LOCK_LIMIT, "before START");
  apb_write(REG_IRQ_STATUS, '1);
  if (tb_log::errors != 0) return;

  // START, then the writes, each between two reads of FLUSH_BUSY
  apb_write(REG_FLUSH_CTRL, whole ? 32'h1 : 32'h3);
  started = env.now;
  expect_busy("right after START");
  apb_write(REG_FLUSH_BASE_LO, range_lo(LOCK_EMPTY_BASE));
  expect_busy("after the FLUSH_BASE_LO write");
  apb_write(REG_FLUSH_BASE_HI, range_hi(LOCK_EMPTY_BASE));
  expect_busy("after the FLUSH_BASE_HI write");
  apb_write(REG_FLUSH_LIMIT_LO, range_lo(LOCK_EMPTY_LIMIT));
  expect_busy("after the FLUSH_LIMIT_LO write");
  apb_write(REG_FLUSH_LIMIT_HI, range_hi(LOCK_EMPTY_LIMIT));
  expect_busy("after the FLUSH_LIMIT_HI write");
  apb_write(REG_FLUSH_CTRL, whole ? CTRL_RANGE : 32'h0);
  expect_busy("after the FLUSH_CTRL write");
  $display("%0d flush registers written while busy, %0d cycles after START", env.now,
           env.now - started);

  // The registers keep the values of START until FLUSH_DONE
  status = 32'h2;
  while (status[1] && env.now - started < 100000 && tb_log::errors == 0) begin
    expect_flush_registers(ctrl_started, LOCK_BASE, LOCK_LIMIT, $sformatf(
                           "%0d cycles after START, flush busy", env.now - started));
    apb_read(REG_STATUS, status);
    polls++;
  end
  tb_log::check(!status[1], $sformatf("flush still busy %0d cycles after START", env.now - started
                ));
  if (tb_log::errors != 0) return;
  $display(
      "MEASURED flush with its registers written (%s): FLUSH_DONE seen %0d cycles after START, registers read back %0d times",
      whole ? "whole slice" : "range", env.now - started, polls);
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_FLUSH_DONE], "IRQ_STATUS.FLUSH_DONE not set after the flush");
  tb_log::check(env.dram.writes.size() == 0 && env.dram.responses.size() == 0, $sformatf(
                "FLUSH_BUSY cleared with %0d writes and %0d write responses outstanding",
                env.dram.writes.size(),
                env.dram.responses.size()
                ));

  // Every line of the flush in memory, in no L1 and out of the slice
  held = 0;
  foreach (flushed[i]) if (holder_count(flushed[i]) != 0) held++;
  $display("MEASURED at FLUSH_DONE: %0d of %0d lines still held by an L1", held, flushed.size());
  check_flushed("memory at FLUSH_DONE", flushed);
  foreach (flushed[i]) begin
    way_t way;
    tb_log::check(!backdoor_find(flushed[i], way), $sformatf(
                  "line %h still in way %0d of the slice at FLUSH_DONE", flushed[i], way));
  end
  expect_flush_registers(ctrl_started, LOCK_BASE, LOCK_LIMIT, "after FLUSH_DONE");
  check_not_cached(flushed);
  end_checks();
endtask

// Class 0 fills way 0 alone, and L1 0 writes two lines of set 9 in turn, so each write misses
// and evicts the other line. A whole flush starts right after the first two writes of the
// stream are accepted. Every write must be answered and the flush must end; a hang ends on the
// watchdog.
localparam slice_t THRASH_SLICE = 6'd37;
localparam addr_t THRASH_A = 40'h04_8000_9940;
localparam addr_t THRASH_B = 40'h04_8010_9940;
localparam int unsigned THRASH_SET = 9;
localparam int unsigned THRASH_WRITES = 40;
localparam int unsigned THRASH_MEMORY_LATENCY = 40;
localparam int unsigned THRASH_WATCHDOG = 3000;

// Whether the walk meets the thrash in the state that stops it depends on the flit counts of the
// stream, so the directed test runs a few rounds, each starting its stream a random number of
// cycles after the first write of A
localparam int unsigned THRASH_ROUNDS = 4;
localparam int unsigned THRASH_GAP_MAX = 64;

// Random variant: three L1s on four lines of one set, one round with a one-way class and one
// with a two-way class. The L1s are kept busy while two whole flushes run in each round.
localparam int unsigned THRASH_RANDOM_L1S = 3;
localparam int unsigned THRASH_RANDOM_ROUNDS = 2;
localparam int unsigned THRASH_RANDOM_FLUSHES = 2;
localparam int unsigned THRASH_RANDOM_GAP = 300;
localparam int unsigned THRASH_RANDOM_BATCH = 8;

// Stop flag of the feeding process, a member because a forked process copies the task's locals
bit thrash_feed_stop;

task automatic test_flush_thrash_one_way(bit random_traffic);
  if (random_traffic) flush_thrash_random();
  else flush_thrash_directed();
endtask

task automatic thrash_round(int unsigned round, line_key_t a, line_key_t b);
  tb_op stream[$];
  longint queued;
  longint started;
  longint done_at;
  int unsigned gap = env.rng.below(THRASH_GAP_MAX);
  int unsigned reads_before = reads_of(a) + reads_of(b);
  int unsigned memory_reads;
  int unsigned waited;
  bit [31:0] status;

  // A dirty in way 0
  wait_quiet();
  apb_write(REG_IRQ_STATUS, '1);
  run_op(0, store2_op(a, 0, '1, random_data(), 1, '1, random_data()));
  check_line_way(a, 16'h0001, $sformatf("round %0d first write of A", round));
  if (tb_log::errors != 0) return;
  wait_cycles(gap);

  // The stream. Its first two writes are one flit each, so that they are accepted in the two
  // cycles before the access phase of the FLUSH_CTRL write.
  for (int k = 0; k < THRASH_WRITES; k++) begin
    line_key_t line = k % 2 == 0 ? a : b;
    if (k < 2) stream.push_back(store_op(line, beat_t'(env.rng.below(BEATS)), '1, random_data()));
    else stream.push_back(random_store(line, 50));
  end
  @(negedge clk);
  queued = env.now;
  foreach (stream[k]) env.l1s[0].workload.push_back(stream[k]);
  do @(negedge clk); while (env.now < queued + 2);
  apb_write(REG_FLUSH_CTRL, 32'h1);
  @(negedge clk);
  started = env.apb_write_cycle;
  $display("%0d round %0d: START, stream begun %0d cycles after the first write of A", started,
           round, gap);
  tb_log::check(stream[0].accept_cycle == started - 2 && stream[1].accept_cycle == started - 1,
                $sformatf(
                "round %0d: first WR A accepted at %0d and WR B at %0d, FLUSH_CTRL written at %0d; expected the two cycles before it",
                round,
                stream[0].accept_cycle,
                stream[1].accept_cycle,
                started
                ));

  // Both the writes and the flush must finish
  wait_flush_done(waited, 1);
  done_at = env.now;
  foreach (stream[k]) wait_op(stream[k]);
  if (tb_log::errors != 0) return;
  memory_reads = reads_of(a) + reads_of(b) - reads_before;
  $display(
      "MEASURED thrash round %0d, stream %0d cycles after the first write: %0d writes answered by %0d cycles after START, FLUSH_DONE seen %0d cycles after START, %0d memory reads of A and B",
      round, gap, THRASH_WRITES, last_done(stream) - started, done_at - started, memory_reads);
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_FLUSH_DONE], $sformatf(
                "round %0d: IRQ_STATUS.FLUSH_DONE not set after the flush", round));
endtask

task automatic flush_thrash_directed();
  line_key_t   a = THRASH_A[ADDR_W-1:OFFSET_W];
  line_key_t   b = THRASH_B[ADDR_W-1:OFFSET_W];
  line_list_t  both;
  int unsigned waited;
  cfg.slice_id = THRASH_SLICE;
  slice_id = THRASH_SLICE;
  exact_timing();
  cfg.dram_latency_min = THRASH_MEMORY_LATENCY;
  cfg.dram_latency_max = THRASH_MEMORY_LATENCY;
  cfg.store_buffer_depth = 2;
  cfg.watchdog_cycles = THRASH_WATCHDOG;
  partition_start(1, 4);
  set_way_mask(0, 16'h0001);
  both.push_back(a);
  both.push_back(b);
  foreach (both[i])
    tb_log::check(line_set(both[i]) == THRASH_SET && line_slice(both[i]) == THRASH_SLICE, $sformatf(
                  "line %h not in set %0d of slice %0d", both[i], THRASH_SET, THRASH_SLICE));

  for (int round = 0; round < THRASH_ROUNDS && tb_log::errors == 0; round++)
    thrash_round(round, a, b);
  if (tb_log::errors != 0) return;

  // A quiet whole flush must leave both lines in memory and nowhere else
  wait_quiet();
  apb_write(REG_FLUSH_CTRL, 32'h1);
  wait_flush_done(waited);
  check_flushed("memory after a quiet flush", both);
  check_not_cached(both);
  partition_end_checks();
endtask

function automatic way_mask_t thrash_mask(int unsigned ways);
  int unsigned first = env.rng.below(WAYS);
  way_mask_t   mask = way_mask_t'(1) << first;
  if (ways > 1) mask |= way_mask_t'(1) << ((first + 1 + env.rng.below(WAYS - 1)) % WAYS);
  return mask;
endfunction

task automatic thrash_feed(line_list_t pool);
  while (!thrash_feed_stop && tb_log::errors == 0) begin
    @(negedge clk);
    for (int i = 0; i < THRASH_RANDOM_L1S; i++)
    if (env.l1s[i].workload.size() < THRASH_RANDOM_BATCH)
      random_program(i, THRASH_RANDOM_BATCH, pool, 60, 50);
  end
endtask

task automatic flush_thrash_random();
  line_list_t pool;
  cfg.watchdog_cycles = THRASH_WATCHDOG;
  cfg.store_buffer_depth = 2;
  partition_start(THRASH_RANDOM_L1S, 4);
  for (int t = 1; t <= 4; t++) pool.push_back(pool_line(THRASH_SET, t));

  for (int round = 0; round < THRASH_RANDOM_ROUNDS && tb_log::errors == 0; round++) begin
    way_mask_t mask = thrash_mask(round + 1);
    longint first;
    int unsigned requests_before = env.requests_in;
    int unsigned waited;
    set_way_mask(0, mask);
    first = env.now;

    // Whole flushes back to back while the L1s run
    thrash_feed_stop = 0;
    fork
      thrash_feed(pool);
    join_none
    for (int f = 0; f < THRASH_RANDOM_FLUSHES && tb_log::errors == 0; f++) begin
      int unsigned at_start;
      wait_cycles(env.rng.below(THRASH_RANDOM_GAP));
      apb_write(REG_FLUSH_CTRL, 32'h1);
      at_start = env.requests_in;
      wait_flush_done(waited, 1);
      tb_log::check(env.requests_in > at_start, $sformatf(
                    "round %0d: no request accepted during flush %0d", round, f));
    end
    thrash_feed_stop = 1;
    run_programs();
    if (tb_log::errors != 0) break;
    $display(
        "MEASURED thrash round %0d, mask%s: %0d whole flushes beside %0d requests over %0d cycles",
        round, ways_text(mask), THRASH_RANDOM_FLUSHES, env.requests_in - requests_before,
        env.now - first);

    // A quiet flush leaves the set in memory and nowhere else
    apb_write(REG_FLUSH_CTRL, 32'h1);
    wait_flush_done(waited);
    check_flushed($sformatf("round %0d memory after a quiet flush", round), pool);
  end
  partition_end_checks();
endtask
