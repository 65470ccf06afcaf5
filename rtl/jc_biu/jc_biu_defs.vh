// Bus interface unit constants

// Read sources: one per MSHR, one L1I miss per hart, one I/O read
localparam BIU_SRC_FE = MSHR_N;
localparam BIU_SRC_IO = MSHR_N + MAX_HARTS;
localparam BIU_SRC_N = MSHR_N + MAX_HARTS + 1;
localparam BIU_SRC_W = 5;
localparam BIU_LINE_SRC_N = MSHR_N + MAX_HARTS;

// Read IDs and their order queues
localparam BIU_RID_N = 16;
localparam BIU_RIDQ_CNT_W = 2;

// Write IDs and limits
localparam [AXI_ID_W-1:0] BIU_IO_AWID = 4'd8;
localparam BIU_IOW_MAX = 8;

// Back-invalidate slots
localparam BIU_BI_SLOTS = 4;
localparam BIU_BI_SLOT_W = 2;

// Error event sources outside the unit
localparam BIU_ERR_SRC_N = 4;

// Request and response fields
localparam BIU_BEAT_W = 2;
localparam BIU_LINE_DATA_W = 512;
localparam BIU_IO_DATA_W = 64;
localparam BIU_IO_STRB_W = 8;
localparam BIU_IO_SIZE_W = 2;
localparam BIU_MSHR_CNT_W = 5;
localparam BIU_INSTRET_W = 3;
localparam BIU_PF_CNT_W = 2;
localparam BIU_ERR_CODE_W = 4;

// AXI encodings
localparam [1:0] BIU_BURST_INCR = 2'b01;
localparam [3:0] BIU_CACHE_MEM = 4'b1111;
localparam [3:0] BIU_CACHE_IO = 4'b0000;
localparam [2:0] BIU_PROT_INSN = 3'b100;
localparam [2:0] BIU_PROT_DATA = 3'b000;
localparam [2:0] BIU_SIZE_BEAT = 3'd4;
localparam [AXI_LEN_W-1:0] BIU_LEN_LINE = 8'd3;
localparam [AXI_LEN_W-1:0] BIU_LEN_ONE = 8'd0;
// SLVERR and DECERR both set bit 1 of the response
localparam BIU_RESP_ERR_BIT = 1;
