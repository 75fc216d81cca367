// Responses of the POC entries to their requesters.
//
// One round-robin scheduler picks the next CompData job for the DAT egress and
// another the next Comp or WbGrant flit for the RSP link. Each winner is held
// on its output until it is taken.
module dhn_poc_respond #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type rsp_flit_t = dhn_pkg::rsp_flit_t,
    parameter type dat_job_t = dhn_pkg::dat_job_t,
    localparam int unsigned N = CFG.PocEntries,
    localparam int unsigned IdxW = dhn_pkg::clog2_min1(CFG.PocEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry state
    input logic                 [N-1:0]                        wants_dat_i,
    input logic                 [N-1:0]                        wants_rsp_i,
    input logic                 [N-1:0][dhn_pkg::AgentIdW-1:0] src_i,
    input logic                 [N-1:0][    dhn_pkg::TxnW-1:0] txn_i,
    input logic                 [N-1:0][ dhn_pkg::BufIdxW-1:0] buf_idx_i,
    input dhn_pkg::rsp_op_e     [N-1:0]                        rsp_op_i,
    input dhn_pkg::line_state_e [N-1:0]                        grant_state_i,
    input dhn_pkg::resp_err_e   [N-1:0]                        err_i,

    // CompData to the egress
    output logic             dat_job_valid_o,
    output dat_job_t         dat_job_o,
    input  logic             dat_job_ready_i,
    output logic     [N-1:0] dat_take_o,

    // Comp and WbGrant to the RSP link
    output logic              rsp_valid_o,
    output rsp_flit_t         rsp_flit_o,
    input  logic              rsp_ready_i,
    output logic      [N-1:0] rsp_take_o
);

  import dhn_pkg::*;

  // Data responses
  logic datsel_valid;
  logic [IdxW-1:0] datsel_idx;
  logic [N-1:0] datsel_onehot;

  dhn_poc_sched #(
      .N(N)
  ) u_dat (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (wants_dat_i),
      .take_i      (datsel_valid && dat_job_ready_i),
      .load_valid_i(1'b0),
      .load_idx_i  ('0),
      .valid_o     (datsel_valid),
      .idx_o       (datsel_idx),
      .onehot_o    (datsel_onehot)
  );

  assign dat_job_valid_o = datsel_valid;
  assign dat_take_o = dat_job_ready_i ? datsel_onehot : '0;

  always_comb begin
    dat_job_o = '0;
    dat_job_o.tgt = src_i[datsel_idx];
    dat_job_o.op = DatCompData;
    dat_job_o.txn = txn_i[datsel_idx];
    dat_job_o.home_txn = HomeTxnW'(datsel_idx);
    dat_job_o.state = grant_state_i[datsel_idx];
    dat_job_o.err = err_i[datsel_idx];
    dat_job_o.buf_line = buf_idx_i[datsel_idx];
    dat_job_o.single_flit = 1'b0;
    dat_job_o.free_after = 1'b1;
  end

  // Comp and WbGrant
  logic rspsel_valid;
  logic [IdxW-1:0] rspsel_idx;
  logic [N-1:0] rspsel_onehot;

  dhn_poc_sched #(
      .N(N)
  ) u_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (wants_rsp_i),
      .take_i      (rspsel_valid && rsp_ready_i),
      .load_valid_i(1'b0),
      .load_idx_i  ('0),
      .valid_o     (rspsel_valid),
      .idx_o       (rspsel_idx),
      .onehot_o    (rspsel_onehot)
  );

  assign rsp_valid_o = rspsel_valid;
  assign rsp_take_o  = rsp_ready_i ? rspsel_onehot : '0;

  always_comb begin
    rsp_flit_o = '0;
    rsp_flit_o.node = src_i[rspsel_idx];
    rsp_flit_o.op = rsp_op_i[rspsel_idx];
    rsp_flit_o.txn = txn_i[rspsel_idx];
    rsp_flit_o.home_txn = HomeTxnW'(rspsel_idx);
    rsp_flit_o.state = (rsp_op_i[rspsel_idx] == RspComp) ? grant_state_i[rspsel_idx] : StI;
    rsp_flit_o.err = err_i[rspsel_idx];
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_dat_stable: assert property (dat_job_valid_o && !dat_job_ready_i
    |=> dat_job_valid_o && $stable(dat_job_o));
  a_rsp_stable: assert property (rsp_valid_o && !rsp_ready_i
    |=> rsp_valid_o && $stable(rsp_flit_o));
  a_dat_still_wanted: assert property (datsel_valid |-> wants_dat_i[datsel_idx]);
  a_rsp_still_wanted: assert property (rspsel_valid |-> wants_rsp_i[rspsel_idx]);
  // verilog_format: on
`endif

endmodule
