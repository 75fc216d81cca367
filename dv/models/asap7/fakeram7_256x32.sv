// Model of the ASAP7 macro fakeram7_256x32
module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  dhn_fakeram_model #(
      .Words(256),
      .Bits (32)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule
