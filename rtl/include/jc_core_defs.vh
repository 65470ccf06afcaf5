// Widths of the links between the units

// Fetch blocks and line transfers
localparam FETCH_HW_N = FETCH_BYTES / 2;
localparam FETCH_HW_W = 3;
localparam LINE_BITS = LINE_BYTES * 8;
localparam LINE_BEAT_W = 2;
localparam WORD_BYTES = ECC_DATA_W / 8;
localparam WORD_OFF_W = 3;
localparam ACCESS_SIZE_W = 2;

// Hart counts and caps
localparam INSTQ_CNT_W = 6;
localparam BE_ICOUNT_W = 7;
localparam ICOUNT_W = 8;
localparam USE_CNT_W = 6;
localparam POP_CNT_W = 3;
localparam OFFER_CNT_W = 3;
localparam OPND_N = 3;

// Memory pipes
localparam MEM_PIPES = 2;
localparam P5_KIND_W = 2;
localparam [P5_KIND_W-1:0] P5_KIND_LOAD = 2'd0;
localparam [P5_KIND_W-1:0] P5_KIND_STA = 2'd1;
localparam [P5_KIND_W-1:0] P5_KIND_STD = 2'd2;
localparam CANCEL_WHY_W = 3;
localparam DC_STATUS_W = 3;
localparam DC_REASON_W = 2;
localparam LEV_N = 2;
localparam LOCK_KIND_W = 2;
localparam PTW_STATUS_W = 2;
localparam [PTW_STATUS_W-1:0] PTW_STATUS_OK = 2'd0;
localparam [PTW_STATUS_W-1:0] PTW_STATUS_ERR = 2'd1;
localparam [PTW_STATUS_W-1:0] PTW_STATUS_POISON = 2'd2;
localparam [PTW_STATUS_W-1:0] PTW_STATUS_RAMISS = 2'd3;
localparam MSHR_CNT_W = 5;
localparam PF_EVT_W = 2;

// FP state
localparam FFLAGS_W = 5;
localparam FRM_W = 3;

// Back-invalidate slots, error sources and commit counts
localparam BI_SLOT_W = 2;
localparam ERR_SRC_N = 4;
localparam INSTRET_EVT_W = 3;
