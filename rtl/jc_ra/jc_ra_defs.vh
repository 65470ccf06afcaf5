// Runahead controller constants

// Wait, age and period counters saturate at their top value
localparam RA_CNT_W = 16;
localparam [RA_CNT_W-1:0] RA_CNT_MAX = {RA_CNT_W{1'b1}};

// Lanes counted from the commit bus, and per-hart prefetch events
localparam RA_LANE_CNT_W = 3;
localparam RA_PF_EVT_W = 2;

// Shared controls from the APB block
localparam RA_YIELD_W = 4;
localparam RA_CAP_W = 5;
localparam [RA_CAP_W-1:0] RA_MSHR_ALL = MSHR_N;

// Useless-period table entries hold a 2-bit confidence and a 3-bit blocked count
localparam RA_USE_IDX_W = 6;
localparam RA_USE_PC_LSB = 1;
localparam RA_USE_CTR_W = 2;
localparam RA_USE_BLK_W = 3;
localparam [RA_USE_CTR_W-1:0] RA_USE_CTR_RST = 2'd2;
localparam [RA_USE_CTR_W-1:0] RA_USE_CTR_MAX = 2'd3;
localparam [RA_USE_CTR_W-1:0] RA_USE_CTR_PASS = 2'd2;
localparam [RA_USE_BLK_W-1:0] RA_USE_BLK_LAST = 3'd7;

// Period state of a hart
localparam RA_ST_W = 2;
localparam [RA_ST_W-1:0] RA_ST_IDLE = 2'd0;
localparam [RA_ST_W-1:0] RA_ST_RUN = 2'd1;
localparam [RA_ST_W-1:0] RA_ST_EXIT = 2'd2;
