// Smoke, reset, registers and request errors

// A read miss, a write to the shared line, a read hit from another L1
task automatic test_smoke();
  line_key_t line = pool_line(3, 1);
  tb_op first_read;
  tb_op write;
  tb_op second_read;
  int unsigned reads_before;
  int unsigned log_start;
  start(2, 4);

  first_read = load_op(line, 2);
  run_op(0, first_read);
  tb_log::check(env.dram.reads_done == 1, $sformatf(
                "read miss made %0d memory reads, expected 1", env.dram.reads_done));
  $display("MEASURED read miss: %0d cycles from issue",
           first_read.done_cycle - first_read.issue_cycle);

  log_start = env.creq_log.size();
  write = store_op(line, 0, 16'h0FF0, random_data());
  run_op(1, write);
  tb_log::check(
      env.creq_log.size() == log_start + 1 && env.creq_log[log_start].op == CREQ_UPDATE &&
                env.creq_log[log_start].dst == env.l1s[0].id,
      $sformatf(
      "write to a line held by one L1 sent %0d coherence messages, expected one UPDATE",
      env.creq_log.size() - log_start
      ));

  reads_before = env.dram.reads_done;
  second_read  = load_op(line, 0);
  run_op(1, second_read);
  tb_log::check(env.dram.reads_done == reads_before, "read of a resident line went to memory");
  $display("MEASURED read hit: first beat %0d cycles after acceptance", env.last_first_beat);
  env.ref_model.process_checks(1);
  tb_log::check(second_read.value[63:32] == write.data[0][63:32], $sformatf(
                "read after the write's ack returned %h, written bytes %h",
                second_read.value,
                write.data[0][63:32]
                ));
  end_checks();
endtask

// Reset rules: quiet ports, STATUS.READY, every port used in the first cycle after the clear
task automatic test_reset_clear();
  bit [31:0] status;
  cack_flit_t ack = '0;
  clnup_flit_t cleanup = '0;
  tb_op read;
  longint released;
  build_l1s(2);
  @(posedge clk);
  rst_n <= 0;
  wait_cycles(12);
  read = load_op(pool_line(5, 1), 0);
  env.l1s[0].workload.push_back(read);
  ack.src = env.l1s[1].id;
  ack.idx = 7;
  cleanup.src = env.l1s[1].id;
  cleanup.line = pool_line(5, 2);
  rst_n <= 1;
  released = env.now + 1;

  // APB answers during the clear
  apb_read(REG_STATUS, status);
  tb_log::check(status[0] == 0, "STATUS.READY set during the array clear");
  apb_expect(REG_ID, ID_VALUE, "ID during the array clear");
  env.l1s[1].cack_out.push(ack, env.now);
  env.l1s[1].clnup_out.push(cleanup, env.now);
  wait_ready();
  $display(
      "MEASURED array clear: ports ready %0d cycles after reset, first request accepted after %0d",
      env.ready_cycle - released, env.first_accept - released);
  tb_log::check(env.ready_cycle - released <= SETS + 16, $sformatf(
                "array clear took %0d cycles, expected 256 plus a few", env.ready_cycle - released
                ));
  tb_log::check(env.first_accept == env.ready_cycle, $sformatf(
                "request offered since reset accepted at %0d, ports ready at %0d",
                env.first_accept,
                env.ready_cycle
                ));
  wait_op(read);
  apb_read(REG_STATUS, status);
  tb_log::check(status[0] == 1, "STATUS.READY clear after the array clear");
  wait_quiet();
  tb_log::check(env.acks_in == 1 && env.cleanups_in == 1, $sformatf(
                "%0d acks and %0d cleanups taken, 1 and 1 offered", env.acks_in, env.cleanups_in));
  configure(4);
  end_checks(1, 2);
endtask

// Reset in mid-traffic, then traffic from the first cycle after reset
task automatic test_reset_mid_traffic();
  line_list_t pool = pool_of_sets(9, 2, 20);
  bit [31:0] status;
  longint released;
  cfg.l1_drop_permille = 2;
  start(4, 2);
  for (int i = 0; i < 4; i++) random_program(i, 300, pool, 40, 30);
  wait_cycles(1500);
  tb_log::check(!env.quiet(), "traffic already finished before the reset");
  $display("reset at cycle %0d with %0d requests owed", env.now, env.requests.size());

  @(posedge clk);
  rst_n <= 0;
  wait_cycles(3);
  rst_n <= 1;
  released = env.now + 1;
  apb_read(REG_STATUS, status);
  tb_log::check(status[0] == 0, "STATUS.ready set during the array clear");
  wait_ready();
  $display(
      "MEASURED ports ready %0d cycles after reset, first request accepted %0d cycles after reset",
      env.ready_cycle - released, env.first_accept - released);
  tb_log::check(env.first_accept == env.ready_cycle, $sformatf(
                "request held since reset accepted at %0d, ports ready at %0d",
                env.first_accept,
                env.ready_cycle
                ));
  apb_expect(REG_THRESHOLD, THRESHOLD_RESET, "THRESHOLD after reset");
  apb_expect(REG_PROTO_ERR_COUNT, 0, "PROTO_ERR_COUNT after reset");
  configure(2);
  run_programs();
  end_checks();
endtask

// Register reset values, access rules and the interrupt
task automatic test_apb_registers();
  bit [31:0] data;
  build_l1s(1);
  reset_slice();
  apb_expect(REG_ID, ID_VALUE, "ID");
  apb_expect(REG_SLICE, 32'(cfg.slice_id), "SLICE");
  apb_expect(REG_THRESHOLD, THRESHOLD_RESET, "THRESHOLD reset");
  apb_expect(REG_L1_PRESENT, L1_COUNT, "L1_PRESENT reset");
  apb_expect(REG_STATUS, 32'h1, "STATUS after the array clear");
  apb_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS reset");
  apb_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE reset");
  apb_expect(REG_PROTO_ERR_COUNT, 0, "PROTO_ERR_COUNT reset");
  apb_expect(REG_FLUSH_CTRL, 0, "FLUSH_CTRL reset");
  apb_expect(REG_ECC_CORR_COUNT, 0, "ECC_CORR_COUNT reset");
  apb_expect(REG_ECC_UNCORR_COUNT, 0, "ECC_UNCORR_COUNT reset");
  apb_expect(REG_AXI_RERR_COUNT, 0, "AXI_RERR_COUNT reset");
  apb_expect(REG_AXI_BERR_COUNT, 0, "AXI_BERR_COUNT reset");
  apb_expect(REG_DIR_PARITY_COUNT, 0, "DIR_PARITY_COUNT reset");
  apb_expect(REG_EPOCH, 0, "EPOCH reset");

  // Threshold range
  for (int value = 1; value <= 4; value++) begin
    apb_write(REG_THRESHOLD, value);
    apb_expect(REG_THRESHOLD, value, "THRESHOLD write");
  end
  apb_write(REG_THRESHOLD, 0, 1);
  apb_expect(REG_THRESHOLD, 4, "THRESHOLD after writing 0");
  apb_write(REG_THRESHOLD, 5, 1);
  apb_expect(REG_THRESHOLD, 4, "THRESHOLD after writing 5");
  apb_write(REG_THRESHOLD, 2);
  apb_write(REG_THRESHOLD, 7, 1);
  apb_expect(REG_THRESHOLD, 2, "THRESHOLD after writing 7");
  apb_write(REG_L1_PRESENT, 2);
  apb_expect(REG_L1_PRESENT, 2, "L1_PRESENT write");
  apb_write(REG_L1_PRESENT, 0, 1);
  apb_write(REG_L1_PRESENT, L1_COUNT + 1, 1);
  apb_expect(REG_L1_PRESENT, 2, "L1_PRESENT after out-of-range writes");
  apb_write(REG_L1_PRESENT, L1_COUNT);
  apb_expect(REG_L1_PRESENT, L1_COUNT, "L1_PRESENT at its maximum");
  apb_expect(REG_ECC_CLEAR, 0, "ECC_CLEAR read");
  apb_write(REG_FLUSH_BASE_LO, 32'hFFFF_FFFF);
  apb_expect(REG_FLUSH_BASE_LO, 32'hFFFF_FFC0, "FLUSH_BASE_LO with its low bits reading 0");
  apb_write(REG_FLUSH_BASE_HI, 32'hFFFF_FFFF);
  apb_expect(REG_FLUSH_BASE_HI, 32'h0000_00FF, "FLUSH_BASE_HI");
  apb_write(REG_FLUSH_BASE_LO, 0);
  apb_write(REG_FLUSH_BASE_HI, 0);

  // Read-only and unmapped
  apb_write(REG_ID, 32'h1234, 1);
  apb_expect(REG_ID, ID_VALUE, "ID after a write");
  apb_write(REG_PROTO_ERR_COUNT, 5, 1);
  apb_write(12'h200, 1, 1);
  begin
    bit error;
    apb_access(0, 12'h204, 0, data, error);
    tb_log::check(error && data == 0, $sformatf(
                  "read of unmapped 0x204: PSLVERR %0d data %h", error, data));
  end

  // A stray ack and a stray cleanup are protocol errors
  apb_write(REG_IRQ_ENABLE, 1 << IRQ_PROTO_ERR);
  apb_expect(REG_IRQ_ENABLE, 1 << IRQ_PROTO_ERR, "IRQ_ENABLE");
  tb_log::check(o_irq === 1'b0, "o_irq set with no status bit");
  begin
    cack_flit_t  ack = '0;
    clnup_flit_t cleanup = '0;
    ack.src = env.l1s[0].id;
    ack.idx = 3;
    env.l1s[0].cack_out.push(ack, env.now + 1);
    wait_quiet();
    apb_expect(REG_PROTO_ERR_COUNT, 1, "PROTO_ERR_COUNT after a stray ack");
    cleanup.src  = env.l1s[0].id;
    cleanup.line = pool_line(4, 9);
    env.l1s[0].clnup_out.push(cleanup, env.now + 1);
    wait_quiet();
    apb_expect(REG_PROTO_ERR_COUNT, 2, "PROTO_ERR_COUNT after a stray cleanup");
  end
  apb_read(REG_IRQ_STATUS, data);
  tb_log::check(data[IRQ_PROTO_ERR] == 1, "IRQ_STATUS.PROTO_ERR not set by a protocol error");
  tb_log::check(o_irq === 1'b1, "o_irq not raised by an enabled status bit");
  apb_write(REG_IRQ_STATUS, 1 << IRQ_PROTO_ERR);
  apb_read(REG_IRQ_STATUS, data);
  tb_log::check(data[IRQ_PROTO_ERR] == 0, "IRQ_STATUS.PROTO_ERR not cleared by writing 1");
  wait_cycles(2);
  tb_log::check(o_irq === 1'b0, "o_irq still high after the status bit was cleared");
  apb_expect(REG_PROTO_ERR_COUNT, 2, "PROTO_ERR_COUNT after the status clear");
  apb_write(REG_IRQ_STATUS, 0);
  apb_write(REG_IRQ_ENABLE, 0);
  $display("registers: reset values, threshold range, PSLVERR and W1C checked");
endtask

// Malformed requests are answered with an error and change nothing
task automatic test_request_errors();
  line_key_t line = pool_line(11, 2);
  line_key_t other_slice = make_line(tag_t'(2), set_t'(11), cfg.slice_id + 1);
  tb_op op;
  int unsigned reads_before;
  int unsigned log_start;
  start(2, 4);
  run_op(0, load_op(line, 0));
  wait_quiet();
  reads_before = env.dram.reads_done;
  log_start = env.creq_log.size();

  // Wrong slice, one and two flits
  op = new(OP_RAW);
  op.raw[0] = '0;
  op.raw[0].op = DREQ_RD;
  op.raw[0].addr = line_addr(other_slice);
  op.raw[0].last = 1;
  op.raw_parts = 1;
  run_op(1, op);
  expect_error(op, ERR_SLICE, "RD to another slice");

  op = new(OP_RAW);
  op.raw[0] = '0;
  op.raw[0].op = DREQ_WR;
  op.raw[0].addr = line_addr(other_slice);
  op.raw[0].be = '1;
  op.raw[0].data = '1;
  op.raw[1] = op.raw[0];
  op.raw[1].beat = 1;
  op.raw[1].last = 1;
  op.raw_parts = 2;
  run_op(1, op);
  expect_error(op, ERR_SLICE, "two-flit WR to another slice");

  // Misaligned atomics
  for (int k = 0; k < 4; k++) begin
    dreq_op_e kinds[4] = '{DREQ_LL, DREQ_SC, DREQ_CAS, DREQ_AMO};
    for (int size64 = 0; size64 < 2; size64++) begin
      op = new(OP_RAW);
      op.raw[0] = '0;
      op.raw[0].op = kinds[k];
      op.raw[0].amo = AMO_ADD;
      op.raw[0].size64 = size64;
      op.raw[0].addr = line_addr(line) | addr_t'(size64 ? 4 : 2);
      op.raw[0].last = 1;
      op.raw_parts = 1;
      run_op(1, op);
      expect_error(op, ERR_ALIGN, $sformatf(
                   "%s size64=%0d at offset %0d", kinds[k].name(), size64, size64 ? 4 : 2));
    end
  end

  // Bad opcodes
  for (int code = 6; code < 8; code++) begin
    op = new(OP_RAW);
    op.raw[0] = '0;
    op.raw[0].op = dreq_op_e'(code);
    op.raw[0].addr = line_addr(line);
    op.raw[0].last = 1;
    op.raw_parts = 1;
    run_op(1, op);
    expect_error(op, ERR_OPCODE, $sformatf("opcode %0d", code));
  end
  // Precedence: opcode before slice before alignment
  op = new(OP_RAW);
  op.raw[0] = '0;
  op.raw[0].op = dreq_op_e'(7);
  op.raw[0].addr = line_addr(other_slice) | addr_t'(3);
  op.raw[0].last = 1;
  op.raw_parts = 1;
  run_op(1, op);
  expect_error(op, ERR_OPCODE, "opcode 7 to another slice");
  op = new(OP_RAW);
  op.raw[0] = '0;
  op.raw[0].op = DREQ_CAS;
  op.raw[0].size64 = 1;
  op.raw[0].addr = line_addr(other_slice) | addr_t'(4);
  op.raw[0].last = 1;
  op.raw_parts = 1;
  run_op(1, op);
  expect_error(op, ERR_SLICE, "misaligned CAS to another slice");

  op = new(OP_RAW);
  op.raw[0] = '0;
  op.raw[0].op = DREQ_AMO;
  op.raw[0].amo = amo_op_e'(9);
  op.raw[0].size64 = 1;
  op.raw[0].addr = line_addr(line);
  op.raw[0].last = 1;
  op.raw_parts = 1;
  run_op(1, op);
  expect_error(op, ERR_OPCODE, "AMO code 9");

  wait_quiet();
  tb_log::check(env.dram.reads_done == reads_before, "an erroneous request read memory");
  tb_log::check(env.creq_log.size() == log_start, "an erroneous request sent coherence messages");
  tb_log::check(env.l1s[0].holds(line), "an erroneous request removed a copy");
  end_checks();
endtask

task automatic expect_error(tb_op op, drsp_err_e code, string what);
  tb_log::check(op.rsp_op == DRSP_ERROR && op.err == code, $sformatf(
                "%s answered %s with code %s, expected DRSP_ERROR %s",
                what,
                op.rsp_op.name(),
                op.err.name(),
                code.name()
                ));
endtask

// Stray acks and cleanups between bursts of traffic: counted, dropped, traffic goes on
task automatic test_protocol_errors();
  line_list_t  pool = pool_of_sets(12, 2, 10);
  int unsigned strays = 0;
  start(4, 2);
  for (int round = 0; round < 5; round++) begin
    cack_flit_t  ack = '0;
    clnup_flit_t cleanup = '0;
    for (int i = 0; i < 4; i++) random_program(i, 40, pool, 40, 20);

    // A cleanup for a line never cached is an error whatever is open
    wait_cycles(100);
    cleanup.src  = env.l1s[round%4].id;
    cleanup.line = pool_line(13, 1 + round);
    env.l1s[round%4].clnup_out.push(cleanup, env.now + 1);
    strays++;
    run_programs();

    // An ack is only surely stray while no transaction is open
    ack.src = env.l1s[probe].id;
    ack.idx = ctab_idx_t'(3 * round);
    env.l1s[probe].cack_out.push(ack, env.now + 1);
    strays++;
    wait_quiet();
  end
  $display("MEASURED protocol errors: %0d stray answers offered", strays);
  end_checks(1, strays);
endtask
