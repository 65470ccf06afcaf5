// Fetch constants

// Fetch block of eight halfwords
localparam HW_N = 8;
localparam HW_W = 3;
localparam HW_BITS = 16;
localparam BLOCK_BITS = FETCH_BYTES * 8;
localparam BLOCK_OFF_W = 4;
localparam BLOCK_PC_W = PC_W - BLOCK_OFF_W;

// L1I rows: one per 16-byte beat, four per line
localparam L1I_BEAT_W = 2;
localparam L1I_ROW_W = L1I_SET_W + L1I_BEAT_W;
localparam L1I_ROWS = L1I_SETS * AXI_BEATS_PER_LINE;
localparam L1I_WAY_W = 2;
localparam L1I_PAR_N = 4;
localparam L1I_ROW_BITS = BLOCK_BITS + L1I_PAR_N;
localparam L1I_TAGW_BITS = L1I_TAG_W + 1;

// Error injection targets and event codes
localparam [2:0] INJ_L1I_TAG = 3'd0;
localparam [2:0] INJ_L1I_DATA = 3'd1;
localparam [2:0] INJ_ITLB = 3'd4;
localparam INJ_POS_W = 8;
localparam EVT_CODE_W = 4;
localparam [EVT_CODE_W-1:0] EVT_REFETCHED = 4'd2;
localparam EVT_ARRAY_W = 3;

// Hart selection
localparam ICOUNT_W = 7;
localparam IQ_COUNT_W = 6;
localparam [IQ_COUNT_W-1:0] FETCH_IQ_LIMIT = 6'd20;
localparam [IQ_COUNT_W-1:0] NARROW_IQ_LIMIT = 6'd28;
localparam [IQ_COUNT_W-1:0] WIDE_IQ_LIMIT = 6'd24;
localparam YIELD_W = 4;

// Fault offset carried in DU_INSN of a fetch fault
localparam [INSN_W-1:0] TVAL_NEXT_HALF = 32'd2;
