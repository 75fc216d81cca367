// Hand-off of reads to the CompAck table (included in dhn_top_tests)

  // Memory port and slice answers
  typedef struct {
    longint at;
    bit read;
    line_t line;
  } mem_event_t;

  typedef struct {
    longint at;
    int agent;
    rsp_op_e op;
    line_state_e state;
  } answer_event_t;

  typedef struct {
    longint at;
    int agent;
    int home_txn;
    resp_err_e err;
  } data_event_t;

  mem_event_t mem_events[$];
  answer_event_t answer_events[$];
  data_event_t data_events[$];
  line_t mem_write_line[int];
  longint mem_write_issued[line_t];
  bit handoff_watch;

  // B of the next write held back: armed at its AW, released one cycle after its last W
  line_t slow_b_line;
  bit slow_b_armed;
  bit slow_b_writing;
  int unsigned slow_b_pending;
  int unsigned slow_b_after;

  always @(posedge clk) begin
    if (handoff_watch && dhn_tb_top.rst_n) begin
      if (dhn_tb_top.mem_req.ar_valid && dhn_tb_top.mem_rsp.ar_ready) begin
        mem_events.push_back('{cycle, 1'b1, addr_line(dhn_tb_top.mem_req.ar.addr)});
      end
      if (dhn_tb_top.mem_req.aw_valid && dhn_tb_top.mem_rsp.aw_ready) begin
        mem_write_line[int'(dhn_tb_top.mem_req.aw.id)] = addr_line(dhn_tb_top.mem_req.aw.addr);
        mem_write_issued[addr_line(dhn_tb_top.mem_req.aw.addr)] = cycle;
        if (slow_b_armed && addr_line(dhn_tb_top.mem_req.aw.addr) == slow_b_line) slow_b_writing = 1'b1;
      end
      if (dhn_tb_top.mem_rsp.b_valid && dhn_tb_top.mem_req.b_ready
          && mem_write_line.exists(int'(dhn_tb_top.mem_rsp.b.id))) begin
        mem_events.push_back('{cycle, 1'b0, mem_write_line[int'(dhn_tb_top.mem_rsp.b.id)]});
        mem_write_line.delete(int'(dhn_tb_top.mem_rsp.b.id));
      end
      if (dhn_tb_top.rsp_out_valid && dhn_tb_top.rsp_out_flit.op inside {RspComp, RspWbGrant}) begin
        answer_events.push_back('{cycle, int'(dhn_tb_top.rsp_out_flit.node), dhn_tb_top.rsp_out_flit.op,
                                  dhn_tb_top.rsp_out_flit.state});
      end
      if (dhn_tb_top.dat_out_valid && dhn_tb_top.dat_out_flit.op == DatCompData && !dhn_tb_top.dat_out_flit.beat) begin
        data_events.push_back('{cycle, int'(dhn_tb_top.dat_out_flit.node), int'(dhn_tb_top.dat_out_flit.home_txn),
                                dhn_tb_top.dat_out_flit.err});
      end
    end

    // The memory model takes its latency at the last W beat, so we change it
    // only on the edge after that beat
    if (slow_b_pending != 0) begin
      slow_b_pending--;
      if (slow_b_pending == 0) dhn_tb_top.u_mem.fixed_latency = slow_b_after;
    end
    if (slow_b_writing && dhn_tb_top.mem_req.w_valid && dhn_tb_top.mem_rsp.w_ready && dhn_tb_top.mem_req.w.last) begin
      slow_b_writing = 1'b0;
      slow_b_armed = 1'b0;
      slow_b_pending = 1;
    end
  end

  function automatic void watch_handoff();
    watch_ports();
    mem_events.delete();
    answer_events.delete();
    data_events.delete();
    mem_write_line.delete();
    mem_write_issued.delete();
    handoff_watch = 1'b1;
  endfunction

  function automatic void stop_watch();
    port_watch = 1'b0;
    handoff_watch = 1'b0;
  endfunction

  function automatic longint first_mem(bit read, line_t line, longint since);
    foreach (mem_events[index]) begin
      if (mem_events[index].read == read && mem_events[index].line == line && mem_events[index].at >= since) begin
        return mem_events[index].at;
      end
    end
    return -1;
  endfunction

  function automatic longint first_answer(int agent, longint since);
    foreach (answer_events[index]) begin
      if (answer_events[index].agent == agent && answer_events[index].at >= since) return answer_events[index].at;
    end
    return -1;
  endfunction

  function automatic int first_data(int agent, longint since);
    foreach (data_events[index]) if (data_events[index].agent == agent && data_events[index].at >= since) return index;
    return -1;
  endfunction

  // Earliest snoop of the line or grant to the agent after a cycle
  function automatic longint first_service(int agent, line_t line, longint since);
    longint snooped = first_event(EvSnoop, -1, since, line);
    longint granted = first_event(EvGrant, agent, since);
    if (snooped < 0) return granted;
    if (granted < 0) return snooped;
    return (snooped < granted) ? snooped : granted;
  endfunction

  // Way of a line in the directory, or -1. The wide word keeps the unhashed
  // tag in its low bits.
  localparam int unsigned TagBits = tag_w(CFG);

  function automatic int line_way(line_t line);
    int set = line_set(line);
    for (int way = 0; way < int'(CFG.NumWays); way++) begin
      logic [127:0] word = u_invariants.wide_word(set, way);
      if (u_invariants.narrow_valid(set, way) && line_in_set(line_t'(word[TagBits-1:0]) << SetW, set, SetW) == line) begin
        return way;
      end
    end
    return -1;
  endfunction

  // Evicts from every agent but one, waiting only for those agents
  task automatic evict_except(line_t lines[$], int kept);
    foreach (lines[index]) for (int agent = 0; agent < NumAgents; agent++) if (agent != kept) push_evict(agent, lines[index]);
    for (int agent = 0; agent < NumAgents; agent++) if (agent != kept) wait_agents_idle(agent, agent, 40000, "evicts");
    cycles(100);
  endtask

  task automatic wait_agent_idle(int agent, int unsigned limit, string what);
    wait_agents_idle(agent, agent, limit, what);
  endtask

  // A later request meets a read whose memory read has issued. Memory takes
  // 200 cycles and A's CompData waits in the mesh, so the second request
  // arrives before the read data (delay 5 and 60), while the CompData waits
  // (delay 240), or before the AR (delay 0). Nothing of the line may leave
  // for it until A's CompAck, and its snoop reaches A only after A's data.
  task automatic sleep_case(int variant, int unsigned delay);
    line_t line = fresh();
    int a = 0;
    int b = 1;
    int home_txn;
    int handle = -1;
    longint sent;
    longint ack;
    longint served;
    longint snooped;
    resp_err_e resp;
    logic [7:0] bytes[$];
    string what = $sformatf("sleep variant %0d, delay %0d", variant, delay);

    watch_handoff();
    fixed_mesh(1);
    dhn_tb_top.u_mem.fixed_latency = 200;
    hold_dat_in[a] = 1'b1;
    sent = cycle;
    push_load(a, line);
    cycles(delay);
    case (variant)
      0: push_load(b, line);
      1: push_read_unique(b, line);
      2: push_store_full(b, line, {$urandom, $urandom});
      default: handle = io_read_submit(0, line);
    endcase
    wait_grant(a, sent, home_txn);
    tb_check(in_table(home_txn), $sformatf("%s: A's CompData on an idle slice names home_txn %0d", what, home_txn));
    cycles(150);
    tb_check(first_event(EvSnoop, -1, sent, line) < 0 && first_event(EvGrant, b, sent) < 0,
             $sformatf("%s: the line was snooped or granted while A's CompData waited", what));
    dhn_tb_top.u_mem.fixed_latency = 1;
    hold_dat_in[a] = 1'b0;
    if (handle >= 0) io_wait(handle, resp, bytes);
    settle();
    ack = first_event(EvCompAck, a, sent);
    snooped = first_event(EvSnoop, a, sent, line);
    served = first_service(b, line, sent);
    tb_check(ack >= 0 && snooped > ack && (variant == 3 || served > ack),
             $sformatf("%s: A's CompAck in cycle %0d, snoop to A in cycle %0d, first service of B in cycle %0d", what,
                       ack, snooped, served));
    if (variant < 3) begin
      tb_check(agent_holds(b, line) && (variant != 0 || agent_holds(a, line)) && (variant == 0 || !agent_holds(a, line)),
               $sformatf("%s: A holds %0d, B holds %0d", what, agent_holds(a, line), agent_holds(b, line)));
    end else begin
      tb_check(resp == RespOkay && agent_holds(a, line), $sformatf("%s: I/O read resp %0d, A holds %0d", what, resp,
                                                                     agent_holds(a, line)));
    end
    stop_watch();
    dhn_tb_top.u_mem.fixed_latency = 0;
    clean('{line});
  endtask

  task automatic test_handoff_sleep();
    int unsigned delays[4] = '{0, 5, 60, 240};
    for (int variant = 0; variant < 4; variant++) begin
      foreach (delays[index]) sleep_case(variant, delays[index]);
    end
    u_invariants.check("after requests behind handed-off reads");
  endtask

  // The requester's own Evict or WriteBackFull overtakes its CompAck in the
  // mesh. It must be served after the CompAck, as a request of a holder.
  // Variants: ReadShared on I then Evict, ReadUnique then WriteBackFull,
  // ReadShared on S then Evict.
  task automatic own_request_case(int variant);
    line_t line = fresh();
    int a = 0;
    int b = 2;
    int seen = 0;
    longint sent;
    longint request = -1;
    longint ack;
    longint answered = -1;
    string row = (variant == 1) ? "WriteBackFull owner" : "Evict holder";
    longint rows_before;
    string what = $sformatf("own request variant %0d", variant);

    if (variant == 2) begin
      make_shared(line, a, b);
      push_evict(a, line);
      settle();
    end
    rows_before = row_count(row);
    watch_handoff();
    fixed_mesh(1);
    dhn_tb_top.u_mesh.rsp_delay[a] = 80;
    sent = cycle;
    if (variant == 1) push_store(a, line, 8, {$urandom, $urandom});
    else push_load(a, line);
    push_evict(a, line);
    wait_agent_idle(a, 4000, what);
    dhn_tb_top.u_mesh.rsp_delay[a] = 0;
    settle();

    // The second REQ flit of the line is the Evict or WriteBackFull
    foreach (port_events[index]) begin
      if (port_events[index].kind == EvReq && port_events[index].agent == a && port_events[index].line == line
          && port_events[index].at >= sent && ++seen == 2) request = port_events[index].at;
    end
    ack = first_event(EvCompAck, a, sent);
    foreach (answer_events[index]) begin
      if (answered < 0 && answer_events[index].agent == a && answer_events[index].at >= sent
          && (variant == 1 ? answer_events[index].op == RspWbGrant
                           : answer_events[index].op == RspComp && answer_events[index].state == StI)) begin
        answered = answer_events[index].at;
      end
    end
    tb_check(request > 0 && ack > request,
             $sformatf("%s: the Evict or WriteBackFull reached the slice in cycle %0d, the CompAck in cycle %0d", what,
                       request, ack));
    tb_check(answered > ack, $sformatf("%s: answered in cycle %0d, CompAck in cycle %0d", what, answered, ack));
    tb_check(!agent_holds(a, line), $sformatf("%s: A still holds the line", what));
    expect_row(row, rows_before);
    tb_check(memory_line(line) === shadow_line(line), $sformatf("%s: memory %s", what,
                                                                dhn_ref_pkg::first_word_difference(memory_line(line),
                                                                                                   shadow_line(line))));
    stop_watch();
    clean('{line});
  endtask

  task automatic test_handoff_own_request();
    for (int round = 0; round < 3; round++) begin
      for (int variant = 0; variant < 3; variant++) own_request_case(variant);
    end
    u_invariants.check("after requests that overtook their own CompAck");
  endtask

  // CompAcks as close to the hand-off as the agents can make them: mesh
  // latency 1, memory latency 1 or 3, and another agent's request queued
  // behind at swept gaps. The earliest CompAck after its grant is printed.
  task automatic test_handoff_ack_cycle();
    int unsigned gaps[8] = '{0, 1, 2, 3, 4, 5, 6, 9};
    int unsigned latencies[2] = '{1, 3};
    longint closest = -1;
    int unsigned ordered = 0;
    int a = 0;
    int b = 1;
    int c = 2;
    int d = 3 % NumAgents;
    fixed_mesh(1);
    for (int op = 0; op < 4; op++) begin
      foreach (latencies[latency]) begin
        foreach (gaps[gap]) begin
          line_t line = fresh();
          longint sent;
          longint granted;
          longint ack;
          longint served;
          case (op)
            2: make_shared(line, a, c);
            3: make_owned(line, c, d);
            default: ;
          endcase
          dhn_tb_top.u_mem.fixed_latency = latencies[latency];
          watch_handoff();
          sent = cycle;
          case (op)
            0: push_load(a, line);
            1: push_store_full(a, line, {$urandom, $urandom});
            2: push_store(a, line, 0, {$urandom, $urandom});
            default: push_read_unique(a, line);
          endcase
          cycles(gaps[gap]);
          push_load(b, line);
          settle();
          granted = first_event(EvGrant, a, sent);
          ack = first_event(EvCompAck, a, sent);

          // With a small gap B's request can reach the slice first and be served first
          if (first_event(EvReq, b, sent, line) < first_event(EvReq, a, sent, line)) begin
            stop_watch();
            clean('{line});
            continue;
          end
          ordered++;
          served = first_event(EvSnoop, a, sent, line);
          if (served < 0 || first_event(EvGrant, b, sent) >= 0 && first_event(EvGrant, b, sent) < served) begin
            served = first_event(EvGrant, b, sent);
          end
          tb_check(granted >= 0 && ack > granted && served > ack,
                   $sformatf("op %0d, memory latency %0d, gap %0d: A granted in cycle %0d, CompAck in cycle %0d, B first served in cycle %0d",
                             op, latencies[latency], gaps[gap], granted, ack, served));
          tb_check(agent_holds(b, line), $sformatf("op %0d, gap %0d: B does not hold the line", op, gaps[gap]));
          if (closest < 0 || ack - granted < closest) closest = ack - granted;
          stop_watch();
          clean('{line});
        end
      end
    end
    dhn_tb_top.u_mem.fixed_latency = 0;
    $display("CompAck at the hand-off: closest CompAck %0d cycles after its grant left, %0d cases in order", closest,
             ordered);
    tb_check(ordered >= 32, $sformatf("only %0d of 64 cases had A's request first", ordered));
    u_invariants.check("after CompAcks close to the hand-off");
  endtask

  // A victim choice, a flush and a drain meet a way held by a handed-off read
  task automatic test_handoff_victim_walk();
    int set = $urandom_range(CFG.NumSets - 1, 0);
    line_t held = fresh(set);
    line_t others[$];
    line_t newcomer = fresh(set);
    logic [ApbDataW-1:0] all_ways = (32'h1 << CFG.NumWays) - 1;
    int a = 0;
    int b = 1;
    int c = 2;
    int home_txn;
    int way;
    int unsigned lost = 0;
    longint sent;
    longint ack;

    // Victim choice: the other ways hold C's lines
    for (int index = 1; index < int'(CFG.NumWays); index++) begin
      others.push_back(fresh(set));
      load(c, others[$]);
    end
    watch_handoff();
    fixed_mesh(1);
    dhn_tb_top.u_mem.fixed_latency = 200;
    hold_dat_in[a] = 1'b1;
    sent = cycle;
    push_load(a, held);
    cycles(30);
    push_load(b, newcomer);
    wait_grant(a, sent, home_txn);
    tb_check(in_table(home_txn), $sformatf("victim: A's CompData names home_txn %0d", home_txn));
    cycles(400);
    tb_check(first_event(EvSnoop, a, sent, held) < 0, "victim: A was snooped for its handed-off line");
    dhn_tb_top.u_mem.fixed_latency = 1;
    hold_dat_in[a] = 1'b0;
    settle();
    foreach (others[index]) lost += !holders.exists(others[index]);
    tb_check(agent_holds(a, held) && agent_holds(b, newcomer) && lost == 1,
             $sformatf("victim: A holds its line %0d, B holds the new line %0d, %0d of C's lines lost",
                       agent_holds(a, held), agent_holds(b, newcomer), lost));
    u_invariants.check("after a victim choice beside a handed-off read");
    stop_watch();
    clean('{held, newcomer});
    clean(others);

    // Flush
    held = fresh(set);
    watch_handoff();
    dhn_tb_top.u_mem.fixed_latency = 200;
    hold_dat_in[a] = 1'b1;
    sent = cycle;
    push_load(a, held);
    cycles(40);
    apb_write_reg(RegCtrl, 32'h1);
    cycles(400);
    tb_check(first_event(EvSnoop, a, sent, held) < 0, "flush: A was snooped for its handed-off line");
    dhn_tb_top.u_mem.fixed_latency = 1;
    hold_dat_in[a] = 1'b0;
    settle();
    apb_poll(RegStatus, 32'h0, 32'h2, 4000);
    ack = first_event(EvCompAck, a, sent);
    tb_check(ack >= 0 && first_event(EvSnoop, a, sent, held) > ack && !agent_holds(a, held),
             $sformatf("flush: CompAck in cycle %0d, snoop to A in cycle %0d, A still holds the line %0d", ack,
                       first_event(EvSnoop, a, sent, held), agent_holds(a, held)));
    u_invariants.check("after a flush beside a handed-off read");
    stop_watch();

    // Drain of the way that the handed-off read fills
    held = fresh(set);
    watch_handoff();
    dhn_tb_top.u_mem.fixed_latency = 200;
    hold_dat_in[a] = 1'b1;
    sent = cycle;
    push_load(a, held);
    cycles(40);
    way = line_way(held);
    tb_check(way >= 0, "drain: the handed-off line has no way");
    if (way < 0) way = 0;
    apb_write_reg(RegWayEnable, all_ways & ~(32'h1 << way));
    cycles(400);
    tb_check(first_event(EvSnoop, a, sent, held) < 0 && dhn_tb_top.way_power_off[way] !== 1'b1,
             $sformatf("drain: A snooped %0d, way %0d powered off %0d while its CompAck was owed",
                       first_event(EvSnoop, a, sent, held) >= 0, way, dhn_tb_top.way_power_off[way]));
    dhn_tb_top.u_mem.fixed_latency = 1;
    hold_dat_in[a] = 1'b0;
    wait_power_off(way, 1'b1, 40000, "drain over a handed-off read's way");
    settle();
    ack = first_event(EvCompAck, a, sent);
    tb_check(ack >= 0 && first_event(EvSnoop, a, sent, held) > ack && !agent_holds(a, held),
             $sformatf("drain: CompAck in cycle %0d, snoop to A in cycle %0d, A still holds the line %0d", ack,
                       first_event(EvSnoop, a, sent, held), agent_holds(a, held)));
    apb_write_reg(RegWayEnable, all_ways);
    apb_poll(RegWayStatus, all_ways, all_ways, 5000);
    settle();
    u_invariants.check("after a drain beside a handed-off read");
    stop_watch();
    dhn_tb_top.u_mem.fixed_latency = 0;
  endtask

  // Two ways enabled, both filled by handed-off reads whose data waits in
  // the mesh. A third read of the set must wait and then complete, and a
  // drain of a slot's way must finish once the CompAck arrives.
  task automatic test_handoff_two_ways();
    logic [ApbDataW-1:0] all_ways = (32'h1 << CFG.NumWays) - 1;
    int set = $urandom_range(CFG.NumSets - 1, 0);
    line_t lines[$];
    line_t again;
    int a = 0;
    int b = 1;
    int c = 2;
    int home_txn;
    int slots = 0;
    int way;
    int unsigned lost = 0;
    longint sent;
    longint released;
    longint served;
    longint ack;

    apb_write_reg(RegWayEnable, 32'h3);
    for (int off = 2; off < int'(CFG.NumWays); off++) wait_power_off(off, 1'b1, 20000, "two ways");
    settle();
    repeat (3) lines.push_back(fresh(set));

    watch_handoff();
    fixed_mesh(1);
    dhn_tb_top.u_mem.fixed_latency = 150;
    hold_dat_in[a] = 1'b1;
    hold_dat_in[b] = 1'b1;
    for (int index = 0; index < 2; index++) begin
      sent = cycle;
      push_load((index == 0) ? a : b, lines[index]);
      wait_grant((index == 0) ? a : b, sent, home_txn);
      slots += in_table(home_txn);
    end
    tb_check(slots == 2, $sformatf("two ways: %0d of the two CompData name CompAck slots", slots));
    dhn_tb_top.u_mem.fixed_latency = 1;
    sent = cycle;
    push_load(c, lines[2]);
    cycles(300);
    tb_check(first_event(EvGrant, c, sent) < 0 && first_event(EvSnoop, -1, sent, lines[0]) < 0
             && first_event(EvSnoop, -1, sent, lines[1]) < 0,
             "two ways: the third read was served while both ways were held");
    released = cycle;
    hold_dat_in[a] = 1'b0;
    hold_dat_in[b] = 1'b0;
    settle();
    served = first_event(EvGrant, c, sent);
    for (int index = 0; index < 2; index++) lost += !holders.exists(lines[index]);
    tb_check(served > released && agent_holds(c, lines[2]) && lost == 1,
             $sformatf("two ways: third read granted in cycle %0d (released %0d), C holds it %0d, %0d lines lost",
                       served, released, agent_holds(c, lines[2]), lost));
    u_invariants.check("two ways after the third read");
    stop_watch();
    clean(lines);

    // Drain of a slot's way
    again = fresh(set);
    watch_handoff();
    dhn_tb_top.u_mem.fixed_latency = 150;
    hold_dat_in[a] = 1'b1;
    sent = cycle;
    push_load(a, again);
    cycles(40);
    way = line_way(again);
    tb_check(way == 0 || way == 1, $sformatf("two ways: the handed-off line is in way %0d", way));
    if (way != 1) way = 0;
    apb_write_reg(RegWayEnable, 32'h3 & ~(32'h1 << way));
    cycles(400);
    tb_check(dhn_tb_top.way_power_off[way] !== 1'b1 && first_event(EvSnoop, a, sent, again) < 0,
             $sformatf("two ways: way %0d drained while its CompAck was owed", way));
    dhn_tb_top.u_mem.fixed_latency = 1;
    hold_dat_in[a] = 1'b0;
    wait_power_off(way, 1'b1, 40000, "two ways, drain of a slot's way");
    settle();
    ack = first_event(EvCompAck, a, sent);
    tb_check(ack >= 0 && !agent_holds(a, again) && first_event(EvSnoop, a, sent, again) > ack,
             $sformatf("two ways: CompAck in cycle %0d, snoop to A in cycle %0d, A holds %0d", ack,
                       first_event(EvSnoop, a, sent, again), agent_holds(a, again)));
    stop_watch();
    apb_write_reg(RegWayEnable, all_ways);
    apb_poll(RegWayStatus, all_ways, all_ways, 5000);
    settle();
    dhn_tb_top.u_mem.fixed_latency = 0;
    u_invariants.check("two ways after the drain");
  endtask

  // Agent H holds back the CompAcks of reads of fresh lines until every slot
  // is named by one of them
  task automatic fill_table(int holder, ref line_t lines[$]);
    int unsigned slot_grants = 0;
    int unsigned tries = 0;
    hold_acks[holder] = 1'b1;
    while (slot_grants < CFG.CompAckSlots && tries++ < 3 * CFG.CompAckSlots) begin
      int home_txn;
      longint sent = cycle;
      lines.push_back(fresh(lines.size() % CFG.NumSets));
      if (lines.size() % 2 != 0) push_load(holder, lines[$]);
      else push_store_full(holder, lines[$], {$urandom, $urandom});
      wait_grant(holder, sent, home_txn);
      slot_grants += in_table(home_txn);
      cycles(10);
    end
    tb_check(slot_grants == CFG.CompAckSlots, $sformatf("%0d grants named CompAck slots in %0d reads", slot_grants,
                                                         lines.size()));
  endtask

  // Grants and snoops carrying home_txn after a cycle, except to the agent
  // that owes the CompAck on it
  function automatic int unsigned txn_carried(int home_txn, int owing, longint since, line_t line);
    int unsigned count = 0;
    foreach (port_events[index]) begin
      if (port_events[index].at >= since && port_events[index].home_txn == home_txn
          && (port_events[index].kind == EvGrant && port_events[index].agent != owing
              || port_events[index].kind == EvSnoop && port_events[index].line != line)) count++;
    end
    return count;
  endfunction

  // A forwarded read, or a read served from memory, whose CompAck is held
  // while another agent's reads of other lines go through every entry
  task automatic reuse_case(int variant, bit full);
    line_t line = fresh();
    line_t traffic_lines[$];
    int owner = 0;
    int requester = 1;
    int other = 2;
    int home_txn = -1;
    longint sent;
    longint ack;
    longint checks_before = ref_model::txn_reuse_checks;
    string what = $sformatf("reuse variant %0d, table %s", variant, full ? "full" : "free");

    if (variant < 2) begin
      push_load(owner, line);
      wait_agent_idle(owner, 4000, what);
    end
    watch_handoff();
    hold_acks[requester] = 1'b1;
    sent = cycle;
    if (variant == 1) push_read_unique(requester, line);
    else push_load(requester, line);
    if (variant < 2) begin
      int unsigned waited = 0;
      while (first_event(EvSnoop, owner, sent, line) < 0 && waited++ < 4000) cycles(1);
      foreach (port_events[index]) begin
        if (port_events[index].kind == EvSnoop && port_events[index].line == line) home_txn = port_events[index].home_txn;
      end
      tb_check(home_txn >= 0 && home_txn < int'(CFG.PocEntries), $sformatf("%s: forwarding snoop home_txn %0d", what,
                                                                          home_txn));
      cycles(40);
    end else begin
      wait_grant(requester, sent, home_txn);
      tb_check(in_table(home_txn) == !full, $sformatf("%s: CompData names home_txn %0d", what, home_txn));
    end

    for (int index = 0; index < 2 * int'(AgentEntries); index++) begin
      traffic_lines.push_back(fresh());
      push_load(other, traffic_lines[$]);
    end
    wait_agent_idle(other, 40000, what);
    tb_check(txn_carried(home_txn, requester, sent, line) == 0,
             $sformatf("%s: home_txn %0d was carried by another request while its CompAck was held", what, home_txn));
    hold_acks[requester] = 1'b0;
    wait_agent_idle(requester, 4000, what);
    cycles(50);
    ack = first_event(EvCompAck, requester, sent);
    tb_check(ack >= 0 && agent_holds(requester, line) && (variant != 1 || !agent_holds(owner, line)),
             $sformatf("%s: CompAck in cycle %0d, requester holds %0d, owner holds %0d", what, ack,
                       agent_holds(requester, line), agent_holds(owner, line)));
    tb_check(ref_model::txn_reuse_checks > checks_before, $sformatf("%s: the model checked no home_txn", what));
    stop_watch();
    traffic_lines.push_back(line);
    evict_except(traffic_lines, 3 % NumAgents);
  endtask

  task automatic test_handoff_reuse();
    line_t held[$];
    int holder = 3 % NumAgents;
    fixed_mesh(1);
    for (int variant = 0; variant < 3; variant++) reuse_case(variant, 1'b0);
    watch_handoff();
    fill_table(holder, held);
    stop_watch();
    for (int variant = 0; variant < 3; variant++) reuse_case(variant, 1'b1);
    hold_acks[holder] = 1'b0;
    settle();
    u_invariants.check("after entries reused beside held CompAcks");
    clean(held);
  endtask

  // A memory write whose B comes 400 cycles after its last W, and another
  // agent's read of the line right behind. The read's AR must follow the B.
  task automatic write_b_case(int variant);
    line_t line = fresh();
    int writer = 0;
    int reader = 1;
    int handle = -1;
    longint sent;
    longint written;
    longint responded;
    longint read;
    resp_err_e resp;
    logic [7:0] bytes[$];
    string what = $sformatf("write B variant %0d", variant);

    if (variant == 2) store(2, line);
    watch_handoff();
    fixed_mesh(1);
    dhn_tb_top.u_mem.fixed_latency = 400;
    slow_b_line = line;
    slow_b_after = 2;
    slow_b_writing = 1'b0;
    slow_b_armed = 1'b1;
    sent = cycle;
    case (variant)
      0: push_atomic(writer, line, 8, ReqAtomicAdd, 64'h11);
      default: handle = io_write_submit(variant - 1, line, 8, 20);
    endcase
    if (variant == 0) cycles(3);
    else while (!slow_b_writing && slow_b_armed && cycle - sent < 4000) cycles(1);
    push_load(reader, line);
    if (handle >= 0) io_wait(handle, resp, bytes);
    settle();
    written = mem_write_issued.exists(line) ? mem_write_issued[line] : -1;
    responded = first_mem(1'b0, line, sent);
    read = (written >= 0) ? first_mem(1'b1, line, written) : -1;
    tb_check(written >= 0 && responded - written >= 300,
             $sformatf("%s: AW in cycle %0d, B in cycle %0d, so B was not held back", what, written, responded));
    tb_check(read > responded, $sformatf("%s: the read's AR in cycle %0d, the write's B in cycle %0d", what, read,
                                         responded));
    tb_check(agent_holds(reader, line) && memory_line(line) === shadow_line(line),
             $sformatf("%s: reader holds %0d, memory %s", what, agent_holds(reader, line),
                       dhn_ref_pkg::first_word_difference(memory_line(line), shadow_line(line))));
    if (handle >= 0) tb_check(resp == RespOkay, $sformatf("%s: I/O write resp %0d", what, resp));
    stop_watch();
    slow_b_armed = 1'b0;
    dhn_tb_top.u_mem.fixed_latency = 0;
    clean('{line});
  endtask

  task automatic test_handoff_write_b();
    for (int variant = 0; variant < 3; variant++) write_b_case(variant);
    u_invariants.check("after reads behind writes with late B");
  endtask

  // A handed-off read whose memory read fails. CompData carries the error and
  // names a slot, the CompAck is still owed, and the line is granted as usual.
  task automatic test_handoff_slverr();
    resp_err_e kinds[2] = '{RespSlvErr, RespDecErr};
    int a = 0;
    int b = 1;
    fixed_mesh(1);
    foreach (kinds[kind]) begin
      for (int op = 0; op < 2; op++) begin
        line_t line = fresh();
        int home_txn;
        int first;
        longint sent;
        longint ack;
        string what = $sformatf("%s on %s", kinds[kind].name(), (op != 0) ? "ReadUnique" : "ReadShared");
        dhn_tb_top.u_mem.set_error(line, kinds[kind]);
        dhn_tb_top.u_mem.fixed_latency = 100;
        watch_handoff();
        hold_dat_in[a] = 1'b1;
        sent = cycle;
        if (op != 0) push_read_unique(a, line);
        else push_load(a, line);
        cycles(20);
        push_load(b, line);
        wait_grant(a, sent, home_txn);
        cycles(100);
        tb_check(first_service(b, line, sent) < 0, $sformatf("%s: B was served before A's CompAck", what));
        hold_dat_in[a] = 1'b0;
        dhn_tb_top.u_mem.fixed_latency = 1;
        cycles(60);
        dhn_tb_top.u_mem.clear_errors();
        settle();
        first = first_data(a, sent);
        ack = first_event(EvCompAck, a, sent);
        tb_check(first >= 0 && data_events[first].err == kinds[kind] && in_table(data_events[first].home_txn),
                 $sformatf("%s: CompData err %0d home_txn %0d", what, (first >= 0) ? data_events[first].err : -1,
                           (first >= 0) ? data_events[first].home_txn : -1));
        tb_check(ack >= 0 && first_service(b, line, sent) > ack && agent_holds(b, line),
                 $sformatf("%s: CompAck in cycle %0d, B served in cycle %0d, B holds %0d", what, ack,
                           first_service(b, line, sent), agent_holds(b, line)));
        stop_watch();
        dhn_tb_top.u_mem.fixed_latency = 0;
        clean('{line});
      end
    end
    u_invariants.check("after handed-off reads with memory errors");
  endtask

  // Streaming reads from every agent with CompAcks 150 cycles late, so the
  // table fills and later grants name their entries
  task automatic test_handoff_table_stream();
    int owed[int];
    int unsigned most = 0;
    int unsigned entry_grants_full = 0;
    int unsigned lines_per_agent = arg_int("stream_lines", 48);
    watch_handoff();
    fixed_mesh(2);
    dhn_tb_top.u_mem.fixed_latency = 60;
    for (int agent = 0; agent < NumAgents; agent++) dhn_tb_top.u_mesh.rsp_delay[agent] = 150;
    for (int unsigned index = 0; index < lines_per_agent; index++) begin
      for (int agent = 0; agent < NumAgents; agent++) begin
        if (index % 4 == 3) push_store_full(agent, fresh(), {$urandom, $urandom});
        else push_load(agent, fresh());
      end
    end
    settle();
    for (int agent = 0; agent < NumAgents; agent++) dhn_tb_top.u_mesh.rsp_delay[agent] = 0;
    foreach (port_events[index]) begin
      if (port_events[index].kind == EvGrant) begin
        if (in_table(port_events[index].home_txn)) begin
          owed[port_events[index].home_txn] = port_events[index].agent;
          if (owed.size() > most) most = owed.size();
        end else if (owed.size() == CFG.CompAckSlots) begin
          entry_grants_full++;
        end
      end else if (port_events[index].kind == EvCompAck && owed.exists(port_events[index].home_txn)) begin
        owed.delete(port_events[index].home_txn);
      end
    end
    $display("table under streaming: at most %0d of %0d slots owed, %0d grants named entries with the table full",
             most, CFG.CompAckSlots, entry_grants_full);
    tb_check(most == CFG.CompAckSlots && entry_grants_full != 0,
             $sformatf("streaming: at most %0d of %0d slots owed, %0d entry grants with the table full", most,
                       CFG.CompAckSlots, entry_grants_full));
    stop_watch();
    dhn_tb_top.u_mem.fixed_latency = 0;
    u_invariants.check("after streaming with the table full");
  endtask

  // Reset with handed-off reads in flight, then reads of the same lines
  task automatic test_handoff_reset();
    line_t lines[$];
    logic [ApbDataW-1:0] data;
    for (int round = 0; round < 2; round++) begin
      int slots = 0;
      fixed_mesh(1);
      watch_handoff();
      dhn_tb_top.u_mem.fixed_latency = 120;
      for (int agent = 0; agent < 2; agent++) hold_dat_in[agent] = 1'b1;
      for (int index = 0; index < 6; index++) begin
        lines.push_back(fresh());
        push_load(index % 2, lines[$]);
      end
      cycles((round == 0) ? 40 : 200);
      tb_check(first_mem(1'b1, lines[0], 0) >= 0, $sformatf("reset %0d: no memory read had issued", round));
      stop_watch();
      dhn_tb_top.reset_system($urandom_range(12, 4));
      for (int agent = 0; agent < 2; agent++) hold_dat_in[agent] = 1'b0;
      dhn_tb_top.u_mem.fixed_latency = 0;
      apb_read(RegId, data);
      tb_check(data == 32'h4448_4E00, $sformatf("reset %0d: ID %08h read from cycle 1", round, data));
      dhn_tb_top.wait_ready();
      u_invariants.damaged_sets.delete();

      // The table must be empty again, so every idle grant names a slot
      watch_handoff();
      foreach (lines[index]) begin
        int home_txn;
        longint sent = cycle;
        push_load(2 + index % 2, lines[index]);
        wait_grant(2 + index % 2, sent, home_txn);
        slots += in_table(home_txn);
        cycles(10);
      end
      settle();
      tb_check(slots == lines.size(), $sformatf("reset %0d: %0d of %0d reads after the reset named CompAck slots",
                                                round, slots, lines.size()));
      stop_watch();
      u_invariants.check($sformatf("after reset %0d with handed-off reads", round));
      clean(lines);
      lines.delete();
    end
  endtask

  // Model case: B's WriteBackFull waits in the mesh while C takes the line
  // from B, A reads it from C, and C writes it back, so the entry is S when
  // B's WriteBackFull arrives. It must get Comp I and write nothing.
  task automatic test_handoff_wb_shared();
    line_t line = fresh();
    int a = 0;
    int b = 1;
    int c = 2;
    longint stale_before = row_count("WriteBackFull stale");
    longint sent;
    line_data_t written;
    fixed_mesh(1);
    store(b, line);
    watch_handoff();
    dhn_tb_top.u_mesh.req_delay[b] = 1500;
    sent = cycle;
    push_evict(b, line);
    while (dhn_tb_top.u_mesh.req_up[b].size() == 0 && cycle - sent < 200) cycles(1);
    tb_check(dhn_tb_top.u_mesh.req_up[b].size() != 0, "B sent no WriteBackFull");
    dhn_tb_top.u_mesh.req_delay[b] = 0;
    push_store(c, line, 16, {$urandom, $urandom});
    wait_agent_idle(c, 4000, "C's ReadUnique");
    push_load(a, line);
    wait_agent_idle(a, 4000, "A's ReadShared");
    push_evict(c, line);
    wait_agent_idle(c, 4000, "C's WriteBackFull");
    cycles(100);
    tb_check(first_event(EvReq, b, sent, line) < 0, "B's WriteBackFull reached the slice too early");
    written = memory_line(line);
    settle();
    tb_check(first_event(EvReq, b, sent, line) > 0 && !agent_holds(b, line) && agent_holds(a, line),
             $sformatf("B's WriteBackFull in cycle %0d, B holds %0d, A holds %0d", first_event(EvReq, b, sent, line),
                       agent_holds(b, line), agent_holds(a, line)));
    expect_row("WriteBackFull stale", stale_before);
    tb_check(memory_line(line) === written && memory_line(line) === shadow_line(line),
             $sformatf("memory after the stale WriteBackFull: %s",
                       dhn_ref_pkg::first_word_difference(memory_line(line), shadow_line(line))));
    stop_watch();
    clean('{line});
  endtask

  // Every agent entry is taken by a read of a fresh line while memory takes
  // 1,500 cycles. Reads whose memory read has issued free their entries, so
  // Evicts of lines that another agent holds must get their Comp long
  // before the first R beat. A design that keeps a read's entry until its
  // CompData leaves has no entry to give them until then.
  task automatic test_handoff_entries_free();
    int unsigned latency = arg_int("slow_memory", 1500);
    int keeper = 0;
    line_t kept[$];
    line_t reads[$];
    longint sent;
    longint first_read;
    longint evicted;
    longint last_comp = -1;
    int unsigned comps = 0;
    int unsigned reads_out = 0;
    int unsigned held = 0;

    fixed_mesh(1);
    for (int index = 0; index < 8; index++) begin
      kept.push_back(fresh());
      push_load(keeper, kept[$]);
    end
    settle();

    watch_handoff();
    dhn_tb_top.u_mem.fixed_latency = latency;
    sent = cycle;
    for (int unsigned index = 0; index < AgentEntries; index++) begin
      reads.push_back(fresh());
      push_load(1 + index % (NumAgents - 1), reads[$]);
    end
    cycles(200);
    first_read = -1;
    foreach (mem_events[index]) begin
      if (mem_events[index].read) begin
        reads_out++;
        if (first_read < 0) first_read = mem_events[index].at;
      end
    end
    tb_check(reads_out != 0 && events_of(EvGrant, -1, sent) == 0,
             $sformatf("entries free: %0d memory reads issued and %0d grants before the Evicts", reads_out,
                       events_of(EvGrant, -1, sent)));

    evicted = cycle;
    foreach (kept[index]) push_evict(keeper, kept[index]);
    cycles(400);
    foreach (answer_events[index]) begin
      if (answer_events[index].agent == keeper && answer_events[index].at >= evicted
          && answer_events[index].op == RspComp && answer_events[index].state == StI) begin
        comps++;
        last_comp = answer_events[index].at;
      end
    end
    $display("entries free: %0d of %0d memory reads issued, %0d Evicts answered by cycle %0d, first AR in cycle %0d",
             reads_out, AgentEntries, comps, last_comp, first_read);
    tb_check(comps == kept.size() && first_read >= 0 && last_comp < first_read + longint'(latency),
             $sformatf("entries free: %0d of %0d Evicts answered, the last in cycle %0d, first R due in cycle %0d",
                       comps, kept.size(), last_comp, first_read + longint'(latency)));

    dhn_tb_top.u_mem.fixed_latency = 1;
    settle();
    foreach (reads[index]) held += agent_holds(1 + index % (NumAgents - 1), reads[index]);
    tb_check(held == reads.size(), $sformatf("entries free: %0d of %0d reads held at the end", held, reads.size()));
    stop_watch();
    dhn_tb_top.u_mem.fixed_latency = 0;
    u_invariants.check("after Evicts beside reads waiting for memory");
    clean(reads);
  endtask

  task automatic run_handoff(input string name, output bit known);
    known = 1'b1;
    // One fork per test, as in run()
    case (name)
      "handoff_sleep": fork test_handoff_sleep(); join
      "handoff_own_request": fork test_handoff_own_request(); join
      "handoff_ack_cycle": fork test_handoff_ack_cycle(); join
      "handoff_victim_walk": fork test_handoff_victim_walk(); join
      "handoff_two_ways": fork test_handoff_two_ways(); join
      "handoff_reuse": fork test_handoff_reuse(); join
      "handoff_write_b": fork test_handoff_write_b(); join
      "handoff_slverr": fork test_handoff_slverr(); join
      "handoff_table_stream": fork test_handoff_table_stream(); join
      "handoff_reset": fork test_handoff_reset(); join
      "handoff_wb_shared": fork test_handoff_wb_shared(); join
      "handoff_entries_free": fork test_handoff_entries_free(); join
      default: known = 1'b0;
    endcase
  endtask
