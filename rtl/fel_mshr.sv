// Miss tracker
//
// Each of the MSHR_N entries follows one missing line from its allocation in P3 to its fill pass. A
// line still held in a write-back line buffer is copied from there, a line whose write awaits its B
// waits for it, and any other line is read with one AXI burst (ARID = entry). An entry installing a
// whole-line DMA write has its line at allocation and reads nothing. Once the line is in and the
// victim's invalidation is done, the entry stops taking targets (readers and DMA reads) and offers
// a fill request to the ingress. The entry is handed back for allocation when its fill is in P1,
// and keeps its line and way locks until the fill pass reaches P3.
module fel_mshr
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lookup, P1
    input  line_t                  i_lookup_line,
    input  set_t                   i_lookup_set,
    output logic                   o_lookup_hit,
    output mshr_idx_t              o_lookup_idx,
    output logic                   o_lookup_mergeable,
    output way_mask_t              o_way_lock,
    output logic      [MSHR_N-1:0] o_free,

    // Commands, P3
    input logic        i_alloc_valid,
    input mshr_idx_t   i_alloc_idx,
    input mshr_alloc_t i_alloc,
    input logic        i_merge_valid,
    input mshr_idx_t   i_merge_idx,
    input rsp_target_t i_merge_target,
    input dma_target_t i_merge_dma,
    input logic        i_fill_done_valid,
    input mshr_idx_t   i_fill_done_idx,

    // Fill requests to the ingress
    output logic      o_fill_valid,
    input  logic      i_fill_ready,
    output fill_req_t o_fill,

    // Fill data to the data array
    input  mshr_idx_t i_fill_rd_idx,
    input  beat_t     i_fill_rd_beat,
    output data_t     o_fill_rd_data,
    output poison_t   o_fill_rd_poison,

    // Victim invalidation done
    input logic      i_ctab_notify_valid,
    input mshr_idx_t i_ctab_notify_idx,

    // Entry handed back
    output logic  o_free_valid,
    output line_t o_free_line,
    output way_t  o_free_way,

    // Write-back buffer
    output line_t                o_wb_lookup_line,
    input  logic                 i_wb_lookup_lb_hit,
    input  wb_idx_t              i_wb_lookup_lb_idx,
    input  logic                 i_wb_lookup_pwl_hit,
    input  pwl_idx_t             i_wb_lookup_pwl_idx,
    input  logic     [ WB_N-1:0] i_wb_lb_complete,
    output wb_idx_t              o_wb_lb_rd_idx,
    input  data_t    [BEATS-1:0] i_wb_lb_rd_data,
    input  poison_t  [BEATS-1:0] i_wb_lb_rd_poison,
    output logic     [ WB_N-1:0] o_wb_lb_pin,
    input  logic                 i_wb_b_done_valid,
    input  pwl_idx_t             i_wb_b_done_idx,

    // AXI4 read address
    output logic                 o_axi_arvalid,
    input  logic                 i_axi_arready,
    output logic  [AXI_ID_W-1:0] o_axi_arid,
    output addr_t                o_axi_araddr,
    output logic  [         7:0] o_axi_arlen,
    output logic  [         2:0] o_axi_arsize,
    output logic  [         1:0] o_axi_arburst,
    output logic  [         3:0] o_axi_arcache,
    output logic  [         2:0] o_axi_arprot,

    // AXI4 read data
    input  logic                   i_axi_rvalid,
    output logic                   o_axi_rready,
    input  logic  [  AXI_ID_W-1:0] i_axi_rid,
    input  data_t                  i_axi_rdata,
    input  logic  [           1:0] i_axi_rresp,
    input  logic                   i_axi_rlast,
    input  logic  [AXI_USER_W-1:0] i_axi_ruser,

    output logic o_rerr
);

  localparam beat_t LAST_BEAT = beat_t'(BEATS - 1);
  localparam beat_t BEFORE_LAST_BEAT = beat_t'(BEATS - 2);

  // Cycles between closing an entry to merges and offering its fill. A merge looked up in P1 just
  // before the close lands in P3 two cycles later, and the fill request picks it up from the
  // entry's next state.
  localparam int unsigned SETTLE_W = 2;
  localparam logic [SETTLE_W-1:0] SETTLE_OPEN = '0;
  localparam logic [SETTLE_W-1:0] SETTLE_READY = 2'd2;

  typedef enum logic [2:0] {
    PH_WAIT_LB = 3'd0,
    PH_COPY    = 3'd1,
    PH_WAIT_B  = 3'd2,
    PH_ISSUE   = 3'd3,
    PH_READ    = 3'd4,
    PH_DONE    = 3'd5
  } phase_e;

  // Entry state
  logic                           valid_r            [MSHR_N];
  logic                           valid_nxt          [MSHR_N];
  phase_e                         phase_r            [MSHR_N];
  phase_e                         phase_nxt          [MSHR_N];
  line_t                          line_r             [MSHR_N];
  line_t                          line_nxt           [MSHR_N];
  way_t                           way_r              [MSHR_N];
  way_t                           way_nxt            [MSHR_N];
  logic        [MSHR_TARGETS-1:0] target_valid_r     [MSHR_N];
  logic        [MSHR_TARGETS-1:0] target_valid_nxt   [MSHR_N];
  logic        [MSHR_TARGETS-1:0] target_dma_r       [MSHR_N];
  logic        [MSHR_TARGETS-1:0] target_dma_nxt     [MSHR_N];
  rsp_target_t [MSHR_TARGETS-1:0] target_r           [MSHR_N];
  rsp_target_t [MSHR_TARGETS-1:0] target_nxt         [MSHR_N];
  rbuf_idx_t   [MSHR_TARGETS-1:0] dma_slot_r         [MSHR_N];
  rbuf_idx_t   [MSHR_TARGETS-1:0] dma_slot_nxt       [MSHR_N];
  dma_wslot_t                     install_r          [MSHR_N];
  dma_wslot_t                     install_nxt        [MSHR_N];
  wb_idx_t                        lb_r               [MSHR_N];
  wb_idx_t                        lb_nxt             [MSHR_N];
  pwl_idx_t                       pwl_r              [MSHR_N];
  pwl_idx_t                       pwl_nxt            [MSHR_N];
  beat_t                          beat_r             [MSHR_N];
  beat_t                          beat_nxt           [MSHR_N];
  logic                           ctab_done_r        [MSHR_N];
  logic                           ctab_done_nxt      [MSHR_N];
  logic                           rresp_err_r        [MSHR_N];
  logic                           rresp_err_nxt      [MSHR_N];
  logic        [    SETTLE_W-1:0] settle_r           [MSHR_N];
  logic        [    SETTLE_W-1:0] settle_nxt         [MSHR_N];
  logic                           fill_sent_r        [MSHR_N];
  logic                           fill_sent_nxt      [MSHR_N];
  logic                           released_r         [MSHR_N];
  logic                           released_nxt       [MSHR_N];

  // Ready vectors
  logic        [      MSHR_N-1:0] issue_ready;
  logic        [      MSHR_N-1:0] copy_ready;
  logic        [      MSHR_N-1:0] fill_ready;
  logic        [      MSHR_N-1:0] line_match;
  logic        [      MSHR_N-1:0] accepting;
  logic        [      MSHR_N-1:0] line_in;
  logic        [      MSHR_N-1:0] r_staged;
  logic        [      MSHR_N-1:0] r_last_on_port;

  // AR issue
  logic                           ar_load;
  logic                           ar_bypass;
  mshr_idx_t                      ar_pick_idx;

  // R beat from the read engine
  logic                           r_valid;
  mshr_idx_t                      r_idx;
  data_t                          r_data;
  poison_t                        r_poison;
  logic                           r_last;
  beat_t                          r_beat;
  logic                           r_final;
  logic                           r_error;
  logic                           rerr_r;

  // Write-back copy
  logic        [      MSHR_N-1:0] lb_held;
  logic                           copy_pick_valid;
  mshr_idx_t                      copy_pick_idx;
  logic                           copy_valid;
  mshr_idx_t                      copy_idx;

  // Fill request
  dma_target_t [MSHR_TARGETS-1:0] fill_dma_pick;
  logic        [MSHR_TARGETS-1:0] reader_nxt         [MSHR_N];
  logic                           fill_load;
  mshr_idx_t                      fill_pick_idx;

  // Release when the fill is in P1
  logic                           release_valid;
  mshr_idx_t                      release_idx;

  // Allocation against the write-back buffer
  phase_e                         alloc_phase;
  logic                           alloc_b_now;
  logic                           alloc_notify_now;
  logic                           slot_below;

  // Fields of the picked or addressed entries
  logic        [      MSHR_N-1:0] ar_grant;
  logic        [      MSHR_N-1:0] fill_grant;
  line_t                          ar_pick_line;
  fill_req_t                      fill_pick;
  logic        [MSHR_TARGETS-1:0] merge_target_valid;
  logic                           alloc_has_target;
  logic                           fill_rd_err;
  logic                           r_err_before;
  poison_t                        store_rd_poison;

  // Lookups
  always_comb begin
    o_lookup_idx = '0;
    o_way_lock   = '0;
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      line_match[e] = valid_r[e] && line_r[e] == i_lookup_line;
      accepting[e]  = settle_r[e] == SETTLE_OPEN && !target_valid_r[e][MSHR_TARGETS-1];
      if (line_match[e]) begin
        o_lookup_idx = o_lookup_idx | mshr_idx_t'(e);
      end
      if (valid_r[e] && line_set(line_r[e]) == i_lookup_set) begin
        o_way_lock[way_r[e]] = 1'b1;
      end
    end
    o_lookup_hit       = |line_match;
    o_lookup_mergeable = |(line_match & accepting);
  end

  // A released entry can be taken at P2 while its fill is in P3 at the earliest, so the new
  // allocation lands after the fill pass has cleared the old line.
  always_comb begin
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      o_free[e] = !valid_r[e] || released_r[e];
    end
  end

  // Write-back buffer check of the allocating line. A B for its pending write in this very cycle
  // already counts, since the pending-write entry is gone from the next cycle on.
  assign o_wb_lookup_line = i_alloc.line;
  assign alloc_b_now      = i_wb_b_done_valid && i_wb_b_done_idx == i_wb_lookup_pwl_idx;
  assign alloc_notify_now = i_ctab_notify_valid && i_ctab_notify_idx == i_alloc_idx;

  always_comb begin
    if (i_alloc.install.valid) begin
      alloc_phase = PH_DONE;
    end else if (i_wb_lookup_lb_hit) begin
      alloc_phase = PH_WAIT_LB;
    end else if (i_wb_lookup_pwl_hit && !alloc_b_now) begin
      alloc_phase = PH_WAIT_B;
    end else begin
      alloc_phase = PH_ISSUE;
    end
  end

  // Line buffers held until their copy. An install never reads the buffer, so it pins nothing.
  always_comb begin
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      lb_held[e] = valid_r[e] && (phase_r[e] == PH_WAIT_LB || phase_r[e] == PH_COPY);
    end
  end

  // The fill is offered as the last R beat arrives on the port, a cycle before it reaches the
  // input stage. The beat is in the store from the cycle after, and the data array reads beat 3
  // for its bank no earlier than four cycles later, in the fill's D2. We count the beats ourselves
  // rather than trust RLAST. Outside reset every beat is taken, and in reset the fill stage is
  // held, so the ready does not gate the offer.
  always_comb begin
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      r_staged[e] = r_valid && r_idx == mshr_idx_t'(e);
      r_last_on_port[e] = i_axi_rvalid && i_axi_rid[MSHR_IDX_W-1:0] == mshr_idx_t'(e)
                       && beat_r[e] == (r_staged[e] ? BEFORE_LAST_BEAT : LAST_BEAT);
    end
  end

  // Ready vectors
  always_comb begin
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      issue_ready[e] = valid_r[e] && phase_r[e] == PH_ISSUE;
      copy_ready[e] = valid_r[e] && phase_r[e] == PH_WAIT_LB && i_wb_lb_complete[lb_r[e]];
      line_in[e]     = phase_r[e] == PH_DONE || (r_final && r_idx == mshr_idx_t'(e))
                    || (copy_valid && copy_idx == mshr_idx_t'(e)) || r_last_on_port[e];
      fill_ready[e]  = valid_r[e] && line_in[e] && ctab_done_r[e] && settle_r[e] == SETTLE_READY
                    && !fill_sent_r[e];
    end
  end

  // Write-back copy
  fel_mshr_copy u_copy (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_lb_held     (lb_held),
      .i_lb_idx      (lb_r),
      .i_alloc_pin   (i_alloc_valid && i_wb_lookup_lb_hit && !i_alloc.install.valid),
      .i_alloc_lb_idx(i_wb_lookup_lb_idx),
      .i_ready       (copy_ready),
      .o_pick_valid  (copy_pick_valid),
      .o_pick_idx    (copy_pick_idx),
      .o_copy_valid  (copy_valid),
      .o_copy_idx    (copy_idx),
      .o_wb_lb_rd_idx(o_wb_lb_rd_idx),
      .o_wb_lb_pin   (o_wb_lb_pin)
  );

  // Entry fields by one-hot or index compare, so an index past MSHR_N reads zero
  always_comb begin
    ar_pick_line       = '0;
    r_beat             = '0;
    r_err_before       = 1'b0;
    merge_target_valid = '0;
    fill_rd_err        = 1'b0;
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      if (ar_grant[e]) begin
        ar_pick_line = ar_pick_line | line_r[e];
      end
      if (r_idx == mshr_idx_t'(e)) begin
        r_beat       = r_beat | beat_r[e];
        r_err_before = r_err_before | (rresp_err_r[e] && beat_r[e] != '0);
      end
      if (i_merge_idx == mshr_idx_t'(e)) begin
        merge_target_valid = merge_target_valid | target_valid_r[e];
      end
      if (i_fill_rd_idx == mshr_idx_t'(e)) begin
        fill_rd_err = fill_rd_err | rresp_err_r[e];
      end
    end
  end

  // R beat in the input stage
  assign r_final = r_valid && r_beat == LAST_BEAT;

  assign alloc_has_target = i_alloc.target_valid || i_alloc.dma_target.valid;

  // Entry updates
  always_comb begin
    valid_nxt        = valid_r;
    phase_nxt        = phase_r;
    line_nxt         = line_r;
    way_nxt          = way_r;
    target_valid_nxt = target_valid_r;
    target_dma_nxt   = target_dma_r;
    target_nxt       = target_r;
    dma_slot_nxt     = dma_slot_r;
    install_nxt      = install_r;
    lb_nxt           = lb_r;
    pwl_nxt          = pwl_r;
    beat_nxt         = beat_r;
    ctab_done_nxt    = ctab_done_r;
    rresp_err_nxt    = rresp_err_r;
    settle_nxt       = settle_r;
    fill_sent_nxt    = fill_sent_r;
    released_nxt     = released_r;

    for (int unsigned e = 0; e < MSHR_N; e++) begin
      // Pending write done
      if (phase_r[e] == PH_WAIT_B && i_wb_b_done_valid && i_wb_b_done_idx == pwl_r[e]) begin
        phase_nxt[e] = PH_ISSUE;
      end

      // Copy from the write-back buffer
      if (copy_pick_valid && copy_pick_idx == mshr_idx_t'(e)) begin
        phase_nxt[e] = PH_COPY;
      end
      if (copy_valid && copy_idx == mshr_idx_t'(e)) begin
        phase_nxt[e]     = PH_DONE;
        rresp_err_nxt[e] = 1'b0;
      end

      // AR
      if (ar_load && ar_pick_idx == mshr_idx_t'(e)) begin
        phase_nxt[e] = PH_READ;
      end

      // R beat
      if (r_valid && r_idx == mshr_idx_t'(e)) begin
        beat_nxt[e] = r_beat + beat_t'(1);
        rresp_err_nxt[e] = (r_beat != '0 && rresp_err_r[e]) || r_error;
        if (r_final) begin
          phase_nxt[e] = PH_DONE;
        end
      end

      // Victim invalidation done
      if (i_ctab_notify_valid && i_ctab_notify_idx == mshr_idx_t'(e)) begin
        ctab_done_nxt[e] = 1'b1;
      end

      // Close to merges from the first beat on, once the victim is gone
      if (settle_r[e] == SETTLE_OPEN) begin
        if (valid_r[e] && ctab_done_r[e]
            && (phase_r[e] == PH_DONE || phase_r[e] == PH_COPY
                || (r_valid && r_idx == mshr_idx_t'(e)))) begin
          settle_nxt[e] = settle_r[e] + 1'b1;
        end
      end else if (settle_r[e] != SETTLE_READY) begin
        settle_nxt[e] = settle_r[e] + 1'b1;
      end

      // Fill request taken into the output stage
      if (fill_load && fill_pick_idx == mshr_idx_t'(e)) begin
        fill_sent_nxt[e] = 1'b1;
      end

      // Fill in P1
      if (release_valid && release_idx == mshr_idx_t'(e)) begin
        released_nxt[e] = 1'b1;
      end
    end

    // Merge into the first free target slot
    if (i_merge_valid) begin
      slot_below = 1'b1;
      for (int unsigned i = 0; i < MSHR_TARGETS; i++) begin
        if (slot_below && !merge_target_valid[i]) begin
          target_valid_nxt[i_merge_idx][i] = 1'b1;
          target_dma_nxt[i_merge_idx][i]   = i_merge_dma.valid;
          target_nxt[i_merge_idx][i]       = i_merge_target;
          dma_slot_nxt[i_merge_idx][i]     = i_merge_dma.slot;
        end
        slot_below = merge_target_valid[i];
      end
    end else begin
      slot_below = 1'b0;
    end

    // Allocation
    if (i_alloc_valid) begin
      valid_nxt[i_alloc_idx]        = 1'b1;
      phase_nxt[i_alloc_idx]        = ar_bypass ? PH_READ : alloc_phase;
      line_nxt[i_alloc_idx]         = i_alloc.line;
      way_nxt[i_alloc_idx]          = i_alloc.way;
      target_valid_nxt[i_alloc_idx] = MSHR_TARGETS'(alloc_has_target);
      target_dma_nxt[i_alloc_idx]   = MSHR_TARGETS'(i_alloc.dma_target.valid);
      target_nxt[i_alloc_idx]       = '0;
      target_nxt[i_alloc_idx][0]    = i_alloc.target;
      dma_slot_nxt[i_alloc_idx]     = '0;
      dma_slot_nxt[i_alloc_idx][0]  = i_alloc.dma_target.slot;
      install_nxt[i_alloc_idx]      = i_alloc.install;
      lb_nxt[i_alloc_idx]           = i_wb_lookup_lb_idx;
      pwl_nxt[i_alloc_idx]          = i_wb_lookup_pwl_idx;
      beat_nxt[i_alloc_idx]         = '0;
      ctab_done_nxt[i_alloc_idx]    = !i_alloc.wait_ctab || alloc_notify_now;
      settle_nxt[i_alloc_idx]       = SETTLE_OPEN;
      fill_sent_nxt[i_alloc_idx]    = 1'b0;
      released_nxt[i_alloc_idx]     = 1'b0;
    end

    // Fill pass in P3
    if (i_fill_done_valid) begin
      valid_nxt[i_fill_done_idx]    = 1'b0;
      released_nxt[i_fill_done_idx] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < MSHR_N; e++) begin
        valid_r[e]        <= 1'b0;
        phase_r[e]        <= PH_ISSUE;
        line_r[e]         <= '0;
        way_r[e]          <= '0;
        target_valid_r[e] <= '0;
        target_dma_r[e]   <= '0;
        target_r[e]       <= '0;
        dma_slot_r[e]     <= '0;
        install_r[e]      <= '0;
        lb_r[e]           <= '0;
        pwl_r[e]          <= '0;
        beat_r[e]         <= '0;
        ctab_done_r[e]    <= 1'b0;
        rresp_err_r[e]    <= 1'b0;
        settle_r[e]       <= SETTLE_OPEN;
        fill_sent_r[e]    <= 1'b0;
        released_r[e]     <= 1'b0;
      end
    end else begin
      valid_r        <= valid_nxt;
      phase_r        <= phase_nxt;
      line_r         <= line_nxt;
      way_r          <= way_nxt;
      target_valid_r <= target_valid_nxt;
      target_dma_r   <= target_dma_nxt;
      target_r       <= target_nxt;
      dma_slot_r     <= dma_slot_nxt;
      install_r      <= install_nxt;
      lb_r           <= lb_nxt;
      pwl_r          <= pwl_nxt;
      beat_r         <= beat_nxt;
      ctab_done_r    <= ctab_done_nxt;
      rresp_err_r    <= rresp_err_nxt;
      settle_r       <= settle_nxt;
      fill_sent_r    <= fill_sent_nxt;
      released_r     <= released_nxt;
    end
  end

  // AXI read engine
  fel_mshr_read u_read (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_issue_ready (issue_ready),
      .o_ar_grant    (ar_grant),
      .i_ar_line     (ar_pick_line),
      .o_ar_load     (ar_load),
      .o_ar_idx      (ar_pick_idx),
      .i_alloc_issue (i_alloc_valid && alloc_phase == PH_ISSUE),
      .i_alloc_idx   (i_alloc_idx),
      .i_alloc_line  (i_alloc.line),
      .o_alloc_bypass(ar_bypass),
      .o_r_valid     (r_valid),
      .o_r_idx       (r_idx),
      .o_r_data      (r_data),
      .o_r_poison    (r_poison),
      .o_r_error     (r_error),
      .o_r_last      (r_last),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (o_axi_arsize),
      .o_axi_arburst (o_axi_arburst),
      .o_axi_arcache (o_axi_arcache),
      .o_axi_arprot  (o_axi_arprot),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .i_axi_ruser   (i_axi_ruser)
  );

  // RRESP error of a line, reported with its last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rerr_r <= 1'b0;
    end else begin
      rerr_r <= r_final && (r_error || r_err_before);
    end
  end

  assign o_rerr = rerr_r;

  // Line storage
  fel_mshr_store u_store (
      .i_clk        (i_clk),
      .i_beat_we    (r_valid),
      .i_beat_idx   (r_idx),
      .i_beat_num   (r_beat),
      .i_beat_data  (r_data),
      .i_beat_poison(r_poison),
      .i_line_we    (copy_valid),
      .i_line_idx   (copy_idx),
      .i_line_data  (i_wb_lb_rd_data),
      .i_line_poison(i_wb_lb_rd_poison),
      .i_rd_idx     (i_fill_rd_idx),
      .i_rd_beat    (i_fill_rd_beat),
      .o_rd_data    (o_fill_rd_data),
      .o_rd_poison  (store_rd_poison)
  );

  // An RRESP error on any beat poisons every word of the line. The flag is cleared by the entry's
  // first line write, not by its allocation, because the previous fill may still be reading the
  // entry then.
  assign o_fill_rd_poison = store_rd_poison | {WORDS_PER_BEAT{fill_rd_err}};

  // Fill request of the picked entry, with a merge landing in the pick cycle
  always_comb begin
    fill_pick     = '0;
    fill_dma_pick = '0;
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      reader_nxt[e] = target_valid_nxt[e] & ~target_dma_nxt[e];
      if (fill_grant[e]) begin
        fill_pick.idx          = fill_pick.idx | mshr_idx_t'(e);
        fill_pick.line         = fill_pick.line | line_r[e];
        fill_pick.way          = fill_pick.way | way_r[e];
        fill_pick.target_valid = fill_pick.target_valid | reader_nxt[e];
        fill_pick.target       = fill_pick.target | target_nxt[e];
        fill_pick.install      = fill_pick.install | install_r[e];
        for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
          fill_dma_pick[t].valid = fill_dma_pick[t].valid
                                 | (target_valid_nxt[e][t] & target_dma_nxt[e][t]);
          fill_dma_pick[t].slot = fill_dma_pick[t].slot | dma_slot_nxt[e][t];
        end
      end
    end
  end

  // Fill request stage and release
  fel_mshr_fill u_fill (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ready        (fill_ready),
      .o_grant        (fill_grant),
      .i_pick         (fill_pick),
      .i_pick_dma     (fill_dma_pick),
      .o_load         (fill_load),
      .o_load_idx     (fill_pick_idx),
      .o_fill_valid   (o_fill_valid),
      .i_fill_ready   (i_fill_ready),
      .o_fill         (o_fill),
      .o_release_valid(release_valid),
      .o_release_idx  (release_idx),
      .o_release_line (o_free_line),
      .o_release_way  (o_free_way)
  );

  assign o_free_valid = release_valid;

`ifndef SYNTHESIS
  // Shadow state for the checks
  logic [MSHR_N-1:0] sva_ar_sent_r;
  logic [MSHR_N-1:0] sva_ar_done_r;
  logic [MSHR_N-1:0] sva_fill_taken_r;
  logic [ BEATS-4:0] sva_fill_done_hist_r[MSHR_N];
  logic [MSHR_N-1:0] sva_fill_reading;
  logic              sva_merge_slot_held;

  always_comb begin
    sva_merge_slot_held = 1'b0;
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      sva_merge_slot_held = sva_merge_slot_held
                         || (target_valid_r[i_merge_idx][t] && target_dma_r[i_merge_idx][t]
                             && dma_slot_r[i_merge_idx][t] == i_merge_dma.slot);
    end
  end

  // The data array reads the fill's beats from the cycle before its P3 (D0) to D0 + BEATS - 2, so
  // a write to the entry from D0 to D0 + BEATS - 3 would reach a read
  always_comb begin
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      sva_fill_reading[e] = (i_fill_done_valid && i_fill_done_idx == mshr_idx_t'(e))
                         || |sva_fill_done_hist_r[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_ar_sent_r    <= '0;
      sva_ar_done_r    <= '0;
      sva_fill_taken_r <= '0;
      for (int unsigned e = 0; e < MSHR_N; e++) begin
        sva_fill_done_hist_r[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < MSHR_N; e++) begin
        sva_fill_done_hist_r[e] <= (BEATS - 3)'({
          sva_fill_done_hist_r[e], i_fill_done_valid && i_fill_done_idx == mshr_idx_t'(e)
        });
      end
      if (ar_load) begin
        sva_ar_sent_r[ar_pick_idx] <= 1'b1;
      end
      if (o_axi_arvalid && i_axi_arready) begin
        sva_ar_done_r[o_axi_arid[MSHR_IDX_W-1:0]] <= 1'b1;
      end
      if (o_fill_valid && i_fill_ready) begin
        sva_fill_taken_r[o_fill.idx] <= 1'b1;
      end
      if (i_alloc_valid) begin
        sva_ar_sent_r[i_alloc_idx]    <= ar_bypass;
        sva_ar_done_r[i_alloc_idx]    <= 1'b0;
        sva_fill_taken_r[i_alloc_idx] <= 1'b0;
      end
    end
  end

  // AXI read address
  a_one_ar_per_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_load |-> !sva_ar_sent_r[ar_pick_idx] && valid_r[ar_pick_idx])
  else $error("fel_mshr: second AR for one allocation");

  // AXI read data
  a_r_known_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid && o_axi_rready |-> 32'(i_axi_rid) < MSHR_N
                                   && sva_ar_done_r[i_axi_rid[MSHR_IDX_W-1:0]]
                                   && valid_r[i_axi_rid[MSHR_IDX_W-1:0]])
  else $error("fel_mshr: R beat for an idle entry");

  a_r_in_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_valid |-> phase_r[r_idx] == PH_READ && r_last == r_final)
  else $error("fel_mshr: R beat outside its burst or RLAST misplaced");

  // Commands
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> 32'(i_alloc_idx) < MSHR_N && !valid_r[i_alloc_idx])
  else $error("fel_mshr: allocation of a busy entry");

  a_alloc_unique_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> !(i_fill_done_valid && i_fill_done_idx == i_alloc_idx))
  else $error("fel_mshr: allocation and free of one entry in a cycle");

  a_merge_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_merge_valid |-> valid_r[i_merge_idx] && !target_valid_r[i_merge_idx][MSHR_TARGETS-1]
                      && !fill_sent_r[i_merge_idx]
                      && !(i_alloc_valid && i_alloc_idx == i_merge_idx))
  else $error("fel_mshr: merge into an entry that no longer accepts targets");

  a_alloc_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> $onehot0(
      {i_alloc.target_valid, i_alloc.dma_target.valid, i_alloc.install.valid}
  ))
  else $error("fel_mshr: allocation with more than one of a reader, a DMA read and an install");

  a_merge_dma_new_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_merge_valid && i_merge_dma.valid |-> !sva_merge_slot_held)
  else $error("fel_mshr: DMA read merged with a read buffer slot its entry already holds");

  a_fill_done_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_done_valid |-> valid_r[i_fill_done_idx] && sva_fill_taken_r[i_fill_done_idx])
  else $error("fel_mshr: fill pass for an entry whose fill was not taken");

  a_release_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_done_valid |-> released_r[i_fill_done_idx])
  else $error("fel_mshr: fill pass in P3 for an entry not released at its P1");

  a_notify_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctab_notify_valid |-> valid_r[i_ctab_notify_idx] && !ctab_done_r[i_ctab_notify_idx])
  else $error("fel_mshr: victim notify for an entry not waiting for one");

  // Invariants
  a_lookup_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(line_match))
  else $error("fel_mshr: two entries for one line");

  // The fill reads one beat a cycle from its P2 on, and a store write counts from the next cycle
  a_line_write_after_fill_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(copy_valid && sva_fill_reading[copy_idx]) && !(r_valid && sva_fill_reading[r_idx]))
  else $error("fel_mshr: line written while its fill is still being read");

  for (genvar e = 0; e < MSHR_N; e++) begin : g_install_checks
    a_install_no_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[e] && install_r[e].valid |-> phase_r[e] == PH_DONE
                                          && !(o_axi_arvalid
                                               && o_axi_arid[MSHR_IDX_W-1:0] == mshr_idx_t'(e)))
    else $error("fel_mshr: install entry %0d reading its line", e);
  end

  // The line store never takes a line copy and an R beat for one entry in one cycle. This sits
  // here rather than in the store, which has no reset: registers start random in some simulators,
  // and the check must wait for the reset like every other.
  a_store_no_double_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(copy_valid && r_valid && copy_idx == r_idx))
  else $error("fel_mshr: line copy and R beat to one entry of the line store");

`endif

endmodule
