// F0 issue into the snoop-filter pipeline, and the way exclusion query.
//
// We compare every entry's set with the pipeline's locked sets a cycle ahead
// and register the result, so F0 itself is only the round-robin pick and the
// operation mux. Locks can only grow between the two cycles by the operation
// that entered F1. If that was ours, we check the winner against the set we
// issued last, and if it was a walk, the pipeline refuses an operation of the
// walk's set. Full bank write queues are masked the same way, a cycle late, and
// the pipeline's ready covers the rest.
module dhn_poc_issue #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type pipe_op_t = dhn_pkg::pipe_op_t,
    parameter int unsigned NumLocks = 6 + CFG.NumBanks * CFG.WriteQueueDepth,
    localparam int unsigned N = CFG.PocEntries,
    localparam int unsigned IdxW = dhn_pkg::clog2_min1(N),
    localparam int unsigned SetW = dhn_pkg::set_w(CFG),
    localparam int unsigned Ways = CFG.NumWays,
    localparam int unsigned BankW = dhn_pkg::bank_w(CFG)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries
    input logic     [N-1:0]                       wants_issue_i,
    input logic     [N-1:0][            SetW-1:0] entry_set_i,
    input pipe_op_t [N-1:0]                       entry_op_i,
    input logic     [N-1:0]                       entry_way_valid_i,
    input logic     [N-1:0][dhn_pkg::WayIdxW-1:0] entry_way_i,

    // Entry being allocated this cycle
    input logic            alloc_valid_i,
    input logic [IdxW-1:0] alloc_idx_i,
    input logic [SetW-1:0] alloc_set_i,

    // Pipeline
    input  logic     [CFG.NumBanks-1:0]           bank_ready_i,
    input  logic     [    NumLocks-1:0]           lock_valid_i,
    input  logic     [    NumLocks-1:0][SetW-1:0] lock_set_i,
    output logic                                  op_valid_o,
    output pipe_op_t                              op_o,
    input  logic                                  op_ready_i,
    output logic     [           N-1:0]           issue_onehot_o,
    input  logic     [        SetW-1:0]           excl_set_i,
    output logic     [        Ways-1:0]           excl_ways_o
);

  // Lock check, one cycle ahead
  function automatic logic set_locked(logic [SetW-1:0] set, logic [NumLocks-1:0] valid,
                                      logic [NumLocks-1:0][SetW-1:0] locked);
    logic hit;
    hit = 1'b0;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      hit = hit | (valid[lock] && locked[lock] == set);
    end
    return hit;
  endfunction

  logic [N-1:0] unlocked_q;
  logic [N-1:0] unlocked_d;
  logic alloc_locked;

  assign alloc_locked = set_locked(alloc_set_i, lock_valid_i, lock_set_i);

  for (genvar entry = 0; entry < N; entry++) begin : g_lock
    logic existing_locked;
    logic new_entry;
    logic [BankW-1:0] bank;
    assign new_entry = alloc_valid_i && alloc_idx_i == IdxW'(entry);
    assign bank = new_entry ? alloc_set_i[BankW-1:0] : entry_set_i[entry][BankW-1:0];
    assign existing_locked = set_locked(entry_set_i[entry], lock_valid_i, lock_set_i);
    assign unlocked_d[entry] = (new_entry ? !alloc_locked : !existing_locked) && bank_ready_i[bank];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unlocked_q <= '0;
    end else begin
      unlocked_q <= unlocked_d;
    end
  end

  // Pick
  logic [N-1:0] candidates;
  logic [N-1:0] pick_onehot;
  logic [IdxW-1:0] pick_idx;
  logic pick_valid;
  logic fire;

  assign candidates = wants_issue_i & unlocked_q;

  dhn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (candidates),
      .advance_i(fire),
      .gnt_o    (pick_onehot),
      .gnt_idx_o(pick_idx),
      .valid_o  (pick_valid)
  );

  // Same set as last cycle's issue, checked beside the operation mux. A winner
  // that conflicts is simply not offered, and wins again a cycle later.
  logic last_valid_q;
  logic [SetW-1:0] last_set_q;
  logic [N-1:0] same_set;
  logic conflict;

  for (genvar entry = 0; entry < N; entry++) begin : g_same
    assign same_set[entry] = last_valid_q && entry_set_i[entry] == last_set_q;
  end

  assign conflict = |(pick_onehot & same_set);

  // Operation mux
  always_comb begin
    op_o = '0;
    for (int unsigned entry = 0; entry < N; entry++) begin
      op_o = op_o | (entry_op_i[entry] & {$bits(pipe_op_t) {pick_onehot[entry]}});
    end
  end

  assign op_valid_o = pick_valid && !conflict;
  assign fire = op_valid_o && op_ready_i;
  assign issue_onehot_o = fire ? pick_onehot : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_set_q   <= '0;
    end else begin
      last_valid_q <= fire;
      last_set_q   <= op_o.set[SetW-1:0];
    end
  end

  // Ways recorded by entries of the queried set, answered a cycle later
  logic [Ways-1:0] excl_ways_d;

  always_comb begin
    excl_ways_d = '0;
    for (int unsigned entry = 0; entry < N; entry++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        if (entry_way_valid_i[entry] && entry_set_i[entry] == excl_set_i
            && entry_way_i[entry] == dhn_pkg::WayIdxW'(way)) begin
          excl_ways_d[way] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excl_ways_o <= '0;
    end else begin
      excl_ways_o <= excl_ways_d;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_issue_unlocked: assert property (fire |-> !set_locked(op_o.set[SetW-1:0], lock_valid_i,
                                                           lock_set_i));
  a_issue_new_set: assert property (fire && last_valid_q |-> op_o.set[SetW-1:0] != last_set_q);
  a_issue_hashed_set: assert property (op_valid_o
      |-> op_o.set[SetW-1:0] == SetW'(dhn_pkg::set_of(CFG, op_o.line)));
  a_issue_index: assert property (op_valid_o |-> op_o.poc_idx == dhn_pkg::PocIdxW'(pick_idx));
  // verilog_format: on
`endif

endmodule
