// Unit testbench of the response formatter: order, hold, first-beat latency and port occupancy
module tb_fel_rsp;
  import fel_pkg::*;

  localparam int unsigned CYCLES = 12000;
  localparam int unsigned LATENCY_AT = 100;
  localparam int unsigned STREAM_FROM = 200;
  localparam int unsigned STREAM_TO = 1200;
  localparam int unsigned STALL_FROM = 3000;
  localparam int unsigned STALL_TO = 3100;
  localparam int unsigned DRAIN_FROM = CYCLES - 300;
  // Completions alone on an idle port, once the drain has emptied the slots
  localparam int unsigned ALONE_FROM = DRAIN_FROM + 100;
  localparam int unsigned ALONE_TO = DRAIN_FROM + 200;
  // First flit in the second cycle after D0 (cycle 6 for a hit accepted in cycle 0)
  localparam int unsigned FIRST_FLIT_DELAY = 2;
  localparam int unsigned BUSY_PERCENT_MIN = 90;

  typedef struct packed {
    logic    valid;
    rsp_idx_t slot;
    data_t   data;
    poison_t poison;
  } sched_beat_t;

  logic                   clk;
  logic                   rst_n;
  logic                   cmd_valid;
  rsp_cmd_t               cmd;
  rsp_idx_t               alloc_slot;
  logic       [BEATS-1:0] beat_valid;
  rsp_idx_t   [BEATS-1:0] beat_slot;
  data_t      [BEATS-1:0] beat_data;
  poison_t    [BEATS-1:0] beat_poison;
  logic                   cpl_valid;
  held_rsp_t              cpl;
  logic                   cpl_ready;
  logic                   drsp_valid;
  logic                   drsp_ready;
  drsp_flit_t             drsp_flit;
  logic                   slot_free;

  fel_rsp dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_value_valid(1'b0),
      .i_value_slot ('0),
      .i_value_poison(1'b0),
      .i_value      ('0),
      .i_cmd_valid  (cmd_valid),
      .i_cmd        (cmd),
      .o_alloc_slot (alloc_slot),
      .i_beat_valid (beat_valid),
      .i_beat_slot  (beat_slot),
      .i_beat_data  (beat_data),
      .i_beat_poison(beat_poison),
      .i_cpl_valid  (cpl_valid),
      .i_cpl        (cpl),
      .o_cpl_ready  (cpl_ready),
      .o_drsp_valid (drsp_valid),
      .i_drsp_ready (drsp_ready),
      .o_drsp_flit  (drsp_flit),
      .o_slot_free  (slot_free)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  sched_beat_t beat_sched    [int];
  drsp_flit_t  exp_slot_flits[$];
  drsp_flit_t  exp_cpl_flits [$];
  int          credits;
  int          cycle;
  int          errors;
  int          issued;
  int          freed;
  int          busy_cycles;
  int          latency_seen;
  logic        last_valid;
  logic        last_ready;
  drsp_flit_t  last_flit;
  int          cpl_accepted;
  int          cpl_sent;
  int          cpl_full_seen;
  bit          cpl_taken;
  bit          cpl_direct_due;
  drsp_flit_t  cpl_direct_flit;
  int          cpl_direct_checked;
  int          cpl_alone_checked;

  function automatic data_t random_data();
    data_t value;
    for (int i = 0; i < FLIT_W / 32; i++) value[32*i+:32] = $urandom();
    return value;
  endfunction

  // A command for this cycle, with its expected flits and its beats
  task automatic issue_cmd(bit stream);
    rsp_cmd_t   next;
    int         choice;
    drsp_flit_t flit;
    data_t      data   [BEATS];
    poison_t    poison [BEATS];

    next   = '0;
    choice = stream ? 0 : $urandom_range(0, 99);
    if (choice < 60) next.op = DRSP_LINE;
    else if (choice < 80) next.op = DRSP_WACK;
    else if (choice < 90) next.op = DRSP_ERROR;
    else if (choice < 94) next.op = DRSP_LL;
    else if (choice < 97) next.op = DRSP_SC;
    else next.op = DRSP_ATOMIC;
    next.slot = alloc_slot;
    next.err = (next.op == DRSP_ERROR) ? drsp_err_e'($urandom_range(1, 3)) : ERR_NONE;
    next.epoch = epoch_t'($urandom());
    next.poison = poison_t'($urandom());
    next.value = {$urandom(), $urandom()};
    if (stream || $urandom_range(0, 3) != 0) begin
      next.target_valid = 1;
    end else begin
      next.target_valid = '0;
      while (next.target_valid == '0) next.target_valid = MSHR_TARGETS'($urandom());
    end
    for (int t = 0; t < MSHR_TARGETS; t++) begin
      next.target[t].dst = l1_id_t'($urandom());
      next.target[t].tid = tid_t'($urandom_range(0, 127));
    end

    for (int k = 0; k < BEATS; k++) begin
      data[k]   = random_data();
      poison[k] = poison_t'($urandom_range(0, 7) == 0 ? $urandom() : 0);
      if (next.op == DRSP_LINE) begin
        beat_sched[(cycle+1+k)*4+k] = '{1'b1, alloc_slot, data[k], poison[k]};
      end
    end

    for (int t = 0; t < MSHR_TARGETS; t++) begin
      if (!next.target_valid[t]) continue;
      for (int k = 0; k < ((next.op == DRSP_LINE) ? BEATS : 1); k++) begin
        flit = '0;
        flit.dst = next.target[t].dst;
        flit.tid = next.target[t].tid;
        flit.op = next.op;
        flit.last = 1'b1;
        unique case (next.op)
          DRSP_LINE: begin
            flit.beat   = beat_t'(k);
            flit.last   = (k == BEATS - 1);
            flit.poison = poison[k];
            flit.epoch  = next.epoch;
            flit.data   = data[k];
          end
          DRSP_ERROR: flit.err = next.err;
          DRSP_LL, DRSP_SC, DRSP_ATOMIC: begin
            flit.poison = next.poison;
            flit.data   = data_t'(next.value);
          end
          default: begin
          end
        endcase
        exp_slot_flits.push_back(flit);
      end
    end

    cmd_valid = 1'b1;
    cmd = next;
    credits--;
    issued++;
  endtask

  task automatic compare(drsp_flit_t got, drsp_flit_t want, string what);
    if (got !== want) begin
      $error(
          "cycle %0d %s flit: got dst %0d tid %0d op %0d beat %0d last %b data %h, expected dst %0d tid %0d op %0d beat %0d last %b data %h",
          cycle, what, got.dst, got.tid, got.op, got.beat, got.last, got.data, want.dst, want.tid,
          want.op, want.beat, want.last, want.data);
      errors++;
    end
  endtask

  // Flit taken in this cycle
  task automatic check_port();
    if (last_valid && !last_ready && (!drsp_valid || drsp_flit !== last_flit)) begin
      $error("cycle %0d: flit changed before it was taken", cycle);
      errors++;
    end
    if (drsp_valid && latency_seen < 0 && cycle >= LATENCY_AT && drsp_flit.op == DRSP_LINE) begin
      latency_seen = cycle - LATENCY_AT;
    end
    if (drsp_valid && drsp_ready) begin
      busy_cycles += (cycle >= STREAM_FROM + 20 && cycle < STREAM_TO);
      if (drsp_flit.tid[TID_W-1]) begin
        if (exp_cpl_flits.size() == 0) begin
          $error("cycle %0d: completion flit with none queued", cycle);
          errors++;
        end else begin
          compare(drsp_flit, exp_cpl_flits.pop_front(), "completion");
          cpl_sent++;
        end
      end else begin
        if (exp_slot_flits.size() == 0) begin
          $error("cycle %0d: response flit with none expected", cycle);
          errors++;
        end else begin
          drsp_flit_t want;
          want = exp_slot_flits.pop_front();
          compare(drsp_flit, want, "response");
        end
      end
    end
    last_valid = drsp_valid;
    last_ready = drsp_ready;
    last_flit  = drsp_flit;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    credits = RSP_SLOTS;
    issued = 0;
    freed = 0;
    busy_cycles = 0;
    latency_seen = -1;
    cpl_accepted = 0;
    cpl_sent = 0;
    cpl_full_seen = 0;
    cpl_taken = 0;
    cpl_direct_due = 0;
    cpl_direct_flit = '0;
    cpl_direct_checked = 0;
    cpl_alone_checked = 0;
    last_valid = 1'b0;
    last_ready = 1'b0;
    last_flit = '0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    beat_valid = '0;
    beat_slot = '0;
    beat_data = '0;
    beat_poison = '0;
    cpl_valid = 1'b0;
    cpl = '0;
    drsp_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // All activity at the falling edge: the DUT samples at the next rising one
    while (cycle < CYCLES) begin
      bit stream;
      bit quiet;
      bit stall;
      @(negedge clk);
      cycle++;
      stream = cycle >= STREAM_FROM && cycle < STREAM_TO;
      quiet  = cycle < STREAM_FROM || cycle >= DRAIN_FROM;
      stall  = cycle >= STALL_FROM && cycle < STALL_TO;
      if (!cpl_ready) cpl_full_seen++;

      if (slot_free) begin
        credits++;
        freed++;
      end

      // Completion taken at the last rising edge
      if (cpl_taken) begin
        drsp_flit_t flit;
        flit = '0;
        flit.dst = cpl.dst;
        flit.tid = cpl.tid;
        flit.op = cpl.op;
        flit.last = 1'b1;
        flit.poison = cpl.poison;
        flit.data = data_t'(cpl.value);
        exp_cpl_flits.push_back(flit);
        cpl_accepted++;
        cpl_valid = 1'b0;
        cpl_direct_flit = flit;
      end

      // A completion that found no completion ahead and the output register free is offered in
      // the next cycle
      if (cpl_direct_due) begin
        if (!drsp_valid || drsp_flit !== cpl_direct_flit) begin
          $error("cycle %0d: completion with the port free not offered the cycle after it was taken",
                 cycle);
          errors++;
        end
        cpl_direct_checked++;
        if (cycle > ALONE_FROM && cycle <= ALONE_TO) cpl_alone_checked++;
      end

      // Port side
      // A long stall of the port fills the completion queue
      if (stall) drsp_ready = 1'b0;
      else if (stream || quiet) drsp_ready = 1'b1;
      else drsp_ready = ($urandom_range(0, 9) < 7);
      check_port();

      // Completions (held until taken)
      if (!cpl_valid && ((!stream && !quiet && (stall || $urandom_range(0, 9) == 0)) ||
                         (cycle >= ALONE_FROM && cycle < ALONE_TO && $urandom_range(0, 7) == 0)))
      begin
        cpl_valid = 1'b1;
        cpl.valid = 1'b1;
        cpl.dst = l1_id_t'($urandom());
        cpl.tid = tid_t'($urandom_range(128, 255));
        cpl.op = ($urandom_range(0, 3) == 0) ? DRSP_SC : DRSP_WACK;
        cpl.poison = '0;
        cpl.value = {$urandom(), $urandom()};
      end
      cpl_taken = cpl_valid && cpl_ready;
      cpl_direct_due = cpl_taken && exp_cpl_flits.size() == 0 && (!drsp_valid || drsp_ready);

      // Commands in P3
      cmd_valid = 1'b0;
      if (credits > 0) begin
        if (cycle == LATENCY_AT) issue_cmd(1'b1);
        else if (stream) issue_cmd(1'b1);
        else if (!quiet && $urandom_range(0, 2) == 0) issue_cmd(1'b0);
      end

      // Beats from the banks
      for (int k = 0; k < BEATS; k++) begin
        sched_beat_t beat;
        beat = beat_sched.exists(cycle * 4 + k) ? beat_sched[cycle*4+k] : '0;
        beat_sched.delete(cycle * 4 + k);
        beat_valid[k]  = beat.valid;
        beat_slot[k]   = beat.valid ? beat.slot : rsp_idx_t'($urandom());
        beat_data[k]   = beat.valid ? beat.data : random_data();
        beat_poison[k] = beat.poison;
      end
    end

    if (exp_slot_flits.size() != 0 || exp_cpl_flits.size() != 0 || issued != freed) begin
      $error("after drain: %0d response and %0d completion flits missing, %0d of %0d slots freed",
             exp_slot_flits.size(), exp_cpl_flits.size(), freed, issued);
      errors++;
    end
    if (latency_seen != FIRST_FLIT_DELAY) begin
      $error("the directed hit presented its first flit %0d cycles after D0, expected %0d",
             latency_seen, FIRST_FLIT_DELAY);
      errors++;
    end
    if (busy_cycles * 100 < BUSY_PERCENT_MIN * (STREAM_TO - STREAM_FROM - 20)) begin
      $error("port busy in %0d of %0d stream cycles", busy_cycles, STREAM_TO - STREAM_FROM - 20);
      errors++;
    end
    if (cpl_full_seen == 0) begin
      $error("the completion queue never filled");
      errors++;
    end
    if (cpl_sent == 0) begin
      $error("no completion was sent");
      errors++;
    end
    if (cpl_direct_checked == 0 || cpl_alone_checked == 0) begin
      $error("%0d completions found the port free, %0d of them on an idle port", cpl_direct_checked,
             cpl_alone_checked);
      errors++;
    end
    $display("%0d responses, %0d completions, %0d of them timed with the port free (%0d alone)",
             issued, cpl_sent, cpl_direct_checked, cpl_alone_checked);
    $display("MEASURED response port busy in %0d of %0d cycles of an all-hit stream", busy_cycles,
             STREAM_TO - STREAM_FROM - 20);
    $display("MEASURED first flit of a hit %0d cycles after its D0", latency_seen);
    if (errors == 0) begin
      $display("TEST PASSED tb_fel_rsp");
    end else begin
      $display("TEST FAILED tb_fel_rsp (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
