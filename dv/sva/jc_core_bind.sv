// Checkers bound to the core's ports

bind jc_core jc_axi_checker u_axi_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .axi_awid_o(axi_awid_o),
    .axi_awaddr_o(axi_awaddr_o),
    .axi_awlen_o(axi_awlen_o),
    .axi_awsize_o(axi_awsize_o),
    .axi_awburst_o(axi_awburst_o),
    .axi_awlock_o(axi_awlock_o),
    .axi_awcache_o(axi_awcache_o),
    .axi_awprot_o(axi_awprot_o),
    .axi_awvalid_o(axi_awvalid_o),
    .axi_awready_i(axi_awready_i),
    .axi_wdata_o(axi_wdata_o),
    .axi_wstrb_o(axi_wstrb_o),
    .axi_wlast_o(axi_wlast_o),
    .axi_wvalid_o(axi_wvalid_o),
    .axi_wready_i(axi_wready_i),
    .axi_bid_i(axi_bid_i),
    .axi_bresp_i(axi_bresp_i),
    .axi_bvalid_i(axi_bvalid_i),
    .axi_bready_o(axi_bready_o),
    .axi_arid_o(axi_arid_o),
    .axi_araddr_o(axi_araddr_o),
    .axi_arlen_o(axi_arlen_o),
    .axi_arsize_o(axi_arsize_o),
    .axi_arburst_o(axi_arburst_o),
    .axi_arlock_o(axi_arlock_o),
    .axi_arcache_o(axi_arcache_o),
    .axi_arprot_o(axi_arprot_o),
    .axi_arvalid_o(axi_arvalid_o),
    .axi_arready_i(axi_arready_i),
    .axi_rid_i(axi_rid_i),
    .axi_rdata_i(axi_rdata_i),
    .axi_rresp_i(axi_rresp_i),
    .axi_rlast_i(axi_rlast_i),
    .axi_rvalid_i(axi_rvalid_i),
    .axi_rready_o(axi_rready_o)
);

bind jc_core jc_apb_checker u_apb_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .apb_psel_i(apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pwrite_i(apb_pwrite_i),
    .apb_paddr_i(apb_paddr_i),
    .apb_pwdata_i(apb_pwdata_i),
    .apb_prdata_o(apb_prdata_o),
    .apb_pready_o(apb_pready_o),
    .apb_pslverr_o(apb_pslverr_o)
);

bind jc_core jc_bi_checker u_bi_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .bi_req_valid_i(bi_req_valid_i),
    .bi_req_addr_i(bi_req_addr_i),
    .bi_req_ready_o(bi_req_ready_o),
    .bi_rsp_valid_o(bi_rsp_valid_o),
    .bi_rsp_addr_o(bi_rsp_addr_o),
    .bi_rsp_ready_i(bi_rsp_ready_i)
);

bind jc_core jc_trace_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_trace_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .trc_valid_o(trc_valid_o),
    .trc_hart_o(trc_hart_o),
    .trc_pc_o(trc_pc_o),
    .trc_insn_o(trc_insn_o),
    .trc_trap_o(trc_trap_o),
    .trc_intr_o(trc_intr_o),
    .trc_cause_o(trc_cause_o),
    .trc_tval_o(trc_tval_o),
    .trc_rd_we_o(trc_rd_we_o),
    .trc_rd_fp_o(trc_rd_fp_o),
    .trc_rd_o(trc_rd_o),
    .trc_rd_data_o(trc_rd_data_o),
    .trc_st_valid_o(trc_st_valid_o),
    .trc_st_addr_o(trc_st_addr_o),
    .trc_st_mask_o(trc_st_mask_o),
    .trc_st_data_o(trc_st_data_o)
);

// Concurrent forms of the proofs of make formal, in every top-level run
bind jc_dc_mshr jc_dc_mshr_checker u_mshr_checker (
    .state_q (state_q),
    .line_q  (line_q),
    .st_merge(st_merge),
    .st_idx  (st_idx),
    .*
);

bind jc_biu_rid jc_biu_rid_checker u_rid_checker (.*);

bind jc_biu jc_biu_order_checker u_order_checker (.*);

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

bind jc_lsu jc_lsu_sq_checker u_sq_checker (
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
    .d_stage          (u_drain.d_free && u_drain.d_found),
    .d_idx            (u_drain.d_idx),
    .i_stage          (u_drain.i_free && u_drain.i_found),
    .i_idx            (u_drain.i_idx),
    .dr_valid_o       (dr_valid_o),
    .dr_ready_i       (dr_ready_i),
    .dr_sq_idx_o      (dr_sq_idx_o),
    .io_wr_req_valid_o(io_wr_req_valid_o),
    .io_wr_req_ready_i(io_wr_req_ready_i),
    .io_idx           (u_drain.iq_idx_q)
);
