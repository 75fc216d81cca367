// Duncannon-HN home-node slice
module dhn_slice #(
`ifdef DHN_POINTER_BUILD
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnPtrCfg,
`else
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
`endif
    parameter type req_flit_t = dhn_pkg::req_flit_t,
    parameter type snp_flit_t = dhn_pkg::snp_flit_t,
    parameter type rsp_flit_t = dhn_pkg::rsp_flit_t,
    parameter type dat_flit_t = dhn_pkg::dat_flit_t,
    parameter type mem_req_t = dhn_pkg::mem_axi_req_t,
    parameter type mem_rsp_t = dhn_pkg::mem_axi_rsp_t,
    parameter type io_req_t = dhn_pkg::io_axi_req_t,
    parameter type io_rsp_t = dhn_pkg::io_axi_rsp_t,
    parameter type apb_req_t = dhn_pkg::apb_req_t,
    parameter type apb_rsp_t = dhn_pkg::apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,
    input logic [dhn_pkg::SliceIdW-1:0] slice_id_i,

    // REQ from the mesh
    input  logic      req_valid_i,
    input  req_flit_t req_flit_i,
    output logic      req_crd_o,

    // SNP to the mesh
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_crd_i,

    // RSP from the mesh
    input  logic      rsp_in_valid_i,
    input  rsp_flit_t rsp_in_flit_i,
    output logic      rsp_in_crd_o,

    // RSP to the mesh
    output logic      rsp_out_valid_o,
    output rsp_flit_t rsp_out_flit_o,
    input  logic      rsp_out_crd_i,

    // DAT from the mesh
    input  logic      dat_in_valid_i,
    input  dat_flit_t dat_in_flit_i,
    output logic      dat_in_crd_o,

    // DAT to the mesh
    output logic      dat_out_valid_o,
    output dat_flit_t dat_out_flit_o,
    input  logic      dat_out_crd_i,

    // Memory master
    output mem_req_t mem_req_o,
    input  mem_rsp_t mem_rsp_i,

    // I/O-coherent slave ports
    input  io_req_t io0_req_i,
    output io_rsp_t io0_rsp_o,
    input  io_req_t io1_req_i,
    output io_rsp_t io1_rsp_o,

    // Power and maintenance
    input  apb_req_t                   apb_req_i,
    output apb_rsp_t                   apb_rsp_o,
    output logic                       irq_o,
    output logic     [CFG.NumWays-1:0] way_power_off_o,
    input  logic     [CFG.NumWays-1:0] way_power_good_i
);

  import dhn_pkg::*;

  localparam int unsigned NumWays = CFG.NumWays;
  localparam int unsigned BiEntries = CFG.BiEntries;
  localparam int unsigned SetW = set_w(CFG);
  localparam int unsigned EntryIdxW = clog2_min1(CFG.PocEntries);
  localparam int unsigned AckSlotW = clog2_min1(CFG.CompAckSlots);
  localparam int unsigned NumLocks = 6 + CFG.NumBanks * CFG.WriteQueueDepth;

  // Reset release
  logic rst_n;

  dhn_reset_sync u_reset_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .rst_no   (rst_n)
  );

  // Link receivers
  logic      init_done;
  logic      req_pop_valid;
  logic      req_pop_ready;
  req_flit_t req_pop;
  logic      rsp_in_pop_valid;
  rsp_flit_t rsp_in_pop;
  logic      dat_in_pop_valid;
  logic      dat_in_pop_ready;
  dat_flit_t dat_in_pop;

  dhn_link_rx #(
      .T    (req_flit_t),
      .Depth(CFG.ReqLinkDepth)
  ) u_req_rx (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .enable_i    (init_done),
      .link_valid_i(req_valid_i),
      .link_flit_i (req_flit_i),
      .link_crd_o  (req_crd_o),
      .pop_valid_o (req_pop_valid),
      .pop_ready_i (req_pop_ready),
      .pop_data_o  (req_pop)
  );

  // Snoop responses and CompAck are always sunk
  dhn_link_rx #(
      .T           (rsp_flit_t),
      .Depth       (CFG.RspLinkDepth),
      .AlwaysPopped(1'b1)
  ) u_rsp_rx (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .enable_i    (1'b1),
      .link_valid_i(rsp_in_valid_i),
      .link_flit_i (rsp_in_flit_i),
      .link_crd_o  (rsp_in_crd_o),
      .pop_valid_o (rsp_in_pop_valid),
      .pop_ready_i (1'b1),
      .pop_data_o  (rsp_in_pop)
  );

  dhn_link_rx #(
      .T    (dat_flit_t),
      .Depth(CFG.DatLinkDepth)
  ) u_dat_rx (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .enable_i    (1'b1),
      .link_valid_i(dat_in_valid_i),
      .link_flit_i (dat_in_flit_i),
      .link_crd_o  (dat_in_crd_o),
      .pop_valid_o (dat_in_pop_valid),
      .pop_ready_i (dat_in_pop_ready),
      .pop_data_o  (dat_in_pop)
  );

  // RSP in demux
  logic snp_rsp_valid;
  logic compack_valid;

  assign snp_rsp_valid = rsp_in_pop_valid && (rsp_in_pop.op == RspSnpResp);
  assign compack_valid = rsp_in_pop_valid && (rsp_in_pop.op == RspCompAck);

  // Ingress
  logic      ingress_rsp_valid;
  logic      ingress_rsp_ready;
  rsp_flit_t ingress_rsp;
  logic      alloc_valid;
  logic      alloc_ready;
  req_flit_t alloc_flit;

  dhn_ingress #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_ingress (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .req_valid_i  (req_pop_valid),
      .req_flit_i   (req_pop),
      .req_ready_o  (req_pop_ready),
      .rsp_valid_o  (ingress_rsp_valid),
      .rsp_flit_o   (ingress_rsp),
      .rsp_ready_i  (ingress_rsp_ready),
      .alloc_valid_o(alloc_valid),
      .alloc_flit_o (alloc_flit),
      .alloc_ready_i(alloc_ready)
  );

  // Region registers
  logic           [     LineW-1:0] region_line    [2];
  logic                            region_hit     [2];
  logic                            skip_disable;
  logic                            choose_valid;
  logic           [     LineW-1:0] choose_line;
  logic                            choose_advance;
  region_choice_t                  region_choice;
  logic                            inc_valid;
  logic           [     LineW-1:0] inc_line;
  region_choice_t                  inc_choice;
  logic           [RegionIdxW-1:0] inc_index;
  logic                            dec_valid      [2];
  logic           [RegionIdxW-1:0] dec_index      [2];
  logic                            pipe_dec_valid;
  logic           [RegionIdxW-1:0] pipe_dec_index;
  logic                            bi_dec_valid;
  logic           [RegionIdxW-1:0] bi_dec_index;

  // Allocation looks up straight from the ingress's allocation register
  assign region_line[0] = alloc_flit.addr[PaW-1:PaW-LineW];

  assign dec_valid[0] = pipe_dec_valid;
  assign dec_index[0] = pipe_dec_index;
  assign dec_valid[1] = bi_dec_valid;
  assign dec_index[1] = bi_dec_index;

  dhn_region_filter #(
      .CFG(CFG)
  ) u_region_filter (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .skip_disable_i  (skip_disable),
      .lookup_line_i   (region_line),
      .lookup_hit_o    (region_hit),
      .choose_valid_i  (choose_valid),
      .choose_line_i   (choose_line),
      .choose_advance_i(choose_advance),
      .choice_o        (region_choice),
      .inc_valid_i     (inc_valid),
      .inc_line_i      (inc_line),
      .inc_choice_i    (inc_choice),
      .inc_index_o     (inc_index),
      .dec_valid_i     (dec_valid),
      .dec_index_i     (dec_index)
  );

  // Back-invalidation tracker
  logic        [ BiEntries-1:0] bi_valid;
  logic        [     LineW-1:0] bi_line             [BiEntries];
  // Read only by the testbench's region invariant check
  // verilator lint_off UNUSEDSIGNAL
  logic        [RegionIdxW-1:0] bi_region           [BiEntries];
  // verilator lint_on UNUSEDSIGNAL
  logic                         bi_new_valid;
  logic        [    BiIdxW-1:0] bi_new_idx;
  logic        [     LineW-1:0] bi_new_line;
  logic                         bi_done_valid;
  logic        [    BiIdxW-1:0] bi_done_idx;
  logic                         bi_free;
  logic                         bi_alloc_valid;
  bi_alloc_t                    bi_alloc;
  logic                         bi_wake;
  logic                         bi_clk;
  logic                         vsel_valid;
  dir_info_t                    vsel_entries        [  NumWays];
  logic        [   NumWays-1:0] vsel_candidates;
  logic        [   NumWays-1:0] vsel_way_onehot;
  logic                         vsel_found;
  logic                         bi_buf_rsv_req;
  logic                         bi_buf_rsv_gnt;
  logic        [   BufIdxW-1:0] bi_buf_rsv_idx;
  logic                         bi_buf_free_valid;
  logic        [   BufIdxW-1:0] bi_buf_free_idx;
  logic                         bi_snoop_job_valid;
  snoop_job_t                   bi_snoop_job;
  logic                         bi_snoop_job_ready;
  logic                         bi_snoop_done_valid;
  snoop_done_t                  bi_snoop_done;
  logic                         bi_mem_job_valid;
  mem_job_t                     bi_mem_job;
  logic                         bi_mem_job_ready;
  logic                         bi_mem_done_valid;
  mem_done_t                    bi_mem_done;
  logic                         wb_err_valid;
  logic        [     LineW-1:0] wb_err_line;
  resp_err_e                    wb_err_resp;


  dhn_victim_bi #(
      .CFG(CFG)
  ) u_victim_bi (
      .clk_i             (bi_clk),
      .rst_ni            (rst_n),
      .vsel_valid_i      (vsel_valid),
      .vsel_entries_i    (vsel_entries),
      .vsel_candidates_i (vsel_candidates),
      .vsel_way_onehot_o (vsel_way_onehot),
      .vsel_found_o      (vsel_found),
      .bi_alloc_valid_i  (bi_alloc_valid),
      .bi_alloc_i        (bi_alloc),
      .bi_free_o         (bi_free),
      .bi_valid_o        (bi_valid),
      .bi_line_o         (bi_line),
      .bi_region_o       (bi_region),
      .bi_new_valid_o    (bi_new_valid),
      .bi_new_idx_o      (bi_new_idx),
      .bi_new_line_o     (bi_new_line),
      .bi_done_valid_o   (bi_done_valid),
      .bi_done_idx_o     (bi_done_idx),
      .buf_rsv_req_o     (bi_buf_rsv_req),
      .buf_rsv_gnt_i     (bi_buf_rsv_gnt),
      .buf_rsv_idx_i     (bi_buf_rsv_idx),
      .buf_free_valid_o  (bi_buf_free_valid),
      .buf_free_idx_o    (bi_buf_free_idx),
      .snoop_job_valid_o (bi_snoop_job_valid),
      .snoop_job_o       (bi_snoop_job),
      .snoop_job_ready_i (bi_snoop_job_ready),
      .snoop_done_valid_i(bi_snoop_done_valid),
      .snoop_done_i      (bi_snoop_done),
      .mem_job_valid_o   (bi_mem_job_valid),
      .mem_job_o         (bi_mem_job),
      .mem_job_ready_i   (bi_mem_job_ready),
      .mem_done_valid_i  (bi_mem_done_valid),
      .mem_done_i        (bi_mem_done),
      .region_dec_valid_o(bi_dec_valid),
      .region_dec_index_o(bi_dec_index),
      .wb_err_valid_o    (wb_err_valid),
      .wb_err_line_o     (wb_err_line),
      .wb_err_resp_o     (wb_err_resp)
  );

  // Snoop-filter pipeline
  logic                                      op_valid;
  logic         [CFG.NumBanks-1:0]           bank_ready;
  pipe_op_t                                  op;
  logic                                      op_ready;
  logic         [    NumLocks-1:0]           lock_valid;
  logic         [    NumLocks-1:0][SetW-1:0] lock_set;
  logic                                      result_valid;
  pipe_result_t                              result;
  logic                                      direct_valid;
  mem_job_t                                  direct_job;
  logic         [        SetW-1:0]           excl_set;
  logic         [     NumWays-1:0]           excl_ways;
  logic                                      walk_valid;
  walk_req_t                                 walk;
  logic                                      walk_ready;
  logic                                      walk_done_valid;
  logic         [        SetW-1:0]           walk_done_set;
  logic         [     NumWays-1:0]           walk_done_remaining;
  logic         [     NumWays-1:0]           walk_done_held;
  logic         [     NumWays-1:0]           walk_done_damaged;
  logic         [     NumWays-1:0]           way_enable;
  logic         [     NumWays-1:0]           way_draining;
  logic                                      inject_valid;
  logic                                      inject_wide;
  logic                                      inject_double;
  logic                                      inject_done;
  ecc_event_t                                ecc_event;
  pipe_event_t                               pipe_event;
  logic                                      entry_alloc;
  logic                                      entry_free;

  dhn_sf_pipe #(
      .CFG(CFG)
  ) u_sf_pipe (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .op_valid_i           (op_valid),
      .op_i                 (op),
      .op_ready_o           (op_ready),
      .region_late_hit_i    (region_hit[0]),
      .bank_ready_o         (bank_ready),
      .lock_valid_o         (lock_valid),
      .lock_set_o           (lock_set),
      .result_valid_o       (result_valid),
      .result_o             (result),
      .direct_valid_o       (direct_valid),
      .direct_job_o         (direct_job),
      .excl_set_o           (excl_set),
      .excl_ways_i          (excl_ways),
      .bi_valid_i           (bi_valid),
      .bi_line_i            (bi_line),
      .bi_free_i            (bi_free),
      .bi_alloc_valid_o     (bi_alloc_valid),
      .bi_alloc_o           (bi_alloc),
      .bi_wake_o            (bi_wake),
      .vsel_valid_o         (vsel_valid),
      .vsel_entries_o       (vsel_entries),
      .vsel_candidates_o    (vsel_candidates),
      .vsel_way_onehot_i    (vsel_way_onehot),
      .vsel_found_i         (vsel_found),
      .choose_valid_o       (choose_valid),
      .choose_line_o        (choose_line),
      .choose_advance_o     (choose_advance),
      .choice_i             (region_choice),
      .inc_valid_o          (inc_valid),
      .inc_line_o           (inc_line),
      .inc_choice_o         (inc_choice),
      .inc_index_i          (inc_index),
      .dec_valid_o          (pipe_dec_valid),
      .dec_index_o          (pipe_dec_index),
      .walk_valid_i         (walk_valid),
      .walk_i               (walk),
      .walk_ready_o         (walk_ready),
      .walk_done_valid_o    (walk_done_valid),
      .walk_done_set_o      (walk_done_set),
      .walk_done_remaining_o(walk_done_remaining),
      .walk_done_held_o     (walk_done_held),
      .walk_done_damaged_o  (walk_done_damaged),
      .way_enable_i         (way_enable),
      .way_draining_i       (way_draining),
      .inject_valid_i       (inject_valid),
      .inject_wide_i        (inject_wide),
      .inject_double_i      (inject_double),
      .inject_done_o        (inject_done),
      .ecc_event_o          (ecc_event),
      .pipe_event_o         (pipe_event),
      .entry_alloc_o        (entry_alloc),
      .entry_free_o         (entry_free)
  );

  // Data buffer
  localparam int unsigned WrMem = 0;
  localparam int unsigned WrDatIn = 1;
  localparam int unsigned WrAlu = 2;
  localparam int unsigned WrIo = 3;
  localparam int unsigned WritePorts = WrIo + NumIoPorts;
  localparam int unsigned RdEgress = 0;
  localparam int unsigned RdMem = 1;
  localparam int unsigned RdAlu = 2;
  localparam int unsigned RdIo = 3;
  localparam int unsigned ReadPorts = RdIo + NumIoPorts;
  localparam int unsigned FreePoc = 0;
  localparam int unsigned FreeBi = 1;
  localparam int unsigned FreeEgress = 2;
  localparam int unsigned FreeIo = 3;
  localparam int unsigned FreePorts = FreeIo + 2 * NumIoPorts;

  logic                                 poc_buf_rsv_req;
  logic                                 poc_buf_rsv_gnt;
  logic [   BufIdxW-1:0]                poc_buf_rsv_idx;
  logic                                 buf_ahead_valid;
  logic [   BufIdxW-1:0]                buf_ahead_idx;
  logic                                 direct_sent;
  logic                                 direct_sent_handoff;
  logic [   BufIdxW-1:0]                direct_sent_line;
  logic                                 direct_slot_valid;
  logic [  AckSlotW-1:0]                direct_slot;
  logic                                 poc_buf_free_valid;
  logic [   BufIdxW-1:0]                poc_buf_free_idx;
  logic [ FreePorts-1:0]                buf_free_valid;
  logic [ FreePorts-1:0][  BufIdxW-1:0] buf_free_idx;
  logic [WritePorts-1:0]                buf_wr_valid;
  logic [WritePorts-1:0]                buf_wr_ready;
  logic [WritePorts-1:0][  BufIdxW-1:0] buf_wr_idx;
  logic [WritePorts-1:0]                buf_wr_beat;
  logic [WritePorts-1:0][FlitBytes-1:0] buf_wr_mask;
  logic [WritePorts-1:0][    FlitW-1:0] buf_wr_data;
  logic [ ReadPorts-1:0]                buf_rd_valid;
  logic [ ReadPorts-1:0]                buf_rd_ready;
  logic [ ReadPorts-1:0][  BufIdxW-1:0] buf_rd_idx;
  logic [ ReadPorts-1:0]                buf_rd_beat;
  logic [ ReadPorts-1:0]                buf_rd_data_valid;
  logic [ ReadPorts-1:0][    FlitW-1:0] buf_rd_data;
  logic [NumIoPorts-1:0]                io_rsv_req;
  logic [NumIoPorts-1:0]                io_rsv_gnt;
  logic [NumIoPorts-1:0][  BufIdxW-1:0] io_rsv_idx;
  logic                                 egress_free_valid;
  logic [   BufIdxW-1:0]                egress_free_idx;

  assign buf_free_valid[FreePoc] = poc_buf_free_valid;
  assign buf_free_idx[FreePoc] = poc_buf_free_idx;
  assign buf_free_valid[FreeBi] = bi_buf_free_valid;
  assign buf_free_idx[FreeBi] = bi_buf_free_idx;
  assign buf_free_valid[FreeEgress] = egress_free_valid;
  assign buf_free_idx[FreeEgress] = egress_free_idx;

  dhn_data_buffer #(
      .CFG          (CFG),
      .NumWritePorts(WritePorts),
      .NumReadPorts (ReadPorts),
      .NumFreePorts (FreePorts)
  ) u_data_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .agent_rsv_req_i(poc_buf_rsv_req),
      .agent_rsv_gnt_o(poc_buf_rsv_gnt),
      .agent_rsv_idx_o(poc_buf_rsv_idx),
      .ahead_valid_o  (buf_ahead_valid),
      .ahead_idx_o    (buf_ahead_idx),
      .ahead_take_i   (direct_sent),
      .bi_rsv_req_i   (bi_buf_rsv_req),
      .bi_rsv_gnt_o   (bi_buf_rsv_gnt),
      .bi_rsv_idx_o   (bi_buf_rsv_idx),
      .io_rsv_req_i   (io_rsv_req),
      .io_rsv_gnt_o   (io_rsv_gnt),
      .io_rsv_idx_o   (io_rsv_idx),
      .unreserved_o   (),
      .free_valid_i   (buf_free_valid),
      .free_idx_i     (buf_free_idx),
      .wr_valid_i     (buf_wr_valid),
      .wr_ready_o     (buf_wr_ready),
      .wr_idx_i       (buf_wr_idx),
      .wr_beat_i      (buf_wr_beat),
      .wr_mask_i      (buf_wr_mask),
      .wr_data_i      (buf_wr_data),
      .rd_valid_i     (buf_rd_valid),
      .rd_ready_o     (buf_rd_ready),
      .rd_idx_i       (buf_rd_idx),
      .rd_beat_i      (buf_rd_beat),
      .rd_data_valid_o(buf_rd_data_valid),
      .rd_data_o      (buf_rd_data)
  );

  // Memory master
  logic                  poc_mem_job_valid;
  mem_job_t              poc_mem_job;
  logic                  poc_mem_job_ready;
  logic                  poc_mem_done_valid;
  mem_done_t             poc_mem_done;
  logic      [LineW-1:0] poc_mem_done_line;
  logic                  late_handoff_valid;
  mem_job_t              late_handoff;
  logic                  handoff_dat_job_valid;
  dat_job_t              handoff_dat_job;
  logic                  handoff_dat_job_ready;
  logic                  handoff_err_valid;
  resp_err_e             handoff_err;
  logic      [LineW-1:0] handoff_err_line;

  dhn_mem_master #(
      .CFG      (CFG),
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_mem_master (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .slice_id_i         (slice_id_i),
      .poc_job_valid_i    (poc_mem_job_valid),
      .poc_job_i          (poc_mem_job),
      .poc_job_ready_o    (poc_mem_job_ready),
      .bi_job_valid_i     (bi_mem_job_valid),
      .bi_job_i           (bi_mem_job),
      .bi_job_ready_o     (bi_mem_job_ready),
      .late_valid_i       (late_handoff_valid),
      .late_i             (late_handoff),
      .poc_done_valid_o   (poc_mem_done_valid),
      .poc_done_o         (poc_mem_done),
      .bi_done_valid_o    (bi_mem_done_valid),
      .bi_done_o          (bi_mem_done),
      .pipe_job_valid_i   (direct_valid),
      .pipe_job_i         (direct_job),
      .pipe_line_valid_i  (buf_ahead_valid),
      .pipe_line_i        (buf_ahead_idx),
      .pipe_slot_valid_i  (direct_slot_valid),
      .pipe_slot_i        (direct_slot),
      .pipe_sent_o        (direct_sent),
      .pipe_sent_handoff_o(direct_sent_handoff),
      .pipe_sent_line_o   (direct_sent_line),
      .dat_job_valid_o    (handoff_dat_job_valid),
      .dat_job_o          (handoff_dat_job),
      .dat_job_ready_i    (handoff_dat_job_ready),
      .handoff_err_valid_o(handoff_err_valid),
      .handoff_err_o      (handoff_err),
      .handoff_err_line_o (handoff_err_line),
      .buf_wr_valid_o     (buf_wr_valid[WrMem]),
      .buf_wr_ready_i     (buf_wr_ready[WrMem]),
      .buf_wr_idx_o       (buf_wr_idx[WrMem]),
      .buf_wr_beat_o      (buf_wr_beat[WrMem]),
      .buf_wr_mask_o      (buf_wr_mask[WrMem]),
      .buf_wr_data_o      (buf_wr_data[WrMem]),
      .buf_rd_valid_o     (buf_rd_valid[RdMem]),
      .buf_rd_ready_i     (buf_rd_ready[RdMem]),
      .buf_rd_idx_o       (buf_rd_idx[RdMem]),
      .buf_rd_beat_o      (buf_rd_beat[RdMem]),
      .buf_rd_data_valid_i(buf_rd_data_valid[RdMem]),
      .buf_rd_data_i      (buf_rd_data[RdMem]),
      .mem_req_o          (mem_req_o),
      .mem_rsp_i          (mem_rsp_i)
  );

  // Snoop engine and DAT-in router
  logic                        poc_snoop_job_valid;
  snoop_job_t                  poc_snoop_job;
  logic                        poc_snoop_job_ready;
  logic                        poc_snoop_done_valid;
  snoop_done_t                 poc_snoop_done;
  logic                        snp_send_valid;
  logic                        snp_send_ready;
  snp_flit_t                   snp_send;
  logic                        wb_data_valid;
  logic        [EntryIdxW-1:0] wb_data_idx;
  logic        [EntryIdxW-1:0] wb_query_idx;
  logic        [  BufIdxW-1:0] wb_query_buf;

  logic                        snpdata_valid;
  logic        [ HomeTxnW-1:0] snpdata_home_txn;
  line_state_e                 snpdata_state;
  logic                        snpdata_pass_dirty;
  logic        [ AgentIdW-1:0] snpdata_src;
  logic        [EntryIdxW-1:0] keep_idx;
  logic                        snp_line_set_valid;
  logic        [ HomeTxnW-1:0] snp_line_set_txn;
  logic                        snp_line_set_has_line;
  logic        [  BufIdxW-1:0] snp_line_set_idx;
  logic                        snp_line_clear_valid  [2];
  logic        [ HomeTxnW-1:0] snp_line_clear_txn    [2];
  logic        [LineBytes-1:0] snp_query_keep;

  dhn_snoop #(
      .CFG       (CFG),
      .snp_flit_t(snp_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_snoop (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .slice_id_i          (slice_id_i),
      .poc_job_valid_i     (poc_snoop_job_valid),
      .poc_job_i           (poc_snoop_job),
      .poc_job_ready_o     (poc_snoop_job_ready),
      .bi_job_valid_i      (bi_snoop_job_valid),
      .bi_job_i            (bi_snoop_job),
      .bi_job_ready_o      (bi_snoop_job_ready),
      .poc_done_valid_o    (poc_snoop_done_valid),
      .poc_done_o          (poc_snoop_done),
      .bi_done_valid_o     (bi_snoop_done_valid),
      .bi_done_o           (bi_snoop_done),
      .snp_valid_o         (snp_send_valid),
      .snp_flit_o          (snp_send),
      .snp_ready_i         (snp_send_ready),
      .rsp_valid_i         (snp_rsp_valid),
      .rsp_flit_i          (rsp_in_pop),
      .snpdata_valid_i     (snpdata_valid),
      .snpdata_home_txn_i  (snpdata_home_txn),
      .snpdata_state_i     (snpdata_state),
      .snpdata_pass_dirty_i(snpdata_pass_dirty),
      .snpdata_src_i       (snpdata_src),
      .line_set_valid_o    (snp_line_set_valid),
      .line_set_txn_o      (snp_line_set_txn),
      .line_set_has_line_o (snp_line_set_has_line),
      .line_set_idx_o      (snp_line_set_idx)
  );

  // A job's line is forgotten when its completion goes out
  assign snp_line_clear_valid[0] = poc_snoop_done_valid;
  assign snp_line_clear_txn[0]   = poc_snoop_done.home_txn;
  assign snp_line_clear_valid[1] = bi_snoop_done_valid;
  assign snp_line_clear_txn[1]   = bi_snoop_done.home_txn;

  dhn_dat_in #(
      .CFG       (CFG),
      .dat_flit_t(dat_flit_t)
  ) u_dat_in (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .dat_valid_i         (dat_in_pop_valid),
      .dat_flit_i          (dat_in_pop),
      .dat_ready_o         (dat_in_pop_ready),
      .line_set_valid_i    (snp_line_set_valid),
      .line_set_txn_i      (snp_line_set_txn),
      .line_set_has_line_i (snp_line_set_has_line),
      .line_set_idx_i      (snp_line_set_idx),
      .line_clear_valid_i  (snp_line_clear_valid),
      .line_clear_txn_i    (snp_line_clear_txn),
      .keep_idx_o          (keep_idx),
      .wb_query_idx_o      (wb_query_idx),
      .wb_query_buf_i      (wb_query_buf),
      .snp_query_keep_i    (snp_query_keep),
      .buf_wr_valid_o      (buf_wr_valid[WrDatIn]),
      .buf_wr_ready_i      (buf_wr_ready[WrDatIn]),
      .buf_wr_idx_o        (buf_wr_idx[WrDatIn]),
      .buf_wr_beat_o       (buf_wr_beat[WrDatIn]),
      .buf_wr_mask_o       (buf_wr_mask[WrDatIn]),
      .buf_wr_data_o       (buf_wr_data[WrDatIn]),
      .snpdata_valid_o     (snpdata_valid),
      .snpdata_home_txn_o  (snpdata_home_txn),
      .snpdata_state_o     (snpdata_state),
      .snpdata_pass_dirty_o(snpdata_pass_dirty),
      .snpdata_src_o       (snpdata_src),
      .wb_data_valid_o     (wb_data_valid),
      .wb_data_idx_o       (wb_data_idx)
  );

  dhn_link_tx #(
      .T         (snp_flit_t),
      .MaxCredits(CFG.SnpCredits)
  ) u_snp_tx (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .link_crd_i  (snp_crd_i),
      .send_valid_i(snp_send_valid),
      .send_data_i (snp_send),
      .send_ready_o(snp_send_ready),
      .link_valid_o(snp_valid_o),
      .link_flit_o (snp_flit_o)
  );

  // Far-atomics ALU, on its own gated clock
  logic                                     alu_job_valid;
  alu_job_t                                 alu_job;
  logic                                     alu_job_ready;
  logic                                     alu_done_valid;
  logic      [                HomeTxnW-1:0] alu_done_txn;
  logic                                     alu_dat_valid;
  logic                                     alu_dat_ready;
  dat_flit_t                                alu_dat;
  logic                                     alu_work;
  logic                                     alu_clk;
  logic                                     alu_busy;
  logic      [dhn_pm_pkg::NumUnitGates-1:0] cg_enable;

  dhn_clock_gate u_alu_gate (
      .clk_i    (clk_i),
      .en_i     (cg_enable[0]),
      .test_en_i(test_en_i),
      .clk_o    (alu_clk)
  );

  dhn_atomic_alu #(
      .CFG       (CFG),
      .job_t     (alu_job_t),
      .dat_flit_t(dat_flit_t)
  ) u_atomic_alu (
      .clk_i              (alu_clk),
      .rst_ni             (rst_n),
      .job_valid_i        (alu_job_valid),
      .job_i              (alu_job),
      .job_ready_o        (alu_job_ready),
      .buf_rd_valid_o     (buf_rd_valid[RdAlu]),
      .buf_rd_ready_i     (buf_rd_ready[RdAlu]),
      .buf_rd_idx_o       (buf_rd_idx[RdAlu]),
      .buf_rd_beat_o      (buf_rd_beat[RdAlu]),
      .buf_rd_data_valid_i(buf_rd_data_valid[RdAlu]),
      .buf_rd_data_i      (buf_rd_data[RdAlu]),
      .buf_wr_valid_o     (buf_wr_valid[WrAlu]),
      .buf_wr_ready_i     (buf_wr_ready[WrAlu]),
      .buf_wr_idx_o       (buf_wr_idx[WrAlu]),
      .buf_wr_beat_o      (buf_wr_beat[WrAlu]),
      .buf_wr_mask_o      (buf_wr_mask[WrAlu]),
      .buf_wr_data_o      (buf_wr_data[WrAlu]),
      .done_valid_o       (alu_done_valid),
      .done_home_txn_o    (alu_done_txn),
      .dat_valid_o        (alu_dat_valid),
      .dat_flit_o         (alu_dat),
      .dat_ready_i        (alu_dat_ready),
      .busy_o             (alu_busy)
  );

  // I/O-coherent ports, each on its own gated clock. Their ready signals rise
  // with the first REQ credit, a cycle after the init walk ends.
  io_req_t io_req[NumIoPorts];
  io_rsp_t io_rsp[NumIoPorts];
  logic io_open_q;
  logic [NumIoPorts-1:0] io_work;
  logic [NumIoPorts-1:0] io_line_valid;
  io_line_req_t [NumIoPorts-1:0] io_line;
  logic [NumIoPorts-1:0] io_line_ready;
  logic [NumIoPorts-1:0] io_read_done_valid;
  io_line_done_t [NumIoPorts-1:0] io_read_done;
  logic [NumIoPorts-1:0] io_write_done_valid;
  io_line_done_t [NumIoPorts-1:0] io_write_done;
  logic [NumIoPorts-1:0] io_release_valid;
  logic [NumIoPorts-1:0][IoSlotW-1:0] io_release_slot;
  logic [NumIoPorts-1:0][MaxIoSlots-1:0][LineBytes-1:0] io_strb;
  logic [1:0] io_accept;

  assign io_req[0] = io0_req_i;
  assign io_req[1] = io1_req_i;
  assign io0_rsp_o = io_rsp[0];
  assign io1_rsp_o = io_rsp[1];

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      io_open_q <= 1'b0;
    end else begin
      io_open_q <= init_done;
    end
  end

  for (genvar port = 0; port < NumIoPorts; port++) begin : g_io
    dhn_io_port #(
        .CFG      (CFG),
        .axi_req_t(io_req_t),
        .axi_rsp_t(io_rsp_t)
    ) u_io_port (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .test_en_i         (test_en_i),
        .slice_id_i        (slice_id_i),
        .init_done_i       (init_done),
        .clock_on_i        (cg_enable[1+port]),
        .work_o            (io_work[port]),
        .axi_req_i         (io_req[port]),
        .axi_rsp_o         (io_rsp[port]),
        .rsv_req_o         (io_rsv_req[port]),
        .rsv_gnt_i         (io_rsv_gnt[port]),
        .rsv_idx_i         (io_rsv_idx[port]),
        .wr_valid_o        (buf_wr_valid[WrIo+port]),
        .wr_ready_i        (buf_wr_ready[WrIo+port]),
        .wr_idx_o          (buf_wr_idx[WrIo+port]),
        .wr_beat_o         (buf_wr_beat[WrIo+port]),
        .wr_mask_o         (buf_wr_mask[WrIo+port]),
        .wr_data_o         (buf_wr_data[WrIo+port]),
        .rd_valid_o        (buf_rd_valid[RdIo+port]),
        .rd_ready_i        (buf_rd_ready[RdIo+port]),
        .rd_idx_o          (buf_rd_idx[RdIo+port]),
        .rd_beat_o         (buf_rd_beat[RdIo+port]),
        .rd_data_i         (buf_rd_data[RdIo+port]),
        .free_valid_o      (buf_free_valid[FreeIo+2*port+:2]),
        .free_idx_o        (buf_free_idx[FreeIo+2*port+:2]),
        .line_req_valid_o  (io_line_valid[port]),
        .line_req_o        (io_line[port]),
        .line_req_ready_i  (io_line_ready[port]),
        .read_done_valid_i (io_read_done_valid[port]),
        .read_done_i       (io_read_done[port]),
        .write_done_valid_i(io_write_done_valid[port]),
        .write_done_i      (io_write_done[port]),
        .release_valid_o   (io_release_valid[port]),
        .release_slot_o    (io_release_slot[port]),
        .strb_o            (io_strb[port])
    );
  end

  // POC
  logic      poc_rsp_valid;
  logic      poc_rsp_ready;
  rsp_flit_t poc_rsp;
  logic      dat_job_valid;
  dat_job_t  dat_job;
  logic      dat_job_ready;

  dhn_poc #(
      .CFG       (CFG),
      .req_flit_t(req_flit_t),
      .rsp_flit_t(rsp_flit_t)
  ) u_poc (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .alloc_valid_i        (alloc_valid),
      .alloc_flit_i         (alloc_flit),
      .alloc_ready_o        (alloc_ready),
      .io_req_valid_i       (io_line_valid),
      .io_req_i             (io_line),
      .io_req_ready_o       (io_line_ready),
      .io_accept_o          (io_accept),
      .io_read_done_valid_o (io_read_done_valid),
      .io_read_done_o       (io_read_done),
      .io_write_done_valid_o(io_write_done_valid),
      .io_write_done_o      (io_write_done),
      .io_release_valid_i   (io_release_valid),
      .io_release_slot_i    (io_release_slot),
      .io_strb_i            (io_strb),
      .keep_idx_i           (keep_idx),
      .keep_mask_o          (snp_query_keep),
      .region_line_o        (region_line[1]),
      .region_hit_i         (region_hit),
      .bi_valid_i           (bi_valid),
      .bi_line_i            (bi_line),
      .bank_ready_i         (bank_ready),
      .bi_new_valid_i       (bi_new_valid),
      .bi_new_idx_i         (bi_new_idx),
      .bi_new_line_i        (bi_new_line),
      .bi_done_valid_i      (bi_done_valid),
      .bi_done_idx_i        (bi_done_idx),
      .buf_rsv_req_o        (poc_buf_rsv_req),
      .buf_rsv_gnt_i        (poc_buf_rsv_gnt),
      .buf_rsv_idx_i        (poc_buf_rsv_idx),
      .buf_free_valid_o     (poc_buf_free_valid),
      .buf_free_idx_o       (poc_buf_free_idx),
      .op_valid_o           (op_valid),
      .op_o                 (op),
      .op_ready_i           (op_ready),
      .lock_valid_i         (lock_valid),
      .lock_set_i           (lock_set),
      .result_valid_i       (result_valid),
      .result_i             (result),
      .excl_set_i           (excl_set),
      .excl_ways_o          (excl_ways),
      .snoop_job_valid_o    (poc_snoop_job_valid),
      .snoop_job_o          (poc_snoop_job),
      .snoop_job_ready_i    (poc_snoop_job_ready),
      .snoop_done_valid_i   (poc_snoop_done_valid),
      .snoop_done_i         (poc_snoop_done),
      .mem_job_valid_o      (poc_mem_job_valid),
      .mem_job_o            (poc_mem_job),
      .mem_job_ready_i      (poc_mem_job_ready),
      .late_handoff_valid_o (late_handoff_valid),
      .late_handoff_o       (late_handoff),
      .mem_done_valid_i     (poc_mem_done_valid),
      .mem_done_i           (poc_mem_done),
      .direct_sent_i        (direct_sent),
      .direct_sent_handoff_i(direct_sent_handoff),
      .direct_sent_line_i   (direct_sent_line),
      .direct_slot_valid_o  (direct_slot_valid),
      .direct_slot_o        (direct_slot),
      .dat_job_valid_o      (dat_job_valid),
      .dat_job_o            (dat_job),
      .dat_job_ready_i      (dat_job_ready),
      .rsp_valid_o          (poc_rsp_valid),
      .rsp_flit_o           (poc_rsp),
      .rsp_ready_i          (poc_rsp_ready),
      .compack_valid_i      (compack_valid),
      .compack_home_txn_i   (rsp_in_pop.home_txn),
      .wb_data_valid_i      (wb_data_valid),
      .wb_data_idx_i        (wb_data_idx),
      .wb_query_idx_i       (wb_query_idx),
      .wb_query_buf_o       (wb_query_buf),
      .alu_job_valid_o      (alu_job_valid),
      .alu_job_o            (alu_job),
      .alu_job_ready_i      (alu_job_ready),
      .alu_done_valid_i     (alu_done_valid),
      .alu_done_txn_i       (alu_done_txn),
      .alu_sent_valid_i     (alu_dat_valid && alu_dat_ready),
      .alu_sent_txn_i       (alu_dat.home_txn),
      .alu_work_o           (alu_work),
      .mem_done_line_o      (poc_mem_done_line)
  );


  // RSP out: ingress and POC share the link
  logic            rsp_send_valid;
  logic            rsp_send_ready;
  rsp_flit_t       rsp_send;
  logic      [1:0] rsp_req;
  logic      [1:0] rsp_gnt;
  logic            rsp_gnt_idx;
  logic            rsp_any;

  assign rsp_req = {poc_rsp_valid, ingress_rsp_valid};

  dhn_rr_arb #(
      .N(2)
  ) u_rsp_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (rsp_req),
      .advance_i(rsp_send_valid && rsp_send_ready),
      .gnt_o    (rsp_gnt),
      .gnt_idx_o(rsp_gnt_idx),
      .valid_o  (rsp_any)
  );

  assign rsp_send_valid = rsp_any;
  assign rsp_send = rsp_gnt_idx ? poc_rsp : ingress_rsp;
  assign ingress_rsp_ready = rsp_send_ready && rsp_gnt[0];
  assign poc_rsp_ready = rsp_send_ready && rsp_gnt[1];

  dhn_link_tx #(
      .T         (rsp_flit_t),
      .MaxCredits(CFG.RspCredits)
  ) u_rsp_tx (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .link_crd_i  (rsp_out_crd_i),
      .send_valid_i(rsp_send_valid),
      .send_data_i (rsp_send),
      .send_ready_o(rsp_send_ready),
      .link_valid_o(rsp_out_valid_o),
      .link_flit_o (rsp_out_flit_o)
  );

  // DAT out, shared by the egress and the ALU's AtomicData
  logic            dat_send_valid;
  logic            dat_send_ready;
  dat_flit_t       dat_send;
  // Egress flits and the arbitration
  logic            egress_valid;
  logic            egress_ready;
  dat_flit_t       egress_flit;
  logic      [1:0] dat_req;
  logic      [1:0] dat_gnt;
  logic            dat_gnt_idx;
  logic            dat_any;

  dhn_dat_egress #(
      .CFG       (CFG),
      .dat_flit_t(dat_flit_t)
  ) u_dat_egress (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .job_valid_i        (dat_job_valid),
      .job_i              (dat_job),
      .job_ready_o        (dat_job_ready),
      .mem_job_valid_i    (handoff_dat_job_valid),
      .mem_job_i          (handoff_dat_job),
      .mem_job_ready_o    (handoff_dat_job_ready),
      .buf_rd_valid_o     (buf_rd_valid[RdEgress]),
      .buf_rd_ready_i     (buf_rd_ready[RdEgress]),
      .buf_rd_idx_o       (buf_rd_idx[RdEgress]),
      .buf_rd_beat_o      (buf_rd_beat[RdEgress]),
      .buf_rd_data_valid_i(buf_rd_data_valid[RdEgress]),
      .buf_rd_data_i      (buf_rd_data[RdEgress]),
      .free_valid_o       (egress_free_valid),
      .free_idx_o         (egress_free_idx),
      .dat_valid_o        (egress_valid),
      .dat_flit_o         (egress_flit),
      .dat_ready_i        (egress_ready)
  );

  assign dat_req = {alu_dat_valid, egress_valid};

  dhn_rr_arb #(
      .N(2)
  ) u_dat_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (dat_req),
      .advance_i(dat_send_valid && dat_send_ready),
      .gnt_o    (dat_gnt),
      .gnt_idx_o(dat_gnt_idx),
      .valid_o  (dat_any)
  );

  assign dat_send_valid = dat_any;
  assign dat_send = dat_gnt_idx ? alu_dat : egress_flit;
  assign egress_ready = dat_send_ready && dat_gnt[0];
  assign alu_dat_ready = dat_send_ready && dat_gnt[1];

  dhn_link_tx #(
      .T         (dat_flit_t),
      .MaxCredits(CFG.DatCredits)
  ) u_dat_tx (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .link_crd_i  (dat_out_crd_i),
      .send_valid_i(dat_send_valid),
      .send_data_i (dat_send),
      .send_ready_o(dat_send_ready),
      .link_valid_o(dat_out_valid_o),
      .link_flit_o (dat_out_flit_o)
  );

  // Power and maintenance
  logic       [dhn_pm_pkg::NumAcceptPorts-1:0] accept_valid;
  req_class_e                                  accept_class  [dhn_pm_pkg::NumAcceptPorts];
  logic       [dhn_pm_pkg::NumMemErrPorts-1:0] mem_err_valid;
  logic       [dhn_pm_pkg::NumMemErrPorts-1:0] mem_err_write;
  resp_err_e                                   mem_err_resp  [dhn_pm_pkg::NumMemErrPorts];
  logic       [                     LineW-1:0] mem_err_line  [dhn_pm_pkg::NumMemErrPorts];
  logic       [  dhn_pm_pkg::NumUnitGates-1:0] cg_work;

  // Requests are counted by class where the POC accepts them
  assign accept_valid = {io_accept, alloc_valid && alloc_ready};
  assign accept_class[0] = req_class(alloc_flit.op);
  assign accept_class[1] = ClassIoRead;
  assign accept_class[2] = ClassIoWrite;

  // The POC presents an ALU job no earlier than the cycle after it reports the
  // work, so the gate is open for the job's first cycle
  // The port gates are held open in the cycle the ports open, so that their
  // ready signals rise with the first REQ credit
  assign cg_work = {io_work | {NumIoPorts{init_done && !io_open_q}}, alu_work || alu_busy};

  // A handed-off read's error never comes in the same cycle as a POC one
  assign mem_err_valid[0] = handoff_err_valid
      || (poc_mem_done_valid && (poc_mem_done.err inside {RespSlvErr, RespDecErr}));
  assign mem_err_write[0] = !handoff_err_valid && poc_mem_done.write;
  assign mem_err_resp[0] = handoff_err_valid ? handoff_err : poc_mem_done.err;
  assign mem_err_line[0] = handoff_err_valid ? handoff_err_line : poc_mem_done_line;
  assign mem_err_valid[1] = wb_err_valid;
  assign mem_err_write[1] = 1'b1;
  assign mem_err_resp[1] = wb_err_resp;
  assign mem_err_line[1] = wb_err_line;

  dhn_pm #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_pm (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .test_en_i(test_en_i),
      .slice_id_i(slice_id_i),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .irq_o(irq_o),
      .walk_valid_o(walk_valid),
      .walk_o(walk),
      .walk_ready_i(walk_ready),
      .walk_done_valid_i(walk_done_valid),
      .walk_done_set_i(walk_done_set),
      .walk_done_remaining_i(walk_done_remaining),
      .walk_done_held_i(walk_done_held),
      .walk_done_damaged_i(walk_done_damaged),
      .queue_slots_i(lock_valid[NumLocks-1-:CFG.NumBanks*CFG.WriteQueueDepth]),
      .bi_valid_i(bi_valid),
      .bi_free_i(bi_free),
      .bi_wake_i(bi_wake),
      .bi_clk_o(bi_clk),
      .init_done_o(init_done),
      .way_enable_o(way_enable),
      .way_draining_o(way_draining),
      .way_power_off_o(way_power_off_o),
      .way_power_good_i(way_power_good_i),
      .skip_disable_o(skip_disable),
      .inject_valid_o(inject_valid),
      .inject_wide_o(inject_wide),
      .inject_double_o(inject_double),
      .inject_done_i(inject_done),
      .ecc_event_i(ecc_event),
      .pipe_event_i(pipe_event),
      .entry_alloc_i(entry_alloc),
      .entry_free_i(entry_free),
      .accept_valid_i(accept_valid),
      .accept_class_i(accept_class),
      .no_pipe_i('0),
      .snoop_sent_i(snp_send_valid && snp_send_ready),
      .retry_ack_i(ingress_rsp_valid && ingress_rsp_ready && (ingress_rsp.op == RspRetryAck)),
      .credit_grant_i(ingress_rsp_valid && ingress_rsp_ready && (ingress_rsp.op == RspPCrdGrant)),
      .bi_alloc_i(bi_alloc_valid),
      .dat_out_i(dat_send_valid && dat_send_ready),
      .mem_read_i(mem_req_o.ar_valid && mem_rsp_i.ar_ready),
      .mem_write_i(mem_req_o.aw_valid && mem_rsp_i.aw_ready),
      .mem_err_valid_i(mem_err_valid),
      .mem_err_write_i(mem_err_write),
      .mem_err_resp_i(mem_err_resp),
      .mem_err_line_i(mem_err_line),
      .cg_work_i(cg_work),
      .cg_enable_o(cg_enable)
  );

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_n);

  // The ALU must be clocked in every cycle it has work
  a_alu_job_clocked: assert property (alu_job_valid |-> cg_enable[0] || test_en_i);
  a_alu_busy_clocked: assert property (alu_busy |-> cg_enable[0] || test_en_i);
  a_handoff_err_alone: assert property (handoff_err_valid |-> !poc_mem_done_valid);
  // verilog_format: on
`endif

endmodule
