// Unit proof harness of the pipeline, P0 to P3
//
// Every input of the pipeline is a free input of this harness, so its tables, the ingress's
// operations and the array contents are arbitrary. The proof covers what the other unit proofs
// take of the pipeline: each slotted operation's P2 outcome, each response credit used once,
// each cleanup ended once in P3, each DMA read served once and each DMA write performed or
// installed once, and the form of its response commands and table opens. The
// concurrent twins of these properties are in the slice harness, because the pipeline's own
// assertions refuse the illegal operations that free inputs make.
module fel_pipe_formal
  import fel_pkg::*;
  import fel_pipe_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input threshold_t               i_threshold,
    input epoch_t                   i_epoch,
    input class_masks_t             i_way_mask,
    input logic                     i_flush_range,
    input line_t                    i_flush_base,
    input line_t                    i_flush_limit,
    input logic                     i_op_valid,
    input pipe_op_t                 i_op_free,
    input hold_t                    i_hold,
    input set_way_t   [ WAIT_N-1:0] i_kept,
    input set_way_t   [ WAIT_N-1:0] i_held,
    input set_way_t                 i_handoff,
    input logic                     i_ctab_lookup_hit,
    input ctab_idx_t                i_ctab_lookup_idx,
    input tx_type_e                 i_ctab_lookup_type,
    input way_mask_t                i_ctab_way_lock,
    input logic       [ CTAB_N-1:0] i_ctab_free,
    input logic                     i_ctab_full_open,
    input logic                     i_rsv_lookup_live,
    input logic                     i_rsv_set_granted,
    input logic                     i_mshr_lookup_hit,
    input mshr_idx_t                i_mshr_lookup_idx,
    input logic                     i_mshr_lookup_mergeable,
    input way_mask_t                i_mshr_way_lock,
    input logic       [ MSHR_N-1:0] i_mshr_free,
    input logic       [   WB_N-1:0] i_wb_free_lb,
    input logic       [  PWL_N-1:0] i_wb_free_pwl,
    input logic       [WPASS_N-1:0] i_wpass_valid,
    input set_t       [WPASS_N-1:0] i_wpass_set,
    input way_t       [WPASS_N-1:0] i_wpass_way,
    input rsp_idx_t                 i_rsp_alloc_slot
);

  // Reset in the first cycle
  logic checking;

  fel_formal_reset_start u_reset_start (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_checking(checking)
  );

  // Operations as the ingress sends them: every request, flush and scrub owns a wait slot and
  // fills and cleanups none, only a flush operation goes by set and way, a request with no error
  // has a known opcode and AMO code, and an atomic is aligned to its size.
  pipe_op_t i_op;
  pipe_op_t op_in;
  logic     known_op;
  logic     aligned;

  always_comb begin
    i_op = i_op_free;
    i_op.has_slot = !(i_op.kind inside {OPK_FILL, OPK_CLNUP});
    i_op.by_way = i_op.by_way && i_op.kind == OPK_FLUSH;
    known_op = i_op.req.op inside {DREQ_RD, DREQ_WR, DREQ_LL, DREQ_SC, DREQ_CAS, DREQ_AMO} &&
        !(i_op.req.op == DREQ_AMO && i_op.req.amo > AMO_MAXU);
    aligned = !(i_op.req.op inside {DREQ_LL, DREQ_SC, DREQ_CAS, DREQ_AMO}) ||
        (i_op.req.size64 ? i_op.req.offset[2:0] == 3'd0 : i_op.req.offset[1:0] == 2'd0);
    if (i_op.kind == OPK_REQ && i_op.req.err == ERR_NONE && !known_op) begin
      i_op.req.err = ERR_OPCODE;
    end else if (i_op.kind == OPK_REQ && i_op.req.err == ERR_NONE && !aligned) begin
      i_op.req.err = ERR_ALIGN;
    end
    op_in = i_op;
  end

  // The table's free entries and FULL_INVAL flag: an entry is taken and the flag raised only by
  // the pipeline's own open in the cycle before, as the coherence table proof shows
  logic [CTAB_N-1:0] ctab_free;
  logic              ctab_full_open;
  logic [CTAB_N-1:0] free_before_r;
  logic [CTAB_N-1:0] opened_r;
  logic              full_before_r;
  logic              full_opened_r;

  always_comb begin
    ctab_free = i_ctab_free | (free_before_r & ~opened_r);
    ctab_full_open = i_ctab_full_open && (full_before_r || full_opened_r);
  end

  logic        ready;
  logic        p2_valid;
  p2_outcome_t p2;
  logic        rsp_return;
  logic        open_valid;
  ctab_idx_t   open_idx;
  ctab_open_t  open;
  logic        dec_valid;
  logic        cmd_valid;
  rsp_cmd_t    cmd;
  logic        proto_err;
  logic        class_miss_valid;
  req_class_t  class_miss_class;

  fel_pipe u_pipe (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_threshold            (i_threshold),
      .i_epoch                (i_epoch),
      .i_way_mask             (i_way_mask),
      .o_class_miss_valid     (class_miss_valid),
      .o_class_miss_class     (class_miss_class),
      .i_flush_range          (i_flush_range),
      .i_flush_base           (i_flush_base),
      .i_flush_limit          (i_flush_limit),
      .i_op_valid             (i_op_valid),
      .i_op                   (op_in),
      .i_hold                 (i_hold),
      .i_kept                 (i_kept),
      .i_held                 (i_held),
      .i_handoff              (i_handoff),
      .i_ctab_lookup_hit      (i_ctab_lookup_hit),
      .i_ctab_lookup_idx      (i_ctab_lookup_idx),
      .i_ctab_lookup_type     (i_ctab_lookup_type),
      .i_ctab_way_lock        (i_ctab_way_lock),
      .i_ctab_free            (ctab_free),
      .i_ctab_full_open       (ctab_full_open),
      .i_rsv_lookup_live      (i_rsv_lookup_live),
      .i_rsv_set_granted      (i_rsv_set_granted),
      .i_mshr_lookup_hit      (i_mshr_lookup_hit),
      .i_mshr_lookup_idx      (i_mshr_lookup_idx),
      .i_mshr_lookup_mergeable(i_mshr_lookup_mergeable),
      .i_mshr_way_lock        (i_mshr_way_lock),
      .i_mshr_free            (i_mshr_free),
      .i_wb_free_lb           (i_wb_free_lb),
      .i_wb_free_pwl          (i_wb_free_pwl),
      .i_wpass_valid          (i_wpass_valid),
      .i_wpass_set            (i_wpass_set),
      .i_wpass_way            (i_wpass_way),
      .i_rsp_alloc_slot       (i_rsp_alloc_slot),
      .o_ready                (ready),
      .o_p2_valid             (p2_valid),
      .o_p2                   (p2),
      .o_rsp_return           (rsp_return),
      .o_flush_leave          (),
      .o_filled               (),
      .o_ctab_lookup_line     (),
      .o_ctab_lookup_set      (),
      .o_ctab_open_valid      (open_valid),
      .o_ctab_open_idx        (open_idx),
      .o_ctab_open            (open),
      .o_ctab_dec_valid       (dec_valid),
      .o_ctab_dec_idx         (),
      .o_rsv_lookup_src       (),
      .o_rsv_lookup_line      (),
      .o_rsv_set_valid        (),
      .o_rsv_set_src          (),
      .o_rsv_set_line         (),
      .o_rsv_clear_own_valid  (),
      .o_rsv_clear_own_src    (),
      .o_rsv_clear_line_valid (),
      .o_rsv_clear_line       (),
      .o_mshr_lookup_line     (),
      .o_mshr_lookup_set      (),
      .o_mshr_alloc_valid     (),
      .o_mshr_alloc_idx       (),
      .o_mshr_alloc           (),
      .o_mshr_merge_valid     (),
      .o_mshr_merge_idx       (),
      .o_mshr_merge_target    (),
      .o_mshr_merge_dma       (),
      .o_mshr_fill_done_valid (),
      .o_mshr_fill_done_idx   (),
      .o_wb_alloc_valid       (),
      .o_wb_alloc_lb          (),
      .o_wb_alloc_pwl         (),
      .o_wb_alloc_line        (),
      .o_data_cmd_valid       (),
      .o_data_cmd             (),
      .o_data_fill_next_valid (),
      .o_data_fill_next_mshr  (),
      .o_data_wbuf_p1         (),
      .o_data_wbuf_p2         (),
      .o_rsp_cmd_valid        (cmd_valid),
      .o_rsp_cmd              (cmd),
      .o_proto_err            (proto_err),
      .o_dir_parity_err       (),
      .o_dir_parity_line      (),
      .o_dma_wr_done          ()
  );

  // ---------------------------------------------------------------------
  // Operations entering P0, three cycles back
  // ---------------------------------------------------------------------
  logic      [2:0] clnup_r;
  logic      [1:0] slotted_r;
  wait_idx_t [1:0] slotted_slot_r;
  logic            needs_r;
  logic            return_r;
  logic            full_drop_r;
  logic            req_left_r;
  logic            req_parked_r;
  logic            p2_clnup;
  logic            p3_clnup;
  logic      [1:0] credit_in_r;
  logic      [1:0] by_way_in_r;
  line_t     [1:0] line_in_r;
  hold_t     [1:0] holder_in_r;
  logic            credit_at_p2;

  assign credit_at_p2 = u_pipe.p2_valid_r && u_pipe.p2_r.op.kind inside {OPK_REQ, OPK_FILL};

  assign p2_clnup = u_pipe.p2_valid_r && u_pipe.p2_r.op.kind == OPK_CLNUP;
  assign p3_clnup = u_pipe.p3_valid_r && u_pipe.p3_r.kind == OPK_CLNUP;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clnup_r <= '0;
      slotted_r <= '0;
      credit_in_r <= '0;
      free_before_r <= '1;
      opened_r <= '0;
      full_before_r <= 1'b0;
      full_opened_r <= 1'b0;
      needs_r <= 1'b0;
      return_r <= 1'b0;
      req_left_r <= 1'b0;
      req_parked_r <= 1'b0;
    end else begin
      req_left_r <= u_pipe.p2_valid_r && u_pipe.p2_r.op.kind == OPK_REQ && !(p2_valid && p2.park);
      req_parked_r <= u_pipe.p2_valid_r && u_pipe.p2_r.op.kind == OPK_REQ && p2_valid && p2.park;
      clnup_r <= {clnup_r[1:0], i_op_valid && i_op.kind == OPK_CLNUP};
      slotted_r <= {slotted_r[0], i_op_valid && i_op.has_slot};
      credit_in_r <= {credit_in_r[0], i_op_valid && i_op.kind inside {OPK_REQ, OPK_FILL}};
      free_before_r <= ctab_free;
      opened_r <= open_valid ? CTAB_N'(1) << open_idx : '0;
      full_before_r <= ctab_full_open;
      full_opened_r <= open_valid && open.type_ == TX_FULL_INVAL;
      needs_r <= u_pipe.p2_valid_r && u_pipe.p2_r.op.kind inside {OPK_REQ, OPK_FILL};
      return_r <= rsp_return;
    end
    slotted_slot_r <= {slotted_slot_r[0], i_op.slot};
    by_way_in_r <= {by_way_in_r[0], i_op.by_way};
    line_in_r <= {line_in_r[0], i_op.req.line};
    holder_in_r <= {holder_in_r[0], i_op.holder};

    full_drop_r <= p2_clnup && u_pipe.u_decide.ctab_hit &&
        u_pipe.u_decide.ctab_type == TX_FULL_INVAL;
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
  logic [2:0] clnup_ends;
  logic [2:0] req_answers;
  logic       cmd_legal;
  logic       open_legal;
  logic       open_placed;
  logic       outcome_legal;

  assign clnup_ends = 3'(u_pipe.p3_r.ctab_dec_valid) + 3'(u_pipe.p3_r.proto_err) +
      3'(u_pipe.p3_r.parity_err) + 3'(u_pipe.p3_r.dir_we) + 3'(full_drop_r);
  // A request that leaves at P2 is answered in P3 by exactly one of a response command, a
  // transaction holding its response, or a miss that takes it as a target; a parked one by none.
  assign req_answers = 3'(u_pipe.p3_r.rsp_valid) +
      3'(u_pipe.p3_r.ctab_open_valid && u_pipe.p3_r.ctab_open.rsp.valid) +
      3'(u_pipe.p3_r.mshr_alloc_valid && u_pipe.p3_r.mshr_alloc.target_valid) +
      3'(u_pipe.p3_r.mshr_merge_valid);
  assign cmd_legal = !cmd_valid ||
      (cmd.op <= DRSP_ERROR && cmd.slot == i_rsp_alloc_slot && cmd.target_valid != '0 &&
       (cmd.op == DRSP_LINE || cmd.target_valid == MSHR_TARGETS'(1)) &&
       (!cmd.value_pending || cmd.op inside {DRSP_LL, DRSP_SC, DRSP_ATOMIC}));
  // The counts of opens come from the directory, whose contents are free here, so only the
  // FULL_INVAL's lack of a response is a property of the pipeline alone.
  assign open_legal = !open_valid || open.type_ != TX_FULL_INVAL || !open.rsp.valid;
  assign open_placed = !open_valid ||
      (ctab_free[open_idx] && !(open.type_ == TX_FULL_INVAL && ctab_full_open));

  // Ways of the set of the operation in P2 held for other waiters, or in hand-off
  way_mask_t held_at_p2;
  way_mask_t held_at_p2_r;

  always_comb begin
    held_at_p2 = '0;
    for (int unsigned k = 0; k < WAIT_N; k++) begin
      if (i_held[k].valid && i_held[k].set == line_set(line_in_r[1]) &&
          !(slotted_r[1] && slotted_slot_r[1] == wait_idx_t'(k))) begin
        held_at_p2[i_held[k].way] = 1'b1;
      end
    end
    if (i_handoff.valid && i_handoff.set == line_set(line_in_r[1])) begin
      held_at_p2[i_handoff.way] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    held_at_p2_r <= held_at_p2;
  end

  // A P2 outcome has a known class, reports unused only holds its operation entered P0 with, and
  // a set-and-way operation parks keyed to a line of its own set. A hold-class park is a request
  // or DMA write keyed by its own line, on a way held for another waiter or in hand-off.
  assign outcome_legal = !p2_valid ||
      (p2.wclass <= WAIT_HOLD && (p2.hold_unused & ~holder_in_r[1]) == '0 &&
       (!by_way_in_r[1] || line_set(
      p2.line
  ) == line_set(
      line_in_r[1]
  )) && (!(p2.park && p2.wclass == WAIT_HOLD) ||
         (u_pipe.p2_r.op.kind inside {OPK_REQ, OPK_DMA_WR} && p2.line == line_in_r[1] &&
          held_at_p2[p2.way])));

  // A write that opens its transaction on a hit does so in no way held for another waiter, or in
  // hand-off, at its P2
  logic write_tx_right;

  assign write_tx_right = !(open_valid && !u_pipe.p3_r.ctab_victim &&
                            open.type_ != TX_FULL_INVAL && held_at_p2_r[open.way]);

  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_pipe_clnup_carried : assert (p3_clnup == clnup_r[2]);
      a_pipe_clnup_one_end : assert (!p3_clnup || clnup_ends == 3'd1);
      a_pipe_p2_timed :
      assert (p2_valid == slotted_r[1] && (!p2_valid || p2.slot == slotted_slot_r[1]));
      a_pipe_credit_once :
      assert (32'(needs_r) == 32'(return_r) + 32'(u_pipe.p3_valid_r && u_pipe.p3_r.rsp_valid));
      a_pipe_cmd_legal : assert (cmd_legal);
      a_pipe_request_answered_once : assert (!req_left_r || req_answers == 3'd1);
      a_pipe_parked_unanswered : assert (!req_parked_r || req_answers == 3'd0);
      a_pipe_open_legal : assert (open_legal);
      a_pipe_open_placed : assert (open_placed);
      a_pipe_credit_carried : assert (credit_at_p2 == credit_in_r[1]);
      a_pipe_outcome_legal : assert (outcome_legal);
      a_pipe_write_tx_not_held : assert (write_tx_right);
    end
  end

  // ---------------------------------------------------------------------
  // Commands to the miss tracker and write-back buffer
  // ---------------------------------------------------------------------
  // The miss tracker proof takes these as its pipeline: a merge or an allocation in P3 follows
  // the tracker's P1 lookup of the operation's line, corrected for the commands of P3 in its P1
  // and P2, an allocation takes an entry from the free mask of its P2 less the one P3 allocates
  // then, a fill passes from P0 to P3 in three cycles, and P3 sends at most one such command.
  logic                   look_hit;
  mshr_idx_t              look_idx;
  logic                   look_mergeable;
  logic                   look2_hit_r;
  mshr_idx_t              look2_idx_r;
  logic                   look2_mergeable_r;
  logic                   look3_hit_r;
  mshr_idx_t              look3_idx_r;
  logic                   look3_mergeable_r;
  line_t                  line2_r;
  line_t                  line3_r;
  logic                   ahead_same;
  logic                   look2_hit;
  mshr_idx_t              look2_idx;
  logic                   look2_mergeable;
  logic      [MSHR_N-1:0] mshr_pick;
  logic      [MSHR_N-1:0] mshr_pick_r;
  logic      [  WB_N-1:0] lb_pick;
  logic      [  WB_N-1:0] lb_pick_r;
  logic      [ PWL_N-1:0] pwl_pick;
  logic      [ PWL_N-1:0] pwl_pick_r;
  logic      [       2:0] fill_r;
  mshr_idx_t [       2:0] fill_idx_r;
  logic                   mshr_cmd_right;
  logic                   wb_alloc_right;
  logic                   fill_done_right;
  logic                   alloc_takes_merge;
  logic                   look_carried;

  always_comb begin
    look_hit = i_mshr_lookup_hit;
    look_idx = i_mshr_lookup_idx;
    look_mergeable = i_mshr_lookup_mergeable;
    if (u_pipe.o_mshr_fill_done_valid && u_pipe.o_mshr_fill_done_idx == i_mshr_lookup_idx) begin
      look_hit = 1'b0;
    end
    if (u_pipe.o_mshr_merge_valid && u_pipe.o_mshr_merge_idx == i_mshr_lookup_idx) begin
      look_mergeable = 1'b0;
    end
    if (u_pipe.o_mshr_alloc_valid && u_pipe.o_mshr_alloc.line == u_pipe.o_mshr_lookup_line) begin
      look_hit = 1'b1;
      look_idx = u_pipe.o_mshr_alloc_idx;
      look_mergeable = alloc_takes_merge;
    end
  end

  assign ahead_same = line3_r == line2_r;

  // An allocation takes merges when it has a reader or DMA target and room for another, or an
  // install source and no target
  assign alloc_takes_merge = (u_pipe.o_mshr_alloc.target_valid ||
      u_pipe.o_mshr_alloc.dma_target.valid) ? MSHR_TARGETS > 1 : u_pipe.o_mshr_alloc.install.valid;

  always_comb begin
    look2_hit = look2_hit_r && !(ahead_same && u_pipe.o_mshr_fill_done_valid);
    look2_idx = look2_idx_r;
    look2_mergeable = look2_mergeable_r && !(ahead_same && u_pipe.o_mshr_merge_valid);
    if (ahead_same && u_pipe.o_mshr_alloc_valid) begin
      look2_hit = 1'b1;
      look2_idx = u_pipe.o_mshr_alloc_idx;
      look2_mergeable = alloc_takes_merge;
    end
    mshr_pick = i_mshr_free;
    lb_pick   = i_wb_free_lb;
    pwl_pick  = i_wb_free_pwl;
    if (u_pipe.o_mshr_alloc_valid) begin
      mshr_pick[u_pipe.o_mshr_alloc_idx] = 1'b0;
    end
    if (u_pipe.o_wb_alloc_valid) begin
      lb_pick[u_pipe.o_wb_alloc_lb]   = 1'b0;
      pwl_pick[u_pipe.o_wb_alloc_pwl] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else begin
      fill_r <= {fill_r[1:0], i_op_valid && i_op.kind == OPK_FILL};
    end
    fill_idx_r <= {fill_idx_r[1:0], i_op.fill.idx};
    look2_hit_r <= look_hit;
    look2_idx_r <= look_idx;
    look2_mergeable_r <= look_mergeable;
    look3_hit_r <= look2_hit;
    look3_idx_r <= look2_idx;
    look3_mergeable_r <= look2_mergeable;
    line2_r <= u_pipe.o_mshr_lookup_line;
    line3_r <= line2_r;
    mshr_pick_r <= mshr_pick;
    lb_pick_r <= lb_pick;
    pwl_pick_r <= pwl_pick;
  end

  assign mshr_cmd_right = 2'(u_pipe.o_mshr_alloc_valid) + 2'(u_pipe.o_mshr_merge_valid) +
      2'(u_pipe.o_mshr_fill_done_valid) <= 2'd1 && (!u_pipe.o_mshr_merge_valid ||
        (look3_hit_r && look3_mergeable_r && u_pipe.o_mshr_merge_idx == look3_idx_r)) &&
      (!u_pipe.o_mshr_alloc_valid || (!look3_hit_r && mshr_pick_r[u_pipe.o_mshr_alloc_idx] &&
                                      u_pipe.o_mshr_alloc.line == line3_r));
  assign wb_alloc_right = !u_pipe.o_wb_alloc_valid ||
      (lb_pick_r[u_pipe.o_wb_alloc_lb] && pwl_pick_r[u_pipe.o_wb_alloc_pwl]);
  assign fill_done_right = u_pipe.o_mshr_fill_done_valid == fill_r[2] &&
      (!fill_r[2] || u_pipe.o_mshr_fill_done_idx == fill_idx_r[2]);

  // P2 registers the same corrected lookup, and P2 and P3 hold the lines looked up
  assign look_carried = (!u_pipe.p2_valid_r ||
      (u_pipe.p2_r.mshr_hit == look2_hit_r && u_pipe.p2_r.mshr_idx == look2_idx_r &&
       u_pipe.p2_r.mshr_mergeable == look2_mergeable_r && u_pipe.p2_r.line == line2_r)) &&
      (!u_pipe.p3_valid_r || u_pipe.p3_r.line == line3_r);

  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_pipe_mshr_look_carried : assert (look_carried);
      a_pipe_mshr_cmd_looked : assert (mshr_cmd_right);
      a_pipe_wb_alloc_picked : assert (wb_alloc_right);
      a_pipe_fill_carried : assert (fill_done_right);
    end
  end

  // ---------------------------------------------------------------------
  // DMA operations
  // ---------------------------------------------------------------------
  // A DMA read that leaves at P2 is served in P3 by exactly one of a read of its line into its
  // read buffer row, a merge into a fetched line, or a miss that names it as a DMA target; a
  // parked one by none. A DMA write that leaves is performed in P3 or installs its line through a
  // miss; a parked one neither. A fill reports its install source as a performed write, and
  // carries the DMA rows and the install source to the data array.
  logic                        dma_rd_left_r;
  logic                        dma_rd_parked_r;
  logic                        dma_wr_left_r;
  logic                        dma_wr_parked_r;
  logic       [DMA_SLOT_W-1:0] dma_slot_r;
  rbuf_mask_t [           2:0] fill_rows_r;
  dma_wslot_t [           2:0] fill_install_r;
  logic       [           2:0] dma_rd_serves;
  logic       [           1:0] dma_wr_ends;
  logic                        dma_rd_p2;
  logic                        dma_wr_p2;
  logic                        fill_dma_right;

  assign dma_rd_p2 = u_pipe.p2_valid_r && u_pipe.p2_r.op.kind == OPK_DMA_RD;
  assign dma_wr_p2 = u_pipe.p2_valid_r && u_pipe.p2_r.op.kind == OPK_DMA_WR;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dma_rd_left_r   <= 1'b0;
      dma_rd_parked_r <= 1'b0;
      dma_wr_left_r   <= 1'b0;
      dma_wr_parked_r <= 1'b0;
    end else begin
      dma_rd_left_r   <= dma_rd_p2 && !(p2_valid && p2.park);
      dma_rd_parked_r <= dma_rd_p2 && p2_valid && p2.park;
      dma_wr_left_r   <= dma_wr_p2 && !(p2_valid && p2.park);
      dma_wr_parked_r <= dma_wr_p2 && p2_valid && p2.park;
    end
    dma_slot_r <= u_pipe.p2_r.op.req.dma.slot;
    fill_rows_r <= {fill_rows_r[1:0], i_op.fill.dma_rows};
    fill_install_r <= {fill_install_r[1:0], i_op.fill.install};
  end

  assign dma_rd_serves = 3'(u_pipe.o_data_cmd_valid && u_pipe.o_data_cmd.op == DOP_READ &&
      u_pipe.o_data_cmd.to_rbuf == rbuf_mask_t'(1) << rbuf_idx_t'(dma_slot_r)) +
      3'(u_pipe.o_mshr_merge_valid && u_pipe.o_mshr_merge_dma.valid &&
         u_pipe.o_mshr_merge_dma.slot == rbuf_idx_t'(dma_slot_r)) +
      3'(u_pipe.o_mshr_alloc_valid && u_pipe.o_mshr_alloc.dma_target.valid &&
         u_pipe.o_mshr_alloc.dma_target.slot == rbuf_idx_t'(dma_slot_r));
  assign dma_wr_ends = 2'(u_pipe.o_dma_wr_done.valid &&
      u_pipe.o_dma_wr_done.slot == wbuf_idx_t'(dma_slot_r)) +
      2'(u_pipe.o_mshr_alloc_valid && u_pipe.o_mshr_alloc.install.valid &&
         u_pipe.o_mshr_alloc.install.slot == wbuf_idx_t'(dma_slot_r));
  assign fill_dma_right = !fill_r[2] ||
      (u_pipe.o_data_cmd.to_rbuf == fill_rows_r[2] &&
       u_pipe.o_data_cmd.from_wbuf == fill_install_r[2] &&
       u_pipe.o_dma_wr_done.valid == fill_install_r[2].valid &&
       (!fill_install_r[2].valid || (u_pipe.o_dma_wr_done.slot == fill_install_r[2].slot &&
                                     u_pipe.o_dma_wr_done.b_now)));

  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_pipe_dma_rd_served_once : assert (!dma_rd_left_r || dma_rd_serves == 3'd1);
      a_pipe_dma_rd_parked_unserved : assert (!dma_rd_parked_r || dma_rd_serves == 3'd0);
      a_pipe_dma_wr_ended_once : assert (!dma_wr_left_r || dma_wr_ends == 2'd1);
      a_pipe_dma_wr_parked_unended : assert (!dma_wr_parked_r || dma_wr_ends == 2'd0);
      a_pipe_fill_dma_carried : assert (fill_dma_right);
    end
  end

  // ---------------------------------------------------------------------
  // Victim ways
  // ---------------------------------------------------------------------
  // A miss or install takes its way inside the mask its class had in P0, and never a way that
  // was locked in its P1 by the tables, a write pass, a flush keep or a hold for another waiter,
  // or by a command of P3 in its P1 or P2. A P3 command locks its way when it allocates a miss, opens a transaction or
  // rewrites a present line in place. Every allocation is counted with its class.
  way_mask_t  mask_p1_r;
  way_mask_t  mask_p2_r;
  way_mask_t  mask_p3_r;
  req_class_t class_p1_r;
  req_class_t class_p2_r;
  req_class_t class_p3_r;
  way_mask_t  locked_p2_r;
  way_mask_t  locked_p3_r;
  way_mask_t  locked_p1;
  way_mask_t  locked_p2;
  logic       victim_right;

  function automatic way_mask_t p3_locks(set_t set);
    way_mask_t locks;
    locks = '0;
    if (u_pipe.o_mshr_alloc_valid && line_set(u_pipe.o_mshr_alloc.line) == set) begin
      locks[u_pipe.o_mshr_alloc.way] = 1'b1;
    end
    if (open_valid && line_set(open.line) == set) begin
      locks[open.way] = 1'b1;
    end
    if (u_pipe.o_data_cmd_valid && u_pipe.o_data_cmd.op inside {DOP_RMW, DOP_SCRUB} &&
        u_pipe.o_data_cmd.set == set) begin
      locks[u_pipe.o_data_cmd.way] = 1'b1;
    end
    return locks;
  endfunction

  always_comb begin
    locked_p1 = i_ctab_way_lock | i_mshr_way_lock | p3_locks(line_set(line_in_r[0]));
    for (int unsigned k = 0; k < WPASS_N; k++) begin
      if (i_wpass_valid[k] && i_wpass_set[k] == line_set(line_in_r[0])) begin
        locked_p1[i_wpass_way[k]] = 1'b1;
      end
    end
    for (int unsigned k = 0; k < WAIT_N; k++) begin
      if (i_kept[k].valid && i_kept[k].set == line_set(line_in_r[0])) begin
        locked_p1[i_kept[k].way] = 1'b1;
      end
      if (i_held[k].valid && i_held[k].set == line_set(line_in_r[0]) &&
          !(slotted_r[0] && slotted_slot_r[0] == wait_idx_t'(k))) begin
        locked_p1[i_held[k].way] = 1'b1;
      end
    end
    locked_p2 = locked_p2_r | p3_locks(line_set(line_in_r[1]));
  end

  always_ff @(posedge i_clk) begin
    mask_p1_r   <= i_way_mask[op_in.req.req_class];
    mask_p2_r   <= mask_p1_r;
    mask_p3_r   <= mask_p2_r;
    class_p1_r  <= op_in.req.req_class;
    class_p2_r  <= class_p1_r;
    class_p3_r  <= class_p2_r;
    locked_p2_r <= locked_p1;
    locked_p3_r <= locked_p2;
  end

  assign victim_right = !u_pipe.o_mshr_alloc_valid ||
      (mask_p3_r[u_pipe.o_mshr_alloc.way] && !locked_p3_r[u_pipe.o_mshr_alloc.way]);

  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_pipe_victim_in_mask : assert (victim_right);
      a_pipe_class_miss_counted :
      assert (class_miss_valid == u_pipe.o_mshr_alloc_valid &&
              (!class_miss_valid || class_miss_class == class_p3_r));
    end
  end

endmodule
