// Unit proof harness of the response formatter
//
// Commands, beats, atomic values, completions and the response port's ready are free. A command
// is offered only while the harness holds a response credit, which it takes per command and gets
// back from o_slot_free, as the ingress does. Beats and values are folded into what the formatter
// asserts of them (a live slot that waits for them, each beat once).
module fel_rsp_formal
  import fel_pkg::*;
  import fel_formal_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input rsp_free_t i_free
);

  localparam int unsigned CREDIT_W = $clog2(RSP_SLOTS + 1);
  localparam int unsigned TARGET_W = (MSHR_TARGETS > 1) ? $clog2(MSHR_TARGETS) : 1;

  // Reset in the first cycle
  logic checking;

  fel_formal_reset_start u_reset_start (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_checking(checking)
  );

  // ---------------------------------------------------------------------
  // Formatter and its inputs
  // ---------------------------------------------------------------------
  logic                      cmd_valid;
  rsp_cmd_t                  cmd;
  rsp_idx_t                  alloc_slot;
  logic       [   BEATS-1:0] beat_valid;
  logic                      value_valid;
  logic                      cpl_ready;
  logic                      drsp_valid;
  drsp_flit_t                drsp_flit;
  logic                      slot_free;
  logic       [CREDIT_W-1:0] credit_r;

  always_comb begin
    cmd = '0;
    cmd.op = (i_free.cmd_op > DRSP_ERROR) ? DRSP_LINE : i_free.cmd_op;
    cmd.slot = alloc_slot;
    cmd.target_valid = (cmd.op == DRSP_LINE && i_free.cmd_target_valid != '0) ?
        i_free.cmd_target_valid : MSHR_TARGETS'(1);
    cmd.value_pending = i_free.cmd_value_pending && cmd.op inside {DRSP_LL, DRSP_SC, DRSP_ATOMIC};
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      cmd.target[t].dst = l1_id_t'(t);
    end
  end

  assign cmd_valid = i_free.cmd_valid && credit_r != '0;

  always_comb begin
    for (int unsigned k = 0; k < BEATS; k++) begin
      beat_valid[k] = i_free.beat_valid[k] && u_rsp.slot_busy_r[i_free.beat_slot[k]] &&
          u_rsp.slot_cmd_r[i_free.beat_slot[k]].op == DRSP_LINE &&
          !u_rsp.slot_present_r[i_free.beat_slot[k]][k];
    end
  end

  assign value_valid = i_free.value_valid && u_rsp.slot_busy_r[i_free.value_slot] &&
      !u_rsp.slot_value_r[i_free.value_slot] && u_rsp.slot_cmd_r[i_free.value_slot].value_pending;

  fel_rsp u_rsp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cmd_valid   (cmd_valid),
      .i_cmd         (cmd),
      .o_alloc_slot  (alloc_slot),
      .i_beat_valid  (beat_valid),
      .i_beat_slot   (i_free.beat_slot),
      .i_beat_data   ('0),
      .i_beat_poison ('0),
      .i_value_valid (value_valid),
      .i_value_slot  (i_free.value_slot),
      .i_value_poison(1'b0),
      .i_value       ('0),
      .i_cpl_valid   (i_free.cpl_valid),
      .i_cpl         ('0),
      .o_cpl_ready   (cpl_ready),
      .o_drsp_valid  (drsp_valid),
      .i_drsp_ready  (i_free.drsp_ready),
      .o_drsp_flit   (drsp_flit),
      .o_slot_free   (slot_free)
  );

  // Response credits, as the ingress keeps them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(RSP_SLOTS);
    end else begin
      credit_r <= credit_r - CREDIT_W'(cmd_valid) + CREDIT_W'(slot_free);
    end
  end

  // ---------------------------------------------------------------------
  // Accounting of responses
  // ---------------------------------------------------------------------
  // Every target of an accepted command and every accepted completion is still owed (by a slot,
  // the completion queue or the output register) or has had exactly one last flit taken.
  function automatic account_t targets_from(logic [MSHR_TARGETS-1:0] valid,
                                            logic [TARGET_W-1:0] first);
    account_t count;
    count = '0;
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      if (valid[t] && TARGET_W'(t) >= first) count = count + account_t'(1);
    end
    return count;
  endfunction

  account_t                 owed;
  account_t                 accepted_r;
  account_t                 answered_r;
  account_t                 busy_count;
  rsp_idx_t                 head_slot;
  logic                     head_pending;
  logic                     order_right;
  logic                     order_distinct;
  logic                     head_state_right;
  logic     [RSP_SLOTS-1:0] busy_clean;

  assign head_slot    = u_rsp.head_slot;
  assign head_pending = u_rsp.order_count_r != '0;

  always_comb begin
    owed = account_t'(u_rsp.cpl_count_r) + account_t'(u_rsp.out_valid_r && u_rsp.out_flit_r.last);
    busy_count = '0;
    for (int unsigned s = 0; s < RSP_SLOTS; s++) begin
      if (u_rsp.slot_busy_r[s]) begin
        busy_count = busy_count + account_t'(1);
        owed = owed + targets_from(
          u_rsp.slot_cmd_r[s].target_valid,
          (head_pending && head_slot == rsp_idx_t'(s)) ? u_rsp.target_r : '0
        );
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      answered_r <= '0;
    end else begin
      accepted_r <= accepted_r + (cmd_valid ? targets_from(
          cmd.target_valid, '0
      ) : '0) + account_t'(i_free.cpl_valid && cpl_ready);
      answered_r <= answered_r + account_t'(drsp_valid && i_free.drsp_ready && drsp_flit.last);
    end
  end

  // ---------------------------------------------------------------------
  // Shape of the slots and the send order
  // ---------------------------------------------------------------------
  // The order queue holds every busy slot once, the credits and the slots in use add up to the
  // slot count, and the head's target and beat counters stay within its command.
  always_comb begin
    order_right = busy_count == account_t'(u_rsp.order_count_r) &&
        u_rsp.order_tail_r == ((32'(u_rsp.order_head_r) + 32'(u_rsp.order_count_r) >= RSP_SLOTS) ?
                               rsp_idx_t'(32'(u_rsp.order_head_r) + 32'(u_rsp.order_count_r) -
                                          RSP_SLOTS) :
                               rsp_idx_t'(32'(u_rsp.order_head_r) + 32'(u_rsp.order_count_r)));
    order_distinct = 1'b1;
    for (int unsigned i = 0; i < RSP_SLOTS; i++) begin
      rsp_idx_t position_i;
      position_i = rsp_idx_t'((32'(u_rsp.order_head_r) + i) % RSP_SLOTS);
      if (i < 32'(u_rsp.order_count_r)) begin
        order_distinct = order_distinct && u_rsp.slot_busy_r[u_rsp.order_r[position_i]];
        for (int unsigned j = i + 1; j < RSP_SLOTS; j++) begin
          if (j < 32'(u_rsp.order_count_r)) begin
            order_distinct = order_distinct &&
                u_rsp.order_r[position_i] != u_rsp.order_r[rsp_idx_t'((32'(u_rsp.order_head_r) + j) % RSP_SLOTS)];
          end
        end
      end
    end
    head_state_right = head_pending ?
        (targets_from(u_rsp.slot_cmd_r[head_slot].target_valid, u_rsp.target_r) != '0 &&
         (u_rsp.slot_cmd_r[head_slot].op == DRSP_LINE || u_rsp.beat_r == '0)) :
        (u_rsp.target_r == '0 && u_rsp.beat_r == '0);
    for (int unsigned s = 0; s < RSP_SLOTS; s++) begin
      busy_clean[s] = !u_rsp.slot_busy_r[s] ||
          (u_rsp.slot_cmd_r[s].slot == rsp_idx_t'(s) && u_rsp.slot_cmd_r[s].target_valid != '0 &&
           (u_rsp.slot_cmd_r[s].op == DRSP_LINE || u_rsp.slot_cmd_r[s].target_valid == 1) &&
           (u_rsp.slot_value_r[s] || u_rsp.slot_cmd_r[s].value_pending));
    end
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_rsp_one_response : assert (accepted_r == answered_r + owed);
      a_rsp_slot_offered_free : assert (!cmd_valid || !u_rsp.slot_busy_r[alloc_slot]);
      a_rsp_credits :
      assert (32'(credit_r) + 32'(busy_count) + 32'(u_rsp.slot_free_r) == RSP_SLOTS);
      a_rsp_order : assert (order_right);
      a_rsp_order_distinct : assert (order_distinct);
      a_rsp_head_state : assert (head_state_right);
      a_rsp_busy_clean : assert (busy_clean == '1);
      a_rsp_cpl_count : assert (32'(u_rsp.cpl_count_r) <= CTAB_N);
      a_rsp_free_pulse : assert (!u_rsp.slot_free_r || 32'(busy_count) < RSP_SLOTS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_rsp_two_targets_done :
      cover (drsp_valid && i_free.drsp_ready && drsp_flit.last && drsp_flit.dst == l1_id_t'(1));
      c_rsp_both_slots_busy : cover (u_rsp.slot_busy_r == '1);
      c_rsp_completion_between_beats : cover (u_rsp.cpl_pop && u_rsp.beat_r != '0);
      c_rsp_completion_direct_ahead : cover (u_rsp.cpl_direct && u_rsp.head_flit_valid);
      c_rsp_value_waited : cover (value_valid && u_rsp.head_slot == i_free.value_slot);
    end
  end
`else
  a_rsp_one_response :
  assert property (@(posedge i_clk) disable iff (!checking) accepted_r == answered_r + owed)
  else
    $error(
        "response lost or sent twice: %0d accepted, %0d answered, %0d owed",
        accepted_r,
        answered_r,
        owed
    );

  a_rsp_slot_offered_free :
  assert property (@(posedge i_clk) disable iff (!checking)
    cmd_valid |-> !u_rsp.slot_busy_r[alloc_slot])
  else $error("command offered a busy slot");

  a_rsp_credits :
  assert property (@(posedge i_clk) disable iff (!checking)
    32'(credit_r) + 32'(busy_count) + 32'(u_rsp.slot_free_r) == RSP_SLOTS)
  else $error("response credits and busy slots disagree");

  a_rsp_order :
  assert property (@(posedge i_clk) disable iff (!checking) order_right)
  else $error("send order disagrees with the busy slots");

  a_rsp_order_distinct :
  assert property (@(posedge i_clk) disable iff (!checking) order_distinct)
  else $error("a slot twice in the send order, or a free slot in it");

  a_rsp_head_state :
  assert property (@(posedge i_clk) disable iff (!checking) head_state_right)
  else $error("head slot's target or beat counter past its command");

  a_rsp_busy_clean :
  assert property (@(posedge i_clk) disable iff (!checking) busy_clean == '1)
  else $error("busy slot with a malformed command");

  a_rsp_cpl_count :
  assert property (@(posedge i_clk) disable iff (!checking) 32'(u_rsp.cpl_count_r) <= CTAB_N)
  else $error("completion queue count out of range");

  a_rsp_free_pulse :
  assert property (@(posedge i_clk) disable iff (!checking)
    u_rsp.slot_free_r |-> 32'(busy_count) < RSP_SLOTS)
  else $error("slot freed while every slot is busy");
`endif

endmodule
