// The line-chain proof's properties on every POC of a simulation, with the
// CompAck slots that can hold a chain place
bind dhn_poc dhn_poc_check #(
    .N    (CFG.PocEntries),
    .BiN  (CFG.BiEntries),
    .SlotN(CFG.CompAckSlots)
) u_formal_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .entry_valid_o    (u_store.entry_valid_o),
    .entry_line_o     (u_store.entry_line_o),
    .prev_valid_o     (u_store.prev_valid_o),
    .bi_head_o        (u_store.bi_head_o),
    .next_valid_q     (u_store.next_valid_q),
    .next_idx_q       (u_store.next_idx_q),
    .bi_valid_i       (u_store.bi_valid_i),
    .bi_line_i        (u_store.bi_line_i),
    .bi_next_valid_q  (u_store.bi_next_valid_q),
    .bi_next_idx_q    (u_store.bi_next_idx_q),
    .bi_done_valid_i  (u_store.bi_done_valid_i),
    .bi_done_idx_i    (u_store.bi_done_idx_i),
    .slot_active_q    (u_compack.active_q),
    .slot_line_q      (u_compack.line_q),
    .slot_next_valid_q(u_compack.next_valid_q),
    .slot_next_q      (u_compack.next_q)
);
