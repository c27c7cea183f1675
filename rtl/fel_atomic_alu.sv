// Atomic ALU: the new value of an SC, CAS or AMO word from its decoded old value
//
// A 32-bit operation moves its half of the word to the low 32 bits, works there and puts the
// result back in its half, leaving the other half as it was. The 64-bit add and compares are
// split into 32-bit halves that run side by side, the upper sum for both carries, so the
// longest path is one 32-bit carry chain and a few muxes. Nothing is written on a poisoned word
// or a CAS that does not match, and then the word comes back unchanged.
module fel_atomic_alu
  import fel_pkg::*;
(
    input  dreq_op_e              i_op,
    input  amo_op_e               i_amo,
    input  logic                  i_size64,
    input  logic                  i_upper,
    input  logic     [WORD_W-1:0] i_old,
    input  logic                  i_poison,
    input  logic     [WORD_W-1:0] i_operand,
    input  logic     [WORD_W-1:0] i_compare,
    output logic     [WORD_W-1:0] o_new,
    output logic                  o_write,
    output logic     [WORD_W-1:0] o_old_value
);

  localparam int unsigned HALF_W = WORD_W / 2;

  typedef logic [HALF_W-1:0] half_t;
  typedef logic [WORD_W-1:0] word_t;

  half_t old_half;
  word_t a;
  word_t b;
  word_t c;

  // Operands, a 32-bit word in the low half
  assign old_half = i_upper ? i_old[WORD_W-1:HALF_W] : i_old[HALF_W-1:0];
  assign a = i_size64 ? i_old : {half_t'(0), old_half};
  assign b = i_size64 ? i_operand : {half_t'(0), i_operand[HALF_W-1:0]};
  assign c = i_size64 ? i_compare : {half_t'(0), i_compare[HALF_W-1:0]};

  // Carry-select add
  logic  carry_low;
  half_t sum_low;
  half_t sum_high_carry0;
  half_t sum_high_carry1;
  word_t sum;

  assign {carry_low, sum_low} = {1'b0, a[HALF_W-1:0]} + {1'b0, b[HALF_W-1:0]};
  assign sum_high_carry0 = a[WORD_W-1:HALF_W] + b[WORD_W-1:HALF_W];
  assign sum_high_carry1 = a[WORD_W-1:HALF_W] + b[WORD_W-1:HALF_W] + half_t'(1);
  assign sum = {carry_low ? sum_high_carry1 : sum_high_carry0, sum_low};

  // Compares by halves
  logic low_ltu;
  logic low_lts;
  logic high_eq;
  logic high_ltu;
  logic high_lts;
  logic less_unsigned;
  logic less_signed;
  logic cas_match;

  assign low_ltu = a[HALF_W-1:0] < b[HALF_W-1:0];
  assign low_lts = (a[HALF_W-1] != b[HALF_W-1]) ? a[HALF_W-1] : low_ltu;
  assign high_eq = a[WORD_W-1:HALF_W] == b[WORD_W-1:HALF_W];
  assign high_ltu = a[WORD_W-1:HALF_W] < b[WORD_W-1:HALF_W];
  assign high_lts = (a[WORD_W-1] != b[WORD_W-1]) ? a[WORD_W-1] : high_ltu;

  assign less_unsigned = i_size64 ? (high_ltu || (high_eq && low_ltu)) : low_ltu;
  assign less_signed = i_size64 ? (high_lts || (high_eq && low_ltu)) : low_lts;
  assign cas_match = (a == c);

  // Value to write
  word_t result;

  always_comb begin
    case (i_amo)
      AMO_SWAP: result = b;
      AMO_ADD:  result = sum;
      AMO_AND:  result = a & b;
      AMO_OR:   result = a | b;
      AMO_XOR:  result = a ^ b;
      AMO_MIN:  result = less_signed ? a : b;
      AMO_MAX:  result = less_signed ? b : a;
      AMO_MINU: result = less_unsigned ? a : b;
      AMO_MAXU: result = less_unsigned ? b : a;
      default:  result = a;
    endcase
    if (i_op != DREQ_AMO) begin
      result = b;
    end
  end

  assign o_write = !i_poison &&
      ((i_op == DREQ_AMO) || (i_op == DREQ_SC) || (i_op == DREQ_CAS && cas_match));

  always_comb begin
    o_new = i_old;
    if (o_write && i_size64) begin
      o_new = result;
    end else if (o_write && i_upper) begin
      o_new[WORD_W-1:HALF_W] = result[HALF_W-1:0];
    end else if (o_write) begin
      o_new[HALF_W-1:0] = result[HALF_W-1:0];
    end
  end

  assign o_old_value = a;

endmodule
