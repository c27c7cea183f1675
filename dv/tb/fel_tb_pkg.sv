// Testbench types, models and helpers
package fel_tb_pkg;
  import fel_pkg::*;

  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned WORDS_PER_LINE = 8;
  localparam int unsigned TID_COUNT = 256;
  localparam int unsigned AXI_READ_IDS = MSHR_N;
  localparam int unsigned AXI_WRITE_IDS = PWL_N;
  // Longest pause of the cleanup port that a burst of cleanups may cause
  localparam int unsigned CLEANUP_STALL_LIMIT = 64;

  // Register offsets
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_SLICE = 12'h004;
  localparam bit [11:0] REG_THRESHOLD = 12'h008;
  localparam bit [11:0] REG_L1_PRESENT = 12'h00C;
  localparam bit [11:0] REG_STATUS = 12'h010;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h014;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam bit [11:0] REG_PROTO_ERR_COUNT = 12'h01C;
  localparam bit [11:0] REG_FLUSH_CTRL = 12'h020;
  localparam bit [11:0] REG_FLUSH_BASE_LO = 12'h024;
  localparam bit [11:0] REG_FLUSH_BASE_HI = 12'h028;
  localparam bit [11:0] REG_FLUSH_LIMIT_LO = 12'h02C;
  localparam bit [11:0] REG_FLUSH_LIMIT_HI = 12'h030;
  localparam bit [11:0] REG_ECC_CORR_COUNT = 12'h040;
  localparam bit [11:0] REG_ECC_CORR_ADDR_LO = 12'h044;
  localparam bit [11:0] REG_ECC_CORR_ADDR_HI = 12'h048;
  localparam bit [11:0] REG_ECC_CORR_SYND = 12'h04C;
  localparam bit [11:0] REG_ECC_UNCORR_COUNT = 12'h050;
  localparam bit [11:0] REG_ECC_UNCORR_ADDR_LO = 12'h054;
  localparam bit [11:0] REG_ECC_UNCORR_ADDR_HI = 12'h058;
  localparam bit [11:0] REG_ECC_UNCORR_SYND = 12'h05C;
  localparam bit [11:0] REG_ECC_CLEAR = 12'h060;
  localparam bit [11:0] REG_AXI_RERR_COUNT = 12'h064;
  localparam bit [11:0] REG_AXI_BERR_COUNT = 12'h068;
  localparam bit [11:0] REG_DIR_PARITY_COUNT = 12'h06C;
  localparam bit [11:0] REG_EPOCH = 12'h070;
  localparam bit [11:0] REG_ECC_UNCORR_OVERFLOW = 12'h07C;
  localparam bit [11:0] REG_ECC_SCRUB_DROP_COUNT = 12'h080;
  localparam bit [11:0] REG_DMA_ERR_COUNT = 12'h084;
  localparam bit [11:0] REG_DMA_ERR_ADDR_LO = 12'h088;
  localparam bit [11:0] REG_DMA_ERR_ADDR_HI = 12'h08C;
  localparam bit [11:0] REG_DMA_ERR_CLEAR = 12'h090;

  // Way partitioning: 32 CLASS_MAP registers of 16 L1s each, one class map per DMA direction and
  // one WAY_MASK and CLASS_MISS_COUNT per class
  localparam bit [11:0] REG_CLASS_MAP = 12'h100;
  localparam bit [11:0] REG_DMA_RD_CLASS = 12'h180;
  localparam bit [11:0] REG_DMA_WR_CLASS = 12'h184;
  localparam bit [11:0] REG_WAY_MASK = 12'h190;
  localparam bit [11:0] REG_CLASS_MISS_COUNT = 12'h1A0;
  localparam int unsigned CLASS_MAP_REGS = L1_COUNT / 16;
  localparam int unsigned CLASSES_PER_REG = 16;

  localparam bit [31:0] ID_VALUE = 32'h464C_3201;
  localparam int unsigned THRESHOLD_RESET = 4;

  // Interrupt status bits
  localparam int unsigned IRQ_PROTO_ERR = 0;
  localparam int unsigned IRQ_ECC_CORR = 1;
  localparam int unsigned IRQ_ECC_UNCORR = 2;
  localparam int unsigned IRQ_AXI_RERR = 3;
  localparam int unsigned IRQ_AXI_BERR = 4;
  localparam int unsigned IRQ_FLUSH_DONE = 5;
  localparam int unsigned IRQ_DIR_PARITY = 6;
  localparam int unsigned IRQ_DMA_ERR = 7;

  // AXI constants
  localparam bit [7:0] AXI_LEN_LINE = 8'd3;
  localparam bit [2:0] AXI_SIZE_BEAT = 3'd4;
  localparam bit [1:0] AXI_BURST_INCR = 2'd1;
  localparam bit [3:0] AXI_CACHE_VALUE = 4'b0011;
  localparam bit [1:0] AXI_RESP_OKAY = 2'd0;
  localparam bit [1:0] AXI_RESP_EXOKAY = 2'd1;
  localparam bit [1:0] AXI_RESP_SLVERR = 2'd2;
  localparam bit [1:0] AXI_RESP_DECERR = 2'd3;
  localparam bit [1:0] AXI_BURST_FIXED = 2'd0;
  localparam bit [1:0] AXI_BURST_WRAP = 2'd2;
  localparam bit [1:0] AXI_BURST_RESERVED = 2'd3;

  typedef bit [511:0] line_data_t;
  typedef bit [WORDS_PER_LINE-1:0] line_poison_t;
  typedef bit [LINE_W-1:0] line_key_t;
  typedef line_key_t line_list_t[$];

  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_LL,
    OP_SC,
    OP_CAS,
    OP_AMO,
    OP_RAW,
    OP_FENCE,
    OP_READLINE
  } core_op_e;

  typedef enum int {
    L1_INVALID,
    L1_VALID,
    L1_PENDING
  } l1_state_e;

  typedef struct packed {
    dreq_flit_t first;
    dreq_flit_t second;
    bit two;
  } dreq_unit_t;

  // Slice outputs as seen at a clock edge
  typedef struct packed {
    logic dreq_ready;
    logic drsp_valid;
    drsp_flit_t drsp_flit;
    logic creq_valid;
    creq_flit_t creq_flit;
    logic cack_ready;
    logic clnup_ready;
    logic awvalid;
    logic [AXI_ID_W-1:0] awid;
    addr_t awaddr;
    logic [7:0] awlen;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic [3:0] awcache;
    logic [2:0] awprot;
    logic wvalid;
    data_t wdata;
    be_t wstrb;
    logic wlast;
    logic [AXI_USER_W-1:0] wuser;
    logic bready;
    logic arvalid;
    logic [AXI_ID_W-1:0] arid;
    addr_t araddr;
    logic [7:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic [3:0] arcache;
    logic [2:0] arprot;
    logic rready;
    logic pready;
    logic irq;
    logic dma_awready;
    logic dma_wready;
    logic dma_bvalid;
    logic [DMA_ID_W-1:0] dma_bid;
    logic [1:0] dma_bresp;
    logic dma_arready;
    logic dma_rvalid;
    logic [DMA_ID_W-1:0] dma_rid;
    data_t dma_rdata;
    logic [1:0] dma_rresp;
    logic dma_rlast;
    logic apb_done;
    logic apb_write;
    logic [APB_ADDR_W-1:0] apb_addr;
    logic [APB_DATA_W-1:0] apb_wdata;
    logic apb_pslverr;
  } dut_out_t;

  // One DMA address channel as driven by the master
  typedef struct packed {
    logic valid;
    logic [DMA_ID_W-1:0] id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
  } tb_dma_addr_t;

  // Testbench drive of the slice inputs
  typedef struct packed {
    logic dreq_valid;
    dreq_flit_t dreq_flit;
    logic drsp_ready;
    logic creq_ready;
    logic cack_valid;
    cack_flit_t cack_flit;
    logic clnup_valid;
    clnup_flit_t clnup_flit;
    logic awready;
    logic wready;
    logic bvalid;
    logic [AXI_ID_W-1:0] bid;
    logic [1:0] bresp;
    logic arready;
    logic rvalid;
    logic [AXI_ID_W-1:0] rid;
    data_t rdata;
    logic [1:0] rresp;
    logic rlast;
    logic [AXI_USER_W-1:0] ruser;
    tb_dma_addr_t dma_aw;
    logic dma_wvalid;
    data_t dma_wdata;
    be_t dma_wstrb;
    logic dma_wlast;
    logic dma_bready;
    tb_dma_addr_t dma_ar;
    logic dma_rready;
  } tb_drive_t;

  // Memory contents before any write: a fixed function of the address
  function automatic line_data_t initial_line(line_key_t line);
    line_data_t value;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      bit [63:0] word;
      word = {line[31:0] ^ 32'h5A17_C0DE, 24'h0, 5'(w), line[LINE_W-1:32] ^ 3'h5};
      word = word ^ (word << 13) ^ 64'h9E37_79B9_7F4A_7C15;
      value[64*w+:64] = word;
    end
    return value;
  endfunction

  function automatic addr_t line_addr(line_key_t line);
    return {line, 6'd0};
  endfunction

  // Epoch a is older than b, modulo 256
  function automatic bit epoch_older(epoch_t a, epoch_t b);
    epoch_t diff;
    diff = a - b;
    return diff[EPOCH_W-1];
  endfunction

  function automatic line_data_t merge_beat(line_data_t value, beat_t beat, be_t be, data_t data);
    for (int b = 0; b < BE_W; b++) begin
      if (be[b]) value[128*beat+8*b+:8] = data[8*b+:8];
    end
    return value;
  endfunction

  `include "tb_log.svh"
  `include "tb_rng.svh"
  `include "tb_delay_fifo.svh"
  `include "tb_cfg.svh"
  `include "tb_op.svh"
  `include "tb_dram.svh"
  `include "tb_dma_burst.svh"
  `include "tb_ref_model.svh"
  `include "tb_dma.svh"
  `include "tb_l1.svh"
  `include "tb_env.svh"

endpackage
