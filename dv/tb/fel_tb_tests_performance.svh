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

// Mean miss-entry lifetime over the middle half of the entries released since the given index
function automatic string miss_life_summary(int unsigned first);
  longint sum[5];
  int unsigned count = (miss_lives.size() - first) / 2;
  int unsigned from = first + count / 2;
  if (count == 0) return "no miss entries released";
  for (int i = from; i < from + count; i++) begin
    sum[0] += miss_lives[i].ar - miss_lives[i].alloc;
    sum[1] += miss_lives[i].first - miss_lives[i].ar;
    sum[2] += miss_lives[i].last - miss_lives[i].first;
    sum[3] += miss_lives[i].free - miss_lives[i].last;
    sum[4] += miss_lives[i].idle;
  end
  return $sformatf(
      "%0d entries: allocation to AR %0.2f, AR to first R %0.2f, first to last R %0.2f, last R to entry free %0.2f, free to next allocation %0.2f cycles (allocation and free read from the miss tracker's free mask)",
      count,
      real'(sum[0]) / count,
      real'(sum[1]) / count,
      real'(sum[2]) / count,
      real'(sum[3]) / count,
      real'(sum[4]) / count
  );
endfunction

// Misses with dirty victims: lines per cycle over the steady part and misses in flight
task automatic test_miss_throughput(int unsigned latency, bit whole_bursts);
  localparam int unsigned SETS_USED = 128;
  line_list_t dirty_lines;
  line_list_t new_lines;
  longint started;
  longint cycles;
  longint steady;
  int unsigned lines;
  int unsigned first_done;
  int unsigned lives_before;
  int unsigned reads_before;
  int unsigned writes_before;
  real rate;
  cfg.sink_stall_percent = 0;
  cfg.source_gap_percent = 0;
  cfg.axi_ready_percent  = 100;
  cfg.core_issue_percent = 100;
  cfg.core_outstanding   = 8;
  cfg.store_buffer_depth = 8;
  cfg.dram_latency_min   = latency;
  cfg.dram_latency_max   = latency;
  cfg.dram_whole_bursts  = whole_bursts;
  cfg.l1_drop_permille   = 0;
  start(8, 4);
  for (int t = 1; t <= WAYS; t++)
    for (int s = 0; s < SETS_USED; s++) begin
      dirty_lines.push_back(pool_line(64 + s, t));
      new_lines.push_back(pool_line(64 + s, WAYS + t));
    end
  lines = new_lines.size();

  // Every way of the sets dirty
  foreach (dirty_lines[i])
    env.l1s[i%8].workload.push_back(store_op(dirty_lines[i], i % 4, '1, random_data()));
  run_programs();

  // Reads of new lines, each evicting a dirty line, sets taken in turn
  env.clear_figures();
  reads_before  = env.dram.reads_done;
  writes_before = env.dram.writes_done;
  lives_before  = miss_lives.size();
  started       = env.now;
  foreach (new_lines[i]) env.l1s[i%8].workload.push_back(readline_op(new_lines[i]));
  run_programs();
  cycles = env.dram.last_read_done - started;
  first_done = env.dram.read_done_cycles.size() - lines;
  steady     = env.dram.read_done_cycles[first_done+3*lines/4] -
      env.dram.read_done_cycles[first_done+lines/4];
  rate = real'(lines / 2) / real'(steady);
  $display(
      "MEASURED miss throughput, %0d-cycle memory, %s R beats: %0d lines read and %0d written in %0d cycles, %0.3f lines per cycle over the steady middle half (%0.3f over the whole run), peak %0d misses in flight",
      latency, whole_bursts ? "whole-burst" : "interleaved", env.dram.reads_done - reads_before,
      env.dram.writes_done - writes_before, cycles, rate,
      real'(env.dram.reads_done - reads_before) / real'(cycles), env.dram.peak_reads);
  $display("MEASURED miss-entry lifetime, middle half: %s", miss_life_summary(lives_before));
  tb_log::check(env.dram.reads_done - reads_before == lines, $sformatf(
                "%0d memory reads for %0d missing lines", env.dram.reads_done - reads_before, lines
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
  if (latency == 80 && whole_bursts)
    tb_log::check(steady <= 4 * (lines / 2), $sformatf(
                  "%0.4f lines per cycle over the steady part, target 0.25", rate));
  end_checks(0);
endtask

// Write misses with dirty victims: the miss figures of the read test, measured on one-flit WRs
task automatic test_write_miss_throughput();
  localparam int unsigned SETS_USED = 64;
  localparam int unsigned NEW_PER_SET = 2 * WAYS;
  line_list_t dirty_lines;
  line_list_t new_lines;
  line_list_t victims;
  line_key_t line;
  longint started;
  longint cycles;
  longint steady;
  int unsigned lines;
  int unsigned first_done;
  int unsigned reads_before;
  int unsigned writes_before;
  int unsigned written_back;
  real rate;
  p0_use_t use_first;
  p0_use_t use_last;
  real per_line;
  cfg.sink_stall_percent = 0;
  cfg.source_gap_percent = 0;
  cfg.axi_ready_percent  = 100;
  cfg.core_issue_percent = 100;
  cfg.core_outstanding   = 40;
  cfg.store_buffer_depth = 40;
  cfg.dram_latency_min   = 80;
  cfg.dram_latency_max   = 80;
  cfg.dram_whole_bursts  = 1;
  cfg.l1_drop_permille   = 0;
  start(12, 4);
  for (int t = 1; t <= WAYS; t++)
    for (int s = 0; s < SETS_USED; s++) dirty_lines.push_back(pool_line(64 + s, t));
  for (int t = 1; t <= NEW_PER_SET; t++)
    for (int s = 0; s < SETS_USED; s++) new_lines.push_back(pool_line(64 + s, WAYS + t));
  lines = new_lines.size();

  // Every way of the sets dirty
  foreach (dirty_lines[i])
    env.l1s[i%12].workload.push_back(store_op(dirty_lines[i], i % 4, '1, random_data()));
  run_programs();

  // Whole-beat writes to new lines, sets taken in turn
  env.clear_figures();
  reads_before  = env.dram.reads_done;
  writes_before = env.dram.writes_done;
  started       = env.now;
  p0_use.delete();
  p0_use_sum = '{default: 0};
  p0_use_on  = 1;
  foreach (new_lines[i])
    env.l1s[i%12].workload.push_back(store_op(new_lines[i], 0, '1, random_data()));
  run_programs();
  p0_use_on = 0;

  // Figures
  cycles = env.dram.last_read_done - started;
  first_done = env.dram.read_done_cycles.size() - lines;
  steady = env.dram.read_done_cycles[first_done+3*lines/4] -
      env.dram.read_done_cycles[first_done+lines/4];
  rate = real'(lines / 2) / real'(steady);
  $display(
      "MEASURED write-miss throughput, 80-cycle memory, whole-burst R beats: %0d lines read and %0d written in %0d cycles, %0.3f lines per cycle over the steady middle half (%0.3f over the whole run), peak %0d misses in flight (targets 0.25 and 24)",
      env.dram.reads_done - reads_before, env.dram.writes_done - writes_before, cycles, rate,
      real'(env.dram.reads_done - reads_before) / real'(cycles), env.dram.peak_reads);
`ifndef FEL_GATE_LEVEL
  use_first = p0_use_at(env.dram.read_done_cycles[first_done+lines/4]);
  use_last  = p0_use_at(env.dram.read_done_cycles[first_done+3*lines/4]);
  per_line  = real'(lines / 2);
  $display(
      "MEASURED write-miss P0 use per line over the steady middle half: %0.2f new passes, %0.2f replays, %0.2f fills, %0.2f cycles kept for a write wave, %0.1f wait places in use on average of %0d",
      real'(use_last.news - use_first.news) / per_line,
      real'(use_last.replays - use_first.replays) / per_line,
      real'(use_last.fills - use_first.fills) / per_line,
      real'(use_last.kept - use_first.kept) / per_line,
      real'(use_last.places - use_first.places) / real'(use_last.at - use_first.at), WAIT_N);
`endif
  tb_log::check(env.dram.reads_done - reads_before == lines, $sformatf(
                "%0d memory reads for %0d missing writes", env.dram.reads_done - reads_before, lines
                ));
  tb_log::check(env.dram.peak_reads <= MSHR_N, $sformatf(
                "%0d misses in flight, more than %0d", env.dram.peak_reads, MSHR_N));

  // Write-backs
  // Every line of the sets is dirty when it is chosen, so each miss must write exactly one victim
  // back, and no line is written back twice because none is touched after its eviction.
  tb_log::check(env.dram.writes_done - writes_before == lines, $sformatf(
                "%0d write-backs for %0d misses into sets of dirty lines",
                env.dram.writes_done - writes_before,
                lines
                ));
  foreach (dirty_lines[i]) victims.push_back(dirty_lines[i]);
  foreach (new_lines[i]) victims.push_back(new_lines[i]);
  env.ref_model.process_checks(1);
  foreach (victims[i]) begin
    line = victims[i];
    if (!env.dram.line_writes.exists(line)) continue;
    tb_log::check(env.dram.line_writes[line] == 1, $sformatf(
                  "line %h written back %0d times", line, env.dram.line_writes[line]));
    void'(env.ref_model.check_line(
        "write-back", line, env.dram.peek(line), env.dram.peek_poison(line), env.now
    ));
    written_back++;
  end
  tb_log::check(written_back == lines, $sformatf(
                "%0d of the %0d lines of the sets written back, expected %0d",
                written_back,
                victims.size(),
                lines
                ));
  end_checks(0);

  // Targets
  // These come after the data checks, because end_checks skips its readback once a check has
  // failed and a figure short of its target must not hide a wrong line.
  tb_log::check(env.dram.peak_reads >= 24, $sformatf(
                "peak misses in flight %0d, target 24", env.dram.peak_reads));
  tb_log::check(steady <= 4 * (lines / 2), $sformatf(
                "%0.4f lines per cycle over the steady part, target 0.25", rate));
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
