// Maintenance source of the ingress
//
// The flush walk and the scrub queue share one maintenance candidate, and they take turns while
// both wait. The candidate counts the cycles it waits for the port, and after PATIENCE cycles it
// is marked urgent so that the ingress lets it go ahead of requests and woken waiters.
module fel_ingress_maint
  import fel_pkg::*;
#(
    parameter int unsigned PATIENCE = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Flush walk operations
    input  logic     i_maint_valid,
    output logic     o_maint_ready,
    // The ingress assigns the slot and holder itself and reads only kind, req and the way fields
    // verilator lint_off UNUSEDSIGNAL
    input  pipe_op_t i_maint_op,
    // verilator lint_on UNUSEDSIGNAL

    // Lines to scrub, from the data array
    input  logic  i_scrub_valid,
    input  line_t i_scrub_line,
    output logic  o_scrub_drop,

    // Candidate
    output logic     o_valid,
    output logic     o_urgent,
    output op_kind_e o_kind,
    output req_t     o_req,
    output way_t     o_way,
    output logic     o_by_way,
    input  logic     i_grant,

    output logic o_scrub_valid
);

  localparam int unsigned SCRUB_DEPTH = 4;
  localparam int unsigned PATIENCE_W = $clog2(PATIENCE + 1);

  localparam logic [PATIENCE_W-1:0] PATIENCE_LIMIT = PATIENCE_W'(PATIENCE);

  // Scrub queue
  logic  scrub_valid;
  line_t scrub_line;
  logic  scrub_pop;

  fel_ingress_scrub #(
      .DEPTH(SCRUB_DEPTH)
  ) u_scrub_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_scrub_valid),
      .i_push_line (i_scrub_line),
      .o_drop      (o_scrub_drop),
      .o_valid     (scrub_valid),
      .o_line      (scrub_line),
      .i_pop       (scrub_pop)
  );

  assign o_scrub_valid = scrub_valid;

  // Flush walk and scrubs take turns while both wait
  logic scrub_turn_r;
  logic maint_is_scrub;

  assign o_valid        = i_maint_valid || scrub_valid;
  assign maint_is_scrub = scrub_valid && (!i_maint_valid || scrub_turn_r);

  always_comb begin
    o_kind   = i_maint_op.kind;
    o_req    = i_maint_op.req;
    o_way    = i_maint_op.maint_way;
    o_by_way = i_maint_op.by_way;
    if (maint_is_scrub) begin
      o_kind     = OPK_SCRUB;
      o_req      = '0;
      o_req.line = scrub_line;
      o_way      = '0;
      o_by_way   = 1'b0;
    end
  end

  assign o_maint_ready = i_grant && !maint_is_scrub;
  assign scrub_pop     = i_grant && maint_is_scrub;

  // Patience
  logic [PATIENCE_W-1:0] patience_r;
  logic [PATIENCE_W-1:0] patience_nxt;

  assign o_urgent = (patience_r == PATIENCE_LIMIT);

  always_comb begin
    patience_nxt = patience_r;
    if (!o_valid || i_grant) begin
      patience_nxt = '0;
    end else if (!o_urgent) begin
      patience_nxt = patience_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      patience_r   <= '0;
      scrub_turn_r <= 1'b0;
    end else begin
      patience_r <= patience_nxt;
      if (i_grant) begin
        scrub_turn_r <= !maint_is_scrub;
      end
    end
  end

`ifndef SYNTHESIS
  a_maint_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_ready |-> i_maint_valid)
  else $error("fel_ingress_maint: maintenance ready without an operation");
`endif

endmodule
