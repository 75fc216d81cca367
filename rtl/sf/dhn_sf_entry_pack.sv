// Stored layout of a wide directory entry, tag in the low bits
module dhn_sf_entry_pack #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned PayloadW = dhn_pkg::dir_payload_w(CFG)
) (
    input  dhn_sf_pkg::entry_t                entry_i,
    output logic               [PayloadW-1:0] payload_o
);

  localparam int unsigned SetW = dhn_pkg::set_w(CFG);
  localparam int unsigned TagW = dhn_pkg::tag_w(CFG);
  localparam int unsigned AgentW = dhn_pkg::agent_w(CFG);
  localparam int unsigned NumAgents = CFG.NumAgents;
  localparam int unsigned SharerW = dhn_pkg::NumPointers * dhn_pkg::PointerW;

  logic [TagW-1:0] tag;
  assign tag = entry_i.line[dhn_pkg::LineW-1:SetW];

  if (CFG.PointerDir) begin : g_pointer
    logic [SharerW-1:0] sharers;
    assign sharers = entry_i.coarse ? SharerW'(entry_i.groups) : entry_i.pointers;
    assign payload_o = {
      entry_i.region, entry_i.owner, sharers, entry_i.count, entry_i.coarse, entry_i.state, tag
    };
  end else begin : g_full
    assign payload_o = {
      entry_i.region, entry_i.owner[AgentW-1:0], entry_i.presence[NumAgents-1:0], entry_i.state, tag
    };
  end

  // Set bits come from the operation, and the build leaves some fields idle
  logic unused_fields;
  if (CFG.PointerDir) begin : g_unused_pointer
    assign unused_fields = ^{entry_i.line[SetW-1:0], entry_i.presence};
  end else begin : g_unused_full
    assign unused_fields = ^{
      entry_i.line[SetW-1:0],
      entry_i.coarse,
      entry_i.count,
      entry_i.pointers,
      entry_i.groups,
      entry_i.presence[dhn_pkg::MaxAgents-1:NumAgents],
      entry_i.owner[dhn_pkg::AgentIdW-1:AgentW]
    };
  end

endmodule
