// Mesh between the slice link ports and the caching-agent models
module dhn_tb_mesh #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter int unsigned NumAgents = CFG.NumAgents,
    parameter type req_flit_t = dhn_pkg::req_flit_t,
    parameter type snp_flit_t = dhn_pkg::snp_flit_t,
    parameter type rsp_flit_t = dhn_pkg::rsp_flit_t,
    parameter type dat_flit_t = dhn_pkg::dat_flit_t,
    parameter int unsigned AgentQueueDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Slice ports
    output logic      req_valid_o,
    output req_flit_t req_flit_o,
    input  logic      req_crd_i,
    input  logic      snp_valid_i,
    input  snp_flit_t snp_flit_i,
    output logic      snp_crd_o,
    output logic      rsp_in_valid_o,
    output rsp_flit_t rsp_in_flit_o,
    input  logic      rsp_in_crd_i,
    input  logic      rsp_out_valid_i,
    input  rsp_flit_t rsp_out_flit_i,
    output logic      rsp_out_crd_o,
    output logic      dat_in_valid_o,
    output dat_flit_t dat_in_flit_o,
    input  logic      dat_in_crd_i,
    input  logic      dat_out_valid_i,
    input  dat_flit_t dat_out_flit_i,
    output logic      dat_out_crd_o,

    // Agent outputs
    input  logic      agent_req_valid_i    [NumAgents],
    input  req_flit_t agent_req_flit_i     [NumAgents],
    output logic      agent_req_ready_o    [NumAgents],
    input  logic      agent_rsp_valid_i    [NumAgents],
    input  rsp_flit_t agent_rsp_flit_i     [NumAgents],
    output logic      agent_rsp_ready_o    [NumAgents],
    input  logic      agent_dat_valid_i    [NumAgents],
    input  dat_flit_t agent_dat_flit_i     [NumAgents],
    input  logic      agent_dat_to_agent_i [NumAgents],
    input  int        agent_dat_target_i   [NumAgents],
    output logic      agent_dat_ready_o    [NumAgents],

    // Agent inputs
    output logic      agent_snp_valid_o    [NumAgents],
    output snp_flit_t agent_snp_flit_o     [NumAgents],
    input  logic      agent_snp_ready_i    [NumAgents],
    output logic      agent_rsp_in_valid_o [NumAgents],
    output rsp_flit_t agent_rsp_in_flit_o  [NumAgents],
    input  logic      agent_rsp_in_ready_i [NumAgents],
    output logic      agent_dat_in_valid_o [NumAgents],
    output dat_flit_t agent_dat_in_flit_o  [NumAgents],
    input  logic      agent_dat_in_ready_i [NumAgents]
);
  import dhn_pkg::*;
  import dhn_tb_pkg::*;

  // Knobs, set by the harness
  int unsigned latency_min = 1;
  int unsigned latency_max = 8;
  int unsigned agent_stall_pct = 0;
  bit dat_interleave = 1'b1;
  int unsigned snp_depth = CFG.SnpCredits;
  int unsigned rsp_depth = CFG.RspCredits;
  int unsigned dat_depth = CFG.DatCredits;

  // Flits each agent's input queues hold per channel, 0 for no limit. With a
  // limit, a full queue holds the slice-side queue behind it, and only then
  // do the slice's credits stop coming back.
  int unsigned agent_depth = 0;

  // Credit returns to the slice are withheld on the harness's stall cycles,
  // or, with credit_on_global clear, on credit_stall_pct of cycles at random
  bit credit_on_global = 1'b1;
  int unsigned credit_stall_pct = 0;

  // Extra latency of one agent's REQ or RSP flits towards the slice, so that
  // a test can let a later flit of the agent overtake an earlier one
  int unsigned req_delay[NumAgents] = '{default: 0};
  int unsigned rsp_delay[NumAgents] = '{default: 0};

  typedef struct {
    req_flit_t flit;
    longint due;
    longint born;
  } req_entry_t;

  typedef struct {
    snp_flit_t flit;
    longint due;
    longint born;
  } snp_entry_t;

  typedef struct {
    rsp_flit_t flit;
    longint due;
    longint born;
  } rsp_entry_t;

  typedef struct {
    dat_flit_t flit;
    longint due;
    longint born;
    bit to_agent;
    int target;
  } dat_entry_t;

  // Agent to slice, per agent
  req_entry_t req_up[NumAgents][$];
  rsp_entry_t rsp_up[NumAgents][$];
  dat_entry_t dat_up[NumAgents][$];

  // Slice port buffers, as deep as the slice credits, and the arrival cycle
  // of each flit whose credit is still owed (-1 for the initial credits)
  snp_flit_t snp_port[$];
  rsp_flit_t rsp_port[$];
  dat_flit_t dat_port[$];
  longint snp_owed_since[$];
  longint rsp_owed_since[$];
  longint dat_owed_since[$];

  // Network to each agent
  snp_entry_t snp_down[NumAgents][$];
  rsp_entry_t rsp_down[NumAgents][$];
  dat_entry_t dat_down[NumAgents][$];

  // Credits we hold for the slice inputs, and credits owed back to it
  int unsigned req_credits;
  int unsigned rsp_credits;
  int unsigned dat_credits;

  // Round-robin pointers and the DAT packet lock
  int unsigned req_next;
  int unsigned rsp_next;
  int unsigned dat_next;
  int dat_locked;

  // Cycles since reset ended, counted as E1 = 1
  longint since_reset;

  function automatic longint due_cycle();
    return cycle + longint'(rand_between(latency_min, latency_max));
  endfunction

  function automatic void note_credit_delay(longint since);
    if (since >= 0 && cycle - since > credit_delay_max) credit_delay_max = cycle - since;
  endfunction

  function automatic void note_delivery(longint born);
    if (cycle - born > delivery_max) delivery_max = cycle - born;
  endfunction

  function automatic bit credit_held();
    return credit_on_global ? stall_cycle : chance(credit_stall_pct);
  endfunction

  function automatic bit agent_room(int unsigned queued);
    return agent_depth == 0 || queued < agent_depth;
  endfunction

  function automatic bit idle();
    if (snp_port.size() != 0 || rsp_port.size() != 0 || dat_port.size() != 0) return 1'b0;
    for (int agent = 0; agent < NumAgents; agent++) begin
      if (req_up[agent].size() != 0 || rsp_up[agent].size() != 0 || dat_up[agent].size() != 0) return 1'b0;
      if (snp_down[agent].size() != 0 || rsp_down[agent].size() != 0 || dat_down[agent].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void credit_return(string channel, ref int unsigned credits, input int unsigned limit);
    credits++;
    if (credits > limit) tb_error($sformatf("slice returned a %s credit it did not owe (%0d > %0d)", channel, credits, limit));
  endfunction

  // Next agent with a due head, from the round-robin pointer
  function automatic int pick_req(int unsigned start);
    for (int step = 0; step < NumAgents; step++) begin
      int agent = (start + step) % NumAgents;
      if (req_up[agent].size() != 0 && req_up[agent][0].due <= cycle) return agent;
    end
    return -1;
  endfunction

  function automatic int pick_rsp(int unsigned start);
    for (int step = 0; step < NumAgents; step++) begin
      int agent = (start + step) % NumAgents;
      if (rsp_up[agent].size() != 0 && rsp_up[agent][0].due <= cycle) return agent;
    end
    return -1;
  endfunction

  function automatic int pick_dat(int unsigned start);
    for (int step = 0; step < NumAgents; step++) begin
      int agent = (start + step) % NumAgents;
      if (dat_up[agent].size() != 0 && dat_up[agent][0].due <= cycle && !dat_up[agent][0].to_agent) begin
        return agent;
      end
    end
    return -1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int agent = 0; agent < NumAgents; agent++) begin
        req_up[agent].delete();
        rsp_up[agent].delete();
        dat_up[agent].delete();
        snp_down[agent].delete();
        rsp_down[agent].delete();
        dat_down[agent].delete();
        agent_req_ready_o[agent] <= 1'b0;
        agent_rsp_ready_o[agent] <= 1'b0;
        agent_dat_ready_o[agent] <= 1'b0;
        agent_snp_valid_o[agent] <= 1'b0;
        agent_rsp_in_valid_o[agent] <= 1'b0;
        agent_dat_in_valid_o[agent] <= 1'b0;
      end
      snp_port.delete();
      rsp_port.delete();
      dat_port.delete();
      req_credits = 0;
      rsp_credits = 0;
      dat_credits = 0;
      snp_owed_since.delete();
      rsp_owed_since.delete();
      dat_owed_since.delete();
      repeat (snp_depth) snp_owed_since.push_back(-1);
      repeat (rsp_depth) rsp_owed_since.push_back(-1);
      repeat (dat_depth) dat_owed_since.push_back(-1);
      since_reset = 0;
      req_next = 0;
      rsp_next = 0;
      dat_next = 0;
      dat_locked = -1;
      rsp_in_valid_o <= 1'b0;
      dat_in_valid_o <= 1'b0;
      snp_crd_o <= 1'b0;
      rsp_out_crd_o <= 1'b0;
      dat_out_crd_o <= 1'b0;
      req_valid_o <= 1'b0;
    end else begin
      int agent;
      bit may_return;

      since_reset++;

      // Credits back from the slice
      if (req_crd_i) credit_return("REQ", req_credits, CFG.ReqLinkDepth);
      if (rsp_in_crd_i) credit_return("RSP", rsp_credits, CFG.RspLinkDepth);
      if (dat_in_crd_i) credit_return("DAT", dat_credits, CFG.DatLinkDepth);

      // Accept from agents
      for (agent = 0; agent < NumAgents; agent++) begin
        if (agent_req_valid_i[agent] && agent_req_ready_o[agent]) begin
          req_up[agent].push_back('{flit: agent_req_flit_i[agent], due: due_cycle() + req_delay[agent], born: cycle});
        end
        if (agent_rsp_valid_i[agent] && agent_rsp_ready_o[agent]) begin
          rsp_up[agent].push_back('{flit: agent_rsp_flit_i[agent], due: due_cycle() + rsp_delay[agent], born: cycle});
        end
        if (agent_dat_valid_i[agent] && agent_dat_ready_o[agent]) begin
          dat_up[agent].push_back('{flit: agent_dat_flit_i[agent], due: due_cycle(), born: cycle,
                                    to_agent: agent_dat_to_agent_i[agent],
                                    target: agent_dat_target_i[agent]});
        end
      end

      // Forwarded data goes straight to the target agent
      for (agent = 0; agent < NumAgents; agent++) begin
        while (dat_up[agent].size() != 0 && dat_up[agent][0].to_agent && dat_up[agent][0].due <= cycle) begin
          automatic dat_entry_t entry = dat_up[agent].pop_front();
          if (entry.target < 0 || entry.target >= NumAgents) begin
            tb_error($sformatf("agent %0d forwarded data to agent %0d, which does not exist", agent, entry.target));
          end else begin
            entry.due = due_cycle();
            dat_down[entry.target].push_back(entry);
          end
        end
      end

      // Send to the slice, one flit a channel a cycle, credits permitting
      req_valid_o <= 1'b0;
      agent = pick_req(req_next);
      if (agent >= 0 && req_credits != 0) begin
        req_valid_o <= 1'b1;
        req_flit_o <= req_up[agent].pop_front().flit;
        req_credits--;
        req_next = (agent + 1) % NumAgents;
      end

      rsp_in_valid_o <= 1'b0;
      agent = pick_rsp(rsp_next);
      if (agent >= 0 && rsp_credits != 0) begin
        rsp_in_valid_o <= 1'b1;
        rsp_in_flit_o <= rsp_up[agent].pop_front().flit;
        rsp_credits--;
        rsp_next = (agent + 1) % NumAgents;
      end

      // The second beat of a packet follows its first unless interleaving is on
      dat_in_valid_o <= 1'b0;
      if (dat_locked >= 0 && dat_up[dat_locked].size() != 0 && dat_up[dat_locked][0].due <= cycle
          && !dat_up[dat_locked][0].to_agent && dat_up[dat_locked][0].flit.beat == 1'b0) begin
        dat_locked = -1;
      end
      if (dat_locked >= 0) begin
        agent = (dat_up[dat_locked].size() != 0 && dat_up[dat_locked][0].due <= cycle
                 && !dat_up[dat_locked][0].to_agent) ? dat_locked : -1;
      end else begin
        agent = pick_dat(dat_next);
      end
      if (agent >= 0 && dat_credits != 0) begin
        automatic dat_entry_t entry = dat_up[agent].pop_front();
        dat_in_valid_o <= 1'b1;
        dat_in_flit_o <= entry.flit;
        dat_credits--;
        dat_next = (agent + 1) % NumAgents;
        dat_locked = (!dat_interleave && entry.flit.beat == 1'b0) ? agent : -1;
      end

      // Take what the slice sends. A flit beyond the credits we gave is an error.
      if (snp_valid_i) begin
        snp_port.push_back(snp_flit_i);
        if (snp_port.size() + snp_owed_since.size() > snp_depth) tb_error("slice sent a SNP flit without a credit");
      end
      if (rsp_out_valid_i) begin
        rsp_port.push_back(rsp_out_flit_i);
        if (rsp_port.size() + rsp_owed_since.size() > rsp_depth) tb_error("slice sent an RSP flit without a credit");
      end
      if (dat_out_valid_i) begin
        dat_port.push_back(dat_out_flit_i);
        if (dat_port.size() + dat_owed_since.size() > dat_depth) tb_error("slice sent a DAT flit without a credit");
      end

      // Drain the port buffers into the agents' queues, in order, and owe a
      // credit for each flit that leaves
      if (snp_port.size() != 0 && (snp_port[0].tgt >= NumAgents || agent_room(snp_down[snp_port[0].tgt].size()))) begin
        automatic snp_flit_t flit = snp_port.pop_front();
        if (flit.tgt >= NumAgents) tb_error($sformatf("SNP to agent %0d, which does not exist", flit.tgt));
        else snp_down[flit.tgt].push_back('{flit: flit, due: due_cycle(), born: cycle});
        snp_owed_since.push_back(cycle);
      end
      if (rsp_port.size() != 0 && (rsp_port[0].node >= NumAgents || agent_room(rsp_down[rsp_port[0].node].size()))) begin
        automatic rsp_flit_t flit = rsp_port.pop_front();
        if (flit.node >= NumAgents) tb_error($sformatf("RSP to agent %0d, which does not exist", flit.node));
        else rsp_down[flit.node].push_back('{flit: flit, due: due_cycle(), born: cycle});
        rsp_owed_since.push_back(cycle);
      end
      if (dat_port.size() != 0 && (dat_port[0].node >= NumAgents || agent_room(dat_down[dat_port[0].node].size()))) begin
        automatic dat_flit_t flit = dat_port.pop_front();
        if (flit.node >= NumAgents) tb_error($sformatf("DAT to agent %0d, which does not exist", flit.node));
        else dat_down[flit.node].push_back('{flit: flit, due: due_cycle(), born: cycle, to_agent: 1'b0,
                                             target: flit.node});
        dat_owed_since.push_back(cycle);
      end

      // Credit returns, withheld on stalled cycles and never lost. The slice
      // drops a pulse it samples before cycle 3.
      snp_crd_o <= 1'b0;
      rsp_out_crd_o <= 1'b0;
      dat_out_crd_o <= 1'b0;
      may_return = since_reset >= 3 && !credit_held();
      if (may_return && snp_owed_since.size() != 0) begin
        snp_crd_o <= 1'b1;
        note_credit_delay(snp_owed_since.pop_front());
      end
      if (may_return && rsp_owed_since.size() != 0) begin
        rsp_out_crd_o <= 1'b1;
        note_credit_delay(rsp_owed_since.pop_front());
      end
      if (may_return && dat_owed_since.size() != 0) begin
        dat_out_crd_o <= 1'b1;
        note_credit_delay(dat_owed_since.pop_front());
      end

      // Deliver to agents
      for (agent = 0; agent < NumAgents; agent++) begin
        if (agent_snp_valid_o[agent] && agent_snp_ready_i[agent]) note_delivery(snp_down[agent].pop_front().born);
        if (agent_rsp_in_valid_o[agent] && agent_rsp_in_ready_i[agent]) note_delivery(rsp_down[agent].pop_front().born);
        if (agent_dat_in_valid_o[agent] && agent_dat_in_ready_i[agent]) note_delivery(dat_down[agent].pop_front().born);
        agent_snp_valid_o[agent] <= snp_down[agent].size() != 0 && snp_down[agent][0].due <= cycle;
        if (snp_down[agent].size() != 0) agent_snp_flit_o[agent] <= snp_down[agent][0].flit;
        agent_rsp_in_valid_o[agent] <= rsp_down[agent].size() != 0 && rsp_down[agent][0].due <= cycle;
        if (rsp_down[agent].size() != 0) agent_rsp_in_flit_o[agent] <= rsp_down[agent][0].flit;
        agent_dat_in_valid_o[agent] <= dat_down[agent].size() != 0 && dat_down[agent][0].due <= cycle;
        if (dat_down[agent].size() != 0) agent_dat_in_flit_o[agent] <= dat_down[agent][0].flit;
      end

      // Readies towards agents, withheld on stalled cycles or when full
      for (agent = 0; agent < NumAgents; agent++) begin
        agent_req_ready_o[agent] <= req_up[agent].size() < AgentQueueDepth && !chance(agent_stall_pct);
        agent_rsp_ready_o[agent] <= rsp_up[agent].size() < AgentQueueDepth && !chance(agent_stall_pct);
        agent_dat_ready_o[agent] <= dat_up[agent].size() < AgentQueueDepth && !chance(agent_stall_pct);
      end
    end
  end

endmodule
