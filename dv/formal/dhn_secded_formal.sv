// dhn_secded_enc into dhn_secded_dec with up to two bits flipped in between
module dhn_secded_formal #(
    parameter bit Wide = 1'b0,
    parameter bit Pointer = 1'b0,
    localparam int unsigned DataW = Wide ? dhn_pkg::dir_payload_w(
        Pointer ? dhn_pkg::DhnPtrCfg : dhn_pkg::DhnFullCfg
    ) : dhn_pkg::narrow_payload_w(
        dhn_pkg::DhnFullCfg
    ),
    localparam int unsigned CheckW = dhn_pkg::secded_check_w(DataW),
    localparam int unsigned CodeW = DataW + CheckW,
    localparam int unsigned PosW = $clog2(CodeW)
) (
    input logic             clk_i,
    input logic [DataW-1:0] data_i,
    input logic             flip_valid_i[2],
    input logic [ PosW-1:0] flip_pos_i  [2]
);

  logic [CodeW-1:0] code;
  logic [CodeW-1:0] flips;
  logic [DataW-1:0] data;
  logic [CheckW-1:0] syndrome;
  logic single_err;
  logic double_err;

  dhn_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  // Positions past the codeword flip nothing
  always_comb begin
    flips = '0;
    for (int unsigned k = 0; k < 2; k++) begin
      if (flip_valid_i[k] && 32'(flip_pos_i[k]) < CodeW) flips[flip_pos_i[k]] ^= 1'b1;
    end
  end

  dhn_secded_dec #(
      .DataW(DataW)
  ) u_dec (
      .code_i      (code ^ flips),
      .data_o      (data),
      .syndrome_o  (syndrome),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  dhn_secded_check #(
      .DataW(DataW)
  ) u_check (
      .clk_i       (clk_i),
      .data_i      (data_i),
      .flips_i     (flips),
      .data_o      (data),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

endmodule
