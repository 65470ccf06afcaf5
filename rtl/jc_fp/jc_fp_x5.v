// X5: rounding and result select

module jc_fp_x5 (
    path_i,
    dbl_i,
    rm_i,
    sign_i,
    exp_i,
    sig_i,
    sticky_i,
    nan_i,
    inf_i,
    inf_sign_i,
    invalid_i,
    aux_i,
    aux_flags_i,
    result_o,
    flags_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_fp_defs.vh"

  input wire [FP_PATH_W-1:0] path_i;
  input wire dbl_i;
  input wire [FRM_W-1:0] rm_i;
  input wire sign_i;
  input wire [FP_EXP_W-1:0] exp_i;
  input wire [FP_RND_W-1:0] sig_i;
  input wire sticky_i;
  input wire nan_i;
  input wire inf_i;
  input wire inf_sign_i;
  input wire invalid_i;
  input wire [XLEN-1:0] aux_i;
  input wire [FP_FLAGS_W-1:0] aux_flags_i;
  output wire [XLEN-1:0] result_o;
  output wire [FP_FLAGS_W-1:0] flags_o;

  wire [XLEN-1:0] fp_rounded;
  wire [FP_FLAGS_W-1:0] fp_round_flags;

  jc_fp_round u_round (
      .dbl_i   (dbl_i),
      .rm_i    (rm_i),
      .sign_i  (sign_i),
      .exp_i   (exp_i),
      .sig_i   (sig_i),
      .sticky_i(sticky_i),
      .result_o(fp_rounded),
      .flags_o (fp_round_flags)
  );

  // Special results: canonical NaN or an exact infinity
  wire [XLEN-1:0] fp_canon = dbl_i ? FP_CANON_D : FP_CANON_S;
  wire [XLEN-1:0] fp_inf = dbl_i ? {inf_sign_i, {FP_EXPF_D_W{1'b1}}, {FP_FRAC_D{1'b0}}} :
      {{(XLEN - FP_SINGLE_W) {1'b1}}, inf_sign_i, {FP_EXPF_S_W{1'b1}}, {FP_FRAC_S{1'b0}}};
  wire [FP_FLAGS_W-1:0] fp_special_flags = {invalid_i, {(FP_FLAGS_W - 1) {1'b0}}};

  assign result_o = (path_i != FP_PATH_ROUND) ? aux_i : nan_i ? fp_canon : inf_i ? fp_inf :
      fp_rounded;
  assign flags_o = (path_i != FP_PATH_ROUND) ? aux_flags_i : (nan_i || inf_i) ?
      fp_special_flags : fp_round_flags;

endmodule
