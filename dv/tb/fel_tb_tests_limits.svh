// Full tables, locked ways and back-to-back requests

// Requests to one line arriving in consecutive cycles
task automatic test_same_line_back_to_back();
  cfg.source_gap_percent = 0;
  cfg.sink_stall_percent = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 1;
  cfg.core_issue_percent = 100;
  start(4, 4);
  for (int round = 0; round < 12; round++) begin
    line_key_t line = pool_line(60 + round, 3);
    int unsigned reads_before = env.dram.line_reads.exists(line) ? env.dram.line_reads[line] : 0;
    tb_op first;
    tb_op second;
    case (round % 4)
      0: begin
        first  = load_op(line, 0);
        second = load_op(line, 1);
      end
      1: begin
        first  = random_store(line, 50);
        second = load_op(line, 2);
      end
      2: begin
        first  = load_op(line, 3);
        second = random_store(line, 50);
      end
      default: begin
        first  = random_store(line, 50);
        second = random_store(line, 50);
      end
    endcase
    env.l1s[0].workload.push_back(first);
    wait_cycles(round / 4);
    env.l1s[1].workload.push_back(second);
    wait_op(first);
    wait_op(second);
    wait_quiet();
    tb_log::check(env.dram.line_reads[line] == reads_before + 1, $sformatf(
                  "round %0d: %0d memory reads of one missing line",
                  round,
                  env.dram.line_reads[line] - reads_before
                  ));

    // Same again with the line resident and shared
    run_op(2, load_op(line, 4));
    env.l1s[0].workload.push_back(random_store(line, 50));
    env.l1s[1].workload.push_back(load_op(line, 5));
    env.l1s[3].workload.push_back(random_store(line, 50));
    run_programs();
  end
  end_checks();
endtask

// Misses and writes to one set in consecutive cycles with every way valid
task automatic test_same_set_back_to_back();
  line_list_t resident;
  cfg.source_gap_percent = 0;
  cfg.sink_stall_percent = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 1;
  cfg.core_issue_percent = 100;
  start(4, 4);
  for (int t = 1; t <= 16; t++) resident.push_back(pool_line(70, t));
  warm_lines(resident);
  for (int round = 0; round < 8; round++) begin
    line_key_t a = pool_line(70, 17 + 2 * round);
    line_key_t b = pool_line(70, 18 + 2 * round);
    env.l1s[0].workload.push_back(store_op(a, round % 4, '1, random_data()));
    wait_cycles(round % 3);
    env.l1s[1].workload.push_back(store_op(b, round % 4, '1, random_data()));
    env.l1s[2].workload.push_back(load_op(pool_line(70, 1 + round), 0));
    run_programs();
  end
  end_checks();
endtask

// A partial write to an unshared line, then at once a miss to its set with every other way valid
task automatic test_partial_write_then_miss();
  line_list_t resident;
  cfg.source_gap_percent = 0;
  cfg.sink_stall_percent = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 1;
  cfg.core_issue_percent = 100;
  start(2, 4);
  for (int t = 1; t <= 16; t++) resident.push_back(pool_line(80, t));
  warm_lines(resident);
  for (int i = 0; i < 16; i++) begin
    env.l1s[0].workload.push_back(store_op(resident[i], 1, 16'h0FF0, random_data()));
    env.l1s[1].workload.push_back(load_op(pool_line(80, 17 + i), 0));
    run_programs();
  end
  end_checks();
endtask

// More misses to one set than it has ways
task automatic test_way_locked_set();
  line_list_t lines;
  cfg.dram_latency_min   = 200;
  cfg.dram_latency_max   = 200;
  cfg.core_issue_percent = 100;
  cfg.core_outstanding   = 4;
  cfg.source_gap_percent = 0;
  start(8, 4);
  for (int t = 1; t <= 28; t++) lines.push_back(pool_line(40, t));
  foreach (lines[i]) env.l1s[i%8].workload.push_back(load_op(lines[i], i % WORDS_PER_LINE));
  run_programs();
  $display("MEASURED set locked: peak %0d reads in flight to one set, %0d overall",
           env.dram.peak_set_reads, env.dram.peak_reads);
  tb_log::check(env.dram.peak_set_reads >= WAYS, $sformatf(
                "only %0d misses of one set were in flight together, every way was never locked",
                env.dram.peak_set_reads
                ));

  // Stores to every line, again more than the ways
  foreach (lines[i]) env.l1s[(i+3)%8].workload.push_back(random_store(lines[i], 50));
  run_programs();
  env.print_histogram();
  end_checks();
endtask

// One hot line with a slow sharer and many writers fills the wait buffer
task automatic test_wait_buffer_full();
  line_key_t  hot = pool_line(44, 1);
  line_list_t others = pool_of_sets(45, 1, 8);
  cfg.store_buffer_depth = 8;
  cfg.core_issue_percent = 100;
  start(12, 4);
  for (int i = 0; i < 4; i++) run_op(i, load_op(hot, i));
  env.l1s[0].answer_delay = 300;
  for (int i = 1; i < 12; i++)
    for (int k = 0; k < 6; k++) env.l1s[i].workload.push_back(random_store(hot, 30));
  random_program(11, 60, others, 30, 0);
  run_programs();
  $display("MEASURED wait buffer: %0d writes to one line, worst request %0d cycles", 11 * 6,
           env.latency_max);
  env.print_histogram();
  end_checks();
endtask

// Coherence table and miss tracker each kept full, then mixed traffic over both
task automatic test_tables_full();
  line_list_t shared = pool_of_sets(50, 4, 6);
  line_list_t fresh = pool_of_sets(90, 8, 9);
  cfg.dram_latency_min   = 150;
  cfg.dram_latency_max   = 200;
  cfg.store_buffer_depth = 8;
  cfg.core_outstanding   = 8;
  cfg.core_issue_percent = 100;
  start(12, 4);
  env.l1s[0].capacity = 64;
  foreach (shared[i]) run_op(0, load_op(shared[i], 0));
  wait_quiet();

  // One write to each shared line, answered late by the sharer
  env.l1s[0].answer_delay = 300;
  foreach (shared[i]) env.l1s[1+i%11].workload.push_back(random_store(shared[i], 30));
  run_programs();
  $display("MEASURED tables full: peak %0d shared writes open", env.peak_open_writes);
  tb_log::check(env.peak_open_writes >= CTAB_N, $sformatf(
                "coherence table never full: peak %0d shared writes open", env.peak_open_writes));

  // Misses from every L1 at once
  foreach (fresh[i]) env.l1s[1+i%11].workload.push_back(load_op(fresh[i], i % WORDS_PER_LINE));
  run_programs();
  $display("MEASURED tables full: peak %0d misses in flight", env.dram.peak_reads);
  tb_log::check(env.dram.peak_reads == MSHR_N, $sformatf(
                "miss tracker never full: peak %0d misses in flight", env.dram.peak_reads));

  // Both at once, with dirty victims
  env.clear_figures();
  for (int i = 1; i < 12; i++) begin
    random_program(i, 40, shared, 60, 20);
    random_program(i, 20, fresh, 50, 0);
  end
  run_programs();
  env.print_histogram();
  end_checks();
endtask

// A read parked behind a write that waits for a coherence entry and then needs none
task automatic test_table_full_waiter_chain();
  line_list_t busy = pool_of_sets(100, 2, 8);
  line_key_t line = pool_line(110, 1);
  tb_op write;
  tb_op read;
  cfg.store_buffer_depth = 16;
  cfg.core_issue_percent = 100;
  start(4, 4);
  env.l1s[3].capacity = 32;
  foreach (busy[i]) run_op(3, load_op(busy[i], 0));
  run_op(2, load_op(line, 0));
  env.l1s[3].answer_delay = 1500;
  foreach (busy[i]) env.l1s[1].workload.push_back(store_op(busy[i], 0, 16'h00FF, random_data()));
  wait_cycles(200);
  write = store_op(line, 2, '1, random_data());
  env.l1s[0].workload.push_back(write);
  wait_cycles(20);
  read = load_op(line, 4);
  env.l1s[1].workload.push_back(read);
  wait_cycles(50);
  tb_log::check(env.l1s[2].holds(line), "sharer lost its copy before the planned drop");
  env.l1s[2].drop_line(line);
  wait_op(write, 6000);
  wait_op(read, 6000);
  $display("MEASURED parked read: write done %0d cycles and read %0d cycles after issue",
           write.done_cycle - write.issue_cycle, read.done_cycle - read.issue_cycle);
  run_programs();
  end_checks();
endtask

// A woken waiter that no longer needs its held entry passes the hold on
task automatic test_hold_pass_on();
  line_list_t busy = pool_of_sets(240, 2, 8);
  line_key_t first_line = pool_line(250, 1);
  line_key_t second_line = pool_line(250, 2);
  tb_op first_write;
  tb_op second_write;
  longint slow_answers;
  cfg.store_buffer_depth = 20;
  cfg.core_issue_percent = 100;
  start(6, 4);
  env.l1s[3].capacity = 32;
  run_op(4, load_op(busy[0], 0));
  for (int i = 1; i < busy.size(); i++) run_op(3, load_op(busy[i], 0));
  run_op(2, load_op(first_line, 0));
  run_op(5, load_op(second_line, 0));

  // Sixteen UPDATEs: one answered soon, fifteen much later
  env.l1s[4].answer_delay = 600;
  env.l1s[3].answer_delay = 4000;
  foreach (busy[i]) env.l1s[1].workload.push_back(store_op(busy[i], 0, 16'h00FF, random_data()));
  wait_cycles(100);
  first_write = store_op(first_line, 1, '1, random_data());
  env.l1s[0].workload.push_back(first_write);
  wait_cycles(20);
  second_write = store_op(second_line, 1, '1, random_data());
  env.l1s[1].workload.push_back(second_write);
  wait_cycles(100);

  // The first waiter's only sharer leaves, so it needs no entry when woken
  tb_log::check(env.l1s[2].holds(first_line), "sharer lost its copy before the planned drop");
  env.l1s[2].drop_line(first_line);
  slow_answers = env.now + 3500;
  wait_op(first_write, 3000);
  wait_op(second_write, 3000);
  $display("MEASURED hold pass-on: writes done %0d and %0d cycles after issue",
           first_write.done_cycle - first_write.issue_cycle,
           second_write.done_cycle - second_write.issue_cycle);
  tb_log::check(second_write.done_cycle < slow_answers, $sformatf(
                "second waiter done at %0d, after the slow answers at %0d freed entries",
                second_write.done_cycle,
                slow_answers
                ));
  env.l1s[3].answer_delay = 0;
  env.l1s[4].answer_delay = 0;
  run_programs();
  end_checks();
endtask
