// Way-partitioning registers of the APB block. We hold the class of every L1 and DMA ID, the ways
// each class may fill and a miss count per class. The register block decodes our window in the
// setup phase through o_hit and the read and check outputs, and a write lands at the end of the
// access phase, when the address, data and strobes are still those of the setup phase.
module fel_class_regs
  import fel_pkg::*;
  import fel_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic  [APB_ADDR_W-1:0] i_addr,
    input  word_t                  i_wdata,
    input  strb_t                  i_wstrb,
    input  logic                   i_write,
    output logic                   o_hit,
    output logic                   o_read_only,
    output logic                   o_range_error,
    output word_t                  o_read_value,

    output l1_class_map_t  o_l1_class,
    output dma_class_map_t o_dma_rd_class,
    output dma_class_map_t o_dma_wr_class,
    output class_masks_t   o_way_mask,
    output logic           o_way_mask_write,

    input logic       i_class_miss_valid,
    input req_class_t i_class_miss_class
);

  localparam int unsigned MAP_INDEX_W = $clog2(CLASS_MAP_N);
  localparam int unsigned CLASS_INDEX_W = $clog2(CLASS_N);
  localparam int unsigned MAP_TAG_LSB = WORD_OFFSET_W + MAP_INDEX_W;
  localparam int unsigned CLASS_TAG_LSB = WORD_OFFSET_W + CLASS_INDEX_W;
  localparam int unsigned DMA_MAP_W = $bits(dma_class_map_t);
  localparam int unsigned MAP_FLAT_W = CLASS_MAP_N * APB_DATA_W;
  localparam int unsigned CLASSES_PER_BYTE = 8 / CLASS_W;

  l1_class_map_t                      class_map_r;
  dma_class_map_t                     dma_rd_class_r;
  dma_class_map_t                     dma_wr_class_r;
  class_masks_t                       way_mask_r;
  logic                               way_mask_write_r;
  logic                               miss_valid_r;
  req_class_t                         miss_class_r;
  word_t          [      CLASS_N-1:0] miss_count;

  // Address decode
  logic                               map_sel;
  logic                               dma_rd_sel;
  logic                               dma_wr_sel;
  logic                               mask_sel;
  logic                               count_sel;
  logic           [  MAP_INDEX_W-1:0] map_index;
  logic           [CLASS_INDEX_W-1:0] class_index;

  assign map_index = i_addr[WORD_OFFSET_W+:MAP_INDEX_W];
  assign class_index = i_addr[WORD_OFFSET_W+:CLASS_INDEX_W];
  assign map_sel = i_addr[APB_ADDR_W-1:MAP_TAG_LSB] == ADDR_CLASS_MAP[APB_ADDR_W-1:MAP_TAG_LSB];
  assign dma_rd_sel = i_addr == ADDR_DMA_RD_CLASS;
  assign dma_wr_sel = i_addr == ADDR_DMA_WR_CLASS;
  assign mask_sel = i_addr[APB_ADDR_W-1:CLASS_TAG_LSB] == ADDR_WAY_MASK[APB_ADDR_W-1:CLASS_TAG_LSB];
  assign count_sel =
      i_addr[APB_ADDR_W-1:CLASS_TAG_LSB] == ADDR_CLASS_MISS_COUNT[APB_ADDR_W-1:CLASS_TAG_LSB];

  // Map registers as read. L1s past the build's count read 0.
  typedef word_t [CLASS_MAP_N-1:0] map_words_t;
  map_words_t map_words;

  assign map_words = map_words_t'(MAP_FLAT_W'(class_map_r));

  // Only the mask field of a merged word is kept
  // verilator lint_off UNUSEDSIGNAL
  word_t mask_merged;
  // verilator lint_on UNUSEDSIGNAL
  word_t dma_rd_merged;
  word_t dma_wr_merged;

  assign mask_merged   = merge_strobe(word_t'(way_mask_r[class_index]), i_wdata, i_wstrb);
  assign dma_rd_merged = merge_strobe(word_t'(dma_rd_class_r), i_wdata, i_wstrb);
  assign dma_wr_merged = merge_strobe(word_t'(dma_wr_class_r), i_wdata, i_wstrb);

  // Read value and checks
  always_comb begin
    o_hit = map_sel | dma_rd_sel | dma_wr_sel | mask_sel | count_sel;
    o_read_only = count_sel;
    o_range_error = mask_sel && (mask_merged[WAYS-1:0] == '0);
    o_read_value = '0;
    if (map_sel) begin
      o_read_value = map_words[map_index];
    end else if (dma_rd_sel) begin
      o_read_value = word_t'(dma_rd_class_r);
    end else if (dma_wr_sel) begin
      o_read_value = word_t'(dma_wr_class_r);
    end else if (mask_sel) begin
      o_read_value = word_t'(way_mask_r[class_index]);
    end else if (count_sel) begin
      o_read_value = miss_count[class_index];
    end
  end

  // Writes. A map byte holds four L1s, so each L1 takes the strobe of its byte.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_map_r <= '0;
      dma_rd_class_r <= '0;
      dma_wr_class_r <= '0;
      way_mask_r <= '1;
      way_mask_write_r <= 1'b0;
    end else begin
      for (int unsigned l1 = 0; l1 < L1_COUNT; l1++) begin
        if (i_write && map_sel && map_index == MAP_INDEX_W'(l1 / CLASS_MAP_PER_WORD) &&
            i_wstrb[(l1 % CLASS_MAP_PER_WORD) / CLASSES_PER_BYTE]) begin
          class_map_r[l1] <= i_wdata[CLASS_W*(l1%CLASS_MAP_PER_WORD)+:CLASS_W];
        end
      end
      if (i_write && dma_rd_sel) begin
        dma_rd_class_r <= dma_class_map_t'(dma_rd_merged[DMA_MAP_W-1:0]);
      end
      if (i_write && dma_wr_sel) begin
        dma_wr_class_r <= dma_class_map_t'(dma_wr_merged[DMA_MAP_W-1:0]);
      end
      if (i_write && mask_sel) begin
        way_mask_r[class_index] <= mask_merged[WAYS-1:0];
      end
      way_mask_write_r <= i_write && mask_sel;
    end
  end

  assign o_l1_class = class_map_r;
  assign o_dma_rd_class = dma_rd_class_r;
  assign o_dma_wr_class = dma_wr_class_r;
  assign o_way_mask = way_mask_r;
  assign o_way_mask_write = way_mask_write_r;

  // Miss counts, registered once like the other events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_valid_r <= 1'b0;
    end else begin
      miss_valid_r <= i_class_miss_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    miss_class_r <= i_class_miss_class;
  end

  for (genvar c = 0; c < CLASS_N; c++) begin : g_miss_count
    fel_sat_counter #(
        .WIDTH(APB_DATA_W),
        .INC_W(1)
    ) u_miss_count (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_clear    (1'b0),
        .i_increment(miss_valid_r && miss_class_r == req_class_t'(c)),
        .o_count    (miss_count[c])
    );
  end

`ifndef SYNTHESIS
  function automatic logic masks_filled(class_masks_t masks);
    logic filled;
    filled = 1'b1;
    for (int unsigned c = 0; c < CLASS_N; c++) begin
      filled = filled && masks[c] != '0;
    end
    return filled;
  endfunction

  // Every class keeps at least one way
  property p_masks_filled;
    @(posedge i_clk) disable iff (!i_rst_n) masks_filled(
        way_mask_r
    );
  endproperty
  a_masks_filled :
  assert property (p_masks_filled)
  else $error("WAY_MASK with no way set");

  property p_mask_write_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_way_mask_write |=> !o_way_mask_write;
  endproperty
  a_mask_write_pulse :
  assert property (p_mask_write_pulse)
  else $error("WAY_MASK write pulse longer than one cycle");
`endif

endmodule
