// Snoop-filter pipeline. An operation reads the narrow way-valid word of its
// set (F1, F2), then only the wide ways whose partial tag matched, or every
// enabled way when it may need a victim (F3, F4), and decides the next
// directory state in F5. Writes leave F6 through a small queue per bank that
// keeps the set locked, so no stage ever forwards directory state.
module dhn_sf_pipe #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type op_t = dhn_pkg::pipe_op_t,
    parameter type result_t = dhn_pkg::pipe_result_t,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned NumBanks = CFG.NumBanks,
    localparam int unsigned BiEntries = CFG.BiEntries,
    localparam int unsigned SetW = dhn_pkg::set_w(CFG),
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned WayW = dhn_pkg::WayIdxW,
    localparam int unsigned RegionW = dhn_pkg::RegionIdxW,
    localparam int unsigned NumLocks = 6 + CFG.NumBanks * CFG.WriteQueueDepth
) (
    input logic clk_i,
    input logic rst_ni,

    // Operations from the POC. The POC picks afresh every cycle, so an
    // operation that is not taken may be replaced by another in the next one.
    input  logic                op_valid_i,
    input  op_t                 op_i,
    output logic                op_ready_o,
    output logic [NumBanks-1:0] bank_ready_o,

    // Set interlock
    output logic [NumLocks-1:0]           lock_valid_o,
    output logic [NumLocks-1:0][SetW-1:0] lock_set_o,

    // Results
    output logic    result_valid_o,
    output result_t result_o,

    // Ways recorded by POC entries, answered one cycle after the query
    output logic [   SetW-1:0] excl_set_o,
    input  logic [NumWays-1:0] excl_ways_i,

    // Back-invalidation tracker
    input  logic               [BiEntries-1:0] bi_valid_i,
    input  logic               [    LineW-1:0] bi_line_i       [BiEntries],
    input  logic                               bi_free_i,
    output logic                               bi_alloc_valid_o,
    output dhn_pkg::bi_alloc_t                 bi_alloc_o,
    output logic                               bi_wake_o,

    // Victim select
    output logic                             vsel_valid_o,
    output dhn_pkg::dir_info_t               vsel_entries_o   [NumWays],
    output logic               [NumWays-1:0] vsel_candidates_o,
    input  logic               [   WayW-1:0] vsel_way_i,
    input  logic                             vsel_found_i,

    // Region filter
    output logic                                  choose_valid_o,
    output logic                    [  LineW-1:0] choose_line_o,
    output logic                                  choose_advance_o,
    input  dhn_pkg::region_choice_t               choice_i,
    output logic                                  inc_valid_o,
    output logic                    [  LineW-1:0] inc_line_o,
    output dhn_pkg::region_choice_t               inc_choice_o,
    input  logic                    [RegionW-1:0] inc_index_i,
    output logic                                  dec_valid_o,
    output logic                    [RegionW-1:0] dec_index_o,

    // Walks
    input  logic                             walk_valid_i,
    input  dhn_pkg::walk_req_t               walk_i,
    output logic                             walk_ready_o,
    output logic                             walk_done_valid_o,
    output logic               [   SetW-1:0] walk_done_set_o,
    output logic               [NumWays-1:0] walk_done_remaining_o,
    output logic               [NumWays-1:0] walk_done_held_o,
    output logic               [NumWays-1:0] walk_done_damaged_o,

    // Way control
    input logic [NumWays-1:0] way_enable_i,
    input logic [NumWays-1:0] way_draining_i,

    // Error injection
    input  logic inject_valid_i,
    input  logic inject_wide_i,
    input  logic inject_double_i,
    output logic inject_done_o,

    // Events
    output dhn_pkg::ecc_event_t  ecc_event_o,
    output dhn_pkg::pipe_event_t pipe_event_o,
    output logic                 entry_alloc_o,
    output logic                 entry_free_o
);

  import dhn_sf_pkg::entry_t;
  import dhn_sf_pkg::pointer_set_t;
  import dhn_sf_pkg::decision_t;

  localparam int unsigned BankW = dhn_pkg::bank_w(CFG);
  localparam int unsigned RowW = dhn_pkg::bank_row_w(CFG);
  localparam int unsigned PartialW = dhn_pkg::PartialTagW;
  localparam int unsigned SlotW = 1 + PartialW;
  localparam int unsigned PayloadW = dhn_pkg::dir_payload_w(CFG);
  localparam int unsigned WideCodeW = PayloadW + dhn_pkg::secded_check_w(PayloadW);
  localparam int unsigned NarrowW = dhn_pkg::narrow_payload_w(CFG);
  localparam int unsigned NarrowCodeW = NarrowW + dhn_pkg::secded_check_w(NarrowW);
  localparam int unsigned QueueDepth = CFG.WriteQueueDepth;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned BiIdxW = dhn_pkg::BiIdxW;
  localparam int unsigned FrontStages = 5;
  localparam int unsigned InflightW = $clog2(FrontStages + 2 + QueueDepth + 1);

  typedef struct packed {
    logic valid;
    logic walk;
    logic [NumWays-1:0] walk_ways;
    op_t op;
    logic [SetW-1:0] set;
    logic narrow_read;
    logic may_allocate;
  } stage_t;

  typedef struct packed {
    logic [NarrowW-1:0] payload;
    logic [NumWays-1:0] valid;
    logic [NumWays-1:0] match;
    logic [NumWays-1:0] free;
    logic [NumWays-1:0] read;
    logic single_err;
    logic double_err;
  } narrow_t;

  typedef struct packed {
    logic [NarrowW-1:0] payload;
    logic [NumWays-1:0] read;
    logic single_err;
    logic double_err;
  } narrow_kept_t;

  typedef struct packed {
    logic [NumWays-1:0][PayloadW-1:0] payload;
    logic [NumWays-1:0][PartialW-1:0] partial;
    logic [NumWays-1:0] single_err;
    logic [NumWays-1:0] double_err;
    logic [NumWays-1:0] hit;
    logic [NumWays-1:0] damaged;
    logic [NumWays-1:0] valid;
    logic [NumWays-1:0] free;
    logic [NumWays-1:0] movable;
    logic [NumWays-1:0] candidate;
    logic [PayloadW-1:0] hit_payload;
    dhn_pkg::region_choice_t choice;
    logic victim;
  } wide_t;

  typedef struct packed {
    logic [RowW-1:0] row;
    logic narrow_we;
    logic [NarrowW-1:0] narrow;
    logic [NumWays-1:0] ways;
    logic [PayloadW-1:0] wide;
  } write_t;

  typedef struct packed {
    logic valid;
    logic init;
    logic [RowW-1:0] row;
    logic [NumWays-1:0] ways;
  } walk_write_t;

  // Each helper reads only its own part of the set index
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BankW-1:0] bank_of(logic [SetW-1:0] set);
    return set[BankW-1:0];
  endfunction

  function automatic logic [RowW-1:0] row_of(logic [SetW-1:0] set);
    return set[SetW-1:BankW];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [NumWays-1:0] lowest_way(logic [NumWays-1:0] ways);
    logic [NumWays-1:0] below;
    below = '0;
    for (int unsigned w = 1; w < NumWays; w++) below[w] = below[w-1] | ways[w-1];
    return ways & ~below;
  endfunction

  function automatic logic [WayW-1:0] way_index(logic [NumWays-1:0] onehot);
    logic [WayW-1:0] index;
    index = '0;
    for (int unsigned w = 0; w < NumWays; w++) index |= onehot[w] ? WayW'(w) : '0;
    return index;
  endfunction

  function automatic dhn_pkg::dir_info_t info_of(entry_t entry);
    dhn_pkg::dir_info_t info;
    info.line = entry.line;
    info.state = entry.state;
    info.holders = dhn_sf_pkg::holders_of(entry, CFG.PointerDir);
    info.coarse = CFG.PointerDir && entry.coarse;
    info.owner_valid = entry.state inside {dhn_pkg::DirU, dhn_pkg::DirO};
    info.owner = entry.owner;
    info.region = entry.region;
    return info;
  endfunction

  // Pipeline registers
  stage_t f1_q;
  stage_t f2_q;
  stage_t f3_q;
  stage_t f4_q;
  stage_t f5_q;
  narrow_t f3_narrow_q;
  narrow_t f4_narrow_q;
  narrow_kept_t f5_narrow_q;
  wide_t f5_wide_q;
  pointer_set_t f3_exact_q;
  pointer_set_t f4_exact_q;
  pointer_set_t f5_exact_q;
  logic f6_valid_q;
  logic f6_write_q;
  logic [SetW-1:0] f6_set_q;
  write_t f6_data_q;
  walk_write_t walk_write_q;
  logic stall;
  logic second_q;
  logic stalled_q;

  // Bank state
  logic [QueueCountW-1:0] queue_count[NumBanks];
  logic [QueueDepth-1:0] queue_slot_valid[NumBanks];
  logic [RowW-1:0] queue_slot_row[NumBanks][QueueDepth];
  logic [NumBanks-1:0] narrow_read;
  logic [NumWays-1:0] wide_read[NumBanks];
  logic [NarrowCodeW-1:0] narrow_code[NumBanks];
  logic [WideCodeW-1:0] wide_code[NumBanks][NumWays];

  //--------------------------------------------------------------------------
  // Interlock and bank credits

  stage_t front[FrontStages];
  assign front[0] = f1_q;
  assign front[1] = f2_q;
  assign front[2] = f3_q;
  assign front[3] = f4_q;
  assign front[4] = f5_q;

  for (genvar s = 0; s < FrontStages; s++) begin : g_lock_front
    assign lock_valid_o[s] = front[s].valid;
    assign lock_set_o[s]   = front[s].set;
  end
  assign lock_valid_o[FrontStages] = f6_valid_q;
  assign lock_set_o[FrontStages]   = f6_set_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_lock_queue
    for (genvar d = 0; d < QueueDepth; d++) begin : g_slot
      localparam int unsigned Lock = FrontStages + 1 + b * QueueDepth + d;
      assign lock_valid_o[Lock] = queue_slot_valid[b][d];
      assign lock_set_o[Lock]   = {queue_slot_row[b][d], BankW'(b)};
    end
  end

  // An operation takes its bank's queue slot at issue. Counting every
  // operation in flight keeps the F6 push from ever finding the queue full.
  // bank_ready_o keeps one slot spare, because the POC masks its pick with
  // it a cycle late and one more operation may have entered F1 meanwhile.
  logic [InflightW-1:0] inflight[NumBanks];

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      inflight[b] = InflightW'(queue_count[b]);
      for (int unsigned s = 0; s < FrontStages; s++) begin
        inflight[b] += InflightW'(front[s].valid && bank_of(front[s].set) == BankW'(b));
      end
      inflight[b] += InflightW'(f6_write_q && bank_of(f6_set_q) == BankW'(b));
      bank_ready_o[b] = inflight[b] < InflightW'(QueueDepth - 1);
    end
  end

  //--------------------------------------------------------------------------
  // F0 issue

  logic [SetW-1:0] op_set;
  logic [SetW-1:0] walk_set;
  logic walk_writes_only;
  logic walk_locked;
  logic pipe_empty;
  logic walk_allowed;
  logic walk_take;
  logic walk_blocks_op;
  logic op_fire;
  logic walk_fire;
  logic walk_turn_q;

  assign op_set = op_i.line[SetW-1:0];
  assign walk_set = walk_i.row[SetW-1:0];
  assign walk_writes_only = walk_i.kind inside {dhn_pkg::WalkInit, dhn_pkg::WalkWayInit};

  always_comb begin
    walk_locked = 1'b0;
    for (int unsigned l = 0; l < NumLocks; l++) begin
      walk_locked |= lock_valid_o[l] && lock_set_o[l] == walk_set;
    end
  end

  assign pipe_empty = lock_valid_o == '0;

  always_comb begin
    case (walk_i.kind)
      dhn_pkg::WalkInit: walk_allowed = pipe_empty;
      dhn_pkg::WalkWayInit: walk_allowed = 1'b1;
      default: walk_allowed = !walk_locked && bank_ready_o[bank_of(walk_set)];
    endcase
  end

  // Walks and operations take turns when both wait
  assign walk_take = walk_valid_i && !stall && walk_allowed && (walk_turn_q || !op_valid_i);
  assign walk_ready_o = walk_take;
  assign walk_fire = walk_take;

  // The POC picks a cycle ahead from the lock list, so it cannot see a walk
  // that entered F1 in the cycle of its pick. Any walk in F1 holds off every
  // operation, which keeps op_ready_o independent of op_i.
  assign walk_blocks_op = f1_q.valid && f1_q.walk;

  assign op_ready_o = !stall && !walk_take && !walk_blocks_op;
  assign op_fire = op_valid_i && op_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_turn_q <= 1'b0;
    end else if (walk_fire) begin
      walk_turn_q <= 1'b0;
    end else if (op_fire) begin
      walk_turn_q <= 1'b1;
    end
  end

  stage_t f0_stage;

  always_comb begin
    f0_stage = '0;
    if (op_fire) begin
      f0_stage.valid = 1'b1;
      f0_stage.op = op_i;
      f0_stage.set = op_set;
      f0_stage.may_allocate = dhn_sf_pkg::may_allocate(op_i.op, op_i.pass);
      f0_stage.narrow_read = op_i.region_hit || f0_stage.may_allocate;
    end else if (walk_fire && !walk_writes_only) begin
      f0_stage.valid = 1'b1;
      f0_stage.walk = 1'b1;
      f0_stage.walk_ways = walk_i.ways[NumWays-1:0];
      f0_stage.op.line = LineW'(walk_set);
      f0_stage.set = walk_set;
      f0_stage.narrow_read = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_write_q <= '0;
    end else begin
      walk_write_q.valid <= walk_fire && walk_writes_only;
      walk_write_q.init  <= walk_i.kind == dhn_pkg::WalkInit;
      walk_write_q.row   <= walk_i.row[RowW-1:0];
      walk_write_q.ways  <= (walk_i.kind == dhn_pkg::WalkInit) ? '1 : walk_i.ways[NumWays-1:0];
    end
  end

  //--------------------------------------------------------------------------
  // Stall for a victim choice
  //
  // An operation that may need a victim holds F5 for a second cycle while
  // dhn_victim_bi picks the way. F1 to F5 hold and no array is accessed in
  // that cycle, so the read data of F2 and F4 stays on the SRAM outputs.

  assign stall = f5_q.valid && f5_wide_q.victim && !second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q  <= 1'b0;
      stalled_q <= 1'b0;
    end else begin
      second_q  <= stall;
      stalled_q <= stall;
    end
  end

  //--------------------------------------------------------------------------
  // F1 narrow read

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_q <= '0;
      f2_q <= '0;
    end else if (!stall) begin
      f1_q <= f0_stage;
      f2_q <= f1_q;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_narrow_read
    assign narrow_read[b] = f1_q.valid && f1_q.narrow_read && !stall && bank_of(
        f1_q.set
    ) == BankW'(b);
  end

  assign choose_valid_o = f1_q.valid && f1_q.may_allocate;
  assign choose_line_o = f1_q.op.line;
  assign choose_advance_o = !stall;

  // Exact holder set of a rewrite pass in Pointer form
  pointer_set_t f3_exact;

  if (CFG.PointerDir) begin : g_exact
    dhn_sf_exact_set u_exact_set (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .advance_i(!stall),
        .holders_i(f1_q.op.holders),
        .set_o    (f3_exact)
    );
  end else begin : g_no_exact
    assign f3_exact = '0;
  end

  //--------------------------------------------------------------------------
  // F2 narrow check

  // Bank select as AND-OR, since every bank index is in range
  logic [NarrowCodeW-1:0] f2_code;

  always_comb begin
    f2_code = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      f2_code |= (bank_of(f2_q.set) == BankW'(b)) ? narrow_code[b] : '0;
    end
  end

  narrow_t f2_narrow;

  dhn_sf_narrow_check #(
      .CFG(CFG)
  ) u_narrow_check (
      .code_i        (f2_code),
      .narrow_read_i (f2_q.valid && f2_q.narrow_read),
      .partial_i     (f2_q.op.line[SetW+:PartialW]),
      .may_allocate_i(f2_q.may_allocate),
      .region_hit_i  (f2_q.op.region_hit),
      .walk_i        (f2_q.walk),
      .walk_ways_i   (f2_q.walk_ways),
      .way_enable_i  (way_enable_i),
      .way_draining_i(way_draining_i),
      .payload_o     (f2_narrow.payload),
      .valid_o       (f2_narrow.valid),
      .match_o       (f2_narrow.match),
      .free_o        (f2_narrow.free),
      .read_o        (f2_narrow.read),
      .single_err_o  (f2_narrow.single_err),
      .double_err_o  (f2_narrow.double_err)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_q <= '0;
      f4_q <= '0;
      f3_narrow_q <= '0;
      f4_narrow_q <= '0;
      f3_exact_q <= '0;
      f4_exact_q <= '0;
    end else if (!stall) begin
      f3_q <= f2_q;
      f4_q <= f3_q;
      f3_narrow_q <= f2_narrow;
      f4_narrow_q <= f3_narrow_q;
      f3_exact_q <= f3_exact;
      f4_exact_q <= f3_exact_q;
    end
  end

  //--------------------------------------------------------------------------
  // F3 wide read

  for (genvar b = 0; b < NumBanks; b++) begin : g_wide_read
    assign wide_read[b] = (f3_q.valid && !stall && bank_of(
        f3_q.set
    ) == BankW'(b)) ? f3_narrow_q.read : '0;
  end

  assign excl_set_o = f3_q.set;

  //--------------------------------------------------------------------------
  // F4 wide check

  // The exclusion answer belongs to the operation that was in F3 last cycle.
  // After a stall it is kept, because F3 has been asked again meanwhile.
  logic [NumWays-1:0] excl_saved_q;
  logic [NumWays-1:0] f4_excluded;

  assign f4_excluded = stalled_q ? excl_saved_q : excl_ways_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excl_saved_q <= '0;
    end else begin
      excl_saved_q <= f4_excluded;
    end
  end

  logic [WideCodeW-1:0] f4_code[NumWays];

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      f4_code[w] = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        f4_code[w] |= (bank_of(f4_q.set) == BankW'(b)) ? wide_code[b][w] : '0;
      end
    end
  end

  logic [PayloadW-1:0] f4_payload[NumWays];
  logic [PartialW-1:0] f4_partial[NumWays];
  wide_t f4_wide;

  dhn_sf_wide_check #(
      .CFG(CFG)
  ) u_wide_check (
      .code_i        (f4_code),
      .read_i        (f4_narrow_q.read),
      .narrow_valid_i(f4_narrow_q.valid),
      .narrow_match_i(f4_narrow_q.match),
      .rebuild_i     (f4_narrow_q.double_err),
      .tag_i         (f4_q.op.line[LineW-1:SetW]),
      .way_enable_i  (way_enable_i),
      .way_draining_i(way_draining_i),
      .excluded_i    (f4_excluded),
      .payload_o     (f4_payload),
      .single_err_o  (f4_wide.single_err),
      .double_err_o  (f4_wide.double_err),
      .hit_o         (f4_wide.hit),
      .damaged_o     (f4_wide.damaged),
      .hit_payload_o (f4_wide.hit_payload),
      .valid_o       (f4_wide.valid),
      .free_o        (f4_wide.free),
      .movable_o     (f4_wide.movable),
      .candidate_o   (f4_wide.candidate),
      .partial_o     (f4_partial)
  );

  for (genvar w = 0; w < NumWays; w++) begin : g_f4_pack
    assign f4_wide.payload[w] = f4_payload[w];
    assign f4_wide.partial[w] = f4_partial[w];
  end

  assign f4_wide.choice = choice_i;

  // A possible victim is flagged from the raw hit and the narrow free vector,
  // ahead of the syndromes. A rebuild always holds, because its free vector
  // is known only from the wide entries. A rewrite pass ignores the raw hit,
  // because the way that hits may be the damaged one it is replacing.
  assign f4_wide.victim = f4_q.valid && f4_q.may_allocate && !f4_narrow_q.single_err
      && (f4_narrow_q.double_err || ((f4_narrow_q.free == '0)
          && ((f4_wide.hit == '0) || f4_q.op.pass == dhn_pkg::PassRewrite)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f5_q <= '0;
      f5_narrow_q <= '0;
      f5_wide_q <= '0;
      f5_exact_q <= '0;
    end else if (!stall) begin
      f5_q <= f4_q;
      f5_narrow_q <= '{
          payload: f4_narrow_q.payload,
          read: f4_narrow_q.read,
          single_err: f4_narrow_q.single_err,
          double_err: f4_narrow_q.double_err
      };
      f5_wide_q <= f4_wide;
      f5_exact_q <= f4_exact_q;
    end
  end

  //--------------------------------------------------------------------------
  // F5 decision

  logic f5_emit;
  logic f5_request;
  logic f5_walk;

  assign f5_emit = f5_q.valid && !stall;
  assign f5_request = f5_emit && !f5_q.walk;
  assign f5_walk = f5_emit && f5_q.walk;

  // Hit entry
  entry_t hit_entry;
  logic [NumWays-1:0] clean_hit_ways;
  logic clean_hit;
  logic damaged;

  dhn_sf_entry_unpack #(
      .CFG(CFG)
  ) u_hit_unpack (
      .payload_i(f5_wide_q.hit_payload),
      .set_i    (f5_q.set),
      .entry_o  (hit_entry)
  );

  assign clean_hit_ways = f5_wide_q.hit & ~f5_wide_q.double_err;
  assign clean_hit = clean_hit_ways != '0;
  assign damaged = !clean_hit && f5_q.op.region_hit && (f5_wide_q.damaged != '0);

  decision_t decision;

  dhn_sf_decide #(
      .CFG (CFG),
      .op_t(op_t)
  ) u_decide (
      .op_i      (f5_q.op),
      .hit_i     (clean_hit),
      .entry_i   (hit_entry),
      .damaged_i (damaged),
      .exact_i   (f5_exact_q),
      .decision_o(decision)
  );

  // Errors
  logic narrow_single;
  logic rebuild;
  logic wide_single;
  logic [NumWays-1:0] wide_single_way;
  logic [NumWays-1:0] wide_double_way;
  logic fix_error;

  assign narrow_single = f5_narrow_q.single_err;
  assign rebuild = f5_narrow_q.double_err;
  assign wide_single = f5_wide_q.single_err != '0;
  assign wide_single_way = lowest_way(f5_wide_q.single_err);
  assign wide_double_way = lowest_way(f5_wide_q.double_err);
  assign fix_error = narrow_single || wide_single;

  // Back-invalidation check
  logic [BiEntries-1:0] bi_match;
  logic [BiEntries-1:0] bi_below;
  logic [BiEntries-1:0] bi_first;
  logic [BiIdxW-1:0] bi_index;
  logic bi_hit;
  logic bi_free_q;

  always_comb begin
    for (int unsigned i = 0; i < BiEntries; i++) begin
      bi_match[i] = bi_valid_i[i] && bi_line_i[i] == f5_q.op.line;
    end
    bi_below = '0;
    for (int unsigned i = 1; i < BiEntries; i++) bi_below[i] = bi_below[i-1] | bi_match[i-1];
    bi_first = bi_match & ~bi_below;
    bi_index = '0;
    for (int unsigned i = 0; i < BiEntries; i++) begin
      bi_index |= bi_first[i] ? BiIdxW'(i) : '0;
    end
  end

  assign bi_hit = !f5_q.walk && bi_match != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_free_q <= 1'b0;
    end else begin
      bi_free_q <= bi_free_i;
    end
  end

  // Way for a new entry: the lowest free way, else the chosen victim
  logic [NumWays-1:0] free_way;
  logic have_free;
  logic [NumWays-1:0] victim_way;
  logic have_victim;
  logic [NumWays-1:0] alloc_way;
  logic [NumWays-1:0] entry_way;

  assign free_way = lowest_way(f5_wide_q.free);
  assign have_free = f5_wide_q.free != '0;
  assign victim_way = NumWays'(1) << vsel_way_i;
  assign have_victim = f5_wide_q.victim && bi_free_q && (f5_wide_q.candidate != '0);
  assign alloc_way = have_free ? free_way : victim_way;
  assign entry_way = decision.allocate ? alloc_way : clean_hit_ways;

  // Outcome
  dhn_pkg::pipe_outcome_e outcome;
  logic proceed;
  logic allocate;
  logic use_victim;
  logic freed;

  always_comb begin
    if (fix_error) begin
      outcome = dhn_pkg::OutReplay;
    end else if (bi_hit) begin
      outcome = dhn_pkg::OutSleepBi;
    end else if (decision.allocate && !have_free && !have_victim) begin
      outcome = dhn_pkg::OutWait;
    end else if (decision.allocate && f5_wide_q.choice.kind == dhn_pkg::RegNone) begin
      outcome = dhn_pkg::OutReplay;
    end else begin
      outcome = dhn_pkg::OutProceed;
    end
  end

  assign proceed = f5_request && outcome == dhn_pkg::OutProceed;
  assign allocate = proceed && decision.allocate;
  assign use_victim = allocate && !have_free;
  assign freed = proceed && decision.entry_freed;

  // Walk move: the lowest movable way of the walk
  logic [NumWays-1:0] walk_way;
  logic walk_move;

  assign walk_way  = lowest_way(f5_wide_q.movable & f5_q.walk_ways);
  assign walk_move = f5_walk && !fix_error && bi_free_q && walk_way != '0;

  // Entry written back
  entry_t next_entry;
  logic [PayloadW-1:0] next_payload;

  always_comb begin
    next_entry = decision.next_entry;
    next_entry.line = f5_q.op.line;
    next_entry.region = decision.allocate ? inc_index_i : hit_entry.region;
  end

  dhn_sf_entry_pack #(
      .CFG(CFG)
  ) u_pack (
      .entry_i  (next_entry),
      .payload_o(next_payload)
  );

  // Narrow word written back. A rebuild starts from the wide entries.
  logic [NarrowW-1:0] narrow_base;
  logic [NarrowW-1:0] narrow_next;
  logic [NumWays-1:0] slot_clear;
  logic [NumWays-1:0] slot_set;

  always_comb begin
    narrow_base = f5_narrow_q.payload;
    if (rebuild) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        narrow_base[w*SlotW+:SlotW] = {f5_wide_q.partial[w], f5_wide_q.valid[w]};
      end
    end
    slot_set = allocate ? entry_way : '0;
    slot_clear = (freed ? entry_way : '0) | (walk_move ? walk_way : '0);
    narrow_next = narrow_base;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (slot_set[w]) begin
        narrow_next[w*SlotW+:SlotW] = {f5_q.op.line[SetW+:PartialW], 1'b1};
      end else if (slot_clear[w]) begin
        narrow_next[w*SlotW] = 1'b0;
      end
    end
  end

  write_t f5_write;
  logic   f5_has_write;

  always_comb begin
    f5_write = '0;
    f5_write.row = row_of(f5_q.set);
    f5_write.narrow = narrow_next;
    if (narrow_single) begin
      f5_write.narrow_we = 1'b1;
      f5_write.narrow = f5_narrow_q.payload;
    end else if (wide_single) begin
      f5_write.narrow_we = rebuild;
      f5_write.ways = wide_single_way;
      for (int unsigned w = 0; w < NumWays; w++) begin
        f5_write.wide |= wide_single_way[w] ? f5_wide_q.payload[w] : '0;
      end
    end else begin
      f5_write.narrow_we = rebuild || allocate || freed || walk_move;
      if (proceed && (decision.write_entry || decision.allocate || decision.entry_freed)) begin
        f5_write.ways = entry_way;
        f5_write.wide = freed ? '0 : next_payload;
      end else if (walk_move) begin
        f5_write.ways = walk_way;
      end
    end
  end

  assign f5_has_write = f5_emit && (f5_write.narrow_we || f5_write.ways != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f6_valid_q <= 1'b0;
      f6_write_q <= 1'b0;
      f6_set_q   <= '0;
      f6_data_q  <= '0;
    end else begin
      f6_valid_q <= f5_emit;
      f6_write_q <= f5_has_write;
      f6_set_q   <= f5_q.set;
      f6_data_q  <= f5_write;
    end
  end

  //--------------------------------------------------------------------------
  // F5 results

  // Victim select
  dhn_pkg::dir_info_t way_info[NumWays];

  for (genvar w = 0; w < NumWays; w++) begin : g_way_info
    entry_t way_entry;
    dhn_sf_entry_unpack #(
        .CFG(CFG)
    ) u_unpack (
        .payload_i(f5_wide_q.payload[w]),
        .set_i    (f5_q.set),
        .entry_o  (way_entry)
    );
    assign way_info[w] = info_of(way_entry);
  end

  assign vsel_valid_o = stall;
  assign vsel_entries_o = way_info;
  assign vsel_candidates_o = f5_wide_q.candidate;

  // Back-invalidation of a victim or a walked entry
  logic [NumWays-1:0] moved_way;

  assign moved_way = use_victim ? victim_way : walk_way;
  assign bi_alloc_valid_o = use_victim || walk_move;

  // The tracker's clock gate opens a cycle ahead of a victim choice or move
  assign bi_wake_o = (f4_q.valid && f4_q.walk) || f4_wide.victim || stall;

  always_comb begin
    bi_alloc_o = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (moved_way[w]) bi_alloc_o.entry = way_info[w];
    end
    bi_alloc_o.way = way_index(moved_way);
  end

  // Region commit
  assign inc_valid_o = allocate;
  assign inc_line_o = f5_q.op.line;
  assign inc_choice_o = f5_wide_q.choice;
  assign dec_valid_o = freed;
  assign dec_index_o = hit_entry.region;

  assign entry_alloc_o = allocate;
  assign entry_free_o = freed || bi_alloc_valid_o;

  // Result to the POC
  always_comb begin
    result_o = '0;
    result_o.poc_idx = f5_q.op.poc_idx;
    result_o.outcome = outcome;
    result_o.bi_idx = bi_index;
    result_o.dir_hit = clean_hit;
    if (outcome == dhn_pkg::OutProceed) begin
      result_o.snoop_valid = decision.snoop_valid;
      result_o.snoop_op = decision.snoop_op;
      result_o.snoop_targets = decision.snoop_targets;
      result_o.broadcast = decision.broadcast;
      result_o.mem_read = decision.mem_read;
      result_o.mem_write = decision.mem_write;
      result_o.grant = decision.grant;
      result_o.grant_state = decision.grant_state;
      result_o.entry_freed = decision.entry_freed;
      result_o.way = way_index(entry_way);
    end
  end

  assign result_valid_o = f5_request;

  // Walk progress
  assign walk_done_valid_o = f5_walk;
  assign walk_done_set_o = f5_q.set;
  assign walk_done_remaining_o = f5_q.walk_ways & f5_wide_q.valid & ~(walk_move ? walk_way : '0);
  assign walk_done_damaged_o = f5_q.walk_ways & f5_wide_q.double_err;

  // Ways left for a later visit because an active POC entry recorded them. A
  // narrow correctable error reads no wide way, so its pass only replays.
  assign walk_done_held_o = narrow_single ? '0
      : f5_q.walk_ways & f5_wide_q.valid & ~f5_wide_q.movable & ~f5_wide_q.double_err;

  // Events
  always_comb begin
    pipe_event_o = '0;
    pipe_event_o.valid = f5_request;
    pipe_event_o.req_class = dhn_pkg::req_class(f5_q.op.op);
    pipe_event_o.first_pass = f5_q.op.pass == dhn_pkg::PassLookup;
    pipe_event_o.narrow_read = f5_q.narrow_read;
    pipe_event_o.wide_ways_read = (WayW + 1)'($countones(f5_narrow_q.read));
  end

  always_comb begin
    ecc_event_o = '0;
    ecc_event_o.set = 16'(f5_q.set);
    if (narrow_single || rebuild) begin
      ecc_event_o.valid = f5_emit;
      ecc_event_o.uncorrectable = rebuild && !narrow_single;
    end else if (wide_single) begin
      ecc_event_o.valid = f5_emit;
      ecc_event_o.wide  = 1'b1;
      ecc_event_o.way   = way_index(wide_single_way);
    end else if (wide_double_way != '0) begin
      ecc_event_o.valid = f5_emit;
      ecc_event_o.uncorrectable = 1'b1;
      ecc_event_o.wide = 1'b1;
      ecc_event_o.way = way_index(wide_double_way);
    end
  end

  //--------------------------------------------------------------------------
  // F6 writes, bank queues and arrays

  dhn_sf_banks #(
      .CFG    (CFG),
      .write_t(write_t)
  ) u_banks (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hold_i         (stall),
      .narrow_read_i  (narrow_read),
      .narrow_row_i   (row_of(f1_q.set)),
      .wide_read_i    (wide_read),
      .wide_row_i     (row_of(f3_q.set)),
      .push_i         (f6_write_q),
      .push_bank_i    (bank_of(f6_set_q)),
      .push_data_i    (f6_data_q),
      .walk_write_i   (walk_write_q.valid),
      .walk_init_i    (walk_write_q.init),
      .walk_row_i     (walk_write_q.row),
      .walk_ways_i    (walk_write_q.ways),
      .inject_valid_i (inject_valid_i),
      .inject_wide_i  (inject_wide_i),
      .inject_double_i(inject_double_i),
      .inject_done_o  (inject_done_o),
      .narrow_code_o  (narrow_code),
      .wide_code_o    (wide_code),
      .slot_valid_o   (queue_slot_valid),
      .slot_row_o     (queue_slot_row),
      .count_o        (queue_count)
  );

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Interlock: one operation per set in F1 to F6 and the queues
  for (genvar i = 0; i < NumLocks; i++) begin : g_lock_i
    for (genvar j = i + 1; j < NumLocks; j++) begin : g_lock_j
      a_one_op_per_set: assert property (!(lock_valid_o[i] && lock_valid_o[j]
          && lock_set_o[i] == lock_set_o[j]));
    end
  end

  logic last_issue_valid_q;
  logic [SetW-1:0] last_issue_set_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_issue_valid_q <= 1'b0;
      last_issue_set_q <= '0;
    end else begin
      last_issue_valid_q <= op_fire || (walk_fire && !walk_writes_only);
      last_issue_set_q <= op_fire ? op_set : walk_set;
    end
  end

  logic op_set_locked;
  always_comb begin
    op_set_locked = 1'b0;
    for (int unsigned l = 0; l < NumLocks; l++) begin
      op_set_locked |= lock_valid_o[l] && lock_set_o[l] == op_set;
    end
  end

  a_issue_unlocked: assert property (op_fire |-> !op_set_locked);
  a_issue_bank_room: assert property (op_fire |-> 32'(inflight[bank_of(op_set)]) < QueueDepth);
  a_issue_not_last: assert property (op_fire && last_issue_valid_q |-> op_set != last_issue_set_q);

  // Queue bounds
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_checks
    a_inflight_bound: assert property (32'(inflight[b]) <= QueueDepth);
    a_queue_bound: assert property (32'(queue_count[b]) <= QueueDepth);
  end

  // One result per request
  logic [7:0] requests_open_q;
  logic [7:0] requests_in_front;
  always_comb begin
    requests_in_front = '0;
    for (int unsigned s = 0; s < FrontStages; s++) begin
      requests_in_front += 8'(front[s].valid && !front[s].walk);
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_open_q <= '0;
    end else begin
      requests_open_q <= requests_open_q + 8'(op_fire) - 8'(result_valid_o);
    end
  end
  a_one_result_per_op: assert property (requests_open_q == requests_in_front);

  // Way choices
  a_hit_onehot: assert property (f5_q.valid |-> $onehot0(clean_hit_ways));
  a_bi_match_onehot: assert property (f5_q.valid |-> $onehot0(bi_match));
  a_entry_way_onehot: assert property (proceed && (decision.write_entry || decision.allocate
      || decision.entry_freed) |-> $onehot(entry_way));
  a_victim_expected: assert property (use_victim |-> f5_wide_q.victim && second_q);
  a_victim_found: assert property (second_q |-> vsel_found_i == (f5_wide_q.candidate != '0));
  a_victim_candidate: assert property (use_victim |-> (f5_wide_q.candidate & victim_way) != '0);
  a_region_miss_no_hit: assert property (f5_request && !f5_q.op.region_hit |-> !clean_hit);

  // F2 forms the read mask against the ways enabled in its own cycle, so a way
  // that has just been closed can still be read once from F3
  logic [NumWays-1:0] f3_enable_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_enable_q <= '0;
    end else if (!stall) begin
      f3_enable_q <= way_enable_i;
    end
  end
  a_read_enabled: assert property (f3_q.valid |-> (f3_narrow_q.read & ~f3_enable_q) == '0);
  a_way_init_disabled: assert property (walk_write_q.valid && !walk_write_q.init
      |-> (walk_write_q.ways & way_enable_i) == '0);
  a_walk_left_unmoved: assert property (walk_done_valid_o
      |-> ((walk_done_held_o | walk_done_damaged_o) & ~walk_done_remaining_o) == '0
          && (walk_done_held_o & walk_done_damaged_o) == '0);

  // Narrow word matches the wide entries written with it
  for (genvar w = 0; w < NumWays; w++) begin : g_consistency
    // Only the state and partial tag are compared
    // verilator lint_off UNUSEDSIGNAL
    entry_t written;
    // verilator lint_on UNUSEDSIGNAL
    dhn_sf_entry_unpack #(
        .CFG(CFG)
    ) u_check_unpack (
        .payload_i(f6_data_q.wide),
        .set_i    (f6_set_q),
        .entry_o  (written)
    );
    a_narrow_matches_wide: assert property (f6_write_q && f6_data_q.narrow_we && f6_data_q.ways[w]
        |-> f6_data_q.narrow[w*SlotW] == (written.state != dhn_pkg::DirI)
            && (written.state == dhn_pkg::DirI
                || f6_data_q.narrow[w*SlotW+1+:PartialW] == written.line[SetW+:PartialW]));
  end
  // verilog_format: on
`endif

endmodule
