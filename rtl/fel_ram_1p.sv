// Single-port RAM wrapper: fakeram7_2048x39 tiles or a behavioural array
module fel_ram_1p #(
    parameter  int unsigned DEPTH     = 4096,
    parameter  int unsigned WIDTH     = 144,
    parameter  bit          USE_MACRO = 1'b1,
    localparam int unsigned ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned MACRO_ADDR_W = 11;

  if (USE_MACRO) begin : g_macro
    localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [PAD_W-1:0]            wdata_padded;
    logic [ ROWS-1:0][PAD_W-1:0] rdata_row;
    logic [ROW_W-1:0]            row_sel;
    logic [ROW_W-1:0]            read_row_r;

    if (DEPTH % MACRO_DEPTH != 0 || ADDR_W < MACRO_ADDR_W) begin : g_bad_depth
      $error("fel_ram_1p: depth %0d does not tile into %0d-row macros", DEPTH, MACRO_DEPTH);
    end

    assign wdata_padded = PAD_W'(i_wdata);

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // Output row of the last read
    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        read_row_r <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (i_ce && (row_sel == ROW_W'(unsigned'(row)))),
            .we_in  (i_we),
            .addr_in(i_addr[MACRO_ADDR_W-1:0]),
            .wd_in  (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign o_rdata = rdata_row[read_row_r][WIDTH-1:0];

  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
