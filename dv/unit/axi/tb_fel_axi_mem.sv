// AXI4 memory for the unit testbench: random latency and ready, interleaved R, B out of order,
// errors
module tb_fel_axi_mem
  import fel_pkg::*;
  import tb_fel_axi_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                 i_arvalid,
    output logic                 o_arready,
    input  logic  [AXI_ID_W-1:0] i_arid,
    input  addr_t                i_araddr,
    input  logic  [         7:0] i_arlen,
    input  logic  [         2:0] i_arsize,
    input  logic  [         1:0] i_arburst,
    input  logic  [         3:0] i_arcache,
    input  logic  [         2:0] i_arprot,

    output logic                   o_rvalid,
    input  logic                   i_rready,
    output logic  [  AXI_ID_W-1:0] o_rid,
    output data_t                  o_rdata,
    output logic  [           1:0] o_rresp,
    output logic                   o_rlast,
    output logic  [AXI_USER_W-1:0] o_ruser,

    input  logic                 i_awvalid,
    output logic                 o_awready,
    input  logic  [AXI_ID_W-1:0] i_awid,
    input  addr_t                i_awaddr,
    input  logic  [         7:0] i_awlen,
    input  logic  [         2:0] i_awsize,
    input  logic  [         1:0] i_awburst,
    input  logic  [         3:0] i_awcache,
    input  logic  [         2:0] i_awprot,

    input  logic                   i_wvalid,
    output logic                   o_wready,
    input  data_t                  i_wdata,
    input  be_t                    i_wstrb,
    input  logic                   i_wlast,
    input  logic  [AXI_USER_W-1:0] i_wuser,

    output logic                o_bvalid,
    input  logic                i_bready,
    output logic [AXI_ID_W-1:0] o_bid,
    output logic [         1:0] o_bresp
);

  localparam int ID_N = 2 ** AXI_ID_W;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
    tb_line_t            content;
    int                  error_beat;
    longint              ready_cycle;
    int                  next_beat;
  } read_burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
  } write_addr_t;

  typedef struct {
    data_t                 data;
    logic [AXI_USER_W-1:0] user;
    logic                  last;
    be_t                   strb;
  } write_beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
    longint              ready_cycle;
    logic [1:0]          resp;
  } write_rsp_t;

  // Settings, changed by the testbench between phases
  int          ar_ready_pct = 100;
  int          aw_ready_pct = 100;
  int          w_ready_pct = 100;
  int          r_gap_pct = 0;
  int          r_latency_min = 80;
  int          r_latency_max = 80;
  int          b_latency_min = 10;
  int          b_latency_max = 10;
  int          r_error_pct = 0;
  bit          r_in_order = 1'b0;
  int          b_error_pct = 0;

  // Results read by the testbench
  tb_line_t    memory             [line_t];
  int          ar_count_by_id     [  ID_N];
  int          error_count_by_id  [  ID_N];
  int          ar_total;
  int          r_error_total;
  int          b_error_total;
  int          write_total;
  int          violations;
  int          interleaved_beats;
  int          out_of_order_b;

  // Outstanding work
  read_burst_t reads              [     $];
  write_addr_t write_addrs        [     $];
  write_beat_t write_beats        [     $];
  write_rsp_t  write_rsps         [     $];
  int          writes_out         [line_t];
  bit          read_id_busy       [  ID_N];
  bit          write_id_busy      [  ID_N];
  int          r_current;
  int          b_current;
  int          r_last_id;
  longint      cycle;

  function automatic void violation(string text);
    violations++;
    $error("tb_fel_axi_mem: %s", text);
  endfunction

  function automatic tb_line_t read_memory(line_t line);
    if (memory.exists(line)) begin
      return memory[line];
    end
    return initial_line(line);
  endfunction

  function automatic void check_attributes(string channel, addr_t addr, logic [7:0] len,
                                           logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                           logic [2:0] prot);
    if (addr[OFFSET_W-1:0] != '0 || len != 8'(BEATS - 1) || size != 3'd4 || burst != 2'b01
        || cache != 4'b0011 || prot != 3'b000) begin
      violation($sformatf(
                "%s attributes addr=%h len=%0d size=%0d burst=%0d cache=%b prot=%b",
                channel,
                addr,
                len,
                size,
                burst,
                cache,
                prot
                ));
    end
  endfunction

  initial begin
    for (int i = 0; i < ID_N; i++) begin
      ar_count_by_id[i]    = 0;
      error_count_by_id[i] = 0;
    end
    ar_total          = 0;
    r_error_total     = 0;
    b_error_total     = 0;
    write_total       = 0;
    violations        = 0;
    interleaved_beats = 0;
    out_of_order_b    = 0;
  end

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      reads.delete();
      write_addrs.delete();
      write_beats.delete();
      write_rsps.delete();
      writes_out.delete();
      for (int i = 0; i < ID_N; i++) begin
        read_id_busy[i]  = 1'b0;
        write_id_busy[i] = 1'b0;
      end
      r_current = -1;
      b_current = -1;
      r_last_id = -1;
      o_arready <= 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_rvalid  <= 1'b0;
      o_bvalid  <= 1'b0;
      o_rid     <= '0;
      o_rdata   <= '0;
      o_rresp   <= '0;
      o_rlast   <= 1'b0;
      o_ruser   <= '0;
      o_bid     <= '0;
      o_bresp   <= '0;
    end else begin
      // Read address
      if (i_arvalid && o_arready) begin
        read_burst_t burst;
        line_t       line;
        line = i_araddr[ADDR_W-1:OFFSET_W];
        check_attributes("AR", i_araddr, i_arlen, i_arsize, i_arburst, i_arcache, i_arprot);
        if (read_id_busy[i_arid]) begin
          violation($sformatf("ARID %0d reused while its burst is outstanding", i_arid));
        end
        if (writes_out.exists(line) || (i_awvalid && i_awaddr[ADDR_W-1:OFFSET_W] == line)) begin
          violation($sformatf("AR of line %h while a write of it is outstanding", line));
        end
        foreach (write_addrs[i]) begin
          if (write_addrs[i].line == line) begin
            violation($sformatf("AR of line %h while its write data is pending", line));
          end
        end
        read_id_busy[i_arid] = 1'b1;
        burst.id = i_arid;
        burst.line = line;
        burst.content = read_memory(line);
        burst.error_beat = ($urandom_range(0, 99) < r_error_pct) ?
            int'($urandom_range(0, BEATS - 1)) : -1;
        burst.ready_cycle = cycle + longint'($urandom_range(r_latency_min, r_latency_max));
        burst.next_beat = 0;
        reads.push_back(burst);
        ar_total++;
        ar_count_by_id[i_arid]++;
        if (burst.error_beat >= 0) begin
          r_error_total++;
          error_count_by_id[i_arid]++;
        end
      end

      // Read data: any ready burst may send its next beat
      if (o_rvalid && i_rready) begin
        reads[r_current].next_beat++;
        if (reads[r_current].next_beat == BEATS) begin
          read_id_busy[reads[r_current].id] = 1'b0;
          reads.delete(r_current);
        end
        r_current = -1;
      end
      if (r_current < 0) begin
        int candidates[$];
        candidates.delete();
        foreach (reads[i]) begin
          if (reads[i].ready_cycle <= cycle) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() > 0 && $urandom_range(0, 99) >= r_gap_pct) begin
          int          pick;
          read_burst_t burst;
          int          beat;
          pick = r_in_order ? candidates[0] : candidates[$urandom_range(0, candidates.size()-1)];
          burst = reads[pick];
          beat = burst.next_beat;
          r_current = pick;
          if (r_last_id >= 0 && r_last_id != int'(burst.id) && beat != 0) begin
            interleaved_beats++;
          end
          r_last_id = int'(burst.id);
          o_rvalid <= 1'b1;
          o_rid    <= burst.id;
          o_rdata  <= burst.content.data[beat];
          o_ruser  <= AXI_USER_W'(burst.content.poison[beat]);
          o_rresp  <= (beat == burst.error_beat) ? RESP_SLVERR : RESP_OKAY;
          o_rlast  <= beat == BEATS - 1;
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      // Write address
      if (i_awvalid && o_awready) begin
        write_addr_t addr;
        line_t       line;
        line = i_awaddr[ADDR_W-1:OFFSET_W];
        check_attributes("AW", i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot);
        if (write_id_busy[i_awid]) begin
          violation($sformatf("AWID %0d reused while its write is outstanding", i_awid));
        end
        if (writes_out.exists(line)) begin
          violation($sformatf("second write of line %h while the first awaits B", line));
        end
        foreach (reads[i]) begin
          if (reads[i].line == line) begin
            violation($sformatf("write of line %h while a read of it is outstanding", line));
          end
        end
        write_id_busy[i_awid] = 1'b1;
        writes_out[line]      = 1;
        addr.id               = i_awid;
        addr.line             = line;
        write_addrs.push_back(addr);
      end

      // Write data
      if (i_wvalid && o_wready) begin
        write_beat_t beat;
        beat.data = i_wdata;
        beat.user = i_wuser;
        beat.last = i_wlast;
        beat.strb = i_wstrb;
        write_beats.push_back(beat);
      end

      // A write is in memory once its address and all its beats are here
      if (write_addrs.size() > 0 && write_beats.size() >= BEATS) begin
        tb_line_t   content;
        write_rsp_t rsp;
        for (int b = 0; b < BEATS; b++) begin
          write_beat_t beat;
          beat = write_beats.pop_front();
          if (beat.strb != '1 || beat.last != (b == BEATS - 1)) begin
            violation($sformatf("W beat %0d strb=%h last=%0d", b, beat.strb, beat.last));
          end
          content.data[b]   = beat.data;
          content.poison[b] = poison_t'(beat.user);
        end
        rsp.id           = write_addrs[0].id;
        rsp.line         = write_addrs[0].line;
        rsp.ready_cycle  = cycle + longint'($urandom_range(b_latency_min, b_latency_max));
        rsp.resp         = ($urandom_range(0, 99) < b_error_pct) ? RESP_SLVERR : RESP_OKAY;
        memory[rsp.line] = content;
        write_addrs.pop_front();
        write_rsps.push_back(rsp);
        write_total++;
      end

      // Write response, any ready one
      if (o_bvalid && i_bready) begin
        write_id_busy[write_rsps[b_current].id] = 1'b0;
        writes_out.delete(write_rsps[b_current].line);
        if (write_rsps[b_current].resp != RESP_OKAY) begin
          b_error_total++;
        end
        if (b_current != 0) begin
          out_of_order_b++;
        end
        write_rsps.delete(b_current);
        b_current = -1;
      end
      if (b_current < 0) begin
        int candidates[$];
        candidates.delete();
        foreach (write_rsps[i]) begin
          if (write_rsps[i].ready_cycle <= cycle) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() > 0) begin
          b_current = candidates[$urandom_range(0, candidates.size()-1)];
          o_bvalid <= 1'b1;
          o_bid    <= write_rsps[b_current].id;
          o_bresp  <= write_rsps[b_current].resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      o_arready <= $urandom_range(0, 99) < ar_ready_pct;
      o_awready <= $urandom_range(0, 99) < aw_ready_pct;
      o_wready  <= $urandom_range(0, 99) < w_ready_pct;
    end
  end

  // Outstanding bursts, for the drain check
  function automatic int busy();
    return reads.size() + write_addrs.size() + write_beats.size() + write_rsps.size();
  endfunction

endmodule
