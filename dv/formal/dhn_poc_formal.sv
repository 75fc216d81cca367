// dhn_poc_store with four entries, two BI entries and lines kept to LineBits bits
module dhn_poc_formal #(
    parameter int unsigned Entries = 4,
    parameter int unsigned BiEntries = 2,
    parameter int unsigned LineBits = 1,
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned WayW = dhn_pkg::WayIdxW,
    localparam int unsigned BiW = dhn_pkg::BiIdxW
) (
    input logic                            clk_i,
    input logic                            alloc_fire_i,
    input logic             [LineBits-1:0] alloc_line_i,
    input dhn_pkg::req_op_e                alloc_op_i,
    input logic                            bi_new_valid_i,
    input logic             [     BiW-1:0] bi_new_idx_i,
    input logic             [LineBits-1:0] bi_new_line_i,
    input logic                            bi_done_valid_i,
    input logic             [     BiW-1:0] bi_done_idx_i,
    input logic             [ Entries-1:0] result_record_i,
    input logic                            result_entry_freed_i,
    input logic                            result_broadcast_i,
    input logic                            result_dir_hit_i,
    input logic             [    WayW-1:0] result_way_i,
    input logic             [ Entries-1:0] finish_i,
    input logic                            handoff_i,
    input logic                            ack_valid_i,
    input logic                            ack_slot_i,
    input logic             [ Entries-1:0] wants_lookup_i,
    input logic                            lookup_hit_i
);

  function automatic dhn_pkg::dhn_cfg_t small_cfg();
    dhn_pkg::dhn_cfg_t cfg;
    cfg = dhn_pkg::DhnFullCfg;
    cfg.PocEntries = Entries;
    cfg.BiEntries = BiEntries;
    cfg.IoReservedEntries = 1;
    return cfg;
  endfunction

  localparam dhn_pkg::dhn_cfg_t Cfg = small_cfg();
  localparam int unsigned IdxW = dhn_pkg::clog2_min1(Entries);
  localparam int unsigned SetW = dhn_pkg::set_w(Cfg);
  localparam int unsigned Slots = 2;

  // Reset in the first cycle only
  logic rst_nq = 1'b0;
  always_ff @(posedge clk_i) rst_nq <= 1'b1;

  logic spare_valid;
  logic [IdxW-1:0] spare_idx;
  logic [Entries-1:0] alloc_onehot;
  logic alloc_awake;
  logic alloc_bi_hit;
  logic retire_fire;
  logic [IdxW-1:0] retire_idx;
  logic [Entries-1:0] retire_onehot;
  logic handoff;
  logic handoff_next_valid;
  logic [IdxW-1:0] handoff_next;
  logic handoff_tail;
  logic [LineW-1:0] retire_line;
  logic retire_way_valid;
  logic [WayW-1:0] retire_way;
  logic [Entries-1:0] entry_valid;
  logic [Entries-1:0][LineW-1:0] entry_line;
  logic [Entries-1:0][SetW-1:0] entry_set;
  logic [Entries-1:0] entry_way_valid;
  logic [Entries-1:0][WayW-1:0] entry_way;
  dhn_pkg::req_op_e [Entries-1:0] entry_op;
  logic [Entries-1:0][dhn_pkg::AgentIdW-1:0] entry_src;
  logic [Entries-1:0][dhn_pkg::TxnW-1:0] entry_txn;
  logic [Entries-1:0] prev_valid;
  logic [Entries-1:0] bi_head;
  logic [Entries-1:0] chain_wake;
  logic [Entries-1:0] wait_event;
  logic [Entries-1:0] lookup_apply;
  logic [LineW-1:0] lookup_line;
  logic lookup_hit;
  logic [LineW-1:0] mem_done_line;

  // BI tracker
  logic [BiEntries-1:0] bi_valid_q;
  logic [LineW-1:0] bi_line_q[BiEntries];

  // Entries that finished, and entries waiting only for their CompAck
  logic [Entries-1:0] done_q;
  logic [Entries-1:0] head;

  assign head = entry_valid & ~prev_valid & ~bi_head;

  // CompAck slots. A retiring entry may hand its chain place to one, and its
  // CompAck frees the slot and wakes the next entry.
  logic [Slots-1:0] slot_valid_q;
  logic [Slots-1:0][LineW-1:0] slot_line_q;
  logic [Slots-1:0] slot_next_valid_q;
  logic [Slots-1:0][IdxW-1:0] slot_next_q;
  logic [Slots-1:0] slot_behind;
  logic free_slot;
  logic behind_slot;
  logic behind_which;
  logic ack;
  logic wake_valid;
  logic [IdxW-1:0] wake_idx;

  // Lines, requester and txn are narrowed or tied off here rather than by
  // assumptions, so that their unused register bits are constants
  dhn_poc_store #(
      .CFG(Cfg)
  ) u_store (
      .clk_i               (clk_i),
      .rst_ni              (rst_nq),
      .spare_valid_o       (spare_valid),
      .spare_idx_o         (spare_idx),
      .alloc_fire_i        (alloc_fire_i),
      .alloc_line_i        (LineW'(alloc_line_i)),
      .alloc_op_i          (alloc_op_i),
      .alloc_src_i         ('0),
      .alloc_txn_i         ('0),
      .alloc_onehot_o      (alloc_onehot),
      .alloc_awake_o       (alloc_awake),
      .alloc_bi_hit_o      (alloc_bi_hit),
      .alloc_behind_slot_i (behind_slot),
      .bi_valid_i          (bi_valid_q),
      .bi_line_i           (bi_line_q),
      .bi_new_valid_i      (bi_new_valid_i),
      .bi_new_idx_i        (bi_new_idx_i),
      .bi_new_line_i       (LineW'(bi_new_line_i)),
      .bi_done_valid_i     (bi_done_valid_i),
      .bi_done_idx_i       (bi_done_idx_i),
      .result_record_i     (result_record_i),
      .result_entry_freed_i(result_entry_freed_i),
      .result_broadcast_i  (result_broadcast_i),
      .result_dir_hit_i    (result_dir_hit_i),
      .result_way_i        (result_way_i),
      .done_i              (done_q),
      .retire_fire_o       (retire_fire),
      .retire_idx_o        (retire_idx),
      .retire_onehot_o     (retire_onehot),
      .handoff_i           (handoff),
      .handoff_next_valid_o(handoff_next_valid),
      .handoff_next_o      (handoff_next),
      .handoff_tail_o      (handoff_tail),
      .retire_line_o       (retire_line),
      .retire_way_valid_o  (retire_way_valid),
      .retire_way_o        (retire_way),
      .slot_wake_valid_i   (wake_valid),
      .slot_wake_idx_i     (wake_idx),
      .slot_freed_valid_i  (1'b0),
      .slot_freed_set_i    ('0),
      .entry_valid_o       (entry_valid),
      .entry_line_o        (entry_line),
      .entry_set_o         (entry_set),
      .entry_way_valid_o   (entry_way_valid),
      .entry_way_o         (entry_way),
      .entry_op_o          (entry_op),
      .entry_src_o         (entry_src),
      .entry_txn_o         (entry_txn),
      .prev_valid_o        (prev_valid),
      .bi_head_o           (bi_head),
      .chain_wake_o        (chain_wake),
      .wait_event_o        (wait_event),
      .wants_lookup_i      (wants_lookup_i),
      .lookup_apply_o      (lookup_apply),
      .lookup_line_o       (lookup_line),
      .lookup_hit_i        (lookup_hit_i),
      .lookup_hit_o        (lookup_hit),
      .mem_done_idx_i      ('0),
      .mem_done_line_o     (mem_done_line)
  );

  dhn_poc_check #(
      .N    (Entries),
      .BiN  (BiEntries),
      .SlotN(Slots)
  ) u_check (
      .clk_i            (clk_i),
      .rst_ni           (rst_nq),
      .entry_valid_o    (entry_valid),
      .entry_line_o     (entry_line),
      .prev_valid_o     (prev_valid),
      .bi_head_o        (bi_head),
      .next_valid_q     (u_store.next_valid_q),
      .next_idx_q       (u_store.next_idx_q),
      .bi_valid_i       (bi_valid_q),
      .bi_line_i        (bi_line_q),
      .bi_next_valid_q  (u_store.bi_next_valid_q),
      .bi_next_idx_q    (u_store.bi_next_idx_q),
      .bi_done_valid_i  (bi_done_valid_i),
      .bi_done_idx_i    (bi_done_idx_i),
      .slot_active_q    (slot_valid_q),
      .slot_line_q      (slot_line_q),
      .slot_next_valid_q(slot_next_valid_q),
      .slot_next_q      (slot_next_q)
  );

  always_ff @(posedge clk_i or negedge rst_nq) begin
    if (!rst_nq) begin
      bi_valid_q <= '0;
      for (int unsigned bi = 0; bi < BiEntries; bi++) bi_line_q[bi] <= '0;
      done_q <= '0;
    end else begin
      if (bi_done_valid_i) bi_valid_q[bi_done_idx_i] <= 1'b0;
      if (bi_new_valid_i) begin
        bi_valid_q[bi_new_idx_i] <= 1'b1;
        bi_line_q[bi_new_idx_i]  <= LineW'(bi_new_line_i);
      end
      done_q <= (done_q | (finish_i & head)) & entry_valid & ~retire_onehot;
    end
  end

  assign free_slot = slot_valid_q[0];
  assign handoff = handoff_i && retire_fire && slot_valid_q != '1;
  assign ack = ack_valid_i && slot_valid_q[ack_slot_i];
  assign wake_valid = ack && slot_next_valid_q[ack_slot_i];
  assign wake_idx = slot_next_q[ack_slot_i];

  // A newcomer sleeps behind a slot that is the tail of its line
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_behind[slot] = slot_valid_q[slot] && !slot_next_valid_q[slot]
          && slot_line_q[slot] == LineW'(alloc_line_i) && !(ack && 32'(ack_slot_i) == slot);
    end
  end

  assign behind_slot  = alloc_fire_i && slot_behind != '0;
  assign behind_which = !slot_behind[0];

  always_ff @(posedge clk_i or negedge rst_nq) begin
    if (!rst_nq) begin
      slot_valid_q      <= '0;
      slot_next_valid_q <= '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        slot_line_q[slot] <= '0;
        slot_next_q[slot] <= '0;
      end
    end else begin
      if (ack) slot_valid_q[ack_slot_i] <= 1'b0;
      if (behind_slot) begin
        slot_next_valid_q[behind_which] <= 1'b1;
        slot_next_q[behind_which]       <= spare_idx;
      end
      if (handoff) begin
        slot_valid_q[free_slot]      <= 1'b1;
        slot_line_q[free_slot]       <= retire_line;
        slot_next_valid_q[free_slot] <= handoff_next_valid;
        slot_next_q[free_slot]       <= handoff_next;
      end
    end
  end

  // Environment. Entries finish only as heads and stay done until they retire.
  // A new BI entry takes a free slot and a line that no other BI entry holds,
  // and holds off allocation in its cycle as the POC does. A victim is never
  // the line of an entry that recorded its way or of a CompAck slot, because
  // those ways are excluded, nor of a finished entry, which either recorded
  // its way or removed the line from the directory.
  logic [BiEntries-1:0] bi_same_line;
  logic [  Entries-1:0] entry_excluded;
  logic [    Slots-1:0] slot_excluded;

  always_comb begin
    for (int unsigned bi = 0; bi < BiEntries; bi++) begin
      bi_same_line[bi] = bi_valid_q[bi] && bi_line_q[bi] == LineW'(bi_new_line_i);
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_excluded[slot] = slot_valid_q[slot] && slot_line_q[slot] == LineW'(bi_new_line_i);
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      entry_excluded[entry] = entry_valid[entry] && (entry_way_valid[entry] || done_q[entry])
          && entry_line[entry] == LineW'(bi_new_line_i);
    end
  end

  // verilog_format: off
  m_alloc_spare: assume property (@(posedge clk_i) !alloc_fire_i || spare_valid);
  m_alloc_held_by_bi: assume property (@(posedge clk_i) !(alloc_fire_i && bi_new_valid_i));
  m_bi_new_free: assume property (@(posedge clk_i)
    !bi_new_valid_i || (32'(bi_new_idx_i) < BiEntries && !bi_valid_q[bi_new_idx_i]
                        && bi_same_line == '0 && entry_excluded == '0
                        && slot_excluded == '0));
  m_bi_done_valid: assume property (@(posedge clk_i)
    !bi_done_valid_i || (32'(bi_done_idx_i) < BiEntries && bi_valid_q[bi_done_idx_i]));
  m_bi_apart: assume property (@(posedge clk_i)
    !(bi_new_valid_i && bi_done_valid_i) || bi_new_idx_i != bi_done_idx_i);
  m_record_valid: assume property (@(posedge clk_i) (result_record_i & ~entry_valid) == '0);
  // verilog_format: on

endmodule
