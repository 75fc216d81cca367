// Two-port RAM with one read and one masked write port, for ASAP7.
//
// Arrays of up to 4,096 bits stay in flops, as in the generic model. Larger
// arrays are tiled from the fakeregfile macro that covers Depth x Width with
// the least area, in rows on the upper address bits and columns across the
// word, with the byte or lane mask spread onto the macros' bit mask. The
// registered read row selects the read data, so rdata_o holds between reads.
module dhn_sram_1r1w #(
    parameter  int unsigned Width = 256,
    parameter  int unsigned Depth = 64,
    parameter  int unsigned MaskW = Width / 8,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [MaskW-1:0] wmask_i,
    input  logic [Width-1:0] wdata_i
);

  localparam int unsigned LaneW = Width / MaskW;
  localparam int unsigned MaxFlopBits = 4096;
  localparam int unsigned NumMacros = 3;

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
      0: shape = '{words: 32, bits: 46, area: 82};  // fakeregfile_32x46
      1: shape = '{words: 64, bits: 64, area: 229};  // fakeregfile_64x64
      2: shape = '{words: 128, bits: 64, area: 275};  // fakeregfile_128x64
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
      if (re_i) begin
        rdata_o <= memory_q[raddr_i];
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned lane = 0; lane < MaskW; lane++) begin
        if (we_i && wmask_i[lane]) begin
          memory_q[waddr_i][lane*LaneW+:LaneW] <= wdata_i[lane*LaneW+:LaneW];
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

    logic [MacroAddrW-1:0] read_macro_addr;
    logic [MacroAddrW-1:0] write_macro_addr;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row_q;
    logic [Rows-1:0] read_enable;
    logic [Rows-1:0] write_enable;
    logic [PaddedW-1:0] wdata_padded;
    logic [PaddedW-1:0] bit_mask;
    logic [PaddedW-1:0] row_rdata[Rows];
    logic [PaddedW-1:0] rdata_padded;

    // Address split
    assign read_macro_addr = MacroAddrW'(raddr_i);
    assign write_macro_addr = MacroAddrW'(waddr_i);
    assign read_row = RowW'(32'(raddr_i) >> MacroAddrW);
    assign write_row = RowW'(32'(waddr_i) >> MacroAddrW);
    assign wdata_padded = PaddedW'(wdata_i);

    // Lane mask to bit mask
    for (genvar i = 0; i < PaddedW; i++) begin : g_mask
      if (i < Width) begin : g_used
        assign bit_mask[i] = wmask_i[i/LaneW];
      end else begin : g_pad
        assign bit_mask[i] = 1'b0;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign read_enable[row]  = re_i && read_row == RowW'(row);
      assign write_enable[row] = we_i && write_row == RowW'(row);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        case (Macro)
          0: begin : g_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
                .rdata_out(row_rdata[row][column*Bits+:Bits]),
                .raddr_in (read_macro_addr),
                .ren_in   (read_enable[row]),
                .rclk     (clk_i),
                .wdata_in (wdata_padded[column*Bits+:Bits]),
                .waddr_in (write_macro_addr),
                .wen_in   (write_enable[row]),
                .wmask_in (bit_mask[column*Bits+:Bits]),
                .wclk     (clk_i)
            );
`ifndef SYNTHESIS
            always @(randomize_event) u_macro.u_model.randomize_contents();
`endif
          end
          1: begin : g_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
                .rdata_out(row_rdata[row][column*Bits+:Bits]),
                .raddr_in (read_macro_addr),
                .ren_in   (read_enable[row]),
                .rclk     (clk_i),
                .wdata_in (wdata_padded[column*Bits+:Bits]),
                .waddr_in (write_macro_addr),
                .wen_in   (write_enable[row]),
                .wmask_in (bit_mask[column*Bits+:Bits]),
                .wclk     (clk_i)
            );
`ifndef SYNTHESIS
            always @(randomize_event) u_macro.u_model.randomize_contents();
`endif
          end
          2: begin : g_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
                .rdata_out(row_rdata[row][column*Bits+:Bits]),
                .raddr_in (read_macro_addr),
                .ren_in   (read_enable[row]),
                .rclk     (clk_i),
                .wdata_in (wdata_padded[column*Bits+:Bits]),
                .waddr_in (write_macro_addr),
                .wen_in   (write_enable[row]),
                .wmask_in (bit_mask[column*Bits+:Bits]),
                .wclk     (clk_i)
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
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_padded = row_rdata[read_row_q];
    assign rdata_o = rdata_padded[Width-1:0];

    if (PaddedW > Width) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rdata_padded[PaddedW-1:Width];
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking

  initial begin
    assert (Width % MaskW == 0)
    else $fatal(1, "Width must be a multiple of MaskW");
  end

  a_read_known: assert property (re_i |-> !$isunknown(raddr_i) && 32'(raddr_i) < Depth);
  a_write_known: assert property (we_i
    |-> !$isunknown({waddr_i, wmask_i}) && 32'(waddr_i) < Depth);
  // verilog_format: on
`endif

endmodule
