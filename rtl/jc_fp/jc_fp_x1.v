// X1: operand set-up, partial products, first carry-save layers

module jc_fp_x1 (
    op_i,
    dbl_i,
    cvt_i,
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
    path_o,
    rows_o,
    sig_o,
    shift_o,
    sign_o,
    add_sign_o,
    eff_sub_o,
    exp_top_o,
    norm_lim_o,
    nan_o,
    inf_o,
    inf_sign_o,
    invalid_o,
    aux_o,
    aux_flags_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_fp_defs.vh"

  function integer csa_rows;
    input integer rows;
    begin
      csa_rows = 2 * (rows / 3) + rows % 3;
    end
  endfunction

  // Rows after each carry-save layer of X1
  localparam ROWS_A = csa_rows(FP_PP_ROWS);
  localparam ROWS_B = csa_rows(ROWS_A);
  localparam ROWS_C = csa_rows(ROWS_B);
  localparam ROWS_D = csa_rows(ROWS_C);
  localparam ROWS_X2 = csa_rows(ROWS_D);

  input wire [OP_W-1:0] op_i;
  input wire dbl_i;
  input wire [DU_CVT_W-1:0] cvt_i;
  input wire [XLEN-1:0] rs1_i;
  input wire [XLEN-1:0] rs2_i;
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

  // Result path
  output reg [FP_PATH_W-1:0] path_o;

  // Product rows, and the addend or the significand to convert
  output wire [ROWS_X2*FP_PROD_W-1:0] rows_o;
  output wire [FP_SIG_W-1:0] sig_o;
  output wire [FP_SHIFT_W-1:0] shift_o;

  // Signs and exponents of the sum; F2I reuses sign_o, nan_o and inf_o
  output wire sign_o;
  output wire add_sign_o;
  output wire eff_sub_o;
  output wire [FP_EXP_W-1:0] exp_top_o;
  output wire [FP_SHIFT_W-1:0] norm_lim_o;

  // Special results
  output wire nan_o;
  output wire inf_o;
  output wire inf_sign_o;
  output wire invalid_o;

  // Moves, compares and the integer to convert
  output wire [XLEN-1:0] aux_o;
  output wire [FP_FLAGS_W-1:0] aux_flags_o;

  localparam [FP_EXP_W-1:0] EXP_ZERO = {FP_EXP_W{1'b0}};
  localparam [FP_EXP_W-1:0] EXP_ONE = {{(FP_EXP_W - 1) {1'b0}}, 1'b1};
  localparam [FP_SIG_W-1:0] SIG_ONE = {1'b1, {(FP_SIG_W - 1) {1'b0}}};
  localparam WORD_W = 32;

  // Operation groups
  wire fp_fused = (op_i == OP_FP_MADD) || (op_i == OP_FP_MSUB) || (op_i == OP_FP_NMSUB) ||
      (op_i == OP_FP_NMADD);
  wire fp_addsub = (op_i == OP_FP_ADD) || (op_i == OP_FP_SUB);
  wire fp_cvt_ff = (op_i == OP_FP_CVT_F_F);
  wire fp_cvt_fi = (op_i == OP_FP_CVT_F_I);
  wire fp_cvt_if = (op_i == OP_FP_CVT_I_F);
  wire fp_times_one = fp_addsub || fp_cvt_ff;
  wire fp_no_addend = (op_i == OP_FP_MUL) || fp_cvt_ff;
  wire fp_neg_prod = (op_i == OP_FP_NMSUB) || (op_i == OP_FP_NMADD);
  wire fp_neg_add = (op_i == OP_FP_MSUB) || (op_i == OP_FP_NMADD) || (op_i == OP_FP_SUB);

  always @(*) begin
    if (fp_fused || fp_addsub || fp_cvt_ff || fp_cvt_fi || (op_i == OP_FP_MUL)) begin
      path_o = FP_PATH_ROUND;
    end else if (fp_cvt_if) begin
      path_o = FP_PATH_F2I;
    end else begin
      path_o = FP_PATH_MISC;
    end
  end

  // Multiplier operand: rs2, or one for additions and conversions
  wire fp_b_sign = fp_times_one ? 1'b0 : b_sign_i;
  wire [FP_EXP_W-1:0] fp_b_exp = fp_times_one ? EXP_ZERO : b_exp_i;
  wire [FP_SIG_W-1:0] fp_b_sig = fp_times_one ? SIG_ONE : b_sig_i;
  wire fp_b_zero = !fp_times_one && b_zero_i;
  wire fp_b_inf = !fp_times_one && b_inf_i;
  wire fp_b_nan = !fp_times_one && b_nan_i;
  wire fp_b_snan = !fp_times_one && b_snan_i;

  // Addend: rs3, rs2 for additions, a zero of the product's sign otherwise
  wire fp_prod_sign = a_sign_i ^ fp_b_sign ^ fp_neg_prod;
  wire [FP_EXP_W-1:0] fp_emin = dbl_i ? FP_EMIN_D : FP_EMIN_S;
  wire fp_c_sign = fp_no_addend ? fp_prod_sign : (fp_addsub ? b_sign_i : c_sign_i) ^ fp_neg_add;
  wire [FP_EXP_W-1:0] fp_c_exp = fp_no_addend ? fp_emin : fp_addsub ? b_exp_i : c_exp_i;
  wire [FP_SIG_W-1:0] fp_c_sig = fp_no_addend ? {FP_SIG_W{1'b0}} : fp_addsub ? b_sig_i : c_sig_i;
  wire fp_c_inf = !fp_no_addend && (fp_addsub ? b_inf_i : c_inf_i);
  wire fp_c_nan = !fp_no_addend && (fp_addsub ? b_nan_i : c_nan_i);
  wire fp_c_snan = !fp_no_addend && (fp_addsub ? b_snan_i : c_snan_i);

  // Special operands
  wire fp_nan_in = a_nan_i || fp_b_nan || fp_c_nan;
  wire fp_inf_zero = (a_inf_i && fp_b_zero) || (a_zero_i && fp_b_inf);
  wire fp_prod_inf = (a_inf_i || fp_b_inf) && !a_nan_i && !fp_b_nan;
  wire fp_inf_cancel = fp_prod_inf && fp_c_inf && (fp_prod_sign != fp_c_sign);
  wire fp_nan = fp_nan_in || fp_inf_zero || fp_inf_cancel;

  // Addend alignment against the product
  wire fp_prod_zero = a_zero_i || fp_b_zero;
  wire [FP_EXP_W-1:0] fp_prod_exp = a_exp_i + fp_b_exp;
  wire [FP_EXP_W-1:0] fp_prod_top = fp_prod_exp + FP_ALIGN_OFFSET;
  wire [FP_EXP_W-1:0] fp_dist = fp_prod_top - fp_c_exp;
  wire fp_addend_top = fp_prod_zero || fp_dist[FP_EXP_W-1];
  wire fp_addend_out = !fp_dist[FP_EXP_W-1] &&
      (fp_dist > {{(FP_EXP_W - FP_SHIFT_W) {1'b0}}, FP_ALIGN_MAX});
  wire [FP_SHIFT_W-1:0] fp_align = fp_addend_top ? {FP_SHIFT_W{1'b0}} :
      fp_addend_out ? FP_ALIGN_MAX : fp_dist[FP_SHIFT_W-1:0];
  wire [FP_EXP_W-1:0] fp_fma_top = fp_addend_top ? fp_c_exp : fp_prod_top;

  // Integer to convert: extend, take the magnitude
  wire fp_int_signed = (cvt_i == CVT_W) || (cvt_i == CVT_L);
  wire fp_int_word = (cvt_i == CVT_W) || (cvt_i == CVT_WU);
  wire [XLEN-1:0] fp_int_value = fp_int_word ?
      {{(XLEN - WORD_W) {fp_int_signed && rs1_i[WORD_W-1]}}, rs1_i[WORD_W-1:0]} : rs1_i;
  wire fp_int_sign = fp_int_signed && fp_int_value[XLEN-1];
  wire [XLEN-1:0] fp_int_mag = fp_int_sign ? ({XLEN{1'b0}} - fp_int_value) : fp_int_value;

  // Top exponent of the sum and the left-shift limit that stops at the minimum exponent
  wire [FP_EXP_W-1:0] fp_exp_top = fp_cvt_fi ? FP_I2F_TOP : fp_fma_top;
  wire [FP_EXP_W-1:0] fp_lim = fp_exp_top + EXP_ONE - fp_emin;
  wire fp_lim_big = fp_lim > {{(FP_EXP_W - FP_SHIFT_W) {1'b0}}, FP_NORM_MAX};
  wire [FP_SHIFT_W-1:0] fp_norm_lim = fp_lim[FP_EXP_W-1] ? {FP_SHIFT_W{1'b0}} :
      fp_lim_big ? FP_NORM_MAX : fp_lim[FP_SHIFT_W-1:0];

  // Float to integer: right shift that brings the units bit to bit 64
  wire [FP_EXP_W-1:0] fp_f2i_dist = FP_F2I_UNITS - a_exp_i;
  wire fp_f2i_big = a_inf_i || fp_f2i_dist[FP_EXP_W-1];
  wire fp_f2i_small = !fp_f2i_dist[FP_EXP_W-1] &&
      (fp_f2i_dist > {{(FP_EXP_W - FP_CVT_SH_W) {1'b0}}, FP_F2I_SH_MAX});
  wire [FP_CVT_SH_W-1:0] fp_f2i_sh = fp_f2i_small ? FP_F2I_SH_MAX : fp_f2i_dist[FP_CVT_SH_W-1:0];

  // Shared outputs by path
  assign sig_o = fp_cvt_if ? a_sig_i : fp_c_sig;
  assign shift_o = fp_cvt_if ? {1'b0, fp_f2i_sh} : fp_align;
  assign sign_o = fp_cvt_if ? a_sign_i : fp_cvt_fi ? fp_int_sign : fp_prod_sign;
  assign add_sign_o = fp_c_sign;
  assign eff_sub_o = !fp_cvt_fi && (fp_prod_sign != fp_c_sign);
  assign exp_top_o = fp_exp_top;
  assign norm_lim_o = fp_norm_lim;
  assign nan_o = fp_cvt_if ? a_nan_i : !fp_cvt_fi && fp_nan;
  assign inf_o = fp_cvt_if ? fp_f2i_big : !fp_cvt_fi && !fp_nan && (fp_prod_inf || fp_c_inf);
  assign inf_sign_o = fp_prod_inf ? fp_prod_sign : fp_c_sign;
  assign invalid_o = !fp_cvt_fi && (a_snan_i || fp_b_snan || fp_c_snan || fp_inf_zero ||
      fp_inf_cancel);

  // Moves and compares
  wire [XLEN-1:0] fp_misc_result;

  jc_fp_misc u_misc (
      .op_i       (op_i),
      .dbl_i      (dbl_i),
      .rs1_i      (rs1_i),
      .rs2_i      (rs2_i),
      .a_sig_msb_i(a_sig_i[FP_SIG_W-1]),
      .a_zero_i   (a_zero_i),
      .a_inf_i    (a_inf_i),
      .a_nan_i    (a_nan_i),
      .a_snan_i   (a_snan_i),
      .b_zero_i   (b_zero_i),
      .b_nan_i    (b_nan_i),
      .b_snan_i   (b_snan_i),
      .result_o   (fp_misc_result),
      .flags_o    (aux_flags_o)
  );

  assign aux_o = fp_cvt_fi ? fp_int_mag : fp_misc_result;

  // Partial products of the significands
  wire [FP_PP_ROWS*FP_PROD_W-1:0] fp_rows_pp;
  wire [ROWS_A*FP_PROD_W-1:0] fp_rows_a;
  wire [ROWS_B*FP_PROD_W-1:0] fp_rows_b;
  wire [ROWS_C*FP_PROD_W-1:0] fp_rows_c;
  wire [ROWS_D*FP_PROD_W-1:0] fp_rows_d;

  genvar row;
  generate
    for (row = 0; row < FP_PP_ROWS; row = row + 1) begin : g_pp
      wire [FP_PROD_W-1:0] fp_pp = {{FP_SIG_W{1'b0}}, a_sig_i & {FP_SIG_W{fp_b_sig[row]}}};
      assign fp_rows_pp[row*FP_PROD_W+:FP_PROD_W] = fp_pp << row;
    end
  endgenerate

  jc_fp_csa #(
      .ROWS_IN(FP_PP_ROWS),
      .WIDTH  (FP_PROD_W)
  ) u_csa_a (
      .rows_i(fp_rows_pp),
      .rows_o(fp_rows_a)
  );

  jc_fp_csa #(
      .ROWS_IN(ROWS_A),
      .WIDTH  (FP_PROD_W)
  ) u_csa_b (
      .rows_i(fp_rows_a),
      .rows_o(fp_rows_b)
  );

  jc_fp_csa #(
      .ROWS_IN(ROWS_B),
      .WIDTH  (FP_PROD_W)
  ) u_csa_c (
      .rows_i(fp_rows_b),
      .rows_o(fp_rows_c)
  );

  jc_fp_csa #(
      .ROWS_IN(ROWS_C),
      .WIDTH  (FP_PROD_W)
  ) u_csa_d (
      .rows_i(fp_rows_c),
      .rows_o(fp_rows_d)
  );

  jc_fp_csa #(
      .ROWS_IN(ROWS_D),
      .WIDTH  (FP_PROD_W)
  ) u_csa_e (
      .rows_i(fp_rows_d),
      .rows_o(rows_o)
  );

endmodule
