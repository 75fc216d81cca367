// DAT-in router: beats land in their lines, arrivals are reported after beat 1
`timescale 1ns / 1ps
module tb_dhn_dat_in;

  import dhn_pkg::*;

  localparam dhn_cfg_t CFG = DhnFullCfg;
  localparam int unsigned Flits = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic dat_valid = 1'b0;
  dat_flit_t dat_flit = '0;
  logic dat_ready;
  logic [PocIdxW-1:0] keep_idx;
  logic line_set_valid = 1'b0;
  logic [HomeTxnW-1:0] line_set_txn = '0;
  logic line_set_has_line = 1'b0;
  logic [BufIdxW-1:0] line_set_idx = '0;
  logic line_clear_valid[2];
  logic [HomeTxnW-1:0] line_clear_txn[2];
  logic [PocIdxW-1:0] wb_query_idx;
  logic [BufIdxW-1:0] wb_query_buf;
  logic wr_valid;
  logic wr_ready = 1'b0;
  logic [BufIdxW-1:0] wr_idx;
  logic wr_beat;
  logic [FlitBytes-1:0] wr_mask;
  logic [FlitW-1:0] wr_data;
  logic snpdata_valid;
  logic [HomeTxnW-1:0] snpdata_home_txn;
  line_state_e snpdata_state;
  logic snpdata_pass_dirty;
  logic [AgentIdW-1:0] snpdata_src;
  logic wb_data_valid;
  logic [PocIdxW-1:0] wb_data_idx;

  dhn_dat_in #(
      .CFG(CFG)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .dat_valid_i         (dat_valid),
      .dat_flit_i          (dat_flit),
      .dat_ready_o         (dat_ready),
      .line_set_valid_i    (line_set_valid),
      .line_set_txn_i      (line_set_txn),
      .line_set_has_line_i (line_set_has_line),
      .line_set_idx_i      (line_set_idx),
      .line_clear_valid_i  (line_clear_valid),
      .line_clear_txn_i    (line_clear_txn),
      .keep_idx_o          (keep_idx),
      .wb_query_idx_o      (wb_query_idx),
      .wb_query_buf_i      (wb_query_buf),
      .snp_query_keep_i    ('0),
      .buf_wr_valid_o      (wr_valid),
      .buf_wr_ready_i      (wr_ready),
      .buf_wr_idx_o        (wr_idx),
      .buf_wr_beat_o       (wr_beat),
      .buf_wr_mask_o       (wr_mask),
      .buf_wr_data_o       (wr_data),
      .snpdata_valid_o     (snpdata_valid),
      .snpdata_home_txn_o  (snpdata_home_txn),
      .snpdata_state_o     (snpdata_state),
      .snpdata_pass_dirty_o(snpdata_pass_dirty),
      .snpdata_src_o       (snpdata_src),
      .wb_data_valid_o     (wb_data_valid),
      .wb_data_idx_o       (wb_data_idx)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL t=%0t %s", $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  // Line owned by each transaction, fixed for the run, and each line's data
  logic [BufIdxW-1:0] line_of_txn[BiTxnBase+8];
  logic [BufIdxW-1:0] wb_line_of_txn[BiTxnBase];
  logic [FlitW-1:0] written[CFG.BufLines][2];
  bit beat_written[CFG.BufLines][2];

  // Answers in flight, two beats each, usually beat 0 first, with other flits between
  typedef struct {
    dat_flit_t flit;
    bit second;
    bit swapped;
    logic [FlitW-1:0] first_data;
  } stream_t;

  logic [FlitW-1:0] expect_first[$];
  bit expect_swapped[$];

  stream_t streams[$];
  dat_flit_t expect_arrival[$];
  bit busy_line[CFG.BufLines];
  bit taken = 0;
  int unsigned sent = 0;
  int unsigned arrivals = 0;
  int unsigned stalls = 0;
  int unsigned cycle = 0;

  assign wb_query_buf = wb_line_of_txn[wb_query_idx];

  // Snoop transactions get their lines from set notices. Now and then an idle
  // one is cleared and set again on another line, and it may carry data again
  // only two cycles after its set.
  int unsigned usable_from[BiTxnBase+8];
  int unsigned remaps = 0;

  function automatic bit txn_busy(int unsigned txn);
    foreach (streams[index]) begin
      if (streams[index].flit.op == DatSnpRespData && streams[index].flit.home_txn == txn) begin
        return 1;
      end
    end
    foreach (expect_arrival[index]) begin
      if (expect_arrival[index].op == DatSnpRespData && expect_arrival[index].home_txn == txn) begin
        return 1;
      end
    end
    return 0;
  endfunction

  int remap_txn = -1;

  task automatic remap();
    line_set_valid = 0;
    line_clear_valid[0] = 0;
    line_clear_valid[1] = 0;
    if (remap_txn >= 0) begin
      // Set after the clear of the cycle before
      line_set_valid = 1;
      line_set_txn = HomeTxnW'(remap_txn);
      line_set_has_line = 1;
      line_set_idx = line_of_txn[remap_txn];
      usable_from[remap_txn] = cycle + 2;
      remap_txn = -1;
      remaps++;
    end else if ($urandom_range(99) < 3) begin
      int unsigned txn;
      txn = $urandom_range(BiTxnBase + 7);
      if (!txn_busy(txn) && !busy_line[line_of_txn[txn]]) begin
        int unsigned port;
        port = $urandom_range(1);
        line_clear_valid[port] = 1;
        line_clear_txn[port] = HomeTxnW'(txn);
        usable_from[txn] = ~0;
        // The same line again, or the one two above, never one in flight
        if ($urandom_range(1) && !busy_line[(line_of_txn[txn]+2)%CFG.BufLines]) begin
          line_of_txn[txn] = BufIdxW'((line_of_txn[txn] + 2) % CFG.BufLines);
        end
        remap_txn = int'(txn);
      end
    end
  endtask

  task automatic drive();
    if (taken) dat_valid = 0;
    taken = 0;
    if (!dat_valid && sent < Flits) begin
      // Start a new answer now and then, otherwise continue one
      if (streams.size() == 0 || (streams.size() < 6 && $urandom_range(99) < 30)) begin
        dat_flit_t flit = '0;
        int unsigned txn;
        bit writeback = $urandom_range(1);
        txn = writeback ? $urandom_range(63) : $urandom_range(BiTxnBase + 7);
        if (!busy_line[writeback?wb_line_of_txn[txn] : line_of_txn[txn]]
            && (writeback || cycle >= usable_from[txn])) begin
          busy_line[writeback?wb_line_of_txn[txn] : line_of_txn[txn]] = 1;
          flit.node = AgentIdW'($urandom_range(15));
          flit.op = writeback ? DatWbData : DatSnpRespData;
          flit.txn = TxnW'($urandom());
          flit.home_txn = HomeTxnW'(txn);
          flit.state = line_state_e'($urandom_range(4));
          flit.pass_dirty = $urandom_range(1);
          streams.push_back('{flit: flit, second: 0, swapped: $urandom_range(99) < 25,
                            first_data: '0});
        end
      end
      if (streams.size() > 0) begin
        int unsigned pick = $urandom_range(streams.size() - 1);
        dat_flit = streams[pick].flit;
        dat_flit.beat = streams[pick].second ^ streams[pick].swapped;
        for (int unsigned word = 0; word < FlitW / 32; word++)
        dat_flit.data[word*32+:32] = $urandom();
        dat_valid = 1;
        if (streams[pick].second) begin
          expect_arrival.push_back(dat_flit);
          expect_first.push_back(streams[pick].first_data);
          expect_swapped.push_back(streams[pick].swapped);
          streams.delete(pick);
        end else begin
          streams[pick].second = 1;
          streams[pick].first_data = dat_flit.data;
        end
      end
    end
    wr_ready = $urandom_range(99) < 60;
    remap();
  endtask

  task automatic observe();
    if (dat_valid && dat_ready) begin
      taken = 1;
      sent++;
    end
    if (dat_valid && !dat_ready) stalls++;
    if (wr_valid && wr_ready) begin
      check(wr_mask == '1, "partial mask");
      written[wr_idx][wr_beat] = wr_data;
      beat_written[wr_idx][wr_beat] = 1;
    end
    if (snpdata_valid || wb_data_valid) begin
      dat_flit_t want;
      logic [FlitW-1:0] want_first;
      bit want_swapped;
      bit found = 0;
      int unsigned txn = wb_data_valid ? wb_data_idx : snpdata_home_txn;
      check(!(snpdata_valid && wb_data_valid), "two arrivals in one cycle");
      foreach (expect_arrival[index]) begin
        if (!found && expect_arrival[index].home_txn == txn) begin
          want = expect_arrival[index];
          want_first = expect_first[index];
          want_swapped = expect_swapped[index];
          expect_swapped.delete(index);
          expect_arrival.delete(index);
          expect_first.delete(index);
          found = 1;
        end
      end
      check(found, $sformatf("arrival for %0d that was not sent", txn));
      if (found) begin
        logic [BufIdxW-1:0] line = wb_data_valid ? wb_line_of_txn[txn] : line_of_txn[txn];
        check(wb_data_valid == (want.op == DatWbData), "arrival on the wrong side");
        if (snpdata_valid) begin
          check(
              snpdata_state == want.state && snpdata_pass_dirty == want.pass_dirty
                && snpdata_src == want.node,
              $sformatf("arrival fields for %0d", txn));
        end
        // Both beats are in the line by now
        check(
            beat_written[line][0] && beat_written[line][1]
              && written[line][!want_swapped] == want.data
              && written[line][want_swapped] == want_first,
            $sformatf("line %0d not written before the arrival of %0d", line, txn));
        beat_written[line][0] = 0;
        beat_written[line][1] = 0;
        busy_line[line] = 0;
        arrivals++;
      end
    end
  endtask

  initial begin
    // Transactions that share a line are never in flight together
    for (int unsigned txn = 0; txn < BiTxnBase + 8; txn++) begin
      line_of_txn[txn] = BufIdxW'(txn % CFG.BufLines);
      if (txn < BiTxnBase) wb_line_of_txn[txn] = BufIdxW'((txn * 5 + 17) % CFG.BufLines);
    end
    foreach (busy_line[line]) busy_line[line] = 0;
    line_clear_valid[0] = 0;
    line_clear_valid[1] = 0;
    line_clear_txn[0]   = '0;
    line_clear_txn[1]   = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every snoop transaction's line, one set notice a cycle
    for (int unsigned txn = 0; txn < BiTxnBase + 8; txn++) begin
      usable_from[txn] = 0;
      @(negedge clk);
      line_set_valid = 1;
      line_set_txn = HomeTxnW'(txn);
      line_set_has_line = 1;
      line_set_idx = line_of_txn[txn];
    end
    @(negedge clk);
    line_set_valid = 0;
    while (sent < Flits || expect_arrival.size() > 0) begin
      @(negedge clk);
      drive();
      #4;
      observe();
      cycle++;
      if (cycle > 20 * Flits) break;
    end
    repeat (4) begin
      @(negedge clk);
      drive();
      #4;
      observe();
    end
    check(expect_arrival.size() == 0, $sformatf("%0d arrivals missing", expect_arrival.size()));
    check(arrivals > Flits / 3, $sformatf("%0d arrivals", arrivals));
    check(stalls > 100, $sformatf("%0d stalls", stalls));
    check(remaps > 10, $sformatf("%0d lines set again", remaps));
    $display("%0d flits, %0d arrivals, %0d stalls, %0d lines set again", sent, arrivals, stalls,
             remaps);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
