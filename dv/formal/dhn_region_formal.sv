// dhn_region_filter with a free F5 stage in front of its commit port
//
// An operation leaves F4 into F5 when advance_i is high and commits there the
// next time it is high, as in the pipeline. Decrements come from free inputs
// but only for registers that still hold entries. Lines are kept to their low
// LineBits bits to keep the proof small.
module dhn_region_formal #(
    parameter int unsigned Regions = 2,
    parameter int unsigned LineBits = 4,
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned IndexW = dhn_pkg::RegionIdxW
) (
    input logic              clk_i,
    input logic              choose_valid_i,
    input logic [ LineW-1:0] choose_line_i,
    input logic              advance_i,
    input logic              allocate_i,
    input logic              dec_valid_i   [2],
    input logic [IndexW-1:0] dec_index_i   [2],
    input logic              track_i
);

  function automatic dhn_pkg::dhn_cfg_t small_cfg();
    dhn_pkg::dhn_cfg_t cfg;
    cfg = dhn_pkg::DhnFullCfg;
    cfg.NumRegions = Regions;
    return cfg;
  endfunction

  localparam dhn_pkg::dhn_cfg_t Cfg = small_cfg();

  // Reset in the first cycle only
  logic rst_nq = 1'b0;
  always_ff @(posedge clk_i) rst_nq <= 1'b1;

  logic lookup_hit[2];
  logic [LineW-1:0] lookup_line[2];
  dhn_pkg::region_choice_t choice;
  logic f5_valid_q;
  logic [LineW-1:0] f5_line_q;
  dhn_pkg::region_choice_t f5_choice_q;
  logic inc_valid;
  logic [IndexW-1:0] inc_index;

  assign lookup_line[0] = choose_line_i;
  assign lookup_line[1] = choose_line_i;

  dhn_region_filter #(
      .CFG(Cfg)
  ) u_filter (
      .clk_i           (clk_i),
      .rst_ni          (rst_nq),
      .skip_disable_i  (1'b0),
      .lookup_line_i   (lookup_line),
      .lookup_hit_o    (lookup_hit),
      .choose_valid_i  (choose_valid_i),
      .choose_line_i   (choose_line_i),
      .choose_advance_i(advance_i),
      .choice_o        (choice),
      .inc_valid_i     (inc_valid),
      .inc_line_i      (f5_line_q),
      .inc_choice_i    (f5_choice_q),
      .inc_index_o     (inc_index),
      .dec_valid_i     (dec_valid_i),
      .dec_index_i     (dec_index_i)
  );

  // F5
  always_ff @(posedge clk_i or negedge rst_nq) begin
    if (!rst_nq) begin
      f5_valid_q  <= 1'b0;
      f5_line_q   <= '0;
      f5_choice_q <= '{kind: dhn_pkg::RegNone, index: '0};
    end else if (advance_i) begin
      f5_valid_q  <= u_filter.f4_valid_q;
      f5_line_q   <= u_filter.f4_line_q;
      f5_choice_q <= choice;
    end
  end

  assign inc_valid = f5_valid_q && advance_i && allocate_i && f5_choice_q.kind != dhn_pkg::RegNone;

  dhn_region_check #(
      .NumRegions(Regions)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_nq),
      .valid_q    (u_filter.valid_q),
      .base_q     (u_filter.base_q),
      .mask_q     (u_filter.mask_q),
      .count_q    (u_filter.count_q),
      .inc_valid_i(inc_valid),
      .inc_line_i (f5_line_q),
      .inc_index_o(inc_index),
      .dec_valid_i(dec_valid_i),
      .dec_index_i(dec_index_i),
      .track_i    (track_i)
  );

  // Environment
  logic [IndexW:0] dec_both;
  assign dec_both = (dec_valid_i[0] && dec_valid_i[1] && dec_index_i[0] == dec_index_i[1]) ? 2 : 1;

  // verilog_format: off
  m_line_small: assume property (@(posedge clk_i) (choose_line_i >> LineBits) == '0);
  m_dec_held_0: assume property (@(posedge clk_i) !dec_valid_i[0]
    || (32'(dec_index_i[0]) < Regions && 32'(u_check.expected_q[dec_index_i[0]]) >= 32'(dec_both)));
  m_dec_held_1: assume property (@(posedge clk_i) !dec_valid_i[1]
    || (32'(dec_index_i[1]) < Regions && 32'(u_check.expected_q[dec_index_i[1]]) >= 32'(dec_both)));
  // verilog_format: on

endmodule
