// Covergroups of the test plan, bound into the top-level coverage builds only

bind dhn_slice dhn_cover_axi #(
    .CFG      (CFG),
    .io_req_t (io_req_t),
    .io_rsp_t (io_rsp_t),
    .mem_req_t(mem_req_t),
    .mem_rsp_t(mem_rsp_t)
) u_cover_axi (
    .clk_i    (clk_i),
    .rst_ni   (rst_n),
    .io0_req_i(io0_req_i),
    .io0_rsp_i(io0_rsp_o),
    .io1_req_i(io1_req_i),
    .io1_rsp_i(io1_rsp_o),
    .mem_req_i(mem_req_o),
    .mem_rsp_i(mem_rsp_i)
);

bind dhn_sf_resolve dhn_cover_lookup #(
    .CFG(CFG)
) u_cover_lookup (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .request_i   (f5_request),
    .walk_i      (f5_i.walk),
    .op_i        (f5_i.op),
    .outcome_i   (outcome),
    .hit_i       (clean_hit),
    .entry_i     (hit_entry),
    .inc_valid_i (allocate),
    .inc_choice_i(choice_i),
    .inc_index_i (choice_i.index),
    .ecc_event_i (ecc_event_o)
);

// The tracker runs on its own gated clock, so we sample on that clock
bind dhn_victim_bi dhn_cover_bi #(
    .CFG(CFG)
) u_cover_bi (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_valid_i(bi_alloc_valid_i),
    .alloc_i      (bi_alloc_i),
    .new_valid_i  (bi_new_valid_o),
    .new_idx_i    (bi_new_idx_o),
    .done_valid_i (bi_done_valid_o),
    .done_idx_i   (bi_done_idx_o),
    .mem_fire_i   (mem_job_valid_o && mem_job_ready_i),
    .mem_job_i    (mem_job_o),
    .valid_i      (bi_valid_o)
);

bind dhn_poc_store dhn_cover_poc #(
    .Entries(CFG.PocEntries)
) u_cover_poc (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_fire_i  (alloc_fire_i),
    .bi_new_valid_i(bi_new_valid_i),
    .line_match_i  (cam_match),
    .bi_hit_i      (alloc_bi_hit_o),
    .release_i     (release_fire)
);

bind dhn_data_buffer dhn_cover_buffer #(
    .Floor (CFG.AgentBufFloor),
    .CountW(CountW)
) u_cover_buffer (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .agent_request_i(agent_rsv_req_i),
    .unreserved_i   (unreserved_o)
);

bind dhn_pm dhn_cover_pm #(
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
) u_cover_pm (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .apb_req_i      (apb_req_i),
    .apb_rsp_i      (apb_rsp_o),
    .start_fire_i   (start_valid && start_ready && walk_clock_on_q),
    .start_kind_i   (start_kind),
    .walk_done_i    (walk_done),
    .init_done_i    (init_done_o),
    .accept_i       (accept_valid_i != '0),
    .auto_clear_i   (auto_clear != '0),
    .auto_set_i     (auto_set != '0),
    .inject_valid_i (inject_valid_o),
    .inject_wide_i  (inject_wide_o),
    .inject_double_i(inject_double_o),
    .inject_done_i  (inject_done_i)
);
