// A unit proof starts in reset, and its checks run from the first cycle after that reset
module fel_formal_reset_start (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_checking
);

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b1;
    end
  end

  assign o_checking = started_r && i_rst_n;

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end
`endif

endmodule
