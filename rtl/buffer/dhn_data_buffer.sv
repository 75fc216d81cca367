// Shared data buffer: BufLines lines of two 256-bit flits with byte enables.
//
// Each flit bank is a 1R1W array that arbitrates its write and read ports
// round-robin, and a port that loses holds its request. Lines are offered
// from flops of a free vector: the agent port gets the lowest free line, the
// line picked ahead for F5 the second lowest, the back-invalidation tracker
// the highest, and each I/O port keeps one line staged for itself. Takes and
// releases only reach flops in their cycle, and the offers are searched from
// those flops in the next, so no request from another unit waits on a search.
module dhn_data_buffer #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter int unsigned NumWritePorts = 2,
    parameter int unsigned NumReadPorts = 2,
    parameter int unsigned NumFreePorts = 3,
    localparam int unsigned IdxW = dhn_pkg::BufIdxW,
    localparam int unsigned BeatW = dhn_pkg::FlitW,
    localparam int unsigned MaskW = dhn_pkg::FlitBytes,
    localparam int unsigned CountW = $clog2(CFG.BufLines + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Reservation
    input  logic                        agent_rsv_req_i,
    output logic                        agent_rsv_gnt_o,
    output logic [  IdxW-1:0]           agent_rsv_idx_o,
    output logic                        ahead_valid_o,
    output logic [  IdxW-1:0]           ahead_idx_o,
    input  logic                        ahead_take_i,
    input  logic                        bi_rsv_req_i,
    output logic                        bi_rsv_gnt_o,
    output logic [  IdxW-1:0]           bi_rsv_idx_o,
    input  logic [       1:0]           io_rsv_req_i,
    output logic [       1:0]           io_rsv_gnt_o,
    output logic [       1:0][IdxW-1:0] io_rsv_idx_o,
    output logic [CountW-1:0]           unreserved_o,

    // Release
    input logic [NumFreePorts-1:0] free_valid_i,
    input logic [NumFreePorts-1:0][IdxW-1:0] free_idx_i,

    // Flit writes
    input logic [NumWritePorts-1:0] wr_valid_i,
    output logic [NumWritePorts-1:0] wr_ready_o,
    input logic [NumWritePorts-1:0][IdxW-1:0] wr_idx_i,
    input logic [NumWritePorts-1:0] wr_beat_i,
    input logic [NumWritePorts-1:0][MaskW-1:0] wr_mask_i,
    input logic [NumWritePorts-1:0][BeatW-1:0] wr_data_i,

    // Flit reads, data in the cycle after the grant
    input logic [NumReadPorts-1:0] rd_valid_i,
    output logic [NumReadPorts-1:0] rd_ready_o,
    input logic [NumReadPorts-1:0][IdxW-1:0] rd_idx_i,
    input logic [NumReadPorts-1:0] rd_beat_i,
    output logic [NumReadPorts-1:0] rd_data_valid_o,
    output logic [NumReadPorts-1:0][BeatW-1:0] rd_data_o
);

  localparam int unsigned Lines = CFG.BufLines;
  localparam int unsigned NumBeats = 2;
  localparam int unsigned NumIo = 2;
  localparam int unsigned ArrayIdxW = (Lines > 1) ? $clog2(Lines) : 1;
  localparam int unsigned WritePortW = (NumWritePorts > 1) ? $clog2(NumWritePorts) : 1;
  localparam int unsigned ReadPortW = (NumReadPorts > 1) ? $clog2(NumReadPorts) : 1;
  // Count flags. The free vector holds up to two settling lines and the
  // unreserved count four, and the offers look two lines past them.
  localparam int unsigned FreeFlags = 5;
  localparam int unsigned RoomFlags = 6;
  localparam int unsigned ReleaseW = $clog2(NumFreePorts + 1);

  // Bit i is the OR of the bits below i
  function automatic logic [Lines-1:0] prefix_below(logic [Lines-1:0] bits);
    logic [Lines-1:0] span;
    span = bits;
    for (int unsigned distance = 1; distance < Lines; distance *= 2) begin
      span = span | (span << distance);
    end
    return span << 1;
  endfunction

  // Bit i is set when at least two bits below i are set
  function automatic logic [Lines-1:0] two_below(logic [Lines-1:0] bits);
    logic [Lines-1:0] one;
    logic [Lines-1:0] two;
    one = bits;
    two = '0;
    for (int unsigned distance = 1; distance < Lines; distance *= 2) begin
      two = two | (two << distance) | (one & (one << distance));
      one = one | (one << distance);
    end
    return two << 1;
  endfunction

  // Bit i is the OR of the bits above i
  function automatic logic [Lines-1:0] prefix_above(logic [Lines-1:0] bits);
    logic [Lines-1:0] span;
    span = bits;
    for (int unsigned distance = 1; distance < Lines; distance *= 2) begin
      span = span | (span >> distance);
    end
    return span >> 1;
  endfunction

  function automatic logic [IdxW-1:0] encode(logic [Lines-1:0] onehot);
    logic [IdxW-1:0] index;
    index = '0;
    for (int unsigned line = 0; line < Lines; line++) begin
      if (onehot[line]) index = index | IdxW'(line);
    end
    return index;
  endfunction

  function automatic logic [Lines-1:0] decode(logic [ArrayIdxW-1:0] index);
    logic [Lines-1:0] onehot;
    onehot = '0;
    onehot[index] = 1'b1;
    return onehot;
  endfunction

  // Free vector and staged lines

  logic [Lines-1:0] free_q;
  logic [Lines-1:0] free_d;
  logic [CountW-1:0] vector_count_q;
  logic [CountW-1:0] vector_count_d;
  logic [CountW-1:0] unreserved_q;
  logic [CountW-1:0] unreserved_d;
  logic agent_request_q;
  logic agent_no_request_q;
  logic [2:0] free_at_least_kept_q;
  logic [2:0] free_at_least_asked_q;
  logic [1:0] room_kept_q;
  logic [1:0] room_asked_q;
  logic [CountW-1:0] unreserved_kept_q;
  logic [CountW-1:0] unreserved_asked_q;
  logic [NumIo-1:0] stage_valid_q;
  logic [NumIo-1:0][IdxW-1:0] stage_idx_q;
  logic refill_turn_q;
  logic ahead_valid_q;
  logic [IdxW-1:0] ahead_idx_q;

  // Takes of the last cycle. A requester's take only reaches these flops, and
  // its line leaves the free vector and the counts at the next edge, so no
  // count or flag waits on a request from another unit. Until then the line
  // is masked out of the free vector, and the flags and the unreserved count
  // of the cycle leave it out.
  logic agent_settle_q;
  logic [Lines-1:0] agent_settle_line_q;
  logic ahead_settle_q;
  logic [Lines-1:0] ahead_settle_line_q;
  logic [NumIo-1:0] io_settle_q;

  logic [Lines-1:0] settling;
  logic [Lines-1:0] free_now;
  logic [NumIo-1:0] stage_now;
  logic [1:0] vector_settle;
  logic [2:0] unreserved_settle;
  logic [2:0] free_at_least;
  logic [1:0] room;
  logic agent_take;
  logic [NumIo-1:0] io_settle_d;

  assign settling = (agent_settle_q ? agent_settle_line_q : '0)
      | (ahead_settle_q ? ahead_settle_line_q : '0);
  assign free_now = free_q & ~settling;
  assign stage_now = stage_valid_q & ~io_settle_q;
  assign vector_settle = 2'(agent_settle_q) + 2'(ahead_settle_q);
  assign unreserved_settle = 3'(vector_settle) + 3'(io_settle_q[0]) + 3'(io_settle_q[1]);
  assign free_at_least = agent_settle_q ? free_at_least_asked_q : free_at_least_kept_q;
  assign room = agent_settle_q ? room_asked_q : room_kept_q;

  // Lines on offer
  logic [Lines-1:0] lowest_onehot;
  logic [Lines-1:0] second_onehot;
  logic [Lines-1:0] highest_onehot;
  logic [ IdxW-1:0] lowest_idx;
  logic [ IdxW-1:0] second_idx;
  logic [ IdxW-1:0] highest_idx;

  assign lowest_onehot = free_now & ~prefix_below(free_now);
  assign second_onehot = free_now & prefix_below(free_now) & ~two_below(free_now);
  assign highest_onehot = free_now & ~prefix_above(free_now);
  assign lowest_idx = encode(lowest_onehot);
  assign second_idx = encode(second_onehot);
  assign highest_idx = encode(highest_onehot);

  // Offers. The agent port is offered the lowest free line whether or not it
  // asks, and one line is always left beside it for the BI tracker, which
  // takes the highest. The line picked ahead is refilled with the second
  // lowest, and only while the floor has room for the agent's line as well.
  logic bi_gnt;
  logic agent_offer;
  logic ahead_ok;
  logic ahead_load;

  assign bi_gnt = bi_rsv_req_i && free_at_least[0];
  assign agent_offer = room[0] && free_at_least[1];
  assign ahead_ok = room[1] && free_at_least[2];
  assign ahead_load = ahead_ok && (!ahead_valid_q || ahead_take_i);

  // Stage refill, one port a cycle, from a line that no offer can take
  logic refill_port;
  logic refill_want;
  logic refill_from_high;
  logic refill_from_low;
  logic refill;
  logic [IdxW-1:0] refill_idx;

  always_comb begin
    refill_port = refill_turn_q;
    if (stage_now[refill_turn_q]) begin
      refill_port = !refill_turn_q;
    end
  end

  assign refill_want = !(&stage_now);
  assign refill_from_high = !bi_gnt && free_at_least[32'(agent_offer)+32'(ahead_ok)];
  assign refill_from_low = bi_gnt && !agent_offer && free_at_least[1];
  assign refill = refill_want && (refill_from_high || refill_from_low);
  assign refill_idx = refill_from_high ? highest_idx : lowest_idx;

  // Next free vector and counts. Releases come late from the POC and the I/O
  // ports, so the counts and flags are found for every number of releases
  // from the takes of the cycle, and the number released only picks one.
  logic [Lines-1:0] taken;
  logic [Lines-1:0] released;
  logic [CountW-1:0] taken_count;
  logic [CountW-1:0] granted_count;
  logic [ReleaseW-1:0] released_count;
  logic [NumFreePorts:0][CountW-1:0] vector_counts;
  logic [NumFreePorts:0][CountW-1:0] unreserved_counts;
  logic [NumFreePorts:0][FreeFlags-1:0] free_flags;
  logic [NumFreePorts:0][RoomFlags-1:0] room_flags;

  always_comb begin
    taken = settling;
    if (bi_gnt) taken = taken | highest_onehot;
    if (refill) taken = taken | (refill_from_high ? highest_onehot : lowest_onehot);

    released = '0;
    released_count = '0;
    for (int unsigned port = 0; port < NumFreePorts; port++) begin
      if (free_valid_i[port]) begin
        released = released | decode(ArrayIdxW'(free_idx_i[port]));
        released_count = released_count + 1'b1;
      end
    end

    taken_count = CountW'(vector_settle) + CountW'(bi_gnt) + CountW'(refill);
    granted_count = CountW'(unreserved_settle) + CountW'(bi_gnt);

    free_d = (free_q & ~taken) | released;

    for (int unsigned count = 0; count <= NumFreePorts; count++) begin
      vector_counts[count] = vector_count_q - taken_count + CountW'(count);
      unreserved_counts[count] = unreserved_q - granted_count + CountW'(count);
      for (int unsigned flag = 0; flag < FreeFlags; flag++) begin
        free_flags[count][flag] = 32'(vector_counts[count]) > flag;
      end
      for (int unsigned flag = 0; flag < RoomFlags; flag++) begin
        room_flags[count][flag] = 32'(unreserved_counts[count]) > CFG.AgentBufFloor + flag;
      end
    end
    vector_count_d = vector_counts[released_count];
    unreserved_d   = unreserved_counts[released_count];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      vector_count_q <= CountW'(Lines);
      unreserved_q <= CountW'(Lines);
    end else begin
      free_q <= free_d;
      vector_count_q <= vector_count_d;
      unreserved_q <= unreserved_d;
    end
  end

  // Takes, settled at the next edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_settle_q <= 1'b0;
      ahead_settle_q <= 1'b0;
      io_settle_q <= '0;
    end else begin
      agent_settle_q <= agent_take;
      ahead_settle_q <= ahead_load;
      io_settle_q <= io_settle_d;
    end
  end

  always_ff @(posedge clk_i) begin
    agent_settle_line_q <= lowest_onehot;
    ahead_settle_line_q <= second_onehot;
  end

  // Line picked ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_valid_q <= 1'b0;
      ahead_idx_q   <= '0;
    end else if (ahead_load) begin
      ahead_valid_q <= 1'b1;
      ahead_idx_q   <= second_idx;
    end else if (ahead_take_i) begin
      ahead_valid_q <= 1'b0;
    end
  end

  assign ahead_valid_o = ahead_valid_q;
  assign ahead_idx_o   = ahead_idx_q;

  // Staged I/O lines
  logic [NumIo-1:0] stage_valid_d;

  always_comb begin
    for (int unsigned port = 0; port < NumIo; port++) begin
      if (refill && refill_port == 1'(port)) begin
        stage_valid_d[port] = 1'b1;
      end else if (io_settle_q[port]) begin
        stage_valid_d[port] = 1'b0;
      end else begin
        stage_valid_d[port] = stage_valid_q[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      refill_turn_q <= 1'b0;
      for (int unsigned port = 0; port < NumIo; port++) begin
        stage_idx_q[port] <= '0;
      end
    end else begin
      stage_valid_q <= stage_valid_d;
      for (int unsigned port = 0; port < NumIo; port++) begin
        if (refill && refill_port == 1'(port)) begin
          stage_idx_q[port] <= refill_idx;
        end
      end
      if (refill) begin
        refill_turn_q <= !refill_port;
      end
    end
  end

  // Takes of the cycle
  assign agent_take  = agent_rsv_req_i && agent_offer;
  assign io_settle_d = io_rsv_req_i & stage_now;

  // Flags and unreserved count of the next cycle, with the lines that settle
  // then left out, found both without and with the agent's request. The
  // request comes late from the POC, so it only reaches flops of its own and
  // picks between the two in the next cycle. The take's flop picks the flags.
  // The count is picked by a one-hot pair of request flops that carry no
  // other load, so that it leaves early.
  logic [2:0] unreserved_settle_d;
  logic [FreeFlags-1:0] free_flags_d;
  logic [RoomFlags-1:0] room_flags_d;
  logic [NumFreePorts:0][CountW-1:0] kept_counts;
  logic [NumFreePorts:0][CountW-1:0] asked_counts;

  assign unreserved_settle_d = 3'(ahead_load) + 3'(io_settle_d[0]) + 3'(io_settle_d[1]);
  assign free_flags_d = free_flags[released_count];
  assign room_flags_d = room_flags[released_count];

  for (genvar count = 0; count <= NumFreePorts; count++) begin : g_next_counts
    assign kept_counts[count]  = unreserved_counts[count] - CountW'(unreserved_settle_d);
    assign asked_counts[count] = kept_counts[count] - CountW'(agent_offer);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_request_q <= 1'b0;
      agent_no_request_q <= 1'b1;
      for (int unsigned flag = 0; flag < 3; flag++) begin
        free_at_least_kept_q[flag]  <= Lines > flag;
        free_at_least_asked_q[flag] <= Lines > flag;
      end
      for (int unsigned flag = 0; flag < 2; flag++) begin
        room_kept_q[flag]  <= Lines > CFG.AgentBufFloor + flag;
        room_asked_q[flag] <= Lines > CFG.AgentBufFloor + flag;
      end
      unreserved_kept_q  <= CountW'(Lines);
      unreserved_asked_q <= CountW'(Lines);
    end else begin
      agent_request_q <= agent_rsv_req_i;
      agent_no_request_q <= !agent_rsv_req_i;
      free_at_least_kept_q <= 3'(free_flags_d >> ahead_load);
      free_at_least_asked_q <= 3'(free_flags_d >> (2'(ahead_load) + 2'(agent_offer)));
      room_kept_q <= 2'(room_flags_d >> unreserved_settle_d);
      room_asked_q <= 2'(room_flags_d >> (unreserved_settle_d + 3'(agent_offer)));
      unreserved_kept_q <= kept_counts[released_count];
      unreserved_asked_q <= asked_counts[released_count];
    end
  end

  assign agent_rsv_gnt_o = agent_offer;
  assign agent_rsv_idx_o = lowest_idx;
  assign bi_rsv_gnt_o = bi_gnt;
  assign bi_rsv_idx_o = highest_idx;
  assign io_rsv_gnt_o = stage_now;
  assign io_rsv_idx_o = stage_idx_q;
  assign unreserved_o = (agent_request_q ? unreserved_asked_q : '0)
      | (agent_no_request_q ? unreserved_kept_q : '0);

  // Flit banks

  logic [NumBeats-1:0][BeatW-1:0] bank_rdata;
  logic [NumBeats-1:0][NumWritePorts-1:0] wr_gnt;
  logic [NumBeats-1:0][NumReadPorts-1:0] rd_gnt;

  for (genvar bank = 0; bank < NumBeats; bank++) begin : g_bank
    logic [NumWritePorts-1:0] wr_req;
    logic [WritePortW-1:0] wr_winner;
    logic wr_any;
    logic [NumReadPorts-1:0] rd_req;
    logic [ReadPortW-1:0] rd_winner;
    logic rd_any;

    // Write arbitration
    for (genvar port = 0; port < NumWritePorts; port++) begin : g_wr_req
      assign wr_req[port] = wr_valid_i[port] && (wr_beat_i[port] == bank[0]);
    end

    dhn_rr_arb #(
        .N(NumWritePorts)
    ) u_wr_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (wr_req),
        .advance_i(wr_any),
        .gnt_o    (wr_gnt[bank]),
        .gnt_idx_o(wr_winner),
        .valid_o  (wr_any)
    );

    // Read arbitration
    for (genvar port = 0; port < NumReadPorts; port++) begin : g_rd_req
      assign rd_req[port] = rd_valid_i[port] && (rd_beat_i[port] == bank[0]);
    end

    dhn_rr_arb #(
        .N(NumReadPorts)
    ) u_rd_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (rd_req),
        .advance_i(rd_any),
        .gnt_o    (rd_gnt[bank]),
        .gnt_idx_o(rd_winner),
        .valid_o  (rd_any)
    );

    dhn_sram_1r1w #(
        .Width(BeatW),
        .Depth(Lines),
        .MaskW(MaskW)
    ) u_array (
        .clk_i  (clk_i),
        .re_i   (rd_any),
        .raddr_i(ArrayIdxW'(rd_idx_i[rd_winner])),
        .rdata_o(bank_rdata[bank]),
        .we_i   (wr_any),
        .waddr_i(ArrayIdxW'(wr_idx_i[wr_winner])),
        .wmask_i(wr_mask_i[wr_winner]),
        .wdata_i(wr_data_i[wr_winner])
    );
  end

  // Port handshakes
  assign wr_ready_o = wr_gnt[0] | wr_gnt[1];
  assign rd_ready_o = rd_gnt[0] | rd_gnt[1];

  // Read return
  logic [NumReadPorts-1:0] rd_data_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_valid_q <= '0;
    end else begin
      rd_data_valid_q <= rd_ready_o;
    end
  end

  // Each 32-bit slice of a port's data has its own copy of the beat select,
  // so that a copy drives only the muxes of its slice and is placed beside
  // them. The copies sit in dhn_keep_flop, because synthesis would merge
  // identical flops.
  localparam int unsigned SliceW = 32;
  localparam int unsigned NumSlices = BeatW / SliceW;

  for (genvar port = 0; port < NumReadPorts; port++) begin : g_rd_data
    logic [NumSlices-1:0] beat_q;

    dhn_keep_flop #(
        .Width(NumSlices)
    ) u_beat (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   ({NumSlices{rd_beat_i[port]}}),
        .q_o   (beat_q)
    );

    for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
      localparam int unsigned Low = slice * SliceW;
      assign rd_data_o[port][Low+:SliceW] = bank_rdata[beat_q[slice]][Low+:SliceW];
    end
  end

  assign rd_data_valid_o = rd_data_valid_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  logic [Lines-1:0] staged;
  logic [Lines-1:0] reserved;
  always_comb begin
    staged = '0;
    for (int unsigned port = 0; port < NumIo; port++) begin
      if (stage_now[port]) staged = staged | decode(ArrayIdxW'(stage_idx_q[port]));
    end
    reserved = ~free_now & ~staged;
  end

  // Counts and flags, the settling lines still counted
  a_vector_count: assert property (32'(vector_count_q) == $countones(free_q));
  a_unreserved_count: assert property (
    32'(unreserved_q) == $countones(free_q) + $countones(stage_valid_q));
  for (genvar flag = 0; flag < 3; flag++) begin : g_free_flags
    a_free_flag: assert property (free_at_least[flag] == ($countones(free_now) > flag));
  end
  for (genvar flag = 0; flag < 2; flag++) begin : g_room_flags
    a_room_flag: assert property (room[flag] == (32'(unreserved_o) > CFG.AgentBufFloor + flag));
  end
  a_settling_free: assert property ((settling & ~free_q) == '0);
  a_request_pair: assert property (agent_request_q != agent_no_request_q);
  a_unreserved_now: assert property (unreserved_o == unreserved_q - CountW'(unreserved_settle));
  a_settling_distinct: assert property (
    agent_settle_q && ahead_settle_q |-> (agent_settle_line_q & ahead_settle_line_q) == '0);
  a_agent_settle_onehot: assert property (agent_settle_q |-> $onehot(agent_settle_line_q));
  a_ahead_settle_onehot: assert property (ahead_settle_q |-> $onehot(ahead_settle_line_q));
  a_stage_not_free: assert property ((staged & free_q) == '0);
  a_stages_distinct: assert property (
    &stage_valid_q |-> stage_idx_q[0] != stage_idx_q[1]);

  // Offers never hand out a line twice
  a_bi_line_free: assert property (bi_rsv_gnt_o |-> free_now[ArrayIdxW'(bi_rsv_idx_o)]);
  a_agent_line_free: assert property (agent_rsv_gnt_o |-> free_now[ArrayIdxW'(agent_rsv_idx_o)]);
  a_agent_bi_distinct: assert property (
    agent_rsv_gnt_o && bi_rsv_gnt_o |-> agent_rsv_idx_o != bi_rsv_idx_o);
  a_agent_floor: assert property (
    agent_rsv_gnt_o |-> 32'(unreserved_o) > CFG.AgentBufFloor);
  a_ahead_floor: assert property (ahead_ok |-> 32'(unreserved_o) > CFG.AgentBufFloor + 1);
  a_ahead_line_free: assert property (ahead_ok |-> free_now[ArrayIdxW'(second_idx)]
    && agent_offer && second_idx != lowest_idx && !(bi_gnt && second_idx == highest_idx));
  a_refill_line_free: assert property (refill |-> free_now[ArrayIdxW'(refill_idx)]
    && !(agent_offer && refill_idx == lowest_idx) && !(ahead_ok && refill_idx == second_idx)
    && !(bi_gnt && refill_idx == highest_idx));
  a_ahead_take_valid: assert property (ahead_take_i |-> ahead_valid_q);
  a_ahead_not_free: assert property (ahead_valid_q |-> !free_now[ArrayIdxW'(ahead_idx_q)]
    && !(staged[ArrayIdxW'(ahead_idx_q)]));
  a_taken_count: assert property (32'(taken_count) == $countones(taken));

  // Release only reserved lines, each once
  for (genvar port = 0; port < NumFreePorts; port++) begin : g_free_checks
    a_free_reserved: assert property (
      free_valid_i[port] |-> reserved[ArrayIdxW'(free_idx_i[port])]);
    a_free_known: assert property (!$isunknown(free_valid_i[port]));
    for (genvar other = port + 1; other < NumFreePorts; other++) begin : g_pair
      a_free_distinct: assert property (
        free_valid_i[port] && free_valid_i[other] |-> free_idx_i[port] != free_idx_i[other]);
    end
  end

  // Data access only to reserved lines
  for (genvar port = 0; port < NumWritePorts; port++) begin : g_wr_checks
    a_wr_reserved: assert property (wr_valid_i[port] |-> reserved[ArrayIdxW'(wr_idx_i[port])]);
    a_wr_stable: assert property (wr_valid_i[port] && !wr_ready_o[port]
      |=> wr_valid_i[port] && $stable(wr_idx_i[port]) && $stable(wr_beat_i[port])
          && $stable(wr_mask_i[port]) && $stable(wr_data_i[port]));
  end
  for (genvar port = 0; port < NumReadPorts; port++) begin : g_rd_checks
    a_rd_reserved: assert property (rd_valid_i[port] |-> reserved[ArrayIdxW'(rd_idx_i[port])]);
    a_rd_stable: assert property (rd_valid_i[port] && !rd_ready_o[port]
      |=> rd_valid_i[port] && $stable(rd_idx_i[port]) && $stable(rd_beat_i[port]));
  end
  a_wr_ready_valid: assert property ((wr_ready_o & ~wr_valid_i) == '0);
  a_rd_ready_valid: assert property ((rd_ready_o & ~rd_valid_i) == '0);
  a_wr_bank_onehot: assert property ((wr_gnt[0] & wr_gnt[1]) == '0);
  a_rd_bank_onehot: assert property ((rd_gnt[0] & rd_gnt[1]) == '0);
  // verilog_format: on
`endif

endmodule
