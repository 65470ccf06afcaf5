// Radix-4 Booth partial products

module jc_ex_mul_booth (
    a_i,
    b_i,
    a_signed_i,
    b_signed_i,
    rows_o
);

  `include "jc_params.vh"

  localparam OPER_W = XLEN + 1;
  localparam DIGITS = (OPER_W + 1) / 2;
  localparam PP_W = OPER_W + 1;
  localparam PROD_W = 2 * XLEN;
  localparam ROWS = DIGITS + 2;
  localparam BITS_W = 2 * DIGITS + 1;

  input wire [XLEN-1:0] a_i;
  input wire [XLEN-1:0] b_i;
  input wire a_signed_i;
  input wire b_signed_i;
  output wire [ROWS*PROD_W-1:0] rows_o;

  // Sum of the sign-bit weights taken out of every row, negated
  function [PROD_W-1:0] sign_constant;
    input integer digits;
    integer digit;
    reg [PROD_W-1:0] total;
    begin
      total = {PROD_W{1'b0}};
      for (digit = 0; digit < digits; digit = digit + 1) begin
        if (PP_W - 1 + 2 * digit < PROD_W) begin
          total = total + ({{(PROD_W - 1) {1'b0}}, 1'b1} << (PP_W - 1 + 2 * digit));
        end
      end
      sign_constant = ~total + {{(PROD_W - 1) {1'b0}}, 1'b1};
    end
  endfunction

  localparam [PROD_W-1:0] SIGN_FIX = sign_constant(DIGITS);

  wire ex_a_sign = a_signed_i && a_i[XLEN-1];
  wire ex_b_sign = b_signed_i && b_i[XLEN-1];
  wire [PP_W-1:0] ex_a_one = {ex_a_sign, ex_a_sign, a_i};
  wire [PP_W-1:0] ex_a_two = {ex_a_sign, a_i, 1'b0};
  wire [BITS_W-1:0] ex_bits = {ex_b_sign, ex_b_sign, b_i, 1'b0};
  wire [PROD_W-1:0] ex_neg_row;

  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [2:0] ex_triple = ex_bits[2*digit+:3];
      wire ex_one = ex_triple[1] ^ ex_triple[0];
      wire ex_two = (ex_triple == 3'b011) || (ex_triple == 3'b100);
      wire ex_neg = ex_triple[2] && !(ex_triple[1] && ex_triple[0]);
      wire [PP_W-1:0] ex_mag = ({PP_W{ex_one}} & ex_a_one) | ({PP_W{ex_two}} & ex_a_two);
      wire [PP_W-1:0] ex_pp = ex_mag ^ {PP_W{ex_neg}};

      // Invert the sign bit; SIGN_FIX takes its weight back
      wire [PROD_W-1:0] ex_row = {{(PROD_W - PP_W) {1'b0}}, !ex_pp[PP_W-1], ex_pp[PP_W-2:0]};

      assign rows_o[digit*PROD_W+:PROD_W] = ex_row << (2 * digit);
      assign ex_neg_row[2*digit+:2] = {1'b0, ex_neg};
    end
  endgenerate

  assign ex_neg_row[PROD_W-1:2*DIGITS] = {(PROD_W - 2 * DIGITS) {1'b0}};
  assign rows_o[DIGITS*PROD_W+:PROD_W] = ex_neg_row;
  assign rows_o[(DIGITS+1)*PROD_W+:PROD_W] = SIGN_FIX;

endmodule
