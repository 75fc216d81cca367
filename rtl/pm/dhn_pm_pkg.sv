// Power and maintenance register map and event numbering
package dhn_pm_pkg;

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild0 = 12'h004;
  localparam logic [11:0] RegBuild1 = 12'h008;
  localparam logic [11:0] RegCtrl = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegWayEnable = 12'h020;
  localparam logic [11:0] RegWayStatus = 12'h024;
  localparam logic [11:0] RegWayPower = 12'h028;
  localparam logic [11:0] RegWayDamaged = 12'h02C;
  localparam logic [11:0] RegLowWm = 12'h030;
  localparam logic [11:0] RegHighWm = 12'h034;
  localparam logic [11:0] RegMinWays = 12'h038;
  localparam logic [11:0] RegOccupancy = 12'h03C;
  localparam logic [11:0] RegClockGate = 12'h040;
  localparam logic [11:0] RegRevisitWait = 12'h044;
  localparam logic [11:0] RegVictimWm = 12'h048;
  localparam logic [11:0] RegIrqStatus = 12'h050;
  localparam logic [11:0] RegIrqEnable = 12'h054;
  localparam logic [11:0] RegEccLog = 12'h060;
  localparam logic [11:0] RegEccCorrCount = 12'h064;
  localparam logic [11:0] RegEccUncorrCount = 12'h068;
  localparam logic [11:0] RegEccInject = 12'h06C;
  localparam logic [11:0] RegMemErrLog = 12'h070;
  localparam logic [11:0] RegMemErrAddrLo = 12'h074;
  localparam logic [11:0] RegMemErrAddrHi = 12'h078;
  localparam logic [11:0] RegCounterCtrl = 12'h080;
  localparam logic [11:0] RegCounterFirst = 12'h100;
  localparam logic [11:0] RegCounterLast = 12'h264;

  localparam logic [31:0] IdValue = 32'h44484E00;

  // Field positions
  localparam int unsigned CtrlFlush = 0;
  localparam int unsigned CtrlSkipDisable = 1;
  localparam int unsigned CtrlAutoWays = 2;

  localparam int unsigned IrqEccCorr = 0;
  localparam int unsigned IrqEccUncorr = 1;
  localparam int unsigned IrqWbErr = 2;
  localparam int unsigned IrqFlushDone = 3;
  localparam int unsigned NumIrqs = 4;

  localparam int unsigned InjectArm = 0;
  localparam int unsigned InjectWide = 1;
  localparam int unsigned InjectDouble = 2;

  localparam int unsigned CounterFreeze = 0;
  localparam int unsigned CounterClear = 1;

  localparam int unsigned WmW = 16;
  localparam int unsigned MinWaysW = 5;
  localparam int unsigned EccCountW = 32;
  localparam int unsigned RevisitW = 16;
  localparam int unsigned RevisitReset = 64;

  // Cycles without a victim before the automatic controller may drain a way
  localparam int unsigned VictimWindow = 4096;
  localparam int unsigned VictimWindowW = $clog2(VictimWindow + 1);
  localparam int unsigned VictimWmReset = 16;

  // Clock gates in CLOCK_GATE bit order: the ALU, I/O ports 0 and 1, whose
  // enables leave dhn_pm, and then the walk engine and the BI tracker, which
  // share one bit
  localparam int unsigned GateWalk = 3;
  localparam int unsigned NumGates = 4;
  localparam int unsigned NumUnitGates = 3;
  localparam int unsigned NumGatedUnits = 5;

  // Event sources: request admission from ingress and the two I/O ports, and
  // memory errors from the POC and the BI tracker
  localparam int unsigned NumAcceptPorts = 3;
  localparam int unsigned NumMemErrPorts = 2;

  // Event counters
  localparam int unsigned NumCounters = 45;
  localparam int unsigned CounterIdxW = $clog2(NumCounters);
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
  localparam int unsigned CntGated = 40;

  // Stored word widths, as counted by the bit counters
  function automatic int unsigned wide_code_w(dhn_pkg::dhn_cfg_t cfg);
    return dhn_pkg::dir_payload_w(cfg) + dhn_pkg::secded_check_w(dhn_pkg::dir_payload_w(cfg));
  endfunction

  function automatic int unsigned narrow_code_w(dhn_pkg::dhn_cfg_t cfg);
    return dhn_pkg::narrow_payload_w(cfg) + dhn_pkg::secded_check_w(dhn_pkg::narrow_payload_w(cfg));
  endfunction

endpackage
