// Send side of one credit-based link channel.
//
// We count the credits returned by the receiver and accept a flit only while
// one is held. The flit and its valid are registered, so the link is driven
// straight from flops.
module dhn_link_tx #(
    parameter type T = logic,
    parameter int unsigned MaxCredits = 16,
    localparam int unsigned CountW = $clog2(MaxCredits + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic link_crd_i,
    input  logic send_valid_i,
    input  T     send_data_i,
    output logic send_ready_o,
    output logic link_valid_o,
    output T     link_flit_o
);

  logic [CountW-1:0] credits_q;
  logic send_fire;
  logic valid_q;
  T flit_q;

  assign send_ready_o = credits_q != '0;
  assign send_fire = send_valid_i && send_ready_o;

  // Credit count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else if (link_crd_i && !send_fire) begin
      credits_q <= credits_q + 1'b1;
    end else if (send_fire && !link_crd_i) begin
      credits_q <= credits_q - 1'b1;
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= send_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_fire) begin
      flit_q <= send_data_i;
    end
  end

  assign link_valid_o = valid_q;
  assign link_flit_o  = flit_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_credit_bound: assert property (32'(credits_q) <= MaxCredits);
  a_no_credit_overflow: assert property (link_crd_i && !send_fire
    |-> 32'(credits_q) < MaxCredits);
  // verilog_format: on
`endif

endmodule
