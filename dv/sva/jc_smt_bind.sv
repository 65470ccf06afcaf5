// Two-hart checkers bound inside jc_core

bind jc_core jc_smt_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_smt_checker (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
    .cap_rob_i(core_cap_rob),
    .cap_iqa_i(core_cap_iqa),
    .cap_iqb_i(core_cap_iqb),
    .cap_iqm_i(core_cap_iqm),
    .cap_iqf_i(core_cap_iqf),
    .cap_lq_i(core_cap_lq),
    .cap_sq_i(core_cap_sq),
    .cap_commit_i(biu_cap_commit),
    .rob_used_i(rob_used),
    .iqa_used_i(iq_iqa_used),
    .iqb_used_i(iq_iqb_used),
    .iqm_used_i(iq_iqm_used),
    .iqf_used_i(iq_iqf_used),
    .lq_used_i(lsu_lq_used),
    .sq_used_i(lsu_sq_used),
    .trc_valid_i(trc_valid_o),
    .trc_hart_i(trc_hart_o),
    .trc_trap_i(trc_trap_o),
    .trc_intr_i(trc_intr_o),
    .sleep_i(rob_sleep),
    .ra_active_i(ra_active),
    .irq_mtip_i(irq_mtip_i),
    .flush_valid_i(rob_flush_valid),
    .flush_hart_i(rob_flush_hart)
);

bind jc_core jc_smt_snap_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_smt_snap_checker (
    .clk_i      (clk_i),
    .rst_ni     (core_rst_n),
    .cap_snap_i (core_cap_snap),
    .snap_used_i(u_ren.snap_used)
);
