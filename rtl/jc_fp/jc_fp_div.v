// Iterative divide and square root

module jc_fp_div (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    valid_i,
    sqrt_i,
    dbl_i,
    rm_i,
    illegal_i,
    prd_i,
    rd_we_i,
    rob_id_i,
    hart_i,
    mask_i,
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
    busy_o,
    wb_req_o,
    wkup_valid_o,
    wkup_prd_o,
    done_o,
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

  localparam REM_W = 58;
  localparam QUO_W = 56;
  localparam ROOT3_W = 58;
  localparam RAD_W = 56;
  localparam RAD_DIGIT_W = 4;
  localparam LZC_W = 6;
  localparam CNT_W = 5;
  localparam DENORM_W = 6;

  // Iterations: 27 (double divide), 28 (double square root), 13 (single)
  localparam [CNT_W-1:0] ITER_DIV_D = 5'd26;
  localparam [CNT_W-1:0] ITER_SQRT_D = 5'd27;
  localparam [CNT_W-1:0] ITER_S = 5'd12;

  // Slot request at W-7, while four iterations remain after this one
  localparam [CNT_W-1:0] REQ_CNT = 5'd5;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] DIV_IDLE = 3'd0;
  localparam [STATE_W-1:0] DIV_NORM = 3'd1;
  localparam [STATE_W-1:0] DIV_SETUP = 3'd2;
  localparam [STATE_W-1:0] DIV_ITER = 3'd3;
  localparam [STATE_W-1:0] DIV_POST = 3'd4;
  localparam [STATE_W-1:0] DIV_ROUND = 3'd5;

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
  input wire sqrt_i;
  input wire dbl_i;
  input wire [FRM_W-1:0] rm_i;
  input wire illegal_i;
  input wire [PREG_W-1:0] prd_i;
  input wire rd_we_i;
  input wire [ROB_ID_W-1:0] rob_id_i;
  input wire [HART_W-1:0] hart_i;
  input wire [BR_MASK_W-1:0] mask_i;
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

  // Issue side
  output wire busy_o;
  output wire wb_req_o;
  output wire wkup_valid_o;
  output wire [PREG_W-1:0] wkup_prd_o;

  // Result in the last cycle before the write-back
  output wire done_o;
  output wire [XLEN-1:0] result_o;
  output wire [FP_FLAGS_W-1:0] flags_o;
  output wire illegal_o;
  output wire [PREG_W-1:0] prd_o;
  output wire rd_we_o;
  output wire [ROB_ID_W-1:0] rob_id_o;
  output wire [HART_W-1:0] hart_o;
  output wire [BR_MASK_W-1:0] mask_o;

  // Control state
  reg [STATE_W-1:0] fp_state;
  reg [CNT_W-1:0] fp_cnt;
  reg fp_req;

  // Operation
  reg fp_sqrt;
  reg fp_dbl;
  reg [FRM_W-1:0] fp_rm;
  reg fp_illegal;
  reg [PREG_W-1:0] fp_prd;
  reg fp_rd_we;
  reg [ROB_ID_W-1:0] fp_rob_id;
  reg [HART_W-1:0] fp_hart;
  reg [BR_MASK_W-1:0] fp_mask;

  // Special results, decided at accept
  reg fp_sign;
  reg fp_res_nan;
  reg fp_res_inf;
  reg fp_res_zero;
  reg fp_nv;
  reg fp_dz;

  // Operands and recurrence
  reg [FP_EXP_W-1:0] fp_a_exp;
  reg [FP_SIG_W-1:0] fp_a_sig;
  reg [FP_EXP_W-1:0] fp_b_exp;
  reg [FP_SIG_W-1:0] fp_b_sig;
  reg [FP_EXP_W-1:0] fp_exp;
  reg [FP_SIG_W+1:0] fp_b_three;
  reg [REM_W-1:0] fp_rem;
  reg [QUO_W-1:0] fp_quo;
  reg [ROOT3_W-1:0] fp_root3;
  reg [RAD_W-1:0] fp_rad;

  // Rounder input
  reg [FP_RND_W-1:0] fp_rnd_sig;
  reg fp_rnd_sticky;
  reg [FP_EXP_W-1:0] fp_rnd_exp;

  wire fp_busy_state = (fp_state != DIV_IDLE);
  wire fp_alive;

  jc_fp_kill u_kill (
      .valid_i         (fp_busy_state),
      .mask_i          (fp_mask),
      .hart_i          (fp_hart),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (fp_alive)
  );

  wire [BR_MASK_W-1:0] fp_clear = brk_valid_i ?
      ({{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i) : {BR_MASK_W{1'b0}};
  wire fp_accept = valid_i && ((fp_state == DIV_IDLE) || (fp_state == DIV_ROUND));

  // Special operands
  wire fp_div_nan_in = a_nan_i || b_nan_i;
  wire fp_div_invalid = (a_zero_i && b_zero_i) || (a_inf_i && b_inf_i);
  wire fp_div_nan = fp_div_nan_in || fp_div_invalid;
  wire fp_div_inf = !fp_div_nan && (a_inf_i || b_zero_i);
  wire fp_sqrt_invalid = a_sign_i && !a_zero_i && !a_nan_i;
  wire fp_sqrt_nan = a_nan_i || fp_sqrt_invalid;

  // NORM: normalize subnormal significands
  wire [LZC_W-1:0] fp_a_lzc;
  wire [LZC_W-1:0] fp_b_lzc;

  jc_fp_lzc #(
      .WIDTH(FP_SIG_W),
      .CNT_W(LZC_W)
  ) u_lzc_a (
      .value_i(fp_a_sig),
      .count_o(fp_a_lzc)
  );

  jc_fp_lzc #(
      .WIDTH(FP_SIG_W),
      .CNT_W(LZC_W)
  ) u_lzc_b (
      .value_i(fp_b_sig),
      .count_o(fp_b_lzc)
  );

  // SETUP: first quotient bit, three times the divisor, radicand with an even exponent
  wire [FP_SIG_W:0] fp_a_minus_b = {1'b0, fp_a_sig} - {1'b0, fp_b_sig};
  wire fp_a_ge_b = !fp_a_minus_b[FP_SIG_W];
  wire fp_odd = fp_a_exp[0];
  wire [FP_EXP_W-1:0] fp_sqrt_even = fp_a_exp - {{(FP_EXP_W - 1) {1'b0}}, fp_odd};
  wire [FP_SIG_W:0] fp_radicand = fp_odd ? {fp_a_sig, 1'b0} : {1'b0, fp_a_sig};
  wire [CNT_W-1:0] fp_iters = !fp_dbl ? ITER_S : fp_sqrt ? ITER_SQRT_D : ITER_DIV_D;

  // ITER
  wire [REM_W-1:0] fp_step_rem;
  wire [QUO_W-1:0] fp_step_quo;
  wire [ROOT3_W-1:0] fp_step_root3;

  jc_fp_div_step u_step (
      .sqrt_i     (fp_sqrt),
      .rem_i      (fp_rem),
      .quo_i      (fp_quo),
      .root3_i    (fp_root3),
      .rad_i      (fp_rad[RAD_W-1:RAD_W-RAD_DIGIT_W]),
      .div_one_i  (fp_b_sig),
      .div_three_i(fp_b_three),
      .rem_o      (fp_step_rem),
      .quo_o      (fp_step_quo),
      .root3_o    (fp_step_root3)
  );

  // POST: place the leading one, then shift right below the minimum exponent
  reg [FP_RND_W-1:0] fp_post_sig;
  reg [FP_EXP_W-1:0] fp_post_exp;

  always @(*) begin
    case ({
      fp_sqrt, fp_dbl
    })
      2'b01: begin
        fp_post_sig = fp_quo[54] ? {fp_quo[54:0], 1'b0} : {fp_quo[53:0], 2'b00};
        fp_post_exp = fp_exp - {{(FP_EXP_W - 1) {1'b0}}, !fp_quo[54]};
      end
      2'b00: begin
        fp_post_sig = fp_quo[26] ? {fp_quo[26:0], 29'd0} : {fp_quo[25:0], 30'd0};
        fp_post_exp = fp_exp - {{(FP_EXP_W - 1) {1'b0}}, !fp_quo[26]};
      end
      2'b11: begin
        fp_post_sig = fp_quo[55:0];
        fp_post_exp = fp_exp;
      end
      default: begin
        fp_post_sig = {fp_quo[25:0], 30'd0};
        fp_post_exp = fp_exp;
      end
    endcase
  end

  wire [FP_EXP_W-1:0] fp_emin = fp_dbl ? FP_EMIN_D : FP_EMIN_S;
  wire [FP_EXP_W-1:0] fp_under = fp_emin - fp_post_exp;
  wire fp_tiny = !fp_under[FP_EXP_W-1] && (fp_under != {FP_EXP_W{1'b0}});
  wire fp_all_out = fp_under > {{(FP_EXP_W - DENORM_W) {1'b0}}, 6'd57};
  wire [DENORM_W-1:0] fp_denorm = !fp_tiny ? {DENORM_W{1'b0}} : fp_all_out ? 6'd57 :
      fp_under[DENORM_W-1:0];
  wire [2*FP_RND_W-1:0] fp_shifted = {fp_post_sig, {FP_RND_W{1'b0}}} >> fp_denorm;
  wire fp_post_sticky = (|fp_rem) || (|fp_shifted[FP_RND_W-1:0]);

  // State machine
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fp_state <= DIV_IDLE;
      fp_cnt   <= {CNT_W{1'b0}};
      fp_req   <= 1'b0;
    end else begin
      fp_req <= fp_alive && (fp_state == DIV_ITER) && (fp_cnt == REQ_CNT);
      case (fp_state)
        DIV_NORM: fp_state <= fp_alive ? DIV_SETUP : DIV_IDLE;
        DIV_SETUP: begin
          fp_state <= fp_alive ? DIV_ITER : DIV_IDLE;
          fp_cnt   <= fp_iters;
        end
        DIV_ITER: begin
          if (!fp_alive) begin
            fp_state <= DIV_IDLE;
          end else if (fp_cnt == {CNT_W{1'b0}}) begin
            fp_state <= DIV_POST;
          end
          fp_cnt <= fp_cnt - {{(CNT_W - 1) {1'b0}}, 1'b1};
        end
        DIV_POST: fp_state <= fp_alive ? DIV_ROUND : DIV_IDLE;
        default:  fp_state <= fp_accept ? DIV_NORM : DIV_IDLE;
      endcase
    end
  end

  // Operation fields, taken at accept; the mask loses resolved branches
  always @(posedge clk_i) begin
    if (fp_accept) begin
      fp_sqrt <= sqrt_i;
      fp_dbl <= dbl_i;
      fp_rm <= rm_i;
      fp_illegal <= illegal_i;
      fp_prd <= prd_i;
      fp_rd_we <= rd_we_i;
      fp_rob_id <= rob_id_i;
      fp_hart <= hart_i;
      fp_mask <= mask_i;
      fp_sign <= sqrt_i ? a_sign_i : (a_sign_i ^ b_sign_i);
      fp_res_nan <= sqrt_i ? fp_sqrt_nan : fp_div_nan;
      fp_res_inf <= sqrt_i ? (!fp_sqrt_nan && a_inf_i) : fp_div_inf;
      fp_res_zero <= sqrt_i ? (!fp_sqrt_nan && a_zero_i) :
          (!fp_div_nan && !fp_div_inf && (a_zero_i || b_inf_i));
      fp_nv <= sqrt_i ? (a_snan_i || fp_sqrt_invalid) : (a_snan_i || b_snan_i || fp_div_invalid);
      fp_dz <= !sqrt_i && !fp_div_nan_in && b_zero_i && !a_zero_i && !a_inf_i;
    end else begin
      fp_mask <= fp_mask & ~fp_clear;
    end
  end

  // Datapath per state; an accept comes only in IDLE or ROUND
  always @(posedge clk_i) begin
    if (fp_accept) begin
      fp_a_exp <= a_exp_i;
      fp_a_sig <= a_sig_i;
      fp_b_exp <= b_exp_i;
      fp_b_sig <= b_sig_i;
    end
    case (fp_state)
      DIV_NORM: begin
        fp_a_sig <= fp_a_sig << fp_a_lzc;
        fp_a_exp <= fp_a_exp - {{(FP_EXP_W - LZC_W) {1'b0}}, fp_a_lzc};
        fp_b_sig <= fp_b_sig << fp_b_lzc;
        fp_b_exp <= fp_b_exp - {{(FP_EXP_W - LZC_W) {1'b0}}, fp_b_lzc};
      end
      DIV_SETUP: begin
        fp_b_three <= {1'b0, fp_b_sig, 1'b0} + {2'b00, fp_b_sig};
        fp_root3   <= {ROOT3_W{1'b0}};
        if (fp_sqrt) begin
          fp_exp <= {fp_sqrt_even[FP_EXP_W-1], fp_sqrt_even[FP_EXP_W-1:1]};
          fp_rem <= {REM_W{1'b0}};
          fp_quo <= {QUO_W{1'b0}};
          fp_rad <= {fp_radicand, 2'b00};
        end else begin
          fp_exp <= fp_a_exp - fp_b_exp;
          fp_rem <= {
            {(REM_W - FP_SIG_W) {1'b0}}, fp_a_ge_b ? fp_a_minus_b[FP_SIG_W-1:0] : fp_a_sig
          };
          fp_quo <= {{(QUO_W - 1) {1'b0}}, fp_a_ge_b};
          fp_rad <= {RAD_W{1'b0}};
        end
      end
      DIV_ITER: begin
        fp_rem   <= fp_step_rem;
        fp_quo   <= fp_step_quo;
        fp_root3 <= fp_step_root3;
        fp_rad   <= {fp_rad[RAD_W-RAD_DIGIT_W-1:0], {RAD_DIGIT_W{1'b0}}};
      end
      DIV_POST: begin
        fp_rnd_sig <= fp_shifted[2*FP_RND_W-1:FP_RND_W];
        fp_rnd_sticky <= fp_post_sticky;
        fp_rnd_exp <= fp_tiny ? fp_emin : fp_post_exp;
      end
      default: begin
      end
    endcase
  end

  // ROUND
  wire [XLEN-1:0] fp_rounded;
  wire [FP_FLAGS_W-1:0] fp_round_flags;

  jc_fp_round u_round (
      .dbl_i   (fp_dbl),
      .rm_i    (fp_rm),
      .sign_i  (fp_sign),
      .exp_i   (fp_rnd_exp),
      .sig_i   (fp_rnd_sig),
      .sticky_i(fp_rnd_sticky),
      .result_o(fp_rounded),
      .flags_o (fp_round_flags)
  );

  wire [XLEN-1:0] fp_canon = fp_dbl ? FP_CANON_D : FP_CANON_S;
  wire [XLEN-1:0] fp_inf = fp_dbl ? {fp_sign, {FP_EXPF_D_W{1'b1}}, {FP_FRAC_D{1'b0}}} :
      {{(XLEN - FP_SINGLE_W) {1'b1}}, fp_sign, {FP_EXPF_S_W{1'b1}}, {FP_FRAC_S{1'b0}}};
  wire [XLEN-1:0] fp_zero = fp_dbl ? {fp_sign, {(XLEN - 1) {1'b0}}} :
      {{(XLEN - FP_SINGLE_W) {1'b1}}, fp_sign, {(FP_SINGLE_W - 1) {1'b0}}};

  assign result_o = fp_res_nan ? fp_canon : fp_res_inf ? fp_inf : fp_res_zero ? fp_zero :
      fp_rounded;
  assign flags_o = fp_res_nan ? {fp_nv, {(FP_FLAGS_W - 1) {1'b0}}} :
      fp_res_inf ? {1'b0, fp_dz, {(FP_FLAGS_W - 2) {1'b0}}} :
      fp_res_zero ? {FP_FLAGS_W{1'b0}} : fp_round_flags;

  // Issue-side timing: busy until W-4, request at W-7, wakeup at W-2
  assign busy_o = fp_busy_state && (fp_state != DIV_POST) && (fp_state != DIV_ROUND) &&
      !((fp_state == DIV_ITER) && (fp_cnt == {CNT_W{1'b0}}));
  assign wb_req_o = fp_req;
  assign wkup_valid_o = fp_alive && (fp_state == DIV_POST) && fp_rd_we;
  assign wkup_prd_o = fp_prd;

  assign done_o = fp_alive && (fp_state == DIV_ROUND);
  assign illegal_o = fp_illegal;
  assign prd_o = fp_prd;
  assign rd_we_o = fp_rd_we;
  assign rob_id_o = fp_rob_id;
  assign hart_o = fp_hart;
  assign mask_o = fp_mask & ~fp_clear;

endmodule
