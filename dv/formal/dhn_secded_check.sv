// SECDED outcome for a clean word, one flipped bit and two flipped bits
module dhn_secded_check #(
    parameter  int unsigned DataW  = 64,
    localparam int unsigned CheckW = dhn_pkg::secded_check_w(DataW),
    localparam int unsigned CodeW  = DataW + CheckW
) (
    input logic             clk_i,
    input logic [DataW-1:0] data_i,
    input logic [CodeW-1:0] flips_i,
    input logic [DataW-1:0] data_o,
    input logic             single_err_o,
    input logic             double_err_o
);

  logic [1:0] weight;
  logic clean;
  logic single;
  logic double;

  always_comb begin
    weight = '0;
    for (int unsigned bit_idx = 0; bit_idx < CodeW; bit_idx++) begin
      if (flips_i[bit_idx] && weight != 2'd3) weight += 2'd1;
    end
  end

  assign clean  = weight == 2'd0;
  assign single = weight == 2'd1;
  assign double = weight == 2'd2;

  // verilog_format: off
  a_clean: assert property (@(posedge clk_i)
    !clean || (data_o == data_i && !single_err_o && !double_err_o));
  a_single_corrected: assert property (@(posedge clk_i)
    !single || (data_o == data_i && single_err_o && !double_err_o));
  a_double_flagged: assert property (@(posedge clk_i) !double || (double_err_o && !single_err_o));
  // verilog_format: on

endmodule
