// Knobs of one test run
class tb_cfg;
  slice_t slice_id = 6'd21;

  // Networks
  int unsigned hop_min = 1;
  int unsigned hop_max = 8;
  int unsigned source_gap_percent = 10;
  int unsigned sink_stall_percent = 10;
  bit drsp_hold = 0;

  // Memory side
  int unsigned dram_latency_min = 20;
  int unsigned dram_latency_max = 40;
  bit dram_whole_bursts = 0;
  int unsigned axi_ready_percent = 80;
  int unsigned rresp_error_percent = 0;
  int unsigned bresp_error_percent = 0;
  int unsigned ruser_poison_percent = 0;

  // L1 and core
  int unsigned l1_capacity = 6;
  int unsigned l1_drop_permille = 0;
  int unsigned core_issue_percent = 50;
  int unsigned core_outstanding = 4;
  int unsigned store_buffer_depth = 4;

  // DMA master: percent of cycles with RREADY or BREADY high, percent of cycles in which a free
  // channel starts nothing, and percent of writes whose W beats are offered before their AW
  int unsigned dma_rready_percent = 80;
  int unsigned dma_bready_percent = 80;
  int unsigned dma_gap_percent = 20;
  int unsigned dma_w_early_percent = 30;

  // Checks
  int unsigned watchdog_cycles = 20000;
endclass
