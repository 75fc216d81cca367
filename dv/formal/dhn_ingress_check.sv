// Credit grants of dhn_ingress as seen on RSP: every PCrdGrant answers a
// RetryAck of its agent, and an agent that is owed a grant sees fewer than
// Agents grants go to others before its own
module dhn_ingress_check #(
    parameter  int unsigned Agents = 3,
    parameter  int unsigned OwedW  = 4,
    localparam int unsigned WaitW  = $clog2(Agents + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               rsp_valid_o,
    input dhn_pkg::rsp_flit_t rsp_flit_o,
    input logic               rsp_ready_i
);

  logic retry_fire;
  logic grant_fire;
  logic [Agents-1:0][OwedW-1:0] owed_q;
  logic [Agents-1:0][WaitW-1:0] passed_q;

  assign retry_fire = rsp_valid_o && rsp_ready_i && rsp_flit_o.op == dhn_pkg::RspRetryAck;
  assign grant_fire = rsp_valid_o && rsp_ready_i && rsp_flit_o.op == dhn_pkg::RspPCrdGrant;

  for (genvar agent = 0; agent < Agents; agent++) begin : g_agent
    logic retried;
    logic granted;
    assign retried = retry_fire && 32'(rsp_flit_o.node) == agent;
    assign granted = grant_fire && 32'(rsp_flit_o.node) == agent;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q[agent]   <= '0;
        passed_q[agent] <= '0;
      end else begin
        owed_q[agent] <= owed_q[agent] + OwedW'(retried) - OwedW'(granted);
        if (granted || owed_q[agent] == '0) begin
          passed_q[agent] <= '0;
        end else if (grant_fire && passed_q[agent] != WaitW'(Agents)) begin
          passed_q[agent] <= passed_q[agent] + 1'b1;
        end
      end
    end

    // verilog_format: off
    a_grant_owed: assert property (@(posedge clk_i) !rst_ni || !granted || owed_q[agent] != '0);
    a_bounded_wait: assert property (@(posedge clk_i) !rst_ni || 32'(passed_q[agent]) < Agents);
    c_passed_over: cover property (@(posedge clk_i) rst_ni && 32'(passed_q[agent]) == Agents - 1);
    // verilog_format: on
  end

  // verilog_format: off
  a_known_agent: assert property (@(posedge clk_i)
    !rst_ni || !(retry_fire || grant_fire) || 32'(rsp_flit_o.node) < Agents);
  // verilog_format: on

endmodule
