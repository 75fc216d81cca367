// Way control. Each filter way is enabled, draining, powered off, or on its
// way back (waiting for power-good, then for its way init walk). Software
// moves ways between these through WAY_ENABLE. The directory occupancy is
// counted here as well, from the pipeline's allocation and free pulses.
module dhn_pm_ways #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned OccupancyW = $clog2(CFG.NumSets * CFG.NumWays + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic [NumWays-1:0] want_i,
    input logic [NumWays-1:0] power_good_i,

    // Way init walks
    output logic               way_init_valid_o,
    output logic [NumWays-1:0] way_init_ways_o,
    input  logic               way_init_ready_i,
    input  logic               way_init_done_i,

    // Way state
    output logic [NumWays-1:0] way_enable_o,
    output logic [NumWays-1:0] way_draining_o,
    output logic [NumWays-1:0] way_power_off_o,
    output logic               drain_busy_o,
    output logic               way_init_busy_o,

    // Occupancy
    input  logic                  entry_alloc_i,
    input  logic                  entry_free_i,
    output logic [OccupancyW-1:0] occupancy_o
);

  // A drained way is powered off this many cycles after it stops taking
  // allocations. There is no drain walk yet, so a way must hold no valid entry
  // when it is disabled, and the wait only lets operations already past F5
  // finish their writes into it. It covers F5 to F6 and every bank queue slot.
  localparam int unsigned DrainCycles = 6 + CFG.NumBanks * CFG.WriteQueueDepth;
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);
  localparam int unsigned Capacity = CFG.NumSets * CFG.NumWays;

  logic started_q;
  logic [NumWays-1:0] enabled_q;
  logic [NumWays-1:0] draining_q;
  logic [NumWays-1:0] off_q;
  logic [NumWays-1:0] pending_q;
  logic [NumWays-1:0] initializing_q;
  logic [DrainW-1:0] drain_q;
  logic [NumWays-1:0] start_drain;
  logic [NumWays-1:0] ready_ways;
  logic take;
  logic drained;

  assign start_drain = started_q ? (enabled_q & ~want_i) : '0;
  assign drained = drain_q == '0;
  assign ready_ways = pending_q & power_good_i;
  assign way_init_valid_o = started_q && initializing_q == '0 && ready_ways != '0;
  assign way_init_ways_o = ready_ways;
  assign take = way_init_valid_o && way_init_ready_i;

  logic started_d;
  logic [NumWays-1:0] enabled_d;
  logic [NumWays-1:0] draining_d;
  logic [NumWays-1:0] off_d;
  logic [NumWays-1:0] pending_d;
  logic [NumWays-1:0] initializing_d;
  logic [DrainW-1:0] drain_d;

  always_comb begin
    started_d = started_q;
    enabled_d = enabled_q;
    draining_d = draining_q;
    off_d = off_q;
    pending_d = pending_q;
    initializing_d = initializing_q;
    drain_d = drain_q;

    if (!started_q) begin
      // The init walk leaves every way empty, so unwanted ways go straight off
      if (init_done_i) begin
        started_d = 1'b1;
        enabled_d = want_i;
        off_d = ~want_i;
      end
    end else begin
      if (start_drain != '0) begin
        drain_d = DrainW'(DrainCycles);
      end else if (!drained) begin
        drain_d = drain_q - 1'b1;
      end

      for (int unsigned w = 0; w < NumWays; w++) begin
        if (start_drain[w]) begin
          enabled_d[w]  = 1'b0;
          draining_d[w] = 1'b1;
        end else if (draining_q[w] && want_i[w]) begin
          draining_d[w] = 1'b0;
          enabled_d[w]  = 1'b1;
        end else if (draining_q[w] && drained) begin
          draining_d[w] = 1'b0;
          off_d[w] = 1'b1;
        end else if (off_q[w] && want_i[w]) begin
          off_d[w] = 1'b0;
          pending_d[w] = 1'b1;
        end else if (pending_q[w] && !want_i[w] && !(take && ready_ways[w])) begin
          pending_d[w] = 1'b0;
          off_d[w] = 1'b1;
        end else if (take && ready_ways[w]) begin
          pending_d[w] = 1'b0;
          initializing_d[w] = 1'b1;
        end else if (way_init_done_i && initializing_q[w]) begin
          initializing_d[w] = 1'b0;
          enabled_d[w] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      enabled_q <= '0;
      draining_q <= '0;
      off_q <= '0;
      pending_q <= '0;
      initializing_q <= '0;
      drain_q <= '0;
    end else begin
      started_q <= started_d;
      enabled_q <= enabled_d;
      draining_q <= draining_d;
      off_q <= off_d;
      pending_q <= pending_d;
      initializing_q <= initializing_d;
      drain_q <= drain_d;
    end
  end

  assign way_enable_o = enabled_q;
  assign way_draining_o = draining_q;
  assign way_power_off_o = off_q;
  assign drain_busy_o = draining_q != '0;
  assign way_init_busy_o = (pending_q | initializing_q) != '0;

  // Occupancy, from registered pulses
  logic alloc_q;
  logic free_q;
  logic [OccupancyW-1:0] occupancy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      free_q <= 1'b0;
      occupancy_q <= '0;
    end else begin
      alloc_q <= entry_alloc_i;
      free_q  <= entry_free_i;
      if (alloc_q && !free_q) begin
        occupancy_q <= occupancy_q + 1'b1;
      end else if (free_q && !alloc_q) begin
        occupancy_q <= occupancy_q - 1'b1;
      end
    end
  end

  assign occupancy_o = occupancy_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  for (genvar w = 0; w < NumWays; w++) begin : g_way_checks
    a_one_state: assert property ($onehot0({enabled_q[w], draining_q[w], off_q[w], pending_q[w],
        initializing_q[w]}));
    a_placed: assert property (started_q |-> $onehot({enabled_q[w], draining_q[w], off_q[w],
        pending_q[w], initializing_q[w]}));
  end
  a_no_way_before_init: assert property (!started_q
      |-> way_enable_o == '0 && way_power_off_o == '0);
  a_init_ways_disabled: assert property (way_init_valid_o
      |-> (way_init_ways_o & way_enable_o) == '0);
  a_walked_ways_dark: assert property ((initializing_q & (way_enable_o | way_draining_o)) == '0);
  a_no_underflow: assert property (free_q && !alloc_q |-> occupancy_q != '0);
  a_no_overflow: assert property (alloc_q && !free_q |-> 32'(occupancy_q) < Capacity);
  // verilog_format: on
`endif

endmodule
