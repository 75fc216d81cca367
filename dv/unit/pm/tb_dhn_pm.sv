// Power and maintenance unit test, expected values from the interface specification
module tb_dhn_pm #(
    parameter bit Pointer = 1'b0
);
  import dhn_pkg::*;

  localparam dhn_cfg_t CFG = Pointer ? DhnPtrCfg : DhnFullCfg;

  // Figures of the shipped builds as the specification states them
  localparam int unsigned Ways = 16;
  localparam int unsigned Rows = 1024;
  localparam int unsigned NarrowWordBits = 120;
  localparam int unsigned WideWordBits = Pointer ? 77 : 62;
  localparam int unsigned BaselinePerRequest = Pointer ? 1232 : 992;
  localparam logic [31:0] IdReset = 32'h44484E01;
  localparam logic [31:0] Build0Value = Pointer ? 32'h01401040 : 32'h00401010;
  localparam logic [31:0] Build1Value = 32'h40401000;
  localparam int unsigned FirstCreditMin = Rows + 1;
  localparam int unsigned FirstCreditMax = Rows + 32;
  localparam int unsigned NumCounters = 38;
  localparam int unsigned Classes = 9;
  localparam logic [2:0] SliceId = 3'd5;

  // Register offsets
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrBuild0 = 12'h004;
  localparam logic [11:0] AddrBuild1 = 12'h008;
  localparam logic [11:0] AddrCtrl = 12'h010;
  localparam logic [11:0] AddrStatus = 12'h014;
  localparam logic [11:0] AddrWayEnable = 12'h020;
  localparam logic [11:0] AddrWayStatus = 12'h024;
  localparam logic [11:0] AddrWayPower = 12'h028;
  localparam logic [11:0] AddrLowWm = 12'h030;
  localparam logic [11:0] AddrHighWm = 12'h034;
  localparam logic [11:0] AddrMinWays = 12'h038;
  localparam logic [11:0] AddrOccupancy = 12'h03C;
  localparam logic [11:0] AddrClockGate = 12'h040;
  localparam logic [11:0] AddrIrqStatus = 12'h050;
  localparam logic [11:0] AddrIrqEnable = 12'h054;
  localparam logic [11:0] AddrEccLog = 12'h060;
  localparam logic [11:0] AddrEccCorr = 12'h064;
  localparam logic [11:0] AddrEccUncorr = 12'h068;
  localparam logic [11:0] AddrEccInject = 12'h06C;
  localparam logic [11:0] AddrMemErrLog = 12'h070;
  localparam logic [11:0] AddrMemErrLo = 12'h074;
  localparam logic [11:0] AddrMemErrHi = 12'h078;
  localparam logic [11:0] AddrCounterCtrl = 12'h080;

  // Counter numbers
  localparam int unsigned CntCycles = 0;
  localparam int unsigned CntReq = 1;
  localparam int unsigned CntNoArray = 10;
  localparam int unsigned CntNoWide = 19;
  localparam int unsigned CntNarrowBits = 28;
  localparam int unsigned CntWideBits = 29;
  localparam int unsigned CntBaselineBits = 30;
  localparam int unsigned CntSnoops = 31;
  localparam int unsigned CntRetryAcks = 32;
  localparam int unsigned CntCreditGrants = 33;
  localparam int unsigned CntBiEntries = 34;
  localparam int unsigned CntDatFlitsOut = 35;
  localparam int unsigned CntMemReads = 36;
  localparam int unsigned CntMemWrites = 37;

  function automatic logic [11:0] counter_lo(int unsigned n);
    return 12'(32'h100 + 8 * n);
  endfunction

  //--------------------------------------------------------------------------
  // Checks

  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  function automatic void check_eq(logic [63:0] got, logic [63:0] expected, string what);
    check(got === expected, $sformatf("%s: got %0h, expected %0h", what, got, expected));
  endfunction

  //--------------------------------------------------------------------------
  // Clock, reset and cycle count as the specification numbers them

  logic clk = 1'b0;
  logic rst_raw_n = 1'b0;
  logic rst_sync_n;
  int unsigned cycle;

  always #1 clk = ~clk;

  always_ff @(posedge clk) begin
    cycle <= rst_raw_n ? cycle + 1 : 0;
  end

  dhn_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_raw_n),
      .rst_no(rst_sync_n)
  );

  //--------------------------------------------------------------------------
  // Device under test

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;
  logic walk_valid;
  walk_req_t walk;
  logic walk_ready;
  logic init_done;
  logic [Ways-1:0] way_enable;
  logic [Ways-1:0] way_draining;
  logic [Ways-1:0] way_power_off;
  logic [Ways-1:0] way_power_good;
  logic skip_disable;
  logic inject_valid;
  logic inject_wide;
  logic inject_double;
  logic inject_done;
  ecc_event_t ecc_event;
  pipe_event_t pipe_event;
  logic entry_alloc;
  logic entry_free;
  logic [2:0] accept_valid;
  req_class_e accept_class[3];
  logic [Classes-1:0] no_pipe;
  logic snoop_sent;
  logic retry_ack;
  logic credit_grant;
  logic bi_alloc;
  logic dat_out;
  logic mem_read;
  logic mem_write;
  logic [1:0] mem_err_valid;
  logic [1:0] mem_err_write;
  resp_err_e mem_err_resp[2];
  logic [LineW-1:0] mem_err_line[2];
  logic [2:0] cg_work;
  logic [2:0] cg_enable;

  dhn_pm #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_sync_n),
      .test_en_i       (1'b0),
      .slice_id_i      (SliceId),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .irq_o           (irq),
      .walk_valid_o    (walk_valid),
      .walk_o          (walk),
      .walk_ready_i    (walk_ready),
      .init_done_o     (init_done),
      .way_enable_o    (way_enable),
      .way_draining_o  (way_draining),
      .way_power_off_o (way_power_off),
      .way_power_good_i(way_power_good),
      .skip_disable_o  (skip_disable),
      .inject_valid_o  (inject_valid),
      .inject_wide_o   (inject_wide),
      .inject_double_o (inject_double),
      .inject_done_i   (inject_done),
      .ecc_event_i     (ecc_event),
      .pipe_event_i    (pipe_event),
      .entry_alloc_i   (entry_alloc),
      .entry_free_i    (entry_free),
      .accept_valid_i  (accept_valid),
      .accept_class_i  (accept_class),
      .no_pipe_i       (no_pipe),
      .snoop_sent_i    (snoop_sent),
      .retry_ack_i     (retry_ack),
      .credit_grant_i  (credit_grant),
      .bi_alloc_i      (bi_alloc),
      .dat_out_i       (dat_out),
      .mem_read_i      (mem_read),
      .mem_write_i     (mem_write),
      .mem_err_valid_i (mem_err_valid),
      .mem_err_write_i (mem_err_write),
      .mem_err_resp_i  (mem_err_resp),
      .mem_err_line_i  (mem_err_line),
      .cg_work_i       (cg_work),
      .cg_enable_o     (cg_enable)
  );

  // REQ link receiver as the top connects it, to see the first credit pulse
  logic req_credit;
  logic req_pop_valid;
  logic req_pop_data;
  logic unused_req_pop;

  assign unused_req_pop = req_pop_valid ^ req_pop_data;

  dhn_link_rx #(
      .T    (logic),
      .Depth(CFG.ReqLinkDepth)
  ) u_req_rx (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
      .enable_i    (init_done),
      .link_valid_i(1'b0),
      .link_flit_i (1'b0),
      .link_crd_o  (req_credit),
      .pop_valid_o (req_pop_valid),
      .pop_ready_i (1'b0),
      .pop_data_o  (req_pop_data)
  );

  //--------------------------------------------------------------------------
  // Pipeline stub and monitors. Everything is sampled and driven at the
  // falling edge, so a value seen there is the one of the current cycle.

  int unsigned ready_percent = 100;
  walk_req_t walk_log[$];
  int unsigned walk_cycles[$];
  int unsigned first_credit_cycle;
  int unsigned init_done_cycle;
  int unsigned way_init_rows_enabled;
  bit power_follows = 1'b0;
  int unsigned power_delay = 20;
  int unsigned on_cycles[Ways];

  always @(negedge clk) begin
    walk_ready <= ($urandom_range(99) < ready_percent);
  end

  // The handshake of the cycle is decided by the ready driven at the last
  // falling edge and the valid of this cycle
  always @(posedge clk) begin
    if (rst_sync_n && walk_valid && walk_ready) begin
      walk_log.push_back(walk);
      walk_cycles.push_back(cycle);
      if ((way_enable & walk.ways[Ways-1:0]) != '0 && walk.kind == WalkWayInit) begin
        way_init_rows_enabled++;
      end
    end
    if (rst_raw_n && req_credit && first_credit_cycle == 0) first_credit_cycle = cycle;
    if (rst_raw_n && init_done && init_done_cycle == 0) init_done_cycle = cycle;
  end

  // Power switches: power-good drops with power-off and returns a while
  // after power-off is released
  always @(negedge clk) begin
    for (int w = 0; w < Ways; w++) begin
      if (way_power_off[w]) begin
        on_cycles[w] = 0;
        if (power_follows) way_power_good[w] <= 1'b0;
      end else begin
        if (on_cycles[w] < 1000) on_cycles[w]++;
        if (power_follows && on_cycles[w] == power_delay) way_power_good[w] <= 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // APB requester

  int unsigned last_setup_cycle;
  int unsigned last_access_cycle;
  int unsigned last_wait_states;

  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, output logic slverr);
    int unsigned waited;
    apb_req.addr = addr;
    apb_req.write = write;
    apb_req.wdata = wdata;
    apb_req.strb = 4'hF;
    apb_req.prot = '0;
    apb_req.sel = 1'b1;
    apb_req.enable = 1'b0;
    last_setup_cycle = cycle;
    @(negedge clk);
    apb_req.enable = 1'b1;
    waited = 0;
    while (!apb_rsp.ready) begin
      @(negedge clk);
      waited++;
      if (waited > 20) begin
        check(1'b0, $sformatf("APB access to %03h got no PREADY", addr));
        break;
      end
    end
    last_access_cycle = cycle;
    last_wait_states = waited;
    rdata = apb_rsp.rdata;
    slverr = apb_rsp.slverr;
    @(negedge clk);
    apb_req.sel = 1'b0;
    apb_req.enable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic slverr;
    apb_transfer(1'b1, addr, wdata, rdata, slverr);
    check(!slverr, $sformatf("write %03h got PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata);
    logic slverr;
    apb_transfer(1'b0, addr, '0, rdata, slverr);
    check(!slverr, $sformatf("read %03h got PSLVERR", addr));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input string name, input logic [31:0] mask = '1);
    logic [31:0] rdata;
    apb_read(addr, rdata);
    check((rdata & mask) === (expected & mask), $sformatf(
          "%s (%03h): got %08h, expected %08h under %08h", name, addr, rdata, expected, mask));
  endtask

  task automatic read_counter(input int unsigned n, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    apb_read(counter_lo(n), low);
    apb_read(counter_lo(n) + 12'h4, high);
    value = {high, low};
  endtask

  task automatic cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  //--------------------------------------------------------------------------
  // Event drivers and the counter model

  longint unsigned expected_count[NumCounters];
  bit events_on = 1'b0;
  bit saturate_accepts = 1'b0;
  longint unsigned accept_total;

  function automatic void idle_events();
    accept_valid = '0;
    for (int p = 0; p < 3; p++) accept_class[p] = ClassReadShared;
    no_pipe = '0;
    pipe_event = '0;
    snoop_sent = 1'b0;
    retry_ack = 1'b0;
    credit_grant = 1'b0;
    bi_alloc = 1'b0;
    dat_out = 1'b0;
    mem_read = 1'b0;
    mem_write = 1'b0;
  endfunction

  function automatic void model_events();
    int unsigned accepts = 0;
    for (int p = 0; p < 3; p++) begin
      if (accept_valid[p]) begin
        expected_count[CntReq+int'(accept_class[p])]++;
        accepts++;
      end
    end
    accept_total += 64'(accepts);
    expected_count[CntBaselineBits] += longint'(accepts) * BaselinePerRequest;
    for (int c = 0; c < Classes; c++) begin
      if (no_pipe[c]) begin
        expected_count[CntNoArray+c]++;
        expected_count[CntNoWide+c]++;
      end
    end
    if (pipe_event.valid) begin
      if (pipe_event.first_pass && pipe_event.wide_ways_read == 0) begin
        expected_count[CntNoWide+int'(pipe_event.req_class)]++;
        if (!pipe_event.narrow_read) expected_count[CntNoArray+int'(pipe_event.req_class)]++;
      end
      if (pipe_event.narrow_read) expected_count[CntNarrowBits] += 64'(NarrowWordBits);
      expected_count[CntWideBits] += longint'(pipe_event.wide_ways_read) * WideWordBits;
    end
    expected_count[CntSnoops] += longint'(snoop_sent);
    expected_count[CntRetryAcks] += longint'(retry_ack);
    expected_count[CntCreditGrants] += longint'(credit_grant);
    expected_count[CntBiEntries] += longint'(bi_alloc);
    expected_count[CntDatFlitsOut] += longint'(dat_out);
    expected_count[CntMemReads] += longint'(mem_read);
    expected_count[CntMemWrites] += longint'(mem_write);
  endfunction

  always @(negedge clk) begin
    if (saturate_accepts) begin
      idle_events();
      accept_valid = 3'b111;
      model_events();
    end else if (events_on) begin
      idle_events();
      for (int p = 0; p < 3; p++) begin
        accept_valid[p] = $urandom_range(2) == 0;
        accept_class[p] = req_class_e'($urandom_range(Classes - 1));
      end
      for (int c = 0; c < Classes; c++) no_pipe[c] = $urandom_range(7) == 0;
      pipe_event.valid = 1'($urandom_range(1));
      pipe_event.req_class = req_class_e'($urandom_range(Classes - 1));
      pipe_event.first_pass = $urandom_range(3) != 0;
      pipe_event.narrow_read = $urandom_range(3) != 0;
      pipe_event.wide_ways_read = ($urandom_range(2) == 0) ? '0 : 5'($urandom_range(Ways));
      snoop_sent = 1'($urandom_range(1));
      retry_ack = 1'($urandom_range(1));
      credit_grant = 1'($urandom_range(1));
      bi_alloc = 1'($urandom_range(1));
      dat_out = 1'($urandom_range(1));
      mem_read = 1'($urandom_range(1));
      mem_write = 1'($urandom_range(1));
      model_events();
    end else begin
      idle_events();
    end
  end

  task automatic clear_model();
    for (int n = 0; n < NumCounters; n++) expected_count[n] = 0;
    accept_total = 0;
  endtask

  // Freeze, compare every counter but CYCLES with the model, release
  task automatic compare_counters(input string when);
    logic [63:0] value;
    apb_write(AddrCounterCtrl, 32'h1);
    for (int n = 1; n < NumCounters; n++) begin
      read_counter(n, value);
      check_eq(64'(value), 64'(expected_count[n]), $sformatf("%s, counter %0d", when, n));
    end
    apb_write(AddrCounterCtrl, 32'h0);
  endtask

  //--------------------------------------------------------------------------
  // Sequences

  task automatic reset_slice(input logic [Ways-1:0] power_good_at_reset);
    @(negedge clk);
    rst_raw_n = 1'b0;
    apb_req   = '0;
    walk_log.delete();
    walk_cycles.delete();
    first_credit_cycle = 0;
    init_done_cycle = 0;
    way_power_good = power_good_at_reset;
    cycles(5);
    // Outputs at their reset values while reset is held
    check(apb_rsp === '0 && irq === 1'b0 && way_power_off === '0 && walk_valid === 1'b0,
          "outputs at reset values during reset");
    rst_raw_n = 1'b1;
  endtask

  // Reset release, an access with its setup phase in cycle 1, and PREADY low
  // in cycles 1 and 2
  task automatic test_reset_access();
    logic [31:0] rdata;
    logic slverr;
    reset_slice('1);
    @(negedge clk);
    check_eq(64'(cycle), 64'(1), "first falling edge after release is in cycle 1");
    check(apb_rsp.ready === 1'b0, "PREADY low in cycle 1");
    check(apb_rsp.rdata === '0 && apb_rsp.slverr === 1'b0, "rdata and slverr 0 in cycle 1");
    fork
      apb_transfer(1'b0, AddrId, '0, rdata, slverr);
      begin
        @(negedge clk);
        check(apb_rsp.ready === 1'b0, "PREADY low in cycle 2");
      end
    join
    check_eq(64'(last_setup_cycle), 64'(1), "setup phase in cycle 1");
    check_eq(64'(last_access_cycle), 64'(3), "access completes in cycle 3");
    check_eq(64'(last_wait_states), 64'(1), "one wait state");
    check_eq(64'(rdata), 64'(IdReset), "ID read in the first cycles");
    check(!slverr, "ID read without PSLVERR");
  endtask

  // Every register at its reset value, read while the init walk runs
  task automatic test_reset_values();
    read_expect(AddrId, IdReset, "ID");
    read_expect(AddrBuild0, Build0Value, "BUILD0");
    read_expect(AddrBuild1, Build1Value, "BUILD1");
    read_expect(AddrCtrl, 32'h0, "CTRL");
    read_expect(AddrStatus, 32'h0, "STATUS during init");
    read_expect(AddrWayEnable, 32'h0000FFFF, "WAY_ENABLE");
    read_expect(AddrWayStatus, 32'h0, "WAY_STATUS during init");
    read_expect(AddrWayPower, 32'hFFFF0000, "WAY_POWER with power good");
    read_expect(AddrLowWm, 32'h0, "LOW_WM");
    read_expect(AddrHighWm, 32'h0000FFFF, "HIGH_WM");
    read_expect(AddrMinWays, 32'h1, "MIN_WAYS");
    read_expect(AddrOccupancy, 32'h0, "OCCUPANCY");
    read_expect(AddrClockGate, 32'hF, "CLOCK_GATE");
    read_expect(AddrIrqStatus, 32'h0, "IRQ_STATUS");
    read_expect(AddrIrqEnable, 32'h0, "IRQ_ENABLE");
    read_expect(AddrEccLog, 32'h0, "ECC_LOG");
    read_expect(AddrEccCorr, 32'h0, "ECC_CORR_COUNT");
    read_expect(AddrEccUncorr, 32'h0, "ECC_UNCORR_COUNT");
    read_expect(AddrEccInject, 32'h0, "ECC_INJECT");
    read_expect(AddrMemErrLog, 32'h0, "MEM_ERR_LOG");
    read_expect(AddrMemErrLo, 32'h0, "MEM_ERR_ADDR_LO");
    read_expect(AddrMemErrHi, 32'h0, "MEM_ERR_ADDR_HI");
    read_expect(AddrCounterCtrl, 32'h0, "COUNTER_CTRL");
    for (int n = 1; n < NumCounters; n++) begin
      read_expect(counter_lo(n), 32'h0, $sformatf("counter %0d low", n));
      read_expect(counter_lo(n) + 12'h4, 32'h0, $sformatf("counter %0d high", n));
    end
    check(irq === 1'b0 && skip_disable === 1'b0, "irq and skip_disable low after reset");
    check(init_done === 1'b0, "init not done while the register reads run");
  endtask

  // Rows of the init walk, first REQ credit and STATUS.INIT_DONE
  task automatic check_init_walk(input int unsigned start_after);
    int unsigned last_row_cycle;
    check_eq(64'(walk_log.size()), 64'(Rows), "init walk row count");
    for (int r = 0; r < walk_log.size(); r++) begin
      if (walk_log[r].kind != WalkInit || 32'(walk_log[r].row) != r
          || walk_log[r].ways[Ways-1:0] != '1) begin
        check(1'b0, $sformatf(
              "init row %0d: kind %0d row %0d ways %h",
              r,
              walk_log[r].kind,
              walk_log[r].row,
              walk_log[r].ways
              ));
        break;
      end
    end
    check(walk_cycles.size() > 0 && walk_cycles[0] > start_after, $sformatf(
          "init walk starts after cycle %0d", start_after));
    last_row_cycle = walk_cycles.size() > 0 ? walk_cycles[$] : 0;
    check(init_done_cycle > last_row_cycle, $sformatf(
          "init_done (cycle %0d) after the last row (cycle %0d)", init_done_cycle, last_row_cycle));
  endtask

  task automatic test_init_walk();
    logic [31:0] rdata;
    int unsigned setup;
    int unsigned access;
    bit consistent = 1'b1;
    int unsigned polls = 0;
    test_reset_values();
    // Poll STATUS through the end of the walk
    while (cycle < FirstCreditMax + 40) begin
      apb_read(AddrStatus, rdata);
      setup  = last_setup_cycle;
      access = last_access_cycle;
      polls++;
      if (first_credit_cycle != 0 && setup >= first_credit_cycle && rdata[0] !== 1'b1) begin
        consistent = 1'b0;
      end
      if ((first_credit_cycle == 0 || access < first_credit_cycle) && rdata[0] !== 1'b0) begin
        consistent = 1'b0;
      end
    end
    check(consistent, "STATUS.INIT_DONE set in the cycle of the first REQ credit");
    check(polls > 300, "STATUS polled through the walk");
    check(first_credit_cycle >= FirstCreditMin && first_credit_cycle <= FirstCreditMax, $sformatf(
          "first REQ credit in cycle %0d, allowed %0d to %0d",
          first_credit_cycle,
          FirstCreditMin,
          FirstCreditMax
          ));
    check_init_walk(0);
    check(!walk_valid, "no walk after init");
    read_expect(AddrStatus, 32'h1, "STATUS after init");
    read_expect(AddrWayStatus, 32'h0000FFFF, "WAY_STATUS after init");
    check_eq(64'(way_enable), 64'(16'hFFFF), "way_enable_o after init");
  endtask

  // RW fields, reserved bits, read-only registers and byte offsets
  task automatic test_read_write();
    logic [31:0] old_value;
    logic [31:0] rdata;
    logic slverr;
    logic [11:0] ro_regs[] = '{
        AddrId,
        AddrBuild0,
        AddrBuild1,
        AddrStatus,
        AddrWayStatus,
        AddrWayPower,
        AddrOccupancy,
        AddrMemErrLo,
        AddrMemErrHi,
        counter_lo(5),
        counter_lo(5) + 12'h4
    };

    apb_write(AddrCtrl, 32'hFFFF_FFFF);
    read_expect(AddrCtrl, 32'h6, "CTRL all ones (FLUSH reads 0)");
    check(skip_disable === 1'b1, "skip_disable_o follows CTRL");
    apb_write(AddrWayEnable, 32'h0000_00FF);
    read_expect(AddrWayEnable, 32'h0000FFFF, "WAY_ENABLE write ignored in automatic mode");
    apb_write(AddrCtrl, 32'h0);
    read_expect(AddrCtrl, 32'h0, "CTRL zero");
    check(skip_disable === 1'b0, "skip_disable_o low");

    apb_write(AddrLowWm, 32'hFFFF_FFFF);
    read_expect(AddrLowWm, 32'h0000FFFF, "LOW_WM all ones");
    apb_write(AddrLowWm, 32'h0000_1234);
    read_expect(AddrLowWm, 32'h00001234, "LOW_WM");
    apb_write(AddrHighWm, 32'hFFFF_0000);
    read_expect(AddrHighWm, 32'h0, "HIGH_WM upper bits reserved");
    apb_write(AddrHighWm, 32'h0000_FFFF);
    read_expect(AddrHighWm, 32'h0000FFFF, "HIGH_WM");
    apb_write(AddrMinWays, 32'hFFFF_FFFF);
    read_expect(AddrMinWays, 32'h1F, "MIN_WAYS all ones");
    apb_write(AddrMinWays, 32'h0);
    read_expect(AddrMinWays, 32'h0, "MIN_WAYS zero");
    apb_write(AddrMinWays, 32'h1);
    apb_write(AddrClockGate, 32'hFFFF_FFF0);
    read_expect(AddrClockGate, 32'h0, "CLOCK_GATE zero");
    apb_write(AddrClockGate, 32'hFFFF_FFFF);
    read_expect(AddrClockGate, 32'hF, "CLOCK_GATE all ones");
    apb_write(AddrIrqEnable, 32'hFFFF_FFFF);
    read_expect(AddrIrqEnable, 32'h7, "IRQ_ENABLE all ones");
    apb_write(AddrIrqEnable, 32'h0);
    read_expect(AddrIrqEnable, 32'h0, "IRQ_ENABLE zero");
    apb_write(AddrCounterCtrl, 32'hFFFF_FFFD);
    read_expect(AddrCounterCtrl, 32'h1, "COUNTER_CTRL FREEZE");
    apb_write(AddrCounterCtrl, 32'h2);
    read_expect(AddrCounterCtrl, 32'h0, "COUNTER_CTRL CLEAR reads 0");
    apb_write(AddrWayEnable, 32'h0);
    read_expect(AddrWayEnable, 32'h0000FFFF, "WAY_ENABLE of no way ignored");
    apb_write(AddrWayEnable, 32'hFFFF_FFFF);
    read_expect(AddrWayEnable, 32'h0000FFFF, "WAY_ENABLE reserved bits");

    foreach (ro_regs[i]) begin
      apb_read(ro_regs[i], old_value);
      apb_transfer(1'b1, ro_regs[i], 32'hA5A5_5A5A, rdata, slverr);
      check(!slverr, $sformatf("write to read-only %03h without PSLVERR", ro_regs[i]));
      // A counter may move and POWER_GOOD follows its input
      if (ro_regs[i] >= 12'h100 || ro_regs[i] == AddrWayPower) continue;
      read_expect(ro_regs[i], old_value, "read-only register unchanged");
    end

    // Address bits 1:0 are ignored
    read_expect(AddrId | 12'h1, IdReset, "ID at byte offset 1");
    read_expect(AddrId | 12'h3, IdReset, "ID at byte offset 3");
    apb_write(AddrLowWm | 12'h2, 32'h0000_0042);
    read_expect(AddrLowWm, 32'h42, "LOW_WM through byte offset 2");
    apb_write(AddrLowWm, 32'h0);
  endtask

  function automatic bit mapped(logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word inside {AddrId, AddrBuild0, AddrBuild1, AddrCtrl, AddrStatus, AddrWayEnable,
                     AddrWayStatus, AddrWayPower, AddrLowWm, AddrHighWm, AddrMinWays,
                     AddrOccupancy, AddrClockGate, AddrIrqStatus, AddrIrqEnable, AddrEccLog,
                     AddrEccCorr, AddrEccUncorr, AddrEccInject, AddrMemErrLog, AddrMemErrLo,
                     AddrMemErrHi, AddrCounterCtrl}) begin
      return 1'b1;
    end
    return word >= 12'h100 && word <= 12'h22C;
  endfunction

  task automatic test_unmapped();
    logic [11:0] fixed[] = '{
        12'h00C,
        12'h018,
        12'h01C,
        12'h02C,
        12'h044,
        12'h048,
        12'h04C,
        12'h058,
        12'h05C,
        12'h07C,
        12'h084,
        12'h0FC,
        12'h230,
        12'h234,
        12'h800,
        12'hFFC
    };
    logic [31:0] rdata;
    logic slverr;
    int unsigned tried = 0;
    foreach (fixed[i]) begin
      check(!mapped(fixed[i]), "unmapped list");
      apb_transfer(1'b0, fixed[i], '0, rdata, slverr);
      check(slverr === 1'b1, $sformatf("read %03h gets PSLVERR", fixed[i]));
      check(rdata === '0, $sformatf("read %03h returns 0", fixed[i]));
      apb_transfer(1'b1, fixed[i], '1, rdata, slverr);
      check(slverr === 1'b1, $sformatf("write %03h gets PSLVERR", fixed[i]));
    end
    while (tried < 60) begin
      logic [11:0] addr;
      addr = 12'($urandom);
      if (mapped(addr)) continue;
      tried++;
      apb_transfer(1'b0, addr, '0, rdata, slverr);
      check(slverr === 1'b1 && rdata === '0, $sformatf("random unmapped read %03h", addr));
      apb_transfer(1'b1, addr, '1, rdata, slverr);
      check(slverr === 1'b1, $sformatf("random unmapped write %03h", addr));
    end
    // Mapped accesses after errors are unaffected and nothing was written
    read_expect(AddrCtrl, 32'h0, "CTRL after unmapped writes");
    read_expect(AddrLowWm, 32'h0, "LOW_WM after unmapped writes");
    read_expect(AddrIrqEnable, 32'h0, "IRQ_ENABLE after unmapped writes");
    read_expect(AddrEccInject, 32'h0, "ECC_INJECT after unmapped writes");
    check(inject_valid === 1'b0, "no injection from unmapped writes");
  endtask

  task automatic pulse_ecc(input bit uncorrectable, input bit wide, input logic [15:0] set,
                           input logic [3:0] way);
    @(negedge clk);
    ecc_event = '0;
    ecc_event.valid = 1'b1;
    ecc_event.uncorrectable = uncorrectable;
    ecc_event.wide = wide;
    ecc_event.set = set;
    ecc_event.way = way;
    @(negedge clk);
    ecc_event = '0;
    cycles(3);
  endtask

  task automatic test_ecc_log();
    pulse_ecc(1'b0, 1'b1, 16'h0123, 4'd5);
    read_expect(AddrIrqStatus, 32'h1, "ECC_CORR cause");
    read_expect(AddrEccLog, 32'h01230055, "first correctable logged");
    read_expect(AddrEccCorr, 32'h1, "one correctable");
    check(irq === 1'b0, "irq low while disabled");

    pulse_ecc(1'b0, 1'b0, 16'h0007, 4'd3);
    read_expect(AddrEccLog, 32'h01230055, "second correctable not logged");
    read_expect(AddrEccCorr, 32'h2, "two correctable");

    pulse_ecc(1'b1, 1'b0, 16'h0009, 4'd3);
    read_expect(AddrEccLog, 32'h00090003, "uncorrectable narrow replaces correctable");
    read_expect(AddrEccUncorr, 32'h1, "one uncorrectable");
    read_expect(AddrIrqStatus, 32'h3, "both ECC causes");

    pulse_ecc(1'b1, 1'b1, 16'h0FFF, 4'd15);
    read_expect(AddrEccLog, 32'h00090003, "second uncorrectable not logged");
    read_expect(AddrEccUncorr, 32'h2, "two uncorrectable");
    pulse_ecc(1'b0, 1'b1, 16'h0001, 4'd1);
    read_expect(AddrEccLog, 32'h00090003, "correctable does not replace uncorrectable");

    // Interrupt enable and W1C
    apb_write(AddrIrqEnable, 32'h2);
    cycles(1);
    check(irq === 1'b1, "irq for an enabled uncorrectable cause");
    apb_write(AddrIrqStatus, 32'h2);
    cycles(1);
    check(irq === 1'b0, "irq low after W1C of the enabled cause");
    read_expect(AddrIrqStatus, 32'h1, "W1C clears only the written bit");
    apb_write(AddrIrqStatus, 32'h0);
    read_expect(AddrIrqStatus, 32'h1, "writing 0 leaves causes");
    apb_write(AddrIrqEnable, 32'h1);
    cycles(1);
    check(irq === 1'b1, "irq for an enabled correctable cause");
    apb_write(AddrIrqStatus, 32'h7);
    cycles(1);
    check(irq === 1'b0, "irq low after clearing every cause");
    read_expect(AddrIrqStatus, 32'h0, "causes cleared");

    // Log clear and count clear
    apb_write(AddrEccLog, 32'hFFFF_FFFE);
    read_expect(AddrEccLog, 32'h00090003, "writing 0 to VALID keeps the record");
    apb_write(AddrEccLog, 32'h1);
    read_expect(AddrEccLog, 32'h0, "VALID W1C clears the whole record");
    pulse_ecc(1'b0, 1'b0, 16'h0ABC, 4'd9);
    read_expect(AddrEccLog, 32'h0ABC0001, "narrow correctable logged with way 0");
    apb_write(AddrEccCorr, 32'h0);
    read_expect(AddrEccCorr, 32'h0, "any write clears ECC_CORR_COUNT");
    read_expect(AddrEccUncorr, 32'h2, "ECC_UNCORR_COUNT kept");
    apb_write(AddrEccUncorr, 32'h1234);
    read_expect(AddrEccUncorr, 32'h0, "any write clears ECC_UNCORR_COUNT");
    apb_write(AddrEccLog, 32'h1);
    apb_write(AddrIrqStatus, 32'h7);
    apb_write(AddrIrqEnable, 32'h0);
  endtask

  // A cause set in the cycle of its W1C write, or later, stays set
  task automatic test_w1c_race();
    logic [31:0] rdata;
    for (int offset = 0; offset < 4; offset++) begin
      apb_write(AddrIrqStatus, 32'h7);
      fork
        begin
          logic slverr;
          apb_transfer(1'b1, AddrIrqStatus, 32'h1, rdata, slverr);
        end
        begin
          // The access phase is the second falling edge of the transfer
          cycles(1 + offset);
          ecc_event = '0;
          ecc_event.valid = 1'b1;
          @(negedge clk);
          ecc_event = '0;
        end
      join
      cycles(4);
      apb_read(AddrIrqStatus, rdata);
      check(rdata[0] === 1'b1, $sformatf("cause %0d cycles after its W1C access stays", offset));
    end
    apb_write(AddrIrqStatus, 32'h7);
    apb_write(AddrEccLog, 32'h1);
    apb_write(AddrEccCorr, 32'h0);
  endtask

  task automatic test_injection();
    int unsigned pulses;
    bit wide_seen;
    bit double_seen;
    pulses = 0;
    fork
      apb_write(AddrEccInject, 32'h3);
      repeat (6) begin
        @(negedge clk);
        if (inject_valid) begin
          pulses++;
          wide_seen   = inject_wide;
          double_seen = inject_double;
        end
      end
    join
    check_eq(64'(pulses), 64'(1), "one injection request for ARM");
    check(wide_seen && !double_seen, "wide single-bit injection requested");
    read_expect(AddrEccInject, 32'h3, "ARM reads 1 until done");
    cycles(10);
    read_expect(AddrEccInject, 32'h3, "ARM still 1 without done");
    @(negedge clk);
    inject_done = 1'b1;
    @(negedge clk);
    inject_done = 1'b0;
    cycles(2);
    read_expect(AddrEccInject, 32'h2, "ARM clears after the injection");

    pulses = 0;
    fork
      apb_write(AddrEccInject, 32'h5);
      repeat (6) begin
        @(negedge clk);
        if (inject_valid) begin
          pulses++;
          wide_seen   = inject_wide;
          double_seen = inject_double;
        end
      end
    join
    check_eq(64'(pulses), 64'(1), "one injection request for the second ARM");
    check(!wide_seen && double_seen, "narrow double-bit injection requested");
    read_expect(AddrEccInject, 32'h5, "ECC_INJECT fields");
    @(negedge clk);
    inject_done = 1'b1;
    @(negedge clk);
    inject_done = 1'b0;
    cycles(2);
    read_expect(AddrEccInject, 32'h4, "ARM clears, DOUBLE kept");
    apb_write(AddrEccInject, 32'h0);
    read_expect(AddrEccInject, 32'h0, "ECC_INJECT cleared");
    cycles(4);
    check(inject_valid === 1'b0, "no injection without ARM");
  endtask

  task automatic pulse_mem_err(input int port, input bit write, input resp_err_e resp,
                               input logic [LineW-1:0] line);
    @(negedge clk);
    mem_err_valid = '0;
    mem_err_valid[port] = 1'b1;
    mem_err_write[port] = write;
    mem_err_resp[port] = resp;
    mem_err_line[port] = line;
    @(negedge clk);
    mem_err_valid = '0;
    cycles(3);
  endtask

  task automatic test_mem_err_log();
    logic [LineW-1:0] line = 39'h12_3456_789A;
    logic [47:0] pa;
    pa = {line, SliceId, 6'b0};
    pulse_mem_err(1, 1'b1, RespSlvErr, line);
    read_expect(AddrMemErrLog, 32'hB, "write SLVERR logged");
    read_expect(AddrMemErrLo, pa[31:0], "MEM_ERR_ADDR_LO");
    read_expect(AddrMemErrHi, {16'h0, pa[47:32]}, "MEM_ERR_ADDR_HI");
    read_expect(AddrIrqStatus, 32'h4, "WB_ERR cause");
    apb_write(AddrIrqEnable, 32'h4);
    cycles(1);
    check(irq === 1'b1, "irq for WB_ERR");
    apb_write(AddrIrqStatus, 32'h4);
    cycles(1);
    check(irq === 1'b0, "irq low after WB_ERR W1C");

    pulse_mem_err(0, 1'b0, RespDecErr, 39'h1);
    read_expect(AddrMemErrLog, 32'hB, "second error not logged");
    read_expect(AddrMemErrLo, pa[31:0], "address of the first error kept");
    read_expect(AddrIrqStatus, 32'h0, "read error sets no WB_ERR");

    apb_write(AddrMemErrLog, 32'h1);
    read_expect(AddrMemErrLog, 32'h0, "VALID W1C clears the log");
    read_expect(AddrMemErrLo, 32'h0, "and ADDR_LO");
    read_expect(AddrMemErrHi, 32'h0, "and ADDR_HI");

    pulse_mem_err(0, 1'b0, RespDecErr, 39'h7F_FFFF_FFFF);
    pa = {39'h7F_FFFF_FFFF, SliceId, 6'b0};
    read_expect(AddrMemErrLog, 32'hD, "read DECERR logged");
    read_expect(AddrMemErrLo, pa[31:0], "read error ADDR_LO");
    read_expect(AddrMemErrHi, {16'h0, pa[47:32]}, "read error ADDR_HI");
    apb_write(AddrMemErrLog, 32'h1);
    apb_write(AddrIrqEnable, 32'h0);
  endtask

  task automatic test_counters();
    logic [63:0] first;
    logic [63:0] second;
    int unsigned write_cycle;
    int unsigned freeze_cycle;

    // Clear, then random traffic against the model
    apb_write(AddrCounterCtrl, 32'h2);
    clear_model();
    cycles(1);
    events_on = 1'b1;
    cycles(3000);
    events_on = 1'b0;
    cycles(6);
    compare_counters("random events");

    // Freeze holds CYCLES, and it runs at one a cycle otherwise
    apb_write(AddrCounterCtrl, 32'h1);
    read_counter(CntCycles, first);
    cycles(50);
    read_counter(CntCycles, second);
    check_eq(64'(second), 64'(first), "CYCLES frozen");
    apb_write(AddrCounterCtrl, 32'h0);
    write_cycle = last_access_cycle;
    cycles(100);
    apb_write(AddrCounterCtrl, 32'h1);
    freeze_cycle = last_access_cycle;
    read_counter(CntCycles, second);
    check(
        second - first >= 64'(freeze_cycle - write_cycle - 1)
          && second - first <= 64'(freeze_cycle - write_cycle + 1),
        $sformatf("CYCLES advanced %0d over %0d cycles", second - first, freeze_cycle - write_cycle
        ));

    // Events while frozen are not counted
    events_on = 1'b1;
    cycles(200);
    events_on = 1'b0;
    clear_model();
    cycles(6);
    for (int n = 1; n < NumCounters; n++) expected_count[n] = 0;
    apb_write(AddrCounterCtrl, 32'h3);
    compare_counters("after clear");
    read_counter(CntCycles, first);
    check(first < 64'd16, $sformatf("CYCLES restarted by CLEAR (%0d)", first));

    // Freeze and clear, then more traffic
    events_on = 1'b1;
    cycles(1000);
    events_on = 1'b0;
    cycles(6);
    compare_counters("second run");
  endtask

  // The low word of BASELINE_BITS wraps, read high, low, high as software does
  task automatic test_carry();
    logic [63:0] value;
    logic [63:0] previous;
    logic [31:0] high_first;
    logic [31:0] low;
    logic [31:0] high_second;
    longint unsigned before_total;
    longint unsigned wrap_accepts;
    int unsigned good_reads = 0;
    int unsigned wraps_seen = 0;

    apb_write(AddrCounterCtrl, 32'h2);
    clear_model();
    wrap_accepts = 64'h1_0000_0000 / 64'(BaselinePerRequest);
    saturate_accepts = 1'b1;
    // Run to shortly before the wrap, then read across it
    cycles(int'((wrap_accepts / 3) - 3000));
    previous = '0;
    while (accept_total < wrap_accepts + 9000) begin
      before_total = accept_total;
      apb_read(counter_lo(CntBaselineBits) + 12'h4, high_first);
      apb_read(counter_lo(CntBaselineBits), low);
      apb_read(counter_lo(CntBaselineBits) + 12'h4, high_second);
      if (high_first != high_second) continue;
      value = {high_second, low};
      good_reads++;
      if (value[63:32] != previous[63:32]) wraps_seen++;
      if (value < previous || value > accept_total * BaselinePerRequest
          || value + 64'(12 * 3 * BaselinePerRequest) < before_total * BaselinePerRequest) begin
        check(1'b0, $sformatf(
              "BASELINE_BITS read %0h outside %0h to %0h",
              value,
              before_total * BaselinePerRequest,
              accept_total * BaselinePerRequest
              ));
        break;
      end
      previous = value;
    end
    saturate_accepts = 1'b0;
    check(good_reads > 400, $sformatf("%0d consistent reads across the wrap", good_reads));
    check_eq(64'(wraps_seen), 64'(1), "high word stepped once");
    cycles(6);
    compare_counters("after the low-word wrap");
    check(expected_count[CntBaselineBits] > 64'hFFFF_FFFF, "the run crossed the low word");
  endtask

  task automatic test_occupancy();
    int unsigned expected = 0;
    for (int i = 0; i < 2000; i++) begin
      @(negedge clk);
      entry_alloc = 1'($urandom_range(1));
      entry_free = expected > 0 && $urandom_range(2) == 0;
      expected = expected + int'(entry_alloc) - int'(entry_free);
    end
    @(negedge clk);
    entry_alloc = 1'b0;
    entry_free  = 1'b0;
    cycles(4);
    read_expect(AddrOccupancy, expected, "OCCUPANCY");
    for (int i = 0; i < int'(expected); i++) begin
      @(negedge clk);
      entry_free = 1'b1;
    end
    @(negedge clk);
    entry_free = 1'b0;
    cycles(4);
    read_expect(AddrOccupancy, 32'h0, "OCCUPANCY back to zero");
  endtask

  task automatic test_clock_gates();
    logic [2:0] work_before;
    bit follows = 1'b1;
    bit open = 1'b1;
    apb_write(AddrClockGate, 32'hF);
    for (int i = 0; i < 200; i++) begin
      @(negedge clk);
      if (i > 0 && cg_enable !== work_before) follows = 1'b0;
      cg_work = 3'($urandom);
      work_before = cg_work;
    end
    check(follows, "gate enables follow pending work one cycle later");
    apb_write(AddrClockGate, 32'h0);
    cycles(1);
    for (int i = 0; i < 100; i++) begin
      @(negedge clk);
      cg_work = 3'($urandom);
      if (cg_enable !== 3'b111) open = 1'b0;
    end
    check(open, "CLOCK_GATE 0 keeps every clock running");
    apb_write(AddrClockGate, 32'h5);
    for (int i = 0; i < 100; i++) begin
      @(negedge clk);
      if (i > 0 && (cg_enable !== (work_before | 3'b010))) follows = 1'b0;
      cg_work = 3'($urandom);
      work_before = cg_work;
    end
    check(follows, "per-gate CLOCK_GATE bits");
    cg_work = '0;
    apb_write(AddrClockGate, 32'hF);
  endtask

  task automatic wait_for(input logic [11:0] addr, input logic [31:0] mask,
                          input logic [31:0] expected, input int unsigned limit, input string what);
    logic [31:0] rdata;
    int unsigned start = cycle;
    do begin
      apb_read(addr, rdata);
    end while ((rdata & mask) != expected && cycle - start < limit);
    check((rdata & mask) == expected, $sformatf("%s within %0d cycles", what, limit));
  endtask

  // Manual way control: off and back on through a way init walk
  task automatic test_ways();
    int unsigned good_cycle;
    int unsigned rows_before;
    int unsigned first_row;
    bit ok = 1'b1;
    power_follows = 1'b1;
    ready_percent = 60;

    apb_write(AddrWayEnable, 32'hFFF7);
    read_expect(AddrWayEnable, 32'hFFF7, "WAY_ENABLE without way 3");
    wait_for(AddrWayPower, 32'h0000_0008, 32'h0000_0008, 200, "way 3 powered off");
    check(way_power_off === 16'h0008 && way_enable === 16'hFFF7 && way_draining === '0,
          "way 3 off, the others enabled");
    read_expect(AddrWayStatus, 32'h0000FFF7, "WAY_STATUS with way 3 off");
    read_expect(AddrStatus, 32'h1, "no drain busy once off");
    wait_for(AddrWayPower, 32'h0008_0000, 32'h0, 200, "way 3 power good low");

    rows_before = walk_log.size();
    way_init_rows_enabled = 0;
    apb_write(AddrWayEnable, 32'hFFFF);
    cycles(2);
    check(way_power_off === '0, "power-off cleared on enable");
    read_expect(AddrStatus, 32'h9, "WAY_INIT_BUSY while waiting for power");
    wait (way_power_good[3] === 1'b1);
    good_cycle = cycle;
    wait_for(AddrWayStatus, 32'h0000_0008, 32'h0000_0008, 4 * Rows, "way 3 enabled again");
    read_expect(AddrStatus, 32'h1, "WAY_INIT_BUSY clear");
    check_eq(64'(walk_log.size() - rows_before), 64'(Rows), "way init walk row count");
    first_row = rows_before < walk_cycles.size() ? walk_cycles[rows_before] : 0;
    check(first_row >= good_cycle + 2, $sformatf(
          "way init starts in cycle %0d, power good from %0d", first_row, good_cycle));
    for (int r = 0; r < Rows && rows_before + r < walk_log.size(); r++) begin
      if (walk_log[rows_before+r].kind != WalkWayInit || 32'(walk_log[rows_before+r].row) != r
          || walk_log[rows_before+r].ways != 16'h0008) begin
        ok = 1'b0;
      end
    end
    check(ok, "way init rows in order for way 3 only");
    check_eq(64'(way_init_rows_enabled), 64'(0), "way disabled throughout its init walk");
    check_eq(64'(way_enable), 64'(16'hFFFF), "every way enabled");

    // Two ways off, one of them back while the other stays off
    apb_write(AddrWayEnable, 32'h7FFE);
    wait_for(AddrWayPower, 32'h0000_8001, 32'h0000_8001, 200, "ways 0 and 15 powered off");
    check(way_enable === 16'h7FFE, "ways 0 and 15 disabled");
    rows_before = walk_log.size();
    apb_write(AddrWayEnable, 32'h7FFF);
    wait_for(AddrWayStatus, 32'h0000_FFFF, 32'h0000_7FFF, 4 * Rows, "way 0 enabled again");
    check_eq(64'(walk_log.size() - rows_before), 64'(Rows), "second way init row count");
    check(walk_log.size() > rows_before && walk_log[rows_before].ways == 16'h0001,
          "second walk covers way 0 only");
    check(way_power_off === 16'h8000, "way 15 still off");
    apb_write(AddrWayEnable, 32'hFFFF);
    wait_for(AddrWayStatus, 32'h0000_FFFF, 32'h0000_FFFF, 4 * Rows, "way 15 enabled again");
    check(!walk_valid, "walk engine idle");
    ready_percent = 100;
  endtask

  // Reset in the middle of the init walk, with one way not yet powered
  task automatic test_reset_mid_walk();
    int unsigned raised;
    power_follows = 1'b0;
    reset_slice('1);
    cycles(300);
    check(walk_log.size() > 100 && !init_done, "reset arrives in mid-walk");
    reset_slice(16'hFFDF);
    cycles(200);
    check_eq(64'(walk_log.size()), 64'(0), "no walk while way 5 lacks power good");
    read_expect(AddrStatus, 32'h0, "STATUS without power good");
    read_expect(AddrWayPower, 32'hFFDF0000, "POWER_GOOD without way 5");
    @(negedge clk);
    way_power_good[5] = 1'b1;
    raised = cycle;
    wait (init_done === 1'b1);
    cycles(4);
    check_init_walk(raised + 1);
    read_expect(AddrStatus, 32'h1, "STATUS after the late init");
    read_expect(AddrIrqStatus, 32'h0, "IRQ_STATUS reset again");
  endtask

  initial begin
    apb_req = '0;
    walk_ready = 1'b0;
    way_power_good = '1;
    inject_done = 1'b0;
    ecc_event = '0;
    entry_alloc = 1'b0;
    entry_free = 1'b0;
    mem_err_valid = '0;
    mem_err_write = '0;
    for (int p = 0; p < 2; p++) begin
      mem_err_resp[p] = RespOkay;
      mem_err_line[p] = '0;
    end
    cg_work = '0;
    idle_events();

    test_reset_access();
    test_init_walk();
    test_read_write();
    test_unmapped();
    test_ecc_log();
    test_w1c_race();
    test_injection();
    test_mem_err_log();
    test_occupancy();
    test_clock_gates();
    test_counters();
    test_ways();
    test_carry();
    test_reset_mid_walk();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dhn_pm unit test failed");
    $finish;
  end

  initial begin
    #40_000_000;
    $display("time-out");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "dhn_pm unit test timed out");
  end

endmodule
