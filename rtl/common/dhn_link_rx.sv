// Receive side of one credit-based link channel.
//
// Arriving flits go into a FIFO of Depth entries. We owe the sender one credit
// for every slot, starting with all Depth of them after reset, and return them
// one a cycle on link_crd_o while enable_i is high. A pop is returned in the
// next cycle at the earliest, so the credit loop through dhn_link_tx is four
// cycles and Depth of four or more runs the channel at full rate. A channel
// whose consumer never stalls (AlwaysPopped) holds at most one flit, so it
// keeps that flit in a plain register instead of the FIFO.
module dhn_link_rx #(
    parameter type T = logic,
    parameter int unsigned Depth = 4,
    parameter bit AlwaysPopped = 1'b0,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic enable_i,
    input  logic link_valid_i,
    input  T     link_flit_i,
    output logic link_crd_o,
    output logic pop_valid_o,
    input  logic pop_ready_i,
    output T     pop_data_o
);

  logic push_ready;
  logic pop_fire;
  logic [CountW-1:0] fill;
  logic [CountW-1:0] owed_q;
  logic [CountW-1:0] owed_d;
  logic credit_d;
  logic credit_q;

  if (AlwaysPopped) begin : g_register
    logic valid_q;
    T     flit_q;

    // The FIFO's read mux and pointer fan-out cost about 300 ps on the
    // CompAck path into the POC, which the register avoids. The output is
    // the same cycle for cycle, because a popped FIFO never holds two flits.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= link_valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (link_valid_i) begin
        flit_q <= link_flit_i;
      end
    end

    assign push_ready  = 1'b1;
    assign pop_valid_o = valid_q;
    assign pop_data_o  = flit_q;
    assign fill        = CountW'(valid_q);
  end else begin : g_fifo
    dhn_fifo #(
        .T    (T),
        .Depth(Depth)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(link_valid_i),
        .push_ready_o(push_ready),
        .push_data_i (link_flit_i),
        .pop_valid_o (pop_valid_o),
        .pop_ready_i (pop_ready_i),
        .pop_data_o  (pop_data_o),
        .count_o     (fill)
    );
  end

  assign pop_fire = pop_valid_o && pop_ready_i;

  // Credit return
  always_comb begin
    credit_d = enable_i && (owed_q != '0 || pop_fire);
    owed_d   = owed_q + CountW'(pop_fire) - CountW'(credit_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= CountW'(Depth);
      credit_q <= 1'b0;
    end else begin
      owed_q   <= owed_d;
      credit_q <= credit_d;
    end
  end

  assign link_crd_o = credit_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // A flit without a credit is a sender protocol error
  a_no_overflow: assert property (link_valid_i |-> push_ready);
  a_credit_bound: assert property (32'(owed_q) + 32'(fill) <= Depth);
  a_held_while_disabled: assert property (!enable_i |=> !link_crd_o);
  if (AlwaysPopped) begin : g_never_stalled
    a_never_stalled: assert property (pop_valid_o |-> pop_ready_i);
  end
  // verilog_format: on
`endif

endmodule
