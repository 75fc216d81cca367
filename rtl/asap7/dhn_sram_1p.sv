// Single-port RAM for ASAP7.
//
// Arrays of up to 4,096 bits stay in flops, as in the generic model. Larger
// arrays are tiled from the one fakeram macro that covers Depth x Width with
// the least area, in rows on the upper address bits and columns across the
// word. The row of the last access is registered and selects the read data, so
// an idle cycle leaves rdata_o as it was, and a write returns the old word.
module dhn_sram_1p #(
    parameter  int unsigned Width = 64,
    parameter  int unsigned Depth = 1024,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned MaxFlopBits = 4096;
  localparam int unsigned NumMacros = 8;

  // Halo and pin access per macro, in square micrometres. It keeps the choice
  // away from tilings of many small macros.
  localparam int unsigned MacroOverhead = 200;

  typedef struct packed {
    int unsigned words;
    int unsigned bits;
    int unsigned area;
  } shape_t;

  // Macro shapes, area in square micrometres
  function automatic shape_t macro_shape(int unsigned index);
    shape_t shape;
    case (index)
      0: shape = '{words: 128, bits: 64, area: 344};  // fakeram7_128x64
      1: shape = '{words: 256, bits: 32, area: 344};  // fakeram7_256x32
      2: shape = '{words: 256, bits: 34, area: 365};  // fakeram7_256x34
      3: shape = '{words: 256, bits: 64, area: 688};  // fakeram_256x64
      4: shape = '{words: 256, bits: 128, area: 1376};  // fakeram_256x128
      5: shape = '{words: 2048, bits: 39, area: 3354};  // fakeram7_2048x39
      6: shape = '{words: 64, bits: 256, area: 1517};  // fakeram7_64x256
      7: shape = '{words: 512, bits: 8, area: 172};  // fakeram_512x8
      default: shape = '{words: 1, bits: 1, area: 0};
    endcase
    return shape;
  endfunction

  function automatic int unsigned macro_cost(int unsigned index);
    shape_t shape = macro_shape(index);
    return ((Depth + shape.words - 1) / shape.words) * ((Width + shape.bits - 1) / shape.bits)
        * (shape.area + MacroOverhead);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best = 0;
    for (int unsigned index = 1; index < NumMacros; index++) begin
      if (macro_cost(index) < macro_cost(best)) begin
        best = index;
      end
    end
    return best;
  endfunction

`ifndef SYNTHESIS
  // Random contents for tests that start from an unknown array. Macro tiles
  // fill themselves in the same time step. Arrays kept in flops rely on the
  // simulator's random initial values instead (+verilator+rand+reset+2),
  // because a second process writing them would break the always_ff rule.
  event randomize_event;

  function automatic void randomize_contents();
    ->randomize_event;
  endfunction
`endif

  if (Width * Depth <= MaxFlopBits) begin : g_flops
    logic [Width-1:0] memory_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        rdata_o <= memory_q[addr_i];
        if (we_i) begin
          memory_q[addr_i] <= wdata_i;
        end
      end
    end

`ifndef SYNTHESIS
    always @(randomize_event) begin
      $display("%m: array kept in flops, contents left at their initial values");
    end
`endif

  end else begin : g_macros
    localparam int unsigned Macro = best_macro();
    localparam shape_t Shape = macro_shape(Macro);
    localparam int unsigned Words = Shape.words;
    localparam int unsigned Bits = Shape.bits;
    localparam int unsigned Rows = (Depth + Words - 1) / Words;
    localparam int unsigned Columns = (Width + Bits - 1) / Bits;
    localparam int unsigned MacroAddrW = $clog2(Words);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedW = Columns * Bits;

    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row_select;
    logic [RowW-1:0] row_q;
    logic [Rows-1:0] row_enable;
    logic [PaddedW-1:0] wdata_padded;
    logic [PaddedW-1:0] row_rdata[Rows];
    logic [PaddedW-1:0] rdata_padded;

    // Address split
    assign macro_addr   = MacroAddrW'(addr_i);
    assign row_select   = RowW'(32'(addr_i) >> MacroAddrW);
    assign wdata_padded = PaddedW'(wdata_i);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign row_enable[row] = req_i && row_select == RowW'(row);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        case (Macro)
          0: begin : g_fakeram7_128x64
            fakeram7_128x64 u_macro (
                .rd_out (row_rdata[row][column*Bits+:Bits]),
                .addr_in(macro_addr),
                .we_in  (we_i),
                .wd_in  (wdata_padded[column*Bits+:Bits]),
                .clk    (clk_i),
                .ce_in  (row_enable[row])
            );
`ifndef SYNTHESIS
            always @(randomize_event) u_macro.u_model.randomize_contents();
`endif
          end
          1: begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .rd_out (row_rdata[row][column*Bits+:Bits]),
                .addr_in(macro_addr),
                .we_in  (we_i),
                .wd_in  (wdata_padded[column*Bits+:Bits]),
                .clk    (clk_i),
                .ce_in  (row_enable[row])
            );
`ifndef SYNTHESIS
            always @(randomize_event) u_macro.u_model.randomize_contents();
`endif
          end
          2: begin : g_fakeram7_256x34
            fakeram7_256x34 u_macro (
                .rd_out (row_rdata[row][column*Bits+:Bits]),
                .addr_in(macro_addr),
                .we_in  (we_i),
                .wd_in  (wdata_padded[column*Bits+:Bits]),
                .clk    (clk_i),
                .ce_in  (row_enable[row])
            );
`ifndef SYNTHESIS
            always @(randomize_event) u_macro.u_model.randomize_contents();
`endif
          end
          3: begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
                .rd_out (row_rdata[row][column*Bits+:Bits]),
                .addr_in(macro_addr),
                .we_in  (we_i),
                .wd_in  (wdata_padded[column*Bits+:Bits]),
                .clk    (clk_i),
                .ce_in  (row_enable[row])
            );
`ifndef SYNTHESIS
            always @(randomize_event) u_macro.u_model.randomize_contents();
`endif
          end
          4: begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
                .rd_out (row_rdata[row][column*Bits+:Bits]),
                .addr_in(macro_addr),
                .we_in  (we_i),
                .wd_in  (wdata_padded[column*Bits+:Bits]),
                .clk    (clk_i),
                .ce_in  (row_enable[row])
            );
`ifndef SYNTHESIS
            always @(randomize_event) u_macro.u_model.randomize_contents();
`endif
          end
          5: begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .rd_out (row_rdata[row][column*Bits+:Bits]),
                .addr_in(macro_addr),
                .we_in  (we_i),
                .wd_in  (wdata_padded[column*Bits+:Bits]),
                .clk    (clk_i),
                .ce_in  (row_enable[row])
            );
`ifndef SYNTHESIS
            always @(randomize_event) u_macro.u_model.randomize_contents();
`endif
          end
          6: begin : g_fakeram7_64x256
            fakeram7_64x256 u_macro (
                .rd_out (row_rdata[row][column*Bits+:Bits]),
                .addr_in(macro_addr),
                .we_in  (we_i),
                .wd_in  (wdata_padded[column*Bits+:Bits]),
                .clk    (clk_i),
                .ce_in  (row_enable[row])
            );
`ifndef SYNTHESIS
            always @(randomize_event) u_macro.u_model.randomize_contents();
`endif
          end
          7: begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
                .rd_out (row_rdata[row][column*Bits+:Bits]),
                .addr_in(macro_addr),
                .we_in  (we_i),
                .wd_in  (wdata_padded[column*Bits+:Bits]),
                .clk    (clk_i),
                .ce_in  (row_enable[row])
            );
`ifndef SYNTHESIS
            always @(randomize_event) u_macro.u_model.randomize_contents();
`endif
          end
          default:
          begin : g_none
          end
        endcase
      end
    end

    // Read row
    always_ff @(posedge clk_i) begin
      if (req_i) begin
        row_q <= row_select;
      end
    end

    assign rdata_padded = row_rdata[row_q];
    assign rdata_o = rdata_padded[Width-1:0];

    if (PaddedW > Width) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_padded[PaddedW-1:Width];
    end

  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking

  a_addr_known: assert property (req_i |-> !$isunknown({we_i, addr_i}));
  a_addr_range: assert property (req_i |-> 32'(addr_i) < Depth);
  // verilog_format: on
`endif

endmodule
