// Felling-L2 slice top
module fel_l2
  import fel_pkg::*;
  import fel_pipe_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input slice_t i_slice_id,

    // Direct request
    input  logic       i_dreq_valid,
    output logic       o_dreq_ready,
    input  dreq_flit_t i_dreq_flit,

    // Direct response
    output logic       o_drsp_valid,
    input  logic       i_drsp_ready,
    output drsp_flit_t o_drsp_flit,

    // Coherence request
    output logic       o_creq_valid,
    input  logic       i_creq_ready,
    output creq_flit_t o_creq_flit,

    // Coherence acknowledgment
    input  logic       i_cack_valid,
    output logic       o_cack_ready,
    input  cack_flit_t i_cack_flit,

    // Cleanup
    input  logic        i_clnup_valid,
    output logic        o_clnup_ready,
    input  clnup_flit_t i_clnup_flit,

    // AXI4 master, write address
    output logic                 o_axi_awvalid,
    input  logic                 i_axi_awready,
    output logic  [AXI_ID_W-1:0] o_axi_awid,
    output addr_t                o_axi_awaddr,
    output logic  [         7:0] o_axi_awlen,
    output logic  [         2:0] o_axi_awsize,
    output logic  [         1:0] o_axi_awburst,
    output logic  [         3:0] o_axi_awcache,
    output logic  [         2:0] o_axi_awprot,

    // AXI4 master, write data
    output logic                   o_axi_wvalid,
    input  logic                   i_axi_wready,
    output data_t                  o_axi_wdata,
    output be_t                    o_axi_wstrb,
    output logic                   o_axi_wlast,
    output logic  [AXI_USER_W-1:0] o_axi_wuser,

    // AXI4 master, write response
    input  logic                i_axi_bvalid,
    output logic                o_axi_bready,
    input  logic [AXI_ID_W-1:0] i_axi_bid,
    input  logic [         1:0] i_axi_bresp,

    // AXI4 master, read address
    output logic                 o_axi_arvalid,
    input  logic                 i_axi_arready,
    output logic  [AXI_ID_W-1:0] o_axi_arid,
    output addr_t                o_axi_araddr,
    output logic  [         7:0] o_axi_arlen,
    output logic  [         2:0] o_axi_arsize,
    output logic  [         1:0] o_axi_arburst,
    output logic  [         3:0] o_axi_arcache,
    output logic  [         2:0] o_axi_arprot,

    // AXI4 master, read data
    input  logic                   i_axi_rvalid,
    output logic                   o_axi_rready,
    input  logic  [  AXI_ID_W-1:0] i_axi_rid,
    input  data_t                  i_axi_rdata,
    input  logic  [           1:0] i_axi_rresp,
    input  logic                   i_axi_rlast,
    input  logic  [AXI_USER_W-1:0] i_axi_ruser,

    // AXI4 DMA slave, write address
    input  logic                 i_dma_awvalid,
    output logic                 o_dma_awready,
    input  logic  [DMA_ID_W-1:0] i_dma_awid,
    input  addr_t                i_dma_awaddr,
    input  logic  [         7:0] i_dma_awlen,
    input  logic  [         2:0] i_dma_awsize,
    input  logic  [         1:0] i_dma_awburst,
    input  logic                 i_dma_awlock,
    input  logic  [         3:0] i_dma_awcache,
    input  logic  [         2:0] i_dma_awprot,
    input  logic  [         3:0] i_dma_awqos,
    input  logic  [         3:0] i_dma_awregion,

    // AXI4 DMA slave, write data
    input  logic  i_dma_wvalid,
    output logic  o_dma_wready,
    input  data_t i_dma_wdata,
    input  be_t   i_dma_wstrb,
    input  logic  i_dma_wlast,

    // AXI4 DMA slave, write response
    output logic                o_dma_bvalid,
    input  logic                i_dma_bready,
    output logic [DMA_ID_W-1:0] o_dma_bid,
    output logic [         1:0] o_dma_bresp,

    // AXI4 DMA slave, read address
    input  logic                 i_dma_arvalid,
    output logic                 o_dma_arready,
    input  logic  [DMA_ID_W-1:0] i_dma_arid,
    input  addr_t                i_dma_araddr,
    input  logic  [         7:0] i_dma_arlen,
    input  logic  [         2:0] i_dma_arsize,
    input  logic  [         1:0] i_dma_arburst,
    input  logic                 i_dma_arlock,
    input  logic  [         3:0] i_dma_arcache,
    input  logic  [         2:0] i_dma_arprot,
    input  logic  [         3:0] i_dma_arqos,
    input  logic  [         3:0] i_dma_arregion,

    // AXI4 DMA slave, read data
    output logic                 o_dma_rvalid,
    input  logic                 i_dma_rready,
    output logic  [DMA_ID_W-1:0] o_dma_rid,
    output data_t                o_dma_rdata,
    output logic  [         1:0] o_dma_rresp,
    output logic                 o_dma_rlast,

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

    output logic o_irq
);

  // Internal wiring
  logic                           pipe_ready;
  threshold_t                     threshold;
  logic         [      CNT_W-1:0] l1_present;
  epoch_t                         epoch;

  logic                           op_valid;
  pipe_op_t                       op;
  hold_t                          hold;
  set_way_t     [     WAIT_N-1:0] kept;
  set_way_t     [     WAIT_N-1:0] held;
  set_way_t                       handoff;
  set_way_t                       filled;
  logic                           ingress_idle;
  logic                           p2_valid;
  p2_outcome_t                    p2;
  logic                           rsp_return;
  logic                           rsp_slot_free;

  logic                           clnup_valid;
  logic                           clnup_ready;
  l1_id_t                         clnup_src;
  line_t                          clnup_line;

  logic                           fill_valid;
  logic                           fill_ready;
  fill_req_t                      fill;

  logic                           maint_valid;
  logic                           maint_ready;
  pipe_op_t                       maint_op;

  line_t                          ctab_lookup_line;
  set_t                           ctab_lookup_set;
  logic                           ctab_lookup_hit;
  ctab_idx_t                      ctab_lookup_idx;
  tx_type_e                       ctab_lookup_type;
  way_mask_t                      ctab_way_lock;
  logic         [     CTAB_N-1:0] ctab_free;
  logic                           ctab_open_valid;
  ctab_idx_t                      ctab_open_idx;
  ctab_open_t                     ctab_open;
  logic                           ctab_dec_valid;
  ctab_idx_t                      ctab_dec_idx;
  line_t                          sink_line;
  logic                           sink_hit;
  ctab_idx_t                      sink_idx;
  tx_type_e                       sink_type;
  logic                           ack_valid;
  ctab_idx_t                      ack_idx;
  l1_id_t                         ack_src;
  logic                           sink_dec_valid;
  ctab_idx_t                      sink_dec_idx;
  logic                           full_dec_valid;
  ctab_idx_t                      full_dec_idx;
  logic         [     CTAB_N-1:0] entry_valid;
  ctab_open_t   [     CTAB_N-1:0] entry;
  logic                           opened_valid;
  ctab_idx_t                      opened_idx;
  logic                           cpl_valid;
  held_rsp_t                      cpl;
  logic                           cpl_ready;
  logic                           mshr_notify_valid;
  mshr_idx_t                      mshr_notify_idx;
  logic                           ctab_free_valid;
  line_t                          ctab_free_line;
  way_t                           ctab_free_way;
  logic                           ctab_free_full;
  logic                           ctab_full_open;
  line_t                          full_line;
  logic                           sink_full_queued;
  logic                           ingress_full_queued;
  logic                           ctab_idle;

  line_t                          mshr_lookup_line;
  set_t                           mshr_lookup_set;
  logic                           mshr_lookup_hit;
  mshr_idx_t                      mshr_lookup_idx;
  logic                           mshr_lookup_mergeable;
  way_mask_t                      mshr_way_lock;
  logic         [     MSHR_N-1:0] mshr_free;
  logic                           mshr_alloc_valid;
  mshr_idx_t                      mshr_alloc_idx;
  mshr_alloc_t                    mshr_alloc;
  logic                           mshr_merge_valid;
  mshr_idx_t                      mshr_merge_idx;
  rsp_target_t                    mshr_merge_target;
  dma_target_t                    mshr_merge_dma;
  logic                           mshr_fill_done_valid;
  mshr_idx_t                      mshr_fill_done_idx;
  mshr_idx_t                      fill_rd_idx;
  beat_t                          fill_rd_beat;
  data_t                          fill_rd_data;
  poison_t                        fill_rd_poison;
  logic                           mshr_free_valid;
  line_t                          mshr_free_line;
  way_t                           mshr_free_way;

  logic         [       WB_N-1:0] wb_free_lb;
  logic         [      PWL_N-1:0] wb_free_pwl;
  logic                           wb_alloc_valid;
  wb_idx_t                        wb_alloc_lb;
  pwl_idx_t                       wb_alloc_pwl;
  line_t                          wb_alloc_line;
  line_t                          wb_lookup_line;
  logic                           wb_lookup_lb_hit;
  wb_idx_t                        wb_lookup_lb_idx;
  logic                           wb_lookup_pwl_hit;
  pwl_idx_t                       wb_lookup_pwl_idx;
  logic         [       WB_N-1:0] wb_lb_complete;
  wb_idx_t                        wb_lb_rd_idx;
  data_t        [      BEATS-1:0] wb_lb_rd_data;
  poison_t      [      BEATS-1:0] wb_lb_rd_poison;
  logic         [       WB_N-1:0] wb_lb_pin;
  logic                           wb_b_done_valid;
  pwl_idx_t                       wb_b_done_idx;
  logic                           wb_free_pulse;
  logic                           wb_flush_wait;
  logic                           flush_wb_mark;
  logic                           flush_wb_track;

  logic                           data_cmd_valid;
  data_cmd_t                      data_cmd;
  logic                           data_fill_next_valid;
  mshr_idx_t                      data_fill_next_mshr;
  dma_wslot_t                     data_wbuf_p1;
  dma_wslot_t                     data_wbuf_p2;
  dma_wr_done_t                   dma_wr_done;
  logic         [      BEATS-1:0] beat_valid;
  rsp_idx_t     [      BEATS-1:0] beat_slot;
  data_t        [      BEATS-1:0] beat_data;
  poison_t      [      BEATS-1:0] beat_poison;
  logic         [      BEATS-1:0] victim_valid;
  wb_idx_t      [      BEATS-1:0] victim_idx;
  data_t        [      BEATS-1:0] victim_data;
  poison_t      [      BEATS-1:0] victim_poison;
  logic         [    WPASS_N-1:0] wpass_valid;
  set_t         [    WPASS_N-1:0] wpass_set;
  way_t         [    WPASS_N-1:0] wpass_way;
  logic                           wpass_done_valid;
  set_t                           wpass_done_set;
  way_t                           wpass_done_way;
  logic                           wave_due;
  logic         [ECC_EVENT_W-1:0] ecc_corr_count;
  addr_t                          ecc_corr_addr;
  logic         [      ECC_W-1:0] ecc_corr_synd;
  logic         [ECC_EVENT_W-1:0] ecc_uncorr_count;
  addr_t                          ecc_uncorr_addr;
  logic         [      ECC_W-1:0] ecc_uncorr_synd;
  logic                           scrub_valid;
  line_t                          scrub_line;
  logic                           scrub_drop;

  logic                           rsp_cmd_valid;
  rsp_cmd_t                       rsp_cmd;
  rsp_idx_t                       rsp_alloc_slot;

  logic         [PROTO_SRC_N-1:0] proto_err;
  logic         [ CTAB_ERR_W-1:0] ctab_proto_err_count;
  logic                           dir_parity_err;
  line_t                          dir_parity_line;
  logic                           axi_rerr;
  logic                           axi_berr;

  logic                           flush_start;
  logic                           flush_range;
  line_t                          flush_base;
  line_t                          flush_limit;
  logic                           flush_busy;
  logic                           flush_done;
  logic                           flush_leave;
  logic                           ctab_flush_open;


  // DMA port
  logic                           dma_rd_op_valid;
  logic                           dma_rd_op_ready;
  line_t                          dma_rd_op_line;
  rbuf_idx_t                      dma_rd_op_slot;
  logic                           dma_wr_op_valid;
  logic                           dma_wr_op_ready;
  line_t                          dma_wr_op_line;
  wbuf_idx_t                      dma_wr_op_slot;
  logic                           dma_wr_op_full;
  logic         [      BEATS-1:0] rbuf_we;
  rbuf_mask_t   [      BEATS-1:0] rbuf_rows;
  data_t        [      BEATS-1:0] rbuf_data;
  poison_t      [      BEATS-1:0] rbuf_poison;
  logic         [      BEATS-1:0] wbuf_re;
  wbuf_idx_t    [      BEATS-1:0] wbuf_slot;
  data_t        [      BEATS-1:0] wbuf_data;
  be_t          [      BEATS-1:0] wbuf_be;
  logic                           ctab_dma_b_valid;
  wbuf_idx_t                      ctab_dma_b_slot;
  logic                           dma_rd_err_valid;
  addr_t                          dma_rd_err_addr;
  logic         [   DMA_ID_W-1:0] dma_rd_err_id;
  logic                           dma_rd_err_slverr;
  logic                           dma_wr_err_valid;
  addr_t                          dma_wr_err_addr;
  logic         [   DMA_ID_W-1:0] dma_wr_err_id;
  logic                           dma_wr_err_slverr;
  logic                           dma_rd_idle;
  logic                           dma_wr_idle;

  // Handshake outputs, held low in every reset cycle so that no port takes a transfer in reset
  logic                           dreq_ready;
  logic                           cack_ready;
  logic                           clnup_port_ready;
  logic                           apb_pready;
  logic                           drsp_valid;
  logic                           creq_valid;
  logic                           axi_awvalid;
  logic                           axi_wvalid;
  logic                           axi_arvalid;
  logic                           axi_rready;
  logic                           axi_bready;
  logic                           dma_awready;
  logic                           dma_wready;
  logic                           dma_bvalid;
  logic                           dma_arready;
  logic                           dma_rvalid;

  assign o_dreq_ready  = dreq_ready & i_rst_n;
  assign o_cack_ready  = cack_ready & i_rst_n;
  assign o_clnup_ready = clnup_port_ready & i_rst_n;
  assign o_apb_pready  = apb_pready & i_rst_n;
  assign o_drsp_valid  = drsp_valid & i_rst_n;
  assign o_creq_valid  = creq_valid & i_rst_n;
  assign o_axi_awvalid = axi_awvalid & i_rst_n;
  assign o_axi_wvalid  = axi_wvalid & i_rst_n;
  assign o_axi_arvalid = axi_arvalid & i_rst_n;
  assign o_axi_rready  = axi_rready & i_rst_n;
  assign o_axi_bready  = axi_bready & i_rst_n;
  assign o_dma_awready = dma_awready & i_rst_n;
  assign o_dma_wready  = dma_wready & i_rst_n;
  assign o_dma_bvalid  = dma_bvalid & i_rst_n;
  assign o_dma_arready = dma_arready & i_rst_n;
  assign o_dma_rvalid  = dma_rvalid & i_rst_n;

  // Way partitioning registers
  l1_class_map_t  l1_class;
  dma_class_map_t dma_rd_class;
  dma_class_map_t dma_wr_class;
  class_masks_t   way_mask;
  logic           way_mask_write;
  logic           class_miss_valid;
  req_class_t     class_miss_class;

  // Classes of the DMA offers
  req_class_t     dma_rd_op_class;
  req_class_t     dma_wr_op_class;

  // Flush walker
  fel_flush u_flush (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_slice_id       (i_slice_id),
      .i_start          (flush_start),
      .o_busy           (flush_busy),
      .o_done           (flush_done),
      .o_maint_valid    (maint_valid),
      .i_maint_ready    (maint_ready),
      .o_maint_op       (maint_op),
      .i_leave          (flush_leave),
      .i_ctab_flush_open(ctab_flush_open),
      .o_wb_mark        (flush_wb_mark),
      .o_wb_track       (flush_wb_track),
      .i_wb_wait        (wb_flush_wait)
  );

  // Ingress
  fel_ingress u_ingress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_slice_id        (i_slice_id),
      .i_ready           (pipe_ready),
      .i_dreq_valid      (i_dreq_valid),
      .o_dreq_ready      (dreq_ready),
      .i_dreq_flit       (i_dreq_flit),
      .i_l1_class        (l1_class),
      .i_clnup_valid     (clnup_valid),
      .o_clnup_ready     (clnup_ready),
      .i_clnup_src       (clnup_src),
      .i_clnup_line      (clnup_line),
      .i_full_line       (full_line),
      .o_full_queued     (ingress_full_queued),
      .i_fill_valid      (fill_valid),
      .o_fill_ready      (fill_ready),
      .i_fill            (fill),
      .i_maint_valid     (maint_valid),
      .o_maint_ready     (maint_ready),
      .i_maint_op        (maint_op),
      .i_scrub_valid     (scrub_valid),
      .i_scrub_line      (scrub_line),
      .o_scrub_drop      (scrub_drop),
      .i_dma_rd_valid    (dma_rd_op_valid),
      .o_dma_rd_ready    (dma_rd_op_ready),
      .i_dma_rd_line     (dma_rd_op_line),
      .i_dma_rd_slot     (dma_rd_op_slot),
      .i_dma_wr_valid    (dma_wr_op_valid),
      .o_dma_wr_ready    (dma_wr_op_ready),
      .i_dma_wr_line     (dma_wr_op_line),
      .i_dma_wr_slot     (dma_wr_op_slot),
      .i_dma_wr_full     (dma_wr_op_full),
      .i_dma_rd_class    (dma_rd_op_class),
      .i_dma_wr_class    (dma_wr_op_class),
      .o_op_valid        (op_valid),
      .o_op              (op),
      .i_p2_valid        (p2_valid),
      .i_p2              (p2),
      .i_rsp_return      (rsp_return),
      .i_rsp_slot_free   (rsp_slot_free),
      .i_ctab_free_valid (ctab_free_valid),
      .i_ctab_free_line  (ctab_free_line),
      .i_ctab_free_way   (ctab_free_way),
      .i_ctab_free_full  (ctab_free_full),
      .i_mshr_free_valid (mshr_free_valid),
      .i_mshr_free_line  (mshr_free_line),
      .i_mshr_free_way   (mshr_free_way),
      .i_wb_free         (wb_free_pulse),
      .i_wpass_done_valid(wpass_done_valid),
      .i_wpass_done_set  (wpass_done_set),
      .i_wpass_done_way  (wpass_done_way),
      .i_filled          (filled),
      .i_wave_due        (wave_due),
      .i_victim_valid    (mshr_alloc_valid),
      .i_victim_way      (mshr_alloc.way),
      .i_way_mask        (way_mask),
      .i_way_mask_write  (way_mask_write),
      .o_hold            (hold),
      .o_held            (held),
      .o_handoff         (handoff),
      .o_kept            (kept),
      .o_idle            (ingress_idle)
  );

  // LL/SC reservations and atomic answers
  l1_id_t                     rsv_lookup_src;
  line_t                      rsv_lookup_line;
  logic                       rsv_lookup_live;
  logic                       rsv_set_valid;
  l1_id_t                     rsv_set_src;
  line_t                      rsv_set_line;
  logic                       rsv_set_granted;
  logic                       rsv_clear_own_valid;
  l1_id_t                     rsv_clear_own_src;
  logic                       rsv_clear_line_valid;
  line_t                      rsv_clear_line;
  logic                       late_clear_valid;
  line_t                      late_clear_line;
  logic           [RSV_N-1:0] rsv_valid;
  logic                       atomic_valid;
  atomic_result_t             atomic;

  fel_reservation_table u_rsv (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lookup_src      (rsv_lookup_src),
      .i_lookup_line     (rsv_lookup_line),
      .o_lookup_live     (rsv_lookup_live),
      .i_set_valid       (rsv_set_valid),
      .i_set_src         (rsv_set_src),
      .i_set_line        (rsv_set_line),
      .o_set_granted     (rsv_set_granted),
      .i_clear_own_valid (rsv_clear_own_valid),
      .i_clear_own_src   (rsv_clear_own_src),
      .i_clear_line_valid(rsv_clear_line_valid),
      .i_clear_line      (rsv_clear_line),
      .i_late_clear_valid(late_clear_valid),
      .i_late_clear_line (late_clear_line),
      .o_valid           (rsv_valid)
  );

  // Pipeline with tag and directory arrays
  fel_pipe u_pipe (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .o_ready                (pipe_ready),
      .i_threshold            (threshold),
      .i_epoch                (epoch),
      .i_way_mask             (way_mask),
      .o_class_miss_valid     (class_miss_valid),
      .o_class_miss_class     (class_miss_class),
      .i_flush_range          (flush_range),
      .i_flush_base           (flush_base),
      .i_flush_limit          (flush_limit),
      .i_op_valid             (op_valid),
      .i_op                   (op),
      .i_hold                 (hold),
      .i_kept                 (kept),
      .i_held                 (held),
      .i_handoff              (handoff),
      .o_p2_valid             (p2_valid),
      .o_p2                   (p2),
      .o_rsp_return           (rsp_return),
      .o_flush_leave          (flush_leave),
      .o_filled               (filled),
      .o_ctab_lookup_line     (ctab_lookup_line),
      .o_ctab_lookup_set      (ctab_lookup_set),
      .i_ctab_lookup_hit      (ctab_lookup_hit),
      .i_ctab_lookup_idx      (ctab_lookup_idx),
      .i_ctab_lookup_type     (ctab_lookup_type),
      .i_ctab_way_lock        (ctab_way_lock),
      .i_ctab_free            (ctab_free),
      .i_ctab_full_open       (ctab_full_open),
      .o_rsv_lookup_src       (rsv_lookup_src),
      .o_rsv_lookup_line      (rsv_lookup_line),
      .i_rsv_lookup_live      (rsv_lookup_live),
      .o_rsv_set_valid        (rsv_set_valid),
      .o_rsv_set_src          (rsv_set_src),
      .o_rsv_set_line         (rsv_set_line),
      .i_rsv_set_granted      (rsv_set_granted),
      .o_rsv_clear_own_valid  (rsv_clear_own_valid),
      .o_rsv_clear_own_src    (rsv_clear_own_src),
      .o_rsv_clear_line_valid (rsv_clear_line_valid),
      .o_rsv_clear_line       (rsv_clear_line),
      .o_ctab_open_valid      (ctab_open_valid),
      .o_ctab_open_idx        (ctab_open_idx),
      .o_ctab_open            (ctab_open),
      .o_ctab_dec_valid       (ctab_dec_valid),
      .o_ctab_dec_idx         (ctab_dec_idx),
      .o_mshr_lookup_line     (mshr_lookup_line),
      .o_mshr_lookup_set      (mshr_lookup_set),
      .i_mshr_lookup_hit      (mshr_lookup_hit),
      .i_mshr_lookup_idx      (mshr_lookup_idx),
      .i_mshr_lookup_mergeable(mshr_lookup_mergeable),
      .i_mshr_way_lock        (mshr_way_lock),
      .i_mshr_free            (mshr_free),
      .o_mshr_alloc_valid     (mshr_alloc_valid),
      .o_mshr_alloc_idx       (mshr_alloc_idx),
      .o_mshr_alloc           (mshr_alloc),
      .o_mshr_merge_valid     (mshr_merge_valid),
      .o_mshr_merge_idx       (mshr_merge_idx),
      .o_mshr_merge_target    (mshr_merge_target),
      .o_mshr_merge_dma       (mshr_merge_dma),
      .o_mshr_fill_done_valid (mshr_fill_done_valid),
      .o_mshr_fill_done_idx   (mshr_fill_done_idx),
      .i_wb_free_lb           (wb_free_lb),
      .i_wb_free_pwl          (wb_free_pwl),
      .o_wb_alloc_valid       (wb_alloc_valid),
      .o_wb_alloc_lb          (wb_alloc_lb),
      .o_wb_alloc_pwl         (wb_alloc_pwl),
      .o_wb_alloc_line        (wb_alloc_line),
      .o_data_cmd_valid       (data_cmd_valid),
      .o_data_cmd             (data_cmd),
      .o_data_fill_next_valid (data_fill_next_valid),
      .o_data_fill_next_mshr  (data_fill_next_mshr),
      .o_data_wbuf_p1         (data_wbuf_p1),
      .o_data_wbuf_p2         (data_wbuf_p2),
      .i_wpass_valid          (wpass_valid),
      .i_wpass_set            (wpass_set),
      .i_wpass_way            (wpass_way),
      .o_rsp_cmd_valid        (rsp_cmd_valid),
      .o_rsp_cmd              (rsp_cmd),
      .i_rsp_alloc_slot       (rsp_alloc_slot),
      .o_proto_err            (proto_err[1]),
      .o_dir_parity_err       (dir_parity_err),
      .o_dir_parity_line      (dir_parity_line),
      .o_dma_wr_done          (dma_wr_done)
  );

  // Data array
  fel_data u_data (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cmd_valid       (data_cmd_valid),
      .i_cmd             (data_cmd),
      .i_fill_next_valid (data_fill_next_valid),
      .i_fill_next_mshr  (data_fill_next_mshr),
      .o_fill_rd_idx     (fill_rd_idx),
      .o_fill_rd_beat    (fill_rd_beat),
      .i_fill_rd_data    (fill_rd_data),
      .i_fill_rd_poison  (fill_rd_poison),
      .i_wbuf_rd_p1      (data_wbuf_p1),
      .i_wbuf_rd_p2      (data_wbuf_p2),
      .o_wbuf_re         (wbuf_re),
      .o_wbuf_slot       (wbuf_slot),
      .i_wbuf_data       (wbuf_data),
      .i_wbuf_be         (wbuf_be),
      .o_beat_valid      (beat_valid),
      .o_beat_slot       (beat_slot),
      .o_beat_data       (beat_data),
      .o_beat_poison     (beat_poison),
      .o_rbuf_we         (rbuf_we),
      .o_rbuf_rows       (rbuf_rows),
      .o_rbuf_data       (rbuf_data),
      .o_rbuf_poison     (rbuf_poison),
      .o_wb_valid        (victim_valid),
      .o_wb_idx          (victim_idx),
      .o_wb_data         (victim_data),
      .o_wb_poison       (victim_poison),
      .o_atomic_valid    (atomic_valid),
      .o_atomic          (atomic),
      .o_late_clear_valid(late_clear_valid),
      .o_late_clear_line (late_clear_line),
      .o_wpass_valid     (wpass_valid),
      .o_wpass_set       (wpass_set),
      .o_wpass_way       (wpass_way),
      .o_wpass_done_valid(wpass_done_valid),
      .o_wpass_done_set  (wpass_done_set),
      .o_wpass_done_way  (wpass_done_way),
      .o_wave_due        (wave_due),
      .o_ecc_corr_count  (ecc_corr_count),
      .o_ecc_corr_addr   (ecc_corr_addr),
      .o_ecc_corr_synd   (ecc_corr_synd),
      .o_ecc_uncorr_count(ecc_uncorr_count),
      .o_ecc_uncorr_addr (ecc_uncorr_addr),
      .o_ecc_uncorr_synd (ecc_uncorr_synd),
      .o_scrub_valid     (scrub_valid),
      .o_scrub_line      (scrub_line)
  );

  // Miss tracker
  fel_mshr u_mshr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_lookup_line      (mshr_lookup_line),
      .i_lookup_set       (mshr_lookup_set),
      .o_lookup_hit       (mshr_lookup_hit),
      .o_lookup_idx       (mshr_lookup_idx),
      .o_lookup_mergeable (mshr_lookup_mergeable),
      .o_way_lock         (mshr_way_lock),
      .o_free             (mshr_free),
      .i_alloc_valid      (mshr_alloc_valid),
      .i_alloc_idx        (mshr_alloc_idx),
      .i_alloc            (mshr_alloc),
      .i_merge_valid      (mshr_merge_valid),
      .i_merge_idx        (mshr_merge_idx),
      .i_merge_target     (mshr_merge_target),
      .i_merge_dma        (mshr_merge_dma),
      .i_fill_done_valid  (mshr_fill_done_valid),
      .i_fill_done_idx    (mshr_fill_done_idx),
      .o_fill_valid       (fill_valid),
      .i_fill_ready       (fill_ready),
      .o_fill             (fill),
      .i_fill_rd_idx      (fill_rd_idx),
      .i_fill_rd_beat     (fill_rd_beat),
      .o_fill_rd_data     (fill_rd_data),
      .o_fill_rd_poison   (fill_rd_poison),
      .i_ctab_notify_valid(mshr_notify_valid),
      .i_ctab_notify_idx  (mshr_notify_idx),
      .o_free_valid       (mshr_free_valid),
      .o_free_line        (mshr_free_line),
      .o_free_way         (mshr_free_way),
      .o_wb_lookup_line   (wb_lookup_line),
      .i_wb_lookup_lb_hit (wb_lookup_lb_hit),
      .i_wb_lookup_lb_idx (wb_lookup_lb_idx),
      .i_wb_lookup_pwl_hit(wb_lookup_pwl_hit),
      .i_wb_lookup_pwl_idx(wb_lookup_pwl_idx),
      .i_wb_lb_complete   (wb_lb_complete),
      .o_wb_lb_rd_idx     (wb_lb_rd_idx),
      .i_wb_lb_rd_data    (wb_lb_rd_data),
      .i_wb_lb_rd_poison  (wb_lb_rd_poison),
      .o_wb_lb_pin        (wb_lb_pin),
      .i_wb_b_done_valid  (wb_b_done_valid),
      .i_wb_b_done_idx    (wb_b_done_idx),
      .o_axi_arvalid      (axi_arvalid),
      .i_axi_arready      (i_axi_arready),
      .o_axi_arid         (o_axi_arid),
      .o_axi_araddr       (o_axi_araddr),
      .o_axi_arlen        (o_axi_arlen),
      .o_axi_arsize       (o_axi_arsize),
      .o_axi_arburst      (o_axi_arburst),
      .o_axi_arcache      (o_axi_arcache),
      .o_axi_arprot       (o_axi_arprot),
      .i_axi_rvalid       (i_axi_rvalid),
      .o_axi_rready       (axi_rready),
      .i_axi_rid          (i_axi_rid),
      .i_axi_rdata        (i_axi_rdata),
      .i_axi_rresp        (i_axi_rresp),
      .i_axi_rlast        (i_axi_rlast),
      .i_axi_ruser        (i_axi_ruser),
      .o_rerr             (axi_rerr)
  );

  // Write-back buffer
  fel_wbuf u_wbuf (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_free_lb       (wb_free_lb),
      .o_free_pwl      (wb_free_pwl),
      .i_alloc_valid   (wb_alloc_valid),
      .i_alloc_lb      (wb_alloc_lb),
      .i_alloc_pwl     (wb_alloc_pwl),
      .i_alloc_line    (wb_alloc_line),
      .i_wb_valid      (victim_valid),
      .i_wb_idx        (victim_idx),
      .i_wb_data       (victim_data),
      .i_wb_poison     (victim_poison),
      .i_lookup_line   (wb_lookup_line),
      .o_lookup_lb_hit (wb_lookup_lb_hit),
      .o_lookup_lb_idx (wb_lookup_lb_idx),
      .o_lookup_pwl_hit(wb_lookup_pwl_hit),
      .o_lookup_pwl_idx(wb_lookup_pwl_idx),
      .o_lb_complete   (wb_lb_complete),
      .i_lb_rd_idx     (wb_lb_rd_idx),
      .o_lb_rd_data    (wb_lb_rd_data),
      .o_lb_rd_poison  (wb_lb_rd_poison),
      .i_lb_pin        (wb_lb_pin),
      .o_b_done_valid  (wb_b_done_valid),
      .o_b_done_idx    (wb_b_done_idx),
      .o_free_pulse    (wb_free_pulse),
      .i_flush_range   (flush_range),
      .i_flush_base    (flush_base),
      .i_flush_limit   (flush_limit),
      .i_flush_mark    (flush_wb_mark),
      .i_flush_track   (flush_wb_track),
      .o_flush_wait    (wb_flush_wait),
      .o_axi_awvalid   (axi_awvalid),
      .i_axi_awready   (i_axi_awready),
      .o_axi_awid      (o_axi_awid),
      .o_axi_awaddr    (o_axi_awaddr),
      .o_axi_awlen     (o_axi_awlen),
      .o_axi_awsize    (o_axi_awsize),
      .o_axi_awburst   (o_axi_awburst),
      .o_axi_awcache   (o_axi_awcache),
      .o_axi_awprot    (o_axi_awprot),
      .o_axi_wvalid    (axi_wvalid),
      .i_axi_wready    (i_axi_wready),
      .o_axi_wdata     (o_axi_wdata),
      .o_axi_wstrb     (o_axi_wstrb),
      .o_axi_wlast     (o_axi_wlast),
      .o_axi_wuser     (o_axi_wuser),
      .i_axi_bvalid    (i_axi_bvalid),
      .o_axi_bready    (axi_bready),
      .i_axi_bid       (i_axi_bid),
      .i_axi_bresp     (i_axi_bresp),
      .o_berr          (axi_berr)
  );

  // Coherence table
  fel_ctab u_ctab (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_l1_present       (l1_present),
      .o_free             (ctab_free),
      .i_open_valid       (ctab_open_valid),
      .i_open_idx         (ctab_open_idx),
      .i_open             (ctab_open),
      .i_value_valid      (atomic_valid && atomic.to_ctab),
      .i_value            (atomic),
      .i_lookup_line      (ctab_lookup_line),
      .i_lookup_set       (ctab_lookup_set),
      .o_lookup_hit       (ctab_lookup_hit),
      .o_lookup_idx       (ctab_lookup_idx),
      .o_lookup_type      (ctab_lookup_type),
      .o_way_lock         (ctab_way_lock),
      .i_sink_line        (sink_line),
      .o_sink_hit         (sink_hit),
      .o_sink_idx         (sink_idx),
      .o_sink_type        (sink_type),
      .i_ack_valid        (ack_valid),
      .i_ack_idx          (ack_idx),
      .i_ack_src          (ack_src),
      .i_sink_dec_valid   (sink_dec_valid),
      .i_sink_dec_idx     (sink_dec_idx),
      .i_full_dec_valid   (full_dec_valid),
      .i_full_dec_idx     (full_dec_idx),
      .i_pipe_dec_valid   (ctab_dec_valid),
      .i_pipe_dec_idx     (ctab_dec_idx),
      .o_entry_valid      (entry_valid),
      .o_entry            (entry),
      .o_opened_valid     (opened_valid),
      .o_opened_idx       (opened_idx),
      .o_cpl_valid        (cpl_valid),
      .o_cpl              (cpl),
      .i_cpl_ready        (cpl_ready),
      .o_mshr_notify_valid(mshr_notify_valid),
      .o_mshr_notify_idx  (mshr_notify_idx),
      .o_dma_b_valid      (ctab_dma_b_valid),
      .o_dma_b_slot       (ctab_dma_b_slot),
      .o_free_valid       (ctab_free_valid),
      .o_free_line        (ctab_free_line),
      .o_free_way         (ctab_free_way),
      .o_free_full        (ctab_free_full),
      .o_full_open        (ctab_full_open),
      .o_full_line        (full_line),
      .i_full_queued      (sink_full_queued || ingress_full_queued),
      .o_epoch            (epoch),
      .o_idle             (ctab_idle),
      .o_flush_open       (ctab_flush_open),
      .o_proto_err_count  (ctab_proto_err_count)
  );

  // Coherence request engine
  fel_creq u_creq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_entry_valid (entry_valid),
      .i_entry       (entry),
      .i_opened_valid(opened_valid),
      .i_opened_idx  (opened_idx),
      .i_epoch       (epoch),
      .o_creq_valid  (creq_valid),
      .i_creq_ready  (i_creq_ready),
      .o_creq_flit   (o_creq_flit)
  );

  // Acknowledgment and cleanup sink
  fel_sink u_sink (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ready         (pipe_ready),
      .i_cack_valid    (i_cack_valid),
      .o_cack_ready    (cack_ready),
      .i_cack_flit     (i_cack_flit),
      .i_clnup_valid   (i_clnup_valid),
      .o_clnup_ready   (clnup_port_ready),
      .i_clnup_flit    (i_clnup_flit),
      .o_ack_valid     (ack_valid),
      .o_ack_idx       (ack_idx),
      .o_ack_src       (ack_src),
      .o_sink_line     (sink_line),
      .i_sink_hit      (sink_hit),
      .i_sink_idx      (sink_idx),
      .i_sink_type     (sink_type),
      .o_sink_dec_valid(sink_dec_valid),
      .o_sink_dec_idx  (sink_dec_idx),
      .o_full_dec_valid(full_dec_valid),
      .o_full_dec_idx  (full_dec_idx),
      .o_clnup_valid   (clnup_valid),
      .i_clnup_ready   (clnup_ready),
      .o_clnup_src     (clnup_src),
      .o_clnup_line    (clnup_line),
      .i_full_line     (full_line),
      .o_full_queued   (sink_full_queued),
      .o_proto_err     (proto_err[0])
  );

  // Response formatter
  fel_rsp u_rsp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cmd_valid   (rsp_cmd_valid),
      .i_cmd         (rsp_cmd),
      .o_alloc_slot  (rsp_alloc_slot),
      .i_beat_valid  (beat_valid),
      .i_beat_slot   (beat_slot),
      .i_beat_data   (beat_data),
      .i_beat_poison (beat_poison),
      .i_value_valid (atomic_valid && !atomic.to_ctab),
      .i_value_slot  (atomic.rsp_slot),
      .i_value_poison(atomic.poison),
      .i_value       (atomic.value),
      .i_cpl_valid   (cpl_valid),
      .i_cpl         (cpl),
      .o_cpl_ready   (cpl_ready),
      .o_drsp_valid  (drsp_valid),
      .i_drsp_ready  (i_drsp_ready),
      .o_drsp_flit   (o_drsp_flit),
      .o_slot_free   (rsp_slot_free)
  );

  // Control registers
  fel_csr u_csr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_slice_id         (i_slice_id),
      .i_ready            (pipe_ready),
      .i_apb_psel         (i_apb_psel),
      .i_apb_penable      (i_apb_penable),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .i_apb_pprot        (i_apb_pprot),
      .o_apb_pready       (apb_pready),
      .o_apb_prdata       (o_apb_prdata),
      .o_apb_pslverr      (o_apb_pslverr),
      .o_threshold        (threshold),
      .o_l1_present       (l1_present),
      .o_flush_start      (flush_start),
      .o_flush_range      (flush_range),
      .o_flush_base       (flush_base),
      .o_flush_limit      (flush_limit),
      .i_flush_busy       (flush_busy),
      .i_flush_done       (flush_done),
      .i_proto_err        (proto_err),
      .i_proto_err_count  (ctab_proto_err_count),
      .i_ecc_corr_count   (ecc_corr_count),
      .i_ecc_corr_addr    (ecc_corr_addr),
      .i_ecc_corr_synd    (ecc_corr_synd),
      .i_ecc_uncorr_count (ecc_uncorr_count),
      .i_ecc_uncorr_addr  (ecc_uncorr_addr),
      .i_ecc_uncorr_synd  (ecc_uncorr_synd),
      .i_scrub_drop       (scrub_drop),
      .i_axi_rerr         (axi_rerr),
      .i_axi_berr         (axi_berr),
      .i_dir_parity       (dir_parity_err),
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
      .o_irq              (o_irq)
  );

  // DMA read side
  fel_dma_rd u_dma_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_slice_id   (i_slice_id),
      .i_ready      (pipe_ready),
      .i_dma_arvalid(i_dma_arvalid),
      .o_dma_arready(dma_arready),
      .i_dma_arid   (i_dma_arid),
      .i_dma_araddr (i_dma_araddr),
      .i_dma_arlen  (i_dma_arlen),
      .i_dma_arsize (i_dma_arsize),
      .i_dma_arburst(i_dma_arburst),
      .o_dma_rvalid (dma_rvalid),
      .i_dma_rready (i_dma_rready),
      .o_dma_rid    (o_dma_rid),
      .o_dma_rdata  (o_dma_rdata),
      .o_dma_rresp  (o_dma_rresp),
      .o_dma_rlast  (o_dma_rlast),
      .o_op_valid   (dma_rd_op_valid),
      .i_op_ready   (dma_rd_op_ready),
      .o_op_line    (dma_rd_op_line),
      .o_op_slot    (dma_rd_op_slot),
      .o_op_class   (dma_rd_op_class),
      .i_class_map  (dma_rd_class),
      .i_rbuf_we    (rbuf_we),
      .i_rbuf_rows  (rbuf_rows),
      .i_rbuf_data  (rbuf_data),
      .i_rbuf_poison(rbuf_poison),
      .o_err_valid  (dma_rd_err_valid),
      .o_err_addr   (dma_rd_err_addr),
      .o_err_id     (dma_rd_err_id),
      .o_err_slverr (dma_rd_err_slverr),
      .o_idle       (dma_rd_idle)
  );

  // DMA write side
  fel_dma_wr u_dma_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_slice_id    (i_slice_id),
      .i_ready       (pipe_ready),
      .i_dma_awvalid (i_dma_awvalid),
      .o_dma_awready (dma_awready),
      .i_dma_awid    (i_dma_awid),
      .i_dma_awaddr  (i_dma_awaddr),
      .i_dma_awlen   (i_dma_awlen),
      .i_dma_awsize  (i_dma_awsize),
      .i_dma_awburst (i_dma_awburst),
      .i_dma_wvalid  (i_dma_wvalid),
      .o_dma_wready  (dma_wready),
      .i_dma_wdata   (i_dma_wdata),
      .i_dma_wstrb   (i_dma_wstrb),
      .o_dma_bvalid  (dma_bvalid),
      .i_dma_bready  (i_dma_bready),
      .o_dma_bid     (o_dma_bid),
      .o_dma_bresp   (o_dma_bresp),
      .o_op_valid    (dma_wr_op_valid),
      .i_op_ready    (dma_wr_op_ready),
      .o_op_line     (dma_wr_op_line),
      .o_op_slot     (dma_wr_op_slot),
      .o_op_full     (dma_wr_op_full),
      .o_op_class    (dma_wr_op_class),
      .i_class_map   (dma_wr_class),
      .i_wbuf_re     (wbuf_re),
      .i_wbuf_slot   (wbuf_slot),
      .o_wbuf_data   (wbuf_data),
      .o_wbuf_be     (wbuf_be),
      .i_done        (dma_wr_done),
      .i_ctab_b_valid(ctab_dma_b_valid),
      .i_ctab_b_slot (ctab_dma_b_slot),
      .o_err_valid   (dma_wr_err_valid),
      .o_err_addr    (dma_wr_err_addr),
      .o_err_id      (dma_wr_err_id),
      .o_err_slverr  (dma_wr_err_slverr),
      .o_idle        (dma_wr_idle)
  );

`ifndef SYNTHESIS
  // The DMA port ignores these fields, but the master must still hold them with its payload
  a_dma_aw_hints_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dma_awvalid && !o_dma_awready |=> $stable(
      {i_dma_awlock, i_dma_awcache, i_dma_awprot, i_dma_awqos, i_dma_awregion}
  ))
  else $error("fel_l2: AW hints changed before the handshake");

  a_dma_ar_hints_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dma_arvalid && !o_dma_arready |=> $stable(
      {i_dma_arlock, i_dma_arcache, i_dma_arprot, i_dma_arqos, i_dma_arregion}
  ))
  else $error("fel_l2: AR hints changed before the handshake");

  a_dma_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dma_wvalid && !o_dma_wready |=> i_dma_wvalid && $stable(
      {i_dma_wdata, i_dma_wstrb, i_dma_wlast}
  ))
  else $error("fel_l2: W beat withdrawn or changed before its handshake");
`endif

endmodule
