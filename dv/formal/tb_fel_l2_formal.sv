// Random stimulus for the formal harness, which runs the concurrent twins of the proof properties
module tb_fel_l2_formal;
  import fel_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_AT = 12000;

  logic                         clk = 1'b0;
  logic                         rst_n;
  logic                         dreq_valid;
  dreq_flit_t                   dreq_flit;
  logic                         dreq_two;
  logic                         drsp_ready;
  logic                         creq_ready;
  logic                         cack_valid;
  cack_flit_t                   cack_flit;
  logic                         clnup_valid;
  clnup_flit_t                  clnup_flit;
  logic                         awready;
  logic                         wready;
  logic                         bvalid;
  logic        [  AXI_ID_W-1:0] bid;
  logic        [           1:0] bresp;
  logic                         arready;
  logic                         rvalid;
  logic        [  AXI_ID_W-1:0] rid;
  data_t                        rdata;
  logic        [           1:0] rresp;
  logic        [AXI_USER_W-1:0] ruser;
  logic                         apb_start;
  logic                         apb_write;
  logic        [           7:0] apb_addr;
  logic        [APB_DATA_W-1:0] apb_wdata;
  logic        [           3:0] apb_strb;
  logic                         dma_arvalid;
  logic                         dma_arid;
  addr_t                        dma_araddr;
  logic        [           7:0] dma_arlen;
  logic        [           2:0] dma_arsize;
  logic        [           1:0] dma_arburst;
  logic                         dma_rready;
  logic                         dma_awvalid;
  logic                         dma_awid;
  addr_t                        dma_awaddr;
  logic        [           7:0] dma_awlen;
  logic        [           2:0] dma_awsize;
  logic        [           1:0] dma_awburst;
  logic                         dma_wvalid;
  data_t                        dma_wdata;
  be_t                          dma_wstrb;
  logic                         dma_bready;

  int unsigned                  seed;
  int unsigned                  responses;
  int unsigned                  answers;
  int unsigned                  longest_ready;
  int unsigned                  dma_reads;
  int unsigned                  dma_writes;

  always #5 clk = ~clk;

  fel_l2_formal u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_dreq_valid (dreq_valid),
      .i_dreq_flit  (dreq_flit),
      .i_dreq_two   (dreq_two),
      .i_drsp_ready (drsp_ready),
      .i_creq_ready (creq_ready),
      .i_cack_valid (cack_valid),
      .i_cack_flit  (cack_flit),
      .i_clnup_valid(clnup_valid),
      .i_clnup_flit (clnup_flit),
      .i_axi_awready(awready),
      .i_axi_wready (wready),
      .i_axi_bvalid (bvalid),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp),
      .i_axi_arready(arready),
      .i_axi_rvalid (rvalid),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_ruser  (ruser),
      .i_apb_start  (apb_start),
      .i_apb_pwrite (apb_write),
      .i_apb_paddr  (apb_addr),
      .i_apb_pwdata (apb_wdata),
      .i_apb_pstrb  (apb_strb),
      .i_dma_arvalid(dma_arvalid),
      .i_dma_arid   (dma_arid),
      .i_dma_araddr (dma_araddr),
      .i_dma_arlen  (dma_arlen),
      .i_dma_arsize (dma_arsize),
      .i_dma_arburst(dma_arburst),
      .i_dma_rready (dma_rready),
      .i_dma_awvalid(dma_awvalid),
      .i_dma_awid   (dma_awid),
      .i_dma_awaddr (dma_awaddr),
      .i_dma_awlen  (dma_awlen),
      .i_dma_awsize (dma_awsize),
      .i_dma_awburst(dma_awburst),
      .i_dma_wvalid (dma_wvalid),
      .i_dma_wdata  (dma_wdata),
      .i_dma_wstrb  (dma_wstrb),
      .i_dma_bready (dma_bready)
  );

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic data_t random_data();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Stimulus, changed away from the sampling edge
  task automatic drive();
    dreq_valid = chance(40);
    dreq_flit = '0;
    dreq_flit.src = l1_id_t'($urandom);
    dreq_flit.tid = tid_t'($urandom);
    dreq_flit.op = chance(80) ? dreq_op_e'($urandom % 2) : dreq_op_e'($urandom % 8);
    dreq_flit.amo = amo_op_e'($urandom % 10);
    dreq_flit.size64 = 1'($urandom);
    dreq_flit.addr = addr_t'({$urandom, $urandom});
    dreq_flit.beat = beat_t'($urandom);
    dreq_flit.be = be_t'($urandom);
    dreq_flit.data = random_data();
    dreq_two = chance(30);
    drsp_ready = chance(80);
    creq_ready = chance(80);
    cack_valid = chance(10);
    cack_flit = cack_flit_t'($urandom);
    clnup_valid = chance(10);
    clnup_flit = clnup_flit_t'({$urandom, $urandom});
    awready = chance(70);
    wready = chance(70);
    bvalid = chance(30);
    bid = AXI_ID_W'($urandom);
    bresp = chance(95) ? 2'b00 : 2'b10;
    arready = chance(70);
    rvalid = chance(50);
    rid = AXI_ID_W'($urandom);
    rdata = random_data();
    rresp = chance(95) ? 2'b00 : 2'b10;
    ruser = chance(95) ? '0 : AXI_USER_W'($urandom);
    apb_start = chance(2);
    apb_write = chance(50);
    apb_addr = 8'($urandom % 'h84);
    apb_wdata = chance(50) ? 32'($urandom % 5) : $urandom;
    apb_strb = 4'hF;

    // Mostly whole-line INCR bursts of 16-byte beats, and any shape now and then
    dma_arvalid = chance(5);
    dma_arid = 1'($urandom);
    dma_araddr = addr_t'({$urandom, $urandom});
    dma_arlen = chance(60) ? 8'd3 : 8'($urandom);
    dma_arsize = chance(60) ? 3'd4 : 3'($urandom);
    dma_arburst = chance(80) ? 2'b01 : 2'($urandom);
    if (chance(60)) dma_araddr[OFFSET_W-1:0] = '0;
    if (chance(80)) dma_araddr[OFFSET_W] = 1'b0;
    dma_rready = chance(80);
    dma_awvalid = chance(5);
    dma_awid = 1'($urandom);
    dma_awaddr = addr_t'({$urandom, $urandom});
    dma_awlen = chance(60) ? 8'd3 : 8'($urandom);
    dma_awsize = chance(60) ? 3'd4 : 3'($urandom);
    dma_awburst = chance(80) ? 2'b01 : 2'($urandom);
    if (chance(60)) dma_awaddr[OFFSET_W-1:0] = '0;
    if (chance(80)) dma_awaddr[OFFSET_W] = 1'b0;
    dma_wvalid = chance(60);
    dma_wdata  = random_data();
    dma_wstrb  = chance(50) ? '1 : be_t'($urandom);
    dma_bready = chance(80);
  endtask

  always @(posedge clk) begin
    if (u_harness.drsp_valid && drsp_ready && u_harness.drsp_flit.last) responses++;
    if (u_harness.cack_valid && u_harness.cack_ready) answers++;
    if (u_harness.clnup_valid && u_harness.clnup_ready) answers++;
    if (u_harness.dma_r_take && u_harness.dma_rlast) dma_reads++;
    if (u_harness.dma_b_take) dma_writes++;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (u_harness.checking && int'(u_harness.ready_age_r[i]) > longest_ready) begin
        longest_ready = u_harness.ready_age_r[i];
      end
    end
  end

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    drive();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      drive();
      rst_n = !(cycle >= RESET_AT && cycle < RESET_AT + 3);
    end
    if (responses == 0 || answers == 0 || dma_reads == 0 || dma_writes == 0) begin
      $display(
          "TEST FAILED formal (%0d responses, %0d acks and cleanups, %0d DMA reads, %0d DMA writes)",
          responses, answers, dma_reads, dma_writes);
    end else begin
      $display(
          "TEST PASSED formal (%0d responses, %0d acks and cleanups, %0d DMA reads, %0d DMA writes, longest wait of a woken waiter %0d cycles)",
          responses, answers, dma_reads, dma_writes, longest_ready);
    end
    $finish;
  end

endmodule
