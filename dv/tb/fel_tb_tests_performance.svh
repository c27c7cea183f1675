// Latency and throughput

// Lines made resident in the slice with no copy left in any L1
task automatic warm_lines(line_list_t lines);
  tb_op reads[$];
  foreach (lines[i]) begin
    reads.push_back(readline_op(lines[i]));
    env.l1s[probe].workload.push_back(reads[i]);
  end
  foreach (reads[i]) wait_op(reads[i]);
  wait_quiet();
endtask

// First beat of a read hit, one request at a time
task automatic test_hit_latency();
  line_list_t  lines = pool_of_sets(30, 8, 4);
  int unsigned reads_before;
  cfg.sink_stall_percent = 0;
  cfg.source_gap_percent = 0;
  start(8, 4);
  warm_lines(lines);
  env.clear_figures();
  reads_before = env.dram.reads_accepted;
  for (int i = 0; i < lines.size(); i++) begin
    run_op(i % 8, load_op(lines[i], i % WORDS_PER_LINE));
    wait_quiet();
  end
  tb_log::check(env.dram.reads_accepted == reads_before, $sformatf(
                "%0d memory reads during an all-hit phase", env.dram.reads_accepted - reads_before
                ));
  $display(
      "MEASURED hit latency: first beat at most %0d cycles after acceptance over %0d reads (limit 8)",
      env.first_beat_max, env.first_beat_count);
  tb_log::check(env.first_beat_count == lines.size(), $sformatf(
                "%0d line responses seen for %0d reads", env.first_beat_count, lines.size()));
  tb_log::check(
      env.first_beat_max <= 8, $sformatf(
      "hit returned its first beat %0d cycles after acceptance, limit 8", env.first_beat_max));
  end_checks(0);
endtask

// All-hit read stream from eight L1s: direct-response beats busy
task automatic test_hit_stream_bandwidth();
  line_list_t lines = pool_of_sets(30, 8, 4);
  int unsigned reads_before;
  longint window;
  int unsigned percent;
  cfg.sink_stall_percent = 0;
  cfg.source_gap_percent = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 2;
  cfg.core_issue_percent = 100;
  cfg.core_outstanding = 8;
  start(8, 4);
  warm_lines(lines);
  env.clear_figures();
  reads_before = env.dram.reads_accepted;
  for (int l1 = 0; l1 < 8; l1++)
    for (int i = 0; i < 64; i++)
      env.l1s[l1].workload.push_back(readline_op(lines[(l1*5+i)%lines.size()]));
  run_programs();
  window  = env.window_last - env.window_first + 1;
  percent = (window > 0) ? (100 * env.drsp_beats) / window : 0;
  $display("MEASURED hit stream: %0d response beats in %0d cycles, %0d%% busy (limit 90%%)",
           env.drsp_beats, window, percent);
  tb_log::check(env.dram.reads_accepted == reads_before, $sformatf(
                "%0d memory reads during an all-hit stream", env.dram.reads_accepted - reads_before
                ));
  tb_log::check(env.drsp_beats >= 8 * 64 * 4 / 2, $sformatf(
                "only %0d response beats seen", env.drsp_beats));
  tb_log::check(percent >= 90, $sformatf(
                "response beats busy %0d%% of the stream, limit 90%%", percent));
  end_checks(0);
endtask

// Misses with dirty victims: lines per cycle and misses in flight
task automatic test_miss_throughput(int unsigned latency);
  line_list_t dirty_lines;
  line_list_t new_lines;
  longint started;
  longint cycles;
  longint middle;
  int unsigned first_done;
  int unsigned reads_before;
  int unsigned writes_before;
  cfg.sink_stall_percent = 0;
  cfg.source_gap_percent = 0;
  cfg.axi_ready_percent  = 100;
  cfg.core_issue_percent = 100;
  cfg.core_outstanding   = 8;
  cfg.store_buffer_depth = 8;
  cfg.dram_latency_min   = latency;
  cfg.dram_latency_max   = latency;
  cfg.l1_drop_permille   = 0;
  start(8, 4);
  for (int s = 0; s < 16; s++)
    for (int t = 1; t <= 16; t++) begin
      dirty_lines.push_back(pool_line(64 + s, t));
      new_lines.push_back(pool_line(64 + s, 16 + t));
    end

  // Every way of sixteen sets dirty
  foreach (dirty_lines[i])
    env.l1s[i%8].workload.push_back(store_op(dirty_lines[i], i % 4, '1, random_data()));
  run_programs();

  // Reads of new lines, each evicting a dirty line
  env.clear_figures();
  reads_before = env.dram.reads_done;
  writes_before = env.dram.writes_done;
  started = env.now;
  foreach (new_lines[i]) env.l1s[i%8].workload.push_back(readline_op(new_lines[i]));
  run_programs();
  cycles = env.dram.last_read_done - started;
  first_done = env.dram.read_done_cycles.size() - new_lines.size();
  middle = env.dram.read_done_cycles[first_done+3*new_lines.size()/4] -
      env.dram.read_done_cycles[first_done+new_lines.size()/4];
  $display(
      "MEASURED miss throughput, %0d-cycle memory: %0d lines read and %0d written in %0d cycles, %0.3f lines per cycle (%0.3f over the middle half), peak %0d misses in flight",
      latency, env.dram.reads_done - reads_before, env.dram.writes_done - writes_before, cycles,
      real'(env.dram.reads_done - reads_before) / real'(cycles),
      real'(new_lines.size() / 2) / real'(middle), env.dram.peak_reads);
  tb_log::check(
      env.dram.reads_done - reads_before == new_lines.size(), $sformatf(
      "%0d memory reads for %0d missing lines", env.dram.reads_done - reads_before, new_lines.size()
      ));
  // Pseudo-LRU may pick a line just filled, so a few dirty lines can stay
  tb_log::check(env.dram.writes_done - writes_before >= dirty_lines.size() * 3 / 4, $sformatf(
                "%0d write-backs for %0d dirty victims",
                env.dram.writes_done - writes_before,
                dirty_lines.size()
                ));
  tb_log::check(env.dram.peak_reads >= 20, $sformatf(
                "peak misses in flight %0d, expected at least 20", env.dram.peak_reads));
  tb_log::check(env.dram.peak_reads <= MSHR_N, $sformatf(
                "%0d misses in flight, more than %0d", env.dram.peak_reads, MSHR_N));
  end_checks(0);
endtask

// Use case 5: hops up to 64 cycles, memory up to 200, many L1s on few lines
task automatic test_contention_latency();
  line_list_t pool;
  cfg.hop_min = 1;
  cfg.hop_max = 64;
  cfg.dram_latency_min = 150;
  cfg.dram_latency_max = 200;
  cfg.store_buffer_depth = 8;
  for (int t = 1; t <= 4; t++) pool.push_back(pool_line(150, t));
  for (int t = 1; t <= 18; t++) pool.push_back(pool_line(151, t));
  cfg.l1_drop_permille = 2;
  start(12, 2);
  for (int i = 0; i < 12; i++) random_program(i, 200, pool, 50, 30);
  run_programs();
  env.print_histogram();
  tb_log::check(env.latency_max <= 4000, $sformatf(
                "a request took %0d cycles, limit 4000", env.latency_max));
  end_checks();
endtask
