// Directed smoke testbench of the lookup pipeline with behavioural tables
module tb_fel_pipe;
  import fel_pkg::*;
  import fel_pipe_pkg::*;

  localparam int unsigned CLOCK_HALF = 5;
  localparam int unsigned MAX_OPS = 512;

  logic                      i_clk;
  logic                      i_rst_n;

  // DUT ports
  logic                      ready;
  threshold_t                threshold;
  epoch_t                    epoch;
  logic                      op_valid;
  pipe_op_t                  op;
  hold_t                     hold;
  set_way_t   [ WAIT_N-1:0] held;
  set_way_t                  handoff;
  set_way_t   [ WAIT_N-1:0] kept;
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

  int                        errors;

  fel_pipe u_dut (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .o_ready                (ready),
      .i_threshold            (threshold),
      .i_epoch                (epoch),
      .i_way_mask             ('1),
      .o_class_miss_valid     (),
      .o_class_miss_class     (),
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
      .o_data_fill_next_valid (),
      .o_data_fill_next_mshr  (),
      .o_data_wbuf_p1         (data_wbuf_p1),
      .o_data_wbuf_p2         (data_wbuf_p2),
      .i_wpass_valid          (wpass_valid),
      .i_wpass_set            (wpass_set),
      .i_wpass_way            (wpass_way),
      .o_rsp_cmd_valid        (rsp_cmd_valid),
      .o_rsp_cmd              (rsp_cmd),
      .i_rsp_alloc_slot       (rsp_idx_t'(3)),
      .o_proto_err            (proto_err),
      .o_dir_parity_err       (dir_parity_err),
      .o_dir_parity_line      (dir_parity_line),
      .o_dma_wr_done          (dma_wr_done)
  );

  initial begin
    i_clk = 1'b0;
    forever #(CLOCK_HALF) i_clk = !i_clk;
  end

  // ------------------------------------------------------------------
  // Behavioural miss tracker, coherence table and write-back buffer
  // ------------------------------------------------------------------
  logic                    m_valid   [MSHR_N];
  line_t                   m_line    [MSHR_N];
  way_t                    m_way     [MSHR_N];
  int                      m_targets [MSHR_N];
  int                      m_readers [MSHR_N];
  rsp_target_t             m_target  [MSHR_N] [MSHR_TARGETS];
  rbuf_mask_t              m_rows    [MSHR_N];
  dma_wslot_t              m_install [MSHR_N];
  logic                    mshr_full;

  logic                    c_valid   [CTAB_N];
  line_t                   c_line    [CTAB_N];
  way_t                    c_way     [CTAB_N];
  tx_type_e                c_type    [CTAB_N];
  int                      c_count   [CTAB_N];

  logic        [ WB_N-1:0] lb_used;
  logic        [PWL_N-1:0] pwl_used;

  always_comb begin
    mshr_lookup_hit       = 1'b0;
    mshr_lookup_idx       = '0;
    mshr_lookup_mergeable = 1'b0;
    mshr_way_lock         = '0;
    for (int k = 0; k < MSHR_N; k++) begin
      mshr_free[k] = !m_valid[k] && !mshr_full;
      if (m_valid[k] && m_line[k] == mshr_lookup_line) begin
        mshr_lookup_hit       = 1'b1;
        mshr_lookup_idx       = mshr_idx_t'(k);
        mshr_lookup_mergeable = m_targets[k] < MSHR_TARGETS;
      end
      if (m_valid[k] && line_set(m_line[k]) == mshr_lookup_set) begin
        mshr_way_lock[m_way[k]] = 1'b1;
      end
    end
    ctab_lookup_hit  = 1'b0;
    ctab_lookup_idx  = '0;
    ctab_lookup_type = TX_UPDATE;
    ctab_way_lock    = '0;
    ctab_full_open   = 1'b0;
    for (int k = 0; k < CTAB_N; k++) begin
      ctab_free[k] = !c_valid[k];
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
    wb_free_lb  = ~lb_used;
    wb_free_pwl = ~pwl_used;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < MSHR_N; k++) m_valid[k] <= 1'b0;
      for (int k = 0; k < CTAB_N; k++) c_valid[k] <= 1'b0;
      lb_used  <= '0;
      pwl_used <= '0;
    end else begin
      if (mshr_alloc_valid) begin
        m_valid[mshr_alloc_idx]     <= 1'b1;
        m_line[mshr_alloc_idx]      <= mshr_alloc.line;
        m_way[mshr_alloc_idx]       <= mshr_alloc.way;
        m_targets[mshr_alloc_idx]   <= int'(mshr_alloc.target_valid) +
            int'(mshr_alloc.dma_target.valid);
        m_readers[mshr_alloc_idx]   <= mshr_alloc.target_valid ? 1 : 0;
        m_target[mshr_alloc_idx][0] <= mshr_alloc.target;
        m_rows[mshr_alloc_idx]      <= mshr_alloc.dma_target.valid ?
            rbuf_mask_t'(1) << mshr_alloc.dma_target.slot : '0;
        m_install[mshr_alloc_idx]   <= mshr_alloc.install;
      end
      if (mshr_merge_valid) begin
        if (mshr_merge_dma.valid) begin
          m_rows[mshr_merge_idx][mshr_merge_dma.slot] <= 1'b1;
        end else begin
          m_target[mshr_merge_idx][m_readers[mshr_merge_idx]] <= mshr_merge_target;
          m_readers[mshr_merge_idx] <= m_readers[mshr_merge_idx] + 1;
        end
        m_targets[mshr_merge_idx] <= m_targets[mshr_merge_idx] + 1;
      end
      if (mshr_fill_done_valid) begin
        m_valid[mshr_fill_done_idx] <= 1'b0;
      end
      if (ctab_open_valid) begin
        c_valid[ctab_open_idx] <= 1'b1;
        c_line[ctab_open_idx]  <= ctab_open.line;
        c_way[ctab_open_idx]   <= ctab_open.way;
        c_type[ctab_open_idx]  <= ctab_open.type_;
        c_count[ctab_open_idx] <= int'(ctab_open.count);
      end
      if (ctab_dec_valid) begin
        c_count[ctab_dec_idx] <= c_count[ctab_dec_idx] - 1;
      end
      if (wb_alloc_valid) begin
        lb_used[wb_alloc_lb]   <= 1'b1;
        pwl_used[wb_alloc_pwl] <= 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Results of every operation, recorded in its P2 and P3
  // ------------------------------------------------------------------
  typedef struct {
    bit          p2_valid;
    p2_outcome_t p2;
    bit          rsp_return;
    bit          ctab_open_valid;
    ctab_idx_t   ctab_open_idx;
    ctab_open_t  ctab_open;
    bit          ctab_dec_valid;
    ctab_idx_t   ctab_dec_idx;
    bit          mshr_alloc_valid;
    mshr_idx_t   mshr_alloc_idx;
    mshr_alloc_t mshr_alloc;
    bit          mshr_merge_valid;
    mshr_idx_t   mshr_merge_idx;
    rsp_target_t mshr_merge_target;
    bit          fill_done_valid;
    mshr_idx_t   fill_done_idx;
    bit          wb_alloc_valid;
    line_t       wb_alloc_line;
    bit          data_valid;
    data_cmd_t   data;
    bit          rsp_valid;
    rsp_cmd_t    rsp;
    bit          proto_err;
    bit          parity_err;
    line_t       parity_line;
    dma_target_t mshr_merge_dma;
    dma_wr_done_t dma_wr_done;
    dma_wslot_t  wbuf_p1;
    dma_wslot_t  wbuf_p2;
    bit          tag_we;
    tag_entry_t  tag;
    bit          lock;
    bit          dir_we;
    dir_entry_t  dir;
    bit          plru_we;
    bit          ctab_victim;
    bit          rsv_clear_line_valid;
    line_t       rsv_clear_line;
    bit          rsv_other;
  } result_t;

  result_t res     [MAX_OPS];
  int      id_p0;
  int      id_p1;
  int      id_p2;
  int      id_p3;
  int      next_id;

  always @(posedge i_clk) begin
    id_p3 <= id_p2;
    id_p2 <= id_p1;
    id_p1 <= op_valid ? id_p0 : -1;
  end

  always @(negedge i_clk) begin
    if (id_p1 >= 0) begin
      res[id_p1].wbuf_p1 = data_wbuf_p1;
    end else if (i_rst_n && data_wbuf_p1.valid) begin
      $error("write buffer read announced without an operation in P1");
      errors++;
    end
    if (id_p2 >= 0) begin
      res[id_p2].wbuf_p2 = data_wbuf_p2;
    end else if (i_rst_n && data_wbuf_p2.valid) begin
      $error("write buffer read announced without an operation in P2");
      errors++;
    end
    if (id_p3 < 0 && i_rst_n && dma_wr_done.valid) begin
      $error("DMA write reported without an operation in P3");
      errors++;
    end
    if (id_p2 >= 0) begin
      res[id_p2].p2_valid   = p2_valid;
      res[id_p2].p2         = p2;
      res[id_p2].rsp_return = rsp_return;
    end else if (i_rst_n && (p2_valid || rsp_return)) begin
      $error("P2 outcome without an operation");
      errors++;
    end
    if (id_p3 >= 0) begin
      res[id_p3].ctab_open_valid   = ctab_open_valid;
      res[id_p3].ctab_open_idx     = ctab_open_idx;
      res[id_p3].ctab_open         = ctab_open;
      res[id_p3].ctab_dec_valid    = ctab_dec_valid;
      res[id_p3].ctab_dec_idx      = ctab_dec_idx;
      res[id_p3].mshr_alloc_valid  = mshr_alloc_valid;
      res[id_p3].mshr_alloc_idx    = mshr_alloc_idx;
      res[id_p3].mshr_alloc        = mshr_alloc;
      res[id_p3].mshr_merge_valid  = mshr_merge_valid;
      res[id_p3].mshr_merge_idx    = mshr_merge_idx;
      res[id_p3].mshr_merge_target = mshr_merge_target;
      res[id_p3].fill_done_valid   = mshr_fill_done_valid;
      res[id_p3].fill_done_idx     = mshr_fill_done_idx;
      res[id_p3].wb_alloc_valid    = wb_alloc_valid;
      res[id_p3].wb_alloc_line     = wb_alloc_line;
      res[id_p3].data_valid        = data_cmd_valid;
      res[id_p3].data              = data_cmd;
      res[id_p3].rsp_valid         = rsp_cmd_valid;
      res[id_p3].rsp               = rsp_cmd;
      res[id_p3].proto_err         = proto_err;
      res[id_p3].parity_err        = dir_parity_err;
      res[id_p3].parity_line       = dir_parity_line;
      res[id_p3].mshr_merge_dma    = mshr_merge_dma;
      res[id_p3].dma_wr_done       = dma_wr_done;
      // Array writes are not ports of the unit, so we read them from the P3 register
      res[id_p3].tag_we            = u_dut.p3_r.tag_we;
      res[id_p3].tag               = u_dut.p3_r.tag;
      res[id_p3].lock              = u_dut.p3_r.lock;
      res[id_p3].dir_we            = u_dut.p3_r.dir_we;
      res[id_p3].dir               = u_dut.p3_r.dir;
      res[id_p3].plru_we           = u_dut.p3_r.plru_we;
      res[id_p3].ctab_victim       = u_dut.p3_r.ctab_victim;
      res[id_p3].rsv_clear_line_valid = u_dut.o_rsv_clear_line_valid;
      res[id_p3].rsv_clear_line    = u_dut.o_rsv_clear_line;
      res[id_p3].rsv_other         = u_dut.o_rsv_set_valid || u_dut.o_rsv_clear_own_valid;
    end
  end

  // ------------------------------------------------------------------
  // Stimulus helpers
  // ------------------------------------------------------------------
  localparam slice_t SLICE = 6'd9;

  function automatic line_t mk_line(int tag, int set);
    return make_line(tag_t'(tag), set_t'(set), SLICE);
  endfunction

  function automatic pipe_op_t rd(line_t line, int src, int tid);
    pipe_op_t o;
    o          = '0;
    o.kind     = OPK_REQ;
    o.req.op   = DREQ_RD;
    o.req.src  = l1_id_t'(src);
    o.req.tid  = tid_t'(tid);
    o.req.line = line;
    o.req.err  = ERR_NONE;
    o.has_slot = 1'b1;
    o.slot     = wait_idx_t'(tid);
    return o;
  endfunction

  function automatic pipe_op_t wr(line_t line, int src, int tid);
    pipe_op_t o;
    o                  = rd(line, src, tid);
    o.req.op           = DREQ_WR;
    o.req.part[0].beat = 2'd1;
    o.req.part[0].be   = 16'h00FF;
    o.req.part[0].data = {64'h0, 64'h1122_3344_5566_7788};
    return o;
  endfunction

  function automatic pipe_op_t dma_rd(line_t line, int rbuf_slot, int slot);
    pipe_op_t o;
    o              = '0;
    o.kind         = OPK_DMA_RD;
    o.req.line     = line;
    o.req.dma.slot = DMA_SLOT_W'(rbuf_slot);
    o.has_slot     = 1'b1;
    o.slot         = wait_idx_t'(slot);
    return o;
  endfunction

  function automatic pipe_op_t dma_wr(line_t line, int wbuf_slot, bit full, int slot);
    pipe_op_t o;
    o              = '0;
    o.kind         = OPK_DMA_WR;
    o.req.line     = line;
    o.req.dma.slot = DMA_SLOT_W'(wbuf_slot);
    o.req.dma.full = full;
    o.has_slot     = 1'b1;
    o.slot         = wait_idx_t'(slot);
    return o;
  endfunction

  function automatic rbuf_mask_t row(int rbuf_slot);
    return rbuf_mask_t'(1) << rbuf_slot;
  endfunction

  function automatic dma_target_t dma_target(int rbuf_slot);
    return '{valid: 1'b1, slot: rbuf_idx_t'(rbuf_slot)};
  endfunction

  function automatic dma_wslot_t wslot(int wbuf_slot);
    return '{valid: 1'b1, slot: wbuf_idx_t'(wbuf_slot)};
  endfunction

  function automatic dma_wr_done_t wr_done(int wbuf_slot, bit b_now);
    return '{valid: 1'b1, slot: wbuf_idx_t'(wbuf_slot), b_now: b_now};
  endfunction

  function automatic pipe_op_t scrub(line_t line, int slot);
    pipe_op_t o;
    o          = '0;
    o.kind     = OPK_SCRUB;
    o.req.line = line;
    o.has_slot = 1'b1;
    o.slot     = wait_idx_t'(slot);
    return o;
  endfunction

  function automatic pipe_op_t clnup(line_t line, int src);
    pipe_op_t o;
    o           = '0;
    o.kind      = OPK_CLNUP;
    o.req.line  = line;
    o.clnup_src = l1_id_t'(src);
    return o;
  endfunction

  function automatic pipe_op_t fill_of(int idx, int n);
    pipe_op_t o;
    o           = '0;
    o.kind      = OPK_FILL;
    o.fill.idx  = mshr_idx_t'(idx);
    o.fill.line = m_line[idx];
    o.fill.way  = m_way[idx];
    for (int t = 0; t < n; t++) begin
      o.fill.target_valid[t] = 1'b1;
      o.fill.target[t]       = m_target[idx][t];
    end
    return o;
  endfunction

  // Fill with everything the tracker holds: readers, DMA rows and install source
  function automatic pipe_op_t fill_all(int idx);
    pipe_op_t o;
    o              = fill_of(idx, m_readers[idx]);
    o.fill.dma_rows = m_rows[idx];
    o.fill.install  = m_install[idx];
    return o;
  endfunction

  // Issue operations in consecutive cycles and wait until all have left P3
  task automatic issue(pipe_op_t ops[$], output int ids[$]);
    ids = {};
    foreach (ops[i]) begin
      @(negedge i_clk);
      op_valid = 1'b1;
      op       = ops[i];
      id_p0    = next_id;
      ids.push_back(next_id);
      res[next_id] = '{default: '0};
      next_id++;
    end
    @(negedge i_clk);
    op_valid = 1'b0;
    repeat (4) @(negedge i_clk);
  endtask

  // Same, with idle cycles before each operation
  task automatic issue_gaps(pipe_op_t ops[$], int gaps[$], output int ids[$]);
    ids = {};
    foreach (ops[i]) begin
      for (int g = 0; g < gaps[i]; g++) begin
        @(negedge i_clk);
        op_valid = 1'b0;
      end
      @(negedge i_clk);
      op_valid = 1'b1;
      op       = ops[i];
      id_p0    = next_id;
      ids.push_back(next_id);
      res[next_id] = '{default: '0};
      next_id++;
    end
    @(negedge i_clk);
    op_valid = 1'b0;
    repeat (4) @(negedge i_clk);
  endtask

  task automatic one(pipe_op_t o, output result_t r);
    int ids[$];
    issue('{o}, ids);
    r = res[ids[0]];
  endtask

  task automatic check(bit cond, string what);
    if (!cond) begin
      $error("check failed: %s", what);
      errors++;
    end
  endtask

  function automatic pipe_op_t flush_of(int set, int way);
    pipe_op_t o;
    o           = '0;
    o.kind      = OPK_FLUSH;
    o.req.line  = mk_line(way, set);
    o.req.tid   = tid_t'(200 + way);
    o.maint_way = way_t'(way);
    o.has_slot  = 1'b1;
    o.slot      = wait_idx_t'(way);
    return o;
  endfunction

  `include "tb_pipe_dir_flip.svh"

  // A FULL_INVAL of a line elsewhere, held by the behavioural table
  task automatic fake_full(bit on);
    c_valid[CTAB_N-1] = on;
    c_line[CTAB_N-1]  = mk_line(3333, 99);
    c_way[CTAB_N-1]   = '0;
    c_type[CTAB_N-1]  = TX_FULL_INVAL;
  endtask

  task automatic close_ctab(int idx);
    @(negedge i_clk);
    c_valid[idx] = 1'b0;
  endtask

  // Miss then fill with the readers the tracker holds; returns the way
  task automatic bring_in(line_t line, int src, int tid, output way_t way);
    result_t r;
    one(rd(line, src, tid), r);
    check(r.mshr_alloc_valid && r.mshr_alloc.line == line, "miss allocates");
    one(fill_of(int'(r.mshr_alloc_idx), 1), r);
    check(r.fill_done_valid && r.rsp_valid && r.rsp.op == DRSP_LINE, "fill answers");
    way = r.data.way;
  endtask

  // ------------------------------------------------------------------
  // Tests; expected values follow the directory rules of the specification
  // ------------------------------------------------------------------
  initial begin
    result_t r;
    int      ids    [   $];
    way_t    way;
    way_t    ways   [WAYS];
    line_t   l0;
    line_t   l1;
    line_t   l2;
    int      cycles;
    pipe_op_t o;

    errors      = 0;
    next_id     = 0;
    id_p0       = -1;
    op_valid    = 1'b0;
    op          = '0;
    hold        = '0;
    held        = '0;
    handoff     = '0;
    kept        = '0;
    threshold   = 3'd2;
    epoch       = 8'h5A;
    mshr_full   = 1'b0;
    wpass_valid = '0;
    wpass_set   = '0;
    wpass_way   = '0;
    i_rst_n     = 1'b0;
    repeat (3) @(posedge i_clk);
    i_rst_n = 1'b1;

    // Array clear
    cycles  = 0;
    while (!ready) begin
      @(posedge i_clk);
      cycles++;
    end
    check(cycles >= SETS && cycles <= SETS + 4, "ready after the array clear");

    // Read miss, fill, hit from a second reader
    l0 = mk_line(100, 5);
    one(rd(l0, 1, 1), r);
    check(r.p2_valid && !r.p2.park, "read miss leaves the wait buffer");
    check(r.rsp_return && !r.rsp_valid, "read miss returns the response credit");
    check(
        r.mshr_alloc_valid && r.mshr_alloc.line == l0 && r.mshr_alloc.target_valid &&
          r.mshr_alloc.target.dst == 1 && !r.mshr_alloc.wait_ctab,
        "read miss allocation");
    check(!r.wb_alloc_valid && !r.ctab_open_valid, "empty victim needs nothing");
    one(fill_of(int'(r.mshr_alloc_idx), 1), r);
    check(r.fill_done_valid && r.data_valid && r.data.op == DOP_FILL && r.data.to_rsp,
          "fill data command");
    check(
        r.rsp_valid && r.rsp.op == DRSP_LINE && r.rsp.target_valid == 4'b0001 &&
          r.rsp.target[0].dst == 1 && r.rsp.epoch == 8'h5A && r.rsp.slot == 3,
        "fill response");
    way = r.data.way;
    one(rd(l0, 2, 2), r);
    check(r.data_valid && r.data.op == DOP_READ && r.data.way == way && r.data.to_rsp,
          "hit reads the filled way");
    check(r.rsp_valid && r.rsp.op == DRSP_LINE && r.rsp.target[0].dst == 2 && !r.rsp_return,
          "hit response");

    // Write to a line with two copies: UPDATE to both, write ack held
    one(wr(l0, 3, 3), r);
    check(
        r.ctab_open_valid && r.ctab_open.type_ == TX_UPDATE && r.ctab_open.count == 2 &&
          r.ctab_open.ptr_n == 2 && r.ctab_open.ptr[0] == 1 && r.ctab_open.ptr[1] == 2,
        "update opens with both pointers");
    check(r.ctab_open.rsp.valid && r.ctab_open.rsp.op == DRSP_WACK && r.ctab_open.rsp.dst == 3,
          "write ack held by the update");
    check(r.data_valid && r.data.op == DOP_RMW && !r.rsp_valid && r.rsp_return, "write merges");

    // A read behind the open update waits for the line
    one(rd(l0, 4, 4), r);
    check(r.p2.park && r.p2.wclass == WAIT_LINE && r.p2.line == l0, "read waits for update");
    close_ctab(int'(res[ids.size()>0?ids[0] : 0].ctab_open_idx));
    for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;

    // Cleanup from 1, then a cleanup from a non-sharer
    one(clnup(l0, 1), r);
    check(!r.proto_err && !r.p2_valid && !r.rsp_return, "cleanup of a sharer");
    one(clnup(l0, 7), r);
    check(r.proto_err, "cleanup of a non-sharer is a protocol error");
    one(wr(l0, 3, 5), r);
    check(
        r.ctab_open_valid && r.ctab_open.count == 1 && r.ctab_open.ptr[0] == 2 &&
          r.ctab_open.ptr_n == 1,
        "pointer removed by the cleanup");
    for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
    one(clnup(l0, 2), r);
    one(wr(l0, 3, 6), r);
    check(!r.ctab_open_valid && r.rsp_valid && r.rsp.op == DRSP_WACK && r.rsp.target[0].dst == 3,
          "write without copies is acked at once");
    one(clnup(mk_line(999, 5), 2), r);
    check(r.proto_err, "cleanup of an absent line");

    // Threshold 1: the second reader switches to broadcast mode
    threshold = 3'd1;
    l1 = mk_line(200, 6);
    bring_in(l1, 4, 7, way);
    one(rd(l1, 5, 8), r);
    check(r.rsp_valid, "second reader served");
    one(wr(l1, 6, 9), r);
    check(r.ctab_open_valid && r.ctab_open.type_ == TX_BCAST_INVAL && r.ctab_open.count == 2,
          "broadcast invalidation counts both copies");
    for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
    one(wr(l1, 6, 10), r);
    check(!r.ctab_open_valid && r.rsp_valid && r.rsp.op == DRSP_WACK,
          "broadcast write emptied the directory");
    threshold = 3'd2;

    // Two misses to one line in consecutive cycles: one entry, one merge
    l2 = mk_line(300, 7);
    issue('{rd(l2, 1, 11), rd(l2, 2, 12)}, ids);
    check(
        res[ids[0]].mshr_alloc_valid && res[ids[1]].mshr_merge_valid &&
          res[ids[1]].mshr_merge_idx == res[ids[0]].mshr_alloc_idx &&
          res[ids[1]].mshr_merge_target.dst == 2,
        "back-to-back misses merge");
    one(fill_of(int'(res[ids[0]].mshr_alloc_idx), 2), r);
    check(r.rsp.target_valid == 4'b0011, "fill answers both readers");
    one(wr(l2, 9, 13), r);
    check(
        r.ctab_open_valid && r.ctab_open.count == 2 && r.ctab_open.ptr[0] == 1 &&
          r.ctab_open.ptr[1] == 2,
        "fill registered both readers");
    for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;

    // Fill a set, make one line dirty and shared, then evict
    for (int w = 0; w < WAYS; w++) begin
      bring_in(mk_line(400 + w, 9), 10 + w, 20 + w, ways[w]);
    end
    for (int w = 0; w < WAYS; w++) begin
      one(wr(mk_line(400 + w, 9), 1, 40), r);
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
    end
    one(rd(mk_line(500, 9), 1, 41), r);
    check(
        r.mshr_alloc_valid && r.wb_alloc_valid && r.ctab_open_valid &&
          r.ctab_open.type_ == TX_INVAL && r.ctab_open.count == 1 && r.ctab_open.notify_mshr &&
          r.ctab_open.mshr == r.mshr_alloc_idx && r.mshr_alloc.wait_ctab &&
          r.data.op == DOP_VICTIM && r.data.to_wb && r.wb_alloc_line == r.ctab_open.line &&
          line_set(
        r.ctab_open.line) == 9 && r.ctab_open.way == r.mshr_alloc.way,
        "dirty shared victim: write-back and invalidation");
    for (int w = 0; w < WAYS; w++) begin
      if (ways[w] == r.mshr_alloc.way) begin
        check(r.ctab_open.line == mk_line(400 + w, 9) && r.ctab_open.ptr[0] == l1_id_t'(10 + w),
              "victim pointer");
      end
    end

    // A cleanup crossing that invalidation is counted by it
    one(clnup(r.ctab_open.line, int'(r.ctab_open.ptr[0])), r);
    check(r.ctab_dec_valid, "cleanup counted by the invalidation");

    // Every way locked: the miss waits for a way
    for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;
    for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      m_valid[w] = 1'b1;
      m_line[w] = mk_line(600 + w, 11);
      m_way[w] = way_t'(w);
      m_targets[w] = MSHR_TARGETS;
    end
    one(rd(mk_line(700, 11), 1, 42), r);
    check(r.p2.park && r.p2.wclass == WAIT_WAY && !r.mshr_alloc_valid, "all ways locked");

    // Every way locked but one, which is kept for a flush operation: the miss waits for a way, a
    // keep of another set or way does not stop it, and the flush operation itself still reads
    // its kept way
    m_valid[0]    = 1'b0;
    kept[5].valid = 1'b1;
    kept[5].set   = set_t'(11);
    kept[5].way   = '0;
    one(rd(mk_line(703, 11), 1, 45), r);
    check(r.p2.park && r.p2.wclass == WAIT_WAY && !r.mshr_alloc_valid, "kept way passed over");
    one(flush_of(11, 0), r);
    check(r.p2_valid && !r.p2.park && !r.wb_alloc_valid && !r.ctab_open_valid,
          "flush of its own kept empty way");
    kept[5].set = set_t'(12);
    kept[9]     = '{valid: 1'b1, set: set_t'(11), way: way_t'(1)};
    one(rd(mk_line(703, 11), 1, 45), r);
    check(r.mshr_alloc_valid && r.mshr_alloc.way == '0, "way taken once no longer kept");
    kept = '0;
    for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;

    // A way held for another waiter is passed over for the other free way of the set, a miss
    // waits while the held way is the only one free, and takes it once the hold is gone
    for (int w = 2; w < WAYS; w++) begin
      m_valid[w] = 1'b1;
      m_line[w] = mk_line(600 + w, 14);
      m_way[w] = way_t'(w);
      m_targets[w] = MSHR_TARGETS;
    end
    held[3] = '{valid: 1'b1, set: set_t'(14), way: '0};
    one(rd(mk_line(705, 14), 1, 46), r);
    check(r.mshr_alloc_valid && r.mshr_alloc.way == way_t'(1), "held way passed over");
    one(rd(mk_line(706, 14), 1, 47), r);
    check(r.p2.park && r.p2.wclass == WAIT_WAY && !r.mshr_alloc_valid, "only the held way free");
    held[3] = '0;
    one(rd(mk_line(706, 14), 1, 47), r);
    check(r.mshr_alloc_valid && r.mshr_alloc.way == '0, "way taken once no longer held");
    for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;

    // No free miss entry
    mshr_full = 1'b1;
    one(rd(mk_line(701, 12), 1, 43), r);
    check(r.p2.park && r.p2.wclass == WAIT_MSHR, "miss tracker full");
    hold.mshr = 1'b1;
    mshr_full = 1'b0;
    one(wr(mk_line(702, 12), 1, 44), r);
    check(r.p2.park && r.p2.wclass == WAIT_LINE && r.mshr_alloc_valid && !r.mshr_alloc.target_valid,
          "write miss allocates without a target and waits");
    hold.mshr = 1'b0;

    // A read right behind the fill of its line, and one and two cycles later
    for (int gap = 0; gap < 3; gap++) begin
      line_t lf;
      lf = mk_line(800 + gap, 13);
      one(rd(lf, 1, 50), r);
      issue_gaps('{fill_of(int'(r.mshr_alloc_idx), 1), rd(lf, 2, 51), wr(lf, 3, 52)}, '{0, gap, 0},
                 ids);
      check(
          res[ids[1]].data_valid && res[ids[1]].data.op == DOP_READ &&
            res[ids[1]].data.way == res[ids[0]].data.way && !res[ids[1]].mshr_merge_valid &&
            !res[ids[1]].p2.park,
          $sformatf("read after fill, gap %0d", gap));
      check(
          res[ids[2]].ctab_open_valid && res[ids[2]].ctab_open.count == 2 &&
            res[ids[2]].ctab_open.ptr[0] == 1 && res[ids[2]].ctab_open.ptr[1] == 2,
          $sformatf("write sees both registrations, gap %0d", gap));
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
    end

    // Misses to three lines of one set in consecutive cycles take three ways
    issue('{rd(mk_line(900, 14), 1, 53), rd(mk_line(901, 14), 1, 54), rd(mk_line(902, 14), 1, 55)},
          ids);
    check(
        res[ids[0]].mshr_alloc_valid && res[ids[1]].mshr_alloc_valid &&
          res[ids[2]].mshr_alloc_valid,
        "three misses allocate");
    check(
        res[ids[0]].mshr_alloc.way != res[ids[1]].mshr_alloc.way &&
          res[ids[0]].mshr_alloc.way != res[ids[2]].mshr_alloc.way &&
          res[ids[1]].mshr_alloc.way != res[ids[2]].mshr_alloc.way,
        "three different ways");
    check(
        res[ids[0]].mshr_alloc_idx != res[ids[1]].mshr_alloc_idx &&
          res[ids[1]].mshr_alloc_idx != res[ids[2]].mshr_alloc_idx &&
          res[ids[0]].mshr_alloc_idx != res[ids[2]].mshr_alloc_idx,
        "three different entries");
    for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;

    // Eviction with only one unlocked way, and the victim's cleanup zero to two cycles behind
    for (int w = 0; w < WAYS; w++) begin
      bring_in(mk_line(1000 + w, 15), 10 + w, 20, ways[w]);
    end
    for (int gap = 0; gap < 3; gap++) begin
      for (int w = 1; w < WAYS; w++) begin
        m_valid[MSHR_N-w] = 1'b1;
        m_line[MSHR_N-w] = mk_line(2000 + w, 15);
        m_way[MSHR_N-w] = ways[w];
        m_targets[MSHR_N-w] = MSHR_TARGETS;
      end
      issue_gaps('{rd(mk_line(1100 + gap, 15), 1, 56), clnup(mk_line(1000, 15), 10)}, '{0, gap},
                 ids);
      check(
          res[ids[0]].mshr_alloc_valid && res[ids[0]].mshr_alloc.way == ways[0] &&
            res[ids[0]].ctab_open_valid && res[ids[0]].ctab_open.line == mk_line(
          1000, 15) && !res[ids[0]].wb_alloc_valid, $sformatf(
          "forced clean shared victim, gap %0d", gap));
      check(
          res[ids[1]].ctab_dec_valid && res[ids[1]].ctab_dec_idx == res[ids[0]].ctab_open_idx &&
            !res[ids[1]].proto_err,
          $sformatf("crossing cleanup counted, gap %0d", gap));
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      one(fill_of(int'(res[ids[0]].mshr_alloc_idx), 1), r);
      for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;
      // Put line 1000 back in place of the new line
      for (int w = 1; w < WAYS; w++) begin
        m_valid[MSHR_N-w] = 1'b1;
        m_line[MSHR_N-w] = mk_line(2000 + w, 15);
        m_way[MSHR_N-w] = ways[w];
        m_targets[MSHR_N-w] = MSHR_TARGETS;
      end
      one(clnup(mk_line(1100 + gap, 15), 1), r);
      check(!r.proto_err, "new line's reader cleans up");
      one(rd(mk_line(1000, 15), 10, 58), r);
      check(r.mshr_alloc_valid && r.mshr_alloc.way == ways[0] && !r.ctab_open_valid,
            "refetch into the same way");
      one(fill_of(int'(r.mshr_alloc_idx), 1), r);
      for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;
    end

    // Directory parity: a cleanup drops itself, a request opens the line's FULL_INVAL
    begin
      line_t lp;
      line_t lq;
      line_t lv;
      lp = mk_line(1200, 16);
      bring_in(lp, 1, 60, way);
      check(way == 0, "first fill of an empty set goes to way 0");
      one(rd(lp, 2, 61), r);
      flip_dir_bit(16, 0);

      one(clnup(lp, 1), r);
      check(r.parity_err && r.parity_line == lp && !r.proto_err && !r.ctab_dec_valid,
            "cleanup finds the parity error and is dropped");

      // Another FULL_INVAL open, or the slot held for another waiter
      fake_full(1'b1);
      one(rd(lp, 3, 62), r);
      check(r.p2.park && r.p2.wclass == WAIT_FULL && !r.ctab_open_valid && !r.parity_err &&
              !r.rsp_valid && r.rsp_return, "second FULL_INVAL waits in its own class");
      fake_full(1'b0);
      hold.full = 1'b1;
      one(rd(lp, 3, 62), r);
      check(r.p2.park && r.p2.wclass == WAIT_FULL, "held FULL_INVAL slot is left to its holder");

      // No free coherence entry
      for (int k = 0; k < CTAB_N; k++) begin
        c_valid[k] = 1'b1;
        c_line[k]  = mk_line(3400 + k, 98);
        c_type[k]  = TX_UPDATE;
      end
      o = rd(lp, 3, 62);
      o.holder.full = 1'b1;
      one(o, r);
      check(r.p2.park && r.p2.wclass == WAIT_CTAB && !r.ctab_open_valid &&
              r.p2.hold_unused.full, "FULL_INVAL without a table entry waits for one");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;

      // The holder opens it: count from L1_PRESENT in the table, entry written empty
      one(o, r);
      check(r.ctab_open_valid && r.ctab_open.type_ == TX_FULL_INVAL && r.ctab_open.line == lp &&
              r.ctab_open.way == 0 && !r.ctab_open.rsp.valid && !r.ctab_open.notify_mshr &&
              r.parity_err && r.parity_line == lp, "read opens the FULL_INVAL");
      check(r.p2.park && r.p2.wclass == WAIT_LINE && r.p2.line == lp && r.p2.hold_unused == '0 &&
              !r.rsp_valid && r.rsp_return && !r.data_valid, "read waits for the FULL_INVAL");
      hold.full = 1'b0;
      one(wr(lp, 4, 63), r);
      check(r.p2.park && r.p2.wclass == WAIT_LINE && !r.parity_err, "write waits under the lock");
      one(clnup(lp, 2), r);
      check(!r.proto_err && !r.parity_err && !r.ctab_dec_valid && !r.p2_valid,
            "plain cleanup dropped under the FULL_INVAL");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      one(rd(lp, 3, 62), r);
      check(r.rsp_valid && r.rsp.op == DRSP_LINE && !r.parity_err, "read performed afterward");
      one(wr(lp, 4, 63), r);
      check(r.ctab_open_valid && r.ctab_open.type_ == TX_UPDATE && r.ctab_open.count == 1 &&
              r.ctab_open.ptr[0] == 3, "repaired entry holds only the new reader");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;

      // An open transaction on the line comes first: its cleanup still counts, requests wait
      flip_dir_bit(16, 0);
      c_valid[3] = 1'b1;
      c_line[3]  = lp;
      c_way[3]   = '0;
      c_type[3]  = TX_INVAL;
      one(clnup(lp, 3), r);
      check(r.ctab_dec_valid && r.ctab_dec_idx == 3 && !r.parity_err && !r.proto_err,
            "cleanup counted by the invalidation despite bad parity");
      c_type[3] = TX_UPDATE;
      one(wr(lp, 4, 63), r);
      check(r.p2.park && r.p2.wclass == WAIT_LINE && !r.ctab_open_valid && !r.parity_err,
            "request waits for the transaction before it looks at parity");
      c_valid[3] = 1'b0;
      one(rd(lp, 3, 62), r);
      check(r.ctab_open_valid && r.ctab_open.type_ == TX_FULL_INVAL && r.parity_err,
            "first pass after the transaction opens the FULL_INVAL");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;

      // Back to back: the operation behind on the same line, then on another line
      lq = mk_line(1300, 17);
      bring_in(lq, 1, 64, way);
      flip_dir_bit(16, 0);
      flip_dir_bit(17, 0);
      issue('{wr(lp, 5, 65), rd(lp, 6, 66), clnup(lp, 3), rd(lq, 7, 67)}, ids);
      check(res[ids[0]].ctab_open_valid && res[ids[0]].ctab_open.type_ == TX_FULL_INVAL &&
              res[ids[0]].p2.park && !res[ids[0]].data_valid,
            "write opens the FULL_INVAL instead of writing");
      check(res[ids[1]].p2.park && res[ids[1]].p2.wclass == WAIT_LINE &&
              !res[ids[1]].parity_err && !res[ids[1]].ctab_open_valid,
            "read right behind parks on the new lock");
      check(!res[ids[2]].proto_err && !res[ids[2]].parity_err && !res[ids[2]].ctab_dec_valid,
            "cleanup two behind is dropped");
      check(res[ids[3]].p2.park && res[ids[3]].p2.wclass == WAIT_FULL && !res[ids[3]].parity_err,
            "parity error on another line waits for the open FULL_INVAL");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      flip_dir_bit(16, 0);
      issue('{rd(lq, 7, 67), rd(lp, 5, 65)}, ids);
      check(res[ids[0]].ctab_open_valid && res[ids[0]].ctab_open.line == lq,
            "first of two errors opens");
      check(res[ids[1]].p2.park && res[ids[1]].p2.wclass == WAIT_FULL && !res[ids[1]].ctab_open_valid,
            "second error right behind waits for it");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      flip_dir_bit(17, 0);
      issue('{rd(lp, 5, 65), rd(l0, 8, 68), wr(lq, 7, 69)}, ids);
      check(res[ids[0]].ctab_open_valid && res[ids[0]].ctab_open.line == lp,
            "error of the first line opens");
      check(res[ids[2]].p2.park && res[ids[2]].p2.wclass == WAIT_FULL,
            "error two behind waits for it");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      one(rd(lq, 7, 69), r);
      check(r.ctab_open_valid && r.ctab_open.line == lq && r.parity_err,
            "second line opens its own FULL_INVAL once the first is done");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      one(rd(lq, 7, 69), r);
      check(r.rsp_valid && !r.parity_err, "second line repaired");
      flip_dir_bit(16, 0);
      one(flush_of(16, 0), r);
      check(r.ctab_open_valid && r.ctab_open.type_ == TX_FULL_INVAL && r.ctab_open.line == lp &&
              r.ctab_open.flush && !r.p2.park && r.parity_err && r.parity_line == lp &&
              r.wb_alloc_valid && r.wb_alloc_line == lp, "flush evicts and opens the FULL_INVAL");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;
      for (int k = 0; k < WB_N; k++) lb_used[k] = 1'b0;
      for (int k = 0; k < PWL_N; k++) pwl_used[k] = 1'b0;

      // Miss whose victim has bad parity: every other way of the set is locked
      lv = mk_line(1400, 18);
      bring_in(lv, 9, 70, way);
      one(rd(lv, 10, 71), r);
      for (int w = 1; w < WAYS; w++) begin
        m_valid[MSHR_N-w] = 1'b1;
        m_line[MSHR_N-w] = mk_line(2100 + w, 18);
        m_way[MSHR_N-w] = way_t'(w);
        m_targets[MSHR_N-w] = MSHR_TARGETS;
      end
      flip_dir_bit(18, 0);
      fake_full(1'b1);
      one(rd(mk_line(1401, 18), 11, 72), r);
      check(r.p2.park && r.p2.wclass == WAIT_FULL && !r.mshr_alloc_valid && !r.parity_err,
            "miss with a bad victim waits for the open FULL_INVAL");
      fake_full(1'b0);
      one(rd(mk_line(1401, 18), 11, 72), r);
      check(r.mshr_alloc_valid && r.mshr_alloc.way == 0 && r.mshr_alloc.wait_ctab &&
              r.ctab_open_valid && r.ctab_open.type_ == TX_FULL_INVAL && r.ctab_open.line == lv &&
              r.ctab_open.notify_mshr && r.ctab_open.mshr == r.mshr_alloc_idx &&
              r.parity_err && r.parity_line == lv && !r.p2.park,
            "miss opens the FULL_INVAL of its victim and goes on");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;
    end

    // Errors and atomics
    begin
      o = rd(l0, 5, 45);
      o.req.err = ERR_SLICE;
      one(o, r);
      check(r.rsp_valid && r.rsp.op == DRSP_ERROR && r.rsp.err == ERR_SLICE && !r.p2.park,
            "error request");
      // The SC goes first, because the AMO may open a transaction that locks the line
      o = rd(l0, 5, 47);
      o.req.op = DREQ_SC;
      one(o, r);
      check(r.rsp_valid && r.rsp.op == DRSP_SC && r.rsp.value[0] == SC_FAIL && !r.data_valid,
            "SC without a reservation fails at once");
      o = rd(l0, 5, 46);
      o.req.op = DREQ_AMO;
      one(o, r);
      check(r.data_valid && r.data.op == DOP_RMW && r.data.atomic && !r.p2.park &&
            (r.rsp_valid ? (r.rsp.op == DRSP_ATOMIC && r.rsp.value_pending)
                         : (r.ctab_open_valid && r.ctab_open.value_pending && r.data.to_ctab)),
            "AMO on a cached line is an atomic read-modify-write");
    end

    // Scrub: a present line is rewritten in its way, an absent one is left alone, and a line
    // with an open transaction makes the scrub wait on the line
    begin
      line_t ls;
      ls = mk_line(700, 11);
      bring_in(ls, 1, 70, way);
      one(scrub(ls, 71), r);
      check(r.p2_valid && !r.p2.park && !r.rsp_return && !r.rsp_valid, "scrub of a present line");
      check(
          r.data_valid && r.data.op == DOP_SCRUB && r.data.way == way && r.data.line == ls &&
              !r.data.to_rsp && !r.data.to_wb,
          "scrub rewrites the way of its line");
      check(!r.ctab_open_valid && !r.mshr_alloc_valid && !r.wb_alloc_valid && !r.parity_err,
            "scrub opens nothing");
      one(scrub(mk_line(701, 11), 72), r);
      check(r.p2_valid && !r.p2.park && !r.data_valid && !r.mshr_alloc_valid,
            "scrub of an absent line");
      one(wr(ls, 2, 73), r);
      check(r.ctab_open_valid && r.data.line == ls, "write to the scrubbed line opens an update");
      one(scrub(ls, 74), r);
      check(r.p2.park && r.p2.wclass == WAIT_LINE && r.p2.line == ls && !r.data_valid,
            "scrub waits for the open transaction");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      one(scrub(ls, 74), r);
      check(r.data_valid && r.data.op == DOP_SCRUB && r.data.way == way,
            "scrub after the transaction");
    end

    // DMA reads: miss with a DMA target, merges of a second DMA read and a reader, the fill to
    // both read buffer rows, then a hit that registers no sharer
    begin
      line_t     la;
      line_t     lb;
      mshr_idx_t idx;
      way_t      wa;
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;
      la = mk_line(1500, 20);
      one(dma_rd(la, 7, 1), r);
      check(r.p2_valid && !r.p2.park && !r.rsp_return && !r.rsp_valid && !r.data_valid,
            "DMA read miss leaves and takes no response credit");
      check(r.mshr_alloc_valid && r.mshr_alloc.line == la && !r.mshr_alloc.target_valid &&
              r.mshr_alloc.dma_target == dma_target(7) &&
              !r.mshr_alloc.install.valid && !r.mshr_alloc.wait_ctab,
            "DMA read miss allocates with its DMA target and no reader");
      check(r.tag_we && !r.tag.valid && r.lock && !r.dma_wr_done.valid, "DMA read miss pass");
      idx = r.mshr_alloc_idx;
      // The reader comes once the DMA merge has reached the table, because a merge directly
      // ahead makes the entry look full
      issue_gaps('{dma_rd(la, 9, 2), rd(la, 4, 3)}, '{0, 2}, ids);
      check(res[ids[0]].mshr_merge_valid && res[ids[0]].mshr_merge_idx == idx &&
              res[ids[0]].mshr_merge_dma == dma_target(9) &&
              !res[ids[0]].p2.park && !res[ids[0]].rsp_return,
            "second DMA read merges as a DMA target");
      check(res[ids[1]].mshr_merge_valid && res[ids[1]].mshr_merge_idx == idx &&
              !res[ids[1]].mshr_merge_dma.valid && res[ids[1]].mshr_merge_target.dst == 4,
            "reader merges beside DMA targets");
      one(fill_all(int'(idx)), r);
      check(r.fill_done_valid && r.data_valid && r.data.op == DOP_FILL &&
              r.data.to_rbuf == (row(7) | row(9)) && r.data.to_rsp && !r.data.from_wbuf.valid,
            "fill copies the line to both read buffer rows");
      check(r.rsp_valid && r.rsp.target_valid == 4'b0001 && r.rsp.target[0].dst == 4,
            "fill answers the reader only");
      check(r.dir_we && r.dir.count == 1 && !r.dir.mode && r.dir.ptr[0] == 4,
            "fill registers the reader only");
      check(r.tag_we && r.tag.valid && !r.tag.dirty && !r.dma_wr_done.valid &&
              !r.wbuf_p1.valid && !r.wbuf_p2.valid,
            "fetched line is clean and reads no write buffer");
      wa = r.data.way;
      one(dma_rd(la, 12, 4), r);
      check(r.data_valid && r.data.op == DOP_READ && r.data.way == wa && r.data.line == la &&
              r.data.to_rbuf == row(12) && !r.data.to_rsp && !r.data.from_wbuf.valid,
            "DMA read hit reads the way into its row");
      check(!r.rsp_valid && !r.rsp_return && !r.dir_we && !r.tag_we && r.plru_we && !r.p2.park &&
              !r.mshr_alloc_valid && !r.ctab_open_valid, "DMA read hit registers no sharer");
      check(!r.rsv_clear_line_valid && !r.rsv_other, "DMA read hit leaves the reservations alone");
      one(wr(la, 5, 5), r);
      check(r.ctab_open_valid && r.ctab_open.type_ == TX_UPDATE && r.ctab_open.count == 1 &&
              r.ctab_open.ptr[0] == 4, "DMA reads left the directory alone");

      // Behind the open update the DMA read parks on the line
      one(dma_rd(la, 13, 6), r);
      check(r.p2.park && r.p2.wclass == WAIT_LINE && r.p2.line == la && !r.data_valid,
            "DMA read waits for an open transaction");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;

      // Present while the miss tracker still holds it
      m_valid[0]   = 1'b1;
      m_line[0]    = la;
      m_way[0]     = wa;
      m_targets[0] = 1;
      one(dma_rd(la, 13, 6), r);
      check(r.p2.park && r.p2.wclass == WAIT_LINE && !r.data_valid && !r.mshr_merge_valid,
            "DMA read of a present line still held by the tracker waits");
      m_valid[0] = 1'b0;

      // A fill whose only target is a DMA read answers nobody and returns its credit in P2
      lb = mk_line(1501, 21);
      one(dma_rd(lb, 0, 7), r);
      idx = r.mshr_alloc_idx;
      one(fill_all(int'(idx)), r);
      check(r.fill_done_valid && r.data.to_rbuf == row(0) && !r.data.to_rsp && !r.rsp_valid &&
              r.rsp_return && r.dir_we && r.dir == '0, "fill of a lone DMA read");

      // Being fetched: a full entry makes the DMA read park
      one(dma_rd(mk_line(1502, 21), 1, 8), r);
      idx = r.mshr_alloc_idx;
      m_targets[idx] = MSHR_TARGETS;
      one(dma_rd(mk_line(1502, 21), 2, 9), r);
      check(r.p2.park && r.p2.wclass == WAIT_LINE && !r.mshr_merge_valid,
            "DMA read waits when the fetched entry is full");
      m_valid[idx] = 1'b0;

      // A resource missing
      mshr_full = 1'b1;
      one(dma_rd(mk_line(1503, 21), 3, 10), r);
      check(r.p2.park && r.p2.wclass == WAIT_MSHR && !r.mshr_alloc_valid,
            "DMA read miss without a tracker entry");
      mshr_full = 1'b0;
      for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;

      // An allocation with a DMA target takes a merge right behind it
      issue('{dma_rd(mk_line(1504, 22), 4, 11), rd(mk_line(1504, 22), 6, 12)}, ids);
      check(res[ids[0]].mshr_alloc_valid && res[ids[1]].mshr_merge_valid &&
              res[ids[1]].mshr_merge_idx == res[ids[0]].mshr_alloc_idx,
            "reader merges into the DMA read's allocation directly ahead");
      for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;
    end

    // DMA writes
    begin
      line_t     lc;
      line_t     ld;
      line_t     le;
      mshr_idx_t idx;
      way_t      wc;
      threshold = 3'd2;
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;

      // Full write to a line with two copies in mode 0: INVAL to the pointers, entry emptied, the
      // B held in the coherence entry, the banks written from the write buffer
      lc = mk_line(1600, 23);
      bring_in(lc, 1, 20, wc);
      one(rd(lc, 2, 21), r);
      one(dma_wr(lc, 3, 1'b1, 1), r);
      check(r.p2_valid && !r.p2.park && !r.rsp_valid && !r.rsp_return, "full DMA write hit");
      check(r.ctab_open_valid && r.ctab_open.type_ == TX_INVAL && r.ctab_open.line == lc &&
              r.ctab_open.way == wc && r.ctab_open.count == 2 && r.ctab_open.ptr_n == 2 &&
              r.ctab_open.ptr[0] == 1 && r.ctab_open.ptr[1] == 2 && !r.ctab_victim &&
              !r.ctab_open.notify_mshr && !r.ctab_open.rsp.valid &&
              r.ctab_open.dma_b == wslot(3),
            "DMA write invalidates the pointers and holds its B");
      check(r.dir_we && r.dir == '0, "DMA write empties the directory entry");
      check(r.rsv_clear_line_valid && r.rsv_clear_line == lc && !r.rsv_other,
            "DMA write clears the line's reservations");
      check(r.dma_wr_done == wr_done(3, 1'b0),
            "DMA write performed, B waits for the invalidation");
      check(r.data_valid && r.data.op == DOP_FILL && r.data.way == wc &&
              r.data.from_wbuf == wslot(3) && r.data.to_rbuf == '0 &&
              !r.data.to_rsp, "full DMA write fills the banks from its write buffer slot");
      check(r.tag_we && r.tag.valid && r.tag.dirty && r.tag.tag == line_tag(lc) && r.lock &&
              !r.plru_we, "full DMA write writes the tag dirty and locks its way for the INVAL");
      check(r.wbuf_p1 == wslot(3) &&
              r.wbuf_p2 == wslot(3),
            "full DMA write announces its write buffer reads in P1 and P2");

      // The open invalidation makes the next DMA write park, and counts the cleanups
      one(dma_wr(lc, 4, 1'b0, 2), r);
      check(r.p2.park && r.p2.wclass == WAIT_LINE && !r.data_valid && !r.dma_wr_done.valid,
            "DMA write waits for an open transaction");
      check(!r.wbuf_p1.valid && !r.wbuf_p2.valid, "partial DMA write announces nothing");
      one(clnup(lc, 2), r);
      check(r.ctab_dec_valid && !r.proto_err, "cleanup counted by the DMA write's invalidation");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;

      // Partial write to the line, now without copies: merged from the write buffer, B at once
      one(dma_wr(lc, 4, 1'b0, 2), r);
      check(r.data_valid && r.data.op == DOP_RMW && r.data.way == wc &&
              r.data.from_wbuf == wslot(4) && !r.data.atomic,
            "partial DMA write merges the slot's bytes");
      check(!r.ctab_open_valid && !r.rsp_valid && !r.p2.park &&
              r.dma_wr_done == wr_done(4, 1'b1),
            "DMA write without copies completes in P3");
      check(r.tag_we && r.tag.dirty && r.lock && !r.dir_we, "partial DMA write locks its way");
      check(r.rsv_clear_line_valid && r.rsv_clear_line == lc && !r.rsv_other,
            "partial DMA write clears the line's reservations");

      // Mode 1: broadcast invalidation
      threshold = 3'd1;
      ld = mk_line(1601, 24);
      bring_in(ld, 5, 22, way);
      one(rd(ld, 6, 23), r);
      one(dma_wr(ld, 5, 1'b0, 3), r);
      check(r.ctab_open_valid && r.ctab_open.type_ == TX_BCAST_INVAL && r.ctab_open.count == 2 &&
              !r.ctab_open.rsp.valid && r.ctab_open.dma_b == wslot(5) &&
              r.dir_we && r.dir == '0 &&
              r.dma_wr_done == wr_done(5, 1'b0),
            "DMA write in mode 1 broadcasts and holds its B");
      threshold = 3'd2;

      // Copies and no free coherence entry
      for (int k = 0; k < CTAB_N; k++) begin
        c_valid[k] = 1'b1;
        c_line[k]  = mk_line(3500 + k, 97);
        c_type[k]  = TX_UPDATE;
      end
      le = mk_line(1602, 25);
      bring_in(le, 7, 24, way);
      one(dma_wr(le, 6, 1'b1, 4), r);
      check(r.p2.park && r.p2.wclass == WAIT_CTAB && !r.data_valid && !r.tag_we &&
              !r.dma_wr_done.valid, "DMA write to a shared line waits for a coherence entry");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;

      // Partial write miss: a miss pass as for a WR, parked on its line, and a reader right behind
      // does not merge into an allocation without a target
      issue('{dma_wr(mk_line(1603, 26), 7, 1'b0, 5), rd(mk_line(1603, 26), 8, 25)}, ids);
      check(res[ids[0]].mshr_alloc_valid && !res[ids[0]].mshr_alloc.target_valid &&
              !res[ids[0]].mshr_alloc.dma_target.valid && !res[ids[0]].mshr_alloc.install.valid &&
              res[ids[0]].p2.park && res[ids[0]].p2.wclass == WAIT_LINE &&
              !res[ids[0]].dma_wr_done.valid, "partial DMA write miss allocates and waits");
      check(res[ids[1]].p2.park && !res[ids[1]].mshr_merge_valid,
            "reader behind a write's allocation waits");
      one(dma_wr(mk_line(1603, 26), 7, 1'b1, 5), r);
      check(r.p2.park && r.p2.wclass == WAIT_LINE && !r.mshr_alloc_valid && !r.dma_wr_done.valid,
            "DMA write to a line being fetched waits");
      for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;

      // Full write miss: allocation with the install source, the write leaves, a reader right
      // behind merges into it, and so does a DMA read once that merge has reached the table
      issue_gaps('{dma_wr(mk_line(1604, 27), 2, 1'b1, 6), rd(mk_line(1604, 27), 9, 26),
                   dma_rd(mk_line(1604, 27), 17, 7)}, '{0, 0, 2}, ids);
      r = res[ids[0]];
      check(r.mshr_alloc_valid && !r.mshr_alloc.target_valid && !r.mshr_alloc.dma_target.valid &&
              r.mshr_alloc.install == wslot(2) && !r.p2.park &&
              !r.dma_wr_done.valid && !r.rsp_return, "full DMA write miss installs and leaves");
      check(r.wbuf_p1.valid && r.wbuf_p2.valid, "full DMA write announces before the decision");
      idx = r.mshr_alloc_idx;
      check(res[ids[1]].mshr_merge_valid && res[ids[1]].mshr_merge_idx == idx,
            "reader right behind merges into the install");
      check(res[ids[2]].mshr_merge_valid && res[ids[2]].mshr_merge_idx == idx &&
              res[ids[2]].mshr_merge_dma == dma_target(17),
            "later DMA read merges into the install");
      one(fill_all(int'(idx)), r);
      check(r.fill_done_valid && r.data.op == DOP_FILL &&
              r.data.from_wbuf == wslot(2) &&
              r.data.to_rbuf == row(17) && r.data.to_rsp,
            "install fill takes the line from the slot");
      check(r.tag_we && r.tag.valid && r.tag.dirty && r.dir.count == 1 && r.dir.ptr[0] == 9 &&
              r.rsp_valid && r.rsp.target_valid == 4'b0001 && r.rsp.target[0].dst == 9,
            "install fill writes the tag dirty and answers its reader");
      check(r.dma_wr_done == wr_done(2, 1'b1),
            "install fill reports the write with its B ready");
      check(r.wbuf_p1 == wslot(2) &&
              r.wbuf_p2 == wslot(2),
            "install fill announces its write buffer reads");
      for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;

      // An install with no target at all takes a merge directly behind it and two behind
      issue('{dma_wr(mk_line(1605, 27), 1, 1'b1, 8), dma_rd(mk_line(1605, 27), 18, 9)}, ids);
      check(res[ids[1]].mshr_merge_valid &&
              res[ids[1]].mshr_merge_idx == res[ids[0]].mshr_alloc_idx,
            "DMA read merges into the install directly ahead");
      issue_gaps('{dma_wr(mk_line(1608, 27), 0, 1'b1, 12), dma_rd(mk_line(1608, 27), 19, 13)},
                 '{0, 1}, ids);
      check(res[ids[1]].mshr_merge_valid &&
              res[ids[1]].mshr_merge_idx == res[ids[0]].mshr_alloc_idx &&
              res[ids[1]].mshr_merge_dma == dma_target(19),
            "DMA read merges into the install two ahead");
      for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;

      // A resource missing
      mshr_full = 1'b1;
      one(dma_wr(mk_line(1606, 27), 0, 1'b1, 10), r);
      check(r.p2.park && r.p2.wclass == WAIT_MSHR && !r.mshr_alloc_valid && !r.dma_wr_done.valid,
            "full DMA write miss without a tracker entry");
      mshr_full = 1'b0;

      // A flush right behind a full write of its way waits on the line while the write's
      // invalidation is open, and otherwise evicts the written, dirty line
      bring_in(mk_line(1607, 28), 1, 27, way);
      issue('{dma_wr(mk_line(1607, 28), 3, 1'b1, 11), flush_of(28, int'(way))}, ids);
      check(res[ids[0]].ctab_open_valid && res[ids[0]].lock, "full DMA write with a copy");
      check(res[ids[1]].p2.park && res[ids[1]].p2.wclass == WAIT_LINE &&
              res[ids[1]].p2.line == mk_line(1607, 28) && !res[ids[1]].tag_we &&
              !res[ids[1]].wb_alloc_valid, "flush behind the invalidation waits on the line");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      issue('{dma_wr(mk_line(1607, 28), 3, 1'b1, 11), flush_of(28, int'(way))}, ids);
      check(res[ids[0]].dma_wr_done.valid && res[ids[0]].dma_wr_done.b_now && !res[ids[0]].lock,
            "full DMA write without copies takes no way lock");
      check(!res[ids[1]].p2.park && res[ids[1]].wb_alloc_valid &&
              res[ids[1]].wb_alloc_line == mk_line(1607, 28) && res[ids[1]].tag_we &&
              !res[ids[1]].tag.valid, "flush behind a full DMA write evicts the dirty line");
      for (int k = 0; k < WB_N; k++) lb_used[k] = 1'b0;
      for (int k = 0; k < PWL_N; k++) pwl_used[k] = 1'b0;
    end

    // Parity override: a DMA read and a DMA write on their own bad entry open the FULL_INVAL
    begin
      line_t lf;
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      lf = mk_line(1700, 29);
      bring_in(lf, 1, 30, way);
      flip_dir_bit(29, int'(way));
      one(dma_rd(lf, 5, 1), r);
      check(r.ctab_open_valid && r.ctab_open.type_ == TX_FULL_INVAL && r.ctab_open.line == lf &&
              r.parity_err && r.parity_line == lf && r.dir_we && r.dir == '0 && !r.data_valid &&
              r.p2.park && r.p2.wclass == WAIT_LINE,
            "DMA read on a bad entry opens the FULL_INVAL");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      one(dma_rd(lf, 5, 1), r);
      check(r.data_valid && r.data.to_rbuf == row(5) && !r.parity_err, "DMA read after repair");
      flip_dir_bit(29, int'(way));
      one(dma_wr(lf, 6, 1'b1, 2), r);
      check(r.ctab_open_valid && r.ctab_open.type_ == TX_FULL_INVAL && !r.ctab_open.dma_b.valid &&
              r.parity_err && !r.data_valid && !r.dma_wr_done.valid && r.p2.park &&
              r.p2.wclass == WAIT_LINE, "DMA write on a bad entry opens the FULL_INVAL");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      one(dma_wr(lf, 6, 1'b1, 2), r);
      check(r.dma_wr_done == wr_done(6, 1'b1) && !r.parity_err,
            "DMA write after repair");
    end

    // Hold class: a write that would open a transaction on a hit in a way held for another
    // waiter, or in hand-off, parks on that way. Slot 9 holds the way, and an operation's slot is
    // its tid modulo 16.
    begin
      line_t    lh;
      line_t    ln;
      way_t     wh;
      way_t     wn;
      pipe_op_t writes[$];
      string    names [$];
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      for (int k = 0; k < MSHR_N; k++) m_valid[k] = 1'b0;
      lh = mk_line(1800, 40);
      bring_in(lh, 1, 80, wh);
      one(rd(lh, 2, 81), r);
      check(r.rsp_valid && r.dir.count == 2, "held line has two copies");
      held[9] = '{valid: 1'b1, set: set_t'(40), way: wh};

      // Every kind of write that opens a transaction
      o = wr(lh, 3, 82);
      writes.push_back(o);
      names.push_back("WR");
      o = rd(lh, 3, 83);
      o.req.op = DREQ_CAS;
      writes.push_back(o);
      names.push_back("CAS");
      o = rd(lh, 3, 84);
      o.req.op = DREQ_AMO;
      writes.push_back(o);
      names.push_back("AMO");
      writes.push_back(dma_wr(lh, 1, 1'b0, 85));
      names.push_back("partial DMA write");
      writes.push_back(dma_wr(lh, 2, 1'b1, 86));
      names.push_back("whole-line DMA write");
      foreach (writes[k]) begin
        one(writes[k], r);
        check(r.p2_valid && r.p2.park && r.p2.wclass == WAIT_HOLD && r.p2.line == lh &&
                r.p2.way == wh, {names[k], " on a held way parks in the hold class"});
        check(!r.ctab_open_valid && !r.data_valid && !r.tag_we && !r.dir_we && !r.lock &&
                !r.rsp_valid && !r.dma_wr_done.valid && !r.rsv_clear_line_valid,
              {names[k], " parked on a held way writes nothing"});
        check(r.rsp_return == (writes[k].kind == OPK_REQ), {names[k], " returns its credit"});
      end

      // A live SC, right behind the LL that set its reservation
      o = rd(lh, 4, 87);
      o.req.op = DREQ_LL;
      writes = {o};
      o.req.op = DREQ_SC;
      o.req.tid = tid_t'(88);
      o.slot = wait_idx_t'(88);
      writes.push_back(o);
      issue(writes, ids);
      check(res[ids[0]].data_valid && res[ids[0]].data.op == DOP_LL, "LL of a held way is served");
      check(res[ids[1]].p2.park && res[ids[1]].p2.wclass == WAIT_HOLD && res[ids[1]].p2.way == wh &&
              !res[ids[1]].data_valid && !res[ids[1]].rsp_valid, "live SC parks on a held way");

      // The hold check comes ahead of the table check
      for (int k = 0; k < CTAB_N; k++) begin
        c_valid[k] = 1'b1;
        c_line[k]  = mk_line(3400 + k, 99);
        c_way[k]   = '0;
        c_type[k]  = TX_UPDATE;
      end
      one(wr(lh, 3, 108), r);
      check(r.p2.park && r.p2.wclass == WAIT_HOLD, "full table and a held way: hold class");
      held[9] = '0;
      one(wr(lh, 3, 90), r);
      check(r.p2.park && r.p2.wclass == WAIT_CTAB, "full table alone: table class");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;

      // A line lock comes first
      held[9]  = '{valid: 1'b1, set: set_t'(40), way: wh};
      c_valid[0] = 1'b1;
      c_line[0]  = lh;
      c_way[0]   = wh;
      c_type[0]  = TX_UPDATE;
      one(wr(lh, 3, 91), r);
      check(r.p2.park && r.p2.wclass == WAIT_LINE, "line lock ahead of the hold");
      c_valid[0] = 1'b0;

      // The way in hand-off counts as held, for one cycle
      held[9] = '0;
      handoff = '{valid: 1'b1, set: set_t'(40), way: wh};
      one(wr(lh, 3, 96), r);
      check(r.p2.park && r.p2.wclass == WAIT_HOLD && r.p2.way == wh,
            "write on a way in hand-off parks in the hold class");
      handoff = '0;

      // A hold on another way of the set, or on this way of another set, refuses nothing
      held[9] = '{valid: 1'b1, set: set_t'(40), way: wh + way_t'(1)};
      held[7] = '{valid: 1'b1, set: set_t'(41), way: wh};
      one(wr(lh, 3, 97), r);
      check(!r.p2.park && r.ctab_open_valid && r.ctab_open.type_ == TX_UPDATE && r.ctab_open.way ==
              wh, "hold of another way or set leaves the write alone");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      held[7] = '0;

      // The owner of the hold writes its own way
      held[9] = '{valid: 1'b1, set: set_t'(40), way: wh};
      o = rd(lh, 3, 105);
      o.req.op = DREQ_AMO;
      one(o, r);
      check(!r.p2.park && r.ctab_open_valid && r.ctab_open.type_ == TX_UPDATE && r.data_valid &&
              r.data.atomic && r.lock, "owner of the hold writes its own way");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;

      // Reads, failed SCs and scrubs of a held way are served
      one(rd(lh, 5, 92), r);
      check(r.rsp_valid && r.data_valid && r.data.op == DOP_READ && !r.p2.park,
            "read of a held way is served");
      o = rd(lh, 6, 94);
      o.req.op = DREQ_SC;
      one(o, r);
      check(r.rsp_valid && r.rsp.op == DRSP_SC && r.rsp.value[0] == SC_FAIL && !r.p2.park,
            "failed SC on a held way answers at once");
      one(scrub(lh, 95), r);
      check(!r.p2.park && r.data_valid && r.data.op == DOP_SCRUB && r.data.way == wh,
            "scrub of a held way rewrites it");

      // A write to a line without copies is a write pass alone, and is performed
      ln = mk_line(1801, 42);
      bring_in(ln, 1, 98, wn);
      one(clnup(ln, 1), r);
      held[9] = '{valid: 1'b1, set: set_t'(42), way: wn};
      one(wr(ln, 3, 99), r);
      check(!r.p2.park && r.data_valid && r.data.op == DOP_RMW && r.lock && r.rsp_valid &&
              r.rsp.op == DRSP_WACK && !r.ctab_open_valid, "write pass alone in a held way");
      one(dma_wr(ln, 3, 1'b0, 100), r);
      check(!r.p2.park && r.data_valid && r.dma_wr_done == wr_done(3, 1'b1),
            "partial DMA write without copies in a held way");
      one(dma_wr(ln, 4, 1'b1, 101), r);
      check(!r.p2.park && !r.lock && r.dma_wr_done == wr_done(4, 1'b1),
            "whole-line DMA write without copies in a held way");

      // A bad directory entry in a held way opens its FULL_INVAL as before
      held[9] = '{valid: 1'b1, set: set_t'(40), way: wh};
      flip_dir_bit(40, int'(wh));
      one(wr(lh, 3, 102), r);
      check(r.ctab_open_valid && r.ctab_open.type_ == TX_FULL_INVAL && r.parity_err &&
              r.p2.park && r.p2.wclass == WAIT_LINE, "parity override on a held way");
      for (int k = 0; k < CTAB_N; k++) c_valid[k] = 1'b0;
      held = '0;
    end

    if (errors == 0) begin
      $display("TEST PASSED pipe");
    end else begin
      $error("TEST FAILED pipe: %0d errors", errors);
    end
    $finish;
  end

endmodule
