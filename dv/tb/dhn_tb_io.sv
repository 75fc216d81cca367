// AXI4 master for the I/O-coherent ports
module dhn_tb_io #(
    parameter type io_req_t = dhn_pkg::io_axi_req_t,
    parameter type io_rsp_t = dhn_pkg::io_axi_rsp_t,
    parameter int unsigned IdW = dhn_pkg::IoAxiIdW,
    parameter string Name = "io",
    parameter int unsigned Timeout = 20000
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    output io_req_t req_o,
    input  io_rsp_t rsp_i
);
  import dhn_pkg::*;
  import dhn_tb_pkg::*;

  localparam int unsigned NumIds = 1 << IdW;
  localparam int unsigned LaneBytes = FlitBytes;
  typedef logic [PaW-1:0] addr_t;
  typedef logic [7:0] byte_t;

  // Knobs. A B or R stall starts on stall_pct of cycles and lasts up to
  // stall_run cycles.
  int unsigned stall_pct = 0;
  int unsigned stall_run = 1;

  // Channel ownership between concurrent callers
  bit aw_busy;
  bit ar_busy;

  // Responses by id, in the order the bursts were issued on that id
  int unsigned b_issued[NumIds];
  int unsigned b_done[NumIds];
  resp_err_e b_resps[NumIds][int unsigned];
  int unsigned r_issued[NumIds];
  int unsigned r_done[NumIds];
  byte_t r_beats[NumIds][int unsigned][$];
  resp_err_e r_resps[NumIds][int unsigned];
  bit r_last_ok[NumIds][int unsigned];
  int unsigned r_expected_beats[NumIds][int unsigned];
  int unsigned r_beat_count[NumIds];

  longint writes_done = 0;
  longint reads_done = 0;
  longint unexpected = 0;

  // Bursts that a caller has started and not yet seen answered, and the
  // resets seen, so that a burst cut off by a reset ends without an error
  int unsigned open_bursts = 0;
  int unsigned generation = 0;
  longint abandoned = 0;

  always @(negedge rst_ni) generation++;

  // Bursts that a test has queued for this port and not yet seen answered
  int unsigned queued = 0;

  function automatic bit idle();
    return open_bursts == 0 && traffic_ops == 0 && queued == 0;
  endfunction

  // Random traffic over a pool of lines, from a few workers at once so that
  // bursts overlap. Most bursts are INCR or WRAP within one line, with every
  // size and start, and a few are FIXED, exclusive, or refused.
  localparam int unsigned MaxWorkers = 8;
  int unsigned traffic_ops = 0;
  int unsigned traffic_workers = 4;
  line_t traffic_base = 0;
  int unsigned traffic_lines = 1;
  int unsigned traffic_write_pct = 50;
  int unsigned traffic_odd_pct = 4;

  function automatic void start_traffic(int unsigned ops, line_t base, int unsigned lines);
    traffic_ops = ops;
    traffic_base = base;
    traffic_lines = (lines == 0) ? 1 : lines;
  endfunction

  task automatic random_burst();
    line_t line = traffic_base + line_t'($urandom_range(traffic_lines - 1, 0));
    logic [IdW-1:0] id = IdW'($urandom);
    bit write = chance(traffic_write_pct);
    bit wrap = chance(25);
    bit fixed = 1'b0;
    bit lock = chance(5);
    int unsigned size = $urandom_range(5, 0);
    int unsigned bytes = 1 << size;
    int unsigned offset;
    int unsigned length;
    addr_t start;
    byte_t data[$];
    resp_err_e resp;
    if (chance(traffic_odd_pct)) fixed = 1'b1;
    if (wrap && !fixed) begin
      int unsigned beats = 2 << $urandom_range(size == 5 ? 0 : (size == 4 ? 1 : 2), 0);
      length = beats * bytes;
      offset = bytes * $urandom_range(LineBytes / bytes - 1, 0);
    end else if (chance(20)) begin
      offset = 0;
      length = LineBytes;
      size = 5;
    end else begin
      offset = $urandom_range(LineBytes - 1, 0);
      length = $urandom_range(LineBytes - offset, 1);
      if (fixed) length = (length > bytes) ? bytes : length;
    end
    start = line_addr(line, offset);

    // Another slice's line is refused with DECERR
    if (chance(traffic_odd_pct)) start ^= addr_t'(1) << LineOffW;
    if (write) begin
      repeat (length) data.push_back(byte_t'($urandom));
      write_burst(id, start, (wrap || fixed || length == LineBytes) ? size : $urandom_range(5, 0), data, resp, wrap,
                  fixed, lock);
    end else begin
      read_burst(id, start, (wrap || fixed || length == LineBytes) ? size : $urandom_range(5, 0), length, data, resp,
                 wrap, fixed, lock);
    end
  endtask

  task automatic traffic_worker(int unsigned worker);
    forever begin
      @(posedge clk_i);
      if (rst_ni && worker < traffic_workers && traffic_ops != 0) begin
        traffic_ops--;
        random_burst();
      end
    end
  endtask

  initial begin
    for (int unsigned worker = 0; worker < MaxWorkers; worker++) begin
      fork
        automatic int unsigned slot = worker;
        traffic_worker(slot);
      join_none
    end
  end

  // Response collection and ready backpressure
  int unsigned b_stall_left;
  int unsigned r_stall_left;

  function automatic bit ready_now(ref int unsigned stall_left);
    if (stall_left == 0 && chance(stall_pct)) stall_left = (stall_run > 1) ? $urandom_range(stall_run, 1) : 1;
    if (stall_left == 0) return 1'b1;
    stall_left--;
    return 1'b0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o.b_ready <= 1'b0;
      req_o.r_ready <= 1'b0;
      req_o.aw_valid <= 1'b0;
      req_o.w_valid <= 1'b0;
      req_o.ar_valid <= 1'b0;
      for (int id = 0; id < NumIds; id++) begin
        b_issued[id] = 0;
        b_done[id] = 0;
        r_issued[id] = 0;
        r_done[id] = 0;
        r_beat_count[id] = 0;
        b_resps[id].delete();
        r_beats[id].delete();
        r_resps[id].delete();
        r_last_ok[id].delete();
        r_expected_beats[id].delete();
      end
      aw_busy = 1'b0;
      ar_busy = 1'b0;
      b_stall_left = 0;
      r_stall_left = 0;
    end else begin
      if (rsp_i.b_valid && req_o.b_ready) begin
        automatic int unsigned id = rsp_i.b.id;
        if (b_done[id] >= b_issued[id]) begin
          unexpected++;
          tb_error($sformatf("%s B on id %0d with no write open", Name, id));
        end else begin
          b_resps[id][b_done[id]] = rsp_i.b.resp;
          b_done[id]++;
        end
      end
      if (rsp_i.r_valid && req_o.r_ready) begin
        automatic int unsigned id = rsp_i.r.id;
        automatic int unsigned ticket = r_done[id];
        if (ticket >= r_issued[id]) begin
          unexpected++;
          tb_error($sformatf("%s R on id %0d with no read open", Name, id));
        end else begin
          for (int lane = 0; lane < LaneBytes; lane++) r_beats[id][ticket].push_back(rsp_i.r.data[lane*8+:8]);
          if (rsp_i.r.resp > r_resps[id][ticket]) r_resps[id][ticket] = rsp_i.r.resp;
          r_beat_count[id]++;
          if (rsp_i.r.last) begin
            r_last_ok[id][ticket] = (r_beat_count[id] == r_expected_beats[id][ticket]);
            r_beat_count[id] = 0;
            r_done[id]++;
          end else if (r_beat_count[id] >= r_expected_beats[id][ticket]) begin
            tb_error($sformatf("%s R on id %0d runs past %0d beats without RLAST", Name, id,
                               r_expected_beats[id][ticket]));
          end
        end
      end
      req_o.b_ready <= ready_now(b_stall_left);
      req_o.r_ready <= ready_now(r_stall_left);
    end
  end

  // Beat address of an INCR or WRAP burst
  function automatic addr_t beat_addr(addr_t start, int unsigned size, int unsigned beats, bit wrap,
                                      int unsigned beat, bit fixed = 1'b0);
    addr_t bytes = addr_t'(1) << size;
    addr_t span = bytes * addr_t'(beats);
    addr_t base = (start / span) * span;
    if (fixed) return start;
    if (wrap) return base + (start - base + bytes * addr_t'(beat)) % span;
    if (beat == 0) return start;
    return (start / bytes) * bytes + bytes * addr_t'(beat);
  endfunction

  function automatic int unsigned burst_beats(addr_t start, int unsigned size, int unsigned length, bit wrap,
                                              bit fixed = 1'b0);
    int unsigned bytes = 1 << size;
    if (fixed) return (length + bytes - 1) / bytes;
    if (wrap) return length / bytes;
    return (start % bytes + length + bytes - 1) / bytes;
  endfunction

  // Write burst of 2**size-byte beats. data holds the bytes in transfer
  // order, which for INCR is byte start + i. A WRAP burst must start aligned
  // and carry 2, 4, 8 or 16 whole beats. A FIXED burst writes every beat at
  // start. A time-out returns DECERR, and a burst cut off by a reset returns
  // OKAY with no check.
  task automatic write_burst(input logic [IdW-1:0] id, input addr_t start, input int unsigned size,
                             input byte_t data[$], output resp_err_e resp, input bit wrap = 1'b0,
                             input bit fixed = 1'b0, input bit lock = 1'b0);
    int unsigned bytes = 1 << size;
    int unsigned beats = burst_beats(start, size, data.size(), wrap, fixed);
    int unsigned ticket;
    int unsigned index = 0;
    int unsigned waited = 0;
    int unsigned born = generation;

    // A burst begun in the time step that releases reset waits for the
    // release, or the reset branch above would clear its ticket
    while (!rst_ni) @(posedge clk_i);
    resp = RespOkay;
    open_bursts++;
    while (aw_busy && born == generation) @(posedge clk_i);
    if (born != generation) begin
      write_abandon();
      return;
    end
    aw_busy = 1'b1;
    ticket = b_issued[id]++;

    // Address
    @(posedge clk_i);
    req_o.aw_valid <= 1'b1;
    req_o.aw.id <= id;
    req_o.aw.addr <= start;
    req_o.aw.len <= 8'(beats - 1);
    req_o.aw.size <= 3'(size);
    req_o.aw.burst <= fixed ? 2'b00 : wrap ? 2'b10 : 2'b01;
    req_o.aw.lock <= lock;
    req_o.aw.cache <= 4'b0011;
    req_o.aw.prot <= '0;
    req_o.aw.qos <= '0;
    do @(posedge clk_i); while (!rsp_i.aw_ready && rst_ni && born == generation);
    req_o.aw_valid <= 1'b0;

    // Data
    for (int unsigned beat = 0; beat < beats && born == generation; beat++) begin
      addr_t addr = beat_addr(start, size, beats, wrap, beat, fixed);
      logic [FlitW-1:0] wdata = '0;
      logic [LaneBytes-1:0] strb = '0;
      int unsigned lane = addr % LaneBytes;
      int unsigned end_lane = (addr / bytes) * bytes % LaneBytes + bytes;
      for (; lane < end_lane && index < data.size(); lane++) begin
        wdata[lane*8+:8] = data[index++];
        strb[lane] = 1'b1;
      end
      req_o.w_valid <= 1'b1;
      req_o.w.data <= wdata;
      req_o.w.strb <= strb;
      req_o.w.last <= (beat == beats - 1);
      do @(posedge clk_i); while (!rsp_i.w_ready && rst_ni && born == generation);
    end
    req_o.w_valid <= 1'b0;
    if (born != generation) begin
      write_abandon();
      return;
    end
    aw_busy = 1'b0;

    // Response
    while (b_done[id] <= ticket && waited < Timeout && born == generation) begin
      @(posedge clk_i);
      waited++;
    end
    if (born != generation) begin
      abandoned++;
    end else if (b_done[id] > ticket) begin
      resp = b_resps[id][ticket];
      b_resps[id].delete(ticket);
      writes_done++;
    end else begin
      resp = RespDecErr;
      tb_error($sformatf("%s write id %0d at %0h got no B in %0d cycles", Name, id, start, waited));
    end
    open_bursts--;
  endtask

  // A reset has cleared the channel state, so only the valids are dropped
  task automatic write_abandon();
    req_o.aw_valid <= 1'b0;
    req_o.w_valid <= 1'b0;
    abandoned++;
    open_bursts--;
  endtask

  // Read burst of length bytes, returned in transfer order
  task automatic read_burst(input logic [IdW-1:0] id, input addr_t start, input int unsigned size,
                            input int unsigned length, output byte_t data[$],
                            output resp_err_e resp, input bit wrap = 1'b0, input bit fixed = 1'b0,
                            input bit lock = 1'b0);
    int unsigned bytes = 1 << size;
    int unsigned beats = burst_beats(start, size, length, wrap, fixed);
    int unsigned ticket;
    int unsigned waited = 0;
    int unsigned born = generation;

    // A burst begun in the time step that releases reset waits for the
    // release, or the reset branch above would clear its ticket
    while (!rst_ni) @(posedge clk_i);
    resp = RespOkay;
    data.delete();
    open_bursts++;
    while (ar_busy && born == generation) @(posedge clk_i);
    if (born != generation) begin
      read_abandon();
      return;
    end
    ar_busy = 1'b1;
    ticket = r_issued[id]++;
    r_expected_beats[id][ticket] = beats;
    r_resps[id][ticket] = RespOkay;

    @(posedge clk_i);
    req_o.ar_valid <= 1'b1;
    req_o.ar.id <= id;
    req_o.ar.addr <= start;
    req_o.ar.len <= 8'(beats - 1);
    req_o.ar.size <= 3'(size);
    req_o.ar.burst <= fixed ? 2'b00 : wrap ? 2'b10 : 2'b01;
    req_o.ar.lock <= lock;
    req_o.ar.cache <= 4'b0011;
    req_o.ar.prot <= '0;
    req_o.ar.qos <= '0;
    do @(posedge clk_i); while (!rsp_i.ar_ready && rst_ni && born == generation);
    req_o.ar_valid <= 1'b0;
    if (born != generation) begin
      read_abandon();
      return;
    end
    ar_busy = 1'b0;

    while (r_done[id] <= ticket && waited < Timeout && born == generation) begin
      @(posedge clk_i);
      waited++;
    end
    if (born != generation) begin
      abandoned++;
      open_bursts--;
      return;
    end
    if (r_done[id] <= ticket) begin
      resp = RespDecErr;
      tb_error($sformatf("%s read id %0d at %0h got no RLAST in %0d cycles", Name, id, start, waited));
      open_bursts--;
      return;
    end
    tb_check(r_last_ok[id][ticket], $sformatf("%s read id %0d at %0h: RLAST on the wrong beat", Name, id, start));

    // Pick the addressed bytes out of each beat
    for (int unsigned beat = 0; beat < beats; beat++) begin
      addr_t addr = beat_addr(start, size, beats, wrap, beat, fixed);
      int unsigned lane = addr % LaneBytes;
      int unsigned end_lane = (addr / bytes) * bytes % LaneBytes + bytes;
      for (; lane < end_lane && data.size() < length; lane++) begin
        data.push_back(r_beats[id][ticket][beat*LaneBytes+lane]);
      end
    end
    resp = r_resps[id][ticket];
    r_beats[id].delete(ticket);
    r_resps[id].delete(ticket);
    r_last_ok[id].delete(ticket);
    r_expected_beats[id].delete(ticket);
    reads_done++;
    open_bursts--;
  endtask

  task automatic read_abandon();
    req_o.ar_valid <= 1'b0;
    abandoned++;
    open_bursts--;
  endtask

  // While the ports are tied off, we hold every request channel valid for a
  // while and require that nothing is accepted or answered. The valids are
  // dropped afterwards without a handshake, which AXI forbids, so this probe
  // is only for a port that is not built.
  task automatic expect_no_accept(input int unsigned cycles);
    int unsigned accepted = 0;
    @(posedge clk_i);
    req_o.aw_valid <= 1'b1;
    req_o.aw <= '{id: '0, addr: line_addr(0), len: 8'd1, size: 3'd5, burst: 2'b01, cache: 4'b0011,
                  default: '0};
    req_o.w_valid <= 1'b1;
    req_o.w <= '{data: '1, strb: '1, last: 1'b0};
    req_o.ar_valid <= 1'b1;
    req_o.ar <= '{id: '0, addr: line_addr(1), len: 8'd1, size: 3'd5, burst: 2'b01, cache: 4'b0011,
                  default: '0};
    repeat (cycles) begin
      @(posedge clk_i);
      if (rsp_i.aw_ready || rsp_i.w_ready || rsp_i.ar_ready || rsp_i.b_valid || rsp_i.r_valid) begin
        accepted++;
      end
    end
    req_o.aw_valid <= 1'b0;
    req_o.w_valid <= 1'b0;
    req_o.ar_valid <= 1'b0;
    tb_check(accepted == 0, $sformatf("%s port accepted or answered on %0d of %0d cycles", Name,
                                      accepted, cycles));
  endtask

endmodule
