// The grant-fairness proof's properties on every ingress of a simulation
bind dhn_ingress dhn_ingress_check #(
    .Agents(CFG.NumAgents),
    .OwedW (dhn_pkg::TxnW + 1)
) u_formal_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rsp_valid_o(rsp_valid_o),
    .rsp_flit_o (rsp_flit_o),
    .rsp_ready_i(rsp_ready_i)
);
