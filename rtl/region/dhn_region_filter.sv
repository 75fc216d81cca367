// Counting region registers in front of the snoop filter.
//
// Each register holds a base, a mask and the number of directory and BI entries
// counted under it, so a line that no valid register covers is held by no agent.
// A new entry takes the lowest covering register, else a free one, else the
// register that widens least. The choice is built alongside F1 to F4 and
// committed at F5, where it is checked against the registers as they are now.
// Both the choice and the increment's register leave registers, worked out a
// cycle ahead. A lookup answers a cycle after its line is presented.
// The counting scheme follows "Counting Stream Registers: An Efficient and
// Effective Snoop Filter Architecture", section Counting Stream Registers.
module dhn_region_filter #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned IndexW = dhn_pkg::RegionIdxW,
    localparam int unsigned LookupPorts = 2,
    localparam int unsigned DecPorts = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic skip_disable_i,

    // Lookup
    input  logic [LineW-1:0] lookup_line_i[LookupPorts],
    output logic             lookup_hit_o [LookupPorts],

    // Choice, F1 to F4
    input  logic                                choose_valid_i,
    input  logic                    [LineW-1:0] choose_line_i,
    input  logic                                choose_advance_i,
    output dhn_pkg::region_choice_t             choice_o,

    // Commit, F5
    input  logic                                 inc_valid_i,
    input  logic                    [ LineW-1:0] inc_line_i,
    input  dhn_pkg::region_choice_t              inc_choice_i,
    output logic                    [IndexW-1:0] inc_index_o,
    input  logic                                 dec_valid_i [DecPorts],
    input  logic                    [IndexW-1:0] dec_index_i [DecPorts]
);

  localparam int unsigned NumRegions = CFG.NumRegions;
  localparam int unsigned CountW = dhn_pkg::RegionCountW;
  localparam int unsigned TreeSize = 2 ** IndexW;
  localparam int unsigned HalfW = LineW / 2;
  localparam int unsigned HalfCountW = $clog2(LineW - HalfW + 1);
  localparam int unsigned CostW = $clog2(LineW + 1);
  localparam logic [CountW-1:0] MaxCount = '1;

  // A covering register is refused one below the maximum, because the commit
  // of the operation ahead can still add one before ours lands. A widening
  // candidate is refused four further down, because its eligibility is read
  // in F1 and up to four operations ahead of it commit first.
  localparam logic [CountW-1:0] CoverLimit = MaxCount - 1;
  localparam logic [CountW-1:0] WidenLimit = MaxCount - 4;

  typedef struct packed {
    logic              absent;
    logic [CostW-1:0]  cost;
    logic [IndexW-1:0] index;
  } widen_cand_t;

  // Bit i is the OR of the bits below i
  function automatic logic [TreeSize-1:0] prefix_below(logic [TreeSize-1:0] bits);
    logic [TreeSize-1:0] span;
    span = bits;
    for (int unsigned distance = 1; distance < TreeSize; distance *= 2) begin
      span = span | (span << distance);
    end
    return span << 1;
  endfunction

  function automatic logic [TreeSize-1:0] lowest_one(logic [TreeSize-1:0] bits);
    return bits & ~prefix_below(bits);
  endfunction

  function automatic logic [IndexW-1:0] encode(logic [TreeSize-1:0] onehot);
    logic [IndexW-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < TreeSize; i++) begin
      index |= onehot[i] ? IndexW'(i) : '0;
    end
    return index;
  endfunction

  // Cheapest of four, earliest on a tie, all six compares side by side
  function automatic widen_cand_t cheapest_of_four(widen_cand_t cand[4]);
    logic [CostW:0] key[4];
    logic b10, b20, b30, b21, b31, b32;
    widen_cand_t best;
    for (int unsigned i = 0; i < 4; i++) key[i] = {cand[i].absent, cand[i].cost};
    b10  = key[1] < key[0];
    b20  = key[2] < key[0];
    b30  = key[3] < key[0];
    b21  = key[2] < key[1];
    b31  = key[3] < key[1];
    b32  = key[3] < key[2];
    best = '0;
    best |= (!b10 && !b20 && !b30) ? cand[0] : '0;
    best |= (b10 && !b21 && !b31) ? cand[1] : '0;
    best |= (b20 && b21 && !b32) ? cand[2] : '0;
    best |= (b30 && b31 && b32) ? cand[3] : '0;
    return best;
  endfunction

  // Region registers
  logic [NumRegions-1:0] valid_q;
  logic [LineW-1:0] base_q[NumRegions];
  logic [LineW-1:0] mask_q[NumRegions];
  logic [CountW-1:0] count_q[NumRegions];

  // Lookup. The match is registered here, so the line comes straight from a
  // register of the asking unit and the result is read from ours.
  logic lookup_hit_q[LookupPorts];

  for (genvar p = 0; p < LookupPorts; p++) begin : g_lookup
    logic [NumRegions-1:0] covers;
    for (genvar i = 0; i < NumRegions; i++) begin : g_reg
      assign covers[i] = valid_q[i] && (((lookup_line_i[p] ^ base_q[i]) & mask_q[i]) == '0);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lookup_hit_q[p] <= 1'b1;
      end else begin
        lookup_hit_q[p] <= skip_disable_i || (covers != '0);
      end
    end

    assign lookup_hit_o[p] = lookup_hit_q[p];
  end

  // F1 widening exposure, split in halves for the popcount
  logic [HalfCountW-1:0] f1_low_cost [NumRegions];
  logic [HalfCountW-1:0] f1_high_cost[NumRegions];
  logic [NumRegions-1:0] f1_eligible;

  for (genvar i = 0; i < NumRegions; i++) begin : g_f1
    logic [LineW-1:0] exposure;
    assign exposure = mask_q[i] & (base_q[i] ^ choose_line_i);
    assign f1_low_cost[i] = HalfCountW'($countones(exposure[HalfW-1:0]));
    assign f1_high_cost[i] = HalfCountW'($countones(exposure[LineW-1:HalfW]));
    assign f1_eligible[i] = valid_q[i] && (count_q[i] < WidenLimit);
  end

  // F2 cost sum and first tree level
  logic f2_valid_q;
  logic [LineW-1:0] f2_line_q;
  logic [HalfCountW-1:0] f2_low_cost_q[NumRegions];
  logic [HalfCountW-1:0] f2_high_cost_q[NumRegions];
  logic [NumRegions-1:0] f2_eligible_q;
  widen_cand_t f2_leaf[TreeSize];
  widen_cand_t f2_best[TreeSize/4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_line_q <= '0;
      f2_eligible_q <= '0;
      for (int unsigned i = 0; i < NumRegions; i++) begin
        f2_low_cost_q[i]  <= '0;
        f2_high_cost_q[i] <= '0;
      end
    end else if (choose_advance_i) begin
      f2_valid_q <= choose_valid_i;
      f2_line_q <= choose_line_i;
      f2_eligible_q <= f1_eligible;
      f2_low_cost_q <= f1_low_cost;
      f2_high_cost_q <= f1_high_cost;
    end
  end

  for (genvar i = 0; i < TreeSize; i++) begin : g_leaf
    if (i < NumRegions) begin : g_used
      assign f2_leaf[i] = '{
              absent: !f2_eligible_q[i],
              cost: CostW'(f2_low_cost_q[i]) + CostW'(f2_high_cost_q[i]),
              index: IndexW'(i)
          };
    end else begin : g_pad
      assign f2_leaf[i] = '{absent: 1'b1, cost: '0, index: IndexW'(i)};
    end
  end

  for (genvar g = 0; g < TreeSize / 4; g++) begin : g_f2_tree
    assign f2_best[g] = cheapest_of_four(f2_leaf[4*g+:4]);
  end

  // F3 second tree level
  logic f3_valid_q;
  logic [LineW-1:0] f3_line_q;
  widen_cand_t f3_cand_q[TreeSize/4];
  widen_cand_t f3_best[TreeSize/16];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f3_valid_q <= 1'b0;
      f3_line_q  <= '0;
      for (int unsigned g = 0; g < TreeSize / 4; g++) begin
        f3_cand_q[g] <= '{absent: 1'b1, default: '0};
      end
    end else if (choose_advance_i) begin
      f3_valid_q <= f2_valid_q;
      f3_line_q  <= f2_line_q;
      f3_cand_q  <= f2_best;
    end
  end

  for (genvar g = 0; g < TreeSize / 16; g++) begin : g_f3_tree
    assign f3_best[g] = cheapest_of_four(f3_cand_q[4*g+:4]);
  end

  // F4 last tree level, kept as the winner
  logic f4_valid_q;
  logic [LineW-1:0] f4_line_q;
  widen_cand_t f4_widen_q;
  widen_cand_t f3_widen;

  assign f3_widen = cheapest_of_four(f3_best);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f4_valid_q <= 1'b0;
      f4_line_q  <= '0;
      f4_widen_q <= '{absent: 1'b1, default: '0};
    end else if (choose_advance_i) begin
      f4_valid_q <= f3_valid_q;
      f4_line_q  <= f3_line_q;
      f4_widen_q <= f3_widen;
    end
  end

  // Next-state choice
  //
  // The F4 choice and the F5 increment index both leave registers, so both
  // are worked out a cycle early against the registers as the commit of
  // this cycle leaves them, for the operations that will be in F4 and F5
  // next cycle. The increment, the decrements and the advance arrive late.
  // Only three registers can change in a cycle: the one taking the
  // increment and the two named by the decrement ports. The searches run
  // over the other registers from their present state, and the three are
  // judged apart for each combination of the late valid bits and merged at
  // the end by index. The increment's valid bit, the latest, only selects
  // between two finished results.
  localparam int unsigned Combos = 8;
  localparam int unsigned Specials = 3;

  typedef struct packed {
    logic valid;
    logic below_cover;
    logic raised;
  } next_reg_t;

  // A register after this cycle's commit, for a combination of the
  // increment and decrement valid bits (bit 2, 1 and 0 of combo)
  function automatic next_reg_t next_reg(logic valid, logic [CountW-1:0] count, logic is_inc,
                                         logic is_dec0, logic is_dec1, logic [2:0] combo);
    next_reg_t next;
    logic [1:0] dec;
    logic [CountW-1:0] kept;
    next.raised = is_inc && combo[2];
    dec = 2'(is_dec0 && combo[0]) + 2'(is_dec1 && combo[1]);
    kept = count - CountW'(dec);
    next.valid = next.raised || (valid && kept != '0);
    next.below_cover = (kept + CountW'(next.raised)) < CoverLimit;
    return next;
  endfunction

  function automatic logic [TreeSize-1:0] decode(logic [IndexW-1:0] index);
    return TreeSize'(1) << index;
  endfunction

  // The increment's register, as an index for the port and one-hot inside.
  // The index register drives the port alone, so that its load does not slow
  // the port.
  logic [IndexW-1:0] inc_index_q;
  logic [TreeSize-1:0] inc_hot_q;
  logic inc_init_q;
  logic [1:0] dec_combo;

  assign dec_combo = {dec_valid_i[1], dec_valid_i[0]};

  // The increment's register after the commit
  logic [LineW-1:0] target_base;
  logic [LineW-1:0] target_mask;
  logic [LineW-1:0] widened_mask;
  logic [LineW-1:0] raised_base;
  logic [LineW-1:0] raised_mask;
  logic [CountW-1:0] target_count;
  logic target_held;

  always_comb begin
    target_held  = 1'b0;
    target_count = '0;
    target_base  = '0;
    target_mask  = '0;
    for (int unsigned i = 0; i < NumRegions; i++) begin
      target_held |= valid_q[i] && inc_hot_q[i];
      target_count |= count_q[i] & {CountW{inc_hot_q[i]}};
      target_base |= base_q[i] & {LineW{inc_hot_q[i]}};
      target_mask |= mask_q[i] & {LineW{inc_hot_q[i]}};
    end
  end

  assign widened_mask = target_mask & ~(target_base ^ inc_line_i);
  assign raised_base  = inc_init_q ? inc_line_i : target_base;
  assign raised_mask  = inc_init_q ? '1 : widened_mask;

  // The three registers that can change, and the lines of the operation
  // that will be in F4, one for each value of the advance
  logic [IndexW-1:0] special[Specials];
  logic [TreeSize-1:0] special_hot[Specials];
  logic [LineW-1:0] next_line[2];
  logic [TreeSize-1:0] others;

  assign special[0] = encode(inc_hot_q);
  assign special[1] = dec_index_i[0];
  assign special[2] = dec_index_i[1];
  assign special_hot[0] = inc_hot_q;
  assign special_hot[1] = decode(dec_index_i[0]);
  assign special_hot[2] = decode(dec_index_i[1]);
  assign next_line[0] = f4_line_q;
  assign next_line[1] = f3_line_q;
  assign others = ~(special_hot[0] | special_hot[1] | special_hot[2]);

  // Searches over the unchanged registers
  logic [TreeSize-1:0] line_matches[2];
  logic [TreeSize-1:0] covering_rest[2];
  logic [TreeSize-1:0] free_rest;
  logic [TreeSize-1:0] free_rest_hot;
  logic [IndexW-1:0] covering_rest_index[2];
  logic [IndexW-1:0] free_rest_index;

  for (genvar l = 0; l < 2; l++) begin : g_line
    for (genvar i = 0; i < TreeSize; i++) begin : g_reg
      if (i < NumRegions) begin : g_used
        assign line_matches[l][i] = ((next_line[l] ^ base_q[i]) & mask_q[i]) == '0;
        assign covering_rest[l][i] = others[i] && valid_q[i] && (count_q[i] < CoverLimit)
            && line_matches[l][i];
      end else begin : g_pad
        assign line_matches[l][i]  = 1'b0;
        assign covering_rest[l][i] = 1'b0;
      end
    end
    assign covering_rest_index[l] = encode(lowest_one(covering_rest[l]));
  end

  for (genvar i = 0; i < TreeSize; i++) begin : g_free
    if (i < NumRegions) begin : g_used
      assign free_rest[i] = others[i] && !valid_q[i];
    end else begin : g_pad
      assign free_rest[i] = 1'b0;
    end
  end

  assign free_rest_hot   = lowest_one(free_rest);
  assign free_rest_index = encode(free_rest_hot);

  // The changing registers, for every combination
  logic [Specials-1:0] special_covering[2][Combos];
  logic [Specials-1:0] special_free[Combos];

  always_comb begin
    for (int unsigned k = 0; k < Specials; k++) begin
      logic valid;
      logic [CountW-1:0] count;
      logic [LineW-1:0] base;
      logic [LineW-1:0] mask;
      logic is_inc;
      logic is_dec0;
      logic is_dec1;
      logic in_range;
      valid = target_held;
      count = target_count;
      base  = target_base;
      mask  = target_mask;
      if (k != 0) begin
        valid = 1'b0;
        count = '0;
        base  = '0;
        mask  = '0;
        for (int unsigned i = 0; i < NumRegions; i++) begin
          valid |= valid_q[i] && special_hot[k][i];
          count |= count_q[i] & {CountW{special_hot[k][i]}};
          base |= base_q[i] & {LineW{special_hot[k][i]}};
          mask |= mask_q[i] & {LineW{special_hot[k][i]}};
        end
      end
      in_range = 32'(special[k]) < NumRegions;
      is_inc   = special[k] == special[0];
      is_dec0  = special[k] == special[1];
      is_dec1  = special[k] == special[2];
      for (int unsigned c = 0; c < Combos; c++) begin
        next_reg_t next;
        next = next_reg(valid, count, is_inc, is_dec0, is_dec1, 3'(c));
        special_free[c][k] = in_range && !next.valid;
        for (int unsigned l = 0; l < 2; l++) begin
          logic match;
          match = next.raised ? (((next_line[l] ^ raised_base) & raised_mask) == '0)
                              : (((next_line[l] ^ base) & mask) == '0);
          special_covering[l][c][k] = next.valid && next.below_cover && match;
        end
      end
    end
  end

  // Merge by index. Equal indices go to the lower candidate, so exactly one
  // wins, and candidate 0 is the rest of the registers.
  function automatic logic [Specials:0] lowest_candidate(logic [Specials:0] present,
                                                         logic [IndexW-1:0] index[Specials+1]);
    logic [Specials:0] wins;
    for (int unsigned x = 0; x <= Specials; x++) begin
      wins[x] = present[x];
      for (int unsigned y = 0; y <= Specials; y++) begin
        if (y != x) begin
          wins[x] &= !present[y] || (index[x] < index[y]) || (index[x] == index[y] && x < y);
        end
      end
    end
    return wins;
  endfunction

  // Both values of the increment's valid bit, as inc below
  logic [IndexW-1:0] covering_candidate[2][Specials+1];
  logic [IndexW-1:0] free_candidate[Specials+1];
  logic [Specials:0] covering_present[2][2];
  logic [Specials:0] covering_wins[2][2];
  logic [IndexW-1:0] covering_index[2][2];
  logic [Specials:0] free_present[2];
  logic [Specials:0] free_wins[2];
  logic [IndexW-1:0] free_index[2];
  logic [TreeSize-1:0] free_hot[2];
  logic free_any[2];

  always_comb begin
    for (int unsigned l = 0; l < 2; l++) begin
      covering_candidate[l][0] = covering_rest_index[l];
      for (int unsigned k = 0; k < Specials; k++) covering_candidate[l][k+1] = special[k];
    end
    free_candidate[0] = free_rest_index;
    for (int unsigned k = 0; k < Specials; k++) free_candidate[k+1] = special[k];

    for (int unsigned inc = 0; inc < 2; inc++) begin
      for (int unsigned l = 0; l < 2; l++) begin
        covering_present[inc][l] = {
          special_covering[l][{inc[0], dec_combo}], covering_rest[l] != '0
        };
        covering_wins[inc][l] = lowest_candidate(covering_present[inc][l], covering_candidate[l]);
        covering_index[inc][l] = '0;
        for (int unsigned x = 0; x <= Specials; x++) begin
          covering_index[inc][l] |= covering_wins[inc][l][x] ? covering_candidate[l][x] : '0;
        end
      end
      free_present[inc] = {special_free[{inc[0], dec_combo}], free_rest != '0};
      free_wins[inc] = lowest_candidate(free_present[inc], free_candidate);
      free_index[inc] = '0;
      free_hot[inc] = free_wins[inc][0] ? free_rest_hot : '0;
      for (int unsigned x = 0; x <= Specials; x++) begin
        free_index[inc] |= free_wins[inc][x] ? free_candidate[x] : '0;
      end
      for (int unsigned k = 0; k < Specials; k++) begin
        free_hot[inc] |= free_wins[inc][k+1] ? special_hot[k] : '0;
      end
      free_any[inc] = free_present[inc] != '0;
    end
  end

  // F4 choice for the next cycle
  dhn_pkg::region_choice_t choice_q;
  dhn_pkg::region_choice_t choice_next[2];
  logic next_valid;
  // The winner's cost is not needed once it has won
  // verilator lint_off UNUSEDSIGNAL
  widen_cand_t next_widen;
  // verilator lint_on UNUSEDSIGNAL

  assign next_valid = choose_advance_i ? f3_valid_q : f4_valid_q;
  assign next_widen = choose_advance_i ? f3_widen : f4_widen_q;

  always_comb begin
    for (int unsigned inc = 0; inc < 2; inc++) begin
      logic covering_any;
      logic [IndexW-1:0] covering_pick;
      covering_any = choose_advance_i ? (covering_present[inc][1] != '0) :
          (covering_present[inc][0] != '0);
      covering_pick = choose_advance_i ? covering_index[inc][1] : covering_index[inc][0];
      choice_next[inc].kind = dhn_pkg::RegNone;
      choice_next[inc].index = '0;
      if (next_valid && covering_any) begin
        choice_next[inc].kind  = dhn_pkg::RegCovered;
        choice_next[inc].index = covering_pick;
      end else if (next_valid && free_any[inc]) begin
        choice_next[inc].kind  = dhn_pkg::RegFree;
        choice_next[inc].index = free_index[inc];
      end else if (next_valid && !next_widen.absent) begin
        choice_next[inc].kind  = dhn_pkg::RegWiden;
        choice_next[inc].index = next_widen.index;
      end
    end
  end

  // F5 correction for the next cycle
  //
  // A target that has freed is started afresh. A free target that was taken
  // meanwhile gives way to the lowest register free then, or is widened when
  // none is free. The operation in F5 next cycle is the one in F4 now if the
  // pipeline advances, and the one in F5 now if not. Both are worked out.
  dhn_pkg::region_choice_t f5_candidate[2];
  logic [IndexW-1:0] inc_index_next[2][2];
  logic [TreeSize-1:0] inc_hot_next[2][2];
  logic inc_init_next[2][2];

  assign f5_candidate[0] = inc_choice_i;
  assign f5_candidate[1] = choice_q;

  always_comb begin
    for (int unsigned f = 0; f < 2; f++) begin
      logic valid;
      logic [CountW-1:0] count;
      logic [Combos-1:0] target_valid;
      valid = 1'b0;
      count = '0;
      for (int unsigned i = 0; i < NumRegions; i++) begin
        valid |= valid_q[i] && (f5_candidate[f].index == IndexW'(i));
        count |= count_q[i] & {CountW{f5_candidate[f].index == IndexW'(i)}};
      end
      for (int unsigned c = 0; c < Combos; c++) begin
        // Only the valid bit matters for the target
        // verilator lint_off UNUSEDSIGNAL
        next_reg_t next;
        // verilator lint_on UNUSEDSIGNAL
        next = next_reg(
          valid,
          count,
          f5_candidate[f].index == special[0],
          f5_candidate[f].index == special[1],
          f5_candidate[f].index == special[2],
          3'(c)
        );
        target_valid[c] = next.valid;
      end
      for (int unsigned inc = 0; inc < 2; inc++) begin
        logic held;
        logic use_free;
        held = target_valid[{inc[0], dec_combo}];
        use_free = held && (f5_candidate[f].kind == dhn_pkg::RegFree) && free_any[inc];
        inc_index_next[f][inc] = use_free ? free_index[inc] : f5_candidate[f].index;
        inc_hot_next[f][inc] = use_free ? free_hot[inc] : decode(f5_candidate[f].index);
        inc_init_next[f][inc] = use_free || !held;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choice_q    <= '{kind: dhn_pkg::RegNone, index: '0};
      inc_index_q <= '0;
      inc_hot_q   <= TreeSize'(1);
      inc_init_q  <= 1'b1;
    end else begin
      choice_q    <= choice_next[inc_valid_i];
      inc_index_q <= inc_index_next[choose_advance_i][inc_valid_i];
      inc_hot_q   <= inc_hot_next[choose_advance_i][inc_valid_i];
      inc_init_q  <= inc_init_next[choose_advance_i][inc_valid_i];
    end
  end

  assign choice_o = choice_q;
  assign inc_index_o = inc_index_q;

  // Commit. Every result is formed before the late valid bits select it.
  for (genvar i = 0; i < NumRegions; i++) begin : g_commit
    logic inc_hit;
    logic [1:0] dec_count;
    logic [CountW-1:0] count_less_one;
    logic [CountW-1:0] count_less_two;
    logic [CountW-1:0] count_more_one;
    logic [CountW-1:0] count_kept;
    logic [CountW-1:0] count_raised;
    logic [CountW-1:0] count_d;
    logic kept_nonzero;
    logic valid_d;

    assign inc_hit = inc_valid_i && inc_hot_q[i];
    assign dec_count = 2'(dec_valid_i[0] && (dec_index_i[0] == IndexW'(i)))
        + 2'(dec_valid_i[1] && (dec_index_i[1] == IndexW'(i)));

    assign count_less_one = count_q[i] - CountW'(1);
    assign count_less_two = count_q[i] - CountW'(2);
    assign count_more_one = count_q[i] + CountW'(1);
    assign count_kept = (dec_count == 2'd0) ? count_q[i] :
        (dec_count == 2'd1) ? count_less_one : count_less_two;
    assign count_raised = (dec_count == 2'd0) ? count_more_one :
        (dec_count == 2'd1) ? count_q[i] : count_less_one;
    assign kept_nonzero = (dec_count == 2'd0) ? (count_q[i] != '0) :
        (dec_count == 2'd1) ? (count_q[i] != CountW'(1)) : (count_q[i] != CountW'(2));
    assign count_d = inc_hit ? count_raised : count_kept;
    assign valid_d = inc_hit || (valid_q[i] && kept_nonzero);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i] <= 1'b0;
        count_q[i] <= '0;
        base_q[i]  <= '0;
        mask_q[i]  <= '0;
      end else begin
        if (inc_hit || (dec_count != '0)) begin
          valid_q[i] <= valid_d;
          count_q[i] <= count_d;
        end
        if (inc_hit) begin
          base_q[i] <= raised_base;
          mask_q[i] <= raised_mask;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Ports
  a_inc_index_range: assert property (inc_valid_i |-> int'(inc_index_o) < NumRegions);
  a_inc_choice_made: assert property (inc_valid_i |-> inc_choice_i.kind != dhn_pkg::RegNone);
  for (genvar d = 0; d < DecPorts; d++) begin : g_dec_range
    a_dec_index_range: assert property (dec_valid_i[d] |-> int'(dec_index_i[d]) < NumRegions);
  end

  // Registers, against their own previous cycle
  for (genvar i = 0; i < NumRegions; i++) begin : g_reg_checks
    logic held_q;
    logic took_inc_q;
    logic [LineW-1:0] inc_line_q;
    logic [LineW-1:0] base_seen_q;
    logic [LineW-1:0] mask_seen_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q <= 1'b0;
        took_inc_q <= 1'b0;
        inc_line_q <= '0;
        base_seen_q <= '0;
        mask_seen_q <= '0;
      end else begin
        held_q <= valid_q[i];
        took_inc_q <= g_commit[i].inc_hit;
        inc_line_q <= inc_line_i;
        base_seen_q <= base_q[i];
        mask_seen_q <= mask_q[i];
      end
    end

    a_inc_not_full: assert property (g_commit[i].inc_hit |-> count_q[i] != MaxCount);
    a_inc_covers: assert property (took_inc_q |->
        valid_q[i] && ((inc_line_q ^ base_q[i]) & mask_q[i]) == '0);
    a_count_matches_valid: assert property (valid_q[i] == (count_q[i] != '0));
    a_no_dec_below_zero: assert property (CountW'(g_commit[i].dec_count) <= count_q[i]);
    a_base_kept: assert property (valid_q[i] && held_q |->
        base_q[i] == base_seen_q && (mask_q[i] & ~mask_seen_q) == '0);
  end

  // Choices
  a_choice_exists: assert property (f4_valid_q |-> choice_o.kind != dhn_pkg::RegNone);
  a_choice_range: assert property (f4_valid_q |-> int'(choice_o.index) < NumRegions);
  for (genvar inc = 0; inc < 2; inc++) begin : g_wins
    a_covering_onehot: assert property ($onehot0(covering_wins[inc][0])
        && $onehot0(covering_wins[inc][1]));
    a_free_onehot: assert property ($onehot0(free_wins[inc]));
    a_free_hot: assert property (free_hot[inc] == (free_any[inc] ? decode(free_index[inc]) : '0));
  end
  a_inc_hot: assert property (inc_hot_q == decode(inc_index_q));

  // The registered choice and increment index against the same rules applied
  // to the registers of their own cycle
  dhn_pkg::region_choice_t f5_choice_q;
  dhn_pkg::region_choice_t direct_choice;
  logic [IndexW-1:0] direct_index;
  logic direct_init;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f5_choice_q <= '{kind: dhn_pkg::RegNone, index: '0};
    end else begin
      f5_choice_q <= choose_advance_i ? choice_q : inc_choice_i;
    end
  end

  always_comb begin
    logic [TreeSize-1:0] covering;
    logic [TreeSize-1:0] free;
    logic target_now;
    covering = '0;
    free = '0;
    for (int unsigned i = 0; i < NumRegions; i++) begin
      covering[i] = valid_q[i] && (count_q[i] < CoverLimit)
          && (((f4_line_q ^ base_q[i]) & mask_q[i]) == '0);
      free[i] = !valid_q[i];
    end
    direct_choice = '{kind: dhn_pkg::RegNone, index: '0};
    if (f4_valid_q && covering != '0) begin
      direct_choice = '{kind: dhn_pkg::RegCovered, index: encode(lowest_one(covering))};
    end else if (f4_valid_q && free != '0) begin
      direct_choice = '{kind: dhn_pkg::RegFree, index: encode(lowest_one(free))};
    end else if (f4_valid_q && !f4_widen_q.absent) begin
      direct_choice = '{kind: dhn_pkg::RegWiden, index: f4_widen_q.index};
    end
    target_now = 1'b0;
    for (int unsigned i = 0; i < NumRegions; i++) begin
      target_now |= valid_q[i] && (inc_choice_i.index == IndexW'(i));
    end
    direct_index = inc_choice_i.index;
    direct_init = !target_now;
    if (target_now && inc_choice_i.kind == dhn_pkg::RegFree && free != '0) begin
      direct_index = encode(lowest_one(free));
      direct_init = 1'b1;
    end
  end

  a_choice_direct: assert property (choice_o == direct_choice);
  a_f5_choice: assert property (inc_valid_i |-> f5_choice_q == inc_choice_i);
  a_inc_index_direct: assert property (inc_valid_i |-> inc_index_o == direct_index
      && inc_init_q == direct_init);
  a_skip_hits: assert property (skip_disable_i |=> lookup_hit_o[0] && lookup_hit_o[1]);
  for (genvar p = 0; p < LookupPorts; p++) begin : g_lookup_checks
    logic ran_q;
    logic hit_seen_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ran_q <= 1'b0;
        hit_seen_q <= 1'b1;
      end else begin
        ran_q <= 1'b1;
        hit_seen_q <= skip_disable_i || (g_lookup[p].covers != '0);
      end
    end

    a_lookup_registered: assert property (ran_q |-> lookup_hit_o[p] == hit_seen_q);
  end
  // verilog_format: on
`endif

endmodule
