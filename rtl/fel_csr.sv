// APB4 control and status registers
module fel_csr
  import fel_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  slice_t                  i_slice_id,
  input  logic                    i_ready,

  // APB4 slave
  input  logic                    i_apb_psel,
  input  logic                    i_apb_penable,
  input  logic                    i_apb_pwrite,
  input  logic [APB_ADDR_W-1:0]   i_apb_paddr,
  input  logic [APB_DATA_W-1:0]   i_apb_pwdata,
  input  logic [3:0]              i_apb_pstrb,
  input  logic [2:0]              i_apb_pprot,
  output logic                    o_apb_pready,
  output logic [APB_DATA_W-1:0]   o_apb_prdata,
  output logic                    o_apb_pslverr,

  // Configuration
  output threshold_t              o_threshold,
  output logic [CNT_W-1:0]        o_l1_present,

  // Flush control
  output logic                    o_flush_start,
  output logic                    o_flush_range,
  output line_t                   o_flush_base,
  output line_t                   o_flush_limit,
  input  logic                    i_flush_busy,
  input  logic                    i_flush_done,

  // Events
  input  logic [PROTO_SRC_N-1:0]  i_proto_err,
  input  logic                    i_ecc_corr_valid,
  input  addr_t                   i_ecc_corr_addr,
  input  logic [ECC_W-1:0]        i_ecc_corr_synd,
  input  logic                    i_ecc_uncorr_valid,
  input  addr_t                   i_ecc_uncorr_addr,
  input  logic [ECC_W-1:0]        i_ecc_uncorr_synd,
  input  logic                    i_axi_rerr,
  input  logic                    i_axi_berr,
  input  logic                    i_dir_parity,
  input  epoch_t                  i_epoch,

  output logic                    o_irq
);

endmodule
