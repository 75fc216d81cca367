// APB4 master for the power and maintenance registers
module dhn_tb_apb #(
    parameter type apb_req_t = dhn_pkg::apb_req_t,
    parameter type apb_rsp_t = dhn_pkg::apb_rsp_t,
    parameter int unsigned Timeout = 256
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t apb_req_o,
    input  apb_rsp_t apb_rsp_i
);
  import dhn_pkg::*;
  import dhn_tb_pkg::*;

  int unsigned wait_states_max;
  int unsigned last_wait_states;
  logic [ApbDataW-1:0] last_rdata;
  longint transfers;
  longint errors_seen;

  initial apb_req_o = '0;

  always @(negedge rst_ni) apb_req_o <= '0;

  // One transfer, setup and then access until PREADY
  task automatic transfer(input logic is_write, input logic [ApbAddrW-1:0] addr,
                          input logic [ApbDataW-1:0] wdata, input logic [3:0] strb,
                          output logic [ApbDataW-1:0] rdata, output logic slverr,
                          output bit timed_out);
    int unsigned waited = 0;
    timed_out = 1'b0;
    @(posedge clk_i);
    apb_req_o.addr <= addr;
    apb_req_o.write <= is_write;
    apb_req_o.wdata <= is_write ? wdata : '0;
    apb_req_o.strb <= is_write ? strb : '0;
    apb_req_o.prot <= '0;
    apb_req_o.sel <= 1'b1;
    apb_req_o.enable <= 1'b0;
    @(posedge clk_i);
    apb_req_o.enable <= 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
      if (!rst_ni) break;
    end while (!apb_rsp_i.ready && waited < Timeout);
    rdata = apb_rsp_i.rdata;
    slverr = apb_rsp_i.slverr;
    if (!apb_rsp_i.ready || !rst_ni) begin
      timed_out = 1'b1;
      tb_error($sformatf("APB %s at %03h got no PREADY in %0d cycles", is_write ? "write" : "read",
                         addr, waited));
    end
    last_wait_states = waited - 1;
    last_rdata = rdata;
    if (waited - 1 > wait_states_max) wait_states_max = waited - 1;
    transfers++;
    if (slverr) errors_seen++;
    apb_req_o.sel <= 1'b0;
    apb_req_o.enable <= 1'b0;
    dhn_ref_pkg::ref_port_apb(is_write, addr, is_write ? wdata : rdata, slverr);
  endtask

  // Register access expecting OKAY
  task automatic write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                       input logic [3:0] strb = 4'hf);
    logic [ApbDataW-1:0] rdata;
    logic slverr;
    bit timed_out;
    transfer(1'b1, addr, data, strb, rdata, slverr, timed_out);
    if (!timed_out) tb_check(!slverr, $sformatf("APB write %03h = %08h got PSLVERR", addr, data));
  endtask

  task automatic read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    logic slverr;
    bit timed_out;
    transfer(1'b0, addr, '0, '0, data, slverr, timed_out);
    if (!timed_out) tb_check(!slverr, $sformatf("APB read %03h got PSLVERR", addr));
  endtask

  // Read and compare the bits under mask
  task automatic read_expect(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] expected,
                             input logic [ApbDataW-1:0] mask = '1);
    logic [ApbDataW-1:0] data;
    read(addr, data);
    tb_check((data & mask) == (expected & mask),
             $sformatf("APB read %03h = %08h, expected %08h under mask %08h", addr, data, expected, mask));
  endtask

  // Access that must be refused with PSLVERR
  task automatic expect_slverr(input logic is_write, input logic [ApbAddrW-1:0] addr,
                               input logic [ApbDataW-1:0] data = '0);
    logic [ApbDataW-1:0] rdata;
    logic slverr;
    bit timed_out;
    transfer(is_write, addr, data, 4'hf, rdata, slverr, timed_out);
    if (!timed_out) begin
      tb_check(slverr, $sformatf("APB %s at %03h was not refused with PSLVERR",
                                 is_write ? "write" : "read", addr));
    end
  endtask

  // Poll a register until the bits under mask match, or give up
  task automatic poll(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] expected,
                      input logic [ApbDataW-1:0] mask, input int unsigned max_reads = 1000);
    logic [ApbDataW-1:0] data;
    logic slverr;
    bit timed_out;
    for (int unsigned attempt = 0; attempt < max_reads; attempt++) begin
      transfer(1'b0, addr, '0, '0, data, slverr, timed_out);
      if (timed_out) return;
      if (!slverr && (data & mask) == (expected & mask)) begin
        tb_pass();
        return;
      end
    end
    tb_error($sformatf("APB poll of %03h never read %08h under mask %08h (last %08h)", addr,
                       expected, mask, data));
  endtask

endmodule
