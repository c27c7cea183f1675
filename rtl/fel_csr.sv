// APB4 control and status registers
//
// The APB setup phase decodes the address, checks the write and captures the read data, so
// PRDATA and PSLVERR come from flops in the access phase. Writes take effect at the end of the
// access phase. Every event input is registered once, here or in the ECC log, before it reaches
// the interrupt status and the counters, which sit in units of their own (error counters, ECC
// log, DMA error log). The way-partitioning registers decode their own window.
module fel_csr
  import fel_pkg::*;
  import fel_csr_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input slice_t i_slice_id,
    input logic   i_ready,

    // APB4 slave
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    // Configuration
    output threshold_t             o_threshold,
    output logic       [CNT_W-1:0] o_l1_present,

    // Flush control
    output logic  o_flush_start,
    output logic  o_flush_range,
    output line_t o_flush_base,
    output line_t o_flush_limit,
    input  logic  i_flush_busy,
    input  logic  i_flush_done,

    // Events
    input logic   [PROTO_SRC_N-1:0] i_proto_err,
    input logic   [ CTAB_ERR_W-1:0] i_proto_err_count,
    input logic   [ECC_EVENT_W-1:0] i_ecc_corr_count,
    input addr_t                    i_ecc_corr_addr,
    input logic   [      ECC_W-1:0] i_ecc_corr_synd,
    input logic   [ECC_EVENT_W-1:0] i_ecc_uncorr_count,
    input addr_t                    i_ecc_uncorr_addr,
    input logic   [      ECC_W-1:0] i_ecc_uncorr_synd,
    input logic                     i_scrub_drop,
    input logic                     i_axi_rerr,
    input logic                     i_axi_berr,
    input logic                     i_dir_parity,
    input line_t                    i_dir_parity_line,
    input epoch_t                   i_epoch,

    // Refused DMA bursts, from the read and the write side
    input logic                 i_dma_rd_err_valid,
    input addr_t                i_dma_rd_err_addr,
    input logic  [DMA_ID_W-1:0] i_dma_rd_err_id,
    input logic                 i_dma_rd_err_slverr,
    input logic                 i_dma_wr_err_valid,
    input addr_t                i_dma_wr_err_addr,
    input logic  [DMA_ID_W-1:0] i_dma_wr_err_id,
    input logic                 i_dma_wr_err_slverr,

    // Way partitioning
    output l1_class_map_t  o_l1_class,
    output dma_class_map_t o_dma_rd_class,
    output dma_class_map_t o_dma_wr_class,
    output class_masks_t   o_way_mask,
    output logic           o_way_mask_write,
    input  logic           i_class_miss_valid,
    input  req_class_t     i_class_miss_class,

    output logic o_irq
);

  // Field geometry
  localparam int unsigned THRESHOLD_W = $bits(threshold_t);
  localparam int unsigned LINE_LO_W = APB_DATA_W - OFFSET_W;
  localparam int unsigned LINE_HI_W = LINE_W - LINE_LO_W;
  localparam int unsigned ECC_ADDR_LSB = 3;
  localparam int unsigned ECC_ADDR_W = ADDR_W - ECC_ADDR_LSB;
  localparam int unsigned ECC_ADDR_LO_W = APB_DATA_W - ECC_ADDR_LSB;

  localparam threshold_t THRESHOLD_RESET = THRESHOLD_W'(THRESHOLD_MAX);
  localparam logic [CNT_W-1:0] L1_PRESENT_RESET = CNT_W'(L1_COUNT);

  // Interrupt bits
  localparam int unsigned IRQ_PROTO_ERR = 0;
  localparam int unsigned IRQ_ECC_CORR = 1;
  localparam int unsigned IRQ_ECC_UNCORR = 2;
  localparam int unsigned IRQ_AXI_RERR = 3;
  localparam int unsigned IRQ_AXI_BERR = 4;
  localparam int unsigned IRQ_FLUSH_DONE = 5;
  localparam int unsigned IRQ_DIR_PARITY = 6;
  localparam int unsigned IRQ_DMA_ERR = 7;
  localparam int unsigned IRQ_N = 8;

  // Writable registers, one select bit each
  localparam int unsigned WR_THRESHOLD = 0;
  localparam int unsigned WR_L1_PRESENT = 1;
  localparam int unsigned WR_IRQ_STATUS = 2;
  localparam int unsigned WR_IRQ_ENABLE = 3;
  localparam int unsigned WR_FLUSH_CTRL = 4;
  localparam int unsigned WR_FLUSH_BASE_LO = 5;
  localparam int unsigned WR_FLUSH_BASE_HI = 6;
  localparam int unsigned WR_FLUSH_LIMIT_LO = 7;
  localparam int unsigned WR_FLUSH_LIMIT_HI = 8;
  localparam int unsigned WR_ECC_CLEAR = 9;
  localparam int unsigned WR_DMA_ERR_CLEAR = 10;
  localparam int unsigned WR_CLASS = 11;
  localparam int unsigned WR_N = 12;

  // Registers
  threshold_t                   threshold_r;
  logic       [      CNT_W-1:0] l1_present_r;
  logic       [      IRQ_N-1:0] irq_status_r;
  logic       [      IRQ_N-1:0] irq_enable_r;
  logic                         flush_range_r;
  logic                         flush_pending_r;
  line_t                        flush_base_r;
  line_t                        flush_limit_r;

  // Counters and logs of the units
  word_t                        proto_err_count;
  word_t                        ecc_corr_count;
  logic       [ ECC_ADDR_W-1:0] ecc_corr_addr;
  logic       [      ECC_W-1:0] ecc_corr_synd;
  word_t                        ecc_uncorr_count;
  logic       [ ECC_ADDR_W-1:0] ecc_uncorr_addr;
  logic       [      ECC_W-1:0] ecc_uncorr_synd;
  logic                         ecc_uncorr_overflow;
  word_t                        ecc_scrub_drop_count;
  word_t                        axi_rerr_count;
  word_t                        axi_berr_count;
  word_t                        dir_parity_count;
  line_t                        dir_parity_line;
  word_t                        dma_err_count;
  logic                         dma_err_valid;
  addr_t                        dma_err_addr;
  logic       [   DMA_ID_W-1:0] dma_err_id;
  logic                         dma_err_write;
  logic                         dma_err_slverr;

  // Registered events
  logic       [PROTO_SRC_N-1:0] proto_err_r;
  logic       [ CTAB_ERR_W-1:0] proto_err_count_event_r;
  logic                         ecc_corr_event;
  logic                         ecc_uncorr_event;
  logic                         axi_rerr_r;
  logic                         axi_berr_r;
  logic                         flush_done_r;
  logic                         dir_parity_r;
  line_t                        dir_parity_event_line_r;
  logic                         dma_rd_err_r;
  logic                         dma_wr_err_r;
  addr_t                        dma_err_event_addr_r;
  logic       [   DMA_ID_W-1:0] dma_err_event_id_r;
  logic                         dma_err_event_write_r;
  logic                         dma_err_event_slverr_r;

  // APB access state
  logic                         setup;
  logic                         access;
  logic       [       WR_N-1:0] write_sel_nxt;
  logic       [       WR_N-1:0] write_sel_r;
  logic                         slverr_nxt;
  logic                         slverr_r;
  word_t                        rdata_nxt;
  word_t                        rdata_r;
  logic       [       WR_N-1:0] write_en;
  word_t                        wdata;
  strb_t                        wstrb;

  logic       [ APB_ADDR_W-1:0] addr;
  logic                         mapped;
  logic                         read_only;
  logic                         range_error;
  word_t                        read_value;
  // Only the field bits of a merged word are kept
  // verilator lint_off UNUSEDSIGNAL
  word_t                        threshold_merged;
  word_t                        l1_present_merged;
  word_t                        flush_ctrl_merged;
  word_t                        flush_base_lo_merged;
  word_t                        flush_base_hi_merged;
  word_t                        flush_limit_lo_merged;
  word_t                        flush_limit_hi_merged;
  // verilator lint_on UNUSEDSIGNAL
  logic                         flush_busy;
  logic                         ecc_clear;
  logic                         dma_err_clear;
  logic                         class_hit;
  logic                         class_read_only;
  logic                         class_range_error;
  word_t                        class_read_value;

  assign setup = i_apb_psel & ~i_apb_penable;
  assign access = i_apb_psel & i_apb_penable;
  assign wdata = i_apb_pwdata;
  assign wstrb = i_apb_pstrb;
  assign addr = {i_apb_paddr[APB_ADDR_W-1:WORD_OFFSET_W], WORD_OFFSET_W'(0)};
  assign flush_busy = i_flush_busy | flush_pending_r;

  // Strobed values of the checked registers
  assign threshold_merged = merge_strobe(word_t'(threshold_r), wdata, wstrb);
  assign l1_present_merged = merge_strobe(word_t'(l1_present_r), wdata, wstrb);

  // Decode and read data, setup phase
  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    range_error = 1'b0;
    read_value = '0;
    write_sel_nxt = '0;
    case (addr)
      ADDR_ID: begin
        read_only  = 1'b1;
        read_value = BLOCK_ID;
      end
      ADDR_SLICE: begin
        read_only  = 1'b1;
        read_value = word_t'(i_slice_id);
      end
      ADDR_THRESHOLD: begin
        read_value = word_t'(threshold_r);
        range_error = (threshold_merged[THRESHOLD_W-1:0] == '0) ||
            (threshold_merged[THRESHOLD_W-1:0] > THRESHOLD_W'(THRESHOLD_MAX));
        write_sel_nxt[WR_THRESHOLD] = 1'b1;
      end
      ADDR_L1_PRESENT: begin
        read_value = word_t'(l1_present_r);
        range_error = (l1_present_merged[CNT_W-1:0] == '0) ||
            (l1_present_merged[CNT_W-1:0] > CNT_W'(L1_COUNT));
        write_sel_nxt[WR_L1_PRESENT] = 1'b1;
      end
      ADDR_STATUS: begin
        read_only = 1'b1;
        read_value[STATUS_READY] = i_ready;
        read_value[STATUS_FLUSH_BUSY] = flush_busy;
      end
      ADDR_IRQ_STATUS: begin
        read_value = word_t'(irq_status_r);
        write_sel_nxt[WR_IRQ_STATUS] = 1'b1;
      end
      ADDR_IRQ_ENABLE: begin
        read_value = word_t'(irq_enable_r);
        write_sel_nxt[WR_IRQ_ENABLE] = 1'b1;
      end
      ADDR_PROTO_ERR_COUNT: begin
        read_only  = 1'b1;
        read_value = proto_err_count;
      end
      ADDR_FLUSH_CTRL: begin
        read_value[FLUSH_CTRL_RANGE] = flush_range_r;
        write_sel_nxt[WR_FLUSH_CTRL] = 1'b1;
      end
      ADDR_FLUSH_BASE_LO: begin
        read_value = {flush_base_r[LINE_LO_W-1:0], OFFSET_W'(0)};
        write_sel_nxt[WR_FLUSH_BASE_LO] = 1'b1;
      end
      ADDR_FLUSH_BASE_HI: begin
        read_value = word_t'(flush_base_r[LINE_W-1:LINE_LO_W]);
        write_sel_nxt[WR_FLUSH_BASE_HI] = 1'b1;
      end
      ADDR_FLUSH_LIMIT_LO: begin
        read_value = {flush_limit_r[LINE_LO_W-1:0], OFFSET_W'(0)};
        write_sel_nxt[WR_FLUSH_LIMIT_LO] = 1'b1;
      end
      ADDR_FLUSH_LIMIT_HI: begin
        read_value = word_t'(flush_limit_r[LINE_W-1:LINE_LO_W]);
        write_sel_nxt[WR_FLUSH_LIMIT_HI] = 1'b1;
      end
      ADDR_ECC_CORR_COUNT: begin
        read_only  = 1'b1;
        read_value = ecc_corr_count;
      end
      ADDR_ECC_CORR_ADDR_LO: begin
        read_only  = 1'b1;
        read_value = {ecc_corr_addr[ECC_ADDR_LO_W-1:0], ECC_ADDR_LSB'(0)};
      end
      ADDR_ECC_CORR_ADDR_HI: begin
        read_only  = 1'b1;
        read_value = word_t'(ecc_corr_addr[ECC_ADDR_W-1:ECC_ADDR_LO_W]);
      end
      ADDR_ECC_CORR_SYND: begin
        read_only  = 1'b1;
        read_value = word_t'(ecc_corr_synd);
      end
      ADDR_ECC_UNCORR_COUNT: begin
        read_only  = 1'b1;
        read_value = ecc_uncorr_count;
      end
      ADDR_ECC_UNCORR_ADDR_LO: begin
        read_only  = 1'b1;
        read_value = {ecc_uncorr_addr[ECC_ADDR_LO_W-1:0], ECC_ADDR_LSB'(0)};
      end
      ADDR_ECC_UNCORR_ADDR_HI: begin
        read_only  = 1'b1;
        read_value = word_t'(ecc_uncorr_addr[ECC_ADDR_W-1:ECC_ADDR_LO_W]);
      end
      ADDR_ECC_UNCORR_SYND: begin
        read_only  = 1'b1;
        read_value = word_t'(ecc_uncorr_synd);
      end
      ADDR_ECC_CLEAR: begin
        write_sel_nxt[WR_ECC_CLEAR] = 1'b1;
      end
      ADDR_AXI_RERR_COUNT: begin
        read_only  = 1'b1;
        read_value = axi_rerr_count;
      end
      ADDR_AXI_BERR_COUNT: begin
        read_only  = 1'b1;
        read_value = axi_berr_count;
      end
      ADDR_DIR_PARITY_COUNT: begin
        read_only  = 1'b1;
        read_value = dir_parity_count;
      end
      ADDR_EPOCH: begin
        read_only  = 1'b1;
        read_value = word_t'(i_epoch);
      end
      ADDR_DIR_PARITY_ADDR_LO: begin
        read_only  = 1'b1;
        read_value = {dir_parity_line[LINE_LO_W-1:0], OFFSET_W'(0)};
      end
      ADDR_DIR_PARITY_ADDR_HI: begin
        read_only  = 1'b1;
        read_value = word_t'(dir_parity_line[LINE_W-1:LINE_LO_W]);
      end
      ADDR_ECC_UNCORR_OVERFLOW: begin
        read_only  = 1'b1;
        read_value = word_t'(ecc_uncorr_overflow);
      end
      ADDR_ECC_SCRUB_DROP_COUNT: begin
        read_only  = 1'b1;
        read_value = ecc_scrub_drop_count;
      end
      ADDR_DMA_ERR_COUNT: begin
        read_only  = 1'b1;
        read_value = dma_err_count;
      end
      ADDR_DMA_ERR_ADDR_LO: begin
        read_only  = 1'b1;
        read_value = dma_err_addr[APB_DATA_W-1:0];
      end
      ADDR_DMA_ERR_ADDR_HI: begin
        read_only = 1'b1;
        read_value[DMA_ERR_ADDR_HI_W-1:0] = dma_err_addr[ADDR_W-1:APB_DATA_W];
        read_value[DMA_ERR_WRITE] = dma_err_write;
        read_value[DMA_ERR_SLVERR] = dma_err_slverr;
        read_value[DMA_ERR_ID_LSB+:DMA_ID_W] = dma_err_id;
        read_value[DMA_ERR_VALID] = dma_err_valid;
      end
      ADDR_DMA_ERR_CLEAR: begin
        write_sel_nxt[WR_DMA_ERR_CLEAR] = 1'b1;
      end
      default: begin
        mapped = class_hit;
        read_only = class_read_only;
        range_error = class_range_error;
        read_value = class_read_value;
        write_sel_nxt[WR_CLASS] = class_hit;
      end
    endcase
  end

  // An erroneous access has no effect and reads 0
  always_comb begin
    if (i_apb_pwrite) begin
      slverr_nxt = ~mapped | read_only | range_error;
      rdata_nxt  = '0;
    end else begin
      slverr_nxt = ~mapped;
      rdata_nxt  = read_value;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_sel_r <= '0;
      slverr_r <= 1'b0;
      rdata_r <= '0;
    end else if (setup) begin
      write_sel_r <= (i_apb_pwrite && !slverr_nxt) ? write_sel_nxt : '0;
      slverr_r <= slverr_nxt;
      rdata_r <= rdata_nxt;
    end else begin
      write_sel_r <= '0;
      slverr_r <= 1'b0;
      rdata_r <= '0;
    end
  end

  assign o_apb_pready = 1'b1;
  assign o_apb_prdata = rdata_r;
  assign o_apb_pslverr = slverr_r;
  assign write_en = access ? write_sel_r : '0;

  // Configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_r  <= THRESHOLD_RESET;
      l1_present_r <= L1_PRESENT_RESET;
      irq_enable_r <= '0;
    end else begin
      if (write_en[WR_THRESHOLD]) begin
        threshold_r <= threshold_merged[THRESHOLD_W-1:0];
      end
      if (write_en[WR_L1_PRESENT]) begin
        l1_present_r <= l1_present_merged[CNT_W-1:0];
      end
      if (write_en[WR_IRQ_ENABLE]) begin
        irq_enable_r <= IRQ_N'(merge_strobe(word_t'(irq_enable_r), wdata, wstrb));
      end
    end
  end

  // Flush control
  logic flush_idle;
  logic flush_start_write;

  // The pipeline and the write-back buffer read RANGE and the range live during the walk, so
  // none of the flush registers takes a write while FLUSH_BUSY is set
  assign flush_idle = ~flush_busy;
  assign flush_ctrl_merged = merge_strobe(word_t'(flush_range_r) << FLUSH_CTRL_RANGE, wdata, wstrb);
  assign flush_start_write = write_en[WR_FLUSH_CTRL] & wstrb[0] & wdata[FLUSH_CTRL_START];
  assign flush_base_lo_merged = merge_strobe(
      {flush_base_r[LINE_LO_W-1:0], OFFSET_W'(0)}, wdata, wstrb
  );
  assign flush_base_hi_merged = merge_strobe(
      word_t'(flush_base_r[LINE_W-1:LINE_LO_W]), wdata, wstrb
  );
  assign flush_limit_lo_merged = merge_strobe(
      {flush_limit_r[LINE_LO_W-1:0], OFFSET_W'(0)}, wdata, wstrb
  );
  assign flush_limit_hi_merged = merge_strobe(
      word_t'(flush_limit_r[LINE_W-1:LINE_LO_W]), wdata, wstrb
  );

  // A START written during the array clear waits here until the clear is done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_range_r <= 1'b0;
      flush_pending_r <= 1'b0;
      flush_base_r <= '0;
      flush_limit_r <= '0;
    end else begin
      if (write_en[WR_FLUSH_CTRL] && flush_idle) begin
        flush_range_r <= flush_ctrl_merged[FLUSH_CTRL_RANGE];
      end
      if (flush_start_write && flush_idle) begin
        flush_pending_r <= 1'b1;
      end else if (flush_pending_r && i_ready) begin
        flush_pending_r <= 1'b0;
      end
      if (write_en[WR_FLUSH_BASE_LO] && flush_idle) begin
        flush_base_r[LINE_LO_W-1:0] <= flush_base_lo_merged[APB_DATA_W-1:OFFSET_W];
      end
      if (write_en[WR_FLUSH_BASE_HI] && flush_idle) begin
        flush_base_r[LINE_W-1:LINE_LO_W] <= flush_base_hi_merged[LINE_HI_W-1:0];
      end
      if (write_en[WR_FLUSH_LIMIT_LO] && flush_idle) begin
        flush_limit_r[LINE_LO_W-1:0] <= flush_limit_lo_merged[APB_DATA_W-1:OFFSET_W];
      end
      if (write_en[WR_FLUSH_LIMIT_HI] && flush_idle) begin
        flush_limit_r[LINE_W-1:LINE_LO_W] <= flush_limit_hi_merged[LINE_HI_W-1:0];
      end
    end
  end

  assign o_flush_start = flush_pending_r & i_ready;
  assign o_flush_range = flush_range_r;
  assign o_flush_base  = flush_base_r;
  assign o_flush_limit = flush_limit_r;
  assign o_threshold   = threshold_r;
  assign o_l1_present  = l1_present_r;

  // Event capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      proto_err_r <= '0;
      proto_err_count_event_r <= '0;
      axi_rerr_r <= 1'b0;
      axi_berr_r <= 1'b0;
      flush_done_r <= 1'b0;
      dir_parity_r <= 1'b0;
      dma_rd_err_r <= 1'b0;
      dma_wr_err_r <= 1'b0;
    end else begin
      proto_err_r <= i_proto_err;
      proto_err_count_event_r <= i_proto_err_count;
      axi_rerr_r <= i_axi_rerr;
      axi_berr_r <= i_axi_berr;
      flush_done_r <= i_flush_done;
      dir_parity_r <= i_dir_parity;
      dma_rd_err_r <= i_dma_rd_err_valid;
      dma_wr_err_r <= i_dma_wr_err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dir_parity) begin
      dir_parity_event_line_r <= i_dir_parity_line;
    end
    // A read and a write refused in one cycle are both counted, and the read is captured
    if (i_dma_rd_err_valid) begin
      dma_err_event_addr_r   <= i_dma_rd_err_addr;
      dma_err_event_id_r     <= i_dma_rd_err_id;
      dma_err_event_write_r  <= 1'b0;
      dma_err_event_slverr_r <= i_dma_rd_err_slverr;
    end else if (i_dma_wr_err_valid) begin
      dma_err_event_addr_r   <= i_dma_wr_err_addr;
      dma_err_event_id_r     <= i_dma_wr_err_id;
      dma_err_event_write_r  <= 1'b1;
      dma_err_event_slverr_r <= i_dma_wr_err_slverr;
    end
  end

  // Interrupt status, an event wins over a clear in the same cycle
  logic [IRQ_N-1:0] irq_event;
  logic [IRQ_N-1:0] irq_clear;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_PROTO_ERR] = (proto_err_r != '0) || (proto_err_count_event_r != '0);
    irq_event[IRQ_ECC_CORR] = ecc_corr_event;
    irq_event[IRQ_ECC_UNCORR] = ecc_uncorr_event;
    irq_event[IRQ_AXI_RERR] = axi_rerr_r;
    irq_event[IRQ_AXI_BERR] = axi_berr_r;
    irq_event[IRQ_FLUSH_DONE] = flush_done_r;
    irq_event[IRQ_DIR_PARITY] = dir_parity_r;
    irq_event[IRQ_DMA_ERR] = dma_rd_err_r | dma_wr_err_r;
  end

  assign irq_clear = write_en[WR_IRQ_STATUS] ? IRQ_N'(merge_strobe('0, wdata, wstrb)) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_event;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  // Error counters
  fel_error_counters u_error_counters (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_proto_err       (proto_err_r),
      .i_proto_err_count (proto_err_count_event_r),
      .i_axi_rerr        (axi_rerr_r),
      .i_axi_berr        (axi_berr_r),
      .i_dir_parity      (dir_parity_r),
      .i_dir_parity_line (dir_parity_event_line_r),
      .o_proto_err_count (proto_err_count),
      .o_axi_rerr_count  (axi_rerr_count),
      .o_axi_berr_count  (axi_berr_count),
      .o_dir_parity_count(dir_parity_count),
      .o_dir_parity_line (dir_parity_line)
  );

  // ECC log
  assign ecc_clear = write_en[WR_ECC_CLEAR] & wstrb[0] & wdata[0];

  fel_ecc_log #(
      .WORD_ADDR_LSB(ECC_ADDR_LSB)
  ) u_ecc_log (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (ecc_clear),
      .i_corr_count      (i_ecc_corr_count),
      .i_corr_addr       (i_ecc_corr_addr),
      .i_corr_synd       (i_ecc_corr_synd),
      .i_uncorr_count    (i_ecc_uncorr_count),
      .i_uncorr_addr     (i_ecc_uncorr_addr),
      .i_uncorr_synd     (i_ecc_uncorr_synd),
      .i_scrub_drop      (i_scrub_drop),
      .o_corr_event      (ecc_corr_event),
      .o_uncorr_event    (ecc_uncorr_event),
      .o_corr_count      (ecc_corr_count),
      .o_corr_addr       (ecc_corr_addr),
      .o_corr_synd       (ecc_corr_synd),
      .o_uncorr_count    (ecc_uncorr_count),
      .o_uncorr_addr     (ecc_uncorr_addr),
      .o_uncorr_synd     (ecc_uncorr_synd),
      .o_uncorr_overflow (ecc_uncorr_overflow),
      .o_scrub_drop_count(ecc_scrub_drop_count)
  );

  // Refused DMA bursts
  logic [1:0] dma_err_increment;

  assign dma_err_increment = {1'b0, dma_rd_err_r} + {1'b0, dma_wr_err_r};
  assign dma_err_clear = write_en[WR_DMA_ERR_CLEAR] & wstrb[0] & wdata[0];

  fel_dma_error_log u_dma_error_log (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (dma_err_clear),
      .i_increment(dma_err_increment),
      .i_addr     (dma_err_event_addr_r),
      .i_id       (dma_err_event_id_r),
      .i_write    (dma_err_event_write_r),
      .i_slverr   (dma_err_event_slverr_r),
      .o_count    (dma_err_count),
      .o_valid    (dma_err_valid),
      .o_addr     (dma_err_addr),
      .o_id       (dma_err_id),
      .o_write    (dma_err_write),
      .o_slverr   (dma_err_slverr)
  );

  // Way partitioning
  fel_class_regs u_class_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_addr            (addr),
      .i_wdata           (wdata),
      .i_wstrb           (wstrb),
      .i_write           (write_en[WR_CLASS]),
      .o_hit             (class_hit),
      .o_read_only       (class_read_only),
      .o_range_error     (class_range_error),
      .o_read_value      (class_read_value),
      .o_l1_class        (o_l1_class),
      .o_dma_rd_class    (o_dma_rd_class),
      .o_dma_wr_class    (o_dma_wr_class),
      .o_way_mask        (o_way_mask),
      .o_way_mask_write  (o_way_mask_write),
      .i_class_miss_valid(i_class_miss_valid),
      .i_class_miss_class(i_class_miss_class)
  );

`ifndef SYNTHESIS
  // APB protocol
  property p_penable_needs_psel;
    @(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel;
  endproperty
  a_penable_needs_psel :
  assert property (p_penable_needs_psel)
  else $error("PENABLE without PSEL");

  property p_access_follows_setup;
    @(posedge i_clk) disable iff (!i_rst_n) setup |=> access;
  endproperty
  a_access_follows_setup :
  assert property (p_access_follows_setup)
  else $error("APB setup phase not followed by an access phase");

  property p_access_after_setup;
    @(posedge i_clk) disable iff (!i_rst_n) access |-> $past(
        setup
    );
  endproperty
  a_access_after_setup :
  assert property (p_access_after_setup)
  else $error("APB access phase without a setup phase");

  property p_stable_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) access |-> $stable(
        i_apb_paddr
    ) && $stable(
        i_apb_pwrite
    ) && $stable(
        i_apb_pprot
    ) && (!i_apb_pwrite || ($stable(
        i_apb_pwdata
    ) && $stable(
        i_apb_pstrb
    )));
  endproperty
  a_stable_in_access :
  assert property (p_stable_in_access)
  else $error("APB address or write data changed between setup and access");

  // Register invariants
  property p_threshold_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    threshold_r != '0 && threshold_r <= THRESHOLD_W'(THRESHOLD_MAX);
  endproperty
  a_threshold_range :
  assert property (p_threshold_range)
  else $error("THRESHOLD out of range");

  property p_l1_present_range;
    @(posedge i_clk) disable iff (!i_rst_n) l1_present_r != '0 && l1_present_r <= CNT_W'(L1_COUNT);
  endproperty
  a_l1_present_range :
  assert property (p_l1_present_range)
  else $error("L1_PRESENT out of range");

  property p_flush_start_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_flush_start |=> !o_flush_start;
  endproperty
  a_flush_start_pulse :
  assert property (p_flush_start_pulse)
  else $error("flush start longer than one cycle");

  property p_flush_range_held;
    @(posedge i_clk) disable iff (!i_rst_n) flush_busy |=> $stable(
        flush_range_r
    ) && $stable(
        flush_base_r
    ) && $stable(
        flush_limit_r
    );
  endproperty
  a_flush_range_held :
  assert property (p_flush_range_held)
  else $error("RANGE or the flush range written while FLUSH_BUSY is set");

  property p_write_one_hot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        write_sel_r
    );
  endproperty
  a_write_one_hot :
  assert property (p_write_one_hot)
  else $error("more than one register selected for a write");

`endif

endmodule
