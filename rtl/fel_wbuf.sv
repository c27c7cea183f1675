// Write-back buffer, pending-write list and AXI write engine
//
// A dirty victim takes a line buffer and a pending-write entry in P3, and its four beats arrive
// from the data banks over the next cycles. A complete line goes out as one AXI burst (AWID =
// pending-write entry), with W bursts in AW order. The line buffer frees after its last W beat, the
// pending-write entry at its B, and a second write of one line waits for the B of the first. A
// pending-write entry carries a flush-wait bit, and a running flush is done only when none is set.
module fel_wbuf
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation, P3
    output logic     [ WB_N-1:0] o_free_lb,
    output logic     [PWL_N-1:0] o_free_pwl,
    input  logic                 i_alloc_valid,
    input  wb_idx_t              i_alloc_lb,
    input  pwl_idx_t             i_alloc_pwl,
    input  line_t                i_alloc_line,

    // Victim beats from the data array, one port per bank
    input logic    [BEATS-1:0] i_wb_valid,
    input wb_idx_t [BEATS-1:0] i_wb_idx,
    input data_t   [BEATS-1:0] i_wb_data,
    input poison_t [BEATS-1:0] i_wb_poison,

    // Miss tracker
    input  line_t                i_lookup_line,
    output logic                 o_lookup_lb_hit,
    output wb_idx_t              o_lookup_lb_idx,
    output logic                 o_lookup_pwl_hit,
    output pwl_idx_t             o_lookup_pwl_idx,
    output logic     [ WB_N-1:0] o_lb_complete,
    input  wb_idx_t              i_lb_rd_idx,
    output data_t    [BEATS-1:0] o_lb_rd_data,
    output poison_t  [BEATS-1:0] o_lb_rd_poison,
    input  logic     [ WB_N-1:0] i_lb_pin,
    output logic                 o_b_done_valid,
    output pwl_idx_t             o_b_done_idx,

    // Wake-up
    output logic o_free_pulse,

    // Flush, range stable while a flush runs
    input  logic  i_flush_range,
    input  line_t i_flush_base,
    input  line_t i_flush_limit,
    input  logic  i_flush_mark,
    input  logic  i_flush_track,
    output logic  o_flush_wait,

    // AXI4 write address
    output logic                 o_axi_awvalid,
    input  logic                 i_axi_awready,
    output logic  [AXI_ID_W-1:0] o_axi_awid,
    output addr_t                o_axi_awaddr,
    output logic  [         7:0] o_axi_awlen,
    output logic  [         2:0] o_axi_awsize,
    output logic  [         1:0] o_axi_awburst,
    output logic  [         3:0] o_axi_awcache,
    output logic  [         2:0] o_axi_awprot,

    // AXI4 write data
    output logic                   o_axi_wvalid,
    input  logic                   i_axi_wready,
    output data_t                  o_axi_wdata,
    output be_t                    o_axi_wstrb,
    output logic                   o_axi_wlast,
    output logic  [AXI_USER_W-1:0] o_axi_wuser,

    // AXI4 write response
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,

    output logic o_berr
);

  localparam logic [7:0] AXI_LEN = 8'(BEATS - 1);
  localparam logic [2:0] AXI_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam beat_t LAST_BEAT = beat_t'(BEATS - 1);
  localparam int unsigned ORDER_CNT_W = $clog2(WB_N + 1);

  // Line buffers
  logic     [       WB_N-1:0] lb_valid_r;
  logic     [       WB_N-1:0] lb_valid_nxt;
  line_t                      lb_line_r         [ WB_N];
  line_t                      lb_line_nxt       [ WB_N];
  logic     [       WB_N-1:0] lb_newest_r;
  logic     [       WB_N-1:0] lb_newest_nxt;
  logic     [      BEATS-1:0] lb_beats_r        [ WB_N];
  logic     [      BEATS-1:0] lb_beats_nxt      [ WB_N];
  logic     [       WB_N-1:0] lb_wdone_r;
  logic     [       WB_N-1:0] lb_wdone_nxt;
  logic     [       WB_N-1:0] lb_match;
  logic     [       WB_N-1:0] lb_complete;
  logic     [       WB_N-1:0] lb_free;

  // Pending writes
  logic     [      PWL_N-1:0] pwl_valid_r;
  logic     [      PWL_N-1:0] pwl_valid_nxt;
  line_t                      pwl_line_r        [PWL_N];
  line_t                      pwl_line_nxt      [PWL_N];
  logic     [      PWL_N-1:0] pwl_newest_r;
  logic     [      PWL_N-1:0] pwl_newest_nxt;
  wb_idx_t                    pwl_lb_r          [PWL_N];
  wb_idx_t                    pwl_lb_nxt        [PWL_N];
  logic     [      PWL_N-1:0] pwl_aw_sent_r;
  logic     [      PWL_N-1:0] pwl_aw_sent_nxt;
  logic     [      PWL_N-1:0] pwl_dep_valid_r;
  logic     [      PWL_N-1:0] pwl_dep_valid_nxt;
  pwl_idx_t                   pwl_dep_r         [PWL_N];
  pwl_idx_t                   pwl_dep_nxt       [PWL_N];
  logic     [      PWL_N-1:0] pwl_wait_r;
  logic     [      PWL_N-1:0] pwl_wait_nxt;
  logic                       alloc_in_range;
  logic     [      PWL_N-1:0] pwl_match;
  logic     [      PWL_N-1:0] pwl_older;
  logic     [      PWL_N-1:0] aw_ready;
  pwl_idx_t                   older_idx;
  logic     [      PWL_N-1:0] aw_grant;
  line_t                      aw_pick_line;
  wb_idx_t                    aw_pick_lb;

  // AW output stage
  logic                       aw_valid_r;
  pwl_idx_t                   aw_idx_r;
  line_t                      aw_line_r;
  logic                       aw_load;
  logic                       aw_pick_valid;
  pwl_idx_t                   aw_pick_idx;

  // W order queue, one line buffer per AW
  wb_idx_t                    order_lb_r        [ WB_N];
  wb_idx_t                    order_head_r;
  wb_idx_t                    order_tail_r;
  logic     [ORDER_CNT_W-1:0] order_count_r;
  logic                       order_push;
  logic                       order_pop;

  // W output stage
  logic                       w_valid_r;
  wb_idx_t                    w_lb_r;
  beat_t                      w_beat_r;
  data_t                      w_data_r;
  poison_t                    w_poison_r;
  logic                       w_last_r;
  logic                       w_load;
  logic                       w_last_done;
  data_t                      store_beat_data;
  poison_t                    store_beat_poison;

  // B input stage
  logic                       bready;
  logic                       b_valid_r;
  pwl_idx_t                   b_idx_r;
  logic     [            1:0] b_resp_r;
  pwl_idx_t                   b_idx;

  logic                       free_pulse_r;

  // Lookups
  always_comb begin
    o_lookup_lb_idx = '0;
    for (int unsigned i = 0; i < WB_N; i++) begin
      lb_match[i]    = lb_valid_r[i] && lb_newest_r[i] && lb_line_r[i] == i_lookup_line;
      lb_complete[i] = lb_valid_r[i] && (&lb_beats_r[i]);
      if (lb_match[i]) begin
        o_lookup_lb_idx = o_lookup_lb_idx | wb_idx_t'(i);
      end
    end
    o_lookup_lb_hit  = |lb_match;

    o_lookup_pwl_idx = '0;
    for (int unsigned p = 0; p < PWL_N; p++) begin
      pwl_match[p] = pwl_valid_r[p] && pwl_newest_r[p] && pwl_line_r[p] == i_lookup_line;
      if (pwl_match[p]) begin
        o_lookup_pwl_idx = o_lookup_pwl_idx | pwl_idx_t'(p);
      end
    end
    o_lookup_pwl_hit = |pwl_match;
  end

  assign o_lb_complete = lb_complete;
  assign o_free_lb     = ~lb_valid_r;
  assign o_free_pwl    = ~pwl_valid_r;

  // Older write of the allocating line. Its B, if it is in the B stage now, no longer counts.
  assign b_idx         = b_idx_r;

  always_comb begin
    older_idx = '0;
    for (int unsigned p = 0; p < PWL_N; p++) begin
      pwl_older[p] = pwl_valid_r[p] && pwl_newest_r[p] && pwl_line_r[p] == i_alloc_line
                  && !(b_valid_r && b_idx == pwl_idx_t'(p));
      if (pwl_older[p]) begin
        older_idx = older_idx | pwl_idx_t'(p);
      end
    end
  end

  // AW pick
  always_comb begin
    for (int unsigned p = 0; p < PWL_N; p++) begin
      aw_ready[p] = pwl_valid_r[p] && !pwl_aw_sent_r[p] && !pwl_dep_valid_r[p]
                 && lb_complete[pwl_lb_r[p]];
    end
  end

  always_comb begin
    aw_pick_line = '0;
    aw_pick_lb   = '0;
    for (int unsigned p = 0; p < PWL_N; p++) begin
      if (aw_grant[p]) begin
        aw_pick_line = aw_pick_line | pwl_line_r[p];
        aw_pick_lb   = aw_pick_lb | pwl_lb_r[p];
      end
    end
  end

  fel_rr_pick #(
      .N    (PWL_N),
      .IDX_W(PWL_IDX_W)
  ) u_aw_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(aw_ready),
      .i_advance(aw_load),
      .o_valid  (aw_pick_valid),
      .o_grant  (aw_grant),
      .o_idx    (aw_pick_idx)
  );

  assign aw_load     = aw_pick_valid && (!aw_valid_r || i_axi_awready);
  assign order_push  = aw_load;

  // W engine
  assign w_load      = order_count_r != '0 && (!w_valid_r || i_axi_wready);
  assign order_pop   = w_load && w_beat_r == LAST_BEAT;
  assign w_last_done = w_valid_r && i_axi_wready && w_last_r;

  // Line buffer updates
  always_comb begin
    lb_valid_nxt  = lb_valid_r;
    lb_line_nxt   = lb_line_r;
    lb_newest_nxt = lb_newest_r;
    lb_beats_nxt  = lb_beats_r;
    lb_wdone_nxt  = lb_wdone_r;

    for (int unsigned k = 0; k < BEATS; k++) begin
      if (i_wb_valid[k]) begin
        lb_beats_nxt[i_wb_idx[k]][k] = 1'b1;
      end
    end

    if (w_last_done) begin
      lb_wdone_nxt[w_lb_r] = 1'b1;
    end

    // A pinned buffer stays until the miss tracker has copied it
    for (int unsigned i = 0; i < WB_N; i++) begin
      lb_free[i] = lb_valid_r[i] && (lb_wdone_r[i] || (w_last_done && w_lb_r == wb_idx_t'(i)))
                && !i_lb_pin[i];
      if (lb_free[i]) begin
        lb_valid_nxt[i] = 1'b0;
      end
    end

    if (i_alloc_valid) begin
      for (int unsigned i = 0; i < WB_N; i++) begin
        if (lb_valid_r[i] && lb_line_r[i] == i_alloc_line) begin
          lb_newest_nxt[i] = 1'b0;
        end
      end
      lb_valid_nxt[i_alloc_lb]  = 1'b1;
      lb_line_nxt[i_alloc_lb]   = i_alloc_line;
      lb_newest_nxt[i_alloc_lb] = 1'b1;
      lb_beats_nxt[i_alloc_lb]  = '0;
      lb_wdone_nxt[i_alloc_lb]  = 1'b0;
    end
  end

  // Flush range of a new entry
  assign alloc_in_range = !i_flush_range ||
      (i_alloc_line >= i_flush_base && i_alloc_line <= i_flush_limit);

  // Pending-write updates
  always_comb begin
    pwl_valid_nxt     = pwl_valid_r;
    pwl_line_nxt      = pwl_line_r;
    pwl_newest_nxt    = pwl_newest_r;
    pwl_lb_nxt        = pwl_lb_r;
    pwl_aw_sent_nxt   = pwl_aw_sent_r;
    pwl_dep_valid_nxt = pwl_dep_valid_r;
    pwl_dep_nxt       = pwl_dep_r;
    pwl_wait_nxt      = pwl_wait_r;

    if (i_flush_mark) begin
      pwl_wait_nxt = pwl_wait_r | pwl_valid_r;
    end

    if (aw_load) begin
      pwl_aw_sent_nxt[aw_pick_idx] = 1'b1;
    end

    if (b_valid_r) begin
      pwl_valid_nxt[b_idx] = 1'b0;
      pwl_wait_nxt[b_idx]  = 1'b0;
      for (int unsigned p = 0; p < PWL_N; p++) begin
        if (pwl_dep_r[p] == b_idx) begin
          pwl_dep_valid_nxt[p] = 1'b0;
        end
      end
    end

    if (i_alloc_valid) begin
      for (int unsigned p = 0; p < PWL_N; p++) begin
        if (pwl_older[p]) begin
          pwl_newest_nxt[p] = 1'b0;
        end
      end
      pwl_valid_nxt[i_alloc_pwl]     = 1'b1;
      pwl_line_nxt[i_alloc_pwl]      = i_alloc_line;
      pwl_newest_nxt[i_alloc_pwl]    = 1'b1;
      pwl_lb_nxt[i_alloc_pwl]        = i_alloc_lb;
      pwl_aw_sent_nxt[i_alloc_pwl]   = 1'b0;
      pwl_dep_valid_nxt[i_alloc_pwl] = |pwl_older;
      pwl_dep_nxt[i_alloc_pwl]       = older_idx;
      pwl_wait_nxt[i_alloc_pwl]      = i_flush_track && alloc_in_range;
    end
  end

  // Done looks at entries in use only, so a bit left on a free entry cannot hold a flush for ever
  assign o_flush_wait = |(pwl_wait_r & pwl_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_valid_r      <= '0;
      lb_newest_r     <= '0;
      lb_wdone_r      <= '0;
      pwl_valid_r     <= '0;
      pwl_newest_r    <= '0;
      pwl_aw_sent_r   <= '0;
      pwl_dep_valid_r <= '0;
      pwl_wait_r      <= '0;
      for (int unsigned i = 0; i < WB_N; i++) begin
        lb_line_r[i]  <= '0;
        lb_beats_r[i] <= '0;
      end
      for (int unsigned p = 0; p < PWL_N; p++) begin
        pwl_line_r[p] <= '0;
        pwl_lb_r[p]   <= '0;
        pwl_dep_r[p]  <= '0;
      end
    end else begin
      lb_valid_r      <= lb_valid_nxt;
      lb_line_r       <= lb_line_nxt;
      lb_newest_r     <= lb_newest_nxt;
      lb_beats_r      <= lb_beats_nxt;
      lb_wdone_r      <= lb_wdone_nxt;
      pwl_valid_r     <= pwl_valid_nxt;
      pwl_line_r      <= pwl_line_nxt;
      pwl_newest_r    <= pwl_newest_nxt;
      pwl_lb_r        <= pwl_lb_nxt;
      pwl_aw_sent_r   <= pwl_aw_sent_nxt;
      pwl_dep_valid_r <= pwl_dep_valid_nxt;
      pwl_dep_r       <= pwl_dep_nxt;
      pwl_wait_r      <= pwl_wait_nxt;
    end
  end

  // AW output stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_idx_r   <= '0;
      aw_line_r  <= '0;
    end else if (aw_load) begin
      aw_valid_r <= 1'b1;
      aw_idx_r   <= aw_pick_idx;
      aw_line_r  <= aw_pick_line;
    end else if (i_axi_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_awid    = AXI_ID_W'(aw_idx_r);
  assign o_axi_awaddr  = {aw_line_r, OFFSET_W'(0)};
  assign o_axi_awlen   = AXI_LEN;
  assign o_axi_awsize  = AXI_SIZE;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = AXI_CACHE;
  assign o_axi_awprot  = AXI_PROT;

  // W order queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_head_r  <= '0;
      order_tail_r  <= '0;
      order_count_r <= '0;
    end else begin
      if (order_push) begin
        order_tail_r <= (order_tail_r == wb_idx_t'(WB_N - 1)) ? '0 : order_tail_r + 1'b1;
      end
      if (order_pop) begin
        order_head_r <= (order_head_r == wb_idx_t'(WB_N - 1)) ? '0 : order_head_r + 1'b1;
      end
      if (order_push && !order_pop) begin
        order_count_r <= order_count_r + 1'b1;
      end else if (order_pop && !order_push) begin
        order_count_r <= order_count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (order_push) begin
      order_lb_r[order_tail_r] <= aw_pick_lb;
    end
  end

  // W output stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_lb_r    <= '0;
      w_beat_r  <= '0;
      w_last_r  <= 1'b0;
    end else if (w_load) begin
      w_valid_r <= 1'b1;
      w_lb_r    <= order_lb_r[order_head_r];
      w_beat_r  <= w_beat_r + beat_t'(1);
      w_last_r  <= w_beat_r == LAST_BEAT;
    end else if (i_axi_wready) begin
      w_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      w_data_r   <= store_beat_data;
      w_poison_r <= store_beat_poison;
    end
  end

  assign o_axi_wvalid = w_valid_r;
  assign o_axi_wdata  = w_data_r;
  assign o_axi_wstrb  = '1;
  assign o_axi_wlast  = w_last_r;
  assign o_axi_wuser  = AXI_USER_W'(w_poison_r);

  // Line storage
  fel_wbuf_store u_store (
      .i_clk           (i_clk),
      .i_we            (i_wb_valid),
      .i_idx           (i_wb_idx),
      .i_data          (i_wb_data),
      .i_poison        (i_wb_poison),
      .i_beat_rd_idx   (order_lb_r[order_head_r]),
      .i_beat_rd_num   (w_beat_r),
      .o_beat_rd_data  (store_beat_data),
      .o_beat_rd_poison(store_beat_poison),
      .i_line_rd_idx   (i_lb_rd_idx),
      .o_line_rd_data  (o_lb_rd_data),
      .o_line_rd_poison(o_lb_rd_poison)
  );

  // B input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      b_idx_r   <= '0;
      b_resp_r  <= '0;
    end else begin
      b_valid_r <= i_axi_bvalid && bready;
      if (i_axi_bvalid && bready) begin
        b_idx_r  <= i_axi_bid[PWL_IDX_W-1:0];
        b_resp_r <= i_axi_bresp;
      end
    end
  end

  // Responses are always taken outside reset
  assign bready         = i_rst_n;
  assign o_axi_bready   = bready;
  assign o_b_done_valid = b_valid_r;
  assign o_b_done_idx   = b_idx;
  assign o_berr         = b_valid_r && b_resp_r != AXI_RESP_OKAY;

  // Free report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_pulse_r <= 1'b0;
    end else begin
      free_pulse_r <= (|lb_free) || b_valid_r;
    end
  end

  assign o_free_pulse = free_pulse_r;

`ifndef SYNTHESIS
  // Shadow state for the checks
  logic [PWL_N-1:0] sva_aw_done_r;
  logic [PWL_N-1:0] sva_outstanding_same;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_aw_done_r <= '0;
    end else begin
      if (o_axi_awvalid && i_axi_awready) begin
        sva_aw_done_r[aw_idx_r] <= 1'b1;
      end
      if (b_valid_r) begin
        sva_aw_done_r[b_idx] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < PWL_N; p++) begin
      sva_outstanding_same[p] = pwl_valid_r[p] && pwl_aw_sent_r[p] && pwl_line_r[p] == aw_pick_line
                             && pwl_idx_t'(p) != aw_pick_idx;
    end
  end

  // AXI write address and data
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awid
  ) && $stable(
      o_axi_awaddr
  ))
  else $error("fel_wbuf: AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ) && $stable(
      o_axi_wuser
  ))
  else $error("fel_wbuf: W changed before it was accepted");

  a_one_write_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_load |-> sva_outstanding_same == '0)
  else $error("fel_wbuf: second write of one line while the first awaits B");

  // AXI write response
  a_b_known_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_bvalid && o_axi_bready |-> 32'(i_axi_bid) < PWL_N
                                   && pwl_valid_r[i_axi_bid[PWL_IDX_W-1:0]]
                                   && sva_aw_done_r[i_axi_bid[PWL_IDX_W-1:0]])
  else $error("fel_wbuf: B for an idle pending write");

  // Commands and beats
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> 32'(i_alloc_lb) < WB_N && 32'(i_alloc_pwl) < PWL_N
                      && !lb_valid_r[i_alloc_lb] && !pwl_valid_r[i_alloc_pwl])
  else $error("fel_wbuf: allocation of a busy entry");

  for (genvar k = 0; k < BEATS; k++) begin : g_beat_checks
    a_beat_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_valid[k] |-> lb_valid_r[i_wb_idx[k]] && !lb_beats_r[i_wb_idx[k]][k])
    else $error("fel_wbuf: victim beat for a buffer not waiting for it");
  end

  // Invariants
  a_lookup_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      lb_match
  ) && $onehot0(
      pwl_match
  ))
  else $error("fel_wbuf: two newest entries for one line");

  a_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(order_count_r) <= WB_N && !(order_push && !order_pop && 32'(order_count_r) == WB_N))
  else $error("fel_wbuf: W order queue overflow");

  // Flush-wait bits
  a_wait_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pwl_wait_r & ~pwl_valid_r) == '0)
  else $error("fel_wbuf: flush-wait bit on a free pending-write entry");

  for (genvar p = 0; p < PWL_N; p++) begin : g_wait_checks
    a_wait_until_b :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pwl_wait_r[p] && !(b_valid_r && b_idx == pwl_idx_t'(p)) |=> pwl_wait_r[p])
    else $error("fel_wbuf: flush-wait bit cleared before the B of its write");

    a_wait_marked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_mark && pwl_valid_r[p] && !(b_valid_r && b_idx == pwl_idx_t'(p)) |=> pwl_wait_r[p])
    else $error("fel_wbuf: pending write in use at flush start left unmarked");

    // A B in the start cycle wins over the mark
    a_wait_mark_freeing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_mark && b_valid_r && b_idx == pwl_idx_t'(p) |=> !pwl_wait_r[p])
    else $error("fel_wbuf: flush-wait bit set on an entry freed at flush start");

    // A marked write never waits for the B of an unmarked one
    a_wait_dep_marked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pwl_valid_r[p] && pwl_wait_r[p] && pwl_dep_valid_r[p] |-> pwl_wait_r[pwl_dep_r[p]])
    else $error("fel_wbuf: marked write waits for an unmarked write of its line");

    a_wait_alloc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && i_alloc_pwl == pwl_idx_t'(p) |=> pwl_wait_r[p] == $past(
        i_flush_track && alloc_in_range
    ))
    else $error("fel_wbuf: flush-wait bit of a new entry does not follow the range and tracking");

    a_wait_rises :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        pwl_wait_r[p]
    ) |-> $past(
        (i_flush_mark && pwl_valid_r[p]) || (i_alloc_valid && i_alloc_pwl == pwl_idx_t'(p))
    ))
    else $error("fel_wbuf: flush-wait bit set outside flush start and allocation");
  end

  a_pin_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_lb_pin & ~lb_valid_r) == '0)
  else $error("fel_wbuf: pin on a free line buffer");
`endif

endmodule
