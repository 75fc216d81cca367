// Behaviour shared by our models of the ASAP7 fakeregfile macros
module dhn_fakeregfile_model #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Bits  = 64,
    localparam int unsigned AddrW = $clog2(Words)
) (
    output logic [ Bits-1:0] rdata_out,
    input  logic [AddrW-1:0] raddr_in,
    input  logic             ren_in,
    input  logic             rclk,
    input  logic [ Bits-1:0] wdata_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic             wen_in,
    input  logic [ Bits-1:0] wmask_in,
    input  logic             wclk
);

  // Plain always blocks, because randomize_contents() writes the array too
  logic [Bits-1:0] memory_q[Words];

  // Reading and writing one word in the same edge returns the old word
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_q[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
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
