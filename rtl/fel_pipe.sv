// Lookup and decision pipeline P0 to P3 with the tag and directory arrays
module fel_pipe
  import fel_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  output logic                   o_ready,
  input  threshold_t             i_threshold,
  input  epoch_t                 i_epoch,

  // From the ingress
  input  logic                   i_op_valid,
  input  pipe_op_t               i_op,
  input  hold_t                  i_hold,
  input  set_t                   i_hold_set,

  // To the ingress
  output logic                   o_p2_valid,
  output p2_outcome_t            o_p2,
  output logic                   o_rsp_return,

  // Coherence table lookup, P1
  output line_t                  o_ctab_lookup_line,
  output set_t                   o_ctab_lookup_set,
  input  logic                   i_ctab_lookup_hit,
  input  ctab_idx_t              i_ctab_lookup_idx,
  input  tx_type_e               i_ctab_lookup_type,
  input  way_mask_t              i_ctab_way_lock,
  input  logic [CTAB_N-1:0]      i_ctab_free,

  // Coherence table commands, P3
  output logic                   o_ctab_open_valid,
  output ctab_idx_t              o_ctab_open_idx,
  output ctab_open_t             o_ctab_open,
  output logic                   o_ctab_dec_valid,
  output ctab_idx_t              o_ctab_dec_idx,

  // Miss tracker lookup, P1
  output line_t                  o_mshr_lookup_line,
  output set_t                   o_mshr_lookup_set,
  input  logic                   i_mshr_lookup_hit,
  input  mshr_idx_t              i_mshr_lookup_idx,
  input  logic                   i_mshr_lookup_mergeable,
  input  way_mask_t              i_mshr_way_lock,
  input  logic [MSHR_N-1:0]      i_mshr_free,

  // Miss tracker commands, P3
  output logic                   o_mshr_alloc_valid,
  output mshr_idx_t              o_mshr_alloc_idx,
  output mshr_alloc_t            o_mshr_alloc,
  output logic                   o_mshr_merge_valid,
  output mshr_idx_t              o_mshr_merge_idx,
  output rsp_target_t            o_mshr_merge_target,
  output logic                   o_mshr_fill_done_valid,
  output mshr_idx_t              o_mshr_fill_done_idx,

  // Write-back buffer
  input  logic [WB_N-1:0]        i_wb_free_lb,
  input  logic [PWL_N-1:0]       i_wb_free_pwl,
  output logic                   o_wb_alloc_valid,
  output wb_idx_t                o_wb_alloc_lb,
  output pwl_idx_t               o_wb_alloc_pwl,
  output line_t                  o_wb_alloc_line,

  // Data array
  output logic                   o_data_cmd_valid,
  output data_cmd_t              o_data_cmd,
  input  logic [WPASS_N-1:0]     i_wpass_valid,
  input  set_t [WPASS_N-1:0]     i_wpass_set,
  input  way_t [WPASS_N-1:0]     i_wpass_way,

  // Response formatter
  output logic                   o_rsp_cmd_valid,
  output rsp_cmd_t               o_rsp_cmd,
  input  rsp_idx_t               i_rsp_alloc_slot,

  // Events
  output logic                   o_proto_err,
  output logic                   o_dir_parity_err
);

endmodule
