// Rounding, packing and the overflow, underflow and inexact flags

module jc_fp_round (
    dbl_i,
    rm_i,
    sign_i,
    exp_i,
    sig_i,
    sticky_i,
    result_o,
    flags_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_fp_defs.vh"

  // Positions of the single significand in the rounder input
  localparam S_LSB = FP_RND_W - FP_FRAC_S - 1;
  localparam EXP_D_W = FP_EXPF_D_W;
  localparam EXP_S_W = FP_EXPF_S_W;

  input wire dbl_i;
  input wire [FRM_W-1:0] rm_i;
  input wire sign_i;
  input wire [FP_EXP_W-1:0] exp_i;
  input wire [FP_RND_W-1:0] sig_i;
  input wire sticky_i;
  output wire [XLEN-1:0] result_o;
  output wire [FP_FLAGS_W-1:0] flags_o;

  // Round-up decision for one rounding position
  function round_up;
    input [FRM_W-1:0] rm;
    input sign;
    input lsb;
    input guard;
    input sticky;
    begin
      case (rm)
        RM_RTZ:  round_up = 1'b0;
        RM_RDN:  round_up = (guard || sticky) && sign;
        RM_RUP:  round_up = (guard || sticky) && !sign;
        RM_RMM:  round_up = guard;
        default: round_up = guard && (sticky || lsb);
      endcase
    end
  endfunction

  // Significand, guard and sticky of the format
  wire [FP_SIG_W-1:0] fp_sig = dbl_i ? sig_i[FP_RND_W-1:3] :
      {{(FP_SIG_W - FP_FRAC_S - 1) {1'b0}}, sig_i[FP_RND_W-1:S_LSB]};
  wire fp_guard = dbl_i ? sig_i[2] : sig_i[S_LSB-1];
  wire fp_sticky = sticky_i || (dbl_i ? (|sig_i[1:0]) : (|sig_i[S_LSB-2:0]));
  wire fp_inexact = fp_guard || fp_sticky;
  wire fp_up = round_up(rm_i, sign_i, fp_sig[0], fp_guard, fp_sticky);

  // Increment; a carry out of the significand raises the exponent
  wire [FP_SIG_W:0] fp_sum = {1'b0, fp_sig} + {{FP_SIG_W{1'b0}}, fp_up};
  wire fp_carry = dbl_i ? fp_sum[FP_SIG_W] : fp_sum[FP_FRAC_S+1];
  wire fp_int_bit = fp_carry || (dbl_i ? fp_sum[FP_FRAC_D] : fp_sum[FP_FRAC_S]);
  wire [FP_EXP_W-1:0] fp_exp = exp_i + {{(FP_EXP_W - 1) {1'b0}}, fp_carry};
  wire [FP_FRAC_D-1:0] fp_frac = fp_carry ? {FP_FRAC_D{1'b0}} : fp_sum[FP_FRAC_D-1:0];
  wire [EXP_D_W-1:0] fp_biased = fp_exp[EXP_D_W-1:0] +
      (dbl_i ? FP_BIAS_D[EXP_D_W-1:0] : FP_BIAS_S[EXP_D_W-1:0]);
  wire fp_overflow = fp_int_bit && !fp_exp[FP_EXP_W-1] &&
      (fp_exp > (dbl_i ? FP_EMAX_D : FP_EMAX_S));

  // Tiny after rounding: below the minimum normal even if rounded with one more bit
  wire fp_ones = dbl_i ? (&sig_i[FP_RND_W-2:2]) : (&sig_i[FP_RND_W-2:S_LSB-1]);
  wire fp_guard2 = dbl_i ? sig_i[1] : sig_i[S_LSB-2];
  wire fp_sticky2 = sticky_i || (dbl_i ? sig_i[0] : (|sig_i[S_LSB-3:0]));
  wire fp_up2 = round_up(rm_i, sign_i, 1'b1, fp_guard2, fp_sticky2);
  wire fp_tiny = !sig_i[FP_RND_W-1] && !(fp_ones && fp_up2);

  // Overflow saturates to infinity or the largest finite value
  wire fp_to_inf = (rm_i == RM_RNE) || (rm_i == RM_RMM) || ((rm_i == RM_RUP) && !sign_i) ||
      ((rm_i == RM_RDN) && sign_i);
  wire [EXP_D_W-1:0] fp_exp_d = fp_overflow ? (fp_to_inf ? 11'h7ff : 11'h7fe) :
      fp_int_bit ? fp_biased[EXP_D_W-1:0] : {EXP_D_W{1'b0}};
  wire [EXP_S_W-1:0] fp_exp_s = fp_overflow ? (fp_to_inf ? 8'hff : 8'hfe) :
      fp_int_bit ? fp_biased[EXP_S_W-1:0] : {EXP_S_W{1'b0}};
  wire [FP_FRAC_D-1:0] fp_frac_out = fp_overflow ? {FP_FRAC_D{!fp_to_inf}} : fp_frac;

  assign result_o = dbl_i ? {sign_i, fp_exp_d, fp_frac_out} :
      {{(XLEN - FP_SINGLE_W) {1'b1}}, sign_i, fp_exp_s, fp_frac_out[FP_FRAC_S-1:0]};
  assign flags_o = {
    2'b00, fp_overflow, fp_tiny && fp_inexact && !fp_overflow, fp_inexact || fp_overflow
  };

endmodule
