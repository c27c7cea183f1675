// Round-robin pick of one requester a cycle
module fel_rr_pick #(
    parameter int unsigned N     = 4,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_request,
    input  logic             i_advance,
    output logic             o_valid,
    output logic [    N-1:0] o_grant,
    output logic [IDX_W-1:0] o_idx
);

  // Requesters above the last grant; requester 0 never is, so the pointer keeps bits 1 and up
  logic [N-1:1] above_r;
  logic [N-1:1] above_nxt;
  logic [N-1:0] masked;
  logic [N-1:0] source;
  logic [N-1:0] grant;
  logic [N-1:1] after_grant;
  logic         below;
  logic         seen;

  // Lowest request above the last grant, else the lowest overall
  always_comb begin
    masked = i_request & {above_r, 1'b0};
    source = (|masked) ? masked : i_request;

    grant  = '0;
    below  = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      grant[i] = source[i] & ~below;
      below    = below | source[i];
    end

    o_valid = |i_request;
    o_grant = grant;
    o_idx   = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant[i]) begin
        o_idx = o_idx | IDX_W'(i);
      end
    end
  end

  // Pointer past the grant
  always_comb begin
    seen = grant[0];
    for (int unsigned i = 1; i < N; i++) begin
      after_grant[i] = seen;
      seen           = seen | grant[i];
    end
    above_nxt = (i_advance && o_valid) ? after_grant : above_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '0;
    end else begin
      above_r <= above_nxt;
    end
  end

  if (N < 2) begin : g_bad_n
    $error("fel_rr_pick: N must be at least 2");
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("fel_rr_pick: more than one grant");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~i_request) == '0)
  else $error("fel_rr_pick: grant without request");

  // Round-robin order: while a requester above the last grant waits, the grant goes above it
  a_grant_above :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_request[N-1:1] & above_r) != '0 |-> (grant[N-1:1] & above_r) != '0)
  else $error("fel_rr_pick: grant below the last one while a requester above it waits");
`endif

endmodule
