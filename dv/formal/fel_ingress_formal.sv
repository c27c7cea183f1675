// Unit proof harness of the ingress request and cleanup queues
//
// Every input of the ingress is free. The harness reassembles the accepted request flits and
// queues the accepted cleanups on its own, by the interface's rules, and checks that every
// request and every DMA offer reaches the wait buffer and every cleanup reaches P0 exactly once,
// in order and unchanged. DMA offers are held until taken, as the DMA units hold them. The proof takes request flits as the network delivers them, a fixed slice id, flush
// operations as the walker builds them, and the pipeline as a two-cycle delay from P0 to the P2
// outcome of every slotted operation. Simulation also folds the fill, credit and P2 decision
// inputs, which the ingress's own assertions check.
module fel_ingress_formal
  import fel_pkg::*;
  import fel_pipe_pkg::*;
  import fel_formal_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input ingress_free_t i_free
);

  localparam int unsigned REQ_QUEUE_N = 2;
  localparam int unsigned CLNUP_QUEUE_N = 4;
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_QUEUE_N + 1);
  localparam int unsigned CLNUP_COUNT_W = $clog2(CLNUP_QUEUE_N + 1);
  localparam int unsigned CREDIT_W = $clog2(RSP_SLOTS + 1);
  localparam logic [1:0] SLOT_FLIGHT = 2'd1;

  typedef struct packed {
    l1_id_t src;
    line_t  line;
  } clnup_t;

  // Reset in the first cycle
  logic checking;

  fel_formal_reset_start u_reset_start (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_checking(checking)
  );

  // The strap is sampled in reset and kept
  slice_t slice_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_r <= i_free.slice;
    end
  end

  // The narrow bit maps a line onto four lines of the slice, so that lines meet often in
  // simulation. With the bit low every line stays possible.
  function automatic line_t narrowed(logic narrow, line_t line, slice_t slice);
    return narrow ? make_line(tag_t'(line[SLICE_W+SET_W]), set_t'(line[SLICE_W]), slice) : line;
  endfunction

  // Flush operations, scrubs, new fills and cleanups are thinned out by two more free bits each,
  // so that they do not crowd out requests in simulation. The solver can still offer them in any
  // cycle.
  logic maint_valid;
  logic scrub_valid;
  logic fill_offer;
  logic clnup_valid;

  assign maint_valid = i_free.maint_valid && i_free.thin[1:0] == 2'b11;
  assign scrub_valid = i_free.scrub_valid && i_free.thin[3:2] == 2'b11;
  assign fill_offer  = i_free.fill_valid && i_free.thin[5:4] == 2'b11;
  assign clnup_valid = i_free.clnup_valid && i_free.thin[7:6] == 2'b11;

  // ---------------------------------------------------------------------
  // Request flits as the network delivers them
  // ---------------------------------------------------------------------
  // Only a WR has a second flit. It comes right after the first and carries the first's source,
  // tid, opcode and address.
  logic       pending_r;
  dreq_flit_t first_flit_r;
  dreq_flit_t flit;
  logic       dreq_ready;
  logic       dreq_accept;
  logic       req_done;

  always_comb begin
    flit = i_free.dreq_flit;
    flit.addr[ADDR_W-1:OFFSET_W] = narrowed(i_free.narrow, flit.addr[ADDR_W-1:OFFSET_W], slice_r);
    if (pending_r) begin
      flit.src  = first_flit_r.src;
      flit.tid  = first_flit_r.tid;
      flit.op   = first_flit_r.op;
      flit.addr = first_flit_r.addr;
      flit.last = 1'b1;
    end else if (flit.op != DREQ_WR) begin
      flit.last = 1'b1;
    end
  end

  assign dreq_accept = i_free.dreq_valid && dreq_ready;
  assign req_done = dreq_accept && (pending_r || flit.last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (dreq_accept) begin
      pending_r <= !req_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dreq_accept && !pending_r) begin
      first_flit_r <= flit;
    end
  end

  // Expected request, built from the interface's field and error rules
  function automatic drsp_err_e expected_error(dreq_flit_t head, slice_t slice);
    drsp_err_e err;
    logic [2:0] low_mask;
    low_mask = head.size64 ? 3'b111 : 3'b011;
    err = ERR_NONE;
    if (head.op > DREQ_AMO || (head.op == DREQ_AMO && head.amo > AMO_MAXU)) begin
      err = ERR_OPCODE;
    end else if (head.addr[11:6] != slice) begin
      err = ERR_SLICE;
    end else if (head.op >= DREQ_LL && (head.addr[2:0] & low_mask) != 3'd0) begin
      err = ERR_ALIGN;
    end
    return err;
  endfunction

  function automatic req_t expected_request(dreq_flit_t head, logic two, dreq_flit_t second,
                                            slice_t slice);
    req_t req;
    req = '0;
    req.src = head.src;
    req.tid = head.tid;
    req.op = head.op;
    req.amo = head.amo;
    req.size64 = head.size64;
    {req.line, req.offset} = head.addr;
    req.err = expected_error(head, slice);
    req.two = two;
    req.part[0] = {head.beat, head.be, head.data};
    if (two) begin
      req.part[1] = {second.beat, second.be, second.data};
    end
    return req;
  endfunction

  // What the pipeline proof takes of a request: no error means a known opcode and AMO code and
  // an aligned atomic
  function automatic logic request_formed(op_kind_e kind, req_t req);
    logic known;
    logic aligned;
    known = req.op inside {DREQ_RD, DREQ_WR, DREQ_LL, DREQ_SC, DREQ_CAS, DREQ_AMO} &&
        !(req.op == DREQ_AMO && req.amo > AMO_MAXU);
    aligned = !(req.op inside {DREQ_LL, DREQ_SC, DREQ_CAS, DREQ_AMO}) ||
        (req.size64 ? req.offset[2:0] == 3'd0 : req.offset[1:0] == 2'd0);
    return kind != OPK_REQ || req.err != ERR_NONE || (known && aligned);
  endfunction

  req_t done_req;

  assign done_req = pending_r ? expected_request(
      first_flit_r, 1'b1, flit, slice_r
  ) : expected_request(
      flit, 1'b0, flit, slice_r
  );

  // ---------------------------------------------------------------------
  // Other inputs in the form the slice gives them
  // ---------------------------------------------------------------------
  // The proof does not need the fill, credit and P2 decision folds below, so they apply in
  // simulation only, where the ingress's own assertions check these inputs.

  // Fill held until taken
  logic      fill_valid;
  fill_req_t fill;
  logic      fill_ready;
  logic      fill_held_r;
  fill_req_t fill_r;

  always_comb begin
    fill = i_free.fill;
    fill.line = narrowed(i_free.narrow, i_free.fill.line, slice_r);
`ifndef FORMAL
    if (fill_held_r) begin
      fill = fill_r;
    end
`endif
  end

`ifdef FORMAL
  assign fill_valid = fill_offer;
`else
  assign fill_valid = fill_held_r || fill_offer;
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_held_r <= 1'b0;
    end else begin
      fill_held_r <= fill_valid && !fill_ready;
    end
    fill_r <= fill;
  end

  // Write wave confirmed only in a slot that an RMW of the history reserved
  logic wave_due;

`ifdef FORMAL
  assign wave_due = i_free.wave_due;
`else
  assign wave_due = i_free.wave_due && u_ingress.slot_rmw_issued;
`endif

  // Flush operation of the walker
  pipe_op_t maint_op;

  always_comb begin
    maint_op           = '0;
    maint_op.kind      = OPK_FLUSH;
    maint_op.req.line  = make_line('0, i_free.maint_set, slice_r);
    maint_op.maint_way = i_free.maint_way;
    maint_op.by_way    = 1'b1;
  end

  // Response credits come back only once taken
  logic                    op_valid;
  pipe_op_t                op;
  logic                    take_credit;
  logic                    rsp_return;
  logic                    rsp_slot_free;
  logic     [CREDIT_W-1:0] credit_out_r;

  assign take_credit = op_valid && op.kind inside {OPK_REQ, OPK_FILL};
`ifdef FORMAL
  assign rsp_return = i_free.rsp_return;
  assign rsp_slot_free = i_free.rsp_slot_free;
`else
  assign rsp_return = i_free.rsp_return && credit_out_r != '0;
  assign rsp_slot_free = i_free.rsp_slot_free && credit_out_r > CREDIT_W'(rsp_return);
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_out_r <= '0;
    end else begin
      credit_out_r <= credit_out_r + CREDIT_W'(take_credit) - CREDIT_W'(rsp_return) -
          CREDIT_W'(rsp_slot_free);
    end
  end

  // Pipeline P0 to P2 of slotted operations, with a free decision at P2. In simulation the class
  // is a known one, only holds the slot has are reported unused, and a flush operation parks
  // keyed to a line of its own set, as the line it found in its way is.
  logic        p1_valid_r;
  wait_idx_t   p1_slot_r;
  line_t       p1_line_r;
  logic        p2_valid_r;
  wait_idx_t   p2_slot_r;
  line_t       p2_line_r;
  p2_outcome_t p2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= op_valid && op.has_slot;
      p2_valid_r <= p1_valid_r;
    end
    p1_slot_r <= op.slot;
    p1_line_r <= op.req.line;
    p2_slot_r <= p1_slot_r;
    p2_line_r <= p1_line_r;
  end

  always_comb begin
    p2 = '0;
    p2.slot = p2_slot_r;
    p2.park = i_free.park;
    p2.wclass = i_free.wclass;
    p2.line = narrowed(i_free.narrow, i_free.park_line, slice_r);
    p2.hold_unused = i_free.hold_unused;
`ifndef FORMAL
    if (i_free.wclass > WAIT_HOLD) begin
      p2.wclass = WAIT_LINE;
    end
    // Every key stays in the operation's own set, which a way hold names
    p2.line[SLICE_W+:SET_W] = line_set(p2_line_r);
    p2.hold_unused = i_free.hold_unused & u_ingress.u_wait.u_hold.token_r[p2_slot_r];
`endif
  end

  // With the narrow bit, a table or miss tracker release names the key of a waiter, so that line
  // waiters wake in simulation
  line_t ctab_free_line;
  line_t mshr_free_line;

  assign ctab_free_line = i_free.narrow ?
      u_ingress.u_wait.key_r[wait_idx_t'(i_free.ctab_free_line)] : i_free.ctab_free_line;
  assign mshr_free_line = i_free.narrow ?
      u_ingress.u_wait.key_r[wait_idx_t'(i_free.mshr_free_line)] : i_free.mshr_free_line;

  set_way_t filled;

  assign filled.valid = i_free.filled_valid;
  assign filled.set   = i_free.filled_set;
  assign filled.way   = i_free.filled_way;

  // DMA offers, held until taken
  logic      dma_rd_valid;
  logic      dma_rd_ready;
  line_t     dma_rd_line;
  rbuf_idx_t dma_rd_slot;
  logic      dma_rd_held_r;
  line_t     dma_rd_line_r;
  rbuf_idx_t dma_rd_slot_r;
  logic      dma_wr_valid;
  logic      dma_wr_ready;
  line_t     dma_wr_line;
  wbuf_idx_t dma_wr_slot;
  logic      dma_wr_full;
  logic      dma_wr_held_r;
  line_t     dma_wr_line_r;
  wbuf_idx_t dma_wr_slot_r;
  logic      dma_wr_full_r;

  assign dma_rd_valid = dma_rd_held_r || i_free.dma_rd_valid;
  assign dma_rd_line = dma_rd_held_r ? dma_rd_line_r : narrowed(
      i_free.narrow, i_free.dma_rd_line, slice_r
  );
  assign dma_rd_slot = dma_rd_held_r ? dma_rd_slot_r : i_free.dma_rd_slot;
  assign dma_wr_valid = dma_wr_held_r || i_free.dma_wr_valid;
  assign dma_wr_line = dma_wr_held_r ? dma_wr_line_r : narrowed(
      i_free.narrow, i_free.dma_wr_line, slice_r
  );
  assign dma_wr_slot = dma_wr_held_r ? dma_wr_slot_r : i_free.dma_wr_slot;
  assign dma_wr_full = dma_wr_held_r ? dma_wr_full_r : i_free.dma_wr_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dma_rd_held_r <= 1'b0;
      dma_wr_held_r <= 1'b0;
    end else begin
      dma_rd_held_r <= dma_rd_valid && !dma_rd_ready;
      dma_wr_held_r <= dma_wr_valid && !dma_wr_ready;
    end
    dma_rd_line_r <= dma_rd_line;
    dma_rd_slot_r <= dma_rd_slot;
    dma_wr_line_r <= dma_wr_line;
    dma_wr_slot_r <= dma_wr_slot;
    dma_wr_full_r <= dma_wr_full;
  end

  // ---------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------
  logic  clnup_ready;
  line_t full_line;
  logic  full_queued;

  assign full_line = narrowed(i_free.narrow, i_free.full_line, slice_r);

  fel_ingress u_ingress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slice_id        (slice_r),
      .i_ready           (i_free.ready),
      .i_dreq_valid      (i_free.dreq_valid),
      .o_dreq_ready      (dreq_ready),
      .i_dreq_flit       (flit),
      .i_l1_class        ('0),
      .i_clnup_valid     (clnup_valid),
      .o_clnup_ready     (clnup_ready),
      .i_clnup_src       (i_free.clnup_src),
      .i_clnup_line      (narrowed(i_free.narrow, i_free.clnup_line, slice_r)),
      .i_full_line       (full_line),
      .o_full_queued     (full_queued),
      .i_fill_valid      (fill_valid),
      .o_fill_ready      (fill_ready),
      .i_fill            (fill),
      .i_maint_valid     (maint_valid),
      .o_maint_ready     (),
      .i_maint_op        (maint_op),
      .i_scrub_valid     (scrub_valid),
      .i_scrub_line      (narrowed(i_free.narrow, i_free.scrub_line, slice_r)),
      .o_scrub_drop      (),
      .i_dma_rd_valid    (dma_rd_valid),
      .o_dma_rd_ready    (dma_rd_ready),
      .i_dma_rd_line     (dma_rd_line),
      .i_dma_rd_slot     (dma_rd_slot),
      .i_dma_wr_valid    (dma_wr_valid),
      .o_dma_wr_ready    (dma_wr_ready),
      .i_dma_wr_line     (dma_wr_line),
      .i_dma_wr_slot     (dma_wr_slot),
      .i_dma_wr_full     (dma_wr_full),
      .i_dma_rd_class    ('0),
      .i_dma_wr_class    ('0),
      .o_op_valid        (op_valid),
      .o_op              (op),
      .i_p2_valid        (p2_valid_r),
      .i_p2              (p2),
      .i_rsp_return      (rsp_return),
      .i_rsp_slot_free   (rsp_slot_free),
      .i_ctab_free_valid (i_free.ctab_free_valid),
      .i_ctab_free_line  (ctab_free_line),
      .i_ctab_free_way   ('0),
      .i_ctab_free_full  (i_free.ctab_free_full),
      .i_mshr_free_valid (i_free.mshr_free_valid),
      .i_mshr_free_line  (mshr_free_line),
      .i_mshr_free_way   ('0),
      .i_wb_free         (i_free.wb_free),
      .i_wpass_done_valid(i_free.wpass_done_valid),
      .i_wpass_done_set  (i_free.wpass_done_set),
      .i_wpass_done_way  ('0),
      .i_filled          (filled),
      .i_wave_due        (wave_due),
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
  // Requests from the port to a wait slot
  // ---------------------------------------------------------------------
  // The harness's own queue of whole requests, head first, against the ingress's queue
  req_t     [REQ_QUEUE_N-1:0] req_queue_r;
  req_t     [REQ_QUEUE_N-1:0] req_queue_nxt;
  logic     [REQ_COUNT_W-1:0] req_count_r;
  logic     [REQ_COUNT_W-1:0] req_count_nxt;
  logic                       req_slotted;
  account_t                   req_in_r;
  account_t                   req_slotted_r;

  assign req_slotted = u_ingress.alloc_valid && u_ingress.new_kind == OPK_REQ;

  always_comb begin
    req_queue_nxt = req_queue_r;
    req_count_nxt = req_count_r;
    if (req_slotted && req_count_r != '0) begin
      for (int unsigned k = 0; k + 1 < REQ_QUEUE_N; k++) begin
        req_queue_nxt[k] = req_queue_r[k+1];
      end
      req_count_nxt = req_count_r - 1'b1;
    end
    if (req_done && req_count_nxt < REQ_COUNT_W'(REQ_QUEUE_N)) begin
      for (int unsigned k = 0; k < REQ_QUEUE_N; k++) begin
        if (req_count_nxt == REQ_COUNT_W'(k)) begin
          req_queue_nxt[k] = done_req;
        end
      end
      req_count_nxt = req_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_count_r   <= '0;
      req_in_r      <= '0;
      req_slotted_r <= '0;
    end else begin
      req_count_r   <= req_count_nxt;
      req_in_r      <= req_in_r + account_t'(req_done);
      req_slotted_r <= req_slotted_r + account_t'(req_slotted);
    end
    req_queue_r <= req_queue_nxt;
  end

  // A request given a slot is the oldest one waiting, and it parks at once or enters P0 with
  // that slot
  logic req_in_order;
  logic req_to_slot;
  logic first_right;
  logic req_queue_right;

  assign req_in_order = !req_slotted || (req_count_r != '0 && u_ingress.new_req == req_queue_r[0]);
  assign req_to_slot = !req_slotted || (u_ingress.slot_free && (u_ingress.alloc_park ||
      (op_valid && op.kind == OPK_REQ && op.has_slot && op.slot == u_ingress.free_slot &&
       op.req == u_ingress.new_req)));
  assign first_right = pending_r == u_ingress.u_request.first_valid_r && (!pending_r ||
      u_ingress.u_request.first_r == expected_request(
      first_flit_r, 1'b0, first_flit_r, slice_r
  ));

  always_comb begin
    req_queue_right = req_count_r <= REQ_COUNT_W'(REQ_QUEUE_N) &&
        req_count_r == u_ingress.u_request.u_dreq_queue.count_r &&
        u_ingress.u_request.u_dreq_queue.tail_r ==
        u_ingress.u_request.u_dreq_queue.head_r + 1'(req_count_r);
    for (int unsigned k = 0; k < REQ_QUEUE_N; k++) begin
      req_queue_right = req_queue_right && (req_count_r <= REQ_COUNT_W'(k) ||
          (req_t'(u_ingress.u_request.u_dreq_queue.store_r[
               u_ingress.u_request.u_dreq_queue.head_r + 1'(k)]) ==
           req_queue_r[k] && request_formed(OPK_REQ, req_queue_r[k])));
    end
  end

  // ---------------------------------------------------------------------
  // DMA offers from the units to a wait slot
  // ---------------------------------------------------------------------
  // Every taken offer is given a slot in the same cycle, as the operation the offer names, and
  // parks at once or enters P0 with that slot. Nothing else is given a slot as a DMA operation.
  logic     dma_rd_take;
  logic     dma_wr_take;
  logic     dma_rd_slotted;
  logic     dma_wr_slotted;
  req_t     dma_expected;
  logic     dma_once;
  logic     dma_to_slot;
  account_t dma_in_r;
  account_t dma_slotted_r;

  assign dma_rd_take    = dma_rd_valid && dma_rd_ready;
  assign dma_wr_take    = dma_wr_valid && dma_wr_ready;
  assign dma_rd_slotted = u_ingress.alloc_valid && u_ingress.new_kind == OPK_DMA_RD;
  assign dma_wr_slotted = u_ingress.alloc_valid && u_ingress.new_kind == OPK_DMA_WR;

  always_comb begin
    dma_expected = '0;
    if (dma_wr_take) begin
      dma_expected.line     = dma_wr_line;
      dma_expected.dma.slot = DMA_SLOT_W'(dma_wr_slot);
      dma_expected.dma.full = dma_wr_full;
    end else begin
      dma_expected.line     = dma_rd_line;
      dma_expected.dma.slot = DMA_SLOT_W'(dma_rd_slot);
    end
    dma_once = dma_rd_take == dma_rd_slotted && dma_wr_take == dma_wr_slotted;
    dma_to_slot = !(dma_rd_take || dma_wr_take) || (u_ingress.new_req == dma_expected &&
        u_ingress.slot_free && (u_ingress.alloc_park || (op_valid && op.has_slot &&
        op.slot == u_ingress.free_slot && op.req == dma_expected &&
        op.kind == (dma_wr_take ? OPK_DMA_WR : OPK_DMA_RD))));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dma_in_r      <= '0;
      dma_slotted_r <= '0;
    end else begin
      dma_in_r      <= dma_in_r + account_t'(dma_rd_take) + account_t'(dma_wr_take);
      dma_slotted_r <= dma_slotted_r + account_t'(dma_rd_slotted) + account_t'(dma_wr_slotted);
    end
  end

  // ---------------------------------------------------------------------
  // Cleanups from the port into P0
  // ---------------------------------------------------------------------
  clnup_t   [CLNUP_QUEUE_N-1:0] clnup_queue_r;
  clnup_t   [CLNUP_QUEUE_N-1:0] clnup_queue_nxt;
  logic     [CLNUP_COUNT_W-1:0] clnup_count_r;
  logic     [CLNUP_COUNT_W-1:0] clnup_count_nxt;
  logic                         clnup_accept;
  clnup_t                       clnup_in;
  logic                         clnup_issued;
  account_t                     clnup_in_r;
  account_t                     clnup_out_r;
  logic                         full_hit;
  logic                         full_queued_r;

  assign clnup_accept  = clnup_valid && clnup_ready;
  assign clnup_in.src  = i_free.clnup_src;
  assign clnup_in.line = narrowed(i_free.narrow, i_free.clnup_line, slice_r);
  assign clnup_issued  = op_valid && op.kind == OPK_CLNUP;

  always_comb begin
    clnup_queue_nxt = clnup_queue_r;
    clnup_count_nxt = clnup_count_r;
    if (clnup_issued && clnup_count_r != '0) begin
      for (int unsigned k = 0; k + 1 < CLNUP_QUEUE_N; k++) begin
        clnup_queue_nxt[k] = clnup_queue_r[k+1];
      end
      clnup_count_nxt = clnup_count_r - 1'b1;
    end
    if (clnup_accept && clnup_count_nxt < CLNUP_COUNT_W'(CLNUP_QUEUE_N)) begin
      for (int unsigned k = 0; k < CLNUP_QUEUE_N; k++) begin
        if (clnup_count_nxt == CLNUP_COUNT_W'(k)) begin
          clnup_queue_nxt[k] = clnup_in;
        end
      end
      clnup_count_nxt = clnup_count_nxt + 1'b1;
    end
    full_hit = 1'b0;
    for (int unsigned k = 0; k < CLNUP_QUEUE_N; k++) begin
      full_hit = full_hit || (CLNUP_COUNT_W'(k) < clnup_count_r &&
                              clnup_queue_r[k].line == full_line);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clnup_count_r <= '0;
      clnup_in_r    <= '0;
      clnup_out_r   <= '0;
      full_queued_r <= 1'b0;
    end else begin
      clnup_count_r <= clnup_count_nxt;
      clnup_in_r    <= clnup_in_r + account_t'(clnup_accept);
      clnup_out_r   <= clnup_out_r + account_t'(clnup_issued);
      full_queued_r <= full_hit;
    end
    clnup_queue_r <= clnup_queue_nxt;
  end

  logic clnup_in_order;
  logic clnup_queue_right;

  assign clnup_in_order = !clnup_issued || (clnup_count_r != '0 &&
      op.clnup_src == clnup_queue_r[0].src && op.req.line == clnup_queue_r[0].line);

  always_comb begin
    clnup_queue_right = clnup_count_r <= CLNUP_COUNT_W'(CLNUP_QUEUE_N) &&
        clnup_count_r == u_ingress.u_clnup_queue.count_r &&
        u_ingress.u_clnup_queue.tail_r == u_ingress.u_clnup_queue.head_r + 2'(clnup_count_r);
    for (int unsigned k = 0; k < CLNUP_QUEUE_N; k++) begin
      clnup_queue_right = clnup_queue_right && (clnup_count_r <= CLNUP_COUNT_W'(k) ||
          clnup_t'(u_ingress.u_clnup_queue.store_r[u_ingress.u_clnup_queue.head_r + 2'(k)]) ==
          clnup_queue_r[k]);
    end
  end

  // ---------------------------------------------------------------------
  // Operations in the form the pipeline proof takes
  // ---------------------------------------------------------------------
  logic              alloc_legal;
  logic              op_formed;
  logic [WAIT_N-1:0] slot_formed;
  logic [WAIT_N-1:0] carried_once;
  logic [WAIT_N-1:0] order_right;
  logic [WAIT_N-1:0] out_sel;

  assign out_sel = u_ingress.u_wait.out_valid_r ? (WAIT_N)'(1) << u_ingress.u_wait.out_r.slot : '0;

  // What the wait buffer proof takes of the ingress
  assign alloc_legal = !u_ingress.alloc_valid || (u_ingress.slot_free &&
      (!u_ingress.alloc_park || (u_ingress.new_ordered && u_ingress.new_follow)) &&
      !(u_ingress.grant_new && u_ingress.grant_replay));

  assign op_formed = !op_valid || (op.has_slot == !(op.kind inside {OPK_FILL, OPK_CLNUP}) &&
      request_formed(
      op.kind, op.req
  ));

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      logic [1:0] carriers;
      // A slot is in flight exactly when P1, P2 or the wait buffer's registered outcome carries it
      carriers = 2'(p1_valid_r && p1_slot_r == wait_idx_t'(i)) +
          2'(p2_valid_r && p2_slot_r == wait_idx_t'(i)) +
          2'(u_ingress.u_wait.out_valid_r && u_ingress.u_wait.out_r.slot == wait_idx_t'(i));
      carried_once[i] = carriers == 2'(u_ingress.u_wait.state_r[i] == SLOT_FLIGHT);
      // Age is a strict order of the used slots, so a replay picks exactly one of them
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
      slot_formed[i] = !u_ingress.u_wait.used[i] ||
          (u_ingress.u_wait.kind_r[i] inside {OPK_REQ, OPK_FLUSH, OPK_SCRUB, OPK_DMA_RD, OPK_DMA_WR} &&
           request_formed(u_ingress.u_wait.kind_r[i], u_ingress.u_wait.req_r[i]));
    end
  end

  // Request classes. The class maps are tied to zero here, so every class the ingress holds for
  // a queued or half-received request is zero, and the class queue holds one entry per queued
  // request but the one pushed in the cycle before.
  logic class_in_step;

  always_comb begin
    class_in_step = $countones(u_ingress.u_request.dreq_occupied) ==
        $countones(u_ingress.u_request.class_occupied) + int'(u_ingress.u_request.class_late_r) &&
        (!((u_ingress.u_request.class_late_r && u_ingress.u_request.class_late_two_r) ||
           (u_ingress.u_request.first_valid_r && !u_ingress.u_request.class_due_r)) ||
         u_ingress.u_request.first_class_r == '0) &&
        u_ingress.u_request.u_class_queue.count_r <= 2'(REQ_QUEUE_N) &&
        u_ingress.u_request.u_class_queue.tail_r ==
        u_ingress.u_request.u_class_queue.head_r + 1'(u_ingress.u_request.u_class_queue.count_r);
    for (int unsigned k = 0; k < REQ_QUEUE_N; k++) begin
      class_in_step = class_in_step &&
          (!u_ingress.u_request.class_occupied[k] || u_ingress.u_request.class_entries[k] == '0) &&
          (req_count_r <= REQ_COUNT_W'(k) || req_queue_r[k].req_class == '0);
    end
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_ingress_req_once :
      assert (req_in_r == req_slotted_r + account_t'(u_ingress.u_request.u_dreq_queue.count_r));
      a_ingress_req_in_order : assert (req_in_order);
      a_ingress_req_to_slot : assert (req_to_slot);
      a_ingress_first_flit : assert (first_right);
      a_ingress_req_queue : assert (req_queue_right);
      a_ingress_clnup_once :
      assert (clnup_in_r == clnup_out_r + account_t'(u_ingress.u_clnup_queue.count_r));
      a_ingress_clnup_in_order : assert (clnup_in_order);
      a_ingress_clnup_queue : assert (clnup_queue_right);
      a_ingress_full_queued : assert (full_queued == full_queued_r);
      a_ingress_alloc_legal : assert (alloc_legal);
      a_ingress_op_formed : assert (op_formed);
      a_ingress_slot_formed : assert (slot_formed == '1);
      a_ingress_carried_once : assert (carried_once == '1);
      a_ingress_out_sel : assert (u_ingress.u_wait.out_sel_r == out_sel);
      a_ingress_age_order : assert (order_right == '1);
      a_ingress_dma_once : assert (dma_once);
      a_ingress_dma_to_slot : assert (dma_to_slot);
      a_ingress_dma_count : assert (dma_in_r == dma_slotted_r);
      a_ingress_class_in_step : assert (class_in_step);
    end
  end

  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_ingress_two_flit_slotted :
      cover (req_slotted && u_ingress.new_req.two && u_ingress.new_req.op == DREQ_WR);
      c_ingress_two_flit_parked :
      cover (req_slotted && u_ingress.alloc_park && u_ingress.new_req.two);
      c_ingress_clnup_issued : cover (clnup_issued && clnup_count_r > 3'd1);
      c_ingress_req_queue_full : cover (u_ingress.u_request.u_dreq_queue.o_full);
      c_ingress_first_flit_behind : cover (pending_r && u_ingress.u_request.u_dreq_queue.o_valid);
      c_ingress_clnup_queue_full : cover (u_ingress.u_clnup_queue.o_full);
      c_ingress_full_queued : cover (full_queued);
      c_ingress_dma_rd_slotted : cover (dma_rd_take && !u_ingress.alloc_park);
      c_ingress_dma_wr_parked : cover (dma_wr_take && u_ingress.alloc_park);
      c_ingress_dma_both_offered : cover (dma_rd_take && dma_wr_valid);
      c_ingress_dma_capped : cover (dma_wr_valid && u_ingress.u_dma_admit.dma_at_cap_r);
    end
  end
`else
  a_ingress_req_once :
  assert property (@(posedge i_clk) disable iff (!checking)
    req_in_r == req_slotted_r + account_t'(u_ingress.u_request.u_dreq_queue.count_r))
  else $error("direct request lost or given a slot twice");

  a_ingress_req_in_order :
  assert property (@(posedge i_clk) disable iff (!checking) req_in_order)
  else $error("request given a slot is not the oldest accepted one as its flits made it");

  a_ingress_req_to_slot :
  assert property (@(posedge i_clk) disable iff (!checking) req_to_slot)
  else $error("request neither parked nor sent into P0 with its slot");

  a_ingress_first_flit :
  assert property (@(posedge i_clk) disable iff (!checking) first_right)
  else $error("first flit of a write lost or changed");

  a_ingress_req_queue :
  assert property (@(posedge i_clk) disable iff (!checking) req_queue_right)
  else $error("request queue apart from the requests accepted and not yet slotted");

  a_ingress_clnup_once :
  assert property (@(posedge i_clk) disable iff (!checking)
    clnup_in_r == clnup_out_r + account_t'(u_ingress.u_clnup_queue.count_r))
  else $error("cleanup lost or sent into P0 twice");

  a_ingress_clnup_in_order :
  assert property (@(posedge i_clk) disable iff (!checking) clnup_in_order)
  else $error("cleanup in P0 is not the oldest accepted one");

  a_ingress_clnup_queue :
  assert property (@(posedge i_clk) disable iff (!checking) clnup_queue_right)
  else $error("cleanup queue apart from the cleanups accepted and not yet issued");

  a_ingress_full_queued :
  assert property (@(posedge i_clk) disable iff (!checking) full_queued == full_queued_r)
  else $error("FULL_INVAL line's queued cleanup misreported");

  a_ingress_alloc_legal :
  assert property (@(posedge i_clk) disable iff (!checking) alloc_legal)
  else $error("wait slot given while none is free, or a park outside a chain");

  a_ingress_op_formed :
  assert property (@(posedge i_clk) disable iff (!checking) op_formed)
  else $error("operation into P0 not in the form the pipeline takes");

  a_ingress_slot_formed :
  assert property (@(posedge i_clk) disable iff (!checking) slot_formed == '1)
  else $error("wait slot holds an operation not in the form the pipeline takes");

  a_ingress_out_sel :
  assert property (@(posedge i_clk) disable iff (!checking) u_ingress.u_wait.out_sel_r == out_sel)
  else $error("one-hot outcome slot differs from the outcome");

  a_ingress_carried_once :
  assert property (@(posedge i_clk) disable iff (!checking) carried_once == '1)
  else $error("slot in flight without exactly one pipeline stage carrying it");

  a_ingress_age_order :
  assert property (@(posedge i_clk) disable iff (!checking) order_right == '1)
  else $error("age matrix is not a strict order of the used slots");

  a_ingress_dma_once :
  assert property (@(posedge i_clk) disable iff (!checking) dma_once)
  else $error("DMA offer taken without a slot, or a DMA slot given without an offer");

  a_ingress_dma_to_slot :
  assert property (@(posedge i_clk) disable iff (!checking) dma_to_slot)
  else $error("DMA offer neither parked nor sent into P0 with its slot, or changed");

  a_ingress_dma_count :
  assert property (@(posedge i_clk) disable iff (!checking) dma_in_r == dma_slotted_r)
  else $error("DMA offers taken and DMA slots given differ");

  a_ingress_class_in_step :
  assert property (@(posedge i_clk) disable iff (!checking) class_in_step)
  else $error("request classes out of step with the request queue");
`endif

endmodule
