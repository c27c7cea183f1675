// Unit testbench of the atomic ALU against a word model of its own
module tb_fel_atomic_alu;
  import fel_pkg::*;

  localparam int unsigned RANDOM_VECTORS = 40000;

  dreq_op_e          op;
  amo_op_e           amo;
  logic              size64;
  logic              upper;
  logic [WORD_W-1:0] old_word;
  logic              poison;
  logic [WORD_W-1:0] operand;
  logic [WORD_W-1:0] compare;
  logic [WORD_W-1:0] new_word;
  logic              write;
  logic [WORD_W-1:0] old_value;

  int unsigned       errors;
  int unsigned       checks;
  int unsigned       op_checks     [dreq_op_e];
  int unsigned       amo_checks    [amo_op_e];
  int unsigned       cas_matches;
  int unsigned       cas_misses;
  int unsigned       poisoned;
  int unsigned       upper_halves;

  fel_atomic_alu u_alu (
      .i_op       (op),
      .i_amo      (amo),
      .i_size64   (size64),
      .i_upper    (upper),
      .i_old      (old_word),
      .i_poison   (poison),
      .i_operand  (operand),
      .i_compare  (compare),
      .o_new      (new_word),
      .o_write    (write),
      .o_old_value(old_value)
  );

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("CHECK FAILED: %s", what);
  endfunction

  // Word model
  // Operands are widened to 65 bits with their own sign or zero, so one compare covers both kinds
  function automatic logic [63:0] model_amo(amo_op_e kind, logic [63:0] a, logic [63:0] b,
                                            bit wide);
    logic signed [64:0] a_signed;
    logic signed [64:0] b_signed;
    logic signed [64:0] a_unsigned;
    logic signed [64:0] b_unsigned;
    if (wide) begin
      a_signed   = {a[63], a};
      b_signed   = {b[63], b};
      a_unsigned = {1'b0, a};
      b_unsigned = {1'b0, b};
    end else begin
      a_signed   = {{33{a[31]}}, a[31:0]};
      b_signed   = {{33{b[31]}}, b[31:0]};
      a_unsigned = {33'd0, a[31:0]};
      b_unsigned = {33'd0, b[31:0]};
    end
    case (kind)
      AMO_SWAP: return b;
      AMO_ADD:  return a + b;
      AMO_AND:  return a & b;
      AMO_OR:   return a | b;
      AMO_XOR:  return a ^ b;
      AMO_MIN:  return (a_signed <= b_signed) ? a : b;
      AMO_MAX:  return (a_signed >= b_signed) ? a : b;
      AMO_MINU: return (a_unsigned <= b_unsigned) ? a : b;
      AMO_MAXU: return (a_unsigned >= b_unsigned) ? a : b;
      default:  return a;
    endcase
  endfunction

  task automatic check_vector();
    logic [63:0] expected_new;
    logic [63:0] expected_old;
    logic [63:0] current;
    logic [63:0] result;
    bit          expected_write;
    bit          match;
    bit          atomic;
    string       what;

    #1;
    current = size64 ? old_word : (upper ? {32'd0, old_word[63:32]} : {32'd0, old_word[31:0]});
    expected_old = current;
    atomic = op inside {DREQ_SC, DREQ_CAS, DREQ_AMO};
    match = size64 ? (old_word == compare) : (current[31:0] == compare[31:0]);
    case (op)
      DREQ_SC:  result = operand;
      DREQ_CAS: result = operand;
      DREQ_AMO: result = model_amo(amo, current, operand, size64);
      default:  result = current;
    endcase
    expected_write = atomic && !poison && (op != DREQ_CAS || match);
    expected_new = old_word;
    if (expected_write) begin
      if (size64) expected_new = result;
      else if (upper) expected_new[63:32] = result[31:0];
      else expected_new[31:0] = result[31:0];
    end

    what = $sformatf(
        "%s %s size64 %0d upper %0d poison %0d old %h operand %h compare %h",
        op.name(),
        amo.name(),
        size64,
        upper,
        poison,
        old_word,
        operand,
        compare
    );
    checks++;
    if (write !== expected_write) fail($sformatf("%s: write %b, expected %b", what, write, expected_write));
    if (new_word !== expected_new)
      fail($sformatf("%s: new word %h, expected %h", what, new_word, expected_new));
    if ((atomic || op == DREQ_LL) && old_value !== expected_old)
      fail($sformatf("%s: old value %h, expected %h", what, old_value, expected_old));

    // Tallies for the closing report
    if (op_checks.exists(op)) op_checks[op]++;
    else op_checks[op] = 1;
    if (op == DREQ_AMO) begin
      if (amo_checks.exists(amo)) amo_checks[amo]++;
      else amo_checks[amo] = 1;
    end
    if (op == DREQ_CAS && !poison) begin
      if (match) cas_matches++;
      else cas_misses++;
    end
    if (poison && atomic) poisoned++;
    if (!size64 && upper && atomic) upper_halves++;
  endtask

  task automatic apply(dreq_op_e kind, amo_op_e function_kind, bit wide, bit high, logic [63:0] old_in,
                       bit poison_in, logic [63:0] operand_in, logic [63:0] compare_in);
    op = kind;
    amo = function_kind;
    size64 = wide;
    upper = wide ? 1'b0 : high;
    old_word = old_in;
    poison = poison_in;
    operand = operand_in;
    compare = compare_in;
    check_vector();
  endtask

  // Edge operands: zero, one, all ones, both sign boundaries at 32 and 64 bits, halves
  logic [63:0] edges[] = '{
      64'h0000_0000_0000_0000,
      64'h0000_0000_0000_0001,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h0000_0000_7FFF_FFFF,
      64'h0000_0000_8000_0000,
      64'h0000_0000_FFFF_FFFF,
      64'hFFFF_FFFF_0000_0000,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'h8000_0000_7FFF_FFFF,
      64'h7FFF_FFFF_8000_0000,
      64'hFFFF_FFFF_8000_0000
  };

  // Packs one 32-bit value into the chosen half with junk in the other half
  function automatic logic [63:0] place(logic [63:0] value, bit wide, bit high, logic [31:0] junk);
    if (wide) return value;
    return high ? {value[31:0], junk} : {junk, value[31:0]};
  endfunction

  task automatic edge_sweep();
    foreach (edges[i]) begin
      foreach (edges[j]) begin
        for (int w = 0; w < 2; w++) begin
          for (int h = 0; h < (w == 1 ? 1 : 2); h++) begin
            bit wide = w[0];
            bit high = h[0];
            logic [31:0] junk = $urandom;
            logic [63:0] old_in = place(edges[i], wide, high, junk);
            logic [63:0] operand_in = wide ? edges[j] : {$urandom, edges[j][31:0]};
            for (int k = 0; k <= int'(AMO_MAXU); k++)
            apply(DREQ_AMO, amo_op_e'(k), wide, high, old_in, 1'b0, operand_in, '0);
            apply(DREQ_SC, AMO_SWAP, wide, high, old_in, 1'b0, operand_in, '0);

            // CAS with the compare equal to the word and to the edge value
            apply(DREQ_CAS, AMO_SWAP, wide, high, old_in, 1'b0, operand_in,
                  wide ? edges[i] : {$urandom, edges[i][31:0]});
            apply(DREQ_CAS, AMO_SWAP, wide, high, old_in, 1'b0, operand_in,
                  wide ? edges[j] : {$urandom, edges[j][31:0]});
          end
        end
      end
    end
  endtask

  // Equal values and off-by-one around each edge, where MIN, MAX and CAS turn
  task automatic near_values();
    foreach (edges[i]) begin
      for (int delta = -1; delta <= 1; delta++) begin
        for (int w = 0; w < 2; w++) begin
          for (int h = 0; h < (w == 1 ? 1 : 2); h++) begin
            bit wide = w[0];
            bit high = h[0];
            logic [63:0] base = edges[i];
            logic [63:0] other = wide ? base + 64'(delta) : {32'd0, base[31:0] + 32'(delta)};
            logic [63:0] old_in = place(base, wide, high, $urandom);
            for (int k = int'(AMO_MIN); k <= int'(AMO_MAXU); k++)
            apply(DREQ_AMO, amo_op_e'(k), wide, high, old_in, 1'b0, other, '0);
            apply(DREQ_CAS, AMO_SWAP, wide, high, old_in, 1'b0, $urandom, other);
          end
        end
      end
    end
  endtask

  // Poison: nothing is written, the old value still comes back
  task automatic poison_cases();
    for (int n = 0; n < 400; n++) begin
      bit wide = $urandom_range(1);
      bit high = $urandom_range(1);
      logic [63:0] old_in = {$urandom, $urandom};
      logic [63:0] compare_in = (n % 2) ? old_in >> (high ? 32 : 0) : {$urandom, $urandom};
      apply(DREQ_SC, AMO_SWAP, wide, high, old_in, 1'b1, {$urandom, $urandom}, '0);
      apply(DREQ_CAS, AMO_SWAP, wide, high, old_in, 1'b1, {$urandom, $urandom}, compare_in);
      apply(DREQ_AMO, amo_op_e'($urandom_range(AMO_MAXU)), wide, high, old_in, 1'b1, {$urandom,
                                                                                    $urandom}, '0);
      apply(DREQ_LL, AMO_SWAP, wide, high, old_in, 1'b1, '0, '0);
    end
  endtask

  // Operations that are not atomics leave the word alone
  task automatic other_ops();
    dreq_op_e others[3] = '{DREQ_RD, DREQ_WR, DREQ_LL};
    for (int n = 0; n < 300; n++)
    apply(others[n % 3], amo_op_e'($urandom_range(AMO_MAXU)), $urandom_range(1),
          $urandom_range(1), {$urandom, $urandom}, $urandom_range(1), {$urandom, $urandom}, {
          $urandom, $urandom});
  endtask

  // Random operands, with small values and copies often so that compares and limits meet
  function automatic logic [63:0] random_operand(logic [63:0] old_in);
    case ($urandom_range(5))
      0: return 64'($urandom_range(7));
      1: return old_in;
      2: return edges[$urandom_range(edges.size() - 1)];
      3: return {old_in[63:32], $urandom};
      default: return {$urandom, $urandom};
    endcase
  endfunction

  task automatic random_vectors();
    dreq_op_e kinds[3] = '{DREQ_SC, DREQ_CAS, DREQ_AMO};
    for (int n = 0; n < RANDOM_VECTORS; n++) begin
      bit wide = $urandom_range(1);
      bit high = $urandom_range(1);
      logic [63:0] old_in = (n % 4 == 0) ? edges[$urandom_range(edges.size() - 1)] : {$urandom,
                                                                                       $urandom};
      logic [63:0] compare_in = random_operand(high && !wide ? old_in >> 32 : old_in);
      apply(kinds[$urandom_range(2)], amo_op_e'($urandom_range(AMO_MAXU)), wide, high, old_in,
            $urandom_range(15) == 0, random_operand(old_in), compare_in);
    end
  endtask

  initial begin
    int unsigned seed;
    errors = 0;
    checks = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    edge_sweep();
    near_values();
    poison_cases();
    other_ops();
    random_vectors();

    // Every operation, both halves, both CAS outcomes and poison must have been reached
    for (int k = 0; k <= int'(AMO_MAXU); k++)
    if (!amo_checks.exists(amo_op_e'(k))) fail($sformatf("%s never applied", amo_op_e'(k)));
    if (cas_matches < 100 || cas_misses < 100)
      fail($sformatf("CAS matched %0d and missed %0d times", cas_matches, cas_misses));
    if (poisoned < 100 || upper_halves < 1000)
      fail($sformatf("%0d poisoned and %0d upper-half vectors", poisoned, upper_halves));

    $display("ALU vectors: %0d, CAS matched %0d missed %0d, poisoned %0d, upper half %0d", checks,
             cas_matches, cas_misses, poisoned, upper_halves);
    if (errors == 0) $display("TEST PASSED atomic_alu (%0d checks)", checks);
    else begin
      $display("TEST FAILED atomic_alu (%0d errors in %0d checks)", errors, checks);
      $error("atomic ALU mismatches");
    end
    $finish;
  end
endmodule
