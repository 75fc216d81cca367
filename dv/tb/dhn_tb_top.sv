// Top-level testbench for one slice
module dhn_tb_top;
  import dhn_pkg::*;
  import dhn_tb_pkg::*;

  // Build
`ifdef DHN_TB_PTR
`ifdef DHN_TB_SMALL
  localparam dhn_cfg_t BaseCfg = DhnPtrSmallCfg;
`else
  localparam dhn_cfg_t BaseCfg = DhnPtrCfg;
`endif
`else
`ifdef DHN_TB_SMALL
  localparam dhn_cfg_t BaseCfg = DhnFullSmallCfg;
`else
  localparam dhn_cfg_t BaseCfg = DhnFullCfg;
`endif
`endif

  // Region registers for the filtering measurement at 16, 32 and 64
  function automatic dhn_cfg_t with_regions(dhn_cfg_t cfg, int unsigned regions);
    if (regions != 0) cfg.NumRegions = regions;
    return cfg;
  endfunction

  // Pointer with all 64 agents on the small sets, so pointers overflow
  function automatic dhn_cfg_t with_agents(dhn_cfg_t cfg, int unsigned agents);
    if (agents != 0) cfg.NumAgents = agents;
    return cfg;
  endfunction

`ifndef DHN_TB_AGENTS
`define DHN_TB_AGENTS 0
`endif
`ifdef DHN_TB_REGIONS
  localparam dhn_cfg_t CFG = with_agents(with_regions(BaseCfg, `DHN_TB_REGIONS), `DHN_TB_AGENTS);
`else
  localparam dhn_cfg_t CFG = with_agents(BaseCfg, `DHN_TB_AGENTS);
`endif

  localparam int unsigned NumAgents = CFG.NumAgents;
  // Clock and reset. 575 MHz is a period of 1,739 ps.
  logic clk = 1'b0;
`ifdef DHN_TB_LEVEL_RESET
  // Start in reset, so the netlist's flops reset on the level from time zero
  // and the monitors sit in their reset branches when --x-initial-edge fires
  // them there
  logic rst_n = 1'b0;
`else
  logic rst_n = 1'b1;
`endif

  always begin
    #869ps clk = 1'b1;
    #870ps clk = 1'b0;
  end

  // Cycle k of the interface document starts at edge Ek, the k-th edge that
  // samples rst_n high. Read at an edge, edge_count is the cycle whose
  // signals that edge samples.
  longint edge_count;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    stall_cycle <= chance(stall_pct);
    edge_count <= rst_n ? edge_count + 1 : 0;
  end

  int unsigned stall_pct;

  // Slice ports
  logic req_valid;
  req_flit_t req_flit;
  logic req_crd;
  logic snp_valid;
  snp_flit_t snp_flit;
  logic snp_crd;
  logic rsp_in_valid;
  rsp_flit_t rsp_in_flit;
  logic rsp_in_crd;
  logic rsp_out_valid;
  rsp_flit_t rsp_out_flit;
  logic rsp_out_crd;
  logic dat_in_valid;
  dat_flit_t dat_in_flit;
  logic dat_in_crd;
  logic dat_out_valid;
  dat_flit_t dat_out_flit;
  logic dat_out_crd;
  mem_axi_req_t mem_req;
  mem_axi_rsp_t mem_rsp;
  io_axi_req_t io0_req;
  io_axi_rsp_t io0_rsp;
  io_axi_req_t io1_req;
  io_axi_rsp_t io1_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;
  logic [CFG.NumWays-1:0] way_power_off;
  logic [CFG.NumWays-1:0] way_power_good;
  logic [SliceIdW-1:0] slice_id_value;

  // Power switches follow the requests after a delay. A way in power_hold
  // stays unpowered until the test lets it go.
  int unsigned power_delay = 20;
  logic [CFG.NumWays-1:0] power_hold = '0;
  logic [CFG.NumWays-1:0] power_good_follow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) power_good_follow <= '1;
    else
      for (int way = 0; way < CFG.NumWays; way++) begin
        if (way_power_off[way]) power_good_follow[way] <= 1'b0;
        else if (!power_good_follow[way] && !power_hold[way] && chance(100 / (power_delay + 1))) begin
          power_good_follow[way] <= 1'b1;
        end
      end
  end

  // Ideal switches, chosen by power_ideal. A way's supply is cut only in the
  // cycle that power_cut_at names and only while its request is high, and it
  // comes back power_restore cycles after the request falls. They act at the
  // falling edge, so that they see the request of the cycle they act in.
  bit power_ideal = 1'b0;
  int unsigned power_restore = 1500;
  longint power_cut_at[CFG.NumWays] = '{default: -1};
  longint power_back_at[CFG.NumWays];
  logic [CFG.NumWays-1:0] power_good_ideal;

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_good_ideal <= '1;
      foreach (power_back_at[way]) power_back_at[way] = -1;
    end else begin
      for (int way = 0; way < CFG.NumWays; way++) begin
        if (power_good_ideal[way]) begin
          if (way_power_off[way] && power_cut_at[way] == edge_count) power_good_ideal[way] <= 1'b0;
        end else if (way_power_off[way]) begin
          power_back_at[way] = -1;
        end else if (power_back_at[way] < 0) begin
          power_back_at[way] = edge_count + longint'(power_restore);
        end else if (edge_count >= power_back_at[way]) begin
          power_good_ideal[way] <= 1'b1;
          power_back_at[way] = -1;
        end
      end
    end
  end

  assign way_power_good = power_ideal ? power_good_ideal : power_good_follow;

  // Scan test enable, changed by reset_system while rst_n is low
  logic test_en = 1'b0;

  // Device under test
`ifdef DHN_TB_HOME_STUB
  dhn_tb_home_stub #(
`else
  dhn_slice #(
`endif
      .CFG(CFG),
      .req_flit_t(req_flit_t),
      .snp_flit_t(snp_flit_t),
      .rsp_flit_t(rsp_flit_t),
      .dat_flit_t(dat_flit_t),
      .mem_req_t(mem_axi_req_t),
      .mem_rsp_t(mem_axi_rsp_t),
      .io_req_t(io_axi_req_t),
      .io_rsp_t(io_axi_rsp_t),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .test_en_i(test_en),
      .slice_id_i(slice_id_value),
      .req_valid_i(req_valid),
      .req_flit_i(req_flit),
      .req_crd_o(req_crd),
      .snp_valid_o(snp_valid),
      .snp_flit_o(snp_flit),
      .snp_crd_i(snp_crd),
      .rsp_in_valid_i(rsp_in_valid),
      .rsp_in_flit_i(rsp_in_flit),
      .rsp_in_crd_o(rsp_in_crd),
      .rsp_out_valid_o(rsp_out_valid),
      .rsp_out_flit_o(rsp_out_flit),
      .rsp_out_crd_i(rsp_out_crd),
      .dat_in_valid_i(dat_in_valid),
      .dat_in_flit_i(dat_in_flit),
      .dat_in_crd_o(dat_in_crd),
      .dat_out_valid_o(dat_out_valid),
      .dat_out_flit_o(dat_out_flit),
      .dat_out_crd_i(dat_out_crd),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp),
      .io0_req_i(io0_req),
      .io0_rsp_o(io0_rsp),
      .io1_req_i(io1_req),
      .io1_rsp_o(io1_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq),
      .way_power_off_o(way_power_off),
      .way_power_good_i(way_power_good)
  );

  // Agents and the mesh between them and the slice
  logic agent_req_valid[NumAgents];
  req_flit_t agent_req_flit[NumAgents];
  logic agent_req_ready[NumAgents];
  logic agent_rsp_valid[NumAgents];
  rsp_flit_t agent_rsp_flit[NumAgents];
  logic agent_rsp_ready[NumAgents];
  logic agent_dat_valid[NumAgents];
  dat_flit_t agent_dat_flit[NumAgents];
  logic agent_dat_to_agent[NumAgents];
  int agent_dat_target[NumAgents];
  logic agent_dat_ready[NumAgents];
  logic agent_snp_valid[NumAgents];
  snp_flit_t agent_snp_flit[NumAgents];
  logic agent_snp_ready[NumAgents];
  logic agent_rsp_in_valid[NumAgents];
  rsp_flit_t agent_rsp_in_flit[NumAgents];
  logic agent_rsp_in_ready[NumAgents];
  logic agent_dat_in_valid[NumAgents];
  dat_flit_t agent_dat_in_flit[NumAgents];
  logic agent_dat_in_ready[NumAgents];

  dhn_tb_mesh #(
      .CFG(CFG),
      .NumAgents(NumAgents)
  ) u_mesh (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_valid_o(req_valid),
      .req_flit_o(req_flit),
      .req_crd_i(req_crd),
      .snp_valid_i(snp_valid),
      .snp_flit_i(snp_flit),
      .snp_crd_o(snp_crd),
      .rsp_in_valid_o(rsp_in_valid),
      .rsp_in_flit_o(rsp_in_flit),
      .rsp_in_crd_i(rsp_in_crd),
      .rsp_out_valid_i(rsp_out_valid),
      .rsp_out_flit_i(rsp_out_flit),
      .rsp_out_crd_o(rsp_out_crd),
      .dat_in_valid_o(dat_in_valid),
      .dat_in_flit_o(dat_in_flit),
      .dat_in_crd_i(dat_in_crd),
      .dat_out_valid_i(dat_out_valid),
      .dat_out_flit_i(dat_out_flit),
      .dat_out_crd_o(dat_out_crd),
      .agent_req_valid_i(agent_req_valid),
      .agent_req_flit_i(agent_req_flit),
      .agent_req_ready_o(agent_req_ready),
      .agent_rsp_valid_i(agent_rsp_valid),
      .agent_rsp_flit_i(agent_rsp_flit),
      .agent_rsp_ready_o(agent_rsp_ready),
      .agent_dat_valid_i(agent_dat_valid),
      .agent_dat_flit_i(agent_dat_flit),
      .agent_dat_to_agent_i(agent_dat_to_agent),
      .agent_dat_target_i(agent_dat_target),
      .agent_dat_ready_o(agent_dat_ready),
      .agent_snp_valid_o(agent_snp_valid),
      .agent_snp_flit_o(agent_snp_flit),
      .agent_snp_ready_i(agent_snp_ready),
      .agent_rsp_in_valid_o(agent_rsp_in_valid),
      .agent_rsp_in_flit_o(agent_rsp_in_flit),
      .agent_rsp_in_ready_i(agent_rsp_in_ready),
      .agent_dat_in_valid_o(agent_dat_in_valid),
      .agent_dat_in_flit_o(agent_dat_in_flit),
      .agent_dat_in_ready_i(agent_dat_in_ready)
  );

  bit agent_idle[NumAgents];
  event final_checks;

  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_agent
    dhn_tb_agent u_agent (
        .clk_i(clk),
        .rst_ni(rst_n),
        .agent_id_i(agent),
        .req_valid_o(agent_req_valid[agent]),
        .req_flit_o(agent_req_flit[agent]),
        .req_ready_i(agent_req_ready[agent]),
        .rsp_valid_o(agent_rsp_valid[agent]),
        .rsp_flit_o(agent_rsp_flit[agent]),
        .rsp_ready_i(agent_rsp_ready[agent]),
        .dat_valid_o(agent_dat_valid[agent]),
        .dat_flit_o(agent_dat_flit[agent]),
        .dat_to_agent_o(agent_dat_to_agent[agent]),
        .dat_target_o(agent_dat_target[agent]),
        .dat_ready_i(agent_dat_ready[agent]),
        .snp_valid_i(agent_snp_valid[agent]),
        .snp_flit_i(agent_snp_flit[agent]),
        .snp_ready_o(agent_snp_ready[agent]),
        .rsp_in_valid_i(agent_rsp_in_valid[agent]),
        .rsp_in_flit_i(agent_rsp_in_flit[agent]),
        .rsp_in_ready_o(agent_rsp_in_ready[agent]),
        .dat_in_valid_i(agent_dat_in_valid[agent]),
        .dat_in_flit_i(agent_dat_in_flit[agent]),
        .dat_in_ready_o(agent_dat_in_ready[agent])
    );

    initial begin
      u_agent.model.capacity = arg_int("capacity", 2048);
      u_agent.model.max_outstanding = arg_int("outstanding", 16);
      u_agent.model.sink_stall_pct = arg_int("agent_stall", 0);
      u_agent.model.txn_bound = arg_int("txn_bound", 100000);
    end

    always @(posedge clk) agent_idle[agent] <= u_agent.model.idle();
    // A process rather than always @(final_checks), which --x-initial-edge
    // in the gate build would fire once at time zero
    always begin
      @(final_checks);
      u_agent.model.final_checks();
    end
  end

  // Memory
  dhn_tb_axi_mem #(
      .req_t(mem_axi_req_t),
      .rsp_t(mem_axi_rsp_t),
      .IdW(MemAxiIdW),
      .Name("mem"),
      .MaxReads(CFG.MaxReads),
      .MaxWrites(CFG.MaxWrites),
      .LineBursts(1'b1)
  ) u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_i(mem_req),
      .rsp_o(mem_rsp)
  );

  // APB and I/O masters
  dhn_tb_apb u_apb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_o(apb_req),
      .apb_rsp_i(apb_rsp)
  );

  dhn_tb_io #(
      .Name("io0")
  ) u_io0 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_o(io0_req),
      .rsp_i(io0_rsp)
  );

  dhn_tb_io #(
      .Name("io1")
  ) u_io1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_o(io1_req),
      .rsp_i(io1_rsp)
  );

  // The synchronizer holds the flops in reset until edge E3. With test_en
  // high it passes rst_n straight through, so they leave reset at E1 and
  // every first transfer after a reset comes two cycles earlier.
  function automatic longint reset_lead();
    return test_en ? 2 : 0;
  endfunction

  // Outputs at their reset values while rst_n is low and until the flops
  // leave reset
  function automatic string loud_outputs();
    string names = "";
    if (snp_valid) names = {names, " snp_valid"};
    if (rsp_out_valid) names = {names, " rsp_out_valid"};
    if (dat_out_valid) names = {names, " dat_out_valid"};
    if (req_crd) names = {names, " req_crd"};
    if (rsp_in_crd) names = {names, " rsp_in_crd"};
    if (dat_in_crd) names = {names, " dat_in_crd"};
    if (mem_req.aw_valid || mem_req.w_valid || mem_req.ar_valid) names = {names, " mem valids"};
    if (mem_req.r_ready || mem_req.b_ready) names = {names, " mem readies"};
    if (io0_rsp.aw_ready || io0_rsp.w_ready || io0_rsp.ar_ready || io0_rsp.b_valid || io0_rsp.r_valid) begin
      names = {names, " io0"};
    end
    if (io1_rsp.aw_ready || io1_rsp.w_ready || io1_rsp.ar_ready || io1_rsp.b_valid || io1_rsp.r_valid) begin
      names = {names, " io1"};
    end
    if (apb_rsp != '0) names = {names, " apb_rsp"};
    if (irq) names = {names, " irq"};
    if (way_power_off != '0) names = {names, " way_power_off"};
    return names;
  endfunction

  longint reset_checks;
  int unsigned edges_in_reset;

`ifdef DHN_TB_LEVEL_RESET
  // Built with --x-initial-edge, so a reset that starts low still gives every
  // flop its edge and the check starts at the first edge of a reset. The edge
  // that the option fires at time zero is not a clock edge, and the flops
  // reset by it have not settled yet, so the check skips it.
  localparam int unsigned UncheckedResetEdges = 0;
  localparam bit SkipTimeZero = 1'b1;
`else
  // From random initial state the slice's internal reset can start low, so the
  // falling rst_n makes no edge on it and the flops reset only at the first
  // clock edge. Flops behind a clock gate whose latch starts closed see their
  // first edge one cycle later, once the gate's reset enable has opened it.
  // The check therefore starts at the third edge of a reset. Real flops reset
  // on the level.
  localparam int unsigned UncheckedResetEdges = 2;
  localparam bit SkipTimeZero = 1'b0;
`endif

  always @(posedge clk) begin
    edges_in_reset <= rst_n ? 0 : edges_in_reset + 1;
    if ((!rst_n && edges_in_reset >= UncheckedResetEdges && !(SkipTimeZero && $time == 0))
        || (rst_n && edge_count <= 2 - reset_lead())) begin
      automatic string loud = loud_outputs();
      reset_checks++;
      tb_check(loud == "", $sformatf("outputs not at reset values %s(cycle %0d):%s", rst_n ? "" : "under reset ",
                                     edge_count, loud));
    end
  end

  // Link start-up. RSP and DAT credits come on consecutive cycles from cycle 3,
  // and REQ credits after the init walk.
  longint first_req_credit;
  longint first_rsp_in_credit;
  longint first_dat_in_credit;
  longint first_req_flit;
  int unsigned rsp_in_credits_seen;
  int unsigned dat_in_credits_seen;
  int unsigned req_credits_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_req_credit <= -1;
      first_rsp_in_credit <= -1;
      first_dat_in_credit <= -1;
      first_req_flit <= -1;
      rsp_in_credits_seen <= 0;
      dat_in_credits_seen <= 0;
      req_credits_seen <= 0;
    end else begin
      automatic longint now = edge_count;
      automatic longint first_link = 3 - reset_lead();
      automatic longint walk_end = longint'(CFG.NumSets / CFG.NumBanks) - reset_lead();
      if (req_valid && first_req_flit < 0) first_req_flit <= now;
      if (rsp_in_crd && first_rsp_in_credit < 0) first_rsp_in_credit <= now;
      if (dat_in_crd && first_dat_in_credit < 0) first_dat_in_credit <= now;
      if (rsp_in_credits_seen < CFG.RspLinkDepth) begin
        if (now >= first_link) begin
          tb_check(rsp_in_crd, $sformatf("RSP-in initial credit %0d missing in cycle %0d", rsp_in_credits_seen, now));
          rsp_in_credits_seen <= rsp_in_credits_seen + 1;
        end else if (now >= 0 && rsp_in_crd) begin
          tb_error($sformatf("RSP-in credit in cycle %0d", now));
        end
      end
      if (dat_in_credits_seen < CFG.DatLinkDepth) begin
        if (now >= first_link) begin
          tb_check(dat_in_crd, $sformatf("DAT-in initial credit %0d missing in cycle %0d", dat_in_credits_seen, now));
          dat_in_credits_seen <= dat_in_credits_seen + 1;
        end else if (now >= 0 && dat_in_crd) begin
          tb_error($sformatf("DAT-in credit in cycle %0d", now));
        end
      end
      if (req_credits_seen == 0 && req_crd && now >= 0) begin
        first_req_credit <= now;
        tb_check(now >= walk_end + 1 && now <= walk_end + 32,
                 $sformatf("first REQ credit in cycle %0d, expected %0d to %0d", now, walk_end + 1, walk_end + 32));
        req_credits_seen <= 1;
      end else if (req_credits_seen != 0 && req_credits_seen < CFG.ReqLinkDepth) begin
        tb_check(req_crd, $sformatf("REQ initial credit %0d not on consecutive cycle %0d", req_credits_seen, now));
        req_credits_seen <= req_credits_seen + 1;
      end
    end
  end

  // Port monitors for the reference model, the counters and the latencies
  // that the completion bound is built from
  longint snoop_sent[int];
  int unsigned snoop_data_beats[int];
  longint grant_sent[int];
  int unsigned comp_data_beats[int];
  int unsigned wb_data_beats[int];
  logic previous_ar_valid;
  logic previous_ar_ready;
  longint first_r_beat;

  function automatic int node_key(logic [AgentIdW-1:0] node, logic [HomeTxnW-1:0] home_txn);
    return int'(node) * (1 << HomeTxnW) + int'(home_txn);
  endfunction

  function automatic void note_max(ref longint maximum, input longint value);
    if (value > maximum) maximum = value;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      int key;

      if (req_valid) begin
        dhn_ref_pkg::ref_port_req(req_flit);
        req_flits_in++;
        if (req_flit.op inside {ReqReadShared, ReqReadUnique}) req_seen_cycle[addr_line(req_flit.addr)] = cycle;
      end

      if (snp_valid) begin
        dhn_ref_pkg::ref_port_snp(snp_flit);
        snp_flits_out++;
        snoop_sent[node_key(snp_flit.tgt, snp_flit.home_txn)] = cycle;
      end

      if (rsp_in_valid) begin
        dhn_ref_pkg::ref_port_rsp_in(rsp_in_flit);
        rsp_flits_in++;
        key = node_key(rsp_in_flit.node, rsp_in_flit.home_txn);
        if (rsp_in_flit.op == RspSnpResp && snoop_sent.exists(key)) begin
          note_max(snoop_answer_max, cycle - snoop_sent[key]);
          snoop_sent.delete(key);
        end
        if (rsp_in_flit.op == RspCompAck && grant_sent.exists(key)) begin
          note_max(grant_answer_max, cycle - grant_sent[key]);
          grant_sent.delete(key);
        end
      end

      if (rsp_out_valid) begin
        dhn_ref_pkg::ref_port_rsp_out(rsp_out_flit);
        rsp_flits_out++;
        if ((rsp_out_flit.op == RspComp && rsp_out_flit.state inside {StUC, StUD}) || rsp_out_flit.op == RspWbGrant) begin
          grant_sent[node_key(rsp_out_flit.node, rsp_out_flit.home_txn)] = cycle;
        end
      end

      if (dat_in_valid) begin
        dhn_ref_pkg::ref_port_dat_in(dat_in_flit);
        dat_flits_in++;
        key = node_key(dat_in_flit.node, dat_in_flit.home_txn);
        if (dat_in_flit.op == DatSnpRespData && snoop_sent.exists(key) && ++snoop_data_beats[key] == 2) begin
          note_max(snoop_answer_max, cycle - snoop_sent[key]);
          snoop_sent.delete(key);
          snoop_data_beats.delete(key);
        end
        if (dat_in_flit.op == DatWbData && grant_sent.exists(key) && ++wb_data_beats[key] == 2) begin
          note_max(grant_answer_max, cycle - grant_sent[key]);
          grant_sent.delete(key);
          wb_data_beats.delete(key);
        end
      end

      if (dat_out_valid) begin
        dhn_ref_pkg::ref_port_dat_out(dat_out_flit);
        dat_flits_out++;
        if (dat_out_flit.op == DatCompData) begin
          comp_data_flits_out++;
          key = node_key(dat_out_flit.node, dat_out_flit.home_txn);
          if (++comp_data_beats[key] == 2) begin
            grant_sent[key] = cycle;
            comp_data_beats.delete(key);
            comp_data_pair_cycles.push_back(cycle);
          end
        end
      end

      // Memory port
      if (mem_req.ar_valid && !(previous_ar_valid && !previous_ar_ready)) begin
        automatic line_t line = addr_line(mem_req.ar.addr);
        if (req_seen_cycle.exists(line)) begin
          ar_latency[line] = int'(cycle - req_seen_cycle[line]);
          req_seen_cycle.delete(line);
        end
      end
      previous_ar_valid <= mem_req.ar_valid;
      previous_ar_ready <= mem_rsp.ar_ready;
      if (mem_req.ar_valid && mem_rsp.ar_ready) dhn_ref_pkg::ref_port_mem_ar(mem_req.ar);
      if (mem_req.aw_valid && mem_rsp.aw_ready) dhn_ref_pkg::ref_port_mem_aw(mem_req.aw);
      if (mem_req.w_valid && mem_rsp.w_ready) dhn_ref_pkg::ref_port_mem_w(mem_req.w);
      if (mem_rsp.r_valid && mem_req.r_ready) begin
        dhn_ref_pkg::ref_port_mem_r(mem_rsp.r);
        if (first_r_beat < 0) first_r_beat = cycle;
      end
      if (mem_rsp.b_valid && mem_req.b_ready) dhn_ref_pkg::ref_port_mem_b(mem_rsp.b);

      // I/O ports
      if (io0_req.ar_valid && io0_rsp.ar_ready) dhn_ref_pkg::ref_port_io_ar(0, io0_req.ar);
      if (io0_req.aw_valid && io0_rsp.aw_ready) dhn_ref_pkg::ref_port_io_aw(0, io0_req.aw);
      if (io0_req.w_valid && io0_rsp.w_ready) dhn_ref_pkg::ref_port_io_w(0, io0_req.w);
      if (io0_rsp.r_valid && io0_req.r_ready) dhn_ref_pkg::ref_port_io_r(0, io0_rsp.r);
      if (io0_rsp.b_valid && io0_req.b_ready) dhn_ref_pkg::ref_port_io_b(0, io0_rsp.b);
      if (io1_req.ar_valid && io1_rsp.ar_ready) dhn_ref_pkg::ref_port_io_ar(1, io1_req.ar);
      if (io1_req.aw_valid && io1_rsp.aw_ready) dhn_ref_pkg::ref_port_io_aw(1, io1_req.aw);
      if (io1_req.w_valid && io1_rsp.w_ready) dhn_ref_pkg::ref_port_io_w(1, io1_req.w);
      if (io1_rsp.r_valid && io1_req.r_ready) dhn_ref_pkg::ref_port_io_r(1, io1_rsp.r);
      if (io1_rsp.b_valid && io1_req.b_ready) dhn_ref_pkg::ref_port_io_b(1, io1_rsp.b);
    end else begin
      snoop_sent.delete();
      snoop_data_beats.delete();
      grant_sent.delete();
      comp_data_beats.delete();
      wb_data_beats.delete();
      req_seen_cycle.delete();
      previous_ar_valid <= 1'b0;
    end
  end

  // Reset is asserted in the middle of a cycle and released on a clock edge,
  // so the next edge is E1.
  task automatic reset_system(int unsigned cycles, bit test_enable = 1'b0);
    #400ps;
    rst_n = 1'b0;
    test_en = test_enable;
    in_reset = 1'b1;
    power_hold = '0;
    dhn_ref_pkg::ref_reset();
    holders_clear();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    in_reset = 1'b0;

    // Memory is the reference for every line after a reset
    foreach (u_mem.lines[pa_line]) begin
      if (pa_line[SliceIdW-1:0] == slice_id[SliceIdW-1:0]) dhn_ref_pkg::ref_set_line(pa_line >> SliceIdW, u_mem.lines[pa_line]);
    end
  endtask

  // Wait for the first REQ credit
  task automatic wait_ready(int unsigned limit = 20000);
    int unsigned waited = 0;
    while (req_credits_seen == 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (req_credits_seen == 0) tb_error($sformatf("no REQ credit within %0d cycles of reset", limit));
  endtask

  function automatic bit all_idle();
    foreach (agent_idle[agent]) if (!agent_idle[agent]) return 1'b0;
    return u_mesh.idle() && u_mem.pending_reads() == 0 && u_mem.pending_writes() == 0 && u_io0.idle() && u_io1.idle();
  endfunction

  // Run until every agent, the mesh and the memory have been idle for a
  // while, with a progress watchdog. The quiet time covers work the slice
  // still does after the agents are done, such as the memory write of a
  // WriteBackFull.
  task automatic drain(longint limit, longint stall_limit);
    longint start = cycle;
    longint last = -1;
    longint since_progress = 0;
    int unsigned quiet = 0;
    int unsigned quiet_needed = arg_int("quiet", 300);
    repeat (4) @(posedge clk);
    while (quiet < quiet_needed) begin
      agent_stats_t total;
      quiet = all_idle() ? quiet + 1 : 0;
      @(posedge clk);
      total = stats_total(NumAgents);
      if (total.last_progress != last) begin
        last = total.last_progress;
        since_progress = 0;
      end else begin
        since_progress++;
      end
      if (since_progress > stall_limit) begin
        tb_error($sformatf("no agent made progress for %0d cycles (%0d requests outstanding)", stall_limit,
                           total.outstanding));
        return;
      end
      if (cycle - start > limit) begin
        tb_error($sformatf("traffic did not finish within %0d cycles", limit));
        return;
      end
    end
  endtask

  // Random traffic on every agent over a pool of lines
  task automatic start_traffic(int unsigned ops, line_t base, int unsigned lines, bit sequential);
    for (int agent = 0; agent < NumAgents; agent++) begin
      traffic[agent] = '{
          enable: 1'b1,
          ops: ops,
          base: base,
          lines: lines,
          sequential: sequential,
          load_pct: arg_int("load_pct", 40),
          store_pct: arg_int("store_pct", 25),
          store_full_pct: arg_int("store_full_pct", 5),
          read_unique_pct: arg_int("read_unique_pct", 5),
          atomic_pct: arg_int("atomic_pct", 10),
          evict_pct: arg_int("evict_pct", 10),
          idle_pct: 5
      };
    end
    u_io0.start_traffic(arg_int("io_ops", 0), base, lines);
    u_io1.start_traffic(arg_int("io_ops", 0), base, lines);
  endtask

  task automatic stop_traffic();
    for (int agent = 0; agent < NumAgents; agent++) traffic[agent].enable = 1'b0;
  endtask

  // Tests
`ifdef DHN_TOP_TESTS
  dhn_top_tests #(
      .CFG(CFG)
  ) u_tests ();
`endif

  string test_name;
  longint max_cycles;

  task automatic test_random();
    int unsigned ops = arg_int("ops", 200);
    int unsigned lines = arg_int("lines", 64);
    wait_ready();
    start_traffic(ops, arg_int("base", 100), lines, 1'b0);
    holds_running = arg_int("holds", 0) != 0;
    if (holds_running) begin
      fork
        toggle_holds();
      join_none
    end
    drain(max_cycles, arg_int("stall_limit", 50000));
    holds_running = 1'b0;
  endtask

  // Hold snoops and acknowledgements of random agents for short stretches
  bit holds_running;

  task automatic toggle_holds();
    while (holds_running) begin
      int agent = $urandom_range(NumAgents - 1, 0);
      hold_snoops[agent] = chance(50);
      hold_acks[agent] = chance(50);
      repeat (rand_between(20, 200)) @(posedge clk);
      hold_snoops[agent] = 1'b0;
      hold_acks[agent] = 1'b0;
    end
  endtask

  // Each reset lands in the middle of traffic. Traffic is queued again at
  // once, so the first REQ flit follows the first REQ credit directly, and an
  // APB access starts in cycle 1.
  task automatic test_reset_mid_traffic();
    int unsigned resets = arg_int("resets", 3);
    wait_ready();
    for (int round = 0; round < resets; round++) begin
      longint ops_before = stats_total(NumAgents).ops_done;
      start_traffic(arg_int("ops", 200), arg_int("base", 100), arg_int("lines", 64), 1'b0);
      repeat (rand_between(200, 3000)) @(posedge clk);
      tb_check(stats_total(NumAgents).ops_done != ops_before, "no traffic before the mid-traffic reset");
      reset_system(rand_between(4, 12));
      start_traffic(arg_int("ops", 200), arg_int("base", 100), arg_int("lines", 64), 1'b0);
`ifndef DHN_TB_HOME_STUB
      apb_first_cycle_read();
`endif
      wait_ready();
      repeat (4) @(posedge clk);
      tb_check(first_req_flit == first_req_credit + 1,
               $sformatf("first REQ flit in cycle %0d, first REQ credit in cycle %0d", first_req_flit,
                         first_req_credit));
    end
    drain(max_cycles, arg_int("stall_limit", 50000));
  endtask

  task automatic test_io_tieoff();
    wait_ready();
    fork
      u_io0.expect_no_accept(200);
      u_io1.expect_no_accept(200);
    join
    start_traffic(20, 0, 16, 1'b0);
    drain(max_cycles, arg_int("stall_limit", 50000));
  endtask

  // Register offsets used by the harness
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegBuild0 = 12'h004;
  localparam logic [ApbAddrW-1:0] RegBuild1 = 12'h008;
  localparam logic [ApbAddrW-1:0] RegCounterCtrl = 12'h080;
  localparam logic [ApbAddrW-1:0] RegCounters = 12'h100;
  localparam int unsigned CounterReq = 1;
  localparam int unsigned CounterNoArray = 10;
  localparam int unsigned CounterNoWide = 19;
  localparam int unsigned CounterNarrowBits = 28;
  localparam int unsigned CounterWideBits = 29;
  localparam int unsigned CounterBaselineBits = 30;

  // An ID read whose setup phase is in cycle 1 must finish in cycle 3, and
  // it and every later access take one wait state
  task automatic apb_first_cycle_read();
    logic [ApbDataW-1:0] data;
    u_apb.read(RegId, data);
    tb_check(u_apb.last_wait_states == 1 && data == 32'h4448_4E00,
             $sformatf("ID read from cycle 1: %08h after %0d wait states, expected 44484e00 after 1", data,
                       u_apb.last_wait_states));
    u_apb.read(RegId, data);
    tb_check(u_apb.last_wait_states == 1, $sformatf("ID read after reset took %0d wait states", u_apb.last_wait_states));
  endtask

  task automatic test_apb_basic();
    logic [ApbDataW-1:0] data;
    apb_first_cycle_read();
    u_apb.read_expect(RegBuild0, {7'b0, CFG.PointerDir, 8'(CFG.NumRegions), 3'b0, 5'(CFG.NumWays), 8'(NumAgents)});
    u_apb.read_expect(RegBuild1, {8'(CFG.BufLines), 8'(CFG.PocEntries), 16'(CFG.NumSets)});

    // Unlisted addresses are refused and read 0, read-only writes are ignored
    u_apb.expect_slverr(1'b0, 12'h00C);
    tb_check(u_apb.last_rdata == '0, "refused APB read returned data");
    u_apb.expect_slverr(1'b1, 12'h230, 32'hFFFF_FFFF);
    u_apb.expect_slverr(1'b0, 12'hFFC);
    u_apb.write(RegId, 32'h1234_5678);
    u_apb.read_expect(RegId, 32'h4448_4E00);
    wait_ready();
    u_apb.read(RegId, data);
  endtask

  // 64-bit event counter, read while frozen
  task automatic counter_read(int unsigned index, output longint unsigned value);
    logic [ApbDataW-1:0] low;
    logic [ApbDataW-1:0] high;
    u_apb.read(RegCounters + ApbAddrW'(8 * index), low);
    u_apb.read(RegCounters + ApbAddrW'(8 * index + 4), high);
    value = {high, low};
  endtask

  task automatic counters_clear();
    u_apb.write(RegCounterCtrl, 32'h2);
  endtask

  // Tag reads avoided per request, with the bit figure beside it
  task automatic report_filtering(string workload);
    longint unsigned narrow_bits;
    longint unsigned wide_bits;
    longint unsigned baseline_bits;
    longint unsigned requests;
    longint unsigned no_array;
    longint unsigned no_wide;
    longint unsigned total = 0;
    longint unsigned total_no_wide = 0;
    longint unsigned total_no_array = 0;
    real no_wide_share;
    u_apb.write(RegCounterCtrl, 32'h1);
    counter_read(CounterNarrowBits, narrow_bits);
    counter_read(CounterWideBits, wide_bits);
    counter_read(CounterBaselineBits, baseline_bits);
    tb_check(baseline_bits != 0, $sformatf("%s: BASELINE_BITS is zero after the run", workload));
    for (int class_index = 0; class_index < NumReqClasses; class_index++) begin
      counter_read(CounterReq + class_index, requests);
      if (requests == 0) continue;
      counter_read(CounterNoArray + class_index, no_array);
      counter_read(CounterNoWide + class_index, no_wide);
      total += requests;
      total_no_wide += no_wide;
      total_no_array += no_array;
      $display("  class %0d: REQ %0d, NO_WIDE %0d, NO_ARRAY %0d", class_index, requests, no_wide, no_array);
    end
    u_apb.write(RegCounterCtrl, 32'h0);
    no_wide_share = (total == 0) ? 0.0 : real'(total_no_wide) / real'(total);
    $display("filter %s, %0d regions: no wide way %0.1f%%, neither array %0.1f%%, tag-array bits avoided %0.1f%%",
             workload, CFG.NumRegions, 100.0 * no_wide_share,
             (total == 0) ? 0.0 : 100.0 * real'(total_no_array) / real'(total),
             (baseline_bits == 0) ? 0.0 : 100.0 - 100.0 * real'(narrow_bits + wide_bits) / real'(baseline_bits));
    if (workload == "private streaming" && CFG.NumRegions == 64) begin
      tb_check(no_wide_share >= 0.70, $sformatf("private streaming: %0.1f%% of requests read no wide way, target 70%%",
                                                100.0 * no_wide_share));
    end
  endtask

  // Traffic for one agent, all loads unless told otherwise
  function automatic void plan_agent(int agent, int unsigned ops, line_t base, int unsigned lines, bit sequential,
                                     int unsigned store_pct = 0);
    traffic[agent] = '{enable: 1'b1, ops: ops, base: base, lines: lines, sequential: sequential,
                       load_pct: 100 - store_pct, store_pct: store_pct, default: 0};
  endfunction

  // This slice's share of 4 MiB per agent, read in order by every agent
  task automatic test_private_streaming();
    int unsigned lines = arg_int("stream_lines", 8192);
    wait_ready();
    counters_clear();
    for (int agent = 0; agent < NumAgents; agent++) plan_agent(agent, lines, line_t'(agent) << 20, lines, 1'b1);
    drain(max_cycles, arg_int("stall_limit", 50000));
    report_filtering("private streaming");
  endtask

  // 4 KiB tiles (8 lines of this slice) written by one agent and read by the next
  task automatic test_producer_consumer();
    int unsigned rounds = arg_int("rounds", 8);
    int unsigned tile_lines = 8;
    line_t base = line_t'(1) << 24;
    wait_ready();
    counters_clear();
    for (int round = 0; round < rounds; round++) begin
      for (int agent = 0; agent < NumAgents; agent++) begin
        for (int line = 0; line < tile_lines; line++) begin
          push_store_full(agent, base + line_t'(agent * tile_lines + line), {$urandom, $urandom});
        end
      end
      drain(max_cycles, arg_int("stall_limit", 50000));
      for (int agent = 0; agent < NumAgents; agent++) begin
        int producer = (agent + NumAgents - 1) % NumAgents;
        for (int line = 0; line < tile_lines; line++) push_load(agent, base + line_t'(producer * tile_lines + line));
      end
      drain(max_cycles, arg_int("stall_limit", 50000));
    end
    report_filtering("producer-consumer");
  endtask

  // This slice's share of a 256 KiB table, read by every agent with 1% writes
  task automatic test_read_mostly();
    int unsigned ops = arg_int("ops", 2000);
    wait_ready();
    counters_clear();
    for (int agent = 0; agent < NumAgents; agent++) plan_agent(agent, ops, line_t'(1) << 26, 512, 1'b0, 1);
    drain(max_cycles, arg_int("stall_limit", 50000));
    report_filtering("read-mostly table");
  endtask

  // Memory errors reach the requester, and a failed atomic writes nothing
  task automatic test_mem_errors();
    line_t read_line = 40'h2_0000;
    line_t atomic_line = 40'h2_0001;
    line_t pa_line = line_t'(line_addr(atomic_line) >> LineOffW);
    line_data_t original;
    wait_ready();
    u_mem.set_error(read_line, RespSlvErr);
    u_mem.set_error(atomic_line, RespDecErr);
    original = u_mem.read_line(pa_line);

    push_load(0, read_line);
    push_load(0, read_line + 2);
    drain(max_cycles, arg_int("stall_limit", 50000));
    push_atomic(1 % NumAgents, atomic_line, 8, ReqAtomicAdd, 64'h5);
    drain(max_cycles, arg_int("stall_limit", 50000));
    tb_check(fill_errors.exists(read_line) && fill_errors[read_line] == RespSlvErr,
             "CompData of a line read with SLVERR did not carry SLVERR");
    tb_check(atomic_errors.exists(atomic_line) && atomic_errors[atomic_line] == RespDecErr,
             "AtomicData of a line read with DECERR did not carry DECERR");
    tb_check(u_mem.read_line(pa_line) == original, "an atomic whose read failed wrote memory");

`ifndef DHN_TB_HOME_STUB
    // The log keeps the first error, the SLVERR read
    u_apb.read_expect(12'h070, 32'h9, 32'hF);
    u_apb.read_expect(12'h074, line_addr(read_line) & 32'hFFFF_FFFF);
    u_apb.read_expect(12'h078, 32'(line_addr(read_line) >> 32));
    u_apb.write(12'h070, 32'h1);
    u_apb.read_expect(12'h070, 32'h0);
`endif
    u_mem.clear_errors();
  endtask

  // Accept to ARVALID on an idle slice
  task automatic measure_read(int agent, line_t line, string what, int unsigned limit);
    drain(max_cycles, arg_int("stall_limit", 50000));
    repeat (50) @(posedge clk);
    ar_latency.delete(line);
    push_load(agent, line);
    drain(max_cycles, arg_int("stall_limit", 50000));
    if (!ar_latency.exists(line)) begin
      tb_error($sformatf("%s: no AR seen for line %0h", what, line));
    end else begin
      $display("accept to ARVALID, %s: %0d cycles (limit %0d)", what, ar_latency[line], limit);
      tb_check(ar_latency[line] <= limit, $sformatf("%s: accept to ARVALID %0d cycles, limit %0d", what,
                                                    ar_latency[line], limit));
    end
  endtask

  task automatic test_latency();
    line_t line = 40'h12_3456;
    wait_ready();
    u_mem.fixed_latency = 100;
    measure_read(0, line, "region miss", 6);

    // Agent 1 gets a forwarded copy and agent 0 evicts, so the line is S
    push_load(1, line);
    drain(max_cycles, arg_int("stall_limit", 50000));
    push_evict(0, line);
    measure_read(2 % NumAgents, line, "lookup without snoop", 9);
  endtask

  initial begin
    automatic int unsigned seed = arg_int("seed", 1);
    void'($urandom(seed));
    test_name = arg_str("test", "random");
    max_cycles = longint'(arg_int("max_cycles", 2000000));
    slice_id = arg_int("slice_id", 5);
    dhn_ref_pkg::ref_config(CFG);
    slice_id_value = SliceIdW'(slice_id);
    stall_pct = arg_int("stall", 10);

    // Environment knobs
    u_mesh.latency_min = arg_int("mesh_min", 1);
    u_mesh.latency_max = arg_int("mesh_max", 8);
    u_mesh.agent_stall_pct = arg_int("agent_stall", 0);
    u_mesh.dat_interleave = arg_int("dat_interleave", 1) != 0;
    u_mesh.snp_depth = arg_int("mesh_snp_depth", CFG.SnpCredits);
    u_mesh.rsp_depth = arg_int("mesh_rsp_depth", CFG.RspCredits);
    u_mesh.dat_depth = arg_int("mesh_dat_depth", CFG.DatCredits);
    u_mem.latency_min = arg_int("mem_min", 4);
    u_mem.latency_max = arg_int("mem_max", 60);
    u_mem.fixed_latency = arg_int("mem_fixed", 0);
    u_mem.reorder = arg_int("mem_reorder", 1) != 0;
    u_mem.interleave = arg_int("mem_interleave", 1) != 0;

    u_io0.stall_pct = arg_int("io_stall", 0);
    u_io1.stall_pct = arg_int("io_stall", 0);
    u_io0.stall_run = arg_int("io_stall_run", 1);
    u_io1.stall_run = arg_int("io_stall_run", 1);
    u_io0.traffic_workers = arg_int("io_workers", 4);
    u_io1.traffic_workers = arg_int("io_workers", 4);

    // Partial I/O writes reach memory under their own strobes, which the
    // reference model checks
    u_mem.full_strobes = 1'b0;
    first_r_beat = -1;

    $display("test %s, %s build, %0d agents, %0d sets, seed %0d", test_name,
             CFG.PointerDir ? "Pointer" : "Full-map", NumAgents, CFG.NumSets, seed);
    reset_system(8);

    // One fork per test, so that Verilator compiles each test as a function
    // of its own
    case (test_name)
      "random": fork test_random(); join
      "reset_mid_traffic": fork test_reset_mid_traffic(); join
      "io_tieoff": fork test_io_tieoff(); join
      "apb_basic": fork test_apb_basic(); join
      "latency": fork test_latency(); join
      "mem_errors": fork test_mem_errors(); join
      "private_streaming": fork test_private_streaming(); join
      "producer_consumer": fork test_producer_consumer(); join
      "read_mostly": fork test_read_mostly(); join
      default: begin
        automatic bit known = 1'b0;
`ifdef DHN_TOP_TESTS
        u_tests.run(test_name, known);
`endif
        if (!known) tb_error($sformatf("unknown test %s", test_name));
      end
    endcase

    finish_test();
  end

  // Watchdog
  initial begin
    #1;
    while (cycle < max_cycles + 10000) @(posedge clk);
    tb_error($sformatf("watchdog: %0d cycles", cycle));
    finish_test();
  end

  // Summary
  task automatic finish_test();
    agent_stats_t total = stats_total(NumAgents);
    longint worst_ratio_slack = 0;
    repeat (2) @(posedge clk);
    ->final_checks;
    #1;
    dhn_ref_pkg::ref_final();

    // Completion bound, from the latencies this run actually saw. The home
    // fixture serves one request at a time for all lines, so its self-test
    // turns the check off.
    if (arg_int("bound_check", 1) != 0) foreach (max_duration_by_ahead[ahead]) begin
      longint bound = completion_bound(ahead, NumAgents, CFG.NumSets, CFG.NumBanks) + delivery_max;
      tb_check(max_duration_by_ahead[ahead] <= bound,
               $sformatf("a request with up to %0d ahead took %0d cycles, bound %0d", ahead,
                         max_duration_by_ahead[ahead], bound));
    end

    // Snoop accuracy, counted by the agents. Snoops of damaged-entry
    // broadcasts are left out, and the model tells which ones those were.
    if (!CFG.PointerDir) begin
      longint excused = dhn_ref_pkg::ref_model::broadcast_nonholder_snoops;
      tb_check(total.snoops_to_nonholder == excused,
               $sformatf("%0d snoops reached agents that held nothing, %0d of them in damaged-entry broadcasts",
                         total.snoops_to_nonholder, excused));
    end

    // A run that moved no data proves nothing
    if (test_name == "apb_basic") tb_check(u_apb.transfers != 0, "no APB transfer was made");
    else tb_check(total.reads_checked != 0, "no read was checked");
    tb_check(reset_checks != 0, "reset values were never checked");
    if (arg_int("io_ops", 0) != 0) tb_check(dhn_ref_pkg::ref_model::io_checked != 0, "no I/O request was checked");

    $display("cycles %0d, requests %0d, retries %0d, ops %0d, reads checked %0d, atomics checked %0d",
             cycle, total.requests, total.retries, total.ops_done, total.reads_checked, total.atomics_checked);
    $display("evicts %0d, writebacks %0d, snoops %0d (to non-holders %0d), forwards %0d", total.evicts,
             total.writebacks, total.snoops, total.snoops_to_nonholder, total.forwards_sent);
    $display("flits: REQ %0d, SNP %0d, RSP in %0d out %0d, DAT in %0d out %0d; memory reads %0d writes %0d",
             req_flits_in, snp_flits_out, rsp_flits_in, rsp_flits_out, dat_flits_in, dat_flits_out, mem_reads,
             mem_writes);
    $display("latencies: memory %0d, snoop answer %0d, grant answer %0d, credit %0d, delivery %0d",
             memory_latency_max, snoop_answer_max, grant_answer_max, credit_delay_max, delivery_max);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "test %s failed", test_name);
    $finish;
  endtask

endmodule
