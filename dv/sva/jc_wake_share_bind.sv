// MSHR share of a hart in WFI, bound inside jc_core

bind jc_core jc_wake_share_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_wake_share_checker (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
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
    .trc_pc_i(trc_pc_o),
    .trc_insn_i(trc_insn_o),
    .trc_trap_i(trc_trap_o),
    .trc_st_valid_i(trc_st_valid_o),
    .trc_st_addr_i(trc_st_addr_o),
    .dr_valid_i(lsu_dr_valid),
    .dr_hart_i(lsu_dr_hart)
);
