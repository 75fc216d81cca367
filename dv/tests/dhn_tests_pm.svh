// Power and maintenance tests, register checks and the short forms of the
// targets (included in dhn_top_tests)

  localparam logic [ApbAddrW-1:0] RegBuild0 = 12'h004;
  localparam logic [ApbAddrW-1:0] RegBuild1 = 12'h008;
  localparam logic [ApbAddrW-1:0] RegWayDamaged = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegLowWm = 12'h030;
  localparam logic [ApbAddrW-1:0] RegHighWm = 12'h034;
  localparam logic [ApbAddrW-1:0] RegMinWays = 12'h038;
  localparam logic [ApbAddrW-1:0] RegOccupancy = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegClockGate = 12'h040;
  localparam logic [ApbAddrW-1:0] RegRevisitWait = 12'h044;
  localparam logic [ApbAddrW-1:0] RegVictimWm = 12'h048;
  localparam logic [ApbAddrW-1:0] RegMemErrLog = 12'h070;
  localparam logic [ApbAddrW-1:0] RegMemErrAddrLo = 12'h074;
  localparam logic [ApbAddrW-1:0] RegMemErrAddrHi = 12'h078;

  localparam int unsigned NumCounters = 45;
  localparam int unsigned CounterBiEntries = 34;
  localparam int unsigned CounterWayDrains = 38;
  localparam int unsigned CounterWayEnables = 39;
  localparam int unsigned CounterGated = 40;
  localparam int unsigned NumGated = 5;

  localparam logic [ApbDataW-1:0] StatusInitDone = 32'h1;
  localparam logic [ApbDataW-1:0] StatusFlushBusy = 32'h2;
  localparam logic [ApbDataW-1:0] StatusDrainBusy = 32'h4;
  localparam logic [ApbDataW-1:0] StatusWayInitBusy = 32'h8;

  localparam int unsigned WalkRows = CFG.NumSets / CFG.NumBanks;
  localparam int unsigned DrainGrace = 24;
  localparam logic [ApbDataW-1:0] AllWays = ApbDataW'((64'h1 << CFG.NumWays) - 1);

  // Register map as the specification gives it
  typedef enum int {
    AccessRo,
    AccessRw,
    AccessW1c,
    AccessWc
  } access_e;

  typedef struct {
    string name;
    logic [ApbAddrW-1:0] offset;
    access_e access;
    logic [ApbDataW-1:0] reset;
    logic [ApbDataW-1:0] writable;
  } reg_spec_t;

  function automatic logic [ApbDataW-1:0] build0_value();
    return {7'b0, 1'(CFG.PointerDir), 8'(CFG.NumRegions), 3'b0, 5'(CFG.NumWays), 8'(NumAgents)};
  endfunction

  function automatic logic [ApbDataW-1:0] build1_value();
    return {8'(CFG.BufLines), 8'(CFG.PocEntries), 16'(CFG.NumSets)};
  endfunction

  function automatic void register_map(ref reg_spec_t map[$]);
    map.delete();
    map.push_back('{"ID", 12'h000, AccessRo, 32'h4448_4E00, 32'h0});
    map.push_back('{"BUILD0", RegBuild0, AccessRo, build0_value(), 32'h0});
    map.push_back('{"BUILD1", RegBuild1, AccessRo, build1_value(), 32'h0});
    map.push_back('{"CTRL", RegCtrl, AccessRw, 32'h0, 32'h6});
    map.push_back('{"STATUS", RegStatus, AccessRo, 32'h0, 32'h0});
    map.push_back('{"WAY_ENABLE", RegWayEnable, AccessRw, AllWays, AllWays});
    map.push_back('{"WAY_STATUS", RegWayStatus, AccessRo, 32'h0, 32'h0});
    map.push_back('{"WAY_POWER", RegWayPower, AccessRo, 32'h0, 32'h0});
    map.push_back('{"WAY_DAMAGED", RegWayDamaged, AccessRo, 32'h0, 32'h0});
    map.push_back('{"LOW_WM", RegLowWm, AccessRw, 32'h0, 32'hFFFF});
    map.push_back('{"HIGH_WM", RegHighWm, AccessRw, 32'hFFFF, 32'hFFFF});
    map.push_back('{"MIN_WAYS", RegMinWays, AccessRw, 32'h1, 32'h1F});
    map.push_back('{"OCCUPANCY", RegOccupancy, AccessRo, 32'h0, 32'h0});
    map.push_back('{"CLOCK_GATE", RegClockGate, AccessRw, 32'hF, 32'hF});
    map.push_back('{"REVISIT_WAIT", RegRevisitWait, AccessRw, 32'h40, 32'hFFFF});
    map.push_back('{"VICTIM_WM", RegVictimWm, AccessRw, 32'h10, 32'hFFFF});
    map.push_back('{"IRQ_STATUS", RegIrqStatus, AccessW1c, 32'h0, 32'h0});
    map.push_back('{"IRQ_ENABLE", RegIrqEnable, AccessRw, 32'h0, 32'hF});
    map.push_back('{"ECC_LOG", RegEccLog, AccessW1c, 32'h0, 32'h0});
    map.push_back('{"ECC_CORR_COUNT", RegEccCorrCount, AccessWc, 32'h0, 32'h0});
    map.push_back('{"ECC_UNCORR_COUNT", RegEccUncorrCount, AccessWc, 32'h0, 32'h0});
    map.push_back('{"ECC_INJECT", RegEccInject, AccessRw, 32'h0, 32'h7});
    map.push_back('{"MEM_ERR_LOG", RegMemErrLog, AccessW1c, 32'h0, 32'h0});
    map.push_back('{"MEM_ERR_ADDR_LO", RegMemErrAddrLo, AccessRo, 32'h0, 32'h0});
    map.push_back('{"MEM_ERR_ADDR_HI", RegMemErrAddrHi, AccessRo, 32'h0, 32'h0});
    map.push_back('{"COUNTER_CTRL", RegCounterCtrl, AccessRw, 32'h0, 32'h1});
    for (int index = 0; index < 2 * NumCounters; index++) begin
      map.push_back('{$sformatf("counter %0d %s", index / 2, (index % 2 != 0) ? "high" : "low"),
                      RegCounters + ApbAddrW'(4 * index), AccessRo, 32'h0, 32'h0});
    end
  endfunction

  function automatic bit mapped(logic [ApbAddrW-1:0] addr, const ref reg_spec_t map[$]);
    foreach (map[index]) if (map[index].offset[ApbAddrW-1:2] == addr[ApbAddrW-1:2]) return 1'b1;
    return 1'b0;
  endfunction

  // Direct APB accesses with the refusal reported, for the register test only
  task automatic apb_raw(bit write, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] wdata, logic [3:0] strb,
                         output logic [ApbDataW-1:0] rdata, output logic slverr);
    bit timed_out;
    dhn_tb_top.u_apb.transfer(write, addr, wdata, strb, rdata, slverr, timed_out);
  endtask

  // ECC_INJECT is written like any RW register until ARM is set. While ARM
  // reads 1 every write is ignored, with ARM set or clear. The injection then
  // lands in the next directory write, so ARM clears, and a reset takes the
  // damage away again.
  task automatic expect_ecc_inject(logic [ApbDataW-1:0] write_value, logic [ApbDataW-1:0] expected, string when);
    logic [ApbDataW-1:0] data;
    logic slverr;
    apb_raw(1'b1, RegEccInject, write_value, 4'hF, data, slverr);
    tb_check(!slverr, $sformatf("write of %08h to ECC_INJECT got PSLVERR", write_value));
    cycles(4);
    apb_raw(1'b0, RegEccInject, '0, '0, data, slverr);
    tb_check(!slverr && data == expected, $sformatf("ECC_INJECT reads %08h after writing %08h %s, expected %08h", data,
                                                    write_value, when, expected));
  endtask

  task automatic test_ecc_inject_register();
    logic [ApbDataW-1:0] data;
    expect_ecc_inject(32'hFFFF_FFFE, 32'h6, "while not armed");
    expect_ecc_inject(32'h0000_0004, 32'h4, "while not armed");
    expect_ecc_inject(32'h0, 32'h0, "while not armed");
    expect_ecc_inject(32'hA5A5_A5A5, 32'h5, "while not armed");
    expect_ecc_inject(32'h0, 32'h5, "while armed");
    expect_ecc_inject(32'h5A5A_5A5A, 32'h5, "while armed");
    expect_ecc_inject(32'hFFFF_FFFE, 32'h5, "while armed");
    expect_ecc_inject(32'h0000_0003, 32'h5, "while armed");
    expect_ecc_inject(32'h0000_0007, 32'h5, "while armed");
    push_load(0, fresh());
    settle();
    apb_read(RegEccInject, data);
    tb_check(data[0] == 1'b0, $sformatf("ECC_INJECT reads %08h after a directory write, ARM still set", data));
    restart();
    cycles(40);
  endtask

  // Every register: reset value in the first access after a reset, value
  // after the init walk, read-back of every writable bit, writes to
  // read-only registers ignored, and PSLVERR on every unmapped word
  task automatic test_registers();
    reg_spec_t map[$];
    logic [ApbDataW-1:0] data;
    logic [ApbDataW-1:0] patterns[5] = '{32'hFFFF_FFFF, 32'h0, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0};
    logic slverr;
    int unsigned refused = 0;
    register_map(map);

    foreach (map[index]) begin
      dhn_tb_top.reset_system(4);
      apb_raw(1'b0, map[index].offset, '0, '0, data, slverr);
      tb_check(dhn_tb_top.u_apb.last_wait_states == 1 && !slverr,
               $sformatf("%s read from cycle 1: %0d wait states, PSLVERR %0d", map[index].name,
                         dhn_tb_top.u_apb.last_wait_states, slverr));
      if (map[index].offset == RegCounters) begin
        tb_check(data < 4, $sformatf("CYCLES reads %0d in cycle 3 after reset", data));
      end else begin
        tb_check(data == map[index].reset, $sformatf("%s reads %08h in cycle 3 after reset, reset value %08h",
                                                     map[index].name, data, map[index].reset));
      end
    end
    dhn_tb_top.wait_ready();
    cycles(40);
    test_ecc_inject_register();

    // After the init walk every way is powered and enabled
    foreach (map[index]) begin
      logic [ApbDataW-1:0] expected = map[index].reset;
      if (map[index].offset >= RegCounters) continue;
      case (map[index].offset)
        RegStatus: expected = StatusInitDone;
        RegWayStatus: expected = AllWays;
        RegWayPower: expected = AllWays << 16;
        default: ;
      endcase
      apb_raw(1'b0, map[index].offset, '0, '0, data, slverr);
      tb_check(!slverr && data == expected, $sformatf("%s reads %08h after the init walk, expected %08h%s",
                                                      map[index].name, data, expected, slverr ? " (PSLVERR)" : ""));
    end

    // Read-back. A write that would leave no way enabled is ignored.
    patterns[4] = $urandom;
    foreach (map[index]) begin
      logic [ApbDataW-1:0] kept = map[index].reset;
      if (map[index].access != AccessRw || map[index].offset == RegEccInject) continue;
      foreach (patterns[pattern]) begin
        logic [ApbDataW-1:0] expected = patterns[pattern] & map[index].writable;
        if (map[index].offset == RegWayEnable && expected == '0) expected = kept;
        apb_raw(1'b1, map[index].offset, patterns[pattern], 4'hF, data, slverr);
        tb_check(!slverr, $sformatf("write of %s got PSLVERR", map[index].name));
        cycles(4);
        apb_raw(1'b0, map[index].offset, '0, '0, data, slverr);
        tb_check(!slverr && data == expected, $sformatf("%s reads %08h after writing %08h, expected %08h",
                                                        map[index].name, data, patterns[pattern], expected));
        kept = expected;
      end
      apb_raw(1'b1, map[index].offset, map[index].reset, 4'hF, data, slverr);
    end
    apb_poll(RegWayStatus, AllWays, '1, 2000);

    // Address bits [1:0], strb and prot are ignored
    apb_raw(1'b1, RegLowWm | 12'h3, 32'h1234, 4'h0, data, slverr);
    apb_raw(1'b0, RegLowWm | 12'h1, '0, '0, data, slverr);
    tb_check(!slverr && data == 32'h1234, $sformatf("LOW_WM written at offset 3 with no strobes reads %08h", data));
    apb_write_reg(RegLowWm, 32'h0);

    // WAY_ENABLE ignores writes while the automatic controller runs
    apb_write_reg(RegCtrl, 32'h4);
    apb_write_reg(RegWayEnable, 32'h1);
    cycles(4);
    apb_read(RegWayEnable, data);
    tb_check(data == AllWays, $sformatf("WAY_ENABLE took %08h while AUTO_WAYS was set", data));
    apb_write_reg(RegCtrl, 32'h0);

    // Writes to read-only and clear-type registers. The flush started by the
    // CTRL write above has set FLUSH_DONE, and nothing else is logged.
    apb_read(RegIrqStatus, data);
    tb_check(data == 32'h8, $sformatf("IRQ_STATUS %08h after a flush of an empty slice", data));
    // The CYCLES and GATED counters run on an idle slice, so a counter
    // must only not have gone back.
    foreach (map[index]) begin
      logic [ApbDataW-1:0] previous;
      logic [ApbDataW-1:0] expected;
      bit counter = map[index].offset >= RegCounters;
      if (map[index].access == AccessRw) continue;
      apb_raw(1'b0, map[index].offset, '0, '0, previous, slverr);
      apb_raw(1'b1, map[index].offset, 32'hFFFF_FFFF, 4'hF, data, slverr);
      tb_check(!slverr, $sformatf("write to %s got PSLVERR", map[index].name));
      apb_raw(1'b0, map[index].offset, '0, '0, data, slverr);
      expected = (map[index].access == AccessRo) ? previous : 32'h0;
      tb_check(counter ? data >= previous : data == expected,
               $sformatf("%s reads %08h after a write of all ones, %08h before", map[index].name, data, previous));
    end
    tb_check(dhn_tb_top.irq === 1'b0, "irq_o is high with nothing logged");

    // Every unmapped word is refused, reads 0 and changes nothing
    for (int word = 0; word < 1024; word++) begin
      logic [ApbAddrW-1:0] addr = ApbAddrW'(4 * word);
      if (mapped(addr, map)) continue;
      apb_raw(1'b0, addr, '0, '0, data, slverr);
      tb_check(slverr && data == '0, $sformatf("read of unmapped %03h: PSLVERR %0d, data %08h", addr, slverr, data));
      apb_raw(1'b1, addr, 32'hFFFF_FFFF, 4'hF, data, slverr);
      tb_check(slverr, $sformatf("write of unmapped %03h was not refused", addr));
      refused++;
    end
    foreach (map[index]) begin
      logic [ApbDataW-1:0] expected = map[index].reset;
      if (map[index].offset >= RegCounters) continue;
      case (map[index].offset)
        RegStatus: expected = StatusInitDone;
        RegWayStatus: expected = AllWays;
        RegWayPower: expected = AllWays << 16;
        default: ;
      endcase
      apb_raw(1'b0, map[index].offset, '0, '0, data, slverr);
      tb_check(data == expected, $sformatf("%s reads %08h after the unmapped writes, expected %08h", map[index].name,
                                           data, expected));
    end
    $display("registers: %0d mapped words checked, %0d unmapped words refused", map.size(), refused);

    // Some traffic after a reset, so the run checks data too and a stuck
    // injection cannot reach it
    restart();
    dhn_tb_top.start_traffic(50, line_t'(1) << 28, 64, 1'b0);
    settle();
  endtask

  // Model views

  // Lines with a directory entry, as the flows left it. Call at a quiet point.
  function automatic int unsigned model_entries(ref bit held[line_t]);
    ref_model::close_finished_bi();
    ref_model::directory_lines(held);
    return held.size();
  endfunction

  task automatic check_occupancy(string when);
    bit held[line_t];
    logic [ApbDataW-1:0] data;
    int unsigned entries = model_entries(held);
    apb_read(RegOccupancy, data);
    tb_check(data == entries, $sformatf("%s: OCCUPANCY reads %0d, the directory holds %0d entries", when, data,
                                        entries));
  endtask

  // The agents are idle, but a walk may still be moving entries into the BI
  // tracker. The invariants hold only when no pipeline operation is open.
  task automatic wait_slice_quiet(string when);
    int unsigned quiet = 0;
    for (int unsigned waited = 0; waited < 20000 && quiet < 32; waited++) begin
      quiet = u_invariants.slice_settled() ? quiet + 1 : 0;
      cycles(1);
    end
    tb_check(quiet >= 32, $sformatf("%s: the filter pipeline never went quiet", when));
  endtask

  task automatic quiet_check(string when);
    settle();
    wait_slice_quiet(when);
    check_occupancy(when);
    u_invariants.check(when);
  endtask

  // Memory holds the latest value of every line the model has seen that no
  // agent holds dirty
  function automatic void check_memory(string when);
    int unsigned wrong = 0;
    foreach (ref_model::versions[line]) begin
      line_t pa_line = (line << SliceIdW) | line_t'(slice_id);
      if (holders.exists(line) && holders[line].dirty != '0) continue;
      if (dhn_tb_top.u_mem.read_line(pa_line) !== ref_model::value_of(line)) begin
        if (wrong++ < 4) tb_error($sformatf("%s: memory holds a stale copy of line %0h", when, line));
      end
    end
    tb_check(wrong == 0, $sformatf("%s: %0d lines stale in memory", when, wrong));
  endfunction

  // Empty directory: no narrow valid bit, every region count zero, no
  // agent holding a line and memory up to date
  function automatic void check_directory_empty(string when);
    int valid_ways = 0;
    int counted = 0;
    for (int set = 0; set < CFG.NumSets; set++) begin
      for (int way = 0; way < CFG.NumWays; way++) valid_ways += u_invariants.narrow_valid(set, way);
    end
    for (int region = 0; region < CFG.NumRegions; region++) begin
      if (u_invariants.region_valid(region)) counted += u_invariants.region_count(region);
    end
    tb_check(valid_ways == 0, $sformatf("%s: %0d directory entries are still valid", when, valid_ways));
    tb_check(counted == 0, $sformatf("%s: region registers still count %0d entries", when, counted));
    for (int region = 0; region < CFG.NumRegions; region++) begin
      tb_check(!u_invariants.region_valid(region), $sformatf("%s: region register %0d is not free", when, region));
    end
    tb_check(holders.size() == 0, $sformatf("%s: agents still hold %0d lines", when, holders.size()));
    check_memory(when);
  endfunction

  function automatic bit agent_holds(int agent, line_t line);
    return holders.exists(line) && holders[line].valid[agent];
  endfunction

  // Lines of every kind, up to per_set in each set: dirty, shared and owned
  task automatic fill_sets(int unsigned per_set, ref line_t lines[$]);
    for (int set = 0; set < CFG.NumSets; set++) begin
      for (int unsigned index = 0; index < per_set; index++) begin
        line_t line = fresh(set);
        int first = $urandom_range(NumAgents - 1, 0);
        int second = (first + 1 + $urandom_range(NumAgents - 2, 0)) % NumAgents;
        lines.push_back(line);
        case ($urandom_range(2, 0))
          0: push_store(first, line, 0, {$urandom, $urandom});
          1: begin
            push_load(first, line);
            push_idle(first, 40);
            push_load(second, line);
          end
          default: begin
            push_store(first, line, 8, {$urandom, $urandom});
            push_idle(first, 40);
            push_load(second, line);
          end
        endcase
      end
    end
    settle();
  endtask

  // Flush bookkeeping: lines with an entry when the flush starts, and how
  // often each had left the directory by then
  longint released_at_start[line_t];

  function automatic int unsigned flush_snapshot();
    bit held[line_t];
    ref_model::directory_lines(held);
    released_at_start.delete();
    foreach (held[line]) released_at_start[line] = ref_model::released_count(line);
    return held.size();
  endfunction

  // Lines whose entry a request may still free: wait for their services,
  // because the model sees a flow only when it completes
  task automatic wait_snapshot_services(int unsigned limit);
    for (int unsigned waited = 0; waited < limit; waited += 10) begin
      bit busy = 1'b0;
      foreach (released_at_start[line]) begin
        if (ref_model::released_count(line) == released_at_start[line] && ref_model::line_busy(line)) busy = 1'b1;
      end
      if (!busy) return;
      cycles(10);
    end
  endtask

  function automatic int unsigned flush_left_behind(string when);
    int unsigned left = 0;
    foreach (released_at_start[line]) begin
      if (ref_model::released_count(line) == released_at_start[line]) begin
        if (left++ < 4) tb_error($sformatf("%s: line %0h kept its entry through the flush", when, line));
      end
    end
    return left;
  endfunction

  // Start a flush and wait for STATUS.FLUSH_BUSY to clear
  task automatic run_flush(string when, int unsigned poll_reads = 4000);
    logic [ApbDataW-1:0] data;
    bit busy_seen = 1'b0;
    apb_write_reg(RegCtrl, 32'h1);
    for (int attempt = 0; attempt < 3 && !busy_seen; attempt++) begin
      apb_read(RegStatus, data);
      busy_seen = data[1];
    end
    tb_check(busy_seen, $sformatf("%s: STATUS never showed FLUSH_BUSY after CTRL.FLUSH", when));
    apb_poll(RegStatus, 32'h0, StatusFlushBusy, poll_reads);
  endtask

  // Flush of a quiet slice: afterwards nothing is cached anywhere
  task automatic test_flush_result();
    logic [ApbDataW-1:0] data;
    line_t lines[$];
    bit held[line_t];
    longint unsigned bi_before;
    longint unsigned bi_after;
    int unsigned entries;
    fill_sets(CFG.NumWays - 1, lines);
    entries = model_entries(held);
    check_occupancy("before the flush");
    void'(flush_snapshot());
    counter_read(CounterBiEntries, bi_before);
    apb_write_reg(RegIrqEnable, 32'h8);
    run_flush("flush of a quiet slice");
    cycles(2);
    tb_check(dhn_tb_top.irq === 1'b1, "irq_o is low after a flush with FLUSH_DONE enabled");
    apb_read(RegIrqStatus, data);
    tb_check(data == 32'h8, $sformatf("IRQ_STATUS %08h after a flush", data));
    apb_write_reg(RegIrqStatus, 32'h8);
    cycles(2);
    tb_check(dhn_tb_top.irq === 1'b0, "irq_o stays high after FLUSH_DONE was cleared");
    apb_write_reg(RegIrqEnable, 32'h0);
    settle();
    void'(model_entries(held));
    tb_check(flush_left_behind("flush of a quiet slice") == 0, "the flush left entries behind");
    counter_read(CounterBiEntries, bi_after);
    tb_check(bi_after - bi_before == entries, $sformatf("the flush allocated %0d BI entries for %0d entries",
                                                        bi_after - bi_before, entries));
    check_directory_empty("after a flush of a quiet slice");
    check_occupancy("after a flush of a quiet slice");
    u_invariants.check("after a flush of a quiet slice");

    // The slice works normally afterwards, and a second flush empties it again
    dhn_tb_top.start_traffic(arg_int("ops", 150), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    settle();
    run_flush("second flush");
    settle();
    void'(model_entries(held));
    check_directory_empty("after the second flush");
  endtask

  // Flush under random traffic. Anchor lines sit in sets the traffic does
  // not reach, held by an agent that takes no part in it, so only the walk
  // can remove them. Then flushes over traffic that reaches every set, with
  // agents holding back snoops and CompAcks at random.
  task automatic test_flush_traffic();
    int anchor_agent = NumAgents - 1;
    int unsigned half = CFG.NumSets / 2;
    line_t traffic_base = (line_t'(1) << 28) + line_t'(CFG.NumSets);
    bit reached[int];
    line_t anchors[$];
    bit held[line_t];
    int unsigned rounds = arg_int("rounds", 3);

    // The traffic's lines share one tag, so they reach exactly half the sets
    for (int unsigned index = 0; index < half; index++) reached[line_set(traffic_base + line_t'(index))] = 1'b1;
    for (int set = 0; set < CFG.NumSets; set++) begin
      if (reached.exists(set)) continue;
      for (int way = 0; way + 1 < CFG.NumWays; way++) begin
        line_t line = fresh(set);
        anchors.push_back(line);
        if (way == 0) push_store(anchor_agent, line, 0, {$urandom, $urandom});
        else push_load(anchor_agent, line);
      end
    end
    settle();
    dhn_tb_top.start_traffic(arg_int("ops", 300), traffic_base, half, 1'b0);
    traffic[anchor_agent].enable = 1'b0;
    cycles(300);
    void'(flush_snapshot());
    tb_check(released_at_start.size() >= anchors.size(), "the anchor lines have no entries before the flush");
    run_flush("flush beside traffic");
    wait_snapshot_services(3000);
    tb_check(flush_left_behind("flush beside traffic") == 0, "the flush beside traffic left entries behind");
    foreach (anchors[index]) begin
      tb_check(!agent_holds(anchor_agent, anchors[index]),
               $sformatf("agent %0d still holds anchor line %0h after the flush", anchor_agent, anchors[index]));
    end
    quiet_check("after a flush beside traffic");
    check_memory("after a flush beside traffic");

    dhn_tb_top.holds_running = 1'b1;
    fork
      dhn_tb_top.toggle_holds();
    join_none
    dhn_tb_top.start_traffic(arg_int("ops", 300), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    for (int round = 0; round < rounds; round++) begin
      cycles($urandom_range(800, 200));
      void'(flush_snapshot());
      run_flush($sformatf("flush %0d under traffic", round));
      wait_snapshot_services(3000);
      tb_check(flush_left_behind($sformatf("flush %0d under traffic", round)) == 0,
               $sformatf("flush %0d under traffic left entries behind", round));
    end
    dhn_tb_top.holds_running = 1'b0;
    quiet_check("after flushes under traffic");
  endtask

  // Way monitor: allocations into one way, and writes to it while it is off
  int monitor_way = -1;
  bit monitor_forbid;
  longint monitor_allocations;
  longint monitor_violations;
  bit monitor_valid[int];
  logic [127:0] monitor_words[int];
  bit monitor_frozen;

  typedef struct {
    int way;
    bit off;
    longint at;
  } power_event_t;

  power_event_t power_events[$];
  logic [CFG.NumWays-1:0] power_off_seen;

  always @(posedge clk) begin
    if (!dhn_tb_top.rst_n) begin
      power_off_seen <= '0;
    end else begin
      for (int way = 0; way < CFG.NumWays; way++) begin
        if (dhn_tb_top.way_power_off[way] != power_off_seen[way]) begin
          power_events.push_back('{way: way, off: dhn_tb_top.way_power_off[way], at: dhn_tb_top.edge_count});
        end
      end
      power_off_seen <= dhn_tb_top.way_power_off;
    end
  end

  always @(posedge clk) begin
    if (dhn_tb_top.rst_n && monitor_way >= 0) begin
      for (int set = 0; set < CFG.NumSets; set++) begin
        automatic bit valid = u_invariants.narrow_valid(set, monitor_way);
        if (valid && !(monitor_valid.exists(set) && monitor_valid[set])) begin
          monitor_allocations++;
          if (monitor_forbid) begin
            monitor_violations++;
            tb_error($sformatf("way %0d took an entry in set %0d while it takes no allocations", monitor_way, set));
          end
        end
        monitor_valid[set] = valid;
        if (monitor_frozen && monitor_words.exists(set) && u_invariants.wide_word(set, monitor_way) !== monitor_words[set]) begin
          monitor_violations++;
          tb_error($sformatf("way %0d of set %0d was written while the way was powered off", monitor_way, set));
          monitor_words[set] = u_invariants.wide_word(set, monitor_way);
        end
      end
    end
  end

  function automatic void watch_way(int way, bit forbid);
    monitor_way = way;
    monitor_forbid = forbid;
    monitor_valid.delete();
    for (int set = 0; set < CFG.NumSets; set++) monitor_valid[set] = u_invariants.narrow_valid(set, way);
  endfunction

  function automatic void freeze_way(bit frozen);
    monitor_frozen = frozen;
    monitor_words.delete();
    if (frozen) for (int set = 0; set < CFG.NumSets; set++) monitor_words[set] = u_invariants.wide_word(set, monitor_way);
  endfunction

  function automatic int unsigned way_entries(int way);
    int unsigned count = 0;
    for (int set = 0; set < CFG.NumSets; set++) count += u_invariants.narrow_valid(set, way);
    return count;
  endfunction

  task automatic wait_power_off(int way, bit off, int unsigned limit, string when);
    int unsigned waited = 0;
    while (dhn_tb_top.way_power_off[way] !== off && waited < limit) begin
      cycles(1);
      waited++;
    end
    tb_check(dhn_tb_top.way_power_off[way] === off, $sformatf("%s: way_power_off_o[%0d] not %0d within %0d cycles",
                                                              when, way, off, limit));
  endtask

  // Drain a way with no traffic and wait for its power-off
  task automatic drain_quietly(int way);
    apb_write_reg(RegWayEnable, AllWays & ~(32'h1 << way));
    wait_power_off(way, 1'b1, 20000, $sformatf("drain of way %0d", way));
    settle();
  endtask

  // Drain under traffic, with the invariants checked at quiet points while
  // the way drains. Every agent holds back its CompAcks around the start of
  // the drain, so the walk passes over entries with requests in progress and
  // comes back to them only after REVISIT_WAIT, which is long. When the
  // CompAcks go, we stop the traffic until the slice is quiet, so the first
  // check falls well inside that wait, and then run bursts of traffic with a
  // check after each until the way is off.
  task automatic test_drain_traffic();
    int way = CFG.NumWays - 1;
    int unsigned bursts = 0;
    int unsigned checks_in_drain = 0;
    int unsigned revisit_wait = arg_int("revisit_wait", 4000);
    logic [ApbDataW-1:0] data;
    longint stopped_at;
    longint unsigned bi_before;
    longint unsigned drains_before;
    longint unsigned drains_after;
    longint unsigned enables_before;
    longint unsigned enables_after;
    counter_read(CounterBiEntries, bi_before);
    counter_read(CounterWayDrains, drains_before);
    counter_read(CounterWayEnables, enables_before);
    apb_write_reg(RegRevisitWait, revisit_wait);
    dhn_tb_top.start_traffic(arg_int("ops", 200), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    cycles(800);
    tb_check(way_entries(way) != 0, $sformatf("way %0d holds nothing before its drain", way));
    for (int agent = 0; agent < NumAgents; agent++) hold_acks[agent] = 1'b1;
    cycles(60);
    apb_write_reg(RegWayEnable, AllWays & ~(32'h1 << way));

    // An allocation that chose the way before the write took effect may
    // still be on its way through the pipeline and write queue
    cycles(4 + DrainGrace);
    watch_way(way, 1'b1);
    apb_read(RegWayStatus, data);
    tb_check(!data[way], $sformatf("WAY_STATUS %08h: way %0d still takes allocations after its drain began", data,
                                   way));
    cycles(100);

    // Quiet point inside the drain
    dhn_tb_top.stop_traffic();
    dhn_tb_top.u_io0.traffic_ops = 0;
    dhn_tb_top.u_io1.traffic_ops = 0;
    stopped_at = cycle;
    for (int agent = 0; agent < NumAgents; agent++) hold_acks[agent] = 1'b0;
    settle();
    wait_slice_quiet("with traffic stopped during the drain");
    apb_read(RegStatus, data);
    tb_check(dhn_tb_top.way_power_off[way] !== 1'b1 && data[2],
             $sformatf("way %0d finished draining within %0d cycles of the traffic stop (STATUS %08h), REVISIT_WAIT %0d",
                       way, cycle - stopped_at, data, revisit_wait));
    if (dhn_tb_top.way_power_off[way] !== 1'b1) checks_in_drain++;
    u_invariants.check($sformatf("during the drain of way %0d, traffic stopped", way));
    check_occupancy("during the drain, traffic stopped");
    $display("drain under traffic: slice quiet %0d cycles after the traffic stop, way %0d still draining",
             cycle - stopped_at, way);

    // Traffic again, with snoops and CompAcks held at random
    dhn_tb_top.holds_running = 1'b1;
    fork
      dhn_tb_top.toggle_holds();
    join_none
    while (dhn_tb_top.way_power_off[way] !== 1'b1 && bursts < 20) begin
      dhn_tb_top.start_traffic(arg_int("ops", 200) / 4, line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
      cycles(100);
      settle();
      wait_slice_quiet("during the drain");
      checks_in_drain += (dhn_tb_top.way_power_off[way] !== 1'b1);
      u_invariants.check($sformatf("during the drain of way %0d, after burst %0d", way, bursts));
      apb_read(RegWayStatus, data);
      tb_check(!data[way] && data[16+way] == !dhn_tb_top.way_power_off[way],
               $sformatf("WAY_STATUS %08h while way %0d drains", data, way));
      bursts++;
    end
    $display("drain under traffic: %0d quiet checks while way %0d was still draining", checks_in_drain, way);
    wait_power_off(way, 1'b1, 20000, "drain under traffic");
    apb_write_reg(RegRevisitWait, 32'h40);
    tb_check(way_entries(way) == 0, $sformatf("way %0d powered off with %0d valid entries", way, way_entries(way)));
    apb_read(RegWayStatus, data);
    tb_check(data[way] == 1'b0 && data[16+way] == 1'b0, $sformatf("WAY_STATUS %08h after way %0d powered off", data,
                                                                  way));
    apb_read(RegWayPower, data);
    tb_check(data[way] == 1'b1, $sformatf("WAY_POWER %08h after way %0d powered off", data, way));
    apb_read(RegStatus, data);
    tb_check(data[2] == 1'b0, $sformatf("STATUS %08h still shows a drain", data));
    counter_read(CounterWayDrains, drains_after);
    tb_check(drains_after == drains_before + 1, $sformatf("WAY_DRAINS counted %0d drains for one",
                                                          drains_after - drains_before));

    // Traffic goes on with the way off
    dhn_tb_top.start_traffic(arg_int("ops", 200), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    settle();
    dhn_tb_top.holds_running = 1'b0;
    quiet_check($sformatf("with way %0d drained", way));
    check_bi_growth(bi_before, "the drain");
    tb_check(monitor_violations == 0, "the drained way took entries");
    monitor_way = -1;
    apb_write_reg(RegWayEnable, AllWays);
    apb_poll(RegWayStatus, AllWays, AllWays, 4000);
    counter_read(CounterWayEnables, enables_after);
    tb_check(enables_after == enables_before + 1, $sformatf("WAY_ENABLES counted %0d enables for one",
                                                            enables_after - enables_before));
    quiet_check("after the drained way came back");
  endtask

  task automatic check_bi_growth(longint unsigned count_before, string what);
    longint unsigned count_after;
    counter_read(CounterBiEntries, count_after);
    tb_check(count_after > count_before, $sformatf("%s allocated no BI entry", what));
  endtask

  // Re-enable a drained way under traffic. With hold_cycles = 0 the way's
  // power-good never comes, and the way must stay closed without a hang.
  task automatic test_way_enable(bit never);
    int way = CFG.NumWays - 1;
    int unsigned hold_cycles = arg_int("hold_cycles", 30 * WalkRows + 400);
    logic [ApbDataW-1:0] data;
    longint enabled_at;
    longint good_at;
    longint unsigned enables_before;
    longint unsigned enables_after;
    dhn_tb_top.start_traffic(60, line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    settle();
    drain_quietly(way);
    watch_way(way, 1'b1);
    freeze_way(1'b1);
    dhn_tb_top.power_hold[way] = 1'b1;
    dhn_tb_top.start_traffic(arg_int("ops", 300), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    cycles(100);
    counter_read(CounterWayEnables, enables_before);
    apb_write_reg(RegWayEnable, AllWays);
    wait_power_off(way, 1'b0, 8, "re-enable");

    // Closed while power-good is low
    for (int sample = 0; sample < (never ? 40 : 8); sample++) begin
      cycles(hold_cycles / 8);
      apb_read(RegWayStatus, data);
      tb_check(!data[way], $sformatf("WAY_STATUS %08h: way %0d enabled without power-good", data, way));
      apb_read(RegStatus, data);
      tb_check(data[3], $sformatf("STATUS %08h: no WAY_INIT_BUSY while way %0d waits for power-good", data, way));
      apb_read(RegWayPower, data);
      tb_check(!data[way] && !data[16+way], $sformatf("WAY_POWER %08h while way %0d waits for power-good", data, way));
    end
    if (never) begin
      settle();
      apb_read(RegWayStatus, data);
      tb_check(!data[way], $sformatf("WAY_STATUS %08h: way %0d enabled without power-good", data, way));
      quiet_check($sformatf("with way %0d waiting for power-good", way));
      tb_check(monitor_allocations == 0 && monitor_violations == 0, "a way without power took entries");
    end

    // Power-good arrives, then the way-init walk, then allocations
    freeze_way(1'b0);
    dhn_tb_top.power_hold[way] = 1'b0;
    while (!dhn_tb_top.way_power_good[way]) cycles(1);
    good_at = dhn_tb_top.edge_count;
    cycles(WalkRows);
    monitor_forbid = 1'b0;
    monitor_allocations = 0;
    do begin
      apb_read(RegWayStatus, data);
    end while (!data[way] && dhn_tb_top.edge_count - good_at < 4000);
    enabled_at = dhn_tb_top.edge_count;
    tb_check(data[way], $sformatf("way %0d not enabled 4000 cycles after its power-good", way));
    counter_read(CounterWayEnables, enables_after);
    tb_check(enables_after == enables_before + 1, $sformatf("WAY_ENABLES counted %0d enables for one",
                                                            enables_after - enables_before));
    tb_check(enabled_at - good_at >= 1 + WalkRows, $sformatf("way %0d enabled %0d cycles after its power-good rose",
                                                             way, enabled_at - good_at));
    dhn_tb_top.start_traffic(arg_int("ops", 300), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    settle();
    tb_check(monitor_allocations != 0, $sformatf("way %0d took no entry after it came back", way));
    monitor_way = -1;
    quiet_check("after the way came back");
  endtask

  // The automatic controller, as the specification states it
  function automatic logic [ApbDataW-1:0] auto_next(logic [ApbDataW-1:0] enabled, int unsigned occupancy,
                                                    int unsigned low, int unsigned high, int unsigned min_ways);
    int unsigned ways = $countones(enabled);
    if (min_ways < 1) min_ways = 1;
    if (occupancy < low * ways && ways > min_ways) begin
      for (int way = CFG.NumWays - 1; way >= 0; way--) if (enabled[way]) return enabled & ~(32'h1 << way);
    end else if (occupancy > high * ways && ways < CFG.NumWays) begin
      for (int way = 0; way < CFG.NumWays; way++) if (!enabled[way]) return enabled | (32'h1 << way);
    end
    return enabled;
  endfunction

  // Last BI snoop, no earlier than the last victim an allocation took
  localparam int unsigned VictimWindow = 4096;
  longint last_bi_snoop = -1;

  always @(posedge clk) begin
    if (dhn_tb_top.rst_n && dhn_tb_top.snp_valid && dhn_tb_top.snp_flit.home_txn >= HomeTxnW'(BiTxnBase)
        && dhn_tb_top.snp_flit.home_txn < HomeTxnW'(BiTxnBase + CFG.BiEntries)) begin
      last_bi_snoop <= cycle;
    end
  end

  // At a quiet point the controller must be at rest under the rule. A drain
  // waits until no allocation has taken a victim for VictimWindow cycles, and
  // we cannot tell an allocation's BI from a walk's at the ports, so the
  // looks start that long after the last BI snoop of any kind.
  task automatic check_auto_rest(string when, int unsigned low, int unsigned high, int unsigned min_ways,
                                 logic [ApbDataW-1:0] expected);
    logic [ApbDataW-1:0] enabled = '0;
    logic [ApbDataW-1:0] status;
    logic [ApbDataW-1:0] occupancy;
    logic [ApbDataW-1:0] previous = '1;
    settle();
    while (last_bi_snoop >= 0 && cycle - last_bi_snoop <= VictimWindow + 16) cycles(64);

    // The controller may start its next step just after a walk ends, so wait
    // until WAY_ENABLE reads the same on two quiet looks
    for (int look = 0; look < 20 && enabled !== previous; look++) begin
      previous = enabled;
      apb_poll(RegStatus, StatusInitDone, StatusFlushBusy | StatusDrainBusy | StatusWayInitBusy | StatusInitDone,
               2000);
      cycles(200);
      apb_read(RegWayEnable, enabled);
    end
    wait_slice_quiet(when);
    apb_read(RegWayStatus, status);
    apb_read(RegOccupancy, occupancy);
    check_occupancy(when);
    $display("automatic ways, %s: WAY_ENABLE %0h, WAY_STATUS %08h, OCCUPANCY %0d", when, enabled, status, occupancy);
    tb_check(enabled == expected, $sformatf("%s: WAY_ENABLE %0h, expected %0h", when, enabled, expected));
    tb_check(auto_next(enabled, occupancy, low, high, min_ways) == enabled,
             $sformatf("%s: the controller rests at WAY_ENABLE %0h with OCCUPANCY %0d", when, enabled, occupancy));
    tb_check(status == enabled, $sformatf("%s: WAY_STATUS %08h with WAY_ENABLE %0h", when, status, enabled));
  endtask

  task automatic load_per_set(int unsigned per_set, ref line_t lines[$]);
    int agent = 0;
    for (int unsigned round = 0; round < per_set; round++) begin
      for (int set = 0; set < CFG.NumSets; set++) begin
        line_t line = fresh(set);
        lines.push_back(line);
        push_load(agent, line);
        agent = (agent + 1) % NumAgents;
      end
    end
    settle();
  endtask

  // Occupancy falls and rises. The ways step down from the top and back up
  // from the lowest clear bit, and between the watermarks nothing moves.
  task automatic test_auto_ways();
    int unsigned low = CFG.NumSets / 5;
    int unsigned high = 3 * CFG.NumSets / 4;
    int unsigned min_ways = CFG.NumWays / 2;
    logic [ApbDataW-1:0] lower = AllWays >> (CFG.NumWays - min_ways);
    line_t lines[$];
    int unsigned events_before;
    if (CFG.NumWays < 4) begin
      tb_error("the automatic way test needs four ways or more");
      return;
    end
    apb_write_reg(RegLowWm, low);
    apb_write_reg(RegHighWm, high);
    apb_write_reg(RegMinWays, min_ways);

    // Between the watermarks with every way on
    load_per_set(2, lines);
    power_events.delete();
    apb_write_reg(RegCtrl, 32'h4);
    cycles(1000);
    check_auto_rest("occupancy between the watermarks", low, high, min_ways, AllWays);
    tb_check(power_events.size() == 0, "a way changed power between the watermarks");

    // Falling: all but a few lines leave
    for (int index = CFG.NumSets / 4; index < lines.size(); index++) begin
      for (int agent = 0; agent < NumAgents; agent++) push_evict(agent, lines[index]);
    end
    lines = lines[0:CFG.NumSets/4-1];
    check_auto_rest("after occupancy fell", low, high, min_ways, lower);
    tb_check(check_power_order(1'b1, CFG.NumWays - min_ways), "the ways did not step down from the highest");

    // Hysteresis: occupancy rises but stays below HIGH_WM x E
    events_before = power_events.size();
    load_per_set(1, lines);
    cycles(1000);
    check_auto_rest("occupancy risen inside the band", low, high, min_ways, lower);
    tb_check(power_events.size() == events_before, "a way changed power inside the band");

    // Rising past the high watermark, one way at a time
    load_per_set(1, lines);
    cycles(500);
    load_per_set(2, lines);
    cycles(500);
    load_per_set(1, lines);
    check_auto_rest("after occupancy rose", low, high, min_ways, AllWays);
    tb_check(check_power_order(1'b0, CFG.NumWays - min_ways), "the ways did not step up from the lowest clear bit");
    apb_write_reg(RegCtrl, 32'h0);
    quiet_check("after automatic way control");
  endtask

  // Power-off events from the highest way down, or power-on events from the
  // lowest up, over the most recent steps of one kind
  function automatic bit check_power_order(bit off, int unsigned steps);
    int expected_way = off ? CFG.NumWays - 1 : CFG.NumWays - int'(steps);
    int unsigned seen = 0;
    string text = "";
    foreach (power_events[index]) begin
      text = {text, $sformatf(" %s%0d@%0d", power_events[index].off ? "off" : "on", power_events[index].way,
                              power_events[index].at)};
    end
    foreach (power_events[index]) begin
      if (power_events[index].off != off) continue;
      if (seen >= steps) break;
      if (power_events[index].way != expected_way) begin
        $display("power events:%s", text);
        return 1'b0;
      end
      expected_way += off ? -1 : 1;
      seen++;
    end
    if (seen != steps) $display("power events:%s", text);
    return seen == steps;
  endfunction

  // A walk meets an entry whose grant is still on its way (DR-6). The
  // requester holds back its CompAck, so the walk must pass over the entry,
  // go on, and come back to it after the CompAck.
  task automatic test_walk_grant();
    int owner = 0;
    int reader = 1 % NumAgents;
    int set = $urandom_range(CFG.NumSets - 1, 0);
    line_t line = fresh(set);
    line_t anchors[$];
    line_t set_lines[$];
    logic [ApbDataW-1:0] data;
    int way = CFG.NumWays - 1;
    int unsigned released = 0;
    fixed_mesh(2);

    // Flush
    for (int other = 0; other < CFG.NumSets; other++) begin
      if (other == set) continue;
      anchors.push_back(fresh(other));
      push_load(2 % NumAgents, anchors[$]);
    end
    load(owner, line);
    hold_acks[reader] = 1'b1;
    push_load(reader, line);
    while (!agent_holds(reader, line)) cycles(1);
    void'(flush_snapshot());
    apb_write_reg(RegCtrl, 32'h1);
    cycles(400);
    apb_read(RegStatus, data);
    tb_check(data[1], $sformatf("STATUS %08h: the flush ended with a grant outstanding", data));
    tb_check(ref_model::released_count(line) == released_at_start[line],
             "the flush took a line whose CompAck was outstanding");
    foreach (anchors[index]) released += (ref_model::released_count(anchors[index]) != released_at_start[anchors[index]]);
    tb_check(released == anchors.size(), $sformatf("the flush stopped at the held line, %0d of %0d other lines taken",
                                                   released, anchors.size()));
    hold_acks[reader] = 1'b0;
    apb_poll(RegStatus, 32'h0, StatusFlushBusy, 4000);
    settle();
    tb_check(!agent_holds(reader, line) && !agent_holds(owner, line), "the flush did not come back to the held line");
    tb_check(flush_left_behind("flush with a CompAck held back") == 0, "the flush left entries behind");
    quiet_check("after a flush that met a grant in flight");

    // Drain: a full set, every line read by an agent that holds back its
    // CompAcks, so the draining way's entry has a request in progress
    restart();
    fixed_mesh(2);
    for (int index = 0; index < CFG.NumWays; index++) set_lines.push_back(fresh(set));
    foreach (set_lines[index]) load(owner, set_lines[index]);
    hold_acks[reader] = 1'b1;
    foreach (set_lines[index]) push_load(reader, set_lines[index]);
    foreach (set_lines[index]) while (!agent_holds(reader, set_lines[index])) cycles(1);
    apb_write_reg(RegWayEnable, AllWays & ~(32'h1 << way));
    cycles(400);
    tb_check(dhn_tb_top.way_power_off[way] === 1'b0, "the drain ended with a grant outstanding in its way");
    apb_read(RegWayStatus, data);
    tb_check(data[16+way], $sformatf("WAY_STATUS %08h: way %0d not draining with a grant outstanding", data, way));
    tb_check(u_invariants.narrow_valid(set, way), "the drain took an entry whose CompAck was outstanding");
    hold_acks[reader] = 1'b0;
    wait_power_off(way, 1'b1, 20000, "drain after the CompAcks");
    settle();
    released = 0;
    foreach (set_lines[index]) released += !agent_holds(reader, set_lines[index]);
    tb_check(released == 1, $sformatf("the drain of one way took %0d lines of a full set", released));
    quiet_check("after a drain that met grants in flight");
    apb_write_reg(RegWayEnable, AllWays);
    apb_poll(RegWayStatus, AllWays, AllWays, 4000);
    fixed_mesh(1);
  endtask

  // A way comes back from power-off holding arbitrary bits (DR-7). Its rows
  // take copies of real entries from other rows, which decode as valid
  // entries with their own region index, and random words. A double-bit
  // error in a narrow word then makes its set be rebuilt from the wide ways.
  task automatic test_way_garbage();
    int way = CFG.NumWays - 1;
    int set = $urandom_range(CFG.NumSets - 1, 0);
    logic [ApbDataW-1:0] data;
    dhn_tb_top.start_traffic(80, line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    settle();
    drain_quietly(way);
    for (int bank = 0; bank < CFG.NumBanks; bank++) begin
      for (int row = 0; row < WalkRows; row++) begin
        int source_set = $urandom_range(CFG.NumSets - 1, 0);
        int source_way = $urandom_range(CFG.NumWays - 2, 0);
        logic [127:0] word = u_invariants.wide_word(source_set, source_way);
        if ($urandom_range(3, 0) == 0) word = {$urandom, $urandom, $urandom, $urandom};
        u_invariants.scramble_words[bank][row] = WideWordBits'(word);
      end
    end
    u_invariants.scramble_way = way;
    ->u_invariants.scramble_now;
    cycles(2);
    u_invariants.scramble_way = -1;
    for (int check_set = 0; check_set < CFG.NumSets; check_set++) begin
      tb_check(WideWordBits'(u_invariants.wide_word(check_set, way))
               == u_invariants.scramble_words[check_set%CFG.NumBanks][check_set/CFG.NumBanks],
               $sformatf("the arbitrary word did not reach set %0d of way %0d", check_set, way));
    end
    apb_write_reg(RegWayEnable, AllWays);
    apb_poll(RegWayStatus, AllWays, AllWays, 4000);
    tb_check(way_entries(way) == 0, $sformatf("way %0d came back with %0d valid entries", way, way_entries(way)));

    // Narrow double-bit error in one set, then a lookup there
    apb_write_reg(RegIrqStatus, 32'h7);
    apb_write_reg(RegEccLog, 32'h1);
    apb_write_reg(RegEccInject, 32'h5);
    load(0, fresh(set));
    apb_poll(RegEccInject, 32'h0, 32'h1, 200);
    apb_write_reg(RegCtrl, 32'h2);
    load(1 % NumAgents, fresh(set));
    apb_write_reg(RegCtrl, 32'h0);
    apb_read(RegEccLog, data);
    tb_check(data[0] && data[1] && !data[2] && data[31:16] == 16'(set),
             $sformatf("ECC_LOG %08h after a narrow double-bit error in set %0d", data, set));
    quiet_check("after a narrow rebuild over a re-enabled way");
    dhn_tb_top.start_traffic(arg_int("ops", 200), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    settle();
    quiet_check("after traffic over the rebuilt set");
  endtask

  // Clock gates forced on and released under traffic and walks
  // GATED counters of the atomics ALU, the I/O ports, the walk engine and
  // the BI tracker. The last two share the WALK bit of CLOCK_GATE.
  task automatic gated_read(output longint unsigned counts[NumGated]);
    for (int unit = 0; unit < NumGated; unit++) counter_read(CounterGated + unit, counts[unit]);
  endtask

  function automatic bit gate_allowed(logic [ApbDataW-1:0] value, int unit);
    return value[(unit < 3) ? unit : 3];
  endfunction

  // Each setting is held for a while. A unit whose bit is 0 must not have
  // its clock stopped in that time.
  task automatic switch_clock_gates(int unsigned times);
    for (int unsigned index = 0; index < times; index++) begin
      logic [ApbDataW-1:0] value = ApbDataW'($urandom_range(15, 0));
      logic [ApbDataW-1:0] data;
      longint unsigned counts_before[NumGated];
      longint unsigned counts_after[NumGated];
      apb_write_reg(RegClockGate, value);
      cycles(4);
      apb_read(RegClockGate, data);
      tb_check(data == value, $sformatf("CLOCK_GATE reads %08h after writing %08h", data, value));
      gated_read(counts_before);
      cycles($urandom_range(150, 20));
      gated_read(counts_after);
      for (int unit = 0; unit < NumGated; unit++) begin
        if (!gate_allowed(value, unit)) begin
          tb_check(counts_after[unit] == counts_before[unit],
                   $sformatf("GATED counter %0d rose by %0d with CLOCK_GATE %0h", unit,
                             counts_after[unit] - counts_before[unit], value));
        end
      end
      gated_clock_checks++;
    end
  endtask

  int unsigned gated_clock_checks;

  // An idle slice stops every clock it may, and none it may not
  task automatic check_idle_gates(logic [ApbDataW-1:0] value);
    longint unsigned counts_before[NumGated];
    longint unsigned counts_after[NumGated];
    int unsigned idle = 400;
    apb_write_reg(RegClockGate, value);
    cycles(8);
    gated_read(counts_before);
    cycles(idle);
    gated_read(counts_after);
    for (int unit = 0; unit < NumGated; unit++) begin
      longint unsigned stopped = counts_after[unit] - counts_before[unit];
      if (gate_allowed(value, unit)) begin
        tb_check(stopped > idle / 2, $sformatf("idle unit %0d had its clock stopped for %0d of %0d cycles", unit,
                                            stopped, idle));
      end else begin
        tb_check(stopped == 0, $sformatf("unit %0d had its clock stopped for %0d cycles with CLOCK_GATE %0h", unit,
                                         stopped, value));
      end
    end
  endtask

  // I/O bursts beside the agents' traffic, so the ports' clocks are gated
  bit io_running;
  bit io_active;

  task automatic io_traffic();
    while (io_running) begin
      line_t line = (line_t'(1) << 28) + line_t'($urandom_range(2 * CFG.NumSets * CFG.NumWays - 1, 0));
      int port = $urandom_range(1, 0);
      int unsigned words = $urandom_range(7, 0);
      io_active = 1'b1;
      if ($urandom_range(1, 0) != 0) io_read_line(port, line);
      else io_write(port, line, 8 * words, 8 * $urandom_range(8 - words, 1));
      io_active = 1'b0;
      cycles($urandom_range(60, 5));
    end
  endtask

  task automatic test_clock_gates();
    int way = CFG.NumWays - 1;
    dhn_tb_top.start_traffic(arg_int("ops", 400), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    io_running = arg_int("io_traffic", 0) != 0;
    if (io_running) begin
      fork
        io_traffic();
      join_none
    end
    for (int round = 0; round < 2; round++) begin
      switch_clock_gates(6);
      apb_write_reg(RegCtrl, 32'h1);
      switch_clock_gates(3);
      apb_poll(RegStatus, 32'h0, StatusFlushBusy, 4000);
    end
    apb_write_reg(RegWayEnable, AllWays & ~(32'h1 << way));
    switch_clock_gates(3);
    wait_power_off(way, 1'b1, 20000, "drain with clock gates switching");
    apb_write_reg(RegWayEnable, AllWays);
    switch_clock_gates(3);
    apb_poll(RegWayStatus, AllWays, AllWays, 4000);
    io_running = 1'b0;
    while (io_active) cycles(1);
    settle();
    wait_slice_quiet("after clock gates switching");
    check_idle_gates(32'h0);
    check_idle_gates(32'h5);
    check_idle_gates(32'hF);
    quiet_check("after clock gates switching under traffic");
  endtask

  // Reset of the slice during each walk. After each reset an APB read is
  // set up in cycle 1, and traffic is queued so that the first REQ flit
  // follows the first REQ credit.
  task automatic reset_and_resume(string walk);
    logic [ApbDataW-1:0] data;
    dhn_tb_top.reset_system($urandom_range(8, 4));
    dhn_tb_top.start_traffic(arg_int("ops", 60), line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    apb_read(RegStatus, data);
    tb_check(dhn_tb_top.u_apb.last_wait_states == 1 && data == 32'h0,
             $sformatf("reset during the %s walk: STATUS %08h in cycle 3 after %0d wait states", walk, data,
                       dhn_tb_top.u_apb.last_wait_states));
    apb_read(RegWayEnable, data);
    tb_check(dhn_tb_top.u_apb.last_wait_states == 1 && data == AllWays,
             $sformatf("reset during the %s walk: WAY_ENABLE %08h after %0d wait states", walk, data,
                       dhn_tb_top.u_apb.last_wait_states));
    dhn_tb_top.wait_ready();
    cycles(4);
    tb_check(dhn_tb_top.first_req_flit == dhn_tb_top.first_req_credit + 1,
             $sformatf("reset during the %s walk: first REQ flit in cycle %0d, first REQ credit in cycle %0d", walk,
                       dhn_tb_top.first_req_flit, dhn_tb_top.first_req_credit));
    settle();
    quiet_check($sformatf("after a reset during the %s walk", walk));
  endtask

  task automatic fill_for_walk();
    line_t lines[$];
    fill_sets(CFG.NumWays - 1, lines);
    for (int index = 0; index < 4; index++) push_load(2 % NumAgents, lines[index * lines.size() / 4]);
    settle();
    hold_snoops[2 % NumAgents] = 1'b1;
  endtask

  task automatic test_reset_walks();
    logic [ApbDataW-1:0] data;
    int way = CFG.NumWays - 1;

    // Init walk: resets a few cycles apart, each landing early in the walk
    for (int offset = 1; offset <= 2 + WalkRows; offset++) begin
      dhn_tb_top.reset_system(4);
      cycles(offset);
    end
    reset_and_resume("init");

    // Flush walk, slowed by an agent that holds back its snoop answers
    fill_for_walk();
    apb_write_reg(RegCtrl, 32'h1);
    cycles($urandom_range(30, 5));
    apb_read(RegStatus, data);
    tb_check(data[1], $sformatf("STATUS %08h: no flush running when the reset came", data));
    hold_snoops[2 % NumAgents] = 1'b0;
    reset_and_resume("flush");

    // Drain walk
    fill_for_walk();
    apb_write_reg(RegWayEnable, AllWays & ~(32'h1 << way));
    cycles($urandom_range(30, 5));
    apb_read(RegStatus, data);
    tb_check(data[2], $sformatf("STATUS %08h: no drain running when the reset came", data));
    hold_snoops[2 % NumAgents] = 1'b0;
    reset_and_resume("drain");

    // Way-init walk, waiting for power-good and then in its first cycles
    drain_quietly(way);
    dhn_tb_top.power_hold[way] = 1'b1;
    apb_write_reg(RegWayEnable, AllWays);
    cycles(200);
    apb_read(RegStatus, data);
    tb_check(data[3], $sformatf("STATUS %08h: no way init pending when the reset came", data));
    reset_and_resume("way-init (waiting for power-good)");
    for (int offset = 1; offset <= 2 + WalkRows; offset++) begin
      drain_quietly(way);
      dhn_tb_top.power_hold[way] = 1'b1;
      apb_write_reg(RegWayEnable, AllWays);
      cycles(20);
      dhn_tb_top.power_hold[way] = 1'b0;
      while (!dhn_tb_top.way_power_good[way]) cycles(1);
      cycles(offset);
      dhn_tb_top.reset_system(4);
      dhn_tb_top.wait_ready();
    end
    reset_and_resume("way-init");
    run_flush("flush after the resets");
    settle();
  endtask

  // Private streaming at the shipped set count, with each agent's buffer
  // placed one of three ways. The stream is shortened, and the agents'
  // caches fill and evict within it.
  task automatic test_tag_stream();
    string placement = arg_str("placement", "contiguous");
    int unsigned lines = arg_int("stream_lines", 3072);
    longint served[NumReqClasses];
    start_workload(served);
    push_stream(placement, lines);
    settle();
    $display("private streaming, %s placement, %0d lines per agent", placement, lines);
    report_filtering($sformatf("private streaming, %s", placement), served);
  endtask

  task automatic run_pm(input string name, output bit known);
    known = 1'b1;
    // One fork per test, as in run()
    case (name)
      "registers": fork test_registers(); join
      "flush_result": fork test_flush_result(); join
      "flush_traffic": fork test_flush_traffic(); join
      "drain_traffic": fork test_drain_traffic(); join
      "way_enable_late": fork test_way_enable(1'b0); join
      "way_enable_never": fork test_way_enable(1'b1); join
      "auto_ways": fork test_auto_ways(); join
      "walk_grant": fork test_walk_grant(); join
      "way_garbage": fork test_way_garbage(); join
      "clock_gates": fork test_clock_gates(); join
      "reset_walks": fork test_reset_walks(); join
      "tag_stream": fork test_tag_stream(); join
      default: known = 1'b0;
    endcase
  endtask
