// Data cache constants

// Tags, rows and lines
localparam DC_TAG_CHK_W = 7;
localparam DC_TAG_WORD_W = L1D_TAG_W + DC_TAG_CHK_W;
localparam DC_WAY_W = 3;
localparam DC_ROW_W = L1D_SET_W + DC_WAY_W;
localparam DC_PLRU_W = L1D_WAYS - 1;
localparam DC_LINE_DATA_W = 8 * LINE_BYTES;
localparam DC_BEATS = 4;
localparam DC_BEAT_W = 2;
localparam DC_BEAT_DATA_W = 128;
localparam DC_BEAT_BYTES = 16;
localparam DC_WORD_BYTES = 8;
localparam DC_SIZE_W = 2;
localparam DC_LINES_ALL_BANKS = 8'hFF;

// Check bits that turn a fresh codeword into a double error
localparam [ECC_CHECK_W-1:0] DC_POISON_FLIP = 8'h03;

// Load result status
localparam DC_LD_ST_W = 3;
localparam [2:0] DC_LD_HIT = 3'd0;
localparam [2:0] DC_LD_MISS = 3'd1;
localparam [2:0] DC_LD_REPLAY = 3'd2;
localparam [2:0] DC_LD_INV = 3'd3;
localparam [2:0] DC_LD_POISON = 3'd4;
localparam [2:0] DC_LD_ERR = 3'd5;

// Lines whose failed fill a detached load of a hart waited on
localparam DC_EMARK_N = 4;
localparam DC_EMARK_W = 2;

// Locked access kinds, as jc_lsu sends them
localparam DC_LK_W = 2;
localparam [1:0] DC_LK_LR = 2'd0;
localparam [1:0] DC_LK_SC = 2'd1;
localparam [1:0] DC_LK_AMO = 2'd2;

// MSHR request kinds
localparam DC_MK_W = 2;
localparam [1:0] DC_MK_LOAD = 2'd0;
localparam [1:0] DC_MK_PF = 2'd1;
localparam [1:0] DC_MK_TOUCH = 2'd2;
localparam [1:0] DC_MK_STORE = 2'd3;

// MSHR request outcomes
localparam DC_MO_W = 2;
localparam [1:0] DC_MO_OK = 2'd0;
localparam [1:0] DC_MO_BUSY = 2'd1;
localparam [1:0] DC_MO_FULL = 2'd2;
localparam [1:0] DC_MO_DUP = 2'd3;

// MSHRs each hart keeps for itself in smt2
localparam [4:0] DC_MSHR_RSV = 5'd2;

// MSHR states
localparam DC_MS_W = 3;
localparam [2:0] DC_MS_FREE = 3'd0;
localparam [2:0] DC_MS_REQ = 3'd1;
localparam [2:0] DC_MS_OUT = 3'd2;
localparam [2:0] DC_MS_FILLED = 3'd3;
localparam [2:0] DC_MS_INST = 3'd4;
localparam [2:0] DC_MS_DONE = 3'd5;

// Main pipe operations
localparam DC_OP_W = 3;
localparam [2:0] DC_OP_INSTALL = 3'd0;
localparam [2:0] DC_OP_REPAIR = 3'd1;
localparam [2:0] DC_OP_BI = 3'd2;
localparam [2:0] DC_OP_LOCKRD = 3'd3;
localparam [2:0] DC_OP_LOCKWR = 3'd4;
localparam [2:0] DC_OP_CLEAN = 3'd5;
localparam [2:0] DC_OP_DRAIN = 3'd6;
localparam [2:0] DC_OP_WALK = 3'd7;
localparam DC_REQ_N = 8;

// Repair kinds
localparam DC_RK_W = 2;
localparam [1:0] DC_RK_TAGCHK = 2'd0;
localparam [1:0] DC_RK_SCRUB = 2'd1;
localparam [1:0] DC_RK_INVAL = 2'd2;

// Main pipe outcomes reported at MP2
localparam DC_OC_W = 3;
localparam [2:0] DC_OC_DONE = 3'd0;
localparam [2:0] DC_OC_RETRY = 3'd1;
localparam [2:0] DC_OC_WAIT = 3'd2;
localparam [2:0] DC_OC_DATA = 3'd3;
localparam [2:0] DC_OC_POISON = 3'd4;
localparam [2:0] DC_OC_MISS = 3'd5;
localparam [2:0] DC_OC_EMPTY = 3'd6;
localparam [2:0] DC_OC_INVAL = 3'd7;

// Walker starvation limit against the loads
localparam DC_WALK_STARVE = 8;
localparam DC_WALK_CNT_W = 4;

// Reservation lock time after an LR
localparam DC_RESV_CYCLES = 64;
localparam DC_RESV_CNT_W = 7;

// Line events
localparam [0:0] DC_LEV_EVICT = 1'b0;
localparam [0:0] DC_LEV_STORE = 1'b1;

// Queues
localparam DC_DQ_N = 4;
localparam DC_DQ_IDX_W = 2;
localparam DC_BI_N = 4;
localparam DC_BI_IDX_W = 2;
