// I/O side of the POC: admission of the two ports' line requests and their
// completions.
//
// One request a cycle enters the allocation stage, chosen round-robin among
// the ingress and the two ports. A port's first entry in use is its reserved
// one, and every further entry is taken from the agents' pool, only while at
// least two of its entries are free. Reads report to their
// port when they retire, writes when their memory write has its B response,
// and a write entry retires only after its port releases it in AW order.
module dhn_poc_io #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type req_flit_t = dhn_pkg::req_flit_t,
    parameter type io_req_t = dhn_pkg::io_line_req_t,
    parameter type io_done_t = dhn_pkg::io_line_done_t,
    parameter type mem_done_t = dhn_pkg::mem_done_t,
    localparam int unsigned N = CFG.PocEntries,
    localparam int unsigned IdxW = dhn_pkg::clog2_min1(CFG.PocEntries),
    localparam int unsigned Ports = dhn_pkg::NumIoPorts,
    localparam int unsigned Slots = dhn_pkg::MaxIoSlots,
    localparam int unsigned SlotW = dhn_pkg::IoSlotW,
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned LineBytes = dhn_pkg::LineBytes
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests for the allocation stage
    input  logic                  alloc_open_i,
    input  logic                  agent_valid_i,
    input  req_flit_t             agent_flit_i,
    output logic                  agent_ready_o,
    input  logic      [Ports-1:0] io_req_valid_i,
    input  io_req_t   [Ports-1:0] io_req_i,
    output logic      [Ports-1:0] io_req_ready_o,

    // The request that is allocated
    output logic                                     alloc_fire_o,
    output logic                                     alloc_io_o,
    output logic             [            LineW-1:0] alloc_line_o,
    output dhn_pkg::req_op_e                         alloc_op_o,
    output logic             [dhn_pkg::AgentIdW-1:0] alloc_src_o,
    output logic             [    dhn_pkg::TxnW-1:0] alloc_txn_o,
    output logic             [ dhn_pkg::BufIdxW-1:0] alloc_buf_line_o,
    output logic             [            LineW-1:0] region_line_o,

    // Entry fields
    input dhn_pkg::req_op_e   [N-1:0]                        entry_op_i,
    input logic               [N-1:0][dhn_pkg::AgentIdW-1:0] entry_src_i,
    input logic               [N-1:0][    dhn_pkg::TxnW-1:0] entry_txn_i,
    input dhn_pkg::resp_err_e [N-1:0]                        entry_err_i,
    input logic               [N-1:0]                        entry_strobed_i,
    input logic               [N-1:0]                        entry_hold_i,

    // Retirement and memory completions
    input  logic                  retire_fire_i,
    input  logic      [ IdxW-1:0] retire_idx_i,
    input  logic                  mem_done_valid_i,
    input  mem_done_t             mem_done_i,
    output logic      [Ports-1:0] read_done_valid_o,
    output io_done_t  [Ports-1:0] read_done_o,
    output logic      [Ports-1:0] write_done_valid_o,
    output io_done_t  [Ports-1:0] write_done_o,

    // In-order release of writes
    input  logic [Ports-1:0]            release_valid_i,
    input  logic [Ports-1:0][SlotW-1:0] release_slot_i,
    output logic [    N-1:0]            release_o,

    // Byte strobes of the ports' writes, for the memory job that is loaded
    // (by its one-hot) and for snoop data
    input  logic [    Ports-1:0][Slots-1:0][LineBytes-1:0] strb_i,
    input  logic [        N-1:0]                           mem_onehot_i,
    output logic [LineBytes-1:0]                           mem_strb_o,
    input  logic [     IdxW-1:0]                           keep_idx_i,
    output logic [LineBytes-1:0]                           keep_mask_o
);

  import dhn_pkg::*;

  localparam int unsigned Sources = 1 + Ports;
  localparam int unsigned CountW = $clog2(CFG.PocEntries + 1);
  localparam int unsigned AgentEntries = CFG.PocEntries - CFG.IoReservedEntries;

  function automatic logic is_io(req_op_e op);
    return op inside {ReqIoRead, ReqIoWriteFull, ReqIoWritePart};
  endfunction

  function automatic logic is_io_write(req_op_e op);
    return op inside {ReqIoWriteFull, ReqIoWritePart};
  endfunction

  // Reserved entry in use, and entries taken from the shared pool, per port
  logic [Ports-1:0] reserved_busy_q;
  logic [Ports-1:0][CountW-1:0] shared_q;

  // Entries of the shared pool in use, by agents or borrowed by a port
  logic [CountW-1:0] pool_used_q;
  logic [CountW-1:0] pool_used_d;
  logic pool_room_q;
  logic io_room_q;
  logic io_take;
  logic io_return;

  // Source choice. The allocation stage feeds the CAM and the region lookup,
  // which leave no room for an arbiter in front, so the source of each cycle
  // is chosen a cycle ahead into a register. A port is chosen only while its
  // request waits unaccepted, because it then stays valid, and the agents
  // keep the stage whenever no port is chosen.
  logic [Sources-1:0] waiting;
  logic [Sources-1:0] source_gnt;
  logic source_any;
  logic [Ports-1:0] chosen_q;
  logic [Ports-1:0] chosen_n_q;
  logic [Ports-1:0] io_pick;
  logic port_room;

  assign waiting[0] = agent_valid_i && !agent_ready_o;
  for (genvar port = 0; port < Ports; port++) begin : g_waiting
    assign waiting[1+port] = io_req_valid_i[port] && !io_req_ready_o[port]
        && (!reserved_busy_q[port] || io_room_q);
  end

  dhn_rr_arb #(
      .N(Sources)
  ) u_source_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (waiting),
      .advance_i(source_any),
      .gnt_o    (source_gnt),
      .gnt_idx_o(),
      .valid_o  (source_any)
  );

  // The region lookup gets its own copy of the choice, so its line does not
  // wait behind the buffer tree of the CAM and entry loads. The copy is kept
  // inverted because synthesis merges flops with equal inputs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q   <= '0;
      chosen_n_q <= '1;
    end else begin
      chosen_q   <= source_gnt[Sources-1:1];
      chosen_n_q <= ~source_gnt[Sources-1:1];
    end
  end

  // A chosen port without an entry for it lets the cycle pass
  assign port_room = (chosen_q & reserved_busy_q) == '0 || io_room_q;
  assign io_pick = (alloc_open_i && port_room) ? chosen_q : '0;
  assign io_req_ready_o = io_pick;
  assign agent_ready_o = alloc_open_i && chosen_q == '0 && pool_room_q;
  assign alloc_fire_o = (agent_ready_o && agent_valid_i) || io_pick != '0;
  assign alloc_io_o = chosen_q != '0;

  // Allocation fields. A port's entries carry the port in src and the slot in txn.
  io_req_t io_req;

  assign io_req = io_req_i[chosen_q[0]?0 : 1];

  always_comb begin
    if (alloc_io_o) begin
      alloc_line_o = io_req.line;
      alloc_op_o = io_req.op;
      alloc_src_o = AgentIdW'(chosen_q[1]);
      alloc_txn_o = TxnW'(io_req.slot);
      alloc_buf_line_o = io_req.buf_line;
    end else begin
      alloc_line_o = agent_flit_i.addr[PaW-1:PaW-LineW];
      alloc_op_o = agent_flit_i.op;
      alloc_src_o = agent_flit_i.src;
      alloc_txn_o = agent_flit_i.txn;
      alloc_buf_line_o = '0;
    end
  end

  assign region_line_o = (chosen_n_q != '1) ? io_req_i[chosen_n_q[0]].line
      : agent_flit_i.addr[PaW-1:PaW-LineW];

  // Retirement
  logic retire_io;
  logic [Ports-1:0] retire_port;
  logic [Ports-1:0] returns;

  logic retire_agent;

  assign retire_io = retire_fire_i && is_io(entry_op_i[retire_idx_i]);
  assign retire_agent = retire_fire_i && !retire_io;

  for (genvar port = 0; port < Ports; port++) begin : g_count
    assign retire_port[port] = retire_io && entry_src_i[retire_idx_i] == AgentIdW'(port);
    assign returns[port] = retire_port[port] && shared_q[port] != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserved_busy_q[port] <= 1'b0;
        shared_q[port] <= '0;
      end else begin
        reserved_busy_q[port] <= (reserved_busy_q[port] && !(retire_port[port] && !returns[port]))
            || (io_pick[port] && !reserved_busy_q[port]);
        shared_q[port] <= shared_q[port] + CountW'(io_pick[port] && reserved_busy_q[port])
            - CountW'(returns[port]);
      end
    end
  end

  assign io_take = |(io_pick & reserved_busy_q);
  assign io_return = |returns;

  // Shared pool
  assign pool_used_d = pool_used_q + CountW'(agent_ready_o && agent_valid_i) + CountW'(io_take)
      - CountW'(retire_agent) - CountW'(io_return);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_used_q <= '0;
      pool_room_q <= 1'b1;
      io_room_q   <= AgentEntries >= 2;
    end else begin
      pool_used_q <= pool_used_d;
      pool_room_q <= 32'(pool_used_d) < AgentEntries;
      io_room_q   <= 32'(pool_used_d) + 2 <= AgentEntries;
    end
  end

  // Completions to the ports
  logic mem_io_write;
  logic [IdxW-1:0] mem_done_idx;

  assign mem_done_idx = IdxW'(mem_done_i.home_txn);
  assign mem_io_write = mem_done_valid_i && mem_done_i.write && is_io_write(
      entry_op_i[mem_done_idx]
  );

  for (genvar port = 0; port < Ports; port++) begin : g_done
    assign read_done_valid_o[port] = retire_port[port] && !is_io_write(entry_op_i[retire_idx_i]);
    assign read_done_o[port].slot = SlotW'(entry_txn_i[retire_idx_i]);
    assign read_done_o[port].err = entry_err_i[retire_idx_i];
    assign write_done_valid_o[port] = mem_io_write && entry_src_i[mem_done_idx] == AgentIdW'(port);
    assign write_done_o[port].slot = SlotW'(entry_txn_i[mem_done_idx]);
    assign write_done_o[port].err = mem_done_i.err;
  end

  // Release, found by port and slot
  for (genvar entry = 0; entry < N; entry++) begin : g_release
    logic [Ports-1:0] match;
    for (genvar port = 0; port < Ports; port++) begin : g_port
      assign match[port] = release_valid_i[port] && entry_src_i[entry] == AgentIdW'(port)
          && entry_txn_i[entry] == TxnW'(release_slot_i[port]);
    end
    assign release_o[entry] = entry_hold_i[entry] && match != '0;
  end

  // Strobes. A partial write with no dirty data writes memory under its own
  // strobes, and snoop data never lands on the bytes a partial write brought.
  logic mem_strobed;
  logic mem_port;
  logic [SlotW-1:0] mem_slot;

  always_comb begin
    mem_strobed = 1'b0;
    mem_port = 1'b0;
    mem_slot = '0;
    for (int unsigned entry = 0; entry < N; entry++) begin
      mem_strobed |= entry_strobed_i[entry] && mem_onehot_i[entry];
      mem_port |= entry_src_i[entry][0] && mem_onehot_i[entry];
      mem_slot |= entry_txn_i[entry][SlotW-1:0] & {SlotW{mem_onehot_i[entry]}};
    end
  end

  assign mem_strb_o = mem_strobed ? strb_i[mem_port][mem_slot] : '1;

  // Keep mask of snoop data. Each entry's strobe slot is decoded from its own
  // fields ahead of the snoop, so the snooped index only picks a one-hot slot
  // and no longer steers the ports' whole strobe store through a wide mux.
  logic [N-1:0][Ports*Slots-1:0] keep_slot;
  logic [Ports*Slots-1:0] keep_pick;

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      keep_slot[entry] = '0;
      if (entry_op_i[entry] == ReqIoWritePart) begin
        keep_slot[entry][{entry_src_i[entry][0], entry_txn_i[entry][SlotW-1:0]}] = 1'b1;
      end
    end
  end

  assign keep_pick = keep_slot[keep_idx_i];

  always_comb begin
    keep_mask_o = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        keep_mask_o |= strb_i[port][slot] & {LineBytes{keep_pick[port*Slots+slot]}};
      end
    end
  end

  // The agents' own grant, and agent fields the entries do not keep
  logic unused_fields;
  assign unused_fields = ^{source_gnt[0], agent_flit_i.allow_retry, agent_flit_i.atomic_wide,
                           agent_flit_i.atomic_signed, agent_flit_i.operand, agent_flit_i.compare,
                           agent_flit_i.addr[PaW-LineW-1:0]};

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_region_copy: assert property (chosen_n_q == ~chosen_q && region_line_o == alloc_line_o);
  a_one_source: assert property ($onehot0(chosen_q) && !(agent_ready_o && io_pick != '0));
  a_chosen_valid: assert property ((chosen_q & ~io_req_valid_i) == '0);
  a_io_fields: assert property (alloc_fire_o && alloc_io_o |-> is_io(alloc_op_o));
  a_agent_fields: assert property (agent_ready_o && agent_valid_i |-> !is_io(alloc_op_o));
  a_take_has_room: assert property (io_take |-> io_room_q && pool_room_q);
  a_pool_bound: assert property (32'(pool_used_q) <= AgentEntries);
  for (genvar port = 0; port < Ports; port++) begin : g_checks
    a_retire_counted: assert property (retire_port[port] |-> reserved_busy_q[port]
      || shared_q[port] != '0);
    a_io_req_stable: assert property (io_req_valid_i[port] && !io_req_ready_o[port]
      |=> io_req_valid_i[port] && $stable(io_req_i[port]));
    a_release_found: assert property (release_valid_i[port] |-> release_o != '0);
  end
  a_release_count: assert property ($countones(release_o) <= $countones(release_valid_i));
  // verilog_format: on
`endif

endmodule
