// Model of the ASAP7 macro fakeram7_128x64
module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input  logic [ 6:0] addr_in,
    input  logic        we_in,
    input  logic [63:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  dhn_fakeram_model #(
      .Words(128),
      .Bits (64)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule
