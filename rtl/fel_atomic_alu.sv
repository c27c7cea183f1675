// Atomic ALU: the new value of an SC, CAS or AMO word from its decoded old value
//
// A 32-bit operation moves its half of the word to the low 32 bits, works there and puts the
// result back in its half, leaving the other half as it was. The add and the compares are
// written as whole operators, so synthesis builds their carry networks as wide as the lane's
// cycle needs; with the upper halves zero, a 32-bit operation uses the same 64-bit add and
// unsigned compare. Nothing is written on a poisoned word or a CAS that does not match, and then
// the word comes back unchanged.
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

  // Add; the carry out of a 32-bit sum lands in the unused upper half
  word_t sum;

  assign sum = a + b;

  // Compares; a signed compare of 32 bits looks at the sign of the low half
  logic less_unsigned;
  logic less_signed;
  logic cas_match;

  assign less_unsigned = a < b;
  assign less_signed = i_size64 ? ($signed(a) < $signed(b))
                                : ($signed(a[HALF_W-1:0]) < $signed(b[HALF_W-1:0]));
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
