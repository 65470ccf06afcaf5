// Checkers of the data cache test

bind jc_biu jc_biu_checker #(.NUM_HARTS(NUM_HARTS)) u_biu_checker (.*);

bind jc_dc_bench jc_axi_checker u_axi_checker (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .axi_awid_o   (awid),
    .axi_awaddr_o (awaddr),
    .axi_awlen_o  (awlen),
    .axi_awsize_o (awsize),
    .axi_awburst_o(awburst),
    .axi_awlock_o (awlock),
    .axi_awcache_o(awcache),
    .axi_awprot_o (awprot),
    .axi_awvalid_o(awvalid),
    .axi_awready_i(awready),
    .axi_wdata_o  (wdata),
    .axi_wstrb_o  (wstrb),
    .axi_wlast_o  (wlast),
    .axi_wvalid_o (wvalid),
    .axi_wready_i (wready),
    .axi_bid_i    (bid),
    .axi_bresp_i  (bresp),
    .axi_bvalid_i (bvalid),
    .axi_bready_o (bready),
    .axi_arid_o   (arid),
    .axi_araddr_o (araddr),
    .axi_arlen_o  (arlen),
    .axi_arsize_o (arsize),
    .axi_arburst_o(arburst),
    .axi_arlock_o (arlock),
    .axi_arcache_o(arcache),
    .axi_arprot_o (arprot),
    .axi_arvalid_o(arvalid),
    .axi_arready_i(arready),
    .axi_rid_i    (rid),
    .axi_rdata_i  (rdata),
    .axi_rresp_i  (rresp),
    .axi_rlast_i  (rlast),
    .axi_rvalid_i (rvalid),
    .axi_rready_o (rready)
);

bind jc_dc_bench jc_bi_checker u_bi_checker (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .bi_req_valid_i(bi_req_valid),
    .bi_req_addr_i (bi_req_addr),
    .bi_req_ready_o(bi_req_ready),
    .bi_rsp_valid_o(bi_rsp_valid),
    .bi_rsp_addr_o (bi_rsp_addr),
    .bi_rsp_ready_i(bi_rsp_ready)
);

bind jc_dc jc_dc_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_dc_checker (
    .pf_alloc       (u_mshr.pf_alloc),
    .pf_count       (u_mshr.pf_count),
    .wbb_busy       (wbb_busy),
    .wbb_lines      (wbb_lines),
    .mp_rd_banks    (rd_banks),
    .mp_wr_banks    (wr_banks),
    .ld_re          (da_re),
    .ld_bank        (da_bank),
    .ld_row         (da_row),
    .lock_valid     (lock_valid),
    .lock_set       (lock_set),
    .lock_way       (lock_way),
    .mp2_drain_write(|wr_banks && (u_mpipe.mp2_op == 3'd6)),
    .mp2_set        (u_mpipe.mp2_set),
    .mp2_way        (u_mpipe.mp2_way),
    .mshr_free      (u_mshr.free_count),
    .mshr_held      (u_mshr.held),
    .mshr_guard     (u_mshr.guard),
    .mshr_keep      (u_mshr.keep_one),
    .mshr_alloc_req (u_mshr.req_alloc),
    .rpt_drain_done (rpt_valid && (rpt_op == 3'd6) && (rpt_outcome != 3'd1)),
    .mp_cross_pair  (u_mpipe.mp2_v && (u_mpipe.mp2_op == 3'd6) && u_mpipe.mp2_hit && !u_mpipe.mp2_cancel &&
                     u_mpipe.mp1_v && (u_mpipe.mp1_op == 3'd6) && u_mpipe.mp1_miss_mshr && !u_mpipe.mp1_cancel &&
                     (u_mpipe.mp1_hart != u_mpipe.mp2_hart)),
    .*
);
