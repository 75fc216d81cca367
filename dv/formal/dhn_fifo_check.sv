// Ordering, occupancy and no overflow or underflow of one dhn_fifo
module dhn_fifo_check #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              flush_i,
    input logic              push_valid_i,
    input logic              push_ready_o,
    input T                  push_data_i,
    input logic              pop_valid_o,
    input logic              pop_ready_i,
    input T                  pop_data_o,
    input logic [CountW-1:0] count_o,
    input logic              track_i
);

  localparam logic [CountW-1:0] Full = CountW'(Depth);

  logic push_fire;
  logic pop_fire;
  logic [CountW-1:0] held_q;
  logic tracking_q;
  logic [CountW-1:0] ahead_q;
  T tracked_q;

  assign push_fire = push_valid_i && push_ready_o && !flush_i;
  assign pop_fire  = pop_valid_o && pop_ready_i && !flush_i;

  // Entries the FIFO must hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (flush_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountW'(push_fire) - CountW'(pop_fire);
    end
  end

  // One pushed entry, picked by track_i, and the entries still ahead of it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (flush_i) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (pop_fire) begin
        tracking_q <= ahead_q != '0;
        ahead_q    <= ahead_q - 1'b1;
      end
    end else if (push_fire && track_i) begin
      tracking_q <= 1'b1;
      ahead_q    <= held_q - CountW'(pop_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tracking_q && push_fire && track_i) begin
      tracked_q <= push_data_i;
    end
  end

  // verilog_format: off
  a_count: assert property (@(posedge clk_i) !rst_ni || count_o == held_q);
  a_no_overflow: assert property (@(posedge clk_i) !rst_ni || push_ready_o == (held_q != Full));
  a_no_underflow: assert property (@(posedge clk_i) !rst_ni || pop_valid_o == (held_q != '0));
  a_tracked_inside: assert property (@(posedge clk_i) !rst_ni || !tracking_q || ahead_q < held_q);
  a_order: assert property (@(posedge clk_i)
    !rst_ni || !(tracking_q && pop_fire && ahead_q == '0) || pop_data_o == tracked_q);
  // verilog_format: on

endmodule
