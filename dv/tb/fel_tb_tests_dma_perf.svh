// DMA bandwidth and throughput, and direct latency beside DMA streams

localparam int unsigned DMA_STREAM_BURSTS = 256;
localparam int unsigned DMA_STREAM_DRAM = 80;
localparam int unsigned DMA_BURST_LIMIT = 4000;

// Stream kinds beside the direct reads of the latency test
localparam int unsigned STREAM_READ_MISS = 0;
localparam int unsigned STREAM_READ_HIT = 1;
localparam int unsigned STREAM_WRITE_HIT = 2;
localparam int unsigned STREAM_WRITE_MISS = 3;
localparam int unsigned STREAM_PARTIAL = 4;
localparam int unsigned STREAM_MIXED = 5;
localparam int unsigned STREAM_STALLED = 6;

// Shared with forked processes as members, because the open simulator gives each forked process
// its own copy of a task's locals
bit dma_feed_stop;
int unsigned dma_feed_sent;
int unsigned dma_feed_next;
tb_dma_burst dma_feed_log[$];

// The memory of the miss throughput figure: whole bursts 80 cycles after AR, B 80 cycles after
// the last W, AXI ready always high
function automatic void dma_stream_setup();
  cfg.sink_stall_percent = 0;
  cfg.source_gap_percent = 0;
  cfg.axi_ready_percent = 100;
  cfg.dram_latency_min = DMA_STREAM_DRAM;
  cfg.dram_latency_max = DMA_STREAM_DRAM;
  cfg.dram_whole_bursts = 1;
  cfg.l1_drop_permille = 0;
  cfg.dma_gap_percent = 0;
  cfg.dma_rready_percent = 100;
  cfg.dma_bready_percent = 100;
  cfg.dma_w_early_percent = 100;
endfunction

// Events per cycle over the middle half of a list of event cycles, and the span it covers
function automatic real dma_steady_rate(longint cycles[$], output longint span,
                                    output int unsigned events);
  int unsigned first;
  int unsigned last;
  cycles.sort();
  first  = cycles.size() / 4;
  last   = 3 * cycles.size() / 4;
  events = last - first;
  span   = (cycles.size() < 8) ? 0 : cycles[last] - cycles[first];
  return span > 0 ? real'(events) / real'(span) : 0.0;
endfunction

function automatic line_list_t dma_fresh_lines(int unsigned count, int unsigned first_tag);
  line_list_t lines;
  for (int i = 0; i < count; i++) lines.push_back(pool_line(i % SETS, first_tag + i / SETS));
  return lines;
endfunction

// Whole-line bursts over a list of lines, IDs taken in turn
task automatic dma_line_stream(bit write, line_list_t lines, int unsigned count, int unsigned ids,
                               output tb_dma_burst bursts[$]);
  bursts.delete();
  for (int i = 0; i < count; i++) begin
    line_key_t line = lines[i%lines.size()];
    bursts.push_back(write ? dma_line_write(line, i % ids) : dma_line_read(line, i % ids));
    env.dma.submit(bursts[i]);
  end
  dma_wait_all(bursts, 4 * DMA_WAIT_DEFAULT);
endtask

// Line reads with one ARID of lines all present: R beats busy in steady state
task automatic test_dma_read_hit_bandwidth();
  line_list_t lines = pool_of_sets(8, 64, 1);
  tb_dma_burst reads[$];
  longint starts[$];
  longint span;
  int unsigned events;
  int unsigned reads_before;
  int unsigned percent;
  dma_stream_setup();
  start(2, 4);
  warm_lines(lines);
  reads_before = env.dram.reads_accepted;
  dma_line_stream(0, lines, DMA_STREAM_BURSTS, 1, reads);
  foreach (reads[i]) if (reads[i].done) starts.push_back(reads[i].first_r_cycle);
  void'(dma_steady_rate(starts, span, events));
  percent = span > 0 ? 100 * BEATS * events / span : 0;
  $display(
      "MEASURED DMA read hits, one ARID: %0d R beats in %0d cycles over the middle half, %0d%% busy (target 90%%)",
      BEATS * events, span, percent);
  tb_log::check(starts.size() == DMA_STREAM_BURSTS, $sformatf(
                "%0d of %0d DMA reads answered", starts.size(), DMA_STREAM_BURSTS));
  tb_log::check(env.dram.reads_accepted == reads_before, $sformatf(
                "%0d memory reads during DMA reads of present lines, expected none",
                env.dram.reads_accepted - reads_before));
  tb_log::check(percent >= 90, $sformatf(
                "DMA read hits kept R busy %0d%% of the cycles, target at least 90%%", percent));
  end_checks(0);
endtask

// The same reads of lines all missing: lines per cycle in steady state
task automatic test_dma_read_miss_throughput();
  line_list_t lines = dma_fresh_lines(DMA_STREAM_BURSTS, 1);
  tb_dma_burst reads[$];
  longint finished[$];
  longint span;
  int unsigned events;
  int unsigned reads_before;
  int unsigned refetched = 0;
  real rate;
  dma_stream_setup();
  start(2, 4);
  reads_before = env.dram.reads_accepted;
  env.clear_figures();
  dma_line_stream(0, lines, DMA_STREAM_BURSTS, 1, reads);
  foreach (reads[i]) if (reads[i].done) finished.push_back(reads[i].done_cycle);
  foreach (lines[i]) if (reads_of(lines[i]) != 1) refetched++;
  rate = dma_steady_rate(finished, span, events);
  $display(
      "MEASURED DMA read misses, one ARID, %0d-cycle memory: %0d lines in %0d cycles over the middle half, %0.3f lines per cycle (target 0.2), peak %0d misses in flight",
      DMA_STREAM_DRAM, events, span, rate, env.dram.peak_reads);
  tb_log::check(finished.size() == DMA_STREAM_BURSTS, $sformatf(
                "%0d of %0d DMA reads answered", finished.size(), DMA_STREAM_BURSTS));
  tb_log::check(env.dram.reads_accepted - reads_before == DMA_STREAM_BURSTS && refetched == 0,
                $sformatf(
                "%0d memory reads for %0d missing lines (%0d lines not read exactly once)",
                env.dram.reads_accepted - reads_before, DMA_STREAM_BURSTS, refetched));
  tb_log::check(rate >= 0.2, $sformatf(
                "DMA read misses at %0.3f lines per cycle, target at least 0.2", rate));
  end_checks(0);
endtask

// Line writes of present lines without copies: B rate with one AWID, W beats busy with four
task automatic test_dma_write_hit_throughput(int unsigned ids);
  line_list_t lines = pool_of_sets(8, 64, 1);
  tb_dma_burst writes[$];
  longint stamps[$];
  longint span;
  int unsigned events;
  int unsigned reads_before;
  int unsigned messages_before;
  int unsigned percent;
  real rate;
  dma_stream_setup();
  start(2, 4);
  warm_lines(lines);
  reads_before = env.dram.reads_accepted;
  messages_before = env.creq_log.size();
  dma_line_stream(1, lines, DMA_STREAM_BURSTS, ids, writes);
  foreach (writes[i])
    if (writes[i].done) stamps.push_back(ids == 1 ? writes[i].done_cycle : writes[i].last_w_cycle);
  rate = dma_steady_rate(stamps, span, events);
  percent = span > 0 ? 100 * BEATS * events / span : 0;
  if (ids == 1)
    $display(
        "MEASURED DMA write hits, one AWID: %0d B responses in %0d cycles over the middle half, %0.3f lines per cycle (target 0.15)",
        events, span, rate);
  else
    $display(
        "MEASURED DMA write hits, %0d AWIDs: %0d W beats in %0d cycles over the middle half, %0d%% busy (target 90%%)",
        ids, BEATS * events, span, percent);
  tb_log::check(stamps.size() == DMA_STREAM_BURSTS, $sformatf(
                "%0d of %0d DMA writes answered", stamps.size(), DMA_STREAM_BURSTS));
  tb_log::check(env.dram.reads_accepted == reads_before, $sformatf(
                "%0d memory reads during DMA writes of present lines, expected none",
                env.dram.reads_accepted - reads_before));
  tb_log::check(env.creq_log.size() == messages_before, $sformatf(
                "%0d coherence messages for DMA writes of lines without copies, expected none",
                env.creq_log.size() - messages_before));
  if (ids == 1)
    tb_log::check(rate >= 0.15, $sformatf(
                  "DMA write hits with one AWID at %0.3f lines per cycle, target at least 0.15",
                  rate));
  else
    tb_log::check(percent >= 90, $sformatf(
                  "DMA write hits with %0d AWIDs kept W busy %0d%% of the cycles, target at least 90%%",
                  ids, percent));
  end_checks(0);
endtask

// Line writes with four AWIDs of lines not in the slice: installed without a memory read
task automatic test_dma_write_miss_throughput();
  line_list_t lines = dma_fresh_lines(DMA_STREAM_BURSTS, 1);
  tb_dma_burst writes[$];
  longint finished[$];
  longint span;
  int unsigned events;
  int unsigned reads_before;
  real rate;
  dma_stream_setup();
  start(2, 4);
  reads_before = env.dram.reads_accepted;
  dma_line_stream(1, lines, DMA_STREAM_BURSTS, 4, writes);
  foreach (writes[i]) if (writes[i].done) finished.push_back(writes[i].done_cycle);
  rate = dma_steady_rate(finished, span, events);
  $display(
      "MEASURED DMA write misses, four AWIDs: %0d lines in %0d cycles over the middle half, %0.3f lines per cycle (target 0.2), %0d memory reads",
      events, span, rate, env.dram.reads_accepted - reads_before);
  tb_log::check(finished.size() == DMA_STREAM_BURSTS, $sformatf(
                "%0d of %0d DMA writes answered", finished.size(), DMA_STREAM_BURSTS));
  tb_log::check(env.dram.reads_accepted == reads_before, $sformatf(
                "%0d memory reads for whole-line DMA writes of missing lines, expected none",
                env.dram.reads_accepted - reads_before));
  tb_log::check(rate >= 0.2, $sformatf(
                "DMA write misses at %0.3f lines per cycle, target at least 0.2", rate));
  end_checks(0);
endtask

// Bursts of a stream kind while the flag is clear, two queued ahead on each address channel the
// kind uses; the mixed kinds take reads and writes, hits and misses alike
function automatic tb_dma_burst stream_burst(int unsigned kind, line_list_t present, bit write);
  int unsigned pick = kind < STREAM_MIXED ? kind : write ? 2 + env.rng.below(2) : env.rng.below(2);
  line_key_t fresh = pool_line(dma_feed_next % SETS, 32 + dma_feed_next / SETS);
  tb_dma_burst burst;
  case (pick)
    STREAM_READ_MISS: burst = dma_line_read(fresh, 0);
    STREAM_READ_HIT: burst = dma_line_read(present[env.rng.below(present.size())], 1);
    STREAM_WRITE_HIT:
    burst = dma_line_write(present[env.rng.below(present.size())], dma_feed_sent % 4);
    STREAM_WRITE_MISS: burst = dma_line_write(fresh, dma_feed_sent % 4);
    default: begin
      line_key_t line = env.rng.chance(50) ? present[env.rng.below(present.size())] : fresh;
      burst = dma_burst(1, line_addr(line) | addr_t'(16 * env.rng.below(BEATS)), 1, 4,
                        AXI_BURST_INCR, env.rng.below(DMA_IDS));
      random_strobes(burst);
    end
  endcase
  if (pick inside {STREAM_READ_MISS, STREAM_WRITE_MISS, STREAM_PARTIAL}) dma_feed_next++;
  dma_feed_sent++;
  return burst;
endfunction

task automatic feed_dma_stream(int unsigned kind, line_list_t present);
  bit reads = kind inside {STREAM_READ_MISS, STREAM_READ_HIT} || kind >= STREAM_MIXED;
  bit writes = !(kind inside {STREAM_READ_MISS, STREAM_READ_HIT});
  while (!dma_feed_stop && tb_log::errors == 0) begin
    bit sent = 0;
    for (int write = 0; write < 2; write++) begin
      if (write ? !writes || env.dma.aw_queue.size() >= 2 :
          !reads || env.dma.ar_queue.size() >= 2)
        continue;
      dma_feed_log.push_back(stream_burst(kind, present, write));
      env.dma.submit(dma_feed_log[dma_feed_log.size()-1]);
      sent = 1;
    end
    if (!sent) wait_cycles(1);
  end
endtask

// Direct read hits, one at a time, while a DMA stream of one kind runs: first beat within 8
// cycles of acceptance
task automatic test_dma_hit_latency_beside_stream(int unsigned kind);
  localparam int unsigned READS = 160;
  line_list_t probe_lines = pool_of_sets(20, READS, 1);
  line_list_t present = pool_of_sets(21, 32, 2);
  string names[7] = '{"read misses", "read hits", "line write hits with four AWIDs",
                      "line write misses with four AWIDs", "partial writes of any AWIDs",
                      "mixed reads and writes", "mixed reads and writes with RREADY and BREADY low"};
  int unsigned overlapped = 0;
  int unsigned probe_reads[$];
  int unsigned refetched = 0;
  dma_stream_setup();
  start(8, 4);
  foreach (env.l1s[i]) env.l1s[i].capacity = READS / 8 + 4;

  // A stalled DMA port fills its buffers and must hold back nothing but itself
  if (kind == STREAM_STALLED) begin
    cfg.dma_rready_percent = 0;
    cfg.dma_bready_percent = 0;
  end
  warm_lines(probe_lines);
  warm_lines(present);
  foreach (probe_lines[i]) probe_reads.push_back(reads_of(probe_lines[i]));
  dma_feed_log.delete();
  dma_feed_stop = 0;
  dma_feed_sent = 0;
  dma_feed_next = 0;
  fork
    feed_dma_stream(kind, present);
  join_none
  wait_cycles(400);
  env.clear_figures();
  for (int i = 0; i < READS && tb_log::errors == 0; i++) begin
    tb_op read = load_op(probe_lines[i], i % WORDS_PER_LINE);
    env.l1s[i%8].workload.push_back(read);
    for (int waited = 0; waited < 1000 && read.accept_cycle < 0; waited++) @(negedge clk);
    if (env.dma.outstanding() != 0) overlapped++;
    wait_op(read);
    wait_cycles(env.rng.below(12));
  end
  dma_feed_stop = 1;
  wait fork;
  if (kind == STREAM_STALLED) begin
    int unsigned reads_taken = 0;
    int unsigned writes_taken = 0;
    foreach (dma_feed_log[i])
      if (dma_feed_log[i].addr_cycle >= 0) begin
        if (dma_feed_log[i].write) writes_taken++;
        else reads_taken++;
      end
    tb_log::check(reads_taken == DMA_RBUF_N && writes_taken == DMA_WBUF_N, $sformatf(
                  "stalled DMA port took %0d ARs and %0d AWs, expected its %0d and %0d buffer lines",
                  reads_taken, writes_taken, DMA_RBUF_N, DMA_WBUF_N));
  end
  cfg.dma_rready_percent = 100;
  cfg.dma_bready_percent = 100;
  dma_wait_all(dma_feed_log, 4 * DMA_WAIT_DEFAULT);
  foreach (probe_lines[i]) if (reads_of(probe_lines[i]) != probe_reads[i]) refetched++;
  $display(
      "MEASURED hit latency beside DMA %s: first beat at most %0d cycles after acceptance over %0d reads, %0d of them accepted with DMA bursts owed, %0d bursts sent (limit 8)",
      names[kind], env.first_beat_max, env.first_beat_count, overlapped, dma_feed_sent);
  tb_log::check(env.first_beat_count == READS, $sformatf(
                "%0d line responses seen for %0d direct reads", env.first_beat_count, READS));
  tb_log::check(refetched == 0, $sformatf(
                "%0d of the directly read lines were fetched again, so not every direct read hit",
                refetched));
  tb_log::check(overlapped >= 3 * READS / 4, $sformatf(
                "DMA bursts owed at the acceptance of %0d of %0d direct reads, expected at least %0d",
                overlapped, READS, 3 * READS / 4));
  tb_log::check(env.first_beat_max <= 8, $sformatf(
                "direct read hit returned its first beat %0d cycles after acceptance beside DMA %s, limit 8",
                env.first_beat_max, names[kind]));
  end_checks(0);
endtask

// Bursts of one ID queued or outstanding at the port
function automatic int unsigned dma_id_load(bit write, int unsigned id);
  int unsigned count = 0;
  if (write) begin
    foreach (env.dma.aw_queue[i]) if (env.dma.aw_queue[i].id == id) count++;
    if (env.dma.writes_out.exists(id)) count += env.dma.writes_out[id].size();
  end else begin
    foreach (env.dma.ar_queue[i]) if (env.dma.ar_queue[i].id == id) count++;
    if (env.dma.reads_out.exists(id)) count += env.dma.reads_out[id].size();
  end
  return count;
endfunction

function automatic bit l1s_busy();
  foreach (env.l1s[i]) if (!env.l1s[i].idle()) return 1;
  return 0;
endfunction

// Line reads, line writes and one-beat writes in turn, IDs 0 and 1 of each direction with at most
// two bursts each, while the L1 programs run
task automatic feed_contention_dma(line_list_t pool);
  int unsigned sent = 0;
  while (l1s_busy() && tb_log::errors == 0) begin
    int unsigned pick = sent % 3;
    bit write = pick != 0;
    int unsigned id = env.rng.below(2);
    line_key_t line = pool[env.rng.below(pool.size())];
    tb_dma_burst burst;
    if (dma_id_load(write, id) >= 2) id = 1 - id;
    if (dma_id_load(write, id) >= 2) begin
      wait_cycles(1);
      continue;
    end
    sent++;
    case (pick)
      0: burst = dma_line_read(line, id);
      1: burst = dma_line_write(line, id);
      default:
      burst = dma_burst(1, line_addr(line) | addr_t'(16 * env.rng.below(BEATS)), 1, 4,
                        AXI_BURST_INCR, id);
    endcase
    dma_feed_log.push_back(burst);
    env.dma.submit(burst);
  end
endtask

// Every ARID and AWID with two bursts queued or owed while the L1 programs run. Line reads on the
// read side, line writes and one-beat writes in turn on the write side.
localparam int unsigned BUSY_DEPTH = 2;

int unsigned busy_idle_cycles;
int unsigned busy_cycles;
int unsigned busy_reads_in_slice;
int unsigned busy_writes_in_slice;

task automatic feed_every_id(line_list_t pool);
  int unsigned writes_sent = 0;
  busy_idle_cycles = 0;
  busy_cycles = 0;
  busy_reads_in_slice = 0;
  busy_writes_in_slice = 0;
  while (l1s_busy() && tb_log::errors == 0) begin
    bit idle = 0;
    for (int id = 0; id < DMA_IDS; id++) begin
      if (dma_id_load(0, id) == 0 || dma_id_load(1, id) == 0) idle = 1;
      while (dma_id_load(0, id) < BUSY_DEPTH) begin
        dma_feed_log.push_back(dma_line_read(pool[env.rng.below(pool.size())], id));
        env.dma.submit(dma_feed_log[dma_feed_log.size()-1]);
      end
      while (dma_id_load(1, id) < BUSY_DEPTH) begin
        line_key_t line = pool[env.rng.below(pool.size())];
        if (writes_sent++ % 2 == 0) dma_feed_log.push_back(dma_line_write(line, id));
        else
          dma_feed_log.push_back(dma_burst(1, line_addr(line) | addr_t'(16 * env.rng.below(BEATS)),
                                           1, 4, AXI_BURST_INCR, id));
        env.dma.submit(dma_feed_log[dma_feed_log.size()-1]);
      end
    end

    // Bursts past their address handshake, as a measure of the load the slice holds
    foreach (env.dma.reads_out[id]) busy_reads_in_slice += env.dma.reads_out[id].size();
    foreach (env.dma.writes_out[id]) busy_writes_in_slice += env.dma.writes_out[id].size();
    if (idle && busy_cycles != 0) busy_idle_cycles++;
    busy_cycles++;
    wait_cycles(1);
  end
endtask

// Latency histogram of DMA bursts, from the address handshake to the last R beat or the B, in the
// buckets of the L1 request histogram
function automatic void print_burst_histogram(string name, longint latencies[$]);
  longint edges[11] = '{8, 16, 32, 64, 128, 256, 512, 1024, 2048, 4000, 8000};
  string names[12] = '{"0-7", "8-15", "16-31", "32-63", "64-127", "128-255", "256-511",
                       "512-1023", "1024-2047", "2048-3999", "4000-7999", "8000+"};
  int unsigned counts[12];
  longint worst = 0;
  foreach (counts[i]) counts[i] = 0;
  foreach (latencies[i]) begin
    int unsigned bucket = 11;
    for (int e = 0; e < 11; e++)
      if (latencies[i] < edges[e]) begin
        bucket = e;
        break;
      end
    counts[bucket]++;
    if (latencies[i] > worst) worst = latencies[i];
  end
  $display("MEASURED %s latency histogram (cycles: bursts), %0d bursts, max %0d", name,
           latencies.size(), worst);
  foreach (counts[i]) if (counts[i] != 0) $display("MEASURED   %10s: %0d", names[i], counts[i]);
endfunction

// The contention test with a DMA master beside the twelve L1s. By default the master uses IDs 0
// and 1 of each direction with at most two bursts each, as the interface's figure names it. With
// every_id set, all 16 ARIDs and all 16 AWIDs keep two bursts queued or owed for the whole run.
task automatic test_dma_contention_latency(bit every_id);
  line_list_t pool;
  longint read_latency[$];
  longint write_latency[$];
  longint worst_wait = 0;
  int unsigned served_reads[DMA_IDS];
  int unsigned served_writes[DMA_IDS];
  int unsigned fewest = '1;
  cfg.hop_min = 1;
  cfg.hop_max = 64;
  cfg.dram_latency_min = 150;
  cfg.dram_latency_max = 200;
  cfg.store_buffer_depth = 8;
  cfg.dma_rready_percent = 100;
  cfg.dma_bready_percent = 100;
  for (int t = 1; t <= 4; t++) pool.push_back(pool_line(150, t));
  for (int t = 1; t <= 18; t++) pool.push_back(pool_line(151, t));
  cfg.l1_drop_permille = 2;
  start(12, 2);
  for (int i = 0; i < 12; i++) random_program(i, 200, pool, 50, 30);
  dma_feed_log.delete();
  fork
    if (every_id) feed_every_id(pool);
    else feed_contention_dma(pool);
  join_none
  run_programs();
  wait fork;
  dma_wait_all(dma_feed_log, 4 * DMA_WAIT_DEFAULT);

  // Latency per direction, and the bursts each ID had served
  foreach (served_reads[id]) begin
    served_reads[id]  = 0;
    served_writes[id] = 0;
  end
  foreach (dma_feed_log[i]) begin
    tb_dma_burst burst = dma_feed_log[i];
    if (!burst.done) continue;
    if (burst.addr_cycle - burst.queued_cycle > worst_wait)
      worst_wait = burst.addr_cycle - burst.queued_cycle;
    if (burst.write) begin
      write_latency.push_back(burst.done_cycle - burst.addr_cycle);
      served_writes[burst.id]++;
    end else begin
      read_latency.push_back(burst.done_cycle - burst.addr_cycle);
      served_reads[burst.id]++;
    end
  end
  env.print_histogram();
  print_burst_histogram("DMA read", read_latency);
  print_burst_histogram("DMA write", write_latency);
  read_latency.sort();
  write_latency.sort();
  $display(
      "MEASURED contention with DMA%s: longest L1 request %0d cycles, longest DMA read %0d and write %0d cycles over %0d reads and %0d writes (limit 4000)",
      every_id ? ", every ID busy" : "", env.latency_max,
      read_latency.size() != 0 ? read_latency[read_latency.size()-1] : 0,
      write_latency.size() != 0 ? write_latency[write_latency.size()-1] : 0, read_latency.size(),
      write_latency.size());
  tb_log::check(read_latency.size() + write_latency.size() == dma_feed_log.size() &&
                read_latency.size() != 0 && write_latency.size() != 0, $sformatf(
                "%0d DMA reads and %0d writes answered of %0d bursts", read_latency.size(),
                write_latency.size(), dma_feed_log.size()));
  if (every_id) begin
    foreach (served_reads[id]) begin
      if (served_reads[id] < fewest) fewest = served_reads[id];
      if (served_writes[id] < fewest) fewest = served_writes[id];
    end
    $display(
        "MEASURED every ID busy: %0d of %0d cycles with an ID of either direction idle, on average %0.1f reads and %0.1f writes past their address handshake, fewest bursts served for one ID %0d, longest wait for an address handshake %0d cycles",
        busy_idle_cycles, busy_cycles, real'(busy_reads_in_slice) / real'(busy_cycles),
        real'(busy_writes_in_slice) / real'(busy_cycles), fewest, worst_wait);
    tb_log::check(busy_idle_cycles == 0, $sformatf(
                  "an ARID or AWID had no burst queued or owed in %0d cycles of the run",
                  busy_idle_cycles));
    tb_log::check(fewest >= 4, $sformatf(
                  "an ID had only %0d bursts served over the run, expected at least 4", fewest));
  end
  tb_log::check(env.latency_max <= DMA_BURST_LIMIT, $sformatf(
                "an L1 request took %0d cycles beside DMA, limit %0d", env.latency_max, DMA_BURST_LIMIT));
  foreach (read_latency[i])
    if (read_latency[i] > DMA_BURST_LIMIT) begin
      tb_log::error($sformatf(
                    "%0d DMA reads took over %0d cycles from the AR handshake, the longest %0d",
                    read_latency.size() - i, DMA_BURST_LIMIT, read_latency[read_latency.size()-1]));
      break;
    end
  foreach (write_latency[i])
    if (write_latency[i] > DMA_BURST_LIMIT) begin
      tb_log::error($sformatf(
                    "%0d DMA writes took over %0d cycles from the AW handshake, the longest %0d",
                    write_latency.size() - i, DMA_BURST_LIMIT, write_latency[write_latency.size()-1]));
      break;
    end
  check_dma_err_registers("after the contention run");
  end_checks();
endtask
