// A region count reaching zero in the cycle of a widening allocation
module dhn_cover_region #(
    parameter int unsigned NumRegions = 64,
    localparam int unsigned IndexW = dhn_pkg::RegionIdxW,
    localparam int unsigned CountW = dhn_pkg::RegionCountW
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                    [NumRegions-1:0] valid_q,
    input logic                    [    CountW-1:0] count_q     [NumRegions],
    input logic                                     inc_valid_i,
    input dhn_pkg::region_choice_t                  inc_choice_i,
    input logic                    [    IndexW-1:0] inc_index_o,
    input logic                                     dec_valid_i [         2],
    input logic                    [    IndexW-1:0] dec_index_i [         2]
);

  logic widening;
  logic reaches_zero;

  assign widening = inc_valid_i && inc_choice_i.kind == dhn_pkg::RegWiden && valid_q[inc_index_o];

  always_comb begin
    reaches_zero = 1'b0;
    for (int unsigned port = 0; port < 2; port++) begin
      if (dec_valid_i[port]) begin
        reaches_zero |= 32'(count_q[dec_index_i[port]]) == 32'(dec_valid_i[0] && dec_index_i[0] == dec_index_i[port])
            + 32'(dec_valid_i[1] && dec_index_i[1] == dec_index_i[port]);
      end
    end
  end

  // verilog_format: off
  c_zero_with_widen: cover property (@(posedge clk_i) rst_ni && widening && reaches_zero);
  // verilog_format: on

endmodule
