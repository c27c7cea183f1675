// Flush walker. On a start from the registers we offer one flush operation per set and way on
// the ingress maintenance port, one a cycle, and the pipeline evicts the line of each way that is
// in range. We count the operations until they leave P2 and report done once the walk is over,
// none is left, and the invalidations they opened and the write-backs marked for the flush have
// drained. The write-back buffer marks its entries in use at start, and new entries in range while
// we track.
module fel_flush
  import fel_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input slice_t i_slice_id,

    // Registers
    input  logic i_start,
    output logic o_busy,
    output logic o_done,

    // Ingress maintenance port
    output logic     o_maint_valid,
    input  logic     i_maint_ready,
    output pipe_op_t o_maint_op,

    // Progress
    input logic i_leave,
    input logic i_ctab_flush_open,

    // Write-back marking
    output logic o_wb_mark,
    output logic o_wb_track,
    input  logic i_wb_wait
);

  localparam int unsigned OUTSTANDING_W = $clog2(WAIT_N + 1);

  typedef logic [OUTSTANDING_W-1:0] outstanding_t;

  logic         busy_r;
  logic         walking_r;
  logic         done_r;
  set_t         set_r;
  way_t         way_r;
  logic         leave_r;
  outstanding_t outstanding_r;
  logic         mark_r;

  logic         issue;
  logic         last_way;
  logic         last_set;
  logic         finished;

  // Walk
  assign issue    = walking_r && i_maint_ready;
  assign last_way = way_r == way_t'(WAYS - 1);
  assign last_set = set_r == set_t'(SETS - 1);

  // An operation names its set and way and no tag, and the wait buffer chains it by both
  always_comb begin
    o_maint_op           = '0;
    o_maint_op.kind      = OPK_FLUSH;
    o_maint_op.req.line  = make_line('0, set_r, i_slice_id);
    o_maint_op.maint_way = way_r;
    o_maint_op.by_way    = 1'b1;
  end

  assign o_maint_valid = walking_r;

  // The pipeline opens the invalidation and the write-back one cycle after the pass that leaves,
  // so we count the leave a cycle late to see them before the count reaches zero.
  assign finished = busy_r && !walking_r && (outstanding_r == '0) && !i_ctab_flush_open
                 && !i_wb_wait;

  // Entries in use at start are marked in the cycle after it, which also covers an allocation in
  // the start cycle, before tracking begins.
  assign o_wb_mark = mark_r;
  assign o_wb_track = walking_r || (outstanding_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      walking_r     <= 1'b0;
      done_r        <= 1'b0;
      set_r         <= '0;
      way_r         <= '0;
      leave_r       <= 1'b0;
      outstanding_r <= '0;
      mark_r        <= 1'b0;
    end else begin
      leave_r       <= i_leave;
      mark_r        <= i_start;
      outstanding_r <= outstanding_r + outstanding_t'(issue) - outstanding_t'(leave_r);
      done_r        <= finished;
      if (i_start) begin
        busy_r    <= 1'b1;
        walking_r <= 1'b1;
        set_r     <= '0;
        way_r     <= '0;
      end else begin
        if (issue) begin
          way_r <= last_way ? '0 : way_r + 1'b1;
          if (last_way) begin
            set_r <= set_r + 1'b1;
          end
          if (last_way && last_set) begin
            walking_r <= 1'b0;
          end
        end
        if (finished) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  // Maintenance handshake
  a_maint_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_maint_valid && !i_maint_ready |=> o_maint_valid && $stable(
      o_maint_op
  ))
  else $error("fel_flush: flush operation withdrawn or changed before the ingress took it");

  // One flush at a time
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("fel_flush: start while a flush runs");

  // Done only when every operation has left and what they opened has drained
  a_done_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> !busy_r && !walking_r && (outstanding_r == '0) && $past(
      !i_ctab_flush_open && !i_wb_wait
  ))
  else $error("fel_flush: done with flush work still outstanding");

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("fel_flush: done held for more than a cycle");

  // Operations only during a flush, each leaving once
  a_leave_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave_r |-> (outstanding_r != '0))
  else $error("fel_flush: a flush operation left that was never issued");

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= outstanding_t'(WAIT_N))
  else $error("fel_flush: more flush operations in flight than wait-buffer slots");

  // Marked write-backs only during a flush
  a_wait_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_wait |-> busy_r)
  else $error("fel_flush: write-back marked for the flush while no flush runs");

  a_track_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_track |-> busy_r)
  else $error("fel_flush: tracking write-backs while no flush runs");

  a_mark_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> o_wb_mark && o_wb_track)
  else $error("fel_flush: entries in use at start not marked");

  a_ops_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (outstanding_r != '0) |-> busy_r)
  else $error("fel_flush: flush operations in flight while not busy");
`endif

endmodule
