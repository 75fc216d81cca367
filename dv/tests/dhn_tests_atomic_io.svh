// Far atomics and the I/O-coherent ports (included in dhn_top_tests)

  // I/O jobs. Tests queue bursts here and a pool of workers runs them on the
  // two masters, so that many bursts can be in flight from one call site.
  typedef struct packed {
    int port;
    bit write;
    logic [IoAxiIdW-1:0] id;
    logic [PaW-1:0] start;
    int unsigned size;
    int unsigned length;
    bit wrap;
    bit fixed;
    bit lock;
  } io_job_t;

  localparam int unsigned IoWorkers = 24;

  io_job_t io_jobs[int];
  logic [7:0] io_job_data[int][$];
  resp_err_e io_job_resp[int];
  bit io_job_done[int];
  int io_queue[2][$];
  int io_next_handle = 0;
  int unsigned io_jobs_open = 0;

  int io_workers_started = 0;

  task automatic io_worker();
    int port = io_workers_started++ % 2;
    forever begin
      int handle;
      io_job_t job;
      logic [7:0] data[$];
      resp_err_e resp;
      while (io_queue[port].size() == 0) @(posedge clk);
      handle = io_queue[port].pop_front();
      job = io_jobs[handle];
      data = io_job_data[handle];
      if (job.write) begin
        if (port == 0) dhn_tb_top.u_io0.write_burst(job.id, job.start, job.size, data, resp, job.wrap, job.fixed, job.lock);
        else dhn_tb_top.u_io1.write_burst(job.id, job.start, job.size, data, resp, job.wrap, job.fixed, job.lock);
      end else begin
        if (port == 0) begin
          dhn_tb_top.u_io0.read_burst(job.id, job.start, job.size, job.length, data, resp, job.wrap, job.fixed, job.lock);
        end else begin
          dhn_tb_top.u_io1.read_burst(job.id, job.start, job.size, job.length, data, resp, job.wrap, job.fixed, job.lock);
        end
      end
      io_job_data[handle] = data;
      io_job_resp[handle] = resp;
      io_job_done[handle] = 1'b1;
      io_jobs_open--;
      if (port == 0) dhn_tb_top.u_io0.queued--;
      else dhn_tb_top.u_io1.queued--;
    end
  endtask

  // Each worker takes the next port number when it starts
  initial begin
    for (int worker = 0; worker < 2 * IoWorkers; worker++) begin
      fork
        io_worker();
      join_none
    end
  end

  function automatic int io_submit(int port, bit write, logic [IoAxiIdW-1:0] id, logic [PaW-1:0] start,
                                   int unsigned size, logic [7:0] data[$], int unsigned length = 0, bit wrap = 1'b0,
                                   bit fixed = 1'b0, bit lock = 1'b0);
    int handle = io_next_handle++;
    io_jobs[handle] = '{port: port, write: write, id: id, start: start, size: size,
                        length: write ? data.size() : length, wrap: wrap, fixed: fixed, lock: lock};
    io_job_data[handle] = data;
    io_job_done[handle] = 1'b0;
    io_queue[port].push_back(handle);
    io_jobs_open++;
    if (port == 0) dhn_tb_top.u_io0.queued++;
    else dhn_tb_top.u_io1.queued++;
    return handle;
  endfunction

  task automatic io_wait(int handle, output resp_err_e resp, output logic [7:0] data[$]);
    while (!io_job_done[handle]) @(posedge clk);
    resp = io_job_resp[handle];
    data = io_job_data[handle];
    io_jobs.delete(handle);
    io_job_data.delete(handle);
    io_job_resp.delete(handle);
    io_job_done.delete(handle);
  endtask

  task automatic io_wait_all();
    while (io_jobs_open != 0) @(posedge clk);
  endtask

  function automatic int io_read_submit(int port, line_t line, int id = 0);
    logic [7:0] none[$];
    return io_submit(port, 1'b0, IoAxiIdW'(id), line_addr(line), 5, none, LineBytes);
  endfunction

  function automatic int io_write_submit(int port, line_t line, int unsigned offset, int unsigned length, int id = 0);
    logic [7:0] data[$];
    repeat (length) data.push_back(8'($urandom));
    return io_submit(port, 1'b1, IoAxiIdW'(id), line_addr(line, offset), 5, data);
  endfunction

  task automatic io_read_line(int port, line_t line);
    resp_err_e resp;
    logic [7:0] data[$];
    io_wait(io_read_submit(port, line), resp, data);
    tb_check(resp == RespOkay && data.size() == LineBytes,
             $sformatf("io%0d read of line %0h: resp %0d, %0d bytes", port, line, resp, data.size()));
  endtask

  task automatic io_write(int port, line_t line, int unsigned offset, int unsigned length);
    resp_err_e resp;
    logic [7:0] data[$];
    io_wait(io_write_submit(port, line, offset, length), resp, data);
    tb_check(resp == RespOkay, $sformatf("io%0d write of line %0h at %0d: resp %0d", port, line, offset, resp));
  endtask

  // Memory of one line, read from the memory model
  function automatic line_data_t memory_line(line_t line);
    return dhn_tb_top.u_mem.read_line(line_t'(line_addr(line) >> LineOffW));
  endfunction

  function automatic line_data_t shadow_line(line_t line);
    return dhn_ref_pkg::ref_model::value_of(line);
  endfunction

  // Far atomics: every opcode and size in every directory state. The
  // operands are chosen from the line's current value so that CompareSwap
  // both matches and misses, Min and Max disagree between signed and
  // unsigned order, and Add carries out of the operand. A 32-bit operation
  // carries garbage in its upper operand bits and every atomic has an
  // unaligned offset, both of which the slice must ignore.
  localparam int unsigned NumAtomicCases = 8;
  localparam int unsigned NumAtomicStates = 7;

  function automatic string atomic_state_row(int state);
    case (state)
      0: return "Atomic I";
      1, 2: return "Atomic S";
      3, 4: return "Atomic U";
      default: return "Atomic O";
    endcase
  endfunction

  task automatic setup_state(int state, line_t line, int requester, int first, int second);
    case (state)
      1: make_shared(line, requester, first);
      2: make_shared(line, first, second);
      3: make_unique_clean(line, first);
      4: store(first, line);
      5: make_owned(line, first, second);
      6: make_owned(line, first, requester);
      default: ;
    endcase
  endtask

  task automatic atomic_case(int state, bit wide, int unsigned kind, int requester, int reader);
    int first = (requester + 1) % NumAgents;
    int second = (requester + 2) % NumAgents;
    line_t line = fresh();
    int unsigned offset = wide ? 8 * $urandom_range(7, 0) + $urandom_range(7, 0)
        : 4 * $urandom_range(15, 0) + $urandom_range(3, 0);
    logic [63:0] mask = wide ? '1 : 64'hFFFF_FFFF;
    logic [63:0] garbage = wide ? 64'h0 : {$urandom, 32'h0};
    logic [63:0] sign = wide ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
    logic [63:0] old_value;
    logic [63:0] operand;
    logic [63:0] compare = '0;
    req_op_e op;
    bit sgn = 1'b0;
    longint applied = ref_model::atomics_applied;
    longint count_before = row_count(atomic_state_row(state));
    longint reads_before;
    setup_state(state, line, requester, first, second);
    old_value = dhn_ref_pkg::atomic_old_value(shadow_line(line), 6'(offset), wide);
    case (kind)
      0: begin
        op = ReqAtomicAdd;
        operand = ((mask - old_value + 64'(1 + $urandom_range(200, 0))) & mask) | garbage;
      end
      1: begin
        op = ReqAtomicSwap;
        operand = {$urandom, $urandom} & mask | garbage;
      end
      2: begin
        op = ReqAtomicCompare;
        operand = {$urandom, $urandom} & mask | garbage;
        compare = old_value | garbage;
      end
      3: begin
        op = ReqAtomicCompare;
        operand = {$urandom, $urandom} & mask | garbage;
        compare = (old_value ^ 64'h1) | garbage;
      end
      default: begin
        op = (kind < 6) ? ReqAtomicMin : ReqAtomicMax;
        sgn = kind[0];
        operand = ((old_value ^ sign) & mask) | garbage;
      end
    endcase
    push_atomic(requester, line, offset, op, operand, compare, wide, sgn);
    settle();
    expect_row(atomic_state_row(state), count_before);
    tb_check(ref_model::atomics_applied == applied + 1,
             $sformatf("%s %0d-bit at offset %0d in state %0d did not take effect once", op.name(), wide ? 64 : 32,
                       offset, state));

    // The directory is I afterwards, and the new value is what a reader sees
    count_before = row_count("ReadShared I");
    load(reader, line);
    expect_row("ReadShared I", count_before);
  endtask

  task automatic test_flows_atomic();
    int requester = 0;
    int reader = 3 % NumAgents;
    fixed_mesh(2);
    for (int state = 0; state < NumAtomicStates; state++) begin
      for (int size = 0; size < 2; size++) begin
        for (int unsigned kind = 0; kind < NumAtomicCases; kind++) begin
          atomic_case(state, size == 0, kind, requester, reader);
        end
      end
    end
    fixed_mesh(1);
    u_invariants.check("after every atomic in every state");
    test_atomic_modified();
  endtask

  // A far atomic to a line Modified in another agent. The data must come
  // from the owner's SnpRespData and reach memory. Two more atomics queue
  // behind the first while the owner holds back its snoop answer.
  task automatic test_atomic_modified();
    int owner = 1 % NumAgents;
    int other = 2 % NumAgents;
    fixed_mesh(3);
    for (int round = 0; round < 4; round++) begin
      line_t line = fresh();
      longint count_before = row_count("Atomic U");
      longint applied = ref_model::atomics_applied;
      int unsigned offset = 8 * $urandom_range(7, 0);
      store(owner, line);
      push_store(owner, line, offset, {$urandom, $urandom});
      settle();
      hold_snoops[owner] = 1'b1;
      push_atomic(0, line, offset, ReqAtomicMax, 64'h7FFF_0000_0000_0000, 0, 1'b1, round[0]);
      cycles(3);
      push_atomic(other, line, offset + 4, ReqAtomicCompare, 64'hFEED,
                  64'(dhn_ref_pkg::atomic_old_value(shadow_line(line), 6'(offset + 4), 1'b0)), 1'b0);
      push_atomic(3 % NumAgents, line, offset, ReqAtomicAdd, 64'h1_0000_0001, 0, round[1]);
      cycles(40);
      hold_snoops[owner] = 1'b0;
      settle();
      expect_row("Atomic U", count_before);
      tb_check(ref_model::atomics_applied == applied + 3,
               $sformatf("%0d of the 3 atomics to a Modified line took effect", ref_model::atomics_applied - applied));
      tb_check(memory_line(line) === shadow_line(line), $sformatf("memory of line %0h after atomics on Modified data: %s",
                                                                  line, dhn_ref_pkg::first_word_difference(
                                                                  memory_line(line), shadow_line(line))));
      load(owner, line);
    end
    fixed_mesh(1);
  endtask

  // Memory errors on atomics: the error goes back in AtomicData with the old
  // value read, memory is not written, and the directory is I afterwards.
  // An atomic on dirty data reads nothing, answers OKAY and writes memory,
  // and a write error there sets IRQ_STATUS.WB_ERR.
  task automatic test_atomic_err();
    resp_err_e kinds[2] = '{RespSlvErr, RespDecErr};
    logic [ApbDataW-1:0] data;
    for (int state = 0; state < 3; state++) begin
      foreach (kinds[index]) begin
        line_t line = fresh();
        line_data_t original;
        longint count_before;
        setup_state(state, line, 0, 1 % NumAgents, 2 % NumAgents);
        original = memory_line(line);
        dhn_tb_top.u_mem.set_error(line, kinds[index]);
        atomic_errors.delete(line);
        push_atomic(0, line, 8 * $urandom_range(7, 0), req_op_e'($urandom_range(ReqAtomicMax, ReqAtomicAdd)),
                    {$urandom, $urandom}, 0, index[0], 1'b1);
        settle();
        tb_check(atomic_errors.exists(line) && atomic_errors[line] == kinds[index],
                 $sformatf("atomic in state %0d read with error %0d: AtomicData err %0d", state, kinds[index],
                           atomic_errors.exists(line) ? atomic_errors[line] : -1));
        tb_check(memory_line(line) === original, $sformatf("an atomic whose read failed wrote line %0h", line));
        dhn_tb_top.u_mem.clear_errors();
        count_before = row_count("ReadShared I");
        load(3 % NumAgents, line);
        expect_row("ReadShared I", count_before);
      end
    end

    // Dirty data: no read, so no read error, and the write error is logged
    begin
      line_t line = fresh();
      apb_write_reg(12'h070, 32'h1);
      apb_write_reg(RegIrqStatus, 32'h7);
      store(1 % NumAgents, line);
      dhn_tb_top.u_mem.set_error(line, RespSlvErr);
      atomic_errors.delete(line);
      push_atomic(0, line, 16, ReqAtomicSwap, 64'h1234_5678_9ABC_DEF0);
      settle();
      dhn_tb_top.u_mem.clear_errors();
      tb_check(atomic_errors.exists(line) && atomic_errors[line] == RespOkay,
               "an atomic on dirty data did not answer OKAY");
      apb_read(RegIrqStatus, data);
      tb_check(data[2], $sformatf("IRQ_STATUS %08h after an atomic's memory write got SLVERR", data));
      apb_read(12'h070, data);
      tb_check(data[0] && data[1] && data[3:2] == 2'd2, $sformatf("MEM_ERR_LOG %08h after a write SLVERR", data));
      apb_read(12'h074, data);
      tb_check(data == 32'(line_addr(line)), $sformatf("MEM_ERR_ADDR_LO %08h for line %0h", data, line));
      apb_write_reg(12'h070, 32'h1);
      apb_write_reg(RegIrqStatus, 32'h7);

      // Memory kept its old data, so the line is the reference again
      dhn_ref_pkg::ref_set_line(line, memory_line(line));
    end
  endtask

  // Accept to ARVALID of every atomic opcode on an idle slice
  task automatic test_latency_atomic();
    req_op_e ops[5] = '{ReqAtomicAdd, ReqAtomicSwap, ReqAtomicCompare, ReqAtomicMin, ReqAtomicMax};
    line_t lines[$];
    dhn_tb_top.stall_pct = 0;
    dhn_tb_top.u_mem.fixed_latency = 100;
    fixed_mesh(1);
    foreach (ops[index]) begin
      lines.push_back(fresh());
      measure_latency($sformatf("region miss, %s", ops[index].name()), lines[$], 6, ops[index], index % NumAgents);
    end
    apb_write_reg(RegCtrl, 32'h2);
    foreach (ops[index]) begin
      lines.push_back(fresh());
      measure_latency($sformatf("lookup without snoop, %s on I", ops[index].name()), lines[$], 9, ops[index],
                      index % NumAgents);
    end
    apb_write_reg(RegCtrl, 32'h0);

    // Read the lines back, so the new values are checked in memory too
    foreach (lines[index]) push_load(1 % NumAgents, lines[index]);
    settle();
  endtask

  // Back-invalidation sweeps. An atomic to the victim line is followed by a
  // ReadShared of another agent, so a request sleeps behind it in the line's
  // chain when the BI entry is made (the first case of the design review).
  task automatic victim_atomic(int requester, line_t line);
    push_atomic(requester, line, 8, ReqAtomicAdd, 64'd1);
    push_idle(2 % NumAgents, 2);
    push_load(2 % NumAgents, line);
  endtask

  task automatic victim_io_read(int requester, line_t line);
    void'(io_read_submit(requester % 2, line));
  endtask

  // An I/O read of a line whose entry has a wide double-bit error. The read
  // is broadcast as SnpOnce, takes the holder's answer and is logged. The
  // entry rewritten after it must record the agent that answered UC as the
  // owner, so that after the agent's silent store the next I/O read snoops
  // it and returns the new data (finding M-4 of the protocol models).
  task automatic test_io_read_damaged();
    line_t line = fresh();
    int owner = 1 % NumAgents;
    logic [ApbDataW-1:0] data;
    resp_err_e resp;
    logic [7:0] bytes[$];
    line_data_t expected;
    longint broadcasts = ref_model::broadcasts;
    apb_write_reg(RegIrqEnable, 32'h2);
    apb_write_reg(RegEccInject, 32'h7);
    load(owner, line);
    apb_poll(RegEccInject, 32'h0, 32'h1, 2000);
    u_invariants.damaged_sets[line_set(line)] = 1'b1;

    io_read_line(0, line);
    settle();
    tb_check(ref_model::broadcasts > broadcasts, "an I/O read of the damaged entry was not broadcast");
    tb_check(dhn_tb_top.irq === 1'b1, "irq_o is low after an uncorrectable error");
    apb_read(RegEccLog, data);
    tb_check(data[0] && data[1] && data[2] && data[31:16] == 16'(line_set(line)),
             $sformatf("ECC_LOG %08h after an uncorrectable wide error in set %0d", data, line_set(line)));
    apb_read(RegEccUncorrCount, data);
    tb_check(data != 0, "ECC_UNCORR_COUNT is zero after an uncorrectable error");
    apb_read(RegIrqStatus, data);
    tb_check(data[1], $sformatf("IRQ_STATUS %08h without ECC_UNCORR", data));
    tb_check(holders.exists(line) && holders[line].unique_copy[owner],
             $sformatf("agent %0d lost its unique copy of line %0h to SnpOnce", owner, line));

    // Silent store, then a read that the rewritten entry serves
    store(owner, line);
    broadcasts = ref_model::broadcasts;
    io_wait(io_read_submit(1, line, 2), resp, bytes);
    expected = shadow_line(line);
    tb_check(resp == RespOkay && bytes.size() == LineBytes,
             $sformatf("io1 read of line %0h: resp %0d, %0d bytes", line, resp, bytes.size()));
    foreach (bytes[index]) begin
      if (bytes[index] !== expected[index*8+:8]) begin
        tb_error($sformatf("io1 read of line %0h after a silent store: byte %0d is %02h, expected %02h", line, index,
                           bytes[index], expected[index*8+:8]));
        break;
      end
    end
    settle();
    tb_check(ref_model::broadcasts == broadcasts, "the rewritten entry did not serve the second I/O read");

    apb_write_reg(RegIrqStatus, 32'h7);
    apb_write_reg(RegEccLog, 32'h1);
    dhn_tb_top.start_traffic(100, line_t'(1) << 28, 4 * CFG.NumSets, 1'b0);
    settle();
    u_invariants.check("after I/O reads of a damaged entry");
  endtask

  // I/O writes meeting the back-invalidation of their line. Agent 0 holds X
  // alone, Modified or clean, in a full set of lines that three agents
  // share, so X is the victim when agent 2 reads one more line of the set. An I/O write to X,
  // full or partial, is sent from each port over a range of offsets around
  // that read, in three ways:
  //   0: the write and the read race on their own;
  //   1: the owner holds its snoops for a while, so that a write arriving
  //      after the victim choice meets a BI that is still open;
  //   2: the write sleeps behind a ReadShared of X by agent 1 that waits for
  //      its CompAck, and the CompAck is let go around the read, so that the
  //      write wakes while X becomes a candidate victim again;
  //   3: as 2, but X starts in I and the request ahead is agent 0's own
  //      load or store, which allocates X into the last free way.
  // Whatever the order, memory must end with the write over the latest data,
  // the B must follow the write's memory B, and no agent may hold X
  // afterwards.
  task automatic io_write_bi_case(bit full, bit dirty, int port, int mode, int offset, int unsigned hold_cycles);
    int owner = 0;
    int reader = 1 % NumAgents;
    int set = $urandom_range(CFG.NumSets - 1, 0);
    line_t victim = fresh(set);
    line_t others[$];
    int unsigned load_at = (offset < 0) ? -offset : 0;
    int unsigned act_at = (offset < 0) ? 0 : offset;
    int handle = -1;
    int failed_before = checks_failed;
    resp_err_e resp;
    logic [7:0] data[$];
    restart();
    fixed_mesh(2);
    if (mode != 3 && dirty) store(owner, victim);
    else if (mode != 3) load(owner, victim);
    for (int way = 1; way < CFG.NumWays; way++) begin
      line_t line = fresh(set);
      others.push_back(line);
      for (int agent = 1; agent < 4; agent++) load(agent % NumAgents, line);
    end
    others.push_back(fresh(set));

    // The request ahead of modes 2 and 3 waits for its CompAck, with the
    // write behind it
    if (mode >= 2) begin
      hold_acks[(mode == 2) ? reader : owner] = 1'b1;
      if (mode == 2) push_load(reader, victim);
      else if (dirty) push_store(owner, victim, 0, {$urandom, $urandom});
      else push_load(owner, victim);
      cycles(30);
      handle = io_write_submit(port, victim, full ? 0 : 4 * $urandom_range(8, 0), full ? LineBytes
                               : $urandom_range(30, 1), port);
      cycles(20);
    end

    // At act_at the write is sent (modes 0 and 1) or the CompAck let go
    hold_snoops[owner] = (mode == 1);
    for (int unsigned tick = 0;; tick++) begin
      if (tick == load_at) push_load(2 % NumAgents, others[$]);
      if (tick == act_at) begin
        if (mode >= 2) hold_acks[(mode == 2) ? reader : owner] = 1'b0;
        else handle = io_write_submit(port, victim, full ? 0 : 4 * $urandom_range(8, 0), full ? LineBytes
                                      : $urandom_range(30, 1), port);
      end
      if (tick == hold_cycles) hold_snoops[owner] = 1'b0;
      if (tick >= load_at && tick >= act_at && (mode != 1 || tick >= hold_cycles)) break;
      cycles(1);
    end
    hold_snoops[owner] = 1'b0;
    io_wait(handle, resp, data);
    settle();

    tb_check(resp == RespOkay, $sformatf("io%0d %s write of %s line %0h at offset %0d in mode %0d answered %0d", port,
                                         full ? "full" : "partial", dirty ? "dirty" : "clean", victim, offset, mode,
                                         resp));
    tb_check(memory_line(victim) === shadow_line(victim),
             $sformatf("memory of %s line %0h after an io%0d %s write at offset %0d in mode %0d: %s",
                       dirty ? "dirty" : "clean", victim, port, full ? "full" : "partial", offset, mode,
                       dhn_ref_pkg::first_word_difference(memory_line(victim), shadow_line(victim))));
    tb_check(!holders.exists(victim), $sformatf("line %0h is held by agents %s after an I/O write", victim,
                                                holders.exists(victim) ? dhn_ref_pkg::agents_text(
                                                holders[victim].valid) : "none"));
    load(3 % NumAgents, victim);
    clean(others);
    clean('{victim});
    u_invariants.check($sformatf("after an io%0d %s write of a %s line at offset %0d in mode %0d", port,
                                 full ? "full" : "partial", dirty ? "dirty" : "clean", offset, mode));
    if (checks_failed != failed_before) begin
      $display("io_write_bi: the case above was io%0d, %s write, %s line %0h, mode %0d, offset %0d", port,
               full ? "full" : "partial", dirty ? "dirty" : "clean", victim, mode, offset);
    end
  endtask

  task automatic test_io_write_bi();
    int unsigned lead = arg_int("bi_lead", 8);
    int unsigned lag = arg_int("bi_lag", 16);
    int unsigned hold_cycles = arg_int("bi_hold", 40);
    int offsets[$];
    int late[4] = '{24, 32, 48, 80};
    longint waiting_before = ref_model::crossing_count("BI with a request waiting");
    longint bi_before = ref_model::bi_checked;
    string rows[6] = '{"I/O full write U", "I/O full write O", "I/O full write I", "I/O partial write U",
                       "I/O partial write O", "I/O partial write I"};
    longint rows_before[6];
    foreach (rows[index]) rows_before[index] = row_count(rows[index]);
    for (int offset = -int'(lead); offset <= int'(lag); offset++) offsets.push_back(offset);
    foreach (late[index]) if (late[index] > int'(lag)) offsets.push_back(late[index]);

    for (int dirty = 0; dirty < 2; dirty++) begin
      for (int full = 1; full >= 0; full--) begin
        for (int port = 0; port < 2; port++) begin
          for (int mode = 0; mode < 4; mode++) begin
            foreach (offsets[index]) io_write_bi_case(full[0], dirty[0], port, mode, offsets[index], hold_cycles);
          end
        end
      end
    end

    fixed_mesh(1);
    foreach (rows[index]) expect_row(rows[index], rows_before[index]);
    expect_crossing("BI with a request waiting", waiting_before);
    tb_check(ref_model::bi_checked > bi_before, "no back-invalidation was checked");
  endtask

  // I/O requests in every directory state, on both ports. A read leaves
  // every holder as it was, so the next ReadShared still finds them. A
  // write leaves the line in I.
  task automatic io_flow_case(int state, int kind, int port);
    line_t line = fresh();
    string states[7] = '{"I", "S", "S", "U", "U", "O", "O"};
    string row = (kind == 0) ? {"IoRead ", states[state]} :
        (kind == 2) ? {"I/O partial write ", states[state]} : {"I/O full write ", states[state]};
    longint count_before = row_count(row);
    string next_row;
    longint next_before;
    setup_state(state, line, 3 % NumAgents, 1 % NumAgents, 2 % NumAgents);
    case (kind)
      0: io_read_line(port, line);
      1: io_write(port, line, 0, 64);
      2: io_write(port, line, $urandom_range(40, 1), $urandom_range(23, 1));
      default: begin

        // A full line from eight narrow beats is a full-line write
        resp_err_e resp;
        logic [7:0] data[$];
        repeat (LineBytes) data.push_back(8'($urandom));
        io_wait(io_submit(port, 1'b1, 4'(port), line_addr(line), 3, data), resp, data);
        tb_check(resp == RespOkay, $sformatf("narrow full-line write answered %0d", resp));
      end
    endcase
    settle();
    expect_row(row, count_before);
    if (kind == 0) begin
      next_row = (state == 0) ? "ReadShared I" : (state inside {1, 2}) ? "ReadShared S" :
          (state inside {3, 4}) ? "ReadShared U" : "ReadShared O";
    end else begin
      next_row = "ReadShared I";
    end
    next_before = row_count(next_row);
    load(0, line);
    expect_row(next_row, next_before);
  endtask

  task automatic test_flows_io();
    fixed_mesh(2);
    for (int state = 0; state < NumAtomicStates; state++) begin
      for (int kind = 0; kind < 4; kind++) io_flow_case(state, kind, (state + kind) % 2);
    end
    fixed_mesh(1);
    test_io_refusals();
    u_invariants.check("after I/O flows");
  endtask

  // Refusals answer without any access, in the order of the specification,
  // and an exclusive access is performed and answered OKAY
  task automatic test_io_refusals();
    logic [7:0] data[$];
    logic [7:0] none[$];
    resp_err_e resp;
    line_t line = fresh();
    line_data_t original;
    longint reads_before = mem_reads;
    longint writes_before = mem_writes;
    longint snoops_before = snp_flits_out;
    store(1 % NumAgents, line);
    push_evict(1 % NumAgents, line);
    settle();
    original = memory_line(line);
    reads_before = mem_reads;
    writes_before = mem_writes;
    snoops_before = snp_flits_out;
    for (int port = 0; port < 2; port++) begin
      data.delete();
      repeat (32) data.push_back(8'($urandom));
      io_wait(io_submit(port, 1'b0, 4'd3, line_addr(line), 5, none, 64, 1'b0, 1'b1), resp, data);
      tb_check(resp == RespSlvErr, $sformatf("io%0d FIXED read answered %0d", port, resp));
      io_wait(io_submit(port, 1'b1, 4'd3, line_addr(line, 16), 4, data, 0, 1'b0, 1'b1), resp, data);
      tb_check(resp == RespSlvErr, $sformatf("io%0d FIXED write answered %0d", port, resp));
      io_wait(io_submit(port, 1'b0, 4'd5, line_addr(line) ^ (PaW'(1) << LineOffW), 5, none, 64), resp, data);
      tb_check(resp == RespDecErr, $sformatf("io%0d read of another slice's line answered %0d", port, resp));
      io_wait(io_submit(port, 1'b0, 4'd5, line_addr(line) ^ (PaW'(1) << LineOffW), 5, none, 64, 1'b0, 1'b1), resp,
              data);
      tb_check(resp == RespSlvErr, $sformatf("io%0d FIXED read of another slice's line answered %0d", port, resp));
      io_wait(io_submit(port, 1'b0, 4'd4, line_addr(line), 3, none, 24, 1'b1), resp, data);
      tb_check(resp == RespSlvErr, $sformatf("io%0d WRAP read of three beats answered %0d", port, resp));
      io_wait(io_submit(port, 1'b0, 4'd6, line_addr(line, 48), 5, none, 32), resp, data);
      tb_check(resp == RespDecErr, $sformatf("io%0d read across a line answered %0d", port, resp));
      data.delete();
      repeat (40) data.push_back(8'($urandom));
      io_wait(io_submit(port, 1'b1, 4'd7, line_addr(line, 40), 5, data), resp, data);
      tb_check(resp == RespDecErr, $sformatf("io%0d write across a line answered %0d", port, resp));
      data.delete();
      repeat (16) data.push_back(8'($urandom));
      io_wait(io_submit(port, 1'b1, 4'd7, line_addr(line) ^ (PaW'(2) << LineOffW), 4, data), resp, data);
      tb_check(resp == RespDecErr, $sformatf("io%0d write to another slice's line answered %0d", port, resp));
    end
    settle();
    tb_check(mem_reads == reads_before && mem_writes == writes_before && snp_flits_out == snoops_before,
             $sformatf("refused bursts made %0d reads, %0d writes and %0d snoops", mem_reads - reads_before,
                       mem_writes - writes_before, snp_flits_out - snoops_before));
    tb_check(memory_line(line) === original, "a refused write changed memory");

    // Exclusive accesses are ordinary ones answered OKAY
    for (int port = 0; port < 2; port++) begin
      data.delete();
      repeat (12) data.push_back(8'($urandom));
      io_wait(io_submit(port, 1'b1, 4'd9, line_addr(line, 20), 2, data, 0, 1'b0, 1'b0, 1'b1), resp, data);
      tb_check(resp == RespOkay, $sformatf("io%0d exclusive write answered %0d", port, resp));
      io_wait(io_submit(port, 1'b0, 4'd9, line_addr(line, 16), 4, none, 16, 1'b0, 1'b0, 1'b1), resp, data);
      tb_check(resp == RespOkay, $sformatf("io%0d exclusive read answered %0d", port, resp));
    end
    settle();
    tb_check(memory_line(line) === shadow_line(line), "memory does not hold the exclusive writes");
  endtask

  task automatic io_write_done_check(int handle);
    resp_err_e resp;
    logic [7:0] data[$];
    io_wait(handle, resp, data);
    tb_check(resp == RespOkay, $sformatf("I/O write job %0d answered %0d", handle, resp));
  endtask

  // Every burst type and size, from aligned and unaligned starts, read and
  // written on both ports, over lines that an agent holds dirty half of the
  // time so that partial writes merge over owner data
  task automatic test_io_bursts();
    int handles[$];
    for (int size = 0; size < 6; size++) begin
      int unsigned bytes = 1 << size;
      for (int shape = 0; shape < 6; shape++) begin
        line_t line = fresh();
        int port = (size + shape) % 2;
        int unsigned offset;
        int unsigned length;
        bit wrap = shape >= 4;
        logic [7:0] data[$];
        logic [7:0] none[$];
        resp_err_e resp;
        if (shape % 2 == 1) store(1 % NumAgents, line);
        if (wrap) begin
          int unsigned beats = (shape == 4) ? 2 : ((bytes * 16 <= LineBytes) ? 16 : (bytes * 8 <= LineBytes) ? 8
                                                   : (bytes * 4 <= LineBytes) ? 4 : 2);
          length = beats * bytes;
          offset = bytes * $urandom_range(LineBytes / bytes - 1, 0);
        end else if (shape < 2) begin
          offset = bytes * $urandom_range(LineBytes / bytes - 1, 0);
          length = LineBytes - offset;
        end else begin
          offset = $urandom_range(LineBytes - 1, 0);
          length = $urandom_range(LineBytes - offset, 1);
        end
        repeat (length) data.push_back(8'($urandom));
        io_wait(io_submit(port, 1'b1, 4'(shape), line_addr(line, offset), size, data, 0, wrap), resp, data);
        tb_check(resp == RespOkay, $sformatf("io%0d %s write of %0d bytes at %0d, size %0d, answered %0d", port,
                                             wrap ? "WRAP" : "INCR", length, offset, size, resp));
        io_wait(io_submit(1 - port, 1'b0, 4'(shape), line_addr(line, offset), size, none, length, wrap), resp, data);
        tb_check(resp == RespOkay && data.size() == length,
                 $sformatf("io%0d %s read of %0d bytes at %0d, size %0d: resp %0d, %0d bytes", 1 - port,
                           wrap ? "WRAP" : "INCR", length, offset, size, resp, data.size()));
        handles.push_back(io_read_submit(port, line, size));
      end
    end
    io_wait_all();
    settle();

    // Writes back to back on both ports, so that B responses queue up behind
    // a held b_ready. Each port has at most io_depth of them in flight, by
    // default one below the number of bursts it may hold.
    begin
      int unsigned depth = arg_int("io_depth", CFG.IoBufMax - 1);
      line_t lines[$];
      int open[2][$];
      for (int index = 0; index < 16; index++) begin
        lines.push_back(fresh());
        if (index % 2 == 1) store(1 % NumAgents, lines[$]);
      end
      foreach (lines[index]) begin
        int port = index % 2;
        if (open[port].size() >= depth) io_write_done_check(open[port].pop_front());
        open[port].push_back((index % 3 == 0) ? io_write_submit(port, lines[index], 0, LineBytes, index % 4)
                             : io_write_submit(port, lines[index], $urandom_range(32, 0), $urandom_range(32, 1),
                                               index % 4));
      end
      foreach (open[port]) while (open[port].size() != 0) io_write_done_check(open[port].pop_front());
      settle();
      foreach (lines[index]) begin
        tb_check(memory_line(lines[index]) === shadow_line(lines[index]),
                 $sformatf("memory of line %0h after back-to-back I/O writes: %s", lines[index],
                           dhn_ref_pkg::first_word_difference(memory_line(lines[index]), shadow_line(lines[index]))));
      end
    end
    u_invariants.check("after every burst shape");
  endtask

  // Same-port order under random traffic and backpressure on both ports.
  // Beside the random bursts, each port writes runs of one ID to one line
  // and to a few lines, and reads them back, while the memory reorders.
  task automatic test_io_order();
    int unsigned rounds = arg_int("rounds", 3);
    for (int round = 0; round < rounds; round++) begin
      line_t lines[4];
      int handles[$];
      foreach (lines[index]) lines[index] = fresh();
      dhn_tb_top.start_traffic(arg_int("ops", 150), line_t'(1) << 28, arg_int("lines", 48), 1'b0);
      for (int burst = 0; burst < 12; burst++) begin
        for (int port = 0; port < 2; port++) begin
          line_t line = (burst % 3 == 0) ? lines[port] : lines[2 + (burst % 2)];
          handles.push_back(io_write_submit(port, line, 4 * $urandom_range(12, 0), $urandom_range(16, 1), port));
          if (burst % 4 == 3) handles.push_back(io_read_submit(port, line, port));
        end
      end
      io_wait_all();
      settle();
      foreach (lines[index]) begin
        tb_check(memory_line(lines[index]) === shadow_line(lines[index]),
                 $sformatf("memory of line %0h after same-ID writes: %s", lines[index],
                           dhn_ref_pkg::first_word_difference(memory_line(lines[index]), shadow_line(lines[index]))));
      end
      u_invariants.check($sformatf("after I/O order round %0d", round));
    end
    tb_check(ref_model::io_checked > 100, $sformatf("only %0d I/O requests were checked", ref_model::io_checked));
  endtask

  // An I/O read, full write and partial write meeting a WriteBackFull of the
  // line's owner, and I/O writes meeting a ReadUnique of another agent, each
  // over a range of offsets between the two
  task automatic test_wb_cross_io();
    string kinds[3] = '{"SnpOnce", "SnpMakeInvalid", "SnpUnique"};
    longint crossings_before[3];
    fixed_mesh(4);
    foreach (kinds[kind]) crossings_before[kind] = ref_model::crossing_count({"ReqWriteBackFull ", kinds[kind]});
    foreach (kinds[kind]) begin
      for (int offset = 0; offset < 10; offset++) begin
        line_t line = fresh();
        int handle;
        resp_err_e resp;
        logic [7:0] data[$];
        store(0, line);
        case (kind)
          0: handle = io_read_submit(offset % 2, line);
          1: handle = io_write_submit(offset % 2, line, 0, 64);
          default: handle = io_write_submit(offset % 2, line, 4 * $urandom_range(8, 0), $urandom_range(30, 1));
        endcase
        cycles(offset);
        push_evict(0, line);
        io_wait(handle, resp, data);
        settle();
        tb_check(resp == RespOkay, $sformatf("I/O %s crossing a WriteBackFull answered %0d", kinds[kind], resp));
        load(2 % NumAgents, line);
      end
      expect_crossing({"ReqWriteBackFull ", kinds[kind]}, crossings_before[kind]);
    end

    // I/O writes meeting a ReadUnique, in either order
    for (int full = 0; full < 2; full++) begin
      for (int offset = -4; offset <= 4; offset++) begin
        line_t line = fresh();
        int handle;
        resp_err_e resp;
        logic [7:0] data[$];
        store(0, line);
        if (offset < 0) begin
          push_read_unique(1 % NumAgents, line);
          cycles(-offset);
        end
        handle = full ? io_write_submit(offset & 1, line, 0, 64)
            : io_write_submit(offset & 1, line, $urandom_range(32, 0), $urandom_range(32, 1));
        if (offset >= 0) begin
          cycles(offset);
          push_read_unique(1 % NumAgents, line);
        end
        io_wait(handle, resp, data);
        settle();
        tb_check(resp == RespOkay, $sformatf("I/O write crossing a ReadUnique answered %0d", resp));
        load(2 % NumAgents, line);
        push_evict(1 % NumAgents, line);
        push_evict(2 % NumAgents, line);
        settle();
        tb_check(memory_line(line) === shadow_line(line),
                 $sformatf("memory of line %0h after an I/O write met a ReadUnique: %s", line,
                           dhn_ref_pkg::first_word_difference(memory_line(line), shadow_line(line))));
      end
    end
    fixed_mesh(1);
  endtask

  // Both ports queue more line reads than they may hold buffer lines for,
  // the first behind an agent request that waits on a held snoop, while
  // agent traffic fills the buffer. Everything must complete within the
  // stated bound once the snoop is answered (the fourth case of the design
  // review).
  task automatic test_io_buffer();
    line_t hot[2];
    int owner = 1 % NumAgents;
    int unsigned per_port = arg_int("io_lines", 20);
    int handles[$];
    longint io_before = ref_model::io_checked;
    fixed_mesh(2);
    for (int port = 0; port < 2; port++) begin
      hot[port] = fresh();
      store(owner, hot[port]);
    end
    hold_snoops[owner] = 1'b1;
    for (int port = 0; port < 2; port++) push_read_unique(2 % NumAgents, hot[port]);
    cycles(20);
    for (int port = 0; port < 2; port++) begin
      handles.push_back(io_read_submit(port, hot[port], 1));
      for (int index = 1; index < per_port; index++) handles.push_back(io_read_submit(port, fresh(), index % 3));
    end
    for (int agent = 0; agent < NumAgents; agent++) begin
      if (agent != owner) begin
        traffic[agent] = '{enable: 1'b1, ops: arg_int("ops", 120), base: line_t'(1) << 28, lines: 96,
                           sequential: 1'b0, load_pct: 70, store_pct: 20, evict_pct: 5, idle_pct: 5, default: 0};
      end
    end
    cycles(arg_int("hold", 1500));
    foreach (handles[index]) begin
      tb_check(!io_job_done[handles[index]], $sformatf("I/O read %0d of port %0d completed ahead of the first", index,
                                                     index / per_port));
    end
    hold_snoops[owner] = 1'b0;
    io_wait_all();
    settle();
    tb_check(ref_model::io_checked >= io_before + 2 * per_port,
             $sformatf("%0d of %0d I/O reads were checked", ref_model::io_checked - io_before, 2 * per_port));
    fixed_mesh(1);
  endtask

  // Resets in mid-traffic with atomics and I/O on both ports, then a read on
  // port 0 and a write on port 1 in the first cycle they may be accepted
  task automatic test_reset_io();
    int unsigned resets = arg_int("resets", 3);
    for (int round = 0; round < resets; round++) begin
      longint first_ar = -1;
      longint first_aw = -1;
      longint io_before = dhn_tb_top.u_io0.reads_done + dhn_tb_top.u_io0.writes_done + dhn_tb_top.u_io1.reads_done
          + dhn_tb_top.u_io1.writes_done;
      resp_err_e resp;
      logic [7:0] data[$];
      int read_handle;
      int write_handle;
      dhn_tb_top.start_traffic(arg_int("ops", 200), line_t'(1) << 28, 8 * CFG.NumSets, 1'b0);
      cycles($urandom_range(2500, 600));
      tb_check(dhn_tb_top.u_io0.reads_done + dhn_tb_top.u_io0.writes_done + dhn_tb_top.u_io1.reads_done
               + dhn_tb_top.u_io1.writes_done > io_before, "no I/O burst completed before the reset");
      dhn_tb_top.u_io0.traffic_ops = 0;
      dhn_tb_top.u_io1.traffic_ops = 0;
      dhn_tb_top.reset_system($urandom_range(12, 4));
      read_handle = io_read_submit(0, fresh(), 2);
      write_handle = io_write_submit(1, fresh(), 0, 64, 3);
      fork
        begin
          while (!(dhn_tb_top.io0_req.ar_valid && dhn_tb_top.io0_rsp.ar_ready)) @(posedge clk);
          first_ar = dhn_tb_top.edge_count;
        end
        begin
          while (!(dhn_tb_top.io1_req.aw_valid && dhn_tb_top.io1_rsp.aw_ready)) @(posedge clk);
          first_aw = dhn_tb_top.edge_count;
        end
      join
      dhn_tb_top.wait_ready();
      tb_check(first_ar >= 0 && first_ar == dhn_tb_top.first_req_credit,
               $sformatf("first I/O AR handshake in cycle %0d, first REQ credit in cycle %0d", first_ar,
                         dhn_tb_top.first_req_credit));
      tb_check(first_aw >= 0 && first_aw == dhn_tb_top.first_req_credit,
               $sformatf("first I/O AW handshake in cycle %0d, first REQ credit in cycle %0d", first_aw,
                         dhn_tb_top.first_req_credit));
      io_wait(read_handle, resp, data);
      tb_check(resp == RespOkay, $sformatf("first I/O read after reset answered %0d", resp));
      io_wait(write_handle, resp, data);
      tb_check(resp == RespOkay, $sformatf("first I/O write after reset answered %0d", resp));
      settle();
      u_invariants.check($sformatf("after reset %0d with I/O", round));
    end
  endtask

  // Random mix on the Pointer build with every agent, so entries turn coarse
  task automatic test_mix_wide();
    longint overshoot = ref_model::inaccurate_snoops;
    test_random();
    tb_check(ref_model::inaccurate_snoops > overshoot, "no coarse entry snooped a non-holder");
  endtask

  // Line rate of one port for back-to-back full-line reads, then writes
  longint rate_first = -1;
  longint rate_last = -1;
  bit rate_watch = 0;
  bit rate_writes = 0;

  always @(posedge clk) begin
    if (rate_watch && !rate_writes) begin
      if (dhn_tb_top.io0_req.ar_valid && dhn_tb_top.io0_rsp.ar_ready && rate_first < 0) rate_first = dhn_tb_top.edge_count;
      if (dhn_tb_top.io0_rsp.r_valid && dhn_tb_top.io0_req.r_ready && dhn_tb_top.io0_rsp.r.last) begin
        rate_last = dhn_tb_top.edge_count;
      end
    end
    if (rate_watch && rate_writes) begin
      if (dhn_tb_top.io0_req.aw_valid && dhn_tb_top.io0_rsp.aw_ready && rate_first < 0) rate_first = dhn_tb_top.edge_count;
      if (dhn_tb_top.io0_rsp.b_valid && dhn_tb_top.io0_req.b_ready) rate_last = dhn_tb_top.edge_count;
    end
  end

  task automatic test_io_rate();
    int unsigned count = arg_int("io_lines", 400);
    real rates[2];
    dhn_tb_top.stall_pct = 0;
    dhn_tb_top.u_mem.fixed_latency = 100;
    for (int writes = 0; writes < 2; writes++) begin
      line_t base = (line_t'(1) << 28) + line_t'(writes * count);
      rate_first = -1;
      rate_last = -1;
      rate_writes = writes[0];
      rate_watch = 1'b1;
      for (int unsigned index = 0; index < count; index++) begin
        if (writes != 0) void'(io_write_submit(0, base + line_t'(index), 0, 64, index % 16));
        else void'(io_read_submit(0, base + line_t'(index), index % 16));
      end
      io_wait_all();
      rate_watch = 1'b0;
      settle();
      tb_check(rate_first >= 0 && rate_last > rate_first, "no I/O burst was seen at port 0");
      rates[writes] = real'(count) / real'(rate_last - rate_first + 1);
      $display("I/O port line rate, full-line %s, 100-cycle memory: %0.3f lines a cycle (%0d lines in %0d cycles)",
               writes ? "writes" : "reads", rates[writes], count, rate_last - rate_first + 1);
    end
    load(0, line_t'(1) << 28);
  endtask

  task automatic run_atomic_io(input string name, output bit known);
    known = 1'b1;
    // One fork per test, as in run()
    case (name)
      "atomic_err": fork test_atomic_err(); join
      "io_bursts": fork test_io_bursts(); join
      "io_order": fork test_io_order(); join
      "io_buffer": fork test_io_buffer(); join
      "io_write_bi": fork test_io_write_bi(); join
      "io_read_damaged": fork test_io_read_damaged(); join
      "mix_wide": fork test_mix_wide(); join
      "io_rate": fork test_io_rate(); join
      default: run_counterexample(name, known);
    endcase
  endtask
