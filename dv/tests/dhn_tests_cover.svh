  // Directed tests for covergroup bins that the other tests do not reach

  // One burst with any burst type and size, driven on the I/O master's own
  // signals. The master model only builds legal INCR, WRAP and FIXED bursts,
  // so we claim its channel and its response ticket the way its own tasks do.
`define DHN_RAW_IO_BURST(task_name, io)                                                              \
  task automatic task_name(bit write, logic [IoAxiIdW-1:0] id, logic [PaW-1:0] addr, logic [1:0] burst, \
                           logic [2:0] size, logic [7:0] len, logic [FlitBytes-1:0] strb,             \
                           output resp_err_e resp, output logic [FlitW-1:0] data_seen);             \
    int unsigned ticket;                                                                            \
    data_seen = '0;                                                                                 \
    if (write) begin                                                                                \
      while (io.aw_busy) @(posedge dhn_tb_top.clk);                                                 \
      io.aw_busy = 1'b1;                                                                            \
      ticket = io.b_issued[id]++;                                                                   \
      @(posedge dhn_tb_top.clk);                                                                    \
      io.req_o.aw <= '{id: id, addr: addr, len: len, size: size, burst: burst, cache: 4'b0011,     \
                       default: '0};                                                                \
      io.req_o.aw_valid <= 1'b1;                                                                    \
      do @(posedge dhn_tb_top.clk); while (!io.rsp_i.aw_ready);                                     \
      io.req_o.aw_valid <= 1'b0;                                                                    \
      for (int beat = 0; beat <= int'(len); beat++) begin                                           \
        io.req_o.w <= '{data: {8{32'($urandom)}}, strb: strb, last: beat == int'(len)};            \
        io.req_o.w_valid <= 1'b1;                                                                   \
        do @(posedge dhn_tb_top.clk); while (!io.rsp_i.w_ready);                                    \
      end                                                                                           \
      io.req_o.w_valid <= 1'b0;                                                                     \
      io.aw_busy = 1'b0;                                                                            \
      while (io.b_done[id] <= ticket) @(posedge dhn_tb_top.clk);                                    \
      resp = io.b_resps[id][ticket];                                                                \
      io.b_resps[id].delete(ticket);                                                                \
    end else begin                                                                                  \
      while (io.ar_busy) @(posedge dhn_tb_top.clk);                                                 \
      io.ar_busy = 1'b1;                                                                            \
      ticket = io.r_issued[id]++;                                                                   \
      io.r_resps[id][ticket] = RespOkay;                                                            \
      io.r_expected_beats[id][ticket] = int'(len) + 1;                                              \
      @(posedge dhn_tb_top.clk);                                                                    \
      io.req_o.ar <= '{id: id, addr: addr, len: len, size: size, burst: burst, cache: 4'b0011,     \
                       default: '0};                                                                \
      io.req_o.ar_valid <= 1'b1;                                                                    \
      do @(posedge dhn_tb_top.clk); while (!io.rsp_i.ar_ready);                                     \
      io.req_o.ar_valid <= 1'b0;                                                                    \
      io.ar_busy = 1'b0;                                                                            \
      while (io.r_done[id] <= ticket) @(posedge dhn_tb_top.clk);                                    \
      resp = io.r_resps[id][ticket];                                                                \
      foreach (io.r_beats[id][ticket][i]) data_seen[(i%FlitBytes)*8+:8] |= io.r_beats[id][ticket][i]; \
      tb_check(io.r_last_ok[id][ticket], $sformatf("%m: RLAST not on beat %0d", int'(len) + 1));  \
      io.r_beats[id].delete(ticket);                                                                \
      io.r_resps[id].delete(ticket);                                                                \
      io.r_last_ok[id].delete(ticket);                                                              \
      io.r_expected_beats[id].delete(ticket);                                                       \
    end                                                                                             \
  endtask

  `DHN_RAW_IO_BURST(raw_burst_io0, dhn_tb_top.u_io0)
  `DHN_RAW_IO_BURST(raw_burst_io1, dhn_tb_top.u_io1)
`undef DHN_RAW_IO_BURST

  task automatic raw_burst(int port, bit write, logic [PaW-1:0] addr, logic [1:0] burst, logic [2:0] size,
                           logic [7:0] len, output resp_err_e resp, output logic [FlitW-1:0] data_seen,
                           input logic [FlitBytes-1:0] strb = '1);
    logic [IoAxiIdW-1:0] id = IoAxiIdW'($urandom);
    if (port == 0) raw_burst_io0(write, id, addr, burst, size, len, strb, resp, data_seen);
    else raw_burst_io1(write, id, addr, burst, size, len, strb, resp, data_seen);
  endtask

  // The reserved burst type and sizes above 32 bytes are refused with SLVERR
  // on both ports, with zero read data and no access or snoop. A write with no
  // strobe set is answered OKAY and leaves the line as it was.
  task automatic test_io_odd_bursts();
    line_t line = fresh();
    line_t untouched = fresh();
    line_data_t original;
    resp_err_e resp;
    logic [FlitW-1:0] data_seen;
    longint reads_before;
    longint writes_before;
    longint snoops_before;

    store(1 % NumAgents, line);
    settle();
    original = memory_line(line);
    reads_before = mem_reads;
    writes_before = mem_writes;
    snoops_before = snp_flits_out;
    for (int port = 0; port < 2; port++) begin
      for (int write = 0; write < 2; write++) begin
        raw_burst(port, write[0], line_addr(line), 2'b11, 3'd5, 8'd1, resp, data_seen);
        tb_check(resp == RespSlvErr && data_seen == '0,
                 $sformatf("io%0d %s with the reserved burst type answered %0d, data %0h", port,
                           write != 0 ? "write" : "read", resp, data_seen));
        for (int size = 6; size < 8; size++) begin
          raw_burst(port, write[0], line_addr(line), 2'b01, 3'(size), 8'd0, resp, data_seen);
          tb_check(resp == RespSlvErr && data_seen == '0,
                   $sformatf("io%0d %s of size %0d answered %0d, data %0h", port, write != 0 ? "write" : "read",
                             size, resp, data_seen));
        end
      end
    end
    settle();
    tb_check(mem_reads == reads_before && mem_writes == writes_before && snp_flits_out == snoops_before,
             $sformatf("refused bursts made %0d reads, %0d writes and %0d snoops", mem_reads - reads_before,
                       mem_writes - writes_before, snp_flits_out - snoops_before));
    tb_check(memory_line(line) === original, "a refused write changed memory");

    original = memory_line(untouched);
    for (int port = 0; port < 2; port++) begin
      raw_burst(port, 1'b1, line_addr(untouched), 2'b01, 3'd5, 8'd1, resp, data_seen, '0);
      tb_check(resp == RespOkay, $sformatf("io%0d write with no strobe set answered %0d", port, resp));
    end
    settle();
    tb_check(memory_line(untouched) === original, "a write with no strobe set changed memory");
  endtask

  // An error injected into each array is found by a flush walk, with no
  // request reading the set in between. The flush frees every region
  // register, so a full-line store from I then takes one that was used before.
  task automatic test_ecc_walks();
    logic [ApbDataW-1:0] data;
    for (int kind = 0; kind < 4; kind++) begin
      bit wide = kind[1];
      bit double = kind[0];
      line_t line = fresh();
      // The invariant checker reports an uncorrectable word in any set not named here
      u_invariants.damaged_sets[line_set(line)] = 1'b1;
      apb_write_reg(RegEccLog, 32'h1);
      apb_write_reg(RegEccInject, {29'b0, double, wide, 1'b1});
      load(0, line);
      apb_poll(RegEccInject, 32'h0, 32'h1, 2000);
      apb_read(RegEccLog, data);
      tb_check(!data[0], $sformatf("ECC_LOG %08h before the flush, wide %0d double %0d", data, wide, double));
      run_flush($sformatf("flush over an injected error, wide %0d double %0d", wide, double));
      apb_read(RegEccLog, data);
      tb_check(data[0] && data[1] == double && data[2] == wide,
               $sformatf("ECC_LOG %08h after the flush, wide %0d double %0d", data, wide, double));
      push_store_full(1 % NumAgents, fresh(), {$urandom, $urandom});
      settle();
      check_invariants($sformatf("after a flush over an injected error, wide %0d double %0d", wide, double));
      restart();
    end
  endtask

  // A coarse Pointer entry (five holders) met by each kind of far atomic, an
  // I/O read and both kinds of I/O write, an S entry of one sharer met by a
  // full-line I/O write, and a set of coarse entries that must give up one of
  // them as a clean victim
  task automatic make_coarse(line_t line);
    for (int agent = 0; agent < 5; agent++) load(agent, line);
  endtask

  task automatic coarse_atomic(line_t line, req_op_e op, bit signed_compare);
    longint snoops_before;
    longint applied = ref_model::atomics_applied;
    logic [63:0] old_value;
    make_coarse(line);
    old_value = dhn_ref_pkg::atomic_old_value(shadow_line(line), 6'd16, 1'b1);
    snoops_before = snp_flits_out;
    push_atomic(5, line, 16, op, {$urandom, $urandom}, old_value, 1'b1, signed_compare);
    settle();
    tb_check(ref_model::atomics_applied == applied + 1, $sformatf("%s on a coarse entry did not take effect once",
                                                                  op.name()));
    tb_check(snp_flits_out - snoops_before >= 5, $sformatf("%s on a coarse entry sent %0d snoops", op.name(),
                                                           snp_flits_out - snoops_before));
  endtask

  task automatic test_coarse_ops();
    int set = $urandom_range(CFG.NumSets - 1, 0);
    line_t line = fresh(set);
    line_t lines[$];
    logic [7:0] data[$];
    resp_err_e resp;
    longint snoops_before;
    longint count_before;
    longint bi_before;
    int unsigned valid_ways = 0;
    line_data_t expected;

    if (!CFG.PointerDir) begin
      tb_error("the coarse test needs the Pointer build");
      return;
    end
    coarse_atomic(line, ReqAtomicAdd, 1'b0);
    coarse_atomic(line, ReqAtomicSwap, 1'b0);
    coarse_atomic(line, ReqAtomicCompare, 1'b0);
    coarse_atomic(line, ReqAtomicMin, 1'b0);
    coarse_atomic(line, ReqAtomicMax, 1'b1);

    make_coarse(line);
    expected = memory_line(line);
    io_wait(io_read_submit(0, line), resp, data);
    tb_check(resp == RespOkay, $sformatf("I/O read of a coarse line answered %0d", resp));
    foreach (data[i]) begin
      tb_check(data[i] == expected[i*8+:8], $sformatf("I/O read of a coarse line, byte %0d is %02h, memory %02h", i,
                                                      data[i], expected[i*8+:8]));
    end

    snoops_before = snp_flits_out;
    io_wait(io_write_submit(1, line, 0, LineBytes), resp, data);
    tb_check(resp == RespOkay, $sformatf("full-line I/O write of a coarse line answered %0d", resp));
    tb_check(snp_flits_out - snoops_before >= 5,
             $sformatf("a full-line I/O write on a coarse entry sent %0d snoops", snp_flits_out - snoops_before));

    make_coarse(line);
    snoops_before = snp_flits_out;
    io_wait(io_write_submit(0, line, 8, 24), resp, data);
    tb_check(resp == RespOkay, $sformatf("partial I/O write of a coarse line answered %0d", resp));
    tb_check(snp_flits_out - snoops_before >= 5,
             $sformatf("a partial I/O write on a coarse entry sent %0d snoops", snp_flits_out - snoops_before));

    // The owner's Evict turns the O entry into S with the other agent alone
    count_before = row_count("I/O full write S");
    load(0, line);
    load(1, line);
    push_evict(0, line);
    settle();
    io_wait(io_write_submit(1, line, 0, LineBytes), resp, data);
    tb_check(resp == RespOkay, $sformatf("full-line I/O write of a one-sharer line answered %0d", resp));
    expect_row("I/O full write S", count_before);

    // Every way of the set coarse, then one more line. The lines are placed
    // through the set hash, so we check that they really share the set.
    repeat (CFG.NumWays) begin
      lines.push_back(fresh(set));
      make_coarse(lines[$]);
    end
    foreach (lines[index]) valid_ways += u_invariants.narrow_valid(set, index);
    tb_check(valid_ways == CFG.NumWays && plain_sets(lines) > 1,
             $sformatf("%0d of %0d ways of set %0d valid, lines from %0d unhashed sets", valid_ways, CFG.NumWays, set,
                       plain_sets(lines)));
    snoops_before = snp_flits_out;
    bi_before = ref_model::bi_checked;
    load(6, fresh(set));
    ref_model::close_finished_bi();
    tb_check(ref_model::bi_checked > bi_before, $sformatf("a full set %0d of coarse entries gave up no victim", set));
    tb_check(snp_flits_out - snoops_before >= 5,
             $sformatf("a full set of coarse entries gave up a victim with %0d snoops", snp_flits_out - snoops_before));
    u_invariants.check("after the coarse flows");
  endtask

  task automatic run_cover(input string name, output bit known);
    known = 1'b1;
    // One fork per test, as in run()
    case (name)
      "io_odd_bursts": fork test_io_odd_bursts(); join
      "ecc_walks": fork test_ecc_walks(); join
      "coarse_ops": fork test_coarse_ops(); join
      default: known = 1'b0;
    endcase
  endtask
