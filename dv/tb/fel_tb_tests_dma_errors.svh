// DMA port against data errors, directory parity, flush and reset

// RRESP of every beat of a finished read, against what the test expects
function automatic void expect_rresp(tb_dma_burst read, bit [1:0] expected[$], string step);
  tb_log::check(read.done && read.rresp.size() == expected.size(), $sformatf(
                "%s: %s answered with %0d beats, expected %0d", step, read.describe(),
                read.rresp.size(), expected.size()));
  if (!read.done) return;
  foreach (expected[i])
    if (i < read.rresp.size())
      tb_log::check(read.rresp[i] == expected[i], $sformatf(
                    "%s: %s beat %0d (address %h) RRESP %0d, expected %0d", step, read.describe(),
                    i, read.beat_addr(i), read.rresp[i], expected[i]));
endfunction

function automatic void rresp_list(int unsigned beats, int unsigned error_beat,
                                   output bit [1:0] list[$]);
  list.delete();
  for (int i = 0; i < beats; i++) list.push_back(i == error_beat ? AXI_RESP_SLVERR : AXI_RESP_OKAY);
endfunction

// Uncorrectable and corrected words read by DMA, and memory errors met by a DMA read miss
task automatic test_dma_poison_read();
  line_list_t lines = pool_of_sets(180, 2, 1);
  line_key_t poisoned = lines[0];
  line_key_t corrected = lines[1];
  line_key_t error_line = pool_line(182, 1);
  line_key_t ruser_line = pool_line(183, 1);
  logic [ECC_W-1:0] syndrome;
  bit [1:0] expected[$];
  bit [31:0] count;
  bit [31:0] status;
  tb_dma_burst read;
  int unsigned reads = 0;
  start(2, 4);
  warm_lines(lines);
  apb_write(REG_ECC_CLEAR, 1);

  // Word 5 (beat 2, lanes 8 to 15) uncorrectable: SLVERR on exactly the beats with an active lane
  // in it, and one logged event per read of the line
  inject_uncorrectable(poisoned, 5);
  syndrome = stored_syndrome(poisoned, 5);
  wait_cycles(POISON_SETTLE + 4);
  read = dma_line_read(poisoned, 3);
  dma_run(read);
  reads++;
  rresp_list(BEATS, 2, expected);
  expect_rresp(read, expected, "line read over an uncorrectable word");
  if (read.done) env.cover_hit("DMA read of an uncorrectable word");
  apb_expect(REG_ECC_UNCORR_COUNT, reads, "ECC_UNCORR_COUNT after a DMA read of the word");
  expect_log_address(REG_ECC_UNCORR_ADDR_LO, REG_ECC_UNCORR_ADDR_HI, word_addr(poisoned, 5),
                     "ECC_UNCORR_ADDR after a DMA read");
  apb_expect(REG_ECC_UNCORR_SYND, 32'(syndrome), "ECC_UNCORR_SYND after a DMA read");
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_ECC_UNCORR], "IRQ_STATUS.ECC_UNCORR not set by a DMA read");

  // Two 4-byte beats from 0x2C: the first lies in word 5, the second in word 6
  read = dma_burst(0, line_addr(poisoned) | 'h2C, 2, 2, AXI_BURST_INCR, 4);
  dma_run(read);
  reads++;
  rresp_list(2, 0, expected);
  expect_rresp(read, expected, "narrow read across the uncorrectable word");

  // Lanes 0 to 7 of beat 2 only: the beat carries word 5 but no active lane of it
  read = dma_burst(0, line_addr(poisoned) | 'h20, 2, 2, AXI_BURST_INCR, 5);
  dma_run(read);
  reads++;
  rresp_list(2, 2, expected);
  expect_rresp(read, expected, "narrow read beside the uncorrectable word");

  // WRAP of 8 x 8 bytes from word 5: the critical beat is the poisoned one
  read = dma_burst(0, line_addr(poisoned) | 'h28, 8, 3, AXI_BURST_WRAP, 6);
  dma_run(read);
  reads++;
  rresp_list(8, 0, expected);
  expect_rresp(read, expected, "WRAP read from the uncorrectable word");
  apb_expect(REG_ECC_UNCORR_COUNT, reads, "ECC_UNCORR_COUNT after every DMA read of the line");
  apb_expect(REG_ECC_UNCORR_OVERFLOW, 1, "ECC_UNCORR_OVERFLOW after several events");
  tb_log::check(stored_syndrome(poisoned, 5) != 0,
                "DMA reads rewrote the uncorrectable word clean");

  // A corrected word: OKAY, counted and logged, and scrubbed like the word of an RD
  apb_value(REG_ECC_CORR_COUNT, count);
  inject_correctable(corrected, 2);
  syndrome = stored_syndrome(corrected, 2);
  read = dma_line_read(corrected, 7);
  dma_run(read);
  rresp_list(BEATS, BEATS, expected);
  expect_rresp(read, expected, "line read over a corrected word");
  apb_expect(REG_ECC_CORR_COUNT, count + 1, "ECC_CORR_COUNT after a DMA read");
  expect_log_address(REG_ECC_CORR_ADDR_LO, REG_ECC_CORR_ADDR_HI, word_addr(corrected, 2),
                     "ECC_CORR_ADDR after a DMA read");
  apb_expect(REG_ECC_CORR_SYND, 32'(syndrome), "ECC_CORR_SYND after a DMA read");
  if (read.done) begin
    wait_scrubbed(corrected, 2, read.rdata[1][63:0]);
    run_op(probe, readline_op(corrected));
    apb_expect(REG_ECC_CORR_COUNT, count + 1, "ECC_CORR_COUNT after a read of the scrubbed line");
  end

  // A memory read with SLVERR: every beat of the DMA read that missed answers SLVERR
  apb_write(REG_IRQ_STATUS, '1);
  env.dram.error_lines[error_line] = AXI_RESP_SLVERR;
  read = dma_line_read(error_line, 8);
  dma_run(read);
  env.dram.error_lines.delete(error_line);
  expected.delete();
  repeat (BEATS) expected.push_back(AXI_RESP_SLVERR);
  expect_rresp(read, expected, "line read of a line fetched with SLVERR");
  apb_expect(REG_AXI_RERR_COUNT, 1, "AXI_RERR_COUNT after a DMA read miss with SLVERR");
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_AXI_RERR], "IRQ_STATUS.AXI_RERR not set by a DMA read miss");

  // A whole-line DMA write leaves no poisoned word behind
  dma_run(dma_line_write(error_line, 9));
  read = dma_line_read(error_line, 8);
  dma_run(read);
  rresp_list(BEATS, BEATS, expected);
  expect_rresp(read, expected, "line read after a whole-line write over a poisoned line");

  // A word that memory returns with RUSER set: SLVERR on its beat only
  env.dram.poison[ruser_line] = 8'b0001_0000;
  read = dma_line_read(ruser_line, 10);
  dma_run(read);
  rresp_list(BEATS, 2, expected);
  expect_rresp(read, expected, "line read of a line fetched with word 4 poisoned");
  apb_write(REG_IRQ_STATUS, '1);
  end_checks();
endtask

// Partial DMA writes into an uncorrectable word keep its poison, a write of all 8 bytes clears it
task automatic test_dma_poison_merge();
  line_key_t line = pool_line(186, 1);
  line_key_t missing = pool_line(187, 1);
  tb_dma_burst write;
  tb_dma_burst read;
  bit [1:0] expected[$];
  start(3, 4);
  warm_lines('{line});
  run_op(0, load_op(line, 0));

  // Word 5 lies at 0x28 to 0x2F
  inject_uncorrectable(line, 5);
  wait_cycles(POISON_SETTLE + 4);
  write = dma_burst(1, line_addr(line) | 'h2B, 1, 0, AXI_BURST_INCR, 1);
  dma_run(write);
  read_judged(line, 5, 1, "after a one-byte DMA write");
  read = dma_line_read(line, 2);
  dma_run(read);
  rresp_list(BEATS, 2, expected);
  expect_rresp(read, expected, "DMA read after a one-byte DMA write into the word");

  write = dma_burst(1, line_addr(line) | 'h28, 7, 0, AXI_BURST_INCR, 1);
  dma_run(write);
  read_judged(line, 5, 1, "after a seven-byte DMA write");

  write = dma_line_write(line, 3);
  write.wstrb[2] = 16'h7FFF;
  dma_run(write);
  read_judged(line, 5, 1, "after a line write with one byte of the word not strobed");

  // Two beats of four bytes make one write of the whole word
  write = dma_burst(1, line_addr(line) | 'h28, 2, 2, AXI_BURST_INCR, 4);
  dma_run(write);
  read_judged(line, 5, 0, "after a DMA write of all 8 bytes in two beats");
  read = dma_line_read(line, 2);
  dma_run(read);
  rresp_list(BEATS, BEATS, expected);
  expect_rresp(read, expected, "DMA read after the word was written whole");

  // A whole-line write over a poisoned word, with a copy held
  run_op(1, load_op(line, 1));
  inject_uncorrectable(line, 0);
  wait_cycles(POISON_SETTLE + 4);
  dma_run(dma_line_write(line, 5));
  read_judged(line, 0, 0, "after a whole-line DMA write");
  tb_log::check(holder_count(line) == 0, $sformatf(
                "%0d copies of %h left after the DMA write", holder_count(line), line));

  // A line that memory returns with word 3 poisoned, merged by a partial write of word 2
  env.dram.poison[missing] = 8'b0000_1000;
  write = dma_burst(1, line_addr(missing) | 'h10, 1, 4, AXI_BURST_INCR, 6);
  write.wstrb[0] = 16'h00FF;
  dma_run(write);
  tb_log::check(reads_of(missing) == 1, $sformatf(
                "partial DMA write of a missing line made %0d memory reads, expected 1",
                reads_of(missing)));
  read_judged(missing, 3, 1, "after a partial DMA write beside a word fetched poisoned");
  write = dma_burst(1, line_addr(missing) | 'h18, 1, 3, AXI_BURST_INCR, 6);
  dma_run(write);
  read_judged(missing, 3, 0, "after a DMA write of the whole fetched-poisoned word");
  end_checks();
endtask

// A directory parity error met by DMA reads and writes in both directory modes: one FULL_INVAL,
// every copy gone, the DMA operation performed after it and answered correctly
task automatic test_dma_dir_parity();
  bit [31:0] count_before;
  bit [31:0] epoch;
  bit [31:0] value;
  start(6, 2);
  for (int round = 0; round < 4; round++) begin
    line_key_t line = pool_line(190 + round, 1);
    int unsigned sharers = (round % 2 == 0) ? 2 : 4;
    int unsigned log_start;
    int unsigned full;
    int unsigned other;
    longint closed;
    longint answered;
    tb_dma_burst burst;
    for (int s = 0; s < sharers; s++) run_op(s, load_op(line, s));
    wait_quiet();
    apb_value(REG_DIR_PARITY_COUNT, count_before);
    apb_value(REG_EPOCH, epoch);
    inject_dir_parity(line);
    log_start = env.creq_log.size();
    case (round)
      0, 1: burst = dma_line_read(line, round);
      2: burst = dma_line_write(line, 2);
      default: begin
        burst = dma_burst(1, line_addr(line) | 'h24, 3, 2, AXI_BURST_INCR, 3);
        random_strobes(burst);
      end
    endcase
    dma_run(burst);
    wait_quiet();
    full_invals_since(log_start, line, full, other);
    tb_log::check(full == 1 && other == 0, $sformatf(
                  "round %0d: %s over bad parity with %0d copies sent %0d FULL_INVAL and %0d other messages, expected one FULL_INVAL",
                  round, burst.describe(), sharers, full, other));
    closed = env.line_full_close.exists(line) ? env.line_full_close[line] : -1;
    answered = burst.write ? burst.b_valid_cycle : burst.first_r_valid;
    tb_log::check(closed >= 0 && answered > closed, $sformatf(
                  "round %0d: %s answered at cycle %0d, its FULL_INVAL completed at %0d",
                  round, burst.describe(), answered, closed));
    tb_log::check(holder_count(line) == 0, $sformatf(
                  "round %0d: %0d copies of %h kept through the FULL_INVAL", round,
                  holder_count(line), line));
    apb_expect(REG_DIR_PARITY_COUNT, count_before + 1,
               $sformatf("round %0d DIR_PARITY_COUNT", round));
    apb_expect(REG_EPOCH, epoch + 1, $sformatf("round %0d EPOCH", round));
    apb_read(REG_IRQ_STATUS, value);
    tb_log::check(value[IRQ_DIR_PARITY], $sformatf(
                  "round %0d: IRQ_STATUS.DIR_PARITY not set", round));
    apb_write(REG_IRQ_STATUS, 1 << IRQ_DIR_PARITY);
`ifndef FEL_GATE_LEVEL
    check_directory_backdoor();
`endif

    // A DMA read registers nothing: the next L1 read is the only registration
    dma_read_back(line, 9);
    run_op(5, load_op(line, 2));
  end
  end_checks();
endtask

// Flush of tags 0 to 3 of every set while DMA bursts and L1 programs use other lines of the same
// sets. Lines of the range are written by both before START and not touched after it.
localparam int unsigned FLUSH_DMA_RANGE_TAGS = 4;
localparam int unsigned FLUSH_DMA_BURST_CAP = 8;

bit flush_dma_stop;
int unsigned flush_dma_fresh;

task automatic feed_flush_dma(line_list_t pool);
  while (!flush_dma_stop && tb_log::errors == 0) begin
    tb_dma_burst burst;
    if (env.dma.outstanding() + env.dma.ar_queue.size() + env.dma.aw_queue.size() >=
        FLUSH_DMA_BURST_CAP) begin
      wait_cycles(1);
      continue;
    end
    if (env.rng.chance(25)) begin
      // A whole-line write of a new line installs it and may evict a dirty one
      burst = dma_line_write(pool_line(flush_dma_fresh % SETS, 32 + flush_dma_fresh / SETS),
                             env.rng.below(DMA_IDS));
      flush_dma_fresh += 5;
    end else begin
      burst = random_dma_burst(pool[env.rng.below(pool.size())], env.rng.chance(50),
                               env.rng.below(DMA_IDS));
    end
    dma_feed_log.push_back(burst);
    env.dma.submit(burst);
    wait_cycles(env.rng.below(6));
  end
endtask

task automatic test_dma_flush_under_traffic();
  addr_t base = line_addr(pool_line(0, 0));
  addr_t limit = line_addr(pool_line(SETS - 1, FLUSH_DMA_RANGE_TAGS - 1));
  line_list_t range;
  line_list_t pool;
  tb_dma_burst setup[$];
  tb_axi_write before_start[$];
  longint started;
  longint done_at;
  int unsigned waited;
  int unsigned during = 0;
  int unsigned resident = 0;
  cfg.l1_drop_permille = 2;
  start(6, 2);
  write_flush_range(base, limit);
  for (int s = 0; s < SETS; s += 3) range.push_back(pool_line(s, s % FLUSH_DMA_RANGE_TAGS));
  for (int s = 0; s < SETS; s += 9)
    for (int t = 16; t < 19; t++) pool.push_back(pool_line(s, t));

  // Lines of the range dirty by DMA (whole and partial) and by L1 stores, some with copies
  foreach (range[i]) begin
    case (i % 3)
      0: setup.push_back(dma_line_write(range[i], i % DMA_IDS));
      1: setup.push_back(random_dma_burst(range[i], 1, i % DMA_IDS));
      default: env.l1s[i%6].workload.push_back(random_store(range[i], 30));
    endcase
    if (i % 3 != 2) env.dma.submit(setup[setup.size()-1]);
    if (i % 4 == 0) env.l1s[(i+1)%6].workload.push_back(load_op(range[i], 0));
  end
  dma_wait_all(setup);
  wait_quiet();

  // Traffic outside the range, then START
  for (int i = 0; i < 6; i++) random_program(i, 250, pool, 50, 30);
  dma_feed_log.delete();
  flush_dma_stop = 0;
  flush_dma_fresh = 1;
  fork
    feed_flush_dma(pool);
  join_none
  wait_cycles(1500);
  apb_write(REG_FLUSH_CTRL, 3);
  started = env.now;
  foreach (env.dram.write_log[i])
    if (env.dram.write_log[i].aw_cycle < started) before_start.push_back(env.dram.write_log[i]);
  wait_flush_done(waited, 1);
  done_at = env.now;
  foreach (dma_feed_log[i])
    if (dma_feed_log[i].done && dma_feed_log[i].done_cycle > started &&
        dma_feed_log[i].done_cycle < done_at)
      during++;

  // At FLUSH_DONE: earlier AWs answered, the range in memory, in no L1 and not in the slice
  foreach (before_start[i])
    tb_log::check(before_start[i].b_cycle >= 0 && before_start[i].b_cycle < done_at, $sformatf(
                  "write of line %h with AW at %0d has B at %0d, FLUSH_DONE seen at %0d",
                  before_start[i].line, before_start[i].aw_cycle, before_start[i].b_cycle,
                  done_at));
  check_flushed("memory at FLUSH_DONE beside DMA", range);
`ifndef FEL_GATE_LEVEL
  foreach (range[i]) begin
    way_t way;
    if (backdoor_find(range[i], way)) resident++;
  end
  tb_log::check(resident == 0, $sformatf("%0d lines of the range still in the slice at FLUSH_DONE",
                                         resident));
`endif
  flush_dma_stop = 1;
  wait fork;
  $display(
      "MEASURED flush beside DMA: FLUSH_DONE %0d cycles after START, %0d DMA bursts answered during the flush, %0d range lines checked",
      waited, during, range.size());
  tb_log::check(during >= 20, $sformatf(
                "only %0d DMA bursts answered while the flush ran, expected at least 20", during));
  dma_wait_all(dma_feed_log);
  run_programs();
  check_not_cached(range);
  end_checks();
endtask

// DMA writes to a set whose every way the walk has already written back: the lines they bring
// back stay in the slice, dirty, at FLUSH_DONE. Every way of the set holds a dirty line of the
// range, so their sixteen write-backs after START show at the ports that the walk has passed the
// set. Dirty lines in every other set keep the walk busy after it.
localparam int unsigned WALKED_SET = 160;
localparam int unsigned WALKED_RANGE_TAGS = WAYS;
localparam longint WALKED_LIMIT = 50000;

task automatic test_dma_flush_after_walk();
  addr_t base = line_addr(pool_line(0, 0));
  addr_t limit = line_addr(pool_line(SETS - 1, WALKED_RANGE_TAGS - 1));
  line_list_t markers;
  line_list_t others;
  line_key_t whole_line = pool_line(WALKED_SET, 3);
  line_key_t partial_line = pool_line(WALKED_SET, 5);
  tb_dma_burst whole;
  tb_dma_burst partial;
  tb_dma_burst setup[$];
  tb_dma_burst late[$];
  bit [fel_tb_pkg::LINE_BYTES-1:0] mask;
  line_data_t data;
  longint started;
  longint walked = -1;
  int unsigned waited;
  int unsigned whole_reads;
  int unsigned partial_reads;
  int unsigned stale = 0;
  bit [31:0] status;
  start(2, 4);
  write_flush_range(base, limit);
  for (int t = 0; t < WAYS; t++) markers.push_back(pool_line(WALKED_SET, t));
  for (int s = 0; s < SETS; s += 2) if (s != WALKED_SET) others.push_back(pool_line(s, 1));
  foreach (markers[i]) setup.push_back(dma_line_write(markers[i], i % DMA_IDS));
  foreach (others[i]) setup.push_back(dma_line_write(others[i], i % DMA_IDS));
  foreach (setup[i]) env.dma.submit(setup[i]);
  dma_wait_all(setup);
  wait_quiet();

  apb_write(REG_FLUSH_CTRL, 3);
  started = env.now;
  while (walked < 0 && env.now - started < WALKED_LIMIT && tb_log::errors == 0) begin
    @(posedge clk);
    walked = last_aw_of(markers, started, 1);
  end
  tb_log::check(walked >= 0, $sformatf(
                "the walk did not write back every way of set %0d within %0d cycles", WALKED_SET,
                WALKED_LIMIT));
  if (walked < 0) return;

  // A whole-line write installs its line, a partial one fetches it first
  whole_reads = reads_of(whole_line);
  partial_reads = reads_of(partial_line);
  whole = dma_line_write(whole_line, 1);
  partial = dma_burst(1, line_addr(partial_line) | 'h10, 2, 4, AXI_BURST_INCR, 2);
  late.push_back(whole);
  late.push_back(partial);
  foreach (late[i]) env.dma.submit(late[i]);
  dma_wait_all(late);
  apb_read(REG_STATUS, status);
  tb_log::check(status[1], "flush already done when the DMA writes after the walk were answered");
  while (status[1] && env.now - started < WALKED_LIMIT && tb_log::errors == 0)
    apb_read(REG_STATUS, status);
  waited = env.now - started;
  tb_log::check(!status[1], $sformatf("flush still busy %0d cycles after START", waited));
  $display(
      "MEASURED flush after the walk: set %0d written back %0d cycles after START, DMA writes answered %0d and %0d cycles after START, FLUSH_DONE %0d cycles after START",
      WALKED_SET, walked - started, whole.done_cycle - started, partial.done_cycle - started,
      waited);

  // Both lines still in the slice and dirty: memory lacks the written bytes, and reads of them
  // need no further memory read
  foreach (late[i]) begin
    line_data_t memory = env.dram.peek(late[i].line());
    late[i].write_effect(mask, data);
    for (int b = 0; b < fel_tb_pkg::LINE_BYTES; b++)
      if (mask[b] && memory[8*b+:8] != data[8*b+:8]) begin
        stale++;
        break;
      end
  end
  tb_log::check(stale == 2, $sformatf(
                "%0d of the 2 lines written after the walk passed their set are missing from memory at FLUSH_DONE, expected both (still dirty in the slice)",
                stale));
  dma_read_back(whole_line, 3);
  dma_read_back(partial_line, 3);
  tb_log::check(reads_of(whole_line) == whole_reads && reads_of(partial_line) == partial_reads + 1,
                $sformatf(
                "memory reads after START: %0d of the installed line (expected 0), %0d of the partially written line (expected 1)",
                reads_of(whole_line) - whole_reads, reads_of(partial_line) - partial_reads));
  foreach (markers[i])
    if (markers[i] != whole_line && markers[i] != partial_line) others.push_back(markers[i]);
  check_flushed("memory at FLUSH_DONE", others);
  end_checks();
endtask

// Range flush of tags 0 to 3 of every set beside a stream of whole-line DMA writes of four AWIDs
// to new lines of the odd sets (tags 16 to 47), each evicting a dirty line, so write-backs stay
// pending throughout. The flush must end, and at FLUSH_DONE memory holds the dirty lines of the
// range written before START and no line of the range is left in the slice.
localparam int unsigned WMISS_SETS = SETS / 2;
localparam int unsigned WMISS_FIRST_TAG = 16;
localparam int unsigned WMISS_TAGS = 32;
localparam int unsigned WMISS_RANGE_TAGS = 4;
localparam int unsigned WMISS_DIRTY_TAGS = 2;
localparam int unsigned WMISS_WINDOW_MIN = MISS_WINDOW / 16;

int unsigned wmiss_sent;

task automatic feed_write_miss_stream();
  while (!dma_feed_stop && tb_log::errors == 0) begin
    if (env.dma.aw_queue.size() < 2) begin
      int unsigned n = wmiss_sent++;
      line_key_t line = pool_line(2 * (n % WMISS_SETS) + 1,
                                  WMISS_FIRST_TAG + (n / WMISS_SETS) % WMISS_TAGS);
      dma_feed_log.push_back(dma_line_write(line, n % 4));
      env.dma.submit(dma_feed_log[dma_feed_log.size()-1]);
    end else begin
      wait_cycles(1);
    end
  end
endtask

task automatic test_dma_flush_under_write_miss_stream();
  addr_t base = line_addr(pool_line(0, 0));
  addr_t limit = line_addr(pool_line(SETS - 1, WMISS_RANGE_TAGS - 1));
  line_list_t dirty_lines;
  tb_dma_burst setup[$];
  longint started;
  longint done_at;
  bit [31:0] status;
  int unsigned stream_before;
  int unsigned answered_late = 0;
  int unsigned writes_before;
  int unsigned range_cached = 0;
  dma_stream_setup();
  start(2, 4);
  write_flush_range(base, limit);

  // Stream until every way of the odd sets holds one of its dirty lines
  dma_feed_log.delete();
  dma_feed_stop = 0;
  wmiss_sent = 0;
  fork
    feed_write_miss_stream();
  join_none
  while (wmiss_sent < WAYS * WMISS_SETS && tb_log::errors == 0) wait_cycles(1);

  // Tags 0 and 1 of every set written whole by DMA on AWIDs of their own under the stream
  for (int s = 0; s < SETS; s++)
    for (int t = 0; t < WMISS_DIRTY_TAGS; t++) dirty_lines.push_back(pool_line(s, t));
  foreach (dirty_lines[i]) begin
    setup.push_back(dma_line_write(dirty_lines[i], 4 + i % 4));
    env.dma.submit(setup[i]);
  end
  dma_wait_all(setup, 4 * DMA_WAIT_DEFAULT);

  // Range flush, polled on FLUSH_BUSY
  stream_before = wmiss_sent;
  writes_before = env.dram.writes_done;
  apb_write(REG_FLUSH_CTRL, 3);
  started = env.now;
  apb_read(REG_STATUS, status);
  tb_log::check(status[1], "STATUS.FLUSH_BUSY not set right after START");
  while (status[1] && env.now - started < MISS_FLUSH_WATCHDOG && tb_log::errors == 0)
    apb_read(REG_STATUS, status);
  done_at = env.now;
  tb_log::check(!status[1], $sformatf(
                "flush beside a DMA write-miss stream still busy %0d cycles after START",
                done_at - started));

  // At FLUSH_DONE: the range in memory and not in the slice, with the stream still running
  foreach (dirty_lines[i])
    void'(env.ref_model.check_line("memory at FLUSH_DONE beside a DMA write-miss stream",
                                   dirty_lines[i], env.dram.peek(dirty_lines[i]),
                                   env.dram.peek_poison(dirty_lines[i]), env.now));
`ifndef FEL_GATE_LEVEL
  for (int s = 0; s < SETS; s++)
    for (int w = 0; w < WAYS; w++) begin
      tag_entry_t entry = backdoor_tag(set_t'(s), way_t'(w));
      if (entry.valid === 1'b1 && entry.tag < WMISS_RANGE_TAGS) range_cached++;
    end
`endif
  foreach (dma_feed_log[i])
    if (dma_feed_log[i].done && dma_feed_log[i].done_cycle > done_at - MISS_WINDOW &&
        dma_feed_log[i].done_cycle <= done_at)
      answered_late++;
  dma_feed_stop = 1;
  wait fork;
  $display(
      "MEASURED flush beside a DMA write-miss stream: FLUSH_DONE %0d cycles after START (bound %0d), %0d stream writes sent and %0d AXI writes completed during the flush, %0d stream writes answered in its last %0d cycles, %0d lines of the range in the slice at FLUSH_DONE",
      done_at - started, MISS_FLUSH_BOUND, wmiss_sent - stream_before,
      env.dram.writes_done - writes_before, answered_late, MISS_WINDOW, range_cached);
  tb_log::check(range_cached == 0, $sformatf(
                "%0d lines of the range still in the slice at FLUSH_DONE", range_cached));
  tb_log::check(answered_late >= WMISS_WINDOW_MIN, $sformatf(
                "%0d stream writes answered in the last %0d cycles before FLUSH_DONE, expected at least %0d",
                answered_late, MISS_WINDOW, WMISS_WINDOW_MIN));
  dma_wait_all(dma_feed_log, 4 * DMA_WAIT_DEFAULT);
  end_checks(0);
endtask

// Reset in a cycle with AW, W, AR, R and B all valid and a W burst part sent; after the clear
// every port must work and new bursts be answered correctly
localparam int unsigned RESET_HUNT_LIMIT = 20000;

bit reset_feed_stop;

// Reads of present lines and writes of any shape, two of each queued at all times
task automatic feed_reset_dma(line_list_t hot, line_list_t pool);
  while (!reset_feed_stop && tb_log::errors == 0) begin
    if (env.dma.ar_queue.size() < 2)
      env.dma.submit(dma_line_read(hot[env.rng.below(hot.size())], env.rng.below(DMA_IDS)));
    if (env.dma.aw_queue.size() < 2)
      env.dma.submit(random_dma_burst(pool[env.rng.below(pool.size())], 1,
                                      env.rng.below(DMA_IDS)));
    wait_cycles(1);
  end
endtask

task automatic test_dma_reset_mid_burst();
  line_list_t pool = pool_of_sets(210, 2, 8);
  line_list_t hot = pool_of_sets(212, 2, 4);
  tb_dma_burst after[$];
  bit found = 0;
  bit [31:0] status;
  longint released;
  cfg.l1_drop_permille = 2;
  cfg.dma_rready_percent = 50;
  cfg.dma_bready_percent = 30;
  cfg.dma_gap_percent = 40;
  start(4, 2);
  warm_lines(hot);
  for (int i = 0; i < 4; i++) random_program(i, 300, pool, 40, 30);
  reset_feed_stop = 0;
  fork
    feed_reset_dma(hot, pool);
  join_none

  // Hunt for the cycle; R and B wait often, so both are seen valid
  for (int waited = 0; waited < RESET_HUNT_LIMIT && !found && tb_log::errors == 0; waited++) begin
    @(negedge clk);
    found = drive_q.dma_aw.valid && drive_q.dma_wvalid && drive_q.dma_ar.valid &&
        o_dma_rvalid === 1'b1 && o_dma_bvalid === 1'b1 && env.dma.w_queue.size() != 0 &&
        env.dma.w_queue[0].w_sent != 0;
  end
  reset_feed_stop = 1;
  tb_log::check(found, $sformatf(
                "no cycle with AW, W, AR, R and B all valid and a W burst part sent within %0d cycles:%s",
                RESET_HUNT_LIMIT, env.outstanding_summary()));
  if (!found) return;
  env.cover_hit("reset with every DMA channel in flight");
  $display("reset at cycle %0d with %0d DMA bursts owed and %0d requests owed", env.now,
           env.dma.outstanding(), env.requests.size());

  // Reset falls inside the cycle; the checks of the environment cover the outputs in reset and in
  // the clear
  rst_n = 0;
  wait_cycles(4);
  rst_n <= 1;
  released = env.now + 1;
  apb_read(REG_STATUS, status);
  tb_log::check(status[0] == 0, "STATUS.READY set during the array clear");
  wait_ready();
  $display("MEASURED ports ready %0d cycles after a reset in mid-burst",
           env.ready_cycle - released);
  check_dma_err_registers("after reset");
  apb_expect(REG_ECC_UNCORR_COUNT, 0, "ECC_UNCORR_COUNT after reset");

  // No buffer line is lost to the reset: with RREADY and BREADY low the port takes exactly as
  // many ARs and AWs as it has read and write buffer lines
  configure(2);
  cfg.dma_rready_percent = 0;
  cfg.dma_bready_percent = 0;
  cfg.dma_gap_percent = 0;
  for (int i = 0; i < DMA_RBUF_N + 4; i++) begin
    after.push_back(dma_line_read(hot[i%hot.size()], i % DMA_IDS));
    env.dma.submit(after[after.size()-1]);
  end
  for (int i = 0; i < DMA_WBUF_N + 4; i++) begin
    after.push_back(dma_line_write(pool[i%pool.size()], i % DMA_IDS));
    env.dma.submit(after[after.size()-1]);
  end
  wait_cycles(600);
  begin
    int unsigned reads_taken = 0;
    int unsigned writes_taken = 0;
    foreach (after[i])
      if (after[i].addr_cycle >= 0) begin
        if (after[i].write) writes_taken++;
        else reads_taken++;
      end
    $display("MEASURED after the reset, with RREADY and BREADY low: %0d ARs and %0d AWs taken",
             reads_taken, writes_taken);
    tb_log::check(reads_taken == DMA_RBUF_N && writes_taken == DMA_WBUF_N, $sformatf(
                  "with RREADY and BREADY low after the reset the port took %0d ARs and %0d AWs, expected %0d and %0d (its buffer lines)",
                  reads_taken, writes_taken, DMA_RBUF_N, DMA_WBUF_N));
  end
  cfg.dma_rready_percent = 80;
  cfg.dma_bready_percent = 80;
  cfg.dma_gap_percent = 20;
  dma_wait_all(after);
  after.delete();

  // Every port again, with new bursts of every kind
  for (int i = 0; i < 4; i++) random_program(i, 100, pool, 40, 30);
  for (int i = 0; i < 40; i++) begin
    line_key_t line = i % 2 ? hot[i%hot.size()] : pool[i%pool.size()];
    after.push_back(random_dma_burst(line, env.rng.chance(50), env.rng.below(DMA_IDS)));
    env.dma.submit(after[i]);
  end
  dma_wait_all(after);
  run_programs();
  end_checks();
endtask

// Bursts on every DMA channel offered through the reset and the clear: AR and AW are taken in the
// first cycle after the clear, and R and B answer them correctly
task automatic test_dma_first_cycle_after_clear();
  line_key_t read_line = pool_line(220, 1);
  line_key_t write_line = pool_line(220, 2);
  tb_dma_burst read;
  tb_dma_burst write;
  tb_dma_burst partial;
  tb_op load;
  longint cleared;
  cfg.dma_gap_percent = 0;
  cfg.dma_rready_percent = 100;
  cfg.dma_bready_percent = 100;
  cfg.dma_w_early_percent = 100;
  build_l1s(2);
  @(posedge clk);
  rst_n <= 0;
  wait_cycles(4);

  // Queued in reset, after the models dropped everything
  read = dma_line_read(read_line, 2);
  write = dma_line_write(write_line, 3);
  env.dma.submit(read);
  env.dma.submit(write);
  load = load_op(pool_line(220, 3), 0);
  env.l1s[0].workload.push_back(load);
  rst_n <= 1;

  // The clear ends in the first cycle with a ready on the direct, ack or cleanup port
  for (int waited = 0; waited < SETS + 128 && !env.clear_done; waited++) @(negedge clk);
  cleared = env.now;
  tb_log::check(env.clear_done, "array clear not done after reset");
  wait_ready();
  dma_wait(read);
  dma_wait(write);
  $display(
      "MEASURED first cycle after the clear %0d: AR taken at %0d, AW at %0d, last W beat at %0d, request port ready at %0d, first request at %0d",
      cleared, read.addr_cycle, write.addr_cycle, write.last_w_cycle, env.ready_cycle,
      env.first_accept);
  tb_log::check(read.addr_cycle == cleared, $sformatf(
                "AR offered since reset taken at cycle %0d, the first cycle after the clear is %0d",
                read.addr_cycle, cleared));
  tb_log::check(write.addr_cycle == cleared, $sformatf(
                "AW offered since reset taken at cycle %0d, the first cycle after the clear is %0d",
                write.addr_cycle, cleared));
  wait_op(load);
  configure(4);

  // The written line and a partial write of the read line, read back by DMA and by an L1
  partial = dma_burst(1, line_addr(read_line) | 'h14, 3, 2, AXI_BURST_INCR, 3);
  dma_run(partial);
  dma_read_back(write_line, 2);
  dma_read_back(read_line, 2);
  run_op(1, readline_op(write_line));
  end_checks();
endtask
