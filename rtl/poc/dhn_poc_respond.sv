// CompData jobs of the POC entries. A round-robin scheduler picks the next
// entry with line data for its requester and holds the job on the DAT egress
// port until it is taken. The job names the CompAck slot it claims when there
// is one, and the entry otherwise.
module dhn_poc_respond #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type dat_job_t = dhn_pkg::dat_job_t,
    localparam int unsigned N = CFG.PocEntries,
    localparam int unsigned IdxW = dhn_pkg::clog2_min1(CFG.PocEntries),
    localparam int unsigned SlotW = dhn_pkg::clog2_min1(CFG.CompAckSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry state
    input logic                 [N-1:0]                        wants_dat_i,
    input logic                 [N-1:0][dhn_pkg::AgentIdW-1:0] src_i,
    input logic                 [N-1:0][    dhn_pkg::TxnW-1:0] txn_i,
    input logic                 [N-1:0][ dhn_pkg::BufIdxW-1:0] buf_idx_i,
    input dhn_pkg::line_state_e [N-1:0]                        grant_state_i,
    input dhn_pkg::resp_err_e   [N-1:0]                        err_i,
    input logic                 [N-1:0]                        ack_pending_i,

    // CompAck slot
    output logic             want_o,
    input  logic             slot_valid_i,
    input  logic [SlotW-1:0] slot_i,
    output logic             waiting_o,
    output logic             bind_o,
    output logic [ IdxW-1:0] bind_entry_o,

    // CompData to the egress
    output logic             dat_job_valid_o,
    output dat_job_t         dat_job_o,
    input  logic             dat_job_ready_i,
    output logic     [N-1:0] dat_take_o
);

  import dhn_pkg::*;

  // Data responses
  logic datsel_valid;
  logic [IdxW-1:0] datsel_idx;
  logic [N-1:0] datsel_onehot;

  dhn_poc_sched #(
      .N(N)
  ) u_dat (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wants_dat_i),
      .take_i       (datsel_valid && dat_job_ready_i),
      .load_valid_i (1'b0),
      .load_idx_i   ('0),
      .valid_o      (datsel_valid),
      .idx_o        (datsel_idx),
      .onehot_o     (datsel_onehot),
      .load_o       (),
      .next_idx_o   (),
      .next_onehot_o()
  );

  assign dat_job_valid_o = datsel_valid;
  assign dat_take_o = dat_job_ready_i ? datsel_onehot : '0;

  // Slot binding
  logic use_slot;

  assign want_o = datsel_valid && ack_pending_i[datsel_idx];
  assign use_slot = slot_valid_i && ack_pending_i[datsel_idx];
  assign waiting_o = datsel_valid && !dat_job_ready_i;
  assign bind_o = datsel_valid && dat_job_ready_i && use_slot;
  assign bind_entry_o = datsel_idx;

  always_comb begin
    dat_job_o = '0;
    dat_job_o.tgt = src_i[datsel_idx];
    dat_job_o.op = DatCompData;
    dat_job_o.txn = txn_i[datsel_idx];
    dat_job_o.home_txn = use_slot ? HomeTxnW'(CompAckTxnBase + 32'(slot_i)) : HomeTxnW'(datsel_idx);
    dat_job_o.state = grant_state_i[datsel_idx];
    dat_job_o.err = err_i[datsel_idx];
    dat_job_o.buf_line = buf_idx_i[datsel_idx];
    dat_job_o.single_flit = 1'b0;
    dat_job_o.free_after = 1'b1;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_dat_stable: assert property (dat_job_valid_o && !dat_job_ready_i
    |=> dat_job_valid_o && $stable(dat_job_o));
  a_dat_still_wanted: assert property (datsel_valid |-> wants_dat_i[datsel_idx]);
  // verilog_format: on
`endif

endmodule
