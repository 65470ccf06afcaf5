// Proof checker binds of jc_rob

bind jc_rob jc_rob_sel_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_sel_checker (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (u_sel.valid_i),
    .cmp_i    (u_sel.cmp_i),
    .kind_i   (u_sel.kind_i),
    .blocked_i(u_sel.blocked_i),
    .cap_i    (u_sel.cap_i),
    .act_o    (u_sel.act_o),
    .mask_o   (u_sel.mask_o),
    .lanes_o  (u_sel.lanes_o),
    .br_o     (u_sel.br_o),
    .flush_o  (u_sel.flush_o),
    .start_o  (u_sel.start_o),
    .drained_i(u_sel.drained_i)
);

bind jc_rob jc_rob_csr_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_csr_checker (
    .act(act),
    .*
);
