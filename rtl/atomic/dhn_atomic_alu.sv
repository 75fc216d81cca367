// Far-atomics ALU: executes one atomic on a line held in the data buffer.
//
// A job reads the flit that holds its operand, selects the old value, computes
// the new one and writes it back under a byte mask, one job accepted a cycle.
// The old value leaves as a one-flit AtomicData. Read data returns without a
// handshake, so a read is issued only while both output queues have a slot
// kept for every job in flight.
module dhn_atomic_alu #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type job_t = dhn_pkg::alu_job_t,
    parameter type dat_flit_t = dhn_pkg::dat_flit_t,
    localparam int unsigned IdxW = dhn_pkg::BufIdxW,
    localparam int unsigned BeatW = dhn_pkg::FlitW,
    localparam int unsigned MaskW = dhn_pkg::FlitBytes
) (
    input logic clk_i,
    input logic rst_ni,

    // Jobs from the POC
    input  logic job_valid_i,
    input  job_t job_i,
    output logic job_ready_o,

    // Data buffer read port
    output logic             buf_rd_valid_o,
    input  logic             buf_rd_ready_i,
    output logic [ IdxW-1:0] buf_rd_idx_o,
    output logic             buf_rd_beat_o,
    input  logic             buf_rd_data_valid_i,
    input  logic [BeatW-1:0] buf_rd_data_i,

    // Data buffer write port
    output logic             buf_wr_valid_o,
    input  logic             buf_wr_ready_i,
    output logic [ IdxW-1:0] buf_wr_idx_o,
    output logic             buf_wr_beat_o,
    output logic [MaskW-1:0] buf_wr_mask_o,
    output logic [BeatW-1:0] buf_wr_data_o,

    // The new value is in the buffer, or the job writes nothing
    output logic                         done_valid_o,
    output logic [dhn_pkg::HomeTxnW-1:0] done_home_txn_o,

    // AtomicData to the requester
    output logic      dat_valid_o,
    output dat_flit_t dat_flit_o,
    input  logic      dat_ready_i,

    output logic busy_o
);

  import dhn_pkg::*;

  localparam int unsigned WordW = 64;
  localparam int unsigned HalfW = 32;
  localparam int unsigned QueueDepth = 5;
  localparam int unsigned CountW = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic [HomeTxnW-1:0] home_txn;
    logic                write;
    logic [IdxW-1:0]     buf_line;
    logic [LineOffW-1:0] offset;
    logic                wide;
    logic [WordW-1:0]    value;
  } write_t;

  typedef struct packed {
    logic [HomeTxnW-1:0] home_txn;
    logic [AgentIdW-1:0] tgt;
    logic [TxnW-1:0]     txn;
    resp_err_e           err;
    logic [WordW-1:0]    value;
  } result_t;

  // Sign or zero extension of either size to 65 bits, for Min and Max
  function automatic logic [WordW:0] extend(logic [WordW-1:0] value, logic wide, logic is_signed);
    if (wide) begin
      return {is_signed && value[WordW-1], value};
    end
    return {{(WordW - HalfW + 1) {is_signed && value[HalfW-1]}}, value[HalfW-1:0]};
  endfunction

  // Read stage
  logic [CountW-1:0] write_count;
  logic [CountW-1:0] result_count;
  logic [CountW-1:0] queue_count;
  logic [1:0] in_flight;
  logic room;
  logic read_fire;
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  job_t s1_job_q;
  job_t s2_job_q;
  job_t s3_job_q;

  assign queue_count = (write_count > result_count) ? write_count : result_count;
  assign in_flight = 2'(s1_valid_q) + 2'(s2_valid_q) + 2'(s3_valid_q);
  assign room = 32'(in_flight) + 32'(queue_count) < QueueDepth;

  assign buf_rd_valid_o = job_valid_i && room;
  assign buf_rd_idx_o = job_i.buf_line;
  assign buf_rd_beat_o = job_i.operand.offset[LineOffW-1];
  assign read_fire = buf_rd_valid_o && buf_rd_ready_i;
  assign job_ready_o = read_fire;

  // Select stage
  logic [WordW-1:0] word;
  logic [WordW-1:0] s2_old_q;

  always_comb begin
    if (s1_job_q.operand.wide) begin
      word = buf_rd_data_i[s1_job_q.operand.offset[4:3]*WordW+:WordW];
    end else begin
      word = WordW'(buf_rd_data_i[s1_job_q.operand.offset[4:2]*HalfW+:HalfW]);
    end
  end

  // Compute stage
  atomic_operand_t operand;
  logic unused_offset;
  logic [WordW-1:0] sum;
  logic less;
  logic equal;
  logic [WordW-1:0] s3_old_q;
  logic [WordW-1:0] s3_sum_q;
  logic s3_less_q;
  logic s3_equal_q;

  assign operand = s2_job_q.operand;
  assign unused_offset = ^operand.offset;
  assign sum = s2_old_q + operand.operand;
  assign less = $signed(
      extend(s2_old_q, operand.wide, operand.signed_compare)
  ) < $signed(
      extend(operand.operand, operand.wide, operand.signed_compare)
  );
  assign equal = operand.wide ? s2_old_q == operand.compare
      : s2_old_q[HalfW-1:0] == operand.compare[HalfW-1:0];

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= read_fire;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_fire) begin
      s1_job_q <= job_i;
    end
    if (s1_valid_q) begin
      s2_job_q <= s1_job_q;
      s2_old_q <= word;
    end
    if (s2_valid_q) begin
      s3_job_q   <= s2_job_q;
      s3_old_q   <= s2_old_q;
      s3_sum_q   <= sum;
      s3_less_q  <= less;
      s3_equal_q <= equal;
    end
  end

  // Write stage: the new value joins the write queue, the old one the result
  // queue
  logic [WordW-1:0] new_value;
  write_t write_push;
  result_t result_push;
  logic write_push_ready;
  logic result_push_ready;

  always_comb begin
    case (s3_job_q.op)
      ReqAtomicAdd:     new_value = s3_sum_q;
      ReqAtomicCompare: new_value = s3_equal_q ? s3_job_q.operand.operand : s3_old_q;
      ReqAtomicMin:     new_value = s3_less_q ? s3_old_q : s3_job_q.operand.operand;
      ReqAtomicMax:     new_value = s3_less_q ? s3_job_q.operand.operand : s3_old_q;
      default:          new_value = s3_job_q.operand.operand;
    endcase
  end

  always_comb begin
    write_push = '0;
    write_push.home_txn = s3_job_q.home_txn;
    write_push.write = s3_job_q.write;
    write_push.buf_line = s3_job_q.buf_line;
    write_push.offset = s3_job_q.operand.offset;
    write_push.wide = s3_job_q.operand.wide;
    write_push.value = new_value;

    result_push = '0;
    result_push.home_txn = s3_job_q.home_txn;
    result_push.tgt = s3_job_q.tgt;
    result_push.txn = s3_job_q.txn;
    result_push.err = s3_job_q.err;
    result_push.value = s3_old_q;
  end

  // Buffer writes
  logic   write_valid;
  write_t write_head;

  dhn_fifo #(
      .T    (write_t),
      .Depth(QueueDepth)
  ) u_writes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(s3_valid_q),
      .push_ready_o(write_push_ready),
      .push_data_i (write_push),
      .pop_valid_o (write_valid),
      .pop_ready_i (done_valid_o),
      .pop_data_o  (write_head),
      .count_o     (write_count)
  );

  // The value is repeated across the flit and the mask picks its lanes
  assign buf_wr_valid_o = write_valid && write_head.write;
  assign buf_wr_idx_o = write_head.buf_line;
  assign buf_wr_beat_o = write_head.offset[LineOffW-1];
  assign buf_wr_data_o = write_head.wide ? {(BeatW / WordW) {write_head.value}}
      : {(BeatW / HalfW) {write_head.value[HalfW-1:0]}};
  assign buf_wr_mask_o = write_head.wide ? (MaskW'(8'hff) << (8 * write_head.offset[4:3]))
      : (MaskW'(4'hf) << (4 * write_head.offset[4:2]));

  assign done_valid_o = write_valid && (!write_head.write || buf_wr_ready_i);
  assign done_home_txn_o = write_head.home_txn;

  // AtomicData
  logic result_valid;
  result_t result_head;

  dhn_fifo #(
      .T    (result_t),
      .Depth(QueueDepth)
  ) u_results (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(s3_valid_q),
      .push_ready_o(result_push_ready),
      .push_data_i (result_push),
      .pop_valid_o (result_valid),
      .pop_ready_i (dat_ready_i),
      .pop_data_o  (result_head),
      .count_o     (result_count)
  );

  always_comb begin
    dat_flit_o = '0;
    dat_flit_o.node = result_head.tgt;
    dat_flit_o.op = DatAtomicData;
    dat_flit_o.txn = result_head.txn;
    dat_flit_o.home_txn = result_head.home_txn;
    dat_flit_o.state = StI;
    dat_flit_o.err = result_head.err;
    dat_flit_o.data = BeatW'(result_head.value);
  end

  assign dat_valid_o = result_valid;
  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q || write_valid || result_valid;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_read_returns: assert property (s1_valid_q |-> buf_rd_data_valid_i);
  a_read_expected: assert property (buf_rd_data_valid_i |-> s1_valid_q);
  a_write_room: assert property (s3_valid_q |-> write_push_ready);
  a_result_room: assert property (s3_valid_q |-> result_push_ready);
  a_job_atomic: assert property (job_valid_i |-> is_atomic(job_i.op));
  a_job_line_range: assert property (job_valid_i |-> 32'(job_i.buf_line) < CFG.BufLines);
  a_rd_stable: assert property (buf_rd_valid_o && !buf_rd_ready_i
    |=> buf_rd_valid_o && $stable(buf_rd_idx_o) && $stable(buf_rd_beat_o));
  a_dat_stable: assert property (dat_valid_o && !dat_ready_i
    |=> dat_valid_o && $stable(dat_flit_o));
  a_wr_stable: assert property (buf_wr_valid_o && !buf_wr_ready_i
    |=> buf_wr_valid_o && $stable(buf_wr_idx_o) && $stable(buf_wr_mask_o)
        && $stable(buf_wr_data_o));
  // verilog_format: on
`endif

endmodule
