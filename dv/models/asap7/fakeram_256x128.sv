// Model of the ASAP7 macro fakeram_256x128
module fakeram_256x128 (
    output logic [127:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [127:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  dhn_fakeram_model #(
      .Words(256),
      .Bits (128)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule
