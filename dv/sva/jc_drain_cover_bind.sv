// Cover points of drains beside store misses, bound inside jc_core

`include "jc_axi_read_ports.svh"

bind jc_core jc_drain_cover_checker #(
    .NUM_HARTS(NUM_HARTS)
) u_drain_cover_checker (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
    `JC_AXI_READ_BIND,
    .dr_valid_i(lsu_dr_valid),
    .dr_hart_i(lsu_dr_hart),
    .dr_paddr_i(lsu_dr_paddr),
    .lk_req_valid_i(lsu_lk_req_valid),
    .lk_req_hart_i(lsu_lk_req_hart),
    .io_wr_valid_i(lsu_io_wr_req_valid),
    .io_wr_hart_i(lsu_io_wr_req_hart),
    .ra_active_i(ra_active),
    .sleep_i(rob_sleep),
    .mshr_free_i(u_dc.u_mshr.free_count),
    .mshr_held_i(u_dc.u_mshr.held),
    .mshr_guard_i(u_dc.u_mshr.guard)
);
