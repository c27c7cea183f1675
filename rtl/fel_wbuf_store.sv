// Line buffers of the write-back buffer
module fel_wbuf_store
  import fel_pkg::*;
(
    input logic i_clk,

    // Victim beats, beat k on port k
    input  logic [BEATS-1:0]    i_we,
    input  wb_idx_t [BEATS-1:0] i_idx,
    input  data_t [BEATS-1:0]   i_data,
    input  poison_t [BEATS-1:0] i_poison,

    // W beat read
    input  wb_idx_t i_beat_rd_idx,
    input  beat_t   i_beat_rd_num,
    output data_t   o_beat_rd_data,
    output poison_t o_beat_rd_poison,

    // Whole-line read for the miss tracker
    input  wb_idx_t             i_line_rd_idx,
    output data_t   [BEATS-1:0] o_line_rd_data,
    output poison_t [BEATS-1:0] o_line_rd_poison
);

  // We keep the buffers in flip-flops rather than a RAM. All four bank ports can write in one
  // cycle, and the miss tracker reads a whole line combinationally next to the W read.
  data_t   data_r  [WB_N][BEATS];
  poison_t poison_r[WB_N][BEATS];

  always_ff @(posedge i_clk) begin
    for (int unsigned b = 0; b < BEATS; b++) begin
      if (i_we[b]) begin
        data_r[i_idx[b]][b]   <= i_data[b];
        poison_r[i_idx[b]][b] <= i_poison[b];
      end
    end
  end

  assign o_beat_rd_data   = data_r[i_beat_rd_idx][i_beat_rd_num];
  assign o_beat_rd_poison = poison_r[i_beat_rd_idx][i_beat_rd_num];

  always_comb begin
    for (int unsigned b = 0; b < BEATS; b++) begin
      o_line_rd_data[b]   = data_r[i_line_rd_idx][b];
      o_line_rd_poison[b] = poison_r[i_line_rd_idx][b];
    end
  end

endmodule
