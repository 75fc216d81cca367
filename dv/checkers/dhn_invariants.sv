// Invariants of the directory, the region filter and the agents' copies
module dhn_invariants #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg
) (
    input logic clk_i,
    input logic rst_ni
);
  import dhn_pkg::*;
  import dhn_tb_pkg::*;

`include "dhn_check_paths.svh"

`ifdef DHN_TB_GATE
  // No array is visible at gate level
  function automatic logic [127:0] narrow_word(int set);
    no_state("the narrow array");
    return '0;
  endfunction
`endif

  localparam int unsigned TagW = tag_w(CFG);
  localparam int unsigned SetW = set_w(CFG);
  localparam int unsigned PayloadW = dir_payload_w(CFG);
  localparam int unsigned OwnerW = CFG.PointerDir ? AgentIdW : $clog2(CFG.NumAgents);
  localparam int unsigned WideCheckW = secded_check_w(PayloadW);
  localparam int unsigned NarrowDataW = narrow_payload_w(CFG);
  localparam int unsigned NarrowCheckW = secded_check_w(NarrowDataW);
  localparam int unsigned SlotW = 1 + PartialTagW;

  typedef struct {
    line_t line;
    dir_state_e state;
    logic [MaxAgents-1:0] holders;
    bit coarse;
    int owner;
    int region;
  } entry_t;

  // Fields from the tag (bit 0) up to the region index. The entry keeps the
  // unhashed tag, so the line comes back through the set hash.
  function automatic entry_t decode(int set, logic [127:0] word);
    entry_t entry;
    int position = 0;
    logic [23:0] sharers;
    int pointers;
    entry.line = line_in_set(line_t'(word[position+:TagW]) << SetW, set, SetW);
    position += TagW;
    entry.state = dir_state_e'(word[position+:2]);
    position += 2;
    entry.holders = '0;
    entry.coarse = 1'b0;
    if (CFG.PointerDir) begin
      entry.coarse = word[position];
      position += 1;
      pointers = int'(word[position+:3]);
      position += 3;
      sharers = word[position+:24];
      position += 24;
      if (entry.coarse) begin
        for (int group = 0; group < NumGroups; group++) begin
          if (sharers[group]) entry.holders |= MaxAgents'(4'hF) << (group * GroupSize);
        end
      end else begin
        for (int pointer = 0; pointer < pointers && pointer < NumPointers; pointer++) begin
          entry.holders[sharers[pointer*PointerW+:PointerW]] = 1'b1;
        end
      end
    end else begin
      for (int agent = 0; agent < CFG.NumAgents; agent++) entry.holders[agent] = word[position+agent];
      position += CFG.NumAgents;
    end
    entry.owner = int'(word[position+:OwnerW]);
    position += OwnerW;
    entry.region = int'(word[position+:RegionIdxW]);
    return entry;
  endfunction

  longint checks_run;
  longint entries_seen;
  longint damaged_seen;

  // SECDED as the arrays store it: data bit i at the i-th Hamming position
  // that is not a power of two, check bit j over the positions with bit j
  // set, and a last check bit that makes the whole word's parity even
  int unsigned hamming_position[128];

  initial begin
    int unsigned position;
    position = 2;
    for (int index = 0; index < 128; index++) begin
      do position++; while ((position & (position - 1)) == 0);
      hamming_position[index] = position;
    end
  end

  typedef enum {
    WordClean,
    WordCorrected,
    WordUncorrectable
  } word_check_e;

  // Returns the data with a single error corrected
  function automatic word_check_e secded_check(input logic [127:0] data, input logic [7:0] check, input int data_w,
                                               input int check_w, output logic [127:0] corrected);
    int unsigned syndrome = 0;
    bit parity = 1'b0;
    corrected = data;
    for (int index = 0; index < data_w; index++) begin
      if (data[index]) begin
        syndrome ^= hamming_position[index];
        parity ^= 1'b1;
      end
    end
    for (int bit_index = 0; bit_index < check_w; bit_index++) begin
      parity ^= check[bit_index];
      if (bit_index < check_w - 1) syndrome ^= int'(check[bit_index]) << bit_index;
    end
    if (syndrome == 0 && !parity) return WordClean;
    if (!parity) return WordUncorrectable;
    for (int index = 0; index < data_w; index++) begin
      if (hamming_position[index] == syndrome) corrected[index] = ~data[index];
    end
    return WordCorrected;
  endfunction

  function automatic logic [PartialTagW-1:0] partial_of(line_t line);
    logic [PartialTagW-1:0] folded = '0;
    line_t tag = line >> SetW;
    for (int index = 0; index < TagW; index++) folded[index%PartialTagW] ^= tag[index];
    return folded;
  endfunction

  function automatic bit covers(int region, line_t line);
    logic [LineW-1:0] value = LineW'(line);
    return region_valid(region) && ((value ^ region_base(region)) & region_mask(region)) == '0;
  endfunction

  // Sets in which a test injected an uncorrectable error. An uncorrectable
  // word anywhere else is reported, because nothing but an injection should
  // leave one behind.
  bit damaged_sets[int];

  // Run at a quiet point: no request or BI in flight and the pipeline empty.
  //
  // Every word is checked with its own SECDED before it is decoded. A way
  // whose wide word cannot be corrected has an unknown line, holders and
  // register, so we claim only what the slice itself relies on. A held line
  // with no clean entry must share its set and partial tag with a damaged
  // way and be covered by some valid region register. Counts may exceed
  // the clean entries and BI entries that point to them, by at most one per
  // damaged way in all, and are never below them. A set whose narrow word
  // cannot be corrected has unknown valid bits, so its lines are checked
  // for region cover only.
  function automatic void check_all(string when, int skip_set = -1);
    entry_t entries[line_t];
    int counts[int];
    bit bi_lines[line_t];
    bit unknown_sets[int];
    logic [PartialTagW-1:0] damaged_partials[int][$];
    int unsigned slack = 0;
    int errors_before = checks_failed;
    checks_run++;

    for (int set = 0; set < CFG.NumSets; set++) begin
      logic [127:0] narrow;
      logic [127:0] narrow_stored;
      if (set == skip_set) continue;
      narrow_stored = narrow_word(set);
      if (secded_check(narrow_stored & ((128'(1) << NarrowDataW) - 1), 8'(narrow_stored >> NarrowDataW), NarrowDataW,
                       NarrowCheckW, narrow) == WordUncorrectable) begin
        if (!damaged_sets.exists(set)) begin
          tb_error($sformatf("%s: set %0d has an uncorrectable narrow word that no test injected", when, set));
        end
        unknown_sets[set] = 1'b1;
        slack += CFG.NumWays;
        continue;
      end
      for (int way = 0; way < CFG.NumWays; way++) begin
        entry_t entry;
        logic [127:0] stored;
        logic [127:0] payload;
        if (!narrow[way*SlotW]) continue;
        stored = wide_word(set, way);
        if (secded_check(stored & ((128'(1) << PayloadW) - 1), 8'(stored >> PayloadW), PayloadW, WideCheckW, payload)
            == WordUncorrectable) begin
          if (!damaged_sets.exists(set)) begin
            tb_error($sformatf("%s: set %0d way %0d has an uncorrectable wide word that no test injected", when,
                               set, way));
          end
          damaged_partials[set].push_back(narrow[way*SlotW+1+:PartialTagW]);
          damaged_seen++;
          slack++;
          continue;
        end
        entry = decode(set, payload);
        entries_seen++;
        if (entries.exists(entry.line)) tb_error($sformatf("%s: line %0h has two directory entries", when, entry.line));
        entries[entry.line] = entry;
        counts[entry.region] = counts.exists(entry.region) ? counts[entry.region] + 1 : 1;
        if (entry.state == DirI || entry.holders == '0) begin
          tb_error($sformatf("%s: set %0d way %0d is valid with state %s and holders %0h", when, set, way,
                             entry.state.name(), entry.holders));
        end
        if (!covers(entry.region, entry.line)) begin
          tb_error($sformatf("%s: line %0h points to region register %0d, which does not cover it", when, entry.line,
                             entry.region));
        end
      end
    end

    for (int index = 0; index < CFG.BiEntries; index++) begin
      if (!bi_valid(index)) continue;
      bi_lines[bi_line(index)] = 1'b1;
      counts[bi_region(index)] = counts.exists(bi_region(index)) ? counts[bi_region(index)] + 1 : 1;
      if (!covers(bi_region(index), bi_line(index))) begin
        tb_error($sformatf("%s: BI entry %0d of line %0h points to region register %0d, which does not cover it", when,
                           index, bi_line(index), bi_region(index)));
      end
    end

    // Each count is the entries plus BI entries that point to the register.
    // Damaged ways keep counts that no clean entry explains.
    if (skip_set < 0) begin
      int unsigned excess = 0;
      for (int region = 0; region < CFG.NumRegions; region++) begin
        int expected = counts.exists(region) ? counts[region] : 0;
        int count = region_valid(region) ? int'(region_count(region)) : 0;
        if (slack == 0 ? count != expected : count < expected) begin
          tb_error($sformatf("%s: region register %0d (valid %0d) counts %0d, %0d entries point to it", when, region,
                             region_valid(region), region_count(region), expected));
        end else begin
          excess += count - expected;
        end
      end
      if (excess > slack) begin
        tb_error($sformatf("%s: region counts exceed their clean entries by %0d with %0d damaged ways", when, excess,
                           slack));
      end
    end

    // Inclusion, and one writer or many readers, from the agents' own states
    foreach (holders[line]) begin
      holders_t copies = holders[line];
      if (copies.unique_copy != '0 && $countones(copies.valid) > 1) begin
        tb_error($sformatf("%s: line %0h held unique by %0h and valid in %0h", when, line, copies.unique_copy,
                           copies.valid));
      end
      if ($countones(copies.dirty) > 1) tb_error($sformatf("%s: line %0h dirty in %0h", when, line, copies.dirty));
      if (set_index(line, SetW) == skip_set) continue;
      if (bi_lines.exists(line)) continue;
      if (!entries.exists(line)) begin
        int set = set_index(line, SetW);
        bit behind_damage = unknown_sets.exists(set);
        bit covered = 1'b0;
        if (damaged_partials.exists(set)) begin
          foreach (damaged_partials[set][index]) behind_damage |= damaged_partials[set][index] == partial_of(line);
        end
        for (int region = 0; region < CFG.NumRegions; region++) covered |= covers(region, line);
        if (!behind_damage) begin
          tb_error($sformatf("%s: line %0h is held by agents %s and has no directory entry", when, line,
                             dhn_ref_pkg::agents_text(copies.valid)));
        end else if (!covered) begin
          tb_error($sformatf("%s: line %0h is held by agents %s behind a damaged entry and no region register covers it",
                             when, line, dhn_ref_pkg::agents_text(copies.valid)));
        end
      end else if ((copies.valid & ~entries[line].holders) != '0) begin
        tb_error($sformatf("%s: line %0h is held by agents %s, the entry lists %s", when, line,
                           dhn_ref_pkg::agents_text(copies.valid), dhn_ref_pkg::agents_text(entries[line].holders)));
      end else if (!CFG.PointerDir && copies.valid != entries[line].holders) begin
        tb_error($sformatf("%s: line %0h is held by agents %s, the Full-map entry lists %s", when, line,
                           dhn_ref_pkg::agents_text(copies.valid), dhn_ref_pkg::agents_text(entries[line].holders)));
      end
    end
    if (checks_failed == errors_before) tb_pass();
  endfunction

  // The arrays keep their old words through a reset until the init walk has
  // cleared them, so no check reads them before the first REQ credit after
  // reset, the cycle in which STATUS.INIT_DONE is set.
  bit init_done;

  always @(posedge clk_i) begin
    if (!rst_ni) init_done <= 1'b0;
    else if (req_credit()) init_done <= 1'b1;
  end

  // Checks asked for by a test run in this module's own process
  event check_request;
  event check_done;
  string check_when;
  int check_skip_set;

  initial begin
    forever begin
      @(check_request);
      check_all(check_when, check_skip_set);
      ->check_done;
    end
  end

  task automatic check(string when, int skip_set = -1);
    check_when = when;
    check_skip_set = skip_set;
    while (!init_done) @(posedge clk_i);
    ->check_request;
    @(check_done);
  endtask

  // Check whenever traffic has been quiet for a while
  int unsigned quiet_cycles;
  longint last_check;
  longint quiet_checks;

  always @(posedge clk_i) begin
    if (!rst_ni || in_reset || !init_done || !dhn_ref_pkg::ref_quiet() || !slice_settled()) begin
      quiet_cycles <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
      if (quiet_cycles == 16 && cycle - last_check > 2000) begin
        last_check <= cycle;
        quiet_checks <= quiet_checks + 1;
        check_all("quiet slice");
      end
    end
  end

  // Cover: a count reaches zero in the cycle of a widening allocation. The
  // register frees unless the widening is its own.
  longint free_and_widen;
  longint zero_and_widen_same;

  always @(posedge clk_i) begin
    if (rst_ni && region_widening() && region_reaching_zero() >= 0) begin
      if (region_reaching_zero() == region_widened()) zero_and_widen_same <= zero_and_widen_same + 1;
      else free_and_widen <= free_and_widen + 1;
    end
  end

  final $display("invariant checks %0d (%0d at quiet points), directory entries read %0d, damaged ways met %0d",
                 checks_run, quiet_checks, entries_seen, damaged_seen);

endmodule
