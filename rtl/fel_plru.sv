// Tree pseudo-LRU state of every set and the victim choice that reads it.
// Each set keeps WAYS-1 node bits in flops, written in P3. The set is registered
// in P0 and its row read in P1, with that cycle's P3 write bypassed by a set
// match made in P0, so the row mux is not behind the ingress's pick and the
// bypass not behind a set compare. A node bit of 1 points the victim at its
// upper half. The choice prefers invalid ways, steers around locked ones and also
// gives a second choice for when P2 loses the first.
module fel_plru
  import fel_pkg::*;
  import fel_pipe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Set in P0, row in P1
    input  logic      i_rd_valid,
    input  set_t      i_rd_set,
    output plru_row_t o_rd_row,

    // Write in P3; the P1 set is the written one
    input logic      i_wr_valid,
    input set_t      i_wr_set,
    input logic      i_wr_same,
    input plru_row_t i_wr_row,

    // Victim choice
    input  plru_row_t i_row,
    input  way_mask_t i_eligible,
    input  way_mask_t i_invalid,
    output way_mask_t o_first,
    output way_mask_t o_second,

    // Row after a touch
    input  plru_row_t i_touch_row,
    input  way_t      i_touch_way,
    output plru_row_t o_touch_row
);

  localparam int unsigned LEVELS = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam int unsigned NODES = 2 * WAYS - 1;

  if (WAYS < 2 || (1 << LEVELS) != WAYS) begin : g_bad_ways
    $error("fel_plru: WAYS must be a power of two of at least 2");
  end

  plru_row_t [SETS-1:0] state_r;
  set_t                 rd_set_r;

  // One-hot choice along the tree: a way wins when every node above it points
  // its way or the other side has no candidate.
  function automatic way_mask_t choose(plru_row_t row, way_mask_t cand);
    logic      [NODES-1:0] any;
    way_mask_t             pick;
    for (int unsigned w = 0; w < WAYS; w++) begin
      any[WAYS-1+w] = cand[w];
    end
    for (int unsigned n = WAYS - 1; n > 0; n--) begin
      any[n-1] = any[2*n-1] | any[2*n];
    end
    for (int unsigned w = 0; w < WAYS; w++) begin
      pick[w] = cand[w];
      for (int unsigned l = 0; l < LEVELS; l++) begin
        pick[w] = pick[w] & ((row[(1<<l)-1+(w>>(LEVELS-l))] == (((w >> (LEVELS - 1 - l)) & 1) == 1)) |
                             !any[(1<<(l+1))-1+((w>>(LEVELS-1-l))^1)]);
      end
    end
    return pick;
  endfunction

  // Read in P1 with the P3 write of the same cycle bypassed. The write of the P0 cycle is
  // already in the state.
  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_set_r <= i_rd_set;
    end
  end

  assign o_rd_row = (i_wr_valid && i_wr_same) ? i_wr_row : state_r[rd_set_r];

  // State
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '0;
    end else if (i_wr_valid) begin
      state_r[i_wr_set] <= i_wr_row;
    end
  end

  // Victim choice
  way_mask_t preferred;
  way_mask_t first;
  way_mask_t rest;
  way_mask_t preferred_second;
  way_mask_t second;

  always_comb begin
    preferred = (|(i_eligible & i_invalid)) ? (i_eligible & i_invalid) : i_eligible;
    first = choose(i_row, preferred);
    rest = i_eligible & ~first;
    preferred_second = (|(rest & i_invalid)) ? (rest & i_invalid) : rest;
    second = choose(i_row, preferred_second);
  end

  assign o_first  = first;
  assign o_second = second;

  // Touch: every node on the path points away from the way
  always_comb begin
    o_touch_row = i_touch_row;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      for (int unsigned pos = 0; pos < (1 << l); pos++) begin
        if ((32'(i_touch_way) >> (LEVELS - l)) == pos) begin
          o_touch_row[(1<<l)-1+pos] = !i_touch_way[LEVELS-1-l];
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic p1_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= i_rd_valid;
    end
  end

  // The set match for the bypass, made in P0
  a_wr_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_valid_r && i_wr_valid |-> i_wr_same == (i_wr_set == rd_set_r));

  // Choice is one of the eligible ways, and the two choices differ
  a_first_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_valid_r |-> $onehot0(first));
  a_first_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_valid_r |-> (first & ~i_eligible) == '0);
  a_first_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (p1_valid_r && (|i_eligible)) |-> (|first));
  a_second_differs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_valid_r |-> (second & first) == '0);
  a_second_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p1_valid_r |-> (second & ~i_eligible) == '0);
`endif

endmodule
