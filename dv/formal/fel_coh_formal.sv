// Unit proof harness of the coherence table and the ack and cleanup sink
//
// The acks, cleanups, pipeline decrements, queue pops and completion ready are free. Opens and
// atomic values are built from free inputs and folded into what the table asserts about them
// (a free entry, a line not already open, one FULL_INVAL, a count above zero, no response held
// by a FULL_INVAL, a DMA B only alone on an invalidation), and these fold conditions are what the
// slice asserts of the pipeline's P3 and the data array.
module fel_coh_formal
  import fel_pkg::*;
  import fel_formal_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input coh_free_t i_free
);

  localparam int unsigned SINK_QUEUE_N = 4;

  // Reset in the first cycle
  logic checking;

  fel_formal_reset_start u_reset_start (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_checking(checking)
  );

  // ---------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------
  logic                            cack_ready;
  logic                            clnup_ready;
  logic                            ack_valid;
  ctab_idx_t                       ack_idx;
  l1_id_t                          ack_src;
  line_t                           sink_line;
  logic                            sink_hit;
  ctab_idx_t                       sink_idx;
  tx_type_e                        sink_type;
  logic                            sink_dec_valid;
  ctab_idx_t                       sink_dec_idx;
  logic                            full_dec_valid;
  ctab_idx_t                       full_dec_idx;
  logic                            queue_valid;
  line_t                           full_line;
  logic                            sink_full_queued;
  logic                            sink_proto_err;

  logic           [    CTAB_N-1:0] ctab_free;
  logic                            open_valid;
  ctab_open_t                      open;
  logic                            value_valid;
  atomic_result_t                  value;
  logic           [    CTAB_N-1:0] entry_valid;
  ctab_open_t     [    CTAB_N-1:0] entry;
  logic                            cpl_valid;
  held_rsp_t                       cpl;
  logic                            free_valid;
  line_t                           free_line;
  logic                            free_full;
  logic                            dma_b_valid;
  wbuf_idx_t                       dma_b_slot;
  logic           [CTAB_ERR_W-1:0] ctab_proto_err_count;
  logic                            full_open;
  count_t                          l1_present;

  fel_sink u_sink (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ready         (i_free.ready),
      .i_cack_valid    (i_free.cack_valid),
      .o_cack_ready    (cack_ready),
      .i_cack_flit     (i_free.cack_flit),
      .i_clnup_valid   (i_free.clnup_valid),
      .o_clnup_ready   (clnup_ready),
      .i_clnup_flit    (i_free.clnup_flit),
      .o_ack_valid     (ack_valid),
      .o_ack_idx       (ack_idx),
      .o_ack_src       (ack_src),
      .o_sink_line     (sink_line),
      .i_sink_hit      (sink_hit),
      .i_sink_idx      (sink_idx),
      .i_sink_type     (sink_type),
      .o_sink_dec_valid(sink_dec_valid),
      .o_sink_dec_idx  (sink_dec_idx),
      .o_full_dec_valid(full_dec_valid),
      .o_full_dec_idx  (full_dec_idx),
      .o_clnup_valid   (queue_valid),
      .i_clnup_ready   (i_free.queue_ready),
      .o_clnup_src     (),
      .o_clnup_line    (),
      .i_full_line     (full_line),
      .o_full_queued   (sink_full_queued),
      .o_proto_err     (sink_proto_err)
  );

  fel_ctab u_ctab (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_l1_present       (l1_present),
      .o_free             (ctab_free),
      .i_open_valid       (open_valid),
      .i_open_idx         (i_free.open_idx),
      .i_open             (open),
      .i_value_valid      (value_valid),
      .i_value            (value),
      .i_lookup_line      ('0),
      .i_lookup_set       ('0),
      .o_lookup_hit       (),
      .o_lookup_idx       (),
      .o_lookup_type      (),
      .o_way_lock         (),
      .i_sink_line        (sink_line),
      .o_sink_hit         (sink_hit),
      .o_sink_idx         (sink_idx),
      .o_sink_type        (sink_type),
      .i_ack_valid        (ack_valid),
      .i_ack_idx          (ack_idx),
      .i_ack_src          (ack_src),
      .i_sink_dec_valid   (sink_dec_valid),
      .i_sink_dec_idx     (sink_dec_idx),
      .i_full_dec_valid   (full_dec_valid),
      .i_full_dec_idx     (full_dec_idx),
      .i_pipe_dec_valid   (i_free.pipe_dec_valid),
      .i_pipe_dec_idx     (i_free.pipe_dec_idx),
      .o_entry_valid      (entry_valid),
      .o_entry            (entry),
      .o_opened_valid     (),
      .o_opened_idx       (),
      .o_cpl_valid        (cpl_valid),
      .o_cpl              (cpl),
      .i_cpl_ready        (i_free.cpl_ready),
      .o_mshr_notify_valid(),
      .o_mshr_notify_idx  (),
      .o_dma_b_valid      (dma_b_valid),
      .o_dma_b_slot       (dma_b_slot),
      .o_free_valid       (free_valid),
      .o_free_line        (free_line),
      .o_free_full        (free_full),
      .o_full_open        (full_open),
      .o_full_line        (full_line),
      .i_full_queued      (sink_full_queued || i_free.ingress_full_queued),
      .o_epoch            (),
      .o_idle             (),
      .o_flush_open       (),
      .o_proto_err_count  (ctab_proto_err_count)
  );

  // ---------------------------------------------------------------------
  // Opens and atomic values, folded into what the table asserts of them
  // ---------------------------------------------------------------------
  logic line_taken;
  logic full_taken;

  always_comb begin
    line_taken = 1'b0;
    full_taken = 1'b0;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      line_taken = line_taken || (!ctab_free[k] && entry[k].line == i_free.open_line);
      full_taken = full_taken || (!ctab_free[k] && entry[k].type_ == TX_FULL_INVAL);
    end
  end

  assign l1_present = (i_free.l1_present == '0) ? count_t'(1) : i_free.l1_present;

  always_comb begin
    open = '0;
    open.type_ = i_free.open_type;
    open.line = i_free.open_line;
    open.dma_b.valid = i_free.open_dma_b.valid && i_free.open_type inside {TX_INVAL, TX_BCAST_INVAL};
    open.dma_b.slot = i_free.open_dma_b.slot;
    open.rsp.valid = i_free.open_rsp && i_free.open_type != TX_FULL_INVAL && !open.dma_b.valid;
    open.rsp.op = DRSP_WACK;
    open.value_pending = i_free.open_pending && !open.dma_b.valid;
    case (i_free.open_type)
      TX_UPDATE, TX_INVAL: begin
        open.count = count_t'(i_free.open_count[1:0]) + count_t'(1);
        open.ptr_n = 3'(open.count);
      end
      TX_BCAST_INVAL: open.count = (i_free.open_count == '0) ? count_t'(1) : i_free.open_count;
      default: open.count = '0;
    endcase
  end

  assign open_valid = i_free.open_valid && ctab_free[i_free.open_idx] && !line_taken &&
      !(i_free.open_type == TX_FULL_INVAL && full_taken);

  always_comb begin
    value = '0;
    value.to_ctab = 1'b1;
    value.ctab_idx = i_free.value_idx;
  end

  assign value_valid = i_free.value_valid && !ctab_free[i_free.value_idx] &&
      entry[i_free.value_idx].value_pending;

  // ---------------------------------------------------------------------
  // Independent count: each answer of the right kind takes one off its entry
  // ---------------------------------------------------------------------
  logic   [CTAB_N-1:0] live;
  count_t [CTAB_N-1:0] hits;
  count_t [CTAB_N-1:0] expect_count;
  count_t [CTAB_N-1:0] expect_count_r;
  logic   [CTAB_N-1:0] expect_valid_r;
  logic                inval_kind;

  always_comb begin
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      live[k] = !ctab_free[k];
      inval_kind = entry[k].type_ inside {TX_INVAL, TX_BCAST_INVAL};
      hits[k] = '0;
      if (ack_valid && ack_idx == ctab_idx_t'(k) && entry[k].type_ == TX_UPDATE) begin
        hits[k] = hits[k] + count_t'(1);
      end
      if (full_dec_valid && full_dec_idx == ctab_idx_t'(k) && entry[k].type_ == TX_FULL_INVAL) begin
        hits[k] = hits[k] + count_t'(1);
      end
      if (sink_dec_valid && sink_dec_idx == ctab_idx_t'(k) && inval_kind) begin
        hits[k] = hits[k] + count_t'(1);
      end
      if (i_free.pipe_dec_valid && i_free.pipe_dec_idx == ctab_idx_t'(k) && inval_kind) begin
        hits[k] = hits[k] + count_t'(1);
      end
      expect_count[k] = (entry[k].count > hits[k]) ? entry[k].count - hits[k] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_valid_r <= '0;
    end else begin
      expect_valid_r <= live;
    end
    expect_count_r <= expect_count;
  end

  // ---------------------------------------------------------------------
  // Accounting of acks and cleanups
  // ---------------------------------------------------------------------
  // Every ack or cleanup taken at the ports, and every pipeline decrement, is still in the sink,
  // went to the pipeline queue's consumer, or ended in exactly one table count, one protocol
  // error, or the plain-cleanup drop under a FULL_INVAL. An error is ended when the table reports
  // it, a cycle after it was found, and the table's registered count holds it until then.
  account_t       table_dec;
  account_t       ends_now;
  account_t       in_sink;
  account_t       accepted_r;
  account_t       pipe_in_r;
  account_t       handed_r;
  account_t       ended_r;
  logic           sink_drop;

  logic     [4:0] sink_outcomes;

  assign sink_drop = u_sink.plain && u_sink.full_match;
  assign sink_outcomes = {full_dec_valid, sink_dec_valid, u_sink.push, sink_proto_err, sink_drop};

  always_comb begin
    table_dec = '0;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      if (!u_ctab.open_hit[k]) begin
        table_dec = table_dec + account_t'(u_ctab.count_r[k] - u_ctab.count_nxt[k]);
      end
    end
    ends_now = table_dec + account_t'(ctab_proto_err_count) + account_t'(sink_proto_err) +
        account_t'(sink_drop);
    in_sink = account_t'(u_sink.ack_valid_r) + account_t'(u_sink.clnup_valid_r) +
        account_t'(u_sink.count_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      pipe_in_r  <= '0;
      handed_r   <= '0;
      ended_r    <= '0;
    end else begin
      accepted_r <= accepted_r + account_t'(i_free.cack_valid && cack_ready) +
          account_t'(i_free.clnup_valid && clnup_ready);
      pipe_in_r <= pipe_in_r + account_t'(i_free.pipe_dec_valid);
      handed_r <= handed_r + account_t'(queue_valid && i_free.queue_ready);
      ended_r <= ended_r + ends_now;
    end
  end

  // ---------------------------------------------------------------------
  // Completions: one for every transaction that holds a response
  // ---------------------------------------------------------------------
  account_t opened_rsp_r;
  account_t sent_rsp_r;
  account_t held_rsp;

  always_comb begin
    held_rsp = '0;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      held_rsp = held_rsp + account_t'(u_ctab.valid_r[k] && u_ctab.entry_r[k].rsp.valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_rsp_r <= '0;
      sent_rsp_r   <= '0;
    end else begin
      opened_rsp_r <= opened_rsp_r + account_t'(open_valid && open.rsp.valid);
      sent_rsp_r   <= sent_rsp_r + account_t'(cpl_valid && i_free.cpl_ready);
    end
  end

  // ---------------------------------------------------------------------
  // DMA B: one for every transaction that holds one, with the slot it was opened with
  // ---------------------------------------------------------------------
  account_t               opened_b_r;
  account_t               sent_b_r;
  account_t               held_b;
  logic      [CTAB_N-1:0] b_opened_r;
  wbuf_idx_t [CTAB_N-1:0] b_slot_r;
  logic                   b_right;

  always_comb begin
    held_b  = '0;
    b_right = !dma_b_valid || (free_valid && !cpl_valid);
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      held_b = held_b + account_t'(u_ctab.valid_r[k] && u_ctab.entry_r[k].dma_b.valid);
      if (u_ctab.valid_r[k]) begin
        b_right = b_right && u_ctab.entry_r[k].dma_b.valid == b_opened_r[k] &&
            u_ctab.entry_r[k].dma_b.slot == b_slot_r[k] && !(u_ctab.entry_r[k].dma_b.valid &&
            (u_ctab.entry_r[k].rsp.valid || u_ctab.entry_r[k].value_pending));
      end
      if (u_ctab.retire_mask[k]) begin
        b_right = b_right && dma_b_valid == b_opened_r[k] && (!dma_b_valid || dma_b_slot == b_slot_r[k]);
      end
      // A closed DMA B entry that is picked retires whatever the formatter does
      if (u_ctab.grant[k] && u_ctab.retire_valid && u_ctab.entry_r[k].dma_b.valid) begin
        b_right = b_right && u_ctab.retire_mask[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opened_b_r <= '0;
      sent_b_r   <= '0;
      b_opened_r <= '0;
    end else begin
      opened_b_r <= opened_b_r + account_t'(open_valid && open.dma_b.valid);
      sent_b_r   <= sent_b_r + account_t'(dma_b_valid);
      if (open_valid) begin
        b_opened_r[i_free.open_idx] <= open.dma_b.valid;
      end
    end
    if (open_valid) begin
      b_slot_r[i_free.open_idx] <= open.dma_b.slot;
    end
  end

  // ---------------------------------------------------------------------
  // Shape of the table and the sink queue
  // ---------------------------------------------------------------------
  logic [CTAB_N-1:0] zero_iff_closed;
  logic [CTAB_N-1:0] free_clean;
  logic [CTAB_N-1:0] retire_at_zero;
  logic              lines_unique;
  logic              full_flag_right;
  logic              full_once;
  logic              hold_right;
  logic              order_right;
  logic              queue_right;

  always_comb begin
    lines_unique = 1'b1;
    full_flag_right = 1'b0;
    full_once = 1'b1;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      zero_iff_closed[k] = !u_ctab.valid_r[k] || (u_ctab.closed_r[k] == (u_ctab.count_r[k] == '0));
      free_clean[k] = u_ctab.valid_r[k] || (!u_ctab.closed_r[k] && u_ctab.count_r[k] == '0);
      retire_at_zero[k] = !u_ctab.retire_mask[k] ||
          (u_ctab.valid_r[k] && u_ctab.closed_r[k] && u_ctab.count_r[k] == '0 &&
           !u_ctab.entry_r[k].value_pending);
      full_flag_right = full_flag_right ||
          (u_ctab.valid_r[k] && u_ctab.entry_r[k].type_ == TX_FULL_INVAL);
      for (int unsigned j = k + 1; j < CTAB_N; j++) begin
        if (u_ctab.valid_r[k] && u_ctab.valid_r[j]) begin
          lines_unique = lines_unique && u_ctab.entry_r[k].line != u_ctab.entry_r[j].line;
          full_once = full_once && !(u_ctab.entry_r[k].type_ == TX_FULL_INVAL &&
                                     u_ctab.entry_r[j].type_ == TX_FULL_INVAL);
        end
      end
    end
    full_flag_right = (full_flag_right == u_ctab.full_open_r);

    // Any two closed entries are in one order or the other
    order_right = 1'b1;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      for (int unsigned j = k + 1; j < CTAB_N; j++) begin
        if (u_ctab.valid_r[k] && u_ctab.closed_r[k] && u_ctab.valid_r[j] && u_ctab.closed_r[j]) begin
          order_right = order_right && (u_ctab.older_r[k][j] != u_ctab.older_r[j][k]);
        end
      end
    end
    hold_right = !u_ctab.hold_r || (u_ctab.hold_grant_r != '0 &&
        (u_ctab.hold_grant_r & (u_ctab.hold_grant_r - 1'b1)) == '0);
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      if (u_ctab.hold_r && u_ctab.hold_grant_r[k]) begin
        hold_right = hold_right && u_ctab.valid_r[k] && u_ctab.closed_r[k] &&
            !u_ctab.entry_r[k].value_pending && u_ctab.entry_r[k].rsp.valid;
      end
    end
    queue_right = u_sink.count_r <= 3'(SINK_QUEUE_N) &&
        u_sink.tail_r == u_sink.head_r + 2'(u_sink.count_r);
  end

  // ---------------------------------------------------------------------
  // Entries taken and the FULL_INVAL flag raised only by an open
  // ---------------------------------------------------------------------
  // The pipeline proof folds the table's free entries and flag by these two properties.
  logic [CTAB_N-1:0] free_before_r;
  logic [CTAB_N-1:0] opened_r;
  logic              full_before_r;
  logic              full_opened_r;
  logic              taken_by_open;
  logic              full_by_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_before_r <= '1;
      opened_r      <= '0;
      full_before_r <= 1'b0;
      full_opened_r <= 1'b0;
    end else begin
      free_before_r <= ctab_free;
      opened_r      <= open_valid ? CTAB_N'(1) << i_free.open_idx : '0;
      full_before_r <= full_open;
      full_opened_r <= open_valid && open.type_ == TX_FULL_INVAL;
    end
  end

  assign taken_by_open = (free_before_r & ~opened_r & ~ctab_free) == '0;
  assign full_by_open  = !full_open || full_before_r || full_opened_r;

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_coh_answer_ends_once :
      assert (accepted_r + pipe_in_r == ended_r + handed_r + account_t'(u_ctab.error_count_r) +
              in_sink);
      a_coh_one_completion : assert (opened_rsp_r == sent_rsp_r + held_rsp);
      a_coh_zero_iff_closed : assert (zero_iff_closed == '1);
      a_coh_free_clean : assert (free_clean == '1);
      a_coh_retire_at_zero : assert (retire_at_zero == '1);
      a_coh_lines_unique : assert (lines_unique);
      a_coh_full_once : assert (full_once);
      a_coh_full_flag : assert (full_flag_right);
      a_coh_hold : assert (hold_right);
      a_coh_close_order : assert (order_right);
      a_coh_sink_queue : assert (queue_right);
      a_coh_sink_one_outcome : assert ((sink_outcomes & (sink_outcomes - 1'b1)) == '0);
      a_coh_cpl_retires : assert (!(cpl_valid && i_free.cpl_ready) || free_valid);
      a_coh_taken_by_open : assert (taken_by_open);
      a_coh_full_by_open : assert (full_by_open);
      a_coh_one_b : assert (opened_b_r == sent_b_r + held_b);
      a_coh_b_path : assert (b_right);
    end
  end

  for (genvar k = 0; k < CTAB_N; k++) begin : g_count
    always_ff @(posedge i_clk) begin
      if (checking && expect_valid_r[k]) begin
        a_coh_count_step : assert (entry[k].count == expect_count_r[k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_coh_update_closed_by_ack :
      cover (u_ctab.close[0] && ack_valid && ack_idx == '0 && entry[0].type_ == TX_UPDATE);
      c_coh_older_entry_first : cover (u_ctab.retire && u_ctab.grant[1] && u_ctab.candidates[0]);
      c_coh_inval_closed_by_sink : cover (sink_dec_valid && u_ctab.close != '0);
      c_coh_full_retired : cover (free_full);
      c_coh_two_decrements : cover (u_ctab.dec[0] >= 2);
      c_coh_excess : cover (u_ctab.excess != '0);
      c_coh_held_completion : cover (u_ctab.hold_r);
      c_coh_b_formatter_busy : cover (dma_b_valid && !i_free.cpl_ready);
      c_coh_b_two_decrements :
      cover (u_ctab.close[0] && u_ctab.dec[0] >= 2 && u_ctab.entry_r[0].dma_b.valid);
    end
  end
`else
  a_coh_answer_ends_once :
  assert property (@(posedge i_clk) disable iff (!checking)
    accepted_r + pipe_in_r == ended_r + handed_r + account_t'(u_ctab.error_count_r) + in_sink)
  else $error("ack or cleanup lost or retired twice in the table and sink");

  a_coh_one_completion :
  assert property (@(posedge i_clk) disable iff (!checking) opened_rsp_r == sent_rsp_r + held_rsp)
  else $error("transaction completion lost or sent twice");

  a_coh_zero_iff_closed :
  assert property (@(posedge i_clk) disable iff (!checking) zero_iff_closed == '1)
  else $error("open entry closed with a count left, or open at zero");

  a_coh_free_clean :
  assert property (@(posedge i_clk) disable iff (!checking) free_clean == '1)
  else $error("free entry with a count or a closed flag");

  a_coh_retire_at_zero :
  assert property (@(posedge i_clk) disable iff (!checking) retire_at_zero == '1)
  else $error("entry retired before its count reached zero");

  a_coh_lines_unique :
  assert property (@(posedge i_clk) disable iff (!checking) lines_unique)
  else $error("two entries for one line");

  a_coh_full_once :
  assert property (@(posedge i_clk) disable iff (!checking) full_once)
  else $error("two FULL_INVAL entries open");

  a_coh_full_flag :
  assert property (@(posedge i_clk) disable iff (!checking) full_flag_right)
  else $error("FULL_INVAL flag disagrees with the entries");

  a_coh_hold :
  assert property (@(posedge i_clk) disable iff (!checking) hold_right)
  else $error("held completion of an entry that cannot retire");

  a_coh_close_order :
  assert property (@(posedge i_clk) disable iff (!checking) order_right)
  else $error("two closed entries without a close order");

  a_coh_sink_queue :
  assert property (@(posedge i_clk) disable iff (!checking) queue_right)
  else $error("sink queue pointers disagree with its count");

  a_coh_sink_one_outcome :
  assert property (@(posedge i_clk) disable iff (!checking) $onehot0(sink_outcomes))
  else $error("cleanup with two outcomes in the sink");

  a_coh_cpl_retires :
  assert property (@(posedge i_clk) disable iff (!checking)
    cpl_valid && i_free.cpl_ready |-> free_valid)
  else $error("completion sent without its entry retiring");

  a_coh_taken_by_open :
  assert property (@(posedge i_clk) disable iff (!checking) taken_by_open)
  else $error("table entry taken without an open");

  a_coh_full_by_open :
  assert property (@(posedge i_clk) disable iff (!checking) full_by_open)
  else $error("FULL_INVAL flag raised without an open");

  a_coh_one_b :
  assert property (@(posedge i_clk) disable iff (!checking) opened_b_r == sent_b_r + held_b)
  else $error("DMA B lost or sent twice");

  a_coh_b_path :
  assert property (@(posedge i_clk) disable iff (!checking) b_right)
  else $error("DMA B sent with another slot, through the formatter, or held back");

  for (genvar k = 0; k < CTAB_N; k++) begin : g_count
    a_coh_count_step :
    assert property (@(posedge i_clk) disable iff (!checking) live[k] |=> entry[k].count == $past(
        expect_count[k]
    ))
    else $error("entry %0d count moved other than by its answers", k);
  end
`endif

endmodule
