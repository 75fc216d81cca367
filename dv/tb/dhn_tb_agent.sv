// Caching-agent model with MOESI state and data per line
module dhn_tb_agent #(
    parameter type req_flit_t = dhn_pkg::req_flit_t,
    parameter type snp_flit_t = dhn_pkg::snp_flit_t,
    parameter type rsp_flit_t = dhn_pkg::rsp_flit_t,
    parameter type dat_flit_t = dhn_pkg::dat_flit_t
) (
    input logic clk_i,
    input logic rst_ni,
    input int   agent_id_i,

    // To the mesh
    output logic      req_valid_o,
    output req_flit_t req_flit_o,
    input  logic      req_ready_i,
    output logic      rsp_valid_o,
    output rsp_flit_t rsp_flit_o,
    input  logic      rsp_ready_i,
    output logic      dat_valid_o,
    output dat_flit_t dat_flit_o,
    output logic      dat_to_agent_o,
    output int        dat_target_o,
    input  logic      dat_ready_i,

    // From the mesh
    input  logic      snp_valid_i,
    input  snp_flit_t snp_flit_i,
    output logic      snp_ready_o,
    input  logic      rsp_in_valid_i,
    input  rsp_flit_t rsp_in_flit_i,
    output logic      rsp_in_ready_o,
    input  logic      dat_in_valid_i,
    input  dat_flit_t dat_in_flit_i,
    output logic      dat_in_ready_o
);
  import dhn_pkg::*;
  import dhn_tb_pkg::*;

  class agent_model;
    int agent_id;

    // Knobs, set by the harness
    int unsigned capacity = 2048;
    int unsigned max_outstanding = 16;
    int unsigned sink_stall_pct = 0;
    longint txn_bound = 20000;

    // Cache contents, without lines in I
    typedef struct {
      line_state_e state;
      line_data_t data;
    } cache_line_t;

    cache_line_t cache[line_t];
    line_t fill_order[$];

    // Outstanding transactions by txn number
    typedef enum int {
      WaitResponse,
      WaitGrant,
      SendingWbData
    } phase_e;

    typedef struct {
      req_op_e op;
      line_t line;
      agent_cmd_t cmd;
      bit has_cmd;
      phase_e phase;
      bit retried;
      bit [1:0] beats;
      line_data_t data;
      line_state_e granted;
      logic [HomeTxnW-1:0] home_txn;
      resp_err_e err;
      bit copy_lost;
      longint start;
      bit late;
    } txn_t;

    txn_t txns[int];
    int busy[line_t];
    int unsigned next_txn;
    int waiting_grant[$];
    int unsigned grants_unused;
    longint grants_received;
    longint retries_received;

    // Output queues. A WbData entry closes its transaction once it has gone.
    typedef struct {
      dat_flit_t flit;
      bit to_agent;
      int target;
      int closes_txn;
    } dat_out_t;

    req_flit_t req_queue[$];
    rsp_flit_t rsp_queue[$];
    line_t rsp_lines[$];

    // Lines whose CompAck is queued and not yet taken. They stay busy,
    // because the request is outstanding until its CompAck is sent.
    int unsigned acks_queued[line_t];
    dat_out_t dat_queue[$];
    int rsp_presented = -1;
    int dat_presented = -1;

    // Entry of each queue to present next, passing over held ones
    function int next_rsp();
      foreach (rsp_queue[index]) if (!(hold_acks[agent_id] && rsp_queue[index].op == RspCompAck)) return index;
      return -1;
    endfunction

    function int next_dat();
      foreach (dat_queue[index]) if (!(hold_acks[agent_id] && dat_queue[index].flit.op == DatWbData)) return index;
      return -1;
    endfunction

    // Command in progress
    agent_cmd_t current;
    bit current_valid;
    int unsigned idle_left;
    line_t sequential_next;

    // Statistics shorthand
    function void progress();
      agent_stats[agent_id].last_progress = cycle;
    endfunction

    // Cache state changes, mirrored into the holder map
    function line_state_e state_of(line_t line);
      if (cache.exists(line)) return cache[line].state;
      return StI;
    endfunction

    function void set_state(line_t line, line_state_e state, line_data_t data);
      if (state == StI) begin
        cache.delete(line);
      end else begin
        if (!cache.exists(line)) fill_order.push_back(line);
        cache[line] = '{state: state, data: data};
      end
      holder_update(agent_id, line, state);
    endfunction

    function void drop_line(line_t line);
      set_state(line, StI, '0);
    endfunction

    // Transaction numbers
    function int alloc_txn();
      for (int step = 0; step < 256; step++) begin
        int txn = (next_txn + step) % 256;
        if (!txns.exists(txn)) begin
          next_txn = (txn + 1) % 256;
          return txn;
        end
      end
      return -1;
    endfunction

    function req_flit_t make_req(int txn, req_op_e op, line_t line, agent_cmd_t cmd,
                                           bit allow_retry);
      req_flit_t flit = '0;
      flit.src = AgentIdW'(agent_id);
      flit.txn = TxnW'(txn);
      flit.op = op;
      flit.addr = line_addr(line, is_atomic(op) ? cmd.offset : 0);
      flit.allow_retry = allow_retry;
      if (is_atomic(op)) begin
        flit.atomic_wide = cmd.atomic_wide;
        flit.atomic_signed = cmd.atomic_signed;
        flit.operand = cmd.value;
        flit.compare = cmd.compare;
      end
      return flit;
    endfunction

    function void send_req(int txn);
      txn_t entry = txns[txn];
      req_flit_t flit = make_req(txn, entry.op, entry.line, entry.cmd, !entry.retried);
      req_queue.push_back(flit);
      dhn_ref_pkg::ref_begin(agent_id, txn, entry.op, entry.line, 6'(entry.cmd.offset), entry.cmd.atomic_wide,
                             entry.cmd.atomic_signed, entry.cmd.value, entry.cmd.compare);
      agent_stats[agent_id].requests++;
    endfunction

    // Start a request, returning its txn number or -1 when none is free
    function bit state_allows(req_op_e op, line_state_e state);
      case (op)
        ReqReadShared, ReqReadUnique: return state == StI;
        ReqCleanUnique: return state inside {StSC, StSD};
        ReqMakeUnique: return state inside {StI, StSC};
        ReqWriteBackFull: return state inside {StUD, StSD};
        ReqEvict: return state inside {StUC, StSC};
        default: return state inside {StI, StSC};
      endcase
    endfunction

    function int start_request(req_op_e op, line_t line, agent_cmd_t cmd, bit has_cmd);
      txn_t entry;
      int txn = alloc_txn();
      if (txn < 0) return -1;
      if (!state_allows(op, state_of(line))) begin
        tb_error($sformatf("agent %0d model fault: %s from %s", agent_id, op.name(), state_name(state_of(line))));
      end
      entry.op = op;
      entry.line = line;
      entry.cmd = cmd;
      entry.has_cmd = has_cmd;
      entry.phase = WaitResponse;
      entry.retried = 1'b0;
      entry.beats = '0;
      entry.data = '0;
      entry.granted = StI;
      entry.home_txn = '0;
      entry.err = RespOkay;
      entry.copy_lost = 1'b0;
      entry.start = cycle;
      entry.late = 1'b0;
      txns[txn] = entry;
      busy[line] = txn;
      agent_stats[agent_id].outstanding = txns.size();
      send_req(txn);
      return txn;
    endfunction

    function void finish_txn(int txn);
      txn_t entry = txns[txn];
      longint latency = cycle - entry.start;
      dhn_ref_pkg::ref_complete(agent_id, txn, state_of(entry.line));
      if (latency > agent_stats[agent_id].max_latency) agent_stats[agent_id].max_latency = latency;
      busy.delete(entry.line);
      txns.delete(txn);
      agent_stats[agent_id].outstanding = txns.size();
      progress();
    endfunction

    // Command completion and data checks
    function void command_done();
      current_valid = 1'b0;
      agent_stats[agent_id].ops_done++;
      progress();
    endfunction

    function void check_read(line_t line, line_data_t data);
      void'(dhn_ref_pkg::ref_read_check(agent_id, line, data));
      agent_stats[agent_id].reads_checked++;
    endfunction

    function line_data_t apply_store(line_data_t data, agent_cmd_t cmd);
      if (cmd.kind == CmdStoreFull) begin
        for (int word = 0; word < LineBits / 64; word++) data[word*64+:64] = mix64(cmd.value + 64'(word));
      end else begin
        for (int unsigned index = 0; index < cmd.bytes; index++) begin
          data[((cmd.offset + index) % LineBytes)*8+:8] = cmd.value[(index%8)*8+:8];
        end
      end
      return data;
    endfunction

    function void store_now(line_t line, agent_cmd_t cmd);
      line_data_t data = apply_store(cache[line].data, cmd);
      set_state(line, StUD, data);
      dhn_ref_pkg::ref_store(agent_id, line, data);
    endfunction

    // Victim for a new line, the oldest fill that is idle
    function bit make_room();
      int unsigned tries = fill_order.size();
      if (cache.size() + pending_fills() < capacity) return 1'b1;
      while (tries != 0) begin
        line_t line = fill_order.pop_front();
        tries--;
        if (!cache.exists(line)) continue;
        if (busy.exists(line) || acks_queued.exists(line)) begin
          fill_order.push_back(line);
          continue;
        end
        if (txns.size() >= max_outstanding) begin
          fill_order.push_front(line);
          return 1'b0;
        end
        evict_line(line);
        return 1'b0;
      end
      return 1'b0;
    endfunction

    function int unsigned pending_fills();
      int unsigned count = 0;
      foreach (txns[txn]) begin
        if (txns[txn].op inside {ReqReadShared, ReqReadUnique, ReqMakeUnique} && !cache.exists(txns[txn].line)) count++;
      end
      return count;
    endfunction

    // Evict on a clean line, WriteBackFull on a dirty one
    function void evict_line(line_t line);
      agent_cmd_t none = '{kind: CmdEvict, line: line, atomic_op: ReqAtomicAdd, default: '0};
      line_state_e state = state_of(line);
      if (state_dirty(state)) begin
        void'(start_request(ReqWriteBackFull, line, none, 1'b0));
        agent_stats[agent_id].writebacks++;
      end else begin
        void'(start_request(ReqEvict, line, none, 1'b0));
        drop_line(line);
        agent_stats[agent_id].evicts++;
      end
    endfunction

    // Carry out the current command as far as it can go this cycle
    function void run_command();
      agent_cmd_t cmd = current;
      line_state_e state;
      if (cmd.kind == CmdIdle) begin
        if (idle_left == 0) idle_left = cmd.idle_cycles + 1;
        idle_left--;
        if (idle_left == 0) command_done();
        return;
      end
      if (busy.exists(cmd.line) || acks_queued.exists(cmd.line)) return;
      state = state_of(cmd.line);
      case (cmd.kind)
        CmdLoad: begin
          if (state != StI) begin
            check_read(cmd.line, cache[cmd.line].data);
            command_done();
          end else if (txns.size() < max_outstanding && make_room()) begin
            if (start_request(ReqReadShared, cmd.line, cmd, 1'b1) >= 0) current_valid = 1'b0;
          end
        end
        CmdStore, CmdStoreFull: begin
          if (state_unique(state)) begin
            store_now(cmd.line, cmd);
            command_done();
          end else if (txns.size() < max_outstanding) begin
            if (state inside {StSC, StSD} && !(cmd.kind == CmdStoreFull && state == StSC)) begin
              if (start_request(ReqCleanUnique, cmd.line, cmd, 1'b1) >= 0) current_valid = 1'b0;
            end else if (cmd.kind == CmdStoreFull) begin
              if ((state == StSC || make_room()) && start_request(ReqMakeUnique, cmd.line, cmd, 1'b1) >= 0) begin
                current_valid = 1'b0;
              end
            end else if (make_room() && start_request(ReqReadUnique, cmd.line, cmd, 1'b1) >= 0) begin
              current_valid = 1'b0;
            end
          end
        end
        CmdReadUnique: begin
          if (state_unique(state)) begin
            command_done();
          end else if (txns.size() < max_outstanding) begin
            if (state inside {StSC, StSD}) begin
              if (start_request(ReqCleanUnique, cmd.line, cmd, 1'b1) >= 0) current_valid = 1'b0;
            end else if (make_room() && start_request(ReqReadUnique, cmd.line, cmd, 1'b1) >= 0) begin
              current_valid = 1'b0;
            end
          end
        end

        // Atomics go out from I or SC, so a unique or owned copy is evicted first
        CmdAtomic: begin
          if (txns.size() < max_outstanding) begin
            if (state inside {StUC, StUD, StSD}) evict_line(cmd.line);
            else if (start_request(cmd.atomic_op, cmd.line, cmd, 1'b1) >= 0) current_valid = 1'b0;
          end
        end
        CmdEvict: begin
          if (state == StI) begin
            command_done();
          end else if (txns.size() < max_outstanding) begin
            evict_line(cmd.line);
            command_done();
          end
        end
        default: command_done();
      endcase
    endfunction

    // A request that carried a command completes it here
    function void complete_command(txn_t entry);
      if (!entry.has_cmd) return;
      case (entry.cmd.kind)
        CmdStore, CmdStoreFull: begin
          if (state_unique(state_of(entry.line))) store_now(entry.line, entry.cmd);
          else tb_error($sformatf("agent %0d: %s on %0h ended without write permission", agent_id,
                                  entry.op.name(), entry.line));
        end
        default: ;
      endcase
      agent_stats[agent_id].ops_done++;
    endfunction

    // Random traffic
    function bit next_traffic(output agent_cmd_t cmd);
      traffic_t plan = traffic[agent_id];
      int unsigned roll;
      line_t line;
      if (!plan.enable || plan.ops == 0 || plan.lines == 0) return 1'b0;
      for (int attempt = 0; attempt < 4; attempt++) begin
        if (plan.sequential) line = plan.base + (sequential_next++ % plan.lines);
        else line = plan.base + $urandom_range(plan.lines - 1, 0);
        if (!busy.exists(line) && !acks_queued.exists(line)) break;
      end
      roll = $urandom_range(99, 0);
      cmd = '{kind: CmdLoad, line: line, offset: 8 * $urandom_range(7, 0), value: {$urandom, $urandom},
              bytes: 8, atomic_op: ReqAtomicAdd, default: '0};
      if (roll < plan.load_pct) begin
        cmd.kind = CmdLoad;
      end else if (roll < plan.load_pct + plan.store_pct) begin
        cmd.kind = CmdStore;
        cmd.bytes = 1 << $urandom_range(3, 0);
        cmd.offset = cmd.offset + $urandom_range(8 - cmd.bytes, 0);
      end else if (roll < plan.load_pct + plan.store_pct + plan.store_full_pct) begin
        cmd.kind = CmdStoreFull;
      end else if (roll < plan.load_pct + plan.store_pct + plan.store_full_pct + plan.read_unique_pct) begin
        cmd.kind = CmdReadUnique;
      end else if (roll < plan.load_pct + plan.store_pct + plan.store_full_pct + plan.read_unique_pct
                   + plan.atomic_pct) begin
        cmd.kind = CmdAtomic;
        cmd.atomic_op = req_op_e'($urandom_range(ReqAtomicMax, ReqAtomicAdd));
        cmd.atomic_wide = $urandom_range(1, 0);
        cmd.atomic_signed = $urandom_range(1, 0);
        cmd.offset = cmd.atomic_wide ? 8 * $urandom_range(7, 0) : 4 * $urandom_range(15, 0);
        cmd.compare = $urandom_range(1, 0) ? 64'(line_seed_data(line) >> (cmd.offset * 8)) : {$urandom, $urandom};
      end else if (roll < plan.load_pct + plan.store_pct + plan.store_full_pct + plan.read_unique_pct
                   + plan.atomic_pct + plan.evict_pct) begin
        cmd.kind = CmdEvict;
      end else begin
        cmd.kind = CmdIdle;
        cmd.idle_cycles = $urandom_range(20, 1);
      end
      traffic[agent_id].ops--;
      return 1'b1;
    endfunction

    function bit idle();
      return txns.size() == 0 && !current_valid && agent_cmds[agent_id].size() == 0
          && req_queue.size() == 0 && rsp_queue.size() == 0 && dat_queue.size() == 0
          && (!traffic[agent_id].enable || traffic[agent_id].ops == 0);
    endfunction

    // End-of-test checks on the credit grants
    function void final_checks();
      tb_check(grants_unused == 0 && waiting_grant.size() == 0,
               $sformatf("agent %0d ends with %0d unused PCrdGrants and %0d requests waiting for one",
                         agent_id, grants_unused, waiting_grant.size()));
    endfunction

    // Snoop answers
    typedef struct {
      bit with_data;
      line_state_e reply_state;
      bit pass_dirty;
      bit forward;
      line_state_e forward_state;
      line_state_e next_state;
    } snoop_answer_t;

    function snoop_answer_t snoop_answer(snp_op_e op, line_state_e state);
      snoop_answer_t answer = '{reply_state: StI, forward_state: StI, next_state: state, default: 1'b0};
      if (state == StI) return answer;
      case (op)
        SnpOnce: begin
          answer.with_data = state_dirty(state);
          answer.reply_state = state;
        end
        SnpShared: begin
          answer.with_data = state_dirty(state);
          answer.reply_state = state_dirty(state) ? StSD : StSC;
          answer.next_state = answer.reply_state;
        end
        SnpUnique: begin
          answer.with_data = state_dirty(state);
          answer.pass_dirty = state_dirty(state);
          answer.next_state = StI;
        end
        SnpMakeInvalid: answer.next_state = StI;
        SnpSharedFwd: begin
          answer.forward = 1'b1;
          answer.forward_state = StSC;
          answer.reply_state = state_dirty(state) ? StSD : StSC;
          answer.next_state = answer.reply_state;
        end
        SnpUniqueFwd: begin
          answer.forward = 1'b1;
          answer.forward_state = state_dirty(state) ? StUD : StUC;
          answer.next_state = StI;
        end
        default: tb_error($sformatf("agent %0d: snoop opcode %0d is not defined", agent_id, op));
      endcase
      return answer;
    endfunction

    function void push_line(dat_op_e op, int unsigned target, bit to_agent, int txn_field,
                                      logic [HomeTxnW-1:0] home_txn, line_state_e state, bit pass_dirty,
                                      line_data_t data, int closes_txn);
      for (int beat = 0; beat < 2; beat++) begin
        dat_out_t entry;
        entry.flit = '0;
        entry.flit.node = to_agent ? AgentIdW'(target) : AgentIdW'(agent_id);
        entry.flit.op = op;
        entry.flit.txn = TxnW'(txn_field);
        entry.flit.home_txn = home_txn;
        entry.flit.beat = beat[0];
        entry.flit.state = state;
        entry.flit.pass_dirty = pass_dirty;
        entry.flit.err = RespOkay;
        entry.flit.data = data[beat*FlitW+:FlitW];
        entry.to_agent = to_agent;
        entry.target = target;
        entry.closes_txn = (beat == 1) ? closes_txn : -1;
        dat_queue.push_back(entry);
      end
    endfunction

    function void push_rsp(rsp_op_e op, logic [HomeTxnW-1:0] home_txn, line_state_e state, bit fwded,
                           line_t line = '0);
      rsp_flit_t flit = '0;
      flit.node = AgentIdW'(agent_id);
      flit.op = op;
      flit.home_txn = home_txn;
      flit.state = state;
      flit.fwded = fwded;
      flit.err = RespOkay;
      rsp_queue.push_back(flit);
      rsp_lines.push_back(line);
      if (op == RspCompAck) acks_queued[line]++;
    endfunction

    function void handle_snoop(snp_flit_t flit);
      line_t line = addr_line(flit.addr);
      line_state_e state = state_of(line);
      snoop_answer_t answer = snoop_answer(flit.op, state);
      bit leaving = busy.exists(line) && txns[busy[line]].op inside {ReqEvict, ReqWriteBackFull};
      line_data_t data = (state != StI) ? cache[line].data : '0;

      agent_stats[agent_id].snoops++;
      if (flit.tgt != AgentIdW'(agent_id)) tb_error($sformatf("agent %0d got a snoop for agent %0d", agent_id, flit.tgt));
      if (flit.addr[LineOffW+:SliceIdW] != slice_id[SliceIdW-1:0] || flit.addr[LineOffW-1:0] != '0) begin
        tb_error($sformatf("agent %0d: snoop address %0h is not {line, slice_id, 0}", agent_id, flit.addr));
      end
      if (!(flit.op inside {SnpSharedFwd, SnpUniqueFwd}) && (flit.fwd_tgt != '0 || flit.fwd_txn != '0)) begin
        tb_error($sformatf("agent %0d: %s carries forwarding fields", agent_id, flit.op.name()));
      end
      if (state == StI && !leaving) agent_stats[agent_id].snoops_to_nonholder++;

      if (answer.forward) begin
        push_line(DatCompData, flit.fwd_tgt, 1'b1, flit.fwd_txn, flit.home_txn, answer.forward_state, 1'b0, data, -1);
        agent_stats[agent_id].forwards_sent++;
      end
      if (answer.with_data) begin
        push_line(DatSnpRespData, agent_id, 1'b0, 0, flit.home_txn, answer.reply_state, answer.pass_dirty, data, -1);
      end else begin
        push_rsp(RspSnpResp, flit.home_txn, answer.reply_state, answer.forward);
      end
      dhn_ref_pkg::ref_snoop(agent_id, flit.home_txn, flit.op, line, state, answer.next_state,
                             answer.with_data, answer.pass_dirty, answer.forward);

      // A pending WriteBackFull that loses its copy will end with Comp
      if (answer.next_state == StI && state != StI && busy.exists(line)
          && txns[busy[line]].op == ReqWriteBackFull) begin
        txns[busy[line]].copy_lost = 1'b1;
      end
      if (answer.next_state != state) set_state(line, answer.next_state, data);
      progress();
    endfunction

    // Responses on RSP
    function void handle_rsp(rsp_flit_t flit);
      int txn = flit.txn;
      txn_t entry;

      if (flit.node != AgentIdW'(agent_id)) tb_error($sformatf("agent %0d got an RSP for agent %0d", agent_id, flit.node));
      if (flit.err != RespOkay) tb_error($sformatf("agent %0d: RSP %s with err %0d", agent_id, flit.op.name(), flit.err));

      if (flit.op inside {RspRetryAck, RspPCrdGrant, RspWbGrant}) begin
        tb_check(flit.state == StI && !flit.fwded, $sformatf("agent %0d: %s with state %s or fwded set", agent_id,
                                                            flit.op.name(), state_name(flit.state)));
      end
      if (flit.op inside {RspRetryAck, RspPCrdGrant}) begin
        tb_check(flit.home_txn == '0, $sformatf("agent %0d: %s with home_txn %0d", agent_id, flit.op.name(),
                                                flit.home_txn));
      end
      if (flit.op == RspWbGrant && flit.home_txn >= HomeTxnW'(BiTxnBase)) begin
        tb_error($sformatf("agent %0d: WbGrant names buffer line %0d", agent_id, flit.home_txn));
      end

      if (flit.op == RspPCrdGrant) begin
        tb_check(flit.txn == '0, $sformatf("agent %0d: PCrdGrant with txn %0d", agent_id, flit.txn));
        grants_received++;
        if (waiting_grant.size() != 0) resend(waiting_grant.pop_front());
        else grants_unused++;
        return;
      end
      if (!txns.exists(txn)) begin
        tb_error($sformatf("agent %0d: %s for txn %0d, which is not outstanding", agent_id, flit.op.name(), txn));
        return;
      end
      entry = txns[txn];

      case (flit.op)
        RspRetryAck: begin
          retries_received++;
          agent_stats[agent_id].retries++;
          if (entry.retried) tb_error($sformatf("agent %0d: RetryAck for txn %0d sent without allow_retry", agent_id, txn));
          dhn_ref_pkg::ref_retry(agent_id, txn);
          txns[txn].retried = 1'b1;
          txns[txn].phase = WaitGrant;
          if (grants_unused != 0) begin
            grants_unused--;
            resend(txn);
          end else begin
            waiting_grant.push_back(txn);
          end
        end
        RspComp: handle_comp(txn, flit);
        RspWbGrant: begin
          if (entry.op != ReqWriteBackFull) begin
            tb_error($sformatf("agent %0d: WbGrant for %s txn %0d", agent_id, entry.op.name(), txn));
          end else if (entry.copy_lost || !cache.exists(entry.line)) begin
            tb_error($sformatf("agent %0d: WbGrant for line %0h after its copy was invalidated", agent_id, entry.line));
          end else begin
            txns[txn].phase = SendingWbData;
            push_line(DatWbData, agent_id, 1'b0, txn, flit.home_txn, cache[entry.line].state, 1'b0,
                      cache[entry.line].data, txn);
          end
        end
        default: tb_error($sformatf("agent %0d: RSP opcode %s is not sent to agents", agent_id, flit.op.name()));
      endcase
    endfunction

    function void resend(int txn);
      txns[txn].phase = WaitResponse;
      send_req(txn);
    endfunction

    function void handle_comp(int txn, rsp_flit_t flit);
      txn_t entry = txns[txn];
      line_state_e state = state_of(entry.line);
      case (entry.op)
        ReqEvict: begin
          tb_check(flit.state == StI, $sformatf("agent %0d: Comp for Evict with state %s", agent_id, state_name(flit.state)));
        end
        ReqWriteBackFull: begin
          tb_check(flit.state == StI, $sformatf("agent %0d: Comp for WriteBackFull with state %s", agent_id,
                                                state_name(flit.state)));
          if (!entry.copy_lost) begin
            tb_error($sformatf("agent %0d: WriteBackFull of %0h ended with Comp while it still held %s",
                               agent_id, entry.line, state_name(state)));
            drop_line(entry.line);
          end
        end
        ReqCleanUnique, ReqMakeUnique: begin
          tb_check(entry.op == ReqCleanUnique ? flit.state inside {StUC, StUD} : flit.state == StUD,
                   $sformatf("agent %0d: Comp for %s with state %s", agent_id, entry.op.name(),
                             state_name(flit.state)));
          if (entry.op == ReqCleanUnique && state == StI) begin
            tb_error($sformatf("agent %0d: Comp without data for CleanUnique of %0h, whose copy was invalidated",
                               agent_id, entry.line));
          end else if (entry.op == ReqMakeUnique) begin
            set_state(entry.line, flit.state, (state == StI) ? line_data_t'('0) : cache[entry.line].data);
          end else begin
            set_state(entry.line, flit.state, cache[entry.line].data);
          end
        end
        default: begin
          tb_error($sformatf("agent %0d: Comp for %s txn %0d", agent_id, entry.op.name(), txn));
        end
      endcase
      if (flit.state inside {StUC, StUD}) push_rsp(RspCompAck, flit.home_txn, StI, 1'b0, entry.line);
      complete_command(entry);
      finish_txn(txn);
    endfunction

    // Data on DAT
    function void handle_dat(dat_flit_t flit);
      int txn = flit.txn;
      txn_t entry;
      if (flit.node != AgentIdW'(agent_id)) tb_error($sformatf("agent %0d got DAT for agent %0d", agent_id, flit.node));
      if (flit.pass_dirty) tb_error($sformatf("agent %0d: %s with pass_dirty set", agent_id, flit.op.name()));
      if (!txns.exists(txn)) begin
        tb_error($sformatf("agent %0d: %s for txn %0d, which is not outstanding", agent_id, flit.op.name(), txn));
        return;
      end
      entry = txns[txn];

      case (flit.op)
        DatAtomicData: begin
          if (!is_atomic(entry.op)) begin
            tb_error($sformatf("agent %0d: AtomicData for %s txn %0d", agent_id, entry.op.name(), txn));
            return;
          end
          tb_check(flit.beat == 1'b0 && flit.state == StI && flit.data[FlitW-1:64] == '0,
                   $sformatf("agent %0d: AtomicData txn %0d has beat %0d state %s or data above bit 63",
                             agent_id, txn, flit.beat, state_name(flit.state)));
          if (!entry.cmd.atomic_wide) begin
            tb_check(flit.data[63:32] == '0, $sformatf("agent %0d: 32-bit AtomicData not zero-extended", agent_id));
          end
          atomic_errors[entry.line] = flit.err;
          if (flit.err == RespOkay) begin
            void'(dhn_ref_pkg::ref_atomic_check(agent_id, txn, flit.data[63:0]));
            agent_stats[agent_id].atomics_checked++;
          end
          complete_command(entry);
          finish_txn(txn);
        end
        DatCompData: begin
          if (!(entry.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique})) begin
            tb_error($sformatf("agent %0d: CompData for %s txn %0d", agent_id, entry.op.name(), txn));
            return;
          end
          if (entry.beats[flit.beat]) tb_error($sformatf("agent %0d: beat %0d of txn %0d twice", agent_id, flit.beat, txn));
          if (entry.beats != '0 && (flit.home_txn != entry.home_txn || flit.state != entry.granted || flit.err != entry.err)) begin
            tb_error($sformatf("agent %0d: the two CompData flits of txn %0d differ in header", agent_id, txn));
          end
          entry.beats[flit.beat] = 1'b1;
          entry.data[flit.beat*FlitW+:FlitW] = flit.data;
          entry.home_txn = flit.home_txn;
          entry.granted = flit.state;
          entry.err = flit.err;
          txns[txn] = entry;
          if (entry.beats == 2'b11) data_complete(txn);
        end
        default: tb_error($sformatf("agent %0d: DAT opcode %s is not sent to agents", agent_id, flit.op.name()));
      endcase
    endfunction

    function void data_complete(int txn);
      txn_t entry = txns[txn];
      bit state_ok;
      case (entry.op)
        ReqReadShared: state_ok = entry.granted inside {StSC, StUC};
        default: state_ok = entry.granted inside {StUC, StUD};
      endcase
      tb_check(state_ok, $sformatf("agent %0d: CompData for %s grants %s", agent_id, entry.op.name(),
                                   state_name(entry.granted)));
      fill_errors[entry.line] = entry.err;
      if (entry.err == RespOkay) check_read(entry.line, entry.data);
      set_state(entry.line, entry.granted, entry.data);
      push_rsp(RspCompAck, entry.home_txn, StI, 1'b0, entry.line);
      complete_command(entry);
      finish_txn(txn);
    endfunction

    // Reset drops everything the agent holds
    function void clear_all();
      foreach (cache[line]) holder_update(agent_id, line, StI);
      cache.delete();
      fill_order.delete();
      txns.delete();
      busy.delete();
      waiting_grant.delete();
      req_queue.delete();
      rsp_queue.delete();
      rsp_lines.delete();
      acks_queued.delete();
      dat_queue.delete();
      grants_unused = 0;
      rsp_presented = -1;
      dat_presented = -1;
      current_valid = 1'b0;
      idle_left = 0;
      agent_stats[agent_id].outstanding = 0;
    endfunction

    // One clock edge: what the mesh took, what arrived, and the next command
    function void step(bit req_taken, bit rsp_taken, bit dat_taken, bit snp_got, snp_flit_t snp_flit, bit rsp_got,
                       rsp_flit_t rsp_flit, bit dat_got, dat_flit_t dat_flit);
      agent_cmd_t cmd;

      // Outputs taken by the mesh
      if (req_taken) void'(req_queue.pop_front());
      if (rsp_taken) begin
        if (rsp_queue[rsp_presented].op == RspCompAck) begin
          line_t line = rsp_lines[rsp_presented];
          if (acks_queued[line] <= 1) acks_queued.delete(line);
          else acks_queued[line]--;
        end
        rsp_queue.delete(rsp_presented);
        rsp_lines.delete(rsp_presented);
      end
      if (dat_taken) begin
        dat_out_t sent = dat_queue[dat_presented];
        dat_queue.delete(dat_presented);
        if (sent.closes_txn >= 0) begin
          drop_line(txns[sent.closes_txn].line);
          finish_txn(sent.closes_txn);
        end
      end

      // Inputs, snoops first
      if (snp_got) handle_snoop(snp_flit);
      if (rsp_got) handle_rsp(rsp_flit);
      if (dat_got) handle_dat(dat_flit);

      // Next command
      if (!current_valid) begin
        if (agent_cmds[agent_id].size() != 0) begin
          current = agent_cmds[agent_id].pop_front();
          current_valid = 1'b1;
        end else if (next_traffic(cmd)) begin
          current = cmd;
          current_valid = 1'b1;
        end
      end
      if (current_valid) run_command();

      // Completion bound
      foreach (txns[txn]) begin
        if (!txns[txn].late && cycle - txns[txn].start > txn_bound) begin
          txns[txn].late = 1'b1;
          tb_error($sformatf("agent %0d: %s txn %0d on line %0h open for more than %0d cycles", agent_id,
                             txns[txn].op.name(), txn, txns[txn].line, txn_bound));
        end
      end

      rsp_presented = next_rsp();
      dat_presented = next_dat();
    endfunction
  endclass

  // The model is a class so that every agent shares one compiled copy
  agent_model model = new();

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.agent_id = agent_id_i;
      model.clear_all();
      dhn_ref_pkg::ref_agent_drop(agent_id_i);
      req_valid_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      dat_valid_o <= 1'b0;
      snp_ready_o <= 1'b0;
      rsp_in_ready_o <= 1'b0;
      dat_in_ready_o <= 1'b0;
    end else begin
      model.agent_id = agent_id_i;
      model.step(req_valid_o && req_ready_i, rsp_valid_o && rsp_ready_i, dat_valid_o && dat_ready_i,
                 snp_valid_i && snp_ready_o, snp_flit_i, rsp_in_valid_i && rsp_in_ready_o, rsp_in_flit_i,
                 dat_in_valid_i && dat_in_ready_o, dat_in_flit_i);

      // Drive outputs
      req_valid_o <= model.req_queue.size() != 0;
      if (model.req_queue.size() != 0) req_flit_o <= model.req_queue[0];
      rsp_valid_o <= model.rsp_presented >= 0;
      if (model.rsp_presented >= 0) rsp_flit_o <= model.rsp_queue[model.rsp_presented];
      dat_valid_o <= model.dat_presented >= 0;
      if (model.dat_presented >= 0) begin
        dat_flit_o <= model.dat_queue[model.dat_presented].flit;
        dat_to_agent_o <= model.dat_queue[model.dat_presented].to_agent;
        dat_target_o <= model.dat_queue[model.dat_presented].target;
      end
      snp_ready_o <= !hold_snoops[agent_id_i] && !chance(model.sink_stall_pct);
      rsp_in_ready_o <= !chance(model.sink_stall_pct);
      dat_in_ready_o <= !hold_dat_in[agent_id_i] && !chance(model.sink_stall_pct);
    end
  end

endmodule
