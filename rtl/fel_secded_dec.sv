// SECDED (72,64) decoder: corrects one bit, flags two
module fel_secded_dec
  import fel_pkg::*;
  import fel_secded_pkg::*;
(
    input  codeword_t i_code,
    output word_t     o_data,
    output logic      o_corrected,
    output logic      o_uncorrectable,
    output check_t    o_syndrome
);

  word_t  stored_data;
  check_t stored_check;
  check_t syndrome;
  word_t  flip;
  logic   check_bit_error;

  assign {stored_check, stored_data} = i_code;
  assign syndrome = stored_check ^ secded_check(stored_data);

  // Error location
  always_comb begin
    for (int unsigned i = 0; i < WORD_W; i++) begin
      flip[i] = (syndrome == COLUMNS[i]);
    end
  end

  // One bit set, written out because the formal front end has no $onehot
  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - check_t'(1))) == '0);

  assign o_data          = stored_data ^ flip;
  assign o_corrected     = (|flip) | check_bit_error;
  assign o_uncorrectable = (syndrome != '0) & ~o_corrected;
  assign o_syndrome      = syndrome;

endmodule
