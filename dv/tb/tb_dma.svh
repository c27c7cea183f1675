// AXI4 DMA master on the slice's DMA port, with the AXI checks on what the slice sends back
class tb_dma;
  tb_cfg cfg;
  tb_rng rng;
  tb_ref_model ref_model;
  longint now;

  // Bursts waiting for their address channel, and writes whose W beats are still to go, in AW
  // order as AXI4 wants
  tb_dma_burst ar_queue[$];
  tb_dma_burst aw_queue[$];
  tb_dma_burst w_queue[$];

  // Bursts past their address handshake, per ID in handshake order
  tb_dma_burst reads_out[int][$];
  tb_dma_burst writes_out[int][$];
  tb_dma_burst r_burst;

  // The last accepted writes of each AWID, oldest first, for the model's per-ID order
  localparam int unsigned ID_HISTORY = 16;
  int unsigned id_writes[int][$];

  // Every burst, for the tests
  tb_dma_burst log[$];

  // A test may hold back new addresses on either channel
  bit ar_paused;
  bit aw_paused;

  // Drive and the slice's R and B as last seen while not taken
  tb_dma_addr_t ar;
  tb_dma_addr_t aw;
  bit w_valid;
  data_t w_data;
  be_t w_strb;
  bit w_last;
  bit rready;
  bit bready;
  bit r_waiting;
  bit [DMA_ID_W+128+2:0] r_payload;
  bit b_waiting;
  bit [DMA_ID_W+1:0] b_payload;

  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned refused_done;
  int unsigned r_beats;
  int unsigned w_beats;
  int unsigned w_before_aw;
  int unsigned slverr_beats;

  // Reads taken and accepted writes answered in the cycle that ended, for the environment
  tb_dma_burst r_answered[$];
  tb_dma_burst b_answered[$];

  function new(tb_cfg cfg, tb_rng rng, tb_ref_model ref_model);
    this.cfg = cfg;
    this.rng = rng;
    this.ref_model = ref_model;
  endfunction

  // A slice reset drops everything outstanding at the port
  function void reset();
    foreach (reads_out[id]) mark_done(reads_out[id]);
    foreach (writes_out[id]) mark_done(writes_out[id]);
    foreach (ar_queue[i]) ar_queue[i].done = 1;
    foreach (aw_queue[i]) aw_queue[i].done = 1;
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    reads_out.delete();
    writes_out.delete();
    id_writes.delete();
    r_burst = null;
    ar = '0;
    aw = '0;
    w_valid = 0;
    r_waiting = 0;
    b_waiting = 0;
  endfunction

  function void mark_done(tb_dma_burst bursts[$]);
    foreach (bursts[i]) bursts[i].done = 1;
  endfunction

  function bit idle();
    return ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
        outstanding() == 0 && !ar.valid && !aw.valid && !w_valid;
  endfunction

  function int unsigned outstanding();
    int unsigned count = 0;
    foreach (reads_out[id]) count += reads_out[id].size();
    foreach (writes_out[id]) count += writes_out[id].size();
    return count;
  endfunction

  function string summary();
    return $sformatf(
        "DMA %0d ARs and %0d AWs queued, %0d W bursts to send, %0d bursts owed",
        ar_queue.size(),
        aw_queue.size(),
        w_queue.size(),
        outstanding()
    );
  endfunction

  // An accepted write of the line has all its W beats in and no B yet
  function bit write_pending(line_key_t line);
    foreach (writes_out[id]) if (pending_in(writes_out[id], line)) return 1;
    return 0;
  endfunction

  function bit pending_in(tb_dma_burst bursts[$], line_key_t line);
    foreach (bursts[i])
    if (bursts[i].refusal == AXI_RESP_OKAY && bursts[i].line() == line &&
          bursts[i].w_sent == bursts[i].beats())
      return 1;
    return 0;
  endfunction

  // Queue a burst; its refusal code comes from the burst rules
  function void submit(tb_dma_burst burst);
    burst.refusal = burst.check(cfg.slice_id);
    burst.queued_cycle = now;
    burst.w_early = burst.write && rng.chance(cfg.dma_w_early_percent);
    if (burst.write) begin
      tb_log::check(burst.wdata.size() == burst.beats() && burst.wstrb.size() == burst.beats(),
                    $sformatf("testbench: %s has %0d W beats", burst.describe(), burst.wdata.size()
                    ));
      aw_queue.push_back(burst);
      w_queue.push_back(burst);
    end else begin
      ar_queue.push_back(burst);
    end
    log.push_back(burst);
  endfunction

  function tb_dma_addr_t address_of(tb_dma_burst burst);
    tb_dma_addr_t channel;
    channel.valid = 1;
    channel.id = DMA_ID_W'(burst.id);
    channel.addr = burst.addr;
    channel.len = burst.len;
    channel.size = burst.size;
    channel.burst = burst.burst;
    channel.lock = burst.lock;
    channel.cache = burst.cache;
    channel.prot = burst.prot;
    channel.qos = burst.qos;
    channel.region = burst.region;
    return channel;
  endfunction

  // Handshakes of the cycle that ended; returns 1 when anything moved
  function bit sample (dut_out_t s, longint now);
    bit moved = 0;
    this.now = now;
    r_answered.delete();
    b_answered.delete();
    check_held(s);

    // AR before AW, so that a read and a write refused together are logged read first
    if (ar.valid && s.dma_arready === 1'b1) begin
      tb_dma_burst burst = ar_queue.pop_front();
      burst.addr_cycle = now;
      reads_out[burst.id].push_back(burst);
      if (burst.refusal != AXI_RESP_OKAY) ref_model.dma_refused(burst);
      ar.valid = 0;
      moved = 1;
    end
    if (aw.valid && s.dma_awready === 1'b1) begin
      tb_dma_burst burst = aw_queue.pop_front();
      burst.addr_cycle = now;
      writes_out[burst.id].push_back(burst);
      if (burst.refusal != AXI_RESP_OKAY) ref_model.dma_refused(burst);
      aw.valid = 0;
      moved = 1;
    end
    if (w_valid && s.dma_wready === 1'b1) begin
      w_taken();
      moved = 1;
    end
    if (s.dma_rvalid === 1'b1 && reads_out.exists(
            s.dma_rid
        ) && reads_out[s.dma_rid].size() != 0 && reads_out[s.dma_rid][0].first_r_valid < 0)
      reads_out[s.dma_rid][0].first_r_valid = now;
    if (s.dma_bvalid === 1'b1 && writes_out.exists(
            s.dma_bid
        ) && writes_out[s.dma_bid].size() != 0 && writes_out[s.dma_bid][0].b_valid_cycle < 0)
      writes_out[s.dma_bid][0].b_valid_cycle = now;
    if (s.dma_rvalid === 1'b1 && rready) begin
      r_taken(s);
      moved = 1;
    end
    if (s.dma_bvalid === 1'b1 && bready) begin
      b_taken(s);
      moved = 1;
    end
    return moved;
  endfunction

  // R and B keep valid and payload until taken
  function void check_held(dut_out_t s);
    if (r_waiting)
      tb_log::check(
          s.dma_rvalid === 1'b1 && {s.dma_rid, s.dma_rdata, s.dma_rresp, s.dma_rlast} === r_payload,
          $sformatf("DMA R: valid dropped or payload changed before RREADY at cycle %0d", now));
    if (b_waiting)
      tb_log::check(s.dma_bvalid === 1'b1 && {s.dma_bid, s.dma_bresp} === b_payload, $sformatf(
                    "DMA B: valid dropped or payload changed before BREADY at cycle %0d", now));
    r_waiting = s.dma_rvalid === 1'b1 && !rready;
    r_payload = {s.dma_rid, s.dma_rdata, s.dma_rresp, s.dma_rlast};
    b_waiting = s.dma_bvalid === 1'b1 && !bready;
    b_payload = {s.dma_bid, s.dma_bresp};
  endfunction

  function void w_taken();
    tb_dma_burst burst = w_queue[0];
    tb_log::check(
        burst.addr_cycle >= 0 && burst.addr_cycle < now, $sformatf(
        "%s: W beat %0d taken at cycle %0d before its AW", burst.describe(), burst.w_sent, now));
    burst.w_sent++;
    w_beats++;
    w_valid = 0;
    if (burst.w_sent < burst.beats()) return;
    burst.last_w_cycle = now;
    void'(w_queue.pop_front());
    if (burst.refusal == AXI_RESP_OKAY) begin
      burst.write_id = ref_model.dma_write_accepted(burst, now);
      id_writes[burst.id].push_back(burst.write_id);
      if (id_writes[burst.id].size() > ID_HISTORY) void'(id_writes[burst.id].pop_front());
    end
  endfunction

  function void r_taken(dut_out_t s);
    int unsigned id = s.dma_rid;
    tb_dma_burst burst;
    r_beats++;
    if (!reads_out.exists(id) || reads_out[id].size() == 0) begin
      tb_log::error($sformatf("DMA R beat with RID %0d, which has no read outstanding", id));
      return;
    end
    burst = reads_out[id][0];
    if (r_burst != null && r_burst != burst) begin
      tb_log::error($sformatf(
                    "DMA R beat of %s inside %s, which has %0d of %0d beats",
                    burst.describe(),
                    r_burst.describe(),
                    r_burst.rdata.size(),
                    r_burst.beats()
                    ));
      return;
    end
    r_burst = burst;
    if (burst.rdata.size() == 0) burst.first_r_cycle = now;
    burst.rdata.push_back(s.dma_rdata);
    burst.rresp.push_back(s.dma_rresp);
    tb_log::check(s.dma_rlast === (burst.rdata.size() == burst.beats()), $sformatf(
                  "%s: RLAST %b on beat %0d of %0d",
                  burst.describe(),
                  s.dma_rlast,
                  burst.rdata.size() - 1,
                  burst.beats()
                  ));
    if (burst.rdata.size() < burst.beats()) return;
    void'(reads_out[id].pop_front());
    r_burst = null;
    burst.done = 1;
    burst.done_cycle = now;
    if (burst.refusal != AXI_RESP_OKAY) begin
      refused_done++;
      foreach (burst.rdata[i])
      tb_log::check(burst.rresp[i] == burst.refusal && burst.rdata[i] == 0, $sformatf(
                    "%s beat %0d: RRESP %0d RDATA %h, expected RRESP %0d with RDATA zero",
                    burst.describe(),
                    i,
                    burst.rresp[i],
                    burst.rdata[i],
                    burst.refusal
                    ));
    end else begin
      reads_done++;
      foreach (burst.rresp[i]) if (burst.rresp[i] == AXI_RESP_SLVERR) slverr_beats++;
      r_answered.push_back(burst);
      ref_model.dma_read_done(burst);
    end
  endfunction

  function void b_taken(dut_out_t s);
    int unsigned id = s.dma_bid;
    tb_dma_burst burst;
    if (!writes_out.exists(id) || writes_out[id].size() == 0) begin
      tb_log::error($sformatf("DMA B with BID %0d, which has no write outstanding", id));
      return;
    end
    burst = writes_out[id].pop_front();
    burst.bresp = s.dma_bresp;
    burst.done = 1;
    burst.done_cycle = now;
    tb_log::check(burst.w_sent == burst.beats(), $sformatf(
                  "%s: B at cycle %0d after %0d of its %0d W beats",
                  burst.describe(),
                  now,
                  burst.w_sent,
                  burst.beats()
                  ));
    tb_log::check(s.dma_bresp == burst.refusal, $sformatf(
                  "%s: BRESP %0d, expected %0d", burst.describe(), s.dma_bresp, burst.refusal));
    if (burst.refusal != AXI_RESP_OKAY) begin
      refused_done++;
      return;
    end
    writes_done++;
    b_answered.push_back(burst);
    if (burst.write_id >= 0) begin
      int unsigned earlier[$];
      foreach (id_writes[id][i]) begin
        if (id_writes[id][i] == burst.write_id) break;
        earlier.push_back(id_writes[id][i]);
      end
      ref_model.dma_write_acked(burst.write_id, earlier, now);
    end
  endfunction

  // Drive for the next cycle
  function void drive(ref tb_drive_t d);
    if (!ar.valid && !ar_paused && ar_queue.size() != 0 && !rng.chance(cfg.dma_gap_percent))
      ar = address_of(ar_queue[0]);
    if (!aw.valid && !aw_paused && aw_queue.size() != 0 && !rng.chance(cfg.dma_gap_percent))
      aw = address_of(aw_queue[0]);
    if (!w_valid && w_queue.size() != 0 && !rng.chance(cfg.dma_gap_percent)) begin
      tb_dma_burst burst = w_queue[0];
      if (burst.w_early || burst.addr_cycle >= 0) begin
        if (burst.w_sent == 0 && burst.addr_cycle < 0) w_before_aw++;
        w_valid = 1;
        w_data  = burst.wdata[burst.w_sent];
        w_strb  = burst.wstrb[burst.w_sent];
        w_last  = burst.w_sent == burst.beats() - 1;
      end
    end
    rready = rng.chance(cfg.dma_rready_percent);
    bready = rng.chance(cfg.dma_bready_percent);
    d.dma_ar = ar;
    d.dma_aw = aw;
    d.dma_wvalid = w_valid;
    d.dma_wdata = w_valid ? w_data : '0;
    d.dma_wstrb = w_valid ? w_strb : '0;
    d.dma_wlast = w_valid && w_last;
    d.dma_rready = rready;
    d.dma_bready = bready;
  endfunction
endclass
