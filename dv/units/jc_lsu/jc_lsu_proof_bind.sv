// Proof checker binds of jc_lsu

bind jc_lsu jc_lsu_sq_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_sq_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .al_valid         (sq_al),
    .al_idx           (ds_sq_idx_i),
    .al_hart          (ds_hart_i),
    .sq_v             (sq_v),
    .sq_hart          (sq_hart),
    .sq_cm            (u_sq.sq_cm_q),
    .sq_atom          (sq_atom),
    .sq_old           (sq_old),
    .d_stage          (u_drain.d_load),
    .d_idx            (u_drain.c_idx),
    .i_stage          (u_drain.i_free && u_drain.i_found),
    .i_idx            (u_drain.i_idx),
    .dr_valid_o       (dr_valid_o),
    .dr_ready_i       (dr_ready_i),
    .dr_hart_o        (dr_hart_o),
    .dr_sq_idx_o      (dr_sq_idx_o),
    .io_wr_req_valid_o(io_wr_req_valid_o),
    .io_wr_req_ready_i(io_wr_req_ready_i),
    .io_idx           (u_drain.iq_idx_q)
);
