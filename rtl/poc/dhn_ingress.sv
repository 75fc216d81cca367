// Request ingress: the request queue ahead of the POC, RetryAck and PCrdGrant.
//
// Every accepted REQ flit goes into a queue of ReqQueueDepth slots and leaves
// it in order, one a cycle, through the allocation register that feeds the
// POC. An empty queue is bypassed straight into that register. A request that
// allows retry is queued only while more slots are free and unreserved than
// RetryAcks are owed a grant, and each PCrdGrant reserves a slot for the
// resend of its agent, round-robin over the agents that are owed one.
module dhn_ingress #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type req_flit_t = dhn_pkg::req_flit_t,
    parameter type rsp_flit_t = dhn_pkg::rsp_flit_t
) (
    input logic clk_i,
    input logic rst_ni,

    // REQ from the link
    input  logic      req_valid_i,
    input  req_flit_t req_flit_i,
    output logic      req_ready_o,

    // RetryAck and PCrdGrant
    output logic      rsp_valid_o,
    output rsp_flit_t rsp_flit_o,
    input  logic      rsp_ready_i,

    // Head of the queue, to the POC
    output logic      alloc_valid_o,
    output req_flit_t alloc_flit_o,
    input  logic      alloc_ready_i
);

  localparam int unsigned Agents = CFG.NumAgents;
  localparam int unsigned AgentW = dhn_pkg::clog2_min1(Agents);
  localparam int unsigned Depth = CFG.ReqQueueDepth;
  localparam int unsigned SlotCountW = $clog2(Depth + 1);
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned RetryCountW = dhn_pkg::TxnW + 1;
  localparam int unsigned RetryQueueDepth = 4;
  localparam int unsigned FlitW = $bits(req_flit_t);
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);

  typedef enum logic [1:0] {
    HeadAdmit,
    HeadRetry
  } head_action_e;

  // Output registers
  logic rsp_valid_q;
  rsp_flit_t rsp_flit_q;
  logic alloc_valid_q;
  req_flit_t alloc_flit_q;
  logic rsp_slot_free;
  logic alloc_slot_free;
  logic dequeue;

  assign rsp_slot_free = !rsp_valid_q || rsp_ready_i;
  assign alloc_slot_free = !alloc_valid_q || alloc_ready_i;
  assign dequeue = alloc_valid_q && alloc_ready_i;

  // Slot and credit state
  logic [SlotCountW-1:0] avail_q;
  logic [SlotCountW-1:0] avail_d;
  logic [SlotCountW-1:0] queue_used;
  logic [Agents-1:0][RetryCountW-1:0] pending_q;
  logic [Agents-1:0][SlotCountW-1:0] credits_q;
  logic [Agents-1:0] pending_any;
  logic [RetryCountW+AgentW-1:0] pending_total_q;

  for (genvar agent = 0; agent < Agents; agent++) begin : g_pending_any
    assign pending_any[agent] = pending_q[agent] != '0;
  end

  // Credit grants
  logic grant_valid;
  logic [Agents-1:0] grant_onehot;
  logic [AgentW-1:0] grant_agent;
  logic grant_fire;

  dhn_rr_arb #(
      .N(Agents)
  ) u_grant_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pending_any),
      .advance_i(grant_fire),
      .gnt_o    (grant_onehot),
      .gnt_idx_o(grant_agent),
      .valid_o  (grant_valid)
  );

  assign grant_fire = grant_valid && avail_q != '0 && rsp_slot_free;

  // RetryAcks wait in their own queue, so a credited resend behind a retried
  // head is not held up by the RSP link.
  logic retry_push_ready;
  logic retry_valid;
  rsp_flit_t retry_head;
  rsp_flit_t retry_flit;
  logic retry_pop;
  logic [$clog2(RetryQueueDepth+1)-1:0] retry_count;

  // Admission
  logic [AgentW-1:0] head_agent;
  logic head_credited;
  head_action_e head_action;
  logic head_fire;
  logic enqueue;
  logic admit_new;

  assign head_agent = AgentW'(req_flit_i.src);
  assign head_credited = !req_flit_i.allow_retry;

  always_comb begin
    if (head_credited || ($bits(pending_total_q)'(avail_q) > pending_total_q)) begin
      head_action = HeadAdmit;
    end else begin
      head_action = HeadRetry;
    end
  end

  assign req_ready_o = (head_action == HeadAdmit) || retry_push_ready;
  assign head_fire = req_valid_i && req_ready_o;
  assign enqueue = head_fire && head_action == HeadAdmit;
  assign admit_new = enqueue && !head_credited;

  // Retry queue
  always_comb begin
    retry_flit = '0;
    retry_flit.node = req_flit_i.src;
    retry_flit.txn = req_flit_i.txn;
    retry_flit.op = dhn_pkg::RspRetryAck;
    retry_flit.err = dhn_pkg::RespOkay;
  end

  dhn_fifo #(
      .T    (rsp_flit_t),
      .Depth(RetryQueueDepth)
  ) u_retry (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(head_fire && head_action == HeadRetry),
      .push_ready_o(retry_push_ready),
      .push_data_i (retry_flit),
      .pop_valid_o (retry_valid),
      .pop_ready_i (retry_pop),
      .pop_data_o  (retry_head),
      .count_o     (retry_count)
  );

  // Grants own the RSP slot ahead of RetryAcks, so retries cannot starve them
  assign retry_pop = retry_valid && rsp_slot_free && !grant_fire;

  // A resend uses the slot its grant reserved, so only new requests and
  // grants take free slots.
  always_comb begin
    avail_d = avail_q + SlotCountW'(dequeue) - SlotCountW'(grant_fire) - SlotCountW'(admit_new);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= SlotCountW'(Depth);
      queue_used <= '0;
      pending_total_q <= '0;
    end else begin
      avail_q <= avail_d;
      queue_used <= queue_used + SlotCountW'(enqueue) - SlotCountW'(dequeue);
      pending_total_q <= pending_total_q + $bits(
          pending_total_q
      )'(head_fire && head_action == HeadRetry) - $bits(
          pending_total_q
      )'(grant_fire);
    end
  end

  // Pending retries and held credits per agent
  for (genvar agent = 0; agent < Agents; agent++) begin : g_agent
    logic head_is_agent;
    logic retried;
    logic resent;

    assign head_is_agent = head_fire && head_agent == AgentW'(agent);
    assign retried = retry_pop && AgentW'(retry_head.node) == AgentW'(agent);
    assign resent = head_is_agent && head_action == HeadAdmit && head_credited;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[agent] <= '0;
        credits_q[agent] <= '0;
      end else begin
        pending_q[agent] <= pending_q[agent] + RetryCountW'(retried)
            - RetryCountW'(grant_fire && grant_onehot[agent]);
        credits_q[agent] <= credits_q[agent] + SlotCountW'(grant_fire && grant_onehot[agent])
            - SlotCountW'(resent);
      end
    end
  end

  // RSP register
  rsp_flit_t rsp_next;

  always_comb begin
    rsp_next = '0;
    if (grant_fire) begin
      rsp_next.node = dhn_pkg::AgentIdW'(grant_agent);
      rsp_next.op   = dhn_pkg::RspPCrdGrant;
    end else begin
      rsp_next = retry_head;
    end
  end

  logic rsp_load;
  assign rsp_load = grant_fire || retry_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else if (rsp_slot_free) begin
      rsp_valid_q <= rsp_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_load) begin
      rsp_flit_q <= rsp_next;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_flit_o  = rsp_flit_q;

  // Queue storage. The allocation register heads the queue, the RAM's read
  // register holds the next flit, and the rest wait in the RAM. A flit takes
  // the bypass only when nothing older waits, so the order is kept.
  logic [AddrW-1:0] write_addr_q;
  logic [AddrW-1:0] read_addr_q;
  logic [SlotCountW-1:0] stored_q;
  logic held_valid_q;
  logic [FlitW-1:0] held_flit;
  logic older_waiting;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic load_held;

  assign older_waiting = stored_q != '0 || held_valid_q;
  assign bypass = enqueue && !older_waiting && alloc_slot_free;
  assign ram_write = enqueue && !bypass;
  assign load_held = held_valid_q && alloc_slot_free;
  assign ram_read = stored_q != '0 && (!held_valid_q || load_held);

  dhn_sram_1r1w #(
      .Width(FlitW),
      .Depth(Depth),
      .MaskW(1)
  ) u_queue_ram (
      .clk_i  (clk_i),
      .re_i   (ram_read),
      .raddr_i(read_addr_q),
      .rdata_o(held_flit),
      .we_i   (ram_write),
      .waddr_i(write_addr_q),
      .wmask_i(1'b1),
      .wdata_i(FlitW'(req_flit_i))
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q  <= '0;
      stored_q     <= '0;
      held_valid_q <= 1'b0;
    end else begin
      if (ram_write) begin
        write_addr_q <= (write_addr_q == LastAddr) ? '0 : write_addr_q + 1'b1;
      end
      if (ram_read) begin
        read_addr_q <= (read_addr_q == LastAddr) ? '0 : read_addr_q + 1'b1;
      end
      stored_q <= stored_q + SlotCountW'(ram_write) - SlotCountW'(ram_read);
      held_valid_q <= (held_valid_q && !load_held) || ram_read;
    end
  end

  // Allocation register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
    end else if (alloc_slot_free) begin
      alloc_valid_q <= bypass || load_held;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass) begin
      alloc_flit_q <= req_flit_i;
    end else if (load_held) begin
      alloc_flit_q <= req_flit_t'(held_flit);
    end
  end

  assign alloc_valid_o = alloc_valid_q;
  assign alloc_flit_o  = alloc_flit_q;

`ifndef SYNTHESIS
  // verilog_format: off
  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  logic [SlotCountW+AgentW-1:0] credits_total;
  always_comb begin
    credits_total = '0;
    for (int unsigned agent = 0; agent < Agents; agent++) begin
      credits_total = credits_total + $bits(credits_total)'(credits_q[agent]);
    end
  end

  logic [RetryCountW+AgentW-1:0] pending_sum;
  always_comb begin
    pending_sum = $bits(pending_sum)'(retry_count);
    for (int unsigned agent = 0; agent < Agents; agent++) begin
      pending_sum = pending_sum + $bits(pending_sum)'(pending_q[agent]);
    end
  end

  a_source_in_range: assert property (req_valid_i |-> 32'(req_flit_i.src) < Agents);
  a_resend_has_credit: assert property (req_valid_i && head_credited
    |-> credits_q[head_agent] != '0);
  a_slots_add_up: assert property (32'(avail_q) + 32'(credits_total) + 32'(queue_used) == Depth);
  a_queue_parts: assert property (32'(queue_used) == 32'(alloc_valid_q) + 32'(held_valid_q)
    + 32'(stored_q));
  a_queue_bound: assert property (32'(queue_used) <= Depth);
  a_pending_total: assert property (pending_total_q == pending_sum);
  a_retry_order: assert property (retry_pop |-> !grant_fire);
  a_pending_no_wrap: assert property (pending_q[head_agent] != '1);
  a_grant_needs_slot: assert property (grant_fire |-> avail_q != '0);
  a_admit_leaves_room: assert property (admit_new
    |-> $bits(pending_total_q)'(avail_q) > pending_total_q);
  a_bypass_only_empty: assert property (bypass |-> stored_q == '0 && !held_valid_q);
  a_rsp_stable: assert property (rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_flit_o));
  a_alloc_stable: assert property (alloc_valid_o && !alloc_ready_i
    |=> alloc_valid_o && $stable(alloc_flit_o));
  // verilog_format: on
`endif

endmodule
