// Walk engine. After reset it writes an invalid entry into every way of every
// set, one bank row a cycle in all banks, and a powered-on way is written the
// same way on its own. A flush or drain walk hands the pipeline one set per
// pass, and each pass moves at most one entry into the BI tracker, so a set is
// visited again at once while it has entries left to move, and in rounds
// REVISIT_WAIT cycles apart while an active request holds one of its ways.
// Walks leave from an output register with a spare place behind it, so the
// engine issues against the spare's registered state and walk_ready_i only
// moves the two places.
module dhn_pm_walk #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned SetW = dhn_pkg::set_w(CFG),
    localparam int unsigned QueueSlots = CFG.NumBanks * CFG.WriteQueueDepth,
    localparam int unsigned RevisitW = dhn_pm_pkg::RevisitW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic power_good_i,

    // Walks in the order they were asked for
    input  logic                              start_valid_i,
    input  dhn_pkg::walk_kind_e               start_kind_i,
    input  logic                [NumWays-1:0] start_ways_i,
    output logic                              start_ready_o,

    // Ways a flush or drain pass covers
    input logic [ NumWays-1:0] pass_ways_i,
    input logic [RevisitW-1:0] revisit_wait_i,
    input logic                bi_free_i,

    // Pipeline walk port
    output logic                             walk_valid_o,
    output dhn_pkg::walk_req_t               walk_o,
    input  logic                             walk_ready_i,
    input  logic                             done_valid_i,
    input  logic               [   SetW-1:0] done_set_i,
    input  logic               [NumWays-1:0] done_remaining_i,
    input  logic               [NumWays-1:0] done_held_i,
    input  logic               [NumWays-1:0] done_damaged_i,

    // Work a walk leaves behind
    input logic [   QueueSlots-1:0] queue_slots_i,
    input logic [CFG.BiEntries-1:0] bi_valid_i,

    output logic               passes_done_o,
    output logic [NumWays-1:0] damaged_o,
    output logic               walk_done_o,
    output logic               init_done_o,
    output logic               work_o
);

  localparam int unsigned RowW = dhn_pkg::bank_row_w(CFG);
  localparam int unsigned NumRows = CFG.NumSets / CFG.NumBanks;
  localparam logic [RowW-1:0] LastRow = RowW'(NumRows - 1);
  localparam logic [SetW-1:0] LastSet = SetW'(CFG.NumSets - 1);

  // Passes in flight plus sets waiting in either queue never exceed
  // PassSlots, so a pass coming back always finds room for its set
  localparam int unsigned PassSlots = 8;
  localparam int unsigned SlotW = $clog2(PassSlots + 1);

  // Cycles from the last pass to the fence. They let its write leave F6 and
  // let F3 finish a read whose mask F2 formed before the way closed, which
  // can be held one more cycle by a victim stall.
  localparam int unsigned SettleW = 2;
  localparam logic [SettleW-1:0] SettleCycles = 2'd3;

  typedef enum logic [2:0] {
    WaitPower,
    IssueRows,
    Sweep,
    Settle,
    Fence,
    Idle
  } state_e;

  typedef struct packed {
    logic [SetW-1:0]    set;
    logic [NumWays-1:0] ways;
  } pass_t;

  state_e state_q;
  logic   valid_q;
  logic   spare_valid_q;
  logic   room;
  logic   out_empty;

  // The engine issues while the spare place is free
  assign room = !spare_valid_q;
  assign out_empty = !valid_q && !spare_valid_q;
  assign start_ready_o = state_q == Idle;

  //--------------------------------------------------------------------------
  // Set passes

  logic sweeping;
  dhn_pkg::walk_kind_e sweep_kind_q;
  logic [SetW-1:0] set_q;
  logic sweep_done_q;
  logic [SlotW-1:0] pending_q;
  logic [RevisitW-1:0] timer_q;
  logic [SlotW-1:0] round_q;
  logic [NumWays-1:0] damaged_q;

  logic retry_valid;
  pass_t retry_head;
  logic [SlotW-1:0] retry_count;
  logic revisit_valid;
  pass_t revisit_head;
  logic [SlotW-1:0] revisit_count;

  logic abort;
  logic [SlotW:0] used;
  logic retry_pick;
  logic revisit_pick;
  logic sweep_pick;
  logic load;
  logic passes_over;

  assign sweeping = state_q == Sweep;

  // A drain whose every way was enabled again stops early
  assign abort = sweeping && sweep_kind_q == dhn_pkg::WalkDrain && pass_ways_i == '0;

  assign used = (SlotW + 1)'(pending_q) + (SlotW + 1)'(retry_count) + (SlotW + 1)'(revisit_count);

  // Retries wait for a free BI entry, because a pass moves nothing without one
  assign retry_pick = sweeping && !abort && room && retry_valid && bi_free_i;
  assign revisit_pick = sweeping && !abort && room && !retry_pick && revisit_valid && round_q != '0;
  assign sweep_pick = sweeping && !abort && room && !retry_pick && !revisit_pick
      && !sweep_done_q && used < (SlotW + 1)'(PassSlots);
  assign load = retry_pick || revisit_pick || sweep_pick;

  assign passes_over = sweeping && pending_q == '0 && !retry_valid && !revisit_valid
      && (sweep_done_q || abort);

  // Results of passes. A set with ways left to move goes back at once, held
  // ways included, and a set whose only entries are held waits for a round.
  logic [NumWays-1:0] retryable;
  logic retry_push;
  logic revisit_push;
  pass_t retry_entry;
  pass_t revisit_entry;

  assign retryable = done_remaining_i & ~done_held_i & ~done_damaged_i;
  assign retry_push = done_valid_i && retryable != '0;
  assign revisit_push = done_valid_i && retryable == '0 && done_held_i != '0;
  assign retry_entry = '{set: done_set_i, ways: retryable | done_held_i};
  assign revisit_entry = '{set: done_set_i, ways: done_held_i};

  logic retry_ready;
  logic revisit_ready;

  dhn_fifo #(
      .T    (pass_t),
      .Depth(PassSlots)
  ) u_retry (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (abort),
      .push_valid_i(retry_push),
      .push_ready_o(retry_ready),
      .push_data_i (retry_entry),
      .pop_valid_o (retry_valid),
      .pop_ready_i (retry_pick),
      .pop_data_o  (retry_head),
      .count_o     (retry_count)
  );

  dhn_fifo #(
      .T    (pass_t),
      .Depth(PassSlots)
  ) u_revisit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (abort),
      .push_valid_i(revisit_push),
      .push_ready_o(revisit_ready),
      .push_data_i (revisit_entry),
      .pop_valid_o (revisit_valid),
      .pop_ready_i (revisit_pick),
      .pop_data_o  (revisit_head),
      .count_o     (revisit_count)
  );

  // Next pass
  pass_t next_pass;

  always_comb begin
    if (retry_pick) begin
      next_pass = '{set: retry_head.set, ways: retry_head.ways & pass_ways_i};
    end else if (revisit_pick) begin
      next_pass = '{set: revisit_head.set, ways: revisit_head.ways & pass_ways_i};
    end else begin
      next_pass = '{set: set_q, ways: pass_ways_i};
    end
  end

  // Revisit rounds. Each round takes the sets that were waiting when it began.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
      round_q <= '0;
    end else if (!revisit_valid || abort) begin
      timer_q <= revisit_wait_i;
      round_q <= '0;
    end else if (round_q == '0) begin
      if (timer_q == '0) begin
        timer_q <= revisit_wait_i;
        round_q <= revisit_count;
      end else begin
        timer_q <= timer_q - 1'b1;
      end
    end else if (revisit_pick) begin
      round_q <= round_q - 1'b1;
    end
  end

  //--------------------------------------------------------------------------
  // Walk state

  logic row_issue;
  logic [RowW-1:0] row_q;
  logic way_walk_q;
  logic [NumWays-1:0] ways_q;
  logic [SettleW-1:0] settle_q;
  logic [QueueSlots-1:0] queue_fence_q;
  logic [CFG.BiEntries-1:0] bi_fence_q;
  logic init_done_q;
  logic passes_done_q;
  logic walk_done_q;

  state_e state_d;
  logic [RowW-1:0] row_d;
  logic way_walk_d;
  logic [NumWays-1:0] ways_d;
  dhn_pkg::walk_kind_e sweep_kind_d;
  logic [SetW-1:0] set_d;
  logic sweep_done_d;
  logic [SettleW-1:0] settle_d;
  logic [QueueSlots-1:0] queue_fence_d;
  logic [CFG.BiEntries-1:0] bi_fence_d;
  logic init_done_d;
  logic passes_done_d;
  logic walk_done_d;

  assign row_issue = state_q == IssueRows && room;

  always_comb begin
    state_d = state_q;
    row_d = row_q;
    way_walk_d = way_walk_q;
    ways_d = ways_q;
    sweep_kind_d = sweep_kind_q;
    set_d = set_q;
    sweep_done_d = sweep_done_q;
    settle_d = settle_q;
    queue_fence_d = queue_fence_q & queue_slots_i;
    bi_fence_d = bi_fence_q & bi_valid_i;
    init_done_d = init_done_q;
    passes_done_d = 1'b0;
    walk_done_d = 1'b0;

    case (state_q)
      WaitPower: begin
        if (power_good_i) begin
          state_d = IssueRows;
          ways_d  = '1;
        end
      end

      IssueRows: begin
        if (row_issue) begin
          row_d = row_q + 1'b1;
          if (row_q == LastRow) begin
            state_d  = Settle;
            settle_d = SettleCycles;
          end
        end
      end

      Sweep: begin
        if (sweep_pick) begin
          set_d = set_q + 1'b1;
          sweep_done_d = set_q == LastSet;
        end
        if (passes_over) begin
          state_d = Settle;
          settle_d = SettleCycles;
          passes_done_d = 1'b1;
        end
      end

      // The settle count starts once the last walk has left
      Settle: begin
        if (out_empty) begin
          settle_d = settle_q - 1'b1;
          if (settle_q == '0) begin
            state_d = Fence;
            queue_fence_d = queue_slots_i;
            bi_fence_d = bi_valid_i;
          end
        end
      end

      Fence: begin
        if (queue_fence_d == '0 && bi_fence_d == '0) begin
          state_d = Idle;
          init_done_d = 1'b1;
          walk_done_d = init_done_q;
        end
      end

      default: begin
        if (start_valid_i) begin
          if (start_kind_i == dhn_pkg::WalkWayInit) begin
            state_d = IssueRows;
            row_d = '0;
            way_walk_d = 1'b1;
            ways_d = start_ways_i;
          end else begin
            state_d = Sweep;
            sweep_kind_d = start_kind_i;
            set_d = '0;
            sweep_done_d = 1'b0;
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WaitPower;
      row_q <= '0;
      way_walk_q <= 1'b0;
      ways_q <= '0;
      sweep_kind_q <= dhn_pkg::WalkFlush;
      set_q <= '0;
      sweep_done_q <= 1'b0;
      settle_q <= '0;
      queue_fence_q <= '0;
      bi_fence_q <= '0;
      init_done_q <= 1'b0;
      passes_done_q <= 1'b0;
      walk_done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      row_q <= row_d;
      way_walk_q <= way_walk_d;
      ways_q <= ways_d;
      sweep_kind_q <= sweep_kind_d;
      set_q <= set_d;
      sweep_done_q <= sweep_done_d;
      settle_q <= settle_d;
      queue_fence_q <= queue_fence_d;
      bi_fence_q <= bi_fence_d;
      init_done_q <= init_done_d;
      passes_done_q <= passes_done_d;
      walk_done_q <= walk_done_d;
    end
  end

  // Passes in flight and damaged ways seen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      damaged_q <= '0;
    end else begin
      pending_q <= pending_q + SlotW'(load) - SlotW'(done_valid_i);
      if (state_q == Idle) begin
        damaged_q <= '0;
      end else if (done_valid_i) begin
        damaged_q <= damaged_q | done_damaged_i;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Output register and spare place

  logic issue;
  dhn_pkg::walk_req_t issue_walk;
  dhn_pkg::walk_req_t walk_q;
  dhn_pkg::walk_req_t spare_q;
  logic out_free;

  assign issue = row_issue || load;

  always_comb begin
    issue_walk = '0;
    if (sweeping) begin
      issue_walk.kind = sweep_kind_q;
      issue_walk.row = 16'(next_pass.set);
      issue_walk.ways[NumWays-1:0] = next_pass.ways;
    end else begin
      issue_walk.kind = way_walk_q ? dhn_pkg::WalkWayInit : dhn_pkg::WalkInit;
      issue_walk.row = 16'(row_q);
      issue_walk.ways[NumWays-1:0] = ways_q;
    end
  end

  assign out_free = !valid_q || walk_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (out_free) begin
      valid_q <= spare_valid_q || issue;
      spare_valid_q <= 1'b0;
    end else if (issue) begin
      spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q  <= '0;
      spare_q <= '0;
    end else begin
      if (out_free && spare_valid_q) begin
        walk_q <= spare_q;
      end else if (out_free && issue) begin
        walk_q <= issue_walk;
      end
      if (issue && !out_free) begin
        spare_q <= issue_walk;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Outputs

  assign walk_o = walk_q;
  assign walk_valid_o = valid_q;
  assign init_done_o = init_done_q;
  assign passes_done_o = passes_done_q;
  assign damaged_o = damaged_q;
  assign walk_done_o = walk_done_q;

  // The engine needs its clock while a walk is in progress or a pulse is out
  assign work_o = state_q != Idle || passes_done_q || walk_done_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_walk_held: assert property (walk_valid_o && !walk_ready_i |=> walk_valid_o && $stable(walk_o));
  a_init_done_stays: assert property (init_done_o |=> init_done_o);
  a_init_first: assert property (!init_done_o |-> walk_o.kind == dhn_pkg::WalkInit);
  a_row_range: assert property (walk_valid_o && !sweeping |-> 32'(walk_o.row) < NumRows);
  a_set_range: assert property (walk_valid_o |-> 32'(walk_o.row) < CFG.NumSets);
  a_kind_matches: assert property (walk_valid_o && walk_o.kind inside {dhn_pkg::WalkFlush,
      dhn_pkg::WalkDrain} |-> sweeping && walk_o.kind == sweep_kind_q);
  a_way_walk_ways: assert property (walk_valid_o && walk_o.kind == dhn_pkg::WalkWayInit
      |-> walk_o.ways != '0);
  a_issue_room: assert property (issue |-> !spare_valid_q);
  a_spare_behind: assert property (spare_valid_q |-> valid_q);
  a_idle_empty: assert property (state_q inside {Idle, Fence, WaitPower} |-> out_empty);
  a_take_when_idle: assert property (start_valid_i && start_ready_o |=> state_q != Idle);
  a_sweep_kind: assert property (sweeping |-> sweep_kind_q inside {dhn_pkg::WalkFlush,
      dhn_pkg::WalkDrain});
  a_done_expected: assert property (done_valid_i |-> pending_q != '0 && sweeping);
  a_slots_bound: assert property (32'(used) <= PassSlots);
  a_retry_room: assert property (retry_push |-> retry_ready);
  a_revisit_room: assert property (revisit_push |-> revisit_ready);
  a_round_bound: assert property (round_q <= revisit_count);
  // verilog_format: on
`endif

endmodule
