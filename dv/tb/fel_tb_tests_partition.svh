// Way partitioning: classes, masks and victim choice

// Partition registers, kept in step with the model, which learns every write from the APB port
task automatic set_l1_class_id(int unsigned id, int unsigned value);
  int unsigned first = CLASSES_PER_REG * (id / CLASSES_PER_REG);
  bit [31:0] word = env.ref_model.partition.class_map_word(first);
  word[CLASS_W*(id%CLASSES_PER_REG)+:CLASS_W] = CLASS_W'(value);
  apb_write(REG_CLASS_MAP + 12'(4 * (id / CLASSES_PER_REG)), word);
endtask

task automatic set_l1_class(int unsigned l1, int unsigned value);
  set_l1_class_id(env.l1s[l1].id, value);
endtask

task automatic set_dma_class(bit write, int unsigned id, int unsigned value);
  int unsigned first = write ? tb_partition::WR_KEY : tb_partition::RD_KEY;
  bit [31:0] word = env.ref_model.partition.class_map_word(first);
  word[CLASS_W*id+:CLASS_W] = CLASS_W'(value);
  apb_write(write ? REG_DMA_WR_CLASS : REG_DMA_RD_CLASS, word);
endtask

task automatic set_dma_classes(bit write, int unsigned value);
  bit [31:0] word = '0;
  for (int id = 0; id < DMA_IDS; id++) word[CLASS_W*id+:CLASS_W] = CLASS_W'(value);
  apb_write(write ? REG_DMA_WR_CLASS : REG_DMA_RD_CLASS, word);
endtask

task automatic set_way_mask(int unsigned value, way_mask_t ways);
  apb_write(REG_WAY_MASK + 12'(4 * value), 32'(ways), ways == 0);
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

// Ways a line occupies now, or -1
function automatic int line_way(line_key_t line);
  way_t way;
  if (!backdoor_find(line, way)) return -1;
  return int'(way);
endfunction

function automatic int unsigned class_installs(int unsigned value, longint since = 0);
  int unsigned count = 0;
  foreach (env.ref_model.partition.installs[i])
    if (env.ref_model.partition.installs[i].cycle >= since &&
        env.ref_model.partition.installs[i].classes[value])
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
