// AXI read engine of the miss tracker
//
// The engine picks one entry a cycle round-robin among those ready to issue and sends a
// whole-line INCR burst for it, with the entry index as ARID, from a registered AR stage. A new
// miss with no entry waiting ahead of it goes straight into the AR stage from its allocation. R
// beats are always taken outside reset and registered once before the miss tracker counts them
// and writes them into its line store.
module fel_mshr_read
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Entries ready to issue, and the line of the picked one
    input  logic      [MSHR_N-1:0] i_issue_ready,
    output logic      [MSHR_N-1:0] o_ar_grant,
    input  line_t                  i_ar_line,
    output logic                   o_ar_load,
    output mshr_idx_t              o_ar_idx,

    // New miss that issues from its allocation
    input  logic      i_alloc_issue,
    input  mshr_idx_t i_alloc_idx,
    input  line_t     i_alloc_line,
    output logic      o_alloc_bypass,

    // R beat in the input stage
    output logic      o_r_valid,
    output mshr_idx_t o_r_idx,
    output data_t     o_r_data,
    output poison_t   o_r_poison,
    output logic      o_r_error,
    output logic      o_r_last,

    // AXI4 read address
    output logic                 o_axi_arvalid,
    input  logic                 i_axi_arready,
    output logic  [AXI_ID_W-1:0] o_axi_arid,
    output addr_t                o_axi_araddr,
    output logic  [         7:0] o_axi_arlen,
    output logic  [         2:0] o_axi_arsize,
    output logic  [         1:0] o_axi_arburst,
    output logic  [         3:0] o_axi_arcache,
    output logic  [         2:0] o_axi_arprot,

    // AXI4 read data
    input  logic                   i_axi_rvalid,
    output logic                   o_axi_rready,
    input  logic  [  AXI_ID_W-1:0] i_axi_rid,
    input  data_t                  i_axi_rdata,
    input  logic  [           1:0] i_axi_rresp,
    input  logic                   i_axi_rlast,
    input  logic  [AXI_USER_W-1:0] i_axi_ruser
);

  localparam logic [7:0] AXI_LEN = 8'(BEATS - 1);
  localparam logic [2:0] AXI_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  // AR output stage
  logic                       ar_valid_r;
  mshr_idx_t                  ar_idx_r;
  line_t                      ar_line_r;
  logic                       ar_load;
  logic                       ar_bypass;
  logic                       ar_pick_valid;
  mshr_idx_t                  ar_pick_idx;

  // R input stage
  logic                       rready;
  logic                       r_valid_r;
  mshr_idx_t                  r_idx_r;
  data_t                      r_data_r;
  logic      [           1:0] r_resp_r;
  logic      [AXI_USER_W-1:0] r_user_r;
  logic                       r_last_r;

  // Pick
  fel_rr_pick #(
      .N    (MSHR_N),
      .IDX_W(MSHR_IDX_W)
  ) u_ar_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_issue_ready),
      .i_advance(ar_load),
      .o_valid  (ar_pick_valid),
      .o_grant  (o_ar_grant),
      .o_idx    (ar_pick_idx)
  );

  assign ar_load   = ar_pick_valid && (!ar_valid_r || i_axi_arready);

  // A new miss with nothing ahead of it goes straight into the AR stage
  assign ar_bypass = i_alloc_issue && !ar_pick_valid && (!ar_valid_r || i_axi_arready);

  // AR output stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_idx_r   <= '0;
      ar_line_r  <= '0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
      ar_idx_r   <= ar_pick_idx;
      ar_line_r  <= i_ar_line;
    end else if (ar_bypass) begin
      ar_valid_r <= 1'b1;
      ar_idx_r   <= i_alloc_idx;
      ar_line_r  <= i_alloc_line;
    end else if (i_axi_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  assign o_ar_load      = ar_load;
  assign o_ar_idx       = ar_pick_idx;
  assign o_alloc_bypass = ar_bypass;

  assign o_axi_arvalid  = ar_valid_r;
  assign o_axi_arid     = AXI_ID_W'(ar_idx_r);
  assign o_axi_araddr   = {ar_line_r, OFFSET_W'(0)};
  assign o_axi_arlen    = AXI_LEN;
  assign o_axi_arsize   = AXI_SIZE;
  assign o_axi_arburst  = AXI_BURST_INCR;
  assign o_axi_arcache  = AXI_CACHE;
  assign o_axi_arprot   = AXI_PROT;

  // R input stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_axi_rvalid && rready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid && rready) begin
      r_idx_r  <= i_axi_rid[MSHR_IDX_W-1:0];
      r_data_r <= i_axi_rdata;
      r_resp_r <= i_axi_rresp;
      r_user_r <= i_axi_ruser;
      r_last_r <= i_axi_rlast;
    end
  end

  // Responses are always taken outside reset
  assign rready       = i_rst_n;
  assign o_axi_rready = rready;

  assign o_r_valid    = r_valid_r;
  assign o_r_idx      = r_idx_r;
  assign o_r_data     = r_data_r;
  assign o_r_poison   = poison_t'(r_user_r);
  assign o_r_error    = r_resp_r != AXI_RESP_OKAY;
  assign o_r_last     = r_last_r;

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_arid
  ) && $stable(
      o_axi_araddr
  ))
  else $error("fel_mshr_read: AR changed before it was accepted");
`endif

endmodule
