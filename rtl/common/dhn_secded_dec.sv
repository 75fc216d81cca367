// Extended Hamming SECDED decoder for the code of dhn_secded_enc.
//
// The syndrome is the recomputed Hamming checks against the stored ones, and
// its top bit is the parity of the whole codeword. Odd parity with a syndrome
// that names a codeword position (or zero, for the overall parity bit) is a
// single error and is corrected. Even parity with a non-zero syndrome, or a
// syndrome that names no position, is uncorrectable. Every data bit compares
// the syndrome against its own constant position, so the depth is one XOR tree,
// one small decoder and one XOR.
module dhn_secded_dec #(
    parameter  int unsigned DataW  = 64,
    localparam int unsigned CheckW = dhn_pkg::secded_check_w(DataW),
    localparam int unsigned CodeW  = DataW + CheckW
) (
    input  logic [ CodeW-1:0] code_i,
    output logic [ DataW-1:0] data_o,
    output logic [CheckW-1:0] syndrome_o,
    output logic              single_err_o,
    output logic              double_err_o
);

  localparam int unsigned HammingW = CheckW - 1;
  localparam int unsigned LastPosition = DataW + HammingW;

  function automatic int unsigned data_position(int unsigned index);
    int unsigned position;
    int unsigned found;
    position = 2;
    found = 0;
    do begin
      position++;
      if ((position & (position - 1)) != 0) found++;
    end while (found <= index);
    return position;
  endfunction

  // Recomputed checks
  logic [DataW-1:0] data_raw;
  logic [CodeW-1:0] code_recomputed;
  logic [HammingW-1:0] hamming_syndrome;
  logic parity_error;

  assign data_raw = code_i[DataW-1:0];

  dhn_secded_enc #(
      .DataW(DataW)
  ) u_recompute (
      .data_i(data_raw),
      .code_o(code_recomputed)
  );

  // The recomputed data and overall bits are not needed here
  logic unused_recomputed;
  assign unused_recomputed = ^{code_recomputed[CodeW-1], code_recomputed[DataW-1:0]};

  assign hamming_syndrome = code_i[DataW+:HammingW] ^ code_recomputed[DataW+:HammingW];
  assign parity_error = ^code_i;
  assign syndrome_o = {parity_error, hamming_syndrome};

  // Classification
  logic syndrome_zero;
  logic syndrome_in_range;

  assign syndrome_zero = hamming_syndrome == '0;
  assign syndrome_in_range = 32'(hamming_syndrome) <= LastPosition;

  assign single_err_o = parity_error && syndrome_in_range;
  assign double_err_o = (!parity_error && !syndrome_zero) || (parity_error && !syndrome_in_range);

  // Correction
  for (genvar i = 0; i < DataW; i++) begin : g_correct
    localparam int unsigned Position = data_position(i);
    assign data_o[i] = data_raw[i] ^ (parity_error && 32'(hamming_syndrome) == Position);
  end

endmodule
