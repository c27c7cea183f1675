// Felling-L2 shared parameters, flit formats and internal message types
// Sizes of a reduced build (formal proofs) come in as defines, and the
// product takes the defaults below.
`ifndef FEL_L1_COUNT
`define FEL_L1_COUNT 512
`endif
`ifndef FEL_SETS
`define FEL_SETS 256
`endif
`ifndef FEL_WAYS
`define FEL_WAYS 16
`endif
`ifndef FEL_MSHR_N
`define FEL_MSHR_N 24
`endif
`ifndef FEL_WB_N
`define FEL_WB_N 8
`endif
`ifndef FEL_PWL_N
`define FEL_PWL_N 28
`endif
`ifndef FEL_CTAB_N
`define FEL_CTAB_N 16
`endif
`ifndef FEL_RSV_N
`define FEL_RSV_N 32
`endif
`ifndef FEL_WAIT_N
`define FEL_WAIT_N 25
`endif
`ifndef FEL_MSHR_TARGETS
`define FEL_MSHR_TARGETS 4
`endif
`ifndef FEL_RSP_SLOTS
`define FEL_RSP_SLOTS 8
`endif
`ifndef FEL_TID_W
`define FEL_TID_W 8
`endif
`ifndef FEL_RSV_TIMEOUT
`define FEL_RSV_TIMEOUT 16384
`endif
`ifndef FEL_DMA_RBUF_N
`define FEL_DMA_RBUF_N 32
`endif
`ifndef FEL_DMA_WBUF_N
`define FEL_DMA_WBUF_N 8
`endif
`ifndef FEL_DMA_WAIT_MAX
`define FEL_DMA_WAIT_MAX 8
`endif
`ifndef FEL_DMA_RD_WAIT_MAX
`define FEL_DMA_RD_WAIT_MAX 6
`endif
`ifndef FEL_DMA_WR_WAIT_MAX
`define FEL_DMA_WR_WAIT_MAX 6
`endif

package fel_pkg;

  // Sizes
  parameter int unsigned L1_COUNT = `FEL_L1_COUNT;
  parameter int unsigned SETS = `FEL_SETS;
  parameter int unsigned WAYS = `FEL_WAYS;
  parameter int unsigned MSHR_N = `FEL_MSHR_N;
  parameter int unsigned WB_N = `FEL_WB_N;
  parameter int unsigned PWL_N = `FEL_PWL_N;
  parameter int unsigned CTAB_N = `FEL_CTAB_N;
  parameter int unsigned RSV_N = `FEL_RSV_N;
  parameter int unsigned WAIT_N = `FEL_WAIT_N;
  parameter int unsigned PTR_N = 4;
  parameter int unsigned MSHR_TARGETS = `FEL_MSHR_TARGETS;
  parameter int unsigned RSP_SLOTS = `FEL_RSP_SLOTS;
  parameter int unsigned RMW_WAVE_GAP = 4;
  parameter int unsigned RSV_TIMEOUT = `FEL_RSV_TIMEOUT;
  parameter int unsigned WPASS_N = RMW_WAVE_GAP + 6;
  // Protocol errors: one-bit sources (sink, pipeline) and the table's count of a cycle
  parameter int unsigned PROTO_SRC_N = 2;
  parameter int unsigned CTAB_ERR_W = 3;

  // Address and line geometry
  parameter int unsigned ADDR_W = 40;
  parameter int unsigned OFFSET_W = 6;
  parameter int unsigned SLICE_W = 6;
  parameter int unsigned LINE_W = ADDR_W - OFFSET_W;
  parameter int unsigned SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  parameter int unsigned TAG_W = LINE_W - SLICE_W - SET_W;
  parameter int unsigned WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  parameter int unsigned BEATS = 4;
  parameter int unsigned BEAT_W = 2;
  parameter int unsigned FLIT_W = 128;
  parameter int unsigned BE_W = FLIT_W / 8;
  parameter int unsigned WORD_W = 64;
  parameter int unsigned WORDS_PER_BEAT = FLIT_W / WORD_W;
  parameter int unsigned ECC_W = 8;
  parameter int unsigned CODE_W = WORD_W + ECC_W;
  parameter int unsigned BANK_W = WORDS_PER_BEAT * CODE_W;
  parameter int unsigned ECC_EVENT_W = $clog2(BEATS * WORDS_PER_BEAT + 1);

  // Identifier widths
  parameter int unsigned L1_ID_W = (L1_COUNT > 1) ? $clog2(L1_COUNT) : 1;
  parameter int unsigned TID_W = `FEL_TID_W;
  parameter int unsigned CNT_W = 10;
  parameter int unsigned EPOCH_W = 8;
  parameter int unsigned MSHR_IDX_W = $clog2(MSHR_N);
  parameter int unsigned WB_IDX_W = $clog2(WB_N);
  parameter int unsigned PWL_IDX_W = $clog2(PWL_N);
  parameter int unsigned CTAB_IDX_W = $clog2(CTAB_N);
  parameter int unsigned WAIT_IDX_W = $clog2(WAIT_N);
  parameter int unsigned RSP_IDX_W = $clog2(RSP_SLOTS);
  parameter int unsigned THRESHOLD_MAX = PTR_N;

  // AXI4 master
  parameter int unsigned AXI_ID_W = 5;
  parameter int unsigned AXI_DATA_W = FLIT_W;
  parameter int unsigned AXI_USER_W = WORDS_PER_BEAT;

  // APB4 slave
  parameter int unsigned APB_ADDR_W = 12;
  parameter int unsigned APB_DATA_W = 32;

  // AXI4 DMA slave: read and write buffer lines, and the wait-buffer slots DMA may hold
  parameter int unsigned DMA_ID_W = 4;
  parameter int unsigned DMA_RBUF_N = `FEL_DMA_RBUF_N;
  parameter int unsigned DMA_WBUF_N = `FEL_DMA_WBUF_N;
  parameter int unsigned DMA_WAIT_MAX = `FEL_DMA_WAIT_MAX;
  parameter int unsigned DMA_RD_WAIT_MAX = `FEL_DMA_RD_WAIT_MAX;
  parameter int unsigned DMA_WR_WAIT_MAX = `FEL_DMA_WR_WAIT_MAX;
  parameter int unsigned DMA_RBUF_IDX_W = (DMA_RBUF_N > 1) ? $clog2(DMA_RBUF_N) : 1;
  parameter int unsigned DMA_WBUF_IDX_W = (DMA_WBUF_N > 1) ? $clog2(DMA_WBUF_N) : 1;
  parameter int unsigned DMA_SLOT_W = (DMA_RBUF_IDX_W > DMA_WBUF_IDX_W) ? DMA_RBUF_IDX_W
                                                                         : DMA_WBUF_IDX_W;
  parameter int unsigned LINE_BYTES = BEATS * BE_W;

  // Way partitioning: requester classes, the class maps of the L1s and of the DMA IDs, and the
  // ways each class may fill
  parameter int unsigned CLASS_N = 4;
  parameter int unsigned CLASS_W = 2;
  parameter int unsigned DMA_IDS = 1 << DMA_ID_W;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [FLIT_W-1:0] data_t;
  typedef logic [BE_W-1:0] be_t;
  typedef logic [WORDS_PER_BEAT-1:0] poison_t;
  typedef logic [L1_ID_W-1:0] l1_id_t;
  typedef logic [TID_W-1:0] tid_t;
  typedef logic [CNT_W-1:0] count_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [SLICE_W-1:0] slice_t;
  typedef logic [MSHR_IDX_W-1:0] mshr_idx_t;
  typedef logic [WB_IDX_W-1:0] wb_idx_t;
  typedef logic [PWL_IDX_W-1:0] pwl_idx_t;
  typedef logic [CTAB_IDX_W-1:0] ctab_idx_t;
  typedef logic [WAIT_IDX_W-1:0] wait_idx_t;
  typedef logic [RSP_IDX_W-1:0] rsp_idx_t;
  typedef logic [2:0] threshold_t;
  typedef logic [DMA_RBUF_IDX_W-1:0] rbuf_idx_t;
  typedef logic [DMA_WBUF_IDX_W-1:0] wbuf_idx_t;
  typedef logic [DMA_RBUF_N-1:0] rbuf_mask_t;
  typedef logic [CLASS_W-1:0] req_class_t;
  typedef way_mask_t [CLASS_N-1:0] class_masks_t;
  typedef req_class_t [L1_COUNT-1:0] l1_class_map_t;
  typedef req_class_t [DMA_IDS-1:0] dma_class_map_t;

  // Line address fields
  function automatic set_t line_set(line_t line);
    return line[SLICE_W+:SET_W];
  endfunction

  function automatic tag_t line_tag(line_t line);
    return line[LINE_W-1-:TAG_W];
  endfunction

  function automatic slice_t line_slice(line_t line);
    return line[SLICE_W-1:0];
  endfunction

  function automatic line_t make_line(tag_t tag, set_t set, slice_t slice);
    return {tag, set, slice};
  endfunction

  // ---------------------------------------------------------------------
  // Direct request network (L1 to slice)
  // ---------------------------------------------------------------------
  typedef enum logic [2:0] {
    DREQ_RD  = 3'd0,
    DREQ_WR  = 3'd1,
    DREQ_LL  = 3'd2,
    DREQ_SC  = 3'd3,
    DREQ_CAS = 3'd4,
    DREQ_AMO = 3'd5
  } dreq_op_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_AND  = 4'd2,
    AMO_OR   = 4'd3,
    AMO_XOR  = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_op_e;

  // SC answer in data[0], as the RISC-V sc instruction reports it
  typedef enum logic {
    SC_SUCCESS = 1'b0,
    SC_FAIL    = 1'b1
  } sc_result_e;

  typedef struct packed {
    l1_id_t   src;
    tid_t     tid;
    dreq_op_e op;
    amo_op_e  amo;
    logic     size64;
    addr_t    addr;
    beat_t    beat;
    logic     last;
    be_t      be;
    data_t    data;
  } dreq_flit_t;

  // ---------------------------------------------------------------------
  // Direct response network (slice to L1)
  // ---------------------------------------------------------------------
  typedef enum logic [2:0] {
    DRSP_LINE   = 3'd0,
    DRSP_WACK   = 3'd1,
    DRSP_LL     = 3'd2,
    DRSP_SC     = 3'd3,
    DRSP_ATOMIC = 3'd4,
    DRSP_ERROR  = 3'd5
  } drsp_op_e;

  typedef enum logic [1:0] {
    ERR_NONE    = 2'd0,
    ERR_SLICE   = 2'd1,
    ERR_ALIGN   = 2'd2,
    ERR_OPCODE  = 2'd3
  } drsp_err_e;

  typedef struct packed {
    l1_id_t    dst;
    tid_t      tid;
    drsp_op_e  op;
    drsp_err_e err;
    beat_t     beat;
    logic      last;
    poison_t   poison;
    epoch_t    epoch;
    data_t     data;
  } drsp_flit_t;

  // ---------------------------------------------------------------------
  // Coherence request network (slice to L1s)
  // ---------------------------------------------------------------------
  typedef enum logic [1:0] {
    CREQ_UPDATE      = 2'd0,
    CREQ_INVAL       = 2'd1,
    CREQ_BCAST_INVAL = 2'd2,
    CREQ_FULL_INVAL  = 2'd3
  } creq_op_e;

  typedef struct packed {
    l1_id_t    dst;
    logic      bcast;
    creq_op_e  op;
    line_t     line;
    ctab_idx_t idx;
    beat_t     beat;
    logic      last;
    be_t       be;
    data_t     data;
    epoch_t    epoch;
  } creq_flit_t;

  // ---------------------------------------------------------------------
  // Coherence acknowledgment and cleanup networks (L1s to slice)
  // ---------------------------------------------------------------------
  typedef struct packed {
    l1_id_t    src;
    ctab_idx_t idx;
  } cack_flit_t;

  typedef struct packed {
    l1_id_t    src;
    line_t     line;
    logic      answer;
    ctab_idx_t idx;
  } clnup_flit_t;

  // ---------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------
  typedef struct packed {
    logic valid;
    logic dirty;
    tag_t tag;
  } tag_entry_t;

  typedef struct packed {
    count_t            count;
    logic              mode;
    l1_id_t [PTR_N-1:0] ptr;
    logic              parity;
  } dir_entry_t;

  parameter int unsigned TAG_ENTRY_W = $bits(tag_entry_t);
  parameter int unsigned DIR_ENTRY_W = $bits(dir_entry_t);

  function automatic logic dir_parity(dir_entry_t entry);
    return ^{entry.count, entry.mode, entry.ptr};
  endfunction

  // ---------------------------------------------------------------------
  // Pipeline operations
  // ---------------------------------------------------------------------
  typedef enum logic [2:0] {
    OPK_REQ   = 3'd0,
    OPK_CLNUP = 3'd1,
    OPK_FILL  = 3'd2,
    OPK_FLUSH = 3'd3,
    OPK_SCRUB = 3'd4,
    OPK_DMA_RD = 3'd5,
    OPK_DMA_WR = 3'd6
  } op_kind_e;

  // What a DMA operation carries through the ingress, the wait buffer and the pipeline: its read
  // buffer slot (DMA_RD) or write buffer slot (DMA_WR), and whether a write enables every byte
  typedef struct packed {
    logic [DMA_SLOT_W-1:0] slot;
    logic                  full;
  } dma_op_t;

  // A DMA read waiting on a miss, named by the read buffer slot that its fill writes
  typedef struct packed {
    logic      valid;
    rbuf_idx_t slot;
  } dma_target_t;

  // A write buffer slot: the source of a no-read fill, or the B held by a coherence transaction
  typedef struct packed {
    logic      valid;
    wbuf_idx_t slot;
  } dma_wslot_t;

  // A DMA write performed in P3, and whether its B is ready then or waits for its transaction
  typedef struct packed {
    logic      valid;
    wbuf_idx_t slot;
    logic      b_now;
  } dma_wr_done_t;

  // One data flit of a write, SC, CAS or AMO
  typedef struct packed {
    beat_t beat;
    be_t   be;
    data_t data;
  } req_part_t;

  // A reassembled direct request
  typedef struct packed {
    l1_id_t    src;
    tid_t      tid;
    dreq_op_e  op;
    amo_op_e   amo;
    logic      size64;
    line_t     line;
    logic [OFFSET_W-1:0] offset;
    drsp_err_e err;
    logic      two;
    req_part_t [1:0] part;
    dma_op_t   dma;
    req_class_t req_class;
  } req_t;

  typedef struct packed {
    l1_id_t   dst;
    tid_t     tid;
  } rsp_target_t;

  // Why a request left the pipeline for the wait buffer
  typedef enum logic [2:0] {
    WAIT_LINE = 3'd0,
    WAIT_MSHR = 3'd1,
    WAIT_WB   = 3'd2,
    WAIT_CTAB = 3'd3,
    WAIT_WAY  = 3'd4,
    WAIT_FULL = 3'd5,
    WAIT_HOLD = 3'd6
  } wait_class_e;

  // Classes a woken waiter may hold a freed resource for
  typedef struct packed {
    logic full;
    logic way;
    logic ctab;
    logic wb;
    logic mshr;
  } hold_t;

  // A completed line from the miss tracker, ready for its fill pass
  typedef struct packed {
    mshr_idx_t idx;
    line_t     line;
    way_t      way;
    logic [MSHR_TARGETS-1:0] target_valid;
    rsp_target_t [MSHR_TARGETS-1:0] target;
    rbuf_mask_t  dma_rows;
    dma_wslot_t  install;
  } fill_req_t;

  // A new miss, sent to the miss tracker in P3
  typedef struct packed {
    line_t       line;
    way_t        way;
    logic        target_valid;
    rsp_target_t target;
    logic        wait_ctab;
    dma_target_t dma_target;
    dma_wslot_t  install;
  } mshr_alloc_t;

  // One operation in the pipeline
  typedef struct packed {
    op_kind_e  kind;
    req_t      req;
    logic      has_slot;
    wait_idx_t slot;
    hold_t     holder;
    fill_req_t fill;
    l1_id_t    clnup_src;
    way_t      maint_way;
    logic      by_way;
  } pipe_op_t;

  // What P2 decided about an operation that owns a wait-buffer slot. A write parked in the hold
  // class waits on the way it hit.
  typedef struct packed {
    wait_idx_t   slot;
    logic        park;
    wait_class_e wclass;
    line_t       line;
    way_t        way;
    hold_t       hold_unused;
    way_mask_t   mask_used;
  } p2_outcome_t;

  // ---------------------------------------------------------------------
  // Coherence table
  // ---------------------------------------------------------------------
  typedef enum logic [1:0] {
    TX_UPDATE      = 2'd0,
    TX_INVAL       = 2'd1,
    TX_BCAST_INVAL = 2'd2,
    TX_FULL_INVAL  = 2'd3
  } tx_type_e;

  // Response held by a transaction until its last answer
  typedef struct packed {
    logic     valid;
    l1_id_t   dst;
    tid_t     tid;
    drsp_op_e op;
    poison_t  poison;
    logic [WORD_W-1:0] value;
  } held_rsp_t;

  typedef struct packed {
    tx_type_e            type_;
    line_t               line;
    way_t                way;
    count_t              count;
    l1_id_t [PTR_N-1:0]  ptr;
    logic [2:0]          ptr_n;
    logic                two;
    req_part_t [1:0]     part;
    held_rsp_t           rsp;
    logic                notify_mshr;
    mshr_idx_t           mshr;
    logic                flush;
    logic                value_pending;
    dma_wslot_t          dma_b;
  } ctab_open_t;

  // ---------------------------------------------------------------------
  // Data array operations
  // ---------------------------------------------------------------------
  typedef enum logic [2:0] {
    DOP_READ   = 3'd0,
    DOP_RMW    = 3'd1,
    DOP_FILL   = 3'd2,
    DOP_VICTIM = 3'd3,
    DOP_SCRUB  = 3'd4,
    DOP_LL     = 3'd5
  } data_op_e;

  typedef struct packed {
    data_op_e  op;
    line_t     line;
    set_t      set;
    way_t      way;
    logic      to_rsp;
    rsp_idx_t  rsp_slot;
    logic      to_wb;
    wb_idx_t   wb;
    mshr_idx_t mshr;
    logic      atomic;
    logic      to_ctab;
    ctab_idx_t ctab_idx;
    req_t      req;
    rbuf_mask_t  to_rbuf;
    dma_wslot_t  from_wbuf;
  } data_cmd_t;

  // Answer and UPDATE payload of an LL, SC, CAS or AMO, from the data array to its response
  // slot or its coherence table entry
  typedef struct packed {
    logic              to_ctab;
    ctab_idx_t         ctab_idx;
    rsp_idx_t          rsp_slot;
    logic              poison;
    logic [WORD_W-1:0] value;
    be_t               be;
    data_t             data;
  } atomic_result_t;

  // ---------------------------------------------------------------------
  // Reservation table
  // ---------------------------------------------------------------------
  parameter int unsigned RSV_STAMP_W = $clog2(RSV_TIMEOUT) + 1;

  typedef logic [RSV_STAMP_W-1:0] rsv_stamp_t;

  typedef struct packed {
    l1_id_t     src;
    line_t      line;
    rsv_stamp_t stamp;
  } rsv_entry_t;

  // ---------------------------------------------------------------------
  // Response formatter
  // ---------------------------------------------------------------------

  typedef struct packed {
    drsp_op_e  op;
    drsp_err_e err;
    rsp_idx_t  slot;
    logic [MSHR_TARGETS-1:0] target_valid;
    rsp_target_t [MSHR_TARGETS-1:0] target;
    epoch_t    epoch;
    poison_t   poison;
    logic [WORD_W-1:0] value;
    logic      value_pending;
  } rsp_cmd_t;

endpackage
