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

bind jc_iq jc_iq_pick_checker #(
    .N(20)
) u_pick_a_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .older_i     (qa_older),
    .first_i     (qa_first),
    .second_i    (qa_second),
    .gnt_first_o (qa_gnt0),
    .gnt_second_o(qa_gnt1)
);

bind jc_iq jc_iq_pick_checker #(
    .N(20)
) u_pick_b_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .older_i     (qb_older),
    .first_i     (qb_first),
    .second_i    (qb_second),
    .gnt_first_o (qb_gnt0),
    .gnt_second_o(qb_gnt1)
);

bind jc_iq jc_iq_pick_checker #(
    .N(24)
) u_pick_m_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .older_i     (qm_older),
    .first_i     (qm_first),
    .second_i    (qm_second),
    .gnt_first_o (qm_gnt0),
    .gnt_second_o(qm_gnt1)
);

bind jc_iq jc_iq_pick_checker #(
    .N(20)
) u_pick_f_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .older_i     (qf_older),
    .first_i     (qf_first),
    .second_i    (qf_second),
    .gnt_first_o (qf_gnt0),
    .gnt_second_o(qf_gnt1)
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
