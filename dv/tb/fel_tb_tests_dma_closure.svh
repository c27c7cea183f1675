// DMA port: ECC log of merged writes, cost of partial writes, scrub and wait bounds

// ECC registers and the ECC bits of IRQ_STATUS against the log model
task automatic check_ecc_registers(string when);
  tb_ecc_log ecc = env.ref_model.ecc;
  bit [31:0] status;
  apb_expect(REG_ECC_CORR_COUNT, ecc.corr_count, {"ECC_CORR_COUNT ", when});
  expect_log_address(REG_ECC_CORR_ADDR_LO, REG_ECC_CORR_ADDR_HI, ecc.corr_addr,
                     {"ECC_CORR_ADDR ", when});
  apb_expect(REG_ECC_CORR_SYND, ecc.corr_synd, {"ECC_CORR_SYND ", when});
  apb_expect(REG_ECC_UNCORR_COUNT, ecc.uncorr_count, {"ECC_UNCORR_COUNT ", when});
  expect_log_address(REG_ECC_UNCORR_ADDR_LO, REG_ECC_UNCORR_ADDR_HI, ecc.uncorr_addr,
                     {"ECC_UNCORR_ADDR ", when});
  apb_expect(REG_ECC_UNCORR_SYND, ecc.uncorr_synd, {"ECC_UNCORR_SYND ", when});
  apb_expect(REG_ECC_UNCORR_OVERFLOW, 32'(ecc.uncorr_overflow), {"ECC_UNCORR_OVERFLOW ", when});
  apb_expect(REG_ECC_SCRUB_DROP_COUNT, ecc.scrub_drops, {"ECC_SCRUB_DROP_COUNT ", when});
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_ECC_CORR] == ecc.corr_irq && status[IRQ_ECC_UNCORR] == ecc.uncorr_irq,
                $sformatf("IRQ_STATUS ECC_CORR %0d ECC_UNCORR %0d %s, expected %0d and %0d",
                          status[IRQ_ECC_CORR], status[IRQ_ECC_UNCORR], when, ecc.corr_irq,
                          ecc.uncorr_irq));
endtask

task automatic ecc_clear();
  apb_write(REG_ECC_CLEAR, 1);
  apb_write(REG_IRQ_STATUS, (1 << IRQ_ECC_CORR) | (1 << IRQ_ECC_UNCORR));
  env.ref_model.ecc.clear();
  env.ref_model.ecc.corr_irq = 0;
  env.ref_model.ecc.uncorr_irq = 0;
endtask

// On an idle slice, a corrected word is written back within 32 cycles of the last flit of the
// response that met it, here the B
task automatic expect_rewritten(tb_dma_burst write, line_key_t line, int unsigned word,
                                string step);
  while (stored_syndrome(line, word) != 0 && env.now - write.done_cycle < SCRUB_IDLE_LIMIT &&
         tb_log::errors == 0)
    @(posedge clk);
  tb_log::check(stored_syndrome(line, word) == 0, $sformatf(
                "%s: word %0d of %h still has syndrome %h %0d cycles after the B", step, word,
                line, stored_syndrome(line, word), env.now - write.done_cycle));
endtask

function automatic tb_dma_burst dma_bytes(line_key_t line, int unsigned offset, int unsigned beats,
                                          int unsigned size, int unsigned id);
  return dma_burst(1, line_addr(line) | addr_t'(offset), beats, size, AXI_BURST_INCR, id);
endfunction

// Partial DMA writes into words with a double-bit and a single-bit error: the ECC log counts every
// word of the line that the write reads, poison stays until all 8 bytes are written, and a
// corrected word is written back
task automatic test_dma_ecc_merge_log();
  line_list_t lines = pool_of_sets(184, 3, 1);
  line_key_t poisoned = lines[0];
  line_key_t corrected = lines[1];
  line_key_t mixed = lines[2];
  logic [ECC_W-1:0] syndrome;
  logic [ECC_W-1:0] second;
  bit [1:0] expected[$];
  tb_dma_burst write;
  tb_dma_burst read;
  cfg.dma_rready_percent = 100;
  cfg.dma_bready_percent = 100;
  cfg.dma_gap_percent = 0;
  start(2, 4);
  warm_lines(lines);
  ecc_clear();
  check_ecc_registers("after ECC_CLEAR");

  // Two bytes of word 5 (0x28 to 0x2F) over a double-bit error
  inject_uncorrectable(poisoned, 5);
  syndrome = stored_syndrome(poisoned, 5);
  wait_cycles(POISON_SETTLE + 4);
  write = dma_bytes(poisoned, 'h2D, 2, 0, 1);
  dma_run(write);
  env.ref_model.ecc.uncorrectable(word_addr(poisoned, 5), 32'(syndrome));
  check_ecc_registers("after a two-byte DMA write into an uncorrectable word");
  read = dma_line_read(poisoned, 2);
  dma_run(read);
  rresp_list(BEATS, 2, expected);
  expect_rresp(read, expected, "DMA read after a two-byte write into an uncorrectable word");
  env.ref_model.ecc.uncorrectable(word_addr(poisoned, 5), 32'(stored_syndrome(poisoned, 5)));
  check_ecc_registers("after a DMA read of the word kept poisoned");

  // All eight bytes of the word in one beat: the write still reads the poisoned word
  write = dma_bytes(poisoned, 'h28, 1, 3, 3);
  second = stored_syndrome(poisoned, 5);
  tb_log::check(second != 0, "poisoned word stored clean after a two-byte DMA write");
  dma_run(write);
  env.ref_model.ecc.uncorrectable(word_addr(poisoned, 5), 32'(second));
  check_ecc_registers("after a DMA write of all 8 bytes of an uncorrectable word");
  read = dma_line_read(poisoned, 2);
  dma_run(read);
  rresp_list(BEATS, BEATS, expected);
  expect_rresp(read, expected, "DMA read after the uncorrectable word was written whole");
  tb_log::check(stored_syndrome(poisoned, 5) == 0,
                "word written whole by DMA still stored with an error");
  check_ecc_registers("after a DMA read of the word written whole");

  // Three bytes of word 2 (0x10 to 0x17) over a single-bit error
  ecc_clear();
  inject_correctable(corrected, 2);
  syndrome = stored_syndrome(corrected, 2);
  write = dma_bytes(corrected, 'h13, 3, 0, 5);
  dma_run(write);
  expect_rewritten(write, corrected, 2, "three-byte DMA write into a corrected word");
  env.ref_model.ecc.corrected(word_addr(corrected, 2), 32'(syndrome));
  check_ecc_registers("after a three-byte DMA write into a corrected word");
  read = dma_line_read(corrected, 6);
  dma_run(read);
  rresp_list(BEATS, BEATS, expected);
  expect_rresp(read, expected, "DMA read after a three-byte write into a corrected word");
  check_ecc_registers("after a DMA read of the rewritten word");

  // All eight bytes of word 3 (0x18 to 0x1F) in two 4-byte beats over a single-bit error
  inject_correctable(corrected, 3);
  syndrome = stored_syndrome(corrected, 3);
  write = dma_bytes(corrected, 'h18, 2, 2, 7);
  dma_run(write);
  expect_rewritten(write, corrected, 3, "DMA write of all 8 bytes of a corrected word");
  env.ref_model.ecc.corrected(word_addr(corrected, 3), 32'(syndrome));
  check_ecc_registers("after a DMA write of all 8 bytes of a corrected word");
  read = dma_line_read(corrected, 6);
  dma_run(read);
  expect_rresp(read, expected, "DMA read after a corrected word was written whole");
  check_ecc_registers("after a DMA read of the word written whole");

  // One beat of word 4 beside a double-bit error in word 6 and a single-bit error in word 1: both
  // are logged by the write, word 1 is written back and word 6 stays poisoned
  inject_uncorrectable(mixed, 6);
  syndrome = stored_syndrome(mixed, 6);
  inject_correctable(mixed, 1);
  second = stored_syndrome(mixed, 1);
  wait_cycles(POISON_SETTLE + 4);
  write = dma_bytes(mixed, 'h20, 1, 4, 9);
  write.wstrb[0] = 16'h00FF;
  dma_run(write);
  expect_rewritten(write, mixed, 1, "partial DMA write beside a corrected word");
  env.ref_model.ecc.uncorrectable(word_addr(mixed, 6), 32'(syndrome));
  env.ref_model.ecc.corrected(word_addr(mixed, 1), 32'(second));
  check_ecc_registers("after a partial DMA write beside a corrected and an uncorrectable word");
  tb_log::check(stored_syndrome(mixed, 6) != 0,
                "uncorrectable word beside a partial DMA write stored clean");
  read_judged(mixed, 6, 1, "after a partial DMA write beside the uncorrectable word");
  env.ref_model.ecc.uncorrectable(word_addr(mixed, 6), 32'(stored_syndrome(mixed, 6)));
  check_ecc_registers("after an L1 read of the line");
  end_checks();
endtask

// Partial DMA writes of every AWID to lines of their own, two AWs queued at all times
localparam int unsigned COST_WRITERS = 6;
localparam int unsigned COST_ATOMIC_L1S = 4;
localparam int unsigned COST_READERS = 2;
localparam int unsigned COST_STORES = 200;
localparam int unsigned COST_ATOMICS = 60;
localparam int unsigned COST_SHARED = 4;
localparam int unsigned COST_OWN = 8;
localparam int unsigned COUNTER_OFFSET = 56;

bit partial_feed_stop;
tb_dma_burst partial_feed_log[$];
int unsigned port_offered;
int unsigned port_taken;

// Cycles in which a direct request is offered, and taken, while the L1 traffic runs
task automatic watch_request_port();
  port_offered = 0;
  port_taken = 0;
  while (l1s_busy() && tb_log::errors == 0) begin
    @(negedge clk);
    if (drive_q.dreq_valid) port_offered++;
    if (drive_q.dreq_valid && o_dreq_ready === 1'b1) port_taken++;
  end
endtask

task automatic feed_partial_writes(line_list_t lines);
  int unsigned sent = 0;
  while (!partial_feed_stop && tb_log::errors == 0) begin
    if (env.dma.aw_queue.size() < 2) begin
      line_key_t line = lines[env.rng.below(lines.size())];
      tb_dma_burst burst = dma_bytes(line, 16 * env.rng.below(BEATS), 1, 4, sent % DMA_IDS);
      random_strobes(burst);
      if (burst.wstrb[0] == 0) burst.wstrb[0] = 16'h0001;
      partial_feed_log.push_back(burst);
      env.dma.submit(burst);
      sent++;
    end else begin
      wait_cycles(1);
    end
  end
endtask

// Throughput over the middle 60% of the answers, and the mean and worst cycles from acceptance
// to the answer's arrival at the L1
function automatic void op_figures(tb_op ops[$], output real rate, output real mean,
                                   output longint worst);
  longint total = 0;
  rate  = steady_rate(ops);
  worst = 0;
  foreach (ops[i]) begin
    longint taken = ops[i].done_cycle - ops[i].accept_cycle;
    total += taken;
    if (taken > worst) worst = taken;
  end
  mean = ops.size() != 0 ? real'(total) / real'(ops.size()) : 0.0;
endfunction

// L1 stores and AMOADDs, with and without a stream of partial DMA writes beside them. Stores go to
// eight lines of their own writer and, one in eight, to lines that two reader L1s hold, so that
// they open UPDATE transactions. A quarter of the AMOADDs count on those shared lines.
task automatic test_dma_partial_write_cost(bit contention);
  line_list_t shared = pool_of_sets(60, COST_SHARED, 1);
  line_list_t dma_lines = pool_of_sets(62, 8, 1);
  line_list_t own = pool_of_sets(61, COST_WRITERS + COST_ATOMIC_L1S, COST_OWN);
  bit [63:0] own_sum[COST_ATOMIC_L1S];
  bit [63:0] shared_sum[COST_SHARED];
  string phase_names[2] = '{"alone", "beside partial DMA writes"};
  real store_rate[2];
  real store_mean[2];
  longint store_worst[2];
  real atomic_rate[2];
  real atomic_mean[2];
  longint atomic_worst[2];
  longint ack_worst[2];
  int unsigned ack_count[2];
  longint request_worst[2];
  int unsigned dma_done = 0;
  longint dma_worst = 0;
  longint span[2];
  int unsigned first_atomic = COST_WRITERS;
  int unsigned first_reader = COST_WRITERS + COST_ATOMIC_L1S;
  string hop_name = contention ? "contention" : "short";
  // The response port is never stalled, because a stall holds back the write acks too
  if (contention) begin
    cfg.hop_min = 1;
    cfg.hop_max = 64;
    cfg.dram_latency_min = 150;
    cfg.dram_latency_max = 200;
  end else begin
    cfg.hop_min = 1;
    cfg.hop_max = 2;
    cfg.source_gap_percent = 0;
  end
  cfg.sink_stall_percent = 0;
  cfg.core_issue_percent = 100;
  cfg.store_buffer_depth = 8;
  cfg.dma_gap_percent = 0;
  cfg.dma_rready_percent = 100;
  cfg.dma_bready_percent = 100;
  cfg.dma_w_early_percent = 100;
  start(COST_WRITERS + COST_ATOMIC_L1S + COST_READERS, 4);
  warm_lines(own);
  warm_lines(dma_lines);
  foreach (own_sum[i]) begin
    run_op(probe, store_op(own[COST_OWN*(first_atomic+i)], 0, 16'h00FF, '0));
    own_sum[i] = 0;
  end
  foreach (shared[i]) begin
    run_op(probe, store_op(shared[i], 3, 16'hFF00, '0));
    shared_sum[i] = 0;
    for (int r = 0; r < COST_READERS; r++) run_op(first_reader + r, load_op(shared[i], r));
  end
  wait_quiet();

  for (int phase = 0; phase < 2 && tb_log::errors == 0; phase++) begin
    tb_op stores[$];
    tb_op atomics[$];
    longint started;
    partial_feed_log.delete();
    partial_feed_stop = 0;
    if (phase == 1) begin
      fork
        feed_partial_writes(dma_lines);
      join_none
      wait_cycles(200);
    end
    env.clear_figures();
    started = env.now;

    // Stores to beats 0 to 2 only, so that the counters in beat 3 keep their sums
    for (int i = 0; i < COST_WRITERS; i++)
      for (int n = 0; n < COST_STORES; n++) begin
        line_key_t line = env.rng.chance(12) ? shared[env.rng.below(COST_SHARED)] :
            own[COST_OWN*i+env.rng.below(COST_OWN)];
        be_t be = env.rng.chance(30) ? '1 : be_t'(env.rng.next());
        tb_op store = store_op(line, beat_t'(env.rng.below(BEATS - 1)), be == 0 ? '1 : be,
                               random_data());
        stores.push_back(store);
        env.l1s[i].workload.push_back(store);
      end
    for (int i = 0; i < COST_ATOMIC_L1S; i++)
      for (int n = 0; n < COST_ATOMICS; n++) begin
        bit [63:0] operand = 64'(1 + env.rng.below(1000));
        tb_op atomic;
        if (env.rng.chance(25)) begin
          int unsigned s = env.rng.below(COST_SHARED);
          atomic = atomic_op(OP_AMO, shared[s], COUNTER_OFFSET, 1, AMO_ADD, operand);
          shared_sum[s] += operand;
        end else begin
          atomic = atomic_op(OP_AMO, own[COST_OWN*(first_atomic+i)], 0, 1, AMO_ADD, operand);
          own_sum[i] += operand;
        end
        atomics.push_back(atomic);
        env.l1s[first_atomic+i].workload.push_back(atomic);
      end
    watch_request_port();
    span[phase] = env.now - started;
    partial_feed_stop = 1;
    wait fork;
    dma_wait_all(partial_feed_log);
    run_programs();

    op_figures(stores, store_rate[phase], store_mean[phase], store_worst[phase]);
    op_figures(atomics, atomic_rate[phase], atomic_mean[phase], atomic_worst[phase]);
    ack_worst[phase] = env.update_ack_latency_max;
    ack_count[phase] = env.update_ack_latency_count;
    request_worst[phase] = env.latency_max;
    foreach (partial_feed_log[i]) begin
      tb_dma_burst burst = partial_feed_log[i];
      if (!burst.done) continue;
      if (burst.done_cycle <= started + span[phase]) dma_done++;
      if (burst.done_cycle - burst.addr_cycle > dma_worst)
        dma_worst = burst.done_cycle - burst.addr_cycle;
    end
    $display(
        "MEASURED L1 stores %s: %0.3f per cycle, %0.1f cycles on average and %0d at worst from acceptance to the WACK at the L1",
        phase_names[phase], store_rate[phase], store_mean[phase], store_worst[phase]);
    $display(
        "MEASURED AMOADDs %s: %0.3f per cycle, %0.1f cycles on average and %0d at worst from acceptance to the answer at the L1",
        phase_names[phase], atomic_rate[phase], atomic_mean[phase], atomic_worst[phase]);
    $display(
        "MEASURED %s: write ack at most %0d cycles after the last UPDATE ack over %0d transactions (limit 4), longest request %0d cycles (limit 4000), phase of %0d cycles, request port offered in %0d%% and taken in %0d%% of them",
        phase_names[phase], ack_worst[phase], ack_count[phase], request_worst[phase],
        span[phase], 100 * port_offered / span[phase], 100 * port_taken / span[phase]);
  end
  if (tb_log::errors != 0) return;

  $display(
      "MEASURED cost of partial DMA writes (%s hops): L1 stores %0.1f%% and AMOADDs %0.1f%% fewer per cycle, mean latency changed by %0.1f and %0.1f cycles, beside %0d partial DMA writes in %0d cycles (%0.3f per cycle), longest %0d cycles from AW to B",
      hop_name,
      100.0 * (store_rate[0] - store_rate[1]) / store_rate[0],
      100.0 * (atomic_rate[0] - atomic_rate[1]) / atomic_rate[0], store_mean[1] - store_mean[0],
      atomic_mean[1] - atomic_mean[0], dma_done, span[1], real'(dma_done) / real'(span[1]),
      dma_worst);

  // Bounds in both phases, and the DMA stream really beside the L1 traffic
  foreach (ack_worst[p]) begin
    tb_log::check(ack_count[p] != 0, $sformatf("no UPDATE transaction completed %s",
                                               phase_names[p]));
    tb_log::check(ack_worst[p] <= 4, $sformatf(
                  "write ack left %0d cycles after the last UPDATE ack %s, limit 4", ack_worst[p],
                  phase_names[p]));
    tb_log::check(request_worst[p] <= DMA_BURST_LIMIT, $sformatf(
                  "an L1 request took %0d cycles %s, limit %0d", request_worst[p],
                  phase_names[p], DMA_BURST_LIMIT));
  end
  tb_log::check(dma_worst <= DMA_BURST_LIMIT, $sformatf(
                "a partial DMA write took %0d cycles from AW to B, limit %0d", dma_worst,
                DMA_BURST_LIMIT));
  tb_log::check(dma_done >= span[1] / 50, $sformatf(
                "only %0d partial DMA writes answered in the %0d cycles of the L1 traffic",
                dma_done, span[1]));

  // The counters hold the exact sums of both phases
  foreach (own_sum[i]) begin
    tb_op read = readline_op(own[COST_OWN*(first_atomic+i)]);
    run_op(probe, read);
    tb_log::check(read.line_value[63:0] == own_sum[i], $sformatf(
                  "AMOADD counter of L1 %0d is %0d, expected %0d", first_atomic + i,
                  read.line_value[63:0], own_sum[i]));
  end
  foreach (shared_sum[i]) begin
    tb_op read = readline_op(shared[i]);
    run_op(probe, read);
    tb_log::check(read.line_value[8*COUNTER_OFFSET+:64] == shared_sum[i], $sformatf(
                  "AMOADD counter of shared line %0d is %0d, expected %0d", i,
                  read.line_value[8*COUNTER_OFFSET+:64], shared_sum[i]));
  end
  end_checks();
endtask

// Rewrite bound of a scrub queued by a DMA read on an idle slice, counted from the burst's last R
// beat
localparam int unsigned DMA_SCRUB_LIMIT = 10;
localparam int unsigned DMA_SCRUB_SHAPES = 7;

longint scrub_rewritten;

// First cycle, seen between clock edges, in which the stored codeword of the word is clean
task automatic watch_rewrite(line_key_t line, int unsigned word, int unsigned limit);
  scrub_rewritten = -1;
  for (int waited = 0; waited < limit && scrub_rewritten < 0 && tb_log::errors == 0; waited++) begin
    @(negedge clk);
    if (stored_syndrome(line, word) == 0) scrub_rewritten = env.now;
  end
endtask

// A corrected word met by DMA reads of several shapes: line reads, a read of the word alone, a
// critical-word-first WRAP, a read of another beat only, a line read under RREADY backpressure, a
// FIXED read of one byte and a read of one beat of two 8-byte beats with the word in the second
task automatic test_dma_scrub_bound();
  line_list_t lines = pool_of_sets(200, DMA_SCRUB_SHAPES, 1);
  string names[DMA_SCRUB_SHAPES] = '{"line read", "8-byte read of the word", "WRAP from the word",
                                     "read of beat 0 only", "line read with RREADY at 30%",
                                     "FIXED one-byte read", "two 8-byte beats"};
  longint worst = -1000;
  cfg.dma_gap_percent = 0;
  cfg.dma_rready_percent = 100;
  cfg.dma_bready_percent = 100;
  start(2, 4);
  warm_lines(lines);
  ecc_clear();
  foreach (lines[shape]) begin
    line_key_t line = lines[shape];
    int unsigned word = (shape == 3) ? 6 : 1 + env.rng.below(WORDS_PER_LINE - 1);
    addr_t word_start = line_addr(line) | addr_t'(8 * word);
    logic [ECC_W-1:0] syndrome;
    tb_dma_burst read;
    longint taken;
    case (shape)
      0, 4: read = dma_line_read(line, shape);
      1: read = dma_burst(0, word_start, 1, 3, AXI_BURST_INCR, shape);
      2: read = dma_burst(0, word_start, 8, 3, AXI_BURST_WRAP, shape);
      3: read = dma_burst(0, line_addr(line), 1, 4, AXI_BURST_INCR, shape);
      5: read = dma_burst(0, word_start | addr_t'(env.rng.below(8)), 4, 0, AXI_BURST_FIXED, shape);
      default: read = dma_burst(0, word_start - 8, 2, 3, AXI_BURST_INCR, shape);
    endcase
    inject_correctable(line, word);
    syndrome = stored_syndrome(line, word);
    cfg.dma_rready_percent = (shape == 4) ? 30 : 100;
    env.dma.submit(read);
    fork
      watch_rewrite(line, word, DMA_WAIT_DEFAULT);
    join_none
    dma_wait(read);
    wait fork;
    taken = scrub_rewritten - read.done_cycle;
    $display(
        "MEASURED scrub after a DMA %s (word %0d): line rewritten %0d cycles after the last R beat, which came %0d cycles after the AR (limit %0d)",
        names[shape], word, taken, read.done_cycle - read.addr_cycle, DMA_SCRUB_LIMIT);
    tb_log::check(scrub_rewritten >= 0 && taken <= longint'(DMA_SCRUB_LIMIT), $sformatf(
                  "DMA %s: word %0d of %h rewritten %0d cycles after the last R beat, limit %0d",
                  names[shape], word, line, taken, DMA_SCRUB_LIMIT));
    if (taken > worst) worst = taken;

    // Counted once and logged, and silent on the next read
    env.ref_model.ecc.corrected(word_addr(line, word), 32'(syndrome));
    check_ecc_registers($sformatf("after a DMA %s of a corrected word", names[shape]));
    dma_read_back(line, 15);
    check_ecc_registers($sformatf("after a read of the line scrubbed behind a DMA %s",
                                  names[shape]));
  end
  $display("MEASURED scrub behind DMA reads: at most %0d cycles after the last R beat over %0d shapes (limit %0d)",
           worst, DMA_SCRUB_SHAPES, DMA_SCRUB_LIMIT);
  end_checks();
endtask

// Entry of an offered DMA operation into the pipeline within 159 cycles, beside cleanup floods,
// woken waiters replaying behind slow transactions, and a miss stream, with both DMA sides
// saturated
localparam int unsigned DMA_ENTRY_LIMIT = 159;
localparam int unsigned DMA_URGENT_WAIT = 32;
localparam int unsigned WAIT_ROUNDS = 8;
localparam int unsigned FLOOD_L1S = 6;
localparam int unsigned FLOOD_READS = 30;
localparam int unsigned FLOOD_CYCLES = 48;
localparam int unsigned FLOOD_DELAY = 120;
localparam int unsigned HOLDER_DELAY = 60;

bit wait_feed_stop;
tb_dma_burst wait_feed_log[$];
bit port_open[longint];

// Line reads on ARID 0 and line or one-beat writes on AWIDs 0 to 3, two of each queued at all times,
// to present lines that nothing else touches. With lone_reads set, a read is sent only when the
// last one has been answered, so that its offer starts at its AR. Writes take their lines in turn from a pool of their
// own, larger than the write buffer, so that no DMA operation waits for another one's line lock
// and each one shows at the port a fixed time after it enters.
task automatic feed_saturated_dma(line_list_t read_lines, line_list_t write_lines, bit lone_reads);
  int unsigned writes = 0;
  while (!wait_feed_stop && tb_log::errors == 0) begin
    if (lone_reads ? env.dma.ar_queue.size() == 0 && !env.dma.ar.valid &&
        (!env.dma.reads_out.exists(0) || env.dma.reads_out[0].size() == 0) :
        env.dma.ar_queue.size() < 2) begin
      wait_feed_log.push_back(dma_line_read(read_lines[env.rng.below(read_lines.size())], 0));
      env.dma.submit(wait_feed_log[wait_feed_log.size()-1]);
    end
    if (env.dma.aw_queue.size() < 2) begin
      line_key_t line = write_lines[writes % write_lines.size()];
      wait_feed_log.push_back(writes % 2 == 0 ? dma_line_write(line, writes % 4) :
                              dma_bytes(line, 16 * env.rng.below(BEATS), 1, 4, writes % 4));
      env.dma.submit(wait_feed_log[wait_feed_log.size()-1]);
      writes++;
    end
    wait_cycles(1);
  end
endtask

// Labelled like the handshakes: a ready seen after the edge of cycle c is taken at the edge of c + 1
task automatic watch_port_open();
  port_open.delete();
  while (!wait_feed_stop && tb_log::errors == 0) begin
    @(negedge clk);
    if (o_dreq_ready === 1'b1) port_open[env.now+1] = 1;
  end
endtask

// Cycle at which a burst's operation shows at the port: the first RVALID of a read, the BVALID of
// a write; and the cycle from which it can be offered: the AR, or the last W beat
function automatic longint burst_shown(tb_dma_burst burst);
  return burst.write ? burst.b_valid_cycle : burst.first_r_valid;
endfunction

function automatic longint burst_ready(tb_dma_burst burst);
  return burst.write ? burst.last_w_cycle : burst.addr_cycle;
endfunction

// The latency of each kind alone on an idle slice, from ready to shown
task automatic idle_latency(line_list_t lines, output longint read_idle, output longint write_idle);
  read_idle  = 0;
  write_idle = 0;
  for (int i = 0; i < 4; i++) begin
    tb_dma_burst read = dma_line_read(lines[i], 0);
    tb_dma_burst whole = dma_line_write(lines[i], 1);
    tb_dma_burst partial = dma_bytes(lines[i], 16 * i, 1, 4, 2);
    dma_run(read);
    dma_run(whole);
    dma_run(partial);
    wait_cycles(8);
    if (burst_shown(read) - burst_ready(read) > read_idle)
      read_idle = burst_shown(read) - burst_ready(read);
    if (burst_shown(whole) - burst_ready(whole) > write_idle)
      write_idle = burst_shown(whole) - burst_ready(whole);
    if (burst_shown(partial) - burst_ready(partial) > write_idle)
      write_idle = burst_shown(partial) - burst_ready(partial);
  end
endtask

// Upper bound on each operation's wait, from the port: the side offers one operation at a time, so
// an operation's offer starts no earlier than its own ready cycle and no earlier than the previous
// operation of its side entered. With the idle latency split into an offer delay before entry and
// a fixed latency after it, end - max(ready, previous end - idle) - idle bounds the wait from
// above. The port must also be closed from 32 cycles into a wait until the entry. When the
// previous operation of the side showed before this one was ready, the offer starts d cycles after
// the ready cycle and enters d cycles before shown - idle, for one unknown d from 0 to idle. So a
// wait of w cycles needs the port closed for the w - 34 cycles from ready + d + 34 (2 of them for
// the port's own register), and we take the d that leaves the fewest open cycles. Behind another
// operation the offer's first cycle cannot be seen at the port.
function automatic void side_waits(bit write, longint idle, output longint waits[$],
                                   output int unsigned open_cycles, output int unsigned urgent,
                                   output int unsigned closed_checked, output longint closing);
  tb_dma_burst side[$];
  longint previous = -1;
  waits.delete();
  open_cycles = 0;
  urgent = 0;
  closed_checked = 0;
  closing = -1;
  foreach (wait_feed_log[i])
    if (wait_feed_log[i].write == write && wait_feed_log[i].done) side.push_back(wait_feed_log[i]);
  side.sort() with (burst_shown(item));
  foreach (side[i]) begin
    longint shown = burst_shown(side[i]);
    longint ready = burst_ready(side[i]);
    longint start = ready;
    if (previous >= 0 && previous - idle > start) start = previous - idle;
    waits.push_back(shown - start - idle);
    if (shown - start - idle > DMA_URGENT_WAIT) urgent++;
    // Cycles from the ready cycle to the start of the closed stretch that ends at the entry
    if (previous < ready && shown - start - idle > DMA_URGENT_WAIT + 4) begin
      longint last_open = ready;
      for (longint c = ready; c < shown - idle; c++) if (port_open.exists(c)) last_open = c;
      if (last_open + 1 - ready > closing) closing = last_open + 1 - ready;
    end
    if (previous < ready && shown - ready - idle > DMA_URGENT_WAIT + 2) begin
      int unsigned fewest_open = '1;
      for (longint d = 0; d <= idle; d++) begin
        int unsigned open_count = 0;
        for (longint c = ready + d + DMA_URGENT_WAIT + 2; c < shown - idle + d; c++)
          if (port_open.exists(c)) open_count++;
        if (open_count < fewest_open) fewest_open = open_count;
      end
      closed_checked += int'(shown - ready - idle) - DMA_URGENT_WAIT - 2;
      open_cycles += fewest_open;
    end
    previous = shown;
  end
endfunction

task automatic test_dma_wait_bound(bit lone_reads);
  line_list_t dma_lines = pool_of_sets(230, 4, 4);
  line_list_t write_lines = pool_of_sets(233, 4, 4);
  line_list_t flood = pool_of_sets(231, 4, 24);
  line_list_t hot = pool_of_sets(232, 2, 1);
  longint read_idle;
  longint write_idle;
  longint read_waits[$];
  longint write_waits[$];
  int unsigned read_open;
  int unsigned write_open;
  int unsigned read_urgent;
  int unsigned write_urgent;
  int unsigned read_checked;
  int unsigned write_checked;
  longint read_closing;
  longint write_closing;
  int unsigned flood_l1s = FLOOD_L1S;
  int unsigned waiter_l1s = 3;
  int unsigned cleanups_before;
  int unsigned fills_before;
  int unsigned updates_before;
  int unsigned holders[2] = '{6, 7};
  longint started;
  cfg.hop_min = 1;
  cfg.hop_max = 2;
  cfg.source_gap_percent = 0;
  cfg.sink_stall_percent = 0;
  cfg.core_issue_percent = 100;
  cfg.dma_gap_percent = 0;
  cfg.dma_rready_percent = 100;
  cfg.dma_bready_percent = 100;
  cfg.dma_w_early_percent = 100;

  // With lone reads, at most eight direct requests are in the slice at once, so that the DMA port
  // always finds one of the 25 places free, as the bound needs
  if (lone_reads) begin
    flood_l1s = 3;
    waiter_l1s = 2;
    cfg.core_outstanding = 1;
    cfg.store_buffer_depth = 1;
  end
  start(12, 4);
  warm_lines(dma_lines);
  warm_lines(write_lines);
  idle_latency(dma_lines, read_idle, write_idle);
  for (int i = 0; i < flood_l1s; i++) env.l1s[i].capacity = FLOOD_READS + 10;
  foreach (holders[h]) env.l1s[holders[h]].answer_delay = HOLDER_DELAY;

  wait_feed_log.delete();
  wait_feed_stop = 0;
  fork
    feed_saturated_dma(dma_lines, write_lines, lone_reads);
    watch_port_open();
  join_none
  wait_cycles(100);
  started = env.now;
  cleanups_before = env.cleanups_in;
  fills_before = env.dram.reads_accepted;
  updates_before = env.creq_messages[CREQ_UPDATE];

  // Each round: reads that fill the flood L1s, mostly misses, while writes and AMOADDs queue up
  // behind slow UPDATE transactions of the two hot lines. Once the L1s hold their lines, every L1
  // drops a line per cycle while the reads, misses and woken requests go on.
  for (int round = 0; round < WAIT_ROUNDS && tb_log::errors == 0; round++) begin
    for (int i = 0; i < flood_l1s; i++)
      for (int n = 0; n < FLOOD_READS; n++)
        env.l1s[i].workload.push_back(load_op(flood[env.rng.below(flood.size())],
                                              env.rng.below(WORDS_PER_LINE)));
    foreach (holders[h]) env.l1s[holders[h]].workload.push_back(load_op(hot[h], 0));
    for (int i = 8; i < 8 + waiter_l1s; i++)
      for (int n = 0; n < 6; n++)
        env.l1s[i].workload.push_back(atomic_op(OP_AMO, hot[n % 2], 8 * i, 1, AMO_ADD, 1));
    for (int n = 0; n < 6; n++) env.l1s[11].workload.push_back(random_store(hot[n % 2], 0));
    wait_cycles(FLOOD_DELAY);
    cfg.l1_drop_permille = 1000;
    wait_cycles(FLOOD_CYCLES);
    cfg.l1_drop_permille = 0;
    while (l1s_busy() && tb_log::errors == 0) wait_cycles(1);
  end
  while (l1s_busy() && tb_log::errors == 0) wait_cycles(1);
  wait_feed_stop = 1;
  wait fork;
  dma_wait_all(wait_feed_log);

  side_waits(0, read_idle, read_waits, read_open, read_urgent, read_checked, read_closing);
  side_waits(1, write_idle, write_waits, write_open, write_urgent, write_checked, write_closing);
  print_burst_histogram("DMA read entry wait", read_waits);
  print_burst_histogram("DMA write entry wait", write_waits);
  read_waits.sort();
  write_waits.sort();
  $display(
      "MEASURED DMA entry wait over %0d cycles: %0d plain and flagged cleanups, %0d memory reads, %0d UPDATE messages; idle latency %0d cycles AR to RVALID and %0d last W to BVALID",
      env.now - started, env.cleanups_in - cleanups_before,
      env.dram.reads_accepted - fills_before, env.creq_messages[CREQ_UPDATE] - updates_before,
      read_idle, write_idle);
  $display(
      "MEASURED DMA entry wait: longest %0d cycles for reads and %0d for writes over %0d and %0d operations (limit %0d), %0d and %0d waits past %0d cycles, request port open in %0d of %0d and %0d of %0d cycles in which lone operations keep it closed",
      read_waits[read_waits.size()-1], write_waits[write_waits.size()-1], read_waits.size(),
      write_waits.size(), DMA_ENTRY_LIMIT, read_urgent, write_urgent, DMA_URGENT_WAIT, read_open,
      read_checked, write_open, write_checked);
  if (read_closing >= 0)
    $display(
        "MEASURED lone DMA reads that waited past %0d cycles: request port closed for good at most %0d cycles after the AR (expected within %0d)",
        DMA_URGENT_WAIT + 4, read_closing, read_idle + DMA_URGENT_WAIT + 2);
  tb_log::check(read_waits[read_waits.size()-1] <= longint'(DMA_ENTRY_LIMIT), $sformatf(
                "a DMA read waited up to %0d cycles to enter the pipeline, limit %0d",
                read_waits[read_waits.size()-1], DMA_ENTRY_LIMIT));
  tb_log::check(write_waits[write_waits.size()-1] <= longint'(DMA_ENTRY_LIMIT), $sformatf(
                "a DMA write waited up to %0d cycles to enter the pipeline, limit %0d",
                write_waits[write_waits.size()-1], DMA_ENTRY_LIMIT));
  if (lone_reads)
    tb_log::check(read_checked != 0,
                  "no lone DMA read waited long enough to check that the request port closes");
  tb_log::check(read_open == 0 && write_open == 0, $sformatf(
                "request port open in %0d cycles of read waits and %0d of write waits past %0d cycles",
                read_open, write_open, DMA_URGENT_WAIT));
  end_checks();
endtask
