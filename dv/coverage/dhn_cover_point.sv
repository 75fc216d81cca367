// One cover point, named by its instance
module dhn_cover_point (
    input logic clk_i,
    input logic rst_ni,
    input logic hit_i
);

  // verilog_format: off
  c_hit: cover property (@(posedge clk_i) rst_ni && hit_i);
  // verilog_format: on

endmodule
