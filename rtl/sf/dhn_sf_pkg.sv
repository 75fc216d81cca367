// Snoop-filter pipeline types and sharer arithmetic
package dhn_sf_pkg;

  localparam int unsigned PointerCountW = 3;

  // Directory entry as the pipeline works on it, one layout for both builds.
  // Full-map uses presence and owner. Pointer uses coarse, count, pointers
  // (or groups when coarse) and owner. Only dhn_sf_entry_pack and
  // dhn_sf_entry_unpack know the stored bit layout.
  typedef struct packed {
    dhn_pkg::dir_state_e state;
    logic [dhn_pkg::LineW-1:0] line;
    logic coarse;
    logic [PointerCountW-1:0] count;
    logic [dhn_pkg::NumPointers-1:0][dhn_pkg::PointerW-1:0] pointers;
    logic [dhn_pkg::NumGroups-1:0] groups;
    logic [dhn_pkg::MaxAgents-1:0] presence;
    logic [dhn_pkg::AgentIdW-1:0] owner;
    logic [dhn_pkg::RegionIdxW-1:0] region;
  } entry_t;

  // Exact holder set in Pointer form, built ahead of F5 for a rewrite pass
  typedef struct packed {
    logic fits;
    logic [PointerCountW-1:0] count;
    logic [dhn_pkg::NumPointers-1:0][dhn_pkg::PointerW-1:0] pointers;
    logic [dhn_pkg::NumGroups-1:0] groups;
  } pointer_set_t;

  // Holders that the snoops of a broadcast found, summed up in F4 for the
  // rewrite pass
  typedef struct packed {
    logic none;
    logic single;
    logic only_owner;
    logic [dhn_pkg::AgentIdW-1:0] index;
  } found_t;

  // F5 decision for one request, before the pipeline adds the way and region
  typedef struct packed {
    logic snoop_valid;
    dhn_pkg::snp_op_e snoop_op;
    logic [dhn_pkg::MaxAgents-1:0] snoop_targets;
    logic broadcast;
    logic mem_read;
    logic mem_write;
    dhn_pkg::grant_kind_e grant;
    dhn_pkg::line_state_e grant_state;
    logic write_entry;
    logic allocate;
    logic entry_freed;
    entry_t next_entry;
  } decision_t;

  // Partial tag of the narrow array. Every tag bit is folded in by XOR, so
  // lines whose low tag bits agree (buffers 512 MiB apart) still differ.
  function automatic logic [dhn_pkg::PartialTagW-1:0] partial_tag(logic [dhn_pkg::LineW-1:0] tag);
    logic [dhn_pkg::PartialTagW-1:0] folded;
    folded = '0;
    for (int unsigned i = 0; i < dhn_pkg::LineW; i++) begin
      folded[i%dhn_pkg::PartialTagW] ^= tag[i];
    end
    return folded;
  endfunction

  // Passes that may end in a new entry. A rewrite pass after an error
  // broadcast writes an exact entry whatever the request was.
  function automatic logic may_allocate(dhn_pkg::req_op_e op, dhn_pkg::pipe_pass_e pass);
    return dhn_pkg::allocates(op) || pass == dhn_pkg::PassRewrite;
  endfunction

  // The sharer helpers take a whole entry or agent id and read only the
  // fields they need
  // verilator lint_off UNUSEDSIGNAL

  // Decoders are written as compares rather than shifts. Yosys's resource
  // sharing tries to prove every pair of shifts exclusive, and the holder
  // decodes of sixteen ways took it over half an hour in Pointer.
  function automatic logic [dhn_pkg::MaxAgents-1:0] agent_bit(logic [dhn_pkg::AgentIdW-1:0] agent);
    logic [dhn_pkg::MaxAgents-1:0] bits;
    for (int unsigned a = 0; a < dhn_pkg::MaxAgents; a++) begin
      bits[a] = agent == dhn_pkg::AgentIdW'(a);
    end
    return bits;
  endfunction

  function automatic logic [dhn_pkg::NumGroups-1:0] group_bit(logic [dhn_pkg::AgentIdW-1:0] agent);
    return dhn_pkg::NumGroups'(1) << agent[dhn_pkg::AgentIdW-1:2];
  endfunction

  function automatic logic [dhn_pkg::NumGroups-1:0] groups_of(
      logic [dhn_pkg::MaxAgents-1:0] agents);
    logic [dhn_pkg::NumGroups-1:0] groups;
    for (int unsigned g = 0; g < dhn_pkg::NumGroups; g++) begin
      groups[g] = |agents[g*dhn_pkg::GroupSize+:dhn_pkg::GroupSize];
    end
    return groups;
  endfunction

  // Every agent the entry may name. A coarse entry names whole groups.
  function automatic logic [dhn_pkg::MaxAgents-1:0] holders_of(entry_t entry, logic pointer_dir);
    logic [dhn_pkg::MaxAgents-1:0] holders;
    holders = '0;
    if (!pointer_dir) begin
      holders = entry.presence;
    end else if (entry.coarse) begin
      for (int unsigned g = 0; g < dhn_pkg::NumGroups; g++) begin
        holders[g*dhn_pkg::GroupSize+:dhn_pkg::GroupSize] = {dhn_pkg::GroupSize{entry.groups[g]}};
      end
    end else begin
      for (int unsigned p = 0; p < dhn_pkg::NumPointers; p++) begin
        if (PointerCountW'(p) < entry.count) holders |= agent_bit(entry.pointers[p]);
      end
    end
    return holders;
  endfunction

  // The requester is named exactly (a coarse entry can only say "maybe")
  function automatic logic names_exactly(entry_t entry, logic [dhn_pkg::AgentIdW-1:0] agent,
                                         logic pointer_dir);
    if (pointer_dir && entry.coarse) return 1'b0;
    return holders_of(entry, pointer_dir) [agent];
  endfunction

  // Add one holder. A full pointer set turns coarse.
  function automatic entry_t add_holder(entry_t entry, logic [dhn_pkg::AgentIdW-1:0] agent,
                                        logic pointer_dir);
    entry_t next;
    logic   present;
    next = entry;
    if (!pointer_dir) begin
      next.presence = entry.presence | agent_bit(agent);
    end else if (entry.coarse) begin
      next.groups = entry.groups | group_bit(agent);
    end else begin
      present = 1'b0;
      for (int unsigned p = 0; p < dhn_pkg::NumPointers; p++) begin
        if (PointerCountW'(p) < entry.count && entry.pointers[p] == agent) present = 1'b1;
      end
      if (!present && entry.count < PointerCountW'(dhn_pkg::NumPointers)) begin
        next.pointers[entry.count[1:0]] = agent;
        next.count = entry.count + 1'b1;
      end else if (!present) begin
        next.coarse = 1'b1;
        next.count = '0;
        next.pointers = '0;
        next.groups = group_bit(agent);
        for (int unsigned p = 0; p < dhn_pkg::NumPointers; p++) begin
          next.groups |= group_bit(entry.pointers[p]);
        end
      end
    end
    return next;
  endfunction

  // Remove one holder. A coarse entry keeps its group bit, because another
  // agent of the group may still hold the line.
  function automatic entry_t remove_holder(entry_t entry, logic [dhn_pkg::AgentIdW-1:0] agent,
                                           logic pointer_dir);
    entry_t next;
    logic found;
    logic [1:0] slot;
    logic [1:0] last_slot;
    next = entry;
    found = 1'b0;
    slot = '0;
    last_slot = entry.count[1:0] - 2'd1;
    if (!pointer_dir) begin
      next.presence = entry.presence & ~agent_bit(agent);
    end else if (!entry.coarse) begin
      for (int unsigned p = 0; p < dhn_pkg::NumPointers; p++) begin
        if (PointerCountW'(p) < entry.count && entry.pointers[p] == agent) begin
          found = 1'b1;
          slot  = 2'(p);
        end
      end
      if (found) begin
        next.pointers[slot] = entry.pointers[last_slot];
        next.pointers[last_slot] = '0;
        next.count = entry.count - 1'b1;
      end
    end
    return next;
  endfunction

  // Holder set of exactly one agent
  function automatic entry_t only_holder(entry_t entry, logic [dhn_pkg::AgentIdW-1:0] agent,
                                         logic pointer_dir);
    entry_t next;
    next = entry;
    next.presence = '0;
    next.coarse = 1'b0;
    next.count = '0;
    next.pointers = '0;
    next.groups = '0;
    if (!pointer_dir) begin
      next.presence = agent_bit(agent);
    end else begin
      next.count = PointerCountW'(1);
      next.pointers[0] = agent;
    end
    return next;
  endfunction

  // Holder set taken from an exact vector (rewrite pass)
  function automatic entry_t exact_holders(entry_t entry, logic [dhn_pkg::MaxAgents-1:0] agents,
                                           pointer_set_t encoded, logic pointer_dir);
    entry_t next;
    next = entry;
    next.presence = '0;
    next.coarse = 1'b0;
    next.count = '0;
    next.pointers = '0;
    next.groups = '0;
    if (!pointer_dir) begin
      next.presence = agents;
    end else if (encoded.fits) begin
      next.count = encoded.count;
      next.pointers = encoded.pointers;
    end else begin
      next.coarse = 1'b1;
      next.groups = encoded.groups;
    end
    return next;
  endfunction

  function automatic logic no_holders(entry_t entry, logic pointer_dir);
    if (!pointer_dir) return entry.presence == '0;
    if (entry.coarse) return entry.groups == '0;
    return entry.count == '0;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Lowest set bit of an agent vector, and whether there was one. The
  // prefix OR keeps it a log-depth network rather than a priority chain.
  function automatic logic [dhn_pkg::MaxAgents-1:0] lowest_agent(
      logic [dhn_pkg::MaxAgents-1:0] agents);
    logic [dhn_pkg::MaxAgents-1:0] span;
    span = agents;
    for (int unsigned distance = 1; distance < dhn_pkg::MaxAgents; distance *= 2) begin
      span = span | (span << distance);
    end
    return agents & ~(span << 1);
  endfunction

  function automatic logic [dhn_pkg::AgentIdW-1:0] agent_index(
      logic [dhn_pkg::MaxAgents-1:0] onehot);
    logic [dhn_pkg::AgentIdW-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < dhn_pkg::MaxAgents; i++) begin
      index |= onehot[i] ? dhn_pkg::AgentIdW'(i) : '0;
    end
    return index;
  endfunction

endpackage
