// Bus interface unit

module jc_biu #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    axi_awid_o,
    axi_awaddr_o,
    axi_awlen_o,
    axi_awsize_o,
    axi_awburst_o,
    axi_awlock_o,
    axi_awcache_o,
    axi_awprot_o,
    axi_awvalid_o,
    axi_awready_i,
    axi_wdata_o,
    axi_wstrb_o,
    axi_wlast_o,
    axi_wvalid_o,
    axi_wready_i,
    axi_bid_i,
    axi_bresp_i,
    axi_bvalid_i,
    axi_bready_o,
    axi_arid_o,
    axi_araddr_o,
    axi_arlen_o,
    axi_arsize_o,
    axi_arburst_o,
    axi_arlock_o,
    axi_arcache_o,
    axi_arprot_o,
    axi_arvalid_o,
    axi_arready_i,
    axi_rid_i,
    axi_rdata_i,
    axi_rresp_i,
    axi_rlast_i,
    axi_rvalid_i,
    axi_rready_o,
    bi_req_valid_i,
    bi_req_addr_i,
    bi_req_ready_o,
    bi_rsp_valid_o,
    bi_rsp_addr_o,
    bi_rsp_ready_i,
    apb_psel_i,
    apb_penable_i,
    apb_pwrite_i,
    apb_paddr_i,
    apb_pwdata_i,
    apb_prdata_o,
    apb_pready_o,
    apb_pslverr_o,
    err_irq_o,
    dc_rd_req_valid_i,
    dc_rd_req_ready_o,
    dc_rd_req_mshr_i,
    dc_rd_req_line_i,
    dc_rd_req_pf_i,
    dc_fill_valid_o,
    dc_fill_ready_i,
    dc_fill_mshr_o,
    dc_fill_beat_o,
    dc_fill_last_o,
    dc_fill_data_o,
    dc_fill_err_o,
    dc_wb_req_valid_i,
    dc_wb_req_ready_o,
    dc_wb_req_idx_i,
    dc_wb_req_line_i,
    dc_wb_req_data_i,
    dc_wb_done_valid_o,
    dc_wb_done_ready_i,
    dc_wb_done_idx_o,
    dc_wb_done_err_o,
    dc_io_rd_req_valid_i,
    dc_io_rd_req_ready_o,
    dc_io_rd_req_hart_i,
    dc_io_rd_req_addr_i,
    dc_io_rd_req_size_i,
    dc_io_rd_rsp_valid_o,
    dc_io_rd_rsp_ready_i,
    dc_io_rd_rsp_hart_o,
    dc_io_rd_rsp_data_o,
    dc_io_rd_rsp_err_o,
    dc_io_wr_req_valid_i,
    dc_io_wr_req_ready_o,
    dc_io_wr_req_hart_i,
    dc_io_wr_req_addr_i,
    dc_io_wr_req_size_i,
    dc_io_wr_req_data_i,
    dc_io_wr_req_strb_i,
    dc_io_wr_rsp_valid_o,
    dc_io_wr_rsp_ready_i,
    dc_io_wr_rsp_hart_o,
    dc_io_wr_rsp_err_o,
    fe_rd_req_valid_i,
    fe_rd_req_ready_o,
    fe_rd_req_hart_i,
    fe_rd_req_line_i,
    fe_fill_valid_o,
    fe_fill_ready_i,
    fe_fill_hart_o,
    fe_fill_beat_o,
    fe_fill_last_o,
    fe_fill_data_o,
    fe_fill_err_o,
    bi_inv_valid_o,
    bi_inv_slot_o,
    bi_inv_line_o,
    bi_inv_fly_o,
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
    inj_arm_o,
    inj_double_o,
    inj_target_o,
    inj_bit0_o,
    inj_bit1_o,
    smt_ra_yield_o,
    smt_pf_cap_o,
    ra_en_o,
    ra_short_en_o,
    ra_overlap_en_o,
    ra_useless_en_o,
    ra_threshold_o,
    ra_short_limit_o,
    cap_rob_o,
    cap_lq_o,
    cap_sq_o,
    cap_snap_o,
    cap_iq_a_o,
    cap_iq_b_o,
    cap_iq_mem_o,
    cap_iq_fp_o,
    cap_commit_o,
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

  localparam EVT_N = BIU_ERR_SRC_N + 2;
  localparam BI_TRACK_N = BIU_BI_SLOTS + 1;
  localparam RAW = APB_RA_LIMIT_W;

  input wire clk_i;
  input wire rst_ni;

  // AXI4 write address
  output wire [AXI_ID_W-1:0] axi_awid_o;
  output wire [AXI_ADDR_W-1:0] axi_awaddr_o;
  output wire [AXI_LEN_W-1:0] axi_awlen_o;
  output wire [2:0] axi_awsize_o;
  output wire [1:0] axi_awburst_o;
  output wire axi_awlock_o;
  output wire [3:0] axi_awcache_o;
  output wire [2:0] axi_awprot_o;
  output wire axi_awvalid_o;
  input wire axi_awready_i;

  // AXI4 write data
  output wire [AXI_DATA_W-1:0] axi_wdata_o;
  output wire [AXI_STRB_W-1:0] axi_wstrb_o;
  output wire axi_wlast_o;
  output wire axi_wvalid_o;
  input wire axi_wready_i;

  // AXI4 write response
  input wire [AXI_ID_W-1:0] axi_bid_i;
  input wire [1:0] axi_bresp_i;
  input wire axi_bvalid_i;
  output wire axi_bready_o;

  // AXI4 read address
  output wire [AXI_ID_W-1:0] axi_arid_o;
  output wire [AXI_ADDR_W-1:0] axi_araddr_o;
  output wire [AXI_LEN_W-1:0] axi_arlen_o;
  output wire [2:0] axi_arsize_o;
  output wire [1:0] axi_arburst_o;
  output wire axi_arlock_o;
  output wire [3:0] axi_arcache_o;
  output wire [2:0] axi_arprot_o;
  output wire axi_arvalid_o;
  input wire axi_arready_i;

  // AXI4 read data
  input wire [AXI_ID_W-1:0] axi_rid_i;
  input wire [AXI_DATA_W-1:0] axi_rdata_i;
  input wire [1:0] axi_rresp_i;
  input wire axi_rlast_i;
  input wire axi_rvalid_i;
  output wire axi_rready_o;

  // Back-invalidate port
  input wire bi_req_valid_i;
  input wire [LINE_ADDR_W-1:0] bi_req_addr_i;
  output wire bi_req_ready_o;
  output wire bi_rsp_valid_o;
  output wire [LINE_ADDR_W-1:0] bi_rsp_addr_o;
  input wire bi_rsp_ready_i;

  // APB3 slave
  input wire apb_psel_i;
  input wire apb_penable_i;
  input wire apb_pwrite_i;
  input wire [APB_ADDR_W-1:0] apb_paddr_i;
  input wire [APB_DATA_W-1:0] apb_pwdata_i;
  output wire [APB_DATA_W-1:0] apb_prdata_o;
  output wire apb_pready_o;
  output wire apb_pslverr_o;
  output wire err_irq_o;

  // jc_dc line reads and fills
  input wire dc_rd_req_valid_i;
  output wire dc_rd_req_ready_o;
  input wire [MSHR_IDX_W-1:0] dc_rd_req_mshr_i;
  input wire [LINE_ADDR_W-1:0] dc_rd_req_line_i;
  input wire dc_rd_req_pf_i;
  output wire dc_fill_valid_o;
  input wire dc_fill_ready_i;
  output wire [MSHR_IDX_W-1:0] dc_fill_mshr_o;
  output wire [BIU_BEAT_W-1:0] dc_fill_beat_o;
  output wire dc_fill_last_o;
  output wire [AXI_DATA_W-1:0] dc_fill_data_o;
  output wire dc_fill_err_o;

  // jc_dc write-backs
  input wire dc_wb_req_valid_i;
  output wire dc_wb_req_ready_o;
  input wire [WBB_IDX_W-1:0] dc_wb_req_idx_i;
  input wire [LINE_ADDR_W-1:0] dc_wb_req_line_i;
  input wire [BIU_LINE_DATA_W-1:0] dc_wb_req_data_i;
  output wire dc_wb_done_valid_o;
  input wire dc_wb_done_ready_i;
  output wire [WBB_IDX_W-1:0] dc_wb_done_idx_o;
  output wire dc_wb_done_err_o;

  // jc_dc I/O reads
  input wire dc_io_rd_req_valid_i;
  output wire dc_io_rd_req_ready_o;
  input wire [HART_W-1:0] dc_io_rd_req_hart_i;
  input wire [PADDR_W-1:0] dc_io_rd_req_addr_i;
  input wire [BIU_IO_SIZE_W-1:0] dc_io_rd_req_size_i;
  output wire dc_io_rd_rsp_valid_o;
  input wire dc_io_rd_rsp_ready_i;
  output wire [HART_W-1:0] dc_io_rd_rsp_hart_o;
  output wire [BIU_IO_DATA_W-1:0] dc_io_rd_rsp_data_o;
  output wire dc_io_rd_rsp_err_o;

  // jc_dc I/O writes
  input wire dc_io_wr_req_valid_i;
  output wire dc_io_wr_req_ready_o;
  input wire [HART_W-1:0] dc_io_wr_req_hart_i;
  input wire [PADDR_W-1:0] dc_io_wr_req_addr_i;
  input wire [BIU_IO_SIZE_W-1:0] dc_io_wr_req_size_i;
  input wire [BIU_IO_DATA_W-1:0] dc_io_wr_req_data_i;
  input wire [BIU_IO_STRB_W-1:0] dc_io_wr_req_strb_i;
  output wire dc_io_wr_rsp_valid_o;
  input wire dc_io_wr_rsp_ready_i;
  output wire [HART_W-1:0] dc_io_wr_rsp_hart_o;
  output wire dc_io_wr_rsp_err_o;

  // jc_fe line reads and fills
  input wire fe_rd_req_valid_i;
  output wire fe_rd_req_ready_o;
  input wire [HART_W-1:0] fe_rd_req_hart_i;
  input wire [LINE_ADDR_W-1:0] fe_rd_req_line_i;
  output wire fe_fill_valid_o;
  input wire fe_fill_ready_i;
  output wire [HART_W-1:0] fe_fill_hart_o;
  output wire [BIU_BEAT_W-1:0] fe_fill_beat_o;
  output wire fe_fill_last_o;
  output wire [AXI_DATA_W-1:0] fe_fill_data_o;
  output wire fe_fill_err_o;

  // Back-invalidates toward jc_dc and jc_fe
  output wire bi_inv_valid_o;
  output wire [BIU_BI_SLOT_W-1:0] bi_inv_slot_o;
  output wire [LINE_ADDR_W-1:0] bi_inv_line_o;
  output wire [MSHR_N-1:0] bi_inv_fly_o;
  input wire bi_dc_done_valid_i;
  input wire [BIU_BI_SLOT_W-1:0] bi_dc_done_slot_i;
  input wire bi_fe_done_valid_i;
  input wire [BIU_BI_SLOT_W-1:0] bi_fe_done_slot_i;

  // Error events of the units
  input wire [BIU_ERR_SRC_N-1:0] err_evt_valid_i;
  input wire [BIU_ERR_SRC_N*APB_ERR_EVT_W-1:0] err_evt_code_i;
  input wire [BIU_ERR_SRC_N*APB_ARRAY_W-1:0] err_evt_array_i;
  input wire [BIU_ERR_SRC_N*HART_W-1:0] err_evt_hart_i;
  input wire [BIU_ERR_SRC_N*PADDR_W-1:0] err_evt_addr_i;

  // Error injection
  input wire inj_done_i;
  output wire inj_arm_o;
  output wire inj_double_o;
  output wire [APB_ARRAY_W-1:0] inj_target_o;
  output wire [APB_ERR_INJ_POS_W-1:0] inj_bit0_o;
  output wire [APB_ERR_INJ_POS_W-1:0] inj_bit1_o;

  // Control fields
  output wire [APB_SMT_CTRL_RA_YIELD_W-1:0] smt_ra_yield_o;
  output wire [APB_SMT_CTRL_PF_CAP_W-1:0] smt_pf_cap_o;
  output wire [NUM_HARTS-1:0] ra_en_o;
  output wire [NUM_HARTS-1:0] ra_short_en_o;
  output wire [NUM_HARTS-1:0] ra_overlap_en_o;
  output wire [NUM_HARTS-1:0] ra_useless_en_o;
  output wire [NUM_HARTS*RAW-1:0] ra_threshold_o;
  output wire [NUM_HARTS*RAW-1:0] ra_short_limit_o;
  output wire [NUM_HARTS*APB_CAP_A_ROB_W-1:0] cap_rob_o;
  output wire [NUM_HARTS*APB_CAP_A_LQ_W-1:0] cap_lq_o;
  output wire [NUM_HARTS*APB_CAP_A_SQ_W-1:0] cap_sq_o;
  output wire [NUM_HARTS*APB_CAP_A_SNAP_W-1:0] cap_snap_o;
  output wire [NUM_HARTS*APB_CAP_B_IQ_W-1:0] cap_iq_a_o;
  output wire [NUM_HARTS*APB_CAP_B_IQ_W-1:0] cap_iq_b_o;
  output wire [NUM_HARTS*APB_CAP_B_IQ_W-1:0] cap_iq_mem_o;
  output wire [NUM_HARTS*APB_CAP_B_IQ_W-1:0] cap_iq_fp_o;
  output wire [NUM_HARTS*APB_CAP_C_COMMIT_W-1:0] cap_commit_o;

  // Counter events
  input wire [BIU_MSHR_CNT_W-1:0] mshr_busy_i;
  input wire [NUM_HARTS-1:0] ra_active_i;
  input wire [NUM_HARTS*BIU_INSTRET_W-1:0] evt_instret_i;
  input wire [NUM_HARTS-1:0] evt_ra_entered_i;
  input wire [NUM_HARTS-1:0] evt_ra_flt_short_i;
  input wire [NUM_HARTS-1:0] evt_ra_flt_overlap_i;
  input wire [NUM_HARTS-1:0] evt_ra_flt_useless_i;
  input wire [NUM_HARTS*BIU_PF_CNT_W-1:0] evt_pf_issued_i;
  input wire [NUM_HARTS*BIU_PF_CNT_W-1:0] evt_pf_dropped_i;

  // The core makes no exclusive access and no privileged or secure write
  assign axi_awlock_o = 1'b0;
  assign axi_awprot_o = 3'b000;
  assign axi_arlock_o = 1'b0;

  // Shared state between the paths
  wire [WBB_N-1:0] wb_busy;
  wire [WBB_N*LINE_ADDR_W-1:0] wb_line;
  wire wb_new_valid;
  wire [WBB_IDX_W-1:0] wb_new_idx;
  wire [WBB_N-1:0] wb_clear;
  wire [BI_TRACK_N-1:0] bi_busy;
  wire [BI_TRACK_N*LINE_ADDR_W-1:0] bi_line;
  wire [BIU_SRC_N-1:0] src_done;
  wire [BIU_SRC_N-1:0] src_fly;
  wire [BIU_SRC_N*LINE_ADDR_W-1:0] src_line;
  wire bi_cap_owed;
  wire [LINE_OFF_W-1:0] io_offset;
  wire [HART_W-1:0] io_hart;
  wire rid_push;
  wire [BIU_SRC_W-1:0] rid_push_src;
  wire [AXI_ID_W-1:0] rid_push_id;
  wire rid_push_ok;
  wire [AXI_ID_W-1:0] rid_look_id;
  wire [BIU_SRC_W-1:0] rid_look_src;
  wire rid_look_valid;
  wire rid_pop;
  wire rd_fail;
  wire rd_evt_valid;
  wire [HART_W-1:0] rd_evt_hart;
  wire [PADDR_W-1:0] rd_evt_addr;
  wire wr_fail;
  wire wr_evt_valid;
  wire [APB_ERR_EVT_W-1:0] wr_evt_code;
  wire [PADDR_W-1:0] wr_evt_addr;

  // Read issue
  jc_biu_rd_issue u_rd_issue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dc_rd_req_valid_i(dc_rd_req_valid_i),
      .dc_rd_req_ready_o(dc_rd_req_ready_o),
      .dc_rd_req_mshr_i (dc_rd_req_mshr_i),
      .dc_rd_req_line_i (dc_rd_req_line_i),
      .dc_rd_req_pf_i   (dc_rd_req_pf_i),
      .fe_rd_req_valid_i(fe_rd_req_valid_i),
      .fe_rd_req_ready_o(fe_rd_req_ready_o),
      .fe_rd_req_hart_i (fe_rd_req_hart_i),
      .fe_rd_req_line_i (fe_rd_req_line_i),
      .io_rd_req_valid_i(dc_io_rd_req_valid_i),
      .io_rd_req_ready_o(dc_io_rd_req_ready_o),
      .io_rd_req_hart_i (dc_io_rd_req_hart_i),
      .io_rd_req_addr_i (dc_io_rd_req_addr_i),
      .io_rd_req_size_i (dc_io_rd_req_size_i),
      .wb_busy_i        (wb_busy),
      .wb_line_i        (wb_line),
      .wb_new_valid_i   (dc_wb_req_valid_i),
      .wb_new_line_i    (dc_wb_req_line_i),
      .bi_busy_i        (bi_busy),
      .bi_line_i        (bi_line),
      .axi_arid_o       (axi_arid_o),
      .axi_araddr_o     (axi_araddr_o),
      .axi_arlen_o      (axi_arlen_o),
      .axi_arsize_o     (axi_arsize_o),
      .axi_arburst_o    (axi_arburst_o),
      .axi_arcache_o    (axi_arcache_o),
      .axi_arprot_o     (axi_arprot_o),
      .axi_arvalid_o    (axi_arvalid_o),
      .axi_arready_i    (axi_arready_i),
      .rid_push_o       (rid_push),
      .rid_push_src_o   (rid_push_src),
      .rid_push_id_i    (rid_push_id),
      .rid_push_ok_i    (rid_push_ok),
      .src_done_i       (src_done),
      .src_fly_o        (src_fly),
      .src_line_o       (src_line),
      .bi_rsp_done_i    (bi_rsp_valid_o && bi_rsp_ready_i),
      .bi_rsp_line_i    (bi_rsp_addr_o),
      .bi_cap_line_i    (bi_req_addr_i),
      .bi_cap_owed_o    (bi_cap_owed),
      .io_offset_o      (io_offset),
      .io_hart_o        (io_hart)
  );

  // Read ID order queues
  jc_biu_rid u_rid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (rid_push),
      .push_src_i  (rid_push_src),
      .push_id_o   (rid_push_id),
      .push_ok_o   (rid_push_ok),
      .look_id_i   (rid_look_id),
      .look_src_o  (rid_look_src),
      .look_valid_o(rid_look_valid),
      .pop_i       (rid_pop)
  );

  // Read return
  jc_biu_rd_return u_rd_return (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .axi_rid_i        (axi_rid_i),
      .axi_rdata_i      (axi_rdata_i),
      .axi_rresp_i      (axi_rresp_i),
      .axi_rlast_i      (axi_rlast_i),
      .axi_rvalid_i     (axi_rvalid_i),
      .axi_rready_o     (axi_rready_o),
      .rid_look_id_o    (rid_look_id),
      .rid_look_src_i   (rid_look_src),
      .rid_look_valid_i (rid_look_valid),
      .rid_pop_o        (rid_pop),
      .src_line_i       (src_line),
      .io_offset_i      (io_offset),
      .io_hart_i        (io_hart),
      .dc_fill_valid_o  (dc_fill_valid_o),
      .dc_fill_ready_i  (dc_fill_ready_i),
      .dc_fill_mshr_o   (dc_fill_mshr_o),
      .dc_fill_beat_o   (dc_fill_beat_o),
      .dc_fill_last_o   (dc_fill_last_o),
      .dc_fill_data_o   (dc_fill_data_o),
      .dc_fill_err_o    (dc_fill_err_o),
      .fe_fill_valid_o  (fe_fill_valid_o),
      .fe_fill_ready_i  (fe_fill_ready_i),
      .fe_fill_hart_o   (fe_fill_hart_o),
      .fe_fill_beat_o   (fe_fill_beat_o),
      .fe_fill_last_o   (fe_fill_last_o),
      .fe_fill_data_o   (fe_fill_data_o),
      .fe_fill_err_o    (fe_fill_err_o),
      .io_rd_rsp_valid_o(dc_io_rd_rsp_valid_o),
      .io_rd_rsp_ready_i(dc_io_rd_rsp_ready_i),
      .io_rd_rsp_hart_o (dc_io_rd_rsp_hart_o),
      .io_rd_rsp_data_o (dc_io_rd_rsp_data_o),
      .io_rd_rsp_err_o  (dc_io_rd_rsp_err_o),
      .src_done_o       (src_done),
      .rd_fail_o        (rd_fail),
      .evt_valid_o      (rd_evt_valid),
      .evt_hart_o       (rd_evt_hart),
      .evt_addr_o       (rd_evt_addr)
  );

  // Writes
  jc_biu_wr u_wr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wb_req_valid_i   (dc_wb_req_valid_i),
      .wb_req_ready_o   (dc_wb_req_ready_o),
      .wb_req_idx_i     (dc_wb_req_idx_i),
      .wb_req_line_i    (dc_wb_req_line_i),
      .wb_req_data_i    (dc_wb_req_data_i),
      .ar_valid_i       (axi_arvalid_o),
      .ar_line_i        (axi_araddr_o[AXI_ADDR_W-1:LINE_OFF_W]),
      .wb_done_valid_o  (dc_wb_done_valid_o),
      .wb_done_ready_i  (dc_wb_done_ready_i),
      .wb_done_idx_o    (dc_wb_done_idx_o),
      .wb_done_err_o    (dc_wb_done_err_o),
      .io_wr_req_valid_i(dc_io_wr_req_valid_i),
      .io_wr_req_ready_o(dc_io_wr_req_ready_o),
      .io_wr_req_hart_i (dc_io_wr_req_hart_i),
      .io_wr_req_addr_i (dc_io_wr_req_addr_i),
      .io_wr_req_size_i (dc_io_wr_req_size_i),
      .io_wr_req_data_i (dc_io_wr_req_data_i),
      .io_wr_req_strb_i (dc_io_wr_req_strb_i),
      .io_wr_rsp_valid_o(dc_io_wr_rsp_valid_o),
      .io_wr_rsp_ready_i(dc_io_wr_rsp_ready_i),
      .io_wr_rsp_hart_o (dc_io_wr_rsp_hart_o),
      .io_wr_rsp_err_o  (dc_io_wr_rsp_err_o),
      .axi_awid_o       (axi_awid_o),
      .axi_awaddr_o     (axi_awaddr_o),
      .axi_awlen_o      (axi_awlen_o),
      .axi_awsize_o     (axi_awsize_o),
      .axi_awburst_o    (axi_awburst_o),
      .axi_awcache_o    (axi_awcache_o),
      .axi_awvalid_o    (axi_awvalid_o),
      .axi_awready_i    (axi_awready_i),
      .axi_wdata_o      (axi_wdata_o),
      .axi_wstrb_o      (axi_wstrb_o),
      .axi_wlast_o      (axi_wlast_o),
      .axi_wvalid_o     (axi_wvalid_o),
      .axi_wready_i     (axi_wready_i),
      .axi_bid_i        (axi_bid_i),
      .axi_bresp_i      (axi_bresp_i),
      .axi_bvalid_i     (axi_bvalid_i),
      .axi_bready_o     (axi_bready_o),
      .wb_busy_o        (wb_busy),
      .wb_line_o        (wb_line),
      .wb_new_valid_o   (wb_new_valid),
      .wb_new_idx_o     (wb_new_idx),
      .wb_clear_o       (wb_clear),
      .wr_fail_o        (wr_fail),
      .evt_valid_o      (wr_evt_valid),
      .evt_code_o       (wr_evt_code),
      .evt_addr_o       (wr_evt_addr)
  );

  // Back-invalidates
  jc_biu_bi u_bi (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .bi_req_valid_i    (bi_req_valid_i),
      .bi_req_addr_i     (bi_req_addr_i),
      .bi_req_ready_o    (bi_req_ready_o),
      .bi_rsp_valid_o    (bi_rsp_valid_o),
      .bi_rsp_addr_o     (bi_rsp_addr_o),
      .bi_rsp_ready_i    (bi_rsp_ready_i),
      .ar_valid_i        (axi_arvalid_o),
      .ar_line_i         (axi_araddr_o[AXI_ADDR_W-1:LINE_OFF_W]),
      .ar_ready_i        (axi_arready_i),
      .src_fly_i         (src_fly),
      .src_line_i        (src_line),
      .src_done_i        (src_done),
      .wb_busy_i         (wb_busy),
      .wb_line_i         (wb_line),
      .wb_new_valid_i    (wb_new_valid),
      .wb_new_idx_i      (wb_new_idx),
      .wb_new_line_i     (dc_wb_req_line_i),
      .wb_clear_i        (wb_clear),
      .bi_inv_valid_o    (bi_inv_valid_o),
      .bi_inv_slot_o     (bi_inv_slot_o),
      .bi_inv_line_o     (bi_inv_line_o),
      .bi_inv_fly_o      (bi_inv_fly_o),
      .cap_owed_i        (bi_cap_owed),
      .bi_dc_done_valid_i(bi_dc_done_valid_i),
      .bi_dc_done_slot_i (bi_dc_done_slot_i),
      .bi_fe_done_valid_i(bi_fe_done_valid_i),
      .bi_fe_done_slot_i (bi_fe_done_slot_i),
      .bi_busy_o         (bi_busy),
      .bi_line_o         (bi_line)
  );

  // Error events: the units' sources, then failed L1I and I/O reads, then failed writes
  wire [EVT_N-1:0] evt_valid = {wr_evt_valid, rd_evt_valid, err_evt_valid_i};
  wire [EVT_N*APB_ERR_EVT_W-1:0] evt_code = {wr_evt_code, APB_ERR_EVT_BUS_FAULT, err_evt_code_i};
  wire [EVT_N*APB_ARRAY_W-1:0] evt_array = {APB_ARRAY_NONE, APB_ARRAY_NONE, err_evt_array_i};
  wire [EVT_N*HART_W-1:0] evt_hart = {{HART_W{1'b0}}, rd_evt_hart, err_evt_hart_i};
  wire [EVT_N*PADDR_W-1:0] evt_addr = {wr_evt_addr, rd_evt_addr, err_evt_addr_i};

  // Registers
  jc_biu_apb #(
      .NUM_HARTS(NUM_HARTS),
      .EVT_N    (EVT_N)
  ) u_apb (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .apb_psel_i          (apb_psel_i),
      .apb_penable_i       (apb_penable_i),
      .apb_pwrite_i        (apb_pwrite_i),
      .apb_paddr_i         (apb_paddr_i),
      .apb_pwdata_i        (apb_pwdata_i),
      .apb_prdata_o        (apb_prdata_o),
      .apb_pready_o        (apb_pready_o),
      .apb_pslverr_o       (apb_pslverr_o),
      .err_irq_o           (err_irq_o),
      .evt_valid_i         (evt_valid),
      .evt_code_i          (evt_code),
      .evt_array_i         (evt_array),
      .evt_hart_i          (evt_hart),
      .evt_addr_i          (evt_addr),
      .inj_done_i          (inj_done_i),
      .inj_arm_o           (inj_arm_o),
      .inj_double_o        (inj_double_o),
      .inj_target_o        (inj_target_o),
      .inj_bit0_o          (inj_bit0_o),
      .inj_bit1_o          (inj_bit1_o),
      .smt_ra_yield_o      (smt_ra_yield_o),
      .smt_pf_cap_o        (smt_pf_cap_o),
      .mshr_busy_i         (mshr_busy_i),
      .rd_fail_i           (rd_fail),
      .wr_fail_i           (wr_fail),
      .ra_active_i         (ra_active_i),
      .evt_instret_i       (evt_instret_i),
      .evt_ra_entered_i    (evt_ra_entered_i),
      .evt_ra_flt_short_i  (evt_ra_flt_short_i),
      .evt_ra_flt_overlap_i(evt_ra_flt_overlap_i),
      .evt_ra_flt_useless_i(evt_ra_flt_useless_i),
      .evt_pf_issued_i     (evt_pf_issued_i),
      .evt_pf_dropped_i    (evt_pf_dropped_i),
      .ra_en_o             (ra_en_o),
      .ra_short_en_o       (ra_short_en_o),
      .ra_overlap_en_o     (ra_overlap_en_o),
      .ra_useless_en_o     (ra_useless_en_o),
      .ra_threshold_o      (ra_threshold_o),
      .ra_short_limit_o    (ra_short_limit_o),
      .cap_rob_o           (cap_rob_o),
      .cap_lq_o            (cap_lq_o),
      .cap_sq_o            (cap_sq_o),
      .cap_snap_o          (cap_snap_o),
      .cap_iq_a_o          (cap_iq_a_o),
      .cap_iq_b_o          (cap_iq_b_o),
      .cap_iq_mem_o        (cap_iq_mem_o),
      .cap_iq_fp_o         (cap_iq_fp_o),
      .cap_commit_o        (cap_commit_o)
  );

endmodule
