// Cover points of one hart's misses beside a sleeping hart, bound to the ports of jc_core

`include "jc_axi_read_ports.svh"

bind jc_core jc_mlp_cover_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_mlp_cover_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    `JC_AXI_READ_BIND,
    .trc_valid_i(trc_valid_o),
    .trc_hart_i(trc_hart_o),
    .trc_insn_i(trc_insn_o),
    .trc_trap_i(trc_trap_o),
    .trc_st_valid_i(trc_st_valid_o),
    .trc_st_addr_i(trc_st_addr_o)
);
