// Functional coverage of the data buffer floor
module dhn_cover_buffer #(
    parameter int unsigned Floor  = 4,
    parameter int unsigned CountW = 5
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              agent_request_i,
    input logic [CountW-1:0] unreserved_i
);

  covergroup cg_floor with function sample (logic held);
    cp_agent_held: coverpoint held {bins at_floor = {1'b1};}
  endgroup

  cg_floor floor_cg = new;

  always @(posedge clk_i) begin
    if (rst_ni && agent_request_i && 32'(unreserved_i) <= Floor) floor_cg.sample(1'b1);
  end

endmodule
