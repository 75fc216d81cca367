// Automatic way control. While the ways are settled, it drains the highest
// undamaged enabled way when occupancy is below LOW_WM entries per enabled
// way and no allocation has taken a victim for VictimWindow cycles. It
// enables the lowest disabled way when occupancy is above HIGH_WM entries per
// enabled way, or when a window of VictimWindow settled cycles took VICTIM_WM
// victims or more, and a way enabled for victims sets a floor under later
// drains until occupancy has fallen by NumSets entries.
module dhn_pm_auto #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned OccupancyW = $clog2(CFG.NumSets * CFG.NumWays + 1),
    localparam int unsigned WmW = dhn_pm_pkg::WmW,
    localparam int unsigned MinWaysW = dhn_pm_pkg::MinWaysW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic auto_i,
    input logic settled_i,
    input logic [NumWays-1:0] want_i,
    input logic [NumWays-1:0] damaged_i,
    input logic [OccupancyW-1:0] occupancy_i,
    input logic [WmW-1:0] low_wm_i,
    input logic [WmW-1:0] high_wm_i,
    input logic [MinWaysW-1:0] min_ways_i,
    input logic [WmW-1:0] victim_wm_i,
    input logic victim_i,

    output logic [NumWays-1:0] clear_o,
    output logic [NumWays-1:0] set_o
);

  localparam int unsigned CountW = $clog2(NumWays + 1);
  localparam int unsigned LimitW = WmW + CountW;
  localparam int unsigned CompareW = (LimitW > OccupancyW) ? LimitW : OccupancyW;

  logic [  CountW-1:0] enabled;
  logic [MinWaysW-1:0] min_ways;
  logic                active;

  assign enabled  = CountW'($countones(want_i));
  assign min_ways = (min_ways_i == '0) ? MinWaysW'(1) : min_ways_i;
  assign active   = auto_i && settled_i;

  // Limits, one cycle behind WAY_ENABLE, which is harmless because the ways
  // stay unsettled for many cycles after every change
  logic [LimitW-1:0] low_limit_q;
  logic [LimitW-1:0] high_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_limit_q  <= '0;
      high_limit_q <= '0;
    end else begin
      low_limit_q  <= LimitW'(low_wm_i) * LimitW'(enabled);
      high_limit_q <= LimitW'(high_wm_i) * LimitW'(enabled);
    end
  end

  // Victim-free window. It starts full after reset, since no allocation has
  // taken a victim yet, so an idle slice drains as soon as it is settled.
  localparam int unsigned WindowW = dhn_pm_pkg::VictimWindowW;
  localparam logic [WindowW-1:0] WindowFull = WindowW'(dhn_pm_pkg::VictimWindow);

  logic [WindowW-1:0] quiet_q;
  logic quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= WindowFull;
    end else if (victim_i) begin
      quiet_q <= '0;
    end else if (quiet_q != WindowFull) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign quiet = quiet_q == WindowFull;

  // Victim count over windows of settled cycles. A window restarts whenever
  // the controller cannot act, so the victims taken while a way drains or
  // comes back are never charged to the ways that follow.
  localparam logic [WindowW-1:0] WindowLast = WindowW'(dhn_pm_pkg::VictimWindow - 1);

  // The victim flag comes late out of the F5 decision, so we register it with
  // the cycle's active state and run the window one cycle behind. Its flag
  // then rises two cycles after the window's last cycle.
  logic victim_q;
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q <= 1'b0;
      active_q <= 1'b0;
    end else begin
      victim_q <= victim_i;
      active_q <= active;
    end
  end

  logic [WindowW-1:0] window_q;
  logic [WindowW-1:0] window_victims_q;
  logic [WindowW-1:0] window_victims;
  logic window_end;
  logic short_q;

  assign window_victims = window_victims_q + WindowW'(victim_q);
  assign window_end = active_q && window_q == WindowLast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
      window_victims_q <= '0;
      short_q <= 1'b0;
    end else begin
      if (!active_q || window_end) begin
        window_q <= '0;
        window_victims_q <= '0;
      end else begin
        window_q <= window_q + 1'b1;
        window_victims_q <= window_victims;
      end
      short_q <= window_end && victim_wm_i != '0 && WmW'(window_victims) >= victim_wm_i;
    end
  end

  // Floor left by a way enabled for victims, dropped once occupancy has
  // fallen NumSets entries below its value at that enable
  localparam int unsigned FallW = OccupancyW + 1;

  logic [CountW-1:0] floor_q;
  logic [OccupancyW-1:0] floor_occupancy_q;
  logic floor_released;
  logic short_grow;

  assign floor_released = FallW'(occupancy_i) + FallW'(CFG.NumSets) <= FallW'(floor_occupancy_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_q <= '0;
      floor_occupancy_q <= '0;
    end else if (!auto_i) begin
      floor_q <= '0;
    end else if (short_grow) begin
      floor_q <= enabled + 1'b1;
      floor_occupancy_q <= occupancy_i;
    end else if (floor_released) begin
      floor_q <= '0;
    end
  end

  // Drain candidates. A way that a walk found damaged would come straight
  // back from its drain, so it is never picked again.
  logic [NumWays-1:0] drainable;

  assign drainable = want_i & ~damaged_i;

  // Decision. A window short of ways comes first, since a drain would only
  // add victims.
  logic below;
  logic above;
  logic shrink;
  logic grow;

  assign below = CompareW'(occupancy_i) < CompareW'(low_limit_q);
  assign above = CompareW'(occupancy_i) > CompareW'(high_limit_q);
  assign shrink = active && !short_q && below && quiet && MinWaysW'(enabled) > min_ways
      && enabled > floor_q && enabled > CountW'(1) && drainable != '0;
  assign grow = active && !shrink && (short_q || above) && enabled < CountW'(NumWays);
  assign short_grow = grow && short_q;

  // Highest drainable and lowest disabled way
  logic [NumWays-1:0] highest;
  logic [NumWays-1:0] lowest;
  logic [NumWays-1:0] above_mask;
  logic [NumWays-1:0] below_mask;

  always_comb begin
    above_mask = '0;
    below_mask = '0;
    for (int w = NumWays - 2; w >= 0; w--) above_mask[w] = above_mask[w+1] || drainable[w+1];
    for (int unsigned w = 1; w < NumWays; w++) below_mask[w] = below_mask[w-1] || !want_i[w-1];
    highest = drainable & ~above_mask;
    lowest  = ~want_i & ~below_mask;
  end

  assign clear_o = shrink ? highest : '0;
  assign set_o   = grow ? lowest : '0;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_one_action: assert property ($onehot0({clear_o, set_o}));
  a_clear_enabled: assert property ((clear_o & ~want_i) == '0);
  a_clear_undamaged: assert property ((clear_o & damaged_i) == '0);
  a_set_disabled: assert property ((set_o & want_i) == '0);
  a_keep_one: assert property (clear_o != '0 |-> $countones(want_i) > 1);
  a_quiet_bound: assert property (quiet_q <= WindowFull);
  a_no_drain_after_victim: assert property (victim_i |=> clear_o == '0);
  a_window_bound: assert property (window_q <= WindowLast && window_victims_q <= window_q);
  a_short_after_window: assert property (short_q |-> $past(window_end));
  a_short_after_active: assert property (short_q |-> $past(active, 2));
  a_window_after_active: assert property (window_q != '0 |-> $past(active, 2));
  a_no_drain_when_short: assert property (short_q |-> clear_o == '0);
  a_clear_above_floor: assert property (clear_o != '0 |-> $countones(want_i) > int'(floor_q));
  a_floor_bound: assert property (floor_q <= CountW'(NumWays));
  // verilog_format: on
`endif

endmodule
