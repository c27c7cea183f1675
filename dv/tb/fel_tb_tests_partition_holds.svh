// Way partitioning: writes against held ways, hits on evicted lines, the pipeline model's traces

localparam longint HIT_LATENCY = 8;

// Requests placed on exact cycles. The models step at the rising edge, so an operation queued at
// the falling edge after step N is issued at N + 1 and, with one-cycle hops and the request port
// free, accepted at N + 3. Callers must be at a falling edge or between edges.

task automatic queue_at(int unsigned l1, tb_op op, longint cycle);
  do @(negedge clk); while (env.now < cycle);
  env.l1s[l1].workload.push_back(op);
endtask

// Fixed network timing, so that one delay means the same thing in every round
function automatic void exact_timing();
  cfg.hop_min = 1;
  cfg.hop_max = 1;
  cfg.source_gap_percent = 0;
  cfg.sink_stall_percent = 0;
  cfg.core_issue_percent = 100;
  cfg.axi_ready_percent = 100;
endfunction

// First UPDATE of a line logged from an index on, its cycle or -1; the index moves past it
function automatic longint next_update(line_key_t line, ref int unsigned from);
  for (; from < env.creq_log.size(); from++) begin
    if (env.creq_log[from].line == line && env.creq_log[from].op == CREQ_UPDATE) begin
      longint cycle = env.creq_log[from].cycle;
      from++;
      return cycle;
    end
  end
  return -1;
endfunction

// First ack of an L1 accepted after a cycle, or -1
function automatic longint ack_after(int unsigned l1, longint cycle, int unsigned from);
  for (int unsigned r = from; r < env.answer_log.size(); r++)
    if (!env.answer_log[r].cleanup && env.answer_log[r].src == env.l1s[l1].id &&
        env.answer_log[r].cycle > cycle)
      return env.answer_log[r].cycle;
  return -1;
endfunction

// AXI read of a line accepted at or after a cycle, or -1
function automatic longint read_issued(line_key_t line, longint since);
  foreach (env.dram.bursts[i])
    if (env.dram.bursts[i].line == line && env.dram.bursts[i].ar_cycle >= since)
      return env.dram.bursts[i].ar_cycle;
  return -1;
endfunction

function automatic longint last_done(tb_op ops[$]);
  longint last = 0;
  foreach (ops[i]) if (ops[i].done && ops[i].done_cycle > last) last = ops[i].done_cycle;
  return last;
endfunction

function automatic int unsigned done_before(tb_op ops[$], longint cycle);
  int unsigned count = 0;
  foreach (ops[i]) if (ops[i].done && ops[i].done_cycle < cycle) count++;
  return count;
endfunction

// Roles of the write stream test
localparam int unsigned STREAM_READER = 0;
localparam int unsigned STREAM_SHARER = 1;
localparam int unsigned STREAM_FIRST_WRITER = 2;
localparam int unsigned STREAM_WRITERS = 4;
localparam int STREAM_ACK_DELAY = 30;
localparam longint STREAM_SPAN = 6000;
localparam int STREAM_DELAY_FIRST = -6;
localparam int STREAM_DELAY_LAST = 6;

// Figures of one round of the write stream test
typedef struct {
  longint latency;
  int unsigned earlier;
  int unsigned writes;
  longint span;
  int achieved_min;
  int achieved_max;
  int unsigned on_delay;
} stream_round_t;

// Class A has way 0 alone, where line A has one sharer. Writers of class B send one write at a
// time to A, each accepted a fixed delay after the sharer's ack of the previous write's UPDATE,
// while a class-A read of line C waits for way 0.
//
// The sharer's ack is held back STREAM_ACK_DELAY cycles, and its acceptance follows the UPDATE by
// a fixed 3 + STREAM_ACK_DELAY cycles. We queue the next write from the UPDATE's cycle, so that
// delays before the ack can be reached too, and measure the delay achieved afterwards. With acks
// held back only 8 cycles, the read's own replays often met the UPDATE's completion first, and no
// delay kept the read waiting past three writes as in the pipeline model's trace.
task automatic hold_stream_round(bit atomic, int delay, int unsigned set,
                                 output stream_round_t figures);
  line_key_t shared = pool_line(set, 1);
  tb_op read = readline_op(pool_line(set, 2));
  tb_op writes[$];
  longint updates[$];
  int unsigned log_next;
  int unsigned answers_from;
  longint queue_cycle;
  longint started;
  bit read_queued = 0;
  figures.achieved_min = 1 << 30;
  figures.achieved_max = -(1 << 30);
  figures.on_delay = 0;

  run_op(STREAM_READER, readline_op(shared));
  check_line_way(shared, 16'h0001, "write stream line");
  run_op(STREAM_SHARER, load_op(shared, 0));
  env.l1s[STREAM_SHARER].answer_delay = STREAM_ACK_DELAY;
  log_next = env.creq_log.size();
  answers_from = env.answer_log.size();
  started = env.now;
  queue_cycle = env.now + 1;

  // The stream, with the read queued behind the first UPDATE
  while (tb_log::errors == 0) begin
    tb_op write;
    longint update = -1;
    if (atomic) write = atomic_op(OP_AMO, shared, 0, 1, AMO_ADD, 1);
    else write = store_op(shared, beat_t'(writes.size() % BEATS), '1, random_data());
    queue_at(STREAM_FIRST_WRITER + writes.size() % STREAM_WRITERS, write, queue_cycle);
    writes.push_back(write);
    while (update < 0 && !write.done && tb_log::errors == 0) begin
      @(negedge clk);
      update = next_update(shared, log_next);
    end
    updates.push_back(update);
    if (update >= 0) queue_cycle = update + STREAM_ACK_DELAY + delay;
    else queue_cycle = env.now + 2;
    if (!read_queued && update >= 0) begin
      queue_at(STREAM_READER, read, env.now + 1);
      read_queued = 1;
    end
    if (read.accept_cycle >= 0 && env.now >= read.accept_cycle + STREAM_SPAN) break;
    if (env.now - started > 4 * STREAM_SPAN) begin
      tb_log::error($sformatf("write stream: read of %h not accepted after %0d cycles",
                              read.line, env.now - started));
      break;
    end
  end
  env.l1s[STREAM_SHARER].answer_delay = 0;
  wait_op(read, 4 * STREAM_SPAN);
  run_programs();
  if (tb_log::errors != 0) return;

  // Delays achieved between each ack and the next write's acceptance
  for (int k = 0; k + 1 < writes.size(); k++) begin
    longint ack;
    int achieved;
    if (updates[k] < 0) continue;
    ack = ack_after(STREAM_SHARER, updates[k], answers_from);
    if (ack < 0) continue;
    achieved = int'(writes[k+1].accept_cycle - ack);
    if (achieved < figures.achieved_min) figures.achieved_min = achieved;
    if (achieved > figures.achieved_max) figures.achieved_max = achieved;
    if (achieved == delay) figures.on_delay++;
  end
  figures.latency = read.done_cycle - read.accept_cycle;
  figures.earlier = done_before(writes, read.done_cycle);
  figures.writes = writes.size();
  figures.span = last_done(writes) - writes[0].accept_cycle;
  $display(
      "MEASURED write stream, %s, delay %0d: read of C done %0d cycles after acceptance, %0d of %0d writes answered before it, stream of %0d cycles, delays achieved %0d to %0d (%0d on the delay)",
      atomic ? "AMOs" : "WRs", delay, figures.latency, figures.earlier, figures.writes,
      figures.span, figures.achieved_min, figures.achieved_max, figures.on_delay);
  tb_log::check(figures.latency <= LATENCY_BOUND, $sformatf(
                "write stream, %s, delay %0d: read of C took %0d cycles beside %0d writes, limit %0d",
                atomic ? "AMOs" : "WRs", delay, figures.latency, figures.earlier, LATENCY_BOUND));
  tb_log::check(last_done(writes) > read.done_cycle, $sformatf(
                "write stream, %s, delay %0d: the stream ended at %0d, before the read of C at %0d",
                atomic ? "AMOs" : "WRs", delay, last_done(writes), read.done_cycle));
  check_line_way(read.line, 16'h0001, "read of C beside the write stream");
  if (atomic && tb_log::errors == 0)
    check_amo_steps(writes, initial_line(shared)[63:0], "write stream counter");
endtask

task automatic test_partition_hold_write_stream();
  stream_round_t figures;
  longint latency_max = 0;
  int unsigned earlier_max = 0;
  int unsigned rounds = 0;
  exact_timing();
  partition_start(STREAM_FIRST_WRITER + STREAM_WRITERS, 4);
  set_l1_class(STREAM_READER, CLASS_A);
  for (int i = STREAM_SHARER; i < STREAM_FIRST_WRITER + STREAM_WRITERS; i++)
    set_l1_class(i, CLASS_B);
  set_way_mask(CLASS_A, 16'h0001);
  set_way_mask(CLASS_B, 16'hFFFE);
  set_way_mask(0, 16'hFFFE);
  for (int phase = 0; phase < 2; phase++)
    for (int delay = STREAM_DELAY_FIRST; delay <= STREAM_DELAY_LAST; delay++) begin
      if (tb_log::errors != 0) break;
      hold_stream_round(phase == 1, delay, 20 + 3 * rounds, figures);
      rounds++;
      if (figures.latency > latency_max) latency_max = figures.latency;
      if (figures.earlier > earlier_max) earlier_max = figures.earlier;
    end
  $display(
      "MEASURED write stream: %0d rounds of WRs and AMOs at delays %0d to %0d after the sharer's ack, worst read of C %0d cycles after acceptance (limit 4000), at most %0d writes answered before it",
      rounds, STREAM_DELAY_FIRST, STREAM_DELAY_LAST, latency_max, earlier_max);
  partition_end_checks();
endtask

// Pipeline cycles at which two lines first reached P2 in that order, read inside the slice to
// show where the stimulus landed. Shared with the forked watcher.
bit p2_watch_stop;
longint p2_first_at;
longint p2_second_at;

task automatic watch_p2_pair(line_key_t first, line_key_t second);
  p2_first_at  = -1;
  p2_second_at = -1;
  while (!p2_watch_stop && tb_log::errors == 0) begin
    line_key_t line;
    @(negedge clk);
    if (!p2_request(line)) continue;
    if (line == first && p2_first_at < 0) p2_first_at = env.now;
    else if (line == second && p2_first_at >= 0 && p2_second_at < 0) p2_second_at = env.now;
  end
endtask

// Class P has way 1 alone and class Q way 0 alone. Way 0 is invalid and way 1 holds line A. A
// class-P read of line B evicts A, and a class-Q read of A is accepted 0 to 3 cycles behind it.
// The hit on A in way 1 must become a miss that fills way 0, after the eviction's invalidation
// where A has a sharer. Four kinds of A: with a sharer or without, dirty or clean.
task automatic test_partition_evicted_hit();
  localparam int unsigned GAPS = 4;
  localparam int unsigned KINDS = 4;
  localparam int unsigned ROUNDS = 2 * GAPS * KINDS;
  localparam int unsigned EVICTOR = 0;
  localparam int unsigned HITTER = 1;
  localparam int unsigned SHARER = 2;
  localparam int unsigned DIRTIER = 3;
  int unsigned gaps_seen[GAPS + 1];
  int unsigned behind[KINDS];
  longint latency_max = 0;
  exact_timing();
  partition_start(4, 4);
  set_l1_class(EVICTOR, CLASS_A);
  set_l1_class(HITTER, CLASS_B);
  set_l1_class(SHARER, CLASS_C);
  set_l1_class(DIRTIER, CLASS_C);
  set_way_mask(CLASS_A, 16'h0002);
  set_way_mask(CLASS_B, 16'h0001);
  set_way_mask(CLASS_C, 16'hFFFC);
  set_way_mask(0, 16'hFFFC);
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    int unsigned gap = round % GAPS;
    int unsigned kind = (round / GAPS) % KINDS;
    bit shared = kind < 2;
    bit dirty = kind % 2 == 0;
    int unsigned set = 60 + 5 * round;
    line_key_t line = pool_line(set, 1);
    beat_t beat = beat_t'(round % BEATS);
    data_t data = random_data();
    line_data_t expected = initial_line(line);
    longint unsigned key = {env.l1s[HITTER].id, line};
    tb_op evict = readline_op(pool_line(set, 2));
    tb_op hit = readline_op(line);
    int measured;
    run_op(EVICTOR, readline_op(line));
    check_line_way(line, 16'h0002, "evicted hit, line of class P");
    if (dirty) begin
      run_op(DIRTIER, store_op(line, beat, '1, data));
      expected = merge_beat(expected, beat, '1, data);
    end
    if (shared) run_op(SHARER, load_op(line, 0));
    wait_quiet();

    // The evicting read, then the hit behind it
    p2_watch_stop = 0;
    fork
      watch_p2_pair(evict.line, line);
    join_none
    @(negedge clk);
    queue_at(EVICTOR, evict, env.now + 1);
    queue_at(HITTER, hit, env.now + 1 + gap);
    wait_op(evict, LATENCY_BOUND);
    wait_op(hit, LATENCY_BOUND);
    p2_watch_stop = 1;
    wait fork;
    if (!evict.done || !hit.done) break;
    measured = int'(hit.accept_cycle - evict.accept_cycle) - 1;
    if (measured >= 0 && measured < GAPS) gaps_seen[measured]++;
    else gaps_seen[GAPS]++;
    if (p2_first_at >= 0 && p2_second_at == p2_first_at + 1) behind[kind]++;
    if (hit.done_cycle - hit.accept_cycle > latency_max)
      latency_max = hit.done_cycle - hit.accept_cycle;
    wait_quiet();
    check_line_way(line, 16'h0001, $sformatf("evicted hit, %0d cycles behind the eviction",
                                             measured));
    check_line_way(evict.line, 16'h0002, "evicting read of class P");
    tb_log::check(env.served_line.exists(key) && env.served_line[key] == expected, $sformatf(
                  "evicted hit, %0d cycles behind: read of %h returned %h, expected %h", measured,
                  line, env.served_line.exists(key) ? env.served_line[key] : '0, expected));
  end
  $display(
      "MEASURED evicted hit: %0d rounds, class-Q read accepted 0, 1, 2 and 3 cycles behind the eviction in %0d, %0d, %0d and %0d rounds (%0d otherwise), worst %0d cycles, line always in way 0",
      ROUNDS, gaps_seen[0], gaps_seen[1], gaps_seen[2], gaps_seen[3], gaps_seen[GAPS],
      latency_max);
  $display(
      "MEASURED evicted hit: read of A at P2 right behind the eviction in %0d, %0d, %0d and %0d rounds (dirty with a sharer, clean with a sharer, dirty alone, clean alone)",
      behind[0], behind[1], behind[2], behind[3]);
  for (int g = 0; g < GAPS; g++)
    tb_log::check(gaps_seen[g] != 0, $sformatf(
                  "evicted hit: no class-Q read accepted %0d cycles behind the eviction", g));
  for (int k = 0; k < KINDS; k++)
    tb_log::check(behind[k] != 0, $sformatf(
                  "evicted hit: the read of A never reached P2 right behind the eviction (kind %0d)",
                  k));
  partition_end_checks();
endtask

// Trace of the pipeline model for the rule that a released way goes only to a waiter whose mask
// holds it. Class 1 has way 1 alone and class 2 ways 0 and 1. A fill into way 1 is held at
// memory and way 0 is locked by an UPDATE whose ack comes late (even rounds) or by write passes
// of an AMO stream (odd rounds). A class-1 read and then a class-2 read miss. The release of way
// 0 must reach the class-2 read, which finishes long before the fill is let go.
task automatic test_partition_model_handoff_mask();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned FILLER = 0;
  localparam int unsigned NARROW = 1;
  localparam int unsigned WIDE = 2;
  localparam int unsigned SHARER = 3;
  localparam int unsigned FIRST_STREAMER = 4;
  localparam int unsigned STREAMERS = 4;
  localparam int unsigned ACK_DELAY = 300;
  localparam longint FILL_HOLD = 1500;
  longint wide_max = 0;
  longint narrow_max = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 4;
  cfg.core_issue_percent = 100;
  cfg.source_gap_percent = 0;
  partition_start(FIRST_STREAMER + STREAMERS, 4);
  set_l1_class(FILLER, 1);
  set_l1_class(NARROW, 1);
  set_l1_class(WIDE, 2);
  for (int i = SHARER; i < FIRST_STREAMER + STREAMERS; i++) set_l1_class(i, 3);
  set_way_mask(1, 16'h0002);
  set_way_mask(3, 16'hFFFC);
  set_way_mask(0, 16'hFFFC);
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    bit passes = round % 2;
    int unsigned set = 70 + 9 * round;
    line_key_t locked = pool_line(set, 1);
    line_key_t filled = pool_line(set, 2);
    tb_op fill = readline_op(filled);
    tb_op narrow = readline_op(pool_line(set, 3));
    tb_op wide = readline_op(pool_line(set, 4));
    tb_op lock = store_op(locked, 1, '1, random_data());
    tb_op amos[$];
    int unsigned log_start = env.creq_log.size();
    int unsigned acks_before = env.l1s[SHARER].acks_sent;
    longint released;

    // Way 0 holds the locked line, way 1 waits for a fill
    set_way_mask(2, 16'h0001);
    run_op(WIDE, readline_op(locked));
    check_line_way(locked, 16'h0001, "hand-off, line in way 0");
    set_way_mask(2, 16'h0003);
    env.dram.read_held[filled] = 1;
    env.l1s[FILLER].workload.push_back(fill);
    wait_memory_read(filled, memory_reads(filled));

    // Way 0 locked
    if (passes) begin
      for (int i = FIRST_STREAMER; i < FIRST_STREAMER + STREAMERS; i++)
        for (int k = 0; k < 60; k++) begin
          tb_op amo = atomic_op(OP_AMO, locked, 8, 1, AMO_ADD, 1);
          amos.push_back(amo);
          env.l1s[i].workload.push_back(amo);
        end
      wait_cycles(60);
    end else begin
      run_op(SHARER, load_op(locked, 0));
      acks_before = env.l1s[SHARER].acks_sent;
      env.l1s[SHARER].answer_delay = ACK_DELAY;
      env.l1s[FIRST_STREAMER].workload.push_back(lock);
      wait_updates(log_start, locked, 1);
    end

    // The class-1 miss, then the class-2 miss
    env.l1s[NARROW].workload.push_back(narrow);
    wait_accepted(narrow);
    wait_cycles(4);
    env.l1s[WIDE].workload.push_back(wide);
    wait_accepted(wide);

    // The fill is let go only FILL_HOLD cycles later
    while (env.now < wide.accept_cycle + FILL_HOLD && tb_log::errors == 0) begin
      wait_cycles(1);
      if (env.l1s[SHARER].acks_sent > acks_before) env.l1s[SHARER].answer_delay = 0;
    end
    env.l1s[SHARER].answer_delay = 0;
    env.dram.read_held.delete(filled);
    released = env.now;
    wait_op(narrow, LATENCY_BOUND);
    wait_op(fill, LATENCY_BOUND);
    run_programs();
    if (!narrow.done || !wide.done) break;
    if (wide.done_cycle - wide.accept_cycle > wide_max)
      wide_max = wide.done_cycle - wide.accept_cycle;
    if (narrow.done_cycle - narrow.accept_cycle > narrow_max)
      narrow_max = narrow.done_cycle - narrow.accept_cycle;
    tb_log::check(wide.done_cycle < released, $sformatf(
                  "hand-off round %0d: the class-2 read finished at %0d, after the fill of way 1 was let go at %0d",
                  round, wide.done_cycle, released));
    tb_log::check(passes || wide.done_cycle > lock.done_cycle, $sformatf(
                  "hand-off round %0d: the class-2 read finished at %0d, before the UPDATE locking way 0 at %0d",
                  round, wide.done_cycle, lock.done_cycle));
    tb_log::check(narrow.done_cycle > released, $sformatf(
                  "hand-off round %0d: the class-1 read finished at %0d, before the fill of way 1 was let go at %0d",
                  round, narrow.done_cycle, released));
    tb_log::check(narrow.done_cycle - narrow.accept_cycle <= LATENCY_BOUND, $sformatf(
                  "hand-off round %0d: the class-1 read took %0d cycles", round,
                  narrow.done_cycle - narrow.accept_cycle));
    check_line_way(wide.line, 16'h0001, "hand-off, class-2 read");
    check_line_way(narrow.line, 16'h0002, "hand-off, class-1 read");
    if (passes && tb_log::errors == 0)
      check_amo_steps(amos, initial_line(locked)[64+:64], "hand-off counter");
  end
  $display(
      "MEASURED model hand-off trace: %0d rounds, class-2 read done at most %0d cycles after acceptance, class-1 read at most %0d with its way's fill held %0d cycles",
      ROUNDS, wide_max, narrow_max, FILL_HOLD);
  partition_end_checks();
endtask

// Trace of the pipeline model for the stop of new writes at P0. One class has ways 0 and 1. Way
// 0 waits for a fill held at memory, and eight L1s of another class send AMOs to line A in way
// 1. A read of the class misses in the middle of the stream and must take way 1 while the
// stream runs, long before the fill is let go.
task automatic test_partition_model_write_stop();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned STREAMERS = 8;
  localparam int unsigned AMOS = 60;
  localparam longint FILL_HOLD = 2500;
  longint latency_max = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 4;
  cfg.core_issue_percent = 100;
  cfg.source_gap_percent = 0;
  partition_start(STREAMERS + 1, 4);
  set_l1_class(0, CLASS_A);
  for (int i = 1; i <= STREAMERS; i++) set_l1_class(i, CLASS_B);
  set_way_mask(CLASS_B, 16'hFFFC);
  set_way_mask(0, 16'hFFFC);
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    int unsigned set = 80 + 11 * round;
    line_key_t counter = pool_line(set, 1);
    line_key_t filled = pool_line(set, 2);
    tb_op fill = readline_op(filled);
    tb_op miss = readline_op(pool_line(set, 3));
    tb_op amos[$];
    longint released;

    // Line A in way 1, then a fill held into way 0
    set_way_mask(CLASS_A, 16'h0002);
    run_op(0, readline_op(counter));
    check_line_way(counter, 16'h0002, "write stop counter");
    set_way_mask(CLASS_A, 16'h0003);
    env.dram.read_held[filled] = 1;
    env.l1s[0].workload.push_back(fill);
    wait_memory_read(filled, memory_reads(filled));

    // The stream, then the miss in its middle
    for (int i = 1; i <= STREAMERS; i++)
      for (int k = 0; k < AMOS; k++) begin
        tb_op amo = atomic_op(OP_AMO, counter, 0, 1, AMO_ADD, 1);
        amos.push_back(amo);
        env.l1s[i].workload.push_back(amo);
      end
    wait_cycles(150);
    env.l1s[0].workload.push_back(miss);
    wait_accepted(miss);
    while (!miss.done && env.now < miss.accept_cycle + FILL_HOLD && tb_log::errors == 0)
      wait_cycles(1);
    wait_cycles(20);
    env.dram.read_held.delete(filled);
    released = env.now;
    wait_op(miss, LATENCY_BOUND);
    wait_op(fill, LATENCY_BOUND);
    run_programs();
    if (!miss.done) break;
    if (miss.done_cycle - miss.accept_cycle > latency_max)
      latency_max = miss.done_cycle - miss.accept_cycle;
    tb_log::check(miss.done_cycle < released, $sformatf(
                  "write stop round %0d: the miss finished at %0d, after the fill of way 0 was let go at %0d",
                  round, miss.done_cycle, released));
    tb_log::check(last_done(amos) > miss.done_cycle, $sformatf(
                  "write stop round %0d: the AMO stream ended at %0d, before the miss finished at %0d",
                  round, last_done(amos), miss.done_cycle));
    check_line_way(miss.line, 16'h0002, "write stop miss");
    check_line_way(filled, 16'h0001, "write stop fill");
    if (tb_log::errors == 0) check_amo_steps(amos, initial_line(counter)[63:0], "write stop counter");
  end
  $display(
      "MEASURED model write stop trace: %0d rounds, miss of the two-way class beside %0d AMOs done at most %0d cycles after acceptance (limit 4000), the other way's fill held %0d cycles",
      ROUNDS, STREAMERS * AMOS, latency_max, FILL_HOLD);
  partition_end_checks();
endtask

// Trace of the pipeline model for a hold kept while its owner waits for a table entry. The
// pending-write list is full of write-backs whose B is held back, and a class-A write misses on
// a set whose only class-A way holds line A, dirty and under an AMO stream from four L1s of
// another class. The write must take way 0 once a pending-write entry frees, while the stream
// still runs.
localparam int unsigned TABLE_EVICTORS = 4;
localparam longint TABLE_B_HOLD = 1500;

task automatic test_partition_model_hold_table_wait();
  localparam int unsigned ROUNDS = 3;
  localparam int unsigned STREAMERS = 4;
  localparam int unsigned AMOS = 150;
  int unsigned first_evictor = STREAMERS + 1;
  longint latency_max = 0;
  int unsigned full_at_accept = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 4;
  cfg.core_issue_percent = 100;
  cfg.source_gap_percent = 0;
  cfg.axi_ready_percent = 100;
  partition_start(first_evictor + TABLE_EVICTORS, 4);
  set_l1_class(0, CLASS_A);
  for (int i = 1; i <= STREAMERS; i++) set_l1_class(i, CLASS_B);
  for (int i = first_evictor; i < first_evictor + TABLE_EVICTORS; i++) set_l1_class(i, CLASS_C);
  set_way_mask(CLASS_A, 16'h0001);
  set_way_mask(CLASS_B, 16'hFEFE);
  set_way_mask(CLASS_C, 16'h0100);
  set_way_mask(0, 16'hFEFE);
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    int unsigned set = 30 + 13 * round;
    line_key_t counter = pool_line(set, 1);
    tb_op miss = store_op(pool_line(set, 2), beat_t'(round % BEATS), '1, random_data());
    tb_op amos[$];
    line_list_t held;
    int unsigned waited = 0;
    longint first_b = -1;
    bit full;
    run_op(0, readline_op(counter));
    check_line_way(counter, 16'h0001, "table wait counter");

    // Dirty lines of class C evicted by reads of its one way, each write-back's B held back
    for (int i = 0; i < PWL_N; i++) begin
      line_key_t dirty = pool_line(128 + i, 10 + 2 * round);
      int unsigned l1 = first_evictor + i % TABLE_EVICTORS;
      held.push_back(dirty);
      env.dram.write_delay[dirty] = TABLE_B_HOLD;
      env.l1s[l1].workload.push_back(store_op(dirty, 0, '1, random_data()));
      env.l1s[l1].workload.push_back(fence_op());
      env.l1s[l1].workload.push_back(readline_op(pool_line(128 + i, 11 + 2 * round)));
    end
    while (env.dram.lines_writing.size() < PWL_N && waited < 4000 && tb_log::errors == 0) begin
      wait_cycles(1);
      waited++;
    end
    tb_log::check(env.dram.lines_writing.size() == PWL_N, $sformatf(
                  "table wait round %0d: %0d write-backs waiting for B, the pending-write list never filled",
                  round, env.dram.lines_writing.size()));

    // The AMO stream, then the write miss
    for (int i = 1; i <= STREAMERS; i++)
      for (int k = 0; k < AMOS; k++) begin
        tb_op amo = atomic_op(OP_AMO, counter, 0, 1, AMO_ADD, 1);
        amos.push_back(amo);
        env.l1s[i].workload.push_back(amo);
      end
    wait_cycles(60);
    env.l1s[0].workload.push_back(miss);
    wait_accepted(miss);
    full = env.dram.lines_writing.size() == PWL_N;
    if (full) full_at_accept++;
    wait_op(miss, 2 * LATENCY_BOUND);
    run_programs();
    foreach (held[i]) env.dram.write_delay.delete(held[i]);
    if (!miss.done) break;
    foreach (env.dram.write_log[i])
      if (env.dram.write_log[i].b_cycle > miss.accept_cycle &&
          (first_b < 0 || env.dram.write_log[i].b_cycle < first_b))
        first_b = env.dram.write_log[i].b_cycle;
    if (miss.done_cycle - miss.accept_cycle > latency_max)
      latency_max = miss.done_cycle - miss.accept_cycle;
    $display(
        "MEASURED model table wait trace, round %0d: write miss done %0d cycles after acceptance and %0d after the first B that freed a pending-write entry, pending-write list full at acceptance %0d, %0d AMOs answered after it",
        round, miss.done_cycle - miss.accept_cycle, miss.done_cycle - first_b, full,
        amos.size() - done_before(amos, miss.done_cycle + 1));
    tb_log::check(!full || (first_b >= 0 && miss.done_cycle > first_b), $sformatf(
                  "table wait round %0d: the write miss with a dirty victim finished at %0d, before any pending-write entry freed (first B at %0d)",
                  round, miss.done_cycle, first_b));
    tb_log::check(miss.done_cycle - miss.accept_cycle <= LATENCY_BOUND, $sformatf(
                  "table wait round %0d: the write miss took %0d cycles, limit %0d", round,
                  miss.done_cycle - miss.accept_cycle, LATENCY_BOUND));
    tb_log::check(last_done(amos) > miss.done_cycle, $sformatf(
                  "table wait round %0d: the AMO stream ended at %0d, before the write miss at %0d",
                  round, last_done(amos), miss.done_cycle));
    check_line_way(miss.line, 16'h0001, "table wait write miss");
    if (tb_log::errors == 0)
      check_amo_steps(amos, initial_line(counter)[63:0], "table wait counter");
  end
  $display(
      "MEASURED model table wait trace: %0d rounds, worst write miss %0d cycles (limit 4000), pending-write list full at acceptance in %0d rounds, B held %0d cycles",
      ROUNDS, latency_max, full_at_accept, TABLE_B_HOLD);
  tb_log::check(full_at_accept == ROUNDS, $sformatf(
                "the pending-write list was full at the write miss's acceptance in only %0d of %0d rounds",
                full_at_accept, ROUNDS));
  partition_end_checks();
endtask

// A class-A read of line C waits for way 0 of its set, locked by an UPDATE of line A, and the
// miss tracker then fills with reads held at memory. Once the UPDATE completes, the read holds way
// 0 while it waits for a tracker entry. L1 Y reads A, then L1 X sends a WR and a RD of A. Y's
// read is a plain hit. The WR must wait until the read of C has taken the way, and X's RD must
// return the written beat. The UPDATE's ack comes one cycle later in each round, so that the
// release meets the waiting read at different points of its replays.
task automatic test_partition_hold_line_order();
  localparam int unsigned ROUNDS = 5;
  localparam int unsigned READER = 0;
  localparam int unsigned SHARER = 1;
  localparam int unsigned LOCKER = 2;
  localparam int unsigned WRITER = 3;
  localparam int unsigned HITTER = 4;
  localparam int unsigned FIRST_FEEDER = 5;
  localparam int unsigned FEEDERS = 6;
  localparam int unsigned ACK_DELAY = 400;
  localparam int unsigned HOLD_WAIT = 300;
  longint hit_max = 0;
  longint write_wait_min = -1;
  exact_timing();
  cfg.core_outstanding = 4;
  partition_start(FIRST_FEEDER + FEEDERS, 4);
  set_l1_class(READER, CLASS_A);
  for (int i = SHARER; i < FIRST_FEEDER; i++) set_l1_class(i, CLASS_B);
  for (int i = FIRST_FEEDER; i < FIRST_FEEDER + FEEDERS; i++) set_l1_class(i, CLASS_C);
  set_way_mask(CLASS_A, 16'h0001);
  set_way_mask(CLASS_B, 16'hFFFE);
  set_way_mask(CLASS_C, 16'hFFFE);
  set_way_mask(0, 16'hFFFE);
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    int unsigned set = 40 + 17 * round;
    line_key_t line = pool_line(set, 1);
    tb_op miss = readline_op(pool_line(set, 2));
    tb_op hit = readline_op(line);
    beat_t beat = beat_t'((round + 1) % BEATS);
    data_t data = random_data();
    tb_op write = store_op(line, beat, '1, data);
    tb_op read = readline_op(line);
    tb_op lock = store_op(line, 0, 16'h00FF, random_data());
    longint unsigned key = {env.l1s[WRITER].id, line};
    line_list_t feeds;
    int unsigned log_start;
    int unsigned acks_before;
    int unsigned waited = 0;
    longint start;
    longint miss_read;
    run_op(READER, readline_op(line));
    check_line_way(line, 16'h0001, "line order, line A");
    run_op(SHARER, load_op(line, 0));

    // An UPDATE with a late ack locks way 0, and the read of C parks for the way
    log_start = env.creq_log.size();
    acks_before = env.l1s[SHARER].acks_sent;
    env.l1s[SHARER].answer_delay = ACK_DELAY + round;
    env.l1s[LOCKER].workload.push_back(lock);
    wait_updates(log_start, line, 1);
    while (env.l1s[SHARER].acks_sent == acks_before && tb_log::errors == 0) wait_cycles(1);
    env.l1s[SHARER].answer_delay = 0;
    env.l1s[READER].workload.push_back(miss);
    wait_accepted(miss);

    // Every miss tracker entry taken by reads held at memory before the UPDATE completes, so that
    // the read of C, handed way 0, keeps it while it waits for an entry
    for (int j = 0; j < MSHR_N; j++) begin
      line_key_t feed = pool_line(150 + j, 5 + round);
      feeds.push_back(feed);
      env.dram.read_held[feed] = 1;
      env.l1s[FIRST_FEEDER+j%FEEDERS].workload.push_back(readline_op(feed));
    end
    while (env.dram.outstanding_reads() < MSHR_N && waited < ACK_DELAY && tb_log::errors == 0) begin
      wait_cycles(1);
      waited++;
    end
    tb_log::check(env.dram.outstanding_reads() == MSHR_N && !lock.done, $sformatf(
                  "line order round %0d: %0d reads at memory when the UPDATE completed", round,
                  env.dram.outstanding_reads()));
    wait_op(lock, 2 * ACK_DELAY);
    wait_quiet_except(miss, feeds.size());
    wait_cycles(30);

    // Y's read, then X's WR and RD, one cycle apart at the port
    @(negedge clk);
    start = env.now + 1;
    queue_at(HITTER, hit, start);
    queue_at(WRITER, write, start + 1);
    env.l1s[WRITER].workload.push_back(read);
    wait_op(hit, 200);
    wait_cycles(HOLD_WAIT);
    tb_log::check(!write.done, $sformatf(
                  "line order round %0d: the WR to A was answered at %0d while the read of C held way 0 waiting for a tracker entry",
                  round, write.done_cycle));
    tb_log::check(!miss.done, $sformatf(
                  "line order round %0d: the read of C finished with every tracker entry taken",
                  round));

    // Memory lets the tracker go
    foreach (feeds[j]) env.dram.read_held.delete(feeds[j]);
    wait_op(miss, LATENCY_BOUND);
    wait_op(write, LATENCY_BOUND);
    wait_op(read, LATENCY_BOUND);
    run_programs();
    if (!miss.done || !write.done || !read.done || !hit.done) break;
    miss_read = read_issued(miss.line, miss.accept_cycle);
    if (env.first_beat_to[env.l1s[HITTER].id] > hit_max)
      hit_max = env.first_beat_to[env.l1s[HITTER].id];
    if (miss_read >= 0 && (write_wait_min < 0 || write.done_cycle - miss_read < write_wait_min))
      write_wait_min = write.done_cycle - miss_read;
    $display(
        "MEASURED line order round %0d: Y's read first beat %0d cycles after acceptance, X's WR answered %0d cycles after the read of C went to memory, X's RD accepted %0d cycles after the WR",
        round, env.first_beat_to[env.l1s[HITTER].id], write.done_cycle - miss_read,
        read.accept_cycle - write.accept_cycle);
    tb_log::check(hit.accept_cycle < write.accept_cycle, $sformatf(
                  "line order round %0d: Y's read accepted at %0d, not ahead of the WR at %0d",
                  round, hit.accept_cycle, write.accept_cycle));
    tb_log::check(env.first_beat_to[env.l1s[HITTER].id] <= HIT_LATENCY, $sformatf(
                  "line order round %0d: Y's read of A, a hit accepted ahead of the WR, returned its first beat %0d cycles after acceptance, limit %0d",
                  round, env.first_beat_to[env.l1s[HITTER].id], HIT_LATENCY));
    tb_log::check(miss_read >= 0 && write.done_cycle > miss_read, $sformatf(
                  "line order round %0d: the WR to A was answered at %0d, before the read of C took way 0 (memory read at %0d)",
                  round, write.done_cycle, miss_read));
    tb_log::check(read.accept_cycle > write.accept_cycle && env.served_line.exists(key) &&
                      env.served_line[key][128*beat+:128] == data, $sformatf(
                  "line order round %0d: RD of A accepted at %0d after the WR at %0d returned beat %0d = %h, expected the written %h",
                  round, read.accept_cycle, write.accept_cycle, beat,
                  env.served_line.exists(key) ? env.served_line[key][128*beat+:128] : '0, data));
    tb_log::check(miss.done_cycle - miss.accept_cycle <= LATENCY_BOUND, $sformatf(
                  "line order round %0d: the read of C took %0d cycles", round,
                  miss.done_cycle - miss.accept_cycle));
    check_line_way(miss.line, 16'h0001, "line order, read of C");
  end
  $display(
      "MEASURED line order: %0d rounds, hit ahead of the held WR at most %0d cycles to its first beat (limit 8), WR answered at least %0d cycles after the holder's memory read",
      ROUNDS, hit_max, write_wait_min);
  partition_end_checks();
endtask

// Wait until nothing moves but the given request and the reads held at memory
task automatic wait_quiet_except(tb_op op, int unsigned held_reads, int unsigned limit = 2000);
  int unsigned waited = 0;
  while (env.requests.size() > held_reads + 1 && waited < limit && tb_log::errors == 0) begin
    wait_cycles(1);
    waited++;
  end
  tb_log::check(env.requests.size() <= held_reads + 1, $sformatf(
                "%0d requests open beside %s and %0d reads held at memory", env.requests.size(),
                op.describe(), held_reads));
endtask

// An L1 moves from class P (way 2) to class Q (way 9) and back by CLASS_MAP writes, and its read
// of a missing line is accepted from 4 cycles before to 6 cycles after each write completes.
// Inside the window of 0 to 2 cycles the line may go to either way, and outside it only to the
// class in force.
task automatic test_partition_map_window();
  localparam int FIRST = -4;
  localparam int LAST = 6;
  localparam int unsigned APB_LEAD = 4;
  localparam int unsigned SPAN = LAST - FIRST + 1;
  localparam int unsigned PASSES = 3;
  localparam int unsigned MOVER = 0;
  localparam int unsigned CLASS_P = 1;
  localparam int unsigned CLASS_Q = 2;
  localparam string WINDOW_COVER = "way taken by a request inside a class map write's window";
  int unsigned seen[SPAN];
  int unsigned new_way[SPAN];
  int unsigned in_window = 0;
  int unsigned other = 0;
  int unsigned covered_before;
  int unsigned current = CLASS_P;
  int unsigned round = 0;
  exact_timing();
  partition_start(2, 4);
  set_l1_class(MOVER, current);
  set_way_mask(CLASS_P, 16'h0004);
  set_way_mask(CLASS_Q, 16'h0200);
  set_way_mask(0, 16'hFDFB);
  covered_before = env.covered(WINDOW_COVER);

  // The read queued at a sweep of offsets from the start of the APB write
  for (int pass = 0; pass < PASSES && tb_log::errors == 0; pass++)
    for (int offset = 0; offset < 12 && tb_log::errors == 0; offset++) begin
      tb_op read = readline_op(pool_line(100 + round, 1));
      int unsigned target = current == CLASS_P ? CLASS_Q : CLASS_P;
      way_mask_t old_ways = current == CLASS_P ? 16'h0004 : 16'h0200;
      way_mask_t new_ways = current == CLASS_P ? 16'h0200 : 16'h0004;
      longint written;
      int distance;
      tb_setting_t changes[$];
      @(negedge clk);
      fork
        begin
          repeat (APB_LEAD) @(negedge clk);
          set_l1_class(MOVER, target);
        end
        queue_at(MOVER, read, env.now + offset);
      join
      @(negedge clk);
      changes = env.ref_model.partition.class_history[env.l1s[MOVER].id];
      written = changes[changes.size()-1].cycle;
      current = target;
      round++;
      wait_op(read, LATENCY_BOUND);
      wait_quiet();
      if (!read.done) break;
      distance = int'(read.accept_cycle - written);
      if (distance >= FIRST && distance <= LAST) seen[distance-FIRST]++;
      else other++;
      if (distance >= 0 && distance <= tb_partition::CLASS_SETTLE) begin
        in_window++;
        check_line_way(read.line, old_ways | new_ways, $sformatf(
                       "read accepted %0d cycles after the class map write", distance));
      end else if (distance < 0) begin
        check_line_way(read.line, old_ways, $sformatf(
                       "read accepted %0d cycles before the class map write", -distance));
      end else begin
        check_line_way(read.line, new_ways, $sformatf(
                       "read accepted %0d cycles after the class map write", distance));
      end
      if (distance >= FIRST && distance <= LAST && (new_ways & (16'h1 << line_way(read.line))) != 0)
        new_way[distance-FIRST]++;
    end
  for (int d = FIRST; d <= LAST; d++)
    $display(
        "MEASURED map window: read accepted %0d cycles after the write, %0d rounds, %0d into the new class's way",
        d, seen[d-FIRST], new_way[d-FIRST]);
  $display(
      "MEASURED map window: %0d reads inside the window, %0d outside the range shown, cover point hit %0d times",
      in_window, other, env.covered(WINDOW_COVER) - covered_before);
  for (int d = 0; d <= tb_partition::CLASS_SETTLE; d++)
    tb_log::check(seen[d-FIRST] != 0, $sformatf(
                  "map window: no read accepted %0d cycles after the class map write", d));
  tb_log::check(env.covered(WINDOW_COVER) - covered_before == in_window, $sformatf(
                "map window: cover point hit %0d times for %0d reads inside the window",
                env.covered(WINDOW_COVER) - covered_before, in_window));
  partition_end_checks();
endtask
