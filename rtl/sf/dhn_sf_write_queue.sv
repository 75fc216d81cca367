// Bank write queue that shows every slot, so queued rows stay locked
module dhn_sf_write_queue #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  T                  push_data_i,
    input  logic              pop_i,
    output logic              head_valid_o,
    output T                  head_o,
    output T                  head_next_o,
    output logic [ Depth-1:0] slot_valid_o,
    output T                  slot_o      [Depth],
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  logic [PtrW-1:0] write_ptr_q;
  logic [PtrW-1:0] read_ptr_q;
  logic [PtrW-1:0] next_read_ptr;
  logic [CountW-1:0] count_q;
  logic [Depth-1:0] slot_valid_q;
  T [Depth-1:0] storage_q;
  T head_q;
  T head_d;

  assign next_read_ptr = (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      count_q      <= '0;
      slot_valid_q <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
        slot_valid_q[write_ptr_q] <= 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= next_read_ptr;
        slot_valid_q[read_ptr_q] <= 1'b0;
      end
      count_q <= count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      storage_q[write_ptr_q] <= push_data_i;
    end
  end

  // The head is kept in its own register, a copy of the slot at the read
  // pointer, so the SRAM write data leaves a flop rather than the slot mux.
  always_comb begin
    head_d = head_q;
    if (pop_i) begin
      head_d = (push_i && write_ptr_q == next_read_ptr) ? push_data_i : storage_q[next_read_ptr];
    end else if (push_i && write_ptr_q == read_ptr_q) begin
      head_d = push_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    head_q <= head_d;
  end

  assign head_valid_o = slot_valid_q[read_ptr_q];
  assign head_o = head_q;
  assign head_next_o = head_d;
  assign slot_valid_o = slot_valid_q;
  for (genvar d = 0; d < Depth; d++) begin : g_slot
    assign slot_o[d] = storage_q[d];
  end
  assign count_o = count_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_no_overflow: assert property (push_i |-> count_q < CountW'(Depth));
  a_no_underflow: assert property (pop_i |-> head_valid_o);
  a_count_matches: assert property (32'(count_q) == $countones(slot_valid_q));
  a_count_bound: assert property (32'(count_q) <= Depth);
  a_head_copy: assert property (head_valid_o |-> head_q == storage_q[read_ptr_q]);
  // verilog_format: on
`endif

endmodule
