// One jc_dc behind jc_biu and the L2 model, with request drivers and the scoreboard

module jc_dc_bench
  import jc_biu_tb_pkg::*;
  import jc_dc_tb_pkg::*;
#(
    parameter int NUM_HARTS = 2,
    parameter longint unsigned SEED = 1,
    parameter string NAME = "smt2"
) (
    input logic clk,
    output logic done_o,
    output int unsigned checks_o,
    output int unsigned errors_o
);

  // AXI between jc_biu and the L2 model
  logic rst_n;
  logic rst_sync_n;
  logic [3:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [3:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [127:0] rdata_raw;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic bi_req_valid;
  logic [33:0] bi_req_addr;
  logic bi_req_ready;
  logic bi_rsp_valid;
  logic [33:0] bi_rsp_addr;
  logic bi_rsp_ready;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic err_irq;
  int unsigned slave_errors;

  // Between jc_dc and jc_biu
  logic dc_rd_valid;
  logic dc_rd_ready;
  logic [3:0] dc_rd_mshr;
  logic [33:0] dc_rd_line;
  logic dc_rd_pf;
  logic dc_fill_valid;
  logic dc_fill_ready;
  logic [3:0] dc_fill_mshr;
  logic [1:0] dc_fill_beat;
  logic dc_fill_last;
  logic [127:0] dc_fill_data;
  logic dc_fill_err;
  logic wb_valid;
  logic wb_ready;
  logic wb_hold = 1'b0;  // the script holds write-backs back from jc_biu
  logic [2:0] wb_idx;
  logic [33:0] wb_line;
  logic [511:0] wb_data;
  logic wb_done_valid;
  logic wb_done_ready;
  logic [2:0] wb_done_idx;
  logic wb_done_err;
  logic iord_ready;
  logic iord_rsp_valid;
  logic iord_rsp_hart;
  logic [63:0] iord_rsp_data;
  logic iord_rsp_err;
  logic iowr_ready;
  logic iowr_rsp_valid;
  logic iowr_rsp_hart;
  logic iowr_rsp_err;
  logic bi_inv_valid;
  logic [1:0] bi_inv_slot;
  logic [33:0] bi_inv_line;
  logic [15:0] bi_inv_fly;
  logic bi_dc_done_valid;
  logic [1:0] bi_dc_done_slot;
  logic bi_fe_done_valid;
  logic [1:0] bi_fe_done_slot;
  logic dc_evt_valid;
  logic [3:0] dc_evt_code;
  logic [2:0] dc_evt_array;
  logic dc_evt_hart;
  logic [39:0] dc_evt_addr;
  logic inj_done;
  logic inj_arm;
  logic inj_double;
  logic [2:0] inj_target;
  logic [7:0] inj_bit0;
  logic [7:0] inj_bit1;
  logic [3:0] smt_ra_yield;
  logic [4:0] smt_pf_cap;
  logic [4:0] mshr_busy;
  logic [NUM_HARTS-1:0] mshr_kept;
  logic [4:0] pf_busy;
  logic [15:0] mshr_alloc;
  logic [NUM_HARTS*2-1:0] ev_pf_issued;
  logic [NUM_HARTS*2-1:0] ev_pf_dropped;

  // I/O does not pass through jc_dc; its jc_biu ports stay idle
  wire iord_valid = 1'b0;
  wire iord_hart = 1'b0;
  wire [39:0] iord_addr = '0;
  wire [1:0] iord_size = '0;
  wire iord_rsp_ready = 1'b1;
  wire iowr_valid = 1'b0;
  wire iowr_hart = 1'b0;
  wire [39:0] iowr_addr = '0;
  wire [1:0] iowr_size = '0;
  wire [63:0] iowr_data = '0;
  wire [7:0] iowr_strb = '0;
  wire iowr_rsp_ready = 1'b1;

  // Core side of jc_dc, driven by this bench as jc_lsu, jc_mmu, jc_rob and jc_ra
  logic brk_valid;
  logic brk_mispredict;
  logic [3:0] brk_tag;
  logic flush_valid;
  logic flush_hart;
  logic [NUM_HARTS-1:0] ra_active;
  logic [NUM_HARTS-1:0] ra_enter;
  logic [NUM_HARTS-1:0] sleep = '0;
  logic [1:0] ld_valid;
  logic [1:0] ld_hart;
  logic [31:0] ld_mask;
  logic [9:0] ld_lq;
  logic [79:0] ld_paddr;
  logic [3:0] ld_size;
  logic [1:0] ld_uns;
  logic [1:0] ld_ra;
  logic [15:0] ld_fwd_mask;
  logic [127:0] ld_fwd_data;
  logic [1:0] ld_fwd_stall;
  logic [1:0] lw_ok;
  logic [1:0] lw_hit;
  logic [1:0] res_valid;
  logic [5:0] res_status;
  logic [127:0] res_data;
  logic [1:0] res_miss;
  logic [1:0] res_hart;
  logic [9:0] res_lq;
  logic [7:0] res_mshr;
  logic fl_valid;
  logic fl_ready;
  logic [4:0] fl_lq;
  logic [63:0] fl_data;
  logic fl_err;
  logic fl_poison;
  logic fl_noinst;
  logic [1:0] lev_valid;
  logic [1:0] lev_kind;
  logic [1:0] lev_hart;
  logic [67:0] lev_line;
  logic dr_valid;
  logic [NUM_HARTS-1:0] dr_ready;
  logic dr_hart;
  logic [4:0] dr_sq;
  logic [39:0] dr_paddr;
  logic [7:0] dr_mask;
  logic [63:0] dr_data;
  logic dr_done_valid;
  logic [4:0] dr_done_sq;
  logic lk_req_valid;
  logic lk_req_ready;
  logic lk_req_hart;
  logic [1:0] lk_req_kind;
  logic [39:0] lk_req_paddr;
  logic [1:0] lk_req_size;
  logic lk_rsp_valid;
  logic [63:0] lk_rsp_data;
  logic lk_rsp_err;
  logic lk_rsp_poison;
  logic lk_rsp_resv;
  logic lk_wr_valid;
  logic [63:0] lk_wr_data;
  logic [7:0] lk_wr_mask;
  logic ptw_valid;
  logic ptw_ready;
  logic ptw_id;
  logic ptw_hart;
  logic [39:0] ptw_paddr;
  logic ptw_nomiss;
  logic ptw_ra;
  logic ptw_rsp_valid;
  logic ptw_rsp_id;
  logic [63:0] ptw_rsp_data;
  logic ptw_rsp_err;
  logic ptw_rsp_miss;
  logic clean_req;
  logic clean_hart;
  logic clean_done;
  logic fill_valid;
  logic [3:0] fill_mshr;

  // -------------------------------------------------------------------------------------------
  // Units under test

  jc_rst_sync u_rst_sync (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_sync_no(rst_sync_n)
  );

  // The unit's reset rises at time 0 and falls at time 1, so that its asynchronous reset sees an edge
  // even when the simulator starts it from a random state
  logic power_on = 1'b1;
  initial #1 power_on = 1'b0;
  wire dc_rst_n = rst_sync_n || power_on;

  jc_dc #(
      .NUM_HARTS(NUM_HARTS)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (dc_rst_n),
      .brk_valid_i       (brk_valid),
      .brk_mispredict_i  (brk_mispredict),
      .brk_tag_i         (brk_tag),
      .flush_valid_i     (flush_valid),
      .flush_hart_i      (flush_hart),
      .ra_active_i       (ra_active),
      .ra_enter_i        (ra_enter),
      .sleep_i           (sleep),
      .pf_cap_i          (smt_pf_cap),
      .ld_valid_i        (ld_valid),
      .ld_hart_i         (ld_hart),
      .ld_br_mask_i      (ld_mask),
      .ld_lq_idx_i       (ld_lq),
      .ld_paddr_i        (ld_paddr),
      .ld_size_i         (ld_size),
      .ld_unsigned_i     (ld_uns),
      .ld_ra_i           (ld_ra),
      .ld_fwd_mask_i     (ld_fwd_mask),
      .ld_fwd_data_i     (ld_fwd_data),
      .ld_fwd_stall_i    (ld_fwd_stall),
      .ld_lw_ok_o        (lw_ok),
      .ld_lw_hit_o       (lw_hit),
      .ld_res_valid_o    (res_valid),
      .ld_res_status_o   (res_status),
      .ld_res_data_o     (res_data),
      .ld_res_miss_o     (res_miss),
      .ld_res_hart_o     (res_hart),
      .ld_res_lq_idx_o   (res_lq),
      .ld_res_mshr_o     (res_mshr),
      .fl_valid_o        (fl_valid),
      .fl_ready_i        (fl_ready),
      .fl_lq_idx_o       (fl_lq),
      .fl_data_o         (fl_data),
      .fl_err_o          (fl_err),
      .fl_poison_o       (fl_poison),
      .fl_noinst_o       (fl_noinst),
      .lev_valid_o       (lev_valid),
      .lev_kind_o        (lev_kind),
      .lev_hart_o        (lev_hart),
      .lev_line_o        (lev_line),
      .dr_valid_i        (dr_valid),
      .dr_ready_o        (dr_ready),
      .dr_hart_i         (dr_hart),
      .dr_sq_idx_i       (dr_sq),
      .dr_paddr_i        (dr_paddr[39:3]),
      .dr_mask_i         (dr_mask),
      .dr_data_i         (dr_data),
      .dr_done_valid_o   (dr_done_valid),
      .dr_done_sq_idx_o  (dr_done_sq),
      .lk_req_valid_i    (lk_req_valid),
      .lk_req_ready_o    (lk_req_ready),
      .lk_req_hart_i     (lk_req_hart),
      .lk_req_kind_i     (lk_req_kind),
      .lk_req_paddr_i    (lk_req_paddr),
      .lk_rsp_valid_o    (lk_rsp_valid),
      .lk_rsp_data_o     (lk_rsp_data),
      .lk_rsp_err_o      (lk_rsp_err),
      .lk_rsp_poison_o   (lk_rsp_poison),
      .lk_rsp_resv_o     (lk_rsp_resv),
      .lk_wr_valid_i     (lk_wr_valid),
      .lk_wr_data_i      (lk_wr_data),
      .lk_wr_mask_i      (lk_wr_mask),
      .ptw_req_valid_i   (ptw_valid),
      .ptw_req_ready_o   (ptw_ready),
      .ptw_req_id_i      (ptw_id),
      .ptw_req_hart_i    (ptw_hart),
      .ptw_req_paddr_i   (ptw_paddr[39:3]),
      .ptw_req_nomiss_i  (ptw_nomiss),
      .ptw_req_ra_i      (ptw_ra),
      .ptw_rsp_valid_o   (ptw_rsp_valid),
      .ptw_rsp_id_o      (ptw_rsp_id),
      .ptw_rsp_data_o    (ptw_rsp_data),
      .ptw_rsp_err_o     (ptw_rsp_err),
      .ptw_rsp_miss_o    (ptw_rsp_miss),
      .clean_req_i       (clean_req),
      .clean_hart_i      (clean_hart),
      .clean_done_o      (clean_done),
      .fill_valid_o      (fill_valid),
      .fill_mshr_o       (fill_mshr),
      .mshr_alloc_o      (mshr_alloc),
      .mshr_busy_o       (mshr_busy),
      .mshr_kept_o       (mshr_kept),
      .pf_busy_o         (pf_busy),
      .evt_pf_issued_o   (ev_pf_issued),
      .evt_pf_dropped_o  (ev_pf_dropped),
      .dc_rd_req_valid_o (dc_rd_valid),
      .dc_rd_req_ready_i (dc_rd_ready),
      .dc_rd_req_mshr_o  (dc_rd_mshr),
      .dc_rd_req_line_o  (dc_rd_line),
      .dc_rd_req_pf_o    (dc_rd_pf),
      .dc_fill_valid_i   (dc_fill_valid),
      .dc_fill_ready_o   (dc_fill_ready),
      .dc_fill_mshr_i    (dc_fill_mshr),
      .dc_fill_beat_i    (dc_fill_beat),
      .dc_fill_last_i    (dc_fill_last),
      .dc_fill_data_i    (dc_fill_data),
      .dc_fill_err_i     (dc_fill_err),
      .dc_wb_req_valid_o (wb_valid),
      .dc_wb_req_ready_i (wb_ready && !wb_hold),
      .dc_wb_req_idx_o   (wb_idx),
      .dc_wb_req_line_o  (wb_line),
      .dc_wb_req_data_o  (wb_data),
      .dc_wb_done_valid_i(wb_done_valid),
      .dc_wb_done_ready_o(wb_done_ready),
      .dc_wb_done_idx_i  (wb_done_idx),
      .bi_inv_valid_i    (bi_inv_valid),
      .bi_inv_slot_i     (bi_inv_slot),
      .bi_inv_line_i     (bi_inv_line),
      .bi_inv_fly_i      (bi_inv_fly),
      .bi_dc_done_valid_o(bi_dc_done_valid),
      .bi_dc_done_slot_o (bi_dc_done_slot),
      .err_evt_valid_o   (dc_evt_valid),
      .err_evt_code_o    (dc_evt_code),
      .err_evt_array_o   (dc_evt_array),
      .err_evt_hart_o    (dc_evt_hart),
      .err_evt_addr_o    (dc_evt_addr),
      .inj_arm_i         (inj_arm),
      .inj_double_i      (inj_double),
      .inj_target_i      (inj_target),
      .inj_bit0_i        (inj_bit0),
      .inj_bit1_i        (inj_bit1),
      .inj_done_o        (inj_done)
  );

  jc_biu #(
      .NUM_HARTS(NUM_HARTS)
  ) u_biu (
      .clk_i               (clk),
      .rst_ni              (rst_sync_n),
      .axi_awid_o          (awid),
      .axi_awaddr_o        (awaddr),
      .axi_awlen_o         (awlen),
      .axi_awsize_o        (awsize),
      .axi_awburst_o       (awburst),
      .axi_awlock_o        (awlock),
      .axi_awcache_o       (awcache),
      .axi_awprot_o        (awprot),
      .axi_awvalid_o       (awvalid),
      .axi_awready_i       (awready),
      .axi_wdata_o         (wdata),
      .axi_wstrb_o         (wstrb),
      .axi_wlast_o         (wlast),
      .axi_wvalid_o        (wvalid),
      .axi_wready_i        (wready),
      .axi_bid_i           (bid),
      .axi_bresp_i         (bresp),
      .axi_bvalid_i        (bvalid),
      .axi_bready_o        (bready),
      .axi_arid_o          (arid),
      .axi_araddr_o        (araddr),
      .axi_arlen_o         (arlen),
      .axi_arsize_o        (arsize),
      .axi_arburst_o       (arburst),
      .axi_arlock_o        (arlock),
      .axi_arcache_o       (arcache),
      .axi_arprot_o        (arprot),
      .axi_arvalid_o       (arvalid),
      .axi_arready_i       (arready),
      .axi_rid_i           (rid),
      .axi_rdata_i         (rdata),
      .axi_rresp_i         (rresp),
      .axi_rlast_i         (rlast),
      .axi_rvalid_i        (rvalid),
      .axi_rready_o        (rready),
      .bi_req_valid_i      (bi_req_valid),
      .bi_req_addr_i       (bi_req_addr),
      .bi_req_ready_o      (bi_req_ready),
      .bi_rsp_valid_o      (bi_rsp_valid),
      .bi_rsp_addr_o       (bi_rsp_addr),
      .bi_rsp_ready_i      (bi_rsp_ready),
      .apb_psel_i          (psel),
      .apb_penable_i       (penable),
      .apb_pwrite_i        (pwrite),
      .apb_paddr_i         (paddr),
      .apb_pwdata_i        (pwdata),
      .apb_prdata_o        (prdata),
      .apb_pready_o        (pready),
      .apb_pslverr_o       (pslverr),
      .err_irq_o           (err_irq),
      .dc_rd_req_valid_i   (dc_rd_valid),
      .dc_rd_req_ready_o   (dc_rd_ready),
      .dc_rd_req_mshr_i    (dc_rd_mshr),
      .dc_rd_req_line_i    (dc_rd_line),
      .dc_rd_req_pf_i      (dc_rd_pf),
      .dc_fill_valid_o     (dc_fill_valid),
      .dc_fill_ready_i     (dc_fill_ready),
      .dc_fill_mshr_o      (dc_fill_mshr),
      .dc_fill_beat_o      (dc_fill_beat),
      .dc_fill_last_o      (dc_fill_last),
      .dc_fill_data_o      (dc_fill_data),
      .dc_fill_err_o       (dc_fill_err),
      .dc_wb_req_valid_i   (wb_valid && !wb_hold),
      .dc_wb_req_ready_o   (wb_ready),
      .dc_wb_req_idx_i     (wb_idx),
      .dc_wb_req_line_i    (wb_line),
      .dc_wb_req_data_i    (wb_data),
      .dc_wb_done_valid_o  (wb_done_valid),
      .dc_wb_done_ready_i  (wb_done_ready),
      .dc_wb_done_idx_o    (wb_done_idx),
      .dc_wb_done_err_o    (wb_done_err),
      .dc_io_rd_req_valid_i(iord_valid),
      .dc_io_rd_req_ready_o(iord_ready),
      .dc_io_rd_req_hart_i (iord_hart),
      .dc_io_rd_req_addr_i (iord_addr),
      .dc_io_rd_req_size_i (iord_size),
      .dc_io_rd_rsp_valid_o(iord_rsp_valid),
      .dc_io_rd_rsp_ready_i(iord_rsp_ready),
      .dc_io_rd_rsp_hart_o (iord_rsp_hart),
      .dc_io_rd_rsp_data_o (iord_rsp_data),
      .dc_io_rd_rsp_err_o  (iord_rsp_err),
      .dc_io_wr_req_valid_i(iowr_valid),
      .dc_io_wr_req_ready_o(iowr_ready),
      .dc_io_wr_req_hart_i (iowr_hart),
      .dc_io_wr_req_addr_i (iowr_addr),
      .dc_io_wr_req_size_i (iowr_size),
      .dc_io_wr_req_data_i (iowr_data),
      .dc_io_wr_req_strb_i (iowr_strb),
      .dc_io_wr_rsp_valid_o(iowr_rsp_valid),
      .dc_io_wr_rsp_ready_i(iowr_rsp_ready),
      .dc_io_wr_rsp_hart_o (iowr_rsp_hart),
      .dc_io_wr_rsp_err_o  (iowr_rsp_err),
      .fe_rd_req_valid_i   (1'b0),
      .fe_rd_req_ready_o   (),
      .fe_rd_req_hart_i    (1'b0),
      .fe_rd_req_line_i    (34'd0),
      .fe_fill_valid_o     (),
      .fe_fill_ready_i     (1'b1),
      .fe_fill_hart_o      (),
      .fe_fill_beat_o      (),
      .fe_fill_last_o      (),
      .fe_fill_data_o      (),
      .fe_fill_err_o       (),
      .bi_inv_valid_o      (bi_inv_valid),
      .bi_inv_slot_o       (bi_inv_slot),
      .bi_inv_line_o       (bi_inv_line),
      .bi_inv_fly_o        (bi_inv_fly),
      .bi_dc_done_valid_i  (bi_dc_done_valid),
      .bi_dc_done_slot_i   (bi_dc_done_slot),
      .bi_fe_done_valid_i  (bi_fe_done_valid),
      .bi_fe_done_slot_i   (bi_fe_done_slot),
      .err_evt_valid_i     ({3'b000, dc_evt_valid}),
      .err_evt_code_i      ({12'd0, dc_evt_code}),
      .err_evt_array_i     ({9'd0, dc_evt_array}),
      .err_evt_hart_i      ({3'd0, dc_evt_hart}),
      .err_evt_addr_i      ({120'd0, dc_evt_addr}),
      .inj_done_i          (inj_done),
      .inj_arm_o           (inj_arm),
      .inj_double_o        (inj_double),
      .inj_target_o        (inj_target),
      .inj_bit0_o          (inj_bit0),
      .inj_bit1_o          (inj_bit1),
      .smt_ra_yield_o      (smt_ra_yield),
      .smt_pf_cap_o        (smt_pf_cap),
      .ra_en_o             (),
      .ra_short_en_o       (),
      .ra_overlap_en_o     (),
      .ra_useless_en_o     (),
      .ra_threshold_o      (),
      .ra_short_limit_o    (),
      .cap_rob_o           (),
      .cap_lq_o            (),
      .cap_sq_o            (),
      .cap_snap_o          (),
      .cap_iq_a_o          (),
      .cap_iq_b_o          (),
      .cap_iq_mem_o        (),
      .cap_iq_fp_o         (),
      .cap_commit_o        (),
      .mshr_busy_i         (mshr_busy),
      .ra_active_i         (ra_active),
      .evt_instret_i       ({(NUM_HARTS * 3) {1'b0}}),
      .evt_ra_entered_i    ({NUM_HARTS{1'b0}}),
      .evt_ra_flt_short_i  ({NUM_HARTS{1'b0}}),
      .evt_ra_flt_overlap_i({NUM_HARTS{1'b0}}),
      .evt_ra_flt_useless_i({NUM_HARTS{1'b0}}),
      .evt_pf_issued_i     (ev_pf_issued),
      .evt_pf_dropped_i    (ev_pf_dropped)
  );

  longint unsigned lat_min = 4;
  longint unsigned lat_max = 40;
  int unsigned bp_pct = 15;
  int unsigned gap_pct = 10;

  jc_biu_axi_slave u_l2 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .seed_i       (SEED),
      .lat_min_i    (int'(lat_min)),
      .lat_max_i    (int'(lat_max)),
      .bp_pct_i     (bp_pct),
      .gap_pct_i    (gap_pct),
      .axi_awid_i   (awid),
      .axi_awaddr_i (awaddr),
      .axi_awlen_i  (awlen),
      .axi_awsize_i (awsize),
      .axi_awburst_i(awburst),
      .axi_awvalid_i(awvalid),
      .axi_awready_o(awready),
      .axi_wdata_i  (wdata),
      .axi_wstrb_i  (wstrb),
      .axi_wlast_i  (wlast),
      .axi_wvalid_i (wvalid),
      .axi_wready_o (wready),
      .axi_bid_o    (bid),
      .axi_bresp_o  (bresp),
      .axi_bvalid_o (bvalid),
      .axi_bready_i (bready),
      .axi_arid_i   (arid),
      .axi_araddr_i (araddr),
      .axi_arlen_i  (arlen),
      .axi_arsize_i (arsize),
      .axi_arburst_i(arburst),
      .axi_arvalid_i(arvalid),
      .axi_arready_o(arready),
      .axi_rid_o    (rid),
      .axi_rdata_o  (rdata_raw),
      .axi_rresp_o  (rresp),
      .axi_rlast_o  (rlast),
      .axi_rvalid_o (rvalid),
      .axi_rready_i (rready),
      .errors_o     (slave_errors)
  );


  // Scoreboard on the unit's ports
  int unsigned sb_checks;
  int unsigned sb_errors;

  jc_dc_scoreboard #(
      .NUM_HARTS(NUM_HARTS),
      .NAME     (NAME)
  ) u_scoreboard (
      .clk              (clk),
      .rst_ni           (rst_sync_n),
      .done_i           (done_o),
      .brk_valid_i      (brk_valid),
      .brk_mispredict_i (brk_mispredict),
      .brk_tag_i        (brk_tag),
      .flush_valid_i    (flush_valid),
      .flush_hart_i     (flush_hart),
      .ra_active_i      (ra_active),
      .ra_enter_i       (ra_enter),
      .ld_valid_i       (ld_valid),
      .ld_hart_i        (ld_hart),
      .ld_br_mask_i     (ld_mask),
      .ld_lq_idx_i      (ld_lq),
      .ld_paddr_i       (ld_paddr),
      .ld_size_i        (ld_size),
      .ld_unsigned_i    (ld_uns),
      .ld_ra_i          (ld_ra),
      .ld_fwd_mask_i    (ld_fwd_mask),
      .ld_fwd_data_i    (ld_fwd_data),
      .ld_fwd_stall_i   (ld_fwd_stall),
      .lw_ok_i          (lw_ok),
      .lw_hit_i         (lw_hit),
      .res_valid_i      (res_valid),
      .res_hart_i       (res_hart),
      .res_lq_idx_i     (res_lq),
      .res_status_i     (res_status),
      .res_data_i       (res_data),
      .res_miss_i       (res_miss),
      .res_mshr_i       (res_mshr),
      .fl_valid_i       (fl_valid),
      .fl_ready_i       (fl_ready),
      .fl_lq_idx_i      (fl_lq),
      .fl_data_i        (fl_data),
      .fl_err_i         (fl_err),
      .fl_poison_i      (fl_poison),
      .fl_noinst_i      (fl_noinst),
      .fill_valid_i     (fill_valid),
      .fill_mshr_i      (fill_mshr),
      .dr_valid_i       (dr_valid),
      .dr_ready_i       (dr_ready),
      .dr_hart_i        (dr_hart),
      .dr_sq_idx_i      (dr_sq),
      .dr_paddr_i       (dr_paddr),
      .dr_mask_i        (dr_mask),
      .dr_data_i        (dr_data),
      .dr_done_valid_i  (dr_done_valid),
      .dr_done_sq_idx_i (dr_done_sq),
      .lev_valid_i      (lev_valid),
      .lev_kind_i       (lev_kind),
      .lev_hart_i       (lev_hart),
      .lev_line_i       (lev_line),
      .lk_req_valid_i   (lk_req_valid),
      .lk_req_ready_i   (lk_req_ready),
      .lk_req_hart_i    (lk_req_hart),
      .lk_req_kind_i    (lk_req_kind),
      .lk_req_paddr_i   (lk_req_paddr),
      .lk_req_size_i    (lk_req_size),
      .lk_rsp_valid_i   (lk_rsp_valid),
      .lk_rsp_data_i    (lk_rsp_data),
      .lk_rsp_err_i     (lk_rsp_err),
      .lk_rsp_poison_i  (lk_rsp_poison),
      .lk_rsp_resv_i    (lk_rsp_resv),
      .lk_wr_valid_i    (lk_wr_valid),
      .lk_wr_data_i     (lk_wr_data),
      .lk_wr_mask_i     (lk_wr_mask),
      .ptw_valid_i      (ptw_valid),
      .ptw_ready_i      (ptw_ready),
      .ptw_id_i         (ptw_id),
      .ptw_paddr_i      (ptw_paddr),
      .ptw_nomiss_i     (ptw_nomiss),
      .ptw_ra_i         (ptw_ra),
      .ptw_rsp_valid_i  (ptw_rsp_valid),
      .ptw_rsp_id_i     (ptw_rsp_id),
      .ptw_rsp_data_i   (ptw_rsp_data),
      .ptw_rsp_err_i    (ptw_rsp_err),
      .ptw_rsp_miss_i   (ptw_rsp_miss),
      .clean_req_i      (clean_req),
      .clean_hart_i     (clean_hart),
      .clean_done_i     (clean_done),
      .rd_valid_i       (dc_rd_valid),
      .rd_ready_i       (dc_rd_ready),
      .rd_mshr_i        (dc_rd_mshr),
      .rd_line_i        (dc_rd_line),
      .rd_pf_i          (dc_rd_pf),
      .ar_valid_i       (arvalid),
      .ar_ready_i       (arready),
      .ar_line_i        (araddr[39:6]),
      .fill_beat_valid_i(dc_fill_valid),
      .fill_beat_ready_i(dc_fill_ready),
      .fill_beat_mshr_i (dc_fill_mshr),
      .fill_beat_i      (dc_fill_beat),
      .fill_beat_last_i (dc_fill_last),
      .fill_beat_data_i (dc_fill_data),
      .fill_beat_err_i  (dc_fill_err),
      .wb_valid_i       (wb_valid),
      .wb_ready_i       (wb_ready && !wb_hold),
      .wb_idx_i         (wb_idx),
      .wb_line_i        (wb_line),
      .wb_data_i        (wb_data),
      .wb_done_valid_i  (wb_done_valid),
      .wb_done_ready_i  (wb_done_ready),
      .wb_done_idx_i    (wb_done_idx),
      .wb_done_err_i    (wb_done_err),
      .bi_inv_valid_i   (bi_inv_valid),
      .bi_inv_slot_i    (bi_inv_slot),
      .bi_inv_line_i    (bi_inv_line),
      .bi_done_valid_i  (bi_dc_done_valid),
      .bi_done_slot_i   (bi_dc_done_slot),
      .bi_rsp_valid_i   (bi_rsp_valid),
      .bi_rsp_ready_i   (bi_rsp_ready),
      .bi_rsp_line_i    (bi_rsp_addr),
      .evt_valid_i      (dc_evt_valid),
      .evt_code_i       (dc_evt_code),
      .evt_addr_i       (dc_evt_addr),
      .inj_done_i       (inj_done),
      .inj_double_i     (inj_double),
      .inj_target_i     (inj_target),
      .mshr_busy_i      (mshr_busy),
      .mshr_alloc_i     (mshr_alloc),
      .mshr_kept_i      (mshr_kept),
      .pf_busy_i        (pf_busy),
      .pf_cap_i         (smt_pf_cap),
      .checks_o         (sb_checks),
      .errors_o         (sb_errors)
  );

  `include "jc_dc_bench_body.svh"

endmodule
