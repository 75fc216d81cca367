// Far atomics as the interface specification defines them
package dhn_atomic_spec_pkg;

  localparam int unsigned LineBits = dhn_pkg::LineBits;

  typedef logic [LineBits-1:0] line_t;

  // The operand is aligned to its size, so the low offset bits are ignored
  function automatic logic [5:0] operand_byte(logic wide, logic [5:0] offset);
    return wide ? {offset[5:3], 3'b000} : {offset[5:2], 2'b00};
  endfunction

  function automatic logic [63:0] size_mask(logic wide);
    return wide ? '1 : 64'h0000_0000_ffff_ffff;
  endfunction

  // Old value, zero-extended for 32 bits
  function automatic logic [63:0] old_value(line_t line, logic wide, logic [5:0] offset);
    line_t shifted;
    shifted = line >> (32'(operand_byte(wide, offset)) * 8);
    return shifted[63:0] & size_mask(wide);
  endfunction

  // Operand widened to 65 bits, so one signed compare serves every case
  function automatic logic [64:0] widen(logic [63:0] value, logic wide, logic signed_compare);
    logic top;
    top = signed_compare && (wide ? value[63] : value[31]);
    return wide ? {top, value} : {{33{top}}, value[31:0]};
  endfunction

  function automatic logic less(logic [63:0] a, logic [63:0] b, logic wide, logic signed_compare);
    return $signed(widen(a, wide, signed_compare)) < $signed(widen(b, wide, signed_compare));
  endfunction

  function automatic logic [63:0] new_value(dhn_pkg::req_op_e op, logic wide, logic signed_compare,
                                            logic [63:0] old, logic [63:0] operand,
                                            logic [63:0] compare);
    logic [63:0] result;
    unique case (op)
      dhn_pkg::ReqAtomicAdd: result = old + operand;
      dhn_pkg::ReqAtomicSwap: result = operand;
      dhn_pkg::ReqAtomicCompare: result = ((old ^ compare) & size_mask(wide)) == '0 ? operand : old;
      dhn_pkg::ReqAtomicMin: result = less(operand, old, wide, signed_compare) ? operand : old;
      dhn_pkg::ReqAtomicMax: result = less(old, operand, wide, signed_compare) ? operand : old;
      default: result = old;
    endcase
    return result & size_mask(wide);
  endfunction

  // Line after the operation on a given old value, with only the operand's
  // bytes replaced
  function automatic line_t merge_result(line_t line, dhn_pkg::req_op_e op, logic wide,
                                         logic signed_compare, logic [5:0] offset, logic [63:0] old,
                                         logic [63:0] operand, logic [63:0] compare);
    line_t keep;
    line_t value;
    int unsigned shift;
    shift = 32'(operand_byte(wide, offset)) * 8;
    keep  = ~(line_t'(size_mask(wide)) << shift);
    value = line_t'(new_value(op, wide, signed_compare, old, operand, compare)) << shift;
    return (line & keep) | value;
  endfunction

  function automatic line_t new_line(line_t line, dhn_pkg::req_op_e op, logic wide,
                                     logic signed_compare, logic [5:0] offset, logic [63:0] operand,
                                     logic [63:0] compare);
    return merge_result(line, op, wide, signed_compare, offset, old_value(line, wide, offset),
                        operand, compare);
  endfunction

endpackage
