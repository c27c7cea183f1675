// Beat address step of an accepted DMA burst, and the active lanes of the current beat
module fel_dma_beat
  import fel_pkg::*;
(
    input  logic [OFFSET_W-1:0] i_offset,
    input  logic [         2:0] i_size,
    input  logic [         1:0] i_burst,
    input  logic [         3:0] i_wrap_len,
    output logic [OFFSET_W-1:0] o_next,
    output be_t                 o_lanes
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned LANE_W = $clog2(BE_W);

  logic [OFFSET_W-1:0] size_low;
  logic [OFFSET_W-1:0] step;
  logic [OFFSET_W-1:0] wrap_mask;
  logic [OFFSET_W-1:0] incr_next;
  logic [  LANE_W-1:0] first_lane;
  logic [  LANE_W-1:0] last_lane;

  // Step to the next container, wrapping inside N*S for WRAP
  always_comb begin
    size_low  = OFFSET_W'((8'd1 << i_size) - 8'd1);
    step      = size_low + OFFSET_W'(1'b1);
    wrap_mask = OFFSET_W'(({4'd0, i_wrap_len} << i_size) | {2'd0, size_low});
    incr_next = (i_offset & ~size_low) + step;

    if (i_burst == BURST_FIXED) begin
      o_next = i_offset;
    end else if (i_burst == BURST_WRAP) begin
      o_next = (i_offset & ~wrap_mask) | (incr_next & wrap_mask);
    end else begin
      o_next = incr_next;
    end
  end

  // From the address to the end of its container
  always_comb begin
    first_lane = i_offset[LANE_W-1:0];
    last_lane  = i_offset[LANE_W-1:0] | size_low[LANE_W-1:0];
    for (int unsigned lane = 0; lane < BE_W; lane++) begin
      o_lanes[lane] = LANE_W'(lane) >= first_lane && LANE_W'(lane) <= last_lane;
    end
  end

endmodule
