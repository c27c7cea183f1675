// ECC error log of the register block. We register the decoder's events once, count corrected
// words, uncorrectable words and dropped scrubs, keep the address and syndrome of the last
// corrected word, and hold the first uncorrectable one until a clear. An event in the cycle of a
// clear is logged after it.
module fel_ecc_log
  import fel_pkg::*;
#(
    parameter int unsigned WORD_ADDR_LSB = 3,
    parameter int unsigned WORD_ADDR_W   = ADDR_W - WORD_ADDR_LSB
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic  [ECC_EVENT_W-1:0] i_corr_count,
    input addr_t                   i_corr_addr,
    input logic  [      ECC_W-1:0] i_corr_synd,
    input logic  [ECC_EVENT_W-1:0] i_uncorr_count,
    input addr_t                   i_uncorr_addr,
    input logic  [      ECC_W-1:0] i_uncorr_synd,
    input logic                    i_scrub_drop,

    output logic                   o_corr_event,
    output logic                   o_uncorr_event,
    output logic [ APB_DATA_W-1:0] o_corr_count,
    output logic [WORD_ADDR_W-1:0] o_corr_addr,
    output logic [      ECC_W-1:0] o_corr_synd,
    output logic [ APB_DATA_W-1:0] o_uncorr_count,
    output logic [WORD_ADDR_W-1:0] o_uncorr_addr,
    output logic [      ECC_W-1:0] o_uncorr_synd,
    output logic                   o_uncorr_overflow,
    output logic [ APB_DATA_W-1:0] o_scrub_drop_count
);

  logic [ECC_EVENT_W-1:0] ecc_corr_event_count_r;
  logic [WORD_ADDR_W-1:0] ecc_corr_event_addr_r;
  logic [      ECC_W-1:0] ecc_corr_event_synd_r;
  logic [ECC_EVENT_W-1:0] ecc_uncorr_event_count_r;
  logic [WORD_ADDR_W-1:0] ecc_uncorr_event_addr_r;
  logic [      ECC_W-1:0] ecc_uncorr_event_synd_r;
  logic                   scrub_drop_r;
  logic                   ecc_corr_valid;
  logic                   ecc_uncorr_valid;

  logic [WORD_ADDR_W-1:0] ecc_corr_addr_r;
  logic [      ECC_W-1:0] ecc_corr_synd_r;
  logic [WORD_ADDR_W-1:0] ecc_uncorr_addr_r;
  logic [      ECC_W-1:0] ecc_uncorr_synd_r;
  logic                   ecc_uncorr_armed_r;
  logic                   ecc_uncorr_overflow_r;

  // Event capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corr_event_count_r <= '0;
      ecc_uncorr_event_count_r <= '0;
      scrub_drop_r <= 1'b0;
    end else begin
      ecc_corr_event_count_r <= i_corr_count;
      ecc_uncorr_event_count_r <= i_uncorr_count;
      scrub_drop_r <= i_scrub_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_corr_count != '0) begin
      ecc_corr_event_addr_r <= i_corr_addr[ADDR_W-1:WORD_ADDR_LSB];
      ecc_corr_event_synd_r <= i_corr_synd;
    end
    if (i_uncorr_count != '0) begin
      ecc_uncorr_event_addr_r <= i_uncorr_addr[ADDR_W-1:WORD_ADDR_LSB];
      ecc_uncorr_event_synd_r <= i_uncorr_synd;
    end
  end

  assign ecc_corr_valid = ecc_corr_event_count_r != '0;
  assign ecc_uncorr_valid = ecc_uncorr_event_count_r != '0;
  assign o_corr_event = ecc_corr_valid;
  assign o_uncorr_event = ecc_uncorr_valid;

  // The uncorrectable address and syndrome keep the first event, and any later one, or a second
  // in the same cycle, only sets the overflow flag.
  logic ecc_uncorr_armed_base;
  logic ecc_uncorr_overflow_base;
  logic ecc_uncorr_capture;
  logic ecc_uncorr_spill;

  assign ecc_uncorr_armed_base = i_clear | ecc_uncorr_armed_r;
  assign ecc_uncorr_overflow_base = !i_clear && ecc_uncorr_overflow_r;
  assign ecc_uncorr_capture = ecc_uncorr_valid && ecc_uncorr_armed_base;
  assign ecc_uncorr_spill = ecc_uncorr_valid &&
      (!ecc_uncorr_armed_base || ecc_uncorr_event_count_r[ECC_EVENT_W-1:1] != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corr_addr_r <= '0;
      ecc_corr_synd_r <= '0;
      ecc_uncorr_addr_r <= '0;
      ecc_uncorr_synd_r <= '0;
      ecc_uncorr_armed_r <= 1'b1;
      ecc_uncorr_overflow_r <= 1'b0;
    end else begin
      if (ecc_corr_valid) begin
        ecc_corr_addr_r <= ecc_corr_event_addr_r;
        ecc_corr_synd_r <= ecc_corr_event_synd_r;
      end else if (i_clear) begin
        ecc_corr_addr_r <= '0;
        ecc_corr_synd_r <= '0;
      end

      if (ecc_uncorr_capture) begin
        ecc_uncorr_addr_r  <= ecc_uncorr_event_addr_r;
        ecc_uncorr_synd_r  <= ecc_uncorr_event_synd_r;
        ecc_uncorr_armed_r <= 1'b0;
      end else if (i_clear) begin
        ecc_uncorr_addr_r  <= '0;
        ecc_uncorr_synd_r  <= '0;
        ecc_uncorr_armed_r <= 1'b1;
      end
      ecc_uncorr_overflow_r <= ecc_uncorr_overflow_base || ecc_uncorr_spill;
    end
  end

  assign o_corr_addr = ecc_corr_addr_r;
  assign o_corr_synd = ecc_corr_synd_r;
  assign o_uncorr_addr = ecc_uncorr_addr_r;
  assign o_uncorr_synd = ecc_uncorr_synd_r;
  assign o_uncorr_overflow = ecc_uncorr_overflow_r;

  // Counters
  fel_sat_counter #(
      .WIDTH(APB_DATA_W),
      .INC_W(ECC_EVENT_W)
  ) u_ecc_corr_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_increment(ecc_corr_event_count_r),
      .o_count    (o_corr_count)
  );

  fel_sat_counter #(
      .WIDTH(APB_DATA_W),
      .INC_W(ECC_EVENT_W)
  ) u_ecc_uncorr_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_increment(ecc_uncorr_event_count_r),
      .o_count    (o_uncorr_count)
  );

  fel_sat_counter #(
      .WIDTH(APB_DATA_W),
      .INC_W(1)
  ) u_ecc_scrub_drop_count (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_clear),
      .i_increment(scrub_drop_r),
      .o_count    (o_scrub_drop_count)
  );

`ifndef SYNTHESIS
  // Logged addresses are known
  property p_ecc_addr_known;
    @(posedge i_clk) disable iff (!i_rst_n) (i_corr_count != '0 |-> !$isunknown(
        i_corr_addr
    )) and(i_uncorr_count != '0 |-> !$isunknown(
        i_uncorr_addr
    ));
  endproperty
  a_ecc_addr_known :
  assert property (p_ecc_addr_known)
  else $error("ECC event with an unknown address");

  // The overflow flag needs a held first error
  property p_overflow_held;
    @(posedge i_clk) disable iff (!i_rst_n) ecc_uncorr_overflow_r |-> !ecc_uncorr_armed_r;
  endproperty
  a_overflow_held :
  assert property (p_overflow_held)
  else $error("ECC_UNCORR_OVERFLOW set with no first error held");
`endif

endmodule
