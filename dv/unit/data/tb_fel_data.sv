// Unit testbench of the data array, checked against a byte and poison model of the lines
module tb_fel_data;
  import fel_pkg::*;

  localparam int unsigned ROW_W = SET_W + WAY_W;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned LAST_STAGE = RMW_WAVE_GAP + BEATS - 1;
  localparam int unsigned MACRO_ROWS = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned MACRO_ROW_N = ROWS / MACRO_ROWS;
  localparam int unsigned MACRO_COL_N = (BANK_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  // The data array must see an RMW's write from the first op that the hold lets through
  localparam int unsigned LINE_HOLD = RMW_WAVE_GAP + 1;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_AT = 9000;
  localparam int unsigned POOL_N = 24;
  localparam slice_t SLICE = 6'h15;
  // Events leave two cycles after the bank cycle, a scrub request two cycles after the last bank
  localparam int unsigned EVENT_DELAY = 2;
  localparam int unsigned SCRUB_DELAY = BEATS + 2;

  typedef logic [ROW_W-1:0] row_t;

  typedef struct packed {
    logic     valid;
    rsp_idx_t slot;
    wb_idx_t  wb;
    data_t    data;
    poison_t  poison;
    poison_t  dont_care;
  } exp_beat_t;

  typedef struct packed {
    logic  valid;
    addr_t addr;
  } exp_event_t;

  typedef struct packed {
    logic       valid;
    rbuf_mask_t rows;
    data_t      data;
    poison_t    poison;
    poison_t    dont_care;
  } exp_rbuf_t;

  // A whole-line write announced from P1, and whether it reaches D0 (a hit) or misses
  typedef struct packed {
    logic      valid;
    logic      hit;
    wbuf_idx_t slot;
  } announce_t;

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------
  logic                         clk;
  logic                         rst_n;
  logic                         cmd_valid;
  data_cmd_t                    cmd;
  logic                         fill_next_valid;
  mshr_idx_t                    fill_next_mshr;
  mshr_idx_t                    fill_rd_idx;
  beat_t                        fill_rd_beat;
  data_t                        fill_rd_data;
  poison_t                      fill_rd_poison;
  dma_wslot_t                   wbuf_rd_p1;
  dma_wslot_t                   wbuf_rd_p2;
  logic       [      BEATS-1:0] wbuf_re;
  wbuf_idx_t  [      BEATS-1:0] wbuf_slot;
  data_t      [      BEATS-1:0] wbuf_data;
  be_t        [      BEATS-1:0] wbuf_be;
  logic       [      BEATS-1:0] rbuf_we;
  rbuf_mask_t [      BEATS-1:0] rbuf_rows;
  data_t      [      BEATS-1:0] rbuf_data;
  poison_t    [      BEATS-1:0] rbuf_poison;
  logic       [      BEATS-1:0] beat_valid;
  rsp_idx_t   [      BEATS-1:0] beat_slot;
  data_t      [      BEATS-1:0] beat_data;
  poison_t    [      BEATS-1:0] beat_poison;
  logic       [      BEATS-1:0] wb_valid;
  wb_idx_t    [      BEATS-1:0] wb_idx;
  data_t      [      BEATS-1:0] wb_data;
  poison_t    [      BEATS-1:0] wb_poison;
  logic       [    WPASS_N-1:0] wpass_valid;
  set_t       [    WPASS_N-1:0] wpass_set;
  way_t       [    WPASS_N-1:0] wpass_way;
  logic                         wpass_done_valid;
  set_t                         wpass_done_set;
  logic       [ECC_EVENT_W-1:0] ecc_corr_count;
  addr_t                        ecc_corr_addr;
  logic       [      ECC_W-1:0] ecc_corr_synd;
  logic       [ECC_EVENT_W-1:0] ecc_uncorr_count;
  addr_t                        ecc_uncorr_addr;
  logic       [      ECC_W-1:0] ecc_uncorr_synd;
  logic                         scrub_valid;
  line_t                        scrub_line;

  fel_data dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cmd_valid       (cmd_valid),
      .i_cmd             (cmd),
      .i_fill_next_valid (fill_next_valid),
      .i_fill_next_mshr  (fill_next_mshr),
      .o_fill_rd_idx     (fill_rd_idx),
      .o_fill_rd_beat    (fill_rd_beat),
      .i_fill_rd_data    (fill_rd_data),
      .i_fill_rd_poison  (fill_rd_poison),
      .i_wbuf_rd_p1      (wbuf_rd_p1),
      .i_wbuf_rd_p2      (wbuf_rd_p2),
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
      .o_wb_valid        (wb_valid),
      .o_wb_idx          (wb_idx),
      .o_wb_data         (wb_data),
      .o_wb_poison       (wb_poison),
      .o_wpass_valid     (wpass_valid),
      .o_wpass_set       (wpass_set),
      .o_wpass_way       (wpass_way),
      .o_wpass_done_valid(wpass_done_valid),
      .o_wpass_done_set  (wpass_done_set),
      .o_ecc_corr_count  (ecc_corr_count),
      .o_ecc_corr_addr   (ecc_corr_addr),
      .o_ecc_corr_synd   (ecc_corr_synd),
      .o_ecc_uncorr_count(ecc_uncorr_count),
      .o_ecc_uncorr_addr (ecc_uncorr_addr),
      .o_ecc_uncorr_synd (ecc_uncorr_synd),
      .o_scrub_valid     (scrub_valid),
      .o_scrub_line      (scrub_line)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------
  // Miss tracker model: line data served by index and beat
  // ---------------------------------------------------------------------
  data_t   fill_line_data  [MSHR_N][BEATS];
  poison_t fill_line_poison[MSHR_N][BEATS];

  assign fill_rd_data   = fill_line_data[fill_rd_idx][fill_rd_beat];
  assign fill_rd_poison = fill_line_poison[fill_rd_idx][fill_rd_beat];

  // ---------------------------------------------------------------------
  // DMA write buffer model: rows and masks by slot, read with the wrapper's registered timing
  // ---------------------------------------------------------------------
  data_t wbuf_row       [DMA_WBUF_N] [BEATS];
  be_t   wbuf_mask      [DMA_WBUF_N] [BEATS];
  int    wbuf_busy_until[DMA_WBUF_N];

  // Outside a read the port shows junk, so a row taken in the wrong cycle is seen
  always @(posedge clk) begin
    for (int k = 0; k < BEATS; k++) begin
      if (wbuf_re[k] === 1'b1) begin
        wbuf_data[k] <= wbuf_row[wbuf_slot[k]][k];
        wbuf_be[k]   <= wbuf_mask[wbuf_slot[k]][k];
      end else begin
        wbuf_data[k] <= {$urandom(), $urandom(), $urandom(), $urandom()};
        wbuf_be[k]   <= be_t'($urandom());
      end
    end
  end

  // ---------------------------------------------------------------------
  // Reference model of the lines: bytes, poison and injected bit flips
  // ---------------------------------------------------------------------
  data_t      model_data                 [  ROWS] [BEATS];
  poison_t    model_poison               [  ROWS] [BEATS];
  int         model_flips                [  ROWS] [BEATS] [WORDS_PER_BEAT];
  int         model_flip_bit             [  ROWS] [BEATS] [WORDS_PER_BEAT];
  bit         model_init                 [  ROWS];
  int         row_last_op                [  ROWS];
  int         row_last_rmw               [  ROWS];

  row_t       pool                       [POOL_N];

  // Expected outputs, keyed by cycle (and port)
  exp_beat_t  exp_rsp                    [int];
  exp_beat_t  exp_wb                     [int];
  exp_rbuf_t  exp_rbuf                   [int];
  int         exp_wbuf_rd                [int];
  announce_t  ann_next;
  announce_t  ann_new;
  int         fill_space_cycle;
  int         wfill_last_cycle;
  int         dma_rmw_last_cycle;
  exp_event_t exp_corr_candidate         [int];
  exp_event_t exp_uncorr_candidate       [int];
  line_t      exp_scrub                  [int];
  int         rmw_issue_cycle            [     $];
  row_t       rmw_issue_row              [     $];
  int         fill_issue_cycle;
  mshr_idx_t  fill_issue_mshr;
  int         reserved_cycle             [int];

  int         cycle;
  int         errors;
  bit         force_access;

  // A command is chosen in the period before it enters D0, when the pipeline announces a fill
  // from P2, and driven in its own period
  logic       next_valid;
  data_cmd_t  next_cmd;

  // Coverage of the cases the test exists for
  int         cov_corrected;
  int         cov_uncorrectable;
  int         cov_double_partial;
  int         cov_double_full;
  int         cov_single_merged;
  int         cov_fill_poison;
  int         cov_fill_rsp;
  int         cov_victim;
  int         cov_scrub;
  int         cov_rmw_same_row_hold;
  int         cov_rmw_back_to_back;
  int         cov_rmw_to_rsp;
  int         cov_wpass_max;
  int         cov_two_events;
  int         cov_scrub_request;
  int         cov_scrub_silent;
  int         cov_dma_hit;
  int         cov_dma_hit_poison;
  int         cov_dma_scrub;
  int         cov_fill_rbuf_multi;
  int         cov_fill_rbuf_poison;
  int         cov_wfill;
  int         cov_wfill_back_to_back;
  int         cov_wfill_run3;
  int         cov_wfill_dest;
  int         cov_wfill_miss;
  int         cov_dma_rmw;
  int         cov_dma_rmw_partial_poison;
  int         cov_dma_rmw_full_poison;
  int         cov_dma_rmw_back_to_back;
  int         wfill_run;

  task automatic require(bit condition, string message);
    if (!condition) begin
      $error("%s", message);
      errors++;
    end
  endtask

  function automatic row_t row_of(set_t set, way_t way);
    return {set, way};
  endfunction

  // Every row stands for one line of its set, with a tag made up from the row
  function automatic line_t line_of(row_t row);
    return make_line(tag_t'(32'h5A5A5 ^ (32'(row) * 32'h9E3)), row[ROW_W-1:WAY_W], SLICE);
  endfunction

  function automatic addr_t event_addr(row_t row, int beat, int word);
    return {line_of(row), beat_t'(beat), 1'(word), 3'b000};
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int i = 0; i < FLIT_W / 32; i++) begin
      value[32*i+:32] = $urandom();
    end
    return value;
  endfunction

  // Word w as seen by a read: clean, corrected or uncorrectable
  function automatic bit word_uncorrectable(row_t row, int beat, int word);
    return model_poison[row][beat][word] || model_flips[row][beat][word] >= 2;
  endfunction

  // ---------------------------------------------------------------------
  // Expected read wave of an operation entering in cycle d0
  // ---------------------------------------------------------------------
  // A scrub reports nothing, and only a plain read asks for a scrub of its corrected words
  task automatic expect_read(int d0, row_t row, bit to_rsp, rsp_idx_t slot, bit to_wb, wb_idx_t wb,
                             data_op_e op, rbuf_mask_t rows);
    bit reports;
    bit corrects;
    reports  = op != DOP_SCRUB;
    corrects = 1'b0;
    for (int k = 0; k < BEATS; k++) begin
      exp_beat_t beat;
      beat.valid = 1'b1;
      beat.slot = to_rsp ? slot : '0;
      beat.wb = to_wb ? wb : '0;
      beat.data = model_data[row][k];
      for (int w = 0; w < WORDS_PER_BEAT; w++) begin
        beat.poison[w] = word_uncorrectable(row, k, w);
        beat.dont_care[w] = beat.poison[w];
        if (model_flips[row][k][w] == 1 && !model_poison[row][k][w]) begin
          corrects = 1'b1;
          if (reports) exp_corr_candidate[(d0+1+k)*8+k*2+w] = '{1'b1, event_addr(row, k, w)};
        end else if (beat.poison[w] && reports) begin
          exp_uncorr_candidate[(d0+1+k)*8+k*2+w] = '{1'b1, event_addr(row, k, w)};
        end
      end
      if (to_rsp) exp_rsp[(d0+1+k)*4+k] = beat;
      if (to_wb) exp_wb[(d0+1+k)*4+k] = beat;
      if (rows != '0) begin
        exp_rbuf[(d0+1+k)*4+k] = '{1'b1, rows, beat.data, beat.poison, beat.dont_care};
        if (|beat.poison) cov_dma_hit_poison++;
      end
    end
    if (corrects && op == DOP_READ) exp_scrub[d0+SCRUB_DELAY] = line_of(row);
    if (corrects && op == DOP_READ && rows != '0) cov_dma_scrub++;
    if (corrects && op != DOP_READ) cov_scrub_silent++;
  endtask

  // ---------------------------------------------------------------------
  // Command generation under the ingress rules
  // ---------------------------------------------------------------------
  function automatic bit row_held(row_t row, int d0);
    return row_last_rmw[row] > -1000 && d0 - row_last_rmw[row] < LINE_HOLD;
  endfunction

  // A slot is free once its last read has been sampled, a cycle before the period of its reuse
  function automatic wbuf_idx_t pick_wbuf_slot(int now, output bit found);
    wbuf_idx_t slot;
    found = 1'b0;
    slot  = '0;
    for (int tries = 0; tries < 4; tries++) begin
      slot = wbuf_idx_t'($urandom_range(0, DMA_WBUF_N - 1));
      if (wbuf_busy_until[slot] + 1 < now) begin
        found = 1'b1;
        return slot;
      end
    end
    return slot;
  endfunction

  function automatic rbuf_mask_t random_rows(int most);
    rbuf_mask_t rows;
    rows = '0;
    for (int i = $urandom_range(1, most); i > 0; i--) begin
      rows[$urandom_range(0, DMA_RBUF_N-1)] = 1'b1;
    end
    return rows;
  endfunction

  // Whole-line write for D0 d0, announced from P1 in d0-2. It reads banks 0 and 1 whether it hits
  // or not, and banks 2 and 3 from D0 only when it hits.
  task automatic announce(int d0);
    bit        found;
    wbuf_idx_t slot;
    ann_new = '0;
    if (reserved_cycle.exists(d0) || $urandom_range(0, 99) >= 40) return;
    slot = pick_wbuf_slot(d0 - 2, found);
    if (!found) return;
    ann_new.valid = 1'b1;
    ann_new.hit   = ($urandom_range(0, 7) != 0);
    ann_new.slot  = slot;
    for (int k = 0; k < BEATS; k++) begin
      wbuf_row[slot][k]  = random_data();
      wbuf_mask[slot][k] = '1;
    end
    wbuf_busy_until[slot]   = ann_new.hit ? d0 + 1 : d0 - 1;
    exp_wbuf_rd[(d0-2)*4+0] = int'(slot);
    exp_wbuf_rd[(d0-1)*4+1] = int'(slot);
    if (ann_new.hit) begin
      exp_wbuf_rd[d0*4+2]     = int'(slot);
      exp_wbuf_rd[(d0+1)*4+3] = int'(slot);
    end
  endtask

  // The announced write hits: it writes the slot's line with fresh check bits, and when it is an
  // install it also serves the readers and DMA reads that merged into its miss
  task automatic issue_wbuf_fill(int d0, ref data_cmd_t next);
    bit   found;
    row_t row;
    row = pick_row(1'b0, d0, found);
    if (!found) begin
      exp_wbuf_rd.delete(d0 * 4 + 2);
      exp_wbuf_rd.delete((d0 + 1) * 4 + 3);
      wbuf_busy_until[ann_next.slot] = d0 - 1;
      cov_wfill_miss++;
      return;
    end
    next.op = DOP_FILL;
    next.line = line_of(row);
    next.set = row[ROW_W-1:WAY_W];
    next.way = row[WAY_W-1:0];
    next.mshr = mshr_idx_t'($urandom_range(0, MSHR_N - 1));
    next.from_wbuf = '{valid: 1'b1, slot: ann_next.slot};
    if (d0 - fill_space_cycle >= BEATS && $urandom_range(0, 2) == 0) begin
      next.to_rsp = 1'($urandom_range(0, 1));
      next.rsp_slot = rsp_idx_t'($urandom());
      next.to_rbuf = next.to_rsp && $urandom_range(0, 1) ? '0 : random_rows(4);
      fill_space_cycle = d0;
      cov_wfill_dest++;
    end
    row_last_op[row] = d0;
    for (int k = 0; k < BEATS; k++) begin
      exp_beat_t beat;
      beat = '{1'b1, next.rsp_slot, '0, wbuf_row[ann_next.slot][k], '0, '0};
      if (next.to_rsp) exp_rsp[(d0+1+k)*4+k] = beat;
      if (next.to_rbuf != '0) exp_rbuf[(d0+1+k)*4+k] = '{1'b1, next.to_rbuf, beat.data, '0, '0};
      model_data[row][k]   = wbuf_row[ann_next.slot][k];
      model_poison[row][k] = '0;
      for (int w = 0; w < WORDS_PER_BEAT; w++) model_flips[row][k][w] = 0;
    end
    model_init[row] = 1'b1;
    cov_wfill++;
    wfill_run = (wfill_last_cycle == d0 - 1) ? wfill_run + 1 : 1;
    if (wfill_run >= 2) cov_wfill_back_to_back++;
    if (wfill_run >= 3) cov_wfill_run3++;
    wfill_last_cycle = d0;
    next_valid = 1'b1;
    next_cmd = next;
  endtask

  function automatic row_t pick_row(bit need_init, int d0, output bit found);
    row_t row;
    found = 1'b0;
    row   = '0;
    // Prefer the row of the RMW that just cleared its hold, to hit the tightest spacing
    if (rmw_issue_cycle.size() > 0 && ($urandom_range(0, 3) == 0)) begin
      for (int i = 0; i < rmw_issue_cycle.size(); i++) begin
        if (d0 - rmw_issue_cycle[i] == LINE_HOLD && !row_held(rmw_issue_row[i], d0)) begin
          found = 1'b1;
          return rmw_issue_row[i];
        end
      end
    end
    for (int tries = 0; tries < 8; tries++) begin
      row = pool[$urandom_range(0, POOL_N-1)];
      if ((!need_init || model_init[row]) && !row_held(row, d0)) begin
        found = 1'b1;
        return row;
      end
    end
    return row;
  endfunction

  task automatic issue(int d0);
    int        choice;
    bit        found;
    row_t      row;
    data_op_e  op;
    data_cmd_t next;
    bit        fill_free;

    next = '0;
    next_valid = 1'b0;
    next_cmd = next;
    if (ann_next.valid && ann_next.hit) begin
      issue_wbuf_fill(d0, next);
      return;
    end
    if (ann_next.valid) cov_wfill_miss++;
    if (reserved_cycle.exists(d0) || (!force_access && $urandom_range(0, 9) == 0)) return;

    fill_free = (d0 - fill_space_cycle) >= BEATS;
    choice = $urandom_range(0, 99);
    if (choice < 25) op = DOP_READ;
    else if (choice < 60) op = DOP_RMW;
    else if (choice < 80) op = fill_free ? DOP_FILL : DOP_READ;
    else if (choice < 92) op = DOP_VICTIM;
    else op = DOP_SCRUB;

    row = pick_row(op != DOP_FILL, d0, found);
    if (!found && op != DOP_FILL && fill_free) begin
      op  = DOP_FILL;
      row = pick_row(1'b0, d0, found);
    end
    if (!found) return;

    next.op = op;
    next.line = line_of(row);
    next.set = row[ROW_W-1:WAY_W];
    next.way = row[WAY_W-1:0];
    row_last_op[row] = d0;

    unique case (op)
      // A DMA read sends its beats to one read buffer row and none to the response port
      DOP_READ: begin
        if ($urandom_range(0, 2) == 0) begin
          next.to_rbuf = rbuf_mask_t'(1) << $urandom_range(0, DMA_RBUF_N - 1);
          cov_dma_hit++;
        end else begin
          next.to_rsp   = 1'b1;
          next.rsp_slot = rsp_idx_t'($urandom());
        end
        expect_read(d0, row, next.to_rsp, next.rsp_slot, 1'b0, '0, op, next.to_rbuf);
      end

      DOP_VICTIM: begin
        next.to_wb = 1'b1;
        next.wb = wb_idx_t'($urandom());
        expect_read(d0, row, 1'b0, '0, 1'b1, next.wb, op, '0);
        cov_victim++;
      end

      DOP_FILL: begin
        next.mshr = mshr_idx_t'($urandom_range(0, MSHR_N - 1));
        next.to_rsp = 1'($urandom_range(0, 1));
        next.rsp_slot = rsp_idx_t'($urandom());
        if ($urandom_range(0, 1) == 0) next.to_rbuf = random_rows(4);
        if ($countones(next.to_rbuf) > 1) cov_fill_rbuf_multi++;
        // The table changes from this period on, in which the data array reads beat 0. The
        // previous fill read its last beat at least a cycle earlier.
        for (int k = 0; k < BEATS; k++) begin
          exp_beat_t beat;
          beat.valid = 1'b1;
          beat.slot = next.rsp_slot;
          beat.wb = '0;
          beat.data = random_data();
          for (int w = 0; w < WORDS_PER_BEAT; w++) begin
            beat.poison[w] = ($urandom_range(0, 15) == 0);
            if (beat.poison[w]) cov_fill_poison++;
          end
          beat.dont_care = beat.poison;
          fill_line_data[next.mshr][k]   <= beat.data;
          fill_line_poison[next.mshr][k] <= beat.poison;
          if (next.to_rsp) exp_rsp[(d0+1+k)*4+k] = beat;
          if (next.to_rbuf != '0) begin
            exp_rbuf[(d0+1+k)*4+k] = '{1'b1, next.to_rbuf, beat.data, beat.poison, beat.dont_care};
            if (|beat.poison) cov_fill_rbuf_poison++;
          end
          model_data[row][k]   = beat.data;
          model_poison[row][k] = beat.poison;
          for (int w = 0; w < WORDS_PER_BEAT; w++) model_flips[row][k][w] = 0;
        end
        if (next.to_rsp) cov_fill_rsp++;
        model_init[row]  = 1'b1;
        fill_issue_cycle = d0;
        fill_space_cycle = d0;
        fill_issue_mshr  = next.mshr;
      end

      DOP_RMW, DOP_SCRUB: begin
        if (op == DOP_RMW) begin
          next.req.two = 1'($urandom_range(0, 1));
          for (int p = 0; p < 2; p++) begin
            int mode;
            next.req.part[p].beat = beat_t'($urandom());
            if (p == 1) begin
              next.req.part[1].beat = next.req.part[0].beat + beat_t'($urandom_range(1, BEATS - 1));
            end
            next.req.part[p].data = random_data();
            mode = $urandom_range(0, 4);
            unique case (mode)
              0: next.req.part[p].be = '1;
              1:
              next.req.part[p].be = be_t'({WORD_BYTES{1'b1}}) <<
                  (WORD_BYTES * $urandom_range(0, 1));
              2: next.req.part[p].be = '0;
              default: next.req.part[p].be = be_t'($urandom());
            endcase
          end
          next.to_rsp   = ($urandom_range(0, 3) == 0);
          next.rsp_slot = rsp_idx_t'($urandom());
          if (next.to_rsp) cov_rmw_to_rsp++;
          // A partial DMA_WR takes its bytes from its write buffer slot, read in D0+2+k. The
          // request's parts stay random and must be ignored.
          if ($urandom_range(0, 2) == 0) begin
            bit        found;
            wbuf_idx_t slot;
            slot = pick_wbuf_slot(d0 - 1, found);
            if (found) begin
              next.to_rsp = 1'b0;
              next.from_wbuf = '{valid: 1'b1, slot: slot};
              for (int k = 0; k < BEATS; k++) begin
                wbuf_row[slot][k] = random_data();
                for (int w = 0; w < WORDS_PER_BEAT; w++) begin
                  unique case ($urandom_range(
                      0, 4
                  ))
                    0: wbuf_mask[slot][k][w*WORD_BYTES+:WORD_BYTES] = '1;
                    1: wbuf_mask[slot][k][w*WORD_BYTES+:WORD_BYTES] = '0;
                    default: wbuf_mask[slot][k][w*WORD_BYTES+:WORD_BYTES] = WORD_BYTES'($urandom());
                  endcase
                end
                exp_wbuf_rd[(d0+2+k)*4+k] = int'(slot);
              end
              wbuf_busy_until[slot] = d0 + 2 + BEATS - 1;
              if (dma_rmw_last_cycle == d0 - 1) cov_dma_rmw_back_to_back++;
              dma_rmw_last_cycle = d0;
              cov_dma_rmw++;
            end
          end
        end else begin
          cov_scrub++;
        end
        expect_read(d0, row, next.to_rsp, next.rsp_slot, 1'b0, '0, op, '0);

        // Merge into the model
        for (int k = 0; k < BEATS; k++) begin
          be_t be;
          be = '0;
          if (next.from_wbuf.valid) begin
            be = wbuf_mask[next.from_wbuf.slot][k];
            for (int b = 0; b < BE_W; b++) begin
              if (be[b]) model_data[row][k][8*b+:8] = wbuf_row[next.from_wbuf.slot][k][8*b+:8];
            end
          end
          for (int p = 0; p < 2 && !next.from_wbuf.valid; p++) begin
            if (op == DOP_RMW && (p == 0 || next.req.two) && next.req.part[p].beat == beat_t'(k)) begin
              for (int b = 0; b < BE_W; b++) begin
                if (next.req.part[p].be[b]) begin
                  be[b] = 1'b1;
                  model_data[row][k][8*b+:8] = next.req.part[p].data[8*b+:8];
                end
              end
            end
          end
          for (int w = 0; w < WORDS_PER_BEAT; w++) begin
            bit full;
            bit bad;
            full = &be[w*WORD_BYTES+:WORD_BYTES];
            bad  = word_uncorrectable(row, k, w);
            if (bad && |be[w*WORD_BYTES+:WORD_BYTES]) begin
              if (full) cov_double_full++;
              else cov_double_partial++;
              if (next.from_wbuf.valid && full) cov_dma_rmw_full_poison++;
              if (next.from_wbuf.valid && !full) cov_dma_rmw_partial_poison++;
            end
            if (!bad && model_flips[row][k][w] == 1) cov_single_merged++;
            model_poison[row][k][w] = bad && !full;
            model_flips[row][k][w]  = 0;
          end
        end

        if (rmw_issue_cycle.size() > 0 && rmw_issue_cycle[$] == d0 - 1) cov_rmw_back_to_back++;
        if (row_last_rmw[row] == d0 - LINE_HOLD) cov_rmw_same_row_hold++;
        row_last_rmw[row] = d0;
        rmw_issue_cycle.push_back(d0);
        rmw_issue_row.push_back(row);
        reserved_cycle[d0+RMW_WAVE_GAP] = 1;
      end

      default: begin
      end
    endcase

    next_valid = 1'b1;
    next_cmd   = next;
  endtask

  // ---------------------------------------------------------------------
  // Error injection into the RAM macros
  // ---------------------------------------------------------------------
  logic inject_go;
  int inject_bank;
  int inject_row;
  int inject_bit[2];
  int inject_count;

  for (genvar k = 0; k < BEATS; k++) begin : g_inject_bank
    for (genvar r = 0; r < MACRO_ROW_N; r++) begin : g_inject_row
      for (genvar c = 0; c < MACRO_COL_N; c++) begin : g_inject_col
        always @(negedge clk) begin
          if (inject_go && inject_bank == k && inject_row / MACRO_ROWS == r) begin
            for (int i = 0; i < inject_count; i++) begin
              if (inject_bit[i] / MACRO_WIDTH == c) begin
                dut.g_bank[k].u_ram.g_macro.g_row[r].g_col[c].u_macro.mem[inject_row % MACRO_ROWS][inject_bit[i] % MACRO_WIDTH] ^= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  task automatic maybe_inject(int now);
    row_t row;
    int   beat;
    int   word;
    int   first;
    int   second;
    inject_go = 1'b0;
    if ($urandom_range(0, 7) != 0) return;
    row = pool[$urandom_range(0, POOL_N-1)];
    // Rows with an operation in flight are left alone, so the model sees one order of events
    if (!model_init[row] || now - row_last_op[row] <= LAST_STAGE + 2) return;
    beat = $urandom_range(0, BEATS - 1);
    word = $urandom_range(0, WORDS_PER_BEAT - 1);
    if (model_poison[row][beat][word] || model_flips[row][beat][word] >= 2) return;

    first = $urandom_range(0, CODE_W - 1);
    if (model_flips[row][beat][word] == 1) begin
      while (first == model_flip_bit[row][beat][word]) first = $urandom_range(0, CODE_W - 1);
      inject_count = 1;
      model_flips[row][beat][word] = 2;
    end else if ($urandom_range(0, 2) == 0) begin
      second = $urandom_range(0, CODE_W - 1);
      while (second == first) second = $urandom_range(0, CODE_W - 1);
      inject_bit[1] = word * CODE_W + second;
      inject_count = 2;
      model_flips[row][beat][word] = 2;
    end else begin
      inject_count = 1;
      model_flips[row][beat][word] = 1;
      model_flip_bit[row][beat][word] = first;
    end
    inject_bit[0] = word * CODE_W + first;
    inject_bank = beat;
    inject_row = int'(row);
    inject_go = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Checks, cycle by cycle
  // ---------------------------------------------------------------------
  task automatic check_beat(string port, int k, logic valid, int tag, data_t data, poison_t poison,
                            exp_beat_t expected, bit tag_is_wb);
    if (valid !== expected.valid) begin
      $error("cycle %0d %s port %0d: valid %b, expected %b", cycle, port, k, valid, expected.valid);
      errors++;
      return;
    end
    if (!valid) return;
    if (tag != (tag_is_wb ? int'(expected.wb) : int'(expected.slot))) begin
      $error("cycle %0d %s port %0d: tag %0d, expected %0d", cycle, port, k, tag,
             tag_is_wb ? expected.wb : expected.slot);
      errors++;
    end
    if (poison !== expected.poison) begin
      $error("cycle %0d %s port %0d: poison %b, expected %b", cycle, port, k, poison,
             expected.poison);
      errors++;
    end
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      if (!expected.dont_care[w] && data[w*WORD_W+:WORD_W] !== expected.data[w*WORD_W+:WORD_W]) begin
        $error("cycle %0d %s port %0d word %0d: data %h, expected %h", cycle, port, k, w,
               data[w*WORD_W+:WORD_W], expected.data[w*WORD_W+:WORD_W]);
        errors++;
      end
    end
  endtask

  task automatic check_event(string kind, logic [ECC_EVENT_W-1:0] count, addr_t addr,
                             logic [ECC_W-1:0] synd, ref exp_event_t candidates[int],
                             input bit corrected);
    exp_event_t expected;
    int found;
    int bank_cycle;
    expected = '0;
    found = 0;
    bank_cycle = cycle - EVENT_DELAY;
    for (int i = 0; i < BEATS * WORDS_PER_BEAT; i++) begin
      if (candidates.exists(bank_cycle * 8 + i)) begin
        if (found == 0) expected = candidates[bank_cycle*8+i];
        found++;
        candidates.delete(bank_cycle * 8 + i);
      end
    end
    if (found > 1) cov_two_events++;
    if (count !== ECC_EVENT_W'(found)) begin
      $error("cycle %0d %s events: %0d, expected %0d", cycle, kind, count, found);
      errors++;
      return;
    end
    if (found == 0) return;
    if (addr !== expected.addr) begin
      $error("cycle %0d %s event: location %h, expected %h", cycle, kind, addr, expected.addr);
      errors++;
    end
    // A single error has an odd syndrome, a double error a nonzero even one
    if (synd == '0 || (^synd) != corrected) begin
      $error("cycle %0d %s event: syndrome %h", cycle, kind, synd);
      errors++;
    end
  endtask

  task automatic check_scrub();
    bit expected;
    expected = exp_scrub.exists(cycle);
    if (scrub_valid !== expected) begin
      $error("cycle %0d: scrub request %b, expected %b", cycle, scrub_valid, expected);
      errors++;
    end else if (expected && scrub_line !== exp_scrub[cycle]) begin
      $error("cycle %0d: scrub of line %h, expected %h", cycle, scrub_line, exp_scrub[cycle]);
      errors++;
    end
    if (scrub_valid) cov_scrub_request++;
    if (expected) exp_scrub.delete(cycle);
  endtask

  task automatic check_wpass();
    int expected_n;
    int seen_n;
    expected_n = 0;
    seen_n = 0;
    // The list also holds the RMW chosen for the next period, a negative age
    while (rmw_issue_cycle.size() > 0 && cycle - rmw_issue_cycle[0] > int'(LAST_STAGE)) begin
      void'(rmw_issue_cycle.pop_front());
      void'(rmw_issue_row.pop_front());
    end
    for (int p = 0; p < WPASS_N; p++) seen_n += wpass_valid[p];
    for (int i = 0; i < rmw_issue_cycle.size(); i++) begin
      bit match;
      if (rmw_issue_cycle[i] > cycle) continue;
      expected_n++;
      match = 1'b0;
      for (int p = 0; p < WPASS_N; p++) begin
        if (wpass_valid[p] && {wpass_set[p], wpass_way[p]} == rmw_issue_row[i]) match = 1'b1;
      end
      if (!match) begin
        $error("cycle %0d: write pass of row %h (entered %0d) missing", cycle, rmw_issue_row[i],
               rmw_issue_cycle[i]);
        errors++;
      end
      if (cycle - rmw_issue_cycle[i] == LAST_STAGE) begin
        if (!wpass_done_valid || wpass_done_set != rmw_issue_row[i][ROW_W-1:WAY_W]) begin
          $error("cycle %0d: write pass done of row %h missing", cycle, rmw_issue_row[i]);
          errors++;
        end
      end
    end
    if (seen_n != expected_n) begin
      $error("cycle %0d: %0d write passes listed, expected %0d", cycle, seen_n, expected_n);
      errors++;
    end
    if (wpass_done_valid && (rmw_issue_cycle.size() == 0 || cycle - rmw_issue_cycle[0] != LAST_STAGE)) begin
      $error("cycle %0d: unexpected write pass done", cycle);
      errors++;
    end
    if (expected_n > cov_wpass_max) cov_wpass_max = expected_n;
  endtask

  task automatic check_rbuf(int k);
    exp_rbuf_t expected;
    expected = '0;
    if (exp_rbuf.exists(cycle * 4 + k)) begin
      expected = exp_rbuf[cycle*4+k];
      exp_rbuf.delete(cycle * 4 + k);
    end
    if (rbuf_we[k] !== expected.valid) begin
      $error("cycle %0d rbuf port %0d: write %b, expected %b", cycle, k, rbuf_we[k],
             expected.valid);
      errors++;
      return;
    end
    if (!expected.valid) return;
    if (rbuf_rows[k] !== expected.rows) begin
      $error("cycle %0d rbuf port %0d: rows %h, expected %h", cycle, k, rbuf_rows[k],
             expected.rows);
      errors++;
    end
    if (rbuf_poison[k] !== expected.poison) begin
      $error("cycle %0d rbuf port %0d: poison %b, expected %b", cycle, k, rbuf_poison[k],
             expected.poison);
      errors++;
    end
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      if (!expected.dont_care[w] &&
          rbuf_data[k][w*WORD_W+:WORD_W] !== expected.data[w*WORD_W+:WORD_W]) begin
        $error("cycle %0d rbuf port %0d word %0d: data %h, expected %h", cycle, k, w,
               rbuf_data[k][w*WORD_W+:WORD_W], expected.data[w*WORD_W+:WORD_W]);
        errors++;
      end
    end
  endtask

  // Each bank of the write buffer is read exactly in the cycles the model expects
  task automatic check_wbuf_reads();
    for (int k = 0; k < BEATS; k++) begin
      bit expected;
      expected = exp_wbuf_rd.exists(cycle * 4 + k);
      if (wbuf_re[k] !== expected) begin
        $error("cycle %0d: write buffer bank %0d read %b, expected %b", cycle, k, wbuf_re[k],
               expected);
        errors++;
      end else if (expected && int'(wbuf_slot[k]) != exp_wbuf_rd[cycle*4+k]) begin
        $error("cycle %0d: write buffer bank %0d read slot %0d, expected %0d", cycle, k,
               wbuf_slot[k], exp_wbuf_rd[cycle*4+k]);
        errors++;
      end
      if (expected) exp_wbuf_rd.delete(cycle * 4 + k);
    end
  endtask

  // Beat k of a fill is read in the period before the fill reaches bank k
  task automatic check_fill_port();
    int age;
    age = cycle - fill_issue_cycle + 1;
    if (age >= 0 && age < BEATS) begin
      if (fill_rd_idx != fill_issue_mshr || fill_rd_beat != beat_t'(age)) begin
        $error("cycle %0d: fill read of %0d beat %0d, expected %0d beat %0d", cycle, fill_rd_idx,
               fill_rd_beat, fill_issue_mshr, age);
        errors++;
      end
    end
  endtask

  task automatic check_cycle();
    for (int k = 0; k < BEATS; k++) begin
      exp_beat_t expected;
      expected = '0;
      if (exp_rsp.exists(cycle * 4 + k)) begin
        expected = exp_rsp[cycle*4+k];
        exp_rsp.delete(cycle * 4 + k);
      end
      check_beat("rsp", k, beat_valid[k], int'(beat_slot[k]), beat_data[k], beat_poison[k],
                 expected, 1'b0);
      expected = '0;
      if (exp_wb.exists(cycle * 4 + k)) begin
        expected = exp_wb[cycle*4+k];
        exp_wb.delete(cycle * 4 + k);
      end
      check_beat("wb", k, wb_valid[k], int'(wb_idx[k]), wb_data[k], wb_poison[k], expected, 1'b1);
      check_rbuf(k);
      if (beat_valid[k] && |beat_poison[k]) cov_uncorrectable++;
    end
    check_event("corrected", ecc_corr_count, ecc_corr_addr, ecc_corr_synd, exp_corr_candidate,
                1'b1);
    check_event("uncorrectable", ecc_uncorr_count, ecc_uncorr_addr, ecc_uncorr_synd,
                exp_uncorr_candidate, 1'b0);
    if (ecc_corr_count != 0) cov_corrected++;
    check_scrub();
    check_wpass();
    check_fill_port();
    check_wbuf_reads();
  endtask

  // ---------------------------------------------------------------------
  // Reset, pool and run
  // ---------------------------------------------------------------------
  task automatic forget_state();
    exp_rsp.delete();
    exp_wb.delete();
    exp_rbuf.delete();
    exp_wbuf_rd.delete();
    ann_next = '0;
    ann_new = '0;
    fill_space_cycle = -1000;
    wfill_last_cycle = -1000;
    dma_rmw_last_cycle = -1000;
    wfill_run = 0;
    for (int i = 0; i < DMA_WBUF_N; i++) wbuf_busy_until[i] = -1000;
    exp_corr_candidate.delete();
    exp_uncorr_candidate.delete();
    exp_scrub.delete();
    rmw_issue_cycle.delete();
    rmw_issue_row.delete();
    reserved_cycle.delete();
    fill_issue_cycle = -1000;
    for (int r = 0; r < ROWS; r++) begin
      model_init[r]   = 1'b0;
      row_last_op[r]  = -1000;
      row_last_rmw[r] = -1000;
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    force_access = 1'b0;
    inject_go = 1'b0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    next_valid = 1'b0;
    next_cmd = '0;
    fill_next_valid = 1'b0;
    fill_next_mshr = '0;
    wbuf_rd_p1 = '0;
    wbuf_rd_p2 = '0;
    for (int i = 0; i < DMA_WBUF_N; i++) begin
      for (int k = 0; k < BEATS; k++) begin
        wbuf_row[i][k]  = '0;
        wbuf_mask[i][k] = '0;
      end
    end
    for (int i = 0; i < MSHR_N; i++) begin
      for (int k = 0; k < BEATS; k++) begin
        fill_line_data[i][k]   = '0;
        fill_line_poison[i][k] = '0;
      end
    end

    // Rows in both macro halves, with several ways of a set
    for (int i = 0; i < POOL_N; i++) begin
      set_t set;
      way_t way;
      unique case (i % 6)
        0: set = '0;
        1: set = set_t'(1);
        2: set = set_t'(SETS / 2 - 1);
        3: set = set_t'(SETS / 2);
        4: set = set_t'(SETS - 1);
        default: set = set_t'($urandom());
      endcase
      way = (i < 12) ? way_t'(i / 6) : way_t'($urandom());
      pool[i] = row_of(set, way);
    end
    forget_state();

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Period `cycle` is the one after the latest edge: check the period that just ended, then
    // drive the next one
    while (cycle < CYCLES) begin
      @(posedge clk);
      inject_go = 1'b0;
      check_cycle();
      cycle++;
      if (cycle == RESET_AT) begin
        rst_n <= 1'b0;
      end else if (cycle == RESET_AT + 1) begin
        forget_state();
      end else if (cycle == RESET_AT + 3) begin
        rst_n <= 1'b1;
      end
      // The command chosen in the previous period enters D0, then the next one is chosen
      cmd_valid <= next_valid;
      cmd <= next_cmd;
      next_valid = 1'b0;
      next_cmd   = '0;
      if (cycle < RESET_AT || cycle >= RESET_AT + 3) begin
        maybe_inject(cycle);
      end
      // The write announced last period for cycle + 1 is in P2 now
      ann_next = ann_new;
      ann_new  = '0;
      if (cycle + 1 < RESET_AT || cycle + 1 >= RESET_AT + 3) begin
        force_access = (cycle + 1 == RESET_AT + 3);
        issue(cycle + 1);
      end
      if (cycle + 2 < RESET_AT - 1 || cycle >= RESET_AT + 3) begin
        announce(cycle + 2);
      end
      fill_next_valid <= next_valid && next_cmd.op == DOP_FILL && !next_cmd.from_wbuf.valid;
      fill_next_mshr <= next_cmd.mshr;
      wbuf_rd_p2 <= '{valid: ann_next.valid, slot: ann_next.slot};
      wbuf_rd_p1 <= '{valid: ann_new.valid, slot: ann_new.slot};
    end

    // Every case the test is for must have happened
    require(cov_corrected > 0, "no corrected read");
    require(cov_uncorrectable > 0, "no uncorrectable read");
    require(cov_double_partial > 0, "no partial write into a poisoned word");
    require(cov_double_full > 0, "no full write over a poisoned word");
    require(cov_single_merged > 0, "no merge into a corrected word");
    require(cov_fill_poison > 0, "no poisoned fill word");
    require(cov_fill_rsp > 0, "no fill to a response slot");
    require(cov_victim > 0, "no victim");
    require(cov_scrub > 0, "no scrub");
    require(cov_rmw_same_row_hold > 0, "no RMW at the hold distance");
    require(cov_rmw_back_to_back > 0, "no back-to-back RMWs");
    require(cov_rmw_to_rsp > 0, "no RMW to a response slot");
    require(cov_wpass_max >= BEATS, "the write pass list never held one pass per bank");
    require(cov_two_events > 0, "never two ECC events of a kind in one cycle");
    require(cov_scrub_request > 0, "no read asked for a scrub");
    require(cov_scrub_silent > 0, "no write, scrub or victim read a corrected word");
    require(cov_dma_hit > 0, "no DMA read hit");
    require(cov_dma_hit_poison > 0, "no poisoned word to the read buffer");
    require(cov_dma_scrub > 0, "no DMA read asked for a scrub");
    require(cov_fill_rbuf_multi > 0, "no fill into several read buffer rows");
    require(cov_fill_rbuf_poison > 0, "no poisoned fill word to the read buffer");
    require(cov_wfill_back_to_back > 0, "no back-to-back whole-line writes");
    require(cov_wfill_run3 > 0, "never three whole-line writes in a row");
    require(cov_wfill_dest > 0, "no install with readers");
    require(cov_wfill_miss > 0, "no announced whole-line write that missed");
    require(cov_dma_rmw_partial_poison > 0, "no partial DMA write into a poisoned word");
    require(cov_dma_rmw_full_poison > 0, "no DMA write over a whole poisoned word");
    require(cov_dma_rmw_back_to_back > 0, "no back-to-back merged DMA writes");

    $display("corrected %0d, uncorrectable beats %0d, poisoned partial %0d, poisoned full %0d",
             cov_corrected, cov_uncorrectable, cov_double_partial, cov_double_full);
    $display("corrected merged %0d, back-to-back RMW %0d, RMW at hold %0d, passes at most %0d",
             cov_single_merged, cov_rmw_back_to_back, cov_rmw_same_row_hold, cov_wpass_max);
    $display(
        "DMA hits %0d (scrubs %0d), line writes %0d (back to back %0d, installs %0d, misses %0d)",
        cov_dma_hit, cov_dma_scrub, cov_wfill, cov_wfill_back_to_back, cov_wfill_dest,
        cov_wfill_miss);
    $display("merged DMA writes %0d, into poison partial %0d full %0d, back to back %0d",
             cov_dma_rmw, cov_dma_rmw_partial_poison, cov_dma_rmw_full_poison,
             cov_dma_rmw_back_to_back);
    if (errors == 0) begin
      $display("TEST PASSED tb_fel_data");
    end else begin
      $display("TEST FAILED tb_fel_data (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
