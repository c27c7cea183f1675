// Request, cleanup, fill, DMA and maintenance arbitration into the pipeline
//
// Direct request flits are reassembled and classified into a short queue, and cleanups from the
// sink wait in their own queue. Each cycle one operation enters P0, chosen from fills, cleanups,
// woken waiters of the wait buffer, new requests, DMA offers and maintenance (flush walk and
// queued scrubs), and only when it holds the response credit, data-array slot and wait slot it
// may need. A new operation to a line that already has a slot in the wait buffer parks there at
// once, without a pipeline pass. The request assembly, the maintenance candidate, the issue
// history and the DMA candidate with its rules beside a direct head sit in units of their own.
module fel_ingress
  import fel_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input slice_t i_slice_id,
    input logic   i_ready,

    // Direct request port
    input  logic       i_dreq_valid,
    output logic       o_dreq_ready,
    input  dreq_flit_t i_dreq_flit,

    // Class of each L1
    input l1_class_map_t i_l1_class,

    // Cleanups not counted by the sink
    input  logic   i_clnup_valid,
    output logic   o_clnup_ready,
    input  l1_id_t i_clnup_src,
    input  line_t  i_clnup_line,

    // Queued cleanups of the FULL_INVAL line
    input  line_t i_full_line,
    output logic  o_full_queued,

    // Fills from the miss tracker
    input  logic      i_fill_valid,
    output logic      o_fill_ready,
    input  fill_req_t i_fill,

    // Flush walk operations
    input  logic     i_maint_valid,
    output logic     o_maint_ready,
    // The ingress assigns the slot and holder itself and reads only kind, req and the way fields
    // verilator lint_off UNUSEDSIGNAL
    input  pipe_op_t i_maint_op,
    // verilator lint_on UNUSEDSIGNAL

    // Lines to scrub, from the data array
    input  logic  i_scrub_valid,
    input  line_t i_scrub_line,
    output logic  o_scrub_drop,

    // DMA read offers
    input  logic      i_dma_rd_valid,
    output logic      o_dma_rd_ready,
    input  line_t     i_dma_rd_line,
    input  rbuf_idx_t i_dma_rd_slot,

    // DMA write offers
    input  logic      i_dma_wr_valid,
    output logic      o_dma_wr_ready,
    input  line_t     i_dma_wr_line,
    input  wbuf_idx_t i_dma_wr_slot,
    input  logic      i_dma_wr_full,

    // Classes of the DMA offers, taken at their AR and AW
    input req_class_t i_dma_rd_class,
    input req_class_t i_dma_wr_class,

    // Pipeline P0
    output logic     o_op_valid,
    output pipe_op_t o_op,

    // P2 outcome of slotted operations
    input logic        i_p2_valid,
    input p2_outcome_t i_p2,

    // Response space credits
    input logic i_rsp_return,
    input logic i_rsp_slot_free,

    // Wake-up events
    input logic                   i_ctab_free_valid,
    input line_t                  i_ctab_free_line,
    input way_t                   i_ctab_free_way,
    input logic                   i_ctab_free_full,
    input logic                   i_mshr_free_valid,
    input line_t                  i_mshr_free_line,
    input way_t                   i_mshr_free_way,
    input logic                   i_wb_free,
    input logic                   i_wpass_done_valid,
    input set_t                   i_wpass_done_set,
    input way_t                   i_wpass_done_way,
    input fel_pipe_pkg::set_way_t i_filled,

    // Write wave of the data command in D0 a cycle ago
    input logic i_wave_due,

    // Victim taken in P3, and the class masks
    input logic         i_victim_valid,
    input way_t         i_victim_way,
    input class_masks_t i_way_mask,
    input logic         i_way_mask_write,

    // Resources held for woken waiters, and ways kept out of victim choice
    output hold_t                               o_hold,
    output fel_pipe_pkg::set_way_t [WAIT_N-1:0] o_held,
    output fel_pipe_pkg::set_way_t              o_handoff,
    output fel_pipe_pkg::set_way_t [WAIT_N-1:0] o_kept,

    output logic o_idle
);

  // Queue depths and fairness limits
  localparam int unsigned CLNUP_DEPTH = 4;
  localparam int unsigned CLNUP_BURST = 4;
  localparam int unsigned MAINT_PATIENCE = 32;
  localparam int unsigned CREDIT_W = $clog2(RSP_SLOTS + 1);
  localparam int unsigned BURST_W = $clog2(CLNUP_BURST + 1);
  localparam int unsigned CLNUP_W = $bits(l1_id_t) + $bits(line_t);

  localparam logic [CREDIT_W-1:0] CREDIT_FULL = CREDIT_W'(RSP_SLOTS);
  localparam logic [BURST_W-1:0] BURST_LIMIT = BURST_W'(CLNUP_BURST);

  // Ops that write the data array in a second wave
  function automatic logic is_rmw(op_kind_e kind, dreq_op_e op, drsp_err_e err, logic full);
    return (kind == OPK_SCRUB) || is_partial_write(kind, full) ||
        (kind == OPK_REQ && err == ERR_NONE && op inside {DREQ_WR, DREQ_SC, DREQ_CAS, DREQ_AMO});
  endfunction

  function automatic logic is_dma(op_kind_e kind);
    return kind inside {OPK_DMA_RD, OPK_DMA_WR};
  endfunction

  function automatic logic is_partial_write(op_kind_e kind, logic full);
    return kind == OPK_DMA_WR && !full;
  endfunction

  // Ops whose reservation clear comes from the data array
  function automatic logic is_late_clear(op_kind_e kind, dreq_op_e op, drsp_err_e err);
    return kind == OPK_REQ && err == ERR_NONE && op inside {DREQ_SC, DREQ_CAS};
  endfunction

  // Ops answered through a response slot
  function automatic logic needs_credit(op_kind_e kind);
    return (kind == OPK_REQ) || (kind == OPK_FILL);
  endfunction

  // Array clear gate. The reset itself is left out of the gate and of the queue's push, and only
  // closes the request port and the issue into P0. A reset input on the queue's wide write enable
  // missed the clock after the layout's hold repair, and a push in a reset cycle is harmless,
  // because the queue's count is reset in that cycle.
  logic run_r;
  logic run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= i_ready;
    end
  end

  assign run = run_r;

  // Direct requests
  logic dreq_valid;
  logic dreq_pop;
  req_t dreq_head;
  logic first_valid;
  // Closed while a DMA operation has waited out its patience
  logic dreq_closed;

  fel_ingress_request u_request (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slice_id   (i_slice_id),
      .i_open       (run && !dreq_closed),
      .i_dreq_valid (i_dreq_valid),
      .o_dreq_ready (o_dreq_ready),
      .i_dreq_flit  (i_dreq_flit),
      .i_l1_class   (i_l1_class),
      .o_valid      (dreq_valid),
      .o_head       (dreq_head),
      .i_pop        (dreq_pop),
      .o_first_valid(first_valid)
  );

  // Cleanup queue
  logic                                  clnup_full;
  logic                                  clnup_valid;
  logic                                  clnup_pop;
  l1_id_t                                clnup_src;
  line_t                                 clnup_line;
  logic   [    CLNUP_W-1:0]              clnup_head_bits;
  logic   [CLNUP_DEPTH-1:0]              clnup_occupied;
  logic   [CLNUP_DEPTH-1:0][CLNUP_W-1:0] clnup_entries;

  fel_ingress_queue #(
      .WIDTH(CLNUP_W),
      .DEPTH(CLNUP_DEPTH)
  ) u_clnup_queue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (i_clnup_valid && o_clnup_ready),
      .i_data    ({i_clnup_src, i_clnup_line}),
      .o_full    (clnup_full),
      .i_pop     (clnup_pop),
      .o_valid   (clnup_valid),
      .o_data    (clnup_head_bits),
      .o_occupied(clnup_occupied),
      .o_entries (clnup_entries)
  );

  assign o_clnup_ready = !clnup_full;
  assign {clnup_src, clnup_line} = clnup_head_bits;

  // Search of the cleanup queue for the FULL_INVAL line
  logic [CLNUP_DEPTH-1:0] full_hit;
  logic                   full_queued_r;

  always_comb begin
    for (int unsigned k = 0; k < CLNUP_DEPTH; k++) begin
      full_hit[k] = clnup_occupied[k] && (clnup_entries[k][$bits(line_t)-1:0] == i_full_line);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_queued_r <= 1'b0;
    end else begin
      full_queued_r <= |full_hit;
    end
  end

  assign o_full_queued = full_queued_r;

  // Issue history. The history reserves the write-wave slot of every RMW it issued, and the data
  // array confirms it only for an RMW that sends a write wave, so a write that missed frees it.
  logic                    slot_reserved;
  logic                    slot_rmw_issued;
  logic [RMW_WAVE_GAP-2:0] rmw_recent;
  logic                    issued_busy;

  // Response credits
  logic [    CREDIT_W-1:0] credit_r;
  logic                    credit_ok;

  assign credit_ok = (credit_r != '0);

  // Wait buffer
  line_t                  new_line;
  logic                   new_follow;
  logic                   slot_free;
  wait_idx_t              free_slot;
  logic                   alloc_valid;
  logic                   alloc_park;
  logic                   new_ordered;
  op_kind_e               new_kind;
  req_t                   new_req;
  way_t                   new_maint_way;
  logic                   new_by_way;
  logic                   replay_valid;
  wait_idx_t              replay_slot;
  op_kind_e               replay_kind;
  req_t                   replay_req;
  way_t                   replay_maint_way;
  logic                   replay_by_way;
  hold_t                  replay_holder;
  logic                   replay_way;
  logic                   replay_issue;
  logic                   wait_busy;
  logic      [WAIT_N-1:0] dma_rd_slots;
  logic      [WAIT_N-1:0] dma_wr_slots;
  logic      [WAIT_N-1:0] wait_used;

  fel_ingress_wait u_wait (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_new_line        (new_line),
      .i_new_by_way      (new_by_way),
      .i_new_way         (new_maint_way),
      .o_new_follow      (new_follow),
      .o_free_valid      (slot_free),
      .o_free_slot       (free_slot),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_park      (alloc_park),
      .i_alloc_ordered   (new_ordered),
      .i_alloc_kind      (new_kind),
      .i_alloc_req       (new_req),
      .i_alloc_maint_way (new_maint_way),
      .i_alloc_by_way    (new_by_way),
      .o_replay_valid    (replay_valid),
      .o_replay_slot     (replay_slot),
      .o_replay_kind     (replay_kind),
      .o_replay_req      (replay_req),
      .o_replay_maint_way(replay_maint_way),
      .o_replay_by_way   (replay_by_way),
      .o_replay_holder   (replay_holder),
      .o_replay_way      (replay_way),
      .i_replay_issue    (replay_issue),
      .i_p2_valid        (i_p2_valid),
      .i_p2              (i_p2),
      .i_ctab_free_valid (i_ctab_free_valid),
      .i_ctab_free_line  (i_ctab_free_line),
      .i_ctab_free_way   (i_ctab_free_way),
      .i_ctab_free_full  (i_ctab_free_full),
      .i_mshr_free_valid (i_mshr_free_valid),
      .i_mshr_free_line  (i_mshr_free_line),
      .i_mshr_free_way   (i_mshr_free_way),
      .i_wb_free         (i_wb_free),
      .i_wpass_done_valid(i_wpass_done_valid),
      .i_wpass_done_set  (i_wpass_done_set),
      .i_wpass_done_way  (i_wpass_done_way),
      .i_filled          (i_filled),
      .i_victim_valid    (i_victim_valid),
      .i_victim_way      (i_victim_way),
      .i_way_mask        (i_way_mask),
      .i_way_mask_write  (i_way_mask_write),
      .o_hold            (o_hold),
      .o_held            (o_held),
      .o_handoff         (o_handoff),
      .o_kept            (o_kept),
      .o_dma_rd_slots    (dma_rd_slots),
      .o_dma_wr_slots    (dma_wr_slots),
      .o_used            (wait_used),
      .o_busy            (wait_busy)
  );

  // Maintenance: flush walk and scrubs
  logic     maint_valid;
  logic     maint_urgent;
  op_kind_e maint_kind;
  req_t     maint_req;
  way_t     maint_way;
  logic     maint_by_way;
  logic     maint_grant;
  logic     scrub_valid;

  fel_ingress_maint #(
      .PATIENCE(MAINT_PATIENCE)
  ) u_maint (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_maint_valid(i_maint_valid),
      .o_maint_ready(o_maint_ready),
      .i_maint_op   (i_maint_op),
      .i_scrub_valid(i_scrub_valid),
      .i_scrub_line (i_scrub_line),
      .o_scrub_drop (o_scrub_drop),
      .o_valid      (maint_valid),
      .o_urgent     (maint_urgent),
      .o_kind       (maint_kind),
      .o_req        (maint_req),
      .o_way        (maint_way),
      .o_by_way     (maint_by_way),
      .i_grant      (maint_grant),
      .o_scrub_valid(scrub_valid)
  );

  // DMA candidate and its rules
  logic     dma_cand;
  logic     dma_pass;
  op_kind_e dma_kind;
  req_t     dma_req;
  logic     dma_grant;
  logic     replay_is_dma;
  logic     replay_dma_held;
  logic     partial_recent;
  logic     dma_urgent;

  fel_dma_admit #(
      .PATIENCE(MAINT_PATIENCE)
  ) u_dma_admit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_dma_rd_valid  (i_dma_rd_valid),
      .o_dma_rd_ready  (o_dma_rd_ready),
      .i_dma_rd_line   (i_dma_rd_line),
      .i_dma_rd_slot   (i_dma_rd_slot),
      .i_dma_wr_valid  (i_dma_wr_valid),
      .o_dma_wr_ready  (o_dma_wr_ready),
      .i_dma_wr_line   (i_dma_wr_line),
      .i_dma_wr_slot   (i_dma_wr_slot),
      .i_dma_wr_full   (i_dma_wr_full),
      .i_head_valid    (dreq_valid),
      .i_head_pop      (dreq_pop),
      .i_slot_free     (slot_free),
      .i_credit_ok     (credit_ok),
      .i_rmw_issued    (rmw_recent),
      .i_op_partial    (o_op_valid && is_partial_write(o_op.kind, o_op.req.dma.full)),
      .i_op_dma        (o_op_valid && is_dma(o_op.kind)),
      .i_dma_rd_slots  (dma_rd_slots),
      .i_dma_wr_slots  (dma_wr_slots),
      .i_wait_used     (wait_used),
      .i_alloc         (alloc_valid),
      .o_valid         (dma_cand),
      .o_pass          (dma_pass),
      .o_kind          (dma_kind),
      .o_req           (dma_req),
      .i_grant         (dma_grant),
      .i_replay_dma    (replay_is_dma),
      .i_replay_partial(is_partial_write(replay_kind, replay_req.dma.full)),
      .i_replay_grant  (replay_issue),
      .o_replay_held   (replay_dma_held),
      .o_partial_recent(partial_recent),
      .o_dreq_closed   (dreq_closed),
      .o_offer_urgent  (dma_urgent)
  );

  assign replay_is_dma = replay_valid && is_dma(replay_kind);

  // New operation: maintenance takes the port when no request or DMA offer waits, a DMA offer
  // when its rules let it pass the direct head. Maintenance that has waited MAINT_PATIENCE cycles
  // becomes urgent and goes first.
  logic new_is_maint;
  logic new_is_dma;
  logic new_urgent;
  logic new_valid;

  assign new_is_maint = maint_valid && (maint_urgent || (!dreq_valid && !dma_cand && !dma_urgent));
  assign new_is_dma   = !new_is_maint && dma_cand && dma_pass;
  assign new_urgent   = new_is_maint && maint_urgent;
  assign new_valid    = new_is_maint || new_is_dma || dreq_valid;

  always_comb begin
    new_kind      = OPK_REQ;
    new_req       = dreq_head;
    new_maint_way = '0;
    new_by_way    = 1'b0;
    if (new_is_maint) begin
      new_kind      = maint_kind;
      new_req       = maint_req;
      new_maint_way = maint_way;
      new_by_way    = maint_by_way;
    end else if (new_is_dma) begin
      new_kind = dma_kind;
      new_req = dma_req;
      new_req.req_class = (dma_kind == OPK_DMA_WR) ? i_dma_wr_class : i_dma_rd_class;
    end
  end

  assign new_line    = new_req.line;

  // Error answers change no state, so they skip the per-line order
  assign new_ordered = new_is_maint || new_is_dma || (dreq_head.err == ERR_NONE);

  // Candidate checks
  logic fill_held;
  logic clnup_held;
  logic replay_held;
  logic new_held;
  logic replay_credit;
  logic new_credit;
  logic fill_ok;
  logic clnup_ok;
  logic replay_ok;
  logic new_park;
  logic new_ok;

  fel_ingress_history u_history (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_op_valid     (o_op_valid),
      .i_op           (o_op),
      .i_op_rmw       (is_rmw(o_op.kind, o_op.req.op, o_op.req.err, o_op.req.dma.full)),
      .i_op_late_clear(is_late_clear(o_op.kind, o_op.req.op, o_op.req.err)),
      .i_fill_line    (i_fill.line),
      .i_clnup_line   (clnup_line),
      .i_replay_line  (replay_req.line),
      .i_replay_by_way(replay_by_way || replay_way),
      .i_new_line     (new_line),
      .i_new_by_way   (new_by_way),
      .o_fill_held    (fill_held),
      .o_clnup_held   (clnup_held),
      .o_replay_held  (replay_held),
      .o_new_held     (new_held),
      .o_slot_reserved(slot_rmw_issued),
      .o_rmw_recent   (rmw_recent),
      .o_busy         (issued_busy)
  );

  assign slot_reserved = slot_rmw_issued && i_wave_due;

  assign replay_credit = credit_ok || !needs_credit(replay_kind);
  assign new_credit = credit_ok || !needs_credit(new_kind);

  // Way operations waiting out the write passes of their set
  logic replay_way_wait;
  logic new_way_wait;
  logic replay_fenced;
  logic new_fenced;
  logic replay_partial_held;
  logic new_partial_held;

  // A by-way operation that waits at P0 for the write passes of its set closes the other port to
  // every read-modify-write until it issues. Otherwise a stream of RMWs to one set keeps the
  // window open for ever. This applies to the oldest woken waiter and to a maintenance
  // operation past its patience. The write passes always drain, so the wait is bounded. A woken
  // way waiter or way holder waits out the write passes of its set the same way, so that a
  // stream of RMWs to a line in its class's ways cannot lock them again before every replay.
  assign replay_way_wait = replay_valid && (replay_by_way || replay_way) && replay_held;
  assign new_way_wait = new_is_maint && maint_urgent && new_by_way && new_held;
  assign replay_fenced = new_way_wait && is_rmw(
      replay_kind, replay_req.op, replay_req.err, replay_req.dma.full
  );
  assign new_fenced = replay_way_wait && is_rmw(
      new_kind, new_req.op, new_req.err, new_req.dma.full
  );

  // RMWs held in the two cycles after a partial DMA write
  assign replay_partial_held = partial_recent && is_rmw(
      replay_kind, replay_req.op, replay_req.err, replay_req.dma.full
  );
  assign new_partial_held = partial_recent && is_rmw(
      new_kind, new_req.op, new_req.err, new_req.dma.full
  );

  // Fills start at least BEATS cycles apart, because the miss tracker has one fill read port and
  // a fill reads one beat a cycle through its bank wave.
  logic [BEATS-2:0] fill_gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_gap_r <= '0;
    end else begin
      fill_gap_r <= {fill_gap_r[BEATS-3:0], o_fill_ready};
    end
  end

  assign fill_ok = run && i_fill_valid && credit_ok && !slot_reserved && !fill_held
                && !(|fill_gap_r);
  assign clnup_ok = run && clnup_valid && !clnup_held;
  assign replay_ok = run && replay_valid && replay_credit && !slot_reserved && !replay_held
                  && !replay_fenced && !replay_dma_held && !replay_partial_held && !dma_urgent;
  assign new_park = run && new_valid && slot_free && new_ordered && new_follow;
  assign new_ok    = run && new_valid && slot_free && !(new_ordered && new_follow) && new_credit
                  && !slot_reserved && !new_held && !new_fenced && !new_partial_held;

  // Arbitration, one op a cycle, in the order fill, cleanup, replay, new operation. Nothing
  // starves. Fills are bounded because each one belongs to a miss that a request pass opened.
  // Cleanups give way to a ready replay or new operation after CLNUP_BURST grants in a row. A
  // replay either leaves or parks until its next wake-up, and wake-ups only follow resource frees,
  // so replays cannot hold off new requests for ever, and new requests can fill at most the free
  // slots. Maintenance moves ahead of replays and requests once it has waited MAINT_PATIENCE
  // cycles, and a DMA operation held back too long closes the request port. A replay that holds a
  // freed miss tracker entry goes ahead of cleanups while the cleanup queue has room, because the
  // entry earns nothing until its AR is out. It never keeps the cleanup port low, and such replays
  // follow the fills, which are a bank wave apart. A way operation held behind the write passes of
  // its set is not overtaken by RMWs on the other port.
  logic [BURST_W-1:0] burst_r;
  logic               lower_ok;
  logic               clnup_yield;
  logic               grant_fill;
  logic               grant_clnup;
  logic               grant_replay;
  logic               grant_new;

  assign lower_ok    = replay_ok || new_ok;
  assign clnup_yield = (burst_r == BURST_LIMIT) && lower_ok;

  always_comb begin
    grant_fill   = 1'b0;
    grant_clnup  = 1'b0;
    grant_replay = 1'b0;
    grant_new    = 1'b0;
    if (fill_ok) begin
      grant_fill = 1'b1;
    end else if (replay_ok && replay_holder.mshr && !clnup_full) begin
      grant_replay = 1'b1;
    end else if (clnup_ok && !clnup_yield) begin
      grant_clnup = 1'b1;
    end else if (new_ok && new_urgent) begin
      grant_new = 1'b1;
    end else if (replay_ok) begin
      grant_replay = 1'b1;
    end else if (new_ok) begin
      grant_new = 1'b1;
    end
  end

  assign o_fill_ready = grant_fill;
  assign clnup_pop    = grant_clnup;
  assign replay_issue = grant_replay;
  assign alloc_valid  = grant_new || new_park;
  assign alloc_park   = new_park;
  assign dreq_pop     = alloc_valid && !new_is_maint && !new_is_dma;
  assign maint_grant  = alloc_valid && new_is_maint;
  assign dma_grant    = alloc_valid && new_is_dma;

  // Operation into P0
  always_comb begin
    o_op       = '0;
    o_op_valid = (grant_fill || grant_clnup || grant_replay || grant_new) && i_rst_n;
    if (grant_fill) begin
      o_op.kind     = OPK_FILL;
      o_op.req.line = i_fill.line;
      o_op.fill     = i_fill;
    end else if (grant_clnup) begin
      o_op.kind      = OPK_CLNUP;
      o_op.req.line  = clnup_line;
      o_op.clnup_src = clnup_src;
    end else if (grant_replay) begin
      o_op.kind      = replay_kind;
      o_op.req       = replay_req;
      o_op.has_slot  = 1'b1;
      o_op.slot      = replay_slot;
      o_op.holder    = replay_holder;
      o_op.maint_way = replay_maint_way;
      o_op.by_way    = replay_by_way;
    end else if (grant_new) begin
      o_op.kind      = new_kind;
      o_op.req       = new_req;
      o_op.has_slot  = 1'b1;
      o_op.slot      = free_slot;
      o_op.maint_way = new_maint_way;
      o_op.by_way    = new_by_way;
    end
  end

  // Credit count
  logic                take_credit;
  logic [CREDIT_W-1:0] credit_nxt;

  assign take_credit = o_op_valid && needs_credit(o_op.kind);
  assign credit_nxt  = credit_r - CREDIT_W'(take_credit)
                     + CREDIT_W'(i_rsp_return) + CREDIT_W'(i_rsp_slot_free);

  // Cleanup burst count
  logic [BURST_W-1:0] burst_nxt;

  always_comb begin
    burst_nxt = burst_r;
    if (!lower_ok || grant_replay || grant_new) begin
      burst_nxt = '0;
    end else if (grant_clnup && burst_r != BURST_LIMIT) begin
      burst_nxt = burst_r + 1'b1;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_FULL;
      burst_r  <= '0;
    end else begin
      credit_r <= credit_nxt;
      burst_r  <= burst_nxt;
    end
  end

  // Nothing queued, parked or between P0 and the outcome
  assign o_idle = !first_valid && !dreq_valid && !clnup_valid && !wait_busy
               && !o_op_valid && !issued_busy && !scrub_valid;

`ifndef SYNTHESIS
  logic [CREDIT_W:0] credit_sum;
  assign credit_sum = {1'b0, credit_r} + (CREDIT_W + 1)'(i_rsp_return)
                    + (CREDIT_W + 1)'(i_rsp_slot_free);

  a_credit_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_credit |-> credit_r != '0)
  else $error("fel_ingress: response credit taken with none left");

  a_credit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    credit_sum - (CREDIT_W + 1)'(take_credit) <= (CREDIT_W + 1)'(RSP_SLOTS))
  else $error("fel_ingress: more response credits returned than taken");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {grant_fill, grant_clnup, grant_replay, grant_new}
  ))
  else $error("fel_ingress: two operations granted in one cycle");

  a_reserved_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid && slot_reserved |-> o_op.kind == OPK_CLNUP)
  else $error("fel_ingress: data-array op issued into a reserved write slot");

  a_wave_in_rmw_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wave_due |-> slot_rmw_issued)
  else $error("fel_ingress: write wave due in a slot that no RMW of the history reserved");

  a_way_wait_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (grant_new && replay_way_wait) || (grant_replay && new_way_wait)
    |-> !is_rmw(
      o_op.kind, o_op.req.op, o_op.req.err, o_op.req.dma.full
  ))
  else $error("fel_ingress: RMW issued while a way operation waits out its set's write passes");

  a_fill_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid && !o_fill_ready |=> i_fill_valid && $stable(
      i_fill
  ))
  else $error("fel_ingress: fill request dropped or changed before it was taken");

  a_fill_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_ready |-> !(|fill_gap_r))
  else $error("fel_ingress: fills closer than one bank wave");

  a_fill_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_ready |-> i_fill_valid)
  else $error("fel_ingress: fill ready without a fill");

  a_no_ready_before_clear :
  assert property (@(posedge i_clk) !run |-> !o_dreq_ready && !o_op_valid)
  else $error("fel_ingress: request accepted or op issued before the arrays were cleared");

  a_rmw_after_partial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_valid && is_rmw(
      o_op.kind, o_op.req.op, o_op.req.err, o_op.req.dma.full
  ) |-> !partial_recent)
  else $error("fel_ingress: RMW within two cycles after a partial DMA write");

  a_dreq_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dreq_closed |-> !o_dreq_ready)
  else $error("fel_ingress: request port open while a DMA operation is urgent");

  a_dma_urgent_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dma_urgent |-> !grant_replay)
  else $error("fel_ingress: woken waiter replayed ahead of an urgent DMA offer");
`endif

endmodule
