// Unit proof harness of the miss tracker with the write-back buffer
//
// The pipeline is modelled as what the tracker sees of it: requests pass P1 to P3, look the
// tracker up in P1 with the pipeline's corrections for the operations ahead, and in P3 allocate,
// merge or do nothing by free choice, while a taken fill passes the same stages to free its entry.
// A request is a reader, a DMA read, a whole-line DMA install or a write. A DMA read holds its read
// buffer slot from P0 until its fill answers it or it leaves P3 without a target, as the DMA read
// side keeps a slot until its burst has left.
module fel_mshr_formal
  import fel_pkg::*;
  import fel_formal_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input mshr_free_t i_free
);

  // Reset in the first cycle
  logic checking;

  fel_formal_reset_start u_reset_start (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_checking(checking)
  );

  // Phase codes of the tracker's entries
  localparam logic [2:0] PH_WAIT_LB = 3'd0;
  localparam logic [2:0] PH_COPY = 3'd1;
  localparam logic [2:0] PH_WAIT_B = 3'd2;
  localparam logic [2:0] PH_ISSUE = 3'd3;
  localparam logic [2:0] PH_READ = 3'd4;
  localparam logic [2:0] PH_DONE = 3'd5;

  typedef logic [$clog2(MSHR_TARGETS+1)-1:0] target_count_t;

  function automatic target_count_t count_targets(logic [MSHR_TARGETS-1:0] valid);
    target_count_t count;
    count = '0;
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      count = count + target_count_t'(valid[t]);
    end
    return count;
  endfunction

  function automatic target_count_t count_tracked(
      logic [MSHR_TARGETS-1:0] valid, rsp_target_t [MSHR_TARGETS-1:0] target, rsp_target_t tracked);
    target_count_t count;
    count = '0;
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      count = count + target_count_t'(valid[t] && target[t] == tracked);
    end
    return count;
  endfunction

  function automatic target_count_t count_slot(
      logic [MSHR_TARGETS-1:0] valid, rbuf_idx_t [MSHR_TARGETS-1:0] slot, rbuf_idx_t tracked);
    target_count_t count;
    count = '0;
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      count = count + target_count_t'(valid[t] && slot[t] == tracked);
    end
    return count;
  endfunction

  // Row mask of the DMA places of an entry
  function automatic rbuf_mask_t rows_of(logic [MSHR_TARGETS-1:0] valid,
                                         rbuf_idx_t [MSHR_TARGETS-1:0] slot);
    rbuf_mask_t rows;
    rows = '0;
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      if (valid[t]) rows[slot[t]] = 1'b1;
    end
    return rows;
  endfunction

  // One operation in the pipeline model
  typedef struct packed {
    logic        valid;
    logic        fill;
    line_t       line;
    logic        read;
    rsp_target_t target;
    logic        dma;
    rbuf_idx_t   dma_slot;
    logic        install;
    wbuf_idx_t   install_slot;
    fill_req_t   fill_req;
    logic        hit;
    mshr_idx_t   idx;
    logic        mergeable;
    logic        merge;
    logic        alloc;
    way_t        way;
    logic        wait_ctab;
  } stage_t;

  // ---------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------
  logic                       lookup_hit;
  mshr_idx_t                  lookup_idx;
  logic                       lookup_mergeable;
  logic        [  MSHR_N-1:0] mshr_free;
  logic                       alloc_valid;
  mshr_alloc_t                alloc;
  logic                       merge_valid;
  logic                       fill_done_valid;
  mshr_idx_t                  fill_done_idx;
  logic                       fill_valid;
  fill_req_t                  fill;
  logic                       notify_valid;
  line_t                      wb_lookup_line;
  logic                       wb_lb_hit;
  wb_idx_t                    wb_lb_idx;
  logic                       wb_pwl_hit;
  pwl_idx_t                   wb_pwl_idx;
  logic        [    WB_N-1:0] lb_complete;
  wb_idx_t                    lb_rd_idx;
  data_t       [   BEATS-1:0] lb_rd_data;
  poison_t     [   BEATS-1:0] lb_rd_poison;
  logic        [    WB_N-1:0] lb_pin;
  logic                       b_done_valid;
  pwl_idx_t                   b_done_idx;
  logic                       arvalid;
  logic        [AXI_ID_W-1:0] arid;
  logic                       rvalid;
  logic                       rlast;
  logic        [    WB_N-1:0] free_lb;
  logic        [   PWL_N-1:0] free_pwl;
  logic                       wb_alloc_valid;
  logic        [   BEATS-1:0] wb_valid;
  logic                       awvalid;
  logic        [AXI_ID_W-1:0] awid;
  logic                       wvalid;
  logic                       wlast;
  logic                       bvalid;

  stage_t                     p0;
  stage_t                     p1_r;
  stage_t                     p2_r;
  stage_t                     p3_r;
  stage_t                     p2;

  fel_mshr u_mshr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_lookup_line      (p1_r.line),
      .i_lookup_set       (line_set(p1_r.line)),
      .o_lookup_hit       (lookup_hit),
      .o_lookup_idx       (lookup_idx),
      .o_lookup_mergeable (lookup_mergeable),
      .o_way_lock         (),
      .o_free             (mshr_free),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_idx        (p3_r.idx),
      .i_alloc            (alloc),
      .i_merge_valid      (merge_valid),
      .i_merge_idx        (p3_r.idx),
      .i_merge_target     (p3_r.target),
      .i_merge_dma        ({p3_r.dma, p3_r.dma_slot}),
      .i_fill_done_valid  (fill_done_valid),
      .i_fill_done_idx    (fill_done_idx),
      .o_fill_valid       (fill_valid),
      .i_fill_ready       (i_free.fill_ready),
      .o_fill             (fill),
      .i_fill_rd_idx      (i_free.fill_rd_idx),
      .i_fill_rd_beat     (i_free.fill_rd_beat),
      .o_fill_rd_data     (),
      .o_fill_rd_poison   (),
      .i_ctab_notify_valid(notify_valid),
      .i_ctab_notify_idx  (i_free.notify_idx),
      .o_free_valid       (),
      .o_free_line        (),
      .o_wb_lookup_line   (wb_lookup_line),
      .i_wb_lookup_lb_hit (wb_lb_hit),
      .i_wb_lookup_lb_idx (wb_lb_idx),
      .i_wb_lookup_pwl_hit(wb_pwl_hit),
      .i_wb_lookup_pwl_idx(wb_pwl_idx),
      .i_wb_lb_complete   (lb_complete),
      .o_wb_lb_rd_idx     (lb_rd_idx),
      .i_wb_lb_rd_data    (lb_rd_data),
      .i_wb_lb_rd_poison  (lb_rd_poison),
      .o_wb_lb_pin        (lb_pin),
      .i_wb_b_done_valid  (b_done_valid),
      .i_wb_b_done_idx    (b_done_idx),
      .o_axi_arvalid      (arvalid),
      .i_axi_arready      (i_free.arready),
      .o_axi_arid         (arid),
      .o_axi_araddr       (),
      .o_axi_arlen        (),
      .o_axi_arsize       (),
      .o_axi_arburst      (),
      .o_axi_arcache      (),
      .o_axi_arprot       (),
      .i_axi_rvalid       (rvalid),
      .o_axi_rready       (),
      .i_axi_rid          (AXI_ID_W'(i_free.r_id)),
      .i_axi_rdata        ('0),
      .i_axi_rresp        (i_free.r_resp),
      .i_axi_rlast        (rlast),
      .i_axi_ruser        (AXI_USER_W'(i_free.r_poison)),
      .o_rerr             ()
  );

  fel_wbuf u_wbuf (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_free_lb       (free_lb),
      .o_free_pwl      (free_pwl),
      .i_alloc_valid   (wb_alloc_valid),
      .i_alloc_lb      (i_free.wb_alloc_lb),
      .i_alloc_pwl     (i_free.wb_alloc_pwl),
      .i_alloc_line    (i_free.wb_alloc_line),
      .i_wb_valid      (wb_valid),
      .i_wb_idx        (i_free.wb_idx),
      .i_wb_data       ('0),
      .i_wb_poison     ('0),
      .i_lookup_line   (wb_lookup_line),
      .o_lookup_lb_hit (wb_lb_hit),
      .o_lookup_lb_idx (wb_lb_idx),
      .o_lookup_pwl_hit(wb_pwl_hit),
      .o_lookup_pwl_idx(wb_pwl_idx),
      .o_lb_complete   (lb_complete),
      .i_lb_rd_idx     (lb_rd_idx),
      .o_lb_rd_data    (lb_rd_data),
      .o_lb_rd_poison  (lb_rd_poison),
      .i_lb_pin        (lb_pin),
      .o_b_done_valid  (b_done_valid),
      .o_b_done_idx    (b_done_idx),
      .o_free_pulse    (),
      // The flush-wait bits take no part in delivery
      .i_flush_range   (1'b0),
      .i_flush_base    ('0),
      .i_flush_limit   ('0),
      .i_flush_mark    (1'b0),
      .i_flush_track   (1'b0),
      .o_flush_wait    (),
      .o_axi_awvalid   (awvalid),
      .i_axi_awready   (i_free.awready),
      .o_axi_awid      (awid),
      .o_axi_awaddr    (),
      .o_axi_awlen     (),
      .o_axi_awsize    (),
      .o_axi_awburst   (),
      .o_axi_awcache   (),
      .o_axi_awprot    (),
      .o_axi_wvalid    (wvalid),
      .i_axi_wready    (i_free.wready),
      .o_axi_wdata     (),
      .o_axi_wstrb     (),
      .o_axi_wlast     (wlast),
      .o_axi_wuser     (),
      .i_axi_bvalid    (bvalid),
      .o_axi_bready    (),
      .i_axi_bid       (AXI_ID_W'(i_free.b_id)),
      .i_axi_bresp     (i_free.b_resp),
      .o_berr          ()
  );

  // ---------------------------------------------------------------------
  // Pipeline P0 to P3
  // ---------------------------------------------------------------------
  logic                    fill_take;
  logic                    ahead_same;
  logic   [    MSHR_N-1:0] pick_free;
  stage_t                  p1;
  logic   [DMA_RBUF_N-1:0] rbuf_busy_r;
  logic                    req_dma;
  logic                    req_install;

  assign fill_take = fill_valid && i_free.fill_ready;
  assign req_dma = i_free.req_dma && !i_free.req_read;
  assign req_install = i_free.req_install && !i_free.req_read && !i_free.req_dma;

  // The ingress sends the fill it takes into P0, and a new request otherwise. A DMA read enters
  // only with a read buffer slot that is not in use.
  always_comb begin
    p0 = '0;
    p0.valid = fill_take || (i_free.req_valid && !(req_dma && rbuf_busy_r[i_free.req_dma_slot]));
    p0.fill = fill_take;
    p0.line = fill_take ? fill.line : i_free.req_line;
    p0.read = i_free.req_read && !fill_take;
    p0.target = i_free.req_target;
    p0.dma = req_dma && !fill_take;
    p0.dma_slot = i_free.req_dma_slot;
    p0.install = req_install && !fill_take;
    p0.install_slot = i_free.req_install_slot;
    p0.fill_req = fill;
  end

  // P1 lookup, corrected for the operation in P3
  always_comb begin
    p1 = p1_r;
    p1.hit = lookup_hit;
    p1.idx = lookup_idx;
    p1.mergeable = lookup_mergeable;
    if (p3_r.valid && p3_r.fill && p3_r.fill_req.idx == lookup_idx) begin
      p1.hit = 1'b0;
    end
    if (p3_r.valid && p3_r.merge && p3_r.idx == lookup_idx) begin
      p1.mergeable = 1'b0;
    end
    if (p3_r.valid && p3_r.alloc && p3_r.line == p1_r.line) begin
      p1.hit = 1'b1;
      p1.idx = p3_r.idx;
      p1.mergeable = (p3_r.read || p3_r.dma) ? MSHR_TARGETS > 1 : p3_r.install;
    end
  end

  // P2 decision after the operation ahead. A request may merge into a mergeable entry, and one
  // that finds no entry may allocate the one it picks from the free mask, less the one P3
  // allocates.
  assign ahead_same = p3_r.valid && p3_r.line == p2_r.line;

  always_comb begin
    pick_free = mshr_free;
    if (p3_r.valid && p3_r.alloc) begin
      pick_free[p3_r.idx] = 1'b0;
    end
  end

  always_comb begin
    p2 = p2_r;
    p2.hit = p2_r.hit && !(ahead_same && p3_r.fill);
    p2.mergeable = p2_r.mergeable && !(ahead_same && p3_r.merge);
    if (ahead_same && p3_r.alloc) begin
      p2.hit = 1'b1;
      p2.idx = p3_r.idx;
      p2.mergeable = (p3_r.read || p3_r.dma) ? MSHR_TARGETS > 1 : p3_r.install;
    end
    p2.merge = p2_r.valid && !p2_r.fill && !p2_r.install && p2.hit && p2.mergeable &&
        i_free.merge_go;
    p2.alloc = p2_r.valid && !p2_r.fill && !p2.hit && pick_free[i_free.alloc_pick] &&
        i_free.alloc_go;
    if (p2.alloc) begin
      p2.idx = i_free.alloc_pick;
    end
    p2.way = i_free.alloc_way;
    p2.wait_ctab = i_free.alloc_wait_ctab;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r <= '0;
      p2_r <= '0;
      p3_r <= '0;
    end else begin
      p1_r <= p0;
      p2_r <= p1;
      p3_r <= p2;
    end
  end

  // P3 commands
  assign alloc_valid = p3_r.valid && p3_r.alloc;
  assign merge_valid = p3_r.valid && p3_r.merge;
  assign fill_done_valid = p3_r.valid && p3_r.fill;
  assign fill_done_idx = p3_r.fill_req.idx;

  always_comb begin
    alloc = '0;
    alloc.line = p3_r.line;
    alloc.way = p3_r.way;
    alloc.target_valid = p3_r.read;
    alloc.target = p3_r.target;
    alloc.wait_ctab = p3_r.wait_ctab;
    alloc.dma_target.valid = p3_r.dma;
    alloc.dma_target.slot = p3_r.dma_slot;
    alloc.install.valid = p3_r.install;
    alloc.install.slot = p3_r.install_slot;
  end

  // Read buffer slots in use, freed by the fill that answers them or by a request that leaves P3
  // without a target
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rbuf_busy_r <= '0;
    end else begin
      for (int unsigned k = 0; k < DMA_RBUF_N; k++) begin
        if (fill_done_valid && p3_r.fill_req.dma_rows[k]) begin
          rbuf_busy_r[k] <= 1'b0;
        end
      end
      if (p3_r.valid && !p3_r.fill && p3_r.dma && !p3_r.merge && !p3_r.alloc) begin
        rbuf_busy_r[p3_r.dma_slot] <= 1'b0;
      end
      if (p0.valid && p0.dma) begin
        rbuf_busy_r[p0.dma_slot] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Coherence table, data array and memory
  // ---------------------------------------------------------------------
  // An entry that waits for its victim's invalidation is notified once
  logic [MSHR_N-1:0] notify_owed_r;

  assign notify_valid = i_free.notify_valid && notify_owed_r[i_free.notify_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notify_owed_r <= '0;
    end else begin
      if (notify_valid) begin
        notify_owed_r[i_free.notify_idx] <= 1'b0;
      end
      if (alloc_valid) begin
        notify_owed_r[p3_r.idx] <= p3_r.wait_ctab;
      end
    end
  end

  // Four R beats for each accepted AR, in any interleaving of IDs
  logic [2:0] r_owed_r[MSHR_N];

  assign rvalid = i_rst_n && i_free.r_valid && r_owed_r[i_free.r_id] != '0;
  assign rlast  = r_owed_r[i_free.r_id] == 3'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < MSHR_N; e++) begin
        r_owed_r[e] <= '0;
      end
    end else begin
      if (rvalid) begin
        r_owed_r[i_free.r_id] <= r_owed_r[i_free.r_id] - 3'd1;
      end
      if (arvalid && i_free.arready) begin
        r_owed_r[arid[MSHR_IDX_W-1:0]] <= 3'(BEATS);
      end
    end
  end

  // A B only for an accepted AW without one, once every accepted AW has had its W burst
  logic [PWL_N-1:0] aw_open_r;
  logic signed [3:0] w_lead_r;

  assign bvalid = i_rst_n && i_free.b_valid && aw_open_r[i_free.b_id] && w_lead_r >= 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      w_lead_r  <= '0;
    end else begin
      if (bvalid) begin
        aw_open_r[i_free.b_id] <= 1'b0;
      end
      if (awvalid && i_free.awready) begin
        aw_open_r[awid[PWL_IDX_W-1:0]] <= 1'b1;
      end
      w_lead_r <= w_lead_r + 4'(wvalid && i_free.wready && wlast) - 4'(awvalid && i_free.awready);
    end
  end

  // A victim takes a free line buffer and pending-write entry, and each of its beats comes once
  logic [BEATS-1:0] victim_owed_r[WB_N];

  assign wb_alloc_valid = i_rst_n && i_free.wb_alloc_valid && free_lb[i_free.wb_alloc_lb] &&
      free_pwl[i_free.wb_alloc_pwl];

  always_comb begin
    for (int unsigned k = 0; k < BEATS; k++) begin
      wb_valid[k] = i_rst_n && i_free.wb_valid[k] && victim_owed_r[i_free.wb_idx[k]][k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned i = 0; i < WB_N; i++) begin
        victim_owed_r[i] <= '0;
      end
    end else begin
      for (int unsigned k = 0; k < BEATS; k++) begin
        if (wb_valid[k]) begin
          victim_owed_r[i_free.wb_idx[k]][k] <= 1'b0;
        end
      end
      if (wb_alloc_valid) begin
        victim_owed_r[i_free.wb_alloc_lb] <= '1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Accounting of targets
  // ---------------------------------------------------------------------
  // Targets taken by allocations and merges equal those answered by fill passes in P3 plus those
  // held by valid entries, for readers in total and for one tracked reader fixed at reset. A DMA
  // read is answered by its slot's bit in the fill's row mask, and we count one tracked slot, also
  // fixed at reset, which stands for every slot. Installs are counted like targets.
  rsp_target_t                                tracked_r;
  rbuf_idx_t                                  tracked_dma_r;
  account_t                                   taken_r;
  account_t                                   answered_r;
  account_t                                   tracked_taken_r;
  account_t                                   tracked_answered_r;
  account_t                                   dma_taken_r;
  account_t                                   dma_answered_r;
  account_t                                   install_taken_r;
  account_t                                   install_answered_r;
  account_t                                   held;
  account_t                                   tracked_held;
  account_t                                   dma_held;
  account_t                                   install_held;
  logic        [MSHR_N-1:0][MSHR_TARGETS-1:0] readers;
  logic        [MSHR_N-1:0][MSHR_TARGETS-1:0] dma_places;

  always_comb begin
    held = '0;
    tracked_held = '0;
    dma_held = '0;
    install_held = '0;
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      readers[e] = u_mshr.target_valid_r[e] & ~u_mshr.target_dma_r[e];
      dma_places[e] = u_mshr.target_valid_r[e] & u_mshr.target_dma_r[e];
      if (u_mshr.valid_r[e]) begin
        held = held + account_t'(count_targets(readers[e]));
        tracked_held = tracked_held +
            account_t'(count_tracked(readers[e], u_mshr.target_r[e], tracked_r));
        dma_held = dma_held +
            account_t'(count_slot(dma_places[e], u_mshr.dma_slot_r[e], tracked_dma_r));
        install_held = install_held + account_t'(u_mshr.install_r[e].valid);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r          <= i_free.tracked;
      tracked_dma_r      <= i_free.tracked_dma;
      taken_r            <= '0;
      answered_r         <= '0;
      tracked_taken_r    <= '0;
      tracked_answered_r <= '0;
      dma_taken_r        <= '0;
      dma_answered_r     <= '0;
      install_taken_r    <= '0;
      install_answered_r <= '0;
    end else begin
      taken_r <= taken_r + account_t'(alloc_valid && alloc.target_valid) +
          account_t'(merge_valid && !p3_r.dma);
      tracked_taken_r <= tracked_taken_r +
          account_t'(alloc_valid && alloc.target_valid && alloc.target == tracked_r) +
          account_t'(merge_valid && !p3_r.dma && p3_r.target == tracked_r);
      dma_taken_r <= dma_taken_r +
          account_t'((alloc_valid || merge_valid) && p3_r.dma && p3_r.dma_slot == tracked_dma_r);
      install_taken_r <= install_taken_r + account_t'(alloc_valid && alloc.install.valid);
      if (fill_done_valid) begin
        answered_r <= answered_r + account_t'(count_targets(p3_r.fill_req.target_valid));
        tracked_answered_r <= tracked_answered_r + account_t'(count_tracked(
            p3_r.fill_req.target_valid, p3_r.fill_req.target, tracked_r
        ));
        dma_answered_r <= dma_answered_r + account_t'(p3_r.fill_req.dma_rows[tracked_dma_r]);
        install_answered_r <= install_answered_r + account_t'(p3_r.fill_req.install.valid);
      end
    end
  end

  // A request is of one kind, and a fill stage of none
  function automatic logic kind_right(stage_t stage);
    return stage.fill ? !(stage.read || stage.dma || stage.install) :
        !(stage.read && stage.dma) && !(stage.install && (stage.read || stage.dma));
  endfunction

  logic kinds_right;

  assign kinds_right = kind_right(p1_r) && kind_right(p2_r) && kind_right(p3_r);

  // The tracked slot is in one place at most: a request in P1 to P3, or a target place
  logic [1:0] dma_in_pipe;
  logic       dma_slot_right;

  always_comb begin
    dma_in_pipe = 2'(p1_r.valid && !p1_r.fill && p1_r.dma && p1_r.dma_slot == tracked_dma_r) +
        2'(p2_r.valid && !p2_r.fill && p2_r.dma && p2_r.dma_slot == tracked_dma_r) +
        2'(p3_r.valid && !p3_r.fill && p3_r.dma && p3_r.dma_slot == tracked_dma_r);
    dma_slot_right = 3'(dma_in_pipe) + 3'(dma_held) == 3'(rbuf_busy_r[tracked_dma_r]) &&
        dma_held <= account_t'(1);
  end

  // ---------------------------------------------------------------------
  // Life of each entry
  // ---------------------------------------------------------------------
  // From allocation to the fill pass: whether the line was found in a line buffer, the copies
  // and R beats that brought it in, the merges, and whether the fill request was taken.
  logic [MSHR_N-1:0] live_r;
  logic [MSHR_N-1:0] from_lb_r;
  logic [MSHR_N-1:0] from_pwl_r;
  logic [MSHR_N-1:0] fill_taken_r;
  logic [MSHR_N-1:0] from_install_r;
  logic [MSHR_N-1:0] waited_ctab_r;
  logic [       1:0] copies_r       [MSHR_N];
  logic [       2:0] beats_r        [MSHR_N];
  logic [       1:0] merges_r       [MSHR_N];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r         <= '0;
      from_lb_r      <= '0;
      from_pwl_r     <= '0;
      fill_taken_r   <= '0;
      from_install_r <= '0;
      waited_ctab_r  <= '0;
      for (int unsigned e = 0; e < MSHR_N; e++) begin
        copies_r[e] <= '0;
        beats_r[e]  <= '0;
        merges_r[e] <= '0;
      end
    end else begin
      if (u_mshr.u_copy.copy_valid_r && copies_r[u_mshr.u_copy.copy_idx_r] != 2'd3) begin
        copies_r[u_mshr.u_copy.copy_idx_r] <= copies_r[u_mshr.u_copy.copy_idx_r] + 2'd1;
      end
      if (rvalid && beats_r[i_free.r_id] != 3'd7) begin
        beats_r[i_free.r_id] <= beats_r[i_free.r_id] + 3'd1;
      end
      if (merge_valid && merges_r[p3_r.idx] != 2'd3) begin
        merges_r[p3_r.idx] <= merges_r[p3_r.idx] + 2'd1;
      end
      if (fill_take) begin
        fill_taken_r[fill.idx] <= 1'b1;
      end
      if (fill_done_valid) begin
        live_r[fill_done_idx] <= 1'b0;
      end
      if (alloc_valid) begin
        live_r[p3_r.idx]         <= 1'b1;
        from_lb_r[p3_r.idx]      <= wb_lb_hit;
        from_pwl_r[p3_r.idx]     <= !wb_lb_hit && wb_pwl_hit;
        fill_taken_r[p3_r.idx]   <= 1'b0;
        from_install_r[p3_r.idx] <= p3_r.install;
        waited_ctab_r[p3_r.idx]  <= p3_r.wait_ctab;
        copies_r[p3_r.idx]       <= '0;
        beats_r[p3_r.idx]        <= '0;
        merges_r[p3_r.idx]       <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
  logic                   fill_matches;
  logic                   line_in;
  logic      [MSHR_N-1:0] lb_held;
  logic      [MSHR_N-1:0] copies_right;
  logic                   copy_right;
  logic                   merge_open;
  logic                   ar_id_free;
  mshr_idx_t              fill_idx;

  assign fill_idx = fill.idx;

  // The fill pass answers exactly the targets its entry holds
  always_comb begin
    fill_matches = p3_r.fill_req.target_valid == readers[fill_done_idx] &&
        p3_r.fill_req.dma_rows == rows_of(dma_places[fill_done_idx],
                                          u_mshr.dma_slot_r[fill_done_idx]) &&
        p3_r.fill_req.install == u_mshr.install_r[fill_done_idx];
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      if (p3_r.fill_req.target_valid[t]) begin
        fill_matches = fill_matches && p3_r.fill_req.target[t] == u_mshr.target_r[fill_done_idx][t];
      end
    end
  end

  // A taken fill has its whole line: one copy from a line buffer, or four R beats
  assign line_in = (from_lb_r[fill_idx] && !from_install_r[fill_idx]) ?
      copies_r[fill_idx] == 2'd1 && beats_r[fill_idx] == '0 :
      copies_r[fill_idx] == '0 &&
      beats_r[fill_idx] == (from_install_r[fill_idx] ? 3'd0 : 3'(BEATS));

  // An entry waiting for or copying its line buffer keeps it, with its own line
  always_comb begin
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      lb_held[e] = !(u_mshr.valid_r[e] && u_mshr.phase_r[e] inside {PH_WAIT_LB, PH_COPY}) ||
          (!free_lb[u_mshr.lb_r[e]] && u_wbuf.lb_line_r[u_mshr.lb_r[e]] == u_mshr.line_r[e]);
      copies_right[e] = copies_r[e] <= 2'd1;
    end
  end

  assign copy_right = !u_mshr.u_copy.copy_valid_r || (from_lb_r[u_mshr.u_copy.copy_idx_r] &&
      lb_complete[u_mshr.u_copy.copy_lb_r] &&
      u_mshr.u_copy.copy_lb_r == u_mshr.lb_r[u_mshr.u_copy.copy_idx_r] &&
      u_wbuf.lb_line_r[u_mshr.u_copy.copy_lb_r] == u_mshr.line_r[u_mshr.u_copy.copy_idx_r]);

  // A merge finds a slot in an entry whose fill is not yet taken
  assign merge_open = !merge_valid || (u_mshr.valid_r[p3_r.idx] &&
      !u_mshr.target_valid_r[p3_r.idx][MSHR_TARGETS-1] && !u_mshr.fill_sent_r[p3_r.idx]);

  assign ar_id_free = !(arvalid && i_free.arready) ||
      (32'(arid) < MSHR_N && r_owed_r[arid[MSHR_IDX_W-1:0]] == '0);

  // ---------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------
  // A taken fill request is carried by exactly one of the fill stage and P1 to P3, with the
  // entry's line and targets, and the entry is released exactly while its fill is in P2 or P3.
  logic [MSHR_N-1:0] carried_right;
  logic [MSHR_N-1:0] carried_copy;
  logic [MSHR_N-1:0] settle_right;
  logic [MSHR_N-1:0] source_right;
  logic [MSHR_N-1:0] beats_right;
  logic [MSHR_N-1:0] lines_right;
  logic [MSHR_N-1:0] notify_right;
  logic [  WB_N-1:0] lb_lines_right;
  logic              lookup_right;
  logic              release_right;

  function automatic logic same_fill(fill_req_t carried, mshr_idx_t e);
    return carried.line == u_mshr.line_r[e] && carried.target_valid == readers[e] &&
        carried.target == u_mshr.target_r[e] &&
        carried.dma_rows == rows_of(dma_places[e], u_mshr.dma_slot_r[e]) &&
        carried.install == u_mshr.install_r[e];
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      logic in_stage;
      logic in_p1;
      logic in_p2;
      logic in_p3;
      logic staged;
      logic complete;
      in_stage = u_mshr.u_fill.fill_valid_r && fill.idx == mshr_idx_t'(e);
      in_p1 = p1_r.valid && p1_r.fill && p1_r.fill_req.idx == mshr_idx_t'(e);
      in_p2 = p2_r.valid && p2_r.fill && p2_r.fill_req.idx == mshr_idx_t'(e);
      in_p3 = p3_r.valid && p3_r.fill && p3_r.fill_req.idx == mshr_idx_t'(e);
      staged = u_mshr.u_read.r_valid_r && u_mshr.u_read.r_idx_r == mshr_idx_t'(e);
      if (from_install_r[e]) begin
        complete = copies_r[e] == '0 && beats_r[e] == '0;
      end else begin
        complete = from_lb_r[e] ? copies_r[e] == 2'd1 && beats_r[e] == '0 :
            copies_r[e] == '0 && beats_r[e] == 3'(BEATS);
      end

      carried_right[e] = u_mshr.valid_r[e] ?
          (2'(in_stage) + 2'(in_p1) + 2'(in_p2) + 2'(in_p3)) == 2'(u_mshr.fill_sent_r[e]) &&
          fill_taken_r[e] == (in_p1 || in_p2 || in_p3) &&
          u_mshr.released_r[e] == (in_p2 || in_p3) && live_r[e] :
          !(in_stage || in_p1 || in_p2 || in_p3) && !u_mshr.released_r[e] && !live_r[e];
      carried_copy[e] = (!in_stage || (same_fill(fill, mshr_idx_t'(e)) && complete)) &&
          (!in_p1 || (same_fill(p1_r.fill_req, mshr_idx_t'(e)) && p1_r.line == p1_r.fill_req.line))
          && (!in_p2 ||
              (same_fill(p2_r.fill_req, mshr_idx_t'(e)) && p2_r.line == p2_r.fill_req.line)) &&
          (!in_p3 || (same_fill(p3_r.fill_req, mshr_idx_t'(e)) && p3_r.line == p3_r.fill_req.line));

      // Merges stop before the fill is picked, and the line is in once it is
      settle_right[e] = u_mshr.settle_r[e] != 2'd3 &&
          (!u_mshr.fill_sent_r[e] || u_mshr.settle_r[e] == 2'd2);
      settle_right[e] = settle_right[e] && (!(u_mshr.valid_r[e] && u_mshr.fill_sent_r[e]) ||
          u_mshr.phase_r[e] == PH_DONE ||
          (u_mshr.phase_r[e] == PH_READ && staged && u_mshr.beat_r[e] == beat_t'(BEATS - 1)));

      // The line comes from one source: a line buffer copied once, or one burst of R beats, or for
      // an install none at all
      source_right[e] = !u_mshr.valid_r[e] || (from_install_r[e] ?
          u_mshr.phase_r[e] == PH_DONE && beats_r[e] == '0 && copies_r[e] == '0 : from_lb_r[e] ?
          u_mshr.phase_r[e] inside {PH_WAIT_LB, PH_COPY, PH_DONE} && beats_r[e] == '0 &&
          copies_r[e] == 2'(u_mshr.phase_r[e] == PH_DONE) :
          !(u_mshr.phase_r[e] inside {PH_WAIT_LB, PH_COPY}) && copies_r[e] == '0 &&
          (u_mshr.phase_r[e] != PH_DONE || beats_r[e] == 3'(BEATS)));
      source_right[e] = source_right[e] && (!u_mshr.valid_r[e] ||
          (u_mshr.phase_r[e] == PH_COPY) == (u_mshr.u_copy.copy_valid_r &&
                                            u_mshr.u_copy.copy_idx_r == mshr_idx_t'(e)));
      source_right[e] = source_right[e] &&
          (!u_mshr.valid_r[e] || u_mshr.install_r[e].valid == from_install_r[e]);

      // The victim's invalidation is owed exactly while the entry waits for it
      notify_right[e] = notify_owed_r[e] == (u_mshr.valid_r[e] && !u_mshr.ctab_done_r[e]) &&
          !(u_mshr.valid_r[e] && u_mshr.fill_sent_r[e] && !u_mshr.ctab_done_r[e]);

      // R beats owed, staged and counted add up to one burst from the AR handshake on
      if (u_mshr.valid_r[e] && u_mshr.phase_r[e] == PH_READ) begin
        if (u_mshr.u_read.ar_valid_r && u_mshr.u_read.ar_idx_r == mshr_idx_t'(e)) begin
          beats_right[e] = r_owed_r[e] == '0 && u_mshr.beat_r[e] == '0 && !staged &&
              beats_r[e] == '0;
        end else begin
          beats_right[e] = r_owed_r[e] + 3'(u_mshr.beat_r[e]) + 3'(staged) == 3'(BEATS) &&
              beats_r[e] == 3'(u_mshr.beat_r[e]) + 3'(staged);
        end
      end else begin
        beats_right[e] = r_owed_r[e] == '0 && !staged && u_mshr.beat_r[e] == '0 &&
            !(u_mshr.u_read.ar_valid_r && u_mshr.u_read.ar_idx_r == mshr_idx_t'(e)) &&
            (u_mshr.phase_r[e] != PH_DONE || from_lb_r[e] || from_install_r[e] ||
             beats_r[e] == 3'(BEATS)) &&
            (u_mshr.phase_r[e] inside {PH_DONE, PH_READ} || beats_r[e] == '0);
      end

      // No two entries of one line
      lines_right[e] = 1'b1;
      for (int unsigned f = 0; f < MSHR_N; f++) begin
        if (f != e && u_mshr.valid_r[e] && u_mshr.valid_r[f]) begin
          lines_right[e] = lines_right[e] && u_mshr.line_r[e] != u_mshr.line_r[f];
        end
      end
    end

    // No two newest line buffers of one line
    for (int unsigned i = 0; i < WB_N; i++) begin
      lb_lines_right[i] = 1'b1;
      for (int unsigned j = 0; j < WB_N; j++) begin
        if (j != i && u_wbuf.lb_valid_r[i] && u_wbuf.lb_newest_r[i] && u_wbuf.lb_valid_r[j] &&
            u_wbuf.lb_newest_r[j]) begin
          lb_lines_right[i] = lb_lines_right[i] && u_wbuf.lb_line_r[i] != u_wbuf.lb_line_r[j];
        end
      end
    end
  end

  // The fill taken into P0 is in P1 when the tracker releases it
  assign release_right = u_mshr.u_fill.release_valid_r == (p1_r.valid && p1_r.fill) &&
      (!u_mshr.u_fill.release_valid_r || u_mshr.u_fill.release_idx_r == p1_r.fill_req.idx);

  // What P2 holds of its P1 lookup, and what P3 commands, still stand against the entries
  always_comb begin
    lookup_right = 1'b1;
    if (p2_r.valid && !p2_r.fill) begin
      if (p2_r.hit) begin
        lookup_right = u_mshr.valid_r[p2_r.idx] && u_mshr.line_r[p2_r.idx] == p2_r.line;
        if (p2_r.mergeable) begin
          lookup_right = lookup_right && u_mshr.settle_r[p2_r.idx] != 2'd2 &&
              !u_mshr.fill_sent_r[p2_r.idx] &&
              !u_mshr.target_valid_r[p2_r.idx][MSHR_TARGETS-1];
        end
      end else begin
        for (int unsigned e = 0; e < MSHR_N; e++) begin
          lookup_right = lookup_right && !(u_mshr.valid_r[e] && u_mshr.line_r[e] == p2_r.line);
        end
      end
    end
    if (p3_r.valid && p3_r.merge) begin
      lookup_right = lookup_right && u_mshr.line_r[p3_r.idx] == p3_r.line;
    end
    if (p3_r.valid && p3_r.alloc) begin
      for (int unsigned e = 0; e < MSHR_N; e++) begin
        lookup_right = lookup_right && !(u_mshr.valid_r[e] && u_mshr.line_r[e] == p3_r.line);
      end
    end
    if (p3_r.valid && p3_r.fill) begin
      lookup_right = lookup_right && !p3_r.merge && !p3_r.alloc;
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_mshr_target_once : assert (taken_r == answered_r + held);
      a_mshr_tracked_once : assert (tracked_taken_r == tracked_answered_r + tracked_held);
      a_mshr_fill_targets : assert (!fill_done_valid || fill_matches);
      a_mshr_answer_live :
      assert (!fill_done_valid || (live_r[fill_done_idx] && fill_taken_r[fill_done_idx]));
      a_mshr_fill_once : assert (!fill_take || (live_r[fill_idx] && !fill_taken_r[fill_idx]));
      a_mshr_line_in : assert (!fill_take || line_in);
      a_mshr_copy_once : assert (copies_right == '1);
      a_mshr_copy_held : assert (copy_right);
      a_mshr_lb_held : assert (lb_held == '1);
      a_mshr_merge_open : assert (merge_open);
      a_mshr_alloc_free : assert (!alloc_valid || !u_mshr.valid_r[p3_r.idx]);
      a_mshr_ar_id_free : assert (ar_id_free);
      a_mshr_fill_carried : assert (carried_right == '1 && release_right);
      a_mshr_fill_copy : assert (carried_copy == '1);
      a_mshr_settle : assert (settle_right == '1);
      a_mshr_line_source : assert (source_right == '1);
      a_mshr_read_beats : assert (beats_right == '1);
      a_mshr_lines_unique : assert (lines_right == '1 && lb_lines_right == '1);
      a_mshr_lookup_held : assert (lookup_right);
      a_mshr_dma_once : assert (dma_taken_r == dma_answered_r + dma_held);
      a_mshr_request_kind : assert (kinds_right);
      a_mshr_dma_slot : assert (dma_slot_right);
      a_mshr_install_once : assert (install_taken_r == install_answered_r + install_held);
      a_mshr_victim_first : assert (!fill_take || !notify_owed_r[fill_idx]);
      a_mshr_notify_owed : assert (notify_right == '1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_mshr_two_merged_filled :
      cover (fill_done_valid && merges_r[fill_done_idx] == 2'd2 &&
             p3_r.fill_req.target_valid == '1);
      c_mshr_lb_hit_filled :
      cover (fill_done_valid && from_lb_r[fill_done_idx] && p3_r.fill_req.target_valid != '0);
      c_mshr_pwl_hit_filled :
      cover (fill_done_valid && from_pwl_r[fill_done_idx] && p3_r.fill_req.target_valid != '0);
      c_mshr_dma_reader_filled :
      cover (fill_done_valid && p3_r.fill_req.dma_rows != '0 && p3_r.fill_req.target_valid != '0);
      c_mshr_two_dma_filled : cover (fill_done_valid && $countones(p3_r.fill_req.dma_rows) == 2);
      c_mshr_install_merged_filled :
      cover (fill_done_valid && p3_r.fill_req.install.valid && waited_ctab_r[fill_done_idx] &&
             p3_r.fill_req.target_valid != '0 && p3_r.fill_req.dma_rows != '0);
      c_mshr_install_buffered_filled :
      cover (fill_done_valid && p3_r.fill_req.install.valid &&
             (from_lb_r[fill_done_idx] || from_pwl_r[fill_done_idx]));
    end
  end
`else
  a_mshr_target_once :
  assert property (@(posedge i_clk) disable iff (!checking) taken_r == answered_r + held)
  else $error("miss target lost or answered twice");

  a_mshr_tracked_once :
  assert property (@(posedge i_clk) disable iff (!checking)
    tracked_taken_r == tracked_answered_r + tracked_held)
  else $error("tracked miss target lost or answered twice");

  a_mshr_fill_targets :
  assert property (@(posedge i_clk) disable iff (!checking) fill_done_valid |-> fill_matches)
  else $error("fill pass answers other targets than its entry holds");

  a_mshr_answer_live :
  assert property (@(posedge i_clk) disable iff (!checking)
    fill_done_valid |-> live_r[fill_done_idx] && fill_taken_r[fill_done_idx])
  else $error("fill pass for an entry not allocated or whose fill was not taken");

  a_mshr_fill_once :
  assert property (@(posedge i_clk) disable iff (!checking)
    fill_take |-> live_r[fill_idx] && !fill_taken_r[fill_idx])
  else $error("fill request for an idle entry or taken twice");

  a_mshr_line_in :
  assert property (@(posedge i_clk) disable iff (!checking) fill_take |-> line_in)
  else $error("fill request taken before its whole line is in");

  a_mshr_copy_once :
  assert property (@(posedge i_clk) disable iff (!checking) copies_right == '1)
  else $error("line buffer copied twice into one entry");

  a_mshr_copy_held :
  assert property (@(posedge i_clk) disable iff (!checking) copy_right)
  else $error("copy from a line buffer that is incomplete or holds another line");

  a_mshr_lb_held :
  assert property (@(posedge i_clk) disable iff (!checking) lb_held == '1)
  else $error("line buffer of a waiting entry freed or reused");

  a_mshr_merge_open :
  assert property (@(posedge i_clk) disable iff (!checking) merge_open)
  else $error("merge into an entry that no longer accepts targets");

  a_mshr_alloc_free :
  assert property (@(posedge i_clk) disable iff (!checking)
    alloc_valid |-> !u_mshr.valid_r[p3_r.idx])
  else $error("allocation of a busy entry");

  a_mshr_ar_id_free :
  assert property (@(posedge i_clk) disable iff (!checking) ar_id_free)
  else $error("AR for an ARID still in flight");

  a_mshr_dma_once :
  assert property (@(posedge i_clk) disable iff (!checking)
    dma_taken_r == dma_answered_r + dma_held)
  else $error("DMA target lost or answered twice");

  a_mshr_dma_slot :
  assert property (@(posedge i_clk) disable iff (!checking) dma_slot_right)
  else $error("read buffer slot held twice or lost");

  a_mshr_install_once :
  assert property (@(posedge i_clk) disable iff (!checking)
    install_taken_r == install_answered_r + install_held)
  else $error("install lost or filled twice");

  a_mshr_victim_first :
  assert property (@(posedge i_clk) disable iff (!checking) fill_take |-> !notify_owed_r[fill_idx])
  else $error("fill request taken before the victim's invalidation was done");
`endif

endmodule
