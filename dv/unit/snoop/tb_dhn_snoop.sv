// Snoop engine: fan-out over 64 targets, answer counting and completion fields
`timescale 1ns / 1ps
module tb_dhn_snoop;

  import dhn_pkg::*;

  localparam dhn_cfg_t CFG = DhnPtrCfg;
  localparam int unsigned Agents = CFG.NumAgents;
  localparam int unsigned Jobs = 1500;
  localparam logic [SliceIdW-1:0] SliceId = 3'd2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic poc_job_valid = 1'b0;
  snoop_job_t poc_job = '0;
  logic poc_job_ready;
  logic bi_job_valid = 1'b0;
  snoop_job_t bi_job = '0;
  logic bi_job_ready;
  logic poc_done_valid;
  snoop_done_t poc_done;
  logic bi_done_valid;
  snoop_done_t bi_done;
  logic snp_valid;
  snp_flit_t snp_flit;
  logic snp_ready = 1'b0;
  logic rsp_valid = 1'b0;
  rsp_flit_t rsp_flit = '0;
  logic snpdata_valid = 1'b0;
  logic [HomeTxnW-1:0] snpdata_home_txn = '0;
  line_state_e snpdata_state = StI;
  logic snpdata_pass_dirty = 1'b0;
  logic [AgentIdW-1:0] snpdata_src = '0;
  logic line_set_valid;
  logic [HomeTxnW-1:0] line_set_txn;
  logic line_set_has_line;
  logic [BufIdxW-1:0] line_set_idx;

  dhn_snoop #(
      .CFG(CFG)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .slice_id_i          (SliceId),
      .poc_job_valid_i     (poc_job_valid),
      .poc_job_i           (poc_job),
      .poc_job_ready_o     (poc_job_ready),
      .bi_job_valid_i      (bi_job_valid),
      .bi_job_i            (bi_job),
      .bi_job_ready_o      (bi_job_ready),
      .poc_done_valid_o    (poc_done_valid),
      .poc_done_o          (poc_done),
      .bi_done_valid_o     (bi_done_valid),
      .bi_done_o           (bi_done),
      .snp_valid_o         (snp_valid),
      .snp_flit_o          (snp_flit),
      .snp_ready_i         (snp_ready),
      .rsp_valid_i         (rsp_valid),
      .rsp_flit_i          (rsp_flit),
      .snpdata_valid_i     (snpdata_valid),
      .snpdata_home_txn_i  (snpdata_home_txn),
      .snpdata_state_i     (snpdata_state),
      .snpdata_pass_dirty_i(snpdata_pass_dirty),
      .snpdata_src_i       (snpdata_src),
      .line_set_valid_o    (line_set_valid),
      .line_set_txn_o      (line_set_txn),
      .line_set_has_line_o (line_set_has_line),
      .line_set_idx_o      (line_set_idx)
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

  // Jobs by home transaction, with what their answers add up to
  typedef struct {
    bit active;
    snoop_job_t job;
    logic [MaxAgents-1:0] unsent;
    int unsigned answers_due;
    bit data_used;
    bit owner_used;
    bit line_told;
    snoop_done_t expect_done;
    int last_target;
  } job_rec_t;

  typedef struct {
    int unsigned home_txn;
    int unsigned agent;
    int unsigned due;
  } answer_t;

  job_rec_t jobs[BiTxnBase+8];
  // Jobs in the order they were taken, each with the targets not yet seen
  typedef struct {
    snoop_job_t job;
    logic [MaxAgents-1:0] unsent;
  } queued_t;

  queued_t order[$];
  answer_t answers[$];
  int unsigned cycle = 0;
  int unsigned jobs_made = 0;
  int unsigned jobs_done = 0;
  int unsigned flits = 0;
  int unsigned data_answers = 0;
  int unsigned lines_told = 0;
  bit poc_taken = 0;
  bit bi_taken = 0;
  int unsigned ready_pct = 80;
  bit allow_jobs = 0;

  function automatic bit make_job(bit from_bi, output snoop_job_t job);
    int unsigned txn;
    int unsigned shape;
    txn = from_bi ? BiTxnBase + $urandom_range(7) : $urandom_range(63);
    if (jobs[txn].active) return 0;
    job = '0;
    job.home_txn = HomeTxnW'(txn);
    job.line = LineW'({$urandom(), $urandom()});
    job.op = snp_op_e'($urandom_range(5));
    job.fwd_tgt = AgentIdW'($urandom());
    job.fwd_txn = TxnW'($urandom());
    job.buf_valid = $urandom_range(1);
    job.buf_line = BufIdxW'($urandom());
    shape = $urandom_range(99);
    if (shape < 10) job.targets = '1;
    else if (shape < 15) job.targets = '0;
    else if (shape < 40) job.targets = MaxAgents'(1) << $urandom_range(Agents - 1);
    else job.targets = {$urandom(), $urandom()} & {$urandom(), $urandom()};
    jobs[txn].active = 1;
    jobs[txn].job = job;
    jobs[txn].unsent = job.targets;
    jobs[txn].answers_due = $countones(job.targets);
    jobs[txn].data_used = 0;
    jobs[txn].owner_used = 0;
    jobs[txn].line_told = 0;
    jobs[txn].last_target = -1;
    jobs[txn].expect_done = '0;
    jobs[txn].expect_done.home_txn = job.home_txn;
    return 1;
  endfunction

  task automatic drive();
    snoop_job_t job;
    if (poc_taken) poc_job_valid = 0;
    if (bi_taken) bi_job_valid = 0;
    poc_taken = 0;
    bi_taken  = 0;
    if (!poc_job_valid && allow_jobs && jobs_made < Jobs && $urandom_range(
            99
        ) < 20 && make_job(
            0, job
        )) begin
      poc_job_valid = 1;
      poc_job = job;
      jobs_made++;
    end
    if (!bi_job_valid && allow_jobs && jobs_made < Jobs && $urandom_range(
            99
        ) < 10 && make_job(
            1, job
        )) begin
      bi_job_valid = 1;
      bi_job = job;
      jobs_made++;
    end
    snp_ready = $urandom_range(99) < ready_pct;

    // Answers that are due, at most one SnpResp and one SnpRespData a cycle
    rsp_valid = 0;
    snpdata_valid = 0;
    for (int index = 0; index < answers.size(); index++) begin
      answer_t answer = answers[index];
      job_rec_t rec = jobs[answer.home_txn];
      line_state_e after;
      bit with_data;
      if (answer.due > cycle) continue;
      // Only one answer may own the line, and only one may carry data
      after = line_state_e'($urandom_range(4));
      if (rec.owner_used && after inside {StUC, StUD, StSD}) after = $urandom_range(1) ? StSC : StI;
      with_data = rec.job.buf_valid && !rec.data_used && $urandom_range(99) < 30;
      if (with_data && snpdata_valid) continue;
      if (!with_data && rsp_valid) continue;
      if (with_data) begin
        snpdata_valid = 1;
        snpdata_home_txn = HomeTxnW'(answer.home_txn);
        snpdata_state = after;
        snpdata_pass_dirty = $urandom_range(1);
        snpdata_src = AgentIdW'(answer.agent);
        rec.data_used = 1;
        rec.expect_done.data_valid = 1;
        rec.expect_done.data_dirty = snpdata_pass_dirty;
        data_answers++;
      end else begin
        rsp_valid = 1;
        rsp_flit = '0;
        rsp_flit.node = AgentIdW'(answer.agent);
        rsp_flit.op = RspSnpResp;
        rsp_flit.home_txn = HomeTxnW'(answer.home_txn);
        rsp_flit.state = after;
        rsp_flit.fwded = $urandom_range(99) < 20;
        if (rsp_flit.fwded) rec.expect_done.fwded = 1;
      end
      if (after != StI) rec.expect_done.holders_after[answer.agent] = 1;
      if (after inside {StUC, StUD, StSD}) begin
        rec.owner_used = 1;
        rec.expect_done.owner_after_valid = 1;
        rec.expect_done.owner_after = AgentIdW'(answer.agent);
      end
      rec.answers_due--;
      jobs[answer.home_txn] = rec;
      answers.delete(index);
      index--;
      if (rsp_valid && snpdata_valid) break;
    end
  endtask

  function automatic void check_done(snoop_done_t done, bit bi_side);
    int unsigned txn = done.home_txn;
    check((txn >= BiTxnBase) == bi_side, $sformatf("done for %0d on the wrong side", txn));
    check(jobs[txn].active, $sformatf("done for idle transaction %0d", txn));
    if (!jobs[txn].active) return;
    check(jobs[txn].unsent == '0 && jobs[txn].answers_due == 0, $sformatf(
          "done for %0d before every answer", txn));
    check(jobs[txn].line_told, $sformatf("done for %0d before its line notice", txn));
    check(done == jobs[txn].expect_done, $sformatf(
          "done fields for %0d: %p want %p", txn, done, jobs[txn].expect_done));
    if (done != jobs[txn].expect_done) $display("%p\n%p", done, jobs[txn].expect_done);
    jobs[txn].active = 0;
    jobs_done++;
  endfunction

  task automatic observe();
    if (poc_job_valid && poc_job_ready) begin
      order.push_back('{job: poc_job, unsent: poc_job.targets});
      poc_taken = 1;
    end
    if (bi_job_valid && bi_job_ready) begin
      order.push_back('{job: bi_job, unsent: bi_job.targets});
      bi_taken = 1;
    end

    // Jobs with no targets leave the order at once
    while (order.size() > 0 && order[0].unsent == '0) void'(order.pop_front());

    if (snp_valid && snp_ready) begin
      flits++;
      check(order.size() > 0, "SNP flit without a job");
      if (order.size() > 0) begin
        snoop_job_t job = order[0].job;
        int unsigned txn = job.home_txn;
        bit forwarding = job.op inside {SnpSharedFwd, SnpUniqueFwd};
        check(
            snp_flit.home_txn == job.home_txn && snp_flit.op == job.op
              && snp_flit.addr == {job.line, SliceId, 6'b0},
            $sformatf("SNP fields for %0d", txn));
        check(
            snp_flit.fwd_tgt == (forwarding ? job.fwd_tgt : '0)
              && snp_flit.fwd_txn == (forwarding ? job.fwd_txn : '0),
            $sformatf("SNP forwarding fields for %0d", txn));
        check(jobs[txn].line_told, $sformatf("SNP for %0d before its line notice", txn));
        check(order[0].unsent[snp_flit.tgt], $sformatf(
              "SNP to %0d not a target of %0d", snp_flit.tgt, txn));
        check(int'(snp_flit.tgt) > jobs[txn].last_target, "targets out of order");
        jobs[txn].last_target = snp_flit.tgt;
        jobs[txn].unsent[snp_flit.tgt] = 0;
        order[0].unsent[snp_flit.tgt] = 0;
        answers.push_back('{home_txn: txn, agent: snp_flit.tgt, due: cycle + $urandom_range(30)
                          });
        if (order[0].unsent == '0) void'(order.pop_front());
      end
    end

    if (poc_done_valid) check_done(poc_done, 0);
    if (bi_done_valid) check_done(bi_done, 1);

    // The line notice of a job comes once, before its first snoop
    if (line_set_valid) begin
      int unsigned txn = line_set_txn;
      check(txn < BiTxnBase + 8 && jobs[txn].active && !jobs[txn].line_told, $sformatf(
            "line notice for %0d", txn));
      if (txn < BiTxnBase + 8) begin
        check(
            line_set_has_line == jobs[txn].job.buf_valid
                && (!line_set_has_line || line_set_idx == jobs[txn].job.buf_line),
            $sformatf("line notice fields for %0d", txn));
        jobs[txn].line_told = 1;
        lines_told++;
      end
    end
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      drive();
      #4;
      observe();
      cycle++;
    end
  endtask

  initial begin
    int unsigned start_flits;
    snoop_job_t  job;
    foreach (jobs[txn]) jobs[txn].active = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // One broadcast to all 64 agents goes out at one flit a cycle
    @(posedge clk);
    #1;
    void'(make_job(0, job));
    job.targets = '1;
    job.op = SnpUnique;
    jobs[job.home_txn].job = job;
    jobs[job.home_txn].unsent = '1;
    jobs[job.home_txn].answers_due = Agents;
    poc_job_valid = 1;
    poc_job = job;
    jobs_made++;
    ready_pct   = 100;
    start_flits = flits;
    run(Agents + 4);
    check(flits - start_flits == Agents, $sformatf(
          "broadcast sent %0d flits in %0d cycles", flits - start_flits, Agents + 4));
    ready_pct  = 80;
    allow_jobs = 1;

    // Random jobs with backpressure and answers in any order
    while (jobs_made < Jobs) run(1);
    run(200);
    check(jobs_done == jobs_made, $sformatf("%0d of %0d jobs completed", jobs_done, jobs_made));
    check(data_answers > 100, $sformatf("%0d data answers", data_answers));
    check(lines_told == jobs_made, $sformatf("%0d line notices for %0d jobs", lines_told, jobs_made
          ));
    $display("%0d jobs, %0d flits, %0d data answers", jobs_done, flits, data_answers);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
