// DAT-in router: writes SnpRespData and WbData beats into their buffer lines.
//
// A flit popped from the DAT-in link looks up its buffer line (in our own copy
// of the snoop jobs' lines for SnpRespData, from the POC for WbData) and waits
// in one register until its bank takes the write, holding back the link FIFO
// meanwhile. Once both beats of a response are written, in whichever order
// they came, we tell the snoop engine or the POC.
module dhn_dat_in #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type dat_flit_t = dhn_pkg::dat_flit_t,
    localparam int unsigned IdxW = dhn_pkg::BufIdxW,
    localparam int unsigned BeatW = dhn_pkg::FlitW,
    localparam int unsigned MaskW = dhn_pkg::FlitBytes
) (
    input logic clk_i,
    input logic rst_ni,

    // DAT in
    input  logic      dat_valid_i,
    input  dat_flit_t dat_flit_i,
    output logic      dat_ready_o,

    // Snoop jobs' buffer lines, set as a job starts and cleared as it ends
    input logic                         line_set_valid_i,
    input logic [dhn_pkg::HomeTxnW-1:0] line_set_txn_i,
    input logic                         line_set_has_line_i,
    input logic [             IdxW-1:0] line_set_idx_i,
    input logic                         line_clear_valid_i [2],
    input logic [dhn_pkg::HomeTxnW-1:0] line_clear_txn_i   [2],

    // Buffer line lookups
    output logic [dhn_pkg::PocIdxW-1:0] keep_idx_o,
    output logic [dhn_pkg::PocIdxW-1:0] wb_query_idx_o,
    input  logic [            IdxW-1:0] wb_query_buf_i,

    // Bytes of the line that a partial I/O write owns, by POC entry
    input logic [dhn_pkg::LineBytes-1:0] snp_query_keep_i,

    // Data buffer write port
    output logic             buf_wr_valid_o,
    input  logic             buf_wr_ready_i,
    output logic [ IdxW-1:0] buf_wr_idx_o,
    output logic             buf_wr_beat_o,
    output logic [MaskW-1:0] buf_wr_mask_o,
    output logic [BeatW-1:0] buf_wr_data_o,

    // Arrival of a whole line
    output logic                                         snpdata_valid_o,
    output logic                 [dhn_pkg::HomeTxnW-1:0] snpdata_home_txn_o,
    output dhn_pkg::line_state_e                         snpdata_state_o,
    output logic                                         snpdata_pass_dirty_o,
    output logic                 [dhn_pkg::AgentIdW-1:0] snpdata_src_o,
    output logic                                         wb_data_valid_o,
    output logic                 [ dhn_pkg::PocIdxW-1:0] wb_data_idx_o
);

  import dhn_pkg::*;

  localparam int unsigned Slots = CFG.PocEntries + CFG.BiEntries;
  localparam int unsigned SlotW = $clog2(Slots);

  // POC transactions take the low slots, BI transactions follow them
  function automatic logic [SlotW-1:0] slot_of(logic [HomeTxnW-1:0] home_txn);
    return (32'(home_txn) >= BiTxnBase) ? SlotW'(32'(home_txn) - BiTxnBase + CFG.PocEntries) :
        SlotW'(home_txn);
  endfunction

  typedef struct packed {
    logic                writeback;
    logic [SlotW-1:0]    slot;
    logic                has_line;
    logic [IdxW-1:0]     idx;
    logic                beat;
    logic [MaskW-1:0]    mask;
    logic [HomeTxnW-1:0] home_txn;
    line_state_e         state;
    logic                pass_dirty;
    logic [AgentIdW-1:0] src;
    logic [BeatW-1:0]    data;
  } stage_t;

  // Lines of the snoop jobs, by slot. A job starts well before any answer to
  // its snoops can arrive, and ends only after the last one.
  logic [Slots-1:0] line_valid_q;
  logic [IdxW-1:0] line_idx_q[Slots];

  for (genvar slot = 0; slot < Slots; slot++) begin : g_line
    logic set;
    logic clear;

    assign set = line_set_valid_i && (slot_of(line_set_txn_i) == SlotW'(slot));
    assign clear = (line_clear_valid_i[0] && (slot_of(
        line_clear_txn_i[0]
    ) == SlotW'(slot))) || (line_clear_valid_i[1] && (slot_of(
        line_clear_txn_i[1]
    ) == SlotW'(slot)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_valid_q[slot] <= 1'b0;
        line_idx_q[slot]   <= '0;
      end else if (set) begin
        line_valid_q[slot] <= line_set_has_line_i;
        line_idx_q[slot]   <= line_set_idx_i;
      end else if (clear) begin
        line_valid_q[slot] <= 1'b0;
      end
    end
  end

  // Line lookup
  logic writeback;
  stage_t incoming;
  logic snp_has_line;
  logic [IdxW-1:0] snp_line_idx;

  always_comb begin
    snp_has_line = 1'b0;
    snp_line_idx = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (slot_of(dat_flit_i.home_txn) == SlotW'(slot)) begin
        snp_has_line = line_valid_q[slot];
        snp_line_idx = line_idx_q[slot];
      end
    end
  end

  assign writeback = dat_flit_i.op == DatWbData;
  assign keep_idx_o = PocIdxW'(dat_flit_i.home_txn);
  assign wb_query_idx_o = PocIdxW'(dat_flit_i.home_txn);

  // Snoop data never lands on the bytes of a partial I/O write
  logic [LineBytes-1:0] keep;

  assign keep = (!writeback && 32'(dat_flit_i.home_txn) < CFG.PocEntries) ? snp_query_keep_i : '0;

  always_comb begin
    incoming.writeback = writeback;
    incoming.slot = slot_of(dat_flit_i.home_txn);
    incoming.has_line = writeback || snp_has_line;
    incoming.idx = writeback ? wb_query_buf_i : snp_line_idx;
    incoming.beat = dat_flit_i.beat;
    incoming.mask = ~keep[dat_flit_i.beat*MaskW+:MaskW];
    incoming.home_txn = dat_flit_i.home_txn;
    incoming.state = dat_flit_i.state;
    incoming.pass_dirty = dat_flit_i.pass_dirty;
    incoming.src = dat_flit_i.node;
    incoming.data = dat_flit_i.data;
  end

  // Write stage. A SnpRespData whose job reserved no line is a protocol error,
  // and we drop it rather than write over a line that may belong to another
  // transaction.
  logic   stage_valid_q;
  stage_t stage_q;
  logic   stage_done;

  assign buf_wr_valid_o = stage_valid_q && stage_q.has_line;
  assign buf_wr_idx_o = stage_q.idx;
  assign buf_wr_beat_o = stage_q.beat;
  assign buf_wr_mask_o = stage_q.mask;
  assign buf_wr_data_o = stage_q.data;
  assign stage_done = stage_valid_q && (!stage_q.has_line || buf_wr_ready_i);
  assign dat_ready_o = !stage_valid_q || stage_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else if (dat_ready_o) begin
      stage_valid_q <= dat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_valid_i && dat_ready_o) begin
      stage_q <= incoming;
    end
  end

  // Beats written so far. WbData and SnpRespData count apart, since their
  // home transactions overlap.
  logic [Slots-1:0] snp_half_q;
  logic [CFG.PocEntries-1:0] wb_half_q;
  logic [Slots-1:0] slot_onehot;
  logic half_in;
  logic arrive;

  assign slot_onehot = Slots'(1) << stage_q.slot;
  assign half_in = stage_q.writeback ? |(wb_half_q & slot_onehot[CFG.PocEntries-1:0]) :
      |(snp_half_q & slot_onehot);
  assign arrive = stage_done && half_in;

  // Each written beat toggles its bit, so a second beat clears it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_half_q <= '0;
      wb_half_q  <= '0;
    end else begin
      snp_half_q <= snp_half_q ^ (stage_done && !stage_q.writeback ? slot_onehot : '0);
      wb_half_q <= wb_half_q
          ^ (stage_done && stage_q.writeback ? slot_onehot[CFG.PocEntries-1:0] : '0);
    end
  end

  // Line arrival, a cycle after the second beat is written
  logic snpdata_valid_q;
  logic wb_data_valid_q;
  logic [HomeTxnW-1:0] arrive_txn_q;
  line_state_e arrive_state_q;
  logic arrive_dirty_q;
  logic [AgentIdW-1:0] arrive_src_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snpdata_valid_q <= 1'b0;
      wb_data_valid_q <= 1'b0;
    end else begin
      snpdata_valid_q <= arrive && !stage_q.writeback;
      wb_data_valid_q <= arrive && stage_q.writeback;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive) begin
      arrive_txn_q   <= stage_q.home_txn;
      arrive_state_q <= stage_q.state;
      arrive_dirty_q <= stage_q.pass_dirty;
      arrive_src_q   <= stage_q.src;
    end
  end

  assign snpdata_valid_o = snpdata_valid_q;
  assign snpdata_home_txn_o = arrive_txn_q;
  assign snpdata_state_o = arrive_state_q;
  assign snpdata_pass_dirty_o = arrive_dirty_q;
  assign snpdata_src_o = arrive_src_q;
  assign wb_data_valid_o = wb_data_valid_q;
  assign wb_data_idx_o = PocIdxW'(arrive_txn_q);

  // Unused flit fields
  logic unused_flit;

  assign unused_flit = ^{dat_flit_i.txn, dat_flit_i.err};

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // The two beats of a response go to different banks. WbData and
  // SnpRespData of one home transaction are tracked apart.
  logic [Slots-1:0] first_beat_q[2];
  always_ff @(posedge clk_i) begin
    if (stage_done && !half_in) first_beat_q[stage_q.writeback][stage_q.slot] <= stage_q.beat;
  end

  a_dat_op: assert property (dat_valid_i
    |-> dat_flit_i.op inside {DatSnpRespData, DatWbData});
  a_dat_src: assert property (dat_valid_i |-> 32'(dat_flit_i.node) < CFG.NumAgents);
  a_wb_txn: assert property (dat_valid_i && dat_flit_i.op == DatWbData
    |-> 32'(dat_flit_i.home_txn) < CFG.PocEntries);
  a_snp_line: assert property (dat_valid_i && dat_flit_i.op == DatSnpRespData
    |-> snp_has_line);
  a_set_apart: assert property (line_set_valid_i |-> !(line_clear_valid_i[0]
      && line_clear_txn_i[0] == line_set_txn_i) && !(line_clear_valid_i[1]
      && line_clear_txn_i[1] == line_set_txn_i));
  a_beat_pair: assert property (stage_done && half_in
    |-> first_beat_q[stage_q.writeback][stage_q.slot] != stage_q.beat);
  a_snp_txn: assert property (dat_valid_i && dat_flit_i.op == DatSnpRespData
    |-> 32'(dat_flit_i.home_txn) < CFG.PocEntries || (32'(dat_flit_i.home_txn) >= BiTxnBase
        && 32'(dat_flit_i.home_txn) < BiTxnBase + CFG.BiEntries));
  a_dat_stable: assert property (dat_valid_i && !dat_ready_o
    |=> dat_valid_i && $stable(dat_flit_i));
  a_wr_stable: assert property (buf_wr_valid_o && !buf_wr_ready_i
    |=> buf_wr_valid_o && $stable(buf_wr_idx_o) && $stable(buf_wr_beat_o)
        && $stable(buf_wr_data_o));
  a_wr_range: assert property (buf_wr_valid_o |-> 32'(buf_wr_idx_o) < CFG.BufLines);
  // verilog_format: on
`endif

endmodule
