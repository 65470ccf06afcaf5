// Bind of the load/store unit checker

bind jc_lsu jc_lsu_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_jc_lsu_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ds_lq_al         (lq_al),
    .ds_sq_al         (sq_al),
    .ds_lq_idx_i      (ds_lq_idx_i),
    .ds_sq_idx_i      (ds_sq_idx_i),
    .lq_free_cnt_o    (lq_free_cnt_o),
    .lq_free_idx_o    (lq_free_idx_o),
    .sq_free_cnt_o    (sq_free_cnt_o),
    .sq_free_idx_o    (sq_free_idx_o),
    .lq_v             (lq_v),
    .sq_v             (sq_v),
    .sq_sent          (u_sq.sq_sent_q),
    .sq_cm            (u_sq.sq_cm_q),
    .sq_old           (sq_old),
    .sq_hart          (sq_hart),
    .dr_valid_o       (dr_valid_o),
    .dr_ready_i       (dr_ready_i),
    .dr_sq_idx_o      (dr_sq_idx_o),
    .dr_hart_o        (dr_hart_o),
    .dr_staged        (u_drain.dq_v_q),
    .dr_staged_idx    (u_drain.dq_idx_q),
    .io_wr_req_valid_o(io_wr_req_valid_o),
    .io_wr_req_ready_i(io_wr_req_ready_i),
    .ra_active_i      (ra_active_i),
    .lk_req_valid_o   (lk_req_valid_o),
    .lk_req_ready_i   (lk_req_ready_i),
    .lk_req_hart_o    (lk_req_hart_o),
    .io_rd_req_valid_o(io_rd_req_valid_o),
    .io_rd_req_ready_i(io_rd_req_ready_i),
    .io_rd_req_hart_o (io_rd_req_hart_o),
    .hold_ack_i       (hold_ack_i),
    .lsu_hold_req_o   (lsu_hold_req_o)
);

// Bind of the replay pick bound checker

bind jc_lsu_rpl jc_lsu_rpl_checker u_jc_lsu_rpl_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lq_rp_cand_i(lq_rp_cand_i),
    .sq_rp_cand_i(sq_rp_cand_i),
    .lq_rp_take_o(lq_rp_take_o),
    .sq_rp_take_o(sq_rp_take_o)
);
