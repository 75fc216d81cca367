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

  localparam int unsigned JobDepth = 2;
  localparam int unsigned FlitDepth = 3;
  localparam int unsigned FlitCountW = $clog2(FlitDepth + 1);

  // Job queue, behind the register of the job being read
  job_t head;
  job_t head_q;
  logic head_valid;
  logic head_done;
  logic head_load;
  logic head_taken;
  logic job_queued;
  logic job_push_valid;
  logic job_pop;
  job_t job_head;
  logic [$clog2(JobDepth+1)-1:0] job_fill;
  logic job_push_ready;

  // Job turn. Only the source that holds the turn sees a ready. The turn
  // moves to a source that is left waiting, and to each in turn when both
  // are, so a new job of the other source waits at most one cycle. The two
  // readies are flops of their own, set from the turn and the queue room of
  // the next cycle, so that neither waits on the fan-out of the job select.
  logic turn_mem_q;
  logic turn_mem_d;
  logic job_ready_q;
  logic mem_ready_q;
  logic poc_waiting;
  logic mem_waiting;
  logic job_any;
  logic job_room_d;
  job_t job;

  assign job_ready_o = job_ready_q;
  assign mem_job_ready_o = mem_ready_q;
  assign job_any = (job_valid_i && job_ready_q) || (mem_job_valid_i && mem_ready_q);
  assign job = turn_mem_q ? mem_job_i : job_i;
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

  assign job_room_d = 32'(job_fill) + 32'(job_push_valid) - 32'(job_pop) < JobDepth;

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

  // A job goes straight to the head register when the queue is empty and the
  // register is free, so the queue adds no cycle
  assign head_load = !head_valid || head_done;
  assign head_taken = head_load && (job_queued || job_any);
  assign job_push_valid = job_any && (job_queued || !head_load);
  assign job_pop = head_load && job_queued;

  dhn_fifo #(
      .T    (job_t),
      .Depth(JobDepth)
  ) u_jobs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(job_push_valid),
      .push_ready_o(job_push_ready),
      .push_data_i (job),
      .pop_valid_o (job_queued),
      .pop_ready_i (job_pop),
      .pop_data_o  (job_head),
      .count_o     (job_fill)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid <= 1'b0;
    end else if (head_load) begin
      head_valid <= head_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_taken) begin
      head_q <= job_queued ? job_head : job;
    end
  end

  assign head = head_q;

  // Buffer reads
  logic beat_q;
  logic read_fire;
  logic last_read;
  logic inflight_q;
  logic [FlitCountW-1:0] flit_count;
  dat_flit_t header_q;

  assign buf_rd_valid_o = head_valid && (32'(flit_count) + 32'(inflight_q) < FlitDepth);
  assign buf_rd_idx_o = head.buf_line;
  assign buf_rd_beat_o = beat_q;
  assign read_fire = buf_rd_valid_o && buf_rd_ready_i;
  assign last_read = beat_q || head.single_flit;
  assign head_done = read_fire && last_read;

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

  // Flit header, carried to the cycle the data returns
  always_ff @(posedge clk_i) begin
    if (read_fire) begin
      header_q <= '0;
      header_q.node <= head.tgt;
      header_q.op <= head.op;
      header_q.txn <= head.txn;
      header_q.home_txn <= head.home_txn;
      header_q.beat <= beat_q;
      header_q.state <= head.state;
      header_q.err <= head.err;
    end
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
  a_job_room: assert property (job_push_valid |-> job_push_ready);
  a_single_beat0: assert property (read_fire && head.single_flit |-> !beat_q);
  a_dat_stable: assert property (dat_valid_o && !dat_ready_i
    |=> dat_valid_o && $stable(dat_flit_o));
  // verilog_format: on
`endif

endmodule
