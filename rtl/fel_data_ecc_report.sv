// ECC events and scrub requests of the data array
//
// The corrected and uncorrectable flags and the syndromes of each bank are registered in the cycle
// after its decode, and the next cycle counts the flags of all four banks and picks the lowest
// bank and word of each kind for the ECC log, naming the word by its byte address. A plain read
// collects its corrections over the four banks and asks for one scrub of its line after the last
// bank, so at most one request leaves per cycle.
module fel_data_ecc_report
  import fel_pkg::*;
  import fel_secded_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decode of bank k in D0+1+k, for every read and for the reads whose errors are reported
    input logic    [BEATS-1:0]                     i_bank_read,
    input logic    [BEATS-1:0]                     i_bank_report,
    input poison_t [BEATS-1:0]                     i_bank_corr,
    input poison_t [BEATS-1:0]                     i_bank_uncorr,
    input check_t  [BEATS-1:0][WORDS_PER_BEAT-1:0] i_bank_synd,

    // Operation in D0+2+k, whose flags of bank k are counted. The valid and report bits serve
    // the checks.
    input logic  [BEATS-1:0] i_stage_valid,
    input logic  [BEATS-1:0] i_stage_report,
    input logic  [BEATS-1:0] i_stage_scrub,
    input line_t [BEATS-1:0] i_stage_line,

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

  localparam int unsigned WORD_IDX_W = (WORDS_PER_BEAT > 1) ? $clog2(WORDS_PER_BEAT) : 1;
  localparam int unsigned BYTE_IDX_W = $clog2(WORD_W / 8);

  if (BEAT_W + WORD_IDX_W + BYTE_IDX_W != OFFSET_W) begin : g_bad_offset
    $error("fel_data_ecc_report: beat, word and byte do not make up the line offset");
  end

  // Address of a word without its byte bits, which are zero
  typedef logic [ADDR_W-1:BYTE_IDX_W] word_addr_t;

  function automatic word_addr_t word_addr(line_t line, beat_t beat, logic [WORD_IDX_W-1:0] word);
    return {line, beat, word};
  endfunction

  // Decode flags
  // The bank cycle already holds the RAM read and the SECDED decode, so the flags are registered
  // before they are counted or selected.
  poison_t [BEATS-1:0]                     corr_r;
  poison_t [BEATS-1:0]                     uncorr_r;
  check_t  [BEATS-1:0][WORDS_PER_BEAT-1:0] synd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_r   <= '0;
      uncorr_r <= '0;
    end else begin
      for (int unsigned k = 0; k < BEATS; k++) begin
        corr_r[k]   <= i_bank_report[k] ? i_bank_corr[k] : '0;
        uncorr_r[k] <= i_bank_report[k] ? i_bank_uncorr[k] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned k = 0; k < BEATS; k++) begin
      if (i_bank_read[k]) begin
        synd_r[k] <= i_bank_synd[k];
      end
    end
  end

  // Counts and the lowest bank and word of each kind
  logic       [ECC_EVENT_W-1:0] corr_count;
  logic       [ECC_EVENT_W-1:0] uncorr_count;
  word_addr_t                   corr_addr;
  word_addr_t                   uncorr_addr;
  check_t                       corr_synd;
  check_t                       uncorr_synd;

  always_comb begin
    corr_count   = '0;
    uncorr_count = '0;
    corr_addr    = '0;
    uncorr_addr  = '0;
    corr_synd    = '0;
    uncorr_synd  = '0;
    for (int k = BEATS - 1; k >= 0; k--) begin
      for (int w = WORDS_PER_BEAT - 1; w >= 0; w--) begin
        corr_count   = corr_count + ECC_EVENT_W'(corr_r[k][w]);
        uncorr_count = uncorr_count + ECC_EVENT_W'(uncorr_r[k][w]);
        if (corr_r[k][w]) begin
          corr_addr = word_addr(i_stage_line[k], beat_t'(k), w[WORD_IDX_W-1:0]);
          corr_synd = synd_r[k][w];
        end
        if (uncorr_r[k][w]) begin
          uncorr_addr = word_addr(i_stage_line[k], beat_t'(k), w[WORD_IDX_W-1:0]);
          uncorr_synd = synd_r[k][w];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_corr_count   <= '0;
      o_ecc_uncorr_count <= '0;
    end else begin
      o_ecc_corr_count   <= corr_count;
      o_ecc_uncorr_count <= uncorr_count;
    end
  end

  // The log names a word, so the byte bits of its address are zero and not registered
  word_addr_t ecc_corr_word_r;
  word_addr_t ecc_uncorr_word_r;

  always_ff @(posedge i_clk) begin
    if (corr_r != '0) begin
      ecc_corr_word_r <= corr_addr;
      o_ecc_corr_synd <= corr_synd;
    end
    if (uncorr_r != '0) begin
      ecc_uncorr_word_r <= uncorr_addr;
      o_ecc_uncorr_synd <= uncorr_synd;
    end
  end

  assign o_ecc_corr_addr   = {ecc_corr_word_r, BYTE_IDX_W'(0)};
  assign o_ecc_uncorr_addr = {ecc_uncorr_word_r, BYTE_IDX_W'(0)};

  // Scrub requests
  logic [BEATS-1:0] scrub_seen;
  logic [BEATS-1:1] scrub_seen_r;

  always_comb begin
    for (int unsigned k = 0; k < BEATS; k++) begin
      scrub_seen[k] = (corr_r[k] != '0) && i_stage_scrub[k];
      if (k > 0) begin
        scrub_seen[k] = scrub_seen[k] || scrub_seen_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_seen_r  <= '0;
      o_scrub_valid <= 1'b0;
    end else begin
      scrub_seen_r  <= scrub_seen[BEATS-2:0];
      o_scrub_valid <= scrub_seen[BEATS-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (scrub_seen[BEATS-1]) begin
      o_scrub_line <= i_stage_line[BEATS-1];
    end
  end

`ifndef SYNTHESIS
  // Scrubs and victims never queue a scrub
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scrub_seen[BEATS-1] |-> i_stage_valid[BEATS-1] && i_stage_scrub[BEATS-1]);

  // Event flags only in the stage of a reading operation
  for (genvar k = 0; k < BEATS; k++) begin : g_event_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (corr_r[k] != '0 || uncorr_r[k] != '0) |-> i_stage_valid[k] && i_stage_report[k]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (corr_r[k] & uncorr_r[k]) == '0);
  end
`endif

endmodule
