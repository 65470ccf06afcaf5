// Issue queues, register files and bypass network

module jc_iq #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    ds_hart_i,
    ds_rob_row_i,
    ds_valid_i,
    ds_uop_i,
    ds_mask_i,
    ds_br_tag_i,
    ds_pdst_we_i,
    ds_pdst_i,
    ds_psrc_i,
    ds_src_ready_i,
    ds_src_inv_i,
    ds_iqa_i,
    ds_iqb_i,
    ds_iqm_i,
    ds_iqf_i,
    ds_lq_idx_i,
    ds_sq_idx_i,
    iqa_free_o,
    iqb_free_o,
    iqm_free_o,
    iqf_free_o,
    iqa_used_o,
    iqb_used_o,
    iqm_used_o,
    iqf_used_o,
    head_valid_i,
    head_id_i,
    p0_valid_o,
    p0_fu_o,
    p0_op_o,
    p0_word_o,
    p0_rs1_o,
    p0_rs2_o,
    p0_imm_o,
    p0_use_imm_o,
    p0_pc_o,
    p0_prd_o,
    p0_rd_we_o,
    p0_rob_id_o,
    p0_hart_o,
    p0_br_mask_o,
    p1_valid_o,
    p1_op_o,
    p1_rs1_o,
    p1_rs2_o,
    p1_imm_o,
    p1_pc_o,
    p1_rvc_o,
    p1_pred_taken_o,
    p1_pred_target_o,
    p1_bpq_o,
    p1_call_o,
    p1_ret_o,
    p1_prd_o,
    p1_rd_we_o,
    p1_rob_id_o,
    p1_hart_o,
    p1_br_mask_o,
    p1_br_tag_o,
    p2_valid_o,
    p2_fu_o,
    p2_op_o,
    p2_word_o,
    p2_rs1_o,
    p2_rs2_o,
    p2_imm_o,
    p2_use_imm_o,
    p2_pc_o,
    p2_prd_o,
    p2_rd_we_o,
    p2_rob_id_o,
    p2_hart_o,
    p2_br_mask_o,
    p3_valid_o,
    p3_op_o,
    p3_word_o,
    p3_rs1_o,
    p3_rs2_o,
    p3_imm_o,
    p3_use_imm_o,
    p3_pc_o,
    p3_prd_o,
    p3_rd_we_o,
    p3_rob_id_o,
    p3_hart_o,
    p3_br_mask_o,
    p0_wb_valid_i,
    p0_wb_prd_i,
    p0_wb_data_i,
    p1_wb_valid_i,
    p1_wb_prd_i,
    p1_wb_data_i,
    p2_wb_valid_i,
    p2_wb_prd_i,
    p2_wb_data_i,
    p3_wb_valid_i,
    p3_wb_prd_i,
    p3_wb_data_i,
    mul_wkup_valid_i,
    mul_wkup_prd_i,
    div_busy_i,
    div_wb_req_i,
    div_wkup_valid_i,
    div_wkup_prd_i,
    hx_valid_o,
    hx_hart_o,
    hx_rob_id_o,
    hx_rd_we_o,
    hx_prd_o,
    hx_rs1_o,
    hx_rs2_o,
    hx_wb_valid_i,
    hx_wb_prd_i,
    hx_wb_data_i,
    hx_wb_inv_i,
    iq_inv_valid_o,
    iq_inv_hart_o,
    iq_inv_rob_id_o,
    fq_inv_valid_o,
    fq_inv_hart_o,
    fq_inv_rob_id_o,
    brc_valid_o,
    brc_tag_o,
    p4_valid_o,
    p4_rs1_o,
    p4_src_inv_o,
    p4_imm_o,
    p4_lq_idx_o,
    p4_rob_id_o,
    p4_hart_o,
    p4_br_mask_o,
    p5_valid_o,
    p5_kind_o,
    p5_rs1_o,
    p5_rs2_o,
    p5_src_inv_o,
    p5_imm_o,
    p5_lq_idx_o,
    p5_sq_idx_o,
    p5_rob_id_o,
    p5_hart_o,
    p5_br_mask_o,
    lsu_slot_req_i,
    ld_cancel_i,
    ld4_wb_valid_i,
    ld4_wb_fp_i,
    ld4_wb_prd_i,
    ld4_wb_data_i,
    ld4_wb_inv_i,
    ld5_wb_valid_i,
    ld5_wb_fp_i,
    ld5_wb_prd_i,
    ld5_wb_data_i,
    ld5_wb_inv_i,
    p6_valid_o,
    p6_fu_o,
    p6_op_o,
    p6_fmt_o,
    p6_rm_o,
    p6_cvt_o,
    p6_rs1_o,
    p6_rs2_o,
    p6_rs3_o,
    p6_prd_o,
    p6_rd_we_o,
    p6_rob_id_o,
    p6_hart_o,
    p6_br_mask_o,
    p6_fp_wb_valid_i,
    p6_fp_wb_prd_i,
    p6_fp_wb_data_i,
    p6_int_wb_valid_i,
    p6_int_wb_prd_i,
    p6_int_wb_data_i,
    pipe_fp_wkup_valid_i,
    pipe_int_wkup_valid_i,
    pipe_wkup_prd_i,
    fdiv_busy_i,
    fdiv_wb_req_i,
    fdiv_wkup_valid_i,
    fdiv_wkup_prd_i,
    wb_int_valid_o,
    wb_int_preg_o,
    wb_int_inv_o,
    wb_fp_valid_o,
    wb_fp_preg_o,
    wb_fp_inv_o,
    rf_rd_valid_i,
    rf_rd_fp_i,
    rf_rd_preg_i,
    rf_rd_data_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_iq_defs.vh"

  localparam H = NUM_HARTS;
  localparam L = IQ_LANES;
  localparam O = IQ_OPNDS;
  localparam KW = IQ_KIND_W;
  localparam DW = IQ_DEP_W;
  localparam NB = IQ_BC_N;
  localparam CW = IQ_CNT_W;
  localparam MW = IQ_MEM_WR;
  localparam IWP = IQ_INT_WP;
  localparam FWP = IQ_FP_WP;
  localparam TN = IQ_TRC_N;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Dispatch from rename
  input wire [HART_W-1:0] ds_hart_i;
  input wire [ROB_ROW_W-1:0] ds_rob_row_i;
  input wire [L-1:0] ds_valid_i;
  input wire [L*DU_W-1:0] ds_uop_i;
  input wire [L*BR_MASK_W-1:0] ds_mask_i;
  input wire [L*BR_TAG_W-1:0] ds_br_tag_i;
  input wire [L-1:0] ds_pdst_we_i;
  input wire [L*PREG_W-1:0] ds_pdst_i;
  input wire [L*O*PREG_W-1:0] ds_psrc_i;
  input wire [L*O-1:0] ds_src_ready_i;
  input wire [L*O-1:0] ds_src_inv_i;
  input wire [L-1:0] ds_iqa_i;
  input wire [L-1:0] ds_iqb_i;
  input wire [L-1:0] ds_iqm_i;
  input wire [L-1:0] ds_iqf_i;
  input wire [L*LQ_IDX_W-1:0] ds_lq_idx_i;
  input wire [L*SQ_IDX_W-1:0] ds_sq_idx_i;

  // Room for rename
  output wire [CW-1:0] iqa_free_o;
  output wire [CW-1:0] iqb_free_o;
  output wire [CW-1:0] iqm_free_o;
  output wire [CW-1:0] iqf_free_o;
  output wire [H*CW-1:0] iqa_used_o;
  output wire [H*CW-1:0] iqb_used_o;
  output wire [H*CW-1:0] iqm_used_o;
  output wire [H*CW-1:0] iqf_used_o;

  // ROB head of each hart
  input wire [H-1:0] head_valid_i;
  input wire [H*ROB_ID_W-1:0] head_id_i;

  // P0: ALU and multiplier
  output wire p0_valid_o;
  output wire [FU_W-1:0] p0_fu_o;
  output wire [OP_W-1:0] p0_op_o;
  output wire p0_word_o;
  output wire [XLEN-1:0] p0_rs1_o;
  output wire [XLEN-1:0] p0_rs2_o;
  output wire [DU_IMM_W-1:0] p0_imm_o;
  output wire p0_use_imm_o;
  output wire [PC_W-1:0] p0_pc_o;
  output wire [PREG_W-1:0] p0_prd_o;
  output wire p0_rd_we_o;
  output wire [ROB_ID_W-1:0] p0_rob_id_o;
  output wire [HART_W-1:0] p0_hart_o;
  output wire [BR_MASK_W-1:0] p0_br_mask_o;

  // P1: branch unit
  output wire p1_valid_o;
  output wire [OP_W-1:0] p1_op_o;
  output wire [XLEN-1:0] p1_rs1_o;
  output wire [XLEN-1:0] p1_rs2_o;
  output wire [DU_IMM_W-1:0] p1_imm_o;
  output wire [PC_W-1:0] p1_pc_o;
  output wire p1_rvc_o;
  output wire p1_pred_taken_o;
  output wire [PC_W-1:0] p1_pred_target_o;
  output wire [BPQ_IDX_W-1:0] p1_bpq_o;
  output wire p1_call_o;
  output wire p1_ret_o;
  output wire [PREG_W-1:0] p1_prd_o;
  output wire p1_rd_we_o;
  output wire [ROB_ID_W-1:0] p1_rob_id_o;
  output wire [HART_W-1:0] p1_hart_o;
  output wire [BR_MASK_W-1:0] p1_br_mask_o;
  output wire [BR_TAG_W-1:0] p1_br_tag_o;

  // P2: ALU and divider
  output wire p2_valid_o;
  output wire [FU_W-1:0] p2_fu_o;
  output wire [OP_W-1:0] p2_op_o;
  output wire p2_word_o;
  output wire [XLEN-1:0] p2_rs1_o;
  output wire [XLEN-1:0] p2_rs2_o;
  output wire [DU_IMM_W-1:0] p2_imm_o;
  output wire p2_use_imm_o;
  output wire [PC_W-1:0] p2_pc_o;
  output wire [PREG_W-1:0] p2_prd_o;
  output wire p2_rd_we_o;
  output wire [ROB_ID_W-1:0] p2_rob_id_o;
  output wire [HART_W-1:0] p2_hart_o;
  output wire [BR_MASK_W-1:0] p2_br_mask_o;

  // P3: ALU
  output wire p3_valid_o;
  output wire [OP_W-1:0] p3_op_o;
  output wire p3_word_o;
  output wire [XLEN-1:0] p3_rs1_o;
  output wire [XLEN-1:0] p3_rs2_o;
  output wire [DU_IMM_W-1:0] p3_imm_o;
  output wire p3_use_imm_o;
  output wire [PC_W-1:0] p3_pc_o;
  output wire [PREG_W-1:0] p3_prd_o;
  output wire p3_rd_we_o;
  output wire [ROB_ID_W-1:0] p3_rob_id_o;
  output wire [HART_W-1:0] p3_hart_o;
  output wire [BR_MASK_W-1:0] p3_br_mask_o;

  // Integer execute results, wakeups and slot requests
  input wire p0_wb_valid_i;
  input wire [PREG_W-1:0] p0_wb_prd_i;
  input wire [XLEN-1:0] p0_wb_data_i;
  input wire p1_wb_valid_i;
  input wire [PREG_W-1:0] p1_wb_prd_i;
  input wire [XLEN-1:0] p1_wb_data_i;
  input wire p2_wb_valid_i;
  input wire [PREG_W-1:0] p2_wb_prd_i;
  input wire [XLEN-1:0] p2_wb_data_i;
  input wire p3_wb_valid_i;
  input wire [PREG_W-1:0] p3_wb_prd_i;
  input wire [XLEN-1:0] p3_wb_data_i;
  input wire mul_wkup_valid_i;
  input wire [PREG_W-1:0] mul_wkup_prd_i;
  input wire div_busy_i;
  input wire div_wb_req_i;
  input wire div_wkup_valid_i;
  input wire [PREG_W-1:0] div_wkup_prd_i;

  // Head operations (CSR and system) through the P3 slot
  output wire hx_valid_o;
  output wire [HART_W-1:0] hx_hart_o;
  output wire [ROB_ID_W-1:0] hx_rob_id_o;
  output wire hx_rd_we_o;
  output wire [PREG_W-1:0] hx_prd_o;
  output wire [XLEN-1:0] hx_rs1_o;
  output wire [XLEN-1:0] hx_rs2_o;
  input wire hx_wb_valid_i;
  input wire [PREG_W-1:0] hx_wb_prd_i;
  input wire [XLEN-1:0] hx_wb_data_i;
  input wire hx_wb_inv_i;

  // Completions of micro-ops that leave INV, and INV branches resolved as predicted
  output wire [1:0] iq_inv_valid_o;
  output wire [2*HART_W-1:0] iq_inv_hart_o;
  output wire [2*ROB_ID_W-1:0] iq_inv_rob_id_o;
  output wire fq_inv_valid_o;
  output wire [HART_W-1:0] fq_inv_hart_o;
  output wire [ROB_ID_W-1:0] fq_inv_rob_id_o;
  output wire brc_valid_o;
  output wire [BR_TAG_W-1:0] brc_tag_o;

  // P4: loads
  output wire p4_valid_o;
  output wire [XLEN-1:0] p4_rs1_o;
  output wire p4_src_inv_o;
  output wire [DU_IMM_W-1:0] p4_imm_o;
  output wire [LQ_IDX_W-1:0] p4_lq_idx_o;
  output wire [ROB_ID_W-1:0] p4_rob_id_o;
  output wire [HART_W-1:0] p4_hart_o;
  output wire [BR_MASK_W-1:0] p4_br_mask_o;

  // P5: loads, store and AMO address and data parts
  output wire p5_valid_o;
  output wire [IQ_LK_W-1:0] p5_kind_o;
  output wire [XLEN-1:0] p5_rs1_o;
  output wire [XLEN-1:0] p5_rs2_o;
  output wire p5_src_inv_o;
  output wire [DU_IMM_W-1:0] p5_imm_o;
  output wire [LQ_IDX_W-1:0] p5_lq_idx_o;
  output wire [SQ_IDX_W-1:0] p5_sq_idx_o;
  output wire [ROB_ID_W-1:0] p5_rob_id_o;
  output wire [HART_W-1:0] p5_hart_o;
  output wire [BR_MASK_W-1:0] p5_br_mask_o;

  // Load pipes: slot holds, outcome and write-back
  input wire [IQ_LD_N-1:0] lsu_slot_req_i;
  input wire [IQ_LD_N-1:0] ld_cancel_i;
  input wire ld4_wb_valid_i;
  input wire ld4_wb_fp_i;
  input wire [PREG_W-1:0] ld4_wb_prd_i;
  input wire [XLEN-1:0] ld4_wb_data_i;
  input wire ld4_wb_inv_i;
  input wire ld5_wb_valid_i;
  input wire ld5_wb_fp_i;
  input wire [PREG_W-1:0] ld5_wb_prd_i;
  input wire [XLEN-1:0] ld5_wb_data_i;
  input wire ld5_wb_inv_i;

  // P6: FP unit
  output wire p6_valid_o;
  output wire [FU_W-1:0] p6_fu_o;
  output wire [OP_W-1:0] p6_op_o;
  output wire p6_fmt_o;
  output wire [DU_RM_W-1:0] p6_rm_o;
  output wire [DU_CVT_W-1:0] p6_cvt_o;
  output wire [XLEN-1:0] p6_rs1_o;
  output wire [XLEN-1:0] p6_rs2_o;
  output wire [XLEN-1:0] p6_rs3_o;
  output wire [PREG_W-1:0] p6_prd_o;
  output wire p6_rd_we_o;
  output wire [ROB_ID_W-1:0] p6_rob_id_o;
  output wire [HART_W-1:0] p6_hart_o;
  output wire [BR_MASK_W-1:0] p6_br_mask_o;

  // FP unit results, wakeups and slot requests
  input wire p6_fp_wb_valid_i;
  input wire [PREG_W-1:0] p6_fp_wb_prd_i;
  input wire [XLEN-1:0] p6_fp_wb_data_i;
  input wire p6_int_wb_valid_i;
  input wire [PREG_W-1:0] p6_int_wb_prd_i;
  input wire [XLEN-1:0] p6_int_wb_data_i;
  input wire pipe_fp_wkup_valid_i;
  input wire pipe_int_wkup_valid_i;
  input wire [PREG_W-1:0] pipe_wkup_prd_i;
  input wire fdiv_busy_i;
  input wire fdiv_wb_req_i;
  input wire fdiv_wkup_valid_i;
  input wire [PREG_W-1:0] fdiv_wkup_prd_i;

  // Register writes, for the ready and INV bits of rename
  output wire [IWP-1:0] wb_int_valid_o;
  output wire [IWP*PREG_W-1:0] wb_int_preg_o;
  output wire [IWP-1:0] wb_int_inv_o;
  output wire [FWP-1:0] wb_fp_valid_o;
  output wire [FWP*PREG_W-1:0] wb_fp_preg_o;
  output wire [FWP-1:0] wb_fp_inv_o;

  // Trace reads of the register files
  input wire [TN-1:0] rf_rd_valid_i;
  input wire [TN-1:0] rf_rd_fp_i;
  input wire [TN*PREG_W-1:0] rf_rd_preg_i;
  output wire [TN*XLEN-1:0] rf_rd_data_o;

  wire [DW-1:0] iq_cancel = ld_cancel_i;

  // Broadcast bus
  wire [NB-1:0] bc_valid;
  wire [NB-1:0] bc_fp;
  wire [NB*PREG_W-1:0] bc_preg;
  wire [NB-1:0] bc_inv;
  wire [NB*DW-1:0] bc_dcur;
  wire [NB*DW-1:0] bc_dnext;

  // Dispatch
  wire [L*ROB_ID_W-1:0] ds_rob_id;
  wire [L-1:0] ds_rd_fp;
  wire [L*O-1:0] ds_sfp;
  wire [L*O-1:0] ds_ready;
  wire [L*O-1:0] ds_inv;
  wire [L*O*DW-1:0] ds_spec;
  wire [L-1:0] a_wr_valid;
  wire [L*KW-1:0] a_wr_kind;
  wire [L*PA_W-1:0] a_wr_pay;
  wire [L-1:0] b_wr_valid;
  wire [L*KW-1:0] b_wr_kind;
  wire [L*PB_W-1:0] b_wr_pay;
  wire [L-1:0] f_wr_valid;
  wire [L*KW-1:0] f_wr_kind;
  wire [L*PF_W-1:0] f_wr_pay;
  wire [MW-1:0] m_wr_valid;
  wire [MW*KW-1:0] m_wr_kind;
  wire [MW*PM_W-1:0] m_wr_pay;
  wire [MW*ROB_ID_W-1:0] m_wr_rob_id;
  wire [MW*BR_MASK_W-1:0] m_wr_mask;
  wire [MW*PREG_W-1:0] m_wr_pdst;
  wire [MW-1:0] m_wr_rd_we;
  wire [MW-1:0] m_wr_rd_fp;
  wire [MW*PREG_W-1:0] m_wr_tag;
  wire [MW-1:0] m_wr_sfp;
  wire [MW-1:0] m_wr_ready;
  wire [MW-1:0] m_wr_inv;
  wire [MW*DW-1:0] m_wr_spec;

  jc_iq_ds u_ds (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cancel_i      (iq_cancel),
      .bc_valid_i    (bc_valid),
      .bc_fp_i       (bc_fp),
      .bc_preg_i     (bc_preg),
      .bc_inv_i      (bc_inv),
      .bc_dcur_i     (bc_dcur),
      .bc_dnext_i    (bc_dnext),
      .ds_rob_row_i  (ds_rob_row_i),
      .ds_valid_i    (ds_valid_i),
      .ds_uop_i      (ds_uop_i),
      .ds_mask_i     (ds_mask_i),
      .ds_br_tag_i   (ds_br_tag_i),
      .ds_pdst_we_i  (ds_pdst_we_i),
      .ds_pdst_i     (ds_pdst_i),
      .ds_psrc_i     (ds_psrc_i),
      .ds_src_ready_i(ds_src_ready_i),
      .ds_src_inv_i  (ds_src_inv_i),
      .ds_iqa_i      (ds_iqa_i),
      .ds_iqb_i      (ds_iqb_i),
      .ds_iqm_i      (ds_iqm_i),
      .ds_iqf_i      (ds_iqf_i),
      .ds_lq_idx_i   (ds_lq_idx_i),
      .ds_sq_idx_i   (ds_sq_idx_i),
      .ln_rob_id_o   (ds_rob_id),
      .ln_rd_fp_o    (ds_rd_fp),
      .src_fp_o      (ds_sfp),
      .src_ready_o   (ds_ready),
      .src_inv_o     (ds_inv),
      .src_spec_o    (ds_spec),
      .a_valid_o     (a_wr_valid),
      .a_kind_o      (a_wr_kind),
      .a_pay_o       (a_wr_pay),
      .b_valid_o     (b_wr_valid),
      .b_kind_o      (b_wr_kind),
      .b_pay_o       (b_wr_pay),
      .f_valid_o     (f_wr_valid),
      .f_kind_o      (f_wr_kind),
      .f_pay_o       (f_wr_pay),
      .m_valid_o     (m_wr_valid),
      .m_kind_o      (m_wr_kind),
      .m_pay_o       (m_wr_pay),
      .m_rob_id_o    (m_wr_rob_id),
      .m_mask_o      (m_wr_mask),
      .m_pdst_o      (m_wr_pdst),
      .m_rd_we_o     (m_wr_rd_we),
      .m_rd_fp_o     (m_wr_rd_fp),
      .m_tag_o       (m_wr_tag),
      .m_sfp_o       (m_wr_sfp),
      .m_ready_o     (m_wr_ready),
      .m_inv_o       (m_wr_inv),
      .m_spec_o      (m_wr_spec)
  );

  // Integer and FP sources of the lanes in queue layout
  wire [L*2*PREG_W-1:0] ab_wr_tag;
  wire [L*2-1:0] ab_wr_ready;
  wire [L*2-1:0] ab_wr_inv;
  wire [L*2*DW-1:0] ab_wr_spec;

  genvar k;

  generate
    for (k = 0; k < L; k = k + 1) begin : g_lane
      assign ab_wr_tag[k*2*PREG_W+:2*PREG_W] = ds_psrc_i[k*O*PREG_W+:2*PREG_W];
      assign ab_wr_ready[k*2+:2] = ds_ready[k*O+:2];
      assign ab_wr_inv[k*2+:2] = ds_inv[k*O+:2];
      assign ab_wr_spec[k*2*DW+:2*DW] = ds_spec[k*O*DW+:2*DW];
    end
  endgenerate

  // Grants of the issue ports
  wire p0_gnt;
  wire [KW-1:0] p0_g_kind;
  wire p0_g_rd_we;
  wire p0_g_inv;
  wire p1_gnt;
  wire [KW-1:0] p1_g_kind;
  wire p1_g_rd_we;
  wire p1_g_inv;
  wire p2_gnt;
  wire [KW-1:0] p2_g_kind;
  wire p2_g_rd_we;
  wire p2_g_inv;
  wire p3_gnt;
  wire [KW-1:0] p3_g_kind;
  wire p3_g_rd_we;
  wire p3_g_inv;
  wire p4_gnt;
  wire [KW-1:0] p4_g_kind;
  wire p4_g_rd_we;
  wire p4_g_inv;
  wire p5_gnt;
  wire [KW-1:0] p5_g_kind;
  wire p5_g_rd_we;
  wire p5_g_inv;
  wire p6_gnt;
  wire [KW-1:0] p6_g_kind;
  wire p6_g_rd_we;
  wire p6_g_inv;

  // Issue pipelines
  wire p0_ex_valid;
  wire [HART_W-1:0] p0_ex_hart;
  wire [ROB_ID_W-1:0] p0_ex_rob_id;
  wire [BR_MASK_W-1:0] p0_ex_mask;
  wire [PREG_W-1:0] p0_ex_pdst;
  wire p0_ex_rd_we;
  wire p0_ex_rd_fp;
  wire [KW-1:0] p0_ex_kind;
  wire [PA_W-1:0] p0_ex_pay;
  wire [1:0] p0_ex_sfp;
  wire p0_ex_inv;
  wire [2*PREG_W-1:0] p0_rr_tag;
  wire p1_ex_valid;
  wire [HART_W-1:0] p1_ex_hart;
  wire [ROB_ID_W-1:0] p1_ex_rob_id;
  wire [BR_MASK_W-1:0] p1_ex_mask;
  wire [PREG_W-1:0] p1_ex_pdst;
  wire p1_ex_rd_we;
  wire p1_ex_rd_fp;
  wire [KW-1:0] p1_ex_kind;
  wire [PA_W-1:0] p1_ex_pay;
  wire [1:0] p1_ex_sfp;
  wire p1_ex_inv;
  wire [2*PREG_W-1:0] p1_rr_tag;
  wire p2_ex_valid;
  wire [HART_W-1:0] p2_ex_hart;
  wire [ROB_ID_W-1:0] p2_ex_rob_id;
  wire [BR_MASK_W-1:0] p2_ex_mask;
  wire [PREG_W-1:0] p2_ex_pdst;
  wire p2_ex_rd_we;
  wire p2_ex_rd_fp;
  wire [KW-1:0] p2_ex_kind;
  wire [PB_W-1:0] p2_ex_pay;
  wire [1:0] p2_ex_sfp;
  wire p2_ex_inv;
  wire [2*PREG_W-1:0] p2_rr_tag;
  wire p3_ex_valid;
  wire [HART_W-1:0] p3_ex_hart;
  wire [ROB_ID_W-1:0] p3_ex_rob_id;
  wire [BR_MASK_W-1:0] p3_ex_mask;
  wire [PREG_W-1:0] p3_ex_pdst;
  wire p3_ex_rd_we;
  wire p3_ex_rd_fp;
  wire [KW-1:0] p3_ex_kind;
  wire [PB_W-1:0] p3_ex_pay;
  wire [1:0] p3_ex_sfp;
  wire p3_ex_inv;
  wire [2*PREG_W-1:0] p3_rr_tag;
  wire p4_ex_valid;
  wire [HART_W-1:0] p4_ex_hart;
  wire [ROB_ID_W-1:0] p4_ex_rob_id;
  wire [BR_MASK_W-1:0] p4_ex_mask;
  wire [PREG_W-1:0] p4_ex_pdst;
  wire p4_ex_rd_we;
  wire p4_ex_rd_fp;
  wire [KW-1:0] p4_ex_kind;
  wire [PM_W-1:0] p4_ex_pay;
  wire p4_ex_sfp;
  wire p4_ex_inv;
  wire [PREG_W-1:0] p4_rr_tag;
  wire p5_ex_valid;
  wire [HART_W-1:0] p5_ex_hart;
  wire [ROB_ID_W-1:0] p5_ex_rob_id;
  wire [BR_MASK_W-1:0] p5_ex_mask;
  wire [PREG_W-1:0] p5_ex_pdst;
  wire p5_ex_rd_we;
  wire p5_ex_rd_fp;
  wire [KW-1:0] p5_ex_kind;
  wire [PM_W-1:0] p5_ex_pay;
  wire p5_ex_sfp;
  wire p5_ex_inv;
  wire [PREG_W-1:0] p5_rr_tag;
  wire p6_ex_valid;
  wire [HART_W-1:0] p6_ex_hart;
  wire [ROB_ID_W-1:0] p6_ex_rob_id;
  wire [BR_MASK_W-1:0] p6_ex_mask;
  wire [PREG_W-1:0] p6_ex_pdst;
  wire p6_ex_rd_we;
  wire p6_ex_rd_fp;
  wire [KW-1:0] p6_ex_kind;
  wire [PF_W-1:0] p6_ex_pay;
  wire [2:0] p6_ex_sfp;
  wire p6_ex_inv;
  wire [3*PREG_W-1:0] p6_rr_tag;

  // Grant broadcasts of the single-cycle and INV micro-ops
  wire [3:0] pg_bc_valid;
  wire [3:0] pg_bc_fp;
  wire [4*PREG_W-1:0] pg_bc_preg;
  wire [3:0] pg_bc_inv;
  wire [4*DW-1:0] pg_bc_dcur;
  wire [2*(3+PREG_W+DW)-1:0] qm_bc_unused;
  wire [3+PREG_W+DW-1:0] qf_bc_unused;

  // Integer queue A: P0 and P1
  wire [IQ_INT_N-1:0] qa_rdy;
  wire [IQ_INT_N-1:0] qa_inv;
  wire [IQ_INT_N*KW-1:0] qa_kind;
  wire [IQ_INT_N-1:0] qa_head;
  wire [IQ_INT_N-1:0] qa_first;
  wire [IQ_INT_N-1:0] qa_second;
  wire [CW-1:0] qa_free;
  wire [H*CW-1:0] qa_used;

  jc_iq_issue #(
      .NUM_HARTS(H),
      .N        (IQ_INT_N),
      .NW       (L),
      .NS       (2),
      .PW       (PA_W),
      .NB       (NB),
      .HEAD     (0),
      .SRC_FP   (0),
      .PORTS    (2),
      .BC       (1)
  ) u_qa (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .cancel_i        (iq_cancel),
      .bc_valid_i      (bc_valid),
      .bc_fp_i         (bc_fp),
      .bc_preg_i       (bc_preg),
      .bc_inv_i        (bc_inv),
      .bc_dcur_i       (bc_dcur),
      .bc_dnext_i      (bc_dnext),
      .wr_valid_i      (a_wr_valid),
      .wr_hart_i       (ds_hart_i),
      .wr_rob_id_i     (ds_rob_id),
      .wr_mask_i       (ds_mask_i),
      .wr_pdst_i       (ds_pdst_i),
      .wr_rd_we_i      (ds_pdst_we_i),
      .wr_rd_fp_i      (ds_rd_fp),
      .wr_kind_i       (a_wr_kind),
      .wr_pay_i        (a_wr_pay),
      .wr_tag_i        (ab_wr_tag),
      .wr_sfp_i        ({2 * L{1'b0}}),
      .wr_ready_i      (ab_wr_ready),
      .wr_inv_i        (ab_wr_inv),
      .wr_spec_i       (ab_wr_spec),
      .head_valid_i    (head_valid_i),
      .head_id_i       (head_id_i),
      .rdy_o           (qa_rdy),
      .inv_o           (qa_inv),
      .kind_o          (qa_kind),
      .head_o          (qa_head),
      .free_o          (qa_free),
      .used_o          (qa_used),
      .first_i         (qa_first),
      .second_i        (qa_second),
      .gnt_o           ({p1_gnt, p0_gnt}),
      .g_kind_o        ({p1_g_kind, p0_g_kind}),
      .g_rd_we_o       ({p1_g_rd_we, p0_g_rd_we}),
      .g_inv_o         ({p1_g_inv, p0_g_inv}),
      .g_bc_i          ({p1_g_rd_we, p0_g_rd_we && (p0_g_kind == KA_ALU)}),
      .rr_tag_o        ({p1_rr_tag, p0_rr_tag}),
      .ex_valid_o      ({p1_ex_valid, p0_ex_valid}),
      .ex_hart_o       ({p1_ex_hart, p0_ex_hart}),
      .ex_rob_id_o     ({p1_ex_rob_id, p0_ex_rob_id}),
      .ex_mask_o       ({p1_ex_mask, p0_ex_mask}),
      .ex_pdst_o       ({p1_ex_pdst, p0_ex_pdst}),
      .ex_rd_we_o      ({p1_ex_rd_we, p0_ex_rd_we}),
      .ex_rd_fp_o      ({p1_ex_rd_fp, p0_ex_rd_fp}),
      .ex_kind_o       ({p1_ex_kind, p0_ex_kind}),
      .ex_pay_o        ({p1_ex_pay, p0_ex_pay}),
      .ex_sfp_o        ({p1_ex_sfp, p0_ex_sfp}),
      .ex_inv_o        ({p1_ex_inv, p0_ex_inv}),
      .bc_valid_o      (pg_bc_valid[1:0]),
      .bc_fp_o         (pg_bc_fp[1:0]),
      .bc_preg_o       (pg_bc_preg[0*PREG_W+:2*PREG_W]),
      .bc_inv_o        (pg_bc_inv[1:0]),
      .bc_dcur_o       (pg_bc_dcur[0*DW+:2*DW])
  );

  // Integer queue B: P2 and P3
  wire [IQ_INT_N-1:0] qb_rdy;
  wire [IQ_INT_N-1:0] qb_inv;
  wire [IQ_INT_N*KW-1:0] qb_kind;
  wire [IQ_INT_N-1:0] qb_head;
  wire [IQ_INT_N-1:0] qb_first;
  wire [IQ_INT_N-1:0] qb_second;
  wire [CW-1:0] qb_free;
  wire [H*CW-1:0] qb_used;

  jc_iq_issue #(
      .NUM_HARTS(H),
      .N        (IQ_INT_N),
      .NW       (L),
      .NS       (2),
      .PW       (PB_W),
      .NB       (NB),
      .HEAD     (1),
      .SRC_FP   (0),
      .PORTS    (2),
      .BC       (1)
  ) u_qb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .brk_valid_i(brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i(brk_tag_i),
      .flush_valid_i(flush_valid_i),
      .flush_hart_i(flush_hart_i),
      .cancel_i(iq_cancel),
      .bc_valid_i(bc_valid),
      .bc_fp_i(bc_fp),
      .bc_preg_i(bc_preg),
      .bc_inv_i(bc_inv),
      .bc_dcur_i(bc_dcur),
      .bc_dnext_i(bc_dnext),
      .wr_valid_i(b_wr_valid),
      .wr_hart_i(ds_hart_i),
      .wr_rob_id_i(ds_rob_id),
      .wr_mask_i(ds_mask_i),
      .wr_pdst_i(ds_pdst_i),
      .wr_rd_we_i(ds_pdst_we_i),
      .wr_rd_fp_i(ds_rd_fp),
      .wr_kind_i(b_wr_kind),
      .wr_pay_i(b_wr_pay),
      .wr_tag_i(ab_wr_tag),
      .wr_sfp_i({2 * L{1'b0}}),
      .wr_ready_i(ab_wr_ready),
      .wr_inv_i(ab_wr_inv),
      .wr_spec_i(ab_wr_spec),
      .head_valid_i(head_valid_i),
      .head_id_i(head_id_i),
      .rdy_o(qb_rdy),
      .inv_o(qb_inv),
      .kind_o(qb_kind),
      .head_o(qb_head),
      .free_o(qb_free),
      .used_o(qb_used),
      .first_i(qb_first),
      .second_i(qb_second),
      .gnt_o({p3_gnt, p2_gnt}),
      .g_kind_o({p3_g_kind, p2_g_kind}),
      .g_rd_we_o({p3_g_rd_we, p2_g_rd_we}),
      .g_inv_o({p3_g_inv, p2_g_inv}),
      .g_bc_i({
        p3_g_rd_we && ((p3_g_kind == KB_ALU) || p3_g_inv), p2_g_rd_we && (p2_g_kind == KB_ALU)
      }),
      .rr_tag_o({p3_rr_tag, p2_rr_tag}),
      .ex_valid_o({p3_ex_valid, p2_ex_valid}),
      .ex_hart_o({p3_ex_hart, p2_ex_hart}),
      .ex_rob_id_o({p3_ex_rob_id, p2_ex_rob_id}),
      .ex_mask_o({p3_ex_mask, p2_ex_mask}),
      .ex_pdst_o({p3_ex_pdst, p2_ex_pdst}),
      .ex_rd_we_o({p3_ex_rd_we, p2_ex_rd_we}),
      .ex_rd_fp_o({p3_ex_rd_fp, p2_ex_rd_fp}),
      .ex_kind_o({p3_ex_kind, p2_ex_kind}),
      .ex_pay_o({p3_ex_pay, p2_ex_pay}),
      .ex_sfp_o({p3_ex_sfp, p2_ex_sfp}),
      .ex_inv_o({p3_ex_inv, p2_ex_inv}),
      .bc_valid_o(pg_bc_valid[3:2]),
      .bc_fp_o(pg_bc_fp[3:2]),
      .bc_preg_o(pg_bc_preg[2*PREG_W+:2*PREG_W]),
      .bc_inv_o(pg_bc_inv[3:2]),
      .bc_dcur_o(pg_bc_dcur[2*DW+:2*DW])
  );

  // Memory queue: P4 and P5
  wire [IQ_MEM_N-1:0] qm_rdy;
  wire [IQ_MEM_N-1:0] qm_inv;
  wire [IQ_MEM_N*KW-1:0] qm_kind;
  wire [IQ_MEM_N-1:0] qm_head;
  wire [IQ_MEM_N-1:0] qm_first;
  wire [IQ_MEM_N-1:0] qm_second;
  wire [CW-1:0] qm_free;
  wire [H*CW-1:0] qm_used;

  jc_iq_issue #(
      .NUM_HARTS(H),
      .N        (IQ_MEM_N),
      .NW       (MW),
      .NS       (1),
      .PW       (PM_W),
      .NB       (NB),
      .HEAD     (0),
      .SRC_FP   (1),
      .PORTS    (2),
      .BC       (0)
  ) u_qm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .cancel_i        (iq_cancel),
      .bc_valid_i      (bc_valid),
      .bc_fp_i         (bc_fp),
      .bc_preg_i       (bc_preg),
      .bc_inv_i        (bc_inv),
      .bc_dcur_i       (bc_dcur),
      .bc_dnext_i      (bc_dnext),
      .wr_valid_i      (m_wr_valid),
      .wr_hart_i       (ds_hart_i),
      .wr_rob_id_i     (m_wr_rob_id),
      .wr_mask_i       (m_wr_mask),
      .wr_pdst_i       (m_wr_pdst),
      .wr_rd_we_i      (m_wr_rd_we),
      .wr_rd_fp_i      (m_wr_rd_fp),
      .wr_kind_i       (m_wr_kind),
      .wr_pay_i        (m_wr_pay),
      .wr_tag_i        (m_wr_tag),
      .wr_sfp_i        (m_wr_sfp),
      .wr_ready_i      (m_wr_ready),
      .wr_inv_i        (m_wr_inv),
      .wr_spec_i       (m_wr_spec),
      .head_valid_i    (head_valid_i),
      .head_id_i       (head_id_i),
      .rdy_o           (qm_rdy),
      .inv_o           (qm_inv),
      .kind_o          (qm_kind),
      .head_o          (qm_head),
      .free_o          (qm_free),
      .used_o          (qm_used),
      .first_i         (qm_first),
      .second_i        (qm_second),
      .gnt_o           ({p5_gnt, p4_gnt}),
      .g_kind_o        ({p5_g_kind, p4_g_kind}),
      .g_rd_we_o       ({p5_g_rd_we, p4_g_rd_we}),
      .g_inv_o         ({p5_g_inv, p4_g_inv}),
      .g_bc_i          (2'b00),
      .rr_tag_o        ({p5_rr_tag, p4_rr_tag}),
      .ex_valid_o      ({p5_ex_valid, p4_ex_valid}),
      .ex_hart_o       ({p5_ex_hart, p4_ex_hart}),
      .ex_rob_id_o     ({p5_ex_rob_id, p4_ex_rob_id}),
      .ex_mask_o       ({p5_ex_mask, p4_ex_mask}),
      .ex_pdst_o       ({p5_ex_pdst, p4_ex_pdst}),
      .ex_rd_we_o      ({p5_ex_rd_we, p4_ex_rd_we}),
      .ex_rd_fp_o      ({p5_ex_rd_fp, p4_ex_rd_fp}),
      .ex_kind_o       ({p5_ex_kind, p4_ex_kind}),
      .ex_pay_o        ({p5_ex_pay, p4_ex_pay}),
      .ex_sfp_o        ({p5_ex_sfp, p4_ex_sfp}),
      .ex_inv_o        ({p5_ex_inv, p4_ex_inv}),
      .bc_valid_o      (qm_bc_unused[0+:2]),
      .bc_fp_o         (qm_bc_unused[2+:2]),
      .bc_preg_o       (qm_bc_unused[2*2+:2*PREG_W]),
      .bc_inv_o        (qm_bc_unused[2*2+2*PREG_W+:2]),
      .bc_dcur_o       (qm_bc_unused[3*2+2*PREG_W+:2*DW])
  );

  // FP queue: P6
  wire [IQ_FP_N-1:0] qf_rdy;
  wire [IQ_FP_N-1:0] qf_inv;
  wire [IQ_FP_N*KW-1:0] qf_kind;
  wire [IQ_FP_N-1:0] qf_head;
  wire [IQ_FP_N-1:0] qf_first;
  wire [IQ_FP_N-1:0] qf_second;
  wire [CW-1:0] qf_free;
  wire [H*CW-1:0] qf_used;

  jc_iq_issue #(
      .NUM_HARTS(H),
      .N        (IQ_FP_N),
      .NW       (L),
      .NS       (3),
      .PW       (PF_W),
      .NB       (NB),
      .HEAD     (0),
      .SRC_FP   (7),
      .PORTS    (1),
      .BC       (0)
  ) u_qf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .cancel_i        (iq_cancel),
      .bc_valid_i      (bc_valid),
      .bc_fp_i         (bc_fp),
      .bc_preg_i       (bc_preg),
      .bc_inv_i        (bc_inv),
      .bc_dcur_i       (bc_dcur),
      .bc_dnext_i      (bc_dnext),
      .wr_valid_i      (f_wr_valid),
      .wr_hart_i       (ds_hart_i),
      .wr_rob_id_i     (ds_rob_id),
      .wr_mask_i       (ds_mask_i),
      .wr_pdst_i       (ds_pdst_i),
      .wr_rd_we_i      (ds_pdst_we_i),
      .wr_rd_fp_i      (ds_rd_fp),
      .wr_kind_i       (f_wr_kind),
      .wr_pay_i        (f_wr_pay),
      .wr_tag_i        (ds_psrc_i),
      .wr_sfp_i        (ds_sfp),
      .wr_ready_i      (ds_ready),
      .wr_inv_i        (ds_inv),
      .wr_spec_i       (ds_spec),
      .head_valid_i    (head_valid_i),
      .head_id_i       (head_id_i),
      .rdy_o           (qf_rdy),
      .inv_o           (qf_inv),
      .kind_o          (qf_kind),
      .head_o          (qf_head),
      .free_o          (qf_free),
      .used_o          (qf_used),
      .first_i         (qf_first),
      .second_i        (qf_second),
      .gnt_o           (p6_gnt),
      .g_kind_o        (p6_g_kind),
      .g_rd_we_o       (p6_g_rd_we),
      .g_inv_o         (p6_g_inv),
      .g_bc_i          (1'b0),
      .rr_tag_o        (p6_rr_tag),
      .ex_valid_o      (p6_ex_valid),
      .ex_hart_o       (p6_ex_hart),
      .ex_rob_id_o     (p6_ex_rob_id),
      .ex_mask_o       (p6_ex_mask),
      .ex_pdst_o       (p6_ex_pdst),
      .ex_rd_we_o      (p6_ex_rd_we),
      .ex_rd_fp_o      (p6_ex_rd_fp),
      .ex_kind_o       (p6_ex_kind),
      .ex_pay_o        (p6_ex_pay),
      .ex_sfp_o        (p6_ex_sfp),
      .ex_inv_o        (p6_ex_inv),
      .bc_valid_o      (qf_bc_unused[0+:1]),
      .bc_fp_o         (qf_bc_unused[1+:1]),
      .bc_preg_o       (qf_bc_unused[2*1+:1*PREG_W]),
      .bc_inv_o        (qf_bc_unused[2*1+1*PREG_W+:1]),
      .bc_dcur_o       (qf_bc_unused[3*1+1*PREG_W+:1*DW])
  );

  // Slot rules of the divider and the FP divider: no divide within two cycles of another
  reg iq_div_g1_q;
  reg iq_div_g2_q;
  reg iq_fdiv_g1_q;
  reg iq_fdiv_g2_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_div_g1_q  <= 1'b0;
      iq_div_g2_q  <= 1'b0;
      iq_fdiv_g1_q <= 1'b0;
      iq_fdiv_g2_q <= 1'b0;
    end else begin
      iq_div_g1_q  <= p2_gnt && (p2_g_kind == KB_DIV);
      iq_div_g2_q  <= iq_div_g1_q;
      iq_fdiv_g1_q <= p6_gnt && (p6_g_kind == KF_FDIV) && !p6_g_inv;
      iq_fdiv_g2_q <= iq_fdiv_g1_q;
    end
  end

  wire iq_div_ok = !div_busy_i && !iq_div_g1_q && !iq_div_g2_q;

  // A multiply in EX on P0 owns the P0 write slot three cycles later, the write-back cycle of
  // an ALU micro-op selected now. The EX register is used rather than jc_ex, to keep select
  // free of paths through the execute unit.
  wire iq_mul_ex;
  wire iq_fdiv_ok = !fdiv_busy_i && !iq_fdiv_g1_q && !iq_fdiv_g2_q;

  // Requests of each port. INV micro-ops of queues A and B take the P1 and P3 slots, whose
  // write-back is free because no unit gets the micro-op.
  genvar e;

  generate
    for (e = 0; e < IQ_INT_N; e = e + 1) begin : g_req_int
      wire [KW-1:0] ka = qa_kind[e*KW+:KW];
      wire [KW-1:0] kb = qb_kind[e*KW+:KW];

      assign qa_first[e] = qa_rdy[e] && !qa_inv[e] &&
          ((ka == KA_MUL) || ((ka == KA_ALU) && !iq_mul_ex));
      assign qa_second[e] = qa_rdy[e] && (qa_inv[e] || (ka == KA_BRU));
      assign qb_first[e] = qb_rdy[e] && !qb_inv[e] &&
          (((kb == KB_DIV) && iq_div_ok) || ((kb == KB_ALU) && !div_wb_req_i));
      assign qb_second[e] = qb_rdy[e] &&
          (qb_inv[e] || (kb == KB_ALU) || ((kb == KB_HEAD) && qb_head[e]));
    end

    for (e = 0; e < IQ_MEM_N; e = e + 1) begin : g_req_mem
      assign qm_first[e]  = qm_rdy[e] && (qm_kind[e*KW+:KW] == KM_LOAD) && !lsu_slot_req_i[0];
      assign qm_second[e] = qm_rdy[e] && !lsu_slot_req_i[1];
    end

    for (e = 0; e < IQ_FP_N; e = e + 1) begin : g_req_fp
      assign qf_first[e] = qf_rdy[e] && !fdiv_wb_req_i &&
          (qf_inv[e] || (qf_kind[e*KW+:KW] == KF_FPU) || iq_fdiv_ok);
      assign qf_second[e] = 1'b0;
    end
  endgenerate

  assign iq_mul_ex = p0_ex_valid && (p0_ex_kind == KA_MUL);

  // Loads: speculative wakeup in DA, so that dependents reach EX four cycles after the load
  localparam LT_W = PREG_W + 1;

  // A load whose base register is INV, known to the entry or only from the operand read,
  // wakes nothing, because the LSU completes it INV at a later write.
  wire [IQ_LD_N-1:0] lt_ex_valid = {
    p5_ex_valid && (p5_ex_kind == KM_LOAD) && p5_ex_rd_we && !p5_src_inv_o,
    p4_ex_valid && (p4_ex_kind == KM_LOAD) && p4_ex_rd_we && !p4_src_inv_o
  };
  wire [IQ_LD_N*HART_W-1:0] lt_ex_hart = {p5_ex_hart, p4_ex_hart};
  wire [IQ_LD_N*BR_MASK_W-1:0] lt_ex_mask = {p5_ex_mask, p4_ex_mask};
  wire [IQ_LD_N*LT_W-1:0] lt_ex_pay = {p5_ex_rd_fp, p5_ex_pdst, p4_ex_rd_fp, p4_ex_pdst};
  wire [IQ_LD_N-1:0] lt_da_valid;
  wire [IQ_LD_N*LT_W-1:0] lt_da_pay;
  wire [IQ_LD_N-1:0] lt_lw_valid;
  wire [IQ_LD_N*LT_W-1:0] lt_lw_pay;

  jc_iq_ldt u_ldt (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .ex_valid_i      (lt_ex_valid),
      .ex_hart_i       (lt_ex_hart),
      .ex_mask_i       (lt_ex_mask),
      .ex_pay_i        (lt_ex_pay),
      .da_valid_o      (lt_da_valid),
      .da_pay_o        (lt_da_pay),
      .lw_valid_o      (lt_lw_valid),
      .lw_pay_o        (lt_lw_pay)
  );

  // INV micro-ops of queues A and B and of the FP queue
  wire iv1_we;
  wire [PREG_W-1:0] iv1_pdst;
  wire iv3_we;
  wire [PREG_W-1:0] iv3_pdst;
  wire fv_int_we;
  wire fv_fp_we;
  wire [PREG_W-1:0] fv_pdst;
  wire fv_bc_valid;
  wire fv_bc_fp;
  wire [PREG_W-1:0] fv_bc_preg;

  jc_iq_inv u_inv (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .p1_ex_valid_i   (p1_ex_valid),
      .p1_ex_inv_i     (p1_ex_inv),
      .p1_ex_hart_i    (p1_ex_hart),
      .p1_ex_mask_i    (p1_ex_mask),
      .p1_ex_br_tag_i  (p1_ex_pay[PA_BRTAG_LSB+:BR_TAG_W]),
      .p1_ex_rob_id_i  (p1_ex_rob_id),
      .p1_ex_rd_we_i   (p1_ex_rd_we),
      .p1_ex_pdst_i    (p1_ex_pdst),
      .p1_ex_kind_i    (p1_ex_kind),
      .p3_ex_valid_i   (p3_ex_valid),
      .p3_ex_inv_i     (p3_ex_inv),
      .p3_ex_hart_i    (p3_ex_hart),
      .p3_ex_mask_i    (p3_ex_mask),
      .p3_ex_rob_id_i  (p3_ex_rob_id),
      .p3_ex_rd_we_i   (p3_ex_rd_we),
      .p3_ex_pdst_i    (p3_ex_pdst),
      .p3_ex_kind_i    (p3_ex_kind),
      .p6_ex_valid_i   (p6_ex_valid),
      .p6_ex_inv_i     (p6_ex_inv),
      .p6_ex_hart_i    (p6_ex_hart),
      .p6_ex_mask_i    (p6_ex_mask),
      .p6_ex_rob_id_i  (p6_ex_rob_id),
      .p6_ex_rd_fp_i   (p6_ex_rd_fp),
      .p6_ex_rd_we_i   (p6_ex_rd_we),
      .p6_ex_pdst_i    (p6_ex_pdst),
      .iq_inv_valid_o  (iq_inv_valid_o),
      .iq_inv_hart_o   (iq_inv_hart_o),
      .iq_inv_rob_id_o (iq_inv_rob_id_o),
      .fq_inv_valid_o  (fq_inv_valid_o),
      .fq_inv_hart_o   (fq_inv_hart_o),
      .fq_inv_rob_id_o (fq_inv_rob_id_o),
      .brc_valid_o     (brc_valid_o),
      .brc_tag_o       (brc_tag_o),
      .iv1_we_o        (iv1_we),
      .iv1_pdst_o      (iv1_pdst),
      .iv3_we_o        (iv3_we),
      .iv3_pdst_o      (iv3_pdst),
      .fv_int_we_o     (fv_int_we),
      .fv_fp_we_o      (fv_fp_we),
      .fv_pdst_o       (fv_pdst),
      .fv_bc_valid_o   (fv_bc_valid),
      .fv_bc_fp_o      (fv_bc_fp),
      .fv_bc_preg_o    (fv_bc_preg)
  );

  // Broadcast bus
  assign bc_valid = {
    ld5_wb_valid_i,
    ld4_wb_valid_i,
    hx_wb_valid_i,
    lt_da_valid,
    fdiv_wkup_valid_i,
    pipe_fp_wkup_valid_i || pipe_int_wkup_valid_i,
    div_wkup_valid_i,
    mul_wkup_valid_i,
    fv_bc_valid,
    pg_bc_valid
  };
  assign bc_fp = {
    ld5_wb_fp_i,
    ld4_wb_fp_i,
    1'b0,
    lt_da_pay[LT_W+PREG_W],
    lt_da_pay[PREG_W],
    1'b1,
    pipe_fp_wkup_valid_i,
    1'b0,
    1'b0,
    fv_bc_fp,
    pg_bc_fp
  };
  assign bc_preg = {
    ld5_wb_prd_i,
    ld4_wb_prd_i,
    hx_wb_prd_i,
    lt_da_pay[LT_W+:PREG_W],
    lt_da_pay[0+:PREG_W],
    fdiv_wkup_prd_i,
    pipe_wkup_prd_i,
    div_wkup_prd_i,
    mul_wkup_prd_i,
    fv_bc_preg,
    pg_bc_preg
  };
  assign bc_inv = {ld5_wb_inv_i, ld4_wb_inv_i, hx_wb_inv_i, 6'b000000, 1'b1, pg_bc_inv};
  assign bc_dcur = {{(NB - 4) * DW{1'b0}}, pg_bc_dcur};
  assign bc_dnext = {{(NB - IQ_BC_LD5 - 1) * DW{1'b0}}, 2'b10, 2'b01, {IQ_BC_LD4 * DW{1'b0}}};

  // Register files and bypass
  localparam IRP = 11;
  localparam FRP = 4;

  // Registers each write port writes in the next cycle, for the EX bypass select
  wire p0_nx_alu = p0_ex_valid && !p0_ex_inv && (p0_ex_kind == KA_ALU) && p0_ex_rd_we;
  wire p1_nx_link = p1_ex_valid && !p1_ex_inv && p1_ex_rd_we;
  wire p2_nx_alu = p2_ex_valid && !p2_ex_inv && (p2_ex_kind == KB_ALU) && p2_ex_rd_we;
  wire p3_nx_alu = p3_ex_valid && !p3_ex_inv && (p3_ex_kind == KB_ALU) && p3_ex_rd_we;

  // Read ports: two for each of P0 to P3, one each for P4, P5 and P6, FP rs1 to rs3 and P5 data
  wire [IRP*PREG_W-1:0] irp_tag = {
    p6_rr_tag[PREG_W-1:0], p5_rr_tag, p4_rr_tag, p3_rr_tag, p2_rr_tag, p1_rr_tag, p0_rr_tag
  };
  wire [FRP*PREG_W-1:0] frp_tag = {p5_rr_tag, p6_rr_tag};
  wire [IRP*XLEN-1:0] iop_data;
  wire [IRP-1:0] iop_inv;
  wire [FRP*XLEN-1:0] fop_data;
  wire [FRP-1:0] fop_inv;

  jc_iq_regs #(
      .IRP(IRP),
      .FRP(FRP)
  ) u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .p0_wb_valid_i        (p0_wb_valid_i),
      .p0_wb_prd_i          (p0_wb_prd_i),
      .p0_wb_data_i         (p0_wb_data_i),
      .p1_wb_valid_i        (p1_wb_valid_i),
      .p1_wb_prd_i          (p1_wb_prd_i),
      .p1_wb_data_i         (p1_wb_data_i),
      .p2_wb_valid_i        (p2_wb_valid_i),
      .p2_wb_prd_i          (p2_wb_prd_i),
      .p2_wb_data_i         (p2_wb_data_i),
      .p3_wb_valid_i        (p3_wb_valid_i),
      .p3_wb_prd_i          (p3_wb_prd_i),
      .p3_wb_data_i         (p3_wb_data_i),
      .mul_wkup_valid_i     (mul_wkup_valid_i),
      .mul_wkup_prd_i       (mul_wkup_prd_i),
      .div_wkup_valid_i     (div_wkup_valid_i),
      .div_wkup_prd_i       (div_wkup_prd_i),
      .hx_wb_valid_i        (hx_wb_valid_i),
      .hx_wb_prd_i          (hx_wb_prd_i),
      .hx_wb_data_i         (hx_wb_data_i),
      .hx_wb_inv_i          (hx_wb_inv_i),
      .ld4_wb_valid_i       (ld4_wb_valid_i),
      .ld4_wb_fp_i          (ld4_wb_fp_i),
      .ld4_wb_prd_i         (ld4_wb_prd_i),
      .ld4_wb_data_i        (ld4_wb_data_i),
      .ld4_wb_inv_i         (ld4_wb_inv_i),
      .ld5_wb_valid_i       (ld5_wb_valid_i),
      .ld5_wb_fp_i          (ld5_wb_fp_i),
      .ld5_wb_prd_i         (ld5_wb_prd_i),
      .ld5_wb_data_i        (ld5_wb_data_i),
      .ld5_wb_inv_i         (ld5_wb_inv_i),
      .p6_fp_wb_valid_i     (p6_fp_wb_valid_i),
      .p6_fp_wb_prd_i       (p6_fp_wb_prd_i),
      .p6_fp_wb_data_i      (p6_fp_wb_data_i),
      .p6_int_wb_valid_i    (p6_int_wb_valid_i),
      .p6_int_wb_prd_i      (p6_int_wb_prd_i),
      .p6_int_wb_data_i     (p6_int_wb_data_i),
      .pipe_fp_wkup_valid_i (pipe_fp_wkup_valid_i),
      .pipe_int_wkup_valid_i(pipe_int_wkup_valid_i),
      .pipe_wkup_prd_i      (pipe_wkup_prd_i),
      .fdiv_wkup_valid_i    (fdiv_wkup_valid_i),
      .fdiv_wkup_prd_i      (fdiv_wkup_prd_i),
      .iv1_we_i             (iv1_we),
      .iv1_pdst_i           (iv1_pdst),
      .iv3_we_i             (iv3_we),
      .iv3_pdst_i           (iv3_pdst),
      .fv_int_we_i          (fv_int_we),
      .fv_fp_we_i           (fv_fp_we),
      .fv_pdst_i            (fv_pdst),
      .nx_alu_i             ({p3_nx_alu, p2_nx_alu, p1_nx_link, p0_nx_alu}),
      .ex_pdst_i            ({p3_ex_pdst, p2_ex_pdst, p1_ex_pdst, p0_ex_pdst}),
      .ld_lw_valid_i        (lt_lw_valid),
      .ld_lw_pay_i          (lt_lw_pay),
      .rd_int_tag_i         (irp_tag),
      .rd_fp_tag_i          (frp_tag),
      .int_data_o           (iop_data),
      .int_inv_o            (iop_inv),
      .fp_data_o            (fop_data),
      .fp_inv_o             (fop_inv),
      .wb_int_valid_o       (wb_int_valid_o),
      .wb_int_preg_o        (wb_int_preg_o),
      .wb_int_inv_o         (wb_int_inv_o),
      .wb_fp_valid_o        (wb_fp_valid_o),
      .wb_fp_preg_o         (wb_fp_preg_o),
      .wb_fp_inv_o          (wb_fp_inv_o),
      .rf_rd_valid_i        (rf_rd_valid_i),
      .rf_rd_fp_i           (rf_rd_fp_i),
      .rf_rd_preg_i         (rf_rd_preg_i),
      .rf_rd_data_o         (rf_rd_data_o)
  );

  // P0
  assign p0_valid_o = p0_ex_valid && !p0_ex_inv;
  assign p0_fu_o = (p0_ex_kind == KA_MUL) ? FU_MUL : FU_ALU;
  assign p0_op_o = p0_ex_pay[PA_OP_LSB+:OP_W];
  assign p0_word_o = p0_ex_pay[PA_WORD_BIT];
  assign p0_rs1_o = iop_data[0*XLEN+:XLEN];
  assign p0_rs2_o = iop_data[1*XLEN+:XLEN];
  assign p0_imm_o = p0_ex_pay[PA_IMM_LSB+:DU_IMM_W];
  assign p0_use_imm_o = p0_ex_pay[PA_USE_IMM_BIT];
  assign p0_pc_o = p0_ex_pay[PA_PC_LSB+:PC_W];
  assign p0_prd_o = p0_ex_pdst;
  assign p0_rd_we_o = p0_ex_rd_we;
  assign p0_rob_id_o = p0_ex_rob_id;
  assign p0_hart_o = p0_ex_hart;
  assign p0_br_mask_o = p0_ex_mask;

  // P1
  assign p1_valid_o = p1_ex_valid && !p1_ex_inv;
  assign p1_op_o = p1_ex_pay[PA_OP_LSB+:OP_W];
  assign p1_rs1_o = iop_data[2*XLEN+:XLEN];
  assign p1_rs2_o = iop_data[3*XLEN+:XLEN];
  assign p1_imm_o = p1_ex_pay[PA_IMM_LSB+:DU_IMM_W];
  assign p1_pc_o = p1_ex_pay[PA_PC_LSB+:PC_W];
  assign p1_rvc_o = p1_ex_pay[PA_RVC_BIT];
  assign p1_pred_taken_o = p1_ex_pay[PA_PTAKEN_BIT];
  assign p1_pred_target_o = p1_ex_pay[PA_PTARGET_LSB+:PC_W];
  assign p1_bpq_o = p1_ex_pay[PA_BPQ_LSB+:BPQ_IDX_W];
  assign p1_call_o = p1_ex_pay[PA_CALL_BIT];
  assign p1_ret_o = p1_ex_pay[PA_RET_BIT];
  assign p1_prd_o = p1_ex_pdst;
  assign p1_rd_we_o = p1_ex_rd_we;
  assign p1_rob_id_o = p1_ex_rob_id;
  assign p1_hart_o = p1_ex_hart;
  assign p1_br_mask_o = p1_ex_mask;
  assign p1_br_tag_o = p1_ex_pay[PA_BRTAG_LSB+:BR_TAG_W];

  // P2
  assign p2_valid_o = p2_ex_valid && !p2_ex_inv;
  assign p2_fu_o = (p2_ex_kind == KB_DIV) ? FU_DIV : FU_ALU;
  assign p2_op_o = p2_ex_pay[PB_OP_LSB+:OP_W];
  assign p2_word_o = p2_ex_pay[PB_WORD_BIT];
  assign p2_rs1_o = iop_data[4*XLEN+:XLEN];
  assign p2_rs2_o = iop_data[5*XLEN+:XLEN];
  assign p2_imm_o = p2_ex_pay[PB_IMM_LSB+:DU_IMM_W];
  assign p2_use_imm_o = p2_ex_pay[PB_USE_IMM_BIT];
  assign p2_pc_o = p2_ex_pay[PB_PC_LSB+:PC_W];
  assign p2_prd_o = p2_ex_pdst;
  assign p2_rd_we_o = p2_ex_rd_we;
  assign p2_rob_id_o = p2_ex_rob_id;
  assign p2_hart_o = p2_ex_hart;
  assign p2_br_mask_o = p2_ex_mask;

  // P3 and head operations
  assign p3_valid_o = p3_ex_valid && !p3_ex_inv && (p3_ex_kind == KB_ALU);
  assign p3_op_o = p3_ex_pay[PB_OP_LSB+:OP_W];
  assign p3_word_o = p3_ex_pay[PB_WORD_BIT];
  assign p3_rs1_o = iop_data[6*XLEN+:XLEN];
  assign p3_rs2_o = iop_data[7*XLEN+:XLEN];
  assign p3_imm_o = p3_ex_pay[PB_IMM_LSB+:DU_IMM_W];
  assign p3_use_imm_o = p3_ex_pay[PB_USE_IMM_BIT];
  assign p3_pc_o = p3_ex_pay[PB_PC_LSB+:PC_W];
  assign p3_prd_o = p3_ex_pdst;
  assign p3_rd_we_o = p3_ex_rd_we;
  assign p3_rob_id_o = p3_ex_rob_id;
  assign p3_hart_o = p3_ex_hart;
  assign p3_br_mask_o = p3_ex_mask;
  assign hx_valid_o = p3_ex_valid && !p3_ex_inv && (p3_ex_kind == KB_HEAD);
  assign hx_hart_o = p3_ex_hart;
  assign hx_rob_id_o = p3_ex_rob_id;
  assign hx_rd_we_o = p3_ex_rd_we;
  assign hx_prd_o = p3_ex_pdst;
  assign hx_rs1_o = iop_data[6*XLEN+:XLEN];
  assign hx_rs2_o = iop_data[7*XLEN+:XLEN];

  // P4
  assign p4_valid_o = p4_ex_valid;
  assign p4_rs1_o = iop_data[8*XLEN+:XLEN];
  assign p4_src_inv_o = p4_ex_inv || iop_inv[8];
  assign p4_imm_o = p4_ex_pay[PM_IMM_LSB+:DU_IMM_W];
  assign p4_lq_idx_o = p4_ex_pay[PM_LQ_LSB+:LQ_IDX_W];
  assign p4_rob_id_o = p4_ex_rob_id;
  assign p4_hart_o = p4_ex_hart;
  assign p4_br_mask_o = p4_ex_mask;

  // P5
  assign p5_valid_o = p5_ex_valid;
  assign p5_kind_o = (p5_ex_kind == KM_LOAD) ? IQ_LK_LOAD :
      (p5_ex_kind == KM_DATA) ? IQ_LK_DATA : IQ_LK_ADDR;
  assign p5_rs1_o = iop_data[9*XLEN+:XLEN];
  assign p5_rs2_o = p5_ex_sfp ? fop_data[3*XLEN+:XLEN] : iop_data[9*XLEN+:XLEN];
  assign p5_src_inv_o = p5_ex_inv || (p5_ex_sfp ? fop_inv[3] : iop_inv[9]);
  assign p5_imm_o = p5_ex_pay[PM_IMM_LSB+:DU_IMM_W];
  assign p5_lq_idx_o = p5_ex_pay[PM_LQ_LSB+:LQ_IDX_W];
  assign p5_sq_idx_o = p5_ex_pay[PM_SQ_LSB+:SQ_IDX_W];
  assign p5_rob_id_o = p5_ex_rob_id;
  assign p5_hart_o = p5_ex_hart;
  assign p5_br_mask_o = p5_ex_mask;

  // P6
  assign p6_valid_o = p6_ex_valid && !p6_ex_inv;
  assign p6_fu_o = (p6_ex_kind == KF_FDIV) ? FU_FDIV : FU_FPU;
  assign p6_op_o = p6_ex_pay[PF_OP_LSB+:OP_W];
  assign p6_fmt_o = p6_ex_pay[PF_FMT_BIT];
  assign p6_rm_o = p6_ex_pay[PF_RM_LSB+:DU_RM_W];
  assign p6_cvt_o = p6_ex_pay[PF_CVT_LSB+:DU_CVT_W];
  assign p6_rs1_o = p6_ex_sfp[0] ? fop_data[0*XLEN+:XLEN] : iop_data[10*XLEN+:XLEN];
  assign p6_rs2_o = fop_data[1*XLEN+:XLEN];
  assign p6_rs3_o = fop_data[2*XLEN+:XLEN];
  assign p6_prd_o = p6_ex_pdst;
  assign p6_rd_we_o = p6_ex_rd_we;
  assign p6_rob_id_o = p6_ex_rob_id;
  assign p6_hart_o = p6_ex_hart;
  assign p6_br_mask_o = p6_ex_mask;

  // Room
  assign iqa_free_o = qa_free;
  assign iqb_free_o = qb_free;
  assign iqm_free_o = qm_free;
  assign iqf_free_o = qf_free;
  assign iqa_used_o = qa_used;
  assign iqb_used_o = qb_used;
  assign iqm_used_o = qm_used;
  assign iqf_used_o = qf_used;

  // Fields that a port does not use. The operand INV bits of P0 to P3 and P6 are not
  // needed, because a micro-op with an INV source never reaches those units.
  wire port_unused = ^{
    p0_ex_pay[PA_W-1:PA_PC_LSB+PC_W],
    p0_ex_rd_fp,
    p0_ex_sfp,
    p1_ex_pay[PA_USE_IMM_BIT],
    p1_ex_pay[PA_WORD_BIT],
    p1_ex_rd_fp,
    p1_ex_sfp,
    p2_ex_rd_fp,
    p2_ex_sfp,
    p3_ex_rd_fp,
    p3_ex_sfp,
    p4_ex_pay[PM_SQ_LSB+:SQ_IDX_W],
    p4_ex_pay[PM_AMO_BIT],
    p4_ex_pay[PM_WORD_BIT],
    p4_ex_pay[PM_OP_LSB+:OP_W],
    p4_ex_pdst,
    p4_ex_rd_we,
    p4_ex_rd_fp,
    p5_ex_pay[PM_OP_LSB+:OP_W],
    p5_ex_pay[PM_WORD_BIT],
    p5_ex_pay[PM_AMO_BIT],
    p5_ex_pdst,
    p5_ex_rd_we,
    p5_ex_rd_fp,
    p4_ex_kind,
    p4_ex_sfp,
    p6_ex_rd_fp,
    p6_ex_sfp[2:1],
    iop_inv[7:0],
    iop_inv[10],
    fop_inv[2:0],
    qa_head,
    qm_inv,
    qm_head,
    qf_head,
    p0_gnt,
    p1_gnt,
    p3_gnt,
    p4_gnt,
    p5_gnt,
    p0_g_inv,
    p1_g_kind,
    p1_g_inv,
    p2_g_inv,
    p4_g_kind,
    p4_g_rd_we,
    p4_g_inv,
    p5_g_kind,
    p5_g_rd_we,
    p5_g_inv,
    p6_g_rd_we
  };

endmodule
