// Atomic jobs of the POC: operand store and ALU job scheduler.
//
// The operands of an atomic go into a RAM indexed by its entry when the entry
// is allocated, because 64 entries of them would cost thousands of flops. An
// entry whose line data is in asks for the ALU, the round-robin winner reads
// its operands into the job register, and the job register is presented to
// the ALU until it is taken.
module dhn_poc_atomic #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type req_flit_t = dhn_pkg::req_flit_t,
    parameter type job_t = dhn_pkg::alu_job_t,
    localparam int unsigned N = CFG.PocEntries,
    localparam int unsigned IdxW = dhn_pkg::clog2_min1(CFG.PocEntries),
    localparam int unsigned BufW = dhn_pkg::BufIdxW
) (
    input logic clk_i,
    input logic rst_ni,

    // Operands, written at allocation
    input logic                 alloc_valid_i,
    input logic      [IdxW-1:0] alloc_idx_i,
    input req_flit_t            alloc_flit_i,

    // Entries that ask for the ALU and what their job needs
    input  logic               [N-1:0]                        wants_i,
    input  dhn_pkg::req_op_e   [N-1:0]                        op_i,
    input  logic               [N-1:0][dhn_pkg::AgentIdW-1:0] src_i,
    input  logic               [N-1:0][    dhn_pkg::TxnW-1:0] txn_i,
    input  logic               [N-1:0][             BufW-1:0] buf_idx_i,
    input  dhn_pkg::resp_err_e [N-1:0]                        err_i,
    output logic               [N-1:0]                        take_o,

    // ALU
    output logic job_valid_o,
    output job_t job_o,
    input  logic job_ready_i,

    // Work for the ALU in the next cycle, for its clock gate
    output logic work_o
);

  import dhn_pkg::*;

  localparam int unsigned OperandW = $bits(atomic_operand_t);

  // Operand store
  atomic_operand_t alloc_operand;
  atomic_operand_t stored_operand;
  logic store_read;
  logic sel_valid;
  logic [IdxW-1:0] sel_idx;
  logic [N-1:0] sel_onehot;

  always_comb begin
    alloc_operand = '0;
    alloc_operand.operand = alloc_flit_i.operand;
    alloc_operand.compare = alloc_flit_i.compare;
    alloc_operand.wide = alloc_flit_i.atomic_wide;
    alloc_operand.signed_compare = alloc_flit_i.atomic_signed;
    alloc_operand.offset = alloc_flit_i.addr[LineOffW-1:0];
  end

  dhn_sram_1r1w #(
      .Width(OperandW),
      .Depth(N),
      .MaskW(1)
  ) u_operands (
      .clk_i  (clk_i),
      .re_i   (store_read),
      .raddr_i(sel_idx),
      .rdata_o(stored_operand),
      .we_i   (alloc_valid_i && is_atomic(alloc_flit_i.op)),
      .waddr_i(alloc_idx_i),
      .wmask_i(1'b1),
      .wdata_i(alloc_operand)
  );

  // Scheduler
  logic job_valid_q;
  job_t job_q;
  logic slot_free;

  assign slot_free  = !job_valid_q || job_ready_i;
  assign store_read = sel_valid && slot_free;

  dhn_poc_sched #(
      .N(N)
  ) u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (wants_i),
      .take_i       (store_read),
      .load_valid_i (1'b0),
      .load_idx_i   ('0),
      .valid_o      (sel_valid),
      .idx_o        (sel_idx),
      .onehot_o     (sel_onehot),
      .load_o       (),
      .next_idx_o   (),
      .next_onehot_o()
  );

  assign take_o = store_read ? sel_onehot : '0;

  // Job register. The operands arrive from the RAM a cycle after the read and
  // hold until the next read, which comes only with the next job.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
    end else if (slot_free) begin
      job_valid_q <= store_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_read) begin
      job_q <= '0;
      job_q.home_txn <= HomeTxnW'(sel_idx);
      job_q.tgt <= src_i[sel_idx];
      job_q.txn <= txn_i[sel_idx];
      job_q.op <= op_i[sel_idx];
      job_q.err <= err_i[sel_idx];
      job_q.write <= err_i[sel_idx] == RespOkay;
      job_q.buf_line <= buf_idx_i[sel_idx];
    end
  end

  always_comb begin
    job_o = job_q;
    job_o.operand = stored_operand;
  end

  assign job_valid_o = job_valid_q;
  assign work_o = wants_i != '0 || sel_valid || job_valid_q;

  // Fields of the flit that the store does not keep
  logic unused_flit;
  assign unused_flit = ^alloc_flit_i;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_sel_wanted: assert property (sel_valid |-> wants_i[sel_idx]);
  a_job_stable: assert property (job_valid_o && !job_ready_i |=> job_valid_o && $stable(job_o));
  a_job_atomic: assert property (job_valid_o |-> is_atomic(job_o.op));
  // verilog_format: on
`endif

endmodule
