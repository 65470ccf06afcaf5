// Runahead fetch stop checkers, bound inside jc_core and into jc_fe

`include "jc_axi_read_ports.svh"

bind jc_core jc_ra_stop_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_ra_stop_checker (
    .clk_i(clk_i),
    .rst_ni(u_ra.rst_ni),
    `JC_AXI_READ_BIND,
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
