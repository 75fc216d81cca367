// Flop-based FIFO with registered full and empty.
//
// Ready and valid both come straight from flops, so nothing passes
// combinationally from pop to push or from push to pop. A push into an empty
// FIFO is visible at the output one cycle later. A flush empties the FIFO and
// discards a push of the same cycle.
module dhn_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              flush_i,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  T                  push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output T                  pop_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);
  localparam logic [CountW-1:0] Full = CountW'(Depth);

  logic push_fire;
  logic pop_fire;
  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic full_q;
  logic empty_q;
  T storage_q[Depth];

  // A full FIFO does not accept in the cycle it is popped.
  assign push_ready_o = !full_q;
  assign pop_valid_o = !empty_q;
  assign push_fire = push_valid_i && !full_q && !flush_i;
  assign pop_fire = pop_ready_i && !empty_q && !flush_i;

  // Occupancy
  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (push_fire && !pop_fire) begin
      count_d = count_q + 1'b1;
    end else if (pop_fire && !push_fire) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      full_q  <= 1'b0;
      empty_q <= 1'b1;
    end else begin
      count_q <= count_d;
      full_q  <= count_d == Full;
      empty_q <= count_d == '0;
    end
  end

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (push_fire) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_fire) begin
      storage_q[write_ptr_q] <= push_data_i;
    end
  end

  assign pop_data_o = storage_q[read_ptr_q];
  assign count_o = count_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_count_bound: assert property (32'(count_q) <= Depth);
  a_full_flag: assert property (full_q == (count_q == Full));
  a_empty_flag: assert property (empty_q == (count_q == '0));
  a_no_push_when_full: assert property (push_fire |-> count_q < Full);
  a_no_pop_when_empty: assert property (pop_fire |-> count_q != '0);
  a_first_push_on_top: assert property (push_fire && empty_q
    |=> pop_valid_o && pop_data_o == $past(push_data_i));
  a_head_stable: assert property (pop_valid_o && !pop_ready_i && !flush_i
    |=> pop_valid_o && $stable(pop_data_o));
  // verilog_format: on
`endif

endmodule
