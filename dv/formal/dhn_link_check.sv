// Credit counting and end-to-end order of a dhn_link_tx and dhn_link_rx pair
//
// The credit return path between the two may hold credits back (a channel
// model or a mesh). We count what enters and leaves it, so nothing inside the
// endpoints has to be visible. QuietBound is the number of idle cycles, with
// the receiver enabled and popping and the channel passing credits on, after
// which every credit must be back with the sender.
module dhn_link_check #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    parameter int unsigned MaxCredits = 4,
    parameter int unsigned QuietBound = Depth + 2,
    localparam int unsigned CountW = $clog2(MaxCredits + 1) + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic send_valid_i,
    input T     send_data_i,
    input logic send_ready_o,
    input logic link_valid_o,
    input logic link_crd_i,
    input logic enable_i,
    input logic link_crd_o,
    input logic pop_valid_o,
    input logic pop_ready_i,
    input T     pop_data_o,
    input logic track_i
);

  localparam int unsigned QuietW = $clog2(QuietBound + 1);

  logic send_fire;
  logic pop_fire;
  logic quiet;
  logic [CountW-1:0] credits_q;
  logic [CountW-1:0] channel_q;
  logic [CountW-1:0] stored_q;
  logic [QuietW-1:0] quiet_q;
  logic tracking_q;
  logic [CountW-1:0] ahead_q;
  T tracked_q;

  assign send_fire = send_valid_i && send_ready_o;
  assign pop_fire = pop_valid_o && pop_ready_i;
  assign quiet = enable_i && !send_valid_i && pop_ready_i
      && (link_crd_i || (channel_q == '0 && !link_crd_o));

  // Credits held by the sender and by the channel, flits held by the receiver
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
      channel_q <= '0;
      stored_q  <= '0;
    end else begin
      credits_q <= credits_q + CountW'(link_crd_i) - CountW'(send_fire);
      channel_q <= channel_q + CountW'(link_crd_o) - CountW'(link_crd_i);
      stored_q  <= stored_q + CountW'(link_valid_o) - CountW'(pop_fire);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (!quiet) begin
      quiet_q <= '0;
    end else if (quiet_q != QuietW'(QuietBound)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // One sent flit, picked by track_i, and the flits still ahead of it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (tracking_q) begin
      if (pop_fire) begin
        tracking_q <= ahead_q != '0;
        ahead_q    <= ahead_q - 1'b1;
      end
    end else if (send_fire && track_i) begin
      tracking_q <= 1'b1;
      ahead_q    <= stored_q + CountW'(link_valid_o) - CountW'(pop_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tracking_q && send_fire && track_i) begin
      tracked_q <= send_data_i;
    end
  end

  // verilog_format: off
  a_sender_count: assert property (@(posedge clk_i) !rst_ni || send_ready_o == (credits_q != '0));
  a_no_overflow: assert property (@(posedge clk_i) !rst_ni || !link_valid_o || 32'(stored_q) < Depth);
  a_no_extra_credit: assert property (@(posedge clk_i)
    !rst_ni || 32'(credits_q) + 32'(channel_q) + 32'(stored_q) + 32'(link_valid_o) <= Depth);
  a_credits_return: assert property (@(posedge clk_i)
    !rst_ni || 32'(quiet_q) < QuietBound || 32'(credits_q) == Depth);
  a_no_underflow: assert property (@(posedge clk_i) !rst_ni || pop_valid_o == (stored_q != '0));
  a_order: assert property (@(posedge clk_i)
    !rst_ni || !(tracking_q && pop_fire && ahead_q == '0) || pop_data_o == tracked_q);
  // verilog_format: on

endmodule
