// Victim choice and the back-invalidation tracker.
//
// The victim of a full set is the candidate way with the fewest holders, ties
// going round the ways from a rotating start. A victim or walked entry then
// lives in a tracker entry that reserves a buffer line, snoops every holder
// with SnpUnique, writes dirty data back and, after the B response, returns
// its region count, buffer line and tracker slot in one cycle. Every output
// to another unit leaves a register, so the free flag and the completion are
// worked out a cycle ahead from the next state of the entries.
module dhn_victim_bi #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type dir_info_t = dhn_pkg::dir_info_t,
    parameter type bi_alloc_t = dhn_pkg::bi_alloc_t,
    parameter type snoop_job_t = dhn_pkg::snoop_job_t,
    parameter type snoop_done_t = dhn_pkg::snoop_done_t,
    parameter type mem_job_t = dhn_pkg::mem_job_t,
    parameter type mem_done_t = dhn_pkg::mem_done_t,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned Entries = CFG.BiEntries,
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned BiW = dhn_pkg::BiIdxW,
    localparam int unsigned BufW = dhn_pkg::BufIdxW,
    localparam int unsigned RegionW = dhn_pkg::RegionIdxW
) (
    input logic clk_i,
    input logic rst_ni,

    // Victim select
    input  logic                    vsel_valid_i,
    input  dir_info_t               vsel_entries_i   [NumWays],
    input  logic      [NumWays-1:0] vsel_candidates_i,
    output logic      [NumWays-1:0] vsel_way_onehot_o,
    output logic                    vsel_found_o,

    // Allocation from F5
    // The tracker needs the line, holders and region, not the way or the state
    input logic bi_alloc_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input bi_alloc_t bi_alloc_i,
    // verilator lint_on UNUSEDSIGNAL
    // Room for an allocation in the cycle after this one
    output logic bi_free_o,

    // Tracker state for the POC and the pipeline
    output logic [Entries-1:0] bi_valid_o,
    output logic [  LineW-1:0] bi_line_o      [Entries],
    output logic [RegionW-1:0] bi_region_o    [Entries],
    output logic               bi_new_valid_o,
    output logic [    BiW-1:0] bi_new_idx_o,
    output logic [  LineW-1:0] bi_new_line_o,
    output logic               bi_done_valid_o,
    output logic [    BiW-1:0] bi_done_idx_o,

    // Data buffer
    output logic            buf_rsv_req_o,
    input  logic            buf_rsv_gnt_i,
    input  logic [BufW-1:0] buf_rsv_idx_i,
    output logic            buf_free_valid_o,
    output logic [BufW-1:0] buf_free_idx_o,

    // Snoop engine
    output logic        snoop_job_valid_o,
    output snoop_job_t  snoop_job_o,
    input  logic        snoop_job_ready_i,
    input  logic        snoop_done_valid_i,
    // Holders after a SnpUnique are none, so only the data flags matter
    // verilator lint_off UNUSEDSIGNAL
    input  snoop_done_t snoop_done_i,
    // verilator lint_on UNUSEDSIGNAL

    // Memory master
    output logic      mem_job_valid_o,
    output mem_job_t  mem_job_o,
    input  logic      mem_job_ready_i,
    input  logic      mem_done_valid_i,
    input  mem_done_t mem_done_i,

    // Region filter, decrement port 1
    output logic               region_dec_valid_o,
    output logic [RegionW-1:0] region_dec_index_o,

    // Writeback error log
    output logic                           wb_err_valid_o,
    output logic               [LineW-1:0] wb_err_line_o,
    output dhn_pkg::resp_err_e             wb_err_resp_o
);

  localparam int unsigned EntryW = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned WaySelW = (NumWays > 1) ? $clog2(NumWays) : 1;
  localparam int unsigned CostW = $clog2(CFG.NumAgents + 1);
  localparam int unsigned NumGroups = CFG.NumAgents / dhn_pkg::GroupSize;
  localparam int unsigned PointerCountW = $clog2(dhn_pkg::NumPointers + 1);

  typedef enum logic [2:0] {
    BiIdle,
    BiBuffer,
    BiSnoop,
    BiSnoopWait,
    BiWrite,
    BiWriteWait,
    BiDone
  } bi_state_e;

  function automatic logic [EntryW-1:0] encode(logic [Entries-1:0] onehot);
    logic [EntryW-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      index |= onehot[i] ? EntryW'(i) : '0;
    end
    return index;
  endfunction

  // Victim select

  logic [  CostW-1:0] way_cost [NumWays];
  logic [WaySelW-1:0] way_order[NumWays];
  logic [WaySelW-1:0] rotate_q;
  logic [NumWays-1:0] victim;

  // A Pointer entry names at most NumPointers agents, or whole groups once it
  // is coarse. We count its pointers in a few bits and its groups rather than
  // 64 holder bits, because that count decides the timing of the pick.
  for (genvar w = 0; w < NumWays; w++) begin : g_cost
    if (CFG.PointerDir) begin : g_pointer
      logic [CFG.NumAgents-1:0] holders;
      logic [NumGroups-1:0] groups;
      logic [PointerCountW-1:0] pointer_count;
      logic [CostW-1:0] group_cost;

      assign holders = vsel_entries_i[w].holders[CFG.NumAgents-1:0];
      for (genvar g = 0; g < NumGroups; g++) begin : g_group
        assign groups[g] = holders[g*dhn_pkg::GroupSize];
      end

      assign pointer_count = PointerCountW'($countones(holders));
      assign group_cost = CostW'(dhn_pkg::GroupSize * $countones(groups));
      assign way_cost[w] = vsel_entries_i[w].coarse ? group_cost : CostW'(pointer_count);
    end else begin : g_presence
      assign way_cost[w] = CostW'($countones(vsel_entries_i[w].holders[CFG.NumAgents-1:0]));
    end
    assign way_order[w] = WaySelW'(w) - rotate_q;
  end

  // Every pair is compared at once, so the pick is one compare and an AND
  // deep. A way's cost and its place after the tie-break start form one key,
  // which maps shallower than the two compares side by side.
  for (genvar w = 0; w < NumWays; w++) begin : g_victim
    logic [NumWays-1:0] beats;
    for (genvar v = 0; v < NumWays; v++) begin : g_pair
      if (v == w) begin : g_self
        assign beats[v] = 1'b1;
      end else begin : g_other
        assign beats[v] = !vsel_candidates_i[v]
            || ({way_cost[w], way_order[w]} < {way_cost[v], way_order[v]});
      end
    end
    assign victim[w] = vsel_candidates_i[w] && (beats == '1);
  end

  // The pick is registered one-hot, without an enable, and leaves one-hot
  // because an encoder behind the register misses the output budget. The
  // pipeline presents the same entries in both cycles of a victim's F5 and
  // reads the way only in the second, and never asks in two cycles running,
  // so the tie-break start can move a cycle after the pick. The increment is
  // folded into the encoder constants of rotate_next.
  logic [NumWays-1:0] victim_q;
  logic vsel_taken_q;
  logic [WaySelW-1:0] rotate_next;

  always_comb begin
    rotate_next = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      rotate_next |= victim_q[w] ? WaySelW'(w + 1) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q     <= '0;
      vsel_found_o <= 1'b0;
      vsel_taken_q <= 1'b0;
      rotate_q     <= '0;
    end else begin
      victim_q     <= victim;
      vsel_found_o <= vsel_candidates_i != '0;
      vsel_taken_q <= vsel_valid_i && (vsel_candidates_i != '0);
      if (vsel_taken_q) begin
        rotate_q <= rotate_next;
      end
    end
  end

  assign vsel_way_onehot_o = victim_q;

  // Tracker entries

  bi_state_e state_q[Entries];
  logic [LineW-1:0] line_q[Entries];
  logic [dhn_pkg::MaxAgents-1:0] holders_q[Entries];
  logic [RegionW-1:0] region_q[Entries];
  logic [BufW-1:0] buf_q[Entries];

  logic [Entries-1:0] idle;
  logic [Entries-1:0] wants_buffer;
  logic [Entries-1:0] wants_snoop;
  logic [Entries-1:0] wants_write;
  logic [Entries-1:0] finished;
  logic [Entries-1:0] idle_unless_alloc;

  for (genvar i = 0; i < Entries; i++) begin : g_flags
    assign idle[i] = state_q[i] == BiIdle;
    assign wants_buffer[i] = state_q[i] == BiBuffer;
    assign wants_snoop[i] = state_q[i] == BiSnoop;
    assign wants_write[i] = state_q[i] == BiWrite;
    assign finished[i] = state_q[i] == BiDone;
    assign bi_line_o[i] = line_q[i];
    assign bi_region_o[i] = region_q[i];
  end

  // Allocation into the lowest idle entry
  //
  // The allocation comes late in the cycle from the pipeline's decision, so
  // it drives only the state, the valid flags, the buffer request and the
  // free flag. The fields of the lowest idle entry load the pipeline's offer
  // in every cycle, whether or not it allocates. Every reader masks an
  // entry's fields with bi_valid_o, and an entry that has left BiIdle never
  // loads them.
  logic [Entries-1:0] idle_below;
  logic [Entries-1:0] load_slot;
  logic [Entries-1:0] alloc_slot;

  always_comb begin
    idle_below = '0;
    for (int unsigned i = 1; i < Entries; i++) idle_below[i] = idle_below[i-1] || idle[i-1];
  end

  assign load_slot  = idle & ~idle_below;
  assign alloc_slot = bi_alloc_valid_i ? load_slot : '0;

  // Buffer line, snoop job, memory job and completion each serve one entry a cycle
  logic [Entries-1:0] buffer_pick;
  logic [Entries-1:0] snoop_pick;
  logic [Entries-1:0] write_pick;
  logic [Entries-1:0] done_pick;
  logic [EntryW-1:0] buffer_index;
  logic [EntryW-1:0] snoop_index;
  logic [EntryW-1:0] write_index;
  logic buffer_any;
  logic snoop_any;
  logic write_any;
  logic done_any;
  logic snoop_load;
  logic write_load;

  dhn_rr_arb #(
      .N(Entries)
  ) u_buffer_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wants_buffer),
      .advance_i(buf_rsv_gnt_i),
      .gnt_o    (buffer_pick),
      .gnt_idx_o(buffer_index),
      .valid_o  (buffer_any)
  );

  dhn_rr_arb #(
      .N(Entries)
  ) u_snoop_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wants_snoop),
      .advance_i(snoop_load),
      .gnt_o    (snoop_pick),
      .gnt_idx_o(snoop_index),
      .valid_o  (snoop_any)
  );

  dhn_rr_arb #(
      .N(Entries)
  ) u_write_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wants_write),
      .advance_i(write_load),
      .gnt_o    (write_pick),
      .gnt_idx_o(write_index),
      .valid_o  (write_any)
  );

  // The completion is picked a cycle ahead, among the entries that will be
  // done in the next cycle, so that it leaves registers
  logic [Entries-1:0] finished_next;
  logic [Entries-1:0] done_next_pick;
  logic [EntryW-1:0] done_next_index;
  logic done_next_any;
  logic [Entries-1:0] done_pick_q;
  logic [EntryW-1:0] done_index_q;
  logic done_any_q;

  dhn_rr_arb #(
      .N(Entries)
  ) u_done_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (finished_next),
      .advance_i(done_next_any),
      .gnt_o    (done_next_pick),
      .gnt_idx_o(done_next_index),
      .valid_o  (done_next_any)
  );

  assign done_pick = done_pick_q;
  assign done_any  = done_any_q;

  // The reservation request is registered from the next state. An
  // allocation always takes an idle entry into BiBuffer, so it enters as one
  // term rather than through the entries.
  logic [Entries-1:0] buffer_next;
  logic [Entries-1:0] buffer_stay;
  logic buf_rsv_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_rsv_req_q <= 1'b0;
    end else begin
      buf_rsv_req_q <= bi_alloc_valid_i || (buffer_stay != '0);
    end
  end

  assign buf_rsv_req_o = buf_rsv_req_q;

  logic unused_buffer_any;
  assign unused_buffer_any = buffer_any;

  // Fields of the picked entries
  logic [LineW-1:0] snoop_line;
  logic [dhn_pkg::MaxAgents-1:0] snoop_holders;
  logic [BufW-1:0] snoop_buf;
  logic [LineW-1:0] write_line;
  logic [BufW-1:0] write_buf;
  logic [RegionW-1:0] done_next_region;
  logic [BufW-1:0] done_next_buf;
  logic [LineW-1:0] failed_line;
  logic [Entries-1:0] write_back;

  always_comb begin
    snoop_line = '0;
    snoop_holders = '0;
    snoop_buf = '0;
    write_line = '0;
    write_buf = '0;
    done_next_region = '0;
    done_next_buf = '0;
    failed_line = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      snoop_line |= line_q[i] & {LineW{snoop_pick[i]}};
      snoop_holders |= holders_q[i] & {dhn_pkg::MaxAgents{snoop_pick[i]}};
      snoop_buf |= buf_q[i] & {BufW{snoop_pick[i]}};
      write_line |= line_q[i] & {LineW{write_pick[i]}};
      write_buf |= buf_q[i] & {BufW{write_pick[i]}};
      done_next_region |= region_q[i] & {RegionW{done_next_pick[i]}};
      done_next_buf |= buf_q[i] & {BufW{done_next_pick[i]}};
      failed_line |= line_q[i] & {LineW{write_back[i]}};
    end
  end

  // Job output registers keep a job stable while the engine holds it off
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_job_valid_o <= 1'b0;
      snoop_job_o <= '0;
    end else if (snoop_load) begin
      snoop_job_valid_o <= 1'b1;
      snoop_job_o <= '{
          home_txn: dhn_pkg::HomeTxnW'(dhn_pkg::BiTxnBase + int'(snoop_index)),
          line: snoop_line,
          op: dhn_pkg::SnpUnique,
          targets: snoop_holders,
          fwd_tgt: '0,
          fwd_txn: '0,
          buf_valid: 1'b1,
          buf_line: snoop_buf
      };
    end else if (snoop_job_ready_i) begin
      snoop_job_valid_o <= 1'b0;
    end
  end

  assign snoop_load = snoop_any && (!snoop_job_valid_o || snoop_job_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_job_valid_o <= 1'b0;
      mem_job_o <= '0;
    end else if (write_load) begin
      mem_job_valid_o <= 1'b1;
      mem_job_o <= '{
          home_txn: dhn_pkg::HomeTxnW'(dhn_pkg::BiTxnBase + int'(write_index)),
          write: 1'b1,
          line: write_line,
          buf_line: write_buf,
          strb: '1,
          handoff: 1'b0,
          tgt: '0,
          txn: '0,
          state: dhn_pkg::StI
      };
    end else if (mem_job_ready_i) begin
      mem_job_valid_o <= 1'b0;
    end
  end

  assign write_load = write_any && (!mem_job_valid_o || mem_job_ready_i);

  // Responses name their entry by home transaction
  logic [EntryW-1:0] snoop_done_index;
  logic [EntryW-1:0] mem_done_index;
  logic snoop_dirty;
  logic mem_failed;

  assign snoop_done_index = EntryW'(snoop_done_i.home_txn - dhn_pkg::HomeTxnW'(dhn_pkg::BiTxnBase));
  assign mem_done_index = EntryW'(mem_done_i.home_txn - dhn_pkg::HomeTxnW'(dhn_pkg::BiTxnBase));
  assign snoop_dirty = snoop_done_i.data_valid && snoop_done_i.data_dirty;
  assign mem_failed = mem_done_i.err != dhn_pkg::RespOkay;

  // Entry state
  for (genvar i = 0; i < Entries; i++) begin : g_entry
    logic snoop_back;

    assign snoop_back = snoop_done_valid_i && (snoop_done_index == EntryW'(i));
    assign write_back[i] = mem_done_valid_i && (mem_done_index == EntryW'(i));

    bi_state_e state_d;

    // The valid bit has a flop of its own, so that the state's load does not
    // slow the port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bi_valid_o[i] <= 1'b0;
      end else begin
        bi_valid_o[i] <= !(idle[i] && !alloc_slot[i]) && !(finished[i] && done_pick[i]);
      end
    end

    // The next-state flags are formed from the present state, because the
    // job handshakes arrive late and never lead into these states
    assign finished_next[i] = (state_q[i] == BiSnoopWait && snoop_back && !snoop_dirty)
        || (state_q[i] == BiWriteWait && write_back[i]) || (finished[i] && !done_pick[i]);
    assign buffer_stay[i] = wants_buffer[i] && !(buffer_pick[i] && buf_rsv_gnt_i);
    assign buffer_next[i] = (idle[i] && alloc_slot[i]) || buffer_stay[i];
    assign idle_unless_alloc[i] = (state_q[i] == BiIdle) || (state_q[i] == BiDone && done_pick[i]);

    always_comb begin
      case (state_q[i])
        BiIdle: state_d = alloc_slot[i] ? BiBuffer : BiIdle;
        BiBuffer: state_d = (buffer_pick[i] && buf_rsv_gnt_i) ? BiSnoop : BiBuffer;
        BiSnoop: state_d = (snoop_pick[i] && snoop_load) ? BiSnoopWait : BiSnoop;
        BiSnoopWait: state_d = !snoop_back ? BiSnoopWait : snoop_dirty ? BiWrite : BiDone;
        BiWrite: state_d = (write_pick[i] && write_load) ? BiWriteWait : BiWrite;
        BiWriteWait: state_d = write_back[i] ? BiDone : BiWriteWait;
        BiDone: state_d = done_pick[i] ? BiIdle : BiDone;
        default: state_d = BiIdle;
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[i] <= BiIdle;
      end else begin
        state_q[i] <= state_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        line_q[i] <= '0;
        holders_q[i] <= '0;
        region_q[i] <= '0;
      end else if (load_slot[i]) begin
        line_q[i] <= bi_alloc_i.entry.line;
        holders_q[i] <= bi_alloc_i.entry.holders;
        region_q[i] <= bi_alloc_i.entry.region;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buf_q[i] <= '0;
      end else if (buffer_pick[i] && buf_rsv_gnt_i) begin
        buf_q[i] <= buf_rsv_idx_i;
      end
    end
  end

  // Completion, registered with its entry's fields. Neither the region nor
  // the buffer line of an entry changes once it has passed BiBuffer.
  logic [RegionW-1:0] done_region_q;
  logic [BufW-1:0] done_buf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_pick_q   <= '0;
      done_index_q  <= '0;
      done_any_q    <= 1'b0;
      done_region_q <= '0;
      done_buf_q    <= '0;
    end else begin
      done_pick_q   <= done_next_pick;
      done_index_q  <= done_next_index;
      done_any_q    <= done_next_any;
      done_region_q <= done_next_region;
      done_buf_q    <= done_next_buf;
    end
  end

  assign region_dec_valid_o = done_any_q;
  assign region_dec_index_o = done_region_q;
  assign buf_free_valid_o = done_any_q;
  assign buf_free_idx_o = done_buf_q;
  assign bi_done_valid_o = done_any_q;
  assign bi_done_idx_o = BiW'(done_index_q);

  // Free flag
  //
  // The pipeline registers this flag and allocates on it a cycle later, so it
  // must promise room two cycles ahead of the cycle it is computed in. The
  // allocation of the next cycle is unknown here, but the pipeline can only
  // make one while the present flag is set. So the flag needs two entries that
  // will be idle or completing in the next cycle, or one while the present
  // flag is clear. An entry completing next cycle is idle by the time the
  // allocation it allows comes. This cycle's allocation arrives late, so it
  // only selects between the two counts. It always takes an idle entry.
  localparam int unsigned RoomW = $clog2(Entries + 1);
  logic [Entries-1:0] room_next;
  logic [RoomW-1:0] room_count;
  logic free_unless_alloc;
  logic free_after_alloc;
  logic bi_free_q;

  assign room_next = idle_unless_alloc | done_next_pick;
  assign room_count = RoomW'($countones(room_next));
  assign free_unless_alloc = (room_count > 1) || (room_count != '0 && !bi_free_q);
  assign free_after_alloc = (room_count > 2) || (room_count > 1 && !bi_free_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_free_q <= 1'b1;
    end else begin
      bi_free_q <= bi_alloc_valid_i ? free_after_alloc : free_unless_alloc;
    end
  end

  assign bi_free_o = bi_free_q;

  // New entry and writeback error notices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_new_valid_o <= 1'b0;
      bi_new_idx_o   <= '0;
      bi_new_line_o  <= '0;
      wb_err_valid_o <= 1'b0;
      wb_err_line_o  <= '0;
      wb_err_resp_o  <= dhn_pkg::RespOkay;
    end else begin
      // The index and line load in every cycle and are read only beside
      // bi_new_valid_o
      bi_new_valid_o <= bi_alloc_valid_i;
      bi_new_idx_o   <= BiW'(encode(load_slot));
      bi_new_line_o  <= bi_alloc_i.entry.line;
      wb_err_valid_o <= mem_done_valid_i && mem_failed;
      if (mem_done_valid_i && mem_failed) begin
        wb_err_line_o <= failed_line;
        wb_err_resp_o <= mem_done_i.err;
      end
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Victim select
  a_victim_onehot: assert property ($onehot0(victim));
  a_victim_found: assert property ((vsel_candidates_i != '0) == (victim != '0));
  a_victim_candidate: assert property ((victim & ~vsel_candidates_i) == '0);
  a_vsel_apart: assert property (vsel_valid_i |=> !vsel_valid_i);
  a_vsel_way_onehot: assert property ($onehot0(vsel_way_onehot_o));
  a_vsel_way_found: assert property (vsel_found_o == (vsel_way_onehot_o != '0));
  for (genvar w = 0; w < NumWays; w++) begin : g_cost_checks
    a_cost_exact: assert property (vsel_valid_i && vsel_candidates_i[w] |->
        int'(way_cost[w]) == $countones(vsel_entries_i[w].holders[CFG.NumAgents-1:0]));
  end

  // Allocation
  a_alloc_has_room: assert property (bi_alloc_valid_i |-> idle != '0);
  a_alloc_onehot: assert property ($onehot0(alloc_slot));
  // An entry's fields are those offered in its allocation cycle and hold
  // until it is idle again
  for (genvar i = 0; i < Entries; i++) begin : g_field_checks
    logic [LineW+dhn_pkg::MaxAgents+RegionW-1:0] fields_q;
    logic busy_q;
    always_ff @(posedge clk_i) begin
      busy_q <= !idle[i] || alloc_slot[i];
      fields_q <= alloc_slot[i]
          ? {bi_alloc_i.entry.line, bi_alloc_i.entry.holders, bi_alloc_i.entry.region}
          : {line_q[i], holders_q[i], region_q[i]};
    end
    a_fields_held: assert property (busy_q && !idle[i] |->
        {line_q[i], holders_q[i], region_q[i]} == fields_q);
  end
  a_free_means_room: assert property (bi_free_o |=> idle != '0);
  a_free_counts_room: assert property (bi_free_o |-> idle != '0 || done_pick_q != '0);

  // Responses only for entries waiting on them
  a_snoop_done_expected: assert property (snoop_done_valid_i |->
      int'(snoop_done_i.home_txn) >= dhn_pkg::BiTxnBase
      && int'(snoop_done_index) < Entries && state_q[snoop_done_index] == BiSnoopWait);
  a_mem_done_expected: assert property (mem_done_valid_i |->
      int'(mem_done_i.home_txn) >= dhn_pkg::BiTxnBase && mem_done_i.write
      && int'(mem_done_index) < Entries && state_q[mem_done_index] == BiWriteWait);

  // Handshakes
  a_snoop_job_stable: assert property (snoop_job_valid_o && !snoop_job_ready_i |=>
      snoop_job_valid_o && $stable(snoop_job_o));
  a_mem_job_stable: assert property (mem_job_valid_o && !mem_job_ready_i |=>
      mem_job_valid_o && $stable(mem_job_o));
  a_buffer_grant_requested: assert property (buf_rsv_gnt_i |-> buf_rsv_req_o);
  a_done_onehot: assert property ($onehot0(done_pick));
  a_done_finished: assert property ((done_pick & ~finished) == '0);
  a_done_any: assert property (done_any == (done_pick != '0));
  a_buffer_request: assert property (buf_rsv_req_o == (wants_buffer != '0));
  a_valid_state: assert property (bi_valid_o == ~idle);
  for (genvar i = 0; i < Entries; i++) begin : g_next_checks
    a_finished_next: assert property (finished_next[i] == (g_entry[i].state_d == BiDone));
    a_buffer_next: assert property (buffer_next[i] == (g_entry[i].state_d == BiBuffer));
  end
  a_buffer_pick: assert property (buf_rsv_gnt_i |-> buffer_pick[buffer_index]);

  // A buffer line belongs to one entry at a time
  for (genvar i = 0; i < Entries; i++) begin : g_unique_buffer
    for (genvar j = i + 1; j < Entries; j++) begin : g_other
      a_buffer_unique: assert property (
          !(state_q[i] inside {BiIdle, BiBuffer}) && !(state_q[j] inside {BiIdle, BiBuffer})
          |-> buf_q[i] != buf_q[j]);
    end
    a_granted_line_unused: assert property (buf_rsv_gnt_i |->
        state_q[i] inside {BiIdle, BiBuffer} || buf_q[i] != buf_rsv_idx_i);
  end
  // verilog_format: on
`endif

endmodule
