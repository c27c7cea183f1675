// Unit testbench of the single-port RAM wrapper in its macro and array forms
module tb_fel_ram_1p;

  localparam int unsigned DEPTH = 4096;
  localparam int unsigned WIDTH = 144;
  localparam int unsigned SMALL_DEPTH = 4;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CYCLES = 20000;

  logic              clk;
  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata_macro;
  logic [ WIDTH-1:0] rdata_array;
  logic [ WIDTH-1:0] rdata_small;

  fel_ram_1p #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .USE_MACRO(1'b1)
  ) u_macro (
      .i_clk  (clk),
      .i_ce   (ce),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata_macro)
  );

  fel_ram_1p #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .USE_MACRO(1'b0)
  ) u_array (
      .i_clk  (clk),
      .i_ce   (ce),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata_array)
  );

  fel_ram_1p #(
      .DEPTH    (SMALL_DEPTH),
      .WIDTH    (WIDTH),
      .USE_MACRO(1'b0)
  ) u_small (
      .i_clk  (clk),
      .i_ce   (ce && addr < ADDR_W'(SMALL_DEPTH)),
      .i_we   (we),
      .i_addr (addr[$clog2(SMALL_DEPTH)-1:0]),
      .i_wdata(wdata),
      .o_rdata(rdata_small)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [WIDTH-1:0] model         [int];
  int               errors;
  int               reads_checked;
  bit               read_pending;
  bit               read_small;
  logic [WIDTH-1:0] read_expected;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < (WIDTH + 31) / 32; i++) begin
      value[32*i+:32] = $urandom();
    end
    return value;
  endfunction

  // Addresses near both macro row edges, the small array and anywhere
  function automatic logic [ADDR_W-1:0] random_addr();
    unique case ($urandom_range(
        0, 3
    ))
      0: return ADDR_W'($urandom_range(0, SMALL_DEPTH - 1));
      1: return ADDR_W'($urandom_range(2040, 2055));
      2: return ADDR_W'($urandom_range(DEPTH - 8, DEPTH - 1));
      default: return ADDR_W'($urandom());
    endcase
  endfunction

  initial begin
    errors = 0;
    reads_checked = 0;
    read_pending = 1'b0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (read_pending) begin
        if (rdata_macro !== read_expected || rdata_array !== read_expected ||
            (read_small && rdata_small !== read_expected)) begin
          $error("cycle %0d: read %h / %h / %h, expected %h", cycle, rdata_macro, rdata_array,
                 rdata_small, read_expected);
          errors++;
        end
        reads_checked++;
      end
      read_pending = 1'b0;
      ce = ($urandom_range(0, 3) != 0);
      addr = random_addr();
      we = !model.exists(int'(addr)) || ($urandom_range(0, 1) == 0);
      wdata = random_word();
      if (ce && we) begin
        model[int'(addr)] = wdata;
      end else if (ce) begin
        read_pending = 1'b1;
        read_small = addr < ADDR_W'(SMALL_DEPTH);
        read_expected = model[int'(addr)];
      end
    end
    if (reads_checked < CYCLES / 4) begin
      $error("only %0d reads checked", reads_checked);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED tb_fel_ram_1p");
    end else begin
      $display("TEST FAILED tb_fel_ram_1p (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
