// Unit proof harness of the DMA write side
//
// The AXI master, the ingress and the data unit are free apart from the rules they keep in the
// slice, which are assumptions here. The harness keeps its own record of every write buffer slot
// from the AW handshake to its release, judged by the interface's rules, and checks the unit's
// B channel, offers and slot life against it.
module fel_dma_wr_formal
  import fel_pkg::*;
  import fel_formal_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input slice_t                   i_slice_id,
    input logic                     i_ready,
    input logic                     i_awvalid,
    input logic      [DMA_ID_W-1:0] i_awid,
    input addr_t                    i_awaddr,
    input logic      [         7:0] i_awlen,
    input logic      [         2:0] i_awsize,
    input logic      [         1:0] i_awburst,
    input logic                     i_wvalid,
    input be_t                      i_wstrb,
    input logic                     i_bready,
    input logic                     i_op_ready,
    input logic      [   BEATS-1:0] i_wbuf_re,
    input wbuf_idx_t [   BEATS-1:0] i_wbuf_slot,
    input logic                     i_done_valid,
    input wbuf_idx_t                i_done_slot,
    input logic                     i_done_b_now,
    input logic                     i_ctab_b_valid,
    input wbuf_idx_t                i_ctab_b_slot
);

  localparam int unsigned SLOTS = DMA_WBUF_N;
  localparam int unsigned LAST_READ = 5;

  typedef logic [SLOTS-1:0] slot_mask_t;
  typedef logic [DMA_ID_W-1:0] dma_id_t;
  typedef logic [2:0] read_count_t;

  // Reset in the first cycle
  logic checking;

  fel_formal_reset_start u_reset_start (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_checking(checking)
  );

  // ---------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------
  logic               awready;
  logic               wready;
  logic               bvalid;
  dma_id_t            bid;
  logic         [1:0] bresp;
  logic               op_valid;
  wbuf_idx_t          op_slot;
  dma_wr_done_t       done;

  assign done.valid = i_done_valid;
  assign done.slot  = i_done_slot;
  assign done.b_now = i_done_b_now;

  fel_dma_wr u_dma_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slice_id    (i_slice_id),
      .i_ready       (i_ready),
      .i_dma_awvalid (i_awvalid),
      .o_dma_awready (awready),
      .i_dma_awid    (i_awid),
      .i_dma_awaddr  (i_awaddr),
      .i_dma_awlen   (i_awlen),
      .i_dma_awsize  (i_awsize),
      .i_dma_awburst (i_awburst),
      .i_dma_wvalid  (i_wvalid),
      .o_dma_wready  (wready),
      .i_dma_wdata   ('0),
      .i_dma_wstrb   (i_wstrb),
      .o_dma_bvalid  (bvalid),
      .i_dma_bready  (i_bready),
      .o_dma_bid     (bid),
      .o_dma_bresp   (bresp),
      .o_op_valid    (op_valid),
      .i_op_ready    (i_op_ready),
      .o_op_line     (),
      .o_op_slot     (op_slot),
      .o_op_full     (),
      .i_wbuf_re     (i_wbuf_re),
      .i_wbuf_slot   (i_wbuf_slot),
      .o_wbuf_data   (),
      .o_wbuf_be     (),
      .i_done        (done),
      .i_ctab_b_valid(i_ctab_b_valid),
      .i_ctab_b_slot (i_ctab_b_slot),
      .o_err_valid   (),
      .o_err_addr    (),
      .o_err_id      (),
      .o_err_slverr  (),
      .o_idle        ()
  );

  // ---------------------------------------------------------------------
  // Record of the slots
  // ---------------------------------------------------------------------
  // A slot is used from its AW until its B has been taken and the data unit's read window is
  // over. A refused write counts as complete from its AW, because it changes nothing, and its
  // place among the Bs of its AWID is checked by its response.
  slot_mask_t                   used_r;
  slot_mask_t                   refused_r;
  slot_mask_t                   filled_r;
  slot_mask_t                   taken_r;
  slot_mask_t                   reported_r;
  slot_mask_t                   owed_r;
  slot_mask_t                   done_r;
  slot_mask_t                   b_taken_r;
  slot_mask_t  [SLOTS-1:0]      older_r;
  dma_id_t     [SLOTS-1:0]      id_r;
  logic        [SLOTS-1:0][1:0] resp_r;
  logic        [SLOTS-1:0][7:0] left_r;
  read_count_t [SLOTS-1:0]      reads_r;

  slot_mask_t                   used_nxt;
  slot_mask_t                   b_taken_nxt;
  read_count_t [SLOTS-1:0]      reads_nxt;
  slot_mask_t                   window;
  slot_mask_t                   window_nxt;

  logic                         aw_take;
  wbuf_idx_t                    alloc_slot;
  logic        [      1:0]      aw_resp;
  logic                         w_take;
  slot_mask_t                   w_waiting;
  logic                         w_owned;
  wbuf_idx_t                    w_owner;
  logic                         op_take;
  logic                         b_take;
  slot_mask_t                   b_waiting;
  logic                         b_owned;
  wbuf_idx_t                    b_owner;

  assign aw_take    = i_awvalid && awready;
  assign alloc_slot = u_dma_wr.alloc_slot_r;
  assign aw_resp    = dma_burst_resp(i_slice_id, i_awaddr, i_awlen, i_awsize, i_awburst);
  assign w_take     = i_wvalid && wready;
  assign op_take    = op_valid && i_op_ready;
  assign b_take     = bvalid && i_bready;

  function automatic slot_mask_t same_id(dma_id_t [SLOTS-1:0] ids, dma_id_t id);
    slot_mask_t mask;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      mask[slot] = ids[slot] == id;
    end
    return mask;
  endfunction

  // W beats belong to the oldest write whose beats are not all in, B to the oldest unanswered
  // write of its AWID
  always_comb begin
    w_waiting = used_r & ~filled_r;
    b_waiting = used_r & ~b_taken_r & same_id(id_r, bid);
    w_owned   = 1'b0;
    w_owner   = '0;
    b_owned   = 1'b0;
    b_owner   = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (w_waiting[slot] && (older_r[slot] & w_waiting) == '0) begin
        w_owned = 1'b1;
        w_owner = wbuf_idx_t'(slot);
      end
      if (b_waiting[slot] && (older_r[slot] & b_waiting) == '0) begin
        b_owned = 1'b1;
        b_owner = wbuf_idx_t'(slot);
      end
    end
  end

  // The read window runs from the offer's handshake to five cycles after the P3 report
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      window[slot] = taken_r[slot] && (!reported_r[slot] || reads_r[slot] != '0);
      if (i_done_valid && i_done_slot == wbuf_idx_t'(slot)) begin
        reads_nxt[slot] = read_count_t'(LAST_READ);
      end else if (reads_r[slot] != '0) begin
        reads_nxt[slot] = reads_r[slot] - 1'b1;
      end else begin
        reads_nxt[slot] = '0;
      end
      window_nxt[slot] = (taken_r[slot] || (op_take && op_slot == wbuf_idx_t'(slot))) &&
          ((!reported_r[slot] && !(i_done_valid && i_done_slot == wbuf_idx_t'(slot))) ||
           reads_nxt[slot] != '0);
    end
    b_taken_nxt = b_taken_r;
    if (b_take && b_owned) begin
      b_taken_nxt[b_owner] = 1'b1;
    end
    used_nxt = used_r & ~(b_taken_nxt & ~window_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r     <= '0;
      filled_r   <= '0;
      taken_r    <= '0;
      reported_r <= '0;
      owed_r     <= '0;
      done_r     <= '0;
      b_taken_r  <= '0;
      reads_r    <= '0;
      older_r    <= '0;
    end else begin
      used_r    <= used_nxt;
      b_taken_r <= b_taken_nxt & used_nxt;
      reads_r   <= reads_nxt;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (!used_nxt[slot]) begin
          filled_r[slot]   <= 1'b0;
          taken_r[slot]    <= 1'b0;
          reported_r[slot] <= 1'b0;
          owed_r[slot]     <= 1'b0;
          done_r[slot]     <= 1'b0;
        end
      end
      if (w_take && w_owned && left_r[w_owner] == '0) begin
        filled_r[w_owner] <= 1'b1;
      end
      if (op_take) begin
        taken_r[op_slot] <= 1'b1;
      end
      if (i_done_valid) begin
        reported_r[i_done_slot] <= 1'b1;
        owed_r[i_done_slot]     <= !i_done_b_now;
        done_r[i_done_slot]     <= i_done_b_now;
      end
      if (i_ctab_b_valid) begin
        owed_r[i_ctab_b_slot] <= 1'b0;
        done_r[i_ctab_b_slot] <= 1'b1;
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        older_r[slot] <= older_r[slot] & used_nxt;
      end
      if (aw_take) begin
        older_r[alloc_slot]    <= used_nxt;
        used_r[alloc_slot]     <= 1'b1;
        filled_r[alloc_slot]   <= 1'b0;
        taken_r[alloc_slot]    <= 1'b0;
        reported_r[alloc_slot] <= 1'b0;
        owed_r[alloc_slot]     <= 1'b0;
        done_r[alloc_slot]     <= aw_resp != 2'b00;
        b_taken_r[alloc_slot]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_take && w_owned) begin
      left_r[w_owner] <= left_r[w_owner] - 8'd1;
    end
    if (aw_take) begin
      id_r[alloc_slot]      <= i_awid;
      resp_r[alloc_slot]    <= aw_resp;
      refused_r[alloc_slot] <= aw_resp != 2'b00;
      left_r[alloc_slot]    <= i_awlen;
    end
  end

  // ---------------------------------------------------------------------
  // The environment's rules
  // ---------------------------------------------------------------------
  // AW and W keep valid and payload until taken. The array clear ends once after reset and
  // the slice id is a strap.
  logic                  awvalid_r;
  logic                  awready_r;
  logic   [DMA_ID_W-1:0] awid_r;
  addr_t                 awaddr_r;
  logic   [         7:0] awlen_r;
  logic   [         2:0] awsize_r;
  logic   [         1:0] awburst_r;
  logic                  wvalid_r;
  logic                  wready_r;
  be_t                   wstrb_r;
  logic                  ready_r;
  slice_t                slice_r;

  always_ff @(posedge i_clk) begin
    awvalid_r <= i_rst_n && i_awvalid;
    awready_r <= awready;
    awid_r    <= i_awid;
    awaddr_r  <= i_awaddr;
    awlen_r   <= i_awlen;
    awsize_r  <= i_awsize;
    awburst_r <= i_awburst;
    wvalid_r  <= i_rst_n && i_wvalid;
    wready_r  <= wready;
    wstrb_r   <= i_wstrb;
    ready_r   <= i_rst_n && i_ready;
    slice_r   <= i_slice_id;
  end

  // P3 reports a write that the ingress took in an earlier cycle, once, and the coherence table
  // sends the B of a reported write whose B it holds, once
  logic aw_held;
  logic w_held;
  logic ready_held;
  logic done_legal;
  logic ctab_legal;

  assign aw_held = !(awvalid_r && !awready_r) || (i_awvalid && i_awid == awid_r &&
      i_awaddr == awaddr_r && i_awlen == awlen_r && i_awsize == awsize_r &&
      i_awburst == awburst_r);
  assign w_held = !(wvalid_r && !wready_r) || (i_wvalid && i_wstrb == wstrb_r);
  assign ready_held = !ready_r || i_ready;
  assign done_legal = !i_done_valid || (taken_r[i_done_slot] && !reported_r[i_done_slot]);
  assign ctab_legal = !i_ctab_b_valid || owed_r[i_ctab_b_slot];

`ifdef FORMAL
  always_comb begin
    if (checking) begin
      assume (aw_held);
      assume (w_held);
      assume (ready_held);
      assume (i_slice_id == slice_r);
      assume (done_legal);
      assume (ctab_legal);
    end
  end
`endif

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
  // A B names the oldest unanswered write of its AWID, which has completed, with that write's
  // response
  logic b_expected;
  logic offer_ordered;
  logic alloc_free;
  logic slots_kept;

  assign b_expected = !bvalid || (b_owned && done_r[b_owner] && bresp == resp_r[b_owner]);

  // An offer is of a write with all its beats in, not yet taken and not refused, whose earlier
  // writes of its AWID have all completed
  assign offer_ordered = !op_valid || (used_r[op_slot] && filled_r[op_slot] &&
      !taken_r[op_slot] && !refused_r[op_slot] &&
      (older_r[op_slot] & used_r & same_id(
      id_r, id_r[op_slot]
  ) & ~done_r) == '0);

  // A slot is free exactly when the record has released it
  assign alloc_free = !aw_take || !used_r[alloc_slot];
  assign slots_kept = u_dma_wr.free_r == ~used_r;

  // An offer stays, unchanged, until the ingress takes it
  logic offer_stall_r;
  line_t offer_line_r;
  wbuf_idx_t offer_slot_r;
  logic offer_held;

  always_ff @(posedge i_clk) begin
    offer_stall_r <= i_rst_n && op_valid && !i_op_ready;
    offer_line_r  <= u_dma_wr.o_op_line;
    offer_slot_r  <= op_slot;
  end

  assign offer_held = !offer_stall_r ||
      (op_valid && op_slot == offer_slot_r && u_dma_wr.o_op_line == offer_line_r);

  // ---------------------------------------------------------------------
  // Strengthening invariants
  // ---------------------------------------------------------------------
  logic inv_fields;
  logic inv_flags;
  logic inv_age;
  logic inv_w_queue;
  logic inv_b_queue;
  logic inv_offer;

  always_comb begin
    inv_fields = 1'b1;
    inv_flags  = 1'b1;
    inv_age    = 1'b1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (used_r[slot]) begin
        inv_fields = inv_fields && u_dma_wr.id_r[slot] == id_r[slot] &&
            u_dma_wr.refused_r[slot] == refused_r[slot] &&
            (!refused_r[slot] || u_dma_wr.slverr_r[slot] == (resp_r[slot] == 2'b10)) &&
            refused_r[slot] == (resp_r[slot] != 2'b00) && resp_r[slot] != 2'b01 &&
            (filled_r[slot] || u_dma_wr.left_r[slot] == left_r[slot]);
        inv_flags = inv_flags && u_dma_wr.filled_r[slot] == filled_r[slot] &&
            u_dma_wr.reported_r[slot] == reported_r[slot] &&
            u_dma_wr.b_taken_r[slot] == b_taken_r[slot] &&
            u_dma_wr.hold_r[slot] == reads_r[slot] &&
            (!taken_r[slot] || filled_r[slot]) && (!u_dma_wr.issued_r[slot] || filled_r[slot]) && (!reported_r[slot] || taken_r[slot]) &&
            (!owed_r[slot] || reported_r[slot] && !done_r[slot]) &&
            (!b_taken_r[slot] || done_r[slot]);
        if (refused_r[slot]) begin
          inv_flags = inv_flags && done_r[slot] && !taken_r[slot] && !reported_r[slot] &&
              u_dma_wr.issued_r[slot] == u_dma_wr.done_r[slot];
        end else begin
          inv_flags = inv_flags && u_dma_wr.done_r[slot] == done_r[slot] &&
              (!done_r[slot] || reported_r[slot]) &&
              u_dma_wr.issued_r[slot] == (taken_r[slot] || (op_valid && op_slot == wbuf_idx_t'(slot)));
        end
      end else begin
        inv_flags = inv_flags && reads_r[slot] == '0 && u_dma_wr.hold_r[slot] == '0 &&
            !filled_r[slot] && !taken_r[slot] && !reported_r[slot] && !owed_r[slot] &&
            !done_r[slot] && !b_taken_r[slot];
      end
      inv_flags = inv_flags && (reads_r[slot] <= read_count_t'(LAST_READ)) &&
          (reads_r[slot] == '0 || reported_r[slot]);
      inv_age = inv_age && !older_r[slot][slot] && (older_r[slot] & ~used_r) == '0 &&
          !u_dma_wr.older_r[slot][slot];
      for (int unsigned other = 0; other < SLOTS; other++) begin
        if (other != slot && used_r[slot] && used_r[other]) begin
          inv_age = inv_age && older_r[slot][other] != older_r[other][slot] &&
              u_dma_wr.older_r[slot][other] == older_r[slot][other] &&
              u_dma_wr.after_r[slot][other] == (older_r[slot][other] &&
              id_r[slot] == id_r[other] && !u_dma_wr.done_r[other]);
          // Writes of one AWID complete in AW order
          if (older_r[slot][other] && id_r[slot] == id_r[other]) begin
            inv_age = inv_age && (!u_dma_wr.done_r[slot] || u_dma_wr.done_r[other]) &&
                (!u_dma_wr.issued_r[slot] || u_dma_wr.done_r[other]) &&
                (!b_taken_r[slot] || b_taken_r[other]);
          end
        end
        if (!used_r[other] && used_r[slot]) begin
          inv_age = inv_age && !u_dma_wr.after_r[slot][other];
        end
      end
    end
  end

  // The W order queue holds the unfilled slots in AW order from its head
  always_comb begin
    int unsigned waiting;
    int unsigned rank;
    waiting = 0;
    inv_w_queue = 1'b1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (w_waiting[slot]) begin
        rank = $countones(older_r[slot] & w_waiting);
        waiting++;
        inv_w_queue = inv_w_queue &&
            u_dma_wr.wq_slot_r[(32'(u_dma_wr.wq_head_r) + rank) % SLOTS] == wbuf_idx_t'(slot);
      end
    end
    inv_w_queue = inv_w_queue && 32'(u_dma_wr.wq_count_r) == waiting &&
        32'(u_dma_wr.wq_tail_r) == (32'(u_dma_wr.wq_head_r) + waiting) % SLOTS &&
        32'(u_dma_wr.wq_head_r) < SLOTS && 32'(u_dma_wr.wq_tail_r) < SLOTS &&
        (!u_dma_wr.wready_r || waiting != 0);
  end

  // The B queue holds, from its head, every completed write not yet answered, once, with its
  // AWID and response, and the writes of one AWID in AW order
  always_comb begin
    slot_mask_t  queued;
    slot_mask_t  seen;
    int unsigned count;
    int unsigned index;
    wbuf_idx_t   slot;
    count = 32'(u_dma_wr.bq_count_r);
    queued = used_r & u_dma_wr.done_r & ~b_taken_r;
    seen = '0;
    inv_b_queue = count == $countones(queued) && 32'(u_dma_wr.bq_head_r) < SLOTS &&
        32'(u_dma_wr.bq_tail_r) == (32'(u_dma_wr.bq_head_r) + count) % SLOTS &&
        (!u_dma_wr.bvalid_r || count != 0);
    for (int unsigned position = 0; position < SLOTS; position++) begin
      if (position < count) begin
        index = (32'(u_dma_wr.bq_head_r) + position) % SLOTS;
        slot = u_dma_wr.bq_slot_r[index];
        inv_b_queue = inv_b_queue && queued[slot] && !seen[slot] &&
            u_dma_wr.bq_id_r[index] == id_r[slot] && u_dma_wr.bq_resp_r[index] == resp_r[slot] &&
            (seen & same_id(id_r, id_r[slot]) & ~older_r[slot]) == '0;
        seen[slot] = 1'b1;
      end
    end
  end

  // The offer register and the AW side
  assign inv_offer = (!op_valid || u_dma_wr.issued_r[op_slot]) &&
      u_dma_wr.awready_r == (u_dma_wr.free_r != '0) &&
      (!u_dma_wr.awready_r || u_dma_wr.free_r[u_dma_wr.alloc_slot_r]);

  // Writes whose B the coherence table sent, for a cover point
  slot_mask_t table_b_r;

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      table_b_r[alloc_slot] <= 1'b0;
    end
    if (i_ctab_b_valid) begin
      table_b_r[i_ctab_b_slot] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Proof
  // ---------------------------------------------------------------------
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_dma_wr_b_expected : assert (b_expected);
      a_dma_wr_offer_ordered : assert (offer_ordered);
      a_dma_wr_alloc_free : assert (alloc_free);
      a_dma_wr_offer_held : assert (offer_held);
      a_dma_wr_slots_kept : assert (slots_kept);
      a_dma_wr_inv_fields : assert (inv_fields);
      a_dma_wr_inv_flags : assert (inv_flags);
      a_dma_wr_inv_age : assert (inv_age);
      a_dma_wr_inv_w_queue : assert (inv_w_queue);
      a_dma_wr_inv_b_queue : assert (inv_b_queue);
      a_dma_wr_inv_offer : assert (inv_offer);
    end
  end

  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_dma_wr_b_after_ctab : cover (b_take && b_owned && table_b_r[b_owner]);
      c_dma_wr_two_ids :
      cover (op_valid && used_r == '1 && id_r[0] != id_r[1] && !refused_r[0]
                                && !refused_r[1] && taken_r != '0);
      c_dma_wr_refused_b : cover (b_take && bresp != 2'b00 && used_r == '1);
      c_dma_wr_same_id_wait :
      cover (used_r == '1 && id_r[0] == id_r[1] && filled_r == '1 && !op_valid && taken_r != '0);
      c_dma_wr_held_after_b : cover (!used_nxt[0] && used_r[0] && b_taken_r[0] && reported_r[0]);
    end
  end
`endif

endmodule
