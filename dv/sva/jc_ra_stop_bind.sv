// Runahead fetch stop checkers, bound into jc_ra and jc_fe on their ports

bind jc_ra jc_ra_stop_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_ra_stop_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .smt_pf_cap_i(smt_pf_cap_i),
    .pf_busy_i(pf_busy_i),
    .ra_active_o(ra_active_o),
    .fetch_stop_o(fetch_stop_o)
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
