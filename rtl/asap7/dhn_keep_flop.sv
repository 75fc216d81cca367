// Flops for ASAP7, one platform flop cell a bit, which synthesis never merges
module dhn_keep_flop #(
    parameter int unsigned Width = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  // The cell has only an inverted output, so it stores the complement of d_i.
  // Reset goes to SETN, which sets the stored bit and so drives q_o low.
  for (genvar index = 0; index < Width; index++) begin : g_bit
    DFFASRHQNx1_ASAP7_75t_R u_flop (
        .QN    (q_o[index]),
        .D     (!d_i[index]),
        .RESETN(1'b1),
        .SETN  (rst_ni),
        .CLK   (clk_i)
    );
  end

endmodule
