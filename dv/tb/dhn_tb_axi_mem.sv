// AXI4 slave memory model with latency, backpressure, reordering and error injection
module dhn_tb_axi_mem #(
    parameter type req_t = dhn_pkg::mem_axi_req_t,
    parameter type rsp_t = dhn_pkg::mem_axi_rsp_t,
    parameter int unsigned IdW = dhn_pkg::MemAxiIdW,
    parameter string Name = "mem",
    // Limits of the master, 0 to leave unchecked
    parameter int unsigned MaxReads = 0,
    parameter int unsigned MaxWrites = 0,
    // Memory master of the slice, with whole-line bursts and unique ids
    parameter bit LineBursts = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  req_t req_i,
    output rsp_t rsp_o
);
  import dhn_pkg::*;
  import dhn_tb_pkg::*;

  localparam int unsigned NumIds = 1 << IdW;
  localparam int unsigned LaneBytes = FlitBytes;
  typedef logic [FlitW-1:0] beat_t;
  typedef logic [PaW-1:0] addr_t;

  // Knobs, set by the harness
  int unsigned latency_min = 1;
  int unsigned latency_max = 30;
  int unsigned fixed_latency = 0;
  bit stall_on_global = 1'b1;
  int unsigned stall_pct = 0;
  bit reorder = 1'b1;
  bit interleave = 1'b1;
  bit full_strobes = LineBursts;

  // ARREADY held low while set, on top of the random stalls
  bit ar_hold = 1'b0;

  // Storage by line address PA[47:6]
  line_data_t lines[line_t];
  resp_err_e error_lines[line_t];

  // Bursts in flight
  typedef struct {
    logic [IdW-1:0] id;
    addr_t addr;
    int unsigned len;
    int unsigned size;
    logic [1:0] burst;
    longint due;
    longint seq;
    longint start;
    int unsigned beat;
    resp_err_e resp;
  } burst_t;

  burst_t reads[NumIds][$];
  burst_t writes_pending[$];
  burst_t write_resps[NumIds][$];
  int unsigned reads_open;
  int unsigned writes_open;
  int active_read_id;
  longint next_seq;

  // Statistics
  longint ar_count;
  longint aw_count;
  longint r_beats;
  longint w_beats;
  longint error_resps;

  // Storage access
  function automatic line_data_t read_line(line_t pa_line);
    if (lines.exists(pa_line)) return lines[pa_line];
    return line_seed_data(pa_line >> SliceIdW);
  endfunction

  function automatic void write_line(line_t pa_line, line_data_t data);
    lines[pa_line] = data;
  endfunction

  function automatic beat_t read_beat(addr_t addr);
    line_data_t line = read_line(line_t'(addr >> LineOffW));
    return addr[5] ? line[511:256] : line[255:0];
  endfunction

  function automatic void write_beat(addr_t addr, beat_t data, logic [LaneBytes-1:0] strb);
    line_t pa_line = line_t'(addr >> LineOffW);
    line_data_t line = read_line(pa_line);
    int unsigned base = addr[5] ? 256 : 0;
    for (int lane = 0; lane < LaneBytes; lane++) begin
      if (strb[lane]) line[base+lane*8+:8] = data[lane*8+:8];
    end
    lines[pa_line] = line;
  endfunction

  // Error injection by slice line
  function automatic void set_error(line_t line, resp_err_e resp);
    error_lines[line_t'(line_addr(line) >> LineOffW)] = resp;
  endfunction

  function automatic void clear_errors();
    error_lines.delete();
  endfunction

  function automatic bit stalled();
    return stall_on_global ? stall_cycle : chance(stall_pct);
  endfunction

  function automatic bit id_open(logic [IdW-1:0] id);
    if (reads[id].size() != 0 || write_resps[id].size() != 0) return 1'b1;
    foreach (writes_pending[index]) if (writes_pending[index].id == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void note_latency(longint start);
    if (cycle - start > memory_latency_max) memory_latency_max = cycle - start;
  endfunction

  function automatic int unsigned pending_reads();
    return reads_open;
  endfunction

  function automatic int unsigned pending_writes();
    return writes_open + writes_pending.size();
  endfunction

  // Burst address arithmetic
  function automatic addr_t beat_addr(burst_t burst, int unsigned beat);
    addr_t bytes = addr_t'(1) << burst.size;
    addr_t aligned = (burst.addr / bytes) * bytes;
    addr_t wrap_bytes;
    addr_t wrap_base;
    case (burst.burst)
      2'b00: return burst.addr;
      2'b10: begin
        wrap_bytes = bytes * addr_t'(burst.len + 1);
        wrap_base = (burst.addr / wrap_bytes) * wrap_bytes;
        return wrap_base + ((aligned - wrap_base + bytes * addr_t'(beat)) % wrap_bytes);
      end
      default: return (beat == 0) ? burst.addr : aligned + bytes * addr_t'(beat);
    endcase
  endfunction

  function automatic resp_err_e burst_resp(burst_t burst);
    resp_err_e resp = RespOkay;
    for (int unsigned beat = 0; beat <= burst.len; beat++) begin
      line_t pa_line = line_t'(beat_addr(burst, beat) >> LineOffW);
      if (error_lines.exists(pa_line) && error_lines[pa_line] > resp) resp = error_lines[pa_line];
    end
    return resp;
  endfunction

  function automatic longint due_cycle();
    if (fixed_latency != 0) return cycle + longint'(fixed_latency);
    return cycle + longint'(rand_between(latency_min, latency_max));
  endfunction

  // Checks on an address phase
  function automatic void check_ax(string channel, logic [IdW-1:0] id, addr_t addr,
                                   int unsigned len, int unsigned size, logic [1:0] burst);
    addr_t bytes = addr_t'(1) << size;
    addr_t last;
    if (size > $clog2(LaneBytes)) tb_error($sformatf("%s %s size %0d wider than the bus", Name, channel, size));
    if (burst == 2'b11) tb_error($sformatf("%s %s reserved burst type", Name, channel));
    if (burst == 2'b10) begin
      if (!(len inside {1, 3, 7, 15})) tb_error($sformatf("%s %s WRAP with len %0d", Name, channel, len));
      if (addr % bytes != 0) tb_error($sformatf("%s %s unaligned WRAP at %0h", Name, channel, addr));
    end
    if (burst == 2'b01) begin
      last = (addr / bytes) * bytes + bytes * addr_t'(len);
      if ((addr >> 12) != (last >> 12)) tb_error($sformatf("%s %s burst at %0h crosses 4 KiB", Name, channel, addr));
    end
    if (LineBursts) begin
      tb_check(len == 1 && size == 5 && burst == 2'b01 && addr[5:0] == '0,
               $sformatf("%s %s id %0d is not a whole-line INCR burst (addr %0h len %0d size %0d burst %0d)",
                         Name, channel, id, addr, len, size, burst));
      tb_check(addr[LineOffW+:SliceIdW] == slice_id[SliceIdW-1:0],
               $sformatf("%s %s addr %0h belongs to another slice", Name, channel, addr));
    end
  endfunction

  // Handshake stability on the master side
  req_t previous;
  rsp_t previous_rsp;
  bit previous_valid;

  always @(posedge clk_i) begin
    if (rst_ni && previous_valid) begin
      if (previous.ar_valid && !previous_rsp.ar_ready) begin
        tb_check(req_i.ar_valid && req_i.ar == previous.ar, $sformatf("%s AR changed or dropped before ready", Name));
      end
      if (previous.aw_valid && !previous_rsp.aw_ready) begin
        tb_check(req_i.aw_valid && req_i.aw == previous.aw, $sformatf("%s AW changed or dropped before ready", Name));
      end
      if (previous.w_valid && !previous_rsp.w_ready) begin
        tb_check(req_i.w_valid && req_i.w == previous.w, $sformatf("%s W changed or dropped before ready", Name));
      end
    end
    previous <= req_i;
    previous_rsp <= rsp_o;
    previous_valid <= rst_ni;
  end

  // Main process
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < NumIds; id++) begin
        reads[id].delete();
        write_resps[id].delete();
      end
      writes_pending.delete();
      reads_open = 0;
      writes_open = 0;
      active_read_id = -1;
      rsp_o <= '0;
    end else begin
      burst_t burst;
      beat_t data;
      addr_t addr;

      // Read address
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        burst.id = req_i.ar.id;
        burst.addr = req_i.ar.addr;
        burst.len = req_i.ar.len;
        burst.size = req_i.ar.size;
        burst.burst = req_i.ar.burst;
        burst.due = due_cycle();
        burst.seq = next_seq++;
        burst.start = cycle;
        burst.beat = 0;
        burst.resp = RespOkay;
        burst.resp = burst_resp(burst);
        check_ax("AR", burst.id, burst.addr, burst.len, burst.size, burst.burst);
        if (LineBursts && id_open(burst.id)) begin
          tb_error($sformatf("%s AR id %0d reused while a transaction on it is open", Name, burst.id));
        end
        reads[burst.id].push_back(burst);
        reads_open++;
        ar_count++;
        mem_reads++;
        if (MaxReads != 0 && reads_open > MaxReads) begin
          tb_error($sformatf("%s %0d reads open, limit %0d", Name, reads_open, MaxReads));
        end
      end

      // Write address
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        burst.id = req_i.aw.id;
        burst.addr = req_i.aw.addr;
        burst.len = req_i.aw.len;
        burst.size = req_i.aw.size;
        burst.burst = req_i.aw.burst;
        burst.beat = 0;
        burst.due = 0;
        burst.start = cycle;
        burst.resp = RespOkay;
        burst.resp = burst_resp(burst);
        check_ax("AW", burst.id, burst.addr, burst.len, burst.size, burst.burst);
        if (LineBursts && id_open(burst.id)) begin
          tb_error($sformatf("%s AW id %0d reused while a transaction on it is open", Name, burst.id));
        end
        writes_pending.push_back(burst);
        aw_count++;
        mem_writes++;
        if (MaxWrites != 0 && writes_open + writes_pending.size() > MaxWrites) begin
          tb_error($sformatf("%s %0d writes open, limit %0d", Name,
                             writes_open + writes_pending.size(), MaxWrites));
        end
      end

      // Write data, applied once its address is known. W ahead of AW is
      // held off by w_ready below.
      if (req_i.w_valid && rsp_o.w_ready) begin
        if (writes_pending.size() == 0) begin
          tb_error($sformatf("%s W beat with no write address", Name));
        end else begin
          burst = writes_pending[0];
          addr = beat_addr(burst, burst.beat);
          check_strobes(burst, addr, req_i.w.strb);
          if (full_strobes) tb_check(req_i.w.strb == '1, $sformatf("%s W beat at %0h with strobes %0h", Name, addr, req_i.w.strb));
          if (burst.resp == RespOkay) write_beat(addr, req_i.w.data, req_i.w.strb);
          tb_check(req_i.w.last == (burst.beat == burst.len),
                   $sformatf("%s WLAST %0d on beat %0d of %0d", Name, req_i.w.last, burst.beat, burst.len + 1));
          w_beats++;
          burst.beat++;
          if (burst.beat > burst.len) begin
            void'(writes_pending.pop_front());
            burst.due = due_cycle();
            burst.seq = next_seq++;
            write_resps[burst.id].push_back(burst);
            writes_open++;
          end else begin
            writes_pending[0] = burst;
          end
        end
      end

      // Read data
      if (rsp_o.r_valid && req_i.r_ready) begin
        burst = reads[active_read_id][0];
        burst.beat++;
        r_beats++;
        if (burst.beat > burst.len) begin
          void'(reads[active_read_id].pop_front());
          reads_open--;
          note_latency(burst.start);
          active_read_id = -1;
        end else begin
          reads[active_read_id][0] = burst;
          if (interleave) active_read_id = -1;
        end
        rsp_o.r_valid <= 1'b0;
      end
      if (!rsp_o.r_valid || req_i.r_ready) begin
        if (active_read_id < 0) active_read_id = pick_read();
        if (active_read_id >= 0) begin
          burst = reads[active_read_id][0];
          addr = beat_addr(burst, burst.beat);
          rsp_o.r_valid <= 1'b1;
          rsp_o.r.id <= burst.id;
          rsp_o.r.data <= read_beat(addr);
          rsp_o.r.resp <= burst.resp;
          rsp_o.r.last <= (burst.beat == burst.len);
          if (burst.resp != RespOkay) error_resps++;
        end else begin
          rsp_o.r_valid <= 1'b0;
        end
      end

      // Write response
      if (rsp_o.b_valid && req_i.b_ready) begin
        note_latency(write_resps[rsp_o.b.id].pop_front().start);
        writes_open--;
        rsp_o.b_valid <= 1'b0;
      end
      if (!rsp_o.b_valid || req_i.b_ready) begin
        automatic int id = pick_write();
        if (id >= 0) begin
          rsp_o.b_valid <= 1'b1;
          rsp_o.b.id <= write_resps[id][0].id;
          rsp_o.b.resp <= write_resps[id][0].resp;
          if (write_resps[id][0].resp != RespOkay) error_resps++;
        end else begin
          rsp_o.b_valid <= 1'b0;
        end
      end

      // Ready backpressure, on the harness's stall cycles or at our own rate
      rsp_o.ar_ready <= !stalled() && !ar_hold;
      rsp_o.aw_ready <= !stalled();
      rsp_o.w_ready <= !stalled() && writes_pending.size() != 0;
    end
  end

  // Strobes must stay inside the bytes the beat addresses
  function automatic void check_strobes(burst_t burst, addr_t addr, logic [LaneBytes-1:0] strb);
    int unsigned bytes = 1 << burst.size;
    int unsigned first = addr % LaneBytes;
    int unsigned last = (addr / bytes) * bytes % LaneBytes + bytes - 1;
    for (int lane = 0; lane < LaneBytes; lane++) begin
      if (strb[lane] && (lane < first || lane > last)) begin
        tb_error($sformatf("%s W strobe on lane %0d outside beat at %0h size %0d", Name, lane, addr, burst.size));
        break;
      end
    end
  endfunction

  // Choose a burst whose response is due. Without reordering only the oldest
  // may go, and it holds back younger ones on other ids.
  function automatic int pick_due(ref burst_t queues[NumIds][$]);
    int candidates[$];
    int oldest = -1;
    longint oldest_seq = 0;
    for (int id = 0; id < NumIds; id++) begin
      if (queues[id].size() != 0 && (oldest < 0 || queues[id][0].seq < oldest_seq)) begin
        oldest = id;
        oldest_seq = queues[id][0].seq;
      end
      if (queues[id].size() != 0 && queues[id][0].due <= cycle) candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    if (!reorder) return (queues[oldest][0].due <= cycle) ? oldest : -1;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  function automatic int pick_read();
    return pick_due(reads);
  endfunction

  function automatic int pick_write();
    return pick_due(write_resps);
  endfunction

endmodule
