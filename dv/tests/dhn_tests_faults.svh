  // Way power cut, scan reset, BI write errors and first-lookup counters (included in dhn_top_tests)

  // A drained way is set again while the ideal switch cuts its supply. The
  // cut is placed lead cycles after the setup phase of the WAY_ENABLE write,
  // and the switch makes it only if the way's power-off bit is still high
  // then. Power comes back power_restore cycles after the bit falls, and at
  // that moment the way's rows take arbitrary words, so anything written
  // while it was unpowered is lost. Cycles are counted from F, the cycle in
  // which the bit is first low.
  bit cut_watch = 1'b0;
  int cut_way;
  int unsigned cut_lead;
  longint cut_setup_at;
  longint cut_at;
  longint cut_fall_at;
  longint cut_good_at;
  longint status_sampled_at;
  bit cut_previous_off;
  bit cut_previous_good;
  bit apb_previous_enable;

  // The way is closed to entries until the bit falls, or after a cut until
  // its walk can have run on a powered array. Entries it takes while closed
  // and writes that reach its rows while unpowered are counted.
  bit cut_closed;
  int unsigned cut_early_entries;
  int unsigned cut_late_entries;
  int unsigned cut_unpowered_writes;
  bit cut_valid[int];
  logic [127:0] cut_words[int];

  always @(posedge clk) begin
    if (!dhn_tb_top.rst_n) begin
      apb_previous_enable <= 1'b0;
    end else begin
      automatic longint now = dhn_tb_top.edge_count;
      apb_previous_enable <= dhn_tb_top.apb_req.sel && dhn_tb_top.apb_req.enable;

      // A read returns WAY_STATUS as it was in the first cycle of its access phase
      if (dhn_tb_top.apb_req.sel && dhn_tb_top.apb_req.enable && !apb_previous_enable && !dhn_tb_top.apb_req.write
          && dhn_tb_top.apb_req.addr == RegWayStatus) begin
        status_sampled_at = now;
      end

      if (cut_watch) begin
        automatic bit off = dhn_tb_top.way_power_off[cut_way];
        automatic bit good = dhn_tb_top.way_power_good[cut_way];

        // Against the state of the previous edge, so that a write in the
        // cycle of the cut does not count
        for (int set = 0; set < CFG.NumSets; set++) begin
          automatic bit valid = u_invariants.narrow_valid(set, cut_way);
          automatic logic [127:0] word = u_invariants.wide_word(set, cut_way);
          if (valid && !cut_valid[set]) begin
            if (cut_closed) cut_early_entries++;
            else cut_late_entries++;
          end
          if (cut_at >= 0 && cut_good_at < 0 && word !== cut_words[set]) cut_unpowered_writes++;
          cut_valid[set] = valid;
          cut_words[set] = word;
        end

        if (cut_setup_at < 0 && dhn_tb_top.apb_req.sel && !dhn_tb_top.apb_req.enable && dhn_tb_top.apb_req.write
            && dhn_tb_top.apb_req.addr == RegWayEnable && dhn_tb_top.apb_req.wdata[cut_way]) begin
          cut_setup_at = now;
          dhn_tb_top.power_cut_at[cut_way] = now + longint'(cut_lead);
        end
        if (cut_previous_good && !good) cut_at = now;
        if (cut_previous_off && !off) begin
          cut_fall_at = now;
          if (cut_at < 0) begin
            tb_check(cut_early_entries == 0, $sformatf("cut %0d cycles after the WAY_ENABLE write, none made: way %0d took %0d entries while it was off",
                                                       cut_lead, cut_way, cut_early_entries));
            cut_closed = 1'b0;
          end
        end

        // Power back: report, then lose the contents
        if (!cut_previous_good && good && cut_at >= 0) begin
          cut_good_at = now;
          tb_check(cut_early_entries == 0 && cut_unpowered_writes == 0,
                   $sformatf("cut %0d cycles after the WAY_ENABLE write: while way %0d was unpowered, from cycle %s to %s, it took %0d entries and its rows were written %0d times",
                             cut_lead, cut_way, from_fall(cut_at), from_fall(now), cut_early_entries,
                             cut_unpowered_writes));
          for (int bank = 0; bank < CFG.NumBanks; bank++) begin
            for (int row = 0; row < WalkRows; row++) begin
              automatic logic [127:0] word = u_invariants.wide_word($urandom_range(CFG.NumSets - 1, 0),
                                                                    $urandom_range(CFG.NumWays - 2, 0));
              if ($urandom_range(3, 0) == 0) word = {$urandom, $urandom, $urandom, $urandom};
              u_invariants.scramble_words[bank][row] = WideWordBits'(word);
            end
          end
          u_invariants.scramble_way = cut_way;
          ->u_invariants.scramble_now;
        end
        if (cut_good_at >= 0 && now >= cut_good_at + longint'(WalkRows)) cut_closed = 1'b0;
        cut_previous_off = off;
        cut_previous_good = good;
      end
    end
  end

  function automatic string from_fall(longint at);
    if (at < 0) return "never";
    if (cut_fall_at < 0) return $sformatf("%0d", at);
    return $sformatf("F%s%0d", (at >= cut_fall_at) ? "+" : "-", (at >= cut_fall_at) ? at - cut_fall_at
                                                                                     : cut_fall_at - at);
  endfunction

  // Returns 1 when the switch made its cut
  task automatic power_cut_case(int unsigned lead, output bit cut);
    int way = CFG.NumWays - 1;
    string when = $sformatf("cut %0d cycles after the WAY_ENABLE write", lead);
    line_t base = line_t'(1) << 28;
    int unsigned lines = 2 * CFG.NumSets * CFG.NumWays;
    int unsigned polls = 0;
    int unsigned waited = 0;
    int unsigned entries_at_good;
    longint enabled_at = -1;
    logic [ApbDataW-1:0] data;

    restart();
    dhn_tb_top.power_ideal = 1'b1;
    dhn_tb_top.power_cut_at[way] = -1;
    dhn_tb_top.start_traffic(30, base, lines, 1'b0);
    settle();
    drain_quietly(way);

    cut_way = way;
    cut_lead = lead;
    cut_setup_at = -1;
    cut_at = -1;
    cut_fall_at = -1;
    cut_good_at = -1;
    cut_previous_off = 1'b1;
    cut_previous_good = 1'b1;
    cut_closed = 1'b1;
    cut_early_entries = 0;
    cut_late_entries = 0;
    cut_unpowered_writes = 0;
    for (int set = 0; set < CFG.NumSets; set++) begin
      cut_valid[set] = u_invariants.narrow_valid(set, way);
      cut_words[set] = u_invariants.wide_word(set, way);
    end
    cut_watch = 1'b1;
    cycles(50);
    dhn_tb_top.start_traffic(60, base, lines, 1'b0);
    cycles(20);
    apb_write_reg(RegWayEnable, AllWays);

    do begin
      apb_read(RegWayStatus, data);
      if (data[way]) enabled_at = status_sampled_at;
      else polls++;
    end while (enabled_at < 0 && polls < (dhn_tb_top.power_restore + 4000) / 3);
    tb_check(enabled_at >= 0, $sformatf("%s: way %0d never came back", when, way));
    if (cut_at >= 0 && cut_good_at < 0) begin
      tb_error($sformatf("%s: WAY_STATUS.ENABLED[%0d] read 1 in cycle %s while power-good had been low since cycle %s",
                         when, way, from_fall(enabled_at), from_fall(cut_at)));
    end
    while (cut_at >= 0 && cut_good_at < 0 && waited++ < dhn_tb_top.power_restore + 2000) cycles(1);
    entries_at_good = cut_early_entries;
    cycles(WalkRows + 20);
    dhn_tb_top.power_cut_at[way] = -1;
    cut = cut_at >= 0;
    $display("way power cut, %s: setup phase in cycle %0d, cut %s, bit fell in cycle %0d (F), power-good back %s, ENABLED read 1 %s",
             when, cut_setup_at, from_fall(cut_at), cut_fall_at, from_fall(cut_good_at), from_fall(enabled_at));
    if (cut) begin
      tb_check(cut_good_at >= 0, $sformatf("%s: power-good never came back", when));
      tb_check(cut_good_at >= 0 && enabled_at >= cut_good_at + longint'(WalkRows),
               $sformatf("%s: WAY_STATUS.ENABLED[%0d] read 1 in cycle %s, power-good fell in cycle %s and rose in cycle %s, expected ENABLED no earlier than %s",
                         when, way, from_fall(enabled_at), from_fall(cut_at), from_fall(cut_good_at),
                         from_fall(cut_good_at + longint'(WalkRows))));
      tb_check(cut_early_entries == entries_at_good,
               $sformatf("%s: way %0d took %0d entries after power-good rose and before its walk could end", when, way,
                         cut_early_entries - entries_at_good));
    end

    // Traffic over every set once power is back, so the way takes entries
    settle();
    dhn_tb_top.start_traffic(60, base, lines, 1'b0);
    settle();
    cut_watch = 1'b0;
    tb_check(cut_late_entries != 0, $sformatf("%s: way %0d took no entry after it came back", when, way));
    u_invariants.scramble_way = -1;
    quiet_check($sformatf("after the way came back, %s", when));
  endtask

  task automatic test_way_power_cut();
    int unsigned cuts = 0;
    int unsigned first = arg_int("cut_first", 1);
    int unsigned last = arg_int("cut_last", 9);
    dhn_tb_top.power_restore = arg_int("power_restore", 1500);
    for (int unsigned lead = first; lead <= last; lead++) begin
      bit cut;
      power_cut_case(lead, cut);
      cuts += cut;
    end
    tb_check(cuts != 0, "no cut landed while the way's power-off bit was high");
    dhn_tb_top.power_ideal = 1'b0;
    restart();
  endtask

  // Scan enable held high through a reset: the synchronizer passes rst_ni
  // through, so the flops leave reset at E1 instead of E3
  task automatic reset_with_test_enable(bit test_enable, int unsigned round);
    longint expected = test_enable ? 1 : 3;
    string when = $sformatf("test_en_i %0d, reset %0d", test_enable, round);
    dhn_tb_top.reset_system(5, test_enable);
    dhn_tb_top.wait_ready();
    u_invariants.damaged_sets.delete();
    $display("%s: first RSP-in credit in cycle %0d, first DAT-in credit in cycle %0d, first REQ credit in cycle %0d",
             when, dhn_tb_top.first_rsp_in_credit, dhn_tb_top.first_dat_in_credit, dhn_tb_top.first_req_credit);
    tb_check(dhn_tb_top.first_rsp_in_credit == expected && dhn_tb_top.first_dat_in_credit == expected,
             $sformatf("%s: first RSP-in credit pulse in cycle %0d and first DAT-in in cycle %0d, expected cycle %0d",
                       when, dhn_tb_top.first_rsp_in_credit, dhn_tb_top.first_dat_in_credit, expected));

    // Traffic shows that the slice works in this mode
    dhn_tb_top.start_traffic(40, line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays, 1'b0);
    dhn_tb_top.u_io0.start_traffic(10, line_t'(1) << 28, 2 * CFG.NumSets * CFG.NumWays);
    settle();
    check_invariants($sformatf("after traffic, %s", when));
  endtask

  task automatic test_test_en_reset();
    reset_with_test_enable(1'b0, 0);
    reset_with_test_enable(1'b1, 1);
    reset_with_test_enable(1'b1, 2);
    reset_with_test_enable(1'b0, 3);
  endtask

  // Memory write errors and MEM_ERR_LOG. Line X is written back to memory
  // by one of the paths below, and the memory answers its write with the
  // chosen response.
  typedef enum int {
    WritebackFlush,
    WritebackVictim,
    WritebackDrain,
    WritebackFull,
    WritebackIo
  } writeback_e;

  // VALID, WRITE and RESP as the register map gives them
  function automatic logic [ApbDataW-1:0] write_error_log(resp_err_e resp);
    return (resp == RespDecErr) ? 32'hF : 32'hB;
  endfunction

  task automatic write_error_case(writeback_e path, resp_err_e resp);
    int owner = 0;
    int set = $urandom_range(CFG.NumSets - 1, 0);
    line_t line = fresh(set);
    line_t others[$];
    logic [PaW-1:0] addr = line_addr(line);
    string when = $sformatf("%s answered with %s", path.name(), resp.name());
    longint errors_before;
    logic [ApbDataW-1:0] data;
    int way;

    apb_write_reg(RegMemErrLog, 32'h1);
    apb_write_reg(RegIrqStatus, 32'h4);
    apb_read(RegMemErrLog, data);
    tb_check(data == 32'h0, $sformatf("%s: MEM_ERR_LOG reads %08h after it was cleared", when, data));

    // The owner takes X with ReadUnique and writes it
    if (path != WritebackIo) begin
      push_read_unique(owner, line);
      push_store(owner, line, 8 * $urandom_range(7, 0), {$urandom, $urandom});
      settle();
      tb_check(holders.exists(line) && holders[line].dirty[owner], $sformatf("%s: the owner does not hold X dirty",
                                                                         when));
    end
    if (path == WritebackVictim) begin
      for (int index = 1; index < CFG.NumWays; index++) begin
        others.push_back(fresh(set));
        load(1 % NumAgents, others[$]);
        load(2 % NumAgents, others[$]);
      end
    end
    errors_before = dhn_tb_top.u_mem.error_resps;
    dhn_tb_top.u_mem.set_error(line, resp);

    case (path)
      WritebackFlush: run_flush(when);
      WritebackVictim: begin
        others.push_back(fresh(set));
        push_load(1 % NumAgents, others[$]);
      end
      WritebackDrain: begin
        way = line_way(line);
        if (way < 0) begin
          tb_error($sformatf("%s: X has no entry to drain", when));
          way = 0;
        end
        apb_write_reg(RegWayEnable, AllWays & ~(32'h1 << way));
        wait_power_off(way, 1'b1, 20000, when);
        apb_write_reg(RegWayEnable, AllWays);
        apb_poll(RegWayStatus, AllWays, '1, 5000);
      end
      WritebackFull: push_evict(owner, line);
      default: begin
        resp_err_e io_resp;
        logic [7:0] bytes[$];
        io_wait(io_write_submit(0, line, 0, LineBytes), io_resp, bytes);
        tb_check(io_resp == resp, $sformatf("%s: B of the I/O write carries %s", when, io_resp.name()));
      end
    endcase
    settle();
    dhn_tb_top.u_mem.clear_errors();
    tb_check(dhn_tb_top.u_mem.error_resps == errors_before + 1,
             $sformatf("%s: the memory answered %0d writes of X with an error, expected one", when,
                       dhn_tb_top.u_mem.error_resps - errors_before));
    tb_check(!holders.exists(line), $sformatf("%s: X is still held", when));

    apb_read(RegMemErrLog, data);
    tb_check(data == write_error_log(resp), $sformatf("%s: MEM_ERR_LOG reads %08h, expected %08h", when, data,
                                                      write_error_log(resp)));
    apb_read(RegMemErrAddrLo, data);
    tb_check(data == addr[31:0], $sformatf("%s: MEM_ERR_ADDR_LO reads %08h, expected %08h", when, data, addr[31:0]));
    apb_read(RegMemErrAddrHi, data);
    tb_check(data == 32'(addr[PaW-1:32]), $sformatf("%s: MEM_ERR_ADDR_HI reads %08h, expected %08h", when, data,
                                                    32'(addr[PaW-1:32])));
    apb_read(RegIrqStatus, data);
    tb_check(data[2], $sformatf("%s: IRQ_STATUS %08h without WB_ERR", when, data));
    apb_write_reg(RegMemErrLog, 32'h1);
    apb_write_reg(RegIrqStatus, 32'h4);

    // Memory kept its old data, so it is the reference for X again
    dhn_ref_pkg::ref_set_line(line, memory_line(line));
    load(3 % NumAgents, line);
    others.push_back(line);
    clean(others);
  endtask

  task automatic test_bi_write_err();
    resp_err_e kinds[2] = '{RespDecErr, RespSlvErr};
    fixed_mesh(2);
    foreach (kinds[kind]) begin
      for (int path = 0; path <= WritebackIo; path++) write_error_case(writeback_e'(path), kinds[kind]);
    end
    fixed_mesh(1);
    check_invariants("after memory write errors");
  endtask

  // A request for line A arrives while A's entry is being back-invalidated
  // for a ReadShared of line B in the same set, with one way enabled. B does
  // not share A's partial tag, so no lookup of A after the victim choice
  // reads a wide way. Whether the request is looked up before it waits for
  // the BI or only after, it counts once in REQ and NO_WIDE. It reads the
  // narrow array when A's register still covers A at that lookup, which is
  // certain only when another held line keeps the register from freeing.
  typedef enum int {
    LateEvict,
    LateWriteBack,
    LateAtomic,
    LateIoWrite
  } late_kind_e;

  function automatic int late_class(late_kind_e kind);
    case (kind)
      LateEvict: return 5;
      LateWriteBack: return 4;
      LateAtomic: return 6;
      default: return 8;
    endcase
  endfunction

  function automatic string late_name(late_kind_e kind);
    case (kind)
      LateEvict: return "Evict";
      LateWriteBack: return "WriteBackFull";
      LateAtomic: return "AtomicAdd";
      default: return "I/O full-line write";
    endcase
  endfunction

  bit late_watch = 1'b0;
  line_t late_a;
  line_t late_b;
  longint late_b_at;
  longint late_request_at;
  bit late_bi_seen;

  always @(posedge clk) begin
    if (late_watch && dhn_tb_top.rst_n) begin
      if (dhn_tb_top.req_valid && addr_line(dhn_tb_top.req_flit.addr) == late_b && late_b_at < 0) late_b_at = cycle;
      if (dhn_tb_top.req_valid && addr_line(dhn_tb_top.req_flit.addr) == late_a && late_request_at < 0) begin
        late_request_at = cycle;
      end
      if (dhn_tb_top.io0_req.aw_valid && dhn_tb_top.io0_rsp.aw_ready && addr_line(dhn_tb_top.io0_req.aw.addr) == late_a
          && late_request_at < 0) begin
        late_request_at = cycle;
      end
      if (dhn_tb_top.snp_valid && addr_line(dhn_tb_top.snp_flit.addr) == late_a
          && int'(dhn_tb_top.snp_flit.home_txn) >= int'(BiTxnBase)
          && int'(dhn_tb_top.snp_flit.home_txn) < int'(BiTxnBase + CFG.BiEntries)) begin
        late_bi_seen = 1'b1;
      end
    end
  end

  task automatic class_counts(int class_index, output longint unsigned counts[3]);
    apb_write_reg(RegCounterCtrl, 32'h1);
    counter_read(CounterReq + class_index, counts[0]);
    counter_read(CounterNoArray + class_index, counts[1]);
    counter_read(CounterNoWide + class_index, counts[2]);
    apb_write_reg(RegCounterCtrl, 32'h0);
  endtask

  // Returns 1 when A was back-invalidated with the request behind B
  task automatic late_case(late_kind_e kind, int unsigned gap, int set, bit shared_region, output bit behind_bi);
    int holder = 0;
    int reader = 1 % NumAgents;
    int class_index = late_class(kind);
    line_t a = fresh(set);
    line_t b = fresh(set);
    longint unsigned counts_before[3];
    longint unsigned counts_after[3];
    longint delta[3];
    int handle = -1;
    int unsigned waited = 0;
    bit counted;
    string victim;
    string region;
    string expected;
    string when;

    while (u_invariants.partial_of(b) == u_invariants.partial_of(a)) b = fresh(set);
    if (kind == LateWriteBack) store(holder, a);
    else load(holder, a);
    class_counts(class_index, counts_before);

    // The BI snoop waits at the holder until the request is in
    late_a = a;
    late_b = b;
    late_b_at = -1;
    late_request_at = -1;
    late_bi_seen = 1'b0;
    late_watch = 1'b1;
    hold_snoops[holder] = 1'b1;
    if (kind == LateIoWrite) begin
      // An I/O burst reaches the slice two cycles later than an agent's flit
      if (gap < 2) begin
        handle = io_write_submit(0, a, 0, LineBytes);
        cycles(2 - gap);
        push_load(reader, b);
      end else begin
        push_load(reader, b);
        cycles(gap - 2);
        handle = io_write_submit(0, a, 0, LineBytes);
      end
    end else begin
      push_load(reader, b);
      cycles(gap);
      if (kind == LateAtomic) push_atomic(2 % NumAgents, a, 8, ReqAtomicAdd, 64'h1);
      else push_evict(holder, a);
    end
    waited = 0;
    while (late_request_at < 0 && waited++ < 2000) cycles(1);
    cycles(30);
    hold_snoops[holder] = 1'b0;
    if (handle >= 0) begin
      resp_err_e resp;
      logic [7:0] bytes[$];
      io_wait(handle, resp, bytes);
      tb_check(resp == RespOkay, $sformatf("I/O write of line %0h answered %s", a, resp.name()));
    end
    settle();
    late_watch = 1'b0;
    class_counts(class_index, counts_after);
    foreach (delta[index]) delta[index] = longint'(counts_after[index] - counts_before[index]);
    behind_bi = late_bi_seen && late_b_at >= 0 && late_request_at > late_b_at;
    victim = "A back-invalidated";
    if (!behind_bi) victim = "no BI of A behind B";
    region = "its own";
    if (shared_region) region = "shared";
    when = $sformatf("%s of A %0d cycles after B's ReadShared (%0d cycles apart at the slice, %s, A's register %s)",
                     late_name(kind), gap, late_request_at - late_b_at, victim, region);
    $display("first lookup counts, %s: REQ_%0d +%0d, NO_ARRAY_%0d +%0d, NO_WIDE_%0d +%0d", when, class_index, delta[0],
             class_index, delta[1], class_index, delta[2]);
    tb_check(late_request_at >= 0, $sformatf("%s: the request never reached the slice", when));
    counted = delta[0] == 1 && delta[1] <= delta[2] && delta[2] <= delta[0];
    if (behind_bi) counted = counted && delta[2] == 1 && (!shared_region || delta[1] == 0);
    if (!behind_bi) expected = "REQ +1 and NO_ARRAY <= NO_WIDE <= REQ";
    else if (shared_region) expected = "+1, +0, +1";
    else expected = "REQ +1, NO_WIDE +1, NO_ARRAY at most 1";
    tb_check(counted, $sformatf("%s: REQ +%0d, NO_ARRAY +%0d, NO_WIDE +%0d, expected %s", when, delta[0], delta[1],
                                delta[2], expected));
    clean('{a, b});
  endtask

  task automatic late_sweep(bit shared_region, int first_set);
    for (int kind = 0; kind <= LateIoWrite; kind++) begin
      late_kind_e late = late_kind_e'(kind);
      int unsigned built = 0;
      for (int unsigned gap = 0; gap <= 8; gap++) begin
        bit behind_bi;
        late_case(late, gap, $urandom_range(CFG.NumSets - 1, first_set), shared_region, behind_bi);
        built += behind_bi;
      end
      tb_check(built >= 5, $sformatf("%s met A's back-invalidation in only %0d of 9 gaps", late_name(late), built));
    end
  endtask

  task automatic test_first_lookup_counts();
    line_t anchors[$];
    fixed_mesh(1);
    if (CFG.NumRegions >= CFG.NumSets) begin
      tb_error("the first-lookup test needs more sets than region registers");
      return;
    end
    apb_write_reg(RegWayEnable, 32'h1);
    for (int way = 1; way < CFG.NumWays; way++) wait_power_off(way, 1'b1, 20000, "one way enabled");
    apb_poll(RegWayStatus, 32'h1, '1, 5000);

    // A's register frees when the BI completes
    late_sweep(1'b0, 0);

    // Every register holds an anchor line of agent 3 in sets of its own, so
    // A's register keeps a line through the BI
    for (int set = 0; set < CFG.NumRegions; set++) begin
      anchors.push_back(fresh(set));
      push_load(3 % NumAgents, anchors[$]);
    end
    settle();
    tb_check(regions_in_use() == CFG.NumRegions, $sformatf("the anchor lines fill %0d of %0d region registers",
                                                          regions_in_use(), CFG.NumRegions));
    late_sweep(1'b1, CFG.NumRegions);
    clean(anchors);
    apb_write_reg(RegWayEnable, AllWays);
    apb_poll(RegWayStatus, AllWays, '1, 5000);
    check_invariants("after requests behind back-invalidations");
  endtask

  task automatic run_faults(input string name, output bit known);
    known = 1'b1;
    // One fork per test, as in run()
    case (name)
      "way_power_cut": fork test_way_power_cut(); join
      "test_en_reset": fork test_test_en_reset(); join
      "bi_write_err": fork test_bi_write_err(); join
      "first_lookup_counts": fork test_first_lookup_counts(); join
      default: known = 1'b0;
    endcase
  endtask
