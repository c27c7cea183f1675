// Burst check of a DMA AR or AW in its handshake cycle
module fel_dma_check
  import fel_pkg::*;
(
    input  slice_t                i_slice_id,
    input  slice_t                i_addr_slice,
    input  logic   [OFFSET_W-1:0] i_offset,
    input  logic   [         7:0] i_len,
    input  logic   [         2:0] i_size,
    input  logic   [         1:0] i_burst,
    output logic                  o_refused,
    output logic                  o_slverr
);

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [2:0] SIZE_MAX = 3'd4;
  // N*S of the widest size field, 256 beats of 128 bytes
  localparam int unsigned SPAN_W = 16;
  localparam logic [SPAN_W-1:0] LINE_SPAN = SPAN_W'(LINE_BYTES);

  logic                decerr;
  logic                size_bad;
  logic [  SPAN_W-1:0] span;
  logic [OFFSET_W-1:0] size_low;
  logic [OFFSET_W-1:0] start_aligned;
  logic [  SPAN_W-1:0] incr_end;
  logic                incr_bad;
  logic                wrap_len_ok;
  logic                wrap_bad;
  logic                shape_bad;

  // Span and alignment
  always_comb begin
    span          = (SPAN_W'(i_len) + SPAN_W'(1'b1)) << i_size;
    size_low      = OFFSET_W'((8'd1 << i_size) - 8'd1);
    start_aligned = i_offset & ~size_low;
    incr_end      = SPAN_W'(start_aligned) + span;
  end

  // Refusal causes
  always_comb begin
    decerr      = i_addr_slice != i_slice_id;
    size_bad    = i_size > SIZE_MAX;
    incr_bad    = incr_end > LINE_SPAN;
    wrap_len_ok = i_len == 8'd1 || i_len == 8'd3 || i_len == 8'd7 || i_len == 8'd15;
    wrap_bad    = !wrap_len_ok || (i_offset & size_low) != '0 || span > LINE_SPAN;

    case (i_burst)
      BURST_FIXED: shape_bad = 1'b0;
      BURST_INCR:  shape_bad = incr_bad;
      BURST_WRAP:  shape_bad = wrap_bad;
      default:     shape_bad = 1'b1;
    endcase

    o_refused = decerr || size_bad || shape_bad;
    o_slverr  = !decerr;
  end

endmodule
