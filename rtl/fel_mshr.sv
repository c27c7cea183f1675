// Miss tracker and AXI read engine
module fel_mshr
  import fel_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // Lookup, P1
  input  line_t                 i_lookup_line,
  input  set_t                  i_lookup_set,
  output logic                  o_lookup_hit,
  output mshr_idx_t             o_lookup_idx,
  output logic                  o_lookup_mergeable,
  output way_mask_t             o_way_lock,
  output logic [MSHR_N-1:0]     o_free,

  // Commands, P3
  input  logic                  i_alloc_valid,
  input  mshr_idx_t             i_alloc_idx,
  input  mshr_alloc_t           i_alloc,
  input  logic                  i_merge_valid,
  input  mshr_idx_t             i_merge_idx,
  input  rsp_target_t           i_merge_target,
  input  logic                  i_fill_done_valid,
  input  mshr_idx_t             i_fill_done_idx,

  // Fill requests to the ingress
  output logic                  o_fill_valid,
  input  logic                  i_fill_ready,
  output fill_req_t             o_fill,

  // Fill data to the data array
  input  mshr_idx_t             i_fill_rd_idx,
  input  beat_t                 i_fill_rd_beat,
  output data_t                 o_fill_rd_data,
  output poison_t               o_fill_rd_poison,

  // Victim invalidation done
  input  logic                  i_ctab_notify_valid,
  input  mshr_idx_t             i_ctab_notify_idx,

  // Entry freed
  output logic                  o_free_valid,
  output line_t                 o_free_line,

  // Write-back buffer
  output line_t                 o_wb_lookup_line,
  input  logic                  i_wb_lookup_lb_hit,
  input  wb_idx_t               i_wb_lookup_lb_idx,
  input  logic                  i_wb_lookup_pwl_hit,
  input  pwl_idx_t              i_wb_lookup_pwl_idx,
  input  logic [WB_N-1:0]       i_wb_lb_complete,
  output wb_idx_t               o_wb_lb_rd_idx,
  input  data_t [BEATS-1:0]     i_wb_lb_rd_data,
  input  poison_t [BEATS-1:0]   i_wb_lb_rd_poison,
  output logic [WB_N-1:0]       o_wb_lb_pin,
  input  logic                  i_wb_b_done_valid,
  input  pwl_idx_t              i_wb_b_done_idx,

  // AXI4 read address
  output logic                  o_axi_arvalid,
  input  logic                  i_axi_arready,
  output logic [AXI_ID_W-1:0]   o_axi_arid,
  output addr_t                 o_axi_araddr,
  output logic [7:0]            o_axi_arlen,
  output logic [2:0]            o_axi_arsize,
  output logic [1:0]            o_axi_arburst,
  output logic [3:0]            o_axi_arcache,
  output logic [2:0]            o_axi_arprot,

  // AXI4 read data
  input  logic                  i_axi_rvalid,
  output logic                  o_axi_rready,
  input  logic [AXI_ID_W-1:0]   i_axi_rid,
  input  data_t                 i_axi_rdata,
  input  logic [1:0]            i_axi_rresp,
  input  logic                  i_axi_rlast,
  input  logic [AXI_USER_W-1:0] i_axi_ruser,

  output logic                  o_rerr
);

endmodule
