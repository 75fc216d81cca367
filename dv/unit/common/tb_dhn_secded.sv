// SECDED encoder and decoder against a positional Hamming model
module secded_checker #(
    parameter int unsigned DataW = 8,
    parameter int unsigned Words = 0,
    parameter int unsigned RandomTrials = 0
) ();

  // Model of the code, written from the textbook layout rather than the RTL
  function automatic int unsigned hamming_bits(int unsigned data_w);
    int unsigned p = 1;
    while ((1 << p) < data_w + p + 1) p++;
    return p;
  endfunction

  localparam int unsigned HammingW = hamming_bits(DataW);
  localparam int unsigned CheckW = HammingW + 1;
  localparam int unsigned CodeW = DataW + CheckW;

  typedef logic [DataW-1:0] data_t;
  typedef logic [CodeW-1:0] code_t;

  // Codeword bit to Hamming position (0 is the overall parity bit)
  int unsigned position_of[CodeW];

  function automatic void build_positions();
    int unsigned next = 1;
    int unsigned index = 0;
    while (index < DataW) begin
      if ((next & (next - 1)) != 0) begin
        position_of[index] = next;
        index++;
      end
      next++;
    end
    for (int unsigned j = 0; j < HammingW; j++) position_of[DataW+j] = 1 << j;
    position_of[CodeW-1] = 0;
  endfunction

  function automatic code_t model_encode(data_t data);
    code_t code = '0;
    logic  parity;
    code[DataW-1:0] = data;
    for (int unsigned j = 0; j < HammingW; j++) begin
      parity = 1'b0;
      for (int unsigned i = 0; i < DataW; i++) begin
        if (((position_of[i] >> j) & 1) != 0) parity ^= data[i];
      end
      code[DataW+j] = parity;
    end
    code[CodeW-1] = ^code[CodeW-2:0];
    return code;
  endfunction

  // Device under test
  data_t data_in;
  code_t code_out;
  code_t code_in;
  data_t data_out;
  logic [CheckW-1:0] syndrome;
  logic single_err;
  logic double_err;

  dhn_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i(data_in),
      .code_o(code_out)
  );

  dhn_secded_dec #(
      .DataW(DataW)
  ) u_dec (
      .code_i      (code_in),
      .data_o      (data_out),
      .syndrome_o  (syndrome),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;
  bit done = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL DataW=%0d %s", DataW, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  // One clean word, then the given flips
  task automatic try_word(data_t data, int first, int second);
    code_t expected;
    code_t corrupted;
    logic [CheckW-1:0] expected_syndrome;
    data_in = data;
    #1;
    expected = model_encode(data);
    check(code_out == expected, $sformatf("encode %h: got %h want %h", data, code_out, expected));
    corrupted = expected;
    if (first >= 0) corrupted[first] ^= 1'b1;
    if (second >= 0) corrupted[second] ^= 1'b1;
    code_in = corrupted;
    #1;
    if (first < 0) begin
      check(!single_err && !double_err && syndrome == '0 && data_out == data, $sformatf(
            "clean %h: se=%b de=%b syn=%h data=%h", data, single_err, double_err, syndrome, data_out
            ));
    end else if (second < 0) begin
      expected_syndrome = {1'b1, HammingW'(position_of[first])};
      check(single_err && !double_err && data_out == data && syndrome == expected_syndrome,
            $sformatf(
            "single %h bit %0d: se=%b de=%b syn=%h data=%h",
            data,
            first,
            single_err,
            double_err,
            syndrome,
            data_out
            ));
    end else begin
      check(!single_err && double_err, $sformatf(
            "double %h bits %0d,%0d: se=%b de=%b", data, first, second, single_err, double_err));
    end
  endtask

  function automatic data_t random_data();
    data_t data;
    for (int unsigned i = 0; i < DataW; i += 32) data = (data << 32) | DataW'($urandom());
    return data;
  endfunction

  initial begin
    data_t data;
    int first;
    int second;
    build_positions();

    // Every single and double error on each word
    for (int unsigned w = 0; w < Words; w++) begin
      if (DataW <= 12) data = data_t'(w);
      else if (w == 0) data = '0;
      else if (w == 1) data = '1;
      else data = random_data();
      try_word(data, -1, -1);
      for (int a = 0; a < CodeW; a++) begin
        try_word(data, a, -1);
        for (int b = a + 1; b < CodeW; b++) try_word(data, a, b);
      end
    end

    // Three flips are beyond the code, but the two flags never fire together
    for (int unsigned t = 0; t < RandomTrials / 4; t++) begin
      data = random_data();
      code_in = model_encode(data);
      for (int unsigned k = 0; k < 3; k++) code_in[$urandom_range(CodeW-1)] ^= 1'b1;
      #1;
      check(!(single_err && double_err), $sformatf("both flags on %h", code_in));
    end

    // Random words with random errors
    for (int unsigned t = 0; t < RandomTrials; t++) begin
      data   = random_data();
      first  = int'($urandom_range(CodeW - 1));
      second = int'($urandom_range(CodeW - 2));
      if (second >= first) second++;
      case ($urandom_range(
          2
      ))
        0: try_word(data, -1, -1);
        1: try_word(data, first, -1);
        default: try_word(data, first, second);
      endcase
    end

    $display("DataW=%0d: %0d passed, %0d failed", DataW, passed, failed);
    done = 1;
  end

endmodule

module tb_dhn_secded;

  secded_checker #(
      .DataW(8),
      .Words(256)
  ) u_w8 ();
  secded_checker #(
      .DataW(11),
      .Words(2048)
  ) u_w11 ();
  secded_checker #(
      .DataW(26),
      .Words(64)
  ) u_w26 ();
  secded_checker #(
      .DataW(55),
      .Words(4),
      .RandomTrials(30000)
  ) u_w55 ();
  secded_checker #(
      .DataW(69),
      .Words(4),
      .RandomTrials(30000)
  ) u_w69 ();
  secded_checker #(
      .DataW(112),
      .Words(2),
      .RandomTrials(30000)
  ) u_w112 ();

  initial begin
    wait (u_w8.done && u_w11.done && u_w26.done && u_w55.done && u_w69.done && u_w112.done);
    $display(
        "%0d passed, %0d failed",
        u_w8.passed + u_w11.passed + u_w26.passed + u_w55.passed + u_w69.passed + u_w112.passed,
        u_w8.failed + u_w11.failed + u_w26.failed + u_w55.failed + u_w69.failed + u_w112.failed);
    $finish;
  end

endmodule
