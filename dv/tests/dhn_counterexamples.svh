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

  task automatic run_counterexample(input string name, output bit known);
    known = 1'b1;
    // One fork per test, as in run()
    case (name)
      "cx_buffer_starve": fork test_cx_buffer_starve(); join
      "cx_coarse_cleanunique": fork test_cx_coarse_cleanunique(); join
      "cx_damaged_wbf": fork test_cx_damaged_wbf(); join
      default: known = 1'b0;
    endcase
  endtask
