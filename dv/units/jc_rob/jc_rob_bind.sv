// Checker bound into the reorder buffer

bind jc_rob jc_rob_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rob_row_valid_o(rob_row_valid_o),
    .rob_row_o(rob_row_o),
    .rob_used_o(rob_used_o),
    .ds_rob_alloc_i(ds_rob_alloc_i),
    .ds_rob_row_i(ds_rob_row_i),
    .ds_valid_i(ds_valid_i),
    .head_valid_o(head_valid_o),
    .head_id_o(head_id_o),
    .hx_valid_i(hx_valid_i),
    .hx_hart_i(hx_hart_i),
    .hx_rob_id_i(hx_rob_id_i),
    .hx_rd_we_i(hx_rd_we_i),
    .hx_wb_valid_o(hx_wb_valid_o),
    .brk_valid_i(brk_valid_i),
    .brk_mispredict_i(brk_mispredict_i),
    .res_hart_i(res_hart_i),
    .flush_valid_o(flush_valid_o),
    .flush_hart_o(flush_hart_o),
    .flush_ra_exit_o(flush_ra_exit_o),
    .cm_valid_o(cm_valid_o),
    .cm_hart_o(cm_hart_o),
    .cm_ra_o(cm_ra_o),
    .cm_pdst_we_o(cm_pdst_we_o),
    .cm_lq_o(cm_lq_o),
    .cm_sq_o(cm_sq_o),
    .cm_br_valid_o(cm_br_valid_o),
    .rf_rd_valid_o(rf_rd_valid_o),
    .sq_lk_valid_o(sq_lk_valid_o),
    .trc_valid_o(trc_valid_o),
    .trc_hart_o(trc_hart_o),
    .trc_trap_o(trc_trap_o),
    .trc_intr_o(trc_intr_o),
    .trc_rd_we_o(trc_rd_we_o),
    .trc_st_valid_o(trc_st_valid_o),
    .lsu_hold_req_i(lsu_hold_req_i),
    .hold_ack_o(hold_ack_o),
    .drain_req_o(drain_req_o),
    .dc_clean_req_o(dc_clean_req_o),
    .dc_clean_done_i(dc_clean_done_i),
    .ic_inval_req_o(ic_inval_req_o),
    .ic_inval_done_i(ic_inval_done_i),
    .sfence_req_o(sfence_req_o),
    .sfence_done_i(sfence_done_i),
    .sleep_o(sleep_o),
    .ra_mode_i(ra_mode_i),
    .ra_exit_req_i(ra_exit_req_i),
    .ra_head_valid_o(ra_head_valid_o),
    .row_valid(u_rows.row_valid_q),
    .row_hart(u_rows.row_hart_q),
    .act(act),
    .lanes(lanes),
    .fl_used(fl_used),
    .cap_commit_i(cap_commit_i),
    .flush_pend_q(flush_pend_q),
    .eng_locked(eng_locked)
);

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
    .start_o  (u_sel.start_o)
);

bind jc_rob jc_rob_csr_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_csr_checker (
    .act(act),
    .*
);
