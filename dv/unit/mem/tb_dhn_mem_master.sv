// Memory master against an AXI slave that reorders, interleaves and stalls,
// with reads handed off at issue or in flight and reads sent from F5
`timescale 1ns / 1ps
module tb_dhn_mem_master;

  import dhn_pkg::*;

  localparam dhn_cfg_t CFG = DhnFullSmallCfg;
  localparam int unsigned Lines = CFG.BufLines;
  localparam int unsigned NumAddrs = 24;
  localparam int unsigned Cycles = 30000;
  localparam int unsigned ResetCycle = 17000;
  localparam int unsigned SlowDatCycles = 4000;
  localparam int unsigned AllSourceCycles = 6000;
  localparam logic [SliceIdW-1:0] SliceId = 3'd5;
  localparam int unsigned AckSlotW = clog2_min1(CFG.CompAckSlots);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  logic poc_job_valid = 1'b0;
  mem_job_t poc_job = '0;
  logic poc_job_ready;
  logic bi_job_valid = 1'b0;
  mem_job_t bi_job = '0;
  logic bi_job_ready;
  logic poc_done_valid;
  mem_done_t poc_done;
  logic bi_done_valid;
  mem_done_t bi_done;
  logic late_valid = 1'b0;
  mem_job_t late = '0;
  logic pipe_job_valid = 1'b0;
  mem_job_t pipe_job = '0;
  logic pipe_line_valid = 1'b0;
  logic [BufIdxW-1:0] pipe_line = '0;
  logic pipe_slot_valid = 1'b0;
  logic [AckSlotW-1:0] pipe_slot = '0;
  logic pipe_sent;
  logic pipe_sent_handoff;
  logic [BufIdxW-1:0] pipe_sent_line;
  logic dat_job_valid;
  dat_job_t dat_job;
  logic dat_job_ready = 1'b0;
  logic handoff_err_valid;
  resp_err_e handoff_err;
  logic [LineW-1:0] handoff_err_line;
  logic buf_wr_valid;
  logic buf_wr_ready = 1'b0;
  logic [BufIdxW-1:0] buf_wr_idx;
  logic buf_wr_beat;
  logic [FlitBytes-1:0] buf_wr_mask;
  logic [FlitW-1:0] buf_wr_data;
  logic buf_rd_valid;
  logic buf_rd_ready = 1'b0;
  logic [BufIdxW-1:0] buf_rd_idx;
  logic buf_rd_beat;
  logic buf_rd_data_valid = 1'b0;
  logic [FlitW-1:0] buf_rd_data = '0;
  mem_axi_req_t mem_req;
  mem_axi_rsp_t mem_rsp = '0;

  dhn_mem_master #(
      .CFG(CFG)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .slice_id_i         (SliceId),
      .poc_job_valid_i    (poc_job_valid),
      .poc_job_i          (poc_job),
      .poc_job_ready_o    (poc_job_ready),
      .bi_job_valid_i     (bi_job_valid),
      .bi_job_i           (bi_job),
      .bi_job_ready_o     (bi_job_ready),
      .late_valid_i       (late_valid),
      .late_i             (late),
      .poc_done_valid_o   (poc_done_valid),
      .poc_done_o         (poc_done),
      .bi_done_valid_o    (bi_done_valid),
      .bi_done_o          (bi_done),
      .pipe_job_valid_i   (pipe_job_valid),
      .pipe_job_i         (pipe_job),
      .pipe_line_valid_i  (pipe_line_valid),
      .pipe_line_i        (pipe_line),
      .pipe_slot_valid_i  (pipe_slot_valid),
      .pipe_slot_i        (pipe_slot),
      .pipe_sent_o        (pipe_sent),
      .pipe_sent_handoff_o(pipe_sent_handoff),
      .pipe_sent_line_o   (pipe_sent_line),
      .dat_job_valid_o    (dat_job_valid),
      .dat_job_o          (dat_job),
      .dat_job_ready_i    (dat_job_ready),
      .handoff_err_valid_o(handoff_err_valid),
      .handoff_err_o      (handoff_err),
      .handoff_err_line_o (handoff_err_line),
      .buf_wr_valid_o     (buf_wr_valid),
      .buf_wr_ready_i     (buf_wr_ready),
      .buf_wr_idx_o       (buf_wr_idx),
      .buf_wr_beat_o      (buf_wr_beat),
      .buf_wr_mask_o      (buf_wr_mask),
      .buf_wr_data_o      (buf_wr_data),
      .buf_rd_valid_o     (buf_rd_valid),
      .buf_rd_ready_i     (buf_rd_ready),
      .buf_rd_idx_o       (buf_rd_idx),
      .buf_rd_beat_o      (buf_rd_beat),
      .buf_rd_data_valid_i(buf_rd_data_valid),
      .buf_rd_data_i      (buf_rd_data),
      .mem_req_o          (mem_req),
      .mem_rsp_i          (mem_rsp)
  );

  // Results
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

  // Memory contents, filled lazily from a fixed pattern
  logic [LineBits-1:0] memory[logic [PaW-1:0]];

  function automatic logic [LineBits-1:0] seed_line(logic [PaW-1:0] addr);
    logic [LineBits-1:0] value;
    for (int unsigned word = 0; word < LineBits / 64; word++) begin
      value[word*64+:64] = {addr[31:0] ^ 32'h5a5a_0000, 32'(word) * 32'h0101_0101 + addr[47:16]};
    end
    return value;
  endfunction

  function automatic logic [LineBits-1:0] memory_line(logic [PaW-1:0] addr);
    if (!memory.exists(addr)) memory[addr] = seed_line(addr);
    return memory[addr];
  endfunction

  function automatic logic [PaW-1:0] line_addr(logic [LineW-1:0] line);
    return {line, SliceId, 6'b0};
  endfunction

  function automatic logic [LineBits-1:0] merge(logic [LineBits-1:0] old, logic [LineBits-1:0] data,
                                                logic [LineBytes-1:0] strb);
    logic [LineBits-1:0] value;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      value[byte_index*8+:8] = strb[byte_index] ? data[byte_index*8+:8] : old[byte_index*8+:8];
    end
    return value;
  endfunction

  function automatic resp_err_e random_resp();
    int unsigned pick = $urandom_range(99);
    if (pick < 5) return RespDecErr;
    if (pick < 15) return RespSlvErr;
    return RespOkay;
  endfunction

  function automatic resp_err_e worse(resp_err_e first, resp_err_e second);
    return (first > second) ? first : second;
  endfunction

  // Data buffer model
  logic [LineBits-1:0] buffer_line[Lines];
  logic read_pending = 1'b0;
  logic [BufIdxW-1:0] read_idx;
  logic read_beat;

  // Jobs in flight, by home transaction
  typedef struct {
    bit active;
    bit accepted;
    bit write;
    logic [LineW-1:0] line;
    int unsigned buf_line;
    logic [LineBytes-1:0] strb;
    logic [LineBits-1:0] expect_line;
    resp_err_e expect_err;
    bit bus_seen;
    int unsigned accept_cycle;
    bit handed;
    logic [AgentIdW-1:0] tgt;
    logic [TxnW-1:0] tag;
    line_state_e state;
    bit data_in;
    int unsigned sent_before;
  } job_rec_t;

  job_rec_t jobs[BiTxnBase+8];
  bit line_busy[Lines];
  bit addr_busy[NumAddrs];
  logic [LineW-1:0] addr_pool[NumAddrs];
  int unsigned w_beats_owed = 0;
  int unsigned cycle = 0;
  bit poc_job_taken = 0;
  bit bi_job_taken = 0;
  bit poc_ready_before = 0;
  bit bi_ready_before = 0;
  int unsigned both_taken = 0;

  // F5 side: the line picked ahead and the CompAck slot kept for F5 reads are
  // registers that are refilled at the edge after pipe_sent, as the data
  // buffer and the CompAck table do. A slot is a transaction number here.
  bit txn_held[BiTxnBase];
  bit pipe_line_stale = 0;
  bit pipe_slot_stale = 0;
  int pipe_txn = -1;
  bit pipe_expect = 0;
  int pipe_expect_txn = -1;
  bit pipe_expect_handoff = 0;
  int unsigned pipe_expect_line = 0;
  int unsigned pipe_offered = 0;
  int unsigned pipe_taken = 0;
  int unsigned pipe_refused = 0;
  int unsigned pipe_beside_poc = 0;
  int unsigned pipe_beside_bi = 0;
  int unsigned pipe_credit_refused = 0;

  // Slave state
  typedef struct {
    int unsigned id;
    logic [PaW-1:0] addr;
    int unsigned due;
    int unsigned beat;
    resp_err_e worst;
  } pending_read_t;

  typedef struct {
    int unsigned id;
    logic [PaW-1:0] addr;
  } pending_aw_t;

  typedef struct {
    int unsigned id;
    int unsigned due;
    resp_err_e   resp;
  } pending_b_t;

  pending_read_t reads[$];
  pending_aw_t aws[$];
  mem_w_t wbeats[$];
  pending_b_t bresps[$];
  int r_current = -1;
  int b_current = -1;
  int unsigned reads_at_bus = 0;
  int unsigned writes_at_bus = 0;
  int unsigned max_reads_at_bus = 0;
  int unsigned max_writes_at_bus = 0;
  int unsigned interleaved = 0;
  int unsigned reordered = 0;
  int unsigned errors_seen = 0;
  int unsigned done_reads = 0;
  int unsigned done_writes = 0;
  int unsigned handed_at_issue = 0;
  int unsigned handed_late = 0;
  int unsigned handed_sent = 0;
  int unsigned handed_errors = 0;
  int unsigned handed_lost = 0;
  int unsigned most_overtaken = 0;
  int unsigned last_r_id = 0;
  bit last_r_first = 0;
  int unsigned last_ar_id = 0;

  // Traffic knobs
  int unsigned job_pct = 40;
  int unsigned handoff_pct = 30;
  int unsigned ready_pct = 75;
  int unsigned dat_ready_pct = 75;
  int unsigned max_latency = 40;
  int unsigned bi_pct = 0;
  int unsigned pipe_pct = 0;
  int unsigned pipe_refill_pct = 100;
  int unsigned ar_hold_pct = 0;
  int unsigned ar_hold_left = 0;

  function automatic void reset_models();
    foreach (jobs[txn]) jobs[txn].active = 0;
    foreach (line_busy[line]) line_busy[line] = 0;
    foreach (addr_busy[index]) addr_busy[index] = 0;
    w_beats_owed = 0;
    reads.delete();
    aws.delete();
    wbeats.delete();
    bresps.delete();
    r_current = -1;
    b_current = -1;
    reads_at_bus = 0;
    writes_at_bus = 0;
    read_pending = 0;
    poc_job_taken = 0;
    bi_job_taken = 0;
    foreach (txn_held[txn]) txn_held[txn] = 0;
    pipe_line_valid = 0;
    pipe_slot_valid = 0;
    pipe_job_valid = 0;
    pipe_line_stale = 0;
    pipe_slot_stale = 0;
    pipe_expect = 0;
  endfunction

  // New job on one input, if a line, an address and a transaction are free
  function automatic bit new_job(bit from_bi, bit force_write, bit force_read,
                                 output mem_job_t job);
    int unsigned txn;
    int unsigned buf_line;
    int unsigned addr_index;
    int unsigned base;
    int unsigned span;
    bit found;
    base  = from_bi ? BiTxnBase : 0;
    span  = from_bi ? 8 : BiTxnBase;
    found = 0;
    for (int unsigned tries = 0; tries < 8 && !found; tries++) begin
      txn   = base + $urandom_range(span - 1);
      found = !jobs[txn].active && (from_bi || !txn_held[txn]);
    end
    if (!found) return 0;
    found = 0;
    for (int unsigned tries = 0; tries < 8 && !found; tries++) begin
      buf_line = $urandom_range(Lines - 1);
      found = !line_busy[buf_line];
    end
    if (!found) return 0;
    found = 0;
    for (int unsigned tries = 0; tries < 8 && !found; tries++) begin
      addr_index = $urandom_range(NumAddrs - 1);
      found = !addr_busy[addr_index];
    end
    if (!found) return 0;

    jobs[txn].active = 1;
    jobs[txn].accepted = 0;
    jobs[txn].bus_seen = 0;
    jobs[txn].expect_err = RespOkay;
    jobs[txn].data_in = 0;
    jobs[txn].write = force_write || (!force_read && $urandom_range(99) < 35);
    jobs[txn].line = addr_pool[addr_index];
    jobs[txn].buf_line = buf_line;
    jobs[txn].strb = '1;
    line_busy[buf_line] = 1;
    addr_busy[addr_index] = 1;
    if (jobs[txn].write) begin
      // Data already in the buffer, strobes full or random
      for (int unsigned word = 0; word < LineBits / 32; word++) begin
        buffer_line[buf_line][word*32+:32] = $urandom();
      end
      if ($urandom_range(1)) jobs[txn].strb = {$urandom(), $urandom()};
      jobs[txn].expect_line =
          merge(memory_line(line_addr(jobs[txn].line)), buffer_line[buf_line], jobs[txn].strb);
    end else begin
      jobs[txn].expect_line = memory_line(line_addr(jobs[txn].line));
    end

    // A handed-off read names slot txn, so slots never collide
    jobs[txn].handed = 0;
    jobs[txn].tgt = AgentIdW'($urandom());
    jobs[txn].tag = TxnW'($urandom());
    jobs[txn].state = line_state_e'($urandom_range(3));
    job = '0;
    job.home_txn = HomeTxnW'(txn);
    if (!from_bi && !jobs[txn].write && $urandom_range(99) < handoff_pct) begin
      jobs[txn].handed = 1;
      job.home_txn = HomeTxnW'(CompAckTxnBase + txn);
      job.handoff = 1'b1;
      job.tgt = jobs[txn].tgt;
      job.txn = jobs[txn].tag;
      job.state = jobs[txn].state;
    end
    job.write = jobs[txn].write;
    job.line = jobs[txn].line;
    job.buf_line = BufIdxW'(buf_line);
    job.strb = jobs[txn].strb;
    return 1;
  endfunction

  // Read offered by F5 in this cycle. A hand-off names the slot register's
  // transaction, any other read a free transaction of its own.
  function automatic bit new_pipe_job(output mem_job_t job, output int txn_out);
    int unsigned txn;
    int unsigned addr_index;
    bit handoff;
    bit found;
    handoff = $urandom_range(99) < 70;
    found = 0;
    if (handoff) begin
      txn = pipe_txn;
      found = pipe_txn >= 0;
    end else begin
      for (int unsigned tries = 0; tries < 8 && !found; tries++) begin
        txn   = $urandom_range(BiTxnBase - 1);
        found = !jobs[txn].active && !txn_held[txn];
      end
    end
    if (!found) return 0;
    found = 0;
    for (int unsigned tries = 0; tries < 8 && !found; tries++) begin
      addr_index = $urandom_range(NumAddrs - 1);
      found = !addr_busy[addr_index];
    end
    if (!found) return 0;
    job = '0;
    job.home_txn = HomeTxnW'(txn);
    job.line = addr_pool[addr_index];
    job.buf_line = BufIdxW'($urandom());
    job.handoff = handoff;
    job.tgt = AgentIdW'($urandom());
    job.txn = TxnW'($urandom());
    job.state = $urandom_range(1) ? StSC : StUC;
    txn_out = int'(txn);
    return 1;
  endfunction

  // The read is taken: it becomes a job of its transaction on the line
  // register's line
  function automatic void take_pipe_job(int unsigned txn);
    for (int unsigned index = 0; index < NumAddrs; index++) begin
      if (addr_pool[index] == pipe_job.line) addr_busy[index] = 1;
    end
    jobs[txn].active = 1;
    jobs[txn].accepted = 1;
    jobs[txn].accept_cycle = cycle;
    jobs[txn].bus_seen = 0;
    jobs[txn].expect_err = RespOkay;
    jobs[txn].data_in = 0;
    jobs[txn].write = 0;
    jobs[txn].line = pipe_job.line;
    jobs[txn].buf_line = int'(pipe_line);
    jobs[txn].strb = '1;
    jobs[txn].expect_line = memory_line(line_addr(pipe_job.line));
    jobs[txn].handed = pipe_job.handoff;
    jobs[txn].tgt = pipe_job.tgt;
    jobs[txn].tag = pipe_job.txn;
    jobs[txn].state = pipe_job.state;
  endfunction

  function automatic void finish_job(int unsigned txn);
    for (int unsigned index = 0; index < NumAddrs; index++) begin
      if (addr_pool[index] == jobs[txn].line) addr_busy[index] = 0;
    end
    line_busy[jobs[txn].buf_line] = 0;
    jobs[txn].active = 0;
  endfunction

  // Matching bus transfer for an id
  function automatic int find_job(int unsigned id, bit write, bit bus_seen);
    foreach (jobs[txn]) begin
      if (jobs[txn].active && jobs[txn].accepted && jobs[txn].buf_line == id
          && jobs[txn].write == write && jobs[txn].bus_seen == bus_seen) begin
        return txn;
      end
    end
    return -1;
  endfunction

  function automatic void check_ax(mem_ax_t ax, bit write);
    int txn;
    check(ax.len == 8'd1 && ax.size == 3'd5 && ax.burst == 2'b01, $sformatf(
          "burst fields len %0d size %0d burst %0d", ax.len, ax.size, ax.burst));
    check(ax.addr[8:6] == SliceId && ax.addr[5:0] == '0, $sformatf("addr %h", ax.addr));
    txn = find_job(ax.id, write, 0);
    check(txn >= 0, $sformatf("%s id %0d without a job", write ? "AW" : "AR", ax.id));
    if (txn >= 0) begin
      check(ax.addr == line_addr(jobs[txn].line), $sformatf("addr %h for txn %0d", ax.addr, txn));
      jobs[txn].bus_seen = 1;
    end
  endfunction

  function automatic void check_done(mem_done_t done, bit bi_side);
    int unsigned txn = done.home_txn;
    check((txn >= BiTxnBase) == bi_side, $sformatf("done txn %0d on the wrong side", txn));
    check(txn < BiTxnBase + 8, $sformatf("done names home_txn %0d", txn));
    if (txn >= BiTxnBase + 8) return;
    check(jobs[txn].active && jobs[txn].accepted, $sformatf("done for idle txn %0d", txn));
    check(!jobs[txn].handed, $sformatf("done for handed-off read txn %0d", txn));
    if (!jobs[txn].active) return;
    check(jobs[txn].bus_seen, $sformatf("done before the bus for txn %0d", txn));
    check(done.write == jobs[txn].write, $sformatf("done write flag txn %0d", txn));
    check(done.err == jobs[txn].expect_err, $sformatf(
          "done err %0d want %0d txn %0d", done.err, jobs[txn].expect_err, txn));
    if (jobs[txn].write) begin
      check(memory[line_addr(jobs[txn].line)] == jobs[txn].expect_line, $sformatf(
            "memory after write txn %0d", txn));
      done_writes++;
    end else begin
      check(buffer_line[jobs[txn].buf_line] == jobs[txn].expect_line, $sformatf(
            "buffer line %0d after read txn %0d", jobs[txn].buf_line, txn));
      done_reads++;
    end
    finish_job(txn);
  endfunction

  // Inputs for this cycle
  task automatic drive(bit allow_jobs);
    mem_job_t job;

    // Jobs hold until taken
    poc_ready_before = poc_job_ready;
    bi_ready_before = bi_job_ready;
    if (poc_job_taken) poc_job_valid = 0;
    if (bi_job_taken) bi_job_valid = 0;
    poc_job_taken = 0;
    bi_job_taken  = 0;
    if (!poc_job_valid && allow_jobs && $urandom_range(99) < job_pct) begin
      if (new_job(0, 0, 0, job)) begin
        poc_job_valid = 1;
        poc_job = job;
      end
    end
    if (!bi_job_valid && allow_jobs && $urandom_range(99) < (bi_pct > 0 ? bi_pct : job_pct / 4)) begin
      if (new_job(1, 0, 0, job)) begin
        bi_job_valid = 1;
        bi_job = job;
      end
    end

    // Line and slot registers of the F5 side, refilled a cycle after a take
    if (pipe_line_stale) begin
      pipe_line_valid = 0;
      pipe_line_stale = 0;
    end
    if (pipe_slot_stale) begin
      pipe_slot_valid = 0;
      pipe_slot_stale = 0;
      pipe_txn = -1;
    end
    if (!pipe_line_valid && allow_jobs && $urandom_range(99) < pipe_refill_pct) begin
      for (int unsigned tries = 0; tries < 8 && !pipe_line_valid; tries++) begin
        int unsigned buf_line = $urandom_range(Lines - 1);
        if (!line_busy[buf_line]) begin
          line_busy[buf_line] = 1;
          pipe_line_valid = 1;
          pipe_line = BufIdxW'(buf_line);
        end
      end
    end
    if (!pipe_slot_valid && allow_jobs && $urandom_range(99) < pipe_refill_pct) begin
      for (int unsigned tries = 0; tries < 8 && !pipe_slot_valid; tries++) begin
        int unsigned txn = $urandom_range(BiTxnBase - 1);
        if (!jobs[txn].active && !txn_held[txn] && txn < (1 << AckSlotW)) begin
          txn_held[txn] = 1;
          pipe_slot_valid = 1;
          pipe_slot = AckSlotW'(txn);
          pipe_txn = int'(txn);
        end
      end
    end

    // A read from F5 is offered for one cycle only, because F5 cannot wait
    pipe_job_valid = 0;
    if (allow_jobs && $urandom_range(99) < pipe_pct) begin
      mem_job_t job;
      int txn;
      if (new_pipe_job(job, txn)) begin
        pipe_job_valid = 1;
        pipe_job = job;
        pipe_expect_txn = txn;
      end
    end

    // Hand-off of a read in flight, never of one whose completion is out now
    late_valid = 0;
    if (allow_jobs && $urandom_range(99) < 10) begin
      int candidates[$];
      for (int unsigned txn = 0; txn < BiTxnBase; txn++) begin
        if (jobs[txn].active && jobs[txn].accepted && !jobs[txn].write && !jobs[txn].handed
            && !(poc_done_valid && int'(poc_done.home_txn) == txn)) begin
          candidates.push_back(txn);
        end
      end
      if (candidates.size() > 0) begin
        int unsigned txn = candidates[$urandom_range(candidates.size() - 1)];
        late = '0;
        late.home_txn = HomeTxnW'(CompAckTxnBase + txn);
        late.line = jobs[txn].line;
        late.buf_line = BufIdxW'(jobs[txn].buf_line);
        late.handoff = 1'b1;
        late.tgt = jobs[txn].tgt;
        late.txn = jobs[txn].tag;
        late.state = jobs[txn].state;
        late_valid = 1;
      end
    end
    dat_job_ready = $urandom_range(99) < dat_ready_pct;

    // Buffer ports
    buf_wr_ready = $urandom_range(99) < ready_pct;
    buf_rd_ready = $urandom_range(99) < ready_pct;
    buf_rd_data_valid = read_pending;
    if (read_pending) buf_rd_data = buffer_line[read_idx][read_beat*FlitW+:FlitW];

    // Slave ready signals
    // ARREADY may also be held low in long bursts
    if (ar_hold_left == 0 && $urandom_range(999) < ar_hold_pct) ar_hold_left = 20 + $urandom_range(80);
    if (ar_hold_left > 0) ar_hold_left--;
    mem_rsp.ar_ready = ar_hold_left == 0 && $urandom_range(99) < ready_pct;
    mem_rsp.aw_ready = $urandom_range(99) < ready_pct;
    mem_rsp.w_ready  = $urandom_range(99) < ready_pct;

    // Read data: any due read, one beat at a time, held until taken
    if (r_current < 0 && reads.size() > 0) begin
      int candidates[$];
      foreach (reads[index]) if (reads[index].due <= cycle) candidates.push_back(index);
      if (candidates.size() > 0) begin
        r_current = candidates[$urandom_range(candidates.size()-1)];
        mem_rsp.r.id = MemAxiIdW'(reads[r_current].id);
        mem_rsp.r.data = memory_line(reads[r_current].addr) [reads[r_current].beat*FlitW+:FlitW];
        mem_rsp.r.resp = random_resp();
        mem_rsp.r.last = reads[r_current].beat == 1;
      end
    end
    mem_rsp.r_valid = r_current >= 0;

    // Write responses in any order
    if (b_current < 0 && bresps.size() > 0) begin
      int candidates[$];
      foreach (bresps[index]) if (bresps[index].due <= cycle) candidates.push_back(index);
      if (candidates.size() > 0) begin
        b_current = candidates[$urandom_range(candidates.size()-1)];
        mem_rsp.b.id = MemAxiIdW'(bresps[b_current].id);
        mem_rsp.b.resp = bresps[b_current].resp;
      end
    end
    mem_rsp.b_valid = b_current >= 0;
  endtask

  // Transfers of this cycle, seen just before the edge
  task automatic observe();
    int txn;

    if (poc_job_valid && poc_job_ready) begin
      int unsigned txn = poc_job.handoff ? poc_job.home_txn - CompAckTxnBase : poc_job.home_txn;
      jobs[txn].accepted = 1;
      jobs[txn].accept_cycle = cycle;
      if (poc_job.write) w_beats_owed += 2;
      poc_job_taken = 1;
    end
    if (bi_job_valid && bi_job_ready) begin
      jobs[bi_job.home_txn].accepted = 1;
      jobs[bi_job.home_txn].accept_cycle = cycle;
      if (bi_job.write) w_beats_owed += 2;
      bi_job_taken = 1;
    end
    if (poc_job_valid && poc_job_ready && bi_job_valid && bi_job_ready) both_taken++;

    // Each job port's ready comes from its own queue, so this cycle's inputs
    // never change it
    check(poc_job_ready == poc_ready_before && bi_job_ready == bi_ready_before,
          "a job ready changed with the inputs of its cycle");

    // F5 side. The take is announced a cycle later, and the line and the slot
    // registers go stale for that cycle.
    check(pipe_sent == pipe_expect, $sformatf("read from F5 %s", pipe_expect ? "not sent"
          : "sent unexpectedly"));
    if (pipe_expect && pipe_sent) begin
      check(pipe_sent_handoff == pipe_expect_handoff && int'(pipe_sent_line) == pipe_expect_line,
            "sent flags of a read from F5");
    end
    if (pipe_sent) begin
      pipe_line_stale = 1;
      if (pipe_sent_handoff) pipe_slot_stale = 1;
    end
    pipe_expect = 0;
    if (pipe_job_valid) begin
      // The master takes the read with a line, a slot if it hands off, a
      // place in its queue, and not in the cycle after a take
      bit room = u_dut.pipe_room_q;
      bit want = pipe_line_valid && !pipe_sent && (!pipe_job.handoff || pipe_slot_valid);
      pipe_offered++;
      if (want && room) begin
        int unsigned txn = pipe_job.handoff ? int'(pipe_slot) : pipe_expect_txn;
        take_pipe_job(txn);
        if (pipe_job.handoff) begin
          check(txn == pipe_expect_txn, "hand-off slot of a read from F5");
          txn_held[txn] = 0;
          handed_at_issue++;
        end
        pipe_expect = 1;
        pipe_expect_handoff = pipe_job.handoff;
        pipe_expect_line = int'(pipe_line);
        pipe_taken++;
        if (poc_job_valid && poc_job_ready) pipe_beside_poc++;
        if (bi_job_valid && bi_job_ready) pipe_beside_bi++;
      end else begin
        pipe_refused++;
        if (want) pipe_credit_refused++;
      end
    end

    // Completions (registered, so they never see this cycle's bus)
    if (poc_done_valid) check_done(poc_done, 0);
    if (bi_done_valid) check_done(bi_done, 1);
    if (late_valid) begin
      jobs[late.home_txn - CompAckTxnBase].handed = 1;
      handed_late++;
    end
    if (poc_job_valid && poc_job_ready && poc_job.handoff) handed_at_issue++;

    // CompData of handed-off reads, from the line the read filled
    if (handoff_err_valid) begin
      bit known = 0;
      foreach (jobs[txn]) begin
        if (jobs[txn].active && jobs[txn].handed && jobs[txn].line == handoff_err_line
            && jobs[txn].expect_err == handoff_err) known = 1;
      end
      check(known && handoff_err inside {RespSlvErr, RespDecErr}, $sformatf(
            "error %0d logged for line %h", handoff_err, handoff_err_line));
      handed_errors++;
    end
    if (dat_job_valid && dat_job_ready) begin
      int txn = int'(dat_job.home_txn) - int'(CompAckTxnBase);
      check(txn >= 0 && txn < BiTxnBase, $sformatf("CompData names home_txn %0d", dat_job.home_txn));
      if (txn >= 0 && txn < BiTxnBase) begin
        check(jobs[txn].active && jobs[txn].handed && jobs[txn].bus_seen
                && find_job(jobs[txn].buf_line, 0, 1) == txn,
              $sformatf("CompData for txn %0d that is not a handed-off read", txn));
        check(dat_job.tgt == jobs[txn].tgt && dat_job.txn == jobs[txn].tag
                && dat_job.state == jobs[txn].state && dat_job.op == DatCompData
                && int'(dat_job.buf_line) == jobs[txn].buf_line && dat_job.free_after
                && !dat_job.single_flit && dat_job.err == jobs[txn].expect_err,
              $sformatf("CompData fields for txn %0d", txn));
        check(buffer_line[jobs[txn].buf_line] == jobs[txn].expect_line, $sformatf(
              "CompData for txn %0d before its line is in", txn));

        // Every other line can go once ahead of a ready line, and one job
        // may already wait in the register
        if (jobs[txn].data_in) begin
          int unsigned overtaken = handed_sent - jobs[txn].sent_before;
          check(overtaken <= Lines, $sformatf(
                "CompData for txn %0d overtaken %0d times after its data was in", txn, overtaken));
          if (overtaken > most_overtaken) most_overtaken = overtaken;
        end
        if (jobs[txn].active) finish_job(txn);
        handed_sent++;
        done_reads++;
      end
    end

    // Buffer ports
    read_pending = buf_rd_valid && buf_rd_ready;
    if (read_pending) begin
      read_idx  = buf_rd_idx;
      read_beat = buf_rd_beat;
    end
    if (buf_wr_valid && buf_wr_ready) begin
      check(buf_wr_mask == '1, "read data written with a partial mask");
      buffer_line[buf_wr_idx][buf_wr_beat*FlitW+:FlitW] = buf_wr_data;
      if (buf_wr_beat) begin
        txn = find_job(buf_wr_idx, 0, 1);
        if (txn >= 0 && jobs[txn].handed) begin
          jobs[txn].data_in = 1;
          jobs[txn].sent_before = handed_sent;
        end
      end
    end

    // AR
    if (mem_req.ar_valid && mem_rsp.ar_ready) begin
      check_ax(mem_req.ar, 0);
      reads.push_back('{id: mem_req.ar.id, addr: mem_req.ar.addr,
                      due: cycle + $urandom_range(max_latency), beat: 0, worst: RespOkay});
      if (last_ar_id != mem_req.ar.id && reads.size() > 1) reordered++;
      last_ar_id = mem_req.ar.id;
      reads_at_bus++;
      if (reads_at_bus > max_reads_at_bus) max_reads_at_bus = reads_at_bus;
      check(reads_at_bus <= CFG.MaxReads, $sformatf("%0d reads outstanding", reads_at_bus));
    end

    // R
    if (mem_rsp.r_valid && mem_req.r_ready) begin
      pending_read_t read = reads[r_current];
      if (read.beat == 0 && last_r_first && last_r_id != read.id) interleaved++;
      last_r_id = read.id;
      last_r_first = read.beat == 0;
      read.worst = worse(read.worst, mem_rsp.r.resp);
      if (mem_rsp.r.resp != RespOkay) errors_seen++;
      if (read.beat == 1) begin
        txn = find_job(read.id, 0, 1);
        check(txn >= 0, $sformatf("R for id %0d without a job", read.id));
        if (txn >= 0) jobs[txn].expect_err = read.worst;
        reads.delete(r_current);
        reads_at_bus--;
      end else begin
        read.beat = 1;
        reads[r_current] = read;
      end
      r_current = -1;
    end

    // AW and W, applied to memory once both are in
    if (mem_req.aw_valid && mem_rsp.aw_ready) begin
      check_ax(mem_req.aw, 1);
      aws.push_back('{id: mem_req.aw.id, addr: mem_req.aw.addr});
      writes_at_bus++;
      if (writes_at_bus > max_writes_at_bus) max_writes_at_bus = writes_at_bus;
      check(writes_at_bus <= CFG.MaxWrites, $sformatf("%0d writes outstanding", writes_at_bus));
    end
    if (mem_req.w_valid && mem_rsp.w_ready) begin
      check(w_beats_owed > 0, "W beat without a write job");
      if (w_beats_owed > 0) w_beats_owed--;
      wbeats.push_back(mem_req.w);
    end

    // W carries the lines in AW order, so each pair of beats belongs to the
    // oldest AW without data
    while (aws.size() > 0 && wbeats.size() >= 2) begin
      pending_aw_t aw = aws.pop_front();
      logic [LineBits-1:0] data;
      logic [LineBytes-1:0] strb;
      mem_w_t first = wbeats.pop_front();
      mem_w_t second = wbeats.pop_front();
      int aw_txn = find_job(aw.id, 1, 1);
      data = {second.data, first.data};
      strb = {second.strb, first.strb};
      check(!first.last && second.last, $sformatf("W last for id %0d", aw.id));
      check(aw_txn >= 0, $sformatf("AW id %0d without a job", aw.id));
      if (aw_txn >= 0) begin
        check(data == buffer_line[jobs[aw_txn].buf_line], $sformatf("W data txn %0d", aw_txn));
        check(strb == jobs[aw_txn].strb, $sformatf("W strobes txn %0d", aw_txn));
      end
      memory[aw.addr] = merge(memory_line(aw.addr), data, strb);
      bresps.push_back('{id: aw.id, due: cycle + $urandom_range(max_latency), resp: random_resp()
                       });
    end

    // B
    if (mem_rsp.b_valid && mem_req.b_ready) begin
      pending_b_t resp = bresps[b_current];
      txn = find_job(resp.id, 1, 1);
      check(txn >= 0, $sformatf("B for id %0d without a job", resp.id));
      if (txn >= 0) jobs[txn].expect_err = resp.resp;
      bresps.delete(b_current);
      b_current = -1;
      writes_at_bus--;
    end
  endtask

  task automatic run_cycles(int unsigned count, bit allow_jobs);
    repeat (count) begin
      @(negedge clk);
      drive(allow_jobs);
      #4;
      observe();
      cycle++;
    end
  endtask

  // Quiet the traffic and wait for everything to finish
  task automatic drain();
    int unsigned waited = 0;
    bit busy = 1;
    while (busy && waited < 2000) begin
      run_cycles(1, 0);
      waited++;
      busy = 0;
      foreach (jobs[txn]) if (jobs[txn].active) busy = 1;
    end
    check(!busy, "jobs still open after draining");
  endtask

  // Directed: one job on an idle master is on the bus in the next cycle
  task automatic latency_check(bit write);
    mem_job_t job;
    bit ok;
    int unsigned start;
    ready_pct = 100;
    drain();
    @(negedge clk);
    ok = new_job(0, write, !write, job);
    check(ok, "no free resources for the latency job");
    poc_job_valid = 1;
    poc_job = job;
    drive(0);
    #4;
    check(poc_job_ready, "idle master did not take the job");
    observe();
    start = cycle;
    cycle++;
    @(negedge clk);
    drive(0);
    #4;
    if (write)
      check(mem_req.aw_valid && mem_req.aw.id == job.buf_line, "AWVALID not in the next cycle");
    else check(mem_req.ar_valid && mem_req.ar.id == job.buf_line, "ARVALID not in the next cycle");
    observe();
    cycle++;
    drain();
    ready_pct = 75;
  endtask

  // Directed: a read from F5 on an idle master is on the bus in the next cycle
  task automatic latency_pipe();
    ready_pct = 100;
    drain();
    pipe_pct = 100;
    @(negedge clk);
    drive(1);
    pipe_pct = 0;
    #4;
    check(pipe_job_valid && pipe_line_valid && (pipe_slot_valid || !pipe_job.handoff),
          "no read from F5 offered for the latency check");
    observe();
    check(pipe_expect, "idle master did not take the read from F5");
    cycle++;
    @(negedge clk);
    drive(0);
    #4;
    check(mem_req.ar_valid && int'(mem_req.ar.id) == pipe_expect_line,
          "ARVALID not in the cycle after a read from F5");
    observe();
    cycle++;
    drain();
    ready_pct = 75;
  endtask

  initial begin
    foreach (addr_pool[index]) addr_pool[index] = LineW'({$urandom(), $urandom()});
    reset_models();
    repeat (3) @(negedge clk);

    // Nothing is accepted in reset
    mem_rsp.r_valid = 1'b1;
    mem_rsp.b_valid = 1'b1;
    #1;
    check(!mem_req.r_ready && !mem_req.b_ready, "ready in reset");
    check(!mem_req.ar_valid && !mem_req.aw_valid && !mem_req.w_valid, "valid in reset");
    mem_rsp = '0;
    rst_n   = 1'b1;

    latency_check(0);
    latency_check(1);
    latency_pipe();

    // Random traffic, long latencies so that the limits are reached
    max_latency = 60;
    pipe_pct = 30;
    pipe_refill_pct = 60;
    run_cycles(ResetCycle, 1);

    // Reset in mid-traffic, slave and models reset with the master
    @(negedge clk);
    rst_n = 1'b0;
    poc_job_valid = 0;
    bi_job_valid = 0;
    late_valid = 0;
    mem_rsp = '0;
    foreach (jobs[txn]) if (jobs[txn].active && jobs[txn].handed) handed_lost++;
    reset_models();
    #1;
    check(!mem_req.r_ready && !mem_req.b_ready && !poc_done_valid && !bi_done_valid
            && !dat_job_valid && !handoff_err_valid && !pipe_sent,
          "outputs in reset");
    @(negedge clk);
    rst_n = 1'b1;

    // Short latencies, heavy traffic
    max_latency = 8;
    job_pct = 80;
    run_cycles(Cycles - ResetCycle, 1);
    drain();

    // Slow DAT link with every read handed off, so ready lines pile up
    job_pct = 100;
    handoff_pct = 100;
    dat_ready_pct = 20;
    run_cycles(SlowDatCycles, 1);
    drain();
    check(most_overtaken >= Lines / 2, $sformatf(
          "ready CompData overtaken at most %0d times, too few to test the order", most_overtaken));

    // Every source on every cycle, with ARREADY held low in long bursts, so
    // the pipe queue fills and reads from F5 are refused for want of room
    job_pct = 100;
    bi_pct = 100;
    pipe_pct = 100;
    pipe_refill_pct = 100;
    handoff_pct = 30;
    dat_ready_pct = 75;
    ar_hold_pct = 30;
    max_latency = 30;
    run_cycles(AllSourceCycles, 1);
    pipe_pct = 0;
    ar_hold_pct = 0;
    drain();
    check(pipe_taken > 200 && pipe_refused > 200 && pipe_credit_refused > 10
            && pipe_beside_poc > 50 && pipe_beside_bi > 20, $sformatf(
          "reads from F5: %0d offered, %0d taken, %0d refused (%0d for room), %0d beside a POC job, %0d beside a BI job",
          pipe_offered, pipe_taken, pipe_refused, pipe_credit_refused, pipe_beside_poc,
          pipe_beside_bi));
    check(both_taken > 100, $sformatf("POC and BI jobs taken in one cycle %0d times", both_taken));

    // Coverage of the cases this test is for
    check(max_reads_at_bus == CFG.MaxReads, $sformatf("read limit reached %0d", max_reads_at_bus));
    check(max_writes_at_bus == CFG.MaxWrites, $sformatf("write limit reached %0d", max_writes_at_bus
          ));
    check(interleaved > 100, $sformatf("interleaved read data %0d", interleaved));
    check(errors_seen > 100, $sformatf("error responses %0d", errors_seen));
    check(done_reads > 1000 && done_writes > 500, $sformatf(
          "completions %0d reads %0d writes", done_reads, done_writes));
    check(handed_at_issue > 100 && handed_late > 100 && handed_errors > 10
            && handed_sent == handed_at_issue + handed_late - handed_lost, $sformatf(
          "hand-offs %0d at issue, %0d in flight, %0d CompData, %0d errors", handed_at_issue,
          handed_late, handed_sent, handed_errors));
    $display("reads %0d writes %0d interleaved %0d max outstanding %0d/%0d", done_reads,
             done_writes, interleaved, max_reads_at_bus, max_writes_at_bus);
    $display("hand-offs %0d at issue and %0d in flight, %0d CompData sent", handed_at_issue,
             handed_late, handed_sent);
    $display("a ready CompData was overtaken at most %0d times", most_overtaken);
    $display("POC and BI jobs taken in one cycle %0d times", both_taken);
    $display("reads from F5: %0d offered, %0d taken, %0d refused (%0d for room), %0d beside a POC job, %0d beside a BI job",
             pipe_offered, pipe_taken, pipe_refused, pipe_credit_refused, pipe_beside_poc,
             pipe_beside_bi);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
