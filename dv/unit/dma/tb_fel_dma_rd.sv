// Unit testbench of the DMA read side against a model of the DMA slave port's read rules
module tb_fel_dma_rd;
  import fel_pkg::*;

  localparam int unsigned CLOCK_HALF = 5;
  localparam int unsigned SLOTS = 32;
  localparam int unsigned ID_COUNT = 16;
  localparam longint TIMEOUT_CYCLES = 2_000_000;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] EXOKAY = 2'b01;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;
  localparam bit [1:0] FIXED = 2'b00;
  localparam bit [1:0] INCR = 2'b01;
  localparam bit [1:0] WRAP = 2'b10;

  typedef enum int {
    K_INCR,
    K_FIXED,
    K_WRAP,
    K_DECERR,
    K_SIZE,
    K_BURST3,
    K_INCR_OVER,
    K_WRAP_LEN,
    K_WRAP_ALIGN,
    K_WRAP_SPAN,
    K_COUNT
  } kind_e;

  // A burst as the master sends it
  typedef struct {
    kind_e     kind;
    bit [3:0]  id;
    bit [39:0] addr;
    bit [7:0]  len;
    bit [2:0]  size;
    bit [1:0]  burst;
    bit        lock;
  } ar_spec_t;

  // A burst the unit has taken, and what the stand-in wrote for it
  typedef struct {
    ar_spec_t    spec;
    int unsigned seq;
    bit          refused;
    bit [1:0]    resp;
    int          slot;
    bit [3:0]    banks;
    longint      complete_cycle;
    bit [127:0]  data[4];
    bit [1:0]    poison[4];
    bit          started;
    int unsigned sent;
  } ar_rec_t;

  // A refusal the registers must hear of
  typedef struct {
    bit [39:0] addr;
    bit [3:0]  id;
    bit        slverr;
    longint    due;
  } err_rec_t;

  // A miss of the stand-in that DMA reads may join until its fill
  typedef struct {
    longint d0;
    int     slots[$];
    bit     all_poison;
  } miss_t;

  // Traffic shape of a phase, in percent
  typedef struct {
    int unsigned ar_rate;
    int unsigned r_rate;
    int unsigned op_rate;
    int unsigned id_count;
    int unsigned pool;
    int unsigned hit_rate;
    int unsigned refuse_rate;
    int unsigned poison_rate;
    int unsigned long_rate;
  } phase_t;

  // DUT signals
  logic                      clk;
  logic                      rst_n;
  slice_t                    slice_id;
  logic                      ready;
  logic                      arvalid;
  logic                      arready;
  logic       [DMA_ID_W-1:0] arid;
  addr_t                     araddr;
  logic       [         7:0] arlen;
  logic       [         2:0] arsize;
  logic       [         1:0] arburst;
  logic                      rvalid;
  logic                      rready;
  logic       [DMA_ID_W-1:0] rid;
  data_t                     rdata;
  logic       [         1:0] rresp;
  logic                      rlast;
  logic                      op_valid;
  logic                      op_ready;
  line_t                     op_line;
  rbuf_idx_t                 op_slot;
  logic       [   BEATS-1:0] rbuf_we;
  rbuf_mask_t [   BEATS-1:0] rbuf_rows;
  data_t      [   BEATS-1:0] rbuf_data;
  poison_t    [   BEATS-1:0] rbuf_poison;
  logic                      err_valid;
  addr_t                     err_addr;
  logic       [DMA_ID_W-1:0] err_id;
  logic                      err_slverr;
  logic                      idle;

  fel_dma_rd u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_slice_id   (slice_id),
      .i_ready      (ready),
      .i_dma_arvalid(arvalid),
      .o_dma_arready(arready),
      .i_dma_arid   (arid),
      .i_dma_araddr (araddr),
      .i_dma_arlen  (arlen),
      .i_dma_arsize (arsize),
      .i_dma_arburst(arburst),
      .o_dma_rvalid (rvalid),
      .i_dma_rready (rready),
      .o_dma_rid    (rid),
      .o_dma_rdata  (rdata),
      .o_dma_rresp  (rresp),
      .o_dma_rlast  (rlast),
      .o_op_valid   (op_valid),
      .i_op_ready   (op_ready),
      .o_op_line    (op_line),
      .o_op_slot    (op_slot),
      .o_op_class   (),
      .i_class_map  ('0),
      .i_rbuf_we    (rbuf_we),
      .i_rbuf_rows  (rbuf_rows),
      .i_rbuf_data  (rbuf_data),
      .i_rbuf_poison(rbuf_poison),
      .o_err_valid  (err_valid),
      .o_err_addr   (err_addr),
      .o_err_id     (err_id),
      .o_err_slverr (err_slverr),
      .o_idle       (idle)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  int unsigned errors;
  int unsigned checks;
  longint      cycle;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic int unsigned rnd(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bit [127:0] random_beat();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // ---------------------------------------------------------------------
  // Port rules
  // ---------------------------------------------------------------------

  // Refusal of a burst, or OKAY when it is accepted
  function automatic bit [1:0] expected_refusal(ar_spec_t spec);
    longint s = longint'(1) << spec.size;
    longint n = longint'(spec.len) + 1;
    longint a = longint'(spec.addr);
    if (spec.addr[11:6] != slice_id) return DECERR;
    if (spec.size > 4) return SLVERR;
    if (spec.burst == 2'd3) return SLVERR;
    if (spec.burst == INCR && ((a / s) * s + n * s - 1) / 64 != a / 64) return SLVERR;
    if (spec.burst == WRAP && (!(n == 2 || n == 4 || n == 8 || n == 16) || a % s != 0 || n * s > 64))
      return SLVERR;
    return OKAY;
  endfunction

  // Address of beat i
  function automatic longint beat_address(ar_spec_t spec, int unsigned i);
    longint s = longint'(1) << spec.size;
    longint n = longint'(spec.len) + 1;
    longint a = longint'(spec.addr);
    longint b;
    case (spec.burst)
      FIXED:   return a;
      WRAP: begin
        b = (a / (n * s)) * n * s;
        return b + ((a - b + i * s) % (n * s));
      end
      default: return (i == 0) ? a : (a / s) * s + i * s;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------
  ar_rec_t             recs                  [int unsigned];
  int unsigned         next_seq;
  int unsigned         to_offer              [       $];
  int unsigned         per_id                [ID_COUNT]              [$];
  int                  slot_owner            [   SLOTS];
  int unsigned         outstanding;
  int                  current;
  err_rec_t            expected_err          [       $];

  // Stand-in slice
  bit          [ 31:0] w_rows                [longint];
  bit          [127:0] w_data                [longint];
  bit          [  1:0] w_poison              [longint];
  bit                  d0_used               [longint];
  miss_t               misses                [bit            [33:0]];
  bit                  op_held;
  line_t               op_line_held;
  rbuf_idx_t           op_slot_held;

  // Master
  ar_spec_t            ar_queue              [       $];
  bit                  ar_active;
  ar_spec_t            ar_now;
  phase_t              phase;
  bit          [ 27:0] pool                  [       $];
  int unsigned         reset_cycles;
  int unsigned         ready_delay;
  bit                  first_after_reset;
  int unsigned         r_stall;

  // Cases the run must reach
  int unsigned         cover_kind            [ K_COUNT];
  int unsigned         cover_size            [       5];
  int unsigned         cover_wrap            [      17];
  int unsigned         cover_misaligned;
  int unsigned         cover_lock;
  int unsigned         cover_targets         [       5];
  int unsigned         cover_poison_beat;
  int unsigned         cover_full;
  int unsigned         cover_pass;
  int unsigned         cover_reset_mid_burst;
  int unsigned         cover_first_cycle;
  int unsigned         cover_not_ready;
  int unsigned         cover_op_stall;
  int unsigned         cover_r_stall;
  int unsigned         cover_long;
  int unsigned         beats_checked;

  function automatic void model_reset();
    recs.delete();
    to_offer.delete();
    foreach (per_id[id]) per_id[id].delete();
    foreach (slot_owner[slot]) slot_owner[slot] = -1;
    outstanding = 0;
    current = -1;
    expected_err.delete();
    w_rows.delete();
    w_data.delete();
    w_poison.delete();
    d0_used.delete();
    misses.delete();
    op_held   = 1'b0;
    ar_active = 1'b0;
    r_stall   = 0;
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------
  function automatic bit [39:0] line_address(bit [5:0] slice, bit [5:0] offset);
    return {pool[rnd(0, pool.size()-1)], slice, offset};
  endfunction

  function automatic ar_spec_t make_ar(kind_e kind);
    ar_spec_t    spec;
    int unsigned s;
    int unsigned n;
    int unsigned offset;
    int unsigned start;
    int unsigned most;
    bit [5:0]    slice = slice_id;
    spec.kind  = kind;
    spec.id    = 4'(rnd(0, phase.id_count - 1));
    // ARLOCK ends at the top, so an exclusive read is answered like any other
    spec.lock  = chance(15);
    spec.burst = INCR;
    spec.size  = 3'(rnd(0, 4));
    s          = 1 << spec.size;
    offset     = rnd(0, 63);
    n          = rnd(1, 4);
    case (kind)
      K_INCR: begin
        start = offset / s * s;
        most  = (64 - start) / s;
        n     = chance(30) ? most : rnd(1, most);
      end
      K_FIXED: begin
        spec.burst = FIXED;
        n = chance(phase.long_rate) ? rnd(17, 80) : rnd(1, 16);
      end
      K_WRAP: begin
        spec.burst = WRAP;
        do begin
          spec.size = 3'(rnd(0, 4));
          s = 1 << spec.size;
          n = 1 << rnd(1, 4);
        end while (n * s > 64);
        offset = offset / s * s;
      end
      K_DECERR: begin
        slice = slice_id ^ 6'(rnd(1, 63));
        spec.burst = 2'(rnd(0, 3));
        spec.size = 3'(rnd(0, 7));
        n = rnd(1, 8);
      end
      K_SIZE: begin
        spec.size  = 3'(rnd(5, 7));
        spec.burst = 2'(rnd(0, 2));
      end
      K_BURST3: spec.burst = 2'd3;
      K_INCR_OVER: begin
        start = offset / s * s;
        most  = (64 - start) / s;
        n     = chance(phase.long_rate) ? rnd(most + 1, 256) : rnd(most + 1, most + 4);
        if (n > 256) n = 256;
      end
      K_WRAP_LEN: begin
        spec.burst = WRAP;
        do n = rnd(1, 20); while (n == 2 || n == 4 || n == 8 || n == 16);
        spec.size = 3'(rnd(0, 2));
        s = 1 << spec.size;
        offset = offset / s * s;
      end
      K_WRAP_ALIGN: begin
        spec.burst = WRAP;
        do begin
          spec.size = 3'(rnd(1, 4));
          s = 1 << spec.size;
          n = 1 << rnd(1, 4);
        end while (n * s > 64);
        if (offset % s == 0) offset = offset + 1;
      end
      default: begin
        spec.burst = WRAP;
        do begin
          spec.size = 3'(rnd(2, 4));
          s = 1 << spec.size;
          n = 1 << rnd(1, 4);
        end while (n * s <= 64);
        offset = offset / s * s;
      end
    endcase
    spec.len  = 8'(n - 1);
    spec.addr = line_address(slice, 6'(offset));
    return spec;
  endfunction

  function automatic kind_e pick_kind();
    if (chance(phase.refuse_rate)) return kind_e'(rnd(K_DECERR, K_WRAP_SPAN));
    return kind_e'(rnd(K_INCR, K_WRAP));
  endfunction

  function automatic void queue_random(int unsigned count);
    repeat (count) ar_queue.push_back(make_ar(pick_kind()));
  endfunction

  function automatic void new_pool(int unsigned size);
    pool.delete();
    repeat (size) pool.push_back(28'($urandom));
  endfunction

  // ---------------------------------------------------------------------
  // Stand-in slice: the ingress takes offers, and the data unit writes bank k of a hit or fill
  // in D0 + 1 + k, one D0 a cycle
  // ---------------------------------------------------------------------
  function automatic longint free_d0(longint earliest);
    longint d0 = earliest;
    while (d0_used.exists(d0)) d0++;
    d0_used[d0] = 1'b1;
    return d0;
  endfunction

  function automatic void schedule_line(longint d0, bit [31:0] rows, bit all_poison);
    for (int k = 0; k < 4; k++) begin
      longint key = (d0 + 1 + k) * 4 + k;
      w_rows[key] = rows;
      w_data[key] = random_beat();
      if (all_poison) w_poison[key] = 2'b11;
      else w_poison[key] = chance(phase.poison_rate) ? 2'(rnd(1, 3)) : 2'b00;
    end
  endfunction

  function automatic void take_offer(int slot, line_t line);
    longint d0;
    if (chance(phase.hit_rate) && !misses.exists(line)) begin
      d0 = free_d0(cycle + 2 + rnd(0, 6));
      schedule_line(d0, 32'd1 << slot, 1'b0);
      cover_targets[1]++;
    end else if (misses.exists(line) && misses[line].slots.size() < 4) begin
      misses[line].slots.push_back(slot);
    end else if (!misses.exists(line)) begin
      miss_t miss;
      miss.d0 = free_d0(cycle + rnd(12, 60));
      miss.slots.push_back(slot);
      miss.all_poison = chance(phase.poison_rate / 2);
      misses[line] = miss;
    end else begin
      // The miss is full: the read waits and is served after the fill as a hit
      d0 = free_d0(misses[line].d0 + rnd(1, 6));
      schedule_line(d0, 32'd1 << slot, 1'b0);
      cover_targets[1]++;
    end
  endfunction

  // Fills whose D0 is this cycle take the rows of every read that joined
  function automatic void close_misses();
    bit [33:0] lines[$];
    foreach (misses[line]) if (misses[line].d0 <= cycle) lines.push_back(line);
    foreach (lines[i]) begin
      bit [31:0] rows = '0;
      foreach (misses[lines[i]].slots[j]) rows[misses[lines[i]].slots[j]] = 1'b1;
      schedule_line(misses[lines[i]].d0, rows, misses[lines[i]].all_poison);
      cover_targets[misses[lines[i]].slots.size()]++;
      misses.delete(lines[i]);
    end
  endfunction

  // ---------------------------------------------------------------------
  // One cycle: drive the inputs, let them settle, then account for the coming edge
  // ---------------------------------------------------------------------
  task automatic drive();
    rbuf_we     = '0;
    rbuf_rows   = '0;
    rbuf_data   = '0;
    rbuf_poison = '0;

    if (reset_cycles != 0) begin
      if (rst_n && current >= 0) cover_reset_mid_burst++;
      rst_n = 1'b0;
      reset_cycles--;
      arvalid  = 1'b0;
      rready   = chance(50);
      op_ready = chance(50);
      model_reset();
      first_after_reset = reset_cycles == 0;
      return;
    end
    rst_n = 1'b1;
    if (ready_delay != 0) begin
      ready = 1'b0;
      ready_delay--;
    end else begin
      ready = 1'b1;
    end

    // AR, held until taken
    if (!ar_active && ar_queue.size() != 0 && (first_after_reset || chance(phase.ar_rate))) begin
      ar_now = ar_queue.pop_front();
      ar_active = 1'b1;
    end
    arvalid = ar_active;
    arid    = ar_now.id;
    araddr  = ar_now.addr;
    arlen   = ar_now.len;
    arsize  = ar_now.size;
    arburst = ar_now.burst;

    // R, with stalls of up to 60 cycles
    if (r_stall != 0) begin
      r_stall--;
      rready = 1'b0;
    end else if (chance(1) && phase.r_rate < 100) begin
      r_stall = rnd(10, 60);
      rready  = 1'b0;
    end else begin
      rready = chance(phase.r_rate);
    end
    op_ready = chance(phase.op_rate);

    // Buffer writes of this cycle
    close_misses();
    for (int k = 0; k < 4; k++) begin
      longint key = cycle * 4 + k;
      if (w_rows.exists(key)) begin
        rbuf_we[k]     = 1'b1;
        rbuf_rows[k]   = w_rows[key];
        rbuf_data[k]   = w_data[key];
        rbuf_poison[k] = w_poison[key];
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (w_rows[key][slot]) begin
            int unsigned seq = slot_owner[slot];
            if (slot_owner[slot] < 0 || (recs[seq].banks & (4'd1 << k)) != '0) begin
              fail("stand-in wrote a slot it does not own");
            end else begin
              recs[seq].data[k]   = w_data[key];
              recs[seq].poison[k] = w_poison[key];
              recs[seq].banks[k]  = 1'b1;
              if (recs[seq].banks == 4'hF) recs[seq].complete_cycle = cycle;
            end
          end
        end
        w_rows.delete(key);
        w_data.delete(key);
        w_poison.delete(key);
      end
    end
  endtask

  task automatic observe();
    if (!rst_n) return;

    // Acceptance: a free line is all the unit needs
    checks++;
    if (arready !== (ready && outstanding < SLOTS)) begin
      fail($sformatf("ARREADY %b with %0d reads outstanding, ready %b", arready, outstanding, ready
           ));
    end
    if (idle !== (outstanding == 0))
      fail($sformatf("idle %b with %0d outstanding", idle, outstanding));
    if (arvalid && !arready && outstanding == SLOTS) cover_full++;
    if (arvalid && !ready) cover_not_ready++;

    // Error reports arrive in the cycle after the refused handshake
    if (expected_err.size() != 0 && expected_err[0].due == cycle) begin
      err_rec_t report = expected_err.pop_front();
      checks++;
      if (err_valid !== 1'b1 || err_addr !== report.addr || err_id !== report.id
          || err_slverr !== report.slverr) begin
        fail($sformatf(
             "error report %b %h %0d %b, expected %h %0d %b",
             err_valid,
             err_addr,
             err_id,
             err_slverr,
             report.addr,
             report.id,
             report.slverr
             ));
      end
    end else if (err_valid !== 1'b0) begin
      fail("error report without a refused burst");
    end

    observe_offer();
    observe_r();

    if (arvalid && arready) begin
      ar_rec_t rec;
      rec.spec = ar_now;
      rec.seq = next_seq++;
      rec.resp = expected_refusal(ar_now);
      rec.refused = rec.resp != OKAY;
      rec.slot = -1;
      rec.banks = rec.refused ? 4'hF : 4'h0;
      rec.complete_cycle = cycle;
      rec.started = 1'b0;
      rec.sent = 0;
      recs[rec.seq] = rec;
      per_id[ar_now.id].push_back(rec.seq);
      outstanding++;
      if (rec.refused) begin
        expected_err.push_back('{ar_now.addr, ar_now.id, rec.resp == SLVERR, cycle + 1});
      end else begin
        to_offer.push_back(rec.seq);
      end
      if ((ar_now.kind <= K_WRAP) == rec.refused) fail("testbench made a burst of the wrong kind");
      cover_kind[ar_now.kind]++;
      if (!rec.refused) begin
        cover_size[ar_now.size]++;
        if (ar_now.burst == WRAP) cover_wrap[ar_now.len+1]++;
        if (ar_now.burst != WRAP && ar_now.addr % (40'd1 << ar_now.size) != 0) cover_misaligned++;
        if (ar_now.lock) cover_lock++;
        if (ar_now.len >= 16) cover_long++;
      end
      if (first_after_reset) cover_first_cycle++;
      ar_active = 1'b0;
    end
    first_after_reset = 1'b0;
  endtask

  // Offers come in AR order of the accepted bursts, each naming its own slot
  task automatic observe_offer();
    if (op_held && (!op_valid || op_line !== op_line_held || op_slot !== op_slot_held)) begin
      fail("offer withdrawn or changed before it was taken");
    end
    op_held = op_valid && !op_ready;
    op_line_held = op_line;
    op_slot_held = op_slot;
    if (op_valid && !op_ready) cover_op_stall++;
    if (!(op_valid && op_ready)) return;
    checks++;
    if (to_offer.size() == 0) begin
      fail("offer with no accepted read waiting");
      return;
    end
    if (op_line !== recs[to_offer[0]].spec.addr[39:6]) begin
      fail($sformatf("offer of line %h, expected %h", op_line, recs[to_offer[0]].spec.addr[39:6]));
    end
    if (slot_owner[op_slot] >= 0) begin
      fail($sformatf("offer names slot %0d, which holds another read", op_slot));
    end
    slot_owner[op_slot] = to_offer[0];
    recs[to_offer[0]].slot = op_slot;
    take_offer(op_slot, op_line);
    void'(to_offer.pop_front());
  endtask

  task automatic observe_r();
    ar_rec_t             rec;
    longint              a;
    longint              s;
    bit          [ 15:0] lanes;
    bit          [  1:0] resp;
    bit          [127:0] data;
    int unsigned         beats;
    if (current >= 0 && !rvalid) fail("gap inside an R burst");
    if (rvalid && !rready) cover_r_stall++;
    if (!(rvalid && rready)) return;
    checks++;
    beats_checked++;

    if (current < 0) begin
      if (per_id[rid].size() == 0) begin
        fail($sformatf("R beat on ARID %0d with no read outstanding", rid));
        return;
      end
      current = per_id[rid][0];
      if (!recs[current].refused && (recs[current].banks != 4'hF
                                     || recs[current].complete_cycle >= cycle)) begin
        fail($sformatf("read %0d started before its whole line was in", current));
      end
      foreach (recs[seq]) begin
        if (seq < current && !recs[seq].started && recs[seq].spec.id != rid) cover_pass++;
      end
      recs[current].started = 1'b1;
    end else if (rid !== recs[current].spec.id) begin
      fail("R bursts interleaved");
    end

    rec   = recs[current];
    beats = rec.spec.len + 1;
    a     = beat_address(rec.spec, rec.sent);
    s     = longint'(1) << rec.spec.size;
    lanes = '0;
    for (longint lane = a % 16; lane <= ((a / s) * s + s - 1) % 16; lane++) lanes[lane] = 1'b1;
    if (rec.refused) begin
      data = '0;
      resp = rec.resp;
    end else begin
      data = rec.data[(a/16)%4];
      resp = OKAY;
      if ((rec.poison[(a/16)%4][0] && lanes[7:0] != 0) || (rec.poison[(a/16)%4][1] && lanes[15:8] != 0))
      begin
        resp = SLVERR;
        cover_poison_beat++;
      end
    end
    if (rresp === EXOKAY) fail("EXOKAY returned");
    if (rdata !== data || rresp !== resp || rlast !== (rec.sent + 1 == beats)) begin
      fail($sformatf(
           "read %0d beat %0d of %0d at %h: data %h resp %0d last %b, expected %h %0d",
           current,
           rec.sent,
           beats,
           a,
           rdata,
           rresp,
           rlast,
           data,
           resp
           ));
    end
    recs[current].sent++;
    if (rec.sent + 1 == beats) begin
      if (rec.slot >= 0) slot_owner[rec.slot] = -1;
      void'(per_id[rec.spec.id].pop_front());
      recs.delete(current);
      outstanding--;
      current = -1;
    end
  endtask

  // The cycle loop keeps its own random stream, seeded like the sequence's
  initial begin
    int unsigned loop_seed;
    if (!$value$plusargs("SEED=%d", loop_seed)) loop_seed = 1;
    void'($urandom(loop_seed + 7));
    rst_n = 1'b0;
    ready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    op_ready = 1'b0;
    reset_cycles = 4;
    ready_delay = 0;
    cycle = 0;
    model_reset();
    forever begin
      @(negedge clk);
      cycle++;
      drive();
      #1;
      observe();
    end
  end

  // ---------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------
  // The sequence acts at rising edges, between two turns of the cycle loop
  task automatic drain();
    longint      start = cycle;
    int unsigned beats = beats_checked;
    while (ar_queue.size() != 0 || ar_active || outstanding != 0) begin
      @(posedge clk);
      if (beats_checked != beats) begin
        beats = beats_checked;
        start = cycle;
      end
      if (cycle - start > 5_000) begin
        fail($sformatf(
             "no progress: %0d reads outstanding, current %0d, rvalid %b, queue %0d",
             outstanding,
             current,
             rvalid,
             ar_queue.size()
             ));
        foreach (recs[seq]) begin
          $display("  read %0d id %0d refused %b slot %0d banks %h sent %0d", seq,
                   recs[seq].spec.id, recs[seq].refused, recs[seq].slot, recs[seq].banks,
                   recs[seq].sent);
        end
        foreach (w_rows[key])
        $display("  write pending at %0d bank %0d rows %h", key / 4, key % 4, w_rows[key]);
        foreach (misses[line])
        $display("  miss %h d0 %0d targets %0d", line, misses[line].d0, misses[line].slots.size());
        return;
      end
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic set_phase(int unsigned ar_rate, int unsigned r_rate, int unsigned op_rate,
                           int unsigned id_count, int unsigned pool_size, int unsigned hit_rate,
                           int unsigned refuse_rate);
    phase.ar_rate = ar_rate;
    phase.r_rate = r_rate;
    phase.op_rate = op_rate;
    phase.id_count = id_count;
    phase.pool = pool_size;
    phase.hit_rate = hit_rate;
    phase.refuse_rate = refuse_rate;
    phase.poison_rate = 8;
    phase.long_rate = 10;
    new_pool(pool_size);
  endtask

  task automatic do_reset(int unsigned cycles, int unsigned delay);
    @(posedge clk);
    reset_cycles = cycles;
    ready_delay  = delay;
    while (reset_cycles != 0) @(posedge clk);
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    slice_id = 6'($urandom);
    set_phase(100, 100, 100, 16, 8, 50, 0);
    while (reset_cycles != 0) @(posedge clk);

    // Every accepted kind with nothing in the way
    for (int kind = K_INCR; kind <= K_WRAP; kind++) begin
      repeat (12) ar_queue.push_back(make_ar(kind_e'(kind)));
    end
    drain();

    // Every refused kind, then 40 refused reads in a row on one ARID among accepted ones
    for (int kind = K_DECERR; kind <= K_WRAP_SPAN; kind++) begin
      repeat (6) ar_queue.push_back(make_ar(kind_e'(kind)));
    end
    drain();
    set_phase(90, 80, 70, 1, 8, 60, 0);
    repeat (4) ar_queue.push_back(make_ar(K_INCR));
    repeat (40) ar_queue.push_back(make_ar(kind_e'(rnd(K_DECERR, K_WRAP_SPAN))));
    queue_random(20);
    drain();

    // Random traffic under backpressure on every channel
    set_phase(70, 60, 60, 16, 16, 50, 20);
    queue_random(1500);
    drain();

    // One ARID, and four, with misses shared by several reads of a line
    set_phase(80, 70, 80, 1, 3, 30, 10);
    queue_random(600);
    drain();
    set_phase(90, 90, 90, 4, 2, 20, 10);
    queue_random(800);
    drain();

    // Full buffer: R held back while ARs keep coming
    set_phase(100, 3, 90, 16, 6, 50, 15);
    queue_random(300);
    drain();

    // Slow offers and a fast R side
    set_phase(100, 100, 15, 8, 12, 70, 15);
    queue_random(600);
    drain();

    // Reset in mid-burst, then an AR in the first cycle after reset
    set_phase(100, 50, 80, 8, 6, 60, 20);
    for (int round = 0; round < 6; round++) begin
      longint start;
      start = cycle;
      queue_random(200);
      while (!(current >= 0 && recs.exists(
          current
      ) && recs[current].sent != 0) && cycle - start < 20_000) begin
        @(posedge clk);
      end
      do_reset(rnd(1, 3), (round % 2 == 0) ? 0 : rnd(1, 20));
      drain();
    end

    // Long mixed run
    set_phase(85, 75, 75, 16, 10, 50, 15);
    queue_random(3000);
    drain();

    // Cases the run must reach
    foreach (cover_kind[kind]) begin
      if (cover_kind[kind] == 0) fail($sformatf("kind %0d never sent", kind));
    end
    foreach (cover_size[size]) begin
      if (cover_size[size] == 0) fail($sformatf("size %0d never accepted", size));
    end
    foreach (cover_wrap[n]) begin
      if ((n == 2 || n == 4 || n == 8 || n == 16) && cover_wrap[n] == 0) begin
        fail($sformatf("WRAP of %0d never accepted", n));
      end
    end
    for (int targets = 1; targets <= 4; targets++) begin
      if (cover_targets[targets] == 0) fail($sformatf("no fill with %0d DMA targets", targets));
    end
    if (cover_misaligned == 0 || cover_lock == 0 || cover_poison_beat == 0 || cover_full == 0
        || cover_pass == 0 || cover_reset_mid_burst == 0 || cover_first_cycle == 0
        || cover_not_ready == 0 || cover_op_stall == 0 || cover_r_stall == 0 || cover_long == 0) begin
      fail($sformatf(
           {
             "case missed: misaligned %0d lock %0d poison %0d full %0d pass %0d ",
             "reset %0d first %0d not-ready %0d op-stall %0d r-stall %0d long %0d"
           },
           cover_misaligned,
           cover_lock,
           cover_poison_beat,
           cover_full,
           cover_pass,
           cover_reset_mid_burst,
           cover_first_cycle,
           cover_not_ready,
           cover_op_stall,
           cover_r_stall,
           cover_long
           ));
    end
    if (beats_checked < 10_000) fail($sformatf("only %0d R beats checked", beats_checked));
    if (!idle) fail("not idle at the end");

    $display("dma_rd: %0d beats, full %0d, passes %0d, fills by targets %0d %0d %0d %0d",
             beats_checked, cover_full, cover_pass, cover_targets[1], cover_targets[2],
             cover_targets[3], cover_targets[4]);
    if (errors == 0) begin
      $display("TEST PASSED dma_rd (%0d checks)", checks);
    end else begin
      $display("TEST FAILED dma_rd (%0d errors in %0d checks)", errors, checks);
      $error("tb_fel_dma_rd: failed");
    end
    $finish;
  end

  initial begin
    #(TIMEOUT_CYCLES * 2 * CLOCK_HALF);
    $display("TEST FAILED dma_rd (timeout)");
    $error("tb_fel_dma_rd: timeout");
    $finish;
  end

endmodule
