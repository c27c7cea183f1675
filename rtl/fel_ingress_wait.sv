// Ingress wait buffer
//
// Every new request, DMA operation or maintenance operation owns a slot from P0 until its P2
// outcome says it leaves, which we act on in its P3. A slot that parks waits with a class and key
// until a freed line lock, table entry, way or FULL_INVAL slot wakes it, or, for a write that met
// a way held for another waiter, until no one holds that way. An age matrix orders the
// slots and a predecessor matrix chains the slots of one line, so only the oldest slot of a line
// ever replays. A maintenance operation that names a set and way is chained by both, apart from
// every line, until it parks on the line it found in its way. A parking slot is also checked
// against every event since it entered P0, which closes the race where its wake-up came while it
// was still in flight.
module fel_ingress_wait
  import fel_pkg::*;
  import fel_pipe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // New request or maintenance operation
    input  line_t     i_new_line,
    input  logic      i_new_by_way,
    input  way_t      i_new_way,
    output logic      o_new_follow,
    output logic      o_free_valid,
    output wait_idx_t o_free_slot,
    input  logic      i_alloc_valid,
    input  logic      i_alloc_park,
    input  logic      i_alloc_ordered,
    input  op_kind_e  i_alloc_kind,
    input  req_t      i_alloc_req,
    input  way_t      i_alloc_maint_way,
    input  logic      i_alloc_by_way,

    // Oldest woken waiter
    output logic      o_replay_valid,
    output wait_idx_t o_replay_slot,
    output op_kind_e  o_replay_kind,
    output req_t      o_replay_req,
    output way_t      o_replay_maint_way,
    output logic      o_replay_by_way,
    output hold_t     o_replay_holder,
    output logic      o_replay_way,
    input  logic      i_replay_issue,

    // P2 outcome of slotted operations
    input logic        i_p2_valid,
    input p2_outcome_t i_p2,

    // Wake-up events
    input logic     i_ctab_free_valid,
    input line_t    i_ctab_free_line,
    input way_t     i_ctab_free_way,
    input logic     i_ctab_free_full,
    input logic     i_mshr_free_valid,
    input line_t    i_mshr_free_line,
    input way_t     i_mshr_free_way,
    input logic     i_wb_free,
    input logic     i_wpass_done_valid,
    input set_t     i_wpass_done_set,
    input way_t     i_wpass_done_way,
    input set_way_t i_filled,

    // Victim taken in P3 by the operation whose outcome is acted on
    input logic i_victim_valid,
    input way_t i_victim_way,

    // Ways each class may fill, and the first cycle of a written mask
    input class_masks_t i_way_mask,
    input logic         i_way_mask_write,

    // Resources held for woken waiters, and ways kept out of victim choice
    output hold_t                 o_hold,
    output set_way_t [WAIT_N-1:0] o_held,
    output set_way_t              o_handoff,
    output set_way_t [WAIT_N-1:0] o_kept,

    // Slots holding DMA reads and writes, and every slot in use, for the ingress's DMA rules
    output logic [WAIT_N-1:0] o_dma_rd_slots,
    output logic [WAIT_N-1:0] o_dma_wr_slots,
    output logic [WAIT_N-1:0] o_used,

    output logic o_busy
);

  // A slotted operation enters P0 in cycle t, reaches P2 in t+2, and we act on its registered
  // outcome in t+3. Events in cycles t to t+3 may have been missed by its lookups.
  localparam int unsigned EVENT_DEPTH = 3;
  localparam int unsigned TABLE_N = 4;
  localparam int unsigned WAY_SRC_N = 4;

  // Table classes, in this order
  localparam int unsigned T_CTAB = 0;
  localparam int unsigned T_MSHR = 1;
  localparam int unsigned T_WB = 2;
  localparam int unsigned T_FULL = 3;

  // Way release sources, in this order
  localparam int unsigned W_CTAB = 0;
  localparam int unsigned W_MSHR = 1;
  localparam int unsigned W_WPASS = 2;
  localparam int unsigned W_HANDOFF = 3;

  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_FLIGHT = 2'd1,
    SLOT_PARKED = 2'd2,
    SLOT_READY  = 2'd3
  } slot_state_e;

  // Everything that can end a wait, as seen in one cycle. A way handed on to nobody is a release
  // of the hand-off source.
  typedef struct packed {
    logic                     ctab_valid;
    line_t                    ctab_line;
    logic                     full_valid;
    logic                     mshr_valid;
    line_t                    mshr_line;
    logic                     wb_valid;
    set_way_t [WAY_SRC_N-1:0] freed;
    set_way_t                 fill;
    hold_t                    drop;
    logic                     mask_write;
  } wake_event_t;

  typedef logic [WAIT_N-1:0] slot_mask_t;

  // Slot state
  slot_state_e [WAIT_N-1:0] state_r;
  slot_state_e [WAIT_N-1:0] state_nxt;
  logic        [WAIT_N-1:0] follow_r;
  logic        [WAIT_N-1:0] follow_nxt;
  logic        [WAIT_N-1:0] ordered_r;
  logic        [WAIT_N-1:0] ordered_nxt;
  logic        [WAIT_N-1:0] line_keyed_r;
  logic        [WAIT_N-1:0] line_keyed_nxt;
  wait_class_e [WAIT_N-1:0] wclass_r;
  wait_class_e [WAIT_N-1:0] wclass_nxt;
  line_t       [WAIT_N-1:0] key_r;
  line_t       [WAIT_N-1:0] key_nxt;
  hold_t       [WAIT_N-1:0] token_r;
  hold_t       [WAIT_N-1:0] token_nxt;
  // The way of a slot's way token, or the way a hold-class waiter waits on, which has no token
  way_t        [WAIT_N-1:0] token_way_r;
  way_t        [WAIT_N-1:0] token_way_nxt;
  // A slot is neither older than nor a predecessor of itself, so both diagonals stay zero
  slot_mask_t  [WAIT_N-1:0] older_r;
  slot_mask_t  [WAIT_N-1:0] older_nxt;
  slot_mask_t  [WAIT_N-1:0] pred_r;
  slot_mask_t  [WAIT_N-1:0] pred_nxt;

  // Slot payload
  op_kind_e    [WAIT_N-1:0] kind_r;
  req_t        [WAIT_N-1:0] req_r;
  way_t        [WAIT_N-1:0] maint_way_r;
  logic        [WAIT_N-1:0] by_way_r;

  // Oldest slot of a mask
  function automatic slot_mask_t pick_first(slot_mask_t mask, slot_mask_t [WAIT_N-1:0] older);
    slot_mask_t pick;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      pick[i] = mask[i] && ((older[i] & mask) == '0);
    end
    return pick;
  endfunction

  // Second oldest slot of a mask
  function automatic slot_mask_t pick_second(slot_mask_t mask, slot_mask_t [WAIT_N-1:0] older);
    slot_mask_t pick;
    slot_mask_t ahead;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      ahead   = older[i] & mask;
      pick[i] = mask[i] && (ahead != '0) && ((ahead & (ahead - slot_mask_t'(1))) == '0);
    end
    return pick;
  endfunction

  function automatic wait_idx_t encode(slot_mask_t onehot);
    wait_idx_t index;
    index = '0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (onehot[i]) begin
        index = index | wait_idx_t'(i);
      end
    end
    return index;
  endfunction

  // Would this event have freed a way of the key's set that the mask holds. It reads the way
  // fields of the event.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic event_frees_way(wake_event_t seen, line_t key, way_mask_t mask);
    // verilator lint_on UNUSEDSIGNAL
    logic freed;
    freed = seen.mask_write;
    for (int unsigned w = 0; w < WAY_SRC_N; w++) begin
      freed = freed ||
          (seen.freed[w].valid && seen.freed[w].set == line_set(key) && mask[seen.freed[w].way]);
    end
    return freed;
  endfunction

  // Would this event have ended a wait of this class and key. A set-and-way operation waits for a
  // way only until a fill into its own way.
  function automatic logic event_matches(wake_event_t seen, wait_class_e wclass, line_t key,
                                         logic by_way, way_t way, way_mask_t mask);
    logic line_hit;
    logic way_hit;
    logic matched;
    line_hit = (seen.ctab_valid && seen.ctab_line == key)
            || (seen.mshr_valid && seen.mshr_line == key);
    if (by_way) begin
      way_hit = seen.fill.valid && seen.fill.set == line_set(key) && seen.fill.way == way;
    end else begin
      way_hit = event_frees_way(seen, key, mask);
    end
    case (wclass)
      WAIT_LINE: matched = line_hit;
      WAIT_CTAB: matched = seen.ctab_valid || seen.drop.ctab;
      WAIT_MSHR: matched = seen.mshr_valid || seen.drop.mshr;
      WAIT_WB:   matched = seen.wb_valid || seen.drop.wb;
      WAIT_WAY:  matched = way_hit;
      WAIT_FULL: matched = seen.full_valid || seen.drop.full;
      WAIT_HOLD: matched = 1'b0;
      default:   matched = 1'b1;
    endcase
    return matched;
  endfunction

  // Registered P2 outcome and event history
  logic                          out_valid_r;
  p2_outcome_t                   out_r;
  wake_event_t [EVENT_DEPTH-1:0] event_r;
  wake_event_t                   event_now;

  // Slot masks
  slot_mask_t                    used;
  slot_mask_t                    ready;
  slot_mask_t                    parked_head;
  slot_mask_t                    leave_mask;
  slot_mask_t                    out_mask;
  slot_mask_t                    alloc_mask;
  slot_mask_t                    issue_mask;
  slot_mask_t                    new_match;
  slot_mask_t                    same_chain;
  slot_mask_t                    free_first;
  slot_mask_t                    replay_pick;

  // Same chain: a line, or a set and way. A set-and-way operation that parked on the line in its
  // way chains requests to that line instead.
  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (line_keyed_r[i]) begin
        same_chain[i] = key_r[i] == i_new_line && !i_new_by_way;
      end else begin
        same_chain[i] = req_r[i].line == i_new_line && by_way_r[i] == i_new_by_way
                     && (!i_new_by_way || maint_way_r[i] == i_new_way);
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      used[i]        = (state_r[i] != SLOT_FREE);
      ready[i]       = (state_r[i] == SLOT_READY);
      parked_head[i] = (state_r[i] == SLOT_PARKED) && !follow_r[i];
      new_match[i]   = used[i] && ordered_r[i] && !leave_mask[i] && same_chain[i];
    end
  end

  assign o_used = used;
  assign o_busy = (used != '0);

  // DMA slots
  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      o_dma_rd_slots[i] = used[i] && kind_r[i] == OPK_DMA_RD;
      o_dma_wr_slots[i] = used[i] && kind_r[i] == OPK_DMA_WR;
    end
  end

  // Free slot, lowest index first
  always_comb begin
    logic found;
    found      = 1'b0;
    free_first = '0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (!used[i] && !found) begin
        free_first[i] = 1'b1;
        found         = 1'b1;
      end
    end
  end

  assign o_free_valid = (free_first != '0);
  assign o_free_slot = encode(free_first);
  assign o_new_follow = (new_match != '0);
  assign alloc_mask = i_alloc_valid ? free_first : '0;

  // Replay candidate
  assign replay_pick = pick_first(ready, older_r);
  assign o_replay_valid = (ready != '0);
  assign o_replay_slot = encode(replay_pick);
  assign o_replay_kind = kind_r[o_replay_slot];
  assign o_replay_req = req_r[o_replay_slot];
  assign o_replay_maint_way = maint_way_r[o_replay_slot];
  assign o_replay_by_way = by_way_r[o_replay_slot];
  assign o_replay_holder = token_r[o_replay_slot];
  assign o_replay_way       = token_r[o_replay_slot].way ||
      (wclass_r[o_replay_slot] == WAIT_WAY && !by_way_r[o_replay_slot]);
  assign issue_mask = i_replay_issue ? replay_pick : '0;

  // Outcome being acted on
  hold_t out_token;
  logic out_park;
  logic out_leave;
  logic out_by_way;
  logic keep_end;
  set_t out_set;
  hold_t token_back;
  hold_t pass;
  hold_t hold_any;
  way_t out_way;
  way_t out_keep_way;
  way_mask_t out_mask_now;
  logic took_other;
  logic keeps_way;
  logic flight_release;
  logic rewoken_holder;

  assign out_mask     = out_valid_r ? slot_mask_t'(1) << out_r.slot : '0;
  assign out_token    = out_valid_r ? token_r[out_r.slot] : '0;
  assign out_park     = out_valid_r && out_r.park;
  assign out_leave    = out_valid_r && !out_r.park;
  assign leave_mask   = out_leave ? out_mask : '0;
  assign out_set      = line_set(key_r[out_r.slot]);
  assign out_by_way   = by_way_r[out_r.slot];
  assign keep_end     = out_leave && out_by_way;
  assign out_way      = token_way_r[out_r.slot];
  assign out_keep_way = maint_way_r[out_r.slot];
  assign out_mask_now = i_way_mask[req_r[out_r.slot].req_class];

  // A holder that took a way other than the one held for it hands the held one on. A write that
  // misses takes its victim and parks for the fill, so this covers parks too.
  assign took_other   = out_token.way && i_victim_valid && i_victim_way != out_way;

  // A way of the outcome's set and mask released during its flight by the table, the miss tracker
  // or a write pass. This cycle's hand-off is left out, because it comes from this cycle's age
  // picks and the hand-off register's enable must not wait for them.
  always_comb begin
    flight_release = 1'b0;
    for (int unsigned d = 0; d < EVENT_DEPTH; d++) begin
      for (int unsigned w = 0; w < WAY_SRC_N; w++) begin
        flight_release = flight_release || (event_r[d].freed[w].valid &&
            event_r[d].freed[w].set == line_set(out_r.line) &&
            out_mask_now[event_r[d].freed[w].way]);
      end
    end
    for (int unsigned w = 0; w < W_HANDOFF; w++) begin
      flight_release = flight_release || (event_now.freed[w].valid &&
          event_now.freed[w].set == line_set(out_r.line) && out_mask_now[event_now.freed[w].way]);
    end
  end

  // A holder that parks for a way again and is woken at once keeps its way and replays with it.
  // It is no parked head then, so a hand-off would find nobody and leave the way free of holds
  // for a cycle, in which a write to a shared line there could open a transaction again.
  assign rewoken_holder = out_park && out_r.wclass == WAIT_WAY && !out_by_way && out_token.way &&
      flight_release && out_mask_now[out_way];

  // A holder that parks again for a table entry keeps its way, since the entry frees without
  // help from the set, and it could otherwise lose the way and the entry in turn for ever
  assign keeps_way    = out_park && (out_r.wclass inside {WAIT_MSHR, WAIT_WB, WAIT_CTAB, WAIT_FULL} ||
                                     rewoken_holder);

  // Every waiter woken for a class holds a token of it, and a holder that does not take the
  // resource passes the token to the next waiter, so a freed resource never sits unclaimed while
  // a waiter sleeps. A holder that parks again for the same table class found every entry taken,
  // so its token is dropped instead. A way token names one way, and every holder that does not
  // take that way passes it on, even when it parks for a way again, because its mask may lack the
  // ways that the next waiter can use. The pipeline keeps one resource of each class back for
  // holders.
  assign token_back = out_r.hold_unused & out_token;
  assign pass.ctab = token_back.ctab && !(out_park && out_r.wclass == WAIT_CTAB);
  assign pass.mshr = token_back.mshr && !(out_park && out_r.wclass == WAIT_MSHR);
  assign pass.wb = token_back.wb && !(out_park && out_r.wclass == WAIT_WB);
  assign pass.way = (token_back.way && !keeps_way) || took_other;
  assign pass.full = token_back.full && !(out_park && out_r.wclass == WAIT_FULL);

  always_comb begin
    hold_any = '0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      hold_any = hold_any | token_r[i];
    end
  end

  // Table entry wake-up
  logic       [TABLE_N-1:0] table_event;
  logic       [TABLE_N-1:0] table_pass;
  logic       [TABLE_N-1:0] table_drop;
  slot_mask_t [TABLE_N-1:0] table_mask;
  slot_mask_t [TABLE_N-1:0] table_first;
  slot_mask_t [TABLE_N-1:0] table_second;
  slot_mask_t [TABLE_N-1:0] table_wake;

  assign table_event[T_CTAB] = i_ctab_free_valid;
  assign table_event[T_MSHR] = i_mshr_free_valid;
  assign table_event[T_WB]   = i_wb_free;
  assign table_event[T_FULL] = i_ctab_free_full;
  assign table_pass[T_CTAB]  = pass.ctab;
  assign table_pass[T_MSHR]  = pass.mshr;
  assign table_pass[T_WB]    = pass.wb;
  assign table_pass[T_FULL]  = pass.full;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      table_mask[T_CTAB][i] = parked_head[i] && wclass_r[i] == WAIT_CTAB;
      table_mask[T_MSHR][i] = parked_head[i] && wclass_r[i] == WAIT_MSHR;
      table_mask[T_WB][i]   = parked_head[i] && wclass_r[i] == WAIT_WB;
      table_mask[T_FULL][i] = parked_head[i] && wclass_r[i] == WAIT_FULL;
    end
  end

  // A free and a pass-on of one class in one cycle wake the two oldest waiters
  for (genvar t = 0; t < TABLE_N; t++) begin : g_table
    assign table_first[t] = pick_first(table_mask[t], older_r);
    assign table_second[t] = pick_second(table_mask[t], older_r);
    assign table_wake[t]   = ((table_event[t] || table_pass[t]) ? table_first[t] : '0)
                           | ((table_event[t] && table_pass[t]) ? table_second[t] : '0);
    assign table_drop[t] = table_pass[t] && (table_mask[t] == '0);
  end

  // Way wake-up
  //
  // The coherence table drops a way lock from the cycle after it frees the entry, so P1 sees the
  // way free a cycle later and P2 can take it a cycle after that. A way freed by the table
  // therefore wakes its waiter, and counts as a way event for parkers, one cycle after the free,
  // which still raises the hold before that P2. This keeps the table's retirement pick out of
  // the way wake-up and the hold set.
  //
  // The miss tracker's free counts a cycle late too. It is reported as the fill enters P1 and the
  // way stays locked until the fill leaves P3, so an operation entering P0 right after the report
  // would otherwise park on the lock without seeing its release. Both frees pass through one delay
  // stage, indexed by their way source.
  localparam int unsigned DELAYED_N = 2;

  logic  [DELAYED_N-1:0] delayed_free;
  line_t [DELAYED_N-1:0] delayed_line;
  way_t  [DELAYED_N-1:0] delayed_way;
  logic  [DELAYED_N-1:0] delayed_valid_r;
  set_t  [DELAYED_N-1:0] delayed_set_r;
  way_t  [DELAYED_N-1:0] delayed_way_r;

  assign delayed_free[W_CTAB] = i_ctab_free_valid;
  assign delayed_line[W_CTAB] = i_ctab_free_line;
  assign delayed_way[W_CTAB]  = i_ctab_free_way;
  assign delayed_free[W_MSHR] = i_mshr_free_valid;
  assign delayed_line[W_MSHR] = i_mshr_free_line;
  assign delayed_way[W_MSHR]  = i_mshr_free_way;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delayed_valid_r <= '0;
    end else begin
      delayed_valid_r <= delayed_free;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < DELAYED_N; s++) begin
      if (delayed_free[s]) begin
        delayed_set_r[s] <= line_set(delayed_line[s]);
        delayed_way_r[s] <= delayed_way[s];
      end
    end
  end

  // Hand-off of the outcome of the cycle before. A way token that its holder passes on, or the
  // way of a set-and-way operation that leaves, is registered here and released as a way event
  // one cycle later. The outcome path then stops at this register instead of running through the
  // age picks into the hold set. The way stays reported as kept meanwhile, so no P1 can choose it
  // before its next holder is known.
  logic       handoff_valid_r;
  logic       handoff_keep_r;
  wait_idx_t  handoff_slot_r;
  set_t       handoff_set_r;
  way_t       handoff_way_r;
  way_t       handoff_way;
  slot_mask_t handoff_fit;
  slot_mask_t handoff_fit_r;

  assign handoff_way = keep_end ? out_keep_way : out_way;

  // Slots of the hand-off's set whose class mask holds its way, worked out a cycle ahead. A slot
  // that can be a parked head next cycle keeps its key's set and class, and a mask write then
  // cancels every hold anyway.
  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      handoff_fit[i] = line_set(key_r[i]) == out_set && i_way_mask[req_r[i].req_class][handoff_way];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handoff_valid_r <= 1'b0;
    end else begin
      handoff_valid_r <= pass.way || keep_end;
    end
  end

  always_ff @(posedge i_clk) begin
    handoff_keep_r <= keep_end;
    handoff_slot_r <= out_r.slot;
    handoff_set_r  <= out_set;
    handoff_way_r  <= handoff_way;
    handoff_fit_r  <= handoff_fit;
  end

  // Class mask of every slot, a cycle late. Only a parked head uses it, and a slot is never one in
  // the cycle after its allocation. In the cycle of a mask write it is stale, but that write
  // cancels the holds it would give.
  way_mask_t [WAIT_N-1:0] class_mask_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      class_mask_r[i] <= i_way_mask[req_r[i].req_class];
    end
  end

  // Ways kept for set-and-way operations, from the cycle after allocation until the cycle after
  // the slot is freed, and a way in hand-off on the slot that gave it
  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (handoff_valid_r && handoff_slot_r == wait_idx_t'(i)) begin
        o_kept[i].valid = 1'b1;
        o_kept[i].set   = handoff_set_r;
        o_kept[i].way   = handoff_way_r;
      end else begin
        o_kept[i].valid = used[i] && by_way_r[i];
        o_kept[i].set   = line_set(req_r[i].line);
        o_kept[i].way   = maint_way_r[i];
      end
    end
  end

  logic       [WAY_SRC_N-1:0] way_event;
  set_t       [WAY_SRC_N-1:0] way_set;
  way_t       [WAY_SRC_N-1:0] way_way;
  logic       [WAY_SRC_N-1:0] way_owned;
  slot_mask_t [WAY_SRC_N-1:0] way_candidate;
  slot_mask_t [WAY_SRC_N-1:0] way_mask;
  slot_mask_t [WAY_SRC_N-1:0] way_first;
  slot_mask_t [WAY_SRC_N-1:0] way_second;
  slot_mask_t [WAY_SRC_N-1:0] way_lead;
  slot_mask_t [WAY_SRC_N-1:0] way_give;
  slot_mask_t [WAY_SRC_N-1:0] way_wake;
  logic       [          1:0] way_rank       [WAY_SRC_N];
  slot_mask_t                 way_grant;
  slot_mask_t                 mask_wake;
  slot_mask_t                 handoff_giver;
  slot_mask_t                 handoff_others;
  logic                       way_drop;
  logic                       handoff_free;

  assign way_event[W_CTAB]    = delayed_valid_r[W_CTAB];
  assign way_event[W_MSHR]    = delayed_valid_r[W_MSHR];
  assign way_event[W_WPASS]   = i_wpass_done_valid;
  assign way_event[W_HANDOFF] = handoff_valid_r;
  assign way_set[W_CTAB]      = delayed_set_r[W_CTAB];
  assign way_set[W_MSHR]      = delayed_set_r[W_MSHR];
  assign way_set[W_WPASS]     = i_wpass_done_set;
  assign way_set[W_HANDOFF]   = handoff_set_r;
  assign way_way[W_CTAB]      = delayed_way_r[W_CTAB];
  assign way_way[W_MSHR]      = delayed_way_r[W_MSHR];
  assign way_way[W_WPASS]     = i_wpass_done_way;
  assign way_way[W_HANDOFF]   = handoff_way_r;

  // A released way goes to the oldest head waiter of its set whose class mask holds it. A way
  // that another slot already holds, apart from the slot being acted on, keeps its owner, and a
  // second release of one way in one cycle gives nothing.
  always_comb begin
    for (int unsigned w = 0; w < WAY_SRC_N; w++) begin
      way_owned[w] = 1'b0;
      for (int unsigned v = 0; v < w; v++) begin
        way_owned[w] = way_owned[w] ||
            (way_event[v] && way_set[v] == way_set[w] && way_way[v] == way_way[w]);
      end
      for (int unsigned i = 0; i < WAIT_N; i++) begin
        if (w == W_HANDOFF) begin
          way_candidate[w][i] = parked_head[i] && wclass_r[i] == WAIT_WAY && !by_way_r[i] &&
              handoff_fit_r[i];
        end else begin
          way_candidate[w][i] = parked_head[i] && wclass_r[i] == WAIT_WAY && !by_way_r[i] &&
              line_set(key_r[i]) == way_set[w] && class_mask_r[i][way_way[w]];
        end
        way_owned[w] = way_owned[w] || (token_r[i].way && (!out_mask[i] || keeps_way) && line_set(
                                        key_r[i]) == way_set[w] && token_way_r[i] == way_way[w]);
      end
      way_rank[w] = '0;
      for (int unsigned v = 0; v < w; v++) begin
        if (way_event[v] && way_set[v] == way_set[w] && way_rank[w] != 2'd2) begin
          way_rank[w] = way_rank[w] + 1'b1;
        end
      end
    end
  end

  // A holder that parked for a way again gets its own way back only when no other waiter of the
  // set can use it
  assign handoff_giver  = slot_mask_t'(1) << handoff_slot_r;
  assign handoff_others = way_candidate[W_HANDOFF] & ~handoff_giver;

  always_comb begin
    way_mask = way_candidate;
    if (handoff_others != '0) begin
      way_mask[W_HANDOFF] = handoff_others;
    end
  end

  // Releases in one set skip the waiter the first one took. The second release of a set takes
  // its oldest candidate unless the first took that one, and then its second oldest. Past two we
  // wake every candidate without a hold rather than chain more age picks, so the way is released
  // with every waiter that can use it awake. Set-and-way operations take no way token.
  for (genvar w = 0; w < WAY_SRC_N; w++) begin : g_way
    assign way_first[w]  = pick_first(way_mask[w], older_r);
    assign way_second[w] = pick_second(way_mask[w], older_r);
  end

  always_comb begin
    for (int unsigned w = 0; w < WAY_SRC_N; w++) begin
      way_lead[w] = '0;
      for (int unsigned v = 0; v < w; v++) begin
        if (way_event[v] && !way_owned[v] && way_rank[v] == 2'd0 && way_set[v] == way_set[w]) begin
          way_lead[w] = way_lead[w] | way_first[v];
        end
      end
      if (!way_event[w] || way_owned[w] || way_rank[w] == 2'd2) begin
        way_give[w] = '0;
      end else if (way_rank[w] == 2'd1 && (way_first[w] & way_lead[w]) != '0) begin
        way_give[w] = way_second[w];
      end else begin
        way_give[w] = way_first[w];
      end
      way_wake[w] = (way_event[w] && !way_owned[w] && way_rank[w] == 2'd2) ? way_mask[w]
                                                                          : way_give[w];
    end
  end

  always_comb begin
    way_grant = '0;
    for (int unsigned w = 0; w < WAY_SRC_N; w++) begin
      way_grant = way_grant | way_give[w];
    end
  end

  // A mask write wakes every request waiting for a way, since the new mask may hold ways that
  // are free already and will not be released again
  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      mask_wake[i] = i_way_mask_write && parked_head[i] && wclass_r[i] == WAIT_WAY && !by_way_r[i];
    end
  end

  // A hand-off that no waiter takes frees the way for parkers in flight. That includes a
  // same-set release that left no second candidate, or woke them all, because otherwise a
  // parker whose P1 saw the hold would sleep beside a free way. The end of a keep frees its way
  // in every case.
  assign way_drop = handoff_valid_r && !handoff_keep_r && !way_owned[W_HANDOFF] &&
      (way_mask[W_HANDOFF] == '0 || way_rank[W_HANDOFF] != 2'd0);
  assign handoff_free = way_drop || (handoff_valid_r && handoff_keep_r);

  // A fill into the way of a waiting set-and-way operation wakes it, without a token
  slot_mask_t fill_wake;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      fill_wake[i] = parked_head[i] && wclass_r[i] == WAIT_WAY && by_way_r[i] && i_filled.valid
                  && i_filled.set == line_set(key_r[i]) && i_filled.way == maint_way_r[i];
    end
  end

  // Released line locks wake every waiter keyed to the line; for its own line that is the
  // single oldest slot of the line, because younger ones follow it.
  slot_mask_t line_wake;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      line_wake[i] = parked_head[i] && wclass_r[i] == WAIT_LINE
                  && ((i_ctab_free_valid && key_r[i] == i_ctab_free_line)
                   || (i_mshr_free_valid && key_r[i] == i_mshr_free_line));
    end
  end

  // A follower wakes when its last older slot of the line leaves
  slot_mask_t promote;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      promote[i] = (state_r[i] == SLOT_PARKED) && follow_r[i] && ((pred_r[i] & ~leave_mask) == '0);
    end
  end

  // A hold-class waiter wakes in any cycle in which no slot holds its way of its set and the
  // hand-off register does not carry it. This is a level on registered state, so the park check
  // only looks at the holds of its own cycle.
  slot_mask_t              hold_busy;
  slot_mask_t              hold_wake;
  slot_mask_t              way_token;
  slot_mask_t [WAIT_N-1:0] same_way;
  logic                    out_hold_busy;

  // Pairs of slots whose keys share a set and whose ways agree, worked out once a pair
  always_comb begin
    same_way = '0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      way_token[i] = token_r[i].way;
      for (int unsigned j = i + 1; j < WAIT_N; j++) begin
        same_way[i][j] = line_set(key_r[i]) == line_set(key_r[j]) &&
            token_way_r[i] == token_way_r[j];
        same_way[j][i] = same_way[i][j];
      end
    end
  end

  always_comb begin
    out_hold_busy = handoff_valid_r && handoff_set_r == line_set(out_r.line) &&
        handoff_way_r == out_r.way;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      hold_busy[i] = (handoff_valid_r && handoff_set_r == line_set(key_r[i]) &&
                      handoff_way_r == token_way_r[i]) || (same_way[i] & way_token) != '0;
      out_hold_busy = out_hold_busy || (token_r[i].way && line_set(key_r[i]) ==
                                        line_set(out_r.line) && token_way_r[i] == out_r.way);
      hold_wake[i] = parked_head[i] && wclass_r[i] == WAIT_HOLD && !hold_busy[i];
    end
  end

  // This cycle's events for the history
  always_comb begin
    event_now.ctab_valid = i_ctab_free_valid;
    event_now.ctab_line  = i_ctab_free_line;
    event_now.full_valid = i_ctab_free_full;
    event_now.mshr_valid = i_mshr_free_valid;
    event_now.mshr_line  = i_mshr_free_line;
    event_now.wb_valid   = i_wb_free;
    for (int unsigned w = 0; w < WAY_SRC_N; w++) begin
      event_now.freed[w].valid = way_event[w];
      event_now.freed[w].set   = way_set[w];
      event_now.freed[w].way   = way_way[w];
    end
    event_now.freed[W_HANDOFF].valid = handoff_free;
    event_now.fill                   = i_filled;
    event_now.drop.ctab              = table_drop[T_CTAB];
    event_now.drop.mshr              = table_drop[T_MSHR];
    event_now.drop.wb                = table_drop[T_WB];
    event_now.drop.full              = table_drop[T_FULL];
    event_now.drop.way               = way_drop;
    event_now.mask_write             = i_way_mask_write;
  end

  // Park check against every event since the operation entered P0. A way park that chose with a
  // mask other than its class's current one is woken too, because a mask write came after its
  // P0 and the wake-all of that write may have gone by.
  logic  park_woken;
  logic  stale_mask;
  hold_t claim;

  assign stale_mask = out_park && out_r.wclass == WAIT_WAY && !out_by_way &&
      out_r.mask_used != out_mask_now;

  always_comb begin
    park_woken = event_matches(event_now, out_r.wclass, out_r.line, out_by_way,
                               maint_way_r[out_r.slot], out_mask_now);
    for (int unsigned d = 0; d < EVENT_DEPTH; d++) begin
      park_woken = park_woken || event_matches(event_r[d], out_r.wclass, out_r.line, out_by_way,
                                               maint_way_r[out_r.slot], out_mask_now);
    end
    park_woken = (park_woken || stale_mask || (out_r.wclass == WAIT_HOLD && !out_hold_busy)) &&
        out_park;
  end

  // A parker woken by a way release of its own flight claims that way, the latest one first,
  // unless another slot holds it or an event of this cycle gives it away. Then it replays
  // without a hold. The claim is worked out from the way events alone, so the hold set does not
  // wait for the line compares of the other classes.
  logic park_way_woken;
  set_t claim_set;
  way_t claim_way;
  logic claim_taken;

  always_comb begin
    park_way_woken = 1'b0;
    claim_set      = '0;
    claim_way      = '0;
    for (int d = EVENT_DEPTH - 1; d >= 0; d--) begin
      for (int w = WAY_SRC_N - 1; w >= 0; w--) begin
        if (event_r[d].freed[w].valid && event_r[d].freed[w].set == line_set(
                out_r.line
            ) && out_mask_now[event_r[d].freed[w].way]) begin
          park_way_woken = 1'b1;
          claim_set      = event_r[d].freed[w].set;
          claim_way      = event_r[d].freed[w].way;
        end
      end
    end
    for (int w = WAY_SRC_N - 1; w >= 0; w--) begin
      if (event_now.freed[w].valid && event_now.freed[w].set == line_set(
              out_r.line
          ) && out_mask_now[event_now.freed[w].way]) begin
        park_way_woken = 1'b1;
        claim_set      = event_now.freed[w].set;
        claim_way      = event_now.freed[w].way;
      end
    end
  end

  always_comb begin
    claim_taken = 1'b0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      claim_taken = claim_taken || (token_r[i].way && (!out_mask[i] || keeps_way) &&
                                    line_set(key_r[i]) == claim_set && token_way_r[i] == claim_way);
    end
    for (int unsigned w = 0; w < WAY_SRC_N; w++) begin
      claim_taken = claim_taken || (way_give[w] != '0 && way_set[w] == claim_set &&
                                    way_way[w] == claim_way);
    end
    claim_taken = claim_taken || (pass.way && out_set == claim_set && out_way == claim_way);
  end

  assign claim.ctab = park_woken && out_r.wclass == WAIT_CTAB;
  assign claim.mshr = park_woken && out_r.wclass == WAIT_MSHR;
  assign claim.wb = park_woken && out_r.wclass == WAIT_WB;
  assign claim.way  = out_park && out_r.wclass == WAIT_WAY && !out_by_way && park_way_woken &&
      !claim_taken && !rewoken_holder;
  assign claim.full = park_woken && out_r.wclass == WAIT_FULL;

  // Next slot state
  slot_mask_t wake;

  always_comb begin
    wake = line_wake | promote | fill_wake | mask_wake | hold_wake;
    for (int unsigned t = 0; t < TABLE_N; t++) begin
      wake = wake | table_wake[t];
    end
    for (int unsigned w = 0; w < WAY_SRC_N; w++) begin
      wake = wake | way_wake[w];
    end
  end

  always_comb begin
    state_nxt      = state_r;
    follow_nxt     = follow_r;
    ordered_nxt    = ordered_r;
    line_keyed_nxt = line_keyed_r;
    wclass_nxt     = wclass_r;
    key_nxt        = key_r;
    token_nxt      = token_r;
    token_way_nxt  = token_way_r;
    older_nxt      = older_r;
    pred_nxt       = pred_r;

    for (int unsigned i = 0; i < WAIT_N; i++) begin
      // Woken waiters
      if (state_r[i] == SLOT_PARKED && wake[i]) begin
        state_nxt[i]  = SLOT_READY;
        follow_nxt[i] = 1'b0;
      end

      // Replay enters P0
      if (issue_mask[i]) begin
        state_nxt[i] = SLOT_FLIGHT;
      end

      // Registered P2 outcome
      if (out_mask[i]) begin
        token_nxt[i]     = '0;
        token_nxt[i].way = out_token.way && keeps_way;
        if (out_r.park) begin
          state_nxt[i]      = park_woken ? SLOT_READY : SLOT_PARKED;
          wclass_nxt[i]     = out_r.wclass;
          key_nxt[i]        = out_r.line;
          line_keyed_nxt[i] = by_way_r[i] && out_r.wclass == WAIT_LINE;
          if (out_r.wclass == WAIT_HOLD) begin
            token_way_nxt[i] = out_r.way;
          end
        end else begin
          state_nxt[i] = SLOT_FREE;
        end
      end

      // Tokens granted this cycle
      if (state_r[i] == SLOT_PARKED) begin
        token_nxt[i].ctab = table_wake[T_CTAB][i];
        token_nxt[i].mshr = table_wake[T_MSHR][i];
        token_nxt[i].wb   = table_wake[T_WB][i];
        token_nxt[i].full = table_wake[T_FULL][i];
        token_nxt[i].way  = token_r[i].way || way_grant[i];
        for (int unsigned w = 0; w < WAY_SRC_N; w++) begin
          if (way_give[w][i]) begin
            token_way_nxt[i] = way_way[w];
          end
        end
      end
      if (out_mask[i] && park_woken) begin
        token_nxt[i]     = claim;
        token_nxt[i].way = claim.way || (out_token.way && keeps_way);
        if (claim.way) begin
          token_way_nxt[i] = claim_way;
        end
      end

      // A mask write cancels every way hold
      if (i_way_mask_write) begin
        token_nxt[i].way = 1'b0;
      end

      // Leaving slots drop out of every follower chain
      pred_nxt[i] = pred_nxt[i] & ~leave_mask;

      // New slot is the youngest of all and follows the older slots of its line
      if (alloc_mask[i]) begin
        state_nxt[i]      = i_alloc_park ? SLOT_PARKED : SLOT_FLIGHT;
        follow_nxt[i]     = i_alloc_park;
        ordered_nxt[i]    = i_alloc_ordered;
        line_keyed_nxt[i] = 1'b0;
        wclass_nxt[i]     = WAIT_LINE;
        key_nxt[i]        = i_alloc_req.line;
        token_nxt[i]      = '0;
        older_nxt[i]      = used;
        pred_nxt[i]       = i_alloc_park ? new_match : '0;
      end
      for (int unsigned j = 0; j < WAIT_N; j++) begin
        if (alloc_mask[j]) begin
          older_nxt[i][j] = 1'b0;
          pred_nxt[i][j]  = 1'b0;
        end
      end
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned i = 0; i < WAIT_N; i++) begin
        state_r[i]  <= SLOT_FREE;
        wclass_r[i] <= WAIT_LINE;
      end
      follow_r     <= '0;
      ordered_r    <= '0;
      line_keyed_r <= '0;
      key_r        <= '0;
      token_r      <= '0;
      token_way_r  <= '0;
      older_r      <= '0;
      pred_r       <= '0;
      out_valid_r  <= 1'b0;
      out_r        <= '0;
      event_r      <= '0;
    end else begin
      state_r      <= state_nxt;
      follow_r     <= follow_nxt;
      ordered_r    <= ordered_nxt;
      line_keyed_r <= line_keyed_nxt;
      wclass_r     <= wclass_nxt;
      key_r        <= key_nxt;
      token_r      <= token_nxt;
      token_way_r  <= token_way_nxt;
      older_r      <= older_nxt;
      pred_r       <= pred_nxt;
      out_valid_r  <= i_p2_valid;
      out_r        <= i_p2;
      event_r[0]   <= event_now;
      for (int unsigned d = 1; d < EVENT_DEPTH; d++) begin
        event_r[d] <= event_r[d-1];
      end
    end
  end

  // Payload is written only into a free slot
  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (alloc_mask[i]) begin
        kind_r[i]      <= i_alloc_kind;
        req_r[i]       <= i_alloc_req;
        maint_way_r[i] <= i_alloc_maint_way;
        by_way_r[i]    <= i_alloc_by_way;
      end
    end
  end

  assign o_hold = hold_any;

  // Way holds by slot, and the way in hand-off
  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      o_held[i].valid = token_r[i].way;
      o_held[i].set   = line_set(key_r[i]);
      o_held[i].way   = token_way_r[i];
    end
  end

  assign o_handoff.valid = handoff_valid_r;
  assign o_handoff.set   = handoff_set_r;
  assign o_handoff.way   = handoff_way_r;

`ifndef SYNTHESIS
  // Checks only
  localparam hold_t kept_token = '{way: 1'b1, default: 1'b0};
  logic [WAIT_N-1:0] token_misplaced;
  logic [WAIT_N-1:0] head_with_pred;
  logic [WAIT_N-1:0] way_token_by_way;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      token_misplaced[i] = (token_r[i] != '0)
                        && !(state_r[i] == SLOT_READY || state_r[i] == SLOT_FLIGHT)
                        && !(state_r[i] == SLOT_PARKED && token_r[i] == kept_token
                          && wclass_r[i] inside {WAIT_MSHR, WAIT_WB, WAIT_CTAB, WAIT_FULL});
      head_with_pred[i]  = (state_r[i] == SLOT_READY || state_r[i] == SLOT_FLIGHT
                         || (state_r[i] == SLOT_PARKED && !follow_r[i]))
                        && (pred_r[i] != '0);
      way_token_by_way[i] = token_r[i].way && by_way_r[i] && state_r[i] != SLOT_FREE;
    end
  end

  a_alloc_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> o_free_valid)
  else $error("fel_ingress_wait: allocation without a free slot");

  a_alloc_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid && i_alloc_park |-> i_alloc_ordered && o_new_follow)
  else $error("fel_ingress_wait: direct park without an older slot of the line");

  a_outcome_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_r |-> state_r[out_r.slot] == SLOT_FLIGHT)
  else $error("fel_ingress_wait: P2 outcome for a slot that is not in flight");

  a_outcome_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p2_valid && i_p2.park
    |-> i_p2.wclass inside {WAIT_LINE, WAIT_MSHR, WAIT_WB, WAIT_CTAB, WAIT_WAY, WAIT_FULL,
                            WAIT_HOLD})
  else $error("fel_ingress_wait: park with an unknown class");

  a_alloc_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> state_r[o_free_slot] == SLOT_FREE)
  else $error("fel_ingress_wait: slot allocated twice");

  a_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_issue |-> o_replay_valid)
  else $error("fel_ingress_wait: replay issued with no woken waiter");

  a_token_placement :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_misplaced == '0)
  else $error("fel_ingress_wait: a token on a slot that is neither woken, in flight nor kept");

  a_only_heads_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_with_pred == '0)
  else $error("fel_ingress_wait: a slot with an older slot of its line left the follower chain");

  a_by_way_no_way_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) way_token_by_way == '0)
  else $error("fel_ingress_wait: a set-and-way operation holds a way token");

  // The coherence table's and the miss tracker's way events are their frees of the cycle before
  a_delayed_way_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delayed_valid_r == ($past(
      i_rst_n
  ) ? $past(
      delayed_free
  ) : '0))
  else $error("fel_ingress_wait: delayed way event apart from the free of the cycle before");

  // A mask write may have cancelled the way hold of an operation in flight
  hold_t unused_unowned;
  logic  mask_write_seen;

  always_comb begin
    mask_write_seen = 1'b0;
    for (int unsigned d = 0; d < EVENT_DEPTH; d++) begin
      mask_write_seen = mask_write_seen || event_r[d].mask_write;
    end
    unused_unowned = out_r.hold_unused & ~token_r[out_r.slot];
    unused_unowned.way = unused_unowned.way && !mask_write_seen;
  end

  a_hold_unused_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> unused_unowned == '0)
  else $error("fel_ingress_wait: hold reported unused by a slot that did not hold it");

  // Way holds: one owner a way, in the owner's class mask
  logic hold_owner_ok;
  logic hold_mask_ok;

  always_comb begin
    hold_owner_ok = 1'b1;
    hold_mask_ok  = 1'b1;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (token_r[i].way) begin
        hold_mask_ok = hold_mask_ok && i_way_mask[req_r[i].req_class][token_way_r[i]];
        for (int unsigned j = i + 1; j < WAIT_N; j++) begin
          hold_owner_ok = hold_owner_ok && !(token_r[j].way && line_set(key_r[j]) == line_set(
                                             key_r[i]) && token_way_r[j] == token_way_r[i]);
        end
      end
    end
  end

  a_hold_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_owner_ok)
  else $error("fel_ingress_wait: one way held for two waiters");

  a_hold_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_way_mask_write |-> hold_mask_ok)
  else $error("fel_ingress_wait: way held for a waiter whose mask lacks it");

  // A way token and a set-and-way keep never end in one outcome, so one hand-off register is enough
  a_handoff_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pass.way && keep_end))
  else $error("fel_ingress_wait: a way handed on and a keep ended by one outcome");

  // The hand-off's fit and the class masks worked out a cycle ahead hold for every parked head
  logic [WAIT_N-1:0] fit_stale;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      fit_stale[i] = parked_head[i] && !by_way_r[i] &&
          (class_mask_r[i] != i_way_mask[req_r[i].req_class] ||
           (handoff_valid_r && handoff_fit_r[i] != (line_set(key_r[i]) == handoff_set_r &&
          i_way_mask[req_r[i].req_class][handoff_way_r])));
    end
  end

  a_early_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_way_mask_write |-> fit_stale == '0)
  else $error("fel_ingress_wait: class mask or hand-off fit worked out early went stale");

  a_victim_of_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_victim_valid |-> out_valid_r)
  else $error("fel_ingress_wait: victim taken in P3 by no slotted operation");

  // Hold-class waiters own no token, and are awake one cycle after the held and hand-off outputs
  // show their way free, or after a park record that finds it free
  function automatic logic way_busy(set_way_t [WAIT_N-1:0] held, set_way_t handoff, set_t set,
                                    way_t way);
    logic busy;
    busy = handoff.valid && handoff.set == set && handoff.way == way;
    for (int unsigned k = 0; k < WAIT_N; k++) begin
      busy = busy || (held[k].valid && held[k].set == set && held[k].way == way);
    end
    return busy;
  endfunction

  logic [WAIT_N-1:0] hold_with_token;
  logic [WAIT_N-1:0] hold_free;
  logic [WAIT_N-1:0] hold_free_r;
  logic [WAIT_N-1:0] asleep;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      hold_with_token[i] = state_r[i] != SLOT_FREE && wclass_r[i] == WAIT_HOLD && token_r[i] != '0;
      hold_free[i] = state_r[i] == SLOT_PARKED && !follow_r[i] && wclass_r[i] == WAIT_HOLD &&
          !way_busy(o_held, o_handoff, line_set(key_r[i]), token_way_r[i]);
      asleep[i] = state_r[i] == SLOT_PARKED;
    end
    if (out_park && out_r.wclass == WAIT_HOLD) begin
      hold_free[out_r.slot] = !way_busy(o_held, o_handoff, line_set(out_r.line), out_r.way);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_free_r <= '0;
    end else begin
      hold_free_r <= hold_free;
    end
  end

  a_hold_no_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_with_token == '0)
  else $error("fel_ingress_wait: a hold-class waiter owns a token");

  a_hold_level_wake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hold_free_r & asleep) == '0)
  else $error("fel_ingress_wait: a hold-class waiter asleep a cycle after its way was free");

  // Invariants of the induction proof
  logic age_order_ok;

  always_comb begin
    age_order_ok = 1'b1;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      age_order_ok = age_order_ok && !older_r[i][i];
      for (int unsigned j = 0; j < WAIT_N; j++) begin
        if (i != j && used[i] && used[j]) begin
          age_order_ok = age_order_ok && (older_r[i][j] != older_r[j][i]);
          for (int unsigned k = 0; k < WAIT_N; k++) begin
            if (used[k] && older_r[i][j] && older_r[j][k]) begin
              age_order_ok = age_order_ok && older_r[i][k];
            end
          end
        end
      end
      if (pred_r[i] != '0) begin
        age_order_ok = age_order_ok && (pred_r[i] & ~(older_r[i] & used)) == '0;
      end
    end
  end

  a_age_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) age_order_ok)
  else $error("fel_ingress_wait: age order broken, or a follower behind a younger slot");
`endif

endmodule
