// RAM wrappers against a word model that learns unknown contents on first read
module sram_1p_checker #(
    parameter int unsigned Width  = 64,
    parameter int unsigned Depth  = 128,
    parameter int unsigned Cycles = 20000
) (
    input logic clk
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  typedef logic [Width-1:0] word_t;

  logic req = 1'b0;
  logic we = 1'b0;
  logic [AddrW-1:0] addr = '0;
  word_t wdata;
  word_t rdata;

  dhn_sram_1p #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  word_t model[Depth];
  bit known[Depth];
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned reads_checked = 0;
  bit done = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL 1p %0dx%0d t=%0t %s", Depth, Width, $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  function automatic word_t random_word();
    word_t value;
    for (int unsigned i = 0; i < Width; i += 32) value = (value << 32) | Width'($urandom());
    return value;
  endfunction

  initial begin
    word_t expected;
    bit expect_known;
    bit expect_update;
    bit learn;
    int unsigned hot_rows;
    for (int unsigned i = 0; i < Depth; i++) known[i] = 0;
    u_ram.randomize_contents();
    expect_known = 0;
    expect_update = 0;
    // A few hot rows plus the whole range, so rows get reused
    hot_rows = Depth < 8 ? Depth : 8;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      // Output of the previous cycle's access, or the held value
      if (expect_update) begin
        if (expect_known) begin
          check(rdata == expected, $sformatf("read %h want %h", rdata, expected));
          reads_checked++;
        end else if (learn) begin
          model[addr] = rdata;
          known[addr] = 1;
        end
      end else if (expect_known) begin
        check(rdata == expected, $sformatf("held %h want %h", rdata, expected));
      end

      // Next access
      case ($urandom_range(
          9
      ))
        0, 1, 2: begin
          req = 1'b0;
        end
        3, 4, 5, 6: begin
          req = 1'b1;
          we  = 1'b0;
        end
        default: begin
          req   = 1'b1;
          we    = 1'b1;
          wdata = random_word();
        end
      endcase
      addr = $urandom_range(1) == 0 ? AddrW'($urandom_range(hot_rows - 1)) :
          AddrW'($urandom_range(Depth - 1));

      // What rdata_o shows after the edge: the old word for reads and writes
      if (req) begin
        expect_update = 1;
        expect_known = known[addr];
        expected = model[addr];
        learn = !we && !known[addr];
        if (we) begin
          model[addr] = wdata;
          known[addr] = 1;
        end
      end else begin
        expect_update = 0;
        expect_known  = expect_known;
      end
    end
    @(negedge clk);
    req = 1'b0;
    check(reads_checked > Cycles / 5, $sformatf("only %0d reads checked", reads_checked));
    $display("1p %0dx%0d: %0d passed, %0d failed", Depth, Width, passed, failed);
    done = 1;
  end

endmodule

module sram_1r1w_checker #(
    parameter int unsigned Width  = 256,
    parameter int unsigned Depth  = 64,
    parameter int unsigned MaskW  = Width / 8,
    parameter int unsigned Cycles = 20000
) (
    input logic clk
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned LaneW = Width / MaskW;
  typedef logic [Width-1:0] word_t;

  logic re = 1'b0;
  logic [AddrW-1:0] raddr = '0;
  word_t rdata;
  logic we = 1'b0;
  logic [AddrW-1:0] waddr = '0;
  logic [MaskW-1:0] wmask = '0;
  word_t wdata;

  dhn_sram_1r1w #(
      .Width(Width),
      .Depth(Depth),
      .MaskW(MaskW)
  ) u_ram (
      .clk_i  (clk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wmask_i(wmask),
      .wdata_i(wdata)
  );

  // Value and known bits of every word
  word_t model[Depth];
  word_t known[Depth];
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned collisions = 0;
  bit done = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL 1r1w %0dx%0d t=%0t %s", Depth, Width, $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  function automatic word_t random_word();
    word_t value;
    for (int unsigned i = 0; i < Width; i += 32) value = (value << 32) | Width'($urandom());
    return value;
  endfunction

  initial begin
    word_t expected;
    word_t expected_known;
    word_t bit_mask;
    int unsigned read_row;
    bit read_pending;
    for (int unsigned i = 0; i < Depth; i++) known[i] = '0;
    u_ram.randomize_contents();
    read_pending   = 0;
    expected_known = '0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      // Known bits must match, and the rest are learned from a fresh read
      check(((rdata ^ expected) & expected_known) == '0, $sformatf(
            "rdata %h want %h under %h", rdata, expected, expected_known));
      if (read_pending) begin
        model[read_row] = (model[read_row] & known[read_row]) | (rdata & ~known[read_row]);
        known[read_row] = '1;
      end

      re = $urandom_range(99) < 60;
      raddr = AddrW'($urandom_range(Depth - 1));
      we = $urandom_range(99) < 50;
      waddr = $urandom_range(3) == 0 ? raddr : AddrW'($urandom_range(Depth - 1));
      for (int unsigned lane = 0; lane < MaskW; lane++) wmask[lane] = $urandom_range(2) != 0;
      wdata = random_word();
      if (re && we && raddr == waddr) collisions++;

      // Reads see the contents before this cycle's write
      if (re) begin
        read_row = raddr;
        read_pending = 1;
        expected = model[raddr];
        expected_known = known[raddr];
      end else begin
        read_pending = 0;
      end
      if (we) begin
        for (int unsigned i = 0; i < Width; i++) bit_mask[i] = wmask[i/LaneW];
        model[waddr] = (model[waddr] & ~bit_mask) | (wdata & bit_mask);
        known[waddr] = known[waddr] | bit_mask;
      end
    end
    @(negedge clk);
    re = 1'b0;
    we = 1'b0;
    check(collisions > Cycles / 50, $sformatf("only %0d same-word collisions", collisions));
    $display("1r1w %0dx%0d/%0d: %0d passed, %0d failed", Depth, Width, MaskW, passed, failed);
    done = 1;
  end

endmodule

module tb_dhn_sram;

  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sram_1p_checker #(
      .Width(8),
      .Depth(16)
  ) u_1p_small (
      .clk(clk)
  );
  sram_1p_checker #(
      .Width(62),
      .Depth(128)
  ) u_1p_wide (
      .clk(clk)
  );
  sram_1p_checker #(
      .Width(77),
      .Depth(1024)
  ) u_1p_deep (
      .clk(clk)
  );
  sram_1p_checker #(
      .Width(120),
      .Depth(1000)
  ) u_1p_odd (
      .clk(clk)
  );
  sram_1r1w_checker #(
      .Width(16),
      .Depth(8),
      .MaskW(2)
  ) u_2p_small (
      .clk(clk)
  );
  sram_1r1w_checker #(
      .Width(256),
      .Depth(64),
      .MaskW(32)
  ) u_2p_buffer (
      .clk(clk)
  );
  sram_1r1w_checker #(
      .Width(120),
      .Depth(160),
      .MaskW(120)
  ) u_2p_bits (
      .clk(clk)
  );

  int unsigned total_passed;
  int unsigned total_failed;

  initial begin
    wait (u_1p_small.done && u_1p_wide.done && u_1p_deep.done && u_1p_odd.done
          && u_2p_small.done && u_2p_buffer.done && u_2p_bits.done);
    total_passed = u_1p_small.passed + u_1p_wide.passed + u_1p_deep.passed + u_1p_odd.passed;
    total_passed += u_2p_small.passed + u_2p_buffer.passed + u_2p_bits.passed;
    total_failed = u_1p_small.failed + u_1p_wide.failed + u_1p_deep.failed + u_1p_odd.failed;
    total_failed += u_2p_small.failed + u_2p_buffer.failed + u_2p_bits.failed;
    $display("%0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

endmodule
