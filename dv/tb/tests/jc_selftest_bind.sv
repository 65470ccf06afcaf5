// Checkers bound to the self-test's stand-ins for the core

bind jc_selftest_master jc_axi_checker u_axi_checker (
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

bind jc_selftest_master jc_bi_checker u_bi_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .bi_req_valid_i(bi_req_valid_i),
    .bi_req_addr_i(bi_req_addr_i),
    .bi_req_ready_o(bi_req_ready_o),
    .bi_rsp_valid_o(bi_rsp_valid_o),
    .bi_rsp_addr_o(bi_rsp_addr_o),
    .bi_rsp_ready_i(bi_rsp_ready_i)
);

bind jc_selftest_apb_slave jc_apb_checker u_apb_checker (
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
