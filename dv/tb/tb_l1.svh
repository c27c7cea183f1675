// Write-through L1 with its core
class tb_l1_line;
  l1_state_e state;
  line_data_t data;
  line_poison_t poison;
  bit drop;
  bit full_seen;
  epoch_t full_epoch;
  epoch_t fill_epoch;
  longint read_cycle;
  tb_op waiting[$];
endclass

class tb_l1;
  int unsigned index;
  l1_id_t id;
  tb_cfg cfg;
  tb_rng rng;
  tb_ref_model ref_model;

  // Outgoing flits, one queue per network
  tb_delay_fifo #(dreq_unit_t) dreq_out;
  tb_delay_fifo #(cack_flit_t) cack_out;
  tb_delay_fifo #(clnup_flit_t) clnup_out;

  tb_l1_line lines[line_key_t];
  tb_op store_buffer[$];
  tb_op pending[int];
  line_key_t read_line[int];
  line_data_t fill_data[int];
  line_poison_t fill_poison[int];
  int unsigned fill_beats[int];
  creq_flit_t update_flits[int][$];
  bit tid_busy[TID_COUNT];
  int unsigned tid_next;

  tb_op workload[$];
  line_key_t own_drops[$];
  epoch_t cleanup_epochs[line_key_t][$];
  tb_op blocking;
  int unsigned in_flight;
  int unsigned loads_in_flight;
  int unsigned capacity;
  int unsigned answer_delay;
  int unsigned coherence_delay;
  int unsigned response_delay;
  longint now;

  // Counters
  int unsigned loads_done;
  int unsigned load_hits;
  int unsigned stores_done;
  int unsigned reads_sent;
  int unsigned fills;
  int unsigned fills_dropped;
  int unsigned fills_epoch_dropped;
  int unsigned cleanups_sent;
  int unsigned flagged_cleanups_sent;
  int unsigned acks_sent;
  int unsigned voluntary_drops;
  int unsigned full_inval_pending;

  function new(int unsigned index, l1_id_t id, tb_cfg cfg, tb_rng rng, tb_ref_model ref_model);
    this.index = index;
    this.id = id;
    this.cfg = cfg;
    this.rng = rng;
    this.ref_model = ref_model;
    capacity = cfg.l1_capacity;
    dreq_out = new();
    cack_out = new();
    clnup_out = new();
  endfunction

  function void reset();
    tb_op abandoned[$];
    foreach (lines[line]) begin
      tb_l1_line entry = lines[line];
      foreach (entry.waiting[i]) abandoned.push_back(entry.waiting[i]);
    end
    foreach (pending[tid]) abandoned.push_back(pending[tid]);
    foreach (abandoned[i]) begin
      abandoned[i].done = 1;
      abandoned[i].aborted = 1;
    end
    lines.delete();
    cleanup_epochs.delete();
    store_buffer.delete();
    pending.delete();
    read_line.delete();
    fill_data.delete();
    fill_poison.delete();
    fill_beats.delete();
    update_flits.delete();
    foreach (tid_busy[i]) tid_busy[i] = 0;
    blocking = null;
    in_flight = 0;
    loads_in_flight = 0;
    dreq_out.clear();
    cack_out.clear();
    clnup_out.clear();
  endfunction

  function bit idle();
    return workload.size() == 0 && in_flight == 0 && blocking == null && store_buffer.size() == 0 &&
        read_line.size() == 0 && dreq_out.size() == 0 && cack_out.size() == 0 &&
        clnup_out.size() == 0;
  endfunction

  function longint hop();
    return now + rng.between(cfg.hop_min, cfg.hop_max);
  endfunction

  function int alloc_tid();
    for (int k = 0; k < TID_COUNT; k++) begin
      int unsigned tid = (tid_next + k) % TID_COUNT;
      if (!tid_busy[tid]) begin
        tid_busy[tid] = 1;
        tid_next = tid + 1;
        return tid;
      end
    end
    return -1;
  endfunction

  function void free_tid(int tid);
    tid_busy[tid] = 0;
  endfunction

  // Messages to the slice
  function void send_read(line_key_t line, int tid);
    dreq_unit_t unit = '0;
    unit.first.src  = id;
    unit.first.tid  = tid_t'(tid);
    unit.first.op   = DREQ_RD;
    unit.first.addr = line_addr(line) | addr_t'(rng.below(LINE_BYTES));
    unit.first.last = 1;
    read_line[tid]  = line;
    fill_beats[tid] = 0;
    dreq_out.push(unit, hop());
    reads_sent++;
  endfunction

  function void send_cleanup(line_key_t line, bit answer, ctab_idx_t idx);
    clnup_flit_t flit = '0;
    flit.src = id;
    flit.line = line;
    flit.answer = answer;
    flit.idx = answer ? idx : '0;
    clnup_out.push(flit, hop() + answer_delay);
    if (answer) flagged_cleanups_sent++;
    else cleanups_sent++;
  endfunction

  function void send_ack(ctab_idx_t idx);
    cack_flit_t flit = '0;
    flit.src = id;
    flit.idx = idx;
    cack_out.push(flit, hop() + answer_delay);
    acks_sent++;
  endfunction

  function line_data_t overlay(line_key_t line, line_data_t data, tb_op stores[$]);
    foreach (stores[i]) begin
      if (stores[i].line == line) begin
        for (int p = 0; p < stores[i].parts; p++)
        data = merge_beat(data, stores[i].beat[p], stores[i].be[p], stores[i].data[p]);
      end
    end
    return data;
  endfunction

  // A load is served from the slice no earlier than the RD of the copy it reads
  function void finish_load(tb_op op, line_data_t data, line_poison_t poison, longint read_cycle);
    line_data_t value = overlay(op.line, data, op.forward);
    op.served_from = read_cycle;
    op.line_value = value;
    op.line_poison = poison;
    op.value = value[64*op.word+:64];
    op.poison = poison[op.word];
    op.done = 1;
    op.done_cycle = now;
    in_flight--;
    loads_in_flight--;
    loads_done++;
    ref_model.load_done(op);
  endfunction

  // Drop a line we hold, with its cleanup
  function void drop_line(line_key_t line);
    cleanup_epochs[line].push_back(lines[line].fill_epoch);
    lines.delete(line);
    send_cleanup(line, 0, '0);
    own_drops.push_back(line);
  endfunction

  function bit make_room();
    line_key_t victims[$];
    if (lines.size() < capacity) return 1;
    foreach (lines[line]) if (lines[line].state == L1_VALID) victims.push_back(line);
    if (victims.size() == 0) return 0;
    drop_line(victims[rng.below(victims.size())]);
    return 1;
  endfunction

  // Only the first mark splits the waiting reads; reads issued after it wait for a new RD
  function void mark_waiting(tb_l1_line entry);
    if (entry.drop || entry.full_seen) return;
    foreach (entry.waiting[i]) entry.waiting[i].before_mark = 1;
  endfunction

  // Core issue
  function bit issue(tb_op op);
    int tid;
    op.l1_id = id;
    case (op.kind)
      OP_FENCE: begin
        if (in_flight != 0 || store_buffer.size() != 0) return 0;
        op.issue_cycle = now;
        op.done = 1;
        op.done_cycle = now;
        return 1;
      end

      OP_LOAD, OP_READLINE: begin
        tb_l1_line entry;
        if (loads_in_flight >= cfg.core_outstanding) return 0;
        if (op.kind == OP_READLINE) op.word = 0;
        if (lines.exists(op.line) && lines[op.line].state == L1_VALID) begin
          op.issue_cycle = now;
          op.forward = store_buffer;
          in_flight++;
          loads_in_flight++;
          load_hits++;
          finish_load(op, lines[op.line].data, lines[op.line].poison, lines[op.line].read_cycle);
          if (op.drop_after) drop_line(op.line);
          return 1;
        end
        if (lines.exists(op.line)) begin
          op.issue_cycle = now;
          op.forward = store_buffer;
          op.before_mark = 0;
          lines[op.line].waiting.push_back(op);
          in_flight++;
          loads_in_flight++;
          return 1;
        end
        if (!make_room()) return 0;
        tid = alloc_tid();
        if (tid < 0) return 0;
        op.issue_cycle = now;
        op.forward = store_buffer;
        op.before_mark = 0;
        entry = new();
        entry.state = L1_PENDING;
        entry.read_cycle = now;
        entry.waiting.push_back(op);
        lines[op.line] = entry;
        send_read(op.line, tid);
        in_flight++;
        loads_in_flight++;
        return 1;
      end

      OP_STORE: begin
        dreq_unit_t unit = '0;
        if (store_buffer.size() >= cfg.store_buffer_depth) return 0;
        tid = alloc_tid();
        if (tid < 0) return 0;
        op.issue_cycle = now;
        op.tid = tid_t'(tid);
        op.write_id = ref_model.add_write(op.line, op.beat[0], op.be[0], op.data[0], now, index);
        if (op.parts > 1)
          ref_model.add_bytes(op.write_id, op.line, op.beat[1], op.be[1], op.data[1]);
        unit.first.src  = id;
        unit.first.tid  = op.tid;
        unit.first.op   = DREQ_WR;
        unit.first.addr = line_addr(op.line) | addr_t'(16 * op.beat[0]);
        unit.first.beat = op.beat[0];
        unit.first.be   = op.be[0];
        unit.first.data = op.data[0];
        unit.first.last = (op.parts == 1);
        if (op.parts > 1) begin
          unit.two = 1;
          unit.second = unit.first;
          unit.second.beat = op.beat[1];
          unit.second.be = op.be[1];
          unit.second.data = op.data[1];
          unit.second.last = 1;
        end
        dreq_out.push(unit, hop());
        store_buffer.push_back(op);
        pending[tid] = op;
        in_flight++;
        return 1;
      end

      OP_LL, OP_SC, OP_CAS, OP_AMO: begin
        dreq_unit_t unit = '0;
        tid = alloc_tid();
        if (tid < 0) return 0;
        op.issue_cycle = now;
        op.tid = tid_t'(tid);
        op.line = op.addr[ADDR_W-1:OFFSET_W];
        unit.first.src = id;
        unit.first.tid = op.tid;
        unit.first.addr = op.addr;
        unit.first.size64 = op.size64;
        unit.first.last = 1;
        unit.first.amo = op.amo;
        unit.first.beat = op.addr[5:4];
        case (op.kind)
          OP_LL: unit.first.op = DREQ_LL;
          OP_SC: begin
            unit.first.op = DREQ_SC;
            unit.first.data[63:0] = op.operand;
          end
          OP_CAS: begin
            unit.first.op = DREQ_CAS;
            if (op.size64) begin
              unit.first.data[63:0]   = op.compare;
              unit.first.data[127:64] = op.operand;
            end else begin
              unit.first.data[31:0]  = op.compare[31:0];
              unit.first.data[95:64] = op.operand[31:0];
            end
          end
          default: begin
            unit.first.op = DREQ_AMO;
            unit.first.data[63:0] = op.operand;
          end
        endcase
        ref_model.atomic_issued(op);
        dreq_out.push(unit, hop());
        pending[tid] = op;
        blocking = op;
        in_flight++;
        return 1;
      end

      OP_RAW: begin
        dreq_unit_t unit = '0;
        tid = alloc_tid();
        if (tid < 0) return 0;
        op.issue_cycle = now;
        op.tid = tid_t'(tid);
        unit.first = op.raw[0];
        unit.first.src = id;
        unit.first.tid = op.tid;
        if (op.raw_parts > 1) begin
          unit.two = 1;
          unit.second = op.raw[1];
          unit.second.src = id;
          unit.second.tid = op.tid;
        end
        dreq_out.push(unit, hop());
        pending[tid] = op;
        blocking = op;
        in_flight++;
        return 1;
      end

      default: return 1;
    endcase
  endfunction

  function void step(longint now);
    this.now = now;

    // Voluntary drop
    if (rng.below(1000) < cfg.l1_drop_permille) begin
      line_key_t valid_lines[$];
      foreach (lines[line]) if (lines[line].state == L1_VALID) valid_lines.push_back(line);
      if (valid_lines.size() != 0) begin
        drop_line(valid_lines[rng.below(valid_lines.size())]);
        voluntary_drops++;
      end
    end

    if (blocking != null && blocking.done) blocking = null;
    if (blocking == null && workload.size() != 0 && rng.chance(cfg.core_issue_percent)) begin
      if (issue(workload[0])) void'(workload.pop_front());
    end
  endfunction

  // Direct responses
  function void receive_response(drsp_flit_t flit);
    int tid = flit.tid;
    tb_log::check(flit.dst == id, $sformatf("L1 %0d got a response for L1 %0d", id, flit.dst));
    if (read_line.exists(tid)) begin
      receive_line(flit);
      return;
    end
    if (!pending.exists(tid)) begin
      tb_log::error($sformatf("L1 %0d: unsolicited %s response, tid %0d", id, flit.op.name(), tid));
      return;
    end
    begin
      tb_op op = pending[tid];
      tb_log::check(flit.last, $sformatf(
                    "L1 %0d: single-flit %s response without last", id, flit.op.name()));
      pending.delete(tid);
      free_tid(tid);
      op.rsp_op = flit.op;
      op.err = flit.err;
      op.value = flit.data[63:0];
      op.poison = flit.poison[0];
      op.done_cycle = now;
      op.done = 1;
      in_flight--;
      case (op.kind)
        OP_STORE: begin
          tb_log::check(flit.op == DRSP_WACK, $sformatf(
                        "L1 %0d: write tid %0d answered by %s", id, tid, flit.op.name()));
          ref_model.ack_write(op.write_id, now);
          foreach (store_buffer[i]) begin
            if (store_buffer[i] == op) begin
              store_buffer.delete(i);
              break;
            end
          end
          stores_done++;
        end
        OP_LL, OP_SC, OP_CAS, OP_AMO: begin
          drsp_op_e expected = (op.kind == OP_LL) ? DRSP_LL : (op.kind == OP_SC) ? DRSP_SC : DRSP_ATOMIC;
          tb_log::check(flit.op == expected, $sformatf(
                        "L1 %0d: %s tid %0d answered by %s", id, op.kind.name(), tid, flit.op.name()
                        ));
          if (!op.size64) op.value[63:32] = 0;
          ref_model.atomic_done(op);
        end
        default: ;
      endcase
    end
  endfunction

  function void receive_line(drsp_flit_t flit);
    int tid = flit.tid;
    tb_log::check(flit.op == DRSP_LINE, $sformatf(
                  "L1 %0d: read tid %0d answered by %s", id, tid, flit.op.name()));
    tb_log::check(flit.beat == beat_t'(fill_beats[tid]), $sformatf(
                  "L1 %0d: read tid %0d beat %0d arrived where beat %0d was due",
                  id,
                  tid,
                  flit.beat,
                  fill_beats[tid]
                  ));
    tb_log::check(flit.last == (fill_beats[tid] == BEATS - 1), $sformatf(
                  "L1 %0d: read tid %0d last flag %0d on beat %0d", id, tid, flit.last, flit.beat));
    fill_data[tid][128*fill_beats[tid]+:128] = flit.data;
    fill_poison[tid][2*fill_beats[tid]+:2]   = flit.poison;
    fill_beats[tid]++;
    if (fill_beats[tid] == BEATS) complete_fill(tid, flit.epoch);
  endfunction

  function void complete_fill(int tid, epoch_t epoch);
    line_key_t line = read_line[tid];
    tb_l1_line entry;
    line_data_t data = fill_data[tid];
    line_poison_t poison = fill_poison[tid];
    tb_op still_waiting[$];
    bit keep;
    read_line.delete(tid);
    fill_data.delete(tid);
    fill_poison.delete(tid);
    fill_beats.delete(tid);
    free_tid(tid);
    fills++;
    if (!lines.exists(line) || lines[line].state != L1_PENDING) begin
      tb_log::error($sformatf("L1 %0d: fill of line %h that is not pending", id, line));
      return;
    end
    entry = lines[line];

    // Registration wiped by a newer full invalidation
    if (entry.full_seen && epoch_older(epoch, entry.full_epoch)) begin
      foreach (entry.waiting[i]) begin
        if (entry.waiting[i].before_mark) finish_load(entry.waiting[i], data, poison, entry.read_cycle);
        else still_waiting.push_back(entry.waiting[i]);
      end
      fills_epoch_dropped++;
      lines.delete(line);
    end else if (entry.drop) begin
      foreach (entry.waiting[i]) begin
        if (entry.waiting[i].before_mark) finish_load(entry.waiting[i], data, poison, entry.read_cycle);
        else still_waiting.push_back(entry.waiting[i]);
      end
      fills_dropped++;
      lines.delete(line);
      cleanup_epochs[line].push_back(epoch);
      send_cleanup(line, 0, '0);
    end else begin
      keep = 1;
      foreach (entry.waiting[i]) begin
        finish_load(entry.waiting[i], data, poison, entry.read_cycle);
        if (entry.waiting[i].drop_after) keep = 0;
      end
      entry.waiting.delete();
      entry.state  = L1_VALID;
      entry.fill_epoch = epoch;
      entry.data   = data;
      entry.poison = poison;
      if (!keep) drop_line(line);
    end

    // Reads issued after the mark need a read of their own
    if (still_waiting.size() != 0) begin
      int new_tid = alloc_tid();
      tb_l1_line fresh = new();
      fresh.state   = L1_PENDING;
      fresh.read_cycle = now;
      fresh.waiting = still_waiting;
      lines[line]   = fresh;
      if (new_tid < 0) tb_log::error($sformatf("L1 %0d out of transaction ids", id));
      else send_read(line, new_tid);
    end
  endfunction

  // Coherence requests
  function void receive_coherence(creq_flit_t flit);
    line_key_t line = flit.line;
    case (flit.op)
      CREQ_UPDATE: begin
        int idx = flit.idx;
        update_flits[idx].push_back(flit);
        if (flit.last) begin
          if (lines.exists(line)) begin
            if (lines[line].state == L1_VALID) begin
              creq_flit_t parts[$] = update_flits[idx];
              foreach (parts[i]) begin
                lines[line].data =
                    merge_beat(lines[line].data, parts[i].beat, parts[i].be, parts[i].data);
                for (int w = 0; w < WORDS_PER_BEAT; w++) begin
                  if (parts[i].be[8*w+:8] == 8'hFF) lines[line].poison[2*parts[i].beat+w] = 0;
                end
              end
            end else begin
              mark_waiting(lines[line]);
              lines[line].drop = 1;
            end
          end
          update_flits.delete(idx);
          send_ack(flit.idx);
        end
      end
      CREQ_INVAL, CREQ_BCAST_INVAL: begin
        if (lines.exists(line)) begin
          if (lines[line].state == L1_VALID) begin
            cleanup_epochs[line].push_back(lines[line].fill_epoch);
            lines.delete(line);
            send_cleanup(line, 0, '0);
          end else begin
            mark_waiting(lines[line]);
            lines[line].drop = 1;
          end
        end
      end
      default: begin
        if (lines.exists(line)) begin
          if (lines[line].state == L1_VALID) lines.delete(line);
          else begin
            mark_waiting(lines[line]);
            lines[line].drop       = 1;
            lines[line].full_seen  = 1;
            lines[line].full_epoch = flit.epoch;
            full_inval_pending++;
          end
        end
        send_cleanup(line, 1, flit.idx);
      end
    endcase
  endfunction

  // Acceptance at the slice port, for tests that depend on arrival order
  function void note_accept(int tid, longint cycle);
    if (pending.exists(tid)) begin
      if (pending[tid].accept_cycle < 0) pending[tid].accept_cycle = cycle;
    end else if (read_line.exists(tid) && lines.exists(read_line[tid])) begin
      tb_l1_line entry = lines[read_line[tid]];
      foreach (entry.waiting[i])
      if (entry.waiting[i].accept_cycle < 0) entry.waiting[i].accept_cycle = cycle;
    end
  endfunction

  function bit holds(line_key_t line);
    return lines.exists(line) && lines[line].state == L1_VALID;
  endfunction
endclass
