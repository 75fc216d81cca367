// Reset synchronizer: asynchronous assertion, release after two clock edges.
module dhn_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_en_i,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // The scan bypass sits after the flops, so that the tester drives every
  // reset in the slice from rst_ni. Functional timing holds test_en_i low.
  assign rst_no = test_en_i ? rst_ni : sync_q[1];

endmodule
