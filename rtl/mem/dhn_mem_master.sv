// AXI4 memory master for whole-line reads and writes through the data buffer.
//
// Jobs from the POC and the back-invalidation tracker wait in a queue of their
// own, so each port's ready is its queue's room, and a round-robin pick after
// the queues feeds the address channels. A read that the filter pipeline sends
// from F5 is taken beside them into a third queue, with the buffer line picked
// ahead and the CompAck slot kept for that path.
// The AXI id of a transfer is its buffer line, and since read data may return
// in any order and interleaved, we track the beat and the worst response per
// id. Read beats go straight into the buffer, write beats are read out of it,
// and a completion goes back to the side that owns the home transaction. A
// handed-off read has no owner left, so when its last beat is in we queue its
// CompData for the DAT egress ourselves, per id, and R never waits for DAT.
module dhn_mem_master #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type job_t = dhn_pkg::mem_job_t,
    parameter type done_t = dhn_pkg::mem_done_t,
    parameter type mem_req_t = dhn_pkg::mem_axi_req_t,
    parameter type mem_rsp_t = dhn_pkg::mem_axi_rsp_t,
    parameter type dat_job_t = dhn_pkg::dat_job_t,
    localparam int unsigned IdxW = dhn_pkg::BufIdxW,
    localparam int unsigned AckSlotW = dhn_pkg::clog2_min1(CFG.CompAckSlots),
    localparam int unsigned BeatW = dhn_pkg::FlitW,
    localparam int unsigned MaskW = dhn_pkg::FlitBytes
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [dhn_pkg::SliceIdW-1:0] slice_id_i,

    // Jobs
    input  logic  poc_job_valid_i,
    input  job_t  poc_job_i,
    output logic  poc_job_ready_o,
    input  logic  bi_job_valid_i,
    input  job_t  bi_job_i,
    output logic  bi_job_ready_o,
    input  logic  late_valid_i,
    input  job_t  late_i,
    output logic  poc_done_valid_o,
    output done_t poc_done_o,
    output logic  bi_done_valid_o,
    output done_t bi_done_o,

    // Reads sent from F5. The line and the slot are registers of the data
    // buffer and the CompAck table, refilled after pipe_sent_o.
    input  logic                pipe_job_valid_i,
    input  job_t                pipe_job_i,
    input  logic                pipe_line_valid_i,
    input  logic [    IdxW-1:0] pipe_line_i,
    input  logic                pipe_slot_valid_i,
    input  logic [AckSlotW-1:0] pipe_slot_i,
    output logic                pipe_sent_o,
    output logic                pipe_sent_handoff_o,
    output logic [    IdxW-1:0] pipe_sent_line_o,

    // CompData of handed-off reads, and their memory errors for the log
    output logic                                    dat_job_valid_o,
    output dat_job_t                                dat_job_o,
    input  logic                                    dat_job_ready_i,
    output logic                                    handoff_err_valid_o,
    output dhn_pkg::resp_err_e                      handoff_err_o,
    output logic               [dhn_pkg::LineW-1:0] handoff_err_line_o,

    // Data buffer write port (read data)
    output logic             buf_wr_valid_o,
    input  logic             buf_wr_ready_i,
    output logic [ IdxW-1:0] buf_wr_idx_o,
    output logic             buf_wr_beat_o,
    output logic [MaskW-1:0] buf_wr_mask_o,
    output logic [BeatW-1:0] buf_wr_data_o,

    // Data buffer read port (write data)
    output logic             buf_rd_valid_o,
    input  logic             buf_rd_ready_i,
    output logic [ IdxW-1:0] buf_rd_idx_o,
    output logic             buf_rd_beat_o,
    input  logic             buf_rd_data_valid_i,
    input  logic [BeatW-1:0] buf_rd_data_i,

    // AXI4
    output mem_req_t mem_req_o,
    input  mem_rsp_t mem_rsp_i
);

  import dhn_pkg::*;

  localparam int unsigned Lines = CFG.BufLines;
  localparam int unsigned SlotW = (Lines > 1) ? $clog2(Lines) : 1;
  localparam int unsigned AddrQueueDepth = 4;
  localparam int unsigned WriteQueueDepth = 4;
  localparam int unsigned WBeatDepth = 4;
  localparam int unsigned RespDepth = 2;
  localparam int unsigned PipeQueueDepth = 4;
  localparam int unsigned JobQueueDepth = 2;
  localparam int unsigned NumSources = 2;
  localparam int unsigned SrcPoc = 0;
  localparam int unsigned SrcBi = 1;
  localparam int unsigned NumChannels = 2;
  localparam int unsigned ChRead = 0;
  localparam int unsigned ChWrite = 1;
  localparam int unsigned OutW = $clog2(
      ((CFG.MaxReads > CFG.MaxWrites) ? CFG.MaxReads : CFG.MaxWrites) + 1
  );
  localparam int unsigned WBeatCountW = $clog2(WBeatDepth + 1);
  localparam logic [7:0] BurstLen = 8'd1;
  localparam logic [2:0] BurstSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheNormal = 4'b0011;

  typedef struct packed {
    logic [IdxW-1:0]  idx;
    logic [LineW-1:0] line;
  } addr_entry_t;

  typedef struct packed {
    logic [IdxW-1:0]      idx;
    logic [LineBytes-1:0] strb;
  } write_entry_t;

  typedef struct packed {
    logic [IdxW-1:0]     idx;
    logic                beat;
    logic [BeatW-1:0]    data;
    resp_err_e           err;
    logic [HomeTxnW-1:0] home_txn;
  } read_beat_t;

  typedef struct packed {
    logic [IdxW-1:0] idx;
    resp_err_e       resp;
  } write_resp_t;

  function automatic resp_err_e worse(resp_err_e first, resp_err_e second);
    return (first > second) ? first : second;
  endfunction

  function automatic mem_ax_t make_ax(addr_entry_t entry, logic [SliceIdW-1:0] slice);
    mem_ax_t ax;
    ax = '0;
    ax.id = MemAxiIdW'(entry.idx);
    ax.addr = {entry.line, slice, LineOffW'(0)};
    ax.len = BurstLen;
    ax.size = BurstSize;
    ax.burst = BurstIncr;
    ax.cache = CacheNormal;
    return ax;
  endfunction

  // Ready only after reset, so nothing is accepted while we are held in it
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Job queues, one per source. A port's ready is its own queue's room, and a
  // job that finds its queue empty goes to the pick in the same cycle.
  logic [NumChannels-1:0] addr_push_ready;
  logic write_queue_ready;
  logic [NumSources-1:0] source_valid;
  job_t source_job[NumSources];
  logic [NumSources-1:0] source_room;
  logic [NumSources-1:0] source_accept;
  logic [NumSources-1:0] candidate_valid;
  job_t candidate[NumSources];
  logic [NumSources-1:0] job_req;
  logic [NumSources-1:0] job_gnt;
  logic job_winner;
  logic job_any;
  job_t job;

  function automatic logic job_fits(logic write, logic [NumChannels-1:0] addr_ready,
                                    logic write_ready);
    return write ? (addr_ready[ChWrite] && write_ready) : addr_ready[ChRead];
  endfunction

  assign source_valid[SrcPoc] = poc_job_valid_i;
  assign source_valid[SrcBi] = bi_job_valid_i;
  assign source_job[SrcPoc] = poc_job_i;
  assign source_job[SrcBi] = bi_job_i;

  for (genvar src = 0; src < NumSources; src++) begin : g_source
    job_t head;
    logic head_valid;
    logic push_ready;
    logic push;
    logic pop;
    logic [$clog2(JobQueueDepth+1)-1:0] fill;
    logic unused_fill;

    assign unused_fill = ^fill;

    assign source_room[src] = running_q && push_ready;
    assign source_accept[src] = source_valid[src] && source_room[src];
    assign candidate_valid[src] = head_valid || source_accept[src];
    assign candidate[src] = head_valid ? head : source_job[src];
    assign job_req[src] = candidate_valid[src] && job_fits(
        candidate[src].write, addr_push_ready, write_queue_ready
    );
    assign pop = head_valid && job_gnt[src];
    assign push = source_accept[src] && (head_valid || !job_gnt[src]);

    dhn_fifo #(
        .T    (job_t),
        .Depth(JobQueueDepth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(push),
        .push_ready_o(push_ready),
        .push_data_i (source_job[src]),
        .pop_valid_o (head_valid),
        .pop_ready_i (pop),
        .pop_data_o  (head),
        .count_o     (fill)
    );
  end

  // Pick after the queues
  dhn_rr_arb #(
      .N(NumSources)
  ) u_job_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (job_req),
      .advance_i(job_any),
      .gnt_o    (job_gnt),
      .gnt_idx_o(job_winner),
      .valid_o  (job_any)
  );

  assign poc_job_ready_o = source_room[SrcPoc];
  assign bi_job_ready_o = source_room[SrcBi];
  assign job = candidate[job_winner];

  logic [NumChannels-1:0] job_take;
  logic [SlotW-1:0] job_slot;

  assign job_slot = SlotW'(job.buf_line);
  assign job_take[ChRead] = job_any && !job.write;
  assign job_take[ChWrite] = job_any && job.write;

  // Reads from F5. The pipeline cannot hold a read, so one is taken only with
  // a registered place in the pipe queue, a line and, for a hand-off, a slot,
  // and otherwise its entry reads through the POC. The line and the slot stay
  // in their registers for a cycle after the take, so we skip that cycle.
  logic pipe_room_q;
  logic pipe_sent_q;
  logic pipe_sent_handoff_q;
  logic [IdxW-1:0] pipe_sent_line_q;
  logic pipe_take;
  logic [SlotW-1:0] pipe_slot;
  logic [HomeTxnW-1:0] pipe_home_txn;
  addr_entry_t pipe_entry;
  addr_entry_t pipe_head;
  logic pipe_head_valid;
  logic pipe_push;
  logic pipe_pop;
  logic pipe_push_ready;
  logic [$clog2(PipeQueueDepth+1)-1:0] pipe_fill;
  logic load_pipe_head;
  logic load_pipe_job;

  assign pipe_take = running_q && pipe_job_valid_i && pipe_room_q && pipe_line_valid_i
      && !pipe_sent_q && (!pipe_job_i.handoff || pipe_slot_valid_i);
  assign pipe_slot = SlotW'(pipe_line_i);
  assign pipe_home_txn = pipe_job_i.handoff ? HomeTxnW'(CompAckTxnBase + 32'(pipe_slot_i))
      : pipe_job_i.home_txn;
  assign pipe_entry = '{idx: pipe_line_i, line: pipe_job_i.line};
  assign pipe_push = pipe_take && !load_pipe_job;

  dhn_fifo #(
      .T    (addr_entry_t),
      .Depth(PipeQueueDepth)
  ) u_pipe_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(pipe_push),
      .push_ready_o(pipe_push_ready),
      .push_data_i (pipe_entry),
      .pop_valid_o (pipe_head_valid),
      .pop_ready_i (pipe_pop),
      .pop_data_o  (pipe_head),
      .count_o     (pipe_fill)
  );

  assign pipe_pop = load_pipe_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_room_q <= 1'b0;
      pipe_sent_q <= 1'b0;
      pipe_sent_handoff_q <= 1'b0;
      pipe_sent_line_q <= '0;
    end else begin
      pipe_room_q <= 32'(pipe_fill) + 32'(pipe_push) - 32'(pipe_pop) < PipeQueueDepth;
      pipe_sent_q <= pipe_take;
      pipe_sent_handoff_q <= pipe_take && pipe_job_i.handoff;
      if (pipe_take) begin
        pipe_sent_line_q <= pipe_line_i;
      end
    end
  end

  assign pipe_sent_o = pipe_sent_q;
  assign pipe_sent_handoff_o = pipe_sent_handoff_q;
  assign pipe_sent_line_o = pipe_sent_line_q;

  // The tracker takes a sent read a cycle later, which is before its first
  // beat can return, to keep F5 off the tracker. The read's fields load
  // whenever the pipeline offers one, so the take stays off their enable.
  logic pipe_new_valid_q;
  logic [SlotW-1:0] pipe_new_slot_q;
  job_t pipe_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_new_valid_q <= 1'b0;
    end else begin
      pipe_new_valid_q <= pipe_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pipe_job_valid_i) begin
      pipe_new_slot_q <= pipe_slot;
      pipe_new_q <= pipe_job_i;
      pipe_new_q.home_txn <= pipe_home_txn;
      pipe_new_q.buf_line <= pipe_line_i;
    end
  end

  // Address channels, each an output register fed by a queue that an idle
  // channel bypasses, so a job reaches the bus in the next cycle. On the read
  // channel the pipe queue goes first, and it bypasses too.
  logic [NumChannels-1:0] ax_valid_q;
  mem_ax_t [NumChannels-1:0] ax_q;
  logic [NumChannels-1:0] ax_ready;
  logic [NumChannels-1:0] complete;

  assign ax_ready[ChRead]  = mem_rsp_i.ar_ready;
  assign ax_ready[ChWrite] = mem_rsp_i.aw_ready;

  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_addr
    localparam int unsigned MaxOutstanding = (ch == ChWrite) ? CFG.MaxWrites : CFG.MaxReads;

    addr_entry_t job_entry;
    addr_entry_t head;
    logic head_valid;
    logic slot_free;
    logic load_head;
    logic load_job;
    logic pipe_first;
    logic load_pipe;
    logic push;
    logic [OutW-1:0] outstanding_q;
    logic [OutW-1:0] outstanding_d;
    logic room_q;
    logic [$clog2(AddrQueueDepth+1)-1:0] fill;
    logic unused_fill;

    assign unused_fill = ^fill;

    assign job_entry = '{idx: job.buf_line, line: job.line};
    assign slot_free = (!ax_valid_q[ch] || ax_ready[ch]) && room_q;
    assign pipe_first = (ch == ChRead) && (pipe_head_valid || pipe_take);
    assign load_head = slot_free && head_valid && !pipe_first;
    assign load_job = slot_free && !head_valid && !pipe_first && job_take[ch];
    assign push = job_take[ch] && !load_job;

    dhn_fifo #(
        .T    (addr_entry_t),
        .Depth(AddrQueueDepth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(push),
        .push_ready_o(addr_push_ready[ch]),
        .push_data_i (job_entry),
        .pop_valid_o (head_valid),
        .pop_ready_i (load_head),
        .pop_data_o  (head),
        .count_o     (fill)
    );

    assign load_pipe = slot_free && pipe_first;

    // Output register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ax_valid_q[ch] <= 1'b0;
      end else if (load_head || load_job || load_pipe) begin
        ax_valid_q[ch] <= 1'b1;
      end else if (ax_ready[ch]) begin
        ax_valid_q[ch] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load_pipe) begin
        ax_q[ch] <= make_ax(pipe_head_valid ? pipe_head : pipe_entry, slice_id_i);
      end else if (load_head) begin
        ax_q[ch] <= make_ax(head, slice_id_i);
      end else if (load_job) begin
        ax_q[ch] <= make_ax(job_entry, slice_id_i);
      end
    end

    // Outstanding limit, counted from the output register to the completion
    logic load_any;
    assign load_any = load_head || load_job || load_pipe;

    always_comb begin
      outstanding_d = outstanding_q;
      if (load_any && !complete[ch]) begin
        outstanding_d = outstanding_q + 1'b1;
      end else if (complete[ch] && !load_any) begin
        outstanding_d = outstanding_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= '0;
        room_q <= 1'b1;
      end else begin
        outstanding_q <= outstanding_d;
        room_q <= 32'(outstanding_d) < MaxOutstanding;
      end
    end

  end

  assign load_pipe_head = g_addr[ChRead].load_pipe && pipe_head_valid;
  assign load_pipe_job  = g_addr[ChRead].load_pipe && !pipe_head_valid;

  // Per-id read state, updated as beats arrive
  logic [HomeTxnW-1:0] read_home_txn_q[Lines];
  logic [Lines-1:0] read_beat_q;
  resp_err_e [Lines-1:0] read_err_q;
  logic [HomeTxnW-1:0] write_home_txn_q[Lines];
  logic [Lines-1:0] handed_q;
  logic [AgentIdW-1:0] handed_tgt_q[Lines];
  logic [TxnW-1:0] handed_txn_q[Lines];
  line_state_e handed_state_q[Lines];
  logic [LineW-1:0] read_line_q[Lines];

  // A read already in flight can be handed off later, and then its
  // CompData fields come with the hand-off
  logic [SlotW-1:0] late_slot;
  logic [Lines-1:0] late_onehot;

  assign late_slot   = SlotW'(late_i.buf_line);
  assign late_onehot = late_valid_i ? Lines'(1) << late_slot : '0;

  // A read can be handed off while it waits in its queue. Its id then has
  // the hand-off's fields already, and the pick keeps them.
  logic job_handed_early;

  assign job_handed_early = handed_q[job_slot];

  always_ff @(posedge clk_i) begin
    if (job_take[ChRead]) begin
      if (!job_handed_early) begin
        read_home_txn_q[job_slot] <= job.home_txn;
        handed_tgt_q[job_slot] <= job.tgt;
        handed_txn_q[job_slot] <= job.txn;
        handed_state_q[job_slot] <= job.state;
      end
      read_line_q[job_slot] <= job.line;
    end
    if (pipe_new_valid_q) begin
      read_home_txn_q[pipe_new_slot_q] <= pipe_new_q.home_txn;
      handed_tgt_q[pipe_new_slot_q] <= pipe_new_q.tgt;
      handed_txn_q[pipe_new_slot_q] <= pipe_new_q.txn;
      handed_state_q[pipe_new_slot_q] <= pipe_new_q.state;
      read_line_q[pipe_new_slot_q] <= pipe_new_q.line;
    end
    if (late_valid_i) begin
      read_home_txn_q[late_slot] <= late_i.home_txn;
      handed_tgt_q[late_slot] <= late_i.tgt;
      handed_txn_q[late_slot] <= late_i.txn;
      handed_state_q[late_slot] <= late_i.state;
    end
    if (job_take[ChWrite]) begin
      write_home_txn_q[job_slot] <= job.home_txn;
    end
  end

  // Read data
  logic r_push_ready;
  logic r_push;
  logic [IdxW-1:0] r_idx;
  logic [SlotW-1:0] r_slot;
  read_beat_t r_entry;
  read_beat_t r_queue_head;
  logic r_queue_valid;
  logic r_pop;
  logic r_queue_push;
  logic r_queue_pop;
  logic r_valid_q;
  read_beat_t r_head;
  logic [Lines-1:0] r_head_onehot_q;
  logic r_load;
  read_beat_t r_next;
  logic [$clog2(RespDepth+1)-1:0] r_fill;

  assign r_idx = IdxW'(mem_rsp_i.r.id);
  assign r_slot = SlotW'(mem_rsp_i.r.id);
  assign r_push = mem_rsp_i.r_valid && r_push_ready && running_q;
  assign r_queue_push = r_push && !(r_load && !r_queue_valid);
  assign r_queue_pop = r_load && r_queue_valid;

  always_comb begin
    r_entry.idx = r_idx;
    r_entry.beat = read_beat_q[r_slot];
    r_entry.data = mem_rsp_i.r.data;
    r_entry.err = worse(read_err_q[r_slot], mem_rsp_i.r.resp);
    r_entry.home_txn = read_home_txn_q[r_slot];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_beat_q <= '0;
      read_err_q  <= '0;
    end else if (r_push) begin
      read_beat_q[r_slot] <= !read_beat_q[r_slot];
      read_err_q[r_slot]  <= read_beat_q[r_slot] ? RespOkay : r_entry.err;
    end
  end

  dhn_fifo #(
      .T    (read_beat_t),
      .Depth(RespDepth)
  ) u_read_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(r_queue_push),
      .push_ready_o(r_push_ready),
      .push_data_i (r_entry),
      .pop_valid_o (r_queue_valid),
      .pop_ready_i (r_queue_pop),
      .pop_data_o  (r_queue_head),
      .count_o     (r_fill)
  );

  // The beat at the buffer's write port sits in a register, and a beat that
  // finds the queue empty goes straight into it. Its id is also kept one-hot
  // for the per-id state, which keeps the decode's fan-out off the port.
  assign r_load = !r_valid_q || r_pop;
  assign r_next = r_queue_valid ? r_queue_head : r_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_head_onehot_q <= '0;
    end else if (r_load) begin
      r_valid_q <= r_queue_valid || r_push;
      r_head_onehot_q <= Lines'(1) << SlotW'(r_next.idx);
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_load) begin
      r_head <= r_next;
    end
  end

  // Write responses
  logic b_push_ready;
  logic b_push;
  write_resp_t b_entry;
  write_resp_t b_head;
  logic b_head_valid;
  logic b_done;
  logic [$clog2(RespDepth+1)-1:0] b_fill;

  assign b_push  = mem_rsp_i.b_valid && b_push_ready && running_q;
  assign b_entry = '{idx: IdxW'(mem_rsp_i.b.id), resp: mem_rsp_i.b.resp};

  dhn_fifo #(
      .T    (write_resp_t),
      .Depth(RespDepth)
  ) u_write_resps (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(b_push),
      .push_ready_o(b_push_ready),
      .push_data_i (b_entry),
      .pop_valid_o (b_head_valid),
      .pop_ready_i (b_done),
      .pop_data_o  (b_head),
      .count_o     (b_fill)
  );

  // Completions, one a cycle for each side. A write response waits for a last
  // read beat of the same side, not the other way round, because the read
  // beat's buffer write may already be waiting with valid asserted.
  logic [HomeTxnW-1:0] b_home_txn;
  logic [SlotW-1:0] b_slot;
  logic b_to_bi;
  logic r_to_bi;
  logic r_done;

  assign b_slot = SlotW'(b_head.idx);
  assign b_home_txn = write_home_txn_q[b_slot];

  // A read handed off late is found by comparing late_i's line with the
  // beat's id rather than by indexing the one-hot id with it, because late_i
  // arrives late. The tracker's side of a read never depends on the
  // hand-off, since only POC reads are handed off and the tracker's
  // home_txn range lies between the POC's and the CompAck slots'.
  logic [SlotW-1:0] r_head_slot;
  logic r_handed;
  logic r_late;

  assign r_head_slot = SlotW'(r_head.idx);
  assign r_late = late_valid_i && late_slot == r_head_slot;
  assign r_handed = (handed_q & r_head_onehot_q) != '0 || r_late;
  assign b_to_bi = 32'(b_home_txn) >= BiTxnBase;
  assign r_to_bi = 32'(r_head.home_txn) >= BiTxnBase && 32'(r_head.home_txn) < CompAckTxnBase;

  assign buf_wr_valid_o = r_valid_q;
  assign buf_wr_idx_o = r_head.idx;
  assign buf_wr_beat_o = r_head.beat;
  assign buf_wr_mask_o = '1;
  assign buf_wr_data_o = r_head.data;
  assign r_pop = buf_wr_valid_o && buf_wr_ready_i;
  assign r_done = r_pop && r_head.beat;
  assign b_done = b_head_valid && !(r_done && (b_to_bi == r_to_bi));

  assign complete[ChRead] = r_done;
  assign complete[ChWrite] = b_done;

  logic  poc_done_valid_q;
  logic  bi_done_valid_q;
  done_t poc_done_q;
  done_t bi_done_q;
  done_t read_done;
  done_t write_done;

  always_comb begin
    read_done = '0;
    read_done.home_txn = r_head.home_txn;
    read_done.write = 1'b0;
    read_done.err = r_head.err;
    write_done = '0;
    write_done.home_txn = b_home_txn;
    write_done.write = 1'b1;
    write_done.err = b_head.resp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poc_done_valid_q <= 1'b0;
      bi_done_valid_q  <= 1'b0;
    end else begin
      poc_done_valid_q <= (b_done && !b_to_bi) || (r_done && !r_to_bi && !r_handed);
      bi_done_valid_q  <= (b_done && b_to_bi) || (r_done && r_to_bi);
    end
  end

  // A handed-off read loads the POC's completion register too, with its
  // valid held low, so the hand-off stays off the register's enable
  always_ff @(posedge clk_i) begin
    if (r_done && !r_to_bi) begin
      poc_done_q <= read_done;
    end else if (b_done && !b_to_bi) begin
      poc_done_q <= write_done;
    end
    if (r_done && r_to_bi) begin
      bi_done_q <= read_done;
    end else if (b_done && b_to_bi) begin
      bi_done_q <= write_done;
    end
  end

  assign poc_done_valid_o = poc_done_valid_q;
  assign poc_done_o = poc_done_q;
  assign bi_done_valid_o = bi_done_valid_q;
  assign bi_done_o = bi_done_q;

  // CompData of handed-off reads. A read whose last beat is in waits in its
  // id's ready bit until a round-robin pick moves it to the job register. A
  // lowest-first pick starved the high ids while the DAT link was busy,
  // because the buffer hands out low lines first and those keep coming back.
  logic [Lines-1:0] ready_q;
  resp_err_e [Lines-1:0] ready_err_q;
  logic [Lines-1:0] ready_onehot;
  logic ready_any;
  logic dat_valid_q;
  dat_job_t dat_job_q;
  logic dat_load;
  logic [SlotW-1:0] dat_load_slot;
  logic handed_set;
  logic handed_clear;

  dhn_rr_arb #(
      .N(Lines)
  ) u_ready_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ready_q),
      .advance_i(dat_load),
      .gnt_o    (ready_onehot),
      .gnt_idx_o(dat_load_slot),
      .valid_o  (ready_any)
  );

  assign dat_load = ready_any && (!dat_valid_q || dat_job_ready_i);
  assign handed_set = job_take[ChRead] && job.handoff;
  assign handed_clear = r_done && r_handed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q <= '0;
      ready_q <= '0;
      ready_err_q <= '0;
      dat_valid_q <= 1'b0;
    end else begin
      for (int unsigned id = 0; id < Lines; id++) begin
        if (r_done && r_head_onehot_q[id] && (handed_q[id] || late_onehot[id])) begin
          handed_q[id] <= 1'b0;
          ready_q[id] <= 1'b1;
          ready_err_q[id] <= r_head.err;
        end
      end
      if (handed_set) begin
        handed_q[job_slot] <= 1'b1;
      end
      if (pipe_new_valid_q && pipe_new_q.handoff) begin
        handed_q[pipe_new_slot_q] <= 1'b1;
      end
      for (int unsigned id = 0; id < Lines; id++) begin
        if (late_onehot[id] && !(r_done && r_head_onehot_q[id])) begin
          handed_q[id] <= 1'b1;
        end
      end
      if (dat_load) begin
        ready_q[dat_load_slot] <= 1'b0;
        dat_valid_q <= 1'b1;
      end else if (dat_job_ready_i) begin
        dat_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_load) begin
      dat_job_q <= '0;
      dat_job_q.tgt <= handed_tgt_q[dat_load_slot];
      dat_job_q.op <= DatCompData;
      dat_job_q.txn <= handed_txn_q[dat_load_slot];
      dat_job_q.home_txn <= read_home_txn_q[dat_load_slot];
      dat_job_q.state <= handed_state_q[dat_load_slot];
      dat_job_q.err <= ready_err_q[dat_load_slot];
      dat_job_q.buf_line <= IdxW'(dat_load_slot);
      dat_job_q.single_flit <= 1'b0;
      dat_job_q.free_after <= 1'b1;
    end
  end

  assign dat_job_valid_o = dat_valid_q;
  assign dat_job_o = dat_job_q;

  // Memory errors of handed-off reads. They never meet a POC completion,
  // because a POC write response waits for any POC-side last read beat. The
  // error and the line load at every last beat, and only the valid marks a
  // hand-off, which keeps late_i off their enable.
  logic handoff_err_valid_q;
  resp_err_e handoff_err_q;
  logic [LineW-1:0] handoff_err_line_q;
  logic [LineW-1:0] r_head_line;

  always_comb begin
    r_head_line = '0;
    for (int unsigned id = 0; id < Lines; id++) begin
      r_head_line |= r_head_onehot_q[id] ? read_line_q[id] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handoff_err_valid_q <= 1'b0;
      handoff_err_q <= RespOkay;
      handoff_err_line_q <= '0;
    end else begin
      handoff_err_valid_q <= handed_clear && r_head.err inside {RespSlvErr, RespDecErr};
      if (r_done) begin
        handoff_err_q <= r_head.err;
        handoff_err_line_q <= r_head_line;
      end
    end
  end

  assign handoff_err_valid_o = handoff_err_valid_q;
  assign handoff_err_o = handoff_err_q;
  assign handoff_err_line_o = handoff_err_line_q;

  // Write data. A beat is read from the buffer only while the W queue has a
  // slot for it, because read data comes back without a handshake.
  write_entry_t write_entry;
  write_entry_t write_head;
  logic write_head_valid;
  logic write_beat_q;
  logic write_head_done;
  logic [$clog2(WriteQueueDepth+1)-1:0] write_fill;
  logic [WBeatCountW-1:0] w_count;
  logic w_inflight_q;
  logic w_inflight_last_q;
  logic [MaskW-1:0] w_inflight_strb_q;
  logic w_room;
  mem_w_t w_entry;
  mem_w_t w_head;
  logic w_head_valid;
  logic w_push_ready;

  assign write_entry = '{idx: job.buf_line, strb: job.strb};

  dhn_fifo #(
      .T    (write_entry_t),
      .Depth(WriteQueueDepth)
  ) u_write_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(job_take[ChWrite]),
      .push_ready_o(write_queue_ready),
      .push_data_i (write_entry),
      .pop_valid_o (write_head_valid),
      .pop_ready_i (write_head_done),
      .pop_data_o  (write_head),
      .count_o     (write_fill)
  );

  assign w_room = 32'(w_count) + 32'(w_inflight_q) < WBeatDepth;
  assign buf_rd_valid_o = write_head_valid && w_room;
  assign buf_rd_idx_o = write_head.idx;
  assign buf_rd_beat_o = write_beat_q;
  assign write_head_done = buf_rd_valid_o && buf_rd_ready_i && write_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_beat_q <= 1'b0;
      w_inflight_q <= 1'b0;
      w_inflight_last_q <= 1'b0;
      w_inflight_strb_q <= '0;
    end else begin
      w_inflight_q <= buf_rd_valid_o && buf_rd_ready_i;
      if (buf_rd_valid_o && buf_rd_ready_i) begin
        write_beat_q <= !write_beat_q;
        w_inflight_last_q <= write_beat_q;
        w_inflight_strb_q <= write_head.strb[write_beat_q*MaskW+:MaskW];
      end
    end
  end

  assign w_entry = '{data: buf_rd_data_i, strb: w_inflight_strb_q, last: w_inflight_last_q};

  // W goes out from a register behind the beat queue, and a beat that finds
  // the queue empty and the register free goes straight into the register
  logic   w_valid_q;
  mem_w_t w_q;
  logic   w_load;
  logic   w_bypass;
  logic   w_push;
  logic   w_pop;

  assign w_load = !w_valid_q || mem_rsp_i.w_ready;
  assign w_bypass = w_load && !w_head_valid;
  assign w_push = buf_rd_data_valid_i && !w_bypass;
  assign w_pop = w_load && w_head_valid;

  dhn_fifo #(
      .T    (mem_w_t),
      .Depth(WBeatDepth)
  ) u_write_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(w_push),
      .push_ready_o(w_push_ready),
      .push_data_i (w_entry),
      .pop_valid_o (w_head_valid),
      .pop_ready_i (w_pop),
      .pop_data_o  (w_head),
      .count_o     (w_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= w_head_valid || buf_rd_data_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_q <= w_head_valid ? w_head : w_entry;
    end
  end

  // Unused queue fills, the one-hot pick, and hand-off fields that the read's
  // id already has
  logic unused_fills;

  assign unused_fills = ^{r_fill, b_fill, write_fill, pipe_fill, pipe_push_ready, late_i.write,
      late_i.line, late_i.strb, ready_onehot, pipe_job_i.write, pipe_job_i.buf_line,
      pipe_job_i.strb, pipe_new_q.write, pipe_new_q.buf_line, pipe_new_q.strb};

  // Bus outputs
  always_comb begin
    mem_req_o = '0;
    mem_req_o.ar = ax_q[ChRead];
    mem_req_o.ar_valid = ax_valid_q[ChRead];
    mem_req_o.aw = ax_q[ChWrite];
    mem_req_o.aw_valid = ax_valid_q[ChWrite];
    mem_req_o.w = w_q;
    mem_req_o.w_valid = w_valid_q;
    mem_req_o.r_ready = r_push_ready && running_q;
    mem_req_o.b_ready = b_push_ready && running_q;
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_r_onehot: assert property (r_valid_q |-> r_head_onehot_q == Lines'(1) << r_head_slot);

  // Transfers that are outstanding, per id, from the cycle their job is taken
  // into a queue
  logic [NumSources-1:0] accept_read;
  logic [NumSources-1:0] accept_write;
  logic [SlotW-1:0] accept_slot[NumSources];
  logic [NumSources-1:0] queued;
  for (genvar src = 0; src < NumSources; src++) begin : g_accept
    assign queued[src] = g_source[src].head_valid;
    assign accept_read[src] = source_accept[src] && !source_job[src].write;
    assign accept_write[src] = source_accept[src] && source_job[src].write;
    assign accept_slot[src] = SlotW'(source_job[src].buf_line);
  end

  logic [Lines-1:0] read_busy_q;
  logic [Lines-1:0] write_busy_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q <= '0;
      write_busy_q <= '0;
    end else begin
      for (int unsigned src = 0; src < NumSources; src++) begin
        if (accept_read[src]) read_busy_q[accept_slot[src]] <= 1'b1;
        if (accept_write[src]) write_busy_q[accept_slot[src]] <= 1'b1;
      end
      if (pipe_take) read_busy_q[pipe_slot] <= 1'b1;
      if (r_done) read_busy_q[r_head_slot] <= 1'b0;
      if (b_done) write_busy_q[b_slot] <= 1'b0;
    end
  end

  // home_txn of every read in flight, kept apart from the tracker, which
  // takes a read from F5 a cycle late and a queued read at its pick
  logic [HomeTxnW-1:0] busy_txn_q[Lines];
  always_ff @(posedge clk_i) begin
    for (int unsigned src = 0; src < NumSources; src++) begin
      if (accept_read[src]) busy_txn_q[accept_slot[src]] <= source_job[src].home_txn;
    end
    if (pipe_take) busy_txn_q[pipe_slot] <= pipe_home_txn;
    if (late_valid_i) busy_txn_q[late_slot] <= late_i.home_txn;
  end

  function automatic logic txn_busy(logic [HomeTxnW-1:0] txn);
    logic busy;
    busy = 1'b0;
    for (int unsigned id = 0; id < Lines; id++) begin
      busy |= read_busy_q[id] && busy_txn_q[id] == txn;
    end
    return busy;
  endfunction

  // No AXI id or home_txn is issued twice while busy
  a_read_txn_free: assert property (accept_read[SrcPoc] |-> !txn_busy(poc_job_i.home_txn));
  a_bi_read_txn_free: assert property (accept_read[SrcBi] |-> !txn_busy(bi_job_i.home_txn)
    && !(accept_read[SrcPoc] && poc_job_i.home_txn == bi_job_i.home_txn));
  a_accept_ids_differ: assert property (source_accept == '1
    |-> accept_slot[SrcPoc] != accept_slot[SrcBi]);
  a_pipe_id_free: assert property (pipe_take |-> !read_busy_q[pipe_slot]
    && !(source_accept[SrcPoc] && accept_slot[SrcPoc] == pipe_slot)
    && !(source_accept[SrcBi] && accept_slot[SrcBi] == pipe_slot) && !ready_q[pipe_slot]
    && !(dat_valid_q && dat_job_q.buf_line == pipe_line_i));
  a_pipe_txn_free: assert property (pipe_take |-> !txn_busy(pipe_home_txn)
    && !(accept_read[SrcPoc] && poc_job_i.home_txn == pipe_home_txn));
  a_late_txn_free: assert property (late_valid_i |-> !txn_busy(late_i.home_txn));
  a_pipe_room: assert property (pipe_push |-> pipe_push_ready);
  a_pipe_txn_range: assert property (pipe_take |-> 32'(pipe_home_txn) < BiTxnBase
    || (pipe_job_i.handoff && 32'(pipe_home_txn) >= CompAckTxnBase));
  a_pipe_line_range: assert property (pipe_take |-> 32'(pipe_line_i) < Lines);

  // Job inputs
  a_poc_job_stable: assert property (poc_job_valid_i && !poc_job_ready_o
    |=> poc_job_valid_i && $stable(poc_job_i));
  a_bi_job_stable: assert property (bi_job_valid_i && !bi_job_ready_o
    |=> bi_job_valid_i && $stable(bi_job_i));
  a_job_line_range: assert property (job_any |-> 32'(job.buf_line) < Lines);
  a_read_id_free: assert property (accept_read[SrcPoc] |-> !read_busy_q[accept_slot[SrcPoc]]);
  a_bi_read_id_free: assert property (accept_read[SrcBi] |-> !read_busy_q[accept_slot[SrcBi]]);
  a_write_id_free: assert property (accept_write[SrcPoc] |-> !write_busy_q[accept_slot[SrcPoc]]);
  a_bi_write_id_free: assert property (accept_write[SrcBi] |-> !write_busy_q[accept_slot[SrcBi]]);
  a_picked_read_busy: assert property (job_take[ChRead] && queued[job_winner]
    |-> read_busy_q[job_slot]);
  a_picked_write_busy: assert property (job_take[ChWrite] && queued[job_winner]
    |-> write_busy_q[job_slot]);
  a_handed_early_late: assert property (job_take[ChRead] && job_handed_early |-> !job.handoff);
  a_poc_txn: assert property (poc_job_valid_i |-> 32'(poc_job_i.home_txn) < BiTxnBase
    || (poc_job_i.handoff && 32'(poc_job_i.home_txn) >= CompAckTxnBase));
  a_late_in_flight: assert property (late_valid_i |-> read_busy_q[late_slot]
    && !handed_q[late_slot] && late_i.handoff && 32'(late_i.home_txn) >= CompAckTxnBase);
  a_late_not_new: assert property (late_valid_i |-> !(accept_read[SrcPoc]
    && late_slot == accept_slot[SrcPoc]) && !(accept_read[SrcBi] && late_slot == accept_slot[SrcBi]));
  a_bi_no_handoff: assert property (bi_job_valid_i |-> !bi_job_i.handoff);
  a_handoff_read_only: assert property (poc_job_valid_i && poc_job_i.handoff |-> !poc_job_i.write);

  // A handed-off read's CompData never holds back R, and each id is sent once
  a_r_ready_handed: assert property (handed_clear |-> !ready_q[r_head_slot]);
  a_handed_not_bi: assert property (r_done && r_handed |-> 32'(r_head.home_txn) < BiTxnBase
    || 32'(r_head.home_txn) >= CompAckTxnBase);
  a_kept_below_slots: assert property (r_done && !r_handed
    |-> 32'(r_head.home_txn) < CompAckTxnBase);
  a_ready_not_handed: assert property ((ready_q & handed_q) == '0);
  a_ready_id_idle: assert property ((ready_q & read_busy_q) == '0);
  a_dat_job_stable: assert property (dat_job_valid_o && !dat_job_ready_i
    |=> dat_job_valid_o && $stable(dat_job_o));
  a_read_id_ready_free: assert property (accept_read[SrcPoc] |-> !ready_q[accept_slot[SrcPoc]]
    && !(dat_valid_q && dat_job_q.buf_line == IdxW'(accept_slot[SrcPoc])));
  a_bi_txn: assert property (bi_job_valid_i |-> 32'(bi_job_i.home_txn) >= BiTxnBase);

  // AXI outputs hold until taken
  a_ar_stable: assert property (mem_req_o.ar_valid && !mem_rsp_i.ar_ready
    |=> mem_req_o.ar_valid && $stable(mem_req_o.ar));
  a_aw_stable: assert property (mem_req_o.aw_valid && !mem_rsp_i.aw_ready
    |=> mem_req_o.aw_valid && $stable(mem_req_o.aw));
  a_w_stable: assert property (mem_req_o.w_valid && !mem_rsp_i.w_ready
    |=> mem_req_o.w_valid && $stable(mem_req_o.w));

  // AXI inputs from the slave
  a_r_stable: assert property (mem_rsp_i.r_valid && !mem_req_o.r_ready
    |=> mem_rsp_i.r_valid && $stable(mem_rsp_i.r));
  a_b_stable: assert property (mem_rsp_i.b_valid && !mem_req_o.b_ready
    |=> mem_rsp_i.b_valid && $stable(mem_rsp_i.b));
  a_r_expected: assert property (r_push |-> read_busy_q[r_slot]);
  a_r_last: assert property (r_push |-> mem_rsp_i.r.last == read_beat_q[r_slot]);
  a_b_expected: assert property (b_push |-> write_busy_q[SlotW'(mem_rsp_i.b.id)]);

  // Internal queues and buffer ports
  a_r_no_overflow: assert property (r_push |-> r_push_ready);
  a_w_no_overflow: assert property (w_push |-> w_push_ready);
  a_buf_wr_stable: assert property (buf_wr_valid_o && !buf_wr_ready_i
    |=> buf_wr_valid_o && $stable(buf_wr_idx_o) && $stable(buf_wr_beat_o)
        && $stable(buf_wr_data_o));
  a_buf_rd_stable: assert property (buf_rd_valid_o && !buf_rd_ready_i
    |=> buf_rd_valid_o && $stable(buf_rd_idx_o) && $stable(buf_rd_beat_o));
  a_buf_rd_return: assert property (w_inflight_q == buf_rd_data_valid_i);
  a_done_onehot_poc: assert property (poc_done_valid_o |-> 32'(poc_done_o.home_txn) < BiTxnBase);
  for (genvar ch = 0; ch < NumChannels; ch++) begin : g_addr_checks
    localparam int unsigned MaxOutstanding = (ch == ChWrite) ? CFG.MaxWrites : CFG.MaxReads;
    a_outstanding_bound: assert property (32'(g_addr[ch].outstanding_q) <= MaxOutstanding);
    a_room_flag: assert property (
      g_addr[ch].room_q == (32'(g_addr[ch].outstanding_q) < MaxOutstanding));
    a_no_lost_job: assert property (g_addr[ch].push |-> addr_push_ready[ch]);
    a_no_underflow: assert property (complete[ch] |-> g_addr[ch].outstanding_q != '0);
  end
  a_done_onehot_bi: assert property (bi_done_valid_o |-> 32'(bi_done_o.home_txn) >= BiTxnBase);
  // verilog_format: on
`endif

endmodule
