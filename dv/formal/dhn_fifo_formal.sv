// dhn_fifo with free inputs for the proof
module dhn_fifo_formal #(
    parameter  int unsigned Depth  = 3,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic       clk_i,
    input logic       flush_i,
    input logic       push_valid_i,
    input logic [3:0] push_data_i,
    input logic       pop_ready_i,
    input logic       track_i
);

  typedef logic [3:0] data_t;

  // Reset in the first cycle only
  logic rst_nq = 1'b0;
  always_ff @(posedge clk_i) rst_nq <= 1'b1;

  logic push_ready;
  logic pop_valid;
  data_t pop_data;
  logic [CountW-1:0] count;

  dhn_fifo #(
      .T    (data_t),
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_nq),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  dhn_fifo_check #(
      .T    (data_t),
      .Depth(Depth)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_nq),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count),
      .track_i     (track_i)
  );

endmodule
