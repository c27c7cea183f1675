// Helpers shared by the tests

localparam int unsigned APB_WAIT_LIMIT = 16;
localparam int unsigned QUIET_HOLD = 64;
localparam int unsigned PROBE_ID = 511;
localparam int unsigned OP_WAIT_DEFAULT = 20000;

int unsigned probe;
int unsigned directory_probes_mode0;
int unsigned directory_probes_mode1;

function automatic int unsigned plus_value(string name, int unsigned fallback);
  int unsigned value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk);
endtask

task automatic wait_until(longint cycle);
  while (env.now < cycle) @(posedge clk);
endtask

// APB4 transfer; sampled at the edge that ends the access phase
task automatic apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                          output bit error);
  int unsigned waited = 0;
  @(posedge clk);
  apb_psel <= 1;
  apb_penable <= 0;
  apb_pwrite <= write;
  apb_paddr <= addr;
  apb_pwdata <= wdata;
  @(posedge clk);
  apb_penable <= 1;
  @(posedge clk);
  while (o_apb_pready !== 1'b1 && waited < APB_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (o_apb_pready !== 1'b1)
    tb_log::error($sformatf("APB: no PREADY within %0d cycles at %h", APB_WAIT_LIMIT, addr));
  rdata = o_apb_prdata;
  error = (o_apb_pslverr === 1'b1);
  if (!write && $isunknown(o_apb_prdata))
    tb_log::error($sformatf("APB: unknown read data at %h", addr));
  apb_psel <= 0;
  apb_penable <= 0;
endtask

task automatic apb_write(bit [11:0] addr, bit [31:0] data, bit expect_error = 0);
  bit [31:0] unused;
  bit error;
  apb_access(1, addr, data, unused, error);
  tb_log::check(error == expect_error, $sformatf(
                "APB write %h to %h: PSLVERR %0d, expected %0d", data, addr, error, expect_error));
endtask

task automatic apb_read(bit [11:0] addr, output bit [31:0] data);
  bit error;
  apb_access(0, addr, 0, data, error);
  tb_log::check(!error, $sformatf("APB read of %h answered PSLVERR", addr));
endtask

task automatic apb_expect(bit [11:0] addr, bit [31:0] expected, string name);
  bit [31:0] data;
  apb_read(addr, data);
  tb_log::check(data === expected, $sformatf("%s read %h, expected %h", name, data, expected));
endtask

// Reset with every model, then wait for the array clear
task automatic reset_slice(int unsigned cycles = 4);
  @(posedge clk);
  rst_n <= 0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1;
  wait_ready();
endtask

task automatic wait_ready();
  int unsigned waited = 0;
  @(posedge clk);
  while (!env.ready_seen && waited < SETS + 128) begin
    @(posedge clk);
    waited++;
  end
  tb_log::check(env.ready_seen, $sformatf("slice not ready %0d cycles after reset", waited));
endtask

// L1 ids spread over the id space; the probe L1 is always last
task automatic build_l1s(int unsigned count);
  for (int i = 0; i < count; i++) void'(env.add_l1(l1_id_t'((i * 37 + (i / 4) * 11) % 510)));
  probe = env.l1s.size();
  void'(env.add_l1(l1_id_t'(PROBE_ID)));
  env.l1s[probe].capacity = 2;
endtask

task automatic start(int unsigned count, int unsigned threshold);
  build_l1s(count);
  reset_slice();
  configure(threshold);
endtask

task automatic configure(int unsigned threshold);
  apb_write(REG_THRESHOLD, threshold);
  apb_write(REG_L1_PRESENT, env.l1s.size());
  apb_expect(REG_THRESHOLD, threshold, "THRESHOLD");
  apb_expect(REG_L1_PRESENT, env.l1s.size(), "L1_PRESENT");
endtask

task automatic wait_op(tb_op op, int unsigned limit = OP_WAIT_DEFAULT);
  int unsigned waited = 0;
  while (!op.done && waited < limit && tb_log::errors == 0) begin
    @(posedge clk);
    waited++;
  end
  if (!op.done && tb_log::errors == 0)
    tb_log::error($sformatf(
                  "%s not done after %0d cycles:%s", op.describe(), limit, env.outstanding_summary()
                  ));
endtask

task automatic run_op(int unsigned l1, tb_op op, int unsigned limit = OP_WAIT_DEFAULT);
  env.l1s[l1].workload.push_back(op);
  wait_op(op, limit);
endtask

task automatic wait_quiet(int unsigned limit = 200000);
  int unsigned calm = 0;
  int unsigned waited = 0;
  while (calm < QUIET_HOLD && waited < limit && tb_log::errors == 0) begin
    @(posedge clk);
    waited++;
    if (env.quiet()) calm++;
    else calm = 0;
  end
  if (calm < QUIET_HOLD && tb_log::errors == 0)
    tb_log::error($sformatf(
                  "traffic did not drain within %0d cycles:%s", limit, env.outstanding_summary()));
endtask

// Operations
function automatic line_key_t pool_line(int unsigned set, int unsigned tag);
  return make_line(tag_t'(tag), set_t'(set), cfg.slice_id);
endfunction

function automatic tb_op load_op(line_key_t line, int unsigned word);
  tb_op op = new(OP_LOAD);
  op.line = line;
  op.word = word;
  return op;
endfunction

function automatic tb_op fence_op();
  tb_op op = new(OP_FENCE);
  return op;
endfunction

function automatic tb_op readline_op(line_key_t line);
  tb_op op = new(OP_READLINE);
  op.line = line;
  op.drop_after = 1;
  return op;
endfunction

function automatic tb_op store_op(line_key_t line, beat_t beat, be_t be, data_t data);
  tb_op op = new(OP_STORE);
  op.line = line;
  op.parts = 1;
  op.beat[0] = beat;
  op.be[0] = be;
  op.data[0] = data;
  return op;
endfunction

function automatic tb_op store2_op(line_key_t line, beat_t beat0, be_t be0, data_t data0,
                                   beat_t beat1, be_t be1, data_t data1);
  tb_op op = store_op(line, beat0, be0, data0);
  op.parts   = 2;
  op.beat[1] = beat1;
  op.be[1]   = be1;
  op.data[1] = data1;
  return op;
endfunction

function automatic data_t random_data();
  return {env.rng.next64(), env.rng.next64()};
endfunction

function automatic tb_op random_store(line_key_t line, int unsigned two_percent);
  beat_t first = beat_t'(env.rng.below(BEATS));
  be_t   be = env.rng.chance(30) ? '1 : be_t'(env.rng.next());
  if (be == 0) be = 16'h00FF;
  if (env.rng.chance(two_percent)) begin
    beat_t second = beat_t'((first + 1 + env.rng.below(BEATS - 1)) % BEATS);
    be_t   be_second = env.rng.chance(30) ? '1 : be_t'(env.rng.next());
    return store2_op(line, first, be, random_data(), second, be_second, random_data());
  end
  return store_op(line, first, be, random_data());
endfunction

function automatic tb_op atomic_op(core_op_e kind, line_key_t line, int unsigned offset, bit size64,
                                   amo_op_e amo, bit [63:0] operand, bit [63:0] compare = 0);
  tb_op op = new(kind);
  op.addr = line_addr(line) | addr_t'(offset);
  op.line = line;
  op.size64 = size64;
  op.amo = amo;
  op.operand = operand;
  op.compare = compare;
  return op;
endfunction

function automatic void random_program(int unsigned l1, int unsigned count, line_key_t pool[$],
                                       int unsigned store_percent, int unsigned two_percent,
                                       int unsigned atomic_percent = 0);
  for (int i = 0; i < count; i++) begin
    line_key_t line = pool[env.rng.below(pool.size())];
    if (env.rng.chance(atomic_percent)) env.l1s[l1].workload.push_back(random_atomic(line));
    else if (env.rng.chance(store_percent))
      env.l1s[l1].workload.push_back(random_store(line, two_percent));
    else env.l1s[l1].workload.push_back(load_op(line, env.rng.below(WORDS_PER_LINE)));
  end
endfunction

// CAS compares with a small value so that some of them match counters kept small
function automatic tb_op random_atomic(line_key_t line);
  bit size64 = env.rng.chance(50);
  int unsigned offset = size64 ? 8 * env.rng.below(8) : 4 * env.rng.below(16);
  core_op_e kinds[4] = '{OP_LL, OP_SC, OP_CAS, OP_AMO};
  core_op_e kind = kinds[env.rng.below(4)];
  bit [63:0] operand = env.rng.chance(50) ? 64'(env.rng.below(4)) : env.rng.next64();
  return atomic_op(
      kind, line, offset, size64, amo_op_e'(env.rng.below(9)), operand, 64'(env.rng.below(4))
  );
endfunction

function automatic line_list_t pool_of_sets(int unsigned first_set, int unsigned sets,
                                            int unsigned tags);
  line_list_t pool;
  for (int s = 0; s < sets; s++)
  for (int t = 1; t <= tags; t++) pool.push_back(pool_line(first_set + 7 * s, t));
  return pool;
endfunction

function automatic int unsigned holder_count(line_key_t line);
  int unsigned count = 0;
  foreach (env.l1s[i]) if (env.l1s[i].holds(line)) count++;
  return count;
endfunction

// A write from the probe must reach exactly the copies the models hold; one line at a time,
// because a probe write that misses evicts another line
task automatic directory_probe();
  line_key_t lines[$];
  foreach (env.ref_model.touched[line]) lines.push_back(line);
  foreach (lines[i]) begin
    int unsigned updates[$];
    int unsigned expected[$];
    int unsigned bcasts = 0;
    int unsigned others = 0;
    int unsigned log_start = env.creq_log.size();
    tb_op store;
    foreach (env.l1s[k]) if (env.l1s[k].holds(lines[i])) expected.push_back(env.l1s[k].id);
    store = store_op(lines[i], 3, 16'hFF00, random_data());
    run_op(probe, store);
    for (int r = log_start; r < env.creq_log.size(); r++) begin
      tb_creq_record record = env.creq_log[r];
      if (record.line != lines[i]) continue;
      if (record.op == CREQ_UPDATE) updates.push_back(record.dst);
      else if (record.op == CREQ_BCAST_INVAL) bcasts++;
      else others++;
    end
    updates.sort();
    expected.sort();
    if (bcasts != 0) begin
      directory_probes_mode1++;
      tb_log::check(bcasts == 1 && updates.size() == 0 && others == 0 && expected.size() != 0,
                    $sformatf(
                    "probe write to %h: %0d BCAST_INVAL, %0d UPDATE, %0d other, %0d copies held",
                    lines[i],
                    bcasts,
                    updates.size(),
                    others,
                    expected.size()
                    ));
    end else begin
      directory_probes_mode0++;
      tb_log::check(same_ids(updates, expected) && others == 0, $sformatf(
                    "probe write to %h: UPDATE to %p and %0d other messages, copies held by %p",
                    lines[i],
                    updates,
                    others,
                    expected
                    ));
    end
  end
  $display("directory probe: %0d lines, %0d in multicast mode, %0d in broadcast mode",
           lines.size(), directory_probes_mode0, directory_probes_mode1);
endtask

function automatic bit same_ids(int unsigned a[$], int unsigned b[$]);
  if (a.size() != b.size()) return 0;
  foreach (a[i]) if (a[i] != b[i]) return 0;
  return 1;
endfunction

// Read every touched line back from the slice and compare it with the model and the copies
task automatic readback_all();
  line_key_t lines[$];
  tb_op reads[$];
  foreach (env.ref_model.touched[line]) lines.push_back(line);
  foreach (lines[i]) begin
    reads.push_back(readline_op(lines[i]));
    env.l1s[probe].workload.push_back(reads[i]);
  end
  foreach (reads[i]) wait_op(reads[i]);
  wait_quiet();
  env.ref_model.process_checks(1);
  foreach (reads[i]) begin
    void'(env.ref_model.check_line(
        "final read", lines[i], reads[i].line_value, reads[i].line_poison, env.now
    ));
    foreach (env.l1s[k]) begin
      if (env.l1s[k].holds(lines[i])) begin
        tb_l1_line  copy = env.l1s[k].lines[lines[i]];
        line_data_t meaningful = '1;
        line_poison_t later_poison = '0;
        for (int w = 0; w < WORDS_PER_LINE; w++) begin
          if (reads[i].line_poison[w]) meaningful[64*w+:64] = '0;
          if (env.ref_model.was_injected(lines[i], w) && !copy.poison[w]) later_poison[w] = 1;
        end
        tb_log::check(
            ((copy.data ^ reads[i].line_value) & meaningful) == 0 &&
                          (copy.poison | later_poison) == (reads[i].line_poison | later_poison),
            $sformatf(
            "L1 %0d copy of %h differs from the slice:\n  copy  %h poison %b\n  slice %h poison %b",
            env.l1s[k].id,
            lines[i],
            copy.data,
            copy.poison,
            reads[i].line_value,
            reads[i].line_poison
            ));
      end
    end
  end
  $display("readback: %0d lines compared", lines.size());
endtask

task automatic check_protocol_errors(int unsigned expected = 0);
  bit [31:0] count;
  bit [31:0] status;
  apb_read(REG_PROTO_ERR_COUNT, count);
  apb_read(REG_IRQ_STATUS, status);
  tb_log::check(count == expected, $sformatf("PROTO_ERR_COUNT %0d, expected %0d", count, expected));
  tb_log::check(
      status[IRQ_PROTO_ERR] == (expected != 0), $sformatf(
      "IRQ_STATUS.PROTO_ERR %0d with %0d protocol errors expected", status[IRQ_PROTO_ERR], expected
      ));
endtask

// Lines whose directory entry still has a parity error are read once, which must repair them
task automatic repair_directory();
  line_key_t lines[$];
  foreach (env.ref_model.touched[line]) lines.push_back(line);
  foreach (lines[i]) begin
    way_t way;
    if (backdoor_find(lines[i], way) && !dir_parity_good(backdoor_dir(line_set(lines[i]), way))) begin
      int unsigned sent = env.full_inval_seen;
      run_op(probe, readline_op(lines[i]));
      wait_quiet();
      tb_log::check(env.full_inval_seen == sent + 1, $sformatf(
                    "read of line %h with a directory parity error sent %0d FULL_INVAL",
                    lines[i],
                    env.full_inval_seen - sent
                    ));
    end
  end
endtask

// Every directory entry of a cached line must name exactly the copies held, with good parity,
// and no L1 may hold a line that the slice does not
task automatic check_directory_backdoor();
  line_key_t lines[$];
  int unsigned entries = 0;
  foreach (env.ref_model.touched[line]) lines.push_back(line);
  foreach (lines[i]) begin
    way_t way;
    int unsigned holders[$];
    foreach (env.l1s[k]) if (env.l1s[k].holds(lines[i])) holders.push_back(env.l1s[k].id);
    if (!backdoor_find(lines[i], way)) begin
      tb_log::check(holders.size() == 0, $sformatf(
                    "line %h is not in the slice but held by L1s %p", lines[i], holders));
      continue;
    end
    entries++;
    begin
      dir_entry_t entry = backdoor_dir(line_set(lines[i]), way);
      int unsigned pointers[$];
      tb_log::check(dir_parity_good(entry), $sformatf(
                    "line %h: directory entry %h has bad parity at the end", lines[i], entry));
      tb_log::check(entry.count == holders.size(), $sformatf(
                    "line %h: directory count %0d, mode %0d, but %0d copies held by %p",
                    lines[i],
                    entry.count,
                    entry.mode,
                    holders.size(),
                    holders
                    ));
      if (entry.mode == 0 && entry.count <= PTR_N) begin
        for (int p = 0; p < entry.count; p++) pointers.push_back(entry.ptr[p]);
        pointers.sort();
        holders.sort();
        tb_log::check(same_ids(pointers, holders), $sformatf(
                      "line %h: directory points to %p, copies held by %p", lines[i], pointers,
                      holders));
      end
    end
  end
  $display("directory backdoor: %0d cached lines checked", entries);
endtask

task automatic end_checks(bit probe_directory = 1, int unsigned protocol_errors = 0);
  if (tb_log::errors != 0) return;

  // Own drops would race the probe writes below
  cfg.l1_drop_permille = 0;
  wait_quiet();
`ifndef FEL_GATE_LEVEL
  repair_directory();
`endif
  env.ref_model.process_checks(1);
  env.check_registrations();
`ifndef FEL_GATE_LEVEL
  check_directory_backdoor();
`else
  $display("directory backdoor: skipped, the netlist has no path to the arrays");
`endif
  if (tb_log::errors != 0) return;
  if (probe_directory) begin
    directory_probe();
    wait_quiet();
  end
  if (tb_log::errors != 0) return;
  readback_all();
  if (tb_log::errors != 0) return;
  check_protocol_errors(protocol_errors);
endtask

task automatic run_programs(int unsigned limit = 2000000);
  wait_quiet(limit);
endtask
