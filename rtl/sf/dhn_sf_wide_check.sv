// F4: wide way check and full tag compare. Tags and states are compared raw
// while the syndromes are formed. The raw hit way is selected here, because
// any correctable error makes the operation replay before it decides.
module dhn_sf_wide_check #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned PayloadW = dhn_pkg::dir_payload_w(CFG),
    localparam int unsigned WideCodeW = PayloadW + dhn_pkg::secded_check_w(PayloadW),
    localparam int unsigned TagW = dhn_pkg::tag_w(CFG),
    localparam int unsigned PartialW = dhn_pkg::PartialTagW,
    localparam int unsigned LineW = dhn_pkg::LineW
) (
    input logic [WideCodeW-1:0] code_i        [NumWays],
    input logic [  NumWays-1:0] read_i,
    input logic [  NumWays-1:0] narrow_valid_i,
    input logic [  NumWays-1:0] narrow_match_i,
    input logic                 rebuild_i,
    input logic [     TagW-1:0] tag_i,
    input logic [  NumWays-1:0] way_enable_i,
    input logic [  NumWays-1:0] way_draining_i,
    input logic [  NumWays-1:0] excluded_i,

    output logic [PayloadW-1:0] payload_o    [NumWays],
    output logic [ NumWays-1:0] single_err_o,
    output logic [ NumWays-1:0] double_err_o,
    output logic [ NumWays-1:0] hit_o,
    output logic [ NumWays-1:0] damaged_o,
    output logic [PayloadW-1:0] hit_payload_o,
    output logic [ NumWays-1:0] valid_o,
    output logic [ NumWays-1:0] free_o,
    output logic [ NumWays-1:0] movable_o,
    output logic [ NumWays-1:0] candidate_o,
    output logic [PartialW-1:0] partial_o    [NumWays]
);

  localparam int unsigned StateLsb = TagW;

  logic [PartialW-1:0] request_partial;
  logic [ NumWays-1:0] acted;
  logic [ NumWays-1:0] raw_hit;
  logic [ NumWays-1:0] present;

  assign request_partial = dhn_sf_pkg::partial_tag(LineW'(tag_i));

  for (genvar w = 0; w < NumWays; w++) begin : g_way
    logic [dhn_pkg::secded_check_w(PayloadW)-1:0] syndrome;
    logic single_err;
    logic double_err;
    logic [PartialW-1:0] raw_partial;
    logic [PartialW-1:0] partial;

    dhn_secded_dec #(
        .DataW(PayloadW)
    ) u_dec (
        .code_i      (code_i[w]),
        .data_o      (payload_o[w]),
        .syndrome_o  (syndrome),
        .single_err_o(single_err),
        .double_err_o(double_err)
    );

    logic unused_syndrome;
    assign unused_syndrome = ^syndrome;

    // Errors count only in ways the narrow word calls valid, unless it is
    // being rebuilt, because a free way may hold anything
    assign acted[w] = read_i[w] && (rebuild_i || narrow_valid_i[w]);
    assign single_err_o[w] = acted[w] && single_err;
    assign double_err_o[w] = acted[w] && double_err;

    assign raw_hit[w] = acted[w] && (code_i[w][TagW-1:0] == tag_i)
        && (code_i[w][StateLsb+:2] != dhn_pkg::DirI);
    assign hit_o[w] = raw_hit[w];

    assign raw_partial = dhn_sf_pkg::partial_tag(LineW'(code_i[w][TagW-1:0]));
    assign partial = dhn_sf_pkg::partial_tag(LineW'(payload_o[w][TagW-1:0]));
    assign damaged_o[w] = double_err_o[w] && (rebuild_i ? raw_partial == request_partial
        : narrow_match_i[w]);

    // Rebuilt narrow slot. A damaged way stays valid under its raw partial tag.
    assign present[w] = read_i[w] && (double_err || (payload_o[w][StateLsb+:2] != dhn_pkg::DirI));
    assign partial_o[w] = double_err ? raw_partial : partial;
  end

  // Raw hit way
  always_comb begin
    hit_payload_o = '0;
    for (int unsigned w = 0; w < NumWays; w++) begin
      hit_payload_o |= raw_hit[w] ? code_i[w][PayloadW-1:0] : '0;
    end
  end

  // Occupancy and victim candidates
  assign valid_o = way_enable_i & (rebuild_i ? present : narrow_valid_i);
  assign free_o = way_enable_i & ~way_draining_i & ~valid_o;
  assign movable_o = valid_o & read_i & ~excluded_i & ~double_err_o;
  assign candidate_o = movable_o & ~way_draining_i;

endmodule
