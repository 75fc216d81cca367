// Functional coverage of the POC line chains
module dhn_cover_poc #(
    parameter int unsigned Entries = 16
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               alloc_fire_i,
    input logic               bi_new_valid_i,
    input logic [Entries-1:0] line_match_i,
    input logic               bi_hit_i,
    input logic               release_i
);

  // Depth counts the newcomer and every entry of its line ahead of it
  covergroup cg_chain with function sample (int depth);
    cp_depth: coverpoint depth {
      bins alone = {1}; bins second = {2}; bins third = {3}; bins fourth_or_later = {[4 : Entries]};
    }
  endgroup

  covergroup cg_behind_bi with function sample (logic hit);
    cp_line_under_bi: coverpoint hit {bins at_accept = {1'b1};}
  endgroup

  // An entry waiting only for its CompAck handed back to the ingress, which
  // lets a credit grant go out before the CompAck arrives
  covergroup cg_early_release with function sample (logic released);
    cp_waiting_for_ack: coverpoint released {bins handed_back = {1'b1};}
  endgroup

  cg_chain chain_cg = new;
  cg_behind_bi behind_bi_cg = new;
  cg_early_release early_release_cg = new;

  // The CAM compares the BI line instead in a cycle with a new BI entry
  always @(posedge clk_i) begin
    if (rst_ni && alloc_fire_i && !bi_new_valid_i) begin
      chain_cg.sample(1 + $countones(line_match_i));
      if (bi_hit_i) behind_bi_cg.sample(1'b1);
    end
    if (rst_ni && release_i) early_release_cg.sample(1'b1);
  end

endmodule
