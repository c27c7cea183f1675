// Top-level testbench of the slice
module fel_tb;
  import fel_pkg::*;
  import fel_tb_pkg::*;


  localparam longint CYCLE_LIMIT_DEFAULT = 3_000_000;

  logic clk = 0;
  logic rst_n = 0;
  tb_drive_t drive_q = '0;
  slice_t slice_id;

  // Slice outputs
  logic o_dreq_ready;
  logic o_drsp_valid;
  drsp_flit_t o_drsp_flit;
  logic o_creq_valid;
  creq_flit_t o_creq_flit;
  logic o_cack_ready;
  logic o_clnup_ready;
  logic o_axi_awvalid;
  logic [AXI_ID_W-1:0] o_axi_awid;
  addr_t o_axi_awaddr;
  logic [7:0] o_axi_awlen;
  logic [2:0] o_axi_awsize;
  logic [1:0] o_axi_awburst;
  logic [3:0] o_axi_awcache;
  logic [2:0] o_axi_awprot;
  logic o_axi_wvalid;
  data_t o_axi_wdata;
  be_t o_axi_wstrb;
  logic o_axi_wlast;
  logic [AXI_USER_W-1:0] o_axi_wuser;
  logic o_axi_bready;
  logic o_axi_arvalid;
  logic [AXI_ID_W-1:0] o_axi_arid;
  addr_t o_axi_araddr;
  logic [7:0] o_axi_arlen;
  logic [2:0] o_axi_arsize;
  logic [1:0] o_axi_arburst;
  logic [3:0] o_axi_arcache;
  logic [2:0] o_axi_arprot;
  logic o_axi_rready;
  logic o_dma_awready;
  logic o_dma_wready;
  logic o_dma_bvalid;
  logic [DMA_ID_W-1:0] o_dma_bid;
  logic [1:0] o_dma_bresp;
  logic o_dma_arready;
  logic o_dma_rvalid;
  logic [DMA_ID_W-1:0] o_dma_rid;
  data_t o_dma_rdata;
  logic [1:0] o_dma_rresp;
  logic o_dma_rlast;
  logic o_apb_pready;
  logic [APB_DATA_W-1:0] o_apb_prdata;
  logic o_apb_pslverr;
  logic o_irq;

  // APB drive
  logic apb_psel = 0;
  logic apb_penable = 0;
  logic apb_pwrite = 0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;

  tb_cfg cfg;
  tb_env env;
  string test_name;
  bit [63:0] seed;
  longint cycle_limit;
  bit finished;

  always #5 clk = ~clk;

  fel_l2 dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_slice_id(slice_id),
      .i_dreq_valid(drive_q.dreq_valid),
      .o_dreq_ready(o_dreq_ready),
      .i_dreq_flit(drive_q.dreq_flit),
      .o_drsp_valid(o_drsp_valid),
      .i_drsp_ready(drive_q.drsp_ready),
      .o_drsp_flit(o_drsp_flit),
      .o_creq_valid(o_creq_valid),
      .i_creq_ready(drive_q.creq_ready),
      .o_creq_flit(o_creq_flit),
      .i_cack_valid(drive_q.cack_valid),
      .o_cack_ready(o_cack_ready),
      .i_cack_flit(drive_q.cack_flit),
      .i_clnup_valid(drive_q.clnup_valid),
      .o_clnup_ready(o_clnup_ready),
      .i_clnup_flit(drive_q.clnup_flit),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(drive_q.awready),
      .o_axi_awid(o_axi_awid),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(o_axi_awlen),
      .o_axi_awsize(o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot(o_axi_awprot),
      .o_axi_wvalid(o_axi_wvalid),
      .i_axi_wready(drive_q.wready),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .o_axi_wuser(o_axi_wuser),
      .i_axi_bvalid(drive_q.bvalid),
      .o_axi_bready(o_axi_bready),
      .i_axi_bid(drive_q.bid),
      .i_axi_bresp(drive_q.bresp),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(drive_q.arready),
      .o_axi_arid(o_axi_arid),
      .o_axi_araddr(o_axi_araddr),
      .o_axi_arlen(o_axi_arlen),
      .o_axi_arsize(o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot(o_axi_arprot),
      .i_axi_rvalid(drive_q.rvalid),
      .o_axi_rready(o_axi_rready),
      .i_axi_rid(drive_q.rid),
      .i_axi_rdata(drive_q.rdata),
      .i_axi_rresp(drive_q.rresp),
      .i_axi_rlast(drive_q.rlast),
      .i_axi_ruser(drive_q.ruser),
      .i_dma_awvalid(drive_q.dma_aw.valid),
      .o_dma_awready(o_dma_awready),
      .i_dma_awid(drive_q.dma_aw.id),
      .i_dma_awaddr(drive_q.dma_aw.addr),
      .i_dma_awlen(drive_q.dma_aw.len),
      .i_dma_awsize(drive_q.dma_aw.size),
      .i_dma_awburst(drive_q.dma_aw.burst),
      .i_dma_awlock(drive_q.dma_aw.lock),
      .i_dma_awcache(drive_q.dma_aw.cache),
      .i_dma_awprot(drive_q.dma_aw.prot),
      .i_dma_awqos(drive_q.dma_aw.qos),
      .i_dma_awregion(drive_q.dma_aw.region),
      .i_dma_wvalid(drive_q.dma_wvalid),
      .o_dma_wready(o_dma_wready),
      .i_dma_wdata(drive_q.dma_wdata),
      .i_dma_wstrb(drive_q.dma_wstrb),
      .i_dma_wlast(drive_q.dma_wlast),
      .o_dma_bvalid(o_dma_bvalid),
      .i_dma_bready(drive_q.dma_bready),
      .o_dma_bid(o_dma_bid),
      .o_dma_bresp(o_dma_bresp),
      .i_dma_arvalid(drive_q.dma_ar.valid),
      .o_dma_arready(o_dma_arready),
      .i_dma_arid(drive_q.dma_ar.id),
      .i_dma_araddr(drive_q.dma_ar.addr),
      .i_dma_arlen(drive_q.dma_ar.len),
      .i_dma_arsize(drive_q.dma_ar.size),
      .i_dma_arburst(drive_q.dma_ar.burst),
      .i_dma_arlock(drive_q.dma_ar.lock),
      .i_dma_arcache(drive_q.dma_ar.cache),
      .i_dma_arprot(drive_q.dma_ar.prot),
      .i_dma_arqos(drive_q.dma_ar.qos),
      .i_dma_arregion(drive_q.dma_ar.region),
      .o_dma_rvalid(o_dma_rvalid),
      .i_dma_rready(drive_q.dma_rready),
      .o_dma_rid(o_dma_rid),
      .o_dma_rdata(o_dma_rdata),
      .o_dma_rresp(o_dma_rresp),
      .o_dma_rlast(o_dma_rlast),
      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(apb_pwdata),
      .i_apb_pstrb(4'hF),
      .i_apb_pprot(3'b000),
      .o_apb_pready(o_apb_pready),
      .o_apb_prdata(o_apb_prdata),
      .o_apb_pslverr(o_apb_pslverr),
      .o_irq(o_irq)
  );

  // Handshake rules on every channel
  fel_handshake_checker #(
      .NAME ("direct request"),
      .WIDTH($bits(dreq_flit_t))
  ) dreq_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(drive_q.dreq_valid),
      .i_ready(o_dreq_ready),
      .i_payload(drive_q.dreq_flit)
  );

  fel_handshake_checker #(
      .NAME ("direct response"),
      .WIDTH($bits(drsp_flit_t))
  ) drsp_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(o_drsp_valid),
      .i_ready(drive_q.drsp_ready),
      .i_payload(o_drsp_flit)
  );

  fel_handshake_checker #(
      .NAME ("coherence request"),
      .WIDTH($bits(creq_flit_t))
  ) creq_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(o_creq_valid),
      .i_ready(drive_q.creq_ready),
      .i_payload(o_creq_flit)
  );

  fel_handshake_checker #(
      .NAME ("coherence ack"),
      .WIDTH($bits(cack_flit_t))
  ) cack_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(drive_q.cack_valid),
      .i_ready(o_cack_ready),
      .i_payload(drive_q.cack_flit)
  );

  fel_handshake_checker #(
      .NAME ("cleanup"),
      .WIDTH($bits(clnup_flit_t))
  ) clnup_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(drive_q.clnup_valid),
      .i_ready(o_clnup_ready),
      .i_payload(drive_q.clnup_flit)
  );

  fel_handshake_checker #(
      .NAME ("AXI AW"),
      .WIDTH(AXI_ID_W + ADDR_W + 8 + 3 + 2 + 4 + 3)
  ) aw_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(o_axi_awvalid),
      .i_ready(drive_q.awready),
      .i_payload({
        o_axi_awid,
        o_axi_awaddr,
        o_axi_awlen,
        o_axi_awsize,
        o_axi_awburst,
        o_axi_awcache,
        o_axi_awprot
      })
  );

  fel_handshake_checker #(
      .NAME ("AXI W"),
      .WIDTH(FLIT_W + BE_W + 1 + AXI_USER_W)
  ) w_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(o_axi_wvalid),
      .i_ready(drive_q.wready),
      .i_payload({o_axi_wdata, o_axi_wstrb, o_axi_wlast, o_axi_wuser})
  );

  fel_handshake_checker #(
      .NAME ("AXI AR"),
      .WIDTH(AXI_ID_W + ADDR_W + 8 + 3 + 2 + 4 + 3)
  ) ar_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(o_axi_arvalid),
      .i_ready(drive_q.arready),
      .i_payload({
        o_axi_arid,
        o_axi_araddr,
        o_axi_arlen,
        o_axi_arsize,
        o_axi_arburst,
        o_axi_arcache,
        o_axi_arprot
      })
  );

  fel_handshake_checker #(
      .NAME ("AXI R"),
      .WIDTH(AXI_ID_W + FLIT_W + 2 + 1 + AXI_USER_W)
  ) r_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(drive_q.rvalid),
      .i_ready(o_axi_rready),
      .i_payload({drive_q.rid, drive_q.rdata, drive_q.rresp, drive_q.rlast, drive_q.ruser})
  );

  fel_handshake_checker #(
      .NAME ("AXI B"),
      .WIDTH(AXI_ID_W + 2)
  ) b_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(drive_q.bvalid),
      .i_ready(o_axi_bready),
      .i_payload({drive_q.bid, drive_q.bresp})
  );

  fel_handshake_checker #(
      .NAME ("DMA AW"),
      .WIDTH($bits(tb_dma_addr_t) - 1)
  ) dma_aw_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(drive_q.dma_aw.valid),
      .i_ready(o_dma_awready),
      .i_payload(drive_q.dma_aw[$bits(tb_dma_addr_t)-2:0])
  );

  fel_handshake_checker #(
      .NAME ("DMA W"),
      .WIDTH(FLIT_W + BE_W + 1)
  ) dma_w_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(drive_q.dma_wvalid),
      .i_ready(o_dma_wready),
      .i_payload({drive_q.dma_wdata, drive_q.dma_wstrb, drive_q.dma_wlast})
  );

  fel_handshake_checker #(
      .NAME ("DMA AR"),
      .WIDTH($bits(tb_dma_addr_t) - 1)
  ) dma_ar_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(drive_q.dma_ar.valid),
      .i_ready(o_dma_arready),
      .i_payload(drive_q.dma_ar[$bits(tb_dma_addr_t)-2:0])
  );

  fel_handshake_checker #(
      .NAME ("DMA R"),
      .WIDTH(DMA_ID_W + FLIT_W + 2 + 1)
  ) dma_r_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(o_dma_rvalid),
      .i_ready(drive_q.dma_rready),
      .i_payload({o_dma_rid, o_dma_rdata, o_dma_rresp, o_dma_rlast})
  );

  fel_handshake_checker #(
      .NAME ("DMA B"),
      .WIDTH(DMA_ID_W + 2)
  ) dma_b_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(o_dma_bvalid),
      .i_ready(drive_q.dma_bready),
      .i_payload({o_dma_bid, o_dma_bresp})
  );

  fel_apb_checker apb_checker (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_psel(apb_psel),
      .i_penable(apb_penable),
      .i_pready(o_apb_pready),
      .i_prdata(o_apb_prdata),
      .i_pslverr(o_apb_pslverr)
  );

  // Miss entry lifetimes for the throughput print. Allocation and release are not seen at the
  // ports, so we read them from the miss tracker's free mask; nothing is checked against them.
  typedef struct {
    longint alloc;
    longint ar;
    longint first;
    longint last;
    longint free;
    longint idle;
  } miss_life_t;

  miss_life_t               miss_lives          [     $];
  miss_life_t               miss_open           [MSHR_N];
  bit                       miss_read           [MSHR_N];
  int unsigned              miss_beats          [MSHR_N];
  longint                   miss_freed_at       [MSHR_N];
  logic        [MSHR_N-1:0] miss_free_seen = '1;
  longint                   miss_cycle = 0;

  always @(posedge clk) begin
    logic [MSHR_N-1:0] free_now;
`ifndef FEL_GATE_LEVEL
    free_now = dut.u_mshr.o_free;
`else
    free_now = '1;
`endif
    miss_cycle++;
    if (!rst_n) begin
      miss_free_seen = '1;
      foreach (miss_read[e]) miss_read[e] = 0;
    end else begin
      for (int e = 0; e < MSHR_N; e++) begin
        if (miss_free_seen[e] && !free_now[e]) begin
          miss_open[e].alloc = miss_cycle;
          miss_open[e].idle = miss_cycle - miss_freed_at[e];
          miss_read[e] = 0;
        end
      end
      if (o_axi_arvalid === 1'b1 && drive_q.arready && o_axi_arid < MSHR_N) begin
        miss_open[o_axi_arid].ar = miss_cycle;
        miss_read[o_axi_arid] = 1;
        miss_beats[o_axi_arid] = 0;
      end
      if (drive_q.rvalid && o_axi_rready === 1'b1 && drive_q.rid < MSHR_N) begin
        if (miss_beats[drive_q.rid] == 0) miss_open[drive_q.rid].first = miss_cycle;
        miss_open[drive_q.rid].last = miss_cycle;
        miss_beats[drive_q.rid]++;
      end
      for (int e = 0; e < MSHR_N; e++) begin
        if (!miss_free_seen[e] && free_now[e]) begin
          miss_open[e].free = miss_cycle;
          miss_freed_at[e]  = miss_cycle;
          if (miss_read[e] && miss_beats[e] == BEATS) miss_lives.push_back(miss_open[e]);
        end
      end
      miss_free_seen = free_now;
    end
  end

  // Flush test covers, read inside the slice: requests that enter the wait buffer unheld while a
  // flush operation of their set whose way equals their tag waits there, cycles in which a flush
  // operation is held at P0 behind a write wave of its set, and flush operations that park on the
  // open transaction of the line in their way
  int unsigned flush_alias_seen;
  int unsigned flush_set_held;
  int unsigned flush_line_parks;

`ifndef FEL_GATE_LEVEL
  always @(posedge clk) begin
    if (rst_n && ((dut.u_ingress.new_valid && dut.u_ingress.new_by_way && dut.u_ingress.new_held)
        || (dut.u_ingress.replay_valid && dut.u_ingress.replay_by_way && dut.u_ingress.replay_held)))
      flush_set_held++;
    if (rst_n && dut.u_pipe.p2_valid_r && dut.u_pipe.p2_r.op.kind == OPK_FLUSH
        && dut.u_pipe.want_park && dut.u_ingress.i_p2.wclass == WAIT_LINE)
      flush_line_parks++;
  end

  always @(posedge clk) begin
    if (rst_n && dut.u_ingress.u_wait.i_alloc_valid && dut.u_ingress.u_wait.i_alloc_kind == OPK_REQ
        && !dut.u_ingress.u_wait.i_alloc_park) begin
      line_key_t line;
      line = dut.u_ingress.u_wait.i_alloc_req.line;
      for (int i = 0; i < WAIT_N; i++) begin
        if (dut.u_ingress.u_wait.state_r[i] != 0 && dut.u_ingress.u_wait.kind_r[i] == OPK_FLUSH
            && line_set(
                dut.u_ingress.u_wait.req_r[i].line
            ) == line_set(
                line
            ) && 32'(dut.u_ingress.u_wait.maint_way_r[i]) == 32'(line_tag(
                line
            ))) begin
          flush_alias_seen++;
          break;
        end
      end
    end
  end
`endif

  // Use of P0 and of the wait buffer, read inside the slice while a test records it: running
  // counts of new passes, replays, fills and cycles kept for a write wave, and the sum of the wait
  // places in use, one record a cycle
  typedef struct {
    longint      at;
    int unsigned news;
    int unsigned replays;
    int unsigned fills;
    int unsigned kept;
    longint      places;
  } p0_use_t;

  p0_use_t p0_use     [$];
  p0_use_t p0_use_sum;
  bit      p0_use_on;

`ifndef FEL_GATE_LEVEL
  always @(posedge clk) begin
    if (rst_n && p0_use_on) begin
      p0_use_sum.at = env.now;
      p0_use_sum.news += dut.u_ingress.grant_new;
      p0_use_sum.replays += dut.u_ingress.grant_replay;
      p0_use_sum.fills += dut.u_ingress.grant_fill;
      p0_use_sum.kept += dut.u_ingress.slot_reserved;
      p0_use_sum.places += $countones(dut.u_ingress.wait_used);
      p0_use.push_back(p0_use_sum);
    end
  end
`endif

  // The last record at or before a cycle
  function automatic p0_use_t p0_use_at(longint cycle);
    p0_use_t found;
    found = '{default: 0};
    foreach (p0_use[i]) begin
      if (p0_use[i].at <= cycle) found = p0_use[i];
    end
    return found;
  endfunction

  // FULL_INVAL entries that close while a plain cleanup of their line still waits in the sink or
  // ingress cleanup queue, read inside the slice
  int unsigned full_queued_sink_seen;
  int unsigned full_queued_ingress_seen;

  function automatic bit queued_in(line_key_t line, line_key_t lines[4], int unsigned head,
                                   int unsigned count);
    for (int i = 0; i < count; i++) begin
      if (lines[(head+i)%4] == line) return 1;
    end
    return 0;
  endfunction

`ifndef FEL_GATE_LEVEL
  always @(posedge clk) begin
    line_key_t sink_lines[4];
    line_key_t ingress_lines[4];
    for (int i = 0; i < 4; i++) begin
      sink_lines[i] = dut.u_sink.queue_r[i].line;
      ingress_lines[i] = line_key_t'(dut.u_ingress.u_clnup_queue.store_r[i]);
    end
    for (int k = 0; k < CTAB_N; k++) begin
      if (rst_n && dut.u_ctab.close[k] && dut.u_ctab.entry_r[k].type_ == TX_FULL_INVAL) begin
        if (queued_in(dut.u_ctab.entry_r[k].line, sink_lines, dut.u_sink.head_r,
                      dut.u_sink.count_r))
          full_queued_sink_seen++;
        if (queued_in(dut.u_ctab.entry_r[k].line, ingress_lines,
                      dut.u_ingress.u_clnup_queue.head_r, dut.u_ingress.u_clnup_queue.count_r))
          full_queued_ingress_seen++;
      end
    end
  end
`endif

  // Victim check: the tag arrays of the sets with requests that may take a way, read after
  // every edge
  always @(negedge clk) begin
    if (env != null && env.victim_check && rst_n && !finished) begin
`ifndef FEL_GATE_LEVEL
      int unsigned sets[$];
      env.watched_sets(sets);
      foreach (sets[i]) begin
        bit [WAYS-1:0] valid;
        logic [WAYS-1:0][TAG_W-1:0] tags;
        backdoor_tag_set(set_t'(sets[i]), valid, tags);
        env.tags_scanned(set_t'(sets[i]), valid, tags);
      end
`else
      tb_log::error("the victim check reads the tag array, which a netlist does not have");
`endif
    end
  end

`ifdef FEL_GATE_LEVEL
  // A netlist starts from unknown register values, and every control output must be known once
  // the reset has been released
  always @(posedge clk) begin
    if (rst_n && !finished && $isunknown({o_dreq_ready, o_cack_ready, o_clnup_ready, o_drsp_valid,
                                         o_creq_valid, o_irq, o_axi_awvalid, o_axi_wvalid,
                                         o_axi_bready, o_axi_arvalid, o_axi_rready, o_apb_pready,
                                         o_dma_awready, o_dma_wready, o_dma_bvalid,
                                         o_dma_arready, o_dma_rvalid}))
      tb_log::error("a control output is unknown after reset");
  end
`endif

  // Models step on every edge with the values of the cycle that ended
  always @(posedge clk) begin
    dut_out_t sample;
    if (env != null && !finished) begin
      sample.dreq_ready = o_dreq_ready;
      sample.drsp_valid = o_drsp_valid;
      sample.drsp_flit = o_drsp_flit;
      sample.creq_valid = o_creq_valid;
      sample.creq_flit = o_creq_flit;
      sample.cack_ready = o_cack_ready;
      sample.clnup_ready = o_clnup_ready;
      sample.awvalid = o_axi_awvalid;
      sample.awid = o_axi_awid;
      sample.awaddr = o_axi_awaddr;
      sample.awlen = o_axi_awlen;
      sample.awsize = o_axi_awsize;
      sample.awburst = o_axi_awburst;
      sample.awcache = o_axi_awcache;
      sample.awprot = o_axi_awprot;
      sample.wvalid = o_axi_wvalid;
      sample.wdata = o_axi_wdata;
      sample.wstrb = o_axi_wstrb;
      sample.wlast = o_axi_wlast;
      sample.wuser = o_axi_wuser;
      sample.bready = o_axi_bready;
      sample.arvalid = o_axi_arvalid;
      sample.arid = o_axi_arid;
      sample.araddr = o_axi_araddr;
      sample.arlen = o_axi_arlen;
      sample.arsize = o_axi_arsize;
      sample.arburst = o_axi_arburst;
      sample.arcache = o_axi_arcache;
      sample.arprot = o_axi_arprot;
      sample.rready = o_axi_rready;
      sample.pready = o_apb_pready;
      sample.irq = o_irq;
      sample.dma_awready = o_dma_awready;
      sample.dma_wready = o_dma_wready;
      sample.dma_bvalid = o_dma_bvalid;
      sample.dma_bid = o_dma_bid;
      sample.dma_bresp = o_dma_bresp;
      sample.dma_arready = o_dma_arready;
      sample.dma_rvalid = o_dma_rvalid;
      sample.dma_rid = o_dma_rid;
      sample.dma_rdata = o_dma_rdata;
      sample.dma_rresp = o_dma_rresp;
      sample.dma_rlast = o_dma_rlast;
      sample.apb_done = apb_psel && apb_penable && o_apb_pready === 1'b1;
      sample.apb_write = apb_pwrite;
      sample.apb_addr = apb_paddr;
      sample.apb_wdata = apb_pwdata;
      sample.apb_pslverr = o_apb_pslverr === 1'b1;
      drive_q <= env.step(sample, !rst_n);
      if (tb_log::errors != 0) finish_test();
      if (env.now >= cycle_limit) begin
        tb_log::error($sformatf("cycle limit %0d reached:%s", cycle_limit, env.outstanding_summary()
                      ));
        finish_test();
      end
    end
  end

  function automatic void finish_test();
    if (finished) return;
    finished = 1;
    env.print_counts();
    env.print_cover();
    if (tb_log::errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("%0d check(s) failed, first: %s", tb_log::errors, tb_log::first_error);
      $display("TEST FAILED %s", test_name);
    end
    $finish;
  endfunction

  `include "fel_tb_backdoor.svh"

  // Keep the tests in a class so that every task is compiled as a function of its own. Verilator
  // inlines module tasks into the one initial process, and that process then takes the C++
  // compiler tens of minutes.
  class tb_tests;
    `include "fel_tb_tasks.svh"
    `include "fel_tb_tests.svh"
  endclass

  tb_tests tests;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", cycle_limit)) cycle_limit = CYCLE_LIMIT_DEFAULT;
    tb_log::test_name = test_name;
    cfg = new();
    slice_id = cfg.slice_id;
    env = new(cfg, seed);
    $display("test %s seed %0d", test_name, seed);
    tests = new();
    tests.run_test(test_name);
    finish_test();
  end

endmodule
