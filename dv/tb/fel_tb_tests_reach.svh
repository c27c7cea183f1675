// Rare decisions of the pipeline and the coherence table, reached at the ports

// Misses in flight on the AXI read channel
function automatic int unsigned reads_in_flight();
  return env.dram.reads_accepted - env.dram.reads_done;
endfunction

task automatic wait_reads_in_flight(int unsigned count, int unsigned limit = 5000);
  int unsigned waited = 0;
  while (reads_in_flight() < count && waited < limit && tb_log::errors == 0) begin
    @(posedge clk);
    waited++;
  end
  tb_log::check(
      reads_in_flight() >= count, $sformatf(
      "only %0d reads in flight after %0d cycles, %0d wanted", reads_in_flight(), waited, count));
endtask

// An LL that misses while no miss can start parks for the missing resource. We take the miss
// tracker first, then every way of one set, and check the LL's old value and a following SC
// against the reference model.
task automatic test_ll_miss_no_resource();
  line_list_t spread = pool_of_sets(120, 8, 3);
  line_list_t one_set;
  line_key_t ll_lines[2];
  int unsigned wanted[2];
  cfg.dram_latency_min   = 300;
  cfg.dram_latency_max   = 300;
  cfg.core_issue_percent = 100;
  cfg.core_outstanding   = 8;
  cfg.source_gap_percent = 0;
  start(8, 4);
  for (int t = 1; t <= WAYS; t++) one_set.push_back(pool_line(140, t));
  ll_lines[0] = pool_line(130, 1);
  ll_lines[1] = pool_line(140, WAYS + 1);
  wanted[0]   = MSHR_N;
  wanted[1]   = WAYS;

  for (int part = 0; part < 2; part++) begin
    line_list_t lines = (part == 0) ? spread : one_set;
    tb_op ll;
    tb_op sc;
    int unsigned busy;
    foreach (lines[i]) env.l1s[i%6].workload.push_back(load_op(lines[i], i % WORDS_PER_LINE));
    wait_reads_in_flight(wanted[part]);

    // The LL is issued while every read above is still out
    ll = atomic_op(OP_LL, ll_lines[part], 8, 1, AMO_ADD, 0);
    env.l1s[6].workload.push_back(ll);
    while (ll.issue_cycle == 0 && tb_log::errors == 0) @(posedge clk);
    wait_cycles(20);
    busy = reads_in_flight();
    tb_log::check(busy >= wanted[part] && !ll.done, $sformatf(
                  "part %0d: LL done %0d with %0d reads in flight 20 cycles after issue, %0d wanted",
                  part,
                  ll.done,
                  busy,
                  wanted[part]
                  ));
    wait_op(ll, 5000);
    $display(
        "MEASURED LL miss part %0d: %0d reads in flight 20 cycles after issue, done after %0d cycles",
        part, busy, ll.done_cycle - ll.issue_cycle);

    sc = atomic_op(OP_SC, ll_lines[part], 8, 1, AMO_ADD, env.rng.next64());
    run_op(6, sc);
    run_programs();
  end
  end_checks();
endtask

// Protocol errors can reach the coherence table at two a cycle for as long as the L1s send them.
// We hold one closed BCAST_INVAL in the table behind a full completion queue, with the response
// port not ready, and then send a stray ack and a surplus cleanup of that line in every cycle.
// Each of them must be counted in PROTO_ERR_COUNT.
task automatic test_proto_error_backlog();
  line_list_t lines = pool_of_sets(10, CTAB_N + 2, 1);
  line_key_t held;
  int unsigned broadcasts;
  int unsigned stream = plus_value("STREAM", 400);
  bit [31:0] counted;
  cfg.source_gap_percent = 0;
  cfg.sink_stall_percent = 0;
  start(12, 1);
  for (int i = 0; i < 2; i++) env.l1s[i].capacity = 64;
  foreach (lines[i]) begin
    env.l1s[0].workload.push_back(load_op(lines[i], 0));
    env.l1s[1].workload.push_back(load_op(lines[i], 1));
  end
  run_programs();

  // Completions of CTAB_N + 1 writes fill the completion queue and the output register
  cfg.drsp_hold = 1;
  held = lines.pop_back();
  broadcasts = env.creq_messages[CREQ_BCAST_INVAL];
  foreach (lines[i]) env.l1s[2+i%10].workload.push_back(store_op(lines[i], 0, '1, random_data()));
  wait_cycles(1500);
  tb_log::check(env.creq_messages[CREQ_BCAST_INVAL] == broadcasts + lines.size(), $sformatf(
                "%0d BCAST_INVAL sent with the response port closed, %0d wanted",
                env.creq_messages[CREQ_BCAST_INVAL] - broadcasts,
                lines.size()
                ));

  // The next write's transaction closes and stays in the table
  env.l1s[2].workload.push_back(store_op(held, 0, '1, random_data()));
  wait_cycles(500);
  tb_log::check(env.line_tx.exists(held) && env.line_tx[held].answers == 2,
                "the last BCAST_INVAL did not get its two cleanups");

  // Two protocol errors a cycle
  for (int k = 0; k < stream; k++) begin
    cack_flit_t  ack = '0;
    clnup_flit_t cleanup = '0;
    ack.src = env.l1s[10].id;
    ack.idx = ctab_idx_t'(k);
    env.l1s[10].cack_out.push(ack, env.now + 1);
    cleanup.src  = env.l1s[11].id;
    cleanup.line = held;
    env.l1s[11].clnup_out.push(cleanup, env.now + 1);
  end
  wait_cycles(stream + 100);
  cfg.drsp_hold = 0;
  run_programs();

  // Read the count well after the last error
  wait_cycles(2 * stream);
  apb_read(REG_PROTO_ERR_COUNT, counted);
  $display("MEASURED protocol error backlog: %0d stray answers in %0d cycles, %0d counted",
           2 * stream, stream, counted);
  end_checks(1, 2 * stream);
endtask
