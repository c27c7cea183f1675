// Write-back buffer, pending-write list and AXI write engine
module fel_wbuf
  import fel_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // Allocation, P3
  output logic [WB_N-1:0]       o_free_lb,
  output logic [PWL_N-1:0]      o_free_pwl,
  input  logic                  i_alloc_valid,
  input  wb_idx_t               i_alloc_lb,
  input  pwl_idx_t              i_alloc_pwl,
  input  line_t                 i_alloc_line,

  // Victim beats from the data array, one port per bank
  input  logic [BEATS-1:0]      i_wb_valid,
  input  wb_idx_t [BEATS-1:0]   i_wb_idx,
  input  data_t [BEATS-1:0]     i_wb_data,
  input  poison_t [BEATS-1:0]   i_wb_poison,

  // Miss tracker
  input  line_t                 i_lookup_line,
  output logic                  o_lookup_lb_hit,
  output wb_idx_t               o_lookup_lb_idx,
  output logic                  o_lookup_pwl_hit,
  output pwl_idx_t              o_lookup_pwl_idx,
  output logic [WB_N-1:0]       o_lb_complete,
  input  wb_idx_t               i_lb_rd_idx,
  output data_t [BEATS-1:0]     o_lb_rd_data,
  output poison_t [BEATS-1:0]   o_lb_rd_poison,
  input  logic [WB_N-1:0]       i_lb_pin,
  output logic                  o_b_done_valid,
  output pwl_idx_t              o_b_done_idx,

  // Wake-up
  output logic                  o_free_pulse,
  output logic                  o_idle,

  // AXI4 write address
  output logic                  o_axi_awvalid,
  input  logic                  i_axi_awready,
  output logic [AXI_ID_W-1:0]   o_axi_awid,
  output addr_t                 o_axi_awaddr,
  output logic [7:0]            o_axi_awlen,
  output logic [2:0]            o_axi_awsize,
  output logic [1:0]            o_axi_awburst,
  output logic [3:0]            o_axi_awcache,
  output logic [2:0]            o_axi_awprot,

  // AXI4 write data
  output logic                  o_axi_wvalid,
  input  logic                  i_axi_wready,
  output data_t                 o_axi_wdata,
  output be_t                   o_axi_wstrb,
  output logic                  o_axi_wlast,
  output logic [AXI_USER_W-1:0] o_axi_wuser,

  // AXI4 write response
  input  logic                  i_axi_bvalid,
  output logic                  o_axi_bready,
  input  logic [AXI_ID_W-1:0]   i_axi_bid,
  input  logic [1:0]            i_axi_bresp,

  output logic                  o_berr
);

endmodule
