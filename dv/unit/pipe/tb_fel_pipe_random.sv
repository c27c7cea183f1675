// Random testbench of the lookup pipeline: behavioural tables and a directory model
module tb_fel_pipe_random;
  import fel_pkg::*;
  import fel_pipe_pkg::*;

  localparam int unsigned CLOCK_HALF = 5;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned MAX_OPS = 65536;
  localparam int unsigned FIRST_SET = (SETS > 4) ? 3 : 0;
  localparam int unsigned SET_N = (SETS > 1) ? 2 : 1;
  localparam int unsigned TAG_N = WAYS + WAYS / 2;
  localparam int unsigned LINE_N = SET_N * TAG_N;
  localparam int unsigned SRC_N = (L1_COUNT < 8) ? L1_COUNT : 8;
  localparam int unsigned SLACK = 6;
  localparam slice_t SLICE = 6'd21;

  logic                      i_clk;
  logic                      i_rst_n;

  logic                      ready;
  threshold_t                threshold;
  hold_t                     hold;
  set_way_t   [ WAIT_N-1:0] kept;
  set_way_t   [ WAIT_N-1:0] held;
  set_way_t                  handoff;
  logic                      op_valid;
  pipe_op_t                  op;
  logic                      p2_valid;
  p2_outcome_t               p2;
  logic                      rsp_return;
  line_t                     ctab_lookup_line;
  set_t                      ctab_lookup_set;
  logic                      ctab_lookup_hit;
  ctab_idx_t                 ctab_lookup_idx;
  tx_type_e                  ctab_lookup_type;
  way_mask_t                 ctab_way_lock;
  logic        [ CTAB_N-1:0] ctab_free;
  logic                      ctab_open_valid;
  ctab_idx_t                 ctab_open_idx;
  ctab_open_t                ctab_open;
  logic                      ctab_dec_valid;
  ctab_idx_t                 ctab_dec_idx;
  line_t                     mshr_lookup_line;
  set_t                      mshr_lookup_set;
  logic                      mshr_lookup_hit;
  mshr_idx_t                 mshr_lookup_idx;
  logic                      mshr_lookup_mergeable;
  way_mask_t                 mshr_way_lock;
  logic        [ MSHR_N-1:0] mshr_free;
  logic                      mshr_alloc_valid;
  mshr_idx_t                 mshr_alloc_idx;
  mshr_alloc_t               mshr_alloc;
  logic                      mshr_merge_valid;
  mshr_idx_t                 mshr_merge_idx;
  rsp_target_t               mshr_merge_target;
  dma_target_t               mshr_merge_dma;
  logic                      mshr_fill_done_valid;
  mshr_idx_t                 mshr_fill_done_idx;
  logic        [   WB_N-1:0] wb_free_lb;
  logic        [  PWL_N-1:0] wb_free_pwl;
  logic                      wb_alloc_valid;
  wb_idx_t                   wb_alloc_lb;
  pwl_idx_t                  wb_alloc_pwl;
  line_t                     wb_alloc_line;
  logic                      data_cmd_valid;
  data_cmd_t                 data_cmd;
  logic                      data_fill_next_valid;
  mshr_idx_t                 data_fill_next_mshr;
  logic        [WPASS_N-1:0] wpass_valid;
  set_t        [WPASS_N-1:0] wpass_set;
  way_t        [WPASS_N-1:0] wpass_way;
  logic                      rsp_cmd_valid;
  rsp_cmd_t                  rsp_cmd;
  logic                      proto_err;
  logic                      dir_parity_err;
  line_t                     dir_parity_line;
  logic                      ctab_full_open;
  dma_wslot_t                data_wbuf_p1;
  dma_wslot_t                data_wbuf_p2;
  dma_wr_done_t              dma_wr_done;
  class_masks_t              way_mask;
  logic                      class_miss_valid;
  req_class_t                class_miss_class;

  fel_pipe u_dut (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .o_ready                (ready),
      .i_threshold            (threshold),
      .i_epoch                (8'd0),
      .i_way_mask             (way_mask),
      .o_class_miss_valid     (class_miss_valid),
      .o_class_miss_class     (class_miss_class),
      .i_flush_range          (1'b0),
      .i_flush_base           ('0),
      .i_flush_limit          ('0),
      .i_op_valid             (op_valid),
      .i_op                   (op),
      .i_hold                 (hold),
      .i_kept                 (kept),
      .i_held                 (held),
      .i_handoff              (handoff),
      .o_p2_valid             (p2_valid),
      .o_p2                   (p2),
      .o_rsp_return           (rsp_return),
      .o_ctab_lookup_line     (ctab_lookup_line),
      .o_ctab_lookup_set      (ctab_lookup_set),
      .i_ctab_lookup_hit      (ctab_lookup_hit),
      .i_ctab_lookup_idx      (ctab_lookup_idx),
      .i_ctab_lookup_type     (ctab_lookup_type),
      .i_ctab_way_lock        (ctab_way_lock),
      .i_ctab_free            (ctab_free),
      .i_ctab_full_open       (ctab_full_open),
      // The reservation table is not part of this unit: no live reservation, every LL granted
      .i_rsv_lookup_live      (1'b0),
      .i_rsv_set_granted      (1'b1),
      .o_ctab_open_valid      (ctab_open_valid),
      .o_ctab_open_idx        (ctab_open_idx),
      .o_ctab_open            (ctab_open),
      .o_ctab_dec_valid       (ctab_dec_valid),
      .o_ctab_dec_idx         (ctab_dec_idx),
      .o_mshr_lookup_line     (mshr_lookup_line),
      .o_mshr_lookup_set      (mshr_lookup_set),
      .i_mshr_lookup_hit      (mshr_lookup_hit),
      .i_mshr_lookup_idx      (mshr_lookup_idx),
      .i_mshr_lookup_mergeable(mshr_lookup_mergeable),
      .i_mshr_way_lock        (mshr_way_lock),
      .i_mshr_free            (mshr_free),
      .o_mshr_alloc_valid     (mshr_alloc_valid),
      .o_mshr_alloc_idx       (mshr_alloc_idx),
      .o_mshr_alloc           (mshr_alloc),
      .o_mshr_merge_valid     (mshr_merge_valid),
      .o_mshr_merge_idx       (mshr_merge_idx),
      .o_mshr_merge_target    (mshr_merge_target),
      .o_mshr_merge_dma       (mshr_merge_dma),
      .o_mshr_fill_done_valid (mshr_fill_done_valid),
      .o_mshr_fill_done_idx   (mshr_fill_done_idx),
      .i_wb_free_lb           (wb_free_lb),
      .i_wb_free_pwl          (wb_free_pwl),
      .o_wb_alloc_valid       (wb_alloc_valid),
      .o_wb_alloc_lb          (wb_alloc_lb),
      .o_wb_alloc_pwl         (wb_alloc_pwl),
      .o_wb_alloc_line        (wb_alloc_line),
      .o_data_cmd_valid       (data_cmd_valid),
      .o_data_cmd             (data_cmd),
      .o_data_fill_next_valid (data_fill_next_valid),
      .o_data_fill_next_mshr  (data_fill_next_mshr),
      .o_data_wbuf_p1         (data_wbuf_p1),
      .o_data_wbuf_p2         (data_wbuf_p2),
      .i_wpass_valid          (wpass_valid),
      .i_wpass_set            (wpass_set),
      .i_wpass_way            (wpass_way),
      .o_rsp_cmd_valid        (rsp_cmd_valid),
      .o_rsp_cmd              (rsp_cmd),
      .i_rsp_alloc_slot       ('0),
      .o_proto_err            (proto_err),
      .o_dir_parity_err       (dir_parity_err),
      .o_dir_parity_line      (dir_parity_line),
      .o_dma_wr_done          (dma_wr_done)
  );

  initial begin
    i_clk = 1'b0;
    forever #(CLOCK_HALF) i_clk = !i_clk;
  end

  int errors;
  bit pressure;
  int cycle;

  task automatic fail(string what);
    $error("cycle %0d: %s", cycle, what);
    errors++;
  endtask

  // ------------------------------------------------------------------
  // Lines under test and the reference directory
  // ------------------------------------------------------------------
  function automatic line_t line_of(int li);
    return make_line(tag_t'(li % TAG_N + 7), set_t'(FIRST_SET + li / TAG_N), SLICE);
  endfunction

  function automatic int index_of(line_t line);
    for (int li = 0; li < LINE_N; li++) begin
      if (line_of(li) == line) return li;
    end
    return -1;
  endfunction

  function automatic int set_index(line_t line);
    return int'(line_set(line)) - FIRST_SET;
  endfunction

  bit m_present[LINE_N];
  bit m_bad[LINE_N];
  int m_way[LINE_N];
  bit m_dirty[LINE_N];
  int m_count[LINE_N];
  bit m_mode[LINE_N];
  int m_ptr[LINE_N][$];
  int owner[SET_N][WAYS];

  // Registration by the directory rules
  task automatic model_register(int li, int src, int thr);
    if (!m_mode[li]) begin
      if (m_count[li] < thr) begin
        m_ptr[li].push_back(src);
      end else begin
        m_mode[li] = 1'b1;
        m_ptr[li]  = {};
      end
    end
    m_count[li]++;
  endtask

  task automatic model_empty(int li);
    m_count[li] = 0;
    m_mode[li]  = 1'b0;
    m_ptr[li]   = {};
  endtask

  // ------------------------------------------------------------------
  // Behavioural tables
  // ------------------------------------------------------------------
  bit          e_valid      [MSHR_N];
  int          e_li         [MSHR_N];
  int          e_way        [MSHR_N];
  rsp_target_t e_target     [MSHR_N] [$];
  rbuf_mask_t  e_rows       [MSHR_N];
  dma_wslot_t  e_install    [MSHR_N];
  int          e_ctab       [MSHR_N];
  int          e_ready_at   [MSHR_N];
  bit          e_closed     [MSHR_N];
  int          e_closed_at  [MSHR_N];
  bit          e_sent       [MSHR_N];

  bit          c_valid      [CTAB_N];
  int          c_li         [CTAB_N];
  line_t       c_line       [CTAB_N];
  int          c_way        [CTAB_N];
  tx_type_e    c_type       [CTAB_N];
  int          c_close_at   [CTAB_N];
  int          c_closed_li  [CTAB_N];
  int          c_closed_at  [CTAB_N];
  bit          c_closed_full[CTAB_N];
  bit          c_flush      [CTAB_N];
  // Now and then the table shows no free entry, so that misses over a victim with bad parity meet
  // a full table with the FULL_INVAL slot free
  bit          ctab_hidden;

  int          lb_free_at   [  WB_N];
  int          pwl_free_at  [ PWL_N];
  bit          lb_used      [  WB_N];
  bit          pwl_used     [ PWL_N];

  int          wp_set       [     $];
  int          wp_way       [     $];
  int          wp_until     [     $];

  int          line_release [LINE_N];
  int          set_release  [ SET_N];
  int          mshr_release;
  int          ctab_release;
  int          full_release;
  int          wb_release;
  int          line_hold    [LINE_N];

  always_comb begin
    mshr_lookup_hit       = 1'b0;
    mshr_lookup_idx       = '0;
    mshr_lookup_mergeable = 1'b0;
    mshr_way_lock         = '0;
    for (int k = 0; k < MSHR_N; k++) begin
      mshr_free[k] = !e_valid[k];
      if (e_valid[k] && line_of(e_li[k]) == mshr_lookup_line) begin
        mshr_lookup_hit       = 1'b1;
        mshr_lookup_idx       = mshr_idx_t'(k);
        mshr_lookup_mergeable = !e_closed[k] &&
            e_target[k].size() + $countones(e_rows[k]) < MSHR_TARGETS;
      end
      if (e_valid[k] && line_set(line_of(e_li[k])) == mshr_lookup_set) begin
        mshr_way_lock[e_way[k]] = 1'b1;
      end
    end
    ctab_lookup_hit  = 1'b0;
    ctab_lookup_idx  = '0;
    ctab_lookup_type = TX_UPDATE;
    ctab_way_lock    = '0;
    ctab_full_open   = 1'b0;
    for (int k = 0; k < CTAB_N; k++) begin
      ctab_free[k] = !c_valid[k] &&
          (!ctab_hidden || (ctab_open_valid && int'(ctab_open_idx) == k));
      if (c_valid[k] && c_type[k] == TX_FULL_INVAL) ctab_full_open = 1'b1;
      if (c_valid[k] && c_line[k] == ctab_lookup_line) begin
        ctab_lookup_hit  = 1'b1;
        ctab_lookup_idx  = ctab_idx_t'(k);
        ctab_lookup_type = c_type[k];
      end
      if (c_valid[k] && line_set(c_line[k]) == ctab_lookup_set) begin
        ctab_way_lock[c_way[k]] = 1'b1;
      end
    end
    for (int k = 0; k < WB_N; k++) wb_free_lb[k] = !lb_used[k];
    for (int k = 0; k < PWL_N; k++) wb_free_pwl[k] = !pwl_used[k];
    wpass_valid = '0;
    wpass_set   = '0;
    wpass_way   = '0;
    for (int k = 0; k < wp_set.size() && k < WPASS_N; k++) begin
      wpass_valid[k] = 1'b1;
      wpass_set[k]   = set_t'(wp_set[k] + FIRST_SET);
      wpass_way[k]   = way_t'(wp_way[k]);
    end
  end

  function automatic bit line_locked(int li);
    for (int k = 0; k < MSHR_N; k++) if (e_valid[k] && e_li[k] == li) return 1'b1;
    for (int k = 0; k < CTAB_N; k++) if (c_valid[k] && c_li[k] == li) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit way_locked(int s, int w);
    for (int k = 0; k < MSHR_N; k++)
    if (e_valid[k] && e_li[k] / TAG_N == s && e_way[k] == w) return 1;
    for (int k = 0; k < CTAB_N; k++)
    if (c_valid[k] && c_li[k] / TAG_N == s && c_way[k] == w) return 1;
    foreach (wp_set[k]) if (wp_set[k] == s && wp_way[k] == w) return 1;
    return 0;
  endfunction

  // Ways kept out of victim choice, and since when. Flush operations own the lower half of the
  // wait slots and keep their way from their first P0 until they leave, as the wait buffer does;
  // the upper half is kept at random.
  localparam int unsigned FLUSH_SLOTS = WAIT_N / 2;
  int kept_since[WAIT_N];
  int set_hold  [SET_N];

  function automatic bit way_kept(int s, int w, int since);
    for (int k = 0; k < WAIT_N; k++) begin
      if (kept[k].valid && int'(kept[k].set) == s + FIRST_SET && int'(kept[k].way) == w &&
          kept_since[k] <= since) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Ways held for woken waiters of the upper slots, and since when
  int held_since[WAIT_N];

  function automatic bit way_held(int s, int w, int slot, int since);
    for (int k = 0; k < WAIT_N; k++) begin
      if (held[k].valid && int'(held[k].set) == s + FIRST_SET && int'(held[k].way) == w &&
          k != slot && held_since[k] <= since) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A hold raised on a way of the mask after P1 looked sends a miss back to wait
  function automatic bit hold_raised(int s, way_mask_t mask, int slot);
    for (int k = 0; k < WAIT_N; k++) begin
      if (held[k].valid && int'(held[k].set) == s + FIRST_SET && mask[held[k].way] && k != slot &&
          held_since[k] + SLACK > cycle) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Ways of an operation's set held for other waiters or in hand-off, as its P2 sees them
  function automatic way_mask_t held_for_others(pipe_op_t o);
    way_mask_t ways;
    set_t      set;
    ways = '0;
    set  = line_set(o.kind == OPK_FILL ? o.fill.line : o.req.line);
    for (int k = 0; k < WAIT_N; k++) begin
      if (held[k].valid && held[k].set == set && !(o.has_slot && int'(o.slot) == k)) begin
        ways[held[k].way] = 1'b1;
      end
    end
    if (handoff.valid && handoff.set == set) ways[handoff.way] = 1'b1;
    return ways;
  endfunction

  // The way held for the operation itself, in its set
  function automatic way_mask_t held_for_self(pipe_op_t o);
    way_mask_t ways;
    ways = '0;
    if (o.has_slot && held[o.slot].valid && held[o.slot].set == line_set(o.req.line)) begin
      ways[held[o.slot].way] = 1'b1;
    end
    return ways;
  endfunction

  // A write hit that would open a transaction parks on a way held for another waiter
  function automatic bit hold_due(int id, int li);
    return m_present[li] && !m_bad[li] && m_count[li] != 0 && r_held[id][m_way[li]];
  endfunction

  // Hand-offs of the last cycles by set and way, which P2 refuses as victims
  int handoff_at[SET_N][WAYS];

  function automatic bit handoff_raised(int s, way_mask_t mask);
    for (int w = 0; w < WAYS; w++) begin
      if (mask[w] && handoff_at[s][w] + SLACK > cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int free_ways(int s, way_mask_t mask, int slot);
    int n;
    n = 0;
    for (int w = 0; w < WAYS; w++) begin
      if (mask[w] && !way_locked(s, w) && !way_kept(s, w, cycle) && !way_held(s, w, slot, cycle))
        n++;
    end
    return n;
  endfunction

  function automatic int count_free(bit used[], int n);
    int f;
    f = 0;
    for (int k = 0; k < n; k++) if (!used[k]) f++;
    return f;
  endfunction

  // ------------------------------------------------------------------
  // Operations in flight and their results
  // ------------------------------------------------------------------
  pipe_op_t    ops                 [MAX_OPS];
  way_mask_t   op_mask             [MAX_OPS];
  int          op_thr              [MAX_OPS];
  bit          r_p2_valid          [MAX_OPS];
  p2_outcome_t r_p2                [MAX_OPS];
  bit          r_rsp_return        [MAX_OPS];
  hold_t       r_hold              [MAX_OPS];
  way_mask_t   r_held              [MAX_OPS];
  way_mask_t   r_held_own          [MAX_OPS];
  set_way_t    r_handoff           [MAX_OPS];
  int          id_p0;
  int          id_p1;
  int          id_p2;
  int          id_p3;
  int          next_id;
  int          done_id;

  // Snapshot of the P3 outputs
  logic        s_ctab_open_valid;
  ctab_idx_t   s_ctab_open_idx;
  ctab_open_t  s_ctab_open;
  logic        s_ctab_dec_valid;
  ctab_idx_t   s_ctab_dec_idx;
  logic        s_mshr_alloc_valid;
  mshr_idx_t   s_mshr_alloc_idx;
  mshr_alloc_t s_mshr_alloc;
  logic        s_mshr_merge_valid;
  mshr_idx_t   s_mshr_merge_idx;
  rsp_target_t s_mshr_merge_target;
  logic        s_fill_done_valid;
  mshr_idx_t   s_fill_done_idx;
  logic        s_wb_alloc_valid;
  wb_idx_t     s_wb_alloc_lb;
  pwl_idx_t    s_wb_alloc_pwl;
  line_t       s_wb_alloc_line;
  logic        s_data_valid;
  data_cmd_t   s_data;
  logic        s_rsp_valid;
  rsp_cmd_t    s_rsp;
  logic        s_proto_err;
  logic        s_parity_err;
  line_t       s_parity_line;
  logic        s_tag_we;
  logic        s_tag_valid;
  logic        s_tag_dirty;
  dma_target_t s_mshr_merge_dma;
  dma_wr_done_t s_dma_wr_done;
  logic        s_class_miss_valid;
  req_class_t  s_class_miss_class;

  pipe_op_t    replay_op           [      $];
  int          replay_at           [      $];
  int          stat_hit;
  int          stat_miss;
  int          stat_merge;
  int          stat_park;
  int          stat_evict;
  int          stat_dec;
  int          stat_update;
  int          stat_bcast;
  int          stat_fill;
  int          stat_full_own;
  int          stat_full_victim;
  int          stat_full_wait;
  int          stat_parity_clnup;
  int          stat_flush;
  int          stat_flush_full;
  int          stat_kept;
  int          stat_kept_skip;
  int          stat_announce;
  int          stat_dma_rd_hit;
  int          stat_dma_rd_merge;
  int          stat_dma_rd_miss;
  int          stat_dma_wr_full;
  int          stat_dma_wr_part;
  int          stat_dma_wr_inval;
  int          stat_dma_wr_bcast;
  int          stat_dma_wr_install;
  int          stat_dma_wr_part_miss;
  int          stat_install_fill;
  int          stat_dma_fill;
  int          stat_dma_full_own;
  int          stat_flush_behind;
  int          stat_masked_miss;
  int          stat_one_way_miss;
  int          stat_way_park;
  int          stat_hold_park;
  int          stat_hold_pass;
  int          stat_hold_own;
  int          stat_hold_handoff;
  int          stat_hold_read;
  int          flush_next_s;
  int          flush_next_w;
  int          flush_next_at;
  bit          rbuf_busy           [DMA_RBUF_N];
  bit          wbuf_busy           [DMA_WBUF_N];

  always @(posedge i_clk) begin
    id_p3 <= id_p2;
    id_p2 <= id_p1;
    id_p1 <= op_valid ? id_p0 : -1;
  end

  // The data array reads a fill's first beat on the word from P2, so each fill command in P3
  // was announced in the cycle before with its miss tracker entry. A fill from the write buffer
  // reads no miss tracker entry, and a whole-line DMA write is no fill pass.
  logic      fill_next_valid_q;
  mshr_idx_t fill_next_mshr_q;

  always @(negedge i_clk) begin
    if (i_rst_n) begin
      if ((data_cmd_valid && data_cmd.op == DOP_FILL && !data_cmd.from_wbuf.valid) !=
          fill_next_valid_q) begin
        fail("fill command without its announcement, or an announcement without its fill");
      end else if (fill_next_valid_q && data_cmd.mshr != fill_next_mshr_q) begin
        fail("fill command for another miss tracker entry than announced");
      end
    end
    fill_next_valid_q = i_rst_n && data_fill_next_valid;
    fill_next_mshr_q  = data_fill_next_mshr;
  end

  // A whole-line write from the write buffer, a full DMA_WR or a fill with an install source,
  // announces its bank 0 and 1 reads from P1 and P2
  function automatic dma_wslot_t wbuf_expected(int id);
    dma_wslot_t read;
    read = '0;
    if (id < 0) return read;
    if (ops[id].kind == OPK_DMA_WR && ops[id].req.dma.full) begin
      read = '{valid: 1'b1, slot: wbuf_idx_t'(ops[id].req.dma.slot)};
    end else if (ops[id].kind == OPK_FILL) begin
      read = ops[id].fill.install;
    end
    return read;
  endfunction

  // The slot matters only with the valid bit
  function automatic bit same_read(dma_wslot_t seen, dma_wslot_t expected);
    return seen.valid == expected.valid && (!seen.valid || seen.slot == expected.slot);
  endfunction

  always @(negedge i_clk) begin
    if (i_rst_n) begin
      if (!same_read(data_wbuf_p1, wbuf_expected(id_p1))) fail("write buffer read announced in P1");
      if (!same_read(data_wbuf_p2, wbuf_expected(id_p2))) fail("write buffer read announced in P2");
      if (data_wbuf_p1.valid) stat_announce++;
    end
  end

  always @(negedge i_clk) begin
    if (id_p2 >= 0) begin
      r_p2_valid[id_p2]   = p2_valid;
      r_hold[id_p2]       = hold;
      r_held[id_p2]       = held_for_others(ops[id_p2]);
      r_held_own[id_p2]   = held_for_self(ops[id_p2]);
      r_handoff[id_p2]    = handoff;
      r_p2[id_p2]         = p2;
      r_rsp_return[id_p2] = rsp_return;
    end
    done_id             = id_p3;
    s_ctab_open_valid   = ctab_open_valid;
    s_ctab_open_idx     = ctab_open_idx;
    s_ctab_open         = ctab_open;
    s_ctab_dec_valid    = ctab_dec_valid;
    s_ctab_dec_idx      = ctab_dec_idx;
    s_mshr_alloc_valid  = mshr_alloc_valid;
    s_mshr_alloc_idx    = mshr_alloc_idx;
    s_mshr_alloc        = mshr_alloc;
    s_mshr_merge_valid  = mshr_merge_valid;
    s_mshr_merge_idx    = mshr_merge_idx;
    s_mshr_merge_target = mshr_merge_target;
    s_fill_done_valid   = mshr_fill_done_valid;
    s_fill_done_idx     = mshr_fill_done_idx;
    s_wb_alloc_valid    = wb_alloc_valid;
    s_wb_alloc_lb       = wb_alloc_lb;
    s_wb_alloc_pwl      = wb_alloc_pwl;
    s_wb_alloc_line     = wb_alloc_line;
    s_data_valid        = data_cmd_valid;
    s_data              = data_cmd;
    s_rsp_valid         = rsp_cmd_valid;
    s_rsp               = rsp_cmd;
    s_proto_err         = proto_err;
    s_parity_err        = dir_parity_err;
    s_parity_line       = dir_parity_line;
    s_tag_we            = u_dut.p3_valid_r && u_dut.p3_r.tag_we;
    s_tag_valid         = u_dut.p3_r.tag.valid;
    s_tag_dirty         = u_dut.p3_r.tag.dirty;
    s_mshr_merge_dma    = mshr_merge_dma;
    s_dma_wr_done       = dma_wr_done;
    s_class_miss_valid  = class_miss_valid;
    s_class_miss_class  = class_miss_class;
    if (i_rst_n && class_miss_valid != mshr_alloc_valid) fail("class miss count without a miss");
    if (i_rst_n && done_id < 0 && (ctab_open_valid || ctab_dec_valid || mshr_alloc_valid ||
                        mshr_merge_valid || mshr_fill_done_valid || wb_alloc_valid ||
                        data_cmd_valid || rsp_cmd_valid || proto_err || dma_wr_done.valid)) begin
      fail("command without an operation in P3");
    end
  end

  // ------------------------------------------------------------------
  // Checks of one operation against the model, in its P3
  // ------------------------------------------------------------------
  // A miss evicts the victim: check the victim's invalidation and write-back
  task automatic check_alloc(pipe_op_t o, int li, int s);
    int v;
    int vli;
    v = int'(s_mshr_alloc.way);
    stat_miss++;
    if (m_present[li]) fail("miss allocation for a present line");
    if (line_locked(li)) fail("miss allocation for a locked line");
    if (way_locked(s, v)) fail($sformatf("victim way %0d is locked", v));
    if (!op_mask[done_id][v]) begin
      fail($sformatf("victim way %0d outside the mask %h of class %0d", v, op_mask[done_id],
                     o.req.req_class));
    end
    if (!s_class_miss_valid || s_class_miss_class != o.req.req_class) fail("class miss count");
    if (op_mask[done_id] != '1) stat_masked_miss++;
    if ($countones(op_mask[done_id]) == 1) stat_one_way_miss++;
    if (way_kept(s, v, cycle - SLACK)) fail($sformatf("victim way %0d is kept for a flush", v));
    if (way_held(s, v, o.has_slot ? int'(o.slot) : -1, cycle - 2) || r_held[done_id][v]) begin
      fail($sformatf("victim way %0d is held for another waiter or in hand-off", v));
    end
    for (int w = 0; w < WAYS; w++) begin
      if (w != v && way_kept(s, w, cycle - SLACK) && !way_locked(s, w)) begin
        stat_kept_skip++;
        break;
      end
    end
    if (s_mshr_alloc.line != line_of(li)) fail("miss allocation line");
    if (!s_mshr_free_ok(int'(s_mshr_alloc_idx))) fail("miss entry not free");
    vli = owner[s][v];
    if (vli >= 0) begin
      stat_evict++;
      if (m_dirty[vli] != s_wb_alloc_valid) fail("write-back of the victim");
      if (s_wb_alloc_valid && (s_wb_alloc_line != line_of(
              vli
          ) || !s_data_valid || s_data.op != DOP_VICTIM || int'(s_data.way) != v)) begin
        fail("victim write-back command");
      end
      if ((m_count[vli] != 0 || m_bad[vli]) != s_ctab_open_valid) fail("victim invalidation");
      if (m_bad[vli]) begin
        stat_full_victim++;
        if (s_ctab_open.type_ != TX_FULL_INVAL || s_ctab_open.line != line_of(vli) ||
            !s_ctab_open.notify_mshr || s_ctab_open.mshr != s_mshr_alloc_idx ||
            !s_mshr_alloc.wait_ctab || !s_parity_err || s_parity_line != line_of(vli)) begin
          fail("FULL_INVAL of a victim with bad parity");
        end
        m_bad[vli] = 1'b0;
      end else if (s_ctab_open_valid) begin
        if (s_ctab_open.line != line_of(
                vli
            ) || int'(s_ctab_open.count) != m_count[vli] || s_ctab_open.type_ !=
                (m_mode[vli] ? TX_BCAST_INVAL : TX_INVAL) || !s_ctab_open.notify_mshr ||
                s_ctab_open.mshr != s_mshr_alloc_idx || !s_mshr_alloc.wait_ctab) begin
          fail("victim invalidation content");
        end
        if (!m_mode[vli]) begin
          for (int j = 0; j < m_ptr[vli].size(); j++) begin
            if (int'(s_ctab_open.ptr[j]) != m_ptr[vli][j]) fail("victim pointers");
          end
        end
      end
      m_present[vli] = 1'b0;
      model_empty(vli);
      owner[s][v] = -1;
    end else if (s_wb_alloc_valid || s_ctab_open_valid) begin
      fail("empty victim with a write-back or invalidation");
    end
    e_valid[s_mshr_alloc_idx]  = 1'b1;
    e_li[s_mshr_alloc_idx]     = li;
    e_way[s_mshr_alloc_idx]    = v;
    e_target[s_mshr_alloc_idx] = {};
    if (s_mshr_alloc.target_valid) e_target[s_mshr_alloc_idx].push_back(s_mshr_alloc.target);
    e_rows[s_mshr_alloc_idx] = '0;
    if (s_mshr_alloc.dma_target.valid) begin
      e_rows[s_mshr_alloc_idx][s_mshr_alloc.dma_target.slot] = 1'b1;
    end
    e_install[s_mshr_alloc_idx] = s_mshr_alloc.install;
    e_ctab[s_mshr_alloc_idx]     = s_ctab_open_valid ? int'(s_ctab_open_idx) : -1;
    e_ready_at[s_mshr_alloc_idx] = cycle + 20 + $urandom_range(0, pressure ? 600 : 60);
    e_closed[s_mshr_alloc_idx]   = 1'b0;
    e_sent[s_mshr_alloc_idx]     = 1'b0;
  endtask

  function automatic bit s_mshr_free_ok(int idx);
    return !e_valid[idx];
  endfunction

  function automatic bit full_open();
    for (int k = 0; k < CTAB_N; k++) if (c_valid[k] && c_type[k] == TX_FULL_INVAL) return 1'b1;
    return 1'b0;
  endfunction

  // A cleanup checked now looked the table up in P1 two cycles ago, so a FULL_INVAL of its
  // line that closed since then was still open for it and drops it
  function automatic bit full_closed_since_lookup(int li);
    for (int k = 0; k < CTAB_N; k++) begin
      if (c_closed_full[k] && c_closed_li[k] == li && cycle - c_closed_at[k] <= 2) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic open_ctab(int li, int way);
    if (c_valid[s_ctab_open_idx]) fail("coherence entry not free");
    if (s_ctab_open.type_ == TX_FULL_INVAL && full_open()) fail("second FULL_INVAL opened");
    c_valid[s_ctab_open_idx]    = 1'b1;
    c_line[s_ctab_open_idx]     = s_ctab_open.line;
    c_li[s_ctab_open_idx]       = index_of(s_ctab_open.line);
    c_way[s_ctab_open_idx]      = int'(s_ctab_open.way);
    c_type[s_ctab_open_idx]     = s_ctab_open.type_;
    c_flush[s_ctab_open_idx]    = s_ctab_open.flush;
    c_close_at[s_ctab_open_idx] = cycle + 10 + $urandom_range(0, pressure ? 600 : 80);
  endtask

  // A non-holder never takes the last free entry of a held class
  task automatic check_holds(pipe_op_t o, int id, int s);
    hold_t h;
    hold_t used;
    h = r_hold[id];
    used = '0;
    used.mshr = s_mshr_alloc_valid;
    used.way = s_mshr_alloc_valid;
    used.ctab = s_ctab_open_valid;
    used.wb = s_wb_alloc_valid;
    used.full = s_ctab_open_valid && s_ctab_open.type_ == TX_FULL_INVAL;
    if (h.full && !o.holder.full && used.full) fail("held FULL_INVAL slot taken");
    if (h.mshr && !o.holder.mshr && used.mshr && count_free(e_valid, MSHR_N) < 2) begin
      fail("held miss entry taken");
    end
    if (h.ctab && !o.holder.ctab && used.ctab && count_free(c_valid, CTAB_N) < 2) begin
      fail("held coherence entry taken");
    end
    if (h.wb && !o.holder.wb && used.wb && (count_free(
            lb_used, WB_N
        ) < 2 || count_free(
            pwl_used, PWL_N
        ) < 2)) begin
      fail("held write-back entry taken");
    end
    if (r_p2_valid[id] && r_p2[id].hold_unused != (o.holder & ~used)) fail("unused holds");
  endtask

  // A write hit performed in a way held for another waiter is a write pass alone
  task automatic check_write_hold(int id, int li);
    if (hold_due(id, li)) fail("write transaction opened in a way held for another waiter");
    if (m_count[li] == 0 && r_held[id][m_way[li]]) stat_hold_pass++;
    if (m_count[li] != 0 && r_held_own[id][m_way[li]]) stat_hold_own++;
  endtask

  task automatic check_park(pipe_op_t o, int li, int s);
    stat_park++;
    if (!r_p2_valid[done_id] || !o.has_slot) fail("park without a slot");
    case (r_p2[done_id].wclass)
      WAIT_LINE: begin
        if (!line_locked(li) && cycle - line_release[li] > SLACK && !s_mshr_alloc_valid) begin
          fail("line wait without a lock");
        end
        if (r_p2[done_id].line != line_of(li)) fail("line wait keyed by another line");
      end
      WAIT_WAY: begin
        bit hold_blocked;
        hold_blocked = hold_raised(s, op_mask[done_id], o.has_slot ? int'(o.slot) : -1) ||
            handoff_raised(s, op_mask[done_id]);
        if (!hold_blocked && free_ways(s, op_mask[done_id], o.has_slot ? int'(o.slot) : -1) > 1 &&
            cycle - set_release[s] > SLACK)
          fail("way wait with free ways");
        if (o.kind != OPK_FLUSH) stat_way_park++;
        if (r_p2[done_id].mask_used != op_mask[done_id] && o.kind != OPK_FLUSH) begin
          fail("way wait with another mask than its class had at P0");
        end
      end
      WAIT_MSHR: begin
        if (count_free(e_valid, MSHR_N) > 1 && cycle - mshr_release > SLACK)
          fail("needless miss wait");
      end
      WAIT_CTAB: begin
        if (count_free(c_valid, CTAB_N) > 1 && cycle - ctab_release > SLACK && !ctab_hidden)
          fail("needless table wait");
        if ((o.kind == OPK_DMA_WR || (o.kind == OPK_REQ && o.req.op == DREQ_WR)) &&
            hold_due(done_id, li)) begin
          fail("write waits for a table entry in a way held for another waiter");
        end
      end
      WAIT_HOLD: begin
        stat_hold_park++;
        if (!(o.kind == OPK_DMA_WR || (o.kind == OPK_REQ && o.req.op == DREQ_WR))) begin
          fail("hold wait of an operation that writes no line");
        end
        if (!hold_due(done_id, li) || line_locked(li)) begin
          fail("hold wait without a transaction due in a way held for another waiter");
        end
        if (r_p2[done_id].line != line_of(li) || (m_present[li] && int'(r_p2[done_id].way) !=
                                                   m_way[li])) begin
          fail("hold wait keyed by another line or way");
        end
        if (s_data_valid || s_tag_we || s_ctab_open_valid || s_mshr_alloc_valid || s_rsp_valid ||
            s_dma_wr_done.valid) begin
          fail("write parked for a hold acted in P3");
        end
        if (r_handoff[done_id].valid && m_present[li] &&
            int'(r_handoff[done_id].set) == s + FIRST_SET &&
            int'(r_handoff[done_id].way) == m_way[li]) begin
          stat_hold_handoff++;
        end
      end
      WAIT_WB: begin
        if (count_free(
                lb_used, WB_N
            ) > 1 && count_free(
                pwl_used, PWL_N
            ) > 1 && cycle - wb_release > SLACK) begin
          fail("needless write-back wait");
        end
      end
      WAIT_FULL: begin
        stat_full_wait++;
        if (!full_open() && cycle - full_release > SLACK &&
            !(r_hold[done_id].full && !o.holder.full)) begin
          fail("FULL_INVAL wait with none open or held");
        end
      end
      default: fail("unknown wait class");
    endcase
    replay_op.push_back(o);
    replay_at.push_back(cycle + $urandom_range(3, 40));
  endtask

  // A flush of one way evicts the line it finds there like a miss victim
  task automatic check_flush(pipe_op_t o, int id, int s);
    int  w;
    int  vli;
    bit  parked;
    w      = int'(o.maint_way);
    vli    = owner[s][w];
    parked = r_p2_valid[id] && r_p2[id].park;
    if (!parked) begin
      kept[o.slot].valid = 1'b0;
      set_release[s]     = cycle;
    end
    if (s_rsp_valid || s_mshr_alloc_valid || s_mshr_merge_valid) fail("flush answered or missed");
    if (parked && r_p2[id].wclass == WAIT_WAY) begin
      stat_park++;
      if (!way_locked(s, w) && cycle - set_release[s] > SLACK) fail("flush waits for a free way");
      replay_op.push_back(o);
      replay_at.push_back(cycle + $urandom_range(3, 40));
    end else if (parked) begin
      if (vli < 0) fail("flush of an empty way parked for a table");
      check_park(o, vli, s);
    end else if (vli < 0) begin
      if (s_tag_we || s_ctab_open_valid || s_wb_alloc_valid) fail("flush of an empty way wrote");
      if (way_locked(s, w) && cycle - set_release[s] > SLACK) fail("flush passed a locked way");
    end else begin
      stat_flush++;
      if (way_locked(s, w)) fail("flush evicted a locked way");
      if (!s_tag_we || s_tag_valid) fail("flush did not invalidate the tag");
      if (m_dirty[vli] != s_wb_alloc_valid || (s_wb_alloc_valid && s_wb_alloc_line != line_of(vli)))
        fail("flush write-back");
      if (m_bad[vli]) begin
        stat_flush_full++;
        if (!s_ctab_open_valid || s_ctab_open.type_ != TX_FULL_INVAL ||
            s_ctab_open.line != line_of(vli) || !s_ctab_open.flush || !s_parity_err ||
            s_parity_line != line_of(vli)) begin
          fail("flush of a line with bad parity");
        end
      end else if ((m_count[vli] != 0) != s_ctab_open_valid) begin
        fail("flush invalidation");
      end else if (s_ctab_open_valid && (s_ctab_open.type_ != (m_mode[vli] ? TX_BCAST_INVAL :
          TX_INVAL) || int'(s_ctab_open.count) != m_count[vli] || !s_ctab_open.flush)) begin
        fail("flush invalidation content");
      end
      if (s_ctab_open_valid) open_ctab(vli, w);
      m_present[vli] = 1'b0;
      m_bad[vli]     = 1'b0;
      model_empty(vli);
      owner[s][w] = -1;
    end
  endtask

  task automatic check_op(int id);
    pipe_op_t o;
    int       li;
    int       s;
    int       src;
    bit       parked;
    bit       is_dma;
    o = ops[id];
    li = index_of(o.kind == OPK_FILL ? o.fill.line : o.req.line);
    s = (o.kind == OPK_FLUSH) ? set_index(o.req.line) : li / TAG_N;
    src = int'(o.req.src);
    parked = r_p2_valid[id] && r_p2[id].park;
    if ((o.kind == OPK_REQ || o.kind == OPK_FILL) && (r_rsp_return[id] == s_rsp_valid)) begin
      fail("response credit neither used nor returned");
    end
    if (!o.has_slot && r_p2_valid[id]) fail("outcome for an operation without a slot");
    check_holds(o, id, s);
    is_dma = o.kind == OPK_DMA_RD || o.kind == OPK_DMA_WR;
    if (is_dma && (r_rsp_return[id] || s_rsp_valid || (s_ctab_open_valid && s_ctab_open.rsp.valid)))
      fail("DMA operation used a response credit");
    if (s_dma_wr_done.valid && !(o.kind == OPK_DMA_WR && s_data_valid) &&
        !(o.kind == OPK_FILL && e_install[o.fill.idx].valid)) begin
      fail("performed DMA write reported by another operation");
    end

    if (s_parity_err && !(s_ctab_open_valid && s_ctab_open.type_ == TX_FULL_INVAL) &&
        o.kind != OPK_CLNUP) begin
      fail("parity error reported without a FULL_INVAL");
    end
    if (((o.kind == OPK_REQ && o.req.err == ERR_NONE) || is_dma) && m_present[li] && m_bad[li] &&
        (s_rsp_valid || s_data_valid)) begin
      fail("request performed on an entry with bad parity");
    end

    if (o.kind == OPK_REQ && o.req.err != ERR_NONE) begin
      if (!s_rsp_valid || s_rsp.op != DRSP_ERROR || s_rsp.err != o.req.err || parked) fail("error");
    end else if ((o.kind == OPK_REQ || is_dma) && s_ctab_open_valid &&
                 s_ctab_open.type_ == TX_FULL_INVAL && !s_mshr_alloc_valid) begin
      // Bad parity on its own line: the FULL_INVAL opens and the request waits under its lock
      stat_full_own++;
      if (is_dma) stat_dma_full_own++;
      if (s_dma_wr_done.valid || s_ctab_open.dma_b.valid) fail("DMA write on a bad entry");
      if (!m_present[li] || !m_bad[li] || line_locked(li)) fail("FULL_INVAL without a bad entry");
      if (s_ctab_open.line != line_of(li) || int'(s_ctab_open.way) != m_way[li] ||
          s_ctab_open.rsp.valid || s_ctab_open.notify_mshr || !s_parity_err ||
          s_parity_line != line_of(li)) begin
        fail("own-line FULL_INVAL content");
      end
      if (!parked || r_p2[id].wclass != WAIT_LINE || s_rsp_valid || s_data_valid) begin
        fail("request must wait for its FULL_INVAL");
      end
      model_empty(li);
      m_bad[li] = 1'b0;
      open_ctab(li, m_way[li]);
      replay_op.push_back(o);
      replay_at.push_back(cycle + $urandom_range(3, 40));
    end else if (o.kind == OPK_REQ && o.req.op == DREQ_RD) begin
      if (s_rsp_valid) begin
        stat_hit++;
        if (m_present[li] && r_held[id][m_way[li]]) stat_hold_read++;
        if (!m_present[li] || line_locked(li)) fail("read served from an absent or locked line");
        if (!s_data_valid || s_data.op != DOP_READ || int'(s_data.way) != m_way[li])
          fail("read way");
        if (s_rsp.op != DRSP_LINE || int'(s_rsp.target[0].dst) != src) fail("read response");
        model_register(li, src, op_thr[id]);
      end else if (s_mshr_merge_valid) begin
        stat_merge++;
        // A merge looked up in P1 lands two cycles later, so it may follow the close
        if (!e_valid[s_mshr_merge_idx] || e_li[s_mshr_merge_idx] != li || e_sent[s_mshr_merge_idx] ||
            (e_closed[s_mshr_merge_idx] && cycle - e_closed_at[s_mshr_merge_idx] > 2) ||
            e_target[s_mshr_merge_idx].size() >= MSHR_TARGETS) begin
          fail("merge into a wrong or closed entry");
        end else begin
          if (int'(s_mshr_merge_target.dst) != src || s_mshr_merge_target.tid != o.req.tid) begin
            fail("merge target");
          end
          e_target[s_mshr_merge_idx].push_back(s_mshr_merge_target);
        end
      end else if (s_mshr_alloc_valid) begin
        if (!s_mshr_alloc.target_valid || int'(s_mshr_alloc.target.dst) != src) fail("read target");
        check_alloc(o, li, s);
      end else if (parked) begin
        check_park(o, li, s);
      end else begin
        fail("read did nothing");
      end
    end else if (o.kind == OPK_REQ && o.req.op == DREQ_WR) begin
      if (s_data_valid && s_data.op == DOP_RMW) begin
        if (!m_present[li] || line_locked(li) || int'(s_data.way) != m_way[li]) fail("write hit");
        check_write_hold(id, li);
        if (m_count[li] == 0) begin
          if (!s_rsp_valid || s_rsp.op != DRSP_WACK || s_ctab_open_valid) fail("write ack");
        end else begin
          if (!s_ctab_open_valid || s_rsp_valid || int'(s_ctab_open.count) != m_count[li] ||
              s_ctab_open.line != line_of(
                  li
              ) || !s_ctab_open.rsp.valid || int'(s_ctab_open.rsp.dst) != src) begin
            fail("write transaction");
          end
          if (m_mode[li]) begin
            stat_bcast++;
            if (s_ctab_open.type_ != TX_BCAST_INVAL) fail("broadcast type");
            model_empty(li);
          end else begin
            stat_update++;
            if (s_ctab_open.type_ != TX_UPDATE || int'(s_ctab_open.ptr_n) != m_count[li]) begin
              fail("update type");
            end
            for (int j = 0; j < m_ptr[li].size(); j++) begin
              if (int'(s_ctab_open.ptr[j]) != m_ptr[li][j]) fail("update pointers");
            end
          end
          open_ctab(li, m_way[li]);
        end
        m_dirty[li] = 1'b1;
        wp_set.push_back(s);
        wp_way.push_back(m_way[li]);
        wp_until.push_back(cycle + RMW_WAVE_GAP + 4);
        if (parked) fail("write hit parked");
      end else if (s_mshr_alloc_valid) begin
        if (s_mshr_alloc.target_valid) fail("write miss with a target");
        if (!parked || r_p2[id].wclass != WAIT_LINE) fail("write miss must wait for its line");
        check_alloc(o, li, s);
        replay_op.push_back(o);
        replay_at.push_back(cycle + $urandom_range(3, 40));
      end else if (parked) begin
        check_park(o, li, s);
      end else begin
        fail("write did nothing");
      end
    end else if (o.kind == OPK_DMA_RD) begin
      rbuf_idx_t slot;
      slot = rbuf_idx_t'(o.req.dma.slot);
      if (s_data_valid && s_data.op == DOP_READ) begin
        stat_dma_rd_hit++;
        if (!m_present[li] || line_locked(li)) fail("DMA read of an absent or locked line");
        if (int'(s_data.way) != m_way[li] || s_data.to_rsp ||
            s_data.to_rbuf != rbuf_mask_t'(1) << slot || s_data.from_wbuf.valid || parked) begin
          fail("DMA read hit command");
        end
        rbuf_busy[slot] = 1'b0;
      end else if (s_mshr_merge_valid) begin
        stat_dma_rd_merge++;
        if (!e_valid[s_mshr_merge_idx] || e_li[s_mshr_merge_idx] != li ||
            e_sent[s_mshr_merge_idx] ||
            (e_closed[s_mshr_merge_idx] && cycle - e_closed_at[s_mshr_merge_idx] > 2) ||
            e_target[s_mshr_merge_idx].size() + $countones(e_rows[s_mshr_merge_idx]) >=
            MSHR_TARGETS) begin
          fail("DMA merge into a wrong or closed entry");
        end else if (!s_mshr_merge_dma.valid || s_mshr_merge_dma.slot != slot || parked) begin
          fail("DMA merge target");
        end else begin
          e_rows[s_mshr_merge_idx][slot] = 1'b1;
        end
      end else if (s_mshr_alloc_valid) begin
        stat_dma_rd_miss++;
        if (s_mshr_alloc.target_valid || !s_mshr_alloc.dma_target.valid ||
            s_mshr_alloc.dma_target.slot != slot || s_mshr_alloc.install.valid || parked) begin
          fail("DMA read miss allocation");
        end
        check_alloc(o, li, s);
      end else if (parked) begin
        check_park(o, li, s);
      end else begin
        fail("DMA read did nothing");
      end
    end else if (o.kind == OPK_DMA_WR) begin
      dma_wslot_t wslot;
      wslot = '{valid: 1'b1, slot: wbuf_idx_t'(o.req.dma.slot)};
      if (s_data_valid && s_data.op == (o.req.dma.full ? DOP_FILL : DOP_RMW)) begin
        if (o.req.dma.full) stat_dma_wr_full++;
        else stat_dma_wr_part++;
        if (!m_present[li] || line_locked(li) || int'(s_data.way) != m_way[li] || parked) begin
          fail("DMA write hit");
        end
        check_write_hold(id, li);
        if (s_data.from_wbuf != wslot || s_data.to_rsp || s_data.to_rbuf != '0 || s_data.atomic ||
            !s_tag_we || !s_tag_valid || !s_tag_dirty) begin
          fail("DMA write command");
        end
        if (s_dma_wr_done !=
            dma_wr_done_t'{valid: 1'b1, slot: wslot.slot, b_now: m_count[li] == 0}) begin
          fail("DMA write report");
        end
        if (m_count[li] == 0) begin
          if (s_ctab_open_valid) fail("DMA write without copies opened a transaction");
        end else begin
          if (!s_ctab_open_valid || int'(s_ctab_open.count) != m_count[li] ||
              s_ctab_open.line != line_of(li) || s_ctab_open.notify_mshr ||
              s_ctab_open.dma_b != wslot) begin
            fail("DMA write invalidation");
          end
          if (m_mode[li]) begin
            stat_dma_wr_bcast++;
            if (s_ctab_open.type_ != TX_BCAST_INVAL) fail("DMA write broadcast type");
          end else begin
            stat_dma_wr_inval++;
            if (s_ctab_open.type_ != TX_INVAL || int'(s_ctab_open.ptr_n) != m_count[li]) begin
              fail("DMA write invalidation type");
            end
            for (int j = 0; j < m_ptr[li].size(); j++) begin
              if (int'(s_ctab_open.ptr[j]) != m_ptr[li][j]) fail("DMA write pointers");
            end
          end
          model_empty(li);
          open_ctab(li, m_way[li]);
        end
        m_dirty[li] = 1'b1;
        if (!o.req.dma.full) begin
          wp_set.push_back(s);
          wp_way.push_back(m_way[li]);
          wp_until.push_back(cycle + RMW_WAVE_GAP + 4);
        end
        wbuf_busy[wslot.slot] = 1'b0;
      end else if (s_mshr_alloc_valid) begin
        if (s_mshr_alloc.target_valid || s_mshr_alloc.dma_target.valid || s_dma_wr_done.valid) begin
          fail("DMA write miss allocation");
        end
        if (o.req.dma.full) begin
          stat_dma_wr_install++;
          if (s_mshr_alloc.install != wslot || parked) fail("full DMA write miss must install");
          check_alloc(o, li, s);
        end else begin
          stat_dma_wr_part_miss++;
          if (s_mshr_alloc.install.valid || !parked || r_p2[id].wclass != WAIT_LINE) begin
            fail("partial DMA write miss must wait for its line");
          end
          check_alloc(o, li, s);
          replay_op.push_back(o);
          replay_at.push_back(cycle + $urandom_range(3, 40));
        end
      end else if (parked) begin
        if (s_dma_wr_done.valid) fail("parked DMA write reported");
        check_park(o, li, s);
      end else begin
        fail("DMA write did nothing");
      end
    end else if (o.kind == OPK_CLNUP) begin
      int inval;
      bit expect_err;
      inval = -1;
      for (int k = 0; k < CTAB_N; k++) begin
        if (c_valid[k] && c_li[k] == li && c_type[k] != TX_UPDATE) inval = k;
      end
      src = int'(o.clnup_src);
      if ((inval >= 0 && c_type[inval] == TX_FULL_INVAL) || full_closed_since_lookup(li)) begin
        if (s_ctab_dec_valid || s_proto_err || s_parity_err) fail("cleanup under a FULL_INVAL");
      end else if (inval < 0 && m_present[li] && m_bad[li] && !s_ctab_dec_valid) begin
        stat_parity_clnup++;
        if (!s_parity_err || s_parity_line != line_of(li) || s_proto_err) begin
          fail("cleanup that meets bad parity");
        end
      end else if (inval >= 0) begin
        stat_dec++;
        if (!s_ctab_dec_valid || int'(s_ctab_dec_idx) != inval || s_proto_err)
          fail("cleanup count");
      end else begin
        expect_err = !m_present[li] || m_count[li] == 0 ||
                     (!m_mode[li] && !(src inside {m_ptr[li]}));
        // The table closes invalidations at random times, so a count just after one closed is fine
        if (s_ctab_dec_valid && !(c_closed_li[s_ctab_dec_idx] == li &&
                                  cycle - c_closed_at[s_ctab_dec_idx] <= SLACK)) begin
          fail("cleanup counted without an invalidation");
        end
        if (s_ctab_dec_valid) begin
          stat_dec++;
        end else if (s_proto_err != expect_err)
          fail($sformatf("cleanup protocol error %0d", expect_err));
        if (!expect_err && !s_ctab_dec_valid) begin
          if (!m_mode[li]) begin
            int pos;
            pos = -1;
            for (int j = 0; j < m_ptr[li].size(); j++) if (pos < 0 && m_ptr[li][j] == src) pos = j;
            m_ptr[li][pos] = m_ptr[li][$];
            void'(m_ptr[li].pop_back());
          end
          m_count[li]--;
          if (m_count[li] == 0) m_mode[li] = 1'b0;
        end
      end
    end else if (o.kind == OPK_FLUSH) begin
      check_flush(o, id, s);
    end else if (o.kind == OPK_FILL) begin
      int e;
      stat_fill++;
      e = int'(o.fill.idx);
      if (!s_fill_done_valid || s_fill_done_idx != o.fill.idx) fail("fill done");
      if (!s_data_valid || s_data.op != DOP_FILL || int'(s_data.way) != e_way[e]) fail("fill data");
      if (s_data.to_rbuf != e_rows[e] || s_data.from_wbuf != e_install[e]) fail("fill DMA rows");
      if (s_tag_dirty != e_install[e].valid) fail("fill dirty bit");
      if (s_dma_wr_done.valid != e_install[e].valid ||
          (e_install[e].valid &&
           (s_dma_wr_done.slot != e_install[e].slot || !s_dma_wr_done.b_now))) begin
        fail("install reported as a performed write");
      end
      if (e_rows[e] != '0) stat_dma_fill++;
      if (e_install[e].valid) begin
        stat_install_fill++;
        wbuf_busy[e_install[e].slot] = 1'b0;
      end
      for (int k = 0; k < DMA_RBUF_N; k++) if (e_rows[e][k]) rbuf_busy[k] = 1'b0;
      if (s_rsp_valid != (e_target[e].size() != 0)) fail("fill response");
      if (owner[s][e_way[e]] >= 0) fail("fill into an occupied way");
      m_present[li]      = 1'b1;
      m_bad[li]          = 1'b0;
      m_way[li]          = e_way[e];
      m_dirty[li]        = e_install[e].valid;
      owner[s][e_way[e]] = li;
      model_empty(li);
      for (int t = 0; t < e_target[e].size(); t++) begin
        if (s_rsp.target_valid[t] != 1'b1 || s_rsp.target[t] != e_target[e][t]) fail("fill target");
        model_register(li, int'(e_target[e][t].dst), op_thr[id]);
      end
      e_valid[e] = 1'b0;
      line_release[li] = cycle;
      set_release[s] = cycle;
      mshr_release = cycle;
    end
  endtask

  // ------------------------------------------------------------------
  // Table updates and timed releases, just after each edge
  // ------------------------------------------------------------------
  always @(posedge i_clk) begin
    #1;
    if (i_rst_n) begin
      cycle++;
      if (done_id >= 0) begin
        check_op(done_id);
        if (s_wb_alloc_valid) begin
          if (lb_used[s_wb_alloc_lb] || pwl_used[s_wb_alloc_pwl]) fail("write-back entry not free");
          lb_used[s_wb_alloc_lb]      = 1'b1;
          pwl_used[s_wb_alloc_pwl]    = 1'b1;
          lb_free_at[s_wb_alloc_lb]   = cycle + $urandom_range(5, pressure ? 400 : 40);
          pwl_free_at[s_wb_alloc_pwl] = cycle + $urandom_range(10, pressure ? 600 : 80);
        end
        if (s_ctab_open_valid && s_mshr_alloc_valid) begin
          open_ctab(-1, -1);
        end
      end
      for (int k = 0; k < CTAB_N; k++) begin
        if (c_valid[k] && cycle >= c_close_at[k]) begin
          c_valid[k] = 1'b0;
          c_closed_li[k] = (c_type[k] == TX_UPDATE) ? -1 : c_li[k];
          c_closed_at[k] = cycle;
          c_closed_full[k] = c_type[k] == TX_FULL_INVAL;
          if (c_li[k] >= 0) line_release[c_li[k]] = cycle;
          if (c_li[k] >= 0) set_release[c_li[k]/TAG_N] = cycle;
          ctab_release = cycle;
          if (c_type[k] == TX_FULL_INVAL) full_release = cycle;
        end
      end
      for (int k = 0; k < WB_N; k++) begin
        if (lb_used[k] && cycle >= lb_free_at[k]) begin
          lb_used[k] = 1'b0;
          wb_release = cycle;
        end
      end
      for (int k = 0; k < PWL_N; k++) begin
        if (pwl_used[k] && cycle >= pwl_free_at[k]) begin
          pwl_used[k] = 1'b0;
          wb_release  = cycle;
        end
      end
      for (int k = wp_set.size() - 1; k >= 0; k--) begin
        if (cycle >= wp_until[k]) begin
          set_release[wp_set[k]] = cycle;
          wp_set.delete(k);
          wp_way.delete(k);
          wp_until.delete(k);
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Stimulus: fills, replays and new operations, one per cycle at most
  // ------------------------------------------------------------------
  function automatic pipe_op_t new_op();
    pipe_op_t o;
    int       li;
    int       kind;
    o    = '0;
    li   = $urandom_range(0, LINE_N - 1);
    kind = $urandom_range(0, 99);
    // Now and then a flush of its way follows a whole-line DMA write, which takes no way lock
    if (flush_next_w >= 0) kind = 0;
    o.req.line = line_of(li);
    o.req.src  = l1_id_t'($urandom_range(0, SRC_N - 1));
    o.req.tid  = tid_t'($urandom);
    o.req.err  = ERR_NONE;
    if (kind < 5) begin
      int s;
      int w;
      s = $urandom_range(0, SET_N - 1);
      w = $urandom_range(0, WAYS - 1);
      for (int k = 0; k < WAYS; k++) begin
        if (owner[s][k] >= 0 && m_bad[owner[s][k]] && $urandom_range(0, 1) == 0) w = k;
      end
      if (flush_next_w >= 0) begin
        s = flush_next_s;
        w = flush_next_w;
        if (cycle == flush_next_at + 1) stat_flush_behind++;
        flush_next_w = -1;
      end
      o.kind      = OPK_FLUSH;
      o.has_slot  = 1'b1;
      o.maint_way = way_t'(w);
      o.req.line  = make_line(tag_t'(w), set_t'(FIRST_SET + s), SLICE);
      o.holder    = hold_t'($urandom_range(0, 31) & $urandom_range(0, 31));
      o.slot      = wait_idx_t'(FLUSH_SLOTS);
      for (int k = FLUSH_SLOTS - 1; k >= 0; k--) if (!kept[k].valid) o.slot = wait_idx_t'(k);
      // A walk has one operation per set and way, and the next walk starts once the invalidations
      // of the last have completed. Without a free slot, or against that rule, the operation
      // becomes a read.
      for (int k = 0; k < FLUSH_SLOTS; k++) begin
        if (kept[k].valid && kept[k].set == line_set(o.req.line) && kept[k].way == o.maint_way) begin
          o.slot = wait_idx_t'(FLUSH_SLOTS);
        end
      end
      for (int k = 0; k < CTAB_N; k++) begin
        if (c_valid[k] && c_flush[k] && line_set(c_line[k]) == line_set(o.req.line) &&
            c_way[k] == w) begin
          o.slot = wait_idx_t'(FLUSH_SLOTS);
        end
      end
      if (o.slot == wait_idx_t'(FLUSH_SLOTS)) begin
        o.kind      = OPK_REQ;
        o.req.op    = DREQ_RD;
        o.req.line  = line_of(li);
        o.slot      = '0;
        o.maint_way = '0;
      end
    end else if (kind < 30) begin
      o.kind = OPK_CLNUP;
      o.clnup_src = l1_id_t'($urandom_range(0, SRC_N - 1));
      if (m_present[li] && !m_mode[li] && m_ptr[li].size() != 0 && $urandom_range(0, 9) != 0) begin
        o.clnup_src = l1_id_t'(m_ptr[li][$urandom_range(0, m_ptr[li].size()-1)]);
      end
    end else begin
      o.kind           = OPK_REQ;
      o.has_slot       = 1'b1;
      o.req.op         = (kind < 78) ? DREQ_RD : DREQ_WR;
      o.req.part[0].be = 16'hFFFF;
      o.holder         = hold_t'($urandom_range(0, 31) & $urandom_range(0, 31));
      o.req.req_class  = req_class_t'($urandom_range(0, CLASS_N - 1));
      // Requests take a slot of the upper half, where ways are held per slot
      o.slot           = wait_idx_t'($urandom_range(FLUSH_SLOTS, WAIT_N - 1));
      if (kind >= 97) o.req.err = ERR_ALIGN;
      // A quarter of the requests become DMA operations, each with a buffer slot that no other
      // operation in flight holds
      if (kind < 97 && $urandom_range(0, 3) == 0) begin
        int slot;
        slot = -1;
        if ($urandom_range(0, 1) == 0) begin
          for (int k = 0, j = $urandom_range(0, DMA_RBUF_N - 1); k < DMA_RBUF_N; k++) begin
            if (slot < 0 && !rbuf_busy[(j+k)%DMA_RBUF_N]) slot = (j + k) % DMA_RBUF_N;
          end
          o.kind = OPK_DMA_RD;
        end else begin
          for (int k = 0, j = $urandom_range(0, DMA_WBUF_N - 1); k < DMA_WBUF_N; k++) begin
            if (slot < 0 && !wbuf_busy[(j+k)%DMA_WBUF_N]) slot = (j + k) % DMA_WBUF_N;
          end
          o.kind = OPK_DMA_WR;
          o.req.dma.full = $urandom_range(0, 1);
        end
        o.req.op       = DREQ_RD;
        o.req.src      = '0;
        o.req.tid      = '0;
        o.req.part     = '0;
        o.req.dma.slot = DMA_SLOT_W'(slot);
        if (slot < 0) o.kind = OPK_REQ;
      end
    end
    return o;
  endfunction

  // A few ways of the upper wait slots are kept now and then, never many of a set. Ending a keep
  // releases the way. This runs in its own process, so its random draws leave the stimulus alone.
  always @(negedge i_clk) begin
    if (i_rst_n && ready && $urandom_range(0, 99) < 4) begin
      int k;
      int kept_n;
      k = $urandom_range(FLUSH_SLOTS, WAIT_N - 1);
      kept_n = 0;
      for (int j = FLUSH_SLOTS; j < WAIT_N; j++) kept_n += kept[j].valid;
      if (kept[k].valid) begin
        kept[k].valid = 1'b0;
        set_release[int'(kept[k].set) - FIRST_SET] = cycle;
      end else if (kept_n < WAYS / 4) begin
        kept[k].valid = 1'b1;
        kept[k].set   = set_t'(FIRST_SET + $urandom_range(0, SET_N - 1));
        kept[k].way   = way_t'($urandom_range(0, WAYS - 1));
        kept_since[k] = cycle;
        stat_kept++;
      end
    end
  end

  // A few ways are held for waiters of the upper slots now and then, at most one per slot. The
  // holds change just after the edge, after the checks, because P2 reads them as they stand and
  // the stage records are sampled at the falling edge.
  // Half of the holds that end are handed on, which P2 sees for one cycle
  always @(posedge i_clk) begin
    #2;
    handoff.valid = 1'b0;
    // A hold handed on by a slot the test does not model, in the way of a shared line, often the
    // line of the operation now in P2
    if (i_rst_n && ready && $urandom_range(0, 99) < 3) begin
      int li;
      li = $urandom_range(0, LINE_N - 1);
      if (id_p2 >= 0 && ops[id_p2].kind != OPK_FILL && ops[id_p2].kind != OPK_FLUSH &&
          $urandom_range(0, 1) == 0) begin
        li = index_of(ops[id_p2].req.line);
      end
      if (m_present[li] && m_count[li] != 0) begin
        handoff = '{valid: 1'b1, set: set_t'(FIRST_SET + li / TAG_N), way: way_t'(m_way[li])};
        handoff_at[li/TAG_N][m_way[li]] = cycle;
      end
    end
    if (i_rst_n && ready && $urandom_range(0, 99) < 3) begin
      int k;
      k = $urandom_range(FLUSH_SLOTS, WAIT_N - 1);
      if (held[k].valid) begin
        held[k].valid = 1'b0;
        set_release[int'(held[k].set) - FIRST_SET] = cycle;
        if ($urandom_range(0, 1) == 0) begin
          handoff = held[k];
          handoff_at[int'(held[k].set) - FIRST_SET][held[k].way] = cycle;
        end
      end else begin
        held[k].valid = 1'b1;
        held[k].set   = set_t'(FIRST_SET + $urandom_range(0, SET_N - 1));
        held[k].way   = way_t'($urandom_range(0, WAYS - 1));
        held_since[k] = cycle;
      end
    end
  end

  `include "tb_pipe_dir_flip.svh"

  // Flip the low count bit of a present line's directory entry in the array model
  task automatic flip_dir(int li);
    int set;
    set = FIRST_SET + li / TAG_N;
    flip_dir_bit(set, m_way[li]);
    m_bad[li] = 1'b1;
  endtask

  // A flush operation is held until the write passes of its set have landed, as at the ingress
  function automatic bit line_held(pipe_op_t o);
    int li;
    if (o.kind == OPK_FLUSH) return cycle < set_hold[set_index(o.req.line)];
    li = index_of(o.kind == OPK_FILL ? o.fill.line : o.req.line);
    return li >= 0 && cycle < line_hold[li];
  endfunction

  // Masks of the classes: disjoint, overlapping, or one class on a single way beside the others.
  // Every mask holds at least one way.
  function automatic class_masks_t draw_masks();
    class_masks_t masks;
    int           cut[CLASS_N + 1];
    case ($urandom_range(0, 3))
      0: masks = '1;
      1: begin
        cut[0] = 0;
        cut[CLASS_N] = WAYS;
        for (int c = 1; c < CLASS_N; c++) cut[c] = $urandom_range(cut[c-1] + 1, WAYS - CLASS_N + c);
        for (int c = 0; c < CLASS_N; c++) begin
          masks[c] = '0;
          for (int w = cut[c]; w < cut[c+1]; w++) masks[c][w] = 1'b1;
        end
      end
      2: begin
        for (int c = 0; c < CLASS_N; c++) begin
          masks[c] = way_mask_t'($urandom) & way_mask_t'($urandom);
          if (masks[c] == '0) masks[c][$urandom_range(0, WAYS - 1)] = 1'b1;
        end
      end
      default: begin
        masks = '1;
        masks[$urandom_range(0, CLASS_N - 1)] = way_mask_t'(1) << $urandom_range(0, WAYS - 1);
      end
    endcase
    return masks;
  endfunction

  initial begin
    pipe_op_t o;
    bit       have;
    int       drained;
    bit       inject;

    errors    = 0;
    cycle     = 0;
    next_id   = 0;
    id_p0     = -1;
    id_p1     = -1;
    id_p2     = -1;
    id_p3     = -1;
    done_id   = -1;
    op_valid  = 1'b0;
    op        = '0;
    threshold = 3'd2;
    hold      = '0;
    kept      = '0;
    way_mask  = '1;
    held      = '0;
    handoff   = '0;
    for (int k = 0; k < WAIT_N; k++) held_since[k] = 0;
    for (int k = 0; k < WAIT_N; k++) kept_since[k] = 0;
    for (int s = 0; s < SET_N; s++) set_hold[s] = 0;
    pressure  = 1'b0;
    for (int li = 0; li < LINE_N; li++) begin
      m_present[li] = 1'b0;
      m_bad[li]     = 1'b0;
      m_dirty[li]   = 1'b0;
      model_empty(li);
      line_release[li] = -100;
      line_hold[li]    = 0;
    end
    for (int s = 0; s < SET_N; s++) begin
      set_release[s] = -100;
      for (int w = 0; w < WAYS; w++) owner[s][w] = -1;
      for (int w = 0; w < WAYS; w++) handoff_at[s][w] = -100;
    end
    for (int k = 0; k < MSHR_N; k++) begin
      e_valid[k]   = 1'b0;
      e_rows[k]    = '0;
      e_install[k] = '0;
    end
    for (int k = 0; k < DMA_RBUF_N; k++) rbuf_busy[k] = 1'b0;
    flush_next_w = -1;
    for (int k = 0; k < DMA_WBUF_N; k++) wbuf_busy[k] = 1'b0;
    for (int k = 0; k < CTAB_N; k++) begin
      c_valid[k]     = 1'b0;
      c_closed_li[k] = -1;
      c_closed_at[k] = -100;
      c_closed_full[k] = 1'b0;
    end
    for (int k = 0; k < WB_N; k++) lb_used[k] = 1'b0;
    for (int k = 0; k < PWL_N; k++) pwl_used[k] = 1'b0;
    mshr_release = -100;
    ctab_release = -100;
    full_release = -100;
    wb_release = -100;
    i_rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    i_rst_n = 1'b1;
    while (!ready) @(posedge i_clk);

    drained = 0;
    inject  = 1'b0;
    for (int c = 0; c < CYCLES; c++) begin
      @(negedge i_clk);
      have = 1'b0;

      // A new threshold only with the pipeline empty, because a fill reads it in P1. Directory
      // bits are flipped with the pipeline empty too, so no operation in flight half sees it.
      if (c % 5000 == 4990) drained = 6;
      if (c % 250 == 120) begin
        drained = 6;
        inject  = 1'b1;
      end
      if (drained > 0) begin
        drained--;
        op_valid = 1'b0;
        if (drained == 0 && inject) begin
          int tries;
          int li;
          inject = 1'b0;
          for (tries = 0; tries < 8; tries++) begin
            li = $urandom_range(0, LINE_N - 1);
            if (m_present[li] && !m_bad[li]) begin
              flip_dir(li);
              break;
            end
          end
        end else if (drained == 0) begin
          threshold = threshold_t'($urandom_range(1, THRESHOLD_MAX));
        end
        continue;
      end

      // Fill of a complete line whose invalidation is done, after the entry stopped merging
      for (int k = 0; k < MSHR_N && !have; k++) begin
        if (e_valid[k] && !e_sent[k] && cycle >= e_ready_at[k] &&
            (e_ctab[k] < 0 || !c_valid[e_ctab[k]])) begin
          if (!e_closed[k]) begin
            e_closed[k]    = 1'b1;
            e_closed_at[k] = cycle;
            e_ready_at[k]  = cycle + 3;
          end else begin
            o = '0;
            o.kind = OPK_FILL;
            o.fill.idx = mshr_idx_t'(k);
            o.fill.line = line_of(e_li[k]);
            o.fill.way = way_t'(e_way[k]);
            for (int t = 0; t < e_target[k].size(); t++) begin
              o.fill.target_valid[t] = 1'b1;
              o.fill.target[t]       = e_target[k][t];
            end
            o.fill.dma_rows = e_rows[k];
            o.fill.install  = e_install[k];
            if (!line_held(o)) begin
              e_sent[k] = 1'b1;
              have = 1'b1;
            end
          end
        end
      end

      // Long table lifetimes in every other phase keep the tables nearly full
      pressure = (c / 4000) % 2 == 1;
      if (ctab_hidden != (c % 600 >= 400 && c % 600 < 480)) begin
        ctab_hidden  = !ctab_hidden;
        ctab_release = cycle;
      end

      // Masks change under traffic after the first phase, which keeps every mask full
      if (c >= 8000 && c % 1500 == 0) way_mask = draw_masks();

      // Holds change now and then
      if (c % 64 == 0) hold = hold_t'($urandom_range(0, 31) & $urandom_range(0, 31));

      // Replays, then new operations
      for (int k = 0; k < replay_op.size() && !have; k++) begin
        if (cycle >= replay_at[k] && !line_held(replay_op[k])) begin
          o = replay_op[k];
          replay_op.delete(k);
          replay_at.delete(k);
          have = 1'b1;
        end
      end
      if (!have && $urandom_range(0, 99) < 70) begin
        o = new_op();
        have = !line_held(o);
      end

      op_valid = have;
      if (have) begin
        op    = o;
        id_p0 = next_id;
        ops[next_id]    = o;
        op_mask[next_id] = way_mask[o.req.req_class];
        op_thr[next_id] = int'(threshold);
        r_p2_valid[next_id] = 1'b0;
        next_id = (next_id + 1) % MAX_OPS;
        if (o.kind == OPK_DMA_RD) rbuf_busy[o.req.dma.slot] = 1'b1;
        if (o.kind == OPK_DMA_WR && o.req.dma.full && m_present[index_of(o.req.line)] &&
            $urandom_range(0, 1) == 0) begin
          flush_next_s  = index_of(o.req.line) / TAG_N;
          flush_next_w  = m_way[index_of(o.req.line)];
          flush_next_at = cycle;
        end
        if (o.kind == OPK_DMA_WR) wbuf_busy[o.req.dma.slot[DMA_WBUF_IDX_W-1:0]] = 1'b1;
        if ((o.kind == OPK_REQ && o.req.op == DREQ_WR && o.req.err == ERR_NONE) ||
            (o.kind == OPK_DMA_WR && !o.req.dma.full)) begin
          line_hold[index_of(o.req.line)] = cycle + RMW_WAVE_GAP + 2;
          set_hold[set_index(o.req.line)] = cycle + RMW_WAVE_GAP + BEATS + 4;
        end
        if (o.kind == OPK_FLUSH && !kept[o.slot].valid) begin
          kept[o.slot]       = '{valid: 1'b1, set: line_set(o.req.line), way: o.maint_way};
          kept_since[o.slot] = cycle;
        end
      end
    end
    @(negedge i_clk);
    op_valid = 1'b0;
    repeat (6) @(negedge i_clk);

    $display("hits %0d misses %0d merges %0d parks %0d evictions %0d counted cleanups %0d",
             stat_hit, stat_miss, stat_merge, stat_park, stat_evict, stat_dec);
    $display("updates %0d broadcasts %0d fills %0d", stat_update, stat_bcast, stat_fill);
    $display("FULL_INVAL own line %0d victim %0d waits %0d, parity cleanups %0d", stat_full_own,
             stat_full_victim, stat_full_wait, stat_parity_clnup);
    $display("flush evictions %0d, of them with bad parity %0d", stat_flush, stat_flush_full);
    $display("ways kept %0d, misses beside an unlocked kept way %0d", stat_kept, stat_kept_skip);
    $display("DMA reads: hits %0d merges %0d misses %0d, fills with DMA rows %0d", stat_dma_rd_hit,
             stat_dma_rd_merge, stat_dma_rd_miss, stat_dma_fill);
    $display("DMA writes: full hits %0d partial hits %0d INVAL %0d BCAST_INVAL %0d",
             stat_dma_wr_full, stat_dma_wr_part, stat_dma_wr_inval, stat_dma_wr_bcast);
    $display("DMA writes: installs %0d install fills %0d partial misses %0d, FULL_INVAL %0d",
             stat_dma_wr_install, stat_install_fill, stat_dma_wr_part_miss, stat_dma_full_own);
    $display("write buffer reads announced %0d, flushes right behind a whole-line write %0d",
             stat_announce, stat_flush_behind);
    $display("misses under a partial mask %0d, under a one-way mask %0d, way parks %0d",
             stat_masked_miss, stat_one_way_miss, stat_way_park);
    $display("hold parks %0d, of them on a hand-off %0d, write passes in a held way %0d",
             stat_hold_park, stat_hold_handoff, stat_hold_pass);
    $display("transactions of a holder in its own way %0d, reads of a held way %0d", stat_hold_own,
             stat_hold_read);
    if (stat_hit < 100 || stat_evict < 20 || stat_update < 20 || stat_dec < 5 || stat_merge < 5 ||
        stat_full_own < 5 || stat_full_victim < 2 || stat_full_wait < 2 || stat_parity_clnup < 2 ||
        stat_flush < 20 || stat_flush_full < 2 || stat_kept_skip < 5 || stat_dma_rd_hit < 50 ||
        stat_dma_rd_merge < 20 || stat_dma_rd_miss < 50 || stat_dma_fill < 50 ||
        stat_dma_wr_full < 30 || stat_dma_wr_part < 30 || stat_dma_wr_inval < 10 ||
        stat_dma_wr_bcast < 5 || stat_dma_wr_install < 30 || stat_install_fill < 30 ||
        stat_dma_wr_part_miss < 20 || stat_dma_full_own < 2 || stat_announce < 100 ||
        stat_flush_behind < 10 || stat_masked_miss < 100 || stat_one_way_miss < 10 ||
        stat_hold_park < 20 || stat_hold_handoff < 10 || stat_hold_pass < 10 || stat_hold_own < 2 ||
        stat_hold_read < 10) begin
      fail("too little traffic of some kind");
    end
    if (errors == 0) begin
      $display("TEST PASSED pipe_random");
    end else begin
      $error("TEST FAILED pipe_random: %0d errors", errors);
    end
    $finish;
  end

endmodule
