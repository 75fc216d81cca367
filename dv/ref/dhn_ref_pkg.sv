// Transaction-level reference model of one slice, seen from its ports
package dhn_ref_pkg;
  import dhn_pkg::*;
  import dhn_tb_pkg::*;

  typedef bit [MaxAgents-1:0] agent_set_t;

  typedef logic [PaW-1:0] pa_t;

  function automatic line_data_t byte_mask(logic [LineBytes-1:0] strobes);
    line_data_t mask;
    for (int index = 0; index < LineBytes; index++) mask[index*8+:8] = {8{strobes[index]}};
    return mask;
  endfunction

  function automatic agent_set_t agent_bit(int agent);
    if (agent < 0) return '0;
    return agent_set_t'(1) << agent;
  endfunction

  function automatic string agents_text(agent_set_t agents);
    string text = "";
    for (int agent = 0; agent < MaxAgents; agent++) begin
      if (agents[agent]) text = {text, (text == "") ? "" : ",", $sformatf("%0d", agent)};
    end
    return (text == "") ? "none" : text;
  endfunction

  function automatic string first_word_difference(line_data_t seen, line_data_t expected);
    for (int word = 0; word < LineBits / 64; word++) begin
      if (seen[word*64+:64] !== expected[word*64+:64]) begin
        return $sformatf("word %0d = %016h, expected %016h", word, seen[word*64+:64], expected[word*64+:64]);
      end
    end
    return "no difference";
  endfunction

  // Far atomic semantics
  function automatic int unsigned atomic_bit_offset(logic [5:0] offset, logic wide);
    return wide ? {offset[5:3], 6'b0} : {offset[5:2], 5'b0};
  endfunction

  function automatic logic [63:0] atomic_new_value(req_op_e op, logic wide, logic sgn, logic [63:0] operand,
                                                   logic [63:0] compare, logic [63:0] old_value);
    logic [63:0] mask = wide ? '1 : 64'hFFFF_FFFF;
    logic [63:0] old_bits = old_value & mask;
    logic [63:0] operand_bits = operand & mask;
    logic old_less;
    if (wide) old_less = sgn ? ($signed(old_bits) < $signed(operand_bits)) : (old_bits < operand_bits);
    else old_less = sgn ? ($signed(old_bits[31:0]) < $signed(operand_bits[31:0])) : (old_bits[31:0] < operand_bits[31:0]);
    case (op)
      ReqAtomicAdd: return (old_bits + operand_bits) & mask;
      ReqAtomicSwap: return operand_bits;
      ReqAtomicCompare: return (old_bits == (compare & mask)) ? operand_bits : old_bits;
      ReqAtomicMin: return old_less ? old_bits : operand_bits;
      default: return old_less ? operand_bits : old_bits;
    endcase
  endfunction

  function automatic logic [63:0] atomic_old_value(line_data_t data, logic [5:0] offset, logic wide);
    int unsigned bit_offset = atomic_bit_offset(offset, wide);
    return wide ? data[bit_offset+:64] : {32'b0, data[bit_offset+:32]};
  endfunction

  function automatic line_data_t atomic_apply(line_data_t data, req_op_e op, logic [5:0] offset, logic wide,
                                              logic sgn, logic [63:0] operand, logic [63:0] compare);
    int unsigned bit_offset = atomic_bit_offset(offset, wide);
    logic [63:0] result = atomic_new_value(op, wide, sgn, operand, compare, atomic_old_value(data, offset, wide));
    if (wide) data[bit_offset+:64] = result;
    else data[bit_offset+:32] = result[31:0];
    return data;
  endfunction

  // Directory as the specification defines it
  typedef struct {
    dir_state_e state;
    agent_set_t holders;
    bit coarse;
    bit owner_valid;
    int owner;
  } dir_t;

  localparam dir_t DirEmpty = '{state: DirI, holders: '0, coarse: 1'b0, owner_valid: 1'b0, owner: 0};

  // Services. A service is everything the slice does for one request or one
  // BI entry on one line. Events are collected until the service is known and
  // complete, then checked against the decision tables in line order.
  typedef enum int {
    SvcUnknown,
    SvcAgent,
    SvcBi,
    SvcIo
  } svc_kind_e;

  typedef enum int {
    GrantNoneSeen,
    GrantSeenCompData,
    GrantSeenComp,
    GrantSeenWbGrant,
    GrantSeenAtomic
  } grant_seen_e;

  class ref_service;
    line_t line;
    int unsigned serial;
    svc_kind_e kind = SvcUnknown;
    int request = -1;
    int home_txn = -1;
    longint started;
    longint last_inbound = -1;
    bit closed;
    bit complete;

    // Snoops and their answers, by agent
    agent_set_t snooped;
    agent_set_t answered;
    agent_set_t with_data;
    agent_set_t pass_dirty;
    agent_set_t forwarded;
    agent_set_t nonholder;
    snp_op_e snoop_op[int];
    int fwd_tgt[int];
    int fwd_txn[int];
    line_state_e answer_state[int];
    int data_beats[int];
    int snoops_open;

    // Memory
    int reads;
    int reads_done;
    resp_err_e read_err = RespOkay;
    int writes;
    int writes_done;
    resp_err_e write_err = RespOkay;
    bit write_full;
    bit [LineBytes-1:0] write_mask;
    line_data_t write_data;
    line_data_t write_base;
    bit write_settled;
    bit write_in_shadow;
    int write_causes[$];
    ref_service join_target;

    // Responses to the requester
    grant_seen_e grant = GrantNoneSeen;
    line_state_e grant_state = StI;
    resp_err_e grant_err = RespOkay;
    int grant_flits;
    int grant_home_txn = -1;
    bit compack;
    int wb_beats;
    bit io_response;

    function new(line_t line_value, int unsigned serial_value);
      line = line_value;
      serial = serial_value;
      started = cycle;
    endfunction

    function bit has_events();
      return snooped != '0 || reads != 0 || writes != 0;
    endfunction

    function string text();
      string ops = "";
      foreach (snoop_op[agent]) ops = {ops, $sformatf(" %0d:%s", agent, snoop_op[agent].name())};
      return $sformatf("snoops{%s } answered %s data %s dirty %s fwded %s, reads %0d, writes %0d, grant %s %s err %0d",
                       ops, agents_text(answered), agents_text(with_data), agents_text(pass_dirty),
                       agents_text(forwarded), reads, writes, grant.name(), state_name(grant_state), grant_err);
    endfunction
  endclass

  // Lines with something in flight, and their directory
  class ref_line;
    dir_t dir = DirEmpty;
    int queue[$];
    ref_service services[$];
    agent_set_t evicts_pending;
    int memory_open;
    longint inbound = -1;
  endclass

  // The model. Its state is static, so every call works on one copy, and
  // its methods are compiled once instead of being inlined at every call.
  class ref_model;

    // Build
    static dhn_cfg_t cfg = DhnFullCfg;

    static function void ref_config(dhn_cfg_t value);
      cfg = value;
    endfunction

    static function agent_set_t all_agents();
      return (cfg.NumAgents >= MaxAgents) ? '1 : (agent_set_t'(1) << cfg.NumAgents) - 1;
    endfunction



    // Statistics read by the tests
    static longint services_checked;
    static longint bi_checked;
    static longint io_checked;
    static longint broadcasts;
    static longint inaccurate_snoops;
    static longint snoops_seen;
    static longint crossings[string];
    static longint rows_seen[string];
    static longint requests_accepted;
    static longint retries_seen;
    static longint grants_seen;
    static longint queue_rule_checks;
    static longint grant_order_checks;
    static longint table_grants;
    static longint txn_reuse_checks;
    static longint entry_grants;
    static longint memory_writes_checked;
    static longint writes_held_open;
    static longint atomics_applied;
    static longint bound_checks;
    static longint bound_checks_overtaken;
    static longint max_completion;

    static function void note_row(string row);
      if (rows_seen.exists(row)) rows_seen[row]++;
      else rows_seen[row] = 1;
    endfunction

    static function void note_crossing(string what);
      if (crossings.exists(what)) crossings[what]++;
      else crossings[what] = 1;
    endfunction

    static function longint row_count(string row);
      return rows_seen.exists(row) ? rows_seen[row] : 0;
    endfunction

    static function longint crossing_count(string what);
      return crossings.exists(what) ? crossings[what] : 0;
    endfunction

    // Shadow memory. Every value a line has held since reset is kept with the
    // cycle it was written, because an I/O read may return any value that was
    // live while it was in flight.
    typedef struct {
      line_data_t data;
      longint written;
      string why;
    } version_t;

    static version_t versions[line_t][$];

    localparam int unsigned KeptVersions = 32;

    static function line_data_t value_of(line_t line);
      if (!versions.exists(line) || versions[line].size() == 0) begin
        versions[line].push_back('{data: line_seed_data(line), written: -1, why: "seed"});
      end
      return versions[line][$].data;
    endfunction

    static function void shadow_write(line_t line, line_data_t data, string why);
      void'(value_of(line));
      versions[line].push_back('{data: data, written: cycle, why: why});
      if (versions[line].size() > KeptVersions) void'(versions[line].pop_front());
    endfunction

    static function string version_hint(line_t line, line_data_t data);
      void'(value_of(line));
      for (int index = versions[line].size() - 1; index >= 0; index--) begin
        if (versions[line][index].data === data) begin
          return $sformatf(" (it is the value written in cycle %0d by %s, %0d writes ago)", versions[line][index].written,
                           versions[line][index].why, versions[line].size() - 1 - index);
        end
      end
      return " (it matches no value the line has held)";
    endfunction



    static function agent_set_t group_bits(agent_set_t agents);
      agent_set_t groups = '0;
      for (int agent = 0; agent < MaxAgents; agent++) begin
        if (agents[agent]) groups |= agent_set_t'(4'hF) << (agent / GroupSize * GroupSize);
      end
      return groups & all_agents();
    endfunction

    static function string dir_text(dir_t dir);
      return $sformatf("%s holders %s%s%s", dir.state.name(), agents_text(dir.holders), dir.coarse ? " (coarse)" : "",
                       dir.owner_valid ? $sformatf(" owner %0d", dir.owner) : "");
    endfunction

    static function dir_t dir_unique(int agent);
      return '{state: DirU, holders: agent_bit(agent), coarse: 1'b0, owner_valid: 1'b1, owner: agent};
    endfunction

    // A fifth holder turns a Pointer entry coarse
    static function dir_t dir_add(dir_t dir, int agent);
      agent_set_t members = dir.holders | agent_bit(agent);
      if (cfg.PointerDir && (dir.coarse || $countones(members) > NumPointers)) begin
        dir.coarse = 1'b1;
        members = group_bits(members);
      end
      dir.holders = members;
      return dir;
    endfunction

    // Evict, and WriteBackFull from the owner. A coarse entry keeps its group bits.
    static function dir_t dir_remove(dir_t dir, int agent);
      if (!dir.holders[agent]) return dir;
      if (!dir.coarse) dir.holders[agent] = 1'b0;
      if (dir.owner_valid && dir.owner == agent) begin
        dir.owner_valid = 1'b0;
        if (dir.state == DirO || dir.state == DirU) dir.state = DirS;
      end
      if (dir.holders == '0) dir = DirEmpty;
      return dir;
    endfunction

    // Entry written after an error broadcast, from the reported states and the grant
    static function dir_t dir_rebuild(agent_set_t kept, agent_set_t unique_report, agent_set_t dirty_report,
                                         int requester, bit granted, line_state_e grant_state);
      dir_t dir = DirEmpty;
      agent_set_t members = kept;
      if (granted && grant_state != StI) members[requester] = 1'b1;
      if (members == '0) return DirEmpty;
      if (granted && grant_state inside {StUC, StUD}) return dir_unique(requester);
      for (int agent = 0; agent < MaxAgents; agent++) begin
        if (unique_report[agent]) return dir_unique(agent);
      end
      dir.holders = members;
      dir.state = DirS;
      for (int agent = 0; agent < MaxAgents; agent++) begin
        if (dirty_report[agent]) begin
          dir.state = DirO;
          dir.owner_valid = 1'b1;
          dir.owner = agent;
        end
      end
      if (cfg.PointerDir && $countones(members) > NumPointers) begin
        dir.coarse = 1'b1;
        dir.holders = group_bits(members);
      end
      return dir;
    endfunction

`include "dhn_ref_flows.svh"
`include "dhn_ref_ports.svh"

  endclass

`include "dhn_ref_api.svh"

endpackage
