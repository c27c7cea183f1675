// Request, cleanup, fill and maintenance arbitration into the pipeline
module fel_ingress
  import fel_pkg::*;
(
  input  logic        i_clk,
  input  logic        i_rst_n,
  input  slice_t      i_slice_id,
  input  logic        i_ready,

  // Direct request port
  input  logic        i_dreq_valid,
  output logic        o_dreq_ready,
  input  dreq_flit_t  i_dreq_flit,

  // Cleanups not counted by the sink
  input  logic        i_clnup_valid,
  output logic        o_clnup_ready,
  input  l1_id_t      i_clnup_src,
  input  line_t       i_clnup_line,

  // Fills from the miss tracker
  input  logic        i_fill_valid,
  output logic        o_fill_ready,
  input  fill_req_t   i_fill,

  // Maintenance operations (flush walk, scrub)
  input  logic        i_maint_valid,
  output logic        o_maint_ready,
  input  pipe_op_t    i_maint_op,

  // Pipeline P0
  output logic        o_op_valid,
  output pipe_op_t    o_op,

  // P2 outcome of slotted operations
  input  logic        i_p2_valid,
  input  p2_outcome_t i_p2,

  // Response space credits
  input  logic        i_rsp_return,
  input  logic        i_rsp_slot_free,

  // Wake-up events
  input  logic        i_ctab_free_valid,
  input  line_t       i_ctab_free_line,
  input  logic        i_mshr_free_valid,
  input  line_t       i_mshr_free_line,
  input  logic        i_wb_free,
  input  logic        i_wpass_done_valid,
  input  set_t        i_wpass_done_set,

  // Resources held for woken waiters
  output hold_t       o_hold,
  output set_t        o_hold_set,

  output logic        o_idle
);

endmodule
