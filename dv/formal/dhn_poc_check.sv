// Line chains of the POC: one head per line, and links that stay on it
//
// An entry is a head while it is valid and has no entry, BI entry or CompAck
// slot ahead of it. Only a head can be awake, so two heads of one line would
// let two requests for that line run at once.
module dhn_poc_check #(
    parameter int unsigned N = 4,
    parameter int unsigned BiN = 2,
    parameter int unsigned SlotN = 2,
    localparam int unsigned IdxW = dhn_pkg::clog2_min1(N),
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned BiW = dhn_pkg::BiIdxW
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
    input logic [LineW-1:0]            bi_line_i        [BiN],
    input logic [  BiN-1:0]            bi_next_valid_q,
    input logic [  BiN-1:0][ IdxW-1:0] bi_next_idx_q,
    input logic                        bi_done_valid_i,
    input logic [  BiW-1:0]            bi_done_idx_i,
    input logic [SlotN-1:0]            slot_active_q,
    input logic [SlotN-1:0][LineW-1:0] slot_line_q,
    input logic [SlotN-1:0]            slot_next_valid_q,
    input logic [SlotN-1:0][ IdxW-1:0] slot_next_q
);

  logic [N-1:0] head;
  logic [N-1:0][N-1:0] pointed_by;
  logic [N-1:0][BiN-1:0] pointed_by_bi;
  logic [N-1:0][SlotN-1:0] pointed_by_slot;
  logic [N-1:0][N+BiN+SlotN-1:0] links_in;

  assign head = entry_valid_o & ~prev_valid_o & ~bi_head_o;

  // A BI entry keeps its link through its done cycle, in which bi_valid_i
  // may already be low, and wakes its next entry at the end of that cycle.
  logic [BiN-1:0] bi_done;
  logic [BiN-1:0] bi_linking;

  for (genvar bi = 0; bi < BiN; bi++) begin : g_bi_linking
    assign bi_done[bi] = bi_done_valid_i && bi_done_idx_i == BiW'(bi);
    assign bi_linking[bi] = (bi_valid_i[bi] || bi_done[bi]) && bi_next_valid_q[bi];
  end

  always_comb begin
    for (int unsigned to = 0; to < N; to++) begin
      for (int unsigned from = 0; from < N; from ++) begin
        pointed_by[to][from] = entry_valid_o[from] && next_valid_q[from]
            && next_idx_q[from] == IdxW'(to);
      end
      for (int unsigned bi = 0; bi < BiN; bi++) begin
        pointed_by_bi[to][bi] = bi_linking[bi] && bi_next_idx_q[bi] == IdxW'(to);
      end
      for (int unsigned slot = 0; slot < SlotN; slot++) begin
        pointed_by_slot[to][slot] = slot_active_q[slot] && slot_next_valid_q[slot]
            && slot_next_q[slot] == IdxW'(to);
      end
      links_in[to] = {pointed_by[to], pointed_by_bi[to], pointed_by_slot[to]};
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

    for (genvar slot = 0; slot < SlotN; slot++) begin : g_slot
      // verilog_format: off
      a_slot_link: assert property (@(posedge clk_i)
        !rst_ni || !pointed_by_slot[e][slot] || (entry_valid_o[e] && prev_valid_o[e]
                                                 && entry_line_o[e] == slot_line_q[slot]));
      a_slot_not_head: assert property (@(posedge clk_i)
        !rst_ni || !(head[e] && slot_active_q[slot] && slot_line_q[slot] == entry_line_o[e]));
      // verilog_format: on
    end

    // verilog_format: off
    a_link: assert property (@(posedge clk_i)
      !rst_ni || !(entry_valid_o[e] && next_valid_q[e])
      || (entry_valid_o[next_idx_q[e]] && prev_valid_o[next_idx_q[e]]
          && entry_line_o[next_idx_q[e]] == entry_line_o[e]));
    a_one_link_in: assert property (@(posedge clk_i)
      !rst_ni || (links_in[e] & (links_in[e] - 1'b1)) == '0);
    a_prev_linked: assert property (@(posedge clk_i)
      !rst_ni || !(entry_valid_o[e] && prev_valid_o[e]) || links_in[e] != '0);
    // verilog_format: on
  end

endmodule
