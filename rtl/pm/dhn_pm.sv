// Power and maintenance. Software reaches the slice through the APB register
// block, and after reset the walk engine initializes the filter before the
// slice takes requests. Way control drains, powers off and brings back filter
// ways and queues the walks, the event counters measure the slice, and the
// clock gates stop idle units, the walk engine and the BI tracker among them.
module dhn_pm #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type apb_req_t = dhn_pkg::apb_req_t,
    parameter type apb_rsp_t = dhn_pkg::apb_rsp_t,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned NumClasses = dhn_pkg::NumReqClasses,
    localparam int unsigned AcceptPorts = dhn_pm_pkg::NumAcceptPorts,
    localparam int unsigned MemErrPorts = dhn_pm_pkg::NumMemErrPorts,
    localparam int unsigned UnitGates = dhn_pm_pkg::NumUnitGates,
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned SetW = dhn_pkg::set_w(CFG),
    localparam int unsigned QueueSlots = CFG.NumBanks * CFG.WriteQueueDepth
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
    output logic                                walk_valid_o,
    output dhn_pkg::walk_req_t                  walk_o,
    input  logic                                walk_ready_i,
    input  logic                                walk_done_valid_i,
    input  logic               [      SetW-1:0] walk_done_set_i,
    input  logic               [   NumWays-1:0] walk_done_remaining_i,
    input  logic               [   NumWays-1:0] walk_done_held_i,
    input  logic               [   NumWays-1:0] walk_done_damaged_i,
    input  logic               [QueueSlots-1:0] queue_slots_i,
    output logic                                init_done_o,

    // Back-invalidation tracker, on its own gated clock
    input  logic [CFG.BiEntries-1:0] bi_valid_i,
    input  logic                     bi_free_i,
    input  logic                     bi_wake_i,
    output logic                     bi_clk_o,

    // Filter ways. Enabled ways are looked up, and draining ones among them
    // take no allocations and are never victims.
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

  logic [NumGatedUnits-1:0] gated;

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
  logic flush_request;
  logic flush_busy;
  logic flush_done;
  logic [RevisitW-1:0] revisit_wait;
  logic auto_ways;
  logic [WmW-1:0] low_wm;
  logic [WmW-1:0] high_wm;
  logic [MinWaysW-1:0] min_ways;
  logic [WmW-1:0] victim_wm;
  logic [NumWays-1:0] auto_clear;
  logic [NumWays-1:0] auto_set;
  logic [NumWays-1:0] way_restore;
  logic passes_done;
  logic [NumWays-1:0] damaged;
  logic [NumWays-1:0] way_damaged;
  logic [NumWays-1:0] status_enabled;
  logic [NumWays-1:0] status_draining;
  logic counter_freeze;
  logic counter_clear;
  logic drain_busy;
  logic way_init_busy;
  logic [OccupancyW-1:0] occupancy;
  logic [CounterIdxW-1:0] counter_index;
  logic counter_high;
  logic [dhn_pkg::ApbDataW-1:0] counter_data;
  logic init_done_q;
  logic walk_init_done;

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
      .flush_request_o (flush_request),
      .way_want_o      (way_want),
      .clock_gate_o    (clock_gate),
      .counter_freeze_o(counter_freeze),
      .counter_clear_o (counter_clear),
      .revisit_wait_o  (revisit_wait),
      .auto_ways_o     (auto_ways),
      .low_wm_o        (low_wm),
      .high_wm_o       (high_wm),
      .min_ways_o      (min_ways),
      .victim_wm_o     (victim_wm),
      .auto_clear_i    (auto_clear),
      .auto_set_i      (auto_set),
      .way_restore_i   (way_restore),
      .passes_done_i   (passes_done),
      .walk_damaged_i  (damaged),
      .way_damaged_o   (way_damaged),
      .init_done_i     (init_done_q),
      .flush_busy_i    (flush_busy),
      .flush_done_i    (flush_done),
      .drain_busy_i    (drain_busy),
      .way_init_busy_i (way_init_busy),
      .way_enable_i    (status_enabled),
      .way_draining_i  (status_draining),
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
  logic start_valid;
  dhn_pkg::walk_kind_e start_kind;
  logic [NumWays-1:0] start_ways;
  logic start_ready;
  logic [NumWays-1:0] pass_ways;
  logic walk_done;

  // Pass results and the tracker's free flag come out of F5 logic, so they
  // are registered here before the walk engine acts on them
  logic done_valid_q;
  logic [SetW-1:0] done_set_q;
  logic [NumWays-1:0] done_remaining_q;
  logic [NumWays-1:0] done_held_q;
  logic [NumWays-1:0] done_damaged_q;
  logic bi_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_set_q <= '0;
      done_remaining_q <= '0;
      done_held_q <= '0;
      done_damaged_q <= '0;
      bi_free_q <= 1'b0;
    end else begin
      done_valid_q <= walk_done_valid_i;
      done_set_q <= walk_done_set_i;
      done_remaining_q <= walk_done_remaining_i;
      done_held_q <= walk_done_held_i;
      done_damaged_q <= walk_done_damaged_i;
      bi_free_q <= bi_free_i;
    end
  end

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
      .start_valid_i   (start_valid),
      .start_kind_i    (start_kind),
      .start_ways_i    (start_ways),
      .start_ready_o   (start_ready),
      .pass_ways_i     (pass_ways),
      .revisit_wait_i  (revisit_wait),
      .bi_free_i       (bi_free_q),
      .walk_valid_o    (walk_valid_o),
      .walk_o          (walk_o),
      .walk_ready_i    (walk_ready_i),
      .done_valid_i    (done_valid_q),
      .done_set_i      (done_set_q),
      .done_remaining_i(done_remaining_q),
      .done_held_i     (done_held_q),
      .done_damaged_i  (done_damaged_q),
      .queue_slots_i   (queue_slots_i),
      .bi_valid_i      (bi_valid_i),
      .passes_done_o   (passes_done),
      .damaged_o       (damaged),
      .walk_done_o     (walk_done),
      .init_done_o     (walk_init_done),
      .work_o          (walk_work)
  );

  // The slice opens from a flop of its own, a cycle after the walk engine
  // ends, because the engine's flop also fans out to way control and left
  // too little of the output budget. STATUS.INIT_DONE follows the same flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= walk_init_done;
    end
  end

  assign init_done_o = init_done_q;

  // Way control and the walk queue
  logic settled;
  logic [NumWays-1:0] ways_drained;
  logic [NumWays-1:0] ways_enabled;

  dhn_pm_ways #(
      .CFG(CFG)
  ) u_ways (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (walk_init_done),
      .want_i           (way_want),
      .power_good_i     (power_good),
      .flush_request_i  (flush_request),
      .start_valid_o    (start_valid),
      .start_kind_o     (start_kind),
      .start_ways_o     (start_ways),
      .start_ready_i    (start_ready && walk_clock_on_q),
      .pass_ways_o      (pass_ways),
      .passes_done_i    (passes_done),
      .damaged_i        (damaged),
      .walk_done_i      (walk_done),
      .way_restore_o    (way_restore),
      .way_enable_o     (way_enable_o),
      .way_draining_o   (way_draining_o),
      .way_power_off_o  (way_power_off_o),
      .status_enabled_o (status_enabled),
      .status_draining_o(status_draining),
      .flush_busy_o     (flush_busy),
      .drain_busy_o     (drain_busy),
      .way_init_busy_o  (way_init_busy),
      .settled_o        (settled),
      .flush_done_o     (flush_done),
      .ways_drained_o   (ways_drained),
      .ways_enabled_o   (ways_enabled),
      .entry_alloc_i    (entry_alloc_i),
      .entry_free_i     (entry_free_i),
      .occupancy_o      (occupancy)
  );

  // Automatic way control
  dhn_pm_auto #(
      .CFG(CFG)
  ) u_auto (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .auto_i     (auto_ways),
      .settled_i  (settled),
      .want_i     (way_want),
      .damaged_i  (way_damaged),
      .occupancy_i(occupancy),
      .low_wm_i   (low_wm),
      .high_wm_i  (high_wm),
      .min_ways_i (min_ways),
      .victim_wm_i(victim_wm),
      .victim_i   (pipe_event_i.victim),
      .clear_o    (auto_clear),
      .set_o      (auto_set)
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
      .ways_drained_i(ways_drained),
      .ways_enabled_i(ways_enabled),
      .gated_i       (gated),
      .read_index_i  (counter_index),
      .read_high_i   (counter_high),
      .read_data_o   (counter_data)
  );

  // Clock-gate enables, registered so that each gate opens the cycle after
  // its unit reports work. A CLOCK_GATE bit of 0 keeps the clock running.
  logic [UnitGates-1:0] cg_enable_q;
  logic bi_clock_on_q;
  logic bi_work;

  // The tracker works while it holds an entry, and a cycle ahead of a victim
  // choice or a new entry
  assign bi_work = bi_valid_i != '0 || bi_alloc_i || bi_wake_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cg_enable_q <= '1;
      walk_clock_on_q <= 1'b1;
      bi_clock_on_q <= 1'b1;
    end else begin
      cg_enable_q <= ~clock_gate[UnitGates-1:0] | cg_work_i;
      walk_clock_on_q <= !clock_gate[GateWalk] || walk_work || start_valid;
      bi_clock_on_q <= !clock_gate[GateWalk] || bi_work;
    end
  end

  assign cg_enable_o = cg_enable_q;

  dhn_clock_gate u_bi_gate (
      .clk_i    (clk_i),
      .en_i     (bi_clock_on_q),
      .test_en_i(test_en_i),
      .clk_o    (bi_clk_o)
  );

  // Gated cycles, in counter order
  assign gated = test_en_i ? '0 : ~{bi_clock_on_q, walk_clock_on_q, cg_enable_q};

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // The walk engine must see every handshake it takes part in
  a_walk_clocked: assert property (walk_valid_o && walk_ready_i |-> walk_clock_on_q || test_en_i);
  a_init_clocked: assert property (!walk_init_done |-> walk_clock_on_q || test_en_i);
  a_walk_done_clocked: assert property (done_valid_q |-> walk_clock_on_q || test_en_i);
  a_bi_clocked: assert property (bi_alloc_i || bi_valid_i != '0 |-> bi_clock_on_q || test_en_i);
  a_way_state_disjoint: assert property ((way_draining_o & ~way_enable_o) == '0
      && (way_enable_o & way_power_off_o) == '0);

  // Power switches answer the power-off bit and change power-good no other way
  a_power_good_falls_on_request: assert property ((~way_power_good_i & $past(way_power_good_i)
      & ~way_power_off_o) == '0);
  a_power_good_rises_on_release: assert property ((way_power_good_i & ~$past(way_power_good_i)
      & way_power_off_o) == '0);
  // verilog_format: on
`endif

endmodule
