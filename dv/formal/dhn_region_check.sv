// Counting invariant of dhn_region_filter
//
// Each count must equal the increments less the decrements that reached its
// register, and a register is valid exactly while its count is non-zero. A
// line counted under a register, picked by track_i, must stay covered by
// that register until the register's count next comes back to zero, which
// cannot happen before the line's own decrement.
module dhn_region_check #(
    parameter int unsigned NumRegions = 4,
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned IndexW = dhn_pkg::RegionIdxW,
    localparam int unsigned CountW = dhn_pkg::RegionCountW
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NumRegions-1:0] valid_q,
    input logic [     LineW-1:0] base_q     [NumRegions],
    input logic [     LineW-1:0] mask_q     [NumRegions],
    input logic [    CountW-1:0] count_q    [NumRegions],
    input logic                  inc_valid_i,
    input logic [     LineW-1:0] inc_line_i,
    input logic [    IndexW-1:0] inc_index_o,
    input logic                  dec_valid_i[         2],
    input logic [    IndexW-1:0] dec_index_i[         2],
    input logic                  track_i
);

  logic [CountW-1:0] expected_q[NumRegions];
  logic [CountW-1:0] kept[NumRegions];
  logic [CountW-1:0] expected_d[NumRegions];
  logic tracking_q;
  logic [LineW-1:0] tracked_line_q;
  logic [IndexW-1:0] tracked_index_q;
  logic tracked_valid;
  logic tracked_covered;

  // Counts from the commit port alone
  always_comb begin
    for (int unsigned i = 0; i < NumRegions; i++) begin
      kept[i] = expected_q[i] - CountW'(dec_valid_i[0] && dec_index_i[0] == IndexW'(i))
          - CountW'(dec_valid_i[1] && dec_index_i[1] == IndexW'(i));
      expected_d[i] = kept[i] + CountW'(inc_valid_i && inc_index_o == IndexW'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumRegions; i++) expected_q[i] <= '0;
    end else begin
      expected_q <= expected_d;
    end
  end

  // One counted line and its register, until that register's count is zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q      <= 1'b0;
      tracked_line_q  <= '0;
      tracked_index_q <= '0;
    end else if (tracking_q) begin
      if (kept[tracked_index_q] == '0) tracking_q <= 1'b0;
    end else if (inc_valid_i && track_i) begin
      tracking_q      <= 1'b1;
      tracked_line_q  <= inc_line_i;
      tracked_index_q <= inc_index_o;
    end
  end

  always_comb begin
    tracked_valid   = 1'b0;
    tracked_covered = 1'b0;
    for (int unsigned i = 0; i < NumRegions; i++) begin
      if (tracked_index_q == IndexW'(i)) begin
        tracked_valid   = valid_q[i];
        tracked_covered = ((tracked_line_q ^ base_q[i]) & mask_q[i]) == '0;
      end
    end
  end

  for (genvar i = 0; i < NumRegions; i++) begin : g_reg
    // verilog_format: off
    a_count: assert property (@(posedge clk_i) !rst_ni || count_q[i] == expected_q[i]);
    a_valid: assert property (@(posedge clk_i) !rst_ni || valid_q[i] == (expected_q[i] != '0));
    // verilog_format: on
  end

  // verilog_format: off
  a_tracked_covered: assert property (@(posedge clk_i)
    !rst_ni || !tracking_q || (tracked_valid && tracked_covered));
  // verilog_format: on

endmodule
