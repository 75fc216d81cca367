// Region filter against a model of its rules, directed corners and random traffic
module region_checker #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter int unsigned Cycles = 20000,
    parameter bit Saturate = 1'b0
) (
    input logic clk
);

  import dhn_pkg::*;

  localparam int unsigned N = CFG.NumRegions;
  localparam int unsigned MaxCount = 65535;

  // A covering register must be below CoverLimit when the choice is made in
  // F4, and a widening candidate below WidenLimit when its operation leaves F1.
  localparam int unsigned CoverLimit = MaxCount - 1;
  localparam int unsigned WidenLimit = MaxCount - 4;

  typedef logic [LineW-1:0] line_t;

  typedef struct {
    bit valid;
    bit allocates;
    line_t line;
    int unsigned cost[N];
    bit eligible[N];
    region_choice_t choice;
    bit committed;
  } op_t;

  typedef struct {
    bit advance;
    bit issue;
    bit allocates;
    line_t line;
    bit commit_early;
    int dec_entry[2];
    line_t lookup[2];
    bit skip;
  } stim_t;

  // Device under test
  logic rst_n = 1'b0;
  logic skip_disable = 1'b0;
  line_t lookup_line[2];
  logic lookup_hit[2];
  logic choose_valid = 1'b0;
  line_t choose_line = '0;
  logic choose_advance = 1'b0;
  region_choice_t choice;
  logic inc_valid = 1'b0;
  line_t inc_line = '0;
  region_choice_t inc_choice = '0;
  logic [RegionIdxW-1:0] inc_index;
  logic dec_valid[2];
  logic [RegionIdxW-1:0] dec_index[2];

  dhn_region_filter #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .skip_disable_i  (skip_disable),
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
      .dec_valid_i     (dec_valid),
      .dec_index_i     (dec_index)
  );

  // Model registers
  bit m_valid[N];
  line_t m_base[N];
  line_t m_mask[N];
  int unsigned m_count[N];

  // Operations in F1 to F5, F1 being the stimulus of the cycle
  op_t f2, f3, f4, f5;

  // Entries counted in the filter, as the directory would hold them
  line_t pool_line[$];
  int unsigned pool_region[$];
  int unsigned pool_count[N];

  // Results
  int unsigned passed = 0;
  int unsigned failed = 0;
  bit done = 0;
  int unsigned ev_free_corrected = 0;
  int unsigned ev_target_freed = 0;
  int unsigned ev_widen = 0;
  int unsigned ev_zero_with_widen = 0;
  int unsigned ev_zero_same_register = 0;
  int unsigned ev_double_dec = 0;
  int unsigned ev_saturated = 0;
  int unsigned ev_resets = 0;
  int unsigned ev_lookup_hits = 0;
  int unsigned lookup_checks = 0;
  int tb_cycle = 0;
  int lookup_want_cycle = -1;
  bit lookup_want[2];
  line_t lookup_want_line[2];

  always @(posedge clk) tb_cycle <= tb_cycle + 1;
  int unsigned ev_lookup_misses = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL N=%0d t=%0t %s", N, $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  function automatic bit model_covers(int unsigned index, line_t line);
    return m_valid[index] && (((line ^ m_base[index]) & m_mask[index]) == '0);
  endfunction

  function automatic bit model_hit(line_t line);
    for (int unsigned i = 0; i < N; i++) begin
      if (model_covers(i, line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int first_free();
    for (int unsigned i = 0; i < N; i++) begin
      if (!m_valid[i]) return int'(i);
    end
    return -1;
  endfunction

  // Costs and eligibility as seen when the operation leaves F1
  function automatic op_t enter(line_t line, bit allocating);
    op_t op;
    op.valid = 1'b1;
    op.allocates = allocating;
    op.line = line;
    op.committed = 1'b0;
    op.choice = '{kind: RegNone, index: '0};
    for (int unsigned i = 0; i < N; i++) begin
      op.cost[i] = $countones(m_mask[i] & (m_base[i] ^ line));
      op.eligible[i] = m_valid[i] && (m_count[i] < WidenLimit);
    end
    return op;
  endfunction

  // Choice in F4 from the registers of that cycle
  function automatic region_choice_t model_choice(op_t op);
    int best;
    int free_index;
    for (int unsigned i = 0; i < N; i++) begin
      if (m_valid[i] && m_count[i] < CoverLimit && model_covers(i, op.line)) begin
        return '{kind: RegCovered, index: RegionIdxW'(i)};
      end
    end
    free_index = first_free();
    if (free_index >= 0) return '{kind: RegFree, index: RegionIdxW'(free_index)};
    best = -1;
    for (int unsigned i = 0; i < N; i++) begin
      if (op.eligible[i] && (best < 0 || op.cost[i] < op.cost[best])) best = int'(i);
    end
    if (best >= 0) return '{kind: RegWiden, index: RegionIdxW'(best)};
    return '{kind: RegNone, index: '0};
  endfunction

  function automatic op_t empty_op();
    op_t op;
    op.valid = 1'b0;
    op.allocates = 1'b0;
    op.line = '0;
    op.committed = 1'b0;
    op.choice = '0;
    for (int unsigned i = 0; i < N; i++) begin
      op.cost[i] = 0;
      op.eligible[i] = 1'b0;
    end
    return op;
  endfunction

  function automatic void model_reset();
    lookup_want_cycle = -1;
    for (int unsigned i = 0; i < N; i++) begin
      m_valid[i] = 1'b0;
      m_base[i] = '0;
      m_mask[i] = '0;
      m_count[i] = 0;
      pool_count[i] = 0;
    end
    pool_line.delete();
    pool_region.delete();
    f2 = empty_op();
    f3 = empty_op();
    f4 = empty_op();
    f5 = empty_op();
  endfunction

  function automatic void pool_remove(int unsigned entry);
    int unsigned last;
    last = pool_line.size() - 1;
    pool_count[pool_region[entry]]--;
    pool_line[entry]   = pool_line[last];
    pool_region[entry] = pool_region[last];
    void'(pool_line.pop_back());
    void'(pool_region.pop_back());
  endfunction

  // Register contents and the counting invariant
  task automatic compare_state(bit full_coverage);
    for (int unsigned i = 0; i < N; i++) begin
      check(u_dut.valid_q[i] == m_valid[i], $sformatf(
            "valid[%0d] %b want %b", i, u_dut.valid_q[i], m_valid[i]));
      check(u_dut.count_q[i] == 16'(m_count[i]), $sformatf(
            "count[%0d] %0d want %0d", i, u_dut.count_q[i], m_count[i]));
      if (m_valid[i]) begin
        check(u_dut.base_q[i] == m_base[i] && u_dut.mask_q[i] == m_mask[i], $sformatf(
              "register %0d base %h mask %h want %h %h",
              i,
              u_dut.base_q[i],
              u_dut.mask_q[i],
              m_base[i],
              m_mask[i]
              ));
      end
      check(int'(u_dut.count_q[i]) == int'(pool_count[i]), $sformatf(
            "count[%0d] %0d but %0d entries point to it", i, u_dut.count_q[i], pool_count[i]));
    end
    if (full_coverage) begin
      for (int unsigned e = 0; e < pool_line.size(); e++) begin
        int unsigned r;
        r = pool_region[e];
        check(u_dut.valid_q[r] && (((pool_line[e] ^ u_dut.base_q[r]) & u_dut.mask_q[r]) == '0),
              $sformatf("entry %h not covered by its register %0d", pool_line[e], r));
      end
    end
  endtask

  // One clock cycle: drive, check the combinational outputs, advance the model
  task automatic step(stim_t s);
    op_t entering;
    region_choice_t want_choice;
    bit commit;
    int unsigned want_index;
    bit want_init;
    int unsigned dec_region[2];
    bit dec_on[2];
    int unsigned dec_per_region[N];
    int free_now;
    int unsigned target;

    @(negedge clk);
    compare_state((pool_line.size() < 2048) || ($urandom_range(255) == 0));
    entering = s.issue ? enter(s.line, s.allocates) : empty_op();

    // F5 commit
    commit = f5.valid && !f5.committed && f5.allocates && (s.advance || s.commit_early);
    want_index = 0;
    want_init = 1'b0;
    if (commit) begin
      target   = int'(f5.choice.index);
      free_now = first_free();
      if (f5.choice.kind == RegFree && m_valid[target] && free_now >= 0) begin
        want_index = free_now;
        want_init  = 1'b1;
        ev_free_corrected++;
      end else if (!m_valid[target]) begin
        want_index = target;
        want_init  = 1'b1;
        if (f5.choice.kind != RegFree) ev_target_freed++;
      end else begin
        want_index = target;
      end
      if (f5.choice.kind == RegWiden) ev_widen++;
    end

    // Decrements of two distinct entries
    for (int unsigned i = 0; i < N; i++) dec_per_region[i] = 0;
    for (int d = 0; d < 2; d++) begin
      dec_on[d] = s.dec_entry[d] >= 0 && s.dec_entry[d] < int'(pool_line.size())
          && !(d == 1 && s.dec_entry[1] == s.dec_entry[0]);
      dec_region[d] = dec_on[d] ? pool_region[s.dec_entry[d]] : 0;
      if (dec_on[d]) dec_per_region[dec_region[d]]++;
    end

    // Drive
    choose_advance = s.advance;
    choose_valid = s.issue;
    choose_line = s.line;
    inc_valid = commit;
    inc_line = f5.line;
    inc_choice = f5.choice;
    for (int d = 0; d < 2; d++) begin
      dec_valid[d]   = dec_on[d];
      dec_index[d]   = RegionIdxW'(dec_region[d]);
      lookup_line[d] = s.lookup[d];
    end
    skip_disable = s.skip;
    #1;

    // Lookups answer from a register, for the line of the cycle before
    for (int p = 0; p < 2; p++) begin
      bit want_hit;
      if (lookup_want_cycle >= 0 && tb_cycle == lookup_want_cycle + 1) begin
        check(lookup_hit[p] == lookup_want[p], $sformatf(
              "lookup %0d line %h hit %b want %b", p, lookup_want_line[p], lookup_hit[p],
              lookup_want[p]));
        lookup_checks++;
      end
      want_hit = s.skip || model_hit(s.lookup[p]);
      lookup_want[p] = want_hit;
      lookup_want_line[p] = s.lookup[p];
      if (!s.skip && want_hit) ev_lookup_hits++;
      if (!s.skip && !want_hit) ev_lookup_misses++;
    end
    lookup_want_cycle = tb_cycle;
    want_choice = f4.valid ? model_choice(f4) : '{kind: RegNone, index: '0};
    if (f4.valid) begin
      check(choice == want_choice, $sformatf(
            "choice for %h is %s %0d want %s %0d",
            f4.line,
            choice.kind.name(),
            choice.index,
            want_choice.kind.name(),
            want_choice.index
            ));
    end
    if (commit) begin
      check(int'(inc_index) == int'(want_index), $sformatf(
            "increment for %h (%s %0d) went to %0d want %0d",
            f5.line,
            f5.choice.kind.name(),
            f5.choice.index,
            inc_index,
            want_index
            ));
    end

    // Corner events
    for (int unsigned i = 0; i < N; i++) begin
      if (dec_per_region[i] == 2) ev_double_dec++;
      if (dec_per_region[i] != 0 && m_count[i] == dec_per_region[i]) begin
        if (commit && f5.choice.kind == RegWiden) ev_zero_with_widen++;
        if (commit && want_index == i && m_valid[i]) ev_zero_same_register++;
      end
    end

    // Model registers
    if (commit) begin
      if (want_init) begin
        m_base[want_index] = f5.line;
        m_mask[want_index] = '1;
      end else begin
        m_mask[want_index] = m_mask[want_index] & ~(m_base[want_index] ^ f5.line);
      end
      m_valid[want_index] = 1'b1;
      m_count[want_index]++;
      if (m_count[want_index] == MaxCount) ev_saturated++;
    end
    for (int unsigned i = 0; i < N; i++) begin
      m_count[i] -= dec_per_region[i];
      if (m_count[i] == 0) m_valid[i] = 1'b0;
    end

    // Entries, removing the higher index first
    if (dec_on[0] && dec_on[1] && s.dec_entry[1] > s.dec_entry[0]) begin
      pool_remove(s.dec_entry[1]);
      pool_remove(s.dec_entry[0]);
    end else begin
      if (dec_on[0]) pool_remove(s.dec_entry[0]);
      if (dec_on[1]) pool_remove(s.dec_entry[1]);
    end
    if (commit) begin
      pool_line.push_back(f5.line);
      pool_region.push_back(int'(inc_index));
      if (int'(inc_index) < int'(N)) pool_count[int'(inc_index)]++;
    end

    // Pipeline, with the DUT's F1 snapshot taken before this cycle's commit
    if (commit) f5.committed = 1'b1;
    if (s.advance) begin
      f5 = f4;
      f5.choice = want_choice;
      f4 = f3;
      f3 = f2;
      f2 = entering;
    end
    @(posedge clk);
  endtask

  function automatic stim_t idle();
    stim_t s;
    s.advance = 1'b1;
    s.issue = 1'b0;
    s.allocates = 1'b0;
    s.line = '0;
    s.commit_early = 1'b0;
    s.dec_entry[0] = -1;
    s.dec_entry[1] = -1;
    s.lookup[0] = random_line();
    s.lookup[1] = pool_line.size() > 0 ? pool_line[$urandom_range(pool_line.size()-1)] : '0;
    s.skip = 1'b0;
    return s;
  endfunction

  // Every cycle goes through one call of step(), because Verilator copies a
  // timed task into each place that calls it.
  stim_t stim_queue[$];
  int unsigned stim_given = 0;
  int unsigned stim_done = 0;

  task automatic run(stim_t s);
    int unsigned ticket;
    ticket = stim_given++;
    stim_queue.push_back(s);
    wait (stim_done > ticket);
  endtask

  initial begin
    forever begin
      wait (stim_queue.size() > 0);
      step(stim_queue.pop_front());
      stim_done++;
    end
  end

  task automatic issue(line_t line);
    stim_t s;
    s = idle();
    s.issue = 1'b1;
    s.allocates = 1'b1;
    s.line = line;
    run(s);
  endtask

  task automatic drain();
    for (int c = 0; c < 6; c++) run(idle());
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    inc_valid = 1'b0;
    choose_advance = 1'b0;
    choose_valid = 1'b0;
    dec_valid[0] = 1'b0;
    dec_valid[1] = 1'b0;
    model_reset();
    ev_resets++;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic int find_entry(int unsigned region, int skip_entry);
    for (int unsigned e = 0; e < pool_line.size(); e++) begin
      if (pool_region[e] == region && int'(e) != skip_entry) return int'(e);
    end
    return -1;
  endfunction

  // Traffic areas: clusters of nearby lines, some areas a few bits from others
  line_t area_base[];
  int unsigned area_count;

  function automatic line_t random_line();
    return line_t'({$urandom(), $urandom()});
  endfunction

  function automatic void make_areas(int unsigned count);
    area_count = count;
    area_base  = new[count];
    for (int unsigned a = 0; a < count; a++) begin
      if (a > 0 && $urandom_range(2) == 0) begin
        area_base[a] = area_base[$urandom_range(a-1)] ^ (line_t'(1) << $urandom_range(LineW - 1)) ^
            (line_t'(1) << $urandom_range(LineW - 1));
      end else begin
        area_base[a] = random_line();
      end
    end
  endfunction

  function automatic line_t area_line();
    return area_base[$urandom_range(area_count-1)] ^ line_t'($urandom_range(15));
  endfunction

  // Directed corners
  task automatic far_fill();
    // One entry per register, on lines far apart
    for (int unsigned i = 0; i < N; i++) issue({6'(i), 33'(i * 7919 + 12345)} ^ (line_t'(i) << 20));
    drain();
  endtask

  task automatic corner_free_collision();
    apply_reset();
    for (int unsigned i = 0; i < 4; i++) issue(random_line());
    drain();
  endtask

  task automatic corner_covering_target_frees();
    stim_t s;
    line_t line;
    int unsigned freed_so_far;
    apply_reset();
    line = random_line();
    issue(line);
    drain();

    // Same line again, its only entry leaves while the choice sits in F4
    issue(line);
    run(idle());
    run(idle());
    s = idle();
    s.dec_entry[0] = find_entry(0, -1);
    run(s);
    freed_so_far = ev_target_freed;
    run(idle());
    check(ev_target_freed == freed_so_far + 1, "covering target did not free before its commit");
    drain();
  endtask

  task automatic corner_zero_with_widen();
    stim_t s;
    line_t near;
    if (N < 6) return;
    apply_reset();
    far_fill();

    // Widen register 2 while its last entry and register 5's last entry leave
    near = pool_line[find_entry(2, -1)] ^ line_t'(1);
    issue(near);
    run(idle());
    run(idle());
    run(idle());
    s = idle();
    s.dec_entry[0] = find_entry(2, -1);
    s.dec_entry[1] = find_entry(5, -1);
    run(s);
    check(m_valid[2] && m_count[2] == 1 && m_mask[2] != '1 && !m_valid[5],
          "widening beside two counts reaching zero did not happen");
    drain();

    // Two decrements to one register in one cycle, to zero and to one
    issue(pool_line[find_entry(3, -1)]);
    issue(pool_line[find_entry(4, -1)]);
    issue(pool_line[find_entry(4, -1)]);
    drain();
    s = idle();
    s.dec_entry[0] = find_entry(3, -1);
    s.dec_entry[1] = find_entry(3, s.dec_entry[0]);
    run(s);
    check(!m_valid[3], "double decrement to zero did not happen");
    s = idle();
    s.dec_entry[0] = find_entry(4, -1);
    s.dec_entry[1] = find_entry(4, s.dec_entry[0]);
    run(s);
    check(m_valid[4] && m_count[4] == 1, "double decrement to one did not happen");
    drain();
  endtask

  task automatic corner_saturation();
    line_t line;
    stim_t s;
    apply_reset();
    line = random_line();

    // Fill register 0 to the maximum with back-to-back allocations
    while (m_count[0] < MaxCount && pool_line.size() < MaxCount + 8) issue(line);
    drain();
    check(m_count[0] == MaxCount, $sformatf("register 0 stopped at %0d", m_count[0]));

    // Neighbours of the full register must widen elsewhere
    for (int unsigned i = 0; i < 3 * N; i++) issue(line ^ (line_t'(i) + line_t'(1)));
    drain();

    // Bring it back below the limits, then cover with it again
    for (int unsigned c = 0; c < 8; c++) begin
      s = idle();
      s.dec_entry[0] = find_entry(0, -1);
      s.dec_entry[1] = find_entry(0, s.dec_entry[0]);
      run(s);
      if (c >= 4) issue(line);
    end
    drain();
  endtask

  // Random traffic around a target number of entries
  task automatic random_traffic(int unsigned cycles, int unsigned target_entries);
    stim_t s;
    for (int unsigned c = 0; c < cycles; c++) begin
      s = idle();
      s.advance = $urandom_range(9) != 0;
      s.commit_early = $urandom_range(3) == 0;
      s.issue = $urandom_range(9) < 7;
      s.allocates = $urandom_range(9) != 0;
      s.line = $urandom_range(19) == 0 ? random_line() : area_line();
      for (int d = 0; d < 2; d++) begin
        int unsigned pct;
        pct = pool_line.size() > target_entries ? 60 : 25;
        if (pool_line.size() > 0 && $urandom_range(99) < pct) begin
          s.dec_entry[d] = $urandom_range(pool_line.size() - 1);
          // Favour the other decrement on the same register now and then
          if (d == 1 && s.dec_entry[0] >= 0 && $urandom_range(3) == 0) begin
            s.dec_entry[1] = find_entry(pool_region[s.dec_entry[0]], s.dec_entry[0]);
          end
        end
      end
      case ($urandom_range(
          3
      ))
        0: s.lookup[0] = random_line();
        1: s.lookup[0] = area_line();
        2: s.lookup[0] = pool_line.size() > 0 ? pool_line[$urandom_range(pool_line.size()-1)] : '0;
        default: s.lookup[0] = area_line() ^ (line_t'(1) << $urandom_range(LineW - 1));
      endcase
      s.skip = $urandom_range(49) == 0;
      if (c % 9973 == 9972) begin
        apply_reset();
        continue;
      end
      run(s);
    end
    drain();
    compare_state(1'b1);
  endtask

  initial begin
    for (int d = 0; d < 2; d++) begin
      dec_valid[d]   = 1'b0;
      dec_index[d]   = '0;
      lookup_line[d] = '0;
    end
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    corner_free_collision();
    corner_covering_target_frees();
    corner_zero_with_widen();
    if (Saturate) corner_saturation();

    // Few areas: registers stay free. Many areas: widening and frees.
    apply_reset();
    make_areas(N / 2 + 1);
    random_traffic(Cycles / 4, 3 * N);
    make_areas(3 * N);
    random_traffic(Cycles / 2, 2 * N);
    make_areas(8 * N);
    random_traffic(Cycles / 4, 6 * N);

    check(ev_free_corrected > 0, "no free choice was corrected");
    check(ev_target_freed > 0, "no target freed before its commit");
    check(ev_widen > 0, "no widening");
    check(ev_zero_with_widen > 0, "no count reached zero beside a widening");
    check(ev_zero_same_register > 0, "no count reached zero in the register taking the increment");
    check(ev_double_dec > 0, "no double decrement");
    check(!Saturate || ev_saturated > 0, "no register saturated");
    check(ev_lookup_hits > 0 && ev_lookup_misses > 0, "lookups did not both hit and miss");
    check(lookup_checks > 1000, $sformatf("only %0d lookups were checked", lookup_checks));
    $display("N=%0d: free corrected %0d, target freed %0d, widen %0d, zero+widen %0d, %s %0d", N,
             ev_free_corrected, ev_target_freed, ev_widen, ev_zero_with_widen,
             "zero in the increment's register", ev_zero_same_register);
    $display("N=%0d: double decrements %0d, saturated %0d, resets %0d, lookups hit %0d miss %0d",
             N, ev_double_dec, ev_saturated, ev_resets, ev_lookup_hits, ev_lookup_misses);
    $display("N=%0d: %0d passed, %0d failed", N, passed, failed);
    done = 1;
  end

endmodule

module tb_dhn_region_filter;

  function automatic dhn_pkg::dhn_cfg_t with_regions(int unsigned count);
    dhn_pkg::dhn_cfg_t cfg;
    cfg = dhn_pkg::DhnFullCfg;
    cfg.NumRegions = count;
    return cfg;
  endfunction

  localparam dhn_pkg::dhn_cfg_t Cfg16 = with_regions(16);
  localparam dhn_pkg::dhn_cfg_t Cfg32 = with_regions(32);

  logic clk;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  region_checker #(
      .CFG(dhn_pkg::DhnFullSmallCfg),
      .Cycles(60000),
      .Saturate(1'b1)
  ) u_n8 (
      .clk(clk)
  );
  region_checker #(
      .CFG(Cfg16),
      .Cycles(40000)
  ) u_n16 (
      .clk(clk)
  );
  region_checker #(
      .CFG(Cfg32),
      .Cycles(30000)
  ) u_n32 (
      .clk(clk)
  );
  region_checker #(
      .CFG(dhn_pkg::DhnFullCfg),
      .Cycles(30000)
  ) u_n64 (
      .clk(clk)
  );

  initial begin
    wait (u_n8.done && u_n16.done && u_n32.done && u_n64.done);
    $display("%0d passed, %0d failed", u_n8.passed + u_n16.passed + u_n32.passed + u_n64.passed,
             u_n8.failed + u_n16.failed + u_n32.failed + u_n64.failed);
    $finish;
  end

endmodule
