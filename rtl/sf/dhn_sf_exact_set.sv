// Pointer form of an exact holder set, two pointers a stage over F1 and F2.
// The result is ready at the start of F3 and holds while the pipeline stalls.
module dhn_sf_exact_set (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              advance_i,
    input  logic                     [dhn_pkg::MaxAgents-1:0] holders_i,
    output dhn_sf_pkg::pointer_set_t                          set_o
);

  localparam int unsigned CountW = dhn_sf_pkg::PointerCountW;

  // First two pointers
  logic [dhn_pkg::MaxAgents-1:0] first;
  logic [dhn_pkg::MaxAgents-1:0] second;
  logic [dhn_pkg::MaxAgents-1:0] rest;

  assign first  = dhn_sf_pkg::lowest_agent(holders_i);
  assign second = dhn_sf_pkg::lowest_agent(holders_i & ~first);
  assign rest   = holders_i & ~first & ~second;

  logic [dhn_pkg::MaxAgents-1:0] rest_q;
  logic [dhn_pkg::NumGroups-1:0] groups_q;
  logic [1:0][dhn_pkg::PointerW-1:0] low_q;
  logic [1:0] found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_q   <= '0;
      groups_q <= '0;
      low_q    <= '0;
      found_q  <= '0;
    end else if (advance_i) begin
      rest_q   <= rest;
      groups_q <= dhn_sf_pkg::groups_of(holders_i);
      low_q    <= {dhn_sf_pkg::agent_index(second), dhn_sf_pkg::agent_index(first)};
      found_q  <= {second != '0, first != '0};
    end
  end

  // Last two pointers, and whether anything is left over
  logic [dhn_pkg::MaxAgents-1:0] third;
  logic [dhn_pkg::MaxAgents-1:0] fourth;
  logic [dhn_pkg::MaxAgents-1:0] left;

  assign third  = dhn_sf_pkg::lowest_agent(rest_q);
  assign fourth = dhn_sf_pkg::lowest_agent(rest_q & ~third);
  assign left   = rest_q & ~third & ~fourth;

  always_comb begin
    set_o.fits = left == '0;
    set_o.count = CountW'(found_q[0]) + CountW'(found_q[1]) + CountW'(third != '0)
        + CountW'(fourth != '0);
    set_o.pointers = {
      dhn_sf_pkg::agent_index(fourth), dhn_sf_pkg::agent_index(third), low_q[1], low_q[0]
    };
    set_o.groups = groups_q;
  end

endmodule
