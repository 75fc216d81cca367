// FIFO order, flags, flush and reset under random traffic
module fifo_checker #(
    parameter int unsigned Depth  = 2,
    parameter int unsigned Cycles = 20000
) (
    input logic clk
);

  typedef struct packed {
    logic [7:0]  tag;
    logic [40:0] payload;
  } item_t;

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic push_valid = 1'b0;
  logic push_ready;
  item_t push_data;
  logic pop_valid;
  logic pop_ready = 1'b0;
  item_t pop_data;
  logic [CountW-1:0] count;

  dhn_fifo #(
      .T    (item_t),
      .Depth(Depth)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // The formal proof's properties, on the same FIFO
  dhn_fifo_check #(
      .T    (item_t),
      .Depth(Depth)
  ) u_formal_check (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count),
      .track_i     (push_data.payload[0])
  );

  item_t model[$];
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned pops = 0;
  int unsigned full_cycles = 0;
  bit done = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL Depth=%0d t=%0t %s", Depth, $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  initial begin
    int unsigned push_pct;
    int unsigned pop_pct;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // Phases of fill-heavy, drain-heavy and balanced traffic
      case ((cycle / 500) % 3)
        0: begin
          push_pct = 80;
          pop_pct  = 30;
        end
        1: begin
          push_pct = 30;
          pop_pct  = 80;
        end
        default: begin
          push_pct = 60;
          pop_pct  = 60;
        end
      endcase

      @(negedge clk);
      // Outputs against the model before this cycle's inputs
      check(count == CountW'(model.size()), $sformatf("count %0d want %0d", count, model.size()));
      check(push_ready == (model.size() < Depth), $sformatf("push_ready %b", push_ready));
      check(pop_valid == (model.size() > 0), $sformatf("pop_valid %b", pop_valid));
      if (model.size() > 0) begin
        check(pop_data == model[0], $sformatf("head %h want %h", pop_data, model[0]));
      end

      push_valid = $urandom_range(99) < push_pct;
      push_data = item_t'({$urandom(), $urandom()});
      pop_ready = $urandom_range(99) < pop_pct;
      flush = $urandom_range(999) == 0;

      // Reset in mid-traffic now and then
      if (cycle % 4111 == 4110) begin
        rst_n = 1'b0;
        model.delete();
        push_valid = 1'b0;
        pop_ready = 1'b0;
        flush = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        continue;
      end

      if (model.size() == Depth) full_cycles++;

      // The model takes this cycle's transfers just before the edge
      #4;
      if (flush) begin
        model.delete();
      end else begin
        if (pop_ready && model.size() > 0) begin
          void'(model.pop_front());
          pops++;
        end
        if (push_valid && push_ready) model.push_back(push_data);
      end
      @(posedge clk);
    end
    check(pops > Cycles / 8, $sformatf("only %0d pops", pops));
    check(full_cycles > Cycles / 20, $sformatf("full only %0d cycles", full_cycles));
    $display("Depth=%0d: %0d passed, %0d failed", Depth, passed, failed);
    done = 1;
  end

endmodule

module tb_dhn_fifo;

  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  fifo_checker #(.Depth(1)) u_d1 (.clk(clk));
  fifo_checker #(.Depth(2)) u_d2 (.clk(clk));
  fifo_checker #(.Depth(3)) u_d3 (.clk(clk));
  fifo_checker #(.Depth(4)) u_d4 (.clk(clk));
  fifo_checker #(.Depth(7)) u_d7 (.clk(clk));
  fifo_checker #(.Depth(16)) u_d16 (.clk(clk));

  initial begin
    wait (u_d1.done && u_d2.done && u_d3.done && u_d4.done && u_d7.done && u_d16.done);
    $display("%0d passed, %0d failed",
             u_d1.passed + u_d2.passed + u_d3.passed + u_d4.passed + u_d7.passed + u_d16.passed,
             u_d1.failed + u_d2.failed + u_d3.failed + u_d4.failed + u_d7.failed + u_d16.failed);
    $finish;
  end

endmodule
