// LL/SC reservation table: one entry per reserving L1, in flops with parallel compare
//
// Every entry holds its L1, its line and the cycle it was set. Lookups read the registered state
// only. Clears act on the state before the set of the same cycle, so an LL that follows a clear
// of its own line keeps its new entry. An LL takes its own L1's entry, else the lowest free one,
// else the oldest entry that has expired. An age matrix gives that order without a search.
// An LL to the line its own entry already holds leaves the entry and its age alone, so a holder
// that keeps re-arming still expires and a newcomer waits at most RSV_TIMEOUT cycles.
module fel_reservation_table
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lookup from the P1 register
    input  l1_id_t i_lookup_src,
    input  line_t  i_lookup_line,
    output logic   o_lookup_live,

    // Updates
    input  logic   i_set_valid,
    input  l1_id_t i_set_src,
    input  line_t  i_set_line,
    output logic   o_set_granted,
    input  logic   i_clear_own_valid,
    input  l1_id_t i_clear_own_src,
    input  logic   i_clear_line_valid,
    input  line_t  i_clear_line,
    input  logic   i_late_clear_valid,
    input  line_t  i_late_clear_line,

    output logic [RSV_N-1:0] o_valid
);

  typedef logic [RSV_N-1:0] entry_mask_t;

  // An entry expires the cycle after its age reaches RSV_TIMEOUT
  localparam rsv_stamp_t TIMEOUT = rsv_stamp_t'(RSV_TIMEOUT);

  if ((1 << RSV_STAMP_W) <= RSV_TIMEOUT) begin : g_bad_stamp
    $error("fel_reservation_table: stamp too narrow for the timeout");
  end

  rsv_entry_t  [RSV_N-1:0] entry_r;
  entry_mask_t             valid_r;
  entry_mask_t             expired_r;
  // older_r[i][j]: entry j was set before entry i. The diagonal stays zero.
  entry_mask_t [RSV_N-1:0] older_r;
  rsv_stamp_t              now_r;
  rsv_stamp_t              expiry_stamp;

  // Lookup
  entry_mask_t             lookup_hit;

  always_comb begin
    for (int unsigned k = 0; k < RSV_N; k++) begin
      lookup_hit[k] = valid_r[k] && entry_r[k].src == i_lookup_src &&
          entry_r[k].line == i_lookup_line;
    end
  end

  assign o_lookup_live = |lookup_hit;

  // Clears
  entry_mask_t clear;

  always_comb begin
    for (int unsigned k = 0; k < RSV_N; k++) begin
      clear[k] = valid_r[k] &&
          ((i_clear_line_valid && entry_r[k].line == i_clear_line) ||
           (i_late_clear_valid && entry_r[k].line == i_late_clear_line) ||
           (i_clear_own_valid && entry_r[k].src == i_clear_own_src));
    end
  end

  // Set target
  entry_mask_t own;
  entry_mask_t free;
  entry_mask_t free_lowest;
  entry_mask_t expired;
  entry_mask_t oldest;
  entry_mask_t target;
  entry_mask_t set_hit;
  entry_mask_t rearm;
  entry_mask_t set_new;

  always_comb begin
    for (int unsigned k = 0; k < RSV_N; k++) begin
      own[k] = valid_r[k] && entry_r[k].src == i_set_src;
    end
    free        = ~valid_r;
    free_lowest = free & (~free + 1'b1);
    expired     = valid_r & expired_r;
    for (int unsigned k = 0; k < RSV_N; k++) begin
      oldest[k] = expired[k] && ((older_r[k] & expired) == '0);
    end
    if (own != '0) begin
      target = own;
    end else if (free != '0) begin
      target = free_lowest;
    end else begin
      target = oldest;
    end
    set_hit = i_set_valid ? target : '0;
    for (int unsigned k = 0; k < RSV_N; k++) begin
      rearm[k] = own[k] && entry_r[k].line == i_set_line && !clear[k];
    end
    set_new = set_hit & ~rearm;
  end

  assign o_set_granted = (own != '0) || (free != '0) || (expired != '0);

  // State
  assign expiry_stamp  = now_r - TIMEOUT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      expired_r <= '0;
      older_r   <= '0;
      now_r     <= '0;
    end else begin
      now_r <= now_r + 1'b1;
      for (int unsigned k = 0; k < RSV_N; k++) begin
        if (set_new[k]) begin
          valid_r[k]   <= 1'b1;
          expired_r[k] <= 1'b0;
          older_r[k]   <= ~(entry_mask_t'(1) << k);
        end else begin
          if (clear[k]) begin
            valid_r[k] <= 1'b0;
          end
          if (valid_r[k] && entry_r[k].stamp == expiry_stamp) begin
            expired_r[k] <= 1'b1;
          end
          if (set_new != '0) begin
            older_r[k] <= older_r[k] & ~set_new;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < RSV_N; k++) begin
      if (set_new[k]) begin
        entry_r[k] <= '{src: i_set_src, line: i_set_line, stamp: now_r};
      end
    end
  end

  assign o_valid = valid_r;

`ifndef SYNTHESIS
  entry_mask_t src_match;

  always_comb begin
    for (int unsigned k = 0; k < RSV_N; k++) begin
      src_match[k] = valid_r[k] && entry_r[k].src == i_lookup_src;
    end
  end

  a_one_entry_per_l1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(src_match))
  else $error("fel_reservation_table: two entries for one L1");

  a_target_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_set_valid && o_set_granted) |-> $onehot(
      target
  ))
  else $error("fel_reservation_table: LL target is not one entry");

  a_set_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_set_valid && o_set_granted) |=> (valid_r & $past(
      target
  )) == $past(
      target
  ))
  else $error("fel_reservation_table: granted LL left no entry");

  a_expired_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_set_valid && !o_set_granted) |-> (valid_r == '1) && (expired == '0))
  else $error("fel_reservation_table: LL refused with an entry to spare");
`endif

endmodule
