// Backdoor access to the array macros and error injection

// Macro tiling of the RAM wrappers: 1R1W tiles of 128 rows by 64 bits, 1P tiles of 2048 by 39
localparam int unsigned REGFILE_DEPTH = 128;
localparam int unsigned REGFILE_WIDTH = 64;
localparam int unsigned REGFILE_ROWS = SETS / REGFILE_DEPTH;
localparam int unsigned TAG_COLS = (TAG_ENTRY_W * WAYS + REGFILE_WIDTH - 1) / REGFILE_WIDTH;
localparam int unsigned DIR_COLS = (DIR_ENTRY_W * WAYS + REGFILE_WIDTH - 1) / REGFILE_WIDTH;
localparam int unsigned SRAM_DEPTH = 2048;
localparam int unsigned SRAM_WIDTH = 39;
localparam int unsigned DATA_ROWS = SETS * WAYS / SRAM_DEPTH;
localparam int unsigned DATA_COLS = (BANK_W + SRAM_WIDTH - 1) / SRAM_WIDTH;

typedef logic [CODE_W-1:0] codeword_t;

`ifndef FEL_GATE_LEVEL
// Hierarchical views of the macros. Every function reaches its macros by the full path, because
// a function in a generate block that calls a function of a nested generate block stops the
// open simulator (Verilator 5.052) with an internal fault.
`define TB_TAG_MEM(row, col) dut.u_pipe.u_tagdir.u_tag_ram.g_macro.g_row[row].g_col[col].u_macro.mem
`define TB_DIR_MEM(row, col) dut.u_pipe.u_tagdir.u_dir_ram.g_macro.g_row[row].g_col[col].u_macro.mem
`define TB_DATA_MEM(bank, row, col) \
  dut.u_data.g_bank[bank].u_ram.g_macro.g_row[row].g_col[col].u_macro.mem

for (genvar row = 0; row < REGFILE_ROWS; row++) begin : g_tag_view
  function automatic logic [REGFILE_WIDTH-1:0] peek(int unsigned col, int unsigned addr);
    case (col)
      0: return `TB_TAG_MEM(row, 0)[addr];
      1: return `TB_TAG_MEM(row, 1)[addr];
      2: return `TB_TAG_MEM(row, 2)[addr];
      3: return `TB_TAG_MEM(row, 3)[addr];
      4: return `TB_TAG_MEM(row, 4)[addr];
      default: return `TB_TAG_MEM(row, 5)[addr];
    endcase
  endfunction
end

for (genvar row = 0; row < REGFILE_ROWS; row++) begin : g_dir_view
  function automatic logic [REGFILE_WIDTH-1:0] peek(int unsigned col, int unsigned addr);
    case (col)
      0: return `TB_DIR_MEM(row, 0)[addr];
      1: return `TB_DIR_MEM(row, 1)[addr];
      2: return `TB_DIR_MEM(row, 2)[addr];
      3: return `TB_DIR_MEM(row, 3)[addr];
      4: return `TB_DIR_MEM(row, 4)[addr];
      5: return `TB_DIR_MEM(row, 5)[addr];
      6: return `TB_DIR_MEM(row, 6)[addr];
      7: return `TB_DIR_MEM(row, 7)[addr];
      8: return `TB_DIR_MEM(row, 8)[addr];
      9: return `TB_DIR_MEM(row, 9)[addr];
      10: return `TB_DIR_MEM(row, 10)[addr];
      default: return `TB_DIR_MEM(row, 11)[addr];
    endcase
  endfunction

  function automatic void poke(int unsigned col, int unsigned addr,
                               logic [REGFILE_WIDTH-1:0] value);
    case (col)
      0: `TB_DIR_MEM(row, 0)[addr] = value;
      1: `TB_DIR_MEM(row, 1)[addr] = value;
      2: `TB_DIR_MEM(row, 2)[addr] = value;
      3: `TB_DIR_MEM(row, 3)[addr] = value;
      4: `TB_DIR_MEM(row, 4)[addr] = value;
      5: `TB_DIR_MEM(row, 5)[addr] = value;
      6: `TB_DIR_MEM(row, 6)[addr] = value;
      7: `TB_DIR_MEM(row, 7)[addr] = value;
      8: `TB_DIR_MEM(row, 8)[addr] = value;
      9: `TB_DIR_MEM(row, 9)[addr] = value;
      10: `TB_DIR_MEM(row, 10)[addr] = value;
      default: `TB_DIR_MEM(row, 11)[addr] = value;
    endcase
  endfunction
end

for (genvar bank = 0; bank < BEATS; bank++) begin : g_data_view
  function automatic logic [SRAM_WIDTH-1:0] peek(int unsigned row, int unsigned col,
                                                  int unsigned addr);
    case ({row[0], col[1:0]})
      3'd0: return `TB_DATA_MEM(bank, 0, 0)[addr];
      3'd1: return `TB_DATA_MEM(bank, 0, 1)[addr];
      3'd2: return `TB_DATA_MEM(bank, 0, 2)[addr];
      3'd3: return `TB_DATA_MEM(bank, 0, 3)[addr];
      3'd4: return `TB_DATA_MEM(bank, 1, 0)[addr];
      3'd5: return `TB_DATA_MEM(bank, 1, 1)[addr];
      3'd6: return `TB_DATA_MEM(bank, 1, 2)[addr];
      default: return `TB_DATA_MEM(bank, 1, 3)[addr];
    endcase
  endfunction

  function automatic void poke(int unsigned row, int unsigned col, int unsigned addr,
                               logic [SRAM_WIDTH-1:0] value);
    case ({row[0], col[1:0]})
      3'd0: `TB_DATA_MEM(bank, 0, 0)[addr] = value;
      3'd1: `TB_DATA_MEM(bank, 0, 1)[addr] = value;
      3'd2: `TB_DATA_MEM(bank, 0, 2)[addr] = value;
      3'd3: `TB_DATA_MEM(bank, 0, 3)[addr] = value;
      3'd4: `TB_DATA_MEM(bank, 1, 0)[addr] = value;
      3'd5: `TB_DATA_MEM(bank, 1, 1)[addr] = value;
      3'd6: `TB_DATA_MEM(bank, 1, 2)[addr] = value;
      default: `TB_DATA_MEM(bank, 1, 3)[addr] = value;
    endcase
  endfunction
end

`undef TB_TAG_MEM
`undef TB_DIR_MEM
`undef TB_DATA_MEM
`else
// A gate-level netlist is flat, so the macros have no hierarchical path. The views stop the run
// when a test reaches for them.
for (genvar row = 0; row < REGFILE_ROWS; row++) begin : g_tag_view
  function automatic logic [REGFILE_WIDTH-1:0] peek(int unsigned col, int unsigned addr);
    $fatal(1, "no backdoor to the tag array in a gate-level run");
    return 'x;
  endfunction
end

for (genvar row = 0; row < REGFILE_ROWS; row++) begin : g_dir_view
  function automatic logic [REGFILE_WIDTH-1:0] peek(int unsigned col, int unsigned addr);
    $fatal(1, "no backdoor to the directory array in a gate-level run");
    return 'x;
  endfunction

  function automatic void poke(int unsigned col, int unsigned addr,
                               logic [REGFILE_WIDTH-1:0] value);
    $fatal(1, "no backdoor to the directory array in a gate-level run");
  endfunction
end

for (genvar bank = 0; bank < BEATS; bank++) begin : g_data_view
  function automatic logic [SRAM_WIDTH-1:0] peek(int unsigned row, int unsigned col,
                                                  int unsigned addr);
    $fatal(1, "no backdoor to the data array in a gate-level run");
    return 'x;
  endfunction

  function automatic void poke(int unsigned row, int unsigned col, int unsigned addr,
                               logic [SRAM_WIDTH-1:0] value);
    $fatal(1, "no backdoor to the data array in a gate-level run");
  endfunction
end
`endif

// Bit access by position in a wrapper's flat row
function automatic logic tag_bit(set_t set, int unsigned position);
  int unsigned row = set / REGFILE_DEPTH;
  int unsigned addr = set % REGFILE_DEPTH;
  logic [REGFILE_WIDTH-1:0] word;
  case (row)
    0: word = g_tag_view[0].peek(position / REGFILE_WIDTH, addr);
    default: word = g_tag_view[1].peek(position / REGFILE_WIDTH, addr);
  endcase
  return word[position%REGFILE_WIDTH];
endfunction

function automatic logic dir_bit(set_t set, int unsigned position);
  int unsigned row = set / REGFILE_DEPTH;
  int unsigned addr = set % REGFILE_DEPTH;
  logic [REGFILE_WIDTH-1:0] word;
  case (row)
    0: word = g_dir_view[0].peek(position / REGFILE_WIDTH, addr);
    default: word = g_dir_view[1].peek(position / REGFILE_WIDTH, addr);
  endcase
  return word[position%REGFILE_WIDTH];
endfunction

function automatic void flip_dir_bit(set_t set, int unsigned position);
  int unsigned row = set / REGFILE_DEPTH;
  int unsigned addr = set % REGFILE_DEPTH;
  int unsigned col = position / REGFILE_WIDTH;
  logic [REGFILE_WIDTH-1:0] word;
  case (row)
    0: begin
      word = g_dir_view[0].peek(col, addr);
      word[position%REGFILE_WIDTH] = ~word[position%REGFILE_WIDTH];
      g_dir_view[0].poke(col, addr, word);
    end
    default: begin
      word = g_dir_view[1].peek(col, addr);
      word[position%REGFILE_WIDTH] = ~word[position%REGFILE_WIDTH];
      g_dir_view[1].poke(col, addr, word);
    end
  endcase
endfunction

// A data word is the codeword of 64-bit word w of bank k, at row {set, way}
function automatic int unsigned data_row(set_t set, way_t way);
  return int'(set) * WAYS + int'(way);
endfunction

function automatic logic data_bit(int unsigned bank, int unsigned row_addr, int unsigned position);
  int unsigned row = row_addr / SRAM_DEPTH;
  int unsigned addr = row_addr % SRAM_DEPTH;
  int unsigned col = position / SRAM_WIDTH;
  logic [SRAM_WIDTH-1:0] word;
  case (bank)
    0: word = g_data_view[0].peek(row, col, addr);
    1: word = g_data_view[1].peek(row, col, addr);
    2: word = g_data_view[2].peek(row, col, addr);
    default: word = g_data_view[3].peek(row, col, addr);
  endcase
  return word[position%SRAM_WIDTH];
endfunction

function automatic void flip_data_bit(int unsigned bank, int unsigned row_addr,
                                      int unsigned position);
  int unsigned row = row_addr / SRAM_DEPTH;
  int unsigned addr = row_addr % SRAM_DEPTH;
  int unsigned col = position / SRAM_WIDTH;
  int unsigned offset = position % SRAM_WIDTH;
  logic [SRAM_WIDTH-1:0] word;
  case (bank)
    0: begin
      word = g_data_view[0].peek(row, col, addr);
      word[offset] = ~word[offset];
      g_data_view[0].poke(row, col, addr, word);
    end
    1: begin
      word = g_data_view[1].peek(row, col, addr);
      word[offset] = ~word[offset];
      g_data_view[1].poke(row, col, addr, word);
    end
    2: begin
      word = g_data_view[2].peek(row, col, addr);
      word[offset] = ~word[offset];
      g_data_view[2].poke(row, col, addr, word);
    end
    default: begin
      word = g_data_view[3].peek(row, col, addr);
      word[offset] = ~word[offset];
      g_data_view[3].poke(row, col, addr, word);
    end
  endcase
endfunction

// Entries by line
function automatic tag_entry_t backdoor_tag(set_t set, way_t way);
  tag_entry_t entry;
  for (int b = 0; b < TAG_ENTRY_W; b++) entry[b] = tag_bit(set, TAG_ENTRY_W * way + b);
  return entry;
endfunction

function automatic dir_entry_t backdoor_dir(set_t set, way_t way);
  dir_entry_t entry;
  for (int b = 0; b < DIR_ENTRY_W; b++) entry[b] = dir_bit(set, DIR_ENTRY_W * way + b);
  return entry;
endfunction

// Valid bits and tags of a whole set, six macro words instead of one read a bit
function automatic void backdoor_tag_set(set_t set, output bit [WAYS-1:0] valid,
                                         output logic [WAYS-1:0][TAG_W-1:0] tags);
  int unsigned row = set / REGFILE_DEPTH;
  int unsigned addr = set % REGFILE_DEPTH;
  logic [TAG_COLS*REGFILE_WIDTH-1:0] flat;
  for (int col = 0; col < TAG_COLS; col++) begin
    case (row)
      0: flat[REGFILE_WIDTH*col+:REGFILE_WIDTH] = g_tag_view[0].peek(col, addr);
      default: flat[REGFILE_WIDTH*col+:REGFILE_WIDTH] = g_tag_view[1].peek(col, addr);
    endcase
  end
  for (int w = 0; w < WAYS; w++) begin
    tag_entry_t entry = flat[TAG_ENTRY_W*w+:TAG_ENTRY_W];
    valid[w] = entry.valid === 1'b1;
    tags[w]  = entry.tag;
  end
endfunction

function automatic bit backdoor_find(line_key_t line, output way_t way);
  set_t set = line_set(line);
  for (int w = 0; w < WAYS; w++) begin
    tag_entry_t entry = backdoor_tag(set, way_t'(w));
    if (entry.valid === 1'b1 && entry.tag === line_tag(line)) begin
      way = way_t'(w);
      return 1;
    end
  end
  return 0;
endfunction

function automatic bit dir_parity_good(dir_entry_t entry);
  return ^entry === 1'b0;
endfunction

// Stored codeword of 64-bit word w of a line, check bits above the data bits
function automatic codeword_t backdoor_code(set_t set, way_t way, int unsigned word);
  codeword_t code;
  int unsigned bank = word / WORDS_PER_BEAT;
  int unsigned base = CODE_W * (word % WORDS_PER_BEAT);
  for (int b = 0; b < CODE_W; b++) code[b] = data_bit(bank, data_row(set, way), base + b);
  return code;
endfunction

function automatic bit backdoor_read_code(line_key_t line, int unsigned word,
                                          output logic [ECC_W-1:0] check,
                                          output logic [WORD_W-1:0] data);
  way_t way;
  codeword_t code;
  if (!backdoor_find(line, way)) return 0;
  code  = backdoor_code(line_set(line), way, word);
  data  = code[WORD_W-1:0];
  check = code[CODE_W-1:WORD_W];
  return 1;
endfunction

// Syndrome of a stored codeword: zero when clean
function automatic logic [ECC_W-1:0] code_syndrome(codeword_t code);
  return code[CODE_W-1:WORD_W] ^ fel_secded_pkg::secded_check(code[WORD_W-1:0]);
endfunction

// Flip chosen bits of a stored data word (0 to 63 data, 64 to 71 check); between clock edges,
// so that no array write of the same edge is lost
task automatic inject_data_bits(line_key_t line, int unsigned word, int unsigned positions[$]);
  way_t way;
  @(negedge clk);
  if (!backdoor_find(line, way)) begin
    tb_log::error($sformatf("injection: line %h is not in the slice", line));
    return;
  end
  foreach (positions[i])
    flip_data_bit(word / WORDS_PER_BEAT, data_row(line_set(line), way),
                  CODE_W * (word % WORDS_PER_BEAT) + positions[i]);
  if (env.trace)
    $display("%0d inject line %h set %0d way %0d word %0d bits %p", env.now, line,
             line_set(line), way, word, positions);
endtask

task automatic inject_correctable(line_key_t line, int unsigned word, int position = -1);
  int unsigned positions[$];
  positions.push_back(position < 0 ? env.rng.below(CODE_W) : position);
  inject_data_bits(line, word, positions);
endtask

task automatic inject_uncorrectable(line_key_t line, int unsigned word);
  int unsigned positions[$];
  int unsigned first = env.rng.below(CODE_W);
  positions.push_back(first);
  positions.push_back((first + 1 + env.rng.below(CODE_W - 1)) % CODE_W);
  inject_data_bits(line, word, positions);
  env.ref_model.poison_injected(line, word, env.now);
  watch_injection(line, word, env.now);
endtask

// A write pass, fill or scrub that read the line before the flip writes it back within a dozen
// cycles. If the flipped codeword is still stored after POISON_SETTLE cycles, the poison is
// certain from the injection on.
localparam int unsigned POISON_SETTLE = 24;

task automatic watch_injection(line_key_t line, int unsigned word, longint cycle);
  way_t way;
  codeword_t flipped;
  if (!backdoor_find(line, way)) return;
  flipped = backdoor_code(line_set(line), way, word);
  fork
    begin
      line_key_t watched_line = line;
      int unsigned watched_word = word;
      longint injected_at = cycle;
      way_t watched_way = way;
      codeword_t stored = flipped;
      way_t found;
      repeat (POISON_SETTLE) @(posedge clk);
      if (backdoor_find(watched_line, found) && found == watched_way &&
          backdoor_code(line_set(watched_line), found, watched_word) === stored)
        env.ref_model.poison_settled(watched_line, watched_word, injected_at);
    end
  join_none
endtask

// Flip one bit of a line's directory entry (a random bit when none is named)
task automatic inject_dir_parity(line_key_t line, int position = -1);
  way_t way;
  int unsigned chosen = position < 0 ? env.rng.below(DIR_ENTRY_W) : position;
  @(negedge clk);
  if (!backdoor_find(line, way)) begin
    tb_log::error($sformatf("injection: line %h is not in the slice", line));
    return;
  end
  flip_dir_bit(line_set(line), DIR_ENTRY_W * way + chosen);
  if (env.trace)
    $display("%0d inject directory line %h set %0d way %0d bit %0d", env.now, line,
             line_set(line), way, chosen);
endtask

// Flush operation of a set and way holding a wait-buffer slot, read inside the slice
function automatic bit flush_op_waiting(set_t set, way_t way);
`ifndef FEL_GATE_LEVEL
  for (int i = 0; i < WAIT_N; i++)
    if (dut.u_ingress.u_wait.state_r[i] != 0 && dut.u_ingress.u_wait.kind_r[i] == OPK_FLUSH &&
        line_set(dut.u_ingress.u_wait.req_r[i].line) == set &&
        32'(dut.u_ingress.u_wait.maint_way_r[i]) == 32'(way))
      return 1;
  return 0;
`else
  $fatal(1, "no probe of the wait buffer in a gate-level run");
  return 0;
`endif
endfunction

// Operation at P2, read inside the slice: a request and its line, or a flush operation and the
// set and way of its wait-buffer slot
function automatic bit p2_request(output line_key_t line);
`ifndef FEL_GATE_LEVEL
  line = dut.u_pipe.p2_r.op.req.line;
  return dut.u_pipe.p2_valid_r && dut.u_pipe.p2_r.op.kind == OPK_REQ;
`else
  $fatal(1, "no probe of the pipeline in a gate-level run");
  return 0;
`endif
endfunction

// A cleanup at P2, read inside the slice, and its line
function automatic bit p2_cleanup(output line_key_t line);
`ifndef FEL_GATE_LEVEL
  line = dut.u_pipe.p2_r.op.req.line;
  return dut.u_pipe.p2_valid_r && dut.u_pipe.p2_r.op.kind == OPK_CLNUP;
`else
  $fatal(1, "no probe of the pipeline in a gate-level run");
  return 0;
`endif
endfunction

function automatic bit p2_flush(output set_t set, output way_t way);
`ifndef FEL_GATE_LEVEL
  int unsigned slot = 32'(dut.u_pipe.p2_r.op.slot);
  set = line_set(dut.u_pipe.p2_r.op.req.line);
  way = way_t'(dut.u_ingress.u_wait.maint_way_r[slot]);
  return dut.u_pipe.p2_valid_r && dut.u_pipe.p2_r.op.kind == OPK_FLUSH &&
      dut.u_pipe.p2_r.op.has_slot;
`else
  $fatal(1, "no probe of the pipeline in a gate-level run");
  return 0;
`endif
endfunction
