// One radix-4 digit of division or square root

module jc_fp_div_step (
    sqrt_i,
    rem_i,
    quo_i,
    root3_i,
    rad_i,
    div_one_i,
    div_three_i,
    rem_o,
    quo_o,
    root3_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_fp_defs.vh"

  localparam REM_W = 58;
  localparam QUO_W = 56;
  localparam ROOT3_W = 58;
  localparam X_W = REM_W + 4;
  localparam DIGIT_W = 2;
  localparam RAD_DIGIT_W = 4;

  input wire sqrt_i;
  input wire [REM_W-1:0] rem_i;
  input wire [QUO_W-1:0] quo_i;
  input wire [ROOT3_W-1:0] root3_i;
  input wire [RAD_DIGIT_W-1:0] rad_i;
  input wire [FP_SIG_W-1:0] div_one_i;
  input wire [FP_SIG_W+1:0] div_three_i;
  output wire [REM_W-1:0] rem_o;
  output wire [QUO_W-1:0] quo_o;
  output wire [ROOT3_W-1:0] root3_o;

  // Shifted remainder: 4R for division, 16r plus the next radicand digit for square root
  wire [X_W-1:0] fp_x = sqrt_i ? {rem_i, rad_i} : {2'b00, rem_i, 2'b00};

  // Multiples: B, 2B, 3B, or 8q+1, 16q+4, 24q+9 (= 8(3q+1)+1)
  wire [ROOT3_W-1:0] fp_root3_inc1 = root3_i + {{(ROOT3_W - 1) {1'b0}}, 1'b1};
  wire [ROOT3_W-3:0] fp_root3_inc2 = root3_i[ROOT3_W-3:0] + {{(ROOT3_W - 4) {1'b0}}, 2'b10};
  wire [X_W-1:0] fp_m1 = sqrt_i ? {3'b000, quo_i, 3'b001} : {{(X_W - FP_SIG_W) {1'b0}}, div_one_i};
  wire [X_W-1:0] fp_m2 = sqrt_i ? {2'b00, quo_i, 4'b0100} :
      {{(X_W - FP_SIG_W - 1) {1'b0}}, div_one_i, 1'b0};
  wire [X_W-1:0] fp_m3 = sqrt_i ? {1'b0, fp_root3_inc1, 3'b001} :
      {{(X_W - FP_SIG_W - 2) {1'b0}}, div_three_i};

  // Three trial subtractions in parallel
  wire [X_W:0] fp_d1 = {1'b0, fp_x} - {1'b0, fp_m1};
  wire [X_W:0] fp_d2 = {1'b0, fp_x} - {1'b0, fp_m2};
  wire [X_W:0] fp_d3 = {1'b0, fp_x} - {1'b0, fp_m3};

  reg [DIGIT_W-1:0] fp_digit;
  reg [X_W-1:0] fp_rem;
  reg [ROOT3_W-1:0] fp_root3;

  always @(*) begin
    if (!fp_d3[X_W]) begin
      fp_digit = 2'd3;
      fp_rem   = fp_d3[X_W-1:0];
      fp_root3 = {fp_root3_inc2, 2'b01};
    end else if (!fp_d2[X_W]) begin
      fp_digit = 2'd2;
      fp_rem   = fp_d2[X_W-1:0];
      fp_root3 = {fp_root3_inc1[ROOT3_W-3:0], 2'b10};
    end else if (!fp_d1[X_W]) begin
      fp_digit = 2'd1;
      fp_rem   = fp_d1[X_W-1:0];
      fp_root3 = {root3_i[ROOT3_W-3:0], 2'b11};
    end else begin
      fp_digit = 2'd0;
      fp_rem   = fp_x;
      fp_root3 = {root3_i[ROOT3_W-3:0], 2'b00};
    end
  end

  // The new remainder is below the next multiple, so its top bits are zero
  wire [X_W-REM_W-1:0] fp_rem_top_unused = fp_rem[X_W-1:REM_W];

  assign rem_o   = fp_rem[REM_W-1:0];
  assign quo_o   = {quo_i[QUO_W-3:0], fp_digit};
  assign root3_o = fp_root3;

endmodule
