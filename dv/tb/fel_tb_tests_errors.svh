// Data errors, directory parity and FULL_INVAL

localparam int unsigned SCRUB_WAIT_LIMIT = 2000;
// Rewrite bound of a scrub on an idle slice, from the last flit of the response
localparam int unsigned SCRUB_IDLE_LIMIT = 32;

// Byte address of 64-bit word w of a line, as the ECC log reports it
function automatic addr_t word_addr(line_key_t line, int unsigned word);
  return line_addr(line) | addr_t'(8 * word);
endfunction

task automatic apb_value(bit [11:0] addr, output bit [31:0] value);
  apb_read(addr, value);
endtask

function automatic logic [ECC_W-1:0] stored_syndrome(line_key_t line, int unsigned word);
  logic [ECC_W-1:0] check;
  logic [WORD_W-1:0] data;
  if (!backdoor_read_code(line, word, check, data)) begin
    tb_log::error($sformatf("backdoor: line %h is not in the slice", line));
    return '0;
  end
  return check ^ fel_secded_pkg::secded_check(data);
endfunction

task automatic expect_log_address(bit [11:0] low, bit [11:0] high, addr_t expected, string name);
  apb_expect(low, expected[31:0], {name, " low"});
  apb_expect(high, 32'(expected[39:32]), {name, " high"});
endtask

// Wait for the scrub to rewrite a word, then check the stored codeword against the corrected data
task automatic wait_scrubbed(line_key_t line, int unsigned word, bit [63:0] corrected,
                             int unsigned limit = SCRUB_WAIT_LIMIT);
  logic [ECC_W-1:0] check;
  logic [WORD_W-1:0] data;
  int unsigned waited = 0;
  while (stored_syndrome(line, word) != 0 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  void'(backdoor_read_code(line, word, check, data));
  tb_log::check(check == fel_secded_pkg::secded_check(data) && data == corrected, $sformatf(
                "line %h word %0d not scrubbed %0d cycles after its correction: stored %h check %h",
                line,
                word,
                waited,
                data,
                check
                ));
endtask

// Single-bit errors in data and check bits: corrected, logged, scrubbed, and silent afterwards
task automatic test_ecc_single_scrub();
  line_list_t lines = pool_of_sets(130, 4, 2);
  bit [31:0] count;
  bit [31:0] after;
  bit [31:0] status;
  start(3, 4);
  apb_write(REG_IRQ_ENABLE, 1 << IRQ_ECC_CORR);
  warm_lines(lines);
  foreach (lines[i]) begin
    int unsigned word = env.rng.below(WORDS_PER_LINE);
    int position = (i == 0) ? 0 : (i == 1) ? WORD_W : (i == 2) ? CODE_W - 1 : -1;
    logic [ECC_W-1:0] syndrome;
    tb_op read;
    apb_value(REG_ECC_CORR_COUNT, count);
    inject_correctable(lines[i], word, position);
    syndrome = stored_syndrome(lines[i], word);
    tb_log::check(syndrome != 0, "injected single-bit error left a clean codeword");

    read = readline_op(lines[i]);
    run_op(probe, read);
    tb_log::check(read.line_poison == 0, $sformatf(
                  "corrected line %h read with poison %b", lines[i], read.line_poison));
    wait_scrubbed(lines[i], word, read.line_value[64*word+:64], SCRUB_IDLE_LIMIT);
    apb_value(REG_ECC_CORR_COUNT, after);
    tb_log::check(after == count + 1, $sformatf(
                  "ECC_CORR_COUNT went from %0d to %0d for one corrected word and its scrub",
                  count,
                  after
                  ));
    expect_log_address(REG_ECC_CORR_ADDR_LO, REG_ECC_CORR_ADDR_HI, word_addr(lines[i], word),
                       "ECC_CORR_ADDR");
    apb_expect(REG_ECC_CORR_SYND, 32'(syndrome), "ECC_CORR_SYND");
    apb_read(REG_IRQ_STATUS, status);
    tb_log::check(status[IRQ_ECC_CORR] && o_irq === 1'b1, $sformatf(
                  "after a correction IRQ_STATUS %h, o_irq %b", status, o_irq));
    apb_write(REG_IRQ_STATUS, 1 << IRQ_ECC_CORR);

    // A second read finds a clean word
    run_op(probe, readline_op(lines[i]));
    apb_expect(REG_ECC_CORR_COUNT, after, "ECC_CORR_COUNT after a read of the scrubbed line");
    apb_read(REG_IRQ_STATUS, status);
    tb_log::check(!status[IRQ_ECC_CORR], "ECC_CORR raised again by a read of a scrubbed line");
  end
  apb_write(REG_IRQ_ENABLE, 0);
  end_checks();
endtask

// One correction, then the slice idles: its scrub must not queue itself again
task automatic test_ecc_single_bit_scrub_once();
  line_key_t line = pool_line(134, 1);
  tb_op read;
  bit [31:0] count;
  bit [31:0] later;
  start(2, 4);
  warm_lines('{line});
  inject_correctable(line, 5);
  read = readline_op(line);
  run_op(probe, read);
  wait_scrubbed(line, 5, read.line_value[64*5+:64], SCRUB_IDLE_LIMIT);
  apb_value(REG_ECC_CORR_COUNT, count);
  wait_cycles(200);
  apb_value(REG_ECC_CORR_COUNT, later);
  tb_log::check(count == 1 && later == 1, $sformatf(
                "ECC_CORR_COUNT %0d after the scrub and %0d after 200 idle cycles, expected 1",
                count,
                later
                ));
  end_checks();
endtask

// Double-bit errors: poisoned word, first-error log, counts on every read, ECC_CLEAR
task automatic test_ecc_double();
  line_list_t lines = pool_of_sets(136, 3, 1);
  logic [ECC_W-1:0] first_syndrome;
  logic [ECC_W-1:0] second_syndrome;
  bit [31:0] status;
  tb_op read;
  tb_op load;
  start(3, 4);
  apb_write(REG_IRQ_ENABLE, 1 << IRQ_ECC_UNCORR);
  warm_lines(lines);

  // First event is held
  inject_uncorrectable(lines[0], 3);
  first_syndrome = stored_syndrome(lines[0], 3);
  read = readline_op(lines[0]);
  run_op(probe, read);
  tb_log::check(read.line_poison == 8'b0000_1000, $sformatf(
                "line with word 3 uncorrectable read with poison %b", read.line_poison));
  apb_expect(REG_ECC_UNCORR_COUNT, 1, "ECC_UNCORR_COUNT after one read");
  apb_expect(REG_ECC_UNCORR_OVERFLOW, 0, "ECC_UNCORR_OVERFLOW after the first event");
  expect_log_address(REG_ECC_UNCORR_ADDR_LO, REG_ECC_UNCORR_ADDR_HI, word_addr(lines[0], 3),
                     "ECC_UNCORR_ADDR");
  apb_expect(REG_ECC_UNCORR_SYND, 32'(first_syndrome), "ECC_UNCORR_SYND");
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_ECC_UNCORR] && o_irq === 1'b1, $sformatf(
                "after an uncorrectable word IRQ_STATUS %h, o_irq %b", status, o_irq));

  // The L1 gets the poison bit with its copy
  load = load_op(lines[0], 3);
  run_op(0, load);
  tb_log::check(load.poison, "load of an uncorrectable word returned without poison");
  apb_expect(REG_ECC_UNCORR_COUNT, 2, "ECC_UNCORR_COUNT after a second read of the word");
  apb_expect(REG_ECC_UNCORR_OVERFLOW, 1, "ECC_UNCORR_OVERFLOW after a second event");

  // A later event counts but leaves the held address
  inject_uncorrectable(lines[1], 6);
  second_syndrome = stored_syndrome(lines[1], 6);
  run_op(probe, readline_op(lines[1]));
  apb_expect(REG_ECC_UNCORR_COUNT, 3, "ECC_UNCORR_COUNT after a second word");
  expect_log_address(REG_ECC_UNCORR_ADDR_LO, REG_ECC_UNCORR_ADDR_HI, word_addr(lines[0], 3),
                     "ECC_UNCORR_ADDR held");
  apb_expect(REG_ECC_UNCORR_SYND, 32'(first_syndrome), "ECC_UNCORR_SYND held");

  // The stored word stays uncorrectable
  tb_log::check(stored_syndrome(lines[0], 3) != 0, "uncorrectable word rewritten clean");

  // ECC_CLEAR with bit 0 low does nothing; with it high it clears and re-arms
  apb_write(REG_ECC_CLEAR, 0);
  apb_expect(REG_ECC_UNCORR_COUNT, 3, "ECC_UNCORR_COUNT after writing ECC_CLEAR with 0");
  apb_write(REG_ECC_CLEAR, 1);
  apb_expect(REG_ECC_UNCORR_COUNT, 0, "ECC_UNCORR_COUNT after ECC_CLEAR");
  expect_log_address(REG_ECC_UNCORR_ADDR_LO, REG_ECC_UNCORR_ADDR_HI, '0,
                     "ECC_UNCORR_ADDR after ECC_CLEAR");
  apb_expect(REG_ECC_UNCORR_SYND, 0, "ECC_UNCORR_SYND after ECC_CLEAR");
  apb_expect(REG_ECC_UNCORR_OVERFLOW, 0, "ECC_UNCORR_OVERFLOW after ECC_CLEAR");
  run_op(probe, readline_op(lines[1]));
  apb_expect(REG_ECC_UNCORR_COUNT, 1, "ECC_UNCORR_COUNT after ECC_CLEAR and a read");
  expect_log_address(REG_ECC_UNCORR_ADDR_LO, REG_ECC_UNCORR_ADDR_HI, word_addr(lines[1], 6),
                     "ECC_UNCORR_ADDR re-armed");
  apb_expect(REG_ECC_UNCORR_SYND, 32'(second_syndrome), "ECC_UNCORR_SYND re-armed");
  apb_expect(REG_ECC_UNCORR_OVERFLOW, 0, "ECC_UNCORR_OVERFLOW after one event since ECC_CLEAR");

  // A partial write keeps the poison, a full-word write removes it
  run_op(1, store_op(lines[1], 3, 16'h000F, random_data()));
  read = readline_op(lines[1]);
  run_op(probe, read);
  tb_log::check(read.line_poison[6], "partial write laundered an uncorrectable word");
  run_op(1, store_op(lines[1], 3, 16'h00FF, random_data()));
  read = readline_op(lines[1]);
  run_op(probe, read);
  tb_log::check(read.line_poison == 0, $sformatf(
                "full-word write left poison %b", read.line_poison));
  apb_write(REG_IRQ_STATUS, 1 << IRQ_ECC_UNCORR);
  apb_write(REG_IRQ_ENABLE, 0);
  end_checks();
endtask

// Poison of one word as the reference model expects it for a finished read, compared with the
// read's result and with what the interface document asks for at this step
task automatic judge_poison(tb_op read, int unsigned word, bit poisoned, string step);
  longint first = read.served_from >= 0 ? read.served_from : read.issue_cycle;
  bit required = env.ref_model.poison_required(read.line, word, first, read.done_cycle);
  bit allowed = env.ref_model.poison_allowed(read.line, word, read.issue_cycle, read.done_cycle);
  bit seen = (read.kind == OP_READLINE) ? read.line_poison[word] : read.poison;
  tb_log::check(required == poisoned && (poisoned || !allowed), $sformatf(
                "%s: reference model expects word %0d of %h %s, the step leaves it %s", step,
                word, read.line, required ? "poisoned" : allowed ? "either way" : "clean",
                poisoned ? "poisoned" : "clean"));
  tb_log::check(seen == required, $sformatf("%s: word %0d of %h read %s, expected %s", step, word,
                                            read.line, seen ? "poisoned" : "clean",
                                            required ? "poisoned" : "clean"));
endtask

task automatic read_judged(line_key_t line, int unsigned word, bit poisoned, string step);
  tb_op read = readline_op(line);
  run_op(probe, read);
  judge_poison(read, word, poisoned, step);
  for (int w = 0; w < WORDS_PER_LINE; w++)
    if (w != word)
      tb_log::check(!read.line_poison[w], $sformatf("%s: word %0d of %h poisoned as well", step, w,
                                                    line));
endtask

// Double-bit errors met by partial and full-word writes, atomics, a scrub and a flush. Each
// result is judged by the reference model's poison rules.
task automatic test_ecc_poison_merge();
  line_list_t lines = pool_of_sets(160, 4, 1);
  line_key_t merge_line = lines[0];
  line_key_t atomic_line = lines[1];
  line_key_t scrub_line = lines[2];
  line_key_t flush_line = lines[3];
  tb_op op;
  tb_op read;
  bit [31:0] corrected;
  bit [31:0] uncorrectable;
  int unsigned waited;
  start(3, 4);
  warm_lines(lines);

  // Merges into word 5 (beat 2, bytes 8 to 15 of the beat)
  inject_uncorrectable(merge_line, 5);
  wait_cycles(POISON_SETTLE + 4);
  read_judged(merge_line, 5, 1, "after the error");
  run_op(0, store_op(merge_line, 2, 16'h0800, random_data()));
  read_judged(merge_line, 5, 1, "after a one-byte write");
  run_op(1, store_op(merge_line, 2, 16'h7F00, random_data()));
  read_judged(merge_line, 5, 1, "after a seven-byte write");
  run_op(0, store_op(merge_line, 2, 16'h0F00, random_data()));
  run_op(1, store_op(merge_line, 2, 16'hF000, random_data()));
  read_judged(merge_line, 5, 1, "after two half-word writes");
  run_op(0, store_op(merge_line, 2, 16'hFF00, random_data()));
  read_judged(merge_line, 5, 0, "after a full-word write");
  op = load_op(merge_line, 5);
  run_op(1, op);
  judge_poison(op, 5, 0, "load after the full-word write");

  // Atomics on word 2 (beat 1, word 0) with a copy held by L1 2, so each one opens a transaction
  run_op(2, load_op(atomic_line, 0));
  inject_uncorrectable(atomic_line, 2);
  wait_cycles(POISON_SETTLE + 4);
  op = atomic_op(OP_LL, atomic_line, 16, 1, AMO_SWAP, 0);
  run_op(1, op);
  judge_poison(op, 2, 1, "LL");
  op = atomic_op(OP_SC, atomic_line, 16, 1, AMO_SWAP, 64'h5C);
  run_op(1, op);
  tb_log::check(op.poison && op.value[0] == 1, $sformatf(
                "SC holding its reservation on a poisoned word: poison %0d result %0d, expected 1 and 1",
                op.poison, op.value[0]));
  op = atomic_op(OP_SC, atomic_line, 16, 1, AMO_SWAP, 64'h5D);
  run_op(1, op);
  tb_log::check(!op.poison && op.value[0] == 1, $sformatf(
                "SC without a reservation: poison %0d result %0d, expected 0 and 1", op.poison,
                op.value[0]));
  op = atomic_op(OP_CAS, atomic_line, 16, 1, AMO_SWAP, 64'h77, 0);
  run_op(0, op);
  judge_poison(op, 2, 1, "64-bit CAS");
  op = atomic_op(OP_CAS, atomic_line, 16, 0, AMO_SWAP, 64'h78, 0);
  run_op(0, op);
  judge_poison(op, 2, 1, "32-bit CAS on the low half");
  op = atomic_op(OP_AMO, atomic_line, 16, 1, AMO_ADD, 1);
  run_op(0, op);
  judge_poison(op, 2, 1, "64-bit AMOADD");
  op = atomic_op(OP_AMO, atomic_line, 20, 0, AMO_OR, 64'h10);
  run_op(1, op);
  judge_poison(op, 2, 1, "32-bit AMOOR on the high half");
  read_judged(atomic_line, 2, 1, "after the atomics");
  run_op(0, store_op(atomic_line, 1, 16'h00FF, random_data()));
  op = atomic_op(OP_AMO, atomic_line, 16, 1, AMO_ADD, 3);
  run_op(1, op);
  judge_poison(op, 2, 0, "AMOADD after a full-word write");
  read_judged(atomic_line, 2, 0, "after the AMO on the rewritten word");

  // A corrected word in the same line queues a scrub, which must write word 6 back poisoned
  apb_value(REG_ECC_CORR_COUNT, corrected);
  apb_value(REG_ECC_UNCORR_COUNT, uncorrectable);
  inject_uncorrectable(scrub_line, 6);
  inject_correctable(scrub_line, 1);
  wait_cycles(POISON_SETTLE + 4);
  read = readline_op(scrub_line);
  run_op(probe, read);
  judge_poison(read, 6, 1, "read that queues the scrub");
  judge_poison(read, 1, 0, "corrected word of the read that queues the scrub");
  wait_scrubbed(scrub_line, 1, read.line_value[64+:64], SCRUB_IDLE_LIMIT);
  tb_log::check(stored_syndrome(scrub_line, 6) != 0, "scrub wrote the poisoned word back clean");
  read_judged(scrub_line, 6, 1, "after the scrub");
  apb_expect(REG_ECC_CORR_COUNT, corrected + 1, "ECC_CORR_COUNT after the scrub and a second read");
  apb_expect(REG_ECC_UNCORR_COUNT, uncorrectable + 2,
             "ECC_UNCORR_COUNT after two reads of the poisoned word");

  // A partial write makes the line dirty, and the flush carries the poison to memory
  inject_uncorrectable(flush_line, 0);
  wait_cycles(POISON_SETTLE + 4);
  run_op(2, store_op(flush_line, 0, 16'h00F0, random_data()));
  apb_write(REG_FLUSH_BASE_LO, line_addr(flush_line));
  apb_write(REG_FLUSH_BASE_HI, 32'(line_addr(flush_line) >> 32));
  apb_write(REG_FLUSH_LIMIT_LO, line_addr(flush_line));
  apb_write(REG_FLUSH_LIMIT_HI, 32'(line_addr(flush_line) >> 32));
  apb_write(REG_FLUSH_CTRL, 3);
  wait_flush_done(waited);
  for (int w = 0; w < WORDS_PER_LINE; w++)
    tb_log::check(env.dram.peek_poison(flush_line)[w] ==
                  env.ref_model.poison_required(flush_line, w, env.now, env.now), $sformatf(
                  "flushed line %h stored poison %b in memory", flush_line,
                  env.dram.peek_poison(flush_line)));
  read_judged(flush_line, 0, 1, "read from memory after the flush");

  $display("MEASURED poison: %0d reads had to be poisoned, %0d had to be clean",
           env.ref_model.poison_required_checks, env.ref_model.poison_clear_checks);
  end_checks();
endtask

// Each error kind sets its own status bit, drives o_irq through its enable and clears by W1C
task automatic test_error_registers();
  line_list_t lines = pool_of_sets(138, 3, 1);
  int unsigned kinds[3] = '{IRQ_ECC_CORR, IRQ_ECC_UNCORR, IRQ_DIR_PARITY};
  bit [31:0] status;
  start(3, 4);
  warm_lines(lines);
  run_op(0, load_op(lines[2], 0));
  foreach (kinds[k]) begin
    case (k)
      0: inject_correctable(lines[0], 1);
      1: inject_uncorrectable(lines[1], 2);
      default: inject_dir_parity(lines[2]);
    endcase
    run_op(probe, readline_op(lines[k]));
    wait_quiet();
    apb_read(REG_IRQ_STATUS, status);
    tb_log::check(status == (1 << kinds[k]), $sformatf(
                  "IRQ_STATUS %h after one event of bit %0d", status, kinds[k]));
    tb_log::check(o_irq === 1'b0, "o_irq high with IRQ_ENABLE clear");
    apb_write(REG_IRQ_ENABLE, ~(1 << kinds[k]));
    tb_log::check(o_irq === 1'b0, "o_irq raised by a disabled status bit");
    apb_write(REG_IRQ_ENABLE, 1 << kinds[k]);
    wait_cycles(1);
    tb_log::check(o_irq === 1'b1, $sformatf("o_irq low with bit %0d enabled and set", kinds[k]));
    apb_write(REG_IRQ_STATUS, 1 << kinds[k]);
    wait_cycles(1);
    tb_log::check(o_irq === 1'b0, $sformatf("o_irq high after bit %0d was cleared", kinds[k]));
    apb_write(REG_IRQ_ENABLE, 0);
  end

  // Counters are read-only, ECC_CLEAR leaves the parity and epoch registers alone
  apb_expect(REG_ECC_CORR_COUNT, 1, "ECC_CORR_COUNT");
  apb_expect(REG_ECC_UNCORR_COUNT, 1, "ECC_UNCORR_COUNT");
  apb_expect(REG_DIR_PARITY_COUNT, 1, "DIR_PARITY_COUNT");
  apb_expect(REG_EPOCH, 1, "EPOCH");
  apb_write(REG_ECC_CORR_COUNT, 0, 1);
  apb_write(REG_ECC_UNCORR_COUNT, 0, 1);
  apb_write(REG_DIR_PARITY_COUNT, 0, 1);
  apb_write(REG_EPOCH, 0, 1);
  apb_write(REG_ECC_UNCORR_OVERFLOW, 0, 1);
  apb_write(REG_ECC_SCRUB_DROP_COUNT, 0, 1);
  apb_expect(REG_ECC_CORR_COUNT, 1, "ECC_CORR_COUNT after a write");
  apb_expect(REG_DIR_PARITY_COUNT, 1, "DIR_PARITY_COUNT after a write");
  apb_write(REG_ECC_CLEAR, 1);
  apb_expect(REG_ECC_CORR_COUNT, 0, "ECC_CORR_COUNT after ECC_CLEAR");
  expect_log_address(REG_ECC_CORR_ADDR_LO, REG_ECC_CORR_ADDR_HI, '0, "ECC_CORR_ADDR after ECC_CLEAR");
  apb_expect(REG_ECC_CORR_SYND, 0, "ECC_CORR_SYND after ECC_CLEAR");
  apb_expect(REG_DIR_PARITY_COUNT, 1, "DIR_PARITY_COUNT after ECC_CLEAR");
  apb_expect(REG_EPOCH, 1, "EPOCH after ECC_CLEAR");
  end_checks();
endtask

// FULL_INVAL messages and answers for one line since a point in the coherence log
task automatic full_invals_since(int unsigned log_start, line_key_t line,
                                 output int unsigned full, output int unsigned other);
  full  = 0;
  other = 0;
  for (int r = log_start; r < env.creq_log.size(); r++) begin
    if (env.creq_log[r].line != line) continue;
    if (env.creq_log[r].op == CREQ_FULL_INVAL) full++;
    else other++;
  end
endtask

// A parity error found by a read, a write, a cleanup and a flush, in both directory modes
task automatic test_dir_parity();
  epoch_t epoch = 0;
  bit [31:0] count;
  bit [31:0] status;
  start(6, 2);
  for (int round = 0; round < 5; round++) begin
    line_key_t line = pool_line(140 + round, 1);
    int unsigned sharers = (round % 2 == 0) ? 2 : 4;
    int unsigned log_start;
    int unsigned full;
    int unsigned other;
    tb_op request;
    for (int s = 0; s < sharers; s++) run_op(s, load_op(line, s));
    wait_quiet();
    apb_value(REG_DIR_PARITY_COUNT, count);
    inject_dir_parity(line);
    log_start = env.creq_log.size();
    case (round)
      0: request = load_op(line, 4);
      1: request = store_op(line, 2, '1, random_data());
      2: request = store_op(line, 0, 16'h0FF0, random_data());
      3: begin
        // The cleanup finds the error, is dropped, and the next request repairs the entry
        env.l1s[0].drop_line(line);
        wait_quiet();
        full_invals_since(log_start, line, full, other);
        tb_log::check(full == 0, "a cleanup that found bad parity started a FULL_INVAL");
        apb_expect(REG_DIR_PARITY_COUNT, count + 1, "DIR_PARITY_COUNT after a cleanup");
        request = load_op(line, 1);
      end
      default: request = null;
    endcase
    if (request != null) begin
      run_op(5, request);
    end else begin
      int unsigned waited;
      apb_write(REG_FLUSH_BASE_LO, line_addr(line));
      apb_write(REG_FLUSH_BASE_HI, 32'(line_addr(line) >> 32));
      apb_write(REG_FLUSH_LIMIT_LO, line_addr(line));
      apb_write(REG_FLUSH_LIMIT_HI, 32'(line_addr(line) >> 32));
      apb_write(REG_FLUSH_CTRL, 3);
      wait_flush_done(waited);
    end
    wait_quiet();
    epoch++;

    full_invals_since(log_start, line, full, other);
    tb_log::check(full == 1 && other == 0, $sformatf(
                  "round %0d: %0d FULL_INVAL and %0d other messages for line %h",
                  round,
                  full,
                  other,
                  line
                  ));
    if (request != null && env.line_full_close.exists(line))
      tb_log::check(request.done_cycle >= env.line_full_close[line], $sformatf(
                    "round %0d: request answered at %0d, before the FULL_INVAL completed at %0d",
                    round,
                    request.done_cycle,
                    env.line_full_close[line]
                    ));
    for (int s = 0; s < 5; s++)
      tb_log::check(!env.l1s[s].holds(line), $sformatf(
                    "round %0d: L1 %0d kept its copy through the FULL_INVAL", round, env.l1s[s].id));
    if (round == 4) begin
      way_t way;
      tb_log::check(!backdoor_find(line, way), "flushed line still in the slice");
    end
    apb_expect(REG_EPOCH, 32'(epoch), "EPOCH");
    apb_read(REG_DIR_PARITY_COUNT, status);
    tb_log::check(status > count, $sformatf(
                  "round %0d: DIR_PARITY_COUNT %0d, was %0d before the error", round, status, count));
    apb_read(REG_IRQ_STATUS, status);
    tb_log::check(status[IRQ_DIR_PARITY], "IRQ_STATUS.DIR_PARITY not set");
    apb_write(REG_IRQ_STATUS, 1 << IRQ_DIR_PARITY);
    check_directory_backdoor();
  end
  end_checks();
endtask

// Finding 1: a Pending L1 answers a FULL_INVAL at once while writes fill the wait buffer
task automatic test_full_inval_pending_read();
  line_key_t line = pool_line(150, 1);
  tb_op slow_read;
  tb_op late_read;
  int unsigned served;
  int unsigned writers = WAIT_N / 2 + 1;
  cfg.store_buffer_depth = 8;
  cfg.core_issue_percent = 100;
  start(3 + writers, 4);
  run_op(0, load_op(line, 0));
  run_op(1, load_op(line, 1));

  // The read of L1 2 is served before the error and delivered long after
  env.l1s[2].response_delay = 1500;
  served = env.served_epochs.exists(line) ? env.served_epochs[line].size() : 0;
  slow_read = load_op(line, 2);
  env.l1s[2].workload.push_back(slow_read);
  for (int waited = 0; waited < 500 && env.served_epochs[line].size() == served; waited++)
    @(posedge clk);
  tb_log::check(env.served_epochs[line].size() == served + 1, "slow read was not served");
  inject_dir_parity(line);

  // Slow flagged answers keep the FULL_INVAL open while three writes per writer arrive
  for (int i = 3; i < 3 + writers; i++) begin
    env.l1s[i].answer_delay = 400;
    for (int k = 0; k < 3; k++) env.l1s[i].workload.push_back(random_store(line, 30));
  end
  wait_cycles(100);
  late_read = load_op(line, 5);
  env.l1s[2].workload.push_back(late_read);
  run_programs();
  tb_log::check(env.covered("request port held with the wait buffer's worth of requests owed") != 0,
                "the wait buffer never filled behind the FULL_INVAL");
  tb_log::check(env.l1s[2].fills_epoch_dropped == 1, $sformatf(
                "L1 2 dropped %0d fills on an older epoch, expected 1",
                env.l1s[2].fills_epoch_dropped
                ));
  tb_log::check(env.full_inval_seen == 1, $sformatf(
                "%0d FULL_INVAL sent for one error", env.full_inval_seen));
  foreach (env.l1s[i]) env.l1s[i].answer_delay = 0;
  env.l1s[2].response_delay = 0;
  end_checks();
endtask

// Model counterexample 1: a read after the FULL_INVAL must not take the old fill
task automatic test_full_inval_stale_fill();
  line_key_t line = pool_line(152, 1);
  tb_op old_read;
  tb_op trigger;
  tb_op write;
  tb_op new_read;
  int unsigned reads_before;
  start(2, 4);
  env.l1s[1].response_delay = 400;
  old_read = load_op(line, 1);
  env.l1s[1].workload.push_back(old_read);
  for (int waited = 0; waited < 300 && !env.served_epochs.exists(line); waited++) @(posedge clk);
  tb_log::check(env.served_epochs.exists(line), "read of L1 B was not served");
  inject_dir_parity(line);

  trigger = load_op(line, 0);
  run_op(0, trigger);
  tb_log::check(env.l1s[1].full_inval_pending == 1,
                "FULL_INVAL did not reach L1 B while its read was pending");
  if (env.l1s[0].holds(line)) env.l1s[0].drop_line(line);
  write = store_op(line, 0, 16'h00FF, random_data());
  run_op(0, write);
  tb_log::check(!old_read.done, "old fill arrived before the write was acknowledged");

  // The new read waits for a read of its own and sees the write
  reads_before = env.l1s[1].reads_sent;
  new_read = load_op(line, 0);
  run_op(1, new_read);
  tb_log::check(env.l1s[1].reads_sent == reads_before + 1, $sformatf(
                "read issued after the FULL_INVAL sent %0d reads",
                env.l1s[1].reads_sent - reads_before
                ));
  tb_log::check(new_read.value == write.data[0][63:0], $sformatf(
                "read after the write's acknowledgment returned %h, written %h",
                new_read.value,
                write.data[0][63:0]
                ));
  tb_log::check(env.l1s[1].fills_epoch_dropped == 1, "old fill was not dropped on its epoch");
  env.l1s[1].response_delay = 0;
  end_checks();
endtask

// Finding 2: a miss whose victim has bad parity, with a read of the victim arriving meanwhile
task automatic test_dir_parity_victim();
  line_list_t resident;
  line_key_t victim;
  tb_op miss;
  tb_op victim_read;
  int unsigned log_start;
  bit found;
  start(4, 4);
  foreach (env.l1s[i]) env.l1s[i].capacity = 32;
  for (int t = 1; t <= WAYS; t++) resident.push_back(pool_line(160, t));
  foreach (resident[i]) begin
    run_op(i % 3, load_op(resident[i], 0));
    if (i % 4 == 0) run_op(3, store_op(resident[i], 1, '1, random_data()));
  end
  wait_quiet();
  foreach (resident[i]) inject_dir_parity(resident[i]);
  foreach (env.l1s[i]) env.l1s[i].answer_delay = 200;

  log_start = env.creq_log.size();
  miss = load_op(pool_line(160, WAYS + 1), 0);
  env.l1s[3].workload.push_back(miss);
  for (int waited = 0; waited < 2000 && !found; waited++) begin
    @(posedge clk);
    for (int r = log_start; r < env.creq_log.size(); r++) begin
      if (env.creq_log[r].op == CREQ_FULL_INVAL) begin
        victim = env.creq_log[r].line;
        found  = 1;
      end
    end
  end
  tb_log::check(found, "miss over a victim with bad parity sent no FULL_INVAL");
  victim_read = load_op(victim, 3);
  env.l1s[3].workload.push_back(victim_read);
  wait_op(miss);
  wait_op(victim_read);
  foreach (env.l1s[i]) env.l1s[i].answer_delay = 0;
  run_programs();
  $display("MEASURED victim FULL_INVAL: miss done %0d cycles and victim read %0d cycles after issue",
           miss.done_cycle - miss.issue_cycle, victim_read.done_cycle - victim_read.issue_cycle);
  end_checks();
endtask

// A second parity error waits while another line's FULL_INVAL is open
task automatic test_dir_parity_second();
  line_list_t lines = pool_of_sets(170, 5, 1);
  tb_op requests[$];
  start(6, 4);
  foreach (lines[i]) begin
    run_op(i % 5, load_op(lines[i], 0));
    run_op((i + 1) % 5, load_op(lines[i], 1));
  end
  wait_quiet();
  foreach (lines[i]) inject_dir_parity(lines[i]);
  env.l1s[0].answer_delay = 200;
  foreach (lines[i]) begin
    tb_op op = (i % 2 == 0) ? load_op(lines[i], 2) : store_op(lines[i], 1, '1, random_data());
    requests.push_back(op);
    env.l1s[5].workload.push_back(op);
  end
  foreach (requests[i]) wait_op(requests[i], 10000);
  env.l1s[0].answer_delay = 0;
  run_programs();
  tb_log::check(env.full_inval_seen == lines.size(), $sformatf(
                "%0d FULL_INVAL for %0d lines with bad parity", env.full_inval_seen, lines.size()));
  foreach (lines[i])
    tb_log::check(env.line_full_close.exists(lines[i]) &&
                      requests[i].done_cycle >= env.line_full_close[lines[i]], $sformatf(
                  "request to line %h answered before its FULL_INVAL completed", lines[i]));
  apb_expect(REG_EPOCH, lines.size(), "EPOCH after one FULL_INVAL per line");
  end_checks();
endtask

// Review finding 1: a parity error while a broadcast invalidation or a FULL_INVAL is open
task automatic test_dir_parity_during_transaction(bit during_full);
  line_key_t line = pool_line(175 + during_full, 1);
  tb_op request;
  tb_op later_read;
  int unsigned log_start;
  creq_op_e awaited;
  bit seen;
  start(5, 2);
  for (int s = 0; s < 3; s++) run_op(s, load_op(line, s));
  wait_quiet();
  env.l1s[0].answer_delay = 300;
  log_start = env.creq_log.size();
  if (during_full) begin
    inject_dir_parity(line);
    request = load_op(line, 3);
  end else begin
    request = store_op(line, 1, '1, random_data());
  end
  env.l1s[3].workload.push_back(request);
  awaited = during_full ? CREQ_FULL_INVAL : CREQ_BCAST_INVAL;
  for (int waited = 0; waited < 2000 && !seen; waited++) begin
    @(posedge clk);
    for (int r = log_start; r < env.creq_log.size(); r++)
    if (env.creq_log[r].line == line && env.creq_log[r].op == awaited) seen = 1;
  end
  tb_log::check(seen, "the transaction never started");

  // The answers in flight meet a fresh parity error
  wait_cycles(20);
  inject_dir_parity(line);
  wait_op(request, 5000);
  env.l1s[0].answer_delay = 0;
  later_read = load_op(line, 4);
  run_op(4, later_read);
  run_programs();
  tb_log::check(env.full_inval_seen >= 1, "the second error never started a FULL_INVAL");
  end_checks();
endtask

// Review finding 2: a range flush over a line with bad parity finishes and empties the range
task automatic test_flush_dir_parity();
  line_list_t lines = pool_of_sets(180, 1, 4);
  int unsigned waited;
  addr_t base;
  addr_t limit;
  start(4, 4);
  base  = line_addr(lines[0]);
  limit = line_addr(lines[3]);
  foreach (lines[i]) run_op(i % 4, load_op(lines[i], 0));
  run_op(1, store_op(lines[2], 0, '1, random_data()));
  wait_quiet();
  inject_dir_parity(lines[2]);
  apb_write(REG_FLUSH_BASE_LO, base[31:0]);
  apb_write(REG_FLUSH_BASE_HI, 32'(base[39:32]));
  apb_write(REG_FLUSH_LIMIT_LO, limit[31:0]);
  apb_write(REG_FLUSH_LIMIT_HI, 32'(limit[39:32]));
  apb_write(REG_FLUSH_CTRL, 3);
  wait_flush_done(waited);
  $display("MEASURED flush over a parity error done %0d cycles after START", waited);
  foreach (lines[i]) begin
    way_t way;
    tb_log::check(!backdoor_find(lines[i], way), $sformatf(
                  "line %h still in the slice after the flush", lines[i]));
    tb_log::check(holder_count(lines[i]) == 0, $sformatf(
                  "line %h still held after the flush", lines[i]));
  end
  tb_log::check(env.full_inval_seen == 1, $sformatf(
                "%0d FULL_INVAL for one line with bad parity", env.full_inval_seen));
  end_checks();
endtask

// Review finding 6: one flipped bit met by reads and a cleanup while another FULL_INVAL runs
task automatic test_dir_parity_count_single_flip();
  line_key_t busy = pool_line(185, 1);
  line_key_t line = pool_line(186, 1);
  bit [31:0] count;
  tb_op first;
  tb_op second;
  start(4, 4);
  run_op(0, load_op(busy, 0));
  run_op(1, load_op(line, 0));
  run_op(2, load_op(line, 1));
  wait_quiet();
  inject_dir_parity(busy);
  inject_dir_parity(line);
  env.l1s[3].answer_delay = 300;
  run_op(3, load_op(busy, 1));
  first = load_op(line, 2);
  env.l1s[0].workload.push_back(first);
  wait_cycles(30);
  if (env.l1s[2].holds(line)) env.l1s[2].drop_line(line);
  second = store_op(line, 2, '1, random_data());
  env.l1s[0].workload.push_back(second);
  wait_op(first, 5000);
  wait_op(second, 5000);
  env.l1s[3].answer_delay = 0;
  run_programs();
  apb_value(REG_DIR_PARITY_COUNT, count);
  $display("MEASURED DIR_PARITY_COUNT %0d for two flipped entries", count);
  tb_log::check(count >= 2, $sformatf("DIR_PARITY_COUNT %0d for two flipped entries", count));
  tb_log::check(env.full_inval_seen == 2, $sformatf(
                "%0d FULL_INVAL for two flipped entries", env.full_inval_seen));
  end_checks();
endtask

// Many corrected words at once overflow the scrub queue; a dropped scrub is corrected next time
task automatic test_scrub_queue_full();
  line_list_t lines = pool_of_sets(190, 12, 1);
  tb_op reads[$];
  int unsigned left = 0;
  bit [31:0] count;
  bit [31:0] after;
  cfg.source_gap_percent = 0;
  cfg.sink_stall_percent = 0;
  cfg.core_issue_percent = 100;
  start(4, 4);
  warm_lines(lines);
  foreach (lines[i]) inject_correctable(lines[i], i % WORDS_PER_LINE);
  foreach (lines[i]) begin
    tb_op read = readline_op(lines[i]);
    reads.push_back(read);
    env.l1s[i%4].workload.push_back(read);
  end
  foreach (reads[i]) wait_op(reads[i]);
  wait_quiet();
  foreach (lines[i]) if (stored_syndrome(lines[i], i % WORDS_PER_LINE) != 0) left++;
  apb_value(REG_ECC_CORR_COUNT, count);
  $display("MEASURED scrub queue: %0d of %0d corrected lines left unscrubbed", left, lines.size());
  tb_log::check(count == lines.size(), $sformatf(
                "ECC_CORR_COUNT %0d after %0d corrected words", count, lines.size()));
  tb_log::check(left != 0, "twelve corrections at once never filled the scrub queue");
  apb_expect(REG_ECC_SCRUB_DROP_COUNT, left, "ECC_SCRUB_DROP_COUNT, one per line left unscrubbed");

  // The next read of each line left corrects again and scrubs it
  foreach (lines[i]) begin
    if (stored_syndrome(lines[i], i % WORDS_PER_LINE) == 0) continue;
    begin
      tb_op read = readline_op(lines[i]);
      run_op(probe, read);
      wait_scrubbed(lines[i], i % WORDS_PER_LINE, read.line_value[64*(i%WORDS_PER_LINE)+:64]);
    end
  end
  apb_value(REG_ECC_CORR_COUNT, after);
  tb_log::check(after == count + left, $sformatf(
                "ECC_CORR_COUNT %0d after reading the %0d unscrubbed lines again, was %0d",
                after,
                left,
                count
                ));
  apb_expect(REG_ECC_SCRUB_DROP_COUNT, left, "ECC_SCRUB_DROP_COUNT after the reads one at a time");
  apb_write(REG_ECC_CLEAR, 1);
  apb_expect(REG_ECC_SCRUB_DROP_COUNT, 0, "ECC_SCRUB_DROP_COUNT after ECC_CLEAR");
  end_checks();
endtask

// Random traffic at twelve L1s with rare injected errors of every kind
task automatic test_error_random(int unsigned threshold);
  line_key_t pool[$];
  int unsigned injected[3];
  cfg.l1_drop_permille = 2;
  pool = pool_of_sets(9, 2, 20);
  start(12, threshold);
  for (int i = 0; i < 12; i++) random_program(i, 250, pool, 40, 30);
  while (!env.quiet() && tb_log::errors == 0) begin
    line_key_t line = pool[env.rng.below(pool.size())];
    way_t way;
    int unsigned kind;
    wait_cycles(env.rng.between(200, 1200));
    if (!backdoor_find(line, way)) continue;
    // A parity and an uncorrectable error first, then mostly correctable ones
    if (injected[2] == 0) kind = 2;
    else if (injected[1] == 0) kind = 0;
    else kind = env.rng.below(10);
    case (kind)
      0, 1: begin
        inject_uncorrectable(line, env.rng.below(WORDS_PER_LINE));
        injected[1]++;
      end
      2, 3: begin
        inject_dir_parity(line);
        injected[2]++;
      end
      default: begin
        inject_correctable(line, env.rng.below(WORDS_PER_LINE));
        injected[0]++;
      end
    endcase
  end
  run_programs();
  $display("MEASURED injected %0d correctable, %0d uncorrectable and %0d parity errors, %0d FULL_INVAL",
           injected[0], injected[1], injected[2], env.full_inval_seen);
  tb_log::check(injected[2] != 0 && injected[1] != 0, "the run injected too few errors");
  end_checks();
endtask

// A plain cleanup still queued in the slice when its sender answers a FULL_INVAL of the line.
// L1 1 drops four or seven lines and writes them again at intervals, so their cleanups wait one
// after another behind the write waves and keep the cleanup of the parity line from L1 0 in the
// ingress queue or, behind seven, in the sink queue while the FULL_INVAL round trip completes.
// The offsets change from round to round.
task automatic test_full_inval_queued_cleanup();
  int unsigned rounds = 64;
  cfg.hop_min = 1;
  cfg.hop_max = 1;
  cfg.source_gap_percent = 0;
  cfg.sink_stall_percent = 0;
  cfg.core_issue_percent = 100;
  cfg.l1_capacity = 8;
  start(2, 2);
  for (int round = 0; round < rounds; round++) begin
    line_key_t line = pool_line(8 * round, 1);
    line_key_t blockers[$];
    int unsigned blocking = (round % 2 == 0) ? 4 : 7;
    int unsigned drop_at = 2 + (round / 2) % 3 + (blocking - 4) + round / 32;
    int unsigned write_at = (round / 6) % 8;
    int unsigned log_start;
    int unsigned full;
    int unsigned other;
    for (int k = 0; k < blocking; k++) blockers.push_back(pool_line(8 * round + 1 + k, 1));

    // Copies: the parity line in L1 0, the blocking lines in L1 1
    run_op(0, load_op(line, 0));
    foreach (blockers[k]) run_op(1, load_op(blockers[k], k % WORDS_PER_LINE));
    wait_quiet();
    inject_dir_parity(line);
    log_start = env.creq_log.size();

    // Drops, then writes four cycles apart, with the drop of the parity line and its write
    foreach (blockers[k]) env.l1s[1].drop_line(blockers[k]);
    for (int cycle = 0; cycle < 4 * blocking; cycle++) begin
      if (cycle % 4 == 0)
        env.l1s[1].workload.push_back(store_op(blockers[cycle/4], 0, 16'h00FF, random_data()));
      if (cycle == drop_at) env.l1s[0].drop_line(line);
      if (cycle == write_at)
        env.l1s[1].workload.push_back(store_op(line, 1, 16'h00FF, random_data()));
      wait_cycles(1);
    end
    run_programs();

    full_invals_since(log_start, line, full, other);
    tb_log::check(full == 1 && other == 0, $sformatf(
                  "round %0d: %0d FULL_INVAL and %0d other messages for line %h",
                  round,
                  full,
                  other,
                  line
                  ));
    check_protocol_errors(0);
    if (tb_log::errors != 0) break;
  end
  $display("MEASURED FULL_INVAL closed %0d times with a plain cleanup of its line in the ingress queue and %0d times in the sink queue",
           full_queued_ingress_seen, full_queued_sink_seen);
  tb_log::check(full_queued_ingress_seen != 0 && full_queued_sink_seen != 0,
                "no FULL_INVAL closed while a plain cleanup of its line was queued in each queue");
  end_checks();
endtask
