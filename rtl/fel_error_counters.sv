// Protocol, AXI and directory parity error counters of the register block
module fel_error_counters
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  [PROTO_SRC_N-1:0] i_proto_err,
    input logic  [ CTAB_ERR_W-1:0] i_proto_err_count,
    input logic                    i_axi_rerr,
    input logic                    i_axi_berr,
    input logic                    i_dir_parity,
    input line_t                   i_dir_parity_line,

    output logic  [APB_DATA_W-1:0] o_proto_err_count,
    output logic  [APB_DATA_W-1:0] o_axi_rerr_count,
    output logic  [APB_DATA_W-1:0] o_axi_berr_count,
    output logic  [APB_DATA_W-1:0] o_dir_parity_count,
    output line_t                  o_dir_parity_line
);

  localparam int unsigned PROTO_INC_W = $clog2(PROTO_SRC_N + (1 << CTAB_ERR_W));

  function automatic logic [PROTO_INC_W-1:0] proto_total(logic [PROTO_SRC_N-1:0] bits,
                                                         logic [CTAB_ERR_W-1:0] count);
    logic [PROTO_INC_W-1:0] total;
    total = PROTO_INC_W'(count);
    for (int unsigned k = 0; k < PROTO_SRC_N; k++) begin
      total = total + PROTO_INC_W'(bits[k]);
    end
    return total;
  endfunction

  // Counters
  logic [PROTO_INC_W-1:0] proto_increment;

  assign proto_increment = proto_total(i_proto_err, i_proto_err_count);

  fel_sat_counter #(
      .WIDTH(APB_DATA_W),
      .INC_W(PROTO_INC_W)
  ) u_proto_err_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (1'b0),
      .i_increment(proto_increment),
      .o_count    (o_proto_err_count)
  );

  fel_sat_counter #(
      .WIDTH(APB_DATA_W),
      .INC_W(1)
  ) u_axi_rerr_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (1'b0),
      .i_increment(i_axi_rerr),
      .o_count    (o_axi_rerr_count)
  );

  fel_sat_counter #(
      .WIDTH(APB_DATA_W),
      .INC_W(1)
  ) u_axi_berr_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (1'b0),
      .i_increment(i_axi_berr),
      .o_count    (o_axi_berr_count)
  );

  fel_sat_counter #(
      .WIDTH(APB_DATA_W),
      .INC_W(1)
  ) u_dir_parity_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (1'b0),
      .i_increment(i_dir_parity),
      .o_count    (o_dir_parity_count)
  );

  // Line of the last directory parity error
  line_t dir_parity_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dir_parity_line_r <= '0;
    end else if (i_dir_parity) begin
      dir_parity_line_r <= i_dir_parity_line;
    end
  end

  assign o_dir_parity_line = dir_parity_line_r;

endmodule
