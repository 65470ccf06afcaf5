// Translation unit constants

// Virtual page of a 41-bit address (bits 40:12) and Sv39 fields
localparam VPAGE_W = PC_W - PAGE_OFF_W;
localparam VPN_PART_W = 9;
localparam LEVEL_W = 2;
localparam [LEVEL_W-1:0] LEVEL_4K = 2'd0;
localparam [LEVEL_W-1:0] LEVEL_2M = 2'd1;
localparam [LEVEL_W-1:0] LEVEL_1G = 2'd2;
localparam PTE_PPN_W = 44;
localparam PTE_W = 64;
localparam PTE_PPN_LSB = 10;
localparam PTE_RSVD_LSB = 54;
localparam PTE_V = 0;
localparam PTE_R = 1;
localparam PTE_WR = 2;
localparam PTE_X = 3;
localparam PTE_U = 4;
localparam PTE_G = 5;
localparam PTE_A = 6;
localparam PTE_D = 7;

// Access kinds
localparam ACC_W = 2;
localparam [ACC_W-1:0] ACC_FETCH = 2'd0;
localparam [ACC_W-1:0] ACC_LOAD = 2'd1;
localparam [ACC_W-1:0] ACC_STORE = 2'd2;

// Entry permissions, in the order R W X U A D
localparam PERM_N = 6;
localparam PERM_R = 0;
localparam PERM_WR = 1;
localparam PERM_X = 2;
localparam PERM_U = 3;
localparam PERM_A = 4;
localparam PERM_D = 5;

// TLB entry word, also the layout of a fill and of the injection positions
localparam TE_PPN_LSB = 0;
localparam TE_VPN_LSB = TE_PPN_LSB + PPN_W;
localparam TE_ASID_LSB = TE_VPN_LSB + VPN_W;
localparam TE_HART_LSB = TE_ASID_LSB + ASID_W;
localparam TE_G_BIT = TE_HART_LSB + HART_W;
localparam TE_LEVEL_LSB = TE_G_BIT + 1;
localparam TE_PERM_LSB = TE_LEVEL_LSB + LEVEL_W;
localparam TE_WIDE_BIT = TE_PERM_LSB + PERM_N;
localparam TE_DATA_W = TE_WIDE_BIT + 1;
localparam TE_PAR_BIT = TE_DATA_W;
localparam TE_W = TE_DATA_W + 1;

// Entry number of an L1 TLB
localparam L1_IDX_W = 5;

// L2 TLB sets and RAM word
localparam L2_SETS = L2TLB_N / L2TLB_WAYS;
localparam L2_SET_W = 8;
localparam L2_WAY_W = 2;
localparam L2_TAG_W = VPN_W - L2_SET_W;
localparam L2E_PPN_LSB = 0;
localparam L2E_TAG_LSB = L2E_PPN_LSB + PPN_W;
localparam L2E_ASID_LSB = L2E_TAG_LSB + L2_TAG_W;
localparam L2E_HART_LSB = L2E_ASID_LSB + ASID_W;
localparam L2E_G_BIT = L2E_HART_LSB + HART_W;
localparam L2E_LEVEL_LSB = L2E_G_BIT + 1;
localparam L2E_PERM_LSB = L2E_LEVEL_LSB + LEVEL_W;
localparam L2E_WIDE_BIT = L2E_PERM_LSB + PERM_N;
localparam L2E_DATA_W = L2E_WIDE_BIT + 1;
localparam L2E_PAR_BIT = L2E_DATA_W;
localparam L2E_W = L2E_DATA_W + 1;

// Walk cache, keyed by VPN[2] or VPN[2:1]
localparam WC_IDX_W = 4;
localparam WC_KEY_W = 2 * VPN_PART_W;

// Walkers
localparam WALKER_W = 1;

// Waiter table: data waiters first, then one fetch slot per hart
localparam WAIT_DATA_N = 8;
localparam WAIT_IDX_W = 4;
localparam WS_W = 3;
localparam [WS_W-1:0] WS_IDLE = 3'd0;
localparam [WS_W-1:0] WS_LOOK = 3'd1;
localparam [WS_W-1:0] WS_L2 = 3'd2;
localparam [WS_W-1:0] WS_WAITW = 3'd3;
localparam [WS_W-1:0] WS_WALK = 3'd4;
localparam [WS_W-1:0] WS_ANS = 3'd5;
localparam [WS_W-1:0] WS_PARK = 3'd6;

// Walk outcomes
localparam FK_W = 2;
localparam [FK_W-1:0] FK_NONE = 2'd0;
localparam [FK_W-1:0] FK_PAGE = 2'd1;
localparam [FK_W-1:0] FK_ACCESS = 2'd2;
localparam [FK_W-1:0] FK_POISON = 2'd3;

// Answers to data requesters
localparam ANS_W = 2;
localparam [ANS_W-1:0] ANS_RETRY = 2'd0;
localparam [ANS_W-1:0] ANS_FAULT = 2'd1;
localparam [ANS_W-1:0] ANS_INV = 2'd2;

// DTLB result status in TG
localparam DST_W = 2;
localparam [DST_W-1:0] DST_OK = 2'd0;
localparam [DST_W-1:0] DST_FAULT = 2'd1;
localparam [DST_W-1:0] DST_WAIT = 2'd2;
localparam [DST_W-1:0] DST_REPLAY = 2'd3;

// PMP configuration byte and address register
localparam PMP_CFG_W = 8;
localparam PMP_ADDR_W = PADDR_W - 2;
localparam PMP_CFG_R = 0;
localparam PMP_CFG_WR = 1;
localparam PMP_CFG_X = 2;
localparam PMP_CFG_A_LSB = 3;
localparam PMP_CFG_L = 7;
localparam [1:0] PMP_A_OFF = 2'd0;
localparam [1:0] PMP_A_TOR = 2'd1;
localparam [1:0] PMP_A_NA4 = 2'd2;
localparam [1:0] PMP_A_NAPOT = 2'd3;
localparam PMP_ENTRY_W = PMP_CFG_W + 2 * PMP_ADDR_W;
localparam PMP_HART_W = PMP_N * PMP_ENTRY_W;

// Fetch block of 16 bytes, checked per 4-byte word
localparam PMP_WORDS = 4;
localparam BLOCK_ADDR_W = PADDR_W - 4;
