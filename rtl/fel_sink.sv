// Acknowledgment and cleanup sink
module fel_sink
  import fel_pkg::*;
(
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic         i_ready,

  // Coherence acknowledgment port
  input  logic         i_cack_valid,
  output logic         o_cack_ready,
  input  cack_flit_t   i_cack_flit,

  // Cleanup port
  input  logic         i_clnup_valid,
  output logic         o_clnup_ready,
  input  clnup_flit_t  i_clnup_flit,

  // Coherence table
  output logic         o_ack_valid,
  output ctab_idx_t    o_ack_idx,
  output l1_id_t       o_ack_src,
  output line_t        o_sink_line,
  input  logic         i_sink_hit,
  input  ctab_idx_t    i_sink_idx,
  input  tx_type_e     i_sink_type,
  output logic         o_sink_dec_valid,
  output ctab_idx_t    o_sink_dec_idx,
  output logic         o_full_dec_valid,
  output ctab_idx_t    o_full_dec_idx,

  // Cleanups for the pipeline
  output logic         o_clnup_valid,
  input  logic         i_clnup_ready,
  output l1_id_t       o_clnup_src,
  output line_t        o_clnup_line,

  output logic         o_proto_err
);

endmodule
