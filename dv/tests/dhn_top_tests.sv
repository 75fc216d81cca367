// Top-level tests of the slice, run inside dhn_tb_top
module dhn_top_tests #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg
) ();
  import dhn_pkg::*;
  import dhn_tb_pkg::*;
  import dhn_ref_pkg::*;

  localparam int unsigned NumAgents = CFG.NumAgents;
  localparam int unsigned SetW = set_w(CFG);

  // Registers
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h010;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] RegWayEnable = 12'h020;
  localparam logic [ApbAddrW-1:0] RegWayStatus = 12'h024;
  localparam logic [ApbAddrW-1:0] RegWayPower = 12'h028;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h050;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h054;
  localparam logic [ApbAddrW-1:0] RegEccLog = 12'h060;
  localparam logic [ApbAddrW-1:0] RegEccCorrCount = 12'h064;
  localparam logic [ApbAddrW-1:0] RegEccUncorrCount = 12'h068;
  localparam logic [ApbAddrW-1:0] RegEccInject = 12'h06C;
  localparam logic [ApbAddrW-1:0] RegCounterCtrl = 12'h080;
  localparam logic [ApbAddrW-1:0] RegCounters = 12'h100;

  localparam int unsigned CounterReq = 1;
  localparam int unsigned CounterNoArray = 10;
  localparam int unsigned CounterNoWide = 19;
  localparam int unsigned CounterNarrowBits = 28;
  localparam int unsigned CounterWideBits = 29;
  localparam int unsigned CounterBaselineBits = 30;

  localparam int unsigned WideWordBits = dir_payload_w(CFG) + secded_check_w(dir_payload_w(CFG));

  dhn_invariants #(
      .CFG(CFG)
  ) u_invariants (
      .clk_i (dhn_tb_top.clk),
      .rst_ni(dhn_tb_top.rst_n)
  );

  // A gate-level netlist has none of the RTL state that the invariant checks
  // read, so there each check that a test asks for is named in the log and
  // left out
  task automatic check_invariants(string when);
`ifdef DHN_TB_GATE
    $display("invariants not checked at gate level: %s", when);
`else
    u_invariants.check(when);
`endif
  endtask

  // Harness shorthands
  task automatic cycles(int unsigned count);
    repeat (count) @(posedge dhn_tb_top.clk);
  endtask

  // The harness tasks run in one process each and are called through events,
  // because Verilator compiles a task body into every place that calls it.
  event settle_request;
  event settle_done;

  initial begin
    forever begin
      @(settle_request);
      dhn_tb_top.drain(dhn_tb_top.max_cycles, 50000);
      cycles(20);
      ->settle_done;
    end
  end

  task automatic settle();
    ->settle_request;
    @(settle_done);
  endtask

  event apb_request;
  event apb_done;
  bit apb_write;
  logic [ApbAddrW-1:0] apb_addr;
  logic [ApbDataW-1:0] apb_data;

  initial begin
    forever begin
      @(apb_request);
      if (apb_write) dhn_tb_top.u_apb.write(apb_addr, apb_data);
      else dhn_tb_top.u_apb.read(apb_addr, apb_data);
      ->apb_done;
    end
  end

  task automatic apb_read(logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    apb_write = 1'b0;
    apb_addr = addr;
    ->apb_request;
    @(apb_done);
    data = apb_data;
  endtask

  task automatic apb_write_reg(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data);
    apb_write = 1'b1;
    apb_addr = addr;
    apb_data = data;
    ->apb_request;
    @(apb_done);
  endtask

  // Wait until the bits under mask read as expected
  task automatic apb_poll(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] expected, logic [ApbDataW-1:0] mask,
                          int unsigned reads);
    logic [ApbDataW-1:0] data;
    for (int unsigned attempt = 0; attempt < reads; attempt++) begin
      apb_read(addr, data);
      if ((data & mask) == (expected & mask)) return;
    end
    tb_error($sformatf("APB register %03h never read %08h under mask %08h (last %08h)", addr, expected, mask, data));
  endtask

  task automatic restart();
    dhn_tb_top.reset_system(8);
    dhn_tb_top.wait_ready();
    u_invariants.damaged_sets.delete();
  endtask

  // Hashed set of a line in this build
  function automatic int line_set(line_t line);
    return set_index(line, SetW);
  endfunction

  // Fresh lines, spread over the sets or in one chosen set
  int unsigned next_line[int];

  function automatic line_t fresh(int set = -1);
    int chosen = (set >= 0) ? set : $urandom_range(CFG.NumSets - 1, 0);
    int unsigned index = next_line.exists(chosen) ? next_line[chosen] : 0;
    next_line[chosen] = index + 1;
    return line_in_set((line_t'(1) << 30) + (line_t'(index) << SetW), chosen, SetW);
  endfunction

  // Lines of one set that share their folded partial tag, for step below 64.
  // The fold is taken over the unhashed tag, so tag bits j and j + 6 flip
  // together and the set bits are then put back to the line's own set.
  function automatic line_t alias_of(line_t line, int unsigned step);
    line_t tag_flips = line_t'((step << PartialTagW) | step) << SetW;
    return line_in_set(line ^ tag_flips, line_set(line), SetW);
  endfunction

  // Set hash masks at 4,096 sets, two example lines, and the round trip
  // through line_in_set in this build
  localparam logic [11:0] SetFlipTable[27] = '{
      12'h9E3, 12'h3C6, 12'hDAA, 12'h78D, 12'h171, 12'hB54, 12'h538, 12'hF1B, 12'h8FF,
      12'h2E2, 12'hCC6, 12'h6A9, 12'h08D, 12'hA70, 12'h454, 12'hE37, 12'h81A, 12'h1FE,
      12'hBE1, 12'h5C5, 12'hFA8, 12'h98C, 12'h36F, 12'hD53, 12'h736, 12'h11A, 12'hAFD
  };

  function automatic void check_set_hash();
    int unsigned wrong = 0;
    foreach (SetFlipTable[tag_bit]) wrong += (set_flips(12, tag_bit) != SetFlipTable[tag_bit]);
    tb_check(wrong == 0, $sformatf("%0d set hash masks differ from the table at 4,096 sets", wrong));
    tb_check(set_index(line_t'('h1000), 12) == 'h9E3 && set_flips(4, 0) == 'h9,
             "the set hash misses its worked examples");
    wrong = 0;
    for (int trial = 0; trial < 64; trial++) begin
      line_t line = {$urandom, $urandom} & ((line_t'(1) << LineW) - 1);
      int set = $urandom_range(CFG.NumSets - 1, 0);
      line_t placed = line_in_set(line, set, SetW);
      wrong += (line_set(placed) != set || (placed >> SetW) != (line >> SetW));
      wrong += (line_in_set(line, line_set(line), SetW) != line);
    end
    tb_check(wrong == 0, $sformatf("%0d lines placed through the set hash missed their set", wrong));
  endfunction

  function automatic longint row_count(string row);
    return ref_model::row_count(row);
  endfunction

  task automatic expect_row(string row, longint count_before);
    tb_check(row_count(row) > count_before, $sformatf("flow \"%s\" was not seen", row));
  endtask

  task automatic expect_crossing(string what, longint count_before);
    tb_check(ref_model::crossing_count(what) > count_before, $sformatf("crossing \"%s\" was not seen", what));
  endtask

  // Every agent gives up the lines, so the next flow starts from an empty set
  task automatic clean(line_t lines[$]);
    foreach (lines[index]) for (int agent = 0; agent < NumAgents; agent++) push_evict(agent, lines[index]);
    settle();
  endtask

  task automatic load(int agent, line_t line);
    push_load(agent, line);
    settle();
  endtask

  task automatic store(int agent, line_t line);
    push_store(agent, line, 8 * $urandom_range(7, 0), {$urandom, $urandom});
    settle();
  endtask

  task automatic fixed_mesh(int unsigned latency);
    dhn_tb_top.u_mesh.latency_min = latency;
    dhn_tb_top.u_mesh.latency_max = latency;
  endtask

  // States to start a flow from. Agents a, b, c are distinct.
  task automatic make_unique_clean(line_t line, int owner);
    load(owner, line);
  endtask

  task automatic make_owned(line_t line, int owner, int sharer);
    store(owner, line);
    load(sharer, line);
  endtask

  task automatic make_shared(line_t line, int first, int second);
    load(first, line);
    load(second, line);
    push_evict(first, line);
    settle();
    load(first, line);
  endtask

  // Rows of the agent request table, each from a fresh line
  task automatic run_row(string row, int unsigned variant);
    line_t line = fresh();
    longint count_before = row_count(row);
    int a = 0;
    int b = 1 % NumAgents;
    int c = 2 % NumAgents;
    fixed_mesh(4);
    case (variant)
      0: load(a, line);
      1: begin
        make_shared(line, a, b);
        load(c, line);
      end
      2: begin
        make_unique_clean(line, a);
        load(b, line);
      end
      3: begin
        make_owned(line, a, b);
        load(c, line);
      end
      4: begin
        make_unique_clean(line, a);
        push_load(b, line);
        cycles(2);
        push_evict(a, line);
        settle();
      end
      5: begin
        push_read_unique(a, line);
        settle();
      end
      6: begin
        make_unique_clean(line, a);
        push_read_unique(b, line);
        settle();
      end
      7: begin
        make_unique_clean(line, a);
        push_read_unique(b, line);
        cycles(2);
        push_evict(a, line);
        settle();
      end
      8: begin
        make_shared(line, a, b);
        push_read_unique(c, line);
        settle();
      end
      9: begin
        make_owned(line, a, b);
        push_read_unique(c, line);
        settle();
      end
      10: begin
        make_shared(line, a, b);
        store(a, line);
      end
      11: begin
        make_owned(line, a, b);
        store(b, line);
      end
      12: begin
        make_owned(line, a, b);
        store(a, line);
      end
      13: begin
        make_shared(line, a, b);
        push_read_unique(c, line);
        cycles(2);
        push_store(a, line, 0, 64'h5A5A);
        settle();
      end
      14: begin
        make_shared(line, a, b);
        push_store_full(c, line, {$urandom, $urandom});
        settle();
      end
      15: begin
        store(a, line);
        push_evict(a, line);
        settle();
      end
      16: begin
        store(a, line);
        push_read_unique(b, line);
        cycles(2);
        push_evict(a, line);
        settle();
      end
      17: begin
        make_shared(line, a, b);
        push_evict(a, line);
        settle();
      end
      default: begin
        make_shared(line, a, b);
        push_read_unique(c, line);
        cycles(2);
        push_evict(a, line);
        settle();
      end
    endcase
    expect_row(row, count_before);
    clean('{line});
    fixed_mesh(1);
  endtask

  typedef struct {
    string row;
    int unsigned variant;
  } row_case_t;

  localparam int unsigned NumReadRows = 10;
  localparam int unsigned NumWriteRows = 9;

  function automatic row_case_t read_row(int unsigned index);
    case (index)
      0: return '{"ReadShared I", 0};
      1: return '{"ReadShared S", 1};
      2: return '{"ReadShared U", 2};
      3: return '{"ReadShared O", 3};
      4: return '{"ReadShared U not forwarded", 4};
      5: return '{"ReadUnique I", 5};
      6: return '{"ReadUnique U", 6};
      7: return '{"ReadUnique U not forwarded", 7};
      8: return '{"ReadUnique S", 8};
      default: return '{"ReadUnique O", 9};
    endcase
  endfunction

  function automatic row_case_t write_row(int unsigned index);
    case (index)
      0: return '{"CleanUnique S", 10};
      1: return '{"CleanUnique O", 11};
      2: return '{"CleanUnique O", 12};
      3: return '{"CleanUnique as ReadUnique U", 13};
      4: return '{"MakeUnique", 14};
      5: return '{"WriteBackFull owner", 15};
      6: return '{"WriteBackFull stale", 16};
      7: return '{"Evict holder", 17};
      default: return '{"Evict not holder", 18};
    endcase
  endfunction

  task automatic test_flows(bit writes);
    int unsigned rows = writes ? NumWriteRows : NumReadRows;
    for (int unsigned index = 0; index < rows; index++) begin
      row_case_t row = writes ? write_row(index) : read_row(index);
      run_row(row.row, row.variant);
    end
  endtask

  // A clean eviction crossing an invalidating snoop and a forwarding one
  task automatic test_evict_cross();
    longint unique_before = ref_model::crossing_count("ReqEvict SnpUnique");
    longint forward_before = ref_model::crossing_count("ReqEvict SnpSharedFwd");
    run_row("Evict not holder", 18);
    run_row("ReadShared U not forwarded", 4);
    run_row("ReadUnique U not forwarded", 7);
    expect_crossing("ReqEvict SnpUnique", unique_before);
    expect_crossing("ReqEvict SnpSharedFwd", forward_before);
  endtask

  // WriteBackFull crossing each snoop an agent request can send, and a
  // back-invalidation
  task automatic test_wb_cross();
    string kinds[4] = '{"SnpSharedFwd", "SnpUniqueFwd", "SnpUnique", "SnpMakeInvalid"};
    fixed_mesh(4);
    foreach (kinds[kind]) begin
      line_t line = fresh();
      longint count_before = ref_model::crossing_count({"ReqWriteBackFull ", kinds[kind]});
      int a = 0;
      int b = 1 % NumAgents;
      int c = 2 % NumAgents;
      case (kind)
        0: begin
          store(a, line);
          push_load(b, line);
        end
        1: begin
          store(a, line);
          push_read_unique(b, line);
        end
        2: begin
          make_owned(line, a, b);
          push_read_unique(c, line);
        end
        default: begin
          store(a, line);
          push_store_full(b, line, {$urandom, $urandom});
        end
      endcase
      cycles(2);
      push_evict(a, line);
      settle();
      expect_crossing({"ReqWriteBackFull ", kinds[kind]}, count_before);
      load(c, line);
      clean('{line});
    end
    fixed_mesh(1);
  endtask

  // Back-invalidation of a line that has a request in flight. The set is
  // filled with lines of two holders and X, which one agent holds Modified,
  // so X is the victim when a fifth line arrives. The request for X and the
  // fifth line are sent a few cycles apart, over a range of offsets.
  task automatic victim_sweep(req_op_e op, string crossing);
    longint count_before = ref_model::crossing_count(crossing);
    longint waiting_before = ref_model::crossing_count("BI with a request waiting");
    int owner = 0;
    int requester = (NumAgents > 3) ? 3 : 1;
    fixed_mesh(2);
    for (int offset = -4; offset <= 8; offset++) begin
      int set = $urandom_range(CFG.NumSets - 1, 0);
      line_t victim = fresh(set);
      line_t others[$];
      restart();
      fixed_mesh(2);
      store(owner, victim);
      for (int way = 1; way < CFG.NumWays; way++) begin
        line_t line = fresh(set);
        others.push_back(line);
        load(1 % NumAgents, line);
        load(2 % NumAgents, line);
      end
      others.push_back(fresh(set));
      if (offset < 0) begin
        request_for(op, requester, owner, victim);
        cycles(-offset);
        push_load(1 % NumAgents, others[$]);
      end else begin
        push_load(1 % NumAgents, others[$]);
        cycles(offset);
        request_for(op, requester, owner, victim);
      end
      settle();
      load(2 % NumAgents, victim);
      clean(others);
      clean('{victim});
      check_invariants($sformatf("after the victim sweep at offset %0d", offset));
    end
    fixed_mesh(1);
    expect_crossing(crossing, count_before);
    expect_crossing("BI with a request waiting", waiting_before);
  endtask

  task automatic request_for(req_op_e op, int requester, int owner, line_t line);
    case (op)
      ReqReadShared: push_load(requester, line);
      ReqWriteBackFull: push_evict(owner, line);
      ReqIoRead: victim_io_read(requester, line);
      default: victim_atomic(requester, line);
    endcase
  endtask

  // A count reaches zero in the cycle of a widening allocation. Every
  // register holds one line. A new line V fills the set of Z, the only line
  // of its register, so Z is back-invalidated, and its count reaches zero
  // when the BI completes. Agent 0 holds Z and keeps its snoops back, so the
  // BI completes a fixed time after we let them go. W is sent a swept number
  // of cycles before or after that moment, so its widening commit meets the
  // BI's decrement over the sweep. In the first pass W is one bit away from Z
  // and widens Z's own register, which then does not free. In the second W
  // is one bit away from a filler line and widens that line's register while
  // Z's register frees. Both are counted at the region filter's commit port.
  //
  // Z, V and the mates of their set differ in a few low tag bits, and D and
  // W are one set bit away from V and from Z or a filler. The set hash adds
  // set bits to each tag difference, so the other distances depend on the
  // build and a widening can have more than one cheapest register.
  function automatic longint widen_hits(int variant);
    return (variant == 0) ? u_invariants.zero_and_widen_same : u_invariants.free_and_widen;
  endfunction

  function automatic line_t widen_line(int round, int unsigned tag, int set);
    return line_in_set((line_t'(1) << 29) + (line_t'(round) << (SetW + 6)) + (line_t'(tag) << SetW), set % CFG.NumSets,
                       SetW);
  endfunction

  localparam int unsigned MateTags[3] = '{'b000011, 'b000101, 'b000110};

  int widen_round = 0;

  task automatic region_widen_case(int variant, int offset);
    int set = $urandom_range(CFG.NumSets / 2 - 1, 0) * 2;
    int round = ++widen_round;
    line_t z = widen_line(round, 'b000000, set);
    line_t v = widen_line(round, 'b011000, set);
    line_t d = v ^ line_t'(1);
    line_t mates[$];
    line_t fillers[$];
    line_t w;
    int unsigned release_at = (offset < 0) ? -offset : 0;
    int unsigned send_at = (offset < 0) ? 0 : offset;
    int unsigned waited = 0;
    longint bi_before = ref_model::bi_checked;
    restart();
    fixed_mesh(2);
    load(0, z);
    for (int way = 1; way < CFG.NumWays && way <= 3; way++) begin
      mates.push_back(widen_line(round, MateTags[way-1], set));
      load(1 % NumAgents, mates[$]);
      load(2 % NumAgents, mates[$]);
    end
    load(3 % NumAgents, d);
    for (int index = CFG.NumWays + 1; index < CFG.NumRegions; index++) begin
      fillers.push_back(widen_line(round, 'b110000 | (index - CFG.NumWays - 1), set + 3 + 2 * (index - CFG.NumWays - 1)));
      load(index % NumAgents, fillers[$]);
    end
    w = (variant == 0 || fillers.size() == 0) ? z ^ line_t'(1) : fillers[0] ^ line_t'(1);
    check_invariants("with every region register in use");

    // V makes Z the victim, and the BI's snoop waits at agent 0
    hold_snoops[0] = 1'b1;
    push_load(1 % NumAgents, v);
    while (!(dhn_tb_top.snp_valid && dhn_tb_top.snp_flit.tgt == 0 && dhn_tb_top.snp_flit.home_txn >= 64)
           && waited++ < 2000) begin
      cycles(1);
    end
    tb_check(waited < 2000, $sformatf("no BI snoop reached agent 0 for line %0h", z));
    cycles(30);

    for (int unsigned tick = 0;; tick++) begin
      if (tick == release_at) hold_snoops[0] = 1'b0;
      if (tick == send_at) push_load(2 % NumAgents, w);
      if (tick >= release_at && tick >= send_at) break;
      cycles(1);
    end
    settle();
    ref_model::close_finished_bi();
    tb_check(ref_model::bi_checked > bi_before, $sformatf("line %0h was not back-invalidated", z));
    check_invariants($sformatf("after a BI completion beside a widening at offset %0d", offset));
    clean('{z, v, d, w});
    clean(mates);
    clean(fillers);
  endtask

  task automatic test_region_widen();
    int unsigned lead = arg_int("widen_lead", 20);
    int unsigned lag = arg_int("widen_lag", 12);
    for (int variant = 0; variant < 2; variant++) begin
      longint hits_before = widen_hits(variant);
      for (int offset = -int'(lead); offset <= int'(lag); offset++) begin
        longint hits = widen_hits(variant);
        region_widen_case(variant, offset);
        if (widen_hits(variant) != hits) begin
          $display("cover: a count reached zero beside a widening of %s register, W sent %0d cycles from the release",
                   (variant == 0) ? "the same" : "another", offset);
        end
      end
      fixed_mesh(1);
      tb_check(widen_hits(variant) > hits_before,
               $sformatf("no count reached zero in the cycle of a widening of %s register",
                         (variant == 0) ? "the same" : "another"));
    end
  endtask

  // Random mixes of every request type with backpressure on every channel
  task automatic test_random();
    int unsigned rounds = arg_int("rounds", 2);
    longint bi_before = ref_model::bi_checked;
    for (int round = 0; round < rounds; round++) begin
      dhn_tb_top.start_traffic(arg_int("ops", 400), line_t'(1) << 28, arg_int("lines", 4 * CFG.NumSets * CFG.NumWays),
                               1'b0);
      settle();
      check_invariants($sformatf("after random round %0d", round));
    end
    tb_check(ref_model::bi_checked > bi_before, "random traffic caused no back-invalidation");
    tb_check(ref_model::retries_seen != 0, "random traffic caused no RetryAck");
  endtask

  // Reset in mid-traffic, then the first access each port allows
  task automatic test_reset();
    int unsigned resets = arg_int("resets", 3);
    for (int round = 0; round < resets; round++) begin
      longint ops_before = stats_total(NumAgents).ops_done;
      logic [ApbDataW-1:0] data;
      dhn_tb_top.start_traffic(arg_int("ops", 200), line_t'(1) << 28, 8 * CFG.NumSets, 1'b0);
      cycles($urandom_range(3000, 300));
      tb_check(stats_total(NumAgents).ops_done != ops_before, "no traffic before the reset");
      dhn_tb_top.reset_system($urandom_range(12, 4));
      dhn_tb_top.start_traffic(arg_int("ops", 200), line_t'(1) << 28, 8 * CFG.NumSets, 1'b0);

      // Setup phase in cycle 1, so the access completes in cycle 3
      apb_read(RegId, data);
      tb_check(dhn_tb_top.u_apb.last_wait_states == 1 && data == 32'h4448_4E00,
               $sformatf("ID read from cycle 1 after reset: %08h after %0d wait states", data,
                         dhn_tb_top.u_apb.last_wait_states));
      apb_read(RegStatus, data);
      tb_check(dhn_tb_top.u_apb.last_wait_states == 1,
               $sformatf("second APB access after reset took %0d wait states",
                         dhn_tb_top.u_apb.last_wait_states));
      dhn_tb_top.wait_ready();
      cycles(4);
      tb_check(dhn_tb_top.first_req_flit == dhn_tb_top.first_req_credit + 1,
               $sformatf("first REQ flit in cycle %0d, first REQ credit in cycle %0d", dhn_tb_top.first_req_flit,
                         dhn_tb_top.first_req_credit));
      settle();
      check_invariants($sformatf("after reset %0d", round));
    end
  endtask

  // Uncorrectable error in a wide way: broadcast, exact rewrite and the log
  task automatic test_ecc_double();
    line_t line = fresh();
    line_t other = alias_of(line, 1);
    logic [ApbDataW-1:0] data;
    longint broadcasts = ref_model::broadcasts;
    apb_write_reg(RegIrqEnable, 32'h2);
    apb_write_reg(RegEccInject, 32'h7);
    load(0, line);
    apb_poll(RegEccInject, 32'h0, 32'h1, 2000);
    u_invariants.damaged_sets[line_set(line)] = 1'b1;
    load(1 % NumAgents, line);
    tb_check(ref_model::broadcasts > broadcasts, "a request on the damaged entry was not broadcast");
    tb_check(dhn_tb_top.irq === 1'b1, "irq_o is low after an uncorrectable error");
    apb_read(RegEccLog, data);
    tb_check(data[0] && data[1] && data[2] && data[31:16] == 16'(line_set(line)),
             $sformatf("ECC_LOG %08h after an uncorrectable wide error in set %0d", data, line_set(line)));
    apb_read(RegEccUncorrCount, data);
    tb_check(data != 0, "ECC_UNCORR_COUNT is zero after an uncorrectable error");
    apb_read(RegIrqStatus, data);
    tb_check(data[1], $sformatf("IRQ_STATUS %08h without ECC_UNCORR", data));

    // The rewritten exact entry serves the line. A line of the same set and
    // partial tag reaches the damaged way only as a region hit.
    broadcasts = ref_model::broadcasts;
    store(2 % NumAgents, line);
    load(0, line);
    tb_check(ref_model::broadcasts == broadcasts, "the rewritten entry did not serve its line");
    apb_write_reg(RegCtrl, 32'h2);
    load(0, other);
    apb_write_reg(RegCtrl, 32'h0);
    tb_check(ref_model::broadcasts > broadcasts, "a line sharing the damaged partial tag was not broadcast");
    apb_write_reg(RegIrqStatus, 32'h7);
    apb_write_reg(RegEccLog, 32'h1);
    dhn_tb_top.start_traffic(100, line_t'(1) << 28, 4 * CFG.NumSets, 1'b0);
    settle();
    check_invariants("after an uncorrectable error");
  endtask

  // Single-bit errors in both arrays under traffic: every request completes,
  // nothing is counted twice and nothing is treated as uncorrectable
  task automatic test_ecc_single();
    int unsigned injections = arg_int("injections", 8);
    logic [ApbDataW-1:0] count;
    logic [ApbDataW-1:0] uncorrectable;
    dhn_tb_top.start_traffic(arg_int("ops", 400), line_t'(1) << 28, 4 * CFG.NumSets, 1'b0);
    for (int unsigned index = 0; index < injections; index++) begin
      cycles(300);
      apb_write_reg(RegEccInject, (index % 2 == 0) ? 32'h3 : 32'h1);
      apb_poll(RegEccInject, 32'h0, 32'h1, 2000);
    end
    settle();
    apb_read(RegEccCorrCount, count);
    apb_read(RegEccUncorrCount, uncorrectable);
    $display("ecc: %0d single-bit injections, ECC_CORR_COUNT %0d, ECC_UNCORR_COUNT %0d", injections, count,
             uncorrectable);
    tb_check(count != 0 && count <= injections, $sformatf("%0d correctable errors counted for %0d injections", count,
                                                          injections));
    tb_check(uncorrectable == 0, $sformatf("%0d uncorrectable errors after single-bit injections", uncorrectable));
    tb_check(ref_model::broadcasts == 0, "a single-bit error caused a broadcast");

    // Corrected words were written back, so the same traffic adds at most
    // the errors that were not read yet
    dhn_tb_top.start_traffic(arg_int("ops", 400), line_t'(1) << 28, 4 * CFG.NumSets, 1'b0);
    settle();
    apb_read(RegEccCorrCount, count);
    tb_check(count <= injections, $sformatf("%0d correctable errors counted for %0d injections", count, injections));
    check_invariants("after single-bit errors");
  endtask

  // Drain a way under traffic, let it power off, enable it again with its
  // power-good late, then make the narrow word of a set be rebuilt
  task automatic test_drain();
    logic [ApbDataW-1:0] data;
    logic [ApbDataW-1:0] all_ways = (32'h1 << CFG.NumWays) - 1;
    int way = CFG.NumWays - 1;
    longint bi_before = ref_model::bi_checked;
    dhn_tb_top.power_delay = 60;
    dhn_tb_top.start_traffic(arg_int("ops", 400), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    cycles(1500);
    apb_write_reg(RegWayEnable, all_ways & ~(32'h1 << way));
    apb_poll(RegWayPower, 32'h1 << way, 32'h1 << way, 5000);
    apb_read(RegWayStatus, data);
    tb_check(data[way] == 1'b0 && data[16+way] == 1'b0, $sformatf("WAY_STATUS %08h after way %0d powered off", data,
                                                                  way));
    tb_check(ref_model::bi_checked > bi_before, "the drain back-invalidated nothing");
    apb_write_reg(RegWayEnable, all_ways);
    apb_poll(RegWayStatus, all_ways, all_ways, 5000);
    apb_poll(RegStatus, 32'h0, 32'h8, 5000);
    apb_write_reg(RegEccInject, 32'h5);
    settle();
    apb_read(RegEccUncorrCount, data);
    $display("drain: way %0d off and on again, %0d uncorrectable errors seen after a narrow double injection", way,
             data);
    check_invariants("after a drain, a power cycle and a narrow rebuild");
    dhn_tb_top.power_delay = 20;
    drain_hashed_set(way);
  endtask

  // A full set whose lines differ in their index bits, so only the set hash
  // puts them together. The traffic before leaves entries in the set, and a
  // load into a full set takes a victim that may be one of our lines, so we
  // flush first. The loads then take no victim, one of our lines sits in the
  // drained way, and the drain must take that entry alone.
  task automatic drain_hashed_set(int way);
    logic [ApbDataW-1:0] all_ways = (32'h1 << CFG.NumWays) - 1;
    int set = $urandom_range(CFG.NumSets - 1, 0);
    line_t lines[$];
    bit held[line_t];
    int unsigned set_entries = 0;
    int unsigned left;
    int unsigned valid_ways = 0;
    int unsigned lost = 0;
    longint unsigned bi_before;
    longint unsigned bi_loaded;
    longint unsigned bi_drained;

    // Empty directory
    void'(model_entries(held));
    foreach (held[line]) set_entries += (line_set(line) == set);
    run_flush($sformatf("flush before the drain of hashed set %0d", set));
    settle();
    left = model_entries(held);
    tb_check(left == 0, $sformatf("%0d entries left after the flush before the drain", left));
    $display("drain: set %0d held %0d entries before the flush", set, set_entries);

    // Fill the set
    counter_read(CounterBiEntries, bi_before);
    for (int index = 0; index < CFG.NumWays; index++) begin
      lines.push_back(fresh(set));
      load(index % NumAgents, lines[$]);
    end
    tb_check(plain_sets(lines) > 1, $sformatf("the lines of set %0d share their index bits", set));
    for (int index = 0; index < CFG.NumWays; index++) valid_ways += u_invariants.narrow_valid(set, index);
    tb_check(valid_ways == CFG.NumWays, $sformatf("%0d of %0d ways of set %0d valid before its drain", valid_ways,
                                                 CFG.NumWays, set));
    counter_read(CounterBiEntries, bi_loaded);
    tb_check(bi_loaded == bi_before && lines_held(lines) == CFG.NumWays,
             $sformatf("filling empty set %0d took %0d victims, %0d of its lines held", set, bi_loaded - bi_before,
                       lines_held(lines)));

    // Drain one way
    apb_write_reg(RegWayEnable, all_ways & ~(32'h1 << way));
    apb_poll(RegWayPower, 32'h1 << way, 32'h1 << way, 5000);
    settle();
    counter_read(CounterBiEntries, bi_drained);
    foreach (lines[index]) lost += !holders.exists(lines[index]);
    tb_check(lost == 1 && bi_drained == bi_loaded + 1 && !u_invariants.narrow_valid(set, way),
             $sformatf("the drain of way %0d took %0d lines of hashed set %0d in %0d BI entries", way, lost, set,
                       bi_drained - bi_loaded));
    check_occupancy($sformatf("after a drain of hashed set %0d", set));
    apb_write_reg(RegWayEnable, all_ways);
    apb_poll(RegWayStatus, all_ways, all_ways, 5000);
    u_invariants.check($sformatf("after a drain of hashed set %0d", set));
    clean(lines);
  endtask

  // Pointer: a fifth sharer turns the entry coarse, and CleanUnique on a
  // coarse entry is served as ReadUnique unless the requester is the owner
  task automatic test_ptr_coarse();
    line_t line = fresh();
    longint count_before = row_count("CleanUnique as ReadUnique S");
    longint overshoot = ref_model::inaccurate_snoops;
    if (!CFG.PointerDir || NumAgents < 8) begin
      tb_error("the coarse test needs the Pointer build");
      return;
    end
    make_shared(line, 0, 1);
    for (int agent = 2; agent < 7; agent++) load(agent, line);
    push_evict(4, line);
    settle();
    store(5, line);
    expect_row("CleanUnique as ReadUnique S", count_before);
    for (int agent = 0; agent < 8; agent++) load(agent, line);
    push_read_unique(9, line);
    settle();
    tb_check(ref_model::inaccurate_snoops > overshoot, "the coarse entry caused no overshoot");
    clean('{line});
  endtask

  // Accept to ARVALID on an idle slice, per request
  longint req_cycle[line_t];
  longint ar_cycle[line_t];
  bit latency_watch;
  logic clk;

  assign clk = dhn_tb_top.clk;

  always @(posedge clk) begin
    if (latency_watch && dhn_tb_top.rst_n && dhn_tb_top.req_valid) begin
      req_cycle[addr_line(dhn_tb_top.req_flit.addr)] = dhn_tb_top.edge_count;
    end
    if (latency_watch && dhn_tb_top.rst_n && dhn_tb_top.mem_req.ar_valid
        && req_cycle.exists(addr_line(dhn_tb_top.mem_req.ar.addr))
        && !ar_cycle.exists(addr_line(dhn_tb_top.mem_req.ar.addr))) begin
      ar_cycle[addr_line(dhn_tb_top.mem_req.ar.addr)] = dhn_tb_top.edge_count;
    end
  end

  task automatic measure_latency(string what, line_t line, int unsigned limit, req_op_e op, int agent);
    settle();
    cycles(50);
    latency_watch = 1'b1;
    req_cycle.delete(line);
    ar_cycle.delete(line);
    case (op)
      ReqReadUnique: push_read_unique(agent, line);
      ReqReadShared: push_load(agent, line);
      default: push_atomic(agent, line, 0, op, 64'd1);
    endcase
    settle();
    latency_watch = 1'b0;
    if (!req_cycle.exists(line) || !ar_cycle.exists(line)) begin
      tb_error($sformatf("%s: no REQ flit or no AR seen for line %0h", what, line));
    end else begin
      longint latency = ar_cycle[line] - req_cycle[line];
      $display("accept to ARVALID, %s: %0d cycles (limit %0d)", what, latency, limit);
      tb_check(latency <= limit, $sformatf("%s: accept to ARVALID %0d cycles, limit %0d", what, latency, limit));
    end
  endtask

  task automatic test_latency();
    line_t shared = fresh();
    dhn_tb_top.stall_pct = 0;
    dhn_tb_top.u_mem.fixed_latency = 100;
    fixed_mesh(1);
    measure_latency("region miss, ReadShared", fresh(), 6, ReqReadShared, 0);
    measure_latency("region miss, ReadUnique", fresh(), 6, ReqReadUnique, 1);
    make_shared(shared, 1, 2);
    measure_latency("lookup without snoop, ReadShared on S", shared, 9, ReqReadShared, 3);
    apb_write_reg(RegCtrl, 32'h2);
    measure_latency("lookup without snoop, ReadShared on I", fresh(), 9, ReqReadShared, 0);
    measure_latency("lookup without snoop, ReadUnique on I", fresh(), 9, ReqReadUnique, 1);
    expect_no_read("lookup without snoop, MakeUnique on I", fresh(), 2 % NumAgents);
    apb_write_reg(RegCtrl, 32'h0);
    expect_no_read("region miss, MakeUnique", fresh(), 3 % NumAgents);
  endtask

  // Tag reads avoided, from the event counters
  task automatic counter_read(int unsigned index, output longint unsigned value);
    logic [ApbDataW-1:0] low;
    logic [ApbDataW-1:0] high;
    apb_read(RegCounters + ApbAddrW'(8 * index), low);
    apb_read(RegCounters + ApbAddrW'(8 * index + 4), high);
    value = {high, low};
  endtask

  // Region results of allocations, seen at the POC's registered lookup. An
  // entry asleep at allocation looks the registers up again when it wakes,
  // and that lookup is not seen here, so it counts as no miss.
  bit count_lookups;
  longint region_lookups;
  longint region_misses;

`ifndef DHN_TB_GATE
  always @(posedge dhn_tb_top.clk) begin
    if (count_lookups && dhn_tb_top.rst_n && dhn_tb_top.u_dut.u_poc.region_late_valid_q) begin
      region_lookups++;
      if (!dhn_tb_top.u_dut.u_poc.region_late_hit) region_misses++;
    end
  end
`endif

  // Tag reads are counted per request. A first lookup that reads any wide way
  // is one tag-array read, and the bit figure is printed beside it only.
  task automatic report_filtering(string workload, longint served[NumReqClasses]);
    longint unsigned narrow_bits;
    longint unsigned wide_bits;
    longint unsigned baseline_bits;
    longint unsigned requests;
    longint unsigned total = 0;
    longint unsigned total_no_array = 0;
    longint unsigned total_no_wide = 0;
    longint unsigned no_array;
    longint unsigned no_wide;
    longint coherent = 0;
    real bits_avoided;
    real no_wide_share;
    real no_array_share;
    count_lookups = 1'b0;
    apb_write_reg(RegCounterCtrl, 32'h1);
    counter_read(CounterNarrowBits, narrow_bits);
    counter_read(CounterWideBits, wide_bits);
    counter_read(CounterBaselineBits, baseline_bits);

    // Per class
    for (int class_index = 0; class_index < NumReqClasses; class_index++) begin
      longint expected = ref_model::class_served[class_index] - served[class_index];
      coherent += expected;
      counter_read(CounterReq + class_index, requests);
      total += requests;
      tb_check(requests == longint'(expected), $sformatf("%s: REQ_%0d counts %0d, %0d requests were served", workload,
                                                           class_index, requests, expected));
      if (requests == 0) continue;
      counter_read(CounterNoArray + class_index, no_array);
      counter_read(CounterNoWide + class_index, no_wide);
      total_no_array += no_array;
      total_no_wide += no_wide;
      tb_check(no_array <= no_wide && no_wide <= requests, $sformatf("%s: class %0d NO_ARRAY %0d NO_WIDE %0d REQ %0d",
                                                                     workload, class_index, no_array, no_wide,
                                                                     requests));
      $display("  %s class %0d: REQ %0d, NO_WIDE %0d, NO_ARRAY %0d, no wide way %0.1f%%, neither array %0.1f%%",
               workload, class_index, requests, no_wide, no_array, 100.0 * real'(no_wide) / real'(requests),
               100.0 * real'(no_array) / real'(requests));
    end

    // Whole workload
    no_wide_share = (total == 0) ? 0.0 : real'(total_no_wide) / real'(total);
    no_array_share = (total == 0) ? 0.0 : real'(total_no_array) / real'(total);
    bits_avoided = (baseline_bits == 0) ? 0.0 : 1.0 - real'(narrow_bits + wide_bits) / real'(baseline_bits);
    $display("tag reads avoided, %s, %0d region registers: no wide way %0.1f%%, neither array %0.1f%%", workload,
             CFG.NumRegions, 100.0 * no_wide_share, 100.0 * no_array_share);
    $display("  %s: REQ %0d, NO_WIDE %0d, NO_ARRAY %0d", workload, total, total_no_wide, total_no_array);
    $display("tag-array bits avoided, %s, %0d region registers: %0.1f%% (narrow %0d, wide %0d, baseline %0d bits)",
             workload, CFG.NumRegions, 100.0 * bits_avoided, narrow_bits, wide_bits, baseline_bits);
    tb_check(total != 0 && baseline_bits == total * CFG.NumWays * WideWordBits,
             $sformatf("%s: BASELINE_BITS %0d for %0d requests", workload, baseline_bits, total));
    $display("region lookup missed, %s, %0d region registers: %0.1f%% of %0d coherent requests (%0d misses in %0d allocation lookups)",
             workload, CFG.NumRegions, (coherent == 0) ? 0.0 : 100.0 * real'(region_misses) / real'(coherent), coherent,
             region_misses, region_lookups);
    tb_check(region_lookups <= coherent, $sformatf("%s: %0d allocation lookups for %0d coherent requests", workload,
                                                   region_lookups, coherent));
    apb_write_reg(RegCounterCtrl, 32'h0);

    if (workload.substr(0, 16) == "private streaming" && CFG.NumRegions == 64) begin
      tb_check(no_wide_share >= 0.70, $sformatf("%s: %0.1f%% of requests read no wide way, target 70%%", workload,
                                                100.0 * no_wide_share));
    end
  endtask

  task automatic start_workload(output longint served[NumReqClasses]);
    restart();
    apb_write_reg(RegCounterCtrl, 32'h2);
    foreach (served[index]) served[index] = ref_model::class_served[index];
    region_lookups = 0;
    region_misses = 0;
    count_lookups = 1'b1;
  endtask

  // Private streaming: each agent reads its own 4 MiB buffer once, placed
  // after the previous agent's, 512 MiB apart, or as 4 KiB pages at random.
  // A buffer is 8,192 lines of this slice and a page is 8. Pointer agents are
  // single cores, so only the first agent of each cluster of four streams.
  task automatic push_stream(string placement, int unsigned lines);
    bit used_pages[line_t];
    int unsigned stride = (NumAgents > 16) ? NumAgents / 16 : 1;
    for (int unsigned stream = 0; stream < NumAgents / stride; stream++) begin
      int agent = int'(stream * stride);
      line_t page = 0;
      for (int unsigned index = 0; index < lines; index++) begin
        line_t line;
        case (placement)
          "apart": line = (line_t'(stream) << 20) + line_t'(index);
          "pages": begin
            if (index % 8 == 0) begin
              do page = line_t'($urandom_range(32'h00FF_FFFF, 0)); while (used_pages.exists(page));
              used_pages[page] = 1'b1;
            end
            line = (page << 3) + line_t'(index % 8);
          end
          default: line = (line_t'(1) << 24) + line_t'(stream) * 8192 + line_t'(index);
        endcase
        push_load(agent, line);
      end
    end
  endtask

  task automatic test_filtering();
    longint served[NumReqClasses];
    int unsigned stream_lines = arg_int("stream_lines", 8192);
    int unsigned tile_rounds = arg_int("tile_rounds", 8);
    int unsigned table_ops = arg_int("table_ops", 2000);
    string placements[3] = '{"contiguous", "apart", "pages"};

    foreach (placements[index]) begin
      start_workload(served);
      push_stream(placements[index], stream_lines);
      settle();
      report_filtering($sformatf("private streaming, %s", placements[index]), served);
    end

    // 4 KiB tiles are 8 lines of this slice, handed from each agent to the next
    start_workload(served);
    for (int round = 0; round < tile_rounds; round++) begin
      for (int agent = 0; agent < NumAgents; agent++) begin
        for (int line = 0; line < 8; line++) push_store_full(agent, (line_t'(1) << 24) + line_t'(agent * 8 + line),
                                                            {$urandom, $urandom});
      end
      settle();
      for (int agent = 0; agent < NumAgents; agent++) begin
        for (int line = 0; line < 8; line++) push_load(agent, (line_t'(1) << 24) + line_t'(((agent + NumAgents - 1)
                                                                                             % NumAgents) * 8 + line));
      end
      settle();
    end
    report_filtering("producer-consumer", served);

    // 256 KiB table, 512 lines of this slice, read by every agent with 1% writes
    start_workload(served);
    for (int agent = 0; agent < NumAgents; agent++) begin
      traffic[agent] = '{enable: 1'b1, ops: table_ops, base: line_t'(1) << 26, lines: 512, sequential: 1'b0,
                         load_pct: 99, store_pct: 1, default: 0};
    end
    settle();
    report_filtering("read-mostly table", served);
  endtask

  // Snoop accuracy over a random mix
  task automatic test_accuracy();
    longint count_before = ref_model::inaccurate_snoops;
    longint snoops = ref_model::snoops_seen;
    dhn_tb_top.start_traffic(arg_int("ops", 1000), line_t'(1) << 28, arg_int("lines", 2048), 1'b0);
    settle();
    $display("snoop accuracy, %s: %0d of %0d snoops reached an agent that held nothing",
             CFG.PointerDir ? "Pointer" : "Full-map", ref_model::inaccurate_snoops - count_before,
             ref_model::snoops_seen - snoops);
    tb_check(ref_model::snoops_seen > snoops, "no snoop was sent");
    if (!CFG.PointerDir) tb_check(ref_model::inaccurate_snoops == count_before, "Full-map sent snoops to non-holders");
  endtask

`include "dhn_counterexamples.svh"
`include "dhn_tests_atomic_io.svh"
`include "dhn_tests_pm.svh"
`include "dhn_tests_bandwidth.svh"
`include "dhn_tests_queue.svh"
`include "dhn_tests_cover.svh"
`include "dhn_tests_handoff.svh"
`include "dhn_tests_closure.svh"
`include "dhn_tests_wb_shared.svh"
`include "dhn_tests_direct.svh"
`include "dhn_tests_spec.svh"
`include "dhn_tests_faults.svh"

  task automatic run(input string name, output bit known);
    req_op_e sweep = ReqEvict;
    known = 1'b1;
    max_errors_printed = arg_int("max_errors", 20);
    check_set_hash();
    dhn_tb_top.wait_ready();

    // Every test runs in a fork of its own, which Verilator compiles as a
    // separate function. Called plainly, all the tests are inlined into one
    // function, and a single compiler process spends most of the build on it.
    case (name)
      "flows_read": fork test_flows(1'b0); join
      "flows_write": fork test_flows(1'b1); join
      "flows_atomic": fork test_flows_atomic(); join
      "atomic_modified": fork test_atomic_modified(); join
      "flows_io": fork test_flows_io(); join
      "evict_cross": fork test_evict_cross(); join
      "wb_cross": begin
        fork test_wb_cross(); join
        sweep = ReqWriteBackFull;
      end
      "wb_cross_io": fork test_wb_cross_io(); join
      "victim_rs": sweep = ReqReadShared;
      "victim_atomic": sweep = ReqAtomicAdd;
      "victim_ioread": sweep = ReqIoRead;
      "region_widen": fork test_region_widen(); join
      "mix": fork test_random(); join
      "reset_traffic": fork test_reset(); join
      "reset_io": fork test_reset_io(); join
      "ecc_double": fork test_ecc_double(); join
      "ecc_single": fork test_ecc_single(); join
      "ptr_coarse": fork test_ptr_coarse(); join
      "flush": fork test_flush_result(); join
      "drain": fork test_drain(); join
      "accept_latency": fork test_latency(); join
      "accept_latency_atomic": fork test_latency_atomic(); join
      "tag_reads": fork test_filtering(); join
      "snoop_accuracy": fork test_accuracy(); join
      default: begin
        run_pm(name, known);
        if (!known) run_atomic_io(name, known);
        if (!known) run_bandwidth(name, known);
        if (!known) run_cover(name, known);
        if (!known) run_handoff(name, known);
        if (!known) run_closure(name, known);
        if (!known) run_wb_shared(name, known);
        if (!known) run_direct(name, known);
        if (!known) run_spec(name, known);
        if (!known) run_faults(name, known);
      end
    endcase
    if (sweep != ReqEvict) begin
      victim_sweep(sweep, (sweep == ReqWriteBackFull) ? "ReqWriteBackFull SnpUnique" : "BI with a request waiting");
    end
    if (known) settle();
  endtask

endmodule
