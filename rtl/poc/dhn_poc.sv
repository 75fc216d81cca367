// Point-of-coherence queue: 64 transaction entries that progress in parallel.
//
// In its allocation cycle a request is compared with every entry and every
// back-invalidation (BI) entry in the entry table, and either sleeps at the
// tail of its line's chain or starts awake with its region result. Each entry
// carries out its own F5 plan through one round-robin scheduler per output. A
// finished entry retires, one a cycle, and wakes the next entry of its chain.
// An entry that waits only for a CompAck retires into the CompAck table, which
// keeps its line's hazard until the CompAck arrives, and a read served from
// memory gets there as soon as its memory read leaves with its CompData. The
// F5 result is taken a cycle late from a register, together with the word of
// the memory master on whether it sent the read itself, and so is every memory
// completion.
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
    localparam int unsigned HomeTxnW = dhn_pkg::HomeTxnW,
    localparam int unsigned AckSlotW = dhn_pkg::clog2_min1(CFG.CompAckSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    // Admission from the ingress
    input  logic      alloc_valid_i,
    input  req_flit_t alloc_flit_i,
    output logic      alloc_ready_o,

    // I/O ports: admission, entries shared with the agents, completions
    input logic [1:0] io_req_valid_i,
    input io_req_t [1:0] io_req_i,
    output logic [1:0] io_req_ready_o,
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

    // Region registers, answered a cycle after the line. Port 0 looks up the
    // ingress's allocation register, port 1 our own lookup line.
    output logic [LineW-1:0] region_line_o,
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
    output logic      late_handoff_valid_o,
    output mem_job_t  late_handoff_o,
    input  logic      mem_done_valid_i,
    input  mem_done_t mem_done_i,

    // Reads sent from F5, a cycle after F5, and the CompAck spare kept for them
    input  logic                direct_sent_i,
    input  logic                direct_sent_handoff_i,
    input  logic [    BufW-1:0] direct_sent_line_i,
    output logic                direct_slot_valid_o,
    output logic [AckSlotW-1:0] direct_slot_o,

    // Responses to agents
    output logic      dat_job_valid_o,
    output dat_job_t  dat_job_o,
    input  logic      dat_job_ready_i,
    output logic      rsp_valid_o,
    output rsp_flit_t rsp_flit_o,
    input  logic      rsp_ready_i,

    // From agents
    input  logic                compack_valid_i,
    input  logic [HomeTxnW-1:0] compack_home_txn_i,
    input  logic                wb_data_valid_i,
    input  logic [    IdxW-1:0] wb_data_idx_i,
    input  logic [    IdxW-1:0] wb_query_idx_i,
    output logic [    BufW-1:0] wb_query_buf_o,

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
  localparam int unsigned SlotW = clog2_min1(CFG.CompAckSlots);
  localparam int unsigned UsedW = $clog2(CFG.CompAckSlots + 1);
  localparam int unsigned Ways = CFG.NumWays;

  function automatic logic [N-1:0] decode(logic valid, logic [IdxW-1:0] index);
    return valid ? (N'(1) << index) : '0;
  endfunction

  // Entry table
  logic [N-1:0] entry_valid;
  logic [N-1:0][LineW-1:0] entry_line;
  logic [N-1:0][SetW-1:0] entry_set;
  logic [N-1:0] entry_way_valid;
  logic [N-1:0][WayW-1:0] entry_way;
  req_op_e [N-1:0] entry_op;
  logic [N-1:0][AgentIdW-1:0] entry_src;
  logic [N-1:0][TxnW-1:0] entry_txn;
  logic [N-1:0] prev_valid;
  logic [N-1:0] bi_head_onehot;
  logic [N-1:0] chain_wake;
  logic [N-1:0] wait_event;
  logic [N-1:0] lookup_apply;
  logic lookup_hit;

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
  logic [N-1:0] ack_pending;
  logic [N-1:0] ack_slot_valid;
  logic [N-1:0][SlotW-1:0] ack_slot;
  logic [N-1:0] mem_write;
  logic [N-1:0] direct_ok;
  logic [N-1:0] buf_valid;
  logic [N-1:0][BufW-1:0] buf_idx;
  pipe_pass_e [N-1:0] pass;
  logic [N-1:0] first_pass;
  logic [N-1:0] region_hit;
  logic [N-1:0][Agents-1:0] holders;
  logic [N-1:0] owner_valid;
  logic [N-1:0][AgentIdW-1:0] owner;
  snp_op_e [N-1:0] snoop_op;
  rsp_op_e [N-1:0] rsp_op;
  line_state_e [N-1:0] grant_state;
  resp_err_e [N-1:0] err;

  // Allocation stage with the entry table and the region lookup

  // A BI entry joins its chain through the same CAM, so it holds off
  // allocation for its cycle.
  logic spare_valid;
  logic [IdxW-1:0] spare_idx;
  logic alloc_fire;
  logic [LineW-1:0] alloc_line;
  logic [SetW-1:0] alloc_set;
  logic [N-1:0] alloc_onehot;
  logic alloc_awake;
  logic alloc_bi_hit;
  logic alloc_read;
  logic alloc_io;
  req_op_e alloc_op;
  logic [AgentIdW-1:0] alloc_src;
  logic [TxnW-1:0] alloc_txn;
  logic [BufW-1:0] alloc_io_buf;
  logic [N-1:0] result_onehot;
  logic result_proceed;
  logic [IdxW-1:0] result_idx;
  logic retire_fire;
  logic [IdxW-1:0] retire_idx;
  logic [N-1:0] retire_onehot;
  logic handoff;
  logic handoff_next_valid;
  logic [IdxW-1:0] handoff_next;
  logic handoff_tail;
  logic [LineW-1:0] retire_line;
  logic [SetW-1:0] retire_set;
  logic retire_way_valid;
  logic [WayW-1:0] retire_way;
  logic alloc_behind_slot;
  logic alloc_slot_match;
  logic slot_wake_valid;
  logic [IdxW-1:0] slot_wake_idx;
  logic slot_freed_valid;
  logic [SetW-1:0] slot_freed_set;

  // F5 result, a cycle late
  logic result_valid_q;
  pipe_result_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= result_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      result_q <= result_i;
    end
  end

  // Memory completion, a cycle late. Only the late hand-off and the error
  // log's line still look at the completion of their own cycle.
  logic mem_done_valid_q;
  mem_done_t mem_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_done_valid_q <= 1'b0;
    end else begin
      mem_done_valid_q <= mem_done_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_done_valid_i) begin
      mem_done_q <= mem_done_i;
    end
  end

  assign alloc_set = SetW'(dhn_pkg::set_of(CFG, alloc_line));
  assign result_idx = IdxW'(result_q.poc_idx);
  assign result_onehot = decode(result_valid_q, result_idx);
  assign result_proceed = result_valid_q && result_q.outcome == OutProceed;

  // BI insertion, a cycle after the tracker reports it. Its CAM cycle then
  // closes the allocation stage from our own register, so the ingress's ready
  // never waits on the tracker. A newcomer of the report cycle is found by the
  // insertion and sleeps behind the BI entry.
  logic bi_insert_valid_q;
  logic [BiW-1:0] bi_insert_idx_q;
  logic [LineW-1:0] bi_insert_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_insert_valid_q <= 1'b0;
    end else begin
      bi_insert_valid_q <= bi_new_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bi_new_valid_i) begin
      bi_insert_idx_q  <= bi_new_idx_i;
      bi_insert_line_q <= bi_new_line_i;
    end
  end

  dhn_poc_store #(
      .CFG(CFG)
  ) u_store (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .spare_valid_o       (spare_valid),
      .spare_idx_o         (spare_idx),
      .alloc_fire_i        (alloc_fire),
      .alloc_line_i        (alloc_line),
      .alloc_op_i          (alloc_op),
      .alloc_src_i         (alloc_src),
      .alloc_txn_i         (alloc_txn),
      .alloc_onehot_o      (alloc_onehot),
      .alloc_awake_o       (alloc_awake),
      .alloc_bi_hit_o      (alloc_bi_hit),
      .alloc_behind_slot_i (alloc_behind_slot),
      .bi_valid_i          (bi_valid_i),
      .bi_line_i           (bi_line_i),
      .bi_new_valid_i      (bi_insert_valid_q),
      .bi_new_idx_i        (bi_insert_idx_q),
      .bi_new_line_i       (bi_insert_line_q),
      .bi_done_valid_i     (bi_done_valid_i),
      .bi_done_idx_i       (bi_done_idx_i),
      .result_record_i     (result_proceed ? result_onehot : '0),
      .result_entry_freed_i(result_q.entry_freed),
      .result_broadcast_i  (result_q.broadcast),
      .result_dir_hit_i    (result_q.dir_hit),
      .result_way_i        (result_q.way),
      .done_i              (done),
      .retire_fire_o       (retire_fire),
      .retire_idx_o        (retire_idx),
      .retire_onehot_o     (retire_onehot),
      .handoff_i           (handoff),
      .handoff_next_valid_o(handoff_next_valid),
      .handoff_next_o      (handoff_next),
      .handoff_tail_o      (handoff_tail),
      .retire_line_o       (retire_line),
      .retire_set_o        (retire_set),
      .retire_way_valid_o  (retire_way_valid),
      .retire_way_o        (retire_way),
      .slot_wake_valid_i   (slot_wake_valid),
      .slot_wake_idx_i     (slot_wake_idx),
      .slot_freed_valid_i  (slot_freed_valid),
      .slot_freed_set_i    (slot_freed_set),
      .entry_valid_o       (entry_valid),
      .entry_line_o        (entry_line),
      .entry_set_o         (entry_set),
      .entry_way_valid_o   (entry_way_valid),
      .entry_way_o         (entry_way),
      .entry_op_o          (entry_op),
      .entry_src_o         (entry_src),
      .entry_txn_o         (entry_txn),
      .prev_valid_o        (prev_valid),
      .bi_head_o           (bi_head_onehot),
      .chain_wake_o        (chain_wake),
      .wait_event_o        (wait_event),
      .wants_lookup_i      (wants_lookup),
      .lookup_apply_o      (lookup_apply),
      .lookup_line_o       (region_line_o),
      .lookup_hit_i        (region_hit_i[1]),
      .lookup_hit_o        (lookup_hit),
      .mem_done_idx_i      (IdxW'(mem_done_i.home_txn)),
      .mem_done_line_o     (mem_done_line_o)
  );

  assign alloc_read = is_atomic(
      alloc_op
  ) || alloc_op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique};

  // Write strobes of the I/O slots, a cycle late. A port settles a burst's
  // strobes before it issues the burst's line request and reuses the slot
  // only after we release the write, and an entry reads them only after its
  // pipeline pass, so the copy is never stale where it is used. It keeps the
  // ports' strobes off our memory job and keep mask.
  logic [1:0][MaxIoSlots-1:0][LineBytes-1:0] io_strb_q;

  always_ff @(posedge clk_i) begin
    io_strb_q <= io_strb_i;
  end

  // I/O ports and the choice of request for the allocation stage
  logic [N-1:0] strobed;
  logic [N-1:0] io_hold;
  logic [N-1:0] io_release;
  logic [LineBytes-1:0] io_mem_strb;
  logic [N-1:0] mem_next_onehot;

  dhn_poc_io #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .io_req_t  (io_req_t),
      .io_done_t (io_done_t),
      .mem_done_t(mem_done_t)
  ) u_io (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_open_i      (spare_valid && !bi_insert_valid_q),
      .agent_valid_i     (alloc_valid_i),
      .agent_flit_i      (alloc_flit_i),
      .agent_ready_o     (alloc_ready_o),
      .io_req_valid_i    (io_req_valid_i),
      .io_req_i          (io_req_i),
      .io_req_ready_o    (io_req_ready_o),
      .alloc_fire_o      (alloc_fire),
      .alloc_io_o        (alloc_io),
      .alloc_line_o      (alloc_line),
      .alloc_op_o        (alloc_op),
      .alloc_src_o       (alloc_src),
      .alloc_txn_o       (alloc_txn),
      .alloc_buf_line_o  (alloc_io_buf),
      .region_line_o     (),
      .entry_op_i        (entry_op),
      .entry_src_i       (entry_src),
      .entry_txn_i       (entry_txn),
      .entry_err_i       (err),
      .entry_strobed_i   (strobed),
      .entry_hold_i      (io_hold),
      .retire_fire_i     (retire_fire),
      .retire_idx_i      (retire_idx),
      .mem_done_valid_i  (mem_done_valid_q),
      .mem_done_i        (mem_done_q),
      .read_done_valid_o (io_read_done_valid_o),
      .read_done_o       (io_read_done_o),
      .write_done_valid_o(io_write_done_valid_o),
      .write_done_o      (io_write_done_o),
      .release_valid_i   (io_release_valid_i),
      .release_slot_i    (io_release_slot_i),
      .release_o         (io_release),
      .strb_i            (io_strb_q),
      .mem_onehot_i      (mem_next_onehot),
      .mem_strb_o        (io_mem_strb),
      .keep_idx_i        (keep_idx_i),
      .keep_mask_o       (keep_mask_o)
  );

  // Accepted I/O requests are only counted, so they are reported a cycle late
  logic [1:0] io_accept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_accept_q <= '0;
    end else begin
      io_accept_q[0] <= alloc_fire && alloc_io && alloc_op == ReqIoRead;
      io_accept_q[1] <= alloc_fire && alloc_io && alloc_op != ReqIoRead;
    end
  end

  assign io_accept_o = io_accept_q;

  // The region filter registers the lookup of the ingress's allocation
  // register, so an awake agent newcomer gets its region result a cycle after
  // allocation, ORed with the BI compare of its allocation cycle. The result
  // cannot go stale in that cycle: a count that reaches zero only leaves a
  // harmless hit, and a line that misses is in no directory entry, so it
  // cannot become a victim before the result lands. I/O requests look the
  // registers up through the lookup port like a woken sleeper.
  logic region_late_valid_q;
  logic [IdxW-1:0] region_late_idx_q;
  logic region_late_bi_q;
  logic region_late_read_q;
  logic region_late_hit;
  logic [N-1:0] region_late_onehot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_late_valid_q <= 1'b0;
    end else begin
      region_late_valid_q <= alloc_fire && alloc_awake && !alloc_io;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      region_late_idx_q  <= spare_idx;
      region_late_bi_q   <= alloc_bi_hit;
      region_late_read_q <= alloc_read;
    end
  end

  assign region_late_hit = region_hit_i[0] || region_late_bi_q;
  assign region_late_onehot = decode(region_late_valid_q, region_late_idx_q);

  // Line held for a region-miss read. It is reserved ahead through the agent
  // port whenever it is empty and no entry waits for a line, so the read takes
  // it in the cycle its region result lands and its memory job starts at once.
  logic held_valid_q;
  logic [BufW-1:0] held_idx_q;
  logic held_refill;
  logic held_take;
  logic [N-1:0] held_gnt;

  assign held_take = region_late_valid_q && region_late_read_q && !region_late_hit && held_valid_q;
  assign held_gnt  = held_take ? region_late_onehot : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_idx_q   <= '0;
    end else if (held_refill && buf_rsv_gnt_i) begin
      held_valid_q <= 1'b1;
      held_idx_q   <= buf_rsv_idx_i;
    end else if (held_take) begin
      held_valid_q <= 1'b0;
    end
  end

  // Schedulers

  // Buffer reservation, the allocation stage first
  logic bufsel_valid;
  logic [IdxW-1:0] bufsel_idx;
  logic [N-1:0] bufsel_onehot;
  logic bufsel_req;
  logic bufsel_take;
  logic [N-1:0] buf_gnt;

  assign bufsel_req = bufsel_valid && wants_buf[bufsel_idx];
  assign bufsel_take = bufsel_valid && (buf_rsv_gnt_i || !wants_buf[bufsel_idx]);
  assign held_refill = !held_valid_q && !bufsel_req;
  assign buf_rsv_req_o = bufsel_req || held_refill;
  assign buf_gnt = (bufsel_req && buf_rsv_gnt_i) ? bufsel_onehot : '0;

  dhn_poc_sched #(
      .N(N)
  ) u_buf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wants_buf),
      .take_i       (bufsel_take),
      .load_valid_i (1'b0),
      .load_idx_i   ('0),
      .valid_o      (bufsel_valid),
      .idx_o        (bufsel_idx),
      .onehot_o     (bufsel_onehot),
      .load_o       (),
      .next_idx_o   (),
      .next_onehot_o()
  );

  // Read sent from F5 for the entry of the registered result
  logic [N-1:0] direct_onehot;

  assign direct_onehot = decode(direct_sent_i, result_idx);

  // Spare CompAck slots of the grant and memory jobs
  logic dat_slot_want;
  logic rsp_slot_want;
  logic mem_slot_want;
  logic late_want;
  logic mem_load_slot_valid;
  logic [SlotW-1:0] mem_load_slot;
  logic dat_slot_valid;
  logic [SlotW-1:0] dat_slot;
  logic dat_slot_waiting;
  logic dat_slot_bind;
  logic [IdxW-1:0] dat_slot_entry;
  logic rsp_slot_valid;
  logic [SlotW-1:0] rsp_slot;
  logic rsp_slot_waiting;
  logic rsp_slot_bind;
  logic [IdxW-1:0] rsp_slot_entry;
  logic mem_slot_valid;
  logic [SlotW-1:0] mem_slot;
  logic mem_slot_waiting;
  logic mem_slot_bind;
  logic [IdxW-1:0] mem_slot_entry;
  logic [N-1:0] handoff_ok;
  logic [N-1:0] late_handoff_ok;
  logic late_valid;
  logic [IdxW-1:0] late_idx;
  logic [N-1:0] late_onehot;
  logic late_slot_valid;
  logic [SlotW-1:0] late_slot;
  logic late_fire;
  logic mem_bind;
  logic [IdxW-1:0] mem_bind_entry;
  logic [SlotW-1:0] mem_bind_slot;
  logic [SlotW-1:0] direct_slot;

  // Memory jobs, buffer release, snoop jobs and Comp or WbGrant responses
  logic [N-1:0] mem_take;
  logic [N-1:0] buf_free_apply;
  logic [N-1:0] snoop_take;
  logic [N-1:0] rsp_take;

  dhn_poc_out #(
      .CFG        (CFG),
      .rsp_flit_t (rsp_flit_t),
      .snoop_job_t(snoop_job_t),
      .mem_job_t  (mem_job_t)
  ) u_out (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .entry_line_i      (entry_line),
      .entry_src_i       (entry_src),
      .entry_txn_i       (entry_txn),
      .snoop_op_i        (snoop_op),
      .holders_i         (holders),
      .buf_valid_i       (buf_valid),
      .buf_idx_i         (buf_idx),
      .rsp_op_i          (rsp_op),
      .grant_state_i     (grant_state),
      .err_i             (err),
      .wants_mem_i       (wants_mem),
      .mem_write_i       (mem_write),
      .handoff_ok_i      (handoff_ok),
      .mem_slot_want_o   (mem_slot_want),
      .mem_slot_valid_i  (mem_load_slot_valid),
      .mem_slot_i        (mem_load_slot),
      .mem_slot_waiting_o(mem_slot_waiting),
      .mem_slot_bind_o   (mem_slot_bind),
      .mem_slot_entry_o  (mem_slot_entry),
      .fast_valid_i      (held_take),
      .fast_idx_i        (region_late_idx_q),
      .fast_buf_line_i   (held_idx_q),
      .mem_next_onehot_o (mem_next_onehot),
      .mem_strb_i        (io_mem_strb),
      .mem_take_o        (mem_take),
      .mem_job_valid_o   (mem_job_valid_o),
      .mem_job_o         (mem_job_o),
      .mem_job_ready_i   (mem_job_ready_i),
      .wants_buf_free_i  (wants_buf_free),
      .buf_free_apply_o  (buf_free_apply),
      .buf_free_valid_o  (buf_free_valid_o),
      .buf_free_idx_o    (buf_free_idx_o),
      .wants_snoop_i     (wants_snoop),
      .snoop_take_o      (snoop_take),
      .snoop_job_valid_o (snoop_job_valid_o),
      .snoop_job_o       (snoop_job_o),
      .snoop_job_ready_i (snoop_job_ready_i),
      .wants_rsp_i       (wants_rsp),
      .rsp_take_o        (rsp_take),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_flit_o        (rsp_flit_o),
      .rsp_ready_i       (rsp_ready_i),
      .ack_pending_i     (ack_pending),
      .slot_want_o       (rsp_slot_want),
      .slot_valid_i      (rsp_slot_valid),
      .slot_i            (rsp_slot),
      .slot_waiting_o    (rsp_slot_waiting),
      .slot_bind_o       (rsp_slot_bind),
      .slot_bind_entry_o (rsp_slot_entry)
  );

  // Hand-off of a read whose memory read is already in flight. It claims a
  // spare only while no memory job is presented, and the memory master takes
  // it in the cycle it is sent. A winner whose read completes meanwhile is
  // dropped.
  dhn_poc_sched #(
      .N(N)
  ) u_late (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (late_handoff_ok),
      .take_i       (late_valid && (late_fire || !late_handoff_ok[late_idx])),
      .load_valid_i (1'b0),
      .load_idx_i   ('0),
      .valid_o      (late_valid),
      .idx_o        (late_idx),
      .onehot_o     (late_onehot),
      .load_o       (),
      .next_idx_o   (),
      .next_onehot_o()
  );

  // The memory master no longer holds a read whose completion it reports in
  // this cycle, so that entry cannot hand off now. This is the one use of
  // the completion in its own cycle, a compare on our registered pick.
  logic late_done_now;

  assign late_done_now = mem_done_valid_i && !mem_done_i.write
      && IdxW'(mem_done_i.home_txn) == late_idx;
  assign late_want = late_valid && late_handoff_ok[late_idx] && !mem_job_valid_o && !late_done_now;
  assign late_fire = late_want && late_slot_valid;
  assign mem_bind = mem_slot_bind || late_fire;
  assign mem_bind_entry = mem_slot_bind ? mem_slot_entry : late_idx;
  assign mem_bind_slot = mem_slot_bind ? mem_slot : late_slot;
  assign late_handoff_valid_o = late_fire;

  always_comb begin
    late_handoff_o = '0;
    late_handoff_o.home_txn = HomeTxnW'(CompAckTxnBase + 32'(late_slot));
    late_handoff_o.line = entry_line[late_idx];
    late_handoff_o.buf_line = buf_idx[late_idx];
    late_handoff_o.handoff = 1'b1;
    late_handoff_o.tgt = entry_src[late_idx];
    late_handoff_o.txn = entry_txn[late_idx];
    late_handoff_o.state = grant_state[late_idx];
  end

  // CompData
  logic [N-1:0] dat_take;

  dhn_poc_respond #(
      .CFG      (CFG),
      .dat_job_t(dat_job_t)
  ) u_respond (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wants_dat_i    (wants_dat),
      .src_i          (entry_src),
      .txn_i          (entry_txn),
      .buf_idx_i      (buf_idx),
      .grant_state_i  (grant_state),
      .err_i          (err),
      .ack_pending_i  (ack_pending),
      .want_o         (dat_slot_want),
      .slot_valid_i   (dat_slot_valid),
      .slot_i         (dat_slot),
      .waiting_o      (dat_slot_waiting),
      .bind_o         (dat_slot_bind),
      .bind_entry_o   (dat_slot_entry),
      .dat_job_valid_o(dat_job_valid_o),
      .dat_job_o      (dat_job_o),
      .dat_job_ready_i(dat_job_ready_i),
      .dat_take_o     (dat_take)
  );

  // CompAck table
  logic compack_to_slot;
  logic [SlotW-1:0] compack_slot;
  logic slot_ack_valid;
  logic [IdxW-1:0] slot_ack_idx;
  logic [Ways-1:0] slot_excl_ways;
  logic [Ways-1:0] entry_excl_ways;
  // Sampled by the bandwidth monitor
  // verilator lint_off UNUSEDSIGNAL
  logic [UsedW-1:0] compack_used;
  // verilator lint_on UNUSEDSIGNAL

  assign compack_to_slot = compack_valid_i && 32'(compack_home_txn_i) >= CompAckTxnBase;
  assign compack_slot = SlotW'(32'(compack_home_txn_i) - CompAckTxnBase);

  // An entry that has nothing left but a CompAck retires into its slot,
  // unless that CompAck arrives in the same cycle.
  assign handoff = retire_fire && ack_pending[retire_idx] && ack_slot_valid[retire_idx]
      && !(compack_to_slot && compack_slot == ack_slot[retire_idx]);

  dhn_poc_compack #(
      .CFG(CFG)
  ) u_compack (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .dat_want_i            (dat_slot_want),
      .dat_spare_valid_o     (dat_slot_valid),
      .dat_spare_o           (dat_slot),
      .dat_waiting_i         (dat_slot_waiting),
      .dat_bind_i            (dat_slot_bind),
      .dat_bind_entry_i      (dat_slot_entry),
      .rsp_want_i            (rsp_slot_want),
      .rsp_spare_valid_o     (rsp_slot_valid),
      .rsp_spare_o           (rsp_slot),
      .rsp_waiting_i         (rsp_slot_waiting),
      .rsp_bind_i            (rsp_slot_bind),
      .rsp_bind_entry_i      (rsp_slot_entry),
      .mem_want_i            (mem_slot_want),
      .mem_load_spare_valid_o(mem_load_slot_valid),
      .mem_load_spare_o      (mem_load_slot),
      .mem_spare_valid_o     (mem_slot_valid),
      .mem_spare_o           (mem_slot),
      .mem_waiting_i         (mem_slot_waiting),
      .mem_bind_i            (mem_slot_bind),
      .mem_bind_entry_i      (mem_slot_entry),
      .late_want_i           (late_want),
      .late_spare_valid_o    (late_slot_valid),
      .late_spare_o          (late_slot),
      .late_bind_i           (late_fire),
      .late_bind_entry_i     (late_idx),
      .direct_spare_valid_o  (),
      .direct_spare_o        (direct_slot),
      .direct_port_valid_o   (direct_slot_valid_o),
      .direct_port_o         (direct_slot_o),
      .direct_bind_i         (direct_sent_i && direct_sent_handoff_i),
      .direct_bind_entry_i   (result_idx),
      .handoff_i             (handoff),
      .handoff_slot_i        (ack_slot[retire_idx]),
      .handoff_line_i        (retire_line),
      .handoff_set_i         (retire_set),
      .handoff_way_valid_i   (retire_way_valid),
      .handoff_way_i         (retire_way),
      .handoff_next_valid_i  (handoff_next_valid),
      .handoff_next_i        (handoff_next),
      .handoff_tail_i        (handoff_tail),
      .compack_valid_i       (compack_to_slot),
      .compack_slot_i        (compack_slot),
      .entry_ack_valid_o     (slot_ack_valid),
      .entry_ack_idx_o       (slot_ack_idx),
      .wake_valid_o          (slot_wake_valid),
      .wake_idx_o            (slot_wake_idx),
      .alloc_fire_i          (alloc_fire),
      .alloc_line_i          (alloc_line),
      .alloc_idx_i           (spare_idx),
      .alloc_behind_o        (alloc_behind_slot),
      .alloc_match_o         (alloc_slot_match),
      .excl_set_i            (excl_set_i),
      .excl_ways_o           (slot_excl_ways),
      .freed_valid_o         (slot_freed_valid),
      .freed_set_o           (slot_freed_set),
      .used_o                (compack_used)
  );

  assign excl_ways_o = entry_excl_ways | slot_excl_ways;

  // Filter pipeline issue

  pipe_op_t [N-1:0] entry_pipe_op;
  logic [N-1:0] issue_onehot;

  for (genvar entry = 0; entry < N; entry++) begin : g_pipe_op
    always_comb begin
      entry_pipe_op[entry] = '0;
      entry_pipe_op[entry].poc_idx = PocIdxW'(entry);
      entry_pipe_op[entry].op = entry_op[entry];
      entry_pipe_op[entry].pass = pass[entry];
      entry_pipe_op[entry].first_pass = first_pass[entry];
      entry_pipe_op[entry].line = entry_line[entry];
      entry_pipe_op[entry].set = dhn_pkg::MaxSetW'(entry_set[entry]);
      entry_pipe_op[entry].requester = entry_src[entry];
      entry_pipe_op[entry].txn = entry_txn[entry];
      entry_pipe_op[entry].region_hit = region_late_onehot[entry] ? region_late_bi_q
          : region_hit[entry];
      entry_pipe_op[entry].region_late = region_late_onehot[entry];
      // The pipeline clears the send bit of a region miss, which plans its own
      // read at allocation, once the filter's registered result is known
      entry_pipe_op[entry].direct = direct_ok[entry];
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
      .entry_set_i      (entry_set),
      .entry_op_i       (entry_pipe_op),
      .entry_way_valid_i(entry_way_valid),
      .entry_way_i      (entry_way),
      .alloc_valid_i    (alloc_fire),
      .alloc_idx_i      (spare_idx),
      .alloc_set_i      (alloc_set),
      .bank_ready_i     (bank_ready_i),
      .lock_valid_i     (lock_valid_i),
      .lock_set_i       (lock_set_i),
      .op_valid_o       (op_valid_o),
      .op_o             (op_o),
      .op_ready_i       (op_ready_i),
      .issue_onehot_o   (issue_onehot),
      .excl_set_i       (excl_set_i),
      .excl_ways_o      (entry_excl_ways)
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
      .alloc_idx_i  (spare_idx),
      .alloc_flit_i (alloc_flit_i),
      .wants_i      (wants_alu),
      .op_i         (entry_op),
      .src_i        (entry_src),
      .txn_i        (entry_txn),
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
  assign mem_done_onehot = decode(mem_done_valid_q, IdxW'(mem_done_q.home_txn));
  assign compack_onehot = decode(
      compack_valid_i && !compack_to_slot, IdxW'(compack_home_txn_i)
  ) | decode(
      slot_ack_valid, slot_ack_idx
  );
  assign wb_data_onehot = decode(wb_data_valid_i, wb_data_idx_i);

  for (genvar entry = 0; entry < N; entry++) begin : g_entry
    dhn_poc_entry #(
        .CFG          (CFG),
        .pipe_result_t(pipe_result_t),
        .snoop_done_t (snoop_done_t)
    ) u_entry (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .op_i(entry_op[entry]),
        .alloc_i(alloc_onehot[entry]),
        .alloc_awake_i(alloc_awake),
        .alloc_op_i(alloc_op),
        .alloc_region_i(region_late_onehot[entry]),
        .alloc_region_hit_i(region_late_hit),
        .alloc_lookup_i(alloc_io),
        .alloc_buf_i(alloc_io),
        .alloc_buf_idx_i(alloc_io_buf),
        .wake_i(chain_wake[entry]),
        .wait_event_i(wait_event[entry]),
        .has_prev_i(prev_valid[entry] || bi_head_onehot[entry]),
        .awake_o(awake[entry]),
        .waiting_o(waiting[entry]),
        .wants_lookup_o(wants_lookup[entry]),
        .lookup_i(lookup_apply[entry]),
        .lookup_hit_i(lookup_hit),
        .wants_issue_o(wants_issue[entry]),
        .issue_i(issue_onehot[entry]),
        .pass_o(pass[entry]),
        .first_pass_o(first_pass[entry]),
        .region_hit_o(region_hit[entry]),
        .holders_o(holders[entry]),
        .owner_valid_o(owner_valid[entry]),
        .owner_o(owner[entry]),
        .result_i(result_onehot[entry]),
        .result_data_i(result_q),
        .wants_buf_o(wants_buf[entry]),
        .buf_gnt_i(buf_gnt[entry] || held_gnt[entry]),
        .buf_gnt_idx_i(held_gnt[entry] ? held_idx_q : buf_rsv_idx_i),
        .buf_valid_o(buf_valid[entry]),
        .buf_idx_o(buf_idx[entry]),
        .wants_buf_free_o(wants_buf_free[entry]),
        .buf_free_i(buf_free_apply[entry]),
        .wants_snoop_o(wants_snoop[entry]),
        .snoop_op_o(snoop_op[entry]),
        .snoop_take_i(snoop_take[entry]),
        .snoop_done_i(snoop_done_onehot[entry]),
        .snoop_done_data_i(snoop_done_i),
        .wants_mem_o(wants_mem[entry]),
        .mem_write_o(mem_write[entry]),
        .direct_ok_o(direct_ok[entry]),
        .direct_sent_i(direct_onehot[entry]),
        .direct_line_i(direct_sent_line_i),
        .direct_slot_i(direct_slot),
        .mem_take_i(mem_take[entry]),
        .mem_done_i(mem_done_onehot[entry]),
        .handoff_ok_o(handoff_ok[entry]),
        .late_handoff_ok_o(late_handoff_ok[entry]),
        .handoff_take_i(mem_bind && mem_bind_entry == IdxW'(entry)),
        .handoff_slot_i(mem_bind_slot),
        .mem_err_i(mem_done_q.err),
        .wants_dat_o(wants_dat[entry]),
        .dat_take_i(dat_take[entry]),
        .wants_rsp_o(wants_rsp[entry]),
        .rsp_op_o(rsp_op[entry]),
        .rsp_take_i(rsp_take[entry]),
        .grant_state_o(grant_state[entry]),
        .err_o(err[entry]),
        .compack_i(compack_onehot[entry]),
        .ack_bind_i        ((dat_slot_bind && dat_slot_entry == IdxW'(entry))
            || (rsp_slot_bind && rsp_slot_entry == IdxW'(entry))),
        .ack_bind_slot_i((dat_slot_bind && dat_slot_entry == IdxW'(entry)) ? dat_slot : rsp_slot),
        .ack_pending_o(ack_pending[entry]),
        .ack_slot_valid_o(ack_slot_valid[entry]),
        .ack_slot_o(ack_slot[entry]),
        .wb_data_i(wb_data_onehot[entry]),
        .wants_alu_o(wants_alu[entry]),
        .alu_take_i(alu_take[entry]),
        .alu_done_i(alu_done_onehot[entry]),
        .alu_sent_i(alu_sent_onehot[entry]),
        .strobed_o(strobed[entry]),
        .io_hold_o(io_hold[entry]),
        .io_release_i(io_release[entry]),
        .done_o(done[entry]),
        .retire_i(retire_onehot[entry])
    );
  end

  assign wb_query_buf_o = buf_idx[wb_query_idx_i];

  // Fields the entries do not use
  logic unused_inputs;
  assign unused_inputs = ^{alloc_flit_i, alu_done_txn_i, alu_sent_txn_i, late_onehot};

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Only the requests that are built get entries
  a_alloc_supported: assert property (alloc_fire |-> allocates(alloc_op)
    || alloc_op inside {ReqWriteBackFull, ReqEvict, ReqIoRead, ReqIoWriteFull, ReqIoWritePart}
    || is_atomic(alloc_op));

  // Region result and chains
  a_region_late_awake: assert property (region_late_valid_q |-> awake[region_late_idx_q]
    && !retire_onehot[region_late_idx_q]);
  a_region_late_no_bi: assert property (region_late_valid_q && !region_late_hit
    |-> !(bi_insert_valid_q && bi_insert_line_q == entry_line[region_late_idx_q]));
  a_region_late_agent: assert property (region_late_valid_q
    |-> !(entry_op[region_late_idx_q] inside {ReqIoRead, ReqIoWriteFull, ReqIoWritePart}));

  // Allocation ready and the held line
  a_ready_takes: assert property (alloc_valid_i && alloc_ready_o |-> alloc_fire && !alloc_io);
  a_ready_has_entry: assert property (alloc_ready_o
    |-> spare_valid && !entry_valid[spare_idx] && !bi_insert_valid_q);
  a_held_take_miss: assert property (held_take |-> !buf_valid[region_late_idx_q]
    && !buf_gnt[region_late_idx_q]);
  a_held_reserved: assert property (held_refill && buf_rsv_gnt_i |-> !bufsel_req);
  a_sleeper_has_cause: assert property ((entry_valid & ~awake & ~prev_valid & ~waiting)
    == '0);

  // Handshakes
  a_result_valid_entry: assert property (result_valid_q |-> entry_valid[result_idx]);
  a_compack_valid_entry: assert property (compack_valid_i && !compack_to_slot
    |-> entry_valid[IdxW'(compack_home_txn_i)]);
  a_compack_in_range: assert property (compack_valid_i |-> 32'(compack_home_txn_i) < N
    || (32'(compack_home_txn_i) >= CompAckTxnBase
        && 32'(compack_home_txn_i) < CompAckTxnBase + CFG.CompAckSlots));
  a_slot_ack_entry: assert property (slot_ack_valid |-> entry_valid[slot_ack_idx]
    && ack_slot_valid[slot_ack_idx]);
  a_no_bi_beside_slot: assert property (alloc_fire |-> !(alloc_slot_match && alloc_bi_hit));
  a_direct_proceeds: assert property (direct_sent_i |-> result_proceed && !result_q.snoop_valid
    && !buf_valid[result_idx]);
  a_direct_handoff: assert property (direct_sent_i |-> direct_sent_handoff_i
    == allocates(entry_op[result_idx]));
  a_handoff_mem_take: assert property (mem_slot_bind |-> mem_take[mem_slot_entry]);
  a_mem_job_claim: assert property (mem_job_valid_o |-> mem_job_o.handoff == mem_slot_valid
    && (!mem_slot_valid || mem_job_o.home_txn == HomeTxnW'(CompAckTxnBase + 32'(mem_slot))));
  a_mem_job_strb: assert property (mem_job_valid_o |-> mem_job_o.strb == (strobed[mem_slot_entry]
    ? io_strb_q[entry_src[mem_slot_entry][0]][entry_txn[mem_slot_entry][IoSlotW-1:0]] : '1));
  a_late_alone: assert property (late_fire |-> !mem_slot_bind && !mem_done_onehot[late_idx]
    && !(mem_done_valid_i && IdxW'(mem_done_i.home_txn) == late_idx));
  a_mem_done_not_handed: assert property (mem_done_valid_i && !mem_done_i.write
    |-> entry_valid[IdxW'(mem_done_i.home_txn)]);
  a_dat_bind_one: assert property (!(dat_slot_bind && rsp_slot_bind
    && dat_slot_entry == rsp_slot_entry));
  a_alu_done_entry: assert property (alu_done_valid_i
    |-> entry_valid[IdxW'(alu_done_txn_i)]);
  a_alu_sent_entry: assert property (alu_sent_valid_i
    |-> entry_valid[IdxW'(alu_sent_txn_i)]);
  // verilog_format: on

  // The held line belongs to no entry
  logic [N-1:0] held_in_entry;

  for (genvar entry = 0; entry < N; entry++) begin : g_held
    assign held_in_entry[entry] = buf_valid[entry] && buf_idx[entry] == held_idx_q;
  end

  // verilog_format: off
  a_held_unshared: assert property (held_valid_q |-> held_in_entry == '0);
  // verilog_format: on

  // The strobes of every partial I/O write are settled until its release
  for (genvar entry = 0; entry < N; entry++) begin : g_strobe_checks
    // verilog_format: off
    a_strobe_settled: assert property (entry_valid[entry] && io_hold[entry]
      && entry_op[entry] == ReqIoWritePart
      |-> io_strb_q[entry_src[entry][0]][entry_txn[entry][IoSlotW-1:0]]
          == io_strb_i[entry_src[entry][0]][entry_txn[entry][IoSlotW-1:0]]);
    // verilog_format: on
  end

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
