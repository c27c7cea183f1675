// Unit testbench of the miss tracker and the write-back buffer against an AXI memory model
module tb_fel_axi;
  import fel_pkg::*;
  import tb_fel_axi_pkg::*;

  // A fill request taken in cycle t has its pass in P3 at t + 4
  localparam int FILL_TO_P3 = 4;
  localparam int POOL_LINES = 48;
  localparam int DRAIN_LIMIT = 20000;
  localparam int FLUSH_DRAIN_LIMIT = 20000;

  typedef enum int {
    FLUSH_IDLE     = 0,
    FLUSH_TRACKING = 1,
    FLUSH_DRAINING = 2
  } flush_state_e;

  typedef enum int {
    LINE_ABSENT  = 0,
    LINE_MISSING = 1,
    LINE_CACHED  = 2
  } line_state_e;

  typedef struct {
    bit          valid;
    line_t       line;
    way_t        way;
    bit          wait_ctab;
    bit          notified;
    longint      notify_cycle;
    rsp_target_t targets[MSHR_TARGETS];
    bit          target_dma[MSHR_TARGETS];
    rbuf_idx_t   dma_slot[MSHR_TARGETS];
    int          target_count;
    dma_wslot_t  install;
    bit          install_buffered;
    tb_line_t    expected;
    int          ar_before;
    int          error_before;
    bit          from_buffer;
    bit          fill_taken;
    longint      release_cycle;
    bit          merge_pending;
  } entry_t;

  typedef struct {
    line_t  line;
    bit     has_victim;
    line_t  victim;
    longint earliest;
    int     tag;
  } request_t;

  typedef struct {
    mshr_idx_t idx;
    longint    start;
    tb_line_t  expected;
    bit        poisoned;
  } fill_read_t;

  typedef struct {
    longint  cycle;
    int      port;
    wb_idx_t lb;
    data_t   data;
    poison_t poison;
  } victim_beat_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;

  always #5 clk = ~clk;

  // Miss tracker ports
  line_t                        mshr_lookup_line;
  set_t                         mshr_lookup_set;
  logic                         mshr_lookup_hit;
  mshr_idx_t                    mshr_lookup_idx;
  logic                         mshr_lookup_mergeable;
  way_mask_t                    mshr_way_lock;
  logic        [    MSHR_N-1:0] mshr_free;
  logic                         mshr_alloc_valid;
  mshr_idx_t                    mshr_alloc_idx;
  mshr_alloc_t                  mshr_alloc;
  logic                         mshr_merge_valid;
  mshr_idx_t                    mshr_merge_idx;
  rsp_target_t                  mshr_merge_target;
  dma_target_t                  mshr_merge_dma;
  logic                         mshr_fill_done_valid;
  mshr_idx_t                    mshr_fill_done_idx;
  logic                         fill_valid;
  logic                         fill_ready;
  fill_req_t                    fill;
  mshr_idx_t                    fill_rd_idx;
  beat_t                        fill_rd_beat;
  data_t                        fill_rd_data;
  poison_t                      fill_rd_poison;
  logic                         notify_valid;
  mshr_idx_t                    notify_idx;
  logic                         mshr_free_valid;
  line_t                        mshr_free_line;

  // Write-back buffer ports
  logic        [      WB_N-1:0] wb_free_lb;
  logic        [     PWL_N-1:0] wb_free_pwl;
  logic                         wb_alloc_valid;
  wb_idx_t                      wb_alloc_lb;
  pwl_idx_t                     wb_alloc_pwl;
  line_t                        wb_alloc_line;
  logic        [     BEATS-1:0] victim_valid;
  wb_idx_t     [     BEATS-1:0] victim_idx;
  data_t       [     BEATS-1:0] victim_data;
  poison_t     [     BEATS-1:0] victim_poison;
  line_t                        wb_lookup_line;
  logic                         wb_lookup_lb_hit;
  wb_idx_t                      wb_lookup_lb_idx;
  logic                         wb_lookup_pwl_hit;
  pwl_idx_t                     wb_lookup_pwl_idx;
  logic        [      WB_N-1:0] wb_lb_complete;
  wb_idx_t                      wb_lb_rd_idx;
  data_t       [     BEATS-1:0] wb_lb_rd_data;
  poison_t     [     BEATS-1:0] wb_lb_rd_poison;
  logic        [      WB_N-1:0] wb_lb_pin;
  logic                         wb_b_done_valid;
  pwl_idx_t                     wb_b_done_idx;
  logic                         wb_free_pulse;
  logic                         flush_range;
  line_t                        flush_base;
  line_t                        flush_limit;
  logic                         flush_mark;
  logic                         flush_track;
  logic                         flush_wait;

  // AXI
  logic                         axi_awvalid;
  logic                         axi_awready;
  logic        [  AXI_ID_W-1:0] axi_awid;
  addr_t                        axi_awaddr;
  logic        [           7:0] axi_awlen;
  logic        [           2:0] axi_awsize;
  logic        [           1:0] axi_awburst;
  logic        [           3:0] axi_awcache;
  logic        [           2:0] axi_awprot;
  logic                         axi_wvalid;
  logic                         axi_wready;
  data_t                        axi_wdata;
  be_t                          axi_wstrb;
  logic                         axi_wlast;
  logic        [AXI_USER_W-1:0] axi_wuser;
  logic                         axi_bvalid;
  logic                         axi_bready;
  logic        [  AXI_ID_W-1:0] axi_bid;
  logic        [           1:0] axi_bresp;
  logic                         axi_arvalid;
  logic                         axi_arready;
  logic        [  AXI_ID_W-1:0] axi_arid;
  addr_t                        axi_araddr;
  logic        [           7:0] axi_arlen;
  logic        [           2:0] axi_arsize;
  logic        [           1:0] axi_arburst;
  logic        [           3:0] axi_arcache;
  logic        [           2:0] axi_arprot;
  logic                         axi_rvalid;
  logic                         axi_rready;
  logic        [  AXI_ID_W-1:0] axi_rid;
  data_t                        axi_rdata;
  logic        [           1:0] axi_rresp;
  logic                         axi_rlast;
  logic        [AXI_USER_W-1:0] axi_ruser;
  logic                         rerr;
  logic                         berr;

  fel_mshr u_mshr (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_lookup_line      (mshr_lookup_line),
      .i_lookup_set       (mshr_lookup_set),
      .o_lookup_hit       (mshr_lookup_hit),
      .o_lookup_idx       (mshr_lookup_idx),
      .o_lookup_mergeable (mshr_lookup_mergeable),
      .o_way_lock         (mshr_way_lock),
      .o_free             (mshr_free),
      .i_alloc_valid      (mshr_alloc_valid),
      .i_alloc_idx        (mshr_alloc_idx),
      .i_alloc            (mshr_alloc),
      .i_merge_valid      (mshr_merge_valid),
      .i_merge_idx        (mshr_merge_idx),
      .i_merge_target     (mshr_merge_target),
      .i_merge_dma        (mshr_merge_dma),
      .i_fill_done_valid  (mshr_fill_done_valid),
      .i_fill_done_idx    (mshr_fill_done_idx),
      .o_fill_valid       (fill_valid),
      .i_fill_ready       (fill_ready),
      .o_fill             (fill),
      .i_fill_rd_idx      (fill_rd_idx),
      .i_fill_rd_beat     (fill_rd_beat),
      .o_fill_rd_data     (fill_rd_data),
      .o_fill_rd_poison   (fill_rd_poison),
      .i_ctab_notify_valid(notify_valid),
      .i_ctab_notify_idx  (notify_idx),
      .o_free_valid       (mshr_free_valid),
      .o_free_line        (mshr_free_line),
      .o_wb_lookup_line   (wb_lookup_line),
      .i_wb_lookup_lb_hit (wb_lookup_lb_hit),
      .i_wb_lookup_lb_idx (wb_lookup_lb_idx),
      .i_wb_lookup_pwl_hit(wb_lookup_pwl_hit),
      .i_wb_lookup_pwl_idx(wb_lookup_pwl_idx),
      .i_wb_lb_complete   (wb_lb_complete),
      .o_wb_lb_rd_idx     (wb_lb_rd_idx),
      .i_wb_lb_rd_data    (wb_lb_rd_data),
      .i_wb_lb_rd_poison  (wb_lb_rd_poison),
      .o_wb_lb_pin        (wb_lb_pin),
      .i_wb_b_done_valid  (wb_b_done_valid),
      .i_wb_b_done_idx    (wb_b_done_idx),
      .o_axi_arvalid      (axi_arvalid),
      .i_axi_arready      (axi_arready),
      .o_axi_arid         (axi_arid),
      .o_axi_araddr       (axi_araddr),
      .o_axi_arlen        (axi_arlen),
      .o_axi_arsize       (axi_arsize),
      .o_axi_arburst      (axi_arburst),
      .o_axi_arcache      (axi_arcache),
      .o_axi_arprot       (axi_arprot),
      .i_axi_rvalid       (axi_rvalid),
      .o_axi_rready       (axi_rready),
      .i_axi_rid          (axi_rid),
      .i_axi_rdata        (axi_rdata),
      .i_axi_rresp        (axi_rresp),
      .i_axi_rlast        (axi_rlast),
      .i_axi_ruser        (axi_ruser),
      .o_rerr             (rerr)
  );

  fel_wbuf u_wbuf (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_free_lb       (wb_free_lb),
      .o_free_pwl      (wb_free_pwl),
      .i_alloc_valid   (wb_alloc_valid),
      .i_alloc_lb      (wb_alloc_lb),
      .i_alloc_pwl     (wb_alloc_pwl),
      .i_alloc_line    (wb_alloc_line),
      .i_wb_valid      (victim_valid),
      .i_wb_idx        (victim_idx),
      .i_wb_data       (victim_data),
      .i_wb_poison     (victim_poison),
      .i_lookup_line   (wb_lookup_line),
      .o_lookup_lb_hit (wb_lookup_lb_hit),
      .o_lookup_lb_idx (wb_lookup_lb_idx),
      .o_lookup_pwl_hit(wb_lookup_pwl_hit),
      .o_lookup_pwl_idx(wb_lookup_pwl_idx),
      .o_lb_complete   (wb_lb_complete),
      .i_lb_rd_idx     (wb_lb_rd_idx),
      .o_lb_rd_data    (wb_lb_rd_data),
      .o_lb_rd_poison  (wb_lb_rd_poison),
      .i_lb_pin        (wb_lb_pin),
      .o_b_done_valid  (wb_b_done_valid),
      .o_b_done_idx    (wb_b_done_idx),
      .o_free_pulse    (wb_free_pulse),
      .i_flush_range   (flush_range),
      .i_flush_base    (flush_base),
      .i_flush_limit   (flush_limit),
      .i_flush_mark    (flush_mark),
      .i_flush_track   (flush_track),
      .o_flush_wait    (flush_wait),
      .o_axi_awvalid   (axi_awvalid),
      .i_axi_awready   (axi_awready),
      .o_axi_awid      (axi_awid),
      .o_axi_awaddr    (axi_awaddr),
      .o_axi_awlen     (axi_awlen),
      .o_axi_awsize    (axi_awsize),
      .o_axi_awburst   (axi_awburst),
      .o_axi_awcache   (axi_awcache),
      .o_axi_awprot    (axi_awprot),
      .o_axi_wvalid    (axi_wvalid),
      .i_axi_wready    (axi_wready),
      .o_axi_wdata     (axi_wdata),
      .o_axi_wstrb     (axi_wstrb),
      .o_axi_wlast     (axi_wlast),
      .o_axi_wuser     (axi_wuser),
      .i_axi_bvalid    (axi_bvalid),
      .o_axi_bready    (axi_bready),
      .i_axi_bid       (axi_bid),
      .i_axi_bresp     (axi_bresp),
      .o_berr          (berr)
  );

  tb_fel_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .i_arid   (axi_arid),
      .i_araddr (axi_araddr),
      .i_arlen  (axi_arlen),
      .i_arsize (axi_arsize),
      .i_arburst(axi_arburst),
      .i_arcache(axi_arcache),
      .i_arprot (axi_arprot),
      .o_rvalid (axi_rvalid),
      .i_rready (axi_rready),
      .o_rid    (axi_rid),
      .o_rdata  (axi_rdata),
      .o_rresp  (axi_rresp),
      .o_rlast  (axi_rlast),
      .o_ruser  (axi_ruser),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_awid   (axi_awid),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_awsize (axi_awsize),
      .i_awburst(axi_awburst),
      .i_awcache(axi_awcache),
      .i_awprot (axi_awprot),
      .i_wvalid (axi_wvalid),
      .o_wready (axi_wready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .i_wuser  (axi_wuser),
      .o_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .o_bid    (axi_bid),
      .o_bresp  (axi_bresp)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------------------------
  entry_t                   entries                   [    MSHR_N];
  line_state_e              line_state                [    line_t];
  tb_line_t                 reference                 [    line_t];
  longint                   victim_cycle              [    line_t];
  line_t                    cached                    [         $];
  request_t                 requests                  [         $];
  fill_read_t               fill_reads                [         $];
  victim_beat_t             victim_beats              [         $];
  mshr_idx_t                fill_done_at              [longint];
  mshr_idx_t                merge_at                  [longint];
  rsp_target_t              merge_target_at           [longint];
  dma_target_t              merge_dma_at              [longint];
  bit                       rbuf_busy                 [DMA_RBUF_N];
  bit                       merge_reserved            [longint];
  longint                   lookup_plan_cycle;
  mshr_idx_t                lookup_plan_idx;
  bit                       lookup_plan_valid;
  longint                   tag_cycle                 [int];

  longint                   cycle;
  longint                   last_fill_taken;
  bit                       engine_on;
  bit                       generate_on;
  int                       errors;
  int                       alloc_pct;
  int                       victim_pct;
  int                       evict_pct;
  int                       merge_pct;
  int                       notify_pct;
  int                       ctab_pct;
  int                       fill_ready_pct;
  int                       pool_base;
  int                       pool_lines;
  bit                       victim_required;
  int                       fills_done;
  int                       rerr_pulses;
  int                       berr_pulses;
  int                       cover_copy;
  int                       cover_wait_b;
  int                       cover_race_w;
  int                       cover_race_b;
  int                       cover_merge;
  int                       cover_notify_late;
  int                       cover_rerr_fill;
  int                       dma_pct;
  int                       install_pct;
  int                       merge_dma_pct;
  int                       cover_dma_alloc;
  int                       cover_dma_mixed;
  int                       cover_dma_four;
  int                       cover_full_refused;
  int                       cover_install;
  int                       cover_install_ctab;
  int                       cover_install_merged;
  int                       cover_install_buffered;
  logic         [ WB_N-1:0] lb_taken_last;
  logic         [PWL_N-1:0] pwl_taken_last;
  logic         [ WB_N-1:0] lb_taken_prev;
  logic         [PWL_N-1:0] pwl_taken_prev;
  logic         [ WB_N-1:0] lb_filling;
  logic                     mshr_fill_done_valid_next;
  line_t                    free_report_at            [longint];
  logic         [ WB_N-1:0] free_lb_before;
  logic         [PWL_N-1:0] free_pwl_before;
  mshr_idx_t                mshr_fill_done_idx_next;

  // Flush-wait model: entries in use and marked, the B stage, and for every line with a marked
  // write the contents memory may hold once the flush is done (the marked one and any later)
  logic         [PWL_N-1:0] model_used;
  logic         [PWL_N-1:0] model_wait;
  bit                       model_b_valid;
  pwl_idx_t                 model_b_idx;
  line_t                    pwl_line                  [     PWL_N];
  tb_line_t                 pwl_content               [     PWL_N];
  longint                   pwl_order                 [     PWL_N];
  tb_line_t                 flush_allowed             [    line_t] [$];
  flush_state_e             flush_state;
  bit                       flush_on;
  int                       flush_start_pct;
  int                       flush_track_min;
  int                       flush_track_max;
  longint                   flush_track_end;
  longint                   flush_drain_start;
  int                       flushes_done;
  int                       cover_mark_in_use;
  int                       cover_mark_b_race;
  int                       cover_alloc_marked;
  int                       cover_alloc_out_of_range;
  int                       cover_range_edge;
  int                       cover_done_in_use;

  function automatic void fail(string text);
    errors++;
    $error("tb_fel_axi: %s", text);
  endfunction

  function automatic line_t pool_line(int n);
    return make_line(tag_t'(n >> 2), set_t'(n & 3), slice_t'(5));
  endfunction

  function automatic line_state_e state_of(line_t line);
    return line_state.exists(line) ? line_state[line] : LINE_ABSENT;
  endfunction

  function automatic tb_line_t reference_of(line_t line);
    return reference.exists(line) ? reference[line] : initial_line(line);
  endfunction

  function automatic bit line_requested(line_t line);
    foreach (requests[i]) begin
      if (requests[i].line == line || (requests[i].has_victim && requests[i].victim == line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int free_entry();
    int start;
    start = $urandom_range(0, MSHR_N - 1);
    for (int i = 0; i < MSHR_N; i++) begin
      int e;
      e = (start + i) % MSHR_N;
      if (!entries[e].valid && mshr_free[e]) begin
        return e;
      end
    end
    return -1;
  endfunction

  function automatic int free_lb();
    for (int i = 0; i < WB_N; i++) begin
      if (wb_free_lb[i] && !lb_taken_prev[i]) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int free_pwl();
    for (int i = 0; i < PWL_N; i++) begin
      if (wb_free_pwl[i] && !pwl_taken_prev[i]) begin
        return i;
      end
    end
    return -1;
  endfunction

  // A read buffer slot that no DMA target in flight holds, as the DMA read side guarantees
  function automatic int free_rbuf_slot();
    int start;
    start = $urandom_range(0, DMA_RBUF_N - 1);
    for (int i = 0; i < DMA_RBUF_N; i++) begin
      int slot;
      slot = (start + i) % DMA_RBUF_N;
      if (!rbuf_busy[slot]) begin
        return slot;
      end
    end
    return -1;
  endfunction

  function automatic int dma_count(entry_t entry);
    int count;
    count = 0;
    for (int i = 0; i < entry.target_count; i++) begin
      count += int'(entry.target_dma[i]);
    end
    return count;
  endfunction

  // Checks of the previous cycle's lookups against the reference, before its commands apply
  function automatic void check_lookups();
    way_mask_t expect_lock;
    bit        expect_hit;
    int        expect_idx;
    expect_lock = '0;
    expect_hit  = 1'b0;
    expect_idx  = 0;
    for (int e = 0; e < MSHR_N; e++) begin
      // An entry is handed back two cycles after its fill request is taken, when the fill is in P1
      if (mshr_free[e] != (!entries[e].valid
                           || (entries[e].fill_taken && entries[e].release_cycle <= cycle - 1))) begin
        fail($sformatf(
             "entry %0d free=%0d, reference valid=%0d fill taken=%0d",
             e,
             mshr_free[e],
             entries[e].valid,
             entries[e].fill_taken
             ));
      end
      if (entries[e].valid && line_set(entries[e].line) == mshr_lookup_set) begin
        expect_lock[entries[e].way] = 1'b1;
      end
      if (entries[e].valid && entries[e].line == mshr_lookup_line) begin
        expect_hit = 1'b1;
        expect_idx = e;
      end
    end
    if (mshr_way_lock != expect_lock) begin
      fail($sformatf("way lock %h, expected %h", mshr_way_lock, expect_lock));
    end
    if (mshr_lookup_hit != expect_hit || (expect_hit && int'(mshr_lookup_idx) != expect_idx)) begin
      fail($sformatf(
           "lookup of %h: hit=%0d idx=%0d, expected %0d/%0d",
           mshr_lookup_line,
           mshr_lookup_hit,
           mshr_lookup_idx,
           expect_hit,
           expect_idx
           ));
    end
    if (mshr_lookup_hit && mshr_lookup_mergeable) begin
      entry_t entry;
      entry = entries[mshr_lookup_idx];
      if (entry.fill_taken || entry.target_count >= MSHR_TARGETS) begin
        fail($sformatf("entry %0d offered a merge it cannot take", mshr_lookup_idx));
      end
    end
    if (mshr_lookup_hit && !mshr_lookup_mergeable && entries[mshr_lookup_idx].valid
        && entries[mshr_lookup_idx].target_count == MSHR_TARGETS
        && dma_count(
            entries[mshr_lookup_idx]
        ) > 0) begin
      cover_full_refused++;
    end

    // A planned merge goes ahead two cycles after a mergeable lookup
    if (lookup_plan_valid && lookup_plan_cycle == cycle - 1) begin
      longint slot;
      slot = lookup_plan_cycle + 2;
      if (mshr_lookup_hit && mshr_lookup_mergeable && mshr_lookup_idx == lookup_plan_idx) begin
        rsp_target_t target;
        dma_target_t dma;
        int          rbuf_slot;
        target.dst = l1_id_t'($urandom());
        target.tid = tid_t'($urandom());
        dma        = '0;
        rbuf_slot  = free_rbuf_slot();
        if ($urandom_range(0, 99) < merge_dma_pct && rbuf_slot >= 0) begin
          dma.valid            = 1'b1;
          dma.slot             = rbuf_idx_t'(rbuf_slot);
          rbuf_busy[rbuf_slot] = 1'b1;
          // The pipeline drives no reader with a DMA merge, so any value must do
          target               = rsp_target_t'($urandom());
        end
        merge_at[slot]                         = lookup_plan_idx;
        merge_target_at[slot]                  = target;
        merge_dma_at[slot]                     = dma;
        entries[lookup_plan_idx].merge_pending = 1'b1;
      end else begin
        merge_reserved.delete(slot);
      end
      lookup_plan_valid = 1'b0;
    end
  endfunction

  // Previous cycle's commands applied to the reference
  function automatic void apply_commands();
    if (mshr_alloc_valid) begin
      entry_t entry;
      entry.valid = 1'b1;
      entry.line = mshr_alloc.line;
      entry.way = mshr_alloc.way;
      entry.wait_ctab = mshr_alloc.wait_ctab;
      entry.notified = 1'b0;
      entry.notify_cycle = 0;
      entry.target_count = (mshr_alloc.target_valid || mshr_alloc.dma_target.valid) ? 1 : 0;
      entry.targets[0] = mshr_alloc.target;
      entry.target_dma[0] = mshr_alloc.dma_target.valid;
      entry.dma_slot[0] = mshr_alloc.dma_target.slot;
      entry.install = mshr_alloc.install;
      entry.install_buffered = mshr_alloc.install.valid && (wb_lookup_lb_hit || wb_lookup_pwl_hit);
      entry.expected = reference_of(mshr_alloc.line);
      entry.ar_before = u_mem.ar_count_by_id[mshr_alloc_idx];
      entry.error_before = u_mem.error_count_by_id[mshr_alloc_idx];
      entry.from_buffer = victim_cycle.exists(mshr_alloc.line) &&
          cycle - 1 - victim_cycle[mshr_alloc.line] <= 4;
      entry.fill_taken = 1'b0;
      entry.merge_pending = 1'b0;
      entries[mshr_alloc_idx] = entry;
      if (wb_lookup_pwl_hit && !wb_lookup_lb_hit) begin
        cover_wait_b++;
      end
      if (wb_lookup_lb_hit && axi_wvalid && axi_wready && axi_wlast && u_wbuf.w_lb_r == wb_lookup_lb_idx) begin
        cover_race_w++;
      end
      if (wb_lookup_pwl_hit && !wb_lookup_lb_hit && wb_b_done_valid && wb_b_done_idx == wb_lookup_pwl_idx) begin
        cover_race_b++;
      end
    end
    if (mshr_merge_valid) begin
      entry_t entry;
      entry = entries[mshr_merge_idx];
      if (!entry.valid || entry.fill_taken) begin
        fail($sformatf("merge into entry %0d landed after its fill was taken", mshr_merge_idx));
      end
      entry.targets[entry.target_count]    = mshr_merge_target;
      entry.target_dma[entry.target_count] = mshr_merge_dma.valid;
      entry.dma_slot[entry.target_count]   = mshr_merge_dma.slot;
      entry.target_count++;
      entry.merge_pending = 1'b0;
      entries[mshr_merge_idx] = entry;
      cover_merge++;
    end
    if (notify_valid) begin
      entries[notify_idx].notified     = 1'b1;
      entries[notify_idx].notify_cycle = cycle - 1;
    end
    if (mshr_fill_done_valid) begin
      entry_t     entry;
      fill_read_t read;
      int         ar_delta;
      int         error_delta;
      entry       = entries[mshr_fill_done_idx];
      ar_delta    = u_mem.ar_count_by_id[mshr_fill_done_idx] - entry.ar_before;
      error_delta = u_mem.error_count_by_id[mshr_fill_done_idx] - entry.error_before;
      if (ar_delta > 1) begin
        fail($sformatf("entry %0d issued %0d reads for one miss", mshr_fill_done_idx, ar_delta));
      end
      if ((entry.from_buffer || entry.install.valid) && ar_delta != 0) begin
        fail($sformatf(
             "line %h still in a line buffer or installed was read from memory", entry.line));
      end
      // An install's data comes from the DMA write buffer, not from the line store
      if (!entry.install.valid) begin
        if (ar_delta == 0) begin
          cover_copy++;
        end
        read.idx      = mshr_fill_done_idx;
        read.start    = cycle - 1;
        read.expected = entry.expected;
        read.poisoned = error_delta > 0;
        if (read.poisoned) begin
          cover_rerr_fill++;
        end
        fill_reads.push_back(read);
      end
      entries[mshr_fill_done_idx].valid = 1'b0;
      line_state[entry.line]            = LINE_CACHED;
      cached.push_back(entry.line);
      fills_done++;
    end
  endfunction

  // Freed miss lines and write-back wake-ups of the previous cycle
  function automatic void check_free_reports();
    bit    free_expected;
    line_t free_expected_line;
    free_expected      = free_report_at.exists(cycle - 1);
    free_expected_line = free_expected ? free_report_at[cycle-1] : '0;
    if (mshr_free_valid != free_expected || (free_expected && mshr_free_line != free_expected_line)) begin
      fail($sformatf(
           "free report %0d line %h, expected %0d line %h",
           mshr_free_valid,
           mshr_free_line,
           free_expected,
           free_expected_line
           ));
    end
    free_report_at.delete(cycle - 1);
    if (wb_free_pulse != ((|(wb_free_lb & ~free_lb_before)) || (|(wb_free_pwl & ~free_pwl_before)))) begin
      fail($sformatf("write-back free pulse %0d does not match the free masks", wb_free_pulse));
    end
    free_lb_before  = wb_free_lb;
    free_pwl_before = wb_free_pwl;
  endfunction

  // Previous cycle's fill data against the line expected for it
  function automatic void check_fill_data();
    if (fill_reads.size() > 0 && fill_reads[0].start + longint'(BEATS) - 1 >= cycle - 1
        && fill_reads[0].start <= cycle - 1) begin
      int      beat;
      poison_t expect_poison;
      beat = int'(cycle - 1 - fill_reads[0].start);
      expect_poison = fill_reads[0].poisoned ? '1 : fill_reads[0].expected.poison[beat];
      if (fill_rd_poison != expect_poison) begin
        fail($sformatf(
             "fill entry %0d beat %0d poison %b, expected %b",
             fill_reads[0].idx,
             beat,
             fill_rd_poison,
             expect_poison
             ));
      end
      if (!fill_reads[0].poisoned && fill_rd_data != fill_reads[0].expected.data[beat]) begin
        fail($sformatf(
             "fill entry %0d beat %0d data %h, expected %h",
             fill_reads[0].idx,
             beat,
             fill_rd_data,
             fill_reads[0].expected.data[beat]
             ));
      end
      if (beat == BEATS - 1) begin
        void'(fill_reads.pop_front());
      end
    end
  endfunction

  // Previous cycle's fill handshake
  function automatic void check_fill_request();
    if (fill_valid && fill_ready) begin
      entry_t     entry;
      rbuf_mask_t rows;
      int         readers;
      int         dmas;
      entry = entries[fill.idx];
      if (!entry.valid || entry.fill_taken) begin
        fail($sformatf("fill request for entry %0d that is idle or already filled", fill.idx));
      end
      if (fill.line != entry.line || fill.way != entry.way) begin
        fail($sformatf(
             "fill request line %h way %0d, expected %h way %0d",
             fill.line,
             fill.way,
             entry.line,
             entry.way
             ));
      end
      rows    = '0;
      readers = 0;
      dmas    = 0;
      for (int i = 0; i < MSHR_TARGETS; i++) begin
        bit reader;
        reader = i < entry.target_count && !entry.target_dma[i];
        if (fill.target_valid[i] != reader || (reader && fill.target[i] != entry.targets[i])) begin
          fail($sformatf(
               "fill request of entry %0d target %0d differs from the reference", fill.idx, i));
        end
        if (i < entry.target_count && entry.target_dma[i]) begin
          rows[entry.dma_slot[i]] = 1'b1;
          rbuf_busy[entry.dma_slot[i]] = 1'b0;
          dmas++;
        end
        readers += int'(reader);
      end
      if (fill.dma_rows != rows) begin
        fail($sformatf(
             "fill request of entry %0d rows %h, expected %h", fill.idx, fill.dma_rows, rows));
      end
      if (fill.install != entry.install) begin
        fail($sformatf(
             "fill request of entry %0d install %0d/%0d, expected %0d/%0d",
             fill.idx,
             fill.install.valid,
             fill.install.slot,
             entry.install.valid,
             entry.install.slot
             ));
      end
      if (dmas > 0 && readers == 0 && entry.target_dma[0]) begin
        cover_dma_alloc++;
      end
      if (dmas > 0 && readers > 0) begin
        cover_dma_mixed++;
      end
      if (dmas > 1 && entry.target_count == MSHR_TARGETS) begin
        cover_dma_four++;
      end
      if (entry.install.valid) begin
        cover_install++;
        cover_install_ctab += int'(entry.wait_ctab);
        cover_install_merged += int'(readers > 0);
        cover_install_buffered += int'(entry.install_buffered);
      end
      if (entry.wait_ctab && !(entry.notified && entry.notify_cycle < cycle - 1)) begin
        fail($sformatf("fill request of entry %0d before its victim invalidation finished", fill.idx
             ));
      end
      if (entry.merge_pending) begin
        fail($sformatf("fill request of entry %0d with a merge still to land", fill.idx));
      end
      entries[fill.idx].fill_taken = 1'b1;
      entries[fill.idx].release_cycle = cycle + 1;
      free_report_at[cycle] = entry.line;
      fill_done_at[cycle-1+longint'(FILL_TO_P3)] = fill.idx;
      last_fill_taken = cycle - 1;
    end
  endfunction

  // A random missing line from the pool
  function automatic bit pick_absent(output line_t line);
    for (int i = 0; i < 8; i++) begin
      line = pool_line(pool_base + int'($urandom_range(0, pool_lines - 1)));
      if (state_of(line) == LINE_ABSENT && !line_requested(line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Dirty victim: new contents become the reference at once
  function automatic void start_victim(line_t line, int lb, int pwl);
    tb_line_t content;
    content = random_line();
    reference[line]    = content;
    line_state[line]   = LINE_ABSENT;
    victim_cycle[line] = cycle;
    wb_alloc_valid <= 1'b1;
    wb_alloc_lb    <= wb_idx_t'(lb);
    wb_alloc_pwl   <= pwl_idx_t'(pwl);
    wb_alloc_line  <= line;
    pwl_line[pwl]       = line;
    pwl_content[pwl]    = content;
    pwl_order[pwl]      = cycle;
    lb_taken_last[lb]   = 1'b1;
    pwl_taken_last[pwl] = 1'b1;
    lb_filling[lb]      = 1'b1;
    for (int k = 0; k < BEATS; k++) begin
      victim_beat_t beat;
      beat.cycle  = cycle + 1 + longint'(k);
      beat.port   = k;
      beat.lb     = wb_idx_t'(lb);
      beat.data   = content.data[k];
      beat.poison = content.poison[k];
      victim_beats.push_back(beat);
    end
  endfunction

  function automatic bit take_cached(output line_t line);
    int pick;
    if (cached.size() == 0) begin
      return 1'b0;
    end
    pick = $urandom_range(0, cached.size() - 1);
    line = cached[pick];
    if (line_requested(line)) begin
      return 1'b0;
    end
    cached.delete(pick);
    return 1'b1;
  endfunction

  // A miss of a reader, a DMA read, a whole-line DMA write or a write
  function automatic void start_miss(int idx, line_t line);
    mshr_alloc_t alloc;
    int          kind;
    int          rbuf_slot;
    alloc            = '0;
    alloc.line       = line;
    alloc.way        = way_t'($urandom());
    alloc.target.dst = l1_id_t'($urandom());
    alloc.target.tid = tid_t'($urandom());
    alloc.wait_ctab  = $urandom_range(0, 99) < ctab_pct;
    kind             = $urandom_range(0, 99);
    rbuf_slot        = free_rbuf_slot();
    if (kind < install_pct) begin
      alloc.install.valid = 1'b1;
      alloc.install.slot  = wbuf_idx_t'($urandom());
    end else if (kind < install_pct + dma_pct && rbuf_slot >= 0) begin
      alloc.dma_target.valid = 1'b1;
      alloc.dma_target.slot  = rbuf_idx_t'(rbuf_slot);
      rbuf_busy[rbuf_slot]   = 1'b1;
    end else begin
      alloc.target_valid = $urandom_range(0, 99) < 85;
    end
    mshr_alloc_valid <= 1'b1;
    mshr_alloc_idx   <= mshr_idx_t'(idx);
    mshr_alloc       <= alloc;
    line_state[line] = LINE_MISSING;
  endfunction

  // One P3 slot: a fill pass, a planned merge, a miss or an eviction
  function automatic void drive_p3();
    if (fill_done_at.exists(cycle)) begin
      mshr_fill_done_valid <= 1'b1;
      mshr_fill_done_idx   <= fill_done_at[cycle];
      fill_done_at.delete(cycle);
      return;
    end
    if (merge_at.exists(cycle)) begin
      mshr_merge_valid  <= 1'b1;
      mshr_merge_idx    <= merge_at[cycle];
      mshr_merge_target <= merge_target_at[cycle];
      mshr_merge_dma    <= merge_dma_at[cycle];
      merge_at.delete(cycle);
      merge_target_at.delete(cycle);
      merge_dma_at.delete(cycle);
      merge_reserved.delete(cycle);
      return;
    end
    if (merge_reserved.exists(cycle)) begin
      merge_reserved.delete(cycle);
      return;
    end

    // Directed requests first
    if (requests.size() > 0 && requests[0].earliest <= cycle) begin
      int idx;
      int lb;
      int pwl;
      idx = free_entry();
      lb  = free_lb();
      pwl = free_pwl();
      if (idx >= 0 && (!requests[0].has_victim || (lb >= 0 && pwl >= 0))) begin
        request_t request;
        request = requests.pop_front();
        if (request.has_victim) begin
          void'(take_victim_line(request.victim));
          start_victim(request.victim, lb, pwl);
        end
        start_miss(idx, request.line);
        tag_cycle[request.tag] = cycle;
      end
      return;
    end

    if (!generate_on) begin
      return;
    end
    if ($urandom_range(0, 99) < alloc_pct) begin
      int    idx;
      line_t line;
      idx = free_entry();
      if (idx >= 0 && pick_absent(line)) begin
        int    lb;
        int    pwl;
        line_t victim;
        lb  = free_lb();
        pwl = free_pwl();
        if ($urandom_range(0, 99) < victim_pct) begin
          if (lb >= 0 && pwl >= 0 && take_cached(victim)) begin
            start_victim(victim, lb, pwl);
          end else if (victim_required && cached.size() > 0) begin
            return;
          end
        end
        start_miss(idx, line);
      end
    end else if ($urandom_range(0, 99) < evict_pct) begin
      int    lb;
      int    pwl;
      line_t victim;
      lb  = free_lb();
      pwl = free_pwl();
      if (lb >= 0 && pwl >= 0 && take_cached(victim)) begin
        start_victim(victim, lb, pwl);
      end
    end
  endfunction

  function automatic bit take_victim_line(line_t line);
    foreach (cached[i]) begin
      if (cached[i] == line) begin
        cached.delete(i);
        return 1'b1;
      end
    end
    fail($sformatf("directed victim %h is not cached", line));
    return 1'b0;
  endfunction

  function automatic void drive_lookup();
    mshr_lookup_set <= set_t'($urandom_range(0, 3));
    if (generate_on && !lookup_plan_valid && $urandom_range(
            0, 99
        ) < merge_pct && !fill_done_at.exists(
            cycle + 2
        ) && !merge_reserved.exists(
            cycle + 2
        )) begin
      int start;
      start = $urandom_range(0, MSHR_N - 1);
      for (int i = 0; i < MSHR_N; i++) begin
        int e;
        e = (start + i) % MSHR_N;
        if (entries[e].valid && !entries[e].fill_taken && !entries[e].merge_pending
            && entries[e].target_count < MSHR_TARGETS) begin
          mshr_lookup_line <= entries[e].line;
          lookup_plan_valid       = 1'b1;
          lookup_plan_cycle       = cycle;
          lookup_plan_idx         = mshr_idx_t'(e);
          merge_reserved[cycle+2] = 1'b1;
          return;
        end
      end
    end
    if ($urandom_range(0, 1) == 0) begin
      int e;
      e = $urandom_range(0, MSHR_N - 1);
      mshr_lookup_line <= entries[e].valid ? entries[e].line : pool_line(pool_base + e);
    end else begin
      mshr_lookup_line <= pool_line(pool_base + int'($urandom_range(0, pool_lines - 1)));
    end
  endfunction

  function automatic void drive_notify();
    if ($urandom_range(0, 99) < notify_pct) begin
      int start;
      start = $urandom_range(0, MSHR_N - 1);
      for (int i = 0; i < MSHR_N; i++) begin
        int e;
        e = (start + i) % MSHR_N;
        if (entries[e].valid && entries[e].wait_ctab && !entries[e].notified) begin
          notify_valid <= 1'b1;
          notify_idx   <= mshr_idx_t'(e);
          // The entry's line is already in (phase done)
          if (u_mshr.phase_r[e] == 3'd5) begin
            cover_notify_late++;
          end
          return;
        end
      end
    end
  endfunction

  function automatic void drive_victim_beats();
    logic [BEATS-1:0]    valid;
    wb_idx_t [BEATS-1:0] idx;
    data_t [BEATS-1:0]   data;
    poison_t [BEATS-1:0] poison;
    valid  = '0;
    idx    = '0;
    data   = '0;
    poison = '0;
    for (int i = victim_beats.size() - 1; i >= 0; i--) begin
      if (victim_beats[i].cycle == cycle) begin
        victim_beat_t beat;
        beat = victim_beats[i];
        victim_beats.delete(i);
        valid[beat.port]  = 1'b1;
        idx[beat.port]    = beat.lb;
        data[beat.port]   = beat.data;
        poison[beat.port] = beat.poison;
        if (beat.port == BEATS - 1) begin
          lb_filling[beat.lb] = 1'b0;
        end
      end
    end
    victim_valid  <= valid;
    victim_idx    <= idx;
    victim_data   <= data;
    victim_poison <= poison;
  endfunction

  // Flush range by the rule, every line for a whole-slice flush
  function automatic bit model_in_range(line_t line);
    return !flush_range || (line >= flush_base && line <= flush_limit);
  endfunction

  // Entries in use at the mark: the newest write of each line is the one memory must hold
  function automatic void allow_marked(logic [PWL_N-1:0] marked);
    longint newest[line_t];
    for (int p = 0; p < PWL_N; p++) begin
      if (marked[p] && (!newest.exists(pwl_line[p]) || pwl_order[p] > newest[pwl_line[p]])) begin
        newest[pwl_line[p]] = pwl_order[p];
        flush_allowed[pwl_line[p]] = '{pwl_content[p]};
      end
    end
  endfunction

  // Previous cycle's flush-wait bits against the model, then the model's next state
  function automatic void check_flush_model();
    logic [PWL_N-1:0] next_used;
    logic [PWL_N-1:0] next_wait;
    if (u_wbuf.pwl_wait_r != model_wait) begin
      fail($sformatf("flush-wait bits %h, expected %h", u_wbuf.pwl_wait_r, model_wait));
    end
    if (flush_wait != (|model_wait)) begin
      fail($sformatf("flush wait %0d, expected %0d", flush_wait, |model_wait));
    end
    next_used = model_used;
    next_wait = model_wait;
    if (flush_mark) begin
      next_wait = next_wait | model_used;
      allow_marked(model_used);
      if (model_used != '0) begin
        cover_mark_in_use++;
      end
      if (model_b_valid && model_used[model_b_idx]) begin
        cover_mark_b_race++;
      end
    end
    if (model_b_valid) begin
      next_used[model_b_idx] = 1'b0;
      next_wait[model_b_idx] = 1'b0;
    end
    if (wb_alloc_valid) begin
      bit marked;
      marked = flush_track && model_in_range(wb_alloc_line);
      next_used[wb_alloc_pwl] = 1'b1;
      next_wait[wb_alloc_pwl] = marked;
      if (marked) begin
        flush_allowed[wb_alloc_line] = '{pwl_content[wb_alloc_pwl]};
        cover_alloc_marked++;
      end else begin
        if (flush_allowed.exists(wb_alloc_line)) begin
          flush_allowed[wb_alloc_line].push_back(pwl_content[wb_alloc_pwl]);
        end
        if (flush_track) begin
          cover_alloc_out_of_range++;
        end
      end
      if (flush_track && flush_range && (wb_alloc_line == flush_base || wb_alloc_line == flush_limit)) begin
        cover_range_edge++;
      end
    end
    model_used    = next_used;
    model_wait    = next_wait;
    model_b_valid = axi_bvalid && axi_bready;
    model_b_idx   = pwl_idx_t'(axi_bid);
  endfunction

  // Done as the walker sees it: tracking over and no bit left. Every marked write is in memory.
  function automatic void check_flush_done();
    if (flush_state != FLUSH_DRAINING) begin
      return;
    end
    if (!flush_track && !flush_wait) begin
      foreach (flush_allowed[line]) begin
        tb_line_t stored;
        bit       found;
        stored = u_mem.memory.exists(line) ? u_mem.memory[line] : initial_line(line);
        found  = 1'b0;
        for (int i = 0; i < flush_allowed[line].size(); i++) begin
          found = found || stored == flush_allowed[line][i];
        end
        if (!found) begin
          fail($sformatf("flush done with line %h not yet written back", line));
        end
      end
      if (model_used != '0) begin
        cover_done_in_use++;
      end
      flush_allowed.delete();
      flush_state = FLUSH_IDLE;
      flushes_done++;
    end else if (cycle - flush_drain_start > longint'(FLUSH_DRAIN_LIMIT)) begin
      fail("flush wait did not clear after tracking ended");
      flush_allowed.delete();
      flush_state = FLUSH_IDLE;
    end
  endfunction

  // Walker stand-in: a mark pulse with tracking from the same cycle, a random range held until done
  function automatic void drive_flush();
    flush_mark <= 1'b0;
    if (flush_state == FLUSH_IDLE && flush_on && $urandom_range(0, 999) < flush_start_pct) begin
      line_t first;
      line_t second;
      first  = pool_line(pool_base + int'($urandom_range(0, pool_lines - 1)));
      second = pool_line(pool_base + int'($urandom_range(0, pool_lines - 1)));
      flush_range <= $urandom_range(0, 3) != 0;
      flush_base  <= (first < second) ? first : second;
      flush_limit <= (first < second) ? second : first;
      flush_mark  <= 1'b1;
      flush_track <= 1'b1;
      flush_track_end = cycle + longint'($urandom_range(flush_track_min, flush_track_max));
      flush_state     = FLUSH_TRACKING;
    end else if (flush_state == FLUSH_TRACKING && cycle >= flush_track_end) begin
      flush_track <= 1'b0;
      flush_drain_start = cycle;
      flush_state       = FLUSH_DRAINING;
    end
  endfunction

  function automatic void drive_fill_read();
    fill_rd_idx  <= '0;
    fill_rd_beat <= '0;
    foreach (fill_reads[i]) begin
      if (fill_reads[i].start <= cycle && cycle < fill_reads[i].start + longint'(BEATS)) begin
        fill_rd_idx  <= fill_reads[i].idx;
        fill_rd_beat <= beat_t'(cycle - fill_reads[i].start);
      end
    end
    if (mshr_fill_done_valid_next) begin
      fill_rd_idx  <= mshr_fill_done_idx_next;
      fill_rd_beat <= '0;
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n || !engine_on) begin
      mshr_alloc_valid     <= 1'b0;
      mshr_alloc_idx       <= '0;
      mshr_alloc           <= '0;
      mshr_merge_valid     <= 1'b0;
      mshr_merge_idx       <= '0;
      mshr_merge_target    <= '0;
      mshr_merge_dma       <= '0;
      mshr_fill_done_valid <= 1'b0;
      mshr_fill_done_idx   <= '0;
      fill_ready           <= 1'b0;
      fill_rd_idx          <= '0;
      fill_rd_beat         <= '0;
      notify_valid         <= 1'b0;
      notify_idx           <= '0;
      wb_alloc_valid       <= 1'b0;
      wb_alloc_lb          <= '0;
      wb_alloc_pwl         <= '0;
      wb_alloc_line        <= '0;
      victim_valid         <= '0;
      victim_idx           <= '0;
      victim_data          <= '0;
      victim_poison        <= '0;
      mshr_lookup_line     <= '0;
      mshr_lookup_set      <= '0;
      flush_mark           <= 1'b0;
      flush_track          <= 1'b0;
      free_report_at.delete();
      free_lb_before  = '1;
      free_pwl_before = '1;
      model_used      = '0;
      model_wait      = '0;
      model_b_valid   = 1'b0;
      flush_state     = FLUSH_IDLE;
      flush_allowed.delete();
    end else begin
      // Previous cycle
      check_lookups();
      check_free_reports();
      apply_commands();
      check_fill_data();
      check_fill_request();
      check_flush_model();
      check_flush_done();
      if (rerr) begin
        rerr_pulses++;
      end
      if (berr) begin
        berr_pulses++;
      end
      for (int i = 0; i < WB_N; i++) begin
        if (wb_free_lb[i] && lb_filling[i] && !lb_taken_last[i]) begin
          fail($sformatf("line buffer %0d shown free before its victim beats arrived", i));
        end
      end
      if (axi_arvalid === 1'bx || axi_awvalid === 1'bx || axi_wvalid === 1'bx || fill_valid === 1'bx) begin
        fail("unknown valid on an output");
      end

      // This cycle
      lb_taken_prev  = lb_taken_last;
      pwl_taken_prev = pwl_taken_last;
      lb_taken_last  = '0;
      pwl_taken_last = '0;
      mshr_alloc_valid     <= 1'b0;
      mshr_merge_valid     <= 1'b0;
      mshr_fill_done_valid <= 1'b0;
      notify_valid         <= 1'b0;
      wb_alloc_valid       <= 1'b0;
      mshr_fill_done_valid_next = fill_done_at.exists(cycle);
      mshr_fill_done_idx_next   = fill_done_at.exists(cycle) ? fill_done_at[cycle] : '0;
      drive_p3();
      drive_fill_read();
      drive_victim_beats();
      drive_notify();
      drive_lookup();
      drive_flush();
      fill_ready <= (cycle - last_fill_taken >= longint'(BEATS)) && ($urandom_range(
          0, 99
      ) < fill_ready_pct);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic bit drained();
    for (int e = 0; e < MSHR_N; e++) begin
      if (entries[e].valid) begin
        return 1'b0;
      end
    end
    return requests.size() == 0 && fill_reads.size() == 0 && victim_beats.size() == 0
        && wb_free_lb == '1 && wb_free_pwl == '1 && flush_state == FLUSH_IDLE && u_mem.busy() == 0;
  endfunction

  task automatic drain(string phase);
    int waited;
    generate_on = 1'b0;
    flush_on    = 1'b0;
    waited      = 0;
    while (!drained() && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    if (!drained()) begin
      fail($sformatf("%s: traffic did not drain", phase));
    end
    if (mshr_free != '1 || wb_free_lb != '1 || wb_free_pwl != '1 || flush_wait) begin
      fail($sformatf("%s: free masks not full after the drain", phase));
    end
  endtask

  // Every written-back line must now be in memory with its poison
  task automatic check_memory(string phase);
    int checked;
    checked = 0;
    foreach (reference[line]) begin
      tb_line_t stored;
      stored = u_mem.memory.exists(line) ? u_mem.memory[line] : initial_line(line);
      for (int b = 0; b < BEATS; b++) begin
        if (stored.data[b] != reference[line].data[b] || stored.poison[b] != reference[line].poison[b]) begin
          fail($sformatf("%s: memory line %h beat %0d differs from the reference", phase, line, b));
        end
      end
      checked++;
    end
    $display("tb_fel_axi: %s: %0d lines in memory match the reference", phase, checked);
  endtask

  task automatic check_error_counts(string phase, int rerr_base, int model_rerr_base, int berr_base,
                                    int model_berr_base);
    if (rerr_pulses - rerr_base != u_mem.r_error_total - model_rerr_base) begin
      fail($sformatf(
           "%s: %0d read error pulses, memory answered %0d bursts with an error",
           phase,
           rerr_pulses - rerr_base,
           u_mem.r_error_total - model_rerr_base
           ));
    end
    if (berr_pulses - berr_base != u_mem.b_error_total - model_berr_base) begin
      fail($sformatf(
           "%s: %0d write error pulses, memory answered %0d with an error",
           phase,
           berr_pulses - berr_base,
           u_mem.b_error_total - model_berr_base
           ));
    end
  endtask

  task automatic set_memory(int ready_pct, int r_min, int r_max, int b_min, int b_max, int r_error,
                            int b_error, int r_gap);
    u_mem.ar_ready_pct  = ready_pct;
    u_mem.aw_ready_pct  = ready_pct;
    u_mem.w_ready_pct   = ready_pct;
    u_mem.r_latency_min = r_min;
    u_mem.r_latency_max = r_max;
    u_mem.b_latency_min = b_min;
    u_mem.b_latency_max = b_max;
    u_mem.r_error_pct   = r_error;
    u_mem.b_error_pct   = b_error;
    u_mem.r_gap_pct     = r_gap;
  endtask

  task automatic run_random(string phase, int cycles);
    int rerr_base;
    int berr_base;
    int model_rerr_base;
    int model_berr_base;
    rerr_base       = rerr_pulses;
    berr_base       = berr_pulses;
    model_rerr_base = u_mem.r_error_total;
    model_berr_base = u_mem.b_error_total;
    generate_on     = 1'b1;
    wait_cycles(cycles);
    drain(phase);
    check_error_counts(phase, rerr_base, model_rerr_base, berr_base, model_berr_base);
    check_memory(phase);
  endtask

  // Victim of line L, then a miss to L a given number of cycles later
  task automatic run_gap(int gap, int base);
    line_t    target_line;
    line_t    other_line;
    request_t request;
    target_line        = pool_line(base);
    other_line         = pool_line(base + 4);
    request.line       = target_line;
    request.has_victim = 1'b0;
    request.victim     = '0;
    request.earliest   = cycle;
    request.tag        = 0;
    requests.push_back(request);
    while (state_of(
        target_line
    ) != LINE_CACHED) begin
      @(posedge clk);
    end
    tag_cycle.delete(1);
    request.line       = other_line;
    request.has_victim = 1'b1;
    request.victim     = target_line;
    request.earliest   = cycle + 1;
    request.tag        = 1;
    requests.push_back(request);
    while (!tag_cycle.exists(
        1
    )) begin
      @(posedge clk);
    end
    request.line       = target_line;
    request.has_victim = 1'b0;
    request.earliest   = tag_cycle[1] + longint'(gap);
    request.tag        = 2;
    requests.push_back(request);
    while (state_of(
        target_line
    ) != LINE_CACHED || state_of(
        other_line
    ) != LINE_CACHED) begin
      @(posedge clk);
    end
  endtask

  task automatic run_sweep(string phase, int b_latency, int base);
    set_memory(100, 20, 20, b_latency, b_latency, 0, 0, 0);
    for (int gap = 1; gap <= 48; gap++) begin
      run_gap(gap, base + 8 * gap);
    end
    drain(phase);
    check_memory(phase);
  endtask

  // Dirty victim on every miss, memory answering 80 cycles after AR. With bursts returned whole the
  // tracker must keep up with one line every four cycles; with random interleaving the figure is
  // printed.
  task automatic run_throughput(bit in_order);
    longint start_cycle;
    int     start_fills;
    int     lines;
    set_memory(100, 80, 80, 20, 20, 0, 0, 0);
    u_mem.r_in_order = in_order;
    pool_base        = 4096;
    pool_lines       = 4096;
    alloc_pct        = 100;
    victim_pct       = 100;
    evict_pct        = 0;
    merge_pct        = 0;
    dma_pct          = 0;
    install_pct      = 0;
    ctab_pct         = 0;
    notify_pct       = 100;
    fill_ready_pct   = 100;
    victim_required  = 1'b1;
    generate_on      = 1'b1;
    flush_on         = 1'b1;
    flush_start_pct  = 20;
    flush_track_min  = 100;
    flush_track_max  = 600;
    wait_cycles(1000);
    start_cycle = cycle;
    start_fills = fills_done;
    wait_cycles(4000);
    lines = fills_done - start_fills;
    $display(
        "MEASURED miss throughput, dirty victims, 80-cycle memory, %0s bursts: %0d lines in %0d cycles (%.3f a cycle)",
        in_order ? "whole" : "interleaved", lines, cycle - start_cycle,
        real'(lines) / real'(cycle - start_cycle));
    if (in_order && lines < int'(cycle - start_cycle) / BEATS - 2) begin
      fail("miss throughput below one line every four cycles");
    end
    drain("throughput");
    check_memory("throughput");
    victim_required  = 1'b0;
    u_mem.r_in_order = 1'b0;
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    wait_cycles(cycles);
    #1;
    rst_n = 1'b1;
  endtask

  // Reset in mid-traffic: the slice forgets everything, memory keeps what it has
  task automatic run_reset_in_traffic();
    set_memory(70, 5, 120, 1, 80, 5, 5, 20);
    generate_on = 1'b1;
    wait_cycles(2000);
    generate_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    if (axi_arvalid || axi_awvalid || axi_wvalid || fill_valid || axi_rready || axi_bready) begin
      fail("outputs active in the first cycle of reset");
    end
    for (int e = 0; e < MSHR_N; e++) begin
      entries[e].valid = 1'b0;
    end
    requests.delete();
    fill_reads.delete();
    victim_beats.delete();
    fill_done_at.delete();
    merge_at.delete();
    merge_target_at.delete();
    merge_dma_at.delete();
    merge_reserved.delete();
    foreach (rbuf_busy[i]) begin
      rbuf_busy[i] = 1'b0;
    end
    lookup_plan_valid = 1'b0;
    cached.delete();
    line_state.delete();
    lb_filling = '0;
    foreach (reference[line]) begin
      reference[line] = u_mem.memory.exists(line) ? u_mem.memory[line] : initial_line(line);
    end
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (mshr_free != '1 || wb_free_lb != '1 || wb_free_pwl != '1 || flush_wait || axi_arvalid || axi_awvalid
        || axi_wvalid || fill_valid) begin
      fail("state left over after reset");
    end
    run_random("after reset", 3000);
  endtask

  initial begin
    errors                   = 0;
    cycle                    = 0;
    last_fill_taken          = -100;
    engine_on                = 1'b0;
    generate_on              = 1'b0;
    lookup_plan_valid        = 1'b0;
    lb_taken_last            = '0;
    pwl_taken_last           = '0;
    lb_filling               = '0;
    fills_done               = 0;
    rerr_pulses              = 0;
    berr_pulses              = 0;
    cover_copy               = 0;
    cover_wait_b             = 0;
    cover_race_w             = 0;
    cover_race_b             = 0;
    cover_merge              = 0;
    cover_notify_late        = 0;
    cover_rerr_fill          = 0;
    cover_dma_alloc          = 0;
    cover_dma_mixed          = 0;
    cover_dma_four           = 0;
    cover_full_refused       = 0;
    cover_install            = 0;
    cover_install_ctab       = 0;
    cover_install_merged     = 0;
    cover_install_buffered   = 0;
    dma_pct                  = 15;
    install_pct              = 10;
    merge_dma_pct            = 40;
    pool_base                = 0;
    pool_lines               = POOL_LINES;
    alloc_pct                = 50;
    victim_pct               = 60;
    evict_pct                = 20;
    merge_pct                = 40;
    notify_pct               = 15;
    ctab_pct                 = 30;
    fill_ready_pct           = 70;
    victim_required          = 1'b0;
    flush_range              = 1'b0;
    flush_base               = '0;
    flush_limit              = '0;
    flush_on                 = 1'b0;
    flush_start_pct          = 0;
    flush_track_min          = 0;
    flush_track_max          = 0;
    flushes_done             = 0;
    cover_mark_in_use        = 0;
    cover_mark_b_race        = 0;
    cover_alloc_marked       = 0;
    cover_alloc_out_of_range = 0;
    cover_range_edge         = 0;
    cover_done_in_use        = 0;
    for (int e = 0; e < MSHR_N; e++) begin
      entries[e].valid = 1'b0;
    end
    foreach (rbuf_busy[i]) begin
      rbuf_busy[i] = 1'b0;
    end

    apply_reset(5);
    engine_on = 1'b1;

    // Victim then miss at every gap, B early and late
    run_sweep("sweep, short B", 6, 2048);
    run_sweep("sweep, long B", 60, 2560);

    // Random traffic with backpressure and errors
    set_memory(70, 5, 120, 1, 80, 5, 5, 20);
    flush_on        = 1'b1;
    flush_start_pct = 4;
    flush_track_min = 10;
    flush_track_max = 800;
    run_random("random", 30000);

    // Ordered, slow and fast memory
    set_memory(100, 1, 4, 1, 4, 0, 0, 0);
    run_random("fast memory", 5000);
    set_memory(40, 150, 200, 100, 200, 10, 10, 50);
    flush_on = 1'b1;
    run_random("slow memory", 10000);

    // DMA reads and installs dense, merges frequent, so entries fill up to four targets
    set_memory(70, 40, 160, 1, 80, 0, 0, 20);
    dma_pct       = 35;
    install_pct   = 25;
    merge_pct     = 90;
    merge_dma_pct = 50;
    run_random("DMA", 10000);
    dma_pct       = 15;
    install_pct   = 10;
    merge_pct     = 40;
    merge_dma_pct = 40;

    run_reset_in_traffic();

    run_throughput(1'b1);
    run_throughput(1'b0);

    // Every case must have been exercised
    $display("tb_fel_axi: copies %0d, waits for B %0d, last-W races %0d, B races %0d, merges %0d",
             cover_copy, cover_wait_b, cover_race_w, cover_race_b, cover_merge);
    $display(
        "tb_fel_axi: late notifies %0d, poisoned fills %0d, interleaved beats %0d, B out of order %0d",
        cover_notify_late, cover_rerr_fill, u_mem.interleaved_beats, u_mem.out_of_order_b);
    $display(
        "tb_fel_axi: flushes %0d, marked at start %0d (B race %0d), allocations marked %0d, unmarked while tracking %0d, at a range edge %0d, done with entries in use %0d",
        flushes_done, cover_mark_in_use, cover_mark_b_race, cover_alloc_marked,
        cover_alloc_out_of_range, cover_range_edge, cover_done_in_use);
    if (flushes_done == 0 || cover_mark_in_use == 0 || cover_mark_b_race == 0 || cover_alloc_marked == 0
        || cover_alloc_out_of_range == 0 || cover_range_edge == 0 || cover_done_in_use == 0) begin
      fail("a required flush case was not exercised");
    end
    if (cover_copy == 0 || cover_wait_b == 0 || cover_race_w == 0 || cover_race_b == 0 || cover_merge == 0
        || cover_notify_late == 0 || cover_rerr_fill == 0 || u_mem.interleaved_beats == 0
        || u_mem.out_of_order_b == 0 || u_mem.b_error_total == 0) begin
      fail("a required case was not exercised");
    end
    $display(
        "tb_fel_axi: DMA-only fills %0d, mixed %0d, four targets with DMA %0d, full entries refused %0d",
        cover_dma_alloc, cover_dma_mixed, cover_dma_four, cover_full_refused);
    $display(
        "tb_fel_axi: installs %0d, after a victim invalidation %0d, with readers %0d, line still buffered %0d",
        cover_install, cover_install_ctab, cover_install_merged, cover_install_buffered);
    if (cover_dma_alloc == 0 || cover_dma_mixed == 0 || cover_dma_four == 0 || cover_full_refused == 0
        || cover_install == 0 || cover_install_ctab == 0 || cover_install_merged == 0
        || cover_install_buffered == 0) begin
      fail("a required DMA case was not exercised");
    end
    if (u_mem.violations != 0) begin
      fail($sformatf("%0d AXI protocol violations", u_mem.violations));
    end

    if (errors == 0) begin
      $display("TEST PASSED axi");
    end else begin
      $display("TEST FAILED axi (%0d errors)", errors);
      $error("tb_fel_axi: failed");
    end
    $finish;
  end

  // Handshake trace with +trace
  bit trace_on;

  initial trace_on = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (axi_arvalid && axi_arready)
        $display("%0d AR id=%0d line=%h", cycle, axi_arid, axi_araddr[ADDR_W-1:OFFSET_W]);
      if (axi_rvalid && axi_rready)
        $display("%0d R id=%0d resp=%0d last=%0d", cycle, axi_rid, axi_rresp, axi_rlast);
      if (axi_awvalid && axi_awready)
        $display("%0d AW id=%0d line=%h", cycle, axi_awid, axi_awaddr[ADDR_W-1:OFFSET_W]);
      if (axi_wvalid && axi_wready) $display("%0d W last=%0d", cycle, axi_wlast);
      if (axi_bvalid && axi_bready) $display("%0d B id=%0d resp=%0d", cycle, axi_bid, axi_bresp);
      if (mshr_alloc_valid)
        $display("%0d alloc %0d line=%h", cycle, mshr_alloc_idx, mshr_alloc.line);
      if (wb_alloc_valid)
        $display(
            "%0d victim lb=%0d pwl=%0d line=%h", cycle, wb_alloc_lb, wb_alloc_pwl, wb_alloc_line
        );
      if (mshr_merge_valid) $display("%0d merge %0d", cycle, mshr_merge_idx);
      if (fill_valid && fill_ready) $display("%0d fill %0d", cycle, fill.idx);
      if (mshr_fill_done_valid) $display("%0d fill done %0d", cycle, mshr_fill_done_idx);
    end
  end

  initial begin
    #50_000_000;
    $display("TEST FAILED axi (timeout)");
    $error("tb_fel_axi: timeout");
    $finish;
  end

endmodule
