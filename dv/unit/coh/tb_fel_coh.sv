// Unit testbench of the coherence table, request engine and sink
//
// The testbench plays the pipeline (opens, lookups, decrements of forwarded cleanups), the L1s
// (acks and cleanups) and the ingress. Its model classifies every answer when it reaches the
// table: the sink compares a cleanup with the table one cycle after accepting it, an ack reaches
// the table one cycle after acceptance, and a pipeline decrement in its own cycle. From that it
// knows when each transaction may complete, which cleanups go on to the ingress and which answers
// are protocol errors.
module tb_fel_coh;
  import fel_pkg::*;

  localparam int unsigned CLOCK_HALF = 5;
  localparam int unsigned PIPE_DELAY_MIN = 4;
  localparam int unsigned ACK_LATENCY_LIMIT = 2;
  localparam int unsigned WATCHDOG = 5000;
  localparam int unsigned CYCLE_LIMIT = 200_000;
  localparam int unsigned LINE_POOL = 32;
  localparam int unsigned DRAIN_LIMIT = 20000;

  typedef enum int {
    ANSWER,
    CROSS,
    PIPE
  } answer_mode_e;

  typedef struct {
    int         ready_cycle;
    cack_flit_t flit;
  } ack_item_t;

  typedef struct {
    int          ready_cycle;
    clnup_flit_t flit;
  } clnup_item_t;

  typedef struct {
    int        ready_cycle;
    ctab_idx_t idx;
  } dec_item_t;

  typedef struct {
    int     p2_cycle;
    l1_id_t src;
    line_t  line;
  } fwd_item_t;

  class Txn;
    int           id;
    ctab_idx_t    idx;
    ctab_open_t   open;
    int           count;
    int           delivered;
    int           last_effective;
    int           last_port;
    bit           last_by_ack;
    int           open_cycle;
    int           complete_cycle;
    bit           cpl_done;
    int           cpl_cycle;
    bit           notify_done;
    bit           freed;
    creq_flit_t   expected       [$];
    int           received;
    answer_mode_e mode           [$];
    l1_id_t       answer_src     [$];
    int           extra_plain;
    bit           watchdog_fired;
  endclass

  // DUT wiring
  logic                         clk;
  logic                         rst_n;
  logic                         ready;
  logic        [     CNT_W-1:0] l1_present;

  logic        [    CTAB_N-1:0] ctab_free;
  logic                         open_valid;
  ctab_idx_t                    open_idx;
  ctab_open_t                   open_entry;
  line_t                        lookup_line;
  set_t                         lookup_set;
  logic                         lookup_hit;
  ctab_idx_t                    lookup_idx;
  tx_type_e                     lookup_type;
  way_mask_t                    way_lock;
  line_t                        sink_line;
  logic                         sink_hit;
  ctab_idx_t                    sink_idx;
  tx_type_e                     sink_type;
  logic                         ack_valid;
  ctab_idx_t                    ack_idx;
  l1_id_t                       ack_src;
  logic                         sink_dec_valid;
  ctab_idx_t                    sink_dec_idx;
  logic                         full_dec_valid;
  ctab_idx_t                    full_dec_idx;
  logic                         pipe_dec_valid;
  ctab_idx_t                    pipe_dec_idx;
  logic        [    CTAB_N-1:0] entry_valid;
  ctab_open_t  [    CTAB_N-1:0] entry;
  logic                         opened_valid;
  ctab_idx_t                    opened_idx;
  logic                         cpl_valid;
  held_rsp_t                    cpl;
  logic                         cpl_ready;
  logic                         notify_valid;
  mshr_idx_t                    notify_idx;
  logic                         dma_b_valid;
  wbuf_idx_t                    dma_b_slot;
  logic                         free_valid;
  line_t                        free_line;
  logic                         free_full;
  logic                         full_open_flag;
  line_t                        full_line;
  logic                         full_queued;
  epoch_t                       epoch;
  logic                         idle;
  logic        [CTAB_ERR_W-1:0] ctab_proto_err_count;
  logic                         sink_proto_err;

  logic                         creq_valid;
  logic                         creq_ready;
  creq_flit_t                   creq_flit;
  logic                         cack_valid;
  logic                         cack_ready;
  cack_flit_t                   cack_flit;
  logic                         clnup_in_valid;
  logic                         clnup_in_ready;
  clnup_flit_t                  clnup_in_flit;
  logic                         clnup_out_valid;
  logic                         clnup_out_ready;
  l1_id_t                       clnup_out_src;
  line_t                        clnup_out_line;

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
      .o_proto_err_count  (ctab_proto_err_count)
  );

  fel_creq u_creq (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_entry_valid (entry_valid),
      .i_entry       (entry),
      .i_opened_valid(opened_valid),
      .i_opened_idx  (opened_idx),
      .i_epoch       (epoch),
      .o_creq_valid  (creq_valid),
      .i_creq_ready  (creq_ready),
      .o_creq_flit   (creq_flit)
  );

  fel_sink u_sink (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ready         (ready),
      .i_cack_valid    (cack_valid),
      .o_cack_ready    (cack_ready),
      .i_cack_flit     (cack_flit),
      .i_clnup_valid   (clnup_in_valid),
      .o_clnup_ready   (clnup_in_ready),
      .i_clnup_flit    (clnup_in_flit),
      .o_ack_valid     (ack_valid),
      .o_ack_idx       (ack_idx),
      .o_ack_src       (ack_src),
      .o_sink_line     (sink_line),
      .i_sink_hit      (sink_hit),
      .i_sink_idx      (sink_idx),
      .i_sink_type     (sink_type),
      .o_sink_dec_valid(sink_dec_valid),
      .o_sink_dec_idx  (sink_dec_idx),
      .o_full_dec_valid(full_dec_valid),
      .o_full_dec_idx  (full_dec_idx),
      .o_clnup_valid   (clnup_out_valid),
      .i_clnup_ready   (clnup_out_ready),
      .o_clnup_src     (clnup_out_src),
      .o_clnup_line    (clnup_out_line),
      .i_full_line     (full_line),
      .o_full_queued   (full_queued),
      .o_proto_err     (sink_proto_err)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  // Test state
  int          cycle;
  int          errors;
  int          checks;
  int          next_id;
  int          serial;

  Txn          by_idx                [   CTAB_N];
  bit          reserved_idx          [   CTAB_N];
  bit          reserved_line         [   line_t];
  int          in_flight             [   line_t];
  Txn          history               [   line_t] [$];
  Txn          all_txns              [        $];
  Txn          planned               [        $];
  epoch_t      model_epoch;
  line_t       pool                  [LINE_POOL];

  ack_item_t   ack_pool              [        $];
  clnup_item_t clnup_pool            [        $];
  dec_item_t   dec_pool              [        $];
  fwd_item_t   fwd_expected          [        $];
  fwd_item_t   fwd_pipe              [        $];

  // Phase settings
  int          plan_percent;
  int          creq_ready_percent;
  int          cpl_ready_percent;
  int          ingress_ready_percent;
  int          idle_cleanup_percent;
  int          weight_update;
  int          weight_inval;
  int          weight_bcast;
  int          weight_full;
  bit          inject_errors;
  bit          latency_phase;
  bit          planning;
  bit          hold_ready_low;
  int          ready_low_cycles;
  int          error_idx;
  int          force_ptr_n;
  int          reset_cycles;
  bit          cack_accepted;
  bit          clnup_accepted;

  // Results
  int          expected_errors;
  int          seen_errors;
  int          beyond_sent;
  int          beyond_counted;
  int          ack_latency_max;
  int          ack_latency_ready_max;
  int          ack_latency_samples;
  int          clnup_latency_max;
  int          early_closes;
  int          three_dec_cycles;
  int          same_entry_dec_cycles;
  int          forwarded_total;
  int          dropped_total;
  int          sink_counted_total;
  int          pipe_counted_total;
  int          completed_total;
  int          dma_b_total;
  int          dma_b_crossed;
  int          dma_b_unready;

  // Port state carried between cycles
  bit          creq_prev_valid;
  bit          creq_prev_accept;
  creq_flit_t  creq_prev_flit;
  int          creq_present_cycle;
  bit          cpl_prev_valid;
  bit          cpl_prev_accept;
  held_rsp_t   cpl_prev;
  bit          clnup_out_prev_valid;
  bit          clnup_out_prev_accept;
  l1_id_t      clnup_out_prev_src;
  line_t       clnup_out_prev_line;
  bit          in_update_message;
  Txn          update_owner;
  ctab_idx_t   counted_idx_now;
  bit          counted_now;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 40) begin
      $display("TEST FAILED coh (stopped after %0d errors)", errors);
      $finish;
    end
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // Model queries
  function automatic Txn txn_by_line(line_t line);
    for (int k = 0; k < CTAB_N; k++) begin
      if (by_idx[k] != null && by_idx[k].open.line == line) return by_idx[k];
    end
    return null;
  endfunction

  function automatic bit full_open();
    for (int k = 0; k < CTAB_N; k++) begin
      if (by_idx[k] != null && by_idx[k].open.type_ == TX_FULL_INVAL) return 1'b1;
    end
    foreach (planned[k]) begin
      if (planned[k].open.type_ == TX_FULL_INVAL) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit model_idle();
    for (int k = 0; k < CTAB_N; k++) begin
      if (by_idx[k] != null) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit line_busy(line_t line);
    if (reserved_line.exists(line) && reserved_line[line]) return 1'b1;
    if (in_flight.exists(line) && in_flight[line] != 0) return 1'b1;
    return txn_by_line(line) != null;
  endfunction

  function automatic void flight(line_t line, int delta);
    if (!in_flight.exists(line)) in_flight[line] = 0;
    in_flight[line] += delta;
  endfunction

  function automatic l1_id_t present_l1();
    return l1_id_t'($urandom_range(int'(l1_present) - 1));
  endfunction

  // An open entry that has all its answers, an update for acks or an invalidation for cleanups
  function automatic int answered_entry(bit by_ack);
    int found[$];
    for (int k = 0; k < CTAB_N; k++) begin
      if (by_idx[k] == null || by_idx[k].delivered < by_idx[k].count) continue;
      if ((by_idx[k].open.type_ == TX_UPDATE) == by_ack) found.push_back(k);
    end
    if (found.size() == 0) return -1;
    return found[$urandom_range(found.size()-1)];
  endfunction

  // Expected flits of a transaction
  function automatic void build_flits(Txn txn);
    creq_flit_t flit;
    txn.expected.delete();
    case (txn.open.type_)
      TX_UPDATE: begin
        for (int p = 0; p < int'(txn.open.ptr_n); p++) begin
          for (int part = 0; part <= int'(txn.open.two); part++) begin
            flit = '0;
            flit.dst = txn.open.ptr[p];
            flit.op = CREQ_UPDATE;
            flit.line = txn.open.line;
            flit.idx = txn.idx;
            flit.beat = txn.open.part[part].beat;
            flit.be = txn.open.part[part].be;
            flit.data = txn.open.part[part].data;
            flit.last = (part == int'(txn.open.two));
            txn.expected.push_back(flit);
          end
        end
      end
      TX_INVAL: begin
        for (int p = 0; p < int'(txn.open.ptr_n); p++) begin
          flit = '0;
          flit.dst = txn.open.ptr[p];
          flit.op = CREQ_INVAL;
          flit.line = txn.open.line;
          flit.last = 1'b1;
          txn.expected.push_back(flit);
        end
      end
      TX_BCAST_INVAL: begin
        flit = '0;
        flit.bcast = 1'b1;
        flit.op = CREQ_BCAST_INVAL;
        flit.line = txn.open.line;
        flit.last = 1'b1;
        txn.expected.push_back(flit);
      end
      default: begin
        flit = '0;
        flit.bcast = 1'b1;
        flit.op = CREQ_FULL_INVAL;
        flit.line = txn.open.line;
        flit.idx = txn.idx;
        flit.last = 1'b1;
        // Only one FULL_INVAL runs at a time, so its epoch is the next one
        flit.epoch = model_epoch + epoch_t'(1);
        txn.expected.push_back(flit);
      end
    endcase
  endfunction

  // Plans a transaction two cycles ahead of its open, so crossing cleanups can precede it
  function automatic Txn plan_txn(int forced_idx, tx_type_e forced_type, int forced_cross);
    Txn          txn;
    int          free_list[$];
    line_t       line;
    int          tries;
    int          pick;
    tx_type_e    kind;
    int          answers;
    clnup_item_t item;

    for (int k = 0; k < CTAB_N; k++) begin
      if (by_idx[k] == null && !reserved_idx[k] && !(inject_errors && k == error_idx)) begin
        free_list.push_back(k);
      end
    end
    if (forced_idx >= 0) begin
      if (by_idx[forced_idx] != null || reserved_idx[forced_idx]) return null;
      free_list.delete();
      free_list.push_back(forced_idx);
    end
    if (free_list.size() == 0) return null;

    tries = 0;
    do begin
      line = pool[$urandom_range(LINE_POOL-1)];
      tries++;
    end while (line_busy(
        line
    ) && tries < 8);
    if (line_busy(line)) return null;

    if (forced_type != TX_UPDATE || forced_idx >= 0) begin
      kind = forced_type;
    end else begin
      pick = int'($urandom_range(weight_update + weight_inval + weight_bcast + weight_full - 1));
      if (pick < weight_update) kind = TX_UPDATE;
      else if (pick < weight_update + weight_inval) kind = TX_INVAL;
      else if (pick < weight_update + weight_inval + weight_bcast) kind = TX_BCAST_INVAL;
      else kind = TX_FULL_INVAL;
    end
    if (kind == TX_FULL_INVAL && full_open()) kind = TX_INVAL;

    txn = new();
    txn.id = next_id++;
    txn.idx = ctab_idx_t'(free_list[$urandom_range(free_list.size()-1)]);
    txn.open = '0;
    txn.open.type_ = kind;
    txn.open.line = line;
    txn.open.way = way_t'($urandom);
    txn.complete_cycle = -1;
    txn.cpl_cycle = -1;
    txn.last_effective = -1;
    txn.last_port = -1;
    serial++;

    case (kind)
      TX_UPDATE: begin
        txn.open.ptr_n = 3'(rand_range(1, PTR_N));
        for (int p = 0; p < PTR_N; p++) begin
          txn.open.ptr[p] = (p < int'(txn.open.ptr_n)) ? present_l1() : '0;
        end
        if (chance(30) && txn.open.ptr_n > 1) txn.open.ptr[1] = txn.open.ptr[0];
        txn.open.two = chance(40);
        for (int part = 0; part < 2; part++) begin
          txn.open.part[part].beat = beat_t'($urandom);
          txn.open.part[part].be   = be_t'($urandom);
          txn.open.part[part].data = {$urandom, $urandom, $urandom, $urandom};
        end
        if (!txn.open.two) txn.open.part[1] = '0;
        txn.count = int'(txn.open.ptr_n);
        txn.open.rsp.valid = 1'b1;
        txn.open.rsp.op = DRSP_WACK;
        txn.extra_plain = chance(30) ? rand_range(1, 2) : 0;
      end
      TX_INVAL: begin
        txn.open.ptr_n = (force_ptr_n > 0) ? 3'(force_ptr_n) : 3'(rand_range(1, PTR_N));
        for (int p = 0; p < PTR_N; p++) begin
          txn.open.ptr[p] = (p < int'(txn.open.ptr_n)) ? present_l1() : '0;
        end
        if (chance(20) && txn.open.ptr_n > 1) txn.open.ptr[txn.open.ptr_n-1] = txn.open.ptr[0];
        txn.count = int'(txn.open.ptr_n);
        txn.open.notify_mshr = chance(60);
        if (!txn.open.notify_mshr && chance(50)) begin
          txn.open.dma_b.valid = 1'b1;
          txn.open.dma_b.slot  = wbuf_idx_t'($urandom);
        end
        for (int p = 0; p < txn.count; p++) begin
          txn.answer_src.push_back(txn.open.ptr[p]);
        end
      end
      TX_BCAST_INVAL: begin
        txn.count = rand_range(1, 6);
        txn.open.rsp.valid = chance(50);
        txn.open.rsp.op = DRSP_WACK;
        txn.open.notify_mshr = !txn.open.rsp.valid && chance(70);
        if (!txn.open.rsp.valid && !txn.open.notify_mshr) begin
          txn.open.dma_b.valid = 1'b1;
          txn.open.dma_b.slot  = wbuf_idx_t'($urandom);
        end
        for (int p = 0; p < txn.count; p++) begin
          txn.answer_src.push_back(present_l1());
        end
      end
      default: begin
        txn.count = int'(l1_present);
        txn.open.count = CNT_W'($urandom);
        txn.open.notify_mshr = chance(30);
        txn.extra_plain = chance(40) ? rand_range(1, 2) : 0;
      end
    endcase
    if (kind != TX_FULL_INVAL) txn.open.count = count_t'(txn.count);
    if (txn.open.rsp.valid) begin
      txn.open.rsp.dst = l1_id_t'($urandom);
      txn.open.rsp.tid = tid_t'($urandom);
      txn.open.rsp.poison = poison_t'($urandom);
      txn.open.rsp.value = {32'(serial), 32'(txn.id)};
    end
    if (txn.open.notify_mshr) begin
      txn.open.mshr = mshr_idx_t'(txn.idx);
    end
    txn.open.flush = chance(10);

    // Invalidation answers: after the flit, crossing it, or through the pipeline
    if (kind == TX_INVAL || kind == TX_BCAST_INVAL) begin
      for (int p = 0; p < txn.count; p++) begin
        if (forced_cross > 0) begin
          txn.mode.push_back(CROSS);
        end else if (forced_cross < 0) begin
          txn.mode.push_back(ANSWER);
        end else begin
          case ($urandom_range(
              5
          ))
            0, 1: txn.mode.push_back(CROSS);
            2: txn.mode.push_back(PIPE);
            default: txn.mode.push_back(ANSWER);
          endcase
        end
      end
    end

    build_flits(txn);
    reserved_idx[txn.idx] = 1'b1;
    reserved_line[line] = 1'b1;
    txn.open_cycle = cycle + 2;
    planned.push_back(txn);

    // Crossing cleanups may be sent before the open
    for (int p = 0; p < txn.mode.size(); p++) begin
      if (txn.mode[p] == CROSS) begin
        item.ready_cycle = cycle + ((forced_cross > 0) ? rand_range(2, 4) : rand_range(0, 12));
        item.flit = '0;
        item.flit.src = txn.answer_src[p];
        item.flit.line = line;
        clnup_pool.push_back(item);
        flight(line, 1);
      end
    end
    return txn;
  endfunction

  // Answers triggered by a received coherence request
  function automatic void answer_flit(Txn txn, creq_flit_t flit);
    ack_item_t   ack;
    clnup_item_t item;
    int          message;
    case (txn.open.type_)
      TX_UPDATE: begin
        if (flit.last) begin
          ack.ready_cycle = cycle + rand_range(1, 10);
          ack.flit.src = flit.dst;
          ack.flit.idx = flit.idx;
          ack_pool.push_back(ack);
        end
        if (flit.last && txn.extra_plain > 0 && chance(50)) begin
          // A copy dropped while the update runs
          txn.extra_plain--;
          item.ready_cycle = cycle + rand_range(0, 6);
          item.flit = '0;
          item.flit.src = flit.dst;
          item.flit.line = txn.open.line;
          clnup_pool.push_back(item);
          flight(txn.open.line, 1);
        end
      end
      TX_INVAL: begin
        message = txn.received - 1;
        if (txn.mode[message] == ANSWER) begin
          item.ready_cycle = cycle + rand_range(1, 10);
          item.flit = '0;
          item.flit.src = flit.dst;
          item.flit.line = txn.open.line;
          clnup_pool.push_back(item);
          flight(txn.open.line, 1);
        end
      end
      TX_BCAST_INVAL: begin
        for (int p = 0; p < txn.count; p++) begin
          if (txn.mode[p] == ANSWER) begin
            item.ready_cycle = cycle + rand_range(1, 12);
            item.flit = '0;
            item.flit.src = txn.answer_src[p];
            item.flit.line = txn.open.line;
            clnup_pool.push_back(item);
            flight(txn.open.line, 1);
          end
        end
      end
      default: begin
        if (flit.epoch != model_epoch) begin
          fail($sformatf("FULL_INVAL epoch %0d, expected %0d", flit.epoch, model_epoch));
        end
        for (int p = 0; p < int'(l1_present); p++) begin
          item.ready_cycle = cycle + rand_range(3, 20);
          item.flit.src = l1_id_t'(p);
          item.flit.line = txn.open.line;
          item.flit.answer = 1'b1;
          item.flit.idx = flit.idx;
          clnup_pool.push_back(item);
        end
        for (int p = 0; p < txn.extra_plain; p++) begin
          item.ready_cycle = cycle + 1;
          item.flit = '0;
          item.flit.src = present_l1();
          item.flit.line = txn.open.line;
          clnup_pool.push_back(item);
          flight(txn.open.line, 1);
        end
      end
    endcase
  endfunction

  // A transaction reaches its completion point
  function automatic void completion_seen(Txn txn, string how);
    int latency;
    if (txn.complete_cycle >= 0) return;
    txn.complete_cycle = cycle;
    checks++;
    if (txn.delivered != txn.count || txn.last_effective > cycle - 1) begin
      fail($sformatf(
           "%s of txn %0d (idx %0d) with %0d of %0d answers, last at %0d",
           how,
           txn.id,
           txn.idx,
           txn.delivered,
           txn.count,
           txn.last_effective
           ));
    end
    if (txn.open.rsp.valid) begin
      latency = cycle - txn.last_port;
      if (txn.last_by_ack) begin
        ack_latency_samples++;
        if (latency > ack_latency_max) ack_latency_max = latency;
        if (latency_phase && latency > ack_latency_ready_max) ack_latency_ready_max = latency;
        if (latency_phase && latency > ACK_LATENCY_LIMIT) begin
          fail($sformatf("txn %0d completed %0d cycles after its last ack", txn.id, latency));
        end
      end else if (txn.last_port >= 0 && latency > clnup_latency_max) begin
        clnup_latency_max = latency;
      end
    end
  endfunction

  // Sampling in the middle of each cycle
  task automatic observe();
    Txn                      txn;
    Txn                      freed_txn;
    Txn                      candidate;
    creq_flit_t              flit;
    fwd_item_t               fwd;
    bit                      ack_now;
    bit                      clnup_now;
    bit                      pipe_now;
    logic       [CTAB_N-1:0] free_expected;
    way_mask_t               lock_expected;

    counted_now = 1'b0;
    cack_accepted = cack_valid && cack_ready;
    clnup_accepted = clnup_in_valid && clnup_in_ready;
    if (!rst_n) begin
      // Valids may still show in the first cycle of a synchronous reset, the top gates them
      checks++;
      if (cack_ready || clnup_in_ready) fail("port ready during reset");
      if (reset_cycles > 0 && (creq_valid || cpl_valid || clnup_out_valid || free_valid ||
                               notify_valid)) begin
        fail("valid output after the first cycle of reset");
      end
      reset_cycles++;
      return;
    end
    reset_cycles = 0;

    // Ports into the sink
    checks++;
    if (cack_ready !== ready) fail("ack port ready differs from i_ready");
    if (!ready && clnup_in_ready) fail("cleanup port ready during the array clear");
    if (ready && !clnup_in_ready && fwd_expected.size() == 0 && !clnup_out_valid) begin
      fail("cleanup port not ready with an empty queue");
    end

    // Table state seen by this cycle's lookups
    free_expected = '0;
    lock_expected = '0;
    for (int k = 0; k < CTAB_N; k++) begin
      free_expected[k] = (by_idx[k] == null);
      if (by_idx[k] != null && line_set(by_idx[k].open.line) == lookup_set) begin
        lock_expected[by_idx[k].open.way] = 1'b1;
      end
    end
    candidate = txn_by_line(lookup_line);
    checks++;
    if (ctab_free !== free_expected) begin
      fail($sformatf("free mask %h, expected %h", ctab_free, free_expected));
    end
    if (way_lock !== lock_expected) begin
      fail($sformatf("way lock %h, expected %h", way_lock, lock_expected));
    end
    if (lookup_hit !== (candidate != null)) begin
      fail($sformatf("lookup hit %0d for line %h", lookup_hit, lookup_line));
    end else if (candidate != null &&
                 (lookup_idx !== candidate.idx || lookup_type !== candidate.open.type_)) begin
      fail($sformatf(
           "lookup of line %h: idx %0d type %0d, expected %0d %0d",
           lookup_line,
           lookup_idx,
           lookup_type,
           candidate.idx,
           candidate.open.type_
           ));
    end
    if (idle !== model_idle()) fail($sformatf("idle %0d", idle));
    if (epoch !== model_epoch) fail($sformatf("epoch %0d, expected %0d", epoch, model_epoch));
    begin
      bit full_in_table;
      full_in_table = 1'b0;
      for (int k = 0; k < CTAB_N; k++) begin
        if (by_idx[k] != null && by_idx[k].open.type_ == TX_FULL_INVAL) full_in_table = 1'b1;
      end
      if (full_open_flag !== full_in_table) begin
        fail($sformatf("FULL_INVAL open flag %0d, expected %0d", full_open_flag, full_in_table));
      end
    end

    // Protocol errors reported this cycle
    seen_errors += int'(ctab_proto_err_count) + int'(sink_proto_err);

    // Completions
    if (cpl_prev_valid && !cpl_prev_accept && (!cpl_valid || cpl !== cpl_prev)) begin
      fail("completion changed before it was taken");
    end
    if (cpl_valid) begin
      txn = null;
      for (int k = 0; k < CTAB_N; k++) begin
        if (by_idx[k] != null && by_idx[k].open.rsp.valid && by_idx[k].open.rsp == cpl) begin
          txn = by_idx[k];
        end
      end
      if (txn == null) begin
        fail($sformatf("completion %p matches no open transaction", cpl));
      end else begin
        if (txn.cpl_done) fail($sformatf("second completion of txn %0d", txn.id));
        completion_seen(txn, "completion");
        if (cpl_ready) begin
          txn.cpl_done  = 1'b1;
          txn.cpl_cycle = cycle;
        end
      end
    end
    cpl_prev_valid = cpl_valid;
    cpl_prev_accept = cpl_valid && cpl_ready;
    cpl_prev = cpl;

    if (notify_valid) begin
      txn = by_idx[ctab_idx_t'(notify_idx)];
      if (txn == null || !txn.open.notify_mshr || txn.open.mshr != notify_idx) begin
        fail($sformatf("miss tracker notify %0d matches no transaction", notify_idx));
      end else begin
        if (txn.notify_done) fail($sformatf("second notify of txn %0d", txn.id));
        completion_seen(txn, "notify");
        txn.notify_done = 1'b1;
      end
    end

    if (dma_b_valid && !free_valid) fail("DMA B with no entry retiring");
    if (dma_b_valid && cpl_valid) fail("DMA B beside a completion to the formatter");

    freed_txn = null;
    if (free_valid) begin
      freed_txn = txn_by_line(free_line);
      if (freed_txn == null) begin
        fail($sformatf("free of line %h with no open transaction", free_line));
      end else begin
        completion_seen(freed_txn, "free");
        checks++;
        if (free_full !== (freed_txn.open.type_ == TX_FULL_INVAL)) begin
          fail($sformatf("free of txn %0d with FULL_INVAL flag %0d", freed_txn.id, free_full));
        end
        if (freed_txn.open.rsp.valid && !freed_txn.cpl_done) begin
          fail($sformatf("txn %0d freed before its completion was taken", freed_txn.id));
        end
        if (freed_txn.open.notify_mshr && !freed_txn.notify_done) begin
          fail($sformatf("txn %0d freed before its notify", freed_txn.id));
        end
        if (dma_b_valid !== freed_txn.open.dma_b.valid ||
            (dma_b_valid && dma_b_slot !== freed_txn.open.dma_b.slot)) begin
          fail($sformatf(
               "txn %0d freed with DMA B %0d slot %0d, expected %0d slot %0d",
               freed_txn.id,
               dma_b_valid,
               dma_b_slot,
               freed_txn.open.dma_b.valid,
               freed_txn.open.dma_b.slot
               ));
        end
        if (freed_txn.open.dma_b.valid) begin
          dma_b_total++;
          if (!cpl_ready) dma_b_unready++;
          foreach (freed_txn.mode[p]) begin
            if (freed_txn.mode[p] == CROSS) begin
              dma_b_crossed++;
              break;
            end
          end
        end
        if ((freed_txn.open.type_ == TX_UPDATE || freed_txn.open.type_ == TX_FULL_INVAL) &&
            freed_txn.received != freed_txn.expected.size()) begin
          fail($sformatf(
               "txn %0d freed after %0d of %0d flits",
               freed_txn.id,
               freed_txn.received,
               freed_txn.expected.size()
               ));
        end
        if (freed_txn.received < freed_txn.expected.size()) early_closes++;
        completed_total++;
      end
    end

    // Pipeline decrement, against the table of this cycle
    pipe_now = pipe_dec_valid;
    if (pipe_dec_valid) begin
      txn = by_idx[pipe_dec_idx];
      if (txn != null && (txn.open.type_ == TX_INVAL || txn.open.type_ == TX_BCAST_INVAL) &&
          txn.delivered < txn.count) begin
        txn.delivered++;
        txn.last_effective = cycle;
        txn.last_port = -1;
        txn.last_by_ack = 1'b0;
        pipe_counted_total++;
      end else begin
        expected_errors++;
        if (txn != null && (txn.open.type_ == TX_INVAL || txn.open.type_ == TX_BCAST_INVAL)) begin
          beyond_counted++;
        end
      end
    end

    // Table of the next cycle
    if (freed_txn != null) begin
      freed_txn.freed = 1'b1;
      by_idx[freed_txn.idx] = null;
    end
    if (open_valid) begin
      txn = planned.pop_front();
      if (txn == null || txn.idx != open_idx) begin
        fail("open does not match the plan");
      end else begin
        if (by_idx[txn.idx] != null) fail("open of a busy index");
        by_idx[txn.idx] = txn;
        reserved_idx[txn.idx] = 1'b0;
        reserved_line[txn.open.line] = 1'b0;
        history[txn.open.line].push_back(txn);
        if (txn.open.type_ == TX_FULL_INVAL) model_epoch++;
        for (int p = 0; p < txn.mode.size(); p++) begin
          if (txn.mode[p] == PIPE) begin
            dec_pool.push_back('{ready_cycle: cycle + rand_range(1, 14), idx: txn.idx});
          end
        end
      end
    end

    // Answers accepted at the ports, matched against the next cycle's table
    ack_now   = 1'b0;
    clnup_now = 1'b0;
    if (cack_valid && cack_ready) begin
      txn = by_idx[cack_flit.idx];
      if (txn != null && txn.open.type_ == TX_UPDATE && txn.delivered < txn.count) begin
        txn.delivered++;
        txn.last_effective = cycle + 1;
        txn.last_port = cycle;
        txn.last_by_ack = 1'b1;
        ack_now = 1'b1;
      end else begin
        expected_errors++;
        if (txn != null && txn.open.type_ == TX_UPDATE) beyond_counted++;
      end
    end
    if (clnup_in_valid && clnup_in_ready) begin
      txn = txn_by_line(clnup_in_flit.line);
      if (clnup_in_flit.answer) begin
        if (txn != null && txn.open.type_ == TX_FULL_INVAL && txn.idx == clnup_in_flit.idx &&
            txn.delivered < txn.count) begin
          txn.delivered++;
          txn.last_effective = cycle + 1;
          txn.last_port = cycle;
          txn.last_by_ack = 1'b0;
          clnup_now = 1'b1;
        end else begin
          expected_errors++;
          if (txn != null && txn.open.type_ == TX_FULL_INVAL && txn.idx == clnup_in_flit.idx) begin
            beyond_counted++;
          end
        end
      end else begin
        flight(clnup_in_flit.line, -1);
        if (txn != null && (txn.open.type_ == TX_INVAL || txn.open.type_ == TX_BCAST_INVAL)) begin
          if (txn.delivered < txn.count) begin
            txn.delivered++;
            txn.last_effective = cycle + 1;
            txn.last_port = cycle;
            txn.last_by_ack = 1'b0;
            clnup_now = 1'b1;
            counted_now = 1'b1;
            counted_idx_now = txn.idx;
            sink_counted_total++;
          end else begin
            expected_errors++;
            beyond_counted++;
          end
        end else if (txn != null && txn.open.type_ == TX_FULL_INVAL) begin
          dropped_total++;
        end else begin
          flight(clnup_in_flit.line, 1);
          fwd_expected.push_back('{p2_cycle: 0, src: clnup_in_flit.src, line: clnup_in_flit.line
                                 });
        end
      end
    end
    if ((ack_now || clnup_now) && pipe_now) three_dec_cycles++;

    // Cleanups leaving towards the ingress
    if (clnup_out_prev_valid && !clnup_out_prev_accept &&
        (!clnup_out_valid || clnup_out_src !== clnup_out_prev_src ||
         clnup_out_line !== clnup_out_prev_line)) begin
      fail("cleanup to the ingress changed before it was taken");
    end
    if (clnup_out_valid && clnup_out_ready) begin
      checks++;
      if (fwd_expected.size() == 0) begin
        fail($sformatf("unexpected cleanup of line %h to the ingress", clnup_out_line));
      end else begin
        fwd = fwd_expected.pop_front();
        if (fwd.src !== clnup_out_src || fwd.line !== clnup_out_line) begin
          fail($sformatf(
               "cleanup to the ingress %0d %h, expected %0d %h",
               clnup_out_src,
               clnup_out_line,
               fwd.src,
               fwd.line
               ));
        end
        fwd.p2_cycle = cycle + rand_range(PIPE_DELAY_MIN, PIPE_DELAY_MIN + 5);
        fwd_pipe.push_back(fwd);
        forwarded_total++;
      end
    end
    clnup_out_prev_valid = clnup_out_valid;
    clnup_out_prev_accept = clnup_out_valid && clnup_out_ready;
    clnup_out_prev_src = clnup_out_src;
    clnup_out_prev_line = clnup_out_line;

    // Forwarded cleanups at P2: an invalidation opened after the sink's check counts them
    for (int k = fwd_pipe.size() - 1; k >= 0; k--) begin
      if (fwd_pipe[k].p2_cycle <= cycle) begin
        txn = txn_by_line(fwd_pipe[k].line);
        if (txn != null && (txn.open.type_ == TX_INVAL || txn.open.type_ == TX_BCAST_INVAL)) begin
          dec_pool.push_back('{ready_cycle: cycle + 1, idx: txn.idx});
        end
        flight(fwd_pipe[k].line, -1);
        fwd_pipe.delete(k);
      end
    end

    // Coherence requests
    if (creq_prev_valid && !creq_prev_accept && (!creq_valid || creq_flit !== creq_prev_flit)) begin
      fail("coherence request changed before it was taken");
    end
    if (creq_valid && (!creq_prev_valid || creq_prev_accept)) creq_present_cycle = cycle;
    if (creq_valid && creq_ready) begin
      flit = creq_flit;
      txn  = null;
      if (history.exists(flit.line)) begin
        for (int k = 0; k < history[flit.line].size(); k++) begin
          if (history[flit.line][k].open_cycle < creq_present_cycle) txn = history[flit.line][k];
        end
      end
      checks++;
      if (txn == null) begin
        fail($sformatf("coherence request for line %h matches no transaction", flit.line));
      end else if (txn.received >= txn.expected.size()) begin
        fail($sformatf("extra coherence request %p for txn %0d", flit, txn.id));
      end else if (flit !== txn.expected[txn.received]) begin
        fail($sformatf("coherence request %p, expected %p", flit, txn.expected[txn.received]));
      end else if (txn.complete_cycle >= 0 && creq_present_cycle > txn.complete_cycle) begin
        fail($sformatf("coherence request of txn %0d after it completed", txn.id));
      end else if (in_update_message && txn != update_owner) begin
        fail("two-flit update interleaved with another message");
      end else begin
        txn.received++;
        in_update_message = (flit.op == CREQ_UPDATE) && !flit.last;
        update_owner = txn;
        answer_flit(txn, flit);
      end
    end
    creq_prev_valid  = creq_valid;
    creq_prev_accept = creq_valid && creq_ready;
    creq_prev_flit   = creq_flit;

    // Same-entry decrements from the sink and the pipeline in one cycle
    if (sink_dec_valid && pipe_dec_valid && sink_dec_idx == pipe_dec_idx) same_entry_dec_cycles++;

    // Transactions that never finish
    for (int k = 0; k < CTAB_N; k++) begin
      if (by_idx[k] != null && !by_idx[k].watchdog_fired &&
          cycle - by_idx[k].open_cycle > WATCHDOG) begin
        fail($sformatf(
             "txn %0d open for %0d cycles (%0d of %0d answers, %0d of %0d flits)",
             by_idx[k].id,
             cycle - by_idx[k].open_cycle,
             by_idx[k].delivered,
             by_idx[k].count,
             by_idx[k].received,
             by_idx[k].expected.size()
             ));
        by_idx[k].watchdog_fired = 1'b1;
      end
    end
  endtask

  // Drives the inputs of the next cycle
  task automatic drive();
    int          pick   [$];
    Txn          txn;
    int          choice;
    clnup_item_t item;

    if (!rst_n) return;
    if (!ready) begin
      idle_inputs();
      return;
    end

    // Open from the plan
    open_valid = 1'b0;
    open_entry = '0;
    open_idx   = '0;
    if (planned.size() != 0 && planned[0].open_cycle <= cycle) begin
      open_valid = 1'b1;
      open_idx = planned[0].idx;
      open_entry = planned[0].open;
      planned[0].open_cycle = cycle;
    end
    if (planning && chance(plan_percent) && planned.size() < 2) begin
      void'(plan_txn(-1, TX_UPDATE, 0));
    end

    // Acks
    if (!(cack_valid && !cack_accepted)) begin
      cack_valid = 1'b0;
      pick.delete();
      foreach (ack_pool[k]) begin
        if (ack_pool[k].ready_cycle <= cycle) pick.push_back(k);
      end
      if (inject_errors && chance(3) && by_idx[error_idx] == null && !reserved_idx[error_idx]) begin
        // Ack for a free index or for an invalidation
        cack_valid = 1'b1;
        cack_flit.src = present_l1();
        cack_flit.idx = ctab_idx_t'(error_idx);
        for (int k = 0; k < CTAB_N; k++) begin
          if (by_idx[k] != null && by_idx[k].open.type_ != TX_UPDATE &&
              by_idx[k].delivered < by_idx[k].count && chance(
                  50
              )) begin
            cack_flit.idx = ctab_idx_t'(k);
          end
        end
      end else if (inject_errors && chance(40) && answered_entry(1'b1) >= 0) begin
        // Ack for an update whose count is already zero
        cack_valid = 1'b1;
        cack_flit.src = present_l1();
        cack_flit.idx = ctab_idx_t'(answered_entry(1'b1));
        beyond_sent++;
      end else if (pick.size() != 0) begin
        choice = pick[$urandom_range(pick.size()-1)];
        cack_valid = 1'b1;
        cack_flit = ack_pool[choice].flit;
        ack_pool.delete(choice);
      end
    end

    // Cleanups
    if (!(clnup_in_valid && !clnup_accepted)) begin
      clnup_in_valid = 1'b0;
      pick.delete();
      foreach (clnup_pool[k]) begin
        if (clnup_pool[k].ready_cycle <= cycle) pick.push_back(k);
      end
      if (inject_errors && chance(3)) begin
        // Flagged cleanup for a line with no FULL_INVAL, or with a wrong index
        clnup_in_valid = 1'b1;
        clnup_in_flit = '0;
        clnup_in_flit.src = present_l1();
        clnup_in_flit.answer = 1'b1;
        clnup_in_flit.line = line_t'({$urandom, $urandom}) | (line_t'(1) << (LINE_W - 1));
        clnup_in_flit.idx = ctab_idx_t'($urandom);
        for (int k = 0; k < CTAB_N; k++) begin
          if (by_idx[k] != null && by_idx[k].open.type_ == TX_FULL_INVAL && chance(50)) begin
            clnup_in_flit.line = by_idx[k].open.line;
            clnup_in_flit.idx  = ctab_idx_t'(k + 1);
          end
        end
      end else if (inject_errors && chance(40) && answered_entry(1'b0) >= 0) begin
        // Cleanup for an invalidation whose count is already zero, flagged for a FULL_INVAL
        txn = by_idx[answered_entry(1'b0)];
        clnup_in_valid = 1'b1;
        clnup_in_flit = '0;
        clnup_in_flit.src = present_l1();
        clnup_in_flit.line = txn.open.line;
        if (txn.open.type_ == TX_FULL_INVAL) begin
          clnup_in_flit.answer = 1'b1;
          clnup_in_flit.idx = txn.idx;
        end else begin
          flight(txn.open.line, 1);
        end
        beyond_sent++;
      end else if (pick.size() != 0) begin
        choice = pick[$urandom_range(pick.size()-1)];
        clnup_in_valid = 1'b1;
        clnup_in_flit = clnup_pool[choice].flit;
        clnup_pool.delete(choice);
      end else if (planning && chance(idle_cleanup_percent)) begin
        // A copy of a line with nothing open
        item.flit = '0;
        item.flit.src = present_l1();
        item.flit.line = pool[$urandom_range(LINE_POOL-1)];
        if (!line_busy(item.flit.line)) begin
          clnup_in_valid = 1'b1;
          clnup_in_flit  = item.flit;
          flight(item.flit.line, 1);
        end
      end
    end

    // Pipeline decrements, preferring the entry the sink counts in the same cycle
    pipe_dec_valid = 1'b0;
    pick.delete();
    foreach (dec_pool[k]) begin
      if (dec_pool[k].ready_cycle <= cycle) begin
        if (counted_now && dec_pool[k].idx == counted_idx_now) pick.push_front(k);
        else pick.push_back(k);
      end
    end
    if (inject_errors && chance(2)) begin
      for (int k = 0; k < CTAB_N; k++) begin
        if (by_idx[k] != null && by_idx[k].open.type_ == TX_UPDATE &&
            by_idx[k].delivered < by_idx[k].count) begin
          pipe_dec_valid = 1'b1;
          pipe_dec_idx   = ctab_idx_t'(k);
        end
      end
    end
    if (!pipe_dec_valid && pick.size() != 0) begin
      choice = (counted_now && dec_pool[pick[0]].idx == counted_idx_now) ? pick[0] :
          pick[$urandom_range(pick.size()-1)];
      pipe_dec_valid = 1'b1;
      pipe_dec_idx = dec_pool[choice].idx;
      dec_pool.delete(choice);
    end

    // Ready of the receivers
    creq_ready = chance(creq_ready_percent);
    cpl_ready = latency_phase ? 1'b1 : chance(cpl_ready_percent);
    clnup_out_ready = chance(ingress_ready_percent);

    // Pipeline lookups
    txn = by_idx[$urandom_range(CTAB_N-1)];
    lookup_line = (txn != null && chance(70)) ? txn.open.line : pool[$urandom_range(LINE_POOL-1)];
    lookup_set = chance(50) ? line_set(lookup_line) : line_set(pool[$urandom_range(LINE_POOL-1)]);
  endtask

  function automatic void clear_model();
    for (int k = 0; k < CTAB_N; k++) begin
      by_idx[k] = null;
      reserved_idx[k] = 1'b0;
    end
    reserved_line.delete();
    in_flight.delete();
    history.delete();
    planned.delete();
    ack_pool.delete();
    clnup_pool.delete();
    dec_pool.delete();
    fwd_expected.delete();
    fwd_pipe.delete();
    model_epoch = '0;
    creq_prev_valid = 1'b0;
    creq_prev_accept = 1'b0;
    cpl_prev_valid = 1'b0;
    cpl_prev_accept = 1'b0;
    clnup_out_prev_valid = 1'b0;
    clnup_out_prev_accept = 1'b0;
    in_update_message = 1'b0;
    update_owner = null;
    counted_now = 1'b0;
  endfunction

  task automatic idle_inputs();
    open_valid = 1'b0;
    open_idx = '0;
    open_entry = '0;
    cack_valid = 1'b0;
    cack_flit = '0;
    clnup_in_valid = 1'b0;
    clnup_in_flit = '0;
    pipe_dec_valid = 1'b0;
    pipe_dec_idx = '0;
  endtask

  // Environment, sampled in the middle of a cycle and driven just after the edge
  initial begin
    forever begin
      @(negedge clk);
      observe();
      @(posedge clk);
      #1;
      cycle++;
      if (cycle > CYCLE_LIMIT) begin
        fail($sformatf("cycle limit %0d reached", CYCLE_LIMIT));
        $display("TEST FAILED coh (cycle limit)");
        $finish;
      end
      drive();
    end
  end

  // Test sequence steps land after the environment has driven the cycle
  task automatic tick(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #2;
    end
  endtask

  task automatic apply_reset(int low_cycles, int clear_cycles);
    tick(1);
    rst_n = 1'b0;
    ready = 1'b0;
    planning = 1'b0;
    reset_cycles = 0;
    idle_inputs();
    clear_model();
    tick(low_cycles);
    rst_n = 1'b1;
    tick(clear_cycles);
    ready = 1'b1;
    checks++;
    if (idle !== 1'b1 || ctab_free !== '1 || epoch !== '0) fail("table not empty after reset");
  endtask

  // Runs until every transaction and message has gone
  task automatic drain(string name);
    int waited;
    planning = 1'b0;
    waited   = 0;
    while ((planned.size() != 0 || !model_idle() || ack_pool.size() != 0 || clnup_pool.size() != 0 ||
            dec_pool.size() != 0 || fwd_expected.size() != 0 || fwd_pipe.size() != 0 || cack_valid ||
            clnup_in_valid || creq_valid) && waited < DRAIN_LIMIT) begin
      tick(1);
      waited++;
    end
    tick(20);
    checks++;
    if (waited >= DRAIN_LIMIT) fail($sformatf("%s: did not drain", name));
    if (idle !== 1'b1 || ctab_free !== '1) fail($sformatf("%s: table not empty after drain", name));
    if (seen_errors != expected_errors) begin
      fail($sformatf(
           "%s: %0d protocol errors reported, %0d expected", name, seen_errors, expected_errors));
    end
    $display("%s: %0d transactions done, %0d protocol errors, cycle %0d", name, completed_total,
             seen_errors, cycle);
  endtask

  task automatic set_phase(int plan, int creq_ok, int cpl_ok, int ingress_ok, int idle_clnup);
    plan_percent = plan;
    creq_ready_percent = creq_ok;
    cpl_ready_percent = cpl_ok;
    ingress_ready_percent = ingress_ok;
    idle_cleanup_percent = idle_clnup;
    planning = 1'b1;
    inject_errors = 1'b0;
    latency_phase = 1'b0;
  endtask

  // An invalidation completes through crossing cleanups with its flits still unsent,
  // then its index is reopened
  task automatic test_early_close();
    Txn first;
    Txn second;
    planning = 1'b0;
    creq_ready = 1'b0;
    creq_ready_percent = 0;
    first = null;
    force_ptr_n = PTR_N;
    while (first == null) begin
      first = plan_txn(5, TX_INVAL, 1);
      if (first == null) tick(1);
    end
    while (!first.freed) tick(1);
    creq_ready_percent = 100;
    tick(10);
    checks++;
    if (first.received > 1) fail($sformatf("closed invalidation sent %0d flits", first.received));
    force_ptr_n = 0;
    second = null;
    while (second == null) begin
      second = plan_txn(5, TX_INVAL, -1);
      if (second == null) tick(1);
    end
    while (!second.freed) tick(1);
    checks++;
    if (second.received != second.expected.size()) begin
      fail("reopened index did not send every flit");
    end
    drain("early close");
  endtask

  initial begin
    cycle = 0;
    errors = 0;
    checks = 0;
    next_id = 0;
    serial = 0;
    expected_errors = 0;
    seen_errors = 0;
    beyond_sent = 0;
    beyond_counted = 0;
    ack_latency_max = 0;
    ack_latency_ready_max = -1;
    ack_latency_samples = 0;
    clnup_latency_max = 0;
    early_closes = 0;
    three_dec_cycles = 0;
    same_entry_dec_cycles = 0;
    forwarded_total = 0;
    dropped_total = 0;
    sink_counted_total = 0;
    pipe_counted_total = 0;
    completed_total = 0;
    dma_b_total = 0;
    dma_b_crossed = 0;
    dma_b_unready = 0;
    error_idx = CTAB_N - 1;
    force_ptr_n = 0;
    reset_cycles = 0;
    weight_update = 4;
    weight_inval = 3;
    weight_bcast = 2;
    weight_full = 1;
    l1_present = CNT_W'(6);
    rst_n = 1'b0;
    ready = 1'b0;
    creq_ready = 1'b0;
    cpl_ready = 1'b0;
    clnup_out_ready = 1'b0;
    lookup_line = '0;
    lookup_set = '0;
    idle_inputs();
    clear_model();
    planning = 1'b0;
    inject_errors = 1'b0;
    latency_phase = 1'b0;

    // Few sets, so several entries share a set
    for (int k = 0; k < LINE_POOL; k++) begin
      pool[k] = make_line(tag_t'($urandom_range(7)), set_t'(k % 4), slice_t'($urandom_range(3)));
      for (int j = 0; j < k; j++) begin
        if (pool[j] == pool[k]) begin
          pool[k] = make_line(tag_t'(100 + k), set_t'(k % 4), slice_t'(0));
        end
      end
    end

    apply_reset(4, 8);

    // Latency with the formatter always ready
    set_phase(20, 100, 100, 100, 0);
    weight_update = 1;
    weight_inval  = 0;
    weight_bcast  = 0;
    weight_full   = 0;
    latency_phase = 1'b1;
    tick(1500);
    drain("ack latency");
    latency_phase = 1'b0;

    // Every kind, light backpressure
    weight_update = 4;
    weight_inval  = 3;
    weight_bcast  = 2;
    weight_full   = 1;
    set_phase(30, 80, 80, 80, 5);
    tick(4000);
    drain("mixed");

    test_early_close();

    // Heavy backpressure, the cleanup queue fills
    set_phase(60, 30, 40, 10, 30);
    tick(4000);
    drain("backpressure");

    // Protocol errors mixed with traffic
    set_phase(30, 70, 70, 70, 5);
    inject_errors = 1'b1;
    tick(3000);
    inject_errors = 1'b0;
    drain("protocol errors");

    // Reset in mid-traffic, then fewer L1s present
    set_phase(50, 60, 60, 60, 10);
    tick(1500);
    l1_present = CNT_W'(3);
    expected_errors = 0;
    seen_errors = 0;
    apply_reset(3, 20);
    set_phase(50, 90, 90, 50, 10);
    tick(4000);
    drain("after reset");

    $display("MEASURED ack_to_completion_max %0d cycles with the formatter ready",
             ack_latency_ready_max);
    $display("MEASURED ack_to_completion_backpressure_max %0d cycles over %0d acks",
             ack_latency_max, ack_latency_samples);
    $display("MEASURED cleanup_to_completion_backpressure_max %0d cycles", clnup_latency_max);
    if (ack_latency_ready_max < 0) fail("no ack latency measured with the formatter ready");
    $display(
        "coverage: %0d early closes, %0d cycles with a port and a pipeline decrement, %0d with sink and pipeline on one entry",
        early_closes, three_dec_cycles, same_entry_dec_cycles);
    $display("coverage: %0d forwarded, %0d dropped, %0d counted by the sink, %0d by the pipeline",
             forwarded_total, dropped_total, sink_counted_total, pipe_counted_total);
    if (early_closes == 0) fail("no invalidation closed early");
    if (three_dec_cycles == 0) fail("no cycle with a port and a pipeline decrement");
    if (same_entry_dec_cycles == 0) fail("no cycle with two decrements of one entry");
    if (dropped_total == 0 || forwarded_total == 0 || pipe_counted_total == 0) begin
      fail("a cleanup path was never taken");
    end
    $display("coverage: %0d answers sent beyond the count, %0d reached an open entry", beyond_sent,
             beyond_counted);
    if (beyond_counted == 0) fail("no answer beyond the count reached an open entry");
    $display(
        "coverage: %0d DMA B retirements, %0d with crossing cleanups, %0d with the formatter not ready",
        dma_b_total, dma_b_crossed, dma_b_unready);
    if (dma_b_total == 0 || dma_b_crossed == 0 || dma_b_unready == 0) begin
      fail("no DMA B retired, none under crossing cleanups, or none with the formatter not ready");
    end
    if (completed_total < 1000) fail($sformatf("only %0d transactions", completed_total));
    if (errors == 0) begin
      $display("TEST PASSED coh (%0d checks, %0d transactions)", checks, completed_total);
    end else begin
      $display("TEST FAILED coh (%0d errors)", errors);
    end
    $finish;
  end

endmodule
