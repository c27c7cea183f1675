// Transaction-level reference: memory image and the values each read may return
class tb_write_record;
  longint issue_cycle;
  longint ack_cycle;
  bit acked;
  int unsigned l1_index;
  line_key_t line;

  // Cycle in which the slice sent the store's WACK, which a DMA read may go by
  longint answered_cycle = -1;

  // DMA writes: the AWID and the bytes of the line written
  bit dma;
  int unsigned dma_id;
  bit [LINE_BYTES-1:0] dma_mask;

  // Cycle from which a byte of this write can no longer be read, by byte index in the line
  longint superseded[int];
endclass

typedef struct packed {
  int unsigned write_id;
  bit [7:0] value;
} tb_byte_write_t;

// A word made uncorrectable in the array. The injection is certain once the testbench has seen
// the stored codeword outlive every write pass that could have read the line before it.
typedef struct packed {
  longint cycle;
  bit certain;
} tb_poison_source_t;

// An L1 copy as held at the B of a DMA write to its line
class tb_copy_snapshot;
  longint cycle;
  l1_id_t l1;
  line_key_t line;
  line_data_t data;
  line_poison_t poison;
  string what;
endclass

// ECC log registers, fed with the events that the interface's rules give for each step of a test
class tb_ecc_log;
  int unsigned corr_count;
  addr_t corr_addr;
  bit [31:0] corr_synd;
  int unsigned uncorr_count;
  bit uncorr_held;
  addr_t uncorr_addr;
  bit [31:0] uncorr_synd;
  bit uncorr_overflow;
  int unsigned scrub_drops;
  bit corr_irq;
  bit uncorr_irq;

  function void corrected(addr_t addr, bit [31:0] syndrome);
    if (corr_count != 32'hFFFF_FFFF) corr_count++;
    corr_addr = addr;
    corr_synd = syndrome;
    corr_irq  = 1;
  endfunction

  function void uncorrectable(addr_t addr, bit [31:0] syndrome);
    if (uncorr_count != 32'hFFFF_FFFF) uncorr_count++;
    uncorr_irq = 1;
    if (uncorr_held) begin
      uncorr_overflow = 1;
      return;
    end
    uncorr_held = 1;
    uncorr_addr = addr;
    uncorr_synd = syndrome;
  endfunction

  function void scrub_dropped();
    if (scrub_drops != 32'hFFFF_FFFF) scrub_drops++;
  endfunction

  // ECC_CLEAR leaves IRQ_STATUS alone
  function void clear();
    corr_count = 0;
    corr_addr = '0;
    corr_synd = 0;
    uncorr_count = 0;
    uncorr_held = 0;
    uncorr_addr = '0;
    uncorr_synd = 0;
    uncorr_overflow = 0;
    scrub_drops = 0;
  endfunction
endclass

// A value of a partition register and the cycle in which its APB write completed
typedef struct packed {
  longint cycle;
  bit [15:0] value;
} tb_setting_t;

// One way taken by a miss or install, as the tag array showed it
typedef struct packed {
  longint cycle;
  line_key_t line;
  way_t way;
  bit [CLASS_N-1:0] classes;
} tb_install_t;

// Way partitioning as software set it up: the class maps and masks with the history of their
// writes, and the ways taken by each class
class tb_partition;
  // Requester keys: L1 id, then 512 + ARID, then 528 + AWID
  localparam int unsigned RD_KEY = L1_COUNT;
  localparam int unsigned WR_KEY = L1_COUNT + DMA_IDS;
  localparam int unsigned KEYS = L1_COUNT + 2 * DMA_IDS;

  // A class write reaches requests accepted more than 2 cycles later, a mask write reaches
  // victim choices of requests accepted more than 4 cycles later. Keep these signed. A write after
  // the acceptance gives a negative distance, which an unsigned compare takes for a settled write.
  localparam int CLASS_SETTLE = 2;
  localparam int MASK_SETTLE = 4;

  bit [CLASS_W-1:0] class_of[KEYS];
  way_mask_t mask[CLASS_N];
  tb_setting_t class_history[int][$];
  tb_setting_t mask_history[CLASS_N][$];

  // Ways taken: exactly attributed per class, and those that more than one class can explain
  int unsigned taken[CLASS_N];
  int unsigned taken_shared[CLASS_N];
  int unsigned taken_total;
  tb_install_t installs[$];
  int unsigned writes_seen;

  function new();
    reset();
  endfunction

  function void reset();
    foreach (class_of[k]) class_of[k] = 0;
    foreach (mask[c]) mask[c] = '1;
    class_history.delete();
    foreach (mask_history[c]) mask_history[c].delete();
    foreach (taken[c]) begin
      taken[c] = 0;
      taken_shared[c] = 0;
    end
    taken_total = 0;
    installs.delete();
  endfunction

  static function bit partition_register(bit [11:0] addr);
    bit [11:0] word = {addr[11:2], 2'b00};
    return (word >= REG_CLASS_MAP && word < REG_CLASS_MAP + 4 * CLASS_MAP_REGS) ||
        word == REG_DMA_RD_CLASS || word == REG_DMA_WR_CLASS ||
        (word >= REG_WAY_MASK && word < REG_WAY_MASK + 4 * CLASS_N) ||
        (word >= REG_CLASS_MISS_COUNT && word < REG_CLASS_MISS_COUNT + 4 * CLASS_N);
  endfunction

  // Response the interface gives to a write, and its effect
  function bit write_refused(bit [11:0] addr, bit [31:0] data);
    bit [11:0] word = {addr[11:2], 2'b00};
    if (word >= REG_CLASS_MISS_COUNT && word < REG_CLASS_MISS_COUNT + 4 * CLASS_N) return 1;
    if (word >= REG_WAY_MASK && word < REG_WAY_MASK + 4 * CLASS_N) return data[WAYS-1:0] == 0;
    return 0;
  endfunction

  function void set_class(int unsigned key, bit [CLASS_W-1:0] value, longint cycle);
    tb_setting_t setting;
    if (class_of[key] == value) return;
    setting.cycle = cycle;
    setting.value = 16'(value);
    class_of[key] = value;
    class_history[key].push_back(setting);
  endfunction

  function void apb_written(bit [11:0] addr, bit [31:0] data, longint cycle);
    bit [11:0] word = {addr[11:2], 2'b00};
    if (!partition_register(addr) || write_refused(addr, data)) return;
    writes_seen++;
    if (word >= REG_CLASS_MAP && word < REG_CLASS_MAP + 4 * CLASS_MAP_REGS) begin
      int unsigned first = CLASSES_PER_REG * ((word - REG_CLASS_MAP) / 4);
      for (int i = 0; i < CLASSES_PER_REG; i++)
        set_class(first + i, data[CLASS_W*i+:CLASS_W], cycle);
    end else if (word == REG_DMA_RD_CLASS || word == REG_DMA_WR_CLASS) begin
      int unsigned first = (word == REG_DMA_RD_CLASS) ? RD_KEY : WR_KEY;
      for (int i = 0; i < DMA_IDS; i++) set_class(first + i, data[CLASS_W*i+:CLASS_W], cycle);
    end else if (word >= REG_WAY_MASK && word < REG_WAY_MASK + 4 * CLASS_N) begin
      int unsigned c = (word - REG_WAY_MASK) / 4;
      tb_setting_t setting;
      setting.cycle = cycle;
      setting.value = data[WAYS-1:0];
      mask[c] = data[WAYS-1:0];
      mask_history[c].push_back(setting);
    end
  endfunction

  // Register values as software sees them
  function bit [31:0] class_map_word(int unsigned first);
    bit [31:0] value = '0;
    for (int i = 0; i < CLASSES_PER_REG; i++) value[CLASS_W*i+:CLASS_W] = class_of[first+i];
    return value;
  endfunction

  // Classes a request accepted in the given cycle may carry
  function bit [CLASS_N-1:0] classes_of(int unsigned key, longint accept);
    bit [CLASS_N-1:0] choices = '0;
    bit [CLASS_W-1:0] settled = 0;
    tb_setting_t changes[$];
    if (class_history.exists(key)) changes = class_history[key];
    foreach (changes[i]) begin
      if (accept - changes[i].cycle > CLASS_SETTLE) settled = CLASS_W'(changes[i].value);
      else if (changes[i].cycle <= accept) choices[changes[i].value] = 1;
    end
    choices[settled] = 1;
    return choices;
  endfunction

  // Ways a request of a class accepted in one cycle may take up to another cycle: the mask it met
  // and every mask written while it was in the slice
  function way_mask_t masks_of(int unsigned c, longint accept, longint latest);
    way_mask_t ways = '0;
    way_mask_t settled = '1;
    for (int i = 0; i < mask_history[c].size(); i++) begin
      tb_setting_t setting = mask_history[c][i];
      if (accept - setting.cycle > MASK_SETTLE) settled = setting.value;
      else if (setting.cycle <= latest) ways |= setting.value;
    end
    return ways | settled;
  endfunction

  // One way taken, explained by the classes that may have taken it
  function void count_install(tb_install_t install);
    int unsigned count = $countones(install.classes);
    installs.push_back(install);
    taken_total++;
    for (int c = 0; c < CLASS_N; c++) begin
      if (!install.classes[c]) continue;
      if (count == 1) taken[c]++;
      else taken_shared[c]++;
    end
  endfunction

  function string describe_class(int unsigned c);
    return $sformatf("class %0d (mask %h)", c, mask[c]);
  endfunction
endclass

class tb_ref_model;
  tb_dram dram;
  tb_ecc_log ecc;
  tb_partition partition;

  line_data_t base[line_key_t];
  line_poison_t injected_poison[line_key_t];

  // Poison by word ({line, word}): injections, and the writes that cover all 8 bytes. Memory
  // reads are the other sources, in the DRAM's fetch log.
  tb_poison_source_t poison_sources[longint unsigned][$];
  int unsigned word_clears[longint unsigned][$];
  tb_byte_write_t history[longint unsigned][$];
  tb_write_record writes[$];
  bit touched[line_key_t];

  // Loads wait for their check until every older atomic has answered
  tb_op unchecked[$];
  tb_op atomics[$];
  tb_dma_burst unchecked_dma[$];
  tb_copy_snapshot unchecked_copies[$];

  // Reservation of each L1 by id: its line and when its LL was answered
  line_key_t reserved_line[int];
  longint reserved_since[int];

  int unsigned loads_checked;
  int unsigned bytes_checked;
  int unsigned sc_checked;
  int unsigned poison_required_checks;
  int unsigned poison_clear_checks;
  int unsigned dma_reads_checked;

  // DMA error registers: refusals since the last clear, the first one captured, and the status bit
  int unsigned dma_err_count;
  bit dma_err_valid;
  addr_t dma_err_addr;
  bit dma_err_write;
  bit dma_err_slverr;
  int unsigned dma_err_id;
  bit dma_err_irq;

  function new(tb_dram dram);
    this.dram = dram;
    ecc = new();
    partition = new();
  endfunction

  // Forget every write; the memory side now holds the image
  function void reset();
    base.delete();
    injected_poison.delete();
    poison_sources.delete();
    word_clears.delete();
    dram.fetches.delete();
    history.delete();
    writes.delete();
    unchecked.delete();
    atomics.delete();
    unchecked_dma.delete();
    unchecked_copies.delete();
    reserved_line.delete();
    reserved_since.delete();
    dma_err_clear();
    dma_err_irq = 0;
    ecc.clear();
    ecc.corr_irq = 0;
    ecc.uncorr_irq = 0;
    partition.reset();
  endfunction

  function void touch(line_key_t line);
    if (!base.exists(line)) base[line] = dram.peek(line);
    touched[line] = 1;
  endfunction

  function longint unsigned byte_key(line_key_t line, int unsigned index);
    return {line, 6'(index)};
  endfunction

  function int unsigned add_write(line_key_t line, beat_t beat, be_t be, data_t data,
                                  longint issue_cycle, int unsigned l1_index);
    tb_write_record record = new();
    int unsigned id = writes.size();
    record.issue_cycle = issue_cycle;
    record.l1_index = l1_index;
    record.line = line;
    writes.push_back(record);
    touch(line);
    add_bytes(id, line, beat, be, data);
    return id;
  endfunction

  function void add_bytes(int unsigned id, line_key_t line, beat_t beat, be_t be, data_t data);
    for (int b = 0; b < BE_W; b++) begin
      if (be[b]) begin
        tb_byte_write_t entry;
        entry.write_id = id;
        entry.value = data[8*b+:8];
        history[byte_key(line, 16*beat+b)].push_back(entry);
      end
    end
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      if (be[8*w+:8] == 8'hFF) word_clears[word_key(line, 2 * beat + w)].push_back(id);
    end
  endfunction

  function longint unsigned word_key(line_key_t line, int unsigned word);
    return {line, 3'(word)};
  endfunction

  function void ack_write(int unsigned id, longint cycle);
    tb_log::check(!writes[id].acked, $sformatf("write %0d acknowledged twice", id));
    writes[id].acked = 1;
    writes[id].ack_cycle = cycle;
  endfunction

  // The latest acked value, or any value whose write was not known complete when the read began
  function bit byte_allowed(line_key_t line, int unsigned index, bit [7:0] value,
                            longint issue_cycle, longint done_cycle, bit at_slice = 0);
    longint unsigned key = byte_key(line, index);
    bit any_acked = 0;
    tb_byte_write_t entries[$];
    touch(line);
    if (history.exists(key)) entries = history[key];
    foreach (entries[i]) begin
      tb_write_record w = writes[entries[i].write_id];
      if (known_done(w, issue_cycle, at_slice)) any_acked = 1;
    end
    if (!any_acked && base[line][8*index+:8] == value) return 1;
    foreach (entries[i]) begin
      tb_write_record w = writes[entries[i].write_id];
      bit dominated = 0;
      if (entries[i].value != value || w.issue_cycle > done_cycle) continue;
      if (w.superseded.exists(index) && w.superseded[index] <= issue_cycle) continue;
      if (w.acked) begin
        foreach (entries[j]) begin
          tb_write_record later = writes[entries[j].write_id];
          if (known_done(later, issue_cycle, at_slice) && later.issue_cycle > w.ack_cycle) begin
            dominated = 1;
            break;
          end
        end
      end
      if (!dominated) return 1;
    end
    return 0;
  endfunction

  // A write is known complete from its acknowledgment at its L1, or for a read seen at the slice's
  // own ports (a DMA read) from the cycle the slice sent that acknowledgment
  function bit known_done(tb_write_record w, longint cycle, bit at_slice);
    if (w.acked && w.ack_cycle <= cycle) return 1;
    return at_slice && w.answered_cycle >= 0 && w.answered_cycle <= cycle;
  endfunction

  // An atomic that read a byte which exactly one allowed write can have left there ran after
  // that write. Its own write then hides that write from every read issued after its answer.
  // Without this, concurrent atomics all stay allowed and a counter may read a few steps short.
  function void order_after_source(tb_op op, int unsigned first, int unsigned count);
    for (int b = 0; b < count; b++) begin
      int unsigned index = first + b;
      longint unsigned key = byte_key(op.line, index);
      bit [7:0] seen = op.value[8*b+:8];
      longint latest_issue = -1;
      bit any_acked = 0;
      int source = -1;
      int sources = 0;
      tb_byte_write_t entries[$];
      if (history.exists(key)) entries = history[key];

      // Latest issue among writes answered before the atomic left
      foreach (entries[i]) begin
        tb_write_record w = writes[entries[i].write_id];
        if (w.acked && w.ack_cycle <= op.issue_cycle) begin
          any_acked = 1;
          if (w.issue_cycle > latest_issue) latest_issue = w.issue_cycle;
        end
      end
      if (!any_acked && base[op.line][8*index+:8] == seen) continue;

      foreach (entries[i]) begin
        tb_write_record w = writes[entries[i].write_id];
        if (entries[i].value != seen || w.issue_cycle > op.done_cycle) continue;
        if (w.acked && latest_issue > w.ack_cycle) continue;
        if (w.superseded.exists(index) && w.superseded[index] <= op.issue_cycle) continue;
        source = entries[i].write_id;
        sources++;
      end
      if (sources == 1 && !writes[source].superseded.exists(index))
        writes[source].superseded[index] = op.done_cycle;
    end
  endfunction

  function string byte_choices(line_key_t line, int unsigned index);
    longint unsigned key = byte_key(line, index);
    string text = $sformatf("base %h", base[line][8*index+:8]);
    tb_byte_write_t entries[$];
    if (history.exists(key)) entries = history[key];
    begin
      foreach (entries[i]) begin
        tb_write_record w = writes[entries[i].write_id];
        text = {
          text,
          $sformatf(
              ", %h (%s issued %0d acked %0d)",
              entries[i].value,
              w.dma ? $sformatf("DMA ID %0d", w.dma_id) : $sformatf("L1 %0d", w.l1_index),
              w.issue_cycle,
              w.acked ? w.ack_cycle : -1
          )
        };
      end
    end
    return text;
  endfunction

  function bit check_bytes(string what, line_key_t line, int unsigned first, int unsigned count,
                           bit [511:0] value, longint issue_cycle, longint done_cycle,
                           bit at_slice = 0);
    for (int b = 0; b < count; b++) begin
      bit [7:0] got = value[8*b+:8];
      bytes_checked++;
      if (!byte_allowed(line, first + b, got, issue_cycle, done_cycle, at_slice)) begin
        tb_log::error($sformatf(
                      "%s line %h byte %0d returned %h, issued %0d done %0d; allowed among: %s",
                      what,
                      line,
                      first + b,
                      got,
                      issue_cycle,
                      done_cycle,
                      byte_choices(
                          line, first + b
                      )
                      ));
        return 0;
      end
    end
    return 1;
  endfunction

  // A word made uncorrectable in the array reads poisoned until all its bytes are written. Every
  // read-modify-write rewrites the whole line, so one that read the line before the injection and
  // writes it after puts the clean word back, and so does a fill or a scrub. The source therefore
  // counts as certain only once poison_settled reports the codeword unchanged.
  function void poison_injected(line_key_t line, int unsigned word, longint cycle);
    tb_poison_source_t source;
    source.cycle   = cycle;
    source.certain = 0;
    touch(line);
    poison_sources[word_key(line, word)].push_back(source);
    if (!injected_poison.exists(line)) injected_poison[line] = '0;
    injected_poison[line][word] = 1;
  endfunction

  function void poison_settled(line_key_t line, int unsigned word, longint cycle);
    longint unsigned key = word_key(line, word);
    if (poison_sources.exists(key))
      foreach (poison_sources[key][i])
        if (poison_sources[key][i].cycle == cycle) poison_sources[key][i].certain = 1;
  endfunction

  // Sources of poison for a word, memory reads of a poisoned word included
  function void word_sources(line_key_t line, int unsigned word, output tb_poison_source_t sources[$]);
    longint unsigned key = word_key(line, word);
    sources.delete();
    if (poison_sources.exists(key)) sources = poison_sources[key];
    if (dram.fetches.exists(line))
      foreach (dram.fetches[line][i])
        if (dram.fetches[line][i].poison[word]) begin
          tb_poison_source_t source;
          source.cycle   = dram.fetches[line][i].cycle;
          source.certain = 1;
          sources.push_back(source);
        end
  endfunction

  // A read that saw the slice no earlier than cycle first and finished at done must be poisoned
  // when a certain source lies before first and no full-word write nor clean memory read can fall
  // between that source and the read
  function bit poison_required(line_key_t line, int unsigned word, longint first, longint done);
    longint unsigned key = word_key(line, word);
    tb_poison_source_t sources[$];
    word_sources(line, word, sources);
    foreach (sources[s]) begin
      bit cleared = 0;
      if (!sources[s].certain || sources[s].cycle > first) continue;
      if (word_clears.exists(key))
        foreach (word_clears[key][c]) begin
          tb_write_record w = writes[word_clears[key][c]];
          if ((!w.acked || w.ack_cycle >= sources[s].cycle) && w.issue_cycle <= done) cleared = 1;
        end
      if (dram.fetches.exists(line))
        foreach (dram.fetches[line][f]) begin
          tb_fetch_t fetch = dram.fetches[line][f];
          if (!fetch.poison[word] && fetch.cycle > sources[s].cycle && fetch.cycle <= done)
            cleared = 1;
        end
      if (!cleared) return 1;
    end
    return 0;
  endfunction

  // A read issued at issue may be poisoned by any source up to its end that no full-word write
  // certainly performed after the source had replaced before the read was issued
  function bit poison_allowed(line_key_t line, int unsigned word, longint issue, longint done);
    longint unsigned key = word_key(line, word);
    tb_poison_source_t sources[$];
    word_sources(line, word, sources);
    foreach (sources[s]) begin
      bit replaced = 0;
      if (sources[s].cycle > done) continue;
      if (word_clears.exists(key))
        foreach (word_clears[key][c]) begin
          tb_write_record w = writes[word_clears[key][c]];
          if (w.acked && w.issue_cycle >= sources[s].cycle && w.ack_cycle <= issue) replaced = 1;
        end
      if (!replaced) return 1;
    end
    return 0;
  endfunction

  function bit was_injected(line_key_t line, int unsigned word);
    return injected_poison.exists(line) && injected_poison[line][word];
  endfunction

  // Loads
  function void load_done(tb_op op);
    unchecked.push_back(op);
  endfunction

  // Data bits of a poisoned word are meaningless, so only its poison flag is checked
  function void check_load(tb_op op);
    bit [511:0] value;
    longint first = (op.served_from >= 0) ? op.served_from : op.issue_cycle;
    loads_checked++;
    if (op.kind inside {OP_LL, OP_CAS, OP_AMO}) begin
      int unsigned offset = op.addr[OFFSET_W-1:0];
      check_poison(op.kind.name(), op.line, offset / 8, op.poison, first, op.issue_cycle,
                   op.done_cycle);
      value = 512'(op.value);
      if (!op.poison)
        void'(check_bytes(
            $sformatf(
                "%s old value", op.kind.name()
            ),
            op.line,
            offset,
            op.size64 ? 8 : 4,
            value,
            op.issue_cycle,
            op.done_cycle
        ));
    end else if (op.kind == OP_READLINE) begin
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        check_poison("line read", op.line, w, op.line_poison[w], first, op.issue_cycle,
                     op.done_cycle);
        if (!op.line_poison[w])
          void'(check_bytes(
              "line read",
              op.line,
              8 * w,
              8,
              op.line_value >> (64 * w),
              op.issue_cycle,
              op.done_cycle
          ));
      end
    end else begin
      check_poison("load", op.line, op.word, op.poison, first, op.issue_cycle, op.done_cycle);
      value = 512'(op.value);
      if (!op.poison)
        void'(check_bytes(
            $sformatf(
                "load of L1 %0d", op.l1_id
            ),
            op.line,
            8 * op.word,
            8,
            value,
            op.issue_cycle,
            op.done_cycle
        ));
    end
  endfunction

  // Poison travels with the data: a word stays poisoned until all 8 of its bytes are written
  function void check_poison(string what, line_key_t line, int unsigned word, bit poison,
                             longint first, longint issue, longint done);
    touch(line);
    if (poison_required(line, word, first, done)) begin
      poison_required_checks++;
      if (!poison)
        tb_log::error($sformatf(
                      "%s %h word %0d returned without poison (issued %0d, done %0d), but no write of all its bytes followed its poisoning",
                      what,
                      line,
                      word,
                      issue,
                      done
                      ));
    end else if (!poison_allowed(line, word, issue, done)) begin
      poison_clear_checks++;
      if (poison)
        tb_log::error($sformatf(
                      "%s %h word %0d poisoned unexpectedly (issued %0d, done %0d)",
                      what,
                      line,
                      word,
                      issue,
                      done
                      ));
    end
  endfunction

  // Atomics
  function void atomic_issued(tb_op op);
    touch(op.line);
    atomics.push_back(op);
  endfunction

  function void atomic_done(tb_op op);
    int unsigned offset = op.addr[OFFSET_W-1:0];
    int unsigned size = op.size64 ? 8 : 4;
    bit [63:0] old_value = op.value;
    bit [63:0] mask = op.size64 ? '1 : 64'h0000_0000_FFFF_FFFF;
    bit writes_word = 0;
    bit [63:0] new_value;
    foreach (atomics[i]) begin
      if (atomics[i] == op) begin
        atomics.delete(i);
        break;
      end
    end
    if (op.rsp_op == DRSP_ERROR) return;
    if (op.kind != OP_SC) unchecked.push_back(op);

    case (op.kind)
      OP_SC: begin
        writes_word = (op.value[0] == 1'b0);
        new_value   = op.operand;
      end
      OP_CAS: begin
        writes_word = ((old_value ^ op.compare) & mask) == 0;
        new_value   = op.operand;
      end
      OP_AMO: begin
        writes_word = 1;
        new_value   = amo_result(op.amo, old_value, op.operand, op.size64);
      end
      default: writes_word = 0;
    endcase
    if (op.poison) writes_word = 0;
    if (op.kind == OP_SC) check_reservation(op);
    if (op.kind == OP_LL) begin
      reserved_line[op.l1_id]  = op.line;
      reserved_since[op.l1_id] = op.done_cycle;
    end

    // Any AMO clears the reservations of its line, poisoned or not, so it is recorded bytes or no
    if (writes_word || op.kind == OP_AMO) begin
      tb_write_record record = new();
      int unsigned id = writes.size();
      beat_t beat = beat_t'(offset / 16);
      be_t be = '0;
      data_t data = '0;
      for (int b = 0; b < size; b++) begin
        be[(offset%16)+b] = 1;
        data[8*((offset%16)+b)+:8] = new_value[8*b+:8];
      end
      record.issue_cycle = op.issue_cycle;
      record.ack_cycle = op.done_cycle;
      record.acked = 1;
      record.line = op.line;
      if (writes_word && op.kind inside {OP_AMO, OP_CAS}) order_after_source(op, offset, size);
      writes.push_back(record);
      if (writes_word) add_bytes(id, op.line, beat, be, data);
    end
  endfunction

  // An SC may succeed only on the line of its L1's last LL, and not after a write to the line that
  // was certainly performed between the two: sent after the LL's answer, answered before the SC left
  function void check_reservation(tb_op op);
    bit succeeded = op.value[0] == 1'b0 && !op.poison;
    int key = op.l1_id;
    int unsigned word = op.addr[OFFSET_W-1:0] / 8;
    sc_checked++;

    // Only an SC that holds its reservation reads its word, and a poisoned one fails
    if (op.poison) begin
      tb_log::check(op.value[0] == 1'b1, $sformatf("%s answered poisoned with success",
                                                   op.describe()));
      tb_log::check(reserved_line.exists(key) && reserved_line[key] == op.line, $sformatf(
                    "%s answered poisoned without an LL to its line", op.describe()));
    end
    if (succeeded && poison_required(op.line, word, op.issue_cycle, op.done_cycle))
      tb_log::error($sformatf("%s succeeded on a word that must still be poisoned", op.describe()));
    if (succeeded) begin
      if (!reserved_line.exists(key) || reserved_line[key] != op.line) begin
        tb_log::error($sformatf("%s succeeded without an LL to its line", op.describe()));
      end else begin
        foreach (writes[i]) begin
          if (writes[i].line == op.line && writes[i].acked &&
              writes[i].issue_cycle >= reserved_since[key] && writes[i].ack_cycle <= op.issue_cycle) begin
            tb_log::error($sformatf(
                          "%s succeeded although a write of L1 index %0d (issued %0d, answered %0d) came between its LL and the SC",
                          op.describe(),
                          writes[i].l1_index,
                          writes[i].issue_cycle,
                          writes[i].ack_cycle
                          ));
            break;
          end
        end
      end
    end
    reserved_line.delete(key);
    reserved_since.delete(key);
  endfunction

  static function bit [63:0] amo_result(amo_op_e amo, bit [63:0] old_value, bit [63:0] operand,
                                        bit size64);
    bit [63:0] result;
    bit [63:0] a = old_value;
    bit [63:0] b = operand;
    if (!size64) begin
      a = {32'h0, old_value[31:0]};
      b = {32'h0, operand[31:0]};
    end
    case (amo)
      AMO_SWAP: result = b;
      AMO_ADD: result = a + b;
      AMO_AND: result = a & b;
      AMO_OR: result = a | b;
      AMO_XOR: result = a ^ b;
      AMO_MIN:
      result = size64 ?
          (($signed(a) < $signed(b)) ? a : b) : (($signed(a[31:0]) < $signed(b[31:0])) ? a : b);
      AMO_MAX:
      result = size64 ?
          (($signed(a) > $signed(b)) ? a : b) : (($signed(a[31:0]) > $signed(b[31:0])) ? a : b);
      AMO_MINU: result = (a < b) ? a : b;
      AMO_MAXU: result = (a > b) ? a : b;
      default: result = a;
    endcase
    if (!size64) result[63:32] = 0;
    return result;
  endfunction

  // Check loads that no open atomic can still explain
  function void process_checks(bit all);
    longint oldest_atomic = 64'h7FFF_FFFF_FFFF_FFFF;
    foreach (atomics[i])
    if (atomics[i].issue_cycle < oldest_atomic) oldest_atomic = atomics[i].issue_cycle;
    for (int i = 0; i < unchecked.size();) begin
      if (all || unchecked[i].done_cycle < oldest_atomic) begin
        check_load(unchecked[i]);
        unchecked.delete(i);
      end else begin
        i++;
      end
    end
    for (int i = 0; i < unchecked_dma.size();) begin
      if (all || unchecked_dma[i].first_r_valid < oldest_atomic) begin
        check_dma_read(unchecked_dma[i]);
        unchecked_dma.delete(i);
      end else begin
        i++;
      end
    end
    for (int i = 0; i < unchecked_copies.size();) begin
      if (all || unchecked_copies[i].cycle < oldest_atomic) begin
        check_copy(unchecked_copies[i]);
        unchecked_copies.delete(i);
      end else begin
        i++;
      end
    end
  endfunction

  // Quiescent value check of a whole line, poisoned words left out
  function bit check_line(string what, line_key_t line, line_data_t value, line_poison_t poison,
                          longint now);
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      check_poison(what, line, w, poison[w], now, now, now);
      if (!poison[w] && !check_bytes(what, line, 8 * w, 8, value >> (64 * w), now, now)) return 0;
    end
    return 1;
  endfunction
  // DMA writes are recorded at their last W beat with the bytes they change and acknowledged at
  // their B. A write is performed after every earlier write of its AWID, so from its B on the
  // bytes it rewrote can no longer be read from those.
  function int unsigned dma_write_accepted(tb_dma_burst burst, longint cycle);
    tb_write_record record = new();
    int unsigned id = writes.size();
    bit [LINE_BYTES-1:0] mask;
    line_data_t data;
    burst.write_effect(mask, data);
    record.issue_cycle = cycle;
    record.line = burst.line();
    record.dma = 1;
    record.dma_id = burst.id;
    record.dma_mask = mask;
    writes.push_back(record);
    touch(record.line);
    for (int k = 0; k < BEATS; k++)
      add_bytes(id, record.line, beat_t'(k), mask[16*k+:16], data[128*k+:128]);
    return id;
  endfunction

  function void dma_write_acked(int unsigned id, int unsigned earlier[$], longint cycle);
    tb_write_record record = writes[id];
    ack_write(id, cycle);
    foreach (earlier[e]) begin
      tb_write_record older = writes[earlier[e]];
      if (older.line != record.line) continue;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (record.dma_mask[b] && (!older.superseded.exists(b) || older.superseded[b] > cycle))
          older.superseded[b] = cycle;
      end
    end
  endfunction

  // Like a load, a DMA read may see an atomic's value before the atomic has answered, so it is
  // checked once every older atomic has
  function void dma_read_done(tb_dma_burst burst);
    unchecked_dma.push_back(burst);
  endfunction

  // A DMA read takes the line at one point between its AR and its first R beat. Every lane of a
  // beat carries its line beat, and RRESP is SLVERR exactly when an active lane lies in an
  // uncorrectable word, whose data bits are then meaningless.
  function void check_dma_read(tb_dma_burst burst);
    line_key_t line = burst.line();
    longint issue = burst.addr_cycle;
    longint done = burst.first_r_valid;
    touch(line);
    dma_reads_checked++;
    for (int i = 0; i < burst.beats(); i++) begin
      addr_t address = burst.beat_addr(i);
      int unsigned beat = address[5:4];
      be_t lanes = burst.active_lanes(i);
      bit required = 0;
      bit allowed = 0;
      bit maybe[WORDS_PER_BEAT];
      string what = $sformatf("%s beat %0d (address %h)", burst.describe(), i, address);
      for (int w = 0; w < WORDS_PER_BEAT; w++) begin
        int unsigned word = WORDS_PER_BEAT * beat + w;
        maybe[w] = poison_allowed(line, word, issue, done);
        if (lanes[8*w+:8] != 0) begin
          if (poison_required(line, word, issue, done)) required = 1;
          if (maybe[w]) allowed = 1;
        end
      end
      if (required) poison_required_checks++;
      else if (!allowed) poison_clear_checks++;
      case (burst.rresp[i])
        AXI_RESP_OKAY:
        tb_log::check(!required, $sformatf(
                      "%s: RRESP OKAY, expected SLVERR for an active word that must be poisoned",
                      what));
        AXI_RESP_SLVERR:
        tb_log::check(allowed, $sformatf(
                      "%s: RRESP SLVERR, expected OKAY with no active word that may be poisoned",
                      what));
        default:
        tb_log::error($sformatf("%s: RRESP %0d on an accepted read, expected OKAY or SLVERR", what,
                                burst.rresp[i]));
      endcase
      for (int w = 0; w < WORDS_PER_BEAT; w++) begin
        if (maybe[w]) continue;
        if (!check_bytes(
                what,
                line,
                16 * beat + 8 * w,
                8,
                512'(burst.rdata[i] >> (64 * w)),
                issue,
                done,
                1
            ))
          return;
      end
    end
  endfunction

  // From a DMA write's B on, every L1 read sees its bytes, so a copy still held then may only
  // carry values that a read issued at the B may return. An atomic's UPDATE can reach a copy before
  // the atomic answers, so the copy waits for its check like a load.
  function void copy_at_b(string what, l1_id_t l1, line_key_t line, line_data_t data,
                          line_poison_t poison, longint cycle);
    tb_copy_snapshot copy = new();
    copy.what = what;
    copy.l1 = l1;
    copy.line = line;
    copy.data = data;
    copy.poison = poison;
    copy.cycle = cycle;
    unchecked_copies.push_back(copy);
  endfunction

  function void check_copy(tb_copy_snapshot copy);
    for (int b = 0; b < LINE_BYTES; b++) begin
      bit [7:0] value = copy.data[8*b+:8];
      if (copy.poison[b/8]) continue;
      if (!byte_allowed(copy.line, b, value, copy.cycle, copy.cycle)) begin
        tb_log::error($sformatf(
                      "L1 %0d holds line %h with byte %0d = %h at the B of %s (cycle %0d); allowed among: %s",
                      copy.l1, copy.line, b, value, copy.what, copy.cycle,
                      byte_choices(copy.line, b)));
        return;
      end
    end
  endfunction

  // DMA error registers
  function void dma_refused(tb_dma_burst burst);
    if (dma_err_count != 32'hFFFF_FFFF) dma_err_count++;
    dma_err_irq = 1;
    if (dma_err_valid) return;
    dma_err_valid = 1;
    dma_err_addr = burst.addr;
    dma_err_write = burst.write;
    dma_err_slverr = burst.refusal == AXI_RESP_SLVERR;
    dma_err_id = burst.id;
  endfunction

  function void dma_err_clear();
    dma_err_count = 0;
    dma_err_valid = 0;
    dma_err_addr = '0;
    dma_err_write = 0;
    dma_err_slverr = 0;
    dma_err_id = 0;
  endfunction

  function bit [31:0] dma_err_addr_lo();
    return dma_err_addr[31:0];
  endfunction

  function bit [31:0] dma_err_addr_hi();
    bit [31:0] value = '0;
    if (!dma_err_valid) return value;
    value[7:0] = dma_err_addr[39:32];
    value[8] = dma_err_write;
    value[9] = dma_err_slverr;
    value[19:16] = 4'(dma_err_id);
    value[31] = 1;
    return value;
  endfunction
endclass
