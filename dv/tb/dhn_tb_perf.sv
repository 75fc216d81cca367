// Occupancy and link-use monitor for the bandwidth measurement
module dhn_tb_perf
  import dhn_pkg::*;
  import dhn_tb_pkg::*;
#(
    parameter dhn_cfg_t CFG = DhnFullCfg
);

  localparam int unsigned Entries = CFG.PocEntries;
  localparam int unsigned Agents = CFG.NumAgents;

  // The test opens and closes the window
  bit sampling;
  longint cycles;
  longint reads_out;

  // Sums over the window
  real poc_active;
  real poc_asleep;
  real queue_used;
  real queue_granted;
  real queue_unreserved;
  real compack_used;
  real buf_poc;
  real buf_bi;
  real buf_egress;
  real buf_free;
  real reads_sum;
  real phase_pass;
  real phase_in_pipe;
  real phase_memory;
  real phase_data_early;
  real phase_dat;
  real phase_ack;
  real issue_blocked;
  longint req_flits;
  longint snp_flits;
  longint rsp_in_flits;
  longint rsp_out_flits;
  longint dat_in_flits;
  longint dat_out_flits;
  longint retry_acks;
  longint credit_grants;
  longint req_head_blocked;
  longint dat_idle_credit;
  longint dat_no_credit;
  longint ops_issued;
  longint awake_allocs;
  longint region_hits;

  // Entry phases, through the generate scopes
  logic [Entries-1:0] pass_pending;
  logic [Entries-1:0] in_pipe;
  logic [Entries-1:0] memory_pending;
  logic [Entries-1:0] data_early;
  logic [Entries-1:0] dat_pending;
  logic [Entries-1:0] ack_only;
  logic [Entries-1:0] entry_valid;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    assign pass_pending[entry] = dhn_tb_top.u_dut.u_poc.g_entry[entry].u_entry.pass_q;
    assign in_pipe[entry] = dhn_tb_top.u_dut.u_poc.g_entry[entry].u_entry.in_pipe_q;
    assign memory_pending[entry] = dhn_tb_top.u_dut.u_poc.g_entry[entry].u_entry.mem_read_q
        || dhn_tb_top.u_dut.u_poc.g_entry[entry].u_entry.mem_wait_q;
    assign data_early[entry] = dhn_tb_top.u_dut.u_poc.g_entry[entry].u_entry.data_q
        && dhn_tb_top.u_dut.u_poc.g_entry[entry].u_entry.pass_q;
    assign dat_pending[entry] = dhn_tb_top.u_dut.u_poc.g_entry[entry].u_entry.dat_q;
    assign ack_only[entry] = dhn_tb_top.u_dut.u_poc.g_entry[entry].u_entry.ack_q
        && !dhn_tb_top.u_dut.u_poc.g_entry[entry].u_entry.dat_q
        && !dhn_tb_top.u_dut.u_poc.g_entry[entry].u_entry.pass_q
        && !memory_pending[entry];
  end
  assign entry_valid = dhn_tb_top.u_dut.u_poc.u_store.entry_valid_q;

  function automatic void clear();
    cycles = 0;
    poc_active = 0.0;
    poc_asleep = 0.0;
    queue_used = 0.0;
    queue_granted = 0.0;
    queue_unreserved = 0.0;
    compack_used = 0.0;
    buf_poc = 0.0;
    buf_bi = 0.0;
    buf_egress = 0.0;
    buf_free = 0.0;
    reads_sum = 0.0;
    phase_pass = 0.0;
    phase_in_pipe = 0.0;
    phase_memory = 0.0;
    phase_data_early = 0.0;
    phase_dat = 0.0;
    phase_ack = 0.0;
    issue_blocked = 0.0;
    req_flits = 0;
    snp_flits = 0;
    rsp_in_flits = 0;
    rsp_out_flits = 0;
    dat_in_flits = 0;
    dat_out_flits = 0;
    retry_acks = 0;
    credit_grants = 0;
    req_head_blocked = 0;
    dat_idle_credit = 0;
    dat_no_credit = 0;
    ops_issued = 0;
    awake_allocs = 0;
    region_hits = 0;
  endfunction

  // Memory reads outstanding, from the port
  always @(posedge dhn_tb_top.clk) begin
    if (!dhn_tb_top.rst_n) begin
      reads_out = 0;
    end else begin
      if (dhn_tb_top.mem_req.ar_valid && dhn_tb_top.mem_rsp.ar_ready) reads_out++;
      if (dhn_tb_top.mem_rsp.r_valid && dhn_tb_top.mem_req.r_ready && dhn_tb_top.mem_rsp.r.last) reads_out--;
    end
  end

  always @(posedge dhn_tb_top.clk) begin
    if (sampling && dhn_tb_top.rst_n) begin
      automatic int unsigned granted = 0;
      automatic int unsigned poc_lines = 0;
      automatic int unsigned bi_lines = 0;
      automatic int unsigned active = 0;
      automatic int unsigned asleep = 0;
      automatic int unsigned unreserved = dhn_tb_top.u_dut.u_data_buffer.unreserved_q;

      // Entries and buffer lines
      for (int agent = 0; agent < Agents; agent++) granted += dhn_tb_top.u_dut.u_ingress.credits_q[agent];
      for (int entry = 0; entry < Entries; entry++) begin
        if (dhn_tb_top.u_dut.u_poc.buf_valid[entry]) poc_lines++;
        if (entry_valid[entry]) begin
          if (dhn_tb_top.u_dut.u_poc.awake[entry]) active++;
          else asleep++;
        end
      end
      for (int bi = 0; bi < CFG.BiEntries; bi++) begin
        if (dhn_tb_top.u_dut.u_victim_bi.bi_valid_o[bi]) bi_lines++;
      end
      poc_active += active;
      poc_asleep += asleep;
      queue_used += dhn_tb_top.u_dut.u_ingress.queue_used;
      queue_granted += granted;
      queue_unreserved += dhn_tb_top.u_dut.u_ingress.avail_q;
      compack_used += dhn_tb_top.u_dut.u_poc.compack_used;
      buf_poc += poc_lines;
      buf_bi += bi_lines;
      buf_free += unreserved;
      buf_egress += CFG.BufLines - unreserved - poc_lines - bi_lines;
      reads_sum += reads_out;

      // Entry phases
      phase_pass += $countones(pass_pending & entry_valid);
      phase_in_pipe += $countones(in_pipe & entry_valid);
      phase_memory += $countones(memory_pending & entry_valid);
      phase_data_early += $countones(data_early & entry_valid);
      phase_dat += $countones(dat_pending & entry_valid);
      phase_ack += $countones(ack_only & entry_valid);
      issue_blocked += $countones(dhn_tb_top.u_dut.u_poc.wants_issue & ~dhn_tb_top.u_dut.u_poc.u_issue.unlocked_q);
      if (dhn_tb_top.u_dut.u_poc.issue_onehot != '0) ops_issued++;
      if (dhn_tb_top.u_dut.u_poc.region_late_valid_q) begin
        awake_allocs++;
        if (dhn_tb_top.u_dut.u_poc.region_late_hit_q) region_hits++;
      end

      // Links
      if (dhn_tb_top.req_valid) req_flits++;
      if (dhn_tb_top.snp_valid) snp_flits++;
      if (dhn_tb_top.rsp_in_valid) rsp_in_flits++;
      if (dhn_tb_top.dat_in_valid) dat_in_flits++;
      if (dhn_tb_top.rsp_out_valid) begin
        rsp_out_flits++;
        if (dhn_tb_top.rsp_out_flit.op == RspRetryAck) retry_acks++;
        if (dhn_tb_top.rsp_out_flit.op == RspPCrdGrant) credit_grants++;
      end
      if (dhn_tb_top.dat_out_valid) dat_out_flits++;
      if (dhn_tb_top.u_dut.req_pop_valid && !dhn_tb_top.u_dut.req_pop_ready) req_head_blocked++;
      if (dhn_tb_top.u_dut.u_dat_tx.credits_q != '0 && !dhn_tb_top.u_dut.dat_send_valid) dat_idle_credit++;
      if (dhn_tb_top.u_dut.u_dat_tx.credits_q == '0) dat_no_credit++;

      cycles++;
    end
  end

  function automatic void line(string name, real value);
    $display("perf  %-48s %8.3f", name, value);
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
    $display("perf  means over %0d cycles", cycles);
    line("POC entries awake", poc_active / n);
    line("POC entries asleep", poc_asleep / n);
    line("POC entries free", real'(Entries) - (poc_active + poc_asleep) / n);
    line("  awaiting their pipeline pass", phase_pass / n);
    line("    of which in the pipeline", phase_in_pipe / n);
    line("    with their data already in", phase_data_early / n);
    line("  with a memory read pending", phase_memory / n);
    line("  with CompData to send", phase_dat / n);
    line("  waiting only for CompAck", phase_ack / n);
    line("  held off by a locked set", issue_blocked / n);
    line("request queue slots holding a request", queue_used / n);
    line("request queue slots reserved for a granted resend", queue_granted / n);
    line("request queue slots free and unreserved", queue_unreserved / n);
    line("CompAck table slots in use", compack_used / n);
    line("buffer lines held by POC entries", buf_poc / n);
    line("buffer lines held by BI entries", buf_bi / n);
    line("buffer lines held through the DAT egress", buf_egress / n);
    line("buffer lines unreserved", buf_free / n);
    line("memory reads outstanding", reads_sum / n);
    line("pipeline operations a cycle", real'(ops_issued) / n);
    line("region hits among awake allocations", ratio(real'(region_hits), real'(awake_allocs)));
    line("REQ-in flits a cycle", real'(req_flits) / n);
    line("SNP-out flits a cycle", real'(snp_flits) / n);
    line("RSP-in flits a cycle", real'(rsp_in_flits) / n);
    line("RSP-out flits a cycle", real'(rsp_out_flits) / n);
    line("  RetryAck a cycle", real'(retry_acks) / n);
    line("  PCrdGrant a cycle", real'(credit_grants) / n);
    line("DAT-in flits a cycle", real'(dat_in_flits) / n);
    line("DAT-out flits a cycle", real'(dat_out_flits) / n);
    line("retry fraction of REQ flits", ratio(real'(retry_acks), real'(req_flits)));
    line("cycles REQ head blocked", real'(req_head_blocked) / n);
    line("cycles DAT-out idle with a credit", real'(dat_idle_credit) / n);
    line("cycles DAT-out without a credit", real'(dat_no_credit) / n);
  endfunction

endmodule

// Reads RTL state, so not bound to a gate-level netlist
`ifndef DHN_TB_GATE
bind dhn_tb_top dhn_tb_perf #(.CFG(CFG)) u_perf ();
`endif
