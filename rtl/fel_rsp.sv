// Direct response formatter
module fel_rsp
  import fel_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // Commands, P3
  input  logic                  i_cmd_valid,
  input  rsp_cmd_t              i_cmd,
  output rsp_idx_t              o_alloc_slot,

  // Beats from the data array, one port per bank
  input  logic [BEATS-1:0]      i_beat_valid,
  input  rsp_idx_t [BEATS-1:0]  i_beat_slot,
  input  data_t [BEATS-1:0]     i_beat_data,
  input  poison_t [BEATS-1:0]   i_beat_poison,

  // Completions from the coherence table
  input  logic                  i_cpl_valid,
  input  held_rsp_t             i_cpl,
  output logic                  o_cpl_ready,

  // Direct response port
  output logic                  o_drsp_valid,
  input  logic                  i_drsp_ready,
  output drsp_flit_t            o_drsp_flit,

  output logic                  o_slot_free
);

endmodule
