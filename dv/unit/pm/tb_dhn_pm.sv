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
  localparam logic [31:0] IdReset = 32'h44484E00;
  localparam logic [31:0] Build0Value = Pointer ? 32'h01401040 : 32'h00401010;
  localparam logic [31:0] Build1Value = 32'h40401000;
  localparam int unsigned FirstCreditMin = Rows + 1;
  localparam int unsigned FirstCreditMax = Rows + 32;
  localparam int unsigned NumCounters = 45;
  localparam int unsigned Sets = 4096;
  localparam int unsigned BiSlots = 8;
  localparam int unsigned QueueSlots = 16;
  localparam int unsigned RevisitWaitReset = 64;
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
  localparam logic [11:0] AddrWayDamaged = 12'h02C;
  localparam logic [11:0] AddrLowWm = 12'h030;
  localparam logic [11:0] AddrHighWm = 12'h034;
  localparam logic [11:0] AddrMinWays = 12'h038;
  localparam logic [11:0] AddrOccupancy = 12'h03C;
  localparam logic [11:0] AddrClockGate = 12'h040;
  localparam logic [11:0] AddrRevisitWait = 12'h044;
  localparam logic [11:0] AddrVictimWm = 12'h048;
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
  localparam int unsigned CntWayDrains = 38;
  localparam int unsigned CntWayEnables = 39;
  localparam int unsigned CntGatedAlu = 40;
  localparam int unsigned CntGatedWalk = 43;
  localparam int unsigned CntGatedBi = 44;

  // STATUS and IRQ bits
  localparam logic [31:0] StatusInitDone = 32'h1;
  localparam logic [31:0] StatusFlushBusy = 32'h2;
  localparam logic [31:0] StatusDrainBusy = 32'h4;
  localparam logic [31:0] StatusWayInitBusy = 32'h8;
  localparam logic [31:0] StatusWalkDamaged = 32'h10;
  localparam logic [31:0] IrqFlushDone = 32'h8;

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
      .clk_i    (clk),
      .rst_ni   (rst_raw_n),
      .test_en_i(1'b0),
      .rst_no   (rst_sync_n)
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
  logic walk_done_valid;
  logic [11:0] walk_done_set;
  logic [Ways-1:0] walk_done_remaining;
  logic [Ways-1:0] walk_done_held;
  logic [Ways-1:0] walk_done_damaged;
  logic [QueueSlots-1:0] queue_slots;
  logic [BiSlots-1:0] bi_valid;
  logic bi_free;
  logic bi_wake;
  logic bi_clk;
  logic event_wake;
  logic gate_wake;
  logic model_wake;

  assign bi_wake = event_wake || gate_wake || model_wake;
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
      .walk_done_valid_i    (walk_done_valid),
      .walk_done_set_i      (walk_done_set),
      .walk_done_remaining_i(walk_done_remaining),
      .walk_done_held_i     (walk_done_held),
      .walk_done_damaged_i  (walk_done_damaged),
      .queue_slots_i        (queue_slots),
      .bi_valid_i           (bi_valid),
      .bi_free_i            (bi_free),
      .bi_wake_i            (bi_wake),
      .bi_clk_o             (bi_clk),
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
    walk_ready <= ($urandom_range(99) < ready_percent) && !set_locked(walk);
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

  // A victim taken by an allocation, raised for one cycle on request
  bit victim_request = 1'b0;
  int unsigned victim_cycle;

  // A BI allocation always follows a wake of the tracker's gate
  always @(negedge clk) begin
    logic woken;
    woken = event_wake;
    event_wake = 1'b0;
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
      bi_alloc = woken && 1'($urandom_range(1));
      event_wake = 1'($urandom_range(1));
      dat_out = 1'($urandom_range(1));
      mem_read = 1'($urandom_range(1));
      mem_write = 1'($urandom_range(1));
      model_events();
    end else begin
      idle_events();
    end
    if (victim_request) begin
      pipe_event.victim = 1'b1;
      victim_request = 1'b0;
      victim_cycle = cycle;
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
    for (int n = 1; n < CntGatedAlu; n++) begin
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
    read_expect(AddrWayDamaged, 32'h0, "WAY_DAMAGED");
    read_expect(AddrLowWm, 32'h0, "LOW_WM");
    read_expect(AddrHighWm, 32'h0000FFFF, "HIGH_WM");
    read_expect(AddrMinWays, 32'h1, "MIN_WAYS");
    read_expect(AddrOccupancy, 32'h0, "OCCUPANCY");
    read_expect(AddrClockGate, 32'hF, "CLOCK_GATE");
    read_expect(AddrRevisitWait, RevisitWaitReset, "REVISIT_WAIT");
    read_expect(AddrVictimWm, 32'h10, "VICTIM_WM");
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
    // Gated cycles count from reset, like CYCLES
    for (int n = 1; n < CntGatedAlu; n++) begin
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
    // A read takes four cycles, setup, two access cycles and one idle
    check(polls >= Rows / 4, "STATUS polled through the walk");
    check(first_credit_cycle >= FirstCreditMin && first_credit_cycle <= FirstCreditMax, $sformatf(
          "first REQ credit in cycle %0d, allowed %0d to %0d",
          first_credit_cycle,
          FirstCreditMin,
          FirstCreditMax
          ));
    check_init_walk(0);
    // With ready always high the rows go one a cycle
    check(walk_cycles.size() == Rows && walk_cycles[$] == walk_cycles[0] + Rows - 1, $sformatf(
          "init rows in cycles %0d to %0d", walk_cycles[0], walk_cycles[$]));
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
        AddrWayDamaged,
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
    apb_write(AddrVictimWm, 32'hFFFF_FFFF);
    read_expect(AddrVictimWm, 32'h0000FFFF, "VICTIM_WM all ones");
    apb_write(AddrVictimWm, 32'h0);
    read_expect(AddrVictimWm, 32'h0, "VICTIM_WM zero");
    apb_write(AddrVictimWm, 32'h10);
    apb_write(AddrClockGate, 32'hFFFF_FFF0);
    read_expect(AddrClockGate, 32'h0, "CLOCK_GATE zero");
    apb_write(AddrClockGate, 32'hFFFF_FFFF);
    read_expect(AddrClockGate, 32'hF, "CLOCK_GATE all ones");
    apb_write(AddrIrqEnable, 32'hFFFF_FFFF);
    read_expect(AddrIrqEnable, 32'hF, "IRQ_ENABLE all ones");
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
                     AddrWayStatus, AddrWayPower, AddrWayDamaged, AddrLowWm, AddrHighWm, AddrMinWays,
                     AddrOccupancy, AddrClockGate, AddrIrqStatus, AddrIrqEnable, AddrEccLog,
                     AddrEccCorr, AddrEccUncorr, AddrEccInject, AddrMemErrLog, AddrMemErrLo,
                     AddrMemErrHi, AddrCounterCtrl, AddrRevisitWait, AddrVictimWm}) begin
      return 1'b1;
    end
    return word == AddrRevisitWait || (word >= 12'h100 && word <= 12'h264);
  endfunction

  task automatic test_unmapped();
    logic [11:0] fixed[] = '{
        12'h00C,
        12'h018,
        12'h01C,
        12'h2A0,
        12'h04C,
        12'h058,
        12'h05C,
        12'h07C,
        12'h084,
        12'h0FC,
        12'h268,
        12'h26C,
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

    // Writes while armed change no field and request nothing
    pulses = 0;
    fork
      begin
        apb_write(AddrEccInject, 32'h5A5A_5A5A);
        apb_write(AddrEccInject, 32'hA5A5_A5A5);
      end
      repeat (10) begin
        @(negedge clk);
        if (inject_valid) pulses++;
      end
    join
    check_eq(64'(pulses), 64'(0), "no injection request from writes while armed");
    read_expect(AddrEccInject, 32'h3, "writes while armed ignored");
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
      occ_alloc = 1'($urandom_range(1));
      occ_free = expected > 0 && $urandom_range(2) == 0;
      expected = expected + int'(occ_alloc) - int'(occ_free);
    end
    @(negedge clk);
    occ_alloc = 1'b0;
    occ_free  = 1'b0;
    cycles(4);
    read_expect(AddrOccupancy, expected, "OCCUPANCY");
    for (int i = 0; i < int'(expected); i++) begin
      @(negedge clk);
      occ_free = 1'b1;
    end
    @(negedge clk);
    occ_free = 1'b0;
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
    wait_for(AddrWayPower, 32'h0000_0008, 32'h0000_0008, DrainLimit, "way 3 powered off");
    check(way_power_off === 16'h0008 && way_enable === 16'hFFF7 && way_draining === '0,
          "way 3 off, the others enabled");
    check(drain_passes[3] >= Sets, $sformatf("drain of way 3 visited %0d sets", drain_passes[3]));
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
    wait_for(AddrWayPower, 32'h0000_8001, 32'h0000_8001, DrainLimit, "ways 0 and 15 powered off");
    check(way_enable === 16'h7FFE, "ways 0 and 15 disabled");
    check(drain_walks_seen == 2, $sformatf("%0d drain walks for three drained ways", drain_walks_seen));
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
    read_expect(AddrWayDamaged, 32'h0, "WAY_DAMAGED cleared by reset");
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

  //--------------------------------------------------------------------------
  // Pipeline, BI tracker and write queue model for flush and drain passes.
  // A pass comes back PassLatency cycles after it is taken, moves the lowest
  // way that is valid, not held and not damaged into a free BI entry, and
  // leaves a write in a queue slot for a few cycles. The set stays locked
  // until the pass is back.

  localparam int unsigned PassLatency = 5;
  localparam int unsigned DrainLimit = 40000;

  typedef struct {
    int unsigned set;
    logic [Ways-1:0] ways;
    walk_kind_e kind;
    int unsigned due;
  } pass_rec_t;

  bit dir_valid[Sets][Ways];
  bit dir_held[Sets][Ways];
  bit dir_damaged[Sets][Ways];
  pass_rec_t passes[$];
  int unsigned bi_until[BiSlots];
  int unsigned slot_until[QueueSlots];
  int unsigned last_write_end[Ways];
  int unsigned last_bi_end;
  int unsigned drain_passes[Ways];
  int unsigned drain_walks_seen;
  int unsigned flush_sweeps_seen;
  int unsigned flush_max_set;
  int unsigned moved_total;
  int unsigned held_passes;
  logic [Ways-1:0] readable_at_pass;
  bit pass_ways_ok = 1'b1;
  int unsigned pass_run;
  int unsigned longest_pass_run;
  int unsigned last_pass_cycle;
  bit model_free;
  bit model_alloc;
  bit occ_alloc;
  bit occ_free;
  bit bi_hold_full = 1'b0;
  int unsigned bi_wake_count;

  assign entry_alloc = occ_alloc || model_alloc;
  assign entry_free = occ_free || model_free;

  function automatic bit set_locked(walk_req_t request);
    if (request.kind inside {WalkInit, WalkWayInit}) return 1'b0;
    foreach (passes[i]) if (passes[i].set == int'(request.row)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned bi_idle_slot();
    if (bi_hold_full) return BiSlots;
    for (int unsigned i = 0; i < BiSlots; i++) if (bi_until[i] <= cycle) return i;
    return BiSlots;
  endfunction

  // Passes taken
  always @(posedge clk) begin
    if (rst_sync_n && walk_valid && walk_ready && walk.kind inside {WalkFlush, WalkDrain}) begin
      passes.push_back('{set: int'(walk.row), ways: walk.ways[Ways-1:0], kind: walk.kind,
                         due: cycle + PassLatency});
      if ((walk.ways[Ways-1:0] & ~way_enable) != '0) pass_ways_ok = 1'b0;
      pass_run = (pass_run != 0 && last_pass_cycle + 1 == cycle) ? pass_run + 1 : 1;
      last_pass_cycle = cycle;
      if (pass_run > longest_pass_run) longest_pass_run = pass_run;
      if (walk.kind == WalkDrain) begin
        for (int w = 0; w < Ways; w++) if (walk.ways[w]) drain_passes[w]++;
        if (walk.row == 0) drain_walks_seen++;
      end else begin
        if (walk.row == 0) flush_sweeps_seen++;
        if (int'(walk.row) > flush_max_set) flush_max_set = walk.row;
      end
    end
  end

  // Results of passes, one a cycle at most
  always @(negedge clk) begin
    walk_done_valid <= 1'b0;
    model_free <= 1'b0;
    if (!rst_sync_n) begin
      passes.delete();
      for (int i = 0; i < BiSlots; i++) bi_until[i] = 0;
      for (int i = 0; i < QueueSlots; i++) slot_until[i] = 0;
    end else if (passes.size() > 0 && passes[0].due <= cycle) begin
      pass_rec_t pass;
      logic [Ways-1:0] valid;
      logic [Ways-1:0] held;
      logic [Ways-1:0] damaged;
      logic [Ways-1:0] moved;
      int unsigned slot;
      int unsigned bi;
      pass = passes.pop_front();
      valid = '0;
      held = '0;
      damaged = '0;
      moved = '0;
      for (int w = 0; w < Ways; w++) begin
        if (pass.ways[w] && dir_valid[pass.set][w]) begin
          valid[w] = 1'b1;
          if (dir_damaged[pass.set][w]) damaged[w] = 1'b1;
          else if (dir_held[pass.set][w]) held[w] = 1'b1;
        end
      end
      if (held != '0) held_passes++;
      bi = bi_idle_slot();
      for (int w = 0; w < Ways; w++) begin
        if (moved == '0 && bi < BiSlots && valid[w] && !held[w] && !damaged[w]) begin
          moved[w] = 1'b1;
          dir_valid[pass.set][w] = 1'b0;
          bi_until[bi] = cycle + $urandom_range(60, 10);
          if (bi_until[bi] > last_bi_end) last_bi_end = bi_until[bi];
          moved_total++;
          model_free <= 1'b1;
        end
      end
      walk_done_valid <= 1'b1;
      walk_done_set <= 12'(pass.set);
      walk_done_remaining <= valid & ~moved;
      walk_done_held <= held;
      walk_done_damaged <= damaged;
      slot = $urandom_range(QueueSlots - 1);
      if (slot_until[slot] < cycle + 2) slot_until[slot] = cycle + 2 + $urandom_range(12);
      for (int w = 0; w < Ways; w++) begin
        if (pass.ways[w] && slot_until[slot] > last_write_end[w]) last_write_end[w] = slot_until[slot];
      end
    end
    // The pipeline wakes the tracker in the cycle before a pass decides
    model_wake <= 1'b0;
    foreach (passes[i]) if (passes[i].due == cycle + 1) model_wake <= 1'b1;
    for (int i = 0; i < BiSlots; i++) bi_valid[i] <= bi_until[i] > cycle;
    for (int i = 0; i < QueueSlots; i++) queue_slots[i] <= slot_until[i] > cycle;
    bi_free <= bi_idle_slot() < BiSlots;
  end

  // Directory contents. Entries come and go with allocation and free
  // pulses, so OCCUPANCY follows them. No walk runs while these are used.
  task automatic add_entry(input int unsigned set, input int unsigned way);
    @(negedge clk);
    dir_valid[set][way] = 1'b1;
    model_alloc = 1'b1;
    @(negedge clk);
    model_alloc = 1'b0;
  endtask

  task automatic remove_entry(input int unsigned set, input int unsigned way);
    @(negedge clk);
    dir_valid[set][way] = 1'b0;
    dir_held[set][way] = 1'b0;
    dir_damaged[set][way] = 1'b0;
    occ_free = 1'b1;
    @(negedge clk);
    occ_free = 1'b0;
  endtask

  task automatic clear_directory();
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        if (dir_valid[s][w]) remove_entry(s, w);
        dir_held[s][w] = 1'b0;
        dir_damaged[s][w] = 1'b0;
      end
    end
  endtask

  function automatic bit set_empty(int unsigned set);
    for (int w = 0; w < Ways; w++) if (dir_valid[set][w]) return 1'b0;
    return 1'b1;
  endfunction

  // Fills entries, and OCCUPANCY with them, one allocation a cycle
  task automatic fill_entries(input int unsigned count, input logic [Ways-1:0] ways);
    int unsigned placed = 0;
    while (placed < count) begin
      int unsigned set = $urandom_range(Sets - 1);
      int unsigned way = $urandom_range(Ways - 1);
      if (!ways[way] || dir_valid[set][way]) continue;
      @(negedge clk);
      dir_valid[set][way] = 1'b1;
      model_alloc = 1'b1;
      placed++;
    end
    @(negedge clk);
    model_alloc = 1'b0;
  endtask

  function automatic int unsigned valid_in_way(int unsigned way);
    int unsigned count = 0;
    for (int s = 0; s < Sets; s++) count += dir_valid[s][way];
    return count;
  endfunction

  function automatic int unsigned valid_entries(bit damaged_too);
    int unsigned count = 0;
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) count += dir_valid[s][w] && (damaged_too || !dir_damaged[s][w]);
    end
    return count;
  endfunction

  // Counter model of the way events, from the ports
  logic [Ways-1:0] power_off_last;
  logic [Ways-1:0] enabled_last;
  bit [Ways-1:0] been_off;
  bit [Ways-1:0] been_read;

  always @(negedge clk) begin
    if (!rst_sync_n) begin
      power_off_last = '0;
      enabled_last = '0;
      been_off = '0;
      been_read = '0;
    end else begin
      for (int w = 0; w < Ways; w++) begin
        if (way_enable[w]) been_read[w] = 1'b1;
        if (way_power_off[w] && !power_off_last[w] && init_done) begin
          if (been_read[w]) expected_count[CntWayDrains]++;
          been_off[w]  = 1'b1;
          been_read[w] = 1'b0;
        end
        if (way_enable[w] && !way_draining[w] && !enabled_last[w] && been_off[w]) begin
          expected_count[CntWayEnables]++;
          been_off[w] = 1'b0;
        end
      end
      power_off_last = way_power_off;
      enabled_last = way_enable & ~way_draining;
    end
  end

  //--------------------------------------------------------------------------
  // Flush and drain tests

  // Flush under allocations: entries held by active requests come back later,
  // damaged entries stay, and lines allocated behind the walk stay valid
  task automatic test_flush();
    logic [31:0] rdata;
    int unsigned held_sets[$];
    int unsigned behind[$];
    int unsigned start_cycle;
    int unsigned release_cycle;
    int unsigned end_cycle;
    int unsigned sweeps_before;
    int unsigned damaged_count;
    clear_directory();
    ready_percent = 70;
    pass_ways_ok = 1'b1;
    fill_entries(1500, '1);
    // A few held and damaged entries
    for (int i = 0; i < 12; i++) begin
      int unsigned set = $urandom_range(Sets - 1);
      int unsigned way = $urandom_range(Ways - 1);
      if (dir_valid[set][way]) continue;
      add_entry(set, way);
      dir_held[set][way] = 1'b1;
      held_sets.push_back(set);
    end
    for (int i = 0; i < 3; i++) begin
      int unsigned set = $urandom_range(Sets - 1);
      if (!dir_valid[set][i]) add_entry(set, i);
      dir_damaged[set][i] = 1'b1;
    end
    damaged_count = valid_entries(1'b1) - valid_entries(1'b0);
    apb_write(AddrIrqStatus, 32'hF);
    apb_write(AddrIrqEnable, IrqFlushDone);
    apb_write(AddrRevisitWait, 32'd200);
    sweeps_before = flush_sweeps_seen;
    flush_max_set = 0;
    held_passes = 0;
    apb_write(AddrCtrl, 32'h1);
    start_cycle = cycle;
    read_expect(AddrStatus, StatusInitDone | StatusFlushBusy, "FLUSH_BUSY once started");
    read_expect(AddrCtrl, 32'h0, "CTRL.FLUSH reads 0");
    apb_write(AddrCtrl, 32'h1);
    // Allocate behind the walk, in sets that held nothing when it began
    while (behind.size() < 20) begin
      int unsigned set;
      cycles(50);
      set = $urandom_range(Sets - 1);
      if (set + 8 >= flush_max_set || !set_empty(set)) continue;
      add_entry(set, 0);
      behind.push_back(set);
    end
    release_cycle = cycle + 1500;
    wait (cycle >= release_cycle);
    @(negedge clk);
    foreach (held_sets[i]) for (int w = 0; w < Ways; w++) dir_held[held_sets[i]][w] = 1'b0;
    wait_for(AddrStatus, StatusFlushBusy, 32'h0, 60000, "flush finished");
    end_cycle = last_access_cycle;
    check(end_cycle > release_cycle, "the flush waited for the held entries");
    check(cycle >= last_bi_end, "every BI entry of the flush completed before FLUSH_BUSY cleared");
    check_eq(64'(valid_entries(1'b1)), 64'(damaged_count + behind.size()),
             "entries left after the flush: damaged ones and those allocated behind the walk");
    foreach (behind[i]) check(dir_valid[behind[i]][0], "a line allocated behind the walk stays");
    check(pass_ways_ok, "flush passes cover enabled ways only");
    check_eq(64'(flush_sweeps_seen - sweeps_before), 64'(1), "a second FLUSH while busy is ignored");
    check(held_passes > 0 && held_passes < 12 * ((release_cycle - start_cycle) / 200 + 4), $sformatf(
          "%0d passes met held entries", held_passes));
    read_expect(AddrIrqStatus, IrqFlushDone, "FLUSH_DONE cause");
    check(irq === 1'b1, "irq for FLUSH_DONE");
    read_expect(AddrStatus, StatusInitDone | StatusWalkDamaged, "WALK_DAMAGED after a flush over damaged entries");
    read_expect(AddrWayDamaged, 32'h7, "WAY_DAMAGED names the ways of the damaged entries");
    read_expect(AddrWayStatus, 32'h0000_FFFF, "a flush leaves every way enabled");
    apb_write(AddrIrqStatus, IrqFlushDone);
    apb_write(AddrIrqEnable, 32'h0);
    apb_write(AddrRevisitWait, RevisitWaitReset);
    check_occupancy("after the flush");
    ready_percent = 100;
  endtask

  function automatic int unsigned way_init_rows_since(int unsigned first);
    int unsigned rows = 0;
    for (int unsigned i = first; i < walk_log.size(); i++) rows += walk_log[i].kind == WalkWayInit;
    return rows;
  endfunction

  task automatic check_occupancy(input string when);
    cycles(4);
    read_expect(AddrOccupancy, valid_entries(1'b1), {"OCCUPANCY ", when});
  endtask

  // Drain of a way with entries, one held for a while and one damaged way
  task automatic test_drain();
    logic [31:0] rdata;
    int unsigned set;
    int unsigned off_cycle;
    int unsigned drains_before;
    int unsigned rows_before;
    clear_directory();
    ready_percent = 80;
    fill_entries(300, 16'h0200);
    do set = $urandom_range(Sets - 1); while (dir_valid[set][9]);
    add_entry(set, 9);
    dir_held[set][9] = 1'b1;
    drains_before = drain_walks_seen;
    apb_write(AddrWayEnable, 32'hFDFF);
    cycles(3);
    check(way_enable[9] && way_draining[9], "a draining way is still looked up and takes no allocations");
    read_expect(AddrWayStatus, 32'h0200_FDFF, "WAY_STATUS while draining");
    read_expect(AddrStatus, StatusInitDone | StatusDrainBusy | StatusWalkDamaged,
                "DRAIN_BUSY, WALK_DAMAGED kept from the flush");
    cycles(3000);
    check(!way_power_off[9], "no power-off while an entry is held");
    dir_held[set][9] = 1'b0;
    wait (way_power_off[9] === 1'b1);
    off_cycle = cycle;
    @(negedge clk);
    check_eq(64'(valid_in_way(9)), 64'(0), "way 9 empty at power-off");
    check(off_cycle > last_write_end[9], "power-off after the last write of the drain");
    check(!way_enable[9] && !way_draining[9], "a powered-off way is not read");
    read_expect(AddrWayStatus, 32'h0000_FDFF, "WAY_STATUS after the drain");
    read_expect(AddrStatus, StatusInitDone, "STATUS after a drain that emptied its way");
    check_eq(64'(drain_walks_seen - drains_before), 64'(1), "one drain walk");

    // A drain cannot empty a way with a damaged entry. The way comes back
    // with its contents and its WAY_ENABLE bit, and no way init runs over it.
    add_entry(set, 4);
    dir_damaged[set][4] = 1'b1;
    fill_entries(100, 16'h0010);
    rows_before = walk_log.size();
    drains_before = drain_walks_seen;
    apb_write(AddrWayEnable, 32'hFDEF);
    cycles(4);
    check(way_draining[4], "way 4 draining");
    wait_for(AddrStatus, StatusDrainBusy, 32'h0, DrainLimit, "drain with a damaged entry ends");
    read_expect(AddrStatus, StatusInitDone | StatusWalkDamaged, "WALK_DAMAGED after the drain");
    read_expect(AddrWayEnable, 32'hFDFF, "WAY_ENABLE bit 4 set again");
    read_expect(AddrWayStatus, 32'h0000_FDFF, "way 4 takes allocations again");
    read_expect(AddrWayDamaged, 32'h17, "WAY_DAMAGED adds way 4");
    check(!way_power_off[4] && way_enable[4] && !way_draining[4], "way 4 on, never powered off");
    check_eq(64'(valid_in_way(4)), 64'(1), "the drain moved every entry but the damaged one");
    check(dir_valid[set][4], "the damaged entry stays valid");
    check_eq(64'(way_init_rows_since(rows_before)), 64'(0), "no way init walk over the damaged way");
    check_eq(64'(drain_walks_seen - drains_before), 64'(1), "one drain walk");

    // Software may drain it again, and the drain ends the same way
    fill_entries(30, 16'h0010);
    apb_write(AddrWayEnable, 32'hFDEF);
    cycles(4);
    wait_for(AddrStatus, StatusDrainBusy, 32'h0, DrainLimit, "second drain of way 4 ends");
    read_expect(AddrWayEnable, 32'hFDFF, "WAY_ENABLE bit 4 set again after the second drain");
    read_expect(AddrWayStatus, 32'h0000_FDFF, "way 4 enabled after the second drain");
    check_eq(64'(valid_in_way(4)), 64'(1), "second drain leaves the damaged entry alone");
    check_eq(64'(way_init_rows_since(rows_before)), 64'(0), "still no way init walk");
    remove_entry(set, 4);

    // Setting the bit of a draining way stops the drain
    fill_entries(200, 16'h0040);
    apb_write(AddrWayEnable, 32'hFDBF);
    cycles(400);
    apb_write(AddrWayEnable, 32'hFDFF);
    cycles(4);
    read_expect(AddrWayStatus, 32'h0000_FDFF, "drain stopped by WAY_ENABLE");
    wait_for(AddrStatus, StatusDrainBusy, 32'h0, DrainLimit, "stopped drain ends");
    read_expect(AddrStatus, StatusInitDone, "a drain with no damaged entry clears WALK_DAMAGED");
    check(valid_in_way(6) > 0 && !way_power_off[6], "way 6 keeps the entries it still holds");
    check_occupancy("after the drains");
    ready_percent = 100;
  endtask

  // Power-good that never comes leaves the way closed. Clearing its
  // WAY_ENABLE bit sends it back off once power-good has come, without a way
  // init walk.
  task automatic test_power_good_missing();
    int unsigned rows_before;
    apb_write(AddrWayEnable, 32'hFFFF);
    wait_for(AddrWayStatus, 32'hFFFF, 32'hFFFF, 4 * Rows, "way 9 back");
    power_follows = 1'b0;
    apb_write(AddrWayEnable, 32'h7FFF);
    wait_for(AddrWayPower, 32'h0000_8000, 32'h0000_8000, DrainLimit, "way 15 off");
    @(negedge clk);
    way_power_good[15] = 1'b0;
    rows_before = walk_log.size();
    apb_write(AddrWayEnable, 32'hFFFF);
    cycles(3000);
    check(!way_power_off[15] && !way_enable[15], "way 15 waits for power-good, closed");
    read_expect(AddrStatus, StatusInitDone | StatusWayInitBusy, "WAY_INIT_BUSY without power-good");
    check_eq(64'(walk_log.size() - rows_before), 64'(0), "no way init walk without power-good");
    apb_write(AddrWayEnable, 32'h7FFF);
    cycles(300);
    check(!way_power_off[15], "power-off held down until power-good comes");
    read_expect(AddrStatus, StatusInitDone | StatusWayInitBusy, "still waiting for power-good");
    @(negedge clk);
    way_power_good[15] = 1'b1;
    cycles(5);
    check(way_power_off[15], "way 15 off again once powered");
    read_expect(AddrStatus, StatusInitDone, "nothing busy");
    check_eq(64'(walk_log.size() - rows_before), 64'(0), "no way init walk for the way sent back off");
    @(negedge clk);
    way_power_good[15] = 1'b0;
    apb_write(AddrWayEnable, 32'hFFFF);
    cycles(3);
    check(!way_power_off[15], "power-off released again");
    @(negedge clk);
    way_power_good[15] = 1'b1;
    wait_for(AddrWayStatus, 32'hFFFF, 32'hFFFF, 4 * Rows, "way 15 enabled once powered");
    check_eq(64'(walk_log.size() - rows_before), 64'(Rows), "one way init walk");
  endtask

  //--------------------------------------------------------------------------
  // Ideal power switch of one way. It cuts the supply in cycle cut_cycle, or
  // in any cycle while cut_on_request is set, if the request is high in that
  // cycle, and power-good falls in the cycle of the cut. It restores the
  // supply RestoreDelay cycles after the request fell, and a request that
  // comes back before then keeps the supply off.

  localparam int unsigned RestoreDelay = 1500;

  bit switch_on = 1'b0;
  int unsigned switch_way;
  int unsigned cut_cycle;
  bit cut_on_request;
  bit supply_up = 1'b1;
  bit request_before;
  int unsigned low_run;
  int unsigned restore_cycle;
  int unsigned cut_count;

  always @(negedge clk) begin
    if (switch_on) begin
      low_run = request_before ? 0 : low_run + 1;
      if (!supply_up && !request_before && low_run >= RestoreDelay) begin
        supply_up = 1'b1;
        restore_cycle = cycle;
        way_power_good[switch_way] <= 1'b1;
      end else if (supply_up && way_power_off[switch_way] && (cycle == cut_cycle || cut_on_request)) begin
        supply_up = 1'b0;
        cut_count++;
        way_power_good[switch_way] <= 1'b0;
      end
      request_before = way_power_off[switch_way];
    end
  end

  // Checks of that way against its supply: no lookup, allocation or walk row
  // while the supply is off, no walk row before power-good has passed the
  // synchronizer, a full way init walk between power-good and allocations,
  // and a power-off bit that changes only three cycles after power-good has
  // answered its present value
  int unsigned supply_faults;
  int unsigned enabled_cycle;
  logic [2:0] good_history;
  logic off_before;
  logic enabled_before;
  string last_fault;

  function automatic void supply_fault(string what);
    if (what != last_fault) $display("supply fault in cycle %0d: %s", cycle, what);
    last_fault = what;
    supply_faults++;
  endfunction

  always @(posedge clk) begin
    if (switch_on && rst_sync_n) begin
      automatic int unsigned w = switch_way;
      automatic logic enabled = way_enable[w] && !way_draining[w];
      if (!supply_up && way_enable[w]) supply_fault("way looked up without its supply");
      if (walk_valid && walk_ready && walk.ways[w] && walk.kind inside {WalkInit, WalkWayInit}) begin
        if (!supply_up) supply_fault("walk row into a way without its supply");
        else if (cycle < restore_cycle + (walk.kind == WalkInit ? 2 : 3)) supply_fault("walk row too early");
      end
      if (enabled && !enabled_before) begin
        enabled_cycle = cycle;
        if (cut_count != 0 && cycle < restore_cycle + 3 + Rows) begin
          supply_fault($sformatf("enabled in cycle %0d, power-good from %0d", cycle, restore_cycle));
        end
      end
      if (off_before && !way_power_off[w] && good_history[2]) begin
        supply_fault("power-off fell without power-good low three cycles earlier");
      end
      if (!off_before && way_power_off[w] && !good_history[2]) begin
        supply_fault("power-off rose without power-good high three cycles earlier");
      end
      good_history = {good_history[1:0], way_power_good[w]};
      off_before = way_power_off[w];
      enabled_before = enabled;
    end else if (!rst_sync_n) begin
      // Cycles count again from the reset, and a supply that stays on counts
      // as restored before cycle 1
      if (supply_up) restore_cycle = 0;
      good_history = {3{way_power_good[switch_way]}};
      off_before = 1'b0;
      enabled_before = 1'b0;
    end
  end

  task automatic start_switch(input int unsigned way);
    switch_way = way;
    cut_cycle = 0;
    cut_on_request = 1'b0;
    supply_up = way_power_good[way];
    request_before = way_power_off[way];
    low_run = RestoreDelay;
    restore_cycle = 0;
    cut_count = 0;
    supply_faults = 0;
    good_history = {3{way_power_good[way]}};
    off_before = way_power_off[way];
    enabled_before = way_enable[way] && !way_draining[way];
    switch_on = 1'b1;
  endtask

  // Drains the way with the switch standing still, so power-good stays high
  task automatic drain_unanswered(input int unsigned way, input string when);
    cut_on_request = 1'b0;
    cut_cycle = 0;
    apb_write(AddrWayEnable, 32'hFFFF & ~(32'h1 << way));
    wait_for(AddrWayPower, 32'h1 << way, 32'h1 << way, DrainLimit, {"power-off ", when});
    cycles(20);
    check(supply_up && way_power_good[way] && way_power_off[way], {"switch not yet acted ", when});
  endtask

  task automatic wait_enabled(input int unsigned way, input string when);
    int unsigned start = cycle;
    while (!(way_enable[way] && !way_draining[way]) && cycle - start < RestoreDelay + 4 * Rows) begin
      @(negedge clk);
    end
    read_expect(AddrWayStatus, 32'h0000FFFF, {"WAY_STATUS ", when});
  endtask

  // A power-good level from before a change of the power-off bit never
  // counts. The switch cuts the supply in a cycle swept around the WAY_ENABLE
  // write that sets the bit again, including the cycle just before the slice
  // could first drop its request.
  task automatic test_power_handshake();
    localparam int unsigned Way = 11;
    int deltas[] = '{-1000, -3, -2, -1, 0, 1, 2, 3, 40};
    int unsigned start;
    int unsigned target;
    int unsigned rows_before;
    logic [31:0] rdata;
    clear_directory();
    power_follows = 1'b0;
    ready_percent = 100;
    start_switch(Way);

    for (int offset = -2; offset <= 9; offset++) begin
      string when = $sformatf("with the cut %0d cycles after the write's setup", offset);
      int unsigned cuts_before = cut_count;
      drain_unanswered(Way, when);
      @(negedge clk);
      start = cycle;
      cut_cycle = start + 3 + offset;
      cycles(3);
      apb_write(AddrWayEnable, 32'hFFFF);
      wait_enabled(Way, when);
      check_eq(64'(cut_count - cuts_before), 64'(1), {"the request held until the switch cut ", when});
      check(supply_up && restore_cycle > cut_cycle && enabled_cycle >= restore_cycle + Rows, $sformatf(
            "WAY_STATUS.ENABLED in cycle %0d, power-good from cycle %0d, %s",
            enabled_cycle,
            restore_cycle,
            when
            ));
    end
    check_eq(64'(supply_faults), 64'(0), "no access to the way without its supply (cut swept)");

    // A switch that does not answer keeps the way off and the request up
    supply_faults = 0;
    drain_unanswered(Way, "for an unanswered request");
    apb_write(AddrWayEnable, 32'hFFFF);
    cycles(300);
    check(way_power_off[Way] && !way_enable[Way], "the request stays up while power-good is high");
    read_expect(AddrStatus, StatusInitDone | StatusWayInitBusy, "WAY_INIT_BUSY while the switch has not cut");
    read_expect(AddrWayStatus, 32'h0000F7FF, "way 11 not enabled while the switch has not cut");
    read_expect(AddrWayPower, 32'hFFFF0800, "WAY_POWER while the switch has not cut");
    cut_cycle = cycle + 2;
    wait_enabled(Way, "after a late cut");
    check(supply_up && restore_cycle > cut_cycle && enabled_cycle >= restore_cycle + Rows,
          "enabled a way init walk after the late power-good");
    check_eq(64'(supply_faults), 64'(0), "no access to the way without its supply (late cut)");

    // Power-off asked for again while the way waits for power-good, long
    // before it rises and in the cycles around its rise. The request rises
    // again only once power-good has been seen high.
    supply_faults = 0;
    cut_on_request = 1'b1;
    foreach (deltas[i]) begin
      string when = $sformatf("with WAY_ENABLE cleared %0d cycles from power-good", deltas[i]);
      apb_write(AddrWayEnable, 32'hFFFF & ~(32'h1 << Way));
      wait_for(AddrWayPower, 32'h0800_0800, 32'h0000_0800, DrainLimit, {"way 11 cut ", when});
      apb_write(AddrWayEnable, 32'hFFFF);
      while (way_power_off[Way]) @(negedge clk);
      // A write with its setup in cycle s clears the bit in cycle s + 3
      target = cycle + RestoreDelay + deltas[i] - 3;
      while (cycle < target) @(negedge clk);
      rows_before = walk_log.size();
      apb_write(AddrWayEnable, 32'hFFFF & ~(32'h1 << Way));
      wait_for(AddrWayPower, 32'h0000_0800, 32'h0000_0800, 2 * RestoreDelay + Rows, {"power-off again ", when});
      if (deltas[i] < -3) check_eq(64'(way_init_rows_since(rows_before)), 64'(0), {"no way init walk ", when});
      apb_write(AddrWayEnable, 32'hFFFF);
      wait_enabled(Way, when);
      check(supply_up && enabled_cycle >= restore_cycle + Rows, {"enabled a way init walk after power-good ", when});
    end
    check_eq(64'(supply_faults), 64'(0), "no access to the way without its supply (cleared while waiting)");

    // Reset in each phase of the handshake: the switch has cut the supply
    // and the request is still up, the request is up and the switch, which is
    // reset with the slice, never cuts, and the request is down and the
    // supply on its way back
    supply_faults = 0;
    cut_on_request = 1'b0;
    drain_unanswered(Way, "before a reset");
    @(negedge clk);
    cut_cycle = cycle + 1;
    cycles(2);
    check(!supply_up && way_power_off[Way], "cut before the reset, request still up");
    reset_slice(16'hFFFF & ~(16'h1 << Way));
    wait (init_done === 1'b1);
    cycles(4);
    check_init_walk(restore_cycle + 1);
    read_expect(AddrWayStatus, 32'h0000FFFF, "every way after a reset with the supply cut");

    drain_unanswered(Way, "before a reset with no cut");
    reset_slice(16'hFFFF);
    wait (init_done === 1'b1);
    cycles(4);
    check_init_walk(0);
    read_expect(AddrWayStatus, 32'h0000FFFF, "every way after a reset with no cut");

    cut_on_request = 1'b1;
    apb_write(AddrWayEnable, 32'hFFFF & ~(32'h1 << Way));
    wait_for(AddrWayPower, 32'h0800_0800, 32'h0000_0800, DrainLimit, "way 11 cut before a reset");
    apb_write(AddrWayEnable, 32'hFFFF);
    while (way_power_off[Way]) @(negedge clk);
    cycles(300);
    reset_slice(16'hFFFF & ~(16'h1 << Way));
    wait (init_done === 1'b1);
    cycles(4);
    check(supply_up && restore_cycle > 1000, "the supply came back after the reset");
    check_init_walk(restore_cycle + 1);
    check_eq(64'(supply_faults), 64'(0), "no access to the way without its supply (reset)");
    switch_on = 1'b0;
    apb_read(AddrStatus, rdata);
    check_eq(64'(rdata), 64'(StatusInitDone), "STATUS after the handshake test");
  endtask

  // Walks run one at a time in the order asked for: a flush, then a drain,
  // then a way init asked for while the drain runs
  task automatic test_walk_order();
    int unsigned first_drain = 0;
    int unsigned last_flush = 0;
    int unsigned first_init = 0;
    int unsigned log_before;
    clear_directory();
    power_follows = 1'b1;
    apb_write(AddrWayEnable, 32'hFFFE);
    cycles(4);
    wait_for(AddrWayPower, 32'h1, 32'h1, DrainLimit, "way 0 off");
    log_before = walk_log.size();
    fill_entries(200, 16'h0100);
    apb_write(AddrCtrl, 32'h1);
    apb_write(AddrWayEnable, 32'hFEFE);
    cycles(4);
    read_expect(AddrStatus, StatusInitDone | StatusFlushBusy | StatusDrainBusy, "both queued");
    apb_write(AddrWayEnable, 32'hFEFF);
    cycles(4);
    wait_for(AddrStatus, 32'hE, 32'h0, 3 * DrainLimit, "all three walks done");
    for (int i = log_before; i < walk_log.size(); i++) begin
      if (walk_log[i].kind == WalkFlush) last_flush = walk_cycles[i];
      if (walk_log[i].kind == WalkDrain && first_drain == 0) first_drain = walk_cycles[i];
      if (walk_log[i].kind == WalkWayInit && first_init == 0) first_init = walk_cycles[i];
    end
    check(last_flush != 0 && first_drain > last_flush, "the drain starts after the flush");
    check(first_init > first_drain, "the way init waits for the drain");
    read_expect(AddrWayStatus, 32'hFEFF, "way 0 back, way 8 off");
    check_occupancy("after the ordered walks");
    apb_write(AddrWayEnable, 32'hFFFF);
    wait_for(AddrWayStatus, 32'hFFFF, 32'hFFFF, 4 * Rows, "every way back");
  endtask

  // Automatic control: drains from the top down to MIN_WAYS below LOW_WM,
  // brings one way back above HIGH_WM and then holds between the two
  task automatic test_auto();
    logic [31:0] rdata;
    logic [63:0] drains_before;
    logic [63:0] enables_before;
    logic [63:0] value;
    clear_directory();
    power_follows = 1'b1;
    apb_write(AddrCounterCtrl, 32'h2);
    clear_model();
    fill_entries(100, 16'h00FF);
    apb_write(AddrLowWm, 32'd10);
    apb_write(AddrHighWm, 32'd20);
    apb_write(AddrMinWays, 32'd12);
    apb_write(AddrCtrl, 32'h4);
    // 100 < 10 x E until E = 12, one way at a time, highest first
    wait_for(AddrWayEnable, 32'hFFFF, 32'h0FFF, 6 * DrainLimit, "automatic drains down to MIN_WAYS");
    wait_for(AddrStatus, 32'hE, 32'h0, DrainLimit, "last drain done");
    cycles(2000);
    read_expect(AddrWayEnable, 32'h0FFF, "no way below MIN_WAYS");
    read_expect(AddrWayPower, 32'hF000, "ways 12 to 15 off", 32'hFFFF);
    apb_write(AddrWayEnable, 32'hFFFF);
    read_expect(AddrWayEnable, 32'h0FFF, "software writes dropped in automatic mode");
    // 241 > 20 x 12 brings way 12 back, and 241 < 20 x 13 then holds
    fill_entries(141, 16'h00FF);
    wait_for(AddrWayStatus, 32'hFFFF, 32'h1FFF, 4 * Rows + 200, "way 12 enabled above HIGH_WM");
    cycles(3000);
    read_expect(AddrWayEnable, 32'h1FFF, "held between the watermarks");
    apb_write(AddrCounterCtrl, 32'h1);
    read_counter(CntWayDrains, value);
    check_eq(value, 64'(4), "WAY_DRAINS");
    check_eq(value, expected_count[CntWayDrains], "WAY_DRAINS against the port model");
    read_counter(CntWayEnables, value);
    check_eq(value, 64'(1), "WAY_ENABLES");
    apb_write(AddrCounterCtrl, 32'h0);

    // A way waiting for power-good stops the controller
    power_follows = 1'b0;
    way_power_good[13] = 1'b0;
    fill_entries(40, 16'h00FF);
    wait_for(AddrWayEnable, 32'hFFFF, 32'h3FFF, 200, "way 13 asked for above HIGH_WM");
    fill_entries(200, 16'h00FF);
    cycles(500);
    read_expect(AddrWayEnable, 32'h3FFF, "no action while way 13 waits for power-good");
    way_power_good[13] = 1'b1;
    power_follows = 1'b1;
    wait_for(AddrWayEnable, 32'hFFFF, 32'hFFFF, 8 * Rows, "controller resumes");
    apb_write(AddrCtrl, 32'h0);
    apb_write(AddrLowWm, 32'h0);
    apb_write(AddrHighWm, 32'hFFFF);
    apb_write(AddrMinWays, 32'h1);
    wait_for(AddrWayStatus, 32'hFFFF, 32'hFFFF, 4 * Rows, "every way on");
    clear_directory();
    cycles(4);
    read_expect(AddrOccupancy, 32'h0, "OCCUPANCY empty after the automatic test");
  endtask

  // Automatic drains wait until no allocation has taken a victim for 4,096
  // cycles. Victims 1,000 cycles apart hold every way on, and the first
  // drain follows the window after the last one.
  localparam int unsigned VictimWindow = 4096;

  task automatic test_auto_victims();
    int unsigned drain_cycle = 0;
    bit drained_early = 1'b0;
    clear_directory();
    power_follows = 1'b1;
    fill_entries(100, 16'h00FF);
    apb_write(AddrLowWm, 32'd10);
    apb_write(AddrHighWm, 32'hFFFF);
    apb_write(AddrMinWays, 32'd12);
    victim_request = 1'b1;
    apb_write(AddrCtrl, 32'h4);
    for (int i = 0; i < 12_000; i++) begin
      if (i % 1000 == 999) victim_request = 1'b1;
      @(negedge clk);
      drained_early |= way_draining != '0 || way_enable != '1;
    end
    check(!drained_early, "no drain while victims come every 1,000 cycles");

    // Last victim, then the window
    victim_request = 1'b1;
    @(negedge clk);
    for (int i = 0; i < VictimWindow + 64 && drain_cycle == 0; i++) begin
      @(negedge clk);
      if (way_draining != '0) drain_cycle = cycle;
    end
    check(drain_cycle != 0, "a drain once the victims stop");
    check(drain_cycle - victim_cycle > VictimWindow, $sformatf(
          "first drain %0d cycles after the last victim, not before the window",
          drain_cycle - victim_cycle
          ));
    check(drain_cycle - victim_cycle <= VictimWindow + 8, $sformatf(
          "first drain %0d cycles after the last victim, within 8 of the window",
          drain_cycle - victim_cycle
          ));
    check(way_draining == 16'h8000, "the highest way drains first");

    apb_write(AddrCtrl, 32'h0);
    apb_write(AddrLowWm, 32'h0);
    apb_write(AddrMinWays, 32'h1);
    apb_write(AddrWayEnable, 32'hFFFF);
    wait_for(AddrWayStatus, 32'hFFFF, 32'hFFFF, 4 * Rows + DrainLimit,
             "every way on after the victim test");
    clear_directory();
    cycles(4);
    read_expect(AddrOccupancy, 32'h0, "OCCUPANCY empty after the victim test");
  endtask

  // Victims bring a drained way back. Two victims in any 4,096 cycles stay
  // below VICTIM_WM = 3 and change nothing, a window with three or more sets
  // the lowest clear bit, and the floor then keeps the way on until occupancy
  // has fallen Sets entries below its level at the enable. VICTIM_WM = 0
  // turns the rule off.
  task automatic victims_apart(input int unsigned count, input int unsigned gap, output bit moved);
    moved = 1'b0;
    for (int unsigned n = 0; n < count; n++) begin
      victim_request = 1'b1;
      for (int unsigned i = 0; i < gap; i++) begin
        @(negedge clk);
        moved |= way_draining != '0 || way_power_off != 16'h8000;
      end
    end
  endtask

  task automatic test_auto_victim_enable();
    bit moved;
    logic [63:0] enables_before;
    logic [63:0] value;
    clear_directory();
    power_follows = 1'b1;
    fill_entries(Sets + 200, 16'h00FF);
    apb_write(AddrLowWm, 32'd400);
    apb_write(AddrHighWm, 32'hFFFF);
    apb_write(AddrMinWays, 32'd15);
    apb_write(AddrVictimWm, 32'd3);
    apb_write(AddrCtrl, 32'h4);
    wait_for(AddrWayEnable, 32'hFFFF, 32'h7FFF, 2 * DrainLimit, "way 15 drains on occupancy");
    wait_for(AddrStatus, 32'hE, 32'h0, DrainLimit, "the drain of way 15 ends");
    read_expect(AddrWayPower, 32'h8000, "way 15 off", 32'hFFFF);

    // Below VICTIM_WM
    victims_apart(10, 2100, moved);
    check(!moved, "no way moves with two victims in any 4,096 cycles");
    read_expect(AddrWayEnable, 32'h7FFF, "way 15 stays off below VICTIM_WM");

    // Three or more in one window
    apb_write(AddrCounterCtrl, 32'h1);
    read_counter(CntWayEnables, enables_before);
    apb_write(AddrCounterCtrl, 32'h0);
    victims_apart(12, 500, moved);
    wait_for(AddrWayEnable, 32'hFFFF, 32'hFFFF, 2 * VictimWindow, "way 15 asked for after a window of victims");
    wait_for(AddrWayStatus, 32'hFFFF, 32'hFFFF, 2 * Rows + 200, "way 15 back after its way init");
    apb_write(AddrCounterCtrl, 32'h1);
    read_counter(CntWayEnables, value);
    apb_write(AddrCounterCtrl, 32'h0);
    check_eq(value - enables_before, 64'(1), "WAY_ENABLES after the victims");

    // The floor holds the way on through quiet windows
    moved = 1'b0;
    for (int i = 0; i < 3 * VictimWindow; i++) begin
      @(negedge clk);
      moved |= way_draining != '0 || way_power_off != '0;
    end
    check(!moved, "no drain while occupancy stays within Sets of its level at the enable");
    read_expect(AddrWayEnable, 32'hFFFF, "the floor keeps way 15 on");

    // Occupancy falls by more than Sets entries
    clear_directory();
    wait_for(AddrWayEnable, 32'hFFFF, 32'h7FFF, 2 * VictimWindow, "way 15 drains once occupancy has fallen");
    wait_for(AddrStatus, 32'hE, 32'h0, DrainLimit, "the second drain of way 15 ends");

    // VICTIM_WM = 0
    apb_write(AddrVictimWm, 32'h0);
    victims_apart(30, 400, moved);
    check(!moved, "no way moves with VICTIM_WM = 0");

    apb_write(AddrCtrl, 32'h0);
    apb_write(AddrLowWm, 32'h0);
    apb_write(AddrMinWays, 32'h1);
    apb_write(AddrVictimWm, 32'h10);
    apb_write(AddrWayEnable, 32'hFFFF);
    wait_for(AddrWayStatus, 32'hFFFF, 32'hFFFF, 4 * Rows + DrainLimit, "every way on after the victim enable test");
    cycles(4);
    read_expect(AddrOccupancy, 32'h0, "OCCUPANCY empty after the victim enable test");
  endtask

  // Automatic control with a damaged entry in way 15. Its drain fails and
  // gives the way back, and the controller then drains the ways below it
  // and never picks way 15 again.
  task automatic test_auto_damaged();
    int unsigned set;
    int unsigned drains_15;
    int unsigned passes_15;
    int unsigned rows_before;
    bit drained_15_again = 1'b0;
    clear_directory();
    power_follows = 1'b1;
    fill_entries(100, 16'h00FF);
    fill_entries(20, 16'h8000);
    do set = $urandom_range(Sets - 1); while (dir_valid[set][15]);
    add_entry(set, 15);
    dir_damaged[set][15] = 1'b1;
    drains_15 = drain_passes[15];
    rows_before = walk_log.size();
    apb_write(AddrLowWm, 32'd10);
    apb_write(AddrHighWm, 32'hFFFF);
    apb_write(AddrMinWays, 32'd12);
    apb_write(AddrCtrl, 32'h4);

    // 101 < 10 x E down to E = 12, with way 15 kept
    wait_for(AddrWayDamaged, 32'h8000, 32'h8000, 2 * DrainLimit, "the drain of way 15 meets its damaged entry");
    passes_15 = drain_passes[15];
    check(passes_15 - drains_15 >= Sets, "the drain of way 15 visited every set");
    wait_for(AddrWayEnable, 32'hFFFF, 32'h87FF, 6 * DrainLimit, "automatic drains of ways 14 to 11");
    wait_for(AddrStatus, 32'hE, 32'h0, DrainLimit, "last drain done");
    for (int i = 0; i < 3000; i++) begin
      @(negedge clk);
      drained_15_again |= way_draining[15];
    end
    check(!drained_15_again, "way 15 is not drained again");
    check_eq(64'(drain_passes[15]), 64'(passes_15), "no later pass covers way 15");
    read_expect(AddrWayEnable, 32'h87FF, "ways 0 to 10 and 15 enabled");
    read_expect(AddrWayStatus, 32'h0000_87FF, "way 15 takes allocations");
    read_expect(AddrWayPower, 32'h7800, "ways 11 to 14 off, way 15 on", 32'hFFFF);
    check_eq(64'(valid_in_way(15)), 64'(1), "way 15 keeps only its damaged entry");
    check_eq(64'(way_init_rows_since(rows_before)), 64'(0), "no way init walk over way 15");
    read_expect(AddrStatus, StatusInitDone, "the last drain emptied its way");

    apb_write(AddrCtrl, 32'h0);
    apb_write(AddrLowWm, 32'h0);
    apb_write(AddrMinWays, 32'h1);
    apb_write(AddrWayEnable, 32'hFFFF);
    wait_for(AddrWayStatus, 32'hFFFF, 32'hFFFF, 4 * Rows + DrainLimit, "every way on after the damaged-way test");
    clear_directory();
    cycles(4);
    read_expect(AddrOccupancy, 32'h0, "OCCUPANCY empty after the damaged-way test");
  endtask

  // Walk engine and BI tracker gates, and the gated-cycle counters
  int unsigned bi_edges;
  always @(posedge bi_clk) bi_edges++;

  task automatic test_walk_gates();
    logic [63:0] first;
    logic [63:0] second;
    int unsigned edges;
    apb_write(AddrClockGate, 32'hF);
    gate_wake = 1'b0;
    cycles(4);
    edges = bi_edges;
    cycles(50);
    check_eq(64'(bi_edges - edges), 64'(0), "BI clock stopped while idle");
    // A wake in cycle t opens the gate for the edge that ends cycle t + 1
    @(negedge clk);
    gate_wake = 1'b1;
    edges = bi_edges;
    @(negedge clk);
    gate_wake = 1'b0;
    check_eq(64'(bi_edges - edges), 64'(0), "no BI edge in the cycle of the wake");
    @(negedge clk);
    check_eq(64'(bi_edges - edges), 64'(1), "one BI edge at the end of the next cycle");
    cycles(10);
    check_eq(64'(bi_edges - edges), 64'(1), "and no more");
    // CLOCK_GATE.WALK = 0 keeps both clocks running
    apb_write(AddrCounterCtrl, 32'h2);
    apb_write(AddrClockGate, 32'h7);
    edges = bi_edges;
    cycles(100);
    check(bi_edges - edges >= 97, "BI clock runs with CLOCK_GATE.WALK clear");
    apb_write(AddrCounterCtrl, 32'h1);
    read_counter(CntGatedWalk, first);
    read_counter(CntGatedBi, second);
    check(first < 8 && second < 8, $sformatf("gated cycles with the gate forced on: %0d, %0d", first, second));
    apb_write(AddrCounterCtrl, 32'h2);
    apb_write(AddrClockGate, 32'hF);
    cycles(1000);
    apb_write(AddrCounterCtrl, 32'h1);
    read_counter(CntGatedWalk, first);
    read_counter(CntGatedBi, second);
    check(first > 990 && first < 1020, $sformatf("GATED_WALK %0d over about 1000 idle cycles", first));
    check(second > 990 && second < 1020, $sformatf("GATED_BI %0d over about 1000 idle cycles", second));
    for (int g = 0; g < 3; g++) begin
      read_counter(CntGatedAlu + g, first);
      check(first > 990 && first < 1020, $sformatf("gated cycles of unit %0d: %0d", g, first));
    end
    apb_write(AddrCounterCtrl, 32'h0);
  endtask

  initial begin
    apb_req = '0;
    walk_ready = 1'b0;
    way_power_good = '1;
    inject_done = 1'b0;
    ecc_event = '0;
    occ_alloc = 1'b0;
    occ_free = 1'b0;
    mem_err_valid = '0;
    mem_err_write = '0;
    for (int p = 0; p < 2; p++) begin
      mem_err_resp[p] = RespOkay;
      mem_err_line[p] = '0;
    end
    cg_work = '0;
    gate_wake = 1'b0;
    event_wake = 1'b0;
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
    test_walk_gates();
    test_flush();
    test_drain();
    test_power_good_missing();
    test_walk_order();
    test_auto();
    test_auto_victims();
    test_auto_victim_enable();
    test_auto_damaged();
    test_carry();
    test_power_handshake();
    test_reset_mid_walk();

    $display("longest run of flush and drain passes on consecutive cycles %0d", longest_pass_run);
    check(longest_pass_run >= Sets, $sformatf(
          "a sweep with ready always high went one set a cycle (longest run %0d)", longest_pass_run));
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
