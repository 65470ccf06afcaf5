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
