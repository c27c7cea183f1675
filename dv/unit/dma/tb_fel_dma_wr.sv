// Unit testbench of the DMA write side against a model of the port and a stand-in of the slice
module tb_fel_dma_wr;
  import fel_pkg::*;

  localparam int unsigned CLOCK_HALF = 5;
  localparam slice_t SLICE = 6'h15;
  localparam int unsigned SLOTS = DMA_WBUF_N;
  localparam int LAST_READ_AFTER_P3 = 5;
  localparam int DRAIN_LIMIT = 20000;
  localparam int LINE_BITS = LINE_BYTES * 8;
  localparam int ID_N = 1 << DMA_ID_W;

  localparam bit [1:0] FIXED = 2'b00;
  localparam bit [1:0] INCR = 2'b01;
  localparam bit [1:0] WRAP = 2'b10;
  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;

  typedef enum int {
    KIND_INCR      = 0,
    KIND_FIXED     = 1,
    KIND_WRAP      = 2,
    KIND_FULL      = 3,
    KIND_DECERR    = 4,
    KIND_SIZE      = 5,
    KIND_RESERVED  = 6,
    KIND_INCR_OVER = 7,
    KIND_WRAP_BAD  = 8,
    KIND_N         = 9
  } kind_e;

  typedef bit [LINE_BITS-1:0] line_data_t;
  typedef bit [LINE_BYTES-1:0] line_mask_t;

  typedef struct {
    kind_e             kind;
    bit [DMA_ID_W-1:0] id;
    addr_t             addr;
    bit [7:0]          len;
    bit [2:0]          size;
    bit [1:0]          burst;
    bit                lock;
    data_t             data[$];
    be_t               strb[$];
    bit                refused;
    bit [1:0]          resp;
    line_data_t        line_data;
    line_mask_t        line_mask;
    longint            w_first_valid;
    longint            aw_cycle;
    longint            last_w_cycle;
    int                beats_taken;
    bit                offered;
    wbuf_idx_t         slot;
    bit                b_now;
    longint            report_cycle;
    longint            complete_cycle;
    longint            b_cycle;
  } write_t;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  logic                        ready;
  logic                        awvalid;
  logic                        awready;
  logic         [DMA_ID_W-1:0] awid;
  addr_t                       awaddr;
  logic         [         7:0] awlen;
  logic         [         2:0] awsize;
  logic         [         1:0] awburst;
  logic                        wvalid;
  logic                        wready;
  data_t                       wdata;
  be_t                         wstrb;
  logic                        bvalid;
  logic                        bready;
  logic         [DMA_ID_W-1:0] bid;
  logic         [         1:0] bresp;
  logic                        op_valid;
  logic                        op_ready;
  line_t                       op_line;
  wbuf_idx_t                   op_slot;
  logic                        op_full;
  logic         [   BEATS-1:0] wbuf_re;
  wbuf_idx_t    [   BEATS-1:0] wbuf_slot;
  data_t        [   BEATS-1:0] wbuf_data;
  be_t          [   BEATS-1:0] wbuf_be;
  dma_wr_done_t                done;
  logic                        ctab_b_valid;
  wbuf_idx_t                   ctab_b_slot;
  logic                        err_valid;
  addr_t                       err_addr;
  logic         [DMA_ID_W-1:0] err_id;
  logic                        err_slverr;
  logic                        idle;

  initial clk = 1'b0;

  always #CLOCK_HALF clk = ~clk;

  fel_dma_wr u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_slice_id    (SLICE),
      .i_ready       (ready),
      .i_dma_awvalid (awvalid),
      .o_dma_awready (awready),
      .i_dma_awid    (awid),
      .i_dma_awaddr  (awaddr),
      .i_dma_awlen   (awlen),
      .i_dma_awsize  (awsize),
      .i_dma_awburst (awburst),
      .i_dma_wvalid  (wvalid),
      .o_dma_wready  (wready),
      .i_dma_wdata   (wdata),
      .i_dma_wstrb   (wstrb),
      .o_dma_bvalid  (bvalid),
      .i_dma_bready  (bready),
      .o_dma_bid     (bid),
      .o_dma_bresp   (bresp),
      .o_op_valid    (op_valid),
      .i_op_ready    (op_ready),
      .o_op_line     (op_line),
      .o_op_slot     (op_slot),
      .o_op_full     (op_full),
      .o_op_class    (),
      .i_class_map   ('0),
      .i_wbuf_re     (wbuf_re),
      .i_wbuf_slot   (wbuf_slot),
      .o_wbuf_data   (wbuf_data),
      .o_wbuf_be     (wbuf_be),
      .i_done        (done),
      .i_ctab_b_valid(ctab_b_valid),
      .i_ctab_b_slot (ctab_b_slot),
      .o_err_valid   (err_valid),
      .o_err_addr    (err_addr),
      .o_err_id      (err_id),
      .o_err_slverr  (err_slverr),
      .o_idle        (idle)
  );

  // ---------------------------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------------------------
  int     errors;
  int     checks;
  longint cycle;
  int     next_serial;
  write_t writes                [int];
  int     aw_queue              [     $];
  int     w_queue               [     $];
  int     b_expect              [  ID_N]  [$];
  int     err_expect            [     $];
  int     line_owner            [line_t];

  // Stand-in of the slice, keyed by the cycle in which an input is driven
  int     read_plan             [longint];
  int     read_check            [longint];
  int     report_plan           [longint];
  int     ctab_plan             [longint];
  bit     p0_taken              [longint];
  int     ingress               [     $];
  longint ingress_at            [     $];

  // Knobs
  bit     generate_on;
  int     outstanding_max;
  int     id_range;
  int     kind_weight           [KIND_N];
  int     aw_gap_max;
  int     w_gap_max;
  int     w_early_pct;
  int     bready_pct;
  int     op_ready_pct;
  int     park_pct;
  int     b_now_pct;
  int     ctab_delay_max;
  int     ingress_delay_max;
  bit     ready_seen;
  bit     op_valid_before;
  bit     op_taken_before;

  // Drivers
  int     aw_serial;
  int     aw_wait;
  int     w_serial;
  int     w_beat;
  int     w_wait;

  // Coverage
  int     cover_kind            [KIND_N];
  int     cover_w_first;
  int     cover_full;
  int     cover_reuse_hold;
  int     cover_reuse_b;
  int     cover_slots_full;
  int     cover_same_cycle;
  int     cover_order_wait;
  int     cover_lock;
  int     cover_reads;
  int     cover_mid_burst_reset;
  int     cover_first_cycle;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0d: %s", cycle, what);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference: the burst rules of the interface
  // ---------------------------------------------------------------------------------------------
  function automatic bit [1:0] expected_resp(addr_t addr, bit [7:0] len, bit [2:0] size,
                                             bit [1:0] burst);
    longint s;
    longint n;
    longint a;
    longint last;
    a = longint'(addr);
    n = longint'(len) + 1;
    s = longint'(1) << size;
    if (addr[11:6] != SLICE) return DECERR;
    if (size > 4) return SLVERR;
    if (burst == 2'b11) return SLVERR;
    if (burst == INCR) begin
      last = (a / s) * s + n * s - 1;
      if (last / 64 != a / 64) return SLVERR;
    end
    if (burst == WRAP) begin
      if (!(n inside {2, 4, 8, 16}) || (a % s) != 0 || n * s > 64) return SLVERR;
    end
    return OKAY;
  endfunction

  // Address of beat i by the AXI formulas
  function automatic longint beat_address(input write_t w, int i);
    longint s;
    longint n;
    longint a;
    longint base;
    a = longint'(w.addr);
    n = longint'(w.len) + 1;
    s = longint'(1) << w.size;
    case (w.burst)
      FIXED: return a;
      INCR:  return (i == 0) ? a : (a / s) * s + longint'(i) * s;
      default: begin
        base = (a / (n * s)) * (n * s);
        return base + ((a - base + longint'(i) * s) % (n * s));
      end
    endcase
  endfunction

  function automatic void merge_line(ref write_t w);
    longint a;
    longint s;
    longint container_end;
    int     lane;
    int     pos;
    w.line_data = '0;
    w.line_mask = '0;
    s = longint'(1) << w.size;
    for (int i = 0; i <= int'(w.len); i++) begin
      a = beat_address(w, i);
      container_end = (a / s) * s + s - 1;
      for (longint byte_addr = a; byte_addr <= container_end; byte_addr++) begin
        lane = int'(byte_addr % 16);
        pos  = int'(byte_addr % 64);
        if (byte_addr / 64 != longint'(w.addr) / 64) begin
          $display("ERROR %0d: testbench built an accepted beat outside its line", cycle);
          errors++;
        end
        if (w.strb[i][lane]) begin
          w.line_data[pos*8+:8] = w.data[i][lane*8+:8];
          w.line_mask[pos]      = 1'b1;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------------------------
  function automatic kind_e pick_kind();
    int total;
    int roll;
    total = 0;
    for (int k = 0; k < KIND_N; k++) total += kind_weight[k];
    roll = $urandom_range(0, total - 1);
    for (int k = 0; k < KIND_N; k++) begin
      if (roll < kind_weight[k]) return kind_e'(k);
      roll -= kind_weight[k];
    end
    return KIND_INCR;
  endfunction

  function automatic be_t random_strobe(int pct_full);
    int roll;
    roll = $urandom_range(0, 99);
    if (roll < pct_full) return '1;
    if (roll < pct_full + 10) return be_t'(1) << $urandom_range(0, BE_W - 1);
    if (roll < pct_full + 14) return '0;
    return be_t'($urandom());
  endfunction

  // A line of this slice that no write in flight uses
  function automatic addr_t fresh_line();
    addr_t addr;
    line_t line;
    do begin
      addr = addr_t'({$urandom(), $urandom()});
      addr[11:6] = SLICE;
      addr[5:0] = '0;
      line = addr[ADDR_W-1:OFFSET_W];
    end while (line_owner.exists(
        line
    ));
    return addr;
  endfunction

  function automatic void shape(ref write_t w);
    int size;
    int s;
    int n;
    int offset;
    int count_log;
    int max_n;
    w.burst = INCR;
    w.size  = 3'd4;
    w.len   = 8'd0;
    case (w.kind)
      KIND_INCR: begin
        size        = $urandom_range(0, 4);
        s           = 1 << size;
        offset      = $urandom_range(0, 63);
        max_n       = (64 - (offset / s) * s) / s;
        n           = ($urandom_range(0, 3) == 0) ? max_n : $urandom_range(1, max_n);
        w.addr[5:0] = 6'(offset);
        w.size      = 3'(size);
        w.len       = 8'(n - 1);
      end
      KIND_FIXED: begin
        w.burst = FIXED;
        w.size = 3'($urandom_range(0, 4));
        w.addr[5:0] = 6'($urandom_range(0, 63));
        w.len = 8'(($urandom_range(0, 7) == 0) ? $urandom_range(16, 40) : $urandom_range(0, 15));
      end
      KIND_WRAP: begin
        w.burst = WRAP;
        count_log = $urandom_range(1, 4);
        size = $urandom_range(0, (6 - count_log) < 4 ? 6 - count_log : 4);
        w.size = 3'(size);
        w.len = 8'((1 << count_log) - 1);
        w.addr[5:0] = 6'($urandom_range(0, 63) & ~((1 << size) - 1));
      end
      KIND_FULL: begin
        case ($urandom_range(
            0, 4
        ))
          0: begin
            w.size = 3'd4;
            w.len  = 8'd3;
          end
          1: begin
            w.burst = WRAP;
            w.size = 3'd3;
            w.len = 8'd7;
            w.addr[5:0] = 6'(8 * $urandom_range(0, 7));
          end
          2: begin
            w.burst = WRAP;
            w.size = 3'd4;
            w.len = 8'd3;
            w.addr[5:0] = 6'(16 * $urandom_range(0, 3));
          end
          3: begin
            w.size = 3'd0;
            w.len  = 8'd63;
          end
          default: begin
            w.size = 3'd2;
            w.len  = 8'd15;
          end
        endcase
      end
      KIND_DECERR: begin
        w.addr[11:6] = SLICE ^ 6'($urandom_range(1, 63));
        w.burst = 2'($urandom_range(0, 3));
        w.size = 3'($urandom_range(0, 7));
        w.len = 8'($urandom_range(0, 20));
        w.addr[5:0] = 6'($urandom_range(0, 63));
      end
      KIND_SIZE: begin
        w.size = 3'($urandom_range(5, 7));
        w.burst = 2'($urandom_range(0, 2));
        w.len = 8'($urandom_range(0, 7));
        w.addr[5:0] = 6'($urandom_range(0, 63));
      end
      KIND_RESERVED: begin
        w.burst = 2'b11;
        w.size = 3'($urandom_range(0, 4));
        w.len = 8'($urandom_range(0, 7));
        w.addr[5:0] = 6'($urandom_range(0, 63));
      end
      KIND_INCR_OVER: begin
        size        = $urandom_range(0, 4);
        s           = 1 << size;
        offset      = $urandom_range(0, 63);
        max_n       = (64 - (offset / s) * s) / s;
        n           = ($urandom_range(0, 3) == 0) ? $urandom_range(max_n + 1, 256) : max_n + 1;
        w.addr[5:0] = 6'(offset);
        w.size      = 3'(size);
        w.len       = 8'(n - 1);
      end
      default: begin
        w.burst = WRAP;
        case ($urandom_range(
            0, 2
        ))
          0: begin
            w.size = 3'($urandom_range(0, 2));
            w.len = 8'($urandom_range(0, 1) ? 2 : $urandom_range(4, 6));
            w.addr[5:0] = 6'($urandom_range(0, 63) & ~((1 << w.size) - 1));
          end
          1: begin
            w.size = 3'($urandom_range(1, 4));
            w.len = 8'(1);
            w.addr[5:0] = 6'(($urandom_range(0, 63) & ~((1 << w.size) - 1)) | 1);
          end
          default: begin
            w.size = 3'd3;
            w.len = 8'd15;
            w.addr[5:0] = 6'(8 * $urandom_range(0, 7));
          end
        endcase
      end
    endcase
  endfunction

  function automatic void add_write(kind_e kind);
    write_t w;
    int     full_pct;
    w.kind = kind;
    w.id   = DMA_ID_W'($urandom_range(0, id_range - 1));
    w.lock = $urandom_range(0, 7) == 0;
    w.addr = fresh_line();
    shape(w);
    full_pct = (kind == KIND_FULL) ? 100 : 50;
    for (int i = 0; i <= int'(w.len); i++) begin
      w.data.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
      w.strb.push_back(random_strobe(full_pct));
    end
    w.resp    = expected_resp(w.addr, w.len, w.size, w.burst);
    w.refused = w.resp != OKAY;
    if (w.refused != (kind >= KIND_DECERR)) begin
      fail($sformatf("testbench shaped a write of kind %0d with response %0d", kind, w.resp));
    end
    if (!w.refused) merge_line(w);
    w.w_first_valid                       = -1;
    w.aw_cycle                            = -1;
    w.last_w_cycle                        = -1;
    w.beats_taken                         = 0;
    w.offered                             = 1'b0;
    w.report_cycle                        = -1;
    w.complete_cycle                      = -1;
    w.b_cycle                             = -1;
    writes[next_serial]                   = w;
    line_owner[w.addr[ADDR_W-1:OFFSET_W]] = next_serial;
    aw_queue.push_back(next_serial);
    w_queue.push_back(next_serial);
    cover_kind[kind]++;
    if (w.lock) cover_lock++;
    next_serial++;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Slot occupancy by the release rule
  // ---------------------------------------------------------------------------------------------

  // Last cycle a write holds its slot: its B handshake, and for an accepted write also five
  // cycles after its P3 report. -1 while not known.
  function automatic longint release_cycle(input write_t w);
    if (w.b_cycle < 0) return -1;
    if (w.refused) return w.b_cycle;
    return (w.b_cycle > w.report_cycle + LAST_READ_AFTER_P3) ? w.b_cycle
                                                             : w.report_cycle + LAST_READ_AFTER_P3;
  endfunction

  function automatic int slots_in_use(longint at);
    int     used;
    longint last;
    used = 0;
    foreach (writes[serial]) begin
      if (writes[serial].aw_cycle >= 0 && writes[serial].aw_cycle < at) begin
        last = release_cycle(writes[serial]);
        if (last < 0 || last >= at) used++;
      end
    end
    return used;
  endfunction

  function automatic bit slot_held(wbuf_idx_t slot, int except);
    foreach (writes[serial]) begin
      if (serial != except && !writes[serial].refused && writes[serial].offered
          && writes[serial].slot == slot) begin
        if (release_cycle(writes[serial]) < 0 || release_cycle(writes[serial]) >= cycle) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stand-in of the slice
  // ---------------------------------------------------------------------------------------------
  function automatic bit reads_free(longint p0, bit full, bit performs);
    if (p0_taken.exists(p0)) return 1'b0;
    for (int bank = 0; bank < BEATS; bank++) begin
      if (full && (performs || bank < 2)) begin
        if (read_plan.exists((p0 + 1 + bank) * BEATS + bank)) return 1'b0;
      end
      if (!full && performs) begin
        if (read_plan.exists((p0 + 5 + bank) * BEATS + bank)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // One pass from P0. A whole-line write reads banks 0 and 1 in P1 and P2 on every pass, and
  // banks 2 and 3 in P3 and P3 + 1 on the pass that performs it. A merged write reads bank k in
  // P3 + 2 + k. The pass that performs reports in P3.
  function automatic longint plan_pass(int serial, longint earliest, bit performs);
    longint p0;
    bit     full;
    full = &writes[serial].line_mask;
    p0   = earliest;
    while (!reads_free(p0, full, performs)) p0++;
    p0_taken[p0] = 1'b1;
    for (int bank = 0; bank < BEATS; bank++) begin
      if (full && (performs || bank < 2)) read_plan[(p0+1+bank)*BEATS+bank] = serial;
      if (!full && performs) read_plan[(p0+5+bank)*BEATS+bank] = serial;
    end
    if (performs) begin
      report_plan[p0+3] = serial;
    end
    return p0;
  endfunction

  function automatic void plan_operation(int serial, longint taken);
    longint p0;
    p0 = taken + 1 + longint'($urandom_range(0, ingress_delay_max));
    if ($urandom_range(0, 99) < park_pct) begin
      p0 = plan_pass(serial, p0, 1'b0);
      p0 = p0 + 1 + longint'($urandom_range(0, 40));
    end
    void'(plan_pass(serial, p0, 1'b1));
    writes[serial].b_now = $urandom_range(0, 99) < b_now_pct;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Checks of one cycle's outputs
  // ---------------------------------------------------------------------------------------------
  task automatic check_read_data();
    for (int bank = 0; bank < BEATS; bank++) begin
      longint key;
      key = cycle * BEATS + bank;
      if (read_check.exists(key)) begin
        write_t w;
        be_t    mask;
        w    = writes[read_check[key]];
        mask = w.line_mask[bank*BE_W+:BE_W];
        checks++;
        cover_reads++;
        if (wbuf_be[bank] !== mask) begin
          fail(
              $sformatf(
              "write %0d bank %0d: mask %h, expected %h", read_check[key], bank, wbuf_be[bank], mask
              ));
        end
        for (int lane = 0; lane < BE_W; lane++) begin
          if (mask[lane] && wbuf_data[bank][lane*8+:8] !== w.line_data[(bank*BE_W+lane)*8+:8]) begin
            fail($sformatf(
                 "write %0d bank %0d lane %0d: data %h, expected %h",
                 read_check[key],
                 bank,
                 lane,
                 wbuf_data[bank][lane*8+:8],
                 w.line_data[(bank*BE_W+lane)*8+:8]
                 ));
          end
        end
        read_check.delete(key);
      end
    end
  endtask

  task automatic check_channels();
    int in_use;
    bit want_w;
    bit want_b;

    if (awready === 1'bx || wready === 1'bx || bvalid === 1'bx || op_valid === 1'bx
        || err_valid === 1'bx || idle === 1'bx) begin
      fail("unknown handshake output");
    end

    // AWREADY exactly while a slot is free by the release rule, from the first cycle the array is
    // clear, like ARREADY
    in_use = slots_in_use(cycle);
    if (in_use == int'(SLOTS)) cover_slots_full++;
    if (awready && in_use >= int'(SLOTS)) fail("AWREADY with every slot in use");
    if (ready && !awready && in_use < int'(SLOTS)) begin
      fail($sformatf("AWREADY low with %0d of %0d slots in use", in_use, SLOTS));
    end
    if (!ready && awready) fail("AWREADY before the array clear");
    if (!ready_seen && (wready || bvalid)) begin
      fail("a DMA channel active before the array clear");
    end

    // WREADY exactly while a taken AW still expects beats
    want_w = 1'b0;
    foreach (writes[serial]) begin
      if (writes[serial].aw_cycle >= 0 && writes[serial].aw_cycle < cycle
          && writes[serial].beats_taken <= int'(writes[serial].len)) begin
        want_w = 1'b1;
      end
    end
    if (ready_seen && wready !== want_w) begin
      fail($sformatf("WREADY %0d, expected %0d", wready, want_w));
    end

    // BVALID at the latest in the cycle after a completion the stand-in drove
    want_b = 1'b0;
    foreach (writes[serial]) begin
      if (!writes[serial].refused && writes[serial].complete_cycle >= 0
          && writes[serial].complete_cycle < cycle && writes[serial].b_cycle < 0) begin
        want_b = 1'b1;
      end
    end
    if (want_b && !bvalid) fail("no B although a write has completed");
  endtask

  task automatic take_aw();
    write_t w;
    w = writes[aw_serial];
    checks++;
    w.aw_cycle = cycle;
    writes[aw_serial] = w;
    b_expect[w.id].push_back(aw_serial);
    if (w.refused) err_expect.push_back(aw_serial);
    if (w.w_first_valid >= 0 && w.w_first_valid < cycle) cover_w_first++;

    // A slot reused at the first cycle the release rule allows
    foreach (writes[serial]) begin
      if (serial != aw_serial && release_cycle(writes[serial]) == cycle - 1) begin
        if (!writes[serial].refused
            && writes[serial].report_cycle + LAST_READ_AFTER_P3 > writes[serial].b_cycle) begin
          cover_reuse_hold++;
        end else begin
          cover_reuse_b++;
        end
      end
    end
  endtask

  task automatic take_w();
    write_t w;
    int     serial;
    serial = w_serial;
    w = writes[serial];
    checks++;
    if (w.aw_cycle < 0 || w.aw_cycle >= cycle) begin
      fail($sformatf("W beat of write %0d taken before its AW", serial));
    end
    w.beats_taken++;
    if (w.beats_taken > int'(w.len)) w.last_w_cycle = cycle;
    writes[serial] = w;
  endtask

  // Eligible for the offer register in cycle at: all beats in, and every earlier write of its
  // AWID completed. Writes behind a refused one are left out, because a refusal completes inside
  // the unit at a time we do not see.
  function automatic bit eligible_at(int serial, longint at);
    write_t w;
    w = writes[serial];
    if (w.refused || w.last_w_cycle < 0 || w.last_w_cycle >= at - 1) return 1'b0;
    for (int position = 0; position < b_expect[w.id].size(); position++) begin
      write_t earlier;
      if (b_expect[w.id][position] == serial) break;
      earlier = writes[b_expect[w.id][position]];
      if (earlier.refused || earlier.complete_cycle < 0 || earlier.complete_cycle >= at - 1) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A new offer names the oldest write that could have been loaded in the cycle before
  task automatic check_new_offer();
    int    serial;
    line_t line;
    line = op_line;
    if (!line_owner.exists(line)) return;
    serial = line_owner[line];
    foreach (writes[other]) begin
      if (writes[other].aw_cycle >= 0 && writes[other].aw_cycle < writes[serial].aw_cycle
          && !writes[other].offered && eligible_at(
              other, cycle
          )) begin
        fail($sformatf("write %0d offered ahead of the older write %0d", serial, other));
      end
    end
  endtask

  task automatic take_op();
    line_t  line;
    int     serial;
    write_t w;
    checks++;
    line = op_line;
    if (!line_owner.exists(line)) begin
      fail($sformatf("offer of line %h that no write holds", line));
      return;
    end
    serial = line_owner[line];
    w = writes[serial];
    if (w.refused) fail($sformatf("refused write %0d offered", serial));
    if (w.offered) fail($sformatf("write %0d offered twice", serial));
    if (w.last_w_cycle < 0 || w.last_w_cycle >= cycle) begin
      fail($sformatf("write %0d offered before its last W beat", serial));
    end
    if (op_full !== (&w.line_mask)) begin
      fail($sformatf("write %0d offered with full %0d, mask %h", serial, op_full, w.line_mask));
    end
    if (slot_held(op_slot, serial)) begin
      fail($sformatf("write %0d offered in slot %0d, which another write holds", serial, op_slot));
    end

    // Every earlier write of the AWID has completed
    for (int position = 0; position < b_expect[w.id].size(); position++) begin
      write_t earlier;
      if (b_expect[w.id][position] == serial) break;
      earlier = writes[b_expect[w.id][position]];
      cover_order_wait++;
      if (!earlier.refused && (earlier.complete_cycle < 0 || earlier.complete_cycle >= cycle)) begin
        fail($sformatf(
             "write %0d offered before write %0d of AWID %0d completed",
             serial,
             b_expect[w.id][position],
             w.id
             ));
      end
      if (earlier.refused && (earlier.last_w_cycle < 0 || earlier.last_w_cycle >= cycle)) begin
        fail($sformatf(
             "write %0d offered before refused write %0d of AWID %0d had its beats",
             serial,
             b_expect[w.id][position],
             w.id
             ));
      end
    end

    if (&w.line_mask) cover_full++;
    w.offered = 1'b1;
    w.slot = op_slot;
    writes[serial] = w;
    ingress.push_back(serial);
    ingress_at.push_back(cycle);
  endtask

  task automatic take_b();
    int     serial;
    write_t w;
    checks++;
    if ($isunknown(bid) || $isunknown(bresp)) begin
      fail("unknown BID or BRESP");
      return;
    end
    if (b_expect[bid].size() == 0) begin
      fail($sformatf("B of AWID %0d with no write outstanding", bid));
      return;
    end
    serial = b_expect[bid].pop_front();
    w = writes[serial];
    if (bresp !== w.resp) begin
      fail($sformatf("write %0d: BRESP %0d, expected %0d", serial, bresp, w.resp));
    end
    if (w.last_w_cycle < 0 || w.last_w_cycle >= cycle) begin
      fail($sformatf("write %0d answered before its last W beat", serial));
    end
    if (!w.refused && (w.complete_cycle < 0 || w.complete_cycle >= cycle)) begin
      fail($sformatf("write %0d answered before it completed", serial));
    end
    w.b_cycle = cycle;
    writes[serial] = w;
  endtask

  task automatic check_err();
    int     serial;
    write_t w;
    if (err_expect.size() != 0 && writes[err_expect[0]].aw_cycle == cycle - 1 && !err_valid) begin
      fail($sformatf("refused write %0d not reported", err_expect[0]));
    end
    if (!err_valid) return;
    checks++;
    if (err_expect.size() == 0) begin
      fail("refusal reported with none expected");
      return;
    end
    serial = err_expect.pop_front();
    w = writes[serial];
    if (w.aw_cycle != cycle - 1) fail($sformatf("write %0d reported late", serial));
    if (err_addr !== w.addr || err_id !== w.id || err_slverr !== (w.resp == SLVERR)) begin
      fail($sformatf(
           "refusal of write %0d reported as %h/%0d/%0d, expected %h/%0d/%0d",
           serial,
           err_addr,
           err_id,
           err_slverr,
           w.addr,
           w.id,
           w.resp == SLVERR
           ));
    end
  endtask

  // Writes whose B has left and whose slot has been released leave the model
  task automatic retire();
    int done_serials[$];
    foreach (writes[serial]) begin
      longint last;
      last = release_cycle(writes[serial]);
      if (last >= 0 && last < cycle - 1 && writes[serial].aw_cycle >= 0) begin
        done_serials.push_back(serial);
      end
    end
    foreach (done_serials[i]) begin
      line_owner.delete(writes[done_serials[i]].addr[ADDR_W-1:OFFSET_W]);
      writes.delete(done_serials[i]);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Inputs for the next cycle
  // ---------------------------------------------------------------------------------------------
  task automatic drive();
    longint next;
    bit     report_b_now;
    next = cycle + 1;

    // Traffic
    if (generate_on && (aw_queue.size() + w_queue.size() < 4)
        && (writes.num() < outstanding_max)) begin
      add_write(pick_kind());
    end

    // AW, never waiting for WREADY
    if (!(awvalid && !awready)) begin
      awvalid <= 1'b0;
      if (aw_wait > 0) begin
        aw_wait--;
      end else if (aw_queue.size() != 0) begin
        write_t w;
        aw_serial = aw_queue.pop_front();
        w = writes[aw_serial];
        awvalid <= 1'b1;
        awid <= w.id;
        awaddr <= w.addr;
        awlen <= w.len;
        awsize <= w.size;
        awburst <= w.burst;
        aw_wait = $urandom_range(0, aw_gap_max);
      end
    end

    // W beats in AW order, possibly ahead of their AW
    if (!(wvalid && !wready)) begin
      wvalid <= 1'b0;
      if (w_wait > 0) begin
        w_wait--;
      end else if (w_queue.size() != 0) begin
        if (w_serial != w_queue[0]) begin
          w_serial = w_queue[0];
          w_beat   = 0;
        end
        if (writes[w_serial].aw_cycle >= 0 || aw_serial == w_serial || $urandom_range(
                0, 99
            ) < w_early_pct) begin
          write_t w;
          w = writes[w_serial];
          wvalid <= 1'b1;
          wdata  <= w.data[w_beat];
          wstrb  <= w.strb[w_beat];
          if (w.w_first_valid < 0) begin
            w.w_first_valid  = next;
            writes[w_serial] = w;
          end
          w_beat++;
          if (w_beat > int'(w.len)) begin
            void'(w_queue.pop_front());
          end
          w_wait = $urandom_range(0, w_gap_max);
        end
      end
    end

    bready   <= $urandom_range(0, 99) < bready_pct;

    // Ingress: the offer is taken at random, and an operation enters P0 some cycles later
    op_ready <= $urandom_range(0, 99) < op_ready_pct;
    while (ingress.size() != 0) begin
      int     serial;
      longint taken;
      serial = ingress.pop_front();
      taken  = ingress_at.pop_front();
      plan_operation(serial, taken);
    end

    // Reads and their checks one cycle later
    for (int bank = 0; bank < BEATS; bank++) begin
      longint key;
      key = next * BEATS + bank;
      wbuf_re[bank]   <= 1'b0;
      wbuf_slot[bank] <= wbuf_idx_t'($urandom());
      if (read_plan.exists(key)) begin
        wbuf_re[bank]   <= 1'b1;
        wbuf_slot[bank] <= writes[read_plan[key]].slot;
        read_check[(next+1)*BEATS+bank] = read_plan[key];
        read_plan.delete(key);
      end
    end

    // P3 report, and the coherence retirement of a write that had copies
    report_b_now = 1'b0;
    done <= '0;
    done.slot <= wbuf_idx_t'($urandom());
    if (report_plan.exists(next)) begin
      int     serial;
      longint retire_at;
      serial = report_plan[next];
      done.valid <= 1'b1;
      done.slot  <= writes[serial].slot;
      done.b_now <= writes[serial].b_now;
      report_b_now = writes[serial].b_now;
      writes[serial].report_cycle = next;
      if (writes[serial].b_now) begin
        writes[serial].complete_cycle = next;
      end else begin
        retire_at = next + 1 + longint'($urandom_range(0, ctab_delay_max));
        while (ctab_plan.exists(retire_at)) retire_at++;
        ctab_plan[retire_at] = serial;
      end
      report_plan.delete(next);
    end
    ctab_b_valid <= 1'b0;
    ctab_b_slot  <= wbuf_idx_t'($urandom());
    if (ctab_plan.exists(next)) begin
      int serial;
      serial = ctab_plan[next];
      ctab_b_valid <= 1'b1;
      ctab_b_slot  <= writes[serial].slot;
      writes[serial].complete_cycle = next;
      if (report_b_now) cover_same_cycle++;
      ctab_plan.delete(next);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Clocked model
  // ---------------------------------------------------------------------------------------------
  // The block sees the outputs of the cycle that ends at this edge, and drives the next one
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_seen      = 1'b0;
      op_valid_before = 1'b0;
      op_taken_before = 1'b0;
    end else begin
      check_read_data();
      check_channels();
      if (awvalid && awready) take_aw();
      if (wvalid && wready) take_w();
      if (op_valid && !(op_valid_before && !op_taken_before)) check_new_offer();
      op_valid_before = op_valid;
      op_taken_before = op_valid && op_ready;
      if (op_valid && op_ready) take_op();
      if (bvalid && bready) take_b();
      check_err();
      retire();
      ready_seen = ready;
      drive();
    end
    cycle++;
  end

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------
  task automatic clear_model();
    writes.delete();
    aw_queue.delete();
    w_queue.delete();
    for (int id = 0; id < ID_N; id++) b_expect[id].delete();
    err_expect.delete();
    line_owner.delete();
    read_plan.delete();
    read_check.delete();
    report_plan.delete();
    ctab_plan.delete();
    p0_taken.delete();
    ingress.delete();
    ingress_at.delete();
    aw_serial = -1;
    aw_wait   = 0;
    w_serial  = -1;
    w_beat    = 0;
    w_wait    = 0;
  endtask

  task automatic idle_inputs();
    awvalid      <= 1'b0;
    awid         <= '0;
    awaddr       <= '0;
    awlen        <= '0;
    awsize       <= '0;
    awburst      <= '0;
    wvalid       <= 1'b0;
    wdata        <= '0;
    wstrb        <= '0;
    bready       <= 1'b0;
    op_ready     <= 1'b0;
    wbuf_re      <= '0;
    wbuf_slot    <= '0;
    done         <= '0;
    ctab_b_valid <= 1'b0;
    ctab_b_slot  <= '0;
  endtask

  task automatic set_kinds(int incr, int fixed, int wrap, int full, int refused);
    kind_weight[KIND_INCR]      = incr;
    kind_weight[KIND_FIXED]     = fixed;
    kind_weight[KIND_WRAP]      = wrap;
    kind_weight[KIND_FULL]      = full;
    kind_weight[KIND_DECERR]    = refused;
    kind_weight[KIND_SIZE]      = refused;
    kind_weight[KIND_RESERVED]  = refused;
    kind_weight[KIND_INCR_OVER] = refused;
    kind_weight[KIND_WRAP_BAD]  = refused;
  endtask

  task automatic set_pace(int aw_gap, int w_gap, int w_early, int b_pct, int op_pct, int park,
                          int b_now, int ctab_delay, int ingress_delay);
    aw_gap_max        = aw_gap;
    w_gap_max         = w_gap;
    w_early_pct       = w_early;
    bready_pct        = b_pct;
    op_ready_pct      = op_pct;
    park_pct          = park;
    b_now_pct         = b_now;
    ctab_delay_max    = ctab_delay;
    ingress_delay_max = ingress_delay;
  endtask

  // Reset, with the array clear some cycles later. With first_access, an AW and its first W beat
  // are on the port in the first cycle after reset.
  task automatic do_reset(int clear_delay, bit first_access);
    @(negedge clk);
    rst_n = 1'b0;
    ready = 1'b0;
    idle_inputs();
    clear_model();
    repeat (3) @(negedge clk);
    if (first_access) begin
      add_write(KIND_INCR);
      aw_serial                      = aw_queue.pop_front();
      awvalid                        = 1'b1;
      awid                           = writes[aw_serial].id;
      awaddr                         = writes[aw_serial].addr;
      awlen                          = writes[aw_serial].len;
      awsize                         = writes[aw_serial].size;
      awburst                        = writes[aw_serial].burst;
      w_serial                       = w_queue[0];
      w_beat                         = 1;
      wvalid                         = 1'b1;
      wdata                          = writes[w_serial].data[0];
      wstrb                          = writes[w_serial].strb[0];
      writes[w_serial].w_first_valid = cycle;
      if (writes[w_serial].len == 0) void'(w_queue.pop_front());
      cover_first_cycle++;
    end
    rst_n = 1'b1;
    if (clear_delay == 0) begin
      ready = 1'b1;
    end else begin
      repeat (clear_delay) @(negedge clk);
      ready = 1'b1;
    end
  endtask

  function automatic bit drained();
    return writes.num() == 0 && aw_queue.size() == 0 && w_queue.size() == 0
        && read_plan.num() == 0 && read_check.num() == 0 && report_plan.num() == 0
        && ctab_plan.num() == 0 && ingress.size() == 0;
  endfunction

  task automatic drain(string phase);
    int waited;
    generate_on = 1'b0;
    waited = 0;
    while (!drained() && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      bready_pct   = 100;
      op_ready_pct = 100;
      waited++;
    end
    repeat (4) @(negedge clk);
    if (!drained()) begin
      fail($sformatf("%s: traffic did not drain (%0d writes left)", phase, writes.num()));
      foreach (writes[serial]) begin
        $display("  write %0d id %0d aw %0d beats %0d offered %0d report %0d complete %0d b %0d",
                 serial, writes[serial].id, writes[serial].aw_cycle, writes[serial].beats_taken,
                 writes[serial].offered, writes[serial].report_cycle,
                 writes[serial].complete_cycle, writes[serial].b_cycle);
      end
    end
    if (!idle) fail($sformatf("%s: not idle after the drain", phase));
    if (!awready) fail($sformatf("%s: AWREADY low after the drain", phase));
  endtask

  task automatic run(string phase, int cycles);
    generate_on = 1'b1;
    repeat (cycles) @(negedge clk);
    drain(phase);
    $display("tb_fel_dma_wr: %s done at cycle %0d, %0d writes so far", phase, cycle, next_serial);
  endtask

  // Every kind and size once, one at a time
  task automatic run_directed();
    set_pace(0, 0, 0, 100, 100, 0, 100, 4, 0);
    id_range = 4;
    for (int k = 0; k < KIND_N; k++) begin
      for (int repeat_count = 0; repeat_count < 12; repeat_count++) begin
        add_write(kind_e'(k));
        repeat (2) @(negedge clk);
      end
    end
    drain("directed");
  endtask

  // Reset while a burst is half through the W channel, then traffic again
  task automatic run_reset_in_burst(bit first_access, int clear_delay);
    int waited;
    set_pace(1, 1, 50, 70, 60, 30, 60, 30, 6);
    generate_on = 1'b1;
    repeat ($urandom_range(50, 300)) @(negedge clk);
    waited = 0;
    while (!(w_beat > 0 && w_queue.size() != 0 && writes.exists(
        w_queue[0]
    ) && w_beat <= int'(writes[w_queue[0]].len)) && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (waited < 5000) cover_mid_burst_reset++;
    generate_on = 1'b0;
    do_reset(clear_delay, first_access);
    run("after reset", 1500);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    next_serial = 0;
    rst_n = 1'b0;
    ready = 1'b0;
    generate_on = 1'b0;
    ready_seen = 1'b0;
    outstanding_max = 24;
    id_range = 4;
    set_kinds(30, 10, 15, 15, 3);
    set_pace(2, 2, 50, 70, 60, 30, 60, 30, 6);
    foreach (cover_kind[k]) cover_kind[k] = 0;
    cover_w_first = 0;
    cover_full = 0;
    cover_reuse_hold = 0;
    cover_reuse_b = 0;
    cover_slots_full = 0;
    cover_same_cycle = 0;
    cover_order_wait = 0;
    cover_lock = 0;
    cover_reads = 0;
    cover_mid_burst_reset = 0;
    cover_first_cycle = 0;
    idle_inputs();
    clear_model();

    // Array clear after reset, with the first AW waiting on the port
    do_reset(12, 1'b1);
    run_directed();

    // Random traffic, balanced, then each channel held back in turn
    set_pace(2, 2, 50, 70, 60, 30, 60, 30, 6);
    run("random", 6000);
    set_pace(0, 0, 80, 100, 100, 10, 80, 4, 0);
    run("fast", 4000);
    set_pace(0, 0, 30, 15, 80, 20, 60, 20, 2);
    run("slow B", 4000);
    set_pace(0, 1, 30, 90, 10, 20, 60, 20, 2);
    run("slow ingress", 4000);
    set_pace(6, 0, 90, 90, 90, 50, 20, 60, 10);
    run("W first, long invalidations", 4000);
    id_range = 1;
    set_pace(0, 0, 50, 80, 80, 20, 60, 10, 2);
    run("one AWID", 3000);
    id_range = 16;
    set_kinds(20, 10, 10, 10, 10);
    run("every AWID, many refusals", 3000);
    id_range = 4;
    set_kinds(30, 10, 15, 15, 3);

    // Reset in mid-burst, with an access in the first cycle after it
    set_pace(1, 1, 50, 70, 60, 30, 60, 30, 6);
    run_reset_in_burst(1'b1, 0);
    run_reset_in_burst(1'b1, 7);
    run_reset_in_burst(1'b0, 0);

    $display(
        "tb_fel_dma_wr: kinds incr %0d fixed %0d wrap %0d full %0d decerr %0d size %0d reserved %0d incr-over %0d wrap-bad %0d",
        cover_kind[KIND_INCR], cover_kind[KIND_FIXED], cover_kind[KIND_WRAP],
        cover_kind[KIND_FULL], cover_kind[KIND_DECERR], cover_kind[KIND_SIZE],
        cover_kind[KIND_RESERVED], cover_kind[KIND_INCR_OVER], cover_kind[KIND_WRAP_BAD]);
    $display(
        "tb_fel_dma_wr: W first %0d, full offers %0d, reuse after read hold %0d, after B %0d, all slots in use %0d, ctab with P3 %0d, AWID waits %0d, exclusive %0d, reads %0d, mid-burst resets %0d, first-cycle accesses %0d",
        cover_w_first, cover_full, cover_reuse_hold, cover_reuse_b, cover_slots_full,
        cover_same_cycle, cover_order_wait, cover_lock, cover_reads, cover_mid_burst_reset,
        cover_first_cycle);
    for (int k = 0; k < KIND_N; k++) begin
      if (cover_kind[k] == 0) fail($sformatf("no write of kind %0d", k));
    end
    if (cover_w_first == 0 || cover_full == 0 || cover_reuse_hold == 0 || cover_reuse_b == 0
        || cover_slots_full == 0 || cover_same_cycle == 0 || cover_order_wait == 0
        || cover_lock == 0 || cover_reads == 0 || cover_mid_burst_reset < 3
        || cover_first_cycle < 3) begin
      fail("a required case was not exercised");
    end
    if (checks < 10000) fail($sformatf("only %0d checks ran", checks));

    if (errors == 0) begin
      $display("TEST PASSED dma_wr (%0d checks)", checks);
    end else begin
      $display("TEST FAILED dma_wr (%0d errors in %0d checks)", errors, checks);
      $error("tb_fel_dma_wr: failed");
    end
    $finish;
  end

  initial begin
    #20_000_000;
    $display("TEST FAILED dma_wr (timeout)");
    $error("tb_fel_dma_wr: timeout");
    $finish;
  end

endmodule
