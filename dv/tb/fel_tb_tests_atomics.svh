// Atomics and reservations

// Atomic operations one at a time, values checked against the model
task automatic test_amo_cas_ops();
  line_key_t line = pool_line(160, 1);
  line_key_t shared = pool_line(160, 2);
  tb_op op;
  bit [63:0] operands[4] = '{
      64'h8000_0000_0000_0001,
      64'h7FFF_FFFF_8000_0000,
      64'h0000_0000_FFFF_FFFF,
      64'h0123_4567_89AB_CDEF
  };
  start(3, 4);
  for (int amo = 0; amo <= 8; amo++) begin
    for (int size64 = 0; size64 < 2; size64++) begin
      foreach (operands[k]) begin
        op = atomic_op(OP_AMO, line, size64 ? 8 * k : 4 * k + 36, size64, amo_op_e'(amo),
                       operands[k]);
        run_op(0, op);
        tb_log::check(op.rsp_op == DRSP_ATOMIC, $sformatf(
                      "%s answered %s", op.describe(), op.rsp_op.name()));
      end
    end
  end
  run_op(1, load_op(line, 0));
  run_op(1, load_op(line, 5));

  // CAS match and mismatch
  for (int size64 = 0; size64 < 2; size64++) begin
    tb_op ll = atomic_op(OP_LL, line, 16, size64, AMO_SWAP, 0);
    run_op(0, ll);
    op = atomic_op(OP_CAS, line, 16, size64, AMO_SWAP, 64'hCAFE_F00D_1234_5678, ll.value);
    run_op(0, op);
    tb_log::check(op.value == ll.value, $sformatf(
                  "CAS returned %h, word held %h", op.value, ll.value));
    op = atomic_op(OP_CAS, line, 16, size64, AMO_SWAP, 64'hDEAD, ~ll.value);
    run_op(0, op);
    run_op(1, load_op(line, 2));
  end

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
  end_checks();
endtask

// Use case 3: lock and counters from twelve L1s
task automatic test_lock_counter();
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned WORKERS = 12;
  line_key_t lock_line = pool_line(170, 1);
  line_key_t amo_line = pool_line(170, 2);
  line_key_t locked_line = pool_line(170, 3);
  line_key_t cas_line = pool_line(170, 4);
  bit [63:0] old_values[$];
  tb_op final_read;
  start(WORKERS, 4);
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
  $display("lock and counters: %0d workers x %0d rounds, sums exact", WORKERS, ROUNDS);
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

// More L1s than reservation entries, before and after the entries expire
task automatic test_reservation_table_full();
  localparam int unsigned HOLDERS = RSV_N + 1;
  tb_op sc;
  start(HOLDERS + 1, 4);
  for (int i = 0; i < RSV_N; i++) run_op(i, atomic_op(OP_LL, holder_line(i), 0, 1, AMO_SWAP, 0));
  run_op(RSV_N, atomic_op(OP_LL, holder_line(RSV_N), 0, 1, AMO_SWAP, 0));
  sc = atomic_op(OP_SC, holder_line(RSV_N), 0, 1, AMO_SWAP, 64'h77);
  run_op(RSV_N, sc);
  tb_log::check(sc.value[0] == 1, "SC succeeded although the full table had no expired entry");

  // Every entry is now older than the timeout
  wait_cycles(RSV_TIMEOUT + 64);
  run_op(RSV_N, atomic_op(OP_LL, holder_line(RSV_N), 0, 1, AMO_SWAP, 0));
  sc = atomic_op(OP_SC, holder_line(RSV_N), 0, 1, AMO_SWAP, 64'h78);
  run_op(RSV_N, sc);
  tb_log::check(sc.value[0] == 0, "LL after the timeout did not replace an expired entry");
  sc = atomic_op(OP_SC, holder_line(0), 0, 1, AMO_SWAP, 64'h79);
  run_op(0, sc);
  tb_log::check(sc.value[0] == 1, "SC of the oldest, replaced reservation succeeded");
  for (int i = 1; i < RSV_N; i++) begin
    sc = atomic_op(OP_SC, holder_line(i), 0, 1, AMO_SWAP, 64'(i));
    run_op(i, sc);
    tb_log::check(sc.value[0] == 0, $sformatf(
                  "SC of L1 %0d lost a reservation that was not replaced", env.l1s[i].id));
  end
  end_checks();
endtask
