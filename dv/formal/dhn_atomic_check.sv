// Far-atomics ALU against the specification's function, one tracked job at a time
module dhn_atomic_check #(
    parameter int unsigned Bound = 16,
    localparam int unsigned IdxW = dhn_pkg::BufIdxW,
    localparam int unsigned BeatW = dhn_pkg::FlitW,
    localparam int unsigned MaskW = dhn_pkg::FlitBytes,
    localparam int unsigned HomeTxnW = dhn_pkg::HomeTxnW
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      job_valid_i,
    input dhn_pkg::alu_job_t                         job_i,
    input logic                                      job_ready_o,
    input dhn_atomic_spec_pkg::line_t                job_line_i,
    input logic                                      buf_rd_valid_o,
    input logic                                      buf_rd_ready_i,
    input logic                       [    IdxW-1:0] buf_rd_idx_o,
    input logic                                      buf_rd_beat_o,
    input logic                                      buf_wr_valid_o,
    input logic                                      buf_wr_ready_i,
    input logic                       [    IdxW-1:0] buf_wr_idx_o,
    input logic                                      buf_wr_beat_o,
    input logic                       [   MaskW-1:0] buf_wr_mask_o,
    input logic                       [   BeatW-1:0] buf_wr_data_o,
    input logic                                      done_valid_o,
    input logic                       [HomeTxnW-1:0] done_home_txn_o,
    input logic                                      dat_valid_o,
    input dhn_pkg::dat_flit_t                        dat_flit_o,
    input logic                                      dat_ready_i,
    input logic                                      track_i
);

  localparam int unsigned WaitW = $clog2(Bound + 1);

  dhn_atomic_spec_pkg::line_t start_line_q;
  dhn_atomic_spec_pkg::line_t line_q;
  dhn_atomic_spec_pkg::line_t line_d;
  dhn_atomic_spec_pkg::line_t expected_line;
  dhn_atomic_spec_pkg::line_t done_line_q;
  dhn_atomic_spec_pkg::line_t seen_line;
  logic [63:0] old_q;
  logic [63:0] seen_old;
  dhn_pkg::alu_job_t job_q;
  dhn_pkg::dat_flit_t expected_flit;
  logic tracking_q;
  logic done_q;
  logic sent_q;
  logic [WaitW-1:0] wait_q;
  logic start;
  logic write_fire;
  logic tracked_write;
  logic tracked_done;
  logic tracked_sent;
  logic finished;
  logic served;

  assign start = job_valid_i && job_ready_o && track_i && !tracking_q;
  assign write_fire = buf_wr_valid_o && buf_wr_ready_i;
  assign tracked_write = tracking_q && write_fire && buf_wr_idx_o == job_q.buf_line;
  assign tracked_done = tracking_q && done_valid_o && done_home_txn_o == job_q.home_txn;
  assign tracked_sent = tracking_q && dat_valid_o && dat_ready_i
      && dat_flit_o.home_txn == job_q.home_txn;
  assign finished = (done_q || tracked_done) && (sent_q || tracked_sent);
  assign served = buf_wr_ready_i && dat_ready_i && (buf_rd_ready_i || !buf_rd_valid_o);

  // Tracked line with this cycle's write
  always_comb begin
    line_d = line_q;
    for (int unsigned byte_idx = 0; byte_idx < 2 * MaskW; byte_idx++) begin
      if (tracked_write && 32'(buf_wr_beat_o) == byte_idx / MaskW
          && buf_wr_mask_o[byte_idx%MaskW]) begin
        line_d[8*byte_idx+:8] = buf_wr_data_o[8*(byte_idx%MaskW)+:8];
      end
    end
  end

  // Expected outcome. The tracked line is modelled from job_line_i and the
  // ALU's own writes. We compare it with the function applied to the old value
  // in the job's AtomicData, and a_flit holds that value to the function of the
  // line, because matching the ALU's word select against ours underneath a
  // 64-bit add is too slow for the solver.
  assign seen_line = done_q ? done_line_q : line_d;
  assign seen_old  = sent_q ? old_q : dat_flit_o.data[63:0];

  always_comb begin
    expected_line = job_q.write ? dhn_atomic_spec_pkg::merge_result(
      start_line_q,
      job_q.op,
      job_q.operand.wide,
      job_q.operand.signed_compare,
      job_q.operand.offset,
      seen_old,
      job_q.operand.operand,
      job_q.operand.compare
    ) : start_line_q;

    expected_flit = '0;
    expected_flit.node = job_q.tgt;
    expected_flit.op = dhn_pkg::DatAtomicData;
    expected_flit.txn = job_q.txn;
    expected_flit.home_txn = job_q.home_txn;
    expected_flit.beat = 1'b0;
    expected_flit.state = dhn_pkg::StI;
    expected_flit.pass_dirty = 1'b0;
    expected_flit.err = job_q.err;
    expected_flit.data = BeatW
        '(dhn_atomic_spec_pkg::old_value(start_line_q, job_q.operand.wide, job_q.operand.offset));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q   <= 1'b0;
      done_q       <= 1'b0;
      sent_q       <= 1'b0;
      wait_q       <= '0;
      job_q        <= '0;
      start_line_q <= '0;
      line_q       <= '0;
      done_line_q  <= '0;
      old_q        <= '0;
    end else if (start) begin
      tracking_q   <= 1'b1;
      done_q       <= 1'b0;
      sent_q       <= 1'b0;
      wait_q       <= '0;
      job_q        <= job_i;
      start_line_q <= job_line_i;
      line_q       <= job_line_i;
    end else if (tracking_q) begin
      tracking_q <= !finished;
      done_q     <= done_q || tracked_done;
      sent_q     <= sent_q || tracked_sent;
      line_q     <= line_d;
      if (tracked_done && !done_q) done_line_q <= line_d;
      if (tracked_sent && !sent_q) old_q <= dat_flit_o.data[63:0];
      if (served && wait_q != WaitW'(Bound)) wait_q <= wait_q + 1'b1;
    end
  end

  // Requests held while stalled
  logic rd_stall_q;
  logic [IdxW-1:0] rd_idx_q;
  logic rd_beat_q;
  logic wr_stall_q;
  logic [IdxW:0] wr_head_q;
  logic [MaskW-1:0] wr_mask_q;
  logic [BeatW-1:0] wr_data_q;
  logic dat_stall_q;
  dhn_pkg::dat_flit_t flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_stall_q  <= 1'b0;
      rd_idx_q    <= '0;
      rd_beat_q   <= 1'b0;
      wr_stall_q  <= 1'b0;
      wr_head_q   <= '0;
      wr_mask_q   <= '0;
      wr_data_q   <= '0;
      dat_stall_q <= 1'b0;
      flit_q      <= '0;
    end else begin
      rd_stall_q  <= buf_rd_valid_o && !buf_rd_ready_i;
      rd_idx_q    <= buf_rd_idx_o;
      rd_beat_q   <= buf_rd_beat_o;
      wr_stall_q  <= buf_wr_valid_o && !buf_wr_ready_i;
      wr_head_q   <= {buf_wr_idx_o, buf_wr_beat_o};
      wr_mask_q   <= buf_wr_mask_o;
      wr_data_q   <= buf_wr_data_o;
      dat_stall_q <= dat_valid_o && !dat_ready_i;
      flit_q      <= dat_flit_o;
    end
  end

  // verilog_format: off
  a_line: assert property (@(posedge clk_i) !rst_ni || !(tracking_q && finished) || seen_line == expected_line);
  a_flit: assert property (@(posedge clk_i) !rst_ni || !(tracked_sent && !sent_q) || dat_flit_o == expected_flit);
  a_no_write_on_error: assert property (@(posedge clk_i) !rst_ni || !tracked_write || job_q.write);
  a_no_write_after_done: assert property (@(posedge clk_i) !rst_ni || !tracked_write || !done_q);
  a_done_once: assert property (@(posedge clk_i) !rst_ni || !tracked_done || !done_q);
  a_sent_once: assert property (@(posedge clk_i) !rst_ni || !tracked_sent || !sent_q);
  a_bounded: assert property (@(posedge clk_i) !rst_ni || 32'(wait_q) < Bound);
  a_rd_stable: assert property (@(posedge clk_i)
    !rst_ni || !rd_stall_q || (buf_rd_valid_o && buf_rd_idx_o == rd_idx_q && buf_rd_beat_o == rd_beat_q));
  a_wr_stable: assert property (@(posedge clk_i)
    !rst_ni || !wr_stall_q || (buf_wr_valid_o && {buf_wr_idx_o, buf_wr_beat_o} == wr_head_q
                               && buf_wr_mask_o == wr_mask_q && buf_wr_data_o == wr_data_q));
  a_dat_stable: assert property (@(posedge clk_i) !rst_ni || !dat_stall_q || (dat_valid_o && dat_flit_o == flit_q));
  c_finished: cover property (@(posedge clk_i) rst_ni && tracking_q && finished && job_q.write);
  // verilog_format: on

endmodule
