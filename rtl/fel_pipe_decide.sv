// P2 of the lookup pipeline: correction for the operation in P3, then the decision.
// The operation directly ahead has made its choices but not yet written them, so we
// first fold its tag, directory, lock and allocation effects into what P1 found.
// The decision then yields every write and command of P3 and the outcome that the
// ingress needs for the wait-buffer slot and the response credit.
module fel_pipe_decide
  import fel_pkg::*;
  import fel_pipe_pkg::*;
(
    // The stage records are read only in the fields that P2 needs
    /* verilator lint_off UNUSEDSIGNAL */
    input p2_state_t  i_op,
    input p3_state_t  i_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input threshold_t i_threshold,
    input epoch_t     i_epoch,
    input logic       i_rsv_set_granted,

    // Free entries and holds
    input logic      [CTAB_N-1:0] i_ctab_free,
    input logic      [MSHR_N-1:0] i_mshr_free,
    input logic      [  WB_N-1:0] i_wb_free_lb,
    input logic      [ PWL_N-1:0] i_wb_free_pwl,
    // The way hold is read from i_held_ways instead, which also holds the way in hand-off
    /* verilator lint_off UNUSEDSIGNAL */
    input hold_t                  i_hold,
    /* verilator lint_on UNUSEDSIGNAL */
    input way_mask_t              i_held_ways,

    // PLRU touch
    output plru_row_t o_touch_row,
    output way_t      o_touch_way,
    input  plru_row_t i_touched_row,

    // Decision
    output p3_state_t   o_p3,
    output logic        o_p2_valid,
    output p2_outcome_t o_p2,
    output logic        o_rsp_return,
    output logic        o_want_park
);

  if (CTAB_N > PICK_N || MSHR_N > PICK_N || WB_N > PICK_N || PWL_N > PICK_N) begin : g_bad_size
    $error("fel_pipe_decide: table sizes above %0d are not supported", PICK_N);
  end

  // Only some fields of the operation and of the line view are read
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_op_t                 op;
  way_view_t                line_view;
  /* verilator lint_on UNUSEDSIGNAL */
  req_t                     req;
  set_t                     set;

  logic                     is_req;
  logic                     is_err;
  logic                     is_rd;
  logic                     is_wr;
  logic                     is_clnup;
  logic                     is_fill;
  logic                     is_flush;
  logic                     is_ll;
  logic                     is_sc;
  logic                     rsv_live;
  logic                     sc_fail;
  logic                     is_atomic_write;
  logic                     is_write;
  drsp_op_e                 write_rsp_op;
  logic                     is_scrub;
  logic                     is_dma_rd;
  logic                     is_dma_wr;
  logic                     dma_full;
  rbuf_mask_t               dma_rows;
  dma_wslot_t               dma_wslot;

  logic                     ahead_touch;
  logic                     hit_touched;
  logic                     ahead_installs;
  logic                     evicted;
  logic                     hit;
  dir_entry_t               line_dir;
  logic                     hit_held;

  logic                     ahead_same;
  logic                     ahead_ctab_line;
  logic                     ctab_hit;
  ctab_idx_t                ctab_idx;
  tx_type_e                 ctab_type;
  logic                     mshr_hit;
  mshr_idx_t                mshr_idx;
  logic                     mshr_mergeable;

  logic        [PICK_N-1:0] ctab_free;
  logic        [PICK_N-1:0] mshr_free;
  logic        [PICK_N-1:0] lb_free;
  logic        [PICK_N-1:0] pwl_free;
  pick_t                    ctab_pick;
  pick_t                    mshr_pick;
  pick_t                    lb_pick;
  pick_t                    pwl_pick;
  logic                     ctab_ok;
  logic                     mshr_ok;
  logic                     wb_ok;
  logic                     full_busy;
  logic                     full_ok;
  logic                     parity_own;

  logic                     first_taken;
  logic                     first_kept;
  way_view_t                first_view;
  logic                     use_first;
  way_view_t                victim;
  logic                     way_blocked;
  logic                     victim_ok;
  logic                     victim_dirty;
  logic                     victim_shared;
  logic                     victim_parity;
  line_t                    victim_line;
  logic                     miss_go;
  wait_class_e              miss_class;

  logic                     flush_locked;
  logic                     flush_line_locked;
  logic                     flush_wanted;
  logic                     flush_dirty;
  logic                     flush_shared;
  logic                     flush_parity;
  line_t                    flush_line;
  logic                     flush_go;
  wait_class_e              flush_class;

  plru_row_t                plru_base;
  hold_t                    used;
  logic                     park;
  wait_class_e              wclass;

  // Operation classes
  assign op = i_op.op;
  assign req = i_op.op.req;
  assign set = line_set(i_op.line);
  assign is_req = i_op.valid && op.kind == OPK_REQ;
  assign is_clnup = i_op.valid && op.kind == OPK_CLNUP;
  assign is_fill = i_op.valid && op.kind == OPK_FILL;
  assign is_flush = i_op.valid && op.kind == OPK_FLUSH;
  assign is_scrub = i_op.valid && op.kind == OPK_SCRUB;
  assign is_dma_rd = i_op.valid && op.kind == OPK_DMA_RD;
  assign is_dma_wr = i_op.valid && op.kind == OPK_DMA_WR;

  assign is_err = is_req && req.err != ERR_NONE;
  assign is_rd = is_req && !is_err && req.op == DREQ_RD;
  assign is_wr = is_req && !is_err && req.op == DREQ_WR;
  assign is_ll = is_req && !is_err && req.op == DREQ_LL;
  assign is_sc = is_req && !is_err && req.op == DREQ_SC;

  // Reservation after the update of the operation ahead; its set lands after its clears
  always_comb begin
    rsv_live = i_op.rsv_live;
    if (i_ahead.valid && i_ahead.rsv_clear_line_valid && i_ahead.rsv_clear_line == i_op.line) begin
      rsv_live = 1'b0;
    end
    if (i_ahead.valid && i_ahead.rsv_clear_own_valid && i_ahead.rsv_src == req.src) begin
      rsv_live = 1'b0;
    end
    if (i_ahead.valid && i_ahead.rsv_set_valid && i_ahead.rsv_src == req.src) begin
      rsv_live = i_rsv_set_granted && i_op.same_line;
    end
  end

  // An SC on a locked line waits like a write. Otherwise an SC without a reservation fails at
  // once, hit or miss. A live SC, a CAS and an AMO are writes whose word comes from the atomic
  // ALU, and their transaction does not depend on the outcome.
  assign sc_fail = is_sc && !rsv_live && !ctab_hit && !mshr_hit;
  assign is_atomic_write = is_req && !is_err &&
      (req.op == DREQ_CAS || req.op == DREQ_AMO || (req.op == DREQ_SC && (rsv_live || ctab_hit || mshr_hit)));
  assign is_write = is_wr || is_atomic_write;

  // DMA read buffer row and write buffer slot
  assign dma_full = is_dma_wr && req.dma.full;
  assign dma_rows = is_dma_rd ? rbuf_mask_t'(1) << rbuf_idx_t'(req.dma.slot) : '0;
  assign dma_wslot = '{valid: is_dma_wr, slot: wbuf_idx_t'(req.dma.slot)};

  always_comb begin
    case (req.op)
      DREQ_SC: write_rsp_op = DRSP_SC;
      DREQ_CAS, DREQ_AMO: write_rsp_op = DRSP_ATOMIC;
      DREQ_RD, DREQ_WR, DREQ_LL: write_rsp_op = DRSP_WACK;
      default: write_rsp_op = DRSP_WACK;
    endcase
  end

  // Our line after the writes of the operation ahead
  assign ahead_touch = i_op.same_set && i_ahead.valid && (i_ahead.tag_we || i_ahead.dir_we);
  assign hit_touched = ahead_touch && i_op.hit && i_ahead.way == i_op.hit_view.way;
  // A flush line has no tag, so a flush sees the ahead by way only
  assign ahead_installs = op.kind != OPK_FLUSH && i_op.same_line && i_ahead.valid &&
      i_ahead.tag_we && i_ahead.tag.valid;
  assign evicted = hit_touched && i_ahead.tag_we && !i_ahead.tag.valid;
  assign hit = (i_op.hit && !evicted) || ahead_installs;

  always_comb begin
    line_view = i_op.hit_view;
    if (ahead_installs) begin
      line_view.way = i_ahead.way;
    end
    if ((hit_touched || ahead_installs) && i_ahead.tag_we) begin
      line_view.tag = i_ahead.tag;
    end
    if ((hit_touched || ahead_installs) && i_ahead.dir_we) begin
      line_view.dir        = i_ahead.dir;
      line_view.parity_err = 1'b0;
    end
  end

  // A directory entry with a parity error is used as empty
  assign line_dir = line_view.parity_err ? '0 : line_view.dir;

  // A write that would open a transaction in a way held for another waiter parks instead. Its
  // write pass alone is left to the holder's wait at P0.
  assign hit_held = line_dir.count != '0 && i_held_ways[line_view.way];

  // Locks and lookups after the allocations of the operation ahead
  assign ahead_same = i_op.same_line && i_ahead.valid;
  assign ahead_ctab_line = i_ahead.valid && i_ahead.ctab_open_valid &&
                           ((i_op.same_line && !i_ahead.ctab_victim) ||
                            (hit_touched && i_ahead.ctab_victim));
  assign ctab_hit = i_op.ctab_hit || ahead_ctab_line;
  assign ctab_idx = ahead_ctab_line ? i_ahead.ctab_idx : i_op.ctab_idx;
  assign ctab_type = ahead_ctab_line ? i_ahead.ctab_open.type_ : i_op.ctab_type;

  always_comb begin
    mshr_hit       = i_op.mshr_hit && !(ahead_same && i_ahead.fill_done_valid);
    mshr_idx       = i_op.mshr_idx;
    mshr_mergeable = i_op.mshr_mergeable && !(ahead_same && i_ahead.mshr_merge_valid);
    if (ahead_same && i_ahead.mshr_alloc_valid) begin
      mshr_hit       = 1'b1;
      mshr_idx       = i_ahead.mshr_idx;
      mshr_mergeable = alloc_mergeable(i_ahead.mshr_alloc);
    end
  end

  // Free entries less what the operation ahead takes; a held class keeps its last entry
  always_comb begin
    ctab_free = PICK_N'(i_ctab_free);
    mshr_free = PICK_N'(i_mshr_free);
    lb_free   = PICK_N'(i_wb_free_lb);
    pwl_free  = PICK_N'(i_wb_free_pwl);
    if (i_ahead.valid && i_ahead.ctab_open_valid) begin
      ctab_free[PICK_W'(i_ahead.ctab_idx)] = 1'b0;
    end
    if (i_ahead.valid && i_ahead.mshr_alloc_valid) begin
      mshr_free[PICK_W'(i_ahead.mshr_idx)] = 1'b0;
    end
    if (i_ahead.valid && i_ahead.wb_alloc_valid) begin
      lb_free[PICK_W'(i_ahead.wb_lb)]   = 1'b0;
      pwl_free[PICK_W'(i_ahead.wb_pwl)] = 1'b0;
    end
  end

  assign ctab_pick = pick_free(ctab_free);
  assign mshr_pick = pick_free(mshr_free);
  assign lb_pick = pick_free(lb_free);
  assign pwl_pick = pick_free(pwl_free);

  assign ctab_ok = ctab_pick.any && (ctab_pick.two || !i_hold.ctab || op.holder.ctab);
  assign mshr_ok = mshr_pick.any && (mshr_pick.two || !i_hold.mshr || op.holder.mshr);
  assign wb_ok   = lb_pick.any && pwl_pick.any &&
                   ((lb_pick.two && pwl_pick.two) || !i_hold.wb || op.holder.wb);

  // One FULL_INVAL at a time, counting the one the operation ahead opens on any line
  assign full_busy = i_op.full_busy ||
      (i_ahead.valid && i_ahead.ctab_open_valid && i_ahead.ctab_open.type_ == TX_FULL_INVAL);
  assign full_ok = !full_busy && (!i_hold.full || op.holder.full);

  // Bad parity on the request's own line, with no lock on the line
  assign parity_own = ((is_req && !is_err) || is_dma_rd || is_dma_wr) && hit &&
      line_view.parity_err && !ctab_hit && !mshr_hit;

  // Victim: the second choice when the operation ahead touched the first. When the operation
  // ahead left that way unlocked and there is no second choice, we keep the first with its writes
  // folded in. Parking would wait for a release that never comes, which a one-way mask would
  // meet on every hit or cleanup ahead of a miss in its set.
  assign first_taken = ahead_touch && i_ahead.way == i_op.first.way;
  assign first_kept = first_taken && !i_ahead.lock && !i_op.second.valid;

  always_comb begin
    first_view = i_op.first;
    if (first_kept && i_ahead.tag_we) begin
      first_view.tag = i_ahead.tag;
    end
    if (first_kept && i_ahead.dir_we) begin
      first_view.dir        = i_ahead.dir;
      first_view.parity_err = 1'b0;
    end
  end

  assign use_first = i_op.first.valid && (!first_taken || first_kept);
  assign victim = use_first ? first_view : i_op.second;

  // Only the held way itself is refused. A miss that waited on every way of a hold's set would
  // sleep through the holder's fill whenever its own mask lacks the held way.
  assign way_blocked = use_first ? i_held_ways[i_op.first.way] : i_held_ways[i_op.second.way];
  assign victim_ok = victim.valid && !way_blocked;
  assign victim_dirty = victim.tag.valid && victim.tag.dirty;
  assign victim_parity = victim.tag.valid && victim.parity_err;
  assign victim_shared = victim.tag.valid && !victim.parity_err && victim.dir.count != '0;
  assign victim_line = make_line(victim.tag.tag, set, line_slice(i_op.line));

  assign miss_go = victim_ok && mshr_ok && (!victim_dirty || wb_ok) &&
      (!victim_shared || ctab_ok) && (!victim_parity || (full_ok && ctab_ok));

  always_comb begin
    if (!victim_ok) begin
      miss_class = WAIT_WAY;
    end else if (!mshr_ok) begin
      miss_class = WAIT_MSHR;
    end else if (victim_dirty && !wb_ok) begin
      miss_class = WAIT_WB;
    end else if (victim_parity && !full_ok) begin
      miss_class = WAIT_FULL;
    end else begin
      miss_class = WAIT_CTAB;
    end
  end

  // Flush of the selected way, with the lock the operation ahead has just taken
  assign flush_locked = i_op.maint_locked ||
      (i_op.same_set && i_ahead.valid && i_ahead.lock && i_ahead.way == op.maint_way);
  assign flush_line_locked = hit && (i_op.maint_open_tx ||
      (i_op.same_set && i_ahead.valid && i_ahead.ctab_open_valid && !i_ahead.ctab_victim &&
       i_ahead.way == op.maint_way));
  assign flush_wanted = hit && i_op.maint_in_range;
  assign flush_dirty = line_view.tag.dirty;
  assign flush_shared = line_dir.count != '0;
  assign flush_parity = line_view.parity_err;
  assign flush_line = make_line(line_view.tag.tag, set, line_slice(i_op.line));
  assign flush_go = (!flush_dirty || wb_ok) && (!flush_shared || ctab_ok) &&
      (!flush_parity || (full_ok && ctab_ok));

  always_comb begin
    if (flush_dirty && !wb_ok) begin
      flush_class = WAIT_WB;
    end else if (flush_parity && !full_ok) begin
      flush_class = WAIT_FULL;
    end else begin
      flush_class = WAIT_CTAB;
    end
  end

  // PLRU touch on hits and fills
  assign plru_base = (i_op.same_set && i_ahead.valid && i_ahead.plru_we) ? i_ahead.plru : i_op.plru;
  assign o_touch_row = plru_base;
  assign o_touch_way = is_fill ? op.fill.way : line_view.way;

  // Eviction shared by a miss victim and a flushed way: the write-back of a dirty line and the
  // invalidation of its registered copies. The entry's parity was checked in P1.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic p3_state_t evict(p3_state_t p3, way_t way, line_t line, dir_entry_t dir,
                                      logic dirty, logic shared);
    p3_state_t result;
    result = p3;
    if (dirty) begin
      result.wb_alloc_valid = 1'b1;
      result.wb_lb          = wb_idx_t'(lb_pick.idx);
      result.wb_pwl         = pwl_idx_t'(pwl_pick.idx);
      result.wb_line        = line;
      result.data_valid     = 1'b1;
      result.data_cmd.op    = DOP_VICTIM;
      result.data_cmd.line  = line;
      result.data_cmd.way   = way;
      result.data_cmd.to_wb = 1'b1;
      result.data_cmd.wb    = wb_idx_t'(lb_pick.idx);
    end
    if (shared) begin
      result.ctab_open_valid = 1'b1;
      result.ctab_victim     = 1'b1;
      result.ctab_idx        = ctab_idx_t'(ctab_pick.idx);
      result.ctab_open.line  = line;
      result.ctab_open.way   = way;
      result.ctab_open.count = dir.count;
      if (!dir.mode) begin
        result.ctab_open.type_ = TX_INVAL;
        result.ctab_open.ptr   = dir.ptr;
        result.ctab_open.ptr_n = 3'(dir.count);
      end else begin
        result.ctab_open.type_ = TX_BCAST_INVAL;
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // FULL_INVAL of a line with bad directory parity, in the coherence entry picked for this pass.
  // The table takes its count from L1_PRESENT.
  function automatic p3_state_t open_full(p3_state_t p3, line_t line, way_t way, logic by_way);
    p3_state_t result;
    result                 = p3;
    result.ctab_open_valid = 1'b1;
    result.ctab_victim     = by_way;
    result.ctab_idx        = ctab_idx_t'(ctab_pick.idx);
    result.ctab_open.type_ = TX_FULL_INVAL;
    result.ctab_open.line  = line;
    result.ctab_open.way   = way;
    result.parity_err      = 1'b1;
    result.parity_line     = line;
    return result;
  endfunction

  // Decision
  always_comb begin
    o_p3                   = '0;
    o_p3.valid             = i_op.valid;
    o_p3.kind              = op.kind;
    o_p3.line              = i_op.line;
    used                   = '0;
    park                   = 1'b0;
    wclass                 = WAIT_LINE;

    o_p3.data_cmd.line     = i_op.line;
    o_p3.data_cmd.set      = set;
    o_p3.data_cmd.req      = req;
    o_p3.rsp_cmd.epoch     = i_epoch;
    o_p3.rsp_cmd.target[0] = '{dst: req.src, tid: req.tid};
    o_p3.rsv_src           = req.src;
    o_p3.req_class         = req.req_class;

    // Errors
    if (is_err) begin
      o_p3.rsp_valid            = 1'b1;
      o_p3.rsp_cmd.op           = DRSP_ERROR;
      o_p3.rsp_cmd.err          = req.err;
      o_p3.rsp_cmd.target_valid = MSHR_TARGETS'(1);
    end

    // Read, and a DMA read, which registers no sharer and sends its line to the read buffer
    if (is_rd || is_dma_rd) begin
      if (ctab_hit || (hit && mshr_hit)) begin
        park = 1'b1;
      end else if (hit) begin
        o_p3.dir_we               = is_rd;
        o_p3.way                  = line_view.way;
        o_p3.dir                  = dir_register(line_dir, req.src, i_threshold);
        o_p3.plru_we              = 1'b1;
        o_p3.plru                 = i_touched_row;
        o_p3.data_valid           = 1'b1;
        o_p3.data_cmd.op          = DOP_READ;
        o_p3.data_cmd.way         = line_view.way;
        o_p3.data_cmd.to_rsp      = is_rd;
        o_p3.data_cmd.to_rbuf     = dma_rows;
        o_p3.rsp_valid            = is_rd;
        o_p3.rsp_cmd.op           = DRSP_LINE;
        o_p3.rsp_cmd.target_valid = MSHR_TARGETS'(1);
      end else if (mshr_hit) begin
        if (mshr_mergeable) begin
          o_p3.mshr_merge_valid     = 1'b1;
          o_p3.mshr_idx             = mshr_idx;
          o_p3.mshr_merge_target    = is_rd ? '{dst: req.src, tid: req.tid} : '0;
          o_p3.mshr_merge_dma.valid = is_dma_rd;
          o_p3.mshr_merge_dma.slot  = rbuf_idx_t'(req.dma.slot);
        end else begin
          park = 1'b1;
        end
      end else if (!miss_go) begin
        park   = 1'b1;
        wclass = miss_class;
      end
    end

    // LL: a read of the word that registers no sharer and sets the reservation
    if (is_ll) begin
      if (ctab_hit || mshr_hit) begin
        park = 1'b1;
      end else if (hit) begin
        o_p3.way                   = line_view.way;
        o_p3.plru_we               = 1'b1;
        o_p3.plru                  = i_touched_row;
        o_p3.data_valid            = 1'b1;
        o_p3.data_cmd.op           = DOP_LL;
        o_p3.data_cmd.way          = line_view.way;
        o_p3.data_cmd.atomic       = 1'b1;
        o_p3.rsp_valid             = 1'b1;
        o_p3.rsp_cmd.op            = DRSP_LL;
        o_p3.rsp_cmd.target_valid  = MSHR_TARGETS'(1);
        o_p3.rsp_cmd.value_pending = 1'b1;
        o_p3.rsv_set_valid         = 1'b1;
      end else begin
        park   = 1'b1;
        wclass = miss_go ? WAIT_LINE : miss_class;
      end
    end

    // Failed SC
    if (sc_fail) begin
      o_p3.rsp_valid            = 1'b1;
      o_p3.rsp_cmd.op           = DRSP_SC;
      o_p3.rsp_cmd.value        = WORD_W'(SC_FAIL);
      o_p3.rsp_cmd.target_valid = MSHR_TARGETS'(1);
      o_p3.rsv_clear_own_valid  = 1'b1;
    end

    // Write, a live SC, CAS or AMO, and a DMA write. A DMA write takes its bytes from the write
    // buffer and always invalidates, because its payload does not fit an UPDATE. A whole-line
    // DMA write overwrites the banks without reading them and locks its way in P3 only when it
    // opens an invalidation, so that a flush right behind it is not held for a fill that never
    // comes, while the operations behind still see the open transaction on the way.
    if (is_write || is_dma_wr) begin
      if (ctab_hit || mshr_hit) begin
        park = 1'b1;
      end else if (hit) begin
        if (hit_held) begin
          park   = 1'b1;
          wclass = WAIT_HOLD;
        end else if (line_dir.count != '0 && !ctab_ok) begin
          park   = 1'b1;
          wclass = WAIT_CTAB;
        end else begin
          o_p3.tag_we               = 1'b1;
          o_p3.lock                 = !dma_full || line_dir.count != '0;
          o_p3.way                  = line_view.way;
          o_p3.tag                  = line_view.tag;
          o_p3.tag.dirty            = 1'b1;
          o_p3.data_valid           = 1'b1;
          o_p3.data_cmd.op          = dma_full ? DOP_FILL : DOP_RMW;
          o_p3.data_cmd.way         = line_view.way;
          o_p3.data_cmd.atomic      = is_atomic_write;
          o_p3.data_cmd.from_wbuf   = dma_wslot;
          o_p3.rsv_clear_line_valid = is_wr || is_dma_wr || req.op == DREQ_AMO;
          o_p3.rsv_clear_line       = i_op.line;
          o_p3.rsv_clear_own_valid  = is_sc;
          o_p3.dma_wr_done.valid    = is_dma_wr;
          o_p3.dma_wr_done.slot     = dma_wslot.slot;
          o_p3.dma_wr_done.b_now    = line_dir.count == '0;
          if (line_dir.count == '0) begin
            o_p3.rsp_valid             = is_write;
            o_p3.rsp_cmd.op            = write_rsp_op;
            o_p3.rsp_cmd.target_valid  = MSHR_TARGETS'(1);
            o_p3.rsp_cmd.value_pending = is_atomic_write;
          end else begin
            used.ctab                = 1'b1;
            o_p3.ctab_open_valid     = 1'b1;
            o_p3.ctab_idx            = ctab_idx_t'(ctab_pick.idx);
            o_p3.ctab_open.line      = i_op.line;
            o_p3.ctab_open.way       = line_view.way;
            o_p3.ctab_open.count     = line_dir.count;
            o_p3.ctab_open.two       = req.two;
            o_p3.ctab_open.part      = req.part;
            o_p3.ctab_open.rsp.valid = is_write;
            o_p3.ctab_open.rsp.dst   = req.src;
            o_p3.ctab_open.rsp.tid   = req.tid;
            o_p3.ctab_open.rsp.op    = write_rsp_op;
            o_p3.ctab_open.dma_b     = dma_wslot;
            // An atomic sends one UPDATE flit with its word, filled in by the data array
            if (is_atomic_write) begin
              o_p3.ctab_open.two           = 1'b0;
              o_p3.ctab_open.part          = '0;
              o_p3.ctab_open.part[0].beat  = req.offset[OFFSET_W-1-:BEAT_W];
              o_p3.ctab_open.value_pending = 1'b1;
              o_p3.data_cmd.to_ctab        = 1'b1;
              o_p3.data_cmd.ctab_idx       = ctab_idx_t'(ctab_pick.idx);
            end
            if (!line_dir.mode) begin
              o_p3.ctab_open.type_ = is_dma_wr ? TX_INVAL : TX_UPDATE;
              o_p3.ctab_open.ptr   = line_dir.ptr;
              o_p3.ctab_open.ptr_n = 3'(line_dir.count);
              o_p3.dir_we          = is_dma_wr;
            end else begin
              o_p3.ctab_open.type_ = TX_BCAST_INVAL;
              o_p3.dir_we          = 1'b1;
            end
          end
        end
      end else if (miss_go) begin
        // A whole-line DMA write that misses installs its line through the fill and leaves
        park = !dma_full;
      end else begin
        park   = 1'b1;
        wclass = miss_class;
      end
    end

    // Miss with every resource: evict the victim and start the fetch
    if ((is_rd || is_write || is_ll || is_dma_rd || is_dma_wr) && !ctab_hit && !mshr_hit && !hit &&
        miss_go) begin
      used.mshr = 1'b1;
      used.way = 1'b1;
      o_p3.tag_we = 1'b1;
      o_p3.dir_we = 1'b1;
      o_p3.lock = 1'b1;
      o_p3.way = victim.way;
      o_p3.mshr_alloc_valid = 1'b1;
      o_p3.mshr_idx = mshr_idx_t'(mshr_pick.idx);
      o_p3.mshr_alloc.line = i_op.line;
      o_p3.mshr_alloc.way = victim.way;
      o_p3.mshr_alloc.target_valid = is_rd;
      o_p3.mshr_alloc.target = '{dst: req.src, tid: req.tid};
      o_p3.mshr_alloc.dma_target = '{valid: is_dma_rd, slot: rbuf_idx_t'(req.dma.slot)};
      o_p3.mshr_alloc.install = '{valid: dma_full, slot: dma_wslot.slot};
      o_p3.mshr_alloc.wait_ctab = victim_shared || victim_parity;
      used.wb = victim_dirty;
      used.ctab = victim_shared || victim_parity;
      used.full = victim_parity;
      o_p3 = evict(o_p3, victim.way, victim_line, victim.dir, victim_dirty, victim_shared);
      if (victim_parity) begin
        o_p3 = open_full(o_p3, victim_line, victim.way, 1'b1);
      end
      o_p3.ctab_open.notify_mshr = victim_shared || victim_parity;
      o_p3.ctab_open.mshr = mshr_idx_t'(mshr_pick.idx);
      o_p3.rsv_clear_line_valid = victim.tag.valid;
      o_p3.rsv_clear_line = victim_line;
    end

    // Cleanup: an open invalidation counts it, otherwise the directory drops the copy
    if (is_clnup) begin
      if (ctab_hit && (ctab_type == TX_INVAL || ctab_type == TX_BCAST_INVAL)) begin
        o_p3.ctab_dec_valid = 1'b1;
        o_p3.ctab_idx       = ctab_idx;
      end else if (!(ctab_hit && ctab_type == TX_FULL_INVAL)) begin
        // A full invalidation drops plain cleanups of its line
        if (!hit) begin
          o_p3.proto_err = 1'b1;
        end else if (line_view.parity_err) begin
          // Left unwritten so that the next request finds the error
          o_p3.parity_err  = 1'b1;
          o_p3.parity_line = i_op.line;
        end else if (!dir_has(line_dir, op.clnup_src)) begin
          o_p3.proto_err = 1'b1;
        end else begin
          o_p3.dir_we = 1'b1;
          o_p3.way    = line_view.way;
          o_p3.dir    = dir_remove(line_dir, op.clnup_src);
        end
      end
    end

    // Flush: a locked way may be about to hold a line in range, so we wait for it, in the line
    // class when the line there has an open transaction. A free way with a line in range is
    // evicted like a miss victim.
    if (is_flush) begin
      if (flush_locked && !(hit && !i_op.maint_in_range)) begin
        park   = 1'b1;
        wclass = flush_line_locked ? WAIT_LINE : WAIT_WAY;
      end else if (flush_wanted && !flush_go) begin
        park   = 1'b1;
        wclass = flush_class;
      end else if (flush_wanted) begin
        o_p3.tag_we = 1'b1;
        o_p3.dir_we = 1'b1;
        o_p3.way = op.maint_way;
        used.wb = flush_dirty;
        used.ctab = flush_shared || flush_parity;
        used.full = flush_parity;
        o_p3.lock = flush_shared || flush_parity;
        o_p3 = evict(o_p3, op.maint_way, flush_line, line_dir, flush_dirty, flush_shared);
        if (flush_parity) begin
          o_p3 = open_full(o_p3, flush_line, op.maint_way, 1'b1);
        end
        o_p3.ctab_open.flush = flush_shared || flush_parity;
        o_p3.rsv_clear_line_valid = 1'b1;
        o_p3.rsv_clear_line = flush_line;
      end
    end

    // Scrub: rewrite a present, unlocked line in place. The tag is written back unchanged so that
    // a same-set miss right behind sees the way as taken and picks another victim.
    if (is_scrub && hit) begin
      if (ctab_hit || mshr_hit) begin
        park = 1'b1;
      end else begin
        o_p3.tag_we       = 1'b1;
        o_p3.lock         = 1'b1;
        o_p3.way          = line_view.way;
        o_p3.tag          = line_view.tag;
        o_p3.data_valid   = 1'b1;
        o_p3.data_cmd.op  = DOP_SCRUB;
        o_p3.data_cmd.way = line_view.way;
      end
    end

    // Fill: install the line, answer every reader at once and copy the line to the read buffer
    // rows of the DMA reads. A line installed from the write buffer is dirty, and its DMA write
    // is performed here with its B ready.
    if (is_fill) begin
      o_p3.tag_we               = 1'b1;
      o_p3.dir_we               = 1'b1;
      o_p3.way                  = op.fill.way;
      o_p3.tag.valid            = 1'b1;
      o_p3.tag.dirty            = op.fill.install.valid;
      o_p3.tag.tag              = line_tag(op.fill.line);
      o_p3.dir                  = i_op.fill_dir;
      o_p3.plru_we              = 1'b1;
      o_p3.plru                 = i_touched_row;
      o_p3.fill_done_valid      = 1'b1;
      o_p3.mshr_idx             = op.fill.idx;
      o_p3.data_valid           = 1'b1;
      o_p3.data_cmd.op          = DOP_FILL;
      o_p3.data_cmd.way         = op.fill.way;
      o_p3.data_cmd.to_rsp      = i_op.fill_any;
      o_p3.data_cmd.mshr        = op.fill.idx;
      o_p3.data_cmd.req         = '0;
      o_p3.data_cmd.to_rbuf     = op.fill.dma_rows;
      o_p3.data_cmd.from_wbuf   = op.fill.install;
      o_p3.dma_wr_done.valid    = op.fill.install.valid;
      o_p3.dma_wr_done.slot     = op.fill.install.slot;
      o_p3.dma_wr_done.b_now    = 1'b1;
      o_p3.rsp_valid            = i_op.fill_any;
      o_p3.rsp_cmd.op           = DRSP_LINE;
      o_p3.rsp_cmd.target_valid = op.fill.target_valid;
      o_p3.rsp_cmd.target       = op.fill.target;
    end

    // Bad parity on the request's own line: whatever its kind, the request opens the line's
    // FULL_INVAL, writes the entry empty and waits under the new lock to be performed afterward.
    if (parity_own) begin
      o_p3       = '0;
      o_p3.valid = i_op.valid;
      o_p3.kind  = op.kind;
      o_p3.line  = i_op.line;
      used       = '0;
      park       = 1'b1;
      if (!full_ok) begin
        wclass = WAIT_FULL;
      end else if (!ctab_ok) begin
        wclass = WAIT_CTAB;
      end else begin
        wclass      = WAIT_LINE;
        used.ctab   = 1'b1;
        used.full   = 1'b1;
        o_p3.dir_we = 1'b1;
        o_p3.lock   = 1'b1;
        o_p3.way    = line_view.way;
        o_p3        = open_full(o_p3, i_op.line, line_view.way, 1'b0);
      end
    end
  end

  // Outcome for the ingress
  assign o_want_park = park;
  assign o_p2_valid = i_op.valid && op.has_slot;
  assign o_rsp_return = i_op.valid && (op.kind == OPK_REQ || op.kind == OPK_FILL) && !o_p3.rsp_valid;

  always_comb begin
    o_p2             = '0;
    o_p2.slot        = op.slot;
    o_p2.park        = park;
    o_p2.wclass      = wclass;
    o_p2.line        = (is_flush && wclass == WAIT_LINE) ? flush_line : i_op.line;
    o_p2.way         = line_view.way;
    o_p2.hold_unused = op.holder & ~used;
    o_p2.mask_used   = i_op.class_mask;
  end

`ifndef SYNTHESIS
  // A write opens no transaction in a way held for another waiter when it decides, so one that
  // does so in P3 under a hold passed P2 before the hold was raised
  always_comb begin
    if (i_op.valid && (is_write || is_dma_wr) && o_p3.ctab_open_valid && !o_p3.ctab_victim &&
        o_p3.ctab_open.type_ != TX_FULL_INVAL) begin
      a_write_tx_not_held :
      assert final (!i_held_ways[o_p3.way])
      else $error("fel_pipe_decide: write transaction opened in a way held for another waiter");
    end
  end
`endif

endmodule
