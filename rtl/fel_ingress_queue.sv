// Small flip-flop FIFO for the ingress input queues
module fel_ingress_queue #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_full,

    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,

    // Every entry, for searches
    output logic [DEPTH-1:0]            o_occupied,
    output logic [DEPTH-1:0][WIDTH-1:0] o_entries
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [  DEPTH-1:0][WIDTH-1:0] store_r;
  logic [  PTR_W-1:0]            head_r;
  logic [  PTR_W-1:0]            tail_r;
  logic [COUNT_W-1:0]            count_r;
  logic                          push;
  logic                          pop;

  assign o_valid = (count_r != '0);
  assign o_full  = (count_r == FULL_COUNT);
  assign o_data  = store_r[head_r];
  assign push    = i_push && !o_full;
  assign pop     = i_pop && o_valid;

  // Entries from the head up to the occupancy
  always_comb begin
    for (int unsigned k = 0; k < DEPTH; k++) begin
      logic [PTR_W:0] offset;
      offset = (PTR_W'(k) >= head_r) ? (PTR_W + 1)'(PTR_W'(k) - head_r) :
          (PTR_W + 1)'(k + DEPTH) - (PTR_W + 1)'(head_r);
      o_occupied[k] = (COUNT_W + 1)'(offset) < (COUNT_W + 1)'(count_r);
    end
  end

  assign o_entries = store_r;

  // Pointers and occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        tail_r <= (tail_r == LAST_PTR) ? '0 : tail_r + 1'b1;
      end
      if (pop) begin
        head_r <= (head_r == LAST_PTR) ? '0 : head_r + 1'b1;
      end
      case ({
        push, pop
      })
        2'b10:   count_r <= count_r + 1'b1;
        2'b01:   count_r <= count_r - 1'b1;
        default: count_r <= count_r;
      endcase
    end
  end

  // Payload needs no reset because the occupancy guards every read
  always_ff @(posedge i_clk) begin
    if (push) begin
      store_r[tail_r] <= i_data;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("fel_ingress_queue: push into a full queue");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("fel_ingress_queue: pop from an empty queue");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT)
  else $error("fel_ingress_queue: occupancy out of range");
`endif

endmodule
