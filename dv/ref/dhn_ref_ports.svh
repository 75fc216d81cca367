// Port monitors, agent calls and the line-ordered checks (included in ref_model)

    // Open snoops by agent and home transaction, CompAcks expected likewise
    static ref_service snoop_map[int];
    static ref_service ack_map[int];
    static ref_service read_map[int];
    static ref_service write_map[int];
    static line_t write_line[int];
    static longint write_issued[int];
    static int read_beats[int];
    static resp_err_e read_resp[int];
    static int write_order[$];
    static line_data_t write_data;
    static logic [LineBytes-1:0] write_strobes;
    static int write_beat;

    // Agent view: the request each agent has outstanding on each line
    static req_op_e agent_line_op[longint];
    static longint grants_owed[int][$];

    // Request queue. Every RetryAck holds a slot, owed or reserved, until its
    // resend is accepted, so a request may be retried only when the waiting
    // requests and those retried ones fill the queue. The agent requests that
    // have no response yet stand in for the waiting ones, which counts high
    // because some of them already hold transaction entries.
    static int unsigned retries_pending;
    static int last_granted = -1;

    // Per agent, the k of each owed grant's bound, which counts two rounds
    // of grants for every grant the agent is owed, and the cycle of each
    // PCrdGrant whose resend has not arrived
    static int unsigned grants_ahead[int][$];
    static longint credits_sent[int][$];

    // A grant decided just before a RetryAck can leave just after it
    localparam int unsigned GrantOrderSlack = 64;

    // Home transaction of a grant: a transaction entry or a CompAck table slot
    static function bit grant_txn_valid(int home_txn);
      return home_txn < int'(cfg.PocEntries)
          || (home_txn >= int'(CompAckTxnBase) && home_txn < int'(CompAckTxnBase + cfg.CompAckSlots));
    endfunction

    // The transaction entry a grant names, or -1 for a CompAck table slot,
    // which says nothing about the entry that sent the snoops
    static function int grant_entry(int home_txn);
      return (home_txn >= int'(CompAckTxnBase)) ? -1 : home_txn;
    endfunction

    // A home_txn whose CompAck is owed names no other request until then,
    // whichever agent the other request is for
    static function void check_txn_free(int home_txn, ref_service service, line_t line, string what);
      foreach (ack_map[other]) begin
        if (other % NodeKeySpan == home_txn && ack_map[other] != service
            && (service == null || ack_map[other].line != line || other / NodeKeySpan != service_agent(service))) begin
          tb_error($sformatf("%s for line %0h carries home_txn %0d while agent %0d owes a CompAck on it for line %0h",
                             what, line, home_txn, other / NodeKeySpan, ack_map[other].line));
          break;
        end
      end
      txn_reuse_checks++;
    endfunction

    static function int service_agent(ref_service service);
      if (service == null || service.request < 0 || !requests.exists(service.request)) return -1;
      return requests[service.request].agent;
    endfunction

    static function void expect_compack(int node, int home_txn, ref_service service, string what);
      int key = node_key(node, home_txn);
      int stale[$];
      if (!grant_txn_valid(home_txn)) tb_error($sformatf("%s to agent %0d with home_txn %0d", what, node, home_txn));
      check_txn_free(home_txn, service, service.line, $sformatf("%s to agent %0d", what, node));
      if (home_txn >= int'(CompAckTxnBase)) table_grants++;
      else entry_grants++;

      // A forwarding snoop expects the CompAck on its own home_txn, but when
      // the owner does not forward, the slice's grant names where it is due
      foreach (ack_map[other]) if (other != key && other / NodeKeySpan == node && ack_map[other] == service) stale.push_back(other);
      foreach (stale[index]) ack_map.delete(stale[index]);
      if (ack_map.exists(key) && ack_map[key] != service) begin
        tb_error($sformatf("%s to agent %0d reuses home_txn %0d while its CompAck for line %0h is outstanding", what, node,
                           home_txn, ack_map[key].line));
      end
      ack_map[key] = service;
    endfunction

    // Round robin: no agent after the one granted last and before this one
    // may have been owed a grant for longer than a grant takes to leave
    static function void check_grant_order(int agent);
      if (last_granted >= 0) begin
        for (int step = 1; step < int'(cfg.NumAgents); step++) begin
          int other = (last_granted + step) % int'(cfg.NumAgents);
          if (other == agent) break;
          if (grants_owed.exists(other) && grants_owed[other].size() != 0
              && grants_owed[other][0] + GrantOrderSlack <= cycle) begin
            tb_error($sformatf("PCrdGrant to agent %0d after agent %0d passes over agent %0d, owed one since cycle %0d",
                               agent, last_granted, other, grants_owed[other][0]));
            break;
          end
        end
        grant_order_checks++;
      end
      last_granted = agent;
    endfunction

    static function bit agent_leaving(int agent, line_t line);
      longint key = agent_line_key(agent, line);
      return agent_line_op.exists(key) && agent_line_op[key] inside {ReqEvict, ReqWriteBackFull};
    endfunction

    // Completion bound of the specification, from the latencies seen so far
    static function longint bound_for(int unsigned ahead);
      longint lm = memory_latency_max;
      longint ls = snoop_answer_max;
      longint lc = (grant_answer_max > credit_delay_max) ? grant_answer_max : credit_delay_max;
      return longint'(ahead + 1) * (3 * lm + 2 * ls + lc + 2 * longint'(cfg.NumAgents) + 512) + 4 * lm + 2 * ls
          + 4 * longint'(cfg.NumSets / cfg.NumBanks) + 4096;
    endfunction

    static function void check_bound(string what, longint start, longint finish, int unsigned ahead);
      longint took = finish - start;
      longint bound = bound_for(ahead);
      bound_checks++;
      if (took > max_completion) max_completion = took;
      tb_check(took <= bound, $sformatf("%s took %0d cycles with %0d ahead, bound %0d", what, took, ahead, bound));
    endfunction

    // Service bookkeeping
    static function ref_service new_service(ref_line record, line_t line, svc_kind_e kind);
      ref_service service = new(line, next_serial++);
      service.kind = kind;
      open_services++;
      if (record.services.size() != 0) begin
        ref_service last = record.services[$];
        if (last.kind == SvcBi) last.complete = 1'b1;
        else if (!last.complete) last.closed = 1'b1;
      end
      record.services.push_back(service);
      return service;
    endfunction

    static function bit snoop_allowed(req_op_e op, snp_op_e snoop);
      case (op)
        ReqReadShared: return snoop inside {SnpSharedFwd, SnpShared};
        ReqReadUnique, ReqCleanUnique: return snoop inside {SnpUniqueFwd, SnpUnique};
        ReqMakeUnique: return snoop == SnpMakeInvalid;
        ReqWriteBackFull: return snoop == SnpOnce && damage_possible;
        ReqEvict: return 1'b0;
        ReqIoRead: return snoop == SnpOnce;
        ReqIoWriteFull: return snoop == SnpMakeInvalid;
        ReqIoWritePart: return snoop == SnpUnique;
        default: return snoop == SnpUnique;
      endcase
    endfunction

    static function bit compatible(ref_service service, request_t request, int home_txn);
      if (service.kind != SvcUnknown) return 1'b0;
      if (service.write_causes.size() != 0 && !names_cause(service, request.id)) return 1'b0;
      if (home_txn >= 0 && service.home_txn >= 0 && service.home_txn != home_txn) return 1'b0;
      if (service.writes != 0 && !(is_atomic(request.op) || request.op inside {ReqIoWriteFull, ReqIoWritePart})) return 1'b0;
      if (service.reads != 0 && !(request.op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique, ReqIoRead}
                                  || is_atomic(request.op))) begin
        return 1'b0;
      end
      foreach (service.snoop_op[agent]) if (!snoop_allowed(request.op, service.snoop_op[agent])) return 1'b0;
      return 1'b1;
    endfunction

    // Attach a request to a service
    static function void claim(ref_service service, int id, int home_txn);
      service.kind = (requests[id].agent < 0) ? SvcIo : SvcAgent;
      service.request = id;
      if (home_txn >= 0) service.home_txn = home_txn;
      if (requests[id].status inside {ReqRetried, ReqBegun}) begin
        tb_error($sformatf("the slice answers %s, which it did not accept", request_text(id)));
      end
      if (requests[id].must_retry) begin
        tb_error($sformatf("%s is served after a later request of its line", request_text(id)));
        requests[id].must_retry = 1'b0;
      end
      if (requests[id].status != ReqDone) requests[id].status = ReqServed;
      if (service.writes != 0 && !service.write_settled) settle_write(service);

      // A held write that would join this service was an atomic's only if
      // it was this request's
      foreach (lines[service.line].services[index]) begin
        ref_service held = lines[service.line].services[index];
        if (held.join_target == service && !held.write_settled) begin
          if (names_cause(held, id)) begin
            void'(claim_write(held, id, home_txn));
            break;
          end
          leave_target(held);
          for (int cause = held.write_causes.size() - 1; cause >= 0; cause--) begin
            if (requests[held.write_causes[cause]].agent >= 0) held.write_causes.delete(cause);
          end
          causes_left(held);
        end
      end
    endfunction

    // The service of a request, found from its first response. A response that
    // may leave the slice after the next request of the line has started
    // (Comp I, I/O responses) takes the oldest service it fits, every other
    // response the latest. AtomicData is sent before its request completes,
    // so it must not take the older service of an I/O read still sending R.
    // A Comp or WbGrant never follows a memory read of its own request, so
    // it skips a service that has one, such as an I/O read whose R beats
    // are still on their way.
    static function ref_service identify(int id, int home_txn, bit may_lag, bit dataless = 1'b0);
      request_t request = requests[id];
      ref_line record = line_of(request.line);
      ref_service service;
      foreach (record.services[index]) begin
        if (record.services[index].request == id) return record.services[index];
      end

      // A memory write held open for this request. An I/O write is answered
      // only after its memory B, and when two held writes have theirs, the
      // ports allow either order, so the first whose bytes fit is taken.
      foreach (record.services[index]) begin
        ref_service held = record.services[index];
        if (held.request < 0 && !held.write_settled && names_cause(held, id)
            && (request.agent >= 0 || held.writes_done != 0)) begin
          if (service == null || (!write_fits(service, id) && write_fits(held, id))) service = held;
        end
      end
      if (service != null) return claim_write(service, id, home_txn);
      if (may_lag) begin
        foreach (record.services[index]) begin
          if (service == null && compatible(record.services[index], request, home_txn)) service = record.services[index];
        end
      end else if (record.services.size() != 0 && !record.services[$].closed
                   && compatible(record.services[$], request, home_txn)
                   && !(dataless && record.services[$].reads != 0)) begin
        service = record.services[$];
      end
      if (service == null) begin
        service = new_service(record, request.line, SvcAgent);
        service.started = -1;
      end
      claim(service, id, home_txn);
      return service;
    endfunction

    // Every snoop of one request has the same opcode and an agent of its own
    static function bit snoop_fits(ref_service service, int target, snp_op_e op);
      if (service.snooped[target]) return 1'b0;
      foreach (service.snoop_op[agent]) if (service.snoop_op[agent] != op) return 1'b0;
      return 1'b1;
    endfunction

    // Service for a snoop (target and op) or memory read of a line
    static function ref_service service_for(line_t line, int home_txn, bit is_bi, bit is_read, int target = 0,
                                            snp_op_e op = SnpOnce);
      ref_line record = line_of(line);
      ref_service last = (record.services.size() != 0) ? record.services[$] : null;
      if (last != null && !last.complete && !last.closed) begin
        if (is_bi) begin
          if (last.kind == SvcBi && last.home_txn == home_txn) return last;
        end else if (last.kind != SvcBi) begin
          if (is_read && last.reads == 0 && last.writes == 0) return last;

          // A request snoops before it reads memory, so a snoop after a read
          // belongs to the next request. An I/O read completes once its data
          // is in, and the next request may snoop before its R beats have
          // left. An all-present broadcast may follow a region-miss read, so
          // the old match stays while damage is possible.
          if (!is_read && last.writes == 0 && (last.reads == 0 || damage_possible)
              && (last.home_txn < 0 || last.home_txn == home_txn) && snoop_fits(last, target, op)) begin
            return last;
          end
        end
      end

      // A BI entry never runs beside a request that was looked up and is open
      if (is_bi) begin
        foreach (record.services[index]) begin
          if (record.services[index].kind inside {SvcAgent, SvcIo} && !record.services[index].complete) begin
            tb_error($sformatf("BI %0d of line %0h starts while %s is open", home_txn, line,
                               request_text(record.services[index].request)));
          end
        end
        foreach (record.queue[index]) begin
          if (requests[record.queue[index]].status == ReqAtPort) begin
            note_crossing("BI with a request waiting");
            break;
          end
        end
      end
      if (is_bi) note_released(line);
      next_service_began(record);
      return new_service(record, line, is_bi ? SvcBi : SvcUnknown);
    endfunction

    // Service for a memory write. The slice has one memory transaction of a
    // line open at a time, so the write belongs to the line's open service
    // unless that service already wrote or is a BI entry that was passed no
    // dirty data. After a memory read only an atomic writes, and an I/O read
    // is complete once its data is in, so when the open service read memory
    // and has no request yet, a whole-line write may be an atomic's in that
    // service or a full I/O write's in the next. It then gets a service of
    // its own that joins the open one if an atomic turns out to have made it.
    static function ref_service write_service(line_t line, longint issued, logic [LineBytes-1:0] strobes);
      ref_line record = line_of(line);
      ref_service last = (record.services.size() != 0) ? record.services[$] : null;
      ref_service service;
      ref_service target;
      if (last != null && !last.complete && !last.closed && last.writes == 0
          && (last.kind != SvcBi || last.pass_dirty != '0)) begin
        if (last.reads == 0) return last;
        if (last.request >= 0 && requests.exists(last.request) && is_atomic(requests[last.request].op)) return last;
        if (last.request < 0 && strobes == '1) begin
          if (!io_full_write_pending(line)) return last;
          target = last;
        end
      end
      next_service_began(record);
      service = new_service(record, line, SvcUnknown);
      service.started = issued;
      if (target != null) begin
        target.closed = 1'b0;
        service.join_target = target;
      end
      return service;
    endfunction

    static function bit io_full_write_pending(line_t line);
      if (!io_writes_pending.exists(line)) return 1'b0;
      foreach (io_writes_pending[line][index]) begin
        int id = io_writes_pending[line][index];
        if (requests.exists(id) && requests[id].op == ReqIoWriteFull && requests[id].status == ReqAtPort) return 1'b1;
      end
      return 1'b0;
    endfunction

    // A held write found to be an atomic's moves into the service it joins
    static function ref_service join_write(ref_service held);
      ref_service target = held.join_target;
      ref_line record = line_of(held.line);
      held.join_target = null;
      target.writes += held.writes;
      target.writes_done += held.writes_done;
      target.write_err = held.write_err;
      target.write_full = held.write_full;
      target.write_mask = held.write_mask;
      target.write_data = held.write_data;
      target.write_base = held.write_base;
      target.write_in_shadow = held.write_in_shadow;
      if (held.last_inbound > target.last_inbound) target.last_inbound = held.last_inbound;
      foreach (write_map[id]) if (write_map[id] == held) write_map[id] = target;
      foreach (record.services[index]) begin
        if (record.services[index] == held) begin
          record.services.delete(index);
          open_services--;
          break;
        end
      end
      return target;
    endfunction

    // A held write that is not an atomic's stays the next service
    static function void leave_target(ref_service held);
      if (!held.join_target.complete) held.join_target.closed = 1'b1;
      held.join_target = null;
    endfunction

    // Claim a held write for one of its causes
    static function ref_service claim_write(ref_service held, int id, int home_txn);
      ref_service service = held;
      held.write_causes.delete();
      if (held.join_target != null) begin
        if (requests[id].agent >= 0) service = join_write(held);
        else leave_target(held);
      end
      claim(service, id, home_txn);
      return service;
    endfunction

    // A snoop, memory read or memory write of a new service shows that the
    // line's earlier services have completed. An atomic completes only once
    // its AtomicData has left, so an atomic that has sent none by now did
    // not make an earlier write that is held open.
    static function void next_service_began(ref_line record);
      foreach (record.services[index]) begin
        ref_service service = record.services[index];
        if (service.request < 0 && !service.write_settled && service.write_causes.size() != 0) begin
          for (int cause = service.write_causes.size() - 1; cause >= 0; cause--) begin
            if (requests[service.write_causes[cause]].agent >= 0) service.write_causes.delete(cause);
          end
          causes_left(service);
        end
      end
    endfunction

    // A held write whose causes have narrowed to one is checked now
    static function void causes_left(ref_service service);
      if (service.write_causes.size() == 1) begin
        void'(claim_write(service, service.write_causes[0], -1));
      end else if (service.write_causes.size() == 0) begin
        tb_error($sformatf("memory write of line %0h: every request that could have made it made none or another",
                           service.line));
        service.write_settled = 1'b1;
      end
    endfunction

    static function bit service_done(ref_service service);
      if (service.snoops_open != 0 || service.reads != service.reads_done || service.writes != service.writes_done) begin
        return 1'b0;
      end
      case (service.kind)
        SvcAgent: begin
          case (service.grant)
            GrantNoneSeen: return service.forwarded != '0 && service.compack;
            GrantSeenCompData: return service.grant_flits == 2 && service.compack;
            GrantSeenComp: return service.grant_state == StI || service.compack;
            GrantSeenWbGrant: return service.wb_beats == 2 && service.writes_done != 0;
            default: return service.grant_err != RespOkay || service.writes_done != 0;
          endcase
        end
        SvcIo: return service.io_response;
        default: return 1'b0;
      endcase
    endfunction

    static function void progress(ref_service service);
      if (service.kind inside {SvcAgent, SvcIo} && !service.complete && service_done(service)) begin
        request_t request = requests[service.request];
        service.complete = 1'b1;

        // An agent request's bound is checked once its line's earlier
        // services are known, because an I/O burst accepted after it may
        // have been served ahead of it
        if (request.status != ReqDone) begin
          if (request.agent < 0) check_bound(request_text(service.request), request.accepted, cycle, request.ahead);
          requests[service.request].completed = cycle;
          requests[service.request].status = ReqDone;
        end
      end
      evaluate_line(service.line);
    endfunction

    // Checks, one service at a time in line order
    static function void evaluate_line(line_t line);
      ref_line record = line_of(line);
      while (record.services.size() != 0) begin
        ref_service service = record.services[0];
        if (service.kind == SvcUnknown || !service.complete) break;
        void'(record.services.pop_front());
        open_services--;
        if (service.started >= 0 && service.started <= record.inbound) begin
          tb_error($sformatf("line %0h: a service started in cycle %0d, before the previous one completed in cycle %0d",
                             line, service.started, record.inbound));
        end
        if (service.kind == SvcBi) evaluate_bi(record, service);
        else evaluate_request(record, service);
        if (service.last_inbound > record.inbound) record.inbound = service.last_inbound;
      end
      if (record.services.size() == 0 && record.queue.size() == 0 && record.dir.state == DirI
          && record.evicts_pending == '0 && record.memory_open == 0) begin
        lines.delete(line);
      end
    endfunction

    // Holders that may or may not still be listed: their Evict is in flight
    static function dir_t without(dir_t dir, agent_set_t optional, int unsigned choice);
      int position = 0;
      for (int agent = 0; agent < MaxAgents && position < 3; agent++) begin
        if (optional[agent]) begin
          if (choice[position]) dir = dir_remove(dir, agent);
          position++;
        end
      end
      return dir;
    endfunction

    static function void evaluate_request(ref_line record, ref_service service);
      request_t request = requests[service.request];
      agent_set_t optional;
      int unsigned choices;
      flow_t chosen;
      string first_problem = "";
      bit found = 1'b0;
      int position = -1;

      // Agent requests accepted ahead of an agent request must have been
      // retried. An I/O burst and an agent request of the line may be served
      // in either order, because each can wait in the slice while the other
      // enters.
      foreach (record.queue[index]) if (record.queue[index] == service.request) position = index;
      for (int index = 0; index < position && request.agent >= 0; index++) begin
        int other = record.queue[index];
        if (requests[other].status == ReqAtPort && requests[other].agent >= 0
            && !(requests[other].op inside {ReqEvict, ReqWriteBackFull})) begin
          requests[other].must_retry = 1'b1;
        end
      end

      // An I/O burst served ahead of agent requests accepted before it adds
      // one to each of their bounds
      for (int index = 0; index < position && request.agent < 0; index++) begin
        int other = record.queue[index];
        if (requests[other].agent >= 0 && requests[other].status != ReqRetried) requests[other].overtaken++;
      end
      if (position >= 0) record.queue.delete(position);
      if (request.agent >= 0 && request.completed >= 0) begin
        request = requests[service.request];
        check_bound(request_text(service.request), request.accepted, request.completed, request.ahead + request.overtaken);
        if (request.overtaken != 0) bound_checks_overtaken++;
      end
      if (request.op == ReqEvict && request.agent >= 0) record.evicts_pending[request.agent] = 1'b0;

      optional = record.evicts_pending & record.dir.holders;
      choices = 1 << (($countones(optional) > 3) ? 3 : $countones(optional));
      for (int unsigned choice = 0; choice < choices && !found; choice++) begin
        dir_t dir = without(record.dir, optional, choice);
        flow_t flow = expected_flow(dir, service, request);
        string problem = flow_mismatch(flow, service, request);
        if (problem == "") begin
          chosen = flow;
          found = 1'b1;
        end else if (choice == 0) begin
          first_problem = problem;
        end
        if (!found && damage_possible) begin
          flow = broadcast_flow(dir, service, request);
          if (flow_mismatch(flow, service, request) == "") begin
            chosen = flow;
            found = 1'b1;
          end
        end
      end

      services_checked++;
      if (request.agent < 0) io_checked++;
      if (!found) begin
        tb_error($sformatf("%s on directory %s:%s (seen: %s)", request_text(service.request), dir_text(record.dir),
                           first_problem, service.text()));
        return;
      end
      tb_pass();
      note_row(chosen.row);
      if (chosen.broadcast) broadcasts++;
      if (record.dir.state != DirI && chosen.after.state == DirI) note_released(service.line);
      record.dir = chosen.after;
      account_snoops(service, chosen.broadcast);
      class_served[req_class(request.op)]++;
      requests[service.request].evaluated = 1'b1;
      if (request.agent_done) retire(service.request);
    endfunction

    static function void evaluate_bi(ref_line record, ref_service service);
      agent_set_t optional = record.evicts_pending & record.dir.holders;
      int unsigned choices = 1 << (($countones(optional) > 3) ? 3 : $countones(optional));
      bit found = 1'b0;
      string problem = "";
      for (int unsigned choice = 0; choice < choices && !found; choice++) begin
        dir_t dir = without(record.dir, optional, choice);
        if (service.snooped == dir.holders && dir.holders != '0) found = 1'b1;
      end
      if (!found) problem = $sformatf(" snooped %s, directory lists %s;", agents_text(service.snooped),
                                      agents_text(record.dir.holders));
      foreach (service.snoop_op[agent]) begin
        if (service.snoop_op[agent] != SnpUnique) problem = {problem, $sformatf(" agent %0d got %s;", agent,
                                                                                service.snoop_op[agent].name())};
      end
      if (service.reads != 0) problem = {problem, " memory read;"};
      if (service.writes != ((service.pass_dirty != '0) ? 1 : 0)) begin
        problem = {problem, $sformatf(" %0d memory writes with dirty data from %s;", service.writes,
                                      agents_text(service.pass_dirty))};
      end
      if (service.snoops_open != 0 || service.writes != service.writes_done) problem = {problem, " not complete;"};
      bi_checked++;
      if (problem != "") begin
        tb_error($sformatf("BI %0d of line %0h on directory %s:%s", service.home_txn, service.line,
                           dir_text(record.dir), problem));
      end else begin
        tb_pass();
        note_row("BI");
      end
      record.dir = DirEmpty;
      account_snoops(service, 1'b0);
    endfunction

    // Snoops to agents that held nothing and had no Evict or WriteBackFull
    // in flight. Full-map must have none outside error broadcasts.
    static function void account_snoops(ref_service service, bit broadcast);
      if (broadcast) broadcast_nonholder_snoops += $countones(service.nonholder);
      if (broadcast || service.nonholder == '0) return;
      inaccurate_snoops += $countones(service.nonholder);
      if (!cfg.PointerDir) begin
        tb_error($sformatf("line %0h: snoops to agents %s, which held nothing", service.line,
                           agents_text(service.nonholder)));
      end
    endfunction

    // Agent calls
    static function void ref_begin(int agent, int txn, req_op_e op, line_t line, logic [5:0] offset, logic wide,
                                   logic sgn, logic [63:0] operand, logic [63:0] compare);
      int key = agent_key(agent, txn);
      longint line_key = agent_line_key(agent, line);
      if (current_request.exists(key) && requests.exists(current_request[key])
          && requests[current_request[key]].status == ReqRetried) begin
        requests[current_request[key]].status = ReqBegun;
        return;
      end
      if (current_request.exists(key) && requests.exists(current_request[key])
          && !requests[current_request[key]].agent_done) begin
        tb_error($sformatf("agent %0d reuses txn %0d while %s is open", agent, txn, request_text(current_request[key])));
      end
      current_request[key] = next_request_id;
      requests[next_request_id] = '{id: next_request_id, agent: agent, txn: txn, op: op, line: line, offset: offset,
                                    wide: wide, sgn: sgn, operand: operand, compare: compare, status: ReqBegun,
                                    accepted: -1, completed: -1, finished: -1, old_value: '0, io_port: -1, io_burst: -1,
                                    default: '0};
      if (op == ReqEvict) line_of(line).evicts_pending[agent] = 1'b1;
      next_request_id++;
      if (agent_line_op.exists(line_key)) begin
        tb_error($sformatf("agent %0d has two requests for line %0h", agent, line));
      end
      agent_line_op[line_key] = op;
    endfunction

    static function void ref_retry(int agent, int txn);
    endfunction

    static function void ref_complete(int agent, int txn, line_state_e state);
      int key = agent_key(agent, txn);
      if (!current_request.exists(key) || !requests.exists(current_request[key])) return;
      requests[current_request[key]].agent_done = 1'b1;
      requests[current_request[key]].finished = cycle;
      agent_line_op.delete(agent_line_key(agent, requests[current_request[key]].line));
      if (requests[current_request[key]].evaluated) retire(current_request[key]);
    endfunction

    // The agent's own time from acceptance to completion, kept by the count
    // of its bound for the end-of-test check
    static function void note_duration(int id);
      request_t request = requests[id];
      if (request.agent >= 0 && request.accepted >= 0 && request.finished >= 0) begin
        int unsigned ahead = request.ahead + request.overtaken;
        longint duration = request.finished - request.accepted;
        if (!max_duration_by_ahead.exists(ahead) || duration > max_duration_by_ahead[ahead]) begin
          max_duration_by_ahead[ahead] = duration;
        end
      end
    endfunction

    static function void retire(int id);
      note_duration(id);
      requests.delete(id);
    endfunction

    static function bit ref_read_check(int agent, line_t line, line_data_t data);
      line_data_t expected = value_of(line);
      if (data === expected) begin
        tb_pass();
        return 1'b1;
      end
      tb_error($sformatf("agent %0d read line %0h: %s%s", agent, line, first_word_difference(data, expected),
                         version_hint(line, data)));
      return 1'b0;
    endfunction

    static function void ref_store(int agent, line_t line, line_data_t data);
      shadow_write(line, data, $sformatf("a store of agent %0d", agent));
    endfunction

    static function bit ref_atomic_check(int agent, int txn, logic [63:0] old_value);
      int key = agent_key(agent, txn);
      int id = current_request.exists(key) ? current_request[key] : -1;
      if (id < 0 || !requests.exists(id) || !requests[id].applied) begin
        tb_error($sformatf("agent %0d txn %0d: AtomicData that the model never saw applied", agent, txn));
        return 1'b0;
      end
      tb_check(old_value === requests[id].old_value, $sformatf("agent %0d txn %0d: atomic returned %016h, line held %016h",
                                                               agent, txn, old_value, requests[id].old_value));
      return old_value === requests[id].old_value;
    endfunction

    static function void ref_snoop(int agent, int home_txn, snp_op_e op, line_t line, line_state_e state_before,
                                   line_state_e state_after, logic data_to_home, logic dirty, logic forwarded);
      int key = node_key(agent, home_txn);
      longint line_key = agent_line_key(agent, line);
      snoops_seen++;
      if (agent_line_op.exists(line_key) && agent_line_op[line_key] inside {ReqEvict, ReqWriteBackFull}) begin
        note_crossing($sformatf("%s %s", agent_line_op[line_key].name(), op.name()));
      end
      if (state_before == StI && !agent_leaving(agent, line) && snoop_map.exists(key)) begin
        snoop_map[key].nonholder[agent] = 1'b1;
      end
    endfunction

    static function void ref_agent_drop(int agent);
    endfunction

    // Reset: every transaction is lost and memory is the reference again
    static function void ref_reset();

      // Requests that completed with an earlier service of their line still
      // unknown are checked with the overtaking bursts seen so far
      foreach (requests[id]) begin
        if (requests[id].agent >= 0 && !requests[id].evaluated) begin
          if (requests[id].completed >= 0) begin
            check_bound(request_text(id), requests[id].accepted, requests[id].completed,
                        requests[id].ahead + requests[id].overtaken);
          end
          note_duration(id);
        end
      end
      requests.delete();
      current_request.delete();
      lines.delete();
      open_services = 0;
      versions.delete();
      snoop_map.delete();
      ack_map.delete();
      read_map.delete();
      write_map.delete();
      write_line.delete();
      write_issued.delete();
      read_beats.delete();
      read_resp.delete();
      write_order.delete();
      write_beat = 0;
      agent_line_op.delete();
      grants_owed.delete();
      grants_ahead.delete();
      credits_sent.delete();
      retries_pending = 0;
      last_granted = -1;
      damage_possible = 1'b0;
      io_reset();
    endfunction

    static function void ref_set_line(line_t line, line_data_t data);
      versions[line].delete();
      versions[line].push_back('{data: data, written: cycle, why: "memory at reset"});
    endfunction

    // REQ port
    static function void ref_port_req(req_flit_t flit);
      int key = agent_key(flit.src, flit.txn);
      int id;
      ref_line record;
      int unsigned queued_ahead = 0;
      if (!current_request.exists(key) || !requests.exists(current_request[key])
          || requests[current_request[key]].status != ReqBegun) begin
        tb_error($sformatf("REQ flit from agent %0d txn %0d that the agent never began", flit.src, flit.txn));
        return;
      end
      id = current_request[key];
      record = line_of(requests[id].line);
      if (addr_line(flit.addr) != requests[id].line || flit.op != requests[id].op) begin
        tb_error($sformatf("REQ flit of agent %0d txn %0d does not match its request", flit.src, flit.txn));
      end

      // Agent requests that may wait in the queue ahead of this one
      foreach (requests[other]) begin
        queued_ahead += (other != id && requests[other].agent >= 0 && requests[other].status == ReqAtPort);
      end
      requests[id].retriable = 1'b0;
      if (flit.allow_retry) begin
        requests[id].queue_waiting = queued_ahead + retries_pending;
        requests[id].queue_room = requests[id].queue_waiting < cfg.ReqQueueDepth;
        requests[id].retriable = !requests[id].queue_room;
      end else if (retries_pending == 0 || !credits_sent.exists(int'(flit.src)) || credits_sent[int'(flit.src)].size() == 0) begin
        tb_error($sformatf("resend of %s with no PCrdGrant outstanding", request_text(id)));
      end else begin
        retries_pending--;
        if (cycle - credits_sent[int'(flit.src)][0] > grant_answer_max) grant_answer_max = cycle - credits_sent[int'(flit.src)][0];
        void'(credits_sent[int'(flit.src)].pop_front());
      end
      requests[id].status = ReqAtPort;
      requests[id].accepted = cycle;
      requests[id].ahead = queued_ahead;
      requests[id].overtaken = 0;
      foreach (record.queue[index]) begin
        if (requests[record.queue[index]].status inside {ReqAtPort, ReqServed}) requests[id].ahead++;
      end
      foreach (record.services[index]) begin
        if (record.services[index].kind == SvcBi && !record.services[index].complete) requests[id].ahead++;
      end
      record.queue.push_back(id);
      requests_accepted++;
    endfunction

    // SNP port
    static function void ref_port_snp(snp_flit_t flit);
      line_t line = addr_line(flit.addr);
      int key = node_key(flit.tgt, flit.home_txn);
      bit is_bi = flit.home_txn >= BiTxnBase;
      bit forward = flit.op inside {SnpSharedFwd, SnpUniqueFwd};
      ref_service service;

      if (flit.addr[LineOffW-1:0] != '0 || flit.addr[LineOffW+:SliceIdW] != slice_id[SliceIdW-1:0]) begin
        tb_error($sformatf("snoop address %0h is not {line, slice_id, 0}", flit.addr));
      end
      if (flit.tgt >= cfg.NumAgents) tb_error($sformatf("snoop to agent %0d, which does not exist", flit.tgt));
      if (is_bi && flit.home_txn >= BiTxnBase + cfg.BiEntries) tb_error($sformatf("snoop home_txn %0d", flit.home_txn));
      if (!is_bi && flit.home_txn >= cfg.PocEntries) tb_error($sformatf("snoop home_txn %0d", flit.home_txn));
      if (snoop_map.exists(key)) begin
        tb_error($sformatf("second snoop to agent %0d with home_txn %0d while the first is open", flit.tgt,
                           flit.home_txn));
      end
      foreach (snoop_map[other]) begin
        if (snoop_map[other].line == line && other / NodeKeySpan == int'(flit.tgt)) begin
          tb_error($sformatf("agent %0d gets a second snoop for line %0h while one is open", flit.tgt, line));
        end
      end

      // A forwarding snoop names the requester
      service = service_for(line, flit.home_txn, is_bi, 1'b0, int'(flit.tgt), flit.op);
      if (forward) begin
        int requester_key = agent_key(flit.fwd_tgt, flit.fwd_txn);
        int id = current_request.exists(requester_key) ? current_request[requester_key] : -1;
        if (id < 0 || !requests.exists(id) || requests[id].line != line) begin
          tb_error($sformatf("%s for line %0h forwards to agent %0d txn %0d, which has no request for it",
                             flit.op.name(), line, flit.fwd_tgt, flit.fwd_txn));
        end else if (service.request != id) begin
          if (compatible(service, requests[id], flit.home_txn)) claim(service, id, flit.home_txn);
          else service = identify(id, flit.home_txn, 1'b0);
          ack_map[node_key(flit.fwd_tgt, flit.home_txn)] = service;
        end
      end

      if (!is_bi) check_txn_free(int'(flit.home_txn), service, line, $sformatf("%s to agent %0d", flit.op.name(), flit.tgt));
      if (service.snooped[flit.tgt]) begin
        tb_error($sformatf("line %0h: agent %0d snooped twice by one request", line, flit.tgt));
      end
      service.home_txn = flit.home_txn;
      service.snooped[flit.tgt] = 1'b1;
      service.snoop_op[flit.tgt] = flit.op;
      service.fwd_tgt[flit.tgt] = flit.fwd_tgt;
      service.fwd_txn[flit.tgt] = flit.fwd_txn;
      service.snoops_open++;
      snoop_map[key] = service;
    endfunction

    // Answers to snoops, CompAcks and writeback data
    static function void snoop_answered(int key, line_state_e state, bit data, bit dirty, bit fwded);
      ref_service service = snoop_map[key];
      int agent = key / NodeKeySpan;
      snoop_map.delete(key);
      service.answered[agent] = 1'b1;
      service.answer_state[agent] = state;
      service.with_data[agent] = data;
      service.pass_dirty[agent] = dirty;
      service.forwarded[agent] = fwded;
      service.snoops_open--;
      service.last_inbound = cycle;
      progress(service);
    endfunction

    static function void ref_port_rsp_in(rsp_flit_t flit);
      int key = node_key(flit.node, flit.home_txn);
      case (flit.op)
        RspSnpResp: begin
          if (!snoop_map.exists(key)) begin
            tb_error($sformatf("SnpResp from agent %0d home_txn %0d with no snoop open", flit.node, flit.home_txn));
          end else begin
            if (flit.fwded && !(snoop_map[key].snoop_op[flit.node] inside {SnpSharedFwd, SnpUniqueFwd})) begin
              tb_error($sformatf("SnpResp fwded from agent %0d to a snoop that does not forward", flit.node));
            end

            // Nothing was forwarded, so no CompAck will come on the snoop's
            // number, and its entry may hand off before the home's grant
            if (!flit.fwded && snoop_map[key].snoop_op[flit.node] inside {SnpSharedFwd, SnpUniqueFwd}) begin
              int forward_key = node_key(snoop_map[key].fwd_tgt[flit.node], flit.home_txn);
              if (ack_map.exists(forward_key) && ack_map[forward_key] == snoop_map[key]) ack_map.delete(forward_key);
            end
            snoop_answered(key, flit.state, 1'b0, 1'b0, flit.fwded);
          end
        end
        RspCompAck: begin
          if (!ack_map.exists(key)) begin
            tb_error($sformatf("CompAck from agent %0d home_txn %0d that nothing asked for", flit.node, flit.home_txn));
          end else begin
            ref_service service = ack_map[key];
            ack_map.delete(key);
            service.compack = 1'b1;
            service.last_inbound = cycle;
            progress(service);
          end
        end
        default: tb_error($sformatf("RSP-in opcode %s from agent %0d", flit.op.name(), flit.node));
      endcase
    endfunction

    static function void ref_port_dat_in(dat_flit_t flit);
      int key = node_key(flit.node, flit.home_txn);
      case (flit.op)
        DatSnpRespData: begin
          if (!snoop_map.exists(key)) begin
            tb_error($sformatf("SnpRespData from agent %0d home_txn %0d with no snoop open", flit.node, flit.home_txn));
            return;
          end
          if (!snoop_map[key].data_beats.exists(int'(flit.node))) snoop_map[key].data_beats[int'(flit.node)] = 0;
          snoop_map[key].data_beats[int'(flit.node)]++;
          if (snoop_map[key].data_beats[int'(flit.node)] == 2) begin
            snoop_answered(key, flit.state, 1'b1, flit.pass_dirty, 1'b0);
          end
        end
        DatWbData: begin
          int request_key = agent_key(flit.node, flit.txn);
          ref_service service;
          if (!current_request.exists(request_key) || !requests.exists(current_request[request_key])) begin
            tb_error($sformatf("WbData from agent %0d txn %0d, which has no WriteBackFull", flit.node, flit.txn));
            return;
          end
          service = identify(current_request[request_key], -1, 1'b0);
          if (service.grant != GrantSeenWbGrant) begin
            tb_error($sformatf("WbData from agent %0d txn %0d before its WbGrant", flit.node, flit.txn));
          end else if (int'(flit.home_txn) != service.grant_home_txn) begin
            tb_error($sformatf("WbData from agent %0d carries home_txn %0d, WbGrant gave %0d", flit.node,
                               flit.home_txn, service.grant_home_txn));
          end
          service.wb_beats++;
          service.last_inbound = cycle;
          progress(service);
        end
        default: tb_error($sformatf("DAT-in opcode %s from agent %0d", flit.op.name(), flit.node));
      endcase
    endfunction

    // Responses to requesters
    static function int responder(int node, int txn, string what);
      int key = agent_key(node, txn);
      if (!current_request.exists(key) || !requests.exists(current_request[key])) begin
        tb_error($sformatf("%s to agent %0d txn %0d, which has no request", what, node, txn));
        return -1;
      end
      return current_request[key];
    endfunction

    static function void ref_port_rsp_out(rsp_flit_t flit);
      int id;
      ref_service service;
      if (flit.err != RespOkay) tb_error($sformatf("RSP-out %s with err %0d", flit.op.name(), flit.err));
      case (flit.op)
        RspRetryAck: begin
          id = responder(flit.node, flit.txn, "RetryAck");
          if (id < 0) return;
          retries_seen++;
          if (requests[id].status != ReqAtPort) begin
            tb_error($sformatf("RetryAck for %s, which the slice %s", request_text(id),
                               (requests[id].status inside {ReqServed, ReqDone}) ? "served" : "never saw"));
          end else begin
            ref_line record = line_of(requests[id].line);
            foreach (record.queue[index]) begin
              if (record.queue[index] == id) begin
                record.queue.delete(index);
                break;
              end
            end
          end
          queue_rule_checks++;
          if (requests[id].queue_room) begin
            tb_error($sformatf("RetryAck for %s, accepted with at most %0d of %0d queue slots waiting or held for a grant",
                               request_text(id), requests[id].queue_waiting, cfg.ReqQueueDepth));
          end
          requests[id].status = ReqRetried;
          requests[id].must_retry = 1'b0;
          retries_pending++;
          grants_owed[int'(flit.node)].push_back(cycle);
          grants_ahead[int'(flit.node)].push_back(2 * grants_owed[int'(flit.node)].size() * cfg.NumAgents);
        end
        RspPCrdGrant: begin
          grants_seen++;
          if (!grants_owed.exists(int'(flit.node)) || grants_owed[int'(flit.node)].size() == 0) begin
            tb_error($sformatf("PCrdGrant to agent %0d, which is owed none", flit.node));
          end else begin
            check_grant_order(int'(flit.node));
            check_bound($sformatf("PCrdGrant to agent %0d", flit.node), grants_owed[int'(flit.node)].pop_front(), cycle,
                        grants_ahead[int'(flit.node)].pop_front());
            credits_sent[int'(flit.node)].push_back(cycle);
          end
        end
        RspComp, RspWbGrant: begin
          id = responder(flit.node, flit.txn, flit.op.name());
          if (id < 0) return;
          service = identify(id, (flit.op == RspComp) ? grant_entry(int'(flit.home_txn)) : -1,
                             flit.op == RspComp && flit.state == StI, 1'b1);
          if (service.grant != GrantNoneSeen) begin
            tb_error($sformatf("%s for %s, which was already answered", flit.op.name(), request_text(id)));
          end
          if (flit.op == RspComp && !(flit.state inside {StI, StUC, StUD})) begin
            tb_error($sformatf("Comp with state %s", state_name(flit.state)));
          end
          service.grant = (flit.op == RspComp) ? GrantSeenComp : GrantSeenWbGrant;
          service.grant_state = flit.state;
          service.grant_home_txn = flit.home_txn;
          if (flit.op == RspWbGrant && flit.home_txn >= cfg.BufLines) begin
            tb_error($sformatf("WbGrant home_txn %0d is not a buffer line", flit.home_txn));
          end
          if (flit.op == RspComp && flit.state != StI) expect_compack(int'(flit.node), int'(flit.home_txn), service, "Comp");
          if (service.snoops_open != 0) begin
            tb_error($sformatf("%s for %s before every snoop answer", flit.op.name(), request_text(id)));
          end
          progress(service);
        end
        default: tb_error($sformatf("RSP-out opcode %s", flit.op.name()));
      endcase
    endfunction

    static function void ref_port_dat_out(dat_flit_t flit);
      int id = responder(flit.node, flit.txn, flit.op.name());
      ref_service service;
      if (id < 0) return;
      case (flit.op)
        DatCompData: begin
          service = identify(id, grant_entry(int'(flit.home_txn)), 1'b0);
          if (service.grant == GrantNoneSeen) begin
            service.grant = GrantSeenCompData;
            service.grant_state = flit.state;
            service.grant_err = flit.err;
            service.grant_home_txn = flit.home_txn;
            expect_compack(int'(flit.node), int'(flit.home_txn), service, "CompData");
            if (service.snoops_open != 0) tb_error($sformatf("CompData for %s before every snoop answer", request_text(id)));
          end else if (service.grant != GrantSeenCompData || service.grant_flits >= 2 || flit.state != service.grant_state
                       || flit.err != service.grant_err || int'(flit.home_txn) != service.grant_home_txn) begin
            tb_error($sformatf("CompData flit %0d for %s does not follow its first", service.grant_flits, request_text(id)));
          end
          if (flit.beat != 1'(service.grant_flits)) begin
            tb_error($sformatf("CompData for %s: beat %0d out of order", request_text(id), flit.beat));
          end
          service.grant_flits++;
          progress(service);
        end
        DatAtomicData: begin
          logic [63:0] old_value;
          service = identify(id, flit.home_txn, 1'b0);
          if (service.grant != GrantNoneSeen) tb_error($sformatf("second AtomicData for %s", request_text(id)));
          service.grant = GrantSeenAtomic;
          service.grant_state = flit.state;
          service.grant_err = flit.err;
          service.grant_home_txn = flit.home_txn;
          service.grant_flits = 1;
          if (flit.beat != 1'b0 || flit.state != StI) begin
            tb_error($sformatf("AtomicData for %s with beat %0d state %s", request_text(id), flit.beat,
                               state_name(flit.state)));
          end
          if (flit.err == RespOkay) begin
            if (!requests[id].applied) apply_atomic(id);
            old_value = requests[id].old_value;
            tb_check(flit.data[63:0] === old_value && flit.data[FlitW-1:64] == '0,
                     $sformatf("AtomicData for %s carries %016h, the line held %016h", request_text(id),
                               flit.data[63:0], old_value));
          end else begin

            // A failed read still returns the value read, which is memory's
            // because no dirty data was passed
            old_value = atomic_old_value(value_of(requests[id].line), requests[id].offset, requests[id].wide);
            tb_check(flit.data[63:0] === old_value && flit.data[FlitW-1:64] == '0,
                     $sformatf("AtomicData with err %0d for %s carries %016h, memory held %016h", flit.err,
                               request_text(id), flit.data[63:0], old_value));
            requests[id].applied = 1'b1;
            requests[id].old_value = flit.data[63:0];
          end
          if (service.snoops_open != 0) tb_error($sformatf("AtomicData for %s before every snoop answer", request_text(id)));
          progress(service);
        end
        default: tb_error($sformatf("DAT-out opcode %s", flit.op.name()));
      endcase
    endfunction

    static function void apply_atomic(int id);
      request_t request = requests[id];
      line_data_t data = value_of(request.line);
      requests[id].old_value = atomic_old_value(data, request.offset, request.wide);
      requests[id].line_before = data;
      requests[id].applied = 1'b1;
      shadow_write(request.line, atomic_apply(data, request.op, request.offset, request.wide, request.sgn,
                                              request.operand, request.compare), request_text(id));
      atomics_applied++;
    endfunction

    // Memory port
    static function void check_ax(string channel, mem_ax_t ax);
      tb_check(ax.len == 8'd1 && ax.size == 3'd5 && ax.burst == 2'b01 && ax.lock == 1'b0 && ax.cache == 4'b0011
               && ax.prot == '0 && ax.qos == '0 && ax.addr[LineOffW-1:0] == '0
               && ax.addr[LineOffW+:SliceIdW] == slice_id[SliceIdW-1:0] && ax.id < cfg.BufLines,
               $sformatf("memory %s id %0d addr %0h len %0d size %0d burst %0d lock %0d cache %0h prot %0d qos %0d",
                         channel, ax.id, ax.addr, ax.len, ax.size, ax.burst, ax.lock, ax.cache, ax.prot, ax.qos));
      if (read_map.exists(int'(ax.id)) || write_line.exists(int'(ax.id))) begin
        tb_error($sformatf("memory %s reuses id %0d while it is outstanding", channel, ax.id));
      end
    endfunction

    static function void memory_opened(line_t line);
      ref_line record = line_of(line);
      record.memory_open++;
      if (record.memory_open > 1) tb_error($sformatf("two memory transactions open for line %0h", line));
    endfunction

    static function void memory_closed(line_t line);
      ref_line record = line_of(line);
      record.memory_open--;
    endfunction

    static function void ref_port_mem_ar(mem_ax_t ax);
      line_t line = addr_line(ax.addr);
      ref_service service;
      check_ax("AR", ax);
      service = service_for(line, -1, 1'b0, 1'b1);
      service.reads++;
      read_map[int'(ax.id)] = service;
      read_beats[int'(ax.id)] = 0;
      read_resp[int'(ax.id)] = RespOkay;
      memory_opened(line);
      if (read_map.size() > cfg.MaxReads) tb_error($sformatf("%0d memory reads outstanding", read_map.size()));
    endfunction

    static function void ref_port_mem_r(mem_r_t beat);
      int id = int'(beat.id);
      ref_service service;
      if (!read_map.exists(id)) begin
        tb_error($sformatf("memory R beat on id %0d with no read open", id));
        return;
      end
      service = read_map[id];
      read_beats[id]++;
      if (beat.resp > read_resp[id]) read_resp[id] = beat.resp;
      if (beat.last != (read_beats[id] == 2)) tb_error($sformatf("memory R id %0d: RLAST on beat %0d", id, read_beats[id]));
      if (read_beats[id] == 2) begin
        service.read_err = read_resp[id];
        service.reads_done++;
        service.last_inbound = cycle;
        read_map.delete(id);
        memory_closed(service.line);
        progress(service);
      end
    endfunction

    // A write joins its service when its data is in (see write_service)
    static function void ref_port_mem_aw(mem_ax_t ax);
      line_t line = addr_line(ax.addr);
      check_ax("AW", ax);
      write_line[int'(ax.id)] = line;
      write_issued[int'(ax.id)] = cycle;
      write_order.push_back(int'(ax.id));
      memory_opened(line);
      if (write_line.size() > cfg.MaxWrites) tb_error($sformatf("%0d memory writes outstanding", write_line.size()));
    endfunction

    static function void ref_port_mem_w(mem_w_t beat);
      ref_service service;
      int id;
      if (write_order.size() == 0) begin
        tb_error("memory W beat ahead of its AW");
        return;
      end
      write_data[write_beat*FlitW+:FlitW] = beat.data;
      write_strobes[write_beat*FlitBytes+:FlitBytes] = beat.strb;
      write_beat++;
      if (beat.last != (write_beat == 2)) tb_error($sformatf("memory W: WLAST on beat %0d", write_beat));
      if (write_beat < 2) return;
      write_beat = 0;
      id = write_order.pop_front();
      service = write_service(write_line[id], write_issued[id], write_strobes);
      service.writes++;
      service.write_full = (write_strobes == '1);
      service.write_mask = write_strobes;
      service.write_data = write_data;
      service.write_base = value_of(write_line[id]);
      write_map[id] = service;
      attribute_write(service);
    endfunction

    static function void ref_port_mem_b(mem_b_t response);
      int id = int'(response.id);
      ref_service service;
      if (!write_line.exists(id)) begin
        tb_error($sformatf("memory B on id %0d with no write open", id));
        return;
      end
      if (!write_map.exists(id)) begin
        tb_error($sformatf("memory B on id %0d before its W", id));
        return;
      end
      service = write_map[id];
      write_map.delete(id);
      write_line.delete(id);
      write_issued.delete(id);
      service.write_err = response.resp;
      service.writes_done++;
      service.last_inbound = cycle;
      memory_closed(service.line);
      progress(service);
    endfunction

    // Writes of one line reach memory one at a time in the order their
    // services run. A write names its request only when that service already
    // has one (a WbGrant, an AtomicData sent first, a BI entry's snoops).
    // Otherwise the requests that may be served next are the oldest agent
    // request of the line and the oldest write of each I/O port, and those
    // whose flow fits the service's snoops, reads and strobes are its causes.
    // With one cause left its bytes are checked at once. With more, each order
    // is allowed, so the write stays open until the AtomicData or B response
    // of one of them names it and is then checked against the line as it was
    // before the write.
    static function void attribute_write(ref_service service);
      int causes[$];
      memory_writes_checked++;
      if (service.kind == SvcBi) begin
        check_write_bytes(service, "a BI entry", service.write_base, '1);
        service.write_settled = 1'b1;
        return;
      end
      if (service.request >= 0) begin
        settle_write(service);
        return;
      end
      write_causes(service, causes);
      if (causes.size() == 0) begin
        tb_error($sformatf("memory write of line %0h with strobes %016h, which no request of the line can have made now (%s)",
                           service.line, service.write_mask, service.text()));
        service.write_settled = 1'b1;
        return;
      end
      if (causes.size() == 1) begin
        void'(claim_write(service, causes[0], -1));
        return;
      end

      // Hold the write open, with memory's new value in the shadow
      service.write_causes = causes;
      writes_held_open++;
      begin
        line_data_t mask = byte_mask(service.write_mask);
        bit fits = 1'b0;
        string names = "";
        foreach (causes[index]) begin
          if (write_fits(service, causes[index])) fits = 1'b1;
          names = {names, (names == "") ? "" : " or ", request_text(causes[index])};
        end
        if (!fits) begin
          tb_error($sformatf("memory write of line %0h with strobes %016h fits none of %s: %s", service.line,
                             service.write_mask, names, version_hint(service.line, service.write_data)));
        end
        shadow_write(service.line, (service.write_data & mask) | (service.write_base & ~mask), {"a write of ", names});
        service.write_in_shadow = 1'b1;
      end
    endfunction

    static function bit write_fits(ref_service service, int id);
      line_data_t mask = byte_mask(service.write_mask);
      line_data_t after;
      logic [LineBytes-1:0] strobes;
      return write_expected(service, id, after, strobes) && strobes == service.write_mask
          && (service.write_data & mask) === (after & mask);
    endfunction

    static function bit names_cause(ref_service service, int id);
      foreach (service.write_causes[index]) if (service.write_causes[index] == id) return 1'b1;
      return 1'b0;
    endfunction

    // Other writes of the line that are held open and may be this request's
    static function int open_writes_naming(line_t line, ref_service service, int port, bit agent);
      int count = 0;
      foreach (lines[line].services[index]) begin
        ref_service other = lines[line].services[index];
        bit names = 1'b0;
        if (other == service || other.write_settled || other.request >= 0) continue;
        foreach (other.write_causes[cause]) begin
          request_t request = requests[other.write_causes[cause]];
          if (agent ? (request.agent >= 0) : (request.agent < 0 && request.io_port == port)) names = 1'b1;
        end
        count += names;
      end
      return count;
    endfunction

    static function void write_causes_push(ref int causes[$], ref_service service, int id);
      line_data_t after;
      logic [LineBytes-1:0] strobes;
      request_t request = requests[id];
      ref_service flow = (request.agent >= 0 && service.join_target != null) ? service.join_target : service;
      if (!compatible(flow, request, -1) || !write_expected(service, id, after, strobes)) return;
      if (strobes != service.write_mask) return;
      if (is_atomic(request.op) && (flow.reads != 0 ? flow.read_err != RespOkay : flow.pass_dirty == '0)) return;
      causes.push_back(id);
    endfunction

    static function void write_causes(ref_service service, ref int causes[$]);
      ref_line record = line_of(service.line);
      int unsigned room;

      // Agent requests in the order they were accepted. An Evict or a stale
      // WriteBackFull may have been served with its Comp I still to come,
      // and a request that may yet get RetryAck has no place.
      room = 1 + open_writes_naming(service.line, service, -1, 1'b1);
      foreach (record.queue[index]) begin
        request_t request = requests[record.queue[index]];
        if (room == 0) break;
        if (request.agent < 0 || request.status != ReqAtPort || request.op inside {ReqEvict, ReqWriteBackFull}) continue;
        if (is_atomic(request.op)) write_causes_push(causes, service, request.id);
        if (!request.retriable) room--;
      end

      // I/O writes of each port in AW order
      for (int port = 0; port < 2; port++) begin
        room = 1 + open_writes_naming(service.line, service, port, 1'b0);
        if (io_writes_pending.exists(service.line)) begin
          foreach (io_writes_pending[service.line][index]) begin
            int id = io_writes_pending[service.line][index];
            if (room != 0 && requests.exists(id) && requests[id].io_port == port && requests[id].status == ReqAtPort) begin
              write_causes_push(causes, service, id);
              room--;
            end
          end
        end
      end
    endfunction

    // The line and strobes a request's memory write must have, from the line
    // before the write and the service's snoop answers. Zero for a request
    // that writes no memory.
    static function bit write_expected(ref_service service, int id, output line_data_t after,
                                       output logic [LineBytes-1:0] strobes);
      request_t request = requests[id];
      after = service.write_base;
      strobes = '1;
      case (request.op)
        ReqWriteBackFull: return 1'b1;
        ReqIoWriteFull: after = io_merge(service.write_base, id);
        ReqIoWritePart: begin
          after = io_merge(service.write_base, id);
          if (service.pass_dirty == '0) strobes = io_write_mask[id];
        end
        default: begin
          if (!is_atomic(request.op)) return 1'b0;
          if (request.applied) after = request.line_before;
          after = atomic_apply(after, request.op, request.offset, request.wide, request.sgn, request.operand,
                               request.compare);
        end
      endcase
      return 1'b1;
    endfunction

    static function void check_write_bytes(ref_service service, string what, line_data_t after,
                                           logic [LineBytes-1:0] strobes);
      line_data_t mask = byte_mask(strobes);
      if (service.write_mask != strobes) begin
        tb_error($sformatf("memory write of line %0h for %s with strobes %016h, expected %016h", service.line, what,
                           service.write_mask, strobes));
      end else if ((service.write_data & mask) !== (after & mask)) begin
        tb_error($sformatf("memory write of line %0h for %s: %s%s", service.line, what,
                           first_word_difference(service.write_data & mask, after & mask),
                           version_hint(service.line, service.write_data)));
      end else begin
        tb_pass();
      end
    endfunction

    // Check a write against the request its service has, then apply it
    static function void settle_write(ref_service service);
      int id = service.request;
      line_t line = service.line;
      line_data_t after;
      logic [LineBytes-1:0] strobes;
      service.write_settled = 1'b1;
      service.write_causes.delete();
      if (!requests.exists(id) || !write_expected(service, id, after, strobes)) return;
      check_write_bytes(service, request_text(id), after, strobes);

      if (is_atomic(requests[id].op) && !requests[id].applied) begin
        requests[id].old_value = atomic_old_value(service.write_base, requests[id].offset, requests[id].wide);
        requests[id].line_before = service.write_base;
        requests[id].applied = 1'b1;
        atomics_applied++;
        if (!service.write_in_shadow) shadow_write(line, after, request_text(id));
      end
      if (requests[id].op inside {ReqIoWriteFull, ReqIoWritePart}) begin
        int position = -1;
        if (io_writes_pending.exists(line)) begin
          foreach (io_writes_pending[line][index]) if (io_writes_pending[line][index] == id) position = index;
        end
        for (int index = 0; index < position; index++) begin
          int other = io_writes_pending[line][index];
          if (requests.exists(other) && requests[other].io_port == requests[id].io_port
              && open_writes_naming(line, service, requests[other].io_port, 1'b0) == 0) begin
            tb_error($sformatf("%s reached memory ahead of the earlier %s", request_text(id), request_text(other)));
          end
        end
        if (position >= 0) io_writes_pending[line].delete(position);
        io_write_done[id] = 1'b1;
        if (!service.write_in_shadow) shadow_write(line, after, request_text(id));
      end
      service.write_in_shadow = 1'b1;

      // The request is no other open write's cause now
      foreach (lines[line].services[index]) begin
        ref_service other = lines[line].services[index];
        if (other != service && !other.write_settled && other.request < 0 && names_cause(other, id)) begin
          foreach (other.write_causes[cause]) begin
            if (other.write_causes[cause] == id) begin
              other.write_causes.delete(cause);
              break;
            end
          end
          causes_left(other);
        end
      end
    endfunction

    // APB: an armed uncorrectable wide injection may damage any entry
    static function void ref_port_apb(logic write, logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data,
                                      logic slverr);
      if (write && !slverr && addr[ApbAddrW-1:2] == 10'(12'h06C >> 2) && data[2:0] == 3'b111) damage_possible = 1'b1;
    endfunction

`include "dhn_ref_io.svh"

    // Entries leaving the directory, for the walk tests: a BI entry taking
    // the line, or a request whose flow ends in state I
    static longint entries_released[line_t];
    static longint broadcast_nonholder_snoops;

    static function void note_released(line_t line);
      entries_released[line] = entries_released.exists(line) ? entries_released[line] + 1 : 1;
    endfunction

    static function longint released_count(line_t line);
      return entries_released.exists(line) ? entries_released[line] : 0;
    endfunction

    // At a quiet point every BI entry has finished, so its service can be
    // checked now instead of when the next request of its line arrives
    static function void close_finished_bi();
      foreach (lines[line]) begin
        foreach (lines[line].services[index]) begin
          ref_service service = lines[line].services[index];
          if (service.kind == SvcBi && service.snoops_open == 0 && service.writes == service.writes_done) begin
            service.complete = 1'b1;
          end
        end
        evaluate_line(line);
      end
    endfunction

    // Lines the directory holds, as the flows left it. A line with a BI
    // service still open has already left.
    static function void directory_lines(ref bit held[line_t]);
      held.delete();
      foreach (lines[line]) begin
        bit in_bi = 1'b0;
        foreach (lines[line].services[index]) if (lines[line].services[index].kind == SvcBi) in_bi = 1'b1;
        if (lines[line].dir.state != DirI && !in_bi) held[line] = 1'b1;
      end
    endfunction

    // Open services of a line
    static function bit line_busy(line_t line);
      return lines.exists(line) && (lines[line].services.size() != 0 || lines[line].queue.size() != 0);
    endfunction

    // Nothing in flight at the ports
    static function bit ref_quiet();
      if (snoop_map.size() != 0 || read_map.size() != 0 || write_line.size() != 0 || open_services != 0) return 1'b0;
      foreach (requests[id]) if (requests[id].status inside {ReqBegun, ReqAtPort, ReqServed}) return 1'b0;
      return 1'b1;
    endfunction

    // End of test: nothing may be left open
    static function void ref_final();
      foreach (lines[line]) begin
        foreach (lines[line].services[index]) begin
          ref_service service = lines[line].services[index];
          if (service.kind == SvcBi && service.snoops_open == 0 && service.writes == service.writes_done) begin
            service.complete = 1'b1;
          end
        end
        evaluate_line(line);
      end
      foreach (lines[line]) begin
        foreach (lines[line].services[index]) begin
          ref_service service = lines[line].services[index];
          tb_error($sformatf("line %0h: %s never completed (%s)", line,
                             (service.request >= 0) ? request_text(service.request) : service.kind.name(),
                             service.text()));
        end
      end
      foreach (requests[id]) begin
        if (requests[id].status inside {ReqAtPort, ReqServed} && requests[id].agent >= 0) begin
          tb_error($sformatf("%s was accepted and never completed", request_text(id)));
        end
        if (requests[id].must_retry) tb_error($sformatf("%s was passed by a later request and never retried",
                                                        request_text(id)));
      end
      foreach (grants_owed[agent]) begin
        if (grants_owed[agent].size() != 0) tb_error($sformatf("agent %0d is owed %0d PCrdGrants", agent,
                                                               grants_owed[agent].size()));
      end
      if (snoop_map.size() != 0) tb_error($sformatf("%0d snoops never answered", snoop_map.size()));
      if (read_map.size() != 0 || write_line.size() != 0) begin
        tb_error($sformatf("%0d memory reads and %0d writes never finished", read_map.size(), write_line.size()));
      end
      io_final();
      $display("model: %0d services checked (%0d BI, %0d I/O, %0d broadcasts), %0d memory writes (%0d held open for their cause), %0d atomics, %0d bound checks (longest %0d cycles, %0d with overtaking I/O bursts)",
               services_checked, bi_checked, io_checked, broadcasts, memory_writes_checked, writes_held_open,
               atomics_applied, bound_checks, max_completion, bound_checks_overtaken);
      begin
        string seen = "";
        foreach (rows_seen[row]) seen = {seen, (seen == "") ? "" : ", ", $sformatf("%s %0d", row, rows_seen[row])};
        $display("flows seen: %s", (seen == "") ? "none" : seen);
      end
      $display("snoop accuracy: %0d of %0d snoops reached an agent that held nothing%s", inaccurate_snoops,
               snoops_seen, cfg.PointerDir ? string'(" (Pointer overshoot)") : string'(""));
    endfunction
