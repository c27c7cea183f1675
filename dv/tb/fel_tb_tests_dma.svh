// DMA port: burst shapes, refusals, coherence with the L1s and ordering

localparam int unsigned DMA_WAIT_DEFAULT = 20000;

// Refused burst kinds, in the order of the interface's table
localparam int unsigned REFUSE_SLICE = 0;
localparam int unsigned REFUSE_SLICE_AND_SIZE = 1;
localparam int unsigned REFUSE_SIZE = 2;
localparam int unsigned REFUSE_BURST = 3;
localparam int unsigned REFUSE_INCR = 4;
localparam int unsigned REFUSE_INCR_LONG = 5;
localparam int unsigned REFUSE_WRAP_LENGTH = 6;
localparam int unsigned REFUSE_WRAP_ALIGN = 7;
localparam int unsigned REFUSE_WRAP_WIDE = 8;
localparam int unsigned REFUSE_KINDS = 9;

// Shared with forked processes as members, because the open simulator gives each forked process
// its own copy of a task's locals
line_data_t dma_round_data[line_key_t];
int unsigned dma_flag_seen;
int unsigned dma_stale_after_flag;

function automatic tb_dma_burst dma_burst(bit write, addr_t addr, int unsigned beats,
                                          int unsigned size, bit [1:0] kind, int unsigned id);
  tb_dma_burst burst = new();
  burst.write = write;
  burst.addr = addr;
  burst.len = 8'(beats - 1);
  burst.size = 3'(size);
  burst.burst = kind;
  burst.id = id;
  burst.cache = 4'(env.rng.next());
  burst.prot = 3'(env.rng.next());
  burst.qos = 4'(env.rng.next());
  burst.region = 4'(env.rng.next());
  if (write) begin
    for (int i = 0; i < beats; i++) begin
      burst.wdata.push_back(random_data());
      burst.wstrb.push_back('1);
    end
  end
  return burst;
endfunction

function automatic tb_dma_burst dma_line_read(line_key_t line, int unsigned id);
  return dma_burst(0, line_addr(line), BEATS, 4, AXI_BURST_INCR, id);
endfunction

function automatic tb_dma_burst dma_line_write(line_key_t line, int unsigned id);
  return dma_burst(1, line_addr(line), BEATS, 4, AXI_BURST_INCR, id);
endfunction

function automatic void random_strobes(tb_dma_burst burst);
  foreach (burst.wstrb[i]) if (env.rng.chance(50)) burst.wstrb[i] = be_t'(env.rng.next());
endfunction

// A burst that stays in the line: INCR of any fitting length, FIXED of up to 16 beats, or WRAP
function automatic tb_dma_burst random_dma_burst(line_key_t line, bit write, int unsigned id);
  int unsigned size = env.rng.below(5);
  int unsigned bytes = 1 << size;
  int unsigned pick = env.rng.below(100);
  int unsigned offset;
  int unsigned beats;
  bit [1:0] kind;
  tb_dma_burst burst;
  if (pick < 25) begin
    size   = 4;
    kind   = AXI_BURST_INCR;
    offset = 0;
    beats  = BEATS;
  end else if (pick < 60) begin
    kind   = AXI_BURST_INCR;
    offset = env.rng.below(fel_tb_pkg::LINE_BYTES);
    beats  = 1 + env.rng.below((fel_tb_pkg::LINE_BYTES - (offset / bytes) * bytes) / bytes);
  end else if (pick < 75) begin
    kind   = AXI_BURST_FIXED;
    offset = env.rng.below(fel_tb_pkg::LINE_BYTES);
    beats  = 1 + env.rng.below(16);
  end else begin
    int unsigned lengths[$];
    kind = AXI_BURST_WRAP;
    for (int n = 2; n <= 16; n *= 2) if (n * bytes <= fel_tb_pkg::LINE_BYTES) lengths.push_back(n);
    beats  = lengths[env.rng.below(lengths.size())];
    offset = env.rng.below(fel_tb_pkg::LINE_BYTES / bytes) * bytes;
  end
  burst = dma_burst(write, line_addr(line) | addr_t'(offset), beats, size, kind, id);
  burst.lock = env.rng.chance(10);
  if (write) random_strobes(burst);
  return burst;
endfunction

// A burst of one refused kind, and the response the interface's table gives for it
function automatic tb_dma_burst refused_burst(int unsigned kind, line_key_t line, bit write,
                                              int unsigned id, output bit [1:0] expected);
  line_key_t   foreign = make_line(line_tag(line), line_set(line), slice_t'(cfg.slice_id + 1));
  tb_dma_burst burst;
  expected = AXI_RESP_SLVERR;
  case (kind)
    REFUSE_SLICE: begin
      burst = dma_burst(write, line_addr(foreign), BEATS, 4, AXI_BURST_INCR, id);
      expected = AXI_RESP_DECERR;
    end
    REFUSE_SLICE_AND_SIZE: begin
      burst = dma_burst(write, line_addr(foreign), 2, 6, AXI_BURST_INCR, id);
      expected = AXI_RESP_DECERR;
    end
    REFUSE_SIZE: burst = dma_burst(write, line_addr(line), 1, 5, AXI_BURST_INCR, id);
    REFUSE_BURST: burst = dma_burst(write, line_addr(line), BEATS, 4, AXI_BURST_RESERVED, id);
    REFUSE_INCR: burst = dma_burst(write, line_addr(line) | 'h10, BEATS, 4, AXI_BURST_INCR, id);
    REFUSE_INCR_LONG: burst = dma_burst(write, line_addr(line), 256, 0, AXI_BURST_INCR, id);
    REFUSE_WRAP_LENGTH: burst = dma_burst(write, line_addr(line), 3, 4, AXI_BURST_WRAP, id);
    REFUSE_WRAP_ALIGN: burst = dma_burst(write, line_addr(line) | 'h22, 4, 2, AXI_BURST_WRAP, id);
    default: burst = dma_burst(write, line_addr(line), 16, 3, AXI_BURST_WRAP, id);
  endcase
  return burst;
endfunction

task automatic dma_wait(tb_dma_burst burst, int unsigned limit = DMA_WAIT_DEFAULT);
  int unsigned waited = 0;
  while (!burst.done && waited < limit && tb_log::errors == 0) begin
    @(posedge clk);
    waited++;
  end
  if (!burst.done && tb_log::errors == 0)
    tb_log::error(
        $sformatf(
        "%s not answered after %0d cycles:%s", burst.describe(), limit, env.outstanding_summary()));
endtask

task automatic dma_run(tb_dma_burst burst, int unsigned limit = DMA_WAIT_DEFAULT);
  env.dma.submit(burst);
  dma_wait(burst, limit);
endtask

// A whole-line DMA read, checked by the model when it completes
task automatic dma_read_back(line_key_t line, int unsigned id = 0);
  tb_dma_burst read = dma_line_read(line, id);
  dma_run(read);
endtask

task automatic check_dma_err_registers(string when);
  bit [31:0] status;
  apb_expect(REG_DMA_ERR_COUNT, env.ref_model.dma_err_count, {"DMA_ERR_COUNT ", when});
  apb_expect(REG_DMA_ERR_ADDR_LO, env.ref_model.dma_err_addr_lo(), {"DMA_ERR_ADDR_LO ", when});
  apb_expect(REG_DMA_ERR_ADDR_HI, env.ref_model.dma_err_addr_hi(), {"DMA_ERR_ADDR_HI ", when});
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_DMA_ERR] == env.ref_model.dma_err_irq, $sformatf(
                "IRQ_STATUS.DMA_ERR %0d %s, expected %0d",
                status[IRQ_DMA_ERR],
                when,
                env.ref_model.dma_err_irq
                ));
endtask

task automatic dma_err_clear();
  apb_write(REG_DMA_ERR_CLEAR, 1);
  env.ref_model.dma_err_clear();
endtask

// Coherence messages for a line since a point of the log
function automatic void messages_since(int unsigned log_start, line_key_t line,
                                       output int unsigned invals[$], output int unsigned bcasts,
                                       output int unsigned updates, output int unsigned others);
  invals.delete();
  bcasts  = 0;
  updates = 0;
  others  = 0;
  for (int r = log_start; r < env.creq_log.size(); r++) begin
    tb_creq_record record = env.creq_log[r];
    if (record.line != line) continue;
    case (record.op)
      CREQ_INVAL: invals.push_back(record.dst);
      CREQ_BCAST_INVAL: bcasts++;
      CREQ_UPDATE: updates++;
      default: others++;
    endcase
  end
  invals.sort();
endfunction

function automatic bit answered_every(tb_dma_burst bursts[$]);
  foreach (bursts[i]) if (!bursts[i].done) return 0;
  return 1;
endfunction

task automatic dma_wait_all(tb_dma_burst bursts[$], int unsigned limit = DMA_WAIT_DEFAULT);
  foreach (bursts[i]) dma_wait(bursts[i], limit);
endtask

// Every refused kind as a read and a write: its response, no effect on data, copies or memory,
// and the error registers after each, across a clear and for a read and a write refused together
task automatic test_dma_refused();
  line_key_t line = pool_line(40, 1);
  int unsigned log_start;
  int unsigned reads_before;
  int unsigned writes_before;
  int unsigned invals[$];
  int unsigned bcasts;
  int unsigned updates;
  int unsigned others;
  bit [1:0] expected;
  tb_dma_burst read;
  tb_dma_burst write;
  start(3, 4);
  check_dma_err_registers("after reset");
  run_op(0, load_op(line, 0));
  run_op(1, load_op(line, 1));
  wait_quiet();
  log_start = env.creq_log.size();
  reads_before = env.dram.reads_accepted;
  writes_before = env.dram.writes_done;

  for (int kind = 0; kind < REFUSE_KINDS; kind++) begin
    for (int direction = 0; direction < 2; direction++) begin
      tb_dma_burst burst = refused_burst(kind, line, direction, env.rng.below(DMA_IDS), expected);
      tb_log::check(burst.check(cfg.slice_id) == expected, $sformatf(
                    "testbench: burst rules give %0d for refused kind %0d, the table %0d",
                    burst.check(
                        cfg.slice_id
                    ),
                    kind,
                    expected
                    ));
      dma_run(burst);
      wait_quiet();
      check_dma_err_registers($sformatf("after %s", burst.describe()));

      // The clear empties the capture and re-arms it; a write of 0 does nothing
      if (kind == REFUSE_SIZE && direction == 0) begin
        apb_write(REG_DMA_ERR_CLEAR, 0);
        check_dma_err_registers("after writing 0 to DMA_ERR_CLEAR");
        dma_err_clear();
        check_dma_err_registers("after DMA_ERR_CLEAR");
        apb_expect(REG_DMA_ERR_CLEAR, 0, "DMA_ERR_CLEAR read");
      end
    end
  end

  // Read-only registers
  apb_write(REG_DMA_ERR_COUNT, 0, 1);
  apb_write(REG_DMA_ERR_ADDR_LO, 0, 1);
  apb_write(REG_DMA_ERR_ADDR_HI, 0, 1);
  check_dma_err_registers("after writes to the read-only registers");

  // A read and a write refused in one cycle: both counted, the read captured
  dma_err_clear();
  cfg.dma_gap_percent = 0;
  env.dma.ar_paused = 1;
  env.dma.aw_paused = 1;
  read = refused_burst(REFUSE_WRAP_WIDE, line, 0, 5, expected);
  write = refused_burst(REFUSE_SLICE, line, 1, 6, expected);
  env.dma.submit(read);
  env.dma.submit(write);
  wait_cycles(4);
  env.dma.ar_paused = 0;
  env.dma.aw_paused = 0;
  dma_wait(read);
  dma_wait(write);
  wait_quiet();
  tb_log::check(read.addr_cycle == write.addr_cycle, $sformatf(
                "AR taken at cycle %0d and AW at %0d, offered together to an idle port",
                read.addr_cycle,
                write.addr_cycle
                ));
  check_dma_err_registers("after a read and a write refused in one cycle");

  // Interrupt and its clear
  apb_write(REG_IRQ_ENABLE, 1 << IRQ_DMA_ERR);
  wait_cycles(1);
  tb_log::check(o_irq === 1'b1, "o_irq low with IRQ_STATUS.DMA_ERR set and enabled");
  apb_write(REG_IRQ_STATUS, 1 << IRQ_DMA_ERR);
  env.ref_model.dma_err_irq = 0;
  wait_cycles(1);
  tb_log::check(o_irq === 1'b0, "o_irq high after IRQ_STATUS.DMA_ERR was cleared");
  apb_write(REG_IRQ_ENABLE, 0);
  check_dma_err_registers("after the status bit was cleared");

  // No effect on the line, its copies or memory
  messages_since(log_start, line, invals, bcasts, updates, others);
  tb_log::check(invals.size() == 0 && bcasts == 0 && updates == 0 && others == 0, $sformatf(
                "refused bursts sent %0d INVAL, %0d BCAST_INVAL, %0d UPDATE, %0d other messages",
                invals.size(),
                bcasts,
                updates,
                others
                ));
  tb_log::check(env.l1s[0].holds(line) && env.l1s[1].holds(line), $sformatf(
                "copies of %h after refused bursts: L1 %0d %0d, L1 %0d %0d, expected both kept",
                line,
                env.l1s[0].id,
                env.l1s[0].holds(
                    line
                ),
                env.l1s[1].id,
                env.l1s[1].holds(
                    line
                )
                ));
  tb_log::check(env.dram.reads_accepted == reads_before && env.dram.writes_done == writes_before,
                $sformatf(
                "refused bursts made %0d memory reads and %0d writes",
                env.dram.reads_accepted - reads_before,
                env.dram.writes_done - writes_before
                ));
  $display("refused bursts: %0d kinds as reads and writes, %0d refusals answered", REFUSE_KINDS,
           env.dma.refused_done);
  end_checks();
endtask

// Burst shapes: narrow INCR at odd offsets, FIXED with overlapping beats, every WRAP, exclusives,
// W offered long before its AW, and refused bursts keeping their place in the per-ID order. Each
// write is read back whole, and the model checks every read.
task automatic test_dma_bursts();
  line_list_t lines = pool_of_sets(44, 2, 3);
  tb_dma_burst bursts[$];
  tb_dma_burst write;
  bit [1:0] expected;
  start(2, 4);

  // Narrow INCR of every size at every kind of offset
  for (int size = 0; size <= 4; size++) begin
    for (int offset = 0; offset < fel_tb_pkg::LINE_BYTES; offset += 13) begin
      int unsigned bytes = 1 << size;
      int unsigned beats = 1 + env.rng.below(
          (fel_tb_pkg::LINE_BYTES - (offset / bytes) * bytes) / bytes
      );
      line_key_t line = lines[env.rng.below(lines.size())];
      write = dma_burst(1, line_addr(line) | addr_t'(offset), beats, size, AXI_BURST_INCR,
                        env.rng.below(DMA_IDS));
      random_strobes(write);
      dma_run(write);
      dma_read_back(line, env.rng.below(DMA_IDS));
      dma_run(
          dma_burst(
          0, line_addr(line) | addr_t'(offset), beats, size, AXI_BURST_INCR, env.rng.below(DMA_IDS)
          ));
    end
  end

  // FIXED: every beat at one address, the later beat winning
  for (int size = 0; size <= 4; size++) begin
    line_key_t   line = lines[size%lines.size()];
    int unsigned offset = env.rng.below(fel_tb_pkg::LINE_BYTES);
    write = dma_burst(1, line_addr(line) | addr_t'(offset), 16, size, AXI_BURST_FIXED, size);
    random_strobes(write);
    dma_run(write);
    dma_read_back(line);
    dma_run(dma_burst(
            0, line_addr(line) | addr_t'(offset), 1 + env.rng.below(16), size, AXI_BURST_FIXED, size
            ));
  end

  // Every legal WRAP at a random aligned offset
  for (int size = 0; size <= 4; size++) begin
    for (int beats = 2; beats <= 16; beats *= 2) begin
      int unsigned bytes = 1 << size;
      line_key_t   line = lines[env.rng.below(lines.size())];
      int unsigned offset = env.rng.below(fel_tb_pkg::LINE_BYTES / bytes) * bytes;
      if (beats * bytes > fel_tb_pkg::LINE_BYTES) continue;
      write = dma_burst(1, line_addr(line) | addr_t'(offset), beats, size, AXI_BURST_WRAP,
                        env.rng.below(DMA_IDS));
      random_strobes(write);
      dma_run(write);
      dma_read_back(line);
      dma_run(
          dma_burst(
          0, line_addr(line) | addr_t'(offset), beats, size, AXI_BURST_WRAP, env.rng.below(DMA_IDS)
          ));
    end
  end

  // Exclusive accesses are served as normal ones and answered OKAY
  for (int i = 0; i < 4; i++) begin
    tb_dma_burst read;
    write = random_dma_burst(lines[i], 1, 9);
    write.lock = 1;
    read = dma_line_read(lines[i], 9);
    read.lock = 1;
    dma_run(write);
    dma_run(read);
  end

  // W offered long before its AW is taken
  cfg.dma_w_early_percent = 100;
  env.dma.aw_paused = 1;
  write = random_dma_burst(lines[0], 1, 3);
  env.dma.submit(write);
  wait_cycles(40);
  tb_log::check(
      write.w_sent == 0 && drive_q.dma_wvalid === 1'b1, $sformatf(
      "W offered before its AW: %0d beats taken, WVALID %b", write.w_sent, drive_q.dma_wvalid));
  env.dma.aw_paused = 0;
  dma_wait(write);
  dma_read_back(lines[0]);
  cfg.dma_w_early_percent = 30;

  // Refused bursts between accepted ones of one ID keep their place
  bursts.delete();
  for (int i = 0; i < 12; i++) begin
    line_key_t line = lines[i%lines.size()];
    bit direction = i % 2;
    if (i % 3 == 1)
      bursts.push_back(refused_burst(i % REFUSE_KINDS, line, direction, 11, expected));
    else bursts.push_back(random_dma_burst(line, direction, 11));
    env.dma.submit(bursts[i]);
  end
  dma_wait_all(bursts);
  wait_quiet();
  check_dma_err_registers("after refused bursts among accepted ones");
  tb_log::check(env.creq_log.size() == 0, $sformatf(
                "DMA bursts to lines without copies sent %0d coherence messages, expected none",
                env.creq_log.size()
                ));
  $display("burst shapes: %0d DMA reads checked, %0d writes, %0d refusals",
           env.ref_model.dma_reads_checked, env.dma.writes_done, env.dma.refused_done);
  end_checks();
endtask

// D4: a 64-bit master's WRAP of 8 beats at line offset 0x28 fetches the whole line from the
// critical word, on a hit and on a miss, and writes it the same way
task automatic test_dma_wrap_critical();
  addr_t expected_offsets[8] = '{'h28, 'h30, 'h38, 'h00, 'h08, 'h10, 'h18, 'h20};
  line_key_t hit_line = pool_line(50, 1);
  line_key_t miss_line = pool_line(50, 2);
  line_key_t write_line = pool_line(50, 3);
  tb_dma_burst fill;
  tb_dma_burst wrap;
  line_data_t memory;
  start(2, 4);

  // The testbench's address rule against the interface's example
  wrap = dma_burst(0, line_addr(hit_line) | 'h28, 8, 3, AXI_BURST_WRAP, 1);
  tb_log::check(
      wrap.check(cfg.slice_id) == AXI_RESP_OKAY,
      "testbench: burst rules refuse the WRAP of 8 x 8 bytes at 0x28, the interface accepts it");
  for (int i = 0; i < 8; i++)
    tb_log::check(
        wrap.beat_addr(i) == (line_addr(hit_line) | expected_offsets[i]) && wrap.active_lanes(i
        ) == (be_t'(8'hFF) << expected_offsets[i][3:0]), $sformatf(
        "testbench: WRAP beat %0d at %h lanes %h", i, wrap.beat_addr(i), wrap.active_lanes(i)));

  // Hit: the line written whole first, then read by the WRAP
  fill = dma_line_write(hit_line, 1);
  dma_run(fill);
  dma_run(wrap);
  for (int i = 0; i < 8 && wrap.done; i++) begin
    int unsigned offset = expected_offsets[i];
    bit [63:0] want = fill.wdata[offset/16][8*(offset%16)+:64];
    bit [63:0] seen = wrap.rdata[i][8*(offset%16)+:64];
    tb_log::check(seen == want && wrap.rresp[i] == AXI_RESP_OKAY, $sformatf(
                  "WRAP read beat %0d (offset %h): %h RRESP %0d, expected %h OKAY",
                  i,
                  offset,
                  seen,
                  wrap.rresp[i],
                  want
                  ));
  end

  // Miss: the same read of a line not in the slice, against memory's contents
  memory = initial_line(miss_line);
  wrap   = dma_burst(0, line_addr(miss_line) | 'h28, 8, 3, AXI_BURST_WRAP, 2);
  dma_run(wrap);
  for (int i = 0; i < 8 && wrap.done; i++) begin
    int unsigned offset = expected_offsets[i];
    bit [63:0] want = memory[8*offset+:64];
    bit [63:0] seen = wrap.rdata[i][8*(offset%16)+:64];
    tb_log::check(
        seen == want, $sformatf(
        "WRAP read of a missing line, beat %0d (offset %h): %h, expected %h", i, offset, seen, want
        ));
  end
  tb_log::check(reads_of(miss_line) == 1, $sformatf(
                "WRAP read of a missing line made %0d memory reads", reads_of(miss_line)));

  // Write: eight beats land at their wrapped offsets, with copies held
  run_op(0, load_op(write_line, 0));
  run_op(1, load_op(write_line, 5));
  wait_quiet();
  wrap = dma_burst(1, line_addr(write_line) | 'h28, 8, 3, AXI_BURST_WRAP, 3);
  dma_run(wrap);
  begin
    tb_op read = readline_op(write_line);
    run_op(0, read);
    for (int i = 0; i < 8 && read.done; i++) begin
      int unsigned offset = expected_offsets[i];
      bit [63:0] want = wrap.wdata[i][8*(offset%16)+:64];
      bit [63:0] seen = read.line_value[8*offset+:64];
      tb_log::check(
          seen == want, $sformatf(
          "after the WRAP write, offset %h holds %h, expected beat %0d's %h", offset, seen, i, want
          ));
    end
  end
  end_checks();
endtask

// D2: two reads of different ARIDs of one missing line, then a line read as four bursts of one
// beat with four IDs, as four bursts of one ID, as five bursts, and by two L1 reads beside three
// DMA reads: one memory read each
task automatic test_dma_read_merge();
  line_list_t lines = pool_of_sets(52, 1, 5);
  tb_dma_burst bursts[$];
  cfg.dram_latency_min = 300;
  cfg.dram_latency_max = 300;
  cfg.dma_gap_percent  = 0;
  start(2, 4);
  for (int round = 0; round < 5; round++) begin
    line_key_t line = lines[round];
    tb_op loads[$];
    bursts.delete();
    case (round)
      0: begin
        bursts.push_back(dma_line_read(line, 1));
        bursts.push_back(dma_line_read(line, 2));
      end
      1:
      for (int k = 0; k < BEATS; k++)
      bursts.push_back(dma_burst(0, line_addr(line) | addr_t'(16 * k), 1, 4, AXI_BURST_INCR, 4 + k
                       ));
      2:
      for (int k = 0; k < BEATS; k++)
      bursts.push_back(dma_burst(0, line_addr(line) | addr_t'(16 * k), 1, 4, AXI_BURST_INCR, 8));
      3:
      for (int k = 0; k < BEATS + 1; k++)
      bursts.push_back(dma_burst(0, line_addr(line) | addr_t'(12 * k), 1, 2, AXI_BURST_INCR, 9 + k
                       ));
      default: begin
        for (int k = 0; k < 3; k++) bursts.push_back(dma_line_read(line, 14 + k % 2));
        for (int i = 0; i < 2; i++) begin
          loads.push_back(load_op(line, i));
          env.l1s[i].workload.push_back(loads[i]);
        end
      end
    endcase
    foreach (bursts[i]) env.dma.submit(bursts[i]);
    dma_wait_all(bursts);
    foreach (loads[i]) wait_op(loads[i]);
    wait_quiet();
    tb_log::check(reads_of(line) == 1, $sformatf(
                  "%0d DMA reads and %0d L1 reads of missing line %h made %0d memory reads, expected 1",
                  bursts.size(),
                  loads.size(),
                  line,
                  reads_of(
                      line
                  )
                  ));
  end
  end_checks();
endtask

// D3: partial writes of eight AWIDs parked on misses with slow memory, and a stream of line reads
// of present lines with other ARIDs beside them. Every read must finish before the first of the
// parked writes can, which is only after its fill.
task automatic test_dma_parked_writes();
  localparam int unsigned WRITES = 8;
  localparam int unsigned READS = 48;
  line_list_t hot = pool_of_sets(60, 2, 4);
  line_list_t cold = pool_of_sets(61, 2, 4);
  tb_dma_burst writes[$];
  tb_dma_burst reads[$];
  longint first_b = -1;
  longint last_read = -1;
  longint worst = 0;
  cfg.dram_latency_min = 800;
  cfg.dram_latency_max = 800;
  cfg.dma_gap_percent = 0;
  cfg.dma_rready_percent = 100;
  cfg.dma_bready_percent = 100;
  start(2, 4);
  warm_lines(hot);
  for (int i = 0; i < WRITES; i++) begin
    tb_dma_burst write = dma_burst(1, line_addr(cold[i]) | 'h10, 1, 4, AXI_BURST_INCR, 8 + i);
    write.wstrb[0] = 16'h0FF0;
    writes.push_back(write);
    env.dma.submit(write);
  end
  wait_cycles(40);
  for (int i = 0; i < READS; i++) begin
    reads.push_back(dma_line_read(hot[i%hot.size()], i % 4));
    env.dma.submit(reads[i]);
  end
  dma_wait_all(reads, 4000);
  dma_wait_all(writes, 4000);
  foreach (writes[i])
    if (first_b < 0 || writes[i].done_cycle < first_b) first_b = writes[i].done_cycle;
  foreach (reads[i]) begin
    if (reads[i].done_cycle > last_read) last_read = reads[i].done_cycle;
    if (reads[i].done_cycle - reads[i].addr_cycle > worst)
      worst = reads[i].done_cycle - reads[i].addr_cycle;
  end
  $display(
      "MEASURED DMA read hits beside %0d parked partial writes: last read done at %0d, first write B at %0d, worst read %0d cycles",
      WRITES, last_read, first_b, worst);
  tb_log::check(last_read < first_b, $sformatf(
                "DMA read hits finished at cycle %0d, after the first B (%0d) of the writes parked on misses",
                last_read,
                first_b
                ));
  foreach (cold[i]) if (i < WRITES) dma_read_back(cold[i], 1);
  end_checks();
endtask

// D1: the B of a DMA write to a line with copies leaves only after the last cleanup of its
// invalidation: INVAL to every pointer in mode 0 whatever the threshold, one BCAST_INVAL in mode
// 1, never UPDATE. The write is whole, a random burst, or a burst with no strobe set, which still
// removes every copy. Slow L1 answers make an early B visible.
task automatic test_dma_write_invalidates(int unsigned threshold);
  int unsigned counts[5] = '{1, 2, 3, 4, 6};
  start(8, threshold);
  foreach (env.l1s[i]) env.l1s[i].answer_delay = 40 + 25 * i;
  foreach (counts[c]) begin
    for (int variant = 0; variant < 3; variant++) begin
      line_key_t line = pool_line(70 + c, 1 + variant);
      int unsigned sharers = counts[c];
      bit broadcast = sharers > threshold;
      int unsigned holders[$];
      int unsigned invals[$];
      int unsigned bcasts;
      int unsigned updates;
      int unsigned others;
      int unsigned log_start;
      int unsigned answer_start;
      int unsigned cleanups = 0;
      longint last_cleanup = -1;
      tb_dma_burst write;
      for (int s = 0; s < sharers; s++) run_op(s, load_op(line, s % WORDS_PER_LINE));
      wait_quiet();
      foreach (env.l1s[i]) if (env.l1s[i].holds(line)) holders.push_back(env.l1s[i].id);
      holders.sort();
      log_start = env.creq_log.size();
      answer_start = env.answer_log.size();
      if (variant == 0) write = dma_line_write(line, c);
      else write = random_dma_burst(line, 1, c);
      if (variant == 2) foreach (write.wstrb[i]) write.wstrb[i] = '0;
      dma_run(write);
      wait_quiet();
      messages_since(log_start, line, invals, bcasts, updates, others);
      for (int r = answer_start; r < env.answer_log.size(); r++) begin
        tb_answer_record answer = env.answer_log[r];
        if (answer.cleanup && !answer.answer && answer.line == line && answer.cycle < write.done_cycle) begin
          cleanups++;
          if (answer.cycle > last_cleanup) last_cleanup = answer.cycle;
        end
      end
      if (broadcast)
        tb_log::check(bcasts == 1 && invals.size() == 0 && updates == 0 && others == 0, $sformatf(
                      "DMA write to a line of %0d sharers at threshold %0d: %0d BCAST_INVAL, INVAL to %p, %0d UPDATE, %0d other; expected one BCAST_INVAL",
                      sharers,
                      threshold,
                      bcasts,
                      invals,
                      updates,
                      others
                      ));
      else
        tb_log::check(same_ids(invals, holders) && bcasts == 0 && updates == 0 && others == 0,
                      $sformatf(
                      "DMA write to a line of %0d sharers at threshold %0d: INVAL to %p, %0d BCAST_INVAL, %0d UPDATE, %0d other; expected INVAL to %p",
                      sharers,
                      threshold,
                      invals,
                      bcasts,
                      updates,
                      others,
                      holders
                      ));
      tb_log::check(cleanups == holders.size(), $sformatf(
                    "%0d cleanups of line %h before the B of %s, %0d copies were held",
                    cleanups,
                    line,
                    write.describe(),
                    holders.size()
                    ));
      tb_log::check(write.b_valid_cycle > last_cleanup, $sformatf(
                    "B of %s offered at cycle %0d, the last cleanup of its invalidation came at %0d",
                    write.describe(),
                    write.b_valid_cycle,
                    last_cleanup
                    ));
      tb_log::check(holder_count(line) == 0, $sformatf(
                    "%0d copies of %h left after the DMA write", holder_count(line), line));
      run_op(0, load_op(line, 0));
    end
  end

  // A DMA write behind an L1 write's UPDATE: its B also waits for the UPDATE's acks
  begin
    line_key_t line = pool_line(79, 1);
    tb_op store;
    tb_dma_burst write;
    int unsigned answer_start;
    int unsigned log_start;
    longint last_answer = -1;
    longint first_inval = -1;
    longint update_cycle = -1;
    int update_idx = -1;
    run_op(0, load_op(line, 0));
    run_op(1, load_op(line, 1));
    wait_quiet();
    answer_start = env.answer_log.size();
    log_start = env.creq_log.size();
    store = store_op(line, 1, 16'h00F0, random_data());
    env.l1s[2].workload.push_back(store);

    // The DMA write goes in once the store's own coherence message has left, so it is performed
    // second and waits for that transaction
    for (int waited = 0; waited < 2000 && tb_log::errors == 0; waited++) begin
      bit sent = 0;
      for (int r = log_start; r < env.creq_log.size(); r++)
      if (env.creq_log[r].line == line) sent = 1;
      if (sent) break;
      wait_cycles(1);
    end
    write = dma_line_write(line, 2);
    dma_run(write);
    wait_op(store);
    wait_quiet();
    for (int r = log_start; r < env.creq_log.size(); r++) begin
      tb_creq_record record = env.creq_log[r];
      if (record.line != line) continue;
      if (record.op == CREQ_UPDATE && update_cycle < 0) begin
        update_cycle = record.cycle;
        update_idx   = record.idx;
      end
      if (record.op inside {CREQ_INVAL, CREQ_BCAST_INVAL} && first_inval < 0)
        first_inval = record.cycle;
    end
    for (int r = answer_start; r < env.answer_log.size(); r++) begin
      tb_answer_record answer = env.answer_log[r];
      bit ours = answer.cleanup ? (!answer.answer && answer.line == line) :
          (update_cycle >= 0 && update_cycle < first_inval && answer.idx == update_idx);
      if (ours && answer.cycle < write.done_cycle && answer.cycle > last_answer)
        last_answer = answer.cycle;
    end
    if (update_cycle >= 0 && update_cycle < first_inval) cover_dma("DMA write behind an UPDATE");
    if (threshold >= 2)
      tb_log::check(update_cycle >= 0 && update_cycle < first_inval, $sformatf(
                    "store to a line of two sharers at threshold %0d: UPDATE at cycle %0d, the DMA write's invalidation at %0d",
                    threshold,
                    update_cycle,
                    first_inval
                    ));
    tb_log::check(
        first_inval >= 0,
        "DMA write to a line with two copies sent no INVAL or BCAST_INVAL, expected one of them");
    tb_log::check(write.b_valid_cycle > last_answer, $sformatf(
                  "B of %s offered at cycle %0d, before the last answer it waited for at %0d",
                  write.describe(),
                  write.b_valid_cycle,
                  last_answer
                  ));
  end
  end_checks();
endtask

function automatic void cover_dma(string name);
  env.cover_hit(name);
endfunction

// Message passing: a DMA engine writes data lines, then a flag line, with one AWID, while the L1s
// hold the data lines and spin on the flag. An L1 that sees the new flag must then read the new
// data. With a second AWID for the flag there is no order, and only the model's values hold.
// Coherence requests reach the L1s late, and half the readers poll the flag without keeping it,
// so a flag performed ahead of the data's invalidations would be seen beside old copies.
task automatic test_dma_message_passing(bit two_ids);
  localparam int unsigned ROUNDS = 5;
  localparam int unsigned READERS = 12;
  localparam int unsigned SPIN_LIMIT = 3000;
  line_list_t  data_lines = pool_of_sets(90, 1, 4);
  line_key_t   flag_line = pool_line(91, 1);
  tb_dma_burst flag;
  start(READERS, plus_value("THRESHOLD", 2));
  for (int r = 0; r < READERS; r++) env.l1s[r].coherence_delay = 30 + 8 * r;
  flag = dma_burst(1, line_addr(flag_line), 1, 3, AXI_BURST_INCR, 0);
  flag.wdata[0] = '0;
  dma_run(flag);
  dma_flag_seen = 0;
  dma_stale_after_flag = 0;
  for (int round = 1; round <= ROUNDS && tb_log::errors == 0; round++) begin
    tb_dma_burst writes[$];

    // Copies of every data line and of the flag
    for (int r = 0; r < READERS; r++) begin
      foreach (data_lines[d]) env.l1s[r].workload.push_back(load_op(data_lines[d], d));
      env.l1s[r].workload.push_back(load_op(flag_line, 0));
    end
    wait_quiet();

    // Readers spin on the flag, then read every data line
    for (int r = 0; r < READERS; r++) begin
      fork
        automatic int unsigned reader = r;
        automatic int unsigned expect_round = round;
        begin
          bit seen = 0;
          for (int spin = 0; spin < SPIN_LIMIT && !seen && tb_log::errors == 0; spin++) begin
            tb_op poll = (reader % 2 == 0) ? load_op(flag_line, 0) : readline_op(flag_line);
            run_op(reader, poll);
            seen = poll.value == 64'(expect_round);
          end
          if (seen) begin
            dma_flag_seen++;
            foreach (data_lines[d]) begin
              int unsigned word = env.rng.below(WORDS_PER_LINE);
              tb_op read = load_op(data_lines[d], word);
              bit [63:0] want = dma_round_data[data_lines[d]][64*word+:64];
              run_op(reader, read);
              if (read.value != want) begin
                dma_stale_after_flag++;
                if (!two_ids)
                  tb_log::error($sformatf(
                                "L1 %0d saw flag %0d, then read %h word %0d as %h at cycle %0d; the DMA wrote %h before the flag with the same AWID",
                                env.l1s[reader].id,
                                expect_round,
                                data_lines[d],
                                word,
                                read.value,
                                read.done_cycle,
                                want
                                ));
              end
            end
          end
        end
      join_none
    end

    // Data, then the flag, all offered back to back
    wait_cycles(20);
    foreach (data_lines[d]) begin
      tb_dma_burst write = dma_line_write(data_lines[d], 0);
      line_data_t  value;
      foreach (write.wdata[k]) value[128*k+:128] = write.wdata[k];
      dma_round_data[data_lines[d]] = value;
      writes.push_back(write);
      env.dma.submit(write);
    end
    flag = dma_burst(1, line_addr(flag_line), 1, 3, AXI_BURST_INCR, two_ids ? 1 : 0);
    flag.wdata[0] = data_t'(round);
    writes.push_back(flag);
    env.dma.submit(flag);
    wait fork;
    dma_wait_all(writes);
    wait_quiet();
  end
  $display(
      "MEASURED message passing with %s: %0d readers saw a new flag, %0d data reads after it were old",
      two_ids ? "two AWIDs" : "one AWID", dma_flag_seen, dma_stale_after_flag);
  if (two_ids && dma_stale_after_flag != 0)
    env.cover_count["DMA flag of a second AWID seen ahead of its data"] = dma_stale_after_flag;
  tb_log::check(
      dma_flag_seen >= READERS * ROUNDS / 2, $sformatf(
      "only %0d of %0d spinning readers saw their round's flag", dma_flag_seen, READERS * ROUNDS));
  end_checks();
endtask

// DMA bursts of every legal shape and a few refused ones beside L1s on few lines, with the end
// checks of the shared random test and every DMA read checked against the model
task automatic test_dma_random(int unsigned count, int unsigned threshold, int unsigned ops);
  line_list_t pool = pool_of_sets(100, plus_value("SETS", 2), plus_value("TAGS", 5));
  int unsigned bursts = plus_value("BURSTS", 300);
  int unsigned limit = plus_value("DMA_OUT", 12);
  int unsigned gap = plus_value("DMA_GAP", 20);
  int unsigned write_percent = plus_value("DMA_WRITES", 50);
  longint started;
  cfg.l1_drop_permille = 2;
  cfg.dma_rready_percent = plus_value("RREADY", 80);
  cfg.dma_bready_percent = plus_value("BREADY", 80);
  cfg.dram_latency_max = plus_value("DRAM", cfg.dram_latency_max);
  cfg.rresp_error_percent = plus_value("RERR", 0);
  start(count, threshold);
  for (int i = 0; i < count; i++) random_program(i, ops, pool, 40, 30, plus_value("ATOMICS", 0));
  started = env.now;
  fork
    begin
      for (int i = 0; i < bursts && tb_log::errors == 0; i++) begin
        line_key_t line = pool[env.rng.below(pool.size())];
        bit write = env.rng.chance(write_percent);
        int unsigned id = env.rng.below(DMA_IDS);
        tb_dma_burst burst;
        bit [1:0] expected;
        while (env.dma.outstanding() + env.dma.ar_queue.size() + env.dma.aw_queue.size() >= limit &&
               tb_log::errors == 0)
        wait_cycles(1);
        if (env.rng.chance(4))
          burst = refused_burst(env.rng.below(REFUSE_KINDS), line, write, id, expected);
        else burst = random_dma_burst(line, write, id);
        env.dma.submit(burst);
        wait_cycles(env.rng.below(gap));
      end
    end
  join_none
  wait fork;
  run_programs();
  $display("MEASURED %0d L1s and DMA, threshold %0d: %0d operations and %0d bursts in %0d cycles",
           count, threshold, count * ops, bursts, env.now - started);
  $display(
      "DMA: %0d reads checked (%0d SLVERR beats), %0d writes, %0d refusals, %0d R beats, %0d W beats",
      env.ref_model.dma_reads_checked, env.dma.slverr_beats, env.dma.writes_done,
      env.dma.refused_done, env.dma.r_beats, env.dma.w_beats);
  env.print_histogram();
  check_dma_err_registers("after random traffic");
  end_checks();
endtask

// A DMA read leaves copies, directory and reservations alone; a DMA write clears reservations
task automatic test_dma_copies_and_reservations();
  line_key_t line = pool_line(110, 1);
  int unsigned log_start;
  int unsigned invals[$];
  int unsigned bcasts;
  int unsigned updates;
  int unsigned others;
  int unsigned holders[$];
  tb_op ll;
  tb_op sc;
  start(4, 4);
  run_op(0, load_op(line, 0));
  run_op(1, load_op(line, 1));
  wait_quiet();

  // Reads of every shape beside two copies send nothing to the L1s
  log_start = env.creq_log.size();
  for (int i = 0; i < 8; i++) dma_run(random_dma_burst(line, 0, i));
  wait_quiet();
  messages_since(log_start, line, invals, bcasts, updates, others);
  tb_log::check(invals.size() == 0 && bcasts == 0 && updates == 0 && others == 0, $sformatf(
                "DMA reads of a line with copies sent %0d INVAL, %0d BCAST_INVAL, %0d UPDATE, %0d other",
                invals.size(),
                bcasts,
                updates,
                others
                ));
  tb_log::check(env.l1s[0].holds(line) && env.l1s[1].holds(line), $sformatf(
                "copies of %h after DMA reads: L1 %0d %0d, L1 %0d %0d, expected both kept",
                line,
                env.l1s[0].id,
                env.l1s[0].holds(
                    line
                ),
                env.l1s[1].id,
                env.l1s[1].holds(
                    line
                )
                ));

  // The directory still names exactly the two copies: a store updates those two
  log_start = env.creq_log.size();
  run_op(2, store_op(line, 2, 16'h00FF, random_data()));
  wait_quiet();
  foreach (env.creq_log[r])
    if (r >= log_start && env.creq_log[r].line == line && env.creq_log[r].op == CREQ_UPDATE)
      holders.push_back(env.creq_log[r].dst);
  holders.sort();
  tb_log::check(same_ids(holders, '{env.l1s[0].id, env.l1s[1].id}), $sformatf(
                "store after DMA reads sent UPDATE to %p, copies held by L1s %0d and %0d",
                holders,
                env.l1s[0].id,
                env.l1s[1].id
                ));

  // LL, DMA read, SC: the reservation holds
  ll = atomic_op(OP_LL, line, 8, 1, AMO_SWAP, 0);
  run_op(3, ll);
  dma_read_back(line, 4);
  sc = atomic_op(OP_SC, line, 8, 1, AMO_SWAP, 64'h5C5C_0001);
  run_op(3, sc);
  tb_log::check(sc.value[0] == 0,
                "SC failed after an LL and a DMA read of its line, expected success");

  // LL, DMA write of other bytes of the line, SC: the reservation is gone
  ll = atomic_op(OP_LL, line, 8, 1, AMO_SWAP, 0);
  run_op(3, ll);
  begin
    tb_dma_burst write = dma_burst(1, line_addr(line) | 'h30, 1, 4, AXI_BURST_INCR, 5);
    dma_run(write);
  end
  sc = atomic_op(OP_SC, line, 8, 1, AMO_SWAP, 64'h5C5C_0002);
  run_op(3, sc);
  tb_log::check(
      sc.value[0] == 1,
      "SC answered success after a DMA write to its line between it and its LL, expected failure");
  end_checks();
endtask

// A write of every byte of a line that is not in the slice installs it without a memory read,
// whatever its shape; a partial write of a missing line fetches it first
task automatic test_dma_full_write_install();
  line_list_t lines = pool_of_sets(112, 2, 4);
  tb_dma_burst writes[$];
  start(2, 4);
  writes.push_back(dma_line_write(lines[0], 1));
  writes.push_back(dma_burst(1, line_addr(lines[1]) | 'h20, BEATS, 4, AXI_BURST_WRAP, 2));
  writes.push_back(dma_burst(1, line_addr(lines[2]), 64, 0, AXI_BURST_INCR, 3));
  writes.push_back(dma_burst(1, line_addr(lines[3]), 8, 3, AXI_BURST_INCR, 4));
  writes.push_back(dma_burst(1, line_addr(lines[4]) | 'h08, 8, 3, AXI_BURST_WRAP, 5));
  foreach (writes[i]) dma_run(writes[i]);
  wait_quiet();
  for (int i = 0; i < 5; i++) begin
    tb_log::check(reads_of(lines[i]) == 0, $sformatf(
                  "%s, which enables every byte of a missing line, made %0d memory reads",
                  writes[i].describe(),
                  reads_of(
                      lines[i]
                  )
                  ));
    dma_read_back(lines[i], 6);
  end

  // Partial writes of a missing line, one with a strobe missing from a full line
  writes.delete();
  writes.push_back(dma_line_write(lines[5], 7));
  writes[0].wstrb[2] = 16'hFFFE;
  writes.push_back(dma_burst(1, line_addr(lines[6]) | 'h10, 1, 4, AXI_BURST_INCR, 8));
  foreach (writes[i]) dma_run(writes[i]);
  wait_quiet();
  for (int i = 0; i < 2; i++) begin
    tb_log::check(reads_of(lines[5+i]) == 1, $sformatf(
                  "%s, a partial write of a missing line, made %0d memory reads, expected 1",
                  writes[i].describe(),
                  reads_of(
                      lines[5+i]
                  )
                  ));
    dma_read_back(lines[5+i], 6);
  end

  // Copies held by L1s of a line written whole and then evicted and read again
  run_op(0, load_op(lines[0], 3));
  run_op(1, load_op(lines[0], 4));
  dma_run(dma_line_write(lines[0], 1));
  run_op(0, load_op(lines[0], 3));
  end_checks();
endtask

// A DMA read takes its line at one point, so a burst never mixes two writes. Whole-line writes of
// four AWIDs carry their serial in every word, and reads of four ARIDs, whole or wrapped from a
// random word, must find one serial in all eight words.
task automatic test_dma_read_atomic();
  localparam int unsigned ROUNDS = 60;
  line_list_t lines = pool_of_sets(116, 1, 2);
  tb_dma_burst reads[$];
  tb_dma_burst writes[$];
  int unsigned mixed = 0;
  start(2, 4);
  foreach (lines[i]) begin
    tb_dma_burst write = dma_line_write(lines[i], 0);
    for (int b = 0; b < BEATS; b++)
    write.wdata[b] = {32'(write.serial), 32'(b), 32'(write.serial), 32'(b)};
    dma_run(write);
  end
  for (int round = 0; round < ROUNDS && tb_log::errors == 0; round++) begin
    for (int k = 0; k < 4; k++) begin
      line_key_t   line = lines[env.rng.below(lines.size())];
      tb_dma_burst write = dma_line_write(line, k);
      tb_dma_burst read;
      for (int b = 0; b < BEATS; b++)
      write.wdata[b] = {32'(write.serial), 32'(2 * b + 1), 32'(write.serial), 32'(2 * b)};
      if (env.rng.chance(50)) read = dma_line_read(line, 4 + k);
      else
        read = dma_burst(
            0,
            line_addr(
                line
            ) | addr_t'(8 * env.rng.below(
                WORDS_PER_LINE
            )),
            8,
            3,
            AXI_BURST_WRAP,
            4 + k
        );
      writes.push_back(write);
      env.dma.submit(write);
      reads.push_back(read);
      env.dma.submit(read);
    end
    wait_cycles(env.rng.below(30));
  end
  dma_wait_all(writes);
  dma_wait_all(reads);
  wait_quiet();
  foreach (reads[i]) begin
    bit [31:0] serial;
    bit [31:0] words  [WORDS_PER_LINE];
    for (int j = 0; j < reads[i].beats(); j++) begin
      addr_t a = reads[i].beat_addr(j);
      for (int w = 0; w < WORDS_PER_BEAT; w++) words[2*a[5:4]+w] = reads[i].rdata[j][64*w+32+:32];
    end
    serial = words[0];
    foreach (words[w]) begin
      if (words[w] != serial) begin
        mixed++;
        tb_log::error($sformatf("%s mixes two writes: word serials %p", reads[i].describe(), words
                      ));
        break;
      end
    end
  end
  $display("whole-line reads: %0d checked against %0d concurrent writes, %0d mixed", reads.size(),
           writes.size(), mixed);
  end_checks();
endtask

// RREADY and BREADY held low stall the DMA port alone: the L1s finish random programs on the same
// lines while every DMA buffer line waits to answer, and the bursts complete once released. More
// bursts are offered than the buffers hold, and the port takes exactly as many as it has lines.
task automatic test_dma_backpressure_isolation();
  line_list_t pool = pool_of_sets(118, 2, 4);
  tb_dma_burst bursts[$];
  int unsigned waited = 0;
  int unsigned owed;
  int unsigned reads_taken = 0;
  int unsigned writes_taken = 0;
  cfg.dma_rready_percent = 0;
  cfg.dma_bready_percent = 0;
  start(8, 2);
  for (int i = 0; i < 52; i++) begin
    bursts.push_back(random_dma_burst(pool[env.rng.below(pool.size())], i % 4 == 0, i % DMA_IDS));
    env.dma.submit(bursts[i]);
  end
  wait_cycles(400);
  for (int i = 0; i < 8; i++) random_program(i, 150, pool, 40, 30);
  while (waited < 200000 && tb_log::errors == 0) begin
    bit busy = 0;
    foreach (env.l1s[i]) if (!env.l1s[i].idle()) busy = 1;
    if (!busy) break;
    wait_cycles(1);
    waited++;
  end
  owed = env.dma.outstanding();
  $display("MEASURED L1 programs done in %0d cycles with DMA R and B held, %0d bursts owed",
           waited, owed);
  tb_log::check(waited < 200000,
                "L1 programs not finished after 200000 cycles with the DMA port held, expected them to finish");
  tb_log::check(owed != 0 && env.dma.reads_done == 0 && env.dma.writes_done == 0, $sformatf(
                "DMA port not held as intended: %0d bursts owed, %0d reads and %0d writes answered",
                owed,
                env.dma.reads_done,
                env.dma.writes_done
                ));
  foreach (bursts[i]) begin
    if (bursts[i].addr_cycle < 0) continue;
    if (bursts[i].write) writes_taken++;
    else reads_taken++;
  end
  tb_log::check(reads_taken == DMA_RBUF_N && writes_taken == DMA_WBUF_N, $sformatf(
                "with R and B held the port took %0d of 39 ARs and %0d of 13 AWs, expected %0d and %0d",
                reads_taken,
                writes_taken,
                DMA_RBUF_N,
                DMA_WBUF_N
                ));
  cfg.dma_rready_percent = 100;
  cfg.dma_bready_percent = 100;
  dma_wait_all(bursts);
  end_checks();
endtask

// Range flush under DMA traffic outside the range. The range's lines are written by DMA, whole and
// in part, and read by L1s, and every burst to them is answered before START. At FLUSH_DONE
// memory holds the model's image of every line of the range and no L1 holds a copy.
bit dma_flush_stop;
int unsigned dma_flush_bursts;

task automatic test_dma_flush_range();
  line_list_t in_range;
  line_list_t out_of_range = pool_of_sets(130, 3, 4);
  tb_dma_burst writes[$];
  int unsigned waited;
  for (int s = 0; s < 6; s++) begin
    in_range.push_back(pool_line(140 + 9 * s, 1));
    in_range.push_back(pool_line(140 + 9 * s, 2));
  end
  start(6, 2);
  foreach (in_range[i]) begin
    tb_dma_burst write = (i % 2 == 0) ? dma_line_write(
        in_range[i], i % 4
    ) : random_dma_burst(
        in_range[i], 1, i % 4
    );
    writes.push_back(write);
    env.dma.submit(write);
  end
  dma_wait_all(writes);
  foreach (in_range[i]) if (i % 3 == 0) run_op(i % 6, load_op(in_range[i], i % WORDS_PER_LINE));
  wait_quiet();

  // Traffic out_of_range the range from the DMA port and the L1s, then the flush of tags 1 and 2
  for (int i = 0; i < 6; i++) random_program(i, 150, out_of_range, 40, 30);
  dma_flush_stop   = 0;
  dma_flush_bursts = 0;
  fork
    while (!dma_flush_stop && tb_log::errors == 0) begin
      tb_dma_burst burst;
      burst = random_dma_burst(
          out_of_range[env.rng.below(
              out_of_range.size()
          )],
          env.rng.chance(
              50
          ),
          env.rng.below(
              DMA_IDS)
      );
      if (env.dma.outstanding() < 8) begin
        env.dma.submit(burst);
        dma_flush_bursts++;
      end
      wait_cycles(1 + env.rng.below(12));
    end
  join_none
  wait_cycles(300);
  write_flush_range(line_addr(make_line(1, 0, 0)), line_addr(make_line(2, SETS - 1, '1)));
  apb_write(REG_FLUSH_CTRL, 3);
  wait_flush_done(waited, 1);
  check_flushed("DMA-written line of the range at FLUSH_DONE", in_range);
  dma_flush_stop = 1;
  wait fork;
  $display("MEASURED range flush beside DMA traffic: done %0d cycles after START, %0d bursts sent",
           waited, dma_flush_bursts);
  run_programs();
  check_not_cached(in_range);
  end_checks();
endtask
