// AXI4 memory behind the slice
class tb_axi_read;
  int unsigned id;
  int unsigned log_index;
  line_key_t line;
  longint due;
  int unsigned beat;
  line_data_t data;
  line_poison_t poison;
  bit [1:0] error;
endclass

class tb_axi_write;
  int unsigned id;
  line_key_t line;
  bit have_address;
  int unsigned beats;
  line_data_t data;
  line_poison_t poison;
  longint due;
  bit [1:0] resp;
  longint aw_cycle = -1;
  longint b_cycle = -1;
endclass

// A read burst accepted on AR and the poison it will deliver, every word for an error response
typedef struct packed {
  longint cycle;
  line_poison_t poison;
} tb_fetch_t;

// Every read burst: its line, the cycle of its AR and of its last R beat (-1 until then)
typedef struct packed {
  line_key_t line;
  longint ar_cycle;
  longint last_cycle;
} tb_burst_t;

class tb_dram;
  tb_cfg cfg;
  tb_rng rng;

  line_data_t mem[line_key_t];
  line_poison_t poison[line_key_t];
  bit [1:0] error_lines[line_key_t];
  bit [1:0] write_error_lines[line_key_t];

  // Holds set by a test: reads of a held line are not answered until it is removed, a write's B
  // comes the given number of cycles later than usual, and no AW or W is taken while writes are
  // held
  bit read_held[line_key_t];
  longint write_delay[line_key_t];
  bit writes_held;
  tb_fetch_t fetches[line_key_t][$];
  tb_burst_t bursts[$];

  tb_axi_read reads[$];
  tb_axi_write writes[$];
  tb_axi_write responses[$];
  tb_axi_write write_log[$];
  bit read_id_busy[AXI_READ_IDS];
  bit write_id_busy[AXI_WRITE_IDS];
  int unsigned lines_writing[line_key_t];

  // Current beats on R and B
  bit r_active;
  tb_axi_read r_current;
  bit b_active;
  tb_axi_write b_current;
  bit arready;
  bit awready;
  bit wready;

  // Measurements
  int unsigned reads_accepted;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned peak_reads;
  int unsigned line_reads[line_key_t];
  int unsigned line_writes[line_key_t];
  int unsigned set_reads[int];
  int unsigned peak_set_reads;
  int unsigned read_errors_sent;
  int unsigned write_errors_sent;
  longint last_read_done;
  longint read_done_cycles[$];

  function new(tb_cfg cfg, tb_rng rng);
    this.cfg = cfg;
    this.rng = rng;
  endfunction

  function line_data_t peek(line_key_t line);
    if (mem.exists(line)) return mem[line];
    return initial_line(line);
  endfunction

  function line_poison_t peek_poison(line_key_t line);
    if (poison.exists(line)) return poison[line];
    return '0;
  endfunction

  // Drop outstanding transactions, keep the contents
  function void reset();
    reads.delete();
    writes.delete();
    responses.delete();
    foreach (read_id_busy[i]) read_id_busy[i] = 0;
    foreach (write_id_busy[i]) write_id_busy[i] = 0;
    lines_writing.delete();
    set_reads.delete();
    r_active = 0;
    b_active = 0;
    arready  = 0;
    awready  = 0;
    wready   = 0;
  endfunction

  function int unsigned outstanding_reads();
    return reads.size();
  endfunction

  function bit idle();
    return reads.size() == 0 && writes.size() == 0 && responses.size() == 0;
  endfunction

  function longint latency(longint now);
    return now + rng.between(cfg.dram_latency_min, cfg.dram_latency_max);
  endfunction

  function void check_address(string channel, addr_t addr, logic [7:0] len, logic [2:0] size,
                              logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
    line_key_t line = addr[ADDR_W-1:OFFSET_W];
    tb_log::check(len == AXI_LEN_LINE, $sformatf("%s len %0d, expected 3", channel, len));
    tb_log::check(size == AXI_SIZE_BEAT, $sformatf("%s size %0d, expected 4", channel, size));
    tb_log::check(burst == AXI_BURST_INCR, $sformatf("%s burst %0d, expected INCR", channel, burst
                  ));
    tb_log::check(cache == AXI_CACHE_VALUE, $sformatf("%s cache %b, expected 0011", channel, cache
                  ));
    tb_log::check(prot == 3'b000, $sformatf("%s prot %b, expected 000", channel, prot));
    tb_log::check(addr[OFFSET_W-1:0] == 0, $sformatf("%s address %h not line aligned", channel, addr
                  ));
    tb_log::check(line_slice(line) == cfg.slice_id, $sformatf(
                  "%s address %h belongs to slice %0d", channel, addr, line_slice(line)));
  endfunction

  function void accept_ar(dut_out_t s, longint now);
    tb_axi_read read = new();
    read.id   = s.arid;
    read.line = s.araddr[ADDR_W-1:OFFSET_W];
    check_address("AR", s.araddr, s.arlen, s.arsize, s.arburst, s.arcache, s.arprot);
    if (read.id >= AXI_READ_IDS) begin
      tb_log::error($sformatf("ARID %0d beyond the miss tracker", read.id));
      return;
    end
    tb_log::check(!read_id_busy[read.id], $sformatf("ARID %0d reused while outstanding", read.id));
    tb_log::check(!lines_writing.exists(read.line), $sformatf(
                  "AR of line %h while its write is outstanding", read.line));
    read_id_busy[read.id] = 1;
    read.due = latency(now);
    read.data = peek(read.line);
    read.poison = peek_poison(read.line);
    read.error = error_lines.exists(read.line) ? error_lines[read.line] :
        rng.chance(cfg.rresp_error_percent) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    begin
      tb_fetch_t fetch;
      fetch.cycle  = now;
      fetch.poison = read.error[1] ? '1 : read.poison;
      fetches[read.line].push_back(fetch);
    end
    begin
      tb_burst_t burst;
      burst.line = read.line;
      burst.ar_cycle = now;
      burst.last_cycle = -1;
      read.log_index = bursts.size();
      bursts.push_back(burst);
    end
    reads.push_back(read);
    reads_accepted++;
    line_reads[read.line]++;
    set_reads[line_set(read.line)]++;
    if (set_reads[line_set(read.line)] > peak_set_reads)
      peak_set_reads = set_reads[line_set(read.line)];
    if (reads.size() > peak_reads) peak_reads = reads.size();
  endfunction

  function void accept_aw(dut_out_t s, longint now);
    tb_axi_write write;
    line_key_t   line = s.awaddr[ADDR_W-1:OFFSET_W];
    check_address("AW", s.awaddr, s.awlen, s.awsize, s.awburst, s.awcache, s.awprot);
    if (s.awid >= AXI_WRITE_IDS) begin
      tb_log::error($sformatf("AWID %0d beyond the pending-write list", s.awid));
      return;
    end
    tb_log::check(!write_id_busy[s.awid], $sformatf("AWID %0d reused before its B", s.awid));
    tb_log::check(!lines_writing.exists(line), $sformatf(
                  "second write of line %h while one is outstanding", line));
    write_id_busy[s.awid] = 1;
    lines_writing[line]++;

    // Data may have arrived ahead of the address
    foreach (writes[i]) begin
      if (!writes[i].have_address) begin
        write = writes[i];
        break;
      end
    end
    if (write == null) begin
      write = new();
      writes.push_back(write);
    end
    write.have_address = 1;
    write.id = s.awid;
    write.line = line;
    write.aw_cycle = now;
    complete_write(write, now);
  endfunction

  function void accept_w(dut_out_t s, longint now);
    tb_axi_write write;
    foreach (writes[i]) begin
      if (writes[i].beats < BEATS) begin
        write = writes[i];
        break;
      end
    end
    if (write == null) begin
      write = new();
      writes.push_back(write);
    end
    tb_log::check(s.wstrb == '1, $sformatf("WSTRB %h, expected all ones", s.wstrb));
    tb_log::check(s.wlast == (write.beats == BEATS - 1), $sformatf(
                  "WLAST %0d on beat %0d", s.wlast, write.beats));
    write.data[128*write.beats+:128] = s.wdata;
    write.poison[2*write.beats+:2]   = s.wuser;
    write.beats++;
    complete_write(write, now);
  endfunction

  function void complete_write(tb_axi_write write, longint now);
    if (!write.have_address || write.beats < BEATS) return;
    mem[write.line] = write.data;
    poison[write.line] = write.poison;
    line_writes[write.line]++;
    write.due = latency(now) + (write_delay.exists(write.line) ? write_delay[write.line] : 0);
    write.resp = write_error_lines.exists(write.line) ? write_error_lines[write.line] :
        rng.chance(cfg.bresp_error_percent) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    foreach (writes[i]) begin
      if (writes[i] == write) begin
        writes.delete(i);
        break;
      end
    end
    responses.push_back(write);
    write_log.push_back(write);
    writes_done++;
  endfunction

  // Handshakes of the cycle that just ended
  function void sample (dut_out_t s, tb_drive_t d, longint now);
    if (d.rvalid && s.rready === 1'b1) begin
      if (d.rresp != AXI_RESP_OKAY) read_errors_sent++;
      r_current.beat++;
      r_active = cfg.dram_whole_bursts && r_current.beat != BEATS;
      if (r_current.beat == BEATS) begin
        foreach (reads[i]) begin
          if (reads[i] == r_current) begin
            reads.delete(i);
            break;
          end
        end
        read_id_busy[r_current.id] = 0;
        bursts[r_current.log_index].last_cycle = now;
        set_reads[line_set(r_current.line)]--;
        reads_done++;
        last_read_done = now;
        read_done_cycles.push_back(now);
      end
    end
    if (d.bvalid && s.bready === 1'b1) begin
      if (d.bresp != AXI_RESP_OKAY) write_errors_sent++;
      b_active = 0;
      b_current.b_cycle = now;
      write_id_busy[b_current.id] = 0;
      if (lines_writing[b_current.line] <= 1) lines_writing.delete(b_current.line);
      else lines_writing[b_current.line]--;
      foreach (responses[i]) begin
        if (responses[i] == b_current) begin
          responses.delete(i);
          break;
        end
      end
    end
    if (d.arready && s.arvalid === 1'b1) accept_ar(s, now);
    if (d.awready && s.awvalid === 1'b1) accept_aw(s, now);
    if (d.wready && s.wvalid === 1'b1) accept_w(s, now);
  endfunction

  // Oldest read whose latency has passed
  function tb_axi_read first_due(longint now);
    tb_axi_read first;
    foreach (reads[i])
    if (reads[i].beat == 0 && reads[i].due <= now && !read_held.exists(reads[i].line) &&
        (first == null || reads[i].due < first.due))
      first = reads[i];
    return first;
  endfunction

  // Drive for the next cycle; R and B hold until taken. Interleaved beats come from any due read
  // at random, whole bursts in due order.
  function void drive(ref tb_drive_t d, input longint now);
    tb_axi_read ready_reads[$];
    tb_axi_write ready_responses[$];

    if (!r_active && cfg.dram_whole_bursts) begin
      r_current = first_due(now);
      r_active  = r_current != null;
    end else if (!r_active) begin
      foreach (reads[i])
        if (reads[i].due <= now && !read_held.exists(reads[i].line)) ready_reads.push_back(reads[i]);
      if (ready_reads.size() != 0) begin
        r_current = ready_reads[rng.below(ready_reads.size())];
        r_active  = 1;
      end
    end
    d.rvalid = r_active;
    if (r_active) begin
      d.rid   = AXI_ID_W'(r_current.id);
      d.rdata = r_current.data[128*r_current.beat+:128];
      d.ruser = r_current.poison[2*r_current.beat+:2];
      d.rlast = (r_current.beat == BEATS - 1);
      d.rresp = (r_current.beat == 2) ? r_current.error : AXI_RESP_OKAY;
    end else begin
      d.rid   = '0;
      d.rdata = '0;
      d.ruser = '0;
      d.rlast = 0;
      d.rresp = '0;
    end

    if (!b_active) begin
      foreach (responses[i]) if (responses[i].due <= now) ready_responses.push_back(responses[i]);
      if (ready_responses.size() != 0) begin
        b_current = ready_responses[rng.below(ready_responses.size())];
        b_active  = 1;
      end
    end
    d.bvalid = b_active;
    d.bid = b_active ? AXI_ID_W'(b_current.id) : '0;
    d.bresp = b_active ? b_current.resp : '0;

    d.arready = rng.chance(cfg.axi_ready_percent);
    d.awready = !writes_held && rng.chance(cfg.axi_ready_percent);
    d.wready = !writes_held && rng.chance(cfg.axi_ready_percent);
  endfunction
endclass
