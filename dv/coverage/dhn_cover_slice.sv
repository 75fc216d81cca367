// Test plan cover points and covergroups seen at the agent ports
//
// We keep the line and type of every snoop still waiting for its response,
// every Evict and WriteBackFull not yet answered, and the requester of every
// far atomic not yet answered, so that a snoop response can be matched to
// them. Each cover point is flagged one cycle after the edge at which it was
// seen.
module dhn_cover_slice #(
    parameter int unsigned NumAgents = 16,
    parameter type req_flit_t = dhn_pkg::req_flit_t,
    parameter type snp_flit_t = dhn_pkg::snp_flit_t,
    parameter type rsp_flit_t = dhn_pkg::rsp_flit_t,
    parameter type dat_flit_t = dhn_pkg::dat_flit_t
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  req_valid_i,
    input req_flit_t             req_flit_i,
    input logic                  snp_valid_o,
    input snp_flit_t             snp_flit_o,
    input logic                  rsp_in_valid_i,
    input rsp_flit_t             rsp_in_flit_i,
    input logic                  rsp_out_valid_o,
    input rsp_flit_t             rsp_out_flit_o,
    input logic                  dat_in_valid_i,
    input dat_flit_t             dat_in_flit_i,
    input logic                  dat_out_valid_o,
    input dat_flit_t             dat_out_flit_o,
    input logic                  result_valid_i,
    input dhn_pkg::pipe_result_t result_i,
    input dhn_pkg::ecc_event_t   ecc_event_i
);

  import dhn_pkg::*;

  localparam int unsigned Agents = 2 ** AgentIdW;
  localparam int unsigned HomeTxns = 2 ** HomeTxnW;

  typedef logic [PaW-1:LineOffW] line_t;
  typedef struct packed {
    logic [AgentIdW-1:0] src;
    logic [TxnW-1:0]     txn;
  } requester_t;

  typedef enum logic [3:0] {
    OnceData,
    OncePlain,
    SharedData,
    SharedPlain,
    UniqueData,
    UniquePlain,
    MakeInvalidPlain,
    SharedFwdForwarded,
    SharedFwdPlain,
    UniqueFwdForwarded,
    UniqueFwdPlain,
    AnswerOther
  } snoop_answer_e;

  typedef enum logic [1:0] {
    RetryAck,
    CreditGrant,
    Resend
  } retry_event_e;

  typedef enum logic [1:0] {
    AckCompData,
    AckCompUnique,
    AckForwarded
  } ack_wait_e;

  logic             snoop_waiting        [     Agents] [HomeTxns];
  line_t            snoop_line           [     Agents] [HomeTxns];
  dhn_pkg::snp_op_e snoop_op             [     Agents] [HomeTxns];
  requester_t       atomic_requester     [     line_t];
  line_t            evict_line           [requester_t];
  logic             evict_write_back     [requester_t];

  logic             evict_crossing_q;
  logic             atomic_dirty_other_q;
  logic             double_logged_q;

  function automatic logic answers(requester_t requester, logic [AgentIdW-1:0] node,
                                   logic [TxnW-1:0] txn);
    return requester.src == node && requester.txn == txn;
  endfunction

  function automatic snoop_answer_e answer_of(dhn_pkg::snp_op_e op, logic data, logic forwarded);
    case (op)
      SnpOnce: return data ? OnceData : OncePlain;
      SnpShared: return data ? SharedData : SharedPlain;
      SnpUnique: return data ? UniqueData : UniquePlain;
      SnpMakeInvalid: return data ? AnswerOther : MakeInvalidPlain;
      SnpSharedFwd: return data ? AnswerOther : forwarded ? SharedFwdForwarded : SharedFwdPlain;
      SnpUniqueFwd: return data ? AnswerOther : forwarded ? UniqueFwdForwarded : UniqueFwdPlain;
      default: return AnswerOther;
    endcase
  endfunction

  // Snoop answers, and snoops that met an Evict or WriteBackFull of their line
  covergroup cg_snoop_answer with function sample (snoop_answer_e answer);
    cp_answer: coverpoint answer {
      bins once_data = {OnceData};
      bins once_plain = {OncePlain};
      bins shared_data = {SharedData};
      bins shared_plain = {SharedPlain};
      bins unique_data = {UniqueData};
      bins unique_plain = {UniquePlain};
      bins make_invalid_plain = {MakeInvalidPlain};
      bins shared_fwd_forwarded = {SharedFwdForwarded};
      bins shared_fwd_plain = {SharedFwdPlain};
      bins unique_fwd_forwarded = {UniqueFwdForwarded};
      bins unique_fwd_plain = {UniqueFwdPlain};
    }
  endgroup

  covergroup cg_snoop_crossing with function sample (dhn_pkg::snp_op_e op, logic write_back);
    cp_snoop: coverpoint op {
      bins once = {SnpOnce};
      bins shared = {SnpShared};
      bins unique_snoop = {SnpUnique};
      bins make_invalid = {SnpMakeInvalid};
      bins shared_fwd = {SnpSharedFwd};
      bins unique_fwd = {SnpUniqueFwd};
    }
    cp_request: coverpoint write_back {bins evict = {1'b0}; bins write_back = {1'b1};}
    x_snoop_request: cross cp_snoop, cp_request;
  endgroup

  // Protocol retry per agent
  covergroup cg_retry with function sample (logic [AgentIdW-1:0] agent, retry_event_e event_kind);
    cp_agent: coverpoint agent {bins agent[] = {[0 : NumAgents - 1]};}
    cp_event: coverpoint event_kind {
      bins retry_ack = {RetryAck}; bins credit_grant = {CreditGrant}; bins resend = {Resend};
    }
    x_agent_event: cross cp_agent, cp_event;
  endgroup

  // Grants whose POC entry stays until the CompAck
  covergroup cg_ack_wait with function sample (ack_wait_e kind);
    cp_grant: coverpoint kind {
      bins comp_data = {AckCompData};
      bins comp_unique = {AckCompUnique};
      bins forwarded = {AckForwarded};
    }
  endgroup

  covergroup cg_atomic with function sample (
      dhn_pkg::req_op_e op, logic wide, logic signed_compare
  );
    cp_op: coverpoint op {
      bins add = {ReqAtomicAdd};
      bins swap = {ReqAtomicSwap};
      bins compare = {ReqAtomicCompare};
      bins min = {ReqAtomicMin};
      bins max = {ReqAtomicMax};
    }
    cp_size: coverpoint wide {bins bits32 = {1'b0}; bins bits64 = {1'b1};}
    cp_signed: coverpoint signed_compare {
      bins unsigned_compare = {1'b0}; bins signed_compare = {1'b1};
    }
    x_op_size_signed: cross cp_op, cp_size, cp_signed;
  endgroup

  cg_snoop_answer snoop_answer_cg = new;
  cg_snoop_crossing snoop_crossing_cg = new;
  cg_retry retry_cg = new;
  cg_ack_wait ack_wait_cg = new;
  cg_atomic atomic_cg = new;

  // An answer is sampled once, on its SnpResp or first SnpRespData flit
  task automatic sample_answer(logic [AgentIdW-1:0] node, logic [HomeTxnW-1:0] home_txn, logic data,
                               logic forwarded);
    requester_t pending[$];
    if (!snoop_waiting[node][home_txn]) return;
    snoop_answer_cg.sample(answer_of(snoop_op[node][home_txn], data, forwarded));
    foreach (evict_line[key]) begin
      if (key.src == node && evict_line[key] == snoop_line[node][home_txn]) pending.push_back(key);
    end
    foreach (pending[i])
      snoop_crossing_cg.sample(snoop_op[node][home_txn], evict_write_back[pending[i]]);
  endtask

  // Events are found from the state before this edge and flagged a cycle later
  always @(posedge clk_i or negedge rst_ni) begin
    line_t line;
    line_t answered[$];
    requester_t request;
    if (!rst_ni) begin
      foreach (snoop_waiting[a, h]) snoop_waiting[a][h] = 1'b0;
      atomic_requester.delete();
      evict_line.delete();
      evict_write_back.delete();
      evict_crossing_q <= 1'b0;
      atomic_dirty_other_q <= 1'b0;
      double_logged_q <= 1'b0;
    end else begin
      // Evict from an agent that still owes a snoop response for its line
      evict_crossing_q <= 1'b0;
      if (req_valid_i && req_flit_i.op == ReqEvict) begin
        line = line_t'(req_flit_i.addr[PaW-1:LineOffW]);
        for (int unsigned h = 0; h < HomeTxns; h++) begin
          if (snoop_waiting[req_flit_i.src][h] && snoop_line[req_flit_i.src][h] == line) begin
            evict_crossing_q <= 1'b1;
          end
        end
      end

      // Dirty snoop data from another agent for a line with a far atomic waiting
      line = snoop_line[dat_in_flit_i.node][dat_in_flit_i.home_txn];
      atomic_dirty_other_q <= dat_in_valid_i && dat_in_flit_i.op == DatSnpRespData
          && dat_in_flit_i.pass_dirty && atomic_requester.exists(
          line
      ) && atomic_requester[line].src != dat_in_flit_i.node;

      // Uncorrectable error in a wide way
      if (ecc_event_i.valid && ecc_event_i.uncorrectable && ecc_event_i.wide) begin
        double_logged_q <= 1'b1;
      end

      // Snoops waiting for their response
      if (rsp_in_valid_i && rsp_in_flit_i.op == RspSnpResp) begin
        sample_answer(rsp_in_flit_i.node, rsp_in_flit_i.home_txn, 1'b0, rsp_in_flit_i.fwded);
        if (rsp_in_flit_i.fwded) ack_wait_cg.sample(AckForwarded);
        snoop_waiting[rsp_in_flit_i.node][rsp_in_flit_i.home_txn] = 1'b0;
      end
      if (dat_in_valid_i && dat_in_flit_i.op == DatSnpRespData) begin
        sample_answer(dat_in_flit_i.node, dat_in_flit_i.home_txn, 1'b1, 1'b0);
        snoop_waiting[dat_in_flit_i.node][dat_in_flit_i.home_txn] = 1'b0;
      end
      if (snp_valid_o) begin
        snoop_waiting[snp_flit_o.tgt][snp_flit_o.home_txn] = 1'b1;
        snoop_line[snp_flit_o.tgt][snp_flit_o.home_txn] = line_t'(snp_flit_o.addr[PaW-1:LineOffW]);
        snoop_op[snp_flit_o.tgt][snp_flit_o.home_txn] = snp_flit_o.op;
      end

      // Evicts and WriteBackFulls until the home answers them
      if (rsp_out_valid_o && rsp_out_flit_o.op inside {RspRetryAck, RspComp, RspWbGrant}) begin
        request = '{src: rsp_out_flit_o.node, txn: rsp_out_flit_o.txn};
        evict_line.delete(request);
        evict_write_back.delete(request);
      end
      if (req_valid_i && req_flit_i.op inside {ReqEvict, ReqWriteBackFull}) begin
        request = '{src: req_flit_i.src, txn: req_flit_i.txn};
        evict_line[request] = line_t'(req_flit_i.addr[PaW-1:LineOffW]);
        evict_write_back[request] = req_flit_i.op == ReqWriteBackFull;
      end

      // Retries, grants and resends
      if (rsp_out_valid_o && rsp_out_flit_o.op == RspRetryAck)
        retry_cg.sample(rsp_out_flit_o.node, RetryAck);
      if (rsp_out_valid_o && rsp_out_flit_o.op == RspPCrdGrant)
        retry_cg.sample(rsp_out_flit_o.node, CreditGrant);
      if (req_valid_i && !req_flit_i.allow_retry) retry_cg.sample(req_flit_i.src, Resend);

      // Grants answered by CompAck
      if (dat_out_valid_o && dat_out_flit_o.op == DatCompData && !dat_out_flit_o.beat) begin
        ack_wait_cg.sample(AckCompData);
      end
      if (rsp_out_valid_o && rsp_out_flit_o.op == RspComp && rsp_out_flit_o.state inside {StUC, StUD}) begin
        ack_wait_cg.sample(AckCompUnique);
      end
      if (req_valid_i && is_atomic(req_flit_i.op)) begin
        atomic_cg.sample(req_flit_i.op, req_flit_i.atomic_wide, req_flit_i.atomic_signed);
      end

      // Far atomics waiting for their answer, a retry or an error
      foreach (atomic_requester[key]) begin
        if ((rsp_out_valid_o && rsp_out_flit_o.op inside {RspRetryAck, RspComp} && answers(
                atomic_requester[key], rsp_out_flit_o.node, rsp_out_flit_o.txn
            )) || (dat_out_valid_o && dat_out_flit_o.op == DatAtomicData && answers(
                atomic_requester[key], dat_out_flit_o.node, dat_out_flit_o.txn
            ))) begin
          answered.push_back(key);
        end
      end
      foreach (answered[i]) atomic_requester.delete(answered[i]);
      if (req_valid_i && is_atomic(req_flit_i.op)) begin
        atomic_requester[line_t'(req_flit_i.addr[PaW-1:LineOffW])] = '{
            src: req_flit_i.src,
            txn: req_flit_i.txn
        };
      end
    end
  end

  // verilog_format: off
  c_evict_crossing_snoop: cover property (@(posedge clk_i) rst_ni && evict_crossing_q);
  c_atomic_to_modified: cover property (@(posedge clk_i) rst_ni && atomic_dirty_other_q);
  c_double_error_broadcast: cover property (@(posedge clk_i)
    rst_ni && result_valid_i && result_i.broadcast && result_i.snoop_valid && double_logged_q);
  // verilog_format: on

endmodule
