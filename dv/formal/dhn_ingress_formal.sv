// dhn_ingress with three agents and a two-slot request queue
module dhn_ingress_formal #(
    parameter  int unsigned Agents  = 3,
    parameter  int unsigned Depth   = 2,
    parameter  int unsigned MaxOwed = 4,
    localparam int unsigned AgentW  = dhn_pkg::clog2_min1(Agents),
    localparam int unsigned OwedW   = 4
) (
    input logic              clk_i,
    input logic              req_valid_i,
    input logic [AgentW-1:0] req_src_i,
    input logic              req_allow_retry_i,
    input logic              rsp_ready_i,
    input logic              alloc_ready_i
);

  function automatic dhn_pkg::dhn_cfg_t small_cfg();
    dhn_pkg::dhn_cfg_t cfg;
    cfg = dhn_pkg::DhnPtrCfg;
    cfg.NumAgents = Agents;
    cfg.ReqQueueDepth = Depth;
    return cfg;
  endfunction

  localparam dhn_pkg::dhn_cfg_t Cfg = small_cfg();

  // Reset in the first cycle only
  logic rst_nq = 1'b0;
  always_ff @(posedge clk_i) rst_nq <= 1'b1;

  dhn_pkg::req_flit_t req_flit;
  logic req_ready;
  logic rsp_valid;
  dhn_pkg::rsp_flit_t rsp_flit;
  logic alloc_valid;
  dhn_pkg::req_flit_t alloc_flit;

  always_comb begin
    req_flit = '0;
    req_flit.src = dhn_pkg::AgentIdW'(req_src_i);
    req_flit.op = dhn_pkg::ReqReadShared;
    req_flit.allow_retry = req_allow_retry_i;
  end

  dhn_ingress #(
      .CFG(Cfg)
  ) u_ingress (
      .clk_i        (clk_i),
      .rst_ni       (rst_nq),
      .req_valid_i  (req_valid_i),
      .req_flit_i   (req_flit),
      .req_ready_o  (req_ready),
      .rsp_valid_o  (rsp_valid),
      .rsp_flit_o   (rsp_flit),
      .rsp_ready_i  (rsp_ready_i),
      .alloc_valid_o(alloc_valid),
      .alloc_flit_o (alloc_flit),
      .alloc_ready_i(alloc_ready_i)
  );

  dhn_ingress_check #(
      .Agents(Agents),
      .OwedW (OwedW)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_nq),
      .rsp_valid_o(rsp_valid),
      .rsp_flit_o (rsp_flit),
      .rsp_ready_i(rsp_ready_i)
  );

  // Grants each agent holds, and the REQ flit held while it waits
  logic [Agents-1:0][OwedW-1:0] credits_q;
  logic req_stall_q;
  logic [AgentW-1:0] req_src_q;
  logic req_allow_retry_q;

  for (genvar agent = 0; agent < Agents; agent++) begin : g_agent
    logic granted;
    logic resent;
    assign granted = rsp_valid && rsp_ready_i && rsp_flit.op == dhn_pkg::RspPCrdGrant
        && 32'(rsp_flit.node) == agent;
    assign resent = req_valid_i && req_ready && !req_allow_retry_i && 32'(req_src_i) == agent;

    always_ff @(posedge clk_i or negedge rst_nq) begin
      if (!rst_nq) begin
        credits_q[agent] <= '0;
      end else begin
        credits_q[agent] <= credits_q[agent] + OwedW'(granted) - OwedW'(resent);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_nq) begin
    if (!rst_nq) begin
      req_stall_q       <= 1'b0;
      req_src_q         <= '0;
      req_allow_retry_q <= 1'b0;
    end else begin
      req_stall_q       <= req_valid_i && !req_ready;
      req_src_q         <= req_src_i;
      req_allow_retry_q <= req_allow_retry_i;
    end
  end

  // Agents resend with allow_retry = 0 only on a grant they hold, and keep at
  // most MaxOwed RetryAcks unanswered before sending more first tries. The
  // payload is tied off, since admission looks only at the source and
  // allow_retry.
  // verilog_format: off
  m_src: assume property (@(posedge clk_i) !req_valid_i || 32'(req_src_i) < Agents);
  m_resend_credited: assume property (@(posedge clk_i)
    !req_valid_i || req_allow_retry_i || credits_q[req_src_i] != '0);
  m_owed_bounded: assume property (@(posedge clk_i)
    !req_valid_i || !req_allow_retry_i || 32'(u_check.owed_q[req_src_i]) < MaxOwed);
  m_req_held: assume property (@(posedge clk_i)
    !req_stall_q || (req_valid_i && req_src_i == req_src_q && req_allow_retry_i == req_allow_retry_q));
  // verilog_format: on

endmodule
