// DMA read side: AR channel, read buffer and R engine
//
// Every AR takes a free read buffer slot, refused or not, and accepted slots are offered to the
// ingress oldest first while the data unit fills their rows in the four beat banks. A slot starts
// on R once its whole line is in and every older read of its ARID has started, oldest first among
// such slots. An age matrix orders the slots and a predecessor pointer chains the reads of one ARID.
module fel_dma_rd
  import fel_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input slice_t i_slice_id,
    input logic   i_ready,

    // AXI4 read address
    input  logic                 i_dma_arvalid,
    output logic                 o_dma_arready,
    input  logic  [DMA_ID_W-1:0] i_dma_arid,
    input  addr_t                i_dma_araddr,
    input  logic  [         7:0] i_dma_arlen,
    input  logic  [         2:0] i_dma_arsize,
    input  logic  [         1:0] i_dma_arburst,

    // AXI4 read data
    output logic                 o_dma_rvalid,
    input  logic                 i_dma_rready,
    output logic  [DMA_ID_W-1:0] o_dma_rid,
    output data_t                o_dma_rdata,
    output logic  [         1:0] o_dma_rresp,
    output logic                 o_dma_rlast,

    // DMA_RD offer to the ingress
    output logic       o_op_valid,
    input  logic       i_op_ready,
    output line_t      o_op_line,
    output rbuf_idx_t  o_op_slot,
    output req_class_t o_op_class,

    // Class of each ARID
    input dma_class_map_t i_class_map,

    // Read buffer writes from the data unit
    input logic       [BEATS-1:0] i_rbuf_we,
    input rbuf_mask_t [BEATS-1:0] i_rbuf_rows,
    input data_t      [BEATS-1:0] i_rbuf_data,
    input poison_t    [BEATS-1:0] i_rbuf_poison,

    // Refused bursts, registered from the AR handshake
    output logic                 o_err_valid,
    output addr_t                o_err_addr,
    output logic  [DMA_ID_W-1:0] o_err_id,
    output logic                 o_err_slverr,

    output logic o_idle
);

  localparam int unsigned SLOTS = DMA_RBUF_N;
  localparam int unsigned ID_N = 2 ** DMA_ID_W;
  localparam int unsigned PAIRS = SLOTS * (SLOTS - 1) / 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [BEATS-1:0] ALL_BANKS = '1;

  typedef logic [DMA_ID_W-1:0] dma_id_t;
  typedef logic [OFFSET_W-1:0] offset_t;

  // One beat waiting for R
  typedef struct packed {
    dma_id_t    id;
    data_t      data;
    logic [1:0] resp;
    logic       last;
    rbuf_idx_t  slot;
  } beat_out_t;

  // Bit of the pair (older, younger) with older < younger in the order triangle
  function automatic int unsigned pair_bit(int unsigned low, int unsigned high);
    return low * (2 * SLOTS - low - 1) / 2 + (high - low - 1);
  endfunction

  function automatic rbuf_idx_t encode(rbuf_mask_t onehot);
    rbuf_idx_t index = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (onehot[slot]) index = index | rbuf_idx_t'(slot);
    end
    return index;
  endfunction

  // Slots
  rbuf_mask_t             used_r;
  rbuf_mask_t             used_nxt;
  rbuf_mask_t             refused_r;
  rbuf_mask_t             refused_nxt;
  rbuf_mask_t             slverr_r;
  rbuf_mask_t             slverr_nxt;
  rbuf_mask_t             offered_r;
  rbuf_mask_t             offered_nxt;
  rbuf_mask_t             started_r;
  rbuf_mask_t             started_nxt;
  logic       [BEATS-1:0] banks_r         [SLOTS];
  logic       [BEATS-1:0] banks_nxt       [SLOTS];
  dma_id_t                id_r            [SLOTS];
  addr_t                  addr_r          [SLOTS];
  logic       [      7:0] len_r           [SLOTS];
  logic       [      2:0] size_r          [SLOTS];
  logic       [      1:0] burst_r         [SLOTS];
  req_class_t             class_r         [SLOTS];
  rbuf_mask_t             complete;

  // Age order and the chain of each ARID
  logic       [PAIRS-1:0] order_r;
  logic       [PAIRS-1:0] order_nxt;
  rbuf_mask_t             older_than      [SLOTS];
  rbuf_mask_t             pred_valid_r;
  rbuf_mask_t             pred_valid_nxt;
  rbuf_idx_t              pred_r          [SLOTS];
  rbuf_idx_t              pred_nxt        [SLOTS];
  logic       [ ID_N-1:0] tail_valid_r;
  logic       [ ID_N-1:0] tail_valid_nxt;
  rbuf_idx_t              tail_r          [ ID_N];
  rbuf_idx_t              tail_nxt        [ ID_N];

  // AR acceptance
  rbuf_mask_t             free_first;
  rbuf_idx_t              alloc_slot;
  logic                   ar_fire;
  logic                   ar_refused;
  logic                   ar_slverr;
  logic                   ar_link;

  // Offer
  rbuf_mask_t             offer_cand;
  rbuf_mask_t             offer_grant;
  rbuf_idx_t              offer_slot;
  logic                   offer_load;
  logic                   op_valid_r;
  line_t                  op_line_r;
  rbuf_idx_t              op_slot_r;
  req_class_t             op_class_r;

  // R engine
  rbuf_mask_t             start_cand;
  rbuf_mask_t             start_grant;
  rbuf_idx_t              start_slot;
  logic                   start_fire;
  logic                   eng_active_r;
  rbuf_idx_t              eng_slot_r;
  dma_id_t                eng_id_r;
  offset_t                eng_offset_r;
  logic       [      7:0] eng_beat_r;
  logic       [      7:0] eng_len_r;
  logic       [      2:0] eng_size_r;
  logic       [      1:0] eng_burst_r;
  logic                   eng_refused_r;
  logic                   eng_slverr_r;
  logic                   eng_issue;
  logic                   eng_last;
  offset_t                beat_next;
  be_t                    beat_lanes;
  data_t                  read_data;
  poison_t                read_poison;
  poison_t                words_active;
  beat_out_t              push_beat;

  // Output queue, head in entry 0
  beat_out_t              queue_r         [    2];
  beat_out_t              queue_nxt       [    2];
  logic       [      1:0] queue_count_r;
  logic       [      1:0] queue_count_nxt;
  logic       [      1:0] queue_kept;
  logic                   queue_pop;
  logic                   free_valid;
  rbuf_idx_t              free_slot;

  // Error report
  logic                   err_valid_r;
  addr_t                  err_addr_r;
  dma_id_t                err_id_r;
  logic                   err_slverr_r;

  // Burst check
  fel_dma_check u_check (
      .i_slice_id  (i_slice_id),
      .i_addr_slice(i_dma_araddr[OFFSET_W+:SLICE_W]),
      .i_offset    (i_dma_araddr[OFFSET_W-1:0]),
      .i_len       (i_dma_arlen),
      .i_size      (i_dma_arsize),
      .i_burst     (i_dma_arburst),
      .o_refused   (ar_refused),
      .o_slverr    (ar_slverr)
  );

  // Lowest free slot
  always_comb begin
    free_first = ~used_r & (used_r + rbuf_mask_t'(1));
    alloc_slot = encode(free_first);
    o_dma_arready = i_ready && !(&used_r);
    ar_fire = i_dma_arvalid && o_dma_arready;
  end

  // Age of every pair of slots
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned other = 0; other < SLOTS; other++) begin
        if (other < slot) begin
          older_than[slot][other] = order_r[pair_bit(other, slot)];
        end else if (other > slot) begin
          older_than[slot][other] = !order_r[pair_bit(slot, other)];
        end else begin
          older_than[slot][other] = 1'b0;
        end
      end
    end
  end

  // Oldest waiting slot to the offer register
  always_comb begin
    offer_cand = used_r & ~refused_r & ~offered_r;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      offer_grant[slot] = offer_cand[slot] && (offer_cand & older_than[slot]) == '0;
    end
    offer_slot = encode(offer_grant);
    offer_load = offer_cand != '0 && (!op_valid_r || i_op_ready);
  end

  // Oldest complete head of an ARID to the engine
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      complete[slot] = banks_r[slot] == ALL_BANKS;
    end
    start_cand = used_r & ~started_r & ~pred_valid_r & complete;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      start_grant[slot] = start_cand[slot] && (start_cand & older_than[slot]) == '0;
    end
    start_slot = encode(start_grant);
    eng_issue  = eng_active_r && queue_count_r != 2'd2;
    eng_last   = eng_beat_r == eng_len_r;
    start_fire = start_cand != '0 && (!eng_active_r || (eng_issue && eng_last));
  end

  // Slot state
  always_comb begin
    used_nxt       = used_r;
    refused_nxt    = refused_r;
    slverr_nxt     = slverr_r;
    offered_nxt    = offered_r;
    started_nxt    = started_r;
    banks_nxt      = banks_r;
    order_nxt      = order_r;
    pred_valid_nxt = pred_valid_r;
    pred_nxt       = pred_r;
    tail_valid_nxt = tail_valid_r;
    tail_nxt       = tail_r;

    // Beats in
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        if (i_rbuf_we[bank] && i_rbuf_rows[bank][slot]) begin
          banks_nxt[slot][bank] = 1'b1;
        end
      end
    end

    if (offer_load) begin
      offered_nxt[offer_slot] = 1'b1;
    end

    // A start lets the next read of its ARID go. The one-hot grant is looked up by pointer rather
    // than comparing pointers with the encoded slot, which keeps the encoder off this path.
    if (start_fire) begin
      started_nxt[start_slot] = 1'b1;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (start_grant[pred_r[slot]]) begin
          pred_valid_nxt[slot] = 1'b0;
        end
      end
      for (int unsigned id = 0; id < ID_N; id++) begin
        if (start_grant[tail_r[id]]) begin
          tail_valid_nxt[id] = 1'b0;
        end
      end
    end

    if (free_valid) begin
      used_nxt[free_slot]    = 1'b0;
      offered_nxt[free_slot] = 1'b0;
      started_nxt[free_slot] = 1'b0;
    end

    // New burst, younger than every slot in use
    ar_link = tail_valid_r[i_dma_arid] && !(start_fire && start_grant[tail_r[i_dma_arid]]);
    if (ar_fire) begin
      used_nxt[alloc_slot]       = 1'b1;
      refused_nxt[alloc_slot]    = ar_refused;
      slverr_nxt[alloc_slot]     = ar_slverr;
      offered_nxt[alloc_slot]    = 1'b0;
      started_nxt[alloc_slot]    = 1'b0;
      banks_nxt[alloc_slot]      = ar_refused ? ALL_BANKS : '0;
      pred_valid_nxt[alloc_slot] = ar_link;
      pred_nxt[alloc_slot]       = tail_r[i_dma_arid];
      tail_valid_nxt[i_dma_arid] = 1'b1;
      tail_nxt[i_dma_arid]       = alloc_slot;
      for (int unsigned low = 0; low < SLOTS; low++) begin
        for (int unsigned high = low + 1; high < SLOTS; high++) begin
          if (alloc_slot == rbuf_idx_t'(high)) begin
            order_nxt[pair_bit(low, high)] = 1'b1;
          end else if (alloc_slot == rbuf_idx_t'(low)) begin
            order_nxt[pair_bit(low, high)] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r       <= '0;
      refused_r    <= '0;
      slverr_r     <= '0;
      offered_r    <= '0;
      started_r    <= '0;
      pred_valid_r <= '0;
      tail_valid_r <= '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        banks_r[slot] <= '0;
      end
    end else begin
      used_r       <= used_nxt;
      refused_r    <= refused_nxt;
      slverr_r     <= slverr_nxt;
      offered_r    <= offered_nxt;
      started_r    <= started_nxt;
      pred_valid_r <= pred_valid_nxt;
      tail_valid_r <= tail_valid_nxt;
      banks_r      <= banks_nxt;
    end
  end

  // Burst fields, order and chain pointers carry no reset and are written at allocation
  always_ff @(posedge i_clk) begin
    order_r <= order_nxt;
    pred_r  <= pred_nxt;
    tail_r  <= tail_nxt;
    if (ar_fire) begin
      id_r[alloc_slot]    <= i_dma_arid;
      addr_r[alloc_slot]  <= i_dma_araddr;
      len_r[alloc_slot]   <= i_dma_arlen;
      size_r[alloc_slot]  <= i_dma_arsize;
      burst_r[alloc_slot] <= i_dma_arburst;
      class_r[alloc_slot] <= i_class_map[i_dma_arid];
    end
  end

  // Offer register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else if (offer_load) begin
      op_valid_r <= 1'b1;
    end else if (i_op_ready) begin
      op_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (offer_load) begin
      op_line_r  <= addr_r[offer_slot][ADDR_W-1:OFFSET_W];
      op_slot_r  <= offer_slot;
      op_class_r <= class_r[offer_slot];
    end
  end

  assign o_op_valid = op_valid_r;
  assign o_op_line  = op_line_r;
  assign o_op_slot  = op_slot_r;
  assign o_op_class = op_class_r;

  // Engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_active_r <= 1'b0;
    end else if (start_fire) begin
      eng_active_r <= 1'b1;
    end else if (eng_issue && eng_last) begin
      eng_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_fire) begin
      eng_slot_r    <= start_slot;
      eng_id_r      <= id_r[start_slot];
      eng_offset_r  <= addr_r[start_slot][OFFSET_W-1:0];
      eng_beat_r    <= '0;
      eng_len_r     <= len_r[start_slot];
      eng_size_r    <= size_r[start_slot];
      eng_burst_r   <= burst_r[start_slot];
      eng_refused_r <= refused_r[start_slot];
      eng_slverr_r  <= slverr_r[start_slot];
    end else if (eng_issue) begin
      eng_offset_r <= beat_next;
      eng_beat_r   <= eng_beat_r + 8'd1;
    end
  end

  fel_dma_beat u_beat (
      .i_offset  (eng_offset_r),
      .i_size    (eng_size_r),
      .i_burst   (eng_burst_r),
      .i_wrap_len(eng_len_r[3:0]),
      .o_next    (beat_next),
      .o_lanes   (beat_lanes)
  );

  fel_dma_rbuf u_rbuf (
      .i_clk        (i_clk),
      .i_we         (i_rbuf_we),
      .i_rows       (i_rbuf_rows),
      .i_data       (i_rbuf_data),
      .i_poison     (i_rbuf_poison),
      .i_read_bank  (eng_offset_r[OFFSET_W-1-:BEAT_W]),
      .i_read_row   (eng_slot_r),
      .o_read_data  (read_data),
      .o_read_poison(read_poison)
  );

  // Beat and its response
  always_comb begin
    for (int unsigned word = 0; word < WORDS_PER_BEAT; word++) begin
      words_active[word] = |beat_lanes[word*(WORD_W/8)+:WORD_W/8];
    end
    push_beat.id   = eng_id_r;
    push_beat.last = eng_last;
    push_beat.slot = eng_slot_r;
    if (eng_refused_r) begin
      push_beat.data = '0;
      push_beat.resp = eng_slverr_r ? RESP_SLVERR : RESP_DECERR;
    end else begin
      push_beat.data = read_data;
      push_beat.resp = (words_active & read_poison) != '0 ? RESP_SLVERR : RESP_OKAY;
    end
  end

  // Output queue
  always_comb begin
    queue_pop       = queue_count_r != 2'd0 && i_dma_rready;
    queue_nxt       = queue_r;
    queue_kept      = queue_count_r - 2'(queue_pop);
    queue_count_nxt = queue_kept + 2'(eng_issue);
    if (queue_pop) begin
      queue_nxt[0] = queue_r[1];
    end
    if (eng_issue) begin
      queue_nxt[queue_kept[0]] = push_beat;
    end
    free_valid = queue_pop && queue_r[0].last;
    free_slot  = queue_r[0].slot;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  assign o_dma_rvalid = queue_count_r != 2'd0;
  assign o_dma_rid    = queue_r[0].id;
  assign o_dma_rdata  = queue_r[0].data;
  assign o_dma_rresp  = queue_r[0].resp;
  assign o_dma_rlast  = queue_r[0].last;

  // Error report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= ar_fire && ar_refused;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_fire) begin
      err_addr_r   <= i_dma_araddr;
      err_id_r     <= i_dma_arid;
      err_slverr_r <= ar_slverr;
    end
  end

  assign o_err_valid  = err_valid_r;
  assign o_err_addr   = err_addr_r;
  assign o_err_id     = err_id_r;
  assign o_err_slverr = err_slverr_r;

  assign o_idle       = used_r == '0;

`ifndef SYNTHESIS
  // Handshakes
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dma_arvalid && !o_dma_arready |=> i_dma_arvalid
      && $stable(
      {i_dma_arid, i_dma_araddr, i_dma_arlen, i_dma_arsize, i_dma_arburst}
  ))
  else $error("fel_dma_rd: AR withdrawn or changed before its handshake");

  a_ar_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_arready |-> i_ready)
  else $error("fel_dma_rd: AR taken before the array clear");

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dma_rvalid && !i_dma_rready |=> o_dma_rvalid
      && $stable(
      {o_dma_rid, o_dma_rdata, o_dma_rresp, o_dma_rlast}
  ))
  else $error("fel_dma_rd: R beat withdrawn or changed before its handshake");

  a_op_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid && !i_op_ready |=> o_op_valid && $stable(
      {o_op_line, o_op_slot, o_op_class}
  ))
  else $error("fel_dma_rd: offer withdrawn or changed before it was taken");

  // Output queue
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= 2'd2)
  else $error("fel_dma_rd: output queue overflow");

  a_r_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dma_rvalid |-> used_r[queue_r[0].slot] && started_r[queue_r[0].slot])
  else $error("fel_dma_rd: R beat of a slot not in use or not started");

  a_engine_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    eng_active_r |-> used_r[eng_slot_r] && started_r[eng_slot_r] && complete[eng_slot_r])
  else $error("fel_dma_rd: engine on a slot not in use or incomplete");

  // Slots
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire |-> !used_r[alloc_slot])
  else $error("fel_dma_rd: AR into a slot in use");

  a_state_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((offered_r | started_r | pred_valid_r) & ~used_r) == '0 && (offered_r & refused_r) == '0)
  else $error("fel_dma_rd: slot state on a free slot, or a refused slot offered");

  a_offer_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid |-> used_r[o_op_slot] && offered_r[o_op_slot] && !started_r[o_op_slot])
  else $error("fel_dma_rd: offer of a slot not waiting for the pipeline");

  // A bank is written once, for an accepted slot that the ingress took
  for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank_checks
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      a_write_expected :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rbuf_we[bank] && i_rbuf_rows[bank][slot] |-> used_r[slot] && !refused_r[slot]
          && offered_r[slot] && !(op_valid_r && op_slot_r == rbuf_idx_t'(slot))
          && !banks_r[slot][bank])
      else $error("fel_dma_rd: read buffer write to a slot not waiting for that beat");
    end
  end

  // Each ARID has one head, and every follower waits on an older unsent read of its ARID
  logic chain_ok;

  always_comb begin
    int unsigned heads;
    chain_ok = 1'b1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (pred_valid_r[slot]) begin
        chain_ok = chain_ok && used_r[pred_r[slot]] && !started_r[pred_r[slot]]
            && id_r[pred_r[slot]] == id_r[slot] && older_than[slot][pred_r[slot]];
      end
    end
    for (int unsigned id = 0; id < ID_N; id++) begin
      heads = 0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (used_r[slot] && !started_r[slot] && !pred_valid_r[slot]
            && id_r[slot] == dma_id_t'(id)) begin
          heads++;
        end
      end
      chain_ok = chain_ok && heads <= 1;
      if (tail_valid_r[id]) begin
        chain_ok = chain_ok && used_r[tail_r[id]] && !started_r[tail_r[id]]
            && id_r[tail_r[id]] == dma_id_t'(id);
      end
    end
  end

  a_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_ok)
  else $error("fel_dma_rd: ARID chain broken");

  a_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle |-> !o_dma_rvalid && !o_op_valid && !eng_active_r)
  else $error("fel_dma_rd: idle with a burst in flight");

  // Record of every slot kept from the ports alone, for the checks below
  rbuf_mask_t                        rec_used_r;
  rbuf_mask_t                        rec_used_nxt;
  rbuf_mask_t                        rec_refused_r;
  rbuf_mask_t                        rec_part_sent;
  rbuf_mask_t                        rec_waiting;
  logic       [SLOTS-1:0][BEATS-1:0] rec_banks_r;
  rbuf_mask_t [SLOTS-1:0]            rec_older_r;
  dma_id_t    [SLOTS-1:0]            rec_id_r;
  logic       [SLOTS-1:0][      7:0] rec_len_r;
  logic       [SLOTS-1:0][      1:0] rec_resp_r;
  logic       [SLOTS-1:0][      7:0] rec_sent_r;
  logic                              rec_owned;
  rbuf_idx_t                         rec_owner;
  logic                              rec_beat_expected;

  // An R beat belongs to the oldest read of its ARID
  always_comb begin
    rec_owned = 1'b0;
    rec_owner = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      rec_waiting[slot]   = rec_used_r[slot] && rec_id_r[slot] == o_dma_rid;
      rec_part_sent[slot] = rec_used_r[slot] && rec_sent_r[slot] != '0;
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (rec_waiting[slot] && (rec_older_r[slot] & rec_waiting) == '0) begin
        rec_owned = 1'b1;
        rec_owner = rbuf_idx_t'(slot);
      end
    end
    rec_used_nxt = rec_used_r;
    if (o_dma_rvalid && i_dma_rready && rec_owned && rec_sent_r[rec_owner] == rec_len_r[rec_owner]) begin
      rec_used_nxt[rec_owner] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_used_r  <= '0;
      rec_older_r <= '0;
    end else begin
      rec_used_r <= rec_used_nxt;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        rec_older_r[slot] <= rec_older_r[slot] & rec_used_nxt;
      end
      if (ar_fire) begin
        rec_used_r[alloc_slot]  <= 1'b1;
        rec_older_r[alloc_slot] <= rec_used_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned bank = 0; bank < BEATS; bank++) begin
        if (i_rbuf_we[bank] && i_rbuf_rows[bank][slot]) begin
          rec_banks_r[slot][bank] <= 1'b1;
        end
      end
    end
    if (o_dma_rvalid && i_dma_rready && rec_owned) begin
      rec_sent_r[rec_owner] <= rec_sent_r[rec_owner] + 8'd1;
    end
    if (ar_fire) begin
      rec_id_r[alloc_slot]      <= i_dma_arid;
      rec_len_r[alloc_slot]     <= i_dma_arlen;
      rec_refused_r[alloc_slot] <= ar_refused;
      rec_resp_r[alloc_slot]    <= !ar_refused ? RESP_OKAY : ar_slverr ? RESP_SLVERR : RESP_DECERR;
      rec_banks_r[alloc_slot]   <= '0;
      rec_sent_r[alloc_slot]    <= '0;
    end
  end

  // An R beat is the next beat of the oldest read of its ARID, with RLAST on its last beat
  // alone. A refused read carries its error on every beat, and an accepted one OKAY or SLVERR
  // once its whole line is in. No other burst's beat comes while one is part way out.
  assign rec_beat_expected = !o_dma_rvalid || (rec_owned
      && o_dma_rlast == (rec_sent_r[rec_owner] == rec_len_r[rec_owner])
      && (rec_refused_r[rec_owner] ? o_dma_rresp == rec_resp_r[rec_owner]
          : (o_dma_rresp inside {RESP_OKAY, RESP_SLVERR}) && rec_banks_r[rec_owner] == ALL_BANKS)
      && (rec_part_sent & ~(rbuf_mask_t'(1) << rec_owner)) == '0);

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_beat_expected)
  else
    $error(
        "fel_dma_rd: R beat not the next of the oldest read of ARID %0d, or with the wrong RLAST or RRESP",
        o_dma_rid
    );

  // A slot is in use exactly from its AR to its last R beat
  a_slots_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r == rec_used_r)
  else $error("fel_dma_rd: slot freed before its last R beat, or kept after it");
`endif

endmodule
