// Burst bookkeeping shared by the parts of the I/O-coherent port
package dhn_io_pkg;

  import dhn_pkg::*;

  localparam int unsigned MaxSize = 5;
  localparam int unsigned HalfBytes = FlitBytes;

  // One accepted burst. A refused burst keeps its place in the response order
  // and is answered with refusal, without any access.
  typedef struct packed {
    logic                write;
    resp_err_e           refusal;
    logic [IoAxiIdW-1:0] id;
    logic [LineW-1:0]    line;
    logic [LineOffW-1:0] offset;
    logic [7:0]          len;
    logic [2:0]          size;
    logic                wrap;
  } burst_t;

  // Refusals in order: bursts the port does not serve get SLVERR, bursts that
  // leave their line or name another slice get DECERR
  function automatic resp_err_e refusal_of(logic [LineOffW+SliceIdW-1:0] addr, logic [7:0] len,
                                           logic [2:0] size, logic [1:0] burst,
                                           logic [SliceIdW-1:0] slice_id);
    logic [LineOffW-1:0] aligned;
    logic [13:0] span;
    logic wrap_len_ok;
    aligned = addr[LineOffW-1:0] & ~LineOffW'((7'd1 << size) - 7'd1);
    span = (14'(len) + 14'd1) << size;
    wrap_len_ok = len inside {8'd1, 8'd3, 8'd7, 8'd15};
    if (burst == 2'b00 || burst == 2'b11 || 32'(size) > MaxSize
        || (burst == 2'b10 && !wrap_len_ok)) begin
      return RespSlvErr;
    end
    if (addr[LineOffW+:SliceIdW] != slice_id) begin
      return RespDecErr;
    end
    if (burst == 2'b10 ? (span > 14'(LineBytes)) : (14'(aligned) + span > 14'(LineBytes))) begin
      return RespDecErr;
    end
    return RespOkay;
  endfunction

  // A WRAP burst starts at its aligned address, as AXI4 requires of it.
  // Cache, prot, qos and lock change nothing.
  function automatic burst_t burst_of(logic write, logic [IoAxiIdW-1:0] id, logic [PaW-1:0] addr,
                                      logic [7:0] len, logic [2:0] size, logic [1:0] kind,
                                      logic [SliceIdW-1:0] slice_id);
    burst_t burst;
    burst.write = write;
    burst.refusal = refusal_of(addr[LineOffW+SliceIdW-1:0], len, size, kind, slice_id);
    burst.id = id;
    burst.line = addr[PaW-1:PaW-LineW];
    burst.wrap = kind == 2'b10;
    burst.offset = addr[LineOffW-1:0];
    if (burst.wrap) burst.offset = burst.offset & ~LineOffW'((7'd1 << size) - 7'd1);
    burst.len  = len;
    burst.size = size;
    return burst;
  endfunction

  // Line offset of the beat after the one at offset
  function automatic logic [LineOffW-1:0] next_offset(logic wrap, logic [3:0] len, logic [2:0] size,
                                                      logic [LineOffW-1:0] offset);
    logic [LineOffW:0] bytes;
    logic [LineOffW:0] wrap_mask;
    logic [LineOffW:0] step;
    bytes = (LineOffW + 1)'(1) << size;
    wrap_mask = (((LineOffW + 1)'(len) + 1'b1) << size) - 1'b1;
    step = ({1'b0, offset} & ~(bytes - 1'b1)) + bytes;
    if (wrap) step = ({1'b0, offset} & ~wrap_mask) | (step & wrap_mask);
    return step[LineOffW-1:0];
  endfunction

  // Byte lanes of the beat at offset within its 32-byte half
  function automatic logic [HalfBytes-1:0] lanes_of(logic [4:0] offset, logic [2:0] size);
    logic [4:0] first;
    logic [4:0] last;
    first = offset;
    last  = offset | 5'((6'd1 << size) - 6'd1);
    return ({HalfBytes{1'b1}} << first) & ({HalfBytes{1'b1}} >> (5'd31 - last));
  endfunction

endpackage
