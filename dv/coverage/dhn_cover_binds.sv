// Test plan cover points, bound into the slice for coverage builds only

bind dhn_slice dhn_cover_slice #(
    .NumAgents (CFG.NumAgents),
    .req_flit_t(req_flit_t),
    .snp_flit_t(snp_flit_t),
    .rsp_flit_t(rsp_flit_t),
    .dat_flit_t(dat_flit_t)
) u_cover_slice (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .req_valid_i    (req_valid_i),
    .req_flit_i     (req_flit_i),
    .snp_valid_o    (snp_valid_o),
    .snp_flit_o     (snp_flit_o),
    .rsp_in_valid_i (rsp_in_valid_i),
    .rsp_in_flit_i  (rsp_in_flit_i),
    .rsp_out_valid_o(rsp_out_valid_o),
    .rsp_out_flit_o (rsp_out_flit_o),
    .dat_in_valid_i (dat_in_valid_i),
    .dat_in_flit_i  (dat_in_flit_i),
    .dat_out_valid_o(dat_out_valid_o),
    .dat_out_flit_o (dat_out_flit_o),
    .result_valid_i (result_valid),
    .result_i       (result),
    .ecc_event_i    (ecc_event)
);

// A new back-invalidation entry whose line has a request in the POC
bind dhn_poc_store dhn_cover_point u_cover_bi_inflight (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .hit_i (bi_new_valid_i && cam_match != '0)
);

bind dhn_region_filter dhn_cover_region #(
    .NumRegions(CFG.NumRegions)
) u_cover_region (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_q     (valid_q),
    .count_q     (count_q),
    .inc_valid_i (inc_valid_i),
    .inc_choice_i(inc_choice_i),
    .inc_index_o (inc_index_o),
    .dec_valid_i (dec_valid_i),
    .dec_index_i (dec_index_i)
);
