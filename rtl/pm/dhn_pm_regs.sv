// APB4 register block of power and maintenance. The address is registered
// in the setup phase, and read data and PSLVERR are decoded from it in the
// first access cycle and registered, so every access takes one wait state and
// completes from straight flop outputs. Writes take effect at the edge that
// ends the access phase. The filter ECC log, the memory error log and the
// interrupt causes are kept here.
module dhn_pm_regs #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type apb_req_t = dhn_pkg::apb_req_t,
    parameter type apb_rsp_t = dhn_pkg::apb_rsp_t,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned DataW = dhn_pkg::ApbDataW,
    localparam int unsigned OccupancyW = $clog2(CFG.NumSets * CFG.NumWays + 1),
    localparam int unsigned NumGates = dhn_pm_pkg::NumGates,
    localparam int unsigned MemErrPorts = dhn_pm_pkg::NumMemErrPorts,
    localparam int unsigned CounterIdxW = dhn_pm_pkg::CounterIdxW,
    localparam int unsigned WmW = dhn_pm_pkg::WmW,
    localparam int unsigned MinWaysW = dhn_pm_pkg::MinWaysW,
    localparam int unsigned RevisitW = dhn_pm_pkg::RevisitW
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [dhn_pkg::SliceIdW-1:0] slice_id_i,

    // APB. Byte offset, strobes and protection are ignored by the map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    // Control
    output logic                skip_disable_o,
    output logic                flush_request_o,
    output logic [ NumWays-1:0] way_want_o,
    output logic [NumGates-1:0] clock_gate_o,
    output logic                counter_freeze_o,
    output logic                counter_clear_o,
    output logic [RevisitW-1:0] revisit_wait_o,

    // Automatic way control
    output logic                auto_ways_o,
    output logic [     WmW-1:0] low_wm_o,
    output logic [     WmW-1:0] high_wm_o,
    output logic [MinWaysW-1:0] min_ways_o,
    output logic [     WmW-1:0] victim_wm_o,
    input  logic [ NumWays-1:0] auto_clear_i,
    input  logic [ NumWays-1:0] auto_set_i,

    // Ways a drain could not empty, and the damage the walks found
    input  logic [NumWays-1:0] way_restore_i,
    input  logic               passes_done_i,
    input  logic [NumWays-1:0] walk_damaged_i,
    output logic [NumWays-1:0] way_damaged_o,

    // Status
    input logic                  init_done_i,
    input logic                  flush_busy_i,
    input logic                  flush_done_i,
    input logic                  drain_busy_i,
    input logic                  way_init_busy_i,
    input logic [   NumWays-1:0] way_enable_i,
    input logic [   NumWays-1:0] way_draining_i,
    input logic [   NumWays-1:0] way_power_off_i,
    input logic [   NumWays-1:0] way_power_good_i,
    input logic [OccupancyW-1:0] occupancy_i,

    // Counter read port
    output logic [CounterIdxW-1:0] counter_index_o,
    output logic                   counter_high_o,
    input  logic [      DataW-1:0] counter_data_i,

    // Errors
    input dhn_pkg::ecc_event_t                   ecc_event_i,
    input logic                [MemErrPorts-1:0] mem_err_valid_i,
    input logic                [MemErrPorts-1:0] mem_err_write_i,
    input dhn_pkg::resp_err_e                    mem_err_resp_i [MemErrPorts],
    input logic                [      LineW-1:0] mem_err_line_i [MemErrPorts],

    // Error injection
    output logic inject_valid_o,
    output logic inject_wide_o,
    output logic inject_double_o,
    input  logic inject_done_i
);

  import dhn_pm_pkg::*;

  localparam int unsigned AddrW = dhn_pkg::ApbAddrW;
  localparam int unsigned PaW = dhn_pkg::PaW;
  localparam int unsigned WayW = dhn_pkg::WayIdxW;
  localparam logic [NumWays-1:0] AllWays = '1;

  localparam logic [DataW-1:0] Build0 = {
    7'd0, CFG.PointerDir, 8'(CFG.NumRegions), 3'd0, 5'(CFG.NumWays), 8'(CFG.NumAgents)
  };
  localparam logic [DataW-1:0] Build1 = {8'(CFG.BufLines), 8'(CFG.PocEntries), 16'(CFG.NumSets)};

  //--------------------------------------------------------------------------
  // APB phases

  logic [AddrW-1:0] reg_addr;
  logic [AddrW-1:2] addr_q;
  logic ready_q;
  logic capture;
  logic write_fire;

  // The wait state keeps the decode and the read multiplexer off the APB
  // inputs, which arrive late from the system side.
  assign reg_addr = {addr_q, 2'b00};
  assign capture = apb_req_i.sel && apb_req_i.enable && !ready_q;
  assign write_fire = apb_req_i.sel && apb_req_i.enable && ready_q && apb_req_i.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= capture;
    end
  end

  // The address register has no reset, because the setup phase of an access
  // in the first cycle after reset comes while the synchronized reset of
  // this block is still asserted. It is read only in the access phase.
  always_ff @(posedge clk_i) begin
    if (apb_req_i.sel && !apb_req_i.enable) begin
      addr_q <= apb_req_i.addr[AddrW-1:2];
    end
  end

  // Write strobes
  logic [DataW-1:0] wdata;
  logic write_ctrl;
  logic write_way_enable;
  logic write_low_wm;
  logic write_high_wm;
  logic write_min_ways;
  logic write_victim_wm;
  logic write_clock_gate;
  logic write_revisit;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_ecc_log;
  logic write_ecc_corr;
  logic write_ecc_uncorr;
  logic write_inject;
  logic write_mem_log;
  logic write_counter_ctrl;

  assign wdata = apb_req_i.wdata;
  assign write_ctrl = write_fire && reg_addr == RegCtrl;
  assign write_way_enable = write_fire && reg_addr == RegWayEnable;
  assign write_low_wm = write_fire && reg_addr == RegLowWm;
  assign write_high_wm = write_fire && reg_addr == RegHighWm;
  assign write_min_ways = write_fire && reg_addr == RegMinWays;
  assign write_victim_wm = write_fire && reg_addr == RegVictimWm;
  assign write_clock_gate = write_fire && reg_addr == RegClockGate;
  assign write_revisit = write_fire && reg_addr == RegRevisitWait;
  assign write_irq_status = write_fire && reg_addr == RegIrqStatus;
  assign write_irq_enable = write_fire && reg_addr == RegIrqEnable;
  assign write_ecc_log = write_fire && reg_addr == RegEccLog;
  assign write_ecc_corr = write_fire && reg_addr == RegEccCorrCount;
  assign write_ecc_uncorr = write_fire && reg_addr == RegEccUncorrCount;
  assign write_inject = write_fire && reg_addr == RegEccInject;
  assign write_mem_log = write_fire && reg_addr == RegMemErrLog;
  assign write_counter_ctrl = write_fire && reg_addr == RegCounterCtrl;

  //--------------------------------------------------------------------------
  // Control registers

  logic skip_disable_q;
  logic auto_ways_q;
  logic [NumWays-1:0] way_want_q;
  logic [WmW-1:0] low_wm_q;
  logic [WmW-1:0] high_wm_q;
  logic [MinWaysW-1:0] min_ways_q;
  logic [WmW-1:0] victim_wm_q;
  logic [NumGates-1:0] clock_gate_q;
  logic [RevisitW-1:0] revisit_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic freeze_q;
  logic freeze_d;

  // A write that would enable no way, or any write in automatic mode, is dropped
  logic way_enable_taken;
  assign way_enable_taken = write_way_enable && !auto_ways_q && wdata[NumWays-1:0] != '0;

  // The automatic controller sets or clears one bit at a time, and it acts
  // only in automatic mode, when software writes are dropped. A way that its
  // drain could not empty gets its bit back, even over a write in the same
  // cycle.
  logic [NumWays-1:0] way_want_d;

  assign way_want_d = (way_enable_taken ? wdata[NumWays-1:0]
      : (way_want_q & ~auto_clear_i) | auto_set_i) | way_restore_i;

  assign freeze_d = write_counter_ctrl ? wdata[CounterFreeze] : freeze_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_disable_q <= 1'b0;
      auto_ways_q <= 1'b0;
      way_want_q <= AllWays;
      low_wm_q <= '0;
      high_wm_q <= '1;
      min_ways_q <= MinWaysW'(1);
      victim_wm_q <= WmW'(VictimWmReset);
      clock_gate_q <= '1;
      revisit_q <= RevisitW'(RevisitReset);
      irq_enable_q <= '0;
      freeze_q <= 1'b0;
    end else begin
      if (write_ctrl) begin
        skip_disable_q <= wdata[CtrlSkipDisable];
        auto_ways_q <= wdata[CtrlAutoWays];
      end
      way_want_q <= way_want_d;
      if (write_low_wm) begin
        low_wm_q <= wdata[WmW-1:0];
      end
      if (write_high_wm) begin
        high_wm_q <= wdata[WmW-1:0];
      end
      if (write_min_ways) begin
        min_ways_q <= wdata[MinWaysW-1:0];
      end
      if (write_victim_wm) begin
        victim_wm_q <= wdata[WmW-1:0];
      end
      if (write_clock_gate) begin
        clock_gate_q <= wdata[NumGates-1:0];
      end
      if (write_revisit) begin
        revisit_q <= wdata[RevisitW-1:0];
      end
      if (write_irq_enable) begin
        irq_enable_q <= wdata[NumIrqs-1:0];
      end
      freeze_q <= freeze_d;
    end
  end

  assign skip_disable_o = skip_disable_q;
  assign way_want_o = way_want_q;
  assign clock_gate_o = clock_gate_q;
  assign revisit_wait_o = revisit_q;
  assign auto_ways_o = auto_ways_q;
  assign low_wm_o = low_wm_q;
  assign high_wm_o = high_wm_q;
  assign min_ways_o = min_ways_q;
  assign victim_wm_o = victim_wm_q;

  // Way control decides whether a flush can start, because it needs to know
  // whether one is already queued or running
  assign flush_request_o = write_ctrl && wdata[CtrlFlush];

  // The counters act at the edge that ends the write, so a read right after
  // it sees the counters settled
  assign counter_freeze_o = freeze_d;
  assign counter_clear_o = write_counter_ctrl && wdata[CounterClear];

  // STATUS.INIT_DONE follows init_done by one cycle, the delay of the REQ
  // link's registered credit that init_done enables
  logic status_init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_init_done_q <= 1'b0;
    end else begin
      status_init_done_q <= init_done_i;
    end
  end

  // Damage left by the walks. Only reset clears WAY_DAMAGED, because only
  // the init walk rewrites a damaged word.
  logic [NumWays-1:0] way_damaged_q;
  logic walk_damaged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_damaged_q  <= '0;
      walk_damaged_q <= 1'b0;
    end else if (passes_done_i) begin
      way_damaged_q  <= way_damaged_q | walk_damaged_i;
      walk_damaged_q <= walk_damaged_i != '0;
    end
  end

  assign way_damaged_o = way_damaged_q;

  //--------------------------------------------------------------------------
  // Error events, registered on arrival

  dhn_pkg::ecc_event_t ecc_q;
  logic mem_err_valid_q;
  logic mem_err_write_q;
  dhn_pkg::resp_err_e mem_err_resp_q;
  logic [LineW-1:0] mem_err_line_q;
  logic mem_err_any;
  logic mem_err_write;
  dhn_pkg::resp_err_e mem_err_resp;
  logic [LineW-1:0] mem_err_line;

  // The lowest port wins when two errors come in one cycle
  always_comb begin
    mem_err_any   = 1'b0;
    mem_err_write = 1'b0;
    mem_err_resp  = dhn_pkg::RespOkay;
    mem_err_line  = '0;
    for (int p = MemErrPorts - 1; p >= 0; p--) begin
      if (mem_err_valid_i[p]) begin
        mem_err_any   = 1'b1;
        mem_err_write = mem_err_write_i[p];
        mem_err_resp  = mem_err_resp_i[p];
        mem_err_line  = mem_err_line_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= '0;
      mem_err_valid_q <= 1'b0;
      mem_err_write_q <= 1'b0;
      mem_err_resp_q <= dhn_pkg::RespOkay;
      mem_err_line_q <= '0;
    end else begin
      ecc_q <= ecc_event_i;
      mem_err_valid_q <= mem_err_any;
      if (mem_err_any) begin
        mem_err_write_q <= mem_err_write;
        mem_err_resp_q  <= mem_err_resp;
        mem_err_line_q  <= mem_err_line;
      end
    end
  end

  // Write errors from either port raise WB_ERR, even the one not logged
  logic wb_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_err_q <= 1'b0;
    end else begin
      wb_err_q <= (mem_err_valid_i & mem_err_write_i) != '0;
    end
  end

  //--------------------------------------------------------------------------
  // Interrupts

  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_set;
  logic irq_q;

  always_comb begin
    irq_set = '0;
    irq_set[IrqEccCorr] = ecc_q.valid && !ecc_q.uncorrectable;
    irq_set[IrqEccUncorr] = ecc_q.valid && ecc_q.uncorrectable;
    irq_set[IrqWbErr] = wb_err_q;
    irq_set[IrqFlushDone] = flush_done_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~(write_irq_status ? wdata[NumIrqs-1:0] : '0)) | irq_set;
      irq_q <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  assign irq_o = irq_q;

  //--------------------------------------------------------------------------
  // Filter ECC log and counts

  typedef struct packed {
    logic valid;
    logic uncorrectable;
    logic wide;
    logic [WayW-1:0] way;
    logic [15:0] set;
  } ecc_record_t;

  ecc_record_t ecc_log_q;
  logic ecc_log_take;
  logic [EccCountW-1:0] ecc_corr_q;
  logic [EccCountW-1:0] ecc_uncorr_q;
  logic ecc_log_cleared;

  assign ecc_log_cleared = write_ecc_log && wdata[0];
  assign ecc_log_take = ecc_q.valid
      && (!ecc_log_q.valid || ecc_log_cleared || (ecc_q.uncorrectable && !ecc_log_q.uncorrectable));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_log_q <= '0;
    end else if (ecc_log_take) begin
      ecc_log_q.valid <= 1'b1;
      ecc_log_q.uncorrectable <= ecc_q.uncorrectable;
      ecc_log_q.wide <= ecc_q.wide;
      ecc_log_q.way <= ecc_q.wide ? ecc_q.way : '0;
      ecc_log_q.set <= ecc_q.set;
    end else if (ecc_log_cleared) begin
      ecc_log_q <= '0;
    end
  end

  // A detection in the cycle of a clearing write is counted after the clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corr_q   <= '0;
      ecc_uncorr_q <= '0;
    end else begin
      if (write_ecc_corr) begin
        ecc_corr_q <= EccCountW'(irq_set[IrqEccCorr]);
      end else if (irq_set[IrqEccCorr] && ecc_corr_q != '1) begin
        ecc_corr_q <= ecc_corr_q + 1'b1;
      end
      if (write_ecc_uncorr) begin
        ecc_uncorr_q <= EccCountW'(irq_set[IrqEccUncorr]);
      end else if (irq_set[IrqEccUncorr] && ecc_uncorr_q != '1) begin
        ecc_uncorr_q <= ecc_uncorr_q + 1'b1;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Memory error log

  logic mem_log_valid_q;
  logic mem_log_write_q;
  dhn_pkg::resp_err_e mem_log_resp_q;
  logic [PaW-1:0] mem_log_addr_q;
  logic mem_log_cleared;

  assign mem_log_cleared = write_mem_log && wdata[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_log_valid_q <= 1'b0;
      mem_log_write_q <= 1'b0;
      mem_log_resp_q  <= dhn_pkg::RespOkay;
      mem_log_addr_q  <= '0;
    end else if (mem_err_valid_q && (!mem_log_valid_q || mem_log_cleared)) begin
      mem_log_valid_q <= 1'b1;
      mem_log_write_q <= mem_err_write_q;
      mem_log_resp_q  <= mem_err_resp_q;
      mem_log_addr_q  <= {mem_err_line_q, slice_id_i, dhn_pkg::LineOffW'(0)};
    end else if (mem_log_cleared) begin
      mem_log_valid_q <= 1'b0;
      mem_log_write_q <= 1'b0;
      mem_log_resp_q  <= dhn_pkg::RespOkay;
      mem_log_addr_q  <= '0;
    end
  end

  //--------------------------------------------------------------------------
  // Error injection

  logic inject_arm_q;
  logic inject_wide_q;
  logic inject_double_q;
  logic inject_valid_q;
  logic inject_write_taken;
  logic inject_arm_write;

  // Every write is dropped while armed, because the pipeline already holds
  // the armed kind and can neither give it back nor change it
  assign inject_write_taken = write_inject && !inject_arm_q;
  assign inject_arm_write   = inject_write_taken && wdata[InjectArm];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_arm_q <= 1'b0;
      inject_wide_q <= 1'b0;
      inject_double_q <= 1'b0;
      inject_valid_q <= 1'b0;
    end else begin
      inject_valid_q <= inject_arm_write;
      if (inject_write_taken) begin
        inject_wide_q   <= wdata[InjectWide];
        inject_double_q <= wdata[InjectDouble];
      end
      if (inject_arm_write || inject_valid_q) begin
        inject_arm_q <= 1'b1;
      end else if (inject_done_i) begin
        inject_arm_q <= 1'b0;
      end
    end
  end

  assign inject_valid_o  = inject_valid_q;
  assign inject_wide_o   = inject_wide_q;
  assign inject_double_o = inject_double_q;

  //--------------------------------------------------------------------------
  // Read decode, in the first access cycle

  logic [DataW-1:0] read_data;
  logic mapped;
  logic counter_hit;

  assign counter_hit = reg_addr >= RegCounterFirst && reg_addr <= RegCounterLast;
  assign counter_index_o = CounterIdxW'(reg_addr[9:3] - RegCounterFirst[9:3]);
  assign counter_high_o = reg_addr[2];

  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    case (reg_addr)
      RegId: read_data = IdValue;
      RegBuild0: read_data = Build0;
      RegBuild1: read_data = Build1;
      RegCtrl: begin
        read_data[CtrlSkipDisable] = skip_disable_q;
        read_data[CtrlAutoWays] = auto_ways_q;
      end
      RegStatus: begin
        read_data[4:0] = {
          walk_damaged_q, way_init_busy_i, drain_busy_i, flush_busy_i, status_init_done_q
        };
      end
      RegWayEnable: read_data[NumWays-1:0] = way_want_q;
      RegWayStatus: begin
        read_data[NumWays-1:0] = way_enable_i;
        read_data[16+:NumWays] = way_draining_i;
      end
      RegWayPower: begin
        read_data[NumWays-1:0] = way_power_off_i;
        read_data[16+:NumWays] = way_power_good_i;
      end
      RegWayDamaged: read_data[NumWays-1:0] = way_damaged_q;
      RegLowWm: read_data[WmW-1:0] = low_wm_q;
      RegHighWm: read_data[WmW-1:0] = high_wm_q;
      RegMinWays: read_data[MinWaysW-1:0] = min_ways_q;
      RegOccupancy: read_data[OccupancyW-1:0] = occupancy_i;
      RegClockGate: read_data[NumGates-1:0] = clock_gate_q;
      RegRevisitWait: read_data[RevisitW-1:0] = revisit_q;
      RegVictimWm: read_data[WmW-1:0] = victim_wm_q;
      RegIrqStatus: read_data[NumIrqs-1:0] = irq_status_q;
      RegIrqEnable: read_data[NumIrqs-1:0] = irq_enable_q;
      RegEccLog: begin
        read_data[0] = ecc_log_q.valid;
        read_data[1] = ecc_log_q.uncorrectable;
        read_data[2] = ecc_log_q.wide;
        read_data[7:4] = ecc_log_q.way;
        read_data[31:16] = ecc_log_q.set;
      end
      RegEccCorrCount: read_data = ecc_corr_q;
      RegEccUncorrCount: read_data = ecc_uncorr_q;
      RegEccInject: read_data[2:0] = {inject_double_q, inject_wide_q, inject_arm_q};
      RegMemErrLog: read_data[3:0] = {mem_log_resp_q, mem_log_write_q, mem_log_valid_q};
      RegMemErrAddrLo: read_data = mem_log_addr_q[31:0];
      RegMemErrAddrHi: read_data[PaW-33:0] = mem_log_addr_q[PaW-1:32];
      RegCounterCtrl: read_data[CounterFreeze] = freeze_q;
      default: begin
        if (counter_hit) begin
          read_data = counter_data_i;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  logic [DataW-1:0] rdata_q;
  logic slverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end else if (capture) begin
      rdata_q  <= apb_req_i.write ? '0 : read_data;
      slverr_q <= !mapped;
    end else begin
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.rdata = rdata_q;
    apb_rsp_o.ready = ready_q;
    apb_rsp_o.slverr = slverr_q;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Completer checks of the requester's protocol
  a_enable_after_setup: assert property (apb_req_i.sel && apb_req_i.enable
      |-> $past(apb_req_i.sel));
  a_access_stable: assert property (apb_req_i.sel && apb_req_i.enable |->
      $stable(apb_req_i.addr) && $stable(apb_req_i.write) && $stable(apb_req_i.wdata));

  // Own behaviour
  a_ready_in_access: assert property (ready_q |-> apb_req_i.sel && apb_req_i.enable);
  a_slverr_in_access: assert property (slverr_q |-> apb_req_i.sel && apb_req_i.enable);
  a_inject_pulse: assert property (inject_valid_o |=> !inject_valid_o || $past(inject_arm_write));
  a_inject_armed: assert property (inject_valid_o |-> inject_arm_q);
  a_inject_kind_held: assert property (inject_arm_q |=>
      $stable(inject_wide_q) && $stable(inject_double_q));
  for (genvar p = 0; p < MemErrPorts; p++) begin : g_mem_err
    a_mem_err_resp: assert property (mem_err_valid_i[p] |->
        mem_err_resp_i[p] inside {dhn_pkg::RespSlvErr, dhn_pkg::RespDecErr});
  end
  a_irq_follows: assert property (irq_o == $past((irq_status_q & irq_enable_q) != '0));
  a_way_want_nonzero: assert property (way_want_q != '0);
  a_auto_only: assert property ((auto_clear_i | auto_set_i) != '0 |-> auto_ways_q);
  a_damaged_only_at_pass_end: assert property ((way_damaged_q & ~$past(way_damaged_q)) == '0
      || $past(passes_done_i));
  a_restore_kept: assert property (way_restore_i != '0
      |=> (way_want_q & $past(way_restore_i)) == $past(way_restore_i));
  // verilog_format: on
`endif

endmodule
