// Directed cases from the protocol and pipeline model counterexamples

task automatic tight_timing();
  cfg.source_gap_percent = 0;
  cfg.sink_stall_percent = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 1;
  cfg.core_issue_percent = 100;
endtask

// Counterexample 2: a miss picks as victim the way that the operation directly ahead has just
// made shared (even rounds) or dirty (odd rounds)
task automatic test_victim_changed_ahead();
  int unsigned back_to_back = 0;
  int unsigned evicted = 0;
  int unsigned chosen = 0;
  line_list_t trial;
  tight_timing();
  start(4, 4);

  // Lines are warmed one at a time, so every set fills its ways in the same order and a lone
  // miss after the same warm-up shows which resident line the victim choice takes
  for (int t = 1; t <= WAYS; t++) trial.push_back(pool_line(9, t));
  foreach (trial[i]) run_op(probe, readline_op(trial[i]));
  run_op(1, load_op(pool_line(9, WAYS + 1), 0));
  foreach (trial[i]) begin
    way_t way;
    if (!backdoor_find(trial[i], way)) chosen = i;
  end

  for (int round = 0; round < 16; round++) begin
    line_list_t resident;
    line_key_t oldest;
    tb_op ahead;
    tb_op miss;
    way_t way;
    for (int t = 1; t <= WAYS; t++) resident.push_back(pool_line(10 + round, t));
    foreach (resident[i]) run_op(probe, readline_op(resident[i]));
    oldest = resident[chosen];
    ahead = (round % 2 == 0) ? load_op(oldest, 0) : store_op(oldest, 1, 16'h0FF0, random_data());
    miss = load_op(pool_line(10 + round, WAYS + 1), 0);
    env.l1s[0].workload.push_back(ahead);
    wait_cycles(1);
    env.l1s[1].workload.push_back(miss);
    wait_op(ahead);
    wait_op(miss);
    run_programs();
    if (ahead.accept_cycle >= 0 && miss.accept_cycle == ahead.accept_cycle + 1) back_to_back++;
    if (!backdoor_find(oldest, way)) evicted++;
  end
  $display("MEASURED victim changed ahead: %0d of 16 pairs back to back, %0d evicted the line",
           back_to_back, evicted);
  tb_log::check(back_to_back != 0, "the hit and the miss never entered in consecutive cycles");
  end_checks();
endtask

// Counterexample 3: reads of one missing line arriving in consecutive cycles past the target list
task automatic test_merge_back_to_back();
  tight_timing();
  cfg.dram_latency_min = 150;
  cfg.dram_latency_max = 150;
  start(8, 4);
  for (int round = 0; round < 4; round++) begin
    line_key_t line = pool_line(30 + round, 1);
    tb_op reads[$];
    for (int k = 0; k < 7; k++) begin
      reads.push_back(load_op(line, k));
      env.l1s[k].workload.push_back(reads[k]);
    end
    foreach (reads[k]) wait_op(reads[k]);
    run_programs();
    tb_log::check(env.dram.line_reads[line] == 1, $sformatf(
                  "round %0d: %0d memory reads for seven reads of one line",
                  round,
                  env.dram.line_reads[line]
                  ));
  end
  end_checks();
endtask

// Counterexample 4: a read arriving as an older waiter of its line is woken must not overtake it
task automatic test_woken_waiter_order();
  int unsigned after_waiter = 0;
  tight_timing();
  start(4, 4);
  for (int round = 0; round < 24; round++) begin
    line_key_t line = pool_line(60 + round, 1);
    data_t first = random_data();
    data_t second = random_data();
    tb_op older;
    tb_op waiter;
    tb_op reader;
    int unsigned log_start;
    bit seen;
    run_op(0, load_op(line, 0));
    wait_quiet();
    env.l1s[0].answer_delay = 40;
    log_start = env.creq_log.size();
    older = store_op(line, 0, '1, first);
    env.l1s[1].workload.push_back(older);
    for (int waited = 0; waited < 500 && !seen; waited++) begin
      @(posedge clk);
      for (int r = log_start; r < env.creq_log.size(); r++)
      if (env.creq_log[r].line == line && env.creq_log[r].op == CREQ_UPDATE) seen = 1;
    end
    waiter = store_op(line, 1, '1, second);
    env.l1s[2].workload.push_back(waiter);

    // The read lands in a window around the UPDATE's last ack
    wait_cycles(30 + round);
    reader = readline_op(line);
    env.l1s[probe].workload.push_back(reader);
    wait_op(older);
    wait_op(waiter);
    wait_op(reader);
    env.l1s[0].answer_delay = 0;
    run_programs();
    if (reader.accept_cycle > waiter.accept_cycle) begin
      after_waiter++;
      tb_log::check(reader.line_value[255:128] == second, $sformatf(
                    "round %0d: read accepted after a waiting write returned beat 1 %h, written %h",
                    round,
                    reader.line_value[255:128],
                    second
                    ));
    end
  end
  $display("MEASURED woken waiter order: %0d of 24 reads arrived behind the waiting write",
           after_waiter);
  tb_log::check(after_waiter != 0, "no read arrived behind the waiting write");
  end_checks();
endtask

// Counterexample 5: a miss parks for a way of a full set in the cycle a fill frees one
task automatic test_park_at_release();
  tight_timing();
  cfg.dram_latency_min = 100;
  cfg.dram_latency_max = 100;
  cfg.axi_ready_percent = 100;
  cfg.core_outstanding = 8;
  start(8, 4);
  for (int round = 0; round < 12; round++) begin
    tb_op misses[$];
    tb_op late[$];
    for (int t = 1; t <= WAYS; t++) begin
      misses.push_back(load_op(pool_line(90 + round, t), 0));
      env.l1s[(t-1)%8].workload.push_back(misses[t-1]);
    end

    // Two reads of one more line, timed across the first fills
    wait_cycles(95 + 3 * round);
    late.push_back(load_op(pool_line(90 + round, WAYS + 1), 1));
    late.push_back(load_op(pool_line(90 + round, WAYS + 1), 2));
    env.l1s[round%8].workload.push_back(late[0]);
    wait_cycles(1);
    env.l1s[(round+1)%8].workload.push_back(late[1]);
    foreach (misses[i]) wait_op(misses[i]);
    foreach (late[i]) wait_op(late[i]);
    run_programs();
  end
  $display("MEASURED park at release: peak %0d misses of one set in flight", env.dram.peak_set_reads);
  tb_log::check(env.dram.peak_set_reads >= WAYS, "the set never had every way locked by misses");
  end_checks();
endtask
