// The free-list proof's properties on every data buffer of a simulation
bind dhn_data_buffer dhn_buffer_check #(
    .Lines       (CFG.BufLines),
    .NumFreePorts(NumFreePorts)
) u_formal_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .agent_offer_i(agent_rsv_gnt_o),
    .agent_take_i (agent_rsv_gnt_o && agent_rsv_req_i),
    .agent_idx_i  (agent_rsv_idx_o),
    .ahead_load_i (ahead_load),
    .ahead_idx_i  (second_idx),
    .bi_take_i    (bi_rsv_gnt_o),
    .bi_idx_i     (bi_rsv_idx_o),
    .io_offer_i   (io_rsv_gnt_o),
    .io_take_i    (io_rsv_gnt_o & io_rsv_req_i),
    .io_idx_i     (io_rsv_idx_o),
    .unreserved_o (unreserved_o),
    .free_valid_i (free_valid_i),
    .free_idx_i   (free_idx_i),
    .free_now_i   (free_now),
    .stage_valid_i(stage_now)
);
