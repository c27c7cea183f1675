// Tag and directory arrays with the P1 lookup of the pipeline.
// Rows are read in P0 and written one way at a time in P3. In P1 we bypass the
// write of the current cycle and the write that met our read on the RAM edge,
// compare all ways, check directory parity and pick two victim candidates. A
// maintenance operation selects its own way instead of comparing tags. Both
// bypass set compares are made in P0, against the set of the P3 write of the
// P0 cycle and that of the operation in P2, which writes from P3 in P1.
// After reset every row is written empty before o_ready rises.
module fel_tagdir
  import fel_pkg::*;
  import fel_pipe_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_ready,

    // P0 read
    input logic i_rd_valid,
    input set_t i_rd_set,

    // P1 lookup, by tag or of one selected way
    input  tag_t      i_tag,
    input  logic      i_select,
    input  way_t      i_select_way,
    input  way_mask_t i_lock,
    output logic      o_hit,
    output way_view_t o_hit_view,
    output way_view_t o_first,
    output way_view_t o_second,
    output plru_row_t o_plru,

    // P3 write, and the set of the operation in P2, which P3 writes in the next cycle
    input set_t       i_wr_set,
    input set_t       i_next_set,
    input logic       i_tag_we,
    input logic       i_dir_we,
    input way_t       i_wr_way,
    input tag_entry_t i_wr_tag,
    input dir_entry_t i_wr_dir,
    input logic       i_plru_we,
    input plru_row_t  i_plru_row,

    // PLRU touch for P2
    input  plru_row_t i_touch_row,
    input  way_t      i_touch_way,
    output plru_row_t o_touch_row
);

  typedef enum logic [1:0] {
    CLEAR_RESET = 2'd0,
    CLEAR_RUN   = 2'd1,
    CLEAR_DONE  = 2'd2
  } clear_state_e;

  clear_state_e                        clear_state_r;
  set_t                                clear_set_r;
  logic                                clearing;

  set_t                                p1_set_r;
  logic                                p1_same_now_r;
  logic                                p1_same_next_r;

  logic                                last_tag_we_r;
  logic                                last_dir_we_r;
  set_t                                last_set_r;
  way_t                                last_way_r;
  tag_entry_t                          last_tag_r;
  dir_entry_t                          last_dir_r;

  logic                                ram_tag_we;
  logic                                ram_dir_we;
  set_t                                ram_wr_set;
  way_mask_t                           ram_wr_mask;
  tag_entry_t   [            WAYS-1:0] ram_tag_wdata;
  dir_entry_t   [            WAYS-1:0] ram_dir_wdata;
  tag_entry_t   [            WAYS-1:0] ram_tag_rdata;
  dir_entry_t   [            WAYS-1:0] ram_dir_rdata;
  logic         [WAYS*TAG_ENTRY_W-1:0] tag_wdata_flat;
  logic         [WAYS*DIR_ENTRY_W-1:0] dir_wdata_flat;
  logic         [WAYS*TAG_ENTRY_W-1:0] tag_rdata_flat;
  logic         [WAYS*DIR_ENTRY_W-1:0] dir_rdata_flat;

  tag_entry_t   [            WAYS-1:0] tag_view;
  dir_entry_t   [            WAYS-1:0] dir_view;
  way_mask_t                           valid_mask;
  way_mask_t                           hit_mask;
  way_mask_t                           parity_err;
  way_mask_t                           first;
  way_mask_t                           second;

  // Array clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_state_r <= CLEAR_RESET;
      clear_set_r   <= '0;
    end else begin
      case (clear_state_r)
        CLEAR_RESET: clear_state_r <= CLEAR_RUN;
        CLEAR_RUN: begin
          clear_set_r <= clear_set_r + 1'b1;
          if (clear_set_r == set_t'(SETS - 1)) begin
            clear_state_r <= CLEAR_DONE;
          end
        end
        CLEAR_DONE: clear_state_r <= CLEAR_DONE;
        default: clear_state_r <= CLEAR_DONE;
      endcase
    end
  end

  assign clearing = clear_state_r == CLEAR_RUN;
  assign o_ready  = clear_state_r == CLEAR_DONE;

  // Write port
  always_comb begin
    ram_tag_we  = clearing || i_tag_we;
    ram_dir_we  = clearing || i_dir_we;
    ram_wr_set  = clearing ? clear_set_r : i_wr_set;
    ram_wr_mask = clearing ? '1 : way_mask_t'(1) << i_wr_way;
    for (int unsigned w = 0; w < WAYS; w++) begin
      ram_tag_wdata[w] = clearing ? '0 : i_wr_tag;
      ram_dir_wdata[w] = clearing ? '0 : i_wr_dir;
      tag_wdata_flat[w*TAG_ENTRY_W+:TAG_ENTRY_W] = ram_tag_wdata[w];
      dir_wdata_flat[w*DIR_ENTRY_W+:DIR_ENTRY_W] = ram_dir_wdata[w];
      ram_tag_rdata[w] = tag_rdata_flat[w*TAG_ENTRY_W+:TAG_ENTRY_W];
      ram_dir_rdata[w] = dir_rdata_flat[w*DIR_ENTRY_W+:DIR_ENTRY_W];
    end
  end

  fel_ram_1r1w #(
      .DEPTH(SETS),
      .SEG_W(TAG_ENTRY_W),
      .SEGS (WAYS)
  ) u_tag_ram (
      .i_clk  (i_clk),
      .i_ren  (i_rd_valid),
      .i_raddr(i_rd_set),
      .o_rdata(tag_rdata_flat),
      .i_wen  (ram_tag_we),
      .i_waddr(ram_wr_set),
      .i_wdata(tag_wdata_flat),
      .i_wmask(ram_wr_mask)
  );

  fel_ram_1r1w #(
      .DEPTH(SETS),
      .SEG_W(DIR_ENTRY_W),
      .SEGS (WAYS)
  ) u_dir_ram (
      .i_clk  (i_clk),
      .i_ren  (i_rd_valid),
      .i_raddr(i_rd_set),
      .o_rdata(dir_rdata_flat),
      .i_wen  (ram_dir_we),
      .i_waddr(ram_wr_set),
      .i_wdata(dir_wdata_flat),
      .i_wmask(ram_wr_mask)
  );

  // P1 set and the write that met the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_tag_we_r <= 1'b0;
      last_dir_we_r <= 1'b0;
    end else begin
      last_tag_we_r <= i_tag_we;
      last_dir_we_r <= i_dir_we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      p1_set_r       <= i_rd_set;
      p1_same_now_r  <= i_rd_set == i_wr_set;
      p1_same_next_r <= i_rd_set == i_next_set;
    end
    if (i_tag_we || i_dir_we) begin
      last_set_r <= i_wr_set;
      last_way_r <= i_wr_way;
      last_tag_r <= i_wr_tag;
      last_dir_r <= i_wr_dir;
    end
  end

  // Bypass, newest first
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (i_tag_we && p1_same_next_r && i_wr_way == way_t'(w)) begin
        tag_view[w] = i_wr_tag;
      end else if (last_tag_we_r && p1_same_now_r && last_way_r == way_t'(w)) begin
        tag_view[w] = last_tag_r;
      end else begin
        tag_view[w] = ram_tag_rdata[w];
      end
      if (i_dir_we && p1_same_next_r && i_wr_way == way_t'(w)) begin
        dir_view[w] = i_wr_dir;
      end else if (last_dir_we_r && p1_same_now_r && last_way_r == way_t'(w)) begin
        dir_view[w] = last_dir_r;
      end else begin
        dir_view[w] = ram_dir_rdata[w];
      end
    end
  end

  // Compare and parity
  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      valid_mask[w] = tag_view[w].valid;
      hit_mask[w]   = tag_view[w].valid &&
          (i_select ? i_select_way == way_t'(w) : tag_view[w].tag == i_tag);
      parity_err[w] = tag_view[w].valid && dir_parity(dir_view[w]) != dir_view[w].parity;
    end
  end

  function automatic way_view_t view_of(way_mask_t onehot, tag_entry_t [WAYS-1:0] tags,
                                        dir_entry_t [WAYS-1:0] dirs, way_mask_t perr);
    way_view_t view;
    view = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (onehot[w]) begin
        view.way        = view.way | way_t'(w);
        view.tag        = view.tag | tags[w];
        view.dir        = view.dir | dirs[w];
        view.parity_err = view.parity_err | perr[w];
      end
    end
    view.valid = |onehot;
    return view;
  endfunction

  assign o_hit      = |hit_mask;
  assign o_hit_view = view_of(hit_mask, tag_view, dir_view, parity_err);

  // Victim candidates
  fel_plru u_plru (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_valid (i_rd_valid),
      .i_rd_set   (i_rd_set),
      .o_rd_row   (o_plru),
      .i_wr_valid (i_plru_we),
      .i_wr_set   (i_wr_set),
      .i_wr_same  (p1_same_next_r),
      .i_wr_row   (i_plru_row),
      .i_row      (o_plru),
      .i_eligible (~i_lock),
      .i_invalid  (~valid_mask),
      .o_first    (first),
      .o_second   (second),
      .i_touch_row(i_touch_row),
      .i_touch_way(i_touch_way),
      .o_touch_row(o_touch_row)
  );

  assign o_first  = view_of(first, tag_view, dir_view, parity_err);
  assign o_second = view_of(second, tag_view, dir_view, parity_err);

`ifndef SYNTHESIS
  // No two valid ways of a set hold one tag
  a_tag_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |=> $onehot0(hit_mask));
  // No lookup or update while the arrays are cleared
  a_no_read_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> o_ready);
  a_no_write_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_tag_we || i_dir_we || i_plru_we) |-> o_ready);
  // The set matches of the bypass, made in P0, for a lookup in P1
  a_same_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid ##1 (i_tag_we || i_dir_we || i_plru_we)
    |-> p1_same_next_r == (i_wr_set == p1_set_r));
  a_same_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid ##1 (last_tag_we_r || last_dir_we_r) |-> p1_same_now_r == (last_set_r == p1_set_r));
`endif

endmodule
