// Resource holds of the ingress wait buffer
//
// A woken waiter holds a token for the table entry or way it waited on until its outcome, and a
// holder that does not use its token passes it to the next waiter. Every way released by the
// coherence table, the miss tracker, a write pass or the hand-off register goes to the oldest
// parked head of its set whose class mask holds it, and a way passed on is registered in the
// hand-off register and released again a cycle later. Hold-class waiters own no token and wake in
// any cycle in which no slot holds their way.
module fel_wait_hold
  import fel_pkg::*;
  import fel_pipe_pkg::*;
#(
    // The hand-off register is the last release source
    parameter int unsigned SOURCE_N  = 4,
    parameter int unsigned HISTORY_N = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frees of table entries and ways
    input logic  i_ctab_free_valid,
    input line_t i_ctab_free_line,
    input way_t  i_ctab_free_way,
    input logic  i_mshr_free_valid,
    input line_t i_mshr_free_line,
    input way_t  i_mshr_free_way,
    input logic  i_wpass_done_valid,
    input set_t  i_wpass_done_set,
    input way_t  i_wpass_done_way,
    input logic  i_wb_free,
    input logic  i_ctab_free_full,

    // Slots
    input wait_mask_t               i_parked,
    input wait_mask_t               i_parked_head,
    input wait_mask_t               i_alloc,
    input wait_class_e [WAIT_N-1:0] i_wclass,
    input logic        [WAIT_N-1:0] i_by_way,
    input line_t       [WAIT_N-1:0] i_key,
    input way_mask_t   [WAIT_N-1:0] i_class_mask,
    input wait_mask_t  [WAIT_N-1:0] i_older,
    input logic                     i_way_mask_write,

    // Outcome being acted on, the victim it took, and what a parking slot claims
    input wait_mask_t  i_out_mask,
    input wait_idx_t   i_out_slot,
    input logic        i_out_park,
    input wait_class_e i_out_wclass,
    input line_t       i_out_line,
    input way_t        i_out_hit_way,
    input way_mask_t   i_out_class_mask,
    input logic        i_out_by_way,
    input hold_t       i_out_unused,
    input set_t        i_out_set,
    input way_t        i_out_keep_way,
    input logic        i_keep_end,
    input logic        i_victim_valid,
    input way_t        i_victim_way,
    input logic        i_park_woken,
    input hold_t       i_claim,

    // Ways freed in the cycles since the parking operation entered P0, latest first
    input set_way_t [HISTORY_N-1:0][SOURCE_N-1:0] i_freed_history,
    input logic     [HISTORY_N-1:0][SOURCE_N-1:0] i_freed_kept_history,

    // Ways that set-and-way operations keep out of victim choice
    input set_way_t [WAIT_N-1:0] i_keep,

    // Tokens by slot, and every class held
    output hold_t    [WAIT_N-1:0] o_token,
    output way_t     [WAIT_N-1:0] o_token_way,
    output hold_t                 o_hold,
    output set_way_t [WAIT_N-1:0] o_held,

    // Wake-ups, and the resources freed this cycle and dropped by a holder that found no
    // waiter. A hand-off counts as freed only when no waiter takes it.
    output wait_mask_t                o_wake,
    output set_way_t   [SOURCE_N-1:0] o_freed,
    output logic       [SOURCE_N-1:0] o_freed_kept,
    output hold_t                     o_drop,

    // Hand-off register
    output set_way_t  o_handoff,
    output wait_idx_t o_handoff_slot,

    // Whether a hold-class park finds its way held
    output logic o_park_hold_busy,

    // A parking slot claims a way released during its flight
    output logic o_way_claim
);

  localparam int unsigned W_CTAB = 0;
  localparam int unsigned W_MSHR = 1;
  localparam int unsigned W_WPASS = 2;
  localparam int unsigned W_HANDOFF = SOURCE_N - 1;

  // Table classes
  localparam int unsigned TABLE_N = 4;
  localparam int unsigned T_CTAB = 0;
  localparam int unsigned T_MSHR = 1;
  localparam int unsigned T_WB = 2;
  localparam int unsigned T_FULL = 3;

  // Tokens. The way of a hold-class waiter, which has no token, is kept beside them.
  hold_t      [WAIT_N-1:0] token_r;
  hold_t      [WAIT_N-1:0] token_nxt;
  way_t       [WAIT_N-1:0] token_way_r;
  way_t       [WAIT_N-1:0] token_way_nxt;
  wait_mask_t              way_token;
  hold_t                   out_token;
  way_t                    out_way;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      way_token[i] = token_r[i].way;
    end
  end

  // Token of the outcome's slot, through its one-hot mask, which is empty without an outcome
  always_comb begin
    out_token = '0;
    out_way   = '0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      out_token = out_token | (token_r[i] & hold_t'({$bits(hold_t) {i_out_mask[i]}}));
      out_way   = out_way | (token_way_r[i] & {$bits(way_t) {i_out_mask[i]}});
    end
  end

  // Way token of the outcome
  logic claim;
  way_t claim_way;
  logic took_other;
  logic flight_release;
  logic rewoken_holder;
  logic keeps_way;
  logic pass_way;
  set_way_t [SOURCE_N-1:0] freed;

  // A holder that took a way other than the one held for it hands the held one on. A write that
  // misses takes its victim and parks for the fill, so this covers parks too.
  assign took_other = out_token.way && i_victim_valid && i_victim_way != out_way;

  // A freed way of a line's set that a class mask holds. Everything it reads comes in as an
  // argument, so continuous assignments that call it follow every input.
  function automatic logic fits_outcome(set_way_t way_freed, line_t line, way_mask_t class_mask);
    return way_freed.valid && way_freed.set == line_set(line) && class_mask[way_freed.way];
  endfunction

  // A way that a set-and-way operation keeps
  function automatic logic is_kept(set_way_t [WAIT_N-1:0] keep, set_t set, way_t way);
    logic kept;
    kept = 1'b0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      kept = kept || (keep[i].valid && keep[i].set == set && keep[i].way == way);
    end
    return kept;
  endfunction

  // A way of the outcome's set and mask released during its flight by the table, the miss tracker
  // or a write pass. This cycle's hand-off is left out, because it comes from this cycle's age
  // picks and the hand-off register's enable must not wait for them.
  always_comb begin
    flight_release = 1'b0;
    for (int unsigned d = 0; d < HISTORY_N; d++) begin
      for (int unsigned w = 0; w < SOURCE_N; w++) begin
        flight_release = flight_release ||
            fits_outcome(i_freed_history[d][w], i_out_line, i_out_class_mask);
      end
    end
    for (int unsigned w = 0; w < W_HANDOFF; w++) begin
      flight_release = flight_release || fits_outcome(freed[w], i_out_line, i_out_class_mask);
    end
  end

  // A holder that parks for a way again and is woken at once keeps its way and replays with it.
  // It is no parked head then, so a hand-off would find nobody and leave the way free of holds
  // for a cycle, in which a write to a shared line there could open a transaction again.
  // Holder's way kept by a flush operation
  logic out_way_kept;

  assign out_way_kept = is_kept(i_keep, line_set(i_out_line), out_way);
  assign rewoken_holder = i_out_park && i_out_wclass == WAIT_WAY && !i_out_by_way &&
      out_token.way && flight_release && i_out_class_mask[out_way] && !out_way_kept;

  // A holder that parks again for a table entry keeps its way, since the entry frees without
  // help from the set, and it could otherwise lose the way and the entry in turn for ever
  assign keeps_way = i_out_park &&
      (i_out_wclass inside {WAIT_MSHR, WAIT_WB, WAIT_CTAB, WAIT_FULL} || rewoken_holder);

  // A holder that does not take its way passes it on, even when it parks for a way again, because
  // its mask may lack the ways that the next waiter can use
  assign pass_way = (i_out_unused.way && out_token.way && !keeps_way) || took_other;

  // Table entry wake-ups. A holder that parks again for the same table class found every entry
  // taken, so its token is dropped instead of passed on.
  logic       [TABLE_N-1:0] table_pass;
  wait_mask_t [TABLE_N-1:0] table_wake;
  logic       [TABLE_N-1:0] table_drop;

  always_comb begin
    table_pass[T_CTAB] = i_out_unused.ctab && out_token.ctab &&
        !(i_out_park && i_out_wclass == WAIT_CTAB);
    table_pass[T_MSHR] = i_out_unused.mshr && out_token.mshr &&
        !(i_out_park && i_out_wclass == WAIT_MSHR);
    table_pass[T_WB] = i_out_unused.wb && out_token.wb && !(i_out_park && i_out_wclass == WAIT_WB);
    table_pass[T_FULL] = i_out_unused.full && out_token.full &&
        !(i_out_park && i_out_wclass == WAIT_FULL);
  end

  fel_wait_table_wake #(
      .TABLE_N(TABLE_N)
  ) u_table_wake (
      .i_free       ({i_ctab_free_full, i_wb_free, i_mshr_free_valid, i_ctab_free_valid}),
      .i_pass       (table_pass),
      .i_parked_head(i_parked_head),
      .i_wclass     (i_wclass),
      .i_older      (i_older),
      .o_wake       (table_wake),
      .o_drop       (table_drop)
  );

  // Delayed frees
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
  wait_mask_t handoff_fit;
  wait_mask_t handoff_fit_r;

  assign handoff_way = i_keep_end ? i_out_keep_way : out_way;

  // Slots of the hand-off's set whose class mask holds its way, worked out a cycle ahead. A slot
  // that can be a parked head next cycle keeps its key's set and class, and a mask write then
  // cancels every hold anyway.
  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      handoff_fit[i] = line_set(i_key[i]) == i_out_set && i_class_mask[i][handoff_way];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handoff_valid_r <= 1'b0;
    end else begin
      handoff_valid_r <= pass_way || i_keep_end;
    end
  end

  always_ff @(posedge i_clk) begin
    handoff_keep_r <= i_keep_end;
    handoff_slot_r <= i_out_slot;
    handoff_set_r  <= i_out_set;
    handoff_way_r  <= handoff_way;
    handoff_fit_r  <= handoff_fit;
  end

  assign o_handoff.valid = handoff_valid_r;
  assign o_handoff.set   = handoff_set_r;
  assign o_handoff.way   = handoff_way_r;
  assign o_handoff_slot  = handoff_slot_r;

  // Class mask of every slot, a cycle late. Only a parked head uses it, and a slot is never one in
  // the cycle after its allocation. In the cycle of a mask write it is stale, but that write
  // cancels the holds it would give.
  way_mask_t [WAIT_N-1:0] class_mask_r;

  always_ff @(posedge i_clk) begin
    class_mask_r <= i_class_mask;
  end

  // Release sources
  logic       [SOURCE_N-1:0] way_event;
  set_t       [SOURCE_N-1:0] way_set;
  way_t       [SOURCE_N-1:0] way_way;
  logic       [SOURCE_N-1:0] way_owned;
  logic       [SOURCE_N-1:0] way_kept;
  wait_mask_t [SOURCE_N-1:0] way_candidate;
  wait_mask_t [SOURCE_N-1:0] way_mask;
  wait_mask_t [SOURCE_N-1:0] way_first;
  wait_mask_t [SOURCE_N-1:0] way_second;
  wait_mask_t [SOURCE_N-1:0] way_lead;
  wait_mask_t [SOURCE_N-1:0] way_give;
  wait_mask_t [SOURCE_N-1:0] way_wake;
  logic       [         1:0] way_rank       [SOURCE_N];
  wait_mask_t                way_grant;
  wait_mask_t                mask_wake;
  wait_mask_t                handoff_giver;
  wait_mask_t                handoff_others;
  wait_mask_t                giver_wake;
  logic                      way_drop;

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
    for (int unsigned w = 0; w < SOURCE_N; w++) begin
      way_kept[w]  = is_kept(i_keep, way_set[w], way_way[w]);
      way_owned[w] = way_kept[w];
      for (int unsigned v = 0; v < w; v++) begin
        way_owned[w] = way_owned[w] ||
            (way_event[v] && way_set[v] == way_set[w] && way_way[v] == way_way[w]);
      end
      for (int unsigned i = 0; i < WAIT_N; i++) begin
        if (w == W_HANDOFF) begin
          way_candidate[w][i] = i_parked_head[i] && i_wclass[i] == WAIT_WAY && !i_by_way[i] &&
              handoff_fit_r[i];
        end else begin
          way_candidate[w][i] = i_parked_head[i] && i_wclass[i] == WAIT_WAY && !i_by_way[i] &&
              line_set(i_key[i]) == way_set[w] && class_mask_r[i][way_way[w]];
        end
        way_owned[w] = way_owned[w] || (way_token[i] && (!i_out_mask[i] || keeps_way) && line_set(
                                        i_key[i]) == way_set[w] && token_way_r[i] == way_way[w]);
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
  assign handoff_giver  = wait_mask_t'(1) << handoff_slot_r;
  assign handoff_others = way_candidate[W_HANDOFF] & ~handoff_giver;

  always_comb begin
    way_mask = way_candidate;
    if (handoff_others != '0) begin
      way_mask[W_HANDOFF] = handoff_others;
    end
  end

  // A giver skipped beside another release of its set wakes without a hold. The earlier release
  // may have taken the only other waiter, and then the age picks leave the way unheld while the
  // giver sleeps. We do not look at those picks here, for timing, so the giver sometimes replays
  // for nothing.
  assign giver_wake = (handoff_valid_r && !handoff_keep_r && !way_owned[W_HANDOFF] &&
                       way_rank[W_HANDOFF] != 2'd0 && handoff_others != '0) ?
      way_candidate[W_HANDOFF] & handoff_giver : '0;

  // Releases in one set skip the waiter the first one took. The second release of a set takes
  // its oldest candidate unless the first took that one, and then its second oldest. Past two we
  // wake every candidate without a hold rather than chain more age picks, so the way is released
  // with every waiter that can use it awake. Set-and-way operations take no way token.
  for (genvar w = 0; w < SOURCE_N; w++) begin : g_way
    assign way_first[w]  = pick_first(way_mask[w], i_older);
    assign way_second[w] = pick_second(way_mask[w], i_older);
  end

  always_comb begin
    for (int unsigned w = 0; w < SOURCE_N; w++) begin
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
    for (int unsigned w = 0; w < SOURCE_N; w++) begin
      way_grant = way_grant | way_give[w];
    end
  end

  // A mask write wakes every request waiting for a way, since the new mask may hold ways that
  // are free already and will not be released again
  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      mask_wake[i] = i_way_mask_write && i_parked_head[i] && i_wclass[i] == WAIT_WAY &&
          !i_by_way[i];
    end
  end

  // A hand-off that no waiter takes frees the way for parkers in flight. That includes a
  // same-set release that left no second candidate, or woke them all, because otherwise a
  // parker whose P1 saw the hold would sleep beside a free way. The end of a keep frees its way
  // in every case.
  logic handoff_free;

  assign way_drop = handoff_valid_r && !handoff_keep_r && !way_owned[W_HANDOFF] &&
      (way_mask[W_HANDOFF] == '0 || way_rank[W_HANDOFF] != 2'd0);
  assign handoff_free = way_drop || (handoff_valid_r && handoff_keep_r);

  always_comb begin
    for (int unsigned w = 0; w < SOURCE_N; w++) begin
      freed[w].valid = way_event[w];
      freed[w].set   = way_set[w];
      freed[w].way   = way_way[w];
    end
    freed[W_HANDOFF].valid = handoff_free;
  end

  assign o_freed = freed;
  assign o_freed_kept = way_kept;

  // A hold-class waiter wakes in any cycle in which no slot holds its way of its set and the
  // hand-off register does not carry it. This is a level on registered state, so the park check
  // only looks at the holds of its own cycle.
  wait_mask_t              hold_busy;
  wait_mask_t              hold_wake;
  wait_mask_t [WAIT_N-1:0] same_way;

  // Pairs of slots whose keys share a set and whose ways agree, worked out once a pair
  always_comb begin
    same_way = '0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      for (int unsigned j = i + 1; j < WAIT_N; j++) begin
        same_way[i][j] = line_set(i_key[i]) == line_set(i_key[j]) &&
            token_way_r[i] == token_way_r[j];
        same_way[j][i] = same_way[i][j];
      end
    end
  end

  always_comb begin
    o_park_hold_busy = handoff_valid_r && handoff_set_r == line_set(i_out_line) &&
        handoff_way_r == i_out_hit_way;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      hold_busy[i] = (handoff_valid_r && handoff_set_r == line_set(i_key[i]) &&
                      handoff_way_r == token_way_r[i]) || (same_way[i] & way_token) != '0;
      o_park_hold_busy = o_park_hold_busy || (way_token[i] && line_set(i_key[i]) == line_set(
                                              i_out_line) && token_way_r[i] == i_out_hit_way);
      hold_wake[i] = i_parked_head[i] && i_wclass[i] == WAIT_HOLD && !hold_busy[i];
    end
  end

  // A parker woken by a way release of its own flight claims that way, the latest one first,
  // unless another slot holds it or an event of this cycle gives it away. Then it replays
  // without a hold. The claim is worked out from the way events alone, so the hold set does not
  // wait for the line compares of the other classes.
  logic claim_found;
  set_t claim_set;
  logic claim_taken;

  always_comb begin
    claim_found = 1'b0;
    claim_set   = '0;
    claim_way   = '0;
    for (int d = HISTORY_N - 1; d >= 0; d--) begin
      for (int w = SOURCE_N - 1; w >= 0; w--) begin
        if (fits_outcome(
                i_freed_history[d][w], i_out_line, i_out_class_mask
            ) && !i_freed_kept_history[d][w]) begin
          claim_found = 1'b1;
          claim_set   = i_freed_history[d][w].set;
          claim_way   = i_freed_history[d][w].way;
        end
      end
    end
    for (int w = SOURCE_N - 1; w >= 0; w--) begin
      if (fits_outcome(freed[w], i_out_line, i_out_class_mask) && !way_kept[w]) begin
        claim_found = 1'b1;
        claim_set   = freed[w].set;
        claim_way   = freed[w].way;
      end
    end
  end

  always_comb begin
    claim_taken = 1'b0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      claim_taken = claim_taken || (way_token[i] && (!i_out_mask[i] || keeps_way) &&
                                    line_set(i_key[i]) == claim_set && token_way_r[i] == claim_way);
    end
    for (int unsigned w = 0; w < SOURCE_N; w++) begin
      claim_taken = claim_taken || (way_give[w] != '0 && way_set[w] == claim_set &&
                                    way_way[w] == claim_way);
    end
    claim_taken = claim_taken || (pass_way && i_out_set == claim_set && out_way == claim_way);
  end

  assign claim = i_out_park && i_out_wclass == WAIT_WAY && !i_out_by_way && claim_found &&
      !claim_taken && !rewoken_holder;
  assign o_way_claim = claim;

  // Every wake-up of a parked head but those of line locks and fills
  always_comb begin
    o_wake = mask_wake | hold_wake | giver_wake;
    for (int unsigned t = 0; t < TABLE_N; t++) begin
      o_wake = o_wake | table_wake[t];
    end
    for (int unsigned w = 0; w < SOURCE_N; w++) begin
      o_wake = o_wake | way_wake[w];
    end
  end

  assign o_drop.ctab = table_drop[T_CTAB];
  assign o_drop.mshr = table_drop[T_MSHR];
  assign o_drop.wb   = table_drop[T_WB];
  assign o_drop.full = table_drop[T_FULL];
  assign o_drop.way  = way_drop;

  // Next tokens. The outcome's slot gives up its tokens but a kept way, a parked slot takes what
  // it was granted, a parker woken in flight takes its claim, and a mask write cancels every way
  // hold.
  always_comb begin
    token_nxt     = token_r;
    token_way_nxt = token_way_r;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (i_out_mask[i]) begin
        token_nxt[i]     = '0;
        token_nxt[i].way = out_token.way && keeps_way;
        if (i_out_park && i_out_wclass == WAIT_HOLD) begin
          token_way_nxt[i] = i_out_hit_way;
        end
      end

      if (i_parked[i]) begin
        token_nxt[i].ctab = table_wake[T_CTAB][i];
        token_nxt[i].mshr = table_wake[T_MSHR][i];
        token_nxt[i].wb   = table_wake[T_WB][i];
        token_nxt[i].full = table_wake[T_FULL][i];
        token_nxt[i].way  = token_r[i].way || way_grant[i];
        for (int unsigned w = 0; w < SOURCE_N; w++) begin
          if (way_give[w][i]) begin
            token_way_nxt[i] = way_way[w];
          end
        end
      end
      if (i_out_mask[i] && i_park_woken) begin
        token_nxt[i]     = i_claim;
        token_nxt[i].way = claim || (out_token.way && keeps_way);
        if (claim) begin
          token_way_nxt[i] = claim_way;
        end
      end

      if (i_way_mask_write) begin
        token_nxt[i].way = 1'b0;
      end

      if (i_alloc[i]) begin
        token_nxt[i] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r     <= '0;
      token_way_r <= '0;
    end else begin
      token_r     <= token_nxt;
      token_way_r <= token_way_nxt;
    end
  end

  always_comb begin
    o_hold = '0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      o_hold = o_hold | token_r[i];
    end
  end

  // Way holds by slot
  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      o_held[i].valid = token_r[i].way;
      o_held[i].set   = line_set(i_key[i]);
      o_held[i].way   = token_way_r[i];
    end
  end

  assign o_token     = token_r;
  assign o_token_way = token_way_r;

`ifndef SYNTHESIS
  // The coherence table's and the miss tracker's way events are their frees of the cycle before
  a_delayed_way_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) delayed_valid_r == ($past(
      i_rst_n
  ) ? $past(
      delayed_free
  ) : '0))
  else $error("fel_wait_hold: delayed way event apart from the free of the cycle before");

  // A way token and a set-and-way keep never end in one outcome, so one hand-off register is enough
  a_handoff_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pass_way && i_keep_end))
  else $error("fel_wait_hold: a way handed on and a keep ended by one outcome");

  // The hand-off's fit and the class masks worked out a cycle ahead hold for every parked head
  logic [WAIT_N-1:0] fit_stale;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      fit_stale[i] = i_parked_head[i] && !i_by_way[i] &&
          (class_mask_r[i] != i_class_mask[i] ||
           (handoff_valid_r && handoff_fit_r[i] != (line_set(i_key[i]) == handoff_set_r &&
          i_class_mask[i][handoff_way_r])));
    end
  end

  a_early_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_way_mask_write |-> fit_stale == '0)
  else $error("fel_wait_hold: class mask or hand-off fit worked out early went stale");

  // Way holds: one owner a way, in the owner's class mask
  logic hold_owner_ok;
  logic hold_mask_ok;

  always_comb begin
    hold_owner_ok = 1'b1;
    hold_mask_ok  = 1'b1;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (token_r[i].way) begin
        hold_mask_ok = hold_mask_ok && i_class_mask[i][token_way_r[i]];
        for (int unsigned j = i + 1; j < WAIT_N; j++) begin
          hold_owner_ok = hold_owner_ok && !(token_r[j].way && line_set(i_key[j]) == line_set(
                                             i_key[i]) && token_way_r[j] == token_way_r[i]);
        end
      end
    end
  end

  // A way that a set-and-way operation keeps is given to nobody
  logic kept_given;

  always_comb begin
    kept_given = 1'b0;
    for (int unsigned w = 0; w < SOURCE_N; w++) begin
      kept_given = kept_given || (way_give[w] != '0 && way_kept[w]);
    end
  end

  a_kept_held_by_nobody :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !kept_given)
  else $error("fel_wait_hold: a kept way held for a request");

  // A release that gives no hold leaves no waiter of its way asleep, the giver of a hand-off
  // included, unless it found the way owned or kept
  wait_mask_t                woken_for_way;
  logic       [SOURCE_N-1:0] release_lost;

  always_comb begin
    woken_for_way = giver_wake;
    for (int unsigned w = 0; w < SOURCE_N; w++) begin
      woken_for_way = woken_for_way | way_wake[w];
    end
    for (int unsigned w = 0; w < SOURCE_N; w++) begin
      release_lost[w] = way_event[w] && !way_owned[w] && way_give[w] == '0 &&
          (way_candidate[w] & ~woken_for_way) != '0;
    end
  end

  a_release_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_way_mask_write |-> release_lost == '0)
  else $error("fel_wait_hold: a released way gave no hold while a waiter of it slept");

  a_hold_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_owner_ok)
  else $error("fel_wait_hold: one way held for two waiters");

  a_hold_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_way_mask_write |-> hold_mask_ok)
  else $error("fel_wait_hold: way held for a waiter whose mask lacks it");
`endif

endmodule
