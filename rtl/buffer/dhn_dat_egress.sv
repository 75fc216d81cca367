// DAT egress: turns data jobs into DAT flits read from the data buffer.
//
// A job reads its line one flit a cycle (beat 0, then beat 1 unless it is a
// single-flit AtomicData) and each flit joins a short output queue. A read is
// issued only while the queue has a slot kept for its data, because the buffer
// returns read data without a handshake. Jobs come from the POC and from the
// memory master's handed-off reads, and the turn between them is settled at
// the previous edge, so neither ready waits on a valid.
module dhn_dat_egress #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type job_t = dhn_pkg::dat_job_t,
    parameter type dat_flit_t = dhn_pkg::dat_flit_t,
    localparam int unsigned IdxW = dhn_pkg::BufIdxW,
    localparam int unsigned BeatW = dhn_pkg::FlitW
) (
    input logic clk_i,
    input logic rst_ni,

    // Jobs
    input  logic job_valid_i,
    input  job_t job_i,
    output logic job_ready_o,
    input  logic mem_job_valid_i,
    input  job_t mem_job_i,
    output logic mem_job_ready_o,

    // Data buffer read port
    output logic             buf_rd_valid_o,
    input  logic             buf_rd_ready_i,
    output logic [ IdxW-1:0] buf_rd_idx_o,
    output logic             buf_rd_beat_o,
    input  logic             buf_rd_data_valid_i,
    input  logic [BeatW-1:0] buf_rd_data_i,

    // Line release
    output logic            free_valid_o,
    output logic [IdxW-1:0] free_idx_o,

    // DAT out
    output logic      dat_valid_o,
    output dat_flit_t dat_flit_o,
    input  logic      dat_ready_i
);

  localparam int unsigned JobDepth = 3;
  localparam int unsigned JobCountW = $clog2(JobDepth + 1);
  localparam int unsigned FlitDepth = 3;
  localparam int unsigned FlitCountW = $clog2(FlitDepth + 1);

  // Job turn. Only the source that holds the turn sees a ready. The turn
  // moves to a source that is left waiting, and to each in turn when both
  // are, so a new job of the other source waits at most one cycle. The two
  // readies are flops of their own, set from the turn and the queue room of
  // the next cycle.
  logic turn_mem_q;
  logic turn_mem_d;
  logic job_ready_q;
  logic mem_ready_q;
  logic poc_waiting;
  logic mem_waiting;
  logic job_push;
  logic head_done;
  logic job_room_d;
  logic [JobCountW-1:0] job_count_q;
  logic [JobCountW-1:0] job_count_d;

  assign job_ready_o = job_ready_q;
  assign mem_job_ready_o = mem_ready_q;
  assign job_push = (job_valid_i && job_ready_q) || (mem_job_valid_i && mem_ready_q);
  assign poc_waiting = job_valid_i && !job_ready_q;
  assign mem_waiting = mem_job_valid_i && !mem_ready_q;

  always_comb begin
    turn_mem_d = turn_mem_q;
    if (poc_waiting && mem_waiting) begin
      turn_mem_d = !turn_mem_q;
    end else if (poc_waiting || mem_waiting) begin
      turn_mem_d = mem_waiting;
    end
  end

  // The pop comes late, from the buffer's read ready, so what depends on it
  // is worked out without it and the pop is applied last. A pop always
  // leaves room, because a full queue takes no job.
  logic [JobCountW-1:0] count_without_pop;
  logic head_valid_d;

  assign count_without_pop = job_count_q + JobCountW'(job_push);
  assign job_count_d = head_done ? count_without_pop - 1'b1 : count_without_pop;
  assign job_room_d = head_done || 32'(count_without_pop) < JobDepth;
  assign head_valid_d = head_done ? 32'(count_without_pop) > 1 : count_without_pop != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_mem_q  <= 1'b0;
      job_ready_q <= 1'b0;
      mem_ready_q <= 1'b0;
    end else begin
      turn_mem_q  <= turn_mem_d;
      job_ready_q <= job_room_d && !turn_mem_d;
      mem_ready_q <= job_room_d && turn_mem_d;
    end
  end

  // Job queue. The POC's job arrives late in the cycle, so the slot under the
  // write pointer loads the port of whichever source holds the ready, valid
  // or not, and nothing else lies between job_i and the flops. That slot is
  // always free while a ready is up. The head is picked after the flops.
  job_t job_slot_q[JobDepth];
  logic [JobDepth-1:0] write_slot_q;
  logic [JobDepth-1:0] read_slot_q;
  logic [JobDepth-1:0] next_read_slot;
  logic head_valid;
  job_t head;

  // The slots load under enables registered beside the readies, so the
  // ready outputs do not carry the fan-out of the slots
  logic [JobDepth-1:0] write_slot_d;
  logic [JobDepth-1:0] load_poc_q;
  logic [JobDepth-1:0] load_mem_q;

  for (genvar slot = 0; slot < JobDepth; slot++) begin : g_job_slot
    always_ff @(posedge clk_i) begin
      if (load_poc_q[slot]) begin
        job_slot_q[slot] <= job_i;
      end else if (load_mem_q[slot]) begin
        job_slot_q[slot] <= mem_job_i;
      end
    end
  end

  assign write_slot_d = job_push ? {write_slot_q[JobDepth-2:0], write_slot_q[JobDepth-1]}
      : write_slot_q;
  assign next_read_slot = {read_slot_q[JobDepth-2:0], read_slot_q[JobDepth-1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= JobDepth'(1);
      read_slot_q  <= JobDepth'(1);
      load_poc_q   <= '0;
      load_mem_q   <= '0;
      job_count_q  <= '0;
      head_valid   <= 1'b0;
    end else begin
      write_slot_q <= write_slot_d;
      load_poc_q   <= (job_room_d && !turn_mem_d) ? write_slot_d : '0;
      load_mem_q   <= (job_room_d && turn_mem_d) ? write_slot_d : '0;
      if (head_done) begin
        read_slot_q <= next_read_slot;
      end
      job_count_q <= job_count_d;
      head_valid  <= head_valid_d;
    end
  end

  always_comb begin
    head = '0;
    for (int unsigned slot = 0; slot < JobDepth; slot++) begin
      head |= read_slot_q[slot] ? job_slot_q[slot] : '0;
    end
  end

  // Buffer reads. The pop is the read ready gated by state that is known
  // early in the cycle.
  logic beat_q;
  logic last_read;
  logic read_armed;
  logic pop_armed;
  logic read_fire;
  logic inflight_q;
  logic [FlitCountW-1:0] flit_count;

  assign read_armed = head_valid && (32'(flit_count) + 32'(inflight_q) < FlitDepth);
  assign last_read = beat_q || head.single_flit;
  assign pop_armed = read_armed && last_read;
  assign read_fire = read_armed && buf_rd_ready_i;
  assign head_done = pop_armed && buf_rd_ready_i;
  assign buf_rd_valid_o = read_armed;
  assign buf_rd_beat_o = beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= read_fire;
      if (read_fire) begin
        beat_q <= !last_read;
      end
    end
  end

  // The head's line leaves on buf_rd_idx_o, so it has a register of its own
  // that follows the head slot and loads from the port whenever the port
  // writes that slot. Each source of the line has its own select, so job_i
  // passes one AND-OR on its way in.
  logic port_ready;
  logic port_to_head_after_pop;
  logic port_to_head_without_pop;
  logic port_to_head;
  logic take_poc;
  logic take_mem;
  logic take_slot;
  logic keep_line;
  logic [IdxW-1:0] next_slot_line;
  logic [IdxW-1:0] head_line_q;

  assign port_ready = job_ready_q || mem_ready_q;
  assign port_to_head_after_pop = port_ready && next_read_slot == write_slot_q;
  assign port_to_head_without_pop = port_ready && read_slot_q == write_slot_q;
  assign port_to_head = head_done ? port_to_head_after_pop : port_to_head_without_pop;
  assign take_poc = port_to_head && job_ready_q;
  assign take_mem = port_to_head && mem_ready_q;
  assign take_slot = head_done && !port_to_head_after_pop;
  assign keep_line = !head_done && !port_to_head_without_pop;

  always_comb begin
    next_slot_line = '0;
    for (int unsigned slot = 0; slot < JobDepth; slot++) begin
      next_slot_line |= next_read_slot[slot] ? job_slot_q[slot].buf_line : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    head_line_q <= ({IdxW{take_poc}} & job_i.buf_line) | ({IdxW{take_mem}} & mem_job_i.buf_line)
        | ({IdxW{take_slot}} & next_slot_line) | ({IdxW{keep_line}} & head_line_q);
  end

  assign buf_rd_idx_o = head_line_q;

  // Flit header, carried to the cycle the data returns. It loads every cycle,
  // and only the cycle after a read is used, which keeps the read ready off
  // its enable.
  dat_flit_t header_q;

  always_ff @(posedge clk_i) begin
    header_q <= '0;
    header_q.node <= head.tgt;
    header_q.op <= head.op;
    header_q.txn <= head.txn;
    header_q.home_txn <= head.home_txn;
    header_q.beat <= beat_q;
    header_q.state <= head.state;
    header_q.err <= head.err;
  end

  // Line release once its last flit has been read
  logic free_valid_q;
  logic [IdxW-1:0] free_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_idx_q   <= '0;
    end else begin
      free_valid_q <= head_done && head.free_after;
      if (head_done) begin
        free_idx_q <= head.buf_line;
      end
    end
  end

  assign free_valid_o = free_valid_q;
  assign free_idx_o   = free_idx_q;

  // Output queue, behind a register that drives DAT out. A flit goes straight
  // to the register when the queue is empty and the register is free.
  dat_flit_t flit;
  logic flit_push_ready;
  logic flit_queued;
  logic flit_push_valid;
  logic flit_load;
  logic flit_taken;
  logic dat_valid_q;
  dat_flit_t dat_flit_q;
  dat_flit_t flit_head;
  logic [FlitCountW-1:0] queue_count;

  always_comb begin
    flit = header_q;
    flit.data = buf_rd_data_i;
  end

  assign flit_load = !dat_valid_q || dat_ready_i;
  assign flit_taken = flit_load && (flit_queued || buf_rd_data_valid_i);
  assign flit_push_valid = buf_rd_data_valid_i && (flit_queued || !flit_load);

  dhn_fifo #(
      .T    (dat_flit_t),
      .Depth(FlitDepth)
  ) u_flits (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(flit_push_valid),
      .push_ready_o(flit_push_ready),
      .push_data_i (flit),
      .pop_valid_o (flit_queued),
      .pop_ready_i (flit_load),
      .pop_data_o  (flit_head),
      .count_o     (queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_valid_q <= 1'b0;
    end else if (flit_load) begin
      dat_valid_q <= flit_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flit_taken) begin
      dat_flit_q <= flit_queued ? flit_head : flit;
    end
  end

  assign flit_count  = queue_count;
  assign dat_valid_o = dat_valid_q;
  assign dat_flit_o  = dat_flit_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_job_stable: assert property (job_valid_i && !job_ready_o
    |=> job_valid_i && $stable(job_i));
  a_job_line_range: assert property (job_valid_i |-> 32'(job_i.buf_line) < CFG.BufLines);
  a_mem_job_stable: assert property (mem_job_valid_i && !mem_job_ready_o
    |=> mem_job_valid_i && $stable(mem_job_i));
  a_jobs_distinct: assert property (job_valid_i && mem_job_valid_i
    |-> job_i.buf_line != mem_job_i.buf_line);
  a_rd_stable: assert property (buf_rd_valid_o && !buf_rd_ready_i
    |=> buf_rd_valid_o && $stable(buf_rd_idx_o) && $stable(buf_rd_beat_o));
  a_rd_return: assert property (buf_rd_data_valid_i == inflight_q);
  a_no_overflow: assert property (flit_push_valid |-> flit_push_ready);
  a_one_job_port: assert property (!(job_ready_o && mem_job_ready_o));
  a_job_room: assert property (job_push |-> 32'(job_count_q) < JobDepth);
  a_slot_pointers: assert property ($onehot(write_slot_q) && $onehot(read_slot_q));
  a_slot_loads: assert property (load_poc_q == (job_ready_q ? write_slot_q : '0)
    && load_mem_q == (mem_ready_q ? write_slot_q : '0));
  a_head_line: assert property (head_valid |-> head_line_q == head.buf_line);
  a_single_beat0: assert property (read_fire && head.single_flit |-> !beat_q);
  a_dat_stable: assert property (dat_valid_o && !dat_ready_i
    |=> dat_valid_o && $stable(dat_flit_o));
  // verilog_format: on
`endif

endmodule
