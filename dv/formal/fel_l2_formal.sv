// Formal harness of the slice: legal environment from free inputs, and the proof properties
//
// Every input of the slice is built from a free input of this module, so the same harness runs
// under the solver and under the simulator with random inputs. Illegal values are folded into
// legal ones rather than assumed away. Under FORMAL each property is an immediate assertion,
// otherwise it is its concurrent twin.
module fel_l2_formal
  import fel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Direct request L1 side
    input logic       i_dreq_valid,
    input dreq_flit_t i_dreq_flit,
    input logic       i_dreq_two,
    input logic       i_drsp_ready,

    // Coherence side
    input logic        i_creq_ready,
    input logic        i_cack_valid,
    input cack_flit_t  i_cack_flit,
    input logic        i_clnup_valid,
    input clnup_flit_t i_clnup_flit,

    // Memory side
    input logic                   i_axi_awready,
    input logic                   i_axi_wready,
    input logic                   i_axi_bvalid,
    input logic  [  AXI_ID_W-1:0] i_axi_bid,
    input logic  [           1:0] i_axi_bresp,
    input logic                   i_axi_arready,
    input logic                   i_axi_rvalid,
    input logic  [  AXI_ID_W-1:0] i_axi_rid,
    input data_t                  i_axi_rdata,
    input logic  [           1:0] i_axi_rresp,
    input logic  [AXI_USER_W-1:0] i_axi_ruser,

    // Register port
    input logic                  i_apb_start,
    input logic                  i_apb_pwrite,
    input logic [           7:0] i_apb_paddr,
    input logic [APB_DATA_W-1:0] i_apb_pwdata,
    input logic [           3:0] i_apb_pstrb,

    // DMA master
    input logic        i_dma_arvalid,
    input logic        i_dma_arid,
    input addr_t       i_dma_araddr,
    input logic  [7:0] i_dma_arlen,
    input logic  [2:0] i_dma_arsize,
    input logic  [1:0] i_dma_arburst,
    input logic        i_dma_rready,
    input logic        i_dma_awvalid,
    input logic        i_dma_awid,
    input addr_t       i_dma_awaddr,
    input logic  [7:0] i_dma_awlen,
    input logic  [2:0] i_dma_awsize,
    input logic  [1:0] i_dma_awburst,
    input logic        i_dma_wvalid,
    input data_t       i_dma_wdata,
    input be_t         i_dma_wstrb,
    input logic        i_dma_bready
);

  localparam int unsigned L1_N = L1_COUNT;
  localparam int unsigned TID_N = 1 << TID_W;
  localparam int unsigned AR_N = MSHR_N;
  localparam int unsigned AW_N = PWL_N;
  localparam int unsigned AR_ID_W = $clog2(AR_N);
  localparam int unsigned AW_ID_W = $clog2(AW_N);
  localparam int unsigned TAG_FREE_W = 2;
  localparam int unsigned ACCOUNT_W = 8;
  localparam slice_t SLICE = slice_t'(0);

  typedef logic [ACCOUNT_W-1:0] account_t;

  // Data values take no part in these properties, so the proof drives zero data to keep the
  // model small. Poison still comes in through RRESP and RUSER.
`ifdef FORMAL
  localparam bit ZERO_DATA = 1'b1;
`else
  localparam bit ZERO_DATA = 1'b0;
`endif

  // ---------------------------------------------------------------------
  // Restricted jobs
  // ---------------------------------------------------------------------
  // The one-line and story jobs keep the slice whole and fold the environment down, so that the
  // proof gets as deep as it can into a miss. Reset lasts one cycle, the memory and the networks never
  // stall, the APB port is idle, and reads and writes come from L1 0 or 1 to one line. Acks and
  // plain cleanups of that line stay free. The inputs are replaced by constants rather than
  // assumed, which lets the solver drop the logic behind them.
`ifdef FEL_FORMAL_STORY
  localparam bit ONE_LINE = 1'b1;
  localparam bit STORY = 1'b1;
`elsif FEL_FORMAL_STORY_ATOMIC
  localparam bit ONE_LINE = 1'b1;
  localparam bit STORY = 1'b1;
`elsif FEL_FORMAL_ONE_LINE
  localparam bit ONE_LINE = 1'b1;
  localparam bit STORY = 1'b0;
`elsif FEL_FORMAL_FLUSH
  localparam bit ONE_LINE = 1'b1;
  localparam bit STORY = 1'b0;
`elsif FEL_FORMAL_DMA
  localparam bit ONE_LINE = 1'b1;
  localparam bit STORY = 1'b0;
`else
  localparam bit ONE_LINE = 1'b0;
  localparam bit STORY = 1'b0;
`endif

  // The flush environment is the one-line one with L1 0 alone, reads of tid 0 only, no acks, and
  // a whole-cache flush that the APB port may start at any time
`ifdef FEL_FORMAL_FLUSH
  localparam bit FLUSH_ONLY = 1'b1;
`else
  localparam bit FLUSH_ONLY = 1'b0;
`endif
  // The DMA environment is the one-line one with a DMA master on the same line. The other proof
  // jobs tie the DMA port off, and the simulation drives it.
`ifdef FEL_FORMAL_DMA
  localparam bit DMA_ENV = 1'b1;
`else
  localparam bit DMA_ENV = 1'b0;
`endif
`ifdef FORMAL
  localparam bit DMA_MASTER = DMA_ENV;
`else
  localparam bit DMA_MASTER = 1'b1;
`endif

  localparam addr_t LINE_ADDR = addr_t'(0);
  localparam logic [7:0] FLUSH_CTRL_ADDR = 8'h20;

  // Which fixed sequence the story runs: the shared reads and write, or one atomic
  typedef enum logic {
    STORY_SHARED = 1'b0,
    STORY_ATOMIC = 1'b1
  } story_e;

`ifdef FEL_FORMAL_STORY_ATOMIC
  localparam story_e STORY_KIND = STORY_ATOMIC;
`else
  localparam story_e STORY_KIND = STORY_SHARED;
`endif

  logic                         started_r = 1'b0;
  logic        [           1:0] story_requests_r;
  logic                         story_cleanup_r;
  logic                         story_copy_r;
  logic        [  L1_COUNT-1:0] ack_owed_r;
  ctab_idx_t   [  L1_COUNT-1:0] ack_idx_r;
  logic                         ack_taken_r;

  logic                         env_rst_n;
  logic                         env_dreq_valid;
  logic                         env_drsp_ready;
  logic                         env_creq_ready;
  logic                         env_axi_arready;
  logic                         env_axi_rvalid;
  logic        [           1:0] env_axi_rresp;
  logic        [AXI_USER_W-1:0] env_axi_ruser;
  logic                         env_apb_start;
  logic                         env_apb_pwrite;
  logic        [           7:0] env_apb_paddr;
  logic        [APB_DATA_W-1:0] env_apb_pwdata;
  logic        [           3:0] env_apb_pstrb;
  logic                         env_dreq_two;
  logic                         env_cack_valid;
  logic                         env_clnup_valid;
  dreq_flit_t                   env_dreq_flit;
  clnup_flit_t                  env_clnup_flit;
  cack_flit_t                   env_cack_flit;

  always_comb begin
    env_rst_n       = i_rst_n;
    env_dreq_valid  = i_dreq_valid;
    env_drsp_ready  = i_drsp_ready;
    env_creq_ready  = i_creq_ready;
    env_axi_arready = i_axi_arready;
    env_axi_rvalid  = i_axi_rvalid;
    env_axi_rresp   = i_axi_rresp;
    env_axi_ruser   = i_axi_ruser;
    env_apb_start   = i_apb_start;
    env_apb_pwrite  = i_apb_pwrite;
    env_apb_paddr   = i_apb_paddr;
    env_apb_pwdata  = i_apb_pwdata;
    env_apb_pstrb   = i_apb_pstrb;
    env_dreq_two    = i_dreq_two;
    env_cack_valid  = i_cack_valid;
    env_clnup_valid = i_clnup_valid;
    env_dreq_flit   = i_dreq_flit;
    env_clnup_flit  = i_clnup_flit;
    env_cack_flit   = i_cack_flit;
    if (ONE_LINE) begin
      env_rst_n           = started_r;
      env_drsp_ready      = 1'b1;
      env_creq_ready      = 1'b1;
      env_axi_arready     = 1'b1;
      env_axi_rvalid      = 1'b1;
      env_axi_rresp       = 2'b00;
      env_axi_ruser       = '0;
      env_apb_start       = 1'b0;
      env_dreq_two        = 1'b0;

      // Single-flit reads and writes
      env_dreq_flit       = '0;
      env_dreq_flit.src   = l1_id_t'(i_dreq_flit.src[0]);
      env_dreq_flit.tid   = i_dreq_flit.tid;
      env_dreq_flit.op    = i_dreq_flit.op[0] ? DREQ_WR : DREQ_RD;
      env_dreq_flit.addr  = LINE_ADDR;
      env_dreq_flit.be    = i_dreq_flit.be;

      // Plain cleanups of the one line
      env_clnup_flit      = '0;
      env_clnup_flit.src  = l1_id_t'(i_clnup_flit.src[0]);
      env_clnup_flit.line = LINE_ADDR[ADDR_W-1:OFFSET_W];
    end

    // In the DMA jobs L1 0 alone reads the line, with tid 0, and sends no ack, so that a DMA
    // write meets a registered copy
    if (DMA_ENV) begin
      env_dreq_flit.src  = l1_id_t'(0);
      env_dreq_flit.tid  = tid_t'(0);
      env_dreq_flit.op   = DREQ_RD;
      env_dreq_flit.be   = '0;
      env_cack_valid     = 1'b0;
      env_clnup_flit.src = l1_id_t'(0);
    end

    if (FLUSH_ONLY) begin
      env_apb_start      = i_apb_start;
      env_apb_pwrite     = 1'b1;
      env_apb_paddr      = FLUSH_CTRL_ADDR;
      env_apb_pwdata     = APB_DATA_W'(1);
      env_apb_pstrb      = 4'b0001;
      env_dreq_flit.src  = l1_id_t'(0);
      env_dreq_flit.tid  = tid_t'(0);
      env_dreq_flit.op   = DREQ_RD;
      env_dreq_flit.be   = '0;
      env_cack_valid     = 1'b0;
      env_clnup_flit.src = l1_id_t'(0);
    end

    // The story: L1 0 reads, L1 1 reads and L1 0 writes, each as early as the slice takes it.
    // The lowest L1 that owes an ack sends it at once, and L1 1 drops its copy as soon as it
    // has it. Only the data and the AXI write side are left free.
    if (STORY) begin
      env_dreq_valid    = story_requests_r != 2'd3;
      env_dreq_flit.src = l1_id_t'(story_requests_r == 2'd1);
      env_dreq_flit.tid = tid_t'(story_requests_r == 2'd2);
      env_dreq_flit.op  = (story_requests_r == 2'd2) ? DREQ_WR : DREQ_RD;
      env_dreq_flit.be  = '1;
      if (STORY_KIND == STORY_ATOMIC) begin
        env_dreq_valid       = story_requests_r == 2'd0;
        env_dreq_flit.src    = l1_id_t'(0);
        env_dreq_flit.tid    = tid_t'(0);
        env_dreq_flit.op     = DREQ_AMO;
        env_dreq_flit.amo    = AMO_ADD;
        env_dreq_flit.size64 = 1'b1;
        env_dreq_flit.be     = '0;
      end
      env_cack_flit.src  = ack_owed_r[0] ? l1_id_t'(0) : ack_owed_r[1] ? l1_id_t'(1) : l1_id_t'(2);
      env_cack_flit.idx  = ack_idx_r[env_cack_flit.src];
      env_cack_valid     = ack_owed_r != '0;
      env_clnup_valid    = story_copy_r && !story_cleanup_r;
      env_clnup_flit.src = l1_id_t'(1);
    end
  end

  // Reset seen since the start, so that the harness state is known
  logic checking;

  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      started_r <= 1'b1;
    end
  end

  assign checking = started_r && env_rst_n;

`ifdef FORMAL
  always_comb begin
    if (!started_r) begin
      assume (!env_rst_n);
    end
  end
`endif

  // Slice ports
  logic                       dreq_valid;
  logic                       dreq_ready;
  dreq_flit_t                 dreq_flit;
  logic                       drsp_valid;
  drsp_flit_t                 drsp_flit;
  logic                       creq_valid;
  creq_flit_t                 creq_flit;
  logic                       cack_valid;
  logic                       cack_ready;
  cack_flit_t                 cack_flit;
  logic                       clnup_valid;
  logic                       clnup_ready;
  clnup_flit_t                clnup_flit;
  logic                       awvalid;
  logic        [AXI_ID_W-1:0] awid;
  addr_t                      awaddr;
  logic                       wvalid;
  logic                       wlast;
  logic                       bvalid;
  logic                       bready;
  logic        [AXI_ID_W-1:0] bid;
  logic                       arvalid;
  logic        [AXI_ID_W-1:0] arid;
  addr_t                      araddr;
  logic                       rvalid;
  logic                       rready;
  logic        [AXI_ID_W-1:0] rid;
  logic                       rlast;
  logic                       psel;
  logic                       penable;
  logic                       pready;
  logic                       irq;

  // Legal line of this slice from free bits
  function automatic addr_t legal_addr(addr_t raw);
    addr_t addr;
    addr = '0;
    addr[OFFSET_W-1:0] = raw[OFFSET_W-1:0];
    addr[OFFSET_W+:SLICE_W] = SLICE;
    addr[OFFSET_W+SLICE_W+:SET_W] = raw[OFFSET_W+SLICE_W+:SET_W];
    addr[OFFSET_W+SLICE_W+SET_W+:TAG_FREE_W] = raw[OFFSET_W+SLICE_W+SET_W+:TAG_FREE_W];
    return addr;
  endfunction

  function automatic l1_id_t legal_l1(l1_id_t raw);
    return (32'(raw) < L1_N) ? raw : l1_id_t'(0);
  endfunction

  function automatic line_t clnup_line(line_t raw);
    addr_t addr;
    addr = legal_addr({raw, {OFFSET_W{1'b0}}});
    return addr[ADDR_W-1:OFFSET_W];
  endfunction

  // Fields a request does not use are zero
  function automatic dreq_flit_t legal_request(dreq_flit_t raw);
    dreq_flit_t flit;
    flit      = '0;
    flit.src  = legal_l1(raw.src);
    flit.tid  = raw.tid;
    flit.op   = raw.op;
    flit.addr = legal_addr(raw.addr);
    flit.last = 1'b1;
    case (raw.op)
      DREQ_WR: begin
        flit.beat = raw.beat;
        flit.be   = raw.be;
        flit.data = raw.data;
      end
      DREQ_LL: flit.size64 = raw.size64;
      DREQ_SC: begin
        flit.size64 = raw.size64;
        flit.data[63:0] = raw.data[63:0];
      end
      DREQ_CAS: begin
        flit.size64 = raw.size64;
        flit.data   = raw.data;
      end
      DREQ_AMO: begin
        flit.size64 = raw.size64;
        flit.amo = raw.amo;
        flit.data[63:0] = raw.data[63:0];
      end
      default: ;
    endcase
    return flit;
  endfunction

  // ---------------------------------------------------------------------
  // Direct requests
  // ---------------------------------------------------------------------
  logic       [L1_N-1:0][TID_N-1:0] outstanding_r;
  dreq_op_e   [L1_N-1:0][TID_N-1:0] request_op_r;
  beat_t      [L1_N-1:0][TID_N-1:0] next_beat_r;
  logic                             dreq_held_r;
  dreq_flit_t                       dreq_held_flit_r;
  logic                             second_r;
  dreq_flit_t                       first_flit_r;
  dreq_flit_t                       offer;
  logic                             offer_free;
  logic                             dreq_take;
  logic                             drsp_take;
  logic                             rsp_done;

  dreq_flit_t                       raw_request;
  data_t                            axi_rdata;

  always_comb begin
    raw_request = env_dreq_flit;
    if (ZERO_DATA) begin
      raw_request.data = '0;
    end
  end

  assign axi_rdata = ZERO_DATA ? '0 : i_axi_rdata;

  always_comb begin
    offer = legal_request(raw_request);
    if (second_r) begin
      offer.src  = first_flit_r.src;
      offer.tid  = first_flit_r.tid;
      offer.op   = DREQ_WR;
      offer.addr = first_flit_r.addr;
      offer.beat = env_dreq_flit.beat;
      offer.be   = env_dreq_flit.be;
      offer.data = raw_request.data;
    end else if (offer.op == DREQ_WR) begin
      offer.last = !env_dreq_two;
    end
  end

  // A tid is reused only after the last flit of its response
  assign offer_free = second_r || !outstanding_r[offer.src][offer.tid];
  assign dreq_valid = dreq_held_r || (env_dreq_valid && offer_free);
  assign dreq_flit  = dreq_held_r ? dreq_held_flit_r : offer;
  assign dreq_take  = dreq_valid && dreq_ready;
  assign drsp_take  = drsp_valid && env_drsp_ready;
  assign rsp_done   = drsp_take && drsp_flit.last;

  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      dreq_held_r <= 1'b0;
      second_r    <= 1'b0;
    end else begin
      dreq_held_r <= dreq_valid && !dreq_ready;
      if (dreq_take) begin
        second_r <= !dreq_flit.last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    dreq_held_flit_r <= dreq_flit;
    if (dreq_take && !second_r) begin
      first_flit_r <= dreq_flit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned l1 = 0; l1 < L1_N; l1++) begin
      for (int unsigned tid = 0; tid < TID_N; tid++) begin
        if (!env_rst_n) begin
          outstanding_r[l1][tid] <= 1'b0;
          next_beat_r[l1][tid]   <= '0;
        end else begin
          if (dreq_take && dreq_flit.last && 32'(dreq_flit.src) == l1 && 32'(dreq_flit.tid) == tid) begin
            outstanding_r[l1][tid] <= 1'b1;
            request_op_r[l1][tid]  <= dreq_flit.op;
            next_beat_r[l1][tid]   <= '0;
          end
          if (drsp_take && 32'(drsp_flit.dst) == l1 && 32'(drsp_flit.tid) == tid) begin
            next_beat_r[l1][tid] <= drsp_flit.beat + beat_t'(1);
            if (drsp_flit.last) begin
              outstanding_r[l1][tid] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Response kind of each request kind
  function automatic logic response_fits(dreq_op_e request, drsp_flit_t flit);
    if (flit.op == DRSP_ERROR) return flit.beat == '0 && flit.last;
    case (request)
      DREQ_RD: return flit.op == DRSP_LINE && flit.last == (flit.beat == beat_t'(BEATS - 1));
      DREQ_WR: return flit.op == DRSP_WACK && flit.beat == '0 && flit.last;
      DREQ_LL: return flit.op == DRSP_LL && flit.beat == '0 && flit.last;
      DREQ_SC: return flit.op == DRSP_SC && flit.beat == '0 && flit.last;
      DREQ_CAS, DREQ_AMO: return flit.op == DRSP_ATOMIC && flit.beat == '0 && flit.last;
      default: return 1'b0;
    endcase
  endfunction

  logic rsp_expected;

  always_comb begin
    rsp_expected = 1'b0;
    if (32'(drsp_flit.dst) < L1_N) begin
      rsp_expected = outstanding_r[drsp_flit.dst][drsp_flit.tid] &&
          drsp_flit.beat == next_beat_r[drsp_flit.dst][drsp_flit.tid] &&
          response_fits(request_op_r[drsp_flit.dst][drsp_flit.tid], drsp_flit);
    end
  end

  // ---------------------------------------------------------------------
  // Acknowledgments and cleanups, free apart from the channel rules
  // ---------------------------------------------------------------------
  logic        cack_held_r;
  cack_flit_t  cack_held_flit_r;
  logic        clnup_held_r;
  clnup_flit_t clnup_held_flit_r;
  cack_flit_t  cack_offer;
  clnup_flit_t clnup_offer;

  always_comb begin
    cack_offer       = env_cack_flit;
    cack_offer.src   = legal_l1(env_cack_flit.src);
    clnup_offer      = env_clnup_flit;
    clnup_offer.src  = legal_l1(env_clnup_flit.src);
    clnup_offer.line = clnup_line(env_clnup_flit.line);
    if (!env_clnup_flit.answer) begin
      clnup_offer.idx = '0;
    end
  end

  assign cack_valid  = cack_held_r || env_cack_valid;
  assign cack_flit   = cack_held_r ? cack_held_flit_r : cack_offer;
  assign clnup_valid = clnup_held_r || env_clnup_valid;
  assign clnup_flit  = clnup_held_r ? clnup_held_flit_r : clnup_offer;

  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      cack_held_r  <= 1'b0;
      clnup_held_r <= 1'b0;
    end else begin
      cack_held_r  <= cack_valid && !cack_ready;
      clnup_held_r <= clnup_valid && !clnup_ready;
    end
    cack_held_flit_r  <= cack_flit;
    clnup_held_flit_r <= clnup_flit;
  end

  // Story progress
  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      story_requests_r <= '0;
      story_cleanup_r  <= 1'b0;
      story_copy_r     <= 1'b0;
      ack_owed_r       <= '0;
      ack_taken_r      <= 1'b0;
    end else begin
      if (dreq_take) begin
        story_requests_r <= story_requests_r + 2'd1;
      end
      if (clnup_valid && clnup_ready) begin
        story_cleanup_r <= 1'b1;
      end
      if (rsp_done && drsp_flit.op == DRSP_LINE && drsp_flit.dst == l1_id_t'(1)) begin
        story_copy_r <= 1'b1;
      end
      if (cack_valid && cack_ready) begin
        ack_owed_r[cack_flit.src] <= 1'b0;
        ack_taken_r <= 1'b1;
      end
      if (creq_valid && env_creq_ready && creq_flit.op == CREQ_UPDATE) begin
        ack_owed_r[creq_flit.dst] <= 1'b1;
      end
    end
    if (creq_valid && env_creq_ready) begin
      ack_idx_r[creq_flit.dst] <= creq_flit.idx;
    end
  end

  // ---------------------------------------------------------------------
  // Memory side: four R beats per read, a B only after the AW and its W burst
  // ---------------------------------------------------------------------
  logic  [   AR_N-1:0] ar_open_r;
  line_t [   AR_N-1:0] ar_line_r;
  beat_t [   AR_N-1:0] r_beat_r;
  logic  [   AW_N-1:0] aw_open_r;
  logic  [        2:0] w_lead_r;
  logic                w_covered;
  logic  [AR_ID_W-1:0] r_pick;
  logic  [AW_ID_W-1:0] b_pick;
  logic                ar_take;
  logic                aw_take;
  logic                w_burst_end;

  // The story returns the lowest open read
  always_comb begin
    r_pick = i_axi_rid[AR_ID_W-1:0];
    if (STORY) begin
      r_pick = '0;
      for (int k = AR_N - 1; k >= 0; k--) begin
        if (ar_open_r[k]) begin
          r_pick = AR_ID_W'(k);
        end
      end
    end
  end

  assign b_pick = i_axi_bid[AW_ID_W-1:0];
  assign rvalid = env_axi_rvalid && ar_open_r[r_pick];
  assign rid = AXI_ID_W'(r_pick);
  assign rlast = r_beat_r[r_pick] == beat_t'(BEATS - 1);
  assign ar_take = arvalid && env_axi_arready;
  assign aw_take = awvalid && i_axi_awready;
  assign w_burst_end = wvalid && i_axi_wready && wlast;

  // Every accepted AW has had its W burst, since W bursts follow AW order
  assign w_covered = !w_lead_r[2];
  assign bvalid = i_axi_bvalid && aw_open_r[b_pick] && w_covered;
  assign bid = AXI_ID_W'(b_pick);

  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      ar_open_r <= '0;
      aw_open_r <= '0;
      w_lead_r  <= '0;
      r_beat_r  <= '0;
    end else begin
      if (ar_take) begin
        ar_open_r[arid[AR_ID_W-1:0]] <= 1'b1;
        ar_line_r[arid[AR_ID_W-1:0]] <= araddr[ADDR_W-1:OFFSET_W];
        r_beat_r[arid[AR_ID_W-1:0]]  <= '0;
      end
      if (rvalid && rready) begin
        r_beat_r[r_pick] <= r_beat_r[r_pick] + beat_t'(1);
        if (rlast) begin
          ar_open_r[r_pick] <= 1'b0;
        end
      end
      if (aw_take) begin
        aw_open_r[awid[AW_ID_W-1:0]] <= 1'b1;
      end
      if (bvalid && bready) begin
        aw_open_r[b_pick] <= 1'b0;
      end
      w_lead_r <= w_lead_r + 3'(w_burst_end) - 3'(aw_take);
    end
  end

  // ---------------------------------------------------------------------
  // APB: setup, then one access cycle (the slice has no wait states)
  // ---------------------------------------------------------------------
  logic                  access_r;
  logic                  apb_write_r;
  logic [APB_ADDR_W-1:0] apb_addr_r;
  logic [APB_DATA_W-1:0] apb_wdata_r;
  logic [           3:0] apb_strb_r;

  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      psel     <= 1'b0;
      access_r <= 1'b0;
    end else if (psel && !access_r) begin
      access_r <= 1'b1;
    end else if (!psel || pready) begin
      psel     <= env_apb_start;
      access_r <= 1'b0;
    end
    if (!psel || (access_r && pready)) begin
      apb_write_r <= env_apb_pwrite;
      apb_addr_r  <= APB_ADDR_W'({env_apb_paddr[7:2], 2'b00});
      apb_wdata_r <= env_apb_pwdata;
      apb_strb_r  <= env_apb_pstrb;
    end
  end

  assign penable = access_r;


  // ---------------------------------------------------------------------
  // DMA master: bursts inside one line, held until taken
  // ---------------------------------------------------------------------
  // Bursts use ARID and AWID 0 or 1, and any shape, so refused bursts come too. The address is
  // a line of the slice or, with its slice bit set, the same line of slice 1. W beats may come
  // before their AW. In the DMA jobs every burst is an INCR of one to four 16-byte beats on line
  // 0, from any beat of the line, so that bursts past the line's end are refused too.
  localparam int unsigned DMA_RD_N = DMA_RBUF_N;
  localparam int unsigned DMA_WR_N = DMA_WBUF_N;

  typedef logic [DMA_ID_W-1:0] dma_id_t;

  typedef struct packed {
    dma_id_t    id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } dma_burst_t;

  function automatic dma_burst_t legal_burst(logic id, addr_t raw_addr, logic [7:0] raw_len,
                                             logic [2:0] size, logic [1:0] burst);
    dma_burst_t legal;
    legal.id = dma_id_t'(id);
    legal.addr = legal_addr(raw_addr);
    legal.addr[OFFSET_W] = raw_addr[OFFSET_W];
    legal.len = {4'd0, raw_len[3:0]};
    legal.size = size;
    legal.burst = burst;
    if (DMA_ENV) begin
      legal.addr = LINE_ADDR;
      legal.addr[OFFSET_W-1-:2] = raw_addr[OFFSET_W-1-:2];
      legal.addr[OFFSET_W] = raw_addr[OFFSET_W];
      legal.len = {6'd0, raw_len[1:0]};
      legal.size = 3'd4;
      legal.burst = 2'b01;
    end
    return legal;
  endfunction

  logic             dma_ar_held_r;
  dma_burst_t       dma_ar_held_burst_r;
  dma_burst_t       dma_ar;
  logic             dma_arvalid;
  logic             dma_arready;
  logic             dma_rvalid;
  logic             dma_rready;
  dma_id_t          dma_rid;
  logic       [1:0] dma_rresp;
  logic             dma_rlast;
  logic             dma_aw_held_r;
  dma_burst_t       dma_aw_held_burst_r;
  dma_burst_t       dma_aw;
  logic             dma_awvalid;
  logic             dma_awready;
  logic             dma_w_held_r;
  be_t              dma_w_held_strb_r;
  data_t            dma_w_held_data_r;
  logic             dma_w_held_last_r;
  logic             dma_wvalid;
  logic             dma_wready;
  be_t              dma_wstrb;
  data_t            dma_wdata;
  logic             dma_wlast;
  logic             dma_bvalid;
  logic             dma_bready;
  dma_id_t          dma_bid;
  logic       [1:0] dma_bresp;

  assign dma_ar = dma_ar_held_r ? dma_ar_held_burst_r : legal_burst(
      i_dma_arid, i_dma_araddr, i_dma_arlen, i_dma_arsize, i_dma_arburst
  );
  assign dma_arvalid = DMA_MASTER && (dma_ar_held_r || i_dma_arvalid);
  assign dma_rready = !DMA_MASTER || i_dma_rready;
  assign dma_aw = dma_aw_held_r ? dma_aw_held_burst_r : legal_burst(
      i_dma_awid, i_dma_awaddr, i_dma_awlen, i_dma_awsize, i_dma_awburst
  );
  assign dma_awvalid = DMA_MASTER && (dma_aw_held_r || i_dma_awvalid);
  assign dma_wvalid = DMA_MASTER && (dma_w_held_r || i_dma_wvalid);
  assign dma_wstrb = dma_w_held_r ? dma_w_held_strb_r : i_dma_wstrb;
  assign dma_wdata = dma_w_held_r ? dma_w_held_data_r : ZERO_DATA ? '0 : i_dma_wdata;
  assign dma_bready = !DMA_MASTER || i_dma_bready;

  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      dma_ar_held_r <= 1'b0;
      dma_aw_held_r <= 1'b0;
      dma_w_held_r  <= 1'b0;
    end else begin
      dma_ar_held_r <= dma_arvalid && !dma_arready;
      dma_aw_held_r <= dma_awvalid && !dma_awready;
      dma_w_held_r  <= dma_wvalid && !dma_wready;
    end
    dma_ar_held_burst_r <= dma_ar;
    dma_aw_held_burst_r <= dma_aw;
    dma_w_held_strb_r   <= dma_wstrb;
    dma_w_held_data_r   <= dma_wdata;
    dma_w_held_last_r   <= dma_wlast;
  end

  // The master's own record of its bursts in flight, with the response that the interface's
  // burst rules give each one. An R beat belongs to the oldest read of its ARID, W beats to the
  // oldest write still short of beats, and a B to the oldest write of its AWID.
  logic    [        DMA_RD_N-1:0]               dma_rd_used_r;
  logic    [        DMA_RD_N-1:0][DMA_RD_N-1:0] dma_rd_older_r;
  dma_id_t [        DMA_RD_N-1:0]               dma_rd_id_r;
  logic    [        DMA_RD_N-1:0][         7:0] dma_rd_len_r;
  logic    [        DMA_RD_N-1:0][         1:0] dma_rd_resp_r;
  logic    [        DMA_RD_N-1:0][         7:0] dma_rd_sent_r;
  logic    [        DMA_WR_N-1:0]               dma_wr_used_r;
  logic    [        DMA_WR_N-1:0][DMA_WR_N-1:0] dma_wr_older_r;
  dma_id_t [        DMA_WR_N-1:0]               dma_wr_id_r;
  logic    [        DMA_WR_N-1:0][         7:0] dma_wr_len_r;
  logic    [        DMA_WR_N-1:0][         1:0] dma_wr_resp_r;
  logic    [        DMA_WR_N-1:0][         8:0] dma_wr_beats_r;

  logic                                         dma_ar_take;
  logic                                         dma_r_take;
  logic                                         dma_aw_take;
  logic                                         dma_w_take;
  logic                                         dma_b_take;
  logic                                         dma_rd_room;
  logic                                         dma_rd_owned;
  logic    [$clog2(DMA_RD_N)-1:0]               dma_rd_owner;
  logic    [$clog2(DMA_RD_N)-1:0]               dma_rd_alloc;
  logic    [        DMA_RD_N-1:0]               dma_rd_part_sent;
  logic    [        DMA_RD_N-1:0]               dma_rd_used_nxt;
  logic                                         dma_wr_room;
  logic                                         dma_w_owned;
  logic    [$clog2(DMA_WR_N)-1:0]               dma_w_owner;
  logic                                         dma_b_owned;
  logic    [$clog2(DMA_WR_N)-1:0]               dma_b_owner;
  logic    [$clog2(DMA_WR_N)-1:0]               dma_wr_alloc;
  logic    [        DMA_WR_N-1:0]               dma_wr_used_nxt;

  assign dma_ar_take = dma_arvalid && dma_arready;
  assign dma_r_take  = dma_rvalid && dma_rready;
  assign dma_aw_take = dma_awvalid && dma_awready;
  assign dma_w_take  = dma_wvalid && dma_wready;
  assign dma_b_take  = dma_bvalid && dma_bready;

  always_comb begin
    logic [DMA_RD_N-1:0] rd_waiting;
    logic [DMA_WR_N-1:0] w_waiting;
    logic [DMA_WR_N-1:0] b_waiting;
    dma_rd_room  = 1'b0;
    dma_rd_alloc = '0;
    dma_rd_owned = 1'b0;
    dma_rd_owner = '0;
    for (int k = DMA_RD_N - 1; k >= 0; k--) begin
      rd_waiting[k] = dma_rd_used_r[k] && dma_rd_id_r[k] == dma_rid;
      dma_rd_part_sent[k] = dma_rd_used_r[k] && dma_rd_sent_r[k] != '0;
      if (!dma_rd_used_r[k]) begin
        dma_rd_room  = 1'b1;
        dma_rd_alloc = ($clog2(DMA_RD_N))'(k);
      end
    end
    for (int unsigned k = 0; k < DMA_RD_N; k++) begin
      if (rd_waiting[k] && (dma_rd_older_r[k] & rd_waiting) == '0) begin
        dma_rd_owned = 1'b1;
        dma_rd_owner = ($clog2(DMA_RD_N))'(k);
      end
    end
    dma_rd_used_nxt = dma_rd_used_r;
    if (dma_r_take && dma_rd_owned && dma_rd_sent_r[dma_rd_owner] == dma_rd_len_r[dma_rd_owner]) begin
      dma_rd_used_nxt[dma_rd_owner] = 1'b0;
    end

    dma_wr_room  = 1'b0;
    dma_wr_alloc = '0;
    dma_w_owned  = 1'b0;
    dma_w_owner  = '0;
    dma_b_owned  = 1'b0;
    dma_b_owner  = '0;
    for (int k = DMA_WR_N - 1; k >= 0; k--) begin
      w_waiting[k] = dma_wr_used_r[k] && dma_wr_beats_r[k] <= 9'(dma_wr_len_r[k]);
      b_waiting[k] = dma_wr_used_r[k] && dma_wr_id_r[k] == dma_bid;
      if (!dma_wr_used_r[k]) begin
        dma_wr_room  = 1'b1;
        dma_wr_alloc = ($clog2(DMA_WR_N))'(k);
      end
    end
    for (int unsigned k = 0; k < DMA_WR_N; k++) begin
      if (w_waiting[k] && (dma_wr_older_r[k] & w_waiting) == '0) begin
        dma_w_owned = 1'b1;
        dma_w_owner = ($clog2(DMA_WR_N))'(k);
      end
      if (b_waiting[k] && (dma_wr_older_r[k] & b_waiting) == '0) begin
        dma_b_owned = 1'b1;
        dma_b_owner = ($clog2(DMA_WR_N))'(k);
      end
    end
    dma_wr_used_nxt = dma_wr_used_r;
    if (dma_b_take && dma_b_owned) begin
      dma_wr_used_nxt[dma_b_owner] = 1'b0;
    end
  end

  // WLAST is what the master knows when it first offers the beat, and it is held with the beat
  assign dma_wlast = dma_w_held_r ? dma_w_held_last_r :
      dma_w_owned && dma_wr_beats_r[dma_w_owner] == 9'(dma_wr_len_r[dma_w_owner]);

  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      dma_rd_used_r  <= '0;
      dma_rd_older_r <= '0;
      dma_wr_used_r  <= '0;
      dma_wr_older_r <= '0;
    end else begin
      dma_rd_used_r <= dma_rd_used_nxt;
      dma_wr_used_r <= dma_wr_used_nxt;
      for (int unsigned k = 0; k < DMA_RD_N; k++) begin
        dma_rd_older_r[k] <= dma_rd_older_r[k] & dma_rd_used_nxt;
      end
      for (int unsigned k = 0; k < DMA_WR_N; k++) begin
        dma_wr_older_r[k] <= dma_wr_older_r[k] & dma_wr_used_nxt;
      end
      if (dma_ar_take && dma_rd_room) begin
        dma_rd_used_r[dma_rd_alloc]  <= 1'b1;
        dma_rd_older_r[dma_rd_alloc] <= dma_rd_used_nxt;
      end
      if (dma_aw_take && dma_wr_room) begin
        dma_wr_used_r[dma_wr_alloc]  <= 1'b1;
        dma_wr_older_r[dma_wr_alloc] <= dma_wr_used_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dma_r_take && dma_rd_owned) begin
      dma_rd_sent_r[dma_rd_owner] <= dma_rd_sent_r[dma_rd_owner] + 8'd1;
    end
    if (dma_ar_take) begin
      dma_rd_id_r[dma_rd_alloc] <= dma_ar.id;
      dma_rd_len_r[dma_rd_alloc] <= dma_ar.len;
      dma_rd_resp_r[dma_rd_alloc] <= fel_formal_pkg::dma_burst_resp(
          SLICE, dma_ar.addr, dma_ar.len, dma_ar.size, dma_ar.burst
      );
      dma_rd_sent_r[dma_rd_alloc] <= '0;
    end
    if (dma_w_take && dma_w_owned) begin
      dma_wr_beats_r[dma_w_owner] <= dma_wr_beats_r[dma_w_owner] + 9'd1;
    end
    if (dma_aw_take) begin
      dma_wr_id_r[dma_wr_alloc] <= dma_aw.id;
      dma_wr_len_r[dma_wr_alloc] <= dma_aw.len;
      dma_wr_resp_r[dma_wr_alloc] <= fel_formal_pkg::dma_burst_resp(
          SLICE, dma_aw.addr, dma_aw.len, dma_aw.size, dma_aw.burst
      );
      dma_wr_beats_r[dma_wr_alloc] <= '0;
    end
  end

  // An R beat is the next of the oldest read of its ARID, RLAST on its last beat alone, with
  // the read's error if refused and OKAY or SLVERR otherwise, and bursts do not interleave. A B
  // answers the oldest write of its AWID once all its W beats are in, with the write's response.
  // The slice takes no more bursts than its buffer lines and no W beat without a write for it.
  logic dma_r_expected;
  logic dma_b_expected;
  logic dma_taken_legal;

  assign dma_r_expected = !dma_rvalid || (dma_rd_owned &&
      dma_rlast == (dma_rd_sent_r[dma_rd_owner] == dma_rd_len_r[dma_rd_owner]) &&
      (dma_rd_resp_r[dma_rd_owner] != 2'b00 ? dma_rresp == dma_rd_resp_r[dma_rd_owner] :
       dma_rresp inside {2'b00, 2'b10}) &&
      (dma_rd_part_sent & ~(DMA_RD_N'(1) << dma_rd_owner)) == '0);
  assign dma_b_expected = !dma_bvalid || (dma_b_owned &&
      dma_wr_beats_r[dma_b_owner] == 9'(dma_wr_len_r[dma_b_owner]) + 9'd1 &&
      dma_bresp == dma_wr_resp_r[dma_b_owner]);
  assign dma_taken_legal = (!dma_ar_take || dma_rd_room) && (!dma_aw_take || dma_wr_room) &&
      (!dma_w_take || dma_w_owned);

  // ---------------------------------------------------------------------
  // Slice
  // ---------------------------------------------------------------------
  fel_l2 u_l2 (
      .i_clk         (i_clk),
      .i_rst_n       (env_rst_n),
      .i_slice_id    (SLICE),
      .i_dreq_valid  (dreq_valid),
      .o_dreq_ready  (dreq_ready),
      .i_dreq_flit   (dreq_flit),
      .o_drsp_valid  (drsp_valid),
      .i_drsp_ready  (env_drsp_ready),
      .o_drsp_flit   (drsp_flit),
      .o_creq_valid  (creq_valid),
      .i_creq_ready  (env_creq_ready),
      .o_creq_flit   (creq_flit),
      .i_cack_valid  (cack_valid),
      .o_cack_ready  (cack_ready),
      .i_cack_flit   (cack_flit),
      .i_clnup_valid (clnup_valid),
      .o_clnup_ready (clnup_ready),
      .i_clnup_flit  (clnup_flit),
      .o_axi_awvalid (awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (awid),
      .o_axi_awaddr  (awaddr),
      .o_axi_awlen   (),
      .o_axi_awsize  (),
      .o_axi_awburst (),
      .o_axi_awcache (),
      .o_axi_awprot  (),
      .o_axi_wvalid  (wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (),
      .o_axi_wstrb   (),
      .o_axi_wlast   (wlast),
      .o_axi_wuser   (),
      .i_axi_bvalid  (bvalid),
      .o_axi_bready  (bready),
      .i_axi_bid     (bid),
      .i_axi_bresp   (i_axi_bresp),
      .o_axi_arvalid (arvalid),
      .i_axi_arready (env_axi_arready),
      .o_axi_arid    (arid),
      .o_axi_araddr  (araddr),
      .o_axi_arlen   (),
      .o_axi_arsize  (),
      .o_axi_arburst (),
      .o_axi_arcache (),
      .o_axi_arprot  (),
      .i_axi_rvalid  (rvalid),
      .o_axi_rready  (rready),
      .i_axi_rid     (rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (env_axi_rresp),
      .i_axi_rlast   (rlast),
      .i_axi_ruser   (env_axi_ruser),
      .i_dma_awvalid (dma_awvalid),
      .o_dma_awready (dma_awready),
      .i_dma_awid    (dma_aw.id),
      .i_dma_awaddr  (dma_aw.addr),
      .i_dma_awlen   (dma_aw.len),
      .i_dma_awsize  (dma_aw.size),
      .i_dma_awburst (dma_aw.burst),
      .i_dma_awlock  (1'b0),
      .i_dma_awcache ('0),
      .i_dma_awprot  ('0),
      .i_dma_awqos   ('0),
      .i_dma_awregion('0),
      .i_dma_wvalid  (dma_wvalid),
      .o_dma_wready  (dma_wready),
      .i_dma_wdata   (dma_wdata),
      .i_dma_wstrb   (dma_wstrb),
      .i_dma_wlast   (dma_wlast),
      .o_dma_bvalid  (dma_bvalid),
      .i_dma_bready  (dma_bready),
      .o_dma_bid     (dma_bid),
      .o_dma_bresp   (dma_bresp),
      .i_dma_arvalid (dma_arvalid),
      .o_dma_arready (dma_arready),
      .i_dma_arid    (dma_ar.id),
      .i_dma_araddr  (dma_ar.addr),
      .i_dma_arlen   (dma_ar.len),
      .i_dma_arsize  (dma_ar.size),
      .i_dma_arburst (dma_ar.burst),
      .i_dma_arlock  (1'b0),
      .i_dma_arcache ('0),
      .i_dma_arprot  ('0),
      .i_dma_arqos   ('0),
      .i_dma_arregion('0),
      .o_dma_rvalid  (dma_rvalid),
      .i_dma_rready  (dma_rready),
      .o_dma_rid     (dma_rid),
      .o_dma_rdata   (),
      .o_dma_rresp   (dma_rresp),
      .o_dma_rlast   (dma_rlast),
      .i_apb_psel    (psel),
      .i_apb_penable (penable),
      .i_apb_pwrite  (apb_write_r),
      .i_apb_paddr   (apb_addr_r),
      .i_apb_pwdata  (apb_wdata_r),
      .i_apb_pstrb   (apb_strb_r),
      .i_apb_pprot   (3'b000),
      .o_apb_pready  (pready),
      .o_apb_prdata  (),
      .o_apb_pslverr (),
      .o_irq         (irq)
  );

  // ---------------------------------------------------------------------
  // Ack and cleanup accounting
  // ---------------------------------------------------------------------
  // Every accepted ack or cleanup is either still held in a register on its way (sink port
  // registers, the two cleanup queues, pipeline stages up to P3) or has met exactly one of
  // these ends: a coherence table count, a directory registration written out in P3, a
  // protocol error (reported, or in the table's registered error count), or one of the two
  // specified drops (plain cleanup under its line's FULL_INVAL, plain cleanup on bad parity).
  logic     [CTAB_N-1:0] full_on_p3_line;
  logic     [CTAB_N-1:0] ctab_valid;
  logic                  p1_clnup;
  logic                  p2_clnup;
  logic                  p3_clnup;
  logic                  p3_clnup_dir;
  logic                  p3_clnup_drop;
  logic                  p3_full_drop_r;
  logic                  sink_drop;
  account_t              in_flight;
  account_t              ends_now;
  account_t              table_dec;
  account_t              accepted_r;
  account_t              ended_r;
  account_t              ctab_errors;

  assign ctab_valid = u_l2.u_ctab.valid_r;

  always_comb begin
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      full_on_p3_line[k] = ctab_valid[k] && u_l2.u_ctab.entry_r[k].type_ == TX_FULL_INVAL &&
          u_l2.u_ctab.entry_r[k].line == u_l2.u_pipe.p3_r.line;
    end
  end

  assign p1_clnup = u_l2.u_pipe.p1_valid_r && u_l2.u_pipe.p1_op_r.kind == OPK_CLNUP;
  assign p2_clnup = u_l2.u_pipe.p2_valid_r && u_l2.u_pipe.p2_r.op.kind == OPK_CLNUP;
  assign p3_clnup = u_l2.u_pipe.p3_valid_r && u_l2.u_pipe.p3_r.kind == OPK_CLNUP;
  assign p3_clnup_dir = p3_clnup && u_l2.u_pipe.p3_r.dir_we;
  assign p3_clnup_drop = p3_clnup && (u_l2.u_pipe.p3_r.parity_err ||
      (!u_l2.u_pipe.p3_r.ctab_dec_valid && !u_l2.u_pipe.p3_r.proto_err &&
       !u_l2.u_pipe.p3_r.dir_we && (full_on_p3_line != '0 || p3_full_drop_r)));

  // The FULL_INVAL that a cleanup found in P2 can retire while the cleanup is in P3, because the
  // table waits only for the queued cleanups of its line, so the drop is also taken from P2.
  always_ff @(posedge i_clk) begin
    p3_full_drop_r <= p2_clnup && u_l2.u_pipe.u_decide.ctab_hit &&
        u_l2.u_pipe.u_decide.ctab_type == TX_FULL_INVAL;
  end
  assign sink_drop = u_l2.u_sink.plain && u_l2.u_sink.full_match;

  always_comb begin
    table_dec = '0;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      if (!u_l2.u_ctab.open_hit[k]) begin
        table_dec = table_dec + account_t'(u_l2.u_ctab.count_r[k] - u_l2.u_ctab.count_nxt[k]);
      end
    end
    ends_now = table_dec + account_t'(p3_clnup_dir) + account_t'(p3_clnup_drop) +
        account_t'(sink_drop) + account_t'(u_l2.proto_err[0]) + account_t'(u_l2.proto_err[1]) +
        account_t'(u_l2.ctab_proto_err_count);
    in_flight = account_t'(u_l2.u_sink.ack_valid_r) + account_t'(u_l2.u_sink.clnup_valid_r) +
        account_t'(u_l2.u_sink.count_r) + account_t'(u_l2.u_ingress.u_clnup_queue.count_r) +
        account_t'(p1_clnup) + account_t'(p2_clnup) + account_t'(p3_clnup);
    ctab_errors = account_t'(u_l2.u_ctab.error_count_r);
  end

  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      accepted_r <= '0;
      ended_r    <= '0;
    end else begin
      accepted_r <= accepted_r + account_t'(cack_valid && cack_ready) +
          account_t'(clnup_valid && clnup_ready);
      ended_r <= ended_r + ends_now;
    end
  end

  // A cleanup that reaches the directory takes exactly one registration off it
  count_t p3_old_count_r;

  always_ff @(posedge i_clk) begin
    if (u_l2.u_pipe.p2_valid_r) begin
      p3_old_count_r <= u_l2.u_pipe.u_decide.line_dir.count;
    end
  end

  // ---------------------------------------------------------------------
  // Table shape
  // ---------------------------------------------------------------------
  logic full_inval_two;
  logic line_twice;

  always_comb begin
    full_inval_two = 1'b0;
    line_twice     = 1'b0;
    for (int unsigned j = 0; j < CTAB_N; j++) begin
      for (int unsigned k = j + 1; k < CTAB_N; k++) begin
        if (ctab_valid[j] && ctab_valid[k]) begin
          full_inval_two = full_inval_two || (u_l2.u_ctab.entry_r[j].type_ == TX_FULL_INVAL &&
              u_l2.u_ctab.entry_r[k].type_ == TX_FULL_INVAL);
          line_twice = line_twice || u_l2.u_ctab.entry_r[j].line == u_l2.u_ctab.entry_r[k].line;
        end
      end
    end
  end

  // Memory side order
  logic ar_line_busy;

  always_comb begin
    ar_line_busy = 1'b0;
    for (int unsigned k = 0; k < AR_N; k++) begin
      ar_line_busy = ar_line_busy || (ar_open_r[k] && ar_line_r[k] == araddr[ADDR_W-1:OFFSET_W]);
    end
  end

  // ---------------------------------------------------------------------
  // What the unit proofs take of their inputs
  // ---------------------------------------------------------------------
  // Each unit proof folds its inputs into these conditions, so each is checked here on the unit
  // that drives them.
  localparam int unsigned CREDIT_SUM_W = 8;

  logic                         ctab_open_legal;
  logic                         ctab_value_legal;
  logic                         rsp_cmd_legal;
  logic                         rsp_beats_legal;
  logic                         rsp_value_legal;
  logic      [CREDIT_SUM_W-1:0] credit_held;
  logic      [             1:0] slotted_r;
  wait_idx_t [             1:0] slotted_slot_r;
  logic                         p2_outcome_timed;
  logic                         wait_alloc_legal;
  logic                         hold_unused_owned;
  logic                         one_grant;

  always_comb begin
    ctab_open_legal = 1'b1;
    if (u_l2.ctab_open_valid) begin
      ctab_open_legal = !ctab_valid[u_l2.ctab_open_idx] && u_l2.u_ctab.open_count != '0 &&
          !(u_l2.ctab_open.type_ == TX_FULL_INVAL &&
            (u_l2.u_ctab.full_open_r || u_l2.ctab_open.rsp.valid));
      for (int unsigned k = 0; k < CTAB_N; k++) begin
        if (ctab_valid[k] && u_l2.u_ctab.entry_r[k].line == u_l2.ctab_open.line) begin
          ctab_open_legal = 1'b0;
        end
      end
      if (u_l2.ctab_open.type_ inside {TX_UPDATE, TX_INVAL}) begin
        ctab_open_legal = ctab_open_legal && u_l2.ctab_open.count <= count_t'(PTR_N);
      end
    end
    ctab_value_legal = !(u_l2.atomic_valid && u_l2.atomic.to_ctab) ||
        (ctab_valid[u_l2.atomic.ctab_idx] && u_l2.u_ctab.entry_r[u_l2.atomic.ctab_idx].value_pending);
  end

  always_comb begin
    rsp_cmd_legal = !u_l2.rsp_cmd_valid ||
        (!u_l2.u_rsp.slot_busy_r[u_l2.rsp_cmd.slot] && u_l2.rsp_cmd.slot == u_l2.u_rsp.o_alloc_slot &&
         u_l2.rsp_cmd.target_valid != '0 &&
         (u_l2.rsp_cmd.op == DRSP_LINE || u_l2.rsp_cmd.target_valid == MSHR_TARGETS'(1)) &&
         (!u_l2.rsp_cmd.value_pending || u_l2.rsp_cmd.op inside {DRSP_LL, DRSP_SC, DRSP_ATOMIC}));
    rsp_beats_legal = 1'b1;
    for (int unsigned k = 0; k < BEATS; k++) begin
      if (u_l2.beat_valid[k]) begin
        rsp_beats_legal = rsp_beats_legal && u_l2.u_rsp.slot_busy_r[u_l2.beat_slot[k]] &&
            u_l2.u_rsp.slot_cmd_r[u_l2.beat_slot[k]].op == DRSP_LINE &&
            !u_l2.u_rsp.slot_present_r[u_l2.beat_slot[k]][k];
      end
    end
    rsp_value_legal = !(u_l2.atomic_valid && !u_l2.atomic.to_ctab) ||
        (u_l2.u_rsp.slot_busy_r[u_l2.atomic.rsp_slot] &&
         !u_l2.u_rsp.slot_value_r[u_l2.atomic.rsp_slot] &&
         u_l2.u_rsp.slot_cmd_r[u_l2.atomic.rsp_slot].value_pending);
  end

  // Response credits: each is in the ingress, with an operation in P1 to P3 that will use or
  // return it, on a busy slot, or on its way back from a freed slot.
  always_comb begin
    credit_held = CREDIT_SUM_W'(u_l2.u_ingress.credit_r) + CREDIT_SUM_W'(u_l2.u_rsp.slot_free_r) +
        CREDIT_SUM_W'(u_l2.u_pipe.p1_valid_r && u_l2.u_pipe.p1_op_r.kind inside {OPK_REQ, OPK_FILL}) +
        CREDIT_SUM_W'(u_l2.u_pipe.p2_valid_r && u_l2.u_pipe.p2_r.op.kind inside {OPK_REQ, OPK_FILL}) +
        CREDIT_SUM_W'(u_l2.u_pipe.p3_valid_r && u_l2.u_pipe.p3_r.rsp_valid);
    for (int unsigned s = 0; s < RSP_SLOTS; s++) begin
      credit_held = credit_held + CREDIT_SUM_W'(u_l2.u_rsp.slot_busy_r[s]);
    end
  end

  // Every slotted operation that enters P0 has its P2 outcome two cycles later
  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      slotted_r <= '0;
    end else begin
      slotted_r <= {slotted_r[0], u_l2.u_ingress.o_op_valid && u_l2.u_ingress.o_op.has_slot};
    end
    slotted_slot_r <= {slotted_slot_r[0], u_l2.u_ingress.o_op.slot};
  end

  assign p2_outcome_timed = u_l2.u_ingress.i_p2_valid == slotted_r[1] &&
      (!slotted_r[1] || u_l2.u_ingress.i_p2.slot == slotted_slot_r[1]);
  assign wait_alloc_legal = !u_l2.u_ingress.alloc_valid ||
      (u_l2.u_ingress.slot_free &&
       (!u_l2.u_ingress.alloc_park || (u_l2.u_ingress.new_ordered && u_l2.u_ingress.new_follow)) &&
       !(u_l2.u_ingress.grant_new && u_l2.u_ingress.grant_replay));
  assign hold_unused_owned = !u_l2.u_ingress.u_wait.out_valid_r ||
      (u_l2.u_ingress.u_wait.out_r.hold_unused &
       ~u_l2.u_ingress.u_wait.u_hold.token_r[u_l2.u_ingress.u_wait.out_r.slot]) == '0;
  assign one_grant = 32'(u_l2.u_ingress.grant_fill) + 32'(u_l2.u_ingress.grant_clnup) +
      32'(u_l2.u_ingress.grant_replay) + 32'(u_l2.u_ingress.grant_new) <= 1;

  // Pipeline: every operation in the form the pipeline proof takes, each request that leaves at
  // P2 answered once in P3 and a parked one not at all, each credit used or returned once
  logic       ops_classified;
  logic       pipe_req_left_r;
  logic       pipe_req_parked_r;
  logic       pipe_needs_r;
  logic       pipe_return_r;
  logic [2:0] pipe_req_answers;

  always_comb begin
    ops_classified = !u_l2.u_ingress.o_op_valid ||
        u_l2.u_ingress.o_op.has_slot == !(u_l2.u_ingress.o_op.kind inside {OPK_FILL, OPK_CLNUP});
    if (u_l2.u_ingress.o_op_valid && u_l2.u_ingress.o_op.kind == OPK_REQ &&
        u_l2.u_ingress.o_op.req.err == ERR_NONE) begin
      ops_classified = ops_classified && u_l2.u_ingress.o_op.req.op inside
          {DREQ_RD, DREQ_WR, DREQ_LL, DREQ_SC, DREQ_CAS, DREQ_AMO} &&
          !(u_l2.u_ingress.o_op.req.op == DREQ_AMO && u_l2.u_ingress.o_op.req.amo > AMO_MAXU);
      if (u_l2.u_ingress.o_op.req.op inside {DREQ_LL, DREQ_SC, DREQ_CAS, DREQ_AMO}) begin
        ops_classified = ops_classified && (u_l2.u_ingress.o_op.req.size64 ?
            u_l2.u_ingress.o_op.req.offset[2:0] == 3'd0 : u_l2.u_ingress.o_op.req.offset[1:0] == 2'd0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      pipe_req_left_r   <= 1'b0;
      pipe_req_parked_r <= 1'b0;
      pipe_needs_r      <= 1'b0;
      pipe_return_r     <= 1'b0;
    end else begin
      pipe_req_left_r <= u_l2.u_pipe.p2_valid_r && u_l2.u_pipe.p2_r.op.kind == OPK_REQ &&
          !(u_l2.u_pipe.o_p2_valid && u_l2.u_pipe.o_p2.park);
      pipe_req_parked_r <= u_l2.u_pipe.p2_valid_r && u_l2.u_pipe.p2_r.op.kind == OPK_REQ &&
          u_l2.u_pipe.o_p2_valid && u_l2.u_pipe.o_p2.park;
      pipe_needs_r <= u_l2.u_pipe.p2_valid_r && u_l2.u_pipe.p2_r.op.kind inside {OPK_REQ, OPK_FILL};
      pipe_return_r <= u_l2.u_pipe.o_rsp_return;
    end
  end

  assign pipe_req_answers = 3'(u_l2.u_pipe.p3_r.rsp_valid) +
      3'(u_l2.u_pipe.p3_r.ctab_open_valid && u_l2.u_pipe.p3_r.ctab_open.rsp.valid) +
      3'(u_l2.u_pipe.p3_r.mshr_alloc_valid && u_l2.u_pipe.p3_r.mshr_alloc.target_valid) +
      3'(u_l2.u_pipe.p3_r.mshr_merge_valid);

  // Woken waiters replay within the specification's latency bound of 4,000 cycles. The wait
  // depends on credits and the response network, so it is checked in simulation only.
  localparam int unsigned REPLAY_BOUND = 4000;

  logic [WAIT_N-1:0][11:0] ready_age_r;
  logic                    replay_late;

  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      if (!env_rst_n || u_l2.u_ingress.u_wait.state_r[i] != 2'd3) begin
        ready_age_r[i] <= '0;
      end else if (ready_age_r[i] != '1) begin
        ready_age_r[i] <= ready_age_r[i] + 12'd1;
      end
    end
  end

  always_comb begin
    replay_late = 1'b0;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      replay_late = replay_late || 32'(ready_age_r[i]) >= REPLAY_BOUND;
    end
  end

  // Previous-cycle copies for the one-expression forms
  logic       drsp_stall_r;
  drsp_flit_t drsp_flit_r;
  logic       creq_stall_r;
  creq_flit_t creq_flit_r;
  logic       rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r      <= env_rst_n;
    drsp_stall_r <= drsp_valid && !env_drsp_ready;
    drsp_flit_r  <= drsp_flit;
    creq_stall_r <= creq_valid && !env_creq_ready;
    creq_flit_r  <= creq_flit;
  end

  // ---------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------
  logic quiet;
  logic quiet_in_clear;
  logic creq_legal;

  assign quiet = !dreq_ready && !cack_ready && !clnup_ready && !drsp_valid && !creq_valid &&
      !awvalid && !wvalid && !arvalid && !rready && !bready && !pready && !dma_arready &&
      !dma_awready && !dma_wready && !dma_rvalid && !dma_bvalid;
  assign quiet_in_clear = !dreq_ready && !cack_ready && !clnup_ready && !drsp_valid &&
      !creq_valid && !awvalid && !wvalid && !arvalid && !dma_arready && !dma_awready &&
      !dma_wready && !dma_rvalid && !dma_bvalid;
  assign creq_legal = (creq_flit.bcast || 32'(creq_flit.dst) < L1_N) && line_slice(
      creq_flit.line
  ) == SLICE;

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      a_quiet_in_reset : assert (quiet);
    end
    if (checking) begin
      a_quiet_in_clear : assert (u_l2.pipe_ready || quiet_in_clear);
      a_response_expected : assert (!drsp_valid || rsp_expected);
      a_answer_ends_once : assert (accepted_r == ended_r + ctab_errors + in_flight);
      a_cleanup_one_registration :
      assert (!p3_clnup_dir || u_l2.u_pipe.p3_r.dir.count == p3_old_count_r - count_t'(1));
      a_one_full_inval : assert (!full_inval_two);
      a_one_transaction_per_line : assert (!line_twice);
      a_creq_legal : assert (!creq_valid || creq_legal);
      a_ar_line_once : assert (!arvalid || !ar_line_busy);
      a_ar_id_free : assert (!arvalid || !ar_open_r[arid[AR_ID_W-1:0]]);
      a_aw_id_free : assert (!awvalid || !aw_open_r[awid[AW_ID_W-1:0]]);
      a_ctab_open_legal : assert (ctab_open_legal);
      a_ctab_value_legal : assert (ctab_value_legal);
      a_rsp_cmd_legal : assert (rsp_cmd_legal);
      a_rsp_beats_legal : assert (rsp_beats_legal);
      a_rsp_value_legal : assert (rsp_value_legal);
      a_rsp_credit_chain : assert (credit_held == CREDIT_SUM_W'(RSP_SLOTS));
      a_p2_outcome_timed : assert (p2_outcome_timed);
      a_wait_alloc_legal : assert (wait_alloc_legal);
      a_hold_unused_owned : assert (hold_unused_owned);
      a_one_grant : assert (one_grant);
      a_ops_classified : assert (ops_classified);
      a_dma_r_expected : assert (dma_r_expected);
      a_dma_b_expected : assert (dma_b_expected);
      a_dma_taken_legal : assert (dma_taken_legal);
    end
    if (checking && rst_n_r && started_r) begin
      a_drsp_held : assert (!drsp_stall_r || (drsp_valid && drsp_flit == drsp_flit_r));
      a_creq_held : assert (!creq_stall_r || (creq_valid && creq_flit == creq_flit_r));
    end
  end

  // What the proof depth reaches
  if (!ONE_LINE) begin : g_cover_free
    always_ff @(posedge i_clk) begin
      if (checking) begin
        c_error_response : cover (drsp_take && drsp_flit.op == DRSP_ERROR);
        c_ack_at_table : cover (u_l2.u_sink.ack_valid_r);
        c_cleanup_in_p3 : cover (p3_clnup);
        c_two_answers_waiting : cover (in_flight >= account_t'(4));
        c_protocol_error : cover (u_l2.proto_err != '0 || u_l2.ctab_proto_err_count != '0);
        c_read_issued : cover (arvalid);
      end
    end
  end

  if (STORY && STORY_KIND == STORY_ATOMIC) begin : g_cover_atomic
    always_ff @(posedge i_clk) begin
      if (checking) begin
        c_atomic_answered :
        cover (rsp_done && drsp_flit.op == DRSP_ATOMIC && drsp_flit.poison == '0);
      end
    end
  end

  if (STORY && STORY_KIND == STORY_SHARED) begin : g_cover_story
    always_ff @(posedge i_clk) begin
      if (checking) begin
        c_fill_answered : cover (rsp_done && drsp_flit.op == DRSP_LINE);
        c_cleanup_retires : cover (p3_clnup_dir);
        c_update_acked : cover (rsp_done && drsp_flit.op == DRSP_WACK && ack_taken_r);
      end
    end
  end

  // A line response has ended, and a whole-cache flush of the line has sent L1 0 an INVAL whose
  // entry retires after a cleanup taken once the INVAL was out has been counted. One cover point
  // asks for both, because one search at the final depth costs the solver less than two.
  logic line_answered_r;
  logic inval_sent_r;
  logic inval_answered_r;
  logic inval_counted_r;
  logic inval_retired;

  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      line_answered_r  <= 1'b0;
      inval_sent_r     <= 1'b0;
      inval_answered_r <= 1'b0;
      inval_counted_r  <= 1'b0;
    end else begin
      if (rsp_done && drsp_flit.op == DRSP_LINE) begin
        line_answered_r <= 1'b1;
      end
      if (creq_valid && env_creq_ready && creq_flit.op == CREQ_INVAL) begin
        inval_sent_r <= 1'b1;
      end
      if (inval_sent_r && clnup_valid && clnup_ready) begin
        inval_answered_r <= 1'b1;
      end
      if (inval_answered_r && (u_l2.sink_dec_valid || u_l2.ctab_dec_valid)) begin
        inval_counted_r <= 1'b1;
      end
    end
  end

  always_comb begin
    inval_retired = 1'b0;
    for (int unsigned k = 0; k < CTAB_N; k++) begin
      inval_retired = inval_retired ||
          (u_l2.u_ctab.retire_mask[k] && u_l2.u_ctab.entry_r[k].type_ == TX_INVAL);
    end
  end

  if (FLUSH_ONLY) begin : g_cover_flush
    always_ff @(posedge i_clk) begin
      if (checking) begin
        c_line_and_inval_answered : cover (line_answered_r && inval_counted_r && inval_retired);
      end
    end
  end

  if (DMA_ENV) begin : g_cover_dma
    always_ff @(posedge i_clk) begin
      if (checking) begin
        c_dma_read_answered :
        cover (dma_r_take && dma_rlast && dma_rresp == 2'b00 &&
               dma_rd_resp_r[dma_rd_owner] == 2'b00);
        c_dma_write_answered : cover (dma_b_take && dma_bresp == 2'b00);
        c_dma_refused_read_answered :
        cover (dma_r_take && dma_rlast && dma_rresp != 2'b00 &&
                                             dma_rd_resp_r[dma_rd_owner] != 2'b00);
        c_dma_refused_write_answered : cover (dma_b_take && dma_bresp != 2'b00);
      end
    end
  end

  if (ONE_LINE && !STORY && !FLUSH_ONLY && !DMA_ENV) begin : g_cover_one_line
    always_ff @(posedge i_clk) begin
      if (checking) begin
        c_miss_read : cover (ar_take);
        c_fill_returned : cover (rvalid && rready && rlast);
        c_fill_in_p3 : cover (u_l2.u_pipe.p3_valid_r && u_l2.u_pipe.p3_r.kind == OPK_FILL);
      end
    end
  end

`else
  // Concurrent twins for simulation
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !env_rst_n |-> quiet)
  else $error("slice active in reset");

  a_quiet_in_clear :
  assert property (@(posedge i_clk) disable iff (!checking) !u_l2.pipe_ready |-> quiet_in_clear)
  else $error("slice active during the array clear");

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!checking) drsp_valid |-> rsp_expected)
  else $error("response to L1 %0d tid %0d that nothing expects", drsp_flit.dst, drsp_flit.tid);

  a_answer_ends_once :
  assert property (@(posedge i_clk) disable iff (!checking)
    accepted_r == ended_r + ctab_errors + in_flight)
  else
    $error(
        "ack or cleanup lost or retired twice: %0d accepted, %0d ended, %0d waiting",
        accepted_r,
        ended_r,
        ctab_errors + in_flight
    );

  a_cleanup_one_registration :
  assert property (@(posedge i_clk) disable iff (!checking)
    u_l2.u_pipe.p2_valid_r ##1 p3_clnup_dir |->
      u_l2.u_pipe.p3_r.dir.count == $past(
      u_l2.u_pipe.u_decide.line_dir.count
  ) - count_t'(1))
  else $error("cleanup took other than one registration off the directory");

  a_one_full_inval :
  assert property (@(posedge i_clk) disable iff (!checking) !full_inval_two)
  else $error("two FULL_INVAL open");

  a_one_transaction_per_line :
  assert property (@(posedge i_clk) disable iff (!checking) !line_twice)
  else $error("two transactions on one line");

  a_creq_legal :
  assert property (@(posedge i_clk) disable iff (!checking) creq_valid |-> creq_legal)
  else $error("coherence request to an absent L1 or a foreign line");

  a_ar_line_once :
  assert property (@(posedge i_clk) disable iff (!checking) arvalid |-> !ar_line_busy)
  else $error("second read of a line in flight");

  a_ar_id_free :
  assert property (@(posedge i_clk) disable iff (!checking) arvalid |-> !ar_open_r[arid[AR_ID_W-1:0]])
  else $error("ARID reused while in flight");

  a_aw_id_free :
  assert property (@(posedge i_clk) disable iff (!checking) awvalid |-> !aw_open_r[awid[AW_ID_W-1:0]])
  else $error("AWID reused while in flight");

  a_ctab_open_legal :
  assert property (@(posedge i_clk) disable iff (!checking) ctab_open_legal)
  else $error("coherence table opened in a way its unit proof does not allow");

  a_ctab_value_legal :
  assert property (@(posedge i_clk) disable iff (!checking) ctab_value_legal)
  else $error("atomic value for a table entry that does not wait for one");

  a_rsp_cmd_legal :
  assert property (@(posedge i_clk) disable iff (!checking) rsp_cmd_legal)
  else $error("response command to a busy slot or in a form the formatter proof does not allow");

  a_rsp_beats_legal :
  assert property (@(posedge i_clk) disable iff (!checking) rsp_beats_legal)
  else $error("beat into a slot that does not wait for it");

  a_rsp_value_legal :
  assert property (@(posedge i_clk) disable iff (!checking) rsp_value_legal)
  else $error("atomic value into a slot that does not wait for one");

  a_rsp_credit_chain :
  assert property (@(posedge i_clk) disable iff (!checking) credit_held == CREDIT_SUM_W'(RSP_SLOTS))
  else $error("response credits lost or made: %0d held", credit_held);

  a_p2_outcome_timed :
  assert property (@(posedge i_clk) disable iff (!checking) p2_outcome_timed)
  else $error("P2 outcome not two cycles after its slotted operation entered P0");

  a_wait_alloc_legal :
  assert property (@(posedge i_clk) disable iff (!checking) wait_alloc_legal)
  else $error("wait slot allocated without a free slot, or parked without an older slot");

  a_hold_unused_owned :
  assert property (@(posedge i_clk) disable iff (!checking) hold_unused_owned)
  else $error("P2 reported a hold unused that its slot did not hold");

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!checking) one_grant)
  else $error("two operations into P0 in one cycle");

  a_ops_classified :
  assert property (@(posedge i_clk) disable iff (!checking) ops_classified)
  else $error("operation into P0 in a form the pipeline proof does not take");

  a_pipe_request_answered_once :
  assert property (@(posedge i_clk) disable iff (!checking)
    pipe_req_left_r |-> pipe_req_answers == 3'd1)
  else $error("request left P2 with other than one answer in P3");

  a_pipe_parked_unanswered :
  assert property (@(posedge i_clk) disable iff (!checking)
    pipe_req_parked_r |-> pipe_req_answers == 3'd0)
  else $error("parked request answered in P3");

  a_pipe_credit_once :
  assert property (@(posedge i_clk) disable iff (!checking)
    32'(pipe_needs_r) == 32'(pipe_return_r) + 32'(u_l2.u_pipe.p3_valid_r && u_l2.u_pipe.p3_r.rsp_valid))
  else $error("response credit neither used nor returned, or both");

  // Twins of the pipeline proof's open placement, credit carry, P2 outcome form and write rule
  // on held ways
  logic  [1:0] pipe_credit_in_r;
  logic  [1:0] pipe_by_way_in_r;
  line_t [1:0] pipe_line_in_r;
  hold_t [1:0] pipe_holder_in_r;
  logic        pipe_outcome_legal;

  always_ff @(posedge i_clk) begin
    if (!env_rst_n) begin
      pipe_credit_in_r <= '0;
    end else begin
      pipe_credit_in_r <= {
        pipe_credit_in_r[0],
        u_l2.u_ingress.o_op_valid && u_l2.u_ingress.o_op.kind inside {OPK_REQ, OPK_FILL}
      };
    end
    pipe_by_way_in_r <= {pipe_by_way_in_r[0], u_l2.u_ingress.o_op.by_way};
    pipe_line_in_r   <= {pipe_line_in_r[0], u_l2.u_ingress.o_op.req.line};
    pipe_holder_in_r <= {pipe_holder_in_r[0], u_l2.u_ingress.o_op.holder};
  end

  // Ways of the set in P2 held for other waiters, or in hand-off
  way_mask_t pipe_held_p2;
  way_mask_t pipe_held_p2_r;

  always_comb begin
    pipe_held_p2 = '0;
    for (int unsigned k = 0; k < WAIT_N; k++) begin
      if (u_l2.held[k].valid && u_l2.held[k].set == line_set(pipe_line_in_r[1]) &&
          !(u_l2.u_pipe.p2_r.op.has_slot && u_l2.u_pipe.p2_r.op.slot == wait_idx_t'(k))) begin
        pipe_held_p2[u_l2.held[k].way] = 1'b1;
      end
    end
    if (u_l2.handoff.valid && u_l2.handoff.set == line_set(pipe_line_in_r[1])) begin
      pipe_held_p2[u_l2.handoff.way] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_held_p2_r <= pipe_held_p2;
  end

  assign pipe_outcome_legal = !u_l2.u_ingress.i_p2_valid ||
      (u_l2.u_ingress.i_p2.wclass <= WAIT_HOLD &&
       (u_l2.u_ingress.i_p2.hold_unused & ~pipe_holder_in_r[1]) == '0 &&
       (!pipe_by_way_in_r[1] ||
        line_set(
      u_l2.u_ingress.i_p2.line
  ) == line_set(
      pipe_line_in_r[1]
  )) && (!(u_l2.u_ingress.i_p2.park && u_l2.u_ingress.i_p2.wclass == WAIT_HOLD) ||
         (u_l2.u_pipe.p2_r.op.kind inside {OPK_REQ, OPK_DMA_WR} &&
          u_l2.u_ingress.i_p2.line == pipe_line_in_r[1] &&
          pipe_held_p2[u_l2.u_ingress.i_p2.way])));

  a_pipe_open_placed :
  assert property (@(posedge i_clk) disable iff (!checking)
    u_l2.ctab_open_valid |-> u_l2.ctab_free[u_l2.ctab_open_idx] &&
      !(u_l2.ctab_open.type_ == TX_FULL_INVAL && u_l2.ctab_full_open))
  else $error("table open of an entry in use, or a second FULL_INVAL");

  a_pipe_credit_carried :
  assert property (@(posedge i_clk) disable iff (!checking)
    (u_l2.u_pipe.p2_valid_r && u_l2.u_pipe.p2_r.op.kind inside {OPK_REQ, OPK_FILL}) ==
      pipe_credit_in_r[1])
  else $error("request or fill not in P2 two cycles after it entered P0");

  a_pipe_outcome_legal :
  assert property (@(posedge i_clk) disable iff (!checking) pipe_outcome_legal)
  else $error("P2 outcome with an unknown class, a foreign hold or a key outside its set");

  a_pipe_write_tx_not_held :
  assert property (@(posedge i_clk) disable iff (!checking)
    u_l2.ctab_open_valid && !u_l2.u_pipe.p3_r.ctab_victim && u_l2.ctab_open.type_ != TX_FULL_INVAL
      |-> !pipe_held_p2_r[u_l2.ctab_open.way])
  else $error("write transaction opened in a way held for another waiter at its P2");

  a_replay_in_bound :
  assert property (@(posedge i_clk) disable iff (!checking) !replay_late)
  else $error("woken waiter not replayed within %0d cycles", REPLAY_BOUND);

  a_dma_r_expected :
  assert property (@(posedge i_clk) disable iff (!checking) dma_r_expected)
  else
    $error(
        "DMA R beat not the next of the oldest read of ARID %0d, or with the wrong RLAST or RRESP",
        dma_rid
    );

  a_dma_b_expected :
  assert property (@(posedge i_clk) disable iff (!checking) dma_b_expected)
  else
    $error("DMA B not for the oldest complete write of AWID %0d, or with the wrong BRESP", dma_bid);

  a_dma_taken_legal :
  assert property (@(posedge i_clk) disable iff (!checking) dma_taken_legal)
  else $error("DMA burst taken beyond the buffer lines, or a W beat with no write waiting");

  a_drsp_held :
  assert property (@(posedge i_clk) disable iff (!checking)
    drsp_valid && !env_drsp_ready |=> drsp_valid && $stable(
      drsp_flit
  ))
  else $error("direct response dropped or changed before it was taken");

  a_creq_held :
  assert property (@(posedge i_clk) disable iff (!checking)
    creq_valid && !env_creq_ready |=> creq_valid && $stable(
      creq_flit
  ))
  else $error("coherence request dropped or changed before it was taken");
`endif

endmodule
