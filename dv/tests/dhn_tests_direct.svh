// Direct reads, region misses, memory read backpressure and victims behind
// back-to-back reads (included in dhn_top_tests)

  // Data grants by requester and transaction. A new read or atomic must get
  // exactly one CompData or AtomicData, sent to its own requester and
  // transaction, and memory reads are counted by line.
  localparam int unsigned AgentShare = CFG.BufLines - CFG.AgentBufFloor;

  bit grant_watch = 1'b0;
  int unsigned data_requests[int];
  int unsigned data_grants[int];
  line_t request_line[int];
  int unsigned reads_of_line[line_t];
  int unsigned stray_grants;
  longint ars_seen;
  longint data_sent;
  longint buffered_peak;
  int unsigned adjacent_reads;
  longint last_read_request;

  // Reads accepted and not yet sent to memory, by line
  bit awaiting_read[line_t];
  int unsigned awaiting_peak;

  function automatic int grant_key(int node, int txn);
    return node * (1 << TxnW) + txn;
  endfunction

  function automatic bit reads_memory_op(req_op_e op);
    return op inside {ReqReadShared, ReqReadUnique} || is_atomic(op);
  endfunction

  always @(posedge clk) begin
    if (grant_watch && dhn_tb_top.rst_n) begin
      int key;

      // New requests, and resends after a RetryAck
      if (dhn_tb_top.req_valid && reads_memory_op(dhn_tb_top.req_flit.op)) begin
        key = grant_key(int'(dhn_tb_top.req_flit.src), int'(dhn_tb_top.req_flit.txn));
        if (dhn_tb_top.req_flit.allow_retry) data_requests[key]++;
        request_line[key] = addr_line(dhn_tb_top.req_flit.addr);
        awaiting_read[addr_line(dhn_tb_top.req_flit.addr)] = 1'b1;
        if (awaiting_read.size() > awaiting_peak) awaiting_peak = awaiting_read.size();
        if (!is_atomic(dhn_tb_top.req_flit.op)) begin
          if (last_read_request == cycle - 1) adjacent_reads++;
          last_read_request = cycle;
        end
      end
      if (dhn_tb_top.rsp_out_valid && dhn_tb_top.rsp_out_flit.op == RspRetryAck) begin
        key = grant_key(int'(dhn_tb_top.rsp_out_flit.node), int'(dhn_tb_top.rsp_out_flit.txn));
        if (request_line.exists(key)) awaiting_read.delete(request_line[key]);
      end

      // Grants with data. AtomicData is a single flit, CompData is counted
      // at its first.
      if (dhn_tb_top.dat_out_valid && !dhn_tb_top.dat_out_flit.beat
          && dhn_tb_top.dat_out_flit.op inside {DatCompData, DatAtomicData}) begin
        key = grant_key(int'(dhn_tb_top.dat_out_flit.node), int'(dhn_tb_top.dat_out_flit.txn));
        data_grants[key]++;
        data_sent++;
        if (!data_requests.exists(key) || data_grants[key] > data_requests[key]) begin
          stray_grants++;
          tb_error($sformatf("%s to agent %0d txn %0d, which has no request waiting for it",
                             dhn_tb_top.dat_out_flit.op.name(), dhn_tb_top.dat_out_flit.node,
                             dhn_tb_top.dat_out_flit.txn));
        end
      end

      // Memory reads, and lines that reached memory but not their requester
      if (dhn_tb_top.mem_req.ar_valid && dhn_tb_top.mem_rsp.ar_ready) begin
        reads_of_line[addr_line(dhn_tb_top.mem_req.ar.addr)]++;
        awaiting_read.delete(addr_line(dhn_tb_top.mem_req.ar.addr));
        ars_seen++;
      end
      if (ars_seen - data_sent > buffered_peak) buffered_peak = ars_seen - data_sent;
    end
  end

  function automatic void watch_grants();
    data_requests.delete();
    data_grants.delete();
    request_line.delete();
    reads_of_line.delete();
    awaiting_read.delete();
    stray_grants = 0;
    ars_seen = 0;
    data_sent = 0;
    buffered_peak = 0;
    adjacent_reads = 0;
    last_read_request = -2;
    awaiting_peak = 0;
    grant_watch = 1'b1;
  endfunction

  // Every request seen since watch_grants got exactly one data grant
  function automatic void check_grants(string what);
    int unsigned wrong = 0;
    int unsigned requests = 0;
    string example = "";
    foreach (data_requests[key]) begin
      int unsigned got = data_grants.exists(key) ? data_grants[key] : 0;
      requests += data_requests[key];
      if (got != data_requests[key]) begin
        if (wrong == 0) begin
          example = $sformatf(", agent %0d txn %0d on line %0h got %0d for %0d", key >> TxnW, key % (1 << TxnW),
                              request_line[key], got, data_requests[key]);
        end
        wrong++;
      end
    end
    $display("%s: %0d requests, %0d data grants, %0d memory reads", what, requests, data_sent, ars_seen);
    tb_check(wrong == 0 && stray_grants == 0 && requests != 0,
             $sformatf("%s: %0d of %0d requests without exactly one data grant, %0d grants to no request%s", what,
                       wrong, requests, stray_grants, example));
  endfunction

  // Memory reads of each line since watch_grants
  function automatic void check_line_reads(string what, line_t lines[$], int unsigned expected);
    int unsigned wrong = 0;
    string example = "";
    foreach (lines[index]) begin
      int unsigned got = reads_of_line.exists(lines[index]) ? reads_of_line[lines[index]] : 0;
      if (got != expected) begin
        if (wrong == 0) example = $sformatf(", line %0h read %0d times", lines[index], got);
        wrong++;
      end
    end
    tb_check(wrong == 0, $sformatf("%s: %0d of %0d lines not read from memory exactly %0d times%s", what, wrong,
                                   lines.size(), expected, example));
  endfunction

  task automatic push_request(int agent, line_t line, req_op_e op);
    int unsigned offset = 8 * $urandom_range(7, 0);
    logic [63:0] current = 64'(shadow_line(line) >> (8 * offset));
    case (op)
      ReqReadShared: push_load(agent, line);
      ReqReadUnique: push_read_unique(agent, line);
      default: push_atomic(agent, line, offset, op, {$urandom, $urandom}, ($urandom_range(1, 0) != 0) ? current : ~current);
    endcase
  endtask

  // Holds of CompAcks (bit 0 of mode) and of the agents' DAT inputs (bit 1)
  // in stretches, until hold_running clears. Each agent's input queue in the
  // mesh takes two flits, so a held DAT input stops the slice's DAT-out
  // credits soon after.
  bit hold_running = 1'b0;

  task automatic run_holds(int mode);
    while (hold_running) begin
      int unsigned on = $urandom_range(400, 100);
      int unsigned off = $urandom_range(80, 10);
      for (int agent = 0; agent < NumAgents; agent++) begin
        hold_acks[agent] = mode[0];
        hold_dat_in[agent] = mode[1];
      end
      repeat (on) if (hold_running) cycles(1);
      release_holds();
      repeat (off) if (hold_running) cycles(1);
    end
    release_holds();
  endtask

  task automatic start_holds(int mode);
    if (mode[1]) dhn_tb_top.u_mesh.agent_depth = 2;
    hold_running = 1'b1;
    fork
      run_holds(mode);
    join_none
  endtask

  task automatic stop_holds();
    hold_running = 1'b0;
    release_holds();
    dhn_tb_top.u_mesh.agent_depth = 0;
  endtask

  // DR-23. Reads of lines that nobody holds, with region skipping off so
  // that each reads the directory, from every agent back to back. Each set
  // gets one line fewer than its ways, so no read takes a victim or sends a
  // snoop. CompAcks and DAT inputs are held in stretches, so the table's
  // slots and the agents' buffer lines run out while reads keep coming.
  task automatic dr23_round(int mode, int round);
    line_t lines[$];
    int unsigned count = (CFG.NumWays - 1) * CFG.NumSets;
    int unsigned entry_grants = 0;
    longint since = cycle;
    string what = $sformatf("direct reads, round %0d, %s%s", round, mode[0] ? "CompAcks held " : "",
                            mode[1] ? "DAT held" : (mode == 0 ? "no holds" : ""));
    watch_ports();
    watch_grants();
    if (mode != 0) start_holds(mode);
    for (int unsigned index = 0; index < count; index++) begin
      lines.push_back(fresh(index % CFG.NumSets));
      if ($urandom_range(3, 0) == 0) push_read_unique(index % NumAgents, lines[$]);
      else push_load(index % NumAgents, lines[$]);
    end
    settle();
    stop_holds();
    settle();

    foreach (port_events[index]) begin
      if (port_events[index].kind == EvGrant && !in_table(port_events[index].home_txn)) entry_grants++;
    end
    $display("%s: %0d read pairs on consecutive cycles, %0d grants named entries, at most %0d lines read and not sent",
             what, adjacent_reads, entry_grants, buffered_peak);
    check_grants(what);
    check_line_reads(what, lines, 1);
    tb_check(events_of(EvSnoop, -1, since) == 0, $sformatf("%s: %0d snoops sent", what, events_of(EvSnoop, -1, since)));
    tb_check(adjacent_reads >= count / 4, $sformatf("%s: only %0d reads followed another on the next cycle", what,
                                                    adjacent_reads));
    if (mode[0]) tb_check(entry_grants != 0, $sformatf("%s: the CompAck table never ran full", what));
    if (mode[1]) begin
      tb_check(buffered_peak > longint'(CFG.MaxReads),
               $sformatf("%s: at most %0d lines read and not sent, no more than the %0d reads memory may hold", what,
                         buffered_peak, CFG.MaxReads));
    end
    grant_watch = 1'b0;
    clean(lines);
  endtask

  task automatic test_dr23_direct_stream();
    int unsigned rounds = arg_int("rounds", 2);
    fixed_mesh(1);
    apb_write_reg(RegCtrl, 32'h2);
    for (int round = 0; round < int'(rounds); round++) begin
      for (int mode = 0; mode < 4; mode++) dr23_round(mode, round);
    end
    apb_write_reg(RegCtrl, 32'h0);
    check_invariants("after direct reads with held CompAcks and DAT");
  endtask

  // Lines that hold read data while every DAT input is held, from reads of
  // fresh lines, one fewer to a set than its ways. The specification gives
  // no free count of the buffer, and this figure also depends on the POC
  // entries and CompAck slots that delivered reads keep and on the timing
  // of the mesh, so it is printed and not checked.
  task automatic buffer_share(string what, output longint share);
    line_t lines[$];
    watch_grants();
    for (int agent = 0; agent < NumAgents; agent++) hold_dat_in[agent] = 1'b1;
    dhn_tb_top.u_mesh.agent_depth = 2;
    for (int unsigned index = 0; index < (CFG.NumWays - 1) * CFG.NumSets; index++) begin
      lines.push_back(fresh(index % CFG.NumSets));
      push_load(index % NumAgents, lines[$]);
    end
    cycles(2000);
    share = buffered_peak;
    stop_holds();
    settle();
    check_grants(what);
    grant_watch = 1'b0;
    clean(lines);
  endtask

  // DR-24. Region-miss reads and atomics, first one at a time on an idle
  // slice as in the latency tests, then back to back from one agent and
  // from several. A batch allocates at most NumRegions lines, so every read
  // misses. Then I/O reads of unheld lines, alone and beside agent reads.
  localparam req_op_e MissOps[7] = '{ReqReadShared, ReqReadUnique, ReqAtomicAdd, ReqAtomicSwap, ReqAtomicCompare,
                                     ReqAtomicMin, ReqAtomicMax};

  task automatic miss_batch(string what, bit several, bit spaced);
    line_t lines[$];
    line_t held[$];
    watch_grants();
    for (int index = 0; index < int'(CFG.NumRegions); index++) begin
      int agent = several ? index % NumAgents : 0;
      req_op_e op = MissOps[$urandom_range(6, 0)];
      lines.push_back(fresh());
      if (!is_atomic(op)) held.push_back(lines[$]);
      if (spaced) push_idle(agent, $urandom_range(4, 0));
      push_request(agent, lines[$], op);
    end
    settle();
    check_grants(what);
    check_line_reads(what, lines, 1);
    grant_watch = 1'b0;
    clean(held);
  endtask

  // An I/O read's bytes against the shadow memory of its line
  task automatic io_read_check(int handle, line_t line, string what);
    resp_err_e resp;
    logic [7:0] data[$];
    line_data_t expected = shadow_line(line);
    int unsigned wrong = 0;
    io_wait(handle, resp, data);
    foreach (data[index]) wrong += (data[index] !== expected[8*index+:8]);
    tb_check(resp == RespOkay && data.size() == LineBytes && wrong == 0,
             $sformatf("%s: I/O read of line %0h: resp %0d, %0d bytes, %0d differ from the shadow memory", what, line,
                       resp, data.size(), wrong));
  endtask

  task automatic test_dr24_region_miss();
    line_t held[$];
    line_t io_lines[$];
    longint share_before;
    longint share_after;
    longint unsigned reads_before;
    longint unsigned reads_after;
    logic [ApbDataW-1:0] occupancy;
    restart();
    fixed_mesh(1);
    buffer_share("buffer share before", share_before);

    // One at a time on an idle slice, at the 6-cycle budget
    dhn_tb_top.stall_pct = 0;
    dhn_tb_top.u_mem.fixed_latency = 100;
    watch_grants();
    foreach (MissOps[index]) begin
      held.push_back(fresh());
      measure_latency($sformatf("region miss, %s", MissOps[index].name()), held[$], 6, MissOps[index],
                      index % NumAgents);
    end
    check_grants("region misses on an idle slice");
    check_line_reads("region misses on an idle slice", held, 1);
    grant_watch = 1'b0;
    clean(held);
    dhn_tb_top.u_mem.fixed_latency = 0;
    dhn_tb_top.stall_pct = arg_int("stall", 10);

    // Back to back
    for (int batch = 0; batch < 4; batch++) begin
      miss_batch($sformatf("region misses from one agent, batch %0d", batch), 1'b0, batch[0]);
      miss_batch($sformatf("region misses from %0d agents, batch %0d", NumAgents, batch), 1'b1, batch[0]);
    end

    // I/O reads alone, then several at once beside agent reads
    watch_grants();
    counter_read(CounterMemReads, reads_before);
    for (int index = 0; index < 4; index++) begin
      io_lines.push_back(fresh());
      io_read_check(io_read_submit(index % 2, io_lines[$]), io_lines[$], "I/O read on an idle slice");
    end
    for (int round = 0; round < 4; round++) begin
      line_t batch[$];
      int handles[$];
      line_t agent_lines[$];
      for (int index = 0; index < 2 * int'(CFG.IoBufMax); index++) begin
        batch.push_back(fresh());
        handles.push_back(io_read_submit(index % 2, batch[$], $urandom_range(3, 0)));
      end
      for (int index = 0; index < 4; index++) begin
        agent_lines.push_back(fresh());
        push_load(index % NumAgents, agent_lines[$]);
      end
      foreach (batch[index]) begin
        io_read_check(handles[index], batch[index], $sformatf("I/O reads beside agent reads, round %0d", round));
        io_lines.push_back(batch[index]);
      end
      settle();
      clean(agent_lines);
    end
    check_grants("agent reads beside I/O reads");
    check_line_reads("I/O reads of unheld lines", io_lines, 1);
    counter_read(CounterMemReads, reads_after);
    tb_check(reads_after - reads_before == longint'(ars_seen),
             $sformatf("MEM_READS rose by %0d over %0d AR handshakes", reads_after - reads_before, ars_seen));
    grant_watch = 1'b0;

    // Back at rest: no directory entry
    apb_read(RegOccupancy, occupancy);
    tb_check(occupancy == 0, $sformatf("OCCUPANCY %0d after every line was given up", occupancy));
    buffer_share("buffer share after", share_after);
    $display("lines holding read data with DAT held: %0d before, %0d after, agent share %0d", share_before,
             share_after, AgentShare);
    check_invariants("after region misses and I/O reads");
  endtask

  // DR-25. Streams of reads of unheld lines from every agent, with caches
  // small enough that each read is followed by an Evict, while memory holds
  // ARREADY low for hundreds of cycles at a time. The first half reads the
  // directory for every line, the second lets the region registers skip it.
  bit ar_stall_running = 1'b0;
  int unsigned ar_stalls;

  task automatic run_ar_stalls();
    ar_stalls = 0;
    while (ar_stall_running) begin
      dhn_tb_top.u_mem.ar_hold = 1'b1;
      ar_stalls++;
      repeat ($urandom_range(arg_int("ar_hold_max", 600), arg_int("ar_hold_min", 200))) begin
        if (ar_stall_running) cycles(1);
      end
      dhn_tb_top.u_mem.ar_hold = 1'b0;
      repeat ($urandom_range(300, 50)) if (ar_stall_running) cycles(1);
    end
    dhn_tb_top.u_mem.ar_hold = 1'b0;
  endtask

  task automatic test_dr25_ar_stall();
    int unsigned lines = arg_int("stream_lines", 100);
    for (int phase = 0; phase < 2; phase++) begin
      line_t streamed[$];
      string what = (phase == 0) ? "streaming with ARREADY held, every read a lookup"
                                 : "streaming with ARREADY held, region skipping on";
      longint evicted_before = stats_total(NumAgents).evicts + stats_total(NumAgents).snoops;
      apb_write_reg(RegCtrl, (phase == 0) ? 32'h2 : 32'h0);
      watch_grants();
      for (int agent = 0; agent < NumAgents; agent++) begin
        line_t base = (line_t'(1) << 32) + (line_t'(agent) << 20) + (line_t'(phase) << 16);
        for (int unsigned index = 0; index < lines; index++) streamed.push_back(base + line_t'(index));
        traffic[agent] = '{enable: 1'b1, ops: lines, base: base, lines: lines, sequential: 1'b1, load_pct: 100,
                           default: 0};
      end
      ar_stall_running = 1'b1;
      fork
        run_ar_stalls();
      join_none
      settle();
      ar_stall_running = 1'b0;
      dhn_tb_top.u_mem.ar_hold = 1'b0;
      $display("%s: %0d ARREADY holds, at most %0d reads accepted and waiting for memory", what, ar_stalls,
               awaiting_peak);
      check_grants(what);
      check_line_reads(what, streamed, 1);
      tb_check(awaiting_peak > CFG.MaxReads, $sformatf("%s: at most %0d reads waited for memory, %0d can be issued",
                                                       what, awaiting_peak, CFG.MaxReads));
      tb_check(stats_total(NumAgents).evicts + stats_total(NumAgents).snoops > evicted_before,
               $sformatf("%s: no agent gave up a line by Evict or victim", what));
      grant_watch = 1'b0;
      stop_streams();
      clean(streamed);
    end
    apb_write_reg(RegCtrl, 32'h0);
    check_invariants("after streaming with ARREADY held");
  endtask

  // DR-26. Set A is full (two ways enabled, by software or by automatic way
  // control), so agent 0's read of a new line of A takes a victim, and
  // agent 1 reads a line of an empty set, of another full set or of A
  // itself on the cycles around it. Every CompData must reach its own
  // requester and transaction with its own line's data.
  localparam int unsigned VictimWays = 2;

  task automatic fill_for_victim(int set, ref line_t lines[$]);
    for (int way = 0; way < int'(VictimWays); way++) begin
      lines.push_back(fresh(set));
      load(2 + way % 2, lines[$]);
    end
  endtask

  task automatic victim_pair_case(string mode, bit lookup, int placement, int offset);
    int set_a = $urandom_range(CFG.NumSets - 1, 0);
    int set_b = (set_a + 1 + $urandom_range(CFG.NumSets - 2, 0)) % CFG.NumSets;
    line_t fillers[$];
    line_t line_a;
    line_t line_b;
    bit unique_a = 1'($urandom_range(1, 0));
    bit unique_b = 1'($urandom_range(1, 0));
    longint bi_before = last_bi_snoop;
    string what = $sformatf("%s, %s, agent 1 %s, offset %0d", mode, lookup ? "lookups" : "region lookups",
                            (placement == 0) ? "in an empty set" : (placement == 1) ? "in another full set"
                                                                                      : "in the same set", offset);
    if (placement == 2) set_b = set_a;
    fill_for_victim(set_a, fillers);
    if (placement == 1) fill_for_victim(set_b, fillers);
    line_a = fresh(set_a);
    line_b = fresh(set_b);
    watch_grants();
    if (offset < 0) begin
      if (unique_b) push_read_unique(1, line_b);
      else push_load(1, line_b);
      cycles(-offset);
    end
    if (unique_a) push_read_unique(0, line_a);
    else push_load(0, line_a);
    if (offset >= 0) begin
      cycles(offset);
      if (unique_b) push_read_unique(1, line_b);
      else push_load(1, line_b);
    end
    settle();
    check_grants(what);
    check_line_reads(what, '{line_a, line_b}, 1);
    tb_check(last_bi_snoop > bi_before, $sformatf("%s: no victim was taken", what));
    tb_check(agent_holds(0, line_a) && agent_holds(1, line_b), $sformatf("%s: agent 0 holds %0d, agent 1 holds %0d",
                                                                         what, agent_holds(0, line_a),
                                                                         agent_holds(1, line_b)));
    grant_watch = 1'b0;
    fillers.push_back(line_a);
    fillers.push_back(line_b);
    clean(fillers);
  endtask

  task automatic victim_pairs(string mode, logic [ApbDataW-1:0] ctrl);
    for (int lookup = 0; lookup < 2; lookup++) begin
      apb_write_reg(RegCtrl, ctrl | ((lookup != 0) ? 32'h2 : 32'h0));
      for (int placement = 0; placement < 3; placement++) begin
        for (int offset = -2; offset <= 2; offset++) victim_pair_case(mode, lookup != 0, placement, offset);
      end
    end
  endtask

  task automatic test_dr26_victim_pair();
    logic [ApbDataW-1:0] two_ways = (32'h1 << VictimWays) - 1;
    logic [ApbDataW-1:0] data;
    int unsigned waited = 0;
    if (NumAgents < 4) begin
      tb_error("the victim pair test needs four agents");
      return;
    end
    fixed_mesh(1);

    // Ways switched off by software
    restart();
    fixed_mesh(1);
    apb_write_reg(RegWayEnable, two_ways);
    apb_poll(RegWayStatus, two_ways, '1, 5000);
    victim_pairs("ways off by software", 32'h0);
    apb_write_reg(RegCtrl, 32'h0);
    apb_write_reg(RegWayEnable, AllWays);
    apb_poll(RegWayStatus, AllWays, '1, 5000);
    check_invariants("after victims behind reads with ways off by software");

    // Ways switched off by automatic control on occupancy alone. With
    // VICTIM_WM at 0 the victims do not bring them back.
    restart();
    fixed_mesh(1);
    apb_write_reg(RegLowWm, CFG.NumSets);
    apb_write_reg(RegHighWm, 32'hFFFF);
    apb_write_reg(RegMinWays, VictimWays);
    apb_write_reg(RegVictimWm, 32'h0);
    apb_write_reg(RegCtrl, 32'h4);
    do begin
      cycles(256);
      apb_read(RegWayStatus, data);
    end while (data != two_ways && waited++ < 8 * VictimWindow / 256);
    tb_check(data == two_ways, $sformatf("automatic control left WAY_STATUS %08h", data));
    victim_pairs("ways off by automatic control", 32'h4);
    apb_read(RegWayStatus, data);
    tb_check(data == two_ways, $sformatf("WAY_STATUS %08h after the victims in automatic mode", data));
    apb_write_reg(RegCtrl, 32'h0);
    apb_write_reg(RegVictimWm, 32'h10);
    apb_write_reg(RegWayEnable, AllWays);
    apb_poll(RegWayStatus, AllWays, '1, 5000);
    check_invariants("after victims behind reads with ways off by automatic control");
  endtask

  // DR-27. CleanUnique from an agent whose copy was taken away is served as
  // ReadUnique. A's CleanUnique waits in the mesh while C takes the line
  // with ReadUnique and gives it up, so it arrives on an idle slice at a
  // line that nobody holds: a region miss after a reset, or a lookup of I
  // with region skipping off.
  task automatic measure_clean_unique(bit lookup);
    line_t line = fresh();
    int a = 0;
    int b = 1;
    int c = 2 % NumAgents;
    int unsigned waited = 0;
    int unsigned limit = lookup ? 9 : 6;
    string what = lookup ? "lookup without snoop, CleanUnique served as ReadUnique on I"
                         : "region miss, CleanUnique served as ReadUnique";
    longint count_before = row_count("CleanUnique as ReadUnique I");
    restart();
    fixed_mesh(1);
    dhn_tb_top.stall_pct = 0;
    dhn_tb_top.u_mem.fixed_latency = 100;
    make_shared(line, a, b);
    dhn_tb_top.u_mesh.req_delay[a] = 3000;
    push_store(a, line, 0, {$urandom, $urandom});
    while (dhn_tb_top.u_mesh.req_up[a].size() == 0 && waited++ < 200) cycles(1);
    dhn_tb_top.u_mesh.req_delay[a] = 0;
    tb_check(dhn_tb_top.u_mesh.req_up[a].size() != 0, $sformatf("%s: agent %0d sent no CleanUnique", what, a));
    push_read_unique(c, line);
    wait_agent_idle(c, 2000, what);
    push_evict(c, line);
    wait_agent_idle(c, 2000, what);
    cycles(50);
    if (lookup) apb_write_reg(RegCtrl, 32'h2);
    latency_watch = 1'b1;
    req_cycle.delete(line);
    ar_cycle.delete(line);
    settle();
    latency_watch = 1'b0;
    if (lookup) apb_write_reg(RegCtrl, 32'h0);
    if (!req_cycle.exists(line) || !ar_cycle.exists(line)) begin
      tb_error($sformatf("%s: no REQ flit or no AR seen for line %0h", what, line));
    end else begin
      longint latency = ar_cycle[line] - req_cycle[line];
      $display("accept to ARVALID, %s: %0d cycles (limit %0d)", what, latency, limit);
      tb_check(latency <= longint'(limit), $sformatf("%s: accept to ARVALID %0d cycles, limit %0d", what, latency,
                                                     limit));
    end
    tb_check(agent_holds(a, line), $sformatf("%s: agent %0d does not hold the line", what, a));
    tb_check(row_count("CleanUnique as ReadUnique I") > count_before,
             $sformatf("%s: the model saw no CleanUnique served as ReadUnique on I", what));
  endtask

  // MakeUnique never reads memory, so there is no latency to take. Its
  // accept must still lead to no AR.
  task automatic expect_no_read(string what, line_t line, int agent);
    settle();
    cycles(50);
    latency_watch = 1'b1;
    req_cycle.delete(line);
    ar_cycle.delete(line);
    push_store_full(agent, line, {$urandom, $urandom});
    settle();
    latency_watch = 1'b0;
    tb_check(req_cycle.exists(line) && !ar_cycle.exists(line) && agent_holds(agent, line),
             $sformatf("%s: REQ seen %0d, AR seen %0d, agent holds %0d", what, req_cycle.exists(line),
                       ar_cycle.exists(line), agent_holds(agent, line)));
    if (!ar_cycle.exists(line)) $display("accept to ARVALID, %s: no memory read, as specified", what);
  endtask

  task automatic run_direct(input string name, output bit known);
    known = 1'b1;
    // One fork per test, as in run()
    case (name)
      "dr23_direct_stream": fork test_dr23_direct_stream(); join
      "dr24_region_miss": fork test_dr24_region_miss(); join
      "dr25_ar_stall": fork test_dr25_ar_stall(); join
      "dr26_victim_pair": fork test_dr26_victim_pair(); join
      "accept_latency_clean_unique": begin
        fork measure_clean_unique(1'b0); join
        fork measure_clean_unique(1'b1); join
      end
      default: known = 1'b0;
    endcase
  endtask
