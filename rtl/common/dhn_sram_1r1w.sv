// Two-port RAM with one read and one masked write port, simulation and generic
// synthesis model.
//
// Each mask bit enables Width/MaskW adjacent data bits. Read data appears in
// the cycle after a read and holds until the next one. A read and a write of
// the same word in one cycle return the old data. Contents are not reset.
module dhn_sram_1r1w #(
    parameter  int unsigned Width = 256,
    parameter  int unsigned Depth = 64,
    parameter  int unsigned MaskW = Width / 8,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [MaskW-1:0] wmask_i,
    input  logic [Width-1:0] wdata_i
);

  localparam int unsigned LaneW = Width / MaskW;

  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= memory_q[raddr_i];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < MaskW; lane++) begin
      if (we_i && wmask_i[lane]) begin
        memory_q[waddr_i][lane*LaneW+:LaneW] <= wdata_i[lane*LaneW+:LaneW];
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

  initial begin
    assert (Width % MaskW == 0)
    else $fatal(1, "Width must be a multiple of MaskW");
  end

  a_read_known: assert property (re_i |-> !$isunknown(raddr_i) && 32'(raddr_i) < Depth);
  a_write_known: assert property (we_i
    |-> !$isunknown({waddr_i, wmask_i}) && 32'(waddr_i) < Depth);
  // verilog_format: on
`endif

endmodule
