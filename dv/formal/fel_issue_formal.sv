// Unit proof harness of the ingress's issue into P0, with the flush walker as its maintenance source
//
// Every input is free apart from the P2 outcome, which comes two cycles after each slotted
// operation with its slot, as the pipeline proof shows, and reports unused only holds the slot
// has. The properties are the forms that the wait buffer, pipeline and formatter proofs take of
// the ingress. Their concurrent twins run in the slice harness, because the ingress's own
// assertions refuse the free inputs used here.
module fel_issue_formal
  import fel_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_ready,
    input logic                   i_dreq_valid,
    input dreq_flit_t             i_dreq_flit,
    input logic                   i_clnup_valid,
    input l1_id_t                 i_clnup_src,
    input line_t                  i_clnup_line,
    input line_t                  i_full_line,
    input logic                   i_fill_valid,
    input fill_req_t              i_fill,
    input logic                   i_flush_start,
    input logic                   i_flush_leave,
    input logic                   i_ctab_flush_open,
    input logic                   i_wb_wait,
    input logic                   i_scrub_valid,
    input line_t                  i_scrub_line,
    input logic                   i_p2_park,
    input wait_class_e            i_p2_wclass,
    input line_t                  i_p2_line,
    input hold_t                  i_p2_hold_unused,
    input logic                   i_rsp_return,
    input logic                   i_rsp_slot_free,
    input logic                   i_ctab_free_valid,
    input line_t                  i_ctab_free_line,
    input logic                   i_ctab_free_full,
    input logic                   i_mshr_free_valid,
    input line_t                  i_mshr_free_line,
    input logic                   i_wb_free,
    input logic                   i_wpass_done_valid,
    input set_t                   i_wpass_done_set,
    input fel_pipe_pkg::set_way_t i_filled,
    input logic                   i_wave_due,
    input logic                   i_dma_rd_valid,
    input line_t                  i_dma_rd_line,
    input rbuf_idx_t              i_dma_rd_slot,
    input logic                   i_dma_wr_valid,
    input line_t                  i_dma_wr_line,
    input wbuf_idx_t              i_dma_wr_slot,
    input logic                   i_dma_wr_full
);

  localparam slice_t SLICE = slice_t'(0);
  localparam int unsigned DREQ_DEPTH = 2;

  // Reset in the first cycle
  logic checking;

  fel_formal_reset_start u_reset_start (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_checking(checking)
  );

  // ---------------------------------------------------------------------
  // Flush walker and ingress
  // ---------------------------------------------------------------------
  logic        maint_valid;
  logic        maint_ready;
  pipe_op_t    maint_op;
  logic        op_valid;
  pipe_op_t    op;
  logic        p2_valid;
  p2_outcome_t p2;

  fel_flush u_flush (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_slice_id       (SLICE),
      .i_start          (i_flush_start),
      .o_busy           (),
      .o_done           (),
      .o_maint_valid    (maint_valid),
      .i_maint_ready    (maint_ready),
      .o_maint_op       (maint_op),
      .i_leave          (i_flush_leave),
      .i_ctab_flush_open(i_ctab_flush_open),
      .o_wb_mark        (),
      .o_wb_track       (),
      .i_wb_wait        (i_wb_wait)
  );

  fel_ingress u_ingress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slice_id        (SLICE),
      .i_ready           (i_ready),
      .i_dreq_valid      (i_dreq_valid),
      .o_dreq_ready      (),
      .i_dreq_flit       (i_dreq_flit),
      .i_l1_class        ('0),
      .i_clnup_valid     (i_clnup_valid),
      .o_clnup_ready     (),
      .i_clnup_src       (i_clnup_src),
      .i_clnup_line      (i_clnup_line),
      .i_full_line       (i_full_line),
      .o_full_queued     (),
      .i_fill_valid      (i_fill_valid),
      .o_fill_ready      (),
      .i_fill            (i_fill),
      .i_maint_valid     (maint_valid),
      .o_maint_ready     (maint_ready),
      .i_maint_op        (maint_op),
      .i_scrub_valid     (i_scrub_valid),
      .i_scrub_line      (i_scrub_line),
      .o_scrub_drop      (),
      .i_dma_rd_valid    (i_dma_rd_valid),
      .o_dma_rd_ready    (),
      .i_dma_rd_line     (i_dma_rd_line),
      .i_dma_rd_slot     (i_dma_rd_slot),
      .i_dma_wr_valid    (i_dma_wr_valid),
      .o_dma_wr_ready    (),
      .i_dma_wr_line     (i_dma_wr_line),
      .i_dma_wr_slot     (i_dma_wr_slot),
      .i_dma_wr_full     (i_dma_wr_full),
      .i_dma_rd_class    ('0),
      .i_dma_wr_class    ('0),
      .o_op_valid        (op_valid),
      .o_op              (op),
      .i_p2_valid        (p2_valid),
      .i_p2              (p2),
      .i_rsp_return      (i_rsp_return),
      .i_rsp_slot_free   (i_rsp_slot_free),
      .i_ctab_free_valid (i_ctab_free_valid),
      .i_ctab_free_line  (i_ctab_free_line),
      .i_ctab_free_way   ('0),
      .i_ctab_free_full  (i_ctab_free_full),
      .i_mshr_free_valid (i_mshr_free_valid),
      .i_mshr_free_line  (i_mshr_free_line),
      .i_mshr_free_way   ('0),
      .i_wb_free         (i_wb_free),
      .i_wpass_done_valid(i_wpass_done_valid),
      .i_wpass_done_set  (i_wpass_done_set),
      .i_wpass_done_way  ('0),
      .i_filled          (i_filled),
      .i_wave_due        (i_wave_due),
      .i_victim_valid    (1'b0),
      .i_victim_way      ('0),
      .i_way_mask        ('1),
      .i_way_mask_write  (1'b0),
      .o_hold            (),
      .o_held            (),
      .o_handoff         (),
      .o_kept            (),
      .o_idle            ()
  );

  // ---------------------------------------------------------------------
  // P2 outcome two cycles after each slotted operation
  // ---------------------------------------------------------------------
  logic      [1:0] slotted_r;
  wait_idx_t [1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slotted_r <= '0;
    end else begin
      slotted_r <= {slotted_r[0], op_valid && op.has_slot};
    end
    slot_r <= {slot_r[0], op.slot};
  end

  assign p2_valid = slotted_r[1];

  always_comb begin
    p2 = '0;
    p2.slot = slot_r[1];
    p2.park = i_p2_park;
    p2.wclass = (i_p2_wclass > WAIT_HOLD) ? WAIT_LINE : i_p2_wclass;
    p2.line = i_p2_line;
    p2.hold_unused = i_p2_hold_unused & u_ingress.u_wait.u_hold.token_r[slot_r[1]];
  end

  // A slot is in flight exactly when one of P1, P2 or the wait buffer's registered outcome
  // carries it, and age is a strict order of the used slots, as in the wait buffer proof. These
  // keep outcomes and replays to slots in the right state.
  logic [WAIT_N-1:0] carried_once;
  logic [WAIT_N-1:0] order_right;
  logic [WAIT_N-1:0] out_sel;

  assign out_sel = u_ingress.u_wait.out_valid_r ? (WAIT_N)'(1) << u_ingress.u_wait.out_r.slot : '0;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      order_right[i] = !u_ingress.u_wait.older_r[i][i];
      for (int unsigned j = 0; j < WAIT_N; j++) begin
        if (j != i && u_ingress.u_wait.used[i] && u_ingress.u_wait.used[j]) begin
          order_right[i] = order_right[i] &&
              (u_ingress.u_wait.older_r[i][j] != u_ingress.u_wait.older_r[j][i]);
          for (int unsigned k = 0; k < WAIT_N; k++) begin
            if (u_ingress.u_wait.used[k] && u_ingress.u_wait.older_r[i][j] &&
                u_ingress.u_wait.older_r[j][k]) begin
              order_right[i] = order_right[i] && u_ingress.u_wait.older_r[i][k];
            end
          end
        end
      end
    end
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      logic [1:0] carriers;
      carriers = 2'(slotted_r[0] && slot_r[0] == wait_idx_t'(i)) +
          2'(slotted_r[1] && slot_r[1] == wait_idx_t'(i)) +
          2'(u_ingress.u_wait.out_valid_r && u_ingress.u_wait.out_r.slot == wait_idx_t'(i));
      carried_once[i] = carriers == ((u_ingress.u_wait.state_r[i] == 2'd1) ? 2'd1 : 2'd0);
    end
  end

  // ---------------------------------------------------------------------
  // Requests in the form the pipeline proof takes
  // ---------------------------------------------------------------------
  // A request without an error has a known opcode and AMO code, and an atomic is aligned. This
  // holds for every request held on the way: the first flit of a write, the request queue and
  // the wait slots of requests, and only a flush operation goes by set and way. The walker's
  // flush operation is its set's tag-zero line and way with every other field zero. The request
  // queue of two entries has its tail a count past its head.
  function automatic logic classified(req_t req);
    logic known;
    logic aligned;
    known = req.op inside {DREQ_RD, DREQ_WR, DREQ_LL, DREQ_SC, DREQ_CAS, DREQ_AMO} &&
        !(req.op == DREQ_AMO && req.amo > AMO_MAXU);
    aligned = !(req.op inside {DREQ_LL, DREQ_SC, DREQ_CAS, DREQ_AMO}) ||
        (req.size64 ? req.offset[2:0] == 3'd0 : req.offset[1:0] == 2'd0);
    return req.err != ERR_NONE || (known && aligned);
  endfunction

  logic                  first_right;
  logic                  queue_shape;
  logic                  queue_right;
  logic     [WAIT_N-1:0] slots_right;
  logic                  op_right;
  pipe_op_t              flush_expected;
  logic                  flush_right;

  always_comb begin
    flush_expected = '0;
    flush_expected.kind = OPK_FLUSH;
    flush_expected.req.line = make_line('0, line_set(maint_op.req.line), SLICE);
    flush_expected.maint_way = maint_op.maint_way;
    flush_expected.by_way = 1'b1;
    flush_right = !maint_valid || maint_op == flush_expected;

    first_right = !u_ingress.u_request.first_valid_r || classified(u_ingress.u_request.first_r);
    queue_shape = u_ingress.u_request.u_dreq_queue.count_r <= 2'(DREQ_DEPTH) &&
        u_ingress.u_request.u_dreq_queue.tail_r == u_ingress.u_request.u_dreq_queue.head_r +
        1'(u_ingress.u_request.u_dreq_queue.count_r);
    queue_right = 1'b1;
    for (int unsigned k = 0; k < DREQ_DEPTH; k++) begin
      queue_right = queue_right && (!u_ingress.u_request.dreq_occupied[k] ||
                                    classified(req_t'(u_ingress.u_request.dreq_entries[k])));
    end
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      slots_right[i] = !u_ingress.u_wait.used[i] ||
          (u_ingress.u_wait.kind_r[i] inside {OPK_REQ, OPK_FLUSH, OPK_SCRUB, OPK_DMA_RD, OPK_DMA_WR} &&
           (u_ingress.u_wait.kind_r[i] != OPK_REQ || classified(u_ingress.u_wait.req_r[i])) &&
          (!u_ingress.u_wait.by_way_r[i] || u_ingress.u_wait.kind_r[i] == OPK_FLUSH));
    end
    op_right = !op_valid || (op.has_slot == !(op.kind inside {OPK_FILL, OPK_CLNUP}) &&
                             (op.kind != OPK_REQ || classified(op.req)) &&
        (!op.by_way || op.kind == OPK_FLUSH));
  end

  // ---------------------------------------------------------------------
  // Use of the wait buffer and of response credits
  // ---------------------------------------------------------------------
  // A new operation takes a slot only when one is free and parks at once exactly when it is
  // ordered behind an older slot. At most one operation enters P0 a cycle, and a slotted one is
  // the replay or the new operation with its own slot and line. Only the flush walk names a set
  // and way, a response credit is taken only while one is held, and a fill taken at its port
  // enters P0 in the same cycle as offered.
  logic alloc_right;
  logic fill_right;
  logic p0_right;
  logic credit_right;
  logic grants_right;

  always_comb begin
    alloc_right = !u_ingress.alloc_valid || (u_ingress.slot_free &&
        u_ingress.alloc_park == (u_ingress.new_ordered && u_ingress.new_follow) &&
        (!u_ingress.new_by_way || u_ingress.new_kind == OPK_FLUSH));
    grants_right = !(u_ingress.replay_issue && u_ingress.alloc_valid && !u_ingress.alloc_park);
    p0_right = (op_valid && op.has_slot) ==
        (u_ingress.replay_issue || (u_ingress.alloc_valid && !u_ingress.alloc_park));
    if (u_ingress.replay_issue) begin
      p0_right = p0_right && u_ingress.replay_valid && op.slot == u_ingress.replay_slot &&
          op.req.line == u_ingress.replay_req.line && op.by_way == u_ingress.replay_by_way &&
          op.holder == u_ingress.replay_holder;
    end else if (u_ingress.alloc_valid && !u_ingress.alloc_park) begin
      p0_right = p0_right && op.slot == u_ingress.free_slot &&
          op.req.line == u_ingress.new_req.line && op.by_way == u_ingress.new_by_way &&
          op.holder == '0;
    end
    credit_right = !u_ingress.take_credit || u_ingress.credit_r != '0;
    fill_right = (i_fill_valid && u_ingress.o_fill_ready) == (op_valid && op.kind == OPK_FILL) &&
        (!(op_valid && op.kind == OPK_FILL) || (op.fill == i_fill && op.req.line == i_fill.line));
  end

  // ---------------------------------------------------------------------
  // DMA operations
  // ---------------------------------------------------------------------
  // DMA operations hold no more wait slots than their caps. A partial DMA write, new or
  // replayed, enters P0 no sooner than three cycles after any RMW, and no RMW enters in the two
  // cycles after it. The free-slot count that lets DMA pass a ready head never overstates.
  logic [1:0] partial_seen_r;
  logic [1:0] rmw_seen_r;
  logic       partial_now;
  logic       rmw_now;
  logic       dma_caps_right;
  logic       dma_spacing_right;
  logic       dma_free_right;

  assign partial_now = op_valid && op.kind == OPK_DMA_WR && !op.req.dma.full;
  assign rmw_now = op_valid && (op.kind == OPK_SCRUB || partial_now || (op.kind == OPK_REQ
      && op.req.err == ERR_NONE && op.req.op inside {DREQ_WR, DREQ_SC, DREQ_CAS, DREQ_AMO}));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      partial_seen_r <= '0;
      rmw_seen_r     <= '0;
    end else begin
      partial_seen_r <= {partial_seen_r[0], partial_now};
      rmw_seen_r     <= {rmw_seen_r[0], rmw_now};
    end
  end

  always_comb begin
    int unsigned reads;
    int unsigned writes;
    reads  = 0;
    writes = 0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (u_ingress.u_wait.used[i] && u_ingress.u_wait.kind_r[i] == OPK_DMA_RD) reads++;
      if (u_ingress.u_wait.used[i] && u_ingress.u_wait.kind_r[i] == OPK_DMA_WR) writes++;
    end
    dma_caps_right = reads <= DMA_RD_WAIT_MAX && writes <= DMA_WR_WAIT_MAX &&
        reads + writes <= DMA_WAIT_MAX;
    dma_spacing_right = (!partial_now || rmw_seen_r == '0) && (!rmw_now || partial_seen_r == '0);
    dma_free_right = !u_ingress.u_dma_admit.free_two || $countones(~u_ingress.wait_used) >= 2;
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_issue_carried_once : assert (carried_once == '1);
      a_issue_out_sel : assert (u_ingress.u_wait.out_sel_r == out_sel);
      a_issue_age_order : assert (order_right == '1);
      a_issue_first_classified : assert (first_right);
      a_issue_queue_shape : assert (queue_shape);
      a_issue_queue_classified : assert (queue_right);
      a_issue_slots_classified : assert (slots_right == '1);
      a_issue_op_classified : assert (op_right);
      a_issue_flush_formed : assert (flush_right);
      a_issue_alloc_legal : assert (alloc_right);
      a_issue_one_into_p0 : assert (grants_right);
      a_issue_p0_slot : assert (p0_right);
      a_issue_credit_held : assert (credit_right);
      a_issue_fill_into_p0 : assert (fill_right);
      a_issue_dma_caps : assert (dma_caps_right);
      a_issue_dma_spacing : assert (dma_spacing_right);
      a_issue_dma_free : assert (dma_free_right);
    end
  end
`endif

endmodule
