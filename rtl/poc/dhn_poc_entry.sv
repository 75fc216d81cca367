// Control state of one POC entry.
//
// An entry sleeps until it heads its line's chain, looks the region registers
// up, and is issued into the snoop-filter pipeline until a pass proceeds. The
// F5 plan then becomes a set of independent flags (snoop, memory read, data or
// response to send, CompAck, writeback data, memory write) that the owning
// schedulers clear one by one, and the entry asks to retire when all are clear
// and its buffer line has been handed back. An entry whose grant took a
// CompAck slot retires without waiting for the CompAck. A read served from
// memory can hand its CompData and its buffer line to the memory read itself,
// and then retires before the data is back. The pipeline may also send that
// read from F5, and then the entry learns of it with its registered result.
module dhn_poc_entry #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type pipe_result_t = dhn_pkg::pipe_result_t,
    parameter type snoop_done_t = dhn_pkg::snoop_done_t,
    localparam int unsigned Agents = CFG.NumAgents,
    localparam int unsigned SlotW = dhn_pkg::clog2_min1(CFG.CompAckSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    input dhn_pkg::req_op_e op_i,

    // Allocation
    input logic                                    alloc_i,
    input logic                                    alloc_awake_i,
    input logic                                    alloc_region_i,
    input logic                                    alloc_region_hit_i,
    input logic                                    alloc_lookup_i,
    input logic                                    alloc_buf_i,
    input logic             [dhn_pkg::BufIdxW-1:0] alloc_buf_idx_i,
    input dhn_pkg::req_op_e                        alloc_op_i,

    // Sleep and wake
    input  logic wake_i,
    input  logic wait_event_i,
    input  logic has_prev_i,
    output logic awake_o,
    output logic waiting_o,

    // Region lookup before a pass
    output logic wants_lookup_o,
    input  logic lookup_i,
    input  logic lookup_hit_i,

    // Pipeline
    output logic                                        wants_issue_o,
    input  logic                                        issue_i,
    output dhn_pkg::pipe_pass_e                         pass_o,
    output logic                                        first_pass_o,
    output logic                                        region_hit_o,
    output logic                [           Agents-1:0] holders_o,
    output logic                                        owner_valid_o,
    output logic                [dhn_pkg::AgentIdW-1:0] owner_o,
    input  logic                                        result_i,
    input  pipe_result_t                                result_data_i,

    // Buffer line
    output logic                        wants_buf_o,
    input  logic                        buf_gnt_i,
    input  logic [dhn_pkg::BufIdxW-1:0] buf_gnt_idx_i,
    output logic                        buf_valid_o,
    output logic [dhn_pkg::BufIdxW-1:0] buf_idx_o,
    output logic                        wants_buf_free_o,
    input  logic                        buf_free_i,

    // Snoop job
    output logic             wants_snoop_o,
    output dhn_pkg::snp_op_e snoop_op_o,
    input  logic             snoop_take_i,
    input  logic             snoop_done_i,
    input  snoop_done_t      snoop_done_data_i,

    // Memory job
    output logic                                      wants_mem_o,
    output logic                                      mem_write_o,
    output logic                                      direct_ok_o,
    input  logic                                      direct_sent_i,
    input  logic               [dhn_pkg::BufIdxW-1:0] direct_line_i,
    input  logic               [           SlotW-1:0] direct_slot_i,
    input  logic                                      mem_take_i,
    input  logic                                      mem_done_i,
    output logic                                      handoff_ok_o,
    output logic                                      late_handoff_ok_o,
    input  logic                                      handoff_take_i,
    input  logic               [           SlotW-1:0] handoff_slot_i,
    input  dhn_pkg::resp_err_e                        mem_err_i,

    // Responses to the requester
    output logic                             wants_dat_o,
    input  logic                             dat_take_i,
    output logic                             wants_rsp_o,
    output dhn_pkg::rsp_op_e                 rsp_op_o,
    input  logic                             rsp_take_i,
    output dhn_pkg::line_state_e             grant_state_o,
    output dhn_pkg::resp_err_e               err_o,
    input  logic                             compack_i,
    input  logic                             ack_bind_i,
    input  logic                 [SlotW-1:0] ack_bind_slot_i,
    output logic                             ack_pending_o,
    output logic                             ack_slot_valid_o,
    output logic                 [SlotW-1:0] ack_slot_o,
    input  logic                             wb_data_i,

    // Far-atomic ALU job and its AtomicData
    output logic wants_alu_o,
    input  logic alu_take_i,
    input  logic alu_done_i,
    input  logic alu_sent_i,
    // I/O line request: strobed memory write and in-order release
    output logic strobed_o,
    output logic io_hold_o,
    input  logic io_release_i,

    // Retirement
    output logic done_o,
    input  logic retire_i
);

  import dhn_pkg::*;

  // Request class. Atomics read the line like read-type requests.
  function automatic logic is_read(req_op_e op);
    return op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique} || is_atomic(op);
  endfunction

  function automatic logic is_io(req_op_e op);
    return op inside {ReqIoRead, ReqIoWriteFull, ReqIoWritePart};
  endfunction

  logic read_type;
  logic acked;
  logic io_entry;
  logic io_write;
  assign read_type = is_read(op_i);
  assign acked = allocates(op_i);
  assign io_entry = is_io(op_i);
  assign io_write = op_i inside {ReqIoWriteFull, ReqIoWritePart};

  // Reads that go to memory on a region miss at allocation
  logic reads_memory;
  logic alloc_io_write;
  assign reads_memory   = read_type || op_i == ReqIoRead;
  assign alloc_io_write = alloc_op_i inside {ReqIoWriteFull, ReqIoWritePart};

  function automatic logic snoop_returns_data(snp_op_e op);
    return op inside {SnpOnce, SnpShared, SnpUnique};
  endfunction

  // Pass and sleep state
  logic awake_q;
  logic waiting_q;
  logic lookup_q;
  logic region_hit_q;
  logic pass_q;
  logic first_q;
  logic rewrite_q;
  logic in_pipe_q;
  logic event_q;
  logic decided_q;

  // Plan state
  logic buf_valid_q;
  logic [BufIdxW-1:0] buf_idx_q;
  logic snoop_q;
  logic snoop_wait_q;
  snp_op_e snoop_op_q;
  logic [Agents-1:0] targets_q;
  logic broadcast_q;
  logic owner_valid_q;
  logic [AgentIdW-1:0] owner_q;
  logic mem_read_q;
  logic mem_wait_q;
  logic mem_write_q;
  logic write_wait_q;
  logic data_q;
  logic dirty_q;
  grant_kind_e grant_q;
  line_state_e state_q;
  logic dat_q;
  logic rsp_q;
  rsp_op_e rsp_op_q;
  logic ack_q;
  logic slot_valid_q;
  logic [SlotW-1:0] slot_q;
  logic wb_wait_q;
  resp_err_e err_q;
  logic alu_q;
  logic alu_wait_q;
  logic reply_q;
  logic io_hold_q;

  // Result decode
  logic proceed;
  logic sleep_bi;
  logic sleep_wait;
  logic replay;

  assign proceed = result_i && result_data_i.outcome == OutProceed;
  assign sleep_bi = result_i && result_data_i.outcome == OutSleepBi && has_prev_i && !wake_i;
  assign sleep_wait = result_i && result_data_i.outcome == OutWait && !event_q && !wait_event_i;
  assign replay = result_i && !proceed && !sleep_bi && !sleep_wait;

  // Home data plan, made when a pass proceeds without snoops or when the last
  // snoop response is in. We read memory only when no snoop brought the data
  // and none of our own reads is in flight, so a region-miss read issued at
  // allocation is never repeated.
  logic plan_now;
  logic rewrite_now;
  logic forwarded;
  logic data_d;
  logic dirty_d;
  grant_kind_e plan_grant;
  line_state_e plan_state;
  logic plan_data;
  logic plan_read;
  logic plan_rsp;
  rsp_op_e plan_rsp_op;
  logic plan_alu;
  logic plan_write;

  assign rewrite_now = snoop_done_i && broadcast_q;
  assign plan_now = (proceed && !result_data_i.snoop_valid) || (snoop_done_i && !broadcast_q);
  assign forwarded = snoop_done_i && snoop_done_data_i.fwded;
  assign data_d = data_q || (snoop_done_i && snoop_done_data_i.data_valid)
      || (mem_done_i && mem_wait_q);
  assign dirty_d = dirty_q || (snoop_done_i && snoop_done_data_i.data_dirty);
  assign plan_grant = proceed ? result_data_i.grant : grant_q;

  always_comb begin
    plan_state = proceed ? result_data_i.grant_state : state_q;
    if (dirty_d && plan_state == StUC) begin
      plan_state = StUD;
    end
    plan_data = 1'b0;
    plan_read = 1'b0;
    plan_rsp = 1'b0;
    plan_rsp_op = RspComp;
    plan_alu = 1'b0;
    plan_write = 1'b0;
    case (plan_grant)
      GrantCompData: begin
        plan_data = !forwarded;
        plan_read = !forwarded && !data_d && !mem_wait_q && !mem_read_q;
      end
      GrantComp: begin
        plan_rsp = 1'b1;
      end
      GrantAtomic: begin
        plan_alu  = 1'b1;
        plan_read = !data_d && !mem_wait_q && !mem_read_q;
      end
      GrantWbGrant: begin
        // A probe of a damaged entry that finds the requester clean ends in a
        // plain Comp, because only a dirty requester still owns the line. A
        // dirty agent answers SnpOnce with data but keeps the dirty state, so
        // the data itself is the sign, not pass_dirty.
        plan_rsp = 1'b1;
        plan_rsp_op = (snoop_done_i && snoop_op_q == SnpOnce && !snoop_done_data_i.data_valid)
            ? RspComp : RspWbGrant;
      end
      // The port takes the line's data from the buffer, so only the memory
      // access is planned here
      GrantIo: begin
        plan_write = io_write;
        plan_read  = !io_write && !data_d && !mem_wait_q && !mem_read_q;
      end
      default: ;
    endcase
  end

  // Buffer needs
  logic buf_needed;
  logic buf_wanted;

  // The line is kept across a forwarding snoop, for the fallback read
  assign buf_needed = !decided_q || snoop_q || snoop_wait_q
      || mem_read_q || mem_wait_q || dat_q || (rsp_q && rsp_op_q == RspWbGrant) || wb_wait_q
      || mem_write_q || write_wait_q || alu_q || alu_wait_q;
  assign buf_wanted = decided_q ? ((snoop_q && snoop_returns_data(
      snoop_op_q
  )) || mem_read_q || (rsp_q && rsp_op_q == RspWbGrant)) : (read_type && mem_read_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awake_q       <= 1'b0;
      waiting_q     <= 1'b0;
      lookup_q      <= 1'b0;
      region_hit_q  <= 1'b0;
      pass_q        <= 1'b0;
      first_q       <= 1'b0;
      rewrite_q     <= 1'b0;
      in_pipe_q     <= 1'b0;
      event_q       <= 1'b0;
      decided_q     <= 1'b0;
      buf_valid_q   <= 1'b0;
      buf_idx_q     <= '0;
      snoop_q       <= 1'b0;
      snoop_wait_q  <= 1'b0;
      snoop_op_q    <= SnpOnce;
      targets_q     <= '0;
      broadcast_q   <= 1'b0;
      owner_valid_q <= 1'b0;
      owner_q       <= '0;
      mem_read_q    <= 1'b0;
      mem_wait_q    <= 1'b0;
      mem_write_q   <= 1'b0;
      write_wait_q  <= 1'b0;
      data_q        <= 1'b0;
      dirty_q       <= 1'b0;
      grant_q       <= GrantNone;
      state_q       <= StI;
      dat_q         <= 1'b0;
      rsp_q         <= 1'b0;
      rsp_op_q      <= RspComp;
      ack_q         <= 1'b0;
      slot_valid_q  <= 1'b0;
      slot_q        <= '0;
      wb_wait_q     <= 1'b0;
      err_q         <= RespOkay;
      alu_q         <= 1'b0;
      alu_wait_q    <= 1'b0;
      reply_q       <= 1'b0;
      io_hold_q     <= 1'b0;
    end else if (retire_i) begin
      awake_q     <= 1'b0;
      waiting_q   <= 1'b0;
      lookup_q    <= 1'b0;
      pass_q      <= 1'b0;
      first_q     <= 1'b0;
      rewrite_q   <= 1'b0;
      in_pipe_q   <= 1'b0;
      decided_q   <= 1'b0;
      buf_valid_q <= 1'b0;
      data_q      <= 1'b0;
      dirty_q     <= 1'b0;
      grant_q     <= GrantNone;
      err_q       <= RespOkay;
    end else if (alloc_i) begin
      awake_q      <= alloc_awake_i;
      waiting_q    <= 1'b0;
      lookup_q     <= !alloc_awake_i || alloc_lookup_i;
      region_hit_q <= 1'b1;
      pass_q       <= 1'b1;
      first_q      <= 1'b1;
      rewrite_q    <= 1'b0;
      in_pipe_q    <= 1'b0;
      event_q      <= 1'b0;
      decided_q    <= 1'b0;
      buf_valid_q  <= alloc_buf_i;
      buf_idx_q    <= alloc_buf_idx_i;
      snoop_q      <= 1'b0;
      snoop_wait_q <= 1'b0;
      broadcast_q  <= 1'b0;
      mem_read_q   <= 1'b0;
      mem_wait_q   <= 1'b0;
      mem_write_q  <= 1'b0;
      write_wait_q <= 1'b0;
      data_q       <= 1'b0;
      dirty_q      <= 1'b0;
      grant_q      <= GrantNone;
      dat_q        <= 1'b0;
      rsp_q        <= 1'b0;
      ack_q        <= 1'b0;
      slot_valid_q <= 1'b0;
      wb_wait_q    <= 1'b0;
      err_q        <= RespOkay;
      alu_q        <= 1'b0;
      alu_wait_q   <= 1'b0;
      reply_q      <= 1'b0;
      io_hold_q    <= alloc_io_write;
    end else begin
      // Wake
      if (wake_i || (waiting_q && wait_event_i)) begin
        awake_q   <= 1'b1;
        waiting_q <= 1'b0;
        lookup_q  <= !rewrite_q;
      end

      // Region result of the allocation, a cycle late
      if (alloc_region_i) begin
        region_hit_q <= alloc_region_hit_i;
        mem_read_q   <= !alloc_region_hit_i && reads_memory;
      end

      // Region lookup
      if (lookup_i) begin
        lookup_q     <= 1'b0;
        region_hit_q <= lookup_hit_i;
      end

      // Issue and completion events seen while in the pipeline
      if (issue_i) begin
        in_pipe_q <= 1'b1;
        first_q   <= 1'b0;
        event_q   <= 1'b0;
      end else if (wait_event_i) begin
        event_q <= 1'b1;
      end

      // F5 outcome
      if (result_i) begin
        in_pipe_q <= 1'b0;
      end
      if (replay) begin
        lookup_q <= !rewrite_q;
      end
      if (sleep_bi || sleep_wait) begin
        awake_q   <= 1'b0;
        waiting_q <= sleep_wait;
        lookup_q  <= !rewrite_q;
      end
      if (proceed) begin
        pass_q      <= 1'b0;
        rewrite_q   <= 1'b0;
        decided_q   <= 1'b1;
        grant_q     <= result_data_i.grant;
        state_q     <= result_data_i.grant_state;
        ack_q       <= acked;
        snoop_q     <= result_data_i.snoop_valid;
        snoop_op_q  <= result_data_i.snoop_op;
        broadcast_q <= result_data_i.broadcast;
        if (result_data_i.snoop_valid) begin
          targets_q <= result_data_i.snoop_targets[Agents-1:0];
        end
      end

      // Snoop job and its responses
      if (snoop_take_i) begin
        snoop_q      <= 1'b0;
        snoop_wait_q <= 1'b1;
      end
      if (snoop_done_i) begin
        snoop_wait_q <= 1'b0;
      end
      dirty_q <= dirty_d;
      if (rewrite_now) begin
        pass_q        <= 1'b1;
        rewrite_q     <= 1'b1;
        decided_q     <= 1'b0;
        broadcast_q   <= 1'b0;
        region_hit_q  <= 1'b1;
        targets_q     <= snoop_done_data_i.holders_after[Agents-1:0];
        owner_valid_q <= snoop_done_data_i.owner_after_valid;
        owner_q       <= snoop_done_data_i.owner_after;
      end

      // Home data or response, once no snoop is outstanding
      if (plan_now) begin
        dat_q    <= plan_data;
        rsp_q    <= plan_rsp;
        rsp_op_q <= plan_rsp_op;
        state_q  <= plan_state;
        alu_q    <= plan_alu;
        if (plan_read) begin
          mem_read_q <= !mem_take_i;
          mem_wait_q <= mem_take_i;
        end
        if (plan_write) begin
          mem_write_q <= 1'b1;
        end
      end

      // Memory
      if (mem_take_i && !(plan_now && plan_read)) begin
        mem_read_q  <= 1'b0;
        mem_write_q <= 1'b0;
        if (mem_write_q) begin
          write_wait_q <= 1'b1;
        end else begin
          mem_wait_q <= 1'b1;
        end
      end
      if (mem_done_i) begin
        mem_wait_q   <= 1'b0;
        write_wait_q <= 1'b0;
        if (mem_err_i != RespOkay) begin
          err_q <= mem_err_i;
        end
      end
      data_q <= data_d;

      // Requester side
      if (dat_take_i) begin
        dat_q       <= 1'b0;
        buf_valid_q <= 1'b0;
      end
      if (rsp_take_i) begin
        rsp_q <= 1'b0;
        if (rsp_op_q == RspWbGrant) begin
          wb_wait_q <= 1'b1;
        end
      end
      if (ack_bind_i) begin
        slot_valid_q <= 1'b1;
        slot_q <= ack_bind_slot_i;
      end
      if (compack_i) begin
        ack_q <= 1'b0;
        slot_valid_q <= 1'b0;
      end
      if (wb_data_i) begin
        wb_wait_q   <= 1'b0;
        mem_write_q <= 1'b1;
      end

      // Far atomic. A line whose memory read failed is not written back.
      if (alu_take_i) begin
        alu_q      <= 1'b0;
        alu_wait_q <= 1'b1;
        reply_q    <= 1'b1;
      end
      if (alu_done_i) begin
        alu_wait_q  <= 1'b0;
        mem_write_q <= err_q == RespOkay;
      end
      if (alu_sent_i) begin
        reply_q <= 1'b0;
      end

      // Buffer line
      if (buf_gnt_i) begin
        buf_valid_q <= 1'b1;
        buf_idx_q   <= buf_gnt_idx_i;
      end
      if (buf_free_i) begin
        buf_valid_q <= 1'b0;
      end
      // The port frees its line with the release, and the buffer may hand
      // it out again before we retire, so we stop naming it now
      if (io_release_i) begin
        io_hold_q   <= 1'b0;
        buf_valid_q <= 1'b0;
      end

      // Hand-off with the memory read. The data path now owns the line and
      // sends the CompData, so nothing of the read stays here but the slot.
      if (handoff_take_i) begin
        mem_read_q   <= 1'b0;
        mem_wait_q   <= 1'b0;
        dat_q        <= 1'b0;
        buf_valid_q  <= 1'b0;
        slot_valid_q <= 1'b1;
        slot_q       <= handoff_slot_i;
      end

      // Read sent from F5 with this result. A hand-off keeps only its slot,
      // and an atomic waits for the data as if the POC had issued the read.
      if (direct_sent_i) begin
        mem_read_q  <= 1'b0;
        mem_wait_q  <= !acked;
        buf_valid_q <= !acked;
        buf_idx_q   <= direct_line_i;
        if (acked) begin
          dat_q        <= 1'b0;
          slot_valid_q <= 1'b1;
          slot_q       <= direct_slot_i;
        end
      end
    end
  end

  // Requests to the schedulers. A read committed at allocation goes out even
  // if its entry sleeps, because the scheduler may already be presenting it.
  logic data_kept;
  assign data_kept = mem_wait_q || data_q || mem_read_q;

  assign awake_o = awake_q;
  assign waiting_o = waiting_q;
  assign wants_lookup_o = awake_q && pass_q && lookup_q && !in_pipe_q;
  assign wants_issue_o = awake_q && pass_q && !lookup_q && !in_pipe_q;
  assign pass_o = rewrite_q ? PassRewrite : PassLookup;
  assign region_hit_o = region_hit_q;
  assign holders_o = targets_q;
  assign owner_valid_o = owner_valid_q;
  assign owner_o = owner_q;

  // The event counters take a request on its first pass alone, so the passes
  // after a sleep, a wait or a replay go out with the flag clear
  assign first_pass_o = first_q;

  assign wants_buf_o = awake_q && !buf_valid_q && buf_wanted;
  assign buf_valid_o = buf_valid_q;
  assign buf_idx_o = buf_idx_q;
  // The line of an I/O request belongs to its port, which frees it
  assign wants_buf_free_o = buf_valid_q && !io_entry
      && (decided_q ? !buf_needed : (!awake_q && !data_kept));

  assign wants_snoop_o = snoop_q && (buf_valid_q || !snoop_returns_data(snoop_op_q));
  assign snoop_op_o = snoop_op_q;

  assign wants_mem_o = buf_valid_q && (mem_read_q || mem_write_q);
  assign mem_write_o = mem_write_q;
  assign direct_ok_o = read_type && !buf_valid_q && !data_q && !mem_read_q && !mem_wait_q;
  assign handoff_ok_o = acked && decided_q && !pass_q && !in_pipe_q && dat_q && mem_read_q
      && !snoop_q && !snoop_wait_q && !slot_valid_q && grant_q == GrantCompData;

  // A read whose memory read left before its decision, at allocation or
  // without a slot, hands off while the read is still in flight
  assign late_handoff_ok_o = acked && decided_q && !pass_q && !in_pipe_q && dat_q && mem_wait_q
      && !mem_done_i && !data_q && buf_valid_q && !snoop_q && !snoop_wait_q && !slot_valid_q
      && grant_q == GrantCompData;

  assign wants_dat_o = dat_q && data_q && !mem_wait_q;
  assign wants_alu_o = alu_q && data_q && !mem_wait_q && !mem_read_q && buf_valid_q;
  assign wants_rsp_o = rsp_q && (rsp_op_q != RspWbGrant || buf_valid_q);
  assign rsp_op_o = rsp_op_q;
  assign grant_state_o = state_q;
  assign err_o = err_q;

  logic work_done;
  assign work_done = decided_q && !pass_q && !in_pipe_q && !snoop_q && !snoop_wait_q && !mem_read_q
      && !mem_wait_q && !mem_write_q && !write_wait_q && !dat_q && !rsp_q && !wb_wait_q
      && (!buf_valid_q || io_entry) && !io_hold_q && !alu_q && !alu_wait_q && !reply_q;
  assign done_o = work_done && (!ack_q || slot_valid_q);
  assign ack_pending_o = ack_q;
  assign ack_slot_valid_o = slot_valid_q;
  assign ack_slot_o = slot_q;

  assign strobed_o = op_i == ReqIoWritePart && !dirty_q;
  assign io_hold_o = io_hold_q;

  // Result and response fields that other units act on
  logic unused_fields;
  assign unused_fields = ^{result_data_i, snoop_done_data_i};

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_result_in_pipe: assert property (result_i |-> in_pipe_q);
  a_issue_awake: assert property (issue_i |-> wants_issue_o);
  a_compack_expected: assert property (compack_i |-> ack_q);
  a_ack_bind_once: assert property (ack_bind_i |-> ack_q && !slot_valid_q);
  a_wb_data_expected: assert property (wb_data_i |-> wb_wait_q);
  a_snoop_done_expected: assert property (snoop_done_i |-> snoop_wait_q);
  a_mem_done_expected: assert property (mem_done_i |-> mem_wait_q || write_wait_q);
  a_region_awake: assert property (alloc_region_i |-> awake_q && !lookup_q);
  a_lookup_asked: assert property (lookup_i |-> lookup_q);
  a_buf_single: assert property (buf_gnt_i |-> !buf_valid_q);
  a_free_owned: assert property (buf_free_i |-> buf_valid_q);
  a_dat_has_line: assert property (dat_take_i |-> buf_valid_q && data_q);
  a_mem_has_line: assert property (mem_take_i |-> buf_valid_q || buf_gnt_i);
  a_alu_take_wanted: assert property (alu_take_i |-> wants_alu_o);
  a_alu_done_expected: assert property (alu_done_i |-> alu_wait_q);
  a_alu_sent_expected: assert property (alu_sent_i |-> reply_q);
  a_io_release_expected: assert property (io_release_i |-> io_hold_q && !write_wait_q);
  a_io_has_line: assert property (io_entry && decided_q && (!io_write || io_hold_q)
    |-> buf_valid_q);
  a_handoff_read: assert property (handoff_take_i |-> (mem_take_i || late_handoff_ok_o) && acked
    && !slot_valid_q);
  a_handoff_retires: assert property (handoff_take_i |=> !buf_valid_q && !dat_q && !mem_wait_q);
  a_direct_planned: assert property (direct_sent_i |-> proceed && plan_now && plan_read
    && !buf_valid_q && !mem_take_i && !handoff_take_i && !buf_gnt_i);

  // At most one memory read in an entry's life, so at most one per pass
  logic read_issued_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_issued_q <= 1'b0;
    end else if (retire_i || alloc_i) begin
      read_issued_q <= 1'b0;
    end else if (direct_sent_i || (mem_take_i && !mem_write_q)) begin
      read_issued_q <= 1'b1;
    end
  end
  a_one_read: assert property (read_issued_q |-> !direct_sent_i && !(mem_take_i && !mem_write_q));

  // Exactly one first pass in an entry's life, and it is a lookup
  logic passed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= 1'b0;
    end else if (retire_i || alloc_i) begin
      passed_q <= 1'b0;
    end else if (issue_i) begin
      passed_q <= 1'b1;
    end
  end
  a_first_pass_once: assert property (issue_i |-> first_pass_o == !passed_q);
  a_first_pass_lookup: assert property (issue_i && first_pass_o |-> pass_o == PassLookup);
  a_retire_passed: assert property (retire_i |-> passed_q);
  // verilog_format: on
`endif

endmodule
