// Link transmitter and receiver back to back: order, credit conservation,
// withheld credits and full-rate streaming
module link_checker #(
    parameter int unsigned Depth = 4,
    parameter bit AlwaysPopped = 1'b0,
    parameter int unsigned MaxCredits = 16,
    parameter int unsigned Cycles = 30000
) (
    input logic clk
);

  typedef struct packed {
    logic [15:0] sequence_number;
    logic [47:0] payload;
  } flit_t;

  logic  rst_n = 1'b0;
  logic  enable = 1'b0;
  logic  send_valid = 1'b0;
  flit_t send_data;
  logic  send_ready;
  logic  tx_valid;
  flit_t tx_flit;
  logic  rx_credit;
  logic  banked_credit = 1'b0;
  logic  direct_credit = 1'b0;
  logic  tx_credit;
  logic  pop_valid;
  logic  pop_ready = 1'b0;
  flit_t pop_data;

  dhn_link_tx #(
      .T         (flit_t),
      .MaxCredits(MaxCredits)
  ) u_tx (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .link_crd_i  (tx_credit),
      .send_valid_i(send_valid),
      .send_data_i (send_data),
      .send_ready_o(send_ready),
      .link_valid_o(tx_valid),
      .link_flit_o (tx_flit)
  );

  dhn_link_rx #(
      .T           (flit_t),
      .Depth       (Depth),
      .AlwaysPopped(AlwaysPopped)
  ) u_rx (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .enable_i    (enable),
      .link_valid_i(tx_valid),
      .link_flit_i (tx_flit),
      .link_crd_o  (rx_credit),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data)
  );

  // Credits pass through a bank that withholds some, or straight through
  assign tx_credit = direct_credit ? rx_credit : banked_credit;

  // The formal proof's properties, on the same pair and credit bank
  dhn_link_check #(
      .T         (flit_t),
      .Depth     (Depth),
      .MaxCredits(MaxCredits)
  ) u_formal_check (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .send_valid_i(send_valid),
      .send_data_i (send_data),
      .send_ready_o(send_ready),
      .link_valid_o(tx_valid),
      .link_crd_i  (tx_credit),
      .enable_i    (enable),
      .link_crd_o  (rx_credit),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .track_i     (send_data.payload[0])
  );

  flit_t sent[$];
  int unsigned passed = 0;
  int unsigned failed = 0;
  bit done = 0;

  // Observable credit accounting
  int unsigned sender_credits;  // credits the transmitter should hold
  int unsigned banked;  // credits held back by the channel model
  int unsigned returned;  // credit pulses from the receiver since reset
  int unsigned arrived;  // flits into the receiver since reset
  int unsigned popped;  // flits taken by the logic since the start
  int unsigned popped_since_reset;
  int unsigned credit_drop_pct;
  int unsigned pop_pct;
  int unsigned send_pct;
  logic [15:0] next_sequence;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL Depth=%0d t=%0t %s", Depth, $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  task automatic start_after_reset();
    sent.delete();
    sender_credits = 0;
    banked = 0;
    returned = 0;
    arrived = 0;
    popped_since_reset = 0;
    next_sequence = '0;
    send_valid = 1'b0;
    pop_ready = AlwaysPopped;
    banked_credit = 1'b0;
    enable = 1'b0;
  endtask

  // One cycle: drive at the falling edge, sample just before the rising edge
  task automatic step();
    bit send_fire;
    bit pop_fire;
    @(negedge clk);
    check(send_ready == (sender_credits > 0), $sformatf(
          "send_ready %b with %0d credits", send_ready, sender_credits));
    check(returned - arrived <= Depth, $sformatf("%0d credits outstanding", returned - arrived));
    check(popped_since_reset <= arrived, "popped more than arrived");
    if (!send_valid || send_ready) begin
      send_valid = $urandom_range(99) < send_pct;
      send_data  = '{sequence_number: next_sequence, payload: {$urandom(), 16'($urandom())}};
    end
    pop_ready = AlwaysPopped || $urandom_range(99) < pop_pct;
    banked_credit = !direct_credit && banked > 0 && $urandom_range(99) >= credit_drop_pct;

    #4;
    send_fire = send_valid && send_ready;
    pop_fire  = pop_valid && pop_ready;
    if (send_fire) begin
      sent.push_back(send_data);
      next_sequence++;
    end
    if (pop_fire) begin
      popped++;
      popped_since_reset++;
      if (sent.size() == 0) begin
        check(1'b0, "pop with nothing sent");
      end else begin
        check(pop_data == sent[0], $sformatf("got %h want %h", pop_data, sent[0]));
        void'(sent.pop_front());
      end
    end
    if (tx_valid) arrived++;
    if (rx_credit) returned++;
    sender_credits = sender_credits + (tx_credit ? 1 : 0) - (send_fire ? 1 : 0);
    if (!direct_credit) banked = banked + (rx_credit ? 1 : 0) - (tx_credit ? 1 : 0);
    check(sender_credits <= MaxCredits, "sender credit overflow");
    @(posedge clk);
  endtask

  initial begin
    int unsigned streamed;
    start_after_reset();
    popped = 0;
    send_pct = 0;
    pop_pct = 0;
    credit_drop_pct = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Credits stay held while the receiver is disabled
    repeat (20) step();
    check(returned == 0, $sformatf("%0d credits while disabled", returned));
    @(negedge clk);
    enable = 1'b1;
    repeat (Depth + 4) step();
    check(returned == Depth, $sformatf("%0d initial credits, want %0d", returned, Depth));

    // Random traffic with withheld credit returns and backpressure
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      send_pct = (cycle / 2000) % 2 == 0 ? 90 : 40;
      pop_pct = (cycle / 3000) % 2 == 0 ? 90 : 30;
      credit_drop_pct = 10;
      if (cycle % 9973 == 9972) begin
        // Reset in mid-traffic, then traffic in the first cycle after it
        @(negedge clk);
        rst_n = 1'b0;
        start_after_reset();
        @(negedge clk);
        rst_n  = 1'b1;
        enable = 1'b1;
      end
      step();
    end

    // Drain, then every credit is back with the sender or in the channel
    send_pct = 0;
    pop_pct = 100;
    credit_drop_pct = 0;
    repeat (50) step();
    check(sent.size() == 0, $sformatf("%0d flits never arrived", sent.size()));
    check(sender_credits + banked == Depth, $sformatf(
          "credits after drain %0d + %0d, want %0d", sender_credits, banked, Depth));

    // Full rate with credits straight back, after the bank has emptied
    repeat (Depth + 2) step();
    @(negedge clk);
    direct_credit = 1'b1;
    send_pct = 100;
    streamed = popped;
    repeat (1000) step();
    streamed = popped - streamed;
    check(streamed >= 990 || Depth < 4, $sformatf("only %0d flits in 1000 cycles", streamed));

    // Leave the channel idle
    @(negedge clk);
    send_valid = 1'b0;
    direct_credit = 1'b0;
    banked_credit = 1'b0;
    pop_ready = 1'b1;

    $display("Depth=%0d always_popped=%0d: %0d flits, %0d passed, %0d failed", Depth, AlwaysPopped,
             popped, passed, failed);
    done = 1;
  end

endmodule

module tb_dhn_link;

  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  link_checker #(
      .Depth(1),
      .MaxCredits(1)
  ) u_d1 (
      .clk(clk)
  );
  link_checker #(
      .Depth(4),
      .MaxCredits(4)
  ) u_d4 (
      .clk(clk)
  );
  link_checker #(
      .Depth(8),
      .MaxCredits(16)
  ) u_d8 (
      .clk(clk)
  );
  link_checker #(
      .Depth(4),
      .AlwaysPopped(1'b1),
      .MaxCredits(4)
  ) u_d4_popped (
      .clk(clk)
  );

  initial begin
    wait (u_d1.done && u_d4.done && u_d8.done && u_d4_popped.done);
    $display("%0d passed, %0d failed", u_d1.passed + u_d4.passed + u_d8.passed + u_d4_popped.passed,
             u_d1.failed + u_d4.failed + u_d8.failed + u_d4_popped.failed);
    $finish;
  end

endmodule
