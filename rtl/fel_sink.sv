// Acknowledgment and cleanup sink
//
// Acks and cleanups are registered at the ports and handled in the next cycle.
// An ack goes to its table entry by index, and a flagged cleanup likewise once
// the table confirms that its line has that FULL_INVAL open. A plain cleanup
// counts towards an open INVAL or BCAST_INVAL of its line, is dropped under a
// FULL_INVAL, and otherwise queues for the pipeline as a directory update. The
// table hears when the queue holds a cleanup of the FULL_INVAL line.
module fel_sink
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready,

    // Coherence acknowledgment port
    input  logic       i_cack_valid,
    output logic       o_cack_ready,
    input  cack_flit_t i_cack_flit,

    // Cleanup port
    input  logic        i_clnup_valid,
    output logic        o_clnup_ready,
    input  clnup_flit_t i_clnup_flit,

    // Coherence table
    output logic      o_ack_valid,
    output ctab_idx_t o_ack_idx,
    output l1_id_t    o_ack_src,
    output line_t     o_sink_line,
    input  logic      i_sink_hit,
    input  ctab_idx_t i_sink_idx,
    input  tx_type_e  i_sink_type,
    output logic      o_sink_dec_valid,
    output ctab_idx_t o_sink_dec_idx,
    output logic      o_full_dec_valid,
    output ctab_idx_t o_full_dec_idx,

    // Cleanups for the pipeline
    output logic   o_clnup_valid,
    input  logic   i_clnup_ready,
    output l1_id_t o_clnup_src,
    output line_t  o_clnup_line,

    // Queued cleanups of the FULL_INVAL line
    input  line_t i_full_line,
    output logic  o_full_queued,

    output logic o_proto_err
);

  // Cleanups on their way to the pipeline. Four entries cover the ingress taking one a cycle.
  localparam int unsigned QUEUE_N = 4;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_N);
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_N + 1);

  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;
  typedef logic [QUEUE_CNT_W-1:0] queue_cnt_t;

  typedef struct packed {
    l1_id_t src;
    line_t  line;
  } queued_t;

  // Port registers
  logic                      ack_valid_r;
  cack_flit_t                ack_r;
  logic                      clnup_valid_r;
  clnup_flit_t               clnup_r;

  // Queue
  queued_t     [QUEUE_N-1:0] queue_r;
  queue_ptr_t                head_r;
  queue_ptr_t                tail_r;
  queue_cnt_t                count_r;
  logic                      push;
  logic                      pop;

  function automatic queue_ptr_t next_ptr(queue_ptr_t ptr);
    return (ptr == queue_ptr_t'(QUEUE_N - 1)) ? '0 : ptr + queue_ptr_t'(1);
  endfunction

  // A port takes a cleanup only while both it and the one in the register could still queue
  assign o_cack_ready = i_ready;
  assign o_clnup_ready = i_ready &&
      ((QUEUE_CNT_W + 1)'(count_r) + (QUEUE_CNT_W + 1)'(clnup_valid_r) < (QUEUE_CNT_W + 1)'(QUEUE_N));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_valid_r   <= 1'b0;
      clnup_valid_r <= 1'b0;
    end else begin
      ack_valid_r   <= i_cack_valid && o_cack_ready;
      clnup_valid_r <= i_clnup_valid && o_clnup_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cack_valid && o_cack_ready) begin
      ack_r <= i_cack_flit;
    end
    if (i_clnup_valid && o_clnup_ready) begin
      clnup_r <= i_clnup_flit;
    end
  end

  // Acks by index
  assign o_ack_valid = ack_valid_r;
  assign o_ack_idx   = ack_r.idx;
  assign o_ack_src   = ack_r.src;

  // Cleanups by line
  logic flagged;
  logic plain;
  logic full_match;
  logic inval_match;

  assign o_sink_line = clnup_r.line;
  assign flagged = clnup_valid_r && clnup_r.answer;
  assign plain = clnup_valid_r && !clnup_r.answer;
  assign full_match = i_sink_hit && (i_sink_type == TX_FULL_INVAL);
  assign inval_match = i_sink_hit && ((i_sink_type == TX_INVAL) || (i_sink_type == TX_BCAST_INVAL));

  assign o_full_dec_valid = flagged && full_match && (i_sink_idx == clnup_r.idx);
  assign o_full_dec_idx = clnup_r.idx;
  assign o_sink_dec_valid = plain && inval_match;
  assign o_sink_dec_idx = i_sink_idx;
  assign push = plain && !inval_match && !full_match;
  assign o_proto_err = flagged && !(full_match && (i_sink_idx == clnup_r.idx));

  // Queue towards the pipeline
  assign o_clnup_valid = (count_r != '0);
  assign o_clnup_src = queue_r[head_r].src;
  assign o_clnup_line = queue_r[head_r].line;
  assign pop = o_clnup_valid && i_clnup_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        tail_r <= next_ptr(tail_r);
      end
      if (pop) begin
        head_r <= next_ptr(head_r);
      end
      count_r <= count_r + queue_cnt_t'(push) - queue_cnt_t'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[tail_r] <= '{src: clnup_r.src, line: clnup_r.line};
    end
  end

  // Search of the queue for the FULL_INVAL line
  logic [QUEUE_N-1:0] full_hit;
  logic               full_queued_r;

  always_comb begin
    for (int unsigned k = 0; k < QUEUE_N; k++) begin
      queue_ptr_t offset;
      offset = queue_ptr_t'(k) - head_r;
      full_hit[k] = (queue_cnt_t'(offset) < count_r) && (queue_r[k].line == i_full_line);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_queued_r <= 1'b0;
    end else begin
      full_queued_r <= |full_hit;
    end
  end

  assign o_full_queued = full_queued_r;

`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> (count_r < queue_cnt_t'(QUEUE_N)) || pop)
  else $error("fel_sink: cleanup queue overflow");

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= queue_cnt_t'(QUEUE_N))
  else $error("fel_sink: cleanup queue count out of range");

  a_clnup_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_clnup_valid && !i_clnup_ready |=>
      o_clnup_valid && $stable(
      o_clnup_src
  ) && $stable(
      o_clnup_line
  ))
  else $error("fel_sink: queued cleanup changed before the pipeline took it");

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_full_dec_valid, o_sink_dec_valid, push, o_proto_err}
  ))
  else $error("fel_sink: cleanup with two outcomes");

  a_ack_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cack_ready == i_ready)
  else $error("fel_sink: ack port ready depends on more than i_ready");
`endif

endmodule
