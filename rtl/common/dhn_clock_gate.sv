// Latch-based clock gate, simulation and generic synthesis model.
//
// The enable is captured by a latch that is open while the clock is low, so
// clk_o never glitches. test_en_i forces the clock on for scan.
module dhn_clock_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

  logic enable_latched;

  // The one intended latch of the design
  always_latch begin
    if (!clk_i) begin
      enable_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_latched;

endmodule
