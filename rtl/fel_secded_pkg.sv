// SECDED (72,64) code of the data array
package fel_secded_pkg;
  import fel_pkg::*;

  typedef logic [ECC_W-1:0] check_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [CODE_W-1:0] codeword_t;
  typedef check_t [WORD_W-1:0] column_table_t;

  // Check bits xored into a freshly encoded word to poison it. Inverting all eight has even
  // weight, so it decodes as a double error, and of all such patterns it is the one that the
  // fewest single-bit upsets turn into a correctable word (16 of the 72 bits).
  parameter check_t POISON_SYNDROME = 8'hff;

  // Hsiao columns: every weight-3 value in ascending order, then the first weight-5 values.
  // The check bits themselves take the weight-1 columns.
  function automatic column_table_t secded_columns();
    column_table_t table_out;
    int unsigned   bit_index;
    table_out = '0;
    bit_index = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < (1 << ECC_W); value++) begin
        if ($countones(value[ECC_W-1:0]) == weight && bit_index < WORD_W) begin
          table_out[bit_index] = value[ECC_W-1:0];
          bit_index++;
        end
      end
    end
    return table_out;
  endfunction

  parameter column_table_t COLUMNS = secded_columns();

  function automatic check_t secded_check(word_t data);
    check_t check;
    check = '0;
    for (int unsigned i = 0; i < WORD_W; i++) begin
      check ^= COLUMNS[i] & {ECC_W{data[i]}};
    end
    return check;
  endfunction

endpackage
