// Issue history of the ingress
//
// We keep a short record of the operations that entered P0: whether each was a read-modify-write
// or clears reservations late, and its line. From it come the data-array slot that an earlier RMW
// has reserved for its write wave, and the holds that keep each candidate off a line, or a set,
// whose writes or reservation clear are still in flight.
module fel_ingress_history
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Operation entering P0
    input logic     i_op_valid,
    // Only the line, the way flag and the slot flag are read
    // verilator lint_off UNUSEDSIGNAL
    input pipe_op_t i_op,
    // verilator lint_on UNUSEDSIGNAL
    input logic     i_op_rmw,
    input logic     i_op_late_clear,

    // Candidates
    input  line_t i_fill_line,
    input  line_t i_clnup_line,
    input  line_t i_replay_line,
    input  logic  i_replay_by_way,
    input  line_t i_new_line,
    input  logic  i_new_by_way,
    output logic  o_fill_held,
    output logic  o_clnup_held,
    output logic  o_replay_held,
    output logic  o_new_held,

    output logic                    o_slot_reserved,
    output logic [RMW_WAVE_GAP-2:0] o_rmw_recent,
    output logic                    o_busy
);

  localparam int unsigned HISTORY_N = RMW_WAVE_GAP + 1;
  // A by-way operation reads its way lock in P1, which includes every write pass in flight. We
  // hold it at P0 until the last bank write of every read-modify-write of its set issued before
  // it (P0 + 3 + RMW_WAVE_GAP + BEATS - 1) lies behind its P1.
  localparam int unsigned WAY_HISTORY_N = RMW_WAVE_GAP + BEATS + 1;
  // An SC or CAS clears reservations from the data array in D0+BEATS+2, and the clear lands one
  // cycle later. A request to its line must look up in P1 after that.
  localparam int unsigned LATE_HISTORY_N = BEATS + 4;

  // Issue history: RMW data slots and same-line holds
  logic  [    HISTORY_N-1:0] issued_r;
  logic  [WAY_HISTORY_N-1:0] issued_rmw_r;
  line_t [WAY_HISTORY_N-1:0] issued_line_r;

  // The write wave of an RMW issued RMW_WAVE_GAP cycles ago owns the banks in this cycle's wave
  assign o_slot_reserved = issued_rmw_r[RMW_WAVE_GAP-1];
  assign o_rmw_recent    = issued_rmw_r[RMW_WAVE_GAP-2:0];
  assign o_busy          = (issued_r != '0);

  // An operation that names a set and way is held behind every RMW of its set, because the line
  // in its way is known only after P1, and for the longer window above.
  function automatic logic line_held(line_t line, logic by_way, logic [WAY_HISTORY_N-1:0] rmw,
                                     line_t [WAY_HISTORY_N-1:0] lines);
    logic held;
    held = 1'b0;
    for (int unsigned k = 0; k < HISTORY_N; k++) begin
      held = held || (rmw[k] && !by_way && lines[k] == line);
    end
    for (int unsigned k = 0; k < WAY_HISTORY_N; k++) begin
      held = held || (rmw[k] && by_way && line_set(lines[k]) == line_set(line));
    end
    return held;
  endfunction

  function automatic logic late_held(line_t line, logic [LATE_HISTORY_N-1:0] late,
                                     line_t [LATE_HISTORY_N-1:0] lines);
    logic held;
    held = 1'b0;
    for (int unsigned k = 0; k < LATE_HISTORY_N; k++) begin
      held = held || (late[k] && lines[k] == line);
    end
    return held;
  endfunction

  // Late reservation clears in flight
  logic  [LATE_HISTORY_N-1:0] late_r;
  line_t [LATE_HISTORY_N-1:0] late_line_r;

  // Holds of each candidate
  assign o_fill_held = line_held(i_fill_line, 1'b0, issued_rmw_r, issued_line_r);
  assign o_clnup_held = line_held(i_clnup_line, 1'b0, issued_rmw_r, issued_line_r);
  assign o_replay_held = line_held(
      i_replay_line, i_replay_by_way, issued_rmw_r, issued_line_r
  ) || late_held(
      i_replay_line, late_r, late_line_r
  );
  assign o_new_held = line_held(
      i_new_line, i_new_by_way, issued_rmw_r, issued_line_r
  ) || late_held(
      i_new_line, late_r, late_line_r
  );

  // History registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r      <= '0;
      issued_rmw_r  <= '0;
      issued_line_r <= '0;
    end else begin
      issued_r <= {issued_r[HISTORY_N-2:0], i_op_valid};
      issued_rmw_r <= {issued_rmw_r[WAY_HISTORY_N-2:0], i_op_valid && i_op_rmw};
      issued_line_r[0] <= i_op.req.line;
      for (int unsigned k = 1; k < WAY_HISTORY_N; k++) begin
        issued_line_r[k] <= issued_line_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= '0;
    end else begin
      late_r <= {late_r[LATE_HISTORY_N-2:0], i_op_valid && i_op_late_clear};
    end
  end

  always_ff @(posedge i_clk) begin
    late_line_r[0] <= i_op.req.line;
    for (int unsigned k = 1; k < LATE_HISTORY_N; k++) begin
      late_line_r[k] <= late_line_r[k-1];
    end
  end

`ifndef SYNTHESIS
  a_same_line_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> !line_held(
      i_op.req.line, i_op.by_way, issued_rmw_r, issued_line_r
  ))
  else $error("fel_ingress_history: op issued to a line with a write wave in flight");

  // Only operations from the replay and new-operation ports carry a slot
  a_late_clear_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid && i_op.has_slot |-> !late_held(
      i_op.req.line, late_r, late_line_r
  ))
  else $error("fel_ingress_history: request issued before a reservation clear of its line landed");
`endif

endmodule
