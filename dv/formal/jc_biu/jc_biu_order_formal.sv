// Write-back and read order proof harness

module jc_biu_order_formal (
    clk_i,
    axi_awready_i,
    axi_wready_i,
    axi_bid_i,
    axi_bresp_i,
    axi_bvalid_i,
    axi_arready_i,
    axi_rid_i,
    axi_rdata_i,
    axi_rresp_i,
    axi_rlast_i,
    axi_rvalid_i,
    bi_req_valid_i,
    bi_req_addr_i,
    bi_rsp_ready_i,
    apb_psel_i,
    apb_penable_i,
    apb_pwrite_i,
    apb_paddr_i,
    apb_pwdata_i,
    dc_rd_req_valid_i,
    dc_rd_req_mshr_i,
    dc_rd_req_line_i,
    dc_rd_req_pf_i,
    dc_fill_ready_i,
    dc_wb_req_valid_i,
    dc_wb_req_idx_i,
    dc_wb_req_line_i,
    dc_wb_req_data_i,
    dc_wb_done_ready_i,
    dc_io_rd_req_valid_i,
    dc_io_rd_req_hart_i,
    dc_io_rd_req_addr_i,
    dc_io_rd_req_size_i,
    dc_io_rd_rsp_ready_i,
    dc_io_wr_req_valid_i,
    dc_io_wr_req_hart_i,
    dc_io_wr_req_addr_i,
    dc_io_wr_req_size_i,
    dc_io_wr_req_data_i,
    dc_io_wr_req_strb_i,
    dc_io_wr_rsp_ready_i,
    fe_rd_req_valid_i,
    fe_rd_req_hart_i,
    fe_rd_req_line_i,
    fe_fill_ready_i,
    bi_dc_done_valid_i,
    bi_dc_done_slot_i,
    bi_fe_done_valid_i,
    bi_fe_done_slot_i,
    err_evt_valid_i,
    err_evt_code_i,
    err_evt_array_i,
    err_evt_hart_i,
    err_evt_addr_i,
    inj_done_i,
    mshr_busy_i,
    ra_active_i,
    evt_instret_i,
    evt_ra_entered_i,
    evt_ra_flt_short_i,
    evt_ra_flt_overlap_i,
    evt_ra_flt_useless_i,
    evt_pf_issued_i,
    evt_pf_dropped_i
);

  `include "jc_params.vh"
  `include "jc_apb.vh"
  `include "jc_biu_defs.vh"

  localparam NUM_HARTS = 2;
  localparam RAW = APB_RA_LIMIT_W;

  input logic clk_i;
  input logic axi_awready_i;
  input logic axi_wready_i;
  input logic [AXI_ID_W-1:0] axi_bid_i;
  input logic [1:0] axi_bresp_i;
  input logic axi_bvalid_i;
  input logic axi_arready_i;
  input logic [AXI_ID_W-1:0] axi_rid_i;
  input logic [AXI_DATA_W-1:0] axi_rdata_i;
  input logic [1:0] axi_rresp_i;
  input logic axi_rlast_i;
  input logic axi_rvalid_i;
  input logic bi_req_valid_i;
  input logic [LINE_ADDR_W-1:0] bi_req_addr_i;
  input logic bi_rsp_ready_i;
  input logic apb_psel_i;
  input logic apb_penable_i;
  input logic apb_pwrite_i;
  input logic [APB_ADDR_W-1:0] apb_paddr_i;
  input logic [APB_DATA_W-1:0] apb_pwdata_i;
  input logic dc_rd_req_valid_i;
  input logic [MSHR_IDX_W-1:0] dc_rd_req_mshr_i;
  input logic [LINE_ADDR_W-1:0] dc_rd_req_line_i;
  input logic dc_rd_req_pf_i;
  input logic dc_fill_ready_i;
  input logic dc_wb_req_valid_i;
  input logic [WBB_IDX_W-1:0] dc_wb_req_idx_i;
  input logic [LINE_ADDR_W-1:0] dc_wb_req_line_i;
  input logic [BIU_LINE_DATA_W-1:0] dc_wb_req_data_i;
  input logic dc_wb_done_ready_i;
  input logic dc_io_rd_req_valid_i;
  input logic [HART_W-1:0] dc_io_rd_req_hart_i;
  input logic [PADDR_W-1:0] dc_io_rd_req_addr_i;
  input logic [BIU_IO_SIZE_W-1:0] dc_io_rd_req_size_i;
  input logic dc_io_rd_rsp_ready_i;
  input logic dc_io_wr_req_valid_i;
  input logic [HART_W-1:0] dc_io_wr_req_hart_i;
  input logic [PADDR_W-1:0] dc_io_wr_req_addr_i;
  input logic [BIU_IO_SIZE_W-1:0] dc_io_wr_req_size_i;
  input logic [BIU_IO_DATA_W-1:0] dc_io_wr_req_data_i;
  input logic [BIU_IO_STRB_W-1:0] dc_io_wr_req_strb_i;
  input logic dc_io_wr_rsp_ready_i;
  input logic fe_rd_req_valid_i;
  input logic [HART_W-1:0] fe_rd_req_hart_i;
  input logic [LINE_ADDR_W-1:0] fe_rd_req_line_i;
  input logic fe_fill_ready_i;
  input logic bi_dc_done_valid_i;
  input logic [BIU_BI_SLOT_W-1:0] bi_dc_done_slot_i;
  input logic bi_fe_done_valid_i;
  input logic [BIU_BI_SLOT_W-1:0] bi_fe_done_slot_i;
  input logic [BIU_ERR_SRC_N-1:0] err_evt_valid_i;
  input logic [BIU_ERR_SRC_N*APB_ERR_EVT_W-1:0] err_evt_code_i;
  input logic [BIU_ERR_SRC_N*APB_ARRAY_W-1:0] err_evt_array_i;
  input logic [BIU_ERR_SRC_N*HART_W-1:0] err_evt_hart_i;
  input logic [BIU_ERR_SRC_N*PADDR_W-1:0] err_evt_addr_i;
  input logic inj_done_i;
  input logic [BIU_MSHR_CNT_W-1:0] mshr_busy_i;
  input logic [NUM_HARTS-1:0] ra_active_i;
  input logic [NUM_HARTS*BIU_INSTRET_W-1:0] evt_instret_i;
  input logic [NUM_HARTS-1:0] evt_ra_entered_i;
  input logic [NUM_HARTS-1:0] evt_ra_flt_short_i;
  input logic [NUM_HARTS-1:0] evt_ra_flt_overlap_i;
  input logic [NUM_HARTS-1:0] evt_ra_flt_useless_i;
  input logic [NUM_HARTS*BIU_PF_CNT_W-1:0] evt_pf_issued_i;
  input logic [NUM_HARTS*BIU_PF_CNT_W-1:0] evt_pf_dropped_i;
  // Outputs of the unit
  logic [AXI_ID_W-1:0] axi_awid_o;
  logic [AXI_ADDR_W-1:0] axi_awaddr_o;
  logic [AXI_LEN_W-1:0] axi_awlen_o;
  logic [2:0] axi_awsize_o;
  logic [1:0] axi_awburst_o;
  logic axi_awlock_o;
  logic [3:0] axi_awcache_o;
  logic [2:0] axi_awprot_o;
  logic axi_awvalid_o;
  logic [AXI_DATA_W-1:0] axi_wdata_o;
  logic [AXI_STRB_W-1:0] axi_wstrb_o;
  logic axi_wlast_o;
  logic axi_wvalid_o;
  logic axi_bready_o;
  logic [AXI_ID_W-1:0] axi_arid_o;
  logic [AXI_ADDR_W-1:0] axi_araddr_o;
  logic [AXI_LEN_W-1:0] axi_arlen_o;
  logic [2:0] axi_arsize_o;
  logic [1:0] axi_arburst_o;
  logic axi_arlock_o;
  logic [3:0] axi_arcache_o;
  logic [2:0] axi_arprot_o;
  logic axi_arvalid_o;
  logic axi_rready_o;
  logic bi_req_ready_o;
  logic bi_rsp_valid_o;
  logic [LINE_ADDR_W-1:0] bi_rsp_addr_o;
  logic [APB_DATA_W-1:0] apb_prdata_o;
  logic apb_pready_o;
  logic apb_pslverr_o;
  logic err_irq_o;
  logic dc_rd_req_ready_o;
  logic dc_fill_valid_o;
  logic [MSHR_IDX_W-1:0] dc_fill_mshr_o;
  logic [BIU_BEAT_W-1:0] dc_fill_beat_o;
  logic dc_fill_last_o;
  logic [AXI_DATA_W-1:0] dc_fill_data_o;
  logic dc_fill_err_o;
  logic dc_wb_req_ready_o;
  logic dc_wb_done_valid_o;
  logic [WBB_IDX_W-1:0] dc_wb_done_idx_o;
  logic dc_wb_done_err_o;
  logic dc_io_rd_req_ready_o;
  logic dc_io_rd_rsp_valid_o;
  logic [HART_W-1:0] dc_io_rd_rsp_hart_o;
  logic [BIU_IO_DATA_W-1:0] dc_io_rd_rsp_data_o;
  logic dc_io_rd_rsp_err_o;
  logic dc_io_wr_req_ready_o;
  logic dc_io_wr_rsp_valid_o;
  logic [HART_W-1:0] dc_io_wr_rsp_hart_o;
  logic dc_io_wr_rsp_err_o;
  logic fe_rd_req_ready_o;
  logic fe_fill_valid_o;
  logic [HART_W-1:0] fe_fill_hart_o;
  logic [BIU_BEAT_W-1:0] fe_fill_beat_o;
  logic fe_fill_last_o;
  logic [AXI_DATA_W-1:0] fe_fill_data_o;
  logic fe_fill_err_o;
  logic bi_inv_valid_o;
  logic [BIU_BI_SLOT_W-1:0] bi_inv_slot_o;
  logic [LINE_ADDR_W-1:0] bi_inv_line_o;
  logic inj_arm_o;
  logic inj_double_o;
  logic [APB_ARRAY_W-1:0] inj_target_o;
  logic [APB_ERR_INJ_POS_W-1:0] inj_bit0_o;
  logic [APB_ERR_INJ_POS_W-1:0] inj_bit1_o;
  logic [APB_SMT_CTRL_RA_YIELD_W-1:0] smt_ra_yield_o;
  logic [APB_SMT_CTRL_PF_CAP_W-1:0] smt_pf_cap_o;
  logic [NUM_HARTS-1:0] ra_en_o;
  logic [NUM_HARTS-1:0] ra_short_en_o;
  logic [NUM_HARTS-1:0] ra_overlap_en_o;
  logic [NUM_HARTS-1:0] ra_useless_en_o;
  logic [NUM_HARTS*RAW-1:0] ra_threshold_o;
  logic [NUM_HARTS*RAW-1:0] ra_short_limit_o;
  logic [NUM_HARTS*APB_CAP_A_ROB_W-1:0] cap_rob_o;
  logic [NUM_HARTS*APB_CAP_A_LQ_W-1:0] cap_lq_o;
  logic [NUM_HARTS*APB_CAP_A_SQ_W-1:0] cap_sq_o;
  logic [NUM_HARTS*APB_CAP_A_SNAP_W-1:0] cap_snap_o;
  logic [NUM_HARTS*APB_CAP_B_IQ_W-1:0] cap_iq_a_o;
  logic [NUM_HARTS*APB_CAP_B_IQ_W-1:0] cap_iq_b_o;
  logic [NUM_HARTS*APB_CAP_B_IQ_W-1:0] cap_iq_mem_o;
  logic [NUM_HARTS*APB_CAP_B_IQ_W-1:0] cap_iq_fp_o;
  logic [NUM_HARTS*APB_CAP_C_COMMIT_W-1:0] cap_commit_o;

  // Reset for the first cycle only
  logic rst_ni = 1'b0;
  always_ff @(posedge clk_i) rst_ni <= 1'b1;

  jc_biu #(
      .NUM_HARTS(2)
  ) u_biu (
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
      .axi_rready_o(axi_rready_o),
      .bi_req_valid_i(bi_req_valid_i),
      .bi_req_addr_i(bi_req_addr_i),
      .bi_req_ready_o(bi_req_ready_o),
      .bi_rsp_valid_o(bi_rsp_valid_o),
      .bi_rsp_addr_o(bi_rsp_addr_o),
      .bi_rsp_ready_i(bi_rsp_ready_i),
      .apb_psel_i(apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i(apb_pwrite_i),
      .apb_paddr_i(apb_paddr_i),
      .apb_pwdata_i(apb_pwdata_i),
      .apb_prdata_o(apb_prdata_o),
      .apb_pready_o(apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .err_irq_o(err_irq_o),
      .dc_rd_req_valid_i(dc_rd_req_valid_i),
      .dc_rd_req_ready_o(dc_rd_req_ready_o),
      .dc_rd_req_mshr_i(dc_rd_req_mshr_i),
      .dc_rd_req_line_i(dc_rd_req_line_i),
      .dc_rd_req_pf_i(dc_rd_req_pf_i),
      .dc_fill_valid_o(dc_fill_valid_o),
      .dc_fill_ready_i(dc_fill_ready_i),
      .dc_fill_mshr_o(dc_fill_mshr_o),
      .dc_fill_beat_o(dc_fill_beat_o),
      .dc_fill_last_o(dc_fill_last_o),
      .dc_fill_data_o(dc_fill_data_o),
      .dc_fill_err_o(dc_fill_err_o),
      .dc_wb_req_valid_i(dc_wb_req_valid_i),
      .dc_wb_req_ready_o(dc_wb_req_ready_o),
      .dc_wb_req_idx_i(dc_wb_req_idx_i),
      .dc_wb_req_line_i(dc_wb_req_line_i),
      .dc_wb_req_data_i(dc_wb_req_data_i),
      .dc_wb_done_valid_o(dc_wb_done_valid_o),
      .dc_wb_done_ready_i(dc_wb_done_ready_i),
      .dc_wb_done_idx_o(dc_wb_done_idx_o),
      .dc_wb_done_err_o(dc_wb_done_err_o),
      .dc_io_rd_req_valid_i(dc_io_rd_req_valid_i),
      .dc_io_rd_req_ready_o(dc_io_rd_req_ready_o),
      .dc_io_rd_req_hart_i(dc_io_rd_req_hart_i),
      .dc_io_rd_req_addr_i(dc_io_rd_req_addr_i),
      .dc_io_rd_req_size_i(dc_io_rd_req_size_i),
      .dc_io_rd_rsp_valid_o(dc_io_rd_rsp_valid_o),
      .dc_io_rd_rsp_ready_i(dc_io_rd_rsp_ready_i),
      .dc_io_rd_rsp_hart_o(dc_io_rd_rsp_hart_o),
      .dc_io_rd_rsp_data_o(dc_io_rd_rsp_data_o),
      .dc_io_rd_rsp_err_o(dc_io_rd_rsp_err_o),
      .dc_io_wr_req_valid_i(dc_io_wr_req_valid_i),
      .dc_io_wr_req_ready_o(dc_io_wr_req_ready_o),
      .dc_io_wr_req_hart_i(dc_io_wr_req_hart_i),
      .dc_io_wr_req_addr_i(dc_io_wr_req_addr_i),
      .dc_io_wr_req_size_i(dc_io_wr_req_size_i),
      .dc_io_wr_req_data_i(dc_io_wr_req_data_i),
      .dc_io_wr_req_strb_i(dc_io_wr_req_strb_i),
      .dc_io_wr_rsp_valid_o(dc_io_wr_rsp_valid_o),
      .dc_io_wr_rsp_ready_i(dc_io_wr_rsp_ready_i),
      .dc_io_wr_rsp_hart_o(dc_io_wr_rsp_hart_o),
      .dc_io_wr_rsp_err_o(dc_io_wr_rsp_err_o),
      .fe_rd_req_valid_i(fe_rd_req_valid_i),
      .fe_rd_req_ready_o(fe_rd_req_ready_o),
      .fe_rd_req_hart_i(fe_rd_req_hart_i),
      .fe_rd_req_line_i(fe_rd_req_line_i),
      .fe_fill_valid_o(fe_fill_valid_o),
      .fe_fill_ready_i(fe_fill_ready_i),
      .fe_fill_hart_o(fe_fill_hart_o),
      .fe_fill_beat_o(fe_fill_beat_o),
      .fe_fill_last_o(fe_fill_last_o),
      .fe_fill_data_o(fe_fill_data_o),
      .fe_fill_err_o(fe_fill_err_o),
      .bi_inv_valid_o(bi_inv_valid_o),
      .bi_inv_slot_o(bi_inv_slot_o),
      .bi_inv_line_o(bi_inv_line_o),
      .bi_dc_done_valid_i(bi_dc_done_valid_i),
      .bi_dc_done_slot_i(bi_dc_done_slot_i),
      .bi_fe_done_valid_i(bi_fe_done_valid_i),
      .bi_fe_done_slot_i(bi_fe_done_slot_i),
      .err_evt_valid_i(err_evt_valid_i),
      .err_evt_code_i(err_evt_code_i),
      .err_evt_array_i(err_evt_array_i),
      .err_evt_hart_i(err_evt_hart_i),
      .err_evt_addr_i(err_evt_addr_i),
      .inj_done_i(inj_done_i),
      .inj_arm_o(inj_arm_o),
      .inj_double_o(inj_double_o),
      .inj_target_o(inj_target_o),
      .inj_bit0_o(inj_bit0_o),
      .inj_bit1_o(inj_bit1_o),
      .smt_ra_yield_o(smt_ra_yield_o),
      .smt_pf_cap_o(smt_pf_cap_o),
      .ra_en_o(ra_en_o),
      .ra_short_en_o(ra_short_en_o),
      .ra_overlap_en_o(ra_overlap_en_o),
      .ra_useless_en_o(ra_useless_en_o),
      .ra_threshold_o(ra_threshold_o),
      .ra_short_limit_o(ra_short_limit_o),
      .cap_rob_o(cap_rob_o),
      .cap_lq_o(cap_lq_o),
      .cap_sq_o(cap_sq_o),
      .cap_snap_o(cap_snap_o),
      .cap_iq_a_o(cap_iq_a_o),
      .cap_iq_b_o(cap_iq_b_o),
      .cap_iq_mem_o(cap_iq_mem_o),
      .cap_iq_fp_o(cap_iq_fp_o),
      .cap_commit_o(cap_commit_o),
      .mshr_busy_i(mshr_busy_i),
      .ra_active_i(ra_active_i),
      .evt_instret_i(evt_instret_i),
      .evt_ra_entered_i(evt_ra_entered_i),
      .evt_ra_flt_short_i(evt_ra_flt_short_i),
      .evt_ra_flt_overlap_i(evt_ra_flt_overlap_i),
      .evt_ra_flt_useless_i(evt_ra_flt_useless_i),
      .evt_pf_issued_i(evt_pf_issued_i),
      .evt_pf_dropped_i(evt_pf_dropped_i)
  );

  // One line watched through the whole run, chosen freely at reset
  logic [LINE_ADDR_W-1:0] watch_q;
  always_ff @(posedge clk_i) if (!rst_ni) watch_q <= dc_wb_req_line_i;

  // Environment: no back-invalidate, APB access, I/O access or error event in this proof
  always_comb begin
    assume (!bi_req_valid_i);
    assume (!apb_psel_i);
    assume (!dc_io_rd_req_valid_i);
    assume (!dc_io_wr_req_valid_i);
    assume (!err_evt_valid_i);
    assume (!inj_done_i);
    assume (!bi_dc_done_valid_i);
    assume (!bi_fe_done_valid_i);
  end

  // Requesters hold a request until it is taken (jc_core interface, handshakes)
  logic wb_hold_q;
  logic [WBB_IDX_W-1:0] wb_idx_q;
  logic [LINE_ADDR_W-1:0] wb_line_q;
  logic rd_hold_q;
  logic [MSHR_IDX_W-1:0] rd_mshr_q;
  logic [LINE_ADDR_W-1:0] rd_line_q;
  logic fe_hold_q;
  logic fe_hart_q;
  logic [LINE_ADDR_W-1:0] fe_line_q;
  always_ff @(posedge clk_i) begin
    wb_hold_q <= rst_ni && dc_wb_req_valid_i && !dc_wb_req_ready_o;
    wb_idx_q <= dc_wb_req_idx_i;
    wb_line_q <= dc_wb_req_line_i;
    rd_hold_q <= rst_ni && dc_rd_req_valid_i && !dc_rd_req_ready_o;
    rd_mshr_q <= dc_rd_req_mshr_i;
    rd_line_q <= dc_rd_req_line_i;
    fe_hold_q <= rst_ni && fe_rd_req_valid_i && !fe_rd_req_ready_o;
    fe_hart_q <= fe_rd_req_hart_i;
    fe_line_q <= fe_rd_req_line_i;
  end
  always_comb begin
    if (wb_hold_q) assume (dc_wb_req_valid_i && dc_wb_req_idx_i == wb_idx_q && dc_wb_req_line_i == wb_line_q);
    if (rd_hold_q) assume (dc_rd_req_valid_i && dc_rd_req_mshr_i == rd_mshr_q && dc_rd_req_line_i == rd_line_q);
    if (fe_hold_q) assume (fe_rd_req_valid_i && fe_rd_req_hart_i == fe_hart_q && fe_rd_req_line_i == fe_line_q);
  end

  // A write-back entry, an MSHR and an L1I port have one request at a time, until its
  // completion or last fill beat
  logic [WBB_N-1:0] wb_busy_q;
  logic [MSHR_N-1:0] mshr_busy_q;
  logic [1:0] fe_busy_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wb_busy_q <= '0;
      mshr_busy_q <= '0;
      fe_busy_q <= '0;
    end else begin
      if (dc_wb_req_valid_i && dc_wb_req_ready_o) wb_busy_q[dc_wb_req_idx_i] <= 1'b1;
      if (dc_wb_done_valid_o && dc_wb_done_ready_i) wb_busy_q[dc_wb_done_idx_o] <= 1'b0;
      if (dc_rd_req_valid_i && dc_rd_req_ready_o) mshr_busy_q[dc_rd_req_mshr_i] <= 1'b1;
      if (dc_fill_valid_o && dc_fill_ready_i && dc_fill_last_o) mshr_busy_q[dc_fill_mshr_o] <= 1'b0;
      if (fe_rd_req_valid_i && fe_rd_req_ready_o) fe_busy_q[fe_rd_req_hart_i] <= 1'b1;
      if (fe_fill_valid_o && fe_fill_ready_i && fe_fill_last_o) fe_busy_q[fe_fill_hart_o] <= 1'b0;
    end
  end
  always_comb begin
    if (!wb_hold_q && dc_wb_req_valid_i) assume (!wb_busy_q[dc_wb_req_idx_i]);
    if (!rd_hold_q && dc_rd_req_valid_i) assume (!mshr_busy_q[dc_rd_req_mshr_i]);
    if (!fe_hold_q && fe_rd_req_valid_i) assume (!fe_busy_q[fe_rd_req_hart_i]);
  end

  // The L2 answers a write only after its AW request and all of its W beats. This proof lets
  // it answer only while every accepted write has all its beats.
  logic [WBB_N-1:0] aw_acc_q;
  logic [LINE_ADDR_W-1:0] aw_line_q[WBB_N];
  logic [3:0] aw_count_q;
  logic [3:0] wlast_count_q;
  logic aw_take;
  logic w_last_take;
  logic b_take;
  assign aw_take = axi_awvalid_o && axi_awready_i;
  assign w_last_take = axi_wvalid_o && axi_wready_i && axi_wlast_o;
  assign b_take = axi_bvalid_i && axi_bready_o;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_acc_q <= '0;
      aw_count_q <= '0;
      wlast_count_q <= '0;
    end else begin
      aw_count_q <= aw_count_q + {3'd0, aw_take} - {3'd0, b_take};
      wlast_count_q <= wlast_count_q + {3'd0, w_last_take} - {3'd0, b_take};
      if (b_take && axi_bid_i < WBB_N) aw_acc_q[axi_bid_i[WBB_IDX_W-1:0]] <= 1'b0;
      if (aw_take && axi_awid_o < WBB_N) begin
        aw_acc_q[axi_awid_o[WBB_IDX_W-1:0]] <= 1'b1;
        aw_line_q[axi_awid_o[WBB_IDX_W-1:0]] <= axi_awaddr_o[AXI_ADDR_W-1:LINE_OFF_W];
      end
    end
  end
  always_comb begin
    assume (!axi_bvalid_i || (axi_bid_i < WBB_N && aw_acc_q[axi_bid_i[WBB_IDX_W-1:0]] &&
                              aw_count_q == wlast_count_q));
  end

  // A write-back of the watched line on AW or waiting for its B response
  logic wb_live;
  always_comb begin
    wb_live = axi_awvalid_o && axi_awid_o < WBB_N && axi_awaddr_o[AXI_ADDR_W-1:LINE_OFF_W] == watch_q;
    for (int e = 0; e < WBB_N; e++) if (aw_acc_q[e] && aw_line_q[e] == watch_q) wb_live = 1'b1;
  end

  always_comb begin
    if (rst_ni) begin
      // A read of a line waits for the B response of its write-back, and a write-back waits
      // for the AR handshake of a read of its line (jc_biu document, Where requests meet)
      assert (!(axi_arvalid_o && axi_araddr_o[AXI_ADDR_W-1:LINE_OFF_W] == watch_q && wb_live));
      // Reachable within the depth: a read request of the line meets its write-back
      cover (wb_live && dc_rd_req_valid_i && dc_rd_req_line_i == watch_q);
      cover (aw_acc_q != '0 && axi_arvalid_o && axi_araddr_o[AXI_ADDR_W-1:LINE_OFF_W] == watch_q);
    end
  end

endmodule
