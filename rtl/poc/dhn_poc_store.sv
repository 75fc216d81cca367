// Entry table of the POC: the free list, the request fields, the line CAM and
// the per-line chains.
//
// A newcomer is compared with every entry and every back-invalidation (BI)
// entry, and joins the tail of its line's chain or starts awake. A BI entry
// joins through the same CAM at the head of its chain. One finished entry
// retires a cycle, frees its slot and wakes the next entry of its chain, unless
// it hands its place in the chain to the CompAck table. An entry that slept
// reads its line out again for the region lookup, whose result comes back a
// cycle later.
module dhn_poc_store #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned N = CFG.PocEntries,
    localparam int unsigned IdxW = dhn_pkg::clog2_min1(CFG.PocEntries),
    localparam int unsigned SetW = dhn_pkg::set_w(CFG),
    localparam int unsigned BiN = CFG.BiEntries,
    localparam int unsigned BiW = dhn_pkg::BiIdxW,
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned WayW = dhn_pkg::WayIdxW
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    output logic                                     spare_valid_o,
    output logic             [             IdxW-1:0] spare_idx_o,
    input  logic                                     alloc_fire_i,
    input  logic             [            LineW-1:0] alloc_line_i,
    input  dhn_pkg::req_op_e                         alloc_op_i,
    input  logic             [dhn_pkg::AgentIdW-1:0] alloc_src_i,
    input  logic             [    dhn_pkg::TxnW-1:0] alloc_txn_i,
    output logic             [                N-1:0] alloc_onehot_o,
    output logic                                     alloc_awake_o,
    output logic                                     alloc_bi_hit_o,
    input  logic                                     alloc_behind_slot_i,

    // Back-invalidation tracker
    input logic [  BiN-1:0] bi_valid_i,
    input logic [LineW-1:0] bi_line_i      [BiN],
    input logic             bi_new_valid_i,
    input logic [  BiW-1:0] bi_new_idx_i,
    input logic [LineW-1:0] bi_new_line_i,
    input logic             bi_done_valid_i,
    input logic [  BiW-1:0] bi_done_idx_i,

    // Way recorded by a pipeline result
    input logic [   N-1:0] result_record_i,
    input logic            result_entry_freed_i,
    input logic            result_broadcast_i,
    input logic            result_dir_hit_i,
    input logic [WayW-1:0] result_way_i,

    // Retirement, and the chain place of an entry that retires into the
    // CompAck table
    input  logic [    N-1:0] done_i,
    output logic             retire_fire_o,
    output logic [ IdxW-1:0] retire_idx_o,
    output logic [    N-1:0] retire_onehot_o,
    input  logic             handoff_i,
    output logic             handoff_next_valid_o,
    output logic [ IdxW-1:0] handoff_next_o,
    output logic             handoff_tail_o,
    output logic [LineW-1:0] retire_line_o,
    output logic [ SetW-1:0] retire_set_o,
    output logic             retire_way_valid_o,
    output logic [ WayW-1:0] retire_way_o,

    // CompAck table events
    input logic            slot_wake_valid_i,
    input logic [IdxW-1:0] slot_wake_idx_i,
    input logic            slot_freed_valid_i,
    input logic [SetW-1:0] slot_freed_set_i,

    // Entry fields and chain state
    output logic             [N-1:0]                        entry_valid_o,
    output logic             [N-1:0][            LineW-1:0] entry_line_o,
    output logic             [N-1:0][             SetW-1:0] entry_set_o,
    output logic             [N-1:0]                        entry_way_valid_o,
    output logic             [N-1:0][             WayW-1:0] entry_way_o,
    output dhn_pkg::req_op_e [N-1:0]                        entry_op_o,
    output logic             [N-1:0][dhn_pkg::AgentIdW-1:0] entry_src_o,
    output logic             [N-1:0][    dhn_pkg::TxnW-1:0] entry_txn_o,
    output logic             [N-1:0]                        prev_valid_o,
    output logic             [N-1:0]                        bi_head_o,
    output logic             [N-1:0]                        chain_wake_o,
    output logic             [N-1:0]                        wait_event_o,

    // Region lookup for entries that slept or replayed
    input  logic [    N-1:0] wants_lookup_i,
    output logic [    N-1:0] lookup_apply_o,
    output logic [LineW-1:0] lookup_line_o,
    input  logic             lookup_hit_i,
    output logic             lookup_hit_o,

    // Line of a memory completion
    input  logic [ IdxW-1:0] mem_done_idx_i,
    output logic [LineW-1:0] mem_done_line_o
);

  import dhn_pkg::*;

  function automatic logic [N-1:0] decode(logic valid, logic [IdxW-1:0] index);
    return valid ? (N'(1) << index) : '0;
  endfunction

  function automatic logic [IdxW-1:0] encode(logic [N-1:0] onehot);
    logic [IdxW-1:0] index;
    index = '0;
    for (int unsigned entry = 0; entry < N; entry++) begin
      if (onehot[entry]) index = index | IdxW'(entry);
    end
    return index;
  endfunction

  function automatic logic [N-1:0] first_set(logic [N-1:0] bits);
    logic [N-1:0] below;
    below = bits;
    for (int unsigned distance = 1; distance < N; distance *= 2) begin
      below = below | (below << distance);
    end
    return bits & ~(below << 1);
  endfunction

  // Entry fields
  logic [N-1:0] entry_valid_q;
  logic [N-1:0][LineW-1:0] entry_line_q;
  logic [N-1:0][SetW-1:0] entry_set_q;
  logic [N-1:0] entry_way_valid_q;
  logic [N-1:0][WayW-1:0] entry_way_q;
  req_op_e [N-1:0] entry_op_q;
  logic [N-1:0][AgentIdW-1:0] entry_src_q;
  logic [N-1:0][TxnW-1:0] entry_txn_q;

  // Line chains
  logic [N-1:0] prev_valid_q;
  logic [N-1:0] next_valid_q;
  logic [N-1:0][IdxW-1:0] next_idx_q;
  logic [N-1:0] tail_q;
  logic [BiN-1:0] bi_next_valid_q;
  logic [BiN-1:0][IdxW-1:0] bi_next_idx_q;
  logic [BiN-1:0] bi_tail_q;

  // Free list
  logic [N-1:0] free_q;
  logic spare_valid_q;
  logic [IdxW-1:0] spare_idx_q;
  logic [N-1:0] spare_pick;
  logic retire_fire;
  logic [IdxW-1:0] retire_idx;
  logic [N-1:0] retire_onehot;

  assign spare_pick = first_set(free_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q        <= '1;
      spare_valid_q <= 1'b0;
      spare_idx_q   <= '0;
    end else begin
      if (!spare_valid_q || alloc_fire_i) begin
        spare_valid_q <= free_q != '0;
        spare_idx_q   <= encode(spare_pick);
      end
      free_q <= (free_q & ~((!spare_valid_q || alloc_fire_i) ? spare_pick : '0)) | decode(
          retire_fire, retire_idx
      );
    end
  end

  assign spare_valid_o = spare_valid_q;
  assign spare_idx_o   = spare_idx_q;

  // Allocation CAM
  logic [SetW-1:0] alloc_set;
  logic [N-1:0] alloc_onehot;
  logic [LineW-1:0] cam_line;
  logic [N-1:0] cam_match;
  logic [BiN-1:0] bi_match;
  logic [N-1:0] tail_match;
  logic [BiN-1:0] bi_tail_match;
  logic [BiN-1:0] bi_done_onehot;
  logic alloc_behind_entry;
  logic alloc_behind_bi;
  logic alloc_awake;

  assign alloc_set = SetW'(dhn_pkg::set_of(CFG, alloc_line_i));
  assign cam_line = bi_new_valid_i ? bi_new_line_i : alloc_line_i;
  assign alloc_onehot = decode(alloc_fire_i, spare_idx_q);

  for (genvar entry = 0; entry < N; entry++) begin : g_cam
    assign cam_match[entry] = entry_valid_q[entry] && entry_line_q[entry] == cam_line;
  end

  for (genvar bi = 0; bi < BiN; bi++) begin : g_bi_cam
    assign bi_match[bi] = bi_valid_i[bi] && bi_line_i[bi] == alloc_line_i;
    assign bi_done_onehot[bi] = bi_done_valid_i && bi_done_idx_i == BiW'(bi);
  end

  // A tail that retires or a BI entry that completes in this cycle would never
  // wake the newcomer, so the newcomer starts awake instead. A tail that
  // retires into the CompAck table passes the newcomer on to its slot.
  logic [N-1:0] plain_retire;

  assign plain_retire = handoff_i ? '0 : retire_onehot;
  assign tail_match = cam_match & tail_q;
  assign bi_tail_match = bi_match & bi_tail_q;
  assign alloc_behind_entry = (tail_match & ~plain_retire) != '0;
  assign alloc_behind_bi = (bi_tail_match & ~bi_done_onehot) != '0;
  assign alloc_awake = !alloc_behind_entry && !alloc_behind_bi && !alloc_behind_slot_i;

  assign alloc_onehot_o = alloc_onehot;
  assign alloc_awake_o = alloc_awake;
  assign alloc_bi_hit_o = bi_match != '0;

  // BI insertion at the head of its chain
  logic [N-1:0] bi_head_onehot;
  logic bi_head_found;

  assign bi_head_onehot = bi_new_valid_i ? (cam_match & ~prev_valid_q) : '0;
  assign bi_head_found  = bi_head_onehot != '0;

  // Retirement
  logic retire_valid;

  dhn_poc_sched #(
      .N(N)
  ) u_retire (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (done_i),
      .take_i       (retire_valid),
      .load_valid_i (1'b0),
      .load_idx_i   ('0),
      .valid_o      (retire_valid),
      .idx_o        (retire_idx),
      .onehot_o     (retire_onehot),
      .load_o       (),
      .next_idx_o   (),
      .next_onehot_o()
  );

  assign retire_fire = retire_valid;

  assign retire_fire_o = retire_fire;
  assign retire_idx_o = retire_idx;
  assign retire_onehot_o = retire_onehot;

  // Chain place handed to the CompAck table, with a newcomer of this cycle
  logic retire_tail_match;

  assign retire_tail_match = alloc_fire_i && tail_match[retire_idx];
  assign handoff_next_valid_o = next_valid_q[retire_idx] || retire_tail_match;
  assign handoff_next_o = retire_tail_match ? spare_idx_q : next_idx_q[retire_idx];
  assign handoff_tail_o = tail_q[retire_idx] && !retire_tail_match;
  assign retire_line_o = entry_line_q[retire_idx];
  assign retire_set_o = entry_set_q[retire_idx];
  assign retire_way_valid_o = entry_way_valid_q[retire_idx];
  assign retire_way_o = entry_way_q[retire_idx];

  // Wake-up
  logic [N-1:0] chain_wake;
  logic retired_q;
  logic [SetW-1:0] retired_set_q;

  always_comb begin
    chain_wake = '0;
    if (retire_fire && next_valid_q[retire_idx]) begin
      chain_wake[next_idx_q[retire_idx]] = !handoff_i;
    end
    if (slot_wake_valid_i) begin
      chain_wake[slot_wake_idx_i] = 1'b1;
    end
    for (int unsigned bi = 0; bi < BiN; bi++) begin
      if (bi_done_onehot[bi] && bi_next_valid_q[bi]) begin
        chain_wake[bi_next_idx_q[bi]] = 1'b1;
      end
    end
  end

  // Sleepers on a full tracker or an excluded set try again after any BI
  // completion, or a retirement or freed CompAck slot in their set, seen a
  // cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q     <= 1'b0;
      retired_set_q <= '0;
    end else begin
      retired_q     <= retire_fire;
      retired_set_q <= entry_set_q[retire_idx];
    end
  end

  for (genvar entry = 0; entry < N; entry++) begin : g_wait_event
    assign wait_event_o[entry] = bi_done_valid_i
        || (retired_q && entry_set_q[entry] == retired_set_q)
        || (slot_freed_valid_i && entry_set_q[entry] == slot_freed_set_i);
  end

  assign chain_wake_o = chain_wake;

  // Entry and chain storage
  for (genvar entry = 0; entry < N; entry++) begin : g_store
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_valid_q[entry]     <= 1'b0;
        entry_way_valid_q[entry] <= 1'b0;
        prev_valid_q[entry]      <= 1'b0;
        next_valid_q[entry]      <= 1'b0;
        tail_q[entry]            <= 1'b0;
      end else if (retire_onehot[entry]) begin
        entry_valid_q[entry]     <= 1'b0;
        entry_way_valid_q[entry] <= 1'b0;
        prev_valid_q[entry]      <= 1'b0;
        next_valid_q[entry]      <= 1'b0;
        tail_q[entry]            <= 1'b0;
      end else if (alloc_onehot[entry]) begin
        entry_valid_q[entry]     <= 1'b1;
        entry_way_valid_q[entry] <= 1'b0;
        prev_valid_q[entry]      <= !alloc_awake;
        next_valid_q[entry]      <= 1'b0;
        tail_q[entry]            <= 1'b1;
      end else begin
        // Chain links
        if (alloc_fire_i && tail_match[entry]) begin
          next_valid_q[entry] <= 1'b1;
          tail_q[entry]       <= 1'b0;
        end
        if (chain_wake[entry]) begin
          prev_valid_q[entry] <= 1'b0;
        end
        if (bi_head_onehot[entry]) begin
          prev_valid_q[entry] <= 1'b1;
        end

        // Way recorded by a pass that leaves the line in the directory. A
        // broadcast pass changes nothing, and its rewrite pass records the way.
        if (result_record_i[entry]) begin
          entry_way_valid_q[entry] <= !result_entry_freed_i && !result_broadcast_i
              && (result_dir_hit_i || allocates(entry_op_q[entry]));
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_onehot[entry]) begin
        entry_line_q[entry] <= alloc_line_i;
        entry_set_q[entry]  <= alloc_set;
        entry_op_q[entry]   <= alloc_op_i;
        entry_src_q[entry]  <= alloc_src_i;
        entry_txn_q[entry]  <= alloc_txn_i;
      end
      if (alloc_fire_i && tail_match[entry]) begin
        next_idx_q[entry] <= spare_idx_q;
      end
      if (result_record_i[entry]) begin
        entry_way_q[entry] <= result_way_i;
      end
    end
  end

  for (genvar bi = 0; bi < BiN; bi++) begin : g_bi_chain
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bi_next_valid_q[bi] <= 1'b0;
        bi_tail_q[bi]       <= 1'b0;
      end else if (bi_new_valid_i && bi_new_idx_i == BiW'(bi)) begin
        bi_next_valid_q[bi] <= bi_head_found;
        bi_tail_q[bi]       <= !bi_head_found;
      end else if (bi_done_onehot[bi]) begin
        bi_next_valid_q[bi] <= 1'b0;
        bi_tail_q[bi]       <= 1'b0;
      end else if (alloc_fire_i && bi_tail_match[bi]) begin
        bi_next_valid_q[bi] <= 1'b1;
        bi_tail_q[bi]       <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (bi_new_valid_i && bi_new_idx_i == BiW'(bi)) begin
        bi_next_idx_q[bi] <= encode(bi_head_onehot);
      end else if (alloc_fire_i && bi_tail_match[bi]) begin
        bi_next_idx_q[bi] <= spare_idx_q;
      end
    end
  end

  // Region lookup for entries that slept or replayed, and for I/O requests.
  // The region filter registers its match, so the result is applied a cycle
  // after the line is sent, together with the BI compare of the lookup cycle.
  // A line under BI counts as a hit.
  logic lookup_valid;
  logic [IdxW-1:0] lookup_idx;
  logic [N-1:0] lookup_onehot;
  logic lookup_bi_match;
  logic [N-1:0] pending_onehot_q;
  logic pending_bi_q;

  dhn_poc_sched #(
      .N(N)
  ) u_lookup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wants_lookup_i & ~pending_onehot_q),
      .take_i       (lookup_valid),
      .load_valid_i (1'b0),
      .load_idx_i   ('0),
      .valid_o      (lookup_valid),
      .idx_o        (lookup_idx),
      .onehot_o     (lookup_onehot),
      .load_o       (),
      .next_idx_o   (),
      .next_onehot_o()
  );

  assign lookup_line_o = entry_line_q[lookup_idx];

  always_comb begin
    lookup_bi_match = 1'b0;
    for (int unsigned bi = 0; bi < BiN; bi++) begin
      lookup_bi_match = lookup_bi_match || (bi_valid_i[bi] && bi_line_i[bi] == lookup_line_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_onehot_q <= '0;
      pending_bi_q     <= 1'b0;
    end else begin
      pending_onehot_q <= lookup_valid ? (lookup_onehot & wants_lookup_i) : '0;
      pending_bi_q     <= lookup_bi_match;
    end
  end

  assign lookup_apply_o = pending_onehot_q & wants_lookup_i;
  assign lookup_hit_o = lookup_hit_i || pending_bi_q;
  assign mem_done_line_o = entry_line_q[mem_done_idx_i];

  // Outputs
  assign entry_valid_o = entry_valid_q;
  assign entry_line_o = entry_line_q;
  assign entry_set_o = entry_set_q;
  assign entry_way_valid_o = entry_way_valid_q;
  assign entry_way_o = entry_way_q;
  assign entry_op_o = entry_op_q;
  assign entry_src_o = entry_src_q;
  assign entry_txn_o = entry_txn_q;
  assign prev_valid_o = prev_valid_q;
  assign bi_head_o = bi_head_onehot;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Chains
  a_alloc_spare_free: assert property (alloc_fire_i |-> !entry_valid_q[spare_idx_q]);
  a_one_tail: assert property ($onehot0(tail_match));
  a_one_bi_match: assert property ($onehot0(bi_match));
  a_tail_or_bi_tail: assert property (alloc_fire_i |-> !(tail_match != '0 && bi_tail_match != '0));
  a_bi_head_unique: assert property ($onehot0(bi_head_onehot));
  a_bi_head_unrecorded: assert property ((bi_head_onehot & (entry_way_valid_q | retire_onehot))
    == '0);
  a_bi_new_not_done: assert property (bi_new_valid_i && bi_done_valid_i |-> bi_new_idx_i != bi_done_idx_i);
  a_wake_valid: assert property ((chain_wake & ~entry_valid_q) == '0);

  // Retirement
  a_retire_valid: assert property (retire_fire |-> entry_valid_q[retire_idx]);
  a_free_consistent: assert property ((free_q & entry_valid_q) == '0);
  a_free_count: assert property (32'($countones(free_q)) + 32'($countones(entry_valid_q))
    + 32'(spare_valid_q) == N);
  a_handoff_retires: assert property (handoff_i |-> retire_fire && allocates(entry_op_q[retire_idx]));
  a_lookup_one_pending: assert property ($onehot0(pending_onehot_q));
  a_handoff_tail_alone: assert property (alloc_fire_i |-> !(alloc_behind_slot_i
    && (alloc_behind_entry || alloc_behind_bi)));
  // verilog_format: on
`endif

endmodule
