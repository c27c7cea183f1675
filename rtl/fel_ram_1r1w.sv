// Two-port RAM wrapper with a write mask per segment: fakeregfile_128x64 tiles or a behavioural array
module fel_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned SEG_W  = 22,
    parameter  int unsigned SEGS   = 16,
    localparam int unsigned WIDTH  = SEG_W * SEGS,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,

    // Read, data in the next cycle
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,

    // Write
    input logic              i_wen,
    input logic [ADDR_W-1:0] i_waddr,
    input logic [ WIDTH-1:0] i_wdata,
    input logic [  SEGS-1:0] i_wmask
);

  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;

  // Macros only where whole 128-row tiles fit
  localparam bit USE_MACRO = (DEPTH >= MACRO_DEPTH) && (DEPTH % MACRO_DEPTH == 0);

  if (USE_MACRO) begin : g_macro
    localparam int unsigned ROWS = DEPTH / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [PAD_W-1:0]            wdata_padded;
    logic [PAD_W-1:0]            wmask_bits;
    // Padding columns above WIDTH are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ ROWS-1:0][PAD_W-1:0] rdata_row;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ROW_W-1:0]            read_row;
    logic [ROW_W-1:0]            write_row;
    logic [ROW_W-1:0]            read_row_r;

    always_comb begin
      wdata_padded = '0;
      wdata_padded[WIDTH-1:0] = i_wdata;
    end

    // Segment mask to bit mask
    always_comb begin
      wmask_bits = '0;
      for (int unsigned seg = 0; seg < SEGS; seg++) begin
        wmask_bits[seg*SEG_W+:SEG_W] = {SEG_W{i_wmask[seg]}};
      end
    end

    if (ROWS > 1) begin : g_rows
      assign read_row  = i_raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row = i_waddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        read_row_r <= read_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (i_ren && read_row == ROW_W'(unsigned'(row))),
            .raddr_in (i_raddr[MACRO_ADDR_W-1:0]),
            .rdata_out(rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (i_wen && write_row == ROW_W'(unsigned'(row))),
            .waddr_in (i_waddr[MACRO_ADDR_W-1:0]),
            .wdata_in (wdata_padded[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wmask_bits[col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign o_rdata = rdata_row[read_row_r][WIDTH-1:0];

  end else begin : g_behavioural
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wen) begin
        for (int unsigned seg = 0; seg < SEGS; seg++) begin
          if (i_wmask[seg]) begin
            mem[i_waddr][seg*SEG_W+:SEG_W] <= i_wdata[seg*SEG_W+:SEG_W];
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        rdata_r <= mem[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  // Address range
  a_raddr_range :
  assert property (@(posedge i_clk) i_ren |-> 32'(i_raddr) < DEPTH);
  a_waddr_range :
  assert property (@(posedge i_clk) i_wen |-> 32'(i_waddr) < DEPTH);
`endif

endmodule
