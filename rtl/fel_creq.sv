// Coherence request engine
//
// We walk the open table entries round-robin and send one flit a cycle from an
// output register that holds it until the network takes it. Each entry keeps
// its own progress (pointer and flit of the UPDATE message), and the two flits
// of one UPDATE message go out back to back. An entry that closes early stops
// sending, and an entry that opens again starts from its first message.
module fel_creq
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       [CTAB_N-1:0] i_entry_valid,
    // Count, way, held response and notify fields of an entry are not sent
    // verilator lint_off UNUSEDSIGNAL
    input ctab_open_t [CTAB_N-1:0] i_entry,
    // verilator lint_on UNUSEDSIGNAL
    input logic                    i_opened_valid,
    input ctab_idx_t               i_opened_idx,
    input epoch_t                  i_epoch,

    output logic       o_creq_valid,
    input  logic       i_creq_ready,
    output creq_flit_t o_creq_flit
);

  localparam int unsigned PTR_IDX_W = (PTR_N > 1) ? $clog2(PTR_N) : 1;

  typedef logic [CTAB_N-1:0] entry_mask_t;
  typedef logic [PTR_IDX_W-1:0] ptr_idx_t;

  function automatic ctab_idx_t encode(entry_mask_t mask);
    ctab_idx_t idx;
    idx = '0;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      if (mask[k]) idx = idx | ctab_idx_t'(k);
    end
    return idx;
  endfunction

  // Lowest request above the last grant, else the lowest request
  function automatic entry_mask_t round_robin(entry_mask_t request, entry_mask_t above);
    entry_mask_t source;
    entry_mask_t pick;
    logic        taken;
    source = ((request & above) != '0) ? (request & above) : request;
    pick   = '0;
    taken  = 1'b0;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      pick[k] = source[k] & ~taken;
      taken   = taken | source[k];
    end
    return pick;
  endfunction

  // Progress per entry
  entry_mask_t              pending_r;
  ptr_idx_t    [CTAB_N-1:0] message_r;
  entry_mask_t              second_r;

  // Output register and arbitration
  logic                     out_valid_r;
  creq_flit_t               out_flit_r;
  logic                     lock_r;
  entry_mask_t              lock_grant_r;
  // Entries above the last granted message; entry 0 never is
  logic        [CTAB_N-1:1] above_r;

  entry_mask_t              eligible;
  entry_mask_t              grant;
  ctab_idx_t                grant_idx;
  logic                     load;
  logic                     send;
  // Only the message fields of the chosen entry are read
  // verilator lint_off UNUSEDSIGNAL
  ctab_open_t               entry;
  // verilator lint_on UNUSEDSIGNAL
  ptr_idx_t                 message;
  logic                     second;
  logic                     message_done;
  logic                     entry_done;
  creq_flit_t               flit;

  // Pointer types with no pointers have nothing to send, and an atomic waits for its payload
  always_comb begin
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      eligible[k] = pending_r[k] && i_entry_valid[k] && !i_entry[k].value_pending &&
          (((i_entry[k].type_ != TX_UPDATE) && (i_entry[k].type_ != TX_INVAL)) ||
           (i_entry[k].ptr_n != '0));
    end
  end

  // The second flit of an UPDATE message follows the first
  always_comb begin
    if (lock_r && ((lock_grant_r & eligible) != '0)) begin
      grant = lock_grant_r;
    end else begin
      grant = round_robin(eligible, {above_r, 1'b0});
    end
    grant_idx = encode(grant);
  end

  assign load = !out_valid_r || i_creq_ready;
  assign send = load && (eligible != '0);

  // Flit of the chosen entry
  always_comb begin
    entry = i_entry[grant_idx];
    message = message_r[grant_idx];
    second = second_r[grant_idx];
    flit = '0;
    flit.line = entry.line;
    flit.last = 1'b1;
    message_done = 1'b1;
    if (entry.type_ == TX_UPDATE) begin
      flit.op = CREQ_UPDATE;
      flit.dst = entry.ptr[message];
      flit.idx = grant_idx;
      flit.beat = entry.part[second].beat;
      flit.be = entry.part[second].be;
      flit.data = entry.part[second].data;
      message_done = second || !entry.two;
      flit.last = message_done;
    end else if (entry.type_ == TX_INVAL) begin
      flit.op  = CREQ_INVAL;
      flit.dst = entry.ptr[message];
    end else if (entry.type_ == TX_BCAST_INVAL) begin
      flit.op = CREQ_BCAST_INVAL;
      flit.bcast = 1'b1;
    end else begin
      flit.op = CREQ_FULL_INVAL;
      flit.bcast = 1'b1;
      flit.idx = grant_idx;
      flit.epoch = i_epoch;
    end
    if ((entry.type_ == TX_UPDATE) || (entry.type_ == TX_INVAL)) begin
      entry_done = message_done && ((3'(message) + 3'd1) >= entry.ptr_n);
    end else begin
      entry_done = 1'b1;
    end
  end

  // Progress and arbitration state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      message_r <= '0;
      second_r <= '0;
      lock_r <= 1'b0;
      lock_grant_r <= '0;
      above_r <= '0;
    end else begin
      for (int unsigned k = 0; k < CTAB_N; k++) begin
        if (i_opened_valid && (i_opened_idx == ctab_idx_t'(k))) begin
          pending_r[k] <= 1'b1;
          message_r[k] <= '0;
          second_r[k]  <= 1'b0;
        end else if (!i_entry_valid[k]) begin
          pending_r[k] <= 1'b0;
        end else if (send && grant[k]) begin
          if (entry_done) begin
            pending_r[k] <= 1'b0;
          end
          if (message_done) begin
            message_r[k] <= message_r[k] + ptr_idx_t'(1);
            second_r[k]  <= 1'b0;
          end else begin
            second_r[k] <= 1'b1;
          end
        end
      end
      if (send) begin
        lock_r <= !message_done;
        lock_grant_r <= grant;
        if (message_done) begin
          for (int unsigned k = 1; k < CTAB_N; k++) begin
            above_r[k] <= (grant & ((entry_mask_t'(1) << k) - entry_mask_t'(1))) != '0;
          end
        end
      end
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (load) begin
      out_valid_r <= send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      out_flit_r <= flit;
    end
  end

  assign o_creq_valid = out_valid_r;
  assign o_creq_flit  = out_flit_r;

`ifndef SYNTHESIS
  a_flit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_creq_valid && !i_creq_ready |=> o_creq_valid && $stable(
      o_creq_flit
  ))
  else $error("fel_creq: flit changed before the network took it");

  a_grant_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> $onehot(
      grant
  ) && ((grant & eligible) == grant))
  else $error("fel_creq: flit of an entry with nothing to send");

  // Round-robin order between messages: while an entry above the last one waits, the grant goes
  // above it
  a_grant_above :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(lock_r && ((lock_grant_r & eligible) != '0)) && (eligible[CTAB_N-1:1] & above_r) != '0
    |-> (grant[CTAB_N-1:1] & above_r) != '0)
  else $error("fel_creq: message of an entry below the last one while one above it waits");

  a_pointer_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    send && ((entry.type_ == TX_UPDATE) || (entry.type_ == TX_INVAL)) |->
      (3'(message) < entry.ptr_n))
  else $error("fel_creq: message beyond the pointer count");

  for (genvar k = 0; k < CTAB_N; k++) begin : g_entry_checks
    a_closed_stops :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_entry_valid[k] && !(i_opened_valid && (i_opened_idx == ctab_idx_t'(k))) |=>
        !pending_r[k])
    else $error("fel_creq: entry %0d keeps sending after it closed", k);
  end

  a_opened_was_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_opened_valid |-> !i_entry_valid[i_opened_idx])
  else $error("fel_creq: entry opened while still open");
`endif

endmodule
