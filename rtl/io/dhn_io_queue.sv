// Line-request queue of one I/O port.
//
// Every accepted burst takes the next of IoBufMax slots, reads and writes in
// one order. Pointers walk the slots in that order, one slot a cycle each:
// buffer lines are reserved and line requests issued in request order, W beats
// fill the writes in AW order, reads are handed to the R path in AR order, and
// writes are released to the POC and answered on B in AW order once their
// memory writes are done. A pointer steps over slots that are not its kind, and
// a slot is reused only after every pointer has passed it.
module dhn_io_queue #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type axi_req_t = dhn_pkg::io_axi_req_t,
    parameter type b_t = dhn_pkg::io_b_t,
    parameter type line_req_t = dhn_pkg::io_line_req_t,
    parameter type line_done_t = dhn_pkg::io_line_done_t,
    localparam int unsigned Slots = CFG.IoBufMax,
    localparam int unsigned SlotW = dhn_pkg::clog2_min1(CFG.IoBufMax),
    localparam int unsigned BufW = dhn_pkg::BufIdxW,
    localparam int unsigned LineBytes = dhn_pkg::LineBytes
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [dhn_pkg::SliceIdW-1:0] slice_id_i,
    input logic                         enable_i,
    input logic                         ready_enable_i,

    // AXI address channels and B
    input  axi_req_t axi_req_i,
    output logic     aw_ready_o,
    output logic     ar_ready_o,
    output logic     b_valid_o,
    output b_t       b_o,
    input  logic     r_answered_i,

    // Data buffer lines
    output logic            rsv_req_o,
    input  logic            rsv_gnt_i,
    input  logic [BufW-1:0] rsv_idx_i,
    output logic            free_valid_o,
    output logic [BufW-1:0] free_idx_o,

    // Line requests to the POC and their completions
    output logic                                                line_req_valid_o,
    output line_req_t                                           line_req_o,
    input  logic                                                line_req_ready_i,
    input  logic                                                read_done_valid_i,
    input  line_done_t                                          read_done_i,
    input  logic                                                write_done_valid_i,
    input  line_done_t                                          write_done_i,
    output logic                                                release_valid_o,
    output logic       [   dhn_pkg::IoSlotW-1:0]                release_slot_o,
    output logic       [dhn_pkg::MaxIoSlots-1:0][LineBytes-1:0] strb_o,

    // W path
    output logic                               w_head_valid_o,
    output logic               [    SlotW-1:0] w_head_slot_o,
    output dhn_io_pkg::burst_t                 w_head_burst_o,
    output logic               [     BufW-1:0] w_head_buf_o,
    input  logic                               w_take_i,
    input  logic                               w_strb_valid_i,
    input  logic               [    SlotW-1:0] w_strb_slot_i,
    input  logic               [LineBytes-1:0] w_strb_i,
    input  logic                               w_written_valid_i,
    input  logic               [    SlotW-1:0] w_written_slot_i,

    // R path
    output logic                          r_head_valid_o,
    output dhn_io_pkg::burst_t            r_head_burst_o,
    output logic               [BufW-1:0] r_head_buf_o,
    output dhn_pkg::resp_err_e            r_head_resp_o,
    input  logic                          r_take_i,

    output logic busy_o
);

  import dhn_pkg::*;
  import dhn_io_pkg::burst_t;

  localparam int unsigned PtrW = SlotW + 1;

  typedef logic [PtrW-1:0] ptr_t;

  function automatic logic [Slots-1:0] onehot_of(logic valid, logic [SlotW-1:0] slot);
    return valid ? (Slots'(1) << slot) : '0;
  endfunction

  // Slots
  logic [Slots-1:0] valid_q;
  burst_t [Slots-1:0] burst_q;
  logic [Slots-1:0] buf_valid_q;
  logic [Slots-1:0][BufW-1:0] buf_idx_q;
  logic [Slots-1:0] written_q;
  logic [Slots-1:0] done_q;
  resp_err_e [Slots-1:0] err_q;
  logic [Slots-1:0] released_q;
  logic [Slots-1:0][LineBytes-1:0] strb_q;

  // Pointers, oldest first
  ptr_t head_q;
  ptr_t rsv_q;
  ptr_t issue_q;
  ptr_t wdata_q;
  ptr_t release_q;
  ptr_t bresp_q;
  ptr_t read_q;
  ptr_t tail_q;

  // Burst acceptance. One address channel holds the turn and sees the ready,
  // and the turn passes to a channel left waiting, so AR and AW take turns
  // when both wait. Turn and room are settled at the previous edge, so no
  // ready waits on a valid.
  ptr_t held_q;
  logic b_answered;
  logic ar_turn_q;
  logic ar_turn_d;
  logic room_d;
  logic ar_ok_q;
  logic aw_ok_q;
  logic ar_shut_q;
  logic aw_shut_q;
  logic ar_waiting;
  logic aw_waiting;
  logic ar_fire;
  logic aw_fire;
  logic accept;
  burst_t incoming;

  // The readies leave from copies of the flags and of the open flag that
  // drive nothing else, so that they do not wait on the fan-out of the
  // handshakes. The copies are kept inverted because synthesis merges flops
  // with equal inputs.
  assign ar_ready_o = ready_enable_i && !ar_shut_q;
  assign aw_ready_o = ready_enable_i && !aw_shut_q;
  assign ar_fire = enable_i && ar_ok_q && axi_req_i.ar_valid;
  assign aw_fire = enable_i && aw_ok_q && axi_req_i.aw_valid;
  assign accept = ar_fire || aw_fire;
  assign ar_waiting = axi_req_i.ar_valid && !ar_fire;
  assign aw_waiting = axi_req_i.aw_valid && !aw_fire;
  assign ar_turn_d = (ar_waiting != aw_waiting) ? ar_waiting : ar_turn_q;
  always_comb begin
    if (ar_fire) begin
      incoming = dhn_io_pkg::burst_of(
        1'b0,
        axi_req_i.ar.id,
        axi_req_i.ar.addr,
        axi_req_i.ar.len,
        axi_req_i.ar.size,
        axi_req_i.ar.burst,
        slice_id_i
      );
    end else begin
      incoming = dhn_io_pkg::burst_of(
        1'b1,
        axi_req_i.aw.id,
        axi_req_i.aw.addr,
        axi_req_i.aw.len,
        axi_req_i.aw.size,
        axi_req_i.aw.burst,
        slice_id_i
      );
    end
  end

  // Buffer lines, in request order
  logic [SlotW-1:0] rsv_slot;
  logic rsv_open;
  logic rsv_skip;
  logic rsv_take;

  // The request leaves from a flop, set from the next pointer and the slot
  // it will point to, which may be the burst that is accepted now
  logic rsv_req_q;
  ptr_t rsv_d;
  logic rsv_refused_d;

  assign rsv_slot = rsv_q[SlotW-1:0];
  assign rsv_open = rsv_q != tail_q;
  assign rsv_skip = rsv_open && burst_q[rsv_slot].refusal != RespOkay;
  assign rsv_req_o = rsv_req_q;
  assign rsv_take = rsv_req_o && rsv_gnt_i;
  assign rsv_d = rsv_q + PtrW'(rsv_skip || rsv_take);
  assign rsv_refused_d = (accept && rsv_d == tail_q) ? incoming.refusal != RespOkay
      : burst_q[rsv_d[SlotW-1:0]].refusal != RespOkay;

  // Line requests, in request order, from a register
  logic [SlotW-1:0] issue_slot;
  logic issue_open;
  logic issue_skip;
  logic issue_ready;
  logic issue_load;
  logic line_req_valid_q;
  line_req_t line_req_q;

  assign issue_slot = issue_q[SlotW-1:0];
  assign issue_open = issue_q != rsv_q;
  assign issue_skip = issue_open && burst_q[issue_slot].refusal != RespOkay;
  assign issue_ready = issue_open && !issue_skip
      && (!burst_q[issue_slot].write || written_q[issue_slot]);
  assign issue_load = issue_ready && (!line_req_valid_q || line_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_req_valid_q <= 1'b0;
    end else if (!line_req_valid_q || line_req_ready_i) begin
      line_req_valid_q <= issue_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_load) begin
      line_req_q.line <= burst_q[issue_slot].line;
      line_req_q.slot <= IoSlotW'(issue_slot);
      line_req_q.buf_line <= buf_idx_q[issue_slot];
      if (!burst_q[issue_slot].write) begin
        line_req_q.op <= ReqIoRead;
      end else if (strb_q[issue_slot] == '1) begin
        line_req_q.op <= ReqIoWriteFull;
      end else begin
        line_req_q.op <= ReqIoWritePart;
      end
    end
  end

  assign line_req_valid_o = line_req_valid_q;
  assign line_req_o = line_req_q;

  // W beats fill the writes in AW order
  logic [SlotW-1:0] wdata_slot;
  logic wdata_open;
  logic wdata_skip;

  assign wdata_slot = wdata_q[SlotW-1:0];
  assign wdata_open = wdata_q != tail_q;
  assign wdata_skip = wdata_open && !burst_q[wdata_slot].write;
  assign w_head_valid_o = wdata_open && !wdata_skip
      && (burst_q[wdata_slot].refusal != RespOkay || buf_valid_q[wdata_slot]);
  assign w_head_slot_o = wdata_slot;
  assign w_head_burst_o = burst_q[wdata_slot];
  assign w_head_buf_o = buf_idx_q[wdata_slot];

  // Writes are released in AW order once their memory write is done. The
  // release and the line's free leave from registers.
  logic [SlotW-1:0] release_slot;
  logic release_open;
  logic release_skip;
  logic release_take;
  logic release_valid_q;
  logic [SlotW-1:0] release_slot_q;
  logic free_valid_q;
  logic [BufW-1:0] free_idx_q;

  assign release_slot = release_q[SlotW-1:0];
  assign release_open = release_q != wdata_q;
  assign release_skip = release_open && !burst_q[release_slot].write;
  assign release_take = release_open && !release_skip && written_q[release_slot]
      && (burst_q[release_slot].refusal != RespOkay || done_q[release_slot]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_slot_q <= '0;
      free_valid_q <= 1'b0;
      free_idx_q <= '0;
    end else begin
      release_valid_q <= release_take && burst_q[release_slot].refusal == RespOkay;
      release_slot_q <= release_slot;
      free_valid_q <= release_take && burst_q[release_slot].refusal == RespOkay;
      free_idx_q <= buf_idx_q[release_slot];
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_slot_o = IoSlotW'(release_slot_q);
  assign free_valid_o = free_valid_q;
  assign free_idx_o = free_idx_q;

  // B responses in AW order
  logic [SlotW-1:0] bresp_slot;
  logic bresp_open;
  logic bresp_skip;
  logic bresp_take;
  logic b_valid_q;
  b_t b_q;

  assign bresp_slot = bresp_q[SlotW-1:0];
  assign bresp_open = bresp_q != release_q;
  assign bresp_skip = bresp_open && !burst_q[bresp_slot].write;
  assign bresp_take = bresp_open && !bresp_skip && released_q[bresp_slot]
      && (!b_valid_q || axi_req_i.b_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (!b_valid_q || axi_req_i.b_ready) begin
      b_valid_q <= bresp_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bresp_take) begin
      b_q.id <= burst_q[bresp_slot].id;
      b_q.resp <= (burst_q[bresp_slot].refusal != RespOkay) ? burst_q[bresp_slot].refusal
          : err_q[bresp_slot];
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_answered = b_valid_q && axi_req_i.b_ready;
  assign b_o = b_q;

  // Reads go to the R path in AR order once their data is in the buffer
  logic [SlotW-1:0] read_slot;
  logic read_open;
  logic read_skip;

  assign read_slot = read_q[SlotW-1:0];
  assign read_open = read_q != tail_q;
  assign read_skip = read_open && burst_q[read_slot].write;
  assign r_head_valid_o = read_open && !read_skip
      && (burst_q[read_slot].refusal != RespOkay || done_q[read_slot]);
  assign r_head_burst_o = burst_q[read_slot];
  assign r_head_buf_o = buf_idx_q[read_slot];
  assign r_head_resp_o = (burst_q[read_slot].refusal != RespOkay) ? burst_q[read_slot].refusal
      : err_q[read_slot];

  // Pointers
  logic head_free;

  assign head_free = head_q != tail_q && !valid_q[head_q[SlotW-1:0]] && head_q != rsv_q
      && head_q != issue_q && head_q != wdata_q && head_q != release_q && head_q != bresp_q
      && head_q != read_q;

  // A slot frees when its response is queued, which can be several beats
  // before the master takes it. We count bursts separately until their B or
  // last R handshake, so the port never holds more than Slots unanswered.
  ptr_t head_d;
  ptr_t tail_d;
  ptr_t held_d;

  assign head_d = head_q + PtrW'(head_free);
  assign tail_d = tail_q + PtrW'(accept);
  assign held_d = held_q + PtrW'(accept) - PtrW'(b_answered) - PtrW'(r_answered_i);
  assign room_d = (tail_d - head_d) != PtrW'(Slots) && held_d != PtrW'(Slots);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      rsv_q <= '0;
      rsv_req_q <= 1'b0;
      issue_q <= '0;
      wdata_q <= '0;
      release_q <= '0;
      bresp_q <= '0;
      read_q <= '0;
      tail_q <= '0;
      held_q <= '0;
      ar_turn_q <= 1'b0;
      ar_ok_q <= 1'b0;
      aw_ok_q <= 1'b1;
      ar_shut_q <= 1'b1;
      aw_shut_q <= 1'b0;
    end else begin
      head_q <= head_d;
      rsv_q <= rsv_d;
      rsv_req_q <= rsv_d != tail_d && !rsv_refused_d;
      if (issue_skip || issue_load) issue_q <= issue_q + 1'b1;
      if (wdata_skip || w_take_i) wdata_q <= wdata_q + 1'b1;
      if (release_skip || release_take) release_q <= release_q + 1'b1;
      if (bresp_skip || bresp_take) bresp_q <= bresp_q + 1'b1;
      if (read_skip || r_take_i) read_q <= read_q + 1'b1;
      tail_q <= tail_d;
      held_q <= held_d;
      ar_turn_q <= ar_turn_d;
      ar_ok_q <= room_d && ar_turn_d;
      aw_ok_q <= room_d && !ar_turn_d;
      ar_shut_q <= !(room_d && ar_turn_d);
      aw_shut_q <= !(room_d && !ar_turn_d);
    end
  end

  // Slot state
  logic [Slots-1:0] accept_onehot;
  logic [Slots-1:0] rsv_onehot;
  logic [Slots-1:0] written_onehot;
  logic [Slots-1:0] refused_written;
  logic [Slots-1:0] read_done_onehot;
  logic [Slots-1:0] write_done_onehot;
  logic [Slots-1:0] release_onehot;
  logic [Slots-1:0] finish_onehot;
  logic [Slots-1:0] strb_onehot;

  assign accept_onehot = onehot_of(accept, tail_q[SlotW-1:0]);
  assign rsv_onehot = onehot_of(rsv_take, rsv_slot);
  assign written_onehot = onehot_of(w_written_valid_i, w_written_slot_i);
  assign refused_written = onehot_of(
      w_take_i && burst_q[wdata_slot].refusal != RespOkay, wdata_slot
  );
  assign read_done_onehot = onehot_of(read_done_valid_i, SlotW'(read_done_i.slot));
  assign write_done_onehot = onehot_of(write_done_valid_i, SlotW'(write_done_i.slot));
  assign release_onehot = onehot_of(release_take, release_slot);
  assign finish_onehot = onehot_of(bresp_take, bresp_slot) | onehot_of(r_take_i, read_slot);
  assign strb_onehot = onehot_of(w_strb_valid_i, w_strb_slot_i);

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[slot] <= 1'b0;
        buf_valid_q[slot] <= 1'b0;
        written_q[slot] <= 1'b0;
        done_q[slot] <= 1'b0;
        released_q[slot] <= 1'b0;
      end else if (accept_onehot[slot]) begin
        valid_q[slot] <= 1'b1;
        buf_valid_q[slot] <= 1'b0;
        written_q[slot] <= 1'b0;
        done_q[slot] <= 1'b0;
        released_q[slot] <= 1'b0;
      end else begin
        if (finish_onehot[slot]) valid_q[slot] <= 1'b0;
        if (rsv_onehot[slot]) buf_valid_q[slot] <= 1'b1;
        if (written_onehot[slot] || refused_written[slot]) written_q[slot] <= 1'b1;
        if (read_done_onehot[slot] || write_done_onehot[slot]) done_q[slot] <= 1'b1;
        if (release_onehot[slot]) released_q[slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (accept_onehot[slot]) begin
        burst_q[slot] <= incoming;
        strb_q[slot]  <= '0;
      end else if (strb_onehot[slot]) begin
        strb_q[slot] <= strb_q[slot] | w_strb_i;
      end
      if (rsv_onehot[slot]) buf_idx_q[slot] <= rsv_idx_i;
      if (read_done_onehot[slot]) err_q[slot] <= read_done_i.err;
      if (write_done_onehot[slot]) err_q[slot] <= write_done_i.err;
    end

    assign strb_o[slot] = strb_q[slot];
  end

  for (genvar slot = Slots; slot < MaxIoSlots; slot++) begin : g_no_slot
    assign strb_o[slot] = '0;
  end

  // W and R belong to the data paths
  logic unused_fields;
  assign unused_fields = ^{axi_req_i.w, axi_req_i.w_valid, axi_req_i.r_ready, axi_req_i.aw.lock,
                           axi_req_i.aw.cache, axi_req_i.aw.prot, axi_req_i.aw.qos,
                           axi_req_i.ar.lock, axi_req_i.ar.cache, axi_req_i.ar.prot,
                           axi_req_i.ar.qos};

  assign busy_o = head_q != tail_q || held_q != '0 || line_req_valid_q || release_valid_q
      || free_valid_q || b_valid_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  function automatic logic behind(ptr_t first, ptr_t second);
    return PtrW'(second - first) <= PtrW'(tail_q - first);
  endfunction

  a_slots_pow2: assert property (Slots == (1 << SlotW) && Slots <= MaxIoSlots);
  a_order: assert property (behind(head_q, issue_q) && behind(issue_q, rsv_q)
    && behind(head_q, bresp_q) && behind(bresp_q, release_q) && behind(release_q, wdata_q)
    && behind(head_q, read_q));
  a_accept_free: assert property (accept |-> !valid_q[tail_q[SlotW-1:0]]);
  a_held_bound: assert property (held_q <= PtrW'(Slots));
  a_room: assert property ((ar_ok_q || aw_ok_q)
    == ((tail_q - head_q) != PtrW'(Slots) && held_q != PtrW'(Slots)));
  a_turn: assert property (!(ar_ok_q && aw_ok_q) && (!ar_ok_q || ar_turn_q) && (!aw_ok_q || !ar_turn_q));
  a_ready_copies: assert property (ar_shut_q == !ar_ok_q && aw_shut_q == !aw_ok_q
    && ready_enable_i == enable_i);
  a_rsv_req: assert property (rsv_req_q == (rsv_open && !rsv_skip));
  a_held_answer: assert property (held_q == '0 |-> !b_answered && !r_answered_i);
  a_read_done_expected: assert property (read_done_valid_i
    |-> valid_q[read_done_i.slot] && !burst_q[read_done_i.slot].write && !done_q[read_done_i.slot]);
  a_write_done_expected: assert property (write_done_valid_i
    |-> valid_q[write_done_i.slot] && burst_q[write_done_i.slot].write && written_q[write_done_i.slot]
        && !done_q[write_done_i.slot]);
  a_w_take_head: assert property (w_take_i |-> w_head_valid_o);
  a_r_take_head: assert property (r_take_i |-> r_head_valid_o);
  a_written_write: assert property (w_written_valid_i |-> valid_q[w_written_slot_i]
    && burst_q[w_written_slot_i].write && !written_q[w_written_slot_i]);
  a_line_req_stable: assert property (line_req_valid_o && !line_req_ready_i
    |=> line_req_valid_o && $stable(line_req_o));
  a_b_stable: assert property (b_valid_o && !axi_req_i.b_ready |=> b_valid_o && $stable(b_o));
  a_rsv_stable: assert property (rsv_req_o && !rsv_gnt_i |=> rsv_req_o);
  // verilog_format: on
`endif

endmodule
