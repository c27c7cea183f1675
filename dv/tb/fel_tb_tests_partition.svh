// Way partitioning: classes, masks and victim choice

// Partition registers, kept in step with the model, which learns every write from the APB port.
// The model sees a write at the edge that ends the transfer, in no fixed order with the test
// thread. A helper that merges into the model's copy waits for the falling edge first, which does
// not delay its transfer.
task automatic set_l1_class_id(int unsigned id, int unsigned class_index);
  int unsigned first = CLASSES_PER_REG * (id / CLASSES_PER_REG);
  bit [31:0] word;
  @(negedge clk);
  word = env.ref_model.partition.class_map_word(first);
  word[CLASS_W*(id%CLASSES_PER_REG)+:CLASS_W] = CLASS_W'(class_index);
  apb_write(REG_CLASS_MAP + 12'(4 * (id / CLASSES_PER_REG)), word);
endtask

task automatic set_l1_class(int unsigned l1, int unsigned class_index);
  set_l1_class_id(env.l1s[l1].id, class_index);
endtask

task automatic set_dma_class(bit write, int unsigned id, int unsigned class_index);
  int unsigned first = write ? tb_partition::WR_KEY : tb_partition::RD_KEY;
  bit [31:0] word;
  @(negedge clk);
  word = env.ref_model.partition.class_map_word(first);
  word[CLASS_W*id+:CLASS_W] = CLASS_W'(class_index);
  apb_write(write ? REG_DMA_WR_CLASS : REG_DMA_RD_CLASS, word);
endtask

task automatic set_dma_classes(bit write, int unsigned class_index);
  bit [31:0] word = '0;
  for (int id = 0; id < DMA_IDS; id++) word[CLASS_W*id+:CLASS_W] = CLASS_W'(class_index);
  apb_write(write ? REG_DMA_WR_CLASS : REG_DMA_RD_CLASS, word);
endtask

task automatic set_way_mask(int unsigned class_index, way_mask_t ways);
  apb_write(REG_WAY_MASK + 12'(4 * class_index), 32'(ways), ways == 0);
endtask

task automatic read_class_miss_counts(output int unsigned counts[CLASS_N]);
  for (int c = 0; c < CLASS_N; c++) begin
    bit [31:0] value;
    apb_read(REG_CLASS_MISS_COUNT + 12'(4 * c), value);
    counts[c] = value;
  end
endtask

// CLASS_MISS_COUNT against the ways the victim check saw taken. A way that more than one class
// can explain leaves a range, and the sum is exact.
task automatic check_class_miss_counts(string when);
  int unsigned counts[CLASS_N];
  int unsigned sum = 0;
  tb_partition model = env.ref_model.partition;
  tb_log::check(env.victim_check, "CLASS_MISS_COUNT compared without the victim check on");
  read_class_miss_counts(counts);
  for (int c = 0; c < CLASS_N; c++) begin
    sum += counts[c];
    tb_log::check(counts[c] >= model.taken[c] && counts[c] <= model.taken[c] + model.taken_shared[c],
                  $sformatf(
                  "CLASS_MISS_COUNT[%0d] %s is %0d, the testbench saw %0d ways taken by the class and %0d it may have taken",
                  c, when, counts[c], model.taken[c], model.taken_shared[c]));
  end
  tb_log::check(sum == model.taken_total, $sformatf(
                "CLASS_MISS_COUNT sums to %0d %s, the testbench saw %0d ways taken", sum, when,
                model.taken_total));
  $display("MEASURED ways taken per class %s: %0d %0d %0d %0d (CLASS_MISS_COUNT %0d %0d %0d %0d), %0d installs checked",
           when, model.taken[0], model.taken[1], model.taken[2], model.taken[3], counts[0],
           counts[1], counts[2], counts[3], env.victims_checked);
endtask

// The end checks of use case 1, then the counts once everything has drained
task automatic partition_end_checks(bit probe_directory = 1);
  end_checks(probe_directory);
  if (tb_log::errors != 0) return;
  wait_quiet();
  check_class_miss_counts("at the end");
endtask

// Way a line occupies now, or -1
function automatic int line_way(line_key_t line);
  way_t way;
  if (!backdoor_find(line, way)) return -1;
  return int'(way);
endfunction

function automatic int unsigned class_installs(int unsigned class_index, longint since = 0);
  int unsigned count = 0;
  foreach (env.ref_model.partition.installs[i])
    if (env.ref_model.partition.installs[i].cycle >= since &&
        env.ref_model.partition.installs[i].classes[class_index])
      count++;
  return count;
endfunction

// Classes of the tests: A is latency-critical, B streams
localparam int unsigned CLASS_A = 1;
localparam int unsigned CLASS_B = 2;
localparam int unsigned CLASS_C = 3;

task automatic partition_start(int unsigned count, int unsigned threshold);
  start(count, threshold);
  env.victim_check = 1;
endtask

// Class A (four L1s, ways 0 to 3) keeps a four-line working set in each of several sets while
// class B (eight L1s and every DMA ID, ways 4 to 15) streams misses over the same sets
task automatic test_partition_isolation();
  localparam int unsigned SETS_USED = 8;
  line_list_t working;
  line_list_t stream;
  int unsigned reads_after_warmup[line_key_t];
  int unsigned counts_warm[CLASS_N];
  int unsigned counts_end[CLASS_N];
  int unsigned taken_warm;
  int unsigned a_misses = 0;
  int unsigned stream_next = 0;
  longint warm_end;
  tb_dma_burst bursts[$];
  partition_start(12, 4);
  for (int i = 0; i < 4; i++) set_l1_class(i, CLASS_A);
  for (int i = 4; i < 12; i++) set_l1_class(i, CLASS_B);
  set_dma_classes(0, CLASS_B);
  set_dma_classes(1, CLASS_B);
  set_way_mask(CLASS_A, 16'h000F);
  set_way_mask(CLASS_B, 16'hFFF0);
  for (int s = 0; s < SETS_USED; s++) begin
    for (int t = 1; t <= 4; t++) working.push_back(pool_line(40 + 9 * s, t));
    for (int t = 100; t < 300; t++) stream.push_back(pool_line(40 + 9 * s, t));
  end
  stream.shuffle();

  // First pass of class A over its working set
  foreach (working[i]) env.l1s[i%4].workload.push_back(load_op(working[i], i % WORDS_PER_LINE));
  run_programs();
  warm_end = env.now;
  taken_warm = env.ref_model.partition.taken[CLASS_A];
  foreach (working[i]) reads_after_warmup[working[i]] = env.dram.line_reads[working[i]];
  read_class_miss_counts(counts_warm);

  // Class A works on its lines while class B streams new lines through the same sets
  for (int i = 0; i < 4; i++) random_program(i, 300, working, 40, 30);
  for (int i = 4; i < 12; i++)
    for (int k = 0; k < 120; k++) begin
      line_key_t line = stream[stream_next++];
      if (env.rng.chance(25)) env.l1s[i].workload.push_back(random_store(line, 30));
      else env.l1s[i].workload.push_back(readline_op(line));
    end
  for (int k = 0; k < 200; k++) begin
    line_key_t line = stream[stream_next++];
    case (k % 3)
      0: bursts.push_back(dma_line_read(line, k % DMA_IDS));
      1: bursts.push_back(dma_line_write(line, k % DMA_IDS));
      default: bursts.push_back(random_dma_burst(line, 1, k % DMA_IDS));
    endcase
  end
  fork
    foreach (bursts[i]) begin
      while (env.dma.outstanding() + env.dma.ar_queue.size() + env.dma.aw_queue.size() >= 8 &&
             tb_log::errors == 0)
        wait_cycles(1);
      env.dma.submit(bursts[i]);
      wait_cycles(env.rng.below(8));
    end
  join_none
  wait fork;
  run_programs();

  // No line of class A went back to memory, and CLASS_MISS_COUNT of class A stood still
  foreach (working[i]) a_misses += env.dram.line_reads[working[i]] - reads_after_warmup[working[i]];
  read_class_miss_counts(counts_end);
  $display(
      "MEASURED isolation: class A took %0d ways in its first pass and %0d after it, %0d memory reads of its lines after it; class B took %0d ways; CLASS_MISS_COUNT of A %0d after the first pass, %0d at the end",
      taken_warm, class_installs(CLASS_A, warm_end + 1), a_misses,
      env.ref_model.partition.taken[CLASS_B], counts_warm[CLASS_A], counts_end[CLASS_A]);
  tb_log::check(a_misses == 0, $sformatf(
                "class A read its lines %0d times from memory after its first pass", a_misses));
  tb_log::check(class_installs(CLASS_A, warm_end + 1) == 0, $sformatf(
                "class A took %0d ways after its first pass", class_installs(CLASS_A, warm_end + 1)));
  tb_log::check(counts_end[CLASS_A] == counts_warm[CLASS_A], $sformatf(
                "CLASS_MISS_COUNT of class A went from %0d to %0d after its first pass",
                counts_warm[CLASS_A], counts_end[CLASS_A]));
  tb_log::check(taken_warm == working.size(), $sformatf(
                "class A took %0d ways for its %0d lines in the first pass", taken_warm,
                working.size()));
  tb_log::check(env.ref_model.partition.taken[CLASS_B] >= stream_next / 2, $sformatf(
                "class B took only %0d ways for %0d streamed lines",
                env.ref_model.partition.taken[CLASS_B], stream_next));
  partition_end_checks();
endtask

// Random class maps and overlapping masks, rewritten under random L1 and DMA traffic
function automatic way_mask_t random_mask();
  way_mask_t ways = way_mask_t'(env.rng.next());
  if (env.rng.chance(20)) ways = way_mask_t'(1) << env.rng.below(WAYS);
  if (ways == 0) ways = way_mask_t'(16'h8001);
  return ways;
endfunction

task automatic random_partition_write();
  case (env.rng.below(4))
    0: set_l1_class(env.rng.below(env.l1s.size()), env.rng.below(CLASS_N));
    1: set_dma_class(0, env.rng.below(DMA_IDS), env.rng.below(CLASS_N));
    2: set_dma_class(1, env.rng.below(DMA_IDS), env.rng.below(CLASS_N));
    default: set_way_mask(env.rng.below(CLASS_N), random_mask());
  endcase
endtask

task automatic test_partition_random(int unsigned count, int unsigned threshold, int unsigned ops);
  line_list_t pool = pool_of_sets(120, plus_value("SETS", 2), plus_value("TAGS", 12));
  int unsigned bursts = plus_value("BURSTS", 150);
  int unsigned rewrites = 0;
  longint started;
  bit programs_done = 0;
  cfg.l1_drop_permille = 2;
  partition_start(count, threshold);
  for (int i = 0; i < env.l1s.size(); i++) set_l1_class(i, env.rng.below(CLASS_N));
  for (int id = 0; id < DMA_IDS; id++) begin
    set_dma_class(0, id, env.rng.below(CLASS_N));
    set_dma_class(1, id, env.rng.below(CLASS_N));
  end
  for (int c = 0; c < CLASS_N; c++) set_way_mask(c, random_mask());
  for (int i = 0; i < count; i++) random_program(i, ops, pool, 40, 30, plus_value("ATOMICS", 5));
  started = env.now;
  fork
    begin
      for (int i = 0; i < bursts && tb_log::errors == 0; i++) begin
        line_key_t line = pool[env.rng.below(pool.size())];
        while (env.dma.outstanding() + env.dma.ar_queue.size() + env.dma.aw_queue.size() >= 8 &&
               tb_log::errors == 0)
          wait_cycles(1);
        env.dma.submit(random_dma_burst(line, env.rng.chance(50), env.rng.below(DMA_IDS)));
        wait_cycles(env.rng.below(40));
      end
    end
    begin
      while (!programs_done && tb_log::errors == 0) begin
        wait_cycles(env.rng.between(20, 400));
        random_partition_write();
        rewrites++;
      end
    end
    begin
      run_programs();
      programs_done = 1;
    end
  join
  run_programs();
  $display(
      "MEASURED random partition, %0d L1s, threshold %0d: %0d operations and %0d bursts in %0d cycles, %0d map or mask writes under traffic, %0d ways taken and checked",
      count, threshold, count * ops, bursts, env.now - started, rewrites,
      env.ref_model.partition.taken_total);
  partition_end_checks();
endtask

// Helpers of the directed tests
task automatic wait_memory_read(line_key_t line, int unsigned previous, int unsigned limit = 2000);
  int unsigned waited = 0;
  while ((!env.dram.line_reads.exists(line) || env.dram.line_reads[line] <= previous) &&
         waited < limit && tb_log::errors == 0) begin
    wait_cycles(1);
    waited++;
  end
  tb_log::check(waited < limit, $sformatf("no memory read of line %h within %0d cycles", line,
                                          limit));
endtask

function automatic int unsigned memory_reads(line_key_t line);
  return env.dram.line_reads.exists(line) ? env.dram.line_reads[line] : 0;
endfunction

task automatic wait_accepted(tb_op op, int unsigned limit = 2000);
  int unsigned waited = 0;
  while (op.accept_cycle < 0 && !op.done && waited < limit && tb_log::errors == 0) begin
    wait_cycles(1);
    waited++;
  end
  tb_log::check(op.accept_cycle >= 0 || op.done, $sformatf("%s not accepted within %0d cycles",
                                                           op.describe(), limit));
endtask

task automatic wait_addr(tb_dma_burst burst, int unsigned limit = 2000);
  int unsigned waited = 0;
  while (burst.addr_cycle < 0 && waited < limit && tb_log::errors == 0) begin
    wait_cycles(1);
    waited++;
  end
  tb_log::check(burst.addr_cycle >= 0, $sformatf("%s not taken within %0d cycles",
                                                 burst.describe(), limit));
endtask

function automatic string ways_text(way_mask_t ways);
  string text = "";
  for (int w = 0; w < WAYS; w++) if (ways[w]) text = {text, $sformatf(" %0d", w)};
  return text;
endfunction

task automatic check_line_way(line_key_t line, way_mask_t ways, string what);
  int way = line_way(line);
  tb_log::check(way >= 0 && ways[way], $sformatf("%s: line %h is in way %0d, expected one of%s",
                                                 what, line, way, ways_text(ways)));
endtask

// Class A and the DMA reads share way 0. A class-A miss is handed way 0 when a fill releases it,
// and its mask moves to way 8, which a held fill keeps locked, while a DMA read waits for way 0.
// The mask write is swept across the hand-over; the DMA read must complete every time.
task automatic test_partition_w1_mask_write_hold();
  localparam int unsigned ROUNDS = 24;
  int unsigned still_waiting = 0;
  longint dma_latency_max = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 2;
  cfg.source_gap_percent = 0;
  cfg.core_issue_percent = 100;
  partition_start(4, 4);
  set_l1_class(0, CLASS_A);
  set_l1_class(1, CLASS_A);
  set_l1_class(2, CLASS_C);
  set_l1_class(probe, 0);
  set_dma_classes(0, CLASS_B);
  set_way_mask(0, 16'hFEFE);
  set_way_mask(CLASS_B, 16'h0001);
  set_way_mask(CLASS_C, 16'h0100);
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    int unsigned set = 10 + 9 * round;
    line_key_t a1 = pool_line(set, 1);
    line_key_t c1 = pool_line(set, 2);
    line_key_t a2 = pool_line(set, 3);
    line_key_t d1 = pool_line(set, 4);
    tb_op a1_read = readline_op(a1);
    tb_op c1_read = readline_op(c1);
    tb_op a2_read = readline_op(a2);
    tb_dma_burst dma_read = dma_line_read(d1, round % DMA_IDS);
    longint released;
    set_way_mask(CLASS_A, 16'h0001);

    // Fills into way 0 (class A) and way 8 (class C) held at memory
    env.dram.read_held[a1] = 1;
    env.dram.read_held[c1] = 1;
    env.l1s[0].workload.push_back(a1_read);
    wait_memory_read(a1, 0);
    env.l1s[2].workload.push_back(c1_read);
    wait_memory_read(c1, 0);

    // A class-A miss and then a DMA read wait for way 0
    env.l1s[1].workload.push_back(a2_read);
    wait_accepted(a2_read);
    wait_cycles(12);
    env.dma.submit(dma_read);
    wait_addr(dma_read);
    wait_cycles(12);

    // Way 0 is released to the class-A waiter, and its mask moves to way 8 meanwhile
    env.dram.read_held.delete(a1);
    released = env.now;
    wait_cycles(round % 20);
    set_way_mask(CLASS_A, 16'h0100);
    dma_wait(dma_read, 3000);
    if (dma_read.done) begin
      if (dma_read.done_cycle - released > dma_latency_max)
        dma_latency_max = dma_read.done_cycle - released;
      if (!a2_read.done) still_waiting++;
      check_line_way(d1, 16'h0001, "W1 DMA read");
    end
    env.dram.read_held.delete(c1);
    wait_op(a2_read);
    wait_op(c1_read);
    wait_quiet();
  end
  $display(
      "MEASURED W1: %0d rounds, the DMA read finished at most %0d cycles after way 0 was released, in %0d rounds while the class-A miss still waited for way 8",
      ROUNDS, dma_latency_max, still_waiting);
  partition_end_checks();
endtask

// Class A owns way 0 alone. Several L1s of another class send a stream of AMOs to a counter that
// class A brought into way 0, and class A then misses on another line of the set.
task automatic test_partition_w2_amo_stream();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned STREAMERS = 8;
  localparam int unsigned AMOS = 60;
  longint latency_max = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 4;
  cfg.core_issue_percent = 100;
  cfg.source_gap_percent = 0;
  partition_start(STREAMERS + 1, 4);
  set_l1_class(0, CLASS_A);
  for (int i = 1; i <= STREAMERS; i++) set_l1_class(i, CLASS_B);
  set_way_mask(CLASS_A, 16'h0001);
  set_way_mask(CLASS_B, 16'hFFFE);
  set_way_mask(0, 16'hFFFE);
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    int unsigned set = 20 + 11 * round;
    line_key_t counter = pool_line(set, 1);
    line_key_t other = pool_line(set, 2);
    tb_op amos[$];
    tb_op miss = readline_op(other);
    bit [63:0] start_value = initial_line(counter)[63:0];
    bit [63:0] olds[$];
    run_op(0, readline_op(counter));
    check_line_way(counter, 16'h0001, "W2 counter");

    // The stream, then the class-A miss in its middle
    for (int i = 1; i <= STREAMERS; i++)
      for (int k = 0; k < AMOS; k++) begin
        tb_op amo = atomic_op(OP_AMO, counter, 0, 1, AMO_ADD, 1);
        amos.push_back(amo);
        env.l1s[i].workload.push_back(amo);
      end
    wait_cycles(150);
    env.l1s[0].workload.push_back(miss);
    wait_op(miss, 8000);
    if (miss.done) begin
      if (miss.done_cycle - miss.accept_cycle > latency_max)
        latency_max = miss.done_cycle - miss.accept_cycle;
      tb_log::check(miss.done_cycle - miss.accept_cycle <= 4000, $sformatf(
                    "W2: class-A miss beside the AMO stream took %0d cycles, limit 4000",
                    miss.done_cycle - miss.accept_cycle));
    end
    run_programs();
    begin
      longint last_amo = 0;
      foreach (amos[i]) if (amos[i].done_cycle > last_amo) last_amo = amos[i].done_cycle;
      tb_log::check(last_amo > miss.done_cycle, $sformatf(
                    "W2: the AMO stream ended at cycle %0d, before the class-A miss finished at %0d",
                    last_amo, miss.done_cycle));
    end

    // Every AMO returned a distinct step of the counter
    if (tb_log::errors != 0) break;
    foreach (amos[i]) olds.push_back(amos[i].value);
    olds.sort();
    foreach (olds[i])
      if (olds[i] != start_value + i) begin
        tb_log::error($sformatf("W2: AMO %0d of %0d on %h returned %h, expected %h in order", i,
                                olds.size(), counter, olds[i], start_value + i));
        break;
      end
  end
  $display("MEASURED W2: class-A miss beside %0d AMOs from %0d L1s, at most %0d cycles (limit 4000)",
           STREAMERS * AMOS, STREAMERS, latency_max);
  partition_end_checks();
endtask

// UPDATE flits for a line logged since a point of the log
function automatic int unsigned updates_since(int unsigned log_start, line_key_t line);
  int unsigned count = 0;
  for (int r = log_start; r < env.creq_log.size(); r++)
    if (env.creq_log[r].line == line && env.creq_log[r].op == CREQ_UPDATE) count++;
  return count;
endfunction

task automatic wait_updates(int unsigned log_start, line_key_t line, int unsigned count,
                            int unsigned limit = 2000);
  int unsigned waited = 0;
  while (updates_since(log_start, line) < count && waited < limit && tb_log::errors == 0) begin
    wait_cycles(1);
    waited++;
  end
  tb_log::check(updates_since(log_start, line) >= count, $sformatf(
                "%0d of %0d UPDATE messages for line %h within %0d cycles",
                updates_since(log_start, line), count, line, limit));
endtask

// Way 0, the only way of class A, is locked by an UPDATE whose acks are held back. Class A then
// misses while its mask moves to ways 8 to 15, which are free. The miss is sent from 8 cycles
// before to 8 cycles after the mask write and must not wait for the UPDATE.
task automatic test_partition_w3_mask_write_in_flight();
  localparam int unsigned OFFSETS = 17;
  localparam int unsigned ACK_DELAY = 1500;
  localparam int unsigned MISS_LIMIT = 600;
  longint latency_max = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 1;
  cfg.source_gap_percent = 0;
  cfg.core_issue_percent = 100;
  cfg.l1_capacity = 32;
  partition_start(6, 4);
  set_l1_class(0, CLASS_A);
  for (int i = 1; i < 6; i++) set_l1_class(i, CLASS_B);
  set_way_mask(CLASS_B, 16'h00FE);
  set_way_mask(0, 16'h00FE);
  for (int round = 0; round < OFFSETS && tb_log::errors == 0; round++) begin
    int offset = round - OFFSETS / 2;
    int unsigned set = 30 + 13 * round;
    line_key_t held = pool_line(set, 1);
    line_key_t fresh = pool_line(set, 2);
    tb_op write = store_op(held, 1, '1, random_data());
    tb_op miss = readline_op(fresh);
    int unsigned log_start = env.creq_log.size();
    longint mask_written;
    longint issued;
    set_way_mask(CLASS_A, 16'h0001);
    run_op(0, readline_op(held));
    check_line_way(held, 16'h0001, "W3 line of class A");
    for (int i = 1; i <= 4; i++) run_op(i, load_op(held, 0));

    // An UPDATE to four slow sharers keeps way 0 locked
    for (int i = 1; i <= 4; i++) env.l1s[i].answer_delay = ACK_DELAY;
    env.l1s[5].workload.push_back(write);
    wait_updates(log_start, held, 4);

    // The class-A miss around the mask write
    fork
      begin
        wait_cycles(offset > 0 ? offset : 0);
        issued = env.now;
        env.l1s[0].workload.push_back(miss);
      end
      begin
        wait_cycles(offset < 0 ? -offset : 0);
        set_way_mask(CLASS_A, 16'hFF00);
        mask_written = env.now;
      end
    join
    wait_op(miss, ACK_DELAY);
    if (miss.done) begin
      longint from = (issued > mask_written) ? issued : mask_written;
      if (miss.done_cycle - from > latency_max) latency_max = miss.done_cycle - from;
      tb_log::check(miss.done_cycle - from <= MISS_LIMIT, $sformatf(
                    "W3 offset %0d: the class-A miss finished %0d cycles after the mask write, limit %0d",
                    offset, miss.done_cycle - from, MISS_LIMIT));
      tb_log::check(!write.done, $sformatf(
                    "W3 offset %0d: the UPDATE finished before the class-A miss", offset));
      check_line_way(fresh, 16'hFF00, "W3 class-A miss");
    end
    for (int i = 1; i <= 4; i++) env.l1s[i].answer_delay = 0;
    wait_op(write, 2 * ACK_DELAY);
    wait_quiet();
  end
  $display(
      "MEASURED W3: %0d offsets of the miss around the mask write, each finished at most %0d cycles after the later of the two (limit %0d), the UPDATE ahead held for %0d cycles",
      OFFSETS, latency_max, MISS_LIMIT, ACK_DELAY);
  partition_end_checks();
endtask

// The miss throughput figure with four classes of two L1s each on disjoint masks
task automatic test_partition_w4_miss_throughput();
  localparam int unsigned SETS_USED = 128;
  line_list_t dirty_lines[CLASS_N];
  line_list_t new_lines[CLASS_N];
  int unsigned lines = 0;
  int unsigned reads_before;
  int unsigned writes_before;
  int unsigned first_done;
  longint started;
  longint cycles;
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
        dirty_lines[c].push_back(pool_line(64 + s, 1 + 4 * c + t));
        new_lines[c].push_back(pool_line(64 + s, 17 + 4 * c + t));
        lines++;
      end

  // Every way of the sets dirty, each class in its own ways
  for (int c = 0; c < CLASS_N; c++)
    foreach (dirty_lines[c][i])
      env.l1s[2*c+i%2].workload.push_back(store_op(dirty_lines[c][i], i % 4, '1, random_data()));
  run_programs();

  // Reads of new lines, each evicting a dirty line of its own class
  env.clear_figures();
  reads_before  = env.dram.reads_done;
  writes_before = env.dram.writes_done;
  started       = env.now;
  for (int i = 0; i < lines / CLASS_N; i++)
    for (int c = 0; c < CLASS_N; c++)
      env.l1s[2*c+i%2].workload.push_back(readline_op(new_lines[c][i]));
  run_programs();
  cycles = env.dram.last_read_done - started;
  first_done = env.dram.read_done_cycles.size() - lines;
  steady = env.dram.read_done_cycles[first_done+3*lines/4] -
      env.dram.read_done_cycles[first_done+lines/4];
  rate = real'(lines / 2) / real'(steady);
  $display(
      "MEASURED W4 miss throughput, four classes on disjoint masks, 80-cycle memory, whole-burst R beats: %0d lines read and %0d written in %0d cycles, %0.3f lines per cycle over the steady middle half (target 0.25), peak %0d misses in flight",
      env.dram.reads_done - reads_before, env.dram.writes_done - writes_before, cycles, rate,
      env.dram.peak_reads);
  tb_log::check(env.dram.reads_done - reads_before == lines, $sformatf(
                "%0d memory reads for %0d missing lines", env.dram.reads_done - reads_before, lines));
  tb_log::check(env.dram.writes_done - writes_before >= lines * 3 / 4, $sformatf(
                "%0d write-backs for %0d dirty victims", env.dram.writes_done - writes_before, lines));
  tb_log::check(steady <= 4 * (lines / 2), $sformatf(
                "%0.4f lines per cycle over the steady part, target 0.25", rate));
  for (int c = 0; c < CLASS_N; c++)
    tb_log::check(env.ref_model.partition.taken[c] == 2 * lines / CLASS_N, $sformatf(
                  "class %0d took %0d ways for %0d lines", c, env.ref_model.partition.taken[c],
                  2 * lines / CLASS_N));
  partition_end_checks(0);
endtask

// Whole-line DMA writes whose AWIDs belong to the consumers' class install into the consumers'
// ways, and DMA reads of another class stream over the same sets without evicting them
task automatic test_partition_w5_dma_install();
  localparam int unsigned SETS_USED = 8;
  line_list_t packets;
  line_list_t streamed;
  tb_dma_burst writes[$];
  tb_dma_burst reads[$];
  int unsigned wrong_way = 0;
  int unsigned packet_reads = 0;
  longint installs_at;
  partition_start(4, 4);
  for (int i = 0; i < 4; i++) set_l1_class(i, CLASS_A);
  set_l1_class(probe, CLASS_B);
  for (int id = 0; id < DMA_IDS; id++) set_dma_class(1, id, id < 4 ? CLASS_A : CLASS_B);
  set_dma_classes(0, CLASS_B);
  set_way_mask(CLASS_A, 16'h000F);
  set_way_mask(CLASS_B, 16'hFFF0);
  set_way_mask(0, 16'hFFF0);
  for (int s = 0; s < SETS_USED; s++) begin
    for (int t = 1; t <= 4; t++) packets.push_back(pool_line(60 + 5 * s, t));
    for (int t = 100; t < 140; t++) streamed.push_back(pool_line(60 + 5 * s, t));
  end
  streamed.shuffle();

  // Packets in, with the reads streaming beside them
  installs_at = env.now;
  foreach (packets[i]) writes.push_back(dma_line_write(packets[i], i % 4));
  foreach (streamed[i]) reads.push_back(dma_line_read(streamed[i], 4 + i % 12));
  fork
    foreach (writes[i]) begin
      env.dma.submit(writes[i]);
      wait_cycles(env.rng.below(30));
    end
    foreach (reads[i]) begin
      while (env.dma.outstanding() + env.dma.ar_queue.size() >= 12 && tb_log::errors == 0)
        wait_cycles(1);
      env.dma.submit(reads[i]);
      wait_cycles(env.rng.below(4));
    end
    // Each packet's way as it is answered
    foreach (writes[i]) begin
      dma_wait(writes[i]);
      if (line_way(packets[i]) < 0 || line_way(packets[i]) >= 4) wrong_way++;
      check_line_way(packets[i], 16'h000F, $sformatf("W5 %s at its B", writes[i].describe()));
    end
  join
  run_programs();

  // The consumers find every packet in the slice
  for (int i = 0; i < 4; i++)
    foreach (packets[k]) if (k % 4 == i) env.l1s[i].workload.push_back(readline_op(packets[k]));
  run_programs();
  foreach (packets[i]) packet_reads += memory_reads(packets[i]);
  foreach (streamed[i])
    if (line_way(streamed[i]) >= 0 && line_way(streamed[i]) < 4) wrong_way++;
  $display(
      "MEASURED W5: %0d packets written by DMA into class A's ways (%0d ways taken by class A), %0d DMA reads streamed by class B (%0d ways taken), %0d memory reads of packets, %0d lines outside their class's ways",
      packets.size(), env.ref_model.partition.taken[CLASS_A], streamed.size(),
      env.ref_model.partition.taken[CLASS_B], packet_reads, wrong_way);
  tb_log::check(packet_reads == 0, $sformatf(
                "%0d memory reads of packet lines that DMA wrote whole", packet_reads));
  tb_log::check(env.ref_model.partition.taken[CLASS_A] == packets.size(), $sformatf(
                "class A took %0d ways for %0d packets", env.ref_model.partition.taken[CLASS_A],
                packets.size()));
  tb_log::check(wrong_way == 0, $sformatf("%0d lines outside their class's ways", wrong_way));
  partition_end_checks();
endtask

// Class A owns way 0 alone, where a line has four sharers, and four other L1s stream writes to
// it, each an UPDATE. Class A then misses on another line of the set.
task automatic test_partition_update_stream();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned WRITES = 40;
  longint latency_max = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 4;
  cfg.core_issue_percent = 100;
  cfg.source_gap_percent = 0;
  cfg.l1_capacity = 16;
  partition_start(9, 4);
  set_l1_class(0, CLASS_A);
  for (int i = 1; i < 9; i++) set_l1_class(i, CLASS_B);
  set_way_mask(CLASS_A, 16'h0001);
  set_way_mask(CLASS_B, 16'hFFFE);
  set_way_mask(0, 16'hFFFE);
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    int unsigned set = 25 + 17 * round;
    line_key_t shared = pool_line(set, 1);
    tb_op miss = readline_op(pool_line(set, 2));
    tb_op writes[$];
    int unsigned log_start = env.creq_log.size();
    longint last_write = 0;
    run_op(0, readline_op(shared));
    check_line_way(shared, 16'h0001, "update stream line");
    for (int i = 1; i <= 4; i++) run_op(i, load_op(shared, 0));
    for (int i = 5; i <= 8; i++)
      for (int k = 0; k < WRITES; k++) begin
        tb_op write = random_store(shared, 0);
        writes.push_back(write);
        env.l1s[i].workload.push_back(write);
      end
    wait_updates(log_start, shared, 8);
    env.l1s[0].workload.push_back(miss);
    wait_op(miss, 8000);
    run_programs();
    foreach (writes[i]) if (writes[i].done_cycle > last_write) last_write = writes[i].done_cycle;
    if (miss.done) begin
      if (miss.done_cycle - miss.accept_cycle > latency_max)
        latency_max = miss.done_cycle - miss.accept_cycle;
      tb_log::check(miss.done_cycle - miss.accept_cycle <= 4000, $sformatf(
                    "class-A miss beside the UPDATE stream took %0d cycles, limit 4000",
                    miss.done_cycle - miss.accept_cycle));
      tb_log::check(last_write > miss.done_cycle, $sformatf(
                    "the write stream ended at cycle %0d, before the class-A miss finished at %0d",
                    last_write, miss.done_cycle));
    end
  end
  $display(
      "MEASURED update stream: class-A miss beside %0d writes to a line with four sharers, at most %0d cycles (limit 4000), %0d UPDATE messages in all",
      4 * WRITES, latency_max, env.creq_messages[CREQ_UPDATE]);
  partition_end_checks();
endtask

// While a class-A miss waits behind an AMO stream in way 0 and its set is gated, another L1
// sends a WR and then a RD to a line of that set. The RD must return the written bytes.
task automatic test_partition_gate_order();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned PAIRS = 6;
  localparam int unsigned STREAMERS = 8;
  int unsigned checked = 0;
  int unsigned while_waiting = 0;
  int unsigned sender;
  cfg.hop_min = 1;
  cfg.hop_max = 4;
  cfg.core_issue_percent = 100;
  cfg.source_gap_percent = 0;
  partition_start(STREAMERS + 2, 4);
  sender = STREAMERS + 1;
  set_l1_class(0, CLASS_A);
  for (int i = 1; i <= sender; i++) set_l1_class(i, CLASS_B);
  set_way_mask(CLASS_A, 16'h0001);
  set_way_mask(CLASS_B, 16'hFFFE);
  set_way_mask(0, 16'hFFFE);
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    int unsigned set = 35 + 19 * round;
    line_key_t counter = pool_line(set, 1);
    line_key_t target = pool_line(set, 3);
    tb_op miss = readline_op(pool_line(set, 2));
    run_op(0, readline_op(counter));
    run_op(sender, readline_op(target));
    for (int i = 1; i <= STREAMERS; i++)
      for (int k = 0; k < 80; k++)
        env.l1s[i].workload.push_back(atomic_op(OP_AMO, counter, 8, 1, AMO_ADD, 1));
    wait_cycles(150);
    env.l1s[0].workload.push_back(miss);
    wait_accepted(miss);

    // WR then RD of one line of the gated set, from one L1
    for (int pair = 0; pair < PAIRS && tb_log::errors == 0; pair++) begin
      beat_t beat = beat_t'(env.rng.below(BEATS));
      data_t data = random_data();
      tb_op write = store_op(target, beat, '1, data);
      tb_op read = readline_op(target);
      longint unsigned key = {env.l1s[sender].id, target};
      env.l1s[sender].workload.push_back(write);
      env.l1s[sender].workload.push_back(read);
      wait_op(read, 8000);
      wait_op(write, 8000);
      if (!read.done || !write.done) break;
      if (!miss.done || miss.done_cycle > read.accept_cycle) while_waiting++;
      if (write.accept_cycle < 0 || read.accept_cycle <= write.accept_cycle) continue;
      checked++;
      tb_log::check(env.served_line.exists(key) && env.served_line[key][128*beat+:128] == data,
                    $sformatf(
                    "gate order: RD of line %h accepted at %0d after the WR accepted at %0d returned beat %0d = %h, expected the written %h",
                    target, read.accept_cycle, write.accept_cycle, beat,
                    env.served_line.exists(key) ? env.served_line[key][128*beat+:128] : '0, data));
    end
    wait_op(miss, 8000);
    run_programs();
  end
  $display(
      "MEASURED gate order: %0d WR-then-RD pairs checked, %0d of them sent while the class-A miss waited",
      checked, while_waiting);
  tb_log::check(checked == ROUNDS * PAIRS, $sformatf(
                "only %0d of %0d WR-then-RD pairs arrived in order", checked, ROUNDS * PAIRS));
  tb_log::check(while_waiting != 0, "no WR-then-RD pair arrived while the class-A miss waited");
  partition_end_checks();
endtask

// Way 0, the only way of class A, is locked by an UPDATE whose acks arrive late. The UPDATE's
// completion is the only release of the way and must wake the class-A miss that waits for it.
task automatic test_partition_update_release();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned ACK_DELAY = 600;
  localparam int unsigned WAKE_LIMIT = 400;
  longint wake_max = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 4;
  cfg.core_issue_percent = 100;
  cfg.l1_capacity = 16;
  partition_start(5, 4);
  set_l1_class(0, CLASS_A);
  for (int i = 1; i < 5; i++) set_l1_class(i, CLASS_B);
  set_way_mask(CLASS_A, 16'h0001);
  set_way_mask(CLASS_B, 16'hFFFE);
  set_way_mask(0, 16'hFFFE);
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    int unsigned set = 45 + 23 * round;
    line_key_t shared = pool_line(set, 1);
    tb_op write = store_op(shared, 2, '1, random_data());
    tb_op miss = readline_op(pool_line(set, 2));
    int unsigned log_start = env.creq_log.size();
    int unsigned acks_before = 0;
    run_op(0, readline_op(shared));
    check_line_way(shared, 16'h0001, "update release line");
    for (int i = 1; i <= 3; i++) run_op(i, load_op(shared, 0));
    for (int i = 1; i <= 3; i++) begin
      acks_before += env.l1s[i].acks_sent;
      env.l1s[i].answer_delay = ACK_DELAY;
    end
    env.l1s[4].workload.push_back(write);
    wait_updates(log_start, shared, 3);

    // The acks leave late; the victim invalidation's cleanups later on do not
    while (env.l1s[1].acks_sent + env.l1s[2].acks_sent + env.l1s[3].acks_sent < acks_before + 3 &&
           tb_log::errors == 0)
      wait_cycles(1);
    for (int i = 1; i <= 3; i++) env.l1s[i].answer_delay = 0;
    env.l1s[0].workload.push_back(miss);
    wait_accepted(miss);
    wait_op(write, 3 * ACK_DELAY);
    wait_op(miss, 3 * ACK_DELAY);
    if (miss.done && write.done) begin
      if (miss.done_cycle - write.done_cycle > wake_max) wake_max = miss.done_cycle - write.done_cycle;
      tb_log::check(miss.accept_cycle < write.done_cycle, $sformatf(
                    "update release: the miss was accepted at %0d, after the UPDATE completed at %0d",
                    miss.accept_cycle, write.done_cycle));
      tb_log::check(miss.done_cycle - write.done_cycle <= WAKE_LIMIT, $sformatf(
                    "update release: the class-A miss finished %0d cycles after the UPDATE's WACK, limit %0d",
                    miss.done_cycle - write.done_cycle, WAKE_LIMIT));
      check_line_way(miss.line, 16'h0001, "update release miss");
    end
    wait_quiet();
  end
  $display(
      "MEASURED update release: the class-A miss finished at most %0d cycles after the WACK of the UPDATE that held its way (limit %0d)",
      wake_max, WAKE_LIMIT);
  partition_end_checks();
endtask

// A class-A read and then a class-B read of one missing line while class A's only way is
// locked by a held fill. The class-B read waits although its class has free ways, and the line
// goes into way 0.
task automatic test_partition_two_classes_one_line();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned HOLD = 300;
  cfg.hop_min = 1;
  cfg.hop_max = 2;
  cfg.core_issue_percent = 100;
  partition_start(3, 4);
  set_l1_class(0, CLASS_A);
  set_l1_class(1, CLASS_A);
  set_l1_class(2, CLASS_B);
  set_way_mask(CLASS_A, 16'h0001);
  set_way_mask(CLASS_B, 16'hFFFE);
  set_way_mask(0, 16'hFFFE);
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    int unsigned set = 50 + 29 * round;
    line_key_t blocker = pool_line(set, 1);
    line_key_t line = pool_line(set, 2);
    tb_op block = readline_op(blocker);
    tb_op older = readline_op(line);
    tb_op younger = readline_op(line);
    longint released;
    env.dram.read_held[blocker] = 1;
    env.l1s[0].workload.push_back(block);
    wait_memory_read(blocker, memory_reads(blocker));
    env.l1s[1].workload.push_back(older);
    wait_accepted(older);
    wait_cycles(10);
    env.l1s[2].workload.push_back(younger);
    wait_accepted(younger);
    wait_cycles(HOLD);
    tb_log::check(!younger.done && memory_reads(line) == 0, $sformatf(
                  "two classes: the class-B read of %h finished or reached memory ahead of the waiting class-A read",
                  line));
    env.dram.read_held.delete(blocker);
    released = env.now;
    wait_op(older);
    wait_op(younger);
    wait_quiet();
    tb_log::check(younger.done_cycle > released, $sformatf(
                  "two classes: the class-B read finished at %0d, before way 0 was released at %0d",
                  younger.done_cycle, released));
    tb_log::check(memory_reads(line) == 1, $sformatf(
                  "two classes: %0d memory reads of the line", memory_reads(line)));
    check_line_way(line, 16'h0001, "two classes, the older request's class");
  end
  $display("MEASURED two classes one line: %0d rounds, the line always went to class A's way",
           ROUNDS);
  partition_end_checks();
endtask
