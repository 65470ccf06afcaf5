// Runahead fetch stop checkers, bound inside jc_core and into jc_fe

bind jc_core jc_ra_stop_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_ra_stop_checker (
    .clk_i(clk_i),
    .rst_ni(u_ra.rst_ni),
    .axi_arvalid_i(axi_arvalid_o),
    .axi_arready_i(axi_arready_i),
    .axi_arid_i(axi_arid_o),
    .axi_araddr_i(axi_araddr_o[39:0]),
    .axi_arcache_i(axi_arcache_o),
    .axi_arprot_i(axi_arprot_o),
    .axi_rvalid_i(axi_rvalid_i),
    .axi_rready_i(axi_rready_o),
    .axi_rlast_i(axi_rlast_i),
    .axi_rid_i(axi_rid_i),
    .axi_awvalid_i(axi_awvalid_o),
    .axi_awready_i(axi_awready_i),
    .axi_bvalid_i(axi_bvalid_i),
    .axi_bready_i(axi_bready_o),
    .smt_pf_cap_i(u_ra.smt_pf_cap_i),
    .pf_busy_i(u_ra.pf_busy_i),
    .ra_active_i(u_ra.ra_active_o),
    .fetch_stop_i(u_ra.fetch_stop_o)
);

bind jc_fe jc_fe_stop_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_fe_stop_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ra_fetch_stop_i(ra_fetch_stop_i),
    .bp_f1_valid_o(bp_f1_valid_o),
    .bp_f1_hart_o(bp_f1_hart_o)
);
