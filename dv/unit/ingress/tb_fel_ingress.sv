// Ingress unit testbench with a behavioural pipeline, a reference model of the wait buffer and
// DMA offers checked against the issue rules of the DMA port
module tb_fel_ingress;
  import fel_pkg::*;
  import fel_pipe_pkg::*;

  // Test shape
  localparam slice_t SLICE = 6'd5;
  localparam int LINE_N = 8;
  localparam int SET_N = 3;
  localparam int WAYS_PER_SET = 2;
  localparam int CTAB_POOL = 3;
  localparam int MSHR_POOL = 3;
  localparam int WB_POOL = 2;
  localparam int UID_N = 32768;
  localparam int SRC_N = 4;
  localparam longint READY_LIMIT = 400;
  localparam longint LATENCY_LIMIT = 6000;
  localparam longint QUEUE_LIMIT = 2000;
  localparam int CLEAR_CYCLES = 20;
  localparam int SCRUB_DEPTH = 4;
  localparam int MAINT_PATIENCE = 32;
  localparam longint OFFER_LIMIT = 3000;
  localparam int DREQ_DEPTH = 2;
  // Cycles from the request port closing to the DMA operation's entry. A woken DMA operation has
  // no derived bound, so this is a margin over the longest wait seen.
  localparam longint CLOSED_LIMIT = 4 * MAINT_PATIENCE;
  // Derived bounds of an offer that stays below its caps with a wait slot free: its patience, and
  // then the closed port while the history at the close runs out and other new operations enter
  localparam longint OFFER_CLOSED_LIMIT = 127;
  localparam longint OFFER_WAIT_LIMIT = MAINT_PATIENCE + OFFER_CLOSED_LIMIT;
  // The same with only direct requests to drain: the queue, and the write waves they reserve
  localparam longint DRAIN_LIMIT = 8;
  localparam logic [$clog2(RSP_SLOTS+1)-1:0] CREDIT_TOTAL = $clog2(RSP_SLOTS + 1)'(RSP_SLOTS);

  // Way frees that count a cycle late: the coherence table's and the miss tracker's
  localparam int DELAYED_N = 2;
  localparam int DELAYED_CTAB = 0;
  localparam int DELAYED_MSHR = 1;

  // Model states of a request
  typedef enum int {
    M_NONE,
    M_SENT,
    M_FLIGHT,
    M_PARKED,
    M_READY,
    M_DONE
  } mstate_e;

  // Events of one cycle as the reference model sees them
  typedef struct {
    bit       ctab_valid;
    line_t    ctab_line;
    set_way_t [DELAYED_N-1:0] delayed_way;
    bit       full_valid;
    bit       mshr_valid;
    line_t    mshr_line;
    bit       wb_valid;
    bit       wpass_valid;
    set_t     wpass_set;
    way_t     wpass_way;
    bit       keep_valid;
    set_t     keep_set;
    way_t     keep_way;
    set_way_t fill;
    hold_t    drop;
    set_t     drop_set;
    way_t     drop_way;
    bit       mask_write;
    bit       freed_kept[4];
  } tb_event_t;

  // A way hold given to a request
  typedef struct {
    int   uid;
    way_t way;
    set_t set;
  } way_give_t;

  // Scheduled resource releases
  typedef struct {
    longint due;
    line_t  line;
    set_t   set;
    way_t   way;
    bit     full;
  } release_t;

  // One operation in the behavioural pipeline
  typedef struct {
    bit       valid;
    pipe_op_t op;
    bit       locked;
  } stage_t;

  // -------------------------------------------------------------------------
  // Clock, reset and DUT
  // -------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;
  logic                     ready;
  logic                     dreq_valid;
  logic                     dreq_ready;
  dreq_flit_t               dreq_flit;
  logic                     clnup_valid;
  logic                     clnup_ready;
  l1_id_t                   clnup_src;
  line_t                    clnup_line;
  line_t                    full_line;
  logic                     full_queued;
  logic                     fill_valid;
  logic                     fill_ready;
  fill_req_t                fill;
  logic                     maint_valid;
  logic                     maint_ready;
  pipe_op_t                 maint_op;
  logic                     scrub_valid;
  line_t                    scrub_line;
  logic                     scrub_drop;
  logic                     op_valid;
  pipe_op_t                 op;
  logic                     p2_valid;
  p2_outcome_t              p2;
  logic                     rsp_return;
  logic                     rsp_slot_free;
  logic                     ctab_free_valid;
  line_t                    ctab_free_line;
  logic                     ctab_free_full;
  logic                     mshr_free_valid;
  line_t                    mshr_free_line;
  logic                     wb_free;
  logic                     wpass_done_valid;
  logic                     wave_due;
  set_t                     wpass_done_set;
  way_t                     ctab_free_way;
  way_t                     mshr_free_way;
  way_t                     wpass_done_way;
  hold_t                    hold;
  set_way_t    [WAIT_N-1:0] held;
  set_way_t                 handoff;
  logic                     way_mask_write;
  class_masks_t             way_masks;
  set_way_t    [WAIT_N-1:0] kept;
  set_way_t                 filled;
  logic                     idle;
  logic                     dma_rd_valid;
  logic                     dma_rd_ready;
  line_t                    dma_rd_line;
  rbuf_idx_t                dma_rd_slot;
  logic                     dma_wr_valid;
  logic                     dma_wr_ready;
  line_t                    dma_wr_line;
  wbuf_idx_t                dma_wr_slot;
  logic                     dma_wr_full;
  l1_class_map_t            l1_class;
  req_class_t               dma_rd_class;
  req_class_t               dma_wr_class;

  fel_ingress dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_slice_id        (SLICE),
      .i_ready           (ready),
      .i_dreq_valid      (dreq_valid),
      .o_dreq_ready      (dreq_ready),
      .i_dreq_flit       (dreq_flit),
      .i_l1_class        (l1_class),
      .i_clnup_valid     (clnup_valid),
      .o_clnup_ready     (clnup_ready),
      .i_clnup_src       (clnup_src),
      .i_clnup_line      (clnup_line),
      .i_full_line       (full_line),
      .o_full_queued     (full_queued),
      .i_fill_valid      (fill_valid),
      .o_fill_ready      (fill_ready),
      .i_fill            (fill),
      .i_maint_valid     (maint_valid),
      .o_maint_ready     (maint_ready),
      .i_maint_op        (maint_op),
      .i_scrub_valid     (scrub_valid),
      .i_scrub_line      (scrub_line),
      .o_scrub_drop      (scrub_drop),
      .i_dma_rd_valid    (dma_rd_valid),
      .o_dma_rd_ready    (dma_rd_ready),
      .i_dma_rd_line     (dma_rd_line),
      .i_dma_rd_slot     (dma_rd_slot),
      .i_dma_wr_valid    (dma_wr_valid),
      .o_dma_wr_ready    (dma_wr_ready),
      .i_dma_wr_line     (dma_wr_line),
      .i_dma_wr_slot     (dma_wr_slot),
      .i_dma_wr_full     (dma_wr_full),
      .i_dma_rd_class    (dma_rd_class),
      .i_dma_wr_class    (dma_wr_class),
      .o_op_valid        (op_valid),
      .o_op              (op),
      .i_p2_valid        (p2_valid),
      .i_p2              (p2),
      .i_rsp_return      (rsp_return),
      .i_rsp_slot_free   (rsp_slot_free),
      .i_ctab_free_valid (ctab_free_valid),
      .i_ctab_free_line  (ctab_free_line),
      .i_ctab_free_way   (ctab_free_way),
      .i_ctab_free_full  (ctab_free_full),
      .i_mshr_free_valid (mshr_free_valid),
      .i_mshr_free_line  (mshr_free_line),
      .i_mshr_free_way   (mshr_free_way),
      .i_wb_free         (wb_free),
      .i_wpass_done_valid(wpass_done_valid),
      .i_wpass_done_set  (wpass_done_set),
      .i_wpass_done_way  (wpass_done_way),
      .i_filled          (filled),
      .i_wave_due        (wave_due),
      .i_victim_valid    (1'b0),
      .i_victim_way      ('0),
      .i_way_mask        (way_masks),
      .i_way_mask_write  (way_mask_write),
      .o_hold            (hold),
      .o_held            (held),
      .o_handoff         (handoff),
      .o_kept            (kept),
      .o_idle            (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // -------------------------------------------------------------------------
  // Seeded generator
  // -------------------------------------------------------------------------
  bit [63:0] rng_state;

  function automatic int unsigned rnd(int unsigned limit);
    bit [63:0] product;
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    product = rng_state * 64'h2545_F491_4F6C_DD1D;
    if (limit == 0) return 0;
    return product[63:32] % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // -------------------------------------------------------------------------
  // Bookkeeping and reporting
  // -------------------------------------------------------------------------
  longint cycle;
  int     errors;

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  // Coverage of the interesting cases; every one must be seen
  int cov_window_wake;
  int cov_hold_park;
  int cov_hold_record_wake;
  int cov_hold_token_passed;
  int cov_hold_taken_wake;
  int cov_hold_handed_wake;
  int cov_hold_mask_wake;
  int cov_mask_write;
  int cov_pass_on;
  int cov_rewoken_keep;
  int cov_kept;
  int cov_kept_release;
  int cov_flush_first;
  int cov_way_op_wake;
  int cov_line_keyed;
  int cov_line_follow;
  int cov_promote;
  int cov_second_wake;
  int cov_way_dup;
  int cov_way_second;
  int cov_direct_park;
  int cov_key_apart;
  int cov_set_block;
  int cov_way_wait_longest;
  int cov_holder_issue;
  int cov_credit_block;
  int cov_slot_block;
  int cov_slot_freed;
  int cov_line_block;
  int cov_two_flit;
  int cov_err_slice;
  int cov_err_align;
  int cov_err_opcode;
  int cov_token_drop;
  int cov_full_open;
  int cov_full_park;
  int cov_full_wake;
  int cov_scrub_issue;
  int cov_scrub_merge;
  int cov_scrub_drop;
  int cov_scrub_beside_flush;
  int cov_dma_rd_taken;
  int cov_dma_wr_taken;
  int cov_dma_partial;
  int cov_dma_park;
  int cov_dma_replay;
  int cov_dma_pass_first;
  int cov_dma_held_reserved;
  int cov_dma_urgent;
  int cov_dma_replay_urgent;
  int cov_dma_alternate;
  int cov_dma_rd_cap;
  int cov_dma_wr_cap;
  int cov_dma_total_cap;
  int cov_dma_fenced;
  int cov_dma_spacing_block;
  int cov_maint_behind_dma;
  int cov_rmw_after_partial;
  int cov_dma_held_slots;
  int cov_port_closed;
  int cov_closed_mid_write;
  int cov_giver_wake;

  // -------------------------------------------------------------------------
  // Address pool
  // -------------------------------------------------------------------------
  line_t line_pool[LINE_N];

  function automatic line_t pool_line(int index);
    return line_pool[index];
  endfunction

  function automatic int set_index(set_t set);
    for (int i = 0; i < SET_N; i++) begin
      if (set == set_t'(i + 1)) return i;
    end
    return -1;
  endfunction

  // -------------------------------------------------------------------------
  // Requests
  // -------------------------------------------------------------------------
  int          uid_next;
  int          req_line_base;
  bit          reads_only;
  int          req_line_n;
  int          dma_line_base;
  int          dma_line_n;
  req_t        exp_req          [     UID_N];
  bit          is_maint         [     UID_N];
  bit          is_scrub         [     UID_N];
  bit          ordered          [     UID_N];
  bit          by_way_of        [     UID_N];
  way_t        way_of           [     UID_N];
  longint      accept_cycle     [     UID_N];
  mstate_e     st               [     UID_N];
  bit          follow           [     UID_N];
  wait_class_e wcls             [     UID_N];
  line_t       key              [     UID_N];
  hold_t       tok              [     UID_N];
  way_t        tok_way          [     UID_N];
  int          age              [     UID_N];
  longint      ready_since      [     UID_N];
  int          slot_of          [     UID_N];
  int          uid_of_tag       [int];
  int          age_next;
  int          slot_owner       [    WAIT_N];
  int          buffer           [         $];
  int          accepted         [         $];
  tb_event_t   history          [         3];
  // A way freed by the coherence table counts one cycle after the free, and one freed by the miss
  // tracker one cycle after its report
  set_way_t    [DELAYED_N-1:0] delayed_way_q;
  // A way handed on, or freed by a set-and-way operation that left, counts one cycle later and
  // stays kept on the slot that gave it until then
  bit          handoff_valid_q;
  bit          handoff_keep_q;
  int          handoff_uid_q;
  int          handoff_slot_q;
  set_t        handoff_set_q;
  way_t        handoff_way_q;
  // Hold-class waiters: the way each waits on, and whether a hand-off carried it meanwhile. A
  // holder that took its way, and a mask write, in the cycle before.
  way_t        hold_way         [     UID_N];
  bit          hold_handed      [     UID_N];
  bit          took_valid_q;
  set_t        took_set_q;
  way_t        took_way_q;
  bit          mask_write_q;

  // DMA operations: which uids they are, the uid holding each buffer slot, and the offers that
  // wait for the ingress, head first
  bit          is_dma_op        [     UID_N];
  bit          dma_write_of     [     UID_N];
  longint      offer_since      [     UID_N];
  int          dma_rd_owner     [DMA_RBUF_N];
  int          dma_wr_owner     [DMA_WBUF_N];
  int          dma_rd_q         [         $];
  int          dma_wr_q         [         $];

  function automatic int tag_of(l1_id_t src, tid_t tid);
    return int'(src) * 256 + int'(tid);
  endfunction

  // Independent error classification (opcode, then slice, then alignment)
  function automatic drsp_err_e expected_err(dreq_op_e op_code, amo_op_e amo, bit size64,
                                             addr_t addr);
    bit atomic;
    atomic = (op_code == DREQ_LL) || (op_code == DREQ_SC) || (op_code == DREQ_CAS)
          || (op_code == DREQ_AMO);
    if (int'(op_code) > 5 || (op_code == DREQ_AMO && int'(amo) > 8)) return ERR_OPCODE;
    if (addr[11:6] != SLICE) return ERR_SLICE;
    if (atomic && (size64 ? addr[2:0] != 0 : addr[1:0] != 0)) return ERR_ALIGN;
    return ERR_NONE;
  endfunction

  // Flits waiting for the direct request port
  dreq_flit_t flit_q    [$];
  int         flit_uid_q[$];

  task automatic make_request(int force_op = -1, int line_index = -1);
    int         uid;
    dreq_flit_t flit;
    dreq_flit_t second;
    int         kind;
    int         variant;
    addr_t      addr;
    bit         two;
    req_t       req;

    uid       = uid_next++;
    kind      = rnd(100);
    variant   = rnd(100);
    addr      = {pool_line(req_line_base + rnd(req_line_n)), 6'(rnd(64))};
    flit      = '0;
    flit.src  = l1_id_t'(uid % SRC_N);
    flit.tid  = tid_t'((uid / SRC_N) % 256);
    flit.last = 1'b1;
    flit.beat = beat_t'(rnd(4));
    flit.be   = be_t'({rnd(65536)});
    flit.data = {rnd(32'hffff_ffff), rnd(32'hffff_ffff), rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
    two       = 1'b0;
    if (reads_only) begin
      kind    = 0;
      variant = 99;
    end
    if (line_index >= 0) addr = {pool_line(line_index), 6'(rnd(64))};
    if (force_op >= 0) begin
      kind    = (force_op == DREQ_RD) ? 0 : 50;
      variant = 99;
    end
    if (kind < 40) begin
      flit.op = DREQ_RD;
    end else if (kind < 75) begin
      flit.op = DREQ_WR;
      two     = force_op < 0 && chance(50);
    end else begin
      flit.op     = dreq_op_e'(2 + rnd(4));
      flit.size64 = chance(50);
      flit.amo    = amo_op_e'(rnd(9));
      addr[2:0]   = flit.size64 ? 3'd0 : {rnd(2) != 0, 2'd0};
    end

    // Errors
    if (variant < 3) begin
      addr[11:6] = SLICE + 6'd1;
    end else if (variant < 6 && flit.op inside {DREQ_LL, DREQ_SC, DREQ_CAS, DREQ_AMO}) begin
      addr[0] = 1'b1;
    end else if (variant < 8) begin
      flit.op = dreq_op_e'(6 + rnd(2));
    end else if (variant < 10) begin
      flit.op  = DREQ_AMO;
      flit.amo = amo_op_e'(9 + rnd(7));
    end
    flit.addr   = addr;

    req         = '0;
    req.src     = flit.src;
    req.tid     = flit.tid;
    req.op      = flit.op;
    req.amo     = flit.amo;
    req.size64  = flit.size64;
    req.line    = addr[ADDR_W-1:OFFSET_W];
    req.offset  = addr[OFFSET_W-1:0];
    req.err     = expected_err(flit.op, flit.amo, flit.size64, addr);
    req.part[0] = '{beat: flit.beat, be: flit.be, data: flit.data};
    case (req.err)
      ERR_SLICE: cov_err_slice++;
      ERR_ALIGN: cov_err_align++;
      ERR_OPCODE: cov_err_opcode++;
      default: ;
    endcase

    if (two) begin
      second      = flit;
      second.beat = flit.beat + 1'b1;
      second.be   = be_t'({rnd(65536)});
      second.data = ~flit.data;
      flit.last   = 1'b0;
      req.two     = 1'b1;
      req.part[1] = '{beat: second.beat, be: second.be, data: second.data};
      flit_q.push_back(flit);
      flit_uid_q.push_back(-1);
      flit_q.push_back(second);
      flit_uid_q.push_back(uid);
      cov_two_flit++;
    end else begin
      flit_q.push_back(flit);
      flit_uid_q.push_back(uid);
    end

    exp_req[uid]                         = req;
    is_maint[uid]                        = 1'b0;
    is_dma_op[uid]                       = 1'b0;
    ordered[uid]                         = (req.err == ERR_NONE);
    by_way_of[uid]                       = 1'b0;
    way_of[uid]                          = '0;
    st[uid]                              = M_SENT;
    uid_of_tag[tag_of(req.src, req.tid)] = uid;
  endtask

  // Maintenance operations use the same tag space
  pipe_op_t maint_q    [$];
  int       maint_uid_q[$];

  task automatic make_maint();
    int       uid;
    pipe_op_t maint;
    uid             = uid_next++;
    maint           = '0;
    maint.kind      = OPK_FLUSH;
    maint.req.src   = l1_id_t'(uid % SRC_N);
    maint.req.tid   = tid_t'((uid / SRC_N) % 256);
    maint.req.line  = pool_line(rnd(LINE_N));
    maint.maint_way = way_t'(rnd(WAYS));
    // Half name a set and way, as the flush walk does; the rest are chained by line
    if (rnd(2) == 0) begin
      maint.req.line = make_line('0, line_set(maint.req.line), SLICE);
      maint.by_way   = 1'b1;
    end
    maint_q.push_back(maint);
    maint_uid_q.push_back(uid);
    exp_req[uid]                                     = maint.req;
    is_maint[uid]                                    = 1'b1;
    is_dma_op[uid]                                   = 1'b0;
    ordered[uid]                                     = 1'b1;
    by_way_of[uid]                                   = maint.by_way;
    way_of[uid]                                      = maint.maint_way;
    st[uid]                                          = M_SENT;
    uid_of_tag[tag_of(maint.req.src, maint.req.tid)] = uid;
  endtask

  // Scrub queue model: lines in issue order, and whether the head left this cycle
  line_t     scrub_model       [$];
  bit        scrub_taken;

  // Fills and cleanups
  fill_req_t fill_q            [$];
  l1_id_t    clnup_src_q       [$];
  line_t     clnup_line_q      [$];
  l1_id_t    clnup_sent_src_q  [$];
  line_t     clnup_sent_line_q [$];
  longint    clnup_sent_cycle_q[$];

  task automatic make_fill();
    fill_req_t item;
    item              = '0;
    item.idx          = mshr_idx_t'(rnd(MSHR_N));
    item.line         = pool_line(rnd(LINE_N));
    item.way          = way_t'(rnd(WAYS));
    item.target_valid = MSHR_TARGETS'(rnd(16));
    item.dma_rows     = {rnd(32'hffff_ffff)};
    item.install      = '{valid: rnd(2) != 0, slot: wbuf_idx_t'(rnd(DMA_WBUF_N))};
    fill_q.push_back(item);
  endtask

  // A DMA read or write on a free buffer slot of its unit. Its line comes from its own part of the
  // pool, which the DMA-only tests keep apart from the direct requests.
  task automatic make_dma(bit write, int full_percent, int line_index = -1);
    int   uid;
    int   slot;
    int   free_n;
    req_t req;
    free_n = 0;
    for (int k = 0; k < (write ? DMA_WBUF_N : DMA_RBUF_N); k++) begin
      if ((write ? dma_wr_owner[k] : dma_rd_owner[k]) < 0) free_n++;
    end
    if (free_n == 0) return;
    slot   = -1;
    free_n = rnd(free_n);
    for (int k = 0; k < (write ? DMA_WBUF_N : DMA_RBUF_N); k++) begin
      if ((write ? dma_wr_owner[k] : dma_rd_owner[k]) < 0) begin
        if (free_n == 0 && slot < 0) slot = k;
        free_n--;
      end
    end
    uid = uid_next++;
    req = '0;
    req.line = pool_line((line_index >= 0) ? line_index : dma_line_base + rnd(dma_line_n));
    req.dma.slot = DMA_SLOT_W'(slot);
    req.dma.full = write && chance(full_percent);
    req.req_class = class_hash(uid, 1);
    exp_req[uid] = req;
    is_maint[uid] = 1'b0;
    is_dma_op[uid] = 1'b1;
    dma_write_of[uid] = write;
    ordered[uid] = 1'b1;
    by_way_of[uid] = 1'b0;
    way_of[uid] = '0;
    st[uid] = M_SENT;
    offer_since[uid] = -1;
    if (write) begin
      dma_wr_owner[slot] = uid;
      dma_wr_q.push_back(uid);
    end else begin
      dma_rd_owner[slot] = uid;
      dma_rd_q.push_back(uid);
    end
  endtask

  // The uid of a slotted operation in P0, from its own identity rather than its wait slot, but for
  // scrubs, which carry only a line
  function automatic int uid_of_op(pipe_op_t item);
    int tag;
    if (item.kind == OPK_SCRUB) return slot_owner[item.slot];
    if (item.kind == OPK_DMA_RD) return dma_rd_owner[rbuf_idx_t'(item.req.dma.slot)];
    if (item.kind == OPK_DMA_WR) return dma_wr_owner[wbuf_idx_t'(item.req.dma.slot)];
    tag = tag_of(item.req.src, item.req.tid);
    return uid_of_tag.exists(tag) ? uid_of_tag[tag] : -1;
  endfunction

  task automatic make_cleanup();
    clnup_src_q.push_back(l1_id_t'(rnd(L1_COUNT)));
    clnup_line_q.push_back(pool_line(rnd(LINE_N)));
  endtask

  // -------------------------------------------------------------------------
  // Behavioural pipeline and resources
  // -------------------------------------------------------------------------
  int          need_ctab;
  int          need_miss;
  int          release_spread;
  bit          align_releases;
  int          fire_percent;
  int          size_ctab;
  int          size_mshr;
  int          size_wb;
  int          size_ways;
  int          pool_ctab;
  int          pool_mshr;
  int          pool_wb;
  int          pool_full;
  int          full_percent;
  int          hold_percent;
  int          mask_write_percent;
  int          pool_way        [ SET_N];
  int          lock_count      [line_t];
  release_t    ctab_release    [     $];
  release_t    mshr_release    [     $];
  release_t    wb_release      [     $];
  release_t    wpass_release   [     $];
  release_t    fill_release    [     $];
  longint      slot_free_due   [     $];
  stage_t      stage_p1;
  stage_t      stage_p2;
  int          p2_uid;
  bit          out_valid;
  p2_outcome_t out;
  int          out_uid;
  int          credits_out;

  // What this cycle's releases change, applied at the next cycle
  bit          apply_ctab;
  bit          apply_full;
  line_t       apply_ctab_line;
  bit          apply_mshr;
  line_t       apply_mshr_line;
  bit          apply_wb;
  bit          apply_wpass;
  set_t        apply_wpass_set;

  function automatic bit line_locked(line_t line);
    return lock_count.exists(line) && lock_count[line] > 0;
  endfunction

  function automatic void lock_line(line_t line);
    if (lock_count.exists(line)) lock_count[line]++;
    else lock_count[line] = 1;
  endfunction

  function automatic void unlock_line(line_t line);
    lock_count[line]--;
  endfunction

  // Release ways follow their own sequence, which keeps the stimulus of the main generator as
  // it was before releases named a way
  int unsigned release_count;

  function automatic void schedule(ref release_t queue[$], input line_t line, input set_t set);
    release_t item;
    item.due  = cycle + 2 + longint'(rnd(release_spread));
    item.line = line;
    item.set  = set;
    item.way  = way_t'(release_count * 7);
    item.full = 1'b0;
    release_count++;
    queue.push_back(item);
  endfunction

  // Earliest due release of a port, or -1
  function automatic int due_index(ref release_t queue[$]);
    int best;
    best = -1;
    foreach (queue[k]) begin
      if (queue[k].due <= cycle && (best < 0 || queue[k].due < queue[best].due)) best = k;
    end
    return best;
  endfunction

  // A non-holder must leave the last free resource of a held class
  function automatic bit can_take(int free, bit held, bit holder);
    return free - ((held && !holder) ? 1 : 0) > 0;
  endfunction

  // Ways of a set held for waiters in other slots, which a miss must leave to them
  function automatic int held_ways(set_t set, int slot);
    int n;
    n = 0;
    for (int k = 0; k < WAIT_N; k++) begin
      if (held[k].valid && held[k].set == set && k != slot) n++;
    end
    return n;
  endfunction

  // A way of the set held for a waiter in another slot, or in hand-off, which a write that would
  // open a transaction there must wait on
  function automatic bit held_way_of(set_t set, int slot, output way_t way);
    if (handoff.valid && handoff.set == set) begin
      way = handoff.way;
      return 1'b1;
    end
    for (int k = 0; k < WAIT_N; k++) begin
      if (held[k].valid && held[k].set == set && k != slot) begin
        way = held[k].way;
        return 1'b1;
      end
    end
    way = '0;
    return 1'b0;
  endfunction

  // How P2 decides: at random, every operation leaves, DMA operations park under a lock held
  // until hold_until while direct ones leave, or only DMA operations decide at random
  typedef enum int {
    P2_RANDOM,
    P2_LEAVE,
    P2_HOLD_DMA,
    P2_HOLD_ALL,
    P2_DMA_RANDOM,
    P2_SCRIPT
  } p2_mode_e;

  p2_mode_e p2_mode;
  longint   hold_until;
  bit       class_map_held;

  // Scripted passes: park in the way class (1) or leave with every hold used (0), by request
  bit       script_park[UID_N][$];

  function automatic bit dma_kind(op_kind_e kind);
    return kind == OPK_DMA_RD || kind == OPK_DMA_WR;
  endfunction

  // Write waves of the passes decided at P2, on their way to the cycle of their slot: index 0 is
  // the pass in P2 now, index 1 the one in P3
  bit wave_q[2];

  // P2 decision of the behavioural pipeline for a slotted operation
  task automatic decide_p2(stage_t stage);
    pipe_op_t    item;
    hold_t       used;
    int          need;
    int          set_slot;
    set_t        set;
    bit          park;
    wait_class_e wclass;
    bit          credit_op;
    bit          deferred;
    line_t       key_line;
    way_t        held_way;

    item      = stage.op;
    key_line  = item.req.line;
    held_way  = '0;
    used      = '0;
    park      = 1'b0;
    wclass    = WAIT_LINE;
    deferred  = 1'b0;
    credit_op = (item.kind == OPK_REQ);
    set       = line_set(item.req.line);
    set_slot  = set_index(set);

    if (item.kind == OPK_REQ && item.req.err != ERR_NONE) begin
      park = 1'b0;
    end else if (p2_mode == P2_SCRIPT) begin
      if (script_park[p2_uid].size() > 0 && script_park[p2_uid].pop_front()) begin
        park   = 1'b1;
        wclass = WAIT_WAY;
      end else begin
        used = item.holder;
      end
    end else if (p2_mode == P2_LEAVE || (p2_mode inside {P2_HOLD_DMA, P2_DMA_RANDOM} && !dma_kind(
            item.kind
        ))) begin
      park = 1'b0;
    end else if (p2_mode inside {P2_HOLD_DMA, P2_HOLD_ALL} && !stage.locked) begin
      park   = 1'b1;
      wclass = WAIT_LINE;
      pool_ctab--;
      lock_line(item.req.line);
      schedule(ctab_release, item.req.line, set);
      ctab_release[$].due = hold_until;
    end else if (stage.locked) begin
      park   = 1'b1;
      wclass = WAIT_LINE;
    end else if (hold_percent > 0 && item.kind inside {OPK_REQ, OPK_DMA_WR} && held_way_of(
            set, int'(item.slot), held_way
        ) && chance(hold_percent)) begin
      // A write that would open a transaction in a way held for another waiter
      park   = 1'b1;
      wclass = WAIT_HOLD;
    end else if (chance(full_percent)) begin
      // Bad directory parity: the FULL_INVAL takes the slice's one slot and a table entry, then
      // the operation waits under its line lock
      park = 1'b1;
      if (!can_take(pool_full, hold.full, item.holder.full)) begin
        wclass = WAIT_FULL;
        cov_full_park++;
      end else if (!can_take(pool_ctab, hold.ctab, item.holder.ctab)) begin
        wclass = WAIT_CTAB;
      end else begin
        pool_full--;
        pool_ctab--;
        used.full = 1'b1;
        used.ctab = 1'b1;
        wclass    = WAIT_LINE;
        lock_line(item.req.line);
        schedule(ctab_release, item.req.line, set);
        ctab_release[$].full = 1'b1;
        cov_full_open++;
      end
    end else begin
      need = rnd(100);
      if (need < 35) begin
        park = 1'b0;
      end else if (need < need_ctab) begin
        if (can_take(pool_ctab, hold.ctab, item.holder.ctab)) begin
          pool_ctab--;
          used.ctab = 1'b1;
          lock_line(item.req.line);
          schedule(ctab_release, item.req.line, set);
          deferred = 1'b1;
        end else begin
          park   = 1'b1;
          wclass = WAIT_CTAB;
        end
      end else if (item.by_way && need >= need_ctab) begin
        // A flush operation takes no way and sees no way hold. It may find its way reserved, and
        // then waits for the fill into it, or the line in its way locked, and then waits on that
        // line.
        if (need < need_miss) begin
          park   = 1'b1;
          wclass = WAIT_WAY;
          schedule(fill_release, '0, set);
          fill_release[$].way = item.maint_way;
        end else begin
          foreach (line_pool[k]) begin
            if (line_set(line_pool[k]) == set && line_locked(line_pool[k]) && !park) begin
              park     = 1'b1;
              wclass   = WAIT_LINE;
              key_line = line_pool[k];
            end
          end
        end
      end else if (need < need_miss) begin
        if (!can_take(pool_mshr, hold.mshr, item.holder.mshr)) begin
          park   = 1'b1;
          wclass = WAIT_MSHR;
        end else if (pool_way[set_slot] <= held_ways(set, int'(item.slot))) begin
          park   = 1'b1;
          wclass = WAIT_WAY;
        end else if (need >= need_miss - 10 && !can_take(pool_wb, hold.wb, item.holder.wb)) begin
          park   = 1'b1;
          wclass = WAIT_WB;
        end else begin
          pool_mshr--;
          pool_way[set_slot]--;
          used.mshr = 1'b1;
          used.way  = 1'b1;
          lock_line(item.req.line);
          schedule(mshr_release, item.req.line, set);
          if (need >= need_miss - 10) begin
            pool_wb--;
            used.wb = 1'b1;
            schedule(wb_release, '0, '0);
          end
          deferred = 1'b1;
        end
      end else begin
        if (pool_way[set_slot] > held_ways(set, int'(item.slot))) begin
          pool_way[set_slot]--;
          used.way = 1'b1;
          schedule(wpass_release, item.req.line, set);
          // Line the write pass up with a miss of the set to release two ways at once
          if (align_releases) begin
            foreach (mshr_release[k]) begin
              if (line_set(mshr_release[k].line) == set) wpass_release[$].due = mshr_release[k].due;
            end
          end
        end else begin
          park   = 1'b1;
          wclass = WAIT_WAY;
        end
      end
    end

    // A pass that parks or opens a miss sends no write wave, and neither does a failed SC or a
    // scrub of an absent line, which one pass in four stands for
    wave_q[0] = rmw_op(item) && !park && !used.mshr;
    if (wave_q[0] && (item.kind == OPK_SCRUB || item.req.op == DREQ_SC)) wave_q[0] = chance(75);

    p2_valid       <= 1'b1;
    p2.slot        <= item.slot;
    p2.park        <= park;
    p2.wclass      <= wclass;
    p2.line        <= key_line;
    p2.way         <= held_way;
    p2.hold_unused <= item.holder & ~used;
    p2.mask_used   <= way_masks[item.req.req_class];
    rsp_return     <= credit_op && (park || deferred);
    if (credit_op && !park && !deferred) begin
      slot_free_due.push_back(cycle + 1 + longint'(rnd(rsp_spread)));
    end
  endtask

  // -------------------------------------------------------------------------
  // Reference model of the wait buffer
  // -------------------------------------------------------------------------
  function automatic bit parked_head(int uid);
    return st[uid] == M_PARKED && !follow[uid];
  endfunction

  // A way that a request holds, or that the hand-off register carries, at the start of the cycle
  function automatic bit hold_busy(set_t set, way_t way);
    if (handoff_valid_q && handoff_set_q == set && handoff_way_q == way) return 1'b1;
    foreach (buffer[k]) begin
      if (tok[buffer[k]].way && line_set(key[buffer[k]]) == set && tok_way[buffer[k]] == way) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A way that a set-and-way operation in the buffer keeps. The hand-off register's report does
  // not count, so neither a hand-off nor the end of a keep is judged by its own keep.
  function automatic bit kept_by_flush(set_t set, way_t way);
    for (int k = 0; k < WAIT_N; k++) begin
      if (slot_owner[k] >= 0 && by_way_of[slot_owner[k]] &&
          line_set(exp_req[slot_owner[k]].line) == set && way_of[slot_owner[k]] == way) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Replay order: woken set-and-way operations first, then by age
  function automatic bit replays_before(int a, int b);
    if (by_way_of[a] != by_way_of[b]) return by_way_of[a];
    return age[a] < age[b];
  endfunction

  // Ways a request's class may fill
  function automatic way_mask_t mask_of(int uid);
    return way_masks[exp_req[uid].req_class];
  endfunction

  // Oldest parked head of a class, and for a way (way >= 0) only a request whose mask holds it
  function automatic int oldest(wait_class_e wclass, bit by_set, set_t set, int skip,
                                int skip_also = -1, int way = -1);
    int best;
    best = -1;
    foreach (buffer[k]) begin
      int uid;
      uid = buffer[k];
      if (uid != skip && uid != skip_also && parked_head(
              uid
          ) && wcls[uid] == wclass && (!by_set || line_set(
              key[uid]
          ) == set) && !(wclass == WAIT_WAY && by_way_of[uid]) &&
          (way < 0 || mask_of(uid)[way])) begin
        if (best < 0 || age[uid] < age[best]) best = uid;
      end
    end
    return best;
  endfunction

  function automatic bit event_hit(tb_event_t seen, wait_class_e wclass, line_t wait_key,
                                   bit by_way, way_t way, way_mask_t mask);
    set_t wait_set;
    wait_set = line_set(wait_key);
    if (wclass == WAIT_WAY && by_way) begin
      return seen.fill.valid && seen.fill.set == wait_set && seen.fill.way == way;
    end
    case (wclass)
      WAIT_LINE:
      return (seen.ctab_valid && seen.ctab_line == wait_key)
                     || (seen.mshr_valid && seen.mshr_line == wait_key);
      WAIT_CTAB: return seen.ctab_valid || seen.drop.ctab;
      WAIT_MSHR: return seen.mshr_valid || seen.drop.mshr;
      WAIT_WB: return seen.wb_valid || seen.drop.wb;
      WAIT_FULL: return seen.full_valid || seen.drop.full;
      WAIT_HOLD: return 1'b0;
      WAIT_WAY:
      return seen.mask_write || (seen.delayed_way[DELAYED_CTAB].valid &&
              seen.delayed_way[DELAYED_CTAB].set == wait_set &&
              mask[seen.delayed_way[DELAYED_CTAB].way]) ||
          (seen.delayed_way[DELAYED_MSHR].valid &&
           seen.delayed_way[DELAYED_MSHR].set == wait_set &&
           mask[seen.delayed_way[DELAYED_MSHR].way]) ||
          (seen.wpass_valid && seen.wpass_set == wait_set && mask[seen.wpass_way]) ||
          (seen.keep_valid && seen.keep_set == wait_set && mask[seen.keep_way]) ||
          (seen.drop.way && seen.drop_set == wait_set && mask[seen.drop_way]);
      default: return 1'b1;
    endcase
  endfunction

  // Chained with each other: one line, or one set and way. A set-and-way operation a that parked on
  // the line in its way chains the requests to that line allocated while it stayed on that line.
  localparam int KEYED_OPEN = 1 << 30;
  int    keyed_from[UID_N][$];
  int    keyed_to  [UID_N][$];
  line_t keyed_line[UID_N][$];

  function automatic bit same_chain(int a, int b);
    if (by_way_of[a]) begin
      foreach (keyed_from[a][k]) begin
        if (age[b] >= keyed_from[a][k] && age[b] < keyed_to[a][k]) begin
          return !by_way_of[b] && exp_req[b].line == keyed_line[a][k];
        end
      end
    end
    return exp_req[a].line == exp_req[b].line && by_way_of[a] == by_way_of[b]
        && (!by_way_of[a] || way_of[a] == way_of[b]);
  endfunction

  function automatic bit line_keyed(int a);
    return keyed_to[a].size() != 0 && keyed_to[a][$] == KEYED_OPEN;
  endfunction

  function automatic bit older_in_line(int uid, int leaving);
    foreach (buffer[k]) begin
      int other;
      other = buffer[k];
      if (other != uid && other != leaving && ordered[other] && same_chain(
              other, uid
          ) && age[other] < age[uid]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void remove_from_buffer(int uid);
    foreach (buffer[k]) begin
      if (buffer[k] == uid) begin
        buffer.delete(k);
        return;
      end
    end
  endfunction

  // Credit and issue-rule view of the last cycles. A set-and-way operation waits until the last
  // bank write of every RMW of its set lies behind its P1, which is P0 + 3 + RMW_WAVE_GAP + BEATS - 1.
  localparam int WAY_HOLD = RMW_WAVE_GAP + BEATS + 1;
  bit    rmw_hist [WAY_HOLD];
  line_t line_hist[WAY_HOLD];
  int    way_wait_uid;
  int    way_wait_cycles;

  // An SC or CAS holds requests to its line until its reservation clear from the data array lands
  localparam int LATE_HOLD = BEATS + 4;
  bit    late_hist     [LATE_HOLD];
  line_t late_line_hist[LATE_HOLD];

  function automatic bit late_clear_op(pipe_op_t item);
    return item.kind == OPK_REQ && item.req.err == ERR_NONE
        && item.req.op inside {DREQ_SC, DREQ_CAS};
  endfunction

  function automatic bit late_held(line_t line);
    for (int k = 0; k < LATE_HOLD; k++) begin
      if (late_hist[k] && late_line_hist[k] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit rmw_op(pipe_op_t item);
    return item.kind == OPK_SCRUB || (item.kind == OPK_DMA_WR && !item.req.dma.full)
        || (item.kind == OPK_REQ && item.req.err == ERR_NONE
            && item.req.op inside {DREQ_WR, DREQ_SC, DREQ_CAS, DREQ_AMO});
  endfunction

  function automatic bit credit_kind(op_kind_e kind);
    return kind == OPK_REQ || kind == OPK_FILL;
  endfunction

  // An operation that names a set and way is held by any write pass of its set
  // A woken set-and-way operation, way waiter or way holder waits out the write passes of its
  // whole set
  function automatic bit set_wait(int uid);
    return by_way_of[uid] || tok[uid].way || wcls[uid] == WAIT_WAY;
  endfunction

  function automatic bit held_line(line_t line, bit by_way);
    for (int k = 0; k < WAY_HOLD; k++) begin
      if (rmw_hist[k] && by_way && line_set(line_hist[k]) == line_set(line)) return 1'b1;
      if (rmw_hist[k] && !by_way && k <= RMW_WAVE_GAP && line_hist[k] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // What the DMA rules read at the start of a cycle: whether a direct request waits at the head
  // with a credit and a free slot, whether this is its first cycle there, whether one of the next
  // two cycles is reserved for a write wave, and the partial DMA writes of the last two cycles
  int prev_head_uid;
  longint head_since;
  bit head_clean;
  int max_head_latency;
  int cov_head_latency_two;
  longint max_offer_wait;
  longint partial_cycles[$];
  bit m_head_ready;
  bit m_head_first;
  bit m_reserved_soon;
  bit m_partial_recent;
  bit m_rmw_recent;
  int m_queued;
  int m_free_now;
  int m_free_last;
  bit m_alloc_last;
  bit m_free_two;
  bit partial_dma_hist[WAY_HOLD];
  // Urgency: cycles each DMA offer waited below its caps with a wait slot free, cycles the oldest
  // woken DMA operation was kept out by a ready direct head, and whether the request port is
  // closed for them. The woken operation counts while it is the oldest woken waiter, and its count
  // holds while a direct waiter is ahead of it. An urgent offer that could enter stops replays.
  int m_rd_wait;
  int m_wr_wait;
  int m_replay_wait;
  int m_replay_best;
  bit m_port_closed;
  bit m_offer_urgent;
  bit offer_clean[UID_N];
  longint max_clean_wait;
  longint max_offer_close_to_take;
  bit m_rd_taken_last;
  bit m_wr_taken_last;
  bit half_write;
  longint port_closed_since;
  longint max_close_to_take;
  bit record_entries;
  longint req_entries[$];
  longint scrub_entries[$];
  longint dma_entries[$];
  int m_rd_count;
  int m_wr_count;
  int m_rd_count_last;
  int m_wr_count_last;
  bit partial_hist[2];
  longint last_dma_take;
  longint maint_since;
  int last_dma_kind;
  int max_rd_count;
  int max_wr_count;
  int max_dma_count;

  function automatic void dma_view();
    bit free_slot;
    free_slot   = 1'b0;
    m_free_last = m_free_now;
    m_free_now  = 0;
    for (int k = 0; k < WAIT_N; k++) begin
      if (slot_owner[k] < 0) begin
        free_slot = 1'b1;
        m_free_now++;
      end
    end
    // The ingress counts the free slots of the cycle before, less a slot it gave out then
    m_free_two    = m_free_last - int'(m_alloc_last) >= 2;
    m_queued      = accepted.size();
    m_head_ready  = accepted.size() > 0 && free_slot && credits_out < RSP_SLOTS;
    m_head_first  = accepted.size() > 0 && accepted[0] != prev_head_uid;
    prev_head_uid = (accepted.size() > 0) ? accepted[0] : -1;
    if (m_head_first) begin
      head_since = cycle;
      head_clean = 1'b1;
    end
    head_clean = head_clean && m_head_ready;
    m_reserved_soon = rmw_hist[RMW_WAVE_GAP-2] || rmw_hist[RMW_WAVE_GAP-3];
    m_partial_recent = partial_hist[0] || partial_hist[1];
    m_rmw_recent = rmw_hist[0] || rmw_hist[1];
    m_port_closed = m_rd_wait == MAINT_PATIENCE || m_wr_wait == MAINT_PATIENCE
        || m_replay_wait == MAINT_PATIENCE;
    m_replay_best = -1;
    foreach (buffer[k]) begin
      if (st[buffer[k]] == M_READY
          && (m_replay_best < 0 || replays_before(buffer[k], m_replay_best))) begin
        m_replay_best = buffer[k];
      end
    end
    m_rd_count_last = m_rd_count;
    m_wr_count_last = m_wr_count;
    m_rd_count = 0;
    m_wr_count = 0;
    foreach (buffer[k]) begin
      if (is_dma_op[buffer[k]] && !dma_write_of[buffer[k]]) m_rd_count++;
      if (is_dma_op[buffer[k]] && dma_write_of[buffer[k]]) m_wr_count++;
    end
    m_offer_urgent = free_slot &&
        ((m_rd_wait == MAINT_PATIENCE && dma_rd_valid && below_caps(1'b0)) ||
         (m_wr_wait == MAINT_PATIENCE && dma_wr_valid && below_caps(1'b1)));
  endfunction

  // May a DMA operation enter P0 ahead of the direct head by the rules alone
  function automatic bit dma_rules_pass();
    return !m_head_ready || (m_head_first && !m_reserved_soon && m_free_two);
  endfunction

  // Is an offer below its caps as the ingress sees them: the counts of the cycle before, plus an
  // offer taken then
  function automatic bit below_caps(bit write);
    int kind_last;
    int cap;
    bit kind_taken;
    kind_last  = write ? m_wr_count_last : m_rd_count_last;
    cap        = write ? DMA_WR_WAIT_MAX : DMA_RD_WAIT_MAX;
    kind_taken = write ? m_wr_taken_last : m_rd_taken_last;
    return kind_last + int'(kind_taken) < cap
        && m_rd_count_last + m_wr_count_last + int'(m_rd_taken_last || m_wr_taken_last)
        < DMA_WAIT_MAX;
  endfunction

  // Does a woken or new operation of this uid write the data array in a second wave
  function automatic bit rmw_uid(int uid);
    if (is_dma_op[uid]) return dma_write_of[uid] && !exp_req[uid].dma.full;
    if (is_maint[uid]) return is_scrub[uid];
    return exp_req[uid].err == ERR_NONE
        && exp_req[uid].op inside {DREQ_WR, DREQ_SC, DREQ_CAS, DREQ_AMO};
  endfunction

  // An offer that is a candidate whatever the cap counts lag: its kind and the total are two or
  // more below their caps in this cycle and the last, and a partial write is not too close
  function automatic bit clear_candidate(bit write);
    int kind_now;
    int kind_last;
    int cap;
    kind_now  = write ? m_wr_count : m_rd_count;
    kind_last = write ? m_wr_count_last : m_rd_count_last;
    cap       = write ? DMA_WR_WAIT_MAX : DMA_RD_WAIT_MAX;
    if (write ? dma_wr_valid !== 1'b1 : dma_rd_valid !== 1'b1) return 1'b0;
    if (write && !dma_wr_full && m_rmw_recent) return 1'b0;
    return kind_now + 2 <= cap && kind_last + 2 <= cap
        && m_rd_count + m_wr_count + 2 <= DMA_WAIT_MAX
        && m_rd_count_last + m_wr_count_last + 2 <= DMA_WAIT_MAX;
  endfunction

  // One cycle of the reference model, on the values the DUT saw in this cycle
  task automatic model_step();
    hold_t       any_token;
    hold_t       out_token;
    hold_t       pass;
    set_t        out_set;
    int          class_wake    [5] [$];
    bit          out_park;
    int          wake          [$];
    tb_event_t   now;
    bit          ev_table      [4];
    bit          pass_table    [4];
    wait_class_e class_table   [4];
    int          first;
    int          second;
    bit          way_valid     [4];
    set_t        way_set       [4];
    way_t        way_way       [4];
    bit          way_owned     [4];
    int          way_took      [4];
    int          way_first     [4];
    int          way_rank      [4];
    bit          keep_end;
    way_t        out_way;
    way_give_t   way_gives     [$];
    int          lead;
    bit          claim_found;
    bit          keeps_way;
    bit          claim_taken;
    set_way_t    claim;
    int          rank;
    int          leaving;
    bit          woken;
    int          alloc_uid;
    bit          alloc_park;
    int          issue_uid;
    bit          slot_reserved;
    bit          delayed_free     [DELAYED_N];
    line_t       delayed_line     [DELAYED_N];
    way_t        delayed_freed_way[DELAYED_N];

    // Ways kept for set-and-way operations: every slot that holds one, from the cycle after its
    // allocation until two cycles after its outcome frees the slot, and a way in hand-off
    for (int k = 0; k < WAIT_N; k++) begin
      bit   expect_kept;
      set_t expect_set;
      way_t expect_way;
      expect_kept = slot_owner[k] >= 0 && by_way_of[slot_owner[k]];
      expect_set  = expect_kept ? line_set(exp_req[slot_owner[k]].line) : '0;
      expect_way  = expect_kept ? way_of[slot_owner[k]] : '0;
      if (handoff_valid_q && handoff_slot_q == k) begin
        expect_kept = 1'b1;
        expect_set  = handoff_set_q;
        expect_way  = handoff_way_q;
      end
      if (kept[k].valid !== expect_kept ||
          (expect_kept && (kept[k].set !== expect_set || kept[k].way !== expect_way))) begin
        fail($sformatf(
             "kept way of slot %0d: %0b set %0d way %0d, model %0b set %0d way %0d",
             k,
             kept[k].valid,
             kept[k].set,
             kept[k].way,
             expect_kept,
             expect_set,
             expect_way
             ));
      end
      if (expect_kept) cov_kept++;
    end

    // Way in hand-off
    if (handoff.valid !== handoff_valid_q ||
        (handoff_valid_q && (handoff.set !== handoff_set_q || handoff.way !== handoff_way_q))) begin
      fail($sformatf("o_handoff %0b set %0d way %0d, model %0b set %0d way %0d", handoff.valid,
                     handoff.set, handoff.way, handoff_valid_q, handoff_set_q, handoff_way_q));
    end

    // Tokens at the start of the cycle
    any_token = '0;
    foreach (buffer[k]) any_token |= tok[buffer[k]];
    if (hold !== any_token) fail($sformatf("o_hold %b, model %b", hold, any_token));
    foreach (buffer[k]) begin
      int uid;
      int slot;
      uid  = buffer[k];
      slot = slot_of[uid];
      if (held[slot].valid !== tok[uid].way || (tok[uid].way && (held[slot].set !== line_set(
              key[uid]
          ) || held[slot].way !== tok_way[uid]))) begin
        fail($sformatf("o_held of slot %0d: %0b set %0d way %0d, model %0b set %0d way %0d", slot,
                       held[slot].valid, held[slot].set, held[slot].way, tok[uid].way,
                       line_set(key[uid]), tok_way[uid]));
      end
    end

    // Outcome acted on this cycle
    out_token = out_valid ? tok[out_uid] : '0;
    out_park  = out_valid && out.park;
    pass.ctab = out.hold_unused.ctab && out_token.ctab && !(out_park && out.wclass == WAIT_CTAB);
    pass.mshr = out.hold_unused.mshr && out_token.mshr && !(out_park && out.wclass == WAIT_MSHR);
    pass.wb   = out.hold_unused.wb && out_token.wb && !(out_park && out.wclass == WAIT_WB);
    // A way hold is handed on whenever its holder does not take it, even when it parks for a way,
    // but a holder that parks for a table entry keeps it
    keeps_way = out_park && out.wclass inside {WAIT_MSHR, WAIT_WB, WAIT_CTAB, WAIT_FULL};
    pass.way  = out.hold_unused.way && out_token.way && !keeps_way;
    pass.full = out.hold_unused.full && out_token.full && !(out_park && out.wclass == WAIT_FULL);
    out_set = out_valid ? line_set(key[out_uid]) : '0;
    out_way = out_valid ? tok_way[out_uid] : '0;
    leaving = (out_valid && !out.park) ? out_uid : -1;
    keep_end = leaving >= 0 && by_way_of[leaving];

    now = '{
        ctab_valid: ctab_free_valid,
        ctab_line: ctab_free_line,
        delayed_way: delayed_way_q,
        full_valid: ctab_free_valid && ctab_free_full,
        mshr_valid: mshr_free_valid,
        mshr_line: mshr_free_line,
        wb_valid: wb_free,
        wpass_valid: wpass_done_valid,
        wpass_set: wpass_done_set,
        wpass_way: wpass_done_way,
        keep_valid: handoff_valid_q && handoff_keep_q,
        keep_set: handoff_set_q,
        keep_way: handoff_way_q,
        fill: filled,
        drop: '0,
        drop_set: handoff_set_q,
        drop_way: handoff_way_q,
        mask_write: way_mask_write,
        freed_kept: '{default: 1'b0}
    };

    // A holder that parks for a way again and is woken at once by a release in its set during its
    // flight keeps its way. This cycle's hand-off does not count for that.
    if (out_park && out.wclass == WAIT_WAY && !by_way_of[out_uid] && out_token.way) begin
      bit flight_release;
      flight_release = 1'b0;
      for (int d = 0; d < 3; d++) begin
        set_way_t freed[4];
        freed = '{
            history[d].delayed_way[DELAYED_CTAB],
            history[d].delayed_way[DELAYED_MSHR],
            '{history[d].wpass_valid, history[d].wpass_set, history[d].wpass_way},
            '{history[d].drop.way || history[d].keep_valid, history[d].drop_set, history[d].drop_way}
        };
        foreach (freed[w]) begin
          if (freed[w].valid && freed[w].set == line_set(out.line) &&
              mask_of(out_uid)[freed[w].way]) begin
            flight_release = 1'b1;
          end
        end
      end
      if ((now.delayed_way[DELAYED_CTAB].valid &&
           now.delayed_way[DELAYED_CTAB].set == line_set(out.line) &&
           mask_of(out_uid)[now.delayed_way[DELAYED_CTAB].way]) ||
          (now.delayed_way[DELAYED_MSHR].valid &&
           now.delayed_way[DELAYED_MSHR].set == line_set(out.line) &&
           mask_of(out_uid)[now.delayed_way[DELAYED_MSHR].way]) ||
          (now.wpass_valid && now.wpass_set == line_set(out.line) &&
           mask_of(out_uid)[now.wpass_way])) begin
        flight_release = 1'b1;
      end
      if (flight_release && mask_of(out_uid)[out_way] &&
          !kept_by_flush(line_set(out.line), out_way)) begin
        keeps_way = 1'b1;
        pass.way  = 1'b0;
        cov_rewoken_keep++;
      end
    end
    if (out_valid && (pass != '0)) cov_pass_on++;

    // Table classes: 0 coherence table, 1 miss tracker, 2 write-back, 3 FULL_INVAL slot
    ev_table = '{ctab_free_valid, mshr_free_valid, wb_free, ctab_free_valid && ctab_free_full};
    pass_table = '{pass.ctab, pass.mshr, pass.wb, pass.full};
    class_table = '{WAIT_CTAB, WAIT_MSHR, WAIT_WB, WAIT_FULL};
    for (int c = 0; c < 4; c++) begin
      first  = oldest(class_table[c], 1'b0, '0, -1);
      second = (first >= 0) ? oldest(class_table[c], 1'b0, '0, first) : -1;
      if ((ev_table[c] || pass_table[c]) && first >= 0) class_wake[c].push_back(first);
      if (ev_table[c] && pass_table[c] && second >= 0) begin
        class_wake[c].push_back(second);
        cov_second_wake++;
      end
      if (pass_table[c] && first < 0) begin
        cov_token_drop++;
        case (c)
          0: now.drop.ctab = 1'b1;
          1: now.drop.mshr = 1'b1;
          2: now.drop.wb = 1'b1;
          default: now.drop.full = 1'b1;
        endcase
      end
    end

    // Ways: coherence free and miss free a cycle late, write pass, and the hand-off of the cycle
    // before (a pass-on or the end of a keep). Each way has one owner: a release of a way that
    // another request holds, or a second release of one way in a cycle, gives nothing. The second
    // release of a set skips the request the first one took, and past two every request of the
    // set that may use the way wakes without a hold. A hand-off skips the request that gave it,
    // unless no other request of the set waits for a way.
    for (int s = 0; s < DELAYED_N; s++) begin
      way_valid[s] = delayed_way_q[s].valid;
      way_set[s]   = delayed_way_q[s].set;
      way_way[s]   = delayed_way_q[s].way;
    end
    way_valid[2] = wpass_done_valid;
    way_set[2]   = wpass_done_set;
    way_way[2]   = wpass_done_way;
    way_valid[3] = handoff_valid_q;
    way_set[3]   = handoff_set_q;
    way_way[3]   = handoff_way_q;
    way_gives.delete();
    for (int w = 0; w < 4; w++) begin
      int skip;
      way_owned[w] = 1'b0;
      way_took[w]  = -1;
      way_rank[w]  = 0;
      skip         = -1;
      if (w == 3 && handoff_valid_q &&
          oldest(WAIT_WAY, 1'b1, way_set[w], handoff_uid_q, -1, way_way[w]) >= 0) begin
        skip = handoff_uid_q;
      end
      way_first[w] = oldest(WAIT_WAY, 1'b1, way_set[w], skip, -1, way_way[w]);
      if (!way_valid[w]) continue;
      rank = 0;
      lead = -1;
      for (int v = 0; v < w; v++) begin
        if (way_valid[v] && way_set[v] == way_set[w]) begin
          if (rank == 0) lead = v;
          rank++;
          if (way_way[v] == way_way[w]) way_owned[w] = 1'b1;
        end
      end
      way_rank[w] = rank;
      now.freed_kept[w] = kept_by_flush(way_set[w], way_way[w]);
      if (now.freed_kept[w]) begin
        way_owned[w] = 1'b1;
        cov_kept_release++;
      end
      foreach (buffer[k]) begin
        if ((!out_valid || buffer[k] != out_uid || keeps_way) && tok[buffer[k]].way &&
            line_set(key[buffer[k]]) == way_set[w] &&
            tok_way[buffer[k]] == way_way[w]) begin
          way_owned[w] = 1'b1;
        end
      end
      if (rank > 0) cov_way_dup++;
      if (way_owned[w]) continue;
      if (rank == 0) begin
        way_took[w] = way_first[w];
      end else if (rank == 1) begin
        if (lead >= 0 && !way_owned[lead] && way_took[lead] >= 0 && way_took[lead] == way_first[w])
        begin
          way_took[w] = oldest(WAIT_WAY, 1'b1, way_set[w], way_first[w], skip, way_way[w]);
          if (way_took[w] >= 0) cov_way_second++;
        end else begin
          way_took[w] = way_first[w];
        end
      end else begin
        foreach (buffer[k]) begin
          if (parked_head(
                  buffer[k]
              ) && wcls[buffer[k]] == WAIT_WAY && line_set(
                  key[buffer[k]]
              ) == way_set[w] && !by_way_of[buffer[k]] && buffer[k] != skip &&
              mask_of(buffer[k])[way_way[w]]) begin
            wake.push_back(buffer[k]);
          end
        end
      end
      if (way_took[w] >= 0) way_gives.push_back('{way_took[w], way_way[w], way_set[w]});
    end
    // A giver skipped for other waiters beside another release of its set wakes without a hold,
    // since the earlier release may have taken the only other waiter
    if (handoff_valid_q && !handoff_keep_q && !way_owned[3] && way_rank[3] > 0 &&
        handoff_uid_q >= 0 &&
        oldest(WAIT_WAY, 1'b1, handoff_set_q, handoff_uid_q, -1, handoff_way_q) >= 0 &&
        parked_head(handoff_uid_q) && wcls[handoff_uid_q] == WAIT_WAY &&
        !by_way_of[handoff_uid_q] && line_set(key[handoff_uid_q]) == handoff_set_q &&
        mask_of(handoff_uid_q)[handoff_way_q]) begin
      wake.push_back(handoff_uid_q);
      cov_giver_wake++;
    end

    // A hand-off that nobody takes frees the way for parkers in flight, and so does one beside
    // another release of its set
    if (handoff_valid_q && !handoff_keep_q && !way_owned[3] &&
        (way_first[3] < 0 || way_rank[3] > 0)) begin
      now.drop.way = 1'b1;
      if (way_first[3] < 0) cov_token_drop++;
    end

    // A set-and-way operation waiting for a way wakes, without a token, at a fill into its way
    foreach (buffer[k]) begin
      int uid;
      uid = buffer[k];
      if (parked_head(
              uid
          ) && wcls[uid] == WAIT_WAY && by_way_of[uid] && filled.valid && filled.set == line_set(
              key[uid]
          ) && filled.way == way_of[uid]) begin
        wake.push_back(uid);
        cov_way_op_wake++;
      end
    end

    // Hold-class waiters wake while no request holds their way and no hand-off carries it
    foreach (buffer[k]) begin
      int uid;
      uid = buffer[k];
      if (parked_head(uid) && wcls[uid] == WAIT_HOLD) begin
        if (!hold_busy(line_set(key[uid]), hold_way[uid])) begin
          wake.push_back(uid);
          if (mask_write_q) cov_hold_mask_wake++;
          if (took_valid_q && took_set_q == line_set(key[uid]) && took_way_q == hold_way[uid]) begin
            cov_hold_taken_wake++;
          end
          if (hold_handed[uid]) cov_hold_handed_wake++;
        end else if (handoff_valid_q && handoff_set_q == line_set(key[uid]) &&
                     handoff_way_q == hold_way[uid]) begin
          hold_handed[uid] = 1'b1;
        end
      end
    end

    // A mask write wakes every request waiting for a way
    if (way_mask_write) begin
      cov_mask_write++;
      foreach (buffer[k]) begin
        if (parked_head(buffer[k]) && wcls[buffer[k]] == WAIT_WAY && !by_way_of[buffer[k]]) begin
          wake.push_back(buffer[k]);
        end
      end
    end

    // Released line locks
    foreach (buffer[k]) begin
      int uid;
      uid = buffer[k];
      if (parked_head(
              uid
          ) && wcls[uid] == WAIT_LINE && ((ctab_free_valid && key[uid] == ctab_free_line) ||
                                          (mshr_free_valid && key[uid] == mshr_free_line))) begin
        wake.push_back(uid);
      end
    end

    // Followers whose older slots of the line are all gone
    foreach (buffer[k]) begin
      int uid;
      uid = buffer[k];
      if (st[uid] == M_PARKED && follow[uid] && !older_in_line(uid, leaving)) begin
        wake.push_back(uid);
        cov_promote++;
      end
    end

    // Park check against the events since P0
    woken = 1'b0;
    if (out_park) begin
      woken = event_hit(now, out.wclass, out.line, by_way_of[out_uid], way_of[out_uid],
                        mask_of(out_uid));
      for (int d = 0; d < 3; d++) begin
        woken = woken || event_hit(history[d], out.wclass, out.line, by_way_of[out_uid],
                                   way_of[out_uid], mask_of(out_uid));
      end
      if (woken) cov_window_wake++;
      // A hold-class park finds its way free of holds at once
      if (out.wclass == WAIT_HOLD) woken = !hold_busy(line_set(out.line), out.way);
    end

    // A way parker claims the latest way freed in its set during its flight, unless another
    // request holds it or this cycle gives it away
    claim_found = 1'b0;
    claim_taken = 1'b0;
    if (out_park && out.wclass == WAIT_WAY && !by_way_of[out_uid]) begin
      for (int d = 2; d >= -1; d--) begin
        tb_event_t seen;
        set_way_t  freed[4];
        seen = (d < 0) ? now : history[d];
        freed = '{
            seen.delayed_way[DELAYED_CTAB],
            seen.delayed_way[DELAYED_MSHR],
            '{seen.wpass_valid, seen.wpass_set, seen.wpass_way},
            '{seen.drop.way || seen.keep_valid, seen.drop_set, seen.drop_way}
        };
        for (int w = 3; w >= 0; w--) begin
          if (freed[w].valid && freed[w].set == line_set(out.line) &&
              mask_of(out_uid)[freed[w].way] && !seen.freed_kept[w]) begin
            claim_found = 1'b1;
            claim       = freed[w];
          end
        end
      end
      foreach (buffer[k]) begin
        if (buffer[k] != out_uid && tok[buffer[k]].way && line_set(key[buffer[k]]) == claim.set &&
            tok_way[buffer[k]] == claim.way) begin
          claim_taken = 1'b1;
        end
      end
      foreach (way_gives[k]) begin
        if (way_gives[k].set == claim.set && way_gives[k].way == claim.way) claim_taken = 1'b1;
      end
      // nor the way it hands on itself
      if (pass.way && out_set == claim.set && out_way == claim.way) claim_taken = 1'b1;
    end

    // Replay issued this cycle
    issue_uid = -1;
    slot_reserved = rmw_hist[RMW_WAVE_GAP-1] && wave_due;
    if (op_valid && op.has_slot && !(dut.u_wait.i_alloc_valid && !dut.u_wait.i_alloc_park)) begin
      if (uid_of_op(op) < 0) begin
        fail("replay of an unknown request");
      end else begin
        issue_uid = uid_of_op(op);
        if (is_dma_op[issue_uid]) cov_dma_replay++;
        if (st[issue_uid] != M_READY) begin
          fail($sformatf(
               "replay of request %0d, which the model holds in state %s",
               issue_uid,
               st[issue_uid].name()
               ));
        end
        foreach (buffer[k]) begin
          if (st[buffer[k]] == M_READY && replays_before(buffer[k], issue_uid)) begin
            fail($sformatf(
                 "replay of request %0d ahead of the woken request %0d", issue_uid, buffer[k]));
          end
          if (st[buffer[k]] == M_READY && age[buffer[k]] < age[issue_uid]) cov_flush_first++;
        end
        if (op.holder !== tok[issue_uid]) begin
          fail($sformatf("replay holder %b, model %b", op.holder, tok[issue_uid]));
        end
        if (op.holder != '0) cov_holder_issue++;
        if (op.slot != wait_idx_t'(slot_of[issue_uid])) fail("replay from the wrong slot");
        if (op.req !== exp_req[issue_uid]) fail("replayed request content differs");
      end
    end

    // Replays come before new operations
    begin
      int best;
      best = -1;
      foreach (buffer[k]) begin
        if (st[buffer[k]] == M_READY && (best < 0 || replays_before(buffer[k], best))) begin
          best = buffer[k];
        end
      end
      if (issue_uid >= 0 && m_offer_urgent) begin
        fail($sformatf("request %0d replayed ahead of an urgent DMA offer", issue_uid));
      end
      if (best >= 0 && !m_offer_urgent && op_valid && op.has_slot && dut.u_wait.i_alloc_valid
          && !dut.u_wait.i_alloc_park && dut.u_wait.i_alloc_kind == OPK_REQ
          && (!credit_kind(
              is_maint[best] ? OPK_FLUSH : OPK_REQ
          ) || credits_out < RSP_SLOTS) && !slot_reserved && !held_line(
              exp_req[best].line, set_wait(best)
          ) && !late_held(
              exp_req[best].line
          ) && !(rmw_uid(
              best
          ) && m_partial_recent) &&
              (!is_dma_op[best] || (dma_rules_pass(
               ) && !(dma_write_of[best] && !exp_req[best].dma.full && m_rmw_recent)))) begin
        fail($sformatf("new operation issued while request %0d was woken and eligible", best));
      end
      if (best >= 0 && is_dma_op[best] && m_head_ready && m_head_first && m_reserved_soon) begin
        cov_dma_held_reserved++;
      end

      // A woken set-and-way operation behind the write passes of its set lets no RMW past it, so
      // it waits at most WAY_HOLD cycles for them.
      if (best >= 0 && set_wait(best) && held_line(exp_req[best].line, 1'b1)) begin
        if (op_valid && op.has_slot && dut.u_wait.i_alloc_valid && !dut.u_wait.i_alloc_park
            && rmw_op(
                op
            )) begin
          fail($sformatf("RMW issued past the set-and-way operation %0d waiting on its set", best));
        end
        if (dma_wr_valid && !dma_wr_full) cov_dma_fenced++;
        if (way_wait_uid != best) way_wait_cycles = 0;
        way_wait_uid = best;
        way_wait_cycles++;
        if (way_wait_cycles > WAY_HOLD) begin
          fail($sformatf(
               "set-and-way operation %0d held by its set for %0d cycles", best, way_wait_cycles));
        end
        if (way_wait_cycles > cov_way_wait_longest) cov_way_wait_longest = way_wait_cycles;
      end else begin
        way_wait_uid    = -1;
        way_wait_cycles = 0;
      end
      if (best >= 0 && credits_out == RSP_SLOTS) cov_credit_block++;
      if (best >= 0 && slot_reserved) cov_slot_block++;
      if (issue_uid >= 0 && rmw_hist[RMW_WAVE_GAP-1] && !wave_due) cov_slot_freed++;
      if (best >= 0 && held_line(exp_req[best].line, by_way_of[best])) cov_line_block++;
      if (best >= 0 && by_way_of[best] && held_line(
              exp_req[best].line, 1'b1
          ) && !held_line(
              exp_req[best].line, 1'b0
          )) begin
        cov_set_block++;
      end
    end

    // Allocation of a new request or maintenance operation
    alloc_uid  = -1;
    alloc_park = dut.u_wait.i_alloc_park;
    if (dut.u_wait.i_alloc_valid) begin
      int   expected_uid;
      req_t alloc_req;
      alloc_req = dut.u_wait.i_alloc_req;
      if (dut.u_wait.i_alloc_kind == OPK_SCRUB) begin
        // A scrub carries only its line, and it is the oldest queued one
        if (scrub_model.size() == 0) begin
          fail("scrub issued with no line queued");
          expected_uid = -1;
        end else begin
          expected_uid               = uid_next++;
          exp_req[expected_uid]      = '0;
          exp_req[expected_uid].line = scrub_model[0];
          is_maint[expected_uid]     = 1'b1;
          is_scrub[expected_uid]     = 1'b1;
          ordered[expected_uid]      = 1'b1;
          by_way_of[expected_uid]    = 1'b0;
          way_of[expected_uid]       = '0;
          st[expected_uid]           = M_SENT;
          scrub_taken                = 1'b1;
          cov_scrub_issue++;
          if (maint_valid) cov_scrub_beside_flush++;
        end
      end else if (dma_kind(dut.u_wait.i_alloc_kind)) begin
        bit write;
        write = dut.u_wait.i_alloc_kind == OPK_DMA_WR;
        if (write ? dma_wr_q.size() == 0 : dma_rd_q.size() == 0) begin
          fail("DMA operation given a slot with no offer");
          expected_uid = -1;
        end else if (write ? !(dma_wr_valid && dma_wr_ready) : !(dma_rd_valid && dma_rd_ready))
        begin
          fail("DMA operation given a slot without its offer being taken");
          expected_uid = -1;
        end else begin
          expected_uid = write ? dma_wr_q[0] : dma_rd_q[0];
          if (st[expected_uid] != M_SENT) begin
            fail($sformatf("DMA operation %0d given a slot twice", expected_uid));
          end
          accept_cycle[expected_uid] = cycle;
          if (write) cov_dma_wr_taken++;
          else cov_dma_rd_taken++;
          if (alloc_park) cov_dma_park++;
        end
      end else if (dut.u_wait.i_alloc_kind == OPK_REQ) begin
        if (accepted.size() == 0) begin
          fail("allocation of a request that was never accepted");
          expected_uid = -1;
        end else begin
          expected_uid = accepted.pop_front();
        end
      end else begin
        expected_uid = uid_of_tag.exists(tag_of(alloc_req.src, alloc_req.tid)) ?
            uid_of_tag[tag_of(alloc_req.src, alloc_req.tid)] : -1;
      end
      if (expected_uid >= 0) begin
        alloc_uid = expected_uid;
        if (is_maint[alloc_uid]) accept_cycle[alloc_uid] = cycle;
        if (!is_maint[alloc_uid] && !is_dma_op[alloc_uid]) begin
          exp_req[alloc_uid].req_class = expected_class(alloc_uid);
        end
        if (alloc_req !== exp_req[alloc_uid]) begin
          fail($sformatf("request %0d reassembled or classified wrongly", alloc_uid));
        end
        if (slot_owner[dut.u_wait.o_free_slot] >= 0) begin
          fail($sformatf("slot %0d allocated twice", dut.u_wait.o_free_slot));
        end
        age[alloc_uid] = age_next;
        keyed_from[alloc_uid].delete();
        keyed_to[alloc_uid].delete();
        keyed_line[alloc_uid].delete();
        begin
          bit must_park;
          must_park = 1'b0;
          foreach (buffer[k]) begin
            int other;
            other = buffer[k];
            if (other != leaving && ordered[other] && ordered[alloc_uid] && same_chain(
                    other, alloc_uid
                )) begin
              must_park = 1'b1;
              if (by_way_of[other] && !by_way_of[alloc_uid]) cov_line_follow++;
            end
            if (other != leaving && ordered[other] && ordered[alloc_uid]
                && exp_req[other].line == exp_req[alloc_uid].line
                && !same_chain(
                    other, alloc_uid
                )) begin
              cov_key_apart++;
            end
          end
          if (alloc_park !== must_park) begin
            fail($sformatf(
                 "request %0d direct park %0b, model %0b", alloc_uid, alloc_park, must_park));
          end
          if (must_park) cov_direct_park++;
        end
        if (!alloc_park) begin
          if (!(op_valid && op.has_slot && op.req === exp_req[alloc_uid])) begin
            fail($sformatf("request %0d allocated but not issued", alloc_uid));
          end
        end
      end
    end

    // Apply the outcome
    if (out_valid) begin
      tok[out_uid]     = '0;
      tok[out_uid].way = out_token.way && keeps_way;
      if (out.park) begin
        st[out_uid]   = woken ? M_READY : M_PARKED;
        wcls[out_uid] = out.wclass;
        key[out_uid]  = out.line;
        // Keyed from the next allocation on, which is this cycle's if there is one
        if (by_way_of[out_uid]) begin
          if (line_keyed(
                  out_uid
              ) && (out.wclass != WAIT_LINE || out.line != keyed_line[out_uid][$])) begin
            keyed_to[out_uid][$] = age_next + ((alloc_uid >= 0) ? 1 : 0);
          end
          if (out.wclass == WAIT_LINE && !line_keyed(out_uid)) begin
            keyed_from[out_uid].push_back(age_next + ((alloc_uid >= 0) ? 1 : 0));
            keyed_to[out_uid].push_back(KEYED_OPEN);
            keyed_line[out_uid].push_back(out.line);
            cov_line_keyed++;
          end
        end
        if (woken) ready_since[out_uid] = cycle;
        if (out.wclass == WAIT_HOLD) begin
          hold_way[out_uid]    = out.way;
          hold_handed[out_uid] = 1'b0;
          cov_hold_park++;
          if (woken) cov_hold_record_wake++;
          if (out_token.way) cov_hold_token_passed++;
        end
      end else begin
        // Per-line arrival order of performed requests
        if (ordered[out_uid] && older_in_line(out_uid, -1)) begin
          fail($sformatf("request %0d performed ahead of an older request to its line", out_uid));
        end
        st[out_uid] = M_DONE;
        slot_owner[slot_of[out_uid]] = -1;
        if (is_dma_op[out_uid]) begin
          if (dma_write_of[out_uid]) dma_wr_owner[wbuf_idx_t'(exp_req[out_uid].dma.slot)] = -1;
          else dma_rd_owner[rbuf_idx_t'(exp_req[out_uid].dma.slot)] = -1;
        end
        remove_from_buffer(out_uid);
      end
    end

    // Every waiter woken for a class holds a token of it
    for (int c = 0; c < 5; c++) begin
      for (int k = 0; k < class_wake[c].size(); k++) begin
        int uid;
        uid = class_wake[c][k];
        if (st[uid] == M_PARKED) begin
          st[uid]          = M_READY;
          ready_since[uid] = cycle;
          case (c)
            0: tok[uid].ctab = 1'b1;
            1: tok[uid].mshr = 1'b1;
            2: tok[uid].wb = 1'b1;
            3: begin
              tok[uid].full = 1'b1;
              cov_full_wake++;
            end
            default: ;
          endcase
        end
      end
    end
    foreach (way_gives[k]) begin
      int uid;
      uid = way_gives[k].uid;
      if (st[uid] == M_PARKED) begin
        st[uid]          = M_READY;
        ready_since[uid] = cycle;
        tok[uid].way     = 1'b1;
        tok_way[uid]     = way_gives[k].way;
      end
    end
    // Other wake-ups
    foreach (wake[k]) begin
      if (st[wake[k]] == M_PARKED) begin
        st[wake[k]]          = M_READY;
        follow[wake[k]]      = 1'b0;
        ready_since[wake[k]] = cycle;
      end
    end

    if (woken) begin
      case (out.wclass)
        WAIT_CTAB: tok[out_uid].ctab = 1'b1;
        WAIT_MSHR: tok[out_uid].mshr = 1'b1;
        WAIT_WB:   tok[out_uid].wb = 1'b1;
        WAIT_WAY: begin
          if (!by_way_of[out_uid] && claim_found && !claim_taken && !keeps_way) begin
            tok[out_uid].way = 1'b1;
            tok_way[out_uid] = claim.way;
          end
        end
        WAIT_FULL: tok[out_uid].full = 1'b1;
        default:   ;
      endcase
    end

    // A mask write cancels every way hold
    if (way_mask_write) begin
      foreach (buffer[k]) tok[buffer[k]].way = 1'b0;
    end

    // Issue
    if (issue_uid >= 0) st[issue_uid] = M_FLIGHT;
    if (alloc_uid >= 0) begin
      st[alloc_uid]                  = alloc_park ? M_PARKED : M_FLIGHT;
      follow[alloc_uid]              = alloc_park;
      // A direct park waits for its line. Set the class here, because no outcome does it and the
      // array starts random in some simulators, which could make a follower look like a way waiter.
      wcls[alloc_uid]                = WAIT_LINE;
      tok[alloc_uid]                 = '0;
      key[alloc_uid]                 = exp_req[alloc_uid].line;
      age[alloc_uid]                 = age_next++;
      slot_of[alloc_uid]             = int'(dut.u_wait.o_free_slot);
      slot_owner[slot_of[alloc_uid]] = alloc_uid;
      buffer.push_back(alloc_uid);
    end

    // History of events for later park checks
    history[2] = history[1];
    history[1] = history[0];
    history[0] = now;
    delayed_free = '{ctab_free_valid, mshr_free_valid};
    delayed_line = '{ctab_free_line, mshr_free_line};
    delayed_freed_way = '{ctab_free_way, mshr_free_way};
    for (int s = 0; s < DELAYED_N; s++) begin
      delayed_way_q[s].valid = delayed_free[s];
      if (delayed_free[s]) begin
        delayed_way_q[s].set = line_set(delayed_line[s]);
        delayed_way_q[s].way = delayed_freed_way[s];
      end
    end
    handoff_valid_q = pass.way || keep_end;
    took_valid_q    = out_valid && out_token.way && !keeps_way && !pass.way;
    took_set_q      = out_set;
    took_way_q      = out_way;
    mask_write_q    = way_mask_write;
    handoff_keep_q  = keep_end;
    handoff_uid_q   = out_valid ? out_uid : -1;
    handoff_slot_q  = out_valid ? slot_of[out_uid] : -1;
    handoff_set_q   = out_set;
    handoff_way_q   = keep_end ? way_of[leaving] : out_way;
  endtask

  // Scrub requests merge with a queued line, or are dropped when all entries are taken and none
  // leaves in the same cycle
  task automatic check_scrub_queue();
    bit merged;
    bit drop;
    merged = 1'b0;
    drop   = 1'b0;
    if (scrub_valid) begin
      foreach (scrub_model[k]) begin
        if (scrub_model[k] == scrub_line) merged = 1'b1;
      end
      drop = !merged && scrub_model.size() == SCRUB_DEPTH && !scrub_taken;
      if (merged) cov_scrub_merge++;
      if (drop) cov_scrub_drop++;
      if (!merged && !drop) scrub_model.push_back(scrub_line);
    end
    if (scrub_drop !== drop) begin
      fail($sformatf("scrub drop %b, model %b", scrub_drop, drop));
    end
    if (scrub_taken) void'(scrub_model.pop_front());
  endtask

  // Issue rules on every operation entering P0
  task automatic check_issue();
    if (!op_valid) return;
    if (op.kind != OPK_CLNUP && rmw_hist[RMW_WAVE_GAP-1] && wave_due) begin
      fail("data-array operation issued in a cycle reserved for a write wave");
    end
    if (held_line(op.req.line, op.by_way)) begin
      fail("operation issued to a line whose write wave has not landed");
    end
    if (op.kind inside {OPK_REQ, OPK_FLUSH, OPK_SCRUB} && late_held(op.req.line)) begin
      fail("request issued to a line whose reservation clear has not landed");
    end
    if (credit_kind(op.kind)) begin
      if (credits_out >= RSP_SLOTS) fail("operation issued without a response credit");
      credits_out++;
    end
    if (op.kind == OPK_FILL) begin
      if (fill_q.size() == 0 || !fill_valid) begin
        fail("fill issued that was never offered");
      end else if (op.fill !== fill_q[0] || op.req.line !== fill_q[0].line || !fill_ready) begin
        fail("fill issued out of order or changed");
      end
    end
    if (fill_ready && !(op_valid && op.kind == OPK_FILL)) fail("fill taken but not issued");
    if (op.kind == OPK_CLNUP) begin
      if (clnup_sent_src_q.size() == 0) begin
        fail("cleanup issued that was never accepted");
      end else begin
        l1_id_t src;
        line_t  line;
        src  = clnup_sent_src_q.pop_front();
        line = clnup_sent_line_q.pop_front();
        void'(clnup_sent_cycle_q.pop_front());
        if (op.clnup_src !== src || op.req.line !== line) fail("cleanup issued out of order");
      end
    end
    if ((op.kind == OPK_FILL || op.kind == OPK_CLNUP) && op.has_slot) begin
      fail("fill or cleanup issued with a wait slot");
    end
  endtask

  // DMA offers and operations against the rules of the DMA port
  task automatic check_dma();
    bit rd_take;
    bit wr_take;
    bit rd_clear;
    bit wr_clear;
    bit maint_alloc;
    int rd_now;
    int wr_now;

    rd_take  = dma_rd_valid && dma_rd_ready;
    wr_take  = dma_wr_valid && dma_wr_ready;
    rd_clear = clear_candidate(1'b0);
    wr_clear = clear_candidate(1'b1);

    // A taken offer is given a slot in the same cycle as its own kind, and nothing else is
    if (dma_rd_ready && !dma_rd_valid) fail("DMA read ready without an offer");
    if (dma_wr_ready && !dma_wr_valid) fail("DMA write ready without an offer");
    if (rd_take && wr_take) fail("both DMA offers taken in one cycle");
    if (rd_take != (dut.u_wait.i_alloc_valid && dut.u_wait.i_alloc_kind == OPK_DMA_RD)) begin
      fail("DMA read offer taken and DMA read slot given disagree");
    end
    if (wr_take != (dut.u_wait.i_alloc_valid && dut.u_wait.i_alloc_kind == OPK_DMA_WR)) begin
      fail("DMA write offer taken and DMA write slot given disagree");
    end

    // Hit latency of a direct read at the head: it enters P0 within two cycles of reaching the
    // head, while it had a credit and a free slot. Fills, DMA operations and cycles reserved by
    // partial DMA writes may take P0 from it. A cleanup, a replay or maintenance operation that
    // went ahead, a cycle reserved by another RMW or a same-line hold excuses it.
    if (op_valid && (op.kind inside {OPK_CLNUP, OPK_FLUSH, OPK_SCRUB}
                     || (op.kind == OPK_REQ && !(dut.u_wait.i_alloc_valid
                                                 && !dut.u_wait.i_alloc_park)))) begin
      head_clean = 1'b0;
    end
    if (rmw_hist[RMW_WAVE_GAP-1] && wave_due && !partial_dma_hist[RMW_WAVE_GAP-1]) begin
      head_clean = 1'b0;
    end
    // Urgent maintenance that parks behind a waiter of its line takes the new-operation position
    // for a cycle without a P0 pass, so it excuses the head like maintenance that enters P0
    if (dut.u_wait.i_alloc_valid && dut.u_wait.i_alloc_park
        && dut.u_wait.i_alloc_kind inside {OPK_FLUSH, OPK_SCRUB}) begin
      head_clean = 1'b0;
    end
    if (prev_head_uid >= 0 && (held_line(
            exp_req[prev_head_uid].line, 1'b0
        ) || late_held(
            exp_req[prev_head_uid].line
        ) || exp_req[prev_head_uid].op != DREQ_RD)) begin
      head_clean = 1'b0;
    end
    if (dut.u_wait.i_alloc_valid && !dut.u_wait.i_alloc_park
        && dut.u_wait.i_alloc_kind == OPK_REQ && head_clean) begin
      if (cycle - head_since > max_head_latency) max_head_latency = int'(cycle - head_since);
      if (cycle - head_since == 2) cov_head_latency_two++;
      if (cycle - head_since > 2) begin
        fail($sformatf(
             "direct read entered P0 %0d cycles after reaching the head beside DMA",
             cycle - head_since
             ));
      end
    end

    // Entry cycles for the directed cases
    if (record_entries && dut.u_wait.i_alloc_valid && !dut.u_wait.i_alloc_park
        && dut.u_wait.i_alloc_kind == OPK_REQ) begin
      req_entries.push_back(cycle);
    end
    if (op_valid && op.kind == OPK_SCRUB) scrub_entries.push_back(cycle);
    if (record_entries && op_valid && dma_kind(op.kind)) dma_entries.push_back(cycle);

    // The rules at P0
    if (op_valid && dma_kind(op.kind)) begin
      bit is_new;
      is_new = dut.u_wait.i_alloc_valid && !dut.u_wait.i_alloc_park &&
          dma_kind(dut.u_wait.i_alloc_kind);
      if (op.kind == OPK_DMA_WR && !op.req.dma.full) begin
        cov_dma_partial++;
        partial_cycles.push_back(cycle);
        if (m_rmw_recent) fail("partial DMA write within two cycles after an RMW");
      end
      if (!dma_rules_pass()) begin
        fail($sformatf(
             "DMA %s entered P0 ahead of the direct head (first %0b, reserved %0b, two free %0b)",
             is_new ? "offer" : "replay",
             m_head_first,
             m_reserved_soon,
             m_free_two
             ));
      end else if (m_head_ready) begin
        cov_dma_pass_first++;
      end
      if (m_head_ready && m_free_now < 2) fail("DMA operation took one of the last free slots");
    end
    if (op_valid && rmw_op(op) && m_partial_recent) begin
      fail("RMW entered P0 within two cycles after a partial DMA write");
    end
    if (dma_wr_valid && !dma_wr_full && m_rmw_recent && !wr_take) cov_dma_spacing_block++;
    if (m_partial_recent && ((prev_head_uid >= 0 && rmw_uid(
            prev_head_uid
        )) || (m_replay_best >= 0 && rmw_uid(
            m_replay_best
        )) || scrub_model.size() > 0)) begin
      cov_rmw_after_partial++;
    end
    if (m_head_ready && m_head_first && !m_reserved_soon && !m_free_two
        && (rd_clear || wr_clear)) begin
      cov_dma_held_slots++;
    end

    // Both offers candidates: they take turns
    if ((rd_take || wr_take) && rd_clear && wr_clear) begin
      if (wr_take != (last_dma_kind == 0)) begin
        fail($sformatf("DMA %s taken out of turn", wr_take ? "write" : "read"));
      end else begin
        cov_dma_alternate++;
      end
    end
    if (rd_take || wr_take) begin
      int uid;
      uid = wr_take ? dma_wr_q[0] : dma_rd_q[0];
      if (offer_since[uid] >= 0 && cycle - offer_since[uid] > max_offer_wait) begin
        max_offer_wait = cycle - offer_since[uid];
      end
      if (offer_since[uid] >= 0 && offer_clean[uid]) begin
        if (cycle - offer_since[uid] > max_clean_wait) max_clean_wait = cycle - offer_since[uid];
        if (cycle - offer_since[uid] > OFFER_WAIT_LIMIT) begin
          fail($sformatf(
               "DMA offer %0d entered %0d cycles after its offer below its caps",
               uid,
               cycle - offer_since[uid]
               ));
        end
      end
      last_dma_kind = wr_take ? 1 : 0;
      last_dma_take = cycle;
    end

    // Maintenance waits for a DMA offer as for a request, until its patience runs out
    maint_alloc = dut.u_wait.i_alloc_valid && dut.u_wait.i_alloc_kind inside {OPK_FLUSH, OPK_SCRUB};
    if (maint_alloc && (rd_clear || wr_clear)
        && !(maint_since >= 0 && cycle - maint_since >= MAINT_PATIENCE)) begin
      fail("maintenance operation taken ahead of a waiting DMA offer");
    end
    if ((rd_take || wr_take) && (maint_valid || scrub_model.size() > 0)) cov_maint_behind_dma++;

    // Caps, over every slot in flight or parked after this cycle
    rd_now = 0;
    wr_now = 0;
    foreach (buffer[k]) begin
      if (is_dma_op[buffer[k]] && !dma_write_of[buffer[k]]) rd_now++;
      if (is_dma_op[buffer[k]] && dma_write_of[buffer[k]]) wr_now++;
    end
    if (rd_now > DMA_RD_WAIT_MAX) fail($sformatf("%0d DMA reads hold wait slots", rd_now));
    if (wr_now > DMA_WR_WAIT_MAX) fail($sformatf("%0d DMA writes hold wait slots", wr_now));
    if (rd_now + wr_now > DMA_WAIT_MAX) begin
      fail($sformatf("%0d DMA operations hold wait slots", rd_now + wr_now));
    end
    if (rd_now == DMA_RD_WAIT_MAX) cov_dma_rd_cap++;
    if (wr_now == DMA_WR_WAIT_MAX) cov_dma_wr_cap++;
    if (rd_now + wr_now == DMA_WAIT_MAX) cov_dma_total_cap++;
    if (rd_now > max_rd_count) max_rd_count = rd_now;
    if (wr_now > max_wr_count) max_wr_count = wr_now;
    if (rd_now + wr_now > max_dma_count) max_dma_count = rd_now + wr_now;

    // Urgency. The request port is closed exactly while some count stands at MAINT_PATIENCE, and
    // a count restarts when its operation enters P0 and holds while no ready direct request waits.
    begin
      bit expect_ready;
      bit replay_issued;
      expect_ready = ready_last && m_queued < DREQ_DEPTH && !m_port_closed;
      if (dreq_ready !== expect_ready) begin
        fail($sformatf(
             "request port ready %b, model %b (waits read %0d, write %0d, replay %0d)",
             dreq_ready,
             expect_ready,
             m_rd_wait,
             m_wr_wait,
             m_replay_wait
             ));
      end
      if (m_port_closed) begin
        cov_port_closed++;
        if (port_closed_since < 0) port_closed_since = cycle;
        if (half_write) cov_closed_mid_write++;
      end
      replay_issued = m_replay_best >= 0 && op_valid && op.has_slot
          && !(dut.u_wait.i_alloc_valid && !dut.u_wait.i_alloc_park)
          && uid_of_op(op) == m_replay_best;
      if ((rd_take && m_rd_wait == MAINT_PATIENCE)
          || (wr_take && m_wr_wait == MAINT_PATIENCE)) begin
        cov_dma_urgent++;
      end
      if (replay_issued && is_dma_op[m_replay_best] && m_replay_wait == MAINT_PATIENCE) begin
        cov_dma_replay_urgent++;
      end
      if (port_closed_since >= 0 && (((rd_take && m_rd_wait == MAINT_PATIENCE)
          || (wr_take && m_wr_wait == MAINT_PATIENCE)) || (replay_issued && is_dma_op[m_replay_best]
          && m_replay_wait == MAINT_PATIENCE))) begin
        if (cycle - port_closed_since > max_close_to_take) begin
          max_close_to_take = cycle - port_closed_since;
        end
        if (((rd_take && m_rd_wait == MAINT_PATIENCE) || (wr_take && m_wr_wait == MAINT_PATIENCE))
            && cycle - port_closed_since > max_offer_close_to_take) begin
          max_offer_close_to_take = cycle - port_closed_since;
        end
      end
      if (dma_rd_valid && dma_rd_q.size() > 0 && !(below_caps(1'b0) && m_free_now > 0)) begin
        offer_clean[dma_rd_q[0]] = 1'b0;
      end
      if (dma_wr_valid && dma_wr_q.size() > 0 && !(below_caps(1'b1) && m_free_now > 0)) begin
        offer_clean[dma_wr_q[0]] = 1'b0;
      end
      if (rd_take) begin
        m_rd_wait = 0;
      end else if (dma_rd_valid && below_caps(
              1'b0
          ) && m_free_now > 0 && m_rd_wait < MAINT_PATIENCE) begin
        m_rd_wait++;
      end
      if (wr_take) begin
        m_wr_wait = 0;
      end else if (dma_wr_valid && below_caps(
              1'b1
          ) && m_free_now > 0 && m_wr_wait < MAINT_PATIENCE) begin
        m_wr_wait++;
      end
      if (m_replay_best >= 0 && is_dma_op[m_replay_best]) begin
        if (replay_issued) begin
          m_replay_wait = 0;
        end else if (m_head_ready && m_replay_wait < MAINT_PATIENCE) begin
          m_replay_wait++;
        end
      end
      if (m_rd_wait < MAINT_PATIENCE && m_wr_wait < MAINT_PATIENCE
          && m_replay_wait < MAINT_PATIENCE) begin
        port_closed_since = -1;
      end
      m_rd_taken_last = rd_take;
      m_wr_taken_last = wr_take;
      m_alloc_last    = dut.u_wait.i_alloc_valid;
    end

    // Offers are taken in the end
    if (dma_rd_q.size() > 0 && offer_since[dma_rd_q[0]] >= 0
        && cycle - offer_since[dma_rd_q[0]] > OFFER_LIMIT) begin
      fail($sformatf("DMA read %0d offered for %0d cycles", dma_rd_q[0], OFFER_LIMIT));
      offer_since[dma_rd_q[0]] = cycle;
    end
    if (dma_wr_q.size() > 0 && offer_since[dma_wr_q[0]] >= 0
        && cycle - offer_since[dma_wr_q[0]] > OFFER_LIMIT) begin
      fail($sformatf("DMA write %0d offered for %0d cycles", dma_wr_q[0], OFFER_LIMIT));
      offer_since[dma_wr_q[0]] = cycle;
    end
  endtask

  // Watchdogs: woken waiters replay, requests finish, queues drain
  task automatic check_progress();
    foreach (buffer[k]) begin
      int uid;
      uid = buffer[k];
      if (st[uid] == M_READY && cycle - ready_since[uid] > READY_LIMIT) begin
        fail($sformatf("woken request %0d not replayed for %0d cycles", uid, READY_LIMIT));
        ready_since[uid] = cycle;
      end
      if (cycle - accept_cycle[uid] > LATENCY_LIMIT) begin
        foreach (buffer[j]) begin
          $display("  held: request %0d %s class %s follower %0b line %h", buffer[j],
                   st[buffer[j]].name(), wcls[buffer[j]].name(), follow[buffer[j]],
                   exp_req[buffer[j]].line);
        end
        fail($sformatf(
             "request %0d not performed within %0d cycles (lost wake-up or starvation)",
             uid,
             LATENCY_LIMIT
             ));
        accept_cycle[uid] = cycle;
      end
    end
    if (clnup_sent_cycle_q.size() > 0 && cycle - clnup_sent_cycle_q[0] > QUEUE_LIMIT) begin
      fail("cleanup starved");
      clnup_sent_cycle_q[0] = cycle;
    end
  endtask

  // -------------------------------------------------------------------------
  // End of cycle: handshakes, reference model and checks
  // -------------------------------------------------------------------------
  bit ready_last;
  bit full_expected;
  int cov_full_queued;

  // L1 class maps. A new map is drawn every 64 cycles, and a direct request must carry the class
  // of its L1 in the map of the cycle after its first flit. Classes come from a hash, to leave
  // the random stream of the stimulus alone.
  l1_class_map_t class_maps  [$];
  int            map_version;
  int            map_version_at[longint];
  longint        first_flit_cycle;
  longint        class_cycle [int];
  int            cov_class_change;

  initial begin
    class_maps.push_back('0);
    map_version = 0;
    l1_class    = '0;
  end

  function automatic req_class_t class_hash(int unsigned a, int unsigned b);
    logic [31:0] x;
    x = a * 32'h9E37_79B1 ^ b * 32'h85EB_CA6B;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 13);
    return req_class_t'(x[7:0]);
  endfunction

  function automatic req_class_t expected_class(int uid);
    return class_maps[map_version_at[class_cycle[uid]]][exp_req[uid].src];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      full_expected = 1'b0;
      if (dreq_ready !== 1'b0) fail("direct request ready during reset");
      if (op_valid !== 1'b0) fail("operation issued during reset");
    end else begin
      // The search flag reports the queue of the cycle before
      if (full_queued !== full_expected)
        fail("search for the FULL_INVAL line disagrees with the queue");
      full_expected = 1'b0;
      foreach (clnup_sent_line_q[i]) if (clnup_sent_line_q[i] == full_line) full_expected = 1'b1;
      cov_full_queued += int'(full_expected);

      if (!ready_last && dreq_ready) fail("direct request ready before the array clear finished");
      if (!ready_last && op_valid) fail("operation issued before the array clear finished");
      if (idle && (buffer.size() != 0 || accepted.size() != 0 || clnup_sent_src_q.size() != 0
                   || scrub_model.size() != 0))
      begin
        fail("idle while requests or cleanups are held");
      end

      map_version_at[cycle] = map_version;

      scrub_taken = 1'b0;
      if (dma_rd_valid && dma_rd_q.size() > 0 && offer_since[dma_rd_q[0]] < 0) begin
        offer_since[dma_rd_q[0]] = cycle;
        offer_clean[dma_rd_q[0]] = 1'b1;
      end
      if (dma_wr_valid && dma_wr_q.size() > 0 && offer_since[dma_wr_q[0]] < 0) begin
        offer_since[dma_wr_q[0]] = cycle;
        offer_clean[dma_wr_q[0]] = 1'b1;
      end
      if ((maint_valid || scrub_model.size() > 0) && maint_since < 0) maint_since = cycle;
      dma_view();
      model_step();
      check_dma();
      check_scrub_queue();
      check_issue();
      check_progress();
      credits_out -= int'(rsp_return) + int'(rsp_slot_free);
      if (credits_out < 0) fail("more response credits returned than taken");

      // Handshakes of this cycle
      if (dreq_valid && dreq_ready) begin
        int uid;
        if (!half_write) first_flit_cycle = cycle;
        half_write = !dreq_flit.last && !half_write;
        uid = flit_uid_q.pop_front();
        void'(flit_q.pop_front());
        if (uid >= 0) begin
          accepted.push_back(uid);
          accept_cycle[uid] = cycle;
          class_cycle[uid]  = first_flit_cycle + 1;
        end
      end
      if (clnup_valid && clnup_ready) begin
        clnup_sent_src_q.push_back(clnup_src_q.pop_front());
        clnup_sent_line_q.push_back(clnup_line_q.pop_front());
        clnup_sent_cycle_q.push_back(cycle);
      end
      if (fill_valid && fill_ready) void'(fill_q.pop_front());
      if (dma_rd_valid && dma_rd_ready) void'(dma_rd_q.pop_front());
      if (dma_wr_valid && dma_wr_ready) void'(dma_wr_q.pop_front());
      if (!(maint_valid || scrub_model.size() > 0) || dut.u_wait.i_alloc_valid
          && dut.u_wait.i_alloc_kind inside {OPK_FLUSH, OPK_SCRUB}) begin
        maint_since = -1;
      end
      if (maint_valid && maint_ready) begin
        int uid;
        uid = maint_uid_q.pop_front();
        void'(maint_q.pop_front());
        if (uid != int'(uid_of_tag[tag_of(maint_op.req.src, maint_op.req.tid)])) begin
          fail("maintenance operation taken out of order");
        end
      end

      // Issue history
      for (int k = WAY_HOLD - 1; k > 0; k--) begin
        rmw_hist[k]  = rmw_hist[k-1];
        line_hist[k] = line_hist[k-1];
      end
      rmw_hist[0] = op_valid && rmw_op(op);
      for (int k = WAY_HOLD - 1; k > 0; k--) partial_dma_hist[k] = partial_dma_hist[k-1];
      partial_dma_hist[0] = op_valid && op.kind == OPK_DMA_WR && !op.req.dma.full;
      line_hist[0] = op.req.line;
      partial_hist[1] = partial_hist[0];
      partial_hist[0] = op_valid && op.kind == OPK_DMA_WR && !op.req.dma.full;
      for (int k = LATE_HOLD - 1; k > 0; k--) begin
        late_hist[k]      = late_hist[k-1];
        late_line_hist[k] = late_line_hist[k-1];
      end
      late_hist[0]      = op_valid && late_clear_op(op);
      late_line_hist[0] = op.req.line;

      // Pipeline stages and the registered outcome
      out_valid         = p2_valid;
      out               = p2;
      out_uid           = p2_uid;
      stage_p2          = stage_p1;
      stage_p1.valid    = op_valid;
      stage_p1.op       = op;
      stage_p1.locked   = 1'b0;
    end
    ready_last = ready && rst_n;
    cycle++;
  end

  // -------------------------------------------------------------------------
  // Start of cycle: pipeline decisions, releases and stimulus
  // -------------------------------------------------------------------------
  bit traffic;
  int rate_request;
  int rate_cleanup;
  int rate_fill;
  int rate_maint;
  int rate_scrub;
  int rate_dma_rd;
  int rate_dma_wr;
  int full_write_percent;
  int offer_percent;
  int port_percent;
  int rsp_spread;

  task automatic drive();
    int index;
    int flight_way;

    // Releases of the last cycle take effect
    if (apply_ctab) begin
      pool_ctab++;
      if (apply_full) pool_full++;
      unlock_line(apply_ctab_line);
    end
    if (apply_mshr) begin
      pool_mshr++;
      pool_way[set_index(line_set(apply_mshr_line))]++;
      unlock_line(apply_mshr_line);
    end
    if (apply_wb) pool_wb++;
    if (apply_wpass) pool_way[set_index(apply_wpass_set)]++;
    apply_ctab  = 1'b0;
    apply_full  = 1'b0;
    apply_mshr  = 1'b0;
    apply_wb    = 1'b0;
    apply_wpass = 1'b0;

    p2_valid         <= 1'b0;
    way_mask_write   <= mask_write_percent > 0 && chance(mask_write_percent);
    rsp_return       <= 1'b0;
    rsp_slot_free    <= 1'b0;
    ctab_free_valid  <= 1'b0;
    ctab_free_full   <= 1'b0;
    mshr_free_valid  <= 1'b0;
    wb_free          <= 1'b0;
    wpass_done_valid <= 1'b0;
    filled           <= '0;
    wave_due         <= wave_q[1];

    // Write waves one stage on
    wave_q[1] = wave_q[0];
    wave_q[0] = 1'b0;

    // P1 lock lookup
    if (stage_p1.valid) stage_p1.locked = line_locked(stage_p1.op.req.line);

    // P2 decision
    if (stage_p2.valid) begin
      if (stage_p2.op.has_slot) begin
        p2_uid = uid_of_op(stage_p2.op);
        decide_p2(stage_p2);
      end else if (stage_p2.op.kind == OPK_FILL) begin
        slot_free_due.push_back(cycle + 1 + longint'(rnd(24)));
      end
    end

    // Resource releases, one a port
    index = due_index(ctab_release);
    if (index >= 0 && chance(fire_percent)) begin
      ctab_free_valid <= 1'b1;
      ctab_free_line  <= ctab_release[index].line;
      ctab_free_way   <= ctab_release[index].way;
      ctab_free_full  <= ctab_release[index].full;
      apply_ctab      = 1'b1;
      apply_full      = ctab_release[index].full;
      apply_ctab_line = ctab_release[index].line;
      ctab_release.delete(index);
    end
    index = due_index(mshr_release);
    if (index >= 0 && chance(fire_percent)) begin
      mshr_free_valid <= 1'b1;
      mshr_free_line  <= mshr_release[index].line;
      mshr_free_way   <= mshr_release[index].way;
      apply_mshr      = 1'b1;
      apply_mshr_line = mshr_release[index].line;
      mshr_release.delete(index);
    end
    index = due_index(wb_release);
    if (index >= 0 && chance(fire_percent)) begin
      wb_free <= 1'b1;
      apply_wb = 1'b1;
      wb_release.delete(index);
    end
    // Fills: the ones flush operations wait for, now and then a fill into another way, and now and
    // then one into the way of a set-and-way operation in flight, in its set or another, which
    // meets the operation's park in the wake-up window
    index = due_index(fill_release);
    flight_way = -1;
    foreach (buffer[k]) begin
      if (st[buffer[k]] == M_FLIGHT && by_way_of[buffer[k]]) flight_way = int'(way_of[buffer[k]]);
    end
    if (index >= 0 && chance(fire_percent)) begin
      filled <= '{valid: 1'b1, set: fill_release[index].set, way: fill_release[index].way};
      fill_release.delete(index);
    end else if (flight_way >= 0 && chance(10)) begin
      filled <= '{valid: 1'b1, set: set_t'(1 + rnd(SET_N)), way: way_t'(flight_way)};
    end else if (chance(2)) begin
      filled <= '{valid: 1'b1, set: set_t'(1 + rnd(SET_N)), way: way_t'(rnd(WAYS))};
    end
    index = due_index(wpass_release);
    if (index >= 0 && chance(fire_percent)) begin
      wpass_done_valid <= 1'b1;
      wpass_done_set   <= wpass_release[index].set;
      wpass_done_way   <= wpass_release[index].way;
      apply_wpass     = 1'b1;
      apply_wpass_set = wpass_release[index].set;
      wpass_release.delete(index);
    end

    // Response slots drain
    begin
      int best;
      best = -1;
      foreach (slot_free_due[k]) begin
        if (slot_free_due[k] <= cycle && best < 0) best = k;
      end
      if (best >= 0) begin
        rsp_slot_free <= 1'b1;
        slot_free_due.delete(best);
      end
    end

    // New stimulus
    if (traffic) begin
      if (flit_q.size() < 4 && chance(rate_request)) make_request();
      if (clnup_src_q.size() < 4 && chance(rate_cleanup)) make_cleanup();
      if (fill_q.size() < 2 && chance(rate_fill)) make_fill();
      if (maint_q.size() < 1 && chance(rate_maint)) make_maint();
      if (dma_rd_q.size() < 2 && chance(rate_dma_rd)) make_dma(1'b0, 0);
      if (dma_wr_q.size() < 2 && chance(rate_dma_wr)) make_dma(1'b1, full_write_percent);
    end

    // A new L1 class map now and then, in force from the next cycle
    if (cycle % 64 == 0 && !class_map_held) begin
      l1_class_map_t map;
      for (int k = 0; k < L1_COUNT; k++) map[k] = class_hash(k, int'(cycle));
      class_maps.push_back(map);
      map_version = class_maps.size() - 1;
      l1_class <= map;
      cov_class_change++;
    end

    // Port drivers keep valid and data until the handshake
    if (flit_q.size() > 0 && (dreq_valid || chance(port_percent))) begin
      dreq_valid <= 1'b1;
      dreq_flit  <= flit_q[0];
    end else begin
      dreq_valid <= 1'b0;
      dreq_flit  <= '0;
    end
    if (clnup_src_q.size() > 0 && (clnup_valid || chance(80))) begin
      clnup_valid <= 1'b1;
      clnup_src   <= clnup_src_q[0];
      clnup_line  <= clnup_line_q[0];
    end else begin
      clnup_valid <= 1'b0;
    end
    if (fill_q.size() > 0 && (fill_valid || chance(port_percent))) begin
      fill_valid <= 1'b1;
      fill       <= fill_q[0];
    end else begin
      fill_valid <= 1'b0;
    end
    if (dma_rd_q.size() > 0 && (dma_rd_valid || chance(offer_percent))) begin
      dma_rd_valid <= 1'b1;
      dma_rd_line  <= exp_req[dma_rd_q[0]].line;
      dma_rd_slot  <= rbuf_idx_t'(exp_req[dma_rd_q[0]].dma.slot);
      dma_rd_class <= exp_req[dma_rd_q[0]].req_class;
    end else begin
      dma_rd_valid <= 1'b0;
    end
    if (dma_wr_q.size() > 0 && (dma_wr_valid || chance(offer_percent))) begin
      dma_wr_valid <= 1'b1;
      dma_wr_line  <= exp_req[dma_wr_q[0]].line;
      dma_wr_slot  <= wbuf_idx_t'(exp_req[dma_wr_q[0]].dma.slot);
      dma_wr_full  <= exp_req[dma_wr_q[0]].dma.full;
      dma_wr_class <= exp_req[dma_wr_q[0]].req_class;
    end else begin
      dma_wr_valid <= 1'b0;
    end
    if (maint_q.size() > 0 && (maint_valid || chance(80))) begin
      maint_valid <= 1'b1;
      maint_op    <= maint_q[0];
    end else begin
      maint_valid <= 1'b0;
    end

    // The FULL_INVAL line steps through the pool by the cycle count, to leave the random stream alone
    full_line <= pool_line(int'((cycle / 16) % LINE_N));

    // Scrub requests are single-cycle pulses from the data array
    if (traffic && chance(rate_scrub)) begin
      scrub_valid <= 1'b1;
      scrub_line  <= pool_line(rnd(LINE_N));
    end else begin
      scrub_valid <= 1'b0;
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      #1;
      if (rst_n) drive();
    end
  end

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------
  task automatic clear_state();
    flit_q.delete();
    flit_uid_q.delete();
    maint_q.delete();
    maint_uid_q.delete();
    scrub_model.delete();
    fill_q.delete();
    clnup_src_q.delete();
    clnup_line_q.delete();
    clnup_sent_src_q.delete();
    clnup_sent_line_q.delete();
    clnup_sent_cycle_q.delete();
    buffer.delete();
    accepted.delete();
    ctab_release.delete();
    mshr_release.delete();
    wb_release.delete();
    wpass_release.delete();
    fill_release.delete();
    slot_free_due.delete();
    lock_count.delete();
    for (int i = 0; i < WAIT_N; i++) slot_owner[i] = -1;
    for (int i = 0; i < DMA_RBUF_N; i++) dma_rd_owner[i] = -1;
    for (int i = 0; i < DMA_WBUF_N; i++) dma_wr_owner[i] = -1;
    dma_rd_q.delete();
    dma_wr_q.delete();
    prev_head_uid = -1;
    m_rd_count = 0;
    m_wr_count = 0;
    partial_hist[0] = 1'b0;
    partial_hist[1] = 1'b0;
    for (int k = 0; k < WAY_HOLD; k++) partial_dma_hist[k] = 1'b0;
    m_free_now = WAIT_N;
    m_free_last = WAIT_N;
    m_alloc_last = 1'b0;
    m_rd_wait = 0;
    m_wr_wait = 0;
    m_replay_wait = 0;
    m_rd_taken_last = 1'b0;
    m_wr_taken_last = 1'b0;
    half_write = 1'b0;
    port_closed_since = -1;
    last_dma_take = 0;
    last_dma_kind = 1;
    maint_since = -1;
    for (int i = 0; i < SET_N; i++) pool_way[i] = size_ways;
    for (int k = 0; k < WAY_HOLD; k++) begin
      rmw_hist[k]  = 1'b0;
      line_hist[k] = '0;
    end
    way_wait_uid    = -1;
    way_wait_cycles = 0;
    for (int k = 0; k < LATE_HOLD; k++) begin
      late_hist[k]      = 1'b0;
      late_line_hist[k] = '0;
    end
    for (int d = 0; d < 3; d++) history[d] = '{default: '0};
    wave_q = '{default: 1'b0};
    for (int s = 0; s < DELAYED_N; s++) delayed_way_q[s].valid = 1'b0;
    handoff_valid_q = 1'b0;
    took_valid_q    = 1'b0;
    mask_write_q    = 1'b0;
    pool_ctab        = size_ctab;
    pool_mshr        = size_mshr;
    pool_wb          = size_wb;
    pool_full        = 1;
    credits_out      = 0;
    out_valid        = 1'b0;
    out              = '0;
    out_uid          = -1;
    stage_p1         = '{valid: 1'b0, op: '0, locked: 1'b0};
    stage_p2         = '{valid: 1'b0, op: '0, locked: 1'b0};
    apply_ctab       = 1'b0;
    apply_full       = 1'b0;
    apply_mshr       = 1'b0;
    apply_wb         = 1'b0;
    apply_wpass      = 1'b0;
    dreq_valid       <= 1'b0;
    dreq_flit        <= '0;
    clnup_valid      <= 1'b0;
    clnup_src        <= '0;
    clnup_line       <= '0;
    full_line        <= '0;
    fill_valid       <= 1'b0;
    fill             <= '0;
    maint_valid      <= 1'b0;
    maint_op         <= '0;
    scrub_valid      <= 1'b0;
    scrub_line       <= '0;
    p2_valid         <= 1'b0;
    p2               <= '0;
    rsp_return       <= 1'b0;
    rsp_slot_free    <= 1'b0;
    ctab_free_valid  <= 1'b0;
    ctab_free_line   <= '0;
    ctab_free_full   <= 1'b0;
    mshr_free_valid  <= 1'b0;
    mshr_free_line   <= '0;
    wb_free          <= 1'b0;
    wpass_done_valid <= 1'b0;
    wpass_done_set   <= '0;
    wave_due         <= 1'b0;
    ctab_free_way    <= '0;
    mshr_free_way    <= '0;
    wpass_done_way   <= '0;
    filled           <= '0;
    dma_rd_valid     <= 1'b0;
    dma_rd_line      <= '0;
    dma_rd_slot      <= '0;
    dma_wr_valid     <= 1'b0;
    dma_wr_line      <= '0;
    dma_wr_slot      <= '0;
    dma_wr_full      <= 1'b0;
    dma_rd_class     <= '0;
    dma_wr_class     <= '0;
  endtask

  // Reset, then the array clear with i_ready low
  task automatic reset_slice(int cycles);
    rst_n <= 1'b0;
    ready <= 1'b0;
    traffic = 1'b0;
    repeat (cycles) @(posedge clk);
    clear_state();
    #1;
    rst_n <= 1'b1;
    repeat (CLEAR_CYCLES) @(posedge clk);
    #1;
    ready <= 1'b1;
  endtask

  function automatic bit drained();
    return buffer.size() == 0 && accepted.size() == 0 && flit_q.size() == 0
        && clnup_src_q.size() == 0 && clnup_sent_src_q.size() == 0 && fill_q.size() == 0
        && maint_q.size() == 0 && scrub_model.size() == 0
        && dma_rd_q.size() == 0 && dma_wr_q.size() == 0 && ctab_release.size() == 0 && mshr_release.size() == 0
        && wb_release.size() == 0 && wpass_release.size() == 0 && fill_release.size() == 0
        && slot_free_due.size() == 0
        && !stage_p1.valid && !stage_p2.valid;
  endfunction

  task automatic drain(string phase);
    int waited;
    traffic = 1'b0;
    waited  = 0;
    while (!drained() && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    if (!drained())
      fail($sformatf("%s: traffic did not drain (%0d requests held)", phase, buffer.size()));
    if (credits_out != 0)
      fail($sformatf("%s: %0d response credits not returned", phase, credits_out));
    if (dut.credit_r !== CREDIT_TOTAL)
      fail($sformatf("%s: ingress holds %0d credits, expected %0d", phase, dut.credit_r, RSP_SLOTS
           ));
    if (idle !== 1'b1) fail($sformatf("%s: ingress not idle after the drain", phase));
    if (hold !== '0) fail($sformatf("%s: hold %b left after the drain", phase, hold));
  endtask

  // Wait until every DMA offer has been taken and performed
  task automatic settle(string phase, int limit);
    int waited;
    waited = 0;
    while (!drained() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!drained()) fail($sformatf("%s: did not settle", phase));
  endtask

  // Both offers wait at once with nothing else going on: they take turns and enter P0 back to
  // back, since full writes are not read-modify-writes
  task automatic directed_alternation();
    int     alternated;
    longint first;
    p2_mode       = P2_LEAVE;
    offer_percent = 100;
    alternated    = cov_dma_alternate;
    for (int k = 0; k < DMA_WBUF_N; k++) begin
      make_dma(1'b0, 0);
      make_dma(1'b1, 100);
    end
    first = cycle;
    settle("alternation", 400);
    if (cov_dma_alternate - alternated < 2 * DMA_WBUF_N - 2) begin
      fail($sformatf(
           "alternation: %0d alternating takes of %0d offers",
           cov_dma_alternate - alternated,
           2 * DMA_WBUF_N
           ));
    end
    if (last_dma_take - first > 2 * DMA_WBUF_N + 6) begin
      fail($sformatf(
           "alternation: %0d DMA offers took %0d cycles", 2 * DMA_WBUF_N, last_dma_take - first));
    end
    drain("alternation");
  endtask

  // Partial writes to different lines enter P0 exactly three cycles apart
  task automatic directed_spacing();
    p2_mode       = P2_LEAVE;
    offer_percent = 100;
    partial_cycles.delete();
    for (int k = 0; k < DMA_WBUF_N; k++) make_dma(1'b1, 0, k % LINE_N);
    settle("spacing", 400);
    if (partial_cycles.size() != DMA_WBUF_N) begin
      fail($sformatf(
           "spacing: %0d partial writes entered P0, %0d offered", partial_cycles.size(), DMA_WBUF_N
           ));
    end
    for (int k = 1; k < partial_cycles.size(); k++) begin
      if (partial_cycles[k] - partial_cycles[k-1] != 3) begin
        fail($sformatf(
             "spacing: partial writes %0d cycles apart", partial_cycles[k] - partial_cycles[k-1]));
      end
    end
    drain("spacing");
  endtask

  // DMA operations parked under held locks fill their caps and no more, and direct requests
  // still find slots
  task automatic directed_caps(bit writes_first);
    int rd_held;
    int wr_held;
    int uid;
    p2_mode       = P2_HOLD_DMA;
    hold_until    = cycle + 300;
    offer_percent = 100;
    fire_percent  = 100;
    req_line_base = 0;
    req_line_n    = LINE_N / 2;
    dma_line_base = LINE_N / 2;
    dma_line_n    = LINE_N / 2;
    for (int k = 0; k < 10; k++) make_dma(writes_first, 100);
    repeat (60) @(posedge clk);
    for (int k = 0; k < 10; k++) make_dma(!writes_first, 100);
    repeat (60) @(posedge clk);
    rd_held = 0;
    wr_held = 0;
    foreach (buffer[k]) begin
      if (is_dma_op[buffer[k]] && !dma_write_of[buffer[k]]) rd_held++;
      if (is_dma_op[buffer[k]] && dma_write_of[buffer[k]]) wr_held++;
    end
    if ((writes_first ? wr_held : rd_held) != (writes_first ? DMA_WR_WAIT_MAX : DMA_RD_WAIT_MAX)
        || rd_held + wr_held != DMA_WAIT_MAX) begin
      fail($sformatf("caps: %0d DMA reads and %0d writes hold slots", rd_held, wr_held));
    end

    // A direct request beside the full DMA share
    uid = uid_next;
    make_request();
    repeat (40) @(posedge clk);
    if (st[uid] != M_DONE) fail("caps: direct request not performed beside the full DMA share");

    p2_mode = P2_LEAVE;
    settle("caps", 2000);
    drain("caps");
    fire_percent  = 70;
    req_line_base = 0;
    req_line_n    = LINE_N;
    dma_line_base = 0;
    dma_line_n    = LINE_N;
  endtask

  // Direct reads beside a DMA stream reach P0 within two cycles of reaching the head
  task automatic directed_latency(int requests);
    p2_mode       = P2_DMA_RANDOM;
    reads_only    = 1'b1;
    req_line_base = 0;
    req_line_n    = LINE_N / 2;
    dma_line_base = LINE_N / 2;
    dma_line_n    = LINE_N / 2;
    rate_request  = 35;
    rate_cleanup  = 0;
    rate_fill     = 12;
    rate_maint    = 0;
    rate_scrub    = 0;
    rate_dma_rd   = 60;
    rate_dma_wr   = 60;
    offer_percent = 100;
    run_traffic(requests);
    drain("latency");
    reads_only    = 1'b0;
    req_line_base = 0;
    req_line_n    = LINE_N;
    dma_line_base = 0;
    dma_line_n    = LINE_N;
  endtask

  // Cleanups take every first cycle of a direct head, so only patience lets DMA offers in
  task automatic directed_patience(int requests);
    int urgent;
    p2_mode                 = P2_LEAVE;
    reads_only              = 1'b1;
    rate_request            = 95;
    rate_cleanup            = 95;
    rate_fill               = 0;
    rate_maint              = 0;
    rate_scrub              = 0;
    rate_dma_rd             = 20;
    rate_dma_wr             = 20;
    offer_percent           = 100;
    urgent                  = cov_dma_urgent;
    max_offer_wait          = 0;
    max_close_to_take       = 0;
    max_offer_close_to_take = 0;
    run_traffic(requests);
    drain("patience");
    reads_only = 1'b0;
    $display(
        "MEASURED ingress: cleanup storm, DMA offer waited %0d cycles, %0d with the port closed",
        max_offer_wait, max_close_to_take);
    if (max_offer_close_to_take > OFFER_CLOSED_LIMIT) begin
      fail($sformatf(
           "patience: a DMA offer entered %0d cycles after the port closed", max_offer_close_to_take
           ));
    end
    if (cov_dma_urgent == urgent) fail("patience: no DMA offer closed the request port");
    if (max_close_to_take > CLOSED_LIMIT) begin
      fail($sformatf(
           "patience: a DMA operation entered %0d cycles after the port closed", max_close_to_take
           ));
    end
  endtask

  // Wait for the start of a cycle, after the drivers have set its inputs
  task automatic next_cycle();
    @(posedge clk);
    #2;
  endtask

  // One-flit L1 writes reach the head and enter P0 in cycles 0, 2, 5 and 7 of every
  // eight. They reserve cycles 4, 6, 1 and 3, so the head's first cycle always has a reservation
  // in the next two, and the head is empty only in reserved cycles. A DMA read on offer never
  // passes by the rules, so only the closed port lets it in.
  task automatic directed_reserved_pattern();
    int     phases      [4] = '{6, 0, 3, 5};
    int     line_index;
    longint offer_cycle;
    longint start;
    longint waited;
    int     wrong_phase;
    int     urgent;
    p2_mode       = P2_LEAVE;
    offer_percent = 100;
    port_percent  = 100;
    rsp_spread    = 2;
    urgent        = cov_dma_urgent;
    line_index    = 0;
    offer_cycle   = -1;
    waited        = -1;
    next_cycle();
    while (cycle % 8 != 0) next_cycle();
    start = cycle;
    req_entries.delete();
    record_entries = 1'b1;
    while (cycle - start < 400 && waited < 0) begin
      foreach (phases[k]) begin
        if (cycle % 8 == phases[k]) begin
          make_request(DREQ_WR, line_index);
          line_index = (line_index + 1) % (LINE_N - 1);
        end
      end
      // The DMA read's line is apart from the writes', so it cannot park at once behind them
      if (cycle - start == 16) begin
        make_dma(1'b0, 0, LINE_N - 1);
        offer_cycle = cycle + 1;
      end
      next_cycle();
      if (offer_cycle >= 0 && dma_rd_q.size() == 0) waited = cycle - 1 - offer_cycle;
    end
    record_entries = 1'b0;

    // The writes held the pattern until the port closed
    wrong_phase = 0;
    foreach (req_entries[k]) begin
      if (req_entries[k] < offer_cycle + MAINT_PATIENCE
          && !(req_entries[k] % 8 inside {0, 2, 5, 7}))
        wrong_phase++;
    end
    if (req_entries.size() < MAINT_PATIENCE / 2 || wrong_phase != 0) begin
      fail($sformatf(
           "reserved pattern: not built (%0d writes, %0d off their cycle)",
           req_entries.size(),
           wrong_phase
           ));
    end
    if (waited < 0) begin
      fail("reserved pattern: DMA read never entered P0");
    end else begin
      $display("MEASURED ingress: reserved pattern, DMA read entered %0d cycles after its offer",
               waited);
      if (waited > 2 * MAINT_PATIENCE + DRAIN_LIMIT) begin
        fail($sformatf("reserved pattern: DMA read entered %0d cycles after its offer", waited));
      end
    end
    if (cov_dma_urgent == urgent) fail("reserved pattern: the DMA read did not close the port");
    settle("reserved pattern", 400);
    drain("reserved pattern");
    port_percent = 80;
    rsp_spread   = 24;
  endtask

  // A partial DMA write passes an L1 write in the write's first cycle at the head, and
  // then a scrub comes up right behind a partial write. Neither RMW may enter P0 in the two cycles
  // after the partial write.
  task automatic directed_partial_neighbours();
    longint partial_at;
    longint rmw_at;
    p2_mode        = P2_LEAVE;
    offer_percent  = 100;
    port_percent   = 100;
    rsp_spread     = 2;

    // An L1 write arriving at the head beside the offer
    record_entries = 1'b1;
    req_entries.delete();
    partial_cycles.delete();
    make_dma(1'b1, 0, 0);
    make_request(DREQ_WR, 1);
    settle("partial and write", 100);
    record_entries = 1'b0;
    if (partial_cycles.size() != 1 || req_entries.size() != 1) begin
      fail("partial and write: the operations did not enter P0");
    end else begin
      partial_at = partial_cycles[0];
      rmw_at     = req_entries[0];
      if (partial_at > rmw_at) fail("partial and write: the partial write did not go first");
      else if (rmw_at - partial_at != 3) begin
        fail($sformatf(
             "partial and write: L1 write entered %0d cycles after the partial write",
             rmw_at - partial_at
             ));
      end
    end
    drain("partial and write");

    // A scrub queued beside the offer
    partial_cycles.delete();
    scrub_entries.delete();
    next_cycle();
    make_dma(1'b1, 0, 2);
    scrub_valid <= 1'b1;
    scrub_line  <= pool_line(3);
    next_cycle();
    settle("partial and scrub", 100);
    if (partial_cycles.size() != 1 || scrub_entries.size() != 1) begin
      fail("partial and scrub: the operations did not enter P0");
    end else if (scrub_entries[0] - partial_cycles[0] != 3) begin
      fail($sformatf(
           "partial and scrub: scrub entered %0d cycles after the partial write",
           scrub_entries[0] - partial_cycles[0]
           ));
    end
    drain("partial and scrub");
    port_percent = 80;
    rsp_spread   = 24;
  endtask

  // Fifteen of the sixteen wait slots hold parked requests when an L1 read reaches
  // the head beside a DMA read offer below its caps. The read takes the last slot in its first
  // cycle, and the DMA read waits.
  task automatic directed_last_slot();
    int     held;
    longint head_at;
    p2_mode       = P2_HOLD_ALL;
    hold_until    = cycle + 200;
    offer_percent = 100;
    port_percent  = 100;
    rsp_spread    = 2;
    for (int k = 0; k < WAIT_N - 1; k++) begin
      make_request(DREQ_RD, k % (LINE_N - 2));
      repeat (2) next_cycle();
    end
    repeat (10) next_cycle();
    if (buffer.size() != WAIT_N - 1) begin
      fail($sformatf("last slot: %0d slots held, expected %0d", buffer.size(), WAIT_N - 1));
    end
    p2_mode = P2_LEAVE;
    held = cov_dma_held_slots;
    make_request(DREQ_RD, LINE_N - 1);
    head_at = cycle + 2;
    record_entries = 1'b1;
    req_entries.delete();
    dma_entries.delete();
    next_cycle();
    make_dma(1'b0, 0, LINE_N - 2);
    repeat (6) next_cycle();
    record_entries = 1'b0;
    if (req_entries.size() != 1 || req_entries[0] != head_at) begin
      fail($sformatf(
           "last slot: L1 read at the head in cycle %0d entered P0 in %0d",
           head_at,
           req_entries.size() > 0 ? req_entries[0] : -1
           ));
    end
    if (cov_dma_held_slots == held || (dma_entries.size() > 0 && dma_entries[0] <= head_at)) begin
      fail("last slot: the DMA read was not held back for the free slots");
    end
    settle("last slot", 1000);
    drain("last slot");
    port_percent = 80;
    rsp_spread   = 24;
  endtask

  // Partial writes park at the write cap for 40 cycles with no direct traffic, so
  // their offer builds no urgency. Then an L1 read reaches the head while a fill takes P0, in
  // turn at each of the cycles around the release of the parked writes. No DMA operation may
  // enter ahead of the read after its first cycle. The writes stay off the lines of the read and
  // the fill, because a partial write just ahead on the read's own line holds it for its write
  // wave, which the two-cycle limit does not cover.
  task automatic directed_parked_cap();
    longint head_at;
    int     reached;
    reached = 0;
    for (int offset = 0; offset < 12; offset++) begin
      p2_mode       = P2_HOLD_DMA;
      hold_until    = cycle + 60;
      offer_percent = 100;
      port_percent  = 100;
      rsp_spread    = 2;
      for (int k = 0; k < DMA_WR_WAIT_MAX + 1; k++) make_dma(1'b1, 0, k % (LINE_N - 2));
      repeat (40) next_cycle();
      if (m_wr_wait != 0 || dreq_ready !== 1'b1) fail("parked cap: the offer built up urgency");
      p2_mode = P2_LEAVE;
      while (cycle < hold_until + offset) next_cycle();
      make_fill();
      fill_q[$].line = pool_line(LINE_N - 1);
      make_request(DREQ_RD, LINE_N - 2);
      head_at = cycle + 2;
      record_entries = 1'b1;
      req_entries.delete();
      dma_entries.delete();
      repeat (8) next_cycle();
      record_entries = 1'b0;
      if (req_entries.size() != 1) begin
        fail("parked cap: L1 read did not enter P0");
      end else begin
        foreach (dma_entries[k]) begin
          if (dma_entries[k] > head_at && dma_entries[k] < req_entries[0]) begin
            fail($sformatf(
                 "parked cap: DMA entered in cycle %0d ahead of the read at the head in %0d",
                 dma_entries[k],
                 head_at
                 ));
          end
        end
        if (req_entries[0] - head_at > 2) begin
          fail($sformatf(
               "parked cap: L1 read entered P0 %0d cycles after reaching the head",
               req_entries[0] - head_at
               ));
        end
      end
      if (dma_entries.size() > 0) reached++;
      settle("parked cap", 2000);
      drain("parked cap");
    end
    if (reached == 0) fail("parked cap: no DMA operation entered beside the read");
    port_percent = 80;
    rsp_spread   = 24;
  endtask

  // Request G holds way X of a set and parks for a way again, so it hands X on. In the cycle of
  // the hand-off a write pass releases way Y of the set, which goes to the other waiter O, and
  // the hand-off skips G because O could use X. G's class may fill X alone and O's both ways, and
  // nothing else happens afterwards. G must wake and replay with X held by nobody.
  task automatic directed_handoff_giver();
    localparam way_t GIVEN_WAY = way_t'(1);
    localparam way_t OTHER_WAY = way_t'(2);
    l1_class_map_t map;
    int            giver;
    int            other;
    set_t          set;
    longint        limit;
    int            woken;
    bit            handed;
    bit            replayed;
    p2_mode        = P2_SCRIPT;
    port_percent   = 100;
    rsp_spread     = 2;
    woken          = cov_giver_wake;
    giver          = uid_next;
    other          = uid_next + 1;
    set            = line_set(pool_line(1));

    // Classes: G's source alone in class 1, which may fill only X
    class_map_held = 1'b1;
    for (int k = 0; k < L1_COUNT; k++) map[k] = req_class_t'(2);
    map[giver%SRC_N] = req_class_t'(1);
    class_maps.push_back(map);
    map_version = class_maps.size() - 1;
    l1_class <= map;
    way_masks    = '1;
    way_masks[1] = way_mask_t'(1) << GIVEN_WAY;
    next_cycle();

    // Both park for a way, then X goes to G, the older of the two
    script_park[giver] = '{1'b1, 1'b1};
    script_park[other] = '{1'b1};
    make_request(DREQ_RD, 1);
    make_request(DREQ_RD, 4);
    limit = cycle + 200;
    while (!(st[giver] == M_PARKED && st[other] == M_PARKED) && cycle < limit) next_cycle();
    if (st[giver] != M_PARKED || st[other] != M_PARKED) fail("hand-off giver: no two waiters");
    wpass_done_valid <= 1'b1;
    wpass_done_set   <= set;
    wpass_done_way   <= GIVEN_WAY;

    // G replays, parks again and hands X on. Y is released in the hand-off's cycle.
    handed = 1'b0;
    limit  = cycle + 200;
    while (!handed && cycle < limit) begin
      next_cycle();
      handed = handoff_valid_q && handoff_uid_q == giver;
    end
    if (!handed || handoff_way_q != GIVEN_WAY || st[giver] != M_PARKED ||
        st[other] != M_PARKED) begin
      fail("hand-off giver: G did not hand X on while both waited");
    end
    wpass_done_valid <= 1'b1;
    wpass_done_set   <= set;
    wpass_done_way   <= OTHER_WAY;

    // G wakes and replays with X free of holds and keeps
    replayed = 1'b0;
    limit    = cycle + 100;
    while (!replayed && cycle < limit) begin
      next_cycle();
      if (op_valid && op.has_slot && uid_of_op(op) == giver) begin
        replayed = 1'b1;
        if (handoff.valid && handoff.set == set && handoff.way == GIVEN_WAY) begin
          fail("hand-off giver: X in hand-off at G's replay");
        end
        for (int k = 0; k < WAIT_N; k++) begin
          if ((held[k].valid && held[k].set == set && held[k].way == GIVEN_WAY) ||
              (kept[k].valid && kept[k].set == set && kept[k].way == GIVEN_WAY)) begin
            fail($sformatf("hand-off giver: X held or kept by slot %0d at G's replay", k));
          end
        end
      end
    end
    if (!replayed) fail("hand-off giver: G slept for 100 cycles with X free");
    if (cov_giver_wake == woken) fail("hand-off giver: the model did not see the case");

    drain("hand-off giver");
    way_masks      = '1;
    class_map_held = 1'b0;
    p2_mode        = P2_RANDOM;
    port_percent   = 80;
    rsp_spread     = 24;
  endtask

  task automatic run_traffic(int requests);
    int target;
    target  = uid_next + requests;
    traffic = 1'b1;
    while (uid_next < target) @(posedge clk);
    traffic = 1'b0;
  endtask

  initial begin
    bit [63:0] seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rng_state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (rng_state == 0) rng_state = 1;
    for (int i = 0; i < LINE_N; i++) begin
      line_pool[i] = make_line(tag_t'(32'h1_0000 + i * 32'h111), set_t'(1 + i % SET_N), SLICE);
      // A tag of zero gives a line equal to the line field of a set-and-way operation of its set
      line_pool[0] = make_line('0, line_set(line_pool[0]), SLICE);
    end
    for (int i = 0; i < UID_N; i++) st[i] = M_NONE;
    errors             = 0;
    cycle              = 0;
    uid_next           = 0;
    age_next           = 0;
    ready_last         = 1'b0;
    rst_n              = 1'b0;
    ready              = 1'b0;
    size_ctab          = CTAB_POOL;
    size_mshr          = MSHR_POOL;
    size_wb            = WB_POOL;
    size_ways          = WAYS_PER_SET;
    need_ctab          = 55;
    need_miss          = 80;
    release_spread     = 40;
    align_releases     = 1'b0;
    fire_percent       = 70;
    full_percent       = 4;
    hold_percent       = 0;
    mask_write_percent = 0;
    way_mask_write     = 1'b0;
    way_masks          = '1;
    class_map_held     = 1'b0;
    req_line_base      = 0;
    req_line_n         = LINE_N;
    dma_line_base      = 0;
    dma_line_n         = LINE_N;
    reads_only         = 1'b0;
    head_clean         = 1'b0;
    head_since         = 0;
    p2_mode            = P2_RANDOM;
    hold_until         = 0;
    rate_dma_rd        = 10;
    rate_dma_wr        = 10;
    full_write_percent = 50;
    offer_percent      = 80;
    port_percent       = 80;
    rsp_spread         = 24;
    max_close_to_take  = 0;
    max_rd_count       = 0;
    max_wr_count       = 0;
    max_dma_count      = 0;
    max_head_latency   = 0;
    max_offer_wait     = 0;
    clear_state();

    // Heavy contention on few lines
    rate_request = 70;
    rate_cleanup = 15;
    rate_fill    = 6;
    rate_maint   = 2;
    rate_scrub   = 6;
    reset_slice(4);
    run_traffic(5000);
    drain("contention");

    // Cleanup storm against requests
    rate_request = 50;
    rate_cleanup = 95;
    rate_fill    = 10;
    rate_maint   = 5;
    rate_scrub   = 2;
    run_traffic(1500);
    drain("cleanup storm");

    // Single table entries and ways, so waiters queue up behind every class
    size_ctab = 2;
    size_mshr = 2;
    size_wb   = 1;
    size_ways = 1;
    pool_ctab = size_ctab;
    pool_mshr = size_mshr;
    pool_wb   = size_wb;
    for (int i = 0; i < SET_N; i++) pool_way[i] = size_ways;
    rate_request = 80;
    rate_cleanup = 5;
    rate_fill    = 3;
    rate_maint   = 1;
    run_traffic(3000);
    need_ctab = 70;
    run_traffic(3000);
    drain("scarce tables");
    need_ctab = 55;

    // Write passes crowd the ways
    size_ways = 2;
    for (int i = 0; i < SET_N; i++) pool_way[i] = size_ways;
    need_ctab = 40;
    need_miss = 55;
    align_releases = 1'b1;
    fire_percent = 100;
    run_traffic(3000);
    drain("scarce ways");

    // Writes meet ways held for waiters, and masks are written now and then
    hold_percent       = 70;
    mask_write_percent = 1;
    run_traffic(3000);
    drain("held ways");
    hold_percent       = 0;
    mask_write_percent = 0;
    align_releases = 1'b0;
    fire_percent   = 70;
    need_ctab = 55;
    need_miss = 80;
    size_ctab = CTAB_POOL;
    size_mshr = MSHR_POOL;
    size_wb   = WB_POOL;
    size_ways = WAYS_PER_SET;

    // Reset in mid-traffic, then a request in the first cycle after the clear
    rate_request = 70;
    rate_cleanup = 15;
    rate_fill    = 6;
    rate_maint   = 2;
    traffic = 1'b1;
    repeat (300) @(posedge clk);
    reset_slice(3);
    // Drive it at the falling edge, because the port driver runs in the same step as the end of
    // the reset and the order of the two would decide the port and the random stream.
    @(negedge clk);
    make_request();
    dreq_valid <= 1'b1;
    dreq_flit  <= flit_q[0];
    run_traffic(1500);
    drain("after reset");

    // DMA port: random offers under heavy DMA load, then each rule on its own
    rate_request = 40;
    rate_cleanup = 10;
    rate_fill    = 6;
    rate_maint   = 3;
    rate_scrub   = 4;
    rate_dma_rd  = 45;
    rate_dma_wr  = 45;
    run_traffic(4000);
    drain("DMA load");
    rate_dma_rd = 10;
    rate_dma_wr = 10;
    directed_alternation();
    directed_spacing();
    directed_caps(1'b0);
    directed_caps(1'b1);
    directed_latency(3000);
    directed_patience(1500);
    directed_reserved_pattern();
    directed_partial_neighbours();
    directed_last_slot();
    directed_parked_cap();
    directed_handoff_giver();
    p2_mode       = P2_RANDOM;
    offer_percent = 80;

    $display("coverage: window wakes %0d, pass-ons %0d, promotions %0d, rewoken holders %0d",
             cov_window_wake, cov_pass_on, cov_promote, cov_rewoken_keep);
    $display("coverage: second wakes %0d, same-set releases %0d/%0d, direct parks %0d, holders %0d",
             cov_second_wake, cov_way_dup, cov_way_second, cov_direct_park, cov_holder_issue);
    $display(
        "coverage: credit %0d, slot %0d, line %0d, two-flit %0d, errors %0d/%0d/%0d, drops %0d",
        cov_credit_block, cov_slot_block, cov_line_block, cov_two_flit, cov_err_slice,
        cov_err_align, cov_err_opcode, cov_token_drop);
    $display("coverage: FULL_INVAL opened %0d, second errors parked %0d, slot handed on %0d",
             cov_full_open, cov_full_park, cov_full_wake);
    $display("coverage: replays into the slot of a write pass without a wave %0d", cov_slot_freed);
    $display("coverage: scrubs issued %0d, merged %0d, dropped %0d, beside a flush %0d",
             cov_scrub_issue, cov_scrub_merge, cov_scrub_drop, cov_scrub_beside_flush);
    $display("coverage: hold parks %0d, woken at the park %0d, passing a way token %0d",
             cov_hold_park, cov_hold_record_wake, cov_hold_token_passed);
    $display("coverage: hold waiters woken as the holder took the way %0d, after a hand-off %0d",
             cov_hold_taken_wake, cov_hold_handed_wake);
    $display("coverage: hold waiters woken by a mask write %0d, mask writes %0d",
             cov_hold_mask_wake, cov_mask_write);
    $display("coverage: set-and-way operations apart from a line %0d, held by a set %0d",
             cov_key_apart, cov_set_block);
    $display(
        "coverage: slot-cycles with a kept way %0d, set-and-way operations woken by a fill %0d",
        cov_kept, cov_way_op_wake);
    $display("coverage: way releases that found their way kept %0d", cov_kept_release);
    $display("coverage: hand-off givers woken beside another release of their set %0d",
             cov_giver_wake);
    $display("coverage: set-and-way operations replayed ahead of older woken requests %0d",
             cov_flush_first);
    $display("coverage: set-and-way operations keyed by a line %0d, requests queued behind one %0d",
             cov_line_keyed, cov_line_follow);
    $display(
        "MEASURED ingress: longest wait of a woken set-and-way operation on its set %0d cycles (limit %0d)",
        cov_way_wait_longest, WAY_HOLD);
    $display(
        "coverage: DMA reads %0d, writes %0d, partial writes %0d, parked at once %0d, replays %0d",
        cov_dma_rd_taken, cov_dma_wr_taken, cov_dma_partial, cov_dma_park, cov_dma_replay);
    $display("coverage: DMA passes in a head's first cycle %0d, held for a reserved cycle %0d",
             cov_dma_pass_first, cov_dma_held_reserved);
    $display("coverage: DMA urgent offers %0d, urgent replays %0d, alternations %0d",
             cov_dma_urgent, cov_dma_replay_urgent, cov_dma_alternate);
    $display("coverage: DMA caps reached read %0d, write %0d, total %0d; spacing blocks %0d",
             cov_dma_rd_cap, cov_dma_wr_cap, cov_dma_total_cap, cov_dma_spacing_block);
    $display(
        "coverage: partial DMA writes offered past a waiting flush %0d, DMA beside maintenance %0d",
        cov_dma_fenced, cov_maint_behind_dma);
    $display("MEASURED ingress: most DMA reads %0d, writes %0d, DMA operations %0d in wait slots",
             max_rd_count, max_wr_count, max_dma_count);
    $display("coverage: RMWs behind a partial DMA write %0d, DMA held for free slots %0d",
             cov_rmw_after_partial, cov_dma_held_slots);
    $display("coverage: cycles with the request port closed %0d, between two flits %0d",
             cov_port_closed, cov_closed_mid_write);
    $display("MEASURED ingress: direct read head to P0 beside DMA at most %0d cycles (%0d at two)",
             max_head_latency, cov_head_latency_two);
    $display(
        "MEASURED ingress: DMA offer below its caps entered at most %0d cycles after its offer (limit %0d)",
        max_clean_wait, OFFER_WAIT_LIMIT);

    // Every interesting case must have been seen
    if (cov_window_wake == 0) fail("no park met an event of its own flight (lost wake-up race)");
    if (cov_pass_on == 0) fail("no hold was passed on");
    if (cov_rewoken_keep == 0) fail("no holder parked for its way again and kept it, woken at once");
    if (cov_kept == 0) fail("no way was kept for a set-and-way operation");
    if (cov_kept_release == 0) fail("no way release found its way kept");
    if (cov_giver_wake == 0) fail("no hand-off giver was woken beside another release of its set");
    if (cov_flush_first == 0) fail("no set-and-way operation replayed ahead of an older request");
    if (cov_way_op_wake == 0) fail("no set-and-way operation was woken by a fill into its way");
    if (cov_line_follow == 0) fail("no request queued behind a set-and-way operation on its line");
    if (cov_promote == 0) fail("no follower was promoted");
    if (cov_second_wake == 0) fail("no free and pass-on met in one cycle");
    if (cov_way_dup == 0) fail("no two way releases of one set met in one cycle");
    if (cov_way_second == 0) fail("no second way waiter woken by a second release of its set");
    if (cov_direct_park == 0) fail("no direct park");
    if (cov_holder_issue == 0) fail("no replay carried a hold");
    if (cov_credit_block == 0) fail("response credits never ran out");
    if (cov_slot_block == 0) fail("no replay met a reserved write slot");
    if (cov_slot_freed == 0) fail("no replay took the slot of a write pass that sent no wave");
    if (cov_line_block == 0) fail("no replay met a same-line hold");
    if (cov_two_flit == 0) fail("no two-flit write");
    if (cov_err_slice == 0 || cov_err_align == 0 || cov_err_opcode == 0)
      fail("an error class was never sent");
    if (cov_token_drop == 0) fail("no hold was dropped for want of a waiter");
    if (cov_full_open == 0 || cov_full_park == 0 || cov_full_wake == 0) begin
      fail("no FULL_INVAL opened, waited for and handed on");
    end
    if (cov_scrub_issue == 0) fail("no scrub issued");
    if (cov_full_queued == 0) fail("no cleanup of the FULL_INVAL line was ever queued");
    if (cov_scrub_merge == 0) fail("no scrub merged with a queued line");
    if (cov_scrub_drop == 0) fail("no scrub dropped at a full queue");
    if (cov_scrub_beside_flush == 0) fail("no scrub issued while a flush operation waited");
    if (cov_key_apart == 0) fail("no set-and-way operation met a request with the same line field");
    if (cov_set_block == 0) fail("no set-and-way replay was held by a write wave of its set");
    if (cov_dma_rd_taken == 0 || cov_dma_wr_taken == 0 || cov_dma_partial == 0) begin
      fail("DMA reads, writes or partial writes never taken");
    end
    if (cov_dma_park == 0) fail("no DMA offer parked at once behind its line");
    if (cov_dma_replay == 0) fail("no DMA operation replayed");
    if (cov_dma_pass_first == 0) fail("no DMA operation passed a direct head in its first cycle");
    if (cov_dma_held_reserved == 0) fail("no DMA replay was held for a reserved cycle");
    if (cov_dma_urgent == 0) fail("no DMA offer was taken for its patience");
    if (cov_dma_alternate == 0) fail("the DMA offers never took turns");
    if (cov_dma_rd_cap == 0 || cov_dma_wr_cap == 0 || cov_dma_total_cap == 0) begin
      fail("a DMA cap was never reached");
    end
    if (cov_dma_spacing_block == 0) fail("no partial DMA write waited for the spacing");
    if (cov_dma_fenced == 0)
      fail("no partial DMA write was offered while a flush operation waited");
    if (cov_maint_behind_dma == 0) fail("no DMA offer was taken while maintenance waited");
    if (cov_rmw_after_partial == 0) fail("no RMW waited behind a partial DMA write");
    if (cov_dma_held_slots == 0) fail("no DMA offer was held for want of two free slots");
    if (cov_closed_mid_write == 0) fail("the request port never closed between two flits");
    if (cov_head_latency_two == 0) fail("no direct read at the head lost two cycles beside DMA");
    if (cov_hold_park == 0 || cov_hold_record_wake == 0 || cov_hold_token_passed == 0) begin
      fail("no write parked on a held way, found it free at once, or passed a way token on");
    end
    if (cov_hold_taken_wake == 0) fail("no hold waiter woken as the holder took its way");
    if (cov_hold_handed_wake == 0) fail("no hold waiter woken after its way was handed on");
    if (cov_hold_mask_wake == 0) fail("no hold waiter woken by a mask write");
    if (cov_way_wait_longest < RMW_WAVE_GAP + 2) begin
      fail("no set-and-way replay waited past the same-line window for its set");
    end

    $display("ingress: %0d requests in %0d cycles", uid_next, cycle);
    if (errors == 0) begin
      $display("TEST PASSED ingress");
    end else begin
      $error("%0d errors", errors);
      $display("TEST FAILED ingress");
    end
    $finish;
  end

  // Global time-out
  initial begin
    #50_000_000;
    $error("simulation time-out");
    $display("TEST FAILED ingress");
    $finish;
  end

endmodule
