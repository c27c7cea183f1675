// Coherence table: open transactions, answer counts and deferred responses
//
// The pipeline opens an entry in P3 with the expected answer count, and up to
// four decrements a cycle (acks, full-answers, sink and pipeline cleanups) are
// summed per entry. An entry whose count reaches zero closes and then retires:
// its held response goes to the formatter, the miss tracker is notified and the
// entry frees, one entry a cycle in the order the entries closed. An entry
// opened by a DMA write holds its B instead of a response and hands the write
// buffer slot to the DMA write side, which always has room for it. Lookups
// read registered state only, so nothing that arrives this cycle changes them.
// An atomic opens its entry before its word is read, and the data array fills in
// the answer and the UPDATE payload later. Until then the entry sends nothing and
// does not retire, even if its count has reached zero. A FULL_INVAL likewise stays
// until no plain cleanup of its line waits in the sink or ingress queues.
module fel_ctab
  import fel_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [CNT_W-1:0] i_l1_present,

    // Allocation, P3
    output logic       [CTAB_N-1:0] o_free,
    input  logic                    i_open_valid,
    input  ctab_idx_t               i_open_idx,
    input  ctab_open_t              i_open,

    // Atomic answer and payload, some cycles after the open
    input logic           i_value_valid,
    // The response slot of the result is not used here
    // verilator lint_off UNUSEDSIGNAL
    input atomic_result_t i_value,
    // verilator lint_on UNUSEDSIGNAL

    // Pipeline lookup, P1
    input  line_t     i_lookup_line,
    input  set_t      i_lookup_set,
    output logic      o_lookup_hit,
    output ctab_idx_t o_lookup_idx,
    output tx_type_e  o_lookup_type,
    output way_mask_t o_way_lock,

    // Sink lookup for plain cleanups
    input  line_t     i_sink_line,
    output logic      o_sink_hit,
    output ctab_idx_t o_sink_idx,
    output tx_type_e  o_sink_type,

    // Answers
    input logic      i_ack_valid,
    input ctab_idx_t i_ack_idx,
    input l1_id_t    i_ack_src,
    input logic      i_sink_dec_valid,
    input ctab_idx_t i_sink_dec_idx,
    input logic      i_full_dec_valid,
    input ctab_idx_t i_full_dec_idx,
    input logic      i_pipe_dec_valid,
    input ctab_idx_t i_pipe_dec_idx,

    // Entries for the request engine
    output logic       [CTAB_N-1:0] o_entry_valid,
    output ctab_open_t [CTAB_N-1:0] o_entry,
    output logic                    o_opened_valid,
    output ctab_idx_t               o_opened_idx,

    // Completions
    output logic      o_cpl_valid,
    output held_rsp_t o_cpl,
    input  logic      i_cpl_ready,
    output logic      o_mshr_notify_valid,
    output mshr_idx_t o_mshr_notify_idx,
    output logic      o_dma_b_valid,
    output wbuf_idx_t o_dma_b_slot,

    // Entry freed
    output logic  o_free_valid,
    output line_t o_free_line,
    output way_t  o_free_way,
    output logic  o_free_full,
    output logic  o_full_open,

    // Plain cleanups of the FULL_INVAL line still queued
    output line_t o_full_line,
    input  logic  i_full_queued,

    output epoch_t                  o_epoch,
    output logic                    o_idle,
    output logic                    o_flush_open,
    output logic   [CTAB_ERR_W-1:0] o_proto_err_count
);

  localparam int unsigned SOURCE_N = 4;
  localparam int unsigned DEC_W = $clog2(SOURCE_N + 1);
  localparam int unsigned SRC_ACK = 0;
  localparam int unsigned SRC_FULL = 1;
  localparam int unsigned SRC_SINK = 2;
  localparam int unsigned SRC_PIPE = 3;
  localparam int unsigned TYPE_W = $bits(tx_type_e);

  typedef logic [CTAB_N-1:0] entry_mask_t;
  typedef logic [DEC_W-1:0] dec_t;
  typedef logic [CTAB_ERR_W-1:0] errors_t;

  if ((1 << CTAB_ERR_W) <= SOURCE_N) begin : g_error_width
    $error("fel_ctab: CTAB_ERR_W cannot hold one error per answer source");
  end

  function automatic ctab_idx_t encode(entry_mask_t mask);
    ctab_idx_t idx;
    idx = '0;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      if (mask[k]) idx = idx | ctab_idx_t'(k);
    end
    return idx;
  endfunction

  // Entry state
  entry_mask_t              valid_r;
  entry_mask_t              closed_r;
  count_t      [CTAB_N-1:0] count_r;
  // The atomic answer held in an entry is one word, so its rsp.poison[1] stays zero
  ctab_open_t  [CTAB_N-1:0] entry_r;
  epoch_t                   epoch_r;
  logic                     full_open_r;
  line_t                    full_line_r;
  errors_t                  error_count_r;

  // Retirement state. Bit i of older_r[j] is set when entry i closed before entry j, or in the
  // same cycle with the lower index. Only pairs of closed entries are read, and the diagonal
  // stays zero, so synthesis removes its bits.
  logic                     hold_r;
  entry_mask_t              hold_grant_r;
  entry_mask_t [CTAB_N-1:0] older_r;

  entry_mask_t              open_hit;
  count_t                   open_count;

  // Lookups
  entry_mask_t              pipe_match;
  entry_mask_t              sink_match;
  way_mask_t                way_lock;
  logic        [TYPE_W-1:0] pipe_type;
  logic        [TYPE_W-1:0] sink_type;

  always_comb begin
    way_lock  = '0;
    pipe_type = '0;
    sink_type = '0;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      pipe_match[k] = valid_r[k] && (entry_r[k].line == i_lookup_line);
      sink_match[k] = valid_r[k] && (entry_r[k].line == i_sink_line);
      if (valid_r[k] && (line_set(entry_r[k].line) == i_lookup_set)) begin
        way_lock[entry_r[k].way] = 1'b1;
      end
      if (pipe_match[k]) pipe_type = pipe_type | TYPE_W'(entry_r[k].type_);
      if (sink_match[k]) sink_type = sink_type | TYPE_W'(entry_r[k].type_);
    end
  end

  assign o_lookup_hit = |pipe_match;
  assign o_lookup_idx = encode(pipe_match);
  assign o_lookup_type = tx_type_e'(pipe_type);
  assign o_way_lock = way_lock;
  assign o_sink_hit = |sink_match;
  assign o_sink_idx = encode(sink_match);
  assign o_sink_type = tx_type_e'(sink_type);

  // Decrement sources, each checked against the type of its entry
  logic      [SOURCE_N-1:0] source_valid;
  ctab_idx_t [SOURCE_N-1:0] source_idx;
  logic      [SOURCE_N-1:0] source_ok;
  logic      [SOURCE_N-1:0] source_err;
  tx_type_e  [SOURCE_N-1:0] source_type;

  assign source_valid[SRC_ACK] = i_ack_valid;
  assign source_idx[SRC_ACK] = i_ack_idx;
  assign source_valid[SRC_FULL] = i_full_dec_valid;
  assign source_idx[SRC_FULL] = i_full_dec_idx;
  assign source_valid[SRC_SINK] = i_sink_dec_valid;
  assign source_idx[SRC_SINK] = i_sink_dec_idx;
  assign source_valid[SRC_PIPE] = i_pipe_dec_valid;
  assign source_idx[SRC_PIPE] = i_pipe_dec_idx;

  always_comb begin
    for (int unsigned s = 0; s < SOURCE_N; s++) begin
      source_type[s] = entry_r[source_idx[s]].type_;
    end
    source_ok[SRC_ACK] = valid_r[i_ack_idx] && (source_type[SRC_ACK] == TX_UPDATE);
    source_ok[SRC_FULL] = valid_r[i_full_dec_idx] && (source_type[SRC_FULL] == TX_FULL_INVAL);
    source_ok[SRC_SINK] = valid_r[i_sink_dec_idx] &&
        ((source_type[SRC_SINK] == TX_INVAL) || (source_type[SRC_SINK] == TX_BCAST_INVAL));
    source_ok[SRC_PIPE] = valid_r[i_pipe_dec_idx] &&
        ((source_type[SRC_PIPE] == TX_INVAL) || (source_type[SRC_PIPE] == TX_BCAST_INVAL));
    source_err = source_valid & ~source_ok;
  end

  // Per-entry sum, close on reaching zero, and answers beyond the count
  dec_t        [CTAB_N-1:0] dec;
  dec_t        [CTAB_N-1:0] excess;
  count_t      [CTAB_N-1:0] count_nxt;
  entry_mask_t              close;

  always_comb begin
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      dec[k] = '0;
      for (int unsigned s = 0; s < SOURCE_N; s++) begin
        if (source_valid[s] && source_ok[s] && (source_idx[s] == ctab_idx_t'(k))) begin
          dec[k] = dec[k] + dec_t'(1);
        end
      end
      if (count_r[k] <= count_t'(dec[k])) begin
        excess[k] = dec[k] - dec_t'(count_r[k]);
        count_nxt[k] = '0;
      end else begin
        excess[k] = '0;
        count_nxt[k] = count_r[k] - count_t'(dec[k]);
      end
      close[k] = valid_r[k] && !closed_r[k] && (dec[k] != '0) && (count_nxt[k] == '0);
    end
  end

  // Protocol errors of the cycle. Every source ends in one count or one error, so the sum is at
  // most SOURCE_N and fits. It is registered here to keep the adder off the register block's path.
  errors_t error_new;

  always_comb begin
    error_new = '0;
    for (int unsigned s = 0; s < SOURCE_N; s++) begin
      error_new = error_new + errors_t'(source_err[s]);
    end
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      error_new = error_new + errors_t'(excess[k]);
    end
  end

  assign o_proto_err_count = error_count_r;

  // Open
  always_comb begin
    open_hit = '0;
    if (i_open_valid) open_hit[i_open_idx] = 1'b1;
    open_count = (i_open.type_ == TX_FULL_INVAL) ? count_t'(i_l1_present) : i_open.count;
  end

  // Retirement, oldest closed entry first, a completion held until the formatter takes it. Every
  // write's ack is due a fixed time after its entry closed, so the oldest goes first.
  entry_mask_t              candidates;
  entry_mask_t              oldest;
  entry_mask_t              grant;
  ctab_idx_t                grant_idx;
  logic                     retire_valid;
  logic                     retire;
  entry_mask_t              retire_mask;
  entry_mask_t [CTAB_N-1:0] older_nxt;

  entry_mask_t              pending;
  entry_mask_t              full_entry;

  // A plain cleanup queued before the FULL_INVAL opened can still be behind its sender's flagged
  // answer. The FULL_INVAL waits for it, so the pipeline finds the entry and drops the cleanup.
  always_comb begin
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      pending[k] = entry_r[k].value_pending;
      full_entry[k] = (entry_r[k].type_ == TX_FULL_INVAL);
    end
    candidates = valid_r & closed_r & ~pending & ~(full_entry &{CTAB_N{i_full_queued}});
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      oldest[k] = candidates[k] && ((candidates & older_r[k]) == '0);
    end
    grant = hold_r ? hold_grant_r : oldest;
    grant_idx = encode(grant);
    retire_valid = hold_r || (oldest != '0);
  end

  assign o_cpl = entry_r[grant_idx].rsp;
  assign o_cpl_valid = retire_valid && entry_r[grant_idx].rsp.valid;
  assign retire = retire_valid && (!entry_r[grant_idx].rsp.valid || i_cpl_ready);
  assign retire_mask = retire ? grant : '0;
  assign o_mshr_notify_valid = retire && entry_r[grant_idx].notify_mshr;
  assign o_mshr_notify_idx = entry_r[grant_idx].mshr;
  assign o_dma_b_valid = retire && entry_r[grant_idx].dma_b.valid;
  assign o_dma_b_slot = entry_r[grant_idx].dma_b.slot;
  assign o_free_valid = retire;
  assign o_free_line = entry_r[grant_idx].line;
  assign o_free_way = entry_r[grant_idx].way;
  assign o_free_full = retire && (entry_r[grant_idx].type_ == TX_FULL_INVAL);

  // Close order. An entry that closes is younger than every closed entry and than the entries of
  // lower index that close with it, and older than every entry closed later.
  always_comb begin
    older_nxt = older_r;
    for (int unsigned j = 0; j < CTAB_N; j++) begin
      for (int unsigned i = 0; i < CTAB_N; i++) begin
        if (close[j]) begin
          older_nxt[j][i] = (valid_r[i] && closed_r[i]) || (close[i] && i < j);
        end else if (close[i]) begin
          older_nxt[j][i] = 1'b0;
        end
      end
    end
  end

  // State update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      closed_r <= '0;
      count_r <= '0;
      epoch_r <= '0;
      full_open_r <= 1'b0;
      full_line_r <= '0;
      error_count_r <= '0;
      hold_r <= 1'b0;
      hold_grant_r <= '0;
      older_r <= '0;
    end else begin
      for (int unsigned k = 0; k < CTAB_N; k++) begin
        if (open_hit[k]) begin
          valid_r[k]  <= 1'b1;
          closed_r[k] <= (open_count == '0);
          count_r[k]  <= open_count;
        end else begin
          if (retire_mask[k]) begin
            valid_r[k]  <= 1'b0;
            closed_r[k] <= 1'b0;
          end else if (close[k]) begin
            closed_r[k] <= 1'b1;
          end
          count_r[k] <= count_nxt[k];
        end
      end
      if (i_open_valid && (i_open.type_ == TX_FULL_INVAL)) begin
        epoch_r <= epoch_r + epoch_t'(1);
        full_open_r <= 1'b1;
        full_line_r <= i_open.line;
      end else if (o_free_full) begin
        full_open_r <= 1'b0;
      end
      error_count_r <= error_new;
      hold_r <= o_cpl_valid && !i_cpl_ready;
      hold_grant_r <= grant;
      older_r <= older_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      if (open_hit[k]) begin
        entry_r[k] <= i_open;
      end else if (i_value_valid && i_value.ctab_idx == ctab_idx_t'(k)) begin
        entry_r[k].value_pending <= 1'b0;
        entry_r[k].rsp.value     <= i_value.value;
        entry_r[k].rsp.poison[0] <= i_value.poison;
        entry_r[k].part[0].be    <= i_value.be;
        entry_r[k].part[0].data  <= i_value.data;
      end
    end
  end

  // Entries for the request engine, with the live count
  always_comb begin
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      o_entry[k] = entry_r[k];
      o_entry[k].count = count_r[k];
    end
  end

  assign o_entry_valid = valid_r & ~closed_r;
  assign o_opened_valid = i_open_valid;
  assign o_opened_idx = i_open_idx;
  assign o_free = ~valid_r;
  assign o_epoch = epoch_r;
  assign o_full_open = full_open_r;
  assign o_full_line = full_line_r;
  assign o_idle = (valid_r == '0);

  // Invalidations opened by the flush walk, closed ones included until they retire
  always_comb begin
    o_flush_open = 1'b0;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      o_flush_open = o_flush_open | (valid_r[k] & entry_r[k].flush);
    end
  end

`ifndef SYNTHESIS
  entry_mask_t line_taken;
  logic        full_open;

  always_comb begin
    full_open = 1'b0;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      line_taken[k] = valid_r[k] && (entry_r[k].line == i_open.line);
      full_open = full_open || (valid_r[k] && (entry_r[k].type_ == TX_FULL_INVAL));
    end
  end

  // Allocation
  a_open_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open_valid |-> !valid_r[i_open_idx])
  else $error("fel_ctab: open of an entry in use");

  a_one_entry_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open_valid |-> (line_taken == '0))
  else $error("fel_ctab: second entry for a line");

  a_open_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open_valid |-> (open_count != '0))
  else $error("fel_ctab: opened with a count of zero");

  a_dma_b_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_open_valid && i_open.dma_b.valid |->
      ((i_open.type_ == TX_INVAL) || (i_open.type_ == TX_BCAST_INVAL)) && !i_open.rsp.valid &&
      !i_open.notify_mshr && !i_open.value_pending)
  else $error("fel_ctab: DMA B opened beside a response, a notify or on a non-invalidation");

  a_one_full_inval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_open_valid && (i_open.type_ == TX_FULL_INVAL) |-> !full_open)
  else $error("fel_ctab: second FULL_INVAL");

  a_full_open_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_open_r == full_open)
  else $error("fel_ctab: FULL_INVAL flag disagrees with the entries");

  a_pointer_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_open_valid && ((i_open.type_ == TX_UPDATE) || (i_open.type_ == TX_INVAL)) |->
      (i_open.ptr_n != '0) && (i_open.ptr_n <= 3'(PTR_N)) &&
      (i_open.count == count_t'(i_open.ptr_n)))
  else $error("fel_ctab: pointer count and answer count disagree");

  // Lookups and counts
  a_lookup_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pipe_match
  ) && $onehot0(
      sink_match
  ))
  else $error("fel_ctab: a line matches two entries");

  a_ack_to_free_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ack_valid && !valid_r[i_ack_idx] |=> (o_proto_err_count != '0))
  else $error("fel_ctab: ack for a free entry not reported");

  a_ack_src_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_valid |-> !$isunknown(i_ack_src))
  else $error("fel_ctab: ack from an unknown L1");

  for (genvar k = 0; k < CTAB_N; k++) begin : g_entry_checks
    a_count_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[k] |-> (closed_r[k] == (count_r[k] == '0)))
    else $error("fel_ctab: entry %0d count and closed flag disagree", k);

    a_count_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[k] && !open_hit[k] |-> (count_nxt[k] <= count_r[k]))
    else $error("fel_ctab: entry %0d count underflow", k);
  end

  // Completion
  a_retire_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> $onehot(
      grant
  ) && ((grant & valid_r & closed_r) == grant))
  else $error("fel_ctab: retirement of an entry still counting");

  a_cpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cpl_valid && !i_cpl_ready |=> o_cpl_valid && $stable(
      o_cpl
  ))
  else $error("fel_ctab: completion changed before the formatter took it");

  a_value_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_value_valid |-> valid_r[i_value.ctab_idx] && entry_r[i_value.ctab_idx].value_pending)
  else $error("fel_ctab: atomic value for an entry that does not wait for one");

  a_dma_b_not_formatter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dma_b_valid |-> !o_cpl_valid)
  else $error("fel_ctab: DMA B retired through the formatter");

  a_full_waits_for_cleanups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_full |-> !i_full_queued)
  else $error("fel_ctab: FULL_INVAL retired with a plain cleanup of its line queued");

  // Close order against a stamp of each entry's closing cycle
  longint unsigned cycle;
  longint unsigned closed_at       [CTAB_N];
  logic            older_candidate;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      for (int unsigned k = 0; k < CTAB_N; k++) begin
        if (close[k] && !open_hit[k]) closed_at[k] <= cycle;
      end
    end
  end

  always_comb begin
    older_candidate = 1'b0;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      older_candidate = older_candidate || (candidates[k] && closed_at[k] < closed_at[grant_idx]);
    end
  end

  a_oldest_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire_valid && !hold_r |-> !older_candidate)
  else $error("fel_ctab: entry retired ahead of one that closed earlier");

  for (genvar j = 0; j < CTAB_N; j++) begin : g_order_checks
    for (genvar i = 0; i < CTAB_N; i++) begin : g_pair
      if (i != j) begin : g_other
        a_close_order_antisymmetric :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          valid_r[i] && closed_r[i] && valid_r[j] && closed_r[j] |->
            (older_r[j][i] != older_r[i][j]))
        else $error("fel_ctab: entries %0d and %0d not ordered", i, j);
      end
    end
  end

  // Invariant of the induction proof
  for (genvar k = 0; k < CTAB_N; k++) begin : g_free_checks
    a_free_entry_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !valid_r[k] |-> !closed_r[k] && count_r[k] == '0)
    else $error("fel_ctab: free entry %0d with a count or a closed flag", k);
  end
`endif

endmodule
