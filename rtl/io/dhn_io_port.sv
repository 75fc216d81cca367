// I/O-coherent AXI4 slave port on its own gated clock.
//
// The queue turns each burst into one line request and keeps the response
// orders, and the data paths move W and R beats through the data buffer. The
// port reports work from a register, and the gate opens the cycle after it.
// The ready signals rise only after two cycles of work, which the gate is
// known to follow, so no handshake is ever missed and the gate's enable
// reaches nothing but the gate.
module dhn_io_port #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type axi_req_t = dhn_pkg::io_axi_req_t,
    parameter type axi_rsp_t = dhn_pkg::io_axi_rsp_t,
    parameter type line_req_t = dhn_pkg::io_line_req_t,
    parameter type line_done_t = dhn_pkg::io_line_done_t,
    localparam int unsigned BufW = dhn_pkg::BufIdxW,
    localparam int unsigned BeatW = dhn_pkg::FlitW,
    localparam int unsigned HalfBytes = dhn_pkg::FlitBytes,
    localparam int unsigned LineBytes = dhn_pkg::LineBytes
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         test_en_i,
    input logic [dhn_pkg::SliceIdW-1:0] slice_id_i,

    // Ports open the cycle after the init walk ends, and the clock gate
    input  logic init_done_i,
    input  logic clock_on_i,
    output logic work_o,

    // AXI4 slave
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o,

    // Data buffer: line reservation, one write and one read port, two frees
    output logic                           rsv_req_o,
    input  logic                           rsv_gnt_i,
    input  logic [     BufW-1:0]           rsv_idx_i,
    output logic                           wr_valid_o,
    input  logic                           wr_ready_i,
    output logic [     BufW-1:0]           wr_idx_o,
    output logic                           wr_beat_o,
    output logic [HalfBytes-1:0]           wr_mask_o,
    output logic [    BeatW-1:0]           wr_data_o,
    output logic                           rd_valid_o,
    input  logic                           rd_ready_i,
    output logic [     BufW-1:0]           rd_idx_o,
    output logic                           rd_beat_o,
    input  logic [    BeatW-1:0]           rd_data_i,
    output logic [          1:0]           free_valid_o,
    output logic [          1:0][BufW-1:0] free_idx_o,

    // POC
    output logic                                                line_req_valid_o,
    output line_req_t                                           line_req_o,
    input  logic                                                line_req_ready_i,
    input  logic                                                read_done_valid_i,
    input  line_done_t                                          read_done_i,
    input  logic                                                write_done_valid_i,
    input  line_done_t                                          write_done_i,
    output logic                                                release_valid_o,
    output logic       [   dhn_pkg::IoSlotW-1:0]                release_slot_o,
    output logic       [dhn_pkg::MaxIoSlots-1:0][LineBytes-1:0] strb_o
);

  localparam int unsigned SlotW = dhn_pkg::clog2_min1(CFG.IoBufMax);

  // Gated clock
  logic port_clk;

  dhn_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (clock_on_i),
      .test_en_i(test_en_i),
      .clk_o    (port_clk)
  );

  // Work and the open flag, on the free-running clock. The gate is on in
  // every cycle that follows a cycle of work_o, and work_o follows the work of
  // the cycle before, so two cycles of work mean that the gate is on now and
  // in the next cycle, when the state that a handshake starts is first seen.
  // The port opens only after the init walk and after two such cycles.
  logic work;
  logic work_q;
  logic open_q;
  logic shut_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= 1'b0;
      open_q <= 1'b0;
      shut_q <= 1'b1;
    end else begin
      work_q <= work;
      open_q <= init_done_i && work && work_q;
      shut_q <= !(init_done_i && work && work_q);
    end
  end

  assign work_o = work_q;

  // Queue and data paths
  logic                               queue_busy;
  logic                               data_busy;
  logic                               w_head_valid;
  logic               [    SlotW-1:0] w_head_slot;
  dhn_io_pkg::burst_t                 w_head_burst;
  logic               [     BufW-1:0] w_head_buf;
  logic                               w_take;
  logic                               w_strb_valid;
  logic               [    SlotW-1:0] w_strb_slot;
  logic               [LineBytes-1:0] w_strb;
  logic                               w_written_valid;
  logic               [    SlotW-1:0] w_written_slot;
  logic                               r_head_valid;
  dhn_io_pkg::burst_t                 r_head_burst;
  logic               [     BufW-1:0] r_head_buf;
  dhn_pkg::resp_err_e                 r_head_resp;
  logic                               r_take;

  logic                               aw_ready;
  logic                               ar_ready;
  logic                               w_ready;
  logic                               b_valid;
  dhn_pkg::io_b_t                     b;
  logic                               r_valid;
  dhn_pkg::io_r_t                     r;
  logic                               r_answered;

  always_comb begin
    axi_rsp_o = '0;
    axi_rsp_o.aw_ready = aw_ready;
    axi_rsp_o.w_ready = w_ready;
    axi_rsp_o.b = b;
    axi_rsp_o.b_valid = b_valid;
    axi_rsp_o.ar_ready = ar_ready;
    axi_rsp_o.r = r;
    axi_rsp_o.r_valid = r_valid;
  end

  assign r_answered = r_valid && axi_req_i.r_ready && r.last;

  dhn_io_queue #(
      .CFG        (CFG),
      .axi_req_t  (axi_req_t),
      .b_t        (dhn_pkg::io_b_t),
      .line_req_t (line_req_t),
      .line_done_t(line_done_t)
  ) u_queue (
      .clk_i             (port_clk),
      .rst_ni            (rst_ni),
      .slice_id_i        (slice_id_i),
      .enable_i          (open_q),
      .ready_enable_i    (!shut_q),
      .axi_req_i         (axi_req_i),
      .aw_ready_o        (aw_ready),
      .ar_ready_o        (ar_ready),
      .b_valid_o         (b_valid),
      .b_o               (b),
      .r_answered_i      (r_answered),
      .rsv_req_o         (rsv_req_o),
      .rsv_gnt_i         (rsv_gnt_i),
      .rsv_idx_i         (rsv_idx_i),
      .free_valid_o      (free_valid_o[1]),
      .free_idx_o        (free_idx_o[1]),
      .line_req_valid_o  (line_req_valid_o),
      .line_req_o        (line_req_o),
      .line_req_ready_i  (line_req_ready_i),
      .read_done_valid_i (read_done_valid_i),
      .read_done_i       (read_done_i),
      .write_done_valid_i(write_done_valid_i),
      .write_done_i      (write_done_i),
      .release_valid_o   (release_valid_o),
      .release_slot_o    (release_slot_o),
      .strb_o            (strb_o),
      .w_head_valid_o    (w_head_valid),
      .w_head_slot_o     (w_head_slot),
      .w_head_burst_o    (w_head_burst),
      .w_head_buf_o      (w_head_buf),
      .w_take_i          (w_take),
      .w_strb_valid_i    (w_strb_valid),
      .w_strb_slot_i     (w_strb_slot),
      .w_strb_i          (w_strb),
      .w_written_valid_i (w_written_valid),
      .w_written_slot_i  (w_written_slot),
      .r_head_valid_o    (r_head_valid),
      .r_head_burst_o    (r_head_burst),
      .r_head_buf_o      (r_head_buf),
      .r_head_resp_o     (r_head_resp),
      .r_take_i          (r_take),
      .busy_o            (queue_busy)
  );

  dhn_io_data #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .r_t      (dhn_pkg::io_r_t)
  ) u_data (
      .clk_i            (port_clk),
      .rst_ni           (rst_ni),
      .enable_i         (open_q),
      .ready_enable_i   (!shut_q),
      .axi_req_i        (axi_req_i),
      .w_ready_o        (w_ready),
      .r_valid_o        (r_valid),
      .r_o              (r),
      .w_head_valid_i   (w_head_valid),
      .w_head_slot_i    (w_head_slot),
      .w_head_burst_i   (w_head_burst),
      .w_head_buf_i     (w_head_buf),
      .w_take_o         (w_take),
      .w_strb_valid_o   (w_strb_valid),
      .w_strb_slot_o    (w_strb_slot),
      .w_strb_o         (w_strb),
      .w_written_valid_o(w_written_valid),
      .w_written_slot_o (w_written_slot),
      .r_head_valid_i   (r_head_valid),
      .r_head_burst_i   (r_head_burst),
      .r_head_buf_i     (r_head_buf),
      .r_head_resp_i    (r_head_resp),
      .r_take_o         (r_take),
      .buf_wr_valid_o   (wr_valid_o),
      .buf_wr_ready_i   (wr_ready_i),
      .buf_wr_idx_o     (wr_idx_o),
      .buf_wr_beat_o    (wr_beat_o),
      .buf_wr_mask_o    (wr_mask_o),
      .buf_wr_data_o    (wr_data_o),
      .buf_rd_valid_o   (rd_valid_o),
      .buf_rd_ready_i   (rd_ready_i),
      .buf_rd_idx_o     (rd_idx_o),
      .buf_rd_beat_o    (rd_beat_o),
      .buf_rd_data_i    (rd_data_i),
      .free_valid_o     (free_valid_o[0]),
      .free_idx_o       (free_idx_o[0]),
      .busy_o           (data_busy)
  );

  // Work: a transfer offered, or anything still in flight
  assign work = axi_req_i.aw_valid || axi_req_i.ar_valid || axi_req_i.w_valid || queue_busy
      || data_busy;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Nothing reaches the port while its clock is stopped
  a_idle_when_gated: assert property (!(clock_on_i || test_en_i)
    |-> !queue_busy && !data_busy && !read_done_valid_i && !write_done_valid_i
        && !line_req_ready_i);
  a_no_handshake_gated: assert property (!(clock_on_i || test_en_i)
    |-> !aw_ready && !ar_ready && !w_ready);
  a_closed: assert property (!open_q |-> !aw_ready && !ar_ready && !w_ready);
  // verilog_format: on
`endif

endmodule
