// Line copy from the write-back buffer into the miss tracker
//
// A miss whose line still sits in a write-back line buffer takes it from there instead of reading
// memory. The line buffer is pinned from the allocation until the copy, so the write-back buffer
// keeps it while the entry waits for its last beats. Once the buffer is complete, one entry a
// cycle is picked round-robin, and the copy stage reads its whole line buffer into the line store
// in one cycle.
module fel_mshr_copy
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Line buffers held by waiting or copying entries, and by the allocating one
    input logic    [MSHR_N-1:0] i_lb_held,
    input wb_idx_t              i_lb_idx      [MSHR_N],
    input logic                 i_alloc_pin,
    input wb_idx_t              i_alloc_lb_idx,

    // Entries whose line buffer is complete, and the pick
    input  logic      [MSHR_N-1:0] i_ready,
    output logic                   o_pick_valid,
    output mshr_idx_t              o_pick_idx,

    // Entry whose line is written into the line store
    output logic      o_copy_valid,
    output mshr_idx_t o_copy_idx,

    // Write-back buffer
    output wb_idx_t            o_wb_lb_rd_idx,
    output logic    [WB_N-1:0] o_wb_lb_pin
);

  logic      [  WB_N-1:0] pin;
  logic      [MSHR_N-1:0] copy_grant;
  logic                   copy_pick_valid;
  mshr_idx_t              copy_pick_idx;
  wb_idx_t                copy_pick_lb;
  logic                   copy_valid_r;
  mshr_idx_t              copy_idx_r;
  wb_idx_t                copy_lb_r;

  // The pin covers the allocation cycle too, because the buffer may send its last W beat in that
  // cycle.
  always_comb begin
    pin = '0;
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      if (i_lb_held[e]) begin
        pin[i_lb_idx[e]] = 1'b1;
      end
    end
    if (i_alloc_pin) begin
      pin[i_alloc_lb_idx] = 1'b1;
    end
  end

  assign o_wb_lb_pin = pin;

  // Pick
  fel_rr_pick #(
      .N    (MSHR_N),
      .IDX_W(MSHR_IDX_W)
  ) u_copy_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_ready),
      .i_advance(copy_pick_valid),
      .o_valid  (copy_pick_valid),
      .o_grant  (copy_grant),
      .o_idx    (copy_pick_idx)
  );

  always_comb begin
    copy_pick_lb = '0;
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      if (copy_grant[e]) begin
        copy_pick_lb = copy_pick_lb | i_lb_idx[e];
      end
    end
  end

  // Copy stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_valid_r <= 1'b0;
      copy_idx_r   <= '0;
      copy_lb_r    <= '0;
    end else begin
      copy_valid_r <= copy_pick_valid;
      if (copy_pick_valid) begin
        copy_idx_r <= copy_pick_idx;
        copy_lb_r  <= copy_pick_lb;
      end
    end
  end

  assign o_pick_valid   = copy_pick_valid;
  assign o_pick_idx     = copy_pick_idx;
  assign o_copy_valid   = copy_valid_r;
  assign o_copy_idx     = copy_idx_r;
  assign o_wb_lb_rd_idx = copy_lb_r;

`ifndef SYNTHESIS
  a_single_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    copy_valid_r |-> !(copy_pick_valid && copy_pick_idx == copy_idx_r))
  else $error("fel_mshr_copy: one line copied twice");
`endif

endmodule
