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
  fork
    watch_cleanup_passes();
  join_none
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
      int unsigned bcasts_before = env.bcast_acks.size();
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
        tb_log::check(env.bcast_acks.size() == bcasts_before + 1,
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
  tb_log::check(
      env.update_ack_latency_max <= 4, $sformatf(
      "write ack left %0d cycles after the last UPDATE ack, limit 4", env.update_ack_latency_max));
  time_broadcast_acks($sformatf("threshold %0d", threshold));
  end_checks();
endtask

// Cleanups at P2, read inside the slice and numbered as the ports' handshakes are. A cleanup
// that finds no open transaction at the sink goes through the pipeline and is counted at its P2
// if a transaction has opened by then. The specification times the write ack from that P2, which
// the ports do not show.
longint pass_cycles[$];
line_key_t pass_lines[$];

task automatic watch_cleanup_passes();
  forever begin
    line_key_t line;
    @(negedge clk);
    if (p2_cleanup(line)) begin
      pass_cycles.push_back(env.now + 1);
      pass_lines.push_back(line);
    end
  end
endtask

// Broadcast write acks. The ack is due 4 cycles after the last answer counted: the handshake of a
// cleanup counted on arrival, or the P2 of one counted in the pipeline. Either kind is taken from
// the write's acceptance to the ack's first offer. A cleanup that went through the pipeline ahead
// of the write's own P2 counted nothing, but the answers that did count came after it, so the
// latest event is still the one that completed the transaction.
int unsigned arrival_count;
int unsigned pass_count;
longint arrival_worst;
longint pass_worst;
longint pass_worst_handshake;

task automatic time_broadcast_acks(string what);
  int unsigned unmatched = 0;
  arrival_count = 0;
  pass_count = 0;
  arrival_worst = 0;
  pass_worst = 0;
  pass_worst_handshake = 0;
  foreach (env.bcast_acks[k]) begin
    tb_broadcast_ack ack = env.bcast_acks[k];
    longint arrival = -1;
    longint handshake = -1;
    longint pass = -1;
    foreach (env.answer_log[i]) begin
      tb_answer_record answer = env.answer_log[i];
      if (!answer.cleanup || answer.answer || answer.line != ack.line) continue;
      if (answer.cycle <= ack.answered) handshake = answer.cycle;
      if (answer.cycle >= ack.accept && answer.cycle <= ack.answered) arrival = answer.cycle;
    end
    foreach (pass_cycles[i])
    if (pass_lines[i] == ack.line && pass_cycles[i] >= ack.accept && pass_cycles[i] <= ack.answered)
      pass = pass_cycles[i];
    if (pass > arrival) begin
      pass_count++;
      if (ack.answered - pass > pass_worst) pass_worst = ack.answered - pass;
      if (ack.answered - handshake > pass_worst_handshake)
        pass_worst_handshake = ack.answered - handshake;
    end else if (arrival >= 0) begin
      arrival_count++;
      if (ack.answered - arrival > arrival_worst) arrival_worst = ack.answered - arrival;
    end else begin
      unmatched++;
    end
  end
  $display(
      "MEASURED %s: write ack after the last cleanup of a broadcast, counted on arrival: worst %0d cycles after its handshake (%0d writes)",
      what, arrival_worst, arrival_count);
  $display(
      "MEASURED %s: write ack after the last cleanup of a broadcast, counted in the pipeline: worst %0d cycles after its P2, %0d after its handshake (%0d writes)",
      what, pass_worst, pass_worst_handshake, pass_count);
  tb_log::check(unmatched == 0, $sformatf(
                "%0d broadcast writes answered with no cleanup of their line seen", unmatched));
  tb_log::check(
      arrival_worst <= 4, $sformatf(
      "write ack offered %0d cycles after the handshake of the last cleanup, limit 4", arrival_worst
      ));
  tb_log::check(pass_worst <= 4, $sformatf(
                "write ack offered %0d cycles after the P2 of the last cleanup, limit 4", pass_worst
                ));
endtask

// Write ack timing under contention. A write is due 4 cycles after the handshake of the last
// answer counted on arrival, whatever other completions take the response port in between.
// Writes whose last cleanup was counted in the pipeline are left to test_crossing_cleanup_latency,
// and a window with the port not ready is skipped.
task automatic time_write_acks(string what);
  string names[2] = '{"mode 0 (UPDATE acks)", "mode 1 (BCAST_INVAL cleanups)"};
  int unsigned checked[2] = '{0, 0};
  int unsigned stalled[2] = '{0, 0};
  int unsigned pipelined = 0;
  int unsigned failures = 0;
  longint worst_gap[2] = '{0, 0};
  longint worst_excess[2] = '{0, 0};
  int unsigned most_completions[2] = '{0, 0};

  foreach (env.write_acks[k]) begin
    tb_write_ack ack = env.write_acks[k];
    int unsigned mode = ack.kind == CREQ_UPDATE ? 0 : 1;
    int unsigned completions = 0;
    longint gap;
    longint excess;
    bit in_pipeline = ack.last_answer < 0;

    // Cleanups counted at P2 after the last arrival
    if (mode == 1)
      foreach (pass_cycles[i])
      if (pass_lines[i] == ack.line && pass_cycles[i] >= ack.accept &&
            pass_cycles[i] <= ack.answered && pass_cycles[i] > ack.last_answer)
        in_pipeline = 1;
    if (in_pipeline) begin
      pipelined++;
      continue;
    end
    if (ack.stalls != 0) begin
      stalled[mode]++;
      continue;
    end

    foreach (env.completion_cycles[i])
    if (env.completion_cycles[i] > ack.last_answer && env.completion_cycles[i] < ack.answered)
      completions++;
    gap = ack.answered - ack.last_answer;
    excess = gap - 4;
    checked[mode]++;
    if (gap > worst_gap[mode]) worst_gap[mode] = gap;
    if (checked[mode] == 1 || excess > worst_excess[mode]) worst_excess[mode] = excess;
    if (completions > most_completions[mode]) most_completions[mode] = completions;
    if (excess > 0) begin
      failures++;
      if (failures <= 10)
        $display(
            "%s line %h: last answer at %0d, %0d completions sent before the write ack's first offer at %0d, due by %0d",
            names[mode],
            ack.line,
            ack.last_answer,
            completions,
            ack.answered,
            ack.last_answer + 4
        );
    end
  end

  foreach (names[mode])
    $display(
        "MEASURED %s, %s: worst gap %0d cycles, worst excess over 4 cycles %0d, up to %0d completions in a window (%0d writes, %0d skipped with the port stalled)",
        what,
        names[mode],
        worst_gap[mode],
        worst_excess[mode],
        most_completions[mode],
        checked[mode],
        stalled[mode]
    );
  $display("MEASURED %s: %0d broadcast writes completed in the pipeline, not timed here", what,
           pipelined);
  tb_log::check(
      checked[0] != 0 && checked[1] != 0, $sformatf(
      "%0d writes timed in mode 0 and %0d in mode 1, expected both modes", checked[0], checked[1]));
  tb_log::check(failures == 0, $sformatf(
                "%0d write acks offered later than 4 cycles after their last answer", failures));
endtask

// Write ack timing under random traffic with the response port always ready
task automatic test_write_ack_latency(int unsigned threshold);
  line_list_t pool = pool_of_sets(220, 2, 6);
  cfg.sink_stall_percent = 0;
  start(12, threshold);
  fork
    watch_cleanup_passes();
  join_none
  for (int i = 0; i < 12; i++) random_program(i, 150, pool, 40, 30);
  run_programs();
  $display("MEASURED write ack after the last UPDATE ack: worst %0d cycles over %0d shared writes",
           env.update_ack_latency_max, env.update_ack_latency_count);
  time_write_acks($sformatf("threshold %0d", threshold));
  end_checks();
endtask

// Two shared writes whose last answers can be taken in one cycle. An UPDATE ack from L1 0 is the
// last answer of a write to line A, and a plain cleanup from L1 1 the last answer of a
// BCAST_INVAL of line B. The cleanup's delay is swept across the ack's, so that in some rounds
// both are taken together. Each write ack is due 4 cycles after its own last answer.
task automatic test_write_ack_pair();
  localparam int unsigned DELAYS = 34;
  localparam int unsigned ACK_DELAY = 8;
  int unsigned together = 0;
  int unsigned late = 0;
  longint worst = 0;
  longint worst_together = 0;
  cfg.sink_stall_percent = 0;
  cfg.source_gap_percent = 0;
  cfg.core_issue_percent = 100;
  cfg.hop_min = 1;
  cfg.hop_max = 1;
  start(3, 1);
  for (int delay = 0; delay < DELAYS; delay++) begin
    line_key_t line_a = pool_line(232 + delay % 8, 1 + delay / 8);
    line_key_t line_b = pool_line(240 + delay % 8, 1 + delay / 8);
    int unsigned first = env.write_acks.size();
    tb_write_ack ack_a;
    tb_write_ack ack_b;
    tb_write_ack pair[2];
    tb_op write_a;
    tb_op write_b;

    // Line A in mode 0 with L1 0, line B in mode 1 with L1 1 and L1 2
    run_op(0, load_op(line_a, 0));
    run_op(1, load_op(line_b, 1));
    run_op(2, load_op(line_b, 2));
    wait_quiet();

    env.l1s[0].answer_delay = ACK_DELAY + delay % 2;
    env.l1s[1].answer_delay = delay / 2;
    env.l1s[2].answer_delay = 0;
    write_a = store_op(line_a, 1, '1, random_data());
    write_b = store_op(line_b, 1, '1, random_data());
    env.l1s[1].workload.push_back(write_a);
    env.l1s[0].workload.push_back(write_b);
    wait_op(write_a);
    wait_op(write_b);
    wait_quiet();
    foreach (env.l1s[i]) env.l1s[i].answer_delay = 0;

    for (int k = first; k < env.write_acks.size(); k++) begin
      if (env.write_acks[k].line == line_a) ack_a = env.write_acks[k];
      if (env.write_acks[k].line == line_b) ack_b = env.write_acks[k];
    end
    if (ack_a == null || ack_b == null) begin
      tb_log::error($sformatf("delay %0d: write ack of line A or B not recorded", delay));
      break;
    end
    tb_log::check(ack_a.kind == CREQ_UPDATE && ack_b.kind == CREQ_BCAST_INVAL, $sformatf(
                  "delay %0d: line A completed by %s and line B by %s",
                  delay,
                  ack_a.kind.name(),
                  ack_b.kind.name()
                  ));
    if (ack_a.last_answer == ack_b.last_answer) together++;
    pair[0] = ack_a;
    pair[1] = ack_b;
    foreach (pair[i]) begin
      tb_write_ack ack = pair[i];
      longint gap = ack.answered - ack.last_answer;
      if (gap > worst) worst = gap;
      if (ack_a.last_answer == ack_b.last_answer && gap > worst_together) worst_together = gap;
      if (gap > 4) begin
        late++;
        $display("delay %0d: %s ack of line %h offered at %0d, %0d cycles after its last answer",
                 delay, ack.kind.name(), ack.line, ack.answered, gap);
      end
    end
  end
  $display(
      "MEASURED two write acks: worst %0d cycles after the last answer, %0d with both last answers in one cycle (%0d of %0d rounds)",
      worst, worst_together, together, DELAYS);
  tb_log::check(together != 0, "no round had both last answers taken in one cycle");
  tb_log::check(late == 0, $sformatf(
                "%0d write acks offered later than 4 cycles after their last answer", late));
  end_checks();
endtask

// Four shared writes whose last answers come in two cycles, two in each: UPDATE acks from L1 0
// and L1 3 close lines A and C, and plain cleanups from L1 1 and L1 4 close the BCAST_INVALs of
// lines B and D. L1 2 and L1 5, the other holders of B and D, answer at once. Each round moves
// the answer delays by the distance between the last answers and their targets (B with A, C and
// D one cycle later), until the rounds have met that pattern. Each write ack is due 4 cycles
// after its own last answer.
task automatic test_write_ack_burst();
  localparam int unsigned ROUNDS = 80;
  localparam int unsigned HITS = 3;
  localparam int START_DELAY = 24;
  int delay[4] = '{START_DELAY, START_DELAY, START_DELAY, START_DELAY};
  int unsigned answerer[4] = '{0, 1, 3, 4};
  int unsigned writer[4] = '{6, 7, 8, 9};
  creq_op_e kind[4] = '{CREQ_UPDATE, CREQ_BCAST_INVAL, CREQ_UPDATE, CREQ_BCAST_INVAL};
  int unsigned hits = 0;
  int unsigned late = 0;
  int unsigned rounds = 0;
  longint worst = 0;
  longint worst_hit = 0;
  cfg.sink_stall_percent = 0;
  cfg.source_gap_percent = 0;
  cfg.core_issue_percent = 100;
  cfg.hop_min = 1;
  cfg.hop_max = 1;
  start(10, 1);
  while (rounds < ROUNDS && hits < HITS && tb_log::errors == 0) begin
    line_key_t line[4];
    tb_write_ack ack[4];
    tb_op write[4];
    int unsigned first = env.write_acks.size();
    longint target[4];
    bit hit = 1;

    // A and C in mode 0 with one holder each, B and D in mode 1 with two
    for (int k = 0; k < 4; k++) line[k] = pool_line(200 + k * 8 + rounds % 8, 1 + rounds / 8);
    run_op(0, load_op(line[0], 0));
    run_op(1, load_op(line[1], 1));
    run_op(2, load_op(line[1], 2));
    run_op(3, load_op(line[2], 0));
    run_op(4, load_op(line[3], 1));
    run_op(5, load_op(line[3], 2));
    wait_quiet();

    for (int k = 0; k < 4; k++) env.l1s[answerer[k]].answer_delay = delay[k];
    for (int k = 0; k < 4; k++) begin
      write[k] = store_op(line[k], 1, '1, random_data());
      env.l1s[writer[k]].workload.push_back(write[k]);
    end
    for (int k = 0; k < 4; k++) wait_op(write[k]);
    wait_quiet();
    foreach (env.l1s[i]) env.l1s[i].answer_delay = 0;
    rounds++;

    for (int i = first; i < env.write_acks.size(); i++)
    for (int k = 0; k < 4; k++) if (env.write_acks[i].line == line[k]) ack[k] = env.write_acks[i];
    for (int k = 0; k < 4; k++) begin
      if (ack[k] == null || ack[k].kind != kind[k] || ack[k].last_answer < 0) begin
        tb_log::error(
            $sformatf(
            "round %0d: write %0d not completed by its %s answers", rounds, k, kind[k].name()));
        hit = 0;
      end
    end
    if (tb_log::errors != 0) break;

    target[0] = ack[0].last_answer;
    target[1] = target[0];
    target[2] = target[0] + 1;
    target[3] = target[0] + 1;
    for (int k = 1; k < 4; k++) if (ack[k].last_answer != target[k]) hit = 0;
    if (hit) hits++;
    for (int k = 0; k < 4; k++) begin
      longint gap = ack[k].answered - ack[k].last_answer;
      if (gap > worst) worst = gap;
      if (hit && gap > worst_hit) worst_hit = gap;
      if (gap > 4) begin
        late++;
        $display("round %0d: %s ack of line %h offered at %0d, %0d cycles after its last answer",
                 rounds, kind[k].name(), ack[k].line, ack[k].answered, gap);
      end
    end

    // Steer the next round's delays towards the pattern
    for (int k = 1; k < 4; k++) delay[k] += int'(target[k] - ack[k].last_answer);
    for (int k = 0; k < 4; k++) begin
      if (delay[k] < 0 || delay[k] > 2 * START_DELAY) begin
        for (int j = 0; j < 4; j++) delay[j] = START_DELAY;
        break;
      end
    end
  end
  $display(
      "MEASURED four write acks in two cycles: worst %0d cycles after the last answer, %0d in the rounds that met the pattern (%0d of %0d rounds)",
      worst, worst_hit, hits, rounds);
  tb_log::check(hits != 0, $sformatf(
                "no round of %0d had two last answers in a cycle and two in the next", rounds));
  tb_log::check(late == 0, $sformatf(
                "%0d write acks offered later than 4 cycles after their last answer", late));
  end_checks();
endtask

// Shared writes crossed by a sharer's own drop, swept over the cycles around the write. Group 0
// is in mode 0, group 1 in mode 1 with other copies left to answer, and group 2 in mode 1 with
// one copy left, whose cleanup is then the only answer.
task automatic test_crossing_cleanup_latency(int unsigned threshold);
  localparam int unsigned DELAYS = 16;
  int unsigned round = 0;
  int unsigned crossed = 0;
  cfg.sink_stall_percent = 0;
  cfg.source_gap_percent = 0;
  cfg.core_issue_percent = 100;
  cfg.hop_min = 1;
  cfg.hop_max = 1;
  start(6, threshold);
  fork
    watch_cleanup_passes();
  join_none
  for (int group = 0; group < 3; group++) begin
    int unsigned sharers = (group == 0) ? threshold : threshold + 1;
    for (int delay = 0; delay < DELAYS; delay++) begin
      line_key_t line = pool_line(225 + round % 8, 1 + round / 8);
      int unsigned dropper = delay % sharers;
      tb_op write = store_op(line, 1, '1, random_data());
      for (int i = 0; i < sharers; i++) run_op(i, load_op(line, i));
      if (group == 2) begin
        for (int i = 0; i < sharers; i++) if (i != dropper) env.l1s[i].drop_line(line);
      end
      wait_quiet();

      // Drop one copy a set number of cycles after the write leaves its L1
      env.l1s[5].workload.push_back(write);
      wait_cycles(delay);
      if (env.l1s[dropper].holds(line)) begin
        env.l1s[dropper].drop_line(line);
        crossed++;
      end
      wait_op(write);
      wait_quiet();
      round++;
    end
  end
  $display("MEASURED threshold %0d: %0d of %0d writes crossed by a drop", threshold, crossed,
           round);
  $display(
      "MEASURED threshold %0d: write ack after the last UPDATE ack, worst %0d cycles (%0d writes)",
      threshold, env.update_ack_latency_max, env.update_ack_latency_count);
  tb_log::check(
      env.bcast_acks.size() >= DELAYS, $sformatf(
      "%0d writes completed by a BCAST_INVAL, expected at least %0d", env.bcast_acks.size(), DELAYS
      ));
  tb_log::check(env.update_ack_latency_count != 0, "no write completed by UPDATE acks");
  tb_log::check(
      env.update_ack_latency_max <= 4, $sformatf(
      "write ack left %0d cycles after the last UPDATE ack, limit 4", env.update_ack_latency_max));
  time_broadcast_acks($sformatf("threshold %0d", threshold));
  tb_log::check(arrival_count != 0 && pass_count != 0, $sformatf(
                "the sweep completed %0d broadcast writes on a cleanup's arrival and %0d in the pipeline, expected both kinds",
                arrival_count,
                pass_count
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
