  // Stale WriteBackFull on a shared entry (included in dhn_top_tests)

  // Agents of the set groups that a coarse entry keeps for these agents
  function automatic dhn_ref_pkg::agent_set_t group_members(int agents[$]);
    dhn_ref_pkg::agent_set_t members = '0;
    foreach (agents[index]) begin
      int first = agents[index] / 4 * 4;
      for (int agent = first; agent < first + 4 && agent < int'(NumAgents); agent++) members[agent] = 1'b1;
    end
    return members;
  endfunction

  // B's WriteBackFull waits in the mesh while C takes the line from B, every
  // reader takes a copy from C, and C writes the line back. B's request then
  // meets an S entry that lists the readers, or their set groups once the
  // entry has turned coarse. It must get Comp I and write nothing.
  task automatic wb_shared_case(int readers[$], bit coarse);
    line_t line = fresh();
    int b = 1;
    int c = 2;
    int members[$] = readers;
    longint stale_before = row_count("WriteBackFull stale");
    longint sent;
    longint arrived;
    longint written_at;
    int comps = 0;
    int grants = 0;
    line_data_t written;
    dhn_ref_pkg::dir_t entry;
    dhn_ref_pkg::agent_set_t expected = '0;

    // Agents
    foreach (readers[index]) begin
      if (readers[index] >= int'(NumAgents)) begin
        tb_error($sformatf("reader %0d is past the build's %0d agents", readers[index], NumAgents));
        return;
      end
    end
    members.push_back(c);
    if (coarse) expected = group_members(members);
    else foreach (readers[index]) expected[readers[index]] = 1'b1;

    // B's WriteBackFull held in the mesh
    fixed_mesh(1);
    store(b, line);
    watch_handoff();
    dhn_tb_top.u_mesh.req_delay[b] = 3000;
    sent = cycle;
    push_evict(b, line);
    while (dhn_tb_top.u_mesh.req_up[b].size() == 0 && cycle - sent < 200) cycles(1);
    if (dhn_tb_top.u_mesh.req_up[b].size() == 0) begin
      tb_error("B sent no WriteBackFull");
      dhn_tb_top.u_mesh.req_delay[b] = 0;
      stop_watch();
      return;
    end
    tb_check(dhn_tb_top.u_mesh.req_up[b][0].flit.op == ReqWriteBackFull,
             $sformatf("B sent %s instead of WriteBackFull", dhn_tb_top.u_mesh.req_up[b][0].flit.op.name()));
    dhn_tb_top.u_mesh.req_delay[b] = 0;

    // C takes the line, the readers share it, C writes it back
    push_store(c, line, 16, {$urandom, $urandom});
    wait_agent_idle(c, 4000, "C's ReadUnique");
    foreach (readers[index]) begin
      push_load(readers[index], line);
      wait_agent_idle(readers[index], 4000, $sformatf("ReadShared of agent %0d", readers[index]));
    end
    push_evict(c, line);
    wait_agent_idle(c, 4000, "C's WriteBackFull");
    cycles(100);

    // Entry before B's request arrives
    tb_check(first_event(EvReq, b, sent, line) < 0, "B's WriteBackFull reached the slice too early");
    tb_check(mem_write_issued.exists(line) && mem_write_issued[line] > sent, "C's WriteBackFull wrote no memory");
    written_at = mem_write_issued.exists(line) ? mem_write_issued[line] : -1;
    written = memory_line(line);
    entry = dhn_ref_pkg::ref_model::line_of(line).dir;
    tb_check(entry.state == DirS && !entry.owner_valid && entry.coarse == coarse && entry.holders == expected,
             $sformatf("entry before B's WriteBackFull is %s, expected S%s holders %0h",
                       dhn_ref_pkg::ref_model::dir_text(entry), coarse ? " (coarse)" : "", expected));
    if (coarse) tb_check(entry.holders[b], "B's set group is not in the coarse entry");

    // B's request and the answer to it
    settle();
    arrived = first_event(EvReq, b, sent, line);
    tb_check(arrived > 0, "B's WriteBackFull never reached the slice");
    foreach (answer_events[index]) begin
      if (answer_events[index].agent == b && answer_events[index].at >= arrived) begin
        if (answer_events[index].op == RspComp && answer_events[index].state == StI) comps++;
        if (answer_events[index].op == RspWbGrant) grants++;
      end
    end
    tb_check(comps == 1 && grants == 0, $sformatf("B got %0d Comp I and %0d WbGrant", comps, grants));
    expect_row("WriteBackFull stale", stale_before);

    // Holders and memory
    tb_check(!agent_holds(b, line) && !agent_holds(c, line), "B or C still holds the line");
    foreach (readers[index]) begin
      tb_check(agent_holds(readers[index], line), $sformatf("agent %0d lost the line", readers[index]));
    end
    tb_check(mem_write_issued.exists(line) && mem_write_issued[line] == written_at,
             "memory was written after C's WriteBackFull");
    tb_check(memory_line(line) === written && memory_line(line) === shadow_line(line),
             $sformatf("memory after the stale WriteBackFull: %s",
                       dhn_ref_pkg::first_word_difference(memory_line(line), shadow_line(line))));
    entry = dhn_ref_pkg::ref_model::line_of(line).dir;
    tb_check(entry.state == DirS && entry.coarse == coarse && entry.holders == expected,
             $sformatf("entry after B's WriteBackFull is %s", dhn_ref_pkg::ref_model::dir_text(entry)));

    stop_watch();
    clean('{line});
  endtask

  // Two sharers, which Pointer keeps in two pointers
  task automatic test_wb_shared_many();
    wb_shared_case('{0, 3}, 1'b0);
  endtask

  // Pointer: with C the owner, the fourth reader is the fifth holder and
  // turns the entry coarse. B's own group is then set, but B is not the owner.
  task automatic test_wb_shared_coarse();
    if (!CFG.PointerDir) begin
      tb_error("the coarse case needs the Pointer build");
      return;
    end
    wb_shared_case('{0, 3, 5, 8}, 1'b1);
  endtask

  task automatic run_wb_shared(input string name, output bit known);
    known = 1'b1;
    // One fork per test, as in run()
    case (name)
      "wb_shared_many": fork test_wb_shared_many(); join
      "wb_shared_coarse": fork test_wb_shared_coarse(); join
      default: known = 1'b0;
    endcase
  endtask
