// Snoop-filter pipeline: issue, set interlock and banks. F0 issues an
// operation or a walk into a set that no stage and no bank queue holds, and
// F1 reads its narrow word. dhn_sf_lookup reads and checks the wide ways (F2
// to F4), and dhn_sf_resolve decides (F5) and hands the writes to the bank
// queues (F6). A queued write keeps its set locked, so no stage ever forwards
// directory state.
module dhn_sf_pipe #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type op_t = dhn_pkg::pipe_op_t,
    parameter type result_t = dhn_pkg::pipe_result_t,
    parameter type mem_job_t = dhn_pkg::mem_job_t,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned NumBanks = CFG.NumBanks,
    localparam int unsigned BiEntries = CFG.BiEntries,
    localparam int unsigned SetW = dhn_pkg::set_w(CFG),
    localparam int unsigned LineW = dhn_pkg::LineW,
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
    input  logic                region_late_hit_i,
    output logic [NumBanks-1:0] bank_ready_o,

    // Set interlock
    output logic [NumLocks-1:0]           lock_valid_o,
    output logic [NumLocks-1:0][SetW-1:0] lock_set_o,

    // Results
    output logic    result_valid_o,
    output result_t result_o,

    // Memory read sent from F5, taken by the memory master or dropped
    output logic     direct_valid_o,
    output mem_job_t direct_job_o,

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
    input  logic               [NumWays-1:0] vsel_way_onehot_i,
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

  import dhn_sf_pkg::pointer_set_t;

  localparam int unsigned BankW = dhn_pkg::bank_w(CFG);
  localparam int unsigned RowW = dhn_pkg::bank_row_w(CFG);
  localparam int unsigned PartialW = dhn_pkg::PartialTagW;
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
    logic single_any;
    logic [NumWays-1:0] walk_way;
    logic [dhn_pkg::WayIdxW-1:0] error_way;
    dhn_pkg::dir_info_t [NumWays-1:0] info;
    logic [PayloadW-1:0] hit_payload;
    logic [dhn_pkg::MaxAgents-1:0] hit_holders;
    logic hit_holds_requester;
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

  // Stages
  stage_t f1_q;
  stage_t f2;
  stage_t f3;
  stage_t f4;
  stage_t f5;
  logic f4_victim;
  narrow_kept_t f5_narrow;
  wide_t f5_wide;
  pointer_set_t f5_exact;
  dhn_sf_pkg::found_t f5_found;
  logic [BiEntries-1:0] f5_bi_match;
  logic [BiIdxW-1:0] f5_bi_index;
  logic f6_valid;
  logic f6_write;
  logic [SetW-1:0] f6_set;
  write_t f6_data;
  walk_write_t walk_write_q;
  logic stall;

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

  // The sets of F2 to F6 come from copies that load only with a valid
  // operation, which keeps the stage flops' address fan-out off the ports
  stage_t front[FrontStages];
  logic [SetW-1:0] front_set[FrontStages];
  logic [SetW-1:0] lookup_lock_set[4];
  logic [SetW-1:0] f6_lock_set;

  assign front[0] = f1_q;
  assign front[1] = f2;
  assign front[2] = f3;
  assign front[3] = f4;
  assign front[4] = f5;
  assign front_set[0] = f1_q.set;
  for (genvar s = 1; s < FrontStages; s++) begin : g_front_set
    assign front_set[s] = lookup_lock_set[s-1];
  end

  for (genvar s = 0; s < FrontStages; s++) begin : g_lock_front
    assign lock_valid_o[s] = front[s].valid;
    assign lock_set_o[s]   = front_set[s];
  end
  assign lock_valid_o[FrontStages] = f6_valid;
  assign lock_set_o[FrontStages]   = f6_lock_set;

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
        inflight[b] += InflightW'(front[s].valid && bank_of(front_set[s]) == BankW'(b));
      end
      inflight[b] += InflightW'(f6_write && bank_of(f6_lock_set) == BankW'(b));
      bank_ready_o[b] = inflight[b] < InflightW'(QueueDepth - 1);
    end
  end

  //--------------------------------------------------------------------------
  // F0 issue

  // A walk waits in our own register, and whether it issues in the next cycle
  // is decided a cycle ahead and registered, together with op_ready_o and
  // walk_ready_o. A same-cycle answer would make a path from dhn_pm through F0
  // into the POC. The decision leaves out the operation that enters F1 in the
  // same cycle, because that arrives late, so the walk checks that one entry
  // again when it issues. If it meets the entry, F0 idles for a cycle and the
  // walk moves to a spare place if dhn_pm sends the next one.
  logic [SetW-1:0] op_set;
  logic walk_held_q;
  dhn_pkg::walk_req_t walk_q;
  logic walk_spare_valid_q;
  dhn_pkg::walk_req_t walk_spare_q;
  logic walk_go_q;
  logic [SetW-1:0] walk_set;
  logic [BankW-1:0] walk_bank;
  logic walk_writes_only;
  logic walk_clear;
  logic walk_take;
  logic walk_accept;
  logic walk_blocks_op;
  logic op_ready;
  logic walk_ready;
  logic op_fire;
  logic walk_fire;
  logic walk_enters;
  logic walk_turn_q;
  logic op_offered_q;
  logic pipe_empty;
  stage_t f0_stage;

  assign op_set = op_i.set[SetW-1:0];
  assign walk_set = walk_q.row[SetW-1:0];
  assign walk_bank = bank_of(walk_set);
  assign walk_writes_only = walk_q.kind inside {dhn_pkg::WalkInit, dhn_pkg::WalkWayInit};
  assign pipe_empty = lock_valid_o == '0;

  // Check against the entry that joined the locks since the decision
  always_comb begin
    case (walk_q.kind)
      dhn_pkg::WalkInit: walk_clear = pipe_empty;
      dhn_pkg::WalkWayInit: walk_clear = 1'b1;
      default: walk_clear = !(f1_q.valid && f1_q.set == walk_set) && bank_ready_o[walk_bank];
    endcase
  end

  assign walk_take = walk_go_q && !stall && walk_clear;
  assign walk_fire = walk_take;
  assign walk_enters = walk_fire && !walk_writes_only;

  // The POC picks a cycle ahead from the lock list, so it cannot see a walk
  // that entered F1 in the cycle of its pick. Any walk in F1 holds off every
  // operation, which keeps op_ready_o independent of op_i.
  assign walk_blocks_op = f1_q.valid && f1_q.walk;

  assign op_ready = !stall && !walk_go_q && !walk_blocks_op;
  assign op_fire = op_valid_i && op_ready;

  assign walk_ready = !walk_spare_valid_q && (!walk_held_q || (walk_go_q && !stall));
  assign walk_accept = walk_valid_i && walk_ready;

  // Walk registers
  logic walk_held_d;
  logic walk_spare_valid_d;

  assign walk_held_d = walk_take ? walk_spare_valid_q || walk_accept : walk_held_q || walk_accept;
  assign walk_spare_valid_d = walk_held_q && !walk_take && (walk_spare_valid_q || walk_accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_held_q <= 1'b0;
      walk_q <= '0;
      walk_spare_valid_q <= 1'b0;
      walk_spare_q <= '0;
    end else begin
      walk_held_q <= walk_held_d;
      walk_spare_valid_q <= walk_spare_valid_d;
      if (walk_take) begin
        walk_q <= walk_spare_valid_q ? walk_spare_q : walk_i;
      end else if (!walk_held_q) begin
        walk_q <= walk_i;
      end
      if (!walk_spare_valid_q) begin
        walk_spare_q <= walk_i;
      end
    end
  end

  // Next walk. It is the held one if that stays, and the one behind it if
  // that issues. Between two cycles the locks and the bank counts grow only
  // by what enters F1, and we check each candidate against this cycle's list
  // and the walk that enters now.
  localparam int unsigned Stays = 0;
  localparam int unsigned Issues = 1;

  dhn_pkg::walk_req_t candidate[2];
  logic [1:0] candidate_valid;
  logic [1:0] candidate_behind;
  logic [1:0] candidate_allowed;

  assign candidate[Stays] = walk_held_q ? walk_q : walk_i;
  assign candidate[Issues] = walk_spare_valid_q ? walk_spare_q : walk_i;
  assign candidate_valid[Stays] = walk_held_q || walk_accept;
  assign candidate_valid[Issues] = walk_spare_valid_q || walk_accept;
  assign candidate_behind[Stays] = 1'b0;
  assign candidate_behind[Issues] = !walk_writes_only;

  for (genvar c = 0; c < 2; c++) begin : g_candidate
    logic [SetW-1:0] set;
    logic [BankW-1:0] bank;
    logic locked;
    logic [InflightW:0] count;

    assign set  = candidate[c].row[SetW-1:0];
    assign bank = bank_of(set);

    always_comb begin
      locked = candidate_behind[c] && walk_set == set;
      for (int unsigned l = 0; l < NumLocks; l++) begin
        locked |= lock_valid_o[l] && lock_set_o[l] == set;
      end
    end

    assign count = (InflightW + 1)'(inflight[bank])
        + (InflightW + 1)'(candidate_behind[c] && walk_bank == bank);

    always_comb begin
      case (candidate[c].kind)
        dhn_pkg::WalkInit: candidate_allowed[c] = pipe_empty && !candidate_behind[c];
        dhn_pkg::WalkWayInit: candidate_allowed[c] = 1'b1;
        default: candidate_allowed[c] = !locked && count < (InflightW + 1)'(QueueDepth - 1);
      endcase
    end
  end

  // Walks and operations take turns when both wait. The POC counts as
  // waiting when it offered an operation in the previous cycle that was not
  // taken, and a taken operation hands the turn to the walk.
  logic walk_turn_d;
  logic op_offered_d;
  logic walk_turn_next;
  logic walk_go_d;

  always_comb begin
    walk_turn_d = walk_turn_q;
    if (walk_fire) begin
      walk_turn_d = 1'b0;
    end else if (op_fire) begin
      walk_turn_d = 1'b1;
    end
  end

  assign op_offered_d = op_valid_i && !op_fire;
  assign walk_turn_next = !op_valid_i || op_ready || (walk_turn_q && !walk_fire);

  assign walk_go_d = walk_turn_next && (walk_take ? candidate_valid[Issues]
      && candidate_allowed[Issues] : candidate_valid[Stays] && candidate_allowed[Stays]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_go_q <= 1'b0;
      walk_turn_q <= 1'b0;
      op_offered_q <= 1'b0;
    end else begin
      walk_go_q <= walk_go_d;
      walk_turn_q <= walk_turn_d;
      op_offered_q <= op_offered_d;
    end
  end

  // The stall and the issue decision fan out to every stage register, so the
  // two readies leave from registers of their own, loaded with the same terms
  // for the next cycle. A stall lasts one cycle and follows a victim in F4.
  logic stall_d;
  logic walk_blocks_op_d;
  logic op_ready_q;
  logic walk_ready_q;

  assign stall_d = !stall && f4_victim;
  assign walk_blocks_op_d = stall ? walk_blocks_op : walk_enters;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_ready_q   <= 1'b1;
      walk_ready_q <= 1'b1;
    end else begin
      op_ready_q   <= !stall_d && !walk_go_d && !walk_blocks_op_d;
      walk_ready_q <= !walk_spare_valid_d && (!walk_held_d || (walk_go_d && !stall_d));
    end
  end

  assign op_ready_o   = op_ready_q;
  assign walk_ready_o = walk_ready_q;

  // An operation allocated in the previous cycle carries only its BI compare,
  // and the region filter's registered lookup is read here rather than
  // through the POC.
  logic op_region_hit;

  assign op_region_hit = op_i.region_hit || (op_i.region_late && region_late_hit_i);

  always_comb begin
    f0_stage = '0;
    if (op_fire) begin
      f0_stage.valid = 1'b1;
      f0_stage.op = op_i;
      f0_stage.op.region_hit = op_region_hit;
      f0_stage.op.direct = op_i.direct && op_region_hit;
      f0_stage.set = op_set;
      f0_stage.may_allocate = dhn_sf_pkg::may_allocate(op_i.op, op_i.pass);
      f0_stage.narrow_read = op_region_hit || f0_stage.may_allocate;
    end else if (walk_enters) begin
      f0_stage.valid = 1'b1;
      f0_stage.walk = 1'b1;
      f0_stage.walk_ways = walk_q.ways[NumWays-1:0];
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
      walk_write_q.init  <= walk_q.kind == dhn_pkg::WalkInit;
      walk_write_q.row   <= walk_q.row[RowW-1:0];
      walk_write_q.ways  <= (walk_q.kind == dhn_pkg::WalkInit) ? '1 : walk_q.ways[NumWays-1:0];
    end
  end

  //--------------------------------------------------------------------------
  // F1 narrow read

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_q <= '0;
    end else if (!stall) begin
      f1_q <= f0_stage;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_narrow_read
    assign narrow_read[b] = f1_q.valid && f1_q.narrow_read && !stall && bank_of(
        f1_q.set
    ) == BankW'(b);
  end

  //--------------------------------------------------------------------------
  // F2 to F4 lookup

  // The region filter's choice runs a stage behind the lookup, from F2 to
  // F5, because the commit leaves from F6.
  assign choose_valid_o = f2.valid && f2.may_allocate;
  assign choose_line_o = f2.op.line;
  assign choose_advance_o = !stall;

  dhn_sf_lookup #(
      .CFG          (CFG),
      .stage_t      (stage_t),
      .narrow_kept_t(narrow_kept_t),
      .wide_t       (wide_t)
  ) u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .advance_i     (!stall),
      .f1_i          (f1_q),
      .narrow_code_i (narrow_code),
      .wide_code_i   (wide_code),
      .wide_read_o   (wide_read),
      .excl_set_o    (excl_set_o),
      .excl_ways_i   (excl_ways_i),
      .bi_valid_i    (bi_valid_i),
      .bi_line_i     (bi_line_i),
      .way_enable_i  (way_enable_i),
      .way_draining_i(way_draining_i),
      .f2_o          (f2),
      .f3_o          (f3),
      .f4_o          (f4),
      .lock_set_o    (lookup_lock_set),
      .f4_victim_o   (f4_victim),
      .f5_o          (f5),
      .f5_narrow_o   (f5_narrow),
      .f5_wide_o     (f5_wide),
      .f5_exact_o    (f5_exact),
      .f5_found_o    (f5_found),
      .f5_bi_match_o (f5_bi_match),
      .f5_bi_index_o (f5_bi_index)
  );

  //--------------------------------------------------------------------------
  // F5 decision and F6

  dhn_sf_resolve #(
      .CFG          (CFG),
      .op_t         (op_t),
      .result_t     (result_t),
      .stage_t      (stage_t),
      .narrow_kept_t(narrow_kept_t),
      .wide_t       (wide_t),
      .write_t      (write_t),
      .mem_job_t    (mem_job_t)
  ) u_resolve (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .f4_valid_i           (f4.valid),
      .f4_victim_i          (f4_victim),
      .f5_i                 (f5),
      .f5_narrow_i          (f5_narrow),
      .f5_wide_i            (f5_wide),
      .f5_exact_i           (f5_exact),
      .f5_found_i           (f5_found),
      .f5_bi_match_i        (f5_bi_match),
      .f5_bi_index_i        (f5_bi_index),
      .f5_lock_set_i        (lookup_lock_set[3]),
      .hold_o               (stall),
      .result_valid_o       (result_valid_o),
      .result_o             (result_o),
      .direct_valid_o       (direct_valid_o),
      .direct_job_o         (direct_job_o),
      .bi_free_i            (bi_free_i),
      .bi_alloc_valid_o     (bi_alloc_valid_o),
      .bi_alloc_o           (bi_alloc_o),
      .vsel_valid_o         (vsel_valid_o),
      .vsel_entries_o       (vsel_entries_o),
      .vsel_candidates_o    (vsel_candidates_o),
      .vsel_way_onehot_i    (vsel_way_onehot_i),
      .vsel_found_i         (vsel_found_i),
      .choice_i             (choice_i),
      .inc_valid_o          (inc_valid_o),
      .inc_line_o           (inc_line_o),
      .inc_choice_o         (inc_choice_o),
      .dec_valid_o          (dec_valid_o),
      .dec_index_o          (dec_index_o),
      .walk_done_valid_o    (walk_done_valid_o),
      .walk_done_set_o      (walk_done_set_o),
      .walk_done_remaining_o(walk_done_remaining_o),
      .walk_done_held_o     (walk_done_held_o),
      .walk_done_damaged_o  (walk_done_damaged_o),
      .f6_valid_o           (f6_valid),
      .f6_write_o           (f6_write),
      .f6_set_o             (f6_set),
      .f6_lock_set_o        (f6_lock_set),
      .f6_data_o            (f6_data),
      .ecc_event_o          (ecc_event_o),
      .pipe_event_o         (pipe_event_o),
      .entry_alloc_o        (entry_alloc_o),
      .entry_free_o         (entry_free_o)
  );

  // The tracker's clock gate opens a cycle ahead of a victim choice or move
  assign bi_wake_o = (f4.valid && f4.walk) || f4_victim || stall;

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
      .wide_row_i     (row_of(f3.set)),
      .push_i         (f6_write),
      .push_bank_i    (bank_of(f6_set)),
      .push_data_i    (f6_data),
      .push_region_i  (inc_valid_o ? inc_index_i : '0),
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

  a_issue_hashed_set: assert property (op_fire |-> op_set == SetW'(dhn_pkg::set_of(CFG, op_i.line)));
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

  a_way_init_disabled: assert property (walk_write_q.valid && !walk_write_q.init
      |-> (walk_write_q.ways & way_enable_i) == '0);

  // Walk issue against the locks and bank counts of its own cycle
  logic walk_set_locked;
  always_comb begin
    walk_set_locked = 1'b0;
    for (int unsigned l = 0; l < NumLocks; l++) begin
      walk_set_locked |= lock_valid_o[l] && lock_set_o[l] == walk_set;
    end
  end

  a_walk_go_held: assert property (walk_go_q |-> walk_held_q);
  a_op_ready_copy: assert property (op_ready_o == op_ready);
  a_walk_ready_copy: assert property (walk_ready_o == walk_ready);
  a_walk_unlocked: assert property (walk_fire && !walk_writes_only |-> !walk_set_locked);
  a_walk_bank_room: assert property (walk_fire && !walk_writes_only
      |-> bank_ready_o[bank_of(walk_set)]);
  a_walk_init_empty: assert property (walk_fire && walk_q.kind == dhn_pkg::WalkInit |-> pipe_empty);
  a_walk_turn: assert property (walk_fire |-> walk_turn_q || !op_offered_q);
  a_walk_held_stable: assert property (walk_held_q && !walk_take |=> walk_held_q
      && $stable(walk_q));

  // dhn_pm counts its settle cycles from the handshake, so a row that writes
  // must never wait in the spare place and must issue within three cycles
  logic [1:0] walk_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wait_q <= '0;
    end else if (walk_take || !walk_held_q) begin
      walk_wait_q <= '0;
    end else if (walk_wait_q != 2'd3) begin
      walk_wait_q <= walk_wait_q + 1'b1;
    end
  end
  a_row_prompt: assert property (walk_held_q && walk_writes_only && walk_wait_q == 2'd3
      |-> walk_take);
  a_spare_behind: assert property (walk_spare_valid_q |-> walk_held_q);
  a_spare_no_row: assert property (walk_spare_valid_q
      |-> !(walk_spare_q.kind inside {dhn_pkg::WalkInit, dhn_pkg::WalkWayInit}));
  // verilog_format: on
`endif

endmodule
