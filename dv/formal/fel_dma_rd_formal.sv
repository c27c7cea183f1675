// Unit proof harness of the DMA read side
//
// The AXI master, the ingress and the data unit are free apart from the rules they keep in the
// slice, which are assumptions here. The harness keeps its own record of every read buffer slot
// from the AR handshake to the last R beat, judged by the interface's burst rules, and checks
// each R beat, the offers and the slot life against it. Read data is zero, because no property
// looks at it.
module fel_dma_rd_formal
  import fel_pkg::*;
  import fel_formal_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input slice_t                    i_slice_id,
    input logic                      i_ready,
    input logic                      i_arvalid,
    input logic       [DMA_ID_W-1:0] i_arid,
    input addr_t                     i_araddr,
    input logic       [         7:0] i_arlen,
    input logic       [         2:0] i_arsize,
    input logic       [         1:0] i_arburst,
    input logic                      i_rready,
    input logic                      i_op_ready,
    input logic       [   BEATS-1:0] i_rbuf_we,
    input rbuf_mask_t [   BEATS-1:0] i_rbuf_rows,
    input poison_t    [   BEATS-1:0] i_rbuf_poison
);

  localparam int unsigned SLOTS = DMA_RBUF_N;
  localparam int unsigned ID_N = 2 ** DMA_ID_W;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef logic [DMA_ID_W-1:0] dma_id_t;
  typedef logic [8:0] beat_count_t;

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
  logic            arready;
  logic            rvalid;
  dma_id_t         rid;
  logic      [1:0] rresp;
  logic            rlast;
  logic            op_valid;
  rbuf_idx_t       op_slot;

  fel_dma_rd u_dma_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slice_id   (i_slice_id),
      .i_ready      (i_ready),
      .i_dma_arvalid(i_arvalid),
      .o_dma_arready(arready),
      .i_dma_arid   (i_arid),
      .i_dma_araddr (i_araddr),
      .i_dma_arlen  (i_arlen),
      .i_dma_arsize (i_arsize),
      .i_dma_arburst(i_arburst),
      .o_dma_rvalid (rvalid),
      .i_dma_rready (i_rready),
      .o_dma_rid    (rid),
      .o_dma_rdata  (),
      .o_dma_rresp  (rresp),
      .o_dma_rlast  (rlast),
      .o_op_valid   (op_valid),
      .i_op_ready   (i_op_ready),
      .o_op_line    (),
      .o_op_slot    (op_slot),
      .i_rbuf_we    (i_rbuf_we),
      .i_rbuf_rows  (i_rbuf_rows),
      .i_rbuf_data  ('0),
      .i_rbuf_poison(i_rbuf_poison),
      .o_err_valid  (),
      .o_err_addr   (),
      .o_err_id     (),
      .o_err_slverr (),
      .o_idle       ()
  );

  // ---------------------------------------------------------------------
  // Record of the slots
  // ---------------------------------------------------------------------
  // A slot is used from its AR to its last R beat. Sent counts the beats that left at R.
  rbuf_mask_t                        used_r;
  rbuf_mask_t                        refused_r;
  rbuf_mask_t                        taken_r;
  rbuf_mask_t [SLOTS-1:0]            older_r;
  logic       [SLOTS-1:0][BEATS-1:0] banks_r;
  dma_id_t    [SLOTS-1:0]            id_r;
  logic       [SLOTS-1:0][      7:0] len_r;
  logic       [SLOTS-1:0][      1:0] resp_r;
  logic       [SLOTS-1:0][      7:0] sent_r;

  rbuf_mask_t                        used_nxt;
  logic                              ar_take;
  rbuf_idx_t                         alloc_slot;
  logic       [      1:0]            ar_resp;
  logic                              op_take;
  logic                              r_take;
  rbuf_mask_t                        r_waiting;
  logic                              r_owned;
  rbuf_idx_t                         r_owner;
  logic                              r_final;

  assign ar_take    = i_arvalid && arready;
  assign alloc_slot = u_dma_rd.alloc_slot;
  assign ar_resp    = dma_burst_resp(i_slice_id, i_araddr, i_arlen, i_arsize, i_arburst);
  assign op_take    = op_valid && i_op_ready;
  assign r_take     = rvalid && i_rready;

  function automatic rbuf_mask_t same_id(dma_id_t [SLOTS-1:0] ids, dma_id_t id);
    rbuf_mask_t mask;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      mask[slot] = ids[slot] == id;
    end
    return mask;
  endfunction

  // An R beat belongs to the oldest read of its ARID
  always_comb begin
    r_waiting = used_r & same_id(id_r, rid);
    r_owned   = 1'b0;
    r_owner   = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (r_waiting[slot] && (older_r[slot] & r_waiting) == '0) begin
        r_owned = 1'b1;
        r_owner = rbuf_idx_t'(slot);
      end
    end
    r_final  = r_take && r_owned && sent_r[r_owner] == len_r[r_owner];
    used_nxt = used_r;
    if (r_final) begin
      used_nxt[r_owner] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r  <= '0;
      older_r <= '0;
    end else begin
      used_r <= used_nxt;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        older_r[slot] <= older_r[slot] & used_nxt;
      end
      if (ar_take) begin
        used_r[alloc_slot]  <= 1'b1;
        older_r[alloc_slot] <= used_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_take) begin
      taken_r[op_slot] <= 1'b1;
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        if (i_rbuf_we[bank] && i_rbuf_rows[bank][slot]) begin
          banks_r[slot][bank] <= 1'b1;
        end
      end
    end
    if (r_take && r_owned) begin
      sent_r[r_owner] <= sent_r[r_owner] + 8'd1;
    end
    if (ar_take) begin
      id_r[alloc_slot]      <= i_arid;
      len_r[alloc_slot]     <= i_arlen;
      resp_r[alloc_slot]    <= ar_resp;
      refused_r[alloc_slot] <= ar_resp != RESP_OKAY;
      taken_r[alloc_slot]   <= 1'b0;
      banks_r[alloc_slot]   <= '0;
      sent_r[alloc_slot]    <= '0;
    end
  end

  // ---------------------------------------------------------------------
  // The environment's rules
  // ---------------------------------------------------------------------
  // AR keeps valid and payload until taken. The array clear ends once after reset and the slice
  // id is a strap. The data unit writes each bank of a slot once, after the ingress took the
  // slot's offer.
  logic                  arvalid_r;
  logic                  arready_r;
  logic   [DMA_ID_W-1:0] arid_r;
  addr_t                 araddr_r;
  logic   [         7:0] arlen_r;
  logic   [         2:0] arsize_r;
  logic   [         1:0] arburst_r;
  logic                  ready_r;
  slice_t                slice_r;

  always_ff @(posedge i_clk) begin
    arvalid_r <= i_rst_n && i_arvalid;
    arready_r <= arready;
    arid_r    <= i_arid;
    araddr_r  <= i_araddr;
    arlen_r   <= i_arlen;
    arsize_r  <= i_arsize;
    arburst_r <= i_arburst;
    ready_r   <= i_rst_n && i_ready;
    slice_r   <= i_slice_id;
  end

  logic ar_held;
  logic ready_held;
  logic writes_legal;

  assign ar_held = !(arvalid_r && !arready_r) || (i_arvalid && i_arid == arid_r &&
      i_araddr == araddr_r && i_arlen == arlen_r && i_arsize == arsize_r &&
      i_arburst == arburst_r);
  assign ready_held = !ready_r || i_ready;

  always_comb begin
    writes_legal = 1'b1;
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (i_rbuf_we[bank] && i_rbuf_rows[bank][slot]) begin
          writes_legal = writes_legal && used_r[slot] && taken_r[slot] && !banks_r[slot][bank];
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (checking) begin
      assume (ar_held);
      assume (ready_held);
      assume (i_slice_id == slice_r);
      assume (writes_legal);
    end
  end
`endif

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
  // An R beat is the next beat of the oldest read of its ARID, with RLAST on the last beat alone.
  // A refused read carries its error on every beat, and an accepted one OKAY or SLVERR, once its
  // whole line is in. While a burst is part way out, no other burst's beat is sent.
  logic       beat_expected;
  logic       no_interleave;
  logic       offer_legal;
  logic       alloc_free;
  logic       slots_kept;
  rbuf_mask_t part_sent;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      part_sent[slot] = used_r[slot] && sent_r[slot] != '0;
    end
  end

  assign beat_expected = !rvalid || (r_owned && rlast == (sent_r[r_owner] == len_r[r_owner]) &&
      (refused_r[r_owner] ? rresp == resp_r[r_owner] :
       (rresp inside {RESP_OKAY, RESP_SLVERR}) && banks_r[r_owner] == '1));
  assign no_interleave = !rvalid || (part_sent & ~(rbuf_mask_t'(1) << r_owner)) == '0;
  assign offer_legal = !op_valid || (used_r[op_slot] && !refused_r[op_slot] && !taken_r[op_slot]);
  assign alloc_free = !ar_take || !used_r[alloc_slot];
  assign slots_kept = u_dma_rd.used_r == used_r;

  // An offer stays, unchanged, until the ingress takes it
  logic offer_stall_r;
  line_t offer_line_r;
  rbuf_idx_t offer_slot_r;
  logic offer_held;

  always_ff @(posedge i_clk) begin
    offer_stall_r <= i_rst_n && op_valid && !i_op_ready;
    offer_line_r  <= u_dma_rd.o_op_line;
    offer_slot_r  <= op_slot;
  end

  assign offer_held = !offer_stall_r ||
      (op_valid && op_slot == offer_slot_r && u_dma_rd.o_op_line == offer_line_r);

  // ---------------------------------------------------------------------
  // Strengthening invariants
  // ---------------------------------------------------------------------
  logic                                   inv_fields;
  logic                                   inv_age;
  logic                                   inv_chain;
  logic                                   inv_beats;
  logic                                   inv_queue;
  logic        [SLOTS-1:0][$clog2(3)-1:0] queued;
  beat_count_t [SLOTS-1:0]                pushed;

  always_comb begin
    inv_fields = 1'b1;
    inv_age    = 1'b1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (used_r[slot]) begin
        inv_fields = inv_fields && u_dma_rd.id_r[slot] == id_r[slot] &&
            u_dma_rd.len_r[slot] == len_r[slot] &&
            u_dma_rd.refused_r[slot] == refused_r[slot] &&
            refused_r[slot] == (resp_r[slot] != RESP_OKAY) && resp_r[slot] != 2'b01 &&
            (!refused_r[slot] || u_dma_rd.slverr_r[slot] == (resp_r[slot] == RESP_SLVERR)) &&
            u_dma_rd.banks_r[slot] == (refused_r[slot] ? '1 : banks_r[slot]) &&
            (banks_r[slot] == '0 || taken_r[slot]) &&
            (!taken_r[slot] || !refused_r[slot]) &&
            u_dma_rd.offered_r[slot] == (taken_r[slot] || (op_valid && op_slot == rbuf_idx_t'(slot)));
      end else begin
        inv_fields = inv_fields && !u_dma_rd.offered_r[slot] && !u_dma_rd.started_r[slot] &&
            !u_dma_rd.pred_valid_r[slot];
      end
      inv_age = inv_age && !older_r[slot][slot] && (older_r[slot] & ~used_r) == '0;
      for (int unsigned other = 0; other < SLOTS; other++) begin
        if (other != slot && used_r[slot] && used_r[other]) begin
          inv_age = inv_age && older_r[slot][other] != older_r[other][slot] &&
              u_dma_rd.older_than[slot][other] == older_r[slot][other];
        end
      end
    end
  end

  // Each unstarted read waits on the youngest older read of its ARID while that one has not
  // started, and the tail of an ARID is its youngest read while that one has not started
  always_comb begin
    rbuf_mask_t earlier;
    rbuf_mask_t unstarted;
    inv_chain = 1'b1;
    unstarted = used_r & ~u_dma_rd.started_r;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (used_r[slot]) begin
        earlier = older_r[slot] & used_r & same_id(id_r, id_r[slot]);
        if (u_dma_rd.pred_valid_r[slot]) begin
          inv_chain = inv_chain && earlier[u_dma_rd.pred_r[slot]] &&
              unstarted[u_dma_rd.pred_r[slot]] &&
              (earlier & ~older_r[u_dma_rd.pred_r[slot]] &
               ~(rbuf_mask_t'(1) << u_dma_rd.pred_r[slot])) == '0;
        end else begin
          inv_chain = inv_chain && (earlier & unstarted) == '0;
        end
      end
    end
    for (int unsigned id = 0; id < ID_N; id++) begin
      earlier = used_r & same_id(id_r, dma_id_t'(id));
      if (u_dma_rd.tail_valid_r[id]) begin
        inv_chain = inv_chain && earlier[u_dma_rd.tail_r[id]] &&
            unstarted[u_dma_rd.tail_r[id]] &&
            (earlier & ~older_r[u_dma_rd.tail_r[id]] &
             ~(rbuf_mask_t'(1) << u_dma_rd.tail_r[id])) == '0;
      end else begin
        inv_chain = inv_chain && (earlier & unstarted) == '0;
      end
    end
  end

  // Beats pushed to the output queue and sent, per slot, against the engine, and the order of
  // the reads of one ARID
  always_comb begin
    inv_beats = u_dma_rd.queue_count_r <= 2'd2;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      queued[slot] = '0;
      for (int unsigned entry = 0; entry < 2; entry++) begin
        if (2'(entry) < u_dma_rd.queue_count_r && u_dma_rd.queue_r[entry].slot == rbuf_idx_t'(slot)) begin
          queued[slot] = queued[slot] + 1'b1;
        end
      end
      pushed[slot] = beat_count_t'(sent_r[slot]) + beat_count_t'(queued[slot]);
      if (!used_r[slot] || !u_dma_rd.started_r[slot]) begin
        inv_beats = inv_beats && (!used_r[slot] || pushed[slot] == '0) &&
            !(u_dma_rd.eng_active_r && u_dma_rd.eng_slot_r == rbuf_idx_t'(slot));
      end else if (u_dma_rd.eng_active_r && u_dma_rd.eng_slot_r == rbuf_idx_t'(slot)) begin
        inv_beats = inv_beats && pushed[slot] == beat_count_t'(u_dma_rd.eng_beat_r) &&
            u_dma_rd.eng_beat_r <= len_r[slot] && u_dma_rd.eng_id_r == id_r[slot] &&
            u_dma_rd.eng_len_r == len_r[slot] && u_dma_rd.eng_refused_r == refused_r[slot] &&
            (!refused_r[slot] || u_dma_rd.eng_slverr_r == (resp_r[slot] == RESP_SLVERR)) &&
            u_dma_rd.banks_r[slot] == '1;
      end else begin
        inv_beats = inv_beats && pushed[slot] == beat_count_t'(len_r[slot]) + 1'b1 &&
            sent_r[slot] <= len_r[slot];
      end
      if (used_r[slot] && u_dma_rd.started_r[slot]) begin
        inv_beats = inv_beats && u_dma_rd.banks_r[slot] == '1;
        for (int unsigned other = 0; other < SLOTS; other++) begin
          if (other != slot && used_r[other] && older_r[slot][other] && id_r[other] == id_r[slot]) begin
            inv_beats = inv_beats && u_dma_rd.started_r[other] &&
                pushed[other] == beat_count_t'(len_r[other]) + 1'b1;
          end
        end
      end
    end
  end

  // Queue entries carry their slot's ARID, the right RLAST and, when refused, its error. A beat
  // of another slot behind the head follows the head's last beat.
  always_comb begin
    rbuf_idx_t   slot;
    beat_count_t index;
    inv_queue = 1'b1;
    for (int unsigned entry = 0; entry < 2; entry++) begin
      if (2'(entry) < u_dma_rd.queue_count_r) begin
        slot = u_dma_rd.queue_r[entry].slot;
        index = beat_count_t'(sent_r[slot]) +
            beat_count_t'(entry == 1 && u_dma_rd.queue_r[0].slot == slot);
        inv_queue = inv_queue && used_r[slot] && u_dma_rd.started_r[slot] &&
            u_dma_rd.queue_r[entry].id == id_r[slot] &&
            u_dma_rd.queue_r[entry].last == (index == beat_count_t'(len_r[slot])) &&
            (refused_r[slot] ? u_dma_rd.queue_r[entry].resp == resp_r[slot] :
             u_dma_rd.queue_r[entry].resp inside {RESP_OKAY, RESP_SLVERR});
      end
    end
    if (u_dma_rd.queue_count_r == 2'd2 && u_dma_rd.queue_r[0].slot != u_dma_rd.queue_r[1].slot) begin
      inv_queue = inv_queue && u_dma_rd.queue_r[0].last &&
          (id_r[u_dma_rd.queue_r[0].slot] != id_r[u_dma_rd.queue_r[1].slot] ||
           older_r[u_dma_rd.queue_r[1].slot][u_dma_rd.queue_r[0].slot]);
    end
    for (int unsigned other = 0; other < SLOTS; other++) begin
      if (part_sent[other]) begin
        inv_queue = inv_queue && u_dma_rd.queue_count_r != '0 &&
            u_dma_rd.queue_r[0].slot == rbuf_idx_t'(other);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Proof
  // ---------------------------------------------------------------------
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_dma_rd_beat_expected : assert (beat_expected);
      a_dma_rd_no_interleave : assert (no_interleave);
      a_dma_rd_offer_legal : assert (offer_legal);
      a_dma_rd_alloc_free : assert (alloc_free);
      a_dma_rd_offer_held : assert (offer_held);
      a_dma_rd_slots_kept : assert (slots_kept);
      a_dma_rd_inv_fields : assert (inv_fields);
      a_dma_rd_inv_age : assert (inv_age);
      a_dma_rd_inv_chain : assert (inv_chain);
      a_dma_rd_inv_beats : assert (inv_beats);
      a_dma_rd_inv_queue : assert (inv_queue);
    end
  end

  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_dma_rd_last_beat : cover (r_final && !refused_r[r_owner] && len_r[r_owner] != '0);
      c_dma_rd_refused_burst : cover (r_final && refused_r[r_owner] && len_r[r_owner] != '0);
      c_dma_rd_same_id_waits :
      cover (used_r == '1 && id_r[0] == id_r[1] && rvalid && u_dma_rd.complete == '1);
      c_dma_rd_ids_pass :
      cover (r_final && used_r == '1 && id_r[0] != id_r[1] && older_r[r_owner] != '0);
    end
  end
`endif

endmodule
