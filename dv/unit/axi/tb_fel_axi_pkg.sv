// Shared types and the initial memory image of the AXI unit testbench
package tb_fel_axi_pkg;
  import fel_pkg::*;

  typedef struct {
    data_t   data[BEATS];
    poison_t poison[BEATS];
  } tb_line_t;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Contents of a line never written: a mix of the address and the beat, no poison
  function automatic tb_line_t initial_line(line_t line);
    tb_line_t result;
    for (int b = 0; b < BEATS; b++) begin
      result.data[b] = {
        32'hA5A5_0000 ^ 32'(b), 32'(line), ~32'(line), 32'(line) * 32'h9E37_79B9 + 32'(b)
      };
      result.poison[b] = '0;
    end
    return result;
  endfunction

  function automatic tb_line_t random_line();
    tb_line_t result;
    for (int b = 0; b < BEATS; b++) begin
      result.data[b]   = {$urandom(), $urandom(), $urandom(), $urandom()};
      result.poison[b] = ($urandom_range(0, 9) == 0) ? poison_t'($urandom_range(1, 3)) : '0;
    end
    return result;
  endfunction

endpackage
