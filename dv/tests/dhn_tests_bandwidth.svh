// Read bandwidth in steady streaming, and automatic way control under it

  localparam int unsigned CounterCycles = 0;
  localparam int unsigned CounterSnoops = 31;
  localparam int unsigned CounterRetryAcks = 32;
  localparam int unsigned CounterCreditGrants = 33;
  localparam int unsigned CounterDatFlitsOut = 35;
  localparam int unsigned CounterMemReads = 36;
  localparam int unsigned CounterMemWrites = 37;
  localparam real LinesTarget = 0.45;

  // 4 MiB of PA is 8,192 lines of one slice
  localparam int unsigned BufferLines = 8192;

  // Set of a line by the specification's hash, written here apart from dhn_pkg
  function automatic int unsigned spec_set(line_t line);
    int unsigned set = int'(line & line_t'(CFG.NumSets - 1));
    line_t tag = line >> SetW;
    for (int unsigned bit_index = 0; bit_index < LineW - SetW; bit_index++) begin
      if (tag[bit_index]) begin
        logic [31:0] product = 32'(bit_index + 1) * 32'h9E37_79B1;
        set ^= int'(product >> (32 - SetW));
      end
    end
    return set;
  endfunction

  // Lines in CompData pairs whose second flit left in [from, to)
  function automatic longint pairs_between(longint from, longint to);
    longint count = 0;
    foreach (comp_data_pair_cycles[index]) begin
      if (comp_data_pair_cycles[index] >= from && comp_data_pair_cycles[index] < to) count++;
    end
    return count;
  endfunction

  // Ways used per set, from the lines the agents hold
  task automatic report_set_occupancy(output int unsigned most);
    int unsigned used[int unsigned];
    int unsigned sets_by_ways[int unsigned];
    int unsigned lines = 0;
    string text = "";
    most = 0;
    foreach (holders[line]) begin
      used[spec_set(line)]++;
      lines++;
    end
    foreach (used[set]) begin
      sets_by_ways[used[set]]++;
      if (used[set] > most) most = used[set];
    end
    sets_by_ways[0] = CFG.NumSets - used.num();
    foreach (sets_by_ways[ways]) text = {text, $sformatf(" %0d:%0d", ways, sets_by_ways[ways])};
    $display("set occupancy: %0d lines held, mean %0.2f ways a set, most %0d ways (in %0d sets)", lines,
             real'(lines) / real'(CFG.NumSets), most, sets_by_ways[most]);
    $display("sets by ways used:%s", text);
  endtask

  // Counters over the window, frozen and read over APB
  task automatic report_counters(output longint unsigned window_cycles, output longint unsigned victims);
    longint unsigned value[NumCounters];
    longint unsigned agent_requests = 0;
    real n;
    apb_write_reg(RegCounterCtrl, 32'h1);
    for (int index = 0; index <= CounterMemWrites; index++) counter_read(index, value[index]);
    apb_write_reg(RegCounterCtrl, 32'h0);
    window_cycles = value[CounterCycles];
    victims = value[CounterBiEntries];
    if (window_cycles == 0) begin
      tb_error("the CYCLES counter read 0 over the window");
      return;
    end
    n = real'(window_cycles);
    for (int class_index = 0; class_index < 7; class_index++) agent_requests += value[CounterReq + class_index];
    $display("counters over %0d cycles:", window_cycles);
    $display("count  %-48s %8.3f", "ReadShared entries a cycle", real'(value[CounterReq]) / n);
    $display("count  %-48s %8.3f", "Evict entries a cycle", real'(value[CounterReq + 5]) / n);
    $display("count  %-48s %8.3f", "RetryAck a cycle", real'(value[CounterRetryAcks]) / n);
    $display("count  %-48s %8.3f", "PCrdGrant a cycle", real'(value[CounterCreditGrants]) / n);
    if (agent_requests + value[CounterRetryAcks] != 0) begin
      $display("count  %-48s %8.3f", "retry fraction of agent REQ flits",
               real'(value[CounterRetryAcks]) / real'(agent_requests + value[CounterRetryAcks]));
    end
    $display("count  %-48s %8.3f", "SNP-out flits a cycle", real'(value[CounterSnoops]) / n);
    $display("count  %-48s %8.3f", "DAT-out flits a cycle", real'(value[CounterDatFlitsOut]) / n);
    $display("count  %-48s %8.3f", "memory reads a cycle", real'(value[CounterMemReads]) / n);
    $display("count  %-48s %8.3f", "memory writes a cycle", real'(value[CounterMemWrites]) / n);
    $display("count  %-48s %8d", "BI entries (victims, drains, flushes)", value[CounterBiEntries]);
  endtask

  // One measured window with the occupancy monitor and the counters
  task automatic measure_window(string what, int unsigned length, output real rate, output longint victims);
    longint from;
    longint to;
    longint lines;
    longint unsigned counted;
    longint unsigned bi_entries;
    apb_write_reg(RegCounterCtrl, 32'h2);
`ifndef DHN_TB_GATE
    dhn_tb_top.u_perf.clear();
    dhn_tb_top.u_perf.sampling = 1'b1;
`endif
    from = cycle;
    cycles(length);
`ifndef DHN_TB_GATE
    dhn_tb_top.u_perf.sampling = 1'b0;
`endif
    to = cycle;
    lines = pairs_between(from, to);
    rate = real'(lines) / real'(to - from);
    $display("read bandwidth, %s: %0.3f lines a cycle (%0d lines in %0d cycles)", what, rate, lines, to - from);
`ifndef DHN_TB_GATE
    dhn_tb_top.u_perf.report();
`endif
    report_counters(counted, bi_entries);
    victims = longint'(bi_entries);
    tb_check(counted >= longint'(length), $sformatf("%s: counters covered %0d cycles of %0d", what, counted, length));
  endtask

  // Every agent streams in order through its own buffer, lines nobody
  // holds. Aligned buffers are 4 MiB apart. Staggered ones are shifted a
  // further stagger_lines lines per agent.
  task automatic start_streams(int unsigned lines);
    string placement = arg_str("placement", "aligned");
    int unsigned stagger = (placement == "staggered") ? arg_int("stagger_lines", 67) : 0;
    if (!(placement inside {"aligned", "staggered"})) tb_error($sformatf("unknown placement %s", placement));
    if (lines + stagger * NumAgents > BufferLines) tb_error($sformatf("%0d lines overrun a 4 MiB buffer", lines));
    for (int agent = 0; agent < NumAgents; agent++) begin
      traffic[agent] = '{enable: 1'b1, ops: lines, base: line_t'(agent) * BufferLines + line_t'(agent * stagger),
                         lines: lines, sequential: 1'b1, load_pct: 100, default: 0};
    end
  endtask

  task automatic bandwidth_environment();
    dhn_tb_top.stall_pct = 0;
    dhn_tb_top.u_mem.fixed_latency = 100;
    dhn_tb_top.u_mem.stall_on_global = 1'b0;
    dhn_tb_top.u_mem.stall_pct = arg_int("mem_stall", 10);
    dhn_tb_top.u_mesh.credit_on_global = 1'b0;
    dhn_tb_top.u_mesh.credit_stall_pct = arg_int("credit_stall", 0);
    dhn_tb_top.u_mesh.agent_depth = arg_int("mesh_agent_depth", 8);
    dhn_tb_top.u_mesh.agent_stall_pct = 0;
    comp_data_pair_cycles.delete();
    $display("bandwidth run: %0d agents, %0d outstanding each, %0d-line caches, %s, memory 100 cycles with %0d%% ready stalls, agent input stalls %0d%%, slice credit returns withheld %0d%%",
             NumAgents, arg_int("outstanding", 16), arg_int("capacity", 2048), arg_str("placement", "aligned"),
             dhn_tb_top.u_mem.stall_pct, arg_int("agent_stall", 0), dhn_tb_top.u_mesh.credit_stall_pct);
  endtask

  function automatic bit every_agent_evicted();
    for (int agent = 0; agent < NumAgents; agent++) if (agent_stats[agent].evicts == 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit any_agent_evicted();
    for (int agent = 0; agent < NumAgents; agent++) if (agent_stats[agent].evicts != 0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic stop_streams();
    for (int agent = 0; agent < NumAgents; agent++) traffic[agent].enable = 1'b0;
  endtask

  function automatic bit every_stream_running();
    for (int agent = 0; agent < NumAgents; agent++) if (traffic[agent].ops == 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic test_bandwidth();
    int unsigned window = arg_int("window", 20000);
    int unsigned capacity = arg_int("capacity", 2048);
    int unsigned settle_cycles = arg_int("bw_settle", 2000);
    bit fill_only = arg_int("fill_only", 0) != 0;
    bit target = arg_int("bw_target", 0) != 0;
    int unsigned lines = capacity + (settle_cycles + window) / NumAgents + 64;
    longint fill_from;
    longint fill_to;
    longint victims;
    int unsigned most;
    real rate;
    real fill_rate;

    if (CFG.NumSets == 4096) tb_check(spec_set(line_t'('h1000)) == 'h9E3, "the set hash gives line 1000 a set other than 9e3");
    bandwidth_environment();
    start_streams(fill_only ? capacity : lines);

    // Fill phase, from the first R beat until the first Evict
    while (dhn_tb_top.first_r_beat < 0) cycles(1);
    if (fill_only) begin
      measure_window("fill phase without Evicts", window, rate, victims);
      tb_check(!any_agent_evicted(), "an agent evicted inside the fill window");
      if (target) tb_check(rate >= LinesTarget, $sformatf("fill phase %0.3f lines a cycle, target 0.45", rate));
      stop_streams();
      return;
    end
    fill_from = cycle;
    while (!any_agent_evicted() && cycle - fill_from < window) cycles(1);
    fill_to = cycle;
    fill_rate = real'(pairs_between(fill_from, fill_to)) / real'(fill_to - fill_from);
    $display("read bandwidth, fill phase without Evicts: %0.3f lines a cycle over %0d cycles", fill_rate,
             fill_to - fill_from);

    // Steady streaming, once every cache is full
    while (!every_agent_evicted()) cycles(1);
    $display("every cache full in cycle %0d", cycle);
    cycles(settle_cycles);
    measure_window("steady streaming", window, rate, victims);
    report_set_occupancy(most);
    tb_check(every_stream_running(), "a stream ran out inside the measurement window");
    if (dhn_tb_top.u_mesh.credit_stall_pct != 0) begin
      $display("ceiling %0.3f lines a cycle with %0d%% of credit returns withheld, %0.1f%% of it reached",
               0.5 * (1.0 - real'(dhn_tb_top.u_mesh.credit_stall_pct) / 100.0),
               dhn_tb_top.u_mesh.credit_stall_pct,
               100.0 * rate / (0.5 * (1.0 - real'(dhn_tb_top.u_mesh.credit_stall_pct) / 100.0)));
    end
    if (target) tb_check(rate >= LinesTarget, $sformatf("read bandwidth %0.3f lines a cycle, target 0.45", rate));
    stop_streams();
  endtask

  // Automatic way control under aligned streaming. The watermarks would
  // drain ways on occupancy alone, so every drain the controller starts must
  // come more than 4,096 cycles after the last victim, and the victims taken
  // outside drains must not rise above the rate before automatic mode.
  localparam longint VictimQuiet = 4096;
  localparam longint PollSlack = 64;

  task automatic test_auto_ways_streaming();
    int unsigned window = arg_int("window", 8192);
    int unsigned run_cycles = arg_int("auto_cycles", 60000);
    int unsigned capacity = arg_int("capacity", 2048);
    int unsigned lines = capacity + (arg_int("bw_settle", 2000) + 2 * window + run_cycles) / (2 * NumAgents) + 64;
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] ways;
    logic [ApbDataW-1:0] occupancy;
    logic [ApbDataW-1:0] bi_low;
    logic [ApbDataW-1:0] previous_bi;
    logic [15:0] draining;
    logic [15:0] previous_draining;
    longint unsigned base_victims;
    longint unsigned value;
    longint base_from;
    longint base_lines;
    longint run_from;
    longint final_from;
    longint last_victim = -VictimQuiet - 1;
    longint final_victims = 0;
    longint final_lines;
    longint victims_outside = 0;
    int unsigned drains_started = 0;
    bit previous_busy;
    bit busy;

    bandwidth_environment();
    start_streams(lines);
    while (!every_agent_evicted()) cycles(1);
    cycles(arg_int("bw_settle", 2000));

    // Victims over a window with every way on
    apb_write_reg(RegCounterCtrl, 32'h2);
    base_from = cycle;
    cycles(window);
    base_lines = pairs_between(base_from, cycle);
    counter_read(CounterBiEntries, base_victims);
    $display("auto ways: %0d victims in %0d lines with every way on", base_victims, base_lines);

    // Watermarks that drain on occupancy alone, down to one way
    apb_read(RegOccupancy, occupancy);
    apb_write_reg(RegLowWm, CFG.NumSets);
    apb_write_reg(RegHighWm, 32'hFFFF);
    apb_write_reg(RegMinWays, 1);
    tb_check(occupancy < CFG.NumSets * CFG.NumWays,
             $sformatf("occupancy %0d would not drain a way on the watermark alone", occupancy));
    apb_read(RegStatus, status);
    apb_read(RegWayStatus, ways);
    counter_read(CounterBiEntries, value);
    previous_bi = value[31:0];
    previous_draining = ways[31:16];
    previous_busy = status[2] || previous_draining != '0;
    apb_write_reg(RegCtrl, 32'h4);

    // Poll STATUS, WAY_STATUS and BI_ENTRIES. A way newly draining is a
    // drain started, and a rise of BI_ENTRIES between two polls with no
    // drain running is a victim.
    run_from = cycle;
    final_from = run_from + run_cycles - window;
    while (cycle < run_from + run_cycles) begin
      apb_read(RegStatus, status);
      apb_read(RegWayStatus, ways);
      apb_read(RegCounters + ApbAddrW'(8 * CounterBiEntries), bi_low);
      draining = ways[31:16];
      busy = status[2] || draining != '0;
      if ((draining & ~previous_draining) != '0) begin
        drains_started++;
        tb_check(cycle - last_victim > VictimQuiet - PollSlack,
                 $sformatf("a drain started %0d cycles after a victim", cycle - last_victim));
      end
      if (!busy && !previous_busy && bi_low != previous_bi) begin
        last_victim = cycle;
        victims_outside += bi_low - previous_bi;
        if (cycle >= final_from) final_victims += bi_low - previous_bi;
      end
      previous_busy = busy;
      previous_bi = bi_low;
      previous_draining = draining;
    end
    final_lines = pairs_between(final_from, cycle);
    apb_read(RegWayStatus, ways);
    counter_read(CounterWayDrains, value);
    $display("auto ways: %0d drains started, %0d ways drained, %0d ways enabled at the end, %0d victims outside drains",
             drains_started, value, $countones(ways[15:0]), victims_outside);
    $display("auto ways: %0d victims in the last %0d lines, against %0d in %0d with every way on", final_victims,
             final_lines, base_victims, base_lines);
    tb_check(final_lines != 0 && base_lines != 0, "no line was read in a victim window");
    tb_check(real'(final_victims) * real'(base_lines) <= real'(base_victims) * real'(final_lines),
             $sformatf("victims rose under automatic way control: %0d in %0d lines against %0d in %0d", final_victims,
                       final_lines, base_victims, base_lines));
    apb_write_reg(RegCtrl, 32'h0);
    stop_streams();
  endtask

  task automatic run_bandwidth(input string name, output bit known);
    known = 1'b1;
    case (name)
      "bandwidth": fork test_bandwidth(); join
      "auto_ways_streaming": fork test_auto_ways_streaming(); join
      default: known = 1'b0;
    endcase
  endtask
