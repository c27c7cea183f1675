// DMA read buffer: four beat banks of flip-flop rows, written by row mask, one read port
module fel_dma_rbuf
  import fel_pkg::*;
(
    input logic i_clk,

    // Bank writes from the data unit
    input logic       [BEATS-1:0] i_we,
    input rbuf_mask_t [BEATS-1:0] i_rows,
    input data_t      [BEATS-1:0] i_data,
    input poison_t    [BEATS-1:0] i_poison,

    // Read of one row, combinational
    input  beat_t     i_read_bank,
    input  rbuf_idx_t i_read_row,
    output data_t     o_read_data,
    output poison_t   o_read_poison
);

  data_t   [DMA_RBUF_N-1:0] data_r  [BEATS];
  poison_t [DMA_RBUF_N-1:0] poison_r[BEATS];

  // Rows carry no reset, a slot reads a bank only after writing it
  always_ff @(posedge i_clk) begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      for (int unsigned row = 0; row < DMA_RBUF_N; row++) begin
        if (i_we[bank] && i_rows[bank][row]) begin
          data_r[bank][row]   <= i_data[bank];
          poison_r[bank][row] <= i_poison[bank];
        end
      end
    end
  end

  assign o_read_data   = data_r[i_read_bank][i_read_row];
  assign o_read_poison = poison_r[i_read_bank][i_read_row];

endmodule
