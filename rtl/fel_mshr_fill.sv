// Fill request stage of the miss tracker
//
// The stage picks one entry a cycle round-robin among those whose fill is ready and holds its
// request for the ingress until it is taken. The DMA places are registered as read buffer slots
// and turned into the row mask behind the register, which keeps the decode off the pick. The
// ingress takes a fill into P0, so the fill is in P1 one cycle after the handshake, and the stage
// then reports the entry, its line and its way as released.
module fel_mshr_fill
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Entries whose fill is ready, and the request of the picked one
    input  logic        [      MSHR_N-1:0] i_ready,
    output logic        [      MSHR_N-1:0] o_grant,
    input  fill_req_t                      i_pick,
    input  dma_target_t [MSHR_TARGETS-1:0] i_pick_dma,
    output logic                           o_load,
    output mshr_idx_t                      o_load_idx,

    // Fill requests to the ingress
    output logic      o_fill_valid,
    input  logic      i_fill_ready,
    output fill_req_t o_fill,

    // Entry released, with its fill in P1
    output logic      o_release_valid,
    output mshr_idx_t o_release_idx,
    output line_t     o_release_line,
    output way_t      o_release_way
);

  logic                           pick_valid;
  mshr_idx_t                      pick_idx;
  logic                           fill_load;

  logic                           fill_valid_r;
  // The DMA rows of fill_r stay zero, because they are decoded from fill_dma_r after the register
  fill_req_t                      fill_r;
  dma_target_t [MSHR_TARGETS-1:0] fill_dma_r;
  rbuf_mask_t                     fill_rows;

  logic                           release_valid_r;
  mshr_idx_t                      release_idx_r;
  line_t                          release_line_r;
  way_t                           release_way_r;

  // Pick
  fel_rr_pick #(
      .N    (MSHR_N),
      .IDX_W(MSHR_IDX_W)
  ) u_fill_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_ready),
      .i_advance(fill_load),
      .o_valid  (pick_valid),
      .o_grant  (o_grant),
      .o_idx    (pick_idx)
  );

  assign fill_load  = pick_valid && (!fill_valid_r || i_fill_ready);
  assign o_load     = fill_load;
  assign o_load_idx = pick_idx;

  // Request register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
      fill_r       <= '0;
      fill_dma_r   <= '0;
    end else if (fill_load) begin
      fill_valid_r <= 1'b1;
      fill_r       <= i_pick;
      fill_dma_r   <= i_pick_dma;
    end else if (i_fill_ready) begin
      fill_valid_r <= 1'b0;
    end
  end

  always_comb begin
    fill_rows = '0;
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      if (fill_dma_r[t].valid) begin
        fill_rows[fill_dma_r[t].slot] = 1'b1;
      end
    end
  end

  always_comb begin
    o_fill          = fill_r;
    o_fill.dma_rows = fill_rows;
  end

  assign o_fill_valid = fill_valid_r;

  // Release when the fill is in P1
  // A waiter woken by the report reaches P1 no earlier than the fill's P3, where the pipeline sees
  // the new tag and drops the entry's line lock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
      release_idx_r   <= '0;
      release_line_r  <= '0;
      release_way_r   <= '0;
    end else begin
      release_valid_r <= o_fill_valid && i_fill_ready;
      if (o_fill_valid && i_fill_ready) begin
        release_idx_r  <= fill_r.idx;
        release_line_r <= fill_r.line;
        release_way_r  <= fill_r.way;
      end
    end
  end

  assign o_release_valid = release_valid_r;
  assign o_release_idx   = release_idx_r;
  assign o_release_line  = release_line_r;
  assign o_release_way   = release_way_r;

`ifndef SYNTHESIS
  int sva_fill_dma_count;

  always_comb begin
    sva_fill_dma_count = 0;
    for (int unsigned t = 0; t < MSHR_TARGETS; t++) begin
      sva_fill_dma_count = sva_fill_dma_count + int'(fill_dma_r[t].valid);
    end
  end

  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid && !i_fill_ready |=> o_fill_valid && $stable(
      o_fill
  ))
  else $error("fel_mshr_fill: fill request changed before it was taken");

  a_fill_rows_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_valid |-> $countones(
      o_fill.dma_rows
  ) == sva_fill_dma_count)
  else $error("fel_mshr_fill: two DMA targets of one fill share a read buffer slot");
`endif

endmodule
