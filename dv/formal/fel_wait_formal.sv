// Unit proof harness of the ingress wait buffer
//
// New operations, replay grants, wake-up events and the pipeline's P2 decisions are free. The
// pipeline is modelled as what it is to the wait buffer, a fixed delay from P0 to the P2 outcome
// of every slotted operation, and new operations and replays are folded into the ingress rules
// (a free slot, a direct park only behind an older slot of the line, one operation into P0 a
// cycle). Operations name one of four lines in the two sets, and may name a set and way as
// the flush walk's do. A park in the hold class names any way.
module fel_wait_formal
  import fel_pkg::*;
  import fel_pipe_pkg::*;
  import fel_formal_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input wait_free_t i_free
);

  // Reset in the first cycle
  logic checking;

  fel_formal_reset_start u_reset_start (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .o_checking(checking)
  );

  // Slot states of the wait buffer
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_FLIGHT = 2'd1;
  localparam logic [1:0] SLOT_PARKED = 2'd2;
  localparam logic [1:0] SLOT_READY = 2'd3;

  function automatic line_t small_line(logic [1:0] pick);
    line_t line;
    line = '0;
    line[SLICE_W] = pick[0];
    line[SLICE_W+SET_W] = pick[1];
    return line;
  endfunction

  // ---------------------------------------------------------------------
  // Wait buffer and its inputs
  // ---------------------------------------------------------------------
  logic                     new_follow;
  logic                     free_valid;
  wait_idx_t                free_slot;
  logic                     alloc_valid;
  logic                     alloc_park;
  req_t                     alloc_req;
  logic                     replay_valid;
  wait_idx_t                replay_slot;
  req_t                     replay_req;
  logic                     replay_issue;
  hold_t                    replay_holder;
  logic                     p2_valid;
  p2_outcome_t              p2;
  logic                     busy;
  set_way_t    [WAIT_N-1:0] held;
  set_way_t                 handoff;
  set_way_t                 filled;
  set_way_t    [WAIT_N-1:0] kept;

  // Pipeline P0 to P2 of slotted operations
  logic                     p0_valid;
  wait_idx_t                p0_slot;
  line_t                    p0_line;
  logic                     p1_valid_r;
  wait_idx_t                p1_slot_r;
  line_t                    p1_line_r;
  logic                     p2_valid_r;
  wait_idx_t                p2_slot_r;
  line_t                    p2_line_r;
  hold_t                    p1_holder_r;
  hold_t                    p2_holder_r;
  way_mask_t                p1_mask_r;
  way_mask_t                p2_mask_r;

  // Class masks: a new value shows in the cycle of its write and stays until the next one
  class_masks_t             mask_r;
  class_masks_t             way_mask;

  assign way_mask = i_free.mask_write ? i_free.mask : mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else begin
      mask_r <= way_mask;
    end
  end

  always_comb begin
    alloc_req = '0;
    alloc_req.line = small_line(i_free.new_line);
    alloc_req.req_class = i_free.new_class;
  end

  // A fill into any set and way, as the pipeline reports in P3
  assign filled.valid = i_free.filled_valid;
  assign filled.set = i_free.filled_set;
  assign filled.way = i_free.filled_way;

  assign alloc_valid = i_free.new_valid && free_valid;
  assign alloc_park = i_free.new_ordered && new_follow;
  assign replay_issue = i_free.replay_issue && replay_valid && !(alloc_valid && !alloc_park);
  assign p0_valid = replay_issue || (alloc_valid && !alloc_park);
  assign p0_slot = replay_issue ? replay_slot : free_slot;
  assign p0_line = replay_issue ? replay_req.line : alloc_req.line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= p0_valid;
      p2_valid_r <= p1_valid_r;
    end
    p1_slot_r   <= p0_slot;
    p1_line_r   <= p0_line;
    p2_slot_r   <= p1_slot_r;
    p2_line_r   <= p1_line_r;
    p1_holder_r <= replay_issue ? replay_holder : '0;
    p2_holder_r <= p1_holder_r;
    p1_mask_r   <= way_mask[replay_issue ? replay_req.req_class : alloc_req.req_class];
    p2_mask_r   <= p1_mask_r;
  end

  // P2 decision: leave, or park with any class. The key's tag is free, because a flush operation
  // parks keyed to the line it found in its way, but every key stays in the operation's own set,
  // which a way hold names. The
  // holds reported unused are among those the operation carried from its replay.
  assign p2_valid = p2_valid_r;

  always_comb begin
    p2 = '0;
    p2.slot = p2_slot_r;
    p2.park = i_free.park;
    p2.wclass = (i_free.wclass > WAIT_HOLD) ? WAIT_LINE : i_free.wclass;
    p2.line = small_line(i_free.park_line);
    p2.line[SLICE_W+:SET_W] = line_set(p2_line_r);
    p2.way = i_free.park_way;
    p2.hold_unused = i_free.hold_unused & p2_holder_r;
    p2.mask_used = p2_mask_r;
  end

  // A victim in P3 belongs to the slotted operation whose outcome is acted on
  logic victim_valid;

  assign victim_valid = i_free.victim_valid && u_wait.out_valid_r;

  fel_ingress_wait u_wait (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_new_line        (alloc_req.line),
      .i_new_by_way      (i_free.new_by_way),
      .i_new_way         (i_free.new_way),
      .o_new_follow      (new_follow),
      .o_free_valid      (free_valid),
      .o_free_slot       (free_slot),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_park      (alloc_park),
      .i_alloc_ordered   (i_free.new_ordered),
      .i_alloc_kind      (i_free.new_by_way ? OPK_FLUSH : OPK_REQ),
      .i_alloc_req       (alloc_req),
      .i_alloc_maint_way (i_free.new_way),
      .i_alloc_by_way    (i_free.new_by_way),
      .o_replay_valid    (replay_valid),
      .o_replay_slot     (replay_slot),
      .o_replay_kind     (),
      .o_replay_req      (replay_req),
      .o_replay_maint_way(),
      .o_replay_by_way   (),
      .o_replay_holder   (replay_holder),
      .o_replay_way      (),
      .i_replay_issue    (replay_issue),
      .i_p2_valid        (p2_valid),
      .i_p2              (p2),
      .i_ctab_free_valid (i_free.ctab_free_valid),
      .i_ctab_free_line  (small_line(i_free.ctab_free_line)),
      .i_ctab_free_way   (i_free.ctab_free_way),
      .i_ctab_free_full  (i_free.ctab_free_full),
      .i_mshr_free_valid (i_free.mshr_free_valid),
      .i_mshr_free_line  (small_line(i_free.mshr_free_line)),
      .i_mshr_free_way   (i_free.mshr_free_way),
      .i_wb_free         (i_free.wb_free),
      .i_wpass_done_valid(i_free.wpass_done_valid),
      .i_wpass_done_set  (i_free.wpass_done_set),
      .i_wpass_done_way  (i_free.wpass_done_way),
      .i_filled          (filled),
      .i_victim_valid    (victim_valid),
      .i_victim_way      (i_free.victim_way),
      .i_way_mask        (way_mask),
      .i_way_mask_write  (i_free.mask_write),
      .o_hold            (),
      .o_held            (held),
      .o_handoff         (handoff),
      .o_kept            (kept),
      .o_dma_rd_slots    (),
      .o_dma_wr_slots    (),
      .o_used            (),
      .o_busy            (busy)
  );

  function automatic logic same_holds(hold_t carried, hold_t token);
    hold_t cancelled;
    cancelled = carried;
    cancelled.way = 1'b0;
    return token == carried || token == cancelled;
  endfunction

  // ---------------------------------------------------------------------
  // Accounting of operations
  // ---------------------------------------------------------------------
  // Every operation given a slot still holds it or has left at P2 exactly once, and a slot is in
  // flight exactly when one pipeline stage or the registered outcome carries it.
  account_t              accepted_r;
  account_t              left_r;
  account_t              used_count;
  logic     [WAIT_N-1:0] in_flight;
  logic     [WAIT_N-1:0] carried_once;
  logic     [WAIT_N-1:0] flight_right;
  logic     [WAIT_N-1:0] follower_right;
  logic     [WAIT_N-1:0] order_right;
  logic     [WAIT_N-1:0] keyed_right;
  logic     [WAIT_N-1:0] chain_key_right;

  // The outcome's slot as the wait buffer keeps it one-hot
  wait_mask_t              out_sel;

  assign out_sel = u_wait.out_valid_r ? wait_mask_t'(1) << u_wait.out_r.slot : '0;

  always_comb begin
    used_count = '0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      logic [1:0] carriers;
      used_count = used_count + account_t'(u_wait.state_r[i] != SLOT_FREE);
      in_flight[i] = u_wait.state_r[i] == SLOT_FLIGHT;
      carriers = 2'(p1_valid_r && p1_slot_r == wait_idx_t'(i)) +
          2'(p2_valid_r && p2_slot_r == wait_idx_t'(i)) +
          2'(u_wait.out_valid_r && u_wait.out_r.slot == wait_idx_t'(i));
      carried_once[i] = carriers == (in_flight[i] ? 2'd1 : 2'd0);
      flight_right[i] = !(p1_valid_r && p1_slot_r == wait_idx_t'(i)) ||
          p1_line_r == u_wait.req_r[i].line;
      flight_right[i] = flight_right[i] &&
          (!(p2_valid_r && p2_slot_r == wait_idx_t'(i)) || p2_line_r == u_wait.req_r[i].line);
      // and the holds it was replayed with, which stay the slot's own until its outcome, but for
      // a way hold that a mask write cancelled
      flight_right[i] = flight_right[i] &&
          (!(p1_valid_r && p1_slot_r == wait_idx_t'(i)) ||
           same_holds(p1_holder_r, u_wait.u_hold.token_r[i])) &&
          (!(p2_valid_r && p2_slot_r == wait_idx_t'(i)) ||
           same_holds(p2_holder_r, u_wait.u_hold.token_r[i]));
      // A follower waits behind used slots of its own line that are older than it
      follower_right[i] = (u_wait.pred_r[i] & ~u_wait.used) == '0 &&
          (u_wait.pred_r[i] & ~u_wait.older_r[i]) == '0 &&
          !u_wait.pred_r[i][i];
      // or behind a flush operation of its set, which chains requests to the line it parked on
      for (int unsigned j = 0; j < WAIT_N; j++) begin
        if (u_wait.pred_r[i][j]) begin
          follower_right[i] = follower_right[i] &&
              (u_wait.req_r[j].line == u_wait.req_r[i].line ||
               (u_wait.by_way_r[j] && !u_wait.by_way_r[i] &&
                line_set(u_wait.req_r[j].line) == line_set(u_wait.req_r[i].line)));
        end
      end
      // A flush operation's key stays in its own set, and only a flush operation parked in the
      // line class chains by its key
      keyed_right[i] = !(u_wait.used[i] && u_wait.line_keyed_r[i]) ||
          (u_wait.by_way_r[i] && u_wait.wclass_r[i] == WAIT_LINE);
      // A request chains behind a flush operation only while that one is parked on its line
      chain_key_right[i] = !(alloc_valid && alloc_park && !i_free.new_by_way &&
                             u_wait.new_match[i] && u_wait.by_way_r[i]) ||
          (u_wait.line_keyed_r[i] && u_wait.key_r[i] == alloc_req.line);
      keyed_right[i] = keyed_right[i] && (!(u_wait.used[i] && u_wait.by_way_r[i]) || line_set(
                                          u_wait.key_r[i]) == line_set(u_wait.req_r[i].line));
      // Age is a strict order of the used slots
      order_right[i] = !u_wait.older_r[i][i];
      for (int unsigned j = 0; j < WAIT_N; j++) begin
        if (j != i && u_wait.used[i] && u_wait.used[j]) begin
          order_right[i] = order_right[i] && (u_wait.older_r[i][j] != u_wait.older_r[j][i]);
          for (int unsigned k = 0; k < WAIT_N; k++) begin
            if (u_wait.used[k] && u_wait.older_r[i][j] && u_wait.older_r[j][k]) begin
              order_right[i] = order_right[i] && u_wait.older_r[i][k];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      left_r     <= '0;
    end else begin
      accepted_r <= accepted_r + account_t'(alloc_valid);
      left_r     <= left_r + account_t'(u_wait.out_valid_r && !u_wait.out_r.park);
    end
  end

  // ---------------------------------------------------------------------
  // Ways kept for flush operations
  // ---------------------------------------------------------------------
  // Each slot's use and its operation's set and way as given at allocation. The way is kept
  // while a flush operation holds the slot and in the cycle after it leaves, and such an operation
  // never takes a way token. A way token handed on is kept on the slot that gave it for one cycle.
  logic     [WAIT_N-1:0] held_r;
  logic     [WAIT_N-1:0] by_way_r;
  set_way_t [WAIT_N-1:0] own_way_r;
  logic     [WAIT_N-1:0] kept_right;
  logic     [WAIT_N-1:0] way_token_free;
  logic     [WAIT_N-1:0] tail_r;
  set_way_t              tail_way_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int unsigned i = 0; i < WAIT_N; i++) begin
        if (alloc_valid && free_slot == wait_idx_t'(i)) begin
          held_r[i] <= 1'b1;
        end else if (u_wait.out_valid_r && !u_wait.out_r.park && u_wait.out_r.slot == wait_idx_t'(i)) begin
          held_r[i] <= 1'b0;
        end
      end
    end
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (alloc_valid && free_slot == wait_idx_t'(i)) begin
        by_way_r[i]        <= i_free.new_by_way;
        own_way_r[i].valid <= 1'b1;
        own_way_r[i].set   <= line_set(alloc_req.line);
        own_way_r[i].way   <= i_free.new_way;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= '0;
    end else begin
      for (int unsigned i = 0; i < WAIT_N; i++) begin
        tail_r[i] <= u_wait.out_valid_r && u_wait.out_r.slot == wait_idx_t'(i) &&
            ((!u_wait.out_r.park && by_way_r[i]) || u_wait.u_hold.pass_way);
      end
    end
    tail_way_r.valid <= 1'b1;
    tail_way_r.set   <= by_way_r[u_wait.out_r.slot] ? own_way_r[u_wait.out_r.slot].set :
        line_set(u_wait.key_r[u_wait.out_r.slot]);
    tail_way_r.way   <= by_way_r[u_wait.out_r.slot] ? own_way_r[u_wait.out_r.slot].way :
        u_wait.u_hold.token_way_r[u_wait.out_r.slot];
  end

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (tail_r[i]) begin
        kept_right[i] = kept[i] == tail_way_r;
      end else begin
        kept_right[i] = kept[i].valid == (held_r[i] && by_way_r[i]) &&
            (!kept[i].valid || kept[i] == own_way_r[i]);
      end
      // and while a tail hides the kept report, the slot is still of its kind
      kept_right[i] = kept_right[i] && (!held_r[i] || by_way_r[i] == u_wait.by_way_r[i]);
      way_token_free[i] = !(held_r[i] && by_way_r[i] && u_wait.u_hold.token_r[i].way);
    end
  end

  // ---------------------------------------------------------------------
  // Wake-up within one cycle of the end of a line lock
  // ---------------------------------------------------------------------
  // A head waiter parked in the line class whose line is released by the table or the miss
  // tracker is ready to replay in the next cycle.
  logic [WAIT_N-1:0] line_released;
  logic [WAIT_N-1:0] line_released_r;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      line_released[i] = u_wait.state_r[i] == SLOT_PARKED && !u_wait.follow_r[i] &&
          u_wait.wclass_r[i] == WAIT_LINE && !(u_wait.out_valid_r && u_wait.out_r.slot ==
                                               wait_idx_t'(i)) &&
          ((i_free.ctab_free_valid && small_line(i_free.ctab_free_line) == u_wait.key_r[i]) ||
          (i_free.mshr_free_valid && small_line(i_free.mshr_free_line) == u_wait.key_r[i]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_released_r <= '0;
    end else begin
      line_released_r <= line_released;
    end
  end

  // A freed table entry, line buffer or FULL_INVAL slot wakes a head waiter of its class in the
  // next cycle, if any waits.
  logic        [3:0]             class_freed;
  wait_class_e [3:0]             class_of;
  logic        [3:0][WAIT_N-1:0] class_waiters;
  logic        [3:0][WAIT_N-1:0] class_waiters_r;

  assign class_freed = {
    i_free.ctab_free_full, i_free.wb_free, i_free.mshr_free_valid, i_free.ctab_free_valid
  };
  assign class_of = {WAIT_FULL, WAIT_WB, WAIT_MSHR, WAIT_CTAB};

  always_comb begin
    for (int unsigned c = 0; c < 4; c++) begin
      for (int unsigned i = 0; i < WAIT_N; i++) begin
        class_waiters[c][i] = class_freed[c] && u_wait.state_r[i] == SLOT_PARKED &&
            !u_wait.follow_r[i] && u_wait.wclass_r[i] == class_of[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_waiters_r <= '0;
    end else begin
      class_waiters_r <= class_waiters;
    end
  end

  logic class_wake_right;

  always_comb begin
    class_wake_right = 1'b1;
    for (int unsigned c = 0; c < 4; c++) begin
      if (class_waiters_r[c] != '0) begin
        class_wake_right = class_wake_right && (class_waiters_r[c] & u_wait.ready) != '0;
      end
    end
  end

  // A flush operation parked in the way class as a head waiter is ready in the cycle after a fill
  // into its own way. A flush operation that leaves frees its way one cycle later, and that wakes
  // a way waiter of its set, if any waits then, in the cycle after.
  logic [WAIT_N-1:0] fill_waiters;
  logic [WAIT_N-1:0] fill_waiters_r;
  logic [WAIT_N-1:0] keep_waiters;
  logic [WAIT_N-1:0] keep_waiters_r;
  logic              flush_left;
  logic              flush_left_r;
  set_t              flush_left_set_r;
  way_t              flush_left_way_r;

  assign flush_left = u_wait.out_valid_r && !u_wait.out_r.park && by_way_r[u_wait.out_r.slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_left_r <= 1'b0;
    end else begin
      flush_left_r <= flush_left;
    end
    flush_left_set_r <= line_set(u_wait.key_r[u_wait.out_r.slot]);
    flush_left_way_r <= own_way_r[u_wait.out_r.slot].way;
  end

  // The tails above are the wait buffer's one hand-off register
  logic handoff_right;

  always_comb begin
    handoff_right = tail_r == (u_wait.u_hold.handoff_valid_r ?
        WAIT_N'(1) << u_wait.u_hold.handoff_slot_r : '0) &&
        flush_left_r == (u_wait.u_hold.handoff_valid_r && u_wait.u_hold.handoff_keep_r);
    if (u_wait.u_hold.handoff_valid_r) begin
      handoff_right = handoff_right && tail_way_r.set == u_wait.u_hold.handoff_set_r &&
          tail_way_r.way == u_wait.u_hold.handoff_way_r;
    end
    if (flush_left_r) begin
      handoff_right = handoff_right && flush_left_set_r == u_wait.u_hold.handoff_set_r &&
          flush_left_way_r == u_wait.u_hold.handoff_way_r &&
          !held_r[u_wait.u_hold.handoff_slot_r];
    end
  end

  // A kept way that a request already holds stays with that request
  logic keep_way_owned;

  always_comb begin
    keep_way_owned = 1'b0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      keep_way_owned = keep_way_owned || (u_wait.u_hold.token_r[i].way &&
          line_set(u_wait.key_r[i]) == flush_left_set_r &&
          u_wait.u_hold.token_way_r[i] == flush_left_way_r) ||
          (u_wait.used[i] && u_wait.by_way_r[i] &&
           line_set(u_wait.req_r[i].line) == flush_left_set_r &&
           u_wait.maint_way_r[i] == flush_left_way_r);
    end
  end

  // ---------------------------------------------------------------------
  // Way holds
  // ---------------------------------------------------------------------
  // One owner a way, in the owner's class mask. A way released alone in its set, or handed on,
  // that no slot holds and that a head waiter of the set may use, is held in the next cycle by
  // a woken waiter whose mask holds it, unless a mask write cancels every hold.
  logic hold_owner_right;
  logic hold_mask_right;
  logic token_place_right;

  always_comb begin
    hold_owner_right  = 1'b1;
    hold_mask_right   = 1'b1;
    token_place_right = 1'b1;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      // Every key lies in the slot's own set, so a hold names its owner's set
      token_place_right = token_place_right && (!u_wait.used[i] ||
          line_set(u_wait.key_r[i]) == line_set(u_wait.req_r[i].line));
      // Only a parked slot follows another
      token_place_right = token_place_right &&
          (!u_wait.follow_r[i] || u_wait.state_r[i] == SLOT_PARKED);
      // Holds sit on woken or flying slots, and a way hold also on a slot parked for a table entry
      if (u_wait.u_hold.token_r[i] != '0 &&
          !(u_wait.state_r[i] inside {SLOT_READY, SLOT_FLIGHT})) begin
        token_place_right = token_place_right && u_wait.state_r[i] == SLOT_PARKED &&
            !u_wait.follow_r[i] && u_wait.u_hold.token_r[i] == hold_t'{way: 1'b1, default: 1'b0} &&
            u_wait.wclass_r[i] inside {WAIT_MSHR, WAIT_WB, WAIT_CTAB, WAIT_FULL};
      end
      if (u_wait.u_hold.token_r[i].way) begin
        hold_mask_right = hold_mask_right &&
            way_mask[u_wait.req_r[i].req_class][u_wait.u_hold.token_way_r[i]];
        for (int unsigned j = 0; j < WAIT_N; j++) begin
          if (j != i) begin
            hold_owner_right = hold_owner_right && !(u_wait.u_hold.token_r[j].way &&
                line_set(u_wait.key_r[j]) == line_set(u_wait.key_r[i]) &&
                u_wait.u_hold.token_way_r[j] == u_wait.u_hold.token_way_r[i]);
          end
        end
      end
    end
  end

  localparam int unsigned WAY_SRC_N = 4;

  logic [WAY_SRC_N-1:0] release_due;
  logic [WAY_SRC_N-1:0] release_due_r;
  set_t [WAY_SRC_N-1:0] release_set_r;
  way_t [WAY_SRC_N-1:0] release_way_r;
  logic [WAY_SRC_N-1:0] release_held;

  always_comb begin
    for (int unsigned w = 0; w < WAY_SRC_N; w++) begin
      logic alone;
      logic owned;
      logic wanted;
      alone  = 1'b1;
      owned  = 1'b0;
      wanted = 1'b0;
      for (int unsigned v = 0; v < WAY_SRC_N; v++) begin
        if (v != w && u_wait.u_hold.way_event[v] &&
            u_wait.u_hold.way_set[v] == u_wait.u_hold.way_set[w]) begin
          alone = 1'b0;
        end
      end
      for (int unsigned i = 0; i < WAIT_N; i++) begin
        owned = owned || (u_wait.u_hold.token_r[i].way &&
            (!u_wait.out_mask[i] || u_wait.u_hold.keeps_way) &&
            line_set(u_wait.key_r[i]) == u_wait.u_hold.way_set[w] &&
            u_wait.u_hold.token_way_r[i] == u_wait.u_hold.way_way[w]);
        wanted = wanted || (u_wait.state_r[i] == SLOT_PARKED && !u_wait.follow_r[i] &&
            u_wait.wclass_r[i] == WAIT_WAY && !by_way_r[i] &&
            line_set(u_wait.key_r[i]) == u_wait.u_hold.way_set[w] &&
            way_mask[u_wait.req_r[i].req_class][u_wait.u_hold.way_way[w]]);
      end
      owned = owned || u_wait.u_hold.way_kept[w];
      release_due[w] = u_wait.u_hold.way_event[w] && alone && !owned && wanted &&
          !i_free.mask_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_due_r <= '0;
    end else begin
      release_due_r <= release_due;
    end
    release_set_r <= u_wait.u_hold.way_set;
    release_way_r <= u_wait.u_hold.way_way;
  end

  always_comb begin
    for (int unsigned w = 0; w < WAY_SRC_N; w++) begin
      release_held[w] = 1'b0;
      for (int unsigned i = 0; i < WAIT_N; i++) begin
        release_held[w] = release_held[w] || (u_wait.u_hold.token_r[i].way &&
            u_wait.state_r[i] == SLOT_READY && line_set(u_wait.key_r[i]) == release_set_r[w] &&
            u_wait.u_hold.token_way_r[i] == release_way_r[w]);
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      logic head_way_waiter;
      head_way_waiter = u_wait.state_r[i] == SLOT_PARKED && !u_wait.follow_r[i] &&
          u_wait.wclass_r[i] == WAIT_WAY && !(u_wait.out_valid_r &&
                                              u_wait.out_r.slot == wait_idx_t'(i));
      fill_waiters[i] = head_way_waiter && by_way_r[i] && filled.valid &&
          filled.set == own_way_r[i].set && filled.way == own_way_r[i].way;
      keep_waiters[i] = head_way_waiter && !by_way_r[i] && flush_left_r && !keep_way_owned &&
          line_set(u_wait.key_r[i]) == flush_left_set_r &&
          way_mask[u_wait.req_r[i].req_class][flush_left_way_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_waiters_r <= '0;
      keep_waiters_r <= '0;
    end else begin
      fill_waiters_r <= fill_waiters;
      keep_waiters_r <= keep_waiters;
    end
  end

  // ---------------------------------------------------------------------
  // Hold class
  // ---------------------------------------------------------------------
  // A write parked in the hold class waits on the way its outcome named, owns no token, and
  // is ready exactly in the cycle after one in which the held and hand-off outputs show that way
  // of its set free, or after a park record that finds it free.
  way_t [WAIT_N-1:0] hold_way_r;
  logic [WAIT_N-1:0] hold_waiter;
  logic [WAIT_N-1:0] hold_free;
  logic [WAIT_N-1:0] hold_busy;
  logic [WAIT_N-1:0] hold_free_r;
  logic [WAIT_N-1:0] hold_busy_r;
  logic [WAIT_N-1:0] hold_right;
  logic [WAIT_N-1:0] parked;
  logic              record_hold;
  logic              record_busy;

  function automatic logic way_busy(set_way_t [WAIT_N-1:0] holds, set_way_t moving, set_t set,
                                    way_t way);
    logic busy;
    busy = moving.valid && moving.set == set && moving.way == way;
    for (int unsigned k = 0; k < WAIT_N; k++) begin
      busy = busy || (holds[k].valid && holds[k].set == set && holds[k].way == way);
    end
    return busy;
  endfunction

  assign record_hold = u_wait.out_valid_r && u_wait.out_r.park && u_wait.out_r.wclass == WAIT_HOLD;
  assign record_busy = way_busy(held, handoff, line_set(u_wait.out_r.line), u_wait.out_r.way);

  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (record_hold && u_wait.out_r.slot == wait_idx_t'(i)) begin
        hold_way_r[i] <= u_wait.out_r.way;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      logic busy;
      busy = way_busy(held, handoff, line_set(u_wait.key_r[i]), hold_way_r[i]);
      parked[i] = u_wait.state_r[i] == SLOT_PARKED;
      hold_waiter[i] = parked[i] && !u_wait.follow_r[i] && u_wait.wclass_r[i] == WAIT_HOLD;
      hold_free[i] = hold_waiter[i] && !busy;
      hold_busy[i] = hold_waiter[i] && busy;
      // The waiter's way is the one its outcome named, and it owns no token
      hold_right[i] = !(u_wait.used[i] && u_wait.wclass_r[i] == WAIT_HOLD) ||
          (u_wait.u_hold.token_r[i] == '0 && u_wait.u_hold.token_way_r[i] == hold_way_r[i]);
    end
    if (record_hold) begin
      hold_free[u_wait.out_r.slot] = !record_busy;
      hold_busy[u_wait.out_r.slot] = record_busy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_free_r <= '0;
      hold_busy_r <= '0;
    end else begin
      hold_free_r <= hold_free;
      hold_busy_r <= hold_busy;
    end
  end

  // A woken flush operation is the replay candidate
  logic flush_first_right;

  assign flush_first_right = (u_wait.ready & by_way_r) == '0 ||
      (replay_valid && by_way_r[replay_slot]);

  // A release or hand-off holds no way that a flush operation keeps. A claim may still name an
  // event from before the keep began, and a hold given before it stands until its owner's pass.
  logic      [WAIT_N-1:0] parked_bare_r;
  way_mask_t [WAIT_N-1:0] kept_ways;
  way_mask_t [WAIT_N-1:0] kept_ways_r;
  logic      [WAIT_N-1:0] kept_held;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      kept_ways[i] = '0;
      for (int unsigned j = 0; j < WAIT_N; j++) begin
        if (held_r[j] && by_way_r[j] && own_way_r[j].set == line_set(u_wait.key_r[i])) begin
          kept_ways[i][own_way_r[j].way] = 1'b1;
        end
      end
      kept_held[i] = parked_bare_r[i] && u_wait.u_hold.token_r[i].way &&
          kept_ways_r[i][u_wait.u_hold.token_way_r[i]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_bare_r <= '0;
    end else begin
      for (int unsigned i = 0; i < WAIT_N; i++) begin
        parked_bare_r[i] <= u_wait.state_r[i] == SLOT_PARKED && !u_wait.u_hold.token_r[i].way;
      end
    end
    kept_ways_r <= kept_ways;
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (checking) begin
      a_wait_no_op_lost : assert (accepted_r == left_r + used_count);
      a_wait_carried_once : assert (carried_once == '1);
      a_wait_out_sel : assert (u_wait.out_sel_r == out_sel);
      a_wait_flight_line : assert (flight_right == '1);
      a_wait_followers : assert (follower_right == '1);
      a_wait_age_order : assert (order_right == '1);
      a_wait_issue_ready : assert (!replay_issue || u_wait.state_r[replay_slot] == SLOT_READY);
      a_wait_line_wake_bound : assert ((line_released_r & ~u_wait.ready) == '0);
      a_wait_class_wake_bound : assert (class_wake_right);
      a_wait_line_keyed : assert (keyed_right == '1);
      a_wait_chain_by_key : assert (chain_key_right == '1);
      a_wait_slot_held : assert (held_r == u_wait.used);
      a_wait_kept_way : assert (kept_right == '1);
      a_wait_handoff : assert (handoff_right);
      a_wait_flush_no_way_token : assert (way_token_free == '1);
      a_wait_fill_wake_bound : assert ((fill_waiters_r & ~u_wait.ready) == '0);
      a_wait_keep_wake_bound :
      assert (keep_waiters_r == '0 || (keep_waiters_r & u_wait.ready) != '0);
      a_wait_hold_one_owner : assert (hold_owner_right);
      a_wait_token_place : assert (token_place_right);
      a_wait_hold_in_mask : assert (i_free.mask_write || hold_mask_right);
      a_wait_hold_not_lost : assert ((release_due_r & ~release_held) == '0);
      a_wait_hold_class_right : assert (hold_right == '1);
      a_wait_hold_free_wakes : assert ((hold_free_r & ~u_wait.ready) == '0);
      a_wait_hold_busy_sleeps : assert ((hold_busy_r & ~parked) == '0);
      a_wait_replay_flush_first : assert (flush_first_right);
      a_wait_kept_no_owner : assert (kept_held == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (checking) begin
      c_wait_park_and_replay : cover (replay_issue && u_wait.out_valid_r && u_wait.out_r.park);
      c_wait_follower_promoted : cover (u_wait.promote != '0);
      c_wait_full : cover (!free_valid);
      c_wait_parked_woken_in_flight : cover (u_wait.park_woken);
      c_wait_way_chain : cover (alloc_valid && alloc_park && i_free.new_by_way);
      c_wait_line_keyed_chain :
      cover (alloc_valid && alloc_park && !i_free.new_by_way &&
                                       (u_wait.new_match & u_wait.line_keyed_r) != '0);
      c_wait_fill_wake : cover (u_wait.fill_wake != '0);
      c_wait_keep_end_wake : cover (keep_waiters != '0);
      c_wait_fill_waiter : cover (fill_waiters != '0);
      c_wait_hold_passed : cover (u_wait.u_hold.handoff_valid_r &&
                                  !u_wait.u_hold.handoff_keep_r && u_wait.u_hold.way_give[3] != '0);
      c_wait_took_other : cover (u_wait.u_hold.took_other);
      c_wait_stale_mask : cover (u_wait.stale_mask);
      c_wait_hold_kept : cover (u_wait.out_valid_r && u_wait.u_hold.keeps_way &&
                                u_wait.u_hold.token_r[u_wait.out_r.slot].way);
      c_wait_hold_class_woken : cover (u_wait.u_hold.hold_wake != '0);
      c_wait_hold_class_busy_record : cover (record_hold && record_busy);
    end
  end
`else
  a_wait_no_op_lost :
  assert property (@(posedge i_clk) disable iff (!checking) accepted_r == left_r + used_count)
  else $error("wait buffer operation lost or left twice");

  a_wait_out_sel :
  assert property (@(posedge i_clk) disable iff (!checking) u_wait.out_sel_r == out_sel)
  else $error("one-hot outcome slot differs from the outcome");

  a_wait_carried_once :
  assert property (@(posedge i_clk) disable iff (!checking) carried_once == '1)
  else $error("slot in flight without exactly one pipeline stage carrying it");

  a_wait_flight_line :
  assert property (@(posedge i_clk) disable iff (!checking) flight_right == '1)
  else $error("operation in flight for a line other than its slot's");

  a_wait_followers :
  assert property (@(posedge i_clk) disable iff (!checking) follower_right == '1)
  else $error("follower chained behind a free, younger or other-line slot");

  a_wait_age_order :
  assert property (@(posedge i_clk) disable iff (!checking) order_right == '1)
  else $error("age matrix is not a strict order of the used slots");

  a_wait_issue_ready :
  assert property (@(posedge i_clk) disable iff (!checking)
    replay_issue |-> u_wait.state_r[replay_slot] == SLOT_READY)
  else $error("replay of a slot that was not woken");

  a_wait_line_wake_bound :
  assert property (@(posedge i_clk) disable iff (!checking) (line_released_r & ~u_wait.ready) == '0)
  else $error("line waiter not ready in the cycle after its line was released");

  a_wait_class_wake_bound :
  assert property (@(posedge i_clk) disable iff (!checking) class_wake_right)
  else $error("resource freed with a waiter of its class asleep in the next cycle");

  a_wait_line_keyed :
  assert property (@(posedge i_clk) disable iff (!checking) keyed_right == '1)
  else $error("slot keyed to a line that is not a flush operation's line of its own set");

  a_wait_chain_by_key :
  assert property (@(posedge i_clk) disable iff (!checking) chain_key_right == '1)
  else $error("request chained behind a flush operation not parked on its line");

  a_wait_slot_held :
  assert property (@(posedge i_clk) disable iff (!checking) held_r == u_wait.used)
  else $error("slot used apart from its allocation and leave");

  a_wait_kept_way :
  assert property (@(posedge i_clk) disable iff (!checking) kept_right == '1)
  else $error("kept way reported apart from a flush operation's slot, or with another set or way");

  a_wait_handoff :
  assert property (@(posedge i_clk) disable iff (!checking) handoff_right)
  else $error("way in hand-off apart from the outcome of the cycle before");

  a_wait_flush_no_way_token :
  assert property (@(posedge i_clk) disable iff (!checking) way_token_free == '1)
  else $error("flush operation holds a way token");

  a_wait_fill_wake_bound :
  assert property (@(posedge i_clk) disable iff (!checking) (fill_waiters_r & ~u_wait.ready) == '0)
  else $error("flush operation not ready in the cycle after a fill into its way");

  a_wait_keep_wake_bound :
  assert property (@(posedge i_clk) disable iff (!checking)
    keep_waiters_r == '0 || (keep_waiters_r & u_wait.ready) != '0)
  else $error("flush operation left with a way waiter of its set asleep in the next cycle");

  a_wait_hold_one_owner :
  assert property (@(posedge i_clk) disable iff (!checking) hold_owner_right)
  else $error("one way held for two waiters");

  a_wait_token_place :
  assert property (@(posedge i_clk) disable iff (!checking) token_place_right)
  else $error("hold on a slot that is neither woken, in flight nor parked for a table entry");

  a_wait_hold_in_mask :
  assert property (@(posedge i_clk) disable iff (!checking) i_free.mask_write || hold_mask_right)
  else $error("way held for a waiter whose class mask lacks it");

  a_wait_hold_not_lost :
  assert property (@(posedge i_clk) disable iff (!checking) (release_due_r & ~release_held) == '0)
  else $error("released or handed-on way not held by a waiter that may use it in the next cycle");

  a_wait_hold_class_right :
  assert property (@(posedge i_clk) disable iff (!checking) hold_right == '1)
  else $error("hold-class waiter with a token, or waiting on another way than its outcome named");

  a_wait_hold_free_wakes :
  assert property (@(posedge i_clk) disable iff (!checking) (hold_free_r & ~u_wait.ready) == '0)
  else $error("hold-class waiter not ready in the cycle after its way was free of holds");

  a_wait_hold_busy_sleeps :
  assert property (@(posedge i_clk) disable iff (!checking) (hold_busy_r & ~parked) == '0)
  else $error("hold-class waiter woken while its way was held");

  a_wait_replay_flush_first :
  assert property (@(posedge i_clk) disable iff (!checking) flush_first_right)
  else $error("woken request is the replay candidate beside a woken flush operation");

  a_wait_kept_no_owner :
  assert property (@(posedge i_clk) disable iff (!checking) kept_held == '0)
  else $error("a way kept by a flush operation held for a parked request");
`endif

endmodule
