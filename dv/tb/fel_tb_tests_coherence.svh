// Sharing, directory modes and message counts

// Random loads and stores from many L1s over lines of two sets, more than the ways
task automatic test_shared_random(int unsigned count, int unsigned threshold, int unsigned ops);
  line_key_t pool[$];
  longint started;
  cfg.l1_drop_permille = 2;
  pool = pool_of_sets(9, 2, 20);
  start(count, threshold);
  for (int i = 0; i < count; i++) random_program(i, ops, pool, 40, 30, plus_value("ATOMICS", 0));
  started = env.now;
  run_programs();
  $display("MEASURED %0d L1s, threshold %0d: %0d operations in %0d cycles", count, threshold,
           count * ops, env.now - started);
  env.print_histogram();
  $display("MEASURED write ack after last UPDATE ack: worst %0d cycles over %0d writes",
           env.update_ack_latency_max, env.update_ack_latency_count);
  end_checks();
endtask

// Message counts and ack timing of shared writes, sharers added one at a time
task automatic test_message_counts(int unsigned threshold);
  int unsigned writer;
  cfg.sink_stall_percent = 0;
  start(7, threshold);
  for (int sharers = 1; sharers <= 6; sharers++) begin
    line_key_t line = pool_line(20 + sharers, 5);
    bit broadcast = sharers > threshold;
    for (int round = 0; round < 2; round++) begin
      int unsigned log_start;
      int unsigned updates[$];
      int unsigned expected[$];
      int unsigned bcasts = 0;
      int unsigned others = 0;
      int unsigned acks_before = env.update_ack_latency_count;
      int unsigned bcasts_before = env.bcast_ack_latency_count;
      tb_op write;

      // Register the sharers one after another
      for (int s = 0; s < sharers; s++) begin
        if (!env.l1s[s].holds(line)) run_op(s, load_op(line, s % WORDS_PER_LINE));
        expected.push_back(env.l1s[s].id);
      end
      wait_quiet();

      // Writer is a sharer on even counts and an outsider on odd ones
      writer = (sharers % 2 == 0) ? 0 : sharers;
      log_start = env.creq_log.size();
      write = (round == 0) ? store_op(line, 1, '1, random_data()) :
          store2_op(line, 0, 16'h00FF, random_data(), 2, 16'hFF00, random_data());
      run_op(writer, write);
      wait_quiet();
      for (int r = log_start; r < env.creq_log.size(); r++) begin
        if (env.creq_log[r].line != line) continue;
        if (env.creq_log[r].op == CREQ_UPDATE) updates.push_back(env.creq_log[r].dst);
        else if (env.creq_log[r].op == CREQ_BCAST_INVAL) bcasts++;
        else others++;
      end
      updates.sort();
      expected.sort();
      if (broadcast) begin
        tb_log::check(bcasts == 1 && updates.size() == 0 && others == 0, $sformatf(
                      "threshold %0d, %0d sharers: %0d BCAST_INVAL, %0d UPDATE, %0d other; expected one BCAST_INVAL",
                      threshold,
                      sharers,
                      bcasts,
                      updates.size(),
                      others
                      ));
        tb_log::check(holder_count(line) == 0, $sformatf(
                      "threshold %0d: %0d copies left after a broadcast invalidation",
                      threshold,
                      holder_count(
                          line
                      )
                      ));
        tb_log::check(env.bcast_ack_latency_count == bcasts_before + 1,
                      "broadcast write completion not seen");
      end else begin
        tb_log::check(same_ids(updates, expected) && bcasts == 0 && others == 0, $sformatf(
                      "threshold %0d, %0d sharers: UPDATE to %p, expected %p (%0d BCAST_INVAL, %0d other)",
                      threshold,
                      sharers,
                      updates,
                      expected,
                      bcasts,
                      others
                      ));
        tb_log::check(env.update_ack_latency_count == acks_before + 1,
                      "multicast write completion not seen");
      end
    end
  end
  $display(
      "MEASURED threshold %0d: write ack after the last UPDATE ack, worst %0d cycles (%0d writes)",
      threshold, env.update_ack_latency_max, env.update_ack_latency_count);
  $display(
      "MEASURED threshold %0d: write ack after the last cleanup of a broadcast, worst %0d cycles (%0d writes)",
      threshold, env.bcast_ack_latency_max, env.bcast_ack_latency_count);
  tb_log::check(
      env.update_ack_latency_max <= 4, $sformatf(
      "write ack left %0d cycles after the last UPDATE ack, limit 4", env.update_ack_latency_max));
  tb_log::check(env.bcast_ack_latency_max <= 7, $sformatf(
                "write ack left %0d cycles after the last cleanup, limit 4 after its P2",
                env.bcast_ack_latency_max
                ));
  end_checks();
endtask

// Write ack timing under random traffic with the response port always ready
task automatic test_write_ack_latency(int unsigned threshold);
  line_list_t pool = pool_of_sets(220, 2, 6);
  cfg.sink_stall_percent = 0;
  start(12, threshold);
  for (int i = 0; i < 12; i++) random_program(i, 150, pool, 40, 30);
  run_programs();
  $display("MEASURED write ack after the last UPDATE ack: worst %0d cycles over %0d shared writes",
           env.update_ack_latency_max, env.update_ack_latency_count);
  tb_log::check(env.update_ack_latency_count != 0, "no shared write completed by UPDATE acks");
  tb_log::check(
      env.update_ack_latency_max <= 4, $sformatf(
      "write ack left %0d cycles after the last UPDATE ack, limit 4", env.update_ack_latency_max));
  end_checks();
endtask

// Writes completed by cleanups, one at a time: cycles from the last cleanup to the ack
task automatic test_crossing_cleanup_latency();
  cfg.sink_stall_percent = 0;
  start(6, 1);
  for (int round = 0; round < 8; round++) begin
    line_key_t line = pool_line(225, 1 + round);
    for (int i = 0; i < 1 + round % 5; i++) run_op(i, load_op(line, i));
    wait_quiet();
    run_op(5, random_store(line, 50));
    wait_quiet();
  end
  $display(
      "MEASURED write ack after the last cleanup: worst %0d cycles over %0d writes (limit 4 after its P2)",
      env.bcast_ack_latency_max, env.bcast_ack_latency_count);
  tb_log::check(env.bcast_ack_latency_count >= 6, $sformatf(
                "only %0d writes were completed by cleanups", env.bcast_ack_latency_count));
  tb_log::check(env.bcast_ack_latency_max <= 4 + CLEANUP_TO_P2, $sformatf(
                "write ack left %0d cycles after the last cleanup was accepted, limit %0d",
                env.bcast_ack_latency_max,
                4 + CLEANUP_TO_P2
                ));
  end_checks();
endtask

// Reads merged into a miss, a fifth waiting, and reads behind a waiting write
task automatic test_merged_reads();
  int unsigned ordered = 0;
  cfg.core_issue_percent = 100;
  cfg.dram_latency_min = 120;
  cfg.dram_latency_max = 120;
  cfg.source_gap_percent = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 2;
  start(7, 4);
  for (int round = 0; round < 4; round++) begin
    line_key_t line = pool_line(210 + round, 1);
    tb_op reads[$];
    tb_op write;
    tb_op late_read;
    for (int i = 0; i < 5; i++) begin
      reads.push_back(load_op(line, i));
      env.l1s[i].workload.push_back(reads[i]);
    end
    wait_cycles(10);
    write = store_op(line, 2, '1, random_data());
    env.l1s[5].workload.push_back(write);
    wait_cycles(4);
    late_read = load_op(line, 4);
    env.l1s[6].workload.push_back(late_read);
    foreach (reads[i]) wait_op(reads[i]);
    wait_op(write);
    wait_op(late_read);
    wait_quiet();
    tb_log::check(
        env.dram.line_reads[line] == 1, $sformatf(
        "%0d memory reads for five reads and a write to one missing line", env.dram.line_reads[line]
        ));

    // A read that reached the slice ahead of the write may return the old data
    if (late_read.accept_cycle > write.accept_cycle) begin
      ordered++;
      tb_log::check(late_read.value == write.data[0][63:0], $sformatf(
                    "read behind a waiting write returned %h, written %h",
                    late_read.value,
                    write.data[0][63:0]
                    ));
    end
  end
  tb_log::check(ordered >= 2, $sformatf("only %0d of 4 reads arrived behind their write", ordered));
  end_checks();
endtask

// Cleanups from a sharer crossing a write's UPDATE or BCAST_INVAL
task automatic test_cleanup_crossing(int unsigned threshold);
  start(4, threshold);
  for (int round = 0; round < 24; round++) begin
    line_key_t line = pool_line(130 + round % 6, 1 + round / 6);
    for (int i = 0; i < 3; i++) if (!env.l1s[i].holds(line)) run_op(i, load_op(line, i));
    wait_quiet();
    env.l1s[3].workload.push_back(random_store(line, 50));
    wait_cycles(env.rng.below(12));
    if (env.l1s[round%3].holds(line)) env.l1s[round%3].drop_line(line);
    run_programs();
  end
  end_checks();
endtask

// A new sharer's read and a fifth sharer arriving while an UPDATE is pending
task automatic test_sharer_during_update();
  line_key_t line = pool_line(140, 1);
  tb_op write;
  tb_op reader;
  int unsigned log_start;
  int unsigned bcasts;
  start(7, 4);
  for (int i = 0; i < 4; i++) run_op(i, load_op(line, i));
  env.l1s[0].answer_delay = 200;
  write = store_op(line, 1, '1, random_data());
  env.l1s[4].workload.push_back(write);
  wait_cycles(30);
  reader = load_op(line, 2);
  env.l1s[5].workload.push_back(reader);
  wait_op(write);
  wait_op(reader);
  tb_log::check(reader.accept_cycle > write.accept_cycle,
                "new sharer's read reached the slice before the write");
  tb_log::check(
      reader.value == write.data[0][63:0], $sformatf(
      "read that waited for an UPDATE returned %h, written %h", reader.value, write.data[0][63:0]));
  tb_log::check(reader.done_cycle >= write.done_cycle - 2 * cfg.hop_max, $sformatf(
                "read of a line under UPDATE done at %0d before the write finished at %0d",
                reader.done_cycle,
                write.done_cycle
                ));
  env.l1s[0].answer_delay = 0;
  wait_quiet();

  // Five registrations at threshold four: the next write broadcasts
  log_start = env.creq_log.size();
  run_op(6, store_op(line, 2, '1, random_data()));
  wait_quiet();
  for (int r = log_start; r < env.creq_log.size(); r++)
    if (env.creq_log[r].op == CREQ_BCAST_INVAL && env.creq_log[r].line == line) bcasts++;
  tb_log::check(bcasts == 1, $sformatf(
                "write with five registrations at threshold 4 sent %0d BCAST_INVAL", bcasts));
  end_checks();
endtask

// A delayed broadcast invalidation reaches an L1 that dropped the line and read it again
task automatic test_late_inval_newer_copy();
  line_key_t line = pool_line(120, 1);
  tb_op write;
  tb_op reload;
  int unsigned log_start;
  bit seen;
  start(3, 1);
  run_op(0, load_op(line, 0));
  run_op(1, load_op(line, 1));
  wait_quiet();
  env.l1s[0].coherence_delay = 400;
  log_start = env.creq_log.size();
  write = store_op(line, 0, '1, random_data());
  env.l1s[2].workload.push_back(write);
  for (int waited = 0; waited < 2000 && !seen; waited++) begin
    @(posedge clk);
    for (int r = log_start; r < env.creq_log.size(); r++)
    if (env.creq_log[r].op == CREQ_BCAST_INVAL && env.creq_log[r].line == line) seen = 1;
  end
  tb_log::check(seen, "no BCAST_INVAL for a write to a line shared past the threshold");
  env.l1s[0].drop_line(line);
  wait_op(write);
  reload = load_op(line, 0);
  run_op(0, reload);
  tb_log::check(env.l1s[0].holds(line), "reloaded copy missing before the late invalidation");
  tb_log::check(env.now < env.creq_log[log_start].cycle + 400,
                "reload finished after the late invalidation arrived");
  env.l1s[0].coherence_delay = 0;
  wait_quiet();
  tb_log::check(!env.l1s[0].holds(line), "late BCAST_INVAL did not remove the newer copy");
  end_checks();
endtask

// Threshold rewritten under traffic
task automatic test_threshold_runtime();
  line_list_t pool = pool_of_sets(245, 1, 10);
  start(10, 4);
  for (int i = 0; i < 10; i++) random_program(i, 200, pool, 30, 20);
  for (int k = 0; k < 12 && !env.quiet(); k++) begin
    wait_cycles(300);
    apb_write(REG_THRESHOLD, 1 + (k * 3) % 4);
  end
  run_programs();
  $display("MEASURED threshold changes: %0d BCAST_INVAL and %0d UPDATE messages",
           env.creq_messages[CREQ_BCAST_INVAL], env.creq_messages[CREQ_UPDATE]);
  tb_log::check(env.creq_messages[CREQ_BCAST_INVAL] != 0 && env.creq_messages[CREQ_UPDATE] != 0,
                "traffic did not reach both directory modes");
  end_checks();
endtask

// A broadcast-mode entry drained to zero returns to multicast
task automatic test_mode1_back_to_mode0();
  line_key_t   line = pool_line(248, 1);
  int unsigned log_start;
  start(4, 1);
  for (int i = 0; i < 3; i++) run_op(i, load_op(line, i));
  wait_quiet();
  for (int i = 0; i < 3; i++) env.l1s[i].drop_line(line);
  wait_quiet();
  run_op(1, load_op(line, 0));
  wait_quiet();
  log_start = env.creq_log.size();
  run_op(3, store_op(line, 0, 16'h00FF, random_data()));
  wait_quiet();
  tb_log::check(
      env.creq_log.size() == log_start + 1 && env.creq_log[log_start].op == CREQ_UPDATE &&
                env.creq_log[log_start].dst == env.l1s[1].id,
      $sformatf(
      "after draining to zero and one new read, a write sent %0d messages, expected one UPDATE",
      env.creq_log.size() - log_start
      ));
  end_checks();
endtask

// An L1 registered twice before its cleanup arrives gets two UPDATE messages
task automatic test_duplicate_pointer();
  line_key_t line = pool_line(252, 1);
  tb_op write;
  int unsigned log_start;
  int unsigned to_first = 0;
  start(3, 4);
  run_op(0, load_op(line, 0));
  wait_quiet();
  env.l1s[0].answer_delay = 400;
  env.l1s[0].drop_line(line);
  env.l1s[0].answer_delay = 0;
  run_op(0, load_op(line, 1));
  log_start = env.creq_log.size();
  write = store_op(line, 2, '1, random_data());
  run_op(1, write);
  for (int r = log_start; r < env.creq_log.size(); r++)
    if (env.creq_log[r].op == CREQ_UPDATE && env.creq_log[r].dst == env.l1s[0].id) to_first++;
  tb_log::check(env.now < write.issue_cycle + 400 || to_first == 2,
                "the slow cleanup arrived first");
  tb_log::check(to_first == 2, $sformatf(
                "L1 registered twice got %0d UPDATE messages, expected 2", to_first));
  end_checks();
endtask
