// Far-atomics ALU: executes one atomic on a line held in the data buffer.
//
// A job reads the flit that holds its operand, selects the old value, computes
// the new one and writes it back under a byte mask, one job accepted a cycle.
// The old value leaves as a one-flit AtomicData. Every port leaves from a
// register: the job ready is a room flag settled at the previous edge, the
// read comes from an issue register with a one-job skid behind it, and the
// write, its completion and the AtomicData from output registers.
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

  // Job intake. A job is taken only while the skid is empty and both queues
  // have a place for it, counting every job between intake and the output
  // registers, because read data returns without a handshake.
  logic [CountW-1:0] write_held_q;
  logic [CountW-1:0] write_held_d;
  logic [CountW-1:0] result_held_q;
  logic [CountW-1:0] result_held_d;
  logic ready_q;
  logic accept;
  logic issue_valid_q;
  logic rd_idle_q;
  logic skid_valid_q;
  logic issue_free;
  logic issue_valid_d;
  logic skid_valid_d;
  logic read_fire;
  job_t issue_q;
  job_t skid_q;
  logic write_taken;
  logic result_taken;

  assign accept = job_valid_i && ready_q;
  assign issue_free = !issue_valid_q || buf_rd_ready_i;
  assign issue_valid_d = issue_free ? (skid_valid_q || accept) : 1'b1;
  assign skid_valid_d = issue_free ? 1'b0 : (skid_valid_q || accept);
  assign write_held_d = write_held_q + CountW'(accept) - CountW'(write_taken);
  assign result_held_d = result_held_q + CountW'(accept) - CountW'(result_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      issue_valid_q <= 1'b0;
      rd_idle_q <= 1'b1;
      skid_valid_q <= 1'b0;
      write_held_q <= '0;
      result_held_q <= '0;
    end else begin
      ready_q <= !skid_valid_d && 32'(write_held_d) < QueueDepth && 32'(result_held_d) < QueueDepth;
      issue_valid_q <= issue_valid_d;
      rd_idle_q <= !issue_valid_d;
      skid_valid_q <= skid_valid_d;
      write_held_q <= write_held_d;
      result_held_q <= result_held_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_free && skid_valid_q) begin
      issue_q <= skid_q;
    end else if (issue_free && accept) begin
      issue_q <= job_i;
    end
    if (!issue_free && accept) begin
      skid_q <= job_i;
    end
  end

  // The read valid has a flop of its own, so that the port does not wait on
  // the fan-out of the issue flag. It is kept inverted because synthesis merges
  // flops with equal inputs.
  assign job_ready_o = ready_q;
  assign buf_rd_valid_o = !rd_idle_q;
  assign buf_rd_idx_o = issue_q.buf_line;
  assign buf_rd_beat_o = issue_q.operand.offset[LineOffW-1];
  assign read_fire = buf_rd_valid_o && buf_rd_ready_i;

  // Select stage
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  job_t s1_job_q;
  job_t s2_job_q;
  job_t s3_job_q;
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

  // The select stage takes the issue register every cycle, so that the read
  // handshake drives only s1_valid_q
  always_ff @(posedge clk_i) begin
    s1_job_q <= issue_q;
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

  // Write stage: the new value heads for the buffer write, the old one for
  // the AtomicData
  logic [WordW-1:0] new_value;
  write_t write_push;
  result_t result_push;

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

  // Buffer writes. A job goes straight to the output register when the queue
  // is empty and the register is free, so the queue adds no cycle.
  logic write_queued;
  logic write_push_valid;
  logic write_push_ready;
  logic write_load;
  logic write_out_valid_q;
  logic write_out_leave;
  logic wr_valid_q;
  logic [IdxW-1:0] wr_idx_q;
  logic wr_beat_q;
  logic [MaskW-1:0] wr_mask_q;
  logic [BeatW-1:0] wr_data_q;
  logic [HomeTxnW-1:0] write_txn_q;
  logic done_valid_q;
  logic [HomeTxnW-1:0] done_txn_q;
  write_t write_head;
  write_t write_next;
  logic [CountW-1:0] write_count;
  logic unused_write_count;

  assign unused_write_count = ^write_count;
  assign write_out_leave = write_out_valid_q && (!wr_valid_q || buf_wr_ready_i);
  assign write_load = !write_out_valid_q || write_out_leave;
  assign write_taken = write_load && (write_queued || s3_valid_q);
  assign write_push_valid = s3_valid_q && (write_queued || !write_load);
  assign write_next = write_queued ? write_head : write_push;

  dhn_fifo #(
      .T    (write_t),
      .Depth(QueueDepth)
  ) u_writes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(write_push_valid),
      .push_ready_o(write_push_ready),
      .push_data_i (write_push),
      .pop_valid_o (write_queued),
      .pop_ready_i (write_load),
      .pop_data_o  (write_head),
      .count_o     (write_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_out_valid_q <= 1'b0;
      wr_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      if (write_load) begin
        write_out_valid_q <= write_taken;
        wr_valid_q <= write_taken && write_next.write;
      end
      done_valid_q <= write_out_leave;
    end
  end

  // The value is repeated across the flit and the mask picks its lanes
  always_ff @(posedge clk_i) begin
    if (write_taken) begin
      wr_idx_q <= write_next.buf_line;
      wr_beat_q <= write_next.offset[LineOffW-1];
      wr_data_q <= write_next.wide ? {(BeatW / WordW) {write_next.value}}
          : {(BeatW / HalfW) {write_next.value[HalfW-1:0]}};
      wr_mask_q <= write_next.wide ? (MaskW'(8'hff) << (8 * write_next.offset[4:3]))
          : (MaskW'(4'hf) << (4 * write_next.offset[4:2]));
      write_txn_q <= write_next.home_txn;
    end
    if (write_out_leave) begin
      done_txn_q <= write_txn_q;
    end
  end

  assign buf_wr_valid_o = wr_valid_q;
  assign buf_wr_idx_o = wr_idx_q;
  assign buf_wr_beat_o = wr_beat_q;
  assign buf_wr_mask_o = wr_mask_q;
  assign buf_wr_data_o = wr_data_q;
  assign done_valid_o = done_valid_q;
  assign done_home_txn_o = done_txn_q;

  // AtomicData, with the same bypass of its queue
  logic result_queued;
  logic result_push_valid;
  logic result_push_ready;
  logic result_load;
  logic dat_valid_q;
  dat_flit_t dat_flit_q;
  result_t result_head;
  result_t result_next;
  logic [CountW-1:0] result_count;
  logic unused_result_count;

  assign unused_result_count = ^result_count;
  assign result_load = !dat_valid_q || dat_ready_i;
  assign result_taken = result_load && (result_queued || s3_valid_q);
  assign result_push_valid = s3_valid_q && (result_queued || !result_load);
  assign result_next = result_queued ? result_head : result_push;

  dhn_fifo #(
      .T    (result_t),
      .Depth(QueueDepth)
  ) u_results (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(result_push_valid),
      .push_ready_o(result_push_ready),
      .push_data_i (result_push),
      .pop_valid_o (result_queued),
      .pop_ready_i (result_load),
      .pop_data_o  (result_head),
      .count_o     (result_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_valid_q <= 1'b0;
    end else if (result_load) begin
      dat_valid_q <= result_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_taken) begin
      dat_flit_q <= '0;
      dat_flit_q.node <= result_next.tgt;
      dat_flit_q.op <= DatAtomicData;
      dat_flit_q.txn <= result_next.txn;
      dat_flit_q.home_txn <= result_next.home_txn;
      dat_flit_q.state <= StI;
      dat_flit_q.err <= result_next.err;
      dat_flit_q.data <= BeatW'(result_next.value);
    end
  end

  assign dat_valid_o = dat_valid_q;
  assign dat_flit_o  = dat_flit_q;

  // Work left for the next cycle, from the same next-state terms as the flops
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= write_held_d != '0 || result_held_d != '0
          || (write_load ? write_taken : write_out_valid_q)
          || (result_load ? result_taken : dat_valid_q) || write_out_leave;
    end
  end

  assign busy_o = busy_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  logic [2:0] in_pipe;
  assign in_pipe = 3'(skid_valid_q) + 3'(issue_valid_q) + 3'(s1_valid_q) + 3'(s2_valid_q)
      + 3'(s3_valid_q);

  a_read_returns: assert property (s1_valid_q |-> buf_rd_data_valid_i);
  a_read_expected: assert property (buf_rd_data_valid_i |-> s1_valid_q);
  a_write_room: assert property (write_push_valid |-> write_push_ready);
  a_result_room: assert property (result_push_valid |-> result_push_ready);
  a_write_held: assert property (32'(write_held_q) == 32'(in_pipe) + 32'(write_count));
  a_result_held: assert property (32'(result_held_q) == 32'(in_pipe) + 32'(result_count));
  a_rd_copy: assert property (rd_idle_q == !issue_valid_q);
  a_accept_skid_empty: assert property (accept |-> !skid_valid_q);
  a_busy: assert property (busy_o == (in_pipe != '0 || write_count != '0 || result_count != '0
    || write_out_valid_q || dat_valid_q || done_valid_q));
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
