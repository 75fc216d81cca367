// Slice shell around the gate-level netlist of the small Full-map build
module dhn_slice #(
`ifdef DHN_POINTER_BUILD
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnPtrCfg,
`else
    parameter dhn_pkg::dhn_cfg_t CFG = dhn_pkg::DhnFullCfg,
`endif
    parameter type req_flit_t = dhn_pkg::req_flit_t,
    parameter type snp_flit_t = dhn_pkg::snp_flit_t,
    parameter type rsp_flit_t = dhn_pkg::rsp_flit_t,
    parameter type dat_flit_t = dhn_pkg::dat_flit_t,
    parameter type mem_req_t = dhn_pkg::mem_axi_req_t,
    parameter type mem_rsp_t = dhn_pkg::mem_axi_rsp_t,
    parameter type io_req_t = dhn_pkg::io_axi_req_t,
    parameter type io_rsp_t = dhn_pkg::io_axi_rsp_t,
    parameter type apb_req_t = dhn_pkg::apb_req_t,
    parameter type apb_rsp_t = dhn_pkg::apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic test_en_i,
    input logic [dhn_pkg::SliceIdW-1:0] slice_id_i,

    // REQ from the mesh
    input  logic      req_valid_i,
    input  req_flit_t req_flit_i,
    output logic      req_crd_o,

    // SNP to the mesh
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_crd_i,

    // RSP from the mesh
    input  logic      rsp_in_valid_i,
    input  rsp_flit_t rsp_in_flit_i,
    output logic      rsp_in_crd_o,

    // RSP to the mesh
    output logic      rsp_out_valid_o,
    output rsp_flit_t rsp_out_flit_o,
    input  logic      rsp_out_crd_i,

    // DAT from the mesh
    input  logic      dat_in_valid_i,
    input  dat_flit_t dat_in_flit_i,
    output logic      dat_in_crd_o,

    // DAT to the mesh
    output logic      dat_out_valid_o,
    output dat_flit_t dat_out_flit_o,
    input  logic      dat_out_crd_i,

    // Memory master
    output mem_req_t mem_req_o,
    input  mem_rsp_t mem_rsp_i,

    // I/O-coherent slave ports
    input  io_req_t io0_req_i,
    output io_rsp_t io0_rsp_o,
    input  io_req_t io1_req_i,
    output io_rsp_t io1_rsp_o,

    // Power and maintenance
    input  apb_req_t                   apb_req_i,
    output apb_rsp_t                   apb_rsp_o,
    output logic                       irq_o,
    output logic     [CFG.NumWays-1:0] way_power_off_o,
    input  logic     [CFG.NumWays-1:0] way_power_good_i
);

  if (CFG != dhn_pkg::DhnFullSmallCfg) begin : g_config_check
    $error("the gate-level netlist is synthesized for DhnFullSmallCfg only");
  end

  dhn_slice_netlist u_netlist (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .test_en_i(test_en_i),
      .slice_id_i(slice_id_i),
      .req_valid_i(req_valid_i),
      .req_flit_i(req_flit_i),
      .req_crd_o(req_crd_o),
      .snp_valid_o(snp_valid_o),
      .snp_flit_o(snp_flit_o),
      .snp_crd_i(snp_crd_i),
      .rsp_in_valid_i(rsp_in_valid_i),
      .rsp_in_flit_i(rsp_in_flit_i),
      .rsp_in_crd_o(rsp_in_crd_o),
      .rsp_out_valid_o(rsp_out_valid_o),
      .rsp_out_flit_o(rsp_out_flit_o),
      .rsp_out_crd_i(rsp_out_crd_i),
      .dat_in_valid_i(dat_in_valid_i),
      .dat_in_flit_i(dat_in_flit_i),
      .dat_in_crd_o(dat_in_crd_o),
      .dat_out_valid_o(dat_out_valid_o),
      .dat_out_flit_o(dat_out_flit_o),
      .dat_out_crd_i(dat_out_crd_i),
      .mem_req_o(mem_req_o),
      .mem_rsp_i(mem_rsp_i),
      .io0_req_i(io0_req_i),
      .io0_rsp_o(io0_rsp_o),
      .io1_req_i(io1_req_i),
      .io1_rsp_o(io1_rsp_o),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .irq_o(irq_o),
      .way_power_off_o(way_power_off_o),
      .way_power_good_i(way_power_good_i)
  );

endmodule
