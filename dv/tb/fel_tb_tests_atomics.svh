// Atomics and reservations

// Edge operands for the atomic tests
localparam bit [63:0] ATOMIC_EDGES[10] = '{
    64'h0000_0000_0000_0000,
    64'h0000_0000_0000_0001,
    64'hFFFF_FFFF_FFFF_FFFF,
    64'h0000_0000_7FFF_FFFF,
    64'h0000_0000_8000_0000,
    64'h0000_0000_FFFF_FFFF,
    64'h7FFF_FFFF_FFFF_FFFF,
    64'h8000_0000_0000_0000,
    64'hFFFF_FFFF_8000_0000,
    64'h0000_0001_0000_0000
};

// Line image kept by the test, one 64-bit word per entry
typedef bit [63:0] word_image_t[WORDS_PER_LINE];

function automatic bit [63:0] image_operand(word_image_t image, int unsigned offset, bit size64);
  bit [63:0] word = image[offset/8];
  if (size64) return word;
  return (offset % 8 == 4) ? {32'h0, word[63:32]} : {32'h0, word[31:0]};
endfunction

function automatic void image_store(ref word_image_t image, input int unsigned offset,
                                    input bit size64, input bit [63:0] value);
  if (size64) image[offset/8] = value;
  else if (offset % 8 == 4) image[offset/8][63:32] = value[31:0];
  else image[offset/8][31:0] = value[31:0];
endfunction

// One atomic whose old value must match the image; the image then takes the result computed by
// the reference model's ALU
task automatic checked_atomic(int unsigned l1, ref word_image_t image, input line_key_t line,
                              input core_op_e kind, input amo_op_e amo, input int unsigned offset,
                              input bit size64, input bit [63:0] operand,
                              input bit [63:0] compare = 0);
  bit [63:0] old_value = image_operand(image, offset, size64);
  bit [63:0] mask = size64 ? '1 : 64'hFFFF_FFFF;
  tb_op op = atomic_op(kind, line, offset, size64, amo, operand, compare);
  run_op(l1, op);
  if (tb_log::errors != 0) return;
  tb_log::check(op.rsp_op == DRSP_ATOMIC && op.value == old_value && !op.poison, $sformatf(
                "%s %s size64 %0d offset %0d operand %h compare %h: answered %s value %h poison %0d, expected old value %h",
                kind.name(),
                amo.name(),
                size64,
                offset,
                operand,
                compare,
                op.rsp_op.name(),
                op.value,
                op.poison,
                old_value
                ));
  if (kind == OP_AMO)
    image_store(image, offset, size64, tb_ref_model::amo_result(amo, old_value, operand, size64));
  else if (((old_value ^ compare) & mask) == 0) image_store(image, offset, size64, operand);
endtask

// Every AMO and CAS on 32-bit words (both halves) and 64-bit words with edge operands. A SWAP
// sets up the old value, and the SWAP after the operation reads its result back.
task automatic test_amo_cas_ops();
  line_key_t line = pool_line(160, 1);
  line_key_t shared = pool_line(160, 2);
  word_image_t image;
  tb_op read;
  int unsigned cases = 0;
  start(3, 4);
  read = readline_op(line);
  run_op(probe, read);
  for (int w = 0; w < WORDS_PER_LINE; w++) image[w] = read.line_value[64*w+:64];

  for (int amo = 0; amo <= int'(AMO_MAXU) && tb_log::errors == 0; amo++) begin
    for (int variant = 0; variant < 3; variant++) begin
      bit size64 = variant == 2;
      foreach (ATOMIC_EDGES[i]) begin
        foreach (ATOMIC_EDGES[j]) begin
          int unsigned word = (i + 3 * j + amo) % WORDS_PER_LINE;
          int unsigned offset = 8 * word + (variant == 1 ? 4 : 0);
          if ((i + j + amo) % 3 != 0 && i != j) continue;
          checked_atomic(0, image, line, OP_AMO, AMO_SWAP, offset, size64, ATOMIC_EDGES[i]);
          checked_atomic(0, image, line, OP_AMO, amo_op_e'(amo), offset, size64, ATOMIC_EDGES[j]);
          cases++;
        end
      end
    end
  end

  // CAS matching, not matching, and matching only in the bits outside the operand width
  for (int variant = 0; variant < 3 && tb_log::errors == 0; variant++) begin
    bit size64 = variant == 2;
    foreach (ATOMIC_EDGES[i]) begin
      bit [63:0] old_value = ATOMIC_EDGES[i];
      bit [63:0] compares[4] = '{
          old_value,
          old_value ^ 64'h1,
          old_value ^ 64'h8000_0000_0000_0000,
          {~old_value[63:32], old_value[31:0]}
      };
      int unsigned offset = 8 * (i % WORDS_PER_LINE) + (variant == 1 ? 4 : 0);
      foreach (compares[k]) begin
        checked_atomic(1, image, line, OP_AMO, AMO_SWAP, offset, size64, old_value);
        checked_atomic(1, image, line, OP_CAS, AMO_SWAP, offset, size64, ~old_value ^ 64'(k),
                       compares[k]);
        cases++;
      end
    end
  end

  // The whole line, neighbouring halves included, must equal the image
  read = readline_op(line);
  run_op(probe, read);
  for (int w = 0; w < WORDS_PER_LINE; w++)
  tb_log::check(read.line_value[64*w+:64] == image[w], $sformatf(
                "word %0d reads %h after the atomics, expected %h", w, read.line_value[64*w+:64],
                image[w]));

  // LL/SC outcomes
  begin
    tb_op sc;
    run_op(0, atomic_op(OP_LL, line, 24, 1, AMO_SWAP, 0));
    sc = atomic_op(OP_SC, line, 24, 1, AMO_SWAP, 64'h1111);
    run_op(0, sc);
    tb_log::check(sc.value[0] == 0, "SC after LL failed");
    sc = atomic_op(OP_SC, line, 24, 1, AMO_SWAP, 64'h2222);
    run_op(0, sc);
    tb_log::check(sc.value[0] == 1, "second SC without LL succeeded");
    run_op(0, atomic_op(OP_LL, line, 24, 1, AMO_SWAP, 0));
    run_op(1, store_op(line, 1, 16'h00FF, random_data()));
    sc = atomic_op(OP_SC, line, 24, 1, AMO_SWAP, 64'h3333);
    run_op(0, sc);
    tb_log::check(sc.value[0] == 1, "SC succeeded after another L1 wrote the line");
    run_op(0, atomic_op(OP_LL, line, 24, 1, AMO_SWAP, 0));
    run_op(1, atomic_op(OP_LL, line, 24, 1, AMO_SWAP, 0));
    sc = atomic_op(OP_SC, line, 24, 1, AMO_SWAP, 64'h4444);
    run_op(1, sc);
    tb_log::check(sc.value[0] == 0, "SC of the second reserver failed");
    sc = atomic_op(OP_SC, line, 24, 1, AMO_SWAP, 64'h5555);
    run_op(0, sc);
    tb_log::check(sc.value[0] == 1, "SC succeeded after another SC wrote the line");
  end

  // An AMO to a shared line updates the sharer
  begin
    int unsigned log_start;
    run_op(2, load_op(shared, 0));
    log_start = env.creq_log.size();
    run_op(0, atomic_op(OP_AMO, shared, 0, 1, AMO_ADD, 5));
    wait_quiet();
    tb_log::check(env.creq_log.size() == log_start + 1 && env.creq_log[log_start].op == CREQ_UPDATE,
                  "AMO to a line with one sharer did not send exactly one UPDATE");
    run_op(2, load_op(shared, 0));
  end
  $display("atomic operations: %0d edge cases checked against the reference model's ALU", cases);
  end_checks();
endtask

// Use case 3: lock and counters from twelve L1s
task automatic test_lock_counter(int unsigned threshold);
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned WORKERS = 12;
  line_key_t lock_line = pool_line(170, 1);
  line_key_t amo_line = pool_line(170, 2);
  line_key_t locked_line = pool_line(170, 3);
  line_key_t cas_line = pool_line(170, 4);
  bit [63:0] old_values[$];
  tb_op final_read;
  start(WORKERS, threshold);
  run_op(probe, store_op(lock_line, 0, 16'h00FF, '0));
  run_op(probe, store_op(amo_line, 0, 16'h00FF, '0));
  run_op(probe, store_op(locked_line, 0, 16'h00FF, '0));
  run_op(probe, store_op(cas_line, 0, 16'h00FF, '0));
  for (int w = 0; w < WORKERS; w++) begin
    fork
      automatic int unsigned worker = w;
      begin
        for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
          tb_op op = atomic_op(OP_AMO, amo_line, 0, 1, AMO_ADD, 1);
          bit   done;
          run_op(worker, op);
          old_values.push_back(op.value);

          // CAS increment
          done = 0;
          while (!done && tb_log::errors == 0) begin
            tb_op read = load_op(cas_line, 0);
            tb_op cas;
            run_op(worker, read);
            cas = atomic_op(OP_CAS, cas_line, 0, 1, AMO_SWAP, read.value + 1, read.value);
            run_op(worker, cas);
            done = (cas.value == read.value);
          end

          // Lock, increment, release
          done = 0;
          while (!done && tb_log::errors == 0) begin
            tb_op ll = atomic_op(OP_LL, lock_line, 0, 1, AMO_SWAP, 0);
            run_op(worker, ll);
            if (ll.value == 0) begin
              tb_op sc = atomic_op(OP_SC, lock_line, 0, 1, AMO_SWAP, 1);
              run_op(worker, sc);
              done = (sc.value[0] == 0);
            end
            if (!done) wait_cycles(env.rng.below(40));
          end
          begin
            tb_op read = load_op(locked_line, 0);
            run_op(worker, read);
            run_op(worker, store_op(locked_line, 0, 16'h00FF, data_t'(read.value + 1)));
            run_op(worker, fence_op());
            run_op(worker, store_op(lock_line, 0, 16'h00FF, '0));
            run_op(worker, fence_op());
          end
        end
      end
    join_none
  end
  wait fork;
  wait_quiet();

  // Exact sums
  final_read = readline_op(amo_line);
  run_op(probe, final_read);
  tb_log::check(final_read.line_value[63:0] == WORKERS * ROUNDS, $sformatf(
                "AMOADD counter %0d, expected %0d", final_read.line_value[63:0], WORKERS * ROUNDS));
  final_read = readline_op(locked_line);
  run_op(probe, final_read);
  tb_log::check(final_read.line_value[63:0] == WORKERS * ROUNDS, $sformatf(
                "counter under the LL/SC lock %0d, expected %0d",
                final_read.line_value[63:0],
                WORKERS * ROUNDS
                ));
  final_read = readline_op(cas_line);
  run_op(probe, final_read);
  tb_log::check(final_read.line_value[63:0] == WORKERS * ROUNDS, $sformatf(
                "CAS counter %0d, expected %0d", final_read.line_value[63:0], WORKERS * ROUNDS));
  old_values.sort();
  foreach (old_values[i])
    tb_log::check(old_values[i] == i, $sformatf("AMOADD returned old values %p", old_values));
  $display("lock and counters: %0d workers x %0d rounds at threshold %0d, sums exact", WORKERS,
           ROUNDS, threshold);
  end_checks();
endtask

// An SC whose reservation died when its line was evicted from the slice
task automatic test_sc_evicted_reservation();
  line_key_t line = pool_line(180, 1);
  line_list_t others;
  tb_op sc;
  int unsigned reads_before;
  start(2, 4);
  run_op(0, atomic_op(OP_LL, line, 8, 1, AMO_SWAP, 0));
  reads_before = env.dram.line_reads[line];
  for (int t = 2; t <= 40; t++) others.push_back(pool_line(180, t));
  warm_lines(others);
  sc = atomic_op(OP_SC, line, 8, 1, AMO_SWAP, 64'h5C5C);
  run_op(0, sc);
  tb_log::check(sc.value[0] == 1, "SC succeeded although its line was evicted after the LL");

  // The SC may fail without a fetch, so a read shows whether the line had left
  run_op(1, load_op(line, 1));
  tb_log::check(env.dram.line_reads[line] == reads_before + 1,
                "line was not evicted by 39 other lines of its set; the test did not run");
  if (sc.value[0] == 1 && env.dram.line_reads[line] == reads_before + 1)
    env.cover_hit("SC whose reservation died in an L2 eviction");
  end_checks();
endtask

// A failed SC clears only its own reservation
task automatic test_sc_fail_own_only();
  line_key_t line = pool_line(230, 1);
  tb_op sc;
  tb_op cas;
  start(3, 4);
  run_op(0, atomic_op(OP_LL, line, 0, 1, AMO_SWAP, 0));
  sc = atomic_op(OP_SC, line, 0, 1, AMO_SWAP, 64'h0B0B);
  run_op(1, sc);
  tb_log::check(sc.value[0] == 1, "SC without a reservation succeeded");
  sc = atomic_op(OP_SC, line, 0, 1, AMO_SWAP, 64'h0A0A);
  run_op(0, sc);
  tb_log::check(sc.value[0] == 0, "another L1's failed SC killed the reservation");

  // A CAS that does not match leaves the reservation alone
  run_op(1, atomic_op(OP_LL, line, 8, 0, AMO_SWAP, 0));
  cas = atomic_op(OP_CAS, line, 8, 0, AMO_SWAP, 64'h1234, 64'hFFFF_FFFF);
  run_op(2, cas);
  env.ref_model.process_checks(1);
  if (cas.value[31:0] != 32'hFFFF_FFFF) begin
    sc = atomic_op(OP_SC, line, 8, 0, AMO_SWAP, 64'h5678);
    run_op(1, sc);
    tb_log::check(sc.value[0] == 0, "a CAS that did not match killed the reservation");
  end

  // Alternating pairs: the first SC wins, the second fails
  for (int round = 0; round < 6; round++) begin
    tb_op first;
    tb_op second;
    int unsigned a = round % 2;
    int unsigned b = 1 - a;
    run_op(a, atomic_op(OP_LL, line, 16, 1, AMO_SWAP, 0));
    run_op(b, atomic_op(OP_LL, line, 16, 1, AMO_SWAP, 0));
    first = atomic_op(OP_SC, line, 16, 1, AMO_SWAP, 64'(round));
    run_op(a, first);
    second = atomic_op(OP_SC, line, 16, 1, AMO_SWAP, 64'(100 + round));
    run_op(b, second);
    tb_log::check(first.value[0] == 0 && second.value[0] == 1, $sformatf(
                  "round %0d: SC results %0d then %0d, expected 0 then 1",
                  round,
                  first.value[0],
                  second.value[0]
                  ));
  end
  end_checks();
endtask

// Each reserving L1 on a line of its own set, so no eviction ends a reservation
function automatic line_key_t holder_line(int unsigned holder);
  return pool_line((7 * holder + 3) % SETS, 40);
endfunction

// LL/SC increments of one word until each worker has succeeded a number of times
task automatic sc_increments(int unsigned first, int unsigned count, line_key_t line,
                             int unsigned rounds);
  for (int w = 0; w < count; w++) begin
    fork
      automatic int unsigned worker = first + w;
      begin
        for (int round = 0; round < rounds && tb_log::errors == 0; round++) begin
          bit done = 0;
          while (!done && tb_log::errors == 0) begin
            tb_op ll = atomic_op(OP_LL, line, 0, 1, AMO_SWAP, 0);
            tb_op sc;
            run_op(worker, ll, 4 * RSV_TIMEOUT);
            sc = atomic_op(OP_SC, line, 0, 1, AMO_SWAP, ll.value + 1);
            run_op(worker, sc, 4 * RSV_TIMEOUT);
            done = sc.value[0] == 0;
            if (!done) wait_cycles(env.rng.below(64));
          end
        end
      end
    join_none
  end
  wait fork;
endtask

// More L1s than reservation entries, before and after the entries expire
task automatic test_reservation_table_full();
  localparam int unsigned HOLDERS = RSV_N + 8;
  localparam int unsigned MARGIN = 300;
  localparam int unsigned LATE_ROUNDS = 3;
  line_key_t counter = pool_line(250, 41);
  tb_op first_ll;
  tb_op sc;
  tb_op read;
  longint started;
  start(HOLDERS, 4);
  cfg.watchdog_cycles = 2 * RSV_TIMEOUT;

  // Fill the table; a further LL gets no entry and its SC fails
  first_ll = atomic_op(OP_LL, holder_line(0), 0, 1, AMO_SWAP, 0);
  run_op(0, first_ll);
  for (int i = 1; i < RSV_N; i++) run_op(i, atomic_op(OP_LL, holder_line(i), 0, 1, AMO_SWAP, 0));
  run_op(RSV_N, atomic_op(OP_LL, holder_line(RSV_N), 0, 1, AMO_SWAP, 0));
  sc = atomic_op(OP_SC, holder_line(RSV_N), 0, 1, AMO_SWAP, 64'h77);
  run_op(RSV_N, sc);
  tb_log::check(sc.value[0] == 1, "SC succeeded although the full table had no expired entry");

  // Shortly before the oldest entry expires it is still not replaced
  wait_until(first_ll.accept_cycle + RSV_TIMEOUT - MARGIN);
  run_op(RSV_N, atomic_op(OP_LL, holder_line(RSV_N), 0, 1, AMO_SWAP, 0));
  sc = atomic_op(OP_SC, holder_line(RSV_N), 0, 1, AMO_SWAP, 64'h78);
  run_op(RSV_N, sc);
  tb_log::check(sc.value[0] == 1, $sformatf(
                "LL %0d cycles before the oldest entry expired replaced it", MARGIN));

  // Shortly after, the oldest one is replaced and every other survives
  wait_until(first_ll.done_cycle + RSV_TIMEOUT + MARGIN);
  run_op(RSV_N, atomic_op(OP_LL, holder_line(RSV_N), 0, 1, AMO_SWAP, 0));
  sc = atomic_op(OP_SC, holder_line(RSV_N), 0, 1, AMO_SWAP, 64'h79);
  run_op(RSV_N, sc);
  tb_log::check(sc.value[0] == 0, "LL after the timeout did not replace an expired entry");
  sc = atomic_op(OP_SC, holder_line(0), 0, 1, AMO_SWAP, 64'h7A);
  run_op(0, sc);
  tb_log::check(sc.value[0] == 1, "SC of the oldest, replaced reservation succeeded");
  for (int i = 1; i < RSV_N; i++) begin
    sc = atomic_op(OP_SC, holder_line(i), 0, 1, AMO_SWAP, 64'(i));
    run_op(i, sc);
    tb_log::check(sc.value[0] == 0, $sformatf(
                  "SC of L1 %0d lost a reservation that was not replaced", env.l1s[i].id));
  end

  // Forward progress: with the table full of live entries, eight more L1s still complete
  // their LL/SC increments once those entries expire
  run_op(probe, store_op(counter, 0, 16'h00FF, '0));
  for (int i = 0; i < RSV_N; i++) run_op(i, atomic_op(OP_LL, holder_line(i), 0, 1, AMO_SWAP, 0));
  started = env.now;
  sc_increments(RSV_N, HOLDERS - RSV_N, counter, LATE_ROUNDS);
  read = readline_op(counter);
  run_op(probe, read);
  tb_log::check(read.line_value[63:0] == (HOLDERS - RSV_N) * LATE_ROUNDS, $sformatf(
                "LL/SC counter %0d with the table full, expected %0d", read.line_value[63:0],
                (HOLDERS - RSV_N) * LATE_ROUNDS));
  $display("MEASURED reservation table full: %0d increments by L1s without an entry took %0d cycles",
           (HOLDERS - RSV_N) * LATE_ROUNDS, env.now - started);
  tb_log::check(env.now - started < 3 * RSV_TIMEOUT, $sformatf(
                "increments with a full table took %0d cycles", env.now - started));
  end_checks();
endtask

// Sustained AMOADD rate over the middle of the run, so start and drain are left out
function automatic real steady_rate(tb_op ops[$]);
  longint done[$];
  int unsigned first;
  int unsigned last;
  foreach (ops[i]) done.push_back(ops[i].done_cycle);
  done.sort();
  first = done.size() / 5;
  last  = done.size() - 1 - done.size() / 5;
  if (last <= first || done[last] == done[first]) return 0.0;
  return real'(last - first) / real'(done[last] - done[first]);
endfunction

// AMOADD throughput to one word from several L1s, and to one line per L1
task automatic test_amo_rate();
  localparam int unsigned SOURCES = 8;
  localparam int unsigned OPS = 48;
  line_key_t hot = pool_line(150, 1);
  line_key_t own[SOURCES];
  tb_op ops[$];
  tb_op read;
  bit [63:0] expected = 0;
  cfg.hop_min = 1;
  cfg.hop_max = 2;
  cfg.source_gap_percent = 0;
  cfg.sink_stall_percent = 0;
  cfg.core_issue_percent = 100;
  start(SOURCES, 4);
  run_op(probe, store_op(hot, 0, 16'h00FF, '0));
  foreach (own[i]) begin
    own[i] = pool_line(151 + i, 1);
    run_op(probe, store_op(own[i], 0, 16'h00FF, '0));
  end
  wait_quiet();

  // One word from every source
  for (int n = 0; n < OPS; n++) begin
    for (int i = 0; i < SOURCES; i++) begin
      tb_op op = atomic_op(OP_AMO, hot, 0, 1, AMO_ADD, 64'(i + 1));
      env.l1s[i].workload.push_back(op);
      ops.push_back(op);
      expected += i + 1;
    end
  end
  run_programs();
  $display("MEASURED AMOADD to one word from %0d L1s: %.3f operations per cycle", SOURCES,
           steady_rate(ops));
  read = readline_op(hot);
  run_op(probe, read);
  tb_log::check(read.line_value[63:0] == expected, $sformatf(
                "shared AMOADD counter %0d, expected %0d", read.line_value[63:0], expected));

  // One line per source
  ops.delete();
  for (int n = 0; n < OPS; n++) begin
    for (int i = 0; i < SOURCES; i++) begin
      tb_op op = atomic_op(OP_AMO, own[i], 0, 1, AMO_ADD, 64'(n + 1));
      env.l1s[i].workload.push_back(op);
      ops.push_back(op);
    end
  end
  run_programs();
  $display("MEASURED AMOADD to %0d different lines: %.3f operations per cycle", SOURCES,
           steady_rate(ops));
  foreach (own[i]) begin
    read = readline_op(own[i]);
    run_op(probe, read);
    tb_log::check(read.line_value[63:0] == OPS * (OPS + 1) / 2, $sformatf(
                  "AMOADD counter of line %0d is %0d, expected %0d", i, read.line_value[63:0],
                  OPS * (OPS + 1) / 2));
  end
  end_checks();
endtask

typedef enum int {
  UPDATE_SC_HELD,
  UPDATE_SC_NONE,
  UPDATE_CAS_MATCH,
  UPDATE_CAS_MISS,
  UPDATE_AMO,
  UPDATE_AMO_POISON,
  UPDATE_CAS_POISON,
  UPDATE_SC_POISON,
  UPDATE_LL
} update_case_e;

// Coherence messages of atomics on a shared line. An SC that held its reservation, every CAS and
// every AMO open a transaction, and one that wrote nothing sends UPDATE flits with be = 0.
task automatic test_atomic_update_messages(int unsigned threshold);
  int unsigned number = 0;
  cfg.sink_stall_percent = 0;
  start(5, threshold);
  for (int kind = 0; kind <= int'(UPDATE_LL); kind++) begin
    for (int sharers = 1; sharers <= 3; sharers += 2) begin
      update_case_e which = update_case_e'(kind);
      line_key_t line = pool_line(96 + number, 7);
      bit poisoned = which inside {UPDATE_AMO_POISON, UPDATE_CAS_POISON, UPDATE_SC_POISON};
      bit size64 = number % 2 == 0;
      int unsigned offset = poisoned ? (size64 ? 8 : 12) : (size64 ? 16 : 20);
      int unsigned writer = (number % 2 == 0) ? sharers : 0;
      bit broadcast = sharers > threshold;
      bit opens = !(which inside {UPDATE_SC_NONE, UPDATE_LL});
      bit writes = which inside {UPDATE_SC_HELD, UPDATE_CAS_MATCH, UPDATE_AMO};
      bit [63:0] mask = size64 ? '1 : 64'hFFFF_FFFF;
      bit [63:0] old_value;
      bit [63:0] new_value;
      int unsigned log_start;
      int unsigned acks_before;
      int unsigned cleanups_before;
      int unsigned updates[$];
      int unsigned expected_ids[$];
      int unsigned bcasts = 0;
      int unsigned others = 0;
      int unsigned wrong_be = 0;
      be_t lanes = '0;
      tb_op ll;
      tb_op op;
      tb_op loads[$];
      number++;
      if (poisoned) env.dram.poison[line] = 8'b0000_0010;
      for (int b = 0; b < (size64 ? 8 : 4); b++) lanes[(offset%16)+b] = 1;

      // Copies, then the old value from an LL, which registers no sharer
      for (int k = 0; k < sharers; k++) begin
        run_op(k, load_op(line, 0));
        expected_ids.push_back(env.l1s[k].id);
      end
      ll = atomic_op(OP_LL, line, offset, size64, AMO_SWAP, 0);
      run_op(writer, ll);
      old_value = ll.value;
      if (which == UPDATE_SC_NONE) run_op(writer, atomic_op(OP_SC, line, 4 * 15, 0, AMO_SWAP, 0));
      wait_quiet();
      if (tb_log::errors != 0) break;

      // The operation
      log_start = env.creq_log.size();
      acks_before = env.acks_in;
      cleanups_before = env.cleanups_in;
      case (which)
        UPDATE_SC_HELD, UPDATE_SC_NONE, UPDATE_SC_POISON: begin
          new_value = old_value + 3;
          op = atomic_op(OP_SC, line, offset, size64, AMO_SWAP, new_value);
        end
        UPDATE_CAS_MATCH, UPDATE_CAS_POISON: begin
          new_value = ~old_value;
          op = atomic_op(OP_CAS, line, offset, size64, AMO_SWAP, new_value, old_value);
        end
        UPDATE_CAS_MISS: begin
          new_value = 64'h1234_5678_9ABC_DEF0;
          op = atomic_op(OP_CAS, line, offset, size64, AMO_SWAP, new_value, old_value ^ 64'h10);
        end
        UPDATE_LL: op = atomic_op(OP_LL, line, offset, size64, AMO_SWAP, 0);
        default: begin
          op = atomic_op(OP_AMO, line, offset, size64, AMO_ADD, 64'h0101_0101_0101_0101);
          new_value = tb_ref_model::amo_result(AMO_ADD, old_value, 64'h0101_0101_0101_0101, size64);
        end
      endcase
      run_op(writer, op);
      if (tb_log::errors != 0) break;

      // Every copy that is left must show the new word to a load issued after the answer
      for (int k = 0; k < sharers; k++) begin
        tb_op load = load_op(line, offset / 8);
        env.l1s[k].workload.push_back(load);
        loads.push_back(load);
      end
      wait_quiet();
      foreach (loads[k]) begin
        bit [63:0] seen = (size64 || offset % 8 == 0) ? loads[k].value : loads[k].value >> 32;
        bit [63:0] expected = writes ? new_value : old_value;
        if (poisoned) tb_log::check(loads[k].poison, $sformatf(
                                    "case %s: load after the answer lost the poison", which.name()));
        else
          tb_log::check(((seen ^ expected) & mask) == 0, $sformatf(
                        "case %s, %0d sharers: L1 %0d reads %h after the answer, expected %h",
                        which.name(),
                        sharers,
                        env.l1s[k].id,
                        seen & mask,
                        expected & mask
                        ));
      end

      // Answer
      case (which)
        UPDATE_SC_HELD:
        tb_log::check(op.value[0] == 0 && !op.poison, $sformatf("case %s: SC failed", which.name()));
        UPDATE_SC_NONE:
        tb_log::check(op.value[0] == 1 && !op.poison, $sformatf(
                      "case %s: SC without a reservation answered %0d poison %0d", which.name(),
                      op.value[0], op.poison));
        UPDATE_SC_POISON:
        tb_log::check(op.value[0] == 1 && op.poison, $sformatf(
                      "case %s: answered %0d poison %0d, expected 1 and 1", which.name(),
                      op.value[0], op.poison));
        UPDATE_AMO_POISON, UPDATE_CAS_POISON:
        tb_log::check(op.poison, $sformatf("case %s: answered without poison", which.name()));
        UPDATE_LL: ;
        default:
        tb_log::check(((op.value ^ old_value) & mask) == 0, $sformatf(
                      "case %s: old value %h, expected %h", which.name(), op.value, old_value));
      endcase

      // Messages
      for (int r = log_start; r < env.creq_log.size(); r++) begin
        tb_creq_record record = env.creq_log[r];
        if (record.line != line) continue;
        if (record.op == CREQ_UPDATE) begin
          updates.push_back(record.dst);
          if (record.be != (writes ? lanes : be_t'(0))) wrong_be++;
        end else if (record.op == CREQ_BCAST_INVAL) bcasts++;
        else others++;
      end
      updates.sort();
      expected_ids.sort();
      if (!opens)
        tb_log::check(updates.size() == 0 && bcasts == 0 && others == 0 &&
                          env.acks_in == acks_before && env.cleanups_in == cleanups_before,
                      $sformatf(
                      "case %s, %0d sharers: %0d UPDATE, %0d BCAST_INVAL, %0d other messages, %0d acks, %0d cleanups, expected none",
                      which.name(),
                      sharers,
                      updates.size(),
                      bcasts,
                      others,
                      env.acks_in - acks_before,
                      env.cleanups_in - cleanups_before
                      ));
      else if (!broadcast)
        tb_log::check(same_ids(updates, expected_ids) && bcasts == 0 && others == 0 &&
                          wrong_be == 0 && env.acks_in - acks_before == sharers &&
                          env.cleanups_in == cleanups_before,
                      $sformatf(
                      "case %s, %0d sharers, mode 0: UPDATE to %p (%0d with the wrong be), %0d BCAST_INVAL, %0d other, %0d acks, %0d cleanups; expected UPDATE to %p with be %h",
                      which.name(),
                      sharers,
                      updates,
                      wrong_be,
                      bcasts,
                      others,
                      env.acks_in - acks_before,
                      env.cleanups_in - cleanups_before,
                      expected_ids,
                      writes ? lanes : be_t'(0)
                      ));
      else
        tb_log::check(updates.size() == 0 && bcasts == 1 && others == 0 &&
                          env.cleanups_in - cleanups_before == sharers,
                      $sformatf(
                      "case %s, %0d sharers, mode 1: %0d UPDATE, %0d BCAST_INVAL, %0d other, %0d cleanups; expected 1 BCAST_INVAL and %0d cleanups",
                      which.name(),
                      sharers,
                      updates.size(),
                      bcasts,
                      others,
                      env.cleanups_in - cleanups_before,
                      sharers
                      ));
      if (opens && !writes) env.cover_hit("atomic that wrote nothing on a line with copies");
    end
  end
  end_checks();
endtask

// Atomics that write nothing on poisoned words, with a copy registered; the stored words must stay
// poisoned in the slice and in memory after a dirty write-back
task automatic test_amo_poisoned_word_stays_poisoned();
  localparam line_poison_t POISONED = 8'b0000_0110;
  line_key_t line = pool_line(185, 1);
  line_list_t pressure;
  tb_op ops[$];
  tb_op read;
  start(3, 4);
  env.dram.poison[line] = POISONED;
  run_op(2, load_op(line, 0));

  ops.push_back(atomic_op(OP_AMO, line, 8, 1, AMO_ADD, 1));
  ops.push_back(atomic_op(OP_AMO, line, 8, 0, AMO_OR, 64'h10));
  ops.push_back(atomic_op(OP_AMO, line, 12, 0, AMO_SWAP, 64'h20));
  ops.push_back(atomic_op(OP_CAS, line, 16, 1, AMO_SWAP, 64'h30, 64'h1234));
  ops.push_back(atomic_op(OP_CAS, line, 20, 0, AMO_SWAP, 64'h40, 0));
  ops.push_back(atomic_op(OP_LL, line, 8, 1, AMO_SWAP, 0));
  ops.push_back(atomic_op(OP_SC, line, 8, 1, AMO_SWAP, 64'h50));
  // The LL and its SC run on one L1, so the SC holds its reservation
  foreach (ops[i]) begin
    run_op((ops[i].kind inside {OP_LL, OP_SC}) ? 1 : i % 2, ops[i]);
    tb_log::check(ops[i].poison, $sformatf("%s on a poisoned word answered without poison",
                                           ops[i].describe()));
    read = readline_op(line);
    run_op(probe, read);
    tb_log::check(read.line_poison == POISONED, $sformatf(
                  "after %s the line reads with poison %b, expected %b", ops[i].describe(),
                  read.line_poison, POISONED));
  end

  // A write elsewhere in the line makes it dirty, so the eviction writes it back
  run_op(1, store_op(line, 3, '1, random_data()));
  for (int t = 2; t <= 40; t++) pressure.push_back(pool_line(185, t));
  warm_lines(pressure);
  tb_log::check(env.dram.poison[line] == POISONED, $sformatf(
                "write-back stored poison %b, expected %b", env.dram.poison[line], POISONED));
  read = readline_op(line);
  run_op(probe, read);
  tb_log::check(read.line_poison == POISONED, $sformatf(
                "line read back from memory has poison %b, expected %b", read.line_poison,
                POISONED));
  end_checks();
endtask

// Atomics followed closely by an eviction of their line, by flushes of the whole slice and by
// misses to the same set. The walk and the victim choice cannot be timed from the ports, so seven
// L1s keep atomics on the line until the flush is done. The flush must then have written
// the dirty line back while the atomics ran. A miss served from the write-back buffer reads no
// memory, and under steady atomics the line is nearly always fetched back from there, so both
// phases count write-backs rather than fetches.
// Shared with the forked AMO loops as members, because Verilator gives each forked process its
// own copy of a task's locals
localparam int unsigned EVICT_AMO_L1S = 7;
bit evict_amo_stop;
int unsigned evict_amo_running;
int unsigned evict_amo_done[EVICT_AMO_L1S];

task automatic test_evict_behind_amo();
  localparam int unsigned AMOS = 40;
  localparam int unsigned FLUSHES = 1;
  localparam int unsigned SC_ROUNDS = 6;
  localparam int unsigned AMO_L1S = EVICT_AMO_L1S;
  line_key_t line = pool_line(210, 1);
  line_list_t pressure;
  tb_op read;
  int unsigned waited;
  int unsigned fetches;
  int unsigned writes;
  bit [63:0] expected_word0;
  bit [31:0] expected_upper1;
  start(8, 2);
  evict_amo_stop = 0;
  evict_amo_running = AMO_L1S;
  foreach (evict_amo_done[l1]) evict_amo_done[l1] = 0;
  run_op(probe, store_op(line, 0, '1, '0));
  writes = env.dram.line_writes.exists(line) ? env.dram.line_writes[line] : 0;

  // Flushes under AMO traffic
  for (int l1 = 0; l1 < AMO_L1S; l1++) begin
    fork
      automatic int unsigned index = l1;
      while (!evict_amo_stop && tb_log::errors == 0) begin
        if (index < 6) run_op(index, atomic_op(OP_AMO, line, 0, 1, AMO_ADD, 1));
        else run_op(index, atomic_op(OP_AMO, line, 12, 0, AMO_ADD, 1));
        evict_amo_done[index]++;
      end
      evict_amo_running--;
    join_none
  end
  for (int f = 0; f < FLUSHES && tb_log::errors == 0; f++) begin
    apb_write(REG_FLUSH_CTRL, 1);
    wait_flush_done(waited, 1);
  end
  writes = env.dram.line_writes.exists(line) ? env.dram.line_writes[line] - writes : 0;
  evict_amo_stop = 1;
  while (evict_amo_running != 0) @(posedge clk);
  run_programs();
  expected_word0 = 0;
  for (int l1 = 0; l1 < 6; l1++) expected_word0 += evict_amo_done[l1];
  expected_upper1 = evict_amo_done[6];
  $display("MEASURED evict behind AMO: line written back %0d times during %0d flushes", writes,
           FLUSHES);
  tb_log::check(writes >= FLUSHES, $sformatf(
                "line written back %0d times while atomics ran through %0d flushes", writes,
                FLUSHES));
  if (writes >= FLUSHES) env.cover_hit("atomic's line evicted under atomics");
  fetches = env.dram.line_reads.exists(line) ? env.dram.line_reads[line] : 0;
  writes = env.dram.line_writes.exists(line) ? env.dram.line_writes[line] : 0;

  // Misses to the same set under AMO and LL/SC traffic
  for (int t = 2; t <= 32; t++) pressure.push_back(pool_line(210, t));
  for (int i = 2; i < 6; i++)
  for (int n = 0; n < AMOS; n++)
  env.l1s[i].workload.push_back(atomic_op(OP_AMO, line, 0, 1, AMO_ADD, 1));
  for (int i = 6; i < 8; i++) random_program(i, 200, pressure, 30, 0);
  sc_increments(0, 2, line, SC_ROUNDS);
  run_programs();
  expected_word0 += 4 * AMOS + 2 * SC_ROUNDS;
  fetches = env.dram.line_reads[line] - fetches;
  writes = env.dram.line_writes[line] - writes;
  $display("MEASURED evict behind AMO: line written back %0d times and fetched %0d times under same-set misses",
           writes, fetches);
  tb_log::check(writes != 0, "no miss evicted the atomics' line");
  if (writes != 0) env.cover_hit("atomic's line evicted under atomics");

  // The model judges the read as well, because it alone knows which atomic answered last. A read
  // left waiting by an earlier failure holds no value, so it is not compared.
  read = readline_op(line);
  run_op(probe, read);
  if (read.done) begin
    env.ref_model.process_checks(1);
    tb_log::check(
        read.line_value[63:0] == expected_word0 && read.line_value[127:96] == expected_upper1,
        $sformatf(
        "counters %0d and %0d, expected %0d and %0d",
        read.line_value[63:0],
        read.line_value[127:96],
        expected_word0,
        expected_upper1
        ));
  end
  end_checks();
endtask

// Stops the forked holders below. It is not a local of the task, because Verilator gives every
// forked process its own copy of the task's locals.
bit holders_stop;

// Thirty-two L1s keep re-arming reservations on lines of their own while one more L1 runs LL/SC
// increments. An LL to the line its entry already holds keeps the entry's age, so each increment
// of the newcomer must finish within the timeout and a margin.
task automatic test_resv_table_full_progress();
  localparam int unsigned ROUNDS = 2;
  localparam int unsigned MARGIN = 2000;
  line_key_t counter = pool_line(250, 42);
  longint worst = 0;
  tb_op read;
  holders_stop = 0;
  start(RSV_N + 1, 4);
  cfg.watchdog_cycles = 2 * RSV_TIMEOUT;
  run_op(probe, store_op(counter, 0, 16'h00FF, '0));
  for (int i = 0; i < RSV_N; i++) run_op(i, atomic_op(OP_LL, holder_line(i), 0, 1, AMO_SWAP, 0));

  for (int h = 0; h < RSV_N; h++) begin
    fork
      automatic int unsigned holder = h;
      while (!holders_stop && tb_log::errors == 0) begin
        run_op(holder, atomic_op(OP_LL, holder_line(holder), 0, 1, AMO_SWAP, 0));
        wait_cycles(env.rng.below(100));
      end
    join_none
  end
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    longint started = env.now;
    bit done = 0;
    while (!done && tb_log::errors == 0) begin
      tb_op ll = atomic_op(OP_LL, counter, 0, 1, AMO_SWAP, 0);
      tb_op sc;
      run_op(RSV_N, ll, 4 * RSV_TIMEOUT);
      sc = atomic_op(OP_SC, counter, 0, 1, AMO_SWAP, ll.value + 1);
      run_op(RSV_N, sc, 4 * RSV_TIMEOUT);
      done = sc.value[0] == 0;
      if (env.now - started > RSV_TIMEOUT + MARGIN) begin
        tb_log::error($sformatf(
                      "increment %0d of the newcomer still failing %0d cycles after its first LL",
                      round, env.now - started));
      end
    end
    if (env.now - started > worst) worst = env.now - started;
  end
  holders_stop = 1;
  wait fork;
  $display("MEASURED reservation table re-armed by %0d holders: newcomer increment took at most %0d cycles",
           RSV_N, worst);
  read = readline_op(counter);
  run_op(probe, read);
  tb_log::check(read.line_value[63:0] == ROUNDS, $sformatf(
                "newcomer's counter %0d, expected %0d", read.line_value[63:0], ROUNDS));
  end_checks();
endtask
