// Way partitioning: registers, flush, parity, reset and the latency targets

localparam int unsigned CLASS_MAP_WORDS = 32;
localparam bit [11:0] REG_DIR_PARITY_ADDR_LO = 12'h074;
localparam bit [11:0] REG_DIR_PARITY_ADDR_HI = 12'h078;
localparam longint LATENCY_BOUND = 4000;

// Shared with forked processes, which get their own copies of a task's locals
bit class_watch_stop;
bit class_watch_source[int unsigned];
int unsigned class_misses_max;
int unsigned class_misses_set;
bit miss_feed_stop;
int unsigned miss_feed_next;
int unsigned tracker_full_cycles;
int unsigned tracker_watched_cycles;

// Class bits that a build implements in CLASS_MAP n
function automatic bit [31:0] class_map_bits(int unsigned index);
  bit [31:0] bits = '0;
  for (int k = 0; k < CLASSES_PER_REG; k++)
    if (CLASSES_PER_REG * index + k < L1_COUNT) bits[CLASS_W*k+:CLASS_W] = '1;
  return bits;
endfunction

function automatic bit [31:0] dma_class_bits();
  bit [31:0] bits = '0;
  for (int id = 0; id < DMA_IDS; id++) bits[CLASS_W*id+:CLASS_W] = '1;
  return bits;
endfunction

// DMA maps with class (id + shift) % 4 for every ID
function automatic bit [31:0] dma_class_word(int unsigned shift);
  bit [31:0] word = '0;
  for (int id = 0; id < DMA_IDS; id++) word[CLASS_W*id+:CLASS_W] = CLASS_W'((id + shift) % CLASS_N);
  return word;
endfunction

task automatic expect_partition_reset(string when);
  for (int n = 0; n < CLASS_MAP_WORDS; n++)
    apb_expect(REG_CLASS_MAP + 12'(4 * n), 0, $sformatf("CLASS_MAP %0d %s", n, when));
  apb_expect(REG_DMA_RD_CLASS, 0, {"DMA_RD_CLASS ", when});
  apb_expect(REG_DMA_WR_CLASS, 0, {"DMA_WR_CLASS ", when});
  for (int c = 0; c < CLASS_N; c++) begin
    apb_expect(REG_WAY_MASK + 12'(4 * c), 32'(way_mask_t'('1)), $sformatf("WAY_MASK %0d %s", c,
                                                                         when));
    apb_expect(REG_CLASS_MISS_COUNT + 12'(4 * c), 0, $sformatf("CLASS_MISS_COUNT %0d %s", c, when));
  end
endtask

task automatic expect_class_miss_counts(int unsigned expected[CLASS_N], string when);
  int unsigned counts[CLASS_N];
  read_class_miss_counts(counts);
  for (int c = 0; c < CLASS_N; c++)
    tb_log::check(counts[c] == expected[c], $sformatf(
                  "CLASS_MISS_COUNT %0d is %0d %s, expected %0d", c, counts[c], when, expected[c]));
endtask

// Four classes over the L1s and both DMA maps. Class 3 has way 12 alone, and classes 0 and 2
// share way 0.
task automatic partition_mixed_classes();
  for (int i = 0; i < probe; i++) set_l1_class(i, i % CLASS_N);
  apb_write(REG_DMA_RD_CLASS, dma_class_word(0));
  apb_write(REG_DMA_WR_CLASS, dma_class_word(2));
  set_way_mask(0, 16'hE00F);
  set_way_mask(1, 16'h00F0);
  set_way_mask(2, 16'h0F01);
  set_way_mask(3, 16'h1000);
endtask

// Register access
task automatic test_partition_registers();
  int unsigned expected[CLASS_N];
  bit [31:0] values[CLASS_MAP_WORDS];
  bit [31:0] dma_values[2];
  way_mask_t masks[CLASS_N];
  partition_start(8, 4);
  expect_partition_reset("after reset");

  // Every register written before any is read back, so that a write to the wrong one shows
  for (int pass = 0; pass < 2; pass++) begin
    for (int n = 0; n < CLASS_MAP_WORDS; n++) begin
      values[n] = pass == 0 ? env.rng.next() : ~values[n];
      apb_write(REG_CLASS_MAP + 12'(4 * n), values[n]);
    end
    foreach (dma_values[d]) begin
      dma_values[d] = env.rng.next();
      apb_write(d == 0 ? REG_DMA_RD_CLASS : REG_DMA_WR_CLASS, dma_values[d]);
    end
    for (int c = 0; c < CLASS_N; c++) begin
      masks[c] = way_mask_t'(env.rng.next());
      if (masks[c] == 0) masks[c] = way_mask_t'(1) << c;
      apb_write(REG_WAY_MASK + 12'(4 * c), (env.rng.next() << WAYS) | 32'(masks[c]));
    end
    for (int n = 0; n < CLASS_MAP_WORDS; n++)
      apb_expect(REG_CLASS_MAP + 12'(4 * n), values[n] & class_map_bits(n), $sformatf(
                 "CLASS_MAP %0d, pass %0d", n, pass));
    apb_expect(REG_DMA_RD_CLASS, dma_values[0] & dma_class_bits(), "DMA_RD_CLASS");
    apb_expect(REG_DMA_WR_CLASS, dma_values[1] & dma_class_bits(), "DMA_WR_CLASS");
    for (int c = 0; c < CLASS_N; c++)
      apb_expect(REG_WAY_MASK + 12'(4 * c), 32'(masks[c]), $sformatf("WAY_MASK %0d, pass %0d", c,
                                                                      pass));
  end

  // No way left set: PSLVERR and the mask stays, bits above the ways included
  for (int c = 0; c < CLASS_N; c++) begin
    apb_write(REG_WAY_MASK + 12'(4 * c), 0, 1);
    apb_write(REG_WAY_MASK + 12'(4 * c), ~32'(way_mask_t'('1)), 1);
    apb_expect(REG_WAY_MASK + 12'(4 * c), 32'(masks[c]), $sformatf(
               "WAY_MASK %0d after two writes with no way set", c));
  end
  for (int c = 0; c < CLASS_N; c++) begin
    apb_write(REG_CLASS_MISS_COUNT + 12'(4 * c), 32'h0000_1234, 1);
    apb_expect(REG_CLASS_MISS_COUNT + 12'(4 * c), 0, $sformatf(
               "CLASS_MISS_COUNT %0d after a write", c));
  end

  // Two L1s, an ARID and an AWID in each class, four ways each
  for (int i = 0; i < 8; i++) set_l1_class(i, i % CLASS_N);
  set_l1_class(probe, 0);
  apb_write(REG_DMA_RD_CLASS, dma_class_word(0));
  apb_write(REG_DMA_WR_CLASS, dma_class_word(1));
  for (int c = 0; c < CLASS_N; c++) set_way_mask(c, way_mask_t'(16'h000F) << (4 * c));

  // Counted: every kind of miss and install. Not counted: a hit, a merge, a failed SC and a DMA
  // write to a present line. Each line has a set of its own, so no miss evicts another.
  for (int c = 0; c < CLASS_N; c++) begin
    int unsigned other = (c + 1) % CLASS_N;
    int unsigned writer_id = (c + CLASS_N - 1) % CLASS_N;
    line_key_t lines[10];
    tb_op first;
    tb_op second;
    foreach (lines[k]) lines[k] = pool_line(100 + 16 * c + k, 1);
    run_op(c, readline_op(lines[0]));
    run_op(c + 4, store_op(lines[1], 1, 16'h0FF0, random_data()));
    run_op(c, atomic_op(OP_AMO, lines[2], 8, 1, AMO_ADD, 3));
    run_op(c + 4, atomic_op(OP_LL, lines[3], 0, 1, AMO_ADD, 0));
    run_op(c, atomic_op(OP_CAS, lines[4], 4, 0, AMO_ADD, 9, 0));
    expected[c] += 5;
    run_op(c + 4, atomic_op(OP_SC, lines[5], 0, 1, AMO_ADD, 1));
    run_op(other, load_op(lines[0], 2));
    run_op(other + 4, store_op(lines[1], 3, '1, random_data()));
    expect_class_miss_counts(expected, $sformatf("after the L1 operations of class %0d", c));

    // A read of another class merges into the miss under way
    env.dram.read_held[lines[6]] = 1;
    first = readline_op(lines[6]);
    second = readline_op(lines[6]);
    env.l1s[c].workload.push_back(first);
    wait_memory_read(lines[6], 0);
    env.l1s[other].workload.push_back(second);
    wait_accepted(second);
    wait_cycles(20);
    env.dram.read_held.delete(lines[6]);
    wait_op(first);
    wait_op(second);
    expected[c]++;
    tb_log::check(memory_reads(lines[6]) == 1, $sformatf(
                  "%0d memory reads of the merged line %h", memory_reads(lines[6]), lines[6]));
    check_line_way(lines[6], way_mask_t'(16'h000F) << (4 * c), "merged read");

    // DMA: a read miss, a whole-line install and a partial write that misses
    dma_run(dma_line_read(lines[7], c));
    dma_run(dma_line_write(lines[8], writer_id));
    dma_run(dma_burst(1, line_addr(lines[9]) | 'h10, 1, 4, AXI_BURST_INCR, writer_id));
    expected[c] += 3;
    dma_run(dma_line_write(lines[0], writer_id));
    dma_run(dma_line_read(lines[1], other));
    wait_quiet();
    expect_class_miss_counts(expected, $sformatf("after the operations of class %0d", c));
  end
  $display("MEASURED registers: CLASS_MISS_COUNT %0d %0d %0d %0d after the directed operations",
           expected[0], expected[1], expected[2], expected[3]);
  check_class_miss_counts("after the directed operations");
  partition_end_checks();
endtask

// A range flush under traffic outside the range, then a whole-slice flush under traffic on other
// lines. Checked at each FLUSH_DONE: lines of the flushed set that nobody requested since START
// are in memory, out of the slice and in no L1, and every AW before START has its B.
task automatic flush_check_quiet(string what, line_list_t quiet, tb_axi_write before_start[$],
                                 longint done_at);
  int unsigned resident = 0;
  foreach (before_start[i])
    tb_log::check(before_start[i].b_cycle >= 0 && before_start[i].b_cycle < done_at, $sformatf(
                  "%s: write of line %h with AW at %0d has B at %0d, FLUSH_DONE seen at %0d", what,
                  before_start[i].line, before_start[i].aw_cycle, before_start[i].b_cycle,
                  done_at));
  check_flushed(what, quiet);
  foreach (quiet[i]) if (line_way(quiet[i]) >= 0) resident++;
  tb_log::check(resident == 0, $sformatf("%s: %0d flushed lines still in the slice", what,
                                         resident));
endtask

task automatic dirty_by_classes(line_list_t lines);
  tb_dma_burst bursts[$];
  foreach (lines[i]) begin
    case (i % 3)
      0: bursts.push_back(dma_line_write(lines[i], i % DMA_IDS));
      1: bursts.push_back(random_dma_burst(lines[i], 1, i % DMA_IDS));
      default: env.l1s[i%probe].workload.push_back(random_store(lines[i], 30));
    endcase
    if (i % 3 != 2) env.dma.submit(bursts[bursts.size()-1]);
    if (i % 4 == 0) env.l1s[(i+5)%probe].workload.push_back(load_op(lines[i], 0));
  end
  dma_wait_all(bursts);
  wait_quiet();
endtask

task automatic flush_under_traffic_phase(bit whole, line_list_t quiet, line_list_t pool,
                                         output int unsigned waited);
  tb_axi_write before_start[$];
  longint started;
  for (int i = 0; i < probe; i++) random_program(i, 150, pool, 50, 30);
  dma_feed_log.delete();
  flush_dma_stop = 0;
  fork
    feed_flush_dma(pool);
  join_none
  wait_cycles(1200);
  apb_write(REG_FLUSH_CTRL, whole ? 1 : 3);
  started = env.now;
  foreach (env.dram.write_log[i])
    if (env.dram.write_log[i].aw_cycle < started) before_start.push_back(env.dram.write_log[i]);

  // A mask and a class map rewritten while the walk runs
  wait_cycles(200);
  set_way_mask(1, 16'h0FF0);
  set_l1_class(1, 2);
  wait_flush_done(waited, 1);
  flush_check_quiet(whole ? "whole-slice flush" : "range flush", quiet, before_start, env.now);
  flush_dma_stop = 1;
  wait fork;
  dma_wait_all(dma_feed_log);
  run_programs();
  set_way_mask(1, 16'h00F0);
  set_l1_class(1, 1);
endtask

task automatic test_partition_flush();
  addr_t base = line_addr(pool_line(0, 0));
  addr_t limit = line_addr(pool_line(SETS - 1, FLUSH_DMA_RANGE_TAGS - 1));
  line_list_t range;
  line_list_t quiet;
  line_list_t pool;
  int unsigned range_waited;
  int unsigned whole_waited;
  cfg.l1_drop_permille = 2;
  partition_start(12, 2);
  partition_mixed_classes();
  write_flush_range(base, limit);
  for (int s = 0; s < SETS; s += 4) range.push_back(pool_line(s, (s / 4) % FLUSH_DMA_RANGE_TAGS));
  for (int s = 2; s < SETS; s += 4) quiet.push_back(pool_line(s, 4 + (s / 4) % 4));
  for (int s = 1; s < SETS; s += 9)
    for (int t = 16; t < 19; t++) pool.push_back(pool_line(s, t));

  dirty_by_classes(range);
  flush_under_traffic_phase(0, range, pool, range_waited);
  check_not_cached(range);

  dirty_by_classes(quiet);
  flush_under_traffic_phase(1, quiet, pool, whole_waited);
  check_not_cached(quiet);
  $display(
      "MEASURED partitioned flush: range flush done %0d cycles and whole-slice flush %0d cycles after START, %0d and %0d lines checked",
      range_waited, whole_waited, range.size(), quiet.size());
  partition_end_checks();
endtask

// A miss of the one-way class whose only victim has bad parity, a request meeting bad parity in
// another class's way, then random partitioned traffic with flips of resident entries
task automatic test_partition_parity();
  line_key_t victim = pool_line(170, 1);
  addr_t victim_addr = line_addr(victim);
  line_key_t fresh = pool_line(170, 2);
  line_key_t shared = pool_line(171, 1);
  line_list_t pool = pool_of_sets(9, 2, 20);
  tb_op miss;
  tb_op write;
  int unsigned log_start;
  int unsigned full;
  int unsigned other;
  int unsigned flips = 0;
  bit [31:0] count;
  bit [31:0] status;
  cfg.l1_drop_permille = 2;
  partition_start(12, 2);
  partition_mixed_classes();

  // Victim parity in the one-way class
  run_op(3, readline_op(victim));
  check_line_way(victim, 16'h1000, "parity victim");
  for (int i = 0; i < 3; i++) run_op(i, load_op(victim, i));
  wait_quiet();
  apb_value(REG_DIR_PARITY_COUNT, count);
  inject_dir_parity(victim);
  log_start = env.creq_log.size();
  miss = readline_op(fresh);
  run_op(7, miss);
  wait_quiet();
  full_invals_since(log_start, victim, full, other);
  tb_log::check(full == 1 && other == 0, $sformatf(
                "one-way miss over a victim with bad parity: %0d FULL_INVAL and %0d other messages for the victim",
                full, other));
  for (int i = 0; i < 3; i++)
    tb_log::check(!env.l1s[i].holds(victim), $sformatf(
                  "L1 %0d kept its copy of the victim", env.l1s[i].id));
  check_line_way(fresh, 16'h1000, "miss over the bad victim");
  tb_log::check(line_way(victim) < 0, "the victim with bad parity is still in the slice");
  apb_expect(REG_DIR_PARITY_COUNT, count + 1, "DIR_PARITY_COUNT after the victim");
  apb_expect(REG_DIR_PARITY_ADDR_LO, victim_addr[31:0], "DIR_PARITY_ADDR_LO");
  apb_expect(REG_DIR_PARITY_ADDR_HI, 32'(victim_addr[39:32]), "DIR_PARITY_ADDR_HI");
  apb_expect(REG_EPOCH, 1, "EPOCH after the victim");

  // A write of class 1 meets bad parity on a line in class 0's ways, which stays there
  run_op(0, readline_op(shared));
  check_line_way(shared, 16'hE00F, "shared line");
  for (int i = 1; i < 4; i++) run_op(i + 4, load_op(shared, i));
  wait_quiet();
  inject_dir_parity(shared);
  log_start = env.creq_log.size();
  write = store_op(shared, 2, '1, random_data());
  run_op(9, write);
  wait_quiet();
  full_invals_since(log_start, shared, full, other);
  tb_log::check(full == 1, $sformatf("write over bad parity: %0d FULL_INVAL", full));
  tb_log::check(env.line_full_close.exists(shared) && write.done_cycle >= env.line_full_close[shared],
                "write answered before the FULL_INVAL of its line completed");
  check_line_way(shared, 16'hE00F, "line repaired by a FULL_INVAL");
  apb_expect(REG_EPOCH, 2, "EPOCH after the write");
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_DIR_PARITY], "IRQ_STATUS.DIR_PARITY not set");

  // Random traffic with flips
  for (int i = 0; i < probe; i++) random_program(i, 200, pool, 40, 30, 5);
  while (!env.quiet() && tb_log::errors == 0) begin
    line_key_t line = pool[env.rng.below(pool.size())];
    wait_cycles(env.rng.between(200, 1200));
    if (line_way(line) < 0) continue;
    inject_dir_parity(line);
    flips++;
  end
  run_programs();
  $display("MEASURED partitioned parity: %0d random flips under traffic, %0d FULL_INVAL in all",
           flips, env.full_inval_seen);
  tb_log::check(flips >= 3, $sformatf("only %0d flips under traffic", flips));
  partition_end_checks();
endtask

// Reset under partitioned traffic. L1 0 and ARID 0 had one way before it, so four reads and a DMA
// read to one set, offered from the reset on, can all be in the slice at once only with the
// reset class map and masks.
task automatic test_partition_reset();
  line_list_t pool = pool_of_sets(9, 2, 20);
  line_list_t fresh;
  tb_op reads[$];
  tb_dma_burst dma_read;
  int unsigned expected[CLASS_N];
  int unsigned resident = 0;
  longint released;
  longint cleared;
  bit [31:0] status;
  cfg.l1_drop_permille = 2;
  partition_start(4, 2);
  set_l1_class(0, 1);
  set_l1_class(1, 2);
  set_l1_class(2, 3);
  set_l1_class(3, 1);
  apb_write(REG_DMA_RD_CLASS, {DMA_IDS{2'd1}});
  apb_write(REG_DMA_WR_CLASS, {DMA_IDS{2'd3}});
  set_way_mask(0, 16'h0002);
  set_way_mask(1, 16'h0001);
  set_way_mask(2, 16'h00FC);
  set_way_mask(3, 16'hFF00);
  for (int i = 0; i < 4; i++) random_program(i, 300, pool, 40, 30, 5);
  dma_feed_log.delete();
  flush_dma_stop = 0;
  fork
    feed_flush_dma(pool);
  join_none
  wait_cycles(1500);
  tb_log::check(!env.quiet(), "traffic already finished before the reset");
  $display("reset at cycle %0d with %0d requests owed", env.now, env.requests.size());

  flush_dma_stop = 1;
  wait fork;
  @(posedge clk);
  rst_n <= 0;
  wait_cycles(3);
  foreach (env.l1s[i]) env.l1s[i].workload.delete();
  for (int t = 1; t <= 4; t++) begin
    fresh.push_back(pool_line(200, t));
    reads.push_back(readline_op(fresh[t-1]));
    env.l1s[0].workload.push_back(reads[t-1]);
  end
  fresh.push_back(pool_line(200, 5));
  dma_read = dma_line_read(fresh[4], 0);
  env.dma.submit(dma_read);
  rst_n <= 1;
  released = env.now + 1;

  // The registers during the array clear, then the first cycle after it
  apb_read(REG_STATUS, status);
  tb_log::check(status[0] == 0, "STATUS.READY set during the array clear");
  expect_partition_reset("during the array clear");
  for (int waited = 0; waited < SETS + 128 && !env.clear_done; waited++) @(negedge clk);
  cleared = env.now;
  wait_ready();
  foreach (reads[i]) wait_op(reads[i]);
  dma_wait(dma_read);
  foreach (fresh[i]) if (line_way(fresh[i]) >= 0) resident++;
  $display(
      "MEASURED reset: clear done %0d cycles after reset, AR taken at %0d, request port ready at %0d and first request at %0d, %0d of %0d lines of one set in the slice",
      cleared - released, dma_read.addr_cycle - released, env.ready_cycle - released,
      env.first_accept - released, resident, fresh.size());
  tb_log::check(env.first_accept == env.ready_cycle, $sformatf(
                "request held since reset accepted at %0d, ports ready at %0d", env.first_accept,
                env.ready_cycle));
  tb_log::check(dma_read.addr_cycle == cleared, $sformatf(
                "AR held since reset taken at %0d, the first cycle after the clear is %0d",
                dma_read.addr_cycle, cleared));
  tb_log::check(resident == fresh.size(), $sformatf(
                "%0d of %0d lines of set 200 in the slice, so a class or mask outlived the reset",
                resident, fresh.size()));
  expected[0] = fresh.size();
  expect_class_miss_counts(expected, "after the first misses since reset");
  expect_partition_reset_masks("after the first misses since reset");

  // Partitions again, and traffic to the end
  configure(2);
  partition_mixed_classes();
  for (int i = 0; i < 4; i++) random_program(i, 200, pool, 40, 30, 5);
  run_programs();
  partition_end_checks();
endtask

task automatic expect_partition_reset_masks(string when);
  for (int n = 0; n < CLASS_MAP_WORDS; n++)
    apb_expect(REG_CLASS_MAP + 12'(4 * n), 0, $sformatf("CLASS_MAP %0d %s", n, when));
  apb_expect(REG_DMA_RD_CLASS, 0, {"DMA_RD_CLASS ", when});
  apb_expect(REG_DMA_WR_CLASS, 0, {"DMA_WR_CLASS ", when});
  for (int c = 0; c < CLASS_N; c++)
    apb_expect(REG_WAY_MASK + 12'(4 * c), 32'(way_mask_t'('1)), $sformatf("WAY_MASK %0d %s", c,
                                                                         when));
endtask

// Hit latency with four classes on disjoint masks: each class fills its own ways and every read
// hits a line that another class filled, or its own
task automatic test_partition_hit_latency();
  line_list_t lines = pool_of_sets(30, 8, 8);
  int unsigned reads = 0;
  int unsigned reads_before;
  cfg.sink_stall_percent = 0;
  cfg.source_gap_percent = 0;
  partition_start(8, 4);
  for (int i = 0; i < 8; i++) set_l1_class(i, i % CLASS_N);
  for (int c = 0; c < CLASS_N; c++) set_way_mask(c, way_mask_t'(16'h000F) << (4 * c));
  foreach (lines[i]) env.l1s[i%CLASS_N].workload.push_back(readline_op(lines[i]));
  run_programs();
  foreach (lines[i]) check_line_way(lines[i], way_mask_t'(16'h000F) << (4 * (i % CLASS_N)), "warm");

  env.clear_figures();
  reads_before = env.dram.reads_accepted;
  for (int pass = 0; pass < 2; pass++)
    foreach (lines[i]) begin
      int unsigned l1 = pass == 0 ? (i + 1 + i / 8) % 8 : CLASS_N + i % CLASS_N;
      run_op(l1, readline_op(lines[i]));
      wait_quiet();
      reads++;
    end
  $display(
      "MEASURED hit latency, four classes on disjoint masks: first beat at most %0d cycles after acceptance over %0d reads (limit 8)",
      env.first_beat_max, env.first_beat_count);
  tb_log::check(env.dram.reads_accepted == reads_before, $sformatf(
                "%0d memory reads during an all-hit phase", env.dram.reads_accepted - reads_before));
  tb_log::check(env.first_beat_count == reads, $sformatf("%0d line responses seen for %0d reads",
                                                         env.first_beat_count, reads));
  tb_log::check(env.first_beat_max <= 8, $sformatf(
                "hit returned its first beat %0d cycles after acceptance, limit 8",
                env.first_beat_max));
  foreach (lines[i])
    check_line_way(lines[i], way_mask_t'(16'h000F) << (4 * (i % CLASS_N)), "after the hits");
  partition_end_checks(0);
endtask

// Miss throughput with one class per group of two L1s. Each class fills its ways with clean
// lines, the next class makes them dirty by hits, and the owner then evicts them by misses.
task automatic test_partition_group_miss_throughput();
  localparam int unsigned SETS_USED = 128;
  line_list_t owned[CLASS_N];
  line_list_t new_lines[CLASS_N];
  int unsigned taken_before[CLASS_N];
  int unsigned lines = 0;
  int unsigned reads_before;
  int unsigned writes_before;
  int unsigned first_done;
  int unsigned misplaced = 0;
  longint started;
  longint steady;
  real rate;
  cfg.sink_stall_percent = 0;
  cfg.source_gap_percent = 0;
  cfg.axi_ready_percent  = 100;
  cfg.core_issue_percent = 100;
  cfg.core_outstanding   = 8;
  cfg.store_buffer_depth = 8;
  cfg.dram_latency_min   = 80;
  cfg.dram_latency_max   = 80;
  cfg.dram_whole_bursts  = 1;
  cfg.l1_drop_permille   = 0;
  partition_start(8, 4);
  for (int i = 0; i < 8; i++) set_l1_class(i, i / 2);
  for (int c = 0; c < CLASS_N; c++) set_way_mask(c, way_mask_t'(16'h000F) << (4 * c));
  for (int t = 0; t < 4; t++)
    for (int s = 0; s < SETS_USED; s++)
      for (int c = 0; c < CLASS_N; c++) begin
        owned[c].push_back(pool_line(64 + s, 1 + 4 * c + t));
        new_lines[c].push_back(pool_line(64 + s, 17 + 4 * c + t));
        lines++;
      end

  // Clean fills by the owner, then stores of the next group that hit them
  for (int c = 0; c < CLASS_N; c++)
    foreach (owned[c][i]) env.l1s[2*c+i%2].workload.push_back(readline_op(owned[c][i]));
  run_programs();
  for (int c = 0; c < CLASS_N; c++)
    foreach (owned[c][i]) begin
      int unsigned writer = 2 * ((c + 1) % CLASS_N) + i % 2;
      env.l1s[writer].workload.push_back(store_op(owned[c][i], i % 4, '1, random_data()));
    end
  run_programs();
  for (int c = 0; c < CLASS_N; c++)
    foreach (owned[c][i]) begin
      int way = line_way(owned[c][i]);
      if (way < 0 || way / 4 != c) misplaced++;
    end

  // Misses of the owners, each evicting a dirty line of its own ways
  env.clear_figures();
  reads_before  = env.dram.reads_done;
  writes_before = env.dram.writes_done;
  for (int c = 0; c < CLASS_N; c++) taken_before[c] = env.ref_model.partition.taken[c];
  started = env.now;
  for (int i = 0; i < lines / CLASS_N; i++)
    for (int c = 0; c < CLASS_N; c++)
      env.l1s[2*c+i%2].workload.push_back(readline_op(new_lines[c][i]));
  run_programs();
  first_done = env.dram.read_done_cycles.size() - lines;
  steady = env.dram.read_done_cycles[first_done+3*lines/4] -
      env.dram.read_done_cycles[first_done+lines/4];
  rate = real'(lines / 2) / real'(steady);
  $display(
      "MEASURED group miss throughput, one class per pair of L1s on disjoint masks, 80-cycle memory, whole-burst R beats: %0d lines read and %0d written in %0d cycles, %0.3f lines per cycle over the steady middle half (target 0.25), peak %0d misses in flight, %0d lines left their class's ways while another class wrote them",
      env.dram.reads_done - reads_before, env.dram.writes_done - writes_before,
      env.dram.last_read_done - started, rate, env.dram.peak_reads, misplaced);
  tb_log::check(misplaced == 0, $sformatf(
                "%0d lines left their class's ways when another class wrote them", misplaced));
  tb_log::check(env.dram.reads_done - reads_before == lines, $sformatf(
                "%0d memory reads for %0d missing lines", env.dram.reads_done - reads_before, lines));
  tb_log::check(env.dram.writes_done - writes_before >= lines * 3 / 4, $sformatf(
                "%0d write-backs for %0d dirty victims", env.dram.writes_done - writes_before, lines));
  tb_log::check(steady <= 4 * (lines / 2), $sformatf(
                "%0.4f lines per cycle over the steady part, target 0.25", rate));
  for (int c = 0; c < CLASS_N; c++)
    tb_log::check(env.ref_model.partition.taken[c] - taken_before[c] == lines / CLASS_N, $sformatf(
                  "class %0d took %0d ways for %0d misses", c,
                  env.ref_model.partition.taken[c] - taken_before[c], lines / CLASS_N));
  partition_end_checks(0);
endtask

// Requests of the watched L1s that wait for lines not in the slice, counted per set once a line.
// A request behind another class's miss to the same line counts too, so the figure is an upper
// bound of the class's own misses.
task automatic watch_class_misses();
  class_misses_max = 0;
  while (!class_watch_stop && tb_log::errors == 0) begin
    int unsigned per_set[int unsigned];
    bit seen[line_key_t];
    per_set.delete();
    seen.delete();
    @(negedge clk);
    foreach (env.requests[key]) begin
      int unsigned source = int'(key >> $bits(tid_t));
      line_key_t line = env.requests[key].line;
      if (!class_watch_source.exists(source) || seen.exists(line)) continue;
      seen[line] = 1;
      if (line_way(line) >= 0) continue;
      if (per_set.exists(line_set(line))) per_set[line_set(line)]++;
      else per_set[line_set(line)] = 1;
    end
    foreach (per_set[s]) begin
      if (per_set[s] > class_misses_max) begin
        class_misses_max = per_set[s];
        class_misses_set = s;
      end
    end
  end
endtask

// AMOADDs on one word return distinct steps from its first value
function automatic void check_amo_steps(tb_op amos[$], bit [63:0] start_value, string what);
  bit [63:0] olds[$];
  foreach (amos[i]) olds.push_back(amos[i].value);
  olds.sort();
  foreach (olds[i])
    if (olds[i] != start_value + i) begin
      tb_log::error($sformatf("%s: AMO %0d of %0d returned %h, expected %h in order", what, i,
                              olds.size(), olds[i], start_value + i));
      return;
    end
endfunction

// The contention test with class 1 limited to way 0 beside classes of 7 and 8 ways. Class 1's two
// L1s use 4 lines of set 150 and 8 of set 151, so it never has more than 8 misses in one set.
// With the AMO stream, three more L1s of class 1 add AMOADDs to a counter that class 1 keeps
// bringing back into way 0 of set 151, and class 1 uses 7 lines of that set besides.
localparam int unsigned CONTENTION_L1S = 12;
localparam int unsigned CONTENTION_STREAMERS = 3;
localparam int unsigned CONTENTION_AMOS = 100;

task automatic test_partition_contention(bit amo_stream);
  line_list_t pool;
  line_list_t narrow;
  line_key_t counter = pool_line(151, 30);
  tb_op amos[$];
  int unsigned streamers = amo_stream ? CONTENTION_STREAMERS : 0;
  cfg.hop_min = 1;
  cfg.hop_max = 64;
  cfg.dram_latency_min = 150;
  cfg.dram_latency_max = 200;
  cfg.store_buffer_depth = 8;
  for (int t = 1; t <= 4; t++) pool.push_back(pool_line(150, t));
  for (int t = 1; t <= 18; t++) pool.push_back(pool_line(151, t));
  for (int i = 0; i < 4 + (amo_stream ? 7 : 8); i++) narrow.push_back(pool[i]);
  cfg.l1_drop_permille = 2;
  partition_start(CONTENTION_L1S + streamers, 2);
  for (int i = 0; i < CONTENTION_L1S + streamers; i++)
    set_l1_class(i, (i < 2 || i >= CONTENTION_L1S) ? 1 : (i < 7 ? 2 : 3));
  set_way_mask(1, 16'h0001);
  set_way_mask(2, 16'h00FE);
  set_way_mask(3, 16'hFF00);
  set_way_mask(0, 16'hFFFE);
  class_watch_source.delete();
  for (int i = 0; i < CONTENTION_L1S + streamers; i++)
    if (i < 2 || i >= CONTENTION_L1S) class_watch_source[env.l1s[i].id] = 1;
  if (amo_stream) begin
    run_op(CONTENTION_L1S, readline_op(counter));
    check_line_way(counter, 16'h0001, "counter");
    for (int i = CONTENTION_L1S; i < CONTENTION_L1S + streamers; i++)
      for (int k = 0; k < CONTENTION_AMOS; k++) begin
        tb_op amo = atomic_op(OP_AMO, counter, 0, 1, AMO_ADD, 1);
        amos.push_back(amo);
        env.l1s[i].workload.push_back(amo);
      end
  end
  env.clear_figures();
  for (int i = 0; i < CONTENTION_L1S; i++)
    random_program(i, 200, i < 2 ? narrow : pool, 50, 30);
  class_watch_stop = 0;
  fork
    watch_class_misses();
  join_none
  run_programs();
  class_watch_stop = 1;
  wait fork;
  env.print_histogram();
  $display(
      "MEASURED one-way class%s: worst request %0d cycles (limit 4000), at most %0d requests of the one-way class waiting for missing lines of one set (set %0d, condition at most 8), %0d memory reads of the counter",
      amo_stream ? " beside an AMO stream to a line in its way" : "", env.latency_max,
      class_misses_max, class_misses_set, memory_reads(counter));
  tb_log::check(env.latency_max <= LATENCY_BOUND, $sformatf("a request took %0d cycles, limit %0d",
                                                            env.latency_max, LATENCY_BOUND));
  tb_log::check(class_misses_max <= 8, $sformatf(
                "the one-way class had %0d misses in set %0d, outside the bound's condition",
                class_misses_max, class_misses_set));
  if (amo_stream && tb_log::errors == 0)
    check_amo_steps(amos, initial_line(counter)[63:0], "contention counter");
  partition_end_checks();
endtask

// A one-way class misses on a line of the set whose only way holds a counter under an AMO stream
// from eight L1s of another class. Its miss is a WR, or an AMO to the other line.
localparam int unsigned WAITER_STREAMERS = 8;
localparam int unsigned WAITER_AMOS = 60;

task automatic test_partition_write_waiter(bit atomic_waiter);
  localparam int unsigned ROUNDS = 4;
  longint latency_max = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 4;
  cfg.core_issue_percent = 100;
  cfg.source_gap_percent = 0;
  partition_start(WAITER_STREAMERS + 1, 4);
  set_l1_class(0, CLASS_A);
  for (int i = 1; i <= WAITER_STREAMERS; i++) set_l1_class(i, CLASS_B);
  set_way_mask(CLASS_A, 16'h0001);
  set_way_mask(CLASS_B, 16'hFFFE);
  set_way_mask(0, 16'hFFFE);
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    int unsigned set = 90 + 13 * round;
    line_key_t counter = pool_line(set, 1);
    line_key_t target = pool_line(set, 2);
    tb_op amos[$];
    tb_op waiter;
    longint last_amo = 0;
    run_op(0, readline_op(counter));
    check_line_way(counter, 16'h0001, "counter");
    for (int i = 1; i <= WAITER_STREAMERS; i++)
      for (int k = 0; k < WAITER_AMOS; k++) begin
        tb_op amo = atomic_op(OP_AMO, counter, 8, 1, AMO_ADD, 1);
        amos.push_back(amo);
        env.l1s[i].workload.push_back(amo);
      end
    wait_cycles(150);
    if (atomic_waiter) waiter = atomic_op(OP_AMO, target, 16, 1, AMO_ADD, 64'h55);
    else waiter = store_op(target, beat_t'(round % BEATS), '1, random_data());
    env.l1s[0].workload.push_back(waiter);
    wait_accepted(waiter);
    wait_op(waiter, 8000);
    if (waiter.done) begin
      longint latency = waiter.done_cycle - waiter.accept_cycle;
      if (latency > latency_max) latency_max = latency;
      tb_log::check(latency <= LATENCY_BOUND, $sformatf(
                    "%s beside the AMO stream took %0d cycles, limit %0d", waiter.describe(),
                    latency, LATENCY_BOUND));
      check_line_way(target, 16'h0001, "waiter's line");
      if (atomic_waiter)
        tb_log::check(waiter.value == initial_line(target)[128+:64], $sformatf(
                      "AMO waiter returned %h, the line's first value is %h", waiter.value,
                      initial_line(target)[128+:64]));
    end
    run_programs();
    foreach (amos[i]) if (amos[i].done_cycle > last_amo) last_amo = amos[i].done_cycle;
    tb_log::check(last_amo > waiter.done_cycle, $sformatf(
                  "the AMO stream ended at %0d, before the waiter finished at %0d", last_amo,
                  waiter.done_cycle));
    if (tb_log::errors == 0) check_amo_steps(amos, initial_line(counter)[64+:64], "waiter counter");
  end
  $display(
      "MEASURED %s waiter of a one-way class beside %0d AMOs from %0d L1s: at most %0d cycles from acceptance (limit 4000)",
      atomic_waiter ? "AMO" : "WR", WAITER_STREAMERS * WAITER_AMOS, WAITER_STREAMERS, latency_max);
  partition_end_checks();
endtask

// Every miss tracker entry taken, read from the tracker's free mask because the ports show only
// the reads between AR and the last R beat
function automatic bit tracker_full();
  return miss_free_seen == '0;
endfunction

// Reads of fresh lines in sets 128 to 191, topped up while the flag is low
localparam int unsigned MISS_FEED_FIRST = 1;
localparam int unsigned MISS_FEED_L1S = 6;

task automatic feed_tracker();
  while (!miss_feed_stop && tb_log::errors == 0) begin
    for (int i = MISS_FEED_FIRST; i < MISS_FEED_FIRST + MISS_FEED_L1S; i++)
      while (env.l1s[i].workload.size() < 8) begin
        env.l1s[i].workload.push_back(readline_op(pool_line(128 + miss_feed_next % 64,
                                                            40 + miss_feed_next / 64)));
        miss_feed_next++;
      end
    @(posedge clk);
    tracker_watched_cycles++;
    if (tracker_full()) tracker_full_cycles++;
  end
endtask

// A one-way class misses while the miss tracker is full of reads from 200-cycle memory and an
// AMO stream keeps the line in its only way under write passes
task automatic test_partition_hold_across_mshr();
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned STREAMERS = 4;
  int unsigned first_streamer = MISS_FEED_FIRST + MISS_FEED_L1S;
  longint latency_max = 0;
  int unsigned full_at_accept = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 4;
  cfg.core_issue_percent = 100;
  cfg.source_gap_percent = 0;
  cfg.core_outstanding = 8;
  cfg.axi_ready_percent = 100;
  cfg.dram_latency_min = 200;
  cfg.dram_latency_max = 200;
  partition_start(first_streamer + STREAMERS, 4);
  foreach (env.l1s[i]) env.l1s[i].capacity = 16;
  set_l1_class(0, CLASS_A);
  for (int i = MISS_FEED_FIRST; i < first_streamer; i++) set_l1_class(i, CLASS_C);
  for (int i = first_streamer; i < first_streamer + STREAMERS; i++) set_l1_class(i, CLASS_B);
  set_way_mask(CLASS_A, 16'h0001);
  set_way_mask(CLASS_B, 16'hFFFE);
  set_way_mask(CLASS_C, 16'hFFFE);
  set_way_mask(0, 16'hFFFE);
  miss_feed_next = 0;
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    int unsigned set = 20 + 17 * round;
    line_key_t counter = pool_line(set, 1);
    tb_op miss = readline_op(pool_line(set, 2));
    tb_op amos[$];
    int unsigned waited = 0;
    bit full;
    run_op(0, readline_op(counter));
    check_line_way(counter, 16'h0001, "counter");

    // The tracker full and the stream running, then the class-A miss
    for (int i = first_streamer; i < first_streamer + STREAMERS; i++)
      for (int k = 0; k < 200; k++) begin
        tb_op amo = atomic_op(OP_AMO, counter, 0, 1, AMO_ADD, 1);
        amos.push_back(amo);
        env.l1s[i].workload.push_back(amo);
      end
    miss_feed_stop = 0;
    tracker_full_cycles = 0;
    tracker_watched_cycles = 0;
    fork
      feed_tracker();
    join_none
    while (env.dram.outstanding_reads() < MSHR_N && waited < 4000 && tb_log::errors == 0) begin
      wait_cycles(1);
      waited++;
    end
    tb_log::check(env.dram.outstanding_reads() == MSHR_N, $sformatf(
                  "round %0d: %0d reads outstanding at memory, the tracker never filled", round,
                  env.dram.outstanding_reads()));
    wait_cycles(100);
    while (!tracker_full() && tb_log::errors == 0) wait_cycles(1);
    env.l1s[0].workload.push_back(miss);
    wait_accepted(miss);
    full = tracker_full();
    if (full) full_at_accept++;
    tracker_full_cycles = 0;
    tracker_watched_cycles = 0;
    wait_op(miss, 8000);
    miss_feed_stop = 1;
    wait fork;
    if (miss.done) begin
      longint latency = miss.done_cycle - miss.accept_cycle;
      int unsigned amos_after = 0;
      if (latency > latency_max) latency_max = latency;
      foreach (amos[i]) if (!amos[i].done || amos[i].done_cycle > miss.done_cycle) amos_after++;
      $display(
          "MEASURED hold across a full tracker, round %0d: miss done %0d cycles after acceptance, tracker full at acceptance %0d and in %0d of %0d cycles of its wait, %0d AMOs after it",
          round, latency, full, tracker_full_cycles, tracker_watched_cycles, amos_after);
      tb_log::check(latency <= LATENCY_BOUND, $sformatf(
                    "round %0d: class-A miss took %0d cycles, limit %0d", round, latency,
                    LATENCY_BOUND));
      tb_log::check(amos_after != 0, $sformatf(
                    "round %0d: the AMO stream ended before the class-A miss", round));
      check_line_way(miss.line, 16'h0001, "miss behind the full tracker");
    end
    run_programs();
    if (tb_log::errors == 0) check_amo_steps(amos, initial_line(counter)[63:0], "tracker counter");
  end
  $display(
      "MEASURED hold across a full tracker: %0d rounds, worst class-A miss %0d cycles (limit 4000), tracker full at acceptance in %0d rounds",
      ROUNDS, latency_max, full_at_accept);
  tb_log::check(full_at_accept >= ROUNDS - 1, $sformatf(
                "the tracker was full at the class-A miss's acceptance in only %0d of %0d rounds",
                full_at_accept, ROUNDS));
  partition_end_checks(0);
endtask
