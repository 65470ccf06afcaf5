// Floating-point unit

module jc_fp #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    frm_i,
    p6_valid_i,
    p6_fu_i,
    p6_op_i,
    p6_fmt_i,
    p6_rm_i,
    p6_cvt_i,
    p6_rs1_i,
    p6_rs2_i,
    p6_rs3_i,
    p6_prd_i,
    p6_rd_we_i,
    p6_rob_id_i,
    p6_hart_i,
    p6_br_mask_i,
    p6_fp_cmp_valid_o,
    p6_fp_wb_valid_o,
    p6_fp_wb_prd_o,
    p6_fp_wb_data_o,
    p6_fp_fflags_o,
    p6_fp_illegal_o,
    p6_fp_rob_id_o,
    p6_fp_hart_o,
    p6_int_cmp_valid_o,
    p6_int_wb_valid_o,
    p6_int_wb_prd_o,
    p6_int_wb_data_o,
    p6_int_fflags_o,
    p6_int_illegal_o,
    p6_int_rob_id_o,
    p6_int_hart_o,
    pipe_fp_wkup_valid_o,
    pipe_int_wkup_valid_o,
    pipe_wkup_prd_o,
    int_wb_req_o,
    fdiv_busy_o,
    fdiv_wb_req_o,
    fdiv_wkup_valid_o,
    fdiv_wkup_prd_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_fp_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  // Kills
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Dynamic rounding mode of each hart
  input wire [NUM_HARTS*FRM_W-1:0] frm_i;

  // P6 issue
  input wire p6_valid_i;
  input wire [FU_W-1:0] p6_fu_i;
  input wire [OP_W-1:0] p6_op_i;
  input wire p6_fmt_i;
  input wire [DU_RM_W-1:0] p6_rm_i;
  input wire [DU_CVT_W-1:0] p6_cvt_i;
  input wire [XLEN-1:0] p6_rs1_i;
  input wire [XLEN-1:0] p6_rs2_i;
  input wire [XLEN-1:0] p6_rs3_i;
  input wire [PREG_W-1:0] p6_prd_i;
  input wire p6_rd_we_i;
  input wire [ROB_ID_W-1:0] p6_rob_id_i;
  input wire [HART_W-1:0] p6_hart_i;
  input wire [BR_MASK_W-1:0] p6_br_mask_i;

  // FP register write-back and completion
  output wire p6_fp_cmp_valid_o;
  output wire p6_fp_wb_valid_o;
  output wire [PREG_W-1:0] p6_fp_wb_prd_o;
  output wire [XLEN-1:0] p6_fp_wb_data_o;
  output wire [FP_FLAGS_W-1:0] p6_fp_fflags_o;
  output wire p6_fp_illegal_o;
  output wire [ROB_ID_W-1:0] p6_fp_rob_id_o;
  output wire [HART_W-1:0] p6_fp_hart_o;

  // Integer register write-back and completion
  output wire p6_int_cmp_valid_o;
  output wire p6_int_wb_valid_o;
  output wire [PREG_W-1:0] p6_int_wb_prd_o;
  output wire [XLEN-1:0] p6_int_wb_data_o;
  output wire [FP_FLAGS_W-1:0] p6_int_fflags_o;
  output wire p6_int_illegal_o;
  output wire [ROB_ID_W-1:0] p6_int_rob_id_o;
  output wire [HART_W-1:0] p6_int_hart_o;

  // Wakeups and slot requests
  output wire pipe_fp_wkup_valid_o;
  output wire pipe_int_wkup_valid_o;
  output wire [PREG_W-1:0] pipe_wkup_prd_o;
  output wire int_wb_req_o;
  output wire fdiv_busy_o;
  output wire fdiv_wb_req_o;
  output wire fdiv_wkup_valid_o;
  output wire [PREG_W-1:0] fdiv_wkup_prd_o;

  // X1: kills on the issue inputs
  wire fp_alive_x1;

  jc_fp_kill u_kill_x1 (
      .valid_i         (p6_valid_i),
      .mask_i          (p6_br_mask_i),
      .hart_i          (p6_hart_i),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (fp_alive_x1)
  );

  wire [BR_MASK_W-1:0] fp_clear_x1 = brk_valid_i ?
      ({{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i) : {BR_MASK_W{1'b0}};
  wire [BR_MASK_W-1:0] fp_mask_x1 = p6_br_mask_i & ~fp_clear_x1;
  wire fp_fdiv_x1 = (p6_fu_i == FU_FDIV);

  // Rounding mode; reserved modes make the instruction illegal
  wire [FRM_W-1:0] fp_frm_x1;

  generate
    if (NUM_HARTS > 1) begin : g_frm
      assign fp_frm_x1 = frm_i[p6_hart_i*FRM_W+:FRM_W];
    end else begin : g_frm_one
      assign fp_frm_x1 = frm_i[FRM_W-1:0];
    end
  endgenerate

  wire [FRM_W-1:0] fp_rm_x1 = (p6_rm_i == RM_DYN) ? fp_frm_x1 : p6_rm_i;
  wire fp_rounds_x1 = fp_fdiv_x1 || (p6_op_i <= OP_FP_MUL) || (p6_op_i == OP_FP_CVT_F_F) ||
      (p6_op_i == OP_FP_CVT_I_F) || (p6_op_i == OP_FP_CVT_F_I);
  wire fp_illegal_x1 = fp_rounds_x1 && (fp_rm_x1 > RM_RMM);

  // Results for the integer file
  wire fp_int_dest_x1 = !fp_fdiv_x1 && ((p6_op_i == OP_FP_EQ) || (p6_op_i == OP_FP_LT) ||
      (p6_op_i == OP_FP_LE) || (p6_op_i == OP_FP_CLASS) || (p6_op_i == OP_FP_MV_X_F) ||
      (p6_op_i == OP_FP_CVT_I_F));

  // Unpack; FCVT between formats reads rs1 in the other format
  wire fp_a_dbl_x1 = (!fp_fdiv_x1 && (p6_op_i == OP_FP_CVT_F_F)) ? !p6_fmt_i : p6_fmt_i;
  wire fp_a_sign;
  wire [FP_EXP_W-1:0] fp_a_exp;
  wire [FP_SIG_W-1:0] fp_a_sig;
  wire fp_a_zero;
  wire fp_a_inf;
  wire fp_a_nan;
  wire fp_a_snan;
  wire fp_b_sign;
  wire [FP_EXP_W-1:0] fp_b_exp;
  wire [FP_SIG_W-1:0] fp_b_sig;
  wire fp_b_zero;
  wire fp_b_inf;
  wire fp_b_nan;
  wire fp_b_snan;
  wire fp_c_sign;
  wire [FP_EXP_W-1:0] fp_c_exp;
  wire [FP_SIG_W-1:0] fp_c_sig;
  wire fp_c_zero_unused;
  wire fp_c_inf;
  wire fp_c_nan;
  wire fp_c_snan;

  jc_fp_unpack u_unpack_a (
      .value_i(p6_rs1_i),
      .dbl_i  (fp_a_dbl_x1),
      .sign_o (fp_a_sign),
      .exp_o  (fp_a_exp),
      .sig_o  (fp_a_sig),
      .zero_o (fp_a_zero),
      .inf_o  (fp_a_inf),
      .nan_o  (fp_a_nan),
      .snan_o (fp_a_snan)
  );

  jc_fp_unpack u_unpack_b (
      .value_i(p6_rs2_i),
      .dbl_i  (p6_fmt_i),
      .sign_o (fp_b_sign),
      .exp_o  (fp_b_exp),
      .sig_o  (fp_b_sig),
      .zero_o (fp_b_zero),
      .inf_o  (fp_b_inf),
      .nan_o  (fp_b_nan),
      .snan_o (fp_b_snan)
  );

  jc_fp_unpack u_unpack_c (
      .value_i(p6_rs3_i),
      .dbl_i  (p6_fmt_i),
      .sign_o (fp_c_sign),
      .exp_o  (fp_c_exp),
      .sig_o  (fp_c_sig),
      .zero_o (fp_c_zero_unused),
      .inf_o  (fp_c_inf),
      .nan_o  (fp_c_nan),
      .snan_o (fp_c_snan)
  );

  // Pipeline
  wire fp_pipe_done;
  wire fp_pipe_int_dest;
  wire [XLEN-1:0] fp_pipe_result;
  wire [FP_FLAGS_W-1:0] fp_pipe_flags;
  wire fp_pipe_illegal;
  wire [PREG_W-1:0] fp_pipe_prd;
  wire fp_pipe_rd_we;
  wire [ROB_ID_W-1:0] fp_pipe_rob_id;
  wire [HART_W-1:0] fp_pipe_hart;
  wire [BR_MASK_W-1:0] fp_pipe_mask;

  jc_fp_pipe u_pipe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (fp_alive_x1 && !fp_fdiv_x1),
      .mask_i          (fp_mask_x1),
      .hart_i          (p6_hart_i),
      .op_i            (p6_op_i),
      .dbl_i           (p6_fmt_i),
      .rm_i            (fp_rm_x1),
      .cvt_i           (p6_cvt_i),
      .prd_i           (p6_prd_i),
      .rd_we_i         (p6_rd_we_i),
      .rob_id_i        (p6_rob_id_i),
      .int_dest_i      (fp_int_dest_x1),
      .illegal_i       (fp_illegal_x1),
      .rs1_i           (p6_rs1_i),
      .rs2_i           (p6_rs2_i),
      .a_sign_i        (fp_a_sign),
      .a_exp_i         (fp_a_exp),
      .a_sig_i         (fp_a_sig),
      .a_zero_i        (fp_a_zero),
      .a_inf_i         (fp_a_inf),
      .a_nan_i         (fp_a_nan),
      .a_snan_i        (fp_a_snan),
      .b_sign_i        (fp_b_sign),
      .b_exp_i         (fp_b_exp),
      .b_sig_i         (fp_b_sig),
      .b_zero_i        (fp_b_zero),
      .b_inf_i         (fp_b_inf),
      .b_nan_i         (fp_b_nan),
      .b_snan_i        (fp_b_snan),
      .c_sign_i        (fp_c_sign),
      .c_exp_i         (fp_c_exp),
      .c_sig_i         (fp_c_sig),
      .c_inf_i         (fp_c_inf),
      .c_nan_i         (fp_c_nan),
      .c_snan_i        (fp_c_snan),
      .int_wb_req_o    (int_wb_req_o),
      .fp_wkup_valid_o (pipe_fp_wkup_valid_o),
      .int_wkup_valid_o(pipe_int_wkup_valid_o),
      .wkup_prd_o      (pipe_wkup_prd_o),
      .done_o          (fp_pipe_done),
      .int_dest_o      (fp_pipe_int_dest),
      .result_o        (fp_pipe_result),
      .flags_o         (fp_pipe_flags),
      .illegal_o       (fp_pipe_illegal),
      .prd_o           (fp_pipe_prd),
      .rd_we_o         (fp_pipe_rd_we),
      .rob_id_o        (fp_pipe_rob_id),
      .hart_o          (fp_pipe_hart),
      .mask_o          (fp_pipe_mask)
  );

  // Divide and square root
  wire fp_div_done;
  wire [XLEN-1:0] fp_div_result;
  wire [FP_FLAGS_W-1:0] fp_div_flags;
  wire fp_div_illegal;
  wire [PREG_W-1:0] fp_div_prd;
  wire fp_div_rd_we;
  wire [ROB_ID_W-1:0] fp_div_rob_id;
  wire [HART_W-1:0] fp_div_hart;
  wire [BR_MASK_W-1:0] fp_div_mask;

  jc_fp_div u_div (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (fp_alive_x1 && fp_fdiv_x1),
      .sqrt_i          (p6_op_i == OP_FDIV_SQRT),
      .dbl_i           (p6_fmt_i),
      .rm_i            (fp_rm_x1),
      .illegal_i       (fp_illegal_x1),
      .prd_i           (p6_prd_i),
      .rd_we_i         (p6_rd_we_i),
      .rob_id_i        (p6_rob_id_i),
      .hart_i          (p6_hart_i),
      .mask_i          (fp_mask_x1),
      .a_sign_i        (fp_a_sign),
      .a_exp_i         (fp_a_exp),
      .a_sig_i         (fp_a_sig),
      .a_zero_i        (fp_a_zero),
      .a_inf_i         (fp_a_inf),
      .a_nan_i         (fp_a_nan),
      .a_snan_i        (fp_a_snan),
      .b_sign_i        (fp_b_sign),
      .b_exp_i         (fp_b_exp),
      .b_sig_i         (fp_b_sig),
      .b_zero_i        (fp_b_zero),
      .b_inf_i         (fp_b_inf),
      .b_nan_i         (fp_b_nan),
      .b_snan_i        (fp_b_snan),
      .busy_o          (fdiv_busy_o),
      .wb_req_o        (fdiv_wb_req_o),
      .wkup_valid_o    (fdiv_wkup_valid_o),
      .wkup_prd_o      (fdiv_wkup_prd_o),
      .done_o          (fp_div_done),
      .result_o        (fp_div_result),
      .flags_o         (fp_div_flags),
      .illegal_o       (fp_div_illegal),
      .prd_o           (fp_div_prd),
      .rd_we_o         (fp_div_rd_we),
      .rob_id_o        (fp_div_rob_id),
      .hart_o          (fp_div_hart),
      .mask_o          (fp_div_mask)
  );

  // FP write-back: the divider owns the slot it requested
  wire fp_pipe_fp_done = fp_pipe_done && !fp_pipe_int_dest;

  jc_fp_wb u_wb_fp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (fp_div_done || fp_pipe_fp_done),
      .rd_we_i         (fp_div_done ? fp_div_rd_we : fp_pipe_rd_we),
      .prd_i           (fp_div_done ? fp_div_prd : fp_pipe_prd),
      .data_i          (fp_div_done ? fp_div_result : fp_pipe_result),
      .flags_i         (fp_div_done ? fp_div_flags : fp_pipe_flags),
      .illegal_i       (fp_div_done ? fp_div_illegal : fp_pipe_illegal),
      .rob_id_i        (fp_div_done ? fp_div_rob_id : fp_pipe_rob_id),
      .hart_i          (fp_div_done ? fp_div_hart : fp_pipe_hart),
      .mask_i          (fp_div_done ? fp_div_mask : fp_pipe_mask),
      .cmp_valid_o     (p6_fp_cmp_valid_o),
      .wb_valid_o      (p6_fp_wb_valid_o),
      .wb_prd_o        (p6_fp_wb_prd_o),
      .wb_data_o       (p6_fp_wb_data_o),
      .fflags_o        (p6_fp_fflags_o),
      .illegal_o       (p6_fp_illegal_o),
      .rob_id_o        (p6_fp_rob_id_o),
      .hart_o          (p6_fp_hart_o)
  );

  // Integer write-back
  jc_fp_wb u_wb_int (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (fp_pipe_done && fp_pipe_int_dest),
      .rd_we_i         (fp_pipe_rd_we),
      .prd_i           (fp_pipe_prd),
      .data_i          (fp_pipe_result),
      .flags_i         (fp_pipe_flags),
      .illegal_i       (fp_pipe_illegal),
      .rob_id_i        (fp_pipe_rob_id),
      .hart_i          (fp_pipe_hart),
      .mask_i          (fp_pipe_mask),
      .cmp_valid_o     (p6_int_cmp_valid_o),
      .wb_valid_o      (p6_int_wb_valid_o),
      .wb_prd_o        (p6_int_wb_prd_o),
      .wb_data_o       (p6_int_wb_data_o),
      .fflags_o        (p6_int_fflags_o),
      .illegal_o       (p6_int_illegal_o),
      .rob_id_o        (p6_int_rob_id_o),
      .hart_o          (p6_int_hart_o)
  );

endmodule
