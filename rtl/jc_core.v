// Jicin-SMT core top

module jc_core #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    boot_addr_i,
    hart_id_base_i,
    irq_mtip_i,
    irq_msip_i,
    irq_meip_i,
    irq_seip_i,
    mtime_i,
    err_irq_o,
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
    trc_valid_o,
    trc_hart_o,
    trc_pc_o,
    trc_insn_o,
    trc_trap_o,
    trc_intr_o,
    trc_cause_o,
    trc_tval_o,
    trc_rd_we_o,
    trc_rd_fp_o,
    trc_rd_o,
    trc_rd_data_o,
    trc_st_valid_o,
    trc_st_addr_o,
    trc_st_mask_o,
    trc_st_data_o,
    trc_fflags_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_apb.vh"
  `include "jc_mmu_defs.vh"
  `include "jc_core_defs.vh"

  // Clock, reset and configuration
  input wire clk_i;
  input wire rst_ni;
  input wire [NUM_HARTS*PADDR_W-1:0] boot_addr_i;
  input wire [XLEN-1:0] hart_id_base_i;

  // Interrupts and timer
  input wire [NUM_HARTS-1:0] irq_mtip_i;
  input wire [NUM_HARTS-1:0] irq_msip_i;
  input wire [NUM_HARTS-1:0] irq_meip_i;
  input wire [NUM_HARTS-1:0] irq_seip_i;
  input wire [XLEN-1:0] mtime_i;
  output wire err_irq_o;

  // AXI4 master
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
  output wire [AXI_DATA_W-1:0] axi_wdata_o;
  output wire [AXI_STRB_W-1:0] axi_wstrb_o;
  output wire axi_wlast_o;
  output wire axi_wvalid_o;
  input wire axi_wready_i;
  input wire [AXI_ID_W-1:0] axi_bid_i;
  input wire [1:0] axi_bresp_i;
  input wire axi_bvalid_i;
  output wire axi_bready_o;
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
  input wire [AXI_ID_W-1:0] axi_rid_i;
  input wire [AXI_DATA_W-1:0] axi_rdata_i;
  input wire [1:0] axi_rresp_i;
  input wire axi_rlast_i;
  input wire axi_rvalid_i;
  output wire axi_rready_o;

  // Back-invalidate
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

  // Commit trace
  output wire [COMMIT_W-1:0] trc_valid_o;
  output wire [COMMIT_W-1:0] trc_hart_o;
  output wire [COMMIT_W*XLEN-1:0] trc_pc_o;
  output wire [COMMIT_W*INSN_W-1:0] trc_insn_o;
  output wire [COMMIT_W-1:0] trc_trap_o;
  output wire [COMMIT_W-1:0] trc_intr_o;
  output wire [COMMIT_W*CAUSE_W-1:0] trc_cause_o;
  output wire [COMMIT_W*XLEN-1:0] trc_tval_o;
  output wire [COMMIT_W-1:0] trc_rd_we_o;
  output wire [COMMIT_W-1:0] trc_rd_fp_o;
  output wire [COMMIT_W*AREG_W-1:0] trc_rd_o;
  output wire [COMMIT_W*XLEN-1:0] trc_rd_data_o;
  output wire [COMMIT_W-1:0] trc_st_valid_o;
  output wire [COMMIT_W*XLEN-1:0] trc_st_addr_o;
  output wire [COMMIT_W*WORD_BYTES-1:0] trc_st_mask_o;
  output wire [COMMIT_W*XLEN-1:0] trc_st_data_o;
  output wire [COMMIT_W*FFLAGS_W-1:0] trc_fflags_o;

  genvar g;

  // Synchronized reset
  wire core_rst_n;

  jc_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(core_rst_n)
  );

  // Unit outputs

  // Front end
  wire fe_fencei_done;
  wire fe_bp_f1_valid;
  wire [HART_W-1:0] fe_bp_f1_hart;
  wire [PC_W-1:1] fe_bp_f1_pc;
  wire fe_bp_f3_valid;
  wire [FETCH_HW_N-1:0] fe_bp_f3_pd_cond;
  wire [FETCH_HW_N-1:0] fe_bp_f3_pd_jump;
  wire [FETCH_HW_N-1:0] fe_bp_f3_pd_call;
  wire [FETCH_HW_N-1:0] fe_bp_f3_pd_ret;
  wire [NUM_HARTS*INSTQ_CNT_W-1:0] fe_iq_count;
  wire [NUM_HARTS-1:0] fe_iq_full;
  wire [NUM_HARTS*DECODE_W-1:0] fe_iq_valid;
  wire [NUM_HARTS*DECODE_W*DU_W-1:0] fe_iq_uop;
  wire fe_rd_req_valid;
  wire [HART_W-1:0] fe_rd_req_hart;
  wire [LINE_ADDR_W-1:0] fe_rd_req_line;
  wire fe_fill_ready;
  wire fe_bi_fe_done_valid;
  wire [BI_SLOT_W-1:0] fe_bi_fe_done_slot;
  wire fe_inj_done;
  wire fe_err_evt_valid;
  wire [APB_ERR_EVT_W-1:0] fe_err_evt_code;
  wire [APB_ARRAY_W-1:0] fe_err_evt_array;
  wire [HART_W-1:0] fe_err_evt_hart;
  wire [PADDR_W-1:0] fe_err_evt_addr;
  wire fe_itw_req_valid;
  wire [HART_W-1:0] fe_itw_req_hart;
  wire [VPN_W-1:0] fe_itw_req_vpn;
  wire [NUM_HARTS-1:0] fe_itw_cancel;
  wire [HART_W-1:0] fe_pmp_hart;
  wire [BLOCK_ADDR_W-1:0] fe_pmp_block;

  // Branch predictor
  wire bp_f2_taken;
  wire [PC_W-1:0] bp_f2_target;
  wire bp_f3_taken;
  wire [FETCH_HW_W-1:0] bp_f3_pos;
  wire [PC_W-1:0] bp_f3_npc;
  wire bp_f3_redirect;
  wire bp_f3_stall;
  wire [BPQ_IDX_W-1:0] bp_f3_bpq;

  // Rename
  wire [NUM_HARTS*POP_CNT_W-1:0] ren_inq_pop;
  wire ren_ds_rob_alloc;
  wire [HART_W-1:0] ren_ds_hart;
  wire [ROB_ROW_W-1:0] ren_ds_rob_row;
  wire [DECODE_W-1:0] ren_ds_valid;
  wire [DECODE_W*DU_W-1:0] ren_ds_uop;
  wire [DECODE_W*BR_MASK_W-1:0] ren_ds_mask;
  wire [DECODE_W-1:0] ren_ds_br_snap;
  wire [DECODE_W*BR_TAG_W-1:0] ren_ds_br_tag;
  wire [DECODE_W-1:0] ren_ds_pdst_we;
  wire [DECODE_W*PREG_W-1:0] ren_ds_pdst;
  wire [DECODE_W*PREG_W-1:0] ren_ds_pdst_old;
  wire [DECODE_W*OPND_N*PREG_W-1:0] ren_ds_psrc;
  wire [DECODE_W*OPND_N-1:0] ren_ds_src_ready;
  wire [DECODE_W*OPND_N-1:0] ren_ds_src_inv;
  wire [DECODE_W-1:0] ren_ds_done;
  wire [DECODE_W-1:0] ren_ds_inv;
  wire [DECODE_W-1:0] ren_ds_iqa;
  wire [DECODE_W-1:0] ren_ds_iqb;
  wire [DECODE_W-1:0] ren_ds_iqm;
  wire [DECODE_W-1:0] ren_ds_iqf;
  wire [DECODE_W-1:0] ren_ds_lq;
  wire [DECODE_W*LQ_IDX_W-1:0] ren_ds_lq_idx;
  wire [DECODE_W-1:0] ren_ds_sq;
  wire [DECODE_W*SQ_IDX_W-1:0] ren_ds_sq_idx;

  // Issue queues
  wire [USE_CNT_W-1:0] iq_iqa_free;
  wire [USE_CNT_W-1:0] iq_iqb_free;
  wire [USE_CNT_W-1:0] iq_iqm_free;
  wire [USE_CNT_W-1:0] iq_iqf_free;
  wire [NUM_HARTS*USE_CNT_W-1:0] iq_iqa_used;
  wire [NUM_HARTS*USE_CNT_W-1:0] iq_iqb_used;
  wire [NUM_HARTS*USE_CNT_W-1:0] iq_iqm_used;
  wire [NUM_HARTS*USE_CNT_W-1:0] iq_iqf_used;
  wire iq_p0_valid;
  wire [FU_W-1:0] iq_p0_fu;
  wire [OP_W-1:0] iq_p0_op;
  wire iq_p0_word;
  wire [XLEN-1:0] iq_p0_rs1;
  wire [XLEN-1:0] iq_p0_rs2;
  wire [DU_IMM_W-1:0] iq_p0_imm;
  wire iq_p0_use_imm;
  wire [PC_W-1:0] iq_p0_pc;
  wire [PREG_W-1:0] iq_p0_prd;
  wire iq_p0_rd_we;
  wire [ROB_ID_W-1:0] iq_p0_rob_id;
  wire [HART_W-1:0] iq_p0_hart;
  wire [BR_MASK_W-1:0] iq_p0_br_mask;
  wire iq_p1_valid;
  wire [OP_W-1:0] iq_p1_op;
  wire [XLEN-1:0] iq_p1_rs1;
  wire [XLEN-1:0] iq_p1_rs2;
  wire [DU_IMM_W-1:0] iq_p1_imm;
  wire [PC_W-1:0] iq_p1_pc;
  wire iq_p1_rvc;
  wire iq_p1_pred_taken;
  wire [PC_W-1:0] iq_p1_pred_target;
  wire [BPQ_IDX_W-1:0] iq_p1_bpq;
  wire iq_p1_call;
  wire iq_p1_ret;
  wire [PREG_W-1:0] iq_p1_prd;
  wire iq_p1_rd_we;
  wire [ROB_ID_W-1:0] iq_p1_rob_id;
  wire [HART_W-1:0] iq_p1_hart;
  wire [BR_MASK_W-1:0] iq_p1_br_mask;
  wire [BR_TAG_W-1:0] iq_p1_br_tag;
  wire iq_p2_valid;
  wire [FU_W-1:0] iq_p2_fu;
  wire [OP_W-1:0] iq_p2_op;
  wire iq_p2_word;
  wire [XLEN-1:0] iq_p2_rs1;
  wire [XLEN-1:0] iq_p2_rs2;
  wire [DU_IMM_W-1:0] iq_p2_imm;
  wire iq_p2_use_imm;
  wire [PC_W-1:0] iq_p2_pc;
  wire [PREG_W-1:0] iq_p2_prd;
  wire iq_p2_rd_we;
  wire [ROB_ID_W-1:0] iq_p2_rob_id;
  wire [HART_W-1:0] iq_p2_hart;
  wire [BR_MASK_W-1:0] iq_p2_br_mask;
  wire iq_p3_valid;
  wire [OP_W-1:0] iq_p3_op;
  wire iq_p3_word;
  wire [XLEN-1:0] iq_p3_rs1;
  wire [XLEN-1:0] iq_p3_rs2;
  wire [DU_IMM_W-1:0] iq_p3_imm;
  wire iq_p3_use_imm;
  wire [PC_W-1:0] iq_p3_pc;
  wire [PREG_W-1:0] iq_p3_prd;
  wire iq_p3_rd_we;
  wire [ROB_ID_W-1:0] iq_p3_rob_id;
  wire [HART_W-1:0] iq_p3_hart;
  wire [BR_MASK_W-1:0] iq_p3_br_mask;
  wire iq_hx_valid;
  wire [HART_W-1:0] iq_hx_hart;
  wire [ROB_ID_W-1:0] iq_hx_rob_id;
  wire iq_hx_rd_we;
  wire [PREG_W-1:0] iq_hx_prd;
  wire [XLEN-1:0] iq_hx_rs1;
  wire [XLEN-1:0] iq_hx_rs2;
  wire [1:0] iq_inv_valid;
  wire [2*HART_W-1:0] iq_inv_hart;
  wire [2*ROB_ID_W-1:0] iq_inv_rob_id;
  wire iq_fq_inv_valid;
  wire [HART_W-1:0] iq_fq_inv_hart;
  wire [ROB_ID_W-1:0] iq_fq_inv_rob_id;
  wire iq_brc_valid;
  wire [BR_TAG_W-1:0] iq_brc_tag;
  wire iq_p4_valid;
  wire [XLEN-1:0] iq_p4_rs1;
  wire iq_p4_src_inv;
  wire [DU_IMM_W-1:0] iq_p4_imm;
  wire [LQ_IDX_W-1:0] iq_p4_lq_idx;
  wire [ROB_ID_W-1:0] iq_p4_rob_id;
  wire [HART_W-1:0] iq_p4_hart;
  wire [BR_MASK_W-1:0] iq_p4_br_mask;
  wire iq_p5_valid;
  wire [P5_KIND_W-1:0] iq_p5_kind;
  wire [XLEN-1:0] iq_p5_rs1;
  wire [XLEN-1:0] iq_p5_rs2;
  wire iq_p5_src_inv;
  wire [DU_IMM_W-1:0] iq_p5_imm;
  wire [LQ_IDX_W-1:0] iq_p5_lq_idx;
  wire [SQ_IDX_W-1:0] iq_p5_sq_idx;
  wire [ROB_ID_W-1:0] iq_p5_rob_id;
  wire [HART_W-1:0] iq_p5_hart;
  wire [BR_MASK_W-1:0] iq_p5_br_mask;
  wire iq_p6_valid;
  wire [FU_W-1:0] iq_p6_fu;
  wire [OP_W-1:0] iq_p6_op;
  wire iq_p6_fmt;
  wire [DU_RM_W-1:0] iq_p6_rm;
  wire [DU_CVT_W-1:0] iq_p6_cvt;
  wire [XLEN-1:0] iq_p6_rs1;
  wire [XLEN-1:0] iq_p6_rs2;
  wire [XLEN-1:0] iq_p6_rs3;
  wire [PREG_W-1:0] iq_p6_prd;
  wire iq_p6_rd_we;
  wire [ROB_ID_W-1:0] iq_p6_rob_id;
  wire [HART_W-1:0] iq_p6_hart;
  wire [BR_MASK_W-1:0] iq_p6_br_mask;
  wire [INT_WB_PORTS-1:0] iq_wb_int_valid;
  wire [INT_WB_PORTS*PREG_W-1:0] iq_wb_int_preg;
  wire [INT_WB_PORTS-1:0] iq_wb_int_inv;
  wire [FP_WB_PORTS-1:0] iq_wb_fp_valid;
  wire [FP_WB_PORTS*PREG_W-1:0] iq_wb_fp_preg;
  wire [FP_WB_PORTS-1:0] iq_wb_fp_inv;
  wire [COMMIT_W*XLEN-1:0] iq_rf_rd_data;

  // Integer execution
  wire ex_p0_wb_valid;
  wire [PREG_W-1:0] ex_p0_wb_prd;
  wire [XLEN-1:0] ex_p0_wb_data;
  wire ex_p0_cmp_valid;
  wire [ROB_ID_W-1:0] ex_p0_rob_id;
  wire [HART_W-1:0] ex_p0_hart;
  wire ex_p1_wb_valid;
  wire [PREG_W-1:0] ex_p1_wb_prd;
  wire [XLEN-1:0] ex_p1_wb_data;
  wire ex_p1_cmp_valid;
  wire [ROB_ID_W-1:0] ex_p1_rob_id;
  wire [HART_W-1:0] ex_p1_hart;
  wire ex_p2_wb_valid;
  wire [PREG_W-1:0] ex_p2_wb_prd;
  wire [XLEN-1:0] ex_p2_wb_data;
  wire ex_p2_cmp_valid;
  wire [ROB_ID_W-1:0] ex_p2_rob_id;
  wire [HART_W-1:0] ex_p2_hart;
  wire ex_p3_wb_valid;
  wire [PREG_W-1:0] ex_p3_wb_prd;
  wire [XLEN-1:0] ex_p3_wb_data;
  wire ex_p3_cmp_valid;
  wire [ROB_ID_W-1:0] ex_p3_rob_id;
  wire [HART_W-1:0] ex_p3_hart;
  wire ex_res_valid;
  wire ex_res_mispredict;
  wire [BR_TAG_W-1:0] ex_res_tag;
  wire [HART_W-1:0] ex_res_hart;
  wire [ROB_ID_W-1:0] ex_res_rob_id;
  wire [PC_W-1:0] ex_res_redirect_pc;
  wire ex_res_taken;
  wire [PC_W-1:0] ex_res_target;
  wire [XLEN-1:0] ex_res_address;
  wire [BPQ_IDX_W-1:0] ex_res_bpq;
  wire ex_res_call;
  wire ex_res_ret;
  wire [BR_KIND_W-1:0] ex_res_kind;
  wire ex_mul_wkup_valid;
  wire [PREG_W-1:0] ex_mul_wkup_prd;
  wire ex_div_busy;
  wire ex_div_wb_req;
  wire ex_div_wkup_valid;
  wire [PREG_W-1:0] ex_div_wkup_prd;

  // Floating point
  wire fp_p6_fp_cmp_valid;
  wire fp_p6_fp_wb_valid;
  wire [PREG_W-1:0] fp_p6_fp_wb_prd;
  wire [XLEN-1:0] fp_p6_fp_wb_data;
  wire [FFLAGS_W-1:0] fp_p6_fp_fflags;
  wire fp_p6_fp_illegal;
  wire [ROB_ID_W-1:0] fp_p6_fp_rob_id;
  wire [HART_W-1:0] fp_p6_fp_hart;
  wire fp_p6_int_cmp_valid;
  wire fp_p6_int_wb_valid;
  wire [PREG_W-1:0] fp_p6_int_wb_prd;
  wire [XLEN-1:0] fp_p6_int_wb_data;
  wire [FFLAGS_W-1:0] fp_p6_int_fflags;
  wire fp_p6_int_illegal;
  wire [ROB_ID_W-1:0] fp_p6_int_rob_id;
  wire [HART_W-1:0] fp_p6_int_hart;
  wire fp_pipe_fp_wkup_valid;
  wire fp_pipe_int_wkup_valid;
  wire [PREG_W-1:0] fp_pipe_wkup_prd;
  wire fp_int_wb_req;
  wire fp_fdiv_busy;
  wire fp_fdiv_wb_req;
  wire fp_fdiv_wkup_valid;
  wire [PREG_W-1:0] fp_fdiv_wkup_prd;

  // Load and store unit
  wire [OFFER_CNT_W-1:0] lsu_lq_free_cnt;
  wire [DECODE_W*LQ_IDX_W-1:0] lsu_lq_free_idx;
  wire [OFFER_CNT_W-1:0] lsu_sq_free_cnt;
  wire [DECODE_W*SQ_IDX_W-1:0] lsu_sq_free_idx;
  wire [NUM_HARTS*USE_CNT_W-1:0] lsu_lq_used;
  wire [NUM_HARTS*USE_CNT_W-1:0] lsu_sq_used;
  wire [MEM_PIPES-1:0] lsu_slot_req;
  wire [MEM_PIPES-1:0] lsu_ld_cancel;
  wire [MEM_PIPES-1:0] lsu_wb_valid;
  wire [MEM_PIPES-1:0] lsu_wb_fp;
  wire [MEM_PIPES*PREG_W-1:0] lsu_wb_prd;
  wire [MEM_PIPES*XLEN-1:0] lsu_wb_data;
  wire [MEM_PIPES-1:0] lsu_wb_inv;
  wire [MEM_PIPES-1:0] lsu_dtlb_valid;
  wire [MEM_PIPES*HART_W-1:0] lsu_dtlb_hart;
  wire [MEM_PIPES*VPAGE_W-1:0] lsu_dtlb_vpage;
  wire [MEM_PIPES*PC_W-1:0] lsu_dtlb_addr;
  wire [MEM_PIPES*ACCESS_SIZE_W-1:0] lsu_dtlb_size;
  wire [MEM_PIPES-1:0] lsu_dtlb_store;
  wire [MEM_PIPES*ROB_ID_W-1:0] lsu_dtlb_rob_id;
  wire [MEM_PIPES*BR_MASK_W-1:0] lsu_dtlb_br_mask;
  wire [MEM_PIPES-1:0] lsu_dc_tg_valid;
  wire [MEM_PIPES*HART_W-1:0] lsu_dc_tg_hart;
  wire [MEM_PIPES*ROB_ID_W-1:0] lsu_dc_tg_rob_id;
  wire [MEM_PIPES*BR_MASK_W-1:0] lsu_dc_tg_br_mask;
  wire [MEM_PIPES*LQ_IDX_W-1:0] lsu_dc_tg_lq_idx;
  wire [MEM_PIPES*PADDR_W-1:0] lsu_dc_tg_paddr;
  wire [MEM_PIPES*ACCESS_SIZE_W-1:0] lsu_dc_tg_size;
  wire [MEM_PIPES-1:0] lsu_dc_tg_unsigned;
  wire [MEM_PIPES-1:0] lsu_dc_tg_ra;
  wire [MEM_PIPES*WORD_BYTES-1:0] lsu_dc_da_fwd_mask;
  wire [MEM_PIPES*XLEN-1:0] lsu_dc_da_fwd_data;
  wire [MEM_PIPES-1:0] lsu_dc_da_fwd_stall;
  wire lsu_fl_ready;
  wire lsu_dr_valid;
  wire [HART_W-1:0] lsu_dr_hart;
  wire [SQ_IDX_W-1:0] lsu_dr_sq_idx;
  wire [(PADDR_W - WORD_OFF_W)-1:0] lsu_dr_paddr;
  wire [WORD_BYTES-1:0] lsu_dr_mask;
  wire [XLEN-1:0] lsu_dr_data;
  wire lsu_io_rd_req_valid;
  wire [HART_W-1:0] lsu_io_rd_req_hart;
  wire [PADDR_W-1:0] lsu_io_rd_req_addr;
  wire [ACCESS_SIZE_W-1:0] lsu_io_rd_req_size;
  wire lsu_io_wr_req_valid;
  wire [HART_W-1:0] lsu_io_wr_req_hart;
  wire [PADDR_W-1:0] lsu_io_wr_req_addr;
  wire [ACCESS_SIZE_W-1:0] lsu_io_wr_req_size;
  wire [XLEN-1:0] lsu_io_wr_req_data;
  wire [WORD_BYTES-1:0] lsu_io_wr_req_strb;
  wire lsu_lk_req_valid;
  wire [HART_W-1:0] lsu_lk_req_hart;
  wire [LOCK_KIND_W-1:0] lsu_lk_req_kind;
  wire [PADDR_W-1:0] lsu_lk_req_paddr;
  wire [ACCESS_SIZE_W-1:0] lsu_lk_req_size;
  wire lsu_lk_wr_valid;
  wire [XLEN-1:0] lsu_lk_wr_data;
  wire [WORD_BYTES-1:0] lsu_lk_wr_mask;
  wire [MEM_PIPES-1:0] lsu_mem_cmp_valid;
  wire [MEM_PIPES*HART_W-1:0] lsu_mem_cmp_hart;
  wire [MEM_PIPES*ROB_ID_W-1:0] lsu_mem_cmp_rob_id;
  wire [MEM_PIPES-1:0] lsu_mem_cmp_exc;
  wire [MEM_PIPES*CAUSE_W-1:0] lsu_mem_cmp_cause;
  wire [MEM_PIPES*XLEN-1:0] lsu_mem_cmp_tval;
  wire [MEM_PIPES*LINE_ADDR_W-1:0] lsu_mem_cmp_line;
  wire [MEM_PIPES-1:0] lsu_mem_cmp_inv;
  wire [MEM_PIPES-1:0] lsu_mem_cmp_replay;
  wire [COMMIT_W-1:0] lsu_sq_lk_store;
  wire [COMMIT_W*XLEN-1:0] lsu_sq_lk_addr;
  wire [COMMIT_W*WORD_BYTES-1:0] lsu_sq_lk_mask;
  wire [COMMIT_W*XLEN-1:0] lsu_sq_lk_data;
  wire [NUM_HARTS-1:0] lsu_hold_req;
  wire [NUM_HARTS-1:0] lsu_drain_done;

  // Data cache
  wire [1:0] dc_ld_lw_ok;
  wire [1:0] dc_ld_lw_hit;
  wire [1:0] dc_ld_res_valid;
  wire [2*DC_STATUS_W-1:0] dc_ld_res_status;
  wire [2*XLEN-1:0] dc_ld_res_data;
  wire [1:0] dc_ld_res_miss;
  wire [2*HART_W-1:0] dc_ld_res_hart;
  wire [2*LQ_IDX_W-1:0] dc_ld_res_lq_idx;
  wire [2*MSHR_IDX_W-1:0] dc_ld_res_mshr;
  wire dc_fl_valid;
  wire [LQ_IDX_W-1:0] dc_fl_lq_idx;
  wire [XLEN-1:0] dc_fl_data;
  wire dc_fl_err;
  wire dc_fl_poison;
  wire dc_fl_noinst;
  wire [1:0] dc_lev_valid;
  wire [1:0] dc_lev_kind;
  wire [2*HART_W-1:0] dc_lev_hart;
  wire [2*LINE_ADDR_W-1:0] dc_lev_line;
  wire [NUM_HARTS-1:0] dc_dr_ready;
  wire dc_dr_done_valid;
  wire [SQ_IDX_W-1:0] dc_dr_done_sq_idx;
  wire [NUM_HARTS-1:0] dc_dr_fill_wait;
  wire dc_lk_req_ready;
  wire dc_lk_rsp_valid;
  wire [XLEN-1:0] dc_lk_rsp_data;
  wire dc_lk_rsp_err;
  wire dc_lk_rsp_poison;
  wire dc_lk_rsp_resv;
  wire dc_ptw_req_ready;
  wire dc_ptw_rsp_valid;
  wire [0:0] dc_ptw_rsp_id;
  wire [XLEN-1:0] dc_ptw_rsp_data;
  wire dc_ptw_rsp_err;
  wire dc_ptw_rsp_miss;
  wire dc_ptw_rsp_poison;
  wire [NUM_HARTS*LINE_ADDR_W-1:0] fe_fault_line;
  wire dc_clean_done;
  wire dc_fill_valid;
  wire [MSHR_IDX_W-1:0] dc_fill_mshr;
  wire [MSHR_N-1:0] dc_mshr_alloc;
  wire [NUM_HARTS*MSHR_N-1:0] dc_mshr_alloc_pf;
  wire [MSHR_CNT_W-1:0] dc_mshr_busy;
  wire [NUM_HARTS-1:0] dc_mshr_kept;
  wire [MSHR_CNT_W-1:0] dc_pf_busy;
  wire [NUM_HARTS*2-1:0] dc_evt_pf_issued;
  wire [NUM_HARTS*2-1:0] dc_evt_pf_dropped;
  wire dc_rd_req_valid;
  wire [MSHR_IDX_W-1:0] dc_rd_req_mshr;
  wire [LINE_ADDR_W-1:0] dc_rd_req_line;
  wire dc_rd_req_pf;
  wire dc_fill_ready;
  wire dc_wb_req_valid;
  wire [WBB_IDX_W-1:0] dc_wb_req_idx;
  wire [LINE_ADDR_W-1:0] dc_wb_req_line;
  wire [LINE_BITS-1:0] dc_wb_req_data;
  wire dc_wb_done_ready;
  wire dc_bi_dc_done_valid;
  wire [BI_SLOT_W-1:0] dc_bi_dc_done_slot;
  wire dc_err_evt_valid;
  wire [APB_ERR_EVT_W-1:0] dc_err_evt_code;
  wire [APB_ARRAY_W-1:0] dc_err_evt_array;
  wire [HART_W-1:0] dc_err_evt_hart;
  wire [PADDR_W-1:0] dc_err_evt_addr;
  wire dc_inj_done;

  // Memory management
  wire mmu_sfence_done;
  wire [XLEN-1:0] mmu_pmp_rd_data;
  wire [MEM_PIPES*DST_W-1:0] mmu_dtlb_status;
  wire [MEM_PIPES*CAUSE_W-1:0] mmu_dtlb_cause;
  wire [MEM_PIPES*PADDR_W-1:0] mmu_dtlb_paddr;
  wire [MEM_PIPES-1:0] mmu_dtlb_io;
  wire [MEM_PIPES-1:0] mmu_dtlb_cross;
  wire mmu_dans_valid;
  wire [HART_W-1:0] mmu_dans_hart;
  wire [ROB_ID_W-1:0] mmu_dans_rob_id;
  wire [ANS_W-1:0] mmu_dans_kind;
  wire [CAUSE_W-1:0] mmu_dans_cause;
  wire [LINE_ADDR_W-1:0] mmu_dans_line;
  wire mmu_itw_req_ready;
  wire mmu_itw_rsp_valid;
  wire [HART_W-1:0] mmu_itw_rsp_hart;
  wire mmu_itw_rsp_fault;
  wire [CAUSE_W-1:0] mmu_itw_rsp_cause;
  wire [LINE_ADDR_W-1:0] mmu_itw_rsp_line;
  wire mmu_itlb_fill_valid;
  wire [TE_DATA_W-1:0] mmu_itlb_fill_entry;
  wire [PMP_WORDS-1:0] mmu_fe_pmp_ok;
  wire mmu_ptw_req_valid;
  wire [WALKER_W-1:0] mmu_ptw_req_id;
  wire [HART_W-1:0] mmu_ptw_req_hart;
  wire [PADDR_W-1:0] mmu_ptw_req_paddr;
  wire mmu_ptw_req_nomiss;
  wire mmu_ptw_req_ra;
  wire mmu_err_evt_valid;
  wire [APB_ERR_EVT_W-1:0] mmu_err_evt_code;
  wire [APB_ARRAY_W-1:0] mmu_err_evt_array;
  wire [HART_W-1:0] mmu_err_evt_hart;
  wire [PADDR_W-1:0] mmu_err_evt_addr;
  wire mmu_inj_done;

  // Reorder buffer
  wire rob_row_valid;
  wire [ROB_ROW_W-1:0] rob_row;
  wire [NUM_HARTS*USE_CNT_W-1:0] rob_used;
  wire [NUM_HARTS-1:0] rob_head_valid;
  wire [NUM_HARTS*ROB_ID_W-1:0] rob_head_id;
  wire rob_hx_wb_valid;
  wire [PREG_W-1:0] rob_hx_wb_prd;
  wire [XLEN-1:0] rob_hx_wb_data;
  wire rob_hx_wb_inv;
  wire rob_flush_valid;
  wire [HART_W-1:0] rob_flush_hart;
  wire [PC_W-1:0] rob_flush_pc;
  wire rob_flush_ra_exit;
  wire [COMMIT_W-1:0] rob_cm_valid;
  wire [COMMIT_W*HART_W-1:0] rob_cm_hart;
  wire [COMMIT_W-1:0] rob_cm_ra;
  wire [COMMIT_W-1:0] rob_cm_pdst_we;
  wire [COMMIT_W-1:0] rob_cm_fp;
  wire [COMMIT_W*AREG_W-1:0] rob_cm_rd;
  wire [COMMIT_W*PREG_W-1:0] rob_cm_pdst;
  wire [COMMIT_W*PREG_W-1:0] rob_cm_pdst_old;
  wire [COMMIT_W-1:0] rob_cm_lq;
  wire [COMMIT_W*LQ_IDX_W-1:0] rob_cm_lq_idx;
  wire [COMMIT_W-1:0] rob_cm_sq;
  wire [COMMIT_W*SQ_IDX_W-1:0] rob_cm_sq_idx;
  wire rob_cm_br_valid;
  wire [HART_W-1:0] rob_cm_br_hart;
  wire [BPQ_IDX_W-1:0] rob_cm_br_bpq;
  wire rob_cm_br_taken;
  wire [PC_W-1:0] rob_cm_br_target;
  wire [BR_KIND_W-1:0] rob_cm_br_kind;
  wire rob_cm_br_train;
  wire [COMMIT_W-1:0] rob_rf_rd_valid;
  wire [COMMIT_W-1:0] rob_rf_rd_fp;
  wire [COMMIT_W*PREG_W-1:0] rob_rf_rd_preg;
  wire [COMMIT_W-1:0] rob_sq_lk_valid;
  wire [COMMIT_W*SQ_IDX_W-1:0] rob_sq_lk_idx;
  wire [NUM_HARTS-1:0] rob_hold_ack;
  wire [NUM_HARTS-1:0] rob_drain_req;
  wire rob_dc_clean_req;
  wire [HART_W-1:0] rob_dc_clean_hart;
  wire rob_ic_inval_req;
  wire rob_sfence_req;
  wire [HART_W-1:0] rob_sfence_hart;
  wire [XLEN-1:0] rob_sfence_vaddr;
  wire [ASID_W-1:0] rob_sfence_asid;
  wire rob_sfence_all_addr;
  wire rob_sfence_all_asid;
  wire [NUM_HARTS-1:0] rob_sleep;
  wire [NUM_HARTS-1:0] rob_sleep_next;
  wire [NUM_HARTS-1:0] rob_wfi_stop;
  wire [NUM_HARTS*3-1:0] rob_frm;
  wire [NUM_HARTS*2-1:0] rob_csr_priv;
  wire [NUM_HARTS-1:0] rob_csr_mprv;
  wire [NUM_HARTS*2-1:0] rob_csr_mpp;
  wire [NUM_HARTS-1:0] rob_csr_sum;
  wire [NUM_HARTS-1:0] rob_csr_mxr;
  wire [NUM_HARTS-1:0] rob_csr_satp_sv39;
  wire [NUM_HARTS*ASID_W-1:0] rob_csr_satp_asid;
  wire [NUM_HARTS*SATP_PPN_W-1:0] rob_csr_satp_ppn;
  wire rob_pmp_wr_valid;
  wire [HART_W-1:0] rob_pmp_wr_hart;
  wire [CSR_W-1:0] rob_pmp_wr_addr;
  wire [XLEN-1:0] rob_pmp_wr_data;
  wire [HART_W-1:0] rob_pmp_rd_hart;
  wire [CSR_W-1:0] rob_pmp_rd_addr;
  wire rob_err_evt_valid;
  wire [APB_ERR_EVT_W-1:0] rob_err_evt_code;
  wire [APB_ARRAY_W-1:0] rob_err_evt_array;
  wire [HART_W-1:0] rob_err_evt_hart;
  wire [PADDR_W-1:0] rob_err_evt_addr;
  wire [NUM_HARTS-1:0] rob_ra_head_valid;
  wire [NUM_HARTS*ROB_ID_W-1:0] rob_ra_head_id;
  wire [NUM_HARTS*PC_W-1:0] rob_ra_head_pc;
  wire [NUM_HARTS*LQ_IDX_W-1:0] rob_ra_head_lq;
  wire [NUM_HARTS-1:0] rob_ra_head_dst_we;
  wire [NUM_HARTS-1:0] rob_ra_head_dst_fp;
  wire [NUM_HARTS*PREG_W-1:0] rob_ra_head_dst_preg;
  wire [NUM_HARTS-1:0] rob_irq_pending;

  // Runahead control
  wire [NUM_HARTS-1:0] ra_enter;
  wire [NUM_HARTS-1:0] ra_active;
  wire [NUM_HARTS-1:0] ra_exit;
  wire [NUM_HARTS-1:0] ra_dst_valid;
  wire [NUM_HARTS-1:0] ra_dst_fp;
  wire [NUM_HARTS*PREG_W-1:0] ra_dst_preg;
  wire [NUM_HARTS-1:0] ra_exit_req;
  wire [NUM_HARTS*PC_W-1:0] ra_exit_pc;
  wire [NUM_HARTS-1:0] ra_blk_err;
  wire [NUM_HARTS-1:0] ra_fetch_stop;
  wire [NUM_HARTS-1:0] ra_hart_yield;
  wire [NUM_HARTS-1:0] ra_evt_ra_entered;
  wire [NUM_HARTS-1:0] ra_evt_ra_flt_short;
  wire [NUM_HARTS-1:0] ra_evt_ra_flt_overlap;
  wire [NUM_HARTS-1:0] ra_evt_ra_flt_useless;
  wire [NUM_HARTS*PF_EVT_W-1:0] ra_evt_pf_issued;
  wire [NUM_HARTS*PF_EVT_W-1:0] ra_evt_pf_dropped;

  // Bus interface
  wire biu_dc_rd_req_ready;
  wire biu_dc_fill_valid;
  wire [MSHR_IDX_W-1:0] biu_dc_fill_mshr;
  wire [LINE_BEAT_W-1:0] biu_dc_fill_beat;
  wire biu_dc_fill_last;
  wire [AXI_DATA_W-1:0] biu_dc_fill_data;
  wire biu_dc_fill_err;
  wire biu_dc_wb_req_ready;
  wire biu_dc_wb_done_valid;
  wire [WBB_IDX_W-1:0] biu_dc_wb_done_idx;
  wire biu_dc_wb_done_err;
  wire biu_dc_io_rd_req_ready;
  wire biu_dc_io_rd_rsp_valid;
  wire [HART_W-1:0] biu_dc_io_rd_rsp_hart;
  wire [XLEN-1:0] biu_dc_io_rd_rsp_data;
  wire biu_dc_io_rd_rsp_err;
  wire biu_dc_io_wr_req_ready;
  wire biu_dc_io_wr_rsp_valid;
  wire [HART_W-1:0] biu_dc_io_wr_rsp_hart;
  wire biu_dc_io_wr_rsp_err;
  wire biu_fe_rd_req_ready;
  wire biu_fe_fill_valid;
  wire [HART_W-1:0] biu_fe_fill_hart;
  wire [LINE_BEAT_W-1:0] biu_fe_fill_beat;
  wire biu_fe_fill_last;
  wire [AXI_DATA_W-1:0] biu_fe_fill_data;
  wire biu_fe_fill_err;
  wire biu_bi_inv_valid;
  wire [BI_SLOT_W-1:0] biu_bi_inv_slot;
  wire [LINE_ADDR_W-1:0] biu_bi_inv_line;
  wire [MSHR_N-1:0] biu_bi_inv_fly;
  wire biu_inj_arm;
  wire biu_inj_double;
  wire [APB_ARRAY_W-1:0] biu_inj_target;
  wire [APB_ERR_INJ_POS_W-1:0] biu_inj_bit0;
  wire [APB_ERR_INJ_POS_W-1:0] biu_inj_bit1;
  wire [APB_SMT_CTRL_RA_YIELD_W-1:0] biu_smt_ra_yield;
  wire [APB_SMT_CTRL_PF_CAP_W-1:0] biu_smt_pf_cap;
  wire [NUM_HARTS-1:0] biu_ra_en;
  wire [NUM_HARTS-1:0] biu_ra_short_en;
  wire [NUM_HARTS-1:0] biu_ra_overlap_en;
  wire [NUM_HARTS-1:0] biu_ra_useless_en;
  wire [NUM_HARTS*APB_RA_LIMIT_W-1:0] biu_ra_threshold;
  wire [NUM_HARTS*APB_RA_LIMIT_W-1:0] biu_ra_short_limit;
  wire [NUM_HARTS*APB_CAP_A_ROB_W-1:0] biu_cap_rob;
  wire [NUM_HARTS*APB_CAP_A_LQ_W-1:0] biu_cap_lq;
  wire [NUM_HARTS*APB_CAP_A_SQ_W-1:0] biu_cap_sq;
  wire [NUM_HARTS*APB_CAP_A_SNAP_W-1:0] biu_cap_snap;
  wire [NUM_HARTS*APB_CAP_B_IQ_W-1:0] biu_cap_iq_a;
  wire [NUM_HARTS*APB_CAP_B_IQ_W-1:0] biu_cap_iq_b;
  wire [NUM_HARTS*APB_CAP_B_IQ_W-1:0] biu_cap_iq_mem;
  wire [NUM_HARTS*APB_CAP_B_IQ_W-1:0] biu_cap_iq_fp;
  wire [NUM_HARTS*APB_CAP_C_COMMIT_W-1:0] biu_cap_commit;

  // Glue between the units
  wire [NUM_HARTS*PC_W-1:0] core_boot_pc;
  wire [NUM_HARTS*BE_ICOUNT_W-1:0] core_be_icount;
  wire [NUM_HARTS*ICOUNT_W-1:0] core_icount;
  wire [NUM_HARTS*USE_CNT_W-1:0] core_cap_rob;
  wire [NUM_HARTS*USE_CNT_W-1:0] core_cap_iqa;
  wire [NUM_HARTS*USE_CNT_W-1:0] core_cap_iqb;
  wire [NUM_HARTS*USE_CNT_W-1:0] core_cap_iqm;
  wire [NUM_HARTS*USE_CNT_W-1:0] core_cap_iqf;
  wire [NUM_HARTS*USE_CNT_W-1:0] core_cap_lq;
  wire [NUM_HARTS*USE_CNT_W-1:0] core_cap_sq;
  wire [NUM_HARTS*USE_CNT_W-1:0] core_cap_snap;
  wire [NUM_HARTS*INSTRET_EVT_W-1:0] core_instret;
  wire [HART_W-1:0] core_pop_hart;
  wire [POP_CNT_W-1:0] core_pop_count;
  wire core_sfence_addr_valid;
  wire [VPN_W-1:0] core_sfence_vpn;
  wire core_sfence_asid_valid;
  wire core_brk_valid;
  wire core_brk_mispredict;
  wire [BR_TAG_W-1:0] core_brk_tag;

  // Count the commit lanes of one hart
  function automatic [INSTRET_EVT_W-1:0] core_commits;
    input [COMMIT_W-1:0] valid;
    input [COMMIT_W*HART_W-1:0] hart;
    input [HART_W-1:0] target;
    integer lane;
    begin
      core_commits = {INSTRET_EVT_W{1'b0}};
      for (lane = 0; lane < COMMIT_W; lane = lane + 1) begin
        if (valid[lane] && (hart[lane*HART_W+:HART_W] == target)) begin
          core_commits = core_commits + 1'b1;
        end
      end
    end
  endfunction

  // Per-hart glue
  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_hart
      localparam [HART_W-1:0] ME = g;

      // Boot PC from the physical boot address
      assign core_boot_pc[g*PC_W+:PC_W] = {1'b0, boot_addr_i[g*PADDR_W+:PADDR_W]};

      // ICOUNT: issue queue entries, then the instruction queue on top
      assign core_be_icount[g*BE_ICOUNT_W+:BE_ICOUNT_W] =
          {1'b0, iq_iqa_used[g*USE_CNT_W+:USE_CNT_W]} + {1'b0, iq_iqb_used[g*USE_CNT_W+:USE_CNT_W]} +
          {1'b0, iq_iqm_used[g*USE_CNT_W+:USE_CNT_W]} + {1'b0, iq_iqf_used[g*USE_CNT_W+:USE_CNT_W]};
      assign core_icount[g*ICOUNT_W+:ICOUNT_W] =
          {{(ICOUNT_W - INSTQ_CNT_W) {1'b0}}, fe_iq_count[g*INSTQ_CNT_W+:INSTQ_CNT_W]} +
          {1'b0, core_be_icount[g*BE_ICOUNT_W+:BE_ICOUNT_W]};

      // Caps of the hart's APB block, zero-extended to the rename counts
      assign core_cap_rob[g*USE_CNT_W+:USE_CNT_W] = biu_cap_rob[g*APB_CAP_A_ROB_W+:APB_CAP_A_ROB_W];
      assign core_cap_lq[g*USE_CNT_W+:USE_CNT_W] = biu_cap_lq[g*APB_CAP_A_LQ_W+:APB_CAP_A_LQ_W];
      assign core_cap_sq[g*USE_CNT_W+:USE_CNT_W] = {
        1'b0, biu_cap_sq[g*APB_CAP_A_SQ_W+:APB_CAP_A_SQ_W]
      };
      assign core_cap_snap[g*USE_CNT_W+:USE_CNT_W] = {
        1'b0, biu_cap_snap[g*APB_CAP_A_SNAP_W+:APB_CAP_A_SNAP_W]
      };
      assign core_cap_iqa[g*USE_CNT_W+:USE_CNT_W] = {
        1'b0, biu_cap_iq_a[g*APB_CAP_B_IQ_W+:APB_CAP_B_IQ_W]
      };
      assign core_cap_iqb[g*USE_CNT_W+:USE_CNT_W] = {
        1'b0, biu_cap_iq_b[g*APB_CAP_B_IQ_W+:APB_CAP_B_IQ_W]
      };
      assign core_cap_iqm[g*USE_CNT_W+:USE_CNT_W] = {
        1'b0, biu_cap_iq_mem[g*APB_CAP_B_IQ_W+:APB_CAP_B_IQ_W]
      };
      assign core_cap_iqf[g*USE_CNT_W+:USE_CNT_W] = {
        1'b0, biu_cap_iq_fp[g*APB_CAP_B_IQ_W+:APB_CAP_B_IQ_W]
      };

      // Instructions committed this cycle, for the instret counter
      assign core_instret[g*INSTRET_EVT_W+:INSTRET_EVT_W] = core_commits(
          rob_cm_valid & ~rob_cm_ra, rob_cm_hart, ME
      );
    end
  endgenerate

  // Rename pops one hart a cycle
  generate
    if (NUM_HARTS == 1) begin : g_pop1
      assign core_pop_hart  = 1'b0;
      assign core_pop_count = ren_inq_pop;
    end else begin : g_pop2
      assign core_pop_hart = |ren_inq_pop[POP_CNT_W+:POP_CNT_W];
      assign core_pop_count = core_pop_hart ? ren_inq_pop[POP_CNT_W+:POP_CNT_W] : ren_inq_pop[0+:POP_CNT_W];
    end
  endgenerate

  // SFENCE.VMA operands in the translation units' form
  assign core_sfence_addr_valid = !rob_sfence_all_addr;
  assign core_sfence_vpn = rob_sfence_vaddr[PAGE_OFF_W+:VPN_W];
  assign core_sfence_asid_valid = !rob_sfence_all_asid;

  // Kill bus: a branch resolved by jc_ex, or an INV branch that jc_iq resolved as predicted
  assign core_brk_valid = ex_res_valid || iq_brc_valid;
  assign core_brk_mispredict = ex_res_valid && ex_res_mispredict;
  assign core_brk_tag = ex_res_valid ? ex_res_tag : iq_brc_tag;

  // Outputs that no unit reads: status kept for debug, address bits below the accessed word,
  // and ports whose neighbour derives the information itself (see the unit port tables)
  /* verilator lint_off UNUSEDSIGNAL */
  wire core_unused = ^{
    biu_dc_io_rd_rsp_hart,
    biu_dc_io_wr_rsp_err,
    biu_dc_wb_done_err,
    ex_res_call,
    ex_res_ret,
    ex_res_target,
    fe_iq_full,
    fp_int_wb_req,
    lsu_dc_tg_rob_id,
    lsu_lk_req_size,
    mmu_dtlb_cross,
    mmu_dtlb_io,
    mmu_ptw_req_paddr[WORD_OFF_W-1:0],
    ren_ds_br_snap,
    rob_drain_req,
    rob_ra_head_id,
    rob_sfence_vaddr[XLEN-1:PAGE_OFF_W+VPN_W],
    rob_sfence_vaddr[PAGE_OFF_W-1:0]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Front end
  jc_fe #(
      .NUM_HARTS(NUM_HARTS)
  ) u_fe (
      .clk_i(clk_i),
      .rst_ni(core_rst_n),
      .boot_pc_i(core_boot_pc),
      .be_icount_i(core_be_icount),
      .ra_active_i(ra_active),
      .ra_fetch_stop_i(ra_fetch_stop),
      .wfi_stop_i(rob_wfi_stop),
      .smt_ra_yield_i(biu_smt_ra_yield),
      .brk_valid_i(core_brk_valid),
      .brk_mispredict_i(core_brk_mispredict),
      .rs_hart_i(ex_res_hart),
      .rs_pc_i(ex_res_redirect_pc),
      .flush_valid_i(rob_flush_valid),
      .flush_hart_i(rob_flush_hart),
      .flush_pc_i(rob_flush_pc),
      .fencei_req_i(rob_ic_inval_req),
      .fencei_done_o(fe_fencei_done),
      .bp_f1_valid_o(fe_bp_f1_valid),
      .bp_f1_hart_o(fe_bp_f1_hart),
      .bp_f1_pc_o(fe_bp_f1_pc),
      .bp_f2_taken_i(bp_f2_taken),
      .bp_f2_target_i(bp_f2_target),
      .bp_f3_valid_o(fe_bp_f3_valid),
      .bp_f3_pd_cond_o(fe_bp_f3_pd_cond),
      .bp_f3_pd_jump_o(fe_bp_f3_pd_jump),
      .bp_f3_pd_call_o(fe_bp_f3_pd_call),
      .bp_f3_pd_ret_o(fe_bp_f3_pd_ret),
      .bp_f3_taken_i(bp_f3_taken),
      .bp_f3_pos_i(bp_f3_pos),
      .bp_f3_npc_i(bp_f3_npc),
      .bp_f3_redirect_i(bp_f3_redirect),
      .bp_f3_stall_i(bp_f3_stall),
      .bp_f3_bpq_i(bp_f3_bpq),
      .iq_count_o(fe_iq_count),
      .iq_full_o(fe_iq_full),
      .iq_valid_o(fe_iq_valid),
      .iq_uop_o(fe_iq_uop),
      .ren_pop_hart_i(core_pop_hart),
      .ren_pop_count_i(core_pop_count),
      .fe_rd_req_valid_o(fe_rd_req_valid),
      .fe_rd_req_ready_i(biu_fe_rd_req_ready),
      .fe_rd_req_hart_o(fe_rd_req_hart),
      .fe_rd_req_line_o(fe_rd_req_line),
      .fe_fill_valid_i(biu_fe_fill_valid),
      .fe_fill_ready_o(fe_fill_ready),
      .fe_fill_hart_i(biu_fe_fill_hart),
      .fe_fill_beat_i(biu_fe_fill_beat),
      .fe_fill_last_i(biu_fe_fill_last),
      .fe_fill_data_i(biu_fe_fill_data),
      .fe_fill_err_i(biu_fe_fill_err),
      .bi_inv_valid_i(biu_bi_inv_valid),
      .bi_inv_slot_i(biu_bi_inv_slot),
      .bi_inv_line_i(biu_bi_inv_line),
      .bi_fe_done_valid_o(fe_bi_fe_done_valid),
      .bi_fe_done_slot_o(fe_bi_fe_done_slot),
      .inj_arm_i(biu_inj_arm),
      .inj_double_i(biu_inj_double),
      .inj_target_i(biu_inj_target),
      .inj_bit0_i(biu_inj_bit0),
      .inj_bit1_i(biu_inj_bit1),
      .inj_done_o(fe_inj_done),
      .err_evt_valid_o(fe_err_evt_valid),
      .err_evt_code_o(fe_err_evt_code),
      .err_evt_array_o(fe_err_evt_array),
      .err_evt_hart_o(fe_err_evt_hart),
      .err_evt_addr_o(fe_err_evt_addr),
      .csr_priv_i(rob_csr_priv),
      .csr_sum_i(rob_csr_sum),
      .csr_mxr_i(rob_csr_mxr),
      .csr_sv39_i(rob_csr_satp_sv39),
      .csr_asid_i(rob_csr_satp_asid),
      .itlb_fill_valid_i(mmu_itlb_fill_valid),
      .itlb_fill_entry_i(mmu_itlb_fill_entry),
      .sf_valid_i(rob_sfence_req),
      .sf_hart_i(rob_sfence_hart),
      .sf_addr_valid_i(core_sfence_addr_valid),
      .sf_vpn_i(core_sfence_vpn),
      .sf_asid_valid_i(core_sfence_asid_valid),
      .sf_asid_i(rob_sfence_asid),
      .itw_req_valid_o(fe_itw_req_valid),
      .itw_req_ready_i(mmu_itw_req_ready),
      .itw_req_hart_o(fe_itw_req_hart),
      .itw_req_vpn_o(fe_itw_req_vpn),
      .itw_cancel_o(fe_itw_cancel),
      .itw_rsp_valid_i(mmu_itw_rsp_valid),
      .itw_rsp_hart_i(mmu_itw_rsp_hart),
      .itw_rsp_fault_i(mmu_itw_rsp_fault),
      .itw_rsp_cause_i(mmu_itw_rsp_cause),
      .itw_rsp_line_i(mmu_itw_rsp_line),
      .fault_line_o(fe_fault_line),
      .fe_pmp_hart_o(fe_pmp_hart),
      .fe_pmp_block_o(fe_pmp_block),
      .fe_pmp_ok_i(mmu_fe_pmp_ok)
  );

  // Branch predictor
  jc_bp #(
      .NUM_HARTS(NUM_HARTS)
  ) u_bp (
      .clk_i(clk_i),
      .rst_ni(core_rst_n),
      .f1_valid_i(fe_bp_f1_valid),
      .f1_hart_i(fe_bp_f1_hart),
      .f1_pc_i(fe_bp_f1_pc),
      .f2_taken_o(bp_f2_taken),
      .f2_target_o(bp_f2_target),
      .f3_valid_i(fe_bp_f3_valid),
      .f3_pd_cond_i(fe_bp_f3_pd_cond),
      .f3_pd_jump_i(fe_bp_f3_pd_jump),
      .f3_pd_call_i(fe_bp_f3_pd_call),
      .f3_pd_ret_i(fe_bp_f3_pd_ret),
      .f3_taken_o(bp_f3_taken),
      .f3_pos_o(bp_f3_pos),
      .f3_npc_o(bp_f3_npc),
      .f3_redirect_o(bp_f3_redirect),
      .f3_stall_o(bp_f3_stall),
      .f3_bpq_o(bp_f3_bpq),
      .ex_valid_i(iq_p1_valid),
      .ex_hart_i(iq_p1_hart),
      .ex_bpq_i(iq_p1_bpq),
      .brk_valid_i(ex_res_valid),
      .brk_mispredict_i(ex_res_mispredict),
      .flush_valid_i(rob_flush_valid),
      .flush_hart_i(rob_flush_hart),
      .rs_hart_i(ex_res_hart),
      .rs_bpq_i(ex_res_bpq),
      .rs_taken_i(ex_res_taken),
      .rs_kind_i(ex_res_kind),
      .cm_valid_i(rob_cm_br_valid),
      .cm_hart_i(rob_cm_br_hart),
      .cm_bpq_i(rob_cm_br_bpq),
      .cm_taken_i(rob_cm_br_taken),
      .cm_target_i(rob_cm_br_target),
      .cm_kind_i(rob_cm_br_kind),
      .cm_train_i(rob_cm_br_train),
      .ra_checkpoint_i(ra_enter),
      .ra_restore_i(ra_exit)
  );

  // Rename
  jc_ren #(
      .NUM_HARTS(NUM_HARTS)
  ) u_ren (
      .clk_i(clk_i),
      .rst_ni(core_rst_n),
      .inq_valid_i(fe_iq_valid),
      .inq_uop_i(fe_iq_uop),
      .inq_pop_o(ren_inq_pop),
      .icount_i(core_icount),
      .hart_yield_i(ra_hart_yield),
      .cap_rob_i(core_cap_rob),
      .cap_iqa_i(core_cap_iqa),
      .cap_iqb_i(core_cap_iqb),
      .cap_iqm_i(core_cap_iqm),
      .cap_iqf_i(core_cap_iqf),
      .cap_lq_i(core_cap_lq),
      .cap_sq_i(core_cap_sq),
      .cap_snap_i(core_cap_snap),
      .rob_used_i(rob_used),
      .iqa_used_i(iq_iqa_used),
      .iqb_used_i(iq_iqb_used),
      .iqm_used_i(iq_iqm_used),
      .iqf_used_i(iq_iqf_used),
      .lq_used_i(lsu_lq_used),
      .sq_used_i(lsu_sq_used),
      .rob_row_valid_i(rob_row_valid),
      .rob_row_i(rob_row),
      .iqa_free_i(iq_iqa_free),
      .iqb_free_i(iq_iqb_free),
      .iqm_free_i(iq_iqm_free),
      .iqf_free_i(iq_iqf_free),
      .lq_free_cnt_i(lsu_lq_free_cnt),
      .lq_free_idx_i(lsu_lq_free_idx),
      .sq_free_cnt_i(lsu_sq_free_cnt),
      .sq_free_idx_i(lsu_sq_free_idx),
      .ds_rob_alloc_o(ren_ds_rob_alloc),
      .ds_hart_o(ren_ds_hart),
      .ds_rob_row_o(ren_ds_rob_row),
      .ds_valid_o(ren_ds_valid),
      .ds_uop_o(ren_ds_uop),
      .ds_mask_o(ren_ds_mask),
      .ds_br_snap_o(ren_ds_br_snap),
      .ds_br_tag_o(ren_ds_br_tag),
      .ds_pdst_we_o(ren_ds_pdst_we),
      .ds_pdst_o(ren_ds_pdst),
      .ds_pdst_old_o(ren_ds_pdst_old),
      .ds_psrc_o(ren_ds_psrc),
      .ds_src_ready_o(ren_ds_src_ready),
      .ds_src_inv_o(ren_ds_src_inv),
      .ds_done_o(ren_ds_done),
      .ds_inv_o(ren_ds_inv),
      .ds_iqa_o(ren_ds_iqa),
      .ds_iqb_o(ren_ds_iqb),
      .ds_iqm_o(ren_ds_iqm),
      .ds_iqf_o(ren_ds_iqf),
      .ds_lq_o(ren_ds_lq),
      .ds_lq_idx_o(ren_ds_lq_idx),
      .ds_sq_o(ren_ds_sq),
      .ds_sq_idx_o(ren_ds_sq_idx),
      .wb_int_valid_i(iq_wb_int_valid),
      .wb_int_preg_i(iq_wb_int_preg),
      .wb_int_inv_i(iq_wb_int_inv),
      .wb_fp_valid_i(iq_wb_fp_valid),
      .wb_fp_preg_i(iq_wb_fp_preg),
      .wb_fp_inv_i(iq_wb_fp_inv),
      .cm_valid_i(rob_cm_pdst_we),
      .cm_hart_i(rob_cm_hart),
      .cm_fp_i(rob_cm_fp),
      .cm_rd_i(rob_cm_rd),
      .cm_pdst_i(rob_cm_pdst),
      .cm_pdst_old_i(rob_cm_pdst_old),
      .brk_valid_i(core_brk_valid),
      .brk_mispredict_i(core_brk_mispredict),
      .brk_tag_i(core_brk_tag),
      .flush_valid_i(rob_flush_valid),
      .flush_hart_i(rob_flush_hart),
      .ra_enter_i(ra_enter),
      .ra_exit_i(ra_exit),
      .ra_dst_valid_i(ra_dst_valid),
      .ra_dst_fp_i(ra_dst_fp),
      .ra_dst_preg_i(ra_dst_preg)
  );

  // Issue queues and register files
  jc_iq #(
      .NUM_HARTS(NUM_HARTS)
  ) u_iq (
      .clk_i(clk_i),
      .rst_ni(core_rst_n),
      .brk_valid_i(core_brk_valid),
      .brk_mispredict_i(core_brk_mispredict),
      .brk_tag_i(core_brk_tag),
      .flush_valid_i(rob_flush_valid),
      .flush_hart_i(rob_flush_hart),
      .ds_hart_i(ren_ds_hart),
      .ds_rob_row_i(ren_ds_rob_row),
      .ds_valid_i(ren_ds_valid),
      .ds_uop_i(ren_ds_uop),
      .ds_mask_i(ren_ds_mask),
      .ds_br_tag_i(ren_ds_br_tag),
      .ds_pdst_we_i(ren_ds_pdst_we),
      .ds_pdst_i(ren_ds_pdst),
      .ds_psrc_i(ren_ds_psrc),
      .ds_src_ready_i(ren_ds_src_ready),
      .ds_src_inv_i(ren_ds_src_inv),
      .ds_iqa_i(ren_ds_iqa),
      .ds_iqb_i(ren_ds_iqb),
      .ds_iqm_i(ren_ds_iqm),
      .ds_iqf_i(ren_ds_iqf),
      .ds_lq_idx_i(ren_ds_lq_idx),
      .ds_sq_idx_i(ren_ds_sq_idx),
      .iqa_free_o(iq_iqa_free),
      .iqb_free_o(iq_iqb_free),
      .iqm_free_o(iq_iqm_free),
      .iqf_free_o(iq_iqf_free),
      .iqa_used_o(iq_iqa_used),
      .iqb_used_o(iq_iqb_used),
      .iqm_used_o(iq_iqm_used),
      .iqf_used_o(iq_iqf_used),
      .head_valid_i(rob_head_valid),
      .head_id_i(rob_head_id),
      .p0_valid_o(iq_p0_valid),
      .p0_fu_o(iq_p0_fu),
      .p0_op_o(iq_p0_op),
      .p0_word_o(iq_p0_word),
      .p0_rs1_o(iq_p0_rs1),
      .p0_rs2_o(iq_p0_rs2),
      .p0_imm_o(iq_p0_imm),
      .p0_use_imm_o(iq_p0_use_imm),
      .p0_pc_o(iq_p0_pc),
      .p0_prd_o(iq_p0_prd),
      .p0_rd_we_o(iq_p0_rd_we),
      .p0_rob_id_o(iq_p0_rob_id),
      .p0_hart_o(iq_p0_hart),
      .p0_br_mask_o(iq_p0_br_mask),
      .p1_valid_o(iq_p1_valid),
      .p1_op_o(iq_p1_op),
      .p1_rs1_o(iq_p1_rs1),
      .p1_rs2_o(iq_p1_rs2),
      .p1_imm_o(iq_p1_imm),
      .p1_pc_o(iq_p1_pc),
      .p1_rvc_o(iq_p1_rvc),
      .p1_pred_taken_o(iq_p1_pred_taken),
      .p1_pred_target_o(iq_p1_pred_target),
      .p1_bpq_o(iq_p1_bpq),
      .p1_call_o(iq_p1_call),
      .p1_ret_o(iq_p1_ret),
      .p1_prd_o(iq_p1_prd),
      .p1_rd_we_o(iq_p1_rd_we),
      .p1_rob_id_o(iq_p1_rob_id),
      .p1_hart_o(iq_p1_hart),
      .p1_br_mask_o(iq_p1_br_mask),
      .p1_br_tag_o(iq_p1_br_tag),
      .p2_valid_o(iq_p2_valid),
      .p2_fu_o(iq_p2_fu),
      .p2_op_o(iq_p2_op),
      .p2_word_o(iq_p2_word),
      .p2_rs1_o(iq_p2_rs1),
      .p2_rs2_o(iq_p2_rs2),
      .p2_imm_o(iq_p2_imm),
      .p2_use_imm_o(iq_p2_use_imm),
      .p2_pc_o(iq_p2_pc),
      .p2_prd_o(iq_p2_prd),
      .p2_rd_we_o(iq_p2_rd_we),
      .p2_rob_id_o(iq_p2_rob_id),
      .p2_hart_o(iq_p2_hart),
      .p2_br_mask_o(iq_p2_br_mask),
      .p3_valid_o(iq_p3_valid),
      .p3_op_o(iq_p3_op),
      .p3_word_o(iq_p3_word),
      .p3_rs1_o(iq_p3_rs1),
      .p3_rs2_o(iq_p3_rs2),
      .p3_imm_o(iq_p3_imm),
      .p3_use_imm_o(iq_p3_use_imm),
      .p3_pc_o(iq_p3_pc),
      .p3_prd_o(iq_p3_prd),
      .p3_rd_we_o(iq_p3_rd_we),
      .p3_rob_id_o(iq_p3_rob_id),
      .p3_hart_o(iq_p3_hart),
      .p3_br_mask_o(iq_p3_br_mask),
      .p0_wb_valid_i(ex_p0_wb_valid),
      .p0_wb_prd_i(ex_p0_wb_prd),
      .p0_wb_data_i(ex_p0_wb_data),
      .p1_wb_valid_i(ex_p1_wb_valid),
      .p1_wb_prd_i(ex_p1_wb_prd),
      .p1_wb_data_i(ex_p1_wb_data),
      .p2_wb_valid_i(ex_p2_wb_valid),
      .p2_wb_prd_i(ex_p2_wb_prd),
      .p2_wb_data_i(ex_p2_wb_data),
      .p3_wb_valid_i(ex_p3_wb_valid),
      .p3_wb_prd_i(ex_p3_wb_prd),
      .p3_wb_data_i(ex_p3_wb_data),
      .mul_wkup_valid_i(ex_mul_wkup_valid),
      .mul_wkup_prd_i(ex_mul_wkup_prd),
      .div_busy_i(ex_div_busy),
      .div_wb_req_i(ex_div_wb_req),
      .div_wkup_valid_i(ex_div_wkup_valid),
      .div_wkup_prd_i(ex_div_wkup_prd),
      .hx_valid_o(iq_hx_valid),
      .hx_hart_o(iq_hx_hart),
      .hx_rob_id_o(iq_hx_rob_id),
      .hx_rd_we_o(iq_hx_rd_we),
      .hx_prd_o(iq_hx_prd),
      .hx_rs1_o(iq_hx_rs1),
      .hx_rs2_o(iq_hx_rs2),
      .hx_wb_valid_i(rob_hx_wb_valid),
      .hx_wb_prd_i(rob_hx_wb_prd),
      .hx_wb_data_i(rob_hx_wb_data),
      .hx_wb_inv_i(rob_hx_wb_inv),
      .iq_inv_valid_o(iq_inv_valid),
      .iq_inv_hart_o(iq_inv_hart),
      .iq_inv_rob_id_o(iq_inv_rob_id),
      .fq_inv_valid_o(iq_fq_inv_valid),
      .fq_inv_hart_o(iq_fq_inv_hart),
      .fq_inv_rob_id_o(iq_fq_inv_rob_id),
      .brc_valid_o(iq_brc_valid),
      .brc_tag_o(iq_brc_tag),
      .p4_valid_o(iq_p4_valid),
      .p4_rs1_o(iq_p4_rs1),
      .p4_src_inv_o(iq_p4_src_inv),
      .p4_imm_o(iq_p4_imm),
      .p4_lq_idx_o(iq_p4_lq_idx),
      .p4_rob_id_o(iq_p4_rob_id),
      .p4_hart_o(iq_p4_hart),
      .p4_br_mask_o(iq_p4_br_mask),
      .p5_valid_o(iq_p5_valid),
      .p5_kind_o(iq_p5_kind),
      .p5_rs1_o(iq_p5_rs1),
      .p5_rs2_o(iq_p5_rs2),
      .p5_src_inv_o(iq_p5_src_inv),
      .p5_imm_o(iq_p5_imm),
      .p5_lq_idx_o(iq_p5_lq_idx),
      .p5_sq_idx_o(iq_p5_sq_idx),
      .p5_rob_id_o(iq_p5_rob_id),
      .p5_hart_o(iq_p5_hart),
      .p5_br_mask_o(iq_p5_br_mask),
      .lsu_slot_req_i(lsu_slot_req),
      .ld_cancel_i(lsu_ld_cancel),
      .ld4_wb_valid_i(lsu_wb_valid[0]),
      .ld4_wb_fp_i(lsu_wb_fp[0]),
      .ld4_wb_prd_i(lsu_wb_prd[0*PREG_W+:PREG_W]),
      .ld4_wb_data_i(lsu_wb_data[0*XLEN+:XLEN]),
      .ld4_wb_inv_i(lsu_wb_inv[0]),
      .ld5_wb_valid_i(lsu_wb_valid[1]),
      .ld5_wb_fp_i(lsu_wb_fp[1]),
      .ld5_wb_prd_i(lsu_wb_prd[1*PREG_W+:PREG_W]),
      .ld5_wb_data_i(lsu_wb_data[1*XLEN+:XLEN]),
      .ld5_wb_inv_i(lsu_wb_inv[1]),
      .p6_valid_o(iq_p6_valid),
      .p6_fu_o(iq_p6_fu),
      .p6_op_o(iq_p6_op),
      .p6_fmt_o(iq_p6_fmt),
      .p6_rm_o(iq_p6_rm),
      .p6_cvt_o(iq_p6_cvt),
      .p6_rs1_o(iq_p6_rs1),
      .p6_rs2_o(iq_p6_rs2),
      .p6_rs3_o(iq_p6_rs3),
      .p6_prd_o(iq_p6_prd),
      .p6_rd_we_o(iq_p6_rd_we),
      .p6_rob_id_o(iq_p6_rob_id),
      .p6_hart_o(iq_p6_hart),
      .p6_br_mask_o(iq_p6_br_mask),
      .p6_fp_wb_valid_i(fp_p6_fp_wb_valid),
      .p6_fp_wb_prd_i(fp_p6_fp_wb_prd),
      .p6_fp_wb_data_i(fp_p6_fp_wb_data),
      .p6_int_wb_valid_i(fp_p6_int_wb_valid),
      .p6_int_wb_prd_i(fp_p6_int_wb_prd),
      .p6_int_wb_data_i(fp_p6_int_wb_data),
      .pipe_fp_wkup_valid_i(fp_pipe_fp_wkup_valid),
      .pipe_int_wkup_valid_i(fp_pipe_int_wkup_valid),
      .pipe_wkup_prd_i(fp_pipe_wkup_prd),
      .fdiv_busy_i(fp_fdiv_busy),
      .fdiv_wb_req_i(fp_fdiv_wb_req),
      .fdiv_wkup_valid_i(fp_fdiv_wkup_valid),
      .fdiv_wkup_prd_i(fp_fdiv_wkup_prd),
      .wb_int_valid_o(iq_wb_int_valid),
      .wb_int_preg_o(iq_wb_int_preg),
      .wb_int_inv_o(iq_wb_int_inv),
      .wb_fp_valid_o(iq_wb_fp_valid),
      .wb_fp_preg_o(iq_wb_fp_preg),
      .wb_fp_inv_o(iq_wb_fp_inv),
      .rf_rd_valid_i(rob_rf_rd_valid),
      .rf_rd_fp_i(rob_rf_rd_fp),
      .rf_rd_preg_i(rob_rf_rd_preg),
      .rf_rd_data_o(iq_rf_rd_data)
  );

  // Integer execution
  jc_ex u_ex (
      .clk_i(clk_i),
      .rst_ni(core_rst_n),
      .brk_valid_i(core_brk_valid),
      .brk_mispredict_i(core_brk_mispredict),
      .brk_tag_i(core_brk_tag),
      .flush_valid_i(rob_flush_valid),
      .flush_hart_i(rob_flush_hart),
      .p0_valid_i(iq_p0_valid),
      .p0_fu_i(iq_p0_fu),
      .p0_op_i(iq_p0_op),
      .p0_word_i(iq_p0_word),
      .p0_rs1_i(iq_p0_rs1),
      .p0_rs2_i(iq_p0_rs2),
      .p0_imm_i(iq_p0_imm),
      .p0_use_imm_i(iq_p0_use_imm),
      .p0_pc_i(iq_p0_pc),
      .p0_prd_i(iq_p0_prd),
      .p0_rd_we_i(iq_p0_rd_we),
      .p0_rob_id_i(iq_p0_rob_id),
      .p0_hart_i(iq_p0_hart),
      .p0_br_mask_i(iq_p0_br_mask),
      .p1_valid_i(iq_p1_valid),
      .p1_op_i(iq_p1_op),
      .p1_rs1_i(iq_p1_rs1),
      .p1_rs2_i(iq_p1_rs2),
      .p1_imm_i(iq_p1_imm),
      .p1_pc_i(iq_p1_pc),
      .p1_rvc_i(iq_p1_rvc),
      .p1_pred_taken_i(iq_p1_pred_taken),
      .p1_pred_target_i(iq_p1_pred_target),
      .p1_bpq_i(iq_p1_bpq),
      .p1_call_i(iq_p1_call),
      .p1_ret_i(iq_p1_ret),
      .p1_prd_i(iq_p1_prd),
      .p1_rd_we_i(iq_p1_rd_we),
      .p1_rob_id_i(iq_p1_rob_id),
      .p1_hart_i(iq_p1_hart),
      .p1_br_mask_i(iq_p1_br_mask),
      .p1_br_tag_i(iq_p1_br_tag),
      .p2_valid_i(iq_p2_valid),
      .p2_fu_i(iq_p2_fu),
      .p2_op_i(iq_p2_op),
      .p2_word_i(iq_p2_word),
      .p2_rs1_i(iq_p2_rs1),
      .p2_rs2_i(iq_p2_rs2),
      .p2_imm_i(iq_p2_imm),
      .p2_use_imm_i(iq_p2_use_imm),
      .p2_pc_i(iq_p2_pc),
      .p2_prd_i(iq_p2_prd),
      .p2_rd_we_i(iq_p2_rd_we),
      .p2_rob_id_i(iq_p2_rob_id),
      .p2_hart_i(iq_p2_hart),
      .p2_br_mask_i(iq_p2_br_mask),
      .p3_valid_i(iq_p3_valid),
      .p3_op_i(iq_p3_op),
      .p3_word_i(iq_p3_word),
      .p3_rs1_i(iq_p3_rs1),
      .p3_rs2_i(iq_p3_rs2),
      .p3_imm_i(iq_p3_imm),
      .p3_use_imm_i(iq_p3_use_imm),
      .p3_pc_i(iq_p3_pc),
      .p3_prd_i(iq_p3_prd),
      .p3_rd_we_i(iq_p3_rd_we),
      .p3_rob_id_i(iq_p3_rob_id),
      .p3_hart_i(iq_p3_hart),
      .p3_br_mask_i(iq_p3_br_mask),
      .p0_wb_valid_o(ex_p0_wb_valid),
      .p0_wb_prd_o(ex_p0_wb_prd),
      .p0_wb_data_o(ex_p0_wb_data),
      .p0_cmp_valid_o(ex_p0_cmp_valid),
      .p0_rob_id_o(ex_p0_rob_id),
      .p0_hart_o(ex_p0_hart),
      .p1_wb_valid_o(ex_p1_wb_valid),
      .p1_wb_prd_o(ex_p1_wb_prd),
      .p1_wb_data_o(ex_p1_wb_data),
      .p1_cmp_valid_o(ex_p1_cmp_valid),
      .p1_rob_id_o(ex_p1_rob_id),
      .p1_hart_o(ex_p1_hart),
      .p2_wb_valid_o(ex_p2_wb_valid),
      .p2_wb_prd_o(ex_p2_wb_prd),
      .p2_wb_data_o(ex_p2_wb_data),
      .p2_cmp_valid_o(ex_p2_cmp_valid),
      .p2_rob_id_o(ex_p2_rob_id),
      .p2_hart_o(ex_p2_hart),
      .p3_wb_valid_o(ex_p3_wb_valid),
      .p3_wb_prd_o(ex_p3_wb_prd),
      .p3_wb_data_o(ex_p3_wb_data),
      .p3_cmp_valid_o(ex_p3_cmp_valid),
      .p3_rob_id_o(ex_p3_rob_id),
      .p3_hart_o(ex_p3_hart),
      .res_valid_o(ex_res_valid),
      .res_mispredict_o(ex_res_mispredict),
      .res_tag_o(ex_res_tag),
      .res_hart_o(ex_res_hart),
      .res_rob_id_o(ex_res_rob_id),
      .res_redirect_pc_o(ex_res_redirect_pc),
      .res_taken_o(ex_res_taken),
      .res_target_o(ex_res_target),
      .res_address_o(ex_res_address),
      .res_bpq_o(ex_res_bpq),
      .res_call_o(ex_res_call),
      .res_ret_o(ex_res_ret),
      .res_kind_o(ex_res_kind),
      .mul_wkup_valid_o(ex_mul_wkup_valid),
      .mul_wkup_prd_o(ex_mul_wkup_prd),
      .div_busy_o(ex_div_busy),
      .div_wb_req_o(ex_div_wb_req),
      .div_wkup_valid_o(ex_div_wkup_valid),
      .div_wkup_prd_o(ex_div_wkup_prd)
  );

  // Floating point
  jc_fp #(
      .NUM_HARTS(NUM_HARTS)
  ) u_fp (
      .clk_i(clk_i),
      .rst_ni(core_rst_n),
      .brk_valid_i(core_brk_valid),
      .brk_mispredict_i(core_brk_mispredict),
      .brk_tag_i(core_brk_tag),
      .flush_valid_i(rob_flush_valid),
      .flush_hart_i(rob_flush_hart),
      .frm_i(rob_frm),
      .p6_valid_i(iq_p6_valid),
      .p6_fu_i(iq_p6_fu),
      .p6_op_i(iq_p6_op),
      .p6_fmt_i(iq_p6_fmt),
      .p6_rm_i(iq_p6_rm),
      .p6_cvt_i(iq_p6_cvt),
      .p6_rs1_i(iq_p6_rs1),
      .p6_rs2_i(iq_p6_rs2),
      .p6_rs3_i(iq_p6_rs3),
      .p6_prd_i(iq_p6_prd),
      .p6_rd_we_i(iq_p6_rd_we),
      .p6_rob_id_i(iq_p6_rob_id),
      .p6_hart_i(iq_p6_hart),
      .p6_br_mask_i(iq_p6_br_mask),
      .p6_fp_cmp_valid_o(fp_p6_fp_cmp_valid),
      .p6_fp_wb_valid_o(fp_p6_fp_wb_valid),
      .p6_fp_wb_prd_o(fp_p6_fp_wb_prd),
      .p6_fp_wb_data_o(fp_p6_fp_wb_data),
      .p6_fp_fflags_o(fp_p6_fp_fflags),
      .p6_fp_illegal_o(fp_p6_fp_illegal),
      .p6_fp_rob_id_o(fp_p6_fp_rob_id),
      .p6_fp_hart_o(fp_p6_fp_hart),
      .p6_int_cmp_valid_o(fp_p6_int_cmp_valid),
      .p6_int_wb_valid_o(fp_p6_int_wb_valid),
      .p6_int_wb_prd_o(fp_p6_int_wb_prd),
      .p6_int_wb_data_o(fp_p6_int_wb_data),
      .p6_int_fflags_o(fp_p6_int_fflags),
      .p6_int_illegal_o(fp_p6_int_illegal),
      .p6_int_rob_id_o(fp_p6_int_rob_id),
      .p6_int_hart_o(fp_p6_int_hart),
      .pipe_fp_wkup_valid_o(fp_pipe_fp_wkup_valid),
      .pipe_int_wkup_valid_o(fp_pipe_int_wkup_valid),
      .pipe_wkup_prd_o(fp_pipe_wkup_prd),
      .int_wb_req_o(fp_int_wb_req),
      .fdiv_busy_o(fp_fdiv_busy),
      .fdiv_wb_req_o(fp_fdiv_wb_req),
      .fdiv_wkup_valid_o(fp_fdiv_wkup_valid),
      .fdiv_wkup_prd_o(fp_fdiv_wkup_prd)
  );

  // Load and store unit
  jc_lsu #(
      .NUM_HARTS(NUM_HARTS)
  ) u_lsu (
      .clk_i(clk_i),
      .rst_ni(core_rst_n),
      .brk_valid_i(core_brk_valid),
      .brk_mispredict_i(core_brk_mispredict),
      .brk_tag_i(core_brk_tag),
      .flush_valid_i(rob_flush_valid),
      .flush_hart_i(rob_flush_hart),
      .ra_active_i(ra_active),
      .ra_enter_i(ra_enter),
      .ra_exit_i(ra_exit),
      .ra_blk_err_i(ra_blk_err),
      .ds_valid_i(ren_ds_valid),
      .ds_hart_i(ren_ds_hart),
      .ds_rob_row_i(ren_ds_rob_row),
      .ds_uop_i(ren_ds_uop),
      .ds_mask_i(ren_ds_mask),
      .ds_pdst_we_i(ren_ds_pdst_we),
      .ds_pdst_i(ren_ds_pdst),
      .ds_lq_i(ren_ds_lq),
      .ds_lq_idx_i(ren_ds_lq_idx),
      .ds_sq_i(ren_ds_sq),
      .ds_sq_idx_i(ren_ds_sq_idx),
      .lq_free_cnt_o(lsu_lq_free_cnt),
      .lq_free_idx_o(lsu_lq_free_idx),
      .sq_free_cnt_o(lsu_sq_free_cnt),
      .sq_free_idx_o(lsu_sq_free_idx),
      .lq_used_o(lsu_lq_used),
      .sq_used_o(lsu_sq_used),
      .p4_valid_i(iq_p4_valid),
      .p4_src_inv_i(iq_p4_src_inv),
      .p4_hart_i(iq_p4_hart),
      .p4_rob_id_i(iq_p4_rob_id),
      .p4_br_mask_i(iq_p4_br_mask),
      .p4_lq_idx_i(iq_p4_lq_idx),
      .p4_rs1_i(iq_p4_rs1),
      .p4_imm_i(iq_p4_imm),
      .p5_valid_i(iq_p5_valid),
      .p5_src_inv_i(iq_p5_src_inv),
      .p5_kind_i(iq_p5_kind),
      .p5_hart_i(iq_p5_hart),
      .p5_rob_id_i(iq_p5_rob_id),
      .p5_br_mask_i(iq_p5_br_mask),
      .p5_lq_idx_i(iq_p5_lq_idx),
      .p5_sq_idx_i(iq_p5_sq_idx),
      .p5_rs1_i(iq_p5_rs1),
      .p5_imm_i(iq_p5_imm),
      .p5_rs2_i(iq_p5_rs2),
      .slot_req_o(lsu_slot_req),
      .ld_cancel_o(lsu_ld_cancel),
      .wb_valid_o(lsu_wb_valid),
      .wb_fp_o(lsu_wb_fp),
      .wb_prd_o(lsu_wb_prd),
      .wb_data_o(lsu_wb_data),
      .wb_inv_o(lsu_wb_inv),
      .dtlb_valid_o(lsu_dtlb_valid),
      .dtlb_hart_o(lsu_dtlb_hart),
      .dtlb_vpage_o(lsu_dtlb_vpage),
      .dtlb_addr_o(lsu_dtlb_addr),
      .dtlb_size_o(lsu_dtlb_size),
      .dtlb_store_o(lsu_dtlb_store),
      .dtlb_rob_id_o(lsu_dtlb_rob_id),
      .dtlb_br_mask_o(lsu_dtlb_br_mask),
      .dtlb_status_i(mmu_dtlb_status),
      .dtlb_cause_i(mmu_dtlb_cause),
      .dtlb_paddr_i(mmu_dtlb_paddr),
      .dans_valid_i(mmu_dans_valid),
      .dans_hart_i(mmu_dans_hart),
      .dans_rob_id_i(mmu_dans_rob_id),
      .dans_kind_i(mmu_dans_kind),
      .dans_cause_i(mmu_dans_cause),
      .dans_line_i(mmu_dans_line),
      .dc_tg_valid_o(lsu_dc_tg_valid),
      .dc_tg_hart_o(lsu_dc_tg_hart),
      .dc_tg_rob_id_o(lsu_dc_tg_rob_id),
      .dc_tg_br_mask_o(lsu_dc_tg_br_mask),
      .dc_tg_lq_idx_o(lsu_dc_tg_lq_idx),
      .dc_tg_paddr_o(lsu_dc_tg_paddr),
      .dc_tg_size_o(lsu_dc_tg_size),
      .dc_tg_unsigned_o(lsu_dc_tg_unsigned),
      .dc_tg_ra_o(lsu_dc_tg_ra),
      .dc_da_fwd_mask_o(lsu_dc_da_fwd_mask),
      .dc_da_fwd_data_o(lsu_dc_da_fwd_data),
      .dc_da_fwd_stall_o(lsu_dc_da_fwd_stall),
      .dc_lw_ok_i(dc_ld_lw_ok),
      .dc_lw_hit_i(dc_ld_lw_hit),
      .dc_res_valid_i(dc_ld_res_valid),
      .dc_res_status_i(dc_ld_res_status),
      .dc_res_data_i(dc_ld_res_data),
      .fl_valid_i(dc_fl_valid),
      .fl_ready_o(lsu_fl_ready),
      .fl_lq_idx_i(dc_fl_lq_idx),
      .fl_data_i(dc_fl_data),
      .fl_err_i(dc_fl_err),
      .fl_poison_i(dc_fl_poison),
      .fl_noinst_i(dc_fl_noinst),
      .lev_valid_i(dc_lev_valid),
      .lev_kind_i(dc_lev_kind),
      .lev_hart_i(dc_lev_hart),
      .lev_line_i(dc_lev_line),
      .dr_valid_o(lsu_dr_valid),
      .dr_ready_i(dc_dr_ready),
      .dr_hart_o(lsu_dr_hart),
      .dr_sq_idx_o(lsu_dr_sq_idx),
      .dr_paddr_o(lsu_dr_paddr),
      .dr_mask_o(lsu_dr_mask),
      .dr_data_o(lsu_dr_data),
      .dr_done_valid_i(dc_dr_done_valid),
      .dr_done_sq_idx_i(dc_dr_done_sq_idx),
      .io_rd_req_valid_o(lsu_io_rd_req_valid),
      .io_rd_req_ready_i(biu_dc_io_rd_req_ready),
      .io_rd_req_hart_o(lsu_io_rd_req_hart),
      .io_rd_req_addr_o(lsu_io_rd_req_addr),
      .io_rd_req_size_o(lsu_io_rd_req_size),
      .io_rd_rsp_valid_i(biu_dc_io_rd_rsp_valid),
      .io_rd_rsp_data_i(biu_dc_io_rd_rsp_data),
      .io_rd_rsp_err_i(biu_dc_io_rd_rsp_err),
      .io_wr_req_valid_o(lsu_io_wr_req_valid),
      .io_wr_req_ready_i(biu_dc_io_wr_req_ready),
      .io_wr_req_hart_o(lsu_io_wr_req_hart),
      .io_wr_req_addr_o(lsu_io_wr_req_addr),
      .io_wr_req_size_o(lsu_io_wr_req_size),
      .io_wr_req_data_o(lsu_io_wr_req_data),
      .io_wr_req_strb_o(lsu_io_wr_req_strb),
      .io_wr_rsp_valid_i(biu_dc_io_wr_rsp_valid),
      .io_wr_rsp_hart_i(biu_dc_io_wr_rsp_hart),
      .lk_req_valid_o(lsu_lk_req_valid),
      .lk_req_ready_i(dc_lk_req_ready),
      .lk_req_hart_o(lsu_lk_req_hart),
      .lk_req_kind_o(lsu_lk_req_kind),
      .lk_req_paddr_o(lsu_lk_req_paddr),
      .lk_req_size_o(lsu_lk_req_size),
      .lk_rsp_valid_i(dc_lk_rsp_valid),
      .lk_rsp_data_i(dc_lk_rsp_data),
      .lk_rsp_err_i(dc_lk_rsp_err),
      .lk_rsp_poison_i(dc_lk_rsp_poison),
      .lk_rsp_resv_i(dc_lk_rsp_resv),
      .lk_wr_valid_o(lsu_lk_wr_valid),
      .lk_wr_data_o(lsu_lk_wr_data),
      .lk_wr_mask_o(lsu_lk_wr_mask),
      .head_valid_i(rob_head_valid),
      .head_id_i(rob_head_id),
      .cm_valid_i(rob_cm_valid),
      .cm_hart_i(rob_cm_hart),
      .cm_ra_i(rob_cm_ra),
      .cm_lq_i(rob_cm_lq),
      .cm_lq_idx_i(rob_cm_lq_idx),
      .cm_sq_i(rob_cm_sq),
      .cm_sq_idx_i(rob_cm_sq_idx),
      .mem_cmp_valid_o(lsu_mem_cmp_valid),
      .mem_cmp_hart_o(lsu_mem_cmp_hart),
      .mem_cmp_rob_id_o(lsu_mem_cmp_rob_id),
      .mem_cmp_exc_o(lsu_mem_cmp_exc),
      .mem_cmp_cause_o(lsu_mem_cmp_cause),
      .mem_cmp_tval_o(lsu_mem_cmp_tval),
      .mem_cmp_line_o(lsu_mem_cmp_line),
      .mem_cmp_inv_o(lsu_mem_cmp_inv),
      .mem_cmp_replay_o(lsu_mem_cmp_replay),
      .sq_lk_valid_i(rob_sq_lk_valid),
      .sq_lk_idx_i(rob_sq_lk_idx),
      .sq_lk_store_o(lsu_sq_lk_store),
      .sq_lk_addr_o(lsu_sq_lk_addr),
      .sq_lk_mask_o(lsu_sq_lk_mask),
      .sq_lk_data_o(lsu_sq_lk_data),
      .lsu_hold_req_o(lsu_hold_req),
      .hold_ack_i(rob_hold_ack),
      .dr_fill_wait_i(dc_dr_fill_wait),
      .drain_done_o(lsu_drain_done)
  );

  // Data cache
  jc_dc #(
      .NUM_HARTS(NUM_HARTS)
  ) u_dc (
      .clk_i(clk_i),
      .rst_ni(core_rst_n),
      .brk_valid_i(core_brk_valid),
      .brk_mispredict_i(core_brk_mispredict),
      .brk_tag_i(core_brk_tag),
      .flush_valid_i(rob_flush_valid),
      .flush_hart_i(rob_flush_hart),
      .ra_active_i(ra_active),
      .ra_enter_i(ra_enter),
      .sleep_i(rob_sleep_next),
      .pf_cap_i(biu_smt_pf_cap),
      .ld_valid_i(lsu_dc_tg_valid),
      .ld_hart_i(lsu_dc_tg_hart),
      .ld_br_mask_i(lsu_dc_tg_br_mask),
      .ld_lq_idx_i(lsu_dc_tg_lq_idx),
      .ld_paddr_i(lsu_dc_tg_paddr),
      .ld_size_i(lsu_dc_tg_size),
      .ld_unsigned_i(lsu_dc_tg_unsigned),
      .ld_ra_i(lsu_dc_tg_ra),
      .ld_fwd_mask_i(lsu_dc_da_fwd_mask),
      .ld_fwd_data_i(lsu_dc_da_fwd_data),
      .ld_fwd_stall_i(lsu_dc_da_fwd_stall),
      .ld_lw_ok_o(dc_ld_lw_ok),
      .ld_lw_hit_o(dc_ld_lw_hit),
      .ld_res_valid_o(dc_ld_res_valid),
      .ld_res_status_o(dc_ld_res_status),
      .ld_res_data_o(dc_ld_res_data),
      .ld_res_miss_o(dc_ld_res_miss),
      .ld_res_hart_o(dc_ld_res_hart),
      .ld_res_lq_idx_o(dc_ld_res_lq_idx),
      .ld_res_mshr_o(dc_ld_res_mshr),
      .fl_valid_o(dc_fl_valid),
      .fl_ready_i(lsu_fl_ready),
      .fl_lq_idx_o(dc_fl_lq_idx),
      .fl_data_o(dc_fl_data),
      .fl_err_o(dc_fl_err),
      .fl_poison_o(dc_fl_poison),
      .fl_noinst_o(dc_fl_noinst),
      .lev_valid_o(dc_lev_valid),
      .lev_kind_o(dc_lev_kind),
      .lev_hart_o(dc_lev_hart),
      .lev_line_o(dc_lev_line),
      .dr_valid_i(lsu_dr_valid),
      .dr_ready_o(dc_dr_ready),
      .dr_hart_i(lsu_dr_hart),
      .dr_sq_idx_i(lsu_dr_sq_idx),
      .dr_paddr_i(lsu_dr_paddr),
      .dr_mask_i(lsu_dr_mask),
      .dr_data_i(lsu_dr_data),
      .dr_done_valid_o(dc_dr_done_valid),
      .dr_done_sq_idx_o(dc_dr_done_sq_idx),
      .dr_fill_wait_o(dc_dr_fill_wait),
      .lk_req_valid_i(lsu_lk_req_valid),
      .lk_req_ready_o(dc_lk_req_ready),
      .lk_req_hart_i(lsu_lk_req_hart),
      .lk_req_kind_i(lsu_lk_req_kind),
      .lk_req_paddr_i(lsu_lk_req_paddr),
      .lk_rsp_valid_o(dc_lk_rsp_valid),
      .lk_rsp_data_o(dc_lk_rsp_data),
      .lk_rsp_err_o(dc_lk_rsp_err),
      .lk_rsp_poison_o(dc_lk_rsp_poison),
      .lk_rsp_resv_o(dc_lk_rsp_resv),
      .lk_wr_valid_i(lsu_lk_wr_valid),
      .lk_wr_data_i(lsu_lk_wr_data),
      .lk_wr_mask_i(lsu_lk_wr_mask),
      .ptw_req_valid_i(mmu_ptw_req_valid),
      .ptw_req_ready_o(dc_ptw_req_ready),
      .ptw_req_id_i(mmu_ptw_req_id),
      .ptw_req_hart_i(mmu_ptw_req_hart),
      .ptw_req_paddr_i(mmu_ptw_req_paddr[PADDR_W-1:WORD_OFF_W]),
      .ptw_req_nomiss_i(mmu_ptw_req_nomiss),
      .ptw_req_ra_i(mmu_ptw_req_ra),
      .ptw_rsp_valid_o(dc_ptw_rsp_valid),
      .ptw_rsp_id_o(dc_ptw_rsp_id),
      .ptw_rsp_data_o(dc_ptw_rsp_data),
      .ptw_rsp_err_o(dc_ptw_rsp_err),
      .ptw_rsp_miss_o(dc_ptw_rsp_miss),
      .ptw_rsp_poison_o(dc_ptw_rsp_poison),
      .clean_req_i(rob_dc_clean_req),
      .clean_hart_i(rob_dc_clean_hart),
      .clean_done_o(dc_clean_done),
      .fill_valid_o(dc_fill_valid),
      .fill_mshr_o(dc_fill_mshr),
      .mshr_alloc_o(dc_mshr_alloc),
      .mshr_alloc_pf_o(dc_mshr_alloc_pf),
      .mshr_busy_o(dc_mshr_busy),
      .mshr_kept_o(dc_mshr_kept),
      .pf_busy_o(dc_pf_busy),
      .evt_pf_issued_o(dc_evt_pf_issued),
      .evt_pf_dropped_o(dc_evt_pf_dropped),
      .dc_rd_req_valid_o(dc_rd_req_valid),
      .dc_rd_req_ready_i(biu_dc_rd_req_ready),
      .dc_rd_req_mshr_o(dc_rd_req_mshr),
      .dc_rd_req_line_o(dc_rd_req_line),
      .dc_rd_req_pf_o(dc_rd_req_pf),
      .dc_fill_valid_i(biu_dc_fill_valid),
      .dc_fill_ready_o(dc_fill_ready),
      .dc_fill_mshr_i(biu_dc_fill_mshr),
      .dc_fill_beat_i(biu_dc_fill_beat),
      .dc_fill_last_i(biu_dc_fill_last),
      .dc_fill_data_i(biu_dc_fill_data),
      .dc_fill_err_i(biu_dc_fill_err),
      .dc_wb_req_valid_o(dc_wb_req_valid),
      .dc_wb_req_ready_i(biu_dc_wb_req_ready),
      .dc_wb_req_idx_o(dc_wb_req_idx),
      .dc_wb_req_line_o(dc_wb_req_line),
      .dc_wb_req_data_o(dc_wb_req_data),
      .dc_wb_done_valid_i(biu_dc_wb_done_valid),
      .dc_wb_done_ready_o(dc_wb_done_ready),
      .dc_wb_done_idx_i(biu_dc_wb_done_idx),
      .bi_inv_valid_i(biu_bi_inv_valid),
      .bi_inv_slot_i(biu_bi_inv_slot),
      .bi_inv_line_i(biu_bi_inv_line),
      .bi_inv_fly_i(biu_bi_inv_fly),
      .bi_dc_done_valid_o(dc_bi_dc_done_valid),
      .bi_dc_done_slot_o(dc_bi_dc_done_slot),
      .err_evt_valid_o(dc_err_evt_valid),
      .err_evt_code_o(dc_err_evt_code),
      .err_evt_array_o(dc_err_evt_array),
      .err_evt_hart_o(dc_err_evt_hart),
      .err_evt_addr_o(dc_err_evt_addr),
      .inj_arm_i(biu_inj_arm),
      .inj_double_i(biu_inj_double),
      .inj_target_i(biu_inj_target),
      .inj_bit0_i(biu_inj_bit0),
      .inj_bit1_i(biu_inj_bit1),
      .inj_done_o(dc_inj_done)
  );

  // Memory management
  jc_mmu #(
      .NUM_HARTS(NUM_HARTS)
  ) u_mmu (
      .clk_i(clk_i),
      .rst_ni(core_rst_n),
      .brk_valid_i(core_brk_valid),
      .brk_mispredict_i(core_brk_mispredict),
      .brk_tag_i(core_brk_tag),
      .flush_valid_i(rob_flush_valid),
      .flush_hart_i(rob_flush_hart),
      .csr_priv_i(rob_csr_priv),
      .csr_mprv_i(rob_csr_mprv),
      .csr_mpp_i(rob_csr_mpp),
      .csr_sum_i(rob_csr_sum),
      .csr_mxr_i(rob_csr_mxr),
      .csr_satp_sv39_i(rob_csr_satp_sv39),
      .csr_satp_asid_i(rob_csr_satp_asid),
      .csr_satp_ppn_i(rob_csr_satp_ppn),
      .ra_active_i(ra_active),
      .sfence_valid_i(rob_sfence_req),
      .sfence_hart_i(rob_sfence_hart),
      .sfence_addr_valid_i(core_sfence_addr_valid),
      .sfence_vpn_i(core_sfence_vpn),
      .sfence_asid_valid_i(core_sfence_asid_valid),
      .sfence_asid_i(rob_sfence_asid),
      .sfence_done_o(mmu_sfence_done),
      .pmp_wr_valid_i(rob_pmp_wr_valid),
      .pmp_wr_hart_i(rob_pmp_wr_hart),
      .pmp_wr_addr_i(rob_pmp_wr_addr),
      .pmp_wr_data_i(rob_pmp_wr_data),
      .pmp_rd_hart_i(rob_pmp_rd_hart),
      .pmp_rd_addr_i(rob_pmp_rd_addr),
      .pmp_rd_data_o(mmu_pmp_rd_data),
      .dtlb_valid_i(lsu_dtlb_valid),
      .dtlb_hart_i(lsu_dtlb_hart),
      .dtlb_vpage_i(lsu_dtlb_vpage),
      .dtlb_addr_i(lsu_dtlb_addr),
      .dtlb_size_i(lsu_dtlb_size),
      .dtlb_store_i(lsu_dtlb_store),
      .dtlb_rob_id_i(lsu_dtlb_rob_id),
      .dtlb_br_mask_i(lsu_dtlb_br_mask),
      .dtlb_status_o(mmu_dtlb_status),
      .dtlb_cause_o(mmu_dtlb_cause),
      .dtlb_paddr_o(mmu_dtlb_paddr),
      .dtlb_io_o(mmu_dtlb_io),
      .dtlb_cross_o(mmu_dtlb_cross),
      .dans_valid_o(mmu_dans_valid),
      .dans_hart_o(mmu_dans_hart),
      .dans_rob_id_o(mmu_dans_rob_id),
      .dans_kind_o(mmu_dans_kind),
      .dans_cause_o(mmu_dans_cause),
      .dans_line_o(mmu_dans_line),
      .itw_req_valid_i(fe_itw_req_valid),
      .itw_req_ready_o(mmu_itw_req_ready),
      .itw_req_hart_i(fe_itw_req_hart),
      .itw_req_vpn_i(fe_itw_req_vpn),
      .itw_cancel_i(fe_itw_cancel),
      .itw_rsp_valid_o(mmu_itw_rsp_valid),
      .itw_rsp_hart_o(mmu_itw_rsp_hart),
      .itw_rsp_fault_o(mmu_itw_rsp_fault),
      .itw_rsp_cause_o(mmu_itw_rsp_cause),
      .itw_rsp_line_o(mmu_itw_rsp_line),
      .itlb_fill_valid_o(mmu_itlb_fill_valid),
      .itlb_fill_entry_o(mmu_itlb_fill_entry),
      .fe_pmp_hart_i(fe_pmp_hart),
      .fe_pmp_block_i(fe_pmp_block),
      .fe_pmp_ok_o(mmu_fe_pmp_ok),
      .ptw_req_valid_o(mmu_ptw_req_valid),
      .ptw_req_ready_i(dc_ptw_req_ready),
      .ptw_req_id_o(mmu_ptw_req_id),
      .ptw_req_hart_o(mmu_ptw_req_hart),
      .ptw_req_paddr_o(mmu_ptw_req_paddr),
      .ptw_req_nomiss_o(mmu_ptw_req_nomiss),
      .ptw_req_ra_o(mmu_ptw_req_ra),
      .ptw_rsp_valid_i(dc_ptw_rsp_valid),
      .ptw_rsp_id_i(dc_ptw_rsp_id),
      .ptw_rsp_data_i(dc_ptw_rsp_data),
      .ptw_rsp_err_i(dc_ptw_rsp_err),
      .ptw_rsp_miss_i(dc_ptw_rsp_miss),
      .ptw_rsp_poison_i(dc_ptw_rsp_poison),
      .err_evt_valid_o(mmu_err_evt_valid),
      .err_evt_code_o(mmu_err_evt_code),
      .err_evt_array_o(mmu_err_evt_array),
      .err_evt_hart_o(mmu_err_evt_hart),
      .err_evt_addr_o(mmu_err_evt_addr),
      .inj_arm_i(biu_inj_arm),
      .inj_double_i(biu_inj_double),
      .inj_target_i(biu_inj_target),
      .inj_bit0_i(biu_inj_bit0),
      .inj_bit1_i(biu_inj_bit1),
      .inj_done_o(mmu_inj_done)
  );

  // Reorder buffer and commit
  jc_rob #(
      .NUM_HARTS(NUM_HARTS)
  ) u_rob (
      .clk_i(clk_i),
      .rst_ni(core_rst_n),
      .boot_addr_i(boot_addr_i),
      .hart_id_base_i(hart_id_base_i),
      .irq_mtip_i(irq_mtip_i),
      .irq_msip_i(irq_msip_i),
      .irq_meip_i(irq_meip_i),
      .irq_seip_i(irq_seip_i),
      .mtime_i(mtime_i),
      .cap_commit_i(biu_cap_commit),
      .rob_row_valid_o(rob_row_valid),
      .rob_row_o(rob_row),
      .rob_used_o(rob_used),
      .ds_rob_alloc_i(ren_ds_rob_alloc),
      .ds_hart_i(ren_ds_hart),
      .ds_rob_row_i(ren_ds_rob_row),
      .ds_valid_i(ren_ds_valid),
      .ds_uop_i(ren_ds_uop),
      .ds_pdst_we_i(ren_ds_pdst_we),
      .ds_pdst_i(ren_ds_pdst),
      .ds_pdst_old_i(ren_ds_pdst_old),
      .ds_done_i(ren_ds_done),
      .ds_inv_i(ren_ds_inv),
      .ds_lq_i(ren_ds_lq),
      .ds_lq_idx_i(ren_ds_lq_idx),
      .ds_sq_i(ren_ds_sq),
      .ds_sq_idx_i(ren_ds_sq_idx),
      .head_valid_o(rob_head_valid),
      .head_id_o(rob_head_id),
      .ex_cmp_valid_i({ex_p3_cmp_valid, ex_p2_cmp_valid, ex_p1_cmp_valid, ex_p0_cmp_valid}),
      .ex_cmp_hart_i({ex_p3_hart, ex_p2_hart, ex_p1_hart, ex_p0_hart}),
      .ex_cmp_rob_id_i({ex_p3_rob_id, ex_p2_rob_id, ex_p1_rob_id, ex_p0_rob_id}),
      .mem_cmp_valid_i(lsu_mem_cmp_valid),
      .mem_cmp_hart_i(lsu_mem_cmp_hart),
      .mem_cmp_rob_id_i(lsu_mem_cmp_rob_id),
      .mem_cmp_exc_i(lsu_mem_cmp_exc),
      .mem_cmp_cause_i(lsu_mem_cmp_cause),
      .mem_cmp_tval_i(lsu_mem_cmp_tval),
      .mem_cmp_line_i(lsu_mem_cmp_line),
      .mem_cmp_inv_i(lsu_mem_cmp_inv),
      .mem_cmp_replay_i(lsu_mem_cmp_replay),
      .fp_cmp_valid_i({fp_p6_int_cmp_valid, fp_p6_fp_cmp_valid}),
      .fp_cmp_hart_i({fp_p6_int_hart, fp_p6_fp_hart}),
      .fp_cmp_rob_id_i({fp_p6_int_rob_id, fp_p6_fp_rob_id}),
      .fp_cmp_exc_i({fp_p6_int_illegal, fp_p6_fp_illegal}),
      .fp_cmp_fflags_i({fp_p6_int_fflags, fp_p6_fp_fflags}),
      .iq_inv_valid_i(iq_inv_valid),
      .iq_inv_hart_i(iq_inv_hart),
      .iq_inv_rob_id_i(iq_inv_rob_id),
      .fq_inv_valid_i(iq_fq_inv_valid),
      .fq_inv_hart_i(iq_fq_inv_hart),
      .fq_inv_rob_id_i(iq_fq_inv_rob_id),
      .hx_valid_i(iq_hx_valid),
      .hx_hart_i(iq_hx_hart),
      .hx_rob_id_i(iq_hx_rob_id),
      .hx_rd_we_i(iq_hx_rd_we),
      .hx_prd_i(iq_hx_prd),
      .hx_rs1_i(iq_hx_rs1),
      .hx_rs2_i(iq_hx_rs2),
      .hx_wb_valid_o(rob_hx_wb_valid),
      .hx_wb_prd_o(rob_hx_wb_prd),
      .hx_wb_data_o(rob_hx_wb_data),
      .hx_wb_inv_o(rob_hx_wb_inv),
      .brk_valid_i(ex_res_valid),
      .brk_mispredict_i(ex_res_mispredict),
      .res_hart_i(ex_res_hart),
      .res_rob_id_i(ex_res_rob_id),
      .res_taken_i(ex_res_taken),
      .res_address_i(ex_res_address),
      .flush_valid_o(rob_flush_valid),
      .flush_hart_o(rob_flush_hart),
      .flush_pc_o(rob_flush_pc),
      .flush_ra_exit_o(rob_flush_ra_exit),
      .cm_valid_o(rob_cm_valid),
      .cm_hart_o(rob_cm_hart),
      .cm_ra_o(rob_cm_ra),
      .cm_pdst_we_o(rob_cm_pdst_we),
      .cm_fp_o(rob_cm_fp),
      .cm_rd_o(rob_cm_rd),
      .cm_pdst_o(rob_cm_pdst),
      .cm_pdst_old_o(rob_cm_pdst_old),
      .cm_lq_o(rob_cm_lq),
      .cm_lq_idx_o(rob_cm_lq_idx),
      .cm_sq_o(rob_cm_sq),
      .cm_sq_idx_o(rob_cm_sq_idx),
      .cm_br_valid_o(rob_cm_br_valid),
      .cm_br_hart_o(rob_cm_br_hart),
      .cm_br_bpq_o(rob_cm_br_bpq),
      .cm_br_taken_o(rob_cm_br_taken),
      .cm_br_target_o(rob_cm_br_target),
      .cm_br_kind_o(rob_cm_br_kind),
      .cm_br_train_o(rob_cm_br_train),
      .rf_rd_valid_o(rob_rf_rd_valid),
      .rf_rd_fp_o(rob_rf_rd_fp),
      .rf_rd_preg_o(rob_rf_rd_preg),
      .rf_rd_data_i(iq_rf_rd_data),
      .sq_lk_valid_o(rob_sq_lk_valid),
      .sq_lk_idx_o(rob_sq_lk_idx),
      .sq_lk_store_i(lsu_sq_lk_store),
      .sq_lk_addr_i(lsu_sq_lk_addr),
      .sq_lk_mask_i(lsu_sq_lk_mask),
      .sq_lk_data_i(lsu_sq_lk_data),
      .lsu_hold_req_i(lsu_hold_req),
      .hold_ack_o(rob_hold_ack),
      .drain_req_o(rob_drain_req),
      .drain_done_i(lsu_drain_done),
      .dc_clean_req_o(rob_dc_clean_req),
      .dc_clean_hart_o(rob_dc_clean_hart),
      .dc_clean_done_i(dc_clean_done),
      .ic_inval_req_o(rob_ic_inval_req),
      .ic_inval_done_i(fe_fencei_done),
      .sfence_req_o(rob_sfence_req),
      .sfence_hart_o(rob_sfence_hart),
      .sfence_vaddr_o(rob_sfence_vaddr),
      .sfence_asid_o(rob_sfence_asid),
      .sfence_all_addr_o(rob_sfence_all_addr),
      .sfence_all_asid_o(rob_sfence_all_asid),
      .sfence_done_i(mmu_sfence_done),
      .sleep_o(rob_sleep),
      .sleep_next_o(rob_sleep_next),
      .wfi_stop_o(rob_wfi_stop),
      .frm_o(rob_frm),
      .csr_priv_o(rob_csr_priv),
      .csr_mprv_o(rob_csr_mprv),
      .csr_mpp_o(rob_csr_mpp),
      .csr_sum_o(rob_csr_sum),
      .csr_mxr_o(rob_csr_mxr),
      .csr_satp_sv39_o(rob_csr_satp_sv39),
      .csr_satp_asid_o(rob_csr_satp_asid),
      .csr_satp_ppn_o(rob_csr_satp_ppn),
      .pmp_wr_valid_o(rob_pmp_wr_valid),
      .pmp_wr_hart_o(rob_pmp_wr_hart),
      .pmp_wr_addr_o(rob_pmp_wr_addr),
      .pmp_wr_data_o(rob_pmp_wr_data),
      .pmp_rd_hart_o(rob_pmp_rd_hart),
      .pmp_rd_addr_o(rob_pmp_rd_addr),
      .pmp_rd_data_i(mmu_pmp_rd_data),
      .err_evt_valid_o(rob_err_evt_valid),
      .err_evt_code_o(rob_err_evt_code),
      .err_evt_array_o(rob_err_evt_array),
      .err_evt_hart_o(rob_err_evt_hart),
      .err_evt_addr_o(rob_err_evt_addr),
      .fetch_fault_line_i(fe_fault_line),
      .ra_mode_i(ra_active),
      .ra_exit_req_i(ra_exit_req),
      .ra_exit_pc_i(ra_exit_pc),
      .ra_head_valid_o(rob_ra_head_valid),
      .ra_head_id_o(rob_ra_head_id),
      .ra_head_pc_o(rob_ra_head_pc),
      .ra_head_lq_o(rob_ra_head_lq),
      .ra_head_dst_we_o(rob_ra_head_dst_we),
      .ra_head_dst_fp_o(rob_ra_head_dst_fp),
      .ra_head_dst_preg_o(rob_ra_head_dst_preg),
      .irq_pending_o(rob_irq_pending),
      .trc_valid_o(trc_valid_o),
      .trc_hart_o(trc_hart_o),
      .trc_pc_o(trc_pc_o),
      .trc_insn_o(trc_insn_o),
      .trc_trap_o(trc_trap_o),
      .trc_intr_o(trc_intr_o),
      .trc_cause_o(trc_cause_o),
      .trc_tval_o(trc_tval_o),
      .trc_rd_we_o(trc_rd_we_o),
      .trc_rd_fp_o(trc_rd_fp_o),
      .trc_rd_o(trc_rd_o),
      .trc_rd_data_o(trc_rd_data_o),
      .trc_st_valid_o(trc_st_valid_o),
      .trc_st_addr_o(trc_st_addr_o),
      .trc_st_mask_o(trc_st_mask_o),
      .trc_st_data_o(trc_st_data_o),
      .trc_fflags_o(trc_fflags_o)
  );

  // Runahead controller
  jc_ra #(
      .NUM_HARTS(NUM_HARTS)
  ) u_ra (
      .clk_i(clk_i),
      .rst_ni(core_rst_n),
      .ra_en_i(biu_ra_en),
      .ra_short_en_i(biu_ra_short_en),
      .ra_overlap_en_i(biu_ra_overlap_en),
      .ra_useless_en_i(biu_ra_useless_en),
      .ra_threshold_i(biu_ra_threshold),
      .ra_short_limit_i(biu_ra_short_limit),
      .smt_ra_yield_i(biu_smt_ra_yield),
      .smt_pf_cap_i(biu_smt_pf_cap),
      .flush_valid_i(rob_flush_valid),
      .flush_hart_i(rob_flush_hart),
      .flush_ra_exit_i(rob_flush_ra_exit),
      .ra_head_valid_i(rob_ra_head_valid),
      .ra_head_lq_i(rob_ra_head_lq),
      .ra_head_pc_i(rob_ra_head_pc),
      .ra_head_dst_we_i(rob_ra_head_dst_we),
      .ra_head_dst_fp_i(rob_ra_head_dst_fp),
      .ra_head_dst_preg_i(rob_ra_head_dst_preg),
      .irq_pending_i(rob_irq_pending),
      .ds_valid_i(ren_ds_valid),
      .ds_lq_i(ren_ds_lq),
      .ds_lq_idx_i(ren_ds_lq_idx),
      .ld_res_valid_i(dc_ld_res_valid),
      .ld_res_miss_i(dc_ld_res_miss),
      .ld_res_hart_i(dc_ld_res_hart),
      .ld_res_lq_idx_i(dc_ld_res_lq_idx),
      .ld_res_mshr_i(dc_ld_res_mshr),
      .mshr_alloc_i(dc_mshr_alloc),
      .mshr_alloc_pf_i(dc_mshr_alloc_pf),
      .fill_valid_i(dc_fill_valid),
      .fill_mshr_i(dc_fill_mshr),
      .dc_fill_valid_i(biu_dc_fill_valid),
      .dc_fill_last_i(biu_dc_fill_last),
      .dc_fill_err_i(biu_dc_fill_err),
      .mshr_busy_i(dc_mshr_busy),
      .mshr_kept_i(dc_mshr_kept),
      .pf_busy_i(dc_pf_busy),
      .pf_issued_i(dc_evt_pf_issued),
      .pf_dropped_i(dc_evt_pf_dropped),
      .ra_enter_o(ra_enter),
      .ra_active_o(ra_active),
      .ra_exit_o(ra_exit),
      .ra_dst_valid_o(ra_dst_valid),
      .ra_dst_fp_o(ra_dst_fp),
      .ra_dst_preg_o(ra_dst_preg),
      .ra_exit_req_o(ra_exit_req),
      .ra_exit_pc_o(ra_exit_pc),
      .ra_blk_err_o(ra_blk_err),
      .fetch_stop_o(ra_fetch_stop),
      .hart_yield_o(ra_hart_yield),
      .evt_ra_entered_o(ra_evt_ra_entered),
      .evt_ra_flt_short_o(ra_evt_ra_flt_short),
      .evt_ra_flt_overlap_o(ra_evt_ra_flt_overlap),
      .evt_ra_flt_useless_o(ra_evt_ra_flt_useless),
      .evt_pf_issued_o(ra_evt_pf_issued),
      .evt_pf_dropped_o(ra_evt_pf_dropped)
  );

  // Bus interface and registers
  jc_biu #(
      .NUM_HARTS(NUM_HARTS)
  ) u_biu (
      .clk_i(clk_i),
      .rst_ni(core_rst_n),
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
      .dc_rd_req_valid_i(dc_rd_req_valid),
      .dc_rd_req_ready_o(biu_dc_rd_req_ready),
      .dc_rd_req_mshr_i(dc_rd_req_mshr),
      .dc_rd_req_line_i(dc_rd_req_line),
      .dc_rd_req_pf_i(dc_rd_req_pf),
      .dc_fill_valid_o(biu_dc_fill_valid),
      .dc_fill_ready_i(dc_fill_ready),
      .dc_fill_mshr_o(biu_dc_fill_mshr),
      .dc_fill_beat_o(biu_dc_fill_beat),
      .dc_fill_last_o(biu_dc_fill_last),
      .dc_fill_data_o(biu_dc_fill_data),
      .dc_fill_err_o(biu_dc_fill_err),
      .dc_wb_req_valid_i(dc_wb_req_valid),
      .dc_wb_req_ready_o(biu_dc_wb_req_ready),
      .dc_wb_req_idx_i(dc_wb_req_idx),
      .dc_wb_req_line_i(dc_wb_req_line),
      .dc_wb_req_data_i(dc_wb_req_data),
      .dc_wb_done_valid_o(biu_dc_wb_done_valid),
      .dc_wb_done_ready_i(dc_wb_done_ready),
      .dc_wb_done_idx_o(biu_dc_wb_done_idx),
      .dc_wb_done_err_o(biu_dc_wb_done_err),
      .dc_io_rd_req_valid_i(lsu_io_rd_req_valid),
      .dc_io_rd_req_ready_o(biu_dc_io_rd_req_ready),
      .dc_io_rd_req_hart_i(lsu_io_rd_req_hart),
      .dc_io_rd_req_addr_i(lsu_io_rd_req_addr),
      .dc_io_rd_req_size_i(lsu_io_rd_req_size),
      .dc_io_rd_rsp_valid_o(biu_dc_io_rd_rsp_valid),
      .dc_io_rd_rsp_ready_i(1'b1),
      .dc_io_rd_rsp_hart_o(biu_dc_io_rd_rsp_hart),
      .dc_io_rd_rsp_data_o(biu_dc_io_rd_rsp_data),
      .dc_io_rd_rsp_err_o(biu_dc_io_rd_rsp_err),
      .dc_io_wr_req_valid_i(lsu_io_wr_req_valid),
      .dc_io_wr_req_ready_o(biu_dc_io_wr_req_ready),
      .dc_io_wr_req_hart_i(lsu_io_wr_req_hart),
      .dc_io_wr_req_addr_i(lsu_io_wr_req_addr),
      .dc_io_wr_req_size_i(lsu_io_wr_req_size),
      .dc_io_wr_req_data_i(lsu_io_wr_req_data),
      .dc_io_wr_req_strb_i(lsu_io_wr_req_strb),
      .dc_io_wr_rsp_valid_o(biu_dc_io_wr_rsp_valid),
      .dc_io_wr_rsp_ready_i(1'b1),
      .dc_io_wr_rsp_hart_o(biu_dc_io_wr_rsp_hart),
      .dc_io_wr_rsp_err_o(biu_dc_io_wr_rsp_err),
      .fe_rd_req_valid_i(fe_rd_req_valid),
      .fe_rd_req_ready_o(biu_fe_rd_req_ready),
      .fe_rd_req_hart_i(fe_rd_req_hart),
      .fe_rd_req_line_i(fe_rd_req_line),
      .fe_fill_valid_o(biu_fe_fill_valid),
      .fe_fill_ready_i(fe_fill_ready),
      .fe_fill_hart_o(biu_fe_fill_hart),
      .fe_fill_beat_o(biu_fe_fill_beat),
      .fe_fill_last_o(biu_fe_fill_last),
      .fe_fill_data_o(biu_fe_fill_data),
      .fe_fill_err_o(biu_fe_fill_err),
      .bi_inv_valid_o(biu_bi_inv_valid),
      .bi_inv_slot_o(biu_bi_inv_slot),
      .bi_inv_line_o(biu_bi_inv_line),
      .bi_inv_fly_o(biu_bi_inv_fly),
      .bi_dc_done_valid_i(dc_bi_dc_done_valid),
      .bi_dc_done_slot_i(dc_bi_dc_done_slot),
      .bi_fe_done_valid_i(fe_bi_fe_done_valid),
      .bi_fe_done_slot_i(fe_bi_fe_done_slot),
      .err_evt_valid_i({rob_err_evt_valid, mmu_err_evt_valid, fe_err_evt_valid, dc_err_evt_valid}),
      .err_evt_code_i({rob_err_evt_code, mmu_err_evt_code, fe_err_evt_code, dc_err_evt_code}),
      .err_evt_array_i({rob_err_evt_array, mmu_err_evt_array, fe_err_evt_array, dc_err_evt_array}),
      .err_evt_hart_i({rob_err_evt_hart, mmu_err_evt_hart, fe_err_evt_hart, dc_err_evt_hart}),
      .err_evt_addr_i({rob_err_evt_addr, mmu_err_evt_addr, fe_err_evt_addr, dc_err_evt_addr}),
      .inj_done_i(fe_inj_done || dc_inj_done || mmu_inj_done),
      .inj_arm_o(biu_inj_arm),
      .inj_double_o(biu_inj_double),
      .inj_target_o(biu_inj_target),
      .inj_bit0_o(biu_inj_bit0),
      .inj_bit1_o(biu_inj_bit1),
      .smt_ra_yield_o(biu_smt_ra_yield),
      .smt_pf_cap_o(biu_smt_pf_cap),
      .ra_en_o(biu_ra_en),
      .ra_short_en_o(biu_ra_short_en),
      .ra_overlap_en_o(biu_ra_overlap_en),
      .ra_useless_en_o(biu_ra_useless_en),
      .ra_threshold_o(biu_ra_threshold),
      .ra_short_limit_o(biu_ra_short_limit),
      .cap_rob_o(biu_cap_rob),
      .cap_lq_o(biu_cap_lq),
      .cap_sq_o(biu_cap_sq),
      .cap_snap_o(biu_cap_snap),
      .cap_iq_a_o(biu_cap_iq_a),
      .cap_iq_b_o(biu_cap_iq_b),
      .cap_iq_mem_o(biu_cap_iq_mem),
      .cap_iq_fp_o(biu_cap_iq_fp),
      .cap_commit_o(biu_cap_commit),
      .mshr_busy_i(dc_mshr_busy),
      .ra_active_i(ra_active),
      .evt_instret_i(core_instret),
      .evt_ra_entered_i(ra_evt_ra_entered),
      .evt_ra_flt_short_i(ra_evt_ra_flt_short),
      .evt_ra_flt_overlap_i(ra_evt_ra_flt_overlap),
      .evt_ra_flt_useless_i(ra_evt_ra_flt_useless),
      .evt_pf_issued_i(ra_evt_pf_issued),
      .evt_pf_dropped_i(ra_evt_pf_dropped)
  );

endmodule
