// Counterexamples of the protocol models, replayed at the slice ports
// (included in dhn_top_tests)

  // Same-line requests sleeping behind a WriteBackFull while slow reads of
  // other lines hold the data buffer near its floor. Every request must
  // complete, and the writeback must reach memory before the readers see it.
  task automatic test_cx_buffer_starve();
    line_t line = fresh();
    longint count_before = row_count("WriteBackFull owner");
    dhn_tb_top.u_mem.fixed_latency = 400;
    for (int agent = 2; agent < NumAgents; agent++) begin
      for (int index = 0; index < 2 * CFG.BufLines; index++) push_load(agent, fresh());
    end
    push_store(1 % NumAgents, line, 0, 64'h0123_4567_89AB_CDEF);
    push_evict(1 % NumAgents, line);
    cycles(30);
    for (int round = 0; round < 4; round++) begin
      push_read_unique(0, line);
      push_load(1 % NumAgents, line);
      push_evict(0, line);
      push_evict(1 % NumAgents, line);
    end
    settle();
    dhn_tb_top.u_mem.fixed_latency = 0;
    expect_row("WriteBackFull owner", count_before);
    load(0, line);
  endtask

  // Coarse Pointer entry: a CleanUnique whose copy was invalidated ahead of
  // it, from an agent whose group bit is still set, must get data
  task automatic test_cx_coarse_cleanunique();
    line_t line = fresh();
    longint count_before = row_count("CleanUnique as ReadUnique O");
    int readers[4] = '{1, 5, 9, 13};
    if (!CFG.PointerDir || NumAgents < 16) begin
      tb_error("this counterexample needs the Pointer build with 16 agents");
      return;
    end
    for (int agent = 0; agent < 4; agent++) load(agent, line);
    fixed_mesh(10);
    push_store(4, line, 0, 64'hC0A7_5E00);
    foreach (readers[index]) begin
      cycles(3);
      push_load(readers[index], line);
    end
    cycles(3);
    push_store(0, line, 8, 64'h0BAD_C0DE);
    settle();
    fixed_mesh(1);
    expect_row("CleanUnique as ReadUnique O", count_before);
    load(7, line);
    clean('{line});
  endtask

  // WriteBackFull on a damaged entry: an owner that still holds the line
  // dirty writes it back, one that lost it to a ReadUnique gets Comp
  task automatic test_cx_damaged_wbf();
    line_t kept = fresh();
    line_t lost = fresh();
    longint owner_before = row_count("broadcast WriteBackFull");

    apb_write_reg(RegEccInject, 32'h7);
    push_store_full(0, kept, 64'h1111);
    settle();
    apb_poll(RegEccInject, 32'h0, 32'h1, 2000);
    u_invariants.damaged_sets[line_set(kept)] = 1'b1;
    push_evict(0, kept);
    settle();
    load(1 % NumAgents, kept);

    store(1 % NumAgents, lost);
    fixed_mesh(6);
    apb_write_reg(RegEccInject, 32'h7);
    u_invariants.damaged_sets[line_set(lost)] = 1'b1;
    push_read_unique(0, lost);
    cycles(2);
    push_evict(1 % NumAgents, lost);
    settle();
    fixed_mesh(1);
    load(2 % NumAgents, lost);
    tb_check(row_count("broadcast WriteBackFull") >= owner_before + 2,
             "the WriteBackFulls did not meet a damaged entry");
  endtask

  // Grant to an agent after a cycle, waited for, as its home_txn or -1
  task automatic wait_grant(int agent, longint since, output int home_txn);
    int unsigned waited = 0;
    home_txn = -1;
    while (first_event(EvGrant, agent, since) < 0 && waited++ < 4000) cycles(1);
    foreach (port_events[index]) begin
      if (port_events[index].kind == EvGrant && port_events[index].agent == agent && port_events[index].at >= since) begin
        home_txn = port_events[index].home_txn;
        break;
      end
    end
    tb_check(home_txn >= 0, $sformatf("agent %0d got no grant within 4000 cycles", agent));
  endtask

  // A's CompData waits in the mesh while B asks for the line. Nothing of
  // the line may reach A, and B may get nothing, until A's CompAck, and then
  // A forwards the line to B. B asks after the grant (MC-8) or within 20
  // cycles of A's request, before A's memory read returns (MC-9).
  task automatic table_hazard_case(string name, int unsigned delay, bit after_grant);
    line_t line = fresh();
    int a = 0;
    int b = 1 % NumAgents;
    int home_txn;
    longint sent;
    longint ack;
    longint snooped;
    watch_ports();
    fixed_mesh(1);
    hold_dat_in[a] = 1'b1;
    sent = cycle;
    push_load(a, line);
    if (after_grant) begin
      wait_grant(a, sent, home_txn);
      cycles(delay);
      push_read_unique(b, line);
    end else begin
      cycles(delay);
      push_read_unique(b, line);
      wait_grant(a, sent, home_txn);
    end
    tb_check(in_table(home_txn), $sformatf("%s, delay %0d: A's CompData names home_txn %0d", name, delay, home_txn));
    cycles(200);
    tb_check(first_event(EvSnoop, -1, sent, line) < 0 && first_event(EvGrant, b, sent) < 0,
             $sformatf("%s, delay %0d: the line was snooped or granted to B while A's CompData waited", name, delay));
    hold_dat_in[a] = 1'b0;
    settle();
    ack = first_event(EvCompAck, a, sent);
    snooped = first_event(EvSnoop, a, sent, line);
    tb_check(ack >= 0 && snooped > ack && !agent_holds(a, line) && agent_holds(b, line),
             $sformatf("%s, delay %0d: A's CompAck in cycle %0d, snoop to A in cycle %0d, A holds %0d, B holds %0d", name,
                       delay, ack, snooped, agent_holds(a, line), agent_holds(b, line)));
    port_watch = 1'b0;
    clean('{line});
  endtask

  task automatic test_cx_table_hazard();
    for (int unsigned delay = 0; delay <= 24; delay += 6) table_hazard_case("MC-8", delay, 1'b1);
  endtask

  task automatic test_cx_table_chain();
    for (int unsigned delay = 0; delay <= 20; delay += 4) table_hazard_case("MC-9", delay, 1'b0);
  endtask

  // MC-10: a set of X and three lines of two holders each, and X's CompAck
  // in the table. A fifth line of the set, and then a flush, must not take
  // X before its CompAck.
  task automatic test_cx_table_victim();
    int set = $urandom_range(CFG.NumSets - 1, 0);
    line_t x = fresh(set);
    line_t y[3];
    line_t z = fresh(set);
    int a = 0;
    int b = 1 % NumAgents;
    int c = 2 % NumAgents;
    int d = 3 % NumAgents;
    int home_txn;
    longint sent;
    longint ack;
    int unsigned lost = 0;
    if (NumAgents < 4 || CFG.NumWays != 4) begin
      tb_error("MC-10 needs four agents and four ways");
      return;
    end
    foreach (y[index]) y[index] = fresh(set);
    load(b, y[0]);
    load(c, y[0]);
    load(c, y[1]);
    load(d, y[1]);
    load(b, y[2]);
    load(d, y[2]);

    // Victim choice
    watch_ports();
    fixed_mesh(1);
    hold_dat_in[a] = 1'b1;
    sent = cycle;
    push_load(a, x);
    wait_grant(a, sent, home_txn);
    tb_check(in_table(home_txn), $sformatf("MC-10: A's CompData names home_txn %0d", home_txn));
    push_load(b, z);
    wait_grant(b, sent, home_txn);
    cycles(100);
    tb_check(first_event(EvSnoop, a, sent, x) < 0, "MC-10: X was snooped at A while its CompAck was in the table");
    hold_dat_in[a] = 1'b0;
    settle();
    foreach (y[index]) lost += !holders.exists(y[index]);
    tb_check(agent_holds(a, x) && agent_holds(b, z) && lost == 1,
             $sformatf("MC-10: A holds X %0d, B holds Z %0d, %0d of the Y lines lost", agent_holds(a, x),
                       agent_holds(b, z), lost));
    u_invariants.check("MC-10 after the victim choice");

    // Flush
    push_evict(a, x);
    settle();
    hold_dat_in[a] = 1'b1;
    sent = cycle;
    push_load(a, x);
    wait_grant(a, sent, home_txn);
    tb_check(in_table(home_txn), $sformatf("MC-10: A's second CompData names home_txn %0d", home_txn));
    apb_write_reg(RegCtrl, 32'h1);
    cycles(300);
    tb_check(first_event(EvSnoop, a, sent, x) < 0, "MC-10: the flush snooped X at A while its CompAck was in the table");
    hold_dat_in[a] = 1'b0;
    settle();
    apb_poll(RegStatus, 32'h0, 32'h2, 4000);
    ack = first_event(EvCompAck, a, sent);
    tb_check(ack >= 0 && first_event(EvSnoop, a, sent, x) > ack && !agent_holds(a, x),
             $sformatf("MC-10: X's CompAck in cycle %0d, the flush's snoop to A in cycle %0d, A still holds X %0d", ack,
                       first_event(EvSnoop, a, sent, x), agent_holds(a, x)));
    port_watch = 1'b0;
    u_invariants.check("MC-10 after the flush");
    clean('{x, y[0], y[1], y[2], z});
  endtask

  // MC-11: every way of a set is held by a line whose CompAck is in the
  // table, and a fifth line of the set waits until the CompAcks arrive
  task automatic test_cx_table_ways();
    int set = $urandom_range(CFG.NumSets - 1, 0);
    line_t lines[$];
    int a = 0;
    int b = 1 % NumAgents;
    int c = 2 % NumAgents;
    int home_txn;
    int unsigned slots = 0;
    int unsigned lost = 0;
    longint sent;
    longint released;
    longint served;
    for (int index = 0; index < 5; index++) lines.push_back(fresh(set));
    watch_ports();
    fixed_mesh(1);
    hold_dat_in[a] = 1'b1;
    hold_dat_in[b] = 1'b1;
    for (int index = 0; index < 4; index++) begin
      sent = cycle;
      push_load((index < 2) ? a : b, lines[index]);
      wait_grant((index < 2) ? a : b, sent, home_txn);
      slots += in_table(home_txn);
      cycles(20);
    end
    $display("MC-11: %0d of the four CompData name CompAck slots", slots);
    tb_check(slots != 0, "MC-11: no CompData names a CompAck slot");
    sent = cycle;
    push_load(c, lines[4]);
    cycles(200);
    tb_check(first_event(EvGrant, c, sent) < 0, "MC-11: the fifth line was granted with every way held");
    released = cycle;
    hold_dat_in[a] = 1'b0;
    hold_dat_in[b] = 1'b0;
    settle();
    served = first_event(EvGrant, c, sent);
    for (int index = 0; index < 4; index++) lost += !holders.exists(lines[index]);
    tb_check(served > released && agent_holds(c, lines[4]) && lost == 1,
             $sformatf("MC-11: the fifth line granted in cycle %0d (released in cycle %0d), C holds it %0d, %0d lines lost",
                       served, released, agent_holds(c, lines[4]), lost));
    port_watch = 1'b0;
    u_invariants.check("MC-11");
    clean(lines);
  endtask

  task automatic run_counterexample(input string name, output bit known);
    known = 1'b1;
    // One fork per test, as in run()
    case (name)
      "cx_buffer_starve": fork test_cx_buffer_starve(); join
      "cx_coarse_cleanunique": fork test_cx_coarse_cleanunique(); join
      "cx_damaged_wbf": fork test_cx_damaged_wbf(); join
      "cx_table_hazard": fork test_cx_table_hazard(); join
      "cx_table_chain": fork test_cx_table_chain(); join
      "cx_table_victim": fork test_cx_table_victim(); join
      "cx_table_ways": fork test_cx_table_ways(); join
      default: run_queue(name, known);
    endcase
  endtask
