// Free list of dhn_data_buffer: every line is free, staged for an I/O port
// or held by exactly one requester or the line picked ahead, the counts add up
// to BufLines, and neither an offer nor a take ever hands out a held line
module dhn_buffer_check #(
    parameter int unsigned Lines = 4,
    parameter int unsigned NumFreePorts = 3,
    localparam int unsigned IdxW = dhn_pkg::BufIdxW,
    localparam int unsigned CountW = $clog2(Lines + 1)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              agent_offer_i,
    input logic                              agent_take_i,
    input logic [        IdxW-1:0]           agent_idx_i,
    input logic                              ahead_load_i,
    input logic [        IdxW-1:0]           ahead_idx_i,
    input logic                              bi_take_i,
    input logic [        IdxW-1:0]           bi_idx_i,
    input logic [             1:0]           io_offer_i,
    input logic [             1:0]           io_take_i,
    input logic [             1:0][IdxW-1:0] io_idx_i,
    input logic [      CountW-1:0]           unreserved_o,
    input logic [NumFreePorts-1:0]           free_valid_i,
    input logic [NumFreePorts-1:0][IdxW-1:0] free_idx_i,
    input logic [       Lines-1:0]           free_now_i,
    input logic [             1:0]           stage_valid_i
);

  logic [ Lines-1:0] held_q;
  logic [ Lines-1:0] granted;
  logic [ Lines-1:0] released;
  logic [ Lines-1:0] staged;
  logic [ Lines-1:0] offered;
  logic [ Lines-1:0] both_granted;
  logic [CountW-1:0] held_count;
  logic [CountW-1:0] free_count;
  logic [CountW-1:0] staged_count;

  // Lines offered, handed out and given back this cycle, and lines held
  always_comb begin
    granted = '0;
    both_granted = '0;
    if (agent_take_i) granted[agent_idx_i] = 1'b1;
    if (ahead_load_i) begin
      both_granted[ahead_idx_i] = granted[ahead_idx_i];
      granted[ahead_idx_i] = 1'b1;
    end
    if (bi_take_i) begin
      both_granted[bi_idx_i] = granted[bi_idx_i];
      granted[bi_idx_i] = 1'b1;
    end
    for (int unsigned port = 0; port < 2; port++) begin
      if (io_take_i[port]) begin
        both_granted[io_idx_i[port]] |= granted[io_idx_i[port]];
        granted[io_idx_i[port]] = 1'b1;
      end
    end

    offered = '0;
    if (agent_offer_i) offered[agent_idx_i] = 1'b1;
    for (int unsigned port = 0; port < 2; port++) begin
      if (io_offer_i[port]) offered[io_idx_i[port]] = 1'b1;
    end

    released = '0;
    for (int unsigned port = 0; port < NumFreePorts; port++) begin
      if (free_valid_i[port]) released[free_idx_i[port]] = 1'b1;
    end

    staged = '0;
    for (int unsigned port = 0; port < 2; port++) begin
      if (stage_valid_i[port]) staged[io_idx_i[port]] = 1'b1;
    end

    held_count = '0;
    free_count = '0;
    for (int unsigned line = 0; line < Lines; line++) begin
      held_count += CountW'(held_q[line]);
      free_count += CountW'(free_now_i[line]);
    end
    staged_count = CountW'(stage_valid_i[0]) + CountW'(stage_valid_i[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= (held_q & ~released) | granted;
    end
  end

  // verilog_format: off
  a_grant_not_held: assert property (@(posedge clk_i) !rst_ni || (granted & held_q) == '0);
  a_offer_not_held: assert property (@(posedge clk_i) !rst_ni || (offered & held_q) == '0);
  a_grant_once: assert property (@(posedge clk_i) !rst_ni || both_granted == '0);
  a_one_place: assert property (@(posedge clk_i)
    !rst_ni || ((free_now_i & staged) == '0 && (free_now_i & held_q) == '0 && (staged & held_q) == '0
                && (free_now_i | staged | held_q) == '1));
  a_two_stages: assert property (@(posedge clk_i)
    !rst_ni || !(&stage_valid_i) || io_idx_i[0] != io_idx_i[1]);
  a_unreserved: assert property (@(posedge clk_i) !rst_ni || unreserved_o == CountW'(Lines) - held_count);
  a_accounting: assert property (@(posedge clk_i)
    !rst_ni || (free_count + staged_count == unreserved_o && unreserved_o + held_count == CountW'(Lines)));
  // verilog_format: on

endmodule
