// Count and first-error capture of refused DMA bursts
module fel_dma_error_log
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic  [         1:0] i_increment,
    input addr_t                i_addr,
    input logic  [DMA_ID_W-1:0] i_id,
    input logic                 i_write,
    input logic                 i_slverr,

    output logic  [APB_DATA_W-1:0] o_count,
    output logic                   o_valid,
    output addr_t                  o_addr,
    output logic  [  DMA_ID_W-1:0] o_id,
    output logic                   o_write,
    output logic                   o_slverr
);

  logic                 dma_err_valid_r;
  addr_t                dma_err_addr_r;
  logic  [DMA_ID_W-1:0] dma_err_id_r;
  logic                 dma_err_write_r;
  logic                 dma_err_slverr_r;

  // A refusal in the cycle of a clear is counted and captured after it
  logic                 dma_err_armed;

  assign dma_err_armed = i_clear | ~dma_err_valid_r;

  fel_sat_counter #(
      .WIDTH(APB_DATA_W),
      .INC_W(2)
  ) u_dma_err_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_increment(i_increment),
      .o_count    (o_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dma_err_valid_r  <= 1'b0;
      dma_err_addr_r   <= '0;
      dma_err_id_r     <= '0;
      dma_err_write_r  <= 1'b0;
      dma_err_slverr_r <= 1'b0;
    end else if (i_increment != '0 && dma_err_armed) begin
      dma_err_valid_r  <= 1'b1;
      dma_err_addr_r   <= i_addr;
      dma_err_id_r     <= i_id;
      dma_err_write_r  <= i_write;
      dma_err_slverr_r <= i_slverr;
    end else if (i_clear) begin
      dma_err_valid_r  <= 1'b0;
      dma_err_addr_r   <= '0;
      dma_err_id_r     <= '0;
      dma_err_write_r  <= 1'b0;
      dma_err_slverr_r <= 1'b0;
    end
  end

  assign o_valid  = dma_err_valid_r;
  assign o_addr   = dma_err_addr_r;
  assign o_id     = dma_err_id_r;
  assign o_write  = dma_err_write_r;
  assign o_slverr = dma_err_slverr_r;

`ifndef SYNTHESIS
  // An empty capture reads zero
  property p_dma_err_empty;
    @(posedge i_clk) disable iff (!i_rst_n)
    !dma_err_valid_r |-> dma_err_addr_r == '0 && dma_err_id_r == '0 && !dma_err_write_r
        && !dma_err_slverr_r;
  endproperty
  a_dma_err_empty :
  assert property (p_dma_err_empty)
  else $error("DMA error capture holds a burst without VALID");
`endif

endmodule
