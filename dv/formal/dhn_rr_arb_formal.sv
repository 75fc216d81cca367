// dhn_rr_arb with free requests and advances
module dhn_rr_arb_formal #(
    parameter int unsigned N = 5,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic         clk_i,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  // Reset in the first cycle only
  logic rst_nq = 1'b0;
  always_ff @(posedge clk_i) rst_nq <= 1'b1;

  logic [N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;
  logic valid;

  dhn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_nq),
      .req_i    (req_i),
      .advance_i(advance_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (valid)
  );

  dhn_rr_arb_check #(
      .N(N)
  ) u_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_nq),
      .req_i    (req_i),
      .advance_i(advance_i),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (valid)
  );

endmodule
