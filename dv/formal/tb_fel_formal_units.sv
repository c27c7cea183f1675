// Random stimulus for the unit proof harnesses, which runs the concurrent twins of their properties
module tb_fel_formal_units;
  import fel_formal_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_AT = 12000;

  logic          clk = 1'b0;
  logic          rst_n;
  coh_free_t     coh_free;
  rsp_free_t     rsp_free;
  wait_free_t    wait_free;
  ingress_free_t ingress_free;

  int unsigned   seed;
  int unsigned   answers;
  int unsigned   responses;
  int unsigned   replays;
  int unsigned   two_flit_writes;
  int unsigned   cleanups;
  mshr_free_t    mshr_free;
  int unsigned   fills;
  int unsigned   buffer_fills;
  string         counts;

  always #5 clk = ~clk;

  fel_coh_formal u_coh (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_free (coh_free)
  );

  fel_rsp_formal u_rsp (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_free (rsp_free)
  );

  fel_wait_formal u_wait (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_free (wait_free)
  );

  fel_ingress_formal u_ingress (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_free (ingress_free)
  );

  fel_mshr_formal u_mshr (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_free (mshr_free)
  );

  // One of four lines in the two sets, so that misses meet entries and line buffers of their line
  function automatic fel_pkg::line_t small_line(logic [1:0] pick);
    fel_pkg::line_t line;
    line = '0;
    line[fel_pkg::SLICE_W] = pick[0];
    line[fel_pkg::SLICE_W+fel_pkg::SET_W] = pick[1];
    return line;
  endfunction

  // Random bits for a whole struct, 32 at a time
  function automatic logic [1023:0] noise();
    logic [1023:0] bits;
    for (int unsigned k = 0; k < 32; k++) begin
      bits[k*32+:32] = $urandom;
    end
    return bits;
  endfunction

  // Stimulus, changed away from the sampling edge
  task automatic drive();
    coh_free = coh_free_t'(noise());
    rsp_free = rsp_free_t'(noise());
    wait_free = wait_free_t'(noise());
    ingress_free = ingress_free_t'(noise());
    mshr_free = mshr_free_t'(noise());
    mshr_free.req_line = small_line(2'($urandom));
    mshr_free.wb_alloc_line = small_line(2'($urandom));
  endtask

  always @(posedge clk) begin
    if (rst_n && u_coh.i_free.cack_valid && u_coh.cack_ready) answers++;
    if (rst_n && u_rsp.drsp_valid && u_rsp.i_free.drsp_ready && u_rsp.drsp_flit.last) responses++;
    if (rst_n && u_wait.replay_issue) replays++;
    if (rst_n && u_ingress.req_slotted && u_ingress.u_ingress.new_req.two) two_flit_writes++;
    if (rst_n && u_ingress.clnup_issued) cleanups++;
    if (rst_n && u_mshr.fill_done_valid && u_mshr.p3_r.fill_req.target_valid != '0) fills++;
    if (rst_n && u_mshr.fill_done_valid && u_mshr.from_lb_r[u_mshr.fill_done_idx]) buffer_fills++;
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
    counts = $sformatf(
        "%0d acks, %0d responses, %0d replays, %0d two-flit writes, %0d cleanups, %0d fills, %0d copied",
        answers,
        responses,
        replays,
        two_flit_writes,
        cleanups,
        fills,
        buffer_fills
    );
    if (answers == 0 || responses == 0 || replays == 0 || two_flit_writes == 0 || cleanups == 0
        || fills == 0 || buffer_fills == 0) begin
      $display("TEST FAILED formal_units (%s)", counts);
    end else begin
      $display("TEST PASSED formal_units (%s)", counts);
    end
    $finish;
  end

endmodule
