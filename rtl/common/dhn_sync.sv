// Two-flop synchronizer for slow level inputs, generic model.
//
// Every bit is synchronized on its own, so a vector is only coherent when its
// bits change one at a time or the receiver waits for them to settle.
module dhn_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Width-1:0] first_q;
  logic [Width-1:0] second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= ResetValue;
      second_q <= ResetValue;
    end else begin
      first_q  <= d_i;
      second_q <= first_q;
    end
  end

  assign q_o = second_q;

endmodule
