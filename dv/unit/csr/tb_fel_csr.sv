// Unit testbench of the control registers against a register-map model
module tb_fel_csr;
  import fel_pkg::*;

  localparam int unsigned CLOCK_HALF = 5;
  localparam int unsigned RANDOM_ACCESSES = 4000;

  // Register map as the specification gives it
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
  localparam bit [11:0] REG_DIR_PARITY_ADDR_LO = 12'h074;
  localparam bit [11:0] REG_DIR_PARITY_ADDR_HI = 12'h078;
  localparam bit [11:0] REG_ECC_UNCORR_OVERFLOW = 12'h07C;
  localparam bit [11:0] REG_ECC_SCRUB_DROP_COUNT = 12'h080;
  localparam bit [11:0] REG_DMA_ERR_COUNT = 12'h084;
  localparam bit [11:0] REG_DMA_ERR_ADDR_LO = 12'h088;
  localparam bit [11:0] REG_DMA_ERR_ADDR_HI = 12'h08C;
  localparam bit [11:0] REG_DMA_ERR_CLEAR = 12'h090;
  localparam bit [11:0] REG_CLASS_MAP = 12'h100;
  localparam bit [11:0] REG_DMA_RD_CLASS = 12'h180;
  localparam bit [11:0] REG_DMA_WR_CLASS = 12'h184;
  localparam bit [11:0] REG_WAY_MASK = 12'h190;
  localparam bit [11:0] REG_CLASS_MISS_COUNT = 12'h1A0;
  localparam int unsigned MAP_REGS = 32;
  localparam int unsigned CLASSES = 4;

  localparam int unsigned REG_COUNT = 34;
  localparam bit [11:0] REG_LIST[REG_COUNT] = '{
      REG_ID,
      REG_SLICE,
      REG_THRESHOLD,
      REG_L1_PRESENT,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_PROTO_ERR_COUNT,
      REG_FLUSH_CTRL,
      REG_FLUSH_BASE_LO,
      REG_FLUSH_BASE_HI,
      REG_FLUSH_LIMIT_LO,
      REG_FLUSH_LIMIT_HI,
      REG_ECC_CORR_COUNT,
      REG_ECC_CORR_ADDR_LO,
      REG_ECC_CORR_ADDR_HI,
      REG_ECC_CORR_SYND,
      REG_ECC_UNCORR_COUNT,
      REG_ECC_UNCORR_ADDR_LO,
      REG_ECC_UNCORR_ADDR_HI,
      REG_ECC_UNCORR_SYND,
      REG_ECC_CLEAR,
      REG_AXI_RERR_COUNT,
      REG_AXI_BERR_COUNT,
      REG_DIR_PARITY_COUNT,
      REG_EPOCH,
      REG_DIR_PARITY_ADDR_LO,
      REG_DIR_PARITY_ADDR_HI,
      REG_ECC_UNCORR_OVERFLOW,
      REG_ECC_SCRUB_DROP_COUNT,
      REG_DMA_ERR_COUNT,
      REG_DMA_ERR_ADDR_LO,
      REG_DMA_ERR_ADDR_HI,
      REG_DMA_ERR_CLEAR
  };

  localparam bit [31:0] ID_VALUE = 32'h464C_3201;
  localparam bit [31:0] COUNT_MAX = 32'hFFFF_FFFF;
  localparam bit [31:0] ALL_WAYS = 32'((64'd1 << WAYS) - 1);

  // Way-partitioning registers, appended to the list at start
  bit             [           11:0] class_regs        [$];

  // DUT signals
  logic                             clk;
  logic                             rst_n;
  slice_t                           slice_id;
  logic                             ready;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic           [ APB_ADDR_W-1:0] paddr;
  logic           [ APB_DATA_W-1:0] pwdata;
  logic           [            3:0] pstrb;
  logic           [            2:0] pprot;
  logic                             pready;
  logic           [ APB_DATA_W-1:0] prdata;
  logic                             pslverr;
  threshold_t                       threshold;
  logic           [      CNT_W-1:0] l1_present;
  logic                             flush_start;
  logic                             flush_range;
  line_t                            flush_base;
  line_t                            flush_limit;
  logic                             flush_busy;
  logic                             flush_done;
  logic           [PROTO_SRC_N-1:0] proto_err;
  logic           [ CTAB_ERR_W-1:0] proto_err_count;
  logic           [ECC_EVENT_W-1:0] ecc_corr_count;
  addr_t                            ecc_corr_addr;
  logic           [      ECC_W-1:0] ecc_corr_synd;
  logic           [ECC_EVENT_W-1:0] ecc_uncorr_count;
  addr_t                            ecc_uncorr_addr;
  logic           [      ECC_W-1:0] ecc_uncorr_synd;
  logic                             scrub_drop;
  logic                             axi_rerr;
  logic                             axi_berr;
  logic                             dir_parity;
  line_t                            dir_parity_line;
  epoch_t                           epoch;
  logic                             dma_rd_err_valid;
  addr_t                            dma_rd_err_addr;
  logic           [   DMA_ID_W-1:0] dma_rd_err_id;
  logic                             dma_rd_err_slverr;
  logic                             dma_wr_err_valid;
  addr_t                            dma_wr_err_addr;
  logic           [   DMA_ID_W-1:0] dma_wr_err_id;
  logic                             dma_wr_err_slverr;
  logic                             irq;
  l1_class_map_t                    l1_class;
  dma_class_map_t                   dma_rd_class;
  dma_class_map_t                   dma_wr_class;
  class_masks_t                     way_mask;
  logic                             way_mask_write;
  logic                             class_miss_valid;
  req_class_t                       class_miss_class;

  fel_csr u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_slice_id         (slice_id),
      .i_ready            (ready),
      .i_apb_psel         (psel),
      .i_apb_penable      (penable),
      .i_apb_pwrite       (pwrite),
      .i_apb_paddr        (paddr),
      .i_apb_pwdata       (pwdata),
      .i_apb_pstrb        (pstrb),
      .i_apb_pprot        (pprot),
      .o_apb_pready       (pready),
      .o_apb_prdata       (prdata),
      .o_apb_pslverr      (pslverr),
      .o_threshold        (threshold),
      .o_l1_present       (l1_present),
      .o_flush_start      (flush_start),
      .o_flush_range      (flush_range),
      .o_flush_base       (flush_base),
      .o_flush_limit      (flush_limit),
      .i_flush_busy       (flush_busy),
      .i_flush_done       (flush_done),
      .i_proto_err        (proto_err),
      .i_proto_err_count  (proto_err_count),
      .i_ecc_corr_count   (ecc_corr_count),
      .i_ecc_corr_addr    (ecc_corr_addr),
      .i_ecc_corr_synd    (ecc_corr_synd),
      .i_ecc_uncorr_count (ecc_uncorr_count),
      .i_ecc_uncorr_addr  (ecc_uncorr_addr),
      .i_ecc_uncorr_synd  (ecc_uncorr_synd),
      .i_scrub_drop       (scrub_drop),
      .i_axi_rerr         (axi_rerr),
      .i_axi_berr         (axi_berr),
      .i_dir_parity       (dir_parity),
      .i_dir_parity_line  (dir_parity_line),
      .i_epoch            (epoch),
      .i_dma_rd_err_valid (dma_rd_err_valid),
      .i_dma_rd_err_addr  (dma_rd_err_addr),
      .i_dma_rd_err_id    (dma_rd_err_id),
      .i_dma_rd_err_slverr(dma_rd_err_slverr),
      .i_dma_wr_err_valid (dma_wr_err_valid),
      .i_dma_wr_err_addr  (dma_wr_err_addr),
      .i_dma_wr_err_id    (dma_wr_err_id),
      .i_dma_wr_err_slverr(dma_wr_err_slverr),
      .o_l1_class         (l1_class),
      .o_dma_rd_class     (dma_rd_class),
      .o_dma_wr_class     (dma_wr_class),
      .o_way_mask         (way_mask),
      .o_way_mask_write   (way_mask_write),
      .i_class_miss_valid (class_miss_valid),
      .i_class_miss_class (class_miss_class),
      .o_irq              (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  // Model of the way-partitioning registers. It is a class because Verilator inlines module
  // functions at every call, and with this model in them the build took minutes.
  class partition_model;
    bit [MAP_REGS*32-1:0] map_bits;
    bit [31:0] dma_rd;
    bit [31:0] dma_wr;
    bit [31:0] mask[CLASSES];
    bit [31:0] miss[CLASSES];
    int mask_writes;

    function void reset();
      map_bits = '0;
      dma_rd   = '0;
      dma_wr   = '0;
      foreach (mask[c]) mask[c] = ALL_WAYS;
      foreach (miss[c]) miss[c] = '0;
    endfunction

    function bit [31:0] merge(bit [31:0] old_value, bit [31:0] new_value, bit [3:0] strb);
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) old_value[8*b+:8] = new_value[8*b+:8];
      end
      return old_value;
    endfunction

    // Bits of the map register of addr that belong to L1s of this build
    function bit [31:0] present(bit [11:0] addr);
      int first = 16 * int'((addr - REG_CLASS_MAP) >> 2);
      if (L1_COUNT >= first + 16) return '1;
      if (L1_COUNT <= first) return '0;
      return 32'((64'd1 << (2 * (L1_COUNT - first))) - 1);
    endfunction

    function bit is_map(bit [11:0] addr);
      return addr >= REG_CLASS_MAP && addr < REG_CLASS_MAP + 12'(4 * MAP_REGS);
    endfunction

    // Class of a WAY_MASK or CLASS_MISS_COUNT address, -1 for another
    function int class_of(bit [11:0] addr, bit [11:0] base);
      if (addr >= base && addr < base + 12'(4 * CLASSES)) return int'((addr - base) >> 2);
      return -1;
    endfunction

    function bit [31:0] read(bit [11:0] addr);
      int c;
      if (is_map(addr)) return map_bits[32*int'((addr-REG_CLASS_MAP)>>2)+:32] & present(addr);
      if (addr == REG_DMA_RD_CLASS) return dma_rd;
      if (addr == REG_DMA_WR_CLASS) return dma_wr;
      c = class_of(addr, REG_WAY_MASK);
      if (c >= 0) return mask[c];
      c = class_of(addr, REG_CLASS_MISS_COUNT);
      if (c >= 0) return miss[c];
      return '0;
    endfunction

    // Applies a write and returns the expected PSLVERR
    function bit write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] merged;
      int c;
      if (is_map(addr)) begin
        merged = merge(read(addr), data, strb) & present(addr);
        map_bits[32*int'((addr-REG_CLASS_MAP)>>2)+:32] = merged;
        return 1'b0;
      end
      if (addr == REG_DMA_RD_CLASS) begin
        dma_rd = merge(dma_rd, data, strb);
        return 1'b0;
      end
      if (addr == REG_DMA_WR_CLASS) begin
        dma_wr = merge(dma_wr, data, strb);
        return 1'b0;
      end
      c = class_of(addr, REG_WAY_MASK);
      if (c < 0) return 1'b1;
      merged = merge(mask[c], data, strb) & ALL_WAYS;
      if (merged == '0) return 1'b1;
      mask[c] = merged;
      mask_writes++;
      return 1'b0;
    endfunction

    function void count_miss(int c);
      if (miss[c] != COUNT_MAX) miss[c]++;
    endfunction

    // Empty when the outputs match the model
    function string compare(l1_class_map_t l1_class, dma_class_map_t rd_class,
                            dma_class_map_t wr_class, class_masks_t masks, int pulses);
      if (l1_class !== map_bits[2*L1_COUNT-1:0]) return "L1 classes differ from the model";
      if (32'(rd_class) !== dma_rd || 32'(wr_class) !== dma_wr) begin
        return $sformatf("DMA classes 0x%08h 0x%08h, expected 0x%08h 0x%08h", rd_class, wr_class,
                         dma_rd, dma_wr);
      end
      foreach (mask[c]) begin
        if (32'(masks[c]) !== mask[c]) begin
          return $sformatf("way mask of class %0d: 0x%08h, expected 0x%08h", c, masks[c], mask[c]);
        end
      end
      if (pulses != mask_writes) begin
        return $sformatf("%0d WAY_MASK write pulses for %0d writes", pulses, mask_writes);
      end
      return "";
    endfunction
  endclass

  partition_model        m_part = new();

  // Reference model of the register map
  bit             [ 2:0] m_threshold;
  bit             [ 9:0] m_l1_present;
  bit             [ 7:0] m_irq_status;
  bit             [ 7:0] m_irq_enable;
  bit             [31:0] m_proto_count;
  bit                    m_range;
  bit             [33:0] m_base;
  bit             [33:0] m_limit;
  bit             [31:0] m_corr_count;
  bit             [39:0] m_corr_addr;
  bit             [ 7:0] m_corr_synd;
  bit             [31:0] m_uncorr_count;
  bit             [39:0] m_uncorr_addr;
  bit             [ 7:0] m_uncorr_synd;
  bit                    m_uncorr_armed;
  bit                    m_uncorr_overflow;
  bit             [31:0] m_scrub_drop_count;
  bit             [31:0] m_rerr_count;
  bit             [31:0] m_berr_count;
  bit             [31:0] m_parity_count;
  bit             [33:0] m_parity_line;
  bit             [31:0] m_dma_count;
  bit                    m_dma_valid;
  bit             [39:0] m_dma_addr;
  bit             [ 3:0] m_dma_id;
  bit                    m_dma_write;
  bit                    m_dma_slverr;
  int                    mask_pulses;
  int                    m_flush_starts;
  bit                    m_busy_at_access;
  int                    dma_both_captured;

  int                    errors;
  int                    checks;
  int                    flush_pulses;

  function automatic void model_reset();
    m_threshold  = 3'd4;
    m_l1_present = 10'(L1_COUNT);
    m_part.reset();
    m_irq_status = '0;
    m_irq_enable = '0;
    m_proto_count = '0;
    m_range = 1'b0;
    m_base = '0;
    m_limit = '0;
    m_corr_count = '0;
    m_corr_addr = '0;
    m_corr_synd = '0;
    m_uncorr_count = '0;
    m_uncorr_addr = '0;
    m_uncorr_synd = '0;
    m_uncorr_armed = 1'b1;
    m_uncorr_overflow = 1'b0;
    m_scrub_drop_count = '0;
    m_rerr_count = '0;
    m_berr_count = '0;
    m_parity_count = '0;
    m_parity_line = '0;
    dma_err_clear();
  endfunction

  function automatic void dma_err_clear();
    m_dma_count = '0;
    m_dma_valid = 1'b0;
    m_dma_addr = '0;
    m_dma_id = '0;
    m_dma_write = 1'b0;
    m_dma_slverr = 1'b0;
  endfunction

  function automatic bit [31:0] sat(bit [31:0] value, int unsigned inc);
    bit [32:0] sum = {1'b0, value} + 33'(inc);
    return sum[32] ? COUNT_MAX : sum[31:0];
  endfunction

  function automatic bit [31:0] strobe(bit [31:0] old_value, bit [31:0] new_value, bit [3:0] strb);
    bit [31:0] result = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) result[8*b+:8] = new_value[8*b+:8];
    end
    return result;
  endfunction

  function automatic bit is_mapped(bit [11:0] addr);
    foreach (REG_LIST[k]) begin
      if (REG_LIST[k] == addr) return 1'b1;
    end
    foreach (class_regs[k]) begin
      if (class_regs[k] == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Expected read value, 0 for an unmapped address
  function automatic bit [31:0] model_read(bit [11:0] addr);
    case (addr)
      REG_ID: return ID_VALUE;
      REG_SLICE: return 32'(slice_id);
      REG_THRESHOLD: return 32'(m_threshold);
      REG_L1_PRESENT: return 32'(m_l1_present);
      REG_STATUS: return {30'd0, model_busy(), ready};
      REG_IRQ_STATUS: return 32'(m_irq_status);
      REG_IRQ_ENABLE: return 32'(m_irq_enable);
      REG_PROTO_ERR_COUNT: return m_proto_count;
      REG_FLUSH_CTRL: return {30'd0, m_range, 1'b0};
      REG_FLUSH_BASE_LO: return {m_base[25:0], 6'd0};
      REG_FLUSH_BASE_HI: return 32'(m_base[33:26]);
      REG_FLUSH_LIMIT_LO: return {m_limit[25:0], 6'd0};
      REG_FLUSH_LIMIT_HI: return 32'(m_limit[33:26]);
      REG_ECC_CORR_COUNT: return m_corr_count;
      REG_ECC_CORR_ADDR_LO: return {m_corr_addr[31:3], 3'd0};
      REG_ECC_CORR_ADDR_HI: return 32'(m_corr_addr[39:32]);
      REG_ECC_CORR_SYND: return 32'(m_corr_synd);
      REG_ECC_UNCORR_COUNT: return m_uncorr_count;
      REG_ECC_UNCORR_ADDR_LO: return {m_uncorr_addr[31:3], 3'd0};
      REG_ECC_UNCORR_ADDR_HI: return 32'(m_uncorr_addr[39:32]);
      REG_ECC_UNCORR_SYND: return 32'(m_uncorr_synd);
      REG_ECC_CLEAR: return '0;
      REG_AXI_RERR_COUNT: return m_rerr_count;
      REG_AXI_BERR_COUNT: return m_berr_count;
      REG_DIR_PARITY_COUNT: return m_parity_count;
      REG_EPOCH: return 32'(epoch);
      REG_DIR_PARITY_ADDR_LO: return {m_parity_line[25:0], 6'd0};
      REG_DIR_PARITY_ADDR_HI: return 32'(m_parity_line[33:26]);
      REG_ECC_UNCORR_OVERFLOW: return 32'(m_uncorr_overflow);
      REG_ECC_SCRUB_DROP_COUNT: return m_scrub_drop_count;
      REG_DMA_ERR_COUNT: return m_dma_count;
      REG_DMA_ERR_ADDR_LO: return m_dma_addr[31:0];
      REG_DMA_ERR_ADDR_HI:
      return {m_dma_valid, 11'd0, m_dma_id, 6'd0, m_dma_slverr, m_dma_write, m_dma_addr[39:32]};
      REG_DMA_ERR_CLEAR: return '0;
      default: return m_part.read(addr);
    endcase
  endfunction


  // FLUSH_BUSY: the flush block's busy or a START still held by the array clear
  function automatic bit model_busy();
    return flush_busy || (m_flush_starts != flush_pulses);
  endfunction

  // Applies a write to the model and returns the expected PSLVERR. The flush registers ignore
  // writes while FLUSH_BUSY is set in the write's access phase.
  function automatic bit model_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] merged;
    if (!is_mapped(addr)) return 1'b1;
    case (addr)
      REG_THRESHOLD: begin
        merged = strobe(32'(m_threshold), data, strb);
        if (merged[2:0] == 0 || merged[2:0] > 4) return 1'b1;
        m_threshold = merged[2:0];
      end
      REG_L1_PRESENT: begin
        merged = strobe(32'(m_l1_present), data, strb);
        if (merged[9:0] == 0 || merged[9:0] > L1_COUNT) return 1'b1;
        m_l1_present = merged[9:0];
      end
      REG_IRQ_STATUS: m_irq_status &= ~8'(strobe('0, data, strb));
      REG_IRQ_ENABLE: m_irq_enable = 8'(strobe(32'(m_irq_enable), data, strb));
      REG_FLUSH_CTRL: begin
        if (!m_busy_at_access) begin
          merged  = strobe({30'd0, m_range, 1'b0}, data, strb);
          m_range = merged[1];
          if (strb[0] && data[0]) m_flush_starts++;
        end
      end
      REG_FLUSH_BASE_LO: begin
        if (!m_busy_at_access) begin
          m_base[25:0] = 26'(strobe({m_base[25:0], 6'd0}, data, strb) >> 6);
        end
      end
      REG_FLUSH_BASE_HI: begin
        if (!m_busy_at_access) m_base[33:26] = 8'(strobe(32'(m_base[33:26]), data, strb));
      end
      REG_FLUSH_LIMIT_LO: begin
        if (!m_busy_at_access) begin
          m_limit[25:0] = 26'(strobe({m_limit[25:0], 6'd0}, data, strb) >> 6);
        end
      end
      REG_FLUSH_LIMIT_HI: begin
        if (!m_busy_at_access) m_limit[33:26] = 8'(strobe(32'(m_limit[33:26]), data, strb));
      end
      REG_ECC_CLEAR: begin
        if (strb[0] && data[0]) begin
          m_corr_count = '0;
          m_corr_addr = '0;
          m_corr_synd = '0;
          m_uncorr_count = '0;
          m_uncorr_addr = '0;
          m_uncorr_synd = '0;
          m_uncorr_armed = 1'b1;
          m_uncorr_overflow = 1'b0;
          m_scrub_drop_count = '0;
        end
      end
      REG_DMA_ERR_CLEAR: begin
        if (strb[0] && data[0]) dma_err_clear();
      end
      default: return m_part.write(addr, data, strb);
    endcase
    return 1'b0;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // APB transfer, setup then access, sampled in the access phase
  task automatic apb(input bit write, input bit [11:0] addr, input bit [31:0] data,
                     input bit [3:0] strb, output bit [31:0] rdata, output bit slverr);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'($urandom);
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    #1;
    m_busy_at_access = model_busy();
    if (pready !== 1'b1) fail($sformatf("PREADY not 1 at 0x%03h", addr));
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    paddr = 12'($urandom);
    pwdata = 32'($urandom);
  endtask

  task automatic check_read(bit [11:0] addr);
    bit [31:0] rdata;
    bit        slverr;
    bit [31:0] expected;
    bit        expected_err;
    apb(1'b0, addr, '0, '0, rdata, slverr);
    expected = model_read(addr);
    expected_err = !is_mapped(addr);
    checks++;
    if (rdata !== expected || slverr !== expected_err) begin
      fail($sformatf(
           "read 0x%03h: got 0x%08h err %0d, expected 0x%08h err %0d",
           addr,
           rdata,
           slverr,
           expected,
           expected_err
           ));
    end
  endtask

  task automatic check_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] rdata;
    bit        slverr;
    bit        expected_err;
    apb(1'b1, addr, data, strb, rdata, slverr);
    expected_err = model_write(addr, data, strb);
    checks++;
    if (slverr !== expected_err || rdata !== '0) begin
      fail($sformatf(
           "write 0x%03h data 0x%08h strb %b: got err %0d rdata 0x%08h, expected err %0d",
           addr,
           data,
           strb,
           slverr,
           rdata,
           expected_err
           ));
    end
  endtask

  task automatic check_outputs();
    bit expected_irq;
    expected_irq = |(m_irq_status & m_irq_enable);
    check_class_outputs();
    checks++;
    if (threshold !== m_threshold || l1_present !== m_l1_present || flush_range !== m_range ||
        flush_base !== m_base || flush_limit !== m_limit || irq !== expected_irq) begin
      fail($sformatf(
           "outputs: threshold %0d/%0d l1_present %0d/%0d range %0d/%0d irq %0d/%0d",
           threshold,
           m_threshold,
           l1_present,
           m_l1_present,
           flush_range,
           m_range,
           irq,
           expected_irq
           ));
    end
  endtask

  task automatic check_class_outputs();
    string what;
    checks++;
    // A pulse still high is counted at the next edge
    what = m_part.compare(l1_class, dma_rd_class, dma_wr_class, way_mask,
                          mask_pulses + int'(way_mask_write === 1'b1));
    if (what != "") fail(what);
  endtask

  task automatic read_all();
    foreach (REG_LIST[k]) check_read(REG_LIST[k]);
    foreach (class_regs[k]) check_read(class_regs[k]);
    check_outputs();
  endtask

  task automatic idle_inputs();
    proto_err = '0;
    proto_err_count = '0;
    ecc_corr_count = '0;
    ecc_uncorr_count = '0;
    scrub_drop = 1'b0;
    axi_rerr = 1'b0;
    axi_berr = 1'b0;
    dir_parity = 1'b0;
    dir_parity_line = '0;
    flush_done = 1'b0;
    dma_rd_err_valid = 1'b0;
    dma_wr_err_valid = 1'b0;
    class_miss_valid = 1'b0;
  endtask

  // One random cycle of events, applied to the model; the DUT shows it within two cycles
  task automatic random_events(int unsigned percent);
    @(negedge clk);
    idle_inputs();
    for (int k = 0; k < PROTO_SRC_N; k++) proto_err[k] = ($urandom_range(99) < percent);
    if ($urandom_range(99) < percent) begin
      proto_err_count = CTAB_ERR_W'($urandom_range(1, (1 << CTAB_ERR_W) - 1));
    end
    if ($urandom_range(99) < percent) ecc_corr_count = ECC_EVENT_W'(random_count());
    ecc_corr_addr = 40'({$urandom, $urandom});
    ecc_corr_synd = 8'($urandom);
    if ($urandom_range(99) < percent) ecc_uncorr_count = ECC_EVENT_W'(random_count());
    ecc_uncorr_addr = 40'({$urandom, $urandom});
    ecc_uncorr_synd = 8'($urandom);
    scrub_drop = ($urandom_range(99) < percent);
    axi_rerr = ($urandom_range(99) < percent);
    axi_berr = ($urandom_range(99) < percent);
    dir_parity = ($urandom_range(99) < percent);
    dir_parity_line = 34'({$urandom, $urandom});
    flush_done = ($urandom_range(99) < percent);
    epoch = 8'($urandom);
    dma_rd_err_valid = ($urandom_range(99) < percent);
    dma_wr_err_valid = ($urandom_range(99) < percent);
    random_dma_fields();
    class_miss_valid = ($urandom_range(99) < percent);
    class_miss_class = 2'($urandom);

    m_proto_count = sat(m_proto_count, $countones(proto_err) + int'(proto_err_count));
    if (|proto_err || proto_err_count != '0) m_irq_status[0] = 1'b1;
    model_ecc_events();
    if (axi_rerr) begin
      m_rerr_count = sat(m_rerr_count, 1);
      m_irq_status[3] = 1'b1;
    end
    if (axi_berr) begin
      m_berr_count = sat(m_berr_count, 1);
      m_irq_status[4] = 1'b1;
    end
    if (flush_done) m_irq_status[5] = 1'b1;
    if (dir_parity) begin
      m_parity_count  = sat(m_parity_count, 1);
      m_parity_line   = dir_parity_line;
      m_irq_status[6] = 1'b1;
    end
    model_dma_events();
    if (class_miss_valid) begin
      m_part.count_miss(class_miss_class);
    end
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
  endtask

  task automatic random_dma_fields();
    dma_rd_err_addr   = 40'({$urandom, $urandom});
    dma_rd_err_id     = 4'($urandom);
    dma_rd_err_slverr = 1'($urandom);
    dma_wr_err_addr   = 40'({$urandom, $urandom});
    dma_wr_err_id     = 4'($urandom);
    dma_wr_err_slverr = 1'($urandom);
  endtask

  // Refusals of the driven cycle: both count, the read is captured before the write
  function automatic void model_dma_events();
    if (dma_rd_err_valid && dma_wr_err_valid && !m_dma_valid) dma_both_captured++;
    m_dma_count = sat(m_dma_count, int'(dma_rd_err_valid) + int'(dma_wr_err_valid));
    if (dma_rd_err_valid || dma_wr_err_valid) m_irq_status[7] = 1'b1;
    if (!m_dma_valid && dma_rd_err_valid) begin
      m_dma_valid  = 1'b1;
      m_dma_addr   = dma_rd_err_addr;
      m_dma_id     = dma_rd_err_id;
      m_dma_write  = 1'b0;
      m_dma_slverr = dma_rd_err_slverr;
    end else if (!m_dma_valid && dma_wr_err_valid) begin
      m_dma_valid  = 1'b1;
      m_dma_addr   = dma_wr_err_addr;
      m_dma_id     = dma_wr_err_id;
      m_dma_write  = 1'b1;
      m_dma_slverr = dma_wr_err_slverr;
    end
  endfunction

  // Several words of one kind in a cycle: 1 to 3 mostly, sometimes all eight
  function automatic int unsigned random_count();
    return ($urandom_range(7) == 0) ? BEATS * WORDS_PER_BEAT : $urandom_range(1, 3);
  endfunction

  // ECC events of the driven cycle: every word counts, the first uncorrectable one is held
  function automatic void model_ecc_events();
    if (ecc_corr_count != 0) begin
      m_corr_count = sat(m_corr_count, int'(ecc_corr_count));
      m_corr_addr = ecc_corr_addr;
      m_corr_synd = ecc_corr_synd;
      m_irq_status[1] = 1'b1;
    end
    if (ecc_uncorr_count != 0) begin
      m_uncorr_count = sat(m_uncorr_count, int'(ecc_uncorr_count));
      if (!m_uncorr_armed || ecc_uncorr_count > 1) m_uncorr_overflow = 1'b1;
      if (m_uncorr_armed) begin
        m_uncorr_addr  = ecc_uncorr_addr;
        m_uncorr_synd  = ecc_uncorr_synd;
        m_uncorr_armed = 1'b0;
      end
      m_irq_status[2] = 1'b1;
    end
    if (scrub_drop) m_scrub_drop_count = sat(m_scrub_drop_count, 1);
  endfunction

  task automatic do_reset(bit check_first_cycle);
    bit [31:0] rdata;
    bit        slverr;
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    model_reset();
    m_flush_starts = 0;
    flush_pulses   = 0;
    if (check_first_cycle) begin
      // Setup phase in the first cycle after reset
      rst_n = 1'b1;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = REG_ID;
      @(negedge clk);
      penable = 1'b1;
      #1;
      rdata  = prdata;
      slverr = pslverr;
      checks++;
      if (rdata !== ID_VALUE || slverr !== 1'b0) begin
        fail($sformatf("ID read in the first cycle after reset: 0x%08h err %0d", rdata, slverr));
      end
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end else begin
      rst_n = 1'b1;
    end
  endtask

  // Flush start pulses, never more than the model's accepted STARTs
  always @(posedge clk) begin
    if (rst_n && flush_start === 1'b1) begin
      flush_pulses++;
      if (flush_pulses > m_flush_starts) fail("flush start without an accepted START");
    end
  end

  // Directed cases
  task automatic test_reset_values();
    read_all();
  endtask

  task automatic test_errors();
    // Unmapped reads and writes
    check_read(12'h034);
    check_read(12'h03C);
    check_read(12'h094);
    check_read(12'hFFC);
    check_write(12'h038, 32'hFFFF_FFFF, 4'hF);
    check_write(12'h800, 32'h1, 4'hF);
    // Read-only registers refuse writes
    check_write(REG_ID, 32'h0, 4'hF);
    check_write(REG_PROTO_ERR_COUNT, 32'h5, 4'hF);
    check_write(REG_STATUS, 32'h3, 4'hF);
    check_write(REG_EPOCH, 32'h3, 4'hF);
    check_write(REG_DIR_PARITY_ADDR_LO, 32'h40, 4'hF);
    check_write(REG_DIR_PARITY_ADDR_HI, 32'h1, 4'hF);
    check_write(REG_ECC_CORR_ADDR_LO, 32'h100, 4'hF);
    check_write(REG_DMA_ERR_COUNT, 32'h0, 4'hF);
    check_write(REG_DMA_ERR_ADDR_LO, 32'h0, 4'hF);
    check_write(REG_DMA_ERR_ADDR_HI, 32'h0, 4'hF);
    // Out-of-range configuration keeps the old value
    check_write(REG_THRESHOLD, 32'h0, 4'hF);
    check_write(REG_THRESHOLD, 32'h5, 4'hF);
    check_write(REG_THRESHOLD, 32'h7, 4'hF);
    check_write(REG_THRESHOLD, 32'h2, 4'hF);
    check_write(REG_THRESHOLD, 32'hF1, 4'hF);
    check_write(REG_L1_PRESENT, 32'h0, 4'hF);
    check_write(REG_L1_PRESENT, 32'h201, 4'hF);
    check_write(REG_L1_PRESENT, 32'h3FF, 4'hF);
    check_write(REG_L1_PRESENT, 32'h7, 4'hF);
    check_write(REG_L1_PRESENT, 32'h200, 4'hF);
    // Strobes: only the low byte of L1_PRESENT, then only the high byte
    check_write(REG_L1_PRESENT, 32'h0000_0105, 4'h1);
    check_write(REG_L1_PRESENT, 32'h0000_0100, 4'h2);
    check_write(REG_THRESHOLD, 32'h0000_0000, 4'h2);
    check_write(REG_FLUSH_BASE_LO, 32'hDEAD_BEEF, 4'h5);
    check_write(REG_FLUSH_LIMIT_HI, 32'h0000_00A5, 4'h0);
    // Write-only ECC_CLEAR and DMA_ERR_CLEAR read 0 without error
    check_read(REG_ECC_CLEAR);
    check_read(REG_DMA_ERR_CLEAR);
    read_all();
  endtask

  task automatic test_irq();
    // Every event source sets its bit, W1C clears it
    m_irq_enable = 8'hFF;
    check_write(REG_IRQ_ENABLE, 32'hFF, 4'h1);
    repeat (20) random_events(30);
    read_all();
    check_write(REG_IRQ_STATUS, 32'h15, 4'hF);
    read_all();
    check_write(REG_IRQ_STATUS, 32'hFF, 4'h2);
    read_all();
    check_write(REG_IRQ_STATUS, 32'hFF, 4'h1);
    read_all();
    check_write(REG_IRQ_ENABLE, 32'h04, 4'hF);
    repeat (4) random_events(50);
    read_all();
  endtask

  // An event that lands with the clearing write is never lost
  task automatic test_irq_collision();
    for (int phase = 0; phase < 2; phase++) begin
      check_write(REG_IRQ_STATUS, 32'hFF, 4'hF);
      m_irq_status = '0;
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = REG_IRQ_STATUS;
      pwdata = 32'h0000_0008;
      pstrb = 4'hF;
      if (phase == 0) axi_rerr = 1'b1;
      @(negedge clk);
      axi_rerr = (phase == 1);
      penable  = 1'b1;
      @(negedge clk);
      axi_rerr = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      m_rerr_count = sat(m_rerr_count, 1);
      m_irq_status[3] = 1'b1;
      repeat (2) @(negedge clk);
      check_read(REG_IRQ_STATUS);
      check_read(REG_AXI_RERR_COUNT);
    end
  endtask

  task automatic test_flush();
    int pulses_before;
    // Start while the array clear runs: held until ready
    ready = 1'b0;
    flush_busy = 1'b0;
    check_write(REG_FLUSH_BASE_LO, 32'h1234_5678, 4'hF);
    check_write(REG_FLUSH_BASE_HI, 32'h0000_00AB, 4'hF);
    check_write(REG_FLUSH_LIMIT_LO, 32'hFFFF_FFFF, 4'hF);
    check_write(REG_FLUSH_LIMIT_HI, 32'h0000_00CD, 4'hF);
    pulses_before = flush_pulses;
    check_write(REG_FLUSH_CTRL, 32'h3, 4'hF);
    repeat (5) @(negedge clk);
    if (flush_pulses != pulses_before) fail("flush started during the array clear");
    check_read(REG_STATUS);
    check_read(REG_FLUSH_CTRL);
    ready = 1'b1;
    repeat (3) @(negedge clk);
    if (flush_pulses != pulses_before + 1) fail("held flush start not issued once");
    check_read(REG_STATUS);
    check_outputs();
    // START ignored while busy
    flush_busy = 1'b1;
    check_write(REG_FLUSH_CTRL, 32'h1, 4'hF);
    check_read(REG_STATUS);
    repeat (3) @(negedge clk);
    if (flush_pulses != m_flush_starts) fail("START accepted while busy");
    flush_busy = 1'b0;
    // START without its byte strobe does nothing
    check_write(REG_FLUSH_CTRL, 32'h3, 4'h2);
    repeat (3) @(negedge clk);
    if (flush_pulses != m_flush_starts) fail("START written without its strobe");
    // Normal start, one pulse
    check_write(REG_FLUSH_CTRL, 32'h1, 4'hF);
    repeat (3) @(negedge clk);
    if (flush_pulses != m_flush_starts) fail("flush start count");
    read_all();
  endtask

  // The five range writes of a running flush, each with STATUS read before and after
  task automatic flush_range_writes(bit [31:0] ctrl);
    check_read(REG_STATUS);
    check_write(REG_FLUSH_BASE_LO, 32'hFFFF_FFC0, 4'hF);
    check_read(REG_STATUS);
    check_write(REG_FLUSH_BASE_HI, 32'h0000_00FF, 4'hF);
    check_read(REG_STATUS);
    check_write(REG_FLUSH_LIMIT_LO, 32'h0000_0040, 4'hF);
    check_read(REG_STATUS);
    check_write(REG_FLUSH_LIMIT_HI, 32'h0000_0001, 4'hF);
    check_read(REG_STATUS);
    check_write(REG_FLUSH_CTRL, ctrl, 4'hF);
    check_read(REG_STATUS);
    check_outputs();
  endtask

  task automatic set_flush_range(bit range);
    check_write(REG_FLUSH_BASE_LO, 32'h00AB_CDC0, 4'hF);
    check_write(REG_FLUSH_BASE_HI, 32'h0000_0005, 4'hF);
    check_write(REG_FLUSH_LIMIT_LO, 32'h0FFF_FFC0, 4'hF);
    check_write(REG_FLUSH_LIMIT_HI, 32'h0000_0007, 4'hF);
    check_write(REG_FLUSH_CTRL, {30'd0, range, 1'b0}, 4'hF);
    read_all();
  endtask

  // FLUSH_CTRL and the range registers ignore writes while FLUSH_BUSY is set
  task automatic test_flush_busy_writes();
    // Busy from the flush block, a range flush then a whole one
    set_flush_range(1'b1);
    flush_busy = 1'b1;
    flush_range_writes(32'h0);
    check_write(REG_FLUSH_BASE_LO, 32'h1234_5678, 4'h3);
    check_write(REG_FLUSH_LIMIT_HI, 32'h0000_0003, 4'h1);
    read_all();
    flush_busy = 1'b0;
    set_flush_range(1'b0);
    flush_busy = 1'b1;
    flush_range_writes(32'h2);
    flush_range_writes(32'h3);
    read_all();
    flush_busy = 1'b0;
    if (flush_pulses != m_flush_starts) fail("START accepted while busy");

    // Busy from a START held during the array clear
    set_flush_range(1'b1);
    ready = 1'b0;
    check_write(REG_FLUSH_CTRL, 32'h3, 4'hF);
    flush_range_writes(32'h0);
    read_all();
    ready = 1'b1;
    repeat (3) @(negedge clk);
    if (flush_pulses != m_flush_starts) fail("held flush start not issued once");

    // Idle again, so the same writes take effect
    flush_range_writes(32'h0);
    read_all();
  endtask

  task automatic test_ecc_log();
    repeat (10) random_events(40);
    read_all();
    check_write(REG_ECC_CLEAR, 32'h0, 4'hF);
    read_all();
    check_write(REG_ECC_CLEAR, 32'h1, 4'hE);
    read_all();
    check_write(REG_ECC_CLEAR, 32'h1, 4'h1);
    read_all();
    repeat (10) random_events(40);
    read_all();

    // First error held, a later one only sets the overflow flag
    check_write(REG_ECC_CLEAR, 32'h1, 4'hF);
    ecc_single(1, 40'hAB_1234_5678, 8'h33);
    read_all();
    ecc_single(1, 40'h01_0000_0040, 8'h44);
    read_all();

    // Two words in the first event overflow at once
    check_write(REG_ECC_CLEAR, 32'h1, 4'hF);
    ecc_single(2, 40'h7F_FFFF_FFF8, 8'h55);
    read_all();
  endtask

  // One uncorrectable event of count words and a corrected event beside it
  task automatic ecc_single(int unsigned count, bit [39:0] addr, bit [7:0] synd);
    @(negedge clk);
    idle_inputs();
    ecc_uncorr_count = ECC_EVENT_W'(count);
    ecc_uncorr_addr = addr;
    ecc_uncorr_synd = synd;
    ecc_corr_count = ECC_EVENT_W'(count + 1);
    ecc_corr_addr = addr ^ 40'h8;
    ecc_corr_synd = synd ^ 8'h1;
    model_ecc_events();
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
  endtask

  // An ECC event that lands with ECC_CLEAR is logged after the clear
  task automatic test_ecc_collision();
    for (int phase = 0; phase < 2; phase++) begin
      ecc_single(1, 40'h12_3456_7800, 8'h0F);
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = REG_ECC_CLEAR;
      pwdata = 32'h1;
      pstrb = 4'hF;
      if (phase == 0) begin
        ecc_uncorr_count = ECC_EVENT_W'(3);
        scrub_drop = 1'b1;
      end
      ecc_uncorr_addr = 40'h00_0000_1000 + 40'(phase * 8);
      ecc_uncorr_synd = 8'h80 + 8'(phase);
      @(negedge clk);
      ecc_uncorr_count = ECC_EVENT_W'(phase == 1 ? 3 : 0);
      scrub_drop = (phase == 1);
      penable = 1'b1;
      @(negedge clk);
      idle_inputs();
      psel = 1'b0;
      penable = 1'b0;
      void'(model_write(REG_ECC_CLEAR, 32'h1, 4'hF));
      ecc_uncorr_count = ECC_EVENT_W'(3);
      scrub_drop = 1'b1;
      model_ecc_events();
      idle_inputs();
      repeat (2) @(negedge clk);
      read_all();
    end
  endtask

  // One cycle of refusals, then the two cycles the registers need to show them
  task automatic dma_refuse(bit rd, bit wr);
    @(negedge clk);
    idle_inputs();
    dma_rd_err_valid = rd;
    dma_wr_err_valid = wr;
    random_dma_fields();
    model_dma_events();
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
  endtask

  task automatic test_dma_err();
    check_write(REG_IRQ_STATUS, 32'hFF, 4'hF);
    check_write(REG_IRQ_ENABLE, 32'h80, 4'hF);
    check_write(REG_DMA_ERR_CLEAR, 32'h1, 4'hF);
    read_all();

    // The first refusal is captured and the later ones are only counted
    dma_refuse(1'b0, 1'b1);
    read_all();
    dma_refuse(1'b1, 1'b0);
    dma_refuse(1'b1, 1'b1);
    read_all();
    if (!irq) fail("DMA_ERR does not raise the interrupt");
    check_write(REG_IRQ_STATUS, 32'h80, 4'hF);
    check_outputs();

    // Clear with [0] = 0 or without its strobe changes nothing
    check_write(REG_DMA_ERR_CLEAR, 32'hFFFF_FFFE, 4'hF);
    check_write(REG_DMA_ERR_CLEAR, 32'h1, 4'h2);
    read_all();

    // Both units in one cycle after a clear: two counted, the read captured
    for (int n = 0; n < 4; n++) begin
      check_write(REG_DMA_ERR_CLEAR, 32'h1, 4'h1);
      dma_refuse(1'b1, 1'b1);
      read_all();
    end

    // A write refused alone after a clear is captured as a write
    check_write(REG_DMA_ERR_CLEAR, 32'h1, 4'hF);
    dma_refuse(1'b0, 1'b1);
    read_all();
    check_write(REG_DMA_ERR_CLEAR, 32'h1, 4'hF);
    read_all();

    // A refusal in the cycle of the clear is counted and captured after it, in both phases of
    // the write
    for (int phase = 0; phase < 2; phase++) begin
      dma_refuse(1'b1, 1'b0);
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = REG_DMA_ERR_CLEAR;
      pwdata = 32'h1;
      pstrb = 4'hF;
      random_dma_fields();
      dma_wr_err_valid = (phase == 0);
      dma_rd_err_valid = (phase == 0);
      if (phase == 0) begin
        void'(model_write(REG_DMA_ERR_CLEAR, 32'h1, 4'hF));
        model_dma_events();
      end
      @(negedge clk);
      dma_wr_err_valid = (phase == 1);
      dma_rd_err_valid = (phase == 1);
      penable = 1'b1;
      if (phase == 1) begin
        void'(model_write(REG_DMA_ERR_CLEAR, 32'h1, 4'hF));
        model_dma_events();
      end
      @(negedge clk);
      idle_inputs();
      psel = 1'b0;
      penable = 1'b0;
      repeat (2) @(negedge clk);
      read_all();
    end
    check_write(REG_IRQ_ENABLE, 32'h0, 4'hF);
  endtask

  // Counter preset through the halves of a split counter
`define PRESET_COUNT(counter, value) \
    u_dut.counter.low_r = 16'((value)); \
    u_dut.counter.high_r = 16'((value) >> 16); \
    u_dut.counter.high_next_r = 16'((value) >> 16) + 16'd1; \
    u_dut.counter.high_full_r = (16'((value) >> 16) == 16'hFFFF);

  // Counters carry from the low half into the high half
  task automatic test_half_carry();
    @(negedge clk);
    `PRESET_COUNT(u_error_counters.u_proto_err_count, 32'h0000_FFFD)
    `PRESET_COUNT(u_ecc_log.u_ecc_corr_count, 32'h1234_FFFE)
    `PRESET_COUNT(u_ecc_log.u_ecc_uncorr_count, 32'hFFFE_FFFF)
    `PRESET_COUNT(u_error_counters.u_axi_rerr_count, 32'h0001_FFFF)
    `PRESET_COUNT(u_error_counters.u_axi_berr_count, 32'h7FFF_FFFF)
    `PRESET_COUNT(u_error_counters.u_dir_parity_count, 32'h00FF_FFFE)
    `PRESET_COUNT(u_ecc_log.u_ecc_scrub_drop_count, 32'hABCD_FFFF)
    `PRESET_COUNT(u_dma_error_log.u_dma_err_count, 32'h0002_FFFE)
    `PRESET_COUNT(u_class_regs.g_miss_count[0].u_miss_count, 32'h0000_FFFF)
    `PRESET_COUNT(u_class_regs.g_miss_count[1].u_miss_count, 32'h00FF_FFFE)
    `PRESET_COUNT(u_class_regs.g_miss_count[2].u_miss_count, 32'hFFFE_FFFF)
    `PRESET_COUNT(u_class_regs.g_miss_count[3].u_miss_count, 32'h1234_FFFD)
    m_part.miss = '{32'h0000_FFFF, 32'h00FF_FFFE, 32'hFFFE_FFFF, 32'h1234_FFFD};
    m_dma_count = 32'h0002_FFFE;
    m_proto_count = 32'h0000_FFFD;
    m_corr_count = 32'h1234_FFFE;
    m_uncorr_count = 32'hFFFE_FFFF;
    m_rerr_count = 32'h0001_FFFF;
    m_berr_count = 32'h7FFF_FFFF;
    m_parity_count = 32'h00FF_FFFE;
    m_scrub_drop_count = 32'hABCD_FFFF;
    repeat (4) begin
      random_events(100);
      read_all();
    end
  endtask

  // Counters stop at all ones
  task automatic test_saturation();
    @(negedge clk);
    `PRESET_COUNT(u_error_counters.u_proto_err_count, COUNT_MAX - 32'd2)
    `PRESET_COUNT(u_ecc_log.u_ecc_corr_count, COUNT_MAX - 32'd1)
    `PRESET_COUNT(u_ecc_log.u_ecc_uncorr_count, COUNT_MAX)
    `PRESET_COUNT(u_error_counters.u_axi_rerr_count, COUNT_MAX - 32'd1)
    `PRESET_COUNT(u_error_counters.u_axi_berr_count, COUNT_MAX)
    `PRESET_COUNT(u_error_counters.u_dir_parity_count, COUNT_MAX - 32'd3)
    `PRESET_COUNT(u_ecc_log.u_ecc_scrub_drop_count, COUNT_MAX - 32'd1)
    `PRESET_COUNT(u_dma_error_log.u_dma_err_count, COUNT_MAX - 32'd1)
    `PRESET_COUNT(u_class_regs.g_miss_count[0].u_miss_count, COUNT_MAX - 32'd1)
    `PRESET_COUNT(u_class_regs.g_miss_count[1].u_miss_count, COUNT_MAX)
    `PRESET_COUNT(u_class_regs.g_miss_count[2].u_miss_count, COUNT_MAX - 32'd2)
    `PRESET_COUNT(u_class_regs.g_miss_count[3].u_miss_count, COUNT_MAX - 32'd1)
    m_part.miss = '{COUNT_MAX - 32'd1, COUNT_MAX, COUNT_MAX - 32'd2, COUNT_MAX - 32'd1};
    m_dma_count = COUNT_MAX - 32'd1;
    m_scrub_drop_count = COUNT_MAX - 32'd1;
    m_proto_count = COUNT_MAX - 32'd2;
    m_corr_count = COUNT_MAX - 32'd1;
    m_uncorr_count = COUNT_MAX;
    m_rerr_count = COUNT_MAX - 32'd1;
    m_berr_count = COUNT_MAX;
    m_parity_count = COUNT_MAX - 32'd3;
    // Both refusals in every cycle, so the first one steps over the top
    repeat (6) random_events(100);
    read_all();
  endtask

  // A changed mask shows first in the cycle of its write pulse, and every accepted write pulses
  class_masks_t mask_seen;

  always @(posedge clk) begin
    if (rst_n && way_mask_write === 1'b1) mask_pulses++;
  end

  always @(negedge clk) begin
    if (rst_n && way_mask !== mask_seen && way_mask_write !== 1'b1) begin
      fail("WAY_MASK changed without its write pulse");
    end
    mask_seen = way_mask;
  end

  task automatic test_class_regs();
    bit [31:0] data;
    // Every register written and read back, strobes included
    for (int n = 0; n < MAP_REGS; n++) begin
      check_write(REG_CLASS_MAP + 12'(4 * n), $urandom, 4'hF);
      check_read(REG_CLASS_MAP + 12'(4 * n));
      check_write(REG_CLASS_MAP + 12'(4 * n), $urandom, 4'($urandom));
      check_read(REG_CLASS_MAP + 12'(4 * n));
    end
    // Map bits of absent L1s read 0
    for (int n = 0; n < MAP_REGS; n++) check_write(REG_CLASS_MAP + 12'(4 * n), '1, 4'hF);
    for (int n = 0; n < MAP_REGS; n++) check_read(REG_CLASS_MAP + 12'(4 * n));
    check_class_outputs();
    for (int k = 0; k < 4; k++) begin
      check_write(REG_DMA_RD_CLASS, $urandom, 4'($urandom));
      check_read(REG_DMA_RD_CLASS);
      check_write(REG_DMA_WR_CLASS, $urandom, 4'($urandom));
      check_read(REG_DMA_WR_CLASS);
    end
    // An empty mask is refused and changes nothing, upper bits read 0
    for (int c = 0; c < CLASSES; c++) begin
      check_write(REG_WAY_MASK + 12'(4 * c), 32'h0, 4'hF);
      check_read(REG_WAY_MASK + 12'(4 * c));
      check_write(REG_WAY_MASK + 12'(4 * c), ~ALL_WAYS, 4'hF);
      check_read(REG_WAY_MASK + 12'(4 * c));
      data = 32'(1 << (c % WAYS));
      check_write(REG_WAY_MASK + 12'(4 * c), data, 4'hF);
      check_read(REG_WAY_MASK + 12'(4 * c));
      // The same value again still pulses
      check_write(REG_WAY_MASK + 12'(4 * c), data, 4'hF);
      // Strobing away the only set byte empties the mask
      check_write(REG_WAY_MASK + 12'(4 * c), 32'h0, 4'h1 << ((c % WAYS) / 8));
      check_write(REG_WAY_MASK + 12'(4 * c), $urandom | 32'h1, 4'($urandom));
      check_read(REG_WAY_MASK + 12'(4 * c));
    end
    check_class_outputs();
    // Miss counts are read-only and count one per cycle for the class given
    for (int c = 0; c < CLASSES; c++) begin
      check_write(REG_CLASS_MISS_COUNT + 12'(4 * c), 32'h0, 4'hF);
    end
    for (int k = 0; k < 40; k++) begin
      @(negedge clk);
      class_miss_valid = 1'b1;
      class_miss_class = 2'($urandom);
      m_part.count_miss(class_miss_class);
    end
    @(negedge clk);
    class_miss_valid = 1'b0;
    repeat (2) @(negedge clk);
    read_all();
  endtask

  task automatic test_random();
    bit [11:0] addr;
    bit [31:0] data;
    bit [ 3:0] strb;
    for (int n = 0; n < RANDOM_ACCESSES; n++) begin
      case ($urandom_range(
          9
      ))
        0: addr = 12'($urandom) & 12'hFFC;
        1, 2: addr = REG_THRESHOLD + 12'(4 * $urandom_range(1));
        3, 4: addr = class_regs[$urandom_range(class_regs.size()-1)];
        default: addr = REG_LIST[$urandom_range(REG_COUNT-1)];
      endcase
      if (addr >= REG_WAY_MASK && addr < REG_CLASS_MISS_COUNT && $urandom_range(3) == 0) begin
        data = '0;
      end
      data = $urandom;
      if ($urandom_range(3) == 0) data = 32'($urandom_range(8));
      if (addr == REG_L1_PRESENT && $urandom_range(1) == 1) data = 32'($urandom_range(600));
      if (addr == REG_FLUSH_CTRL && $urandom_range(7) != 0) data[0] = 1'b0;
      strb = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
      // Low address bits select nothing
      addr[1:0] = 2'($urandom);
      if ($urandom_range(1) == 1) begin
        check_write({addr[11:2], 2'b00}, data, strb);
      end else begin
        check_read({addr[11:2], 2'b00});
      end
      if ($urandom_range(7) == 0) random_events(20);
      if ($urandom_range(63) == 0) begin
        ready = 1'($urandom_range(1));
        slice_id = 6'($urandom);
      end
      if ($urandom_range(31) == 0) flush_busy = 1'($urandom_range(1));
      if ($urandom_range(31) == 0) check_outputs();
    end
    ready = 1'b1;
    flush_busy = 1'b0;
    read_all();
    repeat (3) @(negedge clk);
    if (flush_pulses != m_flush_starts) fail("flush starts of the random run");
  endtask

  initial begin
    for (int n = 0; n < MAP_REGS; n++) class_regs.push_back(REG_CLASS_MAP + 12'(4 * n));
    class_regs.push_back(REG_DMA_RD_CLASS);
    class_regs.push_back(REG_DMA_WR_CLASS);
    for (int c = 0; c < CLASSES; c++) class_regs.push_back(REG_WAY_MASK + 12'(4 * c));
    for (int c = 0; c < CLASSES; c++) class_regs.push_back(REG_CLASS_MISS_COUNT + 12'(4 * c));
    errors = 0;
    checks = 0;
    mask_pulses = 0;
    class_miss_class = '0;
    flush_pulses = 0;
    m_flush_starts = 0;
    rst_n = 1'b0;
    slice_id = 6'h2A;
    ready = 1'b0;
    flush_busy = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    epoch = 8'h5C;
    ecc_corr_addr = '0;
    ecc_corr_synd = '0;
    ecc_uncorr_addr = '0;
    ecc_uncorr_synd = '0;
    dma_both_captured = 0;
    random_dma_fields();
    idle_inputs();

    do_reset(1'b1);
    test_reset_values();
    ready = 1'b1;
    test_errors();
    test_irq();
    test_irq_collision();
    test_flush();
    test_flush_busy_writes();
    test_ecc_log();
    test_ecc_collision();
    test_dma_err();
    test_class_regs();
    test_half_carry();
    test_saturation();

    // Reset in mid-traffic, then everything again from reset values
    repeat (5) random_events(50);
    check_write(REG_THRESHOLD, 32'h1, 4'hF);
    do_reset(1'b1);
    ready = 1'b0;
    read_all();
    ready = 1'b1;
    test_random();
    do_reset(1'b0);
    check_read(REG_THRESHOLD);
    read_all();

    repeat (4) @(negedge clk);
    if (checks < 1000) fail($sformatf("only %0d checks ran", checks));
    if (dma_both_captured < 4) fail("too few cycles with both DMA refusals into an empty capture");
    if (errors == 0) begin
      $display("TEST PASSED csr (%0d checks)", checks);
    end else begin
      $display("TEST FAILED csr (%0d errors in %0d checks)", errors, checks);
    end
    $finish;
  end

endmodule
