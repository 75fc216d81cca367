// Way control. Each filter way is on, draining, powered off, or on its way
// back, and WAY_ENABLE moves it between these. Drains, way inits and flushes
// go to the walk engine one at a time in the order they were asked for, kept
// by an age matrix over one request slot per way and one for the flush. The
// directory occupancy is counted here as well.
module dhn_pm_ways #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned OccupancyW = $clog2(CFG.NumSets * CFG.NumWays + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               init_done_i,
    input logic [NumWays-1:0] want_i,
    input logic [NumWays-1:0] power_good_i,
    input logic               flush_request_i,

    // Walks
    output logic                              start_valid_o,
    output dhn_pkg::walk_kind_e               start_kind_o,
    output logic                [NumWays-1:0] start_ways_o,
    input  logic                              start_ready_i,
    output logic                [NumWays-1:0] pass_ways_o,
    input  logic                              passes_done_i,
    input  logic                [NumWays-1:0] damaged_i,
    input  logic                              walk_done_i,

    // Way state
    output logic [NumWays-1:0] way_restore_o,
    output logic [NumWays-1:0] way_enable_o,
    output logic [NumWays-1:0] way_draining_o,
    output logic [NumWays-1:0] way_power_off_o,
    output logic [NumWays-1:0] status_enabled_o,
    output logic [NumWays-1:0] status_draining_o,
    output logic               flush_busy_o,
    output logic               drain_busy_o,
    output logic               way_init_busy_o,
    output logic               settled_o,

    // Events
    output logic               flush_done_o,
    output logic [NumWays-1:0] ways_drained_o,
    output logic [NumWays-1:0] ways_enabled_o,

    // Occupancy
    input  logic                  entry_alloc_i,
    input  logic                  entry_free_i,
    output logic [OccupancyW-1:0] occupancy_o
);

  localparam int unsigned Capacity = CFG.NumSets * CFG.NumWays;

  // Request slots: one per way, then the flush
  localparam int unsigned Slots = NumWays + 1;
  localparam int unsigned FlushSlot = NumWays;

  typedef enum logic [3:0] {
    WayOn,
    WayDrainQueued,
    WayDraining,
    WayHeld,
    WayFenced,
    WayOff,
    WayPowerWait,
    WayInitQueued,
    WayInitializing
  } way_state_e;

  logic started_q;
  way_state_e state_q[NumWays];
  way_state_e state_d[NumWays];
  logic flush_pending_q;
  logic flush_running_q;
  logic drain_running_q;

  // Per-way views
  logic [NumWays-1:0] is_on;
  logic [NumWays-1:0] drain_queued;
  logic [NumWays-1:0] draining;
  logic [NumWays-1:0] held;
  logic [NumWays-1:0] fenced;
  logic [NumWays-1:0] off;
  logic [NumWays-1:0] power_wait;
  logic [NumWays-1:0] init_queued;
  logic [NumWays-1:0] initializing;

  for (genvar w = 0; w < NumWays; w++) begin : g_view
    assign is_on[w] = started_q && state_q[w] == WayOn;
    assign drain_queued[w] = started_q && state_q[w] == WayDrainQueued;
    assign draining[w] = started_q && state_q[w] == WayDraining;
    assign held[w] = started_q && state_q[w] == WayHeld;
    assign fenced[w] = started_q && state_q[w] == WayFenced;
    assign off[w] = started_q && state_q[w] == WayOff;
    assign power_wait[w] = started_q && state_q[w] == WayPowerWait;
    assign init_queued[w] = started_q && state_q[w] == WayInitQueued;
    assign initializing[w] = started_q && state_q[w] == WayInitializing;
  end

  //--------------------------------------------------------------------------
  // Walk order

  logic [Slots-1:0] pending;
  logic [Slots-1:0] older_q[Slots];
  logic [Slots-1:0] head;
  logic [Slots-1:0] head_below;
  logic [Slots-1:0] first_head;
  logic [Slots-1:0] drain_slots;
  logic [Slots-1:0] init_slots;
  logic [Slots-1:0] batch;
  logic start_fire;

  assign pending = {flush_pending_q, init_queued | drain_queued};
  assign drain_slots = {1'b0, drain_queued};
  assign init_slots = {1'b0, init_queued};

  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      head[i] = pending[i] && (older_q[i] & pending) == '0;
    end
    head_below = '0;
    for (int unsigned i = 1; i < Slots; i++) head_below[i] = head_below[i-1] || head[i-1];
    first_head = head & ~head_below;
  end

  // The lowest head decides the kind, and every head of that kind goes along
  always_comb begin
    if ((first_head & drain_slots) != '0) begin
      start_kind_o = dhn_pkg::WalkDrain;
      batch = head & drain_slots;
    end else if ((first_head & init_slots) != '0) begin
      start_kind_o = dhn_pkg::WalkWayInit;
      batch = head & init_slots;
    end else begin
      start_kind_o = dhn_pkg::WalkFlush;
      batch = head;
    end
  end

  assign start_valid_o = head != '0;
  assign start_ways_o = batch[NumWays-1:0];
  assign start_fire = start_valid_o && start_ready_i;

  //--------------------------------------------------------------------------
  // Power handshake

  // The power-off bit changes only after power-good has answered its present
  // value. The synchronizer shows power-good as it was two cycles ago, so a
  // level counts only if the bit already had its present value in that cycle,
  // and a level from before the last change of the bit never counts.
  logic [NumWays-1:0] power_off_past_q[2];
  logic [NumWays-1:0] power_down_seen;
  logic [NumWays-1:0] power_up_seen;

  assign power_down_seen = way_power_off_o & power_off_past_q[0] & power_off_past_q[1]
      & ~power_good_i;
  assign power_up_seen = ~way_power_off_o & ~power_off_past_q[0] & ~power_off_past_q[1]
      & power_good_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_off_past_q[0] <= '0;
      power_off_past_q[1] <= '0;
    end else begin
      power_off_past_q[0] <= way_power_off_o;
      power_off_past_q[1] <= power_off_past_q[0];
    end
  end

  //--------------------------------------------------------------------------
  // Way states

  logic flush_take;
  logic [NumWays-1:0] drained;
  logic [NumWays-1:0] enabled;

  assign flush_take = started_q && flush_request_i && !flush_pending_q && !flush_running_q;

  always_comb begin
    drained = '0;
    enabled = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      state_d[w] = state_q[w];
      if (!started_q) begin
        // The init walk leaves every way empty, so unwanted ways go straight off
        state_d[w] = want_i[w] ? WayOn : WayOff;
      end else begin
        case (state_q[w])
          WayOn: begin
            if (!want_i[w]) state_d[w] = WayDrainQueued;
          end
          WayDrainQueued: begin
            if (start_fire && batch[w]) state_d[w] = WayDraining;
            else if (want_i[w]) state_d[w] = WayOn;
          end
          WayDraining: begin
            if (want_i[w]) state_d[w] = WayOn;
            else if (passes_done_i) state_d[w] = damaged_i[w] ? WayHeld : WayFenced;
          end
          WayHeld: begin
            if (want_i[w]) state_d[w] = WayOn;
          end
          WayFenced: begin
            if (want_i[w]) begin
              state_d[w] = WayOn;
            end else if (walk_done_i) begin
              state_d[w] = WayOff;
              drained[w] = 1'b1;
            end
          end
          WayOff: begin
            if (want_i[w] && power_down_seen[w]) state_d[w] = WayPowerWait;
          end
          // A way no longer wanted goes back off without an init walk, but
          // only once the switch has answered the release
          WayPowerWait: begin
            if (power_up_seen[w]) state_d[w] = want_i[w] ? WayInitQueued : WayOff;
          end
          WayInitQueued: begin
            if (start_fire && batch[w]) state_d[w] = WayInitializing;
            else if (!want_i[w]) state_d[w] = WayOff;
          end
          default: begin
            if (walk_done_i) begin
              state_d[w] = want_i[w] ? WayOn : WayOff;
              enabled[w] = want_i[w];
            end
          end
        endcase
      end
    end
  end

  // A slot that leaves the queue stops counting as older than any other
  logic [Slots-1:0] pending_d;
  logic [Slots-1:0] joined;

  always_comb begin
    for (int unsigned w = 0; w < NumWays; w++) begin
      pending_d[w] = started_q && state_d[w] inside {WayDrainQueued, WayInitQueued};
    end
    pending_d[FlushSlot] = flush_take || (flush_pending_q && !(start_fire && batch[FlushSlot]));
    joined = pending_d & ~pending;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Slots; i++) older_q[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < Slots; i++) begin
        older_q[i] <= joined[i] ? pending : (older_q[i] & pending_d);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      for (int unsigned w = 0; w < NumWays; w++) state_q[w] <= WayOff;
      flush_pending_q <= 1'b0;
      flush_running_q <= 1'b0;
      drain_running_q <= 1'b0;
    end else begin
      started_q <= started_q || init_done_i;
      if (started_q || init_done_i) begin
        for (int unsigned w = 0; w < NumWays; w++) state_q[w] <= state_d[w];
      end
      flush_pending_q <= pending_d[FlushSlot];
      if (start_fire && batch[FlushSlot]) begin
        flush_running_q <= 1'b1;
      end else if (walk_done_i) begin
        flush_running_q <= 1'b0;
      end
      if (start_fire && start_kind_o == dhn_pkg::WalkDrain) begin
        drain_running_q <= 1'b1;
      end else if (walk_done_i) begin
        drain_running_q <= 1'b0;
      end
    end
  end

  // A way that its drain could not empty asks for its WAY_ENABLE bit back
  assign way_restore_o = held;

  // Readable ways are looked up, and draining ones take no allocations. The
  // three outputs leave from flops loaded with the next state's decode, so
  // they keep their cycle and the pipeline and the power switches see no
  // decode logic.
  logic started_d;
  logic [NumWays-1:0] way_enable_q;
  logic [NumWays-1:0] way_draining_q;
  logic [NumWays-1:0] way_power_off_q;
  way_state_e state_next[NumWays];

  assign started_d = started_q || init_done_i;

  for (genvar w = 0; w < NumWays; w++) begin : g_next
    assign state_next[w] = started_d ? state_d[w] : state_q[w];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_enable_q <= '0;
      way_draining_q <= '0;
      way_power_off_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWays; w++) begin
        way_enable_q[w] <= started_d && state_next[w] inside {WayOn, WayDrainQueued, WayDraining,
            WayHeld};
        way_draining_q[w] <= started_d && state_next[w] inside {WayDrainQueued, WayDraining,
            WayHeld};
        way_power_off_q[w] <= started_d && state_next[w] == WayOff;
      end
    end
  end

  assign way_enable_o = way_enable_q;
  assign way_draining_o = way_draining_q;
  assign way_power_off_o = way_power_off_q;
  assign pass_ways_o = flush_running_q ? way_enable_o : draining;

  assign status_enabled_o = is_on;
  assign status_draining_o = drain_queued | draining | held | fenced;
  assign flush_busy_o = flush_pending_q || flush_running_q;
  // A drain stopped by WAY_ENABLE still counts until its walk has ended
  assign drain_busy_o = drain_running_q || (drain_queued | draining | held | fenced) != '0;
  assign way_init_busy_o = ((off & want_i) | power_wait | init_queued | initializing) != '0;

  // Every way where WAY_ENABLE puts it, and no flush
  assign settled_o = started_q && !flush_busy_o && ((want_i & ~is_on) | (~want_i & ~off)) == '0;

  //--------------------------------------------------------------------------
  // Events

  logic flush_done_q;
  logic [NumWays-1:0] drained_q;
  logic [NumWays-1:0] enabled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_done_q <= 1'b0;
      drained_q <= '0;
      enabled_q <= '0;
    end else begin
      flush_done_q <= flush_running_q && walk_done_i;
      drained_q <= drained;
      enabled_q <= enabled;
    end
  end

  assign flush_done_o   = flush_done_q;
  assign ways_drained_o = drained_q;
  assign ways_enabled_o = enabled_q;

  //--------------------------------------------------------------------------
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

  a_enable_decoded: assert property (way_enable_o == (is_on | drain_queued | draining | held));
  a_draining_decoded: assert property (way_draining_o == (drain_queued | draining | held));
  a_power_off_decoded: assert property (way_power_off_o == off);
  a_no_way_before_init: assert property (!started_q
      |-> way_enable_o == '0 && way_power_off_o == '0);
  a_init_ways_dark: assert property (start_valid_o && start_kind_o == dhn_pkg::WalkWayInit
      |-> (start_ways_o & way_enable_o) == '0);
  a_walked_ways_dark: assert property ((initializing & (way_enable_o | way_power_off_o)) == '0);
  a_fenced_dark: assert property ((fenced & (way_enable_o | way_power_off_o)) == '0);
  a_one_walk_kind: assert property (!(flush_running_q && (draining | initializing) != '0));
  a_drain_one_walk: assert property (!((draining != '0) && (initializing != '0)));
  a_head_exists: assert property (pending != '0 |-> head != '0);
  a_order_strict: assert property (start_fire |-> (batch & ~head) == '0 && batch != '0);
  a_held_returns: assert property (held != '0 |=> ##1 (held & $past(held, 2)) == '0);
  a_held_only_damaged: assert property ((held & ~$past(held)) != '0 |-> $past(passes_done_i)
      && (held & ~$past(held) & ~$past(damaged_i)) == '0);
  // Power handshake
  a_off_until_answered: assert property ((~way_power_off_o & $past(way_power_off_o)
      & ($past(power_good_i) | ~$past(way_power_off_o, 2) | ~$past(way_power_off_o, 3))) == '0);
  a_on_until_answered: assert property ((way_power_off_o & ~$past(way_power_off_o)
      & (~$past(power_good_i) | $past(way_power_off_o, 2) | $past(way_power_off_o, 3))) == '0);
  a_wait_after_answer: assert property ((power_wait & ~$past(power_wait)
      & ~$past(off & ~power_good_i)) == '0);
  a_init_after_rise: assert property ((init_queued & ~$past(init_queued)
      & (~$past(power_good_i) | $past(way_power_off_o, 2) | $past(way_power_off_o, 3))) == '0);
  a_init_ways_powered: assert property (start_fire && start_kind_o == dhn_pkg::WalkWayInit
      |-> (start_ways_o & ~power_good_i) == '0);
  a_no_underflow: assert property (free_q && !alloc_q |-> occupancy_q != '0);
  a_no_overflow: assert property (alloc_q && !free_q |-> 32'(occupancy_q) < Capacity);
  // verilog_format: on
`endif

endmodule
