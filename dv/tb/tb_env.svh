// Networks, models and monitors around one slice
typedef class tb_coherence_tx;

class tb_req_info;
  dreq_op_e op;
  line_key_t line;
  longint accept_cycle;
  int unsigned beats;
  dreq_flit_t part[2];
  int unsigned parts;
  epoch_t epoch;
  tb_coherence_tx tx;
endclass

class tb_coherence_tx;
  creq_op_e kind;
  line_key_t line;
  beat_t beat;
  be_t be;
  data_t data;
  int unsigned messages;
  int unsigned answers;
  longint last_answer_cycle;
  bit closed;
  tb_req_info candidates[$];
endclass

class tb_creq_record;
  longint cycle;
  creq_op_e op;
  l1_id_t dst;
  bit bcast;
  line_key_t line;
  int unsigned idx;
  epoch_t epoch;
  beat_t beat;
  be_t be;
  data_t data;
endclass

// A write completed by a BCAST_INVAL: its line, its acceptance and the first offer of its answer
class tb_broadcast_ack;
  line_key_t line;
  longint accept;
  longint answered;
endclass

// A cleanup or ack as accepted at the slice
class tb_answer_record;
  longint cycle;
  bit cleanup;
  l1_id_t src;
  line_key_t line;
  bit answer;
  int unsigned idx;
endclass

// A request that may take a way, from the acceptance that gave it its class to its answer
class tb_install_watch;
  line_key_t line;
  bit [CLASS_N-1:0] classes;
  longint accept;
  longint closed = -1;
  tb_dma_burst burst;
  string what;
endclass

class tb_env;
  tb_cfg cfg;
  tb_rng rng;
  tb_dram dram;
  tb_ref_model ref_model;
  tb_dma dma;
  tb_l1 l1s[$];
  int l1_index[int];

  longint now;
  bit trace;
  bit in_reset;
  bit was_in_reset;
  longint reset_release_cycle;
  bit ready_seen;
  longint ready_cycle;
  bit clear_done;
  bit ready_reported;
  int unsigned cleanup_stall;
  int unsigned cleanup_stall_max;
  longint last_cleanup_offer;
  longint last_progress;
  // Edge that ended the last APB write
  longint apb_write_cycle = -1;
  bit unknown_reported;

  // Drive state
  tb_drive_t drive;
  bit dreq_busy;
  bit dreq_second;
  dreq_unit_t dreq_unit;

  // Outgoing deliveries per modelled L1
  tb_delay_fifo #(drsp_flit_t) drsp_net[$];
  tb_delay_fifo #(creq_flit_t) creq_net[$];

  // Monitors
  tb_req_info requests[longint unsigned];
  longint drsp_valid_since;
  bit drsp_tracking;
  tb_creq_record creq_log[$];
  tb_answer_record answer_log[$];
  tb_coherence_tx line_tx[line_key_t];
  tb_coherence_tx idx_tx[int];
  bit update_open[longint unsigned];
  dreq_flit_t first_part[int];
  epoch_t served_epochs[line_key_t][$];
  int unsigned plain_cleanups[line_key_t];
  int unsigned flagged_cleanups;

  // Full invalidations: at most one open, answered by every present L1
  epoch_t epoch_seen;
  epoch_t line_full_epoch[line_key_t];
  bit full_open;
  line_key_t full_line;
  ctab_idx_t full_idx;
  int unsigned full_answers;
  longint full_close_cycle;
  longint line_full_close[line_key_t];
  int unsigned creq_messages[4];
  int unsigned update_flits;
  int unsigned acks_in;
  int unsigned cleanups_in;
  int unsigned requests_in;
  int unsigned responses_out;
  int unsigned drsp_beats;
  longint window_first = -1;
  longint window_last = -1;
  longint first_accept;
  int unsigned full_inval_seen;

  // Victim check: requests that may take a way, and the tag array of their sets as last scanned
  bit victim_check;
  tb_install_watch watches[$];
  tb_install_watch direct_watch[longint unsigned];
  bit set_known[SETS];
  bit [WAYS-1:0] set_valid[SETS];
  logic [WAYS-1:0][TAG_W-1:0] set_tags[SETS];
  int unsigned victims_checked;

  // Last line value the slice sent to each L1 for each line, as it left the port
  line_data_t served_line[longint unsigned];

  // Cover points
  int unsigned cover_count[string];
  int unsigned open_writes;
  int unsigned peak_open_writes;

  // Latency figures
  int unsigned latency_histogram[12];
  longint latency_max;
  longint first_beat_max;
  longint last_first_beat;
  longint first_beat_to[int];
  int unsigned first_beat_count;
  longint update_ack_latency_max;
  int unsigned update_ack_latency_count;
  tb_broadcast_ack bcast_acks[$];

  function new(tb_cfg cfg, bit [63:0] seed);
    this.cfg = cfg;
    rng = new(seed);
    dram = new(cfg, rng);
    ref_model = new(dram);
    dma = new(cfg, rng, ref_model);
    latency_max = 0;
    trace = $test$plusargs("TRACE");
  endfunction

  function tb_l1 add_l1(l1_id_t id);
    tb_l1 l1 = new(l1s.size(), id, cfg, rng, ref_model);
    tb_delay_fifo #(drsp_flit_t) drsp_queue = new();
    tb_delay_fifo #(creq_flit_t) creq_queue = new();
    l1_index[id] = l1s.size();
    l1s.push_back(l1);
    drsp_net.push_back(drsp_queue);
    creq_net.push_back(creq_queue);
    return l1;
  endfunction

  function longint hop();
    return now + rng.between(cfg.hop_min, cfg.hop_max);
  endfunction

  // Everything in flight is lost when the slice is reset
  function void reset_models();
    foreach (l1s[i]) l1s[i].reset();
    foreach (drsp_net[i]) drsp_net[i].clear();
    foreach (creq_net[i]) creq_net[i].clear();
    dram.reset();
    ref_model.reset();
    dma.reset();
    requests.delete();
    line_tx.delete();
    idx_tx.delete();
    open_writes = 0;
    update_open.delete();
    first_part.delete();
    served_epochs.delete();
    plain_cleanups.delete();
    line_full_epoch.delete();
    epoch_seen = 0;
    full_open = 0;
    drive = '0;
    dreq_busy = 0;
    dreq_second = 0;
    drsp_tracking = 0;
    watches.delete();
    direct_watch.delete();
    foreach (set_known[i]) set_known[i] = 0;
    ready_seen = 0;
    clear_done = 0;
    first_accept = -1;
  endfunction

  function bit quiet();
    foreach (l1s[i]) if (!l1s[i].idle()) return 0;
    foreach (drsp_net[i]) if (drsp_net[i].size() != 0) return 0;
    foreach (creq_net[i]) if (creq_net[i].size() != 0) return 0;
    return !dreq_busy && !drive.cack_valid && !drive.clnup_valid && dram.idle() &&
        requests.size() == 0 && !drive.rvalid && !drive.bvalid && dma.idle();
  endfunction

  function string outstanding_summary();
    string text = "";
    foreach (l1s[i]) begin
      if (!l1s[i].idle()) begin
        int unsigned pending_lines = 0;
        foreach (l1s[i].lines[line]) if (l1s[i].lines[line].state == L1_PENDING) pending_lines++;
        text = {
          text,
          $sformatf(
              " L1 %0d: %0d queued (next %s), %0d in flight (%0d loads), %0d stores, %0d reads, %0d of %0d lines pending%s;",
              l1s[i].id,
              l1s[i].workload.size(),
              l1s[i].workload.size() != 0 ? l1s[i].workload[0].kind.name() : "none",
              l1s[i].in_flight,
              l1s[i].loads_in_flight,
              l1s[i].store_buffer.size(),
              l1s[i].read_line.size(),
              pending_lines,
              l1s[i].lines.size(),
              l1s[i].blocking != null ? ", blocked by an atomic" : ""
          )
        };
      end
    end
    text = {
      text,
      $sformatf(
          " slice owes %0d responses, DRAM %0d reads %0d writes %0d B; %s",
          requests.size(),
          dram.reads.size(),
          dram.writes.size(),
          dram.responses.size(),
          dma.summary()
      )
    };
    return text;
  endfunction

  function void cover_hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  function int unsigned covered(string name);
    return cover_count.exists(name) ? cover_count[name] : 0;
  endfunction

  // Cleanups sent while a coherence request for the line was on its way to the same L1
  function void note_crossings();
    foreach (l1s[i]) begin
      foreach (l1s[i].own_drops[k]) begin
        line_key_t line = l1s[i].own_drops[k];
        foreach (creq_net[i].items[j]) begin
          if (creq_net[i].items[j].line == line) begin
            case (creq_net[i].items[j].op)
              CREQ_UPDATE: cover_hit("cleanup crossing an UPDATE");
              CREQ_BCAST_INVAL: cover_hit("cleanup crossing a BCAST_INVAL");
              CREQ_INVAL: cover_hit("cleanup crossing an INVAL");
              default: cover_hit("cleanup crossing a FULL_INVAL");
            endcase
          end
        end
      end
      l1s[i].own_drops.delete();
    end
  endfunction

  function void print_cover();
    int unsigned dropped = 0;
    int unsigned epoch_dropped = 0;
    int unsigned pending_full = 0;
    foreach (l1s[i]) begin
      dropped += l1s[i].fills_dropped;
      epoch_dropped += l1s[i].fills_epoch_dropped;
      pending_full += l1s[i].full_inval_pending;
    end
    if (dropped != 0) cover_count["fill dropped on a drop-on-fill mark"] = dropped;
    if (epoch_dropped != 0) cover_count["fill dropped on an older epoch"] = epoch_dropped;
    if (pending_full != 0) cover_count["FULL_INVAL with a read of the line pending"] = pending_full;
    if (dram.peak_set_reads >= WAYS)
      cover_count["every way of a set locked by misses"] = dram.peak_set_reads;
    if (dram.peak_reads >= MSHR_N) cover_count["miss tracker full"] = dram.peak_reads;
    if (peak_open_writes >= CTAB_N)
      cover_count["coherence table full of writes"] = peak_open_writes;
    if (dma.w_before_aw != 0) cover_count["DMA W offered before its AW"] = dma.w_before_aw;
    if (dma.refused_done != 0) cover_count["DMA burst refused"] = dma.refused_done;
    if (creq_messages[CREQ_BCAST_INVAL] != 0)
      cover_count["threshold crossed on a read (write broadcast)"] = creq_messages[CREQ_BCAST_INVAL];
    foreach (cover_count[name]) $display("COVER %s: %0d", name, cover_count[name]);
  endfunction

  function void record_latency(longint cycles);
    int unsigned bucket;
    longint edges[11] = '{8, 16, 32, 64, 128, 256, 512, 1024, 2048, 4000, 8000};
    bucket = 11;
    for (int i = 0; i < 11; i++) begin
      if (cycles < edges[i]) begin
        bucket = i;
        break;
      end
    end
    latency_histogram[bucket]++;
    if (cycles > latency_max) latency_max = cycles;
  endfunction

  // Victim check. A way taken shows as a line newly valid in the tag array. Only a request open
  // to that line can have taken it, so each install is matched against the classes and masks
  // those requests may have used. Answered requests stay candidates for a few cycles, because the
  // scan runs after the edge that answered them and the tag write may trail the answer.
  localparam int unsigned WATCH_LINGER = 16;

  function void partition_written(bit [11:0] addr, bit [31:0] data);
    bit [11:0] word = {addr[11:2], 2'b00};
    bit open[CLASS_N];
    bit any_open = 0;
    foreach (watches[i]) begin
      if (watches[i].closed >= 0) continue;
      any_open = 1;
      for (int c = 0; c < CLASS_N; c++) if (watches[i].classes[c]) open[c] = 1;
    end
    if (tb_partition::partition_register(addr) &&
        !ref_model.partition.write_refused(addr, data) && any_open) begin
      if (word >= REG_WAY_MASK && word < REG_WAY_MASK + 4 * CLASS_N) begin
        if (open[(word-REG_WAY_MASK)/4]) cover_hit("WAY_MASK written with a request of its class open");
      end else if (word < REG_WAY_MASK) begin
        cover_hit("class map written with requests open");
      end
    end
    ref_model.partition.apb_written(addr, data, now);
  endfunction

  // An SC that misses fails without a way, so it is not watched
  function void watch_direct(dreq_flit_t flit);
    tb_install_watch watch;
    longint unsigned key = {flit.src, flit.tid};
    if (flit.op == DREQ_SC) return;
    watch = new();
    watch.line = flit.addr[ADDR_W-1:OFFSET_W];
    watch.classes = ref_model.partition.classes_of(flit.src, now);
    watch.accept = now;
    watch.what = $sformatf("%s of L1 %0d tid %0d", flit.op.name(), flit.src, flit.tid);
    watches.push_back(watch);
    direct_watch[key] = watch;
  endfunction

  function void watch_dma();
    foreach (dma.reads_out[id])
      foreach (dma.reads_out[id][i]) watch_burst(dma.reads_out[id][i], tb_partition::RD_KEY + id);
    foreach (dma.writes_out[id])
      foreach (dma.writes_out[id][i]) watch_burst(dma.writes_out[id][i], tb_partition::WR_KEY + id);
    foreach (watches[i])
      if (watches[i].burst != null && watches[i].closed < 0 && watches[i].burst.done)
        watches[i].closed = now;
    for (int i = 0; i < watches.size();) begin
      if (watches[i].closed >= 0 && now - watches[i].closed > WATCH_LINGER) watches.delete(i);
      else i++;
    end
  endfunction

  function void watch_burst(tb_dma_burst burst, int unsigned key);
    tb_install_watch watch;
    if (burst.addr_cycle != now || burst.refusal != AXI_RESP_OKAY) return;
    watch = new();
    watch.line = burst.line();
    watch.classes = ref_model.partition.classes_of(key, now);
    watch.accept = now;
    watch.burst = burst;
    watch.what = burst.describe();
    watches.push_back(watch);
  endfunction

  // Sets with a watched request; a set that has none is scanned afresh when it gets one
  function void watched_sets(output int unsigned sets[$]);
    bit wanted[SETS];
    sets.delete();
    foreach (watches[i]) wanted[line_set(watches[i].line)] = 1;
    for (int s = 0; s < SETS; s++) begin
      if (wanted[s]) sets.push_back(s);
      else set_known[s] = 0;
    end
  endfunction

  function void tags_scanned(set_t set, bit [WAYS-1:0] valid, logic [WAYS-1:0][TAG_W-1:0] tags);
    if (set_known[set]) begin
      for (int w = 0; w < WAYS; w++) begin
        if (valid[w] && (!set_valid[set][w] || set_tags[set][w] != tags[w]))
          way_taken(make_line(tag_t'(tags[w]), set, cfg.slice_id), way_t'(w));
      end
    end
    set_known[set] = 1;
    set_valid[set] = valid;
    set_tags[set]  = tags;
  endfunction

  function void way_taken(line_key_t line, way_t way);
    tb_install_t install;
    bit [CLASS_N-1:0] open_classes = '0;
    string who = "";
    victims_checked++;
    install.cycle = now;
    install.line = line;
    install.way = way;
    install.classes = '0;
    foreach (watches[i]) begin
      tb_install_watch watch = watches[i];
      if (watch.line != line) continue;
      if ($countones(watch.classes) > 1) cover_hit("way taken by a request inside a class map write's window");
      if (watch.burst != null)
        cover_hit(watch.burst.write ? "way taken by a DMA write" : "way taken by a DMA read");
      open_classes |= watch.classes;
      who = {who, $sformatf(" %s accepted %0d classes %b;", watch.what, watch.accept, watch.classes)};
      for (int c = 0; c < CLASS_N; c++)
        if (watch.classes[c] && ref_model.partition.masks_of(c, watch.accept, now)[way])
          install.classes[c] = 1;
    end
    if (trace) $display("%0d install line %h set %0d way %0d classes %b", now, line,
                        line_set(line), way, install.classes);
    if (open_classes == 0) begin
      tb_log::error($sformatf("line %h filled way %0d of set %0d at cycle %0d with no request to it open",
                              line, way, line_set(line), now));
      return;
    end
    if (install.classes == 0) begin
      string masks = "";
      for (int c = 0; c < CLASS_N; c++)
        if (open_classes[c]) masks = {masks, " ", ref_model.partition.describe_class(c)};
      tb_log::error($sformatf(
                    "line %h took way %0d of set %0d at cycle %0d, outside the mask of every class that can have taken it:%s; requests:%s",
                    line, way, line_set(line), now, masks, who));
      return;
    end
    ref_model.partition.count_install(install);
    note_install_cover(install, open_classes);
  endfunction

  function void note_install_cover(tb_install_t install, bit [CLASS_N-1:0] open_classes);
    int unsigned sharing = 0;
    for (int c = 0; c < CLASS_N; c++) if (ref_model.partition.mask[c][install.way]) sharing++;
    if (sharing > 1 && sharing < CLASS_N)
      cover_hit("way taken in a way that two masks share");
    if ($countones(open_classes) > 1) cover_hit("line requested by two classes when it was filled");
    for (int c = 0; c < CLASS_N; c++)
      if (install.classes[c] && $countones(ref_model.partition.mask[c]) == 1)
        cover_hit("way taken by a one-way class");
  endfunction

  // Start a measurement window
  function void clear_figures();
    foreach (latency_histogram[i]) latency_histogram[i] = 0;
    latency_max = 0;
    first_beat_max = 0;
    first_beat_count = 0;
    update_ack_latency_max = 0;
    update_ack_latency_count = 0;
    bcast_acks.delete();
    drsp_beats = 0;
    window_first = -1;
    window_last = -1;
    dram.peak_reads = dram.reads.size();
  endfunction

  function void print_histogram();
    string names[12] = '{
        "0-7",
        "8-15",
        "16-31",
        "32-63",
        "64-127",
        "128-255",
        "256-511",
        "512-1023",
        "1024-2047",
        "2048-3999",
        "4000-7999",
        "8000+"
    };
    $display("MEASURED request latency histogram (cycles: requests), max %0d", latency_max);
    foreach (latency_histogram[i])
    if (latency_histogram[i] != 0) $display("MEASURED   %10s: %0d", names[i], latency_histogram[i]);
  endfunction

  // Handshakes seen at the slice ports
  function void dreq_accepted(dreq_flit_t flit);
    longint unsigned key = {flit.src, flit.tid};
    tb_req_info info;
    if (trace)
      $display(
          "%0d dreq %s src %0d tid %0d addr %h beat %0d be %h last %0d data %h",
          now,
          flit.op.name(),
          flit.src,
          flit.tid,
          flit.addr,
          flit.beat,
          flit.be,
          flit.last,
          flit.data
      );
    if (first_accept < 0) first_accept = now;
    if (!flit.last || !first_part.exists(flit.src) || first_part[flit.src].tid != flit.tid)
      watch_direct(flit);
    if (flit.last && l1_index.exists(flit.src)) l1s[l1_index[flit.src]].note_accept(flit.tid, now);
    if (!flit.last) begin
      first_part[flit.src] = flit;
      return;
    end
    tb_log::check(!requests.exists(key), $sformatf(
                  "testbench reused tid %0d of L1 %0d", flit.tid, flit.src));
    if (flit.op == DREQ_RD && line_tx.exists(flit.addr[ADDR_W-1:OFFSET_W])) begin
      tb_coherence_tx tx = line_tx[flit.addr[ADDR_W-1:OFFSET_W]];
      if (tx.kind == CREQ_UPDATE && !tx.closed) begin
        cover_hit("read arriving during an UPDATE of its line");
        if (tx.messages >= PTR_N) cover_hit("fifth sharer joining while an UPDATE is pending");
      end
    end
    info = new();
    info.op = flit.op;
    info.line = flit.addr[ADDR_W-1:OFFSET_W];
    info.accept_cycle = now;
    if (first_part.exists(flit.src) && first_part[flit.src].tid == flit.tid) begin
      info.part[0] = first_part[flit.src];
      info.part[1] = flit;
      info.parts   = 2;
      first_part.delete(flit.src);
    end else begin
      info.part[0] = flit;
      info.parts   = 1;
    end
    requests[key] = info;
    requests_in++;
  endfunction

  function void count_open_write();
    open_writes++;
    if (open_writes > peak_open_writes) peak_open_writes = open_writes;
  endfunction

  function void close_tx(tb_coherence_tx tx, longint cycle, longint accept);
    tx.closed = 1;
    open_writes--;
    foreach (tx.candidates[i]) if (tx.candidates[i].tx == tx) tx.candidates[i].tx = null;
    if (tx.kind == CREQ_UPDATE) begin
      if (tx.answers != tx.messages) begin
        tb_log::error($sformatf(
                      "line %h: write answered at %0d with %0d of %0d UPDATE acks in",
                      tx.line,
                      cycle,
                      tx.answers,
                      tx.messages
                      ));
      end
      if (cycle - tx.last_answer_cycle > update_ack_latency_max)
        update_ack_latency_max = cycle - tx.last_answer_cycle;
      update_ack_latency_count++;
    end else begin
      tb_broadcast_ack ack = new();
      ack.line = tx.line;
      ack.accept = accept;
      ack.answered = cycle;
      bcast_acks.push_back(ack);
    end
    if (line_tx.exists(tx.line) && line_tx[tx.line] == tx) line_tx.delete(tx.line);
  endfunction

  // Word lanes an atomic request writes, and the value it wrote given its answer
  function be_t atomic_lanes(dreq_flit_t request);
    int unsigned offset = request.addr[OFFSET_W-1:0];
    be_t lanes = '0;
    for (int b = 0; b < (request.size64 ? 8 : 4); b++) lanes[(offset%16)+b] = 1;
    return lanes;
  endfunction

  function data_t in_lanes(dreq_flit_t request, bit [63:0] value);
    int unsigned offset = request.addr[OFFSET_W-1:0];
    data_t data = '0;
    for (int b = 0; b < (request.size64 ? 8 : 4); b++) data[8*((offset%16)+b)+:8] = value[8*b+:8];
    return data;
  endfunction

  function bit atomic_writes(dreq_flit_t request, drsp_flit_t answer, output bit [63:0] value);
    bit [63:0] mask = request.size64 ? '1 : 64'h0000_0000_FFFF_FFFF;
    bit [63:0] old_value = answer.data[63:0];
    if (answer.op == DRSP_ERROR || answer.poison[0]) return 0;
    case (request.op)
      DREQ_SC: begin
        value = request.data[63:0];
        return answer.data[0] == 0;
      end
      DREQ_CAS: begin
        value = request.size64 ? request.data[127:64] : {32'h0, request.data[95:64]};
        return ((old_value ^ request.data[63:0]) & mask) == 0;
      end
      default: begin
        value =
            tb_ref_model::amo_result(request.amo, old_value, request.data[63:0], request.size64);
        return 1;
      end
    endcase
  endfunction

  // An SC that held its reservation, every CAS and every AMO open a transaction on a line with
  // copies whatever their data, and the UPDATE of one that wrote nothing carries be = 0
  function bit atomic_opened(dreq_flit_t request, drsp_flit_t answer);
    if (answer.op == DRSP_ERROR) return 0;
    if (request.op == DREQ_SC) return answer.data[0] == 0 || answer.poison[0];
    return 1;
  endfunction

  // A candidate's answer tells whether it opened the transaction
  function void note_completion(tb_req_info info, drsp_flit_t answer, longint cycle);
    tb_coherence_tx tx = info.tx;
    bit wrote = 1;
    if (tx == null) return;
    if (info.op != DREQ_WR) begin
      bit [63:0] value;
      bit opened = atomic_opened(info.part[0], answer);
      bit changed = atomic_writes(info.part[0], answer, value);
      wrote = opened;
      if (opened && tx.kind == CREQ_UPDATE) begin
        if (changed)
          wrote = tx.be == atomic_lanes(info.part[0]) &&
              ((in_lanes(info.part[0], value) ^ tx.data) & expand_lanes(tx.be)) == 0;
        else begin
          wrote = tx.be == 0;
          tb_log::check(!wrote || tx.data == 0, $sformatf(
                        "UPDATE with be = 0 for line %h carries data %h", tx.line, tx.data));
        end
      end
    end
    if (wrote) begin
      close_tx(tx, cycle, info.accept_cycle);
      return;
    end
    info.tx = null;
    foreach (tx.candidates[i]) begin
      if (tx.candidates[i] == info) begin
        tx.candidates.delete(i);
        break;
      end
    end
    // A broadcast with no writer left was an eviction's
    if (tx.candidates.size() == 0 && tx.kind == CREQ_UPDATE)
      tb_log::error($sformatf("UPDATE on line %h answered by no request that opened it", tx.line));
    if (tx.candidates.size() == 0 && tx.kind != CREQ_UPDATE) begin
      tx.closed = 1;
      open_writes--;
      if (line_tx.exists(tx.line) && line_tx[tx.line] == tx) line_tx.delete(tx.line);
    end
  endfunction

  function data_t expand_lanes(be_t be);
    data_t mask = '0;
    for (int b = 0; b < BE_W; b++) if (be[b]) mask[8*b+:8] = 8'hFF;
    return mask;
  endfunction

  // A new transaction on a line means an open broadcast there was an eviction's, not a write's
  function void supersede(line_key_t line);
    tb_coherence_tx old;
    if (!line_tx.exists(line)) return;
    old = line_tx[line];
    if (old.kind != CREQ_BCAST_INVAL || old.closed) return;
    old.closed = 1;
    foreach (old.candidates[i]) if (old.candidates[i].tx == old) old.candidates[i].tx = null;
    if (old.candidates.size() != 0) open_writes--;
    line_tx.delete(line);
  endfunction

  // Unanswered requests that could have opened a transaction on the line
  function void find_candidates(tb_coherence_tx tx, creq_flit_t flit);
    supersede(tx.line);

    // An invalidation may be a DMA write's, which no direct request can answer for
    if (tx.kind != CREQ_UPDATE && dma.write_pending(tx.line)) return;
    foreach (requests[key]) begin
      tb_req_info info = requests[key];
      bit fits = 0;
      if (info.line != tx.line || info.tx != null || info.beats != 0) continue;
      if (info.op == DREQ_WR) begin
        if (tx.kind != CREQ_UPDATE) fits = 1;
        else
          for (int p = 0; p < info.parts; p++)
          if (info.part[p].beat == flit.beat && info.part[p].be == flit.be && info.part[p].data == flit.data)
            fits = 1;
      end else if (info.op inside {DREQ_SC, DREQ_CAS, DREQ_AMO}) begin
        if (tx.kind != CREQ_UPDATE) fits = 1;
        else
          fits = flit.beat == info.part[0].addr[5:4] &&
              (flit.be == atomic_lanes(info.part[0]) || flit.be == 0);
      end
      if (fits) begin
        tx.candidates.push_back(info);
        info.tx = tx;
      end
    end
    // An eviction or flush also broadcasts, with no write behind it
    if (tx.candidates.size() != 0) count_open_write();
    else if (tx.kind == CREQ_UPDATE)
      tb_log::error($sformatf("UPDATE for line %h fits no unanswered write", tx.line));
  endfunction

  function void check_response_fields(drsp_flit_t flit, tb_req_info info);
    string what = $sformatf("%s to L1 %0d tid %0d", flit.op.name(), flit.dst, flit.tid);
    if (flit.op == DRSP_ERROR) begin
      tb_log::check(flit.err != ERR_NONE, {what, " without an error code"});
    end else begin
      tb_log::check(flit.err == ERR_NONE, $sformatf("%s with error code %s", what, flit.err.name()
                    ));
    end
    if (flit.op == DRSP_LINE) begin
      tb_log::check(info.op == DREQ_RD, $sformatf("%s answers a %s", what, info.op.name()));
      if (info.beats == 0) info.epoch = flit.epoch;
      tb_log::check(flit.epoch == info.epoch, $sformatf("%s: epoch changes between beats", what));
      tb_log::check(!epoch_older(epoch_t'(epoch_seen + 1), flit.epoch), $sformatf(
                    "%s: epoch %0d, ahead of the last FULL_INVAL's %0d", what, flit.epoch, epoch_seen
                    ));
    end else begin
      tb_log::check(flit.beat == 0 && flit.last, $sformatf(
                    "%s: beat %0d last %0d on a single flit", what, flit.beat, flit.last));
      tb_log::check(flit.epoch == 0, $sformatf("%s: epoch %0d", what, flit.epoch));
    end
    if (flit.op inside {DRSP_WACK, DRSP_ERROR})
      tb_log::check(flit.data == 0 && flit.poison == 0, $sformatf(
                    "%s: data or poison not zero", what));
    case (flit.op)
      DRSP_WACK:
      tb_log::check(info.op == DREQ_WR, $sformatf("%s answers a %s", what, info.op.name()));
      DRSP_LL:
      tb_log::check(info.op == DREQ_LL, $sformatf("%s answers a %s", what, info.op.name()));
      DRSP_SC:
      tb_log::check(info.op == DREQ_SC, $sformatf("%s answers a %s", what, info.op.name()));
      DRSP_ATOMIC:
      tb_log::check(info.op inside {DREQ_CAS, DREQ_AMO}, $sformatf(
                    "%s answers a %s", what, info.op.name()));
      default: ;
    endcase
  endfunction

  function void drsp_taken(drsp_flit_t flit, longint valid_since);
    longint unsigned key = {flit.dst, flit.tid};
    tb_req_info info;
    drsp_beats++;
    if (window_first < 0) window_first = now;
    window_last = now;
    if (trace)
      $display(
          "%0d drsp %s dst %0d tid %0d beat %0d last %0d err %s data %h",
          now,
          flit.op.name(),
          flit.dst,
          flit.tid,
          flit.beat,
          flit.last,
          flit.err.name(),
          flit.data
      );
    if (!l1_index.exists(flit.dst)) begin
      tb_log::error($sformatf("response to L1 %0d, which does not exist", flit.dst));
      return;
    end
    if (!requests.exists(key)) begin
      tb_log::error($sformatf(
                    "unsolicited %s response to L1 %0d tid %0d", flit.op.name(), flit.dst, flit.tid
                    ));
      return;
    end
    info = requests[key];
    check_response_fields(flit, info);
    if (flit.op == DRSP_LINE) served_line[{flit.dst, info.line}][128*flit.beat+:128] = flit.data;
    if (info.beats == 0) begin
      if (info.op == DREQ_RD) begin
        last_first_beat = valid_since - info.accept_cycle;
        first_beat_to[flit.dst] = last_first_beat;
        if (last_first_beat > first_beat_max) first_beat_max = last_first_beat;
        first_beat_count++;
      end
    end
    info.beats++;
    if (flit.last) begin
      if (direct_watch.exists(key)) begin
        direct_watch[key].closed = now;
        direct_watch.delete(key);
      end
      record_latency(valid_since - info.accept_cycle);
      responses_out++;
      if (flit.op == DRSP_LINE) served_epochs[info.line].push_back(info.epoch);
      if (flit.op inside {DRSP_WACK, DRSP_SC, DRSP_ATOMIC, DRSP_ERROR})
        note_completion(info, flit, valid_since);
      if (flit.op == DRSP_WACK) note_answered(flit);
      requests.delete(key);
    end
    drsp_net[l1_index[flit.dst]].push(flit, hop() + l1s[l1_index[flit.dst]].response_delay);
  endfunction

  // The slice's side of a store's WACK, for the DMA reads that go by it
  function void note_answered(drsp_flit_t flit);
    tb_l1 l1 = l1s[l1_index[flit.dst]];
    if (!l1.pending.exists(flit.tid) || l1.pending[flit.tid].write_id < 0) return;
    ref_model.writes[l1.pending[flit.tid].write_id].answered_cycle = now;
  endfunction

  function void full_inval_taken(creq_flit_t flit);
    full_inval_seen++;
    tb_log::check(!full_open, $sformatf(
                  "FULL_INVAL of line %h sent while the one of line %h has %0d of %0d answers",
                  flit.line,
                  full_line,
                  full_answers,
                  l1s.size()
                  ));
    tb_log::check(flit.epoch == epoch_t'(epoch_seen + 1), $sformatf(
                  "FULL_INVAL of line %h carries epoch %0d after epoch %0d",
                  flit.line,
                  flit.epoch,
                  epoch_seen
                  ));
    epoch_seen = flit.epoch;
    line_full_epoch[flit.line] = flit.epoch;
    full_open = 1;
    full_line = flit.line;
    full_idx = flit.idx;
    full_answers = 0;
  endfunction

  function void check_coherence_fields(creq_flit_t flit);
    string what = $sformatf("%s for line %h", flit.op.name(), flit.line);
    case (flit.op)
      CREQ_UPDATE: tb_log::check(flit.epoch == 0, {what, ": epoch set"});
      CREQ_INVAL, CREQ_BCAST_INVAL:
      tb_log::check(
          flit.last && flit.idx == 0 && flit.beat == 0 && flit.be == 0 && flit.data == 0 &&
                        flit.epoch == 0 && (flit.op == CREQ_INVAL || flit.dst == 0),
          {what, ": a field that must be zero is set"});
      default:
      tb_log::check(flit.last && flit.beat == 0 && flit.be == 0 && flit.data == 0 && flit.dst == 0,
                    {what, ": a field that must be zero is set"});
    endcase
  endfunction

  function void creq_taken(creq_flit_t flit);
    tb_creq_record record = new();
    line_key_t line = flit.line;
    record.cycle = now;
    record.op = flit.op;
    record.dst = flit.dst;
    record.bcast = flit.bcast;
    record.line = line;
    record.idx = flit.idx;
    record.epoch = flit.epoch;
    record.beat = flit.beat;
    record.be = flit.be;
    record.data = flit.data;
    if (trace)
      $display(
          "%0d creq %s dst %0d line %h idx %0d beat %0d be %h last %0d data %h",
          now,
          flit.op.name(),
          flit.dst,
          flit.line,
          flit.idx,
          flit.beat,
          flit.be,
          flit.last,
          flit.data
      );
    tb_log::check(line_slice(line) == cfg.slice_id, $sformatf(
                  "%s for line %h of another slice", flit.op.name(), line));
    tb_log::check(flit.bcast == (flit.op inside {CREQ_BCAST_INVAL, CREQ_FULL_INVAL}), $sformatf(
                  "%s with bcast %0d", flit.op.name(), flit.bcast));
    check_coherence_fields(flit);
    if (flit.op == CREQ_UPDATE) update_flits++;
    if (flit.op != CREQ_UPDATE || flit.last) begin
      creq_messages[flit.op]++;
      creq_log.push_back(record);
    end

    // Transactions for the write-ack timing
    case (flit.op)
      CREQ_UPDATE: begin
        longint unsigned message = {flit.dst, flit.idx};
        if (!update_open.exists(message)) begin
          tb_coherence_tx tx;
          if (line_tx.exists(
                  line
              ) && line_tx[line].kind == CREQ_UPDATE && !line_tx[line].closed && update_matches(
                  line_tx[line], flit
              )) begin
            tx = line_tx[line];
          end else begin
            tx = new();
            tx.kind = CREQ_UPDATE;
            tx.line = line;
            tx.beat = flit.beat;
            tx.be = flit.be;
            tx.data = flit.data;
            find_candidates(tx, flit);
            foreach (tx.candidates[i]) check_update_shape(tx.candidates[i], flit);
            line_tx[line] = tx;
          end
          idx_tx[flit.idx] = tx;
          update_open[message] = 1;
        end
        if (flit.last) begin
          idx_tx[flit.idx].messages++;
          update_open.delete(message);
        end
      end
      CREQ_BCAST_INVAL: begin
        tb_coherence_tx tx = new();
        if (dma.write_pending(line)) cover_hit("BCAST_INVAL with a DMA write of the line pending");
        tx.kind = flit.op;
        tx.line = line;
        tx.messages = 1;
        find_candidates(tx, flit);
        line_tx[line] = tx;
      end
      CREQ_FULL_INVAL: full_inval_taken(flit);
      default: ;
    endcase

    if (flit.op == CREQ_INVAL && dma.write_pending(line))
      cover_hit("INVAL with a DMA write of the line pending");

    // Delivery
    if (flit.bcast) begin
      foreach (l1s[i]) creq_net[i].push(flit, hop() + l1s[i].coherence_delay);
    end else if (l1_index.exists(flit.dst)) begin
      int unsigned i = l1_index[flit.dst];
      creq_net[i].push(flit, hop() + l1s[i].coherence_delay);
    end else begin
      tb_log::error($sformatf("%s to L1 %0d, which does not exist", flit.op.name(), flit.dst));
    end
  endfunction

  function void check_update_shape(tb_req_info writer, creq_flit_t flit);
    if (writer.op == DREQ_WR) begin
      tb_log::check(flit.last == (writer.parts == 1), $sformatf(
                    "UPDATE for line %h: first flit has last %0d for a %0d-flit write",
                    flit.line,
                    flit.last,
                    writer.parts
                    ));
    end else begin
      int unsigned offset = writer.part[0].addr[OFFSET_W-1:0];
      int unsigned size = writer.part[0].size64 ? 8 : 4;
      be_t word = '0;
      for (int b = 0; b < size; b++) word[(offset%16)+b] = 1;
      tb_log::check(flit.last && flit.beat == beat_t'(offset / 16) && (flit.be == word || flit.be == 0),
                    $sformatf(
                    "UPDATE for a %s at offset %0d: beat %0d be %h last %0d",
                    writer.op.name(),
                    offset,
                    flit.beat,
                    flit.be,
                    flit.last
                    ));
    end
  endfunction

  function bit update_matches(tb_coherence_tx tx, creq_flit_t flit);
    return tx.beat == flit.beat && tx.be == flit.be && tx.data == flit.data;
  endfunction

  function void log_answer(bit cleanup, l1_id_t src, line_key_t line, bit answer, int unsigned idx);
    tb_answer_record record = new();
    record.cycle = now;
    record.cleanup = cleanup;
    record.src = src;
    record.line = line;
    record.answer = answer;
    record.idx = idx;
    answer_log.push_back(record);
  endfunction

  function void cack_accepted(cack_flit_t flit);
    log_answer(0, flit.src, '0, 0, flit.idx);
    acks_in++;
    if (trace) $display("%0d cack src %0d idx %0d", now, flit.src, flit.idx);
    if (idx_tx.exists(flit.idx)) begin
      idx_tx[flit.idx].answers++;
      idx_tx[flit.idx].last_answer_cycle = now;
    end
  endfunction

  function void clnup_accepted(clnup_flit_t flit);
    line_key_t line = flit.line;
    log_answer(1, flit.src, flit.line, flit.answer, flit.idx);
    cleanups_in++;
    if (trace)
      $display(
          "%0d clnup src %0d line %h answer %0d idx %0d",
          now,
          flit.src,
          flit.line,
          flit.answer,
          flit.idx
      );
    if (flit.answer) begin
      flagged_cleanups++;
      tb_log::check(full_open && flit.idx == full_idx && flit.line == full_line, $sformatf(
                    "flagged cleanup from L1 %0d for line %h idx %0d matches no open FULL_INVAL",
                    flit.src,
                    flit.line,
                    flit.idx
                    ));
      if (full_open && ++full_answers == l1s.size()) begin
        full_open = 0;
        full_close_cycle = now;
        line_full_close[full_line] = now;
      end
      return;
    end
    plain_cleanups[line]++;
    if (line_tx.exists(line) && line_tx[line].kind == CREQ_BCAST_INVAL) begin
      line_tx[line].answers++;
      line_tx[line].last_answer_cycle = now;
    end
  endfunction

  // Copies still held at the B of a DMA write, for the model's check
  function void check_copies_at_b(tb_dma_burst burst);
    line_key_t line = burst.line();
    foreach (l1s[i])
      if (l1s[i].holds(line))
        ref_model.copy_at_b(burst.describe(), l1s[i].id, line, l1s[i].lines[line].data,
                            l1s[i].lines[line].poison, now);
  endfunction

  function void check_reset_outputs(dut_out_t s);
    check_quiet(s, "in reset");
    if (s.dreq_ready !== 1'b0 || s.cack_ready !== 1'b0 || s.clnup_ready !== 1'b0)
      tb_log::error($sformatf(
                    "port ready in reset (dreq %b cack %b cleanup %b)",
                    s.dreq_ready,
                    s.cack_ready,
                    s.clnup_ready
                    ));
    if (s.dma_awready !== 1'b0 || s.dma_wready !== 1'b0 || s.dma_arready !== 1'b0)
      tb_log::error($sformatf(
                    "DMA port ready in reset (AWREADY %b WREADY %b ARREADY %b)",
                    s.dma_awready,
                    s.dma_wready,
                    s.dma_arready
                    ));
    if (s.rready !== 1'b0 || s.bready !== 1'b0 || s.pready !== 1'b0)
      tb_log::error($sformatf(
                    "RREADY %b, BREADY %b or PREADY %b high in reset", s.rready, s.bready, s.pready
                    ));
  endfunction

  // Outputs must be quiet while the slice is in reset or clearing its arrays
  function void check_quiet(dut_out_t s, string phase);
    if (s.drsp_valid === 1'b1 || s.creq_valid === 1'b1 || s.awvalid === 1'b1 ||
        s.wvalid === 1'b1 || s.arvalid === 1'b1)
      tb_log::error($sformatf(
                    "slice output valid %s (drsp %b creq %b aw %b w %b ar %b)",
                    phase,
                    s.drsp_valid,
                    s.creq_valid,
                    s.awvalid,
                    s.wvalid,
                    s.arvalid
                    ));
    if (s.dma_rvalid === 1'b1 || s.dma_bvalid === 1'b1)
      tb_log::error($sformatf(
                    "DMA RVALID %b or BVALID %b %s", s.dma_rvalid, s.dma_bvalid, phase));
  endfunction

  function void check_known(dut_out_t s);
    if (unknown_reported) return;
    if ($isunknown(
            {
              s.dreq_ready,
              s.drsp_valid,
              s.creq_valid,
              s.cack_ready,
              s.clnup_ready,
              s.awvalid,
              s.wvalid,
              s.arvalid,
              s.rready,
              s.bready,
              s.dma_awready,
              s.dma_wready,
              s.dma_bvalid,
              s.dma_arready,
              s.dma_rvalid
            }
        )) begin
      unknown_reported = 1;
      tb_log::error($sformatf(
                    "slice handshake outputs unknown after reset: dreq_ready %b drsp_valid %b creq_valid %b cack_ready %b clnup_ready %b DMA awready %b wready %b bvalid %b arready %b rvalid %b",
                    s.dreq_ready,
                    s.drsp_valid,
                    s.creq_valid,
                    s.cack_ready,
                    s.clnup_ready,
                    s.dma_awready,
                    s.dma_wready,
                    s.dma_bvalid,
                    s.dma_arready,
                    s.dma_rvalid
                    ));
    end
  endfunction

  // One clock edge: take the handshakes of the cycle that ended, then drive the next
  function tb_drive_t step(dut_out_t s, bit reset_active);
    tb_drive_t next;
    now++;

    if (reset_active) begin
      if (!was_in_reset) reset_models();
      check_reset_outputs(s);
      was_in_reset = 1;
      in_reset = 1;
      drive = '0;
      return drive;
    end
    if (was_in_reset) begin
      was_in_reset = 0;
      in_reset = 0;
      reset_release_cycle = now;
      last_progress = now;
    end
    check_known(s);

    // Array clear after reset
    if (!clear_done) begin
      if (s.dreq_ready === 1'b1 || s.cack_ready === 1'b1 || s.clnup_ready === 1'b1) begin
        clear_done = 1;
      end else begin
        check_quiet(s, "during the array clear");
        if (s.dma_awready === 1'b1 || s.dma_wready === 1'b1 || s.dma_arready === 1'b1)
          tb_log::error($sformatf(
                        "DMA port ready during the array clear (AWREADY %b WREADY %b ARREADY %b)",
                        s.dma_awready,
                        s.dma_wready,
                        s.dma_arready
                        ));
        if (now - reset_release_cycle == SETS + 64)
          tb_log::error($sformatf("ports not ready %0d cycles after reset", SETS + 64));
      end
    end
    if (clear_done && s.cack_ready !== 1'b1 && !ready_reported) begin
      ready_reported = 1;
      tb_log::error($sformatf("ack port not ready at cycle %0d, outside reset and the clear", now));
    end

    // The cleanup port may only pause for a burst of cleanups
    if (clear_done && s.clnup_ready !== 1'b1) begin
      cleanup_stall++;
      if (cleanup_stall > cleanup_stall_max) cleanup_stall_max = cleanup_stall;
      if (cleanup_stall == CLEANUP_STALL_LIMIT)
        tb_log::error(
            $sformatf(
            "cleanup port not ready for %0d cycles in a row at cycle %0d", CLEANUP_STALL_LIMIT, now
            ));
      if (!drive.clnup_valid && now - last_cleanup_offer > CLEANUP_STALL_LIMIT && !ready_reported) begin
        ready_reported = 1;
        tb_log::error($sformatf(
                      "cleanup port not ready at cycle %0d with no cleanup offered for %0d cycles",
                      now,
                      now - last_cleanup_offer
                      ));
      end
    end else begin
      cleanup_stall = 0;
    end
    if (drive.clnup_valid) last_cleanup_offer = now;
    if ((s.rready !== 1'b1 || s.bready !== 1'b1) && !ready_reported) begin
      ready_reported = 1;
      tb_log::error($sformatf("RREADY %b or BREADY %b low outside reset", s.rready, s.bready));
    end
    if (!ready_seen && s.dreq_ready === 1'b1) begin
      ready_seen  = 1;
      ready_cycle = now;
    end

    // A class map write completing at this edge already reaches a request accepted at it
    if (s.apb_done && s.apb_write) begin
      partition_written(s.apb_addr, s.apb_wdata);
      apb_write_cycle = now;
    end

    // Handshakes into the slice
    if (drive.dreq_valid && s.dreq_ready === 1'b1) begin
      dreq_accepted(drive.dreq_flit);
      last_progress = now;
      if (dreq_unit.two && !dreq_second) dreq_second = 1;
      else begin
        dreq_busy   = 0;
        dreq_second = 0;
      end
    end
    if (drive.cack_valid && s.cack_ready === 1'b1) begin
      cack_accepted(drive.cack_flit);
      drive.cack_valid = 0;
      last_progress = now;
    end
    if (drive.clnup_valid && s.clnup_ready === 1'b1) begin
      clnup_accepted(drive.clnup_flit);
      drive.clnup_valid = 0;
      last_progress = now;
    end

    // Handshakes out of the slice
    if (s.drsp_valid === 1'b1) begin
      if (!drsp_tracking) begin
        drsp_tracking = 1;
        drsp_valid_since = now;
      end
      if (drive.drsp_ready) begin
        drsp_taken(s.drsp_flit, drsp_valid_since);
        drsp_tracking = 0;
        last_progress = now;
      end
    end
    if (s.creq_valid === 1'b1 && drive.creq_ready) begin
      creq_taken(s.creq_flit);
      last_progress = now;
    end
    if ((drive.rvalid && s.rready === 1'b1) || (drive.bvalid && s.bready === 1'b1) ||
        (drive.arready && s.arvalid === 1'b1) || (drive.awready && s.awvalid === 1'b1) ||
        (drive.wready && s.wvalid === 1'b1))
      last_progress = now;
    dram.sample(s, drive, now);
    if (dma.sample(s, now)) last_progress = now;
    watch_dma();
    foreach (dma.b_answered[i]) check_copies_at_b(dma.b_answered[i]);
    foreach (dma.r_answered[i]) begin
      tb_dma_burst burst = dma.r_answered[i];
      foreach (dram.bursts[k]) begin
        if (dram.bursts[k].line == burst.line() && dram.bursts[k].ar_cycle <= burst.first_r_valid &&
            dram.bursts[k].last_cycle >= burst.addr_cycle) begin
          cover_hit("DMA read waiting on a memory read of its line");
          break;
        end
      end
    end

    // Deliveries, then the cores
    foreach (l1s[i]) begin
      l1s[i].now = now;
      while (drsp_net[i].ready(now)) l1s[i].receive_response(drsp_net[i].pop());
      while (creq_net[i].ready(now)) l1s[i].receive_coherence(creq_net[i].pop());
    end
    foreach (l1s[i]) l1s[i].step(now);
    note_crossings();
    ref_model.process_checks(0);

    // Wait buffer pressure: many requests owed while the port holds a request back
    if (drive.dreq_valid && s.dreq_ready === 1'b0 && requests.size() >= WAIT_N)
      cover_hit("request port held with the wait buffer's worth of requests owed");

    // Watchdog, counting only cycles with something outstanding
    if (quiet()) last_progress = now;
    else if (now - last_progress > cfg.watchdog_cycles) begin
      tb_log::error($sformatf(
                    "no progress for %0d cycles:%s", cfg.watchdog_cycles, outstanding_summary()));
      last_progress = now;
    end

    // Next drive
    next = drive;
    if (!dreq_busy) begin
      if (!rng.chance(cfg.source_gap_percent)) begin
        int unsigned start = rng.below(l1s.size());
        foreach (l1s[k]) begin
          int unsigned i = (start + k) % l1s.size();
          if (l1s[i].dreq_out.ready(now)) begin
            dreq_unit   = l1s[i].dreq_out.pop();
            dreq_busy   = 1;
            dreq_second = 0;
            break;
          end
        end
      end
    end
    next.dreq_valid = dreq_busy;
    next.dreq_flit  = !dreq_busy ? '0 : dreq_second ? dreq_unit.second : dreq_unit.first;

    if (!drive.cack_valid && !rng.chance(cfg.source_gap_percent)) begin
      int unsigned start = rng.below(l1s.size());
      foreach (l1s[k]) begin
        int unsigned i = (start + k) % l1s.size();
        if (l1s[i].cack_out.ready(now)) begin
          next.cack_valid = 1;
          next.cack_flit  = l1s[i].cack_out.pop();
          break;
        end
      end
    end
    if (!drive.clnup_valid && !rng.chance(cfg.source_gap_percent)) begin
      int unsigned start = rng.below(l1s.size());
      foreach (l1s[k]) begin
        int unsigned i = (start + k) % l1s.size();
        if (l1s[i].clnup_out.ready(now)) begin
          next.clnup_valid = 1;
          next.clnup_flit  = l1s[i].clnup_out.pop();
          break;
        end
      end
    end

    next.drsp_ready = !rng.chance(cfg.sink_stall_percent) && !cfg.drsp_hold;
    next.creq_ready = !rng.chance(cfg.sink_stall_percent);
    dram.drive(next, now);
    dma.drive(next);
    drive = next;
    return next;
  endfunction

  // Registrations at quiescence: reads served since the line's last FULL_INVAL, less the plain
  // cleanups that retired them, must equal the copies held
  function void check_registrations();
    foreach (served_epochs[line]) begin
      int unsigned served = 0;
      int unsigned cleaned = 0;
      int unsigned holders = 0;
      bit wiped = line_full_epoch.exists(line);
      epoch_t last_full = wiped ? line_full_epoch[line] : '0;
      foreach (served_epochs[line][k])
        if (!wiped || !epoch_older(served_epochs[line][k], last_full)) served++;
      foreach (l1s[i]) begin
        if (l1s[i].holds(line)) holders++;
        if (l1s[i].cleanup_epochs.exists(line))
          foreach (l1s[i].cleanup_epochs[line][k])
            if (!wiped || !epoch_older(l1s[i].cleanup_epochs[line][k], last_full)) cleaned++;
      end
      tb_log::check(served == cleaned + holders, $sformatf(
                    "line %h: %0d reads served since its last FULL_INVAL, %0d cleanups, but %0d copies held",
                    line,
                    served,
                    cleaned,
                    holders
                    ));
    end
    tb_log::check(!full_open, $sformatf(
                  "FULL_INVAL of line %h still open with %0d of %0d answers",
                  full_line,
                  full_answers,
                  l1s.size()
                  ));
  endfunction

  function void print_counts();
    int unsigned loads = 0;
    int unsigned hits = 0;
    int unsigned stores = 0;
    int unsigned reads = 0;
    int unsigned fills = 0;
    int unsigned dropped = 0;
    int unsigned own = 0;
    int unsigned cleanups = 0;
    int unsigned acks = 0;
    $display("MEASURED cleanup port: longest pause %0d cycles", cleanup_stall_max);
    foreach (l1s[i]) begin
      loads += l1s[i].loads_done;
      hits += l1s[i].load_hits;
      stores += l1s[i].stores_done;
      reads += l1s[i].reads_sent;
      fills += l1s[i].fills;
      dropped += l1s[i].fills_dropped + l1s[i].fills_epoch_dropped;
      own += l1s[i].voluntary_drops;
      cleanups += l1s[i].cleanups_sent + l1s[i].flagged_cleanups_sent;
      acks += l1s[i].acks_sent;
    end
    $display(
        "L1s: %0d loads (%0d L1 hits), %0d stores acked, %0d reads sent, %0d fills (%0d dropped), %0d own drops, %0d cleanups and %0d acks sent",
        loads, hits, stores, reads, fills, dropped, own, cleanups, acks);
    $display(
        "messages: %0d requests, %0d responses, %0d UPDATE (%0d flits), %0d INVAL, %0d BCAST_INVAL, %0d FULL_INVAL, %0d acks, %0d cleanups (%0d flagged)",
        requests_in, responses_out, creq_messages[CREQ_UPDATE], update_flits,
        creq_messages[CREQ_INVAL], creq_messages[CREQ_BCAST_INVAL], creq_messages[CREQ_FULL_INVAL],
        acks_in, cleanups_in, flagged_cleanups);
    $display(
        "memory: %0d reads (%0d error beats), %0d writes (%0d error responses), peak %0d reads in flight; %0d loads and %0d bytes checked",
        dram.reads_done, dram.read_errors_sent, dram.writes_done, dram.write_errors_sent,
        dram.peak_reads, ref_model.loads_checked, ref_model.bytes_checked);
    $display("poison: %0d reads had to be poisoned, %0d had to be clean",
             ref_model.poison_required_checks, ref_model.poison_clear_checks);
  endfunction
endclass
