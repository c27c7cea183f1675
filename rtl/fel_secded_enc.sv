// SECDED (72,64) encoder, with the poison pattern on request
module fel_secded_enc
  import fel_secded_pkg::*;
(
    input  word_t     i_data,
    input  logic      i_poison,
    output codeword_t o_code
);

  check_t check;

  always_comb begin
    check = secded_check(i_data);
    if (i_poison) begin
      check ^= POISON_SYNDROME;
    end
  end

  assign o_code = {check, i_data};

endmodule
