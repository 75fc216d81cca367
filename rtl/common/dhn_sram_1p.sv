// Single-port RAM, simulation and generic synthesis model.
//
// Read data appears in the cycle after a read and holds through idle cycles.
// A write also loads rdata_o with the old contents of the written word,
// because the ASAP7 macros behave that way. Contents are not reset.
module dhn_sram_1p #(
    parameter  int unsigned Width = 64,
    parameter  int unsigned Depth = 1024,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      rdata_o <= memory_q[addr_i];
      if (we_i) begin
        memory_q[addr_i] <= wdata_i;
      end
    end
  end

`ifndef SYNTHESIS
  // Random contents for tests that start from an unknown array
  function automatic void randomize_contents();
    logic [Width-1:0] value;
    for (int unsigned row = 0; row < Depth; row++) begin
      for (int unsigned word = 0; word < Width; word += 32) begin
        value = (value << 32) | Width'($urandom());
      end
      memory_q[row] = value;
    end
  endfunction

  // verilog_format: off
  default clocking @(posedge clk_i); endclocking

  a_addr_known: assert property (req_i |-> !$isunknown({we_i, addr_i}));
  a_addr_range: assert property (req_i |-> 32'(addr_i) < Depth);
  // verilog_format: on
`endif

endmodule
