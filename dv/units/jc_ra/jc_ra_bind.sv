// Checkers bound into the runahead controller's testbench

bind jc_ra_harness jc_ra_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_ra_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .ra_en_i             (ra_en_i),
    .irq_pending_i       (irq_pending_i),
    .flush_valid_i       (flush_valid_i),
    .flush_hart_i        (flush_hart_i),
    .flush_ra_exit_i     (flush_ra_exit_i),
    .smt_pf_cap_i        (smt_pf_cap_i),
    .pf_busy_i           (pf_busy_i),
    .mshr_kept_i         (mshr_kept_i),
    .cm_valid_i          (cm_valid_i),
    .cm_hart_i           (cm_hart_i),
    .cm_ra_i             (cm_ra_i),
    .ra_enter_o          (ra_enter_o),
    .ra_active_o         (ra_active_o),
    .ra_exit_o           (ra_exit_o),
    .ra_exit_req_o       (ra_exit_req_o),
    .ra_exit_pc_o        (ra_exit_pc_o),
    .ra_dst_valid_o      (ra_dst_valid_o),
    .fetch_stop_o        (fetch_stop_o),
    .hart_yield_o        (hart_yield_o),
    .evt_ra_entered_o    (evt_ra_entered_o),
    .evt_ra_flt_short_o  (evt_ra_flt_short_o),
    .evt_ra_flt_overlap_o(evt_ra_flt_overlap_o),
    .evt_ra_flt_useless_o(evt_ra_flt_useless_o),
    .obs_trc_valid_i     (obs_trc_valid),
    .obs_trc_hart_i      (obs_trc_hart),
    .obs_cm_store_i      (obs_cm_store),
    .obs_drain_valid_i   (obs_drain_valid),
    .obs_drain_hart_i    (obs_drain_hart),
    .obs_csr_we_i        (obs_csr_we),
    .obs_lk_accept_i     (obs_lk_accept),
    .obs_lk_hart_i       (obs_lk_hart)
);

bind jc_ra_hart jc_ra_hart_checker #(
    .HART(HART)
) u_hart_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .state_q      (state_q),
    .blk_mshr_q   (blk_mshr_q),
    .head_mshr_i  (mark_mshr_i),
    .fill_valid_i (fill_valid_i),
    .fill_mshr_i  (fill_mshr_i),
    .irq_pending_i(irq_pending_i),
    .en_i         (en_i),
    .enter        (enter),
    .decide       (decide),
    .dec_lq_o     (dec_lq_o)
);
