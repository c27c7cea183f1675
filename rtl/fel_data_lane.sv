// Read-modify-write lane behind one data bank
//
// The lane registers the decoded beat of a read-modify-write, scrub or LL in the cycle after the
// bank read. In the next cycle the atomic ALU works on the word of an atomic whose offset falls in
// this beat, and the merge stage lays the request's bytes, the ALU's word or a write buffer row
// over the old beat, ready for the bank write at D0+RMW_WAVE_GAP+BEAT. The ALU's old value, or the
// flag of an SC, goes to the data unit's answer stage.
module fel_data_lane
  import fel_pkg::*;
#(
    parameter int unsigned BEAT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decoded beat of an operation that uses the lane, in D0+1+BEAT
    input logic    i_valid,
    input data_t   i_data,
    input poison_t i_poison,

    // The operation in D0+2+BEAT
    // The lane reads the operand, offset and size fields of the request
    // verilator lint_off UNUSEDSIGNAL
    input req_t     i_req,
    // verilator lint_on UNUSEDSIGNAL
    input data_op_e i_op,
    input logic     i_atomic,
    input logic     i_writes_back,
    input logic     i_from_wbuf,

    // Write buffer row and mask, in the merge stage
    input data_t i_wbuf_data,
    input be_t   i_wbuf_be,

    // Atomic word of this beat
    output logic              o_word_here,
    output logic              o_word_poison,
    output logic [WORD_W-1:0] o_word_value,
    output logic [WORD_W-1:0] o_word_new,
    output logic              o_word_write,

    // Merged beat for the bank write
    output logic    o_merge_valid,
    output data_t   o_merge_data,
    output poison_t o_merge_poison
);

  localparam int unsigned WORD_BYTES = WORD_W / 8;

  logic                       lane_valid_r;
  data_t                      lane_data_r;
  poison_t                    lane_poison_r;

  logic                       word_index;
  logic      [    WORD_W-1:0] old_word;
  logic                       old_poison;
  logic      [    WORD_W-1:0] operand;
  logic      [    WORD_W-1:0] compare;
  logic      [    WORD_W-1:0] new_word;
  logic                       word_write;
  logic      [    WORD_W-1:0] old_value;
  logic      [WORD_BYTES-1:0] word_bytes;
  be_t                        word_be;
  data_t                      word_data;
  req_part_t [           1:0] write_part;

  // Decoded beat into the lane
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r <= 1'b0;
    end else begin
      lane_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      lane_data_r   <= i_data;
      lane_poison_r <= i_poison;
    end
  end

  // Atomic ALU stage
  assign o_word_here = lane_valid_r && i_atomic &&
      i_req.offset[OFFSET_W-1-:BEAT_W] == beat_t'(BEAT);
  assign word_index = i_req.offset[3];
  assign operand = (i_req.op == DREQ_CAS) ? i_req.part[0].data[FLIT_W-1:WORD_W]
                                          : i_req.part[0].data[WORD_W-1:0];
  assign compare = i_req.part[0].data[WORD_W-1:0];
  assign old_word = word_index ? lane_data_r[FLIT_W-1:WORD_W] : lane_data_r[WORD_W-1:0];
  assign old_poison = lane_poison_r[word_index];

  fel_atomic_alu u_alu (
      .i_op       (i_req.op),
      .i_amo      (i_req.amo),
      .i_size64   (i_req.size64),
      .i_upper    (i_req.offset[2]),
      .i_old      (old_word),
      .i_poison   (old_poison),
      .i_operand  (operand),
      .i_compare  (compare),
      .o_new      (new_word),
      .o_write    (word_write),
      .o_old_value(old_value)
  );

  always_comb begin
    if (i_req.size64) begin
      word_bytes = '1;
    end else if (i_req.offset[2]) begin
      word_bytes = {{(WORD_BYTES / 2) {1'b1}}, {(WORD_BYTES / 2) {1'b0}}};
    end else begin
      word_bytes = {{(WORD_BYTES / 2) {1'b0}}, {(WORD_BYTES / 2) {1'b1}}};
    end
    word_be   = '0;
    word_data = '0;
    if (o_word_here && word_write) begin
      word_be   = word_index ? {word_bytes, (WORD_BYTES)'(0)} : be_t'(word_bytes);
      word_data = word_index ? {new_word, (WORD_W)'(0)} : data_t'(new_word);
    end
  end

  // An SC answers with its flag, the others with the old word
  always_comb begin
    o_word_poison = old_poison;
    o_word_value  = old_value;
    o_word_new    = new_word;
    o_word_write  = word_write;
    if (i_req.op == DREQ_SC) begin
      o_word_value = WORD_W'(old_poison ? SC_FAIL : SC_SUCCESS);
    end
  end

  // The flit of an atomic carries operands, never bytes to merge
  always_comb begin
    write_part = i_req.part;
    if (i_atomic) begin
      write_part = '0;
    end
  end

  fel_data_merge #(
      .BEAT(BEAT)
  ) u_merge (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (lane_valid_r && i_writes_back),
      .i_op        (i_op),
      .i_from_wbuf (i_from_wbuf),
      .i_wbuf_data (i_wbuf_data),
      .i_wbuf_be   (i_wbuf_be),
      .i_two       (i_req.two),
      .i_part      (write_part),
      .i_old_data  (lane_data_r),
      .i_old_poison(lane_poison_r),
      .i_word_be   (word_be),
      .i_word_data (word_data),
      .o_valid     (o_merge_valid),
      .o_data      (o_merge_data),
      .o_poison    (o_merge_poison)
  );

endmodule
