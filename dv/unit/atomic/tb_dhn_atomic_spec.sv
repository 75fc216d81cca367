// Far-atomics ALU against the interface specification's function
module tb_dhn_atomic_spec;

  import dhn_pkg::*;
  import dhn_atomic_spec_pkg::line_t;

  localparam int unsigned Lines = 64;
  localparam int unsigned Entries = 64;
  localparam int unsigned IdxW = BufIdxW;
  localparam int unsigned DrainCycles = 200;

  // Corner values for the old value and the operand
  localparam logic [63:0] Corners[14] = '{
      64'h0000_0000_0000_0000,
      64'h0000_0000_0000_0001,
      64'hffff_ffff_ffff_ffff,
      64'h8000_0000_0000_0000,
      64'h7fff_ffff_ffff_ffff,
      64'h8000_0000_0000_0001,
      64'h7fff_ffff_ffff_fffe,
      64'h0000_0000_ffff_ffff,
      64'h0000_0001_0000_0000,
      64'h0000_0000_7fff_ffff,
      64'h0000_0000_8000_0000,
      64'hffff_ffff_8000_0000,
      64'h0000_0000_8000_0001,
      64'hffff_ffff_7fff_ffff
  };

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT ports
  logic job_valid;
  alu_job_t job;
  logic job_ready;
  logic rd_valid;
  logic rd_ready;
  logic [IdxW-1:0] rd_idx;
  logic rd_beat;
  logic rd_data_valid;
  logic [FlitW-1:0] rd_data;
  logic wr_valid;
  logic wr_ready;
  logic [IdxW-1:0] wr_idx;
  logic wr_beat;
  logic [FlitBytes-1:0] wr_mask;
  logic [FlitW-1:0] wr_data;
  logic done_valid;
  logic [HomeTxnW-1:0] done_home_txn;
  logic dat_valid;
  dat_flit_t dat_flit;
  logic dat_ready;
  logic busy;
  logic track;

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

  // Buffer model and jobs in flight
  line_t buffer[Lines];
  bit line_busy[Lines];
  bit entry_busy[Entries];
  bit entry_done[Entries];
  bit entry_sent[Entries];
  int unsigned entry_line[Entries];
  bit entry_write[Entries];
  line_t entry_expected_line[Entries];
  dat_flit_t entry_expected_flit[Entries];

  // The formal proof's properties, on the same ALU
  dhn_atomic_check u_formal_check (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_valid_i    (job_valid),
      .job_i          (job),
      .job_ready_o    (job_ready),
      .job_line_i     (buffer[job.buf_line]),
      .buf_rd_valid_o (rd_valid),
      .buf_rd_ready_i (rd_ready),
      .buf_rd_idx_o   (rd_idx),
      .buf_rd_beat_o  (rd_beat),
      .buf_wr_valid_o (wr_valid),
      .buf_wr_ready_i (wr_ready),
      .buf_wr_idx_o   (wr_idx),
      .buf_wr_beat_o  (wr_beat),
      .buf_wr_mask_o  (wr_mask),
      .buf_wr_data_o  (wr_data),
      .done_valid_o   (done_valid),
      .done_home_txn_o(done_home_txn),
      .dat_valid_o    (dat_valid),
      .dat_flit_o     (dat_flit),
      .dat_ready_i    (dat_ready),
      .track_i        (track)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned accepted = 0;
  int unsigned completed = 0;
  int unsigned in_flight = 0;
  int unsigned cases[string];

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL t=%0t %s", $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  function automatic void count(string name);
    if (cases.exists(name)) cases[name]++;
    else cases[name] = 1;
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [63:0] pick_value();
    return $urandom_range(1) != 0 ? Corners[$urandom_range(13)] : random64();
  endfunction

  function automatic int free_line();
    int unsigned start;
    start = $urandom_range(Lines - 1);
    for (int unsigned k = 0; k < Lines; k++) begin
      if (!line_busy[(start+k)%Lines]) return int'((start + k) % Lines);
    end
    return -1;
  endfunction

  function automatic int free_entry();
    int unsigned start;
    start = $urandom_range(Entries - 1);
    for (int unsigned k = 0; k < Entries; k++) begin
      if (!entry_busy[(start+k)%Entries]) return int'((start + k) % Entries);
    end
    return -1;
  endfunction

  // Note what a job exercises, so that a missing case fails the test
  function automatic void classify(alu_job_t next, logic [63:0] old);
    logic [63:0] mask;
    logic [63:0] operand;
    logic [64:0] sum;
    mask = dhn_atomic_spec_pkg::size_mask(next.operand.wide);
    operand = next.operand.operand & mask;
    sum = {1'b0, old} + {1'b0, operand};
    if (!next.write) begin
      count("error, no write");
      return;
    end
    count($sformatf("%s %0d-bit", next.op.name(), next.operand.wide ? 64 : 32));
    case (next.op)
      ReqAtomicAdd: begin
        if (next.operand.wide && ({1'b0, old[31:0]} + {1'b0, operand[31:0]}) >= 33'h1_0000_0000) begin
          count("add carry into bit 32");
        end
        if (next.operand.wide && sum[64]) count("add 64-bit wrap");
        if (!next.operand.wide && sum[32]) count("add 32-bit wrap");
      end
      ReqAtomicCompare: begin
        if (((old ^ next.operand.compare) & mask) == '0) count("compare equal");
        else count("compare unequal");
        if (!next.operand.wide && old[31:0] == next.operand.compare[31:0]
            && next.operand.compare[63:32] != '0) begin
          count("compare equal, upper half ignored");
        end
      end
      ReqAtomicMin, ReqAtomicMax: begin
        if (next.operand.signed_compare && (operand[next.operand.wide ? 63 : 31]
                                            != old[next.operand.wide ? 63 : 31])) begin
          count(next.operand.wide ? "signed sign differs 64-bit" : "signed sign differs 32-bit");
        end
        if (!next.operand.signed_compare && (operand[next.operand.wide ? 63 : 31]
                                             != old[next.operand.wide ? 63 : 31])) begin
          count(
              next.operand.wide ? "unsigned top bit differs 64-bit" :
                                    "unsigned top bit differs 32-bit");
        end
        if (operand == old) count("min or max equal");
      end
      default: ;
    endcase
  endfunction

  // One job on a free line and a free entry, with corner operands half the time
  task automatic make_job(int unsigned number, output bit made);
    int line;
    int entry;
    alu_job_t next;
    logic [63:0] old;
    logic [5:0] slot;
    line_t content;

    made  = 1'b0;
    line  = free_line();
    entry = free_entry();
    if (line < 0 || entry < 0) return;

    next = '0;
    next.home_txn = HomeTxnW'(entry);
    next.tgt = AgentIdW'($urandom);
    next.txn = TxnW'($urandom);
    case ($urandom_range(
        4
    ))
      0: next.op = ReqAtomicAdd;
      1: next.op = ReqAtomicSwap;
      2: next.op = ReqAtomicCompare;
      3: next.op = ReqAtomicMin;
      default: next.op = ReqAtomicMax;
    endcase
    next.write = $urandom_range(9) != 0;
    next.err = next.write ? RespOkay : ($urandom_range(1) != 0 ? RespSlvErr : RespDecErr);
    next.buf_line = IdxW'(line);
    next.operand.wide = 1'($urandom_range(1));
    next.operand.signed_compare = 1'($urandom_range(1));
    next.operand.offset = 6'(number);
    next.operand.operand = pick_value();

    // Old value placed at the aligned slot, the rest of the line random
    for (int unsigned word = 0; word < 16; word++) content[32*word+:32] = $urandom;
    old  = pick_value();
    slot = dhn_atomic_spec_pkg::operand_byte(next.operand.wide, next.operand.offset);
    if (next.operand.wide) content[8*slot+:64] = old;
    else content[8*slot+:32] = old[31:0];
    buffer[line] = content;
    old = dhn_atomic_spec_pkg::old_value(content, next.operand.wide, next.operand.offset);

    // Equal compares keep random upper bits, which a 32-bit compare ignores
    case ($urandom_range(
        2
    ))
      0: next.operand.compare = next.operand.wide ? old : {$urandom, old[31:0]};
      1: next.operand.compare = old ^ (64'd1 << $urandom_range(next.operand.wide ? 63 : 31));
      default: next.operand.compare = random64();
    endcase

    classify(next, old);
    job  = next;
    made = 1'b1;
  endtask

  function automatic void accept(alu_job_t taken);
    int unsigned entry;
    logic [63:0] old;
    entry = int'(taken.home_txn);
    check(!entry_busy[entry], $sformatf("job accepted for busy entry %0d", entry));
    old = dhn_atomic_spec_pkg::old_value(buffer[taken.buf_line], taken.operand.wide,
                                         taken.operand.offset);
    entry_busy[entry] = 1'b1;
    entry_done[entry] = 1'b0;
    entry_sent[entry] = 1'b0;
    entry_line[entry] = int'(taken.buf_line);
    entry_write[entry] = taken.write;
    entry_expected_line[entry] = taken.write ? dhn_atomic_spec_pkg::new_line(
        buffer[taken.buf_line],
        taken.op,
        taken.operand.wide,
        taken.operand.signed_compare,
        taken.operand.offset,
        taken.operand.operand,
        taken.operand.compare
    ) : buffer[taken.buf_line];
    entry_expected_flit[entry] = '0;
    entry_expected_flit[entry].node = taken.tgt;
    entry_expected_flit[entry].op = DatAtomicData;
    entry_expected_flit[entry].txn = taken.txn;
    entry_expected_flit[entry].home_txn = taken.home_txn;
    entry_expected_flit[entry].state = StI;
    entry_expected_flit[entry].err = taken.err;
    entry_expected_flit[entry].data = FlitW'(old);
    line_busy[taken.buf_line] = 1'b1;
    accepted++;
    in_flight++;
  endfunction

  function automatic void finish_if_complete(int unsigned entry);
    if (entry_done[entry] && entry_sent[entry]) begin
      entry_busy[entry] = 1'b0;
      line_busy[entry_line[entry]] = 1'b0;
      completed++;
      in_flight--;
    end
  endfunction

  function automatic int entry_of_line(int unsigned line);
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (entry_busy[entry] && entry_line[entry] == line) return int'(entry);
    end
    return -1;
  endfunction

  // Handshakes seen at a rising edge
  function automatic void observe();
    int entry;

    if (wr_valid && wr_ready) begin
      entry = entry_of_line(int'(wr_idx));
      check(entry >= 0 && entry_write[entry] && !entry_done[entry], $sformatf(
            "buffer write to line %0d, which has no job that writes", wr_idx));
      for (int unsigned byte_idx = 0; byte_idx < FlitBytes; byte_idx++) begin
        if (wr_mask[byte_idx]) begin
          buffer[wr_idx][8*(FlitBytes*wr_beat+byte_idx)+:8] = wr_data[8*byte_idx+:8];
        end
      end
    end

    if (done_valid) begin
      entry = int'(done_home_txn);
      check(entry < Entries && entry_busy[entry] && !entry_done[entry], $sformatf(
            "done for entry %0d, which has no job waiting for it", done_home_txn));
      if (entry < Entries && entry_busy[entry] && !entry_done[entry]) begin
        check(buffer[entry_line[entry]] == entry_expected_line[entry], $sformatf(
              "entry %0d line %0d: %h, expected %h",
              entry,
              entry_line[entry],
              buffer[entry_line[entry]],
              entry_expected_line[entry]
              ));
        entry_done[entry] = 1'b1;
        finish_if_complete(entry);
      end
    end

    if (dat_valid && dat_ready) begin
      entry = int'(dat_flit.home_txn);
      check(entry < Entries && entry_busy[entry] && !entry_sent[entry], $sformatf(
            "AtomicData for entry %0d, which has no job waiting for it", entry));
      if (entry < Entries && entry_busy[entry] && !entry_sent[entry]) begin
        check(dat_flit == entry_expected_flit[entry], $sformatf(
              "entry %0d AtomicData %p, expected %p", entry, dat_flit, entry_expected_flit[entry]));
        entry_sent[entry] = 1'b1;
        finish_if_complete(entry);
      end
    end
  endfunction

  function automatic void forget_jobs();
    for (int unsigned entry = 0; entry < Entries; entry++) entry_busy[entry] = 1'b0;
    for (int unsigned line = 0; line < Lines; line++) line_busy[line] = 1'b0;
    in_flight = 0;
  endfunction

  // Ready probabilities in percent: full rate, light and heavy backpressure
  int unsigned job_pct;
  int unsigned ready_pct;
  int unsigned rd_pct;

  // Handshake state carried from one cycle to the next
  bit taken = 1'b0;
  bit rd_pending = 1'b0;
  logic [FlitW-1:0] rd_pending_data = '0;

  task automatic run(int unsigned cycles, bit offer, int unsigned reset_at);
    bit made;
    int unsigned number;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (taken) job_valid = 1'b0;
      rd_data_valid = rd_pending;
      rd_data = rd_pending ? rd_pending_data : {8{$urandom}};

      // Reset in mid-traffic, then a job in the first cycle after it
      if (cycle == reset_at) begin
        rst_n = 1'b0;
        job_valid = 1'b0;
        rd_data_valid = 1'b0;
        rd_pending = 1'b0;
        forget_jobs();
        for (int unsigned k = 0; k < 3; k++) begin
          #1;
          check(!job_ready && !done_valid && !dat_valid && !wr_valid && !rd_valid,
                "a port is active in reset");
          @(negedge clk);
        end
        rst_n  = 1'b1;
        number = accepted;
        make_job(number, made);
        job_valid = made;
        count("job in the first cycle after reset");
      end

      if (offer && !job_valid && $urandom_range(99) < job_pct) begin
        number = accepted;
        make_job(number, made);
        job_valid = made;
      end
      wr_ready = $urandom_range(99) < ready_pct;
      dat_ready = $urandom_range(99) < ready_pct;
      track = $urandom_range(3) == 0;
      #1;
      rd_ready = rd_valid && $urandom_range(99) < rd_pct;
      #1;
      if (job_valid && job_ready) accept(job);
      rd_pending = rd_valid && rd_ready;
      if (rd_pending) begin
        check(line_busy[rd_idx], $sformatf("buffer read of line %0d, which has no job", rd_idx));
        rd_pending_data = buffer[rd_idx][FlitW*rd_beat+:FlitW];
      end
      taken = job_valid && job_ready;
      observe();
      if ($test$plusargs("trace")) begin
        $display(
            "t=%0t job %b/%b line %0d rd %b/%b %0d.%0d data %b wr %b/%b %0d done %b %0d dat %b/%b",
            $time, job_valid, job_ready, job.buf_line, rd_valid, rd_ready, rd_idx, rd_beat,
            rd_data_valid, wr_valid, wr_ready, wr_idx, done_valid, done_home_txn, dat_valid,
            dat_ready);
      end
    end
  endtask

  initial begin
    int unsigned jobs;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 6000;
    rst_n = 1'b0;
    job_valid = 1'b0;
    job = '0;
    rd_ready = 1'b0;
    rd_data_valid = 1'b0;
    rd_data = '0;
    wr_ready = 1'b0;
    dat_ready = 1'b0;
    track = 1'b0;
    for (int unsigned line = 0; line < Lines; line++) buffer[line] = '0;
    forget_jobs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Full rate, light and heavy backpressure, then a reset in mid-traffic
    job_pct = 100;
    ready_pct = 100;
    rd_pct = 100;
    run(jobs / 4, 1'b1, '1);
    job_pct = 70;
    ready_pct = 90;
    rd_pct = 90;
    run(jobs / 2, 1'b1, jobs / 4);
    job_pct = 80;
    ready_pct = 40;
    rd_pct = 50;
    run(jobs, 1'b1, '1);

    // Drain
    ready_pct = 100;
    rd_pct = 100;
    run(DrainCycles, 1'b0, '1);
    check(in_flight == 0, $sformatf("%0d jobs still in flight after the drain", in_flight));
    check(completed > jobs / 2, $sformatf("only %0d jobs completed", completed));

    // Every case must have been reached
    begin
      automatic
      string
      needed[$] = '{
          "ReqAtomicAdd 32-bit",
          "ReqAtomicAdd 64-bit",
          "ReqAtomicSwap 32-bit",
          "ReqAtomicSwap 64-bit",
          "ReqAtomicCompare 32-bit",
          "ReqAtomicCompare 64-bit",
          "ReqAtomicMin 32-bit",
          "ReqAtomicMin 64-bit",
          "ReqAtomicMax 32-bit",
          "ReqAtomicMax 64-bit",
          "add carry into bit 32",
          "add 64-bit wrap",
          "add 32-bit wrap",
          "compare equal",
          "compare unequal",
          "compare equal, upper half ignored",
          "signed sign differs 32-bit",
          "signed sign differs 64-bit",
          "unsigned top bit differs 32-bit",
          "unsigned top bit differs 64-bit",
          "min or max equal",
          "error, no write",
          "job in the first cycle after reset"
      };
      foreach (needed[k]) begin
        check(cases.exists(needed[k]), $sformatf("case never reached: %s", needed[k]));
      end
    end
    foreach (cases[name]) $display("%-40s %0d", name, cases[name]);
    $display("%0d jobs accepted, %0d completed", accepted, completed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
