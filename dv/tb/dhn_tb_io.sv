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

  // Knobs
  int unsigned stall_pct = 0;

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

  longint writes_done;
  longint reads_done;
  longint unexpected;

  initial req_o = '0;

  // Response collection and ready backpressure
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
      req_o.b_ready <= !chance(stall_pct);
      req_o.r_ready <= !chance(stall_pct);
    end
  end

  // Beat address of an INCR or WRAP burst
  function automatic addr_t beat_addr(addr_t start, int unsigned size, int unsigned beats, bit wrap,
                                      int unsigned beat);
    addr_t bytes = addr_t'(1) << size;
    addr_t span = bytes * addr_t'(beats);
    addr_t base = (start / span) * span;
    if (wrap) return base + (start - base + bytes * addr_t'(beat)) % span;
    if (beat == 0) return start;
    return (start / bytes) * bytes + bytes * addr_t'(beat);
  endfunction

  function automatic int unsigned burst_beats(addr_t start, int unsigned size, int unsigned length, bit wrap);
    int unsigned bytes = 1 << size;
    if (wrap) return length / bytes;
    return (start % bytes + length + bytes - 1) / bytes;
  endfunction

  // Write burst of 2**size-byte beats. data holds the bytes in transfer
  // order, which for INCR is byte start + i. A WRAP burst must start aligned
  // and carry 2, 4, 8 or 16 whole beats. A time-out returns DECERR.
  task automatic write_burst(input logic [IdW-1:0] id, input addr_t start, input int unsigned size,
                             input byte_t data[$], output resp_err_e resp, input bit wrap = 1'b0);
    int unsigned bytes = 1 << size;
    int unsigned beats = burst_beats(start, size, data.size(), wrap);
    int unsigned ticket;
    int unsigned index = 0;
    int unsigned waited = 0;

    // A burst begun in the time step that releases reset waits for the
    // release, or the reset branch above would clear its ticket
    while (!rst_ni) @(posedge clk_i);
    wait (!aw_busy);
    aw_busy = 1'b1;
    ticket = b_issued[id]++;

    // Address
    @(posedge clk_i);
    req_o.aw_valid <= 1'b1;
    req_o.aw.id <= id;
    req_o.aw.addr <= start;
    req_o.aw.len <= 8'(beats - 1);
    req_o.aw.size <= 3'(size);
    req_o.aw.burst <= wrap ? 2'b10 : 2'b01;
    req_o.aw.lock <= 1'b0;
    req_o.aw.cache <= 4'b0011;
    req_o.aw.prot <= '0;
    req_o.aw.qos <= '0;
    do @(posedge clk_i); while (!rsp_i.aw_ready && rst_ni);
    req_o.aw_valid <= 1'b0;

    // Data
    for (int unsigned beat = 0; beat < beats; beat++) begin
      addr_t addr = beat_addr(start, size, beats, wrap, beat);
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
      do @(posedge clk_i); while (!rsp_i.w_ready && rst_ni);
    end
    req_o.w_valid <= 1'b0;
    aw_busy = 1'b0;

    // Response
    while (b_done[id] <= ticket && waited < Timeout && rst_ni) begin
      @(posedge clk_i);
      waited++;
    end
    if (b_done[id] > ticket) begin
      resp = b_resps[id][ticket];
      b_resps[id].delete(ticket);
      writes_done++;
    end else begin
      resp = RespDecErr;
      tb_error($sformatf("%s write id %0d at %0h got no B in %0d cycles", Name, id, start, waited));
    end
  endtask

  // Read burst of length bytes, returned in transfer order
  task automatic read_burst(input logic [IdW-1:0] id, input addr_t start, input int unsigned size,
                            input int unsigned length, output byte_t data[$],
                            output resp_err_e resp, input bit wrap = 1'b0);
    int unsigned bytes = 1 << size;
    int unsigned beats = burst_beats(start, size, length, wrap);
    int unsigned ticket;
    int unsigned waited = 0;

    while (!rst_ni) @(posedge clk_i);
    wait (!ar_busy);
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
    req_o.ar.burst <= wrap ? 2'b10 : 2'b01;
    req_o.ar.lock <= 1'b0;
    req_o.ar.cache <= 4'b0011;
    req_o.ar.prot <= '0;
    req_o.ar.qos <= '0;
    do @(posedge clk_i); while (!rsp_i.ar_ready && rst_ni);
    req_o.ar_valid <= 1'b0;
    ar_busy = 1'b0;

    while (r_done[id] <= ticket && waited < Timeout && rst_ni) begin
      @(posedge clk_i);
      waited++;
    end
    data.delete();
    if (r_done[id] <= ticket) begin
      resp = RespDecErr;
      tb_error($sformatf("%s read id %0d at %0h got no RLAST in %0d cycles", Name, id, start, waited));
      return;
    end
    tb_check(r_last_ok[id][ticket], $sformatf("%s read id %0d at %0h: RLAST on the wrong beat", Name, id, start));

    // Pick the addressed bytes out of each beat
    for (int unsigned beat = 0; beat < beats; beat++) begin
      addr_t addr = beat_addr(start, size, beats, wrap, beat);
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
