// DMA admission into the ingress
//
// The DMA read and write offers take turns as the DMA candidate for a new operation, each only
// while its kind and the DMA total hold fewer wait slots than their caps. A DMA operation, new or
// woken, may pass a ready direct request at the head of the queue only under rules that keep that
// request's hit latency. Each offer and the oldest woken DMA operation count the cycles a ready
// head keeps them out, and at PATIENCE the direct request port closes until the operation enters.
module fel_dma_admit
  import fel_pkg::*;
#(
    parameter int unsigned PATIENCE = 32
) (
    input logic i_clk,
    input logic i_rst_n,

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

    // Direct request at the head of the queue
    input logic i_head_valid,
    input logic i_head_pop,
    input logic i_slot_free,
    input logic i_credit_ok,

    // Issue history, bit k set when an RMW entered P0 k + 1 cycles ago
    input logic [RMW_WAVE_GAP-2:0] i_rmw_issued,

    // Operation entering P0 in this cycle
    input logic i_op_partial,
    // verilator lint_off UNUSEDSIGNAL
    input logic i_op_dma,
    // verilator lint_on UNUSEDSIGNAL

    // Wait buffer slots
    input logic [WAIT_N-1:0] i_dma_rd_slots,
    input logic [WAIT_N-1:0] i_dma_wr_slots,
    input logic [WAIT_N-1:0] i_wait_used,
    input logic              i_alloc,

    // DMA candidate for a new operation
    output logic     o_valid,
    output logic     o_pass,
    output op_kind_e o_kind,
    output req_t     o_req,
    input  logic     i_grant,

    // Oldest woken waiter
    input  logic i_replay_dma,
    input  logic i_replay_partial,
    input  logic i_replay_grant,
    output logic o_replay_held,

    // Read-modify-writes held after a partial DMA write
    output logic o_partial_recent,

    // Direct request port closed for an urgent DMA operation
    output logic o_dreq_closed,

    // Woken waiters and idle-time maintenance held back for an urgent offer
    output logic o_offer_urgent
);

  localparam int unsigned PATIENCE_W = $clog2(PATIENCE + 1);
  localparam int unsigned DMA_COUNT_W = $clog2(WAIT_N + 1);

  localparam logic [PATIENCE_W-1:0] PATIENCE_LIMIT = PATIENCE_W'(PATIENCE);

  // Elaboration checks
  if (DMA_WAIT_MAX >= WAIT_N) begin : g_bad_dma_wait
    $error("fel_dma_admit: DMA_WAIT_MAX %0d leaves no wait slot to direct requests", DMA_WAIT_MAX);
  end
  if (DMA_RD_WAIT_MAX > DMA_WAIT_MAX || DMA_WR_WAIT_MAX > DMA_WAIT_MAX) begin : g_bad_dma_kind
    $error("fel_dma_admit: a DMA kind's cap is above DMA_WAIT_MAX");
  end
  // Each kind leaves two DMA slots to the other, except in the reduced builds of the proofs
  if (DMA_WAIT_MAX > 2 && (DMA_RD_WAIT_MAX > DMA_WAIT_MAX - 2 || DMA_WR_WAIT_MAX > DMA_WAIT_MAX - 2))
  begin : g_bad_dma_share
    $error("fel_dma_admit: a DMA kind's cap leaves fewer than two slots to the other kind");
  end
  if (DMA_RD_WAIT_MAX == 0 || DMA_WR_WAIT_MAX == 0) begin : g_bad_dma_zero
    $error("fel_dma_admit: a DMA kind's cap is zero");
  end

  // Patience of a DMA operation: back to zero when it enters, one up in a cycle it is held back
  function automatic logic [PATIENCE_W-1:0] patience_next(logic [PATIENCE_W-1:0] count,
                                                          logic entered, logic held);
    logic [PATIENCE_W-1:0] next;
    next = count;
    if (entered) begin
      next = '0;
    end else if (held && count != PATIENCE_LIMIT) begin
      next = count + 1'b1;
    end
    return next;
  endfunction

  // Whether the count stands at PATIENCE next cycle, taken from the registered count so that only
  // the grant reaches it late
  function automatic logic patience_full_next(logic [PATIENCE_W-1:0] count, logic entered,
                                              logic held);
    return !entered && (count == PATIENCE_LIMIT || (count == PATIENCE_LIMIT - 1'b1 && held));
  endfunction

  function automatic logic [DMA_COUNT_W-1:0] count_ones(logic [WAIT_N-1:0] mask);
    logic [DMA_COUNT_W-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      count = count + DMA_COUNT_W'(mask[i]);
    end
    return count;
  endfunction

  // Issue history. A write wave reserves the cycle RMW_WAVE_GAP after its RMW entered P0, so the
  // next two cycles are reserved by RMWs of two and three cycles ago. A partial DMA write may not
  // enter within two cycles of any RMW, and no RMW may enter within two cycles after it, so its
  // write wave never sits next to another one.
  logic       reserved_soon;
  logic       rmw_recent;
  logic [1:0] partial_r;

  assign reserved_soon    = i_rmw_issued[RMW_WAVE_GAP-3] || i_rmw_issued[RMW_WAVE_GAP-2];
  assign rmw_recent       = i_rmw_issued[0] || i_rmw_issued[1];
  assign o_partial_recent = |partial_r;

  // Free wait slots, as a cycle ago less a slot taken then, so a free is seen a cycle late
  logic [DMA_COUNT_W-1:0] free_count;
  logic                   free_two_r;
  logic                   free_three_r;
  logic                   alloc_taken_r;
  logic                   free_two;

  assign free_count = count_ones(~i_wait_used);
  assign free_two   = alloc_taken_r ? free_three_r : free_two_r;

  // Caps. The counts are those of the slots a cycle ago, and an allocation of that cycle is added,
  // so a free lifts a cap a cycle late. Everything here is registered, to keep the caps off the
  // grant path.
  logic                   rd_at_cap_r;
  logic                   rd_near_cap_r;
  logic                   wr_at_cap_r;
  logic                   wr_near_cap_r;
  logic                   dma_at_cap_r;
  logic                   dma_near_cap_r;
  logic                   rd_taken_r;
  logic                   wr_taken_r;
  logic                   rd_capped;
  logic                   wr_capped;
  logic                   dma_capped;
  logic [DMA_COUNT_W-1:0] rd_count;
  logic [DMA_COUNT_W-1:0] wr_count;
  logic [DMA_COUNT_W-1:0] dma_count;

  assign rd_count   = count_ones(i_dma_rd_slots);
  assign wr_count   = count_ones(i_dma_wr_slots);
  assign dma_count  = count_ones(i_dma_rd_slots | i_dma_wr_slots);
  assign rd_capped  = rd_at_cap_r || (rd_near_cap_r && rd_taken_r);
  assign wr_capped  = wr_at_cap_r || (wr_near_cap_r && wr_taken_r);
  assign dma_capped = dma_at_cap_r || (dma_near_cap_r && (rd_taken_r || wr_taken_r));

  // Offers as operations
  req_t dma_rd_req;
  req_t dma_wr_req;

  always_comb begin
    dma_rd_req          = '0;
    dma_rd_req.line     = i_dma_rd_line;
    dma_rd_req.dma.slot = DMA_SLOT_W'(i_dma_rd_slot);
    dma_wr_req          = '0;
    dma_wr_req.line     = i_dma_wr_line;
    dma_wr_req.dma.slot = DMA_SLOT_W'(i_dma_wr_slot);
    dma_wr_req.dma.full = i_dma_wr_full;
  end

  // An offer is a candidate below its caps, and a partial write also needs two cycles without an
  // RMW behind it. The two candidates take turns.
  logic dma_turn_wr_r;
  logic dma_rd_cand;
  logic dma_wr_cand;
  logic dma_pick_wr;

  assign dma_rd_cand = i_dma_rd_valid && !rd_capped && !dma_capped;
  assign dma_wr_cand = i_dma_wr_valid && !wr_capped && !dma_capped
                    && (i_dma_wr_full || !rmw_recent);
  assign dma_pick_wr = dma_wr_cand && (!dma_rd_cand || dma_turn_wr_r);

  assign o_valid = dma_rd_cand || dma_wr_cand;
  assign o_kind = dma_pick_wr ? OPK_DMA_WR : OPK_DMA_RD;
  assign o_req = dma_pick_wr ? dma_wr_req : dma_rd_req;

  assign o_dma_rd_ready = i_grant && !dma_pick_wr;
  assign o_dma_wr_ready = i_grant && dma_pick_wr;

  // A DMA operation may go ahead of a direct request at the head that could enter P0 only in the
  // head's first cycle there, only if neither of the next two cycles is reserved, and only while
  // two wait slots are free. A head without a credit or a free slot cannot enter, so it holds
  // nothing back.
  logic head_first_r;
  logic dreq_ready_head;

  assign dreq_ready_head = i_head_valid && i_slot_free && i_credit_ok;
  assign o_pass          = !dreq_ready_head || (head_first_r && !reserved_soon && free_two);

  // A woken DMA operation keeps the same rules
  assign o_replay_held   = i_replay_dma && (!o_pass || (i_replay_partial && rmw_recent));

  // Patience. Each offer counts the cycles it waits below its caps with a wait slot free, whatever
  // holds it back. The oldest woken DMA operation counts the cycles a ready direct head keeps it
  // out, and its count holds while a direct waiter is ahead of it.
  logic [PATIENCE_W-1:0] rd_patience_r;
  logic [PATIENCE_W-1:0] wr_patience_r;
  logic [PATIENCE_W-1:0] replay_patience_r;
  logic [PATIENCE_W-1:0] rd_patience_nxt;
  logic [PATIENCE_W-1:0] wr_patience_nxt;
  logic [PATIENCE_W-1:0] replay_patience_nxt;
  logic                  rd_held_back;
  logic                  wr_held_back;
  logic                  replay_held_back;
  logic                  replay_entered;

  assign rd_held_back = i_dma_rd_valid && !rd_capped && !dma_capped && i_slot_free;
  assign wr_held_back = i_dma_wr_valid && !wr_capped && !dma_capped && i_slot_free;
  assign replay_held_back = i_replay_dma && dreq_ready_head;
  assign replay_entered = i_replay_grant && i_replay_dma;

  assign rd_patience_nxt = patience_next(rd_patience_r, o_dma_rd_ready, rd_held_back);
  assign wr_patience_nxt = patience_next(wr_patience_r, o_dma_wr_ready, wr_held_back);
  assign replay_patience_nxt = patience_next(replay_patience_r, replay_entered, replay_held_back);

  // Port close. At PATIENCE the request port stays closed until the operation has entered, so the
  // queue drains and the rules above let it in. A first flit taken before the port closed is not a
  // head and waits for its second.
  logic dreq_closed_r;
  logic rd_urgent_nxt;
  logic wr_urgent_nxt;
  logic replay_urgent_nxt;

  assign rd_urgent_nxt = patience_full_next(rd_patience_r, o_dma_rd_ready, rd_held_back);
  assign wr_urgent_nxt = patience_full_next(wr_patience_r, o_dma_wr_ready, wr_held_back);
  assign replay_urgent_nxt = patience_full_next(
      replay_patience_r, replay_entered, replay_held_back
  );

  assign o_dreq_closed = dreq_closed_r;

  // An offer past its patience that could enter stops woken waiters until it has entered. Every
  // other hold on it then runs out by itself, so its wait after the port closes is bounded.
  assign o_offer_urgent = i_slot_free
      && ((rd_patience_r == PATIENCE_LIMIT && i_dma_rd_valid && !rd_capped && !dma_capped)
      || (wr_patience_r == PATIENCE_LIMIT && i_dma_wr_valid && !wr_capped && !dma_capped));

  // Rule, patience and cap state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_patience_r     <= '0;
      wr_patience_r     <= '0;
      replay_patience_r <= '0;
      dreq_closed_r     <= 1'b0;
      dma_turn_wr_r     <= 1'b0;
      head_first_r      <= 1'b1;
      partial_r         <= '0;
      rd_at_cap_r       <= 1'b0;
      rd_near_cap_r     <= 1'b0;
      wr_at_cap_r       <= 1'b0;
      wr_near_cap_r     <= 1'b0;
      dma_at_cap_r      <= 1'b0;
      dma_near_cap_r    <= 1'b0;
      rd_taken_r        <= 1'b0;
      wr_taken_r        <= 1'b0;
      free_two_r        <= 1'b0;
      free_three_r      <= 1'b0;
      alloc_taken_r     <= 1'b0;
    end else begin
      rd_patience_r <= rd_patience_nxt;
      wr_patience_r <= wr_patience_nxt;
      replay_patience_r <= replay_patience_nxt;
      dreq_closed_r <= rd_urgent_nxt || wr_urgent_nxt || replay_urgent_nxt;
      if (i_grant) begin
        dma_turn_wr_r <= !dma_pick_wr;
      end
      head_first_r <= !i_head_valid || i_head_pop;
      partial_r <= {partial_r[0], i_op_partial};
      rd_at_cap_r <= rd_count >= DMA_COUNT_W'(DMA_RD_WAIT_MAX);
      rd_near_cap_r <= rd_count >= DMA_COUNT_W'(DMA_RD_WAIT_MAX - 1);
      wr_at_cap_r <= wr_count >= DMA_COUNT_W'(DMA_WR_WAIT_MAX);
      wr_near_cap_r <= wr_count >= DMA_COUNT_W'(DMA_WR_WAIT_MAX - 1);
      dma_at_cap_r <= dma_count >= DMA_COUNT_W'(DMA_WAIT_MAX);
      dma_near_cap_r <= dma_count >= DMA_COUNT_W'(DMA_WAIT_MAX - 1);
      rd_taken_r <= o_dma_rd_ready;
      wr_taken_r <= o_dma_wr_ready;
      free_two_r <= free_count >= DMA_COUNT_W'(2'd2);
      free_three_r <= free_count >= DMA_COUNT_W'(2'd3);
      alloc_taken_r <= i_alloc;
    end
  end

`ifndef SYNTHESIS
  // Wait bound of an offer that stays below its caps with a wait slot free from its first cycle
  // to its entry. It waits PATIENCE cycles, then at most 127 with the port closed: 9 while the
  // issue history at the close runs out, 16 for each other new operation that enters meanwhile
  // (two queued direct requests, the other offer, four urgent maintenance operations), and 6 for
  // the cleanups and fills ahead of its own entry.
  localparam int unsigned CLOSED_WAIT_MAX = 9 + 16 * 7 + 6;
  localparam int unsigned OFFER_WAIT_MAX = PATIENCE + CLOSED_WAIT_MAX;

  logic        rd_eligible;
  logic        wr_eligible;
  int unsigned rd_wait_r;
  int unsigned wr_wait_r;
  logic        rd_clean_r;
  logic        wr_clean_r;

  assign rd_eligible = !rd_capped && !dma_capped && i_slot_free;
  assign wr_eligible = !wr_capped && !dma_capped && i_slot_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dma_rd_valid || o_dma_rd_ready) begin
      rd_wait_r  <= 0;
      rd_clean_r <= 1'b1;
    end else begin
      rd_wait_r  <= rd_wait_r + 1;
      rd_clean_r <= rd_clean_r && rd_eligible;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_dma_wr_valid || o_dma_wr_ready) begin
      wr_wait_r  <= 0;
      wr_clean_r <= 1'b1;
    end else begin
      wr_wait_r  <= wr_wait_r + 1;
      wr_clean_r <= wr_clean_r && wr_eligible;
    end
  end

  a_dma_rd_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dma_rd_valid && rd_clean_r && rd_eligible |-> rd_wait_r <= OFFER_WAIT_MAX)
  else $error("fel_dma_admit: DMA read offer waited %0d cycles below its caps", rd_wait_r);

  a_dma_wr_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dma_wr_valid && wr_clean_r && wr_eligible |-> wr_wait_r <= OFFER_WAIT_MAX)
  else $error("fel_dma_admit: DMA write offer waited %0d cycles below its caps", wr_wait_r);

  // An offer that has been eligible in every cycle of its wait has counted each of them, so the
  // port must be closed once it has waited PATIENCE cycles
  a_dma_rd_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dma_rd_valid && rd_clean_r && rd_wait_r >= PATIENCE |-> o_dreq_closed)
  else $error("fel_dma_admit: port open %0d cycles into a DMA read offer", $sampled(rd_wait_r));

  a_dma_wr_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dma_wr_valid && wr_clean_r && wr_wait_r >= PATIENCE |-> o_dreq_closed)
  else $error("fel_dma_admit: port open %0d cycles into a DMA write offer", $sampled(wr_wait_r));

  a_dma_rd_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_rd_ready |-> i_dma_rd_valid)
  else $error("fel_dma_admit: DMA read taken without an offer");

  a_dma_wr_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_wr_ready |-> i_dma_wr_valid)
  else $error("fel_dma_admit: DMA write taken without an offer");

  a_dma_rd_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dma_rd_valid && !o_dma_rd_ready |=> i_dma_rd_valid && $stable(
      i_dma_rd_line
  ) && $stable(
      i_dma_rd_slot
  ))
  else $error("fel_dma_admit: DMA read offer dropped or changed before it was taken");

  a_dma_wr_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dma_wr_valid && !o_dma_wr_ready |=> i_dma_wr_valid && $stable(
      i_dma_wr_line
  ) && $stable(
      i_dma_wr_slot
  ) && $stable(
      i_dma_wr_full
  ))
  else $error("fel_dma_admit: DMA write offer dropped or changed before it was taken");

  a_dma_caps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_count <= DMA_COUNT_W'(DMA_RD_WAIT_MAX) && wr_count <= DMA_COUNT_W'(DMA_WR_WAIT_MAX)
    && dma_count <= DMA_COUNT_W'(DMA_WAIT_MAX))
  else $error("fel_dma_admit: DMA operations hold more wait slots than their caps");

  a_dma_partial_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_partial |-> !rmw_recent)
  else $error("fel_dma_admit: partial DMA write within two cycles after an RMW");

  a_dma_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_dma && dreq_ready_head |-> head_first_r && !reserved_soon && free_two)
  else $error("fel_dma_admit: DMA operation entered P0 ahead of a waiting direct request");

  a_dma_free_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_two |-> $countones(
      ~i_wait_used
  ) >= 2)
  else $error("fel_dma_admit: fewer than two wait slots free where the count saw two");

  a_dma_port_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_patience_r == PATIENCE_LIMIT
    || wr_patience_r == PATIENCE_LIMIT || replay_patience_r == PATIENCE_LIMIT) |-> o_dreq_closed)
  else $error("fel_dma_admit: request port open while a DMA operation is urgent");
`endif

endmodule
