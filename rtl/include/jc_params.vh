// Core sizes and widths

// Data and addresses
localparam XLEN = 64;
localparam PADDR_W = 40;
localparam VPN_W = 27;
localparam PPN_W = 28;
localparam PAGE_OFF_W = 12;
// A PC holds a 40-bit bare address zero-extended or an Sv39 address sign-extended.
localparam PC_W = 41;
localparam INSN_W = 32;
localparam IO_LIMIT = 40'h00_8000_0000;

// Harts
localparam MAX_HARTS = 2;
localparam HART_W = 1;

// Registers
localparam AREG_N = 32;
localparam AREG_W = 5;
localparam PREG_INT_N = 192;
localparam PREG_FP_N = 128;
localparam PREG_W = 8;

// Front end
localparam FETCH_BYTES = 16;
localparam DECODE_W = 4;
localparam INSTQ_N = 32;
localparam BPQ_IDX_W = 6;

// Reorder buffer
localparam ROB_ROWS = 32;
localparam ROB_ROW_W = 5;
localparam ROB_SLOTS = 4;
localparam ROB_SLOT_W = 2;
localparam ROB_ID_W = ROB_ROW_W + ROB_SLOT_W;
localparam COMMIT_W = 4;

// Branch snapshots
localparam BR_SNAP_N = 16;
localparam BR_MASK_W = 16;
localparam BR_TAG_W = 4;

// Branch kinds, shared by prediction, resolution and training
localparam BR_KIND_W = 2;
localparam [BR_KIND_W-1:0] BR_KIND_COND = 2'd0;
localparam [BR_KIND_W-1:0] BR_KIND_JUMP = 2'd1;
localparam [BR_KIND_W-1:0] BR_KIND_CALL = 2'd2;
localparam [BR_KIND_W-1:0] BR_KIND_RET = 2'd3;

// Issue queues and ports
localparam IQ_INT_N = 20;
localparam IQ_MEM_N = 24;
localparam IQ_FP_N = 20;
localparam IQ_IDX_W = 5;
localparam ISSUE_PORTS = 7;
localparam INT_WB_PORTS = 7;
localparam FP_WB_PORTS = 3;

// Load and store queues
localparam LQ_N = 32;
localparam LQ_IDX_W = 5;
localparam SQ_N = 24;
localparam SQ_IDX_W = 5;

// Caches
localparam LINE_BYTES = 64;
localparam LINE_OFF_W = 6;
localparam LINE_ADDR_W = PADDR_W - LINE_OFF_W;
localparam L1D_WAYS = 8;
localparam L1D_SETS = 64;
localparam L1D_SET_W = 6;
localparam L1D_TAG_W = PADDR_W - LINE_OFF_W - L1D_SET_W;
localparam L1D_BANKS = 8;
localparam L1D_BANK_W = 3;
localparam L1D_BANK_ROWS = 512;
localparam ECC_DATA_W = 64;
localparam ECC_CHECK_W = 8;
localparam ECC_WORD_W = ECC_DATA_W + ECC_CHECK_W;
localparam L1I_WAYS = 4;
localparam L1I_SETS = 128;
localparam L1I_SET_W = 7;
localparam L1I_TAG_W = PADDR_W - LINE_OFF_W - L1I_SET_W;
localparam MSHR_N = 16;
localparam MSHR_IDX_W = 4;
localparam WBB_N = 8;
localparam WBB_IDX_W = 3;
localparam RA_CACHE_BYTES = 512;

// Translation
localparam L1TLB_N = 32;
localparam L2TLB_N = 1024;
localparam L2TLB_WAYS = 4;
localparam WALKERS = 2;
localparam WALK_CACHE_N = 16;
localparam ASID_W = 16;
localparam PMP_N = 16;

// Bus
localparam AXI_ID_W = 4;
localparam AXI_ADDR_W = 40;
localparam AXI_DATA_W = 128;
localparam AXI_STRB_W = 16;
localparam AXI_LEN_W = 8;
localparam AXI_BEATS_PER_LINE = 4;
localparam APB_ADDR_W = 12;
localparam APB_DATA_W = 32;

// Runahead
localparam RA_USELESS_N = 64;
