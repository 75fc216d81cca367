// Top-level testbench shared state and helpers
package dhn_tb_pkg;
  import dhn_pkg::*;

  typedef logic [LineBits-1:0] line_data_t;
  typedef longint unsigned line_t;

  // Run state, written by the harness
  longint cycle;
  int unsigned slice_id;
  bit in_reset;

  // Results
  int unsigned checks_passed;
  int unsigned checks_failed;
  int unsigned max_errors_printed = 20;

  function automatic void tb_pass();
    checks_passed++;
  endfunction

  function automatic void tb_error(string message);
    checks_failed++;
    if (checks_failed <= max_errors_printed) $display("ERROR [%0d] %s", cycle, message);
    if (checks_failed == max_errors_printed) $display("ERROR further errors are counted only");
  endfunction

  function automatic void tb_check(bit condition, string message);
    if (condition) tb_pass();
    else tb_error(message);
  endfunction

  // Plusarg helpers
  function automatic int unsigned arg_int(string name, int unsigned default_value);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic string arg_str(string name, string default_value);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return default_value;
  endfunction

  // Percent chance, 0 to 100
  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  function automatic int unsigned rand_between(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return $urandom_range(high, low);
  endfunction

  // Addresses. A line is PA[47:9] of this slice, PA[8:6] selects the slice.
  function automatic logic [PaW-1:0] line_addr(line_t line, int unsigned offset = 0);
    logic [PaW-1:0] addr;
    addr = {line[LineW-1:0], slice_id[SliceIdW-1:0], LineOffW'(offset)};
    return addr;
  endfunction

  function automatic line_t addr_line(logic [PaW-1:0] addr);
    return line_t'(addr[PaW-1:LineOffW+SliceIdW]);
  endfunction

  // Set index of a line with set_bits of set. The tag is the line above the
  // set bits, and tag bit i flips the set bits given by the top set_bits of
  // the low word of (i + 1) x 0x9E3779B1.
  localparam logic [31:0] SetHashFactor = 32'h9E37_79B1;

  function automatic int unsigned set_flips(int unsigned set_bits, int unsigned tag_bit);
    logic [31:0] product = 32'(tag_bit + 1) * SetHashFactor;
    return int'(product >> (32 - set_bits));
  endfunction

  function automatic int unsigned tag_hash(line_t line, int unsigned set_bits);
    int unsigned flips = 0;
    for (int unsigned tag_bit = 0; tag_bit < LineW - set_bits; tag_bit++) begin
      if (line[set_bits+tag_bit]) flips ^= set_flips(set_bits, tag_bit);
    end
    return flips;
  endfunction

  function automatic int set_index(line_t line, int unsigned set_bits);
    int unsigned low = int'(line & ((line_t'(1) << set_bits) - 1));
    return int'(low ^ tag_hash(line, set_bits));
  endfunction

  // The line with the tag of tag_line that falls in the given set
  function automatic line_t line_in_set(line_t tag_line, int set, int unsigned set_bits);
    line_t low_mask = (line_t'(1) << set_bits) - 1;
    line_t flips = line_t'(tag_hash(tag_line, set_bits));
    return (tag_line & ~low_mask) | ((line_t'(set) ^ flips) & low_mask);
  endfunction

  // Content of a line that was never written, a splitmix64 stream on its number
  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic line_data_t line_seed_data(line_t line);
    line_data_t data;
    for (int word = 0; word < LineBits / 64; word++) begin
      data[word*64+:64] = mix64({line[55:0], 8'(word)});
    end
    return data;
  endfunction

  function automatic string state_name(line_state_e state);
    case (state)
      StI: return "I";
      StSC: return "SC";
      StUC: return "UC";
      StUD: return "UD";
      StSD: return "SD";
      default: return "??";
    endcase
  endfunction

  function automatic bit state_valid(line_state_e state);
    return state != StI;
  endfunction

  function automatic bit state_unique(line_state_e state);
    return state == StUC || state == StUD;
  endfunction

  function automatic bit state_dirty(line_state_e state);
    return state == StUD || state == StSD;
  endfunction

  // Holders across all agent models, for the single-writer check
  typedef struct {
    logic [MaxAgents-1:0] valid;
    logic [MaxAgents-1:0] unique_copy;
    logic [MaxAgents-1:0] dirty;
  } holders_t;

  holders_t holders[line_t];
  int unsigned swmr_checks;

  function automatic void holder_update(int agent, line_t line, line_state_e state);
    holders_t entry;
    if (holders.exists(line)) entry = holders[line];
    else entry = '{default: '0};
    entry.valid[agent] = state_valid(state);
    entry.unique_copy[agent] = state_unique(state);
    entry.dirty[agent] = state_dirty(state);
    swmr_checks++;
    if (entry.unique_copy != '0 && $countones(entry.valid) > 1) begin
      tb_error($sformatf("line %0h has a unique copy and other holders (valid %0h unique %0h)",
                         line, entry.valid, entry.unique_copy));
    end
    if ($countones(entry.dirty) > 1) begin
      tb_error($sformatf("line %0h has more than one dirty copy (%0h)", line, entry.dirty));
    end
    if (entry.valid == '0) holders.delete(line);
    else holders[line] = entry;
  endfunction

  function automatic void holders_clear();
    holders.delete();
  endfunction

  // Commands for the caching agents
  typedef enum int {
    CmdLoad,
    CmdStore,
    CmdStoreFull,
    CmdReadUnique,
    CmdAtomic,
    CmdEvict,
    CmdIdle
  } cmd_kind_e;

  typedef struct {
    cmd_kind_e kind;
    line_t line;
    int unsigned offset;
    logic [63:0] value;
    int unsigned bytes;
    req_op_e atomic_op;
    logic atomic_wide;
    logic atomic_signed;
    logic [63:0] compare;
    int unsigned idle_cycles;
  } agent_cmd_t;

  agent_cmd_t agent_cmds[MaxAgents][$];

  function automatic void push_cmd(int agent, agent_cmd_t cmd);
    agent_cmds[agent].push_back(cmd);
  endfunction

  function automatic void push_load(int agent, line_t line, int unsigned offset = 0);
    agent_cmd_t cmd = '{kind: CmdLoad, line: line, offset: offset, bytes: 8,
                        atomic_op: ReqAtomicAdd, default: '0};
    push_cmd(agent, cmd);
  endfunction

  function automatic void push_store(int agent, line_t line, int unsigned offset,
                                     logic [63:0] value, int unsigned bytes = 8);
    agent_cmd_t cmd = '{kind: CmdStore, line: line, offset: offset, value: value, bytes: bytes,
                        atomic_op: ReqAtomicAdd, default: '0};
    push_cmd(agent, cmd);
  endfunction

  function automatic void push_store_full(int agent, line_t line, logic [63:0] value);
    agent_cmd_t cmd = '{kind: CmdStoreFull, line: line, value: value, bytes: 64,
                        atomic_op: ReqAtomicAdd, default: '0};
    push_cmd(agent, cmd);
  endfunction

  function automatic void push_read_unique(int agent, line_t line);
    agent_cmd_t cmd = '{kind: CmdReadUnique, line: line, atomic_op: ReqAtomicAdd, default: '0};
    push_cmd(agent, cmd);
  endfunction

  function automatic void push_atomic(int agent, line_t line, int unsigned offset, req_op_e op,
                                      logic [63:0] operand, logic [63:0] compare = '0,
                                      logic wide = 1'b1, logic sgn = 1'b0);
    agent_cmd_t cmd = '{kind: CmdAtomic, line: line, offset: offset, value: operand,
                        atomic_op: op, atomic_wide: wide, atomic_signed: sgn,
                        compare: compare, bytes: wide ? 8 : 4, default: '0};
    push_cmd(agent, cmd);
  endfunction

  function automatic void push_evict(int agent, line_t line);
    agent_cmd_t cmd = '{kind: CmdEvict, line: line, atomic_op: ReqAtomicAdd, default: '0};
    push_cmd(agent, cmd);
  endfunction

  function automatic void push_idle(int agent, int unsigned cycles);
    agent_cmd_t cmd = '{kind: CmdIdle, idle_cycles: cycles, atomic_op: ReqAtomicAdd,
                        default: '0};
    push_cmd(agent, cmd);
  endfunction

  // Random traffic for one agent
  typedef struct {
    bit enable;
    int unsigned ops;
    line_t base;
    int unsigned lines;
    bit sequential;
    int unsigned load_pct;
    int unsigned store_pct;
    int unsigned store_full_pct;
    int unsigned read_unique_pct;
    int unsigned atomic_pct;
    int unsigned evict_pct;
    int unsigned idle_pct;
  } traffic_t;

  traffic_t traffic[MaxAgents];

  // Race arrangement. hold_snoops keeps an agent's snp_ready low, and
  // hold_acks keeps its CompAck and WbData queued while the rest of its
  // traffic goes on.
  bit hold_snoops[MaxAgents];
  bit hold_acks[MaxAgents];

  // Keeps an agent's dat_in_ready low, so DAT flits to it wait in the mesh
  bit hold_dat_in[MaxAgents];

  // Per-agent statistics, kept by the agent models
  typedef struct {
    longint ops_done;
    longint requests;
    longint retries;
    longint reads_checked;
    longint atomics_checked;
    longint evicts;
    longint writebacks;
    longint snoops;
    longint snoops_to_nonholder;
    longint forwards_sent;
    longint outstanding;
    longint max_latency;
    longint last_progress;
  } agent_stats_t;

  agent_stats_t agent_stats[MaxAgents];

  function automatic agent_stats_t stats_total(int num_agents);
    agent_stats_t total = '{default: 0};
    for (int agent = 0; agent < num_agents; agent++) begin
      total.ops_done += agent_stats[agent].ops_done;
      total.requests += agent_stats[agent].requests;
      total.retries += agent_stats[agent].retries;
      total.reads_checked += agent_stats[agent].reads_checked;
      total.atomics_checked += agent_stats[agent].atomics_checked;
      total.evicts += agent_stats[agent].evicts;
      total.writebacks += agent_stats[agent].writebacks;
      total.snoops += agent_stats[agent].snoops;
      total.snoops_to_nonholder += agent_stats[agent].snoops_to_nonholder;
      total.forwards_sent += agent_stats[agent].forwards_sent;
      total.outstanding += agent_stats[agent].outstanding;
      if (agent_stats[agent].max_latency > total.max_latency) begin
        total.max_latency = agent_stats[agent].max_latency;
      end
      if (agent_stats[agent].last_progress > total.last_progress) begin
        total.last_progress = agent_stats[agent].last_progress;
      end
    end
    return total;
  endfunction

  // Port counters, kept by the mesh and the memory model
  longint req_flits_in;
  longint snp_flits_out;
  longint rsp_flits_in;
  longint rsp_flits_out;
  longint dat_flits_in;
  longint dat_flits_out;
  longint comp_data_flits_out;
  longint mem_reads;
  longint mem_writes;

  // Completion bound. The reference model keeps, by the count of its bound,
  // the longest time an agent took from acceptance to completion, and the
  // port monitors keep the environment latencies the bound is built from.
  longint max_duration_by_ahead[int unsigned];
  longint memory_latency_max;
  longint snoop_answer_max;
  longint grant_answer_max;
  longint credit_delay_max;
  longint delivery_max;

  function automatic longint completion_bound(int unsigned ahead, int unsigned num_agents, int unsigned num_sets,
                                              int unsigned num_banks);
    longint lm = memory_latency_max;
    longint ls = snoop_answer_max;
    longint lc = (grant_answer_max > credit_delay_max) ? grant_answer_max : credit_delay_max;
    return longint'(ahead + 1) * (3 * lm + 2 * ls + lc + 2 * num_agents + 512)
        + 4 * lm + 2 * ls + 4 * num_sets / num_banks + 4096;
  endfunction

  // On stall cycles every ready and credit return given to the slice is withheld
  bit stall_cycle;

  // Accept to ARVALID, from the cycle a read reached the slice port to the
  // first cycle its AR was presented, by line
  longint req_seen_cycle[line_t];
  int ar_latency[line_t];

  // Error field of the last fill and the last AtomicData, by line
  resp_err_e fill_errors[line_t];
  resp_err_e atomic_errors[line_t];

  // CompData pairs sent by the slice, by the cycle of their second flit
  longint comp_data_pair_cycles[$];

endpackage
