// Four-bank data array with SECDED and the read-modify-write wave
module fel_data
  import fel_pkg::*;
(
  input  logic                      i_clk,
  input  logic                      i_rst_n,

  // Command in D0
  input  logic                      i_cmd_valid,
  input  data_cmd_t                 i_cmd,

  // Fill data from the miss tracker
  output mshr_idx_t                 o_fill_rd_idx,
  output beat_t                     o_fill_rd_beat,
  input  data_t                     i_fill_rd_data,
  input  poison_t                   i_fill_rd_poison,

  // Beats to the response formatter, one port per bank
  output logic [BEATS-1:0]          o_beat_valid,
  output rsp_idx_t [BEATS-1:0]      o_beat_slot,
  output data_t [BEATS-1:0]         o_beat_data,
  output poison_t [BEATS-1:0]       o_beat_poison,

  // Victim beats to the write-back buffer, one port per bank
  output logic [BEATS-1:0]          o_wb_valid,
  output wb_idx_t [BEATS-1:0]       o_wb_idx,
  output data_t [BEATS-1:0]         o_wb_data,
  output poison_t [BEATS-1:0]       o_wb_poison,

  // Write passes in flight
  output logic [WPASS_N-1:0]        o_wpass_valid,
  output set_t [WPASS_N-1:0]        o_wpass_set,
  output way_t [WPASS_N-1:0]        o_wpass_way,
  output logic                      o_wpass_done_valid,
  output set_t                      o_wpass_done_set,

  // ECC events
  output logic                      o_ecc_corr_valid,
  output addr_t                     o_ecc_corr_addr,
  output logic [ECC_W-1:0]          o_ecc_corr_synd,
  output logic                      o_ecc_uncorr_valid,
  output addr_t                     o_ecc_uncorr_addr,
  output logic [ECC_W-1:0]          o_ecc_uncorr_synd
);

endmodule
