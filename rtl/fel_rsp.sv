// Direct response formatter
//
// Every response owns a slot from its P3 until its last flit leaves. A line response collects its
// beats from the four bank ports into the slot's line buffer, and the slots send in allocation
// order through one output register. The beat that the head slot needs next can bypass the buffer
// straight from its bank port, so a hit's first flit leaves the cycle after its beat arrives.
// Completions from the coherence table take any flit cycle first. One that finds its queue empty
// and the output register free goes straight to the register, and the others wait in the queue.
// An LL or an atomic answered at once gets its value from the data array a few cycles after its
// slot, and its slot waits for it.
module fel_rsp
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Commands, P3
    input  logic     i_cmd_valid,
    input  rsp_cmd_t i_cmd,
    output rsp_idx_t o_alloc_slot,

    // Beats from the data array, one port per bank
    input logic     [BEATS-1:0] i_beat_valid,
    input rsp_idx_t [BEATS-1:0] i_beat_slot,
    input data_t    [BEATS-1:0] i_beat_data,
    input poison_t  [BEATS-1:0] i_beat_poison,

    // Atomic answer values from the data array
    input logic                  i_value_valid,
    input rsp_idx_t              i_value_slot,
    input logic                  i_value_poison,
    input logic     [WORD_W-1:0] i_value,

    // Completions from the coherence table
    input  logic      i_cpl_valid,
    input  held_rsp_t i_cpl,
    output logic      o_cpl_ready,

    // Direct response port
    output logic       o_drsp_valid,
    input  logic       i_drsp_ready,
    output drsp_flit_t o_drsp_flit,

    output logic o_slot_free
);

  localparam int unsigned TARGET_W = (MSHR_TARGETS > 1) ? $clog2(MSHR_TARGETS) : 1;
  localparam int unsigned SLOT_CNT_W = $clog2(RSP_SLOTS + 1);
  localparam int unsigned CPL_CNT_W = $clog2(CTAB_N + 1);

  typedef logic [TARGET_W-1:0] target_idx_t;
  typedef logic [MSHR_TARGETS-1:0] target_mask_t;
  typedef logic [CTAB_IDX_W-1:0] cpl_ptr_t;

  // ---------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------
  logic     [RSP_SLOTS-1:0]            slot_busy_r;
  // An atomic answer is one word, so poison[1] of a slot's command stays zero
  rsp_cmd_t [RSP_SLOTS-1:0]            slot_cmd_r;
  logic     [RSP_SLOTS-1:0][BEATS-1:0] slot_present_r;
  logic     [RSP_SLOTS-1:0]            slot_value_r;
  data_t    [RSP_SLOTS-1:0][BEATS-1:0] slot_data_r;
  poison_t  [RSP_SLOTS-1:0][BEATS-1:0] slot_poison_r;

  logic                                slot_release;
  rsp_idx_t                            head_slot;

  // Lowest free slot
  always_comb begin
    o_alloc_slot = '0;
    for (int s = RSP_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_r[s]) begin
        o_alloc_slot = rsp_idx_t'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r    <= '0;
      slot_present_r <= '0;
      slot_value_r   <= '0;
    end else begin
      if (slot_release) begin
        slot_busy_r[head_slot] <= 1'b0;
      end
      if (i_cmd_valid) begin
        slot_busy_r[i_cmd.slot]    <= 1'b1;
        slot_present_r[i_cmd.slot] <= '0;
        slot_value_r[i_cmd.slot]   <= !i_cmd.value_pending;
      end
      if (i_value_valid) begin
        slot_value_r[i_value_slot] <= 1'b1;
      end
      for (int unsigned k = 0; k < BEATS; k++) begin
        if (i_beat_valid[k]) begin
          slot_present_r[i_beat_slot[k]][k] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid) begin
      slot_cmd_r[i_cmd.slot] <= i_cmd;
    end
    if (i_value_valid) begin
      slot_cmd_r[i_value_slot].value     <= i_value;
      slot_cmd_r[i_value_slot].poison[0] <= i_value_poison;
    end
    for (int unsigned k = 0; k < BEATS; k++) begin
      if (i_beat_valid[k]) begin
        slot_data_r[i_beat_slot[k]][k]   <= i_beat_data[k];
        slot_poison_r[i_beat_slot[k]][k] <= i_beat_poison[k];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Send order of the slots
  // ---------------------------------------------------------------------
  rsp_idx_t [ RSP_SLOTS-1:0] order_r;
  rsp_idx_t                  order_head_r;
  rsp_idx_t                  order_tail_r;
  logic     [SLOT_CNT_W-1:0] order_count_r;

  function automatic rsp_idx_t next_order(rsp_idx_t ptr);
    return (ptr == rsp_idx_t'(RSP_SLOTS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_head_r  <= '0;
      order_tail_r  <= '0;
      order_count_r <= '0;
    end else begin
      if (i_cmd_valid) begin
        order_tail_r <= next_order(order_tail_r);
      end
      if (slot_release) begin
        order_head_r <= next_order(order_head_r);
      end
      order_count_r <= order_count_r + SLOT_CNT_W'(i_cmd_valid) - SLOT_CNT_W'(slot_release);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid) begin
      order_r[order_tail_r] <= i_cmd.slot;
    end
  end

  // ---------------------------------------------------------------------
  // Completion queue
  // ---------------------------------------------------------------------
  // A completion's atomic answer is one word, so its poison[1] stays zero
  held_rsp_t [   CTAB_N-1:0] cpl_r;
  cpl_ptr_t                  cpl_head_r;
  cpl_ptr_t                  cpl_tail_r;
  logic      [CPL_CNT_W-1:0] cpl_count_r;
  logic                      cpl_push;
  logic                      cpl_pop;
  logic                      cpl_direct;
  logic                      cpl_pending;
  held_rsp_t                 cpl_head;

  function automatic cpl_ptr_t next_cpl(cpl_ptr_t ptr);
    return (ptr == cpl_ptr_t'(CTAB_N - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign o_cpl_ready = (cpl_count_r != CPL_CNT_W'(CTAB_N));
  assign cpl_push    = i_cpl_valid && o_cpl_ready && !cpl_direct;
  assign cpl_pending = (cpl_count_r != '0);
  assign cpl_head    = cpl_r[cpl_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cpl_head_r  <= '0;
      cpl_tail_r  <= '0;
      cpl_count_r <= '0;
    end else begin
      if (cpl_push) begin
        cpl_tail_r <= next_cpl(cpl_tail_r);
      end
      if (cpl_pop) begin
        cpl_head_r <= next_cpl(cpl_head_r);
      end
      cpl_count_r <= cpl_count_r + CPL_CNT_W'(cpl_push) - CPL_CNT_W'(cpl_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (cpl_push) begin
      cpl_r[cpl_tail_r] <= i_cpl;
    end
  end

  // ---------------------------------------------------------------------
  // Next flit of the head slot
  // ---------------------------------------------------------------------
  target_idx_t  target_r;
  beat_t        beat_r;
  // The slot field of a stored command is its own index
  // verilator lint_off UNUSEDSIGNAL
  rsp_cmd_t     head_cmd;
  // verilator lint_on UNUSEDSIGNAL
  logic         head_pending;
  target_mask_t target_left;
  target_idx_t  target_now;
  logic         target_more;
  logic         head_line;
  logic         beat_bypass;
  logic         beat_ready;
  data_t        beat_data;
  poison_t      beat_poison;
  logic         head_flit_valid;
  logic         head_last_flit;
  drsp_flit_t   head_flit;

  assign head_slot    = order_r[order_head_r];
  assign head_pending = (order_count_r != '0);
  assign head_cmd     = slot_cmd_r[head_slot];
  assign head_line    = (head_cmd.op == DRSP_LINE);

  // Targets left, from the current one on
  always_comb begin
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      target_left[t] = head_cmd.target_valid[t] && (target_idx_t'(t) >= target_r);
    end
    target_now  = '0;
    target_more = 1'b0;
    for (int t = MSHR_TARGETS - 1; t >= 0; t--) begin
      if (target_left[t]) begin
        target_now = target_idx_t'(t);
      end
    end
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      if (target_left[t] && target_idx_t'(t) > target_now) begin
        target_more = 1'b1;
      end
    end
  end

  // Beat from the buffer, or straight from its bank port in the cycle it arrives
  assign beat_bypass = i_beat_valid[beat_r] && (i_beat_slot[beat_r] == head_slot);
  assign beat_ready = slot_present_r[head_slot][beat_r] || beat_bypass;
  assign beat_data   = slot_present_r[head_slot][beat_r] ? slot_data_r[head_slot][beat_r]
                                                         : i_beat_data[beat_r];
  assign beat_poison = slot_present_r[head_slot][beat_r] ? slot_poison_r[head_slot][beat_r]
                                                         : i_beat_poison[beat_r];

  assign head_flit_valid = head_pending && (!head_line || beat_ready) && slot_value_r[head_slot];
  assign head_last_flit = !target_more && (!head_line || beat_r == beat_t'(BEATS - 1));

  always_comb begin
    head_flit      = '0;
    head_flit.dst  = head_cmd.target[target_now].dst;
    head_flit.tid  = head_cmd.target[target_now].tid;
    head_flit.op   = head_cmd.op;
    head_flit.last = 1'b1;
    if (head_line) begin
      head_flit.beat   = beat_r;
      head_flit.last   = (beat_r == beat_t'(BEATS - 1));
      head_flit.poison = beat_poison;
      head_flit.epoch  = head_cmd.epoch;
      head_flit.data   = beat_data;
    end
    if (head_cmd.op == DRSP_ERROR) begin
      head_flit.err = head_cmd.err;
    end
    if (head_cmd.op inside {DRSP_LL, DRSP_SC, DRSP_ATOMIC}) begin
      head_flit.poison = head_cmd.poison;
      head_flit.data   = data_t'(head_cmd.value);
    end
  end

  // ---------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------
  logic       out_valid_r;
  drsp_flit_t out_flit_r;
  logic       out_free;
  logic       head_take;
  logic       slot_free_r;
  // The valid flag of a completion is implied by the queue or by i_cpl_valid
  // verilator lint_off UNUSEDSIGNAL
  held_rsp_t  cpl_next;
  // verilator lint_on UNUSEDSIGNAL
  drsp_flit_t cpl_flit;

  assign out_free     = !out_valid_r || i_drsp_ready;
  assign cpl_pop      = cpl_pending && out_free;
  assign cpl_direct   = i_cpl_valid && !cpl_pending && out_free;
  assign head_take    = head_flit_valid && out_free && !cpl_pending && !i_cpl_valid;
  assign slot_release = head_take && head_last_flit;

  assign cpl_next     = cpl_pending ? cpl_head : i_cpl;

  always_comb begin
    cpl_flit        = '0;
    cpl_flit.dst    = cpl_next.dst;
    cpl_flit.tid    = cpl_next.tid;
    cpl_flit.op     = cpl_next.op;
    cpl_flit.last   = 1'b1;
    cpl_flit.poison = cpl_next.poison;
    cpl_flit.data   = data_t'(cpl_next.value);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      target_r    <= '0;
      beat_r      <= '0;
      slot_free_r <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_r <= cpl_pending || i_cpl_valid || head_flit_valid;
      end
      if (head_take) begin
        if (slot_release) begin
          target_r <= '0;
          beat_r   <= '0;
        end else if (!head_line || beat_r == beat_t'(BEATS - 1)) begin
          target_r <= target_now + 1'b1;
          beat_r   <= '0;
        end else begin
          beat_r <= beat_r + 1'b1;
        end
      end
      slot_free_r <= slot_release;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cpl_pop || cpl_direct) begin
      out_flit_r <= cpl_flit;
    end else if (head_take) begin
      out_flit_r <= head_flit;
    end
  end

  assign o_drsp_valid = out_valid_r;
  assign o_drsp_flit  = out_flit_r;
  assign o_slot_free  = slot_free_r;

`ifndef SYNTHESIS
  // Flit held until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_drsp_valid && !i_drsp_ready) |=> (o_drsp_valid && $stable(
      o_drsp_flit
  )));

  // A command takes the free slot it was offered
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid |-> (!slot_busy_r[i_cmd.slot] && i_cmd.slot == o_alloc_slot)
  );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid |-> (i_cmd.target_valid != '0)
  );
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count_r <= SLOT_CNT_W'(RSP_SLOTS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(order_count_r) == $countones(
      slot_busy_r
  ));

  // Beats only into a live line slot, once each
  for (genvar k = 0; k < BEATS; k++) begin : g_beat_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid[k] |-> (slot_busy_r[i_beat_slot[k]]
                           && slot_cmd_r[i_beat_slot[k]].op == DRSP_LINE
                           && !slot_present_r[i_beat_slot[k]][k])
    );
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_count_r <= CPL_CNT_W'(CTAB_N));

  // A completion offered is taken into the queue or the output register
  a_cpl_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cpl_valid && o_cpl_ready |-> $onehot(
      {cpl_push, cpl_direct}
  ))
  else $error("fel_rsp: completion neither queued nor sent");

  // A completion that finds the queue empty and the register free leaves it the next cycle
  a_cpl_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cpl_direct |=> o_drsp_valid && o_drsp_flit.op == $past(
      i_cpl.op
  ) && o_drsp_flit.tid == $past(
      i_cpl.tid
  ) && o_drsp_flit.dst == $past(
      i_cpl.dst
  ))
  else $error("fel_rsp: completion with the port free not offered the next cycle");

  // Invariant of the induction proof: the send order holds every busy slot exactly once
  logic [RSP_SLOTS-1:0] in_order;
  logic                 order_once;

  always_comb begin
    in_order   = '0;
    order_once = 1'b1;
    for (int unsigned i = 0; i < RSP_SLOTS; i++) begin
      int unsigned position;
      position = 32'(order_head_r) + i;
      if (position >= RSP_SLOTS) position = position - RSP_SLOTS;
      if (i < 32'(order_count_r)) begin
        order_once = order_once && !in_order[order_r[position]];
        in_order[order_r[position]] = 1'b1;
      end
    end
  end

  a_order_holds_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_once && in_order == slot_busy_r)
  else $error("fel_rsp: send order does not hold every busy slot exactly once");

  // A value only into a live slot that waits for it
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_value_valid |-> (slot_busy_r[i_value_slot] && !slot_value_r[i_value_slot]
                       && slot_cmd_r[i_value_slot].value_pending)
  );
`endif

endmodule
