// Wide directory entry from its stored layout
module dhn_sf_entry_unpack #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned PayloadW = dhn_pkg::dir_payload_w(CFG),
    localparam int unsigned SetW = dhn_pkg::set_w(CFG)
) (
    input  logic               [PayloadW-1:0] payload_i,
    input  logic               [    SetW-1:0] set_i,
    output dhn_sf_pkg::entry_t                entry_o
);

  localparam int unsigned TagW = dhn_pkg::tag_w(CFG);
  localparam int unsigned AgentW = dhn_pkg::agent_w(CFG);
  localparam int unsigned NumAgents = CFG.NumAgents;
  localparam int unsigned SharerW = dhn_pkg::NumPointers * dhn_pkg::PointerW;
  localparam int unsigned CountW = dhn_sf_pkg::PointerCountW;
  localparam int unsigned FieldLsb = TagW + 3 + CountW;

  // Line from the tag and the hashed set
  logic [dhn_pkg::LineW-1:0] line;
  assign line = dhn_pkg::line_of(CFG, {payload_i[TagW-1:0], SetW'(0)}, dhn_pkg::MaxSetW'(set_i));

  if (CFG.PointerDir) begin : g_pointer
    logic coarse;
    assign coarse = payload_i[TagW+2];

    always_comb begin
      entry_o = '0;
      entry_o.line = line;
      entry_o.state = dhn_pkg::dir_state_e'(payload_i[TagW+:2]);
      entry_o.coarse = coarse;
      entry_o.count = payload_i[TagW+3+:CountW];
      entry_o.groups = coarse ? payload_i[FieldLsb+:dhn_pkg::NumGroups] : '0;
      entry_o.pointers = coarse ? '0 : payload_i[FieldLsb+:SharerW];
      entry_o.owner = payload_i[FieldLsb+SharerW+:dhn_pkg::AgentIdW];
      entry_o.region = payload_i[FieldLsb+SharerW+dhn_pkg::AgentIdW+:dhn_pkg::RegionIdxW];
    end
  end else begin : g_full
    always_comb begin
      entry_o = '0;
      entry_o.line = line;
      entry_o.state = dhn_pkg::dir_state_e'(payload_i[TagW+:2]);
      entry_o.presence[NumAgents-1:0] = payload_i[TagW+2+:NumAgents];
      entry_o.owner[AgentW-1:0] = payload_i[TagW+2+NumAgents+:AgentW];
      entry_o.region = payload_i[TagW+2+NumAgents+AgentW+:dhn_pkg::RegionIdxW];
    end
  end

endmodule
