// Test plan cover points seen at the slice ports and its pipeline result
//
// We keep the line of every snoop still waiting for its response, and the
// requester of every far atomic not yet answered, so that an Evict or a
// snoop response can be matched to them. Each point is flagged one cycle
// after the edge at which it was seen.
module dhn_cover_slice #(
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

  logic  snoop_waiting[Agents][HomeTxns];
  line_t snoop_line   [Agents][HomeTxns];
  requester_t atomic_requester[line_t];

  logic evict_crossing_q;
  logic atomic_dirty_other_q;
  logic double_logged_q;

  function automatic logic answers(requester_t requester, logic [AgentIdW-1:0] node,
                                   logic [TxnW-1:0] txn);
    return requester.src == node && requester.txn == txn;
  endfunction

  // Events are found from the state before this edge and flagged a cycle later
  always @(posedge clk_i or negedge rst_ni) begin
    line_t line;
    line_t answered[$];
    if (!rst_ni) begin
      foreach (snoop_waiting[a, h]) snoop_waiting[a][h] = 1'b0;
      atomic_requester.delete();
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
      if (snp_valid_o) begin
        snoop_waiting[snp_flit_o.tgt][snp_flit_o.home_txn] = 1'b1;
        snoop_line[snp_flit_o.tgt][snp_flit_o.home_txn] = line_t'(snp_flit_o.addr[PaW-1:LineOffW]);
      end
      if (rsp_in_valid_i && rsp_in_flit_i.op == RspSnpResp) begin
        snoop_waiting[rsp_in_flit_i.node][rsp_in_flit_i.home_txn] = 1'b0;
      end
      if (dat_in_valid_i && dat_in_flit_i.op == DatSnpRespData) begin
        snoop_waiting[dat_in_flit_i.node][dat_in_flit_i.home_txn] = 1'b0;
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
