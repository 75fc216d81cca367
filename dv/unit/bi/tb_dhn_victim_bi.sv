// Victim choice and back-invalidation tracker against simple responders
module victim_bi_checker #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter int unsigned Cycles = 20000
) (
    input logic clk
);

  import dhn_pkg::*;

  localparam int unsigned NumWays = CFG.NumWays;
  localparam int unsigned Entries = CFG.BiEntries;
  localparam int unsigned BufLines = 16;
  localparam int unsigned MaxAge = 600;

  typedef enum int {
    PhaseIdle,
    PhaseSnoop,
    PhaseSnoopWait,
    PhaseWrite,
    PhaseWriteWait,
    PhaseDone
  } phase_e;

  typedef struct {
    phase_e phase;
    logic [LineW-1:0] line;
    logic [MaxAgents-1:0] holders;
    logic [RegionIdxW-1:0] region;
    int buffer;
    bit dirty;
    int unsigned age;
  } entry_t;

  typedef struct {
    int unsigned due;
    int unsigned index;
    bit dirty;
    resp_err_e resp;
  } reply_t;

  // Device under test
  logic rst_n = 1'b0;
  logic vsel_valid = 1'b0;
  dir_info_t vsel_entries[NumWays];
  logic [NumWays-1:0] vsel_candidates = '0;
  logic [NumWays-1:0] vsel_way_onehot;
  logic vsel_found;
  logic bi_alloc_valid = 1'b0;
  bi_alloc_t bi_alloc = '0;
  logic bi_free;
  logic [Entries-1:0] bi_valid;
  logic [LineW-1:0] bi_line[Entries];
  logic [RegionIdxW-1:0] bi_region[Entries];
  logic bi_new_valid;
  logic [BiIdxW-1:0] bi_new_idx;
  logic [LineW-1:0] bi_new_line;
  logic bi_done_valid;
  logic [BiIdxW-1:0] bi_done_idx;
  logic buf_rsv_req;
  logic buf_rsv_gnt = 1'b0;
  logic [BufIdxW-1:0] buf_rsv_idx = '0;
  logic buf_free_valid;
  logic [BufIdxW-1:0] buf_free_idx;
  logic snoop_job_valid;
  snoop_job_t snoop_job;
  logic snoop_job_ready = 1'b0;
  logic snoop_done_valid = 1'b0;
  snoop_done_t snoop_done = '0;
  logic mem_job_valid;
  mem_job_t mem_job;
  logic mem_job_ready = 1'b0;
  logic mem_done_valid = 1'b0;
  mem_done_t mem_done = '0;
  logic region_dec_valid;
  logic [RegionIdxW-1:0] region_dec_index;
  logic wb_err_valid;
  logic [LineW-1:0] wb_err_line;
  resp_err_e wb_err_resp;

  dhn_victim_bi #(
      .CFG(CFG)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .vsel_valid_i      (vsel_valid),
      .vsel_entries_i    (vsel_entries),
      .vsel_candidates_i (vsel_candidates),
      .vsel_way_onehot_o (vsel_way_onehot),
      .vsel_found_o      (vsel_found),
      .bi_alloc_valid_i  (bi_alloc_valid),
      .bi_alloc_i        (bi_alloc),
      .bi_free_o         (bi_free),
      .bi_valid_o        (bi_valid),
      .bi_line_o         (bi_line),
      .bi_region_o       (bi_region),
      .bi_new_valid_o    (bi_new_valid),
      .bi_new_idx_o      (bi_new_idx),
      .bi_new_line_o     (bi_new_line),
      .bi_done_valid_o   (bi_done_valid),
      .bi_done_idx_o     (bi_done_idx),
      .buf_rsv_req_o     (buf_rsv_req),
      .buf_rsv_gnt_i     (buf_rsv_gnt),
      .buf_rsv_idx_i     (buf_rsv_idx),
      .buf_free_valid_o  (buf_free_valid),
      .buf_free_idx_o    (buf_free_idx),
      .snoop_job_valid_o (snoop_job_valid),
      .snoop_job_o       (snoop_job),
      .snoop_job_ready_i (snoop_job_ready),
      .snoop_done_valid_i(snoop_done_valid),
      .snoop_done_i      (snoop_done),
      .mem_job_valid_o   (mem_job_valid),
      .mem_job_o         (mem_job),
      .mem_job_ready_i   (mem_job_ready),
      .mem_done_valid_i  (mem_done_valid),
      .mem_done_i        (mem_done),
      .region_dec_valid_o(region_dec_valid),
      .region_dec_index_o(region_dec_index),
      .wb_err_valid_o    (wb_err_valid),
      .wb_err_line_o     (wb_err_line),
      .wb_err_resp_o     (wb_err_resp)
  );

  // Model state
  entry_t entries[Entries];
  bit buffer_free[BufLines];
  bit buffer_granted[BufLines];
  reply_t snoop_replies[$];
  reply_t mem_replies[$];
  int unsigned now = 0;
  int unsigned rotate = 0;
  bit vsel_pending = 1'b0;
  int vsel_expected = -1;
  bit free_seen = 1'b0;
  bit alloc_pending = 1'b0;
  dir_info_t alloc_entry;
  bit error_pending = 1'b0;
  int released = -1;
  logic [LineW-1:0] error_line;
  resp_err_e error_resp;

  int unsigned passed = 0;
  int unsigned failed = 0;
  bit done = 0;
  int unsigned ev_alloc = 0;
  int unsigned ev_complete = 0;
  int unsigned ev_writeback = 0;
  int unsigned ev_errors = 0;
  int unsigned ev_decode_errors = 0;
  int unsigned ev_ties = 0;
  int unsigned ev_excluded_cheaper = 0;
  int unsigned ev_full = 0;
  int unsigned ev_no_holders = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL ways=%0d t=%0t %s", NumWays, $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  function automatic int unsigned holder_count(logic [MaxAgents-1:0] holders);
    return $countones(holders[CFG.NumAgents-1:0]);
  endfunction

  // A directory entry as the pipeline would present it
  function automatic dir_info_t random_entry();
    dir_info_t info;
    info = '0;
    info.line = LineW'({$urandom(), $urandom()});
    info.region = RegionIdxW'($urandom_range(CFG.NumRegions - 1));
    info.state = dir_state_e'($urandom_range(1, 3));
    if (CFG.PointerDir && $urandom_range(3) == 0) begin
      info.coarse = 1'b1;
      for (int unsigned g = 0; g < CFG.NumAgents / GroupSize; g++) begin
        if ($urandom_range(2) == 0) info.holders[g*GroupSize+:GroupSize] = '1;
      end
    end else begin
      int unsigned count;
      count = $urandom_range(1, 3);
      for (int unsigned k = 0; k < count; k++) info.holders[$urandom_range(CFG.NumAgents-1)] = 1'b1;
    end
    return info;
  endfunction

  // Fewest holders among candidates, ties from the rotating start
  function automatic int model_victim();
    int best;
    int unsigned best_cost;
    best = -1;
    best_cost = 0;
    for (int unsigned k = 0; k < NumWays; k++) begin
      int unsigned w;
      w = (rotate + k) % NumWays;
      if (vsel_candidates[w]) begin
        if (best < 0 || holder_count(vsel_entries[w].holders) < best_cost) begin
          best = int'(w);
          best_cost = holder_count(vsel_entries[w].holders);
        end
      end
    end
    return best;
  endfunction

  function automatic void model_reset();
    for (int unsigned i = 0; i < Entries; i++) begin
      entries[i].phase = PhaseIdle;
      entries[i].buffer = -1;
      entries[i].age = 0;
    end
    for (int unsigned b = 0; b < BufLines; b++) begin
      buffer_free[b] = 1'b1;
      buffer_granted[b] = 1'b0;
    end
    snoop_replies.delete();
    mem_replies.delete();
    rotate = 0;
    vsel_pending = 1'b0;
    free_seen = 1'b0;
    alloc_pending = 1'b0;
    error_pending = 1'b0;
    released = -1;
  endfunction

  function automatic int free_buffer();
    int picks[$];
    for (int unsigned b = 0; b < BufLines; b++) begin
      if (buffer_free[b]) picks.push_back(int'(b));
    end
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(picks.size()-1)];
  endfunction

  function automatic int unsigned entry_of(logic [HomeTxnW-1:0] home_txn);
    return int'(home_txn) - BiTxnBase;
  endfunction

  // Outputs seen at the falling edge, for transfers at the next rising edge
  task automatic cycle(bit traffic);
    @(negedge clk);
    now++;

    // Victim choice made at the last edge
    if (vsel_pending) begin
      check(vsel_found == (vsel_expected >= 0), $sformatf("found %b", vsel_found));
      if (vsel_expected >= 0) begin
        check(vsel_way_onehot == NumWays'(1) << vsel_expected, $sformatf(
              "victim ways %b want way %0d", vsel_way_onehot, vsel_expected));
        rotate = (vsel_expected + 1) % NumWays;
      end else begin
        check(vsel_way_onehot == '0, $sformatf("victim ways %b, no candidate", vsel_way_onehot));
      end
    end

    // New entry notice from the last allocation
    if (alloc_pending) begin
      check(bi_new_valid, "no new-entry notice after an allocation");
      if (bi_new_valid) begin
        check(int'(bi_new_idx) < Entries, $sformatf("new entry %0d out of range", bi_new_idx));
        check(bi_new_line == alloc_entry.line, $sformatf(
              "new-entry line %h want %h", bi_new_line, alloc_entry.line));
      end
      if (bi_new_valid && int'(bi_new_idx) < Entries) begin
        int unsigned n;
        n = int'(bi_new_idx);
        check(entries[n].phase == PhaseIdle, $sformatf("entry %0d reused while busy", bi_new_idx));
        entries[n].phase = PhaseSnoop;
        entries[n].line = alloc_entry.line;
        entries[n].holders = alloc_entry.holders;
        entries[n].region = alloc_entry.region;
        entries[n].buffer = -1;
        entries[n].age = 0;
      end
    end else begin
      check(!bi_new_valid, "new-entry notice without an allocation");
    end

    // Writeback error notice
    check(wb_err_valid == error_pending, "writeback error notice");
    if (error_pending && wb_err_valid) begin
      check(wb_err_line == error_line, "writeback error line");
      check(wb_err_resp == error_resp, $sformatf(
            "writeback error response %0d want %0d", wb_err_resp, error_resp));
    end
    error_pending = 1'b0;

    // Tracker state
    for (int unsigned i = 0; i < Entries; i++) begin
      check(bi_valid[i] == (entries[i].phase != PhaseIdle), $sformatf(
            "entry %0d valid %b", i, bi_valid[i]));
      if (entries[i].phase != PhaseIdle) begin
        if (bi_valid[i]) begin
          check(bi_line[i] == entries[i].line, $sformatf(
                "entry %0d line %h want %h", i, bi_line[i], entries[i].line));
          check(bi_region[i] == entries[i].region, $sformatf(
                "entry %0d region %0d want %0d", i, bi_region[i], entries[i].region));
        end
        entries[i].age++;
        check(entries[i].age < MaxAge, $sformatf(
              "entry %0d stuck in phase %s", i, entries[i].phase.name()));
      end
    end

    // Completion
    if (released >= 0) buffer_free[released] = 1'b1;
    released = -1;
    if (bi_done_valid) begin
      int unsigned i;
      i = int'(bi_done_idx);
      check(region_dec_valid && buf_free_valid, "completion pulses apart");
      check(i < Entries && entries[i].phase == PhaseDone, $sformatf("entry %0d completed early", i
            ));
      if (i < Entries) begin
        check(region_dec_index == entries[i].region, "decrement of the wrong register");
        check(int'(buf_free_idx) == entries[i].buffer, "freed the wrong buffer line");
        // The line is free in the buffer from the next cycle on
        if (entries[i].buffer >= 0) released = entries[i].buffer;
        entries[i].phase = PhaseIdle;
        ev_complete++;
      end
    end else begin
      check(!region_dec_valid && !buf_free_valid, "decrement or free without completion");
    end

    // Buffer reservation
    buf_rsv_gnt = 1'b0;
    if (buf_rsv_req && $urandom_range(3) != 0) begin
      int line;
      line = free_buffer();
      if (line >= 0) begin
        buf_rsv_gnt = 1'b1;
        buf_rsv_idx = BufIdxW'(line);
        buffer_free[line] = 1'b0;
        buffer_granted[line] = 1'b1;
      end
    end

    // Snoop jobs
    snoop_job_ready = $urandom_range(3) != 0;
    if (snoop_job_valid && snoop_job_ready) begin
      int unsigned i;
      int line;
      i = entry_of(snoop_job.home_txn);
      check(i < Entries && entries[i].phase == PhaseSnoop, $sformatf("snoop job for entry %0d", i));
      if (i < Entries) begin
        check(
            snoop_job.op == SnpUnique && snoop_job.line == entries[i].line
              && snoop_job.targets == entries[i].holders && snoop_job.buf_valid,
            "snoop job fields");
        line = int'(snoop_job.buf_line);
        check(line < BufLines && buffer_granted[line], "snoop job without a reserved line");
        if (line < BufLines) buffer_granted[line] = 1'b0;
        entries[i].buffer = int'(snoop_job.buf_line);
        entries[i].phase  = PhaseSnoopWait;
        if (holder_count(entries[i].holders) == 0) ev_no_holders++;
        snoop_replies.push_back('{due: now + $urandom_range(1, 25), index: i,
                                dirty: $urandom_range(1) == 1, resp: RespOkay});
      end
    end

    // Memory jobs
    mem_job_ready = $urandom_range(3) != 0;
    if (mem_job_valid && mem_job_ready) begin
      int unsigned i;
      resp_err_e   resp;
      i = entry_of(mem_job.home_txn);
      check(i < Entries && entries[i].phase == PhaseWrite, $sformatf("memory job for entry %0d", i
            ));
      if (i < Entries) begin
        check(
            mem_job.write && mem_job.line == entries[i].line && int'(mem_job.buf_line) ==
              entries[i].buffer && mem_job.strb == '1,
            "memory job fields");
        entries[i].phase = PhaseWriteWait;
        resp = RespOkay;
        if ($urandom_range(9) == 0) resp = $urandom_range(1) == 0 ? RespSlvErr : RespDecErr;
        mem_replies.push_back('{due: now + $urandom_range(3, 40), index: i, dirty: 1'b1,
                              resp: resp});
      end
    end

    // Responses, at most one of each kind a cycle, in any order
    snoop_done_valid = 1'b0;
    for (int r = 0; r < snoop_replies.size(); r++) begin
      if (snoop_replies[r].due <= now) begin
        int unsigned i;
        i = snoop_replies[r].index;
        snoop_done_valid = 1'b1;
        snoop_done = '0;
        snoop_done.home_txn = HomeTxnW'(BiTxnBase + i);
        snoop_done.data_valid = snoop_replies[r].dirty || $urandom_range(1) == 1;
        snoop_done.data_dirty = snoop_replies[r].dirty;
        entries[i].phase = snoop_replies[r].dirty ? PhaseWrite : PhaseDone;
        entries[i].dirty = snoop_replies[r].dirty;
        if (snoop_replies[r].dirty) ev_writeback++;
        snoop_replies.delete(r);
        break;
      end
    end
    mem_done_valid = 1'b0;
    for (int r = 0; r < mem_replies.size(); r++) begin
      if (mem_replies[r].due <= now) begin
        int unsigned i;
        i = mem_replies[r].index;
        mem_done_valid = 1'b1;
        mem_done.home_txn = HomeTxnW'(BiTxnBase + i);
        mem_done.write = 1'b1;
        mem_done.err = mem_replies[r].resp;
        entries[i].phase = PhaseDone;
        if (mem_replies[r].resp != RespOkay) begin
          error_pending = 1'b1;
          error_line = entries[i].line;
          error_resp = mem_replies[r].resp;
          ev_errors++;
          if (error_resp == RespDecErr) ev_decode_errors++;
        end
        mem_replies.delete(r);
        break;
      end
    end

    // Allocation, allowed by the free flag of the previous cycle as the pipeline registers it.
    // We drive a new offer in every cycle, because without a valid it is whatever F5 holds.
    bi_alloc_valid = traffic && free_seen && $urandom_range(2) == 0;
    alloc_pending  = bi_alloc_valid;
    bi_alloc.entry = random_entry();
    if ($urandom_range(19) == 0) bi_alloc.entry.holders = '0;
    bi_alloc.entry.owner_valid = $urandom_range(1) == 1;
    bi_alloc.entry.owner = AgentIdW'($urandom_range(CFG.NumAgents - 1));
    bi_alloc.way = WayIdxW'($urandom_range(NumWays - 1));
    if (bi_alloc_valid) begin
      alloc_entry = bi_alloc.entry;
      ev_alloc++;
    end

    // Victim select, never in two cycles running, as the pipeline's F5 hold
    vsel_valid   = !vsel_pending && $urandom_range(2) != 0;
    vsel_pending = vsel_valid;
    if (vsel_valid) begin
      int unsigned cheapest;
      for (int unsigned w = 0; w < NumWays; w++) vsel_entries[w] = random_entry();
      vsel_candidates = NumWays'({$urandom(), $urandom()});
      if ($urandom_range(9) == 0) vsel_candidates = '0;
      vsel_expected = model_victim();

      // Ties and exclusions that matter
      cheapest = MaxAgents;
      for (int unsigned w = 0; w < NumWays; w++) begin
        if (holder_count(vsel_entries[w].holders) < cheapest) begin
          cheapest = holder_count(vsel_entries[w].holders);
        end
      end
      if (vsel_expected >= 0) begin
        int unsigned best;
        int unsigned tied;
        best = holder_count(vsel_entries[vsel_expected].holders);
        tied = 0;
        for (int unsigned w = 0; w < NumWays; w++) begin
          if (vsel_candidates[w] && holder_count(vsel_entries[w].holders) == best) tied++;
        end
        if (tied > 1) ev_ties++;
        if (cheapest < best) ev_excluded_cheaper++;
      end
    end

    #1;
    free_seen = bi_free;
    if (!bi_free) ev_full++;
  endtask

  initial begin
    for (int unsigned w = 0; w < NumWays; w++) vsel_entries[w] = '0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < Cycles; c++) begin
      // Reset in mid-traffic
      if (c == Cycles / 2) begin
        cycle(1'b0);
        rst_n = 1'b0;
        bi_alloc_valid = 1'b0;
        vsel_valid = 1'b0;
        snoop_done_valid = 1'b0;
        mem_done_valid = 1'b0;
        buf_rsv_gnt = 1'b0;
        model_reset();
        @(negedge clk);
        rst_n = 1'b1;
      end
      cycle(c < Cycles - 2 * MaxAge);
    end

    for (int unsigned i = 0; i < Entries; i++) begin
      check(entries[i].phase == PhaseIdle, $sformatf("entry %0d never completed", i));
    end
    for (int unsigned b = 0; b < BufLines; b++) begin
      check(buffer_free[b], $sformatf("buffer line %0d never returned", b));
    end
    check(ev_alloc > 100 && ev_complete > 100, "too little tracker traffic");
    check(ev_writeback > 0 && ev_errors > 0, "no writeback or no writeback error");
    check(ev_decode_errors > 0 && ev_decode_errors < ev_errors,
          "writeback errors not of both kinds");
    check(ev_ties > 0 && ev_excluded_cheaper > 0, "no victim ties or no excluded cheaper way");
    check(ev_full > 0, "tracker never full");
    check(ev_no_holders > 0, "no entry without holders");
    $display("ways=%0d entries=%0d: allocations %0d, completions %0d, writebacks %0d, errors %0d",
             NumWays, Entries, ev_alloc, ev_complete, ev_writeback, ev_errors);
    $display("ways=%0d: DECERR %0d of the writeback errors", NumWays, ev_decode_errors);
    $display("ways=%0d: victim ties %0d, cheaper way excluded %0d, tracker full %0d cycles",
             NumWays, ev_ties, ev_excluded_cheaper, ev_full);
    $display("ways=%0d: %0d passed, %0d failed", NumWays, passed, failed);
    done = 1;
  end

endmodule

module tb_dhn_victim_bi;

  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  victim_bi_checker #(.CFG(dhn_pkg::DhnFullCfg)) u_full (.clk(clk));
  victim_bi_checker #(.CFG(dhn_pkg::DhnPtrSmallCfg)) u_ptr_small (.clk(clk));

  initial begin
    wait (u_full.done && u_ptr_small.done);
    $display("%0d passed, %0d failed", u_full.passed + u_ptr_small.passed,
             u_full.failed + u_ptr_small.failed);
    $finish;
  end

endmodule
