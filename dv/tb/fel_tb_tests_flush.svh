// Flush tests seen from the ports only

task automatic write_flush_range(addr_t base, addr_t limit);
  apb_write(REG_FLUSH_BASE_LO, base[31:0]);
  apb_write(REG_FLUSH_BASE_HI, 32'(base[39:32]));
  apb_write(REG_FLUSH_LIMIT_LO, limit[31:0]);
  apb_write(REG_FLUSH_LIMIT_HI, 32'(limit[39:32]));
endtask

// AXI writes of a line with AW at or after a cycle, oldest first
function automatic void writes_of(line_key_t line, longint from, output tb_axi_write found[$]);
  found.delete();
  foreach (env.dram.write_log[i])
    if (env.dram.write_log[i].line == line && env.dram.write_log[i].aw_cycle >= from)
      found.push_back(env.dram.write_log[i]);
endfunction

// Latest AW among the writes of some lines at or after a cycle. With every set, a line without
// such a write gives -1.
function automatic longint last_aw_of(line_list_t lines, longint from, bit every = 0);
  longint last = -1;
  foreach (lines[i]) begin
    tb_axi_write found[$];
    writes_of(lines[i], from, found);
    if (found.size() == 0 && every) return -1;
    if (found.size() != 0 && found[found.size()-1].aw_cycle > last)
      last = found[found.size()-1].aw_cycle;
  end
  return last;
endfunction

function automatic longint first_ar_of(line_key_t line, longint from);
  foreach (env.dram.bursts[b])
    if (env.dram.bursts[b].line == line && env.dram.bursts[b].ar_cycle >= from)
      return env.dram.bursts[b].ar_cycle;
  return -1;
endfunction

function automatic int unsigned reads_of(line_key_t line);
  return env.dram.line_reads.exists(line) ? env.dram.line_reads[line] : 0;
endfunction

// A read of the whole line from the probe, which must go to memory when the slice has no copy
task automatic probe_fetch(line_key_t line, output bit fetched, output tb_op read);
  int unsigned reads_before = reads_of(line);
  read = readline_op(line);
  run_op(probe, read);
  fetched = reads_of(line) > reads_before;
  void'(env.ref_model.check_line("probe read after the flush", line, read.line_value,
                                 read.line_poison, env.now));
endtask

// Every line of the list matches the reference image in memory and has no copy in an L1
function automatic void check_flushed(string what, line_list_t lines);
  foreach (lines[i]) begin
    void'(env.ref_model.check_line(what, lines[i], env.dram.peek(lines[i]),
                                   env.dram.peek_poison(lines[i]), env.now));
    tb_log::check(holder_count(lines[i]) == 0, $sformatf(
                  "%s: line %h still held by %0d L1s", what, lines[i], holder_count(lines[i])));
  end
endfunction

// After FLUSH_DONE a read of a flushed line must miss, because the walk evicted it
task automatic check_not_cached(line_list_t lines);
  foreach (lines[i]) begin
    bit fetched;
    tb_op read;
    probe_fetch(lines[i], fetched, read);
    tb_log::check(fetched, $sformatf("line %h of the range still in the slice after FLUSH_DONE",
                                     lines[i]));
  end
endtask

// Whether memory holds the bytes of a store, always for a load
function automatic bit write_in_memory(tb_op op);
  data_t beat;
  if (op.kind != OP_STORE) return 1;
  beat = env.dram.peek(op.line) >> (128 * op.beat[0]);
  for (int b = 0; b < BE_W; b++)
    if (op.be[0][b] && beat[8*b+:8] != op.data[0][8*b+:8]) return 0;
  return 1;
endfunction

// A request to a line of the range, accepted before START, waits for a miss tracker entry while
// the walk passes its set. The tracker is filled by reads outside the range that the memory holds
// back, and the set of the parked line holds 16 dirty lines of the range, so their write-backs
// show at the ports that the walk has passed every way of it. Round 0 follows the power-down
// precondition (the request is answered before START), round 1 does not.
localparam int unsigned PARK_RANGE_TAGS = 32;
localparam int unsigned PARK_LINE_TAG = 16;
localparam int unsigned PARK_SPREAD_TAG = 20;
localparam int unsigned PARK_BLOCKER_TAG = 100;
localparam int unsigned PARK_BLOCKER_SET = 128;
localparam int unsigned PARK_BLOCKER_L1S = 6;
localparam int unsigned PARK_REQUEST_L1 = 6;
localparam int unsigned PARK_SETUP_L1 = 7;
localparam longint PARK_RELEASE_LIMIT = 20000;
localparam int unsigned PARK_SETS[2] = '{40, 72};

task automatic test_flush_parked_request(bit parked_read);
  addr_t base = line_addr(pool_line(0, 0));
  addr_t limit = line_addr(pool_line(SETS - 1, PARK_RANGE_TAGS - 1));
  int unsigned parked_rounds = 0;
  int unsigned followed_rounds = 0;
  cfg.watchdog_cycles = 2 * PARK_RELEASE_LIMIT;
  start(8, 4);
  write_flush_range(base, limit);

  for (int round = 0; round < 2; round++) begin
    bit follow = round == 0;
    int unsigned set = PARK_SETS[round];
    line_key_t parked_line = pool_line(set, PARK_LINE_TAG);
    line_list_t markers;
    line_list_t others;
    line_list_t blockers;
    line_list_t checked;
    tb_op request;
    tb_op loads[$];
    longint started;
    longint walked = -1;
    longint parked_ar;
    longint done_at;
    int unsigned tracker_at_start;
    int unsigned waited;
    bit accepted_before;
    bit answered_before;
    bit memory_has_request;
    bit fetched;
    tb_op read;

    // Every way of the set dirty in the range, a few with copies, and one dirty line of the range
    // in every 16th set. When the precondition is kept, the parked line takes the last way.
    for (int t = 0; t < WAYS - follow; t++) markers.push_back(pool_line(set, t));
    for (int s = round; s < SETS; s += 16) others.push_back(pool_line(s, PARK_SPREAD_TAG));
    foreach (markers[i]) env.l1s[PARK_SETUP_L1].workload.push_back(random_store(markers[i], 20));
    foreach (others[i]) env.l1s[PARK_SETUP_L1].workload.push_back(random_store(others[i], 20));
    run_programs();
    for (int i = 0; i < 4; i++) env.l1s[PARK_SETUP_L1].workload.push_back(load_op(markers[3*i], 0));
    run_programs();

    // The parked request is a write, or a read when asked for
    if (parked_read) request = load_op(parked_line, env.rng.below(WORDS_PER_LINE));
    else request = random_store(parked_line, 20);
    if (follow) begin
      run_op(PARK_REQUEST_L1, request);
      run_op(PARK_REQUEST_L1, fence_op());
      if (!parked_read) markers.push_back(parked_line);
    end

    // Fill the miss tracker with reads outside the range that memory holds back
    for (int i = 0; i < MSHR_N; i++) begin
      line_key_t line = pool_line(PARK_BLOCKER_SET + i, PARK_BLOCKER_TAG + round);
      blockers.push_back(line);
      env.dram.read_held[line] = 1;
      loads.push_back(load_op(line, 0));
      env.l1s[i%PARK_BLOCKER_L1S].workload.push_back(loads[i]);
    end
    waited = 0;
    while (env.dram.outstanding_reads() < MSHR_N && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!follow) begin
      env.l1s[PARK_REQUEST_L1].workload.push_back(request);
      waited = 0;
      while (request.accept_cycle < 0 && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      wait_cycles(16);
    end

    // START, and the memory lets the tracker go once the walk has written back the whole set
    accepted_before = request.accept_cycle >= 0;
    answered_before = request.done;
    tracker_at_start = env.dram.outstanding_reads();
    apb_write(REG_FLUSH_CTRL, 3);
    started = env.now;
    while (walked < 0 && env.now - started < PARK_RELEASE_LIMIT && tb_log::errors == 0) begin
      @(posedge clk);
      walked = last_aw_of(markers, started, 1);
    end
    env.dram.read_held.delete();
    wait_flush_done(waited);
    done_at = env.now;
    parked_ar = first_ar_of(parked_line, started);

    memory_has_request = write_in_memory(request);
    $display(
        "MEASURED parked request round %0d (%s, %s): tracker %0d of %0d at START, request accepted %0d and answered %0d cycles after START, set written back %0d, parked line fetched %0d, FLUSH_DONE %0d cycles after START, memory %s the request's bytes",
        round, follow ? "precondition kept" : "precondition broken", parked_read ? "read" : "write",
        tracker_at_start, MSHR_N, request.accept_cycle - started,
        request.done ? request.done_cycle - started : -1, walked < 0 ? -1 : walked - started,
        parked_ar < 0 ? -1 : parked_ar - started, waited,
        memory_has_request ? "holds" : "lacks");

    // The situation this round is for
    tb_log::check(tracker_at_start == MSHR_N, $sformatf(
                  "round %0d: %0d misses outstanding at START, expected a full tracker of %0d",
                  round, tracker_at_start, MSHR_N));
    tb_log::check(walked >= 0, $sformatf(
                  "round %0d: the walk did not write back set %0d while the tracker was held", round,
                  set));
    if (follow) begin
      tb_log::check(answered_before, $sformatf("round %0d: request not answered before START",
                                               round));
      if (answered_before && walked >= 0 && tracker_at_start == MSHR_N) followed_rounds++;
    end else begin
      tb_log::check(accepted_before && !answered_before && request.accept_cycle < started,
                    $sformatf("round %0d: request not accepted and waiting at START", round));
      tb_log::check(parked_ar > walked && walked >= 0, $sformatf(
                    "round %0d: parked line fetched at %0d, the set written back by %0d", round,
                    parked_ar, walked));
      if (accepted_before && !answered_before && parked_ar > walked && walked >= 0) parked_rounds++;
    end

    // At FLUSH_DONE every line of the range written before START is in memory and in no L1. With
    // the precondition broken the parked line is exempt, because it was fetched again.
    checked = markers;
    foreach (others[i]) checked.push_back(others[i]);
    if (follow && parked_read) checked.push_back(parked_line);
    check_flushed($sformatf("round %0d memory at FLUSH_DONE", round), checked);

    // Once the parked request is answered, a written line whose bytes have not reached memory must
    // still be in the slice, and no other line of the range may be
    wait_op(request);
    foreach (loads[i]) wait_op(loads[i]);
    wait_quiet();
    if (!follow) begin
      memory_has_request = write_in_memory(request);
      probe_fetch(parked_line, fetched, read);
      tb_log::check(memory_has_request || !fetched, $sformatf(
                    "round %0d: write to line %h lost, memory lacks it and the slice has no copy",
                    round, parked_line));
    end
    check_not_cached(checked);
    if (tb_log::errors != 0) break;
  end

  $display("MEASURED parked request: %0d rounds with the precondition kept, %0d parked across the walk",
           followed_rounds, parked_rounds);
  tb_log::check(followed_rounds == 1 && parked_rounds == 1, $sformatf(
                "%0d rounds kept the precondition and %0d parked across the walk, expected 1 and 1",
                followed_rounds, parked_rounds));
  end_checks();
endtask

// A chain of write-backs of one line of the range, all in the slice at START. Memory takes no AW
// or W while the line is written and evicted by misses to its set again and again, so each
// refetch is served from the write-back buffer and each eviction adds a write of the line behind
// the one before. Memory then holds back every B of the line, so the chain still runs after the
// walk's last write-back.
localparam int unsigned CHAIN_SET = 200;
localparam int unsigned CHAIN_LINKS = 4;
localparam int unsigned CHAIN_PRESSURE = 24;
localparam int unsigned CHAIN_PRESSURE_TAG = 16;
localparam int unsigned CHAIN_MARKER_TAG = 1;
localparam int unsigned CHAIN_RANGE_TAGS = 4;
localparam longint CHAIN_B_DELAY = 1500;

// Cycles from the B that ends the wait to FLUSH_DONE at the interrupt pin
localparam longint FLUSH_DONE_SLACK = 32;

task automatic test_flush_writeback_chain();
  addr_t base = line_addr(pool_line(0, 0));
  addr_t limit = line_addr(pool_line(SETS - 1, CHAIN_RANGE_TAGS - 1));
  line_key_t line = pool_line(CHAIN_SET, 0);
  line_list_t markers;
  line_list_t checked;
  tb_axi_write chain[$];
  tb_op store;
  longint evicted[CHAIN_LINKS];
  longint started;
  longint done_at;
  longint walk_end;
  longint last_b;
  int unsigned queued = 0;
  int unsigned after_walk = 0;
  int unsigned b_in_drain = 0;
  int unsigned tag = CHAIN_PRESSURE_TAG;
  bit series = 1;
  bit [31:0] status;
  start(6, 4);
  write_flush_range(base, limit);
  apb_write(REG_IRQ_ENABLE, 32'(1) << IRQ_FLUSH_DONE);

  // One dirty line of the range in every set
  for (int s = 0; s < SETS; s++) markers.push_back(pool_line(s, CHAIN_MARKER_TAG));
  foreach (markers[i]) env.l1s[i%5].workload.push_back(random_store(markers[i], 20));
  run_programs();
  env.dram.write_delay[line] = CHAIN_B_DELAY;

  // Write and evict the line with the memory's write channels held
  env.dram.writes_held = 1;
  for (int k = 0; k < CHAIN_LINKS; k++) begin
    tb_op loads[$];
    store = random_store(line, 20);
    run_op(5, store);
    for (int i = 0; i < CHAIN_PRESSURE; i++) begin
      loads.push_back(load_op(pool_line(CHAIN_SET, tag++), 0));
      env.l1s[i%5].workload.push_back(loads[i]);
    end
    foreach (loads[i]) wait_op(loads[i]);
    evicted[k] = env.now;
  end
  apb_write(REG_FLUSH_CTRL, 3);
  started = env.now;
  env.dram.writes_held = 0;

  while (o_irq !== 1'b1 && env.now - started < 100000 && tb_log::errors == 0) @(posedge clk);
  done_at = env.now;
  apb_read(REG_STATUS, status);
  tb_log::check(o_irq === 1'b1, "no FLUSH_DONE interrupt 100000 cycles after START");
  tb_log::check(!status[1], "STATUS.FLUSH_BUSY still set with the FLUSH_DONE interrupt");

  // The chain in the log of the memory, and the walk's last write-back of another line
  writes_of(line, 0, chain);
  walk_end = last_aw_of(markers, started);
  last_b = -1;
  foreach (chain[i]) begin
    if (chain[i].b_cycle > last_b) last_b = chain[i].b_cycle;
    if (i > 0 && chain[i].aw_cycle <= chain[i-1].b_cycle) series = 0;
    if (chain[i].b_cycle > walk_end) after_walk++;
  end
  for (int k = 1; k < CHAIN_LINKS && k < chain.size(); k++)
    if (evicted[k] < chain[k-1].b_cycle) queued++;
  foreach (env.dram.write_log[i])
    if (env.dram.write_log[i].b_cycle > walk_end && env.dram.write_log[i].b_cycle <= done_at)
      b_in_drain++;
  foreach (chain[i])
    $display("%0d chain write %0d of line %h: AW %0d, B %0d", env.now, i, line, chain[i].aw_cycle,
             chain[i].b_cycle);
  $display(
      "MEASURED write-back chain: %0d writes of line %h (%0d evicted while the one before awaited its B, %0d answered after the walk's last write-back at %0d), last B %0d and FLUSH_DONE %0d cycles after START, %0d B responses in the drain",
      chain.size(), line, queued, after_walk, walk_end - started, last_b - started,
      done_at - started, b_in_drain);

  // The situation: every link but the first evicted before the B of the one before, all of them
  // before START, and the chain still running after the walk's last write-back
  tb_log::check(chain.size() >= CHAIN_LINKS, $sformatf("%0d writes of line %h, expected %0d",
                                                       chain.size(), line, CHAIN_LINKS));
  tb_log::check(queued == CHAIN_LINKS - 1, $sformatf(
                "%0d of %0d write-backs began while the one before awaited its B", queued,
                CHAIN_LINKS - 1));
  tb_log::check(chain.size() != 0 && chain[0].aw_cycle > started,
                "the first write-back of the chain was issued before START");
  tb_log::check(walk_end > started && after_walk >= 2, $sformatf(
                "%0d B responses of the chain after the walk's last write-back, expected at least 2",
                after_walk));

  // FLUSH_DONE after the last B of the chain and within the drain bound
  tb_log::check(series, "writes of the line overlapped");
  tb_log::check(last_b >= 0 && last_b < done_at, $sformatf(
                "FLUSH_DONE at %0d before the chain's last B at %0d", done_at, last_b));
  tb_log::check(done_at - last_b <= FLUSH_DONE_SLACK, $sformatf(
                "FLUSH_DONE %0d cycles after the chain's last B, bound %0d", done_at - last_b,
                FLUSH_DONE_SLACK));
  tb_log::check(b_in_drain <= PWL_N, $sformatf("%0d B responses in the drain, at most %0d",
                                               b_in_drain, PWL_N));

  // Memory equals the reference image for every line of the range
  checked = markers;
  checked.push_back(line);
  check_flushed("memory at FLUSH_DONE", checked);
  apb_write(REG_IRQ_STATUS, 32'(1) << IRQ_FLUSH_DONE);
  wait_quiet();
  check_not_cached(checked);
  end_checks();
endtask

// SLVERR on the B of two write-backs the flush waits for: one issued before START whose B comes
// during the walk, and one of the walk whose B comes after its end. The flush ends on the second.
localparam int unsigned BERR_RANGE_TAGS = 4;
localparam int unsigned BERR_SETS[2] = '{30, 150};
localparam longint BERR_DELAY[2] = '{1500, 6000};
localparam int unsigned BERR_PRESSURE = 24;
localparam longint BERR_IRQ_LATENCY = 8;

longint berr_irq_rise;
bit berr_watch_stop;

task automatic watch_irq_rise();
  berr_irq_rise = -1;
  while (!berr_watch_stop && berr_irq_rise < 0) begin
    @(posedge clk);
    if (o_irq === 1'b1) berr_irq_rise = env.now;
  end
endtask

task automatic test_flush_error_b();
  addr_t base = line_addr(pool_line(0, 0));
  addr_t limit = line_addr(pool_line(SETS - 1, BERR_RANGE_TAGS - 1));
  line_key_t failing[2];
  line_list_t others;
  tb_axi_write failed[2][$];
  tb_op loads[$];
  longint started;
  longint done_at;
  longint walk_end;
  int unsigned waited;
  int unsigned errors_sent;
  bit in_flight_at_start;
  bit [31:0] status;
  bit [31:0] count;
  start(6, 4);
  write_flush_range(base, limit);
  apb_write(REG_IRQ_STATUS, '1);
  apb_write(REG_IRQ_ENABLE, 32'(1) << IRQ_AXI_BERR);

  // Dirty lines of the range in every other set, and the two failing lines
  for (int s = 0; s < SETS; s += 2) others.push_back(pool_line(s, 0));
  foreach (others[i]) env.l1s[i%5].workload.push_back(random_store(others[i], 20));
  foreach (failing[k]) begin
    failing[k] = pool_line(BERR_SETS[k], 1);
    env.dram.write_error_lines[failing[k]] = AXI_RESP_SLVERR;
    env.dram.write_delay[failing[k]] = BERR_DELAY[k];
    env.l1s[5].workload.push_back(random_store(failing[k], 20));
  end
  run_programs();
  run_op(0, load_op(failing[1], 0));

  // The first failing line is evicted by misses to its set just before START
  for (int i = 0; i < BERR_PRESSURE; i++) begin
    loads.push_back(load_op(pool_line(BERR_SETS[0], 16 + i), 0));
    env.l1s[i%5].workload.push_back(loads[i]);
  end
  foreach (loads[i]) wait_op(loads[i]);
  in_flight_at_start = env.dram.lines_writing.exists(failing[0]);
  tb_log::check(o_irq === 1'b0, "o_irq high before any error response");
  berr_watch_stop = 0;
  fork
    watch_irq_rise();
  join_none
  apb_write(REG_FLUSH_CTRL, 3);
  started = env.now;
  wait_flush_done(waited);
  done_at = env.now;
  berr_watch_stop = 1;

  foreach (failing[k]) writes_of(failing[k], 0, failed[k]);
  walk_end = last_aw_of(others, started);
  errors_sent = env.dram.write_errors_sent;
  $display(
      "MEASURED flush with error B: write-back of line %h in flight at START %0d, its B %0d cycles after START; write-back of line %h at %0d and its B at %0d; walk's last write-back at %0d; FLUSH_DONE polled %0d cycles after START; o_irq at %0d; %0d error responses",
      failing[0], in_flight_at_start, failed[0].size() ? failed[0][0].b_cycle - started : -1,
      failing[1], failed[1].size() ? failed[1][0].aw_cycle - started : -1,
      failed[1].size() ? failed[1][0].b_cycle - started : -1, walk_end - started, waited,
      berr_irq_rise < 0 ? -1 : berr_irq_rise - started, errors_sent);

  // The situation: both failing write-backs waited for and answered with SLVERR, the second after
  // the walk's last write-back
  tb_log::check(in_flight_at_start, $sformatf("write-back of line %h not in flight at START",
                                              failing[0]));
  foreach (failing[k])
    tb_log::check(failed[k].size() == 1 && failed[k][0].resp == AXI_RESP_SLVERR &&
                  failed[k][0].b_cycle >= 0, $sformatf(
                  "line %h written %0d times, expected once with SLVERR", failing[k],
                  failed[k].size()));
  if (tb_log::errors != 0) return;
  tb_log::check(failed[0][0].aw_cycle < started && failed[0][0].b_cycle > started, $sformatf(
                "first error B at %0d not after START at %0d", failed[0][0].b_cycle, started));
  tb_log::check(walk_end > started && failed[1][0].aw_cycle > started &&
                failed[1][0].b_cycle > walk_end, $sformatf(
                "second error B at %0d not after the walk's last write-back at %0d",
                failed[1][0].b_cycle, walk_end));

  // FLUSH_DONE after both error B responses, AXI_BERR, its counter and the interrupt
  foreach (failed[k])
    tb_log::check(failed[k][0].b_cycle < done_at, $sformatf(
                  "FLUSH_DONE polled at %0d before the error B of line %h at %0d", done_at,
                  failing[k], failed[k][0].b_cycle));
  tb_log::check(errors_sent == 2, $sformatf("%0d error responses sent, expected 2", errors_sent));
  apb_expect(REG_AXI_BERR_COUNT, errors_sent, "AXI_BERR_COUNT");
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_AXI_BERR] && status[IRQ_FLUSH_DONE], $sformatf(
                "IRQ_STATUS %b after the flush, expected AXI_BERR and FLUSH_DONE", status[6:0]));
  tb_log::check(berr_irq_rise >= failed[0][0].b_cycle &&
                berr_irq_rise <= failed[0][0].b_cycle + BERR_IRQ_LATENCY, $sformatf(
                "o_irq rose at %0d, the first error B was taken at %0d", berr_irq_rise,
                failed[0][0].b_cycle));
  tb_log::check(o_irq === 1'b1, "o_irq low with AXI_BERR set and enabled");
  apb_write(REG_IRQ_STATUS, 32'(1) << IRQ_AXI_BERR);
  wait_cycles(2);
  tb_log::check(o_irq === 1'b0, "o_irq high with only FLUSH_DONE set, which is not enabled");
  apb_write(REG_IRQ_ENABLE, 32'(1) << IRQ_FLUSH_DONE);
  wait_cycles(2);
  tb_log::check(o_irq === 1'b1, "o_irq low with FLUSH_DONE set and enabled");
  apb_write(REG_IRQ_STATUS, 32'(1) << IRQ_FLUSH_DONE);
  wait_cycles(2);
  tb_log::check(o_irq === 1'b0, "o_irq high with IRQ_STATUS cleared");

  // Every other line of the range in memory; the failing lines left the slice and were not
  // written again
  check_flushed("memory at FLUSH_DONE", others);
  wait_quiet();
  foreach (failing[k]) begin
    writes_of(failing[k], 0, failed[k]);
    tb_log::check(failed[k].size() == 1, $sformatf(
                  "line %h written %0d times after its error response, expected no retry",
                  failing[k], failed[k].size()));
  end
  check_not_cached(others);
  begin
    line_list_t lines;
    foreach (failing[k]) lines.push_back(failing[k]);
    check_not_cached(lines);
  end
  apb_expect(REG_AXI_BERR_COUNT, 2, "AXI_BERR_COUNT at the end");

  // The end checks write and evict these lines again, which must succeed
  env.dram.write_error_lines.delete();
  end_checks();
endtask
