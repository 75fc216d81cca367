// Occupancy and link-use monitor for the bandwidth measurement
module dhn_tb_perf
  import dhn_pkg::*;
  import dhn_tb_pkg::*;
#(
    parameter dhn_cfg_t CFG = DhnFullCfg
);

  // We follow each agent read through the ports only: its REQ flit, the AR
  // of its line, the last R beat on that AXI ID, its two CompData flits and
  // the CompAck that names the CompData's home_txn. The two documented
  // names below are the only state read from inside the slice.

  // The test opens and closes the window
  bit sampling;
  longint cycles;

  // Reads and Evicts in flight, by phase
  int unsigned reads_queued;
  int unsigned reads_out;
  int unsigned reads_data_in;
  int unsigned reads_ack_owed;
  int unsigned slots_ack_owed;
  int unsigned evicts_open;
  int unsigned writes_out;

  line_t read_of_request[int];
  line_t read_of_id[int];
  line_t write_of_id[int];
  int request_of_line[line_t];
  bit waiting_ar[line_t];
  bit data_in[line_t];
  int beats_sent[int];
  bit slot_owed[int];
  bit ack_owed[int];
  bit evict_open[int];
  longint read_start[int];
  longint evict_start[int];

  // Round trips at the slice's ports, per agent, for those that end in the window
  localparam int unsigned Agents = CFG.NumAgents;
  real read_trip_sum[Agents];
  real evict_trip_sum[Agents];
  longint read_trips[Agents];
  longint evict_trips[Agents];

  // Sums over the window
  real sum_queued;
  real sum_out;
  real sum_data_in;
  real sum_ack_owed;
  real sum_slots_owed;
  real sum_evicts;
  real sum_writes;
  real sum_compack_used;
  real sum_queue_used;
  longint req_flits;
  longint read_flits;
  longint evict_flits;
  longint snp_flits;
  longint rsp_in_flits;
  longint rsp_out_flits;
  longint dat_in_flits;
  longint dat_out_flits;
  longint retry_acks;
  longint credit_grants;
  longint slot_grants;
  longint entry_grants;

  function automatic int request_key(int agent, int txn);
    return (agent << 8) | txn;
  endfunction

  function automatic bit is_slot(int home_txn);
    return home_txn >= int'(CompAckTxnBase) && home_txn < int'(CompAckTxnBase + CFG.CompAckSlots);
  endfunction

  function automatic void clear();
    cycles = 0;
    sum_queued = 0.0;
    sum_out = 0.0;
    sum_data_in = 0.0;
    sum_ack_owed = 0.0;
    sum_slots_owed = 0.0;
    sum_evicts = 0.0;
    sum_writes = 0.0;
    sum_compack_used = 0.0;
    sum_queue_used = 0.0;
    req_flits = 0;
    read_flits = 0;
    evict_flits = 0;
    snp_flits = 0;
    rsp_in_flits = 0;
    rsp_out_flits = 0;
    dat_in_flits = 0;
    dat_out_flits = 0;
    retry_acks = 0;
    credit_grants = 0;
    slot_grants = 0;
    entry_grants = 0;
    for (int agent = 0; agent < Agents; agent++) begin
      read_trip_sum[agent] = 0.0;
      evict_trip_sum[agent] = 0.0;
      read_trips[agent] = 0;
      evict_trips[agent] = 0;
    end
  endfunction

  function automatic void forget_all();
    reads_queued = 0;
    reads_out = 0;
    reads_data_in = 0;
    reads_ack_owed = 0;
    slots_ack_owed = 0;
    evicts_open = 0;
    writes_out = 0;
    read_of_request.delete();
    read_of_id.delete();
    write_of_id.delete();
    request_of_line.delete();
    waiting_ar.delete();
    data_in.delete();
    beats_sent.delete();
    slot_owed.delete();
    ack_owed.delete();
    evict_open.delete();
    read_start.delete();
    evict_start.delete();
  endfunction

  // Port events
  always @(posedge dhn_tb_top.clk) begin
    if (!dhn_tb_top.rst_n) begin
      forget_all();
    end else begin
      // REQ-in
      if (dhn_tb_top.req_valid) begin
        automatic int key = request_key(int'(dhn_tb_top.req_flit.src), int'(dhn_tb_top.req_flit.txn));
        automatic line_t line = addr_line(dhn_tb_top.req_flit.addr);
        if (dhn_tb_top.req_flit.op inside {ReqReadShared, ReqReadUnique} && !read_of_request.exists(key)) begin
          read_of_request[key] = line;
          request_of_line[line] = key;
          waiting_ar[line] = 1'b1;
          reads_queued++;
        end
        if (dhn_tb_top.req_flit.op inside {ReqReadShared, ReqReadUnique}) read_start[key] = cycle;
        if (dhn_tb_top.req_flit.op == ReqEvict) begin
          evict_start[key] = cycle;
          if (!evict_open.exists(key)) begin
            evict_open[key] = 1'b1;
            evicts_open++;
          end
        end
      end

      // RSP-out: a RetryAck takes its request out until the resend, and Comp I ends an Evict
      if (dhn_tb_top.rsp_out_valid) begin
        automatic int key = request_key(int'(dhn_tb_top.rsp_out_flit.node), int'(dhn_tb_top.rsp_out_flit.txn));
        if (dhn_tb_top.rsp_out_flit.op == RspRetryAck) begin
          if (read_of_request.exists(key) && waiting_ar.exists(read_of_request[key])) begin
            waiting_ar.delete(read_of_request[key]);
            request_of_line.delete(read_of_request[key]);
            read_of_request.delete(key);
            reads_queued--;
          end
          if (evict_open.exists(key)) begin
            evict_open.delete(key);
            evicts_open--;
          end
        end
        if (dhn_tb_top.rsp_out_flit.op == RspComp && evict_open.exists(key)) begin
          evict_open.delete(key);
          evicts_open--;
          if (sampling && evict_start.exists(key)) begin
            evict_trip_sum[int'(dhn_tb_top.rsp_out_flit.node)] += real'(cycle - evict_start[key]);
            evict_trips[int'(dhn_tb_top.rsp_out_flit.node)]++;
          end
          evict_start.delete(key);
        end
      end

      // Memory port
      if (dhn_tb_top.mem_req.ar_valid && dhn_tb_top.mem_rsp.ar_ready) begin
        automatic line_t line = addr_line(dhn_tb_top.mem_req.ar.addr);
        read_of_id[int'(dhn_tb_top.mem_req.ar.id)] = line;
        reads_out++;
        if (waiting_ar.exists(line)) begin
          waiting_ar.delete(line);
          reads_queued--;
        end
      end
      if (dhn_tb_top.mem_rsp.r_valid && dhn_tb_top.mem_req.r_ready && dhn_tb_top.mem_rsp.r.last) begin
        automatic int id = int'(dhn_tb_top.mem_rsp.r.id);
        if (read_of_id.exists(id)) begin
          reads_out--;
          if (request_of_line.exists(read_of_id[id])) begin
            data_in[read_of_id[id]] = 1'b1;
            reads_data_in++;
          end
          read_of_id.delete(id);
        end
      end
      if (dhn_tb_top.mem_req.aw_valid && dhn_tb_top.mem_rsp.aw_ready) begin
        write_of_id[int'(dhn_tb_top.mem_req.aw.id)] = addr_line(dhn_tb_top.mem_req.aw.addr);
        writes_out++;
      end
      if (dhn_tb_top.mem_rsp.b_valid && dhn_tb_top.mem_req.b_ready && write_of_id.exists(int'(dhn_tb_top.mem_rsp.b.id))) begin
        write_of_id.delete(int'(dhn_tb_top.mem_rsp.b.id));
        writes_out--;
      end

      // DAT-out: the second CompData flit ends a read's data phase
      if (dhn_tb_top.dat_out_valid && dhn_tb_top.dat_out_flit.op == DatCompData) begin
        automatic int key = request_key(int'(dhn_tb_top.dat_out_flit.node), int'(dhn_tb_top.dat_out_flit.txn));
        automatic int ack_key = request_key(int'(dhn_tb_top.dat_out_flit.node), int'(dhn_tb_top.dat_out_flit.home_txn));
        if (++beats_sent[key] == 2) begin
          beats_sent.delete(key);
          if (sampling && read_start.exists(key)) begin
            read_trip_sum[int'(dhn_tb_top.dat_out_flit.node)] += real'(cycle - read_start[key]);
            read_trips[int'(dhn_tb_top.dat_out_flit.node)]++;
          end
          read_start.delete(key);
          if (read_of_request.exists(key)) begin
            automatic line_t line = read_of_request[key];
            if (data_in.exists(line)) begin
              data_in.delete(line);
              reads_data_in--;
            end
            request_of_line.delete(line);
            read_of_request.delete(key);
          end
          ack_owed[ack_key] = 1'b1;
          reads_ack_owed++;
          if (is_slot(int'(dhn_tb_top.dat_out_flit.home_txn))) begin
            slot_owed[ack_key] = 1'b1;
            slots_ack_owed++;
            if (sampling) slot_grants++;
          end else if (sampling) begin
            entry_grants++;
          end
        end
      end

      // RSP-in
      if (dhn_tb_top.rsp_in_valid && dhn_tb_top.rsp_in_flit.op == RspCompAck) begin
        automatic int ack_key = request_key(int'(dhn_tb_top.rsp_in_flit.node), int'(dhn_tb_top.rsp_in_flit.home_txn));
        if (ack_owed.exists(ack_key)) begin
          ack_owed.delete(ack_key);
          reads_ack_owed--;
        end
        if (slot_owed.exists(ack_key)) begin
          slot_owed.delete(ack_key);
          slots_ack_owed--;
        end
      end
    end
  end

  // Sampling
  always @(posedge dhn_tb_top.clk) begin
    if (sampling && dhn_tb_top.rst_n) begin
      sum_queued += reads_queued;
      sum_out += reads_out;
      sum_data_in += reads_data_in;
      sum_ack_owed += reads_ack_owed;
      sum_slots_owed += slots_ack_owed;
      sum_evicts += evicts_open;
      sum_writes += writes_out;
      sum_compack_used += dhn_tb_top.u_dut.u_poc.compack_used;
      sum_queue_used += dhn_tb_top.u_dut.u_ingress.queue_used;

      if (dhn_tb_top.req_valid) begin
        req_flits++;
        if (dhn_tb_top.req_flit.op inside {ReqReadShared, ReqReadUnique}) read_flits++;
        if (dhn_tb_top.req_flit.op == ReqEvict) evict_flits++;
      end
      if (dhn_tb_top.snp_valid) snp_flits++;
      if (dhn_tb_top.rsp_in_valid) rsp_in_flits++;
      if (dhn_tb_top.dat_in_valid) dat_in_flits++;
      if (dhn_tb_top.rsp_out_valid) begin
        rsp_out_flits++;
        if (dhn_tb_top.rsp_out_flit.op == RspRetryAck) retry_acks++;
        if (dhn_tb_top.rsp_out_flit.op == RspPCrdGrant) credit_grants++;
      end
      if (dhn_tb_top.dat_out_valid) dat_out_flits++;
      cycles++;
    end
  end

  function automatic void line(string name, real value);
    $display("perf  %-56s %8.3f", name, value);
  endfunction

  function automatic real ratio(real part, real whole);
    return (whole == 0.0) ? 0.0 : part / whole;
  endfunction

  function automatic void report();
    real n = real'(cycles);
    if (cycles == 0) begin
      tb_error("the occupancy monitor sampled no cycle");
      return;
    end
    $display("perf  means over %0d cycles, from the ports unless named", cycles);
    line("reads accepted, no AR yet", sum_queued / n);
    line("reads at memory (AR to last R)", sum_out / n);
    line("reads with data in, CompData not yet sent", sum_data_in / n);
    line("reads granted, CompAck owed", sum_ack_owed / n);
    line("  of which name a CompAck slot", sum_slots_owed / n);
    line("Evicts accepted, Comp not yet sent", sum_evicts / n);
    line("memory writes outstanding", sum_writes / n);
    line("CompAck slots in use (u_poc.compack_used)", sum_compack_used / n);
    line("request queue slots in use (u_ingress.queue_used)", sum_queue_used / n);
    line("grants naming a slot, fraction", ratio(real'(slot_grants), real'(slot_grants + entry_grants)));
    line("grants naming an entry", real'(entry_grants));
    line("REQ-in flits a cycle", real'(req_flits) / n);
    line("  reads a cycle", real'(read_flits) / n);
    line("  Evicts a cycle", real'(evict_flits) / n);
    line("SNP-out flits a cycle", real'(snp_flits) / n);
    line("RSP-in flits a cycle", real'(rsp_in_flits) / n);
    line("RSP-out flits a cycle", real'(rsp_out_flits) / n);
    line("  RetryAck a cycle", real'(retry_acks) / n);
    line("  PCrdGrant a cycle", real'(credit_grants) / n);
    line("DAT-in flits a cycle", real'(dat_in_flits) / n);
    line("DAT-out flits a cycle", real'(dat_out_flits) / n);
    line("retry fraction of REQ flits", ratio(real'(retry_acks), real'(req_flits)));
    report_trips();
  endfunction

  // Read round trip: its last REQ flit to its second CompData flit. Evict:
  // its last REQ flit to its Comp.
  function automatic void report_trips();
    real read_all = 0.0;
    real evict_all = 0.0;
    longint read_count = 0;
    longint evict_count = 0;
    real read_low = 1.0e9;
    real read_high = 0.0;
    real evict_low = 1.0e9;
    real evict_high = 0.0;
    for (int agent = 0; agent < Agents; agent++) begin
      real read_mean = ratio(read_trip_sum[agent], real'(read_trips[agent]));
      real evict_mean = ratio(evict_trip_sum[agent], real'(evict_trips[agent]));
      read_all += read_trip_sum[agent];
      evict_all += evict_trip_sum[agent];
      read_count += read_trips[agent];
      evict_count += evict_trips[agent];
      if (read_trips[agent] != 0) begin
        if (read_mean < read_low) read_low = read_mean;
        if (read_mean > read_high) read_high = read_mean;
      end
      if (evict_trips[agent] != 0) begin
        if (evict_mean < evict_low) evict_low = evict_mean;
        if (evict_mean > evict_high) evict_high = evict_mean;
      end
      if (Agents <= 16) begin
        $display("trip  agent %2d: %5d reads %8.1f cycles, %5d Evicts %8.1f cycles", agent, read_trips[agent], read_mean,
                 evict_trips[agent], evict_mean);
      end
    end
    $display("trip  all agents: reads %0.1f cycles (agent means %0.1f to %0.1f), Evicts %0.1f cycles (%0.1f to %0.1f)",
             ratio(read_all, real'(read_count)), read_low, read_high, ratio(evict_all, real'(evict_count)), evict_low,
             evict_high);
  endfunction

endmodule

// Reads two named signals of the RTL, so not bound to a gate-level netlist
`ifndef DHN_TB_GATE
bind dhn_tb_top dhn_tb_perf #(.CFG(CFG)) u_perf ();
`endif
