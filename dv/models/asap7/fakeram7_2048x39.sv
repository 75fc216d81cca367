// Model of the ASAP7 macro fakeram7_2048x39
module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  dhn_fakeram_model #(
      .Words(2048),
      .Bits (39)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule
