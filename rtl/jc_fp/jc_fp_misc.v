// Sign injection, min and max, compares, classify and moves

module jc_fp_misc (
    op_i,
    dbl_i,
    rs1_i,
    rs2_i,
    a_sig_msb_i,
    a_zero_i,
    a_inf_i,
    a_nan_i,
    a_snan_i,
    b_zero_i,
    b_nan_i,
    b_snan_i,
    result_o,
    flags_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_fp_defs.vh"

  localparam MAG_W = XLEN - 1;

  input wire [OP_W-1:0] op_i;
  input wire dbl_i;
  input wire [XLEN-1:0] rs1_i;
  input wire [XLEN-1:0] rs2_i;
  input wire a_sig_msb_i;
  input wire a_zero_i;
  input wire a_inf_i;
  input wire a_nan_i;
  input wire a_snan_i;
  input wire b_zero_i;
  input wire b_nan_i;
  input wire b_snan_i;
  output reg [XLEN-1:0] result_o;
  output reg [FP_FLAGS_W-1:0] flags_o;

  localparam [XLEN-FP_SINGLE_W-1:0] BOX = {(XLEN - FP_SINGLE_W) {1'b1}};
  localparam [FP_SINGLE_W-1:0] LOW_ZERO = {FP_SINGLE_W{1'b0}};

  // Operands with the NaN-box rule applied
  wire [FP_SINGLE_W-1:0] fp_a_single = (&rs1_i[XLEN-1:FP_SINGLE_W]) ? rs1_i[FP_SINGLE_W-1:0] :
      FP_CANON_S[FP_SINGLE_W-1:0];
  wire [FP_SINGLE_W-1:0] fp_b_single = (&rs2_i[XLEN-1:FP_SINGLE_W]) ? rs2_i[FP_SINGLE_W-1:0] :
      FP_CANON_S[FP_SINGLE_W-1:0];
  wire [XLEN-1:0] fp_a = dbl_i ? rs1_i : {BOX, fp_a_single};
  wire [XLEN-1:0] fp_b = dbl_i ? rs2_i : {BOX, fp_b_single};
  wire fp_a_sign = dbl_i ? rs1_i[XLEN-1] : fp_a_single[FP_SINGLE_W-1];
  wire fp_b_sign = dbl_i ? rs2_i[XLEN-1] : fp_b_single[FP_SINGLE_W-1];
  wire [MAG_W-1:0] fp_a_mag = dbl_i ? rs1_i[MAG_W-1:0] : {fp_a_single[FP_SINGLE_W-2:0], LOW_ZERO};
  wire [MAG_W-1:0] fp_b_mag = dbl_i ? rs2_i[MAG_W-1:0] : {fp_b_single[FP_SINGLE_W-2:0], LOW_ZERO};

  // Ordering of two non-NaN values
  wire fp_mag_lt = fp_a_mag < fp_b_mag;
  wire fp_mag_eq = fp_a_mag == fp_b_mag;
  wire fp_both_zero = a_zero_i && b_zero_i;
  wire fp_any_nan = a_nan_i || b_nan_i;
  wire fp_any_snan = a_snan_i || b_snan_i;
  wire fp_signed_lt = (fp_a_sign != fp_b_sign) ? fp_a_sign :
      (fp_a_sign ? (!fp_mag_lt && !fp_mag_eq) : fp_mag_lt);
  wire fp_eq = !fp_any_nan && (fp_both_zero || (fp_mag_eq && (fp_a_sign == fp_b_sign)));
  wire fp_lt = !fp_any_nan && !fp_both_zero && fp_signed_lt;

  // Minimum and maximum, with -0 below +0
  wire [XLEN-1:0] fp_canon = dbl_i ? FP_CANON_D : FP_CANON_S;
  wire [XLEN-1:0] fp_min = fp_signed_lt ? fp_a : fp_b;
  wire [XLEN-1:0] fp_max = fp_signed_lt ? fp_b : fp_a;
  wire [XLEN-1:0] fp_minmax = (a_nan_i && b_nan_i) ? fp_canon : a_nan_i ? fp_b : b_nan_i ? fp_a :
      (op_i == OP_FP_MIN) ? fp_min : fp_max;

  // Sign injection
  wire fp_inject = (op_i == OP_FP_SGNJ) ? fp_b_sign : (op_i == OP_FP_SGNJN) ? !fp_b_sign :
      (fp_a_sign ^ fp_b_sign);
  wire [XLEN-1:0] fp_sgnj = dbl_i ? {fp_inject, rs1_i[XLEN-2:0]} :
      {BOX, fp_inject, fp_a_single[FP_SINGLE_W-2:0]};

  // Class mask
  wire fp_a_sub = !a_sig_msb_i && !a_zero_i;
  wire fp_a_normal = a_sig_msb_i && !a_inf_i && !a_nan_i;
  wire [FP_CLASS_W-1:0] fp_class = {
    a_nan_i && !a_snan_i,
    a_snan_i,
    !fp_a_sign && a_inf_i,
    !fp_a_sign && fp_a_normal,
    !fp_a_sign && fp_a_sub,
    !fp_a_sign && a_zero_i,
    fp_a_sign && a_zero_i,
    fp_a_sign && fp_a_sub,
    fp_a_sign && fp_a_normal,
    fp_a_sign && a_inf_i
  };

  // Moves keep the raw bits
  wire [XLEN-1:0] fp_mv_x = dbl_i ? rs1_i :
      {{(XLEN - FP_SINGLE_W) {rs1_i[FP_SINGLE_W-1]}}, rs1_i[FP_SINGLE_W-1:0]};
  wire [XLEN-1:0] fp_mv_f = dbl_i ? rs1_i : {BOX, rs1_i[FP_SINGLE_W-1:0]};

  always @(*) begin
    result_o = {XLEN{1'b0}};
    flags_o  = {FP_FLAGS_W{1'b0}};
    case (op_i)
      OP_FP_SGNJ, OP_FP_SGNJN, OP_FP_SGNJX: result_o = fp_sgnj;
      OP_FP_MIN, OP_FP_MAX: begin
        result_o = fp_minmax;
        flags_o[FLAG_NV] = fp_any_snan;
      end
      OP_FP_EQ: begin
        result_o[0] = fp_eq;
        flags_o[FLAG_NV] = fp_any_snan;
      end
      OP_FP_LT: begin
        result_o[0] = fp_lt;
        flags_o[FLAG_NV] = fp_any_nan;
      end
      OP_FP_LE: begin
        result_o[0] = fp_lt || fp_eq;
        flags_o[FLAG_NV] = fp_any_nan;
      end
      OP_FP_CLASS: result_o[FP_CLASS_W-1:0] = fp_class;
      OP_FP_MV_X_F: result_o = fp_mv_x;
      OP_FP_MV_F_X: result_o = fp_mv_f;
      default: result_o = {XLEN{1'b0}};
    endcase
  end

endmodule
