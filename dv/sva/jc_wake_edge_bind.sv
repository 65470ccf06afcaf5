// Short sleeps and wakes, bound inside jc_core

`include "jc_axi_read_ports.svh"

bind jc_core jc_wake_edge_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_wake_edge_checker (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
    `JC_AXI_READ_BIND,
    .trc_valid_i(trc_valid_o),
    .trc_hart_i(trc_hart_o),
    .trc_pc_i(trc_pc_o),
    .trc_insn_i(trc_insn_o),
    .trc_trap_i(trc_trap_o),
    .irq_meip_i(irq_meip_i)
);
