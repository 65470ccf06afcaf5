// Floating-point unit constants

// Unpacked operands
localparam FP_SIG_W = 53;
localparam FP_EXP_W = 14;
localparam FP_FRAC_D = 52;
localparam FP_FRAC_S = 23;
localparam FP_SINGLE_W = 32;
localparam FP_EXPF_D_W = 11;
localparam FP_EXPF_S_W = 8;
localparam FP_SIG_PAD_S = FP_SIG_W - FP_FRAC_S - 1;

// Exponent limits, unbiased, in FP_EXP_W-bit two's complement
localparam [FP_EXP_W-1:0] FP_BIAS_D = 14'd1023;
localparam [FP_EXP_W-1:0] FP_BIAS_S = 14'd127;
localparam [FP_EXP_W-1:0] FP_EMAX_D = 14'd1023;
localparam [FP_EXP_W-1:0] FP_EMAX_S = 14'd127;
localparam [FP_EXP_W-1:0] FP_EMIN_D = 14'd0 - 14'd1022;
localparam [FP_EXP_W-1:0] FP_EMIN_S = 14'd0 - 14'd126;

// Exception flags, in fflags order
localparam FP_FLAGS_W = 5;
localparam FLAG_NV = 4;
localparam FLAG_DZ = 3;
localparam FLAG_OF = 2;
localparam FLAG_UF = 1;
localparam FLAG_NX = 0;


// Rounding mode field
localparam FRM_W = 3;

// Canonical NaNs and FCLASS width
localparam [XLEN-1:0] FP_CANON_D = 64'h7ff8_0000_0000_0000;
localparam [XLEN-1:0] FP_CANON_S = 64'hffff_ffff_7fc0_0000;
localparam FP_CLASS_W = 10;

// Product, addend window and sum. The product sits three bits above the bottom of the
// window, so that an addend shifted out below it stays below the guard bit even when one
// multiplicand is subnormal. Bit 0 of the sum is the addend's sticky bit.
localparam FP_PROD_W = 2 * FP_SIG_W;
localparam FP_PP_ROWS = FP_SIG_W;
localparam FP_WIN_LOW = 3;
localparam FP_WIN_W = 3 * FP_SIG_W + 2 + FP_WIN_LOW;
localparam FP_SUM_W = FP_WIN_W + 3;
localparam FP_MAG_W = FP_SUM_W - 1;
localparam [FP_EXP_W-1:0] FP_ALIGN_OFFSET = 14'd56;
localparam FP_SHIFT_W = 8;
localparam [FP_SHIFT_W-1:0] FP_ALIGN_MAX = FP_WIN_W;
localparam [FP_SHIFT_W-1:0] FP_NORM_MAX = FP_MAG_W;

// Rounder input: integer bit, 52 fraction bits and three more below
localparam FP_RND_W = FP_SIG_W + 3;

// Integer conversions
localparam FP_CVT_SH_W = 7;
localparam [FP_EXP_W-1:0] FP_I2F_TOP = 14'd62;
localparam [FP_EXP_W-1:0] FP_F2I_UNITS = 14'd63;
localparam [FP_CVT_SH_W-1:0] FP_F2I_SH_MAX = 7'd65;

// Pipeline metadata and result paths
localparam FP_PATH_W = 2;
localparam [FP_PATH_W-1:0] FP_PATH_ROUND = 2'd0;
localparam [FP_PATH_W-1:0] FP_PATH_MISC = 2'd1;
localparam [FP_PATH_W-1:0] FP_PATH_F2I = 2'd2;
