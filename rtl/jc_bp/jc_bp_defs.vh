// Branch predictor constants

// Fetch block geometry
localparam BP_POS_N = 8;
localparam BP_POS_W = 3;
localparam BP_CNT_W = 4;
localparam BP_BLK_W = PC_W - 4;
localparam BP_TAGE_BLK_W = 19;
localparam BP_BIM_BLK_W = 9;
localparam BP_BTB_HI_W = BP_BLK_W - 8;

// Global history
localparam BP_HIST_W = 64;

// Tagged tables, history lengths 8, 16, 32 and 64
localparam BP_TAGE_N = 4;
localparam [4*8-1:0] BP_TAGE_HLEN = {8'd64, 8'd32, 8'd16, 8'd8};
localparam BP_TAGE_ROWS = 512;
localparam BP_TAGE_IDX_W = 9;
localparam BP_TAGE_TAG_W = 10;
localparam BP_TAGE_WAYS = 2;
localparam BP_TAGE_CTR_W = 3;
localparam BP_TAGE_U_W = 2;

// Tagged entry fields
localparam BP_TE_U_LSB = 0;
localparam BP_TE_CTR_LSB = BP_TE_U_LSB + BP_TAGE_U_W;
localparam BP_TE_POS_LSB = BP_TE_CTR_LSB + BP_TAGE_CTR_W;
localparam BP_TE_TAG_LSB = BP_TE_POS_LSB + BP_POS_W;
localparam BP_TE_VALID_BIT = BP_TE_TAG_LSB + BP_TAGE_TAG_W;
localparam BP_TE_W = BP_TE_VALID_BIT + 1;
localparam BP_TROW_W = BP_TAGE_WAYS * BP_TE_W;

// Bimodal table, four fetch blocks of eight 2-bit counters a row
localparam BP_BIM_ROWS = 128;
localparam BP_BIM_IDX_W = 7;
localparam BP_BIM_SLOT_W = 2;
localparam BP_BIM_ROW_W = 64;
localparam [BP_BIM_ROW_W-1:0] BP_BIM_INIT = {32{2'b01}};

// Branch target buffer
localparam BP_BTB_SETS = 256;
localparam BP_BTB_SET_W = 8;
localparam BP_BTB_WAYS = 4;
localparam BP_BTB_WAY_W = 2;
localparam BP_BTB_TAG_W = 12;
localparam BP_BTB_FILTER_N = 4;

// Branch target buffer entry fields
localparam BP_BE_TARGET_LSB = 0;
localparam BP_BE_KIND_LSB = BP_BE_TARGET_LSB + PC_W;
localparam BP_BE_POS_LSB = BP_BE_KIND_LSB + BR_KIND_W;
localparam BP_BE_TAG_LSB = BP_BE_POS_LSB + BP_POS_W;
localparam BP_BE_VALID_BIT = BP_BE_TAG_LSB + BP_BTB_TAG_W;
localparam BP_BE_W = BP_BE_VALID_BIT + 1;

// Return stacks
localparam BP_RAS_N = 16;
localparam BP_RAS_PTR_W = 4;

// Prediction queue, per hart
localparam BP_BPQ_N = 1 << BPQ_IDX_W;
localparam BP_BPQ_PTR_W = BPQ_IDX_W + 1;
localparam BP_BPQ_STALL_FREE = 8;

// Per-branch queue entry: rank in its block, end position, older conditionals in its block
localparam BP_QE_RANK_LSB = 0;
localparam BP_QE_POS_LSB = BP_QE_RANK_LSB + BP_POS_W;
localparam BP_QE_NCOND_LSB = BP_QE_POS_LSB + BP_POS_W;
localparam BP_QE_W = BP_QE_NCOND_LSB + BP_POS_W;

// Repair record of a block
localparam BP_RR_HIST_LSB = 0;
localparam BP_RR_TOP_LSB = BP_RR_HIST_LSB + BP_HIST_W;
localparam BP_RR_PTR_LSB = BP_RR_TOP_LSB + PC_W;
localparam BP_RR_BLK_LSB = BP_RR_PTR_LSB + BP_RAS_PTR_W;
localparam BP_RR_W = BP_RR_BLK_LSB + BP_BLK_W;

// Training record of a block
localparam BP_TR_BLK_LSB = 0;
localparam BP_TR_OK_BIT = BP_TR_BLK_LSB + BP_BLK_W;
localparam BP_TR_IDX_LSB = BP_TR_OK_BIT + 1;
localparam BP_TR_TAG_LSB = BP_TR_IDX_LSB + BP_TAGE_N * BP_TAGE_IDX_W;
localparam BP_TR_ROWS_LSB = BP_TR_TAG_LSB + BP_TAGE_N * BP_TAGE_TAG_W;
localparam BP_TR_BROW_LSB = BP_TR_ROWS_LSB + BP_TAGE_N * BP_TROW_W;
localparam BP_TR_BVALID_LSB = BP_TR_BROW_LSB + BP_BIM_ROW_W;
localparam BP_TR_BHIT_LSB = BP_TR_BVALID_LSB + BP_BTB_WAYS;
localparam BP_TR_BPOS_LSB = BP_TR_BHIT_LSB + BP_BTB_WAYS;
localparam BP_TR_W = BP_TR_BPOS_LSB + BP_BTB_WAYS * BP_POS_W;

// Table initialization after reset, one row a cycle
localparam BP_INIT_N = 512;
localparam BP_INIT_W = 9;
