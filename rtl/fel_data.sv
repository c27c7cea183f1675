// Four-bank data array with SECDED and the read-modify-write wave
//
// Bank k holds beat k of every line at row {set, way}, and an operation that enters in D0 reaches
// bank k in D0+k, so one line operation can start every cycle and two never meet in a bank. Reads
// are decoded straight off the RAM and leave on bank port k in D0+1+k. An RMW merges its request
// in a per-bank lane and writes bank k back in D0+RMW_WAVE_GAP+k, a slot the ingress keeps free.
// Decode errors are counted for the ECC log a cycle after the bank, and a plain read that
// corrected a word asks for a scrub of its line after its last bank. DMA operations copy their
// beats into the read buffer beside the response port, or take them from the write buffer two
// cycles before the bank write.
module fel_data
  import fel_pkg::*;
  import fel_secded_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Command in D0
    input logic      i_cmd_valid,
    input data_cmd_t i_cmd,

    // Fill that enters D0 in the next cycle, from P2
    input logic      i_fill_next_valid,
    input mshr_idx_t i_fill_next_mshr,

    // Fill data from the miss tracker, read a cycle before the bank writes it
    output mshr_idx_t o_fill_rd_idx,
    output beat_t     o_fill_rd_beat,
    input  data_t     i_fill_rd_data,
    input  poison_t   i_fill_rd_poison,

    // Whole-line writes from the DMA write buffer, announced from P1 and P2
    input dma_wslot_t i_wbuf_rd_p1,
    input dma_wslot_t i_wbuf_rd_p2,

    // DMA write buffer reads, row and mask in the next cycle
    output logic      [BEATS-1:0] o_wbuf_re,
    output wbuf_idx_t [BEATS-1:0] o_wbuf_slot,
    input  data_t     [BEATS-1:0] i_wbuf_data,
    input  be_t       [BEATS-1:0] i_wbuf_be,

    // Beats to the response formatter, one port per bank
    output logic     [BEATS-1:0] o_beat_valid,
    output rsp_idx_t [BEATS-1:0] o_beat_slot,
    output data_t    [BEATS-1:0] o_beat_data,
    output poison_t  [BEATS-1:0] o_beat_poison,

    // Beats to the DMA read buffer, one port per bank
    output logic       [BEATS-1:0] o_rbuf_we,
    output rbuf_mask_t [BEATS-1:0] o_rbuf_rows,
    output data_t      [BEATS-1:0] o_rbuf_data,
    output poison_t    [BEATS-1:0] o_rbuf_poison,

    // Victim beats to the write-back buffer, one port per bank
    output logic    [BEATS-1:0] o_wb_valid,
    output wb_idx_t [BEATS-1:0] o_wb_idx,
    output data_t   [BEATS-1:0] o_wb_data,
    output poison_t [BEATS-1:0] o_wb_poison,

    // Atomic answers and the reservation clear of a written SC or CAS word, in D0+ATOMIC_STAGE
    output logic           o_atomic_valid,
    output atomic_result_t o_atomic,
    output logic           o_late_clear_valid,
    output line_t          o_late_clear_line,

    // Write passes in flight
    output logic [WPASS_N-1:0] o_wpass_valid,
    output set_t [WPASS_N-1:0] o_wpass_set,
    output way_t [WPASS_N-1:0] o_wpass_way,
    output logic               o_wpass_done_valid,
    output set_t               o_wpass_done_set,
    output way_t               o_wpass_done_way,

    // Write wave due in the banks of the operation that enters P0 in this cycle
    output logic o_wave_due,

    // ECC events of one cycle: counts, and the first word of each kind
    output logic  [ECC_EVENT_W-1:0] o_ecc_corr_count,
    output addr_t                   o_ecc_corr_addr,
    output logic  [      ECC_W-1:0] o_ecc_corr_synd,
    output logic  [ECC_EVENT_W-1:0] o_ecc_uncorr_count,
    output addr_t                   o_ecc_uncorr_addr,
    output logic  [      ECC_W-1:0] o_ecc_uncorr_synd,

    // Line of a read that corrected a word
    output logic  o_scrub_valid,
    output line_t o_scrub_line
);

  localparam int unsigned ROW_W = SET_W + WAY_W;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned MACRO_ROWS = 2048;
  localparam bit USE_MACRO = (ROWS % MACRO_ROWS) == 0;
  localparam int unsigned LAST_STAGE = RMW_WAVE_GAP + BEATS - 1;
  localparam int unsigned ATOMIC_STAGE = BEATS + 2;
  localparam int unsigned REQ_STAGE = ATOMIC_STAGE;
  localparam int unsigned WORD_BYTES = WORD_W / 8;

  typedef logic [ROW_W-1:0] row_t;

  // Command fields that travel with an operation through the banks
  typedef struct packed {
    data_op_e   op;
    line_t      line;
    set_t       set;
    way_t       way;
    logic       to_rsp;
    rsp_idx_t   rsp_slot;
    logic       to_wb;
    wb_idx_t    wb;
    mshr_idx_t  mshr;
    logic       atomic;
    logic       to_ctab;
    ctab_idx_t  ctab_idx;
    logic       to_rbuf;
    dma_wslot_t from_wbuf;
  } stage_t;

  // Atomic word of an operation, from the lane of its beat on
  typedef struct packed {
    logic              poison;
    logic [WORD_W-1:0] value;
    logic [WORD_W-1:0] new_word;
    logic              write;
  } word_result_t;

  // Elaboration checks
  if (RMW_WAVE_GAP != 4) begin : g_bad_gap
    $error("fel_data: the merge lane is four stages deep, RMW_WAVE_GAP is %0d", RMW_WAVE_GAP);
  end
  if (WPASS_N < RMW_WAVE_GAP + BEATS) begin : g_bad_wpass
    $error("fel_data: WPASS_N %0d is below the pass lifetime %0d", WPASS_N, RMW_WAVE_GAP + BEATS);
  end
  if (LAST_STAGE < ATOMIC_STAGE) begin : g_bad_atomic_stage
    $error("fel_data: the atomic answer leaves after the last command stage");
  end

  function automatic logic op_reads(data_op_e op);
    return op inside {DOP_READ, DOP_RMW, DOP_VICTIM, DOP_SCRUB, DOP_LL};
  endfunction

  function automatic logic op_writes_back(data_op_e op);
    return op inside {DOP_RMW, DOP_SCRUB};
  endfunction

  // Operations that pass the decoded beat through a lane
  function automatic logic op_uses_lane(data_op_e op);
    return op inside {DOP_RMW, DOP_SCRUB, DOP_LL};
  endfunction

  // A scrub rereads an error that its own request has already reported
  function automatic logic op_reports(data_op_e op);
    return op_reads(op) && op != DOP_SCRUB;
  endfunction

  // Read-modify-writes rewrite every word themselves, and a victim leaves the array
  function automatic logic op_queues_scrub(data_op_e op);
    return op_reads(op) && !op_writes_back(op) && op != DOP_VICTIM;
  endfunction

  // ---------------------------------------------------------------------
  // Command stages: stage s is the operation in D0+s
  // ---------------------------------------------------------------------
  logic   [LAST_STAGE:0] stage_valid;
  stage_t [LAST_STAGE:0] stage;
  logic   [LAST_STAGE:1] stage_valid_r;
  stage_t [LAST_STAGE:1] stage_r;
  req_t   [ REQ_STAGE:1] stage_req_r;

  assign stage_valid[0] = i_cmd_valid;
  assign stage[0] = '{
          op: i_cmd.op,
          line: i_cmd.line,
          set: i_cmd.set,
          way: i_cmd.way,
          to_rsp: i_cmd.to_rsp,
          rsp_slot: i_cmd.rsp_slot,
          to_wb: i_cmd.to_wb,
          wb: i_cmd.wb,
          mshr: i_cmd.mshr,
          atomic: i_cmd.atomic,
          to_ctab: i_cmd.to_ctab,
          ctab_idx: i_cmd.ctab_idx,
          to_rbuf: i_cmd.to_rbuf != '0,
          from_wbuf: i_cmd.from_wbuf
      };
  assign stage_valid[LAST_STAGE:1] = stage_valid_r;
  assign stage[LAST_STAGE:1] = stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      stage_r       <= '0;
    end else begin
      stage_valid_r <= stage_valid[LAST_STAGE-1:0];
      for (int unsigned s = 1; s <= LAST_STAGE; s++) begin
        if (stage_valid[s-1]) begin
          stage_r[s] <= stage[s-1];
        end
      end
    end
  end

  // Request data, held while the lanes still merge it and until the atomic answer leaves
  always_ff @(posedge i_clk) begin
    if (i_cmd_valid && op_uses_lane(i_cmd.op)) begin
      stage_req_r[1] <= i_cmd.req;
    end
    for (int unsigned s = 2; s <= REQ_STAGE; s++) begin
      if (stage_valid[s-1] && op_uses_lane(stage[s-1].op)) begin
        stage_req_r[s] <= stage_req_r[s-1];
      end
    end
  end

  // Read buffer rows, needed until the last beat leaves in D0+BEATS
  rbuf_mask_t [BEATS:0] stage_rows;
  rbuf_mask_t [BEATS:1] stage_rows_r;

  assign stage_rows[0] = i_cmd.to_rbuf;
  assign stage_rows[BEATS:1] = stage_rows_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 1; s <= BEATS; s++) begin
      if (stage_valid[s-1] && stage[s-1].to_rbuf) begin
        stage_rows_r[s] <= stage_rows[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Fill data
  // ---------------------------------------------------------------------
  // Bank k writes beat k of a fill in D0+k from a register, so the beat is read from the miss
  // tracker one cycle earlier: beat 0 while the fill is still in P2, beat k+1 in D0+k. The register
  // keeps the tracker's 96-way read out of the bank's write path. A second register holds the beat
  // for the response port in D0+1+k. The miss tracker has a single read port, so the ingress must
  // start fills at least BEATS cycles apart; a fill ahead would otherwise need a second beat in the
  // same cycle.
  logic    [BEATS-1:0] fill_now;
  logic    [BEATS-1:0] fill_mshr_now;
  logic    [BEATS-1:0] fill_wbuf_now;
  logic    [BEATS-1:0] fill_wbuf_dest_now;
  logic                fill_rd;
  data_t               fill_wr_data_r;
  poison_t             fill_wr_poison_r;
  data_t               fill_beat_data_r;
  poison_t             fill_beat_poison_r;

  always_comb begin
    fill_rd        = i_fill_next_valid;
    o_fill_rd_idx  = i_fill_next_mshr;
    o_fill_rd_beat = '0;
    for (int unsigned k = 0; k < BEATS; k++) begin
      fill_now[k] = stage_valid[k] && stage[k].op == DOP_FILL;
      fill_wbuf_now[k] = fill_now[k] && stage[k].from_wbuf.valid;
      fill_mshr_now[k] = fill_now[k] && !stage[k].from_wbuf.valid;
      fill_wbuf_dest_now[k] = fill_wbuf_now[k] && (stage[k].to_rsp || stage[k].to_rbuf);
      if (k < BEATS - 1 && fill_mshr_now[k]) begin
        fill_rd        = 1'b1;
        o_fill_rd_idx  = stage[k].mshr;
        o_fill_rd_beat = beat_t'(k + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_rd) begin
      fill_wr_data_r   <= i_fill_rd_data;
      fill_wr_poison_r <= i_fill_rd_poison;
    end
  end

  // ---------------------------------------------------------------------
  // Write buffer reads
  // ---------------------------------------------------------------------
  // Each read lands in the wrapper's output register a cycle later. A whole-line write reads bank
  // k two cycles before D0+k and registers the row in its bank's own register, so such writes can
  // follow each other every cycle. A merged write reads bank k in D0+2+k and its merge stage takes
  // the wrapper's output in place of the request's bytes. Two reads never meet in a bank, because
  // both kinds belong to the write of the data bank two cycles later.
  logic      [BEATS-1:0] wbuf_fill_rd;
  wbuf_idx_t [BEATS-1:0] wbuf_fill_slot;
  logic      [BEATS-1:0] wbuf_rmw_rd;
  logic      [BEATS-1:0] wbuf_fill_rd_r;
  data_t     [BEATS-1:0] wbuf_wr_data_r;

  always_comb begin
    wbuf_fill_rd[0]   = i_wbuf_rd_p1.valid;
    wbuf_fill_slot[0] = i_wbuf_rd_p1.slot;
    wbuf_fill_rd[1]   = i_wbuf_rd_p2.valid;
    wbuf_fill_slot[1] = i_wbuf_rd_p2.slot;
    for (int unsigned k = 2; k < BEATS; k++) begin
      wbuf_fill_rd[k]   = fill_wbuf_now[k-2];
      wbuf_fill_slot[k] = stage[k-2].from_wbuf.slot;
    end
    for (int unsigned k = 0; k < BEATS; k++) begin
      wbuf_rmw_rd[k] = stage_valid[k+2] && stage[k+2].op == DOP_RMW && stage[k+2].from_wbuf.valid;
      o_wbuf_re[k]   = wbuf_fill_rd[k] | wbuf_rmw_rd[k];
      o_wbuf_slot[k] = wbuf_rmw_rd[k] ? stage[k+2].from_wbuf.slot : wbuf_fill_slot[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbuf_fill_rd_r <= '0;
    end else begin
      wbuf_fill_rd_r <= wbuf_fill_rd;
    end
  end

  // A full DMA_WR that misses has read banks 0 and 1 already, and the rows are simply not written
  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < BEATS; k++) begin
      if (wbuf_fill_rd_r[k]) begin
        wbuf_wr_data_r[k] <= i_wbuf_data[k];
      end
    end
  end

  // The beat register holds a fill's beat for the response port and the read buffer in D0+1+k.
  // Fills with a destination are BEATS cycles apart whatever their source, so one register serves
  // both sources. Whole-line writes that hit have no destination and may come every cycle.
  always_ff @(posedge i_clk) begin
    if (|fill_mshr_now) begin
      fill_beat_data_r   <= fill_wr_data_r;
      fill_beat_poison_r <= fill_wr_poison_r;
    end else begin
      for (int unsigned k = 0; k < BEATS; k++) begin
        if (fill_wbuf_dest_now[k]) begin
          fill_beat_data_r   <= wbuf_wr_data_r[k];
          fill_beat_poison_r <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Banks and their lanes
  // ---------------------------------------------------------------------
  logic         [BEATS-1:0]                     bank_read;
  logic         [BEATS-1:0]                     bank_write_wave;
  logic         [BEATS-1:0]                     out_read;
  logic         [BEATS-1:0]                     out_fill;
  data_t        [BEATS-1:0]                     decoded_data;
  poison_t      [BEATS-1:0]                     decoded_uncorr;
  logic         [BEATS-1:0]                     word_here;
  word_result_t [BEATS-1:0]                     word_result;
  poison_t      [BEATS-1:0]                     decoded_corr;
  check_t       [BEATS-1:0][WORDS_PER_BEAT-1:0] decoded_synd;

  for (genvar k = 0; k < BEATS; k++) begin : g_bank
    logic                 ce;
    logic                 we;
    row_t                 addr;
    logic    [BANK_W-1:0] wdata;
    logic    [BANK_W-1:0] rdata;
    data_t                write_data;
    poison_t              write_poison;

    logic                 merge_valid;
    data_t                merge_data;
    poison_t              merge_poison;

    // Bank access
    assign bank_read[k] = stage_valid[k] && op_reads(stage[k].op);
    assign bank_write_wave[k] = merge_valid;
    assign ce = bank_read[k] | fill_now[k] | merge_valid;
    assign we = fill_now[k] | merge_valid;
    assign addr = merge_valid ? {stage[RMW_WAVE_GAP+k].set, stage[RMW_WAVE_GAP+k].way}
                              : {stage[k].set, stage[k].way};
    // A line from the write buffer gets fresh check bits with no poison
    always_comb begin
      if (merge_valid) begin
        write_data   = merge_data;
        write_poison = merge_poison;
      end else if (stage[k].from_wbuf.valid) begin
        write_data   = wbuf_wr_data_r[k];
        write_poison = '0;
      end else begin
        write_data   = fill_wr_data_r;
        write_poison = fill_wr_poison_r;
      end
    end

    for (genvar w = 0; w < WORDS_PER_BEAT; w++) begin : g_word
      fel_secded_enc u_enc (
          .i_data  (write_data[w*WORD_W+:WORD_W]),
          .i_poison(write_poison[w]),
          .o_code  (wdata[w*CODE_W+:CODE_W])
      );

      fel_secded_dec u_dec (
          .i_code         (rdata[w*CODE_W+:CODE_W]),
          .o_data         (decoded_data[k][w*WORD_W+:WORD_W]),
          .o_corrected    (decoded_corr[k][w]),
          .o_uncorrectable(decoded_uncorr[k][w]),
          .o_syndrome     (decoded_synd[k][w])
      );
    end

    fel_ram_1p #(
        .DEPTH    (ROWS),
        .WIDTH    (BANK_W),
        .USE_MACRO(USE_MACRO)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ce),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(rdata)
    );

    // Beat out in D0+1+k
    assign out_read[k]      = stage_valid[k+1] && op_reads(stage[k+1].op);
    assign out_fill[k]      = stage_valid[k+1] && stage[k+1].op == DOP_FILL;

    assign o_beat_valid[k]  = (out_read[k] | out_fill[k]) && stage[k+1].to_rsp;
    assign o_beat_slot[k]   = stage[k+1].rsp_slot;
    assign o_beat_data[k]   = out_fill[k] ? fill_beat_data_r : decoded_data[k];
    assign o_beat_poison[k] = out_fill[k] ? fill_beat_poison_r : decoded_uncorr[k];

    assign o_rbuf_we[k]     = (out_read[k] | out_fill[k]) && stage[k+1].to_rbuf;
    assign o_rbuf_rows[k]   = stage_rows[k+1];
    assign o_rbuf_data[k]   = o_beat_data[k];
    assign o_rbuf_poison[k] = o_beat_poison[k];

    assign o_wb_valid[k]    = out_read[k] && stage[k+1].to_wb;
    assign o_wb_idx[k]      = stage[k+1].wb;
    assign o_wb_data[k]     = decoded_data[k];
    assign o_wb_poison[k]   = decoded_uncorr[k];

    // Read-modify-write lane
    fel_data_lane #(
        .BEAT(k)
    ) u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_valid       (out_read[k] && op_uses_lane(stage[k+1].op)),
        .i_data        (decoded_data[k]),
        .i_poison      (decoded_uncorr[k]),
        .i_req         (stage_req_r[k+2]),
        .i_op          (stage[k+2].op),
        .i_atomic      (stage[k+2].atomic),
        .i_writes_back (op_writes_back(stage[k+2].op)),
        .i_from_wbuf   (stage[k+2].from_wbuf.valid),
        .i_wbuf_data   (i_wbuf_data[k]),
        .i_wbuf_be     (i_wbuf_be[k]),
        .o_word_here   (word_here[k]),
        .o_word_poison (word_result[k].poison),
        .o_word_value  (word_result[k].value),
        .o_word_new    (word_result[k].new_word),
        .o_word_write  (word_result[k].write),
        .o_merge_valid (merge_valid),
        .o_merge_data  (merge_data),
        .o_merge_poison(merge_poison)
    );
  end

  // ---------------------------------------------------------------------
  // Atomic answers
  // ---------------------------------------------------------------------
  // The word result travels with its operation from D0+3+k, where lane k hands it over, to
  // ATOMIC_STAGE, so every atomic answers in the same stage whatever its beat and one answer
  // leaves a cycle.
  word_result_t [ATOMIC_STAGE:3] result_r;
  // verilator lint_off UNUSEDSIGNAL
  req_t                          answer_req;
  // verilator lint_on UNUSEDSIGNAL
  logic                          answer_index;
  logic         [WORD_BYTES-1:0] answer_bytes;

  always_ff @(posedge i_clk) begin
    for (int unsigned s = 3; s <= ATOMIC_STAGE; s++) begin
      if (word_here[s-3]) begin
        result_r[s] <= word_result[s-3];
      end else if (s > 3 && stage_valid[s-1] && stage[s-1].atomic) begin
        result_r[s] <= result_r[s-1];
      end
    end
  end

  assign answer_req   = stage_req_r[ATOMIC_STAGE];
  assign answer_index = answer_req.offset[3];

  always_comb begin
    if (answer_req.size64) begin
      answer_bytes = '1;
    end else if (answer_req.offset[2]) begin
      answer_bytes = {{(WORD_BYTES / 2) {1'b1}}, {(WORD_BYTES / 2) {1'b0}}};
    end else begin
      answer_bytes = {{(WORD_BYTES / 2) {1'b0}}, {(WORD_BYTES / 2) {1'b1}}};
    end
    o_atomic          = '0;
    o_atomic.to_ctab  = stage[ATOMIC_STAGE].to_ctab;
    o_atomic.ctab_idx = stage[ATOMIC_STAGE].ctab_idx;
    o_atomic.rsp_slot = stage[ATOMIC_STAGE].rsp_slot;
    o_atomic.poison   = result_r[ATOMIC_STAGE].poison;
    o_atomic.value    = result_r[ATOMIC_STAGE].value;
    if (result_r[ATOMIC_STAGE].write) begin
      o_atomic.be = answer_index ? {answer_bytes, (WORD_BYTES)'(0)} : be_t'(answer_bytes);
    end
    if (result_r[ATOMIC_STAGE].write) begin
      o_atomic.data = answer_index ? {result_r[ATOMIC_STAGE].new_word, (WORD_W)'(0)}
                                   : data_t'(result_r[ATOMIC_STAGE].new_word);
    end
  end

  assign o_atomic_valid = stage_valid[ATOMIC_STAGE] && stage[ATOMIC_STAGE].atomic;
  assign o_late_clear_valid = o_atomic_valid && result_r[ATOMIC_STAGE].write &&
      answer_req.op inside {DREQ_SC, DREQ_CAS};
  assign o_late_clear_line = answer_req.line;

  // ---------------------------------------------------------------------
  // Write passes: position p is the RMW that entered p cycles ago
  // ---------------------------------------------------------------------
  // Position 0 follows i_cmd directly. The command comes from the P3 register, so this adds no
  // path through the pipeline, and P1 sees a pass from its first cycle.
  always_comb begin
    o_wpass_valid = '0;
    o_wpass_set   = '0;
    o_wpass_way   = '0;
    for (int unsigned p = 0; p <= LAST_STAGE; p++) begin
      o_wpass_valid[p] = stage_valid[p] && op_writes_back(stage[p].op);
      o_wpass_set[p]   = stage[p].set;
      o_wpass_way[p]   = stage[p].way;
    end
  end

  assign o_wpass_done_valid = stage_valid[LAST_STAGE] && op_writes_back(stage[LAST_STAGE].op);
  assign o_wpass_done_set   = stage[LAST_STAGE].set;
  assign o_wpass_done_way   = stage[LAST_STAGE].way;

  // Write wave due. An RMW in D0 now writes bank 0 in RMW_WAVE_GAP cycles, which is the D0 of the
  // operation that enters P0 in the next cycle. The flag is registered from the command itself,
  // so the ingress reads a flip-flop on its grant path.
  logic wave_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wave_due_r <= 1'b0;
    end else begin
      wave_due_r <= i_cmd_valid && op_writes_back(i_cmd.op);
    end
  end

  assign o_wave_due = wave_due_r;

  // ---------------------------------------------------------------------
  // ECC events and scrub requests
  // ---------------------------------------------------------------------
  // One cycle after the decode, the flags of bank k belong to the operation in stage k+2
  logic  [BEATS-1:0] ecc_bank_report;
  logic  [BEATS-1:0] ecc_stage_valid;
  logic  [BEATS-1:0] ecc_stage_report;
  logic  [BEATS-1:0] ecc_stage_scrub;
  line_t [BEATS-1:0] ecc_stage_line;

  always_comb begin
    for (int unsigned k = 0; k < BEATS; k++) begin
      ecc_bank_report[k]  = out_read[k] && op_reports(stage[k+1].op);
      ecc_stage_valid[k]  = stage_valid[k+2];
      ecc_stage_report[k] = op_reports(stage[k+2].op);
      ecc_stage_scrub[k]  = op_queues_scrub(stage[k+2].op);
      ecc_stage_line[k]   = stage[k+2].line;
    end
  end

  fel_data_ecc_report u_ecc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_bank_read       (out_read),
      .i_bank_report     (ecc_bank_report),
      .i_bank_corr       (decoded_corr),
      .i_bank_uncorr     (decoded_uncorr),
      .i_bank_synd       (decoded_synd),
      .i_stage_valid     (ecc_stage_valid),
      .i_stage_report    (ecc_stage_report),
      .i_stage_scrub     (ecc_stage_scrub),
      .i_stage_line      (ecc_stage_line),
      .o_ecc_corr_count  (o_ecc_corr_count),
      .o_ecc_corr_addr   (o_ecc_corr_addr),
      .o_ecc_corr_synd   (o_ecc_corr_synd),
      .o_ecc_uncorr_count(o_ecc_uncorr_count),
      .o_ecc_uncorr_addr (o_ecc_uncorr_addr),
      .o_ecc_uncorr_synd (o_ecc_uncorr_synd),
      .o_scrub_valid     (o_scrub_valid),
      .o_scrub_line      (o_scrub_line)
  );

`ifndef SYNTHESIS
  // One operation per bank and cycle
  for (genvar k = 0; k < BEATS; k++) begin : g_bank_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {bank_read[k], fill_now[k], bank_write_wave[k]}
    ));

    // Write wave in the slot of its own RMW
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bank_write_wave[k] == (stage_valid[RMW_WAVE_GAP+k]
                             && op_writes_back(
        stage[RMW_WAVE_GAP+k].op
    )));
  end

  // The reserved slot stays free
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stage_valid[RMW_WAVE_GAP] && op_writes_back(
      stage[RMW_WAVE_GAP].op
  )) |-> !i_cmd_valid);

  // The flag names the slot of that wave
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wave_due == (stage_valid[RMW_WAVE_GAP-3] && op_writes_back(
      stage[RMW_WAVE_GAP-3].op
  )));

  // One fill on the miss tracker read port, and one on the beat register
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fill_mshr_now));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_fill_next_valid && |fill_mshr_now[BEATS-2:0]));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {fill_mshr_now, fill_wbuf_dest_now}
  ));

  // The fill announced from P2 is the one that enters D0
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_next_valid |=> fill_mshr_now[0] && stage[0].mshr == $past(i_fill_next_mshr));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_mshr_now[0] |-> $past(i_fill_next_valid));

  // A whole-line write in D0 was announced in P1 and P2
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wbuf_rd_p1.valid |=> i_wbuf_rd_p2 == $past(i_wbuf_rd_p1));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_wbuf_now[0] |-> $past(i_wbuf_rd_p2) == stage[0].from_wbuf);

  // One read per write buffer bank
  for (genvar k = 0; k < BEATS; k++) begin : g_wbuf_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wbuf_fill_rd[k] && wbuf_rmw_rd[k]));
  end

  // DMA sources and destinations
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && i_cmd.from_wbuf.valid) |-> (i_cmd.op inside {DOP_FILL, DOP_RMW})
  );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && i_cmd.to_rbuf != '0) |-> (i_cmd.op inside {DOP_READ, DOP_FILL})
  );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && i_cmd.op == DOP_RMW && i_cmd.from_wbuf.valid) |-> !i_cmd.atomic
  );

  // The slot reservation allows at most one pass per bank lane
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      o_wpass_valid
  ) <= int'(BEATS));

  // Destinations match the operation
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid |-> (i_cmd.to_wb == (i_cmd.op == DOP_VICTIM))
  );
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cmd_valid && i_cmd.to_rsp) |-> (i_cmd.op inside {DOP_READ, DOP_RMW, DOP_FILL})
  );
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_cmd_valid));
`endif

endmodule
