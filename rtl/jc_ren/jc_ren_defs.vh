// Rename unit constants

// Group shape
localparam REN_LANES = DECODE_W;
localparam REN_LANE_W = 2;
localparam REN_TAKES = 2;
localparam REN_POP_W = 3;

// Operand slots of a lane, three sources and the previous destination mapping
localparam REN_SRC_N = 4;
localparam REN_OPND_N = 3;
localparam REN_SRC_OLD = 3;

// Free-register pools
localparam REN_POOL_N = 16;
localparam REN_POOL_BANKS = 4;

// Usage, cap and free counts
localparam REN_CNT_W = 6;
localparam REN_ICOUNT_W = 8;
localparam REN_NEED_W = 4;
localparam REN_SUM_W = 8;

// Lane class bits, found at R1
localparam REN_CL_DST = 0;
localparam REN_CL_DFP = 1;
localparam REN_CL_BR = 2;
localparam REN_CL_QA = 3;
localparam REN_CL_QB = 4;
localparam REN_CL_FLEX = 5;
localparam REN_CL_MEM = 6;
localparam REN_CL_MEM2 = 7;
localparam REN_CL_QF = 8;
localparam REN_CL_LQ = 9;
localparam REN_CL_SQ = 10;
localparam REN_CL_NONE = 11;
localparam REN_CL_SUPP = 12;
localparam REN_CL_EXC = 13;
localparam REN_CL_W = 14;

// Resources with a per-hart cap
localparam REN_RES_ROB = 0;
localparam REN_RES_IQA = 1;
localparam REN_RES_IQB = 2;
localparam REN_RES_IQM = 3;
localparam REN_RES_IQF = 4;
localparam REN_RES_LQ = 5;
localparam REN_RES_SQ = 6;
localparam REN_RES_SNAP = 7;
localparam REN_RES_N = 8;
