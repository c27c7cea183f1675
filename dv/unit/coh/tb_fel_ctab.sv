// Unit testbench of the coherence table alone: four decrement sources a cycle against a count model
module tb_fel_ctab;
  import fel_pkg::*;

  localparam int unsigned CLOCK_HALF = 5;
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned PRESENT = 5;

  logic                        clk;
  logic                        rst_n;
  logic       [     CNT_W-1:0] l1_present;
  logic       [    CTAB_N-1:0] ctab_free;
  logic                        open_valid;
  ctab_idx_t                   open_idx;
  ctab_open_t                  open_entry;
  line_t                       lookup_line;
  set_t                        lookup_set;
  logic                        lookup_hit;
  ctab_idx_t                   lookup_idx;
  tx_type_e                    lookup_type;
  way_mask_t                   way_lock;
  line_t                       sink_line;
  logic                        sink_hit;
  ctab_idx_t                   sink_idx;
  tx_type_e                    sink_type;
  logic                        ack_valid;
  ctab_idx_t                   ack_idx;
  l1_id_t                      ack_src;
  logic                        sink_dec_valid;
  ctab_idx_t                   sink_dec_idx;
  logic                        full_dec_valid;
  ctab_idx_t                   full_dec_idx;
  logic                        pipe_dec_valid;
  ctab_idx_t                   pipe_dec_idx;
  logic       [    CTAB_N-1:0] entry_valid;
  ctab_open_t [    CTAB_N-1:0] entry;
  logic                        opened_valid;
  ctab_idx_t                   opened_idx;
  logic                        cpl_valid;
  held_rsp_t                   cpl;
  logic                        cpl_ready;
  logic                        notify_valid;
  mshr_idx_t                   notify_idx;
  logic                        dma_b_valid;
  wbuf_idx_t                   dma_b_slot;
  logic                        free_valid;
  line_t                       free_line;
  logic                        free_full;
  logic                        full_open_flag;
  line_t                       full_line;
  logic                        full_queued;
  epoch_t                      epoch;
  logic                        idle;
  logic       [CTAB_ERR_W-1:0] proto_err_count;

  fel_ctab u_ctab (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_value_valid      (1'b0),
      .i_value            ('0),
      .i_l1_present       (l1_present),
      .o_free             (ctab_free),
      .i_open_valid       (open_valid),
      .i_open_idx         (open_idx),
      .i_open             (open_entry),
      .i_lookup_line      (lookup_line),
      .i_lookup_set       (lookup_set),
      .o_lookup_hit       (lookup_hit),
      .o_lookup_idx       (lookup_idx),
      .o_lookup_type      (lookup_type),
      .o_way_lock         (way_lock),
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
      .i_pipe_dec_valid   (pipe_dec_valid),
      .i_pipe_dec_idx     (pipe_dec_idx),
      .o_entry_valid      (entry_valid),
      .o_entry            (entry),
      .o_opened_valid     (opened_valid),
      .o_opened_idx       (opened_idx),
      .o_cpl_valid        (cpl_valid),
      .o_cpl              (cpl),
      .i_cpl_ready        (cpl_ready),
      .o_mshr_notify_valid(notify_valid),
      .o_mshr_notify_idx  (notify_idx),
      .o_dma_b_valid      (dma_b_valid),
      .o_dma_b_slot       (dma_b_slot),
      .o_free_valid       (free_valid),
      .o_free_line        (free_line),
      .o_free_full        (free_full),
      .o_full_open        (full_open_flag),
      .o_full_line        (full_line),
      .i_full_queued      (full_queued),
      .o_epoch            (epoch),
      .o_idle             (idle),
      .o_proto_err_count  (proto_err_count)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  // Count model
  bit         m_valid            [CTAB_N];
  bit         m_done             [CTAB_N];
  int         m_closed_at        [CTAB_N];
  bit         m_cpl_taken        [CTAB_N];
  int         m_count            [CTAB_N];
  tx_type_e   m_type             [CTAB_N];
  line_t      m_line             [CTAB_N];
  held_rsp_t  m_rsp              [CTAB_N];
  bit         m_notify           [CTAB_N];
  dma_wslot_t m_dma_b            [CTAB_N];
  bit         m_multi_dec        [CTAB_N];
  int         m_expected_errors;
  int         m_seen_errors;
  int         m_errors_last;
  int         m_serial;
  int         errors;
  int         checks;
  int         closes;
  int         order_choices;
  int         multi_dec_cycles;
  int         four_source_cycles;
  int         multi_error_cycles;
  int         m_full_drain;
  int         full_waits;
  int         dma_b_retired;
  int         dma_b_unready;
  int         dma_b_multi_dec;
  bit         prev_cpl_hold;
  int         prev_cpl_entry;
  bit         active;

  function automatic void fail(string what);
    errors++;
    $error("%s", what);
    if (errors > 30) begin
      $display("TEST FAILED ctab (stopped after %0d errors)", errors);
      $finish;
    end
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic bit source_ok(int k, int source);
    if (!m_valid[k]) return 1'b0;
    case (source)
      0: return m_type[k] == TX_UPDATE;
      1: return m_type[k] == TX_INVAL || m_type[k] == TX_BCAST_INVAL;
      2: return m_type[k] == TX_FULL_INVAL;
      default: return m_type[k] == TX_INVAL || m_type[k] == TX_BCAST_INVAL;
    endcase
  endfunction

  function automatic int entry_of_line(line_t line);
    for (int k = 0; k < CTAB_N; k++) begin
      if (m_valid[k] && m_line[k] == line) return k;
    end
    return -1;
  endfunction

  function automatic int entry_of_rsp(held_rsp_t rsp);
    for (int k = 0; k < CTAB_N; k++) begin
      if (m_valid[k] && m_rsp[k].valid && m_rsp[k] == rsp) return k;
    end
    return -1;
  endfunction

  // A target index for a decrement source: mostly a matching open entry
  function automatic ctab_idx_t pick_target(int source);
    int options[$];
    for (int k = 0; k < CTAB_N; k++) begin
      if (source_ok(k, source) && !m_done[k]) options.push_back(k);
    end
    if (options.size() == 0 || chance(4)) return ctab_idx_t'($urandom);
    return ctab_idx_t'(options[$urandom_range(options.size()-1)]);
  endfunction

  // Checks and model update, in the middle of the cycle
  task automatic observe();
    int sum[CTAB_N];
    int sources;
    int errors_now;
    int k;
    logic [CTAB_N-1:0] visible;
    bit dec_valid[4];
    ctab_idx_t dec_idx[4];

    if (!rst_n) return;
    checks++;
    for (int e = 0; e < CTAB_N; e++) visible[e] = m_valid[e] && !m_done[e];
    if (entry_valid !== visible)
      fail($sformatf("entry valid %h, expected %h", entry_valid, visible));
    for (int e = 0; e < CTAB_N; e++) begin
      if (m_valid[e] && entry[e].count !== count_t'(m_count[e])) begin
        fail($sformatf("entry %0d count %0d, expected %0d", e, entry[e].count, m_count[e]));
      end
      if (ctab_free[e] !== !m_valid[e]) fail($sformatf("free bit %0d", e));
    end
    // The table reports a cycle's errors one cycle later, all at once
    if (int'(proto_err_count) != m_errors_last) begin
      fail(
          $sformatf(
          "%0d protocol errors reported, %0d found the cycle before", proto_err_count, m_errors_last
          ));
    end
    m_seen_errors += int'(proto_err_count);

    // Retirement: the entry that closed first goes first
    k = -1;
    if (cpl_valid) begin
      k = entry_of_rsp(cpl);
      if (k < 0 || !m_done[k]) fail($sformatf("completion %p of an entry still counting", cpl));
    end
    if (free_valid) begin
      k = entry_of_line(free_line);
      if (k < 0 || !m_done[k]) begin
        fail($sformatf("free of line %h, entry %0d not closed", free_line, k));
      end else if (m_rsp[k].valid && !(cpl_valid && cpl_ready && entry_of_rsp(cpl) == k)) begin
        fail($sformatf("entry %0d freed without its completion", k));
      end else if (m_notify[k] != notify_valid) begin
        fail($sformatf("entry %0d freed with notify %0d", k, notify_valid));
      end else if (dma_b_valid !== m_dma_b[k].valid ||
                   (m_dma_b[k].valid && dma_b_slot !== m_dma_b[k].slot)) begin
        fail($sformatf(
             "entry %0d freed with DMA B %0d slot %0d, expected %0d slot %0d",
             k,
             dma_b_valid,
             dma_b_slot,
             m_dma_b[k].valid,
             m_dma_b[k].slot
             ));
      end else if (m_dma_b[k].valid) begin
        dma_b_retired++;
        if (!cpl_ready) dma_b_unready++;
        if (m_multi_dec[k]) dma_b_multi_dec++;
      end
    end
    if (dma_b_valid && !free_valid) fail("DMA B sent with no entry retiring");
    if (dma_b_valid && cpl_valid) fail("DMA B and a completion in one cycle");
    if (k >= 0 && m_done[k] && !prev_cpl_hold) begin
      for (int e = 0; e < CTAB_N; e++) begin
        if (m_valid[e] && m_done[e] && m_closed_at[e] < m_closed_at[k] &&
            !(m_type[e] == TX_FULL_INVAL && full_queued)) begin
          fail($sformatf("entry %0d retired ahead of entry %0d, which closed earlier", k, e));
        end
        if (e != k && m_valid[e] && m_done[e] && m_closed_at[e] > m_closed_at[k]) order_choices++;
      end
    end
    if (free_valid && k >= 0 && m_type[k] == TX_FULL_INVAL && full_queued)
      fail($sformatf("FULL_INVAL entry %0d retired with a plain cleanup of its line queued", k));
    for (int e = 0; e < CTAB_N; e++) begin
      if (m_valid[e] && m_type[e] == TX_FULL_INVAL) begin
        if (full_line !== m_line[e])
          fail($sformatf("FULL_INVAL line %h, expected %h", full_line, m_line[e]));
        if (m_done[e] && full_queued) full_waits++;
      end
    end
    if (prev_cpl_hold && (!cpl_valid || k != prev_cpl_entry)) fail("completion not held");
    prev_cpl_hold = cpl_valid && !cpl_ready;
    prev_cpl_entry = k;

    // Decrements from the four sources
    dec_valid[0] = ack_valid;
    dec_idx[0] = ack_idx;
    dec_valid[1] = sink_dec_valid;
    dec_idx[1] = sink_dec_idx;
    dec_valid[2] = full_dec_valid;
    dec_idx[2] = full_dec_idx;
    dec_valid[3] = pipe_dec_valid;
    dec_idx[3] = pipe_dec_idx;
    errors_now = 0;
    sources = 0;
    for (int e = 0; e < CTAB_N; e++) begin
      sum[e] = 0;
    end
    for (int s = 0; s < 4; s++) begin
      if (dec_valid[s]) begin
        sources++;
        if (source_ok(int'(dec_idx[s]), s)) begin
          sum[dec_idx[s]]++;
        end else begin
          errors_now++;
        end
      end
    end
    if (sources == 4) four_source_cycles++;
    for (int e = 0; e < CTAB_N; e++) begin
      if (sum[e] > 1) multi_dec_cycles++;
      if (sum[e] > 1 && m_count[e] > 0) m_multi_dec[e] = 1'b1;
      if (sum[e] > m_count[e]) begin
        errors_now += sum[e] - m_count[e];
        sum[e] = m_count[e];
      end
      if (sum[e] > 0) begin
        m_count[e] -= sum[e];
        if (m_count[e] == 0 && !m_done[e]) begin
          m_done[e]      = 1'b1;
          m_closed_at[e] = checks;
          closes++;
        end
      end
    end
    if (errors_now > 1) multi_error_cycles++;
    m_expected_errors += errors_now;
    m_errors_last = errors_now;

    // Retired entry frees after this cycle
    if (free_valid && k >= 0) begin
      m_valid[k] = 1'b0;
      m_done[k]  = 1'b0;
    end

    // Open
    if (open_valid) begin
      m_valid[open_idx] = 1'b1;
      m_done[open_idx] = 1'b0;
      m_type[open_idx] = open_entry.type_;
      m_line[open_idx] = open_entry.line;
      m_rsp[open_idx] = open_entry.rsp;
      m_notify[open_idx] = open_entry.notify_mshr;
      m_dma_b[open_idx] = open_entry.dma_b;
      m_multi_dec[open_idx] = 1'b0;
      m_count[open_idx] = (open_entry.type_ == TX_FULL_INVAL) ? PRESENT : int'(open_entry.count);
      if (open_entry.type_ == TX_FULL_INVAL) m_full_drain = $urandom_range(12);
    end
  endtask

  // Inputs of the next cycle
  task automatic drive();
    int         free_list [$];
    ctab_open_t item;
    bit         full_busy;
    line_t      line;

    open_valid = 1'b0;
    full_busy  = 1'b0;
    for (int e = 0; e < CTAB_N; e++) begin
      if (!m_valid[e]) free_list.push_back(e);
      if (m_valid[e] && m_type[e] == TX_FULL_INVAL) full_busy = 1'b1;
    end
    if (active && free_list.size() != 0 && chance(40)) begin
      item = '0;
      item.type_ = tx_type_e'($urandom_range(3));
      if (item.type_ == TX_FULL_INVAL && full_busy) item.type_ = TX_BCAST_INVAL;
      do begin
        line = line_t'($urandom_range(63));
      end while (entry_of_line(
          line
      ) >= 0);
      item.line = line;
      item.way = way_t'($urandom);
      item.ptr_n = 3'($urandom_range(PTR_N - 1) + 1);
      item.count = (item.type_ == TX_UPDATE || item.type_ == TX_INVAL) ? count_t'(item.ptr_n) :
          count_t'($urandom_range(5) + 1);
      item.rsp.valid = chance(60);
      m_serial++;
      item.rsp.value = 64'(m_serial);
      item.rsp.tid = tid_t'($urandom);
      item.notify_mshr = chance(40);
      item.mshr = mshr_idx_t'($urandom);
      // A DMA write's invalidation holds its B and nothing else
      if ((item.type_ == TX_INVAL || item.type_ == TX_BCAST_INVAL) && chance(30)) begin
        item.rsp = '0;
        item.notify_mshr = 1'b0;
        item.dma_b.valid = 1'b1;
        item.dma_b.slot = wbuf_idx_t'($urandom);
      end
      open_valid = 1'b1;
      open_idx   = ctab_idx_t'(free_list[$urandom_range(free_list.size()-1)]);
      open_entry = item;
    end

    ack_valid = active && chance(50);
    ack_idx = pick_target(0);
    ack_src = l1_id_t'($urandom);
    sink_dec_valid = active && chance(40);
    sink_dec_idx = pick_target(1);
    full_dec_valid = active && !sink_dec_valid && chance(40);
    full_dec_idx = pick_target(2);
    pipe_dec_valid = active && chance(40);
    pipe_dec_idx = chance(40) ? sink_dec_idx : pick_target(3);
    // The sink never drives both of its outputs, but the table takes all four
    if (chance(10)) begin
      full_dec_valid = active;
      sink_dec_valid = active;
    end
    cpl_ready   = chance(70);

    // Cleanups of the FULL_INVAL line queued before it opened drain and are never refilled
    full_queued = m_full_drain > 0;
    if (m_full_drain > 0) m_full_drain--;

    lookup_line = line_t'($urandom_range(63));
    lookup_set  = set_t'($urandom);
    sink_line   = line_t'($urandom_range(63));
  endtask

  initial begin
    forever begin
      @(negedge clk);
      observe();
      @(posedge clk);
      #1;
      drive();
    end
  end

  initial begin
    errors = 0;
    checks = 0;
    closes = 0;
    order_choices = 0;
    multi_dec_cycles = 0;
    four_source_cycles = 0;
    multi_error_cycles = 0;
    m_expected_errors = 0;
    m_seen_errors = 0;
    m_errors_last = 0;
    m_serial = 0;
    prev_cpl_hold = 1'b0;
    prev_cpl_entry = -1;
    m_full_drain = 0;
    full_waits = 0;
    dma_b_retired = 0;
    dma_b_unready = 0;
    dma_b_multi_dec = 0;
    full_queued = 1'b0;
    active = 1'b0;
    l1_present = CNT_W'(PRESENT);
    for (int e = 0; e < CTAB_N; e++) begin
      m_valid[e] = 1'b0;
      m_done[e]  = 1'b0;
      m_count[e] = 0;
    end
    rst_n = 1'b0;
    open_valid = 1'b0;
    ack_valid = 1'b0;
    sink_dec_valid = 1'b0;
    full_dec_valid = 1'b0;
    pipe_dec_valid = 1'b0;
    cpl_ready = 1'b0;
    repeat (4) @(posedge clk);
    #2;
    rst_n  = 1'b1;
    active = 1'b1;
    repeat (CYCLES) @(posedge clk);
    active = 1'b0;
    repeat (200) @(posedge clk);
    #2;
    for (int e = 0; e < CTAB_N; e++) begin
      // Entries left counting are opened with answers the test no longer sends
      if (m_valid[e] && m_done[e]) fail($sformatf("entry %0d closed but never retired", e));
    end
    if (m_seen_errors != m_expected_errors) begin
      fail($sformatf("%0d protocol errors reported, %0d expected", m_seen_errors, m_expected_errors
           ));
    end
    if (full_waits == 0) fail("no closed FULL_INVAL ever waited for queued cleanups");
    if (order_choices == 0) fail("no entry retired while a later-closed entry waited");
    $display(
        "ctab: %0d DMA B retirements, %0d with the formatter not ready, %0d closed by two decrements in a cycle",
        dma_b_retired, dma_b_unready, dma_b_multi_dec);
    if (dma_b_retired == 0 || dma_b_unready == 0 || dma_b_multi_dec == 0) begin
      fail(
          "no DMA B retired, none with the formatter not ready, or none under crossing decrements");
    end
    if (four_source_cycles == 0 || multi_dec_cycles == 0 || multi_error_cycles == 0) begin
      fail("four sources, two decrements of one entry or two errors never met in one cycle");
    end
    $display(
        "ctab: %0d closes, %0d protocol errors, %0d cycles with four sources, %0d with two decrements of one entry",
        closes, m_seen_errors, four_source_cycles, multi_dec_cycles);
    if (errors == 0) $display("TEST PASSED ctab (%0d checks)", checks);
    else $display("TEST FAILED ctab (%0d errors)", errors);
    $finish;
  end

endmodule
