// Coherence table: open transactions, answer counts and deferred responses
module fel_ctab
  import fel_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic [CNT_W-1:0]         i_l1_present,

  // Allocation, P3
  output logic [CTAB_N-1:0]        o_free,
  input  logic                     i_open_valid,
  input  ctab_idx_t                i_open_idx,
  input  ctab_open_t               i_open,

  // Pipeline lookup, P1
  input  line_t                    i_lookup_line,
  input  set_t                     i_lookup_set,
  output logic                     o_lookup_hit,
  output ctab_idx_t                o_lookup_idx,
  output tx_type_e                 o_lookup_type,
  output way_mask_t                o_way_lock,

  // Sink lookup for plain cleanups
  input  line_t                    i_sink_line,
  output logic                     o_sink_hit,
  output ctab_idx_t                o_sink_idx,
  output tx_type_e                 o_sink_type,

  // Answers
  input  logic                     i_ack_valid,
  input  ctab_idx_t                i_ack_idx,
  input  l1_id_t                   i_ack_src,
  input  logic                     i_sink_dec_valid,
  input  ctab_idx_t                i_sink_dec_idx,
  input  logic                     i_full_dec_valid,
  input  ctab_idx_t                i_full_dec_idx,
  input  logic                     i_pipe_dec_valid,
  input  ctab_idx_t                i_pipe_dec_idx,

  // Entries for the request engine
  output logic [CTAB_N-1:0]        o_entry_valid,
  output ctab_open_t [CTAB_N-1:0]  o_entry,
  output logic                     o_opened_valid,
  output ctab_idx_t                o_opened_idx,

  // Completions
  output logic                     o_cpl_valid,
  output held_rsp_t                o_cpl,
  input  logic                     i_cpl_ready,
  output logic                     o_mshr_notify_valid,
  output mshr_idx_t                o_mshr_notify_idx,

  // Entry freed
  output logic                     o_free_valid,
  output line_t                    o_free_line,

  output epoch_t                   o_epoch,
  output logic                     o_idle,
  output logic                     o_proto_err
);

endmodule
