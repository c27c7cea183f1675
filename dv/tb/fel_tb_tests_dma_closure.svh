// DMA port: ECC log of merged writes, cost of partial writes, scrub and wait bounds

// ECC registers and the ECC bits of IRQ_STATUS against the log model
task automatic check_ecc_registers(string when);
  tb_ecc_log ecc = env.ref_model.ecc;
  bit [31:0] status;
  apb_expect(REG_ECC_CORR_COUNT, ecc.corr_count, {"ECC_CORR_COUNT ", when});
  expect_log_address(REG_ECC_CORR_ADDR_LO, REG_ECC_CORR_ADDR_HI, ecc.corr_addr,
                     {"ECC_CORR_ADDR ", when});
  apb_expect(REG_ECC_CORR_SYND, ecc.corr_synd, {"ECC_CORR_SYND ", when});
  apb_expect(REG_ECC_UNCORR_COUNT, ecc.uncorr_count, {"ECC_UNCORR_COUNT ", when});
  expect_log_address(REG_ECC_UNCORR_ADDR_LO, REG_ECC_UNCORR_ADDR_HI, ecc.uncorr_addr,
                     {"ECC_UNCORR_ADDR ", when});
  apb_expect(REG_ECC_UNCORR_SYND, ecc.uncorr_synd, {"ECC_UNCORR_SYND ", when});
  apb_expect(REG_ECC_UNCORR_OVERFLOW, 32'(ecc.uncorr_overflow), {"ECC_UNCORR_OVERFLOW ", when});
  apb_expect(REG_ECC_SCRUB_DROP_COUNT, ecc.scrub_drops, {"ECC_SCRUB_DROP_COUNT ", when});
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(status[IRQ_ECC_CORR] == ecc.corr_irq && status[IRQ_ECC_UNCORR] == ecc.uncorr_irq,
                $sformatf("IRQ_STATUS ECC_CORR %0d ECC_UNCORR %0d %s, expected %0d and %0d",
                          status[IRQ_ECC_CORR], status[IRQ_ECC_UNCORR], when, ecc.corr_irq,
                          ecc.uncorr_irq));
endtask

task automatic ecc_clear();
  apb_write(REG_ECC_CLEAR, 1);
  apb_write(REG_IRQ_STATUS, (1 << IRQ_ECC_CORR) | (1 << IRQ_ECC_UNCORR));
  env.ref_model.ecc.clear();
  env.ref_model.ecc.corr_irq = 0;
  env.ref_model.ecc.uncorr_irq = 0;
endtask

// On an idle slice, a corrected word is written back within 32 cycles of the last flit of the
// response that met it, here the B
task automatic expect_rewritten(tb_dma_burst write, line_key_t line, int unsigned word,
                                string step);
  while (stored_syndrome(line, word) != 0 && env.now - write.done_cycle < SCRUB_IDLE_LIMIT &&
         tb_log::errors == 0)
    @(posedge clk);
  tb_log::check(stored_syndrome(line, word) == 0, $sformatf(
                "%s: word %0d of %h still has syndrome %h %0d cycles after the B", step, word,
                line, stored_syndrome(line, word), env.now - write.done_cycle));
endtask

function automatic tb_dma_burst dma_bytes(line_key_t line, int unsigned offset, int unsigned beats,
                                          int unsigned size, int unsigned id);
  return dma_burst(1, line_addr(line) | addr_t'(offset), beats, size, AXI_BURST_INCR, id);
endfunction

// Partial DMA writes into words with a double-bit and a single-bit error: the ECC log counts every
// word of the line that the write reads, poison stays until all 8 bytes are written, and a
// corrected word is written back
task automatic test_dma_ecc_merge_log();
  line_list_t lines = pool_of_sets(184, 3, 1);
  line_key_t poisoned = lines[0];
  line_key_t corrected = lines[1];
  line_key_t mixed = lines[2];
  logic [ECC_W-1:0] syndrome;
  logic [ECC_W-1:0] second;
  bit [1:0] expected[$];
  tb_dma_burst write;
  tb_dma_burst read;
  cfg.dma_rready_percent = 100;
  cfg.dma_bready_percent = 100;
  cfg.dma_gap_percent = 0;
  start(2, 4);
  warm_lines(lines);
  ecc_clear();
  check_ecc_registers("after ECC_CLEAR");

  // Two bytes of word 5 (0x28 to 0x2F) over a double-bit error
  inject_uncorrectable(poisoned, 5);
  syndrome = stored_syndrome(poisoned, 5);
  wait_cycles(POISON_SETTLE + 4);
  write = dma_bytes(poisoned, 'h2D, 2, 0, 1);
  dma_run(write);
  env.ref_model.ecc.uncorrectable(word_addr(poisoned, 5), 32'(syndrome));
  check_ecc_registers("after a two-byte DMA write into an uncorrectable word");
  read = dma_line_read(poisoned, 2);
  dma_run(read);
  rresp_list(BEATS, 2, expected);
  expect_rresp(read, expected, "DMA read after a two-byte write into an uncorrectable word");
  env.ref_model.ecc.uncorrectable(word_addr(poisoned, 5), 32'(stored_syndrome(poisoned, 5)));
  check_ecc_registers("after a DMA read of the word kept poisoned");

  // All eight bytes of the word in one beat: the write still reads the poisoned word
  write = dma_bytes(poisoned, 'h28, 1, 3, 3);
  second = stored_syndrome(poisoned, 5);
  tb_log::check(second != 0, "poisoned word stored clean after a two-byte DMA write");
  dma_run(write);
  env.ref_model.ecc.uncorrectable(word_addr(poisoned, 5), 32'(second));
  check_ecc_registers("after a DMA write of all 8 bytes of an uncorrectable word");
  read = dma_line_read(poisoned, 2);
  dma_run(read);
  rresp_list(BEATS, BEATS, expected);
  expect_rresp(read, expected, "DMA read after the uncorrectable word was written whole");
  tb_log::check(stored_syndrome(poisoned, 5) == 0,
                "word written whole by DMA still stored with an error");
  check_ecc_registers("after a DMA read of the word written whole");

  // Three bytes of word 2 (0x10 to 0x17) over a single-bit error
  ecc_clear();
  inject_correctable(corrected, 2);
  syndrome = stored_syndrome(corrected, 2);
  write = dma_bytes(corrected, 'h13, 3, 0, 5);
  dma_run(write);
  expect_rewritten(write, corrected, 2, "three-byte DMA write into a corrected word");
  env.ref_model.ecc.corrected(word_addr(corrected, 2), 32'(syndrome));
  check_ecc_registers("after a three-byte DMA write into a corrected word");
  read = dma_line_read(corrected, 6);
  dma_run(read);
  rresp_list(BEATS, BEATS, expected);
  expect_rresp(read, expected, "DMA read after a three-byte write into a corrected word");
  check_ecc_registers("after a DMA read of the rewritten word");

  // All eight bytes of word 3 (0x18 to 0x1F) in two 4-byte beats over a single-bit error
  inject_correctable(corrected, 3);
  syndrome = stored_syndrome(corrected, 3);
  write = dma_bytes(corrected, 'h18, 2, 2, 7);
  dma_run(write);
  expect_rewritten(write, corrected, 3, "DMA write of all 8 bytes of a corrected word");
  env.ref_model.ecc.corrected(word_addr(corrected, 3), 32'(syndrome));
  check_ecc_registers("after a DMA write of all 8 bytes of a corrected word");
  read = dma_line_read(corrected, 6);
  dma_run(read);
  expect_rresp(read, expected, "DMA read after a corrected word was written whole");
  check_ecc_registers("after a DMA read of the word written whole");

  // One beat of word 4 beside a double-bit error in word 6 and a single-bit error in word 1: both
  // are logged by the write, word 1 is written back and word 6 stays poisoned
  inject_uncorrectable(mixed, 6);
  syndrome = stored_syndrome(mixed, 6);
  inject_correctable(mixed, 1);
  second = stored_syndrome(mixed, 1);
  wait_cycles(POISON_SETTLE + 4);
  write = dma_bytes(mixed, 'h20, 1, 4, 9);
  write.wstrb[0] = 16'h00FF;
  dma_run(write);
  expect_rewritten(write, mixed, 1, "partial DMA write beside a corrected word");
  env.ref_model.ecc.uncorrectable(word_addr(mixed, 6), 32'(syndrome));
  env.ref_model.ecc.corrected(word_addr(mixed, 1), 32'(second));
  check_ecc_registers("after a partial DMA write beside a corrected and an uncorrectable word");
  tb_log::check(stored_syndrome(mixed, 6) != 0,
                "uncorrectable word beside a partial DMA write stored clean");
  read_judged(mixed, 6, 1, "after a partial DMA write beside the uncorrectable word");
  env.ref_model.ecc.uncorrectable(word_addr(mixed, 6), 32'(stored_syndrome(mixed, 6)));
  check_ecc_registers("after an L1 read of the line");
  end_checks();
endtask
