// Clock gate, reset synchronizer and kept flops against edge-by-edge models
module tb_dhn_clock_reset;

  logic clk;
  logic enable = 1'b0;
  logic test_enable = 1'b0;
  logic gated_clk;
  logic rst_n = 1'b0;
  logic reset_test_enable = 1'b0;
  logic rst_sync_n;

  dhn_clock_gate u_gate (
      .clk_i    (clk),
      .en_i     (enable),
      .test_en_i(test_enable),
      .clk_o    (gated_clk)
  );

  dhn_reset_sync u_sync (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .test_en_i(reset_test_enable),
      .rst_no   (rst_sync_n)
  );

  logic [3:0] keep_d = '0;
  logic [3:0] keep_q;

  dhn_keep_flop #(
      .Width(4)
  ) u_keep (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (keep_d),
      .q_o   (keep_q)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL t=%0t %s", $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Gate: the enable seen at a rising edge holds until the next falling edge
  bit gate_open;
  int unsigned gated_edges = 0;
  int unsigned expected_edges = 0;

  always @(posedge clk) begin
    gate_open = enable || test_enable;
    if (gate_open) expected_edges++;
    #1;
    check(gated_clk == gate_open, $sformatf("gated clock %b, gate %b", gated_clk, gate_open));
  end

  always @(negedge clk) begin
    #1;
    check(gated_clk == 1'b0, "gated clock high while the clock is low");
  end

  always @(posedge gated_clk) begin
    gated_edges++;
    check(clk === 1'b1, "gated edge without a clock edge");
  end

  // Enable changes at any time, also while the clock is high
  bit stimulus_done = 0;

  initial begin
    repeat (4000) begin
      #($urandom_range(13) + 1);
      // Clear of the clock edges, so the model and the latch agree
      if ($time % 5 == 0) #1;
      enable = $urandom_range(1);
      test_enable = $urandom_range(9) == 0;
    end
    stimulus_done = 1;
  end

  // Kept flops: d_i of the last rising edge, or zero while rst_ni is low.
  // The check waits 1 ns, and rst_n may change at that edge or at the time
  // of the check, so a cycle in which rst_n changed is not checked.
  time reset_changed = 0;
  int unsigned keep_loads = 0;

  always @(rst_n) reset_changed = $time;

  always @(negedge clk) keep_d <= 4'($urandom());

  always @(posedge clk) begin
    logic [3:0] sampled;
    logic reset_at_edge;
    time edge_time;
    sampled = keep_d;
    reset_at_edge = rst_n;
    edge_time = $time;
    #1;
    if (rst_n == reset_at_edge && reset_changed < edge_time) begin
      if (!rst_n) begin
        check(keep_q == '0, $sformatf("kept flops %h in reset", keep_q));
      end else begin
        check(keep_q == sampled, $sformatf("kept flops %h, want %h", keep_q, sampled));
        keep_loads++;
      end
    end
  end

  // Synchronizer: assertion at once, release on the second rising edge, or
  // at once while the test enable passes rst_ni through
  int unsigned edges_since_release;

  function automatic bit sync_model();
    return reset_test_enable ? rst_n : edges_since_release >= 2;
  endfunction

  function automatic void check_sync(string when);
    string what;
    what = $sformatf("%s: reset %b after %0d edges", when, rst_sync_n, edges_since_release);
    check(rst_sync_n == sync_model(), {what, reset_test_enable ? " in test mode" : ""});
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_release <= 0;
    end else if (edges_since_release < 2) begin
      edges_since_release <= edges_since_release + 1;
    end
  end

  initial begin
    int unsigned releases = 0;
    int unsigned bypassed = 0;
    #1;
    check(rst_sync_n == 1'b0, "reset not asserted at start");
    repeat (300) begin
      // Release at a random point of the cycle, a third of them in test mode
      reset_test_enable = $urandom_range(2) == 0;
      #($urandom_range(9) + 1);
      rst_n = 1'b1;
      releases++;
      if (reset_test_enable) bypassed++;
      #1;
      check_sync("release");
      repeat ($urandom_range(
          6
      )) begin
        @(posedge clk);
        #1;
        check_sync("edge");
        // Test enable changed with rst_ni high
        if ($urandom_range(7) == 0) begin
          reset_test_enable = !reset_test_enable;
          #1;
          check_sync("test enable change");
        end
      end
      // Assert in mid-cycle
      #($urandom_range(9) + 1);
      rst_n = 1'b0;
      #1;
      check(rst_sync_n == 1'b0, "reset assertion was not immediate");
      check(keep_q == '0, "kept flops not cleared at once");
    end

    wait (stimulus_done);
    check(expected_edges > 1000, $sformatf("only %0d open edges", expected_edges));
    @(negedge clk);
    check(gated_edges == expected_edges, $sformatf(
          "%0d gated edges, want %0d", gated_edges, expected_edges));
    check(releases == 300, "release count");
    check(keep_loads > 500, $sformatf("only %0d kept flop loads", keep_loads));
    check(bypassed > 50 && bypassed < 250, $sformatf("%0d releases in test mode", bypassed));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
