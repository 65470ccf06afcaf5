// Load/store unit constants

// Pipes, dispatch lanes and operation kinds in a pipe
localparam LSU_PIPES = 2;
localparam LSU_LANES = DECODE_W;
localparam LSU_OFFERS = 4;
localparam LSU_OFFER_CNT_W = 3;
localparam LSU_KIND_W = 2;
localparam [LSU_KIND_W-1:0] LK_LOAD = 2'd0;
localparam [LSU_KIND_W-1:0] LK_STA = 2'd1;
localparam [LSU_KIND_W-1:0] LK_STD = 2'd2;

// Granule address (bits 39:3) and byte masks of the aligned 8-byte word
localparam GRAN_W = PADDR_W - 3;
localparam BYTES_W = 8;
localparam VPAGE_W = PC_W - PAGE_OFF_W;
localparam SIZE_W = 2;

// Store queue entry kinds
localparam SK_W = 2;
localparam [SK_W-1:0] SK_STORE = 2'd0;
localparam [SK_W-1:0] SK_LR = 2'd1;
localparam [SK_W-1:0] SK_SC = 2'd2;
localparam [SK_W-1:0] SK_AMO = 2'd3;

// Load queue entry states
localparam LS_W = 3;
localparam [LS_W-1:0] LS_IDLE = 3'd0;
localparam [LS_W-1:0] LS_RPL = 3'd1;
localparam [LS_W-1:0] LS_MISS = 3'd2;
localparam [LS_W-1:0] LS_IOW = 3'd3;
localparam [LS_W-1:0] LS_DONE = 3'd4;

// What a replayed load waits for
localparam WK_W = 3;
localparam [WK_W-1:0] WK_NONE = 3'd0;
localparam [WK_W-1:0] WK_DATA = 3'd1;
localparam [WK_W-1:0] WK_GONE = 3'd2;
localparam [WK_W-1:0] WK_ADDR = 3'd3;
localparam [WK_W-1:0] WK_TLB = 3'd4;
localparam [WK_W-1:0] WK_BAR = 3'd5;

// Outcome of the TG stage of a load
localparam TO_W = 3;
localparam [TO_W-1:0] TO_CACHE = 3'd0;
localparam [TO_W-1:0] TO_EXC = 3'd1;
localparam [TO_W-1:0] TO_RPL = 3'd2;
localparam [TO_W-1:0] TO_IOW = 3'd3;
localparam [TO_W-1:0] TO_INV = 3'd4;

// Outcome of the result stage of a load
localparam RO_W = 3;
localparam [RO_W-1:0] RO_HIT = 3'd0;
localparam [RO_W-1:0] RO_MISS = 3'd1;
localparam [RO_W-1:0] RO_RPL = 3'd2;
localparam [RO_W-1:0] RO_INV = 3'd3;
localparam [RO_W-1:0] RO_POISON = 3'd4;
localparam [RO_W-1:0] RO_LATE = 3'd5;
localparam [RO_W-1:0] RO_ERR = 3'd6;

// jc_dc load status and replay reasons as jc_dc drives them
localparam DCS_W = 3;
localparam [DCS_W-1:0] DCS_HIT = 3'd0;
localparam [DCS_W-1:0] DCS_MISS = 3'd1;
localparam [DCS_W-1:0] DCS_REPLAY = 3'd2;
localparam [DCS_W-1:0] DCS_INV = 3'd3;
localparam [DCS_W-1:0] DCS_POISON = 3'd4;
localparam [DCS_W-1:0] DCS_ERR = 3'd5;
localparam DCR_W = 2;

// jc_mmu DTLB status and walk answers
localparam DST_W = 2;
localparam [DST_W-1:0] DST_OK = 2'd0;
localparam [DST_W-1:0] DST_FAULT = 2'd1;
localparam [DST_W-1:0] DST_WAIT = 2'd2;
localparam [DST_W-1:0] DST_REPLAY = 2'd3;
localparam ANS_W = 2;
localparam [ANS_W-1:0] ANS_RETRY = 2'd0;
localparam [ANS_W-1:0] ANS_FAULT = 2'd1;
localparam [ANS_W-1:0] ANS_INV = 2'd2;

// Locked read-modify-write kinds
localparam LKK_W = 2;
localparam [LKK_W-1:0] LKK_LR = 2'd0;
localparam [LKK_W-1:0] LKK_SC = 2'd1;
localparam [LKK_W-1:0] LKK_AMO = 2'd2;

// Line events
localparam LEV_N = 2;
localparam [0:0] LEV_EVICT = 1'b0;
localparam [0:0] LEV_STORE = 1'b1;

// Store-set predictor
localparam SSIT_N = 128;
localparam SSIT_W = 7;
localparam SSID_N = 32;
localparam SSID_W = 5;
localparam SSP_CLEAR_W = 15;

// Runahead cache: 64 direct-mapped words tagged with hart and address bits 39:9
localparam RAC_N = RA_CACHE_BYTES / 8;
localparam RAC_IDX_W = 6;
localparam RAC_TAG_W = PADDR_W - 9;

// Completion ports and the combined completion index (LQ entries, then SQ entries)
localparam CMP_PORTS = 2;
localparam CQ_N = LQ_N + SQ_N;
localparam CQ_W = 6;

// Head engine states
localparam HE_W = 3;
localparam [HE_W-1:0] HE_IDLE = 3'd0;
localparam [HE_W-1:0] HE_HOLD = 3'd1;
localparam [HE_W-1:0] HE_SEND = 3'd2;
localparam [HE_W-1:0] HE_WAIT = 3'd3;
localparam [HE_W-1:0] HE_WRITE = 3'd4;
localparam [HE_W-1:0] HE_RESULT = 3'd5;
