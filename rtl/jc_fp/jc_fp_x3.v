// X3: carry-propagate add and magnitude, float-to-integer rounding

module jc_fp_x3 (
    int_to_fp_i,
    sum_i,
    carry_i,
    sign_i,
    add_sign_i,
    eff_sub_i,
    int_mag_i,
    rm_i,
    f2i_int_i,
    f2i_round_i,
    f2i_sticky_i,
    mag_o,
    sign_o,
    f2i_mag_o,
    f2i_carry_o,
    f2i_inexact_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_fp_defs.vh"

  localparam INT_PAD = FP_MAG_W - XLEN;

  input wire int_to_fp_i;
  input wire [FP_SUM_W-1:0] sum_i;
  input wire [FP_SUM_W-1:0] carry_i;
  input wire sign_i;
  input wire add_sign_i;
  input wire eff_sub_i;
  input wire [XLEN-1:0] int_mag_i;
  input wire [FRM_W-1:0] rm_i;
  input wire [XLEN-1:0] f2i_int_i;
  input wire f2i_round_i;
  input wire f2i_sticky_i;
  output wire [FP_MAG_W-1:0] mag_o;
  output wire sign_o;
  output wire [XLEN-1:0] f2i_mag_o;
  output wire f2i_carry_o;
  output wire f2i_inexact_o;

  // Sum and sum plus one; a negative difference is the complement of the first
  wire [FP_MAG_W-1:0] fp_sum0 = sum_i[FP_MAG_W-1:0] + carry_i[FP_MAG_W-1:0];
  wire [FP_SUM_W-1:0] fp_sum1 = sum_i + carry_i + {{(FP_SUM_W - 1) {1'b0}}, 1'b1};
  wire fp_negative = eff_sub_i && fp_sum1[FP_SUM_W-1];
  wire [FP_MAG_W-1:0] fp_mag_sum = !eff_sub_i ? fp_sum0 :
      fp_negative ? ~fp_sum0 : fp_sum1[FP_MAG_W-1:0];

  // Integer to float enters here, units bit at the position of exponent 0
  assign mag_o  = int_to_fp_i ? {int_mag_i, {INT_PAD{1'b0}}} : fp_mag_sum;
  assign sign_o = fp_negative ? add_sign_i : sign_i;

  // Float to integer rounding
  wire fp_inexact = f2i_round_i || f2i_sticky_i;
  reg  fp_up;

  always @(*) begin
    case (rm_i)
      RM_RTZ:  fp_up = 1'b0;
      RM_RDN:  fp_up = fp_inexact && sign_i;
      RM_RUP:  fp_up = fp_inexact && !sign_i;
      RM_RMM:  fp_up = f2i_round_i;
      default: fp_up = f2i_round_i && (f2i_sticky_i || f2i_int_i[0]);
    endcase
  end

  assign {f2i_carry_o, f2i_mag_o} = {1'b0, f2i_int_i} + {{XLEN{1'b0}}, fp_up};
  assign f2i_inexact_o = fp_inexact;

endmodule
