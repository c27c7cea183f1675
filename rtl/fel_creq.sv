// Coherence request engine
module fel_creq
  import fel_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,

  input  logic [CTAB_N-1:0]        i_entry_valid,
  input  ctab_open_t [CTAB_N-1:0]  i_entry,
  input  logic                     i_opened_valid,
  input  ctab_idx_t                i_opened_idx,
  input  epoch_t                   i_epoch,

  output logic                     o_creq_valid,
  input  logic                     i_creq_ready,
  output creq_flit_t               o_creq_flit
);

endmodule
