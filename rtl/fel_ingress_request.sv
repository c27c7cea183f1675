// Direct request assembly and queue
//
// Each flit is turned into a request and classified for errors on the way in, and the second flit
// of a write is joined to the first, which waits in a register. Complete requests wait in a short
// queue in arrival order. The class of each request is read from the L1 map a cycle later and
// follows the requests in a queue of its own.
module fel_ingress_request
  import fel_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input slice_t i_slice_id,

    // Port open apart from the queue's room
    input logic i_open,

    // Direct request port
    input  logic       i_dreq_valid,
    output logic       o_dreq_ready,
    input  dreq_flit_t i_dreq_flit,

    // Class of each L1
    input l1_class_map_t i_l1_class,

    // Head of the queue
    output logic o_valid,
    output req_t o_head,
    input  logic i_pop,

    // First flit of a write waiting for its second
    output logic o_first_valid
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned REQ_W = $bits(req_t);

  // Error classification, opcode first, then slice, then alignment
  function automatic drsp_err_e classify(dreq_op_e op, amo_op_e amo, logic size64, slice_t slice,
                                         logic [2:0] low, slice_t slice_id);
    logic atomic;
    logic misaligned;
    drsp_err_e err;
    atomic     = op inside {DREQ_LL, DREQ_SC, DREQ_CAS, DREQ_AMO};
    misaligned = size64 ? (low != 3'd0) : (low[1:0] != 2'd0);
    err        = ERR_NONE;
    if (!(op inside {DREQ_RD, DREQ_WR, DREQ_LL, DREQ_SC, DREQ_CAS, DREQ_AMO})
        || (op == DREQ_AMO && amo > AMO_MAXU)) begin
      err = ERR_OPCODE;
    end else if (slice != slice_id) begin
      err = ERR_SLICE;
    end else if (atomic && misaligned) begin
      err = ERR_ALIGN;
    end
    return err;
  endfunction

  // Request from one flit
  req_t flit_req;

  always_comb begin
    flit_req = '0;
    flit_req.src = i_dreq_flit.src;
    flit_req.tid = i_dreq_flit.tid;
    flit_req.op = i_dreq_flit.op;
    flit_req.amo = i_dreq_flit.amo;
    flit_req.size64 = i_dreq_flit.size64;
    flit_req.line = i_dreq_flit.addr[ADDR_W-1:OFFSET_W];
    flit_req.offset = i_dreq_flit.addr[OFFSET_W-1:0];
    flit_req.err = classify(
      i_dreq_flit.op,
      i_dreq_flit.amo,
      i_dreq_flit.size64,
      i_dreq_flit.addr[OFFSET_W+:SLICE_W],
      i_dreq_flit.addr[2:0],
      i_slice_id
    );
    flit_req.part[0].beat = i_dreq_flit.beat;
    flit_req.part[0].be = i_dreq_flit.be;
    flit_req.part[0].data = i_dreq_flit.data;
  end

  // Two-flit write reassembly; the header and error come from the first flit
  logic dreq_fire;
  logic first_valid_r;
  // The first flit's request; its second part and two-flit flag stay zero, since the second flit
  // brings them, and so do its DMA fields, since a direct request has none
  req_t first_r;
  req_t dreq_in;
  logic dreq_push;
  logic dreq_full;
  logic dreq_open;

  assign dreq_open     = i_open && !dreq_full;
  assign o_dreq_ready  = dreq_open && i_rst_n;
  assign dreq_fire     = i_dreq_valid && dreq_open;
  assign dreq_push     = dreq_fire && (first_valid_r || i_dreq_flit.last);
  assign o_first_valid = first_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_valid_r <= 1'b0;
    end else if (dreq_fire) begin
      first_valid_r <= !first_valid_r && !i_dreq_flit.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dreq_fire && !first_valid_r) begin
      first_r <= flit_req;
    end
  end

  always_comb begin
    dreq_in = flit_req;
    if (first_valid_r) begin
      dreq_in         = first_r;
      dreq_in.two     = 1'b1;
      dreq_in.part[1] = flit_req.part[0];
    end
  end

  // Request queue, never searched
  logic                        dreq_valid;
  logic [REQ_W-1:0]            dreq_head_bits;
  // verilator lint_off UNUSEDSIGNAL
  logic [DEPTH-1:0]            dreq_occupied;
  logic [DEPTH-1:0][REQ_W-1:0] dreq_entries;
  // verilator lint_on UNUSEDSIGNAL

  // Direct requests, whose DMA fields are always zero in the queue
  fel_ingress_queue #(
      .WIDTH(REQ_W),
      .DEPTH(DEPTH)
  ) u_dreq_queue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (dreq_push),
      .i_data    (dreq_in),
      .o_full    (dreq_full),
      .i_pop     (i_pop),
      .o_valid   (dreq_valid),
      .o_data    (dreq_head_bits),
      .o_occupied(dreq_occupied),
      .o_entries (dreq_entries)
  );

  // Class of a direct request. We read the map in the cycle after the first flit, from its
  // registered id, to keep the 512-to-1 mux off the port. By then a one-flit request is already
  // queued, so the classes follow the requests one cycle late in a queue of their own, and the
  // head takes the late class directly when its own has not arrived yet.
  l1_id_t                              class_src_r;
  logic                                class_due_r;
  req_class_t                          class_now;
  req_class_t                          first_class_r;
  logic                                class_late_r;
  logic                                class_late_two_r;
  req_class_t                          class_late;
  logic                                class_valid;
  req_class_t                          class_head;
  logic                                class_push;
  logic                                class_pop;
  // verilator lint_off UNUSEDSIGNAL
  logic                                class_full;
  logic       [DEPTH-1:0]              class_occupied;
  logic       [DEPTH-1:0][CLASS_W-1:0] class_entries;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_due_r      <= 1'b0;
      class_late_r     <= 1'b0;
      class_late_two_r <= 1'b0;
    end else begin
      class_due_r      <= dreq_fire && !first_valid_r;
      class_late_r     <= dreq_push;
      class_late_two_r <= first_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dreq_fire && !first_valid_r) begin
      class_src_r <= i_dreq_flit.src;
    end
    if (class_due_r) begin
      first_class_r <= class_now;
    end
  end

  // Reduced builds have fewer L1s than ids, and an id past the last one takes class 0
  assign class_now  = (32'(class_src_r) < L1_COUNT) ? i_l1_class[class_src_r] : '0;
  assign class_late = class_late_two_r ? first_class_r : class_now;
  assign class_pop  = i_pop && class_valid;
  assign class_push = class_late_r && !(i_pop && !class_valid);

  fel_ingress_queue #(
      .WIDTH(CLASS_W),
      .DEPTH(DEPTH)
  ) u_class_queue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (class_push),
      .i_data    (class_late),
      .o_full    (class_full),
      .i_pop     (class_pop),
      .o_valid   (class_valid),
      .o_data    (class_head),
      .o_occupied(class_occupied),
      .o_entries (class_entries)
  );

  assign o_valid = dreq_valid;

  always_comb begin
    o_head           = req_t'(dreq_head_bits);
    o_head.req_class = class_valid ? class_head : class_late;
  end

`ifndef SYNTHESIS
  a_second_flit_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dreq_fire && first_valid_r |-> i_dreq_flit.last)
  else $error("fel_ingress_request: direct request longer than two flits");

  a_second_flit_same_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dreq_fire && first_valid_r |-> flit_req.src == first_r.src && flit_req.tid == first_r.tid)
  else $error("fel_ingress_request: second flit of a write from another request");

  // Every queued request has its class queued, or arriving in this cycle
  a_class_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      dreq_occupied
  ) == $countones(
      class_occupied
  ) + int'(class_late_r) && !(class_push && class_full))
  else $error("fel_ingress_request: request classes out of step with the request queue");
`endif

endmodule
