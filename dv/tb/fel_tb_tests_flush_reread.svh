// Reads of a line whose write-back is still waiting for its B when a flush ends

// The line is dirty outside the range (tag 5) and is evicted by misses just after START. Its B
// is held back past the end of the walk (about 4,100 cycles after START), so that the flush ends
// while the write-back still waits. Mode 0 flushes an empty range (base above limit), mode 1 the
// range of tags 0 to 3 with some dirty lines in it, and mode 2 the whole slice, which must wait
// for that B.
localparam int unsigned REREAD_SET = 40;
localparam int unsigned REREAD_TAG = 5;
localparam int unsigned REREAD_RANGE_TAGS = 4;
localparam int unsigned REREAD_RANGE_LINES = 8;
localparam int unsigned REREAD_PRESSURE = 24;
localparam int unsigned REREAD_PRESSURE_TAG = 16;
localparam longint REREAD_B_DELAY = 10000;

function automatic tb_axi_write awaiting_b(line_key_t line);
  foreach (env.dram.responses[i]) begin
    if (env.dram.responses[i].line == line) return env.dram.responses[i];
  end
  return null;
endfunction

task automatic test_flush_reread(int unsigned mode);
  line_key_t line;
  addr_t low = line_addr(pool_line(0, 0));
  addr_t high = line_addr(pool_line(SETS - 1, REREAD_RANGE_TAGS - 1));
  line_list_t in_range;
  line_list_t both;
  tb_op loads[$];
  tb_op read;
  tb_axi_write write;
  longint started;
  longint done_at;
  longint issued;
  longint refetch;
  int unsigned waited;
  bit in_flight_at_read;
  start(6, 4);
  line = pool_line(REREAD_SET, REREAD_TAG);

  // Dirty lines: ours with a copy, and for mode 1 some of the range
  run_op(0, random_store(line, 20));
  run_op(1, load_op(line, 0));
  if (mode == 1)
    for (int i = 0; i < REREAD_RANGE_LINES; i++) in_range.push_back(pool_line(16 + 24 * i, i % 4));
  foreach (in_range[i]) env.l1s[i%5].workload.push_back(random_store(in_range[i], 20));
  run_programs();
  env.dram.write_delay[line] = REREAD_B_DELAY;

  if (mode == 0) write_flush_range(high, low);
  else if (mode == 1) write_flush_range(low, high);
  apb_write(REG_IRQ_STATUS, '1);
  apb_write(REG_FLUSH_CTRL, mode == 2 ? 32'h1 : 32'h3);
  started = env.apb_write_cycle;

  // Evict the line with misses to its set
  for (int i = 0; i < REREAD_PRESSURE; i++) begin
    loads.push_back(load_op(pool_line(REREAD_SET, REREAD_PRESSURE_TAG + i), 0));
    env.l1s[i%5].workload.push_back(loads[i]);
  end
  foreach (loads[i]) wait_op(loads[i]);
  write = awaiting_b(line);
  while (write == null && env.now - started < REREAD_B_DELAY && tb_log::errors == 0) begin
    @(posedge clk);
    write = awaiting_b(line);
  end
  tb_log::check(write != null, $sformatf(
                "no write-back of line %h with its W beats taken %0d cycles after START",
                line,
                env.now - started
                ));
  if (tb_log::errors != 0) return;

  wait_flush_done(waited, mode != 2);
  done_at = env.now;
  if (tb_log::errors != 0) return;

  // Read it back while the B may still be outstanding
  in_flight_at_read = write.b_cycle < 0;
  read = readline_op(line);
  issued = env.now;
  run_op(probe, read);
  tb_log::check(read.done, $sformatf("read of line %h issued at %0d not answered", line, issued));
  if (tb_log::errors != 0) return;
  refetch = first_ar_of(line, issued);
  $display(
      "MEASURED flush reread (mode %0d): write-back of line %h AW %0d and B %0d cycles after START, FLUSH_DONE seen %0d, read answered %0d cycles after it, AR %0d",
      mode, line, write.aw_cycle - started, write.b_cycle - started, done_at - started,
      read.done_cycle - issued, refetch < 0 ? -1 : refetch - started);

  // The situation: a write-back that began after START
  tb_log::check(
      write.aw_cycle > started, $sformatf(
      "write-back of line %h issued at %0d, before START at %0d", line, write.aw_cycle, started));

  // Only the whole flush waits for it
  if (mode == 2)
    tb_log::check(write.b_cycle >= 0 && write.b_cycle < done_at, $sformatf(
                  "FLUSH_DONE seen at %0d before the B of line %h in range (B %0d)",
                  done_at,
                  line,
                  write.b_cycle
                  ));
  else
    tb_log::check(in_flight_at_read, $sformatf(
                  "FLUSH_DONE seen at %0d after the B at %0d of line %h outside the range",
                  done_at,
                  write.b_cycle,
                  line
                  ));

  // The data of the read, and the line in memory after the B
  void'(env.ref_model.check_line(
      "read after FLUSH_DONE", line, read.line_value, read.line_poison, env.now
  ));
  tb_log::check(
      refetch < 0 || refetch > write.b_cycle, $sformatf(
      "AR of line %h at %0d before its write-back's B at %0d", line, refetch, write.b_cycle));
  wait_quiet();
  both = in_range;
  both.push_back(line);
  check_flushed("memory after the B", both);
  check_not_cached(in_range);
  end_checks();
endtask
