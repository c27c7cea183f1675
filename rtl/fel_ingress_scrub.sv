// Scrub queue: lines with a corrected word, waiting for their maintenance pass
//
// The data array asks for at most one line a cycle. A line already queued is merged with its
// entry, and a new line that finds the queue full is dropped and reported, because a later read
// of the word corrects it again and asks anew. The head leaves when the ingress issues it.
module fel_ingress_scrub
  import fel_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests from the data array
    input  logic  i_push_valid,
    input  line_t i_push_line,
    output logic  o_drop,

    // Head
    output logic  o_valid,
    output line_t o_line,
    input  logic  i_pop
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [INDEX_W-1:0] index_t;

  logic   [DEPTH-1:0] valid_r;
  line_t  [DEPTH-1:0] line_r;
  count_t             count_r;

  logic   [DEPTH-1:0] match;
  logic               merged;
  logic               full;
  logic               push;
  count_t             count_after_pop;
  index_t             tail;
  logic   [DEPTH-1:0] valid_nxt;

  // Merge and room
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      match[i] = valid_r[i] && line_r[i] == i_push_line;
    end
  end

  assign merged          = match != '0;
  assign full            = count_r == count_t'(DEPTH);
  assign push            = i_push_valid && !merged && (!full || i_pop);
  assign o_drop          = i_push_valid && !merged && full && !i_pop;
  assign count_after_pop = count_r - count_t'(i_pop);
  assign tail            = index_t'(count_after_pop);

  // Entries shift towards the head on a pop
  always_comb begin
    valid_nxt = i_pop ? (valid_r >> 1) : valid_r;
    if (push) begin
      valid_nxt[tail] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      count_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      count_r <= count_after_pop + count_t'(push);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (push && tail == index_t'(i)) begin
        line_r[i] <= i_push_line;
      end else if (i_pop && i + 1 < DEPTH) begin
        line_r[i] <= line_r[(i+1)%DEPTH];
      end
    end
  end

  assign o_valid = valid_r[0];
  assign o_line  = line_r[0];

`ifndef SYNTHESIS
  logic [DEPTH-1:0] packed_valid;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      packed_valid[i] = i < 32'(count_r);
    end
  end

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("fel_ingress_scrub: pop of an empty queue");

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == packed_valid)
  else $error("fel_ingress_scrub: valid entries are not packed at the head");

  a_lines_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(match) <= 1)
  else $error("fel_ingress_scrub: one line queued twice");

  a_drop_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drop |-> full && !merged)
  else $error("fel_ingress_scrub: request dropped with room left");
`endif

endmodule
