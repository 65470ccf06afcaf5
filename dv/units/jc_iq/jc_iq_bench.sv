// jc_iq bench for one hart count

module jc_iq_bench #(
    parameter int NUM_HARTS = 2,
    parameter int CYCLES = 20000,
    parameter int SEED_SALT = 0
) (
    input logic clk_i,
    output logic done_o,
    output int passed_o,
    output int failed_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam int H = NUM_HARTS;
  localparam int L = 4;
  localparam int O = 3;
  localparam int CW = 6;
  localparam int IWP = 7;
  localparam int FWP = 3;
  localparam int TN = 4;

  // DUT ports
  logic rst_ni;
  logic brk_valid_i;
  logic brk_mispredict_i;
  logic [BR_TAG_W-1:0] brk_tag_i;
  logic flush_valid_i;
  logic [HART_W-1:0] flush_hart_i;
  logic [HART_W-1:0] ds_hart_i;
  logic [ROB_ROW_W-1:0] ds_rob_row_i;
  logic [L-1:0] ds_valid_i;
  logic [L*DU_W-1:0] ds_uop_i;
  logic [L*BR_MASK_W-1:0] ds_mask_i;
  logic [L*BR_TAG_W-1:0] ds_br_tag_i;
  logic [L-1:0] ds_pdst_we_i;
  logic [L*PREG_W-1:0] ds_pdst_i;
  logic [L*O*PREG_W-1:0] ds_psrc_i;
  logic [L*O-1:0] ds_src_ready_i;
  logic [L*O-1:0] ds_src_inv_i;
  logic [L-1:0] ds_iqa_i;
  logic [L-1:0] ds_iqb_i;
  logic [L-1:0] ds_iqm_i;
  logic [L-1:0] ds_iqf_i;
  logic [L*LQ_IDX_W-1:0] ds_lq_idx_i;
  logic [L*SQ_IDX_W-1:0] ds_sq_idx_i;
  logic [CW-1:0] iqa_free_o;
  logic [CW-1:0] iqb_free_o;
  logic [CW-1:0] iqm_free_o;
  logic [CW-1:0] iqf_free_o;
  logic [H*CW-1:0] iqa_used_o;
  logic [H*CW-1:0] iqb_used_o;
  logic [H*CW-1:0] iqm_used_o;
  logic [H*CW-1:0] iqf_used_o;
  logic [H-1:0] head_valid_i;
  logic [H*ROB_ID_W-1:0] head_id_i;
  logic p0_valid_o;
  logic [FU_W-1:0] p0_fu_o;
  logic [OP_W-1:0] p0_op_o;
  logic p0_word_o;
  logic [XLEN-1:0] p0_rs1_o;
  logic [XLEN-1:0] p0_rs2_o;
  logic [DU_IMM_W-1:0] p0_imm_o;
  logic p0_use_imm_o;
  logic [PC_W-1:0] p0_pc_o;
  logic [PREG_W-1:0] p0_prd_o;
  logic p0_rd_we_o;
  logic [ROB_ID_W-1:0] p0_rob_id_o;
  logic [HART_W-1:0] p0_hart_o;
  logic [BR_MASK_W-1:0] p0_br_mask_o;
  logic p1_valid_o;
  logic [OP_W-1:0] p1_op_o;
  logic [XLEN-1:0] p1_rs1_o;
  logic [XLEN-1:0] p1_rs2_o;
  logic [DU_IMM_W-1:0] p1_imm_o;
  logic [PC_W-1:0] p1_pc_o;
  logic p1_rvc_o;
  logic p1_pred_taken_o;
  logic [PC_W-1:0] p1_pred_target_o;
  logic [BPQ_IDX_W-1:0] p1_bpq_o;
  logic p1_call_o;
  logic p1_ret_o;
  logic [PREG_W-1:0] p1_prd_o;
  logic p1_rd_we_o;
  logic [ROB_ID_W-1:0] p1_rob_id_o;
  logic [HART_W-1:0] p1_hart_o;
  logic [BR_MASK_W-1:0] p1_br_mask_o;
  logic [BR_TAG_W-1:0] p1_br_tag_o;
  logic p2_valid_o;
  logic [FU_W-1:0] p2_fu_o;
  logic [OP_W-1:0] p2_op_o;
  logic p2_word_o;
  logic [XLEN-1:0] p2_rs1_o;
  logic [XLEN-1:0] p2_rs2_o;
  logic [DU_IMM_W-1:0] p2_imm_o;
  logic p2_use_imm_o;
  logic [PC_W-1:0] p2_pc_o;
  logic [PREG_W-1:0] p2_prd_o;
  logic p2_rd_we_o;
  logic [ROB_ID_W-1:0] p2_rob_id_o;
  logic [HART_W-1:0] p2_hart_o;
  logic [BR_MASK_W-1:0] p2_br_mask_o;
  logic p3_valid_o;
  logic [OP_W-1:0] p3_op_o;
  logic p3_word_o;
  logic [XLEN-1:0] p3_rs1_o;
  logic [XLEN-1:0] p3_rs2_o;
  logic [DU_IMM_W-1:0] p3_imm_o;
  logic p3_use_imm_o;
  logic [PC_W-1:0] p3_pc_o;
  logic [PREG_W-1:0] p3_prd_o;
  logic p3_rd_we_o;
  logic [ROB_ID_W-1:0] p3_rob_id_o;
  logic [HART_W-1:0] p3_hart_o;
  logic [BR_MASK_W-1:0] p3_br_mask_o;
  logic p0_wb_valid_i;
  logic [PREG_W-1:0] p0_wb_prd_i;
  logic [XLEN-1:0] p0_wb_data_i;
  logic p1_wb_valid_i;
  logic [PREG_W-1:0] p1_wb_prd_i;
  logic [XLEN-1:0] p1_wb_data_i;
  logic p2_wb_valid_i;
  logic [PREG_W-1:0] p2_wb_prd_i;
  logic [XLEN-1:0] p2_wb_data_i;
  logic p3_wb_valid_i;
  logic [PREG_W-1:0] p3_wb_prd_i;
  logic [XLEN-1:0] p3_wb_data_i;
  logic mul_wkup_valid_i;
  logic [PREG_W-1:0] mul_wkup_prd_i;
  logic div_busy_i;
  logic div_wb_req_i;
  logic div_wkup_valid_i;
  logic [PREG_W-1:0] div_wkup_prd_i;
  logic hx_valid_o;
  logic [HART_W-1:0] hx_hart_o;
  logic [ROB_ID_W-1:0] hx_rob_id_o;
  logic hx_rd_we_o;
  logic [PREG_W-1:0] hx_prd_o;
  logic [XLEN-1:0] hx_rs1_o;
  logic [XLEN-1:0] hx_rs2_o;
  logic hx_wb_valid_i;
  logic [PREG_W-1:0] hx_wb_prd_i;
  logic [XLEN-1:0] hx_wb_data_i;
  logic hx_wb_inv_i;
  logic [1:0] iq_inv_valid_o;
  logic [2*HART_W-1:0] iq_inv_hart_o;
  logic [2*ROB_ID_W-1:0] iq_inv_rob_id_o;
  logic fq_inv_valid_o;
  logic [HART_W-1:0] fq_inv_hart_o;
  logic [ROB_ID_W-1:0] fq_inv_rob_id_o;
  logic brc_valid_o;
  logic [BR_TAG_W-1:0] brc_tag_o;
  logic p4_valid_o;
  logic [HART_W-1:0] p4_hart_o;
  logic [ROB_ID_W-1:0] p4_rob_id_o;
  logic [BR_MASK_W-1:0] p4_br_mask_o;
  logic [LQ_IDX_W-1:0] p4_lq_idx_o;
  logic [XLEN-1:0] p4_rs1_o;
  logic [DU_IMM_W-1:0] p4_imm_o;
  logic p4_src_inv_o;
  logic p5_valid_o;
  logic [1:0] p5_kind_o;
  logic [HART_W-1:0] p5_hart_o;
  logic [ROB_ID_W-1:0] p5_rob_id_o;
  logic [BR_MASK_W-1:0] p5_br_mask_o;
  logic [LQ_IDX_W-1:0] p5_lq_idx_o;
  logic [SQ_IDX_W-1:0] p5_sq_idx_o;
  logic [XLEN-1:0] p5_rs1_o;
  logic [DU_IMM_W-1:0] p5_imm_o;
  logic [XLEN-1:0] p5_rs2_o;
  logic p5_src_inv_o;
  logic [1:0] lsu_slot_req_i;
  logic [1:0] ld_cancel_i;
  logic ld4_wb_valid_i;
  logic ld4_wb_fp_i;
  logic [PREG_W-1:0] ld4_wb_prd_i;
  logic [XLEN-1:0] ld4_wb_data_i;
  logic ld4_wb_inv_i;
  logic ld5_wb_valid_i;
  logic ld5_wb_fp_i;
  logic [PREG_W-1:0] ld5_wb_prd_i;
  logic [XLEN-1:0] ld5_wb_data_i;
  logic ld5_wb_inv_i;
  logic p6_valid_o;
  logic [FU_W-1:0] p6_fu_o;
  logic [OP_W-1:0] p6_op_o;
  logic p6_fmt_o;
  logic [DU_RM_W-1:0] p6_rm_o;
  logic [DU_CVT_W-1:0] p6_cvt_o;
  logic [XLEN-1:0] p6_rs1_o;
  logic [XLEN-1:0] p6_rs2_o;
  logic [XLEN-1:0] p6_rs3_o;
  logic [PREG_W-1:0] p6_prd_o;
  logic p6_rd_we_o;
  logic [ROB_ID_W-1:0] p6_rob_id_o;
  logic [HART_W-1:0] p6_hart_o;
  logic [BR_MASK_W-1:0] p6_br_mask_o;
  logic p6_fp_wb_valid_i;
  logic [PREG_W-1:0] p6_fp_wb_prd_i;
  logic [XLEN-1:0] p6_fp_wb_data_i;
  logic p6_int_wb_valid_i;
  logic [PREG_W-1:0] p6_int_wb_prd_i;
  logic [XLEN-1:0] p6_int_wb_data_i;
  logic pipe_fp_wkup_valid_i;
  logic pipe_int_wkup_valid_i;
  logic [PREG_W-1:0] pipe_wkup_prd_i;
  logic fdiv_busy_i;
  logic fdiv_wb_req_i;
  logic fdiv_wkup_valid_i;
  logic [PREG_W-1:0] fdiv_wkup_prd_i;
  logic [IWP-1:0] wb_int_valid_o;
  logic [IWP*PREG_W-1:0] wb_int_preg_o;
  logic [IWP-1:0] wb_int_inv_o;
  logic [FWP-1:0] wb_fp_valid_o;
  logic [FWP*PREG_W-1:0] wb_fp_preg_o;
  logic [FWP-1:0] wb_fp_inv_o;
  logic [TN-1:0] rf_rd_valid_i;
  logic [TN-1:0] rf_rd_fp_i;
  logic [TN*PREG_W-1:0] rf_rd_preg_i;
  logic [TN*XLEN-1:0] rf_rd_data_o;

  jc_iq #(
      .NUM_HARTS(NUM_HARTS)
  ) dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .brk_valid_i           (brk_valid_i),
      .brk_mispredict_i      (brk_mispredict_i),
      .brk_tag_i             (brk_tag_i),
      .flush_valid_i         (flush_valid_i),
      .flush_hart_i          (flush_hart_i),
      .ds_hart_i             (ds_hart_i),
      .ds_rob_row_i          (ds_rob_row_i),
      .ds_valid_i            (ds_valid_i),
      .ds_uop_i              (ds_uop_i),
      .ds_mask_i             (ds_mask_i),
      .ds_br_tag_i           (ds_br_tag_i),
      .ds_pdst_we_i          (ds_pdst_we_i),
      .ds_pdst_i             (ds_pdst_i),
      .ds_psrc_i             (ds_psrc_i),
      .ds_src_ready_i        (ds_src_ready_i),
      .ds_src_inv_i          (ds_src_inv_i),
      .ds_iqa_i              (ds_iqa_i),
      .ds_iqb_i              (ds_iqb_i),
      .ds_iqm_i              (ds_iqm_i),
      .ds_iqf_i              (ds_iqf_i),
      .ds_lq_idx_i           (ds_lq_idx_i),
      .ds_sq_idx_i           (ds_sq_idx_i),
      .iqa_free_o            (iqa_free_o),
      .iqb_free_o            (iqb_free_o),
      .iqm_free_o            (iqm_free_o),
      .iqf_free_o            (iqf_free_o),
      .iqa_used_o            (iqa_used_o),
      .iqb_used_o            (iqb_used_o),
      .iqm_used_o            (iqm_used_o),
      .iqf_used_o            (iqf_used_o),
      .head_valid_i          (head_valid_i),
      .head_id_i             (head_id_i),
      .p0_valid_o            (p0_valid_o),
      .p0_fu_o               (p0_fu_o),
      .p0_op_o               (p0_op_o),
      .p0_word_o             (p0_word_o),
      .p0_rs1_o              (p0_rs1_o),
      .p0_rs2_o              (p0_rs2_o),
      .p0_imm_o              (p0_imm_o),
      .p0_use_imm_o          (p0_use_imm_o),
      .p0_pc_o               (p0_pc_o),
      .p0_prd_o              (p0_prd_o),
      .p0_rd_we_o            (p0_rd_we_o),
      .p0_rob_id_o           (p0_rob_id_o),
      .p0_hart_o             (p0_hart_o),
      .p0_br_mask_o          (p0_br_mask_o),
      .p1_valid_o            (p1_valid_o),
      .p1_op_o               (p1_op_o),
      .p1_rs1_o              (p1_rs1_o),
      .p1_rs2_o              (p1_rs2_o),
      .p1_imm_o              (p1_imm_o),
      .p1_pc_o               (p1_pc_o),
      .p1_rvc_o              (p1_rvc_o),
      .p1_pred_taken_o       (p1_pred_taken_o),
      .p1_pred_target_o      (p1_pred_target_o),
      .p1_bpq_o              (p1_bpq_o),
      .p1_call_o             (p1_call_o),
      .p1_ret_o              (p1_ret_o),
      .p1_prd_o              (p1_prd_o),
      .p1_rd_we_o            (p1_rd_we_o),
      .p1_rob_id_o           (p1_rob_id_o),
      .p1_hart_o             (p1_hart_o),
      .p1_br_mask_o          (p1_br_mask_o),
      .p1_br_tag_o           (p1_br_tag_o),
      .p2_valid_o            (p2_valid_o),
      .p2_fu_o               (p2_fu_o),
      .p2_op_o               (p2_op_o),
      .p2_word_o             (p2_word_o),
      .p2_rs1_o              (p2_rs1_o),
      .p2_rs2_o              (p2_rs2_o),
      .p2_imm_o              (p2_imm_o),
      .p2_use_imm_o          (p2_use_imm_o),
      .p2_pc_o               (p2_pc_o),
      .p2_prd_o              (p2_prd_o),
      .p2_rd_we_o            (p2_rd_we_o),
      .p2_rob_id_o           (p2_rob_id_o),
      .p2_hart_o             (p2_hart_o),
      .p2_br_mask_o          (p2_br_mask_o),
      .p3_valid_o            (p3_valid_o),
      .p3_op_o               (p3_op_o),
      .p3_word_o             (p3_word_o),
      .p3_rs1_o              (p3_rs1_o),
      .p3_rs2_o              (p3_rs2_o),
      .p3_imm_o              (p3_imm_o),
      .p3_use_imm_o          (p3_use_imm_o),
      .p3_pc_o               (p3_pc_o),
      .p3_prd_o              (p3_prd_o),
      .p3_rd_we_o            (p3_rd_we_o),
      .p3_rob_id_o           (p3_rob_id_o),
      .p3_hart_o             (p3_hart_o),
      .p3_br_mask_o          (p3_br_mask_o),
      .p0_wb_valid_i         (p0_wb_valid_i),
      .p0_wb_prd_i           (p0_wb_prd_i),
      .p0_wb_data_i          (p0_wb_data_i),
      .p1_wb_valid_i         (p1_wb_valid_i),
      .p1_wb_prd_i           (p1_wb_prd_i),
      .p1_wb_data_i          (p1_wb_data_i),
      .p2_wb_valid_i         (p2_wb_valid_i),
      .p2_wb_prd_i           (p2_wb_prd_i),
      .p2_wb_data_i          (p2_wb_data_i),
      .p3_wb_valid_i         (p3_wb_valid_i),
      .p3_wb_prd_i           (p3_wb_prd_i),
      .p3_wb_data_i          (p3_wb_data_i),
      .mul_wkup_valid_i      (mul_wkup_valid_i),
      .mul_wkup_prd_i        (mul_wkup_prd_i),
      .div_busy_i            (div_busy_i),
      .div_wb_req_i          (div_wb_req_i),
      .div_wkup_valid_i      (div_wkup_valid_i),
      .div_wkup_prd_i        (div_wkup_prd_i),
      .hx_valid_o            (hx_valid_o),
      .hx_hart_o             (hx_hart_o),
      .hx_rob_id_o           (hx_rob_id_o),
      .hx_rd_we_o            (hx_rd_we_o),
      .hx_prd_o              (hx_prd_o),
      .hx_rs1_o              (hx_rs1_o),
      .hx_rs2_o              (hx_rs2_o),
      .hx_wb_valid_i         (hx_wb_valid_i),
      .hx_wb_prd_i           (hx_wb_prd_i),
      .hx_wb_data_i          (hx_wb_data_i),
      .hx_wb_inv_i           (hx_wb_inv_i),
      .iq_inv_valid_o        (iq_inv_valid_o),
      .iq_inv_hart_o         (iq_inv_hart_o),
      .iq_inv_rob_id_o       (iq_inv_rob_id_o),
      .fq_inv_valid_o        (fq_inv_valid_o),
      .fq_inv_hart_o         (fq_inv_hart_o),
      .fq_inv_rob_id_o       (fq_inv_rob_id_o),
      .brc_valid_o           (brc_valid_o),
      .brc_tag_o             (brc_tag_o),
      .p4_valid_o             (p4_valid_o),
      .p4_hart_o              (p4_hart_o),
      .p4_rob_id_o            (p4_rob_id_o),
      .p4_br_mask_o           (p4_br_mask_o),
      .p4_lq_idx_o            (p4_lq_idx_o),
      .p4_rs1_o               (p4_rs1_o),
      .p4_imm_o               (p4_imm_o),
      .p4_src_inv_o           (p4_src_inv_o),
      .p5_valid_o             (p5_valid_o),
      .p5_kind_o              (p5_kind_o),
      .p5_hart_o              (p5_hart_o),
      .p5_rob_id_o            (p5_rob_id_o),
      .p5_br_mask_o           (p5_br_mask_o),
      .p5_lq_idx_o            (p5_lq_idx_o),
      .p5_sq_idx_o            (p5_sq_idx_o),
      .p5_rs1_o               (p5_rs1_o),
      .p5_imm_o               (p5_imm_o),
      .p5_rs2_o               (p5_rs2_o),
      .p5_src_inv_o           (p5_src_inv_o),
      .lsu_slot_req_i         (lsu_slot_req_i),
      .ld_cancel_i            (ld_cancel_i),
      .ld4_wb_valid_i        (ld4_wb_valid_i),
      .ld4_wb_fp_i           (ld4_wb_fp_i),
      .ld4_wb_prd_i          (ld4_wb_prd_i),
      .ld4_wb_data_i         (ld4_wb_data_i),
      .ld4_wb_inv_i          (ld4_wb_inv_i),
      .ld5_wb_valid_i        (ld5_wb_valid_i),
      .ld5_wb_fp_i           (ld5_wb_fp_i),
      .ld5_wb_prd_i          (ld5_wb_prd_i),
      .ld5_wb_data_i         (ld5_wb_data_i),
      .ld5_wb_inv_i          (ld5_wb_inv_i),
      .p6_valid_o            (p6_valid_o),
      .p6_fu_o               (p6_fu_o),
      .p6_op_o               (p6_op_o),
      .p6_fmt_o              (p6_fmt_o),
      .p6_rm_o               (p6_rm_o),
      .p6_cvt_o              (p6_cvt_o),
      .p6_rs1_o              (p6_rs1_o),
      .p6_rs2_o              (p6_rs2_o),
      .p6_rs3_o              (p6_rs3_o),
      .p6_prd_o              (p6_prd_o),
      .p6_rd_we_o            (p6_rd_we_o),
      .p6_rob_id_o           (p6_rob_id_o),
      .p6_hart_o             (p6_hart_o),
      .p6_br_mask_o          (p6_br_mask_o),
      .p6_fp_wb_valid_i      (p6_fp_wb_valid_i),
      .p6_fp_wb_prd_i        (p6_fp_wb_prd_i),
      .p6_fp_wb_data_i       (p6_fp_wb_data_i),
      .p6_int_wb_valid_i     (p6_int_wb_valid_i),
      .p6_int_wb_prd_i       (p6_int_wb_prd_i),
      .p6_int_wb_data_i      (p6_int_wb_data_i),
      .pipe_fp_wkup_valid_i  (pipe_fp_wkup_valid_i),
      .pipe_int_wkup_valid_i (pipe_int_wkup_valid_i),
      .pipe_wkup_prd_i       (pipe_wkup_prd_i),
      .fdiv_busy_i           (fdiv_busy_i),
      .fdiv_wb_req_i         (fdiv_wb_req_i),
      .fdiv_wkup_valid_i     (fdiv_wkup_valid_i),
      .fdiv_wkup_prd_i       (fdiv_wkup_prd_i),
      .wb_int_valid_o        (wb_int_valid_o),
      .wb_int_preg_o         (wb_int_preg_o),
      .wb_int_inv_o          (wb_int_inv_o),
      .wb_fp_valid_o         (wb_fp_valid_o),
      .wb_fp_preg_o          (wb_fp_preg_o),
      .wb_fp_inv_o           (wb_fp_inv_o),
      .rf_rd_valid_i         (rf_rd_valid_i),
      .rf_rd_fp_i            (rf_rd_fp_i),
      .rf_rd_preg_i          (rf_rd_preg_i),
      .rf_rd_data_o          (rf_rd_data_o)
  );

  // Random numbers, identical on every simulator
  longint unsigned rng_state;

  function automatic longint unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int rnd_below(int n);
    return int'(rnd() % longint'(n));
  endfunction

  function automatic bit chance(int permille);
    return rnd_below(1000) < permille;
  endfunction

  function automatic logic [63:0] mix(longint unsigned a, longint unsigned b);
    longint unsigned x;
    x = a * 64'h9e37_79b9_7f4a_7c15 ^ (b + 64'h632b_e59b_d9b4_e019);
    x ^= x >> 29;
    x *= 64'hbf58_476d_1ce4_e5b9;
    x ^= x >> 32;
    return x;
  endfunction

  // Stages of the run
  localparam int TRAFFIC = 0;
  localparam int DRAIN = 1;
  localparam int QUIET = 2;

  // Model state
  localparam int QA = 0;
  localparam int QB = 1;
  localparam int QM = 2;
  localparam int QF = 3;
  localparam int QNONE = 4;
  localparam int C_ALU = 0;
  localparam int C_MUL = 1;
  localparam int C_BRU = 2;
  localparam int C_DIV = 3;
  localparam int C_HEAD = 4;
  localparam int C_LOAD = 5;
  localparam int C_STORE = 6;
  localparam int C_AMO = 7;
  localparam int C_FPU = 8;
  localparam int C_FDIV = 9;
  localparam int HIST = 64;
  localparam int NEVER = 1 << 30;
  localparam int LIST_N = 12;
  localparam int QUAR = 6;

  int qsize[4] = '{20, 20, 24, 20};

  typedef struct {
    int hart;
    int rob;
    int q;
    int cls;
    int nparts;
    int disp;
    int kill_at;
    int grant[2];
    int gport[2];
    int seen[2];
    int head_at;
    int ld_out;
    bit inv_issue[2];
    bit [15:0] mask;
    int br_tag;
    logic [4:0] opc;
    logic word;
    logic use_imm;
    logic fmt;
    logic rvc;
    logic ptaken;
    logic call;
    logic ret;
    logic [2:0] rm;
    logic [1:0] cvt;
    logic [31:0] imm;
    logic [40:0] pc;
    logic [40:0] ptarget;
    logic [5:0] bpq;
    logic [4:0] lq;
    logic [4:0] sq;
    bit rd_we;
    bit rd_fp;
    int pdst;
    int sp[3];
    bit sfp[3];
    bit sen[3];
    bit done_ds;
    bit complete;
    int complete_at;
    bit wrote;
    logic [63:0] val;
  } op_t;

  op_t ops[int];
  int active[$];
  int next_id;
  int key_map[int];

  // Physical registers: file 0 integer, 1 FP
  int pr_prod[2][256];
  bit pr_busy[2][256];
  int pr_quar[2][256];
  bit pr_written[2][256];
  logic [63:0] pr_val[2][256];
  bit pr_inv[2][256];
  int pr_wb[2][256];
  int pr_wake[2][256];
  int pr_cons[2][256];
  bit pr_listed[2][256];
  int free_q[2][$];
  int recent[2*2][$];

  // Snapshots and ROB rows
  bit snap_live[16];
  bit snap_busy_now[16];
  int snap_op[16];
  int snap_hart[16];
  int snap_cnt[2];
  bit row_live[32];
  int row_left[32];

  // Test settings
  int cap_ab[2];
  int cap_m[2];
  int cap_f[2];
  int snap_cap;
  bit ra_mode[2];

  // Cycle and histories, indexed by cycle modulo HIST
  int cyc;
  bit h_divreq[HIST];
  bit h_fdivreq[HIST];
  bit h_hold4[HIST];
  bit h_hold5[HIST];
  bit h_cancel[HIST];
  bit h_kill[HIST];
  bit h_headv[HIST][2];
  int h_headid[HIST][2];
  int h_used[HIST][4][2];
  int h_free[HIST][4];
  int h_grant[HIST][7];
  bit h_ex_div[HIST];
  bit h_ex_fdiv[HIST];
  bit h_ex_mul[HIST];
  bit h_divbusy[HIST];
  bit h_fdivbusy[HIST];

  // Execution models
  typedef struct {
    bit v;
    int id;
    int prd;
    logic [63:0] data;
    bit inv;
  } wr_t;

  wr_t s_int[IWP][HIST];
  wr_t s_fp[FWP][HIST];
  int s_mulwk[HIST];
  int s_divwk[HIST];
  int s_fpwk[HIST];
  int s_fdvwk[HIST];
  bit s_divreq[HIST];
  bit s_fdivreq[HIST];
  int s_ld[2][HIST];
  int s_res[HIST];
  bit s_res_misp[HIST];
  wr_t late_q[2][$];
  int late_at[2][$];
  int div_busy_until;
  int fdiv_busy_until;
  int div_op;
  int fdiv_op;

  // Kills and writes of the current cycle
  int res_id;
  bit res_misp;
  bit res_drop;
  int clr_tag;
  int misp_tag;
  bit flush_now;
  int flush_h;
  int kill_hart_mask;
  wr_t cur_int[IWP];
  wr_t cur_fp[FWP];
  int cur_hx;
  int head_op[2];

  // Trace reads
  bit trc_pend[TN];
  logic [63:0] trc_exp[TN];

  // Results and coverage
  int errors;
  int checks;
  int n_issue[7];
  int n_inv[3];
  int n_brc;
  int n_hx;
  int n_cancel;
  int n_late;
  int n_misp;
  int n_flush;
  int n_killed;
  int n_b2b;
  int n_l2u;
  int n_exbyp;
  int n_rrbyp;
  int n_old_checks;
  int n_idle_checks;
  int n_trc;
  int n_inv_load;
  int n_shadow2;
  int n_val_e4;
  int n_kill_queue;
  int n_kill_ex;
  int n_kill_load;
  int n_kill_div;
  int n_full[4];
  int n_inv_e4;
  int n_ds_killed;
  int n_ds_cleared;
  int n_slot_checks;
  int n_resets;
  string tag;
  bit in_reset;

  // Failures of one kind share their text without the numbers
  int kind_count[string];
  bit show_last;

  function automatic string kind_of(string msg);
    string k;
    k = "";
    for (int i = 0; i < msg.len(); i++) begin
      if (msg[i] < "0" || msg[i] > "9") k = {k, string'(msg[i])};
    end
    return k;
  endfunction

  // Report the first failures of every kind
  function automatic void fail(string msg);
    string k;
    errors++;
    k = kind_of(msg);
    if (!kind_count.exists(k)) kind_count[k] = 0;
    kind_count[k]++;
    show_last = kind_count[k] <= 3;
    if (show_last) $display("%s: ERROR cycle %0d: %s", tag, cyc, msg);
  endfunction

  // Sources of a micro-op and their producers, for a failure report
  function automatic void describe(int id);
    if (!show_last || !ops.exists(id)) return;
    $display("%s:   op %0d class %0d queue %0d hart %0d ROB %0d disp %0d grant %0d/%0d seen %0d/%0d kill %0d",
             tag, id, ops[id].cls, ops[id].q, ops[id].hart, ops[id].rob, ops[id].disp, ops[id].grant[0],
             ops[id].grant[1], ops[id].seen[0], ops[id].seen[1], ops[id].kill_at);
    for (int s = 0; s < 3; s++) begin
      int f;
      int p;
      int pd;
      if (!ops[id].sen[s]) continue;
      f = file_of(ops[id].sfp[s]);
      p = ops[id].sp[s];
      pd = pr_prod[f][p];
      $display("%s:     src %0d p%0d file %0d written %0d wb %0d wake %0d inv %0d producer %0d class %0d seen %0d port %0d inv_issue %0d load outcome %0d",
               tag, s, p, f, pr_written[f][p], pr_wb[f][p], pr_wake[f][p], pr_inv[f][p],
               pd, ops.exists(pd) ? ops[pd].cls : -1, ops.exists(pd) ? ops[pd].seen[0] : -1,
               ops.exists(pd) ? ops[pd].gport[0] : -1, ops.exists(pd) ? ops[pd].inv_issue[0] : -1,
               ops.exists(pd) ? ops[pd].ld_out : -1);
    end
  endfunction

  function automatic void pass();
    checks++;
  endfunction

  // Model functions
  function automatic int okey(int hart, int rob, int part);
    return hart * 1024 + rob * 2 + part;
  endfunction

  function automatic bit alive(int id, int at);
    if (!ops.exists(id)) return 1'b0;
    return ops[id].kill_at > at;
  endfunction

  function automatic int file_of(bit fp);
    return fp ? 1 : 0;
  endfunction

  // Sources that the micro-op of one queue entry reads
  function automatic bit part_uses(int id, int part, int s);
    if (ops[id].q == QM) return (part == 0) ? (s == 0) : (s == 1);
    if (ops[id].q == QF) return 1'b1;
    return s < 2;
  endfunction

  // Waiting consumers of a register
  function automatic bit waits_on(int id, int f, int p);
    for (int s = 0; s < 3; s++) begin
      if (ops[id].sen[s] && file_of(ops[id].sfp[s]) == f && ops[id].sp[s] == p) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Count a cancelled load whose shadow holds a dependent of a dependent
  task automatic count_shadow(int load);
    int f;
    f = file_of(ops[load].rd_fp);
    foreach (active[k]) begin
      int c;
      c = active[k];
      if (c <= load || ops[c].done_ds || ops[c].kill_at != NEVER || ops[c].seen[0] != NEVER ||
          !ops[c].rd_we || !waits_on(c, f, ops[load].pdst))
        continue;
      foreach (active[j]) begin
        int d;
        d = active[j];
        if (d > c && !ops[d].done_ds && ops[d].kill_at == NEVER && ops[d].seen[0] == NEVER &&
            waits_on(d, file_of(ops[c].rd_fp), ops[c].pdst)) begin
          n_shadow2++;
          return;
        end
      end
    end
  endtask

  // Earliest select of a dependent of register p
  task automatic wake(bit fp, int p, int at);
    if (pr_wake[file_of(fp)][p] > at) pr_wake[file_of(fp)][p] = at;
  endtask

  task automatic try_release(int f, int p);
    int prod;
    bit done;
    if ((f == 0 && p == 0) || !pr_busy[f][p] || pr_listed[f][p] || pr_cons[f][p] != 0) return;
    prod = pr_prod[f][p];
    done = pr_written[f][p] || !ops.exists(prod) || ops[prod].kill_at != NEVER;
    if (!done) return;
    pr_busy[f][p] = 1'b0;
    pr_quar[f][p] = cyc + QUAR;
  endtask

  task automatic list_push(int h, int f, int p);
    int old;
    recent[h*2+f].push_back(p);
    pr_listed[f][p] = 1'b1;
    if (recent[h*2+f].size() > LIST_N) begin
      old = recent[h*2+f].pop_front();
      pr_listed[f][old] = 1'b0;
      try_release(f, old);
    end
  endtask

  task automatic list_remove(int h, int f, int p);
    for (int i = 0; i < recent[h*2+f].size(); i++) begin
      if (recent[h*2+f][i] == p) begin
        recent[h*2+f].delete(i);
        break;
      end
    end
    pr_listed[f][p] = 1'b0;
  endtask

  task automatic model_reset();
    ops.delete();
    active.delete();
    key_map.delete();
    for (int f = 0; f < 2; f++) begin
      free_q[f].delete();
      for (int p = 0; p < 256; p++) begin
        pr_prod[f][p] = -1;
        pr_busy[f][p] = 1'b0;
        pr_quar[f][p] = NEVER;
        pr_written[f][p] = 1'b0;
        pr_val[f][p] = 64'h0;
        pr_inv[f][p] = 1'b0;
        pr_wb[f][p] = -NEVER;
        pr_wake[f][p] = -NEVER;
        pr_cons[f][p] = 0;
        pr_listed[f][p] = 1'b0;
      end
    end
    // Integer register 0 reads zero; the others start free, in a random order
    pr_written[0][0] = 1'b1;
    pr_busy[0][0] = 1'b1;
    for (int p = 1; p < PREG_INT_N; p++) begin
      if (chance(500)) free_q[0].push_back(p);
      else free_q[0].push_front(p);
    end
    for (int p = 0; p < PREG_FP_N; p++) begin
      if (chance(500)) free_q[1].push_back(p);
      else free_q[1].push_front(p);
    end
    for (int i = 0; i < 4; i++) recent[i].delete();
    for (int t = 0; t < 16; t++) snap_live[t] = 1'b0;
    snap_cnt[0] = 0;
    snap_cnt[1] = 0;
    for (int r = 0; r < 32; r++) begin
      row_live[r] = 1'b0;
      row_left[r] = 0;
    end
    for (int i = 0; i < HIST; i++) begin
      for (int p = 0; p < IWP; p++) s_int[p][i].v = 1'b0;
      for (int p = 0; p < FWP; p++) s_fp[p][i].v = 1'b0;
      s_mulwk[i] = -1;
      s_divwk[i] = -1;
      s_fpwk[i] = -1;
      s_fdvwk[i] = -1;
      s_divreq[i] = 1'b0;
      s_fdivreq[i] = 1'b0;
      s_ld[0][i] = -1;
      s_ld[1][i] = -1;
      s_res[i] = -1;
      s_res_misp[i] = 1'b0;
      h_divreq[i] = 1'b0;
      h_fdivreq[i] = 1'b0;
      h_hold4[i] = 1'b0;
      h_hold5[i] = 1'b0;
      h_cancel[i] = 1'b1;
      h_kill[i] = 1'b1;
      h_ex_div[i] = 1'b0;
      h_ex_fdiv[i] = 1'b0;
      h_ex_mul[i] = 1'b0;
      h_divbusy[i] = 1'b0;
      h_fdivbusy[i] = 1'b0;
      for (int p = 0; p < 7; p++) h_grant[i][p] = -1;
      h_headv[i][0] = 1'b0;
      h_headv[i][1] = 1'b0;
    end
    late_q[0].delete();
    late_q[1].delete();
    late_at[0].delete();
    late_at[1].delete();
    div_busy_until = -1;
    fdiv_busy_until = -1;
    div_op = -1;
    fdiv_op = -1;
    for (int t = 0; t < TN; t++) trc_pend[t] = 1'b0;
    kill_hart_mask = 0;
    clr_tag = -1;
    misp_tag = -1;
    flush_now = 1'b0;
  endtask

  // An operation finishes once: complete or killed
  task automatic finish(int id);
    int r;
    r = ops[id].rob >> 2;
    row_left[r]--;
    if (row_left[r] == 0) row_live[r] = 1'b0;
    ops[id].complete_at = cyc;
  endtask

  // Kill every live operation of a mask bit or a hart
  task automatic kill_ops(bit by_tag, int tag, int hart);
    foreach (active[i]) begin
      int id;
      bit hit;
      id = active[i];
      if (ops[id].kill_at != NEVER) continue;
      hit = by_tag ? ops[id].mask[tag] : (ops[id].hart == hart);
      if (!hit) continue;
      ops[id].kill_at = cyc;
      n_killed++;
      if (!ops[id].complete) begin
        if (ops[id].seen[0] == NEVER && ops[id].seen[1] == NEVER) n_kill_queue++;
        finish(id);
        // Consumers that will never issue release their sources
        for (int s = 0; s < 3; s++) begin
          for (int part = 0; part < ops[id].nparts; part++) begin
            if (ops[id].sen[s] && part_uses(id, part, s) && ops[id].seen[part] == NEVER &&
                !ops[id].done_ds && !(ops[id].sfp[s] == 1'b0 && ops[id].sp[s] == 0)) begin
              pr_cons[file_of(ops[id].sfp[s])][ops[id].sp[s]]--;
            end
          end
        end
      end
      if (ops[id].br_tag >= 0 && snap_live[ops[id].br_tag] && snap_op[ops[id].br_tag] == id) begin
        snap_live[ops[id].br_tag] = 1'b0;
        snap_busy_now[ops[id].br_tag] = 1'b1;
        snap_cnt[ops[id].hart]--;
      end
      // Only the current owner of a register takes it off the source list
      if (ops[id].rd_we && pr_prod[file_of(ops[id].rd_fp)][ops[id].pdst] == id) begin
        list_remove(ops[id].hart, file_of(ops[id].rd_fp), ops[id].pdst);
      end
    end
    // Release what the kill freed
    foreach (active[i]) begin
      int id;
      id = active[i];
      if (ops[id].kill_at == cyc) begin
        for (int s = 0; s < 3; s++) begin
          if (ops[id].sen[s]) try_release(file_of(ops[id].sfp[s]), ops[id].sp[s]);
        end
        if (ops[id].rd_we && pr_prod[file_of(ops[id].rd_fp)][ops[id].pdst] == id)
          try_release(file_of(ops[id].rd_fp), ops[id].pdst);
      end
    end
  endtask

  // Idle values of every input
  task automatic drive_idle();
    brk_valid_i = 1'b0;
    brk_mispredict_i = 1'b0;
    brk_tag_i = '0;
    flush_valid_i = 1'b0;
    flush_hart_i = '0;
    ds_hart_i = '0;
    ds_rob_row_i = '0;
    ds_valid_i = '0;
    ds_uop_i = '0;
    ds_mask_i = '0;
    ds_br_tag_i = '0;
    ds_pdst_we_i = '0;
    ds_pdst_i = '0;
    ds_psrc_i = '0;
    ds_src_ready_i = '0;
    ds_src_inv_i = '0;
    ds_iqa_i = '0;
    ds_iqb_i = '0;
    ds_iqm_i = '0;
    ds_iqf_i = '0;
    ds_lq_idx_i = '0;
    ds_sq_idx_i = '0;
    head_valid_i = '0;
    head_id_i = '0;
    p0_wb_valid_i = 1'b0;
    p0_wb_prd_i = '0;
    p0_wb_data_i = '0;
    p1_wb_valid_i = 1'b0;
    p1_wb_prd_i = '0;
    p1_wb_data_i = '0;
    p2_wb_valid_i = 1'b0;
    p2_wb_prd_i = '0;
    p2_wb_data_i = '0;
    p3_wb_valid_i = 1'b0;
    p3_wb_prd_i = '0;
    p3_wb_data_i = '0;
    mul_wkup_valid_i = 1'b0;
    mul_wkup_prd_i = '0;
    div_busy_i = 1'b0;
    div_wb_req_i = 1'b0;
    div_wkup_valid_i = 1'b0;
    div_wkup_prd_i = '0;
    hx_wb_valid_i = 1'b0;
    hx_wb_prd_i = '0;
    hx_wb_data_i = '0;
    hx_wb_inv_i = 1'b0;
    lsu_slot_req_i = '0;
    ld_cancel_i = '0;
    ld4_wb_valid_i = 1'b0;
    ld4_wb_fp_i = 1'b0;
    ld4_wb_prd_i = '0;
    ld4_wb_data_i = '0;
    ld4_wb_inv_i = 1'b0;
    ld5_wb_valid_i = 1'b0;
    ld5_wb_fp_i = 1'b0;
    ld5_wb_prd_i = '0;
    ld5_wb_data_i = '0;
    ld5_wb_inv_i = 1'b0;
    p6_fp_wb_valid_i = 1'b0;
    p6_fp_wb_prd_i = '0;
    p6_fp_wb_data_i = '0;
    p6_int_wb_valid_i = 1'b0;
    p6_int_wb_prd_i = '0;
    p6_int_wb_data_i = '0;
    pipe_fp_wkup_valid_i = 1'b0;
    pipe_int_wkup_valid_i = 1'b0;
    pipe_wkup_prd_i = '0;
    fdiv_busy_i = 1'b0;
    fdiv_wb_req_i = 1'b0;
    fdiv_wkup_valid_i = 1'b0;
    fdiv_wkup_prd_i = '0;
    rf_rd_valid_i = '0;
    rf_rd_fp_i = '0;
    rf_rd_preg_i = '0;
  endtask

  // Step A: kills, unit outputs and the other inputs of the cycle
  function automatic wr_t take_slot(bit fp, int port);
    wr_t w;
    int i;
    i = cyc % HIST;
    w = fp ? s_fp[port][i] : s_int[port][i];
    if (fp) s_fp[port][i].v = 1'b0;
    else s_int[port][i].v = 1'b0;
    if (w.v && !alive(w.id, cyc)) w.v = 1'b0;
    return w;
  endfunction

  task automatic step_a();
    int i;
    int id;
    i = cyc % HIST;
    kill_hart_mask = 0;
    clr_tag = -1;
    misp_tag = -1;

    // Quarantined registers return to the free pool
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < 256; p++) begin
        if (!pr_busy[f][p] && pr_quar[f][p] == cyc) begin
          pr_quar[f][p] = NEVER;
          pr_written[f][p] = 1'b0;
          free_q[f].push_back(p);
        end
      end
    end

    // Hart flush and branch resolution of the branch in EX last cycle
    flush_now = !in_reset && chance(3);
    flush_h = rnd_below(H);
    res_id = s_res[i];
    res_misp = s_res_misp[i];
    s_res[i] = -1;
    res_drop = 1'b0;
    if (res_id >= 0 && !alive(res_id, cyc - 1)) res_id = -1;
    if (res_id >= 0 && flush_now && ops[res_id].hart == flush_h) res_drop = 1'b1;
    if (res_drop) res_id = -1;
    if (flush_now) begin
      n_flush++;
      kill_hart_mask |= 1 << flush_h;
      kill_ops(1'b0, 0, flush_h);
      for (int t = 0; t < 16; t++) begin
        if (snap_live[t] && snap_hart[t] == flush_h) begin
          snap_live[t] = 1'b0;
          snap_busy_now[t] = 1'b1;
          snap_cnt[flush_h]--;
        end
      end
    end
    if (res_id >= 0) begin
      if (res_misp) begin
        n_misp++;
        misp_tag = ops[res_id].br_tag;
        kill_hart_mask |= 1 << ops[res_id].hart;
        kill_ops(1'b1, ops[res_id].br_tag, 0);
      end else begin
        clr_tag = ops[res_id].br_tag;
      end
      if (snap_live[ops[res_id].br_tag]) begin
        snap_live[ops[res_id].br_tag] = 1'b0;
        snap_busy_now[ops[res_id].br_tag] = 1'b1;
        snap_cnt[ops[res_id].hart]--;
      end
    end
    h_kill[i] = flush_now || (res_id >= 0 && res_misp);

    // Write-back of every unit
    for (int p = 0; p < IWP; p++) cur_int[p] = take_slot(1'b0, p);
    for (int p = 0; p < FWP; p++) cur_fp[p] = take_slot(1'b1, p);
    cur_hx = -1;
    if (cur_int[3].v && ops[cur_int[3].id].cls == C_HEAD) cur_hx = cur_int[3].id;

    // Load pipes: outcome in LW of the load in EX three cycles ago, then late write-backs
    h_cancel[i] = 1'b0;
    h_ex_div[i] = 1'b0;
    h_ex_fdiv[i] = 1'b0;
    h_ex_mul[i] = 1'b0;
    for (int p = 0; p < 2; p++) begin
      bit cancel;
      bit late;
      id = s_ld[p][(cyc+HIST-3)%HIST];
      s_ld[p][(cyc+HIST-3)%HIST] = -1;
      // A cancel with no load of the pipe in LW has no effect
      cancel = chance(100);
      if (id >= 0 && !alive(id, cyc)) n_kill_load++;
      if (id >= 0 && alive(id, cyc)) begin
        wr_t w;
        bit inv_base;
        bit inv_res;
        inv_base = ops[id].inv_issue[0];
        inv_res = !inv_base && ra_mode[ops[id].hart] && chance(300);
        if (inv_base) begin
          // No wakeup applies to a load issued INV, so its cancel is free and it writes any time
          cancel = chance(500);
          late = 1'b1;
          n_inv_load++;
        end else if (inv_res) begin
          // An INV result is cancelled and may still be written in E+4
          cancel = 1'b1;
          late = 1'b1;
        end else begin
          cancel = chance(250);
          late = cancel;
        end
        w.v = 1'b1;
        w.id = id;
        w.prd = ops[id].pdst;
        w.data = ops[id].val;
        w.inv = inv_base || inv_res;
        ops[id].ld_out = 1 + (cancel ? 1 : 0) + (late ? 2 : 0) + (w.inv ? 4 : 0);
        if (late) begin
          int at;
          if (cancel) begin
            n_cancel++;
            count_shadow(id);
          end
          // After a cancel the load may still write in E+4, a value or INV
          at = cyc + 2 + rnd_below(40);
          if (chance(300)) begin
            at = cyc + 1;
            if (w.inv) n_inv_e4++;
            else n_val_e4++;
          end
          late_q[p].push_back(w);
          late_at[p].push_back(at);
        end else begin
          if (pr_wake[file_of(ops[id].rd_fp)][ops[id].pdst] > cyc - 1)
            pr_wake[file_of(ops[id].rd_fp)][ops[id].pdst] = cyc - 1;
          if (ops[id].rd_fp) s_fp[1+p][(cyc+1)%HIST] = w;
          else s_int[4+p][(cyc+1)%HIST] = w;
        end
      end
      ld_cancel_i[p] = cancel;
      if (cancel && id >= 0 && alive(id, cyc) && !ops[id].inv_issue[0]) h_cancel[i] = 1'b1;
    end
    for (int p = 0; p < 2; p++) begin
      bit busy_port;
      busy_port = cur_int[4+p].v || cur_fp[1+p].v;
      for (int k = 0; k < late_q[p].size(); k++) begin
        if (late_at[p][k] <= cyc) begin
          wr_t w;
          w = late_q[p][k];
          if (!alive(w.id, cyc)) begin
            late_q[p].delete(k);
            late_at[p].delete(k);
            break;
          end
          if (busy_port) break;
          late_q[p].delete(k);
          late_at[p].delete(k);
          n_late++;
          if (ops[w.id].rd_fp) cur_fp[1+p] = w;
          else cur_int[4+p] = w;
          break;
        end
      end
    end

    p0_wb_valid_i = cur_int[0].v;
    p0_wb_prd_i = cur_int[0].prd[7:0];
    p0_wb_data_i = cur_int[0].data;
    p1_wb_valid_i = cur_int[1].v;
    p1_wb_prd_i = cur_int[1].prd[7:0];
    p1_wb_data_i = cur_int[1].data;
    p2_wb_valid_i = cur_int[2].v;
    p2_wb_prd_i = cur_int[2].prd[7:0];
    p2_wb_data_i = cur_int[2].data;
    p3_wb_valid_i = cur_int[3].v && cur_hx < 0;
    p3_wb_prd_i = cur_int[3].prd[7:0];
    p3_wb_data_i = cur_int[3].data;
    hx_wb_valid_i = cur_hx >= 0;
    hx_wb_prd_i = cur_int[3].prd[7:0];
    hx_wb_data_i = cur_int[3].data;
    hx_wb_inv_i = cur_int[3].inv;
    ld4_wb_valid_i = cur_int[4].v || cur_fp[1].v;
    ld4_wb_fp_i = cur_fp[1].v;
    ld4_wb_prd_i = cur_fp[1].v ? cur_fp[1].prd[7:0] : cur_int[4].prd[7:0];
    ld4_wb_data_i = cur_fp[1].v ? cur_fp[1].data : cur_int[4].data;
    ld4_wb_inv_i = cur_fp[1].v ? cur_fp[1].inv : cur_int[4].inv;
    ld5_wb_valid_i = cur_int[5].v || cur_fp[2].v;
    ld5_wb_fp_i = cur_fp[2].v;
    ld5_wb_prd_i = cur_fp[2].v ? cur_fp[2].prd[7:0] : cur_int[5].prd[7:0];
    ld5_wb_data_i = cur_fp[2].v ? cur_fp[2].data : cur_int[5].data;
    ld5_wb_inv_i = cur_fp[2].v ? cur_fp[2].inv : cur_int[5].inv;
    p6_int_wb_valid_i = cur_int[6].v;
    p6_int_wb_prd_i = cur_int[6].prd[7:0];
    p6_int_wb_data_i = cur_int[6].data;
    p6_fp_wb_valid_i = cur_fp[0].v;
    p6_fp_wb_prd_i = cur_fp[0].prd[7:0];
    p6_fp_wb_data_i = cur_fp[0].data;

    // Wakeups of the long-latency units, two cycles before their write-back
    id = s_mulwk[i];
    s_mulwk[i] = -1;
    mul_wkup_valid_i = id >= 0 && alive(id, cyc);
    if (mul_wkup_valid_i) wake(1'b0, ops[id].pdst, cyc);
    mul_wkup_prd_i = (id >= 0) ? ops[id].pdst[7:0] : 8'(rnd());
    id = s_divwk[i];
    s_divwk[i] = -1;
    div_wkup_valid_i = id >= 0 && alive(id, cyc);
    if (div_wkup_valid_i) wake(1'b0, ops[id].pdst, cyc);
    div_wkup_prd_i = (id >= 0) ? ops[id].pdst[7:0] : 8'(rnd());
    id = s_fpwk[i];
    s_fpwk[i] = -1;
    pipe_fp_wkup_valid_i = id >= 0 && alive(id, cyc) && ops[id].rd_fp;
    pipe_int_wkup_valid_i = id >= 0 && alive(id, cyc) && !ops[id].rd_fp;
    if (id >= 0 && alive(id, cyc)) wake(ops[id].rd_fp, ops[id].pdst, cyc);
    pipe_wkup_prd_i = (id >= 0) ? ops[id].pdst[7:0] : 8'(rnd());
    id = s_fdvwk[i];
    s_fdvwk[i] = -1;
    fdiv_wkup_valid_i = id >= 0 && alive(id, cyc);
    if (fdiv_wkup_valid_i) wake(1'b1, ops[id].pdst, cyc);
    fdiv_wkup_prd_i = (id >= 0) ? ops[id].pdst[7:0] : 8'(rnd());

    // Slot requests and busy flags
    if (div_op >= 0 && !alive(div_op, cyc - 1)) begin
      n_kill_div++;
      div_busy_until = cyc - 1;
      for (int k = 0; k < HIST / 2; k++) s_divreq[(cyc+k)%HIST] = 1'b0;
      div_op = -1;
    end
    if (fdiv_op >= 0 && !alive(fdiv_op, cyc - 1)) begin
      fdiv_busy_until = cyc - 1;
      for (int k = 0; k < HIST / 2; k++) s_fdivreq[(cyc+k)%HIST] = 1'b0;
      fdiv_op = -1;
    end
    div_busy_i = cyc <= div_busy_until;
    div_wb_req_i = s_divreq[i];
    s_divreq[i] = 1'b0;
    fdiv_busy_i = cyc <= fdiv_busy_until;
    fdiv_wb_req_i = s_fdivreq[i];
    s_fdivreq[i] = 1'b0;
    h_divreq[i] = div_wb_req_i;
    h_fdivreq[i] = fdiv_wb_req_i;
    h_divbusy[i] = div_busy_i;
    h_fdivbusy[i] = fdiv_busy_i;

    // Slot requests of the load pipes
    lsu_slot_req_i[0] = chance(60);
    lsu_slot_req_i[1] = chance(60);
    h_hold4[i] = lsu_slot_req_i[0];
    h_hold5[i] = lsu_slot_req_i[1];

    // ROB head of each hart: its oldest incomplete operation
    for (int h = 0; h < 2; h++) begin
      h_headv[i][h] = 1'b0;
      h_headid[i][h] = 0;
      head_op[h] = -1;
    end
    foreach (active[k]) begin
      int a;
      a = active[k];
      if (!ops[a].complete && ops[a].kill_at == NEVER && !h_headv[i][ops[a].hart]) begin
        h_headv[i][ops[a].hart] = 1'b1;
        h_headid[i][ops[a].hart] = ops[a].rob;
        head_op[ops[a].hart] = a;
      end
    end
    for (int h = 0; h < H; h++) begin
      head_valid_i[h] = h_headv[i][h] && chance(900);
      head_id_i[h*ROB_ID_W+:ROB_ID_W] = h_headv[i][h] ? 7'(h_headid[i][h]) : 7'(rnd());
      h_headv[i][h] = head_valid_i[h];
      if (head_valid_i[h] && ops[head_op[h]].head_at > cyc) ops[head_op[h]].head_at = cyc;
    end

    flush_valid_i = flush_now;
    flush_hart_i = 1'(flush_h);
    brk_valid_i = 1'b0;
    brk_mispredict_i = 1'b0;
    brk_tag_i = '0;
  endtask

  // Step B: the kill bus, with the INV branch resolution of the DUT merged in
  int brc_tag_now;

  task automatic step_b();
    brc_tag_now = -1;
    if (brc_valid_o) begin
      if (res_id >= 0) fail("INV branch resolution in the cycle of a branch unit resolution");
      brc_tag_now = int'(brc_tag_o);
    end
    if (res_id >= 0) begin
      brk_valid_i = 1'b1;
      brk_mispredict_i = res_misp;
      brk_tag_i = 4'(ops[res_id].br_tag);
    end else if (brc_valid_o) begin
      brk_valid_i = 1'b1;
      brk_mispredict_i = 1'b0;
      brk_tag_i = brc_tag_o;
    end
  endtask

  // Step C: observe and check every output
  task automatic sched(bit fp, int port, int at, int id, logic [63:0] data, bit inv);
    wr_t w;
    w.v = 1'b1;
    w.id = id;
    w.prd = ops[id].pdst;
    w.data = data;
    w.inv = inv;
    // A slot held by a killed operation is free, because its unit drops the write
    if (fp) begin
      if (s_fp[port][at%HIST].v && alive(s_fp[port][at%HIST].id, at))
        fail($sformatf("FP write slot collision on port %0d", port));
      else pass();
      s_fp[port][at%HIST] = w;
    end else begin
      if (s_int[port][at%HIST].v && alive(s_int[port][at%HIST].id, at))
        fail($sformatf("integer write slot collision on port %0d", port));
      else pass();
      s_int[port][at%HIST] = w;
    end
  endtask

  // One source operand at EX
  task automatic check_src(int id, int s, logic [63:0] value, bit inv, bit mem, string what);
    int f;
    int p;
    int prod;
    // A unit drops an operation killed in its EX cycle, so its operands do not matter
    if (!ops[id].sen[s] || ops[id].kill_at <= cyc) return;
    f = file_of(ops[id].sfp[s]);
    p = ops[id].sp[s];
    if (f == 0 && p == 0) begin
      if (value !== 64'h0 || (mem && inv)) fail($sformatf("%s: x0 operand %h", what, value));
      else pass();
      return;
    end
    if (!pr_written[f][p] || pr_wb[f][p] > cyc) begin
      fail($sformatf("%s: op %0d source %0d (p%0d file %0d) issued before it was written", what,
                     id, s, p, f));
      describe(id);
      return;
    end
    if (!mem && pr_inv[f][p]) begin
      fail($sformatf("%s: op %0d reached its unit with an INV source", what, id));
      describe(id);
      return;
    end
    if (mem && inv !== pr_inv[f][p]) begin
      fail($sformatf("%s: op %0d source INV %b, expected %b", what, id, inv, pr_inv[f][p]));
      return;
    end
    if (!pr_inv[f][p] && value !== pr_val[f][p]) begin
      fail($sformatf("%s: op %0d source %0d value %h, expected %h", what, id, s, value,
                     pr_val[f][p]));
      return;
    end
    pass();
    prod = pr_prod[f][p];
    if (pr_wb[f][p] == cyc) n_exbyp++;
    if (pr_wb[f][p] == cyc - 1) n_rrbyp++;
    if (ops.exists(prod)) begin
      if (ops[prod].seen[0] == cyc - 1 && ops[prod].cls == C_ALU) n_b2b++;
      if (ops[prod].seen[0] == cyc - 4 && ops[prod].cls == C_LOAD) n_l2u++;
    end
  endtask

  task automatic mark_seen(int id, int part, int port, int grant, bit inv);
    ops[id].seen[part] = cyc;
    if (ops[id].kill_at == cyc) n_kill_ex++;
    ops[id].grant[part] = grant;
    ops[id].gport[part] = port;
    ops[id].inv_issue[part] = inv;
    if (h_grant[grant%HIST][port] >= 0)
      fail($sformatf("P%0d: ops %0d and %0d selected in cycle %0d", port, h_grant[grant%HIST][port], id, grant));
    h_grant[grant%HIST][port] = id;
    for (int s = 0; s < 3; s++) begin
      if (ops[id].sen[s] && part_uses(id, part, s) && ops[id].kill_at == NEVER &&
          !(ops[id].sfp[s] == 1'b0 && ops[id].sp[s] == 0)) begin
        pr_cons[file_of(ops[id].sfp[s])][ops[id].sp[s]]--;
        try_release(file_of(ops[id].sfp[s]), ops[id].sp[s]);
      end
    end
    if (!ops[id].complete) begin
      bit all;
      all = 1'b1;
      for (int k = 0; k < ops[id].nparts; k++) if (ops[id].seen[k] == NEVER) all = 1'b0;
      if (all) begin
        ops[id].complete = 1'b1;
        if (ops[id].kill_at == NEVER) finish(id);
      end
    end
  endtask

  // Find the micro-op of an issue or completion and check it may go now
  function automatic int lookup(int hart, int rob, int part, int q, string what);
    int k;
    int id;
    k = okey(hart, rob, part);
    if (!key_map.exists(k)) begin
      fail($sformatf("%s: no micro-op with hart %0d ROB ID %0d part %0d", what, hart, rob, part));
      return -1;
    end
    id = key_map[k];
    if (ops[id].q != q) begin
      fail($sformatf("%s: op %0d belongs to queue %0d", what, id, ops[id].q));
      return -1;
    end
    if (ops[id].seen[part] != NEVER) begin
      fail($sformatf("%s: op %0d part %0d issued twice", what, id, part));
      return -1;
    end
    if (ops[id].kill_at < cyc) begin
      fail($sformatf("%s: op %0d issued after its kill in cycle %0d", what, id, ops[id].kill_at));
      return -1;
    end
    return id;
  endfunction

  function automatic bit has_inv_src(int id, int part);
    for (int s = 0; s < 3; s++) begin
      if (ops[id].sen[s] && part_uses(id, part, s) &&
          pr_written[file_of(ops[id].sfp[s])][ops[id].sp[s]] &&
          pr_inv[file_of(ops[id].sfp[s])][ops[id].sp[s]])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  wr_t e_int[IWP];
  wr_t e_fp[FWP];

  task automatic inv_done(int lane, bit valid, int hart, int rob);
    int id;
    int q;
    int port;
    string what;
    if (!valid) return;
    q = (lane == 0) ? QA : (lane == 1) ? QB : QF;
    port = (lane == 0) ? 1 : (lane == 1) ? 3 : 6;
    what = $sformatf("INV completion of queue %0d", q);
    id = lookup(hart, rob, 0, q, what);
    if (id < 0) return;
    if (!has_inv_src(id, 0)) fail($sformatf("%s: op %0d has no INV source", what, id));
    else pass();
    // A kill applies in the write-back cycle too
    if (ops[id].kill_at == cyc) fail($sformatf("%s: op %0d completed in the cycle of its kill", what, id));
    else pass();
    n_inv[lane]++;
    mark_seen(id, 0, port, cyc - ((lane == 2) ? 7 : 3), 1'b1);
    if (ops[id].rd_we) begin
      wr_t w;
      w.v = 1'b1;
      w.id = id;
      w.prd = ops[id].pdst;
      w.data = 64'h0;
      w.inv = 1'b1;
      wake(ops[id].rd_fp, ops[id].pdst, cyc - 2);
      if (ops[id].rd_fp) begin
        if (e_fp[0].v) fail("INV completion meets a write on FP write port 0");
        e_fp[0] = w;
      end else begin
        if (e_int[port].v) fail($sformatf("INV completion meets a write on port %0d", port));
        e_int[port] = w;
      end
    end
    if (ops[id].cls == C_BRU) begin
      if (!brc_valid_o || brc_tag_now != ops[id].br_tag) begin
        fail($sformatf("INV branch op %0d completed without its resolution", id));
      end else begin
        n_brc++;
        clr_tag = ops[id].br_tag;
        if (snap_live[clr_tag]) begin
          snap_live[clr_tag] = 1'b0;
          snap_busy_now[clr_tag] = 1'b1;
          snap_cnt[ops[id].hart]--;
        end
      end
    end
  endtask

  task automatic expect_eq(string what, longint unsigned got, longint unsigned exp);
    if (got != exp) fail($sformatf("%s is %h, expected %h", what, got, exp));
    else pass();
  endtask

  // Fields common to every port
  task automatic check_common(int id, string what, logic [15:0] mask, logic [7:0] prd, logic rd_we);
    expect_eq({what, " branch mask"}, mask, ops[id].mask);
    expect_eq({what, " destination write"}, rd_we, ops[id].rd_we);
    if (ops[id].rd_we) expect_eq({what, " destination"}, prd, ops[id].pdst);
  endtask

  task automatic check_ports();
    int id;
    int c2;
    logic [63:0] v;
    c2 = (cyc + HIST - 2) % HIST;

    // P0: ALU and multiplier
    if (p0_valid_o) begin
      id = lookup(int'(p0_hart_o), int'(p0_rob_id_o), 0, QA, "P0");
      if (id >= 0) begin
        n_issue[0]++;
        if (!(ops[id].cls == C_ALU || ops[id].cls == C_MUL)) fail($sformatf("P0: op %0d class %0d", id, ops[id].cls));
        expect_eq("P0 FU class", p0_fu_o, (ops[id].cls == C_MUL) ? FU_MUL : FU_ALU);
        expect_eq("P0 operation", p0_op_o, ops[id].opc);
        expect_eq("P0 word", p0_word_o, ops[id].word);
        expect_eq("P0 immediate", p0_imm_o, ops[id].imm);
        expect_eq("P0 use_imm", p0_use_imm_o, ops[id].use_imm);
        expect_eq("P0 PC", p0_pc_o, ops[id].pc);
        check_common(id, "P0", p0_br_mask_o, p0_prd_o, p0_rd_we_o);
        check_src(id, 0, p0_rs1_o, 1'b0, 1'b0, "P0 rs1");
        check_src(id, 1, p0_rs2_o, 1'b0, 1'b0, "P0 rs2");
        mark_seen(id, 0, 0, cyc - 2, 1'b0);
        if (ops[id].cls == C_MUL) begin
          h_ex_mul[cyc%HIST] = 1'b1;
        end else if (h_ex_mul[c2]) begin
          fail("P0: ALU micro-op selected while a multiply was in EX");
        end else begin
          pass();
        end
        if (alive(id, cyc)) begin
          v = mix(id, p0_rs1_o ^ {p0_rs2_o[62:0], 1'b1});
          ops[id].val = v;
          if (ops[id].cls == C_MUL) begin
            if (ops[id].rd_we) begin
              s_mulwk[(cyc+1)%HIST] = id;
              sched(1'b0, 0, cyc + 3, id, v, 1'b0);
            end
          end else if (ops[id].rd_we) begin
            wake(1'b0, ops[id].pdst, cyc - 1);
            sched(1'b0, 0, cyc + 1, id, v, 1'b0);
          end
        end
      end
    end

    // P1: branches
    if (p1_valid_o) begin
      id = lookup(int'(p1_hart_o), int'(p1_rob_id_o), 0, QA, "P1");
      if (id >= 0) begin
        n_issue[1]++;
        if (ops[id].cls != C_BRU) fail($sformatf("P1: op %0d class %0d", id, ops[id].cls));
        expect_eq("P1 operation", p1_op_o, ops[id].opc);
        expect_eq("P1 immediate", p1_imm_o, ops[id].imm);
        expect_eq("P1 PC", p1_pc_o, ops[id].pc);
        expect_eq("P1 RVC", p1_rvc_o, ops[id].rvc);
        expect_eq("P1 predicted taken", p1_pred_taken_o, ops[id].ptaken);
        expect_eq("P1 predicted target", p1_pred_target_o, ops[id].ptarget);
        expect_eq("P1 BPQ", p1_bpq_o, ops[id].bpq);
        expect_eq("P1 call", p1_call_o, ops[id].call);
        expect_eq("P1 return", p1_ret_o, ops[id].ret);
        expect_eq("P1 snapshot tag", p1_br_tag_o, ops[id].br_tag);
        check_common(id, "P1", p1_br_mask_o, p1_prd_o, p1_rd_we_o);
        check_src(id, 0, p1_rs1_o, 1'b0, 1'b0, "P1 rs1");
        check_src(id, 1, p1_rs2_o, 1'b0, 1'b0, "P1 rs2");
        mark_seen(id, 0, 1, cyc - 2, 1'b0);
        if (alive(id, cyc)) begin
          v = mix(id, 64'h1);
          ops[id].val = v;
          if (ops[id].rd_we) begin
            wake(1'b0, ops[id].pdst, cyc - 1);
            sched(1'b0, 1, cyc + 1, id, v, 1'b0);
          end
          s_res[(cyc+1)%HIST] = id;
          s_res_misp[(cyc+1)%HIST] = chance(80);
        end
      end
    end

    // P2: ALU and divider
    if (p2_valid_o) begin
      id = lookup(int'(p2_hart_o), int'(p2_rob_id_o), 0, QB, "P2");
      if (id >= 0) begin
        n_issue[2]++;
        if (!(ops[id].cls == C_ALU || ops[id].cls == C_DIV)) fail($sformatf("P2: op %0d class %0d", id, ops[id].cls));
        expect_eq("P2 FU class", p2_fu_o, (ops[id].cls == C_DIV) ? FU_DIV : FU_ALU);
        expect_eq("P2 operation", p2_op_o, ops[id].opc);
        expect_eq("P2 word", p2_word_o, ops[id].word);
        expect_eq("P2 immediate", p2_imm_o, ops[id].imm);
        expect_eq("P2 use_imm", p2_use_imm_o, ops[id].use_imm);
        expect_eq("P2 PC", p2_pc_o, ops[id].pc);
        check_common(id, "P2", p2_br_mask_o, p2_prd_o, p2_rd_we_o);
        check_src(id, 0, p2_rs1_o, 1'b0, 1'b0, "P2 rs1");
        check_src(id, 1, p2_rs2_o, 1'b0, 1'b0, "P2 rs2");
        mark_seen(id, 0, 2, cyc - 2, 1'b0);
        if (ops[id].cls == C_DIV) begin
          if (h_divbusy[c2] || h_ex_div[(cyc+HIST-1)%HIST] || h_ex_div[c2])
            fail("P2: divide selected against the divider rule");
          else pass();
          h_ex_div[cyc%HIST] = 1'b1;
        end else if (h_divreq[c2]) begin
          fail("P2: ALU micro-op selected in the divider's write slot");
        end else begin
          pass();
        end
        if (alive(id, cyc)) begin
          v = mix(id, p2_rs1_o ^ {p2_rs2_o[61:0], 2'b10});
          ops[id].val = v;
          if (ops[id].cls == C_DIV) begin
            int lat;
            lat = chance(500) ? 19 : 35;
            div_op = id;
            div_busy_until = cyc + lat - 4;
            s_divreq[(cyc+lat-3)%HIST] = 1'b1;
            if (ops[id].rd_we) begin
              s_divwk[(cyc+lat-2)%HIST] = id;
              sched(1'b0, 2, cyc + lat, id, v, 1'b0);
            end
          end else if (ops[id].rd_we) begin
            wake(1'b0, ops[id].pdst, cyc - 1);
            sched(1'b0, 2, cyc + 1, id, v, 1'b0);
          end
        end
      end
    end

    // P3: ALU, and head operations through its slot
    if (p3_valid_o && hx_valid_o) fail("P3 and a head operation in one cycle");
    if (p3_valid_o || hx_valid_o) begin
      id = lookup(p3_valid_o ? int'(p3_hart_o) : int'(hx_hart_o),
                  p3_valid_o ? int'(p3_rob_id_o) : int'(hx_rob_id_o), 0, QB, "P3");
      if (id >= 0) begin
        n_issue[3]++;
        if (hx_valid_o) begin
          n_hx++;
          if (ops[id].cls != C_HEAD) fail($sformatf("head operation port: op %0d class %0d", id, ops[id].cls));
          // Selected no earlier than the cycle after the ROB head first named it
          if (ops[id].head_at > cyc - 3)
            fail($sformatf("head operation op %0d selected in cycle %0d, head named it in cycle %0d",
                           id, cyc - 2, ops[id].head_at));
          else pass();
          foreach (active[k]) begin
            int a;
            a = active[k];
            if (a < id && ops[a].hart == ops[id].hart && !ops[a].complete && ops[a].kill_at > cyc)
              fail($sformatf("head operation op %0d issued before older op %0d completed", id, a));
          end
          expect_eq("head operation destination write", hx_rd_we_o, ops[id].rd_we);
          if (ops[id].rd_we) expect_eq("head operation destination", hx_prd_o, ops[id].pdst);
          check_src(id, 0, hx_rs1_o, 1'b0, 1'b0, "head rs1");
          check_src(id, 1, hx_rs2_o, 1'b0, 1'b0, "head rs2");
        end else begin
          if (ops[id].cls != C_ALU) fail($sformatf("P3: op %0d class %0d", id, ops[id].cls));
          expect_eq("P3 operation", p3_op_o, ops[id].opc);
          expect_eq("P3 word", p3_word_o, ops[id].word);
          expect_eq("P3 immediate", p3_imm_o, ops[id].imm);
          expect_eq("P3 use_imm", p3_use_imm_o, ops[id].use_imm);
          expect_eq("P3 PC", p3_pc_o, ops[id].pc);
          check_common(id, "P3", p3_br_mask_o, p3_prd_o, p3_rd_we_o);
          check_src(id, 0, p3_rs1_o, 1'b0, 1'b0, "P3 rs1");
          check_src(id, 1, p3_rs2_o, 1'b0, 1'b0, "P3 rs2");
        end
        mark_seen(id, 0, 3, cyc - 2, 1'b0);
        if (alive(id, cyc) && ops[id].rd_we) begin
          if (hx_valid_o) v = mix(id, hx_rs1_o ^ {hx_rs2_o[60:0], 3'b101});
          else v = mix(id, p3_rs1_o ^ {p3_rs2_o[60:0], 3'b101});
          ops[id].val = v;
          if (!hx_valid_o) wake(1'b0, ops[id].pdst, cyc - 1);
          sched(1'b0, 3, cyc + 1, id, v, hx_valid_o && ra_mode[ops[id].hart] && chance(500));
        end
      end
    end

    // P4 and P5: loads, store and AMO parts
    for (int p = 0; p < 2; p++) begin
      bit valid;
      int part;
      int kind;
      logic [63:0] src;
      bit src_inv;
      valid = (p == 0) ? p4_valid_o : p5_valid_o;
      if (!valid) continue;
      kind = (p == 0) ? 0 : int'(p5_kind_o);
      if (kind == 3) begin
        fail("P5: kind 3");
        continue;
      end
      part = (kind == 2) ? 1 : 0;
      id = (p == 0) ? lookup(int'(p4_hart_o), int'(p4_rob_id_o), 0, QM, "P4") :
          lookup(int'(p5_hart_o), int'(p5_rob_id_o), part, QM, "P5");
      if (id < 0) continue;
      n_issue[4+p]++;
      if ((p == 0) ? h_hold4[c2] : h_hold5[c2])
        fail($sformatf("P%0d: op %0d selected while the pipe's slot request was high", 4 + p, id));
      else pass();
      n_slot_checks++;
      if (p == 0) begin
        if (ops[id].cls != C_LOAD) fail($sformatf("P4: op %0d class %0d", id, ops[id].cls));
        expect_eq("P4 immediate", p4_imm_o, ops[id].imm);
        expect_eq("P4 LQ entry", p4_lq_idx_o, ops[id].lq);
        expect_eq("P4 branch mask", p4_br_mask_o, ops[id].mask);
        src = p4_rs1_o;
        src_inv = p4_src_inv_o;
      end else begin
        expect_eq("P5 kind", kind, (ops[id].cls == C_LOAD) ? 0 : part + 1);
        if (kind != 2) expect_eq("P5 immediate", p5_imm_o, ops[id].imm);
        expect_eq("P5 LQ entry", p5_lq_idx_o, ops[id].lq);
        if (ops[id].cls != C_LOAD) expect_eq("P5 SQ entry", p5_sq_idx_o, ops[id].sq);
        expect_eq("P5 branch mask", p5_br_mask_o, ops[id].mask);
        src = (kind == 2) ? p5_rs2_o : p5_rs1_o;
        src_inv = p5_src_inv_o;
      end
      check_src(id, part, src, src_inv, 1'b1, (p == 0) ? "P4 source" : "P5 source");
      mark_seen(id, part, 4 + p, cyc - 2, src_inv);
      if (alive(id, cyc) && part == 0 && ops[id].rd_we) begin
        ops[id].val = mix(id, src);
        if (ops[id].cls == C_LOAD) begin
          s_ld[p][cyc%HIST] = id;
        end else begin
          wr_t w;
          w.v = 1'b1;
          w.id = id;
          w.prd = ops[id].pdst;
          w.data = ops[id].val;
          w.inv = ops[id].sen[0] && src_inv;
          late_q[1].push_back(w);
          late_at[1].push_back(cyc + 5 + rnd_below(30));
        end
      end
    end

    // P6: FP unit
    if (p6_valid_o) begin
      id = lookup(int'(p6_hart_o), int'(p6_rob_id_o), 0, QF, "P6");
      if (id >= 0) begin
        n_issue[6]++;
        expect_eq("P6 FU class", p6_fu_o, (ops[id].cls == C_FDIV) ? FU_FDIV : FU_FPU);
        expect_eq("P6 operation", p6_op_o, ops[id].opc);
        expect_eq("P6 format", p6_fmt_o, ops[id].fmt);
        expect_eq("P6 rounding mode", p6_rm_o, ops[id].rm);
        expect_eq("P6 conversion", p6_cvt_o, ops[id].cvt);
        check_common(id, "P6", p6_br_mask_o, p6_prd_o, p6_rd_we_o);
        check_src(id, 0, p6_rs1_o, 1'b0, 1'b0, "P6 rs1");
        check_src(id, 1, p6_rs2_o, 1'b0, 1'b0, "P6 rs2");
        check_src(id, 2, p6_rs3_o, 1'b0, 1'b0, "P6 rs3");
        if (h_fdivreq[c2]) fail("P6: micro-op selected in the FP divider's write slot");
        else pass();
        if (ops[id].cls == C_FDIV) begin
          if (h_fdivbusy[c2] || h_ex_fdiv[(cyc+HIST-1)%HIST] || h_ex_fdiv[c2])
            fail("P6: FP divide selected against the divider rule");
          else pass();
          h_ex_fdiv[cyc%HIST] = 1'b1;
        end
        mark_seen(id, 0, 6, cyc - 2, 1'b0);
        if (alive(id, cyc)) begin
          v = mix(id, p6_rs1_o ^ {p6_rs2_o[62:0], 1'b0} ^ {p6_rs3_o[61:0], 2'b11});
          ops[id].val = v;
          if (ops[id].cls == C_FDIV) begin
            int lat;
            lat = 12 + rnd_below(22);
            fdiv_op = id;
            fdiv_busy_until = cyc + lat - 4;
            s_fdivreq[(cyc+lat-7)%HIST] = 1'b1;
            if (ops[id].rd_we) begin
              s_fdvwk[(cyc+lat-2)%HIST] = id;
              sched(1'b1, 0, cyc + lat, id, v, 1'b0);
            end
          end else if (ops[id].rd_we) begin
            s_fpwk[(cyc+3)%HIST] = id;
            sched(ops[id].rd_fp, ops[id].rd_fp ? 0 : 6, cyc + 5, id, v, 1'b0);
          end
        end
      end
    end
  endtask

  // Queue of a port
  function automatic int port_q(int port);
    return (port < 2) ? QA : (port < 4) ? QB : (port < 6) ? QM : QF;
  endfunction

  // Entry state that the DUT must have seen by grant cycle g: ready for certain, or INV
  function automatic bit sure_ready(int id, int part, int g, output bit inv);
    bit ready;
    ready = 1'b1;
    inv = 1'b0;
    for (int s = 0; s < 3; s++) begin
      int f;
      int p;
      if (!ops[id].sen[s] || !part_uses(id, part, s)) continue;
      f = file_of(ops[id].sfp[s]);
      p = ops[id].sp[s];
      if (f == 0 && p == 0) continue;
      if (pr_wake[f][p] > g) begin
        ready = 1'b0;
      end else if (pr_written[f][p] && pr_inv[f][p]) begin
        inv = 1'b1;
      end
    end
    return ready || inv;
  endfunction

  // No selection of cycles g-2 and g-1 can have been dropped unseen, so the divide rule is known
  function automatic bit div_rule_known(int g);
    for (int c = g - 2; c <= g; c++) begin
      if (h_cancel[c%HIST] || h_kill[c%HIST]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Divider state around cycle g, for a failure report
  function automatic void describe_div(int g, bit fp);
    string s;
    if (!show_last) return;
    s = "";
    for (int c = g - 4; c <= g + 2; c++) begin
      int ci;
      ci = c % HIST;
      s = {s, $sformatf(" [%0d busy %0d req %0d ex %0d cancel %0d kill %0d]", c,
                        fp ? h_fdivbusy[ci] : h_divbusy[ci], fp ? h_fdivreq[ci] : h_divreq[ci],
                        fp ? h_ex_fdiv[ci] : h_ex_div[ci], h_cancel[ci], h_kill[ci])};
    end
    $display("%s:   divider%s", tag, s);
  endfunction

  // A kill in cycles g to g+n may have dropped a grant of cycle g before it showed
  function automatic bit kill_within(int g, int n);
    for (int k = 0; k <= n; k++) if (h_kill[(g+k)%HIST]) return 1'b1;
    return 1'b0;
  endfunction

  // Oldest-first select: no older entry that was surely eligible is passed over, and no port
  // stays idle while one waits
  task automatic check_select(int g);
    int gi;
    gi = g % HIST;
    for (int port = 0; port < 7; port++) begin
      int y;
      int q;
      y = h_grant[gi][port];
      q = port_q(port);
      foreach (active[k]) begin
        int o;
        o = active[k];
        if (ops[o].q != q || ops[o].done_ds || ops[o].disp > g - 1 || ops[o].kill_at <= g) continue;
        for (int part = 0; part < ops[o].nparts; part++) begin
          bit inv;
          bit elig;
          int cls;
          // The first select of a queue may not leave an older entry it can take to the second
          if (ops[o].grant[part] < g) continue;
          if (ops[o].grant[part] == g && !((port % 2) == 0 && port < 6 && ops[o].gport[part] == port + 1))
            continue;
          // A kill soon after g may have hidden a grant in g
          if (ops[o].seen[part] == NEVER && ops[o].kill_at <= g + 8) continue;
          // The two parts of a store have no order between them
          if (y >= 0 && !(o < y)) continue;
          if (!sure_ready(o, part, g, inv)) continue;
          cls = ops[o].cls;
          case (port)
            0: elig = !inv && (cls == C_MUL || (cls == C_ALU && !h_ex_mul[gi]));
            1: elig = inv || cls == C_BRU;
            2:
            elig = !inv && ((cls == C_ALU && !h_divreq[gi]) ||
                            (cls == C_DIV && !h_divbusy[gi] && !h_ex_div[gi] && !h_ex_div[(g+1)%HIST] &&
                             div_rule_known(g)));
            3:
            elig = inv || cls == C_ALU || (cls == C_HEAD && ops[o].disp <= g - 2 &&
                h_headv[(g+HIST-1)%HIST][ops[o].hart] &&
                h_headid[(g+HIST-1)%HIST][ops[o].hart] == ops[o].rob);
            4: elig = cls == C_LOAD && !h_hold4[gi];
            5: elig = !h_hold5[gi];
            default:
            elig = !h_fdivreq[gi] && (inv || cls == C_FPU ||
                                      (cls == C_FDIV && !h_fdivbusy[gi] && !h_ex_fdiv[gi] &&
                                       !h_ex_fdiv[(g+1)%HIST] && div_rule_known(g)));
          endcase
          if (!elig) continue;
          if (y >= 0) begin
            fail($sformatf("port P%0d granted op %0d in cycle %0d over older ready op %0d part %0d",
                           port, y, g, o, part));
            describe(o);
            if (cls == C_DIV || cls == C_FDIV) describe_div(g, cls == C_FDIV);
          end else if (!h_cancel[gi] && !h_cancel[(g+1)%HIST] && !kill_within(g, 7)) begin
            fail($sformatf("port P%0d idle in cycle %0d while op %0d part %0d was ready", port, g,
                           o, part));
            describe(o);
            if (cls == C_DIV || cls == C_FDIV) describe_div(g, cls == C_FDIV);
          end
        end
      end
      if (y >= 0) n_old_checks++;
      else n_idle_checks++;
      pass();
      h_grant[gi][port] = -1;
    end
  endtask

  // Room: used counts lie between what was surely held and what may still be held
  task automatic check_room(int t);
    int ti;
    int lo[4][2];
    int hi[4][2];
    ti = t % HIST;
    for (int q = 0; q < 4; q++) begin
      lo[q][0] = 0;
      lo[q][1] = 0;
      hi[q][0] = 0;
      hi[q][1] = 0;
    end
    foreach (active[k]) begin
      int o;
      o = active[k];
      if (ops[o].q == QNONE || ops[o].done_ds || ops[o].disp > t - 1 || ops[o].kill_at <= t - 2)
        continue;
      for (int part = 0; part < ops[o].nparts; part++) begin
        // A killed entry that never showed may have left at a grant nobody saw
        if (ops[o].grant[part] > t - 2 && !(ops[o].kill_at != NEVER && ops[o].seen[part] == NEVER))
          lo[ops[o].q][ops[o].hart]++;
        if (ops[o].grant[part] > t - 3) hi[ops[o].q][ops[o].hart]++;
      end
    end
    for (int q = 0; q < 4; q++) begin
      int sum;
      sum = h_free[ti][q];
      for (int h = 0; h < H; h++) begin
        sum += h_used[ti][q][h];
        if (h_used[ti][q][h] < lo[q][h] || h_used[ti][q][h] > hi[q][h]) begin
          fail($sformatf("queue %0d hart %0d reports %0d used in cycle %0d, expected %0d to %0d",
                         q, h, h_used[ti][q][h], t, lo[q][h], hi[q][h]));
        end else begin
          pass();
        end
      end
      if (sum != qsize[q]) fail($sformatf("queue %0d: free and used add up to %0d", q, sum));
    end
  endtask

  int last_reset;

  task automatic step_c();
    // Control outputs are never unknown
    if ($isunknown({p0_valid_o, p1_valid_o, p2_valid_o, p3_valid_o, p4_valid_o, p5_valid_o, p6_valid_o,
                    hx_valid_o, iq_inv_valid_o, fq_inv_valid_o, brc_valid_o, wb_int_valid_o,
                    wb_fp_valid_o, iqa_free_o, iqb_free_o, iqm_free_o, iqf_free_o, iqa_used_o,
                    iqb_used_o, iqm_used_o, iqf_used_o}))
      fail("a control output is unknown");
    for (int p = 0; p < IWP; p++) e_int[p] = cur_int[p];
    for (int p = 0; p < FWP; p++) e_fp[p] = cur_fp[p];

    // INV completions and their register writes
    inv_done(0, iq_inv_valid_o[0], int'(iq_inv_hart_o[0+:HART_W]), int'(iq_inv_rob_id_o[0+:ROB_ID_W]));
    inv_done(1, iq_inv_valid_o[1], int'(iq_inv_hart_o[HART_W+:HART_W]),
             int'(iq_inv_rob_id_o[ROB_ID_W+:ROB_ID_W]));
    inv_done(2, fq_inv_valid_o, int'(fq_inv_hart_o), int'(fq_inv_rob_id_o));
    if (brc_valid_o && clr_tag != brc_tag_now) fail("INV branch resolution without an INV branch");

    // Register writes on every port
    for (int p = 0; p < IWP; p++) begin
      if (wb_int_valid_o[p] !== e_int[p].v) begin
        fail($sformatf("integer write port %0d valid %b, expected %b", p, wb_int_valid_o[p], e_int[p].v));
      end else if (e_int[p].v) begin
        expect_eq($sformatf("integer write port %0d register", p), wb_int_preg_o[p*8+:8], e_int[p].prd);
        expect_eq($sformatf("integer write port %0d INV", p), wb_int_inv_o[p], e_int[p].inv);
      end
    end
    for (int p = 0; p < FWP; p++) begin
      if (wb_fp_valid_o[p] !== e_fp[p].v) begin
        fail($sformatf("FP write port %0d valid %b, expected %b", p, wb_fp_valid_o[p], e_fp[p].v));
      end else if (e_fp[p].v) begin
        expect_eq($sformatf("FP write port %0d register", p), wb_fp_preg_o[p*8+:8], e_fp[p].prd);
        expect_eq($sformatf("FP write port %0d INV", p), wb_fp_inv_o[p], e_fp[p].inv);
      end
    end
    for (int f = 0; f < 2; f++) begin
      for (int p = 0; p < ((f == 0) ? IWP : FWP); p++) begin
        wr_t w;
        w = (f == 0) ? e_int[p] : e_fp[p];
        if (!w.v) continue;
        if (pr_prod[f][w.prd] != w.id) begin
          fail($sformatf("write of p%0d file %0d by op %0d, which does not own it", w.prd, f, w.id));
          continue;
        end
        pr_written[f][w.prd] = 1'b1;
        ops[w.id].wrote = 1'b1;
        pr_val[f][w.prd] = w.data;
        pr_inv[f][w.prd] = w.inv;
        pr_wb[f][w.prd] = cyc;
        wake(1'(f), w.prd, cyc);
        try_release(f, w.prd);
      end
    end

    // Issues
    check_ports();

    // Trace reads requested last cycle
    for (int t = 0; t < TN; t++) begin
      if (trc_pend[t]) begin
        expect_eq($sformatf("trace read %0d", t), rf_rd_data_o[t*64+:64], trc_exp[t]);
        n_trc++;
        trc_pend[t] = 1'b0;
      end
    end

    // Room, and the select checks once every grant of that cycle is known
    for (int q = 0; q < 4; q++) begin
      logic [CW-1:0] fr;
      logic [H*CW-1:0] us;
      case (q)
        0: begin
          fr = iqa_free_o;
          us = iqa_used_o;
        end
        1: begin
          fr = iqb_free_o;
          us = iqb_used_o;
        end
        2: begin
          fr = iqm_free_o;
          us = iqm_used_o;
        end
        default: begin
          fr = iqf_free_o;
          us = iqf_used_o;
        end
      endcase
      h_free[cyc%HIST][q] = int'(fr);
      if (fr == '0) n_full[q]++;
      for (int h = 0; h < H; h++) h_used[cyc%HIST][q][h] = int'(us[h*CW+:CW]);
    end
    if (cyc - last_reset > 12) begin
      check_room(cyc - 8);
      check_select(cyc - 8);
    end else begin
      for (int port = 0; port < 7; port++) h_grant[(cyc+HIST-8)%HIST][port] = -1;
    end
  endtask

  // Step D: rename's dispatch
  function automatic int pick_class(int id_hint);
    int r;
    r = rnd_below(1000);
    if (r < 320) return C_ALU;
    if (r < 390) return C_MUL;
    if (r < 510) return C_BRU;
    if (r < 535) return C_DIV;
    if (r < 560) return C_HEAD;
    if (r < 710) return C_LOAD;
    if (r < 790) return C_STORE;
    if (r < 810) return C_AMO;
    if (r < 970) return C_FPU;
    return C_FDIV;
  endfunction

  // Lanes of the group being built
  op_t lane[L];
  bit lane_inv_done[L];

  // Choose a source of one file: a recent result of the hart, an older lane, x0 or none
  task automatic pick_src(int h, int k, int s, bit fp, bit must);
    int r;
    int f;
    f = file_of(fp);
    lane[k].sfp[s] = fp;
    lane[k].sen[s] = 1'b1;
    r = rnd_below(1000);
    if (r < 650 && recent[h*2+f].size() > 0) begin
      int n;
      int pick;
      n = recent[h*2+f].size();
      pick = (chance(600) && n > 4) ? n - 1 - rnd_below(4) : rnd_below(n);
      lane[k].sp[s] = recent[h*2+f][pick];
      return;
    end
    if (r < 850) begin
      for (int j = k - 1; j >= 0; j--) begin
        if (lane[j].rd_we && lane[j].rd_fp == fp && chance(700)) begin
          lane[k].sp[s] = lane[j].pdst;
          return;
        end
      end
    end
    if (!fp && (must || chance(500))) begin
      lane[k].sp[s] = 0;
      return;
    end
    if (must && recent[h*2+f].size() > 0) begin
      lane[k].sp[s] = recent[h*2+f][rnd_below(recent[h*2+f].size())];
      return;
    end
    lane[k].sen[s] = 1'b0;
    lane[k].sp[s] = rnd_below(256);
  endtask

  function automatic logic [DU_W-1:0] build_uop(int k);
    logic [DU_W-1:0] u;
    logic [3:0] fu;
    u = '0;
    u[DU_INSN_LSB+:INSN_W] = 32'(rnd());
    case (lane[k].cls)
      C_ALU: fu = FU_ALU;
      C_MUL: fu = FU_MUL;
      C_BRU: fu = FU_BRU;
      C_DIV: fu = FU_DIV;
      C_HEAD: fu = (lane[k].opc[0]) ? FU_CSR : FU_SYS;
      C_LOAD: fu = FU_LOAD;
      C_STORE: fu = FU_STORE;
      C_AMO: fu = FU_AMO;
      C_FPU: fu = FU_FPU;
      default: fu = FU_FDIV;
    endcase
    u[DU_FU_LSB+:FU_W] = fu;
    u[DU_OP_LSB+:OP_W] = lane[k].opc;
    u[DU_WORD_BIT] = lane[k].word;
    u[DU_FMT_BIT] = lane[k].fmt;
    u[DU_RM_LSB+:DU_RM_W] = lane[k].rm;
    u[DU_CVT_LSB+:DU_CVT_W] = lane[k].cvt;
    u[DU_USE_IMM_BIT] = lane[k].use_imm;
    u[DU_IMM_LSB+:DU_IMM_W] = lane[k].imm;
    u[DU_RD_LSB+:AREG_W] = 5'(rnd());
    u[DU_RD_WE_BIT] = lane[k].rd_we;
    u[DU_RD_FP_BIT] = lane[k].rd_fp;
    u[DU_RS1_LSB+:AREG_W] = 5'(rnd());
    u[DU_RS1_EN_BIT] = lane[k].sen[0];
    u[DU_RS1_FP_BIT] = lane[k].sfp[0];
    u[DU_RS2_LSB+:AREG_W] = 5'(rnd());
    u[DU_RS2_EN_BIT] = lane[k].sen[1];
    u[DU_RS2_FP_BIT] = lane[k].sfp[1];
    u[DU_RS3_LSB+:AREG_W] = 5'(rnd());
    u[DU_RS3_EN_BIT] = lane[k].sen[2];
    u[DU_RVC_BIT] = lane[k].rvc;
    u[DU_PC_LSB+:PC_W] = lane[k].pc;
    u[DU_PRED_TAKEN_BIT] = lane[k].ptaken;
    u[DU_PRED_TARGET_LSB+:PC_W] = lane[k].ptarget;
    u[DU_BPQ_LSB+:BPQ_IDX_W] = lane[k].bpq;
    u[DU_CALL_BIT] = lane[k].call;
    u[DU_RET_BIT] = lane[k].ret;
    return u;
  endfunction

  int dispatch_rate;
  bit ds_killed;
  bit force_dispatch;

  function automatic int snap_free_now();
    int n;
    n = 0;
    for (int t = 0; t < 16; t++) if (!snap_live[t] && !snap_busy_now[t]) n++;
    return n;
  endfunction

  task automatic step_d();
    int h;
    int row;
    int n;
    int need[4];
    int nsnap;
    int npreg[2];
    bit [15:0] base_mask;
    int used_ab;
    int used_m;
    int used_f;

    ds_valid_i = '0;
    ds_iqa_i = '0;
    ds_iqb_i = '0;
    ds_iqm_i = '0;
    ds_iqf_i = '0;
    if (in_reset || cyc >= CYCLES || !(force_dispatch || chance(dispatch_rate))) return;
    h = rnd_below(H);
    // Mostly skip a hart that is killed now, as rename does, but sometimes dispatch into the kill
    ds_killed = ((kill_hart_mask >> h) & 1) != 0;
    if (ds_killed && !chance(300)) return;
    row = -1;
    for (int r0 = rnd_below(32), r = 0; r < 32; r++) begin
      if (!row_live[(r0+r)%32]) begin
        row = (r0 + r) % 32;
        break;
      end
    end
    if (row < 0) return;
    used_ab = int'(iqa_used_o[h*CW+:CW]) + int'(iqb_used_o[h*CW+:CW]);
    used_m = int'(iqm_used_o[h*CW+:CW]);
    used_f = int'(iqf_used_o[h*CW+:CW]);
    base_mask = '0;
    for (int t = 0; t < 16; t++) if (snap_live[t] && snap_hart[t] == h && t != clr_tag) base_mask[t] = 1'b1;
    if (misp_tag >= 0 && snap_hart[misp_tag] == h) base_mask[misp_tag] = 1'b1;
    // A correctly resolved bit in the dispatched masks must be cleared by the queue
    if (clr_tag >= 0 && snap_hart[clr_tag] == h && chance(300)) begin
      base_mask[clr_tag] = 1'b1;
      n_ds_cleared++;
    end
    for (int q = 0; q < 4; q++) need[q] = 0;
    nsnap = 0;
    npreg[0] = 0;
    npreg[1] = 0;
    n = 0;

    // Build lanes until one does not fit
    for (int k = 0; k < L; k++) begin
      int cls;
      int q;
      int nq;
      bit any_inv;
      bit chain_inv;
      if (k > 0 && chance(250)) break;
      cls = pick_class(k);
      lane[k].hart = h;
      lane[k].rob = row * 4 + k;
      lane[k].cls = cls;
      lane[k].disp = cyc;
      lane[k].kill_at = NEVER;
      lane[k].grant[0] = NEVER;
      lane[k].grant[1] = NEVER;
      lane[k].seen[0] = NEVER;
      lane[k].seen[1] = NEVER;
      lane[k].gport[0] = -1;
      lane[k].gport[1] = -1;
      lane[k].head_at = NEVER;
      lane[k].ld_out = 0;
      lane[k].inv_issue[0] = 1'b0;
      lane[k].inv_issue[1] = 1'b0;
      lane[k].br_tag = -1;
      lane[k].word = 1'(rnd());
      lane[k].use_imm = 1'(rnd());
      lane[k].fmt = 1'(rnd());
      lane[k].rvc = 1'(rnd());
      lane[k].ptaken = 1'(rnd());
      lane[k].call = 1'(rnd());
      lane[k].ret = 1'(rnd());
      lane[k].rm = 3'(rnd());
      lane[k].cvt = 2'(rnd());
      lane[k].imm = 32'(rnd());
      lane[k].pc = 41'(rnd());
      lane[k].ptarget = 41'(rnd());
      lane[k].bpq = 6'(rnd());
      lane[k].lq = 5'(rnd());
      lane[k].sq = 5'(rnd());
      lane[k].rd_we = 1'b0;
      lane[k].rd_fp = 1'b0;
      lane[k].pdst = 0;
      lane[k].done_ds = 1'b0;
      lane[k].complete = 1'b0;
      lane[k].complete_at = NEVER;
      lane[k].wrote = 1'b0;
      lane[k].val = 64'h0;
      lane[k].nparts = 1;
      for (int s = 0; s < 3; s++) begin
        lane[k].sen[s] = 1'b0;
        lane[k].sfp[s] = 1'b0;
        lane[k].sp[s] = rnd_below(256);
      end
      case (cls)
        C_ALU: begin
          lane[k].opc = 5'(rnd_below(12));
          lane[k].rd_we = chance(900);
          if (chance(900)) pick_src(h, k, 0, 1'b0, 1'b0);
          if (chance(600)) pick_src(h, k, 1, 1'b0, 1'b0);
          q = (chance(500)) ? QA : QB;
        end
        C_MUL: begin
          lane[k].opc = 5'(rnd_below(4));
          lane[k].rd_we = chance(950);
          pick_src(h, k, 0, 1'b0, 1'b1);
          pick_src(h, k, 1, 1'b0, 1'b1);
          q = QA;
        end
        C_DIV: begin
          lane[k].opc = 5'(rnd_below(4));
          lane[k].rd_we = chance(950);
          pick_src(h, k, 0, 1'b0, 1'b1);
          pick_src(h, k, 1, 1'b0, 1'b1);
          q = QB;
        end
        C_BRU: begin
          int r;
          r = rnd_below(10);
          lane[k].opc = (r < 6) ? 5'(r < 2 ? r : r + 2) : (r < 8) ? 5'd8 : 5'd9;
          if (lane[k].opc == 5'd8) begin
            lane[k].rd_we = chance(800);
          end else if (lane[k].opc == 5'd9) begin
            lane[k].rd_we = chance(700);
            pick_src(h, k, 0, 1'b0, 1'b1);
          end else begin
            pick_src(h, k, 0, 1'b0, 1'b1);
            pick_src(h, k, 1, 1'b0, 1'b1);
          end
          q = QA;
        end
        C_HEAD: begin
          lane[k].opc = 5'(rnd_below(8));
          if (lane[k].opc[0]) begin
            lane[k].rd_we = chance(700);
            if (chance(700)) pick_src(h, k, 0, 1'b0, 1'b0);
          end else if (chance(300)) begin
            pick_src(h, k, 0, 1'b0, 1'b0);
            pick_src(h, k, 1, 1'b0, 1'b0);
          end
          q = QB;
        end
        C_LOAD: begin
          lane[k].opc = 5'(rnd_below(8));
          lane[k].rd_we = 1'b1;
          lane[k].rd_fp = chance(300);
          pick_src(h, k, 0, 1'b0, 1'b1);
          q = QM;
        end
        C_STORE: begin
          lane[k].opc = 5'(rnd_below(4));
          pick_src(h, k, 0, 1'b0, 1'b1);
          pick_src(h, k, 1, chance(300), 1'b1);
          lane[k].nparts = 2;
          q = QM;
        end
        C_AMO: begin
          lane[k].opc = 5'(rnd_below(11));
          lane[k].rd_we = chance(800);
          pick_src(h, k, 0, 1'b0, 1'b1);
          if (lane[k].opc != 5'd0) pick_src(h, k, 1, 1'b0, 1'b1);
          lane[k].nparts = 2;
          q = QM;
        end
        C_FPU: begin
          int o;
          o = rnd_below(21);
          lane[k].opc = 5'(o);
          lane[k].rd_we = chance(950);
          lane[k].rd_fp = !(o == 12 || o == 13 || o == 14 || o == 15 || o == 16 || o == 19);
          pick_src(h, k, 0, !(o == 17 || o == 20), 1'b1);
          if (o <= 14) pick_src(h, k, 1, 1'b1, 1'b0);
          if (o <= 3) pick_src(h, k, 2, 1'b1, 1'b0);
          q = QF;
        end
        default: begin
          lane[k].opc = 5'(rnd_below(2));
          lane[k].rd_we = chance(950);
          lane[k].rd_fp = 1'b1;
          pick_src(h, k, 0, 1'b1, 1'b0);
          if (lane[k].opc == 5'd0) pick_src(h, k, 1, 1'b1, 1'b0);
          q = QF;
        end
      endcase
      lane[k].q = q;

      // A lane with an INV source mostly completes at dispatch, as rename does
      any_inv = 1'b0;
      chain_inv = 1'b0;
      for (int s = 0; s < 3; s++) begin
        int f;
        int p;
        if (!lane[k].sen[s]) continue;
        f = file_of(lane[k].sfp[s]);
        p = lane[k].sp[s];
        for (int j = 0; j < k; j++) begin
          if (lane[j].rd_we && lane[j].rd_fp == lane[k].sfp[s] && lane[j].pdst == p &&
              lane_inv_done[j])
            chain_inv = 1'b1;
        end
        if (!(f == 0 && p == 0) && pr_written[f][p] && pr_inv[f][p]) any_inv = 1'b1;
      end
      lane_inv_done[k] = chain_inv || (any_inv && chance(750));
      if (chain_inv) any_inv = 1'b1;
      if (lane_inv_done[k]) begin
        lane[k].done_ds = 1'b1;
        lane[k].q = QNONE;
      end

      // Resources of the lane
      nq = (lane[k].done_ds) ? 0 : (lane[k].nparts);
      if (!lane[k].done_ds) need[lane[k].q] += nq;
      if (cls == C_BRU && !lane[k].done_ds) nsnap++;
      if (lane[k].rd_we) npreg[file_of(lane[k].rd_fp)]++;
      if (need[QA] > int'(iqa_free_o) || need[QB] > int'(iqb_free_o) ||
          need[QM] > int'(iqm_free_o) || need[QF] > int'(iqf_free_o) ||
          (used_ab != 0 && used_ab + need[QA] + need[QB] > cap_ab[h]) ||
          (used_m != 0 && used_m + need[QM] > cap_m[h]) ||
          (used_f != 0 && used_f + need[QF] > cap_f[h]) ||
          nsnap > 2 || snap_cnt[h] + nsnap > snap_cap || nsnap > snap_free_now() ||
          npreg[0] > free_q[0].size() || npreg[1] > free_q[1].size()) begin
        break;
      end
      if (lane[k].rd_we) begin
        lane[k].pdst = free_q[file_of(lane[k].rd_fp)][npreg[file_of(lane[k].rd_fp)]-1];
      end
      n = k + 1;
    end
    if (n == 0) return;

    // Commit the group
    row_live[row] = 1'b1;
    row_left[row] = 0;
    ds_hart_i = 1'(h);
    ds_rob_row_i = 5'(row);
    for (int k = 0; k < n; k++) begin
      int id;
      int f;
      id = next_id++;
      if (lane[k].rd_we) begin
        f = file_of(lane[k].rd_fp);
        void'(free_q[f].pop_front());
        pr_prod[f][lane[k].pdst] = id;
        pr_busy[f][lane[k].pdst] = 1'b1;
        pr_written[f][lane[k].pdst] = 1'b0;
        pr_inv[f][lane[k].pdst] = 1'b0;
        pr_wb[f][lane[k].pdst] = NEVER;
        pr_wake[f][lane[k].pdst] = NEVER;
        pr_cons[f][lane[k].pdst] = 0;
      end
      lane[k].mask = base_mask;
      for (int j = 0; j < k; j++) begin
        if (lane[j].br_tag >= 0) lane[k].mask[lane[j].br_tag] = 1'b1;
      end
      if (lane[k].cls == C_BRU && !lane[k].done_ds) begin
        for (int t = 0; t < 16; t++) begin
          if (!snap_live[t] && !snap_busy_now[t]) begin
            lane[k].br_tag = t;
            snap_live[t] = 1'b1;
            snap_op[t] = next_id - 1;
            snap_hart[t] = h;
            snap_cnt[h]++;
            break;
          end
        end
      end

      // Sources as rename sends them
      for (int s = 0; s < 3; s++) begin
        int sf;
        int sp;
        bit rdy;
        bit inv;
        sf = file_of(lane[k].sfp[s]);
        sp = lane[k].sp[s];
        rdy = 1'b1;
        inv = 1'b0;
        if (lane[k].sen[s] && !(sf == 0 && sp == 0)) begin
          rdy = pr_written[sf][sp];
          inv = pr_written[sf][sp] && pr_inv[sf][sp];
          if (!lane[k].done_ds) begin
            for (int part = 0; part < lane[k].nparts; part++) begin
              if ((lane[k].q == QM) ? (part == s) : 1'b1) pr_cons[sf][sp]++;
            end
          end
        end
        ds_psrc_i[(k*O+s)*8+:8] = 8'(sp);
        ds_src_ready_i[k*O+s] = rdy;
        ds_src_inv_i[k*O+s] = inv;
      end

      // A lane that completes INV at dispatch sets its destination INV and ready
      if (lane[k].done_ds) begin
        lane[k].complete = 1'b1;
        lane[k].complete_at = cyc;
        if (lane[k].rd_we) begin
          f = file_of(lane[k].rd_fp);
          pr_written[f][lane[k].pdst] = 1'b1;
          pr_inv[f][lane[k].pdst] = 1'b1;
          pr_wb[f][lane[k].pdst] = cyc;
        end
      end else begin
        row_left[row]++;
      end

      ds_valid_i[k] = 1'b1;
      ds_uop_i[k*DU_W+:DU_W] = build_uop(k);
      ds_mask_i[k*16+:16] = lane[k].mask;
      ds_br_tag_i[k*4+:4] = (lane[k].br_tag >= 0) ? 4'(lane[k].br_tag) : 4'(rnd());
      ds_pdst_we_i[k] = lane[k].rd_we;
      ds_pdst_i[k*8+:8] = lane[k].rd_we ? 8'(lane[k].pdst) : 8'(rnd());
      ds_iqa_i[k] = lane[k].q == QA;
      ds_iqb_i[k] = lane[k].q == QB;
      ds_iqm_i[k] = lane[k].q == QM;
      ds_iqf_i[k] = lane[k].q == QF;
      ds_lq_idx_i[k*5+:5] = lane[k].lq;
      ds_sq_idx_i[k*5+:5] = lane[k].sq;
      ops[id] = lane[k];
      active.push_back(id);
      if (!lane[k].done_ds) begin
        for (int part = 0; part < lane[k].nparts; part++) key_map[okey(h, lane[k].rob, part)] = id;
      end
    end
    if (row_left[row] == 0) row_live[row] = 1'b0;

    // New results join the source lists only after every lane took its sources
    for (int k = 0; k < n; k++) begin
      if (lane[k].rd_we) list_push(h, file_of(lane[k].rd_fp), lane[k].pdst);
    end

    // Lanes dispatched into a kill of this cycle
    if (ds_killed) begin
      n_ds_killed++;
      if (flush_now && flush_h == h) kill_ops(1'b0, 0, h);
      if (misp_tag >= 0 && snap_hart[misp_tag] == h) kill_ops(1'b1, misp_tag, 0);
    end
  endtask

  // Trace read requests for next cycle
  task automatic drive_trace();
    for (int t = 0; t < TN; t++) begin
      rf_rd_valid_i[t] = 1'b0;
      rf_rd_fp_i[t] = 1'(rnd());
      rf_rd_preg_i[t*8+:8] = 8'(rnd());
      if (!in_reset && chance(300)) begin
        int f;
        int p;
        f = rnd_below(2);
        p = rnd_below(f ? PREG_FP_N : PREG_INT_N);
        if (pr_busy[f][p] && pr_written[f][p] && !pr_inv[f][p] && pr_wb[f][p] < cyc) begin
          rf_rd_valid_i[t] = 1'b1;
          rf_rd_fp_i[t] = 1'(f);
          rf_rd_preg_i[t*8+:8] = 8'(p);
          trc_pend[t] = 1'b1;
          trc_exp[t] = pr_val[f][p];
        end
      end
    end
  endtask

  // End of the cycle: cleared mask bits and retired operations
  task automatic step_end();
    for (int t = 0; t < 16; t++) snap_busy_now[t] = 1'b0;
    if (clr_tag >= 0) begin
      foreach (active[k]) ops[active[k]].mask[clr_tag] = 1'b0;
    end
    while (active.size() > 0) begin
      int id;
      id = active[0];
      if (ops[id].complete_at == NEVER || ops[id].complete_at > cyc - 40) break;
      if (ops[id].kill_at == NEVER && ops[id].rd_we && !ops[id].wrote && !ops[id].done_ds) break;
      void'(active.pop_front());
      if (!ops[id].done_ds) begin
        for (int part = 0; part < ops[id].nparts; part++) begin
          if (key_map.exists(okey(ops[id].hart, ops[id].rob, part)) &&
              key_map[okey(ops[id].hart, ops[id].rob, part)] == id)
            key_map.delete(okey(ops[id].hart, ops[id].rob, part));
        end
      end
      ops.delete(id);
    end
  endtask

  // Run
  task automatic pending_count(output int n);
    n = 0;
    foreach (active[k]) begin
      if (!ops[active[k]].complete && ops[active[k]].kill_at == NEVER) n++;
    end
  endtask

  // Every control output is idle and the queues are empty
  task automatic check_reset_outputs(string when);
    logic [23:0] v;
    v = {p0_valid_o, p1_valid_o, p2_valid_o, p3_valid_o, p4_valid_o, p5_valid_o, p6_valid_o,
         hx_valid_o, iq_inv_valid_o, fq_inv_valid_o, brc_valid_o, wb_int_valid_o, wb_fp_valid_o};
    if (v !== '0) fail($sformatf("%s: valid outputs %b", when, v));
    else pass();
    if (iqa_free_o !== CW'(20) || iqb_free_o !== CW'(20) || iqm_free_o !== CW'(24) || iqf_free_o !== CW'(20))
      fail($sformatf("%s: free counts %0d %0d %0d %0d", when, iqa_free_o, iqb_free_o, iqm_free_o,
                     iqf_free_o));
    else pass();
    if (iqa_used_o !== '0 || iqb_used_o !== '0 || iqm_used_o !== '0 || iqf_used_o !== '0)
      fail($sformatf("%s: used counts not zero", when));
    else pass();
  endtask

  task automatic do_reset(int len);
    in_reset = 1'b1;
    drive_idle();
    rst_ni = 1'b0;
    #1;
    check_reset_outputs("in reset");
    repeat (len) begin
      @(posedge clk_i);
      #1;
      check_reset_outputs("in reset");
    end
    rst_ni = 1'b1;
    model_reset();
    last_reset = cyc;
    in_reset = 1'b0;
    #1;
    check_reset_outputs("first cycle after reset");

    // Dispatch a group in the first cycle after reset
    force_dispatch = 1'b1;
    step_d();
    force_dispatch = 1'b0;
    drive_trace();
    step_end();
    cyc++;
  endtask

  // Read every register of both files through the trace ports
  task automatic sweep_files(output logic [XLEN-1:0] int_file[PREG_INT_N],
                             output logic [XLEN-1:0] fp_file[PREG_FP_N]);
    for (int base = 0; base < PREG_INT_N + PREG_FP_N; base += TN) begin
      for (int t = 0; t < TN; t++) begin
        int r;
        r = base + t;
        rf_rd_valid_i[t] = (r < PREG_INT_N + PREG_FP_N);
        rf_rd_fp_i[t] = (r >= PREG_INT_N);
        rf_rd_preg_i[t*PREG_W+:PREG_W] = PREG_W'((r >= PREG_INT_N) ? r - PREG_INT_N : r);
      end

      // Take the values of the requests just registered
      @(posedge clk_i);
      #1;
      for (int t = 0; t < TN; t++) begin
        int p;
        p = int'(rf_rd_preg_i[t*PREG_W+:PREG_W]);
        if (!rf_rd_valid_i[t]) continue;
        if (rf_rd_fp_i[t]) fp_file[p] = rf_rd_data_o[t*XLEN+:XLEN];
        else int_file[p] = rf_rd_data_o[t*XLEN+:XLEN];
      end
    end
    rf_rd_valid_i = '0;
  endtask

  // Fill the write-back payloads with noise while every valid stays low
  task automatic drive_idle_noise();
    drive_idle();
    {p0_wb_prd_i, p1_wb_prd_i, p2_wb_prd_i, p3_wb_prd_i} = 32'(rnd());
    {p0_wb_data_i, p1_wb_data_i} = {rnd(), rnd()};
    {p2_wb_data_i, p3_wb_data_i} = {rnd(), rnd()};
    {hx_wb_prd_i, ld4_wb_prd_i, ld5_wb_prd_i, p6_fp_wb_prd_i, p6_int_wb_prd_i} = 40'(rnd());
    {hx_wb_data_i, ld4_wb_data_i} = {rnd(), rnd()};
    {ld5_wb_data_i, p6_fp_wb_data_i} = {rnd(), rnd()};
    p6_int_wb_data_i = rnd();
    {hx_wb_inv_i, ld4_wb_fp_i, ld4_wb_inv_i, ld5_wb_fp_i, ld5_wb_inv_i} = 5'(rnd());
    {mul_wkup_prd_i, div_wkup_prd_i, pipe_wkup_prd_i, fdiv_wkup_prd_i} = 32'(rnd());
  endtask

  // Idle cycle: no write port may be active, because no micro-op is in flight
  task automatic idle_cycle_check(string when);
    drive_idle_noise();
    @(posedge clk_i);
    #1;
    if ({wb_int_valid_o, wb_fp_valid_o, iq_inv_valid_o, fq_inv_valid_o, brc_valid_o} !== '0)
      fail($sformatf("%s: write %b %b or INV completion %b %b %b with no micro-op in flight", when,
                     wb_int_valid_o, wb_fp_valid_o, iq_inv_valid_o, fq_inv_valid_o, brc_valid_o));
    else pass();
  endtask

  // Reset of an idle unit: the files are not reset, and nothing writes them in or after reset
  task automatic check_files_hold(int len);
    logic [XLEN-1:0] int_before[PREG_INT_N];
    logic [XLEN-1:0] fp_before[PREG_FP_N];
    logic [XLEN-1:0] int_after[PREG_INT_N];
    logic [XLEN-1:0] fp_after[PREG_FP_N];
    int changed;
    $display("%s: cycle %0d, files across a reset of the idle unit", tag, cyc);
    drive_idle();
    sweep_files(int_before, fp_before);

    // Hold reset with noise on the write-back payloads
    in_reset = 1'b1;
    rst_ni = 1'b0;
    repeat (len) idle_cycle_check("in reset");
    rst_ni = 1'b1;
    in_reset = 1'b0;

    // Watch the first cycles after reset, then read both files back
    for (int k = 0; k < 8; k++) idle_cycle_check($sformatf("cycle %0d after reset", k + 1));
    drive_idle();
    sweep_files(int_after, fp_after);
    changed = 0;
    for (int p = 0; p < PREG_INT_N; p++) begin
      if (int_after[p] !== int_before[p]) begin
        if (changed++ < 4)
          fail($sformatf("integer register p%0d changed across reset from %h to %h", p, int_before[p],
                         int_after[p]));
      end else pass();
    end
    for (int p = 0; p < PREG_FP_N; p++) begin
      if (fp_after[p] !== fp_before[p]) begin
        if (changed++ < 4)
          fail($sformatf("FP register p%0d changed across reset from %h to %h", p, fp_before[p],
                         fp_after[p]));
      end else pass();
    end
    if (changed > 4) fail($sformatf("%0d registers changed across reset in all", changed));
    if (int_before[0] !== '0) fail($sformatf("integer register p0 reads %h", int_before[0]));
    model_reset();
    last_reset = cyc;
  endtask

  // Report what never issued after the drain
  task automatic report_stuck(int pend);
    if (pend == 0) return;
    fail($sformatf("%0d micro-ops never issued", pend));
    foreach (active[k]) begin
      int a;
      a = active[k];
      if (!ops[a].complete && ops[a].kill_at == NEVER && pend-- > 0 && pend > -4) begin
        $display("%s: stuck op %0d class %0d queue %0d hart %0d srcs %0d/%0d %0d/%0d %0d/%0d", tag,
                 a, ops[a].cls, ops[a].q, ops[a].hart, ops[a].sp[0], ops[a].sen[0], ops[a].sp[1],
                 ops[a].sen[1], ops[a].sp[2], ops[a].sen[2]);
      end
    end
  endtask

  task automatic one_cycle();
    @(posedge clk_i);
    #1;
    step_a();
    #1;
    step_b();
    #1;
    step_c();
    step_d();
    drive_trace();
    step_end();
    cyc++;
  endtask

  initial begin
    longint unsigned seed;
    int pend;
    int reset_at;
    int reset_len;
    int idle;
    int issued_before;
    int stage;
    int left;
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    tag = (H == 2) ? "jc_iq_bench smt2" : "jc_iq_bench st1";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed + 64'(SEED_SALT) * 64'h1_0000) * 64'h2545_f491_4f6c_dd1d + 64'h1234_5678;
    void'(rnd());
    errors = 0;
    checks = 0;
    for (int p = 0; p < 7; p++) n_issue[p] = 0;
    for (int q = 0; q < 4; q++) n_full[q] = 0;
    for (int l = 0; l < 3; l++) n_inv[l] = 0;
    {n_brc, n_hx, n_cancel, n_late, n_misp, n_flush, n_killed, n_b2b, n_l2u} = '0;
    {n_exbyp, n_rrbyp, n_old_checks, n_idle_checks, n_trc, n_inv_load, n_shadow2} = '0;
    {n_inv_e4, n_ds_killed, n_ds_cleared, n_slot_checks, n_resets} = '0;
    {n_kill_queue, n_kill_ex, n_kill_load, n_kill_div, n_val_e4} = '0;
    cyc = 0;
    next_id = 0;
    in_reset = 1'b1;
    force_dispatch = 1'b0;
    snap_cap = (H == 2) ? 12 : 16;
    for (int h = 0; h < 2; h++) begin
      cap_ab[h] = (H == 2) ? 14 + rnd_below(20) : 40;
      cap_m[h] = (H == 2) ? 10 + rnd_below(12) : 24;
      cap_f[h] = (H == 2) ? 8 + rnd_below(10) : 20;
      ra_mode[h] = 1'b0;
    end
    dispatch_rate = 900;
    $display("%s: NUM_HARTS=%0d, %0d cycles, seed %0d", tag, H, CYCLES, seed);
    drive_idle();
    rst_ni = 1'b1;
    #2;
    model_reset();
    reset_at = 0;
    reset_len = 3;
    idle = 0;
    issued_before = 0;
    stage = TRAFFIC;
    left = 0;

    // Traffic with a reset at its start and one in its middle, then a drain and twelve quiet
    // cycles. Every cycle and reset is made at one call site, so that Verilator copies the large
    // steps of a cycle into its model once.
    forever begin
      int issued_now;
      if (stage == TRAFFIC && (cyc >= CYCLES || idle > 1500 || errors > 2000)) begin
        if (idle > 1500) fail("no micro-op issued for 1,500 cycles");
        stage = DRAIN;
        left = 3000;
      end
      if (stage == DRAIN) begin
        pending_count(pend);
        if (pend == 0 || left == 0) begin
          report_stuck(pend);
          stage = QUIET;
          left = 12;
        end
        left--;
      end else if (stage == QUIET) begin
        if (left == 0) break;
        left--;
      end
      if (stage == TRAFFIC && cyc % 500 == 0 && cyc != 0) begin
        for (int h = 0; h < H; h++) ra_mode[h] = chance(400);
        dispatch_rate = chance(300) ? 500 : 900;
      end
      if (stage == TRAFFIC && cyc == reset_at) begin
        if (cyc != 0) begin
          $display("%s: cycle %0d, reset in mid-traffic", tag, cyc);
          n_resets++;
        end
        do_reset(reset_len);
        if (reset_at == 0) begin
          reset_at = CYCLES / 2 + rnd_below(200);
          reset_len = 2 + rnd_below(3);
        end
      end
      one_cycle();
      if (stage == TRAFFIC) begin
        issued_now = 0;
        for (int p = 0; p < 7; p++) issued_now += n_issue[p];
        issued_now += n_inv[0] + n_inv[1] + n_inv[2];
        if (issued_now != issued_before) idle = 0;
        else idle++;
        issued_before = issued_now;
        if (cyc % 2000 == 0) begin
          $display("%s: cycle %0d, %0d micro-ops dispatched, %0d checks, %0d errors", tag, cyc,
                   next_id, checks, errors);
        end
      end
    end
    if (iqa_free_o != 6'd20 || iqb_free_o != 6'd20 || iqm_free_o != 6'd24 || iqf_free_o != 6'd20)
      fail("queues not empty after the drain");
    else pass();
    check_files_hold(2 + rnd_below(3));

    // Scenarios that must have occurred
    for (int p = 0; p < 7; p++) if (n_issue[p] == 0) fail($sformatf("nothing issued on P%0d", p));
    if (n_inv[0] == 0 || n_inv[1] == 0 || n_inv[2] == 0) fail("an INV completion path never ran");
    if (n_brc == 0) fail("no INV branch resolved");
    if (n_hx == 0) fail("no head operation issued");
    if (n_cancel == 0 || n_late == 0) fail("no load was cancelled and written back late");
    if (n_shadow2 == 0) fail("no cancelled load had a dependent of a dependent waiting");
    if (n_full[0] + n_full[1] + n_full[2] + n_full[3] == 0) fail("no queue was ever full");
    if (n_inv_load == 0 || n_inv_e4 == 0 || n_val_e4 == 0)
      fail("no load issued INV, or no value or INV written in E+4 after a cancel");
    if (n_misp == 0 || n_flush == 0) fail("no mispredict or no flush");
    if (n_ds_killed == 0 || n_ds_cleared == 0) fail("no dispatch into a kill or a resolved bit");
    if (n_kill_queue == 0 || n_kill_ex == 0 || n_kill_load == 0 || n_kill_div == 0)
      fail("a kill never met a queued micro-op, one in EX, a load in flight or a divide");
    if (n_b2b == 0) fail("no back-to-back dependent issue");
    if (n_l2u == 0) fail("no dependent issued four cycles after its load");
    if (n_exbyp == 0 || n_rrbyp == 0) fail("a bypass level was never used");
    if (n_trc == 0) fail("no trace read");
    if (n_resets == 0) fail("no reset in mid-traffic");
    $display("%s: issued P0..P6 %0d %0d %0d %0d %0d %0d %0d, INV %0d %0d %0d, INV branches %0d", tag,
             n_issue[0], n_issue[1], n_issue[2], n_issue[3], n_issue[4], n_issue[5], n_issue[6],
             n_inv[0], n_inv[1], n_inv[2], n_brc);
    $display("%s: head ops %0d, load cancels %0d, late writes %0d, loads issued INV %0d, E+4 writes after a cancel %0d and INV %0d", tag,
             n_hx, n_cancel, n_late, n_inv_load, n_val_e4, n_inv_e4);
    $display("%s: mispredicts %0d, flushes %0d, killed %0d, dispatched into a kill %0d, cleared bits at dispatch %0d",
             tag, n_misp, n_flush, n_killed, n_ds_killed, n_ds_cleared);
    $display("%s: killed before issue %0d, in EX %0d, loads in flight %0d, divides %0d", tag,
             n_kill_queue, n_kill_ex, n_kill_load, n_kill_div);
    $display("%s: back-to-back %0d, load-to-use 4 %0d, EX bypass %0d, RR bypass %0d, trace reads %0d", tag,
             n_b2b, n_l2u, n_exbyp, n_rrbyp, n_trc);
    $display("%s: cycles full A %0d, B %0d, memory %0d, FP %0d, cancels with a two-deep shadow %0d", tag,
             n_full[0], n_full[1], n_full[2], n_full[3], n_shadow2);
    $display("%s: select checks %0d, idle checks %0d, slot request checks %0d", tag, n_old_checks,
             n_idle_checks, n_slot_checks);
    foreach (kind_count[k]) $display("%s: %0d failures: %s", tag, kind_count[k], k);
    $display("%s: %0d passed, %0d failed", tag, checks, errors);
    passed_o = checks;
    failed_o = errors;
    done_o = 1'b1;
  end

endmodule
