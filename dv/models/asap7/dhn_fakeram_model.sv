// Behaviour shared by our models of the ASAP7 single-port fakeram macros
module dhn_fakeram_model #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Bits  = 64,
    localparam int unsigned AddrW = $clog2(Words)
) (
    output logic [ Bits-1:0] rd_out,
    input  logic [AddrW-1:0] addr_in,
    input  logic             we_in,
    input  logic [ Bits-1:0] wd_in,
    input  logic             clk,
    input  logic             ce_in
);

  // Plain always blocks, because randomize_contents() writes the array too
  logic [Bits-1:0] memory_q[Words];

  // A write also reads the old word, and the output holds while ce_in is low
  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= memory_q[addr_in];
      if (we_in) begin
        memory_q[addr_in] <= wd_in;
      end
    end
  end

  function automatic void randomize_contents();
    logic [Bits-1:0] value;
    for (int unsigned row = 0; row < Words; row++) begin
      for (int unsigned word = 0; word < Bits; word += 32) begin
        value = (value << 32) | Bits'($urandom());
      end
      memory_q[row] = value;
    end
  endfunction

endmodule
