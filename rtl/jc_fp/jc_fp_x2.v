// X2: product carry-save layers, addend alignment, float-to-integer shift

module jc_fp_x2 (
    rows_i,
    sig_i,
    shift_i,
    eff_sub_i,
    sum_o,
    carry_o,
    f2i_int_o,
    f2i_round_o,
    f2i_sticky_o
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

  // Rows after each carry-save layer of X2
  localparam ROWS_X2 = 8;
  localparam ROWS_A = csa_rows(ROWS_X2);
  localparam ROWS_B = csa_rows(ROWS_A);
  localparam ROWS_C = csa_rows(ROWS_B);
  localparam ROWS_D = csa_rows(ROWS_C);
  localparam ALIGN_W = FP_WIN_W + FP_SIG_W;
  localparam F2I_W = 2 * XLEN;
  localparam HIGH_W = FP_SUM_W - FP_PROD_W - FP_WIN_LOW - 1;

  input wire [ROWS_X2*FP_PROD_W-1:0] rows_i;
  input wire [FP_SIG_W-1:0] sig_i;
  input wire [FP_SHIFT_W-1:0] shift_i;
  input wire eff_sub_i;
  output wire [FP_SUM_W-1:0] sum_o;
  output wire [FP_SUM_W-1:0] carry_o;
  output wire [XLEN-1:0] f2i_int_o;
  output wire f2i_round_o;
  output wire f2i_sticky_o;

  // Product down to two rows
  wire [ROWS_A*FP_PROD_W-1:0] fp_rows_a;
  wire [ROWS_B*FP_PROD_W-1:0] fp_rows_b;
  wire [ROWS_C*FP_PROD_W-1:0] fp_rows_c;
  wire [ROWS_D*FP_PROD_W-1:0] fp_rows_d;

  jc_fp_csa #(
      .ROWS_IN(ROWS_X2),
      .WIDTH  (FP_PROD_W)
  ) u_csa_a (
      .rows_i(rows_i),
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

  // Addend shifted right from the top of the window; bits that fall out become the sticky bit
  wire [ALIGN_W-1:0] fp_aligned = {sig_i, {FP_WIN_W{1'b0}}} >> shift_i;
  wire fp_addend_sticky = |fp_aligned[FP_SIG_W-1:0];
  wire [FP_SUM_W-1:0] fp_addend = {2'b00, fp_aligned[ALIGN_W-1:FP_SIG_W], fp_addend_sticky};
  wire [FP_SUM_W-1:0] fp_addend_eff = eff_sub_i ? ~fp_addend : fp_addend;

  // Product rows above the low window bits, merged with the addend
  wire [FP_SUM_W-1:0] fp_prod_sum = {
    {HIGH_W{1'b0}}, fp_rows_d[FP_PROD_W-1:0], {FP_WIN_LOW{1'b0}}, 1'b0
  };
  wire [FP_SUM_W-1:0] fp_prod_carry = {
    {HIGH_W{1'b0}}, fp_rows_d[2*FP_PROD_W-1:FP_PROD_W], {FP_WIN_LOW{1'b0}}, 1'b0
  };

  jc_fp_csa #(
      .ROWS_IN(3),
      .WIDTH  (FP_SUM_W)
  ) u_csa_merge (
      .rows_i({fp_addend_eff, fp_prod_carry, fp_prod_sum}),
      .rows_o({carry_o, sum_o})
  );

  // Float to integer: units bit lands on bit 64
  wire [F2I_W-1:0] fp_f2i = {sig_i, {(F2I_W - FP_SIG_W) {1'b0}}} >> shift_i;

  assign f2i_int_o = fp_f2i[F2I_W-1:XLEN];
  assign f2i_round_o = fp_f2i[XLEN-1];
  assign f2i_sticky_o = |fp_f2i[XLEN-2:0];

endmodule
