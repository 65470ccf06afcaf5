// Cover points of back-invalidates that meet a waiting access, bound inside jc_core

`include "jc_axi_read_ports.svh"

bind jc_core jc_bi_wait_cover_checker u_bi_wait_cover_checker (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
    .bi_req_valid_i(bi_req_valid_i),
    .bi_req_ready_i(bi_req_ready_o),
    .bi_req_line_i(bi_req_addr_i),
    `JC_AXI_READ_BIND,
    .fl_valid_i(dc_fl_valid),
    .fl_ready_i(lsu_fl_ready),
    .dr_valid_i(lsu_dr_valid),
    .dr_paddr_i(lsu_dr_paddr),
    .lk_req_valid_i(lsu_lk_req_valid),
    .lk_req_ready_i(dc_lk_req_ready),
    .lk_req_kind_i(lsu_lk_req_kind),
    .lk_req_paddr_i(lsu_lk_req_paddr),
    .ptw_req_valid_i(mmu_ptw_req_valid),
    .ptw_req_ready_i(dc_ptw_req_ready),
    .ptw_req_id_i(mmu_ptw_req_id),
    .ptw_rsp_valid_i(dc_ptw_rsp_valid),
    .ptw_rsp_id_i(dc_ptw_rsp_id)
);
