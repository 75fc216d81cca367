// Event counters of the slice, 64 bits each.
//
// Events are registered as they arrive and turned into per-counter increments
// in the next cycle. The low half adds the increment and registers its carry,
// which the high half takes one cycle later, so no stage holds more than a
// 32-bit add. Freeze and clear act at the edge that ends the APB write, and a
// carry in flight still reaches the high half while frozen.
module dhn_pm_counters #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned NumClasses = dhn_pkg::NumReqClasses,
    localparam int unsigned AcceptPorts = dhn_pm_pkg::NumAcceptPorts,
    localparam int unsigned IdxW = dhn_pm_pkg::CounterIdxW,
    localparam int unsigned DataW = dhn_pkg::ApbDataW,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned GatedUnits = dhn_pm_pkg::NumGatedUnits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic freeze_i,
    input logic clear_i,

    // Events
    input logic                 [AcceptPorts-1:0] accept_valid_i,
    input dhn_pkg::req_class_e                    accept_class_i[AcceptPorts],
    input logic                 [ NumClasses-1:0] no_pipe_i,
    input dhn_pkg::pipe_event_t                   pipe_event_i,
    input logic                                   snoop_sent_i,
    input logic                                   retry_ack_i,
    input logic                                   credit_grant_i,
    input logic                                   bi_alloc_i,
    input logic                                   dat_out_i,
    input logic                                   mem_read_i,
    input logic                                   mem_write_i,
    input logic                 [    NumWays-1:0] ways_drained_i,
    input logic                 [    NumWays-1:0] ways_enabled_i,
    input logic                 [ GatedUnits-1:0] gated_i,

    // Read port
    input  logic [ IdxW-1:0] read_index_i,
    input  logic             read_high_i,
    output logic [DataW-1:0] read_data_o
);

  import dhn_pm_pkg::*;

  localparam int unsigned HalfW = 32;
  localparam int unsigned WideCodeW = wide_code_w(CFG);
  localparam int unsigned NarrowCodeW = narrow_code_w(CFG);
  localparam int unsigned BaselineW = CFG.NumWays * WideCodeW;
  localparam int unsigned MaxInc = AcceptPorts * BaselineW;
  localparam int unsigned IncW = $clog2(MaxInc + 1);
  localparam int unsigned AcceptW = $clog2(AcceptPorts + 1);
  localparam int unsigned WaysReadW = dhn_pkg::WayIdxW + 1;

  typedef struct packed {
    logic [AcceptPorts-1:0] accept_valid;
    logic [AcceptPorts-1:0][3:0] accept_class;
    logic [NumClasses-1:0] no_pipe;
    logic pipe_valid;
    logic [3:0] pipe_class;
    logic pipe_first;
    logic pipe_narrow;
    logic [WaysReadW-1:0] pipe_wide_ways;
    logic snoop_sent;
    logic retry_ack;
    logic credit_grant;
    logic bi_alloc;
    logic dat_out;
    logic mem_read;
    logic mem_write;
    logic [NumWays-1:0] ways_drained;
    logic [NumWays-1:0] ways_enabled;
    logic [GatedUnits-1:0] gated;
  } events_t;

  // Event capture
  events_t events_d;
  events_t events_q;

  // Victims feed the automatic way control only
  logic unused_victim;
  assign unused_victim = pipe_event_i.victim;

  always_comb begin
    events_d = '0;
    events_d.accept_valid = accept_valid_i;
    for (int unsigned p = 0; p < AcceptPorts; p++) begin
      events_d.accept_class[p] = accept_class_i[p];
    end
    events_d.no_pipe = no_pipe_i;
    events_d.pipe_valid = pipe_event_i.valid;
    events_d.pipe_class = pipe_event_i.req_class;
    events_d.pipe_first = pipe_event_i.first_pass;
    events_d.pipe_narrow = pipe_event_i.narrow_read;
    events_d.pipe_wide_ways = pipe_event_i.wide_ways_read;
    events_d.snoop_sent = snoop_sent_i;
    events_d.retry_ack = retry_ack_i;
    events_d.credit_grant = credit_grant_i;
    events_d.bi_alloc = bi_alloc_i;
    events_d.dat_out = dat_out_i;
    events_d.mem_read = mem_read_i;
    events_d.mem_write = mem_write_i;
    events_d.ways_drained = ways_drained_i;
    events_d.ways_enabled = ways_enabled_i;
    events_d.gated = gated_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else if (clear_i) begin
      events_q <= '0;
    end else begin
      events_q <= events_d;
    end
  end

  // Increments
  logic [IncW-1:0] inc_d[NumCounters];
  logic [IncW-1:0] inc_q[NumCounters];
  logic [AcceptW-1:0] accepts;
  logic pipe_no_wide;
  logic pipe_no_array;

  assign pipe_no_wide = events_q.pipe_valid && events_q.pipe_first
      && events_q.pipe_wide_ways == '0 && 32'(events_q.pipe_class) < NumClasses;
  assign pipe_no_array = pipe_no_wide && !events_q.pipe_narrow;

  always_comb begin
    for (int unsigned n = 0; n < NumCounters; n++) begin
      inc_d[n] = '0;
    end
    accepts = '0;

    // Requests by class, and lookups that skipped the arrays
    for (int unsigned c = 0; c < NumClasses; c++) begin
      for (int unsigned p = 0; p < AcceptPorts; p++) begin
        if (events_q.accept_valid[p] && 32'(events_q.accept_class[p]) == c) begin
          inc_d[CntReq+c] += 1'b1;
          accepts += 1'b1;
        end
      end
      inc_d[CntNoArray+c] = IncW'(events_q.no_pipe[c])
          + IncW'(pipe_no_array && 32'(events_q.pipe_class) == c);
      inc_d[CntNoWide+c] = IncW'(events_q.no_pipe[c])
          + IncW'(pipe_no_wide && 32'(events_q.pipe_class) == c);
    end

    // Bits read and the all-ways baseline
    if (events_q.pipe_valid && events_q.pipe_narrow) begin
      inc_d[CntNarrowBits] = IncW'(NarrowCodeW);
    end
    if (events_q.pipe_valid) begin
      inc_d[CntWideBits] = IncW'(events_q.pipe_wide_ways) * IncW'(WideCodeW);
    end
    inc_d[CntBaselineBits] = IncW'(accepts) * IncW'(BaselineW);

    // Traffic
    inc_d[CntSnoops] = IncW'(events_q.snoop_sent);
    inc_d[CntRetryAcks] = IncW'(events_q.retry_ack);
    inc_d[CntCreditGrants] = IncW'(events_q.credit_grant);
    inc_d[CntBiEntries] = IncW'(events_q.bi_alloc);
    inc_d[CntDatFlitsOut] = IncW'(events_q.dat_out);
    inc_d[CntMemReads] = IncW'(events_q.mem_read);
    inc_d[CntMemWrites] = IncW'(events_q.mem_write);

    // Way power and clock gates
    inc_d[CntWayDrains] = IncW'($countones(events_q.ways_drained));
    inc_d[CntWayEnables] = IncW'($countones(events_q.ways_enabled));
    for (int unsigned g = 0; g < GatedUnits; g++) begin
      inc_d[CntGated+g] = IncW'(events_q.gated[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned n = 0; n < NumCounters; n++) begin
        inc_q[n] <= '0;
      end
    end else begin
      for (int unsigned n = 0; n < NumCounters; n++) begin
        inc_q[n] <= clear_i ? '0 : inc_d[n];
      end
    end
  end

  // Counters
  logic [HalfW-1:0] low_q[NumCounters];
  logic [HalfW-1:0] high_q[NumCounters];
  logic [NumCounters-1:0] carry_q;

  for (genvar n = 0; n < NumCounters; n++) begin : g_counter
    logic [IncW-1:0] step;
    logic [ HalfW:0] low_sum;

    // CYCLES bypasses the event stages so that it counts from the clear
    assign step = (n == CntCycles) ? IncW'(1) : inc_q[n];
    assign low_sum = {1'b0, low_q[n]} + (HalfW + 1)'(step);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q[n]   <= '0;
        high_q[n]  <= '0;
        carry_q[n] <= 1'b0;
      end else if (clear_i) begin
        low_q[n]   <= '0;
        high_q[n]  <= '0;
        carry_q[n] <= 1'b0;
      end else begin
        high_q[n] <= high_q[n] + HalfW'(carry_q[n]);
        if (freeze_i) begin
          carry_q[n] <= 1'b0;
        end else begin
          low_q[n]   <= low_sum[HalfW-1:0];
          carry_q[n] <= low_sum[HalfW];
        end
      end
    end
  end

  // Read port
  always_comb begin
    read_data_o = '0;
    for (int unsigned n = 0; n < NumCounters; n++) begin
      if (32'(read_index_i) == n) begin
        read_data_o = read_high_i ? high_q[n] : low_q[n];
      end
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  for (genvar p = 0; p < AcceptPorts; p++) begin : g_accept_checks
    a_accept_class: assert property (accept_valid_i[p] |-> 32'(accept_class_i[p]) < NumClasses);
  end
  a_pipe_class: assert property (pipe_event_i.valid |-> 32'(pipe_event_i.req_class) < NumClasses);
  a_pipe_ways: assert property (pipe_event_i.valid
      |-> 32'(pipe_event_i.wide_ways_read) <= CFG.NumWays);
  logic [HalfW-1:0] cycles_low;
  logic [HalfW-1:0] cycles_high;
  assign cycles_low  = low_q[CntCycles];
  assign cycles_high = high_q[CntCycles];
  a_frozen: assert property (freeze_i && !clear_i |=> cycles_low == $past(cycles_low));
  a_cleared: assert property (clear_i |=> cycles_low == '0 && cycles_high == '0);
  // verilog_format: on
`endif

endmodule
