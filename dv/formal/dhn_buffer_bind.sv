// The free-list proof's properties on every data buffer of a simulation
bind dhn_data_buffer dhn_buffer_check #(
    .Lines       (CFG.BufLines),
    .NumFreePorts(NumFreePorts)
) u_formal_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .agent_rsv_gnt_o(agent_rsv_gnt_o),
    .agent_rsv_idx_o(agent_rsv_idx_o),
    .bi_rsv_gnt_o   (bi_rsv_gnt_o),
    .bi_rsv_idx_o   (bi_rsv_idx_o),
    .io_rsv_gnt_o   (io_rsv_gnt_o),
    .io_rsv_idx_o   (io_rsv_idx_o),
    .ahead_refill   (ahead_refill),
    .lowest_idx     (lowest_idx),
    .unreserved_o   (unreserved_o),
    .free_valid_i   (free_valid_i),
    .free_idx_i     (free_idx_i),
    .free_q         (free_q),
    .stage_valid_q  (stage_valid_q),
    .stage_idx_q    (stage_idx_q)
);
