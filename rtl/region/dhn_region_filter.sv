// Counting region registers in front of the snoop filter.
//
// Each register holds a base, a mask and the number of directory and BI entries
// counted under it, so a line that no valid register covers is held by no agent.
// A new entry takes the lowest covering register, else a free one, else the
// register that widens least. The choice is built alongside F1 to F4 and
// committed at F5, where it is checked against the registers as they are now.
// A lookup answers a cycle after its line is presented.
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

  // F4 last tree level
  logic f4_valid_q;
  logic [LineW-1:0] f4_line_q;
  widen_cand_t f4_cand_q[TreeSize/16];

  // The winner's cost is not needed once it has won
  // verilator lint_off UNUSEDSIGNAL
  widen_cand_t widen_best;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f4_valid_q <= 1'b0;
      f4_line_q  <= '0;
      for (int unsigned g = 0; g < TreeSize / 16; g++) begin
        f4_cand_q[g] <= '{absent: 1'b1, default: '0};
      end
    end else if (choose_advance_i) begin
      f4_valid_q <= f3_valid_q;
      f4_line_q  <= f3_line_q;
      f4_cand_q  <= f3_best;
    end
  end

  assign widen_best = cheapest_of_four(f4_cand_q);

  // F4 covering and free search
  logic [TreeSize-1:0] f4_covering;
  logic [TreeSize-1:0] free_regs;
  logic [TreeSize-1:0] f4_first_covering;
  logic [TreeSize-1:0] first_free;
  logic [  IndexW-1:0] first_free_index;

  for (genvar i = 0; i < TreeSize; i++) begin : g_f4
    if (i < NumRegions) begin : g_used
      assign f4_covering[i] = valid_q[i] && (count_q[i] < CoverLimit)
          && (((f4_line_q ^ base_q[i]) & mask_q[i]) == '0);
      assign free_regs[i] = !valid_q[i];
    end else begin : g_pad
      assign f4_covering[i] = 1'b0;
      assign free_regs[i]   = 1'b0;
    end
  end

  assign f4_first_covering = lowest_one(f4_covering);
  assign first_free = lowest_one(free_regs);
  assign first_free_index = encode(first_free);

  always_comb begin
    choice_o.kind  = dhn_pkg::RegNone;
    choice_o.index = '0;
    if (f4_valid_q && (f4_covering != '0)) begin
      choice_o.kind  = dhn_pkg::RegCovered;
      choice_o.index = encode(f4_first_covering);
    end else if (f4_valid_q && (free_regs != '0)) begin
      choice_o.kind  = dhn_pkg::RegFree;
      choice_o.index = first_free_index;
    end else if (f4_valid_q && !widen_best.absent) begin
      choice_o.kind  = dhn_pkg::RegWiden;
      choice_o.index = widen_best.index;
    end
  end

  // F5 correction
  //
  // The registers already hold every commit up to the previous cycle. A
  // target that has freed since then is started afresh. A free target that
  // was taken meanwhile gives way to the lowest register free now, or is
  // widened when none is free.
  logic [IndexW-1:0] target;
  logic target_valid;
  logic [LineW-1:0] target_base;
  logic [LineW-1:0] target_mask;
  logic target_taken;
  logic use_free;
  logic inc_init;
  logic [LineW-1:0] widened_mask;

  assign target = inc_choice_i.index;

  always_comb begin
    target_valid = 1'b0;
    target_base  = '0;
    target_mask  = '0;
    for (int unsigned i = 0; i < NumRegions; i++) begin
      target_valid |= valid_q[i] && (target == IndexW'(i));
      target_base |= base_q[i] & {LineW{target == IndexW'(i)}};
      target_mask |= mask_q[i] & {LineW{target == IndexW'(i)}};
    end
  end

  assign target_taken = target_valid && (inc_choice_i.kind == dhn_pkg::RegFree);
  assign use_free = target_taken && (free_regs != '0);
  assign inc_index_o = use_free ? first_free_index : target;
  assign inc_init = use_free || !target_valid;
  assign widened_mask = target_mask & ~(target_base ^ inc_line_i);

  // Commit
  for (genvar i = 0; i < NumRegions; i++) begin : g_commit
    logic inc_hit;
    logic [1:0] dec_count;
    logic [CountW-1:0] count_kept;
    logic [CountW-1:0] count_raised;
    logic [CountW-1:0] count_d;
    logic valid_d;

    assign inc_hit = inc_valid_i && (inc_index_o == IndexW'(i));
    assign dec_count = 2'(dec_valid_i[0] && (dec_index_i[0] == IndexW'(i)))
        + 2'(dec_valid_i[1] && (dec_index_i[1] == IndexW'(i)));

    // Both results are formed before the late increment select
    assign count_kept = count_q[i] - CountW'(dec_count);
    assign count_raised = count_q[i] + CountW'(1) - CountW'(dec_count);
    assign count_d = inc_hit ? count_raised : count_kept;
    assign valid_d = inc_hit || (valid_q[i] && (count_kept != '0));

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
        if (inc_hit && inc_init) begin
          base_q[i] <= inc_line_i;
          mask_q[i] <= '1;
        end else if (inc_hit) begin
          mask_q[i] <= widened_mask;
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
  a_first_covering_onehot: assert property ($onehot0(f4_first_covering));
  a_first_free_onehot: assert property ($onehot0(first_free));
  a_choice_exists: assert property (f4_valid_q |-> choice_o.kind != dhn_pkg::RegNone);
  a_choice_range: assert property (f4_valid_q |-> int'(choice_o.index) < NumRegions);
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
