// Functional coverage of power and maintenance: walks, automatic ways,
// injection and the register block
module dhn_cover_pm #(
    parameter type apb_req_t = dhn_pkg::apb_req_t,
    parameter type apb_rsp_t = dhn_pkg::apb_rsp_t
) (
    input logic                clk_i,
    input logic                rst_ni,
    input apb_req_t            apb_req_i,
    input apb_rsp_t            apb_rsp_i,
    input logic                start_fire_i,
    input dhn_pkg::walk_kind_e start_kind_i,
    input logic                walk_done_i,
    input logic                init_done_i,
    input logic                accept_i,
    input logic                auto_clear_i,
    input logic                auto_set_i,
    input logic                inject_valid_i,
    input logic                inject_wide_i,
    input logic                inject_double_i,
    input logic                inject_done_i
);

  import dhn_pkg::*;

  typedef enum logic [1:0] {
    WalkQuiet,
    WalkTraffic,
    WalkReset
  } walk_condition_e;

  typedef enum logic [4:0] {
    RegId,
    RegBuild0,
    RegBuild1,
    RegCtrl,
    RegStatus,
    RegWayEnable,
    RegWayStatus,
    RegWayPower,
    RegLowWm,
    RegHighWm,
    RegMinWays,
    RegOccupancy,
    RegClockGate,
    RegRevisitWait,
    RegVictimWm,
    RegIrqStatus,
    RegIrqEnable,
    RegEccLog,
    RegEccCorrCount,
    RegEccUncorrCount,
    RegEccInject,
    RegMemErrLog,
    RegMemErrAddrLo,
    RegMemErrAddrHi,
    RegCounterCtrl,
    RegCounterLow,
    RegCounterHigh,
    RegUnmapped
  } register_e;

  // Word address to register, as in the register map
  function automatic register_e register_of(logic [ApbAddrW-1:0] addr);
    logic [ApbAddrW-3:0] word = addr[ApbAddrW-1:2];
    if (word >= 'h40 && word <= 'h99) return word[0] ? RegCounterHigh : RegCounterLow;
    case (word)
      'h00: return RegId;
      'h01: return RegBuild0;
      'h02: return RegBuild1;
      'h04: return RegCtrl;
      'h05: return RegStatus;
      'h08: return RegWayEnable;
      'h09: return RegWayStatus;
      'h0A: return RegWayPower;
      'h0C: return RegLowWm;
      'h0D: return RegHighWm;
      'h0E: return RegMinWays;
      'h0F: return RegOccupancy;
      'h10: return RegClockGate;
      'h11: return RegRevisitWait;
      'h12: return RegVictimWm;
      'h14: return RegIrqStatus;
      'h15: return RegIrqEnable;
      'h18: return RegEccLog;
      'h19: return RegEccCorrCount;
      'h1A: return RegEccUncorrCount;
      'h1B: return RegEccInject;
      'h1C: return RegMemErrLog;
      'h1D: return RegMemErrAddrLo;
      'h1E: return RegMemErrAddrHi;
      'h20: return RegCounterCtrl;
      default: return RegUnmapped;
    endcase
  endfunction

  covergroup cg_walk with function sample (dhn_pkg::walk_kind_e kind, walk_condition_e condition);
    cp_kind: coverpoint kind {
      bins init = {WalkInit};
      bins flush = {WalkFlush};
      bins drain = {WalkDrain};
      bins way_init = {WalkWayInit};
    }
    cp_condition: coverpoint condition {
      bins quiet = {WalkQuiet}; bins traffic = {WalkTraffic}; bins reset = {WalkReset};
    }
    x_kind_condition: cross cp_kind, cp_condition;
  endgroup

  covergroup cg_auto_ways with function sample (logic enable);
    cp_change: coverpoint enable {bins shutdown = {1'b0}; bins re_enable = {1'b1};}
  endgroup

  covergroup cg_inject with function sample (logic wide, logic uncorrectable);
    cp_array: coverpoint wide {bins narrow = {1'b0}; bins wide = {1'b1};}
    cp_error: coverpoint uncorrectable {bins single = {1'b0}; bins double = {1'b1};}
    x_array_error: cross cp_array, cp_error;
  endgroup

  covergroup cg_register with function sample (register_e name, logic write, logic error);
    cp_register: coverpoint name {
      bins id = {RegId};
      bins build0 = {RegBuild0};
      bins build1 = {RegBuild1};
      bins ctrl = {RegCtrl};
      bins status = {RegStatus};
      bins way_enable = {RegWayEnable};
      bins way_status = {RegWayStatus};
      bins way_power = {RegWayPower};
      bins low_wm = {RegLowWm};
      bins high_wm = {RegHighWm};
      bins min_ways = {RegMinWays};
      bins occupancy = {RegOccupancy};
      bins clock_gate = {RegClockGate};
      bins revisit_wait = {RegRevisitWait};
      bins victim_wm = {RegVictimWm};
      bins irq_status = {RegIrqStatus};
      bins irq_enable = {RegIrqEnable};
      bins ecc_log = {RegEccLog};
      bins ecc_corr_count = {RegEccCorrCount};
      bins ecc_uncorr_count = {RegEccUncorrCount};
      bins ecc_inject = {RegEccInject};
      bins mem_err_log = {RegMemErrLog};
      bins mem_err_addr_lo = {RegMemErrAddrLo};
      bins mem_err_addr_hi = {RegMemErrAddrHi};
      bins counter_ctrl = {RegCounterCtrl};
      bins counter_low = {RegCounterLow};
      bins counter_high = {RegCounterHigh};
      bins unmapped = {RegUnmapped};
    }
    cp_access: coverpoint write {bins read = {1'b0}; bins write = {1'b1};}
    cp_error: coverpoint error {bins okay = {1'b0}; bins pslverr = {1'b1};}
    x_register_access: cross cp_register, cp_access;
    x_access_error: cross cp_access, cp_error;
  endgroup

  cg_walk walk_cg = new;
  cg_auto_ways auto_ways_cg = new;
  cg_inject inject_cg = new;
  cg_register register_cg = new;

  // The init walk runs from reset until init_done, the others from their
  // start to walk_done. A reset ends whichever is running. An injection is
  // armed by a pulse and done when its word is written, so we keep its kind.
  logic running = 1'b0;
  logic traffic;
  logic inject_wide_q;
  logic inject_double_q;
  logic init_seen;
  dhn_pkg::walk_kind_e kind;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (running) walk_cg.sample(kind, WalkReset);
      running = 1'b0;
      traffic = 1'b0;
      init_seen = 1'b0;
      kind = WalkInit;
    end else begin
      if (!init_seen) begin
        init_seen = 1'b1;
        running = !init_done_i;
        kind = WalkInit;
      end else if (running && kind == WalkInit && init_done_i) begin
        walk_cg.sample(WalkInit, traffic ? WalkTraffic : WalkQuiet);
        running = 1'b0;
      end else if (running && kind != WalkInit && walk_done_i) begin
        walk_cg.sample(kind, traffic ? WalkTraffic : WalkQuiet);
        running = 1'b0;
      end
      if (start_fire_i) begin
        running = 1'b1;
        traffic = 1'b0;
        kind = start_kind_i;
      end
      if (running && accept_i) traffic = 1'b1;

      if (auto_clear_i) auto_ways_cg.sample(1'b0);
      if (auto_set_i) auto_ways_cg.sample(1'b1);
      if (inject_done_i) inject_cg.sample(inject_wide_q, inject_double_q);
      if (inject_valid_i) begin
        inject_wide_q = inject_wide_i;
        inject_double_q = inject_double_i;
      end
      if (apb_req_i.sel && apb_req_i.enable && apb_rsp_i.ready) begin
        register_cg.sample(register_of(apb_req_i.addr), apb_req_i.write, apb_rsp_i.slverr);
      end
    end
  end

endmodule
