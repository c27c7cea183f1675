// Free inputs of the unit proof harnesses
package fel_formal_pkg;
  import fel_pkg::*;

  // Ghost counters wrap, which keeps every sum exact modulo their width
  parameter int unsigned ACCOUNT_W = 8;

  typedef logic [ACCOUNT_W-1:0] account_t;

  // Coherence table with the ack and cleanup sink
  typedef struct packed {
    logic        ready;
    logic        cack_valid;
    cack_flit_t  cack_flit;
    logic        clnup_valid;
    clnup_flit_t clnup_flit;
    logic        queue_ready;
    logic        pipe_dec_valid;
    ctab_idx_t   pipe_dec_idx;
    logic        open_valid;
    ctab_idx_t   open_idx;
    tx_type_e    open_type;
    line_t       open_line;
    count_t      open_count;
    logic        open_rsp;
    logic        open_pending;
    dma_wslot_t  open_dma_b;
    count_t      l1_present;
    logic        value_valid;
    ctab_idx_t   value_idx;
    logic        cpl_ready;
    logic        ingress_full_queued;
  } coh_free_t;

  // Response formatter
  typedef struct packed {
    logic                    cmd_valid;
    drsp_op_e                cmd_op;
    logic [MSHR_TARGETS-1:0] cmd_target_valid;
    logic                    cmd_value_pending;
    logic [BEATS-1:0]        beat_valid;
    rsp_idx_t [BEATS-1:0]    beat_slot;
    logic                    value_valid;
    rsp_idx_t                value_slot;
    logic                    cpl_valid;
    logic                    drsp_ready;
  } rsp_free_t;

  // Whole ingress, with the pipeline, the formatter and the miss tracker as free choices
  typedef struct packed {
    logic        ready;
    slice_t      slice;
    logic        narrow;
    logic [7:0]  thin;
    logic        dreq_valid;
    dreq_flit_t  dreq_flit;
    logic        clnup_valid;
    l1_id_t      clnup_src;
    line_t       clnup_line;
    line_t       full_line;
    logic        fill_valid;
    fill_req_t   fill;
    logic        maint_valid;
    set_t        maint_set;
    way_t        maint_way;
    logic        scrub_valid;
    line_t       scrub_line;
    logic        park;
    wait_class_e wclass;
    line_t       park_line;
    hold_t       hold_unused;
    logic        rsp_return;
    logic        rsp_slot_free;
    logic        ctab_free_valid;
    line_t       ctab_free_line;
    logic        ctab_free_full;
    logic        mshr_free_valid;
    line_t       mshr_free_line;
    logic        wb_free;
    logic        wpass_done_valid;
    set_t        wpass_done_set;
    logic        filled_valid;
    set_t        filled_set;
    way_t        filled_way;
    logic        dma_rd_valid;
    line_t       dma_rd_line;
    rbuf_idx_t   dma_rd_slot;
    logic        dma_wr_valid;
    line_t       dma_wr_line;
    wbuf_idx_t   dma_wr_slot;
    logic        dma_wr_full;
    logic        wave_due;
  } ingress_free_t;

  // Wait buffer inside the ingress, with the pipeline's outcome as a free choice
  typedef struct packed {
    logic        new_valid;
    logic [1:0]  new_line;
    logic        new_ordered;
    logic        new_by_way;
    way_t        new_way;
    logic        replay_issue;
    logic        park;
    wait_class_e wclass;
    logic [1:0]  park_line;
    hold_t       hold_unused;
    logic        ctab_free_valid;
    logic [1:0]  ctab_free_line;
    logic        ctab_free_full;
    logic        mshr_free_valid;
    logic [1:0]  mshr_free_line;
    logic        wb_free;
    logic        wpass_done_valid;
    set_t        wpass_done_set;
    logic        filled_valid;
    set_t        filled_set;
    way_t        filled_way;
    way_t        ctab_free_way;
    way_t        mshr_free_way;
    way_t        wpass_done_way;
    logic        victim_valid;
    way_t        victim_way;
    req_class_t  new_class;
    logic        mask_write;
    class_masks_t mask;
    way_t        park_way;
  } wait_free_t;

  // Miss tracker and write-back buffer, with the pipeline's P1 to P3 as a free choice
  typedef struct packed {
    logic                req_valid;
    line_t               req_line;
    logic                req_read;
    rsp_target_t         req_target;
    logic                merge_go;
    logic                alloc_go;
    mshr_idx_t           alloc_pick;
    way_t                alloc_way;
    logic                alloc_wait_ctab;
    logic                req_dma;
    rbuf_idx_t           req_dma_slot;
    logic                req_install;
    wbuf_idx_t           req_install_slot;
    logic                fill_ready;
    logic                notify_valid;
    mshr_idx_t           notify_idx;
    mshr_idx_t           fill_rd_idx;
    beat_t               fill_rd_beat;
    logic                arready;
    logic                r_valid;
    mshr_idx_t           r_id;
    logic [1:0]          r_resp;
    poison_t             r_poison;
    logic                wb_alloc_valid;
    wb_idx_t             wb_alloc_lb;
    pwl_idx_t            wb_alloc_pwl;
    line_t               wb_alloc_line;
    logic [BEATS-1:0]    wb_valid;
    wb_idx_t [BEATS-1:0] wb_idx;
    logic                awready;
    logic                wready;
    logic                b_valid;
    pwl_idx_t            b_id;
    logic [1:0]          b_resp;
    rsp_target_t         tracked;
    rbuf_idx_t           tracked_dma;
  } mshr_free_t;

  // Response of a DMA burst by the interface's burst rules, the first refusal cause first
  function automatic logic [1:0] dma_burst_resp(slice_t slice, addr_t addr, logic [7:0] len,
                                                logic [2:0] size, logic [1:0] burst);
    int unsigned beats;
    int unsigned start;
    logic [1:0] resp;
    beats = 32'(len) + 1;
    start = (32'(addr[OFFSET_W-1:0]) >> size) << size;
    resp  = 2'b00;
    if (addr[OFFSET_W+:SLICE_W] != slice) begin
      resp = 2'b11;
    end else if (size > 3'd4 || burst == 2'b11) begin
      resp = 2'b10;
    end else if (burst == 2'b01 && start + (beats << size) > LINE_BYTES) begin
      resp = 2'b10;
    end else if (burst == 2'b10 && (!(beats inside {2, 4, 8, 16}) ||
                                    start != 32'(addr[OFFSET_W-1:0]) ||
                                    (beats << size) > LINE_BYTES)) begin
      resp = 2'b10;
    end
    return resp;
  endfunction

endpackage
