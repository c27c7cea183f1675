// Register map of the APB block and the strobe merge shared by its units
package fel_csr_pkg;
  import fel_pkg::*;

  // Offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLICE = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_THRESHOLD = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_L1_PRESENT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_PROTO_ERR_COUNT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_CTRL = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_BASE_LO = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_BASE_HI = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_LIMIT_LO = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_LIMIT_HI = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_CORR_COUNT = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_CORR_ADDR_LO = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_CORR_ADDR_HI = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_CORR_SYND = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_UNCORR_COUNT = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_UNCORR_ADDR_LO = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_UNCORR_ADDR_HI = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_UNCORR_SYND = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_CLEAR = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_AXI_RERR_COUNT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_AXI_BERR_COUNT = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_DIR_PARITY_COUNT = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_EPOCH = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_DIR_PARITY_ADDR_LO = 12'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_DIR_PARITY_ADDR_HI = 12'h078;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_UNCORR_OVERFLOW = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ECC_SCRUB_DROP_COUNT = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_DMA_ERR_COUNT = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_DMA_ERR_ADDR_LO = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_DMA_ERR_ADDR_HI = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_DMA_ERR_CLEAR = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLASS_MAP = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_DMA_RD_CLASS = 12'h180;
  localparam logic [APB_ADDR_W-1:0] ADDR_DMA_WR_CLASS = 12'h184;
  localparam logic [APB_ADDR_W-1:0] ADDR_WAY_MASK = 12'h190;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLASS_MISS_COUNT = 12'h1A0;

  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h464C_3201;

  localparam int unsigned FLUSH_CTRL_START = 0;
  localparam int unsigned FLUSH_CTRL_RANGE = 1;
  localparam int unsigned STATUS_READY = 0;
  localparam int unsigned STATUS_FLUSH_BUSY = 1;

  // DMA_ERR_ADDR_HI fields
  localparam int unsigned DMA_ERR_WRITE = 8;
  localparam int unsigned DMA_ERR_SLVERR = 9;
  localparam int unsigned DMA_ERR_ID_LSB = 16;
  localparam int unsigned DMA_ERR_VALID = 31;
  localparam int unsigned DMA_ERR_ADDR_HI_W = ADDR_W - APB_DATA_W;

  // Class map, 16 L1s to a register, 32 registers for the largest build
  localparam int unsigned CLASS_MAP_PER_WORD = APB_DATA_W / CLASS_W;
  localparam int unsigned CLASS_MAP_N = 32;

  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned WORD_OFFSET_W = 2;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [STRB_W-1:0] strb_t;

  function automatic word_t merge_strobe(word_t old_value, word_t new_value, strb_t strb);
    word_t merged;
    for (int unsigned b = 0; b < STRB_W; b++) begin
      merged[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

endpackage
