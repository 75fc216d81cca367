// One snoop-filter bank: the narrow way-valid word of each set and one wide
// SRAM per way, so a single way can be read or written on its own. Writes
// arrive as whole codewords, one per way, and a pending error injection flips
// the low one or two bits of the codeword being written. Read data comes back
// raw and is decoded by the pipeline after its bank select.
module dhn_sf_array #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    localparam int unsigned NumWays = CFG.NumWays,
    localparam int unsigned RowW = dhn_pkg::bank_row_w(CFG),
    localparam int unsigned PayloadW = dhn_pkg::dir_payload_w(CFG),
    localparam int unsigned WideCodeW = PayloadW + dhn_pkg::secded_check_w(PayloadW),
    localparam int unsigned NarrowW = dhn_pkg::narrow_payload_w(CFG),
    localparam int unsigned NarrowCodeW = NarrowW + dhn_pkg::secded_check_w(NarrowW)
) (
    input logic clk_i,
    input logic rst_ni,

    // Reads
    input logic               narrow_read_i,
    input logic [   RowW-1:0] narrow_read_row_i,
    input logic [NumWays-1:0] wide_read_i,
    input logic [   RowW-1:0] wide_read_row_i,

    // Writes
    input logic                   write_narrow_i,
    input logic [    NumWays-1:0] write_ways_i,
    input logic [       RowW-1:0] write_row_i,
    input logic [NarrowCodeW-1:0] write_narrow_code_i,
    input logic [  WideCodeW-1:0] write_wide_code_i  [NumWays],
    input logic [            1:0] flip_narrow_i,
    input logic [            1:0] flip_wide_i,

    output logic [NarrowCodeW-1:0] narrow_code_o,
    output logic [  WideCodeW-1:0] wide_code_o  [NumWays]
);

  localparam int unsigned Rows = CFG.NumSets / CFG.NumBanks;

  // Narrow word
  logic narrow_req;
  logic [RowW-1:0] narrow_addr;
  logic [NarrowCodeW-1:0] narrow_wdata;

  assign narrow_req   = narrow_read_i || write_narrow_i;
  assign narrow_addr  = narrow_read_i ? narrow_read_row_i : write_row_i;
  assign narrow_wdata = write_narrow_code_i ^ NarrowCodeW'(flip_narrow_i);

  dhn_sram_1p #(
      .Width(NarrowCodeW),
      .Depth(Rows)
  ) u_narrow (
      .clk_i  (clk_i),
      .req_i  (narrow_req),
      .we_i   (!narrow_read_i),
      .addr_i (narrow_addr),
      .wdata_i(narrow_wdata),
      .rdata_o(narrow_code_o)
  );

  // Wide ways
  for (genvar w = 0; w < NumWays; w++) begin : g_way
    logic way_req;
    logic [RowW-1:0] way_addr;
    logic [WideCodeW-1:0] way_wdata;

    assign way_req   = wide_read_i[w] || write_ways_i[w];
    assign way_addr  = wide_read_i[w] ? wide_read_row_i : write_row_i;

    // The late flip is gated per way, so no gate after the pop decision
    // drives more than one way's macros
    assign way_wdata = write_wide_code_i[w] ^ WideCodeW'(flip_wide_i & {2{write_ways_i[w]}});

    dhn_sram_1p #(
        .Width(WideCodeW),
        .Depth(Rows)
    ) u_wide (
        .clk_i  (clk_i),
        .req_i  (way_req),
        .we_i   (!wide_read_i[w]),
        .addr_i (way_addr),
        .wdata_i(way_wdata),
        .rdata_o(wide_code_o[w])
    );
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  a_narrow_port: assert property (!(narrow_read_i && write_narrow_i));
  a_wide_port: assert property ((wide_read_i & write_ways_i) == '0);
  // verilog_format: on
`endif

endmodule
