// Functional coverage of the I/O ports and the memory port
module dhn_cover_axi #(
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
    parameter type io_req_t = dhn_pkg::io_axi_req_t,
    parameter type io_rsp_t = dhn_pkg::io_axi_rsp_t,
    parameter type mem_req_t = dhn_pkg::mem_axi_req_t,
    parameter type mem_rsp_t = dhn_pkg::mem_axi_rsp_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    input io_req_t  io0_req_i,
    input io_rsp_t  io0_rsp_i,
    input io_req_t  io1_req_i,
    input io_rsp_t  io1_rsp_i,
    input mem_req_t mem_req_i,
    input mem_rsp_t mem_rsp_i
);

  import dhn_pkg::*;

  localparam int unsigned Ports = 2;
  localparam int unsigned BusBytes = FlitBytes;

  typedef enum logic [1:0] {
    StrobeFull,
    StrobePartial,
    StrobeEmpty
  } strobe_class_e;

  typedef struct packed {
    logic [PaW-1:0] addr;
    logic [7:0]     len;
    logic [2:0]     size;
    logic [1:0]     burst;
  } write_burst_t;

  io_req_t io_req[Ports];
  io_rsp_t io_rsp[Ports];
  int in_flight[Ports];
  write_burst_t write_queue[Ports][$];
  int write_beat[Ports];
  logic [1:0] write_seen[Ports];
  int mem_reads;
  int mem_writes;

  assign io_req[0] = io0_req_i;
  assign io_req[1] = io1_req_i;
  assign io_rsp[0] = io0_rsp_i;
  assign io_rsp[1] = io1_rsp_i;

  // Byte lanes that beat k of a burst may write
  function automatic logic [BusBytes-1:0] beat_lanes(write_burst_t burst, int k);
    longint unsigned bytes = 64'(1) << burst.size;
    longint unsigned aligned = (64'(burst.addr) / bytes) * bytes;
    longint unsigned total = bytes * (64'(burst.len) + 1);
    longint unsigned address;
    logic [BusBytes-1:0] lanes = '0;
    if (burst.size > 3'd5) return '1;
    if (k == 0 || burst.burst == 2'd0) begin
      address = 64'(burst.addr);
    end else if (burst.burst == 2'd2) begin
      address = (64'(burst.addr) / total) * total + (aligned - (64'(burst.addr) / total) * total
          + bytes * 64'(k)) % total;
    end else begin
      address = aligned + bytes * 64'(k);
    end
    for (longint unsigned b = address; b < (address / bytes) * bytes + bytes; b++) begin
      lanes[5'(b%64'(BusBytes))] = 1'b1;
    end
    return lanes;
  endfunction

  covergroup cg_io_burst with function sample (
      int port, logic write, logic [2:0] size, logic [7:0] len, logic [1:0] burst, logic aligned
  );
    cp_port: coverpoint port {bins port0 = {0}; bins port1 = {1};}
    cp_dir: coverpoint write {bins read = {1'b0}; bins write = {1'b1};}
    cp_size: coverpoint size {
      bins bytes1 = {3'd0};
      bins bytes2 = {3'd1};
      bins bytes4 = {3'd2};
      bins bytes8 = {3'd3};
      bins bytes16 = {3'd4};
      bins bytes32 = {3'd5};
      bins oversize = {[3'd6 : 3'd7]};
    }
    cp_length: coverpoint len {
      bins beats1 = {8'd0};
      bins beats2 = {8'd1};
      bins beats3_8 = {[8'd2 : 8'd7]};
      bins beats9_up = {[8'd8 : 8'd255]};
    }
    cp_burst: coverpoint burst {
      bins fixed = {2'd0}; bins incr = {2'd1}; bins wrap = {2'd2}; bins reserved = {2'd3};
    }
    cp_align: coverpoint aligned {bins unaligned = {1'b0}; bins aligned = {1'b1};}
    x_port_dir: cross cp_port, cp_dir;
    x_dir_size: cross cp_dir, cp_size;
    x_dir_length: cross cp_dir, cp_length;
    x_dir_burst: cross cp_dir, cp_burst;
    x_dir_align: cross cp_dir, cp_align;
  endgroup

  covergroup cg_io_strobe with function sample (int port, strobe_class_e strobe);
    cp_port: coverpoint port {bins port0 = {0}; bins port1 = {1};}
    cp_strobe: coverpoint strobe {
      bins full = {StrobeFull}; bins partial = {StrobePartial}; bins empty = {StrobeEmpty};
    }
    x_port_strobe: cross cp_port, cp_strobe;
  endgroup

  covergroup cg_io_response with function sample (int port, logic write, dhn_pkg::resp_err_e resp);
    cp_port: coverpoint port {bins port0 = {0}; bins port1 = {1};}
    cp_dir: coverpoint write {bins read = {1'b0}; bins write = {1'b1};}
    cp_resp: coverpoint resp {
      bins okay = {RespOkay}; bins slverr = {RespSlvErr}; bins decerr = {RespDecErr};
    }
    x_port_dir_resp: cross cp_port, cp_dir, cp_resp;
  endgroup

  covergroup cg_io_full with function sample (int port);
    cp_port: coverpoint port {bins port0_at_limit = {0}; bins port1_at_limit = {1};}
  endgroup

  covergroup cg_memory with function sample (logic write);
    cp_limit: coverpoint write {bins reads_at_limit = {1'b0}; bins writes_at_limit = {1'b1};}
  endgroup

  cg_io_burst io_burst_cg = new;
  cg_io_strobe io_strobe_cg = new;
  cg_io_response io_response_cg = new;
  cg_io_full io_full_cg = new;
  cg_memory memory_cg = new;

  always @(posedge clk_i or negedge rst_ni) begin
    int delta;
    logic [BusBytes-1:0] lanes;
    logic [BusBytes-1:0] written;
    if (!rst_ni) begin
      for (int p = 0; p < Ports; p++) begin
        in_flight[p] = 0;
        write_queue[p].delete();
        write_beat[p] = 0;
        write_seen[p] = '0;
      end
      mem_reads  = 0;
      mem_writes = 0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        // Bursts as accepted
        delta = 0;
        if (io_req[p].ar_valid && io_rsp[p].ar_ready) begin
          io_burst_cg.sample(p, 1'b0, io_req[p].ar.size, io_req[p].ar.len, io_req[p].ar.burst,
                             64'(io_req[p].ar.addr) % (64'(1) << io_req[p].ar.size) == 0);
          delta++;
        end
        if (io_req[p].aw_valid && io_rsp[p].aw_ready) begin
          io_burst_cg.sample(p, 1'b1, io_req[p].aw.size, io_req[p].aw.len, io_req[p].aw.burst,
                             64'(io_req[p].aw.addr) % (64'(1) << io_req[p].aw.size) == 0);
          write_queue[p].push_back('{addr: io_req[p].aw.addr, len: io_req[p].aw.len,
                                   size: io_req[p].aw.size, burst: io_req[p].aw.burst});
          delta++;
        end

        // Responses
        if (io_rsp[p].r_valid && io_req[p].r_ready && io_rsp[p].r.last) begin
          io_response_cg.sample(p, 1'b0, io_rsp[p].r.resp);
          delta--;
        end
        if (io_rsp[p].b_valid && io_req[p].b_ready) begin
          io_response_cg.sample(p, 1'b1, io_rsp[p].b.resp);
          delta--;
        end
        if (delta > 0 && in_flight[p] + delta >= CFG.IoBufMax) io_full_cg.sample(p);
        in_flight[p] += delta;

        // W beats follow the order of their AWs, which may come later
        if (io_req[p].w_valid && io_rsp[p].w_ready && write_queue[p].size() != 0) begin
          lanes   = beat_lanes(write_queue[p][0], write_beat[p]);
          written = io_req[p].w.strb & lanes;
          if (written == lanes) write_seen[p][0] = 1'b1;
          else if (written == '0) write_seen[p][1] = 1'b1;
          else write_seen[p] = 2'b11;
          write_beat[p]++;
          if (io_req[p].w.last) begin
            io_strobe_cg.sample(p,
                                write_seen[p] == 2'b01 ? StrobeFull
                                   : write_seen[p] == 2'b10 ? StrobeEmpty : StrobePartial);
            void'(write_queue[p].pop_front());
            write_beat[p] = 0;
            write_seen[p] = '0;
          end
        end
      end

      // Memory transactions outstanding
      delta = 0;
      if (mem_req_i.ar_valid && mem_rsp_i.ar_ready) delta++;
      if (mem_rsp_i.r_valid && mem_req_i.r_ready && mem_rsp_i.r.last) delta--;
      if (delta > 0 && mem_reads + delta >= CFG.MaxReads) memory_cg.sample(1'b0);
      mem_reads += delta;
      delta = 0;
      if (mem_req_i.aw_valid && mem_rsp_i.aw_ready) delta++;
      if (mem_rsp_i.b_valid && mem_req_i.b_ready) delta--;
      if (delta > 0 && mem_writes + delta >= CFG.MaxWrites) memory_cg.sample(1'b1);
      mem_writes += delta;
    end
  end

endmodule
