// Stage records of the lookup pipeline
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
  } p3_state_t;

endpackage
