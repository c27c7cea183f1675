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

// Reads steered at flush operations that wait in the buffer: for each one, a steering L1 without
// an entry for the line whose tag equals the operation's way reads it, again every ALIAS_REASK
// cycles while the operation still waits. The steering L1s run nothing else and drop each line
// after reading it, so the read leaves at once. The waiting operations are read inside the slice. Kept as members because each
// forked process gets its own copy of a task's locals.
localparam int unsigned FLUSH_ALIAS_MIN = 20;
localparam int unsigned ALIAS_REASK = 12;
localparam int unsigned ALIAS_ASKS_MAX = 16;
bit alias_steer_stop;
int unsigned alias_reads_steered;

task automatic steer_alias_reads(int unsigned first_set, int unsigned sets, int unsigned first_l1,
                                 int unsigned l1s);
`ifndef FEL_GATE_LEVEL
  longint asked_at[int];
  int unsigned asks[int];
  int unsigned next_l1 = 0;
  while (!alias_steer_stop && tb_log::errors == 0) begin
    @(posedge clk);
    for (int i = 0; i < WAIT_N; i++) begin
      int unsigned set;
      int unsigned way;
      int key;
      line_key_t line;
      if (dut.u_ingress.u_wait.state_r[i] == 0 || dut.u_ingress.u_wait.kind_r[i] != OPK_FLUSH)
        continue;
      set = line_set(dut.u_ingress.u_wait.req_r[i].line);
      way = 32'(dut.u_ingress.u_wait.maint_way_r[i]);
      key = set * WAYS + way;
      if (set < first_set || set >= first_set + sets) continue;
      if (asks.exists(key) && (asks[key] >= ALIAS_ASKS_MAX || env.now - asked_at[key] < ALIAS_REASK))
        continue;
      line = pool_line(set, way);
      for (int k = 0; k < l1s; k++) begin
        int unsigned l1 = first_l1 + (next_l1 + k) % l1s;
        if (!env.l1s[l1].lines.exists(line)) begin
          env.l1s[l1].workload.push_front(readline_op(line));
          asked_at[key] = env.now;
          asks[key] = asks.exists(key) ? asks[key] + 1 : 1;
          alias_reads_steered++;
          next_l1 = l1 - first_l1 + 1;
          break;
        end
      end
    end
  end
`else
  $fatal(1, "%s reads inside the slice, which a gate-level run cannot", "steer_alias_reads");
`endif
endtask

// A flush operation passes through the buffer in two or three cycles unless it parks, so the walk
// is met by open transactions. As the walker enters the set before each held set, the slow L1
// reads the held lines of that set, and as it enters the held set the writer L1 writes them. The
// slow L1 acknowledges after ALIAS_ACK_DELAY cycles, so the flush operations of their ways park
// on them while the steered reads arrive.
localparam int unsigned ALIAS_ACK_DELAY = 800;

task automatic open_slow_transactions(line_list_t held, int unsigned sharer, int unsigned writer);
`ifndef FEL_GATE_LEVEL
  int unsigned sets[$];
  foreach (held[i]) if (!(int'(line_set(held[i])) inside {sets})) sets.push_back(line_set(held[i]));
  foreach (sets[k]) begin
    while (32'(dut.u_flush.set_r) + 1 < sets[k] && !alias_steer_stop && tb_log::errors == 0)
      @(posedge clk);
    foreach (held[i])
      if (line_set(held[i]) == sets[k]) env.l1s[sharer].workload.push_back(load_op(held[i], 0));
    while (32'(dut.u_flush.set_r) < sets[k] && !alias_steer_stop && tb_log::errors == 0)
      @(posedge clk);
    foreach (held[i])
      if (line_set(held[i]) == sets[k])
        env.l1s[writer].workload.push_back(store_op(held[i], 0, 16'h00F0, random_data()));
  end
`else
  $fatal(1, "%s reads inside the slice, which a gate-level run cannot", "open_slow_transactions");
`endif
endtask

// Flush while the L1s use lines whose tags equal the way numbers being walked, or only write them
task automatic test_flush_walk_traffic(bit writes_only);
  // L1s 0 to 5 run the programs; the mixed run adds the slow sharer, its writer and the L1s of
  // the steered reads. A steered read to a parked line waits as long as the line, and its L1
  // cannot send a second one, so several L1s take turns.
  localparam int unsigned SLOW_L1 = 6;
  localparam int unsigned WRITER_L1 = 7;
  localparam int unsigned STEER_L1 = 8;
  localparam int unsigned STEER_L1S = 6;
  line_list_t held;
  localparam int unsigned FIRST_SET = 40;
  localparam int unsigned SETS_USED = 8;
  line_list_t pool;
  line_list_t traffic;
  line_data_t image[line_key_t];
  int unsigned waited;
  longint started;
  cfg.l1_drop_permille = 2;
  if (!writes_only) cfg.store_buffer_depth = 8;
  start(writes_only ? 6 : STEER_L1 + STEER_L1S, 2);
  for (int s = 0; s < SETS_USED; s++)
    for (int t = 0; t < WAYS; t++) pool.push_back(pool_line(FIRST_SET + s, t));

  // Every way of the sets dirty
  foreach (pool[i]) env.l1s[i%6].workload.push_back(store_op(pool[i], i % 4, '1, random_data()));
  run_programs();
  if (!writes_only) begin
    for (int s = 1; s < SETS_USED; s++)
      for (int t = 1; t < WAYS; t += 3) held.push_back(pool_line(FIRST_SET + s, t));
    env.l1s[SLOW_L1].capacity = held.size() + 2;
    env.l1s[SLOW_L1].answer_delay = ALIAS_ACK_DELAY;
  end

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
  alias_steer_stop = 0;
  if (!writes_only)
    fork
      steer_alias_reads(FIRST_SET, SETS_USED, STEER_L1, STEER_L1S);
      open_slow_transactions(held, SLOW_L1, WRITER_L1);
    join_none
  wait_flush_done(waited, 1);
  alias_steer_stop = 1;
  $display("MEASURED flush over traffic to the walked sets done %0d cycles after START", waited);
  run_programs();
  $display(
      "MEASURED requests not held behind a flush operation of their set whose way equals their tag: %0d (%0d reads steered at them), flush operations held behind a write of their set: %0d cycles, parked on the line in their way: %0d",
      flush_alias_seen, alias_reads_steered, flush_set_held, flush_line_parks);
  if (writes_only) begin
    tb_log::check(flush_set_held != 0, "no flush operation met a write wave of its set");
    tb_log::check(flush_line_parks != 0, "no flush operation parked on the line in its way");
  end else
    tb_log::check(flush_alias_seen >= FLUSH_ALIAS_MIN, $sformatf(
                  "%0d requests passed a waiting flush operation whose way equals their tag, expected at least %0d",
                  flush_alias_seen, FLUSH_ALIAS_MIN));

  // A second flush with the L1s quiet leaves memory equal to the slice's contents
  cfg.l1_drop_permille = 0;
  foreach (env.l1s[i]) env.l1s[i].answer_delay = 0;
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

// Misses to the flushed set that try to starve a range flush. The flush operations of the set are
// read inside the slice (wait-buffer slots and the P2 register), the fills of the set in the tag
// array, and the read bursts at the AXI port. Kept as members because each forked process gets its
// own copy of a task's locals.
bit starve_stop;
longint starve_stream_end;
longint starve_entry[int];
longint starve_first_p2[int];
int unsigned starve_way[int];
int unsigned starve_done_way[$];
longint starve_done_entry[$];
longint starve_done_exit[$];
longint starve_done_p2[$];
int unsigned starve_fill_way[$];
line_key_t starve_fill_line[$];
longint starve_fill_cycle[$];

// The stream stops once the walker has passed the set and no flush operation of the set is left
// in the slice. With the wait buffer full of the stream's misses the walk takes a slot only after
// the 32 cycles of maintenance patience, so running the stream over the other 4,000 flush
// operations would only make the test long.
task automatic feed_starve_stream(int unsigned set, int unsigned l1s, int unsigned tags);
`ifndef FEL_GATE_LEVEL
  int unsigned calm = 0;
  while (!starve_stop && tb_log::errors == 0) begin
    if (32'(dut.u_flush.set_r) > set && starve_entry.size() == 0) calm++;
    else calm = 0;
    if (calm == 16) begin
      starve_stream_end = env.now;
      break;
    end
    for (int i = 0; i < l1s; i++)
      if (env.l1s[i].workload.size() < 4)
        env.l1s[i].workload.push_back(load_op(pool_line(set, WAYS + env.rng.below(tags)),
                                              env.rng.below(WORDS_PER_LINE)));
    @(posedge clk);
  end
`else
  $fatal(1, "%s reads inside the slice, which a gate-level run cannot", "feed_starve_stream");
`endif
endtask

// Fills of the set are seen in the tag array: a way that turns valid, or changes its tag
task automatic watch_set_flush_ops(int unsigned set);
`ifndef FEL_GATE_LEVEL
  tag_entry_t seen[WAYS];
  for (int w = 0; w < WAYS; w++) seen[w] = backdoor_tag(set_t'(set), way_t'(w));
  while (!starve_stop && tb_log::errors == 0) begin
    @(posedge clk);
    for (int w = 0; w < WAYS; w++) begin
      tag_entry_t now_entry = backdoor_tag(set_t'(set), way_t'(w));
      if (now_entry.valid === 1'b1 && (seen[w].valid !== 1'b1 || seen[w].tag !== now_entry.tag))
      begin
        starve_fill_way.push_back(w);
        starve_fill_line.push_back(make_line(now_entry.tag, set_t'(set), cfg.slice_id));
        starve_fill_cycle.push_back(env.now);
      end
      seen[w] = now_entry;
    end
    for (int i = 0; i < WAIT_N; i++) begin
      bit held = dut.u_ingress.u_wait.state_r[i] != 0 && dut.u_ingress.u_wait.kind_r[i] == OPK_FLUSH
          && line_set(dut.u_ingress.u_wait.req_r[i].line) == set;
      int unsigned way = 32'(dut.u_ingress.u_wait.maint_way_r[i]);
      if (starve_entry.exists(i) && (!held || starve_way[i] != way)) begin
        starve_done_way.push_back(starve_way[i]);
        starve_done_entry.push_back(starve_entry[i]);
        starve_done_exit.push_back(env.now);
        starve_done_p2.push_back(starve_first_p2.exists(i) ? starve_first_p2[i] : -1);
        starve_entry.delete(i);
        starve_first_p2.delete(i);
      end
      if (held && !starve_entry.exists(i)) begin
        starve_entry[i] = env.now;
        starve_way[i] = way;
      end
    end
    if (dut.u_pipe.p2_valid_r && dut.u_pipe.p2_r.op.kind == OPK_FLUSH && dut.u_pipe.p2_r.op.has_slot &&
        line_set(dut.u_pipe.p2_r.op.req.line) == set) begin
      int slot = int'(dut.u_pipe.p2_r.op.slot);
      if (starve_entry.exists(slot) && !starve_first_p2.exists(slot))
        starve_first_p2[slot] = env.now;
    end
  end
`else
  $fatal(1, "%s reads inside the slice, which a gate-level run cannot", "watch_set_flush_ops");
`endif
endtask

// AR cycle of the burst that brought a line in by a cycle, -1 when none did
function automatic longint fill_ar(line_key_t line, longint cycle);
  longint ar = -1;
  foreach (env.dram.bursts[b])
    if (env.dram.bursts[b].line == line && env.dram.bursts[b].last_cycle >= 0 &&
        env.dram.bursts[b].last_cycle <= cycle)
      ar = env.dram.bursts[b].ar_cycle;
  return ar;
endfunction

// The interface document bounds each flush operation: no miss that enters the pipeline while the
// operation is in the slice chooses its way, so it waits for at most the one fill of a miss that
// reserved the way before it entered. A fill of the way while the operation is in the slice whose
// AR came after the operation entered breaks that rule. The operation enters P0 two cycles before
// its first P2 pass (read inside the slice), and with AR always ready a miss's AR is accepted
// four cycles after its own P0, so a miss that entered no later than the operation has its AR by
// the operation's first P2 plus 2. ENTRY_SLACK adds three cycles for the sampling of the two
// monitors. We also require that the operation leaves within FILL_SLACK cycles of the last beat
// of the latest read burst of the set accepted before it entered, which covers that one fill, the
// victim's invalidation and the operation's own pass.
localparam longint STARVE_FILL_SLACK = 400;
localparam longint STARVE_ENTRY_SLACK = 5;
localparam longint STARVE_FLUSH_LIMIT = 60000;

// Latest last beat of the set's read bursts accepted by a cycle; a burst still open counts as now
function automatic longint set_fills_by(int unsigned set, longint cycle);
  longint latest = -1;
  foreach (env.dram.bursts[b]) begin
    longint last;
    if (line_set(env.dram.bursts[b].line) != set || env.dram.bursts[b].ar_cycle > cycle) continue;
    last = env.dram.bursts[b].last_cycle < 0 ? env.now : env.dram.bursts[b].last_cycle;
    if (last > latest) latest = last;
  end
  return latest;
endfunction

task automatic test_flush_starve_set();
`ifndef FEL_GATE_LEVEL
  localparam int unsigned SET = 4;
  localparam int unsigned STREAM_L1S = 12;
  localparam int unsigned STREAM_TAGS = 64;
  line_list_t range_lines;
  addr_t base;
  addr_t limit;
  bit [31:0] status;
  longint started;
  longint finished_at;
  int unsigned late = 0;
  int unsigned taken = 0;
  int unsigned most_taken = 0;
  longint worst_wait = 0;
  longint worst_excess = -STARVE_FILL_SLACK;
  int unsigned worst_way = 0;
  cfg.dram_latency_min = 100;
  cfg.dram_latency_max = 150;
  cfg.axi_ready_percent = 100;
  start(STREAM_L1S, 4);

  // The range is tags 0 to 15 of the set; every line dirty, every third one with a copy
  for (int t = 0; t < WAYS; t++) range_lines.push_back(pool_line(SET, t));
  foreach (range_lines[i])
    env.l1s[i%STREAM_L1S].workload.push_back(random_store(range_lines[i], 30));
  run_programs();
  foreach (range_lines[i])
    if (i % 3 == 0) env.l1s[(i+5)%STREAM_L1S].workload.push_back(load_op(range_lines[i], 0));
  run_programs();
  base  = line_addr(range_lines[0]);
  limit = line_addr(range_lines[WAYS-1]);
  apb_write(REG_FLUSH_BASE_LO, base[31:0]);
  apb_write(REG_FLUSH_BASE_HI, 32'(base[39:32]));
  apb_write(REG_FLUSH_LIMIT_LO, limit[31:0]);
  apb_write(REG_FLUSH_LIMIT_HI, 32'(limit[39:32]));

  // Traffic to the range has stopped. The stream reads tags above 15 of the same set, which lie
  // outside the range, and runs until FLUSH_DONE.
  starve_stop = 0;
  starve_stream_end = -1;
  fork
    feed_starve_stream(SET, STREAM_L1S, STREAM_TAGS);
    watch_set_flush_ops(SET);
  join_none
  wait_cycles(400);
  apb_write(REG_FLUSH_CTRL, 3);
  started = env.now;
  apb_read(REG_STATUS, status);
  tb_log::check(status[1], "STATUS.FLUSH_BUSY not set right after START");
  while (status[1] && env.now - started < STARVE_FLUSH_LIMIT && tb_log::errors == 0)
    apb_read(REG_STATUS, status);
  finished_at = env.now;

  // At FLUSH_DONE, with the stream still running: memory equals the reference image in range and
  // the slice holds no line of the range
  if (!status[1]) begin
    foreach (range_lines[i]) begin
      way_t way;
      void'(env.ref_model.check_line("memory at FLUSH_DONE", range_lines[i],
                                     env.dram.peek(range_lines[i]),
                                     env.dram.peek_poison(range_lines[i]), env.now));
      tb_log::check(!backdoor_find(range_lines[i], way), $sformatf(
                    "line %h of the range still in the slice at FLUSH_DONE", range_lines[i]));
      tb_log::check(holder_count(range_lines[i]) == 0, $sformatf(
                    "line %h of the range still held by %0d L1s at FLUSH_DONE", range_lines[i],
                    holder_count(range_lines[i])));
    end
  end

  // Each flush operation of the set against its bound; one still waiting ends now
  foreach (starve_entry[i]) begin
    starve_done_way.push_back(starve_way[i]);
    starve_done_entry.push_back(starve_entry[i]);
    starve_done_exit.push_back(env.now);
    starve_done_p2.push_back(starve_first_p2.exists(i) ? starve_first_p2[i] : -1);
  end
  foreach (starve_done_way[k]) begin
    longint entry = starve_done_p2[k] >= 0 ? starve_done_p2[k] : starve_done_entry[k];
    longint fills = set_fills_by(SET, entry + STARVE_ENTRY_SLACK);
    longint bound = (fills > entry ? fills : entry) + STARVE_FILL_SLACK;
    int unsigned later_fills = 0;
    if (starve_done_exit[k] - entry > worst_wait) begin
      worst_wait = starve_done_exit[k] - entry;
      worst_way  = starve_done_way[k];
    end
    if (starve_done_exit[k] - bound > worst_excess) worst_excess = starve_done_exit[k] - bound;
    if (starve_done_exit[k] > bound) late++;
    foreach (starve_fill_way[f]) begin
      if (starve_fill_way[f] != starve_done_way[k] || starve_fill_cycle[f] <= entry ||
          starve_fill_cycle[f] > starve_done_exit[k])
        continue;
      if (fill_ar(starve_fill_line[f], starve_fill_cycle[f]) > entry + STARVE_ENTRY_SLACK) begin
        later_fills++;
        if (env.trace)
          $display("%0d fill of line %h into way %0d, AR %0d, flush operation in since %0d",
                   starve_fill_cycle[f], starve_fill_line[f], starve_fill_way[f],
                   fill_ar(starve_fill_line[f], starve_fill_cycle[f]), entry);
      end
    end
    if (later_fills != 0) taken++;
    if (later_fills > most_taken) most_taken = later_fills;
  end
  $display(
      "MEASURED flush of a range under misses to its set: %s %0d cycles after START (stream %s, walker at set %0d), %0d flush operations of the set, longest wait %0d cycles (way %0d), %0d past their time bound (worst by %0d cycles), %0d with their way filled by a later miss (up to %0d fills), %0d fills of the set seen",
      string'(status[1] ? "still busy" : "done"), finished_at - started,
      starve_stream_end < 0 ? "still running" : $sformatf("stopped %0d cycles after START",
                                                        starve_stream_end - started),
      dut.u_flush.set_r, starve_done_way.size(), worst_wait, worst_way, late, worst_excess, taken,
      most_taken, starve_fill_way.size());
  tb_log::check(!status[1], $sformatf(
                "range flush still busy %0d cycles after START while misses to set %0d continue",
                finished_at - started, SET));
  tb_log::check(starve_done_way.size() >= WAYS, $sformatf(
                "%0d flush operations of set %0d seen waiting in the slice, expected %0d",
                starve_done_way.size(), SET, WAYS));
  tb_log::check(taken == 0, $sformatf(
                "%0d flush operations of set %0d saw their way filled by a miss accepted after they entered (up to %0d such fills)",
                taken, SET, most_taken));
  tb_log::check(late == 0, $sformatf(
                "%0d flush operations of set %0d waited past the last fill of a miss accepted before them (by up to %0d cycles beyond %0d)",
                late, SET, worst_excess, STARVE_FILL_SLACK));
  starve_stop = 1;
  run_programs();
  end_checks();
`else
  $fatal(1, "%s reads inside the slice, which a gate-level run cannot", "test_flush_starve_set");
`endif
endtask

// A range flush of one line races a direct request to it, while a holder drops the line. Rounds
// vary the request (write, read, AMO) and its offset from the cycle the walk reaches the line's
// way. In two rounds of three the holder drops the line as the flush's INVAL to it leaves the
// slice, so its plain cleanup crosses the INVAL; in the others it drops at a random offset too.
// Every answer is judged by the reference model, and a last flush with the L1s quiet must leave
// memory equal to its image.
task automatic test_flush_request_race();
`ifndef FEL_GATE_LEVEL
  localparam int unsigned ROUNDS = 24;
  localparam int unsigned RACE_MIN_CROSSINGS = 8;
  int unsigned crossings_before;
  int unsigned ahead = 0;
  int unsigned waited;
  line_list_t lines;
  cfg.hop_min = 1;
  cfg.hop_max = 4;
  start(4, 4);
  crossings_before = env.covered("cleanup crossing an INVAL");
  for (int round = 0; round < ROUNDS; round++) begin
    line_key_t line = pool_line(3 + (round % 4) * 5, 1 + round);
    int offset = int'(env.rng.below(20)) - 16;
    int drop_offset = int'(env.rng.below(20)) - 16;
    bit drop_at_inval = (round % 3) != 2;
    int unsigned log_start;
    longint reached;
    bit dropped = 0;
    bit sent = 0;
    way_t way;
    tb_op request;
    lines.push_back(line);

    // Two copies, then a flush of that line alone
    run_op(0, store_op(line, round % 4, 16'h0FF0, random_data()));
    run_op(1, load_op(line, 0));
    run_op(2, load_op(line, 1));
    wait_quiet();
    if (!backdoor_find(line, way)) begin
      tb_log::error($sformatf("round %0d: line %h not in the slice before its flush", round, line));
      break;
    end
    apb_write(REG_FLUSH_BASE_LO, line_addr(line));
    apb_write(REG_FLUSH_BASE_HI, 32'(line_addr(line) >> 32));
    apb_write(REG_FLUSH_LIMIT_LO, line_addr(line));
    apb_write(REG_FLUSH_LIMIT_HI, 32'(line_addr(line) >> 32));
    log_start = env.creq_log.size();
    apb_write(REG_FLUSH_CTRL, 3);

    // With the slice idle the walk takes one operation a cycle, so the line's way comes about
    // way cycles after the walker enters its set (read inside the slice)
    while (32'(dut.u_flush.set_r) < line_set(line) && tb_log::errors == 0) @(posedge clk);
    reached = env.now;
    case ((round / 2) % 3)
      0: request = store_op(line, (round / 3) % 4, '1, random_data());
      1: request = load_op(line, round % 8);
      default: request = atomic_op(OP_AMO, line, 8 * (round % 8), 1, AMO_ADD, 64'(round + 1));
    endcase
    while ((!sent || !dropped) && env.now - reached < 400 && tb_log::errors == 0) begin
      if (!sent && env.now - reached >= int'(way) + offset) begin
        env.l1s[3].workload.push_back(request);
        sent = 1;
      end
      if (!dropped && !drop_at_inval && env.now - reached >= int'(way) + drop_offset) dropped = 1;
      for (int r = log_start; r < env.creq_log.size() && !dropped; r++)
        if (env.creq_log[r].line == line && env.creq_log[r].op == CREQ_INVAL &&
            env.creq_log[r].dst == env.l1s[1].id)
          dropped = 1;
      if (dropped && env.l1s[1].holds(line)) env.l1s[1].drop_line(line);
      @(posedge clk);
    end
    tb_log::check(sent, $sformatf("round %0d: the request was never sent", round));
    wait_flush_done(waited, 1);
    for (int r = log_start; r < env.creq_log.size(); r++)
      if (env.creq_log[r].line == line && env.creq_log[r].op == CREQ_UPDATE) begin
        ahead++;
        break;
      end
    wait_op(request);
    wait_quiet();
  end
  $display(
      "MEASURED flush and request race: %0d rounds, %0d cleanups crossed an INVAL, %0d writes or AMOs performed ahead of the eviction",
      ROUNDS, env.covered("cleanup crossing an INVAL") - crossings_before, ahead);
  tb_log::check(env.covered("cleanup crossing an INVAL") - crossings_before >= RACE_MIN_CROSSINGS,
                $sformatf("%0d cleanups crossed an INVAL in %0d rounds, expected at least %0d",
                          env.covered("cleanup crossing an INVAL") - crossings_before, ROUNDS,
                          RACE_MIN_CROSSINGS));

  // A whole flush with the L1s quiet: memory equals the reference image of every line
  apb_write(REG_FLUSH_CTRL, 1);
  wait_flush_done(waited);
  wait_quiet();
  foreach (lines[i])
    void'(env.ref_model.check_line("memory after the last flush", lines[i],
                                   env.dram.peek(lines[i]), env.dram.peek_poison(lines[i]),
                                   env.now));
  end_checks();
`else
  $fatal(1, "%s reads inside the slice, which a gate-level run cannot", "test_flush_request_race");
`endif
endtask

// A miss sent just ahead of the flush walk into a set whose ways all hold lines outside the
// range, so that its fill replaces one of them while the flush operation of that way is in the
// slice. Rounds alternate a miss line inside the range and one outside it, and every other pair
// of rounds writes instead of reading. The P2 passes of the miss and of the flush operations,
// their wait-buffer slots and the fill (tag array) are read inside the slice. Kept as members
// because each forked process gets its own copy of a task's locals.
// The aim takes the victim way from the round before, and the victim often moves, so only about
// one aimed miss in eight lands directly ahead. We run 64 rounds, three sets apart, to meet both
// kinds of miss line a few times on every seed.
localparam int unsigned AHEAD_ROUNDS = 64;
localparam int unsigned AHEAD_RANGE_TAGS = 4;
localparam int unsigned AHEAD_RESIDENT_TAG = 16;
localparam int unsigned AHEAD_OUT_TAG = 40;
localparam int unsigned AHEAD_MISS_L1 = 5;
localparam int unsigned AHEAD_WALK_LIMIT = 20000;

// A miss is ahead of the flush operation of the way it fills when its first P2 pass comes before
// the operation's and issued its read (with AR always ready the AR is seen three cycles after
// that P2). It is directly ahead when the two passes are at most three cycles apart, so they
// overlap in the pipeline.
localparam int AHEAD_AR_AFTER_P2 = 3;
localparam int AHEAD_DIRECT_MAX = 3;
bit ahead_stop;
longint ahead_walk_before;
longint ahead_miss_p2;
longint ahead_fill_cycle;
int ahead_fill_way;
longint ahead_op_p2[WAYS];
longint ahead_op_entry[WAYS];
longint ahead_op_exit[WAYS];

task automatic watch_miss_ahead(line_key_t line);
  set_t set = line_set(line);
  ahead_miss_p2 = -1;
  ahead_fill_cycle = -1;
  ahead_fill_way = -1;
  foreach (ahead_op_p2[w]) begin
    ahead_op_p2[w] = -1;
    ahead_op_entry[w] = -1;
    ahead_op_exit[w] = -1;
  end
  while (!ahead_stop && tb_log::errors == 0) begin
    way_t way;
    set_t p2_set;
    line_key_t p2_line;
    @(posedge clk);
    for (int w = 0; w < WAYS; w++) begin
      if (!flush_op_waiting(set, way_t'(w))) continue;
      if (ahead_op_entry[w] < 0) ahead_op_entry[w] = env.now;
      ahead_op_exit[w] = env.now;
    end
    if (p2_flush(p2_set, way)) begin
      if (p2_set + 1 == set && ahead_walk_before < 0) ahead_walk_before = env.now;
      if (p2_set == set && ahead_op_p2[way] < 0) ahead_op_p2[way] = env.now;
    end
    if (ahead_miss_p2 < 0 && p2_request(p2_line) && p2_line == line) ahead_miss_p2 = env.now;
    if (ahead_fill_cycle < 0 && backdoor_find(line, way)) begin
      ahead_fill_cycle = env.now;
      ahead_fill_way   = way;
    end
  end
endtask

// Valid lines of the range anywhere in the tag array, but for one that may stay
function automatic int unsigned range_lines_cached(line_key_t allowed, bit allow);
  int unsigned found = 0;
  for (int s = 0; s < SETS; s++)
    for (int w = 0; w < WAYS; w++) begin
      tag_entry_t entry = backdoor_tag(set_t'(s), way_t'(w));
      if (entry.valid !== 1'b1 || entry.tag >= AHEAD_RANGE_TAGS) continue;
      if (!(allow && s == line_set(allowed) && entry.tag == line_tag(allowed))) found++;
    end
  return found;
endfunction

task automatic test_flush_miss_ahead();
`ifndef FEL_GATE_LEVEL
  addr_t base = line_addr(pool_line(0, 0));
  addr_t limit = line_addr(pool_line(SETS - 1, AHEAD_RANGE_TAGS - 1));
  int unsigned direct[2] = '{0, 0};
  int unsigned ahead_of[2] = '{0, 0};
  int unsigned earlier[2] = '{0, 0};
  int unsigned behind[2] = '{0, 0};
  int unsigned refetched = 0;
  int unsigned waited;

  // Timing of the last round: the victim way, the cycles from sending the miss to its P2, and
  // those from the first P2 of a flush operation of the set before to the P2 of the flush
  // operation of a way, less 16 for that set and the way number
  int predicted_way = 0;
  int lead = 8;
  int op_lag = 0;
  cfg.dram_latency_min = 40;
  cfg.dram_latency_max = 90;
  cfg.hop_min = 1;
  cfg.hop_max = 1;
  cfg.source_gap_percent = 0;
  cfg.core_issue_percent = 100;
  cfg.axi_ready_percent = 100;
  start(6, 2);
  apb_write(REG_FLUSH_BASE_LO, base[31:0]);
  apb_write(REG_FLUSH_BASE_HI, 32'(base[39:32]));
  apb_write(REG_FLUSH_LIMIT_LO, limit[31:0]);
  apb_write(REG_FLUSH_LIMIT_HI, 32'(limit[39:32]));

  for (int round = 0; round < AHEAD_ROUNDS; round++) begin
    int unsigned set = 16 + 3 * round;
    bit in_range = round % 2 == 0;
    bit write = (round / 2) % 2 == 1;
    line_key_t miss_line = pool_line(set, in_range ? round % AHEAD_RANGE_TAGS : AHEAD_OUT_TAG);
    line_list_t residents;
    line_list_t range_lines;
    tb_op miss;
    int unsigned reads_before;
    int delay;
    int gap;
    longint ar;
    bit miss_ahead;
    longint started;
    longint sent;
    way_t way;
    way_t found;
    string timing;
    bit may_stay;
    int unsigned left;

    // Every way of the set holds a dirty line outside the range, some of them with a copy. The
    // two sets after it hold lines of the range.
    for (int t = 0; t < WAYS; t++) residents.push_back(pool_line(set, AHEAD_RESIDENT_TAG + t));
    for (int t = 0; t < AHEAD_RANGE_TAGS; t++) begin
      range_lines.push_back(pool_line(set + 1, t));
      range_lines.push_back(pool_line(set + 2, t));
    end
    foreach (residents[i]) env.l1s[i%4].workload.push_back(random_store(residents[i], 0));
    foreach (range_lines[i]) env.l1s[i%4].workload.push_back(random_store(range_lines[i], 0));
    run_programs();
    foreach (residents[i])
      if (i % 3 == 0) env.l1s[4].workload.push_back(load_op(residents[i], 0));
    foreach (range_lines[i])
      if (i % 2 == 0) env.l1s[i%4].workload.push_back(load_op(range_lines[i], 1));
    run_programs();
    foreach (residents[i])
      tb_log::check(backdoor_find(residents[i], found), $sformatf(
                    "round %0d: line %h of set %0d not in the slice before the flush", round,
                    residents[i], set));
    if (tb_log::errors != 0) break;

    // Three rounds in four aim the miss one to three cycles ahead of the flush operation of the
    // way the last round's miss filled; the fourth sends it at a random point around the set
    reads_before = env.dram.line_reads.exists(miss_line) ? env.dram.line_reads[miss_line] : 0;
    apb_write(REG_FLUSH_CTRL, 3);
    started = env.now;
    ahead_stop = 0;
    ahead_walk_before = -1;
    fork
      watch_miss_ahead(miss_line);
    join_none
    while (ahead_walk_before < 0 && env.now - started < AHEAD_WALK_LIMIT && tb_log::errors == 0)
      @(posedge clk);
    if (round % 4 == 3) delay = int'(env.rng.below(48));
    else delay = WAYS + predicted_way + op_lag - lead - (1 + round % AHEAD_DIRECT_MAX);
    wait_until(ahead_walk_before + delay);
    sent = env.now;
    miss = write ? random_store(miss_line, 0) : load_op(miss_line, env.rng.below(WORDS_PER_LINE));
    env.l1s[AHEAD_MISS_L1].workload.push_back(miss);
    wait_flush_done(waited);
    ahead_stop = 1;

    // Where the fill went and how it met the flush operation of its way
    if (ahead_fill_cycle < 0 || ahead_miss_p2 < 0) begin
      tb_log::error($sformatf("round %0d: the fill of line %h was not seen by FLUSH_DONE", round,
                              miss_line));
      break;
    end
    way = way_t'(ahead_fill_way);
    if (ahead_op_entry[way] < 0 || ahead_op_p2[way] < 0) begin
      tb_log::error($sformatf("round %0d: no flush operation of set %0d way %0d seen", round, set,
                              way));
      break;
    end
    gap = int'(ahead_op_p2[way] - ahead_miss_p2);
    ar = fill_ar(miss_line, ahead_fill_cycle);
    miss_ahead = gap > 0 && ar >= 0 && ar - ahead_miss_p2 <= AHEAD_AR_AFTER_P2;
    if (ahead_fill_cycle < ahead_op_entry[way]) begin
      earlier[in_range]++;
      timing = "filled before the flush operation of its way came";
    end else if (miss_ahead) begin
      ahead_of[in_range]++;
      timing = "ahead of the flush operation of its way";
      if (gap <= AHEAD_DIRECT_MAX) begin
        direct[in_range]++;
        timing = "directly ahead of the flush operation of its way";
      end
    end else begin
      behind[in_range]++;
      timing = "behind the flush operation of its way";
    end
    $display(
        "%0d round %0d: %s of line %h sent %0d, P2 %0d, AR %0d, filled way %0d at %0d, %s (P2 %0d, waiting %0d to %0d), %s at FLUSH_DONE",
        env.now, round, write ? "write" : "read", miss_line, sent, ahead_miss_p2, ar, way,
        ahead_fill_cycle, timing, ahead_op_p2[way], ahead_op_entry[way], ahead_op_exit[way],
        backdoor_find(miss_line, found) ? "cached" : "not cached");
    predicted_way = way;
    lead = int'(ahead_miss_p2 - sent);
    op_lag = int'(ahead_op_p2[way] - ahead_walk_before) - WAYS - int'(way);

    // At FLUSH_DONE: every line of the range in memory, and none left in the slice or an L1. A
    // miss line of the range that was behind the flush operation of its way may stay, and so may
    // one fetched again after the eviction. The line the miss replaced is outside the range, so
    // the flush does not wait for its write-back.
    may_stay = !in_range || !(miss_ahead || ahead_fill_cycle < ahead_op_entry[way]) ||
        env.dram.line_reads[miss_line] > reads_before + 1;
    if (in_range && env.dram.line_reads[miss_line] > reads_before + 1) refetched++;
    if (!may_stay) range_lines.push_back(miss_line);
    foreach (range_lines[i]) begin
      void'(env.ref_model.check_line("memory at FLUSH_DONE", range_lines[i],
                                     env.dram.peek(range_lines[i]),
                                     env.dram.peek_poison(range_lines[i]), env.now));
      tb_log::check(!backdoor_find(range_lines[i], found), $sformatf(
                    "round %0d: line %h of the range still in the slice at FLUSH_DONE", round,
                    range_lines[i]));
      tb_log::check(holder_count(range_lines[i]) == 0, $sformatf(
                    "round %0d: line %h of the range still held by %0d L1s at FLUSH_DONE", round,
                    range_lines[i], holder_count(range_lines[i])));
    end
    left = range_lines_cached(miss_line, may_stay);
    tb_log::check(left == 0, $sformatf(
                  "round %0d: %0d lines of the range in the tag array at FLUSH_DONE", round, left));

    // A write answered after FLUSH_DONE must still be in memory once it has been acknowledged
    wait_op(miss);
    wait_quiet();
    if (!may_stay) begin
      void'(env.ref_model.check_line("memory after the miss was answered", miss_line,
                                     env.dram.peek(miss_line), env.dram.peek_poison(miss_line),
                                     env.now));
      tb_log::check(!backdoor_find(miss_line, found), $sformatf(
                    "round %0d: line %h back in the slice after the flush", round, miss_line));
    end
    if (tb_log::errors != 0) break;
  end

  $display(
      "MEASURED flush with a miss ahead: misses to the range %0d ahead of the flush operation of their way (%0d directly), %0d filled before it came, %0d behind it (%0d fetched again); outside the range %0d (%0d), %0d, %0d",
      ahead_of[1], direct[1], earlier[1], behind[1], refetched, ahead_of[0], direct[0], earlier[0],
      behind[0]);
  tb_log::check(direct[1] != 0,
                "no miss to the range came directly ahead of the flush operation of its way");
  tb_log::check(direct[0] != 0,
                "no miss outside the range came directly ahead of the flush operation of its way");
  end_checks();
`else
  $fatal(1, "%s reads inside the slice, which a gate-level run cannot", "test_flush_miss_ahead");
`endif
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

// Range flush of tags 0 to 3 of every set while eight L1s keep writing new lines of the odd sets
// (tags 16 to 47), one every MISS_STREAM_GAP cycles, so each write misses and evicts a dirty
// line. The stream's state is kept in members because each forked process gets its own copy of a
// task's locals.
localparam int unsigned MISS_STREAM_L1S = 8;
localparam int unsigned MISS_STREAM_SETS = SETS / 2;
localparam int unsigned MISS_STREAM_FIRST_TAG = 16;
localparam int unsigned MISS_STREAM_TAGS = 32;
localparam int unsigned MISS_STREAM_GAP = 4;
localparam int unsigned MISS_RANGE_TAGS = 4;
localparam int unsigned MISS_DIRTY_TAGS = 2;
localparam int unsigned MISS_DRAM_LATENCY = 80;

// Bound on FLUSH_DONE after START. Behind a request port that never empties, every flush operation
// may wait the 32 cycles of maintenance patience and then take an 8-cycle pass. Waiting
// operations stay in the slice while the walk goes on, so only the last one adds its fill, its
// invalidation (two hops of up to 8 cycles) and its write-back. A quarter is added on top.
localparam longint MISS_OP_CYCLES = 32 + 8;
localparam longint MISS_EVENT_CYCLES = 2 * (MISS_DRAM_LATENCY + BEATS) + 2 * 8;
localparam longint MISS_FLUSH_BOUND = (SETS * WAYS * MISS_OP_CYCLES + MISS_EVENT_CYCLES) * 5 / 4;
localparam longint MISS_FLUSH_WATCHDOG = MISS_FLUSH_BOUND + MISS_FLUSH_BOUND / 4;

// The stream must still be running in the last MISS_WINDOW cycles before FLUSH_DONE
localparam longint MISS_WINDOW = 400;
localparam int unsigned MISS_WINDOW_MIN = MISS_WINDOW / MISS_STREAM_GAP / 4;

bit miss_stream_stop;
bit miss_stream_into_range;
bit miss_flush_running;
int unsigned miss_stream_sent;
int unsigned miss_stream_next;
tb_op miss_stream_ops[$];
bit miss_stream_range_lines[line_key_t];
int unsigned miss_pending_min;
longint miss_pending_sum;
longint miss_pending_cycles;
longint miss_pending_idle;
longint miss_aw_cycles[$];
longint miss_walk_end;
int unsigned miss_flush_passes;

// Walker's set, read inside the slice
function automatic int unsigned walker_set();
`ifndef FEL_GATE_LEVEL
  return 32'(dut.u_flush.set_r);
`else
  $fatal(1, "the flush walk is read inside the slice, which a gate-level run cannot");
  return 0;
`endif
endfunction

// Every fourth line of the range variant goes to tags 2 and 3 of a set the walker has passed
function automatic line_key_t next_stream_line();
  int unsigned passed = miss_flush_running ? walker_set() : 0;
  line_key_t line;
  if (miss_stream_into_range && miss_stream_sent % 4 == 3 && passed > 0) begin
    line = pool_line(env.rng.below(passed),
                     MISS_DIRTY_TAGS + env.rng.below(MISS_RANGE_TAGS - MISS_DIRTY_TAGS));
    miss_stream_range_lines[line] = 1;
  end else begin
    int unsigned n = miss_stream_next++;
    line = pool_line(2 * (n % MISS_STREAM_SETS) + 1,
                     MISS_STREAM_FIRST_TAG + (n / MISS_STREAM_SETS) % MISS_STREAM_TAGS);
  end
  miss_stream_sent++;
  return line;
endfunction

// A slot of the stream is lost when every stream L1 already has two writes queued, so the slice
// sets the pace once it falls behind
task automatic feed_miss_stream();
  longint next_send = env.now;
  int unsigned next_l1 = 0;
  while (!miss_stream_stop && tb_log::errors == 0) begin
    @(posedge clk);
    if (env.now < next_send) continue;
    next_send += MISS_STREAM_GAP;
    for (int k = 0; k < MISS_STREAM_L1S; k++) begin
      int unsigned l1 = (next_l1 + k) % MISS_STREAM_L1S;
      if (env.l1s[l1].workload.size() < 2) begin
        tb_op op = store_op(next_stream_line(), beat_t'(env.rng.below(BEATS)), '1, random_data());
        env.l1s[l1].workload.push_back(op);
        miss_stream_ops.push_back(op);
        next_l1 = l1 + 1;
        break;
      end
    end
  end
endtask

// AXI writes with AW taken and no B yet while the flush runs, completed writes, and the first pass
// of a flush operation of the last set (read inside the slice)
task automatic watch_miss_writes();
  int unsigned done_before = env.dram.writes_done;
  while (!miss_stream_stop && tb_log::errors == 0) begin
    int unsigned pending = 0;
    set_t p2_set;
    way_t p2_way;
    @(posedge clk);
    foreach (env.dram.write_id_busy[i]) pending += env.dram.write_id_busy[i];
    for (int i = done_before; i < env.dram.writes_done; i++) miss_aw_cycles.push_back(env.now);
    done_before = env.dram.writes_done;
    if (!miss_flush_running) continue;
    if (pending < miss_pending_min) miss_pending_min = pending;
    miss_pending_sum += pending;
    miss_pending_cycles++;
    if (pending == 0) miss_pending_idle++;
    if (p2_flush(p2_set, p2_way)) begin
      miss_flush_passes++;
      if (miss_walk_end < 0 && p2_set == SETS - 1) miss_walk_end = env.now;
    end
    if (env.trace && env.now % 5000 == 0)
      $display("%0d walker at set %0d, %0d flush passes, %0d writes pending", env.now,
               walker_set(), miss_flush_passes, pending);
  end
endtask

function automatic int unsigned count_since(longint cycles[$], longint from);
  int unsigned count = 0;
  for (int i = cycles.size() - 1; i >= 0 && cycles[i] >= from; i--) count++;
  return count;
endfunction

task automatic test_flush_under_miss_stream(bit into_range);
`ifndef FEL_GATE_LEVEL
  localparam int unsigned RANGE_L1 = MISS_STREAM_L1S;
  addr_t base = line_addr(pool_line(0, 0));
  addr_t limit = line_addr(pool_line(SETS - 1, MISS_RANGE_TAGS - 1));
  line_list_t dirty_lines;
  tb_op setup[$];
  longint saved_limit;
  longint started;
  longint done_at;
  longint ar_cycles[$];
  bit [31:0] status;
  bit [31:0] irq_status;
  int unsigned resident = 0;
  int unsigned copies = 0;
  int unsigned accepted_late = 0;
  int unsigned accepted_during = 0;
  int unsigned waiting_at_done = 0;
  int unsigned range_cached = 0;
  int unsigned range_stream_cached = 0;
  int unsigned stream_before;
  cfg.sink_stall_percent = 0;
  cfg.source_gap_percent = 0;
  cfg.axi_ready_percent  = 100;
  cfg.core_issue_percent = 100;
  cfg.core_outstanding   = 8;
  cfg.store_buffer_depth = 8;
  cfg.dram_latency_min   = MISS_DRAM_LATENCY;
  cfg.dram_latency_max   = MISS_DRAM_LATENCY;
  cfg.dram_whole_bursts  = 1;
  start(MISS_STREAM_L1S + 2, 4);
  env.l1s[RANGE_L1].capacity = 40;
  env.l1s[RANGE_L1+1].capacity = 40;
  apb_write(REG_FLUSH_BASE_LO, base[31:0]);
  apb_write(REG_FLUSH_BASE_HI, 32'(base[39:32]));
  apb_write(REG_FLUSH_LIMIT_LO, limit[31:0]);
  apb_write(REG_FLUSH_LIMIT_HI, 32'(limit[39:32]));
  apb_write(REG_IRQ_ENABLE, 32'(1) << IRQ_FLUSH_DONE);

  // Stream until every way of the odd sets holds one of its dirty lines
  miss_stream_stop = 0;
  miss_stream_into_range = 0;
  miss_flush_running = 0;
  miss_pending_min = AXI_WRITE_IDS;
  miss_walk_end = -1;
  fork
    feed_miss_stream();
    watch_miss_writes();
  join_none
  while (miss_stream_sent < WAYS * MISS_STREAM_SETS && tb_log::errors == 0) @(posedge clk);

  // Tags 0 and 1 of every set written under the stream, a copy of every eighth one
  for (int s = 0; s < SETS; s++)
    for (int t = 0; t < MISS_DIRTY_TAGS; t++) dirty_lines.push_back(pool_line(s, t));
  foreach (dirty_lines[i]) begin
    setup.push_back(random_store(dirty_lines[i], 30));
    env.l1s[RANGE_L1+i%2].workload.push_back(setup[i]);
  end
  foreach (setup[i]) wait_op(setup[i]);
  setup.delete();
  for (int i = 0; i < dirty_lines.size(); i += 8) begin
    setup.push_back(load_op(dirty_lines[i], 0));
    env.l1s[RANGE_L1+(i/8)%2].workload.push_back(setup[setup.size()-1]);
  end
  foreach (setup[i]) wait_op(setup[i]);
  foreach (dirty_lines[i]) begin
    way_t way;
    if (backdoor_find(dirty_lines[i], way)) resident++;
    copies += holder_count(dirty_lines[i]);
  end

  // Range flush, ended by the FLUSH_DONE interrupt
  stream_before = miss_stream_sent;
  apb_write(REG_FLUSH_CTRL, 3);
  started = env.now;
  saved_limit = cycle_limit;
  if (started + MISS_FLUSH_WATCHDOG < cycle_limit) cycle_limit = started + MISS_FLUSH_WATCHDOG;
  miss_flush_running = 1;
  miss_stream_into_range = into_range;
  apb_read(REG_STATUS, status);
  tb_log::check(status[1], "STATUS.FLUSH_BUSY not set right after START");
  while (o_irq !== 1'b1 && tb_log::errors == 0) begin
    @(posedge clk);
    if (env.now == started + MISS_FLUSH_BOUND)
      $display(
          "%0d FLUSH_DONE not seen %0d cycles after START (walker reached the last set after %0d), %0d stream writes sent (%0d lines of the range), AXI writes with AW and no B: min %0d, none in %0d of %0d cycles; waiting for the cycle watchdog",
          env.now, MISS_FLUSH_BOUND, miss_walk_end < 0 ? -1 : miss_walk_end - started,
          miss_stream_sent - stream_before, miss_stream_range_lines.size(), miss_pending_min,
          miss_pending_idle, miss_pending_cycles);
  end
  done_at = env.now;
  miss_flush_running = 0;
  miss_stream_into_range = 0;

  // At FLUSH_DONE: memory holds every line of the range written before START, and no line of the
  // range is in the slice or an L1 but for those the stream fetched after the walker passed
  foreach (dirty_lines[i]) begin
    void'(env.ref_model.check_line("memory at FLUSH_DONE", dirty_lines[i],
                                   env.dram.peek(dirty_lines[i]),
                                   env.dram.peek_poison(dirty_lines[i]), env.now));
    tb_log::check(holder_count(dirty_lines[i]) == 0, $sformatf(
                  "line %h of the range still held by %0d L1s at FLUSH_DONE", dirty_lines[i],
                  holder_count(dirty_lines[i])));
  end
  for (int s = 0; s < SETS; s++)
    for (int w = 0; w < WAYS; w++) begin
      tag_entry_t entry = backdoor_tag(set_t'(s), way_t'(w));
      line_key_t line;
      if (entry.valid !== 1'b1 || entry.tag >= MISS_RANGE_TAGS) continue;
      line = make_line(entry.tag, set_t'(s), cfg.slice_id);
      if (miss_stream_range_lines.exists(line)) range_stream_cached++;
      else begin
        range_cached++;
        tb_log::error($sformatf("line %h of the range in set %0d way %0d at FLUSH_DONE", line, s,
                                w));
      end
    end

  // The stream was still running, with writes of it waiting at the L1s
  foreach (miss_stream_ops[i]) begin
    if (miss_stream_ops[i].accept_cycle < 0) waiting_at_done++;
    if (miss_stream_ops[i].accept_cycle < started) continue;
    if (miss_stream_ops[i].accept_cycle <= done_at) accepted_during++;
    if (miss_stream_ops[i].accept_cycle > done_at - MISS_WINDOW &&
        miss_stream_ops[i].accept_cycle <= done_at)
      accepted_late++;
  end
  foreach (env.dram.bursts[b]) ar_cycles.push_back(env.dram.bursts[b].ar_cycle);

  apb_read(REG_IRQ_STATUS, irq_status);
  apb_read(REG_STATUS, status);
  tb_log::check(irq_status[IRQ_FLUSH_DONE], "IRQ_STATUS.FLUSH_DONE not set with the interrupt high");
  tb_log::check(!status[1], "STATUS.FLUSH_BUSY still set with IRQ_STATUS.FLUSH_DONE");
  $display(
      "MEASURED flush under a miss stream%s: FLUSH_DONE %0d cycles after START (bound %0d, walker reached the last set after %0d), %0d of %0d dirty range lines resident and %0d copies at START; %0d stream writes accepted during the flush and %0d in its last %0d cycles with %0d still to go, %0d AR and %0d completed AXI writes in those cycles; AXI writes with AW and no B during the flush: min %0d, mean %0.1f, none in %0d of %0d cycles; lines of the range in the slice at FLUSH_DONE: %0d fetched again after the walker passed (%0d written), %0d others",
      into_range ? " that enters the range behind the walker" : "", done_at - started,
      MISS_FLUSH_BOUND, miss_walk_end < 0 ? -1 : miss_walk_end - started, resident,
      dirty_lines.size(), copies, accepted_during, accepted_late, MISS_WINDOW, waiting_at_done,
      count_since(ar_cycles, done_at - MISS_WINDOW + 1),
      count_since(miss_aw_cycles, done_at - MISS_WINDOW + 1), miss_pending_min,
      real'(miss_pending_sum) / real'(miss_pending_cycles), miss_pending_idle,
      miss_pending_cycles, range_stream_cached, miss_stream_range_lines.size(), range_cached);
  tb_log::check(done_at - started <= MISS_FLUSH_BOUND, $sformatf(
                "FLUSH_DONE %0d cycles after START, bound %0d", done_at - started,
                MISS_FLUSH_BOUND));
  tb_log::check(resident >= SETS, $sformatf(
                "only %0d of %0d dirty range lines in the slice at START", resident,
                dirty_lines.size()));
  tb_log::check(accepted_late >= MISS_WINDOW_MIN, $sformatf(
                "%0d stream writes accepted in the last %0d cycles before FLUSH_DONE, expected at least %0d",
                accepted_late, MISS_WINDOW, MISS_WINDOW_MIN));
  tb_log::check(waiting_at_done >= MISS_STREAM_L1S, $sformatf(
                "only %0d stream writes not yet accepted at FLUSH_DONE, the stream had run dry",
                waiting_at_done));
  tb_log::check(count_since(ar_cycles, done_at - MISS_WINDOW + 1) >= MISS_WINDOW_MIN, $sformatf(
                "%0d AXI reads in the last %0d cycles before FLUSH_DONE, expected at least %0d",
                count_since(ar_cycles, done_at - MISS_WINDOW + 1), MISS_WINDOW, MISS_WINDOW_MIN));
  if (into_range)
    tb_log::check(miss_stream_range_lines.size() != 0,
                  "the stream wrote no line of the range behind the walker");

  // Drain and the usual end checks
  cycle_limit = saved_limit;
  miss_stream_stop = 1;
  run_programs();
  end_checks(0);
`else
  $fatal(1, "%s reads inside the slice, which a gate-level run cannot", "test_flush_under_miss_stream");
`endif
endtask
