// One-hot grant and bounded wait of one dhn_rr_arb
//
// A requester that keeps asserting its request is passed over by fewer than
// N advances before it is granted.
module dhn_rr_arb_check #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [   N-1:0] req_i,
    input logic            advance_i,
    input logic [   N-1:0] gnt_o,
    input logic [IdxW-1:0] gnt_idx_o,
    input logic            valid_o
);

  localparam int unsigned WaitW = $clog2(N + 1);

  logic [N-1:0][WaitW-1:0] passed_q;

  // Advances that went to another requester while this one waited
  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[i] <= '0;
      end else if (!req_i[i] || (advance_i && gnt_o[i])) begin
        passed_q[i] <= '0;
      end else if (advance_i && valid_o && passed_q[i] != WaitW'(N)) begin
        passed_q[i] <= passed_q[i] + 1'b1;
      end
    end

    // verilog_format: off
    a_bounded_wait: assert property (@(posedge clk_i) !rst_ni || 32'(passed_q[i]) < N);
    // verilog_format: on
  end

  // verilog_format: off
  a_onehot: assert property (@(posedge clk_i) !rst_ni || (gnt_o & (gnt_o - 1'b1)) == '0);
  a_grant_to_requester: assert property (@(posedge clk_i) !rst_ni || (gnt_o & ~req_i) == '0);
  a_grant_when_request: assert property (@(posedge clk_i) !rst_ni || (gnt_o != '0) == (req_i != '0));
  a_valid: assert property (@(posedge clk_i) !rst_ni || valid_o == (req_i != '0));
  a_index: assert property (@(posedge clk_i) !rst_ni || !valid_o || gnt_o[gnt_idx_o]);
  // verilog_format: on

endmodule
