// Ingress and POC in a behavioral slice, checked against the queue's rules
module tb_dhn_poc #(
    parameter bit Full = 1'b0,
    parameter bit Pointer = 1'b0,
    parameter int unsigned RandomCycles = 20000
);

  import dhn_pkg::*;

  localparam dhn_cfg_t CFG = Full ? DhnFullCfg : Pointer ? DhnPtrSmallCfg : DhnFullSmallCfg;
  localparam int unsigned N = CFG.PocEntries;
  localparam int unsigned IdxW = clog2_min1(N);
  localparam int unsigned Agents = CFG.NumAgents;
  localparam int unsigned Sets = CFG.NumSets;
  localparam int unsigned SetW = set_w(CFG);
  localparam int unsigned Ways = CFG.NumWays;
  localparam int unsigned BiN = CFG.BiEntries;
  localparam int unsigned BufN = CFG.BufLines;
  localparam int unsigned NumLocks = 6 + CFG.NumBanks * CFG.WriteQueueDepth;
  localparam int unsigned QueueLocks = CFG.NumBanks * CFG.WriteQueueDepth;
  localparam int unsigned AgentEntries = CFG.PocEntries - CFG.IoReservedEntries;
  localparam int unsigned QueueDepth = CFG.ReqQueueDepth;
  localparam int unsigned Slots = CFG.CompAckSlots;
  localparam int unsigned AckSlotW = clog2_min1(CFG.CompAckSlots);
  localparam int unsigned PipeDepth = 5;
  localparam int unsigned TxnTimeout = 20000;

  typedef logic [LineW-1:0] line_t;
  typedef enum int {
    CacheI,
    CacheS,
    CacheE,
    CacheM,
    CacheO
  } cache_e;

  // Transaction as the testbench sees it
  typedef struct {
    int agent;
    int tag;
    req_op_e op;
    line_t line;
    longint born;
    bit retried;
    bit resent;
    bit accepted;
    int entry;
    bit retired;
    bit issued_once;
    int passes;
    pipe_outcome_e last_outcome;
    bit bi_sleep;
    int bi_idx;
    bit decided;
    bit snoop_exp;
    bit snoop_sent;
    bit snoop_done;
    snp_op_e snoop_op;
    logic [Agents-1:0] targets;
    bit forward;
    bit fwded;
    bit home_data;
    bit from_memory;
    bit snoop_data;
    bit dirty;
    grant_kind_e grant;
    line_state_e grant_state;
    bit grant_sent;
    bit ack_exp;
    bit ack_seen;
    int home_txn;
    bit in_slot;
    bit expect_retry;
    bit wb_data_sent;
    int mem_reads;
    int mem_writes;
    int mem_writes_done;
    bit way_recorded;
    int way;
    bit broadcast;
    logic [Agents-1:0] holders_after;
    int owner_after;
    atomic_operand_t operand;
    bit alu_taken;
    bit alu_done;
  } txn_t;

  typedef struct {
    int txn;
    int entry;
    bit walk;
    int set;
    longint issued;
    bit region_hit;
    bit direct;
    pipe_pass_e pass;
  } pipe_t;

  typedef struct {
    bit dir_present;
    dir_state_e state;
    logic [Agents-1:0] holders;
    int owner;
    int way;
  } dir_t;

  typedef struct {
    bit valid;
    bit visible;
    line_t line;
    longint done_at;
    logic [Agents-1:0] holders;
  } bi_t;

  typedef struct {
    longint due;
    int kind;
    int txn;
    int agent;
    line_t line;
    line_state_e state;
    snoop_done_t done;
    mem_done_t mem;
  } event_t;

  localparam int EvSnoopDone = 0;
  localparam int EvMemDone = 1;
  localparam int EvAgentData = 2;
  localparam int EvCompAck = 3;
  localparam int EvWbData = 4;
  localparam int EvAluDone = 5;
  localparam int EvAluSent = 6;

  // ---------------------------------------------------------------------------
  // Device under test

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic req_valid;
  req_flit_t req_flit;
  logic req_ready;
  logic ing_rsp_valid;
  rsp_flit_t ing_rsp_flit;
  logic ing_rsp_ready;
  logic alloc_valid;
  req_flit_t alloc_flit;
  logic alloc_ready;

  logic [1:0] io_req_valid;
  io_line_req_t [1:0] io_req;
  logic [1:0] io_req_ready;
  line_t region_line[2];
  logic region_hit[2];
  logic [BiN-1:0] bi_valid;
  line_t bi_line[BiN];
  logic bi_new_valid;
  logic [BiIdxW-1:0] bi_new_idx;
  line_t bi_new_line;
  logic bi_done_valid;
  logic [BiIdxW-1:0] bi_done_idx;
  logic buf_rsv_req;
  logic buf_rsv_gnt;
  logic [BufIdxW-1:0] buf_rsv_idx;
  logic buf_ahead_valid;
  logic [BufIdxW-1:0] buf_ahead_idx;
  logic direct_sent;
  logic direct_sent_handoff;
  logic [BufIdxW-1:0] direct_sent_line;
  logic direct_slot_valid;
  logic [AckSlotW-1:0] direct_slot;
  logic buf_free_valid;
  logic [BufIdxW-1:0] buf_free_idx;
  logic op_valid;
  pipe_op_t op;
  logic op_ready;
  logic [CFG.NumBanks-1:0] bank_ready;
  logic [NumLocks-1:0] lock_valid;
  logic [NumLocks-1:0][SetW-1:0] lock_set;
  logic result_valid;
  pipe_result_t result;
  logic [SetW-1:0] excl_set;
  logic [Ways-1:0] excl_ways;
  logic snoop_job_valid;
  snoop_job_t snoop_job;
  logic snoop_job_ready;
  logic snoop_done_valid;
  snoop_done_t snoop_done;
  logic mem_job_valid;
  mem_job_t mem_job;
  logic mem_job_ready;
  logic late_handoff_valid;
  mem_job_t late_handoff;
  logic mem_done_valid;
  mem_done_t mem_done;
  logic dat_job_valid;
  dat_job_t dat_job;
  logic dat_job_ready;
  logic rsp_valid;
  rsp_flit_t rsp_flit;
  logic rsp_ready;
  logic alu_job_valid;
  alu_job_t alu_job;
  logic alu_job_ready;
  logic alu_done_valid;
  logic [HomeTxnW-1:0] alu_done_txn;
  logic alu_sent_valid;
  logic [HomeTxnW-1:0] alu_sent_txn;
  logic alu_work;
  logic compack_valid;
  logic [HomeTxnW-1:0] compack_home_txn;
  logic wb_data_valid;
  logic [IdxW-1:0] wb_data_idx;
  logic [IdxW-1:0] wb_query_idx;
  logic [BufIdxW-1:0] wb_query_buf;

  dhn_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_valid_i  (req_valid),
      .req_flit_i   (req_flit),
      .req_ready_o  (req_ready),
      .rsp_valid_o  (ing_rsp_valid),
      .rsp_flit_o   (ing_rsp_flit),
      .rsp_ready_i  (ing_rsp_ready),
      .alloc_valid_o(alloc_valid),
      .alloc_flit_o (alloc_flit),
      .alloc_ready_i(alloc_ready)
  );

  dhn_poc #(
      .CFG(CFG)
  ) u_poc (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .alloc_valid_i     (alloc_valid),
      .alloc_flit_i      (alloc_flit),
      .alloc_ready_o     (alloc_ready),
      .io_req_valid_i    (io_req_valid),
      .io_req_i          (io_req),
      .io_req_ready_o    (io_req_ready),
      .io_accept_o       (),
      .io_read_done_valid_o(),
      .io_read_done_o    (),
      .io_write_done_valid_o(),
      .io_write_done_o   (),
      .io_release_valid_i('0),
      .io_release_slot_i ('0),
      .io_strb_i         ('0),
      .keep_idx_i        ('0),
      .keep_mask_o       (),
      .mem_done_line_o   (),
      .region_line_o     (region_line[1]),
      .region_hit_i      (region_hit),
      .bi_valid_i        (bi_valid),
      .bi_line_i         (bi_line),
      .bi_new_valid_i    (bi_new_valid),
      .bi_new_idx_i      (bi_new_idx),
      .bi_new_line_i     (bi_new_line),
      .bi_done_valid_i   (bi_done_valid),
      .bi_done_idx_i     (bi_done_idx),
      .buf_rsv_req_o     (buf_rsv_req),
      .buf_rsv_gnt_i     (buf_rsv_gnt),
      .buf_rsv_idx_i     (buf_rsv_idx),
      .buf_free_valid_o  (buf_free_valid),
      .buf_free_idx_o    (buf_free_idx),
      .op_valid_o        (op_valid),
      .op_o              (op),
      .op_ready_i        (op_ready),
      .bank_ready_i      (bank_ready),
      .lock_valid_i      (lock_valid),
      .lock_set_i        (lock_set),
      .result_valid_i    (result_valid),
      .result_i          (result),
      .excl_set_i        (excl_set),
      .excl_ways_o       (excl_ways),
      .snoop_job_valid_o (snoop_job_valid),
      .snoop_job_o       (snoop_job),
      .snoop_job_ready_i (snoop_job_ready),
      .snoop_done_valid_i(snoop_done_valid),
      .snoop_done_i      (snoop_done),
      .mem_job_valid_o   (mem_job_valid),
      .mem_job_o         (mem_job),
      .mem_job_ready_i   (mem_job_ready),
      .late_handoff_valid_o(late_handoff_valid),
      .late_handoff_o    (late_handoff),
      .mem_done_valid_i  (mem_done_valid),
      .mem_done_i        (mem_done),
      .direct_sent_i     (direct_sent),
      .direct_sent_handoff_i(direct_sent_handoff),
      .direct_sent_line_i(direct_sent_line),
      .direct_slot_valid_o(direct_slot_valid),
      .direct_slot_o     (direct_slot),
      .dat_job_valid_o   (dat_job_valid),
      .dat_job_o         (dat_job),
      .dat_job_ready_i   (dat_job_ready),
      .rsp_valid_o       (rsp_valid),
      .rsp_flit_o        (rsp_flit),
      .rsp_ready_i       (rsp_ready),
      .compack_valid_i   (compack_valid),
      .compack_home_txn_i(compack_home_txn),
      .wb_data_valid_i   (wb_data_valid),
      .wb_data_idx_i     (wb_data_idx),
      .wb_query_idx_i    (wb_query_idx),
      .wb_query_buf_o    (wb_query_buf),
      .alu_job_valid_o   (alu_job_valid),
      .alu_job_o         (alu_job),
      .alu_job_ready_i   (alu_job_ready),
      .alu_done_valid_i  (alu_done_valid),
      .alu_done_txn_i    (alu_done_txn),
      .alu_sent_valid_i  (alu_sent_valid),
      .alu_sent_txn_i    (alu_sent_txn),
      .alu_work_o        (alu_work)
  );

  // Entry state seen through the hierarchy, for the buffer rule
  logic [N-1:0] dut_buf_valid;
  logic [N-1:0] dut_retire;
  for (genvar e = 0; e < N; e++) begin : g_peek
    assign dut_buf_valid[e] = u_poc.g_entry[e].u_entry.buf_valid_q;
  end
  assign dut_retire = u_poc.retire_onehot;

  // ---------------------------------------------------------------------------
  // Results

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL cycle %0d: %s", cycle, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Testbench state

  txn_t txns[int];
  int next_txn = 0;
  int entry_txn[N];
  int line_queue[line_t][$];
  cache_e cache[Agents][line_t];
  int busy[Agents][line_t];
  int outstanding[Agents];
  int credits[Agents];
  int retried_q[Agents][$];
  int tb_pending[Agents];
  int last_grant = Agents - 1;
  int agent_tag[Agents];

  req_flit_t req_q[$];
  int req_txn_q[$];

  pipe_t pipe_q[$];
  int last_issue_set = -1;
  bit last_issue_valid = 0;
  int wq_set[$];
  int retired_set[$];
  int retired_way[$];
  longint retired_at[$];
  longint wq_release[$];
  bit walk_pending = 0;

  dir_t dir[line_t];
  bit way_used[Sets][Ways];
  line_t way_line[Sets][Ways];
  bi_t bis[BiN];
  int bi_new_q[$];

  // Owner of each buffer line: a transaction, -1 when free, or the POC's line
  // held for a region-miss read
  localparam int HeldOwner = -2;
  int buf_owner[BufN];
  line_t buf_content[BufN];
  bit buf_filled[BufN];
  int buf_other = 0;
  int txn_buf[int];

  event_t events[$];
  int compack_q[$];
  int compack_driven = -1;
  int slot_txn[int];
  int queued_txns[$];
  int retry_owed_total = 0;
  int wb_q[$];
  int alu_done_q[$];
  int alu_sent_q[$];
  snoop_done_t snoop_done_q[$];
  mem_done_t mem_done_q[$];

  // Knobs
  int gen_rate = 0;
  int line_pool = 24;
  int ready_pct = 85;
  int op_ready_pct = 95;
  int replay_pct = 3;
  int walk_pct = 1;
  int cover_pct = 20;
  int fwd_fail_pct = 10;
  int atomic_pct = 0;
  int max_outstanding = 4;
  bit hold_pipe = 0;
  bit hold_acks = 0;
  int buf_other_max = 4;
  bit quiet_timing = 0;
  bit damaged_valid = 0;
  line_t damaged_line = '0;

  // Event counts, printed after the random test
  int unsigned n_outcome[4];
  int unsigned n_retry = 0;
  int unsigned n_grant = 0;
  int unsigned n_fwd_fallback = 0;
  int unsigned n_early_read = 0;
  int unsigned n_direct = 0;
  int unsigned n_direct_refused = 0;
  int unsigned n_handoff = 0;
  int unsigned n_late_handoff = 0;
  int unsigned n_chain_sleep = 0;
  int unsigned n_bi_new = 0;
  int unsigned n_slot_grant = 0;
  int unsigned n_entry_grant = 0;
  int unsigned n_slot_handoff = 0;
  int unsigned n_queue_wait = 0;
  int unsigned n_lookup_again[4];

  // Latency probes
  longint accept_cycle[int];
  longint mem_cycle[int];
  longint issue_cycle[int];
  longint result_cycle[int];

  // ---------------------------------------------------------------------------
  // Helpers

  // Hashed set: tag bit i flips the set bits given by the top SetW bits of
  // the low word of (i + 1) x 0x9E3779B1
  function automatic int set_hash(longint tag);
    int hash = 0;
    for (int i = 0; tag != 0; i++) begin
      logic [31:0] product = 32'(i + 1) * 32'h9E3779B1;
      if (tag % 2 != 0) hash ^= int'(product >> (32 - SetW));
      tag = tag >> 1;
    end
    return hash;
  endfunction

  function automatic int set_of(line_t line);
    return int'(line[SetW-1:0]) ^ set_hash(longint'(line >> SetW));
  endfunction

  function automatic line_t line_at(int set, int tag);
    return line_t'((longint'(tag) << SetW) | longint'(set ^ set_hash(longint'(tag))));
  endfunction

  function automatic line_t pool_line(int index);
    // A few tags per set, so chains, full sets and victims all occur
    return line_at(index % Sets, (index / Sets) * 5 + 'h100);
  endfunction

  function automatic bit in_bi(line_t line, output int index);
    for (int b = 0; b < BiN; b++) begin
      if (bis[b].valid && bis[b].line == line) begin
        index = b;
        return 1'b1;
      end
    end
    index = -1;
    return 1'b0;
  endfunction

  function automatic bit bi_visible(line_t line);
    for (int b = 0; b < BiN; b++) begin
      if (bis[b].valid && bis[b].visible && bis[b].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit held(line_t line);
    int b;
    return (dir.exists(line) && dir[line].dir_present) || in_bi(line, b);
  endfunction

  // Region model: exact coverage of held lines plus some spare coverage
  function automatic bit covered(line_t line);
    return held(line) || (cover_pct > 0 && (int'(line[7:0]) * 37 % 100) < cover_pct);
  endfunction

  function automatic bit is_read(req_op_e kind);
    return kind inside {ReqReadShared, ReqReadUnique, ReqCleanUnique};
  endfunction

  function automatic bit is_atomic(req_op_e kind);
    return kind inside {ReqAtomicAdd, ReqAtomicSwap, ReqAtomicCompare, ReqAtomicMin, ReqAtomicMax};
  endfunction

  function automatic logic [Agents-1:0] onehot_agent(int agent);
    return Agents'(1) << agent;
  endfunction


  function automatic cache_e cache_state(int agent, line_t line);
    if (!cache[agent].exists(line)) return CacheI;
    return cache[agent][line];
  endfunction

  function automatic event_t new_event();
    event_t ev;
    ev.due   = 0;
    ev.kind  = 0;
    ev.txn   = 0;
    ev.agent = 0;
    ev.line  = '0;
    ev.state = StI;
    ev.done  = '0;
    ev.mem   = '0;
    return ev;
  endfunction

  function automatic txn_t new_txn();
    txn_t x;
    x.agent = 0;
    x.tag = 0;
    x.op = ReqReadShared;
    x.line = '0;
    x.born = 0;
    {x.retried, x.resent, x.accepted, x.retired, x.issued_once, x.bi_sleep} = '0;
    x.entry = -1;
    x.passes = 0;
    x.last_outcome = OutProceed;
    x.bi_idx = -1;
    {x.decided, x.snoop_exp, x.snoop_sent, x.snoop_done} = '0;
    x.snoop_op = SnpOnce;
    x.targets = '0;
    {x.forward, x.fwded, x.home_data, x.from_memory, x.snoop_data, x.dirty} = '0;
    x.grant = GrantNone;
    x.grant_state = StI;
    {x.grant_sent, x.ack_exp, x.ack_seen, x.wb_data_sent} = '0;
    x.home_txn = -1;
    {x.in_slot, x.expect_retry} = '0;
    x.mem_reads = 0;
    x.mem_writes = 0;
    x.mem_writes_done = 0;
    x.way_recorded = 0;
    x.way = -1;
    x.broadcast = 0;
    x.holders_after = '0;
    x.owner_after = -1;
    x.operand = '0;
    x.alu_taken = 0;
    x.alu_done = 0;
    return x;
  endfunction

  function automatic void push_event(event_t ev);
    events.push_back(ev);
  endfunction

  function automatic bit head_of_line(int t);
    line_t line = txns[t].line;
    return line_queue.exists(line) && line_queue[line].size() > 0 && line_queue[line][0] == t;
  endfunction

  // ---------------------------------------------------------------------------
  // Agents: new requests, resends and answers from the home

  function automatic req_flit_t request_flit(int t, bit allow_retry);
    req_flit_t f = '0;
    f.src = AgentIdW'(txns[t].agent);
    f.txn = TxnW'(txns[t].tag);
    f.op = txns[t].op;
    f.addr = {txns[t].line, 3'b0, txns[t].operand.offset};
    f.allow_retry = allow_retry;
    f.atomic_wide = txns[t].operand.wide;
    f.atomic_signed = txns[t].operand.signed_compare;
    f.operand = txns[t].operand.operand;
    f.compare = txns[t].operand.compare;
    return f;
  endfunction

  function automatic void new_request(int agent, req_op_e kind, line_t line);
    int t = next_txn++;
    txn_t x;
    req_flit_t f;
    x = new_txn();
    x.agent = agent;
    x.tag = agent_tag[agent]++ % 256;
    x.op = kind;
    x.line = line;
    x.born = cycle;
    x.entry = -1;
    x.bi_idx = -1;
    x.way = -1;
    x.grant = GrantNone;
    if (is_atomic(kind)) begin
      x.operand.operand = {$urandom(), $urandom()};
      x.operand.compare = {$urandom(), $urandom()};
      x.operand.wide = 1'($urandom_range(1));
      x.operand.signed_compare = 1'($urandom_range(1));
      x.operand.offset = 6'($urandom_range(63));
    end
    txns[t] = x;
    busy[agent][line] = t;
    outstanding[agent]++;
    if (kind == ReqEvict) cache[agent][line] = CacheI;
    f = request_flit(t, 1'b1);
    req_q.push_back(f);
    req_txn_q.push_back(t);
  endfunction

  function automatic void random_request();
    int agent = $urandom_range(Agents - 1);
    line_t line = pool_line($urandom_range(line_pool - 1));
    cache_e state;
    int pick = $urandom_range(99);
    if (busy[agent].exists(line) || outstanding[agent] >= max_outstanding) return;
    state = cache_state(agent, line);
    if (state inside {CacheI, CacheS} && $urandom_range(99) < atomic_pct) begin
      new_request(agent, req_op_e'(int'(ReqAtomicAdd) + $urandom_range(4)), line);
      return;
    end
    case (state)
      CacheI:
      new_request(agent, pick < 45 ? ReqReadShared : pick < 85 ? ReqReadUnique : ReqMakeUnique,
                  line);
      CacheS:
      new_request(agent, pick < 60 ? ReqEvict : pick < 85 ? ReqCleanUnique : ReqMakeUnique, line);
      CacheE: begin
        if (pick < 40) begin
          cache[agent][line] = CacheM;
        end else begin
          new_request(agent, ReqEvict, line);
        end
      end
      CacheM: new_request(agent, ReqWriteBackFull, line);
      default: new_request(agent, pick < 60 ? ReqWriteBackFull : ReqCleanUnique, line);
    endcase
  endfunction

  function automatic void finish_agent(int t);
    busy[txns[t].agent].delete(txns[t].line);
    outstanding[txns[t].agent]--;
  endfunction

  function automatic void grant_to_agent(int t, line_state_e state);
    int agent = txns[t].agent;
    line_t line = txns[t].line;
    case (state)
      StSC: cache[agent][line] = CacheS;
      StUC:
      cache[agent][line] = (txns[t].op == ReqCleanUnique && cache_state(agent, line) == CacheO) ?
          CacheM : CacheE;
      StUD: cache[agent][line] = CacheM;
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Directory decision at F5, written from the decision table

  task automatic dir_remove(line_t line, int agent, output bit freed);
    freed = 0;
    if (!dir.exists(line) || !dir[line].dir_present) return;
    dir[line].holders[agent] = 1'b0;
    if (dir[line].state != DirS && dir[line].owner == agent) begin
      dir[line].state = DirS;
      dir[line].owner = -1;
    end
    if (dir[line].holders == '0) begin
      way_used[set_of(line)][dir[line].way] = 1'b0;
      dir.delete(line);
      freed = 1;
    end
  endtask

  // Victim choice honours the ways the POC reports, and prefers lines with
  // queued requests so that a request meets its line under back-invalidation.
  task automatic find_way(line_t line, logic [Ways-1:0] excluded, output int way,
                          output bit wait_full);
    int set = set_of(line);
    int candidates[$];
    int victim;
    int bi_free = -1;
    wait_full = 0;
    way = -1;
    for (int w = 0; w < Ways; w++) begin
      if (!way_used[set][w]) begin
        way = w;
        return;
      end
    end
    for (int b = 0; b < BiN; b++) if (!bis[b].valid && bi_free < 0) bi_free = b;
    for (int w = 0; w < Ways; w++) if (!excluded[w]) candidates.push_back(w);
    if (bi_free < 0 || candidates.size() == 0) begin
      wait_full = 1;
      return;
    end
    victim = candidates[$urandom_range(candidates.size()-1)];
    foreach (candidates[i]) begin
      line_t other = way_line[set][candidates[i]];
      if (line_queue.exists(other) && line_queue[other].size() > 0 && $urandom_range(1)) begin
        victim = candidates[i];
      end
    end
    begin
      line_t vline = way_line[set][victim];
      check(!dir.exists(vline) || dir[vline].dir_present, "victim way holds a valid entry");
      bis[bi_free].valid = 1'b1;
      bis[bi_free].visible = 1'b0;
      bis[bi_free].line = vline;
      bis[bi_free].done_at = cycle + 2 + $urandom_range(60);
      bis[bi_free].holders = dir[vline].holders;
      for (int a = 0; a < Agents; a++) begin
        if (dir[vline].holders[a]) cache[a][vline] = CacheI;
      end
      dir.delete(vline);
      bi_new_q.push_back(bi_free);
    end
    way = victim;
  endtask

  // Entries and CompAck slots both keep their recorded way
  function automatic logic [Ways-1:0] expected_exclusion(int set);
    logic [Ways-1:0] ways = '0;
    foreach (entry_txn[e]) begin
      int t = entry_txn[e];
      if (t >= 0 && txns[t].way_recorded && set_of(txns[t].line) == set) ways[txns[t].way] = 1'b1;
    end
    foreach (slot_txn[slot]) begin
      int t = slot_txn[slot];
      if (txns[t].in_slot && txns[t].way_recorded && set_of(txns[t].line) == set) begin
        ways[txns[t].way] = 1'b1;
      end
    end
    return ways;
  endfunction

  // The grant's home_txn names the entry, or a CompAck slot that no other
  // grant holds
  function automatic void grant_home_txn(int t, int home_txn, bit acked, string what);
    int slot = home_txn - int'(CompAckTxnBase);
    if (home_txn == txns[t].entry) begin
      n_entry_grant += acked;
    end else begin
      check(acked && slot >= 0 && slot < int'(Slots), $sformatf(
            "%s for txn %0d carries home_txn %0d (entry %0d)", what, t, home_txn, txns[t].entry));
      check(!slot_txn.exists(slot), $sformatf(
            "%s for txn %0d reuses CompAck slot %0d of txn %0d", what, t, slot,
            slot_txn.exists(slot) ? slot_txn[slot] : -1));
      slot_txn[slot] = t;
      n_slot_grant++;
    end
    txns[t].home_txn = home_txn;
  endfunction

  // Memory master side of the reads sent from F5
  bit decided_direct = 0;
  logic result_direct;
  logic result_late_valid;
  pipe_result_t result_late;
  bit direct_next = 0;
  int direct_txn = -1;
  int direct_entry = -1;
  int unsigned direct_pct = 85;

  task automatic decide(pipe_t p, output pipe_result_t r);
    int t = p.txn;
    line_t line = txns[t].line;
    int x = txns[t].agent;
    int b;
    bit present;
    bit freed = 0;
    bit wait_full;
    int way;
    logic [Agents-1:0] others;
    dir_t d;

    r = '0;
    decided_direct = 0;
    r.poc_idx = PocIdxW'(p.entry);
    r.outcome = OutProceed;

    // Region miss must mean that nobody holds the line
    if (!p.region_hit) begin
      check(!held(line), $sformatf("txn %0d issued with a region miss on a held line", t));
    end

    if (in_bi(line, b)) begin
      r.outcome = OutSleepBi;
      r.bi_idx  = BiIdxW'(b);
      return;
    end
    if ($urandom_range(99) < replay_pct) begin
      r.outcome = OutReplay;
      return;
    end

    // A damaged entry is broadcast first and rewritten from the answers
    if (damaged_valid && line == damaged_line && txns[t].op == ReqWriteBackFull) begin
      r.snoop_valid = 1'b1;
      r.snoop_op = SnpOnce;
      r.snoop_targets = MaxAgents'(onehot_agent(x));
      r.grant = GrantWbGrant;
      r.mem_write = 1'b1;
      txns[t].decided = 1'b1;
      txns[t].snoop_exp = 1'b1;
      txns[t].snoop_op = SnpOnce;
      txns[t].targets = onehot_agent(x);
      txns[t].grant = GrantWbGrant;
      damaged_valid = 0;
      return;
    end
    if (damaged_valid && line == damaged_line && p.pass == PassLookup) begin
      logic [Agents-1:0] all = '1;
      if (txns[t].op == ReqReadShared) all[x] = 1'b0;
      r.snoop_valid = 1'b1;
      r.broadcast = 1'b1;
      r.snoop_op = (txns[t].op == ReqReadShared) ? SnpShared : SnpUnique;
      r.snoop_targets = MaxAgents'(all);
      r.grant = (txns[t].op == ReqReadShared || txns[t].op == ReqReadUnique) ? GrantCompData
          : GrantComp;
      r.grant_state = StUC;
      txns[t].broadcast = 1'b1;
      txns[t].snoop_exp = 1'b1;
      txns[t].snoop_op = r.snoop_op;
      txns[t].targets = all;
      return;
    end
    if (p.pass == PassRewrite) begin
      check(txns[t].broadcast && txns[t].snoop_done, "rewrite pass without a broadcast");
      check(op_holders[t] == txns[t].holders_after, "rewrite pass holders");
      damaged_valid = 0;
      rewrite(t, r);
      return;
    end

    present = dir.exists(line) && dir[line].dir_present;
    if (present) d = dir[line];
    r.dir_hit = present;
    if (present) r.way = WayIdxW'(d.way);
    others = present ? (d.holders & ~onehot_agent(x)) : '0;

    // Allocation of a new entry
    if (!present && allocates(txns[t].op)) begin
      find_way(line, excl_ways, way, wait_full);
      if (wait_full) begin
        r.outcome = OutWait;
        return;
      end
      way_used[set_of(line)][way] = 1'b1;
      way_line[set_of(line)][way] = line;
      dir[line] = '{
          dir_present: 1'b1,
          state: DirU,
          holders: onehot_agent(x),
          owner: x,
          way: way
      };
      r.way = WayIdxW'(way);
    end

    txns[t].decided = 1'b1;
    case (txns[t].op)
      ReqReadShared: begin
        r.grant = GrantCompData;
        if (!present) begin
          r.grant_state = StUC;
          r.mem_read = p.region_hit;
        end else if (d.state == DirS) begin
          r.grant_state = StSC;
          r.mem_read = 1'b1;
          dir[line].holders[x] = 1'b1;
        end else begin
          r.grant_state = StSC;
          r.snoop_valid = 1'b1;
          r.snoop_op = SnpSharedFwd;
          r.snoop_targets = MaxAgents'(onehot_agent(d.owner));
          dir[line].state = DirO;
          dir[line].holders[x] = 1'b1;
        end
      end
      ReqReadUnique, ReqCleanUnique: begin
        if (txns[t].op == ReqCleanUnique && present && d.holders[x]) begin
          r.grant = GrantComp;
          r.grant_state = (d.state != DirS && d.owner == x) ? StUD : StUC;
          if (others != '0) begin
            r.snoop_valid = 1'b1;
            r.snoop_op = SnpUnique;
            r.snoop_targets = MaxAgents'(others);
          end
        end else begin
          r.grant = GrantCompData;
          r.grant_state = StUC;
          if (!present) begin
            r.mem_read = p.region_hit;
          end else if (d.state == DirU && d.owner != x) begin
            r.snoop_valid = 1'b1;
            r.snoop_op = SnpUniqueFwd;
            r.snoop_targets = MaxAgents'(onehot_agent(d.owner));
          end else if (others != '0) begin
            r.snoop_valid = 1'b1;
            r.snoop_op = SnpUnique;
            r.snoop_targets = MaxAgents'(others);
          end else begin
            r.mem_read = 1'b1;
          end
        end
        dir[line].state   = DirU;
        dir[line].holders = onehot_agent(x);
        dir[line].owner   = x;
      end
      ReqMakeUnique: begin
        r.grant = GrantComp;
        r.grant_state = StUD;
        if (others != '0) begin
          r.snoop_valid = 1'b1;
          r.snoop_op = SnpMakeInvalid;
          r.snoop_targets = MaxAgents'(others);
        end
        dir[line].state   = DirU;
        dir[line].holders = onehot_agent(x);
        dir[line].owner   = x;
      end
      ReqWriteBackFull: begin
        if (present && d.state != DirS && d.owner == x) begin
          r.grant = GrantWbGrant;
          r.mem_write = 1'b1;
          dir_remove(line, x, freed);
        end else begin
          r.grant = GrantComp;
          r.grant_state = StI;
        end
      end
      ReqAtomicAdd, ReqAtomicSwap, ReqAtomicCompare, ReqAtomicMin, ReqAtomicMax: begin
        r.grant = GrantAtomic;
        r.mem_write = 1'b1;
        if (present) begin
          r.snoop_valid = 1'b1;
          r.snoop_op = SnpUnique;
          r.snoop_targets = MaxAgents'(d.holders);
          way_used[set_of(line)][d.way] = 1'b0;
          dir.delete(line);
          freed = 1;
        end
      end
      default: begin
        r.grant = GrantComp;
        r.grant_state = StI;
        if (present) dir_remove(line, x, freed);
      end
    endcase
    r.entry_freed = freed;

    // Reads that the pipeline sends from F5 when the POC set the send bit: a
    // directory miss of ReadShared, ReadUnique, CleanUnique or an atomic, and
    // ReadShared on S
    decided_direct = p.direct && !r.snoop_valid && ((!present && (txns[t].op inside {ReqReadShared,
        ReqReadUnique, ReqCleanUnique} || is_atomic(txns[t].op))) || (txns[t].op == ReqReadShared
        && present && d.state == DirS));

    // What the POC must do with this plan
    txns[t].grant = r.grant;
    txns[t].grant_state = r.grant_state;
    txns[t].snoop_exp = r.snoop_valid;
    txns[t].snoop_op = r.snoop_op;
    txns[t].targets = r.snoop_targets[Agents-1:0];
    txns[t].forward = r.snoop_valid && r.snoop_op inside {SnpSharedFwd, SnpUniqueFwd};
    txns[t].ack_exp = allocates(txns[t].op);
    txns[t].way_recorded = !freed && (present || allocates(txns[t].op));
    txns[t].way = int'(r.way);
    if (!r.snoop_valid) begin
      txns[t].home_data   = r.grant == GrantCompData;
      txns[t].from_memory = r.grant inside {GrantCompData, GrantAtomic};
    end
  endtask

  // Exact entry from the broadcast answers, then the plan of the request
  logic [Agents-1:0] op_holders[int];

  task automatic rewrite(int t, output pipe_result_t r);
    line_t line = txns[t].line;
    int x = txns[t].agent;
    int owner = txns[t].owner_after;
    logic [Agents-1:0] others = txns[t].holders_after & ~onehot_agent(x);
    r = '0;
    r.poc_idx = PocIdxW'(txns[t].entry);
    r.outcome = OutProceed;
    r.dir_hit = 1'b1;
    r.way = WayIdxW'(dir[line].way);
    txns[t].decided = 1'b1;
    txns[t].ack_exp = 1'b1;
    txns[t].way_recorded = 1'b1;
    txns[t].way = dir[line].way;
    txns[t].home_data = 1'b1;
    txns[t].from_memory = !txns[t].snoop_data;
    txns[t].snoop_exp = 1'b1;
    r.grant = GrantCompData;
    if (txns[t].op == ReqReadShared) begin
      r.grant_state = (others != '0) ? StSC : StUC;
      dir[line].holders = txns[t].holders_after | onehot_agent(x);
      dir[line].state = (owner >= 0) ? DirO : (others != '0) ? DirS : DirU;
      dir[line].owner = (owner >= 0) ? owner : x;
    end else begin
      r.grant_state = StUC;
      dir[line].holders = onehot_agent(x);
      dir[line].state = DirU;
      dir[line].owner = x;
    end
    txns[t].grant = r.grant;
    txns[t].grant_state = r.grant_state;
  endtask

  // ---------------------------------------------------------------------------
  // Snoop engine model

  task automatic answer_snoop(int t, snoop_job_t job);
    snoop_done_t done = '0;
    line_t line = job.line;
    int requester = txns[t].agent;
    done.home_txn = job.home_txn;
    for (int a = 0; a < Agents; a++) begin
      cache_e state;
      if (!job.targets[a]) continue;
      state = cache_state(a, line);
      case (job.op)
        SnpSharedFwd, SnpUniqueFwd: begin
          if (state != CacheI && $urandom_range(99) >= fwd_fail_pct) begin
            event_t ev;
            ev = new_event();
            ev.due = cycle + 2 + $urandom_range(10);
            ev.kind = EvAgentData;
            ev.txn = t;
            ev.agent = requester;
            ev.state = (job.op == SnpSharedFwd) ? StSC
                : (state inside {CacheM, CacheO}) ? StUD : StUC;
            push_event(ev);
            done.fwded = 1'b1;
            if (job.op == SnpSharedFwd) begin
              cache[a][line] = (state inside {CacheM, CacheO}) ? CacheO : CacheS;
            end else begin
              cache[a][line] = CacheI;
            end
          end else if (state != CacheI) begin
            // The owner answers without forwarding and the home falls back
            if (job.op == SnpUniqueFwd) cache[a][line] = CacheI;
            else cache[a][line] = (state inside {CacheM, CacheO}) ? CacheO : CacheS;
          end
        end
        SnpOnce: begin
          if (state inside {CacheM, CacheO}) begin
            done.data_valid = 1'b1;
            done.data_dirty = 1'b1;
            if (job.buf_valid) begin
              buf_content[job.buf_line] = line;
              buf_filled[job.buf_line]  = 1'b1;
            end
          end
        end
        SnpShared: begin
          if (state inside {CacheM, CacheO}) begin
            done.data_valid = 1'b1;
            done.data_dirty = 1'b1;
            done.owner_after_valid = 1'b1;
            done.owner_after = AgentIdW'(a);
            if (job.buf_valid) begin
              buf_content[job.buf_line] = line;
              buf_filled[job.buf_line]  = 1'b1;
            end
            cache[a][line] = CacheO;
          end else if (state == CacheE) begin
            cache[a][line] = CacheS;
          end
        end
        SnpUnique: begin
          if (state inside {CacheM, CacheO}) begin
            check(job.buf_valid, "data-returning snoop without a buffer line");
            done.data_valid = 1'b1;
            done.data_dirty = 1'b1;
            if (job.buf_valid) begin
              buf_content[job.buf_line] = line;
              buf_filled[job.buf_line]  = 1'b1;
            end
          end
          cache[a][line] = CacheI;
        end
        default: cache[a][line] = CacheI;
      endcase
      if (cache_state(a, line) != CacheI) done.holders_after[a] = 1'b1;
    end
    txns[t].fwded = done.fwded;
    txns[t].snoop_data = done.data_valid;
    txns[t].dirty = done.data_dirty;
    txns[t].holders_after = done.holders_after[Agents-1:0];
    txns[t].owner_after = done.owner_after_valid ? int'(done.owner_after) : -1;
    begin
      event_t ev;
      ev = new_event();
      ev.due = cycle + 2 + $urandom_range(20);
      ev.kind = EvSnoopDone;
      ev.txn = t;
      ev.done = done;
      push_event(ev);
    end
  endtask

  // What the home owes once the snoops are in
  function automatic void after_snoops(int t);
    txns[t].snoop_done = 1'b1;
    if (txns[t].broadcast) return;
    if (txns[t].grant == GrantWbGrant && !txns[t].dirty) begin
      txns[t].grant = GrantComp;
      txns[t].grant_state = StI;
    end
    if (txns[t].grant == GrantAtomic) txns[t].from_memory = !txns[t].snoop_data;
    if (txns[t].grant == GrantCompData) begin
      if (txns[t].forward && txns[t].fwded) begin
        txns[t].home_data = 1'b0;
      end else begin
        txns[t].home_data   = 1'b1;
        txns[t].from_memory = !txns[t].snoop_data;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One clock edge: observe the cycle that ends, update the models, drive the next

  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    bit region_next[2];
    region_next[0] = covered(region_line[0]);
    region_next[1] = covered(region_line[1]);
    if (!rst_n) begin
      cycle <= 0;
      region_hit[0] <= 1'b1;
      region_hit[1] <= 1'b1;
    end else begin
      region_hit[0] <= region_next[0];
      region_hit[1] <= region_next[1];
      observe();
      drive();
      cycle <= cycle + 1;

      // This testbench offers no I/O line request, so the POC admits none
      check(io_req_ready == 2'b00, "io_req_ready_o raised without an I/O line request");
    end
  end
  // verilator lint_on BLKSEQ

  bit trace = 0;

  task automatic observe();
    if (trace) begin
      if (alloc_valid && alloc_ready) begin
        $display("%0d alloc e%0d line %0h awake %0d tailhit %b bi %b", cycle,
                 u_poc.u_store.spare_idx_q, alloc_flit.addr[PaW-1:9], u_poc.alloc_awake,
                 u_poc.u_store.tail_match, u_poc.u_store.bi_match);
      end
      if (op_valid && op_ready) $display("%0d issue e%0d line %0h", cycle, op.poc_idx, op.line);
      if (result_valid)
        $display("%0d result e%0d %s", cycle, result.poc_idx, result.outcome.name());
      if (u_poc.retire_fire) $display("%0d retire e%0d", cycle, u_poc.retire_idx);
      if (bi_new_valid) begin
        $display("%0d bi_new b%0d line %0h head %b", cycle, bi_new_idx, bi_new_line,
                 u_poc.bi_head_onehot);
      end
      if (bi_done_valid) $display("%0d bi_done b%0d", cycle, bi_done_idx);
    end
    // Retirement first, since a request allocated behind a retiring tail
    // starts awake
    for (int e = 0; e < N; e++) begin
      if (dut_retire[e]) begin
        int t = entry_txn[e];
        check(t >= 0, "retirement of an empty entry");
        if (t >= 0) begin
          bit to_slot = txns[t].ack_exp && !txns[t].ack_seen
              && txns[t].home_txn >= int'(CompAckTxnBase);
          check(head_of_line(t), $sformatf("txn %0d retired out of line order", t));
          check(
              txns[t].decided && (!txns[t].ack_exp || txns[t].ack_seen || to_slot)
                && (!txns[t].snoop_exp || txns[t].snoop_done)
                && txns[t].mem_writes == txns[t].mem_writes_done
                && (txns[t].grant != GrantWbGrant || txns[t].mem_writes_done == 1)
                && (txns[t].grant_sent || (txns[t].forward && txns[t].fwded))
                && (!is_atomic(txns[t].op) || (txns[t].alu_done && txns[t].mem_writes_done == 1)),
              $sformatf("txn %0d retired before it was complete", t));
          check(!txn_buf.exists(t), $sformatf("txn %0d retired holding a buffer line", t));
          txns[t].retired = 1'b1;
          entry_txn[e] = -1;
          if (to_slot) begin
            // The line stays ordered behind the slot until the CompAck
            txns[t].in_slot = 1'b1;
            n_slot_handoff++;
          end else begin
            void'(line_queue[txns[t].line].pop_front());
            if (txns[t].ack_exp || txns[t].grant == GrantWbGrant || is_atomic(txns[t].op)) begin
              finish_agent(t);
            end
          end
          retired_set.push_back(set_of(txns[t].line));
          retired_way.push_back(txns[t].way_recorded ? txns[t].way : -1);
          retired_at.push_back(cycle);
        end
      end
    end

    // CompAck to a slot whose entry has retired
    if (compack_valid && compack_driven >= 0) begin
      int t = compack_driven;
      if (txns[t].home_txn >= int'(CompAckTxnBase)) begin
        slot_txn.delete(txns[t].home_txn - int'(CompAckTxnBase));
      end
      if (txns[t].in_slot) begin
        check(head_of_line(t), $sformatf("txn %0d left its slot out of line order", t));
        void'(line_queue[txns[t].line].pop_front());
        txns[t].in_slot = 1'b0;
        finish_agent(t);
        retired_set.push_back(set_of(txns[t].line));
        retired_way.push_back(txns[t].way_recorded ? txns[t].way : -1);
        retired_at.push_back(cycle);
      end
    end

    // REQ accepted by the ingress. A request that allows retry is queued only
    // while more slots are free than retried requests wait for their resend.
    if (req_valid && req_ready) begin
      int t = req_txn_q.pop_front();
      req_flit_t f = req_q.pop_front();
      accept_cycle[t] = cycle;
      if (f.allow_retry) begin
        txns[t].expect_retry = int'(QueueDepth) - queued_txns.size() <= retry_owed_total;
      end else begin
        txns[t].expect_retry = 1'b0;
        retry_owed_total--;
      end
      if (txns[t].expect_retry) begin
        retry_owed_total++;
      end else begin
        if (queued_txns.size() > 0) n_queue_wait++;
        queued_txns.push_back(t);
      end
    end

    // Ingress responses
    if (ing_rsp_valid && ing_rsp_ready) begin
      int a = int'(ing_rsp_flit.node);
      case (ing_rsp_flit.op)
        RspRetryAck: begin
          int t = busy_txn_by_tag(a, int'(ing_rsp_flit.txn));
          check(t >= 0 && !txns[t].retried && !txns[t].resent && txns[t].expect_retry,
                "RetryAck for an unknown, resent or queued request");
          check(ing_rsp_flit.err == RespOkay, $sformatf(
                "RetryAck to agent %0d carries err %s", a, ing_rsp_flit.err.name()));
          if (t >= 0) begin
            txns[t].retried = 1'b1;
            retried_q[a].push_back(t);
          end
          tb_pending[a]++;
        end
        RspPCrdGrant: begin
          check(tb_pending[a] > 0, $sformatf("PCrdGrant to agent %0d with no retry pending", a));
          check(ing_rsp_flit.err == RespOkay, $sformatf(
                "PCrdGrant to agent %0d carries err %s", a, ing_rsp_flit.err.name()));
          for (int step = 1; step < Agents; step++) begin
            int other = (last_grant + step) % Agents;
            if (other == a) break;
            check(tb_pending[other] == 0, $sformatf(
                  "grant to agent %0d passed over agent %0d", a, other));
          end
          last_grant = a;
          tb_pending[a]--;
          credits[a]++;
        end
        default: check(1'b0, "unexpected response from the ingress");
      endcase
    end

    // Allocation into the POC
    if (alloc_valid && alloc_ready) begin
      int a = int'(alloc_flit.src);
      int t = busy_txn_by_tag(a, int'(alloc_flit.txn));
      int e = int'(u_poc.u_store.spare_idx_q);
      check(t >= 0, "allocation of an unknown request");
      if (t >= 0) begin
        check(!alloc_flit.allow_retry || !txns[t].retried, "retried request allocated as new");
        check(alloc_flit == request_flit(t, alloc_flit.allow_retry), $sformatf(
              "txn %0d allocated with altered flit fields", t));
        check(queued_txns.size() > 0 && queued_txns[0] == t, $sformatf(
              "txn %0d left the request queue out of order", t));
        if (queued_txns.size() > 0 && queued_txns[0] == t) void'(queued_txns.pop_front());
        txns[t].accepted = 1'b1;
        txns[t].expect_retry = 1'b0;
        txns[t].entry = e;
        check(entry_txn[e] < 0, "allocation into a busy entry");
        entry_txn[e] = t;
        line_queue[txns[t].line].push_back(t);
      end
    end

    // Issue into the pipeline
    if (op_valid && op_ready) begin
      int e = int'(op.poc_idx);
      int t = entry_txn[e];
      pipe_t p;
      check(t >= 0, "issue of an empty entry");
      if (t >= 0) begin
        check(op.line == txns[t].line && op.op == txns[t].op && int'(op.requester) == txns[t].agent,
              "operation fields");
        check(int'(op.set) == set_of(op.line), $sformatf(
              "operation set %0h for line %0h", op.set, op.line));
        check(head_of_line(t), $sformatf("txn %0d issued while not first of its line", t));
        check(!txns[t].bi_sleep, $sformatf("txn %0d issued while asleep behind BI", t));

        // Only the first pass since allocation is counted by the pipeline
        check(op.first_pass == !txns[t].issued_once, $sformatf(
              "txn %0d: %s pass %0d after %s has first_pass %0b", t, op.pass.name(),
              txns[t].passes + 1, txns[t].last_outcome.name(), op.first_pass));
        if (txns[t].issued_once && op.pass == PassLookup) begin
          n_lookup_again[int'(txns[t].last_outcome)]++;
        end
        txns[t].passes++;

        if (!txns[t].issued_once) issue_cycle[t] = cycle;
        txns[t].issued_once = 1'b1;
      end
      check(!lock_hit(set_of(op.line)), "issue to a locked set");
      check(!(last_issue_valid && last_issue_set == set_of(op.line)), "issue to last cycle's set");
      check(!op.direct || (t >= 0 && txns[t].mem_reads == 0 && !txn_buf.exists(t)
              && (txns[t].op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique}
                  || is_atomic(txns[t].op))),
            $sformatf("send bit for txn %0d, which has a line or a memory read", t));
      check(!op.direct || op.txn == TxnW'(txns[t].tag) && op.requester == AgentIdW'(txns[t].agent),
            "requester and transaction of an operation");
      if (t >= 0) op_holders[t] = op.holders[Agents-1:0];
      p = '{
          txn: t,
          entry: e,
          walk: 1'b0,
          set: set_of(op.line),
          issued: cycle,
          region_hit: op.region_hit || (op.region_late && region_hit[0]),
          direct: op.direct && (op.region_hit || (op.region_late && region_hit[0])),
          pass: op.pass
      };
      pipe_q.push_back(p);
    end
    last_issue_valid = op_valid && op_ready;
    last_issue_set   = set_of(op.line);

    // Exclusion answer for the operation in F4. An entry that retired in the
    // last two cycles may still be reported.
    while (retired_at.size() > 0 && retired_at[0] < cycle - 2) begin
      void'(retired_set.pop_front());
      void'(retired_way.pop_front());
      void'(retired_at.pop_front());
    end
    foreach (pipe_q[i]) begin
      if (!pipe_q[i].walk && cycle - pipe_q[i].issued == 4) begin
        logic [Ways-1:0] want = expected_exclusion(pipe_q[i].set);
        logic [Ways-1:0] slack = '0;
        foreach (retired_at[k]) begin
          if (retired_set[k] == pipe_q[i].set && retired_way[k] >= 0) slack[retired_way[k]] = 1'b1;
        end
        check((excl_ways & want) == want && (excl_ways & ~(want | slack)) == '0, $sformatf(
              "exclusion for set %0d: %b, expected %b", pipe_q[i].set, excl_ways, want));
      end
    end

    // Buffer reservations and releases
    if (buf_rsv_req && buf_rsv_gnt) begin
      int line_idx = int'(buf_rsv_idx);
      check(buf_owner[line_idx] == -1, "reservation of a line in use");
      if (u_poc.held_refill) begin
        check(!u_poc.held_valid_q, "held line refilled while one is held");
        buf_owner[line_idx]  = HeldOwner;
        buf_filled[line_idx] = 1'b0;
      end else begin
        int e = int'(u_poc.bufsel_idx);
        int t = entry_txn[e];
        check(t >= 0 && head_of_line(t) && !txns[t].bi_sleep, $sformatf(
              "buffer line reserved by txn %0d, which is not awake", t));
        buf_owner[line_idx]  = t;
        buf_filled[line_idx] = 1'b0;
        if (t >= 0) txn_buf[t] = line_idx;
      end
    end

    // The held line goes to a region-miss read a cycle after its allocation
    if (u_poc.held_take) begin
      int line_idx = int'(u_poc.held_idx_q);
      int t = entry_txn[int'(u_poc.region_late_idx_q)];
      check(buf_owner[line_idx] == HeldOwner, "held line taken but not held");
      check(t >= 0 && head_of_line(t) && !txns[t].bi_sleep && !covered(txns[t].line), $sformatf(
            "held line taken by txn %0d, which is not an awake region miss", t));
      check(t >= 0 && !txn_buf.exists(t), $sformatf("txn %0d took a second buffer line", t));
      check(t >= 0 && (is_read(txns[t].op) || is_atomic(txns[t].op)), $sformatf(
            "held line taken by txn %0d, which does not read", t));
      buf_owner[line_idx] = t;
      if (t >= 0) txn_buf[t] = line_idx;
    end
    if (buf_free_valid) begin
      int line_idx = int'(buf_free_idx);
      check(buf_owner[line_idx] >= 0, "release of a free line");
      if (buf_owner[line_idx] >= 0) txn_buf.delete(buf_owner[line_idx]);
      buf_owner[line_idx] = -1;
    end

    if (result_valid) begin
      n_outcome[int'(result.outcome)]++;
      if (entry_txn[int'(result.poc_idx)] >= 0) begin
        txns[entry_txn[int'(result.poc_idx)]].last_outcome = result.outcome;
      end
    end
    if (ing_rsp_valid && ing_rsp_ready && ing_rsp_flit.op == RspRetryAck) n_retry++;
    if (ing_rsp_valid && ing_rsp_ready && ing_rsp_flit.op == RspPCrdGrant) n_grant++;
    if (alloc_valid && alloc_ready && !u_poc.alloc_awake) n_chain_sleep++;
    if (bi_new_valid) n_bi_new++;
    if (mem_job_valid && mem_job_ready && !mem_job.write) begin
      int e = mem_job.handoff ? int'(u_poc.mem_slot_entry) : int'(mem_job.home_txn);
      int t = entry_txn[e];
      if (t >= 0 && !txns[t].decided) n_early_read++;
    end
    if (snoop_done_valid && snoop_done.home_txn < HomeTxnW'(N)) begin
      int t = entry_txn[int'(snoop_done.home_txn)];
      if (t >= 0 && txns[t].forward && !snoop_done.fwded) n_fwd_fallback++;
    end

    if (result_valid && result.outcome == OutProceed) begin
      result_cycle[entry_txn[int'(result.poc_idx)]] = cycle;
    end

    // Reads from F5. The memory master takes one with the line register, the
    // POC's F5 slot for a hand-off and room in its queue, never in the cycle
    // after a take, and the POC hears of it with the registered result.
    direct_next = 0;
    if (result_valid && result_direct) begin
      int t = entry_txn[int'(result.poc_idx)];
      bit handoff = allocates(txns[t].op);
      check(result.outcome == OutProceed && !result.snoop_valid, "read from F5 outside a plan");
      if (buf_ahead_valid && !direct_sent && (!handoff || direct_slot_valid)
          && (quiet_timing || $urandom_range(99) < direct_pct)) begin
        int line_idx = int'(buf_ahead_idx);
        check(buf_owner[line_idx] == -1, "line register holds a line in use");
        check(!txn_buf.exists(t) && txns[t].mem_reads == 0, $sformatf(
              "read from F5 for txn %0d, which has a line or a read", t));
        buf_owner[line_idx] = t;
        buf_filled[line_idx] = 1'b0;
        txn_buf[t] = line_idx;
        txns[t].mem_reads++;
        mem_cycle[t] = cycle;
        direct_next = 1;
        direct_txn = t;
        direct_entry = int'(result.poc_idx);
        direct_sent_handoff <= handoff;
        direct_sent_line <= BufIdxW'(line_idx);
        n_direct++;
      end else begin
        n_direct_refused++;
      end
    end
    if (direct_sent) begin
      int t = direct_txn;
      int line_idx = int'(direct_sent_line);
      event_t ev;
      ev = new_event();
      ev.due = cycle + 3 + $urandom_range(30);
      ev.txn = t;
      ev.line = txns[t].line;
      if (direct_sent_handoff) begin
        check(txns[t].decided && txns[t].home_data && txns[t].ack_exp && !txns[t].grant_sent
                && !txns[t].snoop_exp,
              $sformatf("txn %0d handed off from F5 against its plan", t));
        grant_home_txn(t, int'(CompAckTxnBase) + int'(direct_slot), txns[t].ack_exp,
                       "CompData of a read from F5");
        txns[t].grant_sent = 1'b1;
        buf_owner[line_idx] = -1;
        txn_buf.delete(t);
        ev.kind = EvAgentData;
        ev.agent = txns[t].agent;
        ev.state = txns[t].grant_state;
        n_handoff++;
      end else begin
        ev.kind = EvMemDone;
        ev.mem.home_txn = HomeTxnW'(direct_entry);
        ev.mem.write = 1'b0;
        ev.mem.err = RespOkay;
        ev.agent = line_idx;
      end
      push_event(ev);
    end
    direct_sent <= direct_next;

    // Result consumed by the POC a cycle after F5. A BI that completed
    // meanwhile leaves the entry awake.
    if (result_late_valid) begin
      int t = entry_txn[int'(result_late.poc_idx)];
      int b = int'(result_late.bi_idx);
      if (result_late.outcome == OutSleepBi && bis[b].valid && bis[b].line == txns[t].line) begin
        txns[t].bi_sleep = 1'b1;
        txns[t].bi_idx   = b;
        bi_sleep_at[t]   = cycle;
      end
    end

    // Snoop jobs
    if (snoop_job_valid && snoop_job_ready) begin
      int e = int'(snoop_job.home_txn);
      int t = entry_txn[e];
      check(t >= 0 && txns[t].snoop_exp && !txns[t].snoop_sent, "snoop job not in the plan");
      if (t >= 0) begin
        check(
            snoop_job.op == txns[t].snoop_op && snoop_job.targets[Agents-1:0] == txns[t].targets
              && snoop_job.line == txns[t].line && int'(snoop_job.fwd_tgt) == txns[t].agent
              && int'(snoop_job.fwd_txn) == txns[t].tag,
            "snoop job fields");
        txns[t].snoop_sent = 1'b1;
        answer_snoop(t, snoop_job);
      end
    end

    // Memory jobs. A handed-off read names its CompAck slot and carries its
    // CompData, which the data path sends once the line is in.
    if (mem_job_valid && mem_job_ready) begin
      int e = mem_job.handoff ? int'(u_poc.mem_slot_entry) : int'(mem_job.home_txn);
      int t = entry_txn[e];
      int line_idx = int'(mem_job.buf_line);
      event_t ev;
      check(t >= 0 && mem_job.line == txns[t].line, "memory job for the wrong line");
      check(buf_owner[line_idx] == t, $sformatf(
            "memory job on buffer line %0d not held by txn %0d", line_idx, t));
      ev = new_event();
      ev.due = cycle + 3 + $urandom_range(30);
      ev.kind = EvMemDone;
      ev.txn = t;
      ev.mem.home_txn = mem_job.home_txn;
      ev.mem.write = mem_job.write;
      ev.mem.err = RespOkay;
      if (t >= 0 && !mem_job.write) begin
        txns[t].mem_reads++;
        mem_cycle[t] = cycle;
        check(txns[t].mem_reads == 1, $sformatf("txn %0d read memory twice", t));
        check(is_read(txns[t].op) || is_atomic(txns[t].op),
              "memory read for a request that takes no data");
        buf_filled[line_idx] = 1'b0;
        ev.line = txns[t].line;
        if (mem_job.handoff) begin
          line_state_e want = txns[t].grant_state;
          check(txns[t].decided && txns[t].home_data && txns[t].ack_exp && !txns[t].grant_sent
                  && (!txns[t].snoop_exp || txns[t].snoop_done)
                  && !(txns[t].forward && txns[t].fwded),
                $sformatf("txn %0d handed off before its plan allows (%b%b%b%b%b%b%b)", t,
                          txns[t].decided, txns[t].home_data, txns[t].ack_exp,
                          txns[t].grant_sent, txns[t].snoop_exp, txns[t].snoop_done,
                          txns[t].forward));
          if (txns[t].dirty && want == StUC) want = StUD;
          check(int'(mem_job.tgt) == txns[t].agent && int'(mem_job.txn) == txns[t].tag
                  && mem_job.state == want,
                $sformatf("txn %0d handed-off CompData fields", t));
          grant_home_txn(t, int'(mem_job.home_txn), txns[t].ack_exp, "handed-off CompData");
          txns[t].grant_sent = 1'b1;
          buf_owner[line_idx] = -1;
          txn_buf.delete(t);
          ev.kind = EvAgentData;
          ev.agent = txns[t].agent;
          ev.state = want;
          n_handoff++;
        end
      end else if (t >= 0 && is_atomic(txns[t].op)) begin
        check(txns[t].alu_done && buf_filled[line_idx] && buf_content[line_idx] == txns[t].line,
              $sformatf("txn %0d wrote memory before its ALU job was done", t));
        txns[t].mem_writes++;
      end else if (t >= 0) begin
        check(txns[t].wb_data_sent && buf_filled[line_idx] && buf_content[line_idx] == txns[t].line,
              "memory write before the writeback data");
        txns[t].mem_writes++;
      end
      if (!mem_job.handoff) ev.agent = line_idx;
      push_event(ev);
    end

    // Hand-off of a read in flight. Its completion, pending or queued, now
    // brings the CompData instead of a memory completion.
    if (late_handoff_valid) begin
      int t = entry_txn[int'(u_poc.late_idx)];
      int line_idx = int'(late_handoff.buf_line);
      line_state_e want;
      check(t >= 0 && txns[t].decided && txns[t].home_data && txns[t].ack_exp
              && !txns[t].grant_sent && txns[t].mem_reads == 1
              && !(txns[t].forward && txns[t].fwded)
              && (!txns[t].snoop_exp || txns[t].snoop_done) && !(mem_job_valid && mem_job_ready),
            $sformatf("txn %0d handed off in flight before its plan allows (%b%b%b%b%b%b%b)", t,
                      txns[t].decided, txns[t].home_data, txns[t].ack_exp, txns[t].grant_sent,
                      txns[t].mem_reads, txns[t].snoop_exp, txns[t].snoop_done));
      if (t >= 0) begin
        mem_done_t kept[$];
        want = txns[t].grant_state;
        if (txns[t].dirty && want == StUC) want = StUD;
        check(int'(late_handoff.tgt) == txns[t].agent && int'(late_handoff.txn) == txns[t].tag
                && late_handoff.state == want && late_handoff.line == txns[t].line
                && buf_owner[line_idx] == t,
              $sformatf("txn %0d hand-off in flight fields", t));
        grant_home_txn(t, int'(late_handoff.home_txn), txns[t].ack_exp, "handed-off CompData");
        txns[t].grant_sent = 1'b1;
        buf_owner[line_idx] = -1;
        txn_buf.delete(t);
        foreach (mem_done_q[i]) begin
          if (mem_done_q[i].write || int'(mem_done_q[i].home_txn) != txns[t].entry) begin
            kept.push_back(mem_done_q[i]);
          end
        end
        mem_done_q = kept;
        foreach (events[i]) begin
          if (events[i].kind == EvMemDone && events[i].txn == t && !events[i].mem.write) begin
            events[i].kind = EvAgentData;
            events[i].agent = txns[t].agent;
            events[i].state = want;
          end
        end
        begin
          bit queued = 1'b0;
          foreach (events[i]) queued |= events[i].kind == EvAgentData && events[i].txn == t;
          if (!queued) begin
            event_t ev;
            ev = new_event();
            ev.due = cycle + 1;
            ev.kind = EvAgentData;
            ev.txn = t;
            ev.agent = txns[t].agent;
            ev.state = want;
            push_event(ev);
          end
        end
        n_handoff++;
        n_late_handoff++;
      end
    end

    // ALU jobs
    if (alu_job_valid && alu_job_ready) begin
      int e = int'(alu_job.home_txn);
      int t = entry_txn[e];
      int line_idx = int'(alu_job.buf_line);
      check(t >= 0 && txns[t].decided && txns[t].grant == GrantAtomic && !txns[t].alu_taken,
            "ALU job not in the plan");
      if (t >= 0) begin
        check(!txns[t].snoop_exp || txns[t].snoop_done, "ALU job before the snoops are in");
        check(
            int'(alu_job.tgt) == txns[t].agent && int'(alu_job.txn) == txns[t].tag
              && alu_job.op == txns[t].op && alu_job.err == RespOkay && alu_job.write,
            "ALU job fields");
        check(alu_job.operand == txns[t].operand, $sformatf(
              "txn %0d ALU operands %h, expected %h", t, alu_job.operand, txns[t].operand));
        check(buf_owner[line_idx] == t && buf_filled[line_idx]
                && buf_content[line_idx] == txns[t].line,
              $sformatf("ALU job for txn %0d on a line without its data", t));
        check(txns[t].from_memory == (txns[t].mem_reads == 1), $sformatf(
              "txn %0d data source (memory reads %0d)", t, txns[t].mem_reads));
        txns[t].alu_taken = 1'b1;
        begin
          event_t ev;
          ev = new_event();
          ev.due = cycle + 3 + $urandom_range(6);
          ev.kind = EvAluDone;
          ev.txn = t;
          push_event(ev);
          ev.due = cycle + 3 + $urandom_range(20);
          ev.kind = EvAluSent;
          push_event(ev);
        end
      end
    end

    // Data responses
    if (dat_job_valid && dat_job_ready) begin
      int t = busy_txn_by_tag(int'(dat_job.tgt), int'(dat_job.txn));
      int line_idx = int'(dat_job.buf_line);
      line_state_e want;
      check(t >= 0 && txns[t].home_data && !txns[t].grant_sent && !txns[t].retired,
            "CompData not in the plan");
      if (t >= 0) begin
        grant_home_txn(t, int'(dat_job.home_txn), txns[t].ack_exp, "CompData");
        want = txns[t].grant_state;
        if (txns[t].dirty && want == StUC) want = StUD;
        check(
            int'(dat_job.tgt) == txns[t].agent && int'(dat_job.txn) == txns[t].tag
              && dat_job.op == DatCompData && dat_job.free_after,
            "CompData fields");
        check(dat_job.state == want, $sformatf(
              "CompData state %s, expected %s", dat_job.state.name(), want.name()));
        check(buf_filled[line_idx] && buf_content[line_idx] == txns[t].line, $sformatf(
              "CompData for txn %0d from a line without its data", t));
        check(buf_owner[line_idx] == t, "CompData from a line the txn does not hold");
        check(txns[t].from_memory == (txns[t].mem_reads == 1), $sformatf(
              "txn %0d data source (memory reads %0d)", t, txns[t].mem_reads));
        txns[t].grant_sent  = 1'b1;
        buf_owner[line_idx] = -1;
        txn_buf.delete(t);
        begin
          event_t ev;
          ev = new_event();
          ev.due = cycle + 1 + $urandom_range(8);
          ev.kind = EvAgentData;
          ev.txn = t;
          ev.agent = txns[t].agent;
          ev.state = dat_job.state;
          push_event(ev);
        end
      end
    end

    // Comp and WbGrant
    if (rsp_valid && rsp_ready) begin
      int t = busy_txn_by_tag(int'(rsp_flit.node), int'(rsp_flit.txn));
      check(t >= 0 && !txns[t].grant_sent && txns[t].decided && !txns[t].retired,
            "response not in the plan");
      if (t >= 0) begin
        grant_home_txn(t, int'(rsp_flit.home_txn),
                       txns[t].ack_exp && rsp_flit.op == RspComp, rsp_flit.op.name());
        check(int'(rsp_flit.node) == txns[t].agent && int'(rsp_flit.txn) == txns[t].tag,
              "response fields");
        check(rsp_flit.err == RespOkay, $sformatf(
              "%s carries err %s", rsp_flit.op.name(), rsp_flit.err.name()));
        if (txns[t].grant == GrantWbGrant) begin
          event_t ev;
          check(rsp_flit.op == RspWbGrant, "expected WbGrant");
          check(txn_buf.exists(t), "WbGrant without a buffer line");
          ev = new_event();
          ev.due = cycle + 1 + $urandom_range(10);
          ev.kind = EvWbData;
          ev.txn = t;
          push_event(ev);
        end else begin
          line_state_e want = txns[t].grant_state;
          if (txns[t].dirty && want == StUC) want = StUD;
          check(rsp_flit.op == RspComp && txns[t].grant == GrantComp, "expected Comp");
          check(rsp_flit.state == want, $sformatf(
                "Comp state %s, expected %s", rsp_flit.state.name(), want.name()));
          check(!txns[t].snoop_exp || txns[t].snoop_done, "Comp before the snoops are in");
          grant_to_agent(t, rsp_flit.state);
          if (txns[t].ack_exp) begin
            event_t ev;
            ev = new_event();
            ev.due = cycle + 1 + $urandom_range(10);
            ev.kind = EvCompAck;
            ev.txn = t;
            push_event(ev);
          end else begin
            if (txns[t].op == ReqWriteBackFull) cache[txns[t].agent][txns[t].line] = CacheI;
            finish_agent(t);
          end
        end
        txns[t].grant_sent = 1'b1;
      end
    end

    // A line returned by a sleeper must not stay held for long
    foreach (txn_buf[t]) begin
      if (txns[t].bi_sleep && txns[t].mem_reads == 0) begin
        check(cycle - sleep_since(t) < 12, $sformatf("txn %0d keeps a line asleep", t));
      end
    end
  endtask

  longint bi_sleep_at[int];

  function automatic longint sleep_since(int t);
    if (!bi_sleep_at.exists(t)) bi_sleep_at[t] = cycle;
    return bi_sleep_at[t];
  endfunction

  function automatic int busy_txn_by_tag(int agent, int tag);
    foreach (busy[agent][line]) begin
      int t = busy[agent][line];
      if (txns[t].tag == tag) return t;
    end
    return -1;
  endfunction

  function automatic bit lock_hit(int set);
    for (int k = 0; k < NumLocks; k++) begin
      if (lock_valid[k] && int'(lock_set[k]) == set) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drive();
    pipe_result_t r;
    bit have_result = 0;

    // Pipeline: operations leaving F6 may wait in a write queue, still locked
    while (pipe_q.size() > 0 && cycle - pipe_q[0].issued >= 6) begin
      pipe_t p = pipe_q.pop_front();
      if (wq_set.size() < QueueLocks && $urandom_range(1)) begin
        wq_set.push_back(p.set);
        wq_release.push_back(cycle + 1 + $urandom_range(3));
      end
    end
    while (wq_set.size() > 0 && wq_release[0] <= cycle) begin
      void'(wq_set.pop_front());
      void'(wq_release.pop_front());
    end
    decided_direct = 0;
    foreach (pipe_q[i]) begin
      if (!pipe_q[i].walk && cycle - pipe_q[i].issued == PipeDepth - 1) begin
        decide(pipe_q[i], r);
        have_result = 1;
      end
    end
    result_late_valid <= result_valid;
    result_late <= result;
    result_valid <= have_result;
    result_direct <= have_result && decided_direct;
    result <= r;

    // A walk takes F0 in a cycle with op_ready low, and the pipeline refuses
    // operations while the walk sits in F1 (of its set only, here of any set).
    begin
      bit ready = !hold_pipe && ($urandom_range(99) < op_ready_pct);
      if (walk_pending) begin
        int set = $urandom_range(Sets - 1);
        pipe_q.push_back('{txn: -1, entry: -1, walk: 1'b1, set: set, issued: cycle,
                         region_hit: 1'b1, direct: 1'b0, pass: PassLookup});
        walk_pending = 0;
        ready = 0;
      end else if (ready && $urandom_range(99) < walk_pct) begin
        ready = 0;
        walk_pending = 1;
      end
      op_ready <= ready;
      for (int bank = 0; bank < CFG.NumBanks; bank++) begin
        bank_ready[bank] <= quiet_timing || $urandom_range(99) < op_ready_pct;
      end
    end

    // Locks for the next cycle: F1 to F6 and the write queues
    begin
      logic [NumLocks-1:0] valid = '0;
      logic [NumLocks-1:0][SetW-1:0] sets = '0;
      int slot = 0;
      foreach (pipe_q[i]) begin
        if (cycle + 1 - pipe_q[i].issued <= 6 && slot < 6) begin
          valid[slot] = 1'b1;
          sets[slot]  = SetW'(pipe_q[i].set);
          slot++;
        end
      end
      foreach (wq_set[i]) begin
        valid[6+i] = 1'b1;
        sets[6+i]  = SetW'(wq_set[i]);
      end
      lock_valid <= valid;
      lock_set   <= sets;
    end

    // Exclusion query for the operation entering F3
    begin
      logic [SetW-1:0] query = '0;
      foreach (pipe_q[i]) if (cycle + 1 - pipe_q[i].issued == 3) query = SetW'(pipe_q[i].set);
      excl_set <= query;
    end

    // BI tracker: announce, complete
    begin
      bit new_valid = 0;
      bit done_valid = 0;
      int done_idx = 0;
      if (bi_new_q.size() > 0) begin
        int b = bi_new_q.pop_front();
        bis[b].visible = 1'b1;
        new_valid = 1;
        bi_new_idx  <= BiIdxW'(b);
        bi_new_line <= bis[b].line;
      end
      for (int b = 0; b < BiN; b++) begin
        if (!done_valid && bis[b].valid && bis[b].visible && !(new_valid && bi_new_idx == BiIdxW'(b))
            && bis[b].done_at <= cycle) begin
          done_valid = 1;
          done_idx   = b;
        end
      end
      if (done_valid) begin
        bis[done_idx].valid   = 1'b0;
        bis[done_idx].visible = 1'b0;
        foreach (txns[t]) begin
          if (txns[t].bi_sleep && txns[t].bi_idx == done_idx && !txns[t].retired) begin
            txns[t].bi_sleep = 1'b0;
            bi_sleep_at.delete(t);
          end
        end
      end
      bi_new_valid  <= new_valid;
      bi_done_valid <= done_valid;
      bi_done_idx   <= BiIdxW'(done_idx);
      for (int b = 0; b < BiN; b++) begin
        bi_valid[b] <= bis[b].valid && bis[b].visible;
        bi_line[b]  <= bis[b].line;
      end
    end

    // Timed events
    begin
      event_t keep[$];
      foreach (events[i]) begin
        event_t ev = events[i];
        if (ev.due > cycle) begin
          keep.push_back(ev);
          continue;
        end
        case (ev.kind)
          EvSnoopDone: snoop_done_q.push_back(ev.done);
          EvMemDone: begin
            if (!ev.mem.write) begin
              buf_content[ev.agent] = ev.line;
              buf_filled[ev.agent]  = 1'b1;
            end
            mem_done_q.push_back(ev.mem);
          end
          EvAgentData: begin
            grant_to_agent(ev.txn, ev.state);
            compack_q.push_back(ev.txn);
          end
          EvCompAck: compack_q.push_back(ev.txn);
          EvWbData: wb_q.push_back(ev.txn);
          EvAluDone: alu_done_q.push_back(ev.txn);
          EvAluSent: alu_sent_q.push_back(ev.txn);
          default: ;
        endcase
      end
      events = keep;
    end

    // Snoop and memory completions, one a cycle each
    if (snoop_done_q.size() > 0) begin
      snoop_done_t d = snoop_done_q.pop_front();
      int t = entry_txn[int'(d.home_txn)];
      after_snoops(t);
      snoop_done_valid <= 1'b1;
      snoop_done <= d;
    end else begin
      snoop_done_valid <= 1'b0;
    end
    if (mem_done_q.size() > 0) begin
      mem_done_t d = mem_done_q.pop_front();
      int t = entry_txn[int'(d.home_txn)];
      if (d.write) txns[t].mem_writes_done++;
      mem_done_valid <= 1'b1;
      mem_done <= d;
    end else begin
      mem_done_valid <= 1'b0;
    end

    // CompAck and writeback data, one a cycle each
    compack_driven = -1;
    if (compack_q.size() > 0 && $urandom_range(99) < ready_pct && !hold_acks) begin
      int t = compack_q.pop_front();
      txns[t].ack_seen = 1'b1;
      compack_driven = t;
      compack_valid <= 1'b1;
      compack_home_txn <= HomeTxnW'(txns[t].home_txn >= 0 ? txns[t].home_txn : txns[t].entry);
    end else begin
      compack_valid <= 1'b0;
    end
    if (wb_q.size() > 0) begin
      int t = wb_q.pop_front();
      int line_idx = txn_buf.exists(t) ? txn_buf[t] : 0;
      wb_query_idx <= IdxW'(txns[t].entry);
      check(txn_buf.exists(t), "writeback data with no buffer line");
      buf_content[line_idx] = txns[t].line;
      buf_filled[line_idx] = 1'b1;
      txns[t].wb_data_sent = 1'b1;
      cache[txns[t].agent][txns[t].line] = CacheI;
      wb_data_valid <= 1'b1;
      wb_data_idx   <= IdxW'(txns[t].entry);
    end else begin
      wb_data_valid <= 1'b0;
    end

    // ALU completions, one a cycle each
    if (alu_done_q.size() > 0) begin
      int t = alu_done_q.pop_front();
      txns[t].alu_done = 1'b1;
      alu_done_valid <= 1'b1;
      alu_done_txn   <= HomeTxnW'(txns[t].entry);
    end else begin
      alu_done_valid <= 1'b0;
    end
    if (alu_sent_q.size() > 0 && $urandom_range(99) < ready_pct) begin
      int t = alu_sent_q.pop_front();
      txns[t].grant_sent = 1'b1;
      alu_sent_valid <= 1'b1;
      alu_sent_txn   <= HomeTxnW'(txns[t].entry);
    end else begin
      alu_sent_valid <= 1'b0;
    end

    // Buffer: the agent port gets the lowest free line while above the floor
    begin
      int free = 0;
      int lowest = -1;
      if ($urandom_range(99) < 5) buf_other = $urandom_range(buf_other_max);
      for (int i = 0; i < BufN; i++) begin
        if (buf_owner[i] == -1) begin
          free++;
          if (lowest < 0) lowest = i;
        end
      end
      buf_room <= (free - buf_other) > int'(CFG.AgentBufFloor);
      buf_rsv_idx <= BufIdxW'(lowest < 0 ? 0 : lowest);

      // The line picked ahead for reads from F5 is the highest free one,
      // offered while two lines stay above the floor so that it never meets
      // the agent port
      begin
        int highest = -1;
        for (int i = BufN - 1; i >= 0 && highest < 0; i--) begin
          if (buf_owner[i] == -1) highest = i;
        end
        buf_ahead_valid <= (free - buf_other) > int'(CFG.AgentBufFloor) + 1 && highest != lowest
            && (quiet_timing || $urandom_range(99) < 90);
        buf_ahead_idx <= BufIdxW'(highest < 0 ? 0 : highest);
      end
    end

    // Ingress grants turn into resends
    for (int a = 0; a < Agents; a++) begin
      if (credits[a] > 0 && retried_q[a].size() > 0) begin
        int t = retried_q[a].pop_front();
        req_flit_t f;
        credits[a]--;
        txns[t].retried = 1'b0;
        txns[t].resent = 1'b1;
        f = request_flit(t, 1'b0);
        req_q.push_back(f);
        req_txn_q.push_back(t);
      end
    end

    // New traffic
    if (gen_rate > 0 && $urandom_range(99) < gen_rate) random_request();

    // REQ head and ready signals
    req_valid <= req_q.size() > 0;
    req_flit <= (req_q.size() > 0) ? req_q[0] : '0;
    ing_rsp_ready <= quiet_timing || $urandom_range(99) < ready_pct;
    rsp_ready <= quiet_timing || $urandom_range(99) < ready_pct;
    dat_job_ready <= quiet_timing || $urandom_range(99) < ready_pct;
    snoop_job_ready <= quiet_timing || $urandom_range(99) < ready_pct;
    mem_job_ready <= quiet_timing || $urandom_range(99) < ready_pct;
    alu_job_ready <= quiet_timing || $urandom_range(99) < ready_pct;

    // Timeouts
    foreach (txns[t]) begin
      if (!txns[t].retired && cycle - txns[t].born == TxnTimeout) begin
        check(1'b0, $sformatf(
              "txn %0d (agent %0d %s) did not complete", t, txns[t].agent, txns[t].op.name()));
      end
    end
  endtask

  // Region lookups answer a cycle after the line, from a register, and port 0
  // looks up the ingress's allocation register
  logic buf_room;
  assign buf_rsv_gnt = buf_rsv_req && buf_room;
  assign region_line[0] = alloc_flit.addr[PaW-1:PaW-LineW];

  assign io_req_valid = '0;
  assign io_req = '0;

  // ---------------------------------------------------------------------------
  // Test sequence

  // Stimulus changes land just after the edge, when the models have run
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic wait_idle(int limit, string what);
    int waited = 0;
    while (waited < limit) begin
      bit idle = req_q.size() == 0;
      foreach (txns[t]) if (!txns[t].retired || txns[t].in_slot) idle = 0;
      if (idle) break;
      wait_cycles(1);
      waited++;
    end
    check(waited < limit, $sformatf("%s: traffic did not drain", what));
    wait_cycles(20);
  endtask

  task automatic check_quiet(string what);
    int held_lines = 0;
    for (int i = 0; i < BufN; i++) if (buf_owner[i] >= 0) held_lines++;
    check(held_lines == 0, $sformatf("%s: %0d buffer lines still held", what, held_lines));
    for (int i = 0; i < BufN; i++) begin
      check(buf_owner[i] != HeldOwner || (u_poc.held_valid_q && int'(u_poc.held_idx_q) == i),
            $sformatf("%s: line %0d is held for region misses but not by the POC", what, i));
    end
    check(u_poc.u_store.entry_valid_q == '0, $sformatf("%s: entries still valid", what));
    check(int'(u_ingress.avail_q) == QueueDepth && u_ingress.queue_used == '0, $sformatf(
          "%s: request queue counts %0d free and %0d used", what, u_ingress.avail_q,
          u_ingress.queue_used));
    check(u_poc.compack_used == '0 && slot_txn.size() == 0, $sformatf(
          "%s: %0d CompAck slots still used", what, u_poc.compack_used));
    for (int a = 0; a < Agents; a++) begin
      check(tb_pending[a] == 0 && credits[a] == 0 && outstanding[a] == 0, $sformatf(
            "%s: agent %0d left pending %0d credits %0d outstanding %0d",
            what,
            a,
            tb_pending[a],
            credits[a],
            outstanding[a]
            ));
    end
  endtask

  task automatic set_line(line_t line, dir_state_e state, logic [Agents-1:0] holders, int owner);
    int set = set_of(line);
    int way = -1;
    for (int w = 0; w < Ways; w++) if (!way_used[set][w] && way < 0) way = w;
    way_used[set][way] = 1'b1;
    way_line[set][way] = line;
    dir[line] = '{dir_present: 1'b1, state: state, holders: holders, owner: owner, way: way};
    for (int a = 0; a < Agents; a++) begin
      if (holders[a]) cache[a][line] = (a == owner) ? (state == DirU ? CacheM : CacheO) : CacheS;
    end
  endtask

  // Accept to memory request on an idle queue
  task automatic test_latency();
    int t;
    line_t miss_line = pool_line(3);
    line_t hit_line = pool_line(5);
    int fail_before = failed;
    cover_pct = 0;
    replay_pct = 0;
    walk_pct = 0;
    op_ready_pct = 100;
    quiet_timing = 1;
    buf_other_max = 0;

    t = next_txn;
    new_request(0, ReqReadShared, miss_line);
    wait_idle(500, "latency, region miss");
    check(
        mem_cycle[t] - accept_cycle[t] == 3, $sformatf(
        "region miss: memory job %0d cycles after accept, budget 3", mem_cycle[t] - accept_cycle[t]
        ));

    set_line(hit_line, DirS, onehot_agent(1), -1);
    t = next_txn;
    new_request(0, ReqReadShared, hit_line);
    wait_idle(500, "latency, lookup");
    check(issue_cycle[t] - accept_cycle[t] == 2, $sformatf(
          "lookup: F0 %0d cycles after accept, budget 2", issue_cycle[t] - accept_cycle[t]));
    check(mem_cycle[t] == result_cycle[t] && mem_cycle[t] - accept_cycle[t] == 7, $sformatf(
          "lookup: memory job %0d cycles after accept, F5 at %0d, budget 7",
          mem_cycle[t] - accept_cycle[t],
          result_cycle[t] - accept_cycle[t]
          ));
    t = next_txn;
    new_request(0, ReqAtomicAdd, pool_line(7));
    wait_idle(500, "latency, atomic region miss");
    check(mem_cycle[t] - accept_cycle[t] == 3, $sformatf(
          "atomic region miss: memory job %0d cycles after accept, budget 3",
          mem_cycle[t] - accept_cycle[t]));

    cover_pct = 100;
    t = next_txn;
    new_request(0, ReqAtomicSwap, pool_line(8));
    wait_idle(500, "latency, atomic lookup");
    check(mem_cycle[t] == result_cycle[t] && mem_cycle[t] - accept_cycle[t] == 7, $sformatf(
          "atomic lookup: memory job %0d cycles after accept, budget 7",
          mem_cycle[t] - accept_cycle[t]));
    cover_pct = 0;

    check_quiet("latency");
    $display("test latency: %0s", failed == fail_before ? "ok" : "FAILED");
  endtask

  // A BI entry placed ahead of an awake head, with a sleeper behind it
  task automatic test_bi_chain();
    line_t line = pool_line(7);
    int r;
    int s;
    int fail_before = failed;
    cover_pct = 0;
    replay_pct = 0;
    quiet_timing = 0;
    set_line(line, DirU, onehot_agent(0), 0);
    hold_pipe = 1;
    r = next_txn;
    new_request(1, ReqReadShared, line);
    s = next_txn;
    new_request(2, ReqReadUnique, line);
    wait_cycles(10);
    check(txns[r].accepted && txns[s].accepted && !txns[r].issued_once, "DR-1 setup");

    // Back-invalidate the line as a walk would
    for (int b = 0; b < BiN; b++) begin
      if (!bis[b].valid) begin
        bis[b].valid = 1'b1;
        bis[b].line = line;
        bis[b].holders = dir[line].holders;
        bis[b].done_at = cycle + 40;
        cache[0][line] = CacheI;
        way_used[set_of(line)][dir[line].way] = 1'b0;
        dir.delete(line);
        bi_new_q.push_back(b);
        break;
      end
    end
    wait_cycles(4);
    hold_pipe = 0;
    wait_idle(2000, "DR-1");
    check(txns[r].retired && txns[s].retired, "DR-1 both complete");
    check_quiet("DR-1");
    $display("test bi_chain: %0s", failed == fail_before ? "ok" : "FAILED");
  endtask

  // An Evict whose line becomes a victim while the Evict waits for F0 sleeps
  // behind the BI entry and is looked up again. A read that replays is looked
  // up again too. Only the first pass of each may be marked first, which the
  // issue check covers, so here we make sure that both cases happened.
  task automatic test_first_pass();
    line_t line = pool_line(17);
    int evict;
    int read;
    int fail_before = failed;
    cover_pct = 0;
    replay_pct = 0;
    quiet_timing = 0;
    set_line(line, DirS, onehot_agent(0) | onehot_agent(1), -1);
    hold_pipe = 1;
    evict = next_txn;
    new_request(0, ReqEvict, line);
    wait_cycles(10);
    check(txns[evict].accepted && !txns[evict].issued_once, "first pass setup");

    // Victim of another request's allocation, as the pipeline would move it
    for (int b = 0; b < BiN; b++) begin
      if (!bis[b].valid) begin
        bis[b].valid = 1'b1;
        bis[b].line = line;
        bis[b].holders = dir[line].holders;
        bis[b].done_at = cycle + 30;
        cache[1][line] = CacheI;
        way_used[set_of(line)][dir[line].way] = 1'b0;
        dir.delete(line);
        bi_new_q.push_back(b);
        break;
      end
    end
    wait_cycles(4);
    hold_pipe = 0;
    wait_idle(2000, "first pass, Evict");
    check(txns[evict].retired && txns[evict].passes == 2, $sformatf(
          "Evict behind a BI entry took %0d passes, expected 2", txns[evict].passes));

    // Replays
    replay_pct = 100;
    read = next_txn;
    new_request(2, ReqReadShared, pool_line(19));
    wait_cycles(40);
    replay_pct = 0;
    wait_idle(2000, "first pass, replay");
    check(txns[read].retired && txns[read].passes > 2, $sformatf(
          "replayed read took %0d passes", txns[read].passes));
    check_quiet("first pass");
    cover_pct = 20;
    replay_pct = 3;
    $display("test first_pass: %0s", failed == fail_before ? "ok" : "FAILED");
  endtask

  // Damaged entries: broadcast, then a rewrite pass with the exact holders
  task automatic test_broadcast();
    line_t owned = pool_line(11);
    line_t shared = pool_line(13);
    int t;
    int u;
    int fail_before = failed;
    replay_pct = 0;
    set_line(owned, DirU, onehot_agent(0), 0);
    damaged_valid = 1;
    damaged_line = owned;
    t = next_txn;
    new_request(1, ReqReadShared, owned);
    wait_idle(1000, "broadcast, dirty owner");
    check(txns[t].broadcast && txns[t].snoop_data && txns[t].mem_reads == 0,
          "broadcast ReadShared took the owner's data");

    set_line(shared, DirS, onehot_agent(1) | onehot_agent(2), -1);
    damaged_valid = 1;
    damaged_line = shared;
    u = next_txn;
    new_request(3, ReqReadUnique, shared);
    wait_idle(1000, "broadcast, sharers");
    check(txns[u].broadcast && !txns[u].snoop_data && txns[u].mem_reads == 1,
          "broadcast ReadUnique read memory");
    check(dir[shared].holders == onehot_agent(3), "broadcast ReadUnique left one holder");
    // Writeback to a damaged entry: a dirty requester writes back, a clean one
    // gets a plain Comp
    begin
      line_t dirty_line = pool_line(15);
      line_t clean_line = pool_line(17);
      int w;
      set_line(dirty_line, DirU, onehot_agent(0), 0);
      damaged_valid = 1;
      damaged_line = dirty_line;
      w = next_txn;
      new_request(0, ReqWriteBackFull, dirty_line);
      wait_idle(1000, "damaged writeback, dirty");
      check(txns[w].grant == GrantWbGrant && txns[w].mem_writes_done == 1,
            "damaged writeback with dirty data reached memory");
      set_line(clean_line, DirU, onehot_agent(1), 1);
      cache[1][clean_line] = CacheS;
      damaged_valid = 1;
      damaged_line = clean_line;
      w = next_txn;
      new_request(1, ReqWriteBackFull, clean_line);
      wait_idle(1000, "damaged writeback, clean");
      check(txns[w].grant == GrantComp && txns[w].mem_writes == 0,
            "damaged writeback without dirty data ended in Comp");
    end
    check_quiet("broadcast");
    $display("test broadcast: %0s", failed == fail_before ? "ok" : "FAILED");
  endtask

  // Far atomics in every directory state, then a burst on distinct lines and
  // a chain on one line
  task automatic test_atomic();
    req_op_e kinds[5] = '{
        ReqAtomicAdd,
        ReqAtomicSwap,
        ReqAtomicCompare,
        ReqAtomicMin,
        ReqAtomicMax
    };
    line_t lines[6];
    bit dirty[6];
    int first;
    int fail_before = failed;
    replay_pct   = 0;
    quiet_timing = 0;
    for (int k = 0; k < 6; k++) lines[k] = pool_line(40 + k);

    // Region miss, then I, S, U clean, U dirty and O with the region hit
    cover_pct = 0;
    first = next_txn;
    new_request(0, ReqAtomicAdd, lines[0]);
    wait_idle(1000, "atomic, region miss");
    cover_pct = 100;
    set_line(lines[2], DirS, onehot_agent(0) | onehot_agent(1), -1);
    set_line(lines[3], DirU, onehot_agent(2), 2);
    cache[2][lines[3]] = CacheE;
    set_line(lines[4], DirU, onehot_agent(1), 1);
    set_line(lines[5], DirO, onehot_agent(2) | onehot_agent(3 % Agents), 2);
    dirty = '{0, 0, 0, 0, 1, 1};
    new_request(1 % Agents, ReqAtomicSwap, lines[1]);
    new_request(0, ReqAtomicCompare, lines[2]);
    new_request(1 % Agents, ReqAtomicMin, lines[3]);
    new_request(2 % Agents, ReqAtomicMax, lines[4]);
    new_request(0, ReqAtomicAdd, lines[5]);
    wait_idle(2000, "atomic, directory states");
    for (int k = 0; k < 6; k++) begin
      int t = first + k;
      check(txns[t].retired && txns[t].alu_done && txns[t].grant_sent
              && txns[t].mem_writes == 1 && txns[t].mem_writes_done == 1,
            $sformatf("%s on line %0d did not run to its memory write", txns[t].op.name(), k));
      check(txns[t].mem_reads == (dirty[k] ? 0 : 1), $sformatf(
            "%s on line %0d read memory %0d times", txns[t].op.name(), k, txns[t].mem_reads));
      check(!dir.exists(lines[k]), $sformatf("line %0d left in the directory", k));
    end

    // A burst on distinct lines and three atomics queued on one line
    first = next_txn;
    foreach (kinds[k]) new_request(k % Agents, kinds[k], pool_line(50 + k));
    for (int a = 0; a < 3; a++) new_request(a % Agents, kinds[a], pool_line(60));
    wait_idle(3000, "atomic, burst");
    for (int t = first; t < next_txn; t++) begin
      check(txns[t].retired && txns[t].mem_writes_done == 1, $sformatf(
            "burst %s did not complete", txns[t].op.name()));
    end
    cover_pct = 20;
    check_quiet("atomic");
    $display("test atomic: %0s", failed == fail_before ? "ok" : "FAILED");
  endtask

  // Full entries and a full request queue: retries, grants and resends
  task automatic test_retry();
    int fail_before = failed;
    int retries = 0;
    int first = next_txn;
    hold_pipe = 1;
    cover_pct = 20;
    for (int i = 0; i < AgentEntries + QueueDepth + 3 * Agents; i++) begin
      new_request(i % Agents, ReqReadShared, pool_line(100 + i));
    end
    wait_cycles(300);
    foreach (txns[t]) if (txns[t].retried) retries++;
    check(retries == 3 * Agents, $sformatf("retries %0d, expected %0d", retries, 3 * Agents));
    check(int'(u_ingress.queue_used) == QueueDepth, $sformatf(
          "request queue holds %0d, expected %0d", u_ingress.queue_used, QueueDepth));
    for (int t = first; t < first + int'(AgentEntries + QueueDepth); t++) begin
      check(!txns[t].retried && !txns[t].resent, $sformatf("txn %0d retried with room", t));
    end
    hold_pipe = 0;
    wait_idle(5000, "retry");
    check_quiet("retry");
    $display("test retry: %0s", failed == fail_before ? "ok" : "FAILED");
  endtask

  // Two agents' lines whose low bits differ but whose hashed sets agree must
  // not be issued back to back
  task automatic test_hashed_set();
    line_t first_line = line_at(5, 'h300);
    line_t second_line = line_at(5, 'h301);
    int first;
    int fail_before = failed;
    check(first_line[SetW-1:0] != second_line[SetW-1:0], "the two lines differ in their low bits");
    first = next_txn;
    new_request(0, ReqReadShared, first_line);
    new_request(1, ReqReadShared, second_line);
    wait_idle(1000, "hashed set");
    check(txns[first].retired && txns[first+1].retired, "both requests of one hashed set complete");
    check(issue_cycle.exists(first) && issue_cycle.exists(first + 1)
          && (issue_cycle[first+1] - issue_cycle[first] > 1
              || issue_cycle[first] - issue_cycle[first+1] > 1),
          "requests of one hashed set are not issued in consecutive cycles");
    check_quiet("hashed set");
    $display("test hashed set: %0s", failed == fail_before ? "ok" : "FAILED");
  endtask

  // Owner writes back, completion on the write response
  task automatic test_writeback();
    line_t line = pool_line(9);
    int t;
    int fail_before = failed;
    set_line(line, DirU, onehot_agent(2), 2);
    t = next_txn;
    new_request(2, ReqWriteBackFull, line);
    wait_idle(1000, "writeback");
    check(txns[t].mem_writes == 1 && txns[t].mem_writes_done == 1, "writeback reached memory");
    check(!dir.exists(line), "writeback removed the owner");
    check_quiet("writeback");
    $display("test writeback: %0s", failed == fail_before ? "ok" : "FAILED");
  endtask

  // Every model forgets its state with the slice, and the inputs go idle
  task automatic reset_models();
    txns.delete();
    line_queue.delete();
    dir.delete();
    txn_buf.delete();
    op_holders.delete();
    bi_sleep_at.delete();
    req_q.delete();
    req_txn_q.delete();
    pipe_q.delete();
    wq_set.delete();
    wq_release.delete();
    retired_set.delete();
    retired_way.delete();
    retired_at.delete();
    bi_new_q.delete();
    events.delete();
    compack_q.delete();
    compack_driven = -1;
    slot_txn.delete();
    queued_txns.delete();
    retry_owed_total = 0;
    hold_acks = 0;
    wb_q.delete();
    alu_done_q.delete();
    alu_sent_q.delete();
    snoop_done_q.delete();
    mem_done_q.delete();
    walk_pending = 0;
    last_issue_valid = 0;
    last_grant = Agents - 1;
    damaged_valid = 0;
    for (int e = 0; e < N; e++) entry_txn[e] = -1;
    for (int i = 0; i < BufN; i++) buf_owner[i] = -1;
    for (int a = 0; a < Agents; a++) begin
      cache[a].delete();
      busy[a].delete();
      retried_q[a].delete();
      outstanding[a] = 0;
      credits[a] = 0;
      tb_pending[a] = 0;
    end
    for (int set = 0; set < Sets; set++) begin
      for (int w = 0; w < Ways; w++) way_used[set][w] = 1'b0;
    end
    for (int b = 0; b < BiN; b++) bis[b].valid = 1'b0;
    req_valid = 0;
    op_ready = 0;
    bank_ready = '0;
    lock_valid = '0;
    result_valid = 0;
    bi_valid = '0;
    bi_new_valid = 0;
    bi_done_valid = 0;
    buf_room = 0;
    buf_ahead_valid = 0;
    buf_ahead_idx = '0;
    direct_sent = 0;
    direct_sent_handoff = 0;
    direct_sent_line = '0;
    result_direct = 0;
    result_late_valid = 0;
    snoop_done_valid = 0;
    mem_done_valid = 0;
    compack_valid = 0;
    wb_data_valid = 0;
    alu_done_valid = 0;
    alu_sent_valid = 0;
    alu_job_ready = 0;
    snoop_job_ready = 0;
    mem_job_ready = 0;
    dat_job_ready = 0;
    rsp_ready = 0;
    ing_rsp_ready = 0;
  endtask

  // Reset in the middle of traffic, then a request in the first cycle after it
  task automatic test_reset();
    int fail_before = failed;
    int t;
    cover_pct = 20;
    replay_pct = 3;
    quiet_timing = 0;
    line_pool = Full ? 160 : 96;
    gen_rate = 40;
    wait_cycles(1500 + $urandom_range(500));
    gen_rate = 0;
    rst_n = 1'b0;
    wait_cycles(3);
    reset_models();
    wait_cycles(1);
    t = next_txn;
    new_request(1, ReqReadUnique, pool_line(2));
    req_valid = 1'b1;
    req_flit = req_q[0];
    rst_n = 1'b1;
    wait_idle(2000, "after reset");
    check(accept_cycle.exists(t) && accept_cycle[t] == 0,
          "request in the first cycle after reset was not taken at once");
    gen_rate = 40;
    wait_cycles(2000);
    gen_rate = 0;
    wait_idle(TxnTimeout, "traffic after reset");
    check_quiet("reset");
    $display("test reset: %0s", failed == fail_before ? "ok" : "FAILED");
  endtask

  task automatic test_random();
    int fail_before = failed;
    int count_before = next_txn;
    for (int k = 0; k < 4; k++) begin
      n_outcome[k] = 0;
      n_lookup_again[k] = 0;
    end
    {n_retry, n_grant, n_fwd_fallback, n_early_read, n_chain_sleep, n_bi_new} = '0;
    {n_direct, n_direct_refused, n_handoff, n_late_handoff} = '0;
    {n_slot_grant, n_entry_grant, n_slot_handoff, n_queue_wait} = '0;
    cover_pct = 20;
    replay_pct = 3;
    walk_pct = 1;
    op_ready_pct = 92;
    ready_pct = 80;
    quiet_timing = 0;
    buf_other_max = Full ? 40 : 8;
    max_outstanding = Full ? 8 : 4;
    line_pool = Full ? 160 : 96;
    gen_rate = Full ? 60 : 35;
    atomic_pct = 5;
    wait_cycles(RandomCycles);
    gen_rate = 0;
    wait_idle(TxnTimeout, "random");
    check_quiet("random");
    $display("test random: %0d requests, %0s", next_txn - count_before,
             failed == fail_before ? "ok" : "FAILED");
    $display("  outcomes: %0d proceed, %0d replay, %0d sleep on BI, %0d wait", n_outcome[0],
             n_outcome[1], n_outcome[2], n_outcome[3]);
    $display("  lookups again: %0d after a replay, %0d after a BI sleep, %0d after a wait",
             n_lookup_again[OutReplay], n_lookup_again[OutSleepBi], n_lookup_again[OutWait]);
    $display("  %0d RetryAck, %0d PCrdGrant, %0d chain sleepers, %0d BI entries", n_retry, n_grant,
             n_chain_sleep, n_bi_new);
    $display("  %0d reads before F5, %0d forwarding fallbacks", n_early_read, n_fwd_fallback);
    $display("  %0d grants with a CompAck slot, %0d with the entry, %0d entries retired into a slot",
             n_slot_grant, n_entry_grant, n_slot_handoff);
    $display("  %0d requests queued behind others", n_queue_wait);
    $display("  %0d reads sent from F5, %0d left to their entries, %0d reads handed off (%0d in flight)",
             n_direct, n_direct_refused, n_handoff, n_late_handoff);
    check(n_direct > 0 && n_direct_refused > 0 && n_handoff > 0,
          "random traffic sent no read from F5, refused none or handed off no read");
    check(n_slot_handoff > 0 && n_queue_wait > 0 && (Full || n_entry_grant > 0),
          "random traffic did not use the CompAck table, fill it and queue requests");
    check(n_lookup_again[OutReplay] + n_lookup_again[OutSleepBi] + n_lookup_again[OutWait] > 0,
          "random traffic looked no request up again");
  endtask

  // CompAck table: a request meets its line in the table and sleeps until the
  // CompAck, grants beyond the table's slots wait in their entries, and an
  // Evict frees its entry without any CompAck.
  task automatic test_compack();
    int fail_before = failed;
    int first;
    int sleeper;
    int evict;
    int waiting = 0;
    line_t line = pool_line(200);
    cover_pct = 0;
    replay_pct = 0;
    quiet_timing = 1;
    hold_acks = 1;

    // Hit, and a request already asleep behind the entry when it retires
    first = next_txn;
    new_request(0, ReqReadShared, line);
    new_request(2, ReqReadShared, pool_line(201));
    new_request(3, ReqReadUnique, pool_line(201));
    wait_cycles(300);
    check(txns[first].grant_sent && txns[first].retired && txns[first].in_slot, $sformatf(
          "txn %0d did not retire into a CompAck slot", first));
    check(txns[first+1].in_slot && txns[first+2].accepted && !txns[first+2].issued_once,
          $sformatf("txn %0d was woken when the entry ahead retired into its slot", first + 2));
    sleeper = next_txn;
    new_request(1, ReqReadUnique, line);
    wait_cycles(200);
    check(txns[sleeper].accepted && !txns[sleeper].issued_once, $sformatf(
          "txn %0d was looked up before the CompAck of its line", sleeper));

    // Full. The Evict takes a line past those of the reads, because one owed
    // a CompAck would rightly hold it until the end.
    first = next_txn;
    for (int i = 0; i < int'(Slots) + 2; i++) begin
      new_request((2 + i) % Agents, ReqReadShared, pool_line(210 + i));
    end
    evict = next_txn;
    set_line(pool_line(212 + int'(Slots)), DirS, onehot_agent(3), -1);
    new_request(3, ReqEvict, pool_line(212 + int'(Slots)));
    wait_cycles(400);
    for (int t = first; t < evict; t++) begin
      check(txns[t].grant_sent, $sformatf("txn %0d has no grant", t));
      if (txns[t].home_txn < int'(CompAckTxnBase)) begin
        waiting++;
        check(!txns[t].retired, $sformatf("txn %0d retired before its CompAck", t));
      end
    end
    // One slot stays ready for each grant path and one for reads from F5, so
    // the RSP path's spare is never used by CompData.
    check(int'(u_poc.compack_used) + int'(u_poc.rsp_slot_valid) + int'(u_poc.dat_slot_valid)
          + int'(direct_slot_valid) == Slots, $sformatf("%0d CompAck slots used with the table full", u_poc.compack_used));
    check(waiting == int'(Slots) + 4 - int'(u_poc.compack_used), $sformatf(
          "%0d grants named their entry with %0d slots used", waiting, u_poc.compack_used));
    check(txns[evict].retired, "Evict waits for a CompAck");

    hold_acks = 0;
    wait_idle(3000, "compack");
    check(txns[sleeper].retired, "sleeper did not complete after the CompAck");
    quiet_timing = 0;
    cover_pct = 20;
    replay_pct = 3;
    check_quiet("compack");
    $display("test compack: %0s", failed == fail_before ? "ok" : "FAILED");
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    trace = $test$plusargs("trace");
    for (int e = 0; e < N; e++) entry_txn[e] = -1;
    for (int i = 0; i < BufN; i++) buf_owner[i] = -1;
    for (int k = 0; k < 4; k++) begin
      n_outcome[k] = 0;
      n_lookup_again[k] = 0;
    end
    for (int a = 0; a < Agents; a++) begin
      outstanding[a] = 0;
      credits[a] = 0;
      tb_pending[a] = 0;
      agent_tag[a] = 0;
    end
    req_valid = 0;
    req_flit = '0;
    op_ready = 0;
    bank_ready = '0;
    lock_valid = '0;
    lock_set = '0;
    result_valid = 0;
    result = '0;
    excl_set = '0;
    bi_valid = '0;
    for (int b = 0; b < BiN; b++) bi_line[b] = '0;
    bi_new_valid = 0;
    bi_new_idx = '0;
    bi_new_line = '0;
    bi_done_valid = 0;
    bi_done_idx = '0;
    buf_room = 0;
    buf_ahead_valid = 0;
    buf_ahead_idx = '0;
    direct_sent = 0;
    direct_sent_handoff = 0;
    direct_sent_line = '0;
    result_direct = 0;
    result_late_valid = 0;
    buf_rsv_idx = '0;
    snoop_job_ready = 0;
    snoop_done_valid = 0;
    snoop_done = '0;
    mem_job_ready = 0;
    mem_done_valid = 0;
    mem_done = '0;
    dat_job_ready = 0;
    rsp_ready = 0;
    ing_rsp_ready = 0;
    compack_valid = 0;
    compack_home_txn = '0;
    wb_data_valid = 0;
    wb_data_idx = '0;
    wb_query_idx = '0;
    alu_job_ready = 0;
    alu_done_valid = 0;
    alu_done_txn = '0;
    alu_sent_valid = 0;
    alu_sent_txn = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    wait_cycles(2);

    test_latency();
    test_bi_chain();
    test_first_pass();
    test_writeback();
    test_broadcast();
    test_atomic();
    test_compack();
    test_retry();
    test_hashed_set();
    test_reset();
    test_random();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
