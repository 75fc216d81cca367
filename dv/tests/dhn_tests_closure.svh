  // Directed tests for the last covergroup bins and the drain of a damaged way

  // Port watches
  task automatic wait_snoop_to(int agent, line_t line, string when, int unsigned limit = 4000);
    int unsigned waited = 0;
    while (!(dhn_tb_top.snp_valid && dhn_tb_top.snp_flit.tgt == AgentIdW'(agent)
             && addr_line(dhn_tb_top.snp_flit.addr) == line) && waited < limit) begin
      cycles(1);
      waited++;
    end
    tb_check(waited < limit, $sformatf("%s: no snoop of line %0h was sent to agent %0d", when, line, agent));
  endtask

  task automatic wait_request_from(int agent, req_op_e op, line_t line, string when, int unsigned limit = 4000);
    int unsigned waited = 0;
    while (!(dhn_tb_top.req_valid && dhn_tb_top.req_flit.src == AgentIdW'(agent) && dhn_tb_top.req_flit.op == op
             && addr_line(dhn_tb_top.req_flit.addr) == line) && waited < limit) begin
      cycles(1);
      waited++;
    end
    tb_check(waited < limit, $sformatf("%s: agent %0d sent no %s for line %0h", when, agent, op.name(), line));
  endtask

  task automatic wait_holds(int agent, line_t line, string when, int unsigned limit = 4000);
    int unsigned waited = 0;
    while (!agent_holds(agent, line) && waited < limit) begin
      cycles(1);
      waited++;
    end
    tb_check(waited < limit, $sformatf("%s: agent %0d never got line %0h", when, agent, line));
  endtask

  function automatic int regions_in_use();
    int count = 0;
    for (int region = 0; region < CFG.NumRegions; region++) count += u_invariants.region_valid(region);
    return count;
  endfunction

  function automatic bit line_covered(line_t line);
    for (int region = 0; region < CFG.NumRegions; region++) if (u_invariants.covers(region, line)) return 1'b1;
    return 1'b0;
  endfunction

  // Region register freed under a waiting request
  typedef enum int {
    FreedMiss,
    FreedReused,
    FreedWidened
  } freed_case_e;

  // The taker removes every holder of the line, so its only entry leaves and
  // its register frees at the taker's lookup
  function automatic int take_line(int kind, int taker, line_t line);
    case (kind)
      0: push_atomic(taker, line, 8, ReqAtomicAdd, 64'h1);
      1: return io_write_submit(0, line, 0, LineBytes);
      2: return io_write_submit(1, line, 8 * $urandom_range(5, 1), 16);
      default: push_atomic(taker, line, 0, ReqAtomicMax, {$urandom, $urandom}, '0, 1'b1, 1'b1);
    endcase
    return -1;
  endfunction

  task automatic finish_take(int handle, string when);
    resp_err_e resp;
    logic [7:0] data[$];
    if (handle < 0) return;
    io_wait(handle, resp, data);
    tb_check(resp == RespOkay, $sformatf("%s: the I/O write answered %0d", when, resp));
  endtask

  // A holder in SC stores to its line while another agent's atomic or I/O
  // write of the line is being served, so its CleanUnique waits behind it.
  // The holder keeps the taker's snoop back until the CleanUnique is in.
  // Before it wakes, a line elsewhere takes the freed register (miss) or
  // takes it and fills the last free one (widened), or nothing happens
  // (reused). Once woken, the CleanUnique has lost its copy and is served as
  // ReadUnique on I.
  task automatic clean_unique_freed(freed_case_e kind, int taker_kind);
    int holder = 0;
    int sharer = 1 % NumAgents;
    int taker = 2 % NumAgents;
    int other = 3 % NumAgents;
    string when = $sformatf("CleanUnique behind a freed register, %s, taker %0d", kind.name(), taker_kind);
    line_t line;
    line_t newcomer;
    line_t fillers[$];
    int handle;
    longint served_before;
    restart();
    fixed_mesh(2);
    line = fresh(0);
    newcomer = fresh(1);
    served_before = row_count("CleanUnique as ReadUnique I");

    make_shared(line, sharer, holder);
    if (kind == FreedWidened) begin
      for (int region = 1; region < CFG.NumRegions; region++) begin
        fillers.push_back(fresh(1 + region));
        load(other, fillers[$]);
      end
      tb_check(regions_in_use() == CFG.NumRegions, $sformatf("%s: %0d of %0d region registers in use", when,
                                                             regions_in_use(), CFG.NumRegions));
    end

    hold_snoops[holder] = 1'b1;
    handle = take_line(taker_kind, taker, line);
    wait_snoop_to(holder, line, when);
    push_store(holder, line, 16, {$urandom, $urandom});
    wait_request_from(holder, ReqCleanUnique, line, when);
    cycles(8);
    tb_check(!line_covered(line), $sformatf("%s: line %0h is still covered after its last entry left", when, line));
    if (kind != FreedReused) begin
      push_load(other, newcomer);
      wait_holds(other, newcomer, when);
      cycles(8);
    end
    if (kind == FreedWidened) begin
      tb_check(regions_in_use() == CFG.NumRegions, $sformatf("%s: a register is still free before the wake", when));
    end
    hold_snoops[holder] = 1'b0;
    settle();
    finish_take(handle, when);

    expect_row("CleanUnique as ReadUnique I", served_before);
    tb_check(holders.exists(line) && holders[line].dirty[holder] && $countones(holders[line].valid) == 1,
             $sformatf("%s: agent %0d does not hold line %0h alone and dirty", when, holder, line));
    tb_check(line_covered(line), $sformatf("%s: line %0h is held but not covered", when, line));
    load(sharer, line);
    check_invariants(when);
    fixed_mesh(1);
  endtask

  // The same with an Evict: the holder evicts while the taker's snoop waits
  // at it, and the Evict finds no register covering the line
  task automatic evict_freed(int taker_kind);
    int holder = 0;
    int taker = 2 % NumAgents;
    string when = $sformatf("Evict behind a freed register, taker %0d", taker_kind);
    line_t line;
    int handle;
    longint evicts_before;
    restart();
    fixed_mesh(2);
    line = fresh();
    evicts_before = row_count("Evict not holder");

    make_unique_clean(line, holder);
    hold_snoops[holder] = 1'b1;
    handle = take_line(taker_kind, taker, line);
    wait_snoop_to(holder, line, when);
    push_evict(holder, line);
    wait_request_from(holder, ReqEvict, line, when);
    cycles(8);
    tb_check(!line_covered(line), $sformatf("%s: line %0h is still covered after its last entry left", when, line));
    hold_snoops[holder] = 1'b0;
    settle();
    finish_take(handle, when);

    expect_row("Evict not holder", evicts_before);
    tb_check(!holders.exists(line), $sformatf("%s: line %0h is still held", when, line));
    load(1 % NumAgents, line);
    check_invariants(when);
    fixed_mesh(1);
  endtask

  task automatic test_region_freed();
    clean_unique_freed(FreedReused, 0);
    clean_unique_freed(FreedMiss, 1);
    clean_unique_freed(FreedWidened, 3);
    clean_unique_freed(FreedMiss, 2);
    evict_freed(0);
    evict_freed(2);
  endtask

  // Snoops crossing an Evict or a WriteBackFull. A wide double-bit error on
  // the line's only entry makes the next ReadShared broadcast SnpShared. The
  // holder keeps the snoop back until its own Evict or WriteBackFull is in.
  task automatic damage_entry(int agent, line_t line, bit dirty);
    apb_write_reg(RegEccInject, 32'h7);
    if (dirty) store(agent, line);
    else load(agent, line);
    apb_poll(RegEccInject, 32'h0, 32'h1, 2000);
    u_invariants.damaged_sets[line_set(line)] = 1'b1;
  endtask

  task automatic broadcast_crossing(bit write_back);
    int holder = 0;
    int reader = 1 % NumAgents;
    string crossing = write_back ? "ReqWriteBackFull SnpShared" : "ReqEvict SnpShared";
    line_t line;
    longint crossings_before;
    longint broadcasts_before;
    restart();
    fixed_mesh(2);
    line = fresh();
    crossings_before = ref_model::crossing_count(crossing);
    broadcasts_before = ref_model::broadcasts;

    damage_entry(holder, line, write_back);
    hold_snoops[holder] = 1'b1;
    push_load(reader, line);
    wait_snoop_to(holder, line, crossing);
    push_evict(holder, line);
    wait_request_from(holder, write_back ? ReqWriteBackFull : ReqEvict, line, crossing);
    cycles(8);
    hold_snoops[holder] = 1'b0;
    settle();

    tb_check(ref_model::broadcasts > broadcasts_before, $sformatf("%s: the ReadShared was not broadcast", crossing));
    expect_crossing(crossing, crossings_before);
    tb_check(agent_holds(reader, line) && !agent_holds(holder, line),
             $sformatf("%s: line %0h not held by the reader alone", crossing, line));
    load(2 % NumAgents, line);
    check_invariants(crossing);
    fixed_mesh(1);
  endtask

  // An owner's Evict meets the SnpOnce of an I/O read, which then reads memory
  task automatic io_read_crossing();
    int holder = 0;
    line_t line;
    line_data_t expected;
    longint crossings_before;
    resp_err_e resp;
    logic [7:0] data[$];
    int handle;
    int unsigned wrong = 0;
    restart();
    fixed_mesh(2);
    line = fresh();
    crossings_before = ref_model::crossing_count("ReqEvict SnpOnce");

    make_unique_clean(line, holder);
    expected = shadow_line(line);
    hold_snoops[holder] = 1'b1;
    handle = io_read_submit(1, line);
    wait_snoop_to(holder, line, "I/O read beside an Evict");
    push_evict(holder, line);
    wait_request_from(holder, ReqEvict, line, "I/O read beside an Evict");
    cycles(8);
    hold_snoops[holder] = 1'b0;
    io_wait(handle, resp, data);
    settle();

    tb_check(resp == RespOkay && data.size() == LineBytes, $sformatf("I/O read beside an Evict: resp %0d, %0d bytes",
                                                                    resp, data.size()));
    foreach (data[index]) wrong += (data[index] != expected[index*8+:8]);
    tb_check(wrong == 0, $sformatf("I/O read beside an Evict: %0d bytes differ from the line", wrong));
    expect_crossing("ReqEvict SnpOnce", crossings_before);
    check_invariants("after an I/O read beside an Evict");
    fixed_mesh(1);
  endtask

  task automatic test_snoop_crossing();
    broadcast_crossing(1'b0);
    broadcast_crossing(1'b1);
    io_read_crossing();
    restart();
  endtask

  // Victims hold off an automatic drain. One set is kept full, so every new
  // line of it takes a victim, while occupancy stays far below LOW_WM x E.
  task automatic auto_step(int set, ref int agent, output longint gap);
    longint last_before = last_bi_snoop;
    load(agent, fresh(set));
    agent = (agent + 1) % NumAgents;
    gap = last_bi_snoop - last_before;
    tb_check(last_bi_snoop > last_before, $sformatf("a load into full set %0d took no victim", set));
  endtask

  task automatic test_auto_victims();
    int set = $urandom_range(CFG.NumSets - 1, 0);
    int unsigned low = CFG.NumSets;
    int unsigned high = 4 * CFG.NumSets;
    int unsigned min_ways = CFG.NumWays / 2;
    int top_way = CFG.NumWays - 1;
    int agent = 0;
    int unsigned steps = 0;
    longint gap;
    longint longest_gap = 0;
    longint start;
    longint last_victim;
    longint cleared_at;
    longint unsigned drains_before;
    longint unsigned drains_after;
    logic [ApbDataW-1:0] enabled;
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] occupancy;
    restart();
    apb_write_reg(RegLowWm, low);
    apb_write_reg(RegHighWm, high);
    apb_write_reg(RegMinWays, min_ways);
    counter_read(CounterWayDrains, drains_before);
    for (int way = 0; way < CFG.NumWays; way++) load(way % NumAgents, fresh(set));
    agent = CFG.NumWays % NumAgents;

    // Automatic mode starts right after a victim, inside its window
    auto_step(set, agent, gap);
    apb_write_reg(RegCtrl, 32'h4);
    power_events.delete();
    start = cycle;
    while (cycle - start < 3 * VictimWindow) begin
      auto_step(set, agent, gap);
      if (gap > longest_gap) longest_gap = gap;
      steps++;
      apb_read(RegWayEnable, enabled);
      apb_read(RegWayStatus, status);
      apb_read(RegOccupancy, occupancy);
      tb_check(occupancy < low * CFG.NumWays, $sformatf("OCCUPANCY %0d is not below LOW_WM x E", occupancy));
      tb_check(enabled == AllWays && status == AllWays,
               $sformatf("victims %0d cycles apart: WAY_ENABLE %0h, WAY_STATUS %08h", gap, enabled, status));
    end
    $display("automatic ways under victims: %0d victims over %0d cycles, at most %0d cycles apart", steps + 1,
             cycle - start, longest_gap);
    tb_check(longest_gap < longint'(VictimWindow), $sformatf("victims came %0d cycles apart, beyond the window", longest_gap));
    tb_check(power_events.size() == 0, "a way changed power while victims came");
    counter_read(CounterWayDrains, drains_after);
    tb_check(drains_after == drains_before, $sformatf("WAY_DRAINS rose by %0d while victims came",
                                                      drains_after - drains_before));

    // No more victims: the highest way drains once the window has passed.
    // The ports show a victim only by its BI snoop, a few cycles after the
    // allocation took it, so the lower bound allows 16 cycles for that.
    last_victim = last_bi_snoop;
    enabled = AllWays;
    while (enabled == AllWays && cycle - last_victim < 2 * VictimWindow) apb_read(RegWayEnable, enabled);
    cleared_at = cycle;
    $display("automatic ways after the victims: WAY_ENABLE %0h %0d cycles after the last BI snoop", enabled,
             cleared_at - last_victim);
    tb_check(enabled == (AllWays & ~(32'h1 << top_way)), $sformatf("WAY_ENABLE %0h after the victims stopped",
                                                                  enabled));
    tb_check(cleared_at - last_victim >= longint'(VictimWindow) - 16
             && cleared_at - last_victim <= longint'(VictimWindow) + 256,
             $sformatf("way %0d drained %0d cycles after the last victim", top_way, cleared_at - last_victim));
    wait_power_off(top_way, 1'b1, 20000, "drain after the victims");

    apb_write_reg(RegCtrl, 32'h0);
    apb_write_reg(RegWayEnable, AllWays);
    apb_poll(RegWayStatus, AllWays, '1, 5000);
    quiet_check("after victims held off a drain");
  endtask

  // Victims bring a drained way back. With MIN_WAYS one below NumWays the
  // controller drains the top way on occupancy alone, and one set is then
  // kept full, so every new line of it takes a victim. The way must return
  // through power-good and its way init walk, stay on once the victims stop
  // although occupancy is still below LOW_WM x E, and drain again only after
  // occupancy has fallen NumSets entries below its level at the enable.
  localparam int unsigned VictimsToEnable = 2;

  task automatic victim_step(int set, ref int agent, ref line_t lines[$], output bit victim);
    longint last_before = last_bi_snoop;
    lines.push_back(fresh(set));
    load(agent, lines[$]);
    agent = (agent + 1) % NumAgents;
    victim = last_bi_snoop > last_before;
  endtask

  task automatic test_auto_victims_enable();
    int set = $urandom_range(CFG.NumSets - 1, 0);
    int top_way = CFG.NumWays - 1;
    logic [ApbDataW-1:0] lower = AllWays & ~(32'h1 << top_way);
    int agent = 0;
    int unsigned victims = 0;
    bit victim;
    longint start;
    longint good_at;
    longint enabled_at;
    longint unsigned enables_before;
    longint unsigned enables_after;
    logic [ApbDataW-1:0] enabled;
    logic [ApbDataW-1:0] data;
    logic [ApbDataW-1:0] occupancy;
    line_t background[$];
    line_t hot[$];
    restart();
    apb_write_reg(RegLowWm, CFG.NumSets);
    apb_write_reg(RegHighWm, 32'hFFFF);
    apb_write_reg(RegMinWays, top_way);
    apb_write_reg(RegVictimWm, VictimsToEnable);
    apb_read(RegVictimWm, data);
    tb_check(data == VictimsToEnable, $sformatf("VICTIM_WM reads %0h after writing %0h", data, VictimsToEnable));

    // Two lines in every other set, so that occupancy can later fall by NumSets
    for (int other = 0; other < CFG.NumSets; other++) begin
      if (other == set) continue;
      for (int index = 0; index < 2; index++) begin
        background.push_back(fresh(other));
        push_load(agent, background[$]);
        agent = (agent + 1) % NumAgents;
      end
    end
    settle();

    // The top way drains on occupancy alone
    apb_write_reg(RegCtrl, 32'h4);
    wait_power_off(top_way, 1'b1, 20000, "automatic drain before the victims");
    apb_poll(RegStatus, StatusInitDone, StatusFlushBusy | StatusDrainBusy | StatusWayInitBusy | StatusInitDone, 5000);
    apb_read(RegWayEnable, enabled);
    tb_check(enabled == lower, $sformatf("WAY_ENABLE %0h after the drain on occupancy", enabled));
    for (int way = 0; way < top_way; way++) begin
      hot.push_back(fresh(set));
      load(agent, hot[$]);
      agent = (agent + 1) % NumAgents;
    end

    // Victims in the full set, with power-good held back
    counter_read(CounterWayEnables, enables_before);
    dhn_tb_top.power_hold[top_way] = 1'b1;
    power_events.delete();
    start = cycle;
    while (enabled != AllWays && cycle - start < 4 * VictimWindow) begin
      victim_step(set, agent, hot, victim);
      victims += victim;
      apb_read(RegWayEnable, enabled);
      apb_read(RegOccupancy, occupancy);
      tb_check(occupancy < CFG.NumSets * top_way, $sformatf("OCCUPANCY %0d is not below LOW_WM x E", occupancy));
    end
    $display("automatic ways under victims: WAY_ENABLE %0h after %0d victims in %0d cycles", enabled, victims,
             cycle - start);
    tb_check(enabled == AllWays, $sformatf("WAY_ENABLE %0h after %0d victims with VICTIM_WM %0d", enabled, victims,
                                           VictimsToEnable));
    tb_check(victims >= VictimsToEnable, $sformatf("way %0d came back after %0d victims", top_way, victims));

    // The same power-up as a software enable
    cycles(200);
    tb_check(dhn_tb_top.way_power_off[top_way] === 1'b0, $sformatf("way_power_off_o[%0d] still high", top_way));
    apb_read(RegWayStatus, data);
    tb_check(!data[top_way], $sformatf("WAY_STATUS %08h: way %0d enabled without power-good", data, top_way));
    apb_read(RegStatus, data);
    tb_check((data & StatusWayInitBusy) != 0, $sformatf("STATUS %08h: no WAY_INIT_BUSY while way %0d waits", data,
                                                       top_way));
    dhn_tb_top.power_hold[top_way] = 1'b0;
    start = cycle;
    while (!dhn_tb_top.way_power_good[top_way] && cycle - start < 4000) cycles(1);
    tb_check(dhn_tb_top.way_power_good[top_way], $sformatf("way %0d has no power-good", top_way));
    good_at = dhn_tb_top.edge_count;
    do begin
      apb_read(RegWayStatus, data);
    end while (!data[top_way] && dhn_tb_top.edge_count - good_at < 4000);
    enabled_at = dhn_tb_top.edge_count;
    tb_check(data == AllWays, $sformatf("WAY_STATUS %08h 4000 cycles after way %0d's power-good", data, top_way));
    tb_check(enabled_at - good_at >= 1 + WalkRows, $sformatf("way %0d enabled %0d cycles after its power-good rose",
                                                             top_way, enabled_at - good_at));
    counter_read(CounterWayEnables, enables_after);
    tb_check(enables_after == enables_before + 1, $sformatf("WAY_ENABLES counted %0d enables for one",
                                                            enables_after - enables_before));
    tb_check(power_events.size() == 1 && power_events[0].way == top_way && !power_events[0].off,
             $sformatf("%0d power events while victims came, expected way %0d powering on", power_events.size(),
                       top_way));

    // No victims now, and occupancy stays within NumSets of its level at the
    // enable, so the floor keeps the way on
    apb_read(RegOccupancy, occupancy);
    tb_check(occupancy < CFG.NumSets * CFG.NumWays, $sformatf("OCCUPANCY %0d would not drain on the watermark",
                                                              occupancy));
    power_events.delete();
    cycles(3 * VictimWindow);
    for (int index = 0; index < CFG.NumSets / 2; index++) begin
      for (int each = 0; each < NumAgents; each++) push_evict(each, background[index]);
    end
    settle();
    cycles(2 * VictimWindow);
    apb_read(RegWayEnable, enabled);
    apb_read(RegOccupancy, data);
    $display("automatic ways after the victims: WAY_ENABLE %0h, OCCUPANCY %0d against %0d at the enable", enabled,
             data, occupancy);
    tb_check(enabled == AllWays && power_events.size() == 0,
             $sformatf("way %0d drained again with OCCUPANCY %0d, %0d at its enable", top_way, data, occupancy));

    // Once occupancy has fallen NumSets entries, the way drains again
    clean(background);
    clean(hot);
    apb_read(RegOccupancy, data);
    tb_check(data + CFG.NumSets <= occupancy, $sformatf("OCCUPANCY %0d after the evictions, %0d at the enable", data,
                                                        occupancy));
    wait_power_off(top_way, 1'b1, 3 * VictimWindow, "drain once occupancy fell");
    apb_read(RegWayEnable, enabled);
    tb_check(enabled == lower, $sformatf("WAY_ENABLE %0h once occupancy fell", enabled));

    apb_write_reg(RegCtrl, 32'h0);
    apb_write_reg(RegVictimWm, 32'h10);
    apb_write_reg(RegWayEnable, AllWays);
    apb_poll(RegWayStatus, AllWays, '1, 5000);
    quiet_check("after victims brought a way back");
  endtask

  // Drain of a way that holds a damaged wide entry, by software and in
  // automatic mode. The drain must take the way's clean entries, put its
  // WAY_ENABLE bit back, leave the damaged entry and its register alone, and
  // the agent that holds the line Modified must still serve it afterwards.
  localparam logic [ApbAddrW-1:0] RegDamagedWays = 12'h02C;
  localparam logic [ApbDataW-1:0] StatusWalkDamaged = 32'h10;
  localparam logic [ApbDataW-1:0] StatusWalkBusy = StatusFlushBusy | StatusDrainBusy | StatusWayInitBusy;

  function automatic int way_of(int set);
    for (int way = 0; way < CFG.NumWays; way++) if (u_invariants.narrow_valid(set, way)) return way;
    return -1;
  endfunction

  // Another agent reads the line, which takes the damaged-entry flow and gets
  // the owner's data, and a third one then writes it
  task automatic read_damaged_line(int owner, line_t line, string when);
    int reader = (owner + 1) % NumAgents;
    longint broadcasts_before = ref_model::broadcasts;
    longint reads_before = agent_stats[reader].reads_checked;
    load(reader, line);
    tb_check(ref_model::broadcasts > broadcasts_before, $sformatf("%s: the read of line %0h was not broadcast", when,
                                                                  line));
    tb_check(agent_stats[reader].reads_checked > reads_before && agent_holds(reader, line),
             $sformatf("%s: agent %0d has no checked copy of line %0h", when, reader, line));
    store((owner + 2) % NumAgents, line);
    load(owner, line);
    check_invariants(when);
  endtask

  task automatic damaged_drain_software();
    int owner = 0;
    int set = $urandom_range(CFG.NumSets - 1, 0);
    line_t line;
    line_t others[$];
    int way;
    logic [ApbDataW-1:0] data;
    restart();
    fixed_mesh(2);
    line = fresh(set);
    damage_entry(owner, line, 1'b1);
    way = way_of(set);
    tb_check(way >= 0, $sformatf("line %0h has no valid way in set %0d", line, set));
    for (int other = 0; other < CFG.NumSets; other++) begin
      if (other == set) continue;
      others.push_back(fresh(other));
      load(1 % NumAgents, others[$]);
    end
    $display("damaged drain: line %0h in set %0d way %0d, way holds %0d entries", line, set, way, way_entries(way));

    power_events.delete();
    apb_write_reg(RegWayEnable, AllWays & ~(32'h1 << way));
    cycles(8);
    apb_poll(RegStatus, StatusInitDone, StatusWalkBusy | StatusInitDone, 5000);
    apb_read(RegWayEnable, data);
    tb_check(data == AllWays, $sformatf("software drain of damaged way %0d: WAY_ENABLE %0h", way, data));
    apb_read(RegWayStatus, data);
    tb_check(data == AllWays, $sformatf("software drain of damaged way %0d: WAY_STATUS %08h", way, data));
    apb_read(RegDamagedWays, data);
    tb_check(data == (32'h1 << way), $sformatf("software drain of damaged way %0d: WAY_DAMAGED %0h", way, data));
    apb_read(RegStatus, data);
    tb_check((data & StatusWalkDamaged) != 0, $sformatf("software drain of damaged way %0d: STATUS %08h", way, data));
    tb_check(power_events.size() == 0, $sformatf("the damaged way %0d changed power", way));
    wait_slice_quiet("software drain of a damaged way");
    tb_check(way_entries(way) == 1 && u_invariants.narrow_valid(set, way),
             $sformatf("way %0d holds %0d entries after its drain, expected the damaged one", way, way_entries(way)));
    tb_check(line_covered(line), $sformatf("line %0h lost its region register in the drain", line));
    tb_check(holders.exists(line) && holders[line].dirty[owner], $sformatf("agent %0d lost line %0h", owner, line));
    read_damaged_line(owner, line, "after a software drain of a damaged way");
    fixed_mesh(1);
  endtask

  // The damaged entry goes to the top way, the one automatic mode drains
  // first, by filling the other ways of its set and then emptying them.
  // Every other way is then drained in turn down to MIN_WAYS = 1.
  task automatic damaged_drain_automatic();
    int owner = 0;
    int set = $urandom_range(CFG.NumSets - 1, 0);
    int top_way = CFG.NumWays - 1;
    line_t line;
    line_t fillers[$];
    logic [ApbDataW-1:0] data;
    restart();
    fixed_mesh(2);
    line = fresh(set);
    for (int way = 0; way < top_way; way++) begin
      fillers.push_back(fresh(set));
      load(1 % NumAgents, fillers[$]);
    end
    damage_entry(owner, line, 1'b1);
    clean(fillers);
    tb_check(way_of(set) == top_way, $sformatf("line %0h went to way %0d of set %0d", line, way_of(set), set));
    apb_write_reg(RegLowWm, CFG.NumSets);
    apb_write_reg(RegHighWm, 4 * CFG.NumSets);
    apb_write_reg(RegMinWays, 1);

    power_events.delete();
    apb_write_reg(RegCtrl, 32'h4);
    apb_poll(RegWayEnable, 32'h1 << top_way, AllWays, 5000);
    apb_poll(RegStatus, StatusInitDone, StatusWalkBusy | StatusInitDone, 5000);
    cycles(2 * VictimWindow);
    apb_read(RegWayEnable, data);
    tb_check(data == (32'h1 << top_way), $sformatf("automatic drains over damaged way %0d: WAY_ENABLE %0h", top_way,
                                                  data));
    apb_read(RegWayStatus, data);
    tb_check(data == (32'h1 << top_way), $sformatf("automatic drains over damaged way %0d: WAY_STATUS %08h", top_way,
                                                  data));
    apb_read(RegDamagedWays, data);
    tb_check(data == (32'h1 << top_way), $sformatf("automatic drains over damaged way %0d: WAY_DAMAGED %0h", top_way,
                                                  data));
    tb_check(powered_off_downward(top_way - 1, top_way) && dhn_tb_top.way_power_off[top_way] === 1'b0,
             $sformatf("automatic drains over damaged way %0d: %0d power events", top_way, power_events.size()));
    tb_check(u_invariants.narrow_valid(set, top_way) && line_covered(line),
             $sformatf("the damaged entry of line %0h left way %0d", line, top_way));

    // Every way back, with their way init walks, before the line is read
    apb_write_reg(RegCtrl, 32'h0);
    apb_write_reg(RegWayEnable, AllWays);
    apb_poll(RegWayStatus, AllWays, '1, 5000);
    tb_check(u_invariants.narrow_valid(set, top_way), $sformatf("way %0d lost its damaged entry to a way init",
                                                                top_way));
    read_damaged_line(owner, line, "after automatic drains beside a damaged way");
    fixed_mesh(1);
  endtask

  // A flush that meets the damaged entry keeps it and its register, takes
  // every other entry, and leaves every way enabled
  task automatic test_flush_damaged();
    int owner = 0;
    int reader = 1 % NumAgents;
    int set = $urandom_range(CFG.NumSets - 1, 0);
    line_t line;
    line_t others[$];
    int way;
    int unsigned entries = 0;
    logic [ApbDataW-1:0] data;
    restart();
    fixed_mesh(2);
    line = fresh(set);
    damage_entry(owner, line, 1'b1);
    way = way_of(set);
    tb_check(way >= 0, $sformatf("line %0h has no valid way in set %0d", line, set));
    for (int other = 0; other < CFG.NumSets; other++) begin
      if (other == set) continue;
      others.push_back(fresh(other));
      load(reader, others[$]);
    end
    $display("damaged flush: line %0h in set %0d way %0d", line, set, way);

    // Flush of a quiet slice
    power_events.delete();
    run_flush("flush over a damaged entry");
    apb_read(RegDamagedWays, data);
    tb_check(data == (32'h1 << way), $sformatf("flush over damaged way %0d: WAY_DAMAGED %0h", way, data));
    apb_read(RegStatus, data);
    tb_check((data & StatusWalkDamaged) != 0, $sformatf("flush over damaged way %0d: STATUS %08h", way, data));
    apb_read(RegWayEnable, data);
    tb_check(data == AllWays, $sformatf("flush over damaged way %0d: WAY_ENABLE %0h", way, data));
    tb_check(power_events.size() == 0, "a way changed power in the flush");
    wait_slice_quiet("flush over a damaged entry");

    // Only the damaged entry and its register remain
    for (int each_way = 0; each_way < CFG.NumWays; each_way++) entries += way_entries(each_way);
    tb_check(entries == 1 && u_invariants.narrow_valid(set, way),
             $sformatf("%0d entries after the flush, expected the damaged one in set %0d way %0d", entries, set, way));
    tb_check(regions_in_use() == 1 && line_covered(line),
             $sformatf("%0d region registers in use after the flush, expected the damaged entry's", regions_in_use()));
    foreach (others[index]) begin
      tb_check(!agent_holds(reader, others[index]), $sformatf("agent %0d kept line %0h over the flush", reader,
                                                              others[index]));
    end
    tb_check(holders.exists(line) && holders[line].dirty[owner], $sformatf("agent %0d lost line %0h", owner, line));
    check_invariants("after a flush over a damaged entry");

    read_damaged_line(owner, line, "after a flush over a damaged entry");
    fixed_mesh(1);
    restart();
  endtask

  // Only power-offs, from first_way down, count of them
  function automatic bit powered_off_downward(int first_way, int count);
    int expected_way = first_way;
    foreach (power_events[index]) begin
      if (!power_events[index].off || power_events[index].way != expected_way) return 1'b0;
      expected_way--;
    end
    return first_way - expected_way == count;
  endfunction

  task automatic test_drain_damaged();
    damaged_drain_software();
    damaged_drain_automatic();
    restart();
  endtask

  task automatic run_closure(input string name, output bit known);
    known = 1'b1;
    // One fork per test, as in run()
    case (name)
      "region_freed": fork test_region_freed(); join
      "snoop_crossing": fork test_snoop_crossing(); join
      "auto_victims": fork test_auto_victims(); join
      "auto_victims_enable": fork test_auto_victims_enable(); join
      "drain_damaged": fork test_drain_damaged(); join
      "flush_damaged": fork test_flush_damaged(); join
      default: known = 1'b0;
    endcase
  endtask
