// Power and maintenance. Software reaches the slice through the APB register
// block, and after reset the walk engine initializes the filter before the
// slice takes requests. Way control turns filter ways off and on, the event
// counters measure the slice, and the clock-gate enables stop idle units.
module dhn_pm #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type apb_req_t = dhn_pkg::apb_req_t,
    parameter type apb_rsp_t = dhn_pkg::apb_rsp_t,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned NumClasses = dhn_pkg::NumReqClasses,
    localparam int unsigned AcceptPorts = dhn_pm_pkg::NumAcceptPorts,
    localparam int unsigned MemErrPorts = dhn_pm_pkg::NumMemErrPorts,
    localparam int unsigned UnitGates = dhn_pm_pkg::NumUnitGates,
    localparam int unsigned LineW = dhn_pkg::LineW
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         test_en_i,
    input logic [dhn_pkg::SliceIdW-1:0] slice_id_i,

    // APB
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     irq_o,

    // Walks into the pipeline
    output logic               walk_valid_o,
    output dhn_pkg::walk_req_t walk_o,
    input  logic               walk_ready_i,
    output logic               init_done_o,

    // Filter ways
    output logic [NumWays-1:0] way_enable_o,
    output logic [NumWays-1:0] way_draining_o,
    output logic [NumWays-1:0] way_power_off_o,
    input  logic [NumWays-1:0] way_power_good_i,

    // Region filter
    output logic skip_disable_o,

    // Error injection
    output logic inject_valid_o,
    output logic inject_wide_o,
    output logic inject_double_o,
    input  logic inject_done_i,

    // Pipeline events
    input dhn_pkg::ecc_event_t  ecc_event_i,
    input dhn_pkg::pipe_event_t pipe_event_i,
    input logic                 entry_alloc_i,
    input logic                 entry_free_i,

    // Events of the other units
    input logic                [AcceptPorts-1:0] accept_valid_i,
    input dhn_pkg::req_class_e                   accept_class_i[AcceptPorts],
    input logic                [ NumClasses-1:0] no_pipe_i,
    input logic                                  snoop_sent_i,
    input logic                                  retry_ack_i,
    input logic                                  credit_grant_i,
    input logic                                  bi_alloc_i,
    input logic                                  dat_out_i,
    input logic                                  mem_read_i,
    input logic                                  mem_write_i,

    // Memory errors
    input logic               [MemErrPorts-1:0] mem_err_valid_i,
    input logic               [MemErrPorts-1:0] mem_err_write_i,
    input dhn_pkg::resp_err_e                   mem_err_resp_i [MemErrPorts],
    input logic               [      LineW-1:0] mem_err_line_i [MemErrPorts],

    // Clock gates of the ALU and the I/O ports
    input  logic [UnitGates-1:0] cg_work_i,
    output logic [UnitGates-1:0] cg_enable_o
);

  import dhn_pm_pkg::*;

  localparam int unsigned OccupancyW = $clog2(CFG.NumSets * CFG.NumWays + 1);

  // Power-good synchronizer
  logic [NumWays-1:0] power_good;

  dhn_sync #(
      .Width(NumWays)
  ) u_power_good_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (way_power_good_i),
      .q_o   (power_good)
  );

  // Registers
  logic [NumWays-1:0] way_want;
  logic [NumGates-1:0] clock_gate;
  logic counter_freeze;
  logic counter_clear;
  logic drain_busy;
  logic way_init_busy;
  logic [OccupancyW-1:0] occupancy;
  logic [CounterIdxW-1:0] counter_index;
  logic counter_high;
  logic [dhn_pkg::ApbDataW-1:0] counter_data;

  dhn_pm_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_id_i      (slice_id_i),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .irq_o           (irq_o),
      .skip_disable_o  (skip_disable_o),
      .way_want_o      (way_want),
      .clock_gate_o    (clock_gate),
      .counter_freeze_o(counter_freeze),
      .counter_clear_o (counter_clear),
      .init_done_i     (init_done_o),
      .drain_busy_i    (drain_busy),
      .way_init_busy_i (way_init_busy),
      .way_enable_i    (way_enable_o),
      .way_draining_i  (way_draining_o),
      .way_power_off_i (way_power_off_o),
      .way_power_good_i(power_good),
      .occupancy_i     (occupancy),
      .counter_index_o (counter_index),
      .counter_high_o  (counter_high),
      .counter_data_i  (counter_data),
      .ecc_event_i     (ecc_event_i),
      .mem_err_valid_i (mem_err_valid_i),
      .mem_err_write_i (mem_err_write_i),
      .mem_err_resp_i  (mem_err_resp_i),
      .mem_err_line_i  (mem_err_line_i),
      .inject_valid_o  (inject_valid_o),
      .inject_wide_o   (inject_wide_o),
      .inject_double_o (inject_double_o),
      .inject_done_i   (inject_done_i)
  );

  // Walk engine, on its own gated clock
  logic walk_clk;
  logic walk_work;
  logic walk_clock_on_q;
  logic way_init_valid;
  logic [NumWays-1:0] way_init_ways;
  logic way_init_ready;
  logic way_init_done;

  dhn_clock_gate u_walk_gate (
      .clk_i    (clk_i),
      .en_i     (walk_clock_on_q),
      .test_en_i(test_en_i),
      .clk_o    (walk_clk)
  );

  dhn_pm_walk #(
      .CFG(CFG)
  ) u_walk (
      .clk_i           (walk_clk),
      .rst_ni          (rst_ni),
      .power_good_i    (power_good == '1),
      .way_init_valid_i(way_init_valid),
      .way_init_ways_i (way_init_ways),
      .way_init_ready_o(way_init_ready),
      .way_init_done_o (way_init_done),
      .walk_valid_o    (walk_valid_o),
      .walk_o          (walk_o),
      .walk_ready_i    (walk_ready_i),
      .init_done_o     (init_done_o),
      .work_o          (walk_work)
  );

  // Way control
  dhn_pm_ways #(
      .CFG(CFG)
  ) u_ways (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_o),
      .want_i          (way_want),
      .power_good_i    (power_good),
      .way_init_valid_o(way_init_valid),
      .way_init_ways_o (way_init_ways),
      .way_init_ready_i(way_init_ready && walk_clock_on_q),
      .way_init_done_i (way_init_done),
      .way_enable_o    (way_enable_o),
      .way_draining_o  (way_draining_o),
      .way_power_off_o (way_power_off_o),
      .drain_busy_o    (drain_busy),
      .way_init_busy_o (way_init_busy),
      .entry_alloc_i   (entry_alloc_i),
      .entry_free_i    (entry_free_i),
      .occupancy_o     (occupancy)
  );

  // Event counters
  dhn_pm_counters #(
      .CFG(CFG)
  ) u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .freeze_i      (counter_freeze),
      .clear_i       (counter_clear),
      .accept_valid_i(accept_valid_i),
      .accept_class_i(accept_class_i),
      .no_pipe_i     (no_pipe_i),
      .pipe_event_i  (pipe_event_i),
      .snoop_sent_i  (snoop_sent_i),
      .retry_ack_i   (retry_ack_i),
      .credit_grant_i(credit_grant_i),
      .bi_alloc_i    (bi_alloc_i),
      .dat_out_i     (dat_out_i),
      .mem_read_i    (mem_read_i),
      .mem_write_i   (mem_write_i),
      .read_index_i  (counter_index),
      .read_high_i   (counter_high),
      .read_data_o   (counter_data)
  );

  // Clock-gate enables, registered so that each gate opens the cycle after
  // its unit reports work. A CLOCK_GATE bit of 0 keeps the clock running.
  logic [UnitGates-1:0] cg_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cg_enable_q <= '1;
      walk_clock_on_q <= 1'b1;
    end else begin
      cg_enable_q <= ~clock_gate[UnitGates-1:0] | cg_work_i;
      walk_clock_on_q <= !clock_gate[GateWalk] || walk_work;
    end
  end

  assign cg_enable_o = cg_enable_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // The walk engine must see every handshake it takes part in
  a_walk_clocked: assert property (walk_valid_o && walk_ready_i |-> walk_clock_on_q || test_en_i);
  a_init_clocked: assert property (!init_done_o |-> walk_clock_on_q || test_en_i);
  a_way_state_disjoint: assert property ((way_enable_o & (way_draining_o | way_power_off_o)) == '0
      && (way_draining_o & way_power_off_o) == '0);
  // verilog_format: on
`endif

endmodule
