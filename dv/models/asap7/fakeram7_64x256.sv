// Model of the ASAP7 macro fakeram7_64x256
module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input  logic [  5:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);

  dhn_fakeram_model #(
      .Words(64),
      .Bits (256)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule
