// Lookup and decision pipeline P0 to P3 with the tag and directory arrays.
// P0 reads the tag, directory and PLRU rows of the set, P1 compares and looks the
// line up in the tables, P2 decides and P3 writes the arrays and sends every command.
// One operation enters each cycle and the pipeline never stalls: whatever cannot be
// done parks in the ingress wait buffer and is replayed later.
module fel_pipe
  import fel_pkg::*;
  import fel_pipe_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    output logic       o_ready,
    input  threshold_t i_threshold,
    input  epoch_t     i_epoch,

    // Ways each requester class may fill, and one count per miss or install that took a way
    input  class_masks_t i_way_mask,
    output logic         o_class_miss_valid,
    output req_class_t   o_class_miss_class,

    // Flush range, stable while a flush runs
    input logic  i_flush_range,
    input line_t i_flush_base,
    input line_t i_flush_limit,

    // From the ingress
    input logic                  i_op_valid,
    input pipe_op_t              i_op,
    input hold_t                 i_hold,
    input set_way_t [WAIT_N-1:0] i_kept,

    // Ways held for woken waiters, by wait slot, and the way being handed on
    input set_way_t [WAIT_N-1:0] i_held,
    input set_way_t              i_handoff,

    // To the ingress
    output logic        o_p2_valid,
    output p2_outcome_t o_p2,
    output logic        o_rsp_return,
    output logic        o_flush_leave,
    output set_way_t    o_filled,

    // Coherence table lookup, P1
    output line_t                  o_ctab_lookup_line,
    output set_t                   o_ctab_lookup_set,
    input  logic                   i_ctab_lookup_hit,
    input  ctab_idx_t              i_ctab_lookup_idx,
    input  tx_type_e               i_ctab_lookup_type,
    input  way_mask_t              i_ctab_way_lock,
    input  logic      [CTAB_N-1:0] i_ctab_free,
    input  logic                   i_ctab_full_open,

    // Coherence table commands, P3
    output logic       o_ctab_open_valid,
    output ctab_idx_t  o_ctab_open_idx,
    output ctab_open_t o_ctab_open,
    output logic       o_ctab_dec_valid,
    output ctab_idx_t  o_ctab_dec_idx,

    // Reservation table lookup, P1, and updates, P3
    output l1_id_t o_rsv_lookup_src,
    output line_t  o_rsv_lookup_line,
    input  logic   i_rsv_lookup_live,
    output logic   o_rsv_set_valid,
    output l1_id_t o_rsv_set_src,
    output line_t  o_rsv_set_line,
    input  logic   i_rsv_set_granted,
    output logic   o_rsv_clear_own_valid,
    output l1_id_t o_rsv_clear_own_src,
    output logic   o_rsv_clear_line_valid,
    output line_t  o_rsv_clear_line,

    // Miss tracker lookup, P1
    output line_t                  o_mshr_lookup_line,
    output set_t                   o_mshr_lookup_set,
    input  logic                   i_mshr_lookup_hit,
    input  mshr_idx_t              i_mshr_lookup_idx,
    input  logic                   i_mshr_lookup_mergeable,
    input  way_mask_t              i_mshr_way_lock,
    input  logic      [MSHR_N-1:0] i_mshr_free,

    // Miss tracker commands, P3
    output logic        o_mshr_alloc_valid,
    output mshr_idx_t   o_mshr_alloc_idx,
    output mshr_alloc_t o_mshr_alloc,
    output logic        o_mshr_merge_valid,
    output mshr_idx_t   o_mshr_merge_idx,
    output rsp_target_t o_mshr_merge_target,
    output dma_target_t o_mshr_merge_dma,
    output logic        o_mshr_fill_done_valid,
    output mshr_idx_t   o_mshr_fill_done_idx,

    // Write-back buffer
    input  logic     [ WB_N-1:0] i_wb_free_lb,
    input  logic     [PWL_N-1:0] i_wb_free_pwl,
    output logic                 o_wb_alloc_valid,
    output wb_idx_t              o_wb_alloc_lb,
    output pwl_idx_t             o_wb_alloc_pwl,
    output line_t                o_wb_alloc_line,

    // Data array
    output logic                     o_data_cmd_valid,
    output data_cmd_t                o_data_cmd,
    output logic                     o_data_fill_next_valid,
    output mshr_idx_t                o_data_fill_next_mshr,
    output dma_wslot_t               o_data_wbuf_p1,
    output dma_wslot_t               o_data_wbuf_p2,
    input  logic       [WPASS_N-1:0] i_wpass_valid,
    input  set_t       [WPASS_N-1:0] i_wpass_set,
    input  way_t       [WPASS_N-1:0] i_wpass_way,

    // Response formatter
    output logic     o_rsp_cmd_valid,
    output rsp_cmd_t o_rsp_cmd,
    input  rsp_idx_t i_rsp_alloc_slot,

    // DMA writes performed in P3
    output dma_wr_done_t o_dma_wr_done,

    // Events
    output logic  o_proto_err,
    output logic  o_dir_parity_err,
    output line_t o_dir_parity_line
);


  logic       p1_valid_r;
  pipe_op_t   p1_op_r;
  line_t      p1_line_r;
  way_mask_t  p1_mask_r;
  set_t       p1_set;
  line_t      p0_line;

  // The stage registers hold whole command types. A fill's reader count uses the low bits of the
  // directory count, and the response slot and the atomic value and poison of the response and
  // UPDATE commands are filled in after P3, so those bits stay zero here.
  logic       p2_valid_r;
  p2_state_t  p2_r;
  p2_state_t  p2_op;
  p2_state_t  p2_nxt;

  logic       p3_valid_r;
  p3_state_t  p3_r;
  p3_state_t  p3_ahead;
  p3_state_t  p3_nxt;
  set_t       p3_set;

  logic       tagdir_hit;
  way_view_t  tagdir_hit_view;
  way_view_t  tagdir_first;
  way_view_t  tagdir_second;
  plru_row_t  tagdir_plru;
  plru_row_t  touch_row;
  way_t       touch_way;
  plru_row_t  touched_row;

  way_mask_t  way_lock;
  way_mask_t  kept;
  way_mask_t  victim_block;
  logic       lookup_mshr_hit;
  mshr_idx_t  lookup_mshr_idx;
  logic       lookup_mshr_mergeable;
  logic       lookup_ctab_hit;
  ctab_idx_t  lookup_ctab_idx;
  tx_type_e   lookup_ctab_type;
  logic       full_busy;
  dir_entry_t fill_dir;
  logic       fill_any;
  logic       lookup_rsv_live;
  logic       want_park;

  logic       maint_select;
  line_t      maint_line;
  logic       maint_in_range;
  logic       maint_open_tx;
  logic       same_kind_of_key;

  // P0
  assign p0_line = (i_op.kind == OPK_FILL) ? i_op.fill.line : i_op.req.line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= i_op_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      p1_op_r   <= i_op;
      p1_line_r <= p0_line;
      p1_mask_r <= i_way_mask[i_op.req.req_class];
    end
  end

  // P1 lookups
  assign p1_set             = line_set(p1_line_r);
  assign o_ctab_lookup_line = p1_line_r;
  assign o_ctab_lookup_set  = p1_set;
  assign o_mshr_lookup_line = p1_line_r;
  assign o_mshr_lookup_set  = p1_set;

  // The tables take the P3 commands of this cycle only at its end, so we add them here
  always_comb begin
    lookup_mshr_hit       = i_mshr_lookup_hit;
    lookup_mshr_idx       = i_mshr_lookup_idx;
    lookup_mshr_mergeable = i_mshr_lookup_mergeable;
    if (p3_valid_r && p3_r.fill_done_valid && p3_r.mshr_idx == i_mshr_lookup_idx) begin
      lookup_mshr_hit = 1'b0;
    end
    if (p3_valid_r && p3_r.mshr_merge_valid && p3_r.mshr_idx == i_mshr_lookup_idx) begin
      lookup_mshr_mergeable = 1'b0;
    end
    if (p3_valid_r && p3_r.mshr_alloc_valid && p3_r.mshr_alloc.line == p1_line_r) begin
      lookup_mshr_hit       = 1'b1;
      lookup_mshr_idx       = p3_r.mshr_idx;
      lookup_mshr_mergeable = alloc_mergeable(p3_r.mshr_alloc);
    end
  end

  always_comb begin
    lookup_ctab_hit  = i_ctab_lookup_hit;
    lookup_ctab_idx  = i_ctab_lookup_idx;
    lookup_ctab_type = i_ctab_lookup_type;
    if (p3_valid_r && p3_r.ctab_open_valid && p3_r.ctab_open.line == p1_line_r) begin
      lookup_ctab_hit  = 1'b1;
      lookup_ctab_idx  = p3_r.ctab_idx;
      lookup_ctab_type = p3_r.ctab_open.type_;
    end
  end

  // A FULL_INVAL open in the table or being opened in P3
  assign full_busy = i_ctab_full_open ||
      (p3_valid_r && p3_r.ctab_open_valid && p3_r.ctab_open.type_ == TX_FULL_INVAL);
  // A set by the operation in P3 lands after the clears of the same cycle
  assign o_rsv_lookup_src = p1_op_r.req.src;
  assign o_rsv_lookup_line = p1_line_r;

  always_comb begin
    lookup_rsv_live = i_rsv_lookup_live;
    if (p3_valid_r && p3_r.rsv_clear_line_valid && p3_r.rsv_clear_line == p1_line_r) begin
      lookup_rsv_live = 1'b0;
    end
    if (p3_valid_r && p3_r.rsv_clear_own_valid && p3_r.rsv_src == p1_op_r.req.src) begin
      lookup_rsv_live = 1'b0;
    end
    if (p3_valid_r && p3_r.rsv_set_valid && p3_r.rsv_src == p1_op_r.req.src) begin
      lookup_rsv_live = i_rsv_set_granted && p3_r.line == p1_line_r;
    end
  end

  // Locked ways of the set
  always_comb begin
    way_lock = i_ctab_way_lock | i_mshr_way_lock;
    for (int unsigned k = 0; k < WPASS_N; k++) begin
      if (i_wpass_valid[k] && i_wpass_set[k] == p1_set) begin
        way_lock[i_wpass_way[k]] = 1'b1;
      end
    end
    if (p3_valid_r && p3_r.lock && p3_set == p1_set) begin
      way_lock[p3_r.way] = 1'b1;
    end
  end

  // Ways of the set kept for flush operations, which victim choice passes over like locked ways
  always_comb begin
    kept = '0;
    for (int unsigned k = 0; k < WAIT_N; k++) begin
      if (i_kept[k].valid && i_kept[k].set == p1_set) begin
        kept[i_kept[k].way] = 1'b1;
      end
    end
  end

  // Ways held for woken waiters other than this operation
  way_mask_t held_other;

  always_comb begin
    held_other = '0;
    for (int unsigned k = 0; k < WAIT_N; k++) begin
      if (i_held[k].valid && i_held[k].set == p1_set &&
          !(p1_op_r.has_slot && p1_op_r.slot == wait_idx_t'(k))) begin
        held_other[i_held[k].way] = 1'b1;
      end
    end
  end

  // Ways held for other waiters as P2 sees them, which covers a hold raised after P1 looked. The
  // way in hand-off counts too, since no slot holds it in that cycle (P1 sees it as kept).
  way_mask_t held_p2;

  always_comb begin
    held_p2 = '0;
    for (int unsigned k = 0; k < WAIT_N; k++) begin
      if (i_held[k].valid && i_held[k].set == line_set(
              p2_r.line
          ) && !(p2_r.op.has_slot && p2_r.op.slot == wait_idx_t'(k))) begin
        held_p2[i_held[k].way] = 1'b1;
      end
    end
    if (i_handoff.valid && i_handoff.set == line_set(p2_r.line)) begin
      held_p2[i_handoff.way] = 1'b1;
    end
  end

  // Ways outside the class mask are no candidates, so the mask adds one gate to the victim path
  assign victim_block = way_lock | kept | held_other | ~p1_mask_r;

  // Directory of a fill with every reader registered
  always_comb begin
    int unsigned readers;
    fill_dir = '0;
    readers  = 0;
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      if (p1_op_r.fill.target_valid[t]) begin
        for (int unsigned j = 0; j < PTR_N; j++) begin
          if (readers == j) begin
            fill_dir.ptr[j] = p1_op_r.fill.target[t].dst;
          end
        end
        readers = readers + 1;
      end
    end
    fill_dir.count = count_t'(readers);
    if (readers > 32'(i_threshold)) begin
      fill_dir.mode = 1'b1;
      fill_dir.ptr  = '0;
    end
    fill_dir.parity = dir_parity(fill_dir);
    fill_any = |p1_op_r.fill.target_valid;
  end

  // A flush names a way, not a line, so its line comes from the tag it finds there
  assign maint_select = p1_op_r.kind == OPK_FLUSH;
  assign maint_line = make_line(tagdir_hit_view.tag.tag, p1_set, line_slice(p1_line_r));
  assign maint_in_range = !i_flush_range ||
      (maint_line >= i_flush_base && maint_line <= i_flush_limit);

  // A flush line never matches the line of a request
  assign same_kind_of_key = p2_r.op.by_way == p1_op_r.by_way;

  // The line in the selected way has an open transaction
  assign maint_open_tx = i_ctab_way_lock[p1_op_r.maint_way] ||
      (p3_valid_r && p3_r.ctab_open_valid && !p3_r.ctab_victim && p3_set == p1_set &&
       p3_r.way == p1_op_r.maint_way);

  fel_tagdir u_tagdir (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_ready     (o_ready),
      .i_rd_valid  (i_op_valid),
      .i_rd_set    (line_set(p0_line)),
      .i_tag       (line_tag(p1_line_r)),
      .i_select    (maint_select),
      .i_select_way(p1_op_r.maint_way),
      .i_lock      (victim_block),
      .o_hit       (tagdir_hit),
      .o_hit_view  (tagdir_hit_view),
      .o_first     (tagdir_first),
      .o_second    (tagdir_second),
      .o_plru      (tagdir_plru),
      .i_wr_set    (p3_set),
      .i_next_set  (line_set(p2_r.line)),
      .i_tag_we    (p3_valid_r && p3_r.tag_we),
      .i_dir_we    (p3_valid_r && p3_r.dir_we),
      .i_wr_way    (p3_r.way),
      .i_wr_tag    (p3_r.tag),
      .i_wr_dir    (p3_r.dir),
      .i_plru_we   (p3_valid_r && p3_r.plru_we),
      .i_plru_row  (p3_r.plru),
      .i_touch_row (touch_row),
      .i_touch_way (touch_way),
      .o_touch_row (touched_row)
  );

  always_comb begin
    p2_nxt                = '0;
    p2_nxt.valid          = p1_valid_r;
    p2_nxt.op             = p1_op_r;
    p2_nxt.line           = p1_line_r;
    p2_nxt.same_set       = p2_valid_r && line_set(p2_r.line) == p1_set;
    p2_nxt.same_line      = p2_valid_r && p2_r.line == p1_line_r && same_kind_of_key;
    p2_nxt.hit            = tagdir_hit;
    p2_nxt.hit_view       = tagdir_hit_view;
    p2_nxt.first          = tagdir_first;
    p2_nxt.second         = tagdir_second;
    p2_nxt.plru           = tagdir_plru;
    p2_nxt.ctab_hit       = lookup_ctab_hit;
    p2_nxt.ctab_idx       = lookup_ctab_idx;
    p2_nxt.ctab_type      = lookup_ctab_type;
    p2_nxt.mshr_hit       = lookup_mshr_hit;
    p2_nxt.mshr_idx       = lookup_mshr_idx;
    p2_nxt.mshr_mergeable = lookup_mshr_mergeable;
    p2_nxt.fill_dir       = fill_dir;
    p2_nxt.fill_any       = fill_any;
    p2_nxt.maint_locked   = way_lock[p1_op_r.maint_way];
    p2_nxt.maint_open_tx  = maint_open_tx;
    p2_nxt.maint_in_range = maint_in_range;
    p2_nxt.full_busy      = full_busy;
    p2_nxt.rsv_live       = lookup_rsv_live;
    p2_nxt.class_mask     = p1_mask_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      p2_r <= p2_nxt;
    end
  end

  // P2
  always_comb begin
    p2_op          = p2_r;
    p2_op.valid    = p2_valid_r;
    p3_ahead       = p3_r;
    p3_ahead.valid = p3_valid_r;
  end

  fel_pipe_decide u_decide (
      .i_op             (p2_op),
      .i_ahead          (p3_ahead),
      .i_threshold      (i_threshold),
      .i_epoch          (i_epoch),
      .i_rsv_set_granted(i_rsv_set_granted),
      .i_ctab_free      (i_ctab_free),
      .i_mshr_free      (i_mshr_free),
      .i_wb_free_lb     (i_wb_free_lb),
      .i_wb_free_pwl    (i_wb_free_pwl),
      .i_hold           (i_hold),
      .i_held_ways      (held_p2),
      .o_touch_row      (touch_row),
      .o_touch_way      (touch_way),
      .i_touched_row    (touched_row),
      .o_p3             (p3_nxt),
      .o_p2_valid       (o_p2_valid),
      .o_p2             (o_p2),
      .o_rsp_return     (o_rsp_return),
      .o_want_park      (want_park)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r <= 1'b0;
    end else begin
      p3_valid_r <= p2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_valid_r) begin
      p3_r <= p3_nxt;
    end
  end

  assign o_flush_leave          = p2_valid_r && p2_r.op.kind == OPK_FLUSH && !want_park;

  // Fill passes wake the flush operations waiting for their way
  assign o_filled.valid         = p3_valid_r && p3_r.fill_done_valid;
  assign o_filled.set           = p3_set;
  assign o_filled.way           = p3_r.way;

  // P3 commands
  assign p3_set                 = line_set(p3_r.line);

  assign o_class_miss_valid     = p3_valid_r && p3_r.mshr_alloc_valid;
  assign o_class_miss_class     = p3_r.req_class;

  assign o_ctab_open_valid      = p3_valid_r && p3_r.ctab_open_valid;
  assign o_ctab_open_idx        = p3_r.ctab_idx;
  assign o_ctab_open            = p3_r.ctab_open;
  assign o_ctab_dec_valid       = p3_valid_r && p3_r.ctab_dec_valid;
  assign o_ctab_dec_idx         = p3_r.ctab_idx;

  assign o_mshr_alloc_valid     = p3_valid_r && p3_r.mshr_alloc_valid;
  assign o_mshr_alloc_idx       = p3_r.mshr_idx;
  assign o_mshr_alloc           = p3_r.mshr_alloc;
  assign o_mshr_merge_valid     = p3_valid_r && p3_r.mshr_merge_valid;
  assign o_mshr_merge_idx       = p3_r.mshr_idx;
  assign o_mshr_merge_target    = p3_r.mshr_merge_target;
  assign o_mshr_merge_dma       = p3_r.mshr_merge_dma;
  assign o_mshr_fill_done_valid = p3_valid_r && p3_r.fill_done_valid;
  assign o_mshr_fill_done_idx   = p3_r.mshr_idx;

  assign o_rsv_set_valid        = p3_valid_r && p3_r.rsv_set_valid;
  assign o_rsv_set_src          = p3_r.rsv_src;
  assign o_rsv_set_line         = p3_r.line;
  assign o_rsv_clear_own_valid  = p3_valid_r && p3_r.rsv_clear_own_valid;
  assign o_rsv_clear_own_src    = p3_r.rsv_src;
  assign o_rsv_clear_line_valid = p3_valid_r && p3_r.rsv_clear_line_valid;
  assign o_rsv_clear_line       = p3_r.rsv_clear_line;

  assign o_wb_alloc_valid       = p3_valid_r && p3_r.wb_alloc_valid;
  assign o_wb_alloc_lb          = p3_r.wb_lb;
  assign o_wb_alloc_pwl         = p3_r.wb_pwl;
  assign o_wb_alloc_line        = p3_r.wb_line;

  always_comb begin
    o_data_cmd_valid    = p3_valid_r && p3_r.data_valid;
    o_data_cmd          = p3_r.data_cmd;
    o_data_cmd.rsp_slot = i_rsp_alloc_slot;
    o_rsp_cmd_valid     = p3_valid_r && p3_r.rsp_valid;
    o_rsp_cmd           = p3_r.rsp_cmd;
    o_rsp_cmd.slot      = i_rsp_alloc_slot;
  end

  // A fill in P2 always sends its data command from P3 in the next cycle. The data array reads
  // the fill's first beat from the miss tracker one cycle ahead of its bank write, unless the
  // line comes from the write buffer.
  assign o_data_fill_next_valid = p2_valid_r && p2_r.op.kind == OPK_FILL &&
      !p2_r.op.fill.install.valid;
  assign o_data_fill_next_mshr = p2_r.op.fill.idx;

  // Banks 0 and 1 of a whole-line write from the write buffer are read while it is in P1 and P2.
  // A full DMA_WR is announced before P2 has decided, and a miss or a park leaves the reads unused.
  always_comb begin
    o_data_wbuf_p1       = wbuf_line_read(p1_op_r);
    o_data_wbuf_p1.valid = p1_valid_r && o_data_wbuf_p1.valid;
    o_data_wbuf_p2       = wbuf_line_read(p2_r.op);
    o_data_wbuf_p2.valid = p2_valid_r && o_data_wbuf_p2.valid;
  end

  always_comb begin
    o_dma_wr_done       = p3_r.dma_wr_done;
    o_dma_wr_done.valid = p3_valid_r && p3_r.dma_wr_done.valid;
  end

  assign o_proto_err       = p3_valid_r && p3_r.proto_err;
  assign o_dir_parity_err  = p3_valid_r && p3_r.parity_err;
  assign o_dir_parity_line = p3_r.parity_line;

`ifndef SYNTHESIS
  // Operations only after the array clear
  a_op_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> o_ready);

  // A park only for an operation that owns a slot; cleanups and fills never park
  a_park_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p2_valid_r && want_park) |-> p2_r.op.has_slot);
  a_no_park_clnup_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p2_valid_r && (p2_r.op.kind == OPK_CLNUP || p2_r.op.kind == OPK_FILL)) |-> !want_park);

  // At most one command per table per cycle
  a_mshr_one_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_mshr_alloc_valid, o_mshr_merge_valid, o_mshr_fill_done_valid}
  ));
  a_ctab_one_cmd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_ctab_open_valid, o_ctab_dec_valid}
  ));

  // Allocations only of free entries
  a_ctab_open_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ctab_open_valid |-> i_ctab_free[o_ctab_open_idx]);
  a_mshr_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_alloc_valid |-> i_mshr_free[o_mshr_alloc_idx]);
  a_wb_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_alloc_valid |-> (i_wb_free_lb[o_wb_alloc_lb] && i_wb_free_pwl[o_wb_alloc_pwl]));

  // A response credit is either used in P3 or returned in P2
  a_rsp_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p2_valid_r && (p2_r.op.kind == OPK_REQ || p2_r.op.kind == OPK_FILL)) |=>
      (o_rsp_cmd_valid != $past(
      o_rsp_return
  )));

  // DMA operations take no response credit, and a DMA read registers no sharer
  a_dma_no_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p3_valid_r && p3_r.kind inside {OPK_DMA_RD, OPK_DMA_WR}) |-> !p3_r.rsp_valid &&
      !(p3_r.ctab_open_valid && p3_r.ctab_open.rsp.valid));
  a_dma_rd_no_sharer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p3_valid_r && p3_r.kind == OPK_DMA_RD && p3_r.dir_we) |-> p3_r.dir.count == '0);

  // A DMA write's own transaction is an invalidation that holds its B, and the write is reported
  // as performed with the B waiting
  a_dma_wr_inval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctab_open_valid && p3_r.kind == OPK_DMA_WR && !p3_r.ctab_victim &&
      p3_r.ctab_open.type_ != TX_FULL_INVAL) |->
      (p3_r.ctab_open.type_ inside {TX_INVAL, TX_BCAST_INVAL} && p3_r.ctab_open.dma_b.valid &&
       p3_r.dir_we && p3_r.dir == '0 && o_dma_wr_done.valid && !o_dma_wr_done.b_now &&
       o_dma_wr_done.slot == p3_r.ctab_open.dma_b.slot));

  // Only a DMA write or a fill from the write buffer reports a performed DMA write
  a_dma_done_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dma_wr_done.valid |-> (p3_r.kind == OPK_DMA_WR && p3_r.data_valid &&
      p3_r.data_cmd.from_wbuf.valid) || (p3_r.kind == OPK_FILL && p3_r.data_cmd.from_wbuf.valid &&
      o_dma_wr_done.b_now && p3_r.tag.dirty));

  // Every whole-line write from the write buffer in P3 was announced from P1 and P2
  dma_wslot_t sva_wbuf_seen;
  dma_wslot_t sva_wbuf_p2_r;
  dma_wslot_t sva_wbuf_p3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_wbuf_p2_r <= '0;
      sva_wbuf_p3_r <= '0;
    end else begin
      sva_wbuf_p2_r <= o_data_wbuf_p1;
      sva_wbuf_p3_r <= sva_wbuf_seen;
    end
  end

  assign sva_wbuf_seen = sva_wbuf_p2_r.valid && o_data_wbuf_p2.valid &&
      sva_wbuf_p2_r.slot == o_data_wbuf_p2.slot ? sva_wbuf_p2_r : '0;

  a_wbuf_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_data_cmd_valid && o_data_cmd.op == DOP_FILL && o_data_cmd.from_wbuf.valid) |->
      (sva_wbuf_p3_r == o_data_cmd.from_wbuf));

  // Mode 0 keeps at most PTR_N pointers
  a_ptr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p3_valid_r && p3_r.dir_we && !p3_r.dir.mode) |-> p3_r.dir.count <= count_t'(PTR_N));
  a_dir_parity_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p3_valid_r && p3_r.dir_we) |-> p3_r.dir.parity == dir_parity(
      p3_r.dir
  ));

  // One FULL_INVAL at a time, and the pass that opens it writes the entry empty
  logic full_opening;

  assign full_opening = p3_valid_r && p3_r.ctab_open_valid && p3_r.ctab_open.type_ == TX_FULL_INVAL;

  a_full_inval_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_opening |-> !i_ctab_full_open);
  a_full_inval_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    full_opening |-> p3_r.dir_we && p3_r.dir == '0 && p3_r.parity_err &&
      p3_r.parity_line == p3_r.ctab_open.line);

  // A merge never targets an entry whose fill is already in the pipeline
  a_merge_before_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_merge_valid |-> !((p2_valid_r && p2_r.op.kind == OPK_FILL && p2_r.op.fill.idx ==
      o_mshr_merge_idx) || (p1_valid_r && p1_op_r.kind == OPK_FILL && p1_op_r.fill.idx ==
      o_mshr_merge_idx) || (i_op_valid && i_op.kind == OPK_FILL && i_op.fill.idx ==
      o_mshr_merge_idx)));

  // No two miss entries for one line: shadow of the lines we allocated
  logic  [MSHR_N-1:0] shadow_valid_r;
  line_t [MSHR_N-1:0] shadow_line_r;
  logic               shadow_dup;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= '0;
    end else begin
      if (o_mshr_fill_done_valid) begin
        shadow_valid_r[o_mshr_fill_done_idx] <= 1'b0;
      end
      if (o_mshr_alloc_valid) begin
        shadow_valid_r[o_mshr_alloc_idx] <= 1'b1;
        shadow_line_r[o_mshr_alloc_idx]  <= o_mshr_alloc.line;
      end
    end
  end

  always_comb begin
    shadow_dup = 1'b0;
    for (int unsigned k = 0; k < MSHR_N; k++) begin
      shadow_dup = shadow_dup || (shadow_valid_r[k] && shadow_line_r[k] == o_mshr_alloc.line);
    end
  end

  a_mshr_line_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mshr_alloc_valid |-> !shadow_dup);

  // A flush that leaves has evicted every valid line in range it found unlocked
  logic flush_p2;
  logic flush_ahead_way;

  assign flush_p2 = p2_valid_r && p2_r.op.kind == OPK_FLUSH;
  assign flush_ahead_way = p3_valid_r && p3_r.tag_we && p2_r.same_set &&
      p3_r.way == p2_r.op.maint_way;

  a_flush_no_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (flush_p2 && !want_park && p2_r.hit && p2_r.maint_in_range && !p2_r.maint_locked &&
      !flush_ahead_way) |-> (p3_nxt.tag_we && !p3_nxt.tag.valid));

  // The range was judged in P1, so the operation ahead must not have put another line there
  a_flush_range_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (flush_p2 && !want_park && flush_ahead_way && p3_r.tag.valid) |->
      (p2_r.hit && p3_r.tag.tag == p2_r.hit_view.tag.tag));

  // A parked operation touches no reservation, except a miss that parks and evicts its victim
  a_rsv_no_park :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p2_valid_r && want_park) |-> !(p3_nxt.rsv_set_valid || p3_nxt.rsv_clear_own_valid) &&
      (!p3_nxt.rsv_clear_line_valid || p3_nxt.mshr_alloc_valid));

  // An LL sets, an SC clears its own entry, and nothing does both
  a_rsv_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p3_valid_r && p3_r.rsv_set_valid) |-> !p3_r.rsv_clear_own_valid && !p3_r.rsv_clear_line_valid);

  // A flush never answers, allocates a miss or touches the pseudo-LRU
  a_flush_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_p2 |-> !p3_nxt.rsp_valid && !p3_nxt.mshr_alloc_valid && !p3_nxt.plru_we);

  // Flush wait bound. We follow every flush operation from its first P0 to the pass that ends it,
  // apart from the kept ways the wait buffer reports. No miss that entered P0 after it reserves its
  // way, and at most one fill is written into its way meanwhile.
  logic     [WAIT_N-1:0] sva_flush_live_r;
  set_way_t [WAIT_N-1:0] sva_flush_way_r;
  logic     [WAIT_N-1:0] sva_flush_filled_r;
  logic     [WAIT_N-1:0] sva_ahead_p1_r;
  logic     [WAIT_N-1:0] sva_ahead_p2_r;
  logic     [WAIT_N-1:0] sva_ahead_p3_r;
  logic     [WAIT_N-1:0] sva_way_taken;
  logic     [WAIT_N-1:0] sva_second_fill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_flush_live_r   <= '0;
      sva_flush_filled_r <= '0;
      sva_ahead_p1_r     <= '0;
      sva_ahead_p2_r     <= '0;
      sva_ahead_p3_r     <= '0;
    end else begin
      sva_ahead_p1_r <= sva_flush_live_r;
      sva_ahead_p2_r <= sva_ahead_p1_r & sva_flush_live_r;
      sva_ahead_p3_r <= sva_ahead_p2_r & sva_flush_live_r;
      for (int unsigned k = 0; k < WAIT_N; k++) begin
        if (o_filled.valid && sva_flush_live_r[k] && o_filled.set == sva_flush_way_r[k].set &&
            o_filled.way == sva_flush_way_r[k].way) begin
          sva_flush_filled_r[k] <= 1'b1;
        end
      end
      if (o_flush_leave) begin
        sva_flush_live_r[p2_r.op.slot] <= 1'b0;
      end
      if (i_op_valid && i_op.kind == OPK_FLUSH && i_op.has_slot && !sva_flush_live_r[i_op.slot]) begin
        sva_flush_live_r[i_op.slot] <= 1'b1;
        sva_flush_filled_r[i_op.slot] <= 1'b0;
        sva_flush_way_r[i_op.slot] <= '{
            valid: 1'b1,
            set: line_set(i_op.req.line),
            way: i_op.maint_way
        };
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < WAIT_N; k++) begin
      sva_way_taken[k] = o_mshr_alloc_valid && sva_ahead_p3_r[k] && sva_flush_live_r[k] &&
          sva_flush_way_r[k].set == p3_set && sva_flush_way_r[k].way == o_mshr_alloc.way;
      sva_second_fill[k] = o_filled.valid && sva_flush_live_r[k] && sva_flush_filled_r[k] &&
          o_filled.set == sva_flush_way_r[k].set && o_filled.way == sva_flush_way_r[k].way;
    end
  end

  a_flush_way_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_way_taken == '0)
  else $error("fel_pipe: a miss that entered after a flush operation reserved its way");

  a_flush_one_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sva_second_fill == '0)
  else $error("fel_pipe: a second fill into the way of a waiting flush operation");

  // A flush operation waits in the way class only for a way a miss has reserved, because only a
  // fill into its way wakes it there
  logic sva_p2_reserved_r;

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      sva_p2_reserved_r <= i_mshr_way_lock[p1_op_r.maint_way] || (p3_valid_r &&
          p3_r.mshr_alloc_valid && p3_set == p1_set && p3_r.way == p1_op_r.maint_way);
    end
  end

  a_flush_way_wait_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (flush_p2 && want_park && o_p2.wclass == WAIT_WAY) |-> sva_p2_reserved_r || (p3_valid_r &&
      p3_r.mshr_alloc_valid && p2_r.same_set && p3_r.way == p2_r.op.maint_way))
  else $error("fel_pipe: flush operation waits for a way that no miss has reserved");
`endif

endmodule
