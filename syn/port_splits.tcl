# Connections with a combinational sender
#
# One row per connection: the sending unit and its output, the receiving
# unit and its input, and the shares of the period that the sender and the
# receiver may use. The SDC checks that the two shares leave the wire its
# 10%. The sender's output delay is the period less its share, and the
# receiver's input delay is the period less its share. A port name stands
# for the whole bus. A side that is logic at the slice's top level is named
# by its module, and no unit's constraints read it.
#
# Each sender share is the unit's own arrival at synthesis rounded up, with
# a few per cent to spare, and the receiver gets the rest. Where an output
# also depends on an input in the same cycle, the share covers that path.
# Where the POC or the pipeline sends, its share is its earlier row, an
# earlier figure or what the receiver's own run leaves it, and both now meet
# their rows (implementation document, Results). The top level's arbiters and DAT-in router have no run of their own, and their
# shares are estimates. The whole-slice figure of each row is in the
# implementation document (Constraints).
#
# Registered outputs have no row, and op_ready_o and walk_ready_o of
# dhn_sf_pipe are among them.
set port_splits {
  {dhn_ingress      req_ready_o           dhn_link_rx       pop_ready_i           0.40 0.50}



  {dhn_sf_pipe      bank_ready_o          dhn_poc           bank_ready_i          0.45 0.45}
  {dhn_victim_bi    mem_job_o             dhn_mem_master    bi_job_i              0.30 0.60}

  {dhn_sf_pipe      bi_alloc_o            dhn_victim_bi     bi_alloc_i            0.75 0.15}
  {dhn_sf_pipe      bi_alloc_valid_o      dhn_pm            bi_alloc_i            0.55 0.35}
  {dhn_sf_pipe      bi_alloc_valid_o      dhn_victim_bi     bi_alloc_valid_i      0.55 0.35}
  {dhn_sf_pipe      bi_wake_o             dhn_pm            bi_wake_i             0.55 0.35}
  {dhn_sf_pipe      choose_advance_o      dhn_region_filter choose_advance_i      0.35 0.55}
  {dhn_sf_pipe      choose_valid_o        dhn_region_filter choose_valid_i        0.80 0.10}
  {dhn_sf_pipe      direct_job_o          dhn_mem_master    pipe_job_i            0.55 0.35}
  {dhn_sf_pipe      direct_valid_o        dhn_mem_master    pipe_job_valid_i      0.55 0.35}
  {dhn_sf_pipe      ecc_event_o           dhn_pm            ecc_event_i           0.40 0.50}
  {dhn_sf_pipe      entry_alloc_o         dhn_pm            entry_alloc_i         0.55 0.35}
  {dhn_sf_pipe      entry_free_o          dhn_pm            entry_free_i          0.60 0.30}
  {dhn_sf_pipe      inject_done_o         dhn_pm            inject_done_i         0.55 0.35}
  {dhn_sf_pipe      pipe_event_o          dhn_pm            pipe_event_i          0.55 0.35}
  {dhn_sf_pipe      result_o              dhn_poc           result_i              0.55 0.35}
  {dhn_sf_pipe      result_valid_o        dhn_poc           result_valid_i        0.25 0.65}
  {dhn_sf_pipe      vsel_entries_o        dhn_victim_bi     vsel_entries_i        0.23 0.67}
  {dhn_sf_pipe      vsel_valid_o          dhn_victim_bi     vsel_valid_i          0.40 0.50}
  {dhn_sf_pipe      walk_done_damaged_o   dhn_pm            walk_done_damaged_i   0.80 0.10}
  {dhn_sf_pipe      walk_done_held_o      dhn_pm            walk_done_held_i      0.25 0.65}
  {dhn_sf_pipe      walk_done_remaining_o dhn_pm            walk_done_remaining_i 0.45 0.45}
  {dhn_sf_pipe      walk_done_valid_o     dhn_pm            walk_done_valid_i     0.25 0.65}

  {dhn_data_buffer  agent_rsv_gnt_o       dhn_poc           buf_rsv_gnt_i         0.30 0.60}
  {dhn_data_buffer  agent_rsv_idx_o       dhn_poc           buf_rsv_idx_i         0.50 0.40}
  {dhn_data_buffer  bi_rsv_gnt_o          dhn_victim_bi     buf_rsv_gnt_i         0.60 0.30}
  {dhn_data_buffer  bi_rsv_idx_o          dhn_victim_bi     buf_rsv_idx_i         0.50 0.40}
  {dhn_data_buffer  rd_data_o             dhn_atomic_alu    buf_rd_data_i         0.20 0.70}
  {dhn_data_buffer  rd_data_o             dhn_dat_egress    buf_rd_data_i         0.20 0.70}
  {dhn_data_buffer  rd_data_o             dhn_io_port       rd_data_i             0.20 0.70}
  {dhn_data_buffer  rd_data_o             dhn_mem_master    buf_rd_data_i         0.20 0.70}
  {dhn_data_buffer  rd_ready_o            dhn_atomic_alu    buf_rd_ready_i        0.70 0.20}
  {dhn_data_buffer  rd_ready_o            dhn_dat_egress    buf_rd_ready_i        0.70 0.20}
  {dhn_data_buffer  rd_ready_o            dhn_io_port       rd_ready_i            0.70 0.20}
  {dhn_data_buffer  rd_ready_o            dhn_mem_master    buf_rd_ready_i        0.70 0.20}
  {dhn_data_buffer  wr_ready_o            dhn_atomic_alu    buf_wr_ready_i        0.60 0.30}
  {dhn_data_buffer  wr_ready_o            dhn_dat_in        buf_wr_ready_i        0.60 0.30}
  {dhn_data_buffer  wr_ready_o            dhn_io_port       wr_ready_i            0.60 0.30}
  {dhn_data_buffer  wr_ready_o            dhn_mem_master    buf_wr_ready_i        0.60 0.30}

  {dhn_mem_master   buf_rd_idx_o          dhn_data_buffer   rd_idx_i              0.30 0.60}
  {dhn_mem_master   buf_wr_beat_o         dhn_data_buffer   wr_beat_i             0.20 0.70}
  {dhn_mem_master   buf_wr_data_o         dhn_data_buffer   wr_data_i             0.30 0.60}
  {dhn_mem_master   buf_wr_idx_o          dhn_data_buffer   wr_idx_i              0.35 0.55}
  {dhn_mem_master   mem_req_o             dhn_pm            mem_read_i            0.30 0.60}
  {dhn_mem_master   mem_req_o             dhn_pm            mem_write_i           0.30 0.60}

  {dhn_snoop        bi_job_ready_o        dhn_victim_bi     snoop_job_ready_i     0.45 0.45}
  {dhn_snoop        poc_job_ready_o       dhn_poc           snoop_job_ready_i     0.35 0.55}
  {dhn_snoop        snp_flit_o            dhn_link_tx       send_data_i           0.30 0.60}

  {dhn_atomic_alu   buf_rd_beat_o         dhn_data_buffer   rd_beat_i             0.30 0.60}
  {dhn_atomic_alu   buf_rd_idx_o          dhn_data_buffer   rd_idx_i              0.30 0.60}
  {dhn_atomic_alu   buf_rd_valid_o        dhn_data_buffer   rd_valid_i            0.45 0.45}
  {dhn_atomic_alu   buf_wr_beat_o         dhn_data_buffer   wr_beat_i             0.30 0.60}
  {dhn_atomic_alu   buf_wr_data_o         dhn_data_buffer   wr_data_i             0.35 0.55}
  {dhn_atomic_alu   buf_wr_idx_o          dhn_data_buffer   wr_idx_i              0.35 0.55}
  {dhn_atomic_alu   buf_wr_mask_o         dhn_data_buffer   wr_mask_i             0.35 0.55}
  {dhn_atomic_alu   buf_wr_valid_o        dhn_data_buffer   wr_valid_i            0.25 0.65}
  {dhn_atomic_alu   busy_o                dhn_pm            cg_work_i             0.20 0.70}
  {dhn_atomic_alu   dat_flit_o            dhn_link_tx       send_data_i           0.30 0.60}
  {dhn_atomic_alu   dat_flit_o            dhn_poc           alu_sent_txn_i        0.30 0.60}

  {dhn_io_port      free_valid_o          dhn_data_buffer   free_valid_i          0.25 0.65}
  {dhn_io_port      rd_beat_o             dhn_data_buffer   rd_beat_i             0.35 0.55}
  {dhn_io_port      rd_idx_o              dhn_data_buffer   rd_idx_i              0.35 0.55}
  {dhn_io_port      rd_valid_o            dhn_data_buffer   rd_valid_i            0.35 0.55}
  {dhn_io_port      rsv_req_o             dhn_data_buffer   io_rsv_req_i          0.25 0.65}
  {dhn_io_port      work_o                dhn_pm            cg_work_i             0.40 0.50}

  {dhn_poc          alloc_ready_o         dhn_ingress       alloc_ready_i         0.55 0.35}
  {dhn_poc          alloc_ready_o         dhn_pm            accept_valid_i        0.80 0.10}
  {dhn_poc          alu_work_o            dhn_pm            cg_work_i             0.80 0.10}
  {dhn_poc          buf_free_idx_o        dhn_data_buffer   free_idx_i            0.70 0.20}
  {dhn_poc          buf_free_valid_o      dhn_data_buffer   free_valid_i          0.50 0.40}
  {dhn_poc          buf_rsv_req_o         dhn_data_buffer   agent_rsv_req_i       0.80 0.10}
  {dhn_poc          dat_job_o             dhn_dat_egress    job_i                 0.80 0.10}
  {dhn_poc          excl_ways_o           dhn_sf_pipe       excl_ways_i           0.45 0.45}
  {dhn_poc          io_read_done_o        dhn_io_port       read_done_i           0.70 0.20}
  {dhn_poc          io_read_done_valid_o  dhn_io_port       read_done_valid_i     0.70 0.20}
  {dhn_poc          io_req_ready_o        dhn_io_port       line_req_ready_i      0.70 0.20}
  {dhn_poc          io_write_done_o       dhn_io_port       write_done_i          0.70 0.20}
  {dhn_poc          io_write_done_valid_o dhn_io_port       write_done_valid_i    0.70 0.20}
  {dhn_poc          keep_mask_o           dhn_dat_in        snp_query_keep_i      0.80 0.10}
  {dhn_poc          late_handoff_o        dhn_mem_master    late_i                0.50 0.40}
  {dhn_poc          late_handoff_valid_o  dhn_mem_master    late_valid_i          0.60 0.30}
  {dhn_poc          mem_done_line_o       dhn_pm            mem_err_line_i        0.80 0.10}
  {dhn_poc          op_o                  dhn_sf_pipe       op_i                  0.65 0.25}
  {dhn_poc          op_valid_o            dhn_sf_pipe       op_valid_i            0.65 0.25}
  {dhn_poc          region_line_o         dhn_region_filter lookup_line_i         0.45 0.45}
  {dhn_poc          rsp_flit_o            dhn_link_tx       send_data_i           0.80 0.10}
  {dhn_poc          snoop_job_o           dhn_snoop         poc_job_i             0.80 0.10}
  {dhn_poc          wb_query_buf_o        dhn_dat_in        wb_query_buf_i        0.80 0.10}

  {dhn_dat_egress   dat_flit_o            dhn_link_tx       send_data_i           0.25 0.65}
  {dhn_dat_egress   mem_job_ready_o       dhn_mem_master    dat_job_ready_i       0.40 0.50}

  {dhn_pm           init_done_o           dhn_link_rx       enable_i              0.25 0.65}

  {dhn_dat_in       buf_wr_valid_o        dhn_data_buffer   wr_valid_i            0.20 0.70}
  {dhn_dat_in       keep_idx_o            dhn_poc           keep_idx_i            0.20 0.70}
  {dhn_dat_in       wb_query_idx_o        dhn_poc           wb_query_idx_i        0.20 0.70}

  {dhn_rr_arb       gnt_o                 dhn_atomic_alu    dat_ready_i           0.35 0.55}
  {dhn_rr_arb       gnt_o                 dhn_dat_egress    dat_ready_i           0.35 0.55}
  {dhn_rr_arb       gnt_o                 dhn_ingress       rsp_ready_i           0.35 0.55}
  {dhn_rr_arb       gnt_o                 dhn_pm            credit_grant_i        0.35 0.55}
  {dhn_rr_arb       gnt_o                 dhn_pm            retry_ack_i           0.35 0.55}
  {dhn_rr_arb       gnt_o                 dhn_poc           alu_sent_valid_i      0.35 0.55}
  {dhn_rr_arb       gnt_o                 dhn_poc           rsp_ready_i           0.35 0.55}
  {dhn_rr_arb       valid_o               dhn_pm            dat_out_i             0.35 0.55}
}
