// DAT egress: flit order, headers, data, line release and full-rate streaming,
// with jobs from the POC and from handed-off memory reads
`timescale 1ns / 1ps
module tb_dhn_dat_egress;

  import dhn_pkg::*;

  localparam dhn_cfg_t CFG = DhnFullCfg;
  localparam int unsigned Lines = CFG.BufLines;
  localparam int unsigned Jobs = 3000;
  localparam int unsigned StreamJobs = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic job_valid = 1'b0;
  dat_job_t job = '0;
  logic job_ready;
  logic mem_job_valid = 1'b0;
  dat_job_t mem_job = '0;
  logic mem_job_ready;
  logic rd_valid;
  logic rd_ready = 1'b0;
  logic [BufIdxW-1:0] rd_idx;
  logic rd_beat;
  logic rd_data_valid = 1'b0;
  logic [FlitW-1:0] rd_data = '0;
  logic free_valid;
  logic [BufIdxW-1:0] free_idx;
  logic dat_valid;
  dat_flit_t dat_flit;
  logic dat_ready = 1'b0;

  dhn_dat_egress #(
      .CFG(CFG)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .job_valid_i        (job_valid),
      .job_i              (job),
      .job_ready_o        (job_ready),
      .mem_job_valid_i    (mem_job_valid),
      .mem_job_i          (mem_job),
      .mem_job_ready_o    (mem_job_ready),
      .buf_rd_valid_o     (rd_valid),
      .buf_rd_ready_i     (rd_ready),
      .buf_rd_idx_o       (rd_idx),
      .buf_rd_beat_o      (rd_beat),
      .buf_rd_data_valid_i(rd_data_valid),
      .buf_rd_data_i      (rd_data),
      .free_valid_o       (free_valid),
      .free_idx_o         (free_idx),
      .dat_valid_o        (dat_valid),
      .dat_flit_o         (dat_flit),
      .dat_ready_i        (dat_ready)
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

  // Buffer contents and the jobs in flight, in order
  logic [LineBits-1:0] contents[Lines];
  bit line_busy[Lines];
  dat_job_t sent[$];
  logic [LineBits-1:0] sent_data[$];
  int unsigned next_beat = 0;
  int unsigned frees_expected[$];
  int unsigned free_due[$];
  dat_job_t reading[$];
  int unsigned read_next_beat = 0;
  bit read_pending = 0;
  logic [BufIdxW-1:0] read_idx;
  logic read_beat;
  bit job_taken = 0;
  bit mem_job_taken = 0;
  int unsigned mem_jobs_taken = 0;
  int unsigned flits = 0;
  int unsigned jobs_made = 0;
  int unsigned ready_pct = 70;

  function automatic bit make_job(output dat_job_t made);
    int unsigned line = $urandom_range(Lines - 1);
    if (line_busy[line]) return 0;
    line_busy[line] = 1;
    for (int unsigned word = 0; word < LineBits / 32; word++)
    contents[line][word*32+:32] = $urandom();
    made = '0;
    made.tgt = AgentIdW'($urandom_range(15));
    made.op = dat_op_e'($urandom_range(2));
    made.txn = TxnW'($urandom());
    made.home_txn = HomeTxnW'($urandom_range(63));
    made.state = line_state_e'($urandom_range(4));
    made.err = resp_err_e'($urandom_range(3));
    made.buf_line = BufIdxW'(line);
    made.single_flit = $urandom_range(99) < 20;
    if (made.single_flit) made.op = DatAtomicData;
    made.free_after = $urandom_range(99) < 70;
    return 1;
  endfunction

  task automatic drive(bit allow_jobs);
    dat_job_t made;
    if (job_taken) job_valid = 0;
    job_taken = 0;
    if (!job_valid && allow_jobs && jobs_made < Jobs && make_job(made)) begin
      job_valid = 1;
      job = made;
      jobs_made++;
    end

    // CompData of a handed-off read, which names a CompAck slot
    if (mem_job_taken) mem_job_valid = 0;
    mem_job_taken = 0;
    if (!mem_job_valid && allow_jobs && jobs_made < Jobs && $urandom_range(99) < 40
        && make_job(made)) begin
      made.op = DatCompData;
      made.single_flit = 1'b0;
      made.free_after = 1'b1;
      made.home_txn = HomeTxnW'(CompAckTxnBase + $urandom_range(CFG.CompAckSlots - 1));
      mem_job_valid = 1;
      mem_job = made;
      jobs_made++;
    end
    rd_ready = $urandom_range(99) < ready_pct;
    dat_ready = $urandom_range(99) < ready_pct;
    rd_data_valid = read_pending;
    if (read_pending) rd_data = contents[read_idx][read_beat*FlitW+:FlitW];
  endtask

  task automatic observe();
    check(!(job_ready && mem_job_ready), "both job ports taken in one cycle");
    if (job_valid && job_ready) begin
      sent.push_back(job);
      sent_data.push_back(contents[job.buf_line]);
      reading.push_back(job);
      job_taken = 1;
    end
    if (mem_job_valid && mem_job_ready) begin
      sent.push_back(mem_job);
      sent_data.push_back(contents[mem_job.buf_line]);
      reading.push_back(mem_job);
      mem_job_taken = 1;
      mem_jobs_taken++;
    end
    read_pending = rd_valid && rd_ready;
    if (read_pending) begin
      read_idx  = rd_idx;
      read_beat = rd_beat;
      check(line_busy[rd_idx], $sformatf("read of released line %0d", rd_idx));
      check(reading.size() > 0, "read without a job");
      if (reading.size() > 0) begin
        check(rd_idx == reading[0].buf_line && rd_beat == read_next_beat[0], $sformatf(
              "read line %0d beat %0d", rd_idx, rd_beat));
        if (read_next_beat == 1 || reading[0].single_flit) begin
          // Released in the next cycle, before its flits need to have left
          if (reading[0].free_after) free_due.push_back(reading[0].buf_line);
          void'(reading.pop_front());
          read_next_beat = 0;
        end else begin
          read_next_beat = 1;
        end
      end
    end
    if (free_valid) begin
      check(frees_expected.size() > 0 && frees_expected[0] == free_idx, $sformatf(
            "unexpected release of line %0d", free_idx));
      if (frees_expected.size() > 0) void'(frees_expected.pop_front());
      line_busy[free_idx] = 0;
    end
    check(frees_expected.size() == 0, "release missing in the cycle after the last read");
    frees_expected = free_due;
    free_due.delete();
    if (dat_valid && dat_ready) begin
      check(sent.size() > 0, "flit without a job");
      if (sent.size() > 0) begin
        dat_job_t head = sent[0];
        check(
            dat_flit.node == head.tgt && dat_flit.op == head.op && dat_flit.txn == head.txn
              && dat_flit.home_txn == head.home_txn && dat_flit.state == head.state
              && dat_flit.err == head.err && !dat_flit.pass_dirty,
            $sformatf("flit header for line %0d", head.buf_line));
        check(dat_flit.beat == next_beat[0], $sformatf("beat %0d want %0d", dat_flit.beat, next_beat
              ));
        check(dat_flit.data == sent_data[0][next_beat*FlitW+:FlitW], $sformatf(
              "flit data line %0d beat %0d", head.buf_line, next_beat));
        flits++;
        if (next_beat == 1 || head.single_flit) begin
          void'(sent.pop_front());
          void'(sent_data.pop_front());
          next_beat = 0;
          if (!head.free_after) line_busy[head.buf_line] = 0;
        end else begin
          next_beat = 1;
        end
      end
    end
  endtask

  task automatic run(int unsigned cycles, bit allow_jobs);
    repeat (cycles) begin
      @(negedge clk);
      drive(allow_jobs);
      #4;
      observe();
    end
  endtask

  initial begin
    int unsigned start_flits;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Random backpressure on both sides
    while (jobs_made < Jobs) run(1, 1);
    run(100, 0);
    check(sent.size() == 0 && frees_expected.size() == 0, "jobs left over");
    check(mem_jobs_taken > 0 && !mem_job_valid, "no handed-off CompData went through");

    // No backpressure: two-flit jobs stream at one flit a cycle
    ready_pct   = 100;
    jobs_made   = 0;
    start_flits = flits;
    for (int unsigned cycle = 0; cycle < 2 * StreamJobs; cycle++) begin
      @(negedge clk);
      if (job_taken) job_valid = 0;
      job_taken = 0;
      if (!job_valid) begin
        dat_job_t made;
        while (!make_job(
            made
        )) begin
        end
        made.single_flit = 0;
        made.op = DatCompData;
        job_valid = 1;
        job = made;
      end
      rd_ready = 1;
      dat_ready = 1;
      rd_data_valid = read_pending;
      if (read_pending) rd_data = contents[read_idx][read_beat*FlitW+:FlitW];
      #4;
      observe();
    end
    check(flits - start_flits >= 2 * StreamJobs - 8, $sformatf(
          "%0d flits in %0d cycles", flits - start_flits, 2 * StreamJobs));
    run(50, 0);
    check(sent.size() == 0 && frees_expected.size() == 0, "stream jobs left over");

    $display("%0d flits", flits);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
