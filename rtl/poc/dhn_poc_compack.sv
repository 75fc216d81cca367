// CompAck table: slots that keep a line's hazard after its POC entry is freed.
//
// Two spare slots are shared by the DAT, RSP and memory-read jobs and the
// hand-off of reads in flight. A DAT or RSP job whose grant needs a CompAck
// claims a spare while it is presented, a memory job claims one in the cycle
// it is loaded, and each binds its spare as it leaves, and home_txn is then
// CompAckTxnBase + slot. A third spare is kept for reads that the filter
// pipeline sends from F5, and is bound a cycle after the memory master takes
// such a read. Once the entry has
// nothing left but the CompAck it retires into its slot, which then holds the
// line, its recorded way and the entry's place in the line's chain. The
// CompAck frees the slot and wakes the next entry of the chain, or goes on to
// the entry if it has not retired yet.
module dhn_poc_compack #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned Slots = CFG.CompAckSlots,
    localparam int unsigned SlotW = dhn_pkg::clog2_min1(CFG.CompAckSlots),
    localparam int unsigned UsedW = $clog2(CFG.CompAckSlots + 1),
    localparam int unsigned IdxW = dhn_pkg::clog2_min1(CFG.PocEntries),
    localparam int unsigned SetW = dhn_pkg::set_w(CFG),
    localparam int unsigned Ways = CFG.NumWays,
    localparam int unsigned LineW = dhn_pkg::LineW,
    localparam int unsigned WayW = dhn_pkg::WayIdxW
) (
    input logic clk_i,
    input logic rst_ni,

    // Spare claims of the grant and memory jobs. A job that waits keeps the
    // claim of its first cycle, so a presented job keeps its home_txn. The
    // memory job's claim is made in its load cycle (mem_want_i, answered on
    // mem_load_spare) and held from the next cycle (mem_spare).
    input  logic             dat_want_i,
    output logic             dat_spare_valid_o,
    output logic [SlotW-1:0] dat_spare_o,
    input  logic             dat_waiting_i,
    input  logic             dat_bind_i,
    input  logic [ IdxW-1:0] dat_bind_entry_i,
    input  logic             rsp_want_i,
    output logic             rsp_spare_valid_o,
    output logic [SlotW-1:0] rsp_spare_o,
    input  logic             rsp_waiting_i,
    input  logic             rsp_bind_i,
    input  logic [ IdxW-1:0] rsp_bind_entry_i,
    input  logic             mem_want_i,
    output logic             mem_load_spare_valid_o,
    output logic [SlotW-1:0] mem_load_spare_o,
    output logic             mem_spare_valid_o,
    output logic [SlotW-1:0] mem_spare_o,
    input  logic             mem_waiting_i,
    input  logic             mem_bind_i,
    input  logic [ IdxW-1:0] mem_bind_entry_i,

    // Hand-off of a read in flight, which binds in the cycle of its claim
    input  logic             late_want_i,
    output logic             late_spare_valid_o,
    output logic [SlotW-1:0] late_spare_o,
    input  logic             late_bind_i,
    input  logic [ IdxW-1:0] late_bind_entry_i,

    // Spare of the reads sent from F5, with a copy for the pipeline
    output logic             direct_spare_valid_o,
    output logic [SlotW-1:0] direct_spare_o,
    output logic             direct_port_valid_o,
    output logic [SlotW-1:0] direct_port_o,
    input  logic             direct_bind_i,
    input  logic [ IdxW-1:0] direct_bind_entry_i,

    // Entry retiring into its slot
    input logic             handoff_i,
    input logic [SlotW-1:0] handoff_slot_i,
    input logic [LineW-1:0] handoff_line_i,
    input logic [ SetW-1:0] handoff_set_i,
    input logic             handoff_way_valid_i,
    input logic [ WayW-1:0] handoff_way_i,
    input logic             handoff_next_valid_i,
    input logic [ IdxW-1:0] handoff_next_i,
    input logic             handoff_tail_i,

    // CompAck to a slot
    input  logic             compack_valid_i,
    input  logic [SlotW-1:0] compack_slot_i,
    output logic             entry_ack_valid_o,
    output logic [ IdxW-1:0] entry_ack_idx_o,
    output logic             wake_valid_o,
    output logic [ IdxW-1:0] wake_idx_o,

    // Newcomer in the allocation stage
    input  logic             alloc_fire_i,
    input  logic [LineW-1:0] alloc_line_i,
    input  logic [ IdxW-1:0] alloc_idx_i,
    output logic             alloc_behind_o,
    output logic             alloc_match_o,

    // Lines that must not become victims or be walked, and their release
    input  logic [SetW-1:0] excl_set_i,
    output logic [Ways-1:0] excl_ways_o,
    output logic            freed_valid_o,
    output logic [SetW-1:0] freed_set_o,

    output logic [UsedW-1:0] used_o
);

  import dhn_pkg::*;

  function automatic logic [Slots-1:0] first_set(logic [Slots-1:0] bits);
    logic [Slots-1:0] below;
    below = bits;
    for (int unsigned distance = 1; distance < Slots; distance *= 2) begin
      below = below | (below << distance);
    end
    return bits & ~(below << 1);
  endfunction

  function automatic logic [Slots-1:0] last_set(logic [Slots-1:0] bits);
    logic [Slots-1:0] above;
    above = bits;
    for (int unsigned distance = 1; distance < Slots; distance *= 2) begin
      above = above | (above >> distance);
    end
    return bits & ~(above >> 1);
  endfunction

  function automatic logic [SlotW-1:0] encode(logic [Slots-1:0] onehot);
    logic [SlotW-1:0] index;
    index = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (onehot[slot]) index = index | SlotW'(slot);
    end
    return index;
  endfunction

  function automatic logic [Slots-1:0] decode(logic valid, logic [SlotW-1:0] index);
    return valid ? (Slots'(1) << index) : '0;
  endfunction

  // Slot state. A slot is free, a spare, bound to an entry whose grant took
  // it, or active once that entry has retired into it.
  logic [Slots-1:0] free_q;
  logic [Slots-1:0] bound_q;
  logic [Slots-1:0] active_q;
  logic [Slots-1:0][IdxW-1:0] entry_q;
  logic [Slots-1:0][LineW-1:0] line_q;
  logic [Slots-1:0][SetW-1:0] set_q;
  logic [Slots-1:0] way_valid_q;
  logic [Slots-1:0][WayW-1:0] way_q;
  logic [Slots-1:0] next_valid_q;
  logic [Slots-1:0][IdxW-1:0] next_q;
  logic [Slots-1:0] tail_q;
  logic [UsedW-1:0] used_q;

  // Spares and claims. New claims are made in the order DAT, RSP, hand-off
  // in flight, memory job, so a grant is never left without a slot by a
  // memory read. A memory job only ever holds the claim of its load cycle.
  localparam int unsigned NumSpares = 2;
  localparam int unsigned NumPaths = 3;
  localparam int unsigned PathMem = 2;

  logic [NumSpares-1:0] spare_valid_q;
  logic [NumSpares-1:0][SlotW-1:0] spare_q;
  logic [NumPaths-1:0] want;
  logic [NumPaths-1:0] waiting;
  logic [NumPaths-1:0] binds;
  logic [NumPaths-1:0] held_q;
  logic [NumPaths-1:0] held_valid_q;
  logic [NumPaths-1:0] held_sel_q;
  logic [NumPaths-1:0] claim_valid;
  logic [NumPaths-1:0] claim_sel;
  logic late_valid;
  logic late_sel;
  logic load_valid;
  logic load_sel;
  logic [NumSpares-1:0] held_on;
  logic [NumSpares-1:0] bind_spare;
  logic [NumSpares-1:0] reload;
  logic [NumSpares-1:0][Slots-1:0] pick;

  assign want = {1'b0, rsp_want_i, dat_want_i};
  assign waiting = {mem_waiting_i, rsp_waiting_i, dat_waiting_i};
  assign binds = {mem_bind_i, rsp_bind_i, dat_bind_i};

  // A spare's slot number only steers the home_txn muxes, so the choice of
  // spare does not wait for a path's want
  always_comb begin
    logic [NumSpares-1:0] taken;
    held_on = '0;
    for (int unsigned path = 0; path < NumPaths; path++) begin
      if (held_q[path] && held_valid_q[path]) held_on[held_sel_q[path]] = 1'b1;
    end
    taken = held_on | ~spare_valid_q;
    for (int unsigned path = 0; path < NumPaths; path++) begin
      claim_valid[path] = 1'b0;
      claim_sel[path]   = 1'b0;
      if (held_q[path]) begin
        claim_valid[path] = held_valid_q[path];
        claim_sel[path]   = held_sel_q[path];
      end else if (want[path] && !taken[0]) begin
        claim_valid[path] = 1'b1;
        taken[0] = 1'b1;
      end else if (want[path] && !taken[1]) begin
        claim_valid[path] = 1'b1;
        claim_sel[path] = 1'b1;
        taken[1] = 1'b1;
      end
    end
    late_sel   = taken[0];
    late_valid = late_want_i && !(&taken);
    if (late_valid) taken[late_sel] = 1'b1;
    load_sel   = taken[0];
    load_valid = mem_want_i && !(&taken);
  end

  always_comb begin
    bind_spare = '0;
    for (int unsigned path = 0; path < NumPaths; path++) begin
      if (binds[path]) bind_spare[claim_sel[path]] = 1'b1;
    end
    if (late_bind_i) bind_spare[late_sel] = 1'b1;
  end

  // Both candidates come from free_q alone, so a late bind only steers muxes.
  // The F5 spare takes the highest free slot, and only a slot that a spare
  // takes in the same cycle is masked off at the end. It fills only while
  // both grant spares are loaded, and when one runs empty it gives its slot
  // back, so a full table can still name every slot. The memory master may
  // have taken the slot in the cycle it is withdrawn, so it goes back to
  // free_q a cycle later unless that take binds it.
  logic [Slots-1:0] first_free;
  logic [Slots-1:0] second_free;
  logic [Slots-1:0] last_free;
  logic direct_spare_valid_q;
  logic [SlotW-1:0] direct_spare_q;
  logic direct_port_valid_n_q;
  logic [SlotW-1:0] direct_port_n_q;
  logic direct_release_q;
  logic direct_reload;
  logic direct_drop;
  logic [Slots-1:0] direct_pick;
  logic [Slots-1:0] direct_back;

  assign first_free = first_set(free_q);
  assign second_free = first_set(free_q & ~first_free);
  assign last_free = last_set(free_q);
  assign reload = bind_spare | ~spare_valid_q;
  assign pick[0] = reload[0] ? first_free : '0;
  assign pick[1] = !reload[1] ? '0 : reload[0] ? second_free : first_free;
  assign direct_reload = (direct_bind_i || !direct_spare_valid_q) && !direct_release_q
      && (&spare_valid_q);
  assign direct_drop = direct_spare_valid_q && !direct_bind_i && !(&spare_valid_q);
  assign direct_pick = direct_reload ? (last_free & ~pick[0] & ~pick[1]) : '0;
  assign direct_back = decode(direct_release_q && !direct_bind_i, direct_spare_q);

  // CompAck
  logic [Slots-1:0] ack_onehot;
  logic ack_active;

  assign ack_onehot = decode(compack_valid_i, compack_slot_i);
  assign ack_active = compack_valid_i && active_q[compack_slot_i];
  assign entry_ack_valid_o = compack_valid_i && !active_q[compack_slot_i];
  assign entry_ack_idx_o = entry_q[compack_slot_i];
  assign wake_valid_o = ack_active && next_valid_q[compack_slot_i];
  assign wake_idx_o = next_q[compack_slot_i];

  // Newcomer CAM. A tail slot whose CompAck arrives now never wakes the
  // newcomer, so the newcomer starts awake.
  logic [Slots-1:0] line_match;
  logic [Slots-1:0] tail_match;

  for (genvar slot = 0; slot < Slots; slot++) begin : g_cam
    assign line_match[slot] = active_q[slot] && line_q[slot] == alloc_line_i;
  end

  assign tail_match = line_match & tail_q;
  assign alloc_behind_o = (tail_match & ~ack_onehot) != '0;
  assign alloc_match_o = line_match != '0;

  // Slot storage
  logic [Slots-1:0] handoff_onehot;
  logic [Slots-1:0] dat_bind_onehot;
  logic [Slots-1:0] rsp_bind_onehot;
  logic [Slots-1:0] mem_bind_onehot;
  logic [Slots-1:0] late_bind_onehot;
  logic [Slots-1:0] direct_bind_onehot;

  assign handoff_onehot = decode(handoff_i, handoff_slot_i);
  assign dat_bind_onehot = decode(dat_bind_i, dat_spare_o);
  assign rsp_bind_onehot = decode(rsp_bind_i, rsp_spare_o);
  assign mem_bind_onehot = decode(mem_bind_i, mem_spare_o);
  assign late_bind_onehot = decode(late_bind_i, late_spare_o);
  assign direct_bind_onehot = decode(direct_bind_i, direct_spare_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      spare_valid_q <= '0;
      spare_q <= '0;
      direct_spare_valid_q <= 1'b0;
      direct_spare_q <= '0;
      direct_port_valid_n_q <= 1'b1;
      direct_port_n_q <= '1;
      direct_release_q <= 1'b0;
      held_q <= '0;
      held_valid_q <= '0;
      held_sel_q <= '0;
      used_q <= '0;
    end else begin
      free_q <= (free_q & ~pick[0] & ~pick[1] & ~direct_pick) | ack_onehot | direct_back;
      direct_release_q <= direct_drop;
      if (direct_reload) begin
        direct_spare_valid_q <= direct_pick != '0;
        direct_spare_q <= encode(last_free);
        direct_port_valid_n_q <= direct_pick == '0;
        direct_port_n_q <= ~encode(last_free);
      end else if (direct_bind_i || direct_drop) begin
        direct_spare_valid_q  <= 1'b0;
        direct_port_valid_n_q <= 1'b1;
      end
      for (int unsigned spare = 0; spare < NumSpares; spare++) begin
        if (reload[spare]) begin
          spare_valid_q[spare] <= pick[spare] != '0;
          spare_q[spare] <= encode(pick[spare]);
        end
      end
      held_q <= waiting;
      held_valid_q <= claim_valid;
      held_sel_q <= claim_sel;
      if (!mem_waiting_i) begin
        held_q[PathMem] <= 1'b1;
        held_valid_q[PathMem] <= load_valid;
        held_sel_q[PathMem] <= load_sel;
      end
      used_q <= used_q + UsedW'(dat_bind_i) + UsedW'(rsp_bind_i) + UsedW'(mem_bind_i)
          + UsedW'(late_bind_i) + UsedW'(direct_bind_i) - UsedW'(compack_valid_i);
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bound_q[slot] <= 1'b0;
        active_q[slot] <= 1'b0;
        way_valid_q[slot] <= 1'b0;
        next_valid_q[slot] <= 1'b0;
        tail_q[slot] <= 1'b0;
      end else if (ack_onehot[slot]) begin
        bound_q[slot] <= 1'b0;
        active_q[slot] <= 1'b0;
        way_valid_q[slot] <= 1'b0;
        next_valid_q[slot] <= 1'b0;
        tail_q[slot] <= 1'b0;
      end else if (dat_bind_onehot[slot] || rsp_bind_onehot[slot] || mem_bind_onehot[slot]
          || late_bind_onehot[slot] || direct_bind_onehot[slot]) begin
        bound_q[slot] <= 1'b1;
      end else if (handoff_onehot[slot]) begin
        active_q[slot] <= 1'b1;
        way_valid_q[slot] <= handoff_way_valid_i;
        next_valid_q[slot] <= handoff_next_valid_i;
        tail_q[slot] <= handoff_tail_i;
      end else if (alloc_fire_i && tail_match[slot]) begin
        next_valid_q[slot] <= 1'b1;
        tail_q[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (dat_bind_onehot[slot]) begin
        entry_q[slot] <= dat_bind_entry_i;
      end else if (rsp_bind_onehot[slot]) begin
        entry_q[slot] <= rsp_bind_entry_i;
      end else if (mem_bind_onehot[slot]) begin
        entry_q[slot] <= mem_bind_entry_i;
      end else if (late_bind_onehot[slot]) begin
        entry_q[slot] <= late_bind_entry_i;
      end else if (direct_bind_onehot[slot]) begin
        entry_q[slot] <= direct_bind_entry_i;
      end
      if (handoff_onehot[slot]) begin
        line_q[slot] <= handoff_line_i;
        set_q[slot]  <= handoff_set_i;
        way_q[slot]  <= handoff_way_i;
        next_q[slot] <= handoff_next_i;
      end else if (alloc_fire_i && tail_match[slot]) begin
        next_q[slot] <= alloc_idx_i;
      end
    end
  end

  assign dat_spare_valid_o = claim_valid[0];
  assign dat_spare_o = spare_q[claim_sel[0]];
  assign rsp_spare_valid_o = claim_valid[1];
  assign rsp_spare_o = spare_q[claim_sel[1]];
  assign mem_load_spare_valid_o = load_valid;
  assign mem_load_spare_o = spare_q[load_sel];
  assign mem_spare_valid_o = claim_valid[PathMem];
  assign mem_spare_o = spare_q[claim_sel[PathMem]];
  assign late_spare_valid_o = late_valid;
  assign late_spare_o = spare_q[late_sel];
  assign direct_spare_valid_o = direct_spare_valid_q;
  assign direct_spare_o = direct_spare_q;
  assign direct_port_valid_o = !direct_port_valid_n_q;
  assign direct_port_o = ~direct_port_n_q;
  assign used_o = used_q;

  // Ways held by active slots of the queried set, answered a cycle later
  logic [Ways-1:0] excl_ways_d;

  always_comb begin
    excl_ways_d = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        if (active_q[slot] && way_valid_q[slot] && set_q[slot] == excl_set_i
            && way_q[slot] == WayW'(way)) begin
          excl_ways_d[way] = 1'b1;
        end
      end
    end
  end

  // A freed slot lifts its way's exclusion, so sleepers of its set try again
  logic freed_valid_q;
  logic [SetW-1:0] freed_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excl_ways_o   <= '0;
      freed_valid_q <= 1'b0;
      freed_set_q   <= '0;
    end else begin
      excl_ways_o   <= excl_ways_d;
      freed_valid_q <= ack_active;
      freed_set_q   <= set_q[compack_slot_i];
    end
  end

  assign freed_valid_o = freed_valid_q;
  assign freed_set_o   = freed_set_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  logic [Slots-1:0] spares;
  logic [Slots-1:0] direct_spare;
  assign spares = decode(spare_valid_q[0], spare_q[0]) | decode(spare_valid_q[1], spare_q[1]);
  assign direct_spare = decode(direct_spare_valid_q, direct_spare_q);

  // A slot is never taken twice, and a waiting job keeps its claim
  a_spares_differ: assert property (&spare_valid_q |-> spare_q[0] != spare_q[1]);
  a_claims_differ: assert property (claim_valid[0] && claim_valid[1] |-> claim_sel[0] != claim_sel[1]);
  a_claims_differ_mem: assert property (claim_valid[2] |-> !(claim_valid[0] && claim_sel[0] == claim_sel[2])
    && !(claim_valid[1] && claim_sel[1] == claim_sel[2]));
  a_late_differs: assert property (late_valid |-> !(claim_valid[0] && claim_sel[0] == late_sel)
    && !(claim_valid[1] && claim_sel[1] == late_sel) && !(claim_valid[2] && claim_sel[2] == late_sel));
  a_load_differs: assert property (load_valid |-> !(claim_valid[0] && claim_sel[0] == load_sel)
    && !(claim_valid[1] && claim_sel[1] == load_sel) && !(claim_valid[2] && claim_sel[2] == load_sel)
    && !(late_valid && late_sel == load_sel));
  a_late_spare: assert property (late_valid |-> spare_valid_q[late_sel]);
  a_load_spare: assert property (load_valid |-> spare_valid_q[load_sel]);
  a_late_bind_claimed: assert property (late_bind_i |-> late_valid && !mem_bind_i
    && !mem_spare_valid_o);
  a_load_not_waiting: assert property (mem_want_i |-> !mem_waiting_i);
  a_direct_port_copy: assert property (direct_port_valid_o == direct_spare_valid_q
    && direct_port_o == direct_spare_q);
  a_claim_valid_spare: assert property (claim_valid[0] |-> spare_valid_q[claim_sel[0]]);
  a_claim_valid_spare_rsp: assert property (claim_valid[1] |-> spare_valid_q[claim_sel[1]]);
  a_claim_valid_spare_mem: assert property (claim_valid[2] |-> spare_valid_q[claim_sel[2]]);
  a_bind_claimed: assert property ((binds & ~claim_valid) == '0);
  a_bind_unbound: assert property (((dat_bind_onehot | rsp_bind_onehot | mem_bind_onehot
    | late_bind_onehot | direct_bind_onehot) & (bound_q | free_q)) == '0);
  a_dat_claim_stable: assert property (dat_waiting_i |=> dat_spare_valid_o == $past(dat_spare_valid_o)
    && (!dat_spare_valid_o || dat_spare_o == $past(dat_spare_o)));
  a_rsp_claim_stable: assert property (rsp_waiting_i |=> rsp_spare_valid_o == $past(rsp_spare_valid_o)
    && (!rsp_spare_valid_o || rsp_spare_o == $past(rsp_spare_o)));
  a_mem_claim_stable: assert property (mem_waiting_i |=> mem_spare_valid_o == $past(mem_spare_valid_o)
    && (!mem_spare_valid_o || mem_spare_o == $past(mem_spare_o)));
  a_states_disjoint: assert property ((free_q & (spares | direct_spare | bound_q)) == '0
    && (spares & bound_q) == '0 && (direct_spare & (spares | bound_q)) == '0);
  a_direct_bind_spare: assert property (direct_bind_i |-> direct_spare_valid_q || direct_release_q);
  a_direct_release: assert property (direct_release_q |-> !direct_spare_valid_q
    && !free_q[direct_spare_q] && !bound_q[direct_spare_q] && (spares & decode(1'b1, direct_spare_q)) == '0);
  a_active_bound: assert property ((active_q & ~bound_q) == '0);
  a_used_count: assert property (32'(used_q) == 32'($countones(bound_q)));
  a_compack_bound: assert property (compack_valid_i |-> bound_q[compack_slot_i]);
  a_handoff_bound: assert property (handoff_i |-> bound_q[handoff_slot_i]
    && !active_q[handoff_slot_i] && !ack_onehot[handoff_slot_i]);
  a_one_tail: assert property ($onehot0(tail_match));
  a_one_line: assert property ($onehot0(line_match));
  // verilog_format: on
`endif

endmodule
