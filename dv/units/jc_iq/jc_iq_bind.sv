// Checkers bound into jc_iq for the unit test

bind jc_iq_queue jc_iq_queue_checker #(
    .NUM_HARTS(NUM_HARTS),
    .N        (N),
    .NW       (NW)
) u_queue_chk (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_q (iq_valid_q),
    .issued_q(iq_issued_q),
    .older   (older_o),
    .wr_go   (iq_wr_go),
    .alloc   (iq_alloc),
    .gnt0    (gnt0_i),
    .gnt1    (gnt1_i),
    .rdy     (rdy_o),
    .free_o  (free_o),
    .used_o  (used_o)
);

bind jc_iq_issue jc_iq_pick_checker #(
    .N(N)
) u_pick_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .older_i     (iq_older),
    .first_i     (first_i),
    .second_i    (second_i),
    .gnt_first_o (iq_gnt0),
    .gnt_second_o(iq_gnt1)
);

bind jc_iq jc_iq_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .p1_wb_valid_i    (p1_wb_valid_i),
    .iv1_we           (iv1_we),
    .p3_wb_valid_i    (p3_wb_valid_i),
    .hx_wb_valid_i    (hx_wb_valid_i),
    .iv3_we           (iv3_we),
    .p6_int_wb_valid_i(p6_int_wb_valid_i),
    .fv_int_we        (fv_int_we),
    .p6_fp_wb_valid_i (p6_fp_wb_valid_i),
    .fv_fp_we         (fv_fp_we),
    .wb_int_valid_o   (wb_int_valid_o),
    .wb_int_preg_o    (wb_int_preg_o),
    .wb_fp_valid_o    (wb_fp_valid_o),
    .wb_fp_preg_o     (wb_fp_preg_o),
    .mul_ex           (iq_mul_ex),
    .div_busy_i       (div_busy_i),
    .div_wb_req_i     (div_wb_req_i),
    .fdiv_busy_i      (fdiv_busy_i),
    .fdiv_wb_req_i    (fdiv_wb_req_i),
    .p0_gnt           (p0_gnt),
    .p0_g_kind        (p0_g_kind),
    .p2_gnt           (p2_gnt),
    .p2_g_kind        (p2_g_kind),
    .p6_gnt           (p6_gnt),
    .p6_g_kind        (p6_g_kind),
    .p6_g_inv         (p6_g_inv),
    .lsu_slot_req_i   (lsu_slot_req_i),
    .p4_gnt           (p4_gnt),
    .p5_gnt           (p5_gnt)
);
