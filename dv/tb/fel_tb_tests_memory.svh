// Poison, AXI errors and flush

// Poison from RUSER kept through merges, on atomics and through a write-back
task automatic test_poison_writeback();
  line_key_t line = pool_line(190, 1);
  line_list_t pressure;
  tb_op read;
  tb_op atomic;
  start(2, 4);
  env.dram.poison[line] = 8'b0010_0100;

  read = readline_op(line);
  run_op(probe, read);
  tb_log::check(read.line_poison == 8'b0010_0100, $sformatf(
                "RUSER poison on words 2 and 5 read back as %b", read.line_poison));
  run_op(0, load_op(line, 2));
  run_op(0, load_op(line, 3));

  // Partial and full-word writes
  run_op(1, store_op(line, 1, 16'h000F, random_data()));
  read = readline_op(line);
  run_op(probe, read);
  tb_log::check(read.line_poison[2], "partial write laundered a poisoned word");
  run_op(1, store_op(line, 1, 16'h00FF, random_data()));
  read = readline_op(line);
  run_op(probe, read);
  tb_log::check(!read.line_poison[2], "full-word write left the word poisoned");

  // Evicted dirty: the poison travels on WUSER
  run_op(1, store_op(line, 0, 16'h00FF, random_data()));
  for (int t = 2; t <= 40; t++) pressure.push_back(pool_line(190, t));
  warm_lines(pressure);
  tb_log::check(env.dram.poison[line] == 8'b0010_0000, $sformatf(
                "write-back stored poison %b, expected only word 5", env.dram.poison[line]));
  read = readline_op(line);
  run_op(probe, read);
  tb_log::check(read.line_poison == 8'b0010_0000, $sformatf(
                "line read from memory after the write-back has poison %b", read.line_poison));

  // Atomics on a poisoned word answer poisoned and write nothing
  atomic = atomic_op(OP_AMO, line, 40, 1, AMO_ADD, 1);
  run_op(1, atomic);
  tb_log::check(atomic.poison, "AMO on a poisoned word answered without poison");
  atomic = atomic_op(OP_CAS, line, 40, 1, AMO_SWAP, 5, 0);
  run_op(1, atomic);
  tb_log::check(atomic.poison, "CAS on a poisoned word answered without poison");
  run_op(1, atomic_op(OP_LL, line, 40, 1, AMO_SWAP, 0));
  atomic = atomic_op(OP_SC, line, 40, 1, AMO_SWAP, 9);
  run_op(1, atomic);
  tb_log::check(atomic.poison && atomic.value[0] == 1, $sformatf(
                "SC on a poisoned word: poison %0d result %0d, expected 1 and 1",
                atomic.poison,
                atomic.value[0]
                ));
  read = readline_op(line);
  run_op(probe, read);
  tb_log::check(read.line_poison[5], "atomics cleared the poison of word 5");

  // Reservations around a poisoned word: LL reserves, a poisoned SC clears only its own entry,
  // a CAS that writes nothing leaves the others, and any AMO clears the line
  run_op(0, atomic_op(OP_LL, line, 0, 1, AMO_SWAP, 0));
  atomic = atomic_op(OP_LL, line, 40, 1, AMO_SWAP, 0);
  run_op(1, atomic);
  tb_log::check(atomic.poison, "LL of a poisoned word answered without poison");
  atomic = atomic_op(OP_SC, line, 40, 1, AMO_SWAP, 9);
  run_op(1, atomic);
  tb_log::check(atomic.poison && atomic.value[0] == 1, "SC after LL on a poisoned word did not fail poisoned");
  atomic = atomic_op(OP_SC, line, 40, 1, AMO_SWAP, 9);
  run_op(1, atomic);
  tb_log::check(!atomic.poison && atomic.value[0] == 1, $sformatf(
                "SC after a poisoned SC: poison %0d result %0d, expected a plain failure",
                atomic.poison,
                atomic.value[0]
                ));
  run_op(1, atomic_op(OP_CAS, line, 40, 1, AMO_SWAP, 5, 0));
  atomic = atomic_op(OP_SC, line, 0, 1, AMO_SWAP, 64'h5C);
  run_op(0, atomic);
  tb_log::check(atomic.value[0] == 0, "a poisoned SC or CAS of another L1 killed a reservation");
  run_op(0, atomic_op(OP_LL, line, 0, 1, AMO_SWAP, 0));
  run_op(1, atomic_op(OP_AMO, line, 44, 0, AMO_OR, 1));
  atomic = atomic_op(OP_SC, line, 0, 1, AMO_SWAP, 64'h5D);
  run_op(0, atomic);
  tb_log::check(atomic.value[0] == 1, "SC succeeded after an AMO on a poisoned word of its line");

  end_checks();
endtask

// SLVERR and DECERR on a read burst
task automatic test_axi_read_error();
  line_key_t slave_error = pool_line(192, 1);
  line_key_t decode_error = pool_line(192, 2);
  tb_op read;
  bit [31:0] status;
  start(2, 4);
  env.dram.error_lines[slave_error]  = AXI_RESP_SLVERR;
  env.dram.error_lines[decode_error] = 2'b11;
  apb_write(REG_IRQ_ENABLE, 1 << IRQ_AXI_RERR);
  read = readline_op(slave_error);
  run_op(probe, read);
  tb_log::check(read.line_poison == 8'hFF, $sformatf(
                "line read with SLVERR has poison %b", read.line_poison));
  apb_expect(REG_AXI_RERR_COUNT, 1, "AXI_RERR_COUNT after SLVERR");
  tb_log::check(o_irq === 1'b1, "o_irq not raised by AXI_RERR");
  run_op(0, load_op(decode_error, 1));
  apb_expect(REG_AXI_RERR_COUNT, 2, "AXI_RERR_COUNT after DECERR");
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_AXI_RERR], "IRQ_STATUS.AXI_RERR not set");
  apb_write(REG_IRQ_STATUS, 1 << IRQ_AXI_RERR);
  apb_write(REG_IRQ_ENABLE, 0);
  end_checks();
endtask

// SLVERR and DECERR on B
task automatic test_axi_write_error();
  line_key_t slave_error = pool_line(193, 1);
  line_key_t decode_error = pool_line(193, 2);
  line_list_t pressure;
  bit [31:0] status;
  start(2, 4);
  env.dram.write_error_lines[slave_error]  = AXI_RESP_SLVERR;
  env.dram.write_error_lines[decode_error] = 2'b11;
  run_op(0, store_op(slave_error, 0, '1, random_data()));
  run_op(0, store_op(decode_error, 3, '1, random_data()));
  for (int t = 3; t <= 40; t++) pressure.push_back(pool_line(193, t));
  warm_lines(pressure);
  $display("MEASURED write errors: %0d error responses sent", env.dram.write_errors_sent);
  tb_log::check(env.dram.write_errors_sent == 2, $sformatf(
                "%0d failing write-backs seen, two dirty lines evicted", env.dram.write_errors_sent
                ));
  apb_expect(REG_AXI_BERR_COUNT, env.dram.write_errors_sent, "AXI_BERR_COUNT");
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_AXI_BERR], "IRQ_STATUS.AXI_BERR not set");
  end_checks();
endtask

// Flush of the whole slice or of an address range
task automatic test_flush(bit range, bit reorder);
  line_list_t pool = pool_of_sets(200, 3, 20);
  line_list_t lines;
  line_data_t image[line_key_t];
  int unsigned holders[line_key_t][$];
  bit in_range[line_key_t];
  addr_t base = line_addr(pool_line(0, 5));
  addr_t limit = line_addr(pool_line(255, 12));
  int unsigned log_start;
  bit [31:0] status;
  int unsigned waited;
  tb_op extra;
  line_data_t extra_before;
  cfg.l1_drop_permille = 2;
  start(6, 2);
  for (int i = 0; i < 6; i++) random_program(i, 150, pool, 50, 30);
  run_programs();
  cfg.l1_drop_permille = 0;

  // Image before the flush, from the slice
  foreach (env.ref_model.touched[line]) lines.push_back(line);
  foreach (lines[i]) begin
    tb_op read = readline_op(lines[i]);
    run_op(probe, read);
    image[lines[i]] = read.line_value;
    in_range[lines[i]] = !range || (line_addr(lines[i]) >= base && line_addr(lines[i]) <= limit);
  end
  wait_quiet();

  // Copies left once the reads above have evicted what they will
  foreach (lines[i])
    foreach (env.l1s[k]) if (env.l1s[k].holds(lines[i])) holders[lines[i]].push_back(env.l1s[k].id);

  log_start = env.creq_log.size();
  if (range) begin
    apb_write(REG_FLUSH_BASE_LO, base[31:0]);
    apb_write(REG_FLUSH_BASE_HI, 32'(base[39:32]));
    apb_write(REG_FLUSH_LIMIT_LO, limit[31:0]);
    apb_write(REG_FLUSH_LIMIT_HI, 32'(limit[39:32]));
  end
  if (reorder) begin
    // A dirty eviction just ahead of the walk, with write responses late and out of order
    cfg.dram_latency_min = 20;
    cfg.dram_latency_max = 200;
    extra = store_op(pool_line(200, 30), 2, '1, random_data());
    extra_before = env.dram.peek(extra.line);
    run_op(0, extra);
  end
  apb_write(REG_FLUSH_CTRL, range ? 3 : 1);
  wait_flush_done(waited);
  wait_quiet();
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_FLUSH_DONE], "IRQ_STATUS.FLUSH_DONE not set after the flush");
  $display("MEASURED flush (%s) done %0d cycles after START", range ? "range" : "whole slice",
           waited);
  if (reorder) begin
    tb_log::check(extra.done, "store issued just ahead of the flush never finished");
    tb_log::check(env.dram.peek(extra.line) == merge_beat(
                  extra_before, extra.beat[0], extra.be[0], extra.data[0]),
                  "store written just ahead of the flush missing from memory");
  end

  foreach (lines[i]) begin
    line_key_t line = lines[i];
    int unsigned inval_dst[$];
    int unsigned bcasts = 0;
    int unsigned updates = 0;
    int unsigned expected[$];
    if (holders.exists(line)) expected = holders[line];
    for (int r = log_start; r < env.creq_log.size(); r++) begin
      if (env.creq_log[r].line != line) continue;
      if (env.creq_log[r].op == CREQ_INVAL) inval_dst.push_back(env.creq_log[r].dst);
      else if (env.creq_log[r].op == CREQ_BCAST_INVAL) bcasts++;
      else updates++;
    end
    inval_dst.sort();
    expected.sort();
    if (in_range[line]) begin
      tb_log::check(env.dram.peek(line) == image[line], $sformatf(
                    "memory after the flush differs for line %h", line));
      tb_log::check(holder_count(line) == 0, $sformatf(
                    "line %h still held by %0d L1s after the flush", line, holder_count(line)));
      tb_log::check(updates == 0 && (same_ids(inval_dst, expected
                    ) && bcasts == 0 ||
                        inval_dst.size() == 0 && bcasts == 1 && expected.size() != 0),
                    $sformatf(
                    "flush of %h: INVAL to %p, %0d BCAST_INVAL, copies were %p",
                    line,
                    inval_dst,
                    bcasts,
                    expected
                    ));
    end else begin
      tb_log::check(inval_dst.size() == 0 && bcasts == 0 && updates == 0, $sformatf(
                    "line %h outside the range got coherence messages", line));
      tb_log::check(holder_count(line) == expected.size(), $sformatf(
                    "line %h outside the range lost copies", line));
    end
  end
  end_checks();
endtask

// Flush while the L1s use lines whose tags equal the way numbers being walked, or only write them
task automatic test_flush_walk_traffic(bit writes_only);
  localparam int unsigned FIRST_SET = 40;
  localparam int unsigned SETS_USED = 8;
  line_list_t pool;
  line_list_t traffic;
  line_data_t image[line_key_t];
  int unsigned waited;
  longint started;
  cfg.l1_drop_permille = 2;
  start(6, 2);
  for (int s = 0; s < SETS_USED; s++)
    for (int t = 0; t < WAYS; t++) pool.push_back(pool_line(FIRST_SET + s, t));

  // Every way of the sets dirty
  foreach (pool[i]) env.l1s[i%6].workload.push_back(store_op(pool[i], i % 4, '1, random_data()));
  run_programs();

  // Traffic on the sets while the walk passes them. Misses to further lines with slow memory keep
  // ways locked, so flush operations wait in the buffer while requests arrive. Flush operations no
  // longer park behind write passes, so the mixed run needs the longer programs to meet them.
  for (int s = 0; s < SETS_USED; s++)
    for (int t = WAYS; t < WAYS + 4; t++) traffic.push_back(pool_line(FIRST_SET + s, t));
  foreach (pool[i]) traffic.push_back(pool[i]);
  cfg.dram_latency_min = 150;
  cfg.dram_latency_max = 200;
  if (writes_only) begin
    // Slow acknowledgments keep the writes' transactions open while the walk passes
    cfg.hop_min = 20;
    cfg.hop_max = 60;
  end
  apb_write(REG_FLUSH_CTRL, 1);
  started = env.now;
`ifndef FEL_GATE_LEVEL
  while (32'(dut.u_flush.set_r) + 8 < FIRST_SET && env.now - started < 20000) wait_cycles(1);
`else
  $fatal(1, "the flush walk is read inside the slice, which a gate-level run cannot");
`endif
  for (int i = 0; i < 6; i++)
    random_program(i, writes_only ? 200 : 400, writes_only ? pool : traffic, writes_only ? 60 : 50,
                   30);
  wait_flush_done(waited, 1);
  $display("MEASURED flush over traffic to the walked sets done %0d cycles after START", waited);
  run_programs();
  $display(
      "MEASURED requests not held behind a flush operation of their set whose way equals their tag: %0d, flush operations held behind a write of their set: %0d cycles, parked on the line in their way: %0d",
      flush_alias_seen, flush_set_held, flush_line_parks);
  if (writes_only) begin
    tb_log::check(flush_set_held != 0, "no flush operation met a write wave of its set");
    tb_log::check(flush_line_parks != 0, "no flush operation parked on the line in its way");
  end else
    tb_log::check(flush_alias_seen != 0,
                  "no request passed a waiting flush operation whose way equals its tag");

  // A second flush with the L1s quiet leaves memory equal to the slice's contents
  cfg.l1_drop_permille = 0;
  foreach (traffic[i]) begin
    tb_op read = readline_op(traffic[i]);
    run_op(probe, read);
    image[traffic[i]] = read.line_value;
  end
  wait_quiet();
  apb_write(REG_FLUSH_CTRL, 1);
  wait_flush_done(waited);
  wait_quiet();
  foreach (traffic[i])
    tb_log::check(env.dram.peek(traffic[i]) == image[traffic[i]], $sformatf(
                  "memory after the flush differs for line %h", traffic[i]));
  end_checks();
endtask

// Flush while the L1s keep reading and writing
task automatic test_flush_under_traffic();
  line_list_t  pool = pool_of_sets(200, 3, 20);
  int unsigned waited;
  cfg.l1_drop_permille = 2;
  start(6, 2);
  for (int i = 0; i < 6; i++) random_program(i, 300, pool, 50, 30);
  wait_cycles(2000);
  apb_write(REG_FLUSH_CTRL, 1);
  wait_flush_done(waited, 1);
  $display("MEASURED flush under traffic done %0d cycles after START", waited);
  run_programs();
  end_checks();
endtask

// Poll FLUSH_BUSY back to back; when it clears, every write must have had its B
task automatic wait_flush_done(output int unsigned waited, input bit traffic = 0);
  bit [31:0] status;
  longint started = env.now;
  apb_read(REG_STATUS, status);
  tb_log::check(status[1], "STATUS.FLUSH_BUSY not set right after START");
  while (status[1] && env.now - started < 100000 && tb_log::errors == 0)
    apb_read(REG_STATUS, status);
  waited = env.now - started;
  tb_log::check(!status[1], $sformatf("flush still busy %0d cycles after START", waited));
  if (!traffic)
    tb_log::check(env.dram.writes.size() == 0 && env.dram.responses.size() == 0, $sformatf(
                  "FLUSH_BUSY cleared with %0d writes and %0d write responses outstanding",
                  env.dram.writes.size(),
                  env.dram.responses.size()
                  ));
endtask
