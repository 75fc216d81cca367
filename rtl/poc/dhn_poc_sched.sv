// Round-robin scheduler over POC entries with a registered winner.
//
// The pick over all entries takes one cycle and the winner is held in a
// register, which the owner presents on its output in the next cycle. The
// register is refilled when it is empty or its job is taken. A direct load
// (a bypass or a fast path of the owner) wins over the pick. The presented
// entry is masked from the pick, so a job is never presented twice. The
// entry that is loaded is also given out in its load cycle, so an owner can
// register the job's fields beside the winner.
module dhn_poc_sched #(
    parameter  int unsigned N    = 64,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            take_i,
    input  logic            load_valid_i,
    input  logic [IdxW-1:0] load_idx_i,
    output logic            valid_o,
    output logic [IdxW-1:0] idx_o,
    output logic [   N-1:0] onehot_o,
    output logic            load_o,
    output logic [IdxW-1:0] next_idx_o,
    output logic [   N-1:0] next_onehot_o
);

  logic valid_q;
  logic [IdxW-1:0] idx_q;
  logic [N-1:0] onehot_q;
  logic [N-1:0] candidates;
  logic [N-1:0] pick_onehot;
  logic [IdxW-1:0] pick_idx;
  logic pick_valid;
  logic pick_take;
  logic slot_free;

  assign slot_free  = !valid_q || take_i;
  assign candidates = req_i & ~onehot_q;
  assign pick_take  = slot_free && !load_valid_i && pick_valid;

  dhn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (candidates),
      .advance_i(pick_take),
      .gnt_o    (pick_onehot),
      .gnt_idx_o(pick_idx),
      .valid_o  (pick_valid)
  );

  // Winner register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      idx_q    <= '0;
      onehot_q <= '0;
    end else if (slot_free) begin
      if (load_valid_i) begin
        valid_q  <= 1'b1;
        idx_q    <= load_idx_i;
        onehot_q <= N'(1) << load_idx_i;
      end else begin
        valid_q  <= pick_valid;
        idx_q    <= pick_idx;
        onehot_q <= pick_valid ? pick_onehot : '0;
      end
    end
  end

  assign valid_o  = valid_q;
  assign idx_o    = idx_q;
  assign onehot_o = onehot_q;

  // Entry loaded at this edge
  assign load_o = slot_free && (load_valid_i || pick_valid);
  assign next_idx_o = load_valid_i ? load_idx_i : pick_idx;
  assign next_onehot_o = load_valid_i ? (N'(1) << load_idx_i) : pick_onehot;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_load_needs_slot: assert property (load_valid_i |-> slot_free);
  a_take_needs_valid: assert property (take_i |-> valid_q);
  a_onehot_matches: assert property (onehot_q == (valid_q ? (N'(1) << idx_q) : '0));
  a_held_until_taken: assert property (valid_q && !take_i |=> valid_q && $stable(idx_q));
  a_next_loaded: assert property (load_o |=> valid_q && idx_q == $past(next_idx_o)
    && onehot_q == $past(next_onehot_o));
  // verilog_format: on
`endif

endmodule
