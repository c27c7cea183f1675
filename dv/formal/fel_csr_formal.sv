// Unit proof harness of the register block's L1_PRESENT range, DMA error capture and flush range
//
// The APB port runs legal transfers from free inputs (a setup cycle, then one access cycle with
// the same address, direction, data and strobes, since the block has no wait states). Every
// other input is free.
module fel_csr_formal
  import fel_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_ready,
    input logic                         i_apb_start,
    input logic                         i_apb_pwrite,
    input logic       [ APB_ADDR_W-1:0] i_apb_paddr,
    input logic       [ APB_DATA_W-1:0] i_apb_pwdata,
    input logic       [            3:0] i_apb_pstrb,
    input logic                         i_flush_busy,
    input logic                         i_flush_done,
    input logic       [PROTO_SRC_N-1:0] i_proto_err,
    input logic       [ CTAB_ERR_W-1:0] i_proto_err_count,
    input logic       [ECC_EVENT_W-1:0] i_ecc_corr_count,
    input addr_t                        i_ecc_corr_addr,
    input logic       [      ECC_W-1:0] i_ecc_corr_synd,
    input logic       [ECC_EVENT_W-1:0] i_ecc_uncorr_count,
    input addr_t                        i_ecc_uncorr_addr,
    input logic       [      ECC_W-1:0] i_ecc_uncorr_synd,
    input logic                         i_scrub_drop,
    input logic                         i_axi_rerr,
    input logic                         i_axi_berr,
    input logic                         i_dir_parity,
    input line_t                        i_dir_parity_line,
    input epoch_t                       i_epoch,
    input logic                         i_dma_rd_err_valid,
    input addr_t                        i_dma_rd_err_addr,
    input logic       [   DMA_ID_W-1:0] i_dma_rd_err_id,
    input logic                         i_dma_rd_err_slverr,
    input logic                         i_dma_wr_err_valid,
    input addr_t                        i_dma_wr_err_addr,
    input logic       [   DMA_ID_W-1:0] i_dma_wr_err_id,
    input logic                         i_dma_wr_err_slverr,
    input logic                         i_class_miss_valid,
    input req_class_t                   i_class_miss_class
);

  // Reset in the first cycle
  logic checking;

  fel_formal_reset_start u_reset_start (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_checking(checking)
  );

  // APB transfers
  logic                  psel_r;
  logic                  access_r;
  logic                  write_r;
  logic [APB_ADDR_W-1:0] addr_r;
  logic [APB_DATA_W-1:0] wdata_r;
  logic [           3:0] strb_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      psel_r   <= 1'b0;
      access_r <= 1'b0;
    end else if (psel_r && !access_r) begin
      access_r <= 1'b1;
    end else begin
      psel_r   <= i_apb_start;
      access_r <= 1'b0;
    end
    if (!psel_r || access_r) begin
      write_r <= i_apb_pwrite;
      addr_r  <= i_apb_paddr;
      wdata_r <= i_apb_pwdata;
      strb_r  <= i_apb_pstrb;
    end
  end

  logic  [CNT_W-1:0] l1_present;
  logic              flush_range;
  line_t             flush_base;
  line_t             flush_limit;

  fel_csr u_csr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_slice_id         (slice_t'(0)),
      .i_ready            (i_ready),
      .i_apb_psel         (psel_r),
      .i_apb_penable      (access_r),
      .i_apb_pwrite       (write_r),
      .i_apb_paddr        (addr_r),
      .i_apb_pwdata       (wdata_r),
      .i_apb_pstrb        (strb_r),
      .i_apb_pprot        (3'b000),
      .o_apb_pready       (),
      .o_apb_prdata       (),
      .o_apb_pslverr      (),
      .o_threshold        (),
      .o_l1_present       (l1_present),
      .o_flush_start      (),
      .o_flush_range      (flush_range),
      .o_flush_base       (flush_base),
      .o_flush_limit      (flush_limit),
      .i_flush_busy       (i_flush_busy),
      .i_flush_done       (i_flush_done),
      .i_proto_err        (i_proto_err),
      .i_proto_err_count  (i_proto_err_count),
      .i_ecc_corr_count   (i_ecc_corr_count),
      .i_ecc_corr_addr    (i_ecc_corr_addr),
      .i_ecc_corr_synd    (i_ecc_corr_synd),
      .i_ecc_uncorr_count (i_ecc_uncorr_count),
      .i_ecc_uncorr_addr  (i_ecc_uncorr_addr),
      .i_ecc_uncorr_synd  (i_ecc_uncorr_synd),
      .i_scrub_drop       (i_scrub_drop),
      .i_axi_rerr         (i_axi_rerr),
      .i_axi_berr         (i_axi_berr),
      .i_dir_parity       (i_dir_parity),
      .i_dir_parity_line  (i_dir_parity_line),
      .i_epoch            (i_epoch),
      .i_dma_rd_err_valid (i_dma_rd_err_valid),
      .i_dma_rd_err_addr  (i_dma_rd_err_addr),
      .i_dma_rd_err_id    (i_dma_rd_err_id),
      .i_dma_rd_err_slverr(i_dma_rd_err_slverr),
      .i_dma_wr_err_valid (i_dma_wr_err_valid),
      .i_dma_wr_err_addr  (i_dma_wr_err_addr),
      .i_dma_wr_err_id    (i_dma_wr_err_id),
      .i_dma_wr_err_slverr(i_dma_wr_err_slverr),
      .o_l1_class         (),
      .o_dma_rd_class     (),
      .o_dma_wr_class     (),
      .o_way_mask         (),
      .o_way_mask_write   (),
      .i_class_miss_valid (i_class_miss_valid),
      .i_class_miss_class (i_class_miss_class),
      .o_irq              ()
  );

  // FLUSH_BUSY as STATUS reads it, and the flush registers, one cycle back
  logic  busy_before_r;
  logic  range_before_r;
  line_t base_before_r;
  line_t limit_before_r;

  always_ff @(posedge i_clk) begin
    busy_before_r  <= checking && u_csr.flush_busy;
    range_before_r <= flush_range;
    base_before_r  <= flush_base;
    limit_before_r <= flush_limit;
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_csr_flush_range_held :
      assert (!busy_before_r || (flush_range == range_before_r && flush_base == base_before_r &&
          flush_limit == limit_before_r));
      a_csr_l1_present_range : assert (l1_present != '0 && l1_present <= CNT_W'(L1_COUNT));
      // A counted refusal is always captured, and a clear empties both
      a_csr_dma_err_held : assert ((u_csr.dma_err_count != '0) == u_csr.dma_err_valid);
      // The split counter's own invariants, which the induction needs
      a_csr_dma_count_next :
      assert (u_csr.u_dma_error_log.u_dma_err_count.high_next_r ==
          u_csr.u_dma_error_log.u_dma_err_count.high_r + 1'b1);
      a_csr_dma_count_full :
      assert (u_csr.u_dma_error_log.u_dma_err_count.high_full_r ==
          (&u_csr.u_dma_error_log.u_dma_err_count.high_r));
    end
  end
`endif

endmodule
