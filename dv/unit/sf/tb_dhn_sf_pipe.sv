// Snoop-filter pipeline against a directory model written from the flow tables
module tb_dhn_sf_pipe #(
    parameter int unsigned Build = 0,
    parameter int unsigned RandomOps = 3000
);

  import dhn_pkg::*;

  // Builds 2 and 3 deepen the write queues, so that several operations of one
  // bank are in flight and queued writes hold their sets
  function automatic dhn_cfg_t test_cfg(int unsigned build);
    dhn_cfg_t cfg;
    cfg = (build % 2 == 0) ? DhnFullSmallCfg : DhnPtrSmallCfg;
    if (build >= 2) cfg.WriteQueueDepth = 4;
    return cfg;
  endfunction

  localparam dhn_cfg_t CFG = test_cfg(Build);
  localparam bit Pointer = CFG.PointerDir;
  localparam int unsigned NumWays = CFG.NumWays;
  localparam int unsigned NumBanks = CFG.NumBanks;
  localparam int unsigned NumSets = CFG.NumSets;
  localparam int unsigned Rows = NumSets / NumBanks;
  localparam int unsigned Agents = CFG.NumAgents;
  localparam int unsigned BiEntries = CFG.BiEntries;
  localparam int unsigned SetW = set_w(CFG);
  localparam int unsigned BankW = bank_w(CFG);
  localparam int unsigned NumLocks = 6 + CFG.NumBanks * CFG.WriteQueueDepth;
  localparam int unsigned PayloadW = dir_payload_w(CFG);
  localparam int unsigned WideCodeW = PayloadW + secded_check_w(PayloadW);
  localparam int unsigned NarrowW = narrow_payload_w(CFG);
  localparam int unsigned NarrowCodeW = NarrowW + secded_check_w(NarrowW);
  localparam logic [MaxAgents-1:0] AllAgents = MaxAgents'((65'd1 << Agents) - 1);

  //--------------------------------------------------------------------------
  // Checks

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL cycle %0d: %s", cycle, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  //--------------------------------------------------------------------------
  // Clock, reset and the device

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;
  always @(posedge clk) cycle++;

  logic op_valid;
  pipe_op_t op;
  logic op_ready;
  logic [NumBanks-1:0] bank_ready;
  logic [NumLocks-1:0] lock_valid;
  logic [NumLocks-1:0][SetW-1:0] lock_set;
  logic result_valid;
  pipe_result_t result;
  logic direct_valid;
  mem_job_t direct_job;
  logic [SetW-1:0] excl_set;
  logic [NumWays-1:0] excl_ways;
  logic [BiEntries-1:0] bi_valid;
  logic [LineW-1:0] bi_line[BiEntries];
  logic bi_free;
  logic bi_alloc_valid;
  bi_alloc_t bi_alloc;
  logic vsel_valid;
  dir_info_t vsel_entries[NumWays];
  logic [NumWays-1:0] vsel_candidates;
  logic [NumWays-1:0] vsel_way_onehot;
  logic vsel_found;
  logic choose_valid;
  logic [LineW-1:0] choose_line;
  logic choose_advance;
  region_choice_t choice;
  logic inc_valid;
  logic [LineW-1:0] inc_line;
  region_choice_t inc_choice;
  logic [RegionIdxW-1:0] inc_index;
  logic dec_valid;
  logic [RegionIdxW-1:0] dec_index;
  logic walk_valid;
  walk_req_t walk;
  logic walk_ready;
  logic walk_done_valid;
  logic [SetW-1:0] walk_done_set;
  logic [NumWays-1:0] walk_done_remaining;
  logic [NumWays-1:0] way_enable;
  logic [NumWays-1:0] way_draining;
  logic inject_valid;
  logic inject_wide;
  logic inject_double;
  logic inject_done;
  ecc_event_t ecc_event;
  pipe_event_t pipe_event;
  logic entry_alloc;
  logic entry_free;

  dhn_sf_pipe #(
      .CFG(CFG)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .op_valid_i           (op_valid),
      .op_i                 (op),
      .op_ready_o           (op_ready),
      .region_late_hit_i    (1'b0),
      .bank_ready_o         (bank_ready),
      .lock_valid_o         (lock_valid),
      .lock_set_o           (lock_set),
      .result_valid_o       (result_valid),
      .result_o             (result),
      .direct_valid_o       (direct_valid),
      .direct_job_o         (direct_job),
      .excl_set_o           (excl_set),
      .excl_ways_i          (excl_ways),
      .bi_valid_i           (bi_valid),
      .bi_line_i            (bi_line),
      .bi_free_i            (bi_free),
      .bi_alloc_valid_o     (bi_alloc_valid),
      .bi_alloc_o           (bi_alloc),
      .vsel_valid_o         (vsel_valid),
      .vsel_entries_o       (vsel_entries),
      .vsel_candidates_o    (vsel_candidates),
      .vsel_way_onehot_i    (vsel_way_onehot),
      .vsel_found_i         (vsel_found),
      .choose_valid_o       (choose_valid),
      .choose_line_o        (choose_line),
      .choose_advance_o     (choose_advance),
      .choice_i             (choice),
      .inc_valid_o          (inc_valid),
      .inc_line_o           (inc_line),
      .inc_choice_o         (inc_choice),
      .inc_index_i          (inc_index),
      .dec_valid_o          (dec_valid),
      .dec_index_o          (dec_index),
      .walk_valid_i         (walk_valid),
      .walk_i               (walk),
      .walk_ready_o         (walk_ready),
      .walk_done_valid_o    (walk_done_valid),
      .walk_done_set_o      (walk_done_set),
      .walk_done_remaining_o(walk_done_remaining),
      .way_enable_i         (way_enable),
      .way_draining_i       (way_draining),
      .inject_valid_i       (inject_valid),
      .inject_wide_i        (inject_wide),
      .inject_double_i      (inject_double),
      .inject_done_o        (inject_done),
      .ecc_event_o          (ecc_event),
      .pipe_event_o         (pipe_event),
      .entry_alloc_o        (entry_alloc),
      .entry_free_o         (entry_free)
  );

  // The real region registers, with the second lookup port for the testbench
  logic [LineW-1:0] lookup_line[2];
  logic lookup_hit[2];
  logic region_dec_valid[2];
  logic [RegionIdxW-1:0] region_dec_index[2];
  logic bi_dec_valid;
  logic [RegionIdxW-1:0] bi_dec_index;

  assign region_dec_valid[0] = dec_valid;
  assign region_dec_index[0] = dec_index;
  assign region_dec_valid[1] = bi_dec_valid;
  assign region_dec_index[1] = bi_dec_index;
  logic [LineW-1:0] tb_lookup_line;
  logic [LineW-1:0] check_lookup_line;

  always_comb begin
    lookup_line[0] = tb_lookup_line;
    lookup_line[1] = check_lookup_line;
  end

  dhn_region_filter #(
      .CFG(CFG)
  ) u_region (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .skip_disable_i  (1'b0),
      .lookup_line_i   (lookup_line),
      .lookup_hit_o    (lookup_hit),
      .choose_valid_i  (choose_valid),
      .choose_line_i   (choose_line),
      .choose_advance_i(choose_advance),
      .choice_o        (choice),
      .inc_valid_i     (inc_valid),
      .inc_line_i      (inc_line),
      .inc_choice_i    (inc_choice),
      .inc_index_o     (inc_index),
      .dec_valid_i     (region_dec_valid),
      .dec_index_i     (region_dec_index)
  );

  //--------------------------------------------------------------------------
  // Directory model

  typedef struct {
    bit present;
    dir_state_e state;
    logic [MaxAgents-1:0] holders;
    bit coarse;
    logic [NumGroups-1:0] groups;
    int owner;
    int region;
    int way;
  } mentry_t;

  function automatic mentry_t no_entry();
    mentry_t entry;
    entry.present = 1'b0;
    entry.state = DirI;
    entry.holders = '0;
    entry.coarse = 1'b0;
    entry.groups = '0;
    entry.owner = 0;
    entry.region = 0;
    entry.way = -1;
    return entry;
  endfunction

  mentry_t dir[longint];
  longint way_line[NumSets][NumWays];
  bit way_damaged[NumSets][NumWays];
  int damaged_region[NumSets][NumWays];

  // Errors planted in the arrays: 0 none, 1 single, 2 double
  int narrow_error[NumSets];
  int wide_error[NumSets][NumWays];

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

  function automatic int set_of(longint line);
    return int'(line % longint'(NumSets)) ^ set_hash(line >> SetW);
  endfunction

  // Partial tag: the tag folded by XOR into six bits
  function automatic int partial_of(longint line);
    longint tag = line >> SetW;
    int folded = 0;
    while (tag != 0) begin
      folded ^= int'(tag % 64);
      tag = tag >> 6;
    end
    return folded;
  endfunction

  // A tag with the same partial tag, for step below 64
  function automatic int alias_tag(int tag, int step);
    return tag ^ (step << 6) ^ step;
  endfunction

  function automatic logic [MaxAgents-1:0] bit_of(int agent);
    return MaxAgents'(1) << agent;
  endfunction

  function automatic logic [NumGroups-1:0] groups_of(logic [MaxAgents-1:0] agents);
    logic [NumGroups-1:0] groups = '0;
    for (int g = 0; g < NumGroups; g++) groups[g] = |agents[g*GroupSize+:GroupSize];
    return groups;
  endfunction

  // Agents the entry lists. A coarse entry lists every agent of a set group.
  function automatic logic [MaxAgents-1:0] listed(mentry_t entry);
    logic [MaxAgents-1:0] agents = '0;
    if (!entry.coarse) return entry.holders & AllAgents;
    for (int g = 0; g < NumGroups; g++) begin
      if (entry.groups[g]) agents[g*GroupSize+:GroupSize] = '1;
    end
    return agents & AllAgents;
  endfunction

  function automatic mentry_t set_exact(mentry_t entry, logic [MaxAgents-1:0] agents);
    entry.holders = agents;
    entry.coarse  = Pointer && $countones(agents) > NumPointers;
    entry.groups  = entry.coarse ? groups_of(agents) : '0;
    if (entry.coarse) entry.holders = '0;
    return entry;
  endfunction

  function automatic mentry_t add_agent(mentry_t entry, int agent);
    if (entry.coarse) begin
      entry.groups |= groups_of(bit_of(agent));
      return entry;
    end
    return set_exact(entry, entry.holders | bit_of(agent));
  endfunction

  function automatic mentry_t remove_agent(mentry_t entry, int agent);
    if (!entry.coarse) entry.holders &= ~bit_of(agent);
    return entry;
  endfunction

  function automatic bit empty(mentry_t entry);
    return entry.coarse ? entry.groups == '0 : entry.holders == '0;
  endfunction

  function automatic bit owned(mentry_t entry);
    return entry.state inside {DirU, DirO};
  endfunction

  // Expected F5 result of a pass that proceeds
  typedef struct {
    bit snoop_valid;
    snp_op_e snoop_op;
    logic [MaxAgents-1:0] targets;
    bit broadcast;
    bit mem_read;
    bit mem_write;
    grant_kind_e grant;
    line_state_e grant_state;
    bit freed;
    bit allocate;
    bit keep;
    mentry_t next;
  } expect_t;

  function automatic expect_t no_expect();
    expect_t e;
    e.snoop_valid = 1'b0;
    e.snoop_op = SnpOnce;
    e.targets = '0;
    e.broadcast = 1'b0;
    e.mem_read = 1'b0;
    e.mem_write = 1'b0;
    e.grant = GrantNone;
    e.grant_state = StI;
    e.freed = 1'b0;
    e.allocate = 1'b0;
    e.keep = 1'b1;
    e.next = no_entry();
    return e;
  endfunction

  function automatic expect_t snoop_to(expect_t e, snp_op_e kind, logic [MaxAgents-1:0] targets);
    e.snoop_valid = targets != '0;
    e.snoop_op = kind;
    e.targets = targets;
    return e;
  endfunction

  function automatic mentry_t unique_to(mentry_t entry, int agent);
    entry = set_exact(entry, bit_of(agent));
    entry.state = DirU;
    entry.owner = agent;
    return entry;
  endfunction

  // Normal flows, from the agent request and I/O request tables
  function automatic expect_t expect_normal(req_op_e kind, int r, mentry_t d, bit region_hit);
    expect_t e;
    logic [MaxAgents-1:0] holders;
    logic [MaxAgents-1:0] others;
    bit r_holds;
    e = no_expect();
    e.next = d;
    holders = listed(d);
    others = holders & ~bit_of(r);
    if (kind == ReqCleanUnique) begin
      r_holds = d.present && d.state inside {DirS, DirO}
          && (d.coarse ? (d.state == DirO && d.owner == r) : holders[r]);
      if (!r_holds) kind = ReqReadUnique;
    end
    case (kind)
      ReqReadShared: begin
        e.grant = GrantCompData;
        if (!d.present) begin
          e.mem_read = region_hit;
          e.grant_state = StUC;
          e.allocate = 1'b1;
          e.keep = 1'b0;
          e.next = unique_to(d, r);
        end else if (d.state == DirS) begin
          e.mem_read = 1'b1;
          e.grant_state = StSC;
          e.keep = 1'b0;
          e.next = add_agent(d, r);
        end else begin
          e = snoop_to(e, SnpSharedFwd, bit_of(d.owner));
          e.grant_state = StSC;
          e.keep = 1'b0;
          e.next = add_agent(d, r);
          e.next.state = DirO;
        end
      end
      ReqReadUnique: begin
        e.grant = GrantCompData;
        e.grant_state = StUC;
        e.keep = 1'b0;
        e.next = unique_to(d, r);
        if (!d.present) begin
          e.mem_read = region_hit;
          e.allocate = 1'b1;
        end else if (d.state == DirU && d.owner != r) begin
          e = snoop_to(e, SnpUniqueFwd, bit_of(d.owner));
        end else if (d.state == DirU) begin
          e.mem_read = 1'b1;
        end else begin
          e = snoop_to(e, SnpUnique, others);
          e.mem_read = d.state == DirS;
        end
      end
      ReqCleanUnique: begin
        e = snoop_to(e, SnpUnique, others);
        e.grant = GrantComp;
        e.grant_state = (d.state == DirO && d.owner == r) ? StUD : StUC;
        e.keep = 1'b0;
        e.next = unique_to(d, r);
      end
      ReqMakeUnique: begin
        e.grant = GrantComp;
        e.grant_state = StUD;
        e.keep = 1'b0;
        e.allocate = !d.present;
        if (d.present) e = snoop_to(e, SnpMakeInvalid, others);
        e.next = unique_to(d, r);
      end
      ReqWriteBackFull: begin
        if (d.present && owned(d) && d.owner == r) begin
          e.grant = GrantWbGrant;
          e.mem_write = 1'b1;
          e.keep = 1'b0;
          e.next = remove_agent(d, r);
          e.next.state = DirS;
          e.freed = d.state == DirU || empty(e.next);
        end else begin
          e.grant = GrantComp;
        end
      end
      ReqEvict: begin
        e.grant = GrantComp;
        if (d.present && holders[r]) begin
          e.keep = 1'b0;
          e.next = remove_agent(d, r);
          if (owned(d) && d.owner == r) e.next.state = DirS;
          e.freed = (d.state == DirU && d.owner == r) || empty(e.next);
        end
      end
      ReqIoRead: begin
        e.grant = GrantIo;
        if (d.present && owned(d)) begin
          e = snoop_to(e, SnpOnce, bit_of(d.owner));
        end else begin
          e.mem_read = region_hit;
        end
      end
      ReqIoWriteFull, ReqIoWritePart: begin
        e.grant = GrantIo;
        e.mem_write = 1'b1;
        if (d.present) begin
          e = snoop_to(e, (kind == ReqIoWriteFull) ? SnpMakeInvalid : SnpUnique, holders);
          e.keep = 1'b0;
          e.freed = 1'b1;
        end
      end
      default: begin
        e.grant = GrantAtomic;
        e.mem_write = 1'b1;
        if (d.present) begin
          e = snoop_to(e, SnpUnique, holders);
          e.mem_read = d.state == DirS;
          e.keep = 1'b0;
          e.freed = 1'b1;
        end else begin
          e.mem_read = region_hit;
        end
      end
    endcase
    if (e.freed) e.next.present = 1'b0;
    return e;
  endfunction

  // First pass on a damaged entry with no clean hit, from the error flows
  function automatic expect_t expect_damaged(req_op_e kind, int r);
    expect_t e;
    e = no_expect();
    e.broadcast = 1'b1;
    e.snoop_valid = 1'b1;
    e.targets = AllAgents;
    case (kind)
      ReqReadShared: begin
        e.snoop_op = SnpShared;
        e.targets = AllAgents & ~bit_of(r);
        e.grant = GrantCompData;
        e.grant_state = StSC;
      end
      ReqReadUnique, ReqCleanUnique: begin
        e.snoop_op = SnpUnique;
        e.grant = GrantCompData;
        e.grant_state = StUC;
      end
      ReqMakeUnique: begin
        e.snoop_op = SnpMakeInvalid;
        e.grant = GrantComp;
        e.grant_state = StUD;
      end
      ReqIoRead: begin
        e.snoop_op = SnpOnce;
        e.grant = GrantIo;
      end
      ReqIoWriteFull: begin
        e.snoop_op = SnpMakeInvalid;
        e.grant = GrantIo;
        e.mem_write = 1'b1;
      end
      ReqIoWritePart: begin
        e.snoop_op = SnpUnique;
        e.grant = GrantIo;
        e.mem_write = 1'b1;
      end
      ReqWriteBackFull: begin
        e.broadcast = 1'b0;
        e.snoop_op = SnpOnce;
        e.targets = bit_of(r);
        e.grant = GrantWbGrant;
        e.mem_write = 1'b1;
      end
      ReqEvict: begin
        e.broadcast = 1'b0;
        e.snoop_valid = 1'b0;
        e.targets = '0;
        e.grant = GrantComp;
      end
      default: begin
        e.snoop_op = SnpUnique;
        e.grant = GrantAtomic;
        e.mem_write = 1'b1;
      end
    endcase
    return e;
  endfunction

  // Rewrite pass: an exact entry from the holders the snoops reported
  function automatic expect_t expect_rewrite(req_op_e kind, int r, logic [MaxAgents-1:0] after,
                                             bit owner_valid, int owner, bit had_entry);
    expect_t e;
    mentry_t n;
    e = expect_damaged(kind, r);
    e.broadcast = 1'b0;
    e.snoop_valid = 1'b0;
    e.targets = '0;
    e.snoop_op = SnpOnce;
    e.keep = 1'b0;
    n = no_entry();
    n.present = 1'b1;
    case (kind)
      ReqReadShared: begin
        if (after == '0) begin
          e.grant_state = StUC;
          n = unique_to(n, r);
        end else begin
          e.grant_state = StSC;
          n = set_exact(n, after | bit_of(r));
          n.state = owner_valid ? DirO : DirS;
          n.owner = owner;
        end
      end
      ReqReadUnique, ReqCleanUnique, ReqMakeUnique: n = unique_to(n, r);
      default: begin
        if (owner_valid || $countones(after) == 1) begin
          n = set_exact(n, after);
          n.owner = owner_valid ? owner : $clog2(after);
          n.state = (after == bit_of(n.owner)) ? DirU : DirO;
        end else if (after != '0) begin
          n = set_exact(n, after);
          n.state = DirS;
        end else begin
          n.present = 1'b0;
        end
      end
    endcase
    // An exact set with no holder leaves the line without an entry, so a
    // clean entry that the pass finds is freed rather than rewritten.
    e.allocate = n.present;
    e.freed = had_entry && !n.present;
    e.next = n;
    return e;
  endfunction

  //--------------------------------------------------------------------------
  // Environment models: exclusions, victim select, back-invalidation

  // Ways recorded by "POC entries", answered a cycle after the query
  logic [NumWays-1:0] excluded  [NumSets];
  logic [NumWays-1:0] excl_given[NumSets];

  always @(posedge clk) begin
    excl_ways <= excluded[excl_set];
    excl_given[excl_set] <= excluded[excl_set];
  end

  // Victim with the fewest holders, lowest way on a tie
  always @(posedge clk) begin
    int best;
    int best_count;
    best = 0;
    best_count = MaxAgents + 1;
    for (int w = 0; w < NumWays; w++) begin
      if (vsel_candidates[w] && $countones(vsel_entries[w].holders) < best_count) begin
        best = w;
        best_count = $countones(vsel_entries[w].holders);
      end
    end
    vsel_way_onehot <= (vsel_candidates != '0) ? NumWays'(1) << best : '0;
    vsel_found      <= vsel_valid && vsel_candidates != '0;
  end

  // Back-invalidation entries
  typedef struct {
    bit valid;
    longint line;
    int region;
    mentry_t entry;
  } bi_model_t;

  bi_model_t bi[BiEntries];
  int bi_completions = 0;
  int bi_hold_cycles = 0;

  function automatic int bi_count();
    int count = 0;
    for (int i = 0; i < BiEntries; i++) count += bi[i].valid;
    return count;
  endfunction

  always_comb begin
    for (int i = 0; i < BiEntries; i++) begin
      bi_valid[i] = bi[i].valid;
      bi_line[i]  = LineW'(bi[i].line);
    end
    bi_free = int'(BiEntries) - bi_count() - int'(bi_alloc_valid) > 0;
  end

  logic bi_free_seen;
  always @(posedge clk) bi_free_seen <= bi_free;

  //--------------------------------------------------------------------------
  // Operations as the POC would issue them

  typedef enum int {
    OpQueued,
    OpInFlight,
    OpSleepBi,
    OpWaitAny,
    OpDone
  } op_status_e;

  typedef struct {
    req_op_e kind;
    longint line;
    int requester;
    pipe_pass_e pass;
    logic [MaxAgents-1:0] holders;
    bit owner_valid;
    int owner;
    op_status_e status;
    int bi_index;
    bit region_hit;
    int replays;
    int sleeps;
    int waits;
    bit broadcasted;
    int slot;
    int stage;
    bit excl_recorded;
    logic [NumWays-1:0] f4_excl;
    pipe_outcome_e last_outcome;
    pipe_result_t last_result;
    bit direct;
    int txn;
    int passes;
    bit first_sent;
  } tb_op_t;

  tb_op_t ops[int];
  int order[$];
  int next_id = 0;
  int results_seen = 0;
  int directs_seen = 0;
  logic [SetW-1:0] last_issue_set;
  bit last_issue_valid = 1'b0;
  int issuing = -1;
  bit issue_walk = 1'b0;

  // POC entry numbers carried through the pipeline
  int slot_owner[64];
  initial for (int i = 0; i < 64; i++) slot_owner[i] = -1;

  function automatic void finish_op(int id);
    ops[id].status = OpDone;
    slot_owner[ops[id].slot] = -1;
  endfunction

  function automatic int add_op(req_op_e kind, longint line, int requester);
    tb_op_t o;
    o.holders = '0;
    o.owner_valid = 1'b0;
    o.owner = 0;
    o.region_hit = 1'b0;
    o.replays = 0;
    o.sleeps = 0;
    o.waits = 0;
    o.passes = 0;
    o.first_sent = 1'b0;
    o.broadcasted = 1'b0;
    o.last_outcome = OutProceed;
    o.last_result = '0;
    o.stage = 0;
    o.excl_recorded = 1'b0;
    o.f4_excl = '0;
    o.slot = -1;
    for (int i = 0; i < 64; i++) begin
      if (slot_owner[i] < 0) begin
        o.slot = i;
        slot_owner[i] = next_id;
        break;
      end
    end
    o.kind = kind;
    o.line = line;
    o.requester = requester;
    o.pass = PassLookup;
    o.direct = $urandom_range(3) != 0;
    o.txn = $urandom_range(255);
    o.status = OpQueued;
    o.bi_index = -1;
    ops[next_id] = o;
    order.push_back(next_id);
    next_id++;
    return next_id - 1;
  endfunction

  function automatic bit set_locked(int set);
    for (int l = 0; l < NumLocks; l++) begin
      if (lock_valid[l] && int'(lock_set[l]) == set) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_in_bi(longint line);
    for (int i = 0; i < BiEntries; i++) if (bi[i].valid && bi[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit ops_idle();
    foreach (order[i]) if (ops[order[i]].status != OpDone) return 1'b0;
    return 1'b1;
  endfunction

  // Pick the first eligible operation: first of its line, awake, set free
  function automatic int pick_op(int presented);
    longint busy_lines[$];
    int set;
    bit busy;
    foreach (order[i]) begin
      tb_op_t o;
      o = ops[order[i]];
      if (o.status == OpDone) continue;
      busy = 1'b0;
      foreach (busy_lines[j]) if (busy_lines[j] == o.line) busy = 1'b1;
      busy_lines.push_back(o.line);
      if (busy || o.status != OpQueued) continue;
      set = set_of(o.line);
      if (order[i] == presented) continue;
      if (presented >= 0 && set == set_of(ops[presented].line)) continue;
      if (set_locked(set)) continue;
      if (last_issue_valid && last_issue_set == SetW'(set)) continue;
      return order[i];
    end
    return -1;
  endfunction

  // Drive at the falling edge. An operation is looked up in the region
  // registers one cycle before it is offered, as the POC does at allocation,
  // and the filter's registered result is read when it is offered.
  bit issue_enable = 1'b1;
  int presenting = -1;
  int looking = -1;
  bit looked_hit;
  bit presenting_hit;

  function automatic bit issuable(int id);
    int set;
    if (id < 0 || ops[id].status != OpQueued) return 1'b0;
    set = set_of(ops[id].line);
    return !set_locked(
        set
    ) && !(last_issue_valid && last_issue_set == SetW'(set)) && bank_ready[set%NumBanks];
  endfunction

  always @(negedge clk) begin
    order = order.find(id) with (ops[id].status != OpDone);
    if (!rst_n || issue_walk || !issue_enable) begin
      presenting = -1;
      looking = -1;
    end else begin
      if (presenting >= 0 && ops[presenting].status != OpQueued) presenting = -1;
      if (presenting < 0 && issuable(looking)) begin
        presenting = looking;
        presenting_hit = looked_hit || lookup_hit[0];
      end
      looking = pick_op(presenting);
    end
    tb_lookup_line = (looking >= 0) ? LineW'(ops[looking].line) : '0;
    op_valid <= presenting >= 0;
    op <= '0;
    if (presenting >= 0) begin
      tb_op_t o;
      o = ops[presenting];
      op.poc_idx <= PocIdxW'(o.slot);
      op.op <= o.kind;
      op.pass <= o.pass;
      op.first_pass <= o.passes == 0 && o.pass == PassLookup;
      op.line <= LineW'(o.line);
      op.set <= MaxSetW'(set_of(o.line));
      op.requester <= AgentIdW'(o.requester);
      op.txn <= TxnW'(o.txn);
      op.direct <= o.direct;
      op.region_hit <= (o.pass == PassRewrite) || presenting_hit;
      op.holders <= o.holders;
      op.owner_valid <= o.owner_valid;
      op.owner <= AgentIdW'(o.owner);
    end
  end

  always @(posedge clk) begin
    looked_hit <= (looking >= 0) && line_in_bi(ops[looking].line);
  end

  //--------------------------------------------------------------------------
  // Result checker

  // Read-side expectations from the array rules
  function automatic bit set_full(int set);
    for (int w = 0; w < NumWays; w++) begin
      if (way_enable[w] && !way_draining[w] && way_line[set][w] < 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit damaged_match(int set, longint line);
    for (int w = 0; w < NumWays; w++) begin
      if (way_damaged[set][w] && partial_of(way_line[set][w]) == partial_of(line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [NumWays-1:0] damaged_ways(int set);
    logic [NumWays-1:0] ways = '0;
    for (int w = 0; w < NumWays; w++) ways[w] = way_damaged[set][w];
    return ways;
  endfunction

  function automatic logic [NumWays-1:0] victim_candidates(int set, logic [NumWays-1:0] excl);
    logic [NumWays-1:0] ways = '0;
    for (int w = 0; w < NumWays; w++) begin
      ways[w] = way_enable[w] && !way_draining[w] && way_line[set][w] >= 0
          && !way_damaged[set][w] && !excl[w] && wide_error[set][w] != 2;
    end
    return ways;
  endfunction

  bit expect_event_checks = 1'b1;
  int lookups_again = 0;
  int ecc_events_correctable = 0;
  int ecc_events_uncorrectable = 0;

  // Region commit of a result, expected from the F6 registers a cycle later
  typedef struct {
    bit inc;
    longint line;
    bit dec;
    int dec_region;
    string tag;
  } commit_t;

  commit_t commit_next;
  int commits_checked = 0;
  int same_cycle_commits = 0;

  always @(posedge clk) same_cycle_commits += (inc_valid || dec_valid) && bi_dec_valid;

  function automatic void check_commit();
    commit_t c;
    c = commit_next;
    commit_next = '{inc: 1'b0, line: 0, dec: 1'b0, dec_region: 0, tag: ""};
    if (c.inc) begin
      check(inc_valid && inc_line == LineW'(c.line), {c.tag, ": region increment"});
      check(dir.exists(c.line) && dir[c.line].region < 0, {c.tag, ": new entry before its commit"});
      if (dir.exists(c.line)) dir[c.line].region = int'(inc_index);
      commits_checked++;
    end else begin
      check(!inc_valid, "unexpected region increment");
    end
    if (c.dec) begin
      check(dec_valid && int'(dec_index) == c.dec_region, {c.tag, ": region decrement"});
      commits_checked++;
    end else begin
      check(!dec_valid, "unexpected region decrement");
    end
  endfunction

  // One proceeding result: compare and update the model
  function automatic void apply_result(int id, pipe_result_t res);
    tb_op_t o;
    mentry_t d;
    expect_t e;
    int set;
    int way;
    bit may_alloc;
    bit damaged;
    bit want_direct;
    string tag;
    o = ops[id];
    set = set_of(o.line);
    d = dir.exists(o.line) ? dir[o.line] : no_entry();
    tag = $sformatf("%s line %0h from %0d pass %0d", o.kind.name(), o.line, o.requester, o.pass);
    may_alloc = allocates(o.kind) || o.pass == PassRewrite;

    damaged = o.pass != PassRewrite && !d.present && o.region_hit && damaged_match(set, o.line);
    if (o.pass == PassRewrite) begin
      e = expect_rewrite(o.kind, o.requester, o.holders, o.owner_valid, o.owner, d.present);
    end else if (damaged) begin
      e = expect_damaged(o.kind, o.requester);
    end else begin
      e = expect_normal(o.kind, o.requester, d, o.region_hit);
    end

    check(res.dir_hit == d.present, {tag, ": dir_hit"});
    check(res.snoop_valid == e.snoop_valid, {tag, ": snoop_valid"});
    if (e.snoop_valid) begin
      check(res.snoop_op == e.snoop_op, $sformatf(
            "%s: snoop_op %s, expected %s", tag, res.snoop_op.name(), e.snoop_op.name()));
      check(res.snoop_targets == e.targets, $sformatf(
            "%s: targets %h, expected %h", tag, res.snoop_targets, e.targets));
    end
    check(res.broadcast == e.broadcast, {tag, ": broadcast"});
    check(res.mem_read == e.mem_read, {tag, ": mem_read"});
    check(res.mem_write == e.mem_write, {tag, ": mem_write"});
    check(res.grant == e.grant, $sformatf(
          "%s: grant %s, expected %s", tag, res.grant.name(), e.grant.name()));
    check(res.grant_state == e.grant_state, $sformatf(
          "%s: grant_state %s, expected %s", tag, res.grant_state.name(), e.grant_state.name()));
    check(res.entry_freed == e.freed, {tag, ": entry_freed"});

    // Memory read sent from F5: a miss of ReadShared, ReadUnique, CleanUnique
    // or an atomic, or ReadShared on S, when the POC set the send bit and the
    // region registers hit
    want_direct = o.direct && o.region_hit && o.pass == PassLookup && !damaged && !e.snoop_valid
        && ((o.kind == ReqReadShared && d.present && d.state == DirS) || (!d.present
        && (o.kind inside {ReqReadShared, ReqReadUnique, ReqCleanUnique} || is_atomic(o.kind))));
    check(direct_valid == want_direct, $sformatf("%s: read from F5 %0d, expected %0d", tag,
          direct_valid, want_direct));
    if (want_direct) begin
      check(direct_job.line == LineW'(o.line) && int'(direct_job.tgt) == o.requester
              && int'(direct_job.txn) == o.txn && int'(direct_job.home_txn) == o.slot
              && direct_job.handoff == !is_atomic(o.kind) && !direct_job.write
              && (is_atomic(o.kind) || direct_job.state == e.grant_state),
            {tag, ": fields of the read from F5"});
      directs_seen++;
    end

    // Directory effect
    way = int'(res.way);
    if (e.freed) begin
      check(way == d.way, {tag, ": way of the freed entry"});
      way_line[set][d.way] = -1;
      dir.delete(o.line);
    end else if (e.allocate && !d.present) begin
      check(way_line[set][way] < 0, {tag, ": allocation into a used way"});
      check(!bi_alloc_valid || int'(bi_alloc.way) == way, {tag, ": new entry takes the victim way"
            });
      check(way_enable[way] && !way_draining[way], {tag, ": allocation into a closed way"});
      e.next.present = 1'b1;
      e.next.way = way;
      e.next.region = -1;
      commit_next.inc = 1'b1;
      commit_next.line = o.line;
      commit_next.tag = tag;
      dir[o.line] = e.next;
      way_line[set][way] = o.line;
    end else if (!e.keep && d.present) begin
      check(way == d.way, {tag, ": way of the entry"});
      e.next.present = 1'b1;
      e.next.way = d.way;
      e.next.region = d.region;
      dir[o.line] = e.next;
    end
    if (e.freed) begin
      commit_next.dec = 1'b1;
      commit_next.dec_region = d.region;
      commit_next.tag = tag;
    end

    // Broadcast: the snoops report the line's holders, then a rewrite pass
    if (e.broadcast) begin
      ops[id].pass = PassRewrite;
      ops[id].holders = '0;
      ops[id].owner_valid = 1'b0;
      ops[id].status = OpQueued;
      ops[id].broadcasted = 1'b1;
      if (o.kind == ReqIoRead) begin
        ops[id].holders = rewrite_truth_holders;
        ops[id].owner_valid = rewrite_truth_owner_valid;
        ops[id].owner = rewrite_truth_owner;
      end else if (o.kind == ReqReadShared) begin
        ops[id].holders = rewrite_truth_holders & ~bit_of(o.requester);
        ops[id].owner_valid = rewrite_truth_owner_valid && rewrite_truth_owner != o.requester;
        ops[id].owner = rewrite_truth_owner;
      end
    end else begin
      finish_op(id);
    end
  endfunction

  bit inject_done_seen = 1'b0;
  always @(posedge clk) if (inject_done) inject_done_seen <= 1'b1;

  logic [NumWays-1:0] walk_ways_sent;

  // Holders a broadcast finds, set by the error tests
  logic [MaxAgents-1:0] rewrite_truth_holders = '0;
  bit rewrite_truth_owner_valid = 1'b0;
  int rewrite_truth_owner = 0;

  function automatic bit narrow_read_by(tb_op_t o);
    return o.region_hit || allocates(o.kind) || o.pass == PassRewrite;
  endfunction

  // Wide ways an operation reads, from the array rules
  function automatic logic [NumWays-1:0] wide_read_by(tb_op_t o);
    logic [NumWays-1:0] ways = '0;
    int set = set_of(o.line);
    if (!narrow_read_by(o) || narrow_error[set] == 1) return '0;
    if (narrow_error[set] == 2) return way_enable;
    if ((allocates(o.kind) || o.pass == PassRewrite) && set_full(set)) return way_enable;
    if (!o.region_hit) return '0;
    for (int w = 0; w < NumWays; w++) begin
      ways[w] = way_enable[w] && way_line[set][w] >= 0 &&
          partial_of(way_line[set][w]) == partial_of(o.line);
    end
    return ways;
  endfunction

  // Expected outcome before the decision
  function automatic pipe_outcome_e expect_outcome(int id, output int bi_index);
    tb_op_t o;
    int set;
    bit needs_way;
    mentry_t d;
    expect_t e;
    o = ops[id];
    set = set_of(o.line);
    bi_index = -1;
    if (narrow_error[set] == 1 && narrow_read_by(o)) return OutReplay;
    for (int w = 0; w < NumWays; w++) begin
      if (wide_error[set][w] == 1 && way_line[set][w] >= 0 && wide_read_by(o) [w]) return OutReplay;
    end
    for (int i = 0; i < BiEntries; i++) begin
      if (bi[i].valid && bi[i].line == o.line) begin
        bi_index = i;
        return OutSleepBi;
      end
    end
    d = dir.exists(o.line) ? dir[o.line] : no_entry();
    if (o.pass == PassRewrite) begin
      e = expect_rewrite(o.kind, o.requester, o.holders, o.owner_valid, o.owner, d.present);
    end else if (!d.present && o.region_hit && damaged_match(set, o.line)) begin
      e = expect_damaged(o.kind, o.requester);
    end else begin
      e = expect_normal(o.kind, o.requester, d, o.region_hit);
    end
    needs_way = e.allocate && !d.present && set_full(set);
    if (needs_way && (victim_candidates(set, o.f4_excl) == '0 || !bi_free_seen_at_decision))
      return OutWait;
    return OutProceed;
  endfunction

  bit bi_free_seen_at_decision;
  pipe_outcome_e prepared_outcome;
  int prepared_bi_index;
  logic [NumWays-1:0] prepared_reads;
  bit prepared_narrow;

  // Expectations that depend on the set as it was before a victim left it
  int prepared_id;

  function automatic void prepare_result();
    int id;
    id = slot_owner[int'(result.poc_idx)];
    prepared_id = id;
    bi_free_seen_at_decision = bi_free_seen;
    prepared_outcome = expect_outcome(id, prepared_bi_index);
    prepared_reads = wide_read_by(ops[id]);
    prepared_narrow = narrow_read_by(ops[id]);
  endfunction
  logic [NumWays-1:0] read_ways_expected;

  function automatic void handle_result();
    begin
      int id;
      int bi_index;
      pipe_outcome_e expected;
      tb_op_t o;
      int set;
      id  = slot_owner[int'(result.poc_idx)];
      o   = ops[id];
      set = set_of(o.line);
      results_seen++;
      check(o.status == OpInFlight, $sformatf("result for operation %0d not in flight", id));
      check(!direct_valid || result.outcome == OutProceed, "read from F5 without a proceeding result");
      expected = prepared_outcome;
      bi_index = prepared_bi_index;
      check(result.outcome == expected, $sformatf(
            "%s line %0h: outcome %s, expected %s",
            o.kind.name(),
            o.line,
            result.outcome.name(),
            expected.name()
            ));

      // Tag-read events
      if (expect_event_checks) begin
        int wide;
        bit narrow;
        narrow = prepared_narrow;
        wide   = $countones(prepared_reads);
        check(
            pipe_event.valid && pipe_event.narrow_read == narrow
                  && int'(pipe_event.wide_ways_read) == wide,
            $sformatf(
            "%s line %0h: event narrow %0d wide %0d, expected %0d %0d",
            o.kind.name(),
            o.line,
            pipe_event.narrow_read,
            pipe_event.wide_ways_read,
            narrow,
            wide
            ));
        check(pipe_event.req_class == req_class(o.kind), "event class");

        // Only the first pass counts toward NO_ARRAY and NO_WIDE
        check(pipe_event.first_pass == o.first_sent, $sformatf(
              "%s line %0h pass %0d: event first_pass %0b, sent %0b", o.kind.name(), o.line,
              o.passes, pipe_event.first_pass, o.first_sent));
        if (o.passes > 1 && o.pass == PassLookup) lookups_again++;
      end

      // Errors seen by this operation
      if (narrow_error[set] == 1) begin
        check(
            ecc_event.valid && !ecc_event.uncorrectable && !ecc_event.wide
                  && int'(ecc_event.set) == set,
            "narrow correctable event");
        ecc_events_correctable++;
        narrow_error[set] = 0;
      end else if (narrow_error[set] == 2) begin
        check(
            ecc_event.valid && ecc_event.uncorrectable && !ecc_event.wide
                  && int'(ecc_event.set) == set,
            "narrow uncorrectable event");
        ecc_events_uncorrectable++;
        narrow_error[set] = 0;
      end else if ((prepared_reads & damaged_ways(set)) != '0 && expected != OutReplay) begin
        check(
            ecc_event.valid && ecc_event.uncorrectable && ecc_event.wide
                  && way_damaged[set][int'(ecc_event.way)],
            "wide uncorrectable event");
        ecc_events_uncorrectable++;
      end else if (result.outcome == OutReplay && expected == OutReplay) begin
        int way;
        way = int'(ecc_event.way);
        check(
            ecc_event.valid && !ecc_event.uncorrectable && ecc_event.wide
                  && wide_error[set][way] == 1,
            "wide correctable event");
        ecc_events_correctable++;
        wide_error[set][way] = 0;
      end

      ops[id].last_outcome = result.outcome;
      ops[id].last_result  = result;
      case (result.outcome)
        OutProceed: begin
          if (expected == OutProceed) apply_result(id, result);
          else finish_op(id);
        end
        OutReplay: begin
          ops[id].replays++;
          ops[id].status = OpQueued;
        end
        OutSleepBi: begin
          check(int'(result.bi_idx) == bi_index, "sleep on the matching BI entry");
          ops[id].sleeps++;
          ops[id].bi_index = int'(result.bi_idx);
          ops[id].status   = OpSleepBi;
        end
        default: begin
          ops[id].waits++;
          ops[id].status = OpWaitAny;
        end
      endcase
    end
  endfunction

  // Back-invalidation allocations
  function automatic void handle_bi_alloc();
    begin
      int slot;
      int set;
      int way;
      longint line;
      mentry_t d;
      slot = -1;
      for (int i = BiEntries - 1; i >= 0; i--) if (!bi[i].valid) slot = i;
      check(slot >= 0, "BI allocation with the tracker full");
      line = longint'(bi_alloc.entry.line);
      set  = set_of(line);
      way  = int'(bi_alloc.way);
      check(way_line[set][way] == line, $sformatf("BI entry line %0h is not in way %0d", line, way
            ));
      check(!way_damaged[set][way], "damaged way moved to BI");
      check(
          !(walk_done_valid ? excl_given[set][way] : result_valid && ops[prepared_id].f4_excl[way]),
          $sformatf("excluded way %0d of set %0d moved to BI", way, set));
      d = dir.exists(line) ? dir[line] : no_entry();
      check(d.present && bi_alloc.entry.state == d.state && bi_alloc.entry.holders == listed(d
            ) && int'(bi_alloc.entry.region) == d.region && (!owned(d
            ) || int'(bi_alloc.entry.owner) == d.owner) && bi_alloc.entry.coarse == d.coarse,
            $sformatf("BI entry of line %0h matches the directory", line));
      if (slot >= 0) begin
        bi[slot].valid  = 1'b1;
        bi[slot].line   = line;
        bi[slot].region = d.region;
        bi[slot].entry  = d;
      end
      dir.delete(line);
      way_line[set][way] = -1;
    end
  endfunction

  // Completing BI entries, oldest first, after a while
  task automatic complete_bi(int index);
    @(negedge clk);
    bi_dec_valid = 1'b1;
    bi_dec_index = RegionIdxW'(bi[index].region);
    bi[index].valid = 1'b0;
    bi_completions++;
    foreach (order[i]) begin
      if (ops[order[i]].status == OpSleepBi && ops[order[i]].bi_index == index)
        ops[order[i]].status = OpQueued;
      if (ops[order[i]].status == OpWaitAny) ops[order[i]].status = OpQueued;
    end
    @(negedge clk);
    bi_dec_valid = 1'b0;
  endtask

  bit auto_bi = 1'b1;
  always @(negedge clk) begin
    if (rst_n && auto_bi && bi_count() > 0 && !bi_dec_valid) begin
      bi_hold_cycles++;
      if (bi_hold_cycles > 6 + int'($urandom_range(0, 8))) begin
        bi_hold_cycles = 0;
        for (int i = 0; i < BiEntries; i++) begin
          if (bi[i].valid) begin
            fork
              complete_bi(i);
            join_none
            break;
          end
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Array access helpers for the error tests

  logic [NarrowCodeW-1:0] narrow_copy[NumBanks][Rows];
  logic [WideCodeW-1:0] wide_copy[NumBanks][NumWays][Rows];
  event scramble_way;
  int scramble_target;

  for (genvar b = 0; b < NumBanks; b++) begin : g_peek
    assign narrow_copy[b] = dut.u_banks.g_bank[b].u_array.u_narrow.memory_q;
    for (genvar w = 0; w < NumWays; w++) begin : g_way
      assign wide_copy[b][w] = dut.u_banks.g_bank[b].u_array.g_way[w].u_wide.memory_q;
      always @(scramble_way) begin
        if (scramble_target == w) begin
          for (int row = 0; row < Rows; row++) begin
            dut.u_banks.g_bank[b].u_array.g_way[w].u_wide.memory_q[row] = WideCodeW'({
              $urandom, $urandom, $urandom
            });
          end
        end
      end
    end
  end

  function automatic logic [NarrowCodeW-1:0] narrow_word(int set);
    return narrow_copy[set%NumBanks][set/NumBanks];
  endfunction

  function automatic logic [WideCodeW-1:0] wide_word(int set, int way);
    return wide_copy[set%NumBanks][way][set/NumBanks];
  endfunction

  // Extended Hamming check of a stored word, from the textbook layout: data
  // bits fill the positions that are not powers of two, check bit j sits at
  // position 2**j, and the top bit is the parity of the whole word.
  function automatic bit code_clean(logic [255:0] code, int data_w);
    int hamming = 1;
    int position[256];
    int next = 1;
    int index = 0;
    int syndrome = 0;
    bit parity = 1'b0;
    while ((1 << hamming) < data_w + hamming + 1) hamming++;
    while (index < data_w) begin
      if ((next & (next - 1)) != 0) begin
        position[index] = next;
        index++;
      end
      next++;
    end
    for (int j = 0; j < hamming; j++) position[data_w+j] = 1 << j;
    for (int i = 0; i < data_w + hamming; i++) if (code[i]) syndrome ^= position[i];
    for (int i = 0; i <= data_w + hamming; i++) parity ^= code[i];
    return syndrome == 0 && parity == 1'b0;
  endfunction

  //--------------------------------------------------------------------------
  // Stimulus helpers

  task automatic wait_idle(int limit = 2000);
    int waited = 0;
    while (!ops_idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(ops_idle(), "operations finish");
    repeat (12) @(posedge clk);
  endtask

  task automatic run(req_op_e kind, longint line, int requester);
    void'(add_op(kind, line, requester));
    wait_idle();
  endtask

  task automatic walk_op(walk_kind_e kind, int row, logic [NumWays-1:0] ways);
    @(negedge clk);
    issue_walk = 1'b1;
    walk_valid <= 1'b1;
    walk.kind  <= kind;
    walk.row   <= 16'(row);
    walk.ways  <= MaxWays'(ways);
    walk_ways_sent = ways;
    do @(posedge clk); while (!walk_ready);
    @(negedge clk);
    walk_valid <= 1'b0;
    issue_walk = 1'b0;
  endtask

  task automatic init_walk();
    for (int row = 0; row < Rows; row++) walk_op(WalkInit, row, '1);
    repeat (4) @(posedge clk);
    for (int set = 0; set < NumSets; set++) begin
      check(narrow_word(set) == '0, $sformatf("init cleared the narrow word of set %0d", set));
      for (int w = 0; w < NumWays; w++) begin
        check(wide_word(set, w) == '0, $sformatf("init cleared way %0d of set %0d", w, set));
      end
    end
  endtask

  // A way that comes back from power-off is written invalid before use
  task automatic way_init();
    way_enable[NumWays-1] = 1'b0;
    scramble_target = NumWays - 1;
    ->scramble_way;
    #1;
    check(wide_word(0, NumWays - 1) != '0, "way contents lost while off");
    for (int row = 0; row < Rows; row++) walk_op(WalkWayInit, row, NumWays'(1) << (NumWays - 1));
    repeat (4) @(posedge clk);
    for (int set = 0; set < NumSets; set++) begin
      check(wide_word(set, NumWays - 1) == '0, $sformatf("way init cleared set %0d", set));
    end
    way_enable[NumWays-1] = 1'b1;
  endtask

  task automatic inject(bit wide, bit double);
    @(negedge clk);
    inject_valid  <= 1'b1;
    inject_wide   <= wide;
    inject_double <= double;
    @(negedge clk);
    inject_valid <= 1'b0;
  endtask

  // A line of a given set, with a chosen tag
  function automatic longint line_at(int set, int tag);
    return (longint'(tag) << SetW) | longint'(set ^ set_hash(longint'(tag)));
  endfunction

  function automatic mentry_t entry_of(longint line);
    return dir.exists(line) ? dir[line] : no_entry();
  endfunction

  //--------------------------------------------------------------------------
  // Directed tests

  // Every row of the request table, reached from an empty line each time
  task automatic table_rows();
    int a = 0;
    int b = 1;
    int c = 2;
    int x = Pointer ? 9 : 3;
    longint line;
    int tag = 'h40;

    // ReadShared: I, S, U, O
    line = line_at(1, tag++);
    run(ReqReadShared, line, a);
    check(entry_of(line).state == DirU, "ReadShared I gives U");
    run(ReqReadShared, line, b);
    check(entry_of(line).state == DirO, "ReadShared U gives O");
    run(ReqReadShared, line, c);
    check(entry_of(line).state == DirO, "ReadShared O keeps O");
    run(ReqEvict, line, a);
    check(entry_of(line).state == DirS, "owner Evict gives S");
    run(ReqReadShared, line, a);
    check(entry_of(line).state == DirS, "ReadShared S adds a sharer");

    // ReadUnique: I, U, S, O
    line = line_at(2, tag++);
    run(ReqReadUnique, line, a);
    run(ReqReadUnique, line, b);
    check(entry_of(line).owner == b, "ReadUnique U moves the owner");
    run(ReqReadShared, line, c);
    run(ReqReadUnique, line, a);
    check(entry_of(line).state == DirU && entry_of(line).owner == a, "ReadUnique O");
    run(ReqEvict, line, a);
    run(ReqReadShared, line, b);
    run(ReqReadShared, line, c);
    run(ReqReadUnique, line, x);
    check(entry_of(line).state == DirU && entry_of(line).owner == x, "ReadUnique S");

    // CleanUnique: holder in S, owner in O, non-holder, miss
    line = line_at(3, tag++);
    run(ReqReadShared, line, a);
    run(ReqEvict, line, a);
    run(ReqCleanUnique, line, b);
    check(entry_of(line).owner == b, "CleanUnique on a miss allocates");
    run(ReqReadShared, line, a);
    run(ReqCleanUnique, line, b);
    run(ReqReadShared, line, c);
    run(ReqCleanUnique, line, a);
    run(ReqReadShared, line, b);
    run(ReqEvict, line, a);
    run(ReqReadShared, line, x);
    run(ReqCleanUnique, line, x);

    // MakeUnique: miss and shared
    line = line_at(4, tag++);
    run(ReqMakeUnique, line, a);
    run(ReqReadShared, line, b);
    run(ReqMakeUnique, line, c);
    check(entry_of(line).owner == c, "MakeUnique takes the line");

    // WriteBackFull: owner alone, owner of O, not owner, miss
    line = line_at(5, tag++);
    run(ReqWriteBackFull, line, a);
    run(ReqReadUnique, line, a);
    run(ReqWriteBackFull, line, b);
    run(ReqWriteBackFull, line, a);
    check(!entry_of(line).present, "WriteBackFull of the only owner frees");
    run(ReqReadUnique, line, a);
    run(ReqReadShared, line, b);
    run(ReqWriteBackFull, line, a);
    check(entry_of(line).state == DirS, "WriteBackFull of O leaves S");

    // Evict: holder, non-holder, last holder
    line = line_at(6, tag++);
    run(ReqReadShared, line, a);
    run(ReqEvict, line, b);
    run(ReqReadShared, line, b);
    run(ReqEvict, line, b);
    run(ReqEvict, line, a);
    check(!entry_of(line).present, "last Evict frees");
    run(ReqEvict, line, a);

    // Atomics: miss, shared, owned
    line = line_at(7, tag++);
    run(ReqAtomicAdd, line, a);
    run(ReqReadShared, line, a);
    run(ReqReadShared, line, b);
    run(ReqAtomicSwap, line, c);
    check(!entry_of(line).present, "atomic frees");
    run(ReqReadUnique, line, b);
    run(ReqAtomicCompare, line, b);
    run(ReqReadShared, line, c);
    run(ReqAtomicMin, line, a);
    run(ReqAtomicMax, line, a);

    // I/O requests
    line = line_at(8, tag++);
    run(ReqIoRead, line, a);
    run(ReqReadShared, line, a);
    run(ReqIoRead, line, b);
    run(ReqReadShared, line, b);
    run(ReqIoRead, line, c);
    run(ReqIoWritePart, line, c);
    run(ReqIoWritePart, line, c);
    run(ReqReadShared, line, a);
    run(ReqReadShared, line, c);
    run(ReqEvict, line, a);
    run(ReqIoRead, line, b);
    run(ReqIoWriteFull, line, b);
    run(ReqIoWriteFull, line, b);

    // Pointer overflow to coarse, then back to exact
    if (Pointer) begin
      line = line_at(9, tag++);
      for (int agent = 0; agent < 6; agent++) run(ReqReadShared, line, agent);
      check(entry_of(line).coarse, "a fifth sharer makes the entry coarse");
      run(ReqEvict, line, 1);
      check(entry_of(line).coarse && entry_of(line).groups == NumGroups'(2'b11),
            "coarse Evict keeps group bits");
      run(ReqCleanUnique, line, 2);
      check(!entry_of(line).coarse && entry_of(line).owner == 2,
            "CleanUnique by a non-owner of a coarse entry leaves pointer mode");
      for (int agent = 4; agent < 9; agent++) run(ReqReadShared, line, agent);
      run(ReqCleanUnique, line, 2);
      check(entry_of(line).state == DirU && entry_of(line).owner == 2,
            "CleanUnique by the owner of a coarse entry");
      for (int agent = 3; agent < 9; agent++) run(ReqReadShared, line, agent);
      run(ReqWriteBackFull, line, 2);
      check(entry_of(line).coarse && entry_of(line).state == DirS, "coarse owner writeback");
      run(ReqMakeUnique, line, 12);
      check(!entry_of(line).coarse, "MakeUnique rewrites exactly");
    end
  endtask

  // Region-miss allocation reads only the narrow word
  task automatic region_miss();
    longint line;
    line = line_at(10, 'h3aa1);
    run(ReqReadShared, line, 1);
    check(ops[next_id-1].region_hit == 1'b0, "fresh line is a region miss");
    check(ops[next_id-1].last_result.mem_read == 1'b0, "no memory read in a region-miss result");
  endtask

  // Full set: victim choice, exclusions, BI full, BI match
  task automatic victims();
    bit filler[BiEntries];
    int set = 11;
    longint lines[8];
    int id;
    for (int i = 0; i < 8; i++) lines[i] = line_at(set, 'h100 + i * 'h41);
    for (int i = 0; i < NumWays; i++) run(ReqReadShared, lines[i], i % Agents);
    run(ReqReadShared, lines[0], 1);
    check(set_full(set), "set is full");

    // A new line takes a victim
    auto_bi = 1'b0;
    run(ReqReadUnique, lines[NumWays], 2);
    check(bi_count() == 1, "one victim moved");

    // The victim line meets its BI entry
    for (int i = 0; i < BiEntries; i++) begin
      if (bi[i].valid) id = add_op(ReqReadShared, bi[i].line, 3);
    end
    repeat (30) @(posedge clk);
    check(ops[id].sleeps == 1 && ops[id].status == OpSleepBi, "request sleeps on its BI entry");

    // Every way excluded: wait
    excluded[set] = '1;
    id = add_op(ReqReadShared, lines[NumWays+1], 0);
    repeat (30) @(posedge clk);
    check(ops[id].waits >= 1, "full set with every way excluded waits");
    excluded[set] = '0;
    for (int i = 0; i < BiEntries; i++) if (bi[i].valid) complete_bi(i);
    wait_idle();

    // Tracker full: wait
    for (int i = 0; i < BiEntries; i++) begin
      filler[i] = !bi[i].valid;
      if (filler[i]) begin
        bi[i].valid  = 1'b1;
        bi[i].line   = line_at(15, 'h7000 + i);
        bi[i].region = -1;
      end
    end
    id = add_op(ReqReadShared, lines[NumWays+2], 1);
    repeat (30) @(posedge clk);
    check(ops[id].waits >= 1, "full set with the BI tracker full waits");
    for (int i = 0; i < BiEntries; i++) if (filler[i]) bi[i].valid = 1'b0;
    for (int i = 0; i < BiEntries; i++) if (bi[i].valid) complete_bi(i);
    foreach (order[i]) if (ops[order[i]].status == OpWaitAny) ops[order[i]].status = OpQueued;
    wait_idle();
    auto_bi = 1'b1;
    repeat (100) @(posedge clk);
  endtask

  // Errors in the narrow word and in a wide way
  task automatic errors();
    longint line;
    int set;
    int way;
    int id;

    // Correctable narrow: replay once, word written back clean
    set  = 12;
    line = line_at(set, 'h555);
    inject(1'b0, 1'b0);
    run(ReqReadShared, line, 0);
    check(inject_done_seen, "narrow injection taken");
    narrow_error[set] = 1;
    id = add_op(ReqReadShared, line, 1);
    wait_idle();
    check(ops[id].replays == 1, "narrow single error replays once");
    check(code_clean(256'(narrow_word(set)), NarrowW), "narrow word corrected in the array");

    // Correctable wide: replay once, way written back clean
    line = line_at(set, 'h556);
    inject_done_seen = 1'b0;
    inject(1'b1, 1'b0);
    run(ReqReadShared, line, 0);
    check(inject_done_seen, "wide injection taken");
    way = entry_of(line).way;
    wide_error[set][way] = 1;
    id = add_op(ReqReadShared, line, 2);
    wait_idle();
    check(ops[id].replays == 1, "wide single error replays once");
    check(code_clean(256'(wide_word(set, way)), PayloadW), "wide way corrected in the array");

    // Uncorrectable narrow: rebuilt from a full read
    inject_done_seen = 1'b0;
    inject(1'b0, 1'b1);
    run(ReqReadShared, line_at(set, 'h557), 3);
    check(inject_done_seen, "narrow double injection taken");
    narrow_error[set] = 2;
    id = add_op(ReqReadShared, line_at(set, 'h555), 3);
    wait_idle();
    check(ops[id].replays == 0 && ops[id].last_outcome == OutProceed, "narrow rebuild proceeds");
    check(code_clean(256'(narrow_word(set)), NarrowW), "narrow word rebuilt in the array");
    run(ReqReadShared, line_at(set, 'h556), 1);

    // Uncorrectable wide: all-present, broadcast, rewrite into another way
    set = 13;
    line = line_at(set, 'h600);
    inject_done_seen = 1'b0;
    inject(1'b1, 1'b1);
    run(ReqReadUnique, line, 1);
    check(inject_done_seen, "wide double injection taken");
    way = entry_of(line).way;
    way_damaged[set][way] = 1'b1;
    damaged_region[set][way] = entry_of(line).region;
    rewrite_truth_holders = bit_of(1);
    rewrite_truth_owner_valid = 1'b1;
    rewrite_truth_owner = 1;
    dir.delete(line);
    id = add_op(ReqIoRead, line, 0);
    wait_idle();
    check(ops[id].broadcasted && ecc_events_uncorrectable > 0, "damaged way broadcasts");
    check(entry_of(line).present && entry_of(line).way != way, "exact entry in another way");
    run(ReqReadShared, line, 2);
    check(entry_of(line).state == DirO, "later request hits the exact entry");

    // An alias of the damaged partial tag broadcasts too
    rewrite_truth_holders = '0;
    rewrite_truth_owner_valid = 1'b0;
    run(ReqReadShared, line_at(set, alias_tag('h600, 3)), 2);
    run(ReqWriteBackFull, line_at(set, alias_tag('h600, 5)), 2);
    run(ReqEvict, line_at(set, alias_tag('h600, 6)), 2);

    // The damaged way is never a victim
    for (int i = 0; i < 6; i++) run(ReqReadShared, line_at(set, 'h610 + i), 3);
    check(way_line[set][way] == line, "damaged way kept");

    // A flipped tag bit makes a neighbouring tag hit as well when a full set
    // is read whole. The operation replays on the error and then hits once.
    set = 0;
    line = line_at(set, 'h910);
    run(ReqReadShared, line, 0);
    for (int i = 1; i < NumWays - 1; i++) run(ReqReadShared, line_at(set, 'h910 + 'h10 * i), 1);
    inject_done_seen = 1'b0;
    inject(1'b1, 1'b0);
    run(ReqReadShared, line_at(set, 'h911), 2);
    check(inject_done_seen && set_full(set), "neighbouring tag written with a flipped bit");
    way = entry_of(line_at(set, 'h911)).way;
    wide_error[set][way] = 1;
    id = add_op(ReqReadShared, line, 3);
    wait_idle();
    check(ops[id].replays == 1 && ops[id].last_outcome == OutProceed && ops[id].last_result.dir_hit,
          "a second raw hit replays once");
    check(code_clean(256'(wide_word(set, way)), PayloadW), "neighbouring way corrected");
  endtask


  // Rewrite pass over a clean entry of its line. The POC never sends one,
  // because a broadcast follows only a miss and the line is served one
  // request at a time, so we force the pass to reach this rule of F5.
  task automatic rewrite_over_entry();
    int set = 15;
    longint line;
    int way;
    int id;

    line = line_at(set, 'h700);
    run(ReqReadShared, line, 1);
    way = entry_of(line).way;

    // Holder left: rewritten in place
    id = add_op(ReqIoRead, line, 0);
    ops[id].pass = PassRewrite;
    ops[id].holders = bit_of(2);
    wait_idle();
    check(ops[id].last_outcome == OutProceed && !ops[id].last_result.entry_freed,
          "rewrite with a holder keeps the entry");
    check(entry_of(line).present && entry_of(line).way == way && entry_of(line).owner == 2,
          "exact entry written over the old one");

    // Two clean holders: the next ReadUnique snoops exactly them
    id = add_op(ReqIoRead, line, 0);
    ops[id].pass = PassRewrite;
    ops[id].holders = bit_of(2) | bit_of(3);
    wait_idle();
    check(ops[id].last_outcome == OutProceed && entry_of(line).state == DirS
          && !entry_of(line).coarse, "rewrite with two holders keeps an exact shared entry");
    id = add_op(ReqReadUnique, line, 1);
    wait_idle();
    check(ops[id].last_result.snoop_valid && ops[id].last_result.snoop_op == SnpUnique
          && ops[id].last_result.snoop_targets == (bit_of(2) | bit_of(3)),
          $sformatf("ReadUnique after a rewrite snoops %h, expected the two rewritten holders",
                    ops[id].last_result.snoop_targets));
    check(entry_of(line).state == DirU && entry_of(line).owner == 1, "ReadUnique takes the line");

    // No holder left: entry freed
    id = add_op(ReqIoRead, line, 0);
    ops[id].pass = PassRewrite;
    wait_idle();
    check(ops[id].last_outcome == OutProceed && ops[id].last_result.entry_freed
          && int'(ops[id].last_result.way) == way, "rewrite with no holder frees the entry");
    check(!entry_of(line).present && way_line[set][way] < 0, "freed way is empty");

    // Next request misses
    id = add_op(ReqReadShared, line, 2);
    wait_idle();
    check(!ops[id].last_result.dir_hit && entry_of(line).present,
          "line allocated again after the free");
  endtask

  // Drain and flush walks move entries into BI
  task automatic walks();
    int set = 14;
    int moved_before;
    for (int i = 0; i < NumWays; i++) run(ReqReadShared, line_at(set, 'h800 + i), i % Agents);
    moved_before = bi_completions;
    way_draining[2] = 1'b1;
    walk_op(WalkDrain, set, 4'b0100);
    repeat (10) @(posedge clk);
    check(way_line[set][2] < 0, "drain walk moved the entry of its way");
    walk_op(WalkDrain, set, 4'b0100);
    repeat (10) @(posedge clk);
    run(ReqReadShared, line_at(set, 'h8f0), 1);
    check(way_line[set][2] < 0, "a draining way takes no allocation");
    way_draining[2] = 1'b0;
    walk_op(WalkFlush, set, '1);
    walk_op(WalkFlush, set + 0, '1);
    repeat (200) @(posedge clk);
    check(bi_completions > moved_before, "walked entries complete their BI");
  endtask

  function automatic void handle_walk_done();
    logic [NumWays-1:0] still;
    still = '0;
    for (int w = 0; w < NumWays; w++) still[w] = way_line[int'(walk_done_set)][w] >= 0;
    if (bi_alloc_valid) still[int'(bi_alloc.way)] = 1'b0;
    check((walk_done_remaining & ~still) == '0, "walk remaining ways are valid ways");
    check(walk_done_remaining == (still & walk_ways_sent), "walk remaining ways");
  endfunction

  // Monitors in a fixed order: walk progress and BI moves before results, so
  // a victim leaves its way before the new entry takes it
  always @(posedge clk) begin
    if (!rst_n) begin
      last_issue_valid <= 1'b0;
    end else begin
      last_issue_valid <= (op_valid && op_ready) || (walk_valid && walk_ready);
      last_issue_set   <= (op_valid && op_ready) ? op.set[SetW-1:0] : walk.row[SetW-1:0];
      // Track each operation's stage to know the exclusion answer of its F4
      foreach (order[i]) begin
        if (ops[order[i]].status == OpInFlight) begin
          if (ops[order[i]].stage == 4 && !ops[order[i]].excl_recorded) begin
            ops[order[i]].f4_excl = excl_ways;
            ops[order[i]].excl_recorded = 1'b1;
          end
          if (!vsel_valid) ops[order[i]].stage++;
        end
      end
      if (op_valid && op_ready) begin
        ops[slot_owner[int'(op.poc_idx)]].stage = 1;
        ops[slot_owner[int'(op.poc_idx)]].excl_recorded = 1'b0;
        ops[slot_owner[int'(op.poc_idx)]].status = OpInFlight;
        ops[slot_owner[int'(op.poc_idx)]].region_hit = op.region_hit;
        ops[slot_owner[int'(op.poc_idx)]].first_sent = op.first_pass;
        ops[slot_owner[int'(op.poc_idx)]].passes++;
        check(!set_locked(int'(op.set[SetW-1:0])), "issued into a locked set");
      end
      check_commit();
      if (walk_done_valid) handle_walk_done();
      if (result_valid) prepare_result();
      if (bi_alloc_valid) handle_bi_alloc();
      if (result_valid) handle_result();
      else check(!direct_valid, "read from F5 without a result");
    end
  end

  // Random traffic on few sets with several operations in flight
  task automatic random_traffic(int count);
    req_op_e kinds[14] = '{
        ReqReadShared,
        ReqReadShared,
        ReqReadShared,
        ReqReadUnique,
        ReqCleanUnique,
        ReqMakeUnique,
        ReqWriteBackFull,
        ReqEvict,
        ReqEvict,
        ReqAtomicAdd,
        ReqIoRead,
        ReqIoWriteFull,
        ReqIoWritePart,
        ReqReadShared
    };
    for (int n = 0; n < count; n++) begin
      int set;
      longint line;
      set = $urandom_range(0, 7) + (($urandom_range(0, 1) == 1) ? 8 : 0);
      if (set == 13) set = 12;
      line = line_at(set, $urandom_range(0, 9) * 'h21 + 'h2000);
      void'(add_op(kinds[$urandom_range(0, 13)], line, $urandom_range(0, Agents - 1)));
      if ($urandom_range(0, 3) == 0) begin
        int s = $urandom_range(0, NumSets - 1);
        set_exclusions(s, (s == 13) ? '0 : NumWays'($urandom_range(0, (1 << NumWays) - 1
                       )) & NumWays'($urandom_range(0, (1 << NumWays) - 1)));
      end
      // Entries holding exclusions complete now and then
      while (open_ops() > 12) begin
        @(posedge clk);
        if ($urandom_range(0, 39) == 0) set_exclusions($urandom_range(0, NumSets - 1), '0);
      end
    end
    for (int s = 0; s < NumSets; s++) set_exclusions(s, '0);
    wait_idle(20000);
  endtask

  // A change of the ways recorded for a set stands for a POC entry of that set
  // completing or starting, and a completion wakes the set's waiting requests
  function automatic void set_exclusions(int set, logic [NumWays-1:0] ways);
    excluded[set] = ways;
    foreach (order[i]) begin
      if (ops[order[i]].status == OpWaitAny && set_of(ops[order[i]].line) == set)
        ops[order[i]].status = OpQueued;
    end
  endfunction

  function automatic int open_ops();
    int open = 0;
    foreach (order[i]) open += ops[order[i]].status != OpDone;
    return open;
  endfunction

  // Region counts match the entries and BI entries that point at them
  task automatic check_regions();
    int counts[int];
    bit keep_auto;
    keep_auto = auto_bi;
    auto_bi   = 1'b0;
    repeat (3) @(posedge clk);
    for (int i = 0; i < CFG.NumRegions; i++) counts[i] = 0;
    foreach (dir[line]) counts[dir[line].region]++;
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < NumWays; w++) if (way_damaged[s][w]) counts[damaged_region[s][w]]++;
    end
    for (int i = 0; i < BiEntries; i++) if (bi[i].valid) counts[bi[i].region]++;
    for (int i = 0; i < CFG.NumRegions; i++) begin
      check(int'(u_region.count_q[i]) == counts[i], $sformatf(
            "region %0d count %0d, expected %0d", i, u_region.count_q[i], counts[i]));
    end
    foreach (dir[line]) begin
      check_lookup_line = LineW'(line);
      #1;
      check(u_region.skip_disable_i || u_region.g_lookup[1].covers != '0, $sformatf(
            "line %0h with an entry is covered", line));
    end
    auto_bi = keep_auto;
  endtask

  // Every operation in flight keeps its set locked, and a queued write can
  // hold back a later operation of its set
  int queue_lock_waits = 0;
  int victim_stalls = 0;
  int bi_allocs = 0;
  int walk_moves = 0;
  int same_bank_in_flight = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      int per_bank[NumBanks];
      victim_stalls += vsel_valid;
      bi_allocs += bi_alloc_valid;
      walk_moves += bi_alloc_valid && walk_done_valid;
      for (int b = 0; b < NumBanks; b++) per_bank[b] = 0;
      for (int l = 0; l < 5; l++) if (lock_valid[l]) per_bank[int'(lock_set[l])%NumBanks]++;
      for (int b = 0; b < NumBanks; b++) same_bank_in_flight += per_bank[b] > 1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      foreach (order[i]) begin
        if (ops[order[i]].status == OpInFlight && !(op_valid && op_ready
            && slot_owner[int'(op.poc_idx)] == order[i])) begin
          check(set_locked(set_of(ops[order[i]].line)), "operation in flight holds its set");
        end
      end
      for (int l = 6; l < NumLocks; l++) begin
        if (lock_valid[l]) begin
          foreach (order[i]) begin
            if (ops[order[i]].status == OpQueued && set_of(ops[order[i]].line) == int'(lock_set[l]))
              queue_lock_waits++;
          end
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Sequence

  initial begin
    op_valid = 1'b0;
    op = '0;
    walk_valid = 1'b0;
    walk = '0;
    way_enable = '1;
    way_draining = '0;
    inject_valid = 1'b0;
    inject_wide = 1'b0;
    inject_double = 1'b0;
    bi_dec_valid = 1'b0;
    bi_dec_index = '0;
    tb_lookup_line = '0;
    check_lookup_line = '0;
    vsel_way_onehot = '0;
    vsel_found = 1'b0;
    for (int i = 0; i < BiEntries; i++) begin
      bi[i].valid  = 1'b0;
      bi[i].line   = 0;
      bi[i].region = 0;
      bi[i].entry  = no_entry();
    end
    for (int s = 0; s < NumSets; s++) begin
      excluded[s] = '0;
      excl_given[s] = '0;
      narrow_error[s] = 0;
      for (int w = 0; w < NumWays; w++) begin
        way_line[s][w] = -1;
        way_damaged[s][w] = 1'b0;
        wide_error[s][w] = 0;
      end
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    init_walk();
    way_init();

    $display("table rows");
    table_rows();
    check_regions();
    $display("region miss");
    region_miss();
    $display("victims");
    victims();
    check_regions();
    $display("errors");
    errors();
    check_regions();
    $display("rewrite over an entry");
    rewrite_over_entry();
    check_regions();
    $display("walks");
    walks();
    check_regions();
    $display("random traffic");
    random_traffic(RandomOps);
    repeat (300) @(posedge clk);
    check_regions();

    check(results_seen > 0 && directs_seen > 0, "results and reads from F5 were checked");
    check(victim_stalls > 0, "victim choices held F5");
    check(commits_checked > 0, "region commits were checked");
    check(same_cycle_commits > 0, "a BI decrement met an F6 commit");
    check(bi_allocs > 0 && walk_moves > 0, "victims and walks moved entries");
    check(lookups_again > 0, "operations were looked up again");
    if (CFG.WriteQueueDepth > 2) begin
      check(queue_lock_waits > 0, "a queued write held back an operation of its set");
      check(same_bank_in_flight > 0, "operations of one bank overlapped");
    end
    $display("%0d victim stalls, %0d BI moves (%0d by walks), %0d cycles of queue lock waits",
             victim_stalls, bi_allocs, walk_moves, queue_lock_waits);
    $display("%0d results, %0d correctable and %0d uncorrectable events", results_seen,
             ecc_events_correctable, ecc_events_uncorrectable);
    $display("%0d lookups after a replay, a sleep or a wait", lookups_again);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #50000000;
    $display("FAIL time-out");
    foreach (order[i]) begin
      if (ops[order[i]].status != OpDone) begin
        $display("open op %0d %s line %0h from %0d status %s pass %0d replays %0d waits %0d",
                 order[i], ops[order[i]].kind.name(), ops[order[i]].line, ops[order[i]].requester,
                 ops[order[i]].status.name(), ops[order[i]].pass, ops[order[i]].replays,
                 ops[order[i]].waits);
      end
    end
    $display("bi %0d, locks %b, bank_ready %b, presenting %0d looking %0d", bi_count(), lock_valid,
             bank_ready, presenting, looking);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
