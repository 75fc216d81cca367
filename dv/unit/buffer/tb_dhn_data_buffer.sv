// Data buffer: reservation floor, the line picked ahead, release, byte-enable
// writes and bank arbitration
`timescale 1ns / 1ps
module tb_dhn_data_buffer;

  import dhn_pkg::*;

  localparam dhn_cfg_t CFG = DhnFullCfg;
  localparam int unsigned Lines = CFG.BufLines;
  localparam int unsigned Floor = CFG.AgentBufFloor;
  localparam int unsigned NumWr = 2;
  localparam int unsigned NumRd = 2;
  localparam int unsigned NumFree = 3;
  localparam int unsigned CountW = $clog2(Lines + 1);
  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic agent_req = 1'b0;
  logic agent_gnt;
  logic [BufIdxW-1:0] agent_idx;
  logic ahead_valid;
  logic [BufIdxW-1:0] ahead_idx;
  logic ahead_take = 1'b0;
  logic bi_req = 1'b0;
  logic bi_gnt;
  logic [BufIdxW-1:0] bi_idx;
  logic [1:0] io_req = '0;
  logic [1:0] io_gnt;
  logic [1:0][BufIdxW-1:0] io_idx;
  logic [CountW-1:0] unreserved;
  logic [NumFree-1:0] free_valid = '0;
  logic [NumFree-1:0][BufIdxW-1:0] free_idx = '0;
  logic [NumWr-1:0] wr_valid = '0;
  logic [NumWr-1:0] wr_ready;
  logic [NumWr-1:0][BufIdxW-1:0] wr_idx = '0;
  logic [NumWr-1:0] wr_beat = '0;
  logic [NumWr-1:0][FlitBytes-1:0] wr_mask = '0;
  logic [NumWr-1:0][FlitW-1:0] wr_data = '0;
  logic [NumRd-1:0] rd_valid = '0;
  logic [NumRd-1:0] rd_ready;
  logic [NumRd-1:0][BufIdxW-1:0] rd_idx = '0;
  logic [NumRd-1:0] rd_beat = '0;
  logic [NumRd-1:0] rd_data_valid;
  logic [NumRd-1:0][FlitW-1:0] rd_data;

  dhn_data_buffer #(
      .CFG          (CFG),
      .NumWritePorts(NumWr),
      .NumReadPorts (NumRd),
      .NumFreePorts (NumFree)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .agent_rsv_req_i(agent_req),
      .agent_rsv_gnt_o(agent_gnt),
      .agent_rsv_idx_o(agent_idx),
      .ahead_valid_o  (ahead_valid),
      .ahead_idx_o    (ahead_idx),
      .ahead_take_i   (ahead_take),
      .bi_rsv_req_i   (bi_req),
      .bi_rsv_gnt_o   (bi_gnt),
      .bi_rsv_idx_o   (bi_idx),
      .io_rsv_req_i   (io_req),
      .io_rsv_gnt_o   (io_gnt),
      .io_rsv_idx_o   (io_idx),
      .unreserved_o   (unreserved),
      .free_valid_i   (free_valid),
      .free_idx_i     (free_idx),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_idx_i       (wr_idx),
      .wr_beat_i      (wr_beat),
      .wr_mask_i      (wr_mask),
      .wr_data_i      (wr_data),
      .rd_valid_i     (rd_valid),
      .rd_ready_o     (rd_ready),
      .rd_idx_i       (rd_idx),
      .rd_beat_i      (rd_beat),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_o      (rd_data)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL t=%0t %s", $time, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  // Model: who holds each line and what it contains
  bit reserved[Lines];
  int unsigned reserved_count = 0;
  logic [FlitW-1:0] contents[Lines][2];
  bit known[Lines][2];
  bit read_expect[NumRd];
  logic [FlitW-1:0] read_value[NumRd];
  bit read_known[NumRd];
  int unsigned agent_grants = 0;
  int ahead_model = -1;
  int unsigned ahead_takes = 0;
  int unsigned agent_back_to_back = 0;
  int unsigned ahead_back_to_back = 0;
  bit agent_took_last = 0;
  bit ahead_took_last = 0;
  int unsigned floor_denials = 0;
  int unsigned bank_conflicts = 0;
  int unsigned partial_writes = 0;
  int unsigned reads_checked = 0;
  int unsigned cycle = 0;
  bit wr_taken[NumWr];
  bit rd_taken[NumRd];

  function automatic int unsigned reserved_list_size();
    int unsigned count = 0;
    foreach (reserved[line]) count += reserved[line];
    return count;
  endfunction

  // A reserved line chosen at random, or -1
  function automatic int random_reserved();
    int unsigned start = $urandom_range(Lines - 1);
    for (int unsigned step = 0; step < Lines; step++) begin
      int unsigned line = (start + step) % Lines;
      if (reserved[line] && int'(line) != ahead_model) return line;
    end
    return -1;
  endfunction

  function automatic void take(int unsigned line, string who);
    check(line < Lines, $sformatf("%s got line %0d out of range", who, line));
    check(!reserved[line], $sformatf("%s got line %0d that is already reserved", who, line));
    if (!reserved[line]) reserved_count++;
    reserved[line] = 1;
    known[line][0] = 0;
    known[line][1] = 0;
  endfunction

  // Reservation outcome of this cycle against the model, just before the edge
  task automatic observe_reservations();
    // A new line picked ahead is reserved when it is picked
    if (ahead_valid && int'(ahead_idx) != ahead_model) begin
      take(ahead_idx, "line picked ahead");
      ahead_model = int'(ahead_idx);
    end
    if (!ahead_valid) ahead_model = -1;
    check(32'(unreserved) == Lines - reserved_count, $sformatf(
          "unreserved %0d want %0d", unreserved, Lines - reserved_count));
    // Offers come whether or not the port asks, and a take is an offer asked for
    check(agent_gnt == (Lines - reserved_count > Floor), $sformatf(
          "agent offer %b with %0d unreserved", agent_gnt, Lines - reserved_count));
    if (agent_gnt) check(!reserved[agent_idx], $sformatf("agent offered held line %0d", agent_idx));
    if (agent_req && !agent_gnt) floor_denials++;
    if (ahead_take) begin
      check(ahead_valid, "line picked ahead taken while none is offered");
      ahead_model = -1;
      ahead_takes++;
      if (ahead_took_last) ahead_back_to_back++;
    end
    ahead_took_last = ahead_take;
    if (bi_req && Lines - reserved_count > 2) check(bi_gnt, "BI refused with free lines");
    if (!bi_req) check(!bi_gnt, "BI grant without a request");
    if (bi_gnt) take(bi_idx, "BI");
    if (agent_req && agent_gnt) begin
      take(agent_idx, "agent");
      agent_grants++;
      if (agent_took_last) agent_back_to_back++;
    end
    agent_took_last = agent_req && agent_gnt;
    for (int unsigned port = 0; port < 2; port++) begin
      if (io_gnt[port]) begin
        check(!reserved[io_idx[port]], $sformatf("I/O %0d offered held line %0d", port,
                                                 io_idx[port]));
      end
      if (io_req[port] && io_gnt[port]) take(io_idx[port], $sformatf("I/O %0d", port));
    end
    for (int unsigned port = 0; port < NumFree; port++) begin
      if (free_valid[port]) begin
        reserved[free_idx[port]] = 0;
        reserved_count--;
      end
    end
  endtask

  // Data ports of this cycle, just before the edge
  task automatic observe_data();
    for (int unsigned port = 0; port < NumRd; port++) begin
      if (read_expect[port]) begin
        check(rd_data_valid[port], $sformatf("read data valid missing on port %0d", port));
        if (read_known[port]) begin
          check(rd_data[port] == read_value[port], $sformatf("read data on port %0d", port));
          reads_checked++;
        end
      end else begin
        check(!rd_data_valid[port], $sformatf("stray read data on port %0d", port));
      end
      read_expect[port] = rd_valid[port] && rd_ready[port];
      rd_taken[port] = read_expect[port];
      if (read_expect[port]) begin
        read_known[port] = known[rd_idx[port]][rd_beat[port]];
        read_value[port] = contents[rd_idx[port]][rd_beat[port]];
      end
    end
    if (wr_valid[0] && wr_valid[1] && wr_beat[0] == wr_beat[1]) begin
      bank_conflicts++;
      check(wr_ready != 2'b11, "two writes to one bank in a cycle");
    end
    if (wr_valid[0] && wr_valid[1] && wr_beat[0] != wr_beat[1]) begin
      check(wr_ready == 2'b11, "writes to different banks not both taken");
    end
    for (int unsigned port = 0; port < NumWr; port++) begin
      wr_taken[port] = wr_valid[port] && wr_ready[port];
      if (wr_taken[port]) begin
        logic [FlitW-1:0] old = contents[wr_idx[port]][wr_beat[port]];
        for (int unsigned byte_index = 0; byte_index < FlitBytes; byte_index++) begin
          if (wr_mask[port][byte_index]) old[byte_index*8+:8] = wr_data[port][byte_index*8+:8];
        end
        contents[wr_idx[port]][wr_beat[port]] = old;
        if (wr_mask[port] == '1) known[wr_idx[port]][wr_beat[port]] = 1;
        if (wr_mask[port] != '1 && wr_mask[port] != '0) partial_writes++;
      end
    end
  endtask

  // Lines that a data port holds must not be released under it
  function automatic bit in_use(int unsigned line);
    for (int unsigned port = 0; port < NumWr; port++) begin
      if (wr_valid[port] && wr_idx[port] == line) return 1;
    end
    for (int unsigned port = 0; port < NumRd; port++) begin
      if (rd_valid[port] && rd_idx[port] == line) return 1;
    end
    return 0;
  endfunction

  // One cycle: inputs after the falling edge, model just before the rising one
  task automatic step(bit random_traffic);
    @(negedge clk);
    if (random_traffic) begin
      for (int unsigned port = 0; port < NumWr; port++) begin
        if (wr_valid[port] && !wr_taken[port]) continue;
        wr_valid[port] = 0;
        if ($urandom_range(99) < 70) begin
          int line = random_reserved();
          if (line >= 0) begin
            wr_valid[port] = 1;
            wr_idx[port]   = BufIdxW'(line);
            wr_beat[port]  = $urandom_range(1);
            for (int unsigned word = 0; word < FlitW / 32; word++) begin
              wr_data[port][word*32+:32] = $urandom();
            end
            // Full writes first, so later partial writes merge into known data
            wr_mask[port] = known[line][wr_beat[port]] && $urandom_range(1) ? {$urandom()} : '1;
          end
        end
      end
      for (int unsigned port = 0; port < NumRd; port++) begin
        if (rd_valid[port] && !rd_taken[port]) continue;
        rd_valid[port] = 0;
        if ($urandom_range(99) < 60) begin
          int line = random_reserved();
          if (line >= 0) begin
            rd_valid[port] = 1;
            rd_idx[port]   = BufIdxW'(line);
            rd_beat[port]  = $urandom_range(1);
          end
        end
      end
      agent_req = $urandom_range(99) < 30;
      ahead_take = ahead_valid && $urandom_range(99) < 30;
      bi_req = $urandom_range(99) < 10;
      io_req = {$urandom_range(99) < 5, $urandom_range(99) < 5};
      free_valid = '0;
      for (int unsigned port = 0; port < NumFree; port++) begin
        if ($urandom_range(99) < 20) begin
          int line = random_reserved();
          bit clash = 0;
          for (int unsigned other = 0; other < port; other++) begin
            if (free_valid[other] && free_idx[other] == line) clash = 1;
          end
          if (line >= 0 && !clash && !in_use(line)) begin
            free_valid[port] = 1;
            free_idx[port]   = BufIdxW'(line);
          end
        end
      end
    end
    #4;
    observe_reservations();
    observe_data();
    cycle++;
  endtask

  initial begin
    int unsigned bi_grants;
    int unsigned io_grants;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) step(0);

    // The agent fills the buffer down to the floor
    @(negedge clk);
    agent_req = 1;
    #4;
    observe_reservations();
    observe_data();
    repeat (Lines + 4) step(0);
    agent_req = 0;
    check(agent_grants + (ahead_model >= 0) == Lines - Floor, $sformatf(
          "agent took %0d lines and %0d ahead, want %0d", agent_grants, ahead_model >= 0,
          Lines - Floor));

    // BI takes what is left outside the two staged I/O lines
    bi_grants = 0;
    @(negedge clk);
    bi_req = 1;
    repeat (Floor + 4) begin
      #4;
      if (bi_gnt) bi_grants++;
      observe_reservations();
      observe_data();
      @(negedge clk);
    end
    bi_req = 0;
    check(bi_grants == Floor - 2, $sformatf("BI took %0d lines, want %0d", bi_grants, Floor - 2));

    // Each I/O port still has its own line
    io_grants = 0;
    io_req = 2'b11;
    repeat (4) begin
      #4;
      io_grants += $countones(io_gnt & io_req);
      observe_reservations();
      observe_data();
      @(negedge clk);
    end
    io_req = 2'b00;
    check(io_grants == 2, $sformatf("I/O ports took %0d lines, want 2", io_grants));
    check(unreserved == 0, "lines left over");

    // Release everything, three ports a cycle
    for (int unsigned round = 0; round < Lines && reserved_list_size() > (ahead_model >= 0);
         round++) begin
      int unsigned port;
      port = 0;
      free_valid = '0;
      foreach (reserved[line]) begin
        if (reserved[line] && int'(line) != ahead_model && port < NumFree) begin
          free_valid[port] = 1;
          free_idx[port]   = BufIdxW'(line);
          port++;
        end
      end
      #4;
      observe_reservations();
      observe_data();
      @(negedge clk);
      free_valid = '0;
    end
    repeat (4) step(0);
    check(32'(unreserved) == Lines - 1 && ahead_valid, $sformatf(
          "%0d lines came back, %0d in the model", unreserved, reserved_count));

    // Random reservations, releases, writes with byte enables and reads
    repeat (Cycles) step(1);
    agent_req = 0;
    ahead_take = 0;
    bi_req = 0;
    io_req = 0;
    free_valid = '0;

    check(floor_denials > 100, $sformatf("floor reached %0d times", floor_denials));
    check(ahead_takes > 1000, $sformatf("lines taken ahead %0d", ahead_takes));
    check(agent_back_to_back > 100, $sformatf("agent takes in consecutive cycles %0d",
                                              agent_back_to_back));
    check(ahead_back_to_back > 100, $sformatf("ahead takes in consecutive cycles %0d",
                                              ahead_back_to_back));
    check(bank_conflicts > 100, $sformatf("bank conflicts %0d", bank_conflicts));
    check(partial_writes > 1000, $sformatf("partial writes %0d", partial_writes));
    check(reads_checked > 1000, $sformatf("reads checked %0d", reads_checked));
    $display("agent grants %0d, floor denials %0d, partial writes %0d, reads checked %0d",
             agent_grants, floor_denials, partial_writes, reads_checked);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
