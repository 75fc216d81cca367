// Where the invariant checks find slice state, relative to the testbench top

`define DHN_SLICE dhn_tb_top.u_dut
`define DHN_REGION `DHN_SLICE.u_region_filter
`define DHN_SF `DHN_SLICE.u_sf_pipe

  localparam int unsigned PathRows = CFG.NumSets / CFG.NumBanks;
  localparam int unsigned PathWideW = dhn_pkg::dir_payload_w(CFG)
      + dhn_pkg::secded_check_w(dhn_pkg::dir_payload_w(CFG));
  localparam int unsigned PathNarrowW = dhn_pkg::narrow_payload_w(CFG)
      + dhn_pkg::secded_check_w(dhn_pkg::narrow_payload_w(CFG));

  // Generate blocks take constant indices only, so the arrays are mirrored
  logic [PathWideW-1:0] wide_mirror[CFG.NumBanks][CFG.NumWays][PathRows];
  logic [PathNarrowW-1:0] narrow_mirror[CFG.NumBanks][PathRows];

  for (genvar bank = 0; bank < CFG.NumBanks; bank++) begin : g_mirror_bank
    for (genvar way = 0; way < CFG.NumWays; way++) begin : g_mirror_way
      assign wide_mirror[bank][way] = `DHN_SF.u_banks.g_bank[bank].u_array.g_way[way].u_wide.memory_q;
    end
    assign narrow_mirror[bank] = `DHN_SF.u_banks.g_bank[bank].u_array.u_narrow.memory_q;
  end

  // Region registers
  function automatic bit region_valid(int index);
    return `DHN_REGION.valid_q[index];
  endfunction

  function automatic logic [dhn_pkg::LineW-1:0] region_base(int index);
    return `DHN_REGION.base_q[index];
  endfunction

  function automatic logic [dhn_pkg::LineW-1:0] region_mask(int index);
    return `DHN_REGION.mask_q[index];
  endfunction

  function automatic int unsigned region_count(int index);
    return `DHN_REGION.count_q[index];
  endfunction

  // BI tracker entries, from the tracker's outputs
  function automatic bit bi_valid(int index);
    return `DHN_SLICE.bi_valid[index];
  endfunction

  function automatic logic [dhn_pkg::LineW-1:0] bi_line(int index);
    return `DHN_SLICE.bi_line[index];
  endfunction

  function automatic int unsigned bi_region(int index);
    return `DHN_SLICE.bi_region[index];
  endfunction

  // Stored wide word of one way of one set, check bits included
  function automatic logic [127:0] wide_word(int set, int way);
    return 128'(wide_mirror[set%CFG.NumBanks][way][set/CFG.NumBanks]);
  endfunction

  // Stored narrow word of one set, check bits included
  function automatic logic [127:0] narrow_word(int set);
    return 128'(narrow_mirror[set%CFG.NumBanks][set/CFG.NumBanks]);
  endfunction

  // The narrow valid bit of a way, the low bit of its seven-bit slot
  function automatic bit narrow_valid(int set, int way);
    logic [PathNarrowW-1:0] word = narrow_mirror[set%CFG.NumBanks][set/CFG.NumBanks];
    return word[way*(1+dhn_pkg::PartialTagW)];
  endfunction

  // REQ credit port, whose first pulse after reset ends the init walk
  function automatic bit req_credit();
    return `DHN_SLICE.req_crd_o;
  endfunction

  // No operation in the filter pipeline or its write queues
  function automatic bit slice_settled();
    return `DHN_SF.pipe_empty;
  endfunction

  // Commit port of the region filter, for the cover of a count reaching zero
  // in the cycle of a widening allocation. Returns the register whose count
  // reaches zero through this cycle's decrements, or -1.
  function automatic int region_reaching_zero();
    for (int port = 0; port < 2; port++) begin
      int index = int'(`DHN_REGION.dec_index_i[port]);
      int decrements = 0;
      if (!`DHN_REGION.dec_valid_i[port]) continue;
      for (int other = 0; other < 2; other++) begin
        if (`DHN_REGION.dec_valid_i[other] && int'(`DHN_REGION.dec_index_i[other]) == index) decrements++;
      end
      if (`DHN_REGION.count_q[index] == decrements) return index;
    end
    return -1;
  endfunction

  function automatic bit region_widening();
    return `DHN_REGION.inc_valid_i && `DHN_REGION.inc_choice_i.kind == dhn_pkg::RegWiden;
  endfunction

  function automatic int region_widened();
    return int'(`DHN_REGION.inc_choice_i.index);
  endfunction

  // Stimulus for DR-7: the rows of a powered-off way take arbitrary words,
  // as its SRAM would after a power cycle. Used only while the way is off.
  logic [PathWideW-1:0] scramble_words[CFG.NumBanks][PathRows];
  int scramble_way = -1;
  event scramble_now;

  for (genvar bank = 0; bank < CFG.NumBanks; bank++) begin : g_scramble_bank
    for (genvar way = 0; way < CFG.NumWays; way++) begin : g_scramble_way
      always @(scramble_now) begin
        if (scramble_way == way) begin
          for (int row = 0; row < PathRows; row++) begin
            `DHN_SF.u_banks.g_bank[bank].u_array.g_way[way].u_wide.memory_q[row] = scramble_words[bank][row];
          end
        end
      end
    end
  end
