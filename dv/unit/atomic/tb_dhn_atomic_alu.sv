// Atomics ALU against its own reference: every opcode, size, signedness and
// aligned offset, random backpressure, then back-to-back jobs at full rate
`timescale 1ns / 1ps
module tb_dhn_atomic_alu;

  import dhn_pkg::*;

  localparam int unsigned Lines = 64;
  localparam int unsigned RandomJobs = 4000;
  localparam int unsigned StreamJobs = 64;
  localparam int unsigned Timeout = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic job_valid = 1'b0;
  alu_job_t job = '0;
  logic job_ready;
  logic rd_valid;
  logic rd_ready = 1'b0;
  logic [BufIdxW-1:0] rd_idx;
  logic rd_beat;
  logic rd_data_valid = 1'b0;
  logic [FlitW-1:0] rd_data = '0;
  logic wr_valid;
  logic wr_ready = 1'b0;
  logic [BufIdxW-1:0] wr_idx;
  logic wr_beat;
  logic [FlitBytes-1:0] wr_mask;
  logic [FlitW-1:0] wr_data;
  logic done_valid;
  logic [HomeTxnW-1:0] done_home_txn;
  logic dat_valid;
  dat_flit_t dat_flit;
  logic dat_ready = 1'b0;
  logic busy;

  dhn_atomic_alu u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .job_valid_i        (job_valid),
      .job_i              (job),
      .job_ready_o        (job_ready),
      .buf_rd_valid_o     (rd_valid),
      .buf_rd_ready_i     (rd_ready),
      .buf_rd_idx_o       (rd_idx),
      .buf_rd_beat_o      (rd_beat),
      .buf_rd_data_valid_i(rd_data_valid),
      .buf_rd_data_i      (rd_data),
      .buf_wr_valid_o     (wr_valid),
      .buf_wr_ready_i     (wr_ready),
      .buf_wr_idx_o       (wr_idx),
      .buf_wr_beat_o      (wr_beat),
      .buf_wr_mask_o      (wr_mask),
      .buf_wr_data_o      (wr_data),
      .done_valid_o       (done_valid),
      .done_home_txn_o    (done_home_txn),
      .dat_valid_o        (dat_valid),
      .dat_flit_o         (dat_flit),
      .dat_ready_i        (dat_ready),
      .busy_o             (busy)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Reference: the value the operation leaves, computed on native integer
  // types rather than on extended bit vectors
  function automatic logic [63:0] reference_new(req_op_e op, logic [63:0] old, logic [63:0] operand,
                                                logic [63:0] compare, bit wide, bit is_signed);
    if (wide) begin
      longint old_s = old;
      longint operand_s = operand;
      longint unsigned old_u = old;
      longint unsigned operand_u = operand;
      bit old_smaller = is_signed ? (old_s < operand_s) : (old_u < operand_u);
      case (op)
        ReqAtomicAdd: return old + operand;
        ReqAtomicSwap: return operand;
        ReqAtomicCompare: return (old == compare) ? operand : old;
        ReqAtomicMin: return old_smaller ? old : operand;
        default: return old_smaller ? operand : old;
      endcase
    end else begin
      int old_s = old[31:0];
      int operand_s = operand[31:0];
      int unsigned old_u = old[31:0];
      int unsigned operand_u = operand[31:0];
      bit old_smaller = is_signed ? (old_s < operand_s) : (old_u < operand_u);
      logic [31:0] sum = old[31:0] + operand[31:0];
      case (op)
        ReqAtomicAdd: return {32'b0, sum};
        ReqAtomicSwap: return {32'b0, operand[31:0]};
        ReqAtomicCompare: return {32'b0, (old[31:0] == compare[31:0]) ? operand[31:0] : old[31:0]};
        ReqAtomicMin: return {32'b0, old_smaller ? old[31:0] : operand[31:0]};
        default: return {32'b0, old_smaller ? operand[31:0] : old[31:0]};
      endcase
    end
  endfunction

  // Buffer model, one 512-bit line per index
  logic [511:0] memory[Lines];
  bit in_flight[Lines];

  function automatic int byte_offset(atomic_operand_t operand);
    return operand.wide ? int'(operand.offset & 6'h38) : int'(operand.offset & 6'h3c);
  endfunction

  function automatic logic [63:0] read_value(int line, atomic_operand_t operand);
    int first = byte_offset(operand);
    logic [63:0] value = '0;
    for (int i = 0; i < (operand.wide ? 8 : 4); i++) value[8*i+:8] = memory[line][8*(first+i)+:8];
    return value;
  endfunction

  function automatic logic [511:0] written_line(logic [511:0] line_data, atomic_operand_t operand,
                                                logic [63:0] value);
    int first = byte_offset(operand);
    for (int i = 0; i < (operand.wide ? 8 : 4); i++) line_data[8*(first+i)+:8] = value[8*i+:8];
    return line_data;
  endfunction

  // Expected results, in job order
  typedef struct {
    int line;
    logic [HomeTxnW-1:0] home_txn;
    logic [511:0] line_after;
    dat_flit_t flit;
  } expect_t;

  expect_t done_q[$];
  expect_t flit_q[$];

  // Coverage
  int covered[5][2][2][16];
  int done_count = 0;
  int flit_count = 0;
  int accepted = 0;
  int ready_pct = 70;

  // Values near the ends of both ranges, so the compares cross the sign bit
  function automatic logic [63:0] pick_value();
    case ($urandom_range(9))
      0: return 64'h0;
      1: return 64'hffff_ffff_ffff_ffff;
      2: return 64'h7fff_ffff_ffff_ffff;
      3: return 64'h8000_0000_0000_0000;
      4: return 64'h0000_0000_7fff_ffff;
      5: return 64'h0000_0000_8000_0000;
      6: return 64'h0000_0000_ffff_ffff;
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  // Next job: a line with nothing in flight, and for every combination in
  // turn until all are covered
  int next_index = 0;

  task automatic make_job(output alu_job_t next);
    int line;
    int combo = next_index++;
    atomic_operand_t operand;
    req_op_e op;
    bit wide;
    do line = $urandom_range(Lines - 1); while (in_flight[line]);
    op = req_op_e'(int'(ReqAtomicAdd) + (combo % 5));
    wide = (combo / 5) % 2;
    operand.wide = wide;
    operand.signed_compare = (combo / 10) % 2;
    operand.offset = wide ? 6'(8 * ((combo / 20) % 8)) : 6'(4 * ((combo / 20) % 16));
    operand.offset = operand.offset | 6'($urandom_range(wide ? 7 : 3));
    operand.operand = pick_value();
    operand.compare = pick_value();
    if ($urandom_range(2) == 0) begin
      memory[line] = written_line(memory[line], operand, pick_value());
    end
    if (op == ReqAtomicCompare && $urandom_range(1)) begin
      operand.compare = read_value(line, operand) ^ (wide ? 64'h0 : (64'($urandom()) << 32));
    end
    next = '0;
    next.home_txn = HomeTxnW'($urandom_range(63));
    next.tgt = AgentIdW'($urandom_range(63));
    next.txn = TxnW'($urandom());
    next.op = op;
    next.write = $urandom_range(9) != 0;
    next.err = next.write ? RespOkay : resp_err_e'(2 + $urandom_range(1));
    next.buf_line = BufIdxW'(line);
    next.operand = operand;
  endtask

  // Handshakes at the clock edge, then the inputs of the next cycle
  bit drive_jobs = 0;
  int jobs_left = 0;
  longint first_accept = -1;
  longint last_accept = -1;
  longint cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // Read data appears in the cycle after the grant
      rd_data_valid <= rd_valid && rd_ready;
      if (rd_valid && rd_ready) rd_data <= memory[rd_idx][256*rd_beat+:256];

      // Buffer writes
      if (wr_valid && wr_ready) begin
        for (int b = 0; b < FlitBytes; b++) begin
          if (wr_mask[b]) memory[wr_idx][256*wr_beat+8*b+:8] = wr_data[8*b+:8];
        end
      end

      // Completion in job order, with the line as the reference left it
      if (done_valid) begin
        check(done_q.size() > 0, "done with no job in flight");
        if (done_q.size() > 0) begin
          expect_t want;
          want = done_q.pop_front();
          check(done_home_txn == want.home_txn, "done out of job order");
          check(memory[want.line] == want.line_after, $sformatf(
                "line %0d after its job: %h, expected %h", want.line, memory[want.line],
                want.line_after));
          in_flight[want.line] = 0;
          done_count++;
        end
      end

      // AtomicData in job order
      if (dat_valid && dat_ready) begin
        check(flit_q.size() > 0, "AtomicData with no job in flight");
        if (flit_q.size() > 0) begin
          expect_t want;
          want = flit_q.pop_front();
          check(dat_flit == want.flit, $sformatf("AtomicData %h, expected %h", dat_flit, want.flit));
          flit_count++;
        end
      end

      // Job accepted: the reference takes the line as it is now
      if (job_valid && job_ready) begin
        expect_t want;
        int line;
        logic [63:0] old;
        logic [63:0] value;
        line = int'(job.buf_line);
        old = read_value(line, job.operand);
        value = reference_new(job.op, old, job.operand.operand, job.operand.compare,
                              job.operand.wide, job.operand.signed_compare);
        want.line = line;
        want.home_txn = job.home_txn;
        want.line_after = job.write ? written_line(memory[line], job.operand, value) : memory[line];
        want.flit = '0;
        want.flit.node = job.tgt;
        want.flit.op = DatAtomicData;
        want.flit.txn = job.txn;
        want.flit.home_txn = job.home_txn;
        want.flit.state = StI;
        want.flit.err = job.err;
        want.flit.data = FlitW'(job.operand.wide ? old : {32'b0, old[31:0]});
        done_q.push_back(want);
        flit_q.push_back(want);
        in_flight[line] = 1;
        covered[int'(job.op)-int'(ReqAtomicAdd)][job.operand.wide][job.operand.signed_compare]
               [job.operand.wide ? job.operand.offset[5:3] : job.operand.offset[5:2]]++;
        if (first_accept < 0) first_accept = cycle;
        last_accept = cycle;
        accepted++;
        jobs_left--;
        job_valid <= 1'b0;
      end

      // Next inputs
      if (drive_jobs && jobs_left > 0 && (!job_valid || job_ready)) begin
        alu_job_t next;
        make_job(next);
        job <= next;
        job_valid <= 1'b1;
      end
      rd_ready  <= $urandom_range(99) < ready_pct;
      wr_ready  <= $urandom_range(99) < ready_pct;
      dat_ready <= $urandom_range(99) < ready_pct;
    end
  end

  task automatic run(int jobs);
    int waited = 0;
    jobs_left  = jobs;
    drive_jobs = 1;
    while ((jobs_left > 0 || busy || done_q.size() > 0 || flit_q.size() > 0) && waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    drive_jobs = 0;
    check(waited < Timeout, "jobs did not drain");
  endtask

  initial begin
    int seed;
    int missing = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int line = 0; line < Lines; line++) begin
      for (int word = 0; word < 16; word++) memory[line][32*word+:32] = $urandom();
      in_flight[line] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Every combination at least once, under random backpressure
    run(RandomJobs);
    for (int op = 0; op < 5; op++) begin
      for (int wide = 0; wide < 2; wide++) begin
        for (int signed_compare = 0; signed_compare < 2; signed_compare++) begin
          for (int slot = 0; slot < (wide ? 8 : 16); slot++) begin
            if (covered[op][wide][signed_compare][slot] == 0) missing++;
          end
        end
      end
    end
    check(missing == 0, $sformatf("%0d combinations of opcode, size, sign and offset not run",
                                  missing));
    check(accepted == RandomJobs && done_count == RandomJobs && flit_count == RandomJobs,
          $sformatf("accepted %0d, done %0d, AtomicData %0d of %0d jobs", accepted, done_count,
                    flit_count, RandomJobs));

    // Back to back with no backpressure: one job accepted every cycle
    ready_pct = 100;
    repeat (4) @(posedge clk);
    first_accept = -1;
    run(StreamJobs);
    check(last_accept - first_accept == StreamJobs - 1, $sformatf(
          "%0d jobs accepted over %0d cycles", StreamJobs, last_accept - first_accept + 1));

    $display("%0d jobs, %0d passed, %0d failed", RandomJobs + StreamJobs, passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
