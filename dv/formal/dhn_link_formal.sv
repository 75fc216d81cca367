// dhn_link_tx into dhn_link_rx, credits returned through a channel that
// holds them back at will
module dhn_link_formal #(
    parameter int unsigned Depth = 3,
    parameter int unsigned MaxCredits = 4,
    parameter bit AlwaysPopped = 1'b0,
    parameter int unsigned QuietBound = Depth + 2
) (
    input logic       clk_i,
    input logic       send_valid_i,
    input logic [3:0] send_data_i,
    input logic       enable_i,
    input logic       pop_ready_i,
    input logic       release_i,
    input logic       track_i
);

  typedef logic [3:0] data_t;
  localparam int unsigned CountW = $clog2(Depth + 1) + 1;

  // Reset in the first cycle only
  logic rst_nq = 1'b0;
  always_ff @(posedge clk_i) rst_nq <= 1'b1;

  logic send_ready;
  logic link_valid;
  data_t link_flit;
  logic receiver_credit;
  logic sender_credit;
  logic pop_valid;
  data_t pop_data;
  logic [CountW-1:0] channel_q;
  logic pop_ready;

  // A never-stalled receiver is popped in every cycle
  assign pop_ready = AlwaysPopped || pop_ready_i;

  dhn_link_tx #(
      .T         (data_t),
      .MaxCredits(MaxCredits)
  ) u_tx (
      .clk_i       (clk_i),
      .rst_ni      (rst_nq),
      .link_crd_i  (sender_credit),
      .send_valid_i(send_valid_i),
      .send_data_i (send_data_i),
      .send_ready_o(send_ready),
      .link_valid_o(link_valid),
      .link_flit_o (link_flit)
  );

  dhn_link_rx #(
      .T           (data_t),
      .Depth       (Depth),
      .AlwaysPopped(AlwaysPopped)
  ) u_rx (
      .clk_i       (clk_i),
      .rst_ni      (rst_nq),
      .enable_i    (enable_i),
      .link_valid_i(link_valid),
      .link_flit_i (link_flit),
      .link_crd_o  (receiver_credit),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data)
  );

  // Channel: a credit may pass in the cycle it arrives or wait
  assign sender_credit = release_i && (receiver_credit || channel_q != '0);

  always_ff @(posedge clk_i or negedge rst_nq) begin
    if (!rst_nq) begin
      channel_q <= '0;
    end else begin
      channel_q <= channel_q + CountW'(receiver_credit) - CountW'(sender_credit);
    end
  end

  dhn_link_check #(
      .T         (data_t),
      .Depth     (Depth),
      .MaxCredits(MaxCredits),
      .QuietBound(QuietBound)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_nq),
      .send_valid_i(send_valid_i),
      .send_data_i (send_data_i),
      .send_ready_o(send_ready),
      .link_valid_o(link_valid),
      .link_crd_i  (sender_credit),
      .enable_i    (enable_i),
      .link_crd_o  (receiver_credit),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .track_i     (track_i)
  );

endmodule
