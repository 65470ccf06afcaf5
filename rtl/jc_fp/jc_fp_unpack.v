// Operand unpack

module jc_fp_unpack (
    value_i,
    dbl_i,
    sign_o,
    exp_o,
    sig_o,
    zero_o,
    inf_o,
    nan_o,
    snan_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_fp_defs.vh"

  input wire [XLEN-1:0] value_i;
  input wire dbl_i;
  output wire sign_o;
  output wire [FP_EXP_W-1:0] exp_o;
  output wire [FP_SIG_W-1:0] sig_o;
  output wire zero_o;
  output wire inf_o;
  output wire nan_o;
  output wire snan_o;

  // Replace a single that is not NaN-boxed by the canonical NaN
  wire fp_boxed = &value_i[XLEN-1:FP_SINGLE_W];
  wire [FP_SINGLE_W-1:0] fp_single = fp_boxed ? value_i[FP_SINGLE_W-1:0] :
      FP_CANON_S[FP_SINGLE_W-1:0];

  // Fields of either format
  wire [FP_EXPF_D_W-1:0] fp_exp_field = dbl_i ? value_i[XLEN-2:FP_FRAC_D] :
      {{(FP_EXPF_D_W - FP_EXPF_S_W) {1'b0}}, fp_single[FP_SINGLE_W-2:FP_FRAC_S]};
  wire [FP_FRAC_D-1:0] fp_frac = dbl_i ? value_i[FP_FRAC_D-1:0] :
      {fp_single[FP_FRAC_S-1:0], {(FP_FRAC_D - FP_FRAC_S) {1'b0}}};
  wire fp_exp_zero = (fp_exp_field == {FP_EXPF_D_W{1'b0}});
  wire fp_exp_ones = dbl_i ? (&value_i[XLEN-2:FP_FRAC_D]) : (&fp_single[FP_SINGLE_W-2:FP_FRAC_S]);
  wire fp_frac_zero = (fp_frac == {FP_FRAC_D{1'b0}});

  // Subnormals take the minimum exponent
  wire [FP_EXP_W-1:0] fp_exp_biased = fp_exp_zero ? {{(FP_EXP_W - 1) {1'b0}}, 1'b1} :
      {{(FP_EXP_W - FP_EXPF_D_W) {1'b0}}, fp_exp_field};

  assign sign_o = dbl_i ? value_i[XLEN-1] : fp_single[FP_SINGLE_W-1];
  assign exp_o  = fp_exp_biased - (dbl_i ? FP_BIAS_D : FP_BIAS_S);
  assign sig_o  = {!fp_exp_zero, fp_frac};
  assign zero_o = fp_exp_zero && fp_frac_zero;
  assign inf_o  = fp_exp_ones && fp_frac_zero;
  assign nan_o  = fp_exp_ones && !fp_frac_zero;
  assign snan_o = fp_exp_ones && !fp_frac_zero && !fp_frac[FP_FRAC_D-1];

endmodule
