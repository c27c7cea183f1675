// DMA write buffer: four beat banks of line rows behind the RAM wrapper, and a byte mask per line
module fel_dma_wbuf
  import fel_pkg::*;
(
    input logic i_clk,

    // Mask clear when a slot takes its AW
    input logic      i_clear,
    input wbuf_idx_t i_clear_slot,

    // W beat
    input logic      i_we,
    input wbuf_idx_t i_slot,
    input beat_t     i_beat,
    input data_t     i_data,
    input be_t       i_be,

    // Bank reads, data and mask in the next cycle
    input  logic      [BEATS-1:0] i_re,
    input  wbuf_idx_t [BEATS-1:0] i_rd_slot,
    output data_t     [BEATS-1:0] o_data,
    output be_t       [BEATS-1:0] o_be,

    output logic [DMA_WBUF_N-1:0] o_full
);

  typedef logic [LINE_BYTES-1:0] line_mask_t;

  line_mask_t [DMA_WBUF_N-1:0] mask_r;
  be_t        [     BEATS-1:0] be_r;

  // Rows
  for (genvar bank = 0; bank < BEATS; bank++) begin : g_bank
    fel_ram_1r1w #(
        .DEPTH(DMA_WBUF_N),
        .SEG_W(8),
        .SEGS (BE_W)
    ) u_rows (
        .i_clk  (i_clk),
        .i_ren  (i_re[bank]),
        .i_raddr(i_rd_slot[bank]),
        .o_rdata(o_data[bank]),
        .i_wen  (i_we && i_beat == beat_t'(bank)),
        .i_waddr(i_slot),
        .i_wdata(i_data),
        .i_wmask(i_be)
    );
  end

  // Masks
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      mask_r[i_clear_slot] <= '0;
    end
    if (i_we) begin
      mask_r[i_slot][32'(i_beat)*BE_W+:BE_W] <= mask_r[i_slot][32'(i_beat)*BE_W+:BE_W] | i_be;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned bank = 0; bank < BEATS; bank++) begin
      if (i_re[bank]) begin
        be_r[bank] <= mask_r[i_rd_slot[bank]][bank*BE_W+:BE_W];
      end
    end
  end

  assign o_be = be_r;

  always_comb begin
    for (int unsigned slot = 0; slot < DMA_WBUF_N; slot++) begin
      o_full[slot] = &mask_r[slot];
    end
  end

`ifndef SYNTHESIS
  // A slot takes its AW and its beats at different times
  a_clear_write :
  assert property (@(posedge i_clk) i_clear && i_we |-> i_clear_slot != i_slot)
  else $error("fel_dma_wbuf: mask cleared and written in one cycle");

  // A slot is read only between its last beat and its reuse
  for (genvar bank = 0; bank < BEATS; bank++) begin : g_read_checks
    a_read_write :
    assert property (@(posedge i_clk)
      i_re[bank] |-> !(i_we && i_slot == i_rd_slot[bank]) && !(i_clear && i_clear_slot == i_rd_slot[bank]))
    else $error("fel_dma_wbuf: slot read while its beats or its AW arrive");
  end
`endif

endmodule
