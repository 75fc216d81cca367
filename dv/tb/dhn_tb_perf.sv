// Occupancy and link-use figures over the bandwidth window, for measurement only
module dhn_tb_perf
  import dhn_pkg::*;
  import dhn_tb_pkg::*;
#(
    parameter dhn_cfg_t CFG = DhnFullCfg
);

  localparam int unsigned Entries = CFG.PocEntries;
  localparam int unsigned Agents = CFG.NumAgents;

  bit enabled;
  longint window;
  longint start;
  longint cycles;
  longint reads_out;

  // Sums over the window
  real poc_active;
  real poc_asleep;
  real poc_granted;
  real poc_unreserved;
  real buf_poc;
  real buf_bi;
  real buf_egress;
  real buf_free;
  real reads_sum;
  longint req_flits;
  longint retry_acks;
  longint credit_grants;
  longint rsp_flits;
  longint dat_flits;
  longint req_head_blocked;
  longint rsp_idle_credit;
  longint dat_idle_credit;
  longint dat_no_credit;
  real phase_pass;
  real phase_in_pipe;
  real phase_memory;
  real phase_data_early;
  real phase_dat;
  real phase_ack;
  real issue_blocked;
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

  initial begin
    enabled = arg_int("perf", 0) != 0;
    window  = longint'(arg_int("window", 20000));
    start   = -1;
  end

  always @(posedge dhn_tb_top.clk) begin
    if (!dhn_tb_top.rst_n) begin
      reads_out = 0;
    end else begin
      if (dhn_tb_top.mem_req.ar_valid && dhn_tb_top.mem_rsp.ar_ready) reads_out++;
      if (dhn_tb_top.mem_rsp.r_valid && dhn_tb_top.mem_req.r_ready && dhn_tb_top.mem_rsp.r.last) reads_out--;
    end

    if (enabled && dhn_tb_top.rst_n && dhn_tb_top.first_r_beat >= 0 && cycles < window) begin
      automatic int unsigned granted = 0;
      automatic int unsigned poc_lines = 0;
      automatic int unsigned bi_lines = 0;
      automatic int unsigned active = 0;
      automatic int unsigned asleep = 0;
      automatic int unsigned unreserved;
      automatic int unsigned avail;

      unreserved = dhn_tb_top.u_dut.u_data_buffer.unreserved_q;
      avail = dhn_tb_top.u_dut.u_ingress.avail_q;
      for (int agent = 0; agent < Agents; agent++) begin
        granted += dhn_tb_top.u_dut.u_ingress.credits_q[agent];
      end
      for (int entry = 0; entry < Entries; entry++) begin
        if (dhn_tb_top.u_dut.u_poc.buf_valid[entry]) poc_lines++;
        if (dhn_tb_top.u_dut.u_poc.u_store.entry_valid_q[entry]) begin
          if (dhn_tb_top.u_dut.u_poc.awake[entry]) active++;
          else asleep++;
        end
      end
      for (int bi = 0; bi < CFG.BiEntries; bi++) begin
        if (dhn_tb_top.u_dut.u_victim_bi.bi_valid_o[bi]) bi_lines++;
      end

      poc_active += active;
      poc_asleep += asleep;
      poc_granted += granted;
      poc_unreserved += avail;
      buf_poc += poc_lines;
      buf_bi += bi_lines;
      buf_free += unreserved;
      buf_egress += CFG.BufLines - unreserved - poc_lines - bi_lines;
      reads_sum += reads_out;
      phase_pass += $countones(pass_pending & dhn_tb_top.u_dut.u_poc.u_store.entry_valid_q);
      phase_in_pipe += $countones(in_pipe & dhn_tb_top.u_dut.u_poc.u_store.entry_valid_q);
      phase_memory += $countones(memory_pending & dhn_tb_top.u_dut.u_poc.u_store.entry_valid_q);
      phase_data_early += $countones(data_early & dhn_tb_top.u_dut.u_poc.u_store.entry_valid_q);
      phase_dat += $countones(dat_pending & dhn_tb_top.u_dut.u_poc.u_store.entry_valid_q);
      phase_ack += $countones(ack_only & dhn_tb_top.u_dut.u_poc.u_store.entry_valid_q);
      issue_blocked += $countones(dhn_tb_top.u_dut.u_poc.wants_issue
                                  & ~dhn_tb_top.u_dut.u_poc.u_issue.unlocked_q);
      if (dhn_tb_top.u_dut.u_poc.issue_onehot != '0) ops_issued++;
      if (dhn_tb_top.u_dut.u_poc.region_late_valid_q) begin
        awake_allocs++;
        if (dhn_tb_top.u_dut.u_poc.region_late_hit_q) region_hits++;
      end

      if (dhn_tb_top.req_valid) req_flits++;
      if (dhn_tb_top.rsp_out_valid) begin
        rsp_flits++;
        if (dhn_tb_top.rsp_out_flit.op == RspRetryAck) retry_acks++;
        if (dhn_tb_top.rsp_out_flit.op == RspPCrdGrant) credit_grants++;
      end
      if (dhn_tb_top.dat_out_valid) dat_flits++;
      if (dhn_tb_top.u_dut.req_pop_valid && !dhn_tb_top.u_dut.req_pop_ready) req_head_blocked++;
      if (dhn_tb_top.u_dut.u_rsp_tx.credits_q != '0 && !dhn_tb_top.u_dut.rsp_send_valid) rsp_idle_credit++;
      if (dhn_tb_top.u_dut.u_dat_tx.credits_q != '0 && !dhn_tb_top.u_dut.dat_send_valid) dat_idle_credit++;
      if (dhn_tb_top.u_dut.u_dat_tx.credits_q == '0) dat_no_credit++;

      cycles++;
      if (cycles == window) report();
    end
  end

  function automatic void line(string name, real value);
    $display("perf  %-44s %8.3f", name, value);
  endfunction

  function automatic void report();
    real n = real'(cycles);
    $display("perf  figures over %0d cycles from the first R beat", cycles);
    line("POC entries active (awake)", poc_active / n);
    line("POC entries asleep", poc_asleep / n);
    line("POC entries reserved for a granted resend", poc_granted / n);
    line("POC agent entries free and unreserved", poc_unreserved / n);
    line("  awaiting their pipeline pass", phase_pass / n);
    line("    of which in the pipeline", phase_in_pipe / n);
    line("    with their data already in", phase_data_early / n);
    line("  with a memory read pending", phase_memory / n);
    line("  with CompData to send", phase_dat / n);
    line("  waiting only for CompAck", phase_ack / n);
    line("  wanting issue into a locked set", issue_blocked / n);
    line("pipeline operations issued a cycle", real'(ops_issued) / n);
    line("region hits among awake allocations", (awake_allocs == 0) ? 0.0
         : real'(region_hits) / real'(awake_allocs));
    line("buffer lines held by POC entries", buf_poc / n);
    line("buffer lines held by BI entries", buf_bi / n);
    line("buffer lines held through the DAT egress", buf_egress / n);
    line("buffer lines unreserved", buf_free / n);
    line("memory reads outstanding", reads_sum / n);
    line("REQ flits a cycle", real'(req_flits) / n);
    line("RSP-out flits a cycle", real'(rsp_flits) / n);
    line("  RetryAck a cycle", real'(retry_acks) / n);
    line("  PCrdGrant a cycle", real'(credit_grants) / n);
    line("DAT-out flits a cycle", real'(dat_flits) / n);
    line("retry fraction of REQ flits", (req_flits == 0) ? 0.0 : real'(retry_acks) / real'(req_flits));
    line("cycles REQ head blocked", real'(req_head_blocked) / n);
    line("cycles RSP-out idle with a credit", real'(rsp_idle_credit) / n);
    line("cycles DAT-out idle with a credit", real'(dat_idle_credit) / n);
    line("cycles DAT-out without a credit", real'(dat_no_credit) / n);
  endfunction

endmodule

// Reads RTL state, so not bound to a gate-level netlist
`ifndef DHN_TB_GATE
bind dhn_tb_top dhn_tb_perf #(.CFG(CFG)) u_perf ();
`endif
