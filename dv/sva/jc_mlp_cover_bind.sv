// Cover points of one hart's misses beside a sleeping hart, bound to the ports of jc_core

bind jc_core jc_mlp_cover_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_mlp_cover_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .axi_arvalid_i(axi_arvalid_o),
    .axi_arready_i(axi_arready_i),
    .axi_arid_i(axi_arid_o),
    .axi_araddr_i(axi_araddr_o[39:0]),
    .axi_arcache_i(axi_arcache_o),
    .axi_arprot_i(axi_arprot_o),
    .axi_rvalid_i(axi_rvalid_i),
    .axi_rready_i(axi_rready_o),
    .axi_rlast_i(axi_rlast_i),
    .axi_rid_i(axi_rid_i),
    .trc_valid_i(trc_valid_o),
    .trc_hart_i(trc_hart_o),
    .trc_insn_i(trc_insn_o),
    .trc_trap_i(trc_trap_o),
    .trc_st_valid_i(trc_st_valid_o),
    .trc_st_addr_i(trc_st_addr_o)
);
