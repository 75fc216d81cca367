// Extended Hamming SECDED encoder, systematic.
//
// Data bit i sits at the i-th Hamming position that is not a power of two.
// Check bit j covers the positions with bit j set, and the top check bit
// makes the parity of the whole codeword even. We fold the overall parity
// straight onto the data bits (a data bit enters it when its position has an
// even number of ones), so every check bit is one XOR tree over the data.
module dhn_secded_enc #(
    parameter  int unsigned DataW  = 64,
    localparam int unsigned CheckW = dhn_pkg::secded_check_w(DataW),
    localparam int unsigned CodeW  = DataW + CheckW
) (
    input  logic [DataW-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  localparam int unsigned HammingW = CheckW - 1;

  // Hamming position of data bit index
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

  function automatic logic [DataW-1:0] check_mask(int unsigned check);
    logic [DataW-1:0] mask;
    int unsigned position;
    for (int unsigned i = 0; i < DataW; i++) begin
      position = data_position(i);
      mask[i]  = ((position >> check) & 1) != 0;
    end
    return mask;
  endfunction

  function automatic logic [DataW-1:0] overall_mask();
    logic [DataW-1:0] mask;
    for (int unsigned i = 0; i < DataW; i++) begin
      mask[i] = ~^data_position(i);
    end
    return mask;
  endfunction

  logic [CheckW-1:0] check;

  for (genvar j = 0; j < HammingW; j++) begin : g_check
    localparam logic [DataW-1:0] Mask = check_mask(j);
    assign check[j] = ^(data_i & Mask);
  end

  localparam logic [DataW-1:0] OverallMask = overall_mask();
  assign check[HammingW] = ^(data_i & OverallMask);

  assign code_o = {check, data_i};

endmodule
