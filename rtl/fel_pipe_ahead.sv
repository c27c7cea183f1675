// P2's view of its line after the operation directly ahead, which decided in the cycle before
// and writes the arrays and tables only at the end of this one. We fold that operation's tag and
// directory writes, its new locks and table allocations and its reservation updates into what P1
// found for the line.
module fel_pipe_ahead
  import fel_pkg::*;
  import fel_pipe_pkg::*;
(
    // The stage records are read only in the fields that the correction needs
    /* verilator lint_off UNUSEDSIGNAL */
    input p2_state_t i_op,
    input p3_state_t i_ahead,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      i_rsv_set_granted,

    output logic      o_rsv_live,
    output logic      o_ahead_touch,
    output logic      o_hit,
    output way_view_t o_line_view,

    output logic      o_ctab_hit,
    output ctab_idx_t o_ctab_idx,
    output tx_type_e  o_ctab_type,
    output logic      o_mshr_hit,
    output mshr_idx_t o_mshr_idx,
    output logic      o_mshr_mergeable
);

  logic hit_touched;
  logic ahead_installs;
  logic evicted;
  logic ahead_same;
  logic ahead_ctab_line;

  // Reservation after the update of the operation ahead; its set lands after its clears
  always_comb begin
    o_rsv_live = i_op.rsv_live;
    if (i_ahead.valid && i_ahead.rsv_clear_line_valid && i_ahead.rsv_clear_line == i_op.line) begin
      o_rsv_live = 1'b0;
    end
    if (i_ahead.valid && i_ahead.rsv_clear_own_valid && i_ahead.rsv_src == i_op.op.req.src) begin
      o_rsv_live = 1'b0;
    end
    if (i_ahead.valid && i_ahead.rsv_set_valid && i_ahead.rsv_src == i_op.op.req.src) begin
      o_rsv_live = i_rsv_set_granted && i_op.same_line;
    end
  end

  // Our line after the writes of the operation ahead
  assign o_ahead_touch = i_op.same_set && i_ahead.valid && (i_ahead.tag_we || i_ahead.dir_we);
  assign hit_touched = o_ahead_touch && i_op.hit && i_ahead.way == i_op.hit_view.way;
  // A flush line has no tag, so a flush sees the ahead by way only
  assign ahead_installs = i_op.op.kind != OPK_FLUSH && i_op.same_line && i_ahead.valid &&
      i_ahead.tag_we && i_ahead.tag.valid;
  assign evicted = hit_touched && i_ahead.tag_we && !i_ahead.tag.valid;
  assign o_hit = (i_op.hit && !evicted) || ahead_installs;

  always_comb begin
    o_line_view = i_op.hit_view;
    if (ahead_installs) begin
      o_line_view.way = i_ahead.way;
    end
    if ((hit_touched || ahead_installs) && i_ahead.tag_we) begin
      o_line_view.tag = i_ahead.tag;
    end
    if ((hit_touched || ahead_installs) && i_ahead.dir_we) begin
      o_line_view.dir        = i_ahead.dir;
      o_line_view.parity_err = 1'b0;
    end
  end

  // Locks and lookups after the allocations of the operation ahead
  assign ahead_same = i_op.same_line && i_ahead.valid;
  assign ahead_ctab_line = i_ahead.valid && i_ahead.ctab_open_valid &&
                           ((i_op.same_line && !i_ahead.ctab_victim) ||
                            (hit_touched && i_ahead.ctab_victim));
  assign o_ctab_hit = i_op.ctab_hit || ahead_ctab_line;
  assign o_ctab_idx = ahead_ctab_line ? i_ahead.ctab_idx : i_op.ctab_idx;
  assign o_ctab_type = ahead_ctab_line ? i_ahead.ctab_open.type_ : i_op.ctab_type;

  always_comb begin
    o_mshr_hit       = i_op.mshr_hit && !(ahead_same && i_ahead.fill_done_valid);
    o_mshr_idx       = i_op.mshr_idx;
    o_mshr_mergeable = i_op.mshr_mergeable && !(ahead_same && i_ahead.mshr_merge_valid);
    if (ahead_same && i_ahead.mshr_alloc_valid) begin
      o_mshr_hit       = 1'b1;
      o_mshr_idx       = i_ahead.mshr_idx;
      o_mshr_mergeable = alloc_mergeable(i_ahead.mshr_alloc);
    end
  end

endmodule
