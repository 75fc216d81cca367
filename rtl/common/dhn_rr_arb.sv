// Round-robin arbiter with a thermometer priority mask.
//
// Requesters at or above the pointer are searched first, then all of them, with
// two parallel-prefix find-first networks side by side, so the grant is about
// 2 + log2(N) gate levels from the requests. When advance_i is asserted the mask
// moves to just past the granted requester. The new mask is the exclusive
// prefix OR already computed for the winning search.
module dhn_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    output logic            valid_o
);

  // Bit i is the OR of bits below i
  function automatic logic [N-1:0] prefix_below(logic [N-1:0] bits);
    logic [N-1:0] span;
    span = bits;
    for (int unsigned distance = 1; distance < N; distance *= 2) begin
      span = span | (span << distance);
    end
    return span << 1;
  endfunction

  function automatic logic [N-1:0] index_mask(int unsigned bit_index);
    logic [N-1:0] mask;
    for (int unsigned i = 0; i < N; i++) begin
      mask[i] = ((i >> bit_index) & 1) != 0;
    end
    return mask;
  endfunction

  logic [N-1:0] priority_q;
  logic [N-1:0] req_upper;
  logic [N-1:0] below_upper;
  logic [N-1:0] below_all;
  logic any_upper;

  // Two searches
  assign req_upper = req_i & priority_q;
  assign any_upper = |req_upper;
  assign below_upper = prefix_below(req_upper);
  assign below_all = prefix_below(req_i);
  assign gnt_o = any_upper ? (req_upper & ~below_upper) : (req_i & ~below_all);
  assign valid_o = |req_i;

  for (genvar b = 0; b < IdxW; b++) begin : g_index
    localparam logic [N-1:0] Mask = index_mask(b);
    assign gnt_idx_o[b] = |(gnt_o & Mask);
  end

  // Pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '1;
    end else if (advance_i && valid_o) begin
      priority_q <= any_upper ? below_upper : below_all;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_onehot: assert property ($onehot0(gnt_o));
  a_grant_to_requester: assert property ((gnt_o & ~req_i) == '0);
  a_grant_when_request: assert property (valid_o == (gnt_o != '0));
  a_index: assert property (valid_o |-> gnt_o[gnt_idx_o]);
  a_advance_needs_grant: assert property (advance_i |-> valid_o);

  // Advances that passed over a requester that kept asserting
  for (genvar i = 0; i < N; i++) begin : g_fair
    int unsigned passed;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed <= 0;
      end else if (!req_i[i] || (advance_i && gnt_o[i])) begin
        passed <= 0;
      end else if (advance_i) begin
        passed <= passed + 1;
      end
    end
    a_no_starvation: assert property (passed < N);
  end
  // verilog_format: on
`endif

endmodule
