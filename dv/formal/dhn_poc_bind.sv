// The line-chain proof's properties on every POC entry table of a simulation
bind dhn_poc_store dhn_poc_check #(
    .N  (CFG.PocEntries),
    .BiN(CFG.BiEntries)
) u_formal_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .entry_valid_o  (entry_valid_o),
    .entry_line_o   (entry_line_o),
    .prev_valid_o   (prev_valid_o),
    .bi_head_o      (bi_head_o),
    .next_valid_q   (next_valid_q),
    .next_idx_q     (next_idx_q),
    .bi_valid_i     (bi_valid_i),
    .bi_line_i      (bi_line_i),
    .bi_next_valid_q(bi_next_valid_q),
    .bi_next_idx_q  (bi_next_idx_q)
);
