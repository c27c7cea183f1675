// Merge stage of one data bank lane: byte-masked write with the poison rules
//
// An RMW beat takes two cycles here. The operation stage picks the bytes that the request writes
// into this beat, or the word that the atomic ALU computed beside it, and the merge stage lays
// them over the decoded old beat and decides per word whether it gets fresh check bits or the
// poison pattern. A poisoned word stays poisoned unless all eight of its bytes are overwritten.
// A merged DMA write brings its row and byte mask from the write buffer straight into the merge
// stage in place of the request's bytes.
module fel_data_merge
  import fel_pkg::*;
#(
    parameter int unsigned BEAT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decoded old beat and its operation
    input logic            i_valid,
    input data_op_e        i_op,
    input logic            i_from_wbuf,
    input logic            i_two,
    input req_part_t [1:0] i_part,
    input data_t           i_old_data,
    input poison_t         i_old_poison,

    // Atomic word for this beat, from the ALU in the same cycle
    input be_t   i_word_be,
    input data_t i_word_data,

    // Write buffer row and mask, in the merge stage
    input data_t i_wbuf_data,
    input be_t   i_wbuf_be,

    // Merged beat, ready for encoding
    output logic    o_valid,
    output data_t   o_data,
    output poison_t o_poison
);

  localparam int unsigned WORD_BYTES = WORD_W / 8;

  be_t     write_be;
  data_t   write_data;

  logic    op_valid_r;
  logic    op_from_wbuf_r;
  be_t     op_be_r;
  data_t   op_data_r;
  data_t   op_old_data_r;
  poison_t op_old_poison_r;

  be_t     merge_be;
  data_t   merge_new_data;
  data_t   merge_data;
  poison_t merge_poison;

  logic    merge_valid_r;
  data_t   merge_data_r;
  poison_t merge_poison_r;

  // Bytes written into this beat
  always_comb begin
    write_be   = i_word_be;
    write_data = i_word_data;
    if (i_op == DOP_RMW) begin
      for (int p = 0; p < 2; p++) begin
        if ((p == 0 || i_two) && i_part[p].beat == beat_t'(BEAT)) begin
          for (int unsigned b = 0; b < BE_W; b++) begin
            if (i_part[p].be[b]) begin
              write_be[b]        = 1'b1;
              write_data[8*b+:8] = i_part[p].data[8*b+:8];
            end
          end
        end
      end
    end
  end

  // Operation stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      op_from_wbuf_r  <= i_from_wbuf;
      op_be_r         <= write_be;
      op_data_r       <= write_data;
      op_old_data_r   <= i_old_data;
      op_old_poison_r <= i_old_poison;
    end
  end

  // New bytes, from the request or from the write buffer
  assign merge_be       = op_from_wbuf_r ? i_wbuf_be : op_be_r;
  assign merge_new_data = op_from_wbuf_r ? i_wbuf_data : op_data_r;

  // Byte merge and poison rules
  // A scrub writes no bytes. The macros have no write mask, so the whole row goes back: a
  // corrected word gets fresh check bits and a poisoned word gets the poison pattern again.
  always_comb begin
    for (int unsigned b = 0; b < BE_W; b++) begin
      merge_data[8*b+:8] = merge_be[b] ? merge_new_data[8*b+:8] : op_old_data_r[8*b+:8];
    end
    for (int unsigned w = 0; w < WORDS_PER_BEAT; w++) begin
      merge_poison[w] = op_old_poison_r[w] & ~(&merge_be[w*WORD_BYTES+:WORD_BYTES]);
    end
  end

  // Merge stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_valid_r <= 1'b0;
    end else begin
      merge_valid_r <= op_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid_r) begin
      merge_data_r   <= merge_data;
      merge_poison_r <= merge_poison;
    end
  end

  assign o_valid  = merge_valid_r;
  assign o_data   = merge_data_r;
  assign o_poison = merge_poison_r;

`ifndef SYNTHESIS
  // Only read-modify-write operations reach the merge, and a write buffer row only with a DMA_WR
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_op inside {DOP_RMW, DOP_SCRUB})
  );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && i_from_wbuf) |-> i_op == DOP_RMW && i_word_be == '0
  );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_valid_r && op_from_wbuf_r |-> !$isunknown(i_wbuf_be));

  // Poison comes only from the old word
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_valid_r |=> ((merge_poison_r & ~$past(
      op_old_poison_r
  )) == '0));
`endif

endmodule
