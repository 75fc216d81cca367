// Requests, services and the flows of the decision tables (included in ref_model)

    // Requests, agent and I/O, by model id
    typedef enum int {
      ReqBegun,
      ReqAtPort,
      ReqRetried,
      ReqServed,
      ReqDone
    } req_status_e;

    typedef struct {
      int id;
      int agent;
      int txn;
      req_op_e op;
      line_t line;
      logic [5:0] offset;
      logic wide;
      logic sgn;
      logic [63:0] operand;
      logic [63:0] compare;
      req_status_e status;
      bit agent_done;
      bit must_retry;
      bit queue_room;
      bit retriable;
      int unsigned queue_waiting;
      longint accepted;
      int unsigned ahead;
      int unsigned overtaken;
      longint completed;
      longint finished;
      bit applied;
      bit evaluated;
      logic [63:0] old_value;
      line_data_t line_before;
      int io_port;
      int io_burst;
    } request_t;

    static request_t requests[int];
    static int current_request[int];
    static int next_request_id;

    static function int agent_key(int agent, int txn);
      return agent * 256 + txn;
    endfunction

    // Keys span every home_txn value, CompAck slots included
    localparam int NodeKeySpan = 1 << HomeTxnW;

    static function int node_key(int agent, int home_txn);
      return agent * NodeKeySpan + home_txn;
    endfunction

    static function longint agent_line_key(int agent, line_t line);
      return (longint'(agent) << 40) | longint'(line);
    endfunction

    static function string op_label(req_op_e op);
      string name = op.name();
      if (is_atomic(op)) return "Atomic";
      return name.substr(3, name.len() - 1);
    endfunction

    static function string request_text(int id);
      request_t request;
      if (!requests.exists(id)) return $sformatf("request %0d (gone)", id);
      request = requests[id];
      if (request.agent < 0) return $sformatf("io%0d %s of line %0h", request.io_port, op_label(request.op), request.line);
      return $sformatf("agent %0d txn %0d %s of line %0h", request.agent, request.txn, op_label(request.op), request.line);
    endfunction

    static ref_line lines[line_t];
    static int unsigned next_serial;
    static int unsigned open_services;
    static longint class_served[NumReqClasses];

    static function ref_line line_of(line_t line);
      if (!lines.exists(line)) lines[line] = new();
      return lines[line];
    endfunction

    // Set once an uncorrectable wide error has been injected since reset
    static bit damage_possible;

    // What a flow must look like, from the directory, the request and the answers
    typedef struct {
      bit valid;
      string row;
      snp_op_e snoop_op;
      agent_set_t targets;
      bit forward;
      int reads;
      bit reads_optional;
      int writes;
      bit write_partial;
      grant_seen_e grant;
      line_state_e grant_state;
      resp_err_e grant_err;
      dir_t after;
      bit broadcast;
    } flow_t;

    static function flow_t flow_none(string row);
      flow_t flow;
      flow.valid = 1'b1;
      flow.row = row;
      flow.snoop_op = SnpOnce;
      flow.targets = '0;
      flow.forward = 1'b0;
      flow.reads = 0;
      flow.reads_optional = 1'b0;
      flow.writes = 0;
      flow.write_partial = 1'b0;
      flow.grant = GrantNoneSeen;
      flow.grant_state = StI;
      flow.grant_err = RespOkay;
      flow.after = DirEmpty;
      flow.broadcast = 1'b0;
      return flow;
    endfunction

    static function string dir_name(dir_t dir);
      case (dir.state)
        DirI: return "I";
        DirS: return "S";
        DirU: return "U";
        default: return "O";
      endcase
    endfunction

    // Data comes from a SnpRespData that passed dirty data, else from memory
    static function void data_source(ref flow_t flow, input ref_service service, input line_state_e dirty_state,
                                        input line_state_e clean_state);
      if (service.pass_dirty != '0) begin
        flow.reads = 0;
        flow.grant_state = dirty_state;
        flow.grant_err = RespOkay;
      end else begin
        flow.reads = 1;
        flow.grant_state = clean_state;
        flow.grant_err = service.read_err;
      end
    endfunction

    // ReadUnique, and CleanUnique served as ReadUnique
    static function flow_t flow_read_unique(dir_t dir, ref_service service, int requester, string name);
      flow_t flow = flow_none({name, " ", dir_name(dir)});
      flow.grant = GrantSeenCompData;
      flow.after = dir_unique(requester);
      if (dir.state == DirI) begin
        flow.reads = 1;
        flow.grant_state = StUC;
        flow.grant_err = service.read_err;
      end else if (dir.state == DirU && dir.owner_valid && dir.owner != requester) begin
        flow.row = {name, " U"};
        flow.snoop_op = SnpUniqueFwd;
        flow.targets = agent_bit(dir.owner);
        flow.forward = 1'b1;
        if (service.forwarded[dir.owner]) begin
          flow.grant = GrantNoneSeen;
        end else begin
          flow.row = {name, " U not forwarded"};
          flow.reads = 1;
          flow.grant_state = StUC;
          flow.grant_err = service.read_err;
        end
      end else if (dir.state inside {DirS, DirO}) begin
        flow.snoop_op = SnpUnique;
        flow.targets = dir.holders & ~agent_bit(requester);
        data_source(flow, service, StUD, StUC);
      end else begin
        flow.valid = 1'b0;
      end
      return flow;
    endfunction

    static function flow_t expected_flow(dir_t dir, ref_service service, request_t request);
      int requester = request.agent;
      agent_set_t others = dir.holders & ~agent_bit(requester);
      flow_t flow = flow_none($sformatf("%s %s", op_label(request.op), dir_name(dir)));

      case (request.op)
        ReqReadShared: begin
          flow.grant = GrantSeenCompData;
          if (dir.state == DirI) begin
            flow.reads = 1;
            flow.grant_state = StUC;
            flow.grant_err = service.read_err;
            flow.after = dir_unique(requester);
          end else if (dir.state == DirS) begin
            flow.reads = 1;
            flow.grant_state = StSC;
            flow.grant_err = service.read_err;
            flow.after = dir_add(dir, requester);
          end else if (dir.owner_valid && dir.owner != requester) begin
            flow.snoop_op = SnpSharedFwd;
            flow.targets = agent_bit(dir.owner);
            flow.forward = 1'b1;
            flow.after = dir_add(dir, requester);
            flow.after.state = DirO;
            if (service.forwarded[dir.owner]) begin
              flow.grant = GrantNoneSeen;
            end else begin
              flow.row = {flow.row, " not forwarded"};
              flow.reads = 1;
              flow.grant_state = StSC;
              flow.grant_err = service.read_err;
            end
          end else begin
            flow.valid = 1'b0;
          end
        end

        ReqReadUnique: flow = flow_read_unique(dir, service, requester, "ReadUnique");

        // A coarse entry proves only that the owner still holds the line
        ReqCleanUnique: begin
          bit holder = dir.coarse ? (dir.owner_valid && dir.owner == requester) : dir.holders[requester];
          if (dir.state inside {DirS, DirO} && holder) begin
            flow.snoop_op = SnpUnique;
            flow.targets = others;
            flow.grant = GrantSeenComp;
            flow.grant_state = ((dir.owner_valid && dir.owner == requester) || service.pass_dirty != '0) ? StUD : StUC;
            flow.after = dir_unique(requester);
          end else begin
            flow = flow_read_unique(dir, service, requester, "CleanUnique as ReadUnique");
          end
        end

        ReqMakeUnique: begin
          flow.row = "MakeUnique";
          flow.snoop_op = SnpMakeInvalid;
          flow.targets = others;
          flow.grant = GrantSeenComp;
          flow.grant_state = StUD;
          flow.after = dir_unique(requester);
        end

        ReqWriteBackFull: begin
          if (dir.state inside {DirU, DirO} && dir.owner_valid && dir.owner == requester) begin
            flow.row = "WriteBackFull owner";
            flow.grant = GrantSeenWbGrant;
            flow.writes = 1;
            flow.after = dir_remove(dir, requester);
          end else begin
            flow.row = "WriteBackFull stale";
            flow.grant = GrantSeenComp;
            flow.after = dir;
          end
        end

        ReqEvict: begin
          flow.row = dir.holders[requester] ? "Evict holder" : "Evict not holder";
          flow.grant = GrantSeenComp;
          flow.after = dir_remove(dir, requester);
        end

        ReqIoRead: begin
          flow.grant = GrantNoneSeen;
          flow.after = dir;
          if (dir.state inside {DirU, DirO} && dir.owner_valid) begin
            flow.snoop_op = SnpOnce;
            flow.targets = agent_bit(dir.owner);
            flow.reads = (service.with_data[dir.owner]) ? 0 : 1;
          end else begin
            flow.reads = 1;
          end
        end

        ReqIoWriteFull: begin
          flow.row = {"I/O full write ", dir_name(dir)};
          flow.snoop_op = SnpMakeInvalid;
          flow.targets = dir.holders;
          flow.writes = 1;
        end

        ReqIoWritePart: begin
          flow.row = {"I/O partial write ", dir_name(dir)};
          flow.writes = 1;
          flow.write_partial = 1'b1;
          if (dir.state != DirI) begin
            flow.snoop_op = SnpUnique;
            flow.targets = dir.holders;
            flow.write_partial = (service.pass_dirty == '0);
          end
        end

        // Far atomics invalidate every holder, the requester included
        default: begin
          flow.row = {"Atomic ", dir_name(dir)};
          flow.grant = GrantSeenAtomic;
          flow.after = DirEmpty;
          if (dir.state != DirI) begin
            flow.snoop_op = SnpUnique;
            flow.targets = dir.holders;
          end
          data_source(flow, service, StI, StI);
          flow.grant_state = StI;
          flow.writes = (flow.grant_err == RespOkay) ? 1 : 0;
        end
      endcase
      if (request.op inside {ReqIoRead, ReqIoWriteFull, ReqIoWritePart}) flow.grant_err = RespOkay;
      return flow;
    endfunction

    // Flow on a damaged entry: the line is treated as held by every agent
    static function flow_t broadcast_flow(dir_t dir, ref_service service, request_t request);
      int requester = request.agent;
      agent_set_t everyone = all_agents();
      agent_set_t kept = '0;
      agent_set_t unique_report = '0;
      agent_set_t dirty_report = '0;
      flow_t flow = flow_none({"broadcast ", op_label(request.op)});
      flow.broadcast = 1'b1;
      foreach (service.answer_state[agent]) begin
        if (service.answer_state[agent] != StI) kept[agent] = 1'b1;
        if (service.answer_state[agent] inside {StUC, StUD}) unique_report[agent] = 1'b1;
        if (service.answer_state[agent] == StSD) dirty_report[agent] = 1'b1;
      end

      case (request.op)
        ReqReadShared: begin
          flow.snoop_op = SnpShared;
          flow.targets = everyone & ~agent_bit(requester);
          flow.grant = GrantSeenCompData;
          if (service.with_data != '0) begin
            flow.reads = 0;
            flow.grant_err = RespOkay;
          end else begin
            flow.reads = 1;
            flow.grant_err = service.read_err;
          end
          flow.grant_state = (kept != '0) ? StSC : StUC;
          flow.after = dir_rebuild(kept, unique_report, dirty_report, requester, 1'b1, flow.grant_state);
        end
        ReqReadUnique, ReqCleanUnique: begin
          flow.snoop_op = SnpUnique;
          flow.targets = everyone;
          flow.grant = GrantSeenCompData;
          data_source(flow, service, StUD, StUC);
          flow.after = dir_unique(requester);
        end
        ReqMakeUnique: begin
          flow.snoop_op = SnpMakeInvalid;
          flow.targets = everyone;
          flow.grant = GrantSeenComp;
          flow.grant_state = StUD;
          flow.after = dir_unique(requester);
        end
        ReqWriteBackFull: begin
          flow.snoop_op = SnpOnce;
          flow.targets = agent_bit(requester);
          if (service.with_data[requester]) begin
            flow.grant = GrantSeenWbGrant;
            flow.writes = 1;
            flow.after = dir_remove(dir, requester);
          end else begin
            flow.grant = GrantSeenComp;
            flow.after = dir;
          end
        end
        ReqEvict: flow.valid = 1'b0;
        ReqIoRead: begin
          flow.snoop_op = SnpOnce;
          flow.targets = everyone;
          flow.reads = (service.with_data != '0) ? 0 : 1;
          flow.after = dir_rebuild(kept, unique_report, dirty_report, 0, 1'b0, StI);
        end
        ReqIoWriteFull: begin
          flow.snoop_op = SnpMakeInvalid;
          flow.targets = everyone;
          flow.writes = 1;
        end
        ReqIoWritePart: begin
          flow.snoop_op = SnpUnique;
          flow.targets = everyone;
          flow.writes = 1;
          flow.write_partial = (service.pass_dirty == '0);
        end
        default: begin
          flow.snoop_op = SnpUnique;
          flow.targets = everyone;
          flow.grant = GrantSeenAtomic;
          data_source(flow, service, StI, StI);
          flow.grant_state = StI;
          flow.writes = (flow.grant_err == RespOkay) ? 1 : 0;
        end
      endcase
      return flow;
    endfunction

    // Empty when the service matches the flow, else what differs
    static function string flow_mismatch(flow_t flow, ref_service service, request_t request);
      string problems = "";
      if (!flow.valid) return "no flow of the specification applies";
      if (service.snooped != flow.targets) begin
        problems = {problems, $sformatf(" snooped %s, expected %s;", agents_text(service.snooped),
                                        agents_text(flow.targets))};
      end
      foreach (service.snoop_op[agent]) begin
        if (service.snoop_op[agent] != flow.snoop_op) begin
          problems = {problems, $sformatf(" agent %0d got %s, expected %s;", agent, service.snoop_op[agent].name(),
                                          flow.snoop_op.name())};
        end else if (flow.forward && (service.fwd_tgt[agent] != request.agent || service.fwd_txn[agent] != request.txn)) begin
          problems = {problems, $sformatf(" %s to agent %0d forwards to %0d txn %0d;", flow.snoop_op.name(), agent,
                                          service.fwd_tgt[agent], service.fwd_txn[agent])};
        end
      end
      if (service.reads != flow.reads && !flow.reads_optional) begin
        problems = {problems, $sformatf(" %0d memory reads, expected %0d;", service.reads, flow.reads)};
      end
      if (service.writes != flow.writes) begin
        problems = {problems, $sformatf(" %0d memory writes, expected %0d;", service.writes, flow.writes)};
      end else if (flow.writes != 0 && service.write_full == flow.write_partial) begin
        problems = {problems, $sformatf(" memory write with strobes %016h;", service.write_mask)};
      end
      if (service.grant != flow.grant) begin
        problems = {problems, $sformatf(" response %s, expected %s;", service.grant.name(), flow.grant.name())};
      end else if (flow.grant != GrantNoneSeen && flow.grant != GrantSeenWbGrant) begin
        if (service.grant_state != flow.grant_state) begin
          problems = {problems, $sformatf(" granted %s, expected %s;", state_name(service.grant_state),
                                          state_name(flow.grant_state))};
        end
        if (service.grant_err != flow.grant_err) begin
          problems = {problems, $sformatf(" err %0d, expected %0d;", service.grant_err, flow.grant_err)};
        end
      end
      return problems;
    endfunction
