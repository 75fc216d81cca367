// I/O-coherent slave ports (included in ref_model)

    typedef struct {
      logic [IoAxiIdW-1:0] id;
      logic [PaW-1:0] addr;
      int unsigned len;
      int unsigned size;
      logic [1:0] burst;
      bit write;
      resp_err_e refused;
      line_t line;
      int unsigned beats;
      logic [LineBytes-1:0] mask;
      line_data_t data;
      resp_err_e resp;
      longint accepted;
      int request;
    } io_burst_t;

    static io_burst_t io_reads[2][$];
    static io_burst_t io_writes[2][$];
    static io_w_t io_w_early[2][$];
    static int io_writes_pending[line_t][$];
    static logic [LineBytes-1:0] io_write_mask[int];
    static line_data_t io_write_bytes[int];
    static bit io_write_done[int];
    static longint io_bursts_checked;
    static longint io_write_ordered[2];

    static function void io_reset();
      for (int port = 0; port < 2; port++) begin
        io_reads[port].delete();
        io_writes[port].delete();
        io_w_early[port].delete();
      end
      io_writes_pending.delete();
      io_write_mask.delete();
      io_write_bytes.delete();
      io_write_done.delete();
      io_write_ordered = '{-1, -1};
    endfunction

    // Byte range of beat number beat, as first and last byte address
    static function void io_beat_bytes(io_burst_t burst, int unsigned beat, output pa_t first, output pa_t last);
      pa_t bytes = pa_t'(1) << burst.size;
      pa_t aligned = burst.addr & ~(bytes - 1);
      pa_t wrap_bytes = bytes * (burst.len + 1);
      pa_t wrap_base = burst.addr & ~(wrap_bytes - 1);
      case (burst.burst)
        2'b00: first = burst.addr;
        2'b10: first = wrap_base + ((aligned - wrap_base + bytes * beat) % wrap_bytes);
        default: first = (beat == 0) ? burst.addr : aligned + bytes * beat;
      endcase
      last = (first & ~(bytes - 1)) + bytes - 1;
    endfunction

    // Refusals in the order of the specification
    static function resp_err_e io_refusal(io_burst_t burst);
      pa_t first;
      pa_t last;
      if (burst.burst inside {2'b00, 2'b11} || burst.size > 5) return RespSlvErr;
      if (burst.burst == 2'b10 && !(burst.len inside {1, 3, 7, 15})) return RespSlvErr;
      if (burst.addr[LineOffW+:SliceIdW] != slice_id[SliceIdW-1:0]) return RespDecErr;
      for (int unsigned beat = 0; beat <= burst.len; beat++) begin
        io_beat_bytes(burst, beat, first, last);
        if (first[PaW-1:LineOffW] != burst.addr[PaW-1:LineOffW] || last[PaW-1:LineOffW] != burst.addr[PaW-1:LineOffW]) begin
          return RespDecErr;
        end
      end
      return RespOkay;
    endfunction

    static function io_burst_t io_burst(io_ax_t ax, bit write);
      io_burst_t burst;
      burst.id = ax.id;
      burst.addr = ax.addr;
      burst.len = ax.len;
      burst.size = ax.size;
      burst.burst = ax.burst;
      burst.write = write;
      burst.line = addr_line(ax.addr);
      burst.beats = 0;
      burst.mask = '0;
      burst.data = '0;
      burst.resp = RespOkay;
      burst.accepted = cycle;
      burst.request = -1;
      burst.refused = io_refusal(burst);
      return burst;
    endfunction

    // An accepted burst becomes one line request of the flows
    static function int io_request(int port, io_burst_t burst, req_op_e op);
      ref_line record = line_of(burst.line);
      int id = next_request_id++;
      requests[id] = '{id: id, agent: -1, txn: -1, op: op, line: burst.line, status: ReqAtPort, accepted: cycle,
                       completed: -1, finished: -1, old_value: '0, io_port: port, io_burst: 0, default: '0};
      requests[id].agent_done = 1'b1;
      foreach (record.queue[index]) if (requests[record.queue[index]].status inside {ReqAtPort, ReqServed}) requests[id].ahead++;
      foreach (io_reads[port][index]) if (io_reads[port][index].request >= 0) requests[id].ahead++;
      foreach (io_writes[port][index]) if (io_writes[port][index].request >= 0) requests[id].ahead++;
      record.queue.push_back(id);
      return id;
    endfunction

    static function void ref_port_io_ar(int port, io_ax_t ax);
      io_burst_t burst = io_burst(ax, 1'b0);
      if (burst.refused == RespOkay) burst.request = io_request(port, burst, ReqIoRead);
      io_reads[port].push_back(burst);
      io_check_held(port);
    endfunction

    // A port holds at most IoBufMax bursts not yet answered, refused ones included
    static function void io_check_held(int port);
      int unsigned held = io_reads[port].size() + io_writes[port].size();
      if ($test$plusargs("io_trace")) begin
        $display("[%0d] io%0d burst taken, %0d reads and %0d writes unanswered", cycle, port, io_reads[port].size(),
                 io_writes[port].size());
      end
      if (held > cfg.IoBufMax) tb_error($sformatf("io%0d took a burst while %0d were unanswered", port, held - 1));
    endfunction

    static function void ref_port_io_aw(int port, io_ax_t ax);
      io_writes[port].push_back(io_burst(ax, 1'b1));
      io_check_held(port);
      while (io_w_early[port].size() != 0 && io_wants_data(port)) io_take_w(port, io_w_early[port].pop_front());
    endfunction

    static function bit io_wants_data(int port);
      foreach (io_writes[port][index]) if (io_writes[port][index].beats <= io_writes[port][index].len) return 1'b1;
      return 1'b0;
    endfunction

    static function void ref_port_io_w(int port, io_w_t beat);
      if (io_wants_data(port)) io_take_w(port, beat);
      else io_w_early[port].push_back(beat);
    endfunction

    // W beats fill the oldest write that still wants data, later beats win
    static function void io_take_w(int port, io_w_t beat);
      pa_t first;
      pa_t last;
      int index = -1;
      foreach (io_writes[port][position]) begin
        if (index < 0 && io_writes[port][position].beats <= io_writes[port][position].len) index = position;
      end
      io_beat_bytes(io_writes[port][index], io_writes[port][index].beats, first, last);
      for (int lane = 0; lane < FlitBytes; lane++) begin
        if (beat.strb[lane]) begin
          pa_t byte_addr = (first & ~pa_t'(FlitBytes - 1)) + pa_t'(lane);
          if (byte_addr >= first && byte_addr <= last) begin
            io_writes[port][index].mask[byte_addr[LineOffW-1:0]] = 1'b1;
            io_writes[port][index].data[byte_addr[LineOffW-1:0]*8+:8] = beat.data[lane*8+:8];
          end
        end
      end
      io_writes[port][index].beats++;
      if (beat.last != (io_writes[port][index].beats == io_writes[port][index].len + 1)) begin
        tb_error($sformatf("io%0d WLAST on beat %0d of %0d", port, io_writes[port][index].beats,
                           io_writes[port][index].len + 1));
      end
      if (io_writes[port][index].beats == io_writes[port][index].len + 1 && io_writes[port][index].refused == RespOkay) begin
        int id = io_request(port, io_writes[port][index],
                            (io_writes[port][index].mask == '1) ? ReqIoWriteFull : ReqIoWritePart);
        io_writes[port][index].request = id;
        io_write_mask[id] = io_writes[port][index].mask;
        io_write_bytes[id] = io_writes[port][index].data;
        io_write_done[id] = 1'b0;
        io_writes_pending[io_writes[port][index].line].push_back(id);
      end
    endfunction

    static function line_data_t io_merge(line_data_t base, int id);
      for (int index = 0; index < LineBytes; index++) begin
        if (io_write_mask[id][index]) base[index*8+:8] = io_write_bytes[id][index*8+:8];
      end
      return base;
    endfunction

    // Responses come back in request order per port
    static function void ref_port_io_r(int port, io_r_t beat);
      io_burst_t burst;
      bit matched = 1'b0;
      pa_t first;
      pa_t last;
      line_data_t bit_mask;
      if (io_reads[port].size() == 0) begin
        tb_error($sformatf("io%0d R beat with no read open", port));
        return;
      end
      burst = io_reads[port][0];
      if (beat.id != burst.id) tb_error($sformatf("io%0d R id %0d, oldest read has id %0d", port, beat.id, burst.id));
      if (beat.resp == RespExOkay) tb_error($sformatf("io%0d R answered EXOKAY", port));
      if (burst.refused != RespOkay && (beat.resp != burst.refused || beat.data != '0)) begin
        tb_error($sformatf("io%0d refused read at %0h answered %0d with data %0s, expected %0d with zero data", port,
                           burst.addr, beat.resp, (beat.data == '0) ? "zero" : "non-zero", burst.refused));
      end
      if (burst.beats == 0) burst.resp = beat.resp;
      else if (beat.resp != burst.resp) tb_error($sformatf("io%0d R beats of one read differ in resp", port));
      io_beat_bytes(burst, burst.beats, first, last);
      burst.data[first[5]*FlitW+:FlitW] = beat.data;
      burst.mask[first[5]*FlitBytes+:FlitBytes] = '1;
      burst.beats++;
      io_reads[port][0] = burst;
      if (beat.last != (burst.beats == burst.len + 1)) tb_error($sformatf("io%0d RLAST on beat %0d of %0d", port,
                                                                           burst.beats, burst.len + 1));
      if (burst.beats < burst.len + 1) return;
      void'(io_reads[port].pop_front());
      io_bursts_checked++;
      if (burst.refused != RespOkay) return;

      // Any value the line held while the read was in flight
      void'(value_of(burst.line));
      bit_mask = byte_mask(burst.mask);
      for (int index = 0; index < versions[burst.line].size() && !matched; index++) begin
        bit live = (index == versions[burst.line].size() - 1) || versions[burst.line][index + 1].written >= burst.accepted;
        if (live && (burst.data & bit_mask) === (versions[burst.line][index].data & bit_mask)) matched = 1'b1;
      end
      tb_check(matched, $sformatf("io%0d read of line %0h returned data that the line did not hold meanwhile%s", port,
                                  burst.line, version_hint(burst.line, burst.data)));
      io_response(burst, 1'b0, port);
    endfunction

    static function void ref_port_io_b(int port, io_b_t response);
      io_burst_t burst;
      if (io_writes[port].size() == 0 || io_writes[port][0].beats <= io_writes[port][0].len) begin
        tb_error($sformatf("io%0d B with no complete write open", port));
        return;
      end
      burst = io_writes[port].pop_front();
      io_bursts_checked++;
      if (response.id != burst.id) tb_error($sformatf("io%0d B id %0d, oldest write has id %0d", port, response.id, burst.id));
      if (response.resp == RespExOkay) tb_error($sformatf("io%0d B answered EXOKAY", port));
      burst.resp = response.resp;
      if (burst.refused != RespOkay) begin
        tb_check(response.resp == burst.refused, $sformatf("io%0d refused write at %0h answered %0d, expected %0d", port,
                                                            burst.addr, response.resp, burst.refused));
        return;
      end
      io_response(burst, 1'b1, port);
      if (!io_write_done[burst.request]) tb_error($sformatf("io%0d write of line %0h answered before memory took it", port,
                                                            burst.line));
    endfunction

    static function void io_response(io_burst_t burst, bit write, int port);
      ref_service service = identify(burst.request, -1, 1'b1);
      resp_err_e expected = write ? service.write_err : ((service.reads != 0) ? service.read_err : RespOkay);
      service.io_response = 1'b1;

      // A write completes only when every earlier write of its port has, and
      // B responses come in AW order, so the latest memory B of this and the
      // earlier writes is the earliest cycle its line may be served again
      if (write) begin
        if (service.writes_done == 0) begin
          tb_error($sformatf("%s answered before its memory write had its B response", request_text(burst.request)));
        end
        if (service.last_inbound > io_write_ordered[port]) io_write_ordered[port] = service.last_inbound;
        service.last_inbound = io_write_ordered[port];
      end
      if (write ? (service.writes != 0) : (service.reads != 0 || service.with_data != '0)) begin
        tb_check(burst.resp == expected, $sformatf("%s answered %0d, memory gave %0d", request_text(burst.request),
                                                   burst.resp, expected));
      end
      progress(service);
    endfunction

    static function void io_final();
      for (int port = 0; port < 2; port++) begin
        if (io_reads[port].size() != 0 || io_writes[port].size() != 0) begin
          tb_error($sformatf("io%0d: %0d reads and %0d writes never answered", port, io_reads[port].size(),
                             io_writes[port].size()));
        end
      end
    endfunction
