// Point-of-coherence queue: 64 transaction entries that progress in parallel.
//
// In its allocation cycle a request is compared with every entry and every
// back-invalidation (BI) entry, and either sleeps at the tail of its line's
// chain or starts awake with its region result. Chains are linked lists through
// the entries, with a BI entry always at the head. Each entry carries out its
// own F5 plan through one round-robin scheduler per output. A finished entry
// retires, one a cycle, and wakes the next entry of its chain.
module dhn_poc #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type req_flit_t = dhn_pkg::req_flit_t,
    parameter type rsp_flit_t = dhn_pkg::rsp_flit_t,
    parameter type io_req_t = dhn_pkg::io_line_req_t,
    parameter type io_done_t = dhn_pkg::io_line_done_t,
    parameter type pipe_op_t = dhn_pkg::pipe_op_t,
    parameter type pipe_result_t = dhn_pkg::pipe_result_t,
    parameter type snoop_job_t = dhn_pkg::snoop_job_t,
    parameter type snoop_done_t = dhn_pkg::snoop_done_t,
    parameter type mem_job_t = dhn_pkg::mem_job_t,
    parameter type mem_done_t = dhn_pkg::mem_done_t,
    parameter type dat_job_t = dhn_pkg::dat_job_t,
    parameter type alu_job_t = dhn_pkg::alu_job_t,
    localparam int unsigned NumLocks = 6 + CFG.NumBanks * CFG.WriteQueueDepth,
    localparam int unsigned N = CFG.PocEntries,
    localparam int unsigned IdxW = dhn_pkg::clog2_min1(CFG.PocEntries),
    localparam int unsigned SetW = dhn_pkg::set_w(CFG),
    localparam int unsigned BiN = CFG.BiEntries,
    localparam int unsigned BiW = dhn_pkg::BiIdxW,
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned BufW = dhn_pkg::BufIdxW,
    localparam int unsigned HomeTxnW = dhn_pkg::HomeTxnW
) (
    input logic clk_i,
    input logic rst_ni,

    // Admission from the ingress
    input  logic      alloc_valid_i,
    input  req_flit_t alloc_flit_i,
    output logic      alloc_ready_o,
    output logic      agent_freed_o,

    // I/O ports: admission, entries shared with the agents, completions
    input logic [1:0] io_req_valid_i,
    input io_req_t [1:0] io_req_i,
    output logic [1:0] io_req_ready_o,
    input logic io_room_i,
    output logic io_take_o,
    output logic io_return_o,
    output logic [1:0] io_accept_o,
    output logic [1:0] io_read_done_valid_o,
    output io_done_t [1:0] io_read_done_o,
    output logic [1:0] io_write_done_valid_o,
    output io_done_t [1:0] io_write_done_o,
    input logic [1:0] io_release_valid_i,
    input logic [1:0][dhn_pkg::IoSlotW-1:0] io_release_slot_i,
    input logic [1:0][dhn_pkg::MaxIoSlots-1:0][dhn_pkg::LineBytes-1:0] io_strb_i,
    input logic [IdxW-1:0] keep_idx_i,
    output logic [dhn_pkg::LineBytes-1:0] keep_mask_o,

    // Region registers
    output logic [LineW-1:0] region_line_o[2],
    input  logic             region_hit_i [2],

    // Back-invalidation tracker
    input logic [  BiN-1:0] bi_valid_i,
    input logic [LineW-1:0] bi_line_i      [BiN],
    input logic             bi_new_valid_i,
    input logic [  BiW-1:0] bi_new_idx_i,
    input logic [LineW-1:0] bi_new_line_i,
    input logic             bi_done_valid_i,
    input logic [  BiW-1:0] bi_done_idx_i,

    // Data buffer
    output logic            buf_rsv_req_o,
    input  logic            buf_rsv_gnt_i,
    input  logic [BufW-1:0] buf_rsv_idx_i,
    output logic            buf_free_valid_o,
    output logic [BufW-1:0] buf_free_idx_o,

    // Snoop-filter pipeline
    output logic                                      op_valid_o,
    output pipe_op_t                                  op_o,
    input  logic                                      op_ready_i,
    input  logic         [CFG.NumBanks-1:0]           bank_ready_i,
    input  logic         [    NumLocks-1:0]           lock_valid_i,
    input  logic         [    NumLocks-1:0][SetW-1:0] lock_set_i,
    input  logic                                      result_valid_i,
    input  pipe_result_t                              result_i,
    input  logic         [        SetW-1:0]           excl_set_i,
    output logic         [ CFG.NumWays-1:0]           excl_ways_o,

    // Snoop engine
    output logic        snoop_job_valid_o,
    output snoop_job_t  snoop_job_o,
    input  logic        snoop_job_ready_i,
    input  logic        snoop_done_valid_i,
    input  snoop_done_t snoop_done_i,

    // Memory master
    output logic      mem_job_valid_o,
    output mem_job_t  mem_job_o,
    input  logic      mem_job_ready_i,
    input  logic      mem_done_valid_i,
    input  mem_done_t mem_done_i,

    // Responses to agents
    output logic      dat_job_valid_o,
    output dat_job_t  dat_job_o,
    input  logic      dat_job_ready_i,
    output logic      rsp_valid_o,
    output rsp_flit_t rsp_flit_o,
    input  logic      rsp_ready_i,

    // From agents
    input  logic            compack_valid_i,
    input  logic [IdxW-1:0] compack_idx_i,
    input  logic            wb_data_valid_i,
    input  logic [IdxW-1:0] wb_data_idx_i,
    input  logic [IdxW-1:0] wb_query_idx_i,
    output logic [BufW-1:0] wb_query_buf_o,

    // Far-atomics ALU
    output logic                    alu_job_valid_o,
    output alu_job_t                alu_job_o,
    input  logic                    alu_job_ready_i,
    input  logic                    alu_done_valid_i,
    input  logic     [HomeTxnW-1:0] alu_done_txn_i,
    input  logic                    alu_sent_valid_i,
    input  logic     [HomeTxnW-1:0] alu_sent_txn_i,
    output logic                    alu_work_o,

    // Line of a memory completion, for the error log
    output logic [LineW-1:0] mem_done_line_o
);

  import dhn_pkg::*;

  localparam int unsigned Agents = CFG.NumAgents;
  localparam int unsigned WayW = WayIdxW;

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

  function automatic logic [HomeTxnW-1:0] home_txn(logic [IdxW-1:0] index);
    return HomeTxnW'(index);
  endfunction

  // Entry storage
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

  // Per-entry control outputs
  logic [N-1:0] awake;
  logic [N-1:0] waiting;
  logic [N-1:0] wants_lookup;
  logic [N-1:0] wants_issue;
  logic [N-1:0] wants_buf;
  logic [N-1:0] wants_buf_free;
  logic [N-1:0] wants_snoop;
  logic [N-1:0] wants_mem;
  logic [N-1:0] wants_dat;
  logic [N-1:0] wants_rsp;
  logic [N-1:0] done;
  logic [N-1:0] ack_wait;
  logic [N-1:0] mem_write;
  logic [N-1:0] bypass_ok;
  logic [N-1:0] buf_valid;
  logic [N-1:0][BufW-1:0] buf_idx;
  pipe_pass_e [N-1:0] pass;
  logic [N-1:0] region_hit;
  logic [N-1:0][Agents-1:0] holders;
  logic [N-1:0] owner_valid;
  logic [N-1:0][AgentIdW-1:0] owner;
  snp_op_e [N-1:0] snoop_op;
  rsp_op_e [N-1:0] rsp_op;
  line_state_e [N-1:0] grant_state;
  resp_err_e [N-1:0] err;

  // Free list
  logic [N-1:0] free_q;
  logic spare_valid_q;
  logic [IdxW-1:0] spare_idx_q;
  logic alloc_fire;
  logic retire_fire;
  logic [IdxW-1:0] retire_idx;
  logic retire_released;
  logic release_fire;
  logic [N-1:0] spare_pick;

  assign spare_pick = first_set(free_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q        <= '1;
      spare_valid_q <= 1'b0;
      spare_idx_q   <= '0;
    end else begin
      if (!spare_valid_q || alloc_fire) begin
        spare_valid_q <= free_q != '0;
        spare_idx_q   <= encode(spare_pick);
      end
      free_q <= (free_q & ~((!spare_valid_q || alloc_fire) ? spare_pick : '0)) | decode(
          retire_fire, retire_idx
      );
    end
  end

  // Allocation stage with the CAM and the region lookup

  // A BI entry joins its chain through the same CAM, so it holds off
  // allocation for its cycle.
  logic [LineW-1:0] alloc_line;
  logic [SetW-1:0] alloc_set;
  logic [LineW-1:0] cam_line;
  logic [N-1:0] cam_match;
  logic [BiN-1:0] bi_match;
  logic [N-1:0] tail_match;
  logic [BiN-1:0] bi_tail_match;
  logic [BiN-1:0] bi_done_onehot;
  logic [N-1:0] retire_onehot;
  logic alloc_behind_entry;
  logic alloc_behind_bi;
  logic alloc_awake;
  logic alloc_region_hit;
  logic alloc_read;
  logic alloc_buf_req;
  logic [N-1:0] alloc_onehot;
  logic alloc_io;
  req_op_e alloc_op;
  logic [AgentIdW-1:0] alloc_src;
  logic [TxnW-1:0] alloc_txn;
  logic [BufW-1:0] alloc_io_buf;
  logic alloc_io_fast;

  assign alloc_set = alloc_line[SetW-1:0];
  assign cam_line = bi_new_valid_i ? bi_new_line_i : alloc_line;
  assign alloc_onehot = decode(alloc_fire, spare_idx_q);

  for (genvar entry = 0; entry < N; entry++) begin : g_cam
    assign cam_match[entry] = entry_valid_q[entry] && entry_line_q[entry] == cam_line;
  end

  for (genvar bi = 0; bi < BiN; bi++) begin : g_bi_cam
    assign bi_match[bi] = bi_valid_i[bi] && bi_line_i[bi] == alloc_line;
    assign bi_done_onehot[bi] = bi_done_valid_i && bi_done_idx_i == BiW'(bi);
  end

  // A tail that retires or a BI entry that completes in this cycle would never
  // wake the newcomer, so the newcomer starts awake instead.
  assign tail_match = cam_match & tail_q;
  assign bi_tail_match = bi_match & bi_tail_q;
  assign alloc_behind_entry = (tail_match & ~retire_onehot) != '0;
  assign alloc_behind_bi = (bi_tail_match & ~bi_done_onehot) != '0;
  assign alloc_awake = !alloc_behind_entry && !alloc_behind_bi;

  assign alloc_region_hit = region_hit_i[0] || bi_match != '0;
  assign alloc_read = is_atomic(alloc_op)
      || alloc_op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique};
  assign alloc_buf_req = alloc_fire && alloc_awake && alloc_read;
  assign alloc_io_fast = alloc_fire && alloc_io && alloc_awake && alloc_op == ReqIoRead;

  // I/O ports and the choice of request for the allocation stage
  logic [N-1:0] strobed;
  logic [N-1:0] io_hold;
  logic [N-1:0] io_release;
  logic [LineBytes-1:0] io_mem_strb;
  logic [IdxW-1:0] mem_out_idx;

  dhn_poc_io #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .io_req_t  (io_req_t),
      .io_done_t (io_done_t),
      .mem_done_t(mem_done_t)
  ) u_io (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_open_i      (spare_valid_q && !bi_new_valid_i),
      .agent_valid_i     (alloc_valid_i),
      .agent_flit_i      (alloc_flit_i),
      .agent_ready_o     (alloc_ready_o),
      .io_req_valid_i    (io_req_valid_i),
      .io_req_i          (io_req_i),
      .io_req_ready_o    (io_req_ready_o),
      .io_room_i         (io_room_i),
      .io_take_o         (io_take_o),
      .io_return_o       (io_return_o),
      .agent_freed_o     (agent_freed_o),
      .alloc_fire_o      (alloc_fire),
      .alloc_io_o        (alloc_io),
      .alloc_line_o      (alloc_line),
      .alloc_op_o        (alloc_op),
      .alloc_src_o       (alloc_src),
      .alloc_txn_o       (alloc_txn),
      .alloc_buf_line_o  (alloc_io_buf),
      .region_line_o     (region_line_o[0]),
      .entry_op_i        (entry_op_q),
      .entry_src_i       (entry_src_q),
      .entry_txn_i       (entry_txn_q),
      .entry_err_i       (err),
      .entry_strobed_i   (strobed),
      .entry_hold_i      (io_hold),
      .retire_fire_i     (retire_fire),
      .retire_idx_i      (retire_idx),
      .retire_released_i (retire_released),
      .release_fire_i    (release_fire),
      .mem_done_valid_i  (mem_done_valid_i),
      .mem_done_i        (mem_done_i),
      .read_done_valid_o (io_read_done_valid_o),
      .read_done_o       (io_read_done_o),
      .write_done_valid_o(io_write_done_valid_o),
      .write_done_o      (io_write_done_o),
      .release_valid_i   (io_release_valid_i),
      .release_slot_i    (io_release_slot_i),
      .release_o         (io_release),
      .strb_i            (io_strb_i),
      .mem_idx_i         (mem_out_idx),
      .mem_strb_o        (io_mem_strb),
      .keep_idx_i        (keep_idx_i),
      .keep_mask_o       (keep_mask_o)
  );

  assign io_accept_o[0] = alloc_fire && alloc_io && alloc_op == ReqIoRead;
  assign io_accept_o[1] = alloc_fire && alloc_io && alloc_op != ReqIoRead;

  // The region result of an awake newcomer is registered and applied a cycle
  // later, to keep the region match off the entry and memory-job logic. It
  // cannot go stale in that cycle: a count that reaches zero only leaves a
  // harmless hit, and a line that misses is in no directory entry, so it
  // cannot become a victim before the result lands.
  logic region_late_valid_q;
  logic [IdxW-1:0] region_late_idx_q;
  logic region_late_hit_q;
  logic region_late_fast_q;
  logic [N-1:0] region_late_onehot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_late_valid_q <= 1'b0;
      region_late_fast_q  <= 1'b0;
    end else begin
      region_late_valid_q <= alloc_fire && alloc_awake;
      region_late_fast_q  <= (alloc_buf_req && buf_rsv_gnt_i) || alloc_io_fast;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      region_late_idx_q <= spare_idx_q;
      region_late_hit_q <= alloc_region_hit;
    end
  end

  assign region_late_onehot = decode(region_late_valid_q, region_late_idx_q);

  // BI insertion at the head of its chain
  logic [N-1:0] bi_head_onehot;
  logic bi_head_found;

  assign bi_head_onehot = bi_new_valid_i ? (cam_match & ~prev_valid_q) : '0;
  assign bi_head_found  = bi_head_onehot != '0;

  // Retirement and wake-up

  logic retire_valid;
  logic [N-1:0] retire_sched_onehot;
  logic [N-1:0] chain_wake;
  logic [N-1:0] wait_event;
  logic retired_q;
  logic [SetW-1:0] retired_set_q;

  dhn_poc_sched #(
      .N(N)
  ) u_retire (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (done),
      .take_i      (retire_valid),
      .load_valid_i(1'b0),
      .load_idx_i  ('0),
      .valid_o     (retire_valid),
      .idx_o       (retire_idx),
      .onehot_o    (retire_sched_onehot)
  );

  assign retire_fire   = retire_valid;
  assign retire_onehot = retire_sched_onehot;

  // Early release. An entry that waits only for its CompAck is handed back to
  // the ingress, so the PCrdGrant and the resend overlap the CompAck. The agent
  // pool stops at its share of the entries in dhn_poc_io, so an admission that
  // arrives first waits for that CompAck and the reserved I/O entries stay
  // free. The CompAck never waits on REQ, so the wait is bounded.
  logic [N-1:0] released_q;
  logic release_valid;
  logic [IdxW-1:0] release_idx;
  logic [N-1:0] release_sched_onehot;
  logic release_ok;

  dhn_poc_sched #(
      .N(N)
  ) u_release (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (ack_wait & ~released_q),
      .take_i      (release_valid && (release_fire || !release_ok)),
      .load_valid_i(1'b0),
      .load_idx_i  ('0),
      .valid_o     (release_valid),
      .idx_o       (release_idx),
      .onehot_o    (release_sched_onehot)
  );

  // One agent_freed_o pulse a cycle, so a release waits out a plain retirement
  assign retire_released = released_q[retire_idx];
  assign release_ok = ack_wait[release_idx] && !released_q[release_idx];
  assign release_fire = release_valid && release_ok && !(retire_fire && !retire_released);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
    end else begin
      released_q <= (released_q & ~retire_onehot & ~alloc_onehot)
          | (release_fire ? release_sched_onehot : '0);
    end
  end

  always_comb begin
    chain_wake = '0;
    if (retire_fire && next_valid_q[retire_idx]) begin
      chain_wake[next_idx_q[retire_idx]] = 1'b1;
    end
    for (int unsigned bi = 0; bi < BiN; bi++) begin
      if (bi_done_onehot[bi] && bi_next_valid_q[bi]) begin
        chain_wake[bi_next_idx_q[bi]] = 1'b1;
      end
    end
  end

  // Sleepers on a full tracker or an excluded set try again after any BI
  // completion or a retirement in their set, seen a cycle later.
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
    assign wait_event[entry] = bi_done_valid_i
        || (retired_q && entry_set_q[entry] == retired_set_q);
  end

  // Entry and chain storage

  logic [N-1:0] result_onehot;
  logic result_proceed;

  assign result_onehot  = decode(result_valid_i, IdxW'(result_i.poc_idx));
  assign result_proceed = result_valid_i && result_i.outcome == OutProceed;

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
        if (alloc_fire && tail_match[entry]) begin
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
        if (result_proceed && result_onehot[entry]) begin
          entry_way_valid_q[entry] <= !result_i.entry_freed && !result_i.broadcast
              && (result_i.dir_hit || allocates(entry_op_q[entry]));
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_onehot[entry]) begin
        entry_line_q[entry] <= alloc_line;
        entry_set_q[entry]  <= alloc_set;
        entry_op_q[entry]   <= alloc_op;
        entry_src_q[entry]  <= alloc_src;
        entry_txn_q[entry]  <= alloc_txn;
      end
      if (alloc_fire && tail_match[entry]) begin
        next_idx_q[entry] <= spare_idx_q;
      end
      if (result_proceed && result_onehot[entry]) begin
        entry_way_q[entry] <= result_i.way;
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
      end else if (alloc_fire && bi_tail_match[bi]) begin
        bi_next_valid_q[bi] <= 1'b1;
        bi_tail_q[bi]       <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (bi_new_valid_i && bi_new_idx_i == BiW'(bi)) begin
        bi_next_idx_q[bi] <= encode(bi_head_onehot);
      end else if (alloc_fire && bi_tail_match[bi]) begin
        bi_next_idx_q[bi] <= spare_idx_q;
      end
    end
  end

  // Schedulers

  // Region lookup for entries that slept or replayed
  logic lookup_valid;
  logic [IdxW-1:0] lookup_idx;
  logic [N-1:0] lookup_onehot;
  logic lookup_bi_match;
  logic [N-1:0] lookup_apply;

  dhn_poc_sched #(
      .N(N)
  ) u_lookup (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (wants_lookup),
      .take_i      (lookup_valid),
      .load_valid_i(1'b0),
      .load_idx_i  ('0),
      .valid_o     (lookup_valid),
      .idx_o       (lookup_idx),
      .onehot_o    (lookup_onehot)
  );

  assign region_line_o[1] = entry_line_q[lookup_idx];

  always_comb begin
    lookup_bi_match = 1'b0;
    for (int unsigned bi = 0; bi < BiN; bi++) begin
      lookup_bi_match = lookup_bi_match || (bi_valid_i[bi] && bi_line_i[bi] == region_line_o[1]);
    end
  end

  assign lookup_apply = lookup_onehot & wants_lookup;

  // Buffer reservation, the allocation stage first
  logic bufsel_valid;
  logic [IdxW-1:0] bufsel_idx;
  logic [N-1:0] bufsel_onehot;
  logic bufsel_req;
  logic bufsel_take;
  logic [N-1:0] buf_gnt;

  assign bufsel_req = bufsel_valid && wants_buf[bufsel_idx] && !alloc_buf_req;
  assign bufsel_take = bufsel_valid && !alloc_buf_req && (buf_rsv_gnt_i || !wants_buf[bufsel_idx]);
  assign buf_rsv_req_o = alloc_buf_req || bufsel_req;
  assign buf_gnt = (bufsel_req && buf_rsv_gnt_i) ? bufsel_onehot : '0;

  dhn_poc_sched #(
      .N(N)
  ) u_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (wants_buf),
      .take_i      (bufsel_take),
      .load_valid_i(1'b0),
      .load_idx_i  ('0),
      .valid_o     (bufsel_valid),
      .idx_o       (bufsel_idx),
      .onehot_o    (bufsel_onehot)
  );

  // Buffer release
  logic bufrel_valid;
  logic [IdxW-1:0] bufrel_idx;
  logic [N-1:0] bufrel_onehot;
  logic [N-1:0] buf_free_apply;

  dhn_poc_sched #(
      .N(N)
  ) u_buf_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (wants_buf_free),
      .take_i      (bufrel_valid),
      .load_valid_i(1'b0),
      .load_idx_i  ('0),
      .valid_o     (bufrel_valid),
      .idx_o       (bufrel_idx),
      .onehot_o    (bufrel_onehot)
  );

  assign buf_free_apply   = bufrel_onehot & wants_buf_free;
  assign buf_free_valid_o = buf_free_apply != '0;
  assign buf_free_idx_o   = buf_idx[bufrel_idx];

  // Memory jobs. The F5 bypass drives the output only while the scheduler
  // presents nothing, and a bypass that is not taken is held in the
  // scheduler's register. The allocation fast path loads that register too.
  logic memsel_valid;
  logic [IdxW-1:0] memsel_idx;
  logic [N-1:0] memsel_onehot;
  logic memsel_free;
  logic mem_bypass;
  logic [IdxW-1:0] result_idx;
  logic mem_fast;
  logic mem_load;
  logic [IdxW-1:0] mem_load_idx;
  logic [N-1:0] mem_take;

  assign result_idx = IdxW'(result_i.poc_idx);
  assign mem_bypass = !memsel_valid && result_proceed && !result_i.snoop_valid
      && bypass_ok[result_idx] && (result_i.grant == GrantAtomic
      || (result_i.grant inside {GrantCompData, GrantIo} && !result_i.mem_write));
  assign mem_fast = region_late_fast_q && !region_late_hit_q;
  assign mem_load = (mem_bypass && !mem_job_ready_i) || (mem_fast && memsel_free);
  assign mem_load_idx = (mem_bypass && !mem_job_ready_i) ? result_idx : region_late_idx_q;

  dhn_poc_sched #(
      .N(N)
  ) u_mem (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (wants_mem),
      .take_i      (memsel_valid && mem_job_ready_i),
      .load_valid_i(mem_load),
      .load_idx_i  (mem_load_idx),
      .valid_o     (memsel_valid),
      .idx_o       (memsel_idx),
      .onehot_o    (memsel_onehot)
  );

  assign memsel_free = !memsel_valid || mem_job_ready_i;
  assign mem_out_idx = memsel_valid ? memsel_idx : result_idx;
  assign mem_job_valid_o = memsel_valid || mem_bypass;
  assign mem_take = mem_job_ready_i ? (memsel_valid ? memsel_onehot : decode(
      mem_bypass, result_idx
  )) : '0;

  always_comb begin
    mem_job_o = '0;
    mem_job_o.home_txn = home_txn(mem_out_idx);
    mem_job_o.write = memsel_valid && mem_write[memsel_idx];
    mem_job_o.line = entry_line_q[mem_out_idx];
    mem_job_o.buf_line = buf_idx[mem_out_idx];
    mem_job_o.strb = io_mem_strb;
  end

  // Snoop jobs and Comp or WbGrant responses
  logic [N-1:0] snoop_take;
  logic [N-1:0] rsp_take;

  dhn_poc_out #(
      .CFG        (CFG),
      .rsp_flit_t (rsp_flit_t),
      .snoop_job_t(snoop_job_t)
  ) u_out (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .entry_line_i     (entry_line_q),
      .entry_src_i      (entry_src_q),
      .entry_txn_i      (entry_txn_q),
      .snoop_op_i       (snoop_op),
      .holders_i        (holders),
      .buf_valid_i      (buf_valid),
      .buf_idx_i        (buf_idx),
      .rsp_op_i         (rsp_op),
      .grant_state_i    (grant_state),
      .err_i            (err),
      .wants_snoop_i    (wants_snoop),
      .snoop_take_o     (snoop_take),
      .snoop_job_valid_o(snoop_job_valid_o),
      .snoop_job_o      (snoop_job_o),
      .snoop_job_ready_i(snoop_job_ready_i),
      .wants_rsp_i      (wants_rsp),
      .rsp_take_o       (rsp_take),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_flit_o       (rsp_flit_o),
      .rsp_ready_i      (rsp_ready_i)
  );

  // CompData
  logic [N-1:0] dat_take;

  dhn_poc_respond #(
      .CFG      (CFG),
      .dat_job_t(dat_job_t)
  ) u_respond (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wants_dat_i    (wants_dat),
      .src_i          (entry_src_q),
      .txn_i          (entry_txn_q),
      .buf_idx_i      (buf_idx),
      .grant_state_i  (grant_state),
      .err_i          (err),
      .dat_job_valid_o(dat_job_valid_o),
      .dat_job_o      (dat_job_o),
      .dat_job_ready_i(dat_job_ready_i),
      .dat_take_o     (dat_take)
  );

  // Filter pipeline issue

  pipe_op_t [N-1:0] entry_pipe_op;
  logic [N-1:0] issue_onehot;

  for (genvar entry = 0; entry < N; entry++) begin : g_pipe_op
    always_comb begin
      entry_pipe_op[entry] = '0;
      entry_pipe_op[entry].poc_idx = PocIdxW'(entry);
      entry_pipe_op[entry].op = entry_op_q[entry];
      entry_pipe_op[entry].pass = pass[entry];
      entry_pipe_op[entry].line = entry_line_q[entry];
      entry_pipe_op[entry].requester = entry_src_q[entry];
      entry_pipe_op[entry].region_hit = region_late_onehot[entry] ? region_late_hit_q
          : region_hit[entry];
      entry_pipe_op[entry].holders = MaxAgents'(holders[entry]);
      entry_pipe_op[entry].owner_valid = owner_valid[entry];
      entry_pipe_op[entry].owner = owner[entry];
    end
  end

  dhn_poc_issue #(
      .CFG      (CFG),
      .pipe_op_t(pipe_op_t),
      .NumLocks (NumLocks)
  ) u_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wants_issue_i    (wants_issue),
      .entry_set_i      (entry_set_q),
      .entry_op_i       (entry_pipe_op),
      .entry_way_valid_i(entry_way_valid_q),
      .entry_way_i      (entry_way_q),
      .alloc_valid_i    (alloc_fire),
      .alloc_idx_i      (spare_idx_q),
      .alloc_set_i      (alloc_set),
      .bank_ready_i     (bank_ready_i),
      .lock_valid_i     (lock_valid_i),
      .lock_set_i       (lock_set_i),
      .op_valid_o       (op_valid_o),
      .op_o             (op_o),
      .op_ready_i       (op_ready_i),
      .issue_onehot_o   (issue_onehot),
      .excl_set_i       (excl_set_i),
      .excl_ways_o      (excl_ways_o)
  );

  // Far-atomic jobs
  logic [N-1:0] wants_alu;
  logic [N-1:0] alu_take;
  logic [N-1:0] alu_done_onehot;
  logic [N-1:0] alu_sent_onehot;

  dhn_poc_atomic #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .job_t     (alu_job_t)
  ) u_atomic (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_fire),
      .alloc_idx_i  (spare_idx_q),
      .alloc_flit_i (alloc_flit_i),
      .wants_i      (wants_alu),
      .op_i         (entry_op_q),
      .src_i        (entry_src_q),
      .txn_i        (entry_txn_q),
      .buf_idx_i    (buf_idx),
      .err_i        (err),
      .take_o       (alu_take),
      .job_valid_o  (alu_job_valid_o),
      .job_o        (alu_job_o),
      .job_ready_i  (alu_job_ready_i),
      .work_o       (alu_work_o)
  );

  assign alu_done_onehot = decode(alu_done_valid_i, IdxW'(alu_done_txn_i));
  assign alu_sent_onehot = decode(alu_sent_valid_i, IdxW'(alu_sent_txn_i));

  // Entry control

  logic [N-1:0] snoop_done_onehot;
  logic [N-1:0] mem_done_onehot;
  logic [N-1:0] compack_onehot;
  logic [N-1:0] wb_data_onehot;

  assign snoop_done_onehot = decode(snoop_done_valid_i, IdxW'(snoop_done_i.home_txn));
  assign mem_done_onehot = decode(mem_done_valid_i, IdxW'(mem_done_i.home_txn));
  assign compack_onehot = decode(compack_valid_i, compack_idx_i);
  assign wb_data_onehot = decode(wb_data_valid_i, wb_data_idx_i);

  for (genvar entry = 0; entry < N; entry++) begin : g_entry
    dhn_poc_entry #(
        .CFG          (CFG),
        .pipe_result_t(pipe_result_t),
        .snoop_done_t (snoop_done_t)
    ) u_entry (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .op_i              (entry_op_q[entry]),
        .alloc_i           (alloc_onehot[entry]),
        .alloc_awake_i     (alloc_awake),
        .alloc_op_i        (alloc_op),
        .alloc_region_i    (region_late_onehot[entry]),
        .alloc_region_hit_i(region_late_hit_q),
        .alloc_buf_i       ((alloc_buf_req && buf_rsv_gnt_i) || alloc_io),
        .alloc_buf_idx_i   (alloc_io ? alloc_io_buf : buf_rsv_idx_i),
        .wake_i            (chain_wake[entry]),
        .wait_event_i      (wait_event[entry]),
        .has_prev_i        (prev_valid_q[entry] || bi_head_onehot[entry]),
        .awake_o           (awake[entry]),
        .waiting_o         (waiting[entry]),
        .wants_lookup_o    (wants_lookup[entry]),
        .lookup_i          (lookup_apply[entry]),
        .lookup_hit_i      (region_hit_i[1] || lookup_bi_match),
        .wants_issue_o     (wants_issue[entry]),
        .issue_i           (issue_onehot[entry]),
        .pass_o            (pass[entry]),
        .region_hit_o      (region_hit[entry]),
        .holders_o         (holders[entry]),
        .owner_valid_o     (owner_valid[entry]),
        .owner_o           (owner[entry]),
        .result_i          (result_onehot[entry]),
        .result_data_i     (result_i),
        .wants_buf_o       (wants_buf[entry]),
        .buf_gnt_i         (buf_gnt[entry]),
        .buf_gnt_idx_i     (buf_rsv_idx_i),
        .buf_valid_o       (buf_valid[entry]),
        .buf_idx_o         (buf_idx[entry]),
        .wants_buf_free_o  (wants_buf_free[entry]),
        .buf_free_i        (buf_free_apply[entry]),
        .wants_snoop_o     (wants_snoop[entry]),
        .snoop_op_o        (snoop_op[entry]),
        .snoop_take_i      (snoop_take[entry]),
        .snoop_done_i      (snoop_done_onehot[entry]),
        .snoop_done_data_i (snoop_done_i),
        .wants_mem_o       (wants_mem[entry]),
        .mem_write_o       (mem_write[entry]),
        .bypass_ok_o       (bypass_ok[entry]),
        .mem_take_i        (mem_take[entry]),
        .mem_done_i        (mem_done_onehot[entry]),
        .mem_err_i         (mem_done_i.err),
        .wants_dat_o       (wants_dat[entry]),
        .dat_take_i        (dat_take[entry]),
        .wants_rsp_o       (wants_rsp[entry]),
        .rsp_op_o          (rsp_op[entry]),
        .rsp_take_i        (rsp_take[entry]),
        .grant_state_o     (grant_state[entry]),
        .err_o             (err[entry]),
        .compack_i         (compack_onehot[entry]),
        .wb_data_i         (wb_data_onehot[entry]),
        .wants_alu_o       (wants_alu[entry]),
        .alu_take_i        (alu_take[entry]),
        .alu_done_i        (alu_done_onehot[entry]),
        .alu_sent_i        (alu_sent_onehot[entry]),
        .strobed_o         (strobed[entry]),
        .io_hold_o         (io_hold[entry]),
        .io_release_i      (io_release[entry]),
        .ack_wait_o        (ack_wait[entry]),
        .done_o            (done[entry]),
        .retire_i          (retire_onehot[entry])
    );
  end

  assign wb_query_buf_o  = buf_idx[wb_query_idx_i];
  assign mem_done_line_o = entry_line_q[mem_done_i.home_txn[IdxW-1:0]];

  // Fields the entries do not use
  logic unused_inputs;
  assign unused_inputs = ^{alloc_flit_i, mem_done_i.write, alu_done_txn_i, alu_sent_txn_i};

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Only the requests that are built get entries
  a_alloc_supported: assert property (alloc_fire |-> allocates(alloc_op)
    || alloc_op inside {ReqWriteBackFull, ReqEvict, ReqIoRead, ReqIoWriteFull, ReqIoWritePart}
    || is_atomic(alloc_op));

  // Chains
  a_alloc_spare_free: assert property (alloc_fire |-> !entry_valid_q[spare_idx_q]);
  a_region_late_awake: assert property (region_late_valid_q |-> awake[region_late_idx_q]
    && !retire_onehot[region_late_idx_q]);
  a_region_late_no_bi: assert property (region_late_valid_q && !region_late_hit_q
    |-> !(bi_new_valid_i && bi_new_line_i == entry_line_q[region_late_idx_q]));
  a_one_tail: assert property ($onehot0(tail_match));
  a_one_bi_match: assert property ($onehot0(bi_match));
  a_tail_or_bi_tail: assert property (alloc_fire |-> !(tail_match != '0 && bi_tail_match != '0));
  a_bi_head_unique: assert property ($onehot0(bi_head_onehot));
  a_bi_head_unrecorded: assert property ((bi_head_onehot & (entry_way_valid_q | retire_onehot))
    == '0);
  a_bi_new_not_done: assert property (bi_new_valid_i && bi_done_valid_i |-> bi_new_idx_i != bi_done_idx_i);
  a_wake_valid: assert property ((chain_wake & ~entry_valid_q) == '0);
  a_sleeper_has_cause: assert property ((entry_valid_q & ~awake & ~prev_valid_q & ~waiting)
    == '0);

  // Retirement
  a_retire_valid: assert property (retire_fire |-> entry_valid_q[retire_idx]);
  a_free_consistent: assert property ((free_q & entry_valid_q) == '0);
  a_release_agent: assert property (release_fire |-> allocates(entry_op_q[release_idx]));
  a_released_valid: assert property ((released_q & ~entry_valid_q) == '0);
  a_released_ack_only: assert property ((released_q & ~ack_wait & ~done) == '0);

  // Handshakes
  a_mem_stable: assert property (mem_job_valid_o && !mem_job_ready_i
    |=> mem_job_valid_o && $stable(mem_job_o));
  a_mem_still_wanted: assert property (memsel_valid |-> wants_mem[memsel_idx]);
  a_result_valid_entry: assert property (result_valid_i |-> entry_valid_q[result_idx]);
  a_compack_valid_entry: assert property (compack_valid_i |-> entry_valid_q[compack_idx_i]);
  a_alu_done_entry: assert property (alu_done_valid_i
    |-> entry_valid_q[IdxW'(alu_done_txn_i)]);
  a_alu_sent_entry: assert property (alu_sent_valid_i
    |-> entry_valid_q[IdxW'(alu_sent_txn_i)]);
  // verilog_format: on

  // No snoop or memory job beside a BI entry of its line
  logic [BiN-1:0] snoop_job_bi;
  logic [BiN-1:0] mem_job_bi;

  for (genvar bi = 0; bi < BiN; bi++) begin : g_bi_jobs
    assign snoop_job_bi[bi] = bi_valid_i[bi] && bi_line_i[bi] == snoop_job_o.line;
    assign mem_job_bi[bi]   = bi_valid_i[bi] && bi_line_i[bi] == mem_job_o.line;
  end

  // verilog_format: off
  a_snoop_job_no_bi: assert property (snoop_job_valid_o |-> snoop_job_bi == '0);
  a_mem_job_no_bi: assert property (mem_job_valid_o |-> mem_job_bi == '0);
  // verilog_format: on
`endif

endmodule
