// Round-robin arbiter against a cyclic search model, with a waiting bound
module arb_checker #(
    parameter int unsigned N = 4,
    parameter int unsigned Cycles = 20000
) (
    input logic clk
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  logic rst_n = 1'b0;
  logic [N-1:0] req = '0;
  logic advance = 1'b0;
  logic [N-1:0] gnt;
  logic [IdxW-1:0] gnt_idx;
  logic valid;

  dhn_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .advance_i(advance),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (valid)
  );

  // The formal proof's properties, on the same arbiter
  dhn_rr_arb_check #(
      .N(N)
  ) u_formal_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .advance_i(advance),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (valid)
  );

  int unsigned pointer = 0;
  int unsigned waited[N];
  int unsigned worst_wait = 0;
  int unsigned grants[N];
  int unsigned passed = 0;
  int unsigned failed = 0;
  bit done = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL N=%0d t=%0t %s", N, $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  // First requester at or after the pointer, cyclically
  function automatic int model_winner(logic [N-1:0] requests);
    for (int unsigned k = 0; k < N; k++) begin
      if (requests[(pointer+k)%N]) return int'((pointer + k) % N);
    end
    return -1;
  endfunction

  initial begin
    int winner;
    int unsigned hold_pct;
    for (int unsigned i = 0; i < N; i++) begin
      waited[i] = 0;
      grants[i] = 0;
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      // Sparse, dense and saturated request phases
      hold_pct = (cycle / 1000) % 3 == 0 ? 30 : ((cycle / 1000) % 3 == 1 ? 70 : 100);
      for (int unsigned i = 0; i < N; i++) begin
        // A requester keeps asserting until served, then may drop
        if (!req[i] || $urandom_range(99) >= hold_pct) req[i] = $urandom_range(99) < hold_pct;
      end
      advance = $urandom_range(3) != 0 && req != '0;
      #1;

      winner = model_winner(req);
      check(valid == (winner >= 0), $sformatf("valid %b req %b", valid, req));
      if (winner >= 0) begin
        check(gnt == N'(1) << winner && 32'(gnt_idx) == winner, $sformatf(
              "req %b pointer %0d: gnt %b idx %0d want %0d", req, pointer, gnt, gnt_idx, winner));
      end else begin
        check(gnt == '0, $sformatf("gnt %b without requests", gnt));
      end

      // Reset in mid-traffic now and then
      if (cycle % 7919 == 7918) begin
        rst_n   = 1'b0;
        advance = 1'b0;
        #1;
        rst_n   = 1'b1;
        pointer = 0;
        for (int unsigned i = 0; i < N; i++) waited[i] = 0;
        continue;
      end

      @(posedge clk);
      if (advance && winner >= 0) begin
        grants[winner]++;
        for (int unsigned i = 0; i < N; i++) begin
          if (i == winner || !req[i]) begin
            waited[i] = 0;
          end else begin
            waited[i]++;
            if (waited[i] > worst_wait) worst_wait = waited[i];
          end
        end
        pointer = (winner + 1) % N;
      end
      // A requester that drops its request restarts its wait
      for (int unsigned i = 0; i < N; i++) if (!req[i]) waited[i] = 0;
    end
    check(worst_wait <= N - 1, $sformatf("a requester waited %0d advances", worst_wait));
    for (int unsigned i = 0; i < N; i++) check(grants[i] > 0, $sformatf("%0d never granted", i));
    $display("N=%0d: worst wait %0d advances, %0d passed, %0d failed", N, worst_wait, passed,
             failed);
    done = 1;
  end

endmodule

module tb_dhn_rr_arb;

  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  arb_checker #(.N(1)) u_n1 (.clk(clk));
  arb_checker #(.N(2)) u_n2 (.clk(clk));
  arb_checker #(.N(3)) u_n3 (.clk(clk));
  arb_checker #(.N(5)) u_n5 (.clk(clk));
  arb_checker #(.N(16)) u_n16 (.clk(clk));
  arb_checker #(.N(64)) u_n64 (.clk(clk));

  initial begin
    wait (u_n1.done && u_n2.done && u_n3.done && u_n5.done && u_n16.done && u_n64.done);
    $display("%0d passed, %0d failed",
             u_n1.passed + u_n2.passed + u_n3.passed + u_n5.passed + u_n16.passed + u_n64.passed,
             u_n1.failed + u_n2.failed + u_n3.failed + u_n5.failed + u_n16.failed + u_n64.failed);
    $finish;
  end

endmodule
