// Reset from an unknown state on the gate-level netlist, for Icarus
`timescale 1ns / 1ps
module dhn_gate_reset_tb;

  localparam int ResetCycles = 10;
  localparam int CheckCycles = 200;
  localparam int Ways = 4;  // DhnFullSmallCfg
  localparam int BusW = 2048;

  // Every flop starts at X, and so does the reset until it is asserted
  reg clk = 1'b0;
  reg rst_n = 1'bx;

  always #1 clk = ~clk;

  // Bus outputs are wider than any flit or bus, and the netlist drives the low bits
  wire [BusW-1:0] snp_flit;
  wire [BusW-1:0] rsp_out_flit;
  wire [BusW-1:0] dat_out_flit;
  wire [BusW-1:0] mem_req;
  wire [BusW-1:0] io0_rsp;
  wire [BusW-1:0] io1_rsp;
  wire [BusW-1:0] apb_rsp;
  wire req_crd;
  wire snp_valid;
  wire rsp_in_crd;
  wire rsp_out_valid;
  wire dat_in_crd;
  wire dat_out_valid;
  wire irq;
  wire [Ways-1:0] way_power_off;
  wire [4:0] mem_handshake;
  wire [4:0] io0_handshake;
  wire [4:0] io1_handshake;
  wire apb_ready;

  // Idle inputs, with every way powered
  dhn_slice_netlist u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .test_en_i(1'b0),
      .slice_id_i(3'd5),
      .req_valid_i(1'b0),
      .req_flit_i('0),
      .req_crd_o(req_crd),
      .snp_valid_o(snp_valid),
      .snp_flit_o(snp_flit),
      .snp_crd_i(1'b0),
      .rsp_in_valid_i(1'b0),
      .rsp_in_flit_i('0),
      .rsp_in_crd_o(rsp_in_crd),
      .rsp_out_valid_o(rsp_out_valid),
      .rsp_out_flit_o(rsp_out_flit),
      .rsp_out_crd_i(1'b0),
      .dat_in_valid_i(1'b0),
      .dat_in_flit_i('0),
      .dat_in_crd_o(dat_in_crd),
      .dat_out_valid_o(dat_out_valid),
      .dat_out_flit_o(dat_out_flit),
      .dat_out_crd_i(1'b0),
      .mem_req_o(mem_req),
      .mem_rsp_i('0),
      .io0_req_i('0),
      .io0_rsp_o(io0_rsp),
      .io1_req_i('0),
      .io1_rsp_o(io1_rsp),
      .apb_req_i('0),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq),
      .way_power_off_o(way_power_off),
      .way_power_good_i({Ways{1'b1}})
  );

  dhn_gate_controls u_controls (
      .mem_req_i(mem_req),
      .io0_rsp_i(io0_rsp),
      .io1_rsp_i(io1_rsp),
      .apb_rsp_i(apb_rsp),
      .mem_o(mem_handshake),
      .io0_o(io0_handshake),
      .io1_o(io1_handshake),
      .apb_ready_o(apb_ready)
  );

  // Control outputs
  wire [Ways+22:0] controls = {
    req_crd,
    snp_valid,
    rsp_in_crd,
    rsp_out_valid,
    dat_in_crd,
    dat_out_valid,
    irq,
    way_power_off,
    mem_handshake,
    io0_handshake,
    io1_handshake,
    apb_ready
  };

  integer passed = 0;
  integer failed = 0;

  task check_controls(input integer cycle);
    begin
      if (^controls === 1'bx) begin
        failed = failed + 1;
        $display("cycle %0d: control outputs not known: %b", cycle, controls);
        $display("  req_crd %b snp_valid %b rsp_in_crd %b rsp_out_valid %b", req_crd, snp_valid,
                 rsp_in_crd, rsp_out_valid);
        $display("  dat_in_crd %b dat_out_valid %b irq %b way_power_off %b", dat_in_crd,
                 dat_out_valid, irq, way_power_off);
        $display("  mem %b io0 %b io1 %b apb_ready %b", mem_handshake, io0_handshake,
                 io1_handshake, apb_ready);
      end else begin
        passed = passed + 1;
      end
    end
  endtask

  integer cycle;

  initial begin
    #0.5 rst_n = 1'b0;
    for (cycle = 0; cycle < ResetCycles; cycle = cycle + 1) @(posedge clk);
    #0.5 check_controls(-1);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(posedge clk);
      #0.5 check_controls(cycle);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
