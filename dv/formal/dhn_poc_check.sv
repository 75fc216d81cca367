// Line chains of dhn_poc_store: one head per line, and links that stay on it
//
// An entry is a head while it is valid and has no entry or BI entry ahead of
// it. Only a head can be awake, so two heads of one line would let two
// requests for that line run at once.
module dhn_poc_check #(
    parameter int unsigned N = 4,
    parameter int unsigned BiN = 2,
    localparam int unsigned IdxW = dhn_pkg::clog2_min1(N),
    localparam int unsigned LineW = dhn_pkg::LineW
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [    N-1:0]            entry_valid_o,
    input logic [    N-1:0][LineW-1:0] entry_line_o,
    input logic [    N-1:0]            prev_valid_o,
    input logic [    N-1:0]            bi_head_o,
    input logic [    N-1:0]            next_valid_q,
    input logic [    N-1:0][ IdxW-1:0] next_idx_q,
    input logic [  BiN-1:0]            bi_valid_i,
    input logic [LineW-1:0]            bi_line_i      [BiN],
    input logic [  BiN-1:0]            bi_next_valid_q,
    input logic [  BiN-1:0][ IdxW-1:0] bi_next_idx_q
);

  logic [N-1:0] head;
  logic [N-1:0][N-1:0] pointed_by;
  logic [N-1:0][BiN-1:0] pointed_by_bi;
  logic [N-1:0][N+BiN-1:0] links_in;

  assign head = entry_valid_o & ~prev_valid_o & ~bi_head_o;

  always_comb begin
    for (int unsigned to = 0; to < N; to++) begin
      for (int unsigned from = 0; from < N; from ++) begin
        pointed_by[to][from] = entry_valid_o[from] && next_valid_q[from]
            && next_idx_q[from] == IdxW'(to);
      end
      for (int unsigned bi = 0; bi < BiN; bi++) begin
        pointed_by_bi[to][bi] = bi_valid_i[bi] && bi_next_valid_q[bi]
            && bi_next_idx_q[bi] == IdxW'(to);
      end
      links_in[to] = {pointed_by[to], pointed_by_bi[to]};
    end
  end

  for (genvar e = 0; e < N; e++) begin : g_entry
    for (genvar f = e + 1; f < N; f++) begin : g_other
      // verilog_format: off
      a_one_head: assert property (@(posedge clk_i)
        !rst_ni || !(head[e] && head[f] && entry_line_o[e] == entry_line_o[f]));
      // verilog_format: on
    end

    for (genvar bi = 0; bi < BiN; bi++) begin : g_bi
      // verilog_format: off
      a_bi_link: assert property (@(posedge clk_i)
        !rst_ni || !pointed_by_bi[e][bi] || (entry_valid_o[e] && (prev_valid_o[e] || bi_head_o[e])
                                             && entry_line_o[e] == bi_line_i[bi]));
      // verilog_format: on
    end

    // verilog_format: off
    a_link: assert property (@(posedge clk_i)
      !rst_ni || !(entry_valid_o[e] && next_valid_q[e])
      || (entry_valid_o[next_idx_q[e]] && prev_valid_o[next_idx_q[e]]
          && entry_line_o[next_idx_q[e]] == entry_line_o[e]));
    a_one_link_in: assert property (@(posedge clk_i)
      !rst_ni || (links_in[e] & (links_in[e] - 1'b1)) == '0);
    // verilog_format: on
  end

endmodule
