// Page walks of a hart asleep in WFI, bound inside jc_core

`include "jc_axi_read_ports.svh"

bind jc_core jc_sleep_walk_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_sleep_walk_checker (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
    `JC_AXI_READ_BIND,
    .trc_valid_i(trc_valid_o),
    .trc_hart_i(trc_hart_o),
    .trc_pc_i(trc_pc_o),
    .trc_insn_i(trc_insn_o),
    .trc_trap_i(trc_trap_o),
    .ptw_req_valid_i(u_dc.ptw_req_valid_i),
    .ptw_req_ready_i(u_dc.ptw_req_ready_o),
    .ptw_req_id_i(u_dc.ptw_req_id_i),
    .ptw_req_hart_i(u_dc.ptw_req_hart_i),
    .ptw_req_paddr_i(u_dc.ptw_req_paddr_i),
    .ptw_rsp_valid_i(u_dc.ptw_rsp_valid_o),
    .ptw_rsp_id_i(u_dc.ptw_rsp_id_o),
    .mshr_busy_i(u_dc.mshr_busy_o)
);
