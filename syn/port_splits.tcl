# Connections that are combinational on both sides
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
set port_splits {
  {dhn_ingress   req_ready_o      dhn_link_rx       pop_ready_i      0.40 0.50}

  {dhn_sf_pipe   op_ready_o       dhn_poc           op_ready_i       0.65 0.25}
  {dhn_sf_pipe   bank_ready_o     dhn_poc           bank_ready_i     0.45 0.45}
  {dhn_sf_pipe   lock_set_o       dhn_poc           lock_set_i       0.30 0.60}
  {dhn_sf_pipe   result_valid_o   dhn_poc           result_valid_i   0.25 0.65}
  {dhn_sf_pipe   result_o         dhn_poc           result_i         0.55 0.35}
  {dhn_sf_pipe   excl_set_o       dhn_poc           excl_set_i       0.20 0.70}
  {dhn_sf_pipe   bi_alloc_valid_o dhn_victim_bi     bi_alloc_valid_i 0.55 0.35}
  {dhn_sf_pipe   bi_alloc_valid_o dhn_pm            bi_alloc_i       0.55 0.35}
  {dhn_sf_pipe   bi_alloc_o       dhn_victim_bi     bi_alloc_i       0.75 0.15}
  {dhn_sf_pipe   vsel_valid_o     dhn_victim_bi     vsel_valid_i     0.40 0.50}
  {dhn_sf_pipe   vsel_entries_o   dhn_victim_bi     vsel_entries_i   0.30 0.60}
  {dhn_sf_pipe   choose_advance_o dhn_region_filter choose_advance_i 0.35 0.55}
  {dhn_sf_pipe   inc_valid_o      dhn_region_filter inc_valid_i      0.55 0.35}
  {dhn_sf_pipe   dec_valid_o      dhn_region_filter dec_valid_i      0.50 0.40}
  {dhn_sf_pipe   bi_wake_o        dhn_pm            bi_wake_i        0.55 0.35}
  {dhn_sf_pipe   walk_ready_o     dhn_pm            walk_ready_i     0.60 0.30}
  {dhn_sf_pipe   walk_done_valid_o dhn_pm           walk_done_valid_i 0.25 0.65}
  {dhn_sf_pipe   walk_done_set_o  dhn_pm            walk_done_set_i  0.25 0.65}
  {dhn_sf_pipe   walk_done_remaining_o dhn_pm       walk_done_remaining_i 0.45 0.45}
  {dhn_sf_pipe   walk_done_held_o dhn_pm            walk_done_held_i 0.25 0.65}
  {dhn_sf_pipe   inject_done_o    dhn_pm            inject_done_i    0.55 0.35}
  {dhn_sf_pipe   ecc_event_o      dhn_pm            ecc_event_i      0.40 0.50}
  {dhn_sf_pipe   pipe_event_o     dhn_pm            pipe_event_i     0.55 0.35}
  {dhn_sf_pipe   entry_alloc_o    dhn_pm            entry_alloc_i    0.55 0.35}
  {dhn_sf_pipe   entry_free_o     dhn_pm            entry_free_i     0.60 0.30}

  {dhn_mem_master poc_job_ready_o dhn_poc           mem_job_ready_i  0.40 0.50}
  {dhn_mem_master bi_job_ready_o  dhn_victim_bi     mem_job_ready_i  0.55 0.35}
  {dhn_mem_master buf_wr_idx_o    dhn_data_buffer   wr_idx_i         0.25 0.65}
  {dhn_mem_master buf_wr_beat_o   dhn_data_buffer   wr_beat_i        0.20 0.70}
  {dhn_mem_master buf_wr_data_o   dhn_data_buffer   wr_data_i        0.30 0.60}
  {dhn_mem_master buf_rd_idx_o    dhn_data_buffer   rd_idx_i         0.30 0.60}
}
