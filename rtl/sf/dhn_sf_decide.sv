// F5 decision tables. From the request, the clean hit entry (if any) with
// the holders that F4 decoded from it, and whether a damaged way shares the
// partial tag, we work out the snoops, the grant and the next directory
// entry. A lookup pass follows the request table, a damaged entry with no
// clean hit gets a broadcast first, and the rewrite pass after it builds an
// exact entry from the holders the snoops found.
module dhn_sf_decide #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type op_t = dhn_pkg::pipe_op_t
) (
    input  op_t                                               op_i,
    input  logic                                              hit_i,
    input  dhn_sf_pkg::entry_t                                entry_i,
    input  logic                     [dhn_pkg::MaxAgents-1:0] holders_i,
    input  logic                                              requester_held_i,
    input  logic                                              damaged_i,
    input  dhn_sf_pkg::pointer_set_t                          exact_i,
    input  dhn_sf_pkg::found_t                                found_i,
    output dhn_sf_pkg::decision_t                             decision_o
);

  import dhn_pkg::*;
  import dhn_sf_pkg::entry_t;
  import dhn_sf_pkg::decision_t;

  localparam bit Pointer = CFG.PointerDir;
  localparam int unsigned CountW = dhn_sf_pkg::PointerCountW;
  localparam logic [MaxAgents-1:0] AllAgents = MaxAgents'((65'd1 << CFG.NumAgents) - 1);

  logic [AgentIdW-1:0] requester;
  logic [MaxAgents-1:0] requester_bit;
  logic [MaxAgents-1:0] holders;
  logic [MaxAgents-1:0] others;
  logic owned;
  logic owner_is_requester;
  logic requester_holds;
  logic [MaxAgents-1:0] found;

  assign requester = op_i.requester;
  assign requester_bit = dhn_sf_pkg::agent_bit(requester);
  assign holders = holders_i & AllAgents;
  assign others = holders & ~requester_bit;
  assign owned = entry_i.state inside {DirU, DirO};
  assign owner_is_requester = owned && entry_i.owner == requester;

  // A coarse group bit does not prove that the requester still holds the
  // line, so only the recorded owner counts as holding it
  assign requester_holds = hit_i && entry_i.state inside {DirS, DirO}
      && (entry_i.coarse ? (entry_i.state == DirO && owner_is_requester) : requester_held_i);

  // No holder is left once the requester is removed, the same as no_holders
  // of remove_holder. A pointer entry names the requester exactly when
  // requester_held_i is set, so we need neither the pointer compares nor the
  // decrement here.
  logic requester_last;

  if (Pointer) begin : g_last_pointer
    assign requester_last = entry_i.coarse ? entry_i.groups == '0
        : entry_i.count == '0 || (entry_i.count == CountW'(1) && requester_held_i);
  end else begin : g_last_presence
    assign requester_last = others == '0;
  end

  // Holders reported by the snoops of a broadcast. F4 has already found
  // whether there are none, one or only the owner, and which one.
  assign found = op_i.holders & AllAgents;

  function automatic entry_t unique_entry(entry_t entry, logic [AgentIdW-1:0] agent);
    entry_t next;
    next = dhn_sf_pkg::only_holder(entry, agent, Pointer);
    next.state = DirU;
    next.owner = agent;
    return next;
  endfunction

  function automatic decision_t snoop(decision_t base, snp_op_e kind,
                                      logic [MaxAgents-1:0] targets);
    decision_t next;
    next = base;
    next.snoop_valid = targets != '0;
    next.snoop_op = kind;
    next.snoop_targets = targets;
    return next;
  endfunction

  // Lookup pass with the entry as read
  decision_t lookup;
  req_op_e   lookup_op;

  always_comb begin
    lookup = '0;
    lookup.snoop_op = SnpOnce;
    lookup.grant = GrantNone;
    lookup.grant_state = StI;
    lookup.next_entry = entry_i;

    // CleanUnique from an agent that may have lost the line is a ReadUnique
    lookup_op = op_i.op;
    if (op_i.op == ReqCleanUnique && !requester_holds) begin
      lookup_op = ReqReadUnique;
    end

    case (lookup_op)
      ReqReadShared: begin
        lookup.grant = GrantCompData;
        lookup.write_entry = 1'b1;
        if (!hit_i) begin
          lookup.mem_read = op_i.region_hit;
          lookup.grant_state = StUC;
          lookup.allocate = 1'b1;
          lookup.next_entry = unique_entry('0, requester);
        end else if (entry_i.state == DirS) begin
          lookup.mem_read = op_i.region_hit;
          lookup.grant_state = StSC;
          lookup.next_entry = dhn_sf_pkg::add_holder(entry_i, requester, Pointer);
        end else begin
          lookup = snoop(lookup, SnpSharedFwd, dhn_sf_pkg::agent_bit(entry_i.owner));
          lookup.grant_state = StSC;
          lookup.next_entry = dhn_sf_pkg::add_holder(entry_i, requester, Pointer);
          lookup.next_entry.state = DirO;
        end
      end

      ReqReadUnique: begin
        lookup.grant = GrantCompData;
        lookup.grant_state = StUC;
        lookup.write_entry = 1'b1;
        lookup.allocate = !hit_i;
        lookup.next_entry = unique_entry(entry_i, requester);
        if (!hit_i) begin
          lookup.mem_read = op_i.region_hit;
        end else if (entry_i.state == DirU && !owner_is_requester) begin
          lookup = snoop(lookup, SnpUniqueFwd, dhn_sf_pkg::agent_bit(entry_i.owner));
        end else if (entry_i.state == DirU) begin
          lookup.mem_read = op_i.region_hit;
        end else begin
          lookup = snoop(lookup, SnpUnique, others);
          lookup.mem_read = op_i.region_hit && entry_i.state == DirS;
        end
      end

      ReqCleanUnique: begin
        lookup = snoop(lookup, SnpUnique, others);
        lookup.grant = GrantComp;
        lookup.grant_state = (entry_i.state == DirO && owner_is_requester) ? StUD : StUC;
        lookup.write_entry = 1'b1;
        lookup.next_entry = unique_entry(entry_i, requester);
      end

      ReqMakeUnique: begin
        lookup.grant = GrantComp;
        lookup.grant_state = StUD;
        lookup.write_entry = 1'b1;
        lookup.allocate = !hit_i;
        lookup.next_entry = unique_entry(entry_i, requester);
        if (hit_i) begin
          lookup = snoop(lookup, SnpMakeInvalid, others);
        end
      end

      ReqWriteBackFull: begin
        if (hit_i && owner_is_requester) begin
          lookup.grant = GrantWbGrant;
          lookup.mem_write = 1'b1;
          lookup.write_entry = 1'b1;
          lookup.next_entry = dhn_sf_pkg::remove_holder(entry_i, requester, Pointer);
          lookup.next_entry.state = DirS;
          lookup.entry_freed = entry_i.state == DirU || requester_last;
        end else begin
          lookup.grant = GrantComp;
        end
      end

      ReqEvict: begin
        lookup.grant = GrantComp;
        if (hit_i && requester_held_i) begin
          lookup.write_entry = 1'b1;
          lookup.next_entry  = dhn_sf_pkg::remove_holder(entry_i, requester, Pointer);
          if (owner_is_requester) lookup.next_entry.state = DirS;
          lookup.entry_freed = (entry_i.state == DirU && owner_is_requester) || requester_last;
        end
      end

      ReqIoRead: begin
        lookup.grant = GrantIo;
        if (hit_i && owned) begin
          lookup = snoop(lookup, SnpOnce, dhn_sf_pkg::agent_bit(entry_i.owner));
        end else begin
          lookup.mem_read = op_i.region_hit;
        end
      end

      ReqIoWriteFull, ReqIoWritePart: begin
        lookup.grant = GrantIo;
        lookup.mem_write = 1'b1;
        if (hit_i) begin
          lookup = snoop(lookup, (op_i.op == ReqIoWriteFull) ? SnpMakeInvalid : SnpUnique, holders);
          lookup.write_entry = 1'b1;
          lookup.entry_freed = 1'b1;
        end
      end

      default: begin
        // Atomics invalidate every holder, the requester included
        lookup.grant = GrantAtomic;
        lookup.mem_write = 1'b1;
        if (hit_i) begin
          lookup = snoop(lookup, SnpUnique, holders);
          lookup.mem_read = op_i.region_hit && entry_i.state == DirS;
          lookup.write_entry = 1'b1;
          lookup.entry_freed = 1'b1;
        end else begin
          lookup.mem_read = op_i.region_hit;
        end
      end
    endcase
  end

  // First pass on a damaged way: every agent is snooped with the request's
  // own snoop type and the directory is left alone. A WriteBackFull only asks
  // its requester whether it is still dirty.
  decision_t broadcast;

  always_comb begin
    broadcast = '0;
    broadcast.grant_state = StI;
    broadcast.broadcast = 1'b1;
    broadcast.next_entry = entry_i;
    broadcast = snoop(broadcast, SnpUnique, AllAgents);
    case (op_i.op)
      ReqReadShared: begin
        broadcast = snoop(broadcast, SnpShared, AllAgents & ~requester_bit);
        broadcast.grant = GrantCompData;
        broadcast.grant_state = StSC;
      end
      ReqReadUnique, ReqCleanUnique: begin
        broadcast.grant = GrantCompData;
        broadcast.grant_state = StUC;
      end
      ReqMakeUnique: begin
        broadcast = snoop(broadcast, SnpMakeInvalid, AllAgents);
        broadcast.grant = GrantComp;
        broadcast.grant_state = StUD;
      end
      ReqIoRead: begin
        broadcast = snoop(broadcast, SnpOnce, AllAgents);
        broadcast.grant = GrantIo;
      end
      ReqIoWriteFull: begin
        broadcast = snoop(broadcast, SnpMakeInvalid, AllAgents);
        broadcast.grant = GrantIo;
        broadcast.mem_write = 1'b1;
      end
      ReqIoWritePart: begin
        broadcast.grant = GrantIo;
        broadcast.mem_write = 1'b1;
      end
      ReqWriteBackFull: begin
        broadcast = snoop(broadcast, SnpOnce, requester_bit);
        broadcast.broadcast = 1'b0;
        broadcast.grant = GrantWbGrant;
        broadcast.mem_write = 1'b1;
      end
      ReqEvict: begin
        broadcast = snoop(broadcast, SnpOnce, '0);
        broadcast.broadcast = 1'b0;
        broadcast.grant = GrantComp;
      end
      default: begin
        broadcast.grant = GrantAtomic;
        broadcast.mem_write = 1'b1;
      end
    endcase
  end

  // Rewrite pass: an exact entry from the snoop answers and the grant. A lone
  // holder with no dirty owner is recorded as the owner of a U entry, because
  // it may have answered from UC.
  decision_t rewrite;
  entry_t found_entry;

  always_comb begin
    found_entry = dhn_sf_pkg::exact_holders(entry_i, found, exact_i, Pointer);
    found_entry.state = DirS;
    if (op_i.owner_valid) begin
      found_entry.owner = op_i.owner;
      found_entry.state = found_i.only_owner ? DirU : DirO;
    end else if (found_i.single) begin
      found_entry.owner = found_i.index;
      found_entry.state = DirU;
    end

    rewrite = '0;
    rewrite.snoop_op = SnpOnce;
    rewrite.grant = broadcast.grant;
    rewrite.grant_state = broadcast.grant_state;
    rewrite.mem_write = broadcast.mem_write;
    rewrite.next_entry = found_entry;
    case (op_i.op)
      ReqReadShared: begin
        if (found_i.none) begin
          rewrite.grant_state = StUC;
          rewrite.next_entry  = unique_entry(entry_i, requester);
        end else begin
          rewrite.next_entry = dhn_sf_pkg::add_holder(found_entry, requester, Pointer);
          rewrite.next_entry.state = op_i.owner_valid ? DirO : DirS;
          rewrite.next_entry.owner = op_i.owner;
        end
      end
      ReqReadUnique, ReqCleanUnique, ReqMakeUnique: begin
        rewrite.next_entry = unique_entry(entry_i, requester);
      end
      ReqWriteBackFull, ReqEvict: begin
        rewrite.next_entry.state = DirI;
      end
      default: begin
        if (found_i.none) rewrite.next_entry.state = DirI;
      end
    endcase
    rewrite.write_entry = hit_i || rewrite.next_entry.state != DirI;
    rewrite.allocate = !hit_i && rewrite.next_entry.state != DirI;
    rewrite.entry_freed = hit_i && rewrite.next_entry.state == DirI;
  end

  always_comb begin
    if (op_i.pass == PassRewrite) begin
      decision_o = rewrite;
    end else if (!hit_i && damaged_i) begin
      decision_o = broadcast;
    end else begin
      decision_o = lookup;
    end
  end

  // Not needed for the decision
  logic unused_fields;
  assign unused_fields = ^{
      op_i.poc_idx, op_i.first_pass, op_i.line, op_i.set, op_i.region_late, op_i.txn, op_i.direct
  };

endmodule
