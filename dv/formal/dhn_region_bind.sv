// The region proof's properties on every region filter of a simulation
bind dhn_region_filter dhn_region_check #(
    .NumRegions(CFG.NumRegions)
) u_formal_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_q    (valid_q),
    .base_q     (base_q),
    .mask_q     (mask_q),
    .count_q    (count_q),
    .inc_valid_i(inc_valid_i),
    .inc_line_i (inc_line_i),
    .inc_index_o(inc_index_o),
    .dec_valid_i(dec_valid_i),
    .dec_index_i(dec_index_i),
    .track_i    (inc_line_i[0])
);
