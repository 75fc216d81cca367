// Snoop-filter decision, F5 and F6. F5 turns the hit entry and the request
// into the next directory state, chooses the way for a new entry, moves a
// victim or walked entry into a BI entry and sends the result to the POC. An
// operation that may need a victim holds F5 for a second cycle while the
// victim is chosen. F6 registers the writes for the bank queues and drives
// the region commit, so the commit port sees only flops of ours.
module dhn_sf_resolve #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type op_t = dhn_pkg::pipe_op_t,
    parameter type result_t = dhn_pkg::pipe_result_t,
    parameter type stage_t = logic,
    parameter type narrow_kept_t = logic,
    parameter type wide_t = logic,
    parameter type write_t = logic,
    parameter type mem_job_t = dhn_pkg::mem_job_t,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned BiEntries = CFG.BiEntries,
    localparam int unsigned SetW = dhn_pkg::set_w(CFG),
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned WayW = dhn_pkg::WayIdxW,
    localparam int unsigned RegionW = dhn_pkg::RegionIdxW,
    localparam int unsigned BiIdxW = dhn_pkg::BiIdxW
) (
    input logic clk_i,
    input logic rst_ni,

    // F4 victim flag, and F5 from the lookup
    input  logic                                     f4_valid_i,
    input  logic                                     f4_victim_i,
    input  stage_t                                   f5_i,
    input  narrow_kept_t                             f5_narrow_i,
    input  wide_t                                    f5_wide_i,
    input  dhn_sf_pkg::pointer_set_t                 f5_exact_i,
    input  dhn_sf_pkg::found_t                       f5_found_i,
    input  logic                     [BiEntries-1:0] f5_bi_match_i,
    input  logic                     [   BiIdxW-1:0] f5_bi_index_i,
    input  logic                     [     SetW-1:0] f5_lock_set_i,
    output logic                                     hold_o,

    // Results
    output logic    result_valid_o,
    output result_t result_o,

    // Memory read sent from F5
    output logic     direct_valid_o,
    output mem_job_t direct_job_o,

    // Back-invalidation tracker
    input  logic               bi_free_i,
    output logic               bi_alloc_valid_o,
    output dhn_pkg::bi_alloc_t bi_alloc_o,

    // Victim select
    output logic                             vsel_valid_o,
    output dhn_pkg::dir_info_t               vsel_entries_o   [NumWays],
    output logic               [NumWays-1:0] vsel_candidates_o,
    input  logic               [NumWays-1:0] vsel_way_onehot_i,
    input  logic                             vsel_found_i,

    // Region commit, from the F6 registers
    input  dhn_pkg::region_choice_t               choice_i,
    output logic                                  inc_valid_o,
    output logic                    [  LineW-1:0] inc_line_o,
    output dhn_pkg::region_choice_t               inc_choice_o,
    output logic                                  dec_valid_o,
    output logic                    [RegionW-1:0] dec_index_o,

    // Walk progress
    output logic               walk_done_valid_o,
    output logic [   SetW-1:0] walk_done_set_o,
    output logic [NumWays-1:0] walk_done_remaining_o,
    output logic [NumWays-1:0] walk_done_held_o,
    output logic [NumWays-1:0] walk_done_damaged_o,

    // F6 writes
    output logic              f6_valid_o,
    output logic              f6_write_o,
    output logic   [SetW-1:0] f6_set_o,
    output logic   [SetW-1:0] f6_lock_set_o,
    output write_t            f6_data_o,

    // Events
    output dhn_pkg::ecc_event_t  ecc_event_o,
    output dhn_pkg::pipe_event_t pipe_event_o,
    output logic                 entry_alloc_o,
    output logic                 entry_free_o
);

  import dhn_sf_pkg::entry_t;
  import dhn_sf_pkg::decision_t;

  localparam int unsigned BankW = dhn_pkg::bank_w(CFG);
  localparam int unsigned RowW = dhn_pkg::bank_row_w(CFG);
  localparam int unsigned PartialW = dhn_pkg::PartialTagW;
  localparam int unsigned SlotW = 1 + PartialW;
  localparam int unsigned PayloadW = dhn_pkg::dir_payload_w(CFG);
  localparam int unsigned NarrowW = dhn_pkg::narrow_payload_w(CFG);

  // Only the row bits of the set index are read
  // verilator lint_off UNUSEDSIGNAL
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

  // The allocation flag has done its work by F4
  logic unused_may_allocate;
  assign unused_may_allocate = f5_i.may_allocate;

  //--------------------------------------------------------------------------
  // Hold for a victim choice
  //
  // An operation that may need a victim holds F5 for a second cycle while
  // dhn_victim_bi picks the way. F1 to F5 hold and no array is accessed in
  // that cycle, so the read data of F2 and F4 stays on the SRAM outputs.
  //
  // The hold drives the enable of every stage flop. It is registered from
  // the F4 flag a cycle ahead, and so is whether F5 emits, which keeps the
  // F5 outputs off the enable's buffer tree. After a hold F5 always emits,
  // and otherwise the F4 operation moves up.
  logic hold_q;
  logic emit_q;
  logic second_q;
  logic hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q   <= 1'b0;
      emit_q   <= 1'b0;
      second_q <= 1'b0;
    end else begin
      hold_q   <= !hold_q && f4_victim_i;
      emit_q   <= hold_q || (f4_valid_i && !f4_victim_i);
      second_q <= hold_q;
    end
  end

  assign hold   = hold_q;
  assign hold_o = hold;

  // F6 registers
  logic f6_valid_q;
  logic f6_write_q;
  logic [SetW-1:0] f6_set_q;
  logic [SetW-1:0] f6_lock_set_q;
  write_t f6_data_q;

  //--------------------------------------------------------------------------
  // F5 decision

  logic f5_emit;
  logic f5_request;
  logic f5_walk;

  assign f5_emit = emit_q;
  assign f5_request = f5_emit && !f5_i.walk;
  assign f5_walk = f5_emit && f5_i.walk;

  // Hit entry
  entry_t hit_entry;
  logic [NumWays-1:0] clean_hit_ways;
  logic clean_hit;
  logic damaged;

  dhn_sf_entry_unpack #(
      .CFG(CFG)
  ) u_hit_unpack (
      .payload_i(f5_wide_i.hit_payload),
      .set_i    (f5_i.set),
      .entry_o  (hit_entry)
  );

  assign clean_hit_ways = f5_wide_i.hit & ~f5_wide_i.double_err;
  assign clean_hit = clean_hit_ways != '0;
  assign damaged = !clean_hit && f5_i.op.region_hit && (f5_wide_i.damaged != '0);

  decision_t decision;

  dhn_sf_decide #(
      .CFG (CFG),
      .op_t(op_t)
  ) u_decide (
      .op_i            (f5_i.op),
      .hit_i           (clean_hit),
      .entry_i         (hit_entry),
      .holders_i       (f5_wide_i.hit_holders),
      .requester_held_i(f5_wide_i.hit_holds_requester),
      .damaged_i       (damaged),
      .exact_i         (f5_exact_i),
      .found_i         (f5_found_i),
      .decision_o      (decision)
  );

  // Errors
  logic narrow_single;
  logic rebuild;
  logic wide_single;
  logic [NumWays-1:0] wide_single_way;
  logic wide_double;
  logic fix_error;

  assign narrow_single = f5_narrow_i.single_err;
  assign rebuild = f5_narrow_i.double_err;
  assign wide_single = f5_wide_i.single_any;
  assign wide_single_way = lowest_way(f5_wide_i.single_err);
  assign wide_double = f5_wide_i.double_err != '0;
  assign fix_error = narrow_single || wide_single;

  // Back-invalidation check on the F4 compare
  logic bi_hit;
  logic bi_free_q;

  assign bi_hit = !f5_i.walk && f5_bi_match_i != '0;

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

  assign free_way = lowest_way(f5_wide_i.free);
  assign have_free = f5_wide_i.free != '0;
  assign victim_way = vsel_way_onehot_i;
  assign have_victim = f5_wide_i.victim && bi_free_q && (f5_wide_i.candidate != '0);
  assign alloc_way = have_free ? free_way : victim_way;
  assign entry_way = decision.allocate ? alloc_way : clean_hit_ways;

  // Outcome
  //
  // The region filter always has a register for a new entry, because it
  // refuses one only a few counts short of saturation, and the directory and
  // the BI tracker together cannot hold that many entries in every register.
  // The choice itself arrives only in F5, so no outcome depends on it.
  if (longint'(CFG.NumRegions) * ((longint'(1) << dhn_pkg::RegionCountW) - 16)
      <= longint'(CFG.NumSets) * longint'(CFG.NumWays) + longint'(BiEntries)) begin : g_region_room
    $error("too few region registers for the directory to always find one");
  end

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
    end else begin
      outcome = dhn_pkg::OutProceed;
    end
  end

  assign proceed = f5_request && outcome == dhn_pkg::OutProceed;
  assign allocate = proceed && decision.allocate;
  assign freed = proceed && decision.entry_freed;

  // The same as allocate && !have_free, written with the BI compare last,
  // because bi_valid_i arrives late and reaches the event and BI ports here
  assign use_victim = f5_request && !fix_error && decision.allocate && !have_free && have_victim
      && !bi_hit;

  // Memory read that F5 sends itself. It is found from the F5 registers
  // without the decision tables, and only for an operation whose entry has no
  // memory read of its own. The memory master sends it when it has a line, a
  // CompAck slot and room, and otherwise the entry reads through the POC.
  logic direct_shared;
  logic direct_miss;
  logic direct_read;

  assign direct_shared = f5_i.op.op == dhn_pkg::ReqReadShared && clean_hit
      && hit_entry.state == dhn_pkg::DirS;
  // A CleanUnique that misses was sent by an agent that lost the line, so it
  // is served as ReadUnique and reads like one
  assign direct_miss = !clean_hit && !damaged && (dhn_pkg::is_atomic(
      f5_i.op.op
  ) || (f5_i.op.op inside {dhn_pkg::ReqReadShared, dhn_pkg::ReqReadUnique,
                           dhn_pkg::ReqCleanUnique} && (have_free || have_victim)));
  assign direct_read = f5_request && f5_i.op.direct && f5_i.op.pass == dhn_pkg::PassLookup
      && !fix_error && !bi_hit && (direct_shared || direct_miss);

  always_comb begin
    direct_job_o = '0;
    direct_job_o.home_txn = dhn_pkg::HomeTxnW'(f5_i.op.poc_idx);
    direct_job_o.line = f5_i.op.line;
    direct_job_o.handoff = !dhn_pkg::is_atomic(f5_i.op.op);
    direct_job_o.tgt = f5_i.op.requester;
    direct_job_o.txn = f5_i.op.txn;
    direct_job_o.state = direct_shared ? dhn_pkg::StSC : dhn_pkg::StUC;
  end

  assign direct_valid_o = direct_read;

  // Walk move: the lowest movable way of the walk, found in F4
  logic [NumWays-1:0] walk_way;
  logic walk_move;

  assign walk_way  = f5_wide_i.walk_way;
  assign walk_move = f5_walk && !fix_error && bi_free_q && walk_way != '0;

  // Entry written back
  entry_t next_entry;
  logic [PayloadW-1:0] next_payload;

  // A new entry's register index is known only in F6, where the banks put
  // it into the word that we leave zero here
  always_comb begin
    next_entry = decision.next_entry;
    next_entry.line = f5_i.op.line;
    next_entry.region = decision.allocate ? '0 : hit_entry.region;
  end

  dhn_sf_entry_pack #(
      .CFG(CFG)
  ) u_pack (
      .entry_i  (next_entry),
      .payload_o(next_payload)
  );

  // Narrow word written back. A rebuild starts from the wide entries.
  logic [PartialW-1:0] f5_partial;
  logic [ NarrowW-1:0] narrow_base;
  logic [ NarrowW-1:0] narrow_next;
  logic [ NumWays-1:0] slot_clear;
  logic [ NumWays-1:0] slot_set;

  assign f5_partial = dhn_sf_pkg::partial_tag(LineW'(f5_i.op.line[LineW-1:SetW]));

  always_comb begin
    narrow_base = f5_narrow_i.payload;
    if (rebuild) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        narrow_base[w*SlotW+:SlotW] = {f5_wide_i.partial[w], f5_wide_i.valid[w]};
      end
    end
    slot_set = allocate ? entry_way : '0;
    slot_clear = (freed ? entry_way : '0) | (walk_move ? walk_way : '0);
    narrow_next = narrow_base;
    for (int unsigned w = 0; w < NumWays; w++) begin
      if (slot_set[w]) begin
        narrow_next[w*SlotW+:SlotW] = {f5_partial, 1'b1};
      end else if (slot_clear[w]) begin
        narrow_next[w*SlotW] = 1'b0;
      end
    end
  end

  write_t f5_write;
  logic   f5_has_write;

  always_comb begin
    f5_write = '0;
    f5_write.row = row_of(f5_i.set);
    f5_write.narrow = narrow_next;
    if (narrow_single) begin
      f5_write.narrow_we = 1'b1;
      f5_write.narrow = f5_narrow_i.payload;
    end else if (wide_single) begin
      f5_write.narrow_we = rebuild;
      f5_write.ways = wide_single_way;
      for (int unsigned w = 0; w < NumWays; w++) begin
        f5_write.wide |= wide_single_way[w] ? f5_wide_i.payload[w] : '0;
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
      f6_set_q   <= f5_i.set;
      f6_data_q  <= f5_write;
    end
  end

  // The interlock's copy of the F6 set loads only with a valid operation, so
  // it stays a flop of its own beside the one that feeds the bank queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f6_lock_set_q <= '0;
    end else if (f5_emit) begin
      f6_lock_set_q <= f5_i.set;
    end
  end

  //--------------------------------------------------------------------------
  // F5 results

  // Victim select
  for (genvar w = 0; w < NumWays; w++) begin : g_way_info
    assign vsel_entries_o[w] = f5_wide_i.info[w];
  end

  assign vsel_valid_o = hold;
  assign vsel_candidates_o = f5_wide_i.candidate;

  // Back-invalidation of a victim or a walked entry. We pick the way by the
  // stage's walk flag rather than the late allocate decision, which keeps
  // the decision off this path.
  logic [NumWays-1:0] moved_way;

  assign moved_way = f5_i.walk ? walk_way : victim_way;
  assign bi_alloc_valid_o = use_victim || walk_move;

  always_comb begin
    bi_alloc_o = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      bi_alloc_o.entry |= moved_way[w] ? f5_wide_i.info[w] : '0;
    end
    bi_alloc_o.way = way_index(moved_way);
  end

  // Region commit
  //
  // The commit leaves from F6 registers. The region filter builds its choice
  // a stage later to match (choose_valid_o is driven from F2), so the choice
  // is read from its F4 stage during our F5 and still meets exactly one
  // earlier commit before its own, as its saturation limits assume.
  logic inc_valid_q;
  logic [LineW-1:0] inc_line_q;
  dhn_pkg::region_choice_t inc_choice_q;
  logic dec_valid_q;
  logic [RegionW-1:0] dec_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_valid_q  <= 1'b0;
      inc_line_q   <= '0;
      inc_choice_q <= '{kind: dhn_pkg::RegNone, index: '0};
      dec_valid_q  <= 1'b0;
      dec_index_q  <= '0;
    end else begin
      inc_valid_q <= allocate;
      dec_valid_q <= freed;
      if (allocate) begin
        inc_line_q   <= f5_i.op.line;
        inc_choice_q <= choice_i;
      end
      if (freed) begin
        dec_index_q <= hit_entry.region;
      end
    end
  end

  assign inc_valid_o = inc_valid_q;
  assign inc_line_o = inc_line_q;
  assign inc_choice_o = inc_choice_q;
  assign dec_valid_o = dec_valid_q;
  assign dec_index_o = dec_index_q;

  assign entry_alloc_o = allocate;
  assign entry_free_o = freed || bi_alloc_valid_o;

  // Result to the POC
  always_comb begin
    result_o = '0;
    result_o.poc_idx = f5_i.op.poc_idx;
    result_o.outcome = outcome;
    result_o.bi_idx = f5_bi_index_i;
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
  assign walk_done_set_o = f5_lock_set_i;
  assign walk_done_remaining_o = f5_i.walk_ways & f5_wide_i.valid & ~(walk_move ? walk_way : '0);
  assign walk_done_damaged_o = f5_i.walk_ways & f5_wide_i.double_err;

  // Ways left for a later visit because an active POC entry recorded them. A
  // narrow correctable error reads no wide way, so its pass only replays.
  assign walk_done_held_o = narrow_single ? '0
      : f5_i.walk_ways & f5_wide_i.valid & ~f5_wide_i.movable & ~f5_wide_i.double_err;

  // Events
  always_comb begin
    pipe_event_o = '0;
    pipe_event_o.valid = f5_request;
    pipe_event_o.req_class = dhn_pkg::req_class(f5_i.op.op);
    pipe_event_o.first_pass = f5_i.op.first_pass;
    pipe_event_o.narrow_read = f5_i.narrow_read;
    pipe_event_o.wide_ways_read = (WayW + 1)'($countones(f5_narrow_i.read));
    pipe_event_o.victim = use_victim;
  end

  always_comb begin
    ecc_event_o = '0;
    ecc_event_o.set = 16'(f5_i.set);
    if (narrow_single || rebuild) begin
      ecc_event_o.valid = f5_emit;
      ecc_event_o.uncorrectable = rebuild && !narrow_single;
    end else if (wide_single) begin
      ecc_event_o.valid = f5_emit;
      ecc_event_o.wide  = 1'b1;
      ecc_event_o.way   = f5_wide_i.error_way;
    end else if (wide_double) begin
      ecc_event_o.valid = f5_emit;
      ecc_event_o.uncorrectable = 1'b1;
      ecc_event_o.wide = 1'b1;
      ecc_event_o.way = f5_wide_i.error_way;
    end
  end

  assign f6_valid_o = f6_valid_q;
  assign f6_write_o = f6_write_q;
  assign f6_set_o = f6_set_q;
  assign f6_lock_set_o = f6_lock_set_q;
  assign f6_data_o = f6_data_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Way choices
  // Tags are compared raw, so a correctable error can make a second way hit.
  // The operation then replays without deciding.
  a_hit_onehot: assert property (f5_i.valid && !fix_error |-> $onehot0(clean_hit_ways));
  a_entry_way_onehot: assert property (proceed && (decision.write_entry || decision.allocate
      || decision.entry_freed) |-> $onehot(entry_way));
  a_victim_expected: assert property (use_victim |-> f5_wide_i.victim && second_q);
  a_victim_use: assert property (use_victim == (allocate && !have_free));
  a_hold_registered: assert property (hold_q == (f5_i.valid && f5_wide_i.victim && !second_q));
  a_emit_registered: assert property (emit_q == (f5_i.valid && !hold_q));
  a_f4_victim_valid: assert property (f4_victim_i |-> f4_valid_i);
  a_hit_holders: assert property (f5_i.valid |-> f5_wide_i.hit_holders
      == dhn_sf_pkg::holders_of(hit_entry, CFG.PointerDir)
      && f5_wide_i.hit_holds_requester == f5_wide_i.hit_holders[f5_i.op.requester]);
  a_requester_last: assert property (f5_i.valid && clean_hit |-> u_decide.requester_last
      == dhn_sf_pkg::no_holders(dhn_sf_pkg::remove_holder(hit_entry, f5_i.op.requester,
          CFG.PointerDir), CFG.PointerDir));
  a_f4_summaries: assert property (f5_i.valid |-> wide_single == (f5_wide_i.single_err != '0)
      && walk_way == lowest_way(f5_wide_i.movable & f5_i.walk_ways)
      && (!wide_single || f5_wide_i.error_way == way_index(wide_single_way))
      && (wide_single || !wide_double
          || f5_wide_i.error_way == way_index(lowest_way(f5_wide_i.double_err))));
  a_found_summary: assert property (f5_i.valid |-> f5_found_i.none == (u_decide.found == '0)
      && f5_found_i.single == $onehot(u_decide.found)
      && f5_found_i.only_owner == (u_decide.found == dhn_sf_pkg::agent_bit(f5_i.op.owner))
      && (!f5_found_i.single || dhn_sf_pkg::agent_bit(f5_found_i.index) == u_decide.found));
  a_lock_set_f6: assert property (f6_valid_q |-> f6_lock_set_q == f6_set_q);
  a_victim_found: assert property (second_q |-> vsel_found_i == (f5_wide_i.candidate != '0));
  a_victim_candidate: assert property (use_victim |-> (f5_wide_i.candidate & victim_way) != '0);
  a_victim_way_onehot: assert property (use_victim |-> $onehot(victim_way));
  a_moved_entry: assert property (bi_alloc_valid_o
      |-> bi_alloc_o.entry == f5_wide_i.info[bi_alloc_o.way]);
  a_direct_read: assert property (direct_read |-> proceed && !decision.snoop_valid
      && (decision.grant == dhn_pkg::GrantAtomic
          || (decision.grant == dhn_pkg::GrantCompData && !decision.mem_write
              && decision.grant_state == direct_job_o.state)));
  a_direct_agent: assert property (direct_read |-> f5_i.op.op inside {dhn_pkg::ReqReadShared,
      dhn_pkg::ReqReadUnique, dhn_pkg::ReqCleanUnique} || dhn_pkg::is_atomic(f5_i.op.op));
  a_commit_has_choice: assert property (inc_valid_o |-> inc_choice_o.kind != dhn_pkg::RegNone);
  a_new_entry_region_open: assert property (f6_write_q && inc_valid_q
      |-> f6_data_q.wide[PayloadW-1-:RegionW] == '0);
  a_region_miss_no_hit: assert property (f5_request && !f5_i.op.region_hit |-> !clean_hit);
  a_first_pass_lookup: assert property (f5_request && f5_i.op.first_pass
      |-> f5_i.op.pass == dhn_pkg::PassLookup);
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
                || f6_data_q.narrow[w*SlotW+1+:PartialW]
                    == dhn_sf_pkg::partial_tag(LineW'(written.line[LineW-1:SetW]))));
  end
  // verilog_format: on
`endif

endmodule
