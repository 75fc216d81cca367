// Request queue, CompAck table and set hash tests (included in dhn_top_tests)

  localparam int unsigned AgentEntries = CFG.PocEntries - CFG.IoReservedEntries;

  // Port events
  typedef enum int {
    EvReq,
    EvRetry,
    EvCredit,
    EvGrant,
    EvCompAck,
    EvSnoop
  } port_event_e;

  typedef struct {
    port_event_e kind;
    longint at;
    int agent;
    int home_txn;
    line_t line;
  } port_event_t;

  port_event_t port_events[$];
  bit port_watch;

  always @(posedge clk) begin
    if (port_watch && dhn_tb_top.rst_n) begin
      if (dhn_tb_top.req_valid) begin
        port_events.push_back('{EvReq, cycle, int'(dhn_tb_top.req_flit.src), -1, addr_line(dhn_tb_top.req_flit.addr)});
      end
      if (dhn_tb_top.snp_valid) begin
        port_events.push_back('{EvSnoop, cycle, int'(dhn_tb_top.snp_flit.tgt), int'(dhn_tb_top.snp_flit.home_txn),
                                addr_line(dhn_tb_top.snp_flit.addr)});
      end
      if (dhn_tb_top.rsp_in_valid && dhn_tb_top.rsp_in_flit.op == RspCompAck) begin
        port_events.push_back('{EvCompAck, cycle, int'(dhn_tb_top.rsp_in_flit.node),
                                int'(dhn_tb_top.rsp_in_flit.home_txn), 0});
      end
      if (dhn_tb_top.rsp_out_valid) begin
        case (dhn_tb_top.rsp_out_flit.op)
          RspRetryAck: port_events.push_back('{EvRetry, cycle, int'(dhn_tb_top.rsp_out_flit.node), -1, 0});
          RspPCrdGrant: port_events.push_back('{EvCredit, cycle, int'(dhn_tb_top.rsp_out_flit.node), -1, 0});
          RspComp: begin
            if (dhn_tb_top.rsp_out_flit.state inside {StUC, StUD}) begin
              port_events.push_back('{EvGrant, cycle, int'(dhn_tb_top.rsp_out_flit.node),
                                      int'(dhn_tb_top.rsp_out_flit.home_txn), 0});
            end
          end
          default: ;
        endcase
      end
      if (dhn_tb_top.dat_out_valid && dhn_tb_top.dat_out_flit.op == DatCompData && !dhn_tb_top.dat_out_flit.beat) begin
        port_events.push_back('{EvGrant, cycle, int'(dhn_tb_top.dat_out_flit.node),
                                int'(dhn_tb_top.dat_out_flit.home_txn), 0});
      end
    end
  end

  function automatic void watch_ports();
    port_events.delete();
    port_watch = 1'b1;
  endfunction

  function automatic int unsigned events_of(port_event_e kind, int agent = -1, longint since = 0);
    int unsigned count = 0;
    foreach (port_events[index]) begin
      if (port_events[index].kind == kind && port_events[index].at >= since
          && (agent < 0 || port_events[index].agent == agent)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Cycle of the first event of a kind for an agent or a line, or -1
  function automatic longint first_event(port_event_e kind, int agent, longint since, line_t line = 0);
    foreach (port_events[index]) begin
      if (port_events[index].kind == kind && port_events[index].at >= since
          && (agent < 0 || port_events[index].agent == agent) && (line == 0 || port_events[index].line == line)) begin
        return port_events[index].at;
      end
    end
    return -1;
  endfunction

  function automatic int last_grant_txn();
    for (int index = port_events.size() - 1; index >= 0; index--) begin
      if (port_events[index].kind == EvGrant) return port_events[index].home_txn;
    end
    return -1;
  endfunction

  function automatic bit in_table(int home_txn);
    return home_txn >= int'(CompAckTxnBase) && home_txn < int'(CompAckTxnBase + CFG.CompAckSlots);
  endfunction

  function automatic void release_holds();
    for (int agent = 0; agent < NumAgents; agent++) begin
      hold_acks[agent] = 1'b0;
      hold_snoops[agent] = 1'b0;
      hold_dat_in[agent] = 1'b0;
    end
  endfunction

  task automatic wait_agents_idle(int first, int last, int unsigned limit, string what);
    int unsigned waited = 0;
    bit idle = 1'b0;
    while (!idle && waited < limit) begin
      cycles(1);
      waited++;
      idle = 1'b1;
      for (int agent = first; agent <= last; agent++) idle &= dhn_tb_top.agent_idle[agent];
    end
    tb_check(idle, $sformatf("%s: agents %0d to %0d still busy after %0d cycles", what, first, last, limit));
  endtask

  line_t queue_lines[$];
  int queue_set;

  // Lines spread evenly over the sets, so that no set fills with entries
  // whose CompAcks are held
  function automatic line_t spread_line();
    queue_set = (queue_set + 1) % CFG.NumSets;
    queue_lines.push_back(fresh(queue_set));
    return queue_lines[$];
  endfunction

  // Fill the CompAck table, the agents' entries and the queue, then send
  // extra requests from every agent. Every CompAck is held back, so nothing
  // frees. Which grants name a CompAck slot is not fixed, so we send one
  // request at a time until every agent entry waits for its CompAck, and
  // at least one grant must have named a slot. From there the counts are
  // exact: the queue takes ReqQueueDepth more without a RetryAck, and every
  // further request is retried.
  task automatic fill_queue(int unsigned extra, string when);
    int unsigned slot_grants = 0;
    int unsigned entry_grants = 0;
    int unsigned sent = 0;
    longint step;
    line_t left[$];

    // The agents first give up every line that earlier traffic left them.
    // Otherwise a load of the fill can need an Evict or a WriteBackFull to
    // make room, and a WriteBackFull keeps its entry while its WbData is
    // held with the CompAcks.
    foreach (holders[line]) left.push_back(line);
    clean(left);

    watch_ports();
    for (int agent = 0; agent < NumAgents; agent++) hold_acks[agent] = 1'b1;

    // CompAck slots and entries
    while (entry_grants < AgentEntries && sent < AgentEntries + CFG.CompAckSlots) begin
      int unsigned waited = 0;
      int unsigned grants_before = events_of(EvGrant);
      push_load(sent % NumAgents, spread_line());
      sent++;
      while (events_of(EvGrant) == grants_before && waited++ < 4000) cycles(1);
      if (events_of(EvGrant) == grants_before) break;
      if (in_table(last_grant_txn())) slot_grants++;
      else entry_grants++;
      cycles(20);
    end
    tb_check(entry_grants == AgentEntries && slot_grants != 0 && events_of(EvRetry) == 0,
             $sformatf("%s: %0d requests sent one at a time got %0d grants naming CompAck slots, %0d naming entries and %0d RetryAcks",
                       when, sent, slot_grants, entry_grants, events_of(EvRetry)));
    $display("%s: %0d of %0d held grants named CompAck slots", when, slot_grants, sent);

    // The queue
    step = cycle;
    for (int unsigned index = 0; index < CFG.ReqQueueDepth; index++) push_load(index % NumAgents, spread_line());
    cycles(300);
    tb_check(events_of(EvReq, -1, step) == CFG.ReqQueueDepth && events_of(EvRetry) == 0,
             $sformatf("%s: %0d REQ flits and %0d RetryAcks for %0d requests into an empty queue", when,
                       events_of(EvReq, -1, step), events_of(EvRetry), CFG.ReqQueueDepth));
    tb_check(events_of(EvGrant, -1, step) == 0 && events_of(EvSnoop, -1, step) == 0,
             $sformatf("%s: a queued request was served with every entry waiting for a CompAck", when));

    // Beyond the queue. An agent near its capacity sends an Evict or a
    // WriteBackFull to make room for its load, and that request is retried
    // too, so we count the REQ flits rather than the loads.
    step = cycle;
    for (int unsigned index = 0; index < extra; index++) begin
      for (int agent = 0; agent < NumAgents; agent++) push_load(agent, spread_line());
    end
    cycles(300 + 20 * extra * NumAgents);
    tb_check(events_of(EvReq, -1, step) >= extra * NumAgents
             && events_of(EvRetry, -1, step) == events_of(EvReq, -1, step) && events_of(EvCredit, -1, step) == 0,
             $sformatf("%s: %0d RetryAcks and %0d PCrdGrants for %0d REQ flits (%0d loads) beyond a full queue", when,
                       events_of(EvRetry, -1, step), events_of(EvCredit, -1, step), events_of(EvReq, -1, step),
                       extra * NumAgents));
  endtask

  // Queue full: RetryAck, grants in round-robin order and every resend served
  task automatic test_queue_retry();
    int unsigned extra = arg_int("extra", 2);
    int unsigned rounds = arg_int("rounds", 2);
    for (int unsigned round = 0; round < rounds; round++) begin
      longint order_before = ref_model::grant_order_checks;
      longint rule_before = ref_model::queue_rule_checks;
      longint released;
      int grants[$];
      int unsigned out_of_turn = 0;
      agent_stats_t stats_before[NumAgents];
      foreach (stats_before[agent]) stats_before[agent] = agent_stats[agent];
      fixed_mesh(1 + round);
      fill_queue(extra, $sformatf("queue round %0d", round));

      released = cycle;
      release_holds();
      settle();
      foreach (port_events[index]) if (port_events[index].kind == EvCredit) grants.push_back(port_events[index].agent);
      tb_check(grants.size() == extra * NumAgents, $sformatf("%0d PCrdGrants for %0d RetryAcks", grants.size(),
                                                             extra * NumAgents));

      // Every agent was owed the same number of grants from the start, so
      // they must go round in agent order
      foreach (grants[index]) begin
        if (index != 0 && grants[index] != (grants[index-1] + 1) % NumAgents) out_of_turn++;
      end
      tb_check(out_of_turn == 0, $sformatf("PCrdGrants out of round-robin order: %0d of %0d (%s)", out_of_turn,
                                           grants.size(), agent_list(grants)));
      for (int agent = 0; agent < NumAgents; agent++) begin
        tb_check(agent_stats[agent].retries - stats_before[agent].retries == extra
                 && agent_stats[agent].outstanding == 0,
                 $sformatf("agent %0d: %0d RetryAcks, %0d requests still open after the release", agent,
                           agent_stats[agent].retries - stats_before[agent].retries, agent_stats[agent].outstanding));
      end
      tb_check(ref_model::queue_rule_checks - rule_before == extra * NumAgents,
               "the model did not check every RetryAck against the queue");
      tb_check(ref_model::grant_order_checks > order_before, "the model checked no grant order");
      $display("queue round %0d: %0d RetryAcks, grants in order %s, done %0d cycles after the release", round,
               extra * NumAgents, agent_list(grants), cycle - released);
      u_invariants.check($sformatf("after queue round %0d", round));
      clean(queue_lines);
      queue_lines.delete();
    end
    port_watch = 1'b0;
    fixed_mesh(1);
  endtask

  function automatic string agent_list(int agents[$]);
    string text = "";
    foreach (agents[index]) text = {text, (index == 0) ? "" : " ", $sformatf("%0d", agents[index])};
    return text;
  endfunction

  // A request of a line whose grant waits for its CompAck, in the CompAck
  // table or in its entry. The second agent's request must be served only
  // after that CompAck, so its snoop and its grant come later. The CompAck
  // goes a swept number of cycles after the second request is sent.
  task automatic compack_order_case(int variant, int unsigned release_after);
    line_t line = fresh();
    int first = 0;
    int second = 1 % NumAgents;
    int other = 2 % NumAgents;
    int unsigned waited = 0;
    longint sent;
    longint request;
    longint ack;
    longint snooped;
    longint served;
    int grant_txn = -1;

    // CleanUnique starts from a line shared with another agent
    if (variant == 2) make_shared(line, first, other);
    watch_ports();
    hold_acks[first] = 1'b1;
    case (variant)
      0: push_load(first, line);
      1: push_read_unique(first, line);
      2: push_store(first, line, 0, {$urandom, $urandom});
      default: push_store_full(first, line, {$urandom, $urandom});
    endcase
    while (events_of(EvGrant, first) == 0 && waited++ < 5000) cycles(1);
    foreach (port_events[index]) begin
      if (port_events[index].kind == EvGrant && port_events[index].agent == first) grant_txn = port_events[index].home_txn;
    end
    tb_check(grant_txn >= 0, $sformatf("variant %0d: the first request got no grant", variant));
    slot_cases += in_table(grant_txn);
    cycles(20);

    sent = cycle;
    push_load(second, line);
    cycles(release_after);
    hold_acks[first] = 1'b0;
    settle();
    request = first_event(EvReq, second, sent, line);
    ack = first_event(EvCompAck, first, sent);
    snooped = first_event(EvSnoop, -1, sent, line);
    served = first_event(EvGrant, second, sent);
    tb_check(request >= 0 && ack >= 0 && (snooped >= 0 || served >= 0),
             $sformatf("variant %0d, release after %0d: REQ %0d, CompAck %0d, snoop %0d, grant %0d", variant,
                       release_after, request, ack, snooped, served));

    // A forwarded grant leaves from the owner, so the snoop alone shows it
    tb_check((snooped < 0 || snooped > ack) && (served < 0 || served > ack),
             $sformatf("variant %0d, release after %0d: second request's snoop in cycle %0d and grant in cycle %0d, CompAck for the first in cycle %0d",
                       variant, release_after, snooped, served, ack));
    port_watch = 1'b0;
    clean('{line});
  endtask

  int unsigned slot_cases;

  // Which grants name a slot is not fixed, but on an idle slice some must
  task automatic test_compack_order();
    int unsigned delays[$] = '{0, 1, 2, 3, 4, 5, 6, 8, 10, 13, 20, 40, 150};
    int unsigned cases = 0;
    slot_cases = 0;
    fixed_mesh(1);
    for (int variant = 0; variant < 4; variant++) begin
      foreach (delays[index]) begin
        compack_order_case(variant, delays[index]);
        cases++;
      end
    end
    $display("CompAck order: the first grant named a CompAck slot in %0d of %0d cases", slot_cases, cases);
    tb_check(slot_cases != 0, "no grant to an idle slice named a CompAck slot");
    u_invariants.check("after requests behind CompAck slots");
  endtask

  // More CompAcks held back than the table has slots. One agent sends
  // ReadShared and MakeUnique in turn, so that both CompData and Comp find
  // slots, one at a time until every slot is named by a grant, and then
  // a few more that keep their entries. No two owed grants may name one
  // slot or entry, which the model checks. Other agents' traffic then runs
  // to the end with every slot held, so each of its grants names an entry,
  // and after the release the table is used again.
  task automatic test_compack_full();
    int unsigned over = arg_int("over", 3);
    int holder = 0;
    line_t lines[$];
    int unsigned slot_grants = 0;
    int unsigned entry_grants = 0;
    int unsigned slot_uses = 0;
    longint traffic_start;
    longint released;
    watch_ports();
    fixed_mesh(2);

    // Held CompAcks, one agent
    hold_acks[holder] = 1'b1;
    while ((slot_grants < CFG.CompAckSlots || entry_grants < over) && entry_grants < AgentEntries / 2) begin
      int unsigned waited = 0;
      int unsigned grants_before = events_of(EvGrant);
      lines.push_back(fresh(lines.size() % CFG.NumSets));
      if (lines.size() % 2 != 0) push_load(holder, lines[$]);
      else push_store_full(holder, lines[$], {$urandom, $urandom});
      while (events_of(EvGrant) == grants_before && waited++ < 4000) cycles(1);
      if (events_of(EvGrant) == grants_before) break;
      if (in_table(last_grant_txn())) slot_grants++;
      else entry_grants++;
      cycles(20);
    end
    tb_check(slot_grants == CFG.CompAckSlots && entry_grants >= over,
             $sformatf("%0d held CompAcks: %0d grants named CompAck slots and %0d named entries, %0d slots in the table",
                       lines.size(), slot_grants, entry_grants, CFG.CompAckSlots));

    // Traffic of the other agents with the table full
    traffic_start = cycle;
    dhn_tb_top.start_traffic(arg_int("ops", 200), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    traffic[holder].enable = 1'b0;
    wait_agents_idle(1, NumAgents - 1, 400000, "traffic beside a full CompAck table");
    foreach (port_events[index]) begin
      if (port_events[index].kind == EvGrant && port_events[index].at >= traffic_start && in_table(port_events[index].home_txn)) begin
        tb_error($sformatf("agent %0d's grant in cycle %0d names CompAck slot %0d while every slot is held",
                           port_events[index].agent, port_events[index].at, port_events[index].home_txn));
        break;
      end
    end
    tb_check(events_of(EvGrant, -1, traffic_start) != 0, "the other agents were granted nothing beside a full table");
    foreach (lines[index]) tb_check(agent_holds(holder, lines[index]), "a held line was lost during the traffic");

    // Release, then traffic on every agent
    released = cycle;
    release_holds();
    settle();
    dhn_tb_top.start_traffic(arg_int("ops", 200), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    settle();
    foreach (port_events[index]) begin
      if (port_events[index].kind == EvGrant && port_events[index].at >= released) slot_uses += in_table(port_events[index].home_txn);
    end
    tb_check(slot_uses != 0, "no grant named a CompAck slot after the held CompAcks were released");
    port_watch = 1'b0;
    u_invariants.check("after a full CompAck table");
    clean(lines);
  endtask

  // Reset with the queue, the entries and the CompAck table occupied and
  // grants owed, once with everything held and once with the CompAcks just
  // released. After each reset an APB read is set up in cycle 1 and the
  // first REQ flit follows the first REQ credit. A last fill shows the reset
  // left no slot, entry or reservation behind.
  // Each fill starts from empty caches. With caches left full by the traffic
  // between resets, an agent sometimes wrote back a dirty line to make room
  // for a load of the fill, and because the WbData is held with the CompAcks
  // that WriteBackFull kept its POC entry. The last load of the fill then
  // found no entry, every count after it was off by one, and that load could
  // complete before the held answers were counted into the completion bound.
  task automatic test_reset_queue();
    logic [ApbDataW-1:0] data;
    for (int round = 0; round < 2; round++) begin
      fill_queue(1, $sformatf("before reset %0d", round));
      if (round == 1) begin
        release_holds();
        cycles($urandom_range(12, 2));
      end
      port_watch = 1'b0;
      dhn_tb_top.reset_system($urandom_range(12, 4));
      release_holds();
      queue_lines.delete();
      dhn_tb_top.start_traffic(arg_int("ops", 60), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
      apb_read(RegId, data);
      tb_check(dhn_tb_top.u_apb.last_wait_states == 1 && data == 32'h4448_4E00,
               $sformatf("reset %0d: ID read from cycle 1 after reset: %08h after %0d wait states", round, data,
                         dhn_tb_top.u_apb.last_wait_states));
      dhn_tb_top.wait_ready();
      cycles(4);
      tb_check(dhn_tb_top.first_req_flit == dhn_tb_top.first_req_credit + 1,
               $sformatf("reset %0d: first REQ flit in cycle %0d, first REQ credit in cycle %0d", round,
                         dhn_tb_top.first_req_flit, dhn_tb_top.first_req_credit));
      settle();
      u_invariants.check($sformatf("after reset %0d with the queue full", round));
    end
    queue_lines.delete();
    fill_queue(1, "after the resets");
    release_holds();
    settle();
    port_watch = 1'b0;
    u_invariants.check("after a fill following the resets");
  endtask

  // Count of distinct index bits, PA[20:9] at full size, among lines
  function automatic int unsigned plain_sets(line_t lines[$]);
    bit seen[int];
    foreach (lines[index]) seen[int'(lines[index] % CFG.NumSets)] = 1'b1;
    return seen.size();
  endfunction

  function automatic int unsigned lines_held(line_t lines[$]);
    int unsigned count = 0;
    foreach (lines[index]) count += holders.exists(lines[index]);
    return count;
  endfunction

  // A set filled with lines that only the hash puts together, then more
  // lines of it, each of which must push exactly one line out
  task automatic test_hash_set_fill();
    int unsigned sets = arg_int("sets", 3);
    int unsigned victims = arg_int("victims", 3);
    for (int unsigned round = 0; round < sets; round++) begin
      int set = $urandom_range(CFG.NumSets - 1, 0);
      line_t lines[$];
      int unsigned valid_ways = 0;
      restart();
      fixed_mesh(2);
      for (int way = 0; way < CFG.NumWays; way++) begin
        lines.push_back(fresh(set));
        load(way % NumAgents, lines[$]);
      end
      tb_check(plain_sets(lines) > 1, $sformatf("the lines of set %0d share their index bits", set));
      for (int way = 0; way < CFG.NumWays; way++) valid_ways += u_invariants.narrow_valid(set, way);
      tb_check(valid_ways == CFG.NumWays, $sformatf("%0d of %0d ways of set %0d valid after as many of its lines",
                                                   valid_ways, CFG.NumWays, set));
      for (int unsigned index = 0; index < victims; index++) begin
        longint bi_before = ref_model::bi_checked;
        lines.push_back(fresh(set));
        load((index + 1) % NumAgents, lines[$]);
        ref_model::close_finished_bi();
        tb_check(lines_held(lines) == CFG.NumWays && ref_model::bi_checked == bi_before + 1,
                 $sformatf("set %0d with %0d of its lines loaded: %0d held, %0d BIs", set, lines.size(),
                           lines_held(lines), ref_model::bi_checked - bi_before));
        u_invariants.check($sformatf("after victim %0d of set %0d", index, set));
      end
      clean(lines);
    end
    fixed_mesh(1);
  endtask

  // Two lines of one set from two agents, reaching the REQ port back to
  // back, into a set that is empty, one way short of full, or full
  task automatic test_hash_pair();
    int unsigned adjacent = 0;
    int filler = 2 % NumAgents;
    int fills[3] = '{0, CFG.NumWays - 1, CFG.NumWays};
    foreach (fills[fill]) begin
      for (int gap = 0; gap < 3; gap++) begin
        for (int variant = 0; variant < 2; variant++) begin
          int set = $urandom_range(CFG.NumSets - 1, 0);
          line_t lines[$];
          line_t first_line;
          line_t second_line;
          longint first_at;
          longint second_at;
          int unsigned expected;
          fixed_mesh(1);
          for (int index = 0; index < fills[fill]; index++) begin
            lines.push_back(fresh(set));
            load(filler, lines[$]);
          end
          first_line = fresh(set);
          do second_line = fresh(set); while (plain_sets('{first_line, second_line}) < 2);
          lines.push_back(first_line);
          lines.push_back(second_line);
          watch_ports();
          if (variant == 0) push_load(0, first_line);
          else push_read_unique(0, first_line);
          cycles(gap);
          push_load(1, second_line);
          settle();
          first_at = first_event(EvReq, 0, 0, first_line);
          second_at = first_event(EvReq, 1, 0, second_line);
          if (first_at >= 0 && second_at >= 0 && second_at - first_at <= 1 && first_at - second_at <= 1) adjacent++;
          expected = (lines.size() < CFG.NumWays) ? lines.size() : CFG.NumWays;
          tb_check(agent_holds(1, second_line) && lines_held(lines) == expected,
                   $sformatf("set %0d, %0d lines before, gap %0d: second line held %0d, %0d of %0d lines held", set,
                             fills[fill], gap, agent_holds(1, second_line), lines_held(lines), expected));
          u_invariants.check($sformatf("after a pair of set %0d over %0d lines", set, fills[fill]));
          port_watch = 1'b0;
          clean(lines);
        end
      end
    end
    $display("hash pairs: %0d of 18 reached the REQ port in consecutive cycles", adjacent);
    tb_check(adjacent != 0, "no pair of one set reached the REQ port in consecutive cycles");
  endtask

  task automatic run_queue(input string name, output bit known);
    known = 1'b1;
    // One fork per test, as in run()
    case (name)
      "queue_retry": fork test_queue_retry(); join
      "compack_order": fork test_compack_order(); join
      "compack_full": fork test_compack_full(); join
      "reset_queue": fork test_reset_queue(); join
      "hash_set_fill": fork test_hash_set_fill(); join
      "hash_pair": fork test_hash_pair(); join
      default: known = 1'b0;
    endcase
  endtask
