// Table entry wake-ups of the ingress wait buffer
//
// A freed entry of the coherence table, the miss tracker, the write-back buffer or the FULL_INVAL
// slots wakes the oldest parked head waiting for that class. A holder that passes its token back
// wakes the next one, so a free and a pass-on in one cycle wake the two oldest. A pass-on that
// finds nobody waiting drops the token.
module fel_wait_table_wake
  import fel_pkg::*;
  import fel_pipe_pkg::*;
#(
    parameter int unsigned TABLE_N = 4
) (
    // Coherence table, miss tracker, write-back buffer and FULL_INVAL slots, in this order
    input logic [TABLE_N-1:0] i_free,
    input logic [TABLE_N-1:0] i_pass,

    input wait_mask_t               i_parked_head,
    input wait_class_e [WAIT_N-1:0] i_wclass,
    input wait_mask_t  [WAIT_N-1:0] i_older,

    output wait_mask_t [TABLE_N-1:0] o_wake,
    output logic       [TABLE_N-1:0] o_drop
);

  localparam int unsigned T_CTAB = 0;
  localparam int unsigned T_MSHR = 1;
  localparam int unsigned T_WB = 2;
  localparam int unsigned T_FULL = 3;

  wait_mask_t [TABLE_N-1:0] waiting;
  wait_mask_t [TABLE_N-1:0] first;
  wait_mask_t [TABLE_N-1:0] second;

  always_comb begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      waiting[T_CTAB][i] = i_parked_head[i] && i_wclass[i] == WAIT_CTAB;
      waiting[T_MSHR][i] = i_parked_head[i] && i_wclass[i] == WAIT_MSHR;
      waiting[T_WB][i]   = i_parked_head[i] && i_wclass[i] == WAIT_WB;
      waiting[T_FULL][i] = i_parked_head[i] && i_wclass[i] == WAIT_FULL;
    end
  end

  for (genvar t = 0; t < TABLE_N; t++) begin : g_table
    assign first[t] = pick_first(waiting[t], i_older);
    assign second[t] = pick_second(waiting[t], i_older);
    assign o_wake[t] = ((i_free[t] || i_pass[t]) ? first[t] : '0)
                     | ((i_free[t] && i_pass[t]) ? second[t] : '0);
    assign o_drop[t] = i_pass[t] && (waiting[t] == '0);
  end

endmodule
