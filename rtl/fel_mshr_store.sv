// Line storage of the miss tracker
module fel_mshr_store
  import fel_pkg::*;
(
    input logic i_clk,

    // One R beat
    input logic      i_beat_we,
    input mshr_idx_t i_beat_idx,
    input beat_t     i_beat_num,
    input data_t     i_beat_data,
    input poison_t   i_beat_poison,

    // Whole line from the write-back buffer
    input logic                  i_line_we,
    input mshr_idx_t             i_line_idx,
    input data_t     [BEATS-1:0] i_line_data,
    input poison_t   [BEATS-1:0] i_line_poison,

    // Fill read
    input  mshr_idx_t i_rd_idx,
    input  beat_t     i_rd_beat,
    output data_t     o_rd_data,
    output poison_t   o_rd_poison
);

  // We keep the lines in flip-flops rather than a RAM. An R beat can land in any entry every cycle
  // while a write-back copy writes all four beats of another entry. The fill read is
  // combinational, and the data array registers the beat a cycle before its bank writes it.
  data_t   data_r  [MSHR_N][BEATS];
  poison_t poison_r[MSHR_N][BEATS];

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      for (int unsigned b = 0; b < BEATS; b++) begin
        if (i_line_we && i_line_idx == mshr_idx_t'(e)) begin
          data_r[e][b]   <= i_line_data[b];
          poison_r[e][b] <= i_line_poison[b];
        end else if (i_beat_we && i_beat_idx == mshr_idx_t'(e) && i_beat_num == beat_t'(b)) begin
          data_r[e][b]   <= i_beat_data;
          poison_r[e][b] <= i_beat_poison;
        end
      end
    end
  end

  always_comb begin
    o_rd_data   = '0;
    o_rd_poison = '0;
    for (int unsigned e = 0; e < MSHR_N; e++) begin
      for (int unsigned b = 0; b < BEATS; b++) begin
        if (i_rd_idx == mshr_idx_t'(e) && i_rd_beat == beat_t'(b)) begin
          o_rd_data   = o_rd_data | data_r[e][b];
          o_rd_poison = o_rd_poison | poison_r[e][b];
        end
      end
    end
  end

endmodule
