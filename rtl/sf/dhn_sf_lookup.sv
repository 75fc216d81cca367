// Snoop-filter lookup, F2 to F4. F2 checks the narrow word and picks the wide
// ways to read, F3 reads them, and F4 checks them, compares full tags and
// unpacks every way for F5, while the back-invalidation lines are compared a
// stage ahead of F5. The stage registers up to and including F5 live here and
// hold while F5 holds.
module dhn_sf_lookup #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type stage_t = logic,
    parameter type narrow_kept_t = logic,
    parameter type wide_t = logic,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned NumBanks = CFG.NumBanks,
    localparam int unsigned BiEntries = CFG.BiEntries,
    localparam int unsigned SetW = dhn_pkg::set_w(CFG),
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned BiIdxW = dhn_pkg::BiIdxW,
    localparam int unsigned PayloadW = dhn_pkg::dir_payload_w(CFG),
    localparam int unsigned WideCodeW = PayloadW + dhn_pkg::secded_check_w(PayloadW),
    localparam int unsigned NarrowW = dhn_pkg::narrow_payload_w(CFG),
    localparam int unsigned NarrowCodeW = NarrowW + dhn_pkg::secded_check_w(NarrowW)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,

    // F1 stage
    input stage_t f1_i,

    // Array reads
    input  logic [NarrowCodeW-1:0] narrow_code_i[NumBanks],
    input  logic [  WideCodeW-1:0] wide_code_i  [NumBanks][NumWays],
    output logic [    NumWays-1:0] wide_read_o  [NumBanks],

    // Ways recorded by POC entries, answered one cycle after the query
    output logic [   SetW-1:0] excl_set_o,
    input  logic [NumWays-1:0] excl_ways_i,

    // Back-invalidation tracker
    input logic [BiEntries-1:0] bi_valid_i,
    input logic [    LineW-1:0] bi_line_i [BiEntries],

    // Way control
    input logic [NumWays-1:0] way_enable_i,
    input logic [NumWays-1:0] way_draining_i,

    // Stages for the interlock, and their sets from flops of their own
    output stage_t            f2_o,
    output stage_t            f3_o,
    output stage_t            f4_o,
    output logic   [SetW-1:0] lock_set_o[4],

    // F4 may need a victim, for the tracker's clock gate
    output logic f4_victim_o,

    // F5
    output stage_t                                   f5_o,
    output narrow_kept_t                             f5_narrow_o,
    output wide_t                                    f5_wide_o,
    output dhn_sf_pkg::pointer_set_t                 f5_exact_o,
    output dhn_sf_pkg::found_t                       f5_found_o,
    output logic                     [BiEntries-1:0] f5_bi_match_o,
    output logic                     [   BiIdxW-1:0] f5_bi_index_o
);

  import dhn_sf_pkg::entry_t;
  import dhn_sf_pkg::found_t;
  import dhn_sf_pkg::pointer_set_t;

  localparam int unsigned BankW = dhn_pkg::bank_w(CFG);
  localparam int unsigned PartialW = dhn_pkg::PartialTagW;
  localparam int unsigned TagW = dhn_pkg::tag_w(CFG);
  localparam int unsigned MaxAgents = dhn_pkg::MaxAgents;
  localparam int unsigned WayW = dhn_pkg::WayIdxW;
  localparam logic [MaxAgents-1:0] AllAgents = MaxAgents'((65'd1 << CFG.NumAgents) - 1);

  typedef struct packed {
    logic [NarrowW-1:0] payload;
    logic [NumWays-1:0] valid;
    logic [NumWays-1:0] match;
    logic [NumWays-1:0] free;
    logic [NumWays-1:0] read;
    logic single_err;
    logic double_err;
  } narrow_t;

  // Only the bank bits of the set index are read
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BankW-1:0] bank_of(logic [SetW-1:0] set);
    return set[BankW-1:0];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_q <= '0;
    end else if (advance_i) begin
      f2_q <= f1_i;
    end
  end

  // Interlock sets
  //
  // The stage sets fan out to the macro addresses and the line rebuild. The
  // interlock and the exclusion query read copies that load only with a
  // valid operation, so synthesis keeps them as flops of their own that
  // drive little beyond their ports.
  logic [SetW-1:0] lock_set_q[4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_set_q <= '{default: '0};
    end else if (advance_i) begin
      if (f1_i.valid) lock_set_q[0] <= f1_i.set;
      if (f2_q.valid) lock_set_q[1] <= f2_q.set;
      if (f3_q.valid) lock_set_q[2] <= f3_q.set;
      if (f4_q.valid) lock_set_q[3] <= f4_q.set;
    end
  end

  // Exact holder set of a rewrite pass in Pointer form
  pointer_set_t f3_exact;

  if (CFG.PointerDir) begin : g_exact
    dhn_sf_exact_set u_exact_set (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .advance_i(advance_i),
        .holders_i(f1_i.op.holders),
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
      f2_code |= (bank_of(f2_q.set) == BankW'(b)) ? narrow_code_i[b] : '0;
    end
  end

  narrow_t f2_narrow;

  dhn_sf_narrow_check #(
      .CFG(CFG)
  ) u_narrow_check (
      .code_i        (f2_code),
      .narrow_read_i (f2_q.valid && f2_q.narrow_read),
      .partial_i     (dhn_sf_pkg::partial_tag(LineW'(f2_q.op.line[LineW-1:SetW]))),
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

  // The F3 and F4 banks are registered decoded, so the wide read enables and
  // the F4 way select hang off flops of their own rather than off the stage
  // valid and set
  logic [NumBanks-1:0] f3_bank_q;
  logic [NumBanks-1:0] f4_bank_q;

  // Victim flags for F4, all but the tag hit
  logic f3_alloc;
  logic f4_victim_sure_q;
  logic f4_full_alloc_q;

  // Ways whose tags the victim flag compares, per bank
  logic [NumWays-1:0] f3_acted;
  logic [NumWays-1:0] f4_compare_q[NumBanks];
  logic [TagW-1:0] f4_compare_tag_q[NumBanks];

  assign f3_alloc = f3_q.valid && f3_q.may_allocate && !f3_narrow_q.single_err;
  assign f3_acted = f3_narrow_q.read & (f3_narrow_q.double_err ? '1 : f3_narrow_q.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_q <= '0;
      f4_q <= '0;
      f3_narrow_q <= '0;
      f4_narrow_q <= '0;
      f3_exact_q <= '0;
      f4_exact_q <= '0;
      f3_bank_q <= '0;
      f4_bank_q <= '0;
      f4_victim_sure_q <= 1'b0;
      f4_full_alloc_q <= 1'b0;
      f4_compare_q <= '{default: '0};
      f4_compare_tag_q <= '{default: '0};
    end else if (advance_i) begin
      f3_q <= f2_q;
      f4_q <= f3_q;
      f3_narrow_q <= f2_narrow;
      f4_narrow_q <= f3_narrow_q;
      f3_exact_q <= f3_exact;
      f4_exact_q <= f3_exact_q;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        f3_bank_q[b] <= f2_q.valid && bank_of(f2_q.set) == BankW'(b);
        f4_bank_q[b] <= bank_of(f3_q.set) == BankW'(b);
        f4_compare_q[b] <= (bank_of(f3_q.set) == BankW'(b)) ? f3_acted : '0;
        if (bank_of(f3_q.set) == BankW'(b)) f4_compare_tag_q[b] <= f3_q.op.line[LineW-1:SetW];
      end
      f4_victim_sure_q <= f3_alloc && (f3_narrow_q.double_err
          || ((f3_narrow_q.free == '0) && f3_q.op.pass == dhn_pkg::PassRewrite));
      f4_full_alloc_q <= f3_alloc && (f3_narrow_q.free == '0);
    end
  end

  //--------------------------------------------------------------------------
  // F3 wide read

  for (genvar b = 0; b < NumBanks; b++) begin : g_wide_read
    assign wide_read_o[b] = (f3_bank_q[b] && advance_i) ? f3_narrow_q.read : '0;
  end

  assign excl_set_o = lock_set_q[1];

  //--------------------------------------------------------------------------
  // F4 wide check

  // The exclusion answer belongs to the operation that was in F3 last cycle.
  // After a stall it is kept, because F3 has been asked again meanwhile.
  logic stalled_q;
  logic [NumWays-1:0] excl_saved_q;
  logic [NumWays-1:0] f4_excluded;

  assign f4_excluded = stalled_q ? excl_saved_q : excl_ways_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stalled_q <= 1'b0;
      excl_saved_q <= '0;
    end else begin
      stalled_q <= !advance_i;
      excl_saved_q <= f4_excluded;
    end
  end

  logic [WideCodeW-1:0] f4_code[NumWays];

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      f4_code[w] = '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        f4_code[w] |= f4_bank_q[b] ? wide_code_i[b][w] : '0;
      end
    end
  end

  logic [PayloadW-1:0] f4_payload[NumWays];
  logic [PartialW-1:0] f4_partial[NumWays];
  logic [NumWays-1:0] f4_single_err;
  logic [NumWays-1:0] f4_double_err;
  logic [NumWays-1:0] f4_movable;
  logic [PayloadW-1:0] f4_hit_payload;
  logic [MaxAgents-1:0] f4_hit_holders;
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
      .single_err_o  (f4_single_err),
      .double_err_o  (f4_double_err),
      .hit_o         (f4_wide.hit),
      .damaged_o     (f4_wide.damaged),
      .hit_payload_o (f4_hit_payload),
      .valid_o       (f4_wide.valid),
      .free_o        (f4_wide.free),
      .movable_o     (f4_movable),
      .candidate_o   (f4_wide.candidate),
      .partial_o     (f4_partial)
  );

  // Every way is unpacked here for the victim choice and the BI tracker, and
  // the hit entry's holders for the decision, so F5 reads them from flops
  // rather than rebuilding lines and decoding pointers behind its outputs
  for (genvar w = 0; w < NumWays; w++) begin : g_f4_pack
    entry_t way_entry;

    dhn_sf_entry_unpack #(
        .CFG(CFG)
    ) u_unpack (
        .payload_i(f4_payload[w]),
        .set_i    (f4_q.set),
        .entry_o  (way_entry)
    );

    assign f4_wide.payload[w] = f4_payload[w];
    assign f4_wide.partial[w] = f4_partial[w];
    assign f4_wide.info[w] = info_of(way_entry);
  end

  // Walk move and error summary, a stage ahead of F5
  assign f4_wide.single_err = f4_single_err;
  assign f4_wide.movable = f4_movable;
  assign f4_wide.single_any = f4_single_err != '0;
  assign f4_wide.walk_way = lowest_way(f4_movable & f4_q.walk_ways);
  assign f4_wide.double_err = f4_double_err;
  assign f4_wide.error_way = way_index(
      lowest_way((f4_single_err != '0) ? f4_single_err : f4_double_err)
  );

  entry_t f4_hit_entry;

  dhn_sf_entry_unpack #(
      .CFG(CFG)
  ) u_hit_unpack (
      .payload_i(f4_hit_payload),
      .set_i    (f4_q.set),
      .entry_o  (f4_hit_entry)
  );

  assign f4_hit_holders = dhn_sf_pkg::holders_of(f4_hit_entry, CFG.PointerDir);
  assign f4_wide.hit_payload = f4_hit_payload;
  assign f4_wide.hit_holders = f4_hit_holders;
  assign f4_wide.hit_holds_requester = f4_hit_holders[f4_q.op.requester];

  // A possible victim is flagged from the raw hit and the narrow free vector,
  // ahead of the syndromes. A rebuild always holds, because its free vector
  // is known only from the wide entries. A rewrite pass ignores the raw hit,
  // because the way that hits may be the damaged one it is replacing. The
  // flag also opens the tracker's clock gate through bi_wake_o, so all but
  // the hit comes registered from F3.
  //
  // The flag takes its own tag compare in every bank ahead of the bank
  // select, against a copy of the tag that only that bank loads, because the
  // selected code and the stage's tag also feed the syndromes, the hit mux
  // and the BI compare, and their load made the hit too late for bi_wake_o.
  logic f4_victim_hit;

  always_comb begin
    f4_victim_hit = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        f4_victim_hit |= f4_compare_q[b][w]
            && wide_code_i[b][w][TagW-1:0] == f4_compare_tag_q[b]
            && wide_code_i[b][w][TagW+:2] != dhn_pkg::DirI;
      end
    end
  end

  assign f4_wide.victim = f4_victim_sure_q || (f4_full_alloc_q && !f4_victim_hit);

  // Holders that the snoops of a broadcast found, for a rewrite pass
  logic [MaxAgents-1:0] f4_found_agents;
  found_t f4_found;
  found_t f5_found_q;

  assign f4_found_agents = f4_q.op.holders & AllAgents;
  assign f4_found.none = f4_found_agents == '0;
  assign f4_found.single = !f4_found.none && (f4_found_agents & (f4_found_agents - 1'b1)) == '0;
  assign f4_found.only_owner = f4_found_agents == dhn_sf_pkg::agent_bit(f4_q.op.owner);
  assign f4_found.index = dhn_sf_pkg::agent_index(f4_found_agents);

  // Back-invalidation compare, a stage ahead of its use. An entry that
  // completes before F5 is masked there by its valid bit, and the match is
  // masked again in every cycle that F5 holds, so a slot that is freed and
  // taken again is never mistaken for the old entry. An entry allocated while
  // the operation is in F4 comes from the operation in F5, whose set differs
  // by the interlock, so it cannot match.
  logic [BiEntries-1:0] f4_bi_match;
  logic [BiIdxW-1:0] f4_bi_index;
  logic [BiEntries-1:0] f5_bi_match_q;
  logic [BiIdxW-1:0] f5_bi_index_q;

  always_comb begin
    f4_bi_index = '0;
    for (int unsigned i = 0; i < BiEntries; i++) begin
      f4_bi_match[i] = bi_valid_i[i] && bi_line_i[i] == f4_q.op.line;
      f4_bi_index |= f4_bi_match[i] ? BiIdxW'(i) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f5_bi_match_q <= '0;
      f5_bi_index_q <= '0;
    end else if (advance_i) begin
      f5_bi_match_q <= f4_bi_match;
      f5_bi_index_q <= f4_bi_index;
    end else begin
      f5_bi_match_q <= f5_bi_match_q & bi_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f5_q <= '0;
      f5_narrow_q <= '0;
      f5_wide_q <= '0;
      f5_exact_q <= '0;
      f5_found_q <= '0;
    end else if (advance_i) begin
      f5_q <= f4_q;
      f5_narrow_q <= '{
          payload: f4_narrow_q.payload,
          read: f4_narrow_q.read,
          single_err: f4_narrow_q.single_err,
          double_err: f4_narrow_q.double_err
      };
      f5_wide_q <= f4_wide;
      f5_exact_q <= f4_exact_q;
      f5_found_q <= f4_found;
    end
  end

  // Outputs
  assign f2_o = f2_q;
  assign f3_o = f3_q;
  assign f4_o = f4_q;
  assign lock_set_o = lock_set_q;
  assign f4_victim_o = f4_wide.victim;
  assign f5_o = f5_q;
  assign f5_narrow_o = f5_narrow_q;
  assign f5_wide_o = f5_wide_q;
  assign f5_exact_o = f5_exact_q;
  assign f5_found_o = f5_found_q;
  assign f5_bi_match_o = f5_bi_match_q & bi_valid_i;
  assign f5_bi_index_o = f5_bi_index_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // F2 forms the read mask against the ways enabled in its own cycle, so a way
  // that has just been closed can still be read once from F3
  logic [NumWays-1:0] f3_enable_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_enable_q <= '0;
    end else if (advance_i) begin
      f3_enable_q <= way_enable_i;
    end
  end
  a_read_enabled: assert property (f3_q.valid |-> (f3_narrow_q.read & ~f3_enable_q) == '0);
  a_bi_match_onehot: assert property (f4_q.valid |-> $onehot0(f4_bi_match));
  a_victim_flag: assert property (f4_wide.victim == (f4_q.valid && f4_q.may_allocate
      && !f4_narrow_q.single_err && (f4_narrow_q.double_err || ((f4_narrow_q.free == '0)
          && ((f4_wide.hit == '0) || f4_q.op.pass == dhn_pkg::PassRewrite)))));
  a_victim_hit: assert property (f4_victim_hit == (f4_wide.hit != '0));
  for (genvar b = 0; b < NumBanks; b++) begin : g_compare_tag_check
    a_compare_tag: assert property (f4_compare_q[b] != '0
        |-> f4_compare_tag_q[b] == f4_q.op.line[LineW-1:SetW]);
  end
  a_f4_bank: assert property (f4_q.valid |-> f4_bank_q == NumBanks'(1) << bank_of(f4_q.set));
  a_lock_sets: assert property ((!f2_q.valid || lock_set_q[0] == f2_q.set)
      && (!f3_q.valid || lock_set_q[1] == f3_q.set) && (!f4_q.valid || lock_set_q[2] == f4_q.set)
      && (!f5_q.valid || lock_set_q[3] == f5_q.set));

  // The registered compare equals a compare made in F5
  logic [BiEntries-1:0] bi_match_now;
  always_comb begin
    for (int unsigned i = 0; i < BiEntries; i++) begin
      bi_match_now[i] = bi_valid_i[i] && bi_line_i[i] == f5_q.op.line;
    end
  end
  a_bi_match_current: assert property (f5_q.valid |-> f5_bi_match_o == bi_match_now);
  // verilog_format: on
`endif

endmodule
