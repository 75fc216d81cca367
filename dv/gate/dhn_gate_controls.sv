// Handshake bits of the slice's bus outputs, for the gate-level reset check
module dhn_gate_controls
  import dhn_pkg::*;
(
    input  mem_axi_req_t       mem_req_i,
    input  io_axi_rsp_t        io0_rsp_i,
    input  io_axi_rsp_t        io1_rsp_i,
    input  apb_rsp_t           apb_rsp_i,
    output logic         [4:0] mem_o,
    output logic         [4:0] io0_o,
    output logic         [4:0] io1_o,
    output logic               apb_ready_o
);

  assign mem_o = {
    mem_req_i.aw_valid, mem_req_i.w_valid, mem_req_i.b_ready, mem_req_i.ar_valid, mem_req_i.r_ready
  };
  assign io0_o = {
    io0_rsp_i.aw_ready, io0_rsp_i.w_ready, io0_rsp_i.b_valid, io0_rsp_i.ar_ready, io0_rsp_i.r_valid
  };
  assign io1_o = {
    io1_rsp_i.aw_ready, io1_rsp_i.w_ready, io1_rsp_i.b_valid, io1_rsp_i.ar_ready, io1_rsp_i.r_valid
  };
  assign apb_ready_o = apb_rsp_i.ready;

endmodule
