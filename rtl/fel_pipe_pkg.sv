// Stage records of the lookup pipeline, and the free-entry pick and directory updates of P2
package fel_pipe_pkg;
  import fel_pkg::*;

  parameter int unsigned PLRU_W = (WAYS > 1) ? WAYS - 1 : 1;

  // Free-entry pick over a table of up to PICK_N entries
  parameter int unsigned PICK_N = 32;
  parameter int unsigned PICK_W = $clog2(PICK_N);

  typedef logic [PLRU_W-1:0] plru_row_t;

  typedef struct packed {
    logic              any;
    logic              two;
    logic [PICK_W-1:0] idx;
  } pick_t;

  // A set and way, as a kept way of the wait buffer or a fill pass names it
  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
  } set_way_t;

  // One way of a set as a lookup sees it
  typedef struct packed {
    logic       valid;
    way_t       way;
    tag_entry_t tag;
    dir_entry_t dir;
    logic       parity_err;
  } way_view_t;

  // An operation entering P2 with what P1 found
  typedef struct packed {
    logic       valid;
    pipe_op_t   op;
    line_t      line;
    logic       same_set;
    logic       same_line;
    logic       hit;
    way_view_t  hit_view;
    way_view_t  first;
    way_view_t  second;
    plru_row_t  plru;
    logic       ctab_hit;
    ctab_idx_t  ctab_idx;
    tx_type_e   ctab_type;
    logic       mshr_hit;
    mshr_idx_t  mshr_idx;
    logic       mshr_mergeable;
    dir_entry_t fill_dir;
    logic       fill_any;
    logic       maint_locked;
    logic       maint_open_tx;
    logic       maint_in_range;
    logic       full_busy;
    logic       rsv_live;
    way_mask_t  class_mask;
  } p2_state_t;

  // What an operation in P3 writes and sends
  typedef struct packed {
    logic        valid;
    op_kind_e    kind;
    line_t       line;
    logic        tag_we;
    logic        dir_we;
    logic        lock;
    way_t        way;
    tag_entry_t  tag;
    dir_entry_t  dir;
    logic        plru_we;
    plru_row_t   plru;
    logic        ctab_open_valid;
    logic        ctab_victim;
    logic        ctab_dec_valid;
    ctab_idx_t   ctab_idx;
    ctab_open_t  ctab_open;
    logic        mshr_alloc_valid;
    logic        mshr_merge_valid;
    logic        fill_done_valid;
    mshr_idx_t   mshr_idx;
    mshr_alloc_t mshr_alloc;
    rsp_target_t mshr_merge_target;
    dma_target_t mshr_merge_dma;
    logic        wb_alloc_valid;
    wb_idx_t     wb_lb;
    pwl_idx_t    wb_pwl;
    line_t       wb_line;
    logic        data_valid;
    data_cmd_t   data_cmd;
    logic        rsp_valid;
    rsp_cmd_t    rsp_cmd;
    logic        proto_err;
    logic        parity_err;
    line_t       parity_line;
    logic        rsv_set_valid;
    logic        rsv_clear_own_valid;
    logic        rsv_clear_line_valid;
    l1_id_t      rsv_src;
    line_t       rsv_clear_line;
    dma_wr_done_t dma_wr_done;
    req_class_t  req_class;
  } p3_state_t;

  // Lowest free entry, and whether a second one is free
  function automatic pick_t pick_free(logic [PICK_N-1:0] free);
    pick_t              pick;
    logic  [PICK_N-1:0] lowest;
    lowest   = free & (~free + 1'b1);
    pick.any = |free;
    pick.two = |(free & ~lowest);
    pick.idx = '0;
    for (int unsigned i = 0; i < PICK_N; i++) begin
      if (lowest[i]) begin
        pick.idx = pick.idx | PICK_W'(i);
      end
    end
    return pick;
  endfunction

  // An allocation takes merges when it has a reader target, a DMA target or an install source
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic alloc_mergeable(mshr_alloc_t alloc);
    logic mergeable;
    if (alloc.target_valid || alloc.dma_target.valid) begin
      mergeable = MSHR_TARGETS > 1;
    end else begin
      mergeable = alloc.install.valid;
    end
    return mergeable;
  endfunction

  // Whole-line write from the write buffer: a full DMA_WR, or a fill with an install source
  function automatic dma_wslot_t wbuf_line_read(pipe_op_t op);
    dma_wslot_t read;
    if (op.kind == OPK_FILL) begin
      read = op.fill.install;
    end else begin
      read.valid = op.kind == OPK_DMA_WR && op.req.dma.full;
      read.slot  = wbuf_idx_t'(op.req.dma.slot);
    end
    return read;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One more registration
  function automatic dir_entry_t dir_register(dir_entry_t entry, l1_id_t src,
                                              threshold_t threshold);
    dir_entry_t result;
    result = entry;
    if (!entry.mode) begin
      if (entry.count < count_t'(threshold)) begin
        for (int unsigned j = 0; j < PTR_N; j++) begin
          if (entry.count == count_t'(j)) begin
            result.ptr[j] = src;
          end
        end
      end else begin
        result.mode = 1'b1;
        result.ptr  = '0;
      end
    end
    result.count  = entry.count + 1'b1;
    result.parity = dir_parity(result);
    return result;
  endfunction

  // One registration fewer; pointers stay packed by moving the last one into the gap
  function automatic dir_entry_t dir_remove(dir_entry_t entry, l1_id_t src);
    dir_entry_t             result;
    logic       [PTR_N-1:0] match;
    logic       [PTR_N-1:0] match_lowest;
    count_t                 last;
    l1_id_t                 last_ptr;
    result = entry;
    last = entry.count - 1'b1;
    last_ptr = '0;
    for (int unsigned j = 0; j < PTR_N; j++) begin
      match[j] = count_t'(j) < entry.count && entry.ptr[j] == src;
      if (last == count_t'(j)) begin
        last_ptr = entry.ptr[j];
      end
    end
    match_lowest = match & (~match + 1'b1);
    if (!entry.mode) begin
      for (int unsigned j = 0; j < PTR_N; j++) begin
        if (last == count_t'(j)) begin
          result.ptr[j] = '0;
        end else if (match_lowest[j]) begin
          result.ptr[j] = last_ptr;
        end
      end
    end else if (last == '0) begin
      result.mode = 1'b0;
    end
    result.count  = last;
    result.parity = dir_parity(result);
    return result;
  endfunction

  // Parity is checked in P1, not here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic dir_has(dir_entry_t entry, l1_id_t src);
    logic found;
    found = 1'b0;
    if (entry.mode) begin
      found = entry.count != '0;
    end else begin
      for (int unsigned j = 0; j < PTR_N; j++) begin
        found = found | (count_t'(j) < entry.count && entry.ptr[j] == src);
      end
    end
    return found;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slots of the ingress wait buffer, and the oldest and second oldest of a set of them by the
  // buffer's age matrix
  typedef logic [WAIT_N-1:0] wait_mask_t;

  function automatic wait_mask_t pick_first(wait_mask_t mask, wait_mask_t [WAIT_N-1:0] older);
    wait_mask_t pick;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      pick[i] = mask[i] && ((older[i] & mask) == '0);
    end
    return pick;
  endfunction

  function automatic wait_mask_t pick_second(wait_mask_t mask, wait_mask_t [WAIT_N-1:0] older);
    wait_mask_t pick;
    wait_mask_t ahead;
    for (int unsigned i = 0; i < WAIT_N; i++) begin
      ahead   = older[i] & mask;
      pick[i] = mask[i] && (ahead != '0) && ((ahead & (ahead - wait_mask_t'(1))) == '0);
    end
    return pick;
  endfunction

endpackage
