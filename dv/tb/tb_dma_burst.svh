// One DMA burst: its AXI fields, the beat addresses by the AXI rules, and what came back
class tb_dma_burst;
  static int unsigned next_serial;

  int unsigned serial;
  bit write;
  int unsigned id;
  addr_t addr;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
  bit [3:0] region;

  // Write payload, one entry a beat, and whether W is offered before the AW handshake
  data_t wdata[$];
  be_t wstrb[$];
  bit w_early;

  // Response the port owes by the burst rules: OKAY for an accepted burst
  bit [1:0] refusal;

  // Progress at the pins
  longint queued_cycle = -1;
  longint addr_cycle = -1;
  longint last_w_cycle = -1;
  longint first_r_valid = -1;
  longint first_r_cycle = -1;
  longint b_valid_cycle = -1;
  longint done_cycle = -1;
  int unsigned w_sent;
  data_t rdata[$];
  bit [1:0] rresp[$];
  bit [1:0] bresp;
  bit done;
  int write_id = -1;

  function new();
    serial = next_serial++;
  endfunction

  function int unsigned beats();
    return int'(len) + 1;
  endfunction

  function int unsigned beat_bytes();
    return 1 << size;
  endfunction

  function line_key_t line();
    return addr[ADDR_W-1:OFFSET_W];
  endfunction

  // Refusal cause in the order of the interface's table, OKAY when accepted
  function bit [1:0] check(slice_t slice);
    longint unsigned start = addr;
    longint unsigned bytes = beat_bytes();
    longint unsigned count = beats();
    if (addr[11:6] != slice) return AXI_RESP_DECERR;
    if (size > 4) return AXI_RESP_SLVERR;
    if (burst == AXI_BURST_RESERVED) return AXI_RESP_SLVERR;
    if (burst == AXI_BURST_INCR) begin
      longint unsigned last = (start / bytes) * bytes + count * bytes - 1;
      if ((last >> OFFSET_W) != (start >> OFFSET_W)) return AXI_RESP_SLVERR;
    end
    if (burst == AXI_BURST_WRAP) begin
      if (!(count inside {2, 4, 8, 16}) || start % bytes != 0 || count * bytes > LINE_BYTES)
        return AXI_RESP_SLVERR;
    end
    return AXI_RESP_OKAY;
  endfunction

  // Address of beat i
  function addr_t beat_addr(int unsigned i);
    longint unsigned start = addr;
    longint unsigned bytes = beat_bytes();
    longint unsigned window = beats() * bytes;
    longint unsigned base;
    case (burst)
      AXI_BURST_FIXED: return addr;
      AXI_BURST_WRAP: begin
        base = (start / window) * window;
        return addr_t'(base + ((start - base + i * bytes) % window));
      end
      default: begin
        if (i == 0) return addr;
        return addr_t'((start / bytes) * bytes + i * bytes);
      end
    endcase
  endfunction

  // Byte lanes from the beat's address to the end of its container
  function be_t active_lanes(int unsigned i);
    addr_t a = beat_addr(i);
    int unsigned first = a[3:0];
    int unsigned last = ((a[3:0] / beat_bytes()) * beat_bytes()) + beat_bytes() - 1;
    be_t lanes = '0;
    for (int b = first; b <= last; b++) lanes[b] = 1;
    return lanes;
  endfunction

  // Bytes of the line that the write changes, the later beat winning
  function void write_effect(output bit [LINE_BYTES-1:0] mask, output line_data_t data);
    mask = '0;
    data = '0;
    for (int i = 0; i < beats(); i++) begin
      addr_t a = beat_addr(i);
      be_t   lanes = active_lanes(i) & wstrb[i];
      for (int b = 0; b < BE_W; b++) begin
        if (lanes[b]) begin
          mask[16*a[5:4]+b] = 1;
          data[8*(16*a[5:4]+b)+:8] = wdata[i][8*b+:8];
        end
      end
    end
  endfunction

  function string burst_name();
    case (burst)
      AXI_BURST_FIXED: return "FIXED";
      AXI_BURST_INCR: return "INCR";
      AXI_BURST_WRAP: return "WRAP";
      default: return "reserved";
    endcase
  endfunction

  function string describe();
    return $sformatf(
        "DMA %s %0d (ID %0d, %s of %0d x %0d bytes at %h%s)",
        write ? "write" : "read",
        serial,
        id,
        burst_name(),
        beats(),
        1 << size,
        addr,
        lock ? ", exclusive" : ""
    );
  endfunction
endclass
