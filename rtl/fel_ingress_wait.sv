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
  // The coherence table, the miss tracker, write passes and the hand-off register release ways
  localparam int unsigned WAY_SRC_N = 4;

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
    logic [WAY_SRC_N-1:0]     freed_kept;
    hold_t                    drop;
    logic                     mask_write;
  } wake_event_t;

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
  // Tokens, and the way of a slot's way token or the way a hold-class waiter waits on
  hold_t       [WAIT_N-1:0] token;
  way_t        [WAIT_N-1:0] token_way;
  // A slot is neither older than nor a predecessor of itself, so both diagonals stay zero
  wait_mask_t  [WAIT_N-1:0] older_r;
  wait_mask_t  [WAIT_N-1:0] older_nxt;
  wait_mask_t  [WAIT_N-1:0] pred_r;
  wait_mask_t  [WAIT_N-1:0] pred_nxt;

  // Slot payload
  op_kind_e    [WAIT_N-1:0] kind_r;
  req_t        [WAIT_N-1:0] req_r;
  way_t        [WAIT_N-1:0] maint_way_r;
  logic        [WAIT_N-1:0] by_way_r;

  function automatic wait_idx_t encode(wait_mask_t onehot);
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

  // Registered P2 outcome and event history. The outcome's slot is also kept one-hot, so that
  // its fields are read without a decode of the slot on the way to the token update.
  logic                          out_valid_r;
  p2_outcome_t                   out_r;
  wait_mask_t                    out_sel_r;
  wake_event_t [EVENT_DEPTH-1:0] event_r;
  wake_event_t                   event_now;

  // Slot masks
  wait_mask_t                    used;
  wait_mask_t                    ready;
  wait_mask_t                    parked_head;
  wait_mask_t                    leave_mask;
  wait_mask_t                    out_mask;
  wait_mask_t                    alloc_mask;
  wait_mask_t                    issue_mask;
  wait_mask_t                    new_match;
  wait_mask_t                    same_chain;
  wait_mask_t                    free_first;
  wait_mask_t                    replay_pick;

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
  assign o_free_slot  = encode(free_first);
  assign o_new_follow = (new_match != '0);
  assign alloc_mask   = i_alloc_valid ? free_first : '0;

  // Replay candidate. A woken set-and-way operation goes ahead of woken requests, because a
  // request's replay can renew the write-pass window of its set that the operation waits out at
  // P0. The order goes into a copy of the age matrix that only this pick reads, which keeps it off
  // the ready path. Table wake-ups and way hand-offs keep true age.
  wait_mask_t [WAIT_N-1:0] replay_older;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      replay_older[i] = by_way_r[i] ? (older_r[i] & by_way_r) : (older_r[i] | by_way_r);
    end
  end

  assign replay_pick = pick_first(ready, replay_older);
  assign o_replay_valid = (ready != '0);
  assign o_replay_slot = encode(replay_pick);
  assign issue_mask = i_replay_issue ? replay_pick : '0;

  // Fields of the candidate, read through its one-hot pick
  logic [$bits(op_kind_e)-1:0] replay_kind;

  assign o_replay_kind = op_kind_e'(replay_kind);

  always_comb begin
    replay_kind        = '0;
    o_replay_req       = '0;
    o_replay_maint_way = '0;
    o_replay_by_way    = 1'b0;
    o_replay_holder    = '0;
    o_replay_way       = 1'b0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      replay_kind = replay_kind |
          ($bits(op_kind_e)'(kind_r[i]) & {$bits(op_kind_e) {replay_pick[i]}});
      o_replay_req = o_replay_req | (req_r[i] & req_t'({$bits(req_t) {replay_pick[i]}}));
      o_replay_maint_way = o_replay_maint_way | (maint_way_r[i] & {$bits(way_t) {replay_pick[i]}});
      o_replay_by_way = o_replay_by_way | (by_way_r[i] && replay_pick[i]);
      o_replay_holder = o_replay_holder | (token[i] & hold_t'({$bits(hold_t) {replay_pick[i]}}));
      o_replay_way = o_replay_way | (replay_pick[i] && (token[i].way ||
          (wclass_r[i] == WAIT_WAY && !by_way_r[i])));
    end
  end

  // Outcome being acted on
  logic out_park;
  logic out_leave;
  logic out_by_way;
  logic keep_end;
  set_t out_set;
  way_t out_keep_way;
  way_mask_t out_mask_now;
  logic park_woken;
  hold_t claim;
  line_t out_key;
  req_class_t out_class;

  // Fields of the outcome's slot
  always_comb begin
    out_key      = '0;
    out_by_way   = 1'b0;
    out_keep_way = '0;
    out_class    = '0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      out_key      = out_key | (key_r[i] & {$bits(line_t) {out_sel_r[i]}});
      out_by_way   = out_by_way | (by_way_r[i] && out_sel_r[i]);
      out_keep_way = out_keep_way | (maint_way_r[i] & {$bits(way_t) {out_sel_r[i]}});
      out_class    = out_class | (req_r[i].req_class & {$bits(req_class_t) {out_sel_r[i]}});
    end
  end

  assign out_mask     = out_sel_r;
  assign out_park     = out_valid_r && out_r.park;
  assign out_leave    = out_valid_r && !out_r.park;
  assign leave_mask   = out_leave ? out_mask : '0;
  assign out_set      = line_set(out_key);
  assign keep_end     = out_leave && out_by_way;
  assign out_mask_now = i_way_mask[out_class];

  // Every waiter woken for a class holds a token of it, and a holder that does not take the
  // resource passes the token to the next waiter, so a freed resource never sits unclaimed while
  // a waiter sleeps. The pipeline keeps one resource of each class back for holders.
  wait_mask_t                                  parked;
  way_mask_t  [     WAIT_N-1:0]                slot_class_mask;
  set_way_t   [EVENT_DEPTH-1:0][WAY_SRC_N-1:0] freed_history;
  set_way_t   [  WAY_SRC_N-1:0]                way_freed;
  logic       [EVENT_DEPTH-1:0][WAY_SRC_N-1:0] freed_kept_history;
  logic       [  WAY_SRC_N-1:0]                way_freed_kept;
  set_way_t   [     WAIT_N-1:0]                keep;
  hold_t                                       hold_drop;
  wait_mask_t                                  resource_wake;
  wait_idx_t                                   handoff_slot;
  logic                                        out_hold_busy;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      parked[i]          = state_r[i] == SLOT_PARKED;
      slot_class_mask[i] = i_way_mask[req_r[i].req_class];
    end
    for (int unsigned d = 0; d < EVENT_DEPTH; d++) begin
      freed_history[d] = event_r[d].freed;
      freed_kept_history[d] = event_r[d].freed_kept;
    end
  end

  fel_wait_hold #(
      .SOURCE_N (WAY_SRC_N),
      .HISTORY_N(EVENT_DEPTH)
  ) u_hold (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_ctab_free_valid   (i_ctab_free_valid),
      .i_ctab_free_line    (i_ctab_free_line),
      .i_ctab_free_way     (i_ctab_free_way),
      .i_mshr_free_valid   (i_mshr_free_valid),
      .i_mshr_free_line    (i_mshr_free_line),
      .i_mshr_free_way     (i_mshr_free_way),
      .i_wpass_done_valid  (i_wpass_done_valid),
      .i_wpass_done_set    (i_wpass_done_set),
      .i_wpass_done_way    (i_wpass_done_way),
      .i_wb_free           (i_wb_free),
      .i_ctab_free_full    (i_ctab_free_full),
      .i_parked            (parked),
      .i_parked_head       (parked_head),
      .i_alloc             (alloc_mask),
      .i_wclass            (wclass_r),
      .i_by_way            (by_way_r),
      .i_key               (key_r),
      .i_class_mask        (slot_class_mask),
      .i_older             (older_r),
      .i_way_mask_write    (i_way_mask_write),
      .i_out_mask          (out_mask),
      .i_out_slot          (out_r.slot),
      .i_out_park          (out_park),
      .i_out_wclass        (out_r.wclass),
      .i_out_line          (out_r.line),
      .i_out_hit_way       (out_r.way),
      .i_out_class_mask    (out_mask_now),
      .i_out_by_way        (out_by_way),
      .i_out_unused        (out_r.hold_unused),
      .i_out_set           (out_set),
      .i_out_keep_way      (out_keep_way),
      .i_keep_end          (keep_end),
      .i_victim_valid      (i_victim_valid),
      .i_victim_way        (i_victim_way),
      .i_park_woken        (park_woken),
      .i_claim             (claim),
      .i_freed_history     (freed_history),
      .i_freed_kept_history(freed_kept_history),
      .i_keep              (keep),
      .o_token             (token),
      .o_token_way         (token_way),
      .o_hold              (o_hold),
      .o_held              (o_held),
      .o_wake              (resource_wake),
      .o_freed             (way_freed),
      .o_freed_kept        (way_freed_kept),
      .o_drop              (hold_drop),
      .o_handoff           (o_handoff),
      .o_handoff_slot      (handoff_slot),
      .o_park_hold_busy    (out_hold_busy),
      .o_way_claim         (claim.way)
  );

  // Ways kept for set-and-way operations, from the cycle after allocation until the cycle after
  // the slot is freed, and a way in hand-off on the slot that gave it
  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      keep[i].valid = used[i] && by_way_r[i];
      keep[i].set   = line_set(req_r[i].line);
      keep[i].way   = maint_way_r[i];
      if (o_handoff.valid && handoff_slot == wait_idx_t'(i)) begin
        o_kept[i].valid = 1'b1;
        o_kept[i].set   = o_handoff.set;
        o_kept[i].way   = o_handoff.way;
      end else begin
        o_kept[i] = keep[i];
      end
    end
  end

  // A fill into the way of a waiting set-and-way operation wakes it, without a token
  wait_mask_t fill_wake;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      fill_wake[i] = parked_head[i] && wclass_r[i] == WAIT_WAY && by_way_r[i] && i_filled.valid
                  && i_filled.set == line_set(key_r[i]) && i_filled.way == maint_way_r[i];
    end
  end

  // Released line locks wake every waiter keyed to the line; for its own line that is the
  // single oldest slot of the line, because younger ones follow it.
  wait_mask_t line_wake;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      line_wake[i] = parked_head[i] && wclass_r[i] == WAIT_LINE
                  && ((i_ctab_free_valid && key_r[i] == i_ctab_free_line)
                   || (i_mshr_free_valid && key_r[i] == i_mshr_free_line));
    end
  end

  // A follower wakes when its last older slot of the line leaves
  wait_mask_t promote;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      promote[i] = (state_r[i] == SLOT_PARKED) && follow_r[i] && ((pred_r[i] & ~leave_mask) == '0);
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
    event_now.freed      = way_freed;
    event_now.freed_kept = way_freed_kept;
    event_now.fill       = i_filled;
    event_now.drop       = hold_drop;
    event_now.mask_write = i_way_mask_write;
  end

  // Park check against every event since the operation entered P0. A way park that chose with a
  // mask other than its class's current one is woken too, because a mask write came after its
  // P0 and the wake-all of that write may have gone by.
  logic stale_mask;

  assign stale_mask = out_park && out_r.wclass == WAIT_WAY && !out_by_way &&
      out_r.mask_used != out_mask_now;

  always_comb begin
    park_woken =
        event_matches(event_now, out_r.wclass, out_r.line, out_by_way, out_keep_way, out_mask_now);
    for (int unsigned d = 0; d < EVENT_DEPTH; d++) begin
      park_woken = park_woken || event_matches(event_r[d], out_r.wclass, out_r.line, out_by_way,
                                               out_keep_way, out_mask_now);
    end
    park_woken = (park_woken || stale_mask || (out_r.wclass == WAIT_HOLD && !out_hold_busy)) &&
        out_park;
  end

  assign claim.ctab = park_woken && out_r.wclass == WAIT_CTAB;
  assign claim.mshr = park_woken && out_r.wclass == WAIT_MSHR;
  assign claim.wb   = park_woken && out_r.wclass == WAIT_WB;
  assign claim.full = park_woken && out_r.wclass == WAIT_FULL;

  // Next slot state
  wait_mask_t wake;

  assign wake = line_wake | promote | fill_wake | resource_wake;

  always_comb begin
    state_nxt      = state_r;
    follow_nxt     = follow_r;
    ordered_nxt    = ordered_r;
    line_keyed_nxt = line_keyed_r;
    wclass_nxt     = wclass_r;
    key_nxt        = key_r;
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
        if (out_r.park) begin
          state_nxt[i]      = park_woken ? SLOT_READY : SLOT_PARKED;
          wclass_nxt[i]     = out_r.wclass;
          key_nxt[i]        = out_r.line;
          line_keyed_nxt[i] = by_way_r[i] && out_r.wclass == WAIT_LINE;
        end else begin
          state_nxt[i] = SLOT_FREE;
        end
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
      older_r      <= '0;
      pred_r       <= '0;
      out_valid_r  <= 1'b0;
      out_r        <= '0;
      out_sel_r    <= '0;
      event_r      <= '0;
    end else begin
      state_r      <= state_nxt;
      follow_r     <= follow_nxt;
      ordered_r    <= ordered_nxt;
      line_keyed_r <= line_keyed_nxt;
      wclass_r     <= wclass_nxt;
      key_r        <= key_nxt;
      older_r      <= older_nxt;
      pred_r       <= pred_nxt;
      out_valid_r  <= i_p2_valid;
      out_r        <= i_p2;
      out_sel_r    <= i_p2_valid ? wait_mask_t'(1) << i_p2.slot : '0;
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

`ifndef SYNTHESIS
  // Checks only
  localparam hold_t kept_token = '{way: 1'b1, default: 1'b0};
  logic [WAIT_N-1:0] token_misplaced;
  logic [WAIT_N-1:0] head_with_pred;
  logic [WAIT_N-1:0] way_token_by_way;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      token_misplaced[i] = (token[i] != '0)
                        && !(state_r[i] == SLOT_READY || state_r[i] == SLOT_FLIGHT)
                        && !(state_r[i] == SLOT_PARKED && token[i] == kept_token
                          && wclass_r[i] inside {WAIT_MSHR, WAIT_WB, WAIT_CTAB, WAIT_FULL});
      head_with_pred[i]  = (state_r[i] == SLOT_READY || state_r[i] == SLOT_FLIGHT
                         || (state_r[i] == SLOT_PARKED && !follow_r[i]))
                        && (pred_r[i] != '0);
      way_token_by_way[i] = token[i].way && by_way_r[i] && state_r[i] != SLOT_FREE;
    end
  end

  a_out_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_sel_r == (out_valid_r ? wait_mask_t'(1) << out_r.slot : '0))
  else $error("fel_ingress_wait: one-hot outcome slot differs from the outcome");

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

  // A woken set-and-way operation is the replay candidate
  a_replay_by_way_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ready & by_way_r) != '0 |-> (replay_pick & by_way_r) != '0)
  else $error("fel_ingress_wait: a woken request picked ahead of a woken set-and-way operation");

  // The slot that gives a way in hand-off keeps no way, so the hand-off and the end of a keep are
  // never judged kept by their own keep
  a_handoff_giver_unkept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_handoff.valid |-> !keep[handoff_slot].valid)
  else $error("fel_ingress_wait: a way in hand-off kept by the slot that gave it");

  a_token_placement :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) token_misplaced == '0)
  else $error("fel_ingress_wait: a token on a slot that is neither woken, in flight nor kept");

  a_only_heads_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_with_pred == '0)
  else $error("fel_ingress_wait: a slot with an older slot of its line left the follower chain");

  a_by_way_no_way_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) way_token_by_way == '0)
  else $error("fel_ingress_wait: a set-and-way operation holds a way token");

  // A mask write may have cancelled the way hold of an operation in flight
  hold_t unused_unowned;
  logic  mask_write_seen;

  always_comb begin
    mask_write_seen = 1'b0;
    for (int unsigned d = 0; d < EVENT_DEPTH; d++) begin
      mask_write_seen = mask_write_seen || event_r[d].mask_write;
    end
    unused_unowned = out_r.hold_unused & ~token[out_r.slot];
    unused_unowned.way = unused_unowned.way && !mask_write_seen;
  end

  a_hold_unused_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> unused_unowned == '0)
  else $error("fel_ingress_wait: hold reported unused by a slot that did not hold it");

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
      hold_with_token[i] = state_r[i] != SLOT_FREE && wclass_r[i] == WAIT_HOLD && token[i] != '0;
      hold_free[i] = state_r[i] == SLOT_PARKED && !follow_r[i] && wclass_r[i] == WAIT_HOLD &&
          !way_busy(o_held, o_handoff, line_set(key_r[i]), token_way[i]);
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
