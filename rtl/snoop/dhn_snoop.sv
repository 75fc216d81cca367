// Snoop engine: fans snoop jobs out as SNP flits and collects the answers.
//
// Jobs from the POC and the back-invalidation tracker are taken round-robin
// into a queue. The job at its head sends one SNP flit a cycle, to the lowest
// target left, into a dedicated output queue that nothing on REQ can block.
// A context per home transaction counts snoops sent against answers received,
// gathers who kept the line and whether data came back, and reports to the
// POC or the tracker once the last answer is in.
module dhn_snoop #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type job_t = dhn_pkg::snoop_job_t,
    parameter type done_t = dhn_pkg::snoop_done_t,
    parameter type snp_flit_t = dhn_pkg::snp_flit_t,
    parameter type rsp_flit_t = dhn_pkg::rsp_flit_t,
    localparam int unsigned IdxW = dhn_pkg::BufIdxW
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [dhn_pkg::SliceIdW-1:0] slice_id_i,

    // Jobs and completions
    input  logic  poc_job_valid_i,
    input  job_t  poc_job_i,
    output logic  poc_job_ready_o,
    input  logic  bi_job_valid_i,
    input  job_t  bi_job_i,
    output logic  bi_job_ready_o,
    output logic  poc_done_valid_o,
    output done_t poc_done_o,
    output logic  bi_done_valid_o,
    output done_t bi_done_o,

    // SNP out
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_ready_i,

    // SnpResp in, always taken
    input logic      rsp_valid_i,
    input rsp_flit_t rsp_flit_i,

    // SnpRespData, reported by the DAT-in router once both beats are written
    input logic                                         snpdata_valid_i,
    input logic                 [dhn_pkg::HomeTxnW-1:0] snpdata_home_txn_i,
    input dhn_pkg::line_state_e                         snpdata_state_i,
    input logic                                         snpdata_pass_dirty_i,
    input logic                 [dhn_pkg::AgentIdW-1:0] snpdata_src_i,

    // Buffer line of each job as it starts, for the DAT-in router
    output logic                         line_set_valid_o,
    output logic [dhn_pkg::HomeTxnW-1:0] line_set_txn_o,
    output logic                         line_set_has_line_o,
    output logic [             IdxW-1:0] line_set_idx_o
);

  import dhn_pkg::*;

  localparam int unsigned Agents = CFG.NumAgents;
  localparam int unsigned AgentW = $clog2(Agents);
  localparam int unsigned PocContexts = CFG.PocEntries;
  localparam int unsigned BiContexts = CFG.BiEntries;
  localparam int unsigned Contexts = PocContexts + BiContexts;
  localparam int unsigned ContextW = $clog2(Contexts);
  localparam int unsigned PocW = (PocContexts > 1) ? $clog2(PocContexts) : 1;
  localparam int unsigned BiW = (BiContexts > 1) ? $clog2(BiContexts) : 1;
  localparam int unsigned PendingW = $clog2(Agents + 1);
  localparam int unsigned JobDepth = 4;

  // Bit i is the OR of the bits below i
  function automatic logic [Agents-1:0] prefix_below(logic [Agents-1:0] bits);
    logic [Agents-1:0] span;
    span = bits;
    for (int unsigned distance = 1; distance < Agents; distance *= 2) begin
      span = span | (span << distance);
    end
    return span << 1;
  endfunction

  function automatic logic [AgentW-1:0] encode(logic [Agents-1:0] onehot);
    logic [AgentW-1:0] index;
    index = '0;
    for (int unsigned agent = 0; agent < Agents; agent++) begin
      if (onehot[agent]) index = index | AgentW'(agent);
    end
    return index;
  endfunction

  // POC transactions map to the low contexts, BI transactions follow them
  function automatic logic [ContextW-1:0] context_of(logic [HomeTxnW-1:0] home_txn);
    return (32'(home_txn) >= BiTxnBase) ? ContextW'(32'(home_txn) - BiTxnBase + PocContexts) :
        ContextW'(home_txn);
  endfunction

  function automatic logic owns_line(line_state_e state);
    return state inside {StUC, StUD, StSD};
  endfunction

  typedef struct packed {
    logic [HomeTxnW-1:0] home_txn;
    logic [LineW-1:0]    line;
    snp_op_e             op;
    logic [AgentIdW-1:0] fwd_tgt;
    logic [TxnW-1:0]     fwd_txn;
  } head_t;

  // Job arbitration and queue
  logic [1:0] job_req;
  logic [1:0] job_gnt;
  logic job_winner;
  logic job_any;
  logic queue_ready;
  job_t queue_head;
  logic queue_head_valid;
  logic queue_pop;
  logic [$clog2(JobDepth+1)-1:0] queue_fill;
  logic unused_queue_fill;

  assign unused_queue_fill = ^queue_fill;
  assign job_req = {bi_job_valid_i, poc_job_valid_i} & {2{queue_ready}};

  dhn_rr_arb #(
      .N(2)
  ) u_job_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (job_req),
      .advance_i(job_any),
      .gnt_o    (job_gnt),
      .gnt_idx_o(job_winner),
      .valid_o  (job_any)
  );

  assign poc_job_ready_o = job_gnt[0];
  assign bi_job_ready_o  = job_gnt[1];

  dhn_fifo #(
      .T    (job_t),
      .Depth(JobDepth)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(job_any),
      .push_ready_o(queue_ready),
      .push_data_i (job_winner ? bi_job_i : poc_job_i),
      .pop_valid_o (queue_head_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .count_o     (queue_fill)
  );

  // Fan-out of the job being sent
  logic head_valid_q;
  logic [Agents-1:0] remaining_q;
  logic [ContextW-1:0] head_context_q;
  head_t head_q;
  logic [Agents-1:0] lowest;
  logic [Agents-1:0] remaining_next;
  logic out_ready;
  logic send;
  logic head_finish;
  logic forwarding;
  snp_flit_t flit;

  assign lowest = remaining_q & ~prefix_below(remaining_q);
  assign remaining_next = remaining_q & ~lowest;
  assign send = head_valid_q && (remaining_q != '0) && out_ready;

  // A job with no targets finishes without sending anything
  assign head_finish = head_valid_q && ((remaining_q == '0) || (send && remaining_next == '0));
  assign queue_pop = queue_head_valid && (!head_valid_q || head_finish);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      remaining_q <= '0;
      head_context_q <= '0;
    end else if (queue_pop) begin
      head_valid_q <= 1'b1;
      remaining_q <= queue_head.targets[Agents-1:0];
      head_context_q <= context_of(queue_head.home_txn);
    end else begin
      if (head_finish) begin
        head_valid_q <= 1'b0;
      end
      if (send) begin
        remaining_q <= remaining_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      head_q <= '{
          home_txn: queue_head.home_txn,
          line: queue_head.line,
          op: queue_head.op,
          fwd_tgt: queue_head.fwd_tgt,
          fwd_txn: queue_head.fwd_txn
      };
    end
  end

  assign forwarding = head_q.op inside {SnpSharedFwd, SnpUniqueFwd};

  always_comb begin
    flit = '0;
    flit.tgt = AgentIdW'(encode(lowest));
    flit.home_txn = head_q.home_txn;
    flit.op = head_q.op;
    flit.addr = {head_q.line, slice_id_i, LineOffW'(0)};
    flit.fwd_tgt = forwarding ? head_q.fwd_tgt : '0;
    flit.fwd_txn = forwarding ? head_q.fwd_txn : '0;
  end

  // Output queue, with its head in a register of its own so that the flit
  // leaves a flop. A flit bypasses the FIFO into an empty or emptying head.
  logic [$clog2(CFG.SnpQueueDepth)-1:0] out_fill;
  logic unused_out_fill;
  logic out_valid_q;
  snp_flit_t out_flit_q;
  logic out_load;
  logic fifo_valid;
  snp_flit_t fifo_head;
  logic bypass;

  assign unused_out_fill = ^out_fill;
  assign out_load = !out_valid_q || snp_ready_i;
  assign bypass = out_load && !fifo_valid && send;

  dhn_fifo #(
      .T    (snp_flit_t),
      .Depth(CFG.SnpQueueDepth - 1)
  ) u_snoops (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(send && !bypass),
      .push_ready_o(out_ready),
      .push_data_i (flit),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (out_load),
      .pop_data_o  (fifo_head),
      .count_o     (out_fill)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= fifo_valid || send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load && (fifo_valid || send)) begin
      out_flit_q <= fifo_valid ? fifo_head : flit;
    end
  end

  assign snp_valid_o = out_valid_q;
  assign snp_flit_o  = out_flit_q;

  // Unused answer fields
  logic unused_rsp_fields;

  assign unused_rsp_fields = ^{rsp_flit_i.txn, rsp_flit_i.err, rsp_flit_i.op};

  // Answers are registered once before they touch the contexts
  logic rsp_valid_q;
  logic [ContextW-1:0] rsp_context_q;
  logic [AgentW-1:0] rsp_src_q;
  logic rsp_holds_q;
  logic rsp_owns_q;
  logic rsp_fwded_q;
  logic data_valid_q;
  logic [ContextW-1:0] data_context_q;
  logic [AgentW-1:0] data_src_q;
  logic data_holds_q;
  logic data_owns_q;
  logic data_dirty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      rsp_valid_q  <= rsp_valid_i;
      data_valid_q <= snpdata_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      rsp_context_q <= context_of(rsp_flit_i.home_txn);
      rsp_src_q <= AgentW'(rsp_flit_i.node);
      rsp_holds_q <= rsp_flit_i.state != StI;
      rsp_owns_q <= owns_line(rsp_flit_i.state);
      rsp_fwded_q <= rsp_flit_i.fwded;
    end
    if (snpdata_valid_i) begin
      data_context_q <= context_of(snpdata_home_txn_i);
      data_src_q <= AgentW'(snpdata_src_i);
      data_holds_q <= snpdata_state_i != StI;
      data_owns_q <= owns_line(snpdata_state_i);
      data_dirty_q <= snpdata_pass_dirty_i;
    end
  end

  logic [Agents-1:0] rsp_src_onehot;
  logic [Agents-1:0] data_src_onehot;

  assign rsp_src_onehot  = Agents'(1) << rsp_src_q;
  assign data_src_onehot = Agents'(1) << data_src_q;

  // Contexts
  logic [Contexts-1:0] active_q;
  logic [Contexts-1:0] issued_q;
  logic [Contexts-1:0][PendingW-1:0] pending_q;
  logic [Contexts-1:0] got_data_q;
  logic [Contexts-1:0] dirty_q;
  logic [Contexts-1:0] fwded_q;
  logic [Contexts-1:0][Agents-1:0] holders_q;
  logic [Contexts-1:0] owner_valid_q;
  logic [Contexts-1:0][AgentW-1:0] owner_q;
  logic [Contexts-1:0] finished;
  logic [Contexts-1:0] retire;

  for (genvar ctx = 0; ctx < Contexts; ctx++) begin : g_context
    logic start;
    logic sent;
    logic last_sent;
    logic rsp_hit;
    logic data_hit;
    logic rsp_owner;
    logic data_owner;

    assign start = queue_pop && (context_of(queue_head.home_txn) == ContextW'(ctx));
    assign sent = send && (head_context_q == ContextW'(ctx));
    assign last_sent = head_finish && (head_context_q == ContextW'(ctx));
    assign rsp_hit = rsp_valid_q && (rsp_context_q == ContextW'(ctx));
    assign data_hit = data_valid_q && (data_context_q == ContextW'(ctx));
    assign rsp_owner = rsp_hit && rsp_owns_q;
    assign data_owner = data_hit && data_owns_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[ctx] <= 1'b0;
        issued_q[ctx] <= 1'b0;
        pending_q[ctx] <= '0;
        got_data_q[ctx] <= 1'b0;
        dirty_q[ctx] <= 1'b0;
        fwded_q[ctx] <= 1'b0;
        holders_q[ctx] <= '0;
        owner_valid_q[ctx] <= 1'b0;
        owner_q[ctx] <= '0;
      end else if (start) begin
        active_q[ctx] <= 1'b1;
        issued_q[ctx] <= 1'b0;
        pending_q[ctx] <= '0;
        got_data_q[ctx] <= 1'b0;
        dirty_q[ctx] <= 1'b0;
        fwded_q[ctx] <= 1'b0;
        holders_q[ctx] <= '0;
        owner_valid_q[ctx] <= 1'b0;
        owner_q[ctx] <= '0;
      end else begin
        if (retire[ctx]) begin
          active_q[ctx] <= 1'b0;
        end
        if (last_sent) begin
          issued_q[ctx] <= 1'b1;
        end
        pending_q[ctx] <= pending_q[ctx] + PendingW'(sent) - PendingW'(rsp_hit)
            - PendingW'(data_hit);

        // What the answers say
        holders_q[ctx] <= holders_q[ctx] | (rsp_hit && rsp_holds_q ? rsp_src_onehot : '0)
            | (data_hit && data_holds_q ? data_src_onehot : '0);
        fwded_q[ctx] <= fwded_q[ctx] || (rsp_hit && rsp_fwded_q);
        got_data_q[ctx] <= got_data_q[ctx] || data_hit;
        dirty_q[ctx] <= dirty_q[ctx] || (data_hit && data_dirty_q);
        owner_valid_q[ctx] <= owner_valid_q[ctx] || rsp_owner || data_owner;
        owner_q[ctx] <= data_owner ? data_src_q : rsp_owner ? rsp_src_q : owner_q[ctx];
      end
    end

    assign finished[ctx] = active_q[ctx] && issued_q[ctx] && (pending_q[ctx] == '0);
  end

  // Completion, one a cycle for each side
  logic [PocContexts-1:0] poc_pick;
  logic [PocW-1:0] poc_pick_idx;
  logic poc_any;
  logic [BiContexts-1:0] bi_pick;
  logic [BiW-1:0] bi_pick_idx;
  logic bi_any;

  dhn_rr_arb #(
      .N(PocContexts)
  ) u_poc_done_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (finished[PocContexts-1:0]),
      .advance_i(poc_any),
      .gnt_o    (poc_pick),
      .gnt_idx_o(poc_pick_idx),
      .valid_o  (poc_any)
  );

  dhn_rr_arb #(
      .N(BiContexts)
  ) u_bi_done_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (finished[Contexts-1:PocContexts]),
      .advance_i(bi_any),
      .gnt_o    (bi_pick),
      .gnt_idx_o(bi_pick_idx),
      .valid_o  (bi_any)
  );

  assign retire = {bi_pick, poc_pick};

  function automatic done_t make_done(logic [HomeTxnW-1:0] home_txn, logic got_data, logic dirty,
                                      logic fwded, logic [Agents-1:0] holders, logic owner_valid,
                                      logic [AgentW-1:0] owner);
    done_t done;
    done = '0;
    done.home_txn = home_txn;
    done.data_valid = got_data;
    done.data_dirty = dirty;
    done.fwded = fwded;
    done.holders_after = MaxAgents'(holders);
    done.owner_after_valid = owner_valid;
    done.owner_after = AgentIdW'(owner);
    return done;
  endfunction

  logic  poc_done_valid_q;
  logic  bi_done_valid_q;
  done_t poc_done_q;
  done_t bi_done_q;
  done_t poc_done;
  done_t bi_done;

  // One-hot selection of the retiring contexts
  always_comb begin
    logic [Agents-1:0] poc_holders;
    logic [AgentW-1:0] poc_owner;
    logic [Agents-1:0] bi_holders;
    logic [AgentW-1:0] bi_owner;
    poc_holders = '0;
    poc_owner = '0;
    bi_holders = '0;
    bi_owner = '0;
    for (int unsigned ctx = 0; ctx < PocContexts; ctx++) begin
      poc_holders |= holders_q[ctx] & {Agents{poc_pick[ctx]}};
      poc_owner |= owner_q[ctx] & {AgentW{poc_pick[ctx]}};
    end
    for (int unsigned ctx = 0; ctx < BiContexts; ctx++) begin
      bi_holders |= holders_q[PocContexts+ctx] & {Agents{bi_pick[ctx]}};
      bi_owner |= owner_q[PocContexts+ctx] & {AgentW{bi_pick[ctx]}};
    end
    poc_done = make_done(
      HomeTxnW'(poc_pick_idx),
      |(got_data_q[PocContexts-1:0] & poc_pick),
      |(dirty_q[PocContexts-1:0] & poc_pick),
      |(fwded_q[PocContexts-1:0] & poc_pick),
      poc_holders,
      |(owner_valid_q[PocContexts-1:0] & poc_pick),
      poc_owner
    );
    bi_done = make_done(
      HomeTxnW'(BiTxnBase + 32'(bi_pick_idx)),
      |(got_data_q[Contexts-1:PocContexts] & bi_pick),
      |(dirty_q[Contexts-1:PocContexts] & bi_pick),
      |(fwded_q[Contexts-1:PocContexts] & bi_pick),
      bi_holders,
      |(owner_valid_q[Contexts-1:PocContexts] & bi_pick),
      bi_owner
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poc_done_valid_q <= 1'b0;
      bi_done_valid_q  <= 1'b0;
    end else begin
      poc_done_valid_q <= poc_any;
      bi_done_valid_q  <= bi_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (poc_any) begin
      poc_done_q <= poc_done;
    end
    if (bi_any) begin
      bi_done_q <= bi_done;
    end
  end

  assign poc_done_valid_o = poc_done_valid_q;
  assign poc_done_o = poc_done_q;
  assign bi_done_valid_o = bi_done_valid_q;
  assign bi_done_o = bi_done_q;

  // Buffer line of each starting job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_set_valid_o <= 1'b0;
    end else begin
      line_set_valid_o <= queue_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      line_set_txn_o <= queue_head.home_txn;
      line_set_has_line_o <= queue_head.buf_valid;
      line_set_idx_o <= queue_head.buf_line;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  function automatic bit txn_in_range(logic [HomeTxnW-1:0] home_txn);
    return (32'(home_txn) < PocContexts)
        || (32'(home_txn) >= BiTxnBase && 32'(home_txn) < BiTxnBase + BiContexts);
  endfunction

  // Jobs
  a_poc_job_stable: assert property (poc_job_valid_i && !poc_job_ready_o
    |=> poc_job_valid_i && $stable(poc_job_i));
  a_bi_job_stable: assert property (bi_job_valid_i && !bi_job_ready_o
    |=> bi_job_valid_i && $stable(bi_job_i));
  a_poc_job_txn: assert property (poc_job_valid_i |-> 32'(poc_job_i.home_txn) < PocContexts);
  a_bi_job_txn: assert property (bi_job_valid_i |-> 32'(bi_job_i.home_txn) >= BiTxnBase
    && 32'(bi_job_i.home_txn) < BiTxnBase + BiContexts);
  if (Agents < MaxAgents) begin : g_target_range
    a_job_targets: assert property (queue_head_valid
      |-> queue_head.targets[MaxAgents-1:Agents] == '0);
  end
  a_context_idle: assert property (queue_pop
    |-> !active_q[context_of(queue_head.home_txn)]);

  // Answers match a snoop that was sent
  a_rsp_txn: assert property (rsp_valid_i |-> txn_in_range(rsp_flit_i.home_txn));
  a_rsp_op: assert property (rsp_valid_i |-> rsp_flit_i.op == RspSnpResp);
  a_rsp_src: assert property (rsp_valid_i |-> 32'(rsp_flit_i.node) < Agents);
  a_data_txn: assert property (snpdata_valid_i |-> txn_in_range(snpdata_home_txn_i));
  a_data_src: assert property (snpdata_valid_i |-> 32'(snpdata_src_i) < Agents);
  a_rsp_expected: assert property (rsp_valid_q
    |-> active_q[rsp_context_q] && pending_q[rsp_context_q] != '0);
  a_data_expected: assert property (data_valid_q
    |-> active_q[data_context_q] && pending_q[data_context_q] != '0);
  a_both_expected: assert property (rsp_valid_q && data_valid_q && rsp_context_q == data_context_q
    |-> pending_q[rsp_context_q] > PendingW'(1));
  a_one_data: assert property (data_valid_q |-> !got_data_q[data_context_q]);

  // Fan-out and output
  a_send_onehot: assert property (send |-> $onehot(lowest));
  a_no_overflow: assert property (send |-> out_ready);
  a_snp_stable: assert property (snp_valid_o && !snp_ready_i
    |=> snp_valid_o && $stable(snp_flit_o));
  for (genvar ctx = 0; ctx < Contexts; ctx++) begin : g_context_checks
    a_pending_bound: assert property (32'(pending_q[ctx]) <= Agents);
    a_pending_idle: assert property (!active_q[ctx] |-> pending_q[ctx] == '0);
  end
  a_retire_finished: assert property ((retire & ~finished) == '0);
  // verilog_format: on
`endif

endmodule
