  // Meeting points of the interface specification (included in dhn_top_tests)

  // Port log of one line: REQ flits, snoops and the slice's answers
  typedef enum int {
    SpecReq,
    SpecSnoop,
    SpecComp,
    SpecWbGrant,
    SpecCompData,
    SpecAtomicData
  } spec_event_e;

  typedef struct {
    spec_event_e kind;
    longint at;
    int agent;
    int home_txn;
    int op;
    line_state_e state;
  } spec_event_t;

  bit spec_watch = 1'b0;
  line_t spec_line;
  spec_event_t spec_events[$];

  always @(posedge clk) begin
    if (spec_watch && dhn_tb_top.rst_n) begin
      if (dhn_tb_top.req_valid && addr_line(dhn_tb_top.req_flit.addr) == spec_line) begin
        spec_events.push_back('{SpecReq, cycle, int'(dhn_tb_top.req_flit.src), -1, int'(dhn_tb_top.req_flit.op), StI});
      end
      if (dhn_tb_top.snp_valid && addr_line(dhn_tb_top.snp_flit.addr) == spec_line) begin
        spec_events.push_back('{SpecSnoop, cycle, int'(dhn_tb_top.snp_flit.tgt), int'(dhn_tb_top.snp_flit.home_txn),
                                int'(dhn_tb_top.snp_flit.op), StI});
      end
      if (dhn_tb_top.rsp_out_valid && dhn_tb_top.rsp_out_flit.op inside {RspComp, RspWbGrant}) begin
        spec_events.push_back('{(dhn_tb_top.rsp_out_flit.op == RspComp) ? SpecComp : SpecWbGrant, cycle,
                                int'(dhn_tb_top.rsp_out_flit.node), int'(dhn_tb_top.rsp_out_flit.home_txn),
                                int'(dhn_tb_top.rsp_out_flit.op), line_state_e'(dhn_tb_top.rsp_out_flit.state)});
      end
      if (dhn_tb_top.dat_out_valid && !dhn_tb_top.dat_out_flit.beat
          && dhn_tb_top.dat_out_flit.op inside {DatCompData, DatAtomicData}) begin
        spec_events.push_back('{(dhn_tb_top.dat_out_flit.op == DatCompData) ? SpecCompData : SpecAtomicData, cycle,
                                int'(dhn_tb_top.dat_out_flit.node), int'(dhn_tb_top.dat_out_flit.home_txn),
                                int'(dhn_tb_top.dat_out_flit.op), line_state_e'(dhn_tb_top.dat_out_flit.state)});
      end
    end
  end

  function automatic void spec_watch_line(line_t line);
    spec_events.delete();
    spec_line = line;
    spec_watch = 1'b1;
  endfunction

  // Cycle of an agent's first REQ flit of the watched line, or -1
  function automatic longint spec_req_at(int agent, req_op_e op);
    foreach (spec_events[index]) begin
      if (spec_events[index].kind == SpecReq && spec_events[index].agent == agent && spec_events[index].op == int'(op)) begin
        return spec_events[index].at;
      end
    end
    return -1;
  endfunction

  function automatic int spec_count(spec_event_e kind, int agent, longint since);
    int count = 0;
    foreach (spec_events[index]) begin
      count += (spec_events[index].kind == kind && spec_events[index].agent == agent && spec_events[index].at > since);
    end
    return count;
  endfunction

  function automatic string spec_log();
    string text = "";
    foreach (spec_events[index]) begin
      text = {text, $sformatf(" [%0d %s a%0d t%0d op%0d %s]", spec_events[index].at, spec_events[index].kind.name(),
                              spec_events[index].agent, spec_events[index].home_txn, spec_events[index].op,
                              state_name(spec_events[index].state))};
    end
    return text;
  endfunction

  // Leaving requests keep their place. An Evict or WriteBackFull accepted
  // ahead of another agent's request of the line is served first, so the
  // later request never snoops the leaver, a WriteBackFull from the owner
  // gets WbGrant, and the later request finds the line without it. In the
  // queued form C's ReadShared keeps the line busy behind a snoop that A
  // holds, and A's request and B's then wait in line order behind it.
  typedef enum int {
    FollowReadShared,
    FollowReadUnique,
    FollowMakeUnique,
    FollowAtomic
  } follow_e;

  function automatic req_op_e follow_op(follow_e follow);
    case (follow)
      FollowReadShared: return ReqReadShared;
      FollowReadUnique: return ReqReadUnique;
      FollowMakeUnique: return ReqMakeUnique;
      default: return ReqAtomicAdd;
    endcase
  endfunction

  function automatic void push_follow(follow_e follow, int agent, line_t line);
    case (follow)
      FollowReadShared: push_load(agent, line);
      FollowReadUnique: push_read_unique(agent, line);
      FollowMakeUnique: push_store_full(agent, line, {$urandom, $urandom});
      default: push_atomic(agent, line, 8 * $urandom_range(7, 0), ReqAtomicAdd, {$urandom, $urandom});
    endcase
  endfunction

  int unsigned leaver_first_cases[string];

  task automatic leaving_case(bit dirty, follow_e follow, bit queued, int unsigned gap, bit follower_first = 1'b0);
    int a = 0;
    int b = 1;
    int c = 2;
    line_t line = fresh();
    req_op_e leave = dirty ? ReqWriteBackFull : ReqEvict;
    string when = follower_first ? $sformatf("%s then %s, gap %0d", follow.name(), leave.name(), gap)
        : $sformatf("%s then %s%s, gap %0d", leave.name(), follow.name(), queued ? " behind a held snoop" : "", gap);
    longint leave_at;
    longint follow_at;
    int waited = 0;

    fixed_mesh(2);
    if (dirty) store(a, line);
    else load(a, line);
    spec_watch_line(line);
    if (queued) begin
      hold_snoops[a] = 1'b1;
      push_load(c, line);
      while (spec_count(SpecSnoop, a, 0) == 0 && waited++ < 2000) cycles(1);
      tb_check(waited < 2000, $sformatf("%s: C's ReadShared sent no snoop to A", when));
    end
    if (follower_first) begin
      push_follow(follow, b, line);
      cycles(gap);
      push_evict(a, line);
    end else begin
      push_evict(a, line);
      cycles(gap);
      push_follow(follow, b, line);
    end
    waited = 0;
    while ((spec_req_at(a, leave) < 0 || spec_req_at(b, follow_op(follow)) < 0) && waited++ < 2000) cycles(1);
    leave_at = spec_req_at(a, leave);
    follow_at = spec_req_at(b, follow_op(follow));
    tb_check(leave_at >= 0 && follow_at >= 0, $sformatf("%s: REQ flits seen in cycles %0d and %0d", when, leave_at,
                                                        follow_at));
    if (queued) begin
      cycles(20);
      hold_snoops[a] = 1'b0;
    end
    settle();
    spec_watch = 1'b0;

    // The order at the REQ port decides, and only A first is judged here.
    // The other order is a crossing, which the reference model checks.
    if (leave_at >= 0 && follow_at > leave_at) begin
      string key = $sformatf("%s %s %0d", leave.name(), follow.name(), queued);
      int late_snoops = spec_count(SpecSnoop, a, leave_at);
      leaver_first_cases[key] = leaver_first_cases.exists(key) ? leaver_first_cases[key] + 1 : 1;
      tb_check(late_snoops == 0, $sformatf(
               "%s: A's %s was accepted in cycle %0d, B's %s in cycle %0d, yet A got %0d snoops of the line after its own request:%s",
               when, leave.name(), leave_at, follow_op(follow).name(), follow_at, late_snoops, spec_log()));
      if (dirty) begin
        tb_check(spec_count(SpecWbGrant, a, leave_at) == 1 && spec_count(SpecComp, a, leave_at) == 0, $sformatf(
                 "%s: A's WriteBackFull, accepted ahead of B's request while A owned the line, got %0d WbGrant and %0d Comp:%s",
                 when, spec_count(SpecWbGrant, a, leave_at), spec_count(SpecComp, a, leave_at), spec_log()));
      end
      if (follow inside {FollowReadShared, FollowReadUnique}) begin
        bit unique_copy = holders.exists(line) && holders[line].unique_copy[b];
        bit expect_unique = !(queued && follow == FollowReadShared);
        tb_check(unique_copy == expect_unique, $sformatf("%s: B holds the line %s, expected %s:%s", when,
                                                         unique_copy ? "unique" : "shared",
                                                         expect_unique ? "UC" : "SC", spec_log()));
      end
    end
    load(c, line);
    clean('{line});
  endtask

  task automatic test_leaving_first();
    longint crossing_unique_before = ref_model::crossing_count("ReqWriteBackFull SnpUnique");
    longint crossing_invalid_before = ref_model::crossing_count("ReqWriteBackFull SnpMakeInvalid");
    longint crossing_forward_before = ref_model::crossing_count("ReqEvict SnpUniqueFwd");
    leaver_first_cases.delete();
    for (int queued = 0; queued < 2; queued++) begin
      for (int dirty = 0; dirty < 2; dirty++) begin
        for (int follow = 0; follow < 4; follow++) begin
          for (int unsigned gap = 0; gap < 4; gap++) leaving_case(dirty[0], follow_e'(follow), queued[0], gap);
        end
      end
    end
    // The other order, a crossing: the later Evict or WriteBackFull meets
    // the earlier request's snoop or finds the line taken
    for (int dirty = 0; dirty < 2; dirty++) begin
      for (int follow = 0; follow < 4; follow++) begin
        for (int unsigned gap = 0; gap < 4; gap++) leaving_case(dirty[0], follow_e'(follow), 1'b0, gap, 1'b1);
      end
    end
    expect_crossing("ReqWriteBackFull SnpUnique", crossing_unique_before);
    expect_crossing("ReqWriteBackFull SnpMakeInvalid", crossing_invalid_before);
    expect_crossing("ReqEvict SnpUniqueFwd", crossing_forward_before);
    for (int queued = 0; queued < 2; queued++) begin
      for (int dirty = 0; dirty < 2; dirty++) begin
        for (int follow = 0; follow < 4; follow++) begin
          req_op_e leave = dirty[0] ? ReqWriteBackFull : ReqEvict;
          follow_e kind = follow_e'(follow);
          string key = $sformatf("%s %s %0d", leave.name(), kind.name(), queued);
          tb_check(leaver_first_cases.exists(key), $sformatf("no case of %s had the leaver's flit first", key));
        end
      end
    end
    check_invariants("after leaving requests ahead of other agents");
    fixed_mesh(1);
  endtask

  // A back-invalidation victim whose only holder has an upgrade or an Evict
  // in flight. The holder R keeps the BI's snoop back until its own request
  // is in, so the BI goes ahead of a request that has not been looked up,
  // and the request finds no entry: a CleanUnique is served as ReadUnique
  // on I, a MakeUnique snoops nobody, and the Evict gets Comp with nothing
  // to remove. A sweep without the hold then lets the two race.
  typedef enum int {
    PendingCleanUnique,
    PendingMakeUnique,
    PendingEvict
  } pending_e;

  function automatic string pending_row(pending_e kind);
    case (kind)
      PendingCleanUnique: return "CleanUnique as ReadUnique I";
      PendingMakeUnique: return "MakeUnique";
      default: return "Evict not holder";
    endcase
  endfunction

  function automatic req_op_e pending_op(pending_e kind);
    case (kind)
      PendingCleanUnique: return ReqCleanUnique;
      PendingMakeUnique: return ReqMakeUnique;
      default: return ReqEvict;
    endcase
  endfunction

  task automatic push_pending(pending_e kind, int agent, line_t line);
    case (kind)
      PendingCleanUnique: push_store(agent, line, 8 * $urandom_range(7, 0), {$urandom, $urandom});
      PendingMakeUnique: push_store_full(agent, line, {$urandom, $urandom});
      default: push_evict(agent, line);
    endcase
  endtask

  // What makes the BI entry: an allocation into the full set, a flush, or
  // a drain of the victim's way
  typedef enum int {
    TakenByVictim,
    TakenByFlush,
    TakenByDrain
  } taker_e;

  int pending_drained_way = -1;

  task automatic take_victim(taker_e taker, line_t victim, line_t newcomer);
    case (taker)
      TakenByVictim: push_load(1 % NumAgents, newcomer);
      TakenByFlush: apb_write_reg(RegCtrl, 32'h1);
      default: begin
        pending_drained_way = line_way(victim);
        if (pending_drained_way < 0) begin
          tb_error($sformatf("line %0h has no way to drain", victim));
          pending_drained_way = 0;
        end
        apb_write_reg(RegWayEnable, AllWays & ~(32'h1 << pending_drained_way));
      end
    endcase
  endtask

  task automatic victim_pending_case(pending_e kind, bit held, int offset, taker_e taker = TakenByVictim);
    int holder = 3 % NumAgents;
    int other = 4 % NumAgents;
    int set = $urandom_range(CFG.NumSets - 1, 0);
    string when = $sformatf("%s with a %s in flight, %s, offset %0d", taker.name(), pending_op(kind).name(),
                            held ? "BI snoop held" : "racing", offset);
    line_t victim;
    line_t newcomer;
    line_t others[$];
    longint row_before = row_count(pending_row(kind));
    longint bi_before;
    int waited = 0;

    restart();
    fixed_mesh(2);
    victim = fresh(set);
    make_shared(victim, holder, other);
    push_evict(other, victim);
    settle();
    for (int way = 1; way < CFG.NumWays; way++) begin
      others.push_back(fresh(set));
      load(1 % NumAgents, others[$]);
      load(2 % NumAgents, others[$]);
    end
    newcomer = fresh(set);
    tb_check(holders.exists(victim) && holders[victim].valid == (MaxAgents'(1) << holder)
             && !holders[victim].unique_copy[holder], $sformatf("%s: the holder does not hold the line alone in SC", when));
    ref_model::close_finished_bi();
    bi_before = ref_model::bi_checked;

    if (held) begin
      hold_snoops[holder] = 1'b1;
      take_victim(taker, victim, newcomer);
      wait_snoop_to(holder, victim, when);
      push_pending(kind, holder, victim);
      wait_request_from(holder, pending_op(kind), victim, when);
      cycles(20);
      hold_snoops[holder] = 1'b0;
    end else if (offset < 0) begin
      push_pending(kind, holder, victim);
      cycles(-offset);
      push_load(1 % NumAgents, newcomer);
    end else begin
      push_load(1 % NumAgents, newcomer);
      cycles(offset);
      push_pending(kind, holder, victim);
    end
    settle();
    if (taker == TakenByFlush) apb_poll(RegStatus, 32'h0, StatusFlushBusy, 4000);
    if (taker == TakenByDrain) begin
      wait_power_off(pending_drained_way, 1'b1, 20000, when);
      apb_write_reg(RegWayEnable, AllWays);
      apb_poll(RegWayStatus, AllWays, AllWays, 4000);
    end
    settle();
    ref_model::close_finished_bi();
    // An Evict that is looked up first frees the way, so the newcomer then
    // needs no victim
    if (held || kind != PendingEvict) begin
      tb_check(ref_model::bi_checked > bi_before, $sformatf("%s: no BI entry was checked", when));
    end

    if (held) begin
      expect_row(pending_row(kind), row_before);
      if (kind == PendingEvict) begin
        tb_check(!holders.exists(victim), $sformatf("%s: the line is still held", when));
      end else begin
        tb_check(holders.exists(victim) && holders[victim].valid == (MaxAgents'(1) << holder)
                 && holders[victim].dirty[holder], $sformatf("%s: the holder does not own the line dirty", when));
      end
    end
    load(2 % NumAgents, victim);
    clean(others);
    clean('{victim, newcomer});
    check_invariants(when);
  endtask

  task automatic test_victim_pending();
    longint waiting_before = ref_model::crossing_count("BI with a request waiting");
    for (int kind = 0; kind < 3; kind++) begin
      victim_pending_case(pending_e'(kind), 1'b1, 0);
      for (int offset = -4; offset <= 6; offset++) victim_pending_case(pending_e'(kind), 1'b0, offset);
      victim_pending_case(pending_e'(kind), 1'b1, 0, TakenByFlush);
      victim_pending_case(pending_e'(kind), 1'b1, 0, TakenByDrain);
    end
    expect_crossing("BI with a request waiting", waiting_before);
    fixed_mesh(1);
  endtask

  // A drain stopped by software, with a flush asked for meanwhile. One set
  // holds entries whose CompAcks are owed, so the drain passes over the
  // entry in its way and waits REVISIT_WAIT for it. The flush must wait
  // behind the drain, because the walks run one at a time in the order
  // asked. Setting the way's bit again stops the drain: the way is not
  // powered off, keeps its entries, takes allocations again, and the flush
  // then runs.
  bit power_watch = 1'b0;
  int power_watch_way;
  int unsigned power_rises;
  longint bi_snoop_lines[line_t];

  always @(posedge clk) begin
    if (power_watch && dhn_tb_top.rst_n) begin
      if (dhn_tb_top.way_power_off[power_watch_way] === 1'b1) power_rises++;
      if (dhn_tb_top.snp_valid && int'(dhn_tb_top.snp_flit.home_txn) >= int'(BiTxnBase)
          && int'(dhn_tb_top.snp_flit.home_txn) < int'(BiTxnBase + CFG.BiEntries)) begin
        if (!bi_snoop_lines.exists(addr_line(dhn_tb_top.snp_flit.addr))) begin
          bi_snoop_lines[addr_line(dhn_tb_top.snp_flit.addr)] = cycle;
        end
      end
    end
  end

  localparam int unsigned DrainRevisit = 8000;

  task automatic drain_stopped_run(int way);
    int reader = NumAgents - 1;
    int held_set = $urandom_range(CFG.NumSets - 1, 0);
    line_t lines[$];
    line_t held_lines[$];
    int entry_way[line_t];
    longint drains_before;
    longint drains_after;
    longint bi_before;
    longint bi_after;
    longint flush_asked;
    logic [ApbDataW-1:0] data;
    int unsigned early_bis = 0;
    int filled_set;
    string when = $sformatf("drain of way %0d stopped by software", way);

    restart();
    fixed_mesh(2);
    apb_write_reg(RegRevisitWait, DrainRevisit);

    // Every way of every set, each line owned by one agent other than the reader
    for (int set = 0; set < CFG.NumSets; set++) begin
      for (int index = 0; index < CFG.NumWays; index++) begin
        line_t line = fresh(set);
        if (set == held_set) held_lines.push_back(line);
        else lines.push_back(line);
        push_load((set + index) % (NumAgents - 1), line);
      end
    end
    settle();

    // The reader's forwarded reads of the held set keep their entries until
    // their CompAcks
    hold_acks[reader] = 1'b1;
    foreach (held_lines[index]) push_load(reader, held_lines[index]);
    foreach (held_lines[index]) wait_holds(reader, held_lines[index], when);
    cycles(50);
    foreach (lines[index]) entry_way[lines[index]] = line_way(lines[index]);
    foreach (held_lines[index]) entry_way[held_lines[index]] = line_way(held_lines[index]);
    tb_check(u_invariants.narrow_valid(held_set, way), $sformatf("%s: the held set has no entry in the way", when));
    counter_read(CounterWayDrains, drains_before);

    // Drain, then a flush behind it
    power_rises = 0;
    power_watch_way = way;
    bi_snoop_lines.delete();
    power_watch = 1'b1;
    apb_write_reg(RegWayEnable, AllWays & ~(32'h1 << way));
    cycles(600);
    apb_read(RegStatus, data);
    tb_check(data[2], $sformatf("%s: STATUS %08h shows no drain with a CompAck owed in the way", when, data));
    apb_read(RegWayStatus, data);
    tb_check(data[16+way] && !data[way], $sformatf("%s: WAY_STATUS %08h while the way drains", when, data));
    tb_check(u_invariants.narrow_valid(held_set, way), $sformatf("%s: the drain took an entry whose CompAck is owed",
                                                                when));
    foreach (lines[index]) begin
      if (entry_way[lines[index]] == way) begin
        tb_check(bi_snoop_lines.exists(lines[index]), $sformatf("%s: line %0h of the way was not back-invalidated",
                                                                when, lines[index]));
      end
    end

    flush_asked = cycle;
    apb_write_reg(RegCtrl, 32'h1);
    cycles(400);
    apb_read(RegStatus, data);
    tb_check(data[1] && data[2], $sformatf("%s: STATUS %08h with a flush asked for behind the drain", when, data));
    foreach (bi_snoop_lines[line]) begin
      if (bi_snoop_lines[line] >= flush_asked && entry_way.exists(line) && entry_way[line] != way) begin
        if (early_bis++ < 4) begin
          tb_error($sformatf("%s: line %0h of way %0d was back-invalidated %0d cycles after the flush was asked for, while the drain still ran",
                             when, line, entry_way[line], bi_snoop_lines[line] - flush_asked));
        end
      end
    end

    // Setting the bit again stops the drain
    apb_write_reg(RegWayEnable, AllWays);
    cycles(200);
    apb_read(RegStatus, data);
    tb_check(!data[2], $sformatf("%s: STATUS %08h, DRAIN_BUSY 200 cycles after the way was enabled again", when, data));
    apb_read(RegWayStatus, data);
    tb_check(data[way] && !data[16+way], $sformatf("%s: WAY_STATUS %08h after the way was enabled again", when, data));
    apb_read(RegWayEnable, data);
    tb_check(data == AllWays, $sformatf("%s: WAY_ENABLE %08h", when, data));
    tb_check(u_invariants.narrow_valid(held_set, way), $sformatf("%s: the stopped drain lost the held entry", when));

    // The flush passes over the held entries until their CompAcks
    hold_acks[reader] = 1'b0;
    apb_poll(RegStatus, 32'h0, StatusFlushBusy | StatusDrainBusy, 8000);
    power_watch = 1'b0;
    tb_check(power_rises == 0, $sformatf("%s: way_power_off_o[%0d] was high for %0d cycles", when, way, power_rises));
    counter_read(CounterWayDrains, drains_after);
    tb_check(drains_after == drains_before, $sformatf("%s: WAY_DRAINS went from %0d to %0d", when, drains_before,
                                                      drains_after));
    quiet_check($sformatf("%s, after the flush", when));
    check_directory_empty($sformatf("%s, after the flush", when));

    // The way takes allocations: a set filled to every way takes no victim
    filled_set = (held_set + 1) % CFG.NumSets;
    counter_read(CounterBiEntries, bi_before);
    for (int index = 0; index < CFG.NumWays; index++) load(index % NumAgents, fresh(filled_set));
    counter_read(CounterBiEntries, bi_after);
    tb_check(bi_after == bi_before, $sformatf("%s: filling one set to %0d lines took %0d victims", when, CFG.NumWays,
                                              bi_after - bi_before));
    tb_check(u_invariants.narrow_valid(filled_set, way), $sformatf("%s: the way took no allocation", when));
    quiet_check($sformatf("%s, after the allocations", when));
    fixed_mesh(1);
  endtask

  task automatic test_drain_stopped();
    drain_stopped_run(CFG.NumWays - 1);
    drain_stopped_run(0);
    apb_write_reg(RegRevisitWait, 32'h40);
  endtask

  // A CTRL.SKIP_DISABLE write takes effect within 4 cycles of its access
  // phase. Atomics of lines that no register covers read neither array
  // while region skipping is on, and at least the narrow array while it is
  // off, which NO_ARRAY of the atomics class shows. Each trial sends one
  // atomic at a swept distance from the write. A flit accepted 4 or more
  // cycles after the access phase must see the new value, and one accepted
  // well before it the old one.
  localparam int unsigned CounterNoArrayAtomic = CounterNoArray + 6;

  bit skip_watch = 1'b0;
  longint skip_write_at;
  longint skip_req_at;
  line_t skip_line;

  always @(posedge clk) begin
    if (skip_watch && dhn_tb_top.rst_n) begin
      if (dhn_tb_top.apb_req.sel && dhn_tb_top.apb_req.enable && dhn_tb_top.apb_req.write && dhn_tb_top.apb_rsp.ready
          && dhn_tb_top.apb_req.addr == RegCtrl) begin
        skip_write_at = cycle;
      end
      if (dhn_tb_top.req_valid && addr_line(dhn_tb_top.req_flit.addr) == skip_line) skip_req_at = cycle;
    end
  end

  int unsigned skip_judged_after;
  int unsigned skip_judged_before;

  // The atomic goes offset cycles after the write starts, or -offset before
  task automatic skip_trial(bit skip, int offset);
    longint no_array_before;
    longint no_array_after;
    longint distance;
    bit skipped;
    skip_line = fresh();
    skip_write_at = -1;
    skip_req_at = -1;
    counter_read(CounterNoArrayAtomic, no_array_before);
    skip_watch = 1'b1;
    fork
      begin
        if (offset < 0) cycles(-offset);
        apb_write_reg(RegCtrl, skip ? 32'h2 : 32'h0);
      end
      begin
        if (offset > 0) cycles(offset);
        push_atomic((offset + 32) % NumAgents, skip_line, 0, ReqAtomicAdd, 64'h1);
      end
    join
    settle();
    skip_watch = 1'b0;
    counter_read(CounterNoArrayAtomic, no_array_after);
    distance = skip_req_at - skip_write_at;
    skipped = (no_array_after - no_array_before == 1);
    tb_check(skip_write_at >= 0 && skip_req_at >= 0 && no_array_after - no_array_before <= 1,
             $sformatf("SKIP_DISABLE %0d trial: write in cycle %0d, REQ flit in cycle %0d, NO_ARRAY grew by %0d", skip,
                       skip_write_at, skip_req_at, no_array_after - no_array_before));
    if (distance >= 4) begin
      skip_judged_after++;
      tb_check(skipped != skip, $sformatf(
               "SKIP_DISABLE written to %0d, atomic accepted %0d cycles after the access phase %s both arrays",
               skip, distance, skipped ? "skipped" : "did not skip"));
    end else if (distance <= -8) begin
      skip_judged_before++;
      tb_check(skipped == skip, $sformatf(
               "SKIP_DISABLE written to %0d, atomic accepted %0d cycles before the access phase %s both arrays",
               skip, -distance, skipped ? "skipped" : "did not skip"));
    end
  endtask

  task automatic test_skip_timing();
    skip_judged_after = 0;
    skip_judged_before = 0;
    fixed_mesh(1);
    for (int offset = -16; offset <= 12; offset++) begin
      skip_trial(1'b1, offset);
      skip_trial(1'b0, offset);
    end
    apb_write_reg(RegCtrl, 32'h0);
    load(0, fresh());
    $display("SKIP_DISABLE timing: %0d trials after the write, %0d before it", skip_judged_after, skip_judged_before);
    tb_check(skip_judged_after >= 8 && skip_judged_before >= 4, $sformatf(
             "SKIP_DISABLE timing: only %0d trials after and %0d before the write were judged", skip_judged_after,
             skip_judged_before));
  endtask

  // An I/O port offered AR and AW together takes them in turn. A channel
  // that is offered all through a handshake of the other must win the
  // next one, so two AR handshakes with AW offered all the while between
  // them, or the reverse, break the rule. Both ports run a mix of reads and
  // writes deep enough to keep them full, so that both channels wait for
  // each free place.
  bit turn_watch = 1'b0;
  bit turn_ar_passed[2];
  bit turn_aw_passed[2];
  int unsigned turn_contests[2];
  int unsigned turn_faults[2];

  function automatic void turn_step(int port, logic ar_valid, logic ar_ready, logic aw_valid, logic aw_ready);
    bit ar_taken = ar_valid && ar_ready;
    bit aw_taken = aw_valid && aw_ready;
    if (ar_taken && aw_valid && !aw_taken) begin
      turn_contests[port]++;
      if (turn_aw_passed[port]) begin
        turn_faults[port]++;
        if (turn_faults[port] <= 4) begin
          tb_error($sformatf("io%0d took a second AR while AW was offered through the first, in cycle %0d", port,
                             cycle));
        end
      end
      turn_aw_passed[port] = 1'b1;
    end
    if (aw_taken && ar_valid && !ar_taken) begin
      turn_contests[port]++;
      if (turn_ar_passed[port]) begin
        turn_faults[port]++;
        if (turn_faults[port] <= 4) begin
          tb_error($sformatf("io%0d took a second AW while AR was offered through the first, in cycle %0d", port,
                             cycle));
        end
      end
      turn_ar_passed[port] = 1'b1;
    end
    if (!aw_valid || aw_taken) turn_aw_passed[port] = 1'b0;
    if (!ar_valid || ar_taken) turn_ar_passed[port] = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (turn_watch && dhn_tb_top.rst_n) begin
      turn_step(0, dhn_tb_top.io0_req.ar_valid, dhn_tb_top.io0_rsp.ar_ready, dhn_tb_top.io0_req.aw_valid,
                dhn_tb_top.io0_rsp.aw_ready);
      turn_step(1, dhn_tb_top.io1_req.ar_valid, dhn_tb_top.io1_rsp.ar_ready, dhn_tb_top.io1_req.aw_valid,
                dhn_tb_top.io1_rsp.aw_ready);
    end
  end

  task automatic test_io_turns();
    line_t lines[$];
    for (int index = 0; index < 24; index++) lines.push_back(fresh());
    foreach (lines[index]) push_load(index % NumAgents, lines[index]);
    settle();
    turn_watch = 1'b1;
    for (int round = 0; round < 3; round++) begin
      for (int burst = 0; burst < 160; burst++) begin
        int port = burst % 2;
        line_t line = lines[$urandom_range(lines.size() - 1, 0)];
        int id = $urandom_range(15, 0);
        if ($urandom_range(1, 0) != 0) begin
          void'(io_write_submit(port, line, 0, ($urandom_range(1, 0) != 0) ? LineBytes : 32, id));
        end else begin
          void'(io_read_submit(port, line, id));
        end
      end
      if (round == 1) foreach (lines[index]) push_store((index + 1) % NumAgents, lines[index], 0, {$urandom, $urandom});
      io_wait_all();
      settle();
    end
    turn_watch = 1'b0;
    $display("I/O turns: %0d and %0d contested handshakes on ports 0 and 1", turn_contests[0], turn_contests[1]);
    tb_check(turn_contests[0] >= 20 && turn_contests[1] >= 20, $sformatf(
             "I/O turns: only %0d and %0d handshakes with the other channel offered", turn_contests[0],
             turn_contests[1]));
    foreach (lines[index]) load(index % NumAgents, lines[index]);
    check_invariants("after I/O reads and writes offered together");
  endtask

  // A burst meeting a stopped port clock. While CLOCK_GATE.IO0 (IO1) is
  // set, an idle port stops its clock, and a new burst is taken three cycles
  // after its valid rises, against two on a port whose clock runs. Each port is left idle until its GATED counter
  // shows the clock stopped, then a read or a write is offered alone.
  localparam logic [ApbAddrW-1:0] RegClockGateSpec = 12'h040;
  localparam int unsigned CounterGatedIo = 41;

  bit wake_watch = 1'b0;
  logic wake_valid_q[2][2];
  longint wake_rise[2][2];
  longint wake_take[2][2];

  function automatic void wake_step(int port, int channel, logic valid, logic ready);
    if (valid && !wake_valid_q[port][channel]) wake_rise[port][channel] = cycle;
    if (valid && ready && wake_take[port][channel] < 0) wake_take[port][channel] = cycle;
    wake_valid_q[port][channel] = valid;
  endfunction

  always @(posedge clk) begin
    if (wake_watch && dhn_tb_top.rst_n) begin
      wake_step(0, 0, dhn_tb_top.io0_req.ar_valid, dhn_tb_top.io0_rsp.ar_ready);
      wake_step(0, 1, dhn_tb_top.io0_req.aw_valid, dhn_tb_top.io0_rsp.aw_ready);
      wake_step(1, 0, dhn_tb_top.io1_req.ar_valid, dhn_tb_top.io1_rsp.ar_ready);
      wake_step(1, 1, dhn_tb_top.io1_req.aw_valid, dhn_tb_top.io1_rsp.aw_ready);
    end
  end

  task automatic wake_case(int port, bit write, bit gated);
    longint gated_before;
    longint gated_after;
    resp_err_e resp;
    logic [7:0] data[$];
    int channel = write ? 1 : 0;
    string when = $sformatf("io%0d %s with CLOCK_GATE.IO%0d = %0d", port, write ? "write" : "read", port, gated);
    line_t line = fresh();
    apb_write_reg(RegClockGateSpec, gated ? 32'hF : (32'hF & ~(32'h2 << port)));
    settle();
    counter_read(CounterGatedIo + port, gated_before);
    cycles(300);
    counter_read(CounterGatedIo + port, gated_after);
    if (gated) begin
      tb_check(gated_after - gated_before >= 200, $sformatf("%s: GATED counted %0d of about 300 idle cycles", when,
                                                            gated_after - gated_before));
    end else begin
      tb_check(gated_after == gated_before, $sformatf("%s: GATED counted %0d cycles", when,
                                                      gated_after - gated_before));
    end
    wake_rise[port][channel] = -1;
    wake_take[port][channel] = -1;
    wake_watch = 1'b1;
    if (write) io_wait(io_write_submit(port, line, 0, LineBytes), resp, data);
    else io_wait(io_read_submit(port, line), resp, data);
    wake_watch = 1'b0;
    tb_check(resp == RespOkay, $sformatf("%s: answered %0d", when, resp));
    tb_check(wake_rise[port][channel] >= 0 && wake_take[port][channel] >= wake_rise[port][channel]
             && wake_take[port][channel] - wake_rise[port][channel] <= (gated ? 3 : 2), $sformatf(
             "%s: valid rose in cycle %0d and the burst was taken in cycle %0d, expected at most %0d cycles later",
             when, wake_rise[port][channel], wake_take[port][channel], gated ? 3 : 2));
    $display("%s: taken %0d cycles after valid rose", when, wake_take[port][channel] - wake_rise[port][channel]);
  endtask

  task automatic test_io_wake();
    fixed_mesh(1);
    for (int port = 0; port < 2; port++) begin
      for (int gated = 1; gated >= 0; gated--) begin
        wake_case(port, 1'b0, gated[0]);
        wake_case(port, 1'b1, gated[0]);
      end
    end
    apb_write_reg(RegClockGateSpec, 32'hF);
    load(0, fresh());
  endtask

  // The I/O ports' own entries meeting a full POC. Every agent entry and
  // CompAck slot waits for a held CompAck and the request queue is full, so
  // no agent request can move. Each port still has one entry of its own, so
  // two reads and two writes offered on each port must all complete, one
  // after another, while every CompAck is still held.
  task automatic test_io_reserved();
    int handles[$];
    line_t lines[$];
    longint step;
    int unsigned waited = 0;
    bit done = 1'b0;
    fixed_mesh(1);
    fill_queue(0, "I/O beside a full POC");
    step = cycle;
    for (int port = 0; port < 2; port++) begin
      for (int index = 0; index < 4; index++) begin
        line_t line = fresh();
        lines.push_back(line);
        if (index < 2) handles.push_back(io_read_submit(port, line, index));
        else handles.push_back(io_write_submit(port, line, 0, (index == 2) ? LineBytes : 24, index));
      end
    end
    while (!done && waited < 6000) begin
      cycles(10);
      waited += 10;
      done = 1'b1;
      foreach (handles[index]) done &= io_job_done[handles[index]];
    end
    tb_check(done, $sformatf("I/O beside a full POC: %0d of %0d bursts answered in %0d cycles with every agent CompAck held",
                             io_jobs_open, handles.size(), waited));
    tb_check(events_of(EvGrant, -1, step) == 0 && events_of(EvSnoop, -1, step) == 0,
             "I/O beside a full POC: an agent request was served while every entry waited for its CompAck");
    $display("I/O beside a full POC: eight bursts answered within %0d cycles", waited);
    release_holds();
    foreach (handles[index]) begin
      resp_err_e resp;
      logic [7:0] data[$];
      io_wait(handles[index], resp, data);
      tb_check(resp == RespOkay, $sformatf("I/O beside a full POC: burst %0d answered %0d", index, resp));
    end
    settle();
    foreach (lines[index]) load(index % NumAgents, lines[index]);
    u_invariants.check("after I/O beside a full POC");
    clean(queue_lines);
    queue_lines.delete();
    port_watch = 1'b0;
  endtask

  // Writers and atomics behind a handed-off read. A's read of a line is
  // served from memory, so its line goes to the CompAck table, and A's
  // CompData waits in the mesh. Another agent's atomic, CleanUnique or
  // Evict, or an I/O full or partial write, arrives before or after A's
  // grant. It must get no snoop, memory access or answer before A's
  // CompAck. The line starts in I, in S with B and C, and in Pointer also
  // coarse with five more holders.
  typedef enum int {
    TakerAtomic,
    TakerIoFull,
    TakerIoPartial,
    TakerCleanUnique,
    TakerEvict
  } owed_taker_e;

  function automatic int mem_count(bit read, line_t line, longint since, longint stop_at);
    int count = 0;
    foreach (mem_events[index]) begin
      count += (mem_events[index].read == read && mem_events[index].line == line && mem_events[index].at >= since
                && mem_events[index].at < stop_at);
    end
    return count;
  endfunction

  function automatic longint spec_first(spec_event_e kind, int agent, longint since);
    foreach (spec_events[index]) begin
      if (spec_events[index].kind == kind && spec_events[index].agent == agent && spec_events[index].at >= since) begin
        return spec_events[index].at;
      end
    end
    return -1;
  endfunction

  task automatic owed_taker_case(owed_taker_e taker, int base, int unsigned delay);
    line_t line = fresh();
    int a = 0;
    int b = 1;
    int c = 2;
    int handle = -1;
    int home_txn;
    longint sent;
    longint ack;
    longint snooped;
    longint answered = -1;
    resp_err_e resp;
    logic [7:0] bytes[$];
    string when = $sformatf("%s behind a handed-off read, base %0d, delay %0d", taker.name(), base, delay);

    fixed_mesh(1);
    if (base >= 1) make_shared(line, b, c);
    if (base == 2) for (int agent = 3; agent < 8; agent++) load(agent, line);
    watch_handoff();
    spec_watch_line(line);
    dhn_tb_top.u_mem.fixed_latency = 200;
    hold_dat_in[a] = 1'b1;
    sent = cycle;
    push_load(a, line);
    cycles(delay);
    case (taker)
      TakerAtomic: push_atomic(b, line, 8 * $urandom_range(7, 0), ReqAtomicAdd, {$urandom, $urandom});
      TakerIoFull: handle = io_write_submit(0, line, 0, LineBytes);
      TakerIoPartial: handle = io_write_submit(1, line, 4 * $urandom_range(8, 1), 20);
      TakerCleanUnique: push_store(b, line, 8 * $urandom_range(7, 0), {$urandom, $urandom});
      default: push_evict(c, line);
    endcase
    wait_grant(a, sent, home_txn);
    tb_check(in_table(home_txn), $sformatf("%s: A's CompData names home_txn %0d", when, home_txn));
    cycles(150);

    // An agent request sent with A's may reach the REQ port first, and is
    // then served first. That order is left to the reference model.
    if (taker inside {TakerAtomic, TakerCleanUnique, TakerEvict}) begin
      longint taker_at = spec_req_at((taker == TakerEvict) ? c : b, (taker == TakerAtomic) ? ReqAtomicAdd
                                     : (taker == TakerEvict) ? ReqEvict : ReqCleanUnique);
      longint read_at = spec_req_at(a, ReqReadShared);
      tb_check(taker_at >= 0 && read_at >= 0, $sformatf("%s: REQ flits in cycles %0d and %0d", when, read_at, taker_at));
      if (taker_at < read_at) begin
        $display("%s: the other request reached the REQ port first, not judged", when);
        dhn_tb_top.u_mem.fixed_latency = 1;
        hold_dat_in[a] = 1'b0;
        settle();
        spec_watch = 1'b0;
        stop_watch();
        dhn_tb_top.u_mem.fixed_latency = 0;
        clean('{line});
        return;
      end
    end
    owed_judged++;
    tb_check(first_event(EvSnoop, -1, sent, line) < 0, $sformatf("%s: the line was snooped while A's CompData waited:%s",
                                                               when, spec_log()));
    tb_check(mem_count(1'b1, line, sent, cycle) == 1 && !mem_write_issued.exists(line), $sformatf(
             "%s: %0d memory reads and %0d writes of the line while A's CompData waited", when,
             mem_count(1'b1, line, sent, cycle), mem_write_issued.exists(line)));
    tb_check(spec_first(SpecAtomicData, b, sent) < 0 && spec_first(SpecComp, b, sent) < 0
             && spec_first(SpecCompData, b, sent) < 0 && spec_first(SpecComp, c, sent) < 0
             && (handle < 0 || !io_job_done[handle]), $sformatf("%s: answered while A's CompData waited:%s", when,
                                                                 spec_log()));
    dhn_tb_top.u_mem.fixed_latency = 1;
    hold_dat_in[a] = 1'b0;
    if (handle >= 0) begin
      io_wait(handle, resp, bytes);
      tb_check(resp == RespOkay, $sformatf("%s: the I/O write answered %0d", when, resp));
    end
    settle();
    ack = first_event(EvCompAck, a, sent);
    snooped = first_event(EvSnoop, -1, sent, line);
    case (taker)
      TakerAtomic: answered = spec_first(SpecAtomicData, b, sent);
      TakerCleanUnique: begin
        answered = spec_first(SpecComp, b, sent);
        if (answered < 0) answered = spec_first(SpecCompData, b, sent);
      end
      TakerEvict: answered = spec_first(SpecComp, c, sent);
      default: answered = mem_write_issued.exists(line) ? mem_write_issued[line] : -1;
    endcase
    tb_check(ack >= 0 && (snooped < 0 || snooped > ack) && answered > ack
             && mem_count(1'b1, line, sent, ack) == 1, $sformatf(
             "%s: A's CompAck in cycle %0d, first snoop in cycle %0d, the taker served in cycle %0d, %0d memory reads before the CompAck",
             when, ack, snooped, answered, mem_count(1'b1, line, sent, ack)));
    if (taker inside {TakerAtomic, TakerIoFull, TakerIoPartial}) begin
      tb_check(!agent_holds(a, line), $sformatf("%s: A still holds the line", when));
    end
    spec_watch = 1'b0;
    stop_watch();
    dhn_tb_top.u_mem.fixed_latency = 0;
    clean('{line});
  endtask

  int unsigned owed_judged;

  // An I/O burst sent with A's request may be accepted before A is served,
  // and the order of the two is then free, so I/O writes start at 60 cycles
  task automatic test_handoff_takers();
    int unsigned delays[3] = '{0, 60, 240};
    int bases = CFG.PointerDir ? 3 : 2;
    owed_judged = 0;
    for (int base = 0; base < bases; base++) begin
      for (int taker = 0; taker < 5; taker++) begin
        // In I neither B nor C holds the line to upgrade or evict
        if (taker inside {TakerCleanUnique, TakerEvict} && base == 0) continue;
        foreach (delays[index]) begin
          if (taker inside {TakerIoFull, TakerIoPartial} && delays[index] == 0) continue;
          owed_taker_case(owed_taker_e'(taker), base, delays[index]);
        end
      end
    end
    $display("writers and atomics behind handed-off reads: %0d cases judged", owed_judged);
    tb_check(owed_judged >= 8 * bases, $sformatf("only %0d cases had the other request after A's", owed_judged));
    check_invariants("after writers and atomics behind handed-off reads");
    fixed_mesh(1);
  endtask

  task automatic run_spec(input string name, output bit known);
    known = 1'b1;
    // One fork per test, as in run()
    case (name)
      "leaving_first": fork test_leaving_first(); join
      "victim_pending": fork test_victim_pending(); join
      "drain_stopped": fork test_drain_stopped(); join
      "skip_timing": fork test_skip_timing(); join
      "io_turns": fork test_io_turns(); join
      "io_wake": fork test_io_wake(); join
      "io_reserved": fork test_io_reserved(); join
      "handoff_takers": fork test_handoff_takers(); join
      default: known = 1'b0;
    endcase
  endtask
