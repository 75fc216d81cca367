// F2: narrow word check, partial-tag compare and choice of wide ways to read.
// The compare and the free vector use the raw word while the syndrome is
// formed, and the error flags only gate the read mask at the end.
module dhn_sf_narrow_check #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned NarrowW = dhn_pkg::narrow_payload_w(CFG),
    localparam int unsigned NarrowCodeW = NarrowW + dhn_pkg::secded_check_w(NarrowW),
    localparam int unsigned PartialW = dhn_pkg::PartialTagW
) (
    input logic [NarrowCodeW-1:0] code_i,
    input logic                   narrow_read_i,
    input logic [   PartialW-1:0] partial_i,
    input logic                   may_allocate_i,
    input logic                   region_hit_i,
    input logic                   walk_i,
    input logic [    NumWays-1:0] walk_ways_i,
    input logic [    NumWays-1:0] way_enable_i,
    input logic [    NumWays-1:0] way_draining_i,

    output logic [NarrowW-1:0] payload_o,
    output logic [NumWays-1:0] valid_o,
    output logic [NumWays-1:0] match_o,
    output logic [NumWays-1:0] free_o,
    output logic [NumWays-1:0] read_o,
    output logic               single_err_o,
    output logic               double_err_o
);

  localparam int unsigned SlotW = 1 + PartialW;

  // Check
  logic [dhn_pkg::secded_check_w(NarrowW)-1:0] syndrome;
  logic single_err;
  logic double_err;

  dhn_secded_dec #(
      .DataW(NarrowW)
  ) u_dec (
      .code_i      (code_i),
      .data_o      (payload_o),
      .syndrome_o  (syndrome),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  logic unused_syndrome;
  assign unused_syndrome = ^syndrome;

  assign single_err_o = narrow_read_i && single_err;
  assign double_err_o = narrow_read_i && double_err;

  // Compare on raw slots
  logic [NumWays-1:0] raw_valid;
  logic [NumWays-1:0] raw_match;

  for (genvar w = 0; w < NumWays; w++) begin : g_way
    assign raw_valid[w] = code_i[w*SlotW] && way_enable_i[w];
    assign raw_match[w] = raw_valid[w] && (code_i[w*SlotW+1+:PartialW] == partial_i);
    assign valid_o[w]   = payload_o[w*SlotW] && way_enable_i[w];
    assign match_o[w]   = valid_o[w] && (payload_o[w*SlotW+1+:PartialW] == partial_i);
  end

  logic [NumWays-1:0] raw_free;
  logic raw_full;

  assign raw_free = way_enable_i & ~way_draining_i & ~raw_valid;
  assign raw_full = raw_free == '0;
  assign free_o   = way_enable_i & ~way_draining_i & ~valid_o;

  // Wide ways to read
  logic [NumWays-1:0] lookup_read;

  always_comb begin
    lookup_read = '0;
    if (walk_i) begin
      lookup_read = raw_valid & walk_ways_i;
    end else if (may_allocate_i && raw_full) begin
      lookup_read = way_enable_i;
    end else if (region_hit_i) begin
      lookup_read = raw_match;
    end
  end

  always_comb begin
    read_o = '0;
    if (narrow_read_i && double_err) begin
      read_o = way_enable_i;
    end else if (narrow_read_i && !single_err) begin
      read_o = lookup_read;
    end
  end

endmodule
