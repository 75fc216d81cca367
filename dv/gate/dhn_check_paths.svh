// Slice state for the invariant checks, in a gate-level run
//
// The netlist keeps none of the registers and arrays that the checks read.
// Only the REQ credit port is real, so the checker still sees the end of the
// init walk, and the slice never looks settled, so no quiet-point check runs.
// Any other read stops the simulation rather than check made-up state.

  localparam int unsigned PathRows = CFG.NumSets / CFG.NumBanks;
  localparam int unsigned PathWideW = dhn_pkg::dir_payload_w(CFG)
      + dhn_pkg::secded_check_w(dhn_pkg::dir_payload_w(CFG));

  initial $display("gate level: invariant checks that read slice state are off");

  function automatic void no_state(string what);
    $fatal(1, "%s is not visible in a gate-level netlist", what);
  endfunction

  function automatic bit region_valid(int index);
    no_state("region register state");
    return 1'b0;
  endfunction

  function automatic logic [dhn_pkg::LineW-1:0] region_base(int index);
    no_state("region register state");
    return '0;
  endfunction

  function automatic logic [dhn_pkg::LineW-1:0] region_mask(int index);
    no_state("region register state");
    return '0;
  endfunction

  function automatic int unsigned region_count(int index);
    no_state("region register state");
    return 0;
  endfunction

  function automatic bit bi_valid(int index);
    no_state("BI tracker state");
    return 1'b0;
  endfunction

  function automatic logic [dhn_pkg::LineW-1:0] bi_line(int index);
    no_state("BI tracker state");
    return '0;
  endfunction

  function automatic int unsigned bi_region(int index);
    no_state("BI tracker state");
    return 0;
  endfunction

  function automatic logic [127:0] wide_word(int set, int way);
    no_state("the wide array");
    return '0;
  endfunction

  function automatic bit narrow_valid(int set, int way);
    no_state("the narrow array");
    return 1'b0;
  endfunction

  function automatic bit req_credit();
    return dhn_tb_top.u_dut.req_crd_o;
  endfunction

  function automatic bit slice_settled();
    return 1'b0;
  endfunction

  // No widening is seen, so the widening covers count nothing
  function automatic int region_reaching_zero();
    return -1;
  endfunction

  function automatic bit region_widening();
    return 1'b0;
  endfunction

  function automatic int region_widened();
    return -1;
  endfunction

  logic [PathWideW-1:0] scramble_words[CFG.NumBanks][PathRows];
  int scramble_way = -1;
  event scramble_now;

  // Wait in a process, because --x-initial-edge fires an always @(event)
  // block once at time zero
  always begin
    @(scramble_now);
    no_state("the wide array");
  end
