// dhn_data_buffer reservations with free requests and frees of held lines
module dhn_buffer_formal #(
    parameter  int unsigned Lines = 4,
    localparam int unsigned IdxW  = dhn_pkg::BufIdxW
) (
    input logic                 clk_i,
    input logic                 agent_rsv_req_i,
    input logic                 bi_rsv_req_i,
    input logic [1:0]           io_rsv_req_i,
    input logic                 ahead_take_i,
    input logic [2:0]           free_valid_i,
    input logic [2:0][IdxW-1:0] free_idx_i
);

  function automatic dhn_pkg::dhn_cfg_t small_cfg();
    dhn_pkg::dhn_cfg_t cfg;
    cfg = dhn_pkg::DhnFullCfg;
    cfg.BufLines = Lines;
    cfg.AgentBufFloor = 1;
    return cfg;
  endfunction

  localparam dhn_pkg::dhn_cfg_t Cfg = small_cfg();
  localparam int unsigned CountW = $clog2(Lines + 1);

  // Reset in the first cycle only
  logic rst_nq = 1'b0;
  always_ff @(posedge clk_i) rst_nq <= 1'b1;

  logic agent_gnt;
  logic [IdxW-1:0] agent_idx;
  logic ahead_valid;
  logic [IdxW-1:0] ahead_idx;
  logic bi_gnt;
  logic [IdxW-1:0] bi_idx;
  logic [1:0] io_gnt;
  logic [1:0][IdxW-1:0] io_idx;
  logic [CountW-1:0] unreserved;
  logic [1:0] wr_ready;
  logic [1:0] rd_ready;
  logic [1:0] rd_data_valid;
  logic [1:0][dhn_pkg::FlitW-1:0] rd_data;

  dhn_data_buffer #(
      .CFG(Cfg)
  ) u_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_nq),
      .agent_rsv_req_i(agent_rsv_req_i),
      .agent_rsv_gnt_o(agent_gnt),
      .agent_rsv_idx_o(agent_idx),
      .ahead_valid_o  (ahead_valid),
      .ahead_idx_o    (ahead_idx),
      .ahead_take_i   (ahead_take_i && ahead_valid),
      .bi_rsv_req_i   (bi_rsv_req_i),
      .bi_rsv_gnt_o   (bi_gnt),
      .bi_rsv_idx_o   (bi_idx),
      .io_rsv_req_i   (io_rsv_req_i),
      .io_rsv_gnt_o   (io_gnt),
      .io_rsv_idx_o   (io_idx),
      .unreserved_o   (unreserved),
      .free_valid_i   (free_valid_i),
      .free_idx_i     (free_idx_i),
      .wr_valid_i     ('0),
      .wr_ready_o     (wr_ready),
      .wr_idx_i       ('0),
      .wr_beat_i      ('0),
      .wr_mask_i      ('0),
      .wr_data_i      ('0),
      .rd_valid_i     ('0),
      .rd_ready_o     (rd_ready),
      .rd_idx_i       ('0),
      .rd_beat_i      ('0),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_o      (rd_data)
  );

  dhn_buffer_check #(
      .Lines(Lines)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_nq),
      .agent_offer_i(agent_gnt),
      .agent_take_i (agent_gnt && agent_rsv_req_i),
      .agent_idx_i  (agent_idx),
      .ahead_load_i (u_buffer.ahead_load),
      .ahead_idx_i  (u_buffer.second_idx),
      .bi_take_i    (bi_gnt),
      .bi_idx_i     (bi_idx),
      .io_offer_i   (io_gnt),
      .io_take_i    (io_gnt & io_rsv_req_i),
      .io_idx_i     (io_idx),
      .unreserved_o (unreserved),
      .free_valid_i (free_valid_i),
      .free_idx_i   (free_idx_i),
      .free_now_i   (u_buffer.free_now),
      .stage_valid_i(u_buffer.stage_now)
  );

  // Environment: only held lines are freed, each on one port
  for (genvar port = 0; port < 3; port++) begin : g_free
    // verilog_format: off
    m_free_held: assume property (@(posedge clk_i)
      !free_valid_i[port] || (32'(free_idx_i[port]) < Lines && u_check.held_q[free_idx_i[port]]
          && !(ahead_valid && ahead_idx == free_idx_i[port])));
    // verilog_format: on
    for (genvar other = 0; other < port; other++) begin : g_other
      // verilog_format: off
      m_free_once: assume property (@(posedge clk_i)
        !(free_valid_i[port] && free_valid_i[other]) || free_idx_i[port] != free_idx_i[other]);
      // verilog_format: on
    end
  end

endmodule
