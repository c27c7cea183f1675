// Saturating event counter, split in two halves for timing
//
// The low half adds the increment every cycle. The high half keeps its next value ready in a
// register of its own, so a carry out of the low half only selects between two registered values
// instead of rippling through the whole width. The count read at o_count is always exact and
// stops at all ones. A clear zeroes the count, and an increment in the same cycle counts after it.
module fel_sat_counter #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LOW_W = WIDTH / 2,
    parameter int unsigned INC_W = 4
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic [INC_W-1:0] i_increment,
    output logic [WIDTH-1:0] o_count
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [ LOW_W-1:0] low_r;
  logic [HIGH_W-1:0] high_r;
  logic [HIGH_W-1:0] high_next_r;
  logic              high_full_r;

  logic [ LOW_W-1:0] low_base;
  logic [   LOW_W:0] low_sum;
  logic              carry;
  logic              saturate;

  // Low half
  assign low_base = i_clear ? '0 : low_r;
  assign low_sum = {1'b0, low_base} + (LOW_W + 1)'(i_increment);
  assign carry = low_sum[LOW_W];

  // A carry into a full high half
  assign saturate = !i_clear && carry && high_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r       <= '0;
      high_r      <= '0;
      high_next_r <= HIGH_W'(1);
      high_full_r <= 1'b0;
    end else if (i_clear) begin
      low_r       <= low_sum[LOW_W-1:0];
      high_r      <= '0;
      high_next_r <= HIGH_W'(1);
      high_full_r <= 1'b0;
    end else if (saturate) begin
      low_r <= '1;
    end else if (carry) begin
      low_r       <= low_sum[LOW_W-1:0];
      high_r      <= high_next_r;
      high_next_r <= high_next_r + 1'b1;
      high_full_r <= &high_next_r;
    end else begin
      low_r <= low_sum[LOW_W-1:0];
    end
  end

  assign o_count = {high_r, low_r};

`ifndef SYNTHESIS
  // Registered high half in step
  property p_high_next;
    @(posedge i_clk) disable iff (!i_rst_n) high_next_r == high_r + 1'b1;
  endproperty
  a_high_next :
  assert property (p_high_next)
  else $error("precomputed high half out of step");

  property p_high_full;
    @(posedge i_clk) disable iff (!i_rst_n) high_full_r == (&high_r);
  endproperty
  a_high_full :
  assert property (p_high_full)
  else $error("full flag of the high half out of step");

  // Never backwards without a clear
  property p_monotonic;
    @(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> o_count >= $past(
        o_count
    );
  endproperty
  a_monotonic :
  assert property (p_monotonic)
  else $error("counter went backwards");
`endif

endmodule
