// Memory jobs, buffer releases, snoop jobs and the Comp and WbGrant responses
// of the POC entries, each picked round-robin from a registered winner. The
// memory job is built into a register as its winner loads, so it leaves the
// POC straight from flops. A memory read that can carry its CompData claims
// a spare CompAck slot in that same cycle and binds it as the job leaves.
module dhn_poc_out #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type rsp_flit_t = dhn_pkg::rsp_flit_t,
    parameter type snoop_job_t = dhn_pkg::snoop_job_t,
    parameter type mem_job_t = dhn_pkg::mem_job_t,
    localparam int unsigned N = CFG.PocEntries,
    localparam int unsigned IdxW = dhn_pkg::clog2_min1(CFG.PocEntries),
    localparam int unsigned Agents = CFG.NumAgents,
    localparam int unsigned SlotW = dhn_pkg::clog2_min1(CFG.CompAckSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry fields
    input logic                 [N-1:0][   dhn_pkg::LineW-1:0] entry_line_i,
    input logic                 [N-1:0][dhn_pkg::AgentIdW-1:0] entry_src_i,
    input logic                 [N-1:0][    dhn_pkg::TxnW-1:0] entry_txn_i,
    input dhn_pkg::snp_op_e     [N-1:0]                        snoop_op_i,
    input logic                 [N-1:0][           Agents-1:0] holders_i,
    input logic                 [N-1:0]                        buf_valid_i,
    input logic                 [N-1:0][ dhn_pkg::BufIdxW-1:0] buf_idx_i,
    input dhn_pkg::rsp_op_e     [N-1:0]                        rsp_op_i,
    input dhn_pkg::line_state_e [N-1:0]                        grant_state_i,
    input dhn_pkg::resp_err_e   [N-1:0]                        err_i,

    // Memory master, with the allocation fast path
    input  logic     [                 N-1:0] wants_mem_i,
    input  logic     [                 N-1:0] mem_write_i,
    input  logic     [                 N-1:0] handoff_ok_i,
    output logic                              mem_slot_want_o,
    input  logic                              mem_slot_valid_i,
    input  logic     [             SlotW-1:0] mem_slot_i,
    output logic                              mem_slot_waiting_o,
    output logic                              mem_slot_bind_o,
    output logic     [              IdxW-1:0] mem_slot_entry_o,
    input  logic                              fast_valid_i,
    input  logic     [              IdxW-1:0] fast_idx_i,
    input  logic     [  dhn_pkg::BufIdxW-1:0] fast_buf_line_i,
    output logic     [                 N-1:0] mem_next_onehot_o,
    input  logic     [dhn_pkg::LineBytes-1:0] mem_strb_i,
    output logic     [                 N-1:0] mem_take_o,
    output logic                              mem_job_valid_o,
    output mem_job_t                          mem_job_o,
    input  logic                              mem_job_ready_i,

    // Data buffer release
    input  logic [               N-1:0] wants_buf_free_i,
    output logic [               N-1:0] buf_free_apply_o,
    output logic                        buf_free_valid_o,
    output logic [dhn_pkg::BufIdxW-1:0] buf_free_idx_o,

    // Snoop engine
    input  logic       [N-1:0] wants_snoop_i,
    output logic       [N-1:0] snoop_take_o,
    output logic               snoop_job_valid_o,
    output snoop_job_t         snoop_job_o,
    input  logic               snoop_job_ready_i,

    // Comp and WbGrant, with the CompAck slot of a Comp that grants UC or UD
    input  logic      [    N-1:0] wants_rsp_i,
    output logic      [    N-1:0] rsp_take_o,
    output logic                  rsp_valid_o,
    output rsp_flit_t             rsp_flit_o,
    input  logic                  rsp_ready_i,
    input  logic      [    N-1:0] ack_pending_i,
    output logic                  slot_want_o,
    input  logic                  slot_valid_i,
    input  logic      [SlotW-1:0] slot_i,
    output logic                  slot_waiting_o,
    output logic                  slot_bind_o,
    output logic      [ IdxW-1:0] slot_bind_entry_o
);

  import dhn_pkg::*;

  // Memory jobs. The allocation fast path loads the scheduler's register.
  logic memsel_valid;
  logic [IdxW-1:0] memsel_idx;
  logic [N-1:0] memsel_onehot;
  logic memsel_free;
  logic memsel_load;
  logic [IdxW-1:0] memsel_next_idx;
  logic [N-1:0] memsel_next_onehot;

  dhn_poc_sched #(
      .N(N)
  ) u_mem (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wants_mem_i),
      .take_i       (memsel_valid && mem_job_ready_i),
      .load_valid_i (fast_valid_i && memsel_free),
      .load_idx_i   (fast_idx_i),
      .valid_o      (memsel_valid),
      .idx_o        (memsel_idx),
      .onehot_o     (memsel_onehot),
      .load_o       (memsel_load),
      .next_idx_o   (memsel_next_idx),
      .next_onehot_o(memsel_next_onehot)
  );

  assign memsel_free = !memsel_valid || mem_job_ready_i;
  assign mem_job_valid_o = memsel_valid;
  assign mem_take_o = mem_job_ready_i ? memsel_onehot : '0;
  assign mem_next_onehot_o = memsel_next_onehot;

  // Fields of the entry that is loaded, selected by its one-hot
  logic [LineW-1:0] next_line;
  logic [BufIdxW-1:0] next_buf_line;
  logic next_write;
  logic next_handoff_ok;
  logic [AgentIdW-1:0] next_src;
  logic [TxnW-1:0] next_txn;
  logic [$bits(line_state_e)-1:0] next_state;

  always_comb begin
    next_line = '0;
    next_buf_line = '0;
    next_write = 1'b0;
    next_handoff_ok = 1'b0;
    next_src = '0;
    next_txn = '0;
    next_state = '0;
    for (int unsigned entry = 0; entry < N; entry++) begin
      next_line |= entry_line_i[entry] & {LineW{memsel_next_onehot[entry]}};
      next_buf_line |= buf_idx_i[entry] & {BufIdxW{memsel_next_onehot[entry]}};
      next_write |= mem_write_i[entry] && memsel_next_onehot[entry];
      next_handoff_ok |= handoff_ok_i[entry] && memsel_next_onehot[entry];
      next_src |= entry_src_i[entry] & {AgentIdW{memsel_next_onehot[entry]}};
      next_txn |= entry_txn_i[entry] & {TxnW{memsel_next_onehot[entry]}};
      next_state |= grant_state_i[entry] & {$bits(line_state_e) {memsel_next_onehot[entry]}};
    end
  end

  // Hand-off of a read with its memory job. The table claims a spare for it
  // in its load cycle and holds the claim while the job waits. A read whose
  // F5 decision lands in the load cycle goes without a slot, and its entry
  // then hands off while the read is in flight.
  mem_job_t job_d;
  mem_job_t job_q;

  assign mem_slot_want_o = memsel_load && next_handoff_ok;

  always_comb begin
    job_d = '0;
    job_d.home_txn = mem_slot_valid_i ? HomeTxnW'(CompAckTxnBase + 32'(mem_slot_i))
        : HomeTxnW'(memsel_next_idx);
    job_d.write = next_write;
    job_d.line = next_line;
    // A fast load's entry records the held line only at this edge
    job_d.buf_line = fast_valid_i ? fast_buf_line_i : next_buf_line;
    job_d.strb = mem_strb_i;
    job_d.handoff = mem_slot_valid_i;
    if (mem_slot_valid_i) begin
      job_d.tgt   = next_src;
      job_d.txn   = next_txn;
      job_d.state = line_state_e'(next_state);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else if (memsel_free) begin
      job_q <= job_d;
    end
  end

  assign mem_job_o = job_q;
  assign mem_slot_waiting_o = mem_job_valid_o && !mem_job_ready_i;
  assign mem_slot_bind_o = mem_job_valid_o && mem_job_ready_i && job_q.handoff;
  assign mem_slot_entry_o = memsel_idx;

  // Buffer release
  logic bufrel_valid;
  logic [IdxW-1:0] bufrel_idx;
  logic [N-1:0] bufrel_onehot;

  dhn_poc_sched #(
      .N(N)
  ) u_buf_free (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wants_buf_free_i),
      .take_i       (bufrel_valid),
      .load_valid_i (1'b0),
      .load_idx_i   ('0),
      .valid_o      (bufrel_valid),
      .idx_o        (bufrel_idx),
      .onehot_o     (bufrel_onehot),
      .load_o       (),
      .next_idx_o   (),
      .next_onehot_o()
  );

  assign buf_free_apply_o = bufrel_onehot & wants_buf_free_i;
  assign buf_free_valid_o = buf_free_apply_o != '0;
  assign buf_free_idx_o   = buf_idx_i[bufrel_idx];

  // Snoop jobs
  logic snpsel_valid;
  logic [IdxW-1:0] snpsel_idx;
  logic [N-1:0] snpsel_onehot;

  dhn_poc_sched #(
      .N(N)
  ) u_snoop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wants_snoop_i),
      .take_i       (snpsel_valid && snoop_job_ready_i),
      .load_valid_i (1'b0),
      .load_idx_i   ('0),
      .valid_o      (snpsel_valid),
      .idx_o        (snpsel_idx),
      .onehot_o     (snpsel_onehot),
      .load_o       (),
      .next_idx_o   (),
      .next_onehot_o()
  );

  assign snoop_job_valid_o = snpsel_valid;
  assign snoop_take_o = snoop_job_ready_i ? snpsel_onehot : '0;

  always_comb begin
    snoop_job_o = '0;
    snoop_job_o.home_txn = HomeTxnW'(snpsel_idx);
    snoop_job_o.line = entry_line_i[snpsel_idx];
    snoop_job_o.op = snoop_op_i[snpsel_idx];
    snoop_job_o.targets = MaxAgents'(holders_i[snpsel_idx]);
    snoop_job_o.fwd_tgt = entry_src_i[snpsel_idx];
    snoop_job_o.fwd_txn = entry_txn_i[snpsel_idx];
    snoop_job_o.buf_valid = buf_valid_i[snpsel_idx];
    snoop_job_o.buf_line = buf_idx_i[snpsel_idx];
  end

  // Comp and WbGrant
  logic rspsel_valid;
  logic [IdxW-1:0] rspsel_idx;
  logic [N-1:0] rspsel_onehot;

  dhn_poc_sched #(
      .N(N)
  ) u_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wants_rsp_i),
      .take_i       (rspsel_valid && rsp_ready_i),
      .load_valid_i (1'b0),
      .load_idx_i   ('0),
      .valid_o      (rspsel_valid),
      .idx_o        (rspsel_idx),
      .onehot_o     (rspsel_onehot),
      .load_o       (),
      .next_idx_o   (),
      .next_onehot_o()
  );

  assign rsp_valid_o = rspsel_valid;
  assign rsp_take_o  = rsp_ready_i ? rspsel_onehot : '0;

  logic use_slot;

  assign slot_want_o = rspsel_valid && ack_pending_i[rspsel_idx] && rsp_op_i[rspsel_idx] == RspComp;
  assign use_slot = slot_valid_i && ack_pending_i[rspsel_idx] && rsp_op_i[rspsel_idx] == RspComp;
  assign slot_waiting_o = rspsel_valid && !rsp_ready_i;
  assign slot_bind_o = rspsel_valid && rsp_ready_i && use_slot;
  assign slot_bind_entry_o = rspsel_idx;

  always_comb begin
    rsp_flit_o = '0;
    rsp_flit_o.node = entry_src_i[rspsel_idx];
    rsp_flit_o.op = rsp_op_i[rspsel_idx];
    rsp_flit_o.txn = entry_txn_i[rspsel_idx];
    rsp_flit_o.home_txn = use_slot ? HomeTxnW'(CompAckTxnBase + 32'(slot_i))
        : HomeTxnW'(rspsel_idx);
    rsp_flit_o.state = (rsp_op_i[rspsel_idx] == RspComp) ? grant_state_i[rspsel_idx] : StI;
    rsp_flit_o.err = err_i[rspsel_idx];
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_mem_stable: assert property (mem_job_valid_o && !mem_job_ready_i
    |=> mem_job_valid_o && $stable(mem_job_o));
  a_mem_still_wanted: assert property (memsel_valid |-> wants_mem_i[memsel_idx]);
  a_handoff_read: assert property (mem_job_valid_o && mem_job_o.handoff |-> !mem_job_o.write);
  a_handoff_eligible: assert property (mem_job_valid_o && mem_job_o.handoff
    |-> handoff_ok_i[memsel_idx]);
  a_claim_loads: assert property (mem_slot_valid_i |-> mem_slot_want_o);

  // The registered job still matches its entry
  a_mem_job_entry: assert property (mem_job_valid_o |-> mem_job_o.line == entry_line_i[memsel_idx]
    && mem_job_o.buf_line == buf_idx_i[memsel_idx] && mem_job_o.write == mem_write_i[memsel_idx]
    && (mem_job_o.home_txn == HomeTxnW'(memsel_idx) || mem_job_o.handoff));
  a_mem_job_handoff: assert property (mem_job_valid_o && mem_job_o.handoff
    |-> mem_job_o.tgt == entry_src_i[memsel_idx] && mem_job_o.txn == entry_txn_i[memsel_idx]
    && mem_job_o.state == grant_state_i[memsel_idx]);
  a_snoop_stable: assert property (snoop_job_valid_o && !snoop_job_ready_i
    |=> snoop_job_valid_o && $stable(snoop_job_o));
  a_rsp_stable: assert property (rsp_valid_o && !rsp_ready_i
    |=> rsp_valid_o && $stable(rsp_flit_o));
  a_snoop_still_wanted: assert property (snpsel_valid |-> wants_snoop_i[snpsel_idx]);
  a_rsp_still_wanted: assert property (rspsel_valid |-> wants_rsp_i[rspsel_idx]);
  // verilog_format: on
`endif

endmodule
