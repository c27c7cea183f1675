// DMA write side. An AW takes a free write buffer slot, and the W beats fill the slots' rows and
// byte masks in AW order. A complete slot is offered to the ingress once every earlier write of
// its AWID has completed, and a refused one completes there instead. Completions queue for the B
// channel in AWID order, and a slot frees at its B handshake but never before the data unit's last
// read of it, five cycles after the P3 report.
module fel_dma_wr
  import fel_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input slice_t i_slice_id,
    input logic   i_ready,

    // AW
    input  logic                 i_dma_awvalid,
    output logic                 o_dma_awready,
    input  logic  [DMA_ID_W-1:0] i_dma_awid,
    input  addr_t                i_dma_awaddr,
    input  logic  [         7:0] i_dma_awlen,
    input  logic  [         2:0] i_dma_awsize,
    input  logic  [         1:0] i_dma_awburst,

    // W
    input  logic  i_dma_wvalid,
    output logic  o_dma_wready,
    input  data_t i_dma_wdata,
    input  be_t   i_dma_wstrb,

    // B
    output logic                o_dma_bvalid,
    input  logic                i_dma_bready,
    output logic [DMA_ID_W-1:0] o_dma_bid,
    output logic [         1:0] o_dma_bresp,

    // Offer to the ingress
    output logic       o_op_valid,
    input  logic       i_op_ready,
    output line_t      o_op_line,
    output wbuf_idx_t  o_op_slot,
    output logic       o_op_full,
    output req_class_t o_op_class,

    // Class of each AWID
    input dma_class_map_t i_class_map,

    // Data unit reads
    input  logic      [BEATS-1:0] i_wbuf_re,
    input  wbuf_idx_t [BEATS-1:0] i_wbuf_slot,
    output data_t     [BEATS-1:0] o_wbuf_data,
    output be_t       [BEATS-1:0] o_wbuf_be,

    // Completions
    input dma_wr_done_t i_done,
    input logic         i_ctab_b_valid,
    input wbuf_idx_t    i_ctab_b_slot,

    // Refused bursts
    output logic                 o_err_valid,
    output addr_t                o_err_addr,
    output logic  [DMA_ID_W-1:0] o_err_id,
    output logic                 o_err_slverr,

    output logic o_idle
);

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // The last read of a slot is bank 3 of a merged write in P3 + 5
  localparam int unsigned LAST_READ = 5;
  localparam int unsigned HOLD_W = $clog2(LAST_READ + 1);
  localparam int unsigned QUEUE_W = $clog2(DMA_WBUF_N + 1);
  localparam int unsigned BQ_PUSH_N = 3;

  typedef logic [DMA_WBUF_N-1:0] slot_mask_t;
  typedef logic [DMA_ID_W-1:0] dma_id_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [HOLD_W-1:0] hold_t;
  typedef logic [QUEUE_W-1:0] queue_count_t;

  function automatic wbuf_idx_t next_idx(wbuf_idx_t idx);
    return (32'(idx) == DMA_WBUF_N - 1) ? '0 : idx + wbuf_idx_t'(1);
  endfunction

  function automatic slot_mask_t slot_bit(wbuf_idx_t idx);
    return slot_mask_t'(1) << idx;
  endfunction

  function automatic wbuf_idx_t lowest(slot_mask_t mask);
    wbuf_idx_t idx;
    idx = '0;
    for (int slot = DMA_WBUF_N - 1; slot >= 0; slot--) begin
      if (mask[slot]) begin
        idx = wbuf_idx_t'(slot);
      end
    end
    return idx;
  endfunction

  // Slot flags
  slot_mask_t                         free_r;
  slot_mask_t                         free_nxt;
  slot_mask_t                         filled_r;
  slot_mask_t                         filled_nxt;
  slot_mask_t                         issued_r;
  slot_mask_t                         issued_nxt;
  slot_mask_t                         reported_r;
  slot_mask_t                         reported_nxt;
  slot_mask_t                         done_r;
  slot_mask_t                         done_nxt;
  slot_mask_t                         b_taken_r;
  slot_mask_t                         b_taken_nxt;
  hold_t        [DMA_WBUF_N-1:0]      hold_r;
  hold_t        [DMA_WBUF_N-1:0]      hold_nxt;

  // Row s holds the older slots (older) and the older unfinished slots of its AWID (after)
  slot_mask_t   [DMA_WBUF_N-1:0]      older_r;
  slot_mask_t   [DMA_WBUF_N-1:0]      older_nxt;
  slot_mask_t   [DMA_WBUF_N-1:0]      after_r;
  slot_mask_t   [DMA_WBUF_N-1:0]      after_nxt;

  // Burst of each slot, and its W progress
  dma_id_t      [DMA_WBUF_N-1:0]      id_r;
  line_t        [DMA_WBUF_N-1:0]      line_r;
  logic         [DMA_WBUF_N-1:0]      refused_r;
  logic         [DMA_WBUF_N-1:0]      slverr_r;
  offset_t      [DMA_WBUF_N-1:0]      offset_r;
  logic         [DMA_WBUF_N-1:0][2:0] size_r;
  logic         [DMA_WBUF_N-1:0][1:0] burst_r;
  logic         [DMA_WBUF_N-1:0][3:0] wrap_len_r;
  logic         [DMA_WBUF_N-1:0][7:0] left_r;
  req_class_t   [DMA_WBUF_N-1:0]      class_r;

  // AW
  logic                               awready_r;
  wbuf_idx_t                          alloc_slot_r;
  logic                               aw_take;
  slot_mask_t                         alloc;
  logic                               aw_refused;
  logic                               aw_slverr;
  slot_mask_t                         same_id;

  // W order queue
  wbuf_idx_t    [DMA_WBUF_N-1:0]      wq_slot_r;
  wbuf_idx_t                          wq_head_r;
  wbuf_idx_t                          wq_tail_r;
  queue_count_t                       wq_count_r;
  queue_count_t                       wq_count_nxt;
  logic                               wready_r;
  logic                               w_take;
  wbuf_idx_t                          w_slot;
  logic                               w_last;
  be_t                                w_lanes;
  offset_t                            w_next;

  // Offer
  logic                               op_valid_r;
  line_t                              op_line_r;
  wbuf_idx_t                          op_slot_r;
  logic                               op_full_r;
  req_class_t                         op_class_r;
  slot_mask_t                         full;
  slot_mask_t                         eligible;
  slot_mask_t                         pick;
  wbuf_idx_t                          pick_slot;
  logic                               pick_valid;
  slot_mask_t                         picked;
  logic                               offer_load;

  // Completions and the B queue
  slot_mask_t                         report;
  slot_mask_t                         completing;
  logic         [ BQ_PUSH_N-1:0]      bq_push;
  wbuf_idx_t    [ BQ_PUSH_N-1:0]      bq_push_slot;
  wbuf_idx_t    [   BQ_PUSH_N:0]      bq_position;
  wbuf_idx_t                          position;
  wbuf_idx_t    [DMA_WBUF_N-1:0]      bq_slot_r;
  dma_id_t      [DMA_WBUF_N-1:0]      bq_id_r;
  logic         [DMA_WBUF_N-1:0][1:0] bq_resp_r;
  wbuf_idx_t                          bq_head_r;
  wbuf_idx_t                          bq_tail_r;
  queue_count_t                       bq_count_r;
  queue_count_t                       bq_count_nxt;
  logic                               bvalid_r;
  logic                               b_take;
  slot_mask_t                         b_slot;
  slot_mask_t                         release_slot;

  // Refusal report
  logic                               err_valid_r;
  addr_t                              err_addr_r;
  dma_id_t                            err_id_r;
  logic                               err_slverr_r;

  // ---------------------------------------------------------------------------------------------
  // AW
  // ---------------------------------------------------------------------------------------------
  fel_dma_check u_check (
      .i_slice_id  (i_slice_id),
      .i_addr_slice(i_dma_awaddr[OFFSET_W+:SLICE_W]),
      .i_offset    (i_dma_awaddr[OFFSET_W-1:0]),
      .i_len       (i_dma_awlen),
      .i_size      (i_dma_awsize),
      .i_burst     (i_dma_awburst),
      .o_refused   (aw_refused),
      .o_slverr    (aw_slverr)
  );

  // AWREADY opens with the array clear, in the same cycle as ARREADY
  assign aw_take = i_dma_awvalid && o_dma_awready;
  assign alloc   = aw_take ? slot_bit(alloc_slot_r) : '0;

  always_comb begin
    for (int unsigned slot = 0; slot < DMA_WBUF_N; slot++) begin
      same_id[slot] = id_r[slot] == i_dma_awid;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // W
  // ---------------------------------------------------------------------------------------------
  assign w_take = i_dma_wvalid && wready_r;
  assign w_slot = wq_slot_r[wq_head_r];
  assign w_last = left_r[w_slot] == '0;

  fel_dma_beat u_beat (
      .i_offset  (offset_r[w_slot]),
      .i_size    (size_r[w_slot]),
      .i_burst   (burst_r[w_slot]),
      .i_wrap_len(wrap_len_r[w_slot]),
      .o_next    (w_next),
      .o_lanes   (w_lanes)
  );

  fel_dma_wbuf u_wbuf (
      .i_clk       (i_clk),
      .i_clear     (aw_take),
      .i_clear_slot(alloc_slot_r),
      .i_we        (w_take && !refused_r[w_slot]),
      .i_slot      (w_slot),
      .i_beat      (offset_r[w_slot][OFFSET_W-1-:BEAT_W]),
      .i_data      (i_dma_wdata),
      .i_be        (w_lanes & i_dma_wstrb),
      .i_re        (i_wbuf_re),
      .i_rd_slot   (i_wbuf_slot),
      .o_data      (o_wbuf_data),
      .o_be        (o_wbuf_be),
      .o_full      (full)
  );

  assign wq_count_nxt = wq_count_r + queue_count_t'(aw_take) - queue_count_t'(w_take && w_last);

  // ---------------------------------------------------------------------------------------------
  // Offer, oldest first among complete slots whose AWID has nothing older unfinished
  // ---------------------------------------------------------------------------------------------

  // The offer register reloads only once empty, which keeps the ingress's grant off this path.
  // Refused slots complete here and need no offer register.
  always_comb begin
    for (int unsigned slot = 0; slot < DMA_WBUF_N; slot++) begin
      eligible[slot] = !free_r[slot] && filled_r[slot] && !issued_r[slot] && (after_r[slot] == '0)
                    && (refused_r[slot] || !op_valid_r);
    end
    for (int unsigned slot = 0; slot < DMA_WBUF_N; slot++) begin
      pick[slot] = eligible[slot] && ((older_r[slot] & eligible) == '0);
    end
  end

  assign pick_valid = |eligible;
  assign pick_slot  = lowest(pick);
  assign offer_load = pick_valid && !refused_r[pick_slot];
  assign picked     = pick_valid ? slot_bit(pick_slot) : '0;

  // ---------------------------------------------------------------------------------------------
  // Completions, pushed in the order coherence retirement, P3 report, refused slot
  // ---------------------------------------------------------------------------------------------
  assign report     = i_done.valid ? slot_bit(i_done.slot) : '0;

  always_comb begin
    bq_push[0]      = i_ctab_b_valid;
    bq_push_slot[0] = i_ctab_b_slot;
    bq_push[1]      = i_done.valid && i_done.b_now;
    bq_push_slot[1] = i_done.slot;
    bq_push[2]      = pick_valid && refused_r[pick_slot];
    bq_push_slot[2] = pick_slot;
    completing      = '0;
    position        = bq_tail_r;
    for (int unsigned push = 0; push < BQ_PUSH_N; push++) begin
      bq_position[push] = position;
      if (bq_push[push]) begin
        completing = completing | slot_bit(bq_push_slot[push]);
        position   = next_idx(position);
      end
    end
    bq_position[BQ_PUSH_N] = position;
  end

  assign b_take = bvalid_r && i_dma_bready;
  assign b_slot = b_take ? slot_bit(bq_slot_r[bq_head_r]) : '0;

  assign bq_count_nxt = bq_count_r + queue_count_t'(bq_push[0]) + queue_count_t'(bq_push[1])
                      + queue_count_t'(bq_push[2]) - queue_count_t'(b_take);

  // ---------------------------------------------------------------------------------------------
  // Slot life
  // ---------------------------------------------------------------------------------------------

  // The data unit reads a slot up to five cycles after its report, so the slot is kept that long
  // even when its B has already been taken. Free is registered, and a new AW cannot clear the
  // mask before the last read has registered it.
  always_comb begin
    for (int unsigned slot = 0; slot < DMA_WBUF_N; slot++) begin
      if (report[slot]) begin
        hold_nxt[slot] = hold_t'(LAST_READ);
      end else if (hold_r[slot] != '0) begin
        hold_nxt[slot] = hold_r[slot] - hold_t'(1);
      end else begin
        hold_nxt[slot] = '0;
      end
      release_slot[slot] = !free_r[slot] && (b_taken_r[slot] || b_slot[slot])
                        && (hold_nxt[slot] == '0);
    end
  end

  always_comb begin
    free_nxt     = (free_r | release_slot) & ~alloc;
    filled_nxt   = filled_r & ~alloc;
    issued_nxt   = (issued_r | picked) & ~alloc;
    reported_nxt = (reported_r | report) & ~alloc;
    done_nxt     = (done_r | completing) & ~alloc;
    b_taken_nxt  = (b_taken_r | b_slot) & ~alloc;
    if (w_take && w_last) begin
      filled_nxt[w_slot] = 1'b1;
    end

    // A new slot is younger than every slot in use and waits for its AWID's unfinished ones
    for (int unsigned slot = 0; slot < DMA_WBUF_N; slot++) begin
      older_nxt[slot] = older_r[slot] & ~alloc;
      after_nxt[slot] = after_r[slot] & ~completing;
    end
    if (aw_take) begin
      older_nxt[alloc_slot_r] = ~free_r;
      after_nxt[alloc_slot_r] = ~free_r & ~done_r & ~completing & same_id;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r       <= '1;
      filled_r     <= '0;
      issued_r     <= '0;
      reported_r   <= '0;
      done_r       <= '0;
      b_taken_r    <= '0;
      hold_r       <= '0;
      older_r      <= '0;
      after_r      <= '0;
      awready_r    <= 1'b1;
      alloc_slot_r <= '0;
      wq_head_r    <= '0;
      wq_tail_r    <= '0;
      wq_count_r   <= '0;
      wready_r     <= 1'b0;
      op_valid_r   <= 1'b0;
      bq_head_r    <= '0;
      bq_tail_r    <= '0;
      bq_count_r   <= '0;
      bvalid_r     <= 1'b0;
      err_valid_r  <= 1'b0;
    end else begin
      free_r       <= free_nxt;
      filled_r     <= filled_nxt;
      issued_r     <= issued_nxt;
      reported_r   <= reported_nxt;
      done_r       <= done_nxt;
      b_taken_r    <= b_taken_nxt;
      hold_r       <= hold_nxt;
      older_r      <= older_nxt;
      after_r      <= after_nxt;
      awready_r    <= free_nxt != '0;
      alloc_slot_r <= lowest(free_nxt);
      wq_count_r   <= wq_count_nxt;
      wready_r     <= i_ready && (wq_count_nxt != '0);
      bq_count_r   <= bq_count_nxt;
      bvalid_r     <= i_ready && (bq_count_nxt != '0);
      err_valid_r  <= aw_take && aw_refused;

      if (aw_take) begin
        wq_tail_r <= next_idx(wq_tail_r);
      end
      if (w_take && w_last) begin
        wq_head_r <= next_idx(wq_head_r);
      end

      if (offer_load) begin
        op_valid_r <= 1'b1;
      end else if (i_op_ready) begin
        op_valid_r <= 1'b0;
      end

      if (b_take) begin
        bq_head_r <= next_idx(bq_head_r);
      end
      bq_tail_r <= bq_position[BQ_PUSH_N];
    end
  end

  // Payload, written before it is read
  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      id_r[alloc_slot_r]       <= i_dma_awid;
      line_r[alloc_slot_r]     <= i_dma_awaddr[ADDR_W-1:OFFSET_W];
      refused_r[alloc_slot_r]  <= aw_refused;
      slverr_r[alloc_slot_r]   <= aw_slverr;
      offset_r[alloc_slot_r]   <= i_dma_awaddr[OFFSET_W-1:0];
      size_r[alloc_slot_r]     <= i_dma_awsize;
      burst_r[alloc_slot_r]    <= i_dma_awburst;
      wrap_len_r[alloc_slot_r] <= i_dma_awlen[3:0];
      left_r[alloc_slot_r]     <= i_dma_awlen;
      class_r[alloc_slot_r]    <= i_class_map[i_dma_awid];
      wq_slot_r[wq_tail_r]     <= alloc_slot_r;
      err_addr_r               <= i_dma_awaddr;
      err_id_r                 <= i_dma_awid;
      err_slverr_r             <= aw_slverr;
    end

    if (w_take) begin
      offset_r[w_slot] <= w_next;
      left_r[w_slot]   <= left_r[w_slot] - 8'd1;
    end

    if (offer_load) begin
      op_line_r  <= line_r[pick_slot];
      op_slot_r  <= pick_slot;
      op_full_r  <= full[pick_slot];
      op_class_r <= class_r[pick_slot];
    end

    for (int unsigned push = 0; push < BQ_PUSH_N; push++) begin
      if (bq_push[push]) begin
        bq_slot_r[bq_position[push]] <= bq_push_slot[push];
        bq_id_r[bq_position[push]]   <= id_r[bq_push_slot[push]];
        if (!refused_r[bq_push_slot[push]]) begin
          bq_resp_r[bq_position[push]] <= AXI_RESP_OKAY;
        end else if (slverr_r[bq_push_slot[push]]) begin
          bq_resp_r[bq_position[push]] <= AXI_RESP_SLVERR;
        end else begin
          bq_resp_r[bq_position[push]] <= AXI_RESP_DECERR;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign o_dma_awready = awready_r && i_ready;
  assign o_dma_wready  = wready_r;
  assign o_dma_bvalid  = bvalid_r;
  assign o_dma_bid     = bq_id_r[bq_head_r];
  assign o_dma_bresp   = bq_resp_r[bq_head_r];
  assign o_op_valid    = op_valid_r;
  assign o_op_line     = op_line_r;
  assign o_op_slot     = op_slot_r;
  assign o_op_full     = op_full_r;
  assign o_op_class    = op_class_r;
  assign o_err_valid   = err_valid_r;
  assign o_err_addr    = err_addr_r;
  assign o_err_id      = err_id_r;
  assign o_err_slverr  = err_slverr_r;
  assign o_idle        = free_r == '1;

`ifndef SYNTHESIS
  // Channels
  a_aw_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_take |-> free_r[alloc_slot_r])
  else $error("fel_dma_wr: AW taken into a slot in use");

  a_w_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dma_wready |-> (wq_count_r != '0) && !filled_r[w_slot] && !free_r[w_slot])
  else $error("fel_dma_wr: WREADY with no slot expecting beats");

  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dma_bvalid && !i_dma_bready |=> o_dma_bvalid && $stable(
      {o_dma_bid, o_dma_bresp}
  ))
  else $error("fel_dma_wr: B withdrawn or changed before its handshake");

  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid && !i_op_ready |=> o_op_valid && $stable(
      {o_op_line, o_op_slot, o_op_full, o_op_class}
  ))
  else $error("fel_dma_wr: offer withdrawn or changed before the ingress took it");

  a_aw_quiet_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ready |-> !o_dma_awready)
  else $error("fel_dma_wr: AW taken before the array clear");

  a_quiet_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_ready
  ) |-> !o_dma_wready && !o_dma_bvalid)
  else $error("fel_dma_wr: a DMA channel active before the array clear");

  // Queues
  a_wq_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_count_r <= queue_count_t'(DMA_WBUF_N))
  else $error("fel_dma_wr: W order queue over its size");

  a_bq_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(bq_count_r) + 32'(bq_push[0]) + 32'(bq_push[1]) + 32'(bq_push[2]) <= DMA_WBUF_N)
  else $error("fel_dma_wr: B queue overflow");

  a_b_completed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dma_bvalid |-> (bq_count_r != '0) && done_r[bq_slot_r[bq_head_r]] && !b_taken_r[bq_slot_r[bq_head_r]])
  else $error("fel_dma_wr: B of a slot that has not completed or was answered");

  // Pick
  a_pick_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pick
  ) && (pick_valid == (pick != '0)))
  else $error("fel_dma_wr: age order picked no slot or several");

  // Completions
  a_report_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done.valid |-> issued_r[i_done.slot] && !refused_r[i_done.slot] && !reported_r[i_done.slot]
                     && !(op_valid_r && op_slot_r == i_done.slot))
  else $error("fel_dma_wr: P3 report of a write that is not in the pipeline or was reported");

  a_ctab_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctab_b_valid |-> reported_r[i_ctab_b_slot] && !done_r[i_ctab_b_slot])
  else $error("fel_dma_wr: coherence B of a write not reported or already complete");

  a_complete_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((completing & done_r) == '0)
    && ($countones(
      completing
  ) == $countones(
      bq_push
  )))
  else $error("fel_dma_wr: a write completed twice");

  // Reads
  for (genvar bank = 0; bank < BEATS; bank++) begin : g_read_checks
    a_read_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wbuf_re[bank] |-> issued_r[i_wbuf_slot[bank]] && !refused_r[i_wbuf_slot[bank]]
                          && !free_r[i_wbuf_slot[bank]]
                          && (!reported_r[i_wbuf_slot[bank]] || hold_r[i_wbuf_slot[bank]] != '0))
    else $error("fel_dma_wr: bank read of a slot outside its read window");
  end

  // Per slot
  for (genvar slot = 0; slot < DMA_WBUF_N; slot++) begin : g_slot_checks
    a_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issued_r[slot] || completing[slot]) |-> after_r[slot] == '0)
    else $error("fel_dma_wr: write issued before an earlier write of its AWID completed");

    a_free_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_r[slot] |-> (hold_r[slot] == '0) && (after_r[slot] == '0) && !older_r[slot][slot])
    else $error("fel_dma_wr: free slot with state left");

    a_done_after_report :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !free_r[slot] && done_r[slot] && !refused_r[slot] |-> reported_r[slot])
    else $error("fel_dma_wr: accepted write completed without a P3 report");

    a_state_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !free_r[slot] |-> (!done_r[slot] || issued_r[slot]) && (!issued_r[slot] || filled_r[slot]))
    else $error("fel_dma_wr: slot flags out of order");

    for (genvar other = 0; other < DMA_WBUF_N; other++) begin : g_pair
      if (other != slot) begin : g_other
        a_one_in_flight :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          issued_r[slot] && !done_r[slot] && issued_r[other] && !done_r[other]
          |-> id_r[slot] != id_r[other])
        else $error("fel_dma_wr: two writes of one AWID between offer and completion");

        a_free_not_waited :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          free_r[other] |-> !after_r[slot][other])
        else $error("fel_dma_wr: a slot waits for a free slot");

        a_age_total :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !free_r[slot] && !free_r[other] |-> older_r[slot][other] != older_r[other][slot])
        else $error("fel_dma_wr: two slots in use without an age order");
      end
    end
  end

  // Record of every slot kept from the ports alone, for the checks below. A refused write
  // counts as complete from its AW, and its place among the Bs of its AWID is checked by its
  // response.
  slot_mask_t                       rec_used_r;
  slot_mask_t                       rec_used_nxt;
  slot_mask_t                       rec_refused_r;
  slot_mask_t                       rec_filled_r;
  slot_mask_t                       rec_taken_r;
  slot_mask_t                       rec_reported_r;
  slot_mask_t                       rec_owed_r;
  slot_mask_t                       rec_done_r;
  slot_mask_t                       rec_b_taken_r;
  slot_mask_t                       rec_b_taken_nxt;
  slot_mask_t [DMA_WBUF_N-1:0]      rec_older_r;
  dma_id_t    [DMA_WBUF_N-1:0]      rec_id_r;
  logic       [DMA_WBUF_N-1:0][1:0] rec_resp_r;
  logic       [DMA_WBUF_N-1:0][7:0] rec_left_r;
  hold_t      [DMA_WBUF_N-1:0]      rec_reads_r;
  hold_t      [DMA_WBUF_N-1:0]      rec_reads_nxt;
  slot_mask_t                       rec_window_nxt;
  slot_mask_t                       rec_w_waiting;
  slot_mask_t                       rec_b_waiting;
  logic                             rec_w_owned;
  wbuf_idx_t                        rec_w_owner;
  logic                             rec_b_owned;
  wbuf_idx_t                        rec_b_owner;
  logic                             rec_op_take;
  logic                             rec_b_expected;
  logic                             rec_offer_ordered;
  slot_mask_t                       rec_blocking;

  assign rec_op_take = o_op_valid && i_op_ready;

  always_comb begin
    rec_w_waiting = rec_used_r & ~rec_filled_r;
    rec_w_owned   = 1'b0;
    rec_w_owner   = '0;
    rec_b_owned   = 1'b0;
    rec_b_owner   = '0;
    for (int unsigned slot = 0; slot < DMA_WBUF_N; slot++) begin
      rec_b_waiting[slot] = rec_used_r[slot] && !rec_b_taken_r[slot] && rec_id_r[slot] == o_dma_bid;
    end
    for (int unsigned slot = 0; slot < DMA_WBUF_N; slot++) begin
      if (rec_w_waiting[slot] && (rec_older_r[slot] & rec_w_waiting) == '0) begin
        rec_w_owned = 1'b1;
        rec_w_owner = wbuf_idx_t'(slot);
      end
      if (rec_b_waiting[slot] && (rec_older_r[slot] & rec_b_waiting) == '0) begin
        rec_b_owned = 1'b1;
        rec_b_owner = wbuf_idx_t'(slot);
      end
    end

    // The data unit may read a slot from the offer's handshake to five cycles after its report
    for (int unsigned slot = 0; slot < DMA_WBUF_N; slot++) begin
      if (i_done.valid && i_done.slot == wbuf_idx_t'(slot)) begin
        rec_reads_nxt[slot] = hold_t'(LAST_READ);
      end else if (rec_reads_r[slot] != '0) begin
        rec_reads_nxt[slot] = rec_reads_r[slot] - hold_t'(1);
      end else begin
        rec_reads_nxt[slot] = '0;
      end
      rec_window_nxt[slot] = (rec_taken_r[slot] || (rec_op_take && o_op_slot == wbuf_idx_t'(slot)))
          && ((!rec_reported_r[slot] && !(i_done.valid && i_done.slot == wbuf_idx_t'(slot)))
              || rec_reads_nxt[slot] != '0);
    end
    rec_b_taken_nxt = rec_b_taken_r;
    if (o_dma_bvalid && i_dma_bready && rec_b_owned) begin
      rec_b_taken_nxt[rec_b_owner] = 1'b1;
    end
    rec_used_nxt = rec_used_r & ~(rec_b_taken_nxt & ~rec_window_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_used_r     <= '0;
      rec_filled_r   <= '0;
      rec_taken_r    <= '0;
      rec_reported_r <= '0;
      rec_owed_r     <= '0;
      rec_done_r     <= '0;
      rec_b_taken_r  <= '0;
      rec_reads_r    <= '0;
      rec_older_r    <= '0;
    end else begin
      rec_used_r     <= rec_used_nxt;
      rec_b_taken_r  <= rec_b_taken_nxt & rec_used_nxt;
      rec_reads_r    <= rec_reads_nxt;
      rec_filled_r   <= rec_filled_r & rec_used_nxt;
      rec_taken_r    <= rec_taken_r & rec_used_nxt;
      rec_reported_r <= rec_reported_r & rec_used_nxt;
      rec_owed_r     <= rec_owed_r & rec_used_nxt;
      rec_done_r     <= rec_done_r & rec_used_nxt;
      for (int unsigned slot = 0; slot < DMA_WBUF_N; slot++) begin
        rec_older_r[slot] <= rec_older_r[slot] & rec_used_nxt;
      end
      if (w_take && rec_w_owned && rec_left_r[rec_w_owner] == '0) begin
        rec_filled_r[rec_w_owner] <= 1'b1;
      end
      if (rec_op_take) begin
        rec_taken_r[o_op_slot] <= 1'b1;
      end
      if (i_done.valid) begin
        rec_reported_r[i_done.slot] <= 1'b1;
        rec_owed_r[i_done.slot]     <= !i_done.b_now;
        rec_done_r[i_done.slot]     <= i_done.b_now;
      end
      if (i_ctab_b_valid) begin
        rec_owed_r[i_ctab_b_slot] <= 1'b0;
        rec_done_r[i_ctab_b_slot] <= 1'b1;
      end
      if (aw_take) begin
        rec_used_r[alloc_slot_r]     <= 1'b1;
        rec_older_r[alloc_slot_r]    <= rec_used_nxt;
        rec_filled_r[alloc_slot_r]   <= 1'b0;
        rec_taken_r[alloc_slot_r]    <= 1'b0;
        rec_reported_r[alloc_slot_r] <= 1'b0;
        rec_owed_r[alloc_slot_r]     <= 1'b0;
        rec_done_r[alloc_slot_r]     <= aw_refused;
        rec_b_taken_r[alloc_slot_r]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_take && rec_w_owned) begin
      rec_left_r[rec_w_owner] <= rec_left_r[rec_w_owner] - 8'd1;
    end
    if (aw_take) begin
      rec_id_r[alloc_slot_r] <= i_dma_awid;
      rec_refused_r[alloc_slot_r] <= aw_refused;
      rec_resp_r[alloc_slot_r]    <= !aw_refused ? AXI_RESP_OKAY
                                   : aw_slverr ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      rec_left_r[alloc_slot_r] <= i_dma_awlen;
    end
  end

  // A B answers the oldest unanswered write of its AWID, which has completed, with its response.
  // An offer is of a write whose beats are all in, not yet taken or refused, and every earlier
  // write of its AWID has completed.
  always_comb begin
    for (int unsigned slot = 0; slot < DMA_WBUF_N; slot++) begin
      rec_blocking[slot] = rec_older_r[o_op_slot][slot] && rec_used_r[slot]
          && rec_id_r[slot] == rec_id_r[o_op_slot] && !rec_done_r[slot];
    end
    rec_b_expected = !o_dma_bvalid || (rec_b_owned && rec_done_r[rec_b_owner]
        && o_dma_bresp == rec_resp_r[rec_b_owner]);
    rec_offer_ordered = !o_op_valid || (rec_used_r[o_op_slot] && rec_filled_r[o_op_slot]
        && !rec_taken_r[o_op_slot] && !rec_refused_r[o_op_slot] && rec_blocking == '0);
  end

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_b_expected)
  else
    $error(
        "fel_dma_wr: B not for the oldest completed write of AWID %0d or with its BRESP", o_dma_bid
    );

  a_offer_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_offer_ordered)
  else
    $error(
        "fel_dma_wr: offer of a write not filled, taken, refused or behind an earlier write of its AWID"
    );

  // A slot is free exactly when its B has been taken and the data unit's reads are over
  a_slots_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r == ~rec_used_r)
  else $error("fel_dma_wr: slot freed before its B and last read, or kept after them");
`endif

endmodule
