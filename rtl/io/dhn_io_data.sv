// Data paths of one I/O port, between the AXI W and R channels and the data
// buffer.
//
// A W beat is placed in the 32-byte half that its address falls in, under its
// strobes limited to the beat's own byte lanes, and written into the write's
// buffer line from a one-beat stage. Beats reach the buffer in order, so a
// later beat wins on a shared byte. An R beat reads its whole half of the
// line from the buffer and queues it in a small FIFO with room reserved before
// the read, so reads never stall on r_ready.
module dhn_io_data #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type axi_req_t = dhn_pkg::io_axi_req_t,
    parameter type r_t = dhn_pkg::io_r_t,
    localparam int unsigned SlotW = dhn_pkg::clog2_min1(CFG.IoBufMax),
    localparam int unsigned BufW = dhn_pkg::BufIdxW,
    localparam int unsigned BeatW = dhn_pkg::FlitW,
    localparam int unsigned HalfBytes = dhn_pkg::FlitBytes,
    localparam int unsigned LineBytes = dhn_pkg::LineBytes
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic ready_enable_i,

    // AXI W and R
    input  axi_req_t axi_req_i,
    output logic     w_ready_o,
    output logic     r_valid_o,
    output r_t       r_o,

    // Writes from the queue
    input  logic                               w_head_valid_i,
    input  logic               [    SlotW-1:0] w_head_slot_i,
    input  dhn_io_pkg::burst_t                 w_head_burst_i,
    input  logic               [     BufW-1:0] w_head_buf_i,
    output logic                               w_take_o,
    output logic                               w_strb_valid_o,
    output logic               [    SlotW-1:0] w_strb_slot_o,
    output logic               [LineBytes-1:0] w_strb_o,
    output logic                               w_written_valid_o,
    output logic               [    SlotW-1:0] w_written_slot_o,

    // Reads from the queue
    input  logic                          r_head_valid_i,
    input  dhn_io_pkg::burst_t            r_head_burst_i,
    input  logic               [BufW-1:0] r_head_buf_i,
    input  dhn_pkg::resp_err_e            r_head_resp_i,
    output logic                          r_take_o,

    // Data buffer
    output logic                 buf_wr_valid_o,
    input  logic                 buf_wr_ready_i,
    output logic [     BufW-1:0] buf_wr_idx_o,
    output logic                 buf_wr_beat_o,
    output logic [HalfBytes-1:0] buf_wr_mask_o,
    output logic [    BeatW-1:0] buf_wr_data_o,
    output logic                 buf_rd_valid_o,
    input  logic                 buf_rd_ready_i,
    output logic [     BufW-1:0] buf_rd_idx_o,
    output logic                 buf_rd_beat_o,
    input  logic [    BeatW-1:0] buf_rd_data_i,
    output logic                 free_valid_o,
    output logic [     BufW-1:0] free_idx_o,

    output logic busy_o
);

  import dhn_pkg::*;

  localparam int unsigned RDepth = 4;
  localparam int unsigned RCountW = $clog2(RDepth + 1);

  // W beats

  logic [7:0] w_count_q;
  logic [LineOffW-1:0] w_offset_q;
  logic [LineOffW-1:0] w_offset;
  logic w_refused;
  logic w_last;
  logic w_fire;
  logic [HalfBytes-1:0] w_mask;

  typedef struct packed {
    logic [SlotW-1:0]     slot;
    logic                 last;
    logic [BufW-1:0]      idx;
    logic                 beat;
    logic [HalfBytes-1:0] mask;
    logic [BeatW-1:0]     data;
  } w_stage_t;

  // The stage drives the buffer write and a skid behind it takes a beat that
  // arrives while the stage waits, so W ready never waits on the buffer.
  // The head of the writes is only trusted from a register, and a burst
  // that has just taken its last beat lets the next one wait a cycle.
  logic w_stage_valid_q;
  w_stage_t w_stage_q;
  logic w_skid_valid_q;
  w_stage_t w_skid_q;
  w_stage_t w_in;
  logic w_in_valid;
  logic w_stage_free;
  logic w_head_ok_q;
  logic w_ok_q;
  logic w_shut_q;
  logic w_skid_valid_d;

  assign w_offset = (w_count_q == '0) ? w_head_burst_i.offset : w_offset_q;
  assign w_refused = w_head_burst_i.refusal != RespOkay;
  assign w_last = w_count_q == w_head_burst_i.len;
  assign w_stage_free = !w_stage_valid_q || buf_wr_ready_i;
  assign w_ready_o = ready_enable_i && !w_shut_q;
  assign w_fire = enable_i && w_ok_q && axi_req_i.w_valid;
  assign w_take_o = w_fire && w_last;
  assign w_mask = dhn_io_pkg::lanes_of(w_offset[4:0], w_head_burst_i.size) & axi_req_i.w.strb;
  assign w_in_valid = w_fire && !w_refused;
  assign w_skid_valid_d = !w_stage_free && (w_skid_valid_q || w_in_valid);

  always_comb begin
    w_in.slot = w_head_slot_i;
    w_in.last = w_last;
    w_in.idx  = w_head_buf_i;
    w_in.beat = w_offset[LineOffW-1];
    w_in.mask = w_mask;
    w_in.data = axi_req_i.w.data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
      w_offset_q <= '0;
      w_stage_valid_q <= 1'b0;
      w_skid_valid_q <= 1'b0;
      w_head_ok_q <= 1'b0;
      w_ok_q <= 1'b0;
      w_shut_q <= 1'b1;
    end else begin
      if (w_fire) begin
        w_count_q <= w_last ? '0 : w_count_q + 1'b1;
        w_offset_q <= dhn_io_pkg::next_offset(
            w_head_burst_i.wrap, w_head_burst_i.len[3:0], w_head_burst_i.size, w_offset
        );
      end
      if (w_stage_free) begin
        w_stage_valid_q <= w_skid_valid_q || w_in_valid;
      end
      w_skid_valid_q <= w_skid_valid_d;
      w_head_ok_q <= w_head_valid_i && !w_take_o;
      w_ok_q <= w_head_valid_i && !w_take_o && (w_refused || !w_skid_valid_d);
      w_shut_q <= !(w_head_valid_i && !w_take_o && (w_refused || !w_skid_valid_d));
    end
  end

  // Data is taken whenever its place is free, valid or not, so that the W
  // handshake drives only the valid flags
  always_ff @(posedge clk_i) begin
    if (w_stage_free) begin
      w_stage_q <= w_skid_valid_q ? w_skid_q : w_in;
    end
    if (!w_skid_valid_q) begin
      w_skid_q <= w_in;
    end
  end

  assign buf_wr_valid_o = w_stage_valid_q;
  assign buf_wr_idx_o = w_stage_q.idx;
  assign buf_wr_beat_o = w_stage_q.beat;
  assign buf_wr_mask_o = w_stage_q.mask;
  assign buf_wr_data_o = w_stage_q.data;

  assign w_strb_valid_o = w_in_valid;
  assign w_strb_slot_o = w_head_slot_i;
  assign w_strb_o = w_offset[LineOffW-1] ? {w_mask, HalfBytes'(0)} : {HalfBytes'(0), w_mask};
  assign w_written_valid_o = w_stage_valid_q && buf_wr_ready_i && w_stage_q.last;
  assign w_written_slot_o = w_stage_q.slot;

  // R beats. A beat waits in a request register that drives the buffer read,
  // its data lands in the stage a cycle after the grant, and the R channel
  // leaves from an output register with a queue behind it. Room in the queue
  // is kept for every beat from the request register on, because read data
  // returns without a handshake.

  logic [7:0] r_count_q;
  logic [LineOffW-1:0] r_offset_q;
  logic [LineOffW-1:0] r_offset;
  logic r_refused;
  logic r_last;
  logic r_room;
  logic r_issue;
  logic [RCountW-1:0] r_fill;

  typedef struct packed {
    logic [IoAxiIdW-1:0] id;
    resp_err_e           resp;
    logic                last;
    logic                from_buffer;
    logic [BufW-1:0]     idx;
  } r_stage_t;

  logic r_request_valid_q;
  logic r_read_q;
  r_stage_t r_request_q;
  logic r_request_beat_q;
  logic r_request_leave;
  logic r_request_free;
  logic r_stage_valid_q;
  r_stage_t r_stage_q;
  r_t r_push;

  assign r_offset = (r_count_q == '0) ? r_head_burst_i.offset : r_offset_q;
  assign r_refused = r_head_burst_i.refusal != RespOkay;
  assign r_last = r_count_q == r_head_burst_i.len;
  assign r_room = 32'(r_fill) + 32'(r_stage_valid_q) + 32'(r_request_valid_q) < RDepth;
  assign r_request_leave = r_request_valid_q && (!r_request_q.from_buffer || buf_rd_ready_i);
  assign r_request_free = !r_request_valid_q || r_request_leave;
  assign r_issue = r_head_valid_i && r_room && r_request_free;
  assign r_take_o = r_issue && r_last;
  assign buf_rd_valid_o = r_read_q;
  assign buf_rd_idx_o = r_request_q.idx;
  assign buf_rd_beat_o = r_request_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_count_q <= '0;
      r_offset_q <= '0;
      r_request_valid_q <= 1'b0;
      r_read_q <= 1'b0;
      r_stage_valid_q <= 1'b0;
    end else begin
      if (r_issue) begin
        r_count_q <= r_last ? '0 : r_count_q + 1'b1;
        r_offset_q <= dhn_io_pkg::next_offset(
            r_head_burst_i.wrap, r_head_burst_i.len[3:0], r_head_burst_i.size, r_offset
        );
      end
      if (r_request_free) begin
        r_request_valid_q <= r_issue;
        r_read_q <= r_issue && !r_refused;
      end
      r_stage_valid_q <= r_request_leave;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_issue) begin
      r_request_q.id <= r_head_burst_i.id;
      r_request_q.resp <= r_head_resp_i;
      r_request_q.last <= r_last;
      r_request_q.from_buffer <= !r_refused;
      r_request_q.idx <= r_head_buf_i;
      r_request_beat_q <= r_offset[LineOffW-1];
    end
    if (r_request_leave) begin
      r_stage_q <= r_request_q;
    end
  end

  // The buffer line of a read is freed once its last beat has been read out
  logic free_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= r_request_leave && r_request_q.last && r_request_q.from_buffer;
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_idx_o   = r_stage_q.idx;

  always_comb begin
    r_push = '0;
    r_push.id = r_stage_q.id;
    r_push.data = r_stage_q.from_buffer ? buf_rd_data_i : '0;
    r_push.resp = r_stage_q.resp;
    r_push.last = r_stage_q.last;
  end

  // A beat goes straight to the output register when the queue is empty and
  // the register is free
  logic r_push_ready;
  logic r_queued;
  logic r_push_valid;
  logic r_out_load;
  logic r_out_taken;
  logic r_out_valid_q;
  r_t   r_out_q;
  r_t   r_head;

  assign r_out_load   = !r_out_valid_q || axi_req_i.r_ready;
  assign r_out_taken  = r_out_load && (r_queued || r_stage_valid_q);
  assign r_push_valid = r_stage_valid_q && (r_queued || !r_out_load);

  dhn_fifo #(
      .T    (r_t),
      .Depth(RDepth)
  ) u_r_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(r_push_valid),
      .push_ready_o(r_push_ready),
      .push_data_i (r_push),
      .pop_valid_o (r_queued),
      .pop_ready_i (r_out_load),
      .pop_data_o  (r_head),
      .count_o     (r_fill)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_out_valid_q <= 1'b0;
    end else if (r_out_load) begin
      r_out_valid_q <= r_out_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_out_taken) begin
      r_out_q <= r_queued ? r_head : r_push;
    end
  end

  assign r_valid_o = r_out_valid_q;
  assign r_o = r_out_q;

  // Address channels and B belong to the queue, and a burst's line is not
  // needed for its beats
  logic unused_fields;
  assign unused_fields = ^{axi_req_i.aw, axi_req_i.aw_valid, axi_req_i.ar, axi_req_i.ar_valid,
                           axi_req_i.b_ready, w_head_burst_i.line, w_head_burst_i.id,
                           w_head_burst_i.write, r_head_burst_i.line, r_head_burst_i.write};

  assign busy_o = w_stage_valid_q || w_skid_valid_q || w_count_q != '0
      || r_request_valid_q || r_stage_valid_q || r_out_valid_q || r_fill != '0
      || r_count_q != '0;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_r_room: assert property (r_push_valid |-> r_push_ready);
  a_free_copy: assert property (free_valid_q == (r_stage_valid_q && r_stage_q.last
    && r_stage_q.from_buffer));
  a_r_read_copy: assert property (r_read_q == (r_request_valid_q && r_request_q.from_buffer));
  a_w_head_ok: assert property (w_head_ok_q |-> w_head_valid_i);
  a_w_copy: assert property (w_shut_q == !w_ok_q && ready_enable_i == enable_i);
  a_w_ok: assert property (w_ok_q == (w_head_ok_q && (w_refused || !w_skid_valid_q)));
  a_w_skid_alone: assert property (w_in_valid |-> !w_skid_valid_q);
  a_w_last: assert property (w_fire |-> axi_req_i.w.last == w_last);
  a_w_held: assert property (axi_req_i.w_valid && !w_ready_o |=> axi_req_i.w_valid);
  a_r_held: assert property (r_valid_o && !axi_req_i.r_ready |=> r_valid_o && $stable(r_o));
  a_rd_stable: assert property (buf_rd_valid_o && !buf_rd_ready_i
    |=> buf_rd_valid_o && $stable(buf_rd_idx_o) && $stable(buf_rd_beat_o));
  a_w_stable: assert property (buf_wr_valid_o && !buf_wr_ready_i |=> buf_wr_valid_o
    && $stable(buf_wr_idx_o) && $stable(buf_wr_data_o));
  // verilog_format: on
`endif

endmodule
