// Five-stage pipeline: fused multiply-add, conversions, compares and moves

module jc_fp_pipe (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    valid_i,
    mask_i,
    hart_i,
    op_i,
    dbl_i,
    rm_i,
    cvt_i,
    prd_i,
    rd_we_i,
    rob_id_i,
    int_dest_i,
    illegal_i,
    rs1_i,
    rs2_i,
    a_sign_i,
    a_exp_i,
    a_sig_i,
    a_zero_i,
    a_inf_i,
    a_nan_i,
    a_snan_i,
    b_sign_i,
    b_exp_i,
    b_sig_i,
    b_zero_i,
    b_inf_i,
    b_nan_i,
    b_snan_i,
    c_sign_i,
    c_exp_i,
    c_sig_i,
    c_inf_i,
    c_nan_i,
    c_snan_i,
    int_wb_req_o,
    fp_wkup_valid_o,
    int_wkup_valid_o,
    wkup_prd_o,
    done_o,
    int_dest_o,
    result_o,
    flags_o,
    illegal_o,
    prd_o,
    rd_we_o,
    rob_id_o,
    hart_o,
    mask_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_fp_defs.vh"

  localparam ROWS_X2 = 8;

  // Metadata fields
  localparam M_OP = 0;
  localparam M_CVT = M_OP + OP_W;
  localparam M_DBL = M_CVT + DU_CVT_W;
  localparam M_RM = M_DBL + 1;
  localparam M_PRD = M_RM + FRM_W;
  localparam M_RD_WE = M_PRD + PREG_W;
  localparam M_ROB = M_RD_WE + 1;
  localparam M_INT = M_ROB + ROB_ID_W;
  localparam M_ILLEGAL = M_INT + 1;
  localparam M_PATH = M_ILLEGAL + 1;
  localparam META_W = M_PATH + FP_PATH_W;

  // X4 drops the operation, X5 the conversion type
  localparam META4_W = META_W - M_CVT;
  localparam META5_W = META_W - M_DBL;
  localparam M4 = M_CVT;
  localparam M5 = M_DBL;

  input wire clk_i;
  input wire rst_ni;

  // Kills
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Operation in X1, alive
  input wire valid_i;
  input wire [BR_MASK_W-1:0] mask_i;
  input wire [HART_W-1:0] hart_i;
  input wire [OP_W-1:0] op_i;
  input wire dbl_i;
  input wire [FRM_W-1:0] rm_i;
  input wire [DU_CVT_W-1:0] cvt_i;
  input wire [PREG_W-1:0] prd_i;
  input wire rd_we_i;
  input wire [ROB_ID_W-1:0] rob_id_i;
  input wire int_dest_i;
  input wire illegal_i;
  input wire [XLEN-1:0] rs1_i;
  input wire [XLEN-1:0] rs2_i;

  // Unpacked operands
  input wire a_sign_i;
  input wire [FP_EXP_W-1:0] a_exp_i;
  input wire [FP_SIG_W-1:0] a_sig_i;
  input wire a_zero_i;
  input wire a_inf_i;
  input wire a_nan_i;
  input wire a_snan_i;
  input wire b_sign_i;
  input wire [FP_EXP_W-1:0] b_exp_i;
  input wire [FP_SIG_W-1:0] b_sig_i;
  input wire b_zero_i;
  input wire b_inf_i;
  input wire b_nan_i;
  input wire b_snan_i;
  input wire c_sign_i;
  input wire [FP_EXP_W-1:0] c_exp_i;
  input wire [FP_SIG_W-1:0] c_sig_i;
  input wire c_inf_i;
  input wire c_nan_i;
  input wire c_snan_i;

  // Integer slot request (X3) and wakeups (X4)
  output wire int_wb_req_o;
  output wire fp_wkup_valid_o;
  output wire int_wkup_valid_o;
  output wire [PREG_W-1:0] wkup_prd_o;

  // Result at the end of X5
  output wire done_o;
  output wire int_dest_o;
  output wire [XLEN-1:0] result_o;
  output wire [FP_FLAGS_W-1:0] flags_o;
  output wire illegal_o;
  output wire [PREG_W-1:0] prd_o;
  output wire rd_we_o;
  output wire [ROB_ID_W-1:0] rob_id_o;
  output wire [HART_W-1:0] hart_o;
  output wire [BR_MASK_W-1:0] mask_o;

  // X1
  wire [FP_PATH_W-1:0] fp_path_x1;
  wire [ROWS_X2*FP_PROD_W-1:0] fp_rows_x1;
  wire [FP_SIG_W-1:0] fp_sig_x1;
  wire [FP_SHIFT_W-1:0] fp_shift_x1;
  wire fp_sign_x1;
  wire fp_add_sign_x1;
  wire fp_eff_sub_x1;
  wire [FP_EXP_W-1:0] fp_exp_top_x1;
  wire [FP_SHIFT_W-1:0] fp_norm_lim_x1;
  wire fp_nan_x1;
  wire fp_inf_x1;
  wire fp_inf_sign_x1;
  wire fp_invalid_x1;
  wire [XLEN-1:0] fp_aux_x1;
  wire [FP_FLAGS_W-1:0] fp_aux_flags_x1;

  jc_fp_x1 u_x1 (
      .op_i       (op_i),
      .dbl_i      (dbl_i),
      .cvt_i      (cvt_i),
      .rs1_i      (rs1_i),
      .rs2_i      (rs2_i),
      .a_sign_i   (a_sign_i),
      .a_exp_i    (a_exp_i),
      .a_sig_i    (a_sig_i),
      .a_zero_i   (a_zero_i),
      .a_inf_i    (a_inf_i),
      .a_nan_i    (a_nan_i),
      .a_snan_i   (a_snan_i),
      .b_sign_i   (b_sign_i),
      .b_exp_i    (b_exp_i),
      .b_sig_i    (b_sig_i),
      .b_zero_i   (b_zero_i),
      .b_inf_i    (b_inf_i),
      .b_nan_i    (b_nan_i),
      .b_snan_i   (b_snan_i),
      .c_sign_i   (c_sign_i),
      .c_exp_i    (c_exp_i),
      .c_sig_i    (c_sig_i),
      .c_inf_i    (c_inf_i),
      .c_nan_i    (c_nan_i),
      .c_snan_i   (c_snan_i),
      .path_o     (fp_path_x1),
      .rows_o     (fp_rows_x1),
      .sig_o      (fp_sig_x1),
      .shift_o    (fp_shift_x1),
      .sign_o     (fp_sign_x1),
      .add_sign_o (fp_add_sign_x1),
      .eff_sub_o  (fp_eff_sub_x1),
      .exp_top_o  (fp_exp_top_x1),
      .norm_lim_o (fp_norm_lim_x1),
      .nan_o      (fp_nan_x1),
      .inf_o      (fp_inf_x1),
      .inf_sign_o (fp_inf_sign_x1),
      .invalid_o  (fp_invalid_x1),
      .aux_o      (fp_aux_x1),
      .aux_flags_o(fp_aux_flags_x1)
  );

  wire [META_W-1:0] fp_meta_x1 = {
    fp_path_x1, illegal_i, int_dest_i, rob_id_i, rd_we_i, prd_i, rm_i, dbl_i, cvt_i, op_i
  };

  // X2 registers
  wire fp_alive_x2;
  wire [BR_MASK_W-1:0] fp_mask_x2;
  wire [HART_W-1:0] fp_hart_x2;
  wire [META_W-1:0] fp_meta_x2;
  reg [ROWS_X2*FP_PROD_W-1:0] fp_rows_x2;
  reg [FP_SIG_W-1:0] fp_sig_x2;
  reg [FP_SHIFT_W-1:0] fp_shift_x2;
  reg fp_sign_x2;
  reg fp_add_sign_x2;
  reg fp_eff_sub_x2;
  reg [FP_EXP_W-1:0] fp_exp_top_x2;
  reg [FP_SHIFT_W-1:0] fp_norm_lim_x2;
  reg fp_nan_x2;
  reg fp_inf_x2;
  reg fp_inf_sign_x2;
  reg fp_invalid_x2;
  reg [XLEN-1:0] fp_aux_x2;
  reg [FP_FLAGS_W-1:0] fp_aux_flags_x2;

  jc_fp_stage #(
      .META_W(META_W)
  ) u_stage_x2 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (valid_i),
      .mask_i          (mask_i),
      .hart_i          (hart_i),
      .meta_i          (fp_meta_x1),
      .alive_o         (fp_alive_x2),
      .mask_o          (fp_mask_x2),
      .hart_o          (fp_hart_x2),
      .meta_o          (fp_meta_x2)
  );

  always @(posedge clk_i) begin
    if (valid_i) begin
      fp_rows_x2 <= fp_rows_x1;
      fp_sig_x2 <= fp_sig_x1;
      fp_shift_x2 <= fp_shift_x1;
      fp_sign_x2 <= fp_sign_x1;
      fp_add_sign_x2 <= fp_add_sign_x1;
      fp_eff_sub_x2 <= fp_eff_sub_x1;
      fp_exp_top_x2 <= fp_exp_top_x1;
      fp_norm_lim_x2 <= fp_norm_lim_x1;
      fp_nan_x2 <= fp_nan_x1;
      fp_inf_x2 <= fp_inf_x1;
      fp_inf_sign_x2 <= fp_inf_sign_x1;
      fp_invalid_x2 <= fp_invalid_x1;
      fp_aux_x2 <= fp_aux_x1;
      fp_aux_flags_x2 <= fp_aux_flags_x1;
    end
  end

  // X2
  wire [FP_SUM_W-1:0] fp_sum_x2;
  wire [FP_SUM_W-1:0] fp_carry_x2;
  wire [XLEN-1:0] fp_f2i_int_x2;
  wire fp_f2i_round_x2;
  wire fp_f2i_sticky_x2;
  wire fp_f2i_x2 = (fp_meta_x2[M_PATH+:FP_PATH_W] == FP_PATH_F2I);

  jc_fp_x2 u_x2 (
      .rows_i      (fp_rows_x2),
      .sig_i       (fp_sig_x2),
      .shift_i     (fp_shift_x2),
      .eff_sub_i   (fp_eff_sub_x2),
      .sum_o       (fp_sum_x2),
      .carry_o     (fp_carry_x2),
      .f2i_int_o   (fp_f2i_int_x2),
      .f2i_round_o (fp_f2i_round_x2),
      .f2i_sticky_o(fp_f2i_sticky_x2)
  );

  // X3 registers
  wire fp_alive_x3;
  wire [BR_MASK_W-1:0] fp_mask_x3;
  wire [HART_W-1:0] fp_hart_x3;
  wire [META_W-1:0] fp_meta_x3;
  reg [FP_SUM_W-1:0] fp_sum_x3;
  reg [FP_SUM_W-1:0] fp_carry_x3;
  reg fp_sign_x3;
  reg fp_add_sign_x3;
  reg fp_eff_sub_x3;
  reg [FP_EXP_W-1:0] fp_exp_top_x3;
  reg [FP_SHIFT_W-1:0] fp_norm_lim_x3;
  reg fp_nan_x3;
  reg fp_inf_x3;
  reg fp_inf_sign_x3;
  reg fp_invalid_x3;
  reg [XLEN-1:0] fp_aux_x3;
  reg [FP_FLAGS_W-1:0] fp_aux_flags_x3;
  reg fp_f2i_round_x3;
  reg fp_f2i_sticky_x3;

  jc_fp_stage #(
      .META_W(META_W)
  ) u_stage_x3 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (fp_alive_x2),
      .mask_i          (fp_mask_x2),
      .hart_i          (fp_hart_x2),
      .meta_i          (fp_meta_x2),
      .alive_o         (fp_alive_x3),
      .mask_o          (fp_mask_x3),
      .hart_o          (fp_hart_x3),
      .meta_o          (fp_meta_x3)
  );

  always @(posedge clk_i) begin
    if (fp_alive_x2) begin
      fp_sum_x3 <= fp_sum_x2;
      fp_carry_x3 <= fp_carry_x2;
      fp_sign_x3 <= fp_sign_x2;
      fp_add_sign_x3 <= fp_add_sign_x2;
      fp_eff_sub_x3 <= fp_eff_sub_x2;
      fp_exp_top_x3 <= fp_exp_top_x2;
      fp_norm_lim_x3 <= fp_norm_lim_x2;
      fp_nan_x3 <= fp_nan_x2;
      fp_inf_x3 <= fp_inf_x2;
      fp_inf_sign_x3 <= fp_inf_sign_x2;
      fp_invalid_x3 <= fp_invalid_x2;
      fp_aux_x3 <= fp_f2i_x2 ? fp_f2i_int_x2 : fp_aux_x2;
      fp_aux_flags_x3 <= fp_aux_flags_x2;
      fp_f2i_round_x3 <= fp_f2i_round_x2;
      fp_f2i_sticky_x3 <= fp_f2i_sticky_x2;
    end
  end

  // X3
  wire [FP_MAG_W-1:0] fp_mag_x3;
  wire fp_mag_sign_x3;
  wire [XLEN-1:0] fp_f2i_mag_x3;
  wire fp_f2i_carry_x3;
  wire fp_f2i_inexact_x3;
  wire fp_f2i_x3 = (fp_meta_x3[M_PATH+:FP_PATH_W] == FP_PATH_F2I);

  jc_fp_x3 u_x3 (
      .int_to_fp_i  (fp_meta_x3[M_OP+:OP_W] == OP_FP_CVT_F_I),
      .sum_i        (fp_sum_x3),
      .carry_i      (fp_carry_x3),
      .sign_i       (fp_sign_x3),
      .add_sign_i   (fp_add_sign_x3),
      .eff_sub_i    (fp_eff_sub_x3),
      .int_mag_i    (fp_aux_x3),
      .rm_i         (fp_meta_x3[M_RM+:FRM_W]),
      .f2i_int_i    (fp_aux_x3),
      .f2i_round_i  (fp_f2i_round_x3),
      .f2i_sticky_i (fp_f2i_sticky_x3),
      .mag_o        (fp_mag_x3),
      .sign_o       (fp_mag_sign_x3),
      .f2i_mag_o    (fp_f2i_mag_x3),
      .f2i_carry_o  (fp_f2i_carry_x3),
      .f2i_inexact_o(fp_f2i_inexact_x3)
  );

  // Registered, so that a kill in X3 leaves the request up
  reg fp_int_req_x3;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fp_int_req_x3 <= 1'b0;
    end else begin
      fp_int_req_x3 <= fp_alive_x2 && fp_meta_x2[M_INT];
    end
  end

  assign int_wb_req_o = fp_int_req_x3;

  // X4 registers
  wire fp_alive_x4;
  wire [BR_MASK_W-1:0] fp_mask_x4;
  wire [HART_W-1:0] fp_hart_x4;
  wire [META4_W-1:0] fp_meta_x4;
  reg [FP_MAG_W-1:0] fp_mag_x4;
  reg fp_sign_x4;
  reg fp_eff_sub_x4;
  reg [FP_EXP_W-1:0] fp_exp_top_x4;
  reg [FP_SHIFT_W-1:0] fp_norm_lim_x4;
  reg fp_nan_x4;
  reg fp_inf_x4;
  reg fp_inf_sign_x4;
  reg fp_invalid_x4;
  reg [XLEN-1:0] fp_aux_x4;
  reg [FP_FLAGS_W-1:0] fp_aux_flags_x4;
  reg fp_f2i_carry_x4;
  reg fp_f2i_inexact_x4;

  jc_fp_stage #(
      .META_W(META4_W)
  ) u_stage_x4 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (fp_alive_x3),
      .mask_i          (fp_mask_x3),
      .hart_i          (fp_hart_x3),
      .meta_i          (fp_meta_x3[META_W-1:M4]),
      .alive_o         (fp_alive_x4),
      .mask_o          (fp_mask_x4),
      .hart_o          (fp_hart_x4),
      .meta_o          (fp_meta_x4)
  );

  always @(posedge clk_i) begin
    if (fp_alive_x3) begin
      fp_mag_x4 <= fp_mag_x3;
      fp_sign_x4 <= fp_f2i_x3 ? fp_sign_x3 : fp_mag_sign_x3;
      fp_eff_sub_x4 <= fp_eff_sub_x3;
      fp_exp_top_x4 <= fp_exp_top_x3;
      fp_norm_lim_x4 <= fp_norm_lim_x3;
      fp_nan_x4 <= fp_nan_x3;
      fp_inf_x4 <= fp_inf_x3;
      fp_inf_sign_x4 <= fp_inf_sign_x3;
      fp_invalid_x4 <= fp_invalid_x3;
      fp_aux_x4 <= fp_f2i_x3 ? fp_f2i_mag_x3 : fp_aux_x3;
      fp_aux_flags_x4 <= fp_aux_flags_x3;
      fp_f2i_carry_x4 <= fp_f2i_carry_x3;
      fp_f2i_inexact_x4 <= fp_f2i_inexact_x3;
    end
  end

  // X4
  wire [FP_RND_W-1:0] fp_rnd_sig_x4;
  wire fp_rnd_sticky_x4;
  wire [FP_EXP_W-1:0] fp_rnd_exp_x4;
  wire fp_rnd_sign_x4;
  wire [XLEN-1:0] fp_f2i_result_x4;
  wire [FP_FLAGS_W-1:0] fp_f2i_flags_x4;
  wire fp_f2i_x4 = (fp_meta_x4[M_PATH-M4+:FP_PATH_W] == FP_PATH_F2I);

  jc_fp_x4 u_x4 (
      .mag_i        (fp_mag_x4),
      .sign_i       (fp_sign_x4),
      .eff_sub_i    (fp_eff_sub_x4),
      .exp_top_i    (fp_exp_top_x4),
      .norm_lim_i   (fp_norm_lim_x4),
      .rm_i         (fp_meta_x4[M_RM-M4+:FRM_W]),
      .cvt_i        (fp_meta_x4[M_CVT-M4+:DU_CVT_W]),
      .f2i_mag_i    (fp_aux_x4),
      .f2i_carry_i  (fp_f2i_carry_x4),
      .f2i_inexact_i(fp_f2i_inexact_x4),
      .f2i_nan_i    (fp_nan_x4),
      .f2i_big_i    (fp_inf_x4),
      .sig_o        (fp_rnd_sig_x4),
      .sticky_o     (fp_rnd_sticky_x4),
      .exp_o        (fp_rnd_exp_x4),
      .sign_o       (fp_rnd_sign_x4),
      .f2i_result_o (fp_f2i_result_x4),
      .f2i_flags_o  (fp_f2i_flags_x4)
  );

  // Wake dependents two cycles ahead of the write-back
  assign fp_wkup_valid_o = fp_alive_x4 && fp_meta_x4[M_RD_WE-M4] && !fp_meta_x4[M_INT-M4];
  assign int_wkup_valid_o = fp_alive_x4 && fp_meta_x4[M_RD_WE-M4] && fp_meta_x4[M_INT-M4];
  assign wkup_prd_o = fp_meta_x4[M_PRD-M4+:PREG_W];

  // X5 registers
  wire fp_alive_x5;
  wire [BR_MASK_W-1:0] fp_mask_x5;
  wire [HART_W-1:0] fp_hart_x5;
  wire [META5_W-1:0] fp_meta_x5;
  reg [FP_RND_W-1:0] fp_sig_x5;
  reg fp_sticky_x5;
  reg [FP_EXP_W-1:0] fp_exp_x5;
  reg fp_sign_x5;
  reg fp_nan_x5;
  reg fp_inf_x5;
  reg fp_inf_sign_x5;
  reg fp_invalid_x5;
  reg [XLEN-1:0] fp_aux_x5;
  reg [FP_FLAGS_W-1:0] fp_aux_flags_x5;

  jc_fp_stage #(
      .META_W(META5_W)
  ) u_stage_x5 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (fp_alive_x4),
      .mask_i          (fp_mask_x4),
      .hart_i          (fp_hart_x4),
      .meta_i          (fp_meta_x4[META4_W-1:M5-M4]),
      .alive_o         (fp_alive_x5),
      .mask_o          (fp_mask_x5),
      .hart_o          (fp_hart_x5),
      .meta_o          (fp_meta_x5)
  );

  always @(posedge clk_i) begin
    if (fp_alive_x4) begin
      fp_sig_x5 <= fp_rnd_sig_x4;
      fp_sticky_x5 <= fp_rnd_sticky_x4;
      fp_exp_x5 <= fp_rnd_exp_x4;
      fp_sign_x5 <= fp_rnd_sign_x4;
      fp_nan_x5 <= fp_nan_x4;
      fp_inf_x5 <= fp_inf_x4;
      fp_inf_sign_x5 <= fp_inf_sign_x4;
      fp_invalid_x5 <= fp_invalid_x4;
      fp_aux_x5 <= fp_f2i_x4 ? fp_f2i_result_x4 : fp_aux_x4;
      fp_aux_flags_x5 <= fp_f2i_x4 ? fp_f2i_flags_x4 : fp_aux_flags_x4;
    end
  end

  // X5
  jc_fp_x5 u_x5 (
      .path_i     (fp_meta_x5[M_PATH-M5+:FP_PATH_W]),
      .dbl_i      (fp_meta_x5[M_DBL-M5]),
      .rm_i       (fp_meta_x5[M_RM-M5+:FRM_W]),
      .sign_i     (fp_sign_x5),
      .exp_i      (fp_exp_x5),
      .sig_i      (fp_sig_x5),
      .sticky_i   (fp_sticky_x5),
      .nan_i      (fp_nan_x5),
      .inf_i      (fp_inf_x5),
      .inf_sign_i (fp_inf_sign_x5),
      .invalid_i  (fp_invalid_x5),
      .aux_i      (fp_aux_x5),
      .aux_flags_i(fp_aux_flags_x5),
      .result_o   (result_o),
      .flags_o    (flags_o)
  );

  assign done_o = fp_alive_x5;
  assign int_dest_o = fp_meta_x5[M_INT-M5];
  assign illegal_o = fp_meta_x5[M_ILLEGAL-M5];
  assign prd_o = fp_meta_x5[M_PRD-M5+:PREG_W];
  assign rd_we_o = fp_meta_x5[M_RD_WE-M5];
  assign rob_id_o = fp_meta_x5[M_ROB-M5+:ROB_ID_W];
  assign hart_o = fp_hart_x5;
  assign mask_o = fp_mask_x5;

endmodule
