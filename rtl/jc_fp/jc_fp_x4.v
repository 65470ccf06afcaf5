// X4: normalization, float-to-integer range check

module jc_fp_x4 (
    mag_i,
    sign_i,
    eff_sub_i,
    exp_top_i,
    norm_lim_i,
    rm_i,
    cvt_i,
    f2i_mag_i,
    f2i_carry_i,
    f2i_inexact_i,
    f2i_nan_i,
    f2i_big_i,
    sig_o,
    sticky_o,
    exp_o,
    sign_o,
    f2i_result_o,
    f2i_flags_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_fp_defs.vh"

  localparam WORD_W = 32;
  localparam STICKY_W = FP_MAG_W - FP_RND_W;

  input wire [FP_MAG_W-1:0] mag_i;
  input wire sign_i;
  input wire eff_sub_i;
  input wire [FP_EXP_W-1:0] exp_top_i;
  input wire [FP_SHIFT_W-1:0] norm_lim_i;
  input wire [FRM_W-1:0] rm_i;
  input wire [DU_CVT_W-1:0] cvt_i;
  input wire [XLEN-1:0] f2i_mag_i;
  input wire f2i_carry_i;
  input wire f2i_inexact_i;
  input wire f2i_nan_i;
  input wire f2i_big_i;
  output wire [FP_RND_W-1:0] sig_o;
  output wire sticky_o;
  output wire [FP_EXP_W-1:0] exp_o;
  output wire sign_o;
  output wire [XLEN-1:0] f2i_result_o;
  output wire [FP_FLAGS_W-1:0] f2i_flags_o;

  // Leading zeros, limited so that the exponent stays at or above the minimum
  wire [FP_SHIFT_W-1:0] fp_lzc;

  jc_fp_lzc #(
      .WIDTH(FP_MAG_W),
      .CNT_W(FP_SHIFT_W)
  ) u_lzc (
      .value_i(mag_i),
      .count_o(fp_lzc)
  );

  wire [FP_SHIFT_W-1:0] fp_shift = (fp_lzc < norm_lim_i) ? fp_lzc : norm_lim_i;
  wire [FP_MAG_W-1:0] fp_norm = mag_i << fp_shift;
  wire fp_zero = (fp_lzc == FP_NORM_MAX);

  assign sig_o = fp_norm[FP_MAG_W-1:STICKY_W];
  assign sticky_o = |fp_norm[STICKY_W-1:0];
  assign exp_o = exp_top_i + {{(FP_EXP_W - 1) {1'b0}}, 1'b1} -
      {{(FP_EXP_W - FP_SHIFT_W) {1'b0}}, fp_shift};

  // An exact zero from cancellation is -0 only when rounding down
  assign sign_o = (fp_zero && eff_sub_i) ? (rm_i == RM_RDN) : sign_i;

  // Float to integer: range per destination
  wire fp_word = (cvt_i == CVT_W) || (cvt_i == CVT_WU);
  wire fp_unsigned = (cvt_i == CVT_WU) || (cvt_i == CVT_LU);
  wire fp_mag_zero = !f2i_carry_i && (f2i_mag_i == {XLEN{1'b0}});
  wire fp_above_w = f2i_carry_i || (|f2i_mag_i[XLEN-1:WORD_W-1]);
  wire fp_beyond_w = f2i_carry_i || (|f2i_mag_i[XLEN-1:WORD_W]) ||
      (f2i_mag_i[WORD_W-1] && (|f2i_mag_i[WORD_W-2:0]));
  wire fp_above_wu = f2i_carry_i || (|f2i_mag_i[XLEN-1:WORD_W]);
  wire fp_above_l = f2i_carry_i || f2i_mag_i[XLEN-1];
  wire fp_beyond_l = f2i_carry_i || (f2i_mag_i[XLEN-1] && (|f2i_mag_i[XLEN-2:0]));
  reg fp_range;

  always @(*) begin
    case (cvt_i)
      CVT_W:   fp_range = sign_i ? fp_beyond_w : fp_above_w;
      CVT_WU:  fp_range = sign_i ? !fp_mag_zero : fp_above_wu;
      CVT_L:   fp_range = sign_i ? fp_beyond_l : fp_above_l;
      default: fp_range = sign_i ? !fp_mag_zero : f2i_carry_i;
    endcase
  end

  wire fp_invalid = f2i_nan_i || f2i_big_i || fp_range;
  wire fp_high = f2i_nan_i || !sign_i;
  wire [XLEN-1:0] fp_signed = sign_i ? ({XLEN{1'b0}} - f2i_mag_i) : f2i_mag_i;
  reg [XLEN-1:0] fp_limit;

  always @(*) begin
    case ({
      fp_word, fp_unsigned
    })
      2'b10:   fp_limit = fp_high ? 64'h0000_0000_7fff_ffff : 64'hffff_ffff_8000_0000;
      2'b11:   fp_limit = fp_high ? {XLEN{1'b1}} : {XLEN{1'b0}};
      2'b00:   fp_limit = fp_high ? 64'h7fff_ffff_ffff_ffff : 64'h8000_0000_0000_0000;
      default: fp_limit = fp_high ? {XLEN{1'b1}} : {XLEN{1'b0}};
    endcase
  end

  // Word results are sign-extended, unsigned ones too
  wire [XLEN-1:0] fp_in_range = fp_word ?
      {{(XLEN - WORD_W) {fp_signed[WORD_W-1]}}, fp_signed[WORD_W-1:0]} : fp_signed;

  assign f2i_result_o = fp_invalid ? fp_limit : fp_in_range;
  assign f2i_flags_o  = {fp_invalid, 3'b000, !fp_invalid && f2i_inexact_i};

endmodule
