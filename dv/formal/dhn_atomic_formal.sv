// dhn_atomic_alu with a buffer model and a POC that keeps lines and home_txn apart
//
// Jobs other than the tracked one carry zero operands and read zero lines,
// which keeps the solver to one job's arithmetic.
module dhn_atomic_formal #(
    parameter int unsigned Lines = 4,
    localparam int unsigned IdxW = dhn_pkg::BufIdxW,
    localparam int unsigned BeatW = dhn_pkg::FlitW,
    localparam int unsigned MaskW = dhn_pkg::FlitBytes,
    localparam int unsigned HomeTxnW = dhn_pkg::HomeTxnW
) (
    input logic                       clk_i,
    input logic                       job_valid_i,
    input dhn_pkg::alu_job_t          job_i,
    input dhn_atomic_spec_pkg::line_t job_line_i,
    input logic                       buf_rd_ready_i,
    input logic                       buf_wr_ready_i,
    input logic                       dat_ready_i,
    input logic                       track_i
);

  // Reset in the first cycle only
  logic rst_nq = 1'b0;
  always_ff @(posedge clk_i) rst_nq <= 1'b1;

  logic job_ready;
  logic rd_valid;
  logic [IdxW-1:0] rd_idx;
  logic rd_beat;
  logic rd_data_valid_q;
  logic [BeatW-1:0] rd_data_q;
  logic wr_valid;
  logic [IdxW-1:0] wr_idx;
  logic wr_beat;
  logic [MaskW-1:0] wr_mask;
  logic [BeatW-1:0] wr_data;
  logic done_valid;
  logic [HomeTxnW-1:0] done_home_txn;
  logic dat_valid;
  dhn_pkg::dat_flit_t dat_flit;
  logic busy;

  dhn_atomic_alu u_alu (
      .clk_i              (clk_i),
      .rst_ni             (rst_nq),
      .job_valid_i        (job_valid_i),
      .job_i              (job_i),
      .job_ready_o        (job_ready),
      .buf_rd_valid_o     (rd_valid),
      .buf_rd_ready_i     (buf_rd_ready_i),
      .buf_rd_idx_o       (rd_idx),
      .buf_rd_beat_o      (rd_beat),
      .buf_rd_data_valid_i(rd_data_valid_q),
      .buf_rd_data_i      (rd_data_q),
      .buf_wr_valid_o     (wr_valid),
      .buf_wr_ready_i     (buf_wr_ready_i),
      .buf_wr_idx_o       (wr_idx),
      .buf_wr_beat_o      (wr_beat),
      .buf_wr_mask_o      (wr_mask),
      .buf_wr_data_o      (wr_data),
      .done_valid_o       (done_valid),
      .done_home_txn_o    (done_home_txn),
      .dat_valid_o        (dat_valid),
      .dat_flit_o         (dat_flit),
      .dat_ready_i        (dat_ready_i),
      .busy_o             (busy)
  );

  dhn_atomic_check u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_nq),
      .job_valid_i    (job_valid_i),
      .job_i          (job_i),
      .job_ready_o    (job_ready),
      .job_line_i     (job_line_i),
      .buf_rd_valid_o (rd_valid),
      .buf_rd_ready_i (buf_rd_ready_i),
      .buf_rd_idx_o   (rd_idx),
      .buf_rd_beat_o  (rd_beat),
      .buf_wr_valid_o (wr_valid),
      .buf_wr_ready_i (buf_wr_ready_i),
      .buf_wr_idx_o   (wr_idx),
      .buf_wr_beat_o  (wr_beat),
      .buf_wr_mask_o  (wr_mask),
      .buf_wr_data_o  (wr_data),
      .done_valid_o   (done_valid),
      .done_home_txn_o(done_home_txn),
      .dat_valid_o    (dat_valid),
      .dat_flit_o     (dat_flit),
      .dat_ready_i    (dat_ready_i),
      .track_i        (track_i)
  );

  // Buffer read data, a cycle after the grant. Only the tracked line has a
  // modelled content, and a job may read its line in its acceptance cycle.
  dhn_atomic_spec_pkg::line_t read_line;

  always_comb begin
    read_line = '0;
    if (u_check.start && rd_idx == job_i.buf_line) begin
      read_line = job_line_i;
    end else if (u_check.tracking_q && rd_idx == u_check.job_q.buf_line) begin
      read_line = u_check.line_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_nq) begin
    if (!rst_nq) begin
      rd_data_valid_q <= 1'b0;
      rd_data_q       <= '0;
    end else begin
      rd_data_valid_q <= rd_valid && buf_rd_ready_i;
      rd_data_q       <= rd_beat ? read_line[BeatW+:BeatW] : read_line[0+:BeatW];
    end
  end

  // Jobs in flight, one per line and one per home_txn, as the POC keeps them
  logic [Lines-1:0] busy_q;
  logic [Lines-1:0] done_q;
  logic [Lines-1:0] sent_q;
  logic [Lines-1:0][HomeTxnW-1:0] txn_q;
  logic [Lines-1:0] done_now;
  logic [Lines-1:0] sent_now;
  logic [Lines-1:0] txn_clash;
  logic accept;
  logic job_stall_q;
  dhn_pkg::alu_job_t job_q;

  assign accept = job_valid_i && job_ready;

  always_comb begin
    for (int unsigned line = 0; line < Lines; line++) begin
      done_now[line] = busy_q[line] && done_valid && done_home_txn == txn_q[line];
      sent_now[line] = busy_q[line] && dat_valid && dat_ready_i && dat_flit.home_txn == txn_q[line];
      txn_clash[line] = busy_q[line] && job_i.home_txn == txn_q[line];
    end
  end

  always_ff @(posedge clk_i or negedge rst_nq) begin
    if (!rst_nq) begin
      busy_q      <= '0;
      done_q      <= '0;
      sent_q      <= '0;
      txn_q       <= '0;
      job_stall_q <= 1'b0;
      job_q       <= '0;
    end else begin
      for (int unsigned line = 0; line < Lines; line++) begin
        if (busy_q[line] && (done_q[line] || done_now[line]) && (sent_q[line] || sent_now[line])) begin
          busy_q[line] <= 1'b0;
        end
        done_q[line] <= busy_q[line] && (done_q[line] || done_now[line]);
        sent_q[line] <= busy_q[line] && (sent_q[line] || sent_now[line]);
      end
      if (accept) begin
        busy_q[job_i.buf_line[$clog2(Lines)-1:0]] <= 1'b1;
        done_q[job_i.buf_line[$clog2(Lines)-1:0]] <= 1'b0;
        sent_q[job_i.buf_line[$clog2(Lines)-1:0]] <= 1'b0;
        txn_q[job_i.buf_line[$clog2(Lines)-1:0]]  <= job_i.home_txn;
      end
      job_stall_q <= job_valid_i && !job_ready;
      job_q       <= job_i;
    end
  end

  // verilog_format: off
  m_atomic_op: assume property (@(posedge clk_i) !job_valid_i || dhn_pkg::is_atomic(job_i.op));
  m_line_small: assume property (@(posedge clk_i) !job_valid_i || 32'(job_i.buf_line) < Lines);
  m_line_free: assume property (@(posedge clk_i)
    !job_valid_i || !busy_q[job_i.buf_line[$clog2(Lines)-1:0]]);
  m_txn_free: assume property (@(posedge clk_i) !job_valid_i || txn_clash == '0);
  m_job_held: assume property (@(posedge clk_i) !job_stall_q || (job_valid_i && job_i == job_q));
  m_others_zero: assume property (@(posedge clk_i)
    !job_valid_i || (track_i && !u_check.tracking_q)
    || (job_i.operand.operand == '0 && job_i.operand.compare == '0));
  m_rd_grant: assume property (@(posedge clk_i) !buf_rd_ready_i || rd_valid);
  // verilog_format: on

endmodule
