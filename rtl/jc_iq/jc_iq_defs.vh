// Issue queue constants

// Dispatch lanes, operands of a lane, load pipes
localparam IQ_LANES = DECODE_W;
localparam IQ_OPNDS = 3;
localparam IQ_LD_N = 2;
localparam IQ_CNT_W = 6;
localparam IQ_MEM_WR = 2 * DECODE_W;
localparam IQ_DEP_W = IQ_LD_N;

// Broadcast slots. Slots below IQ_BC_EARLY write back two cycles after they broadcast.
localparam IQ_BC_P0 = 0;
localparam IQ_BC_P1 = 1;
localparam IQ_BC_P2 = 2;
localparam IQ_BC_P3 = 3;
localparam IQ_BC_P6INV = 4;
localparam IQ_BC_MUL = 5;
localparam IQ_BC_DIV = 6;
localparam IQ_BC_FPP = 7;
localparam IQ_BC_FDIV = 8;
localparam IQ_BC_LD4 = 9;
localparam IQ_BC_LD5 = 10;
localparam IQ_BC_EARLY = 11;
localparam IQ_BC_HX = 11;
localparam IQ_BC_WB4 = 12;
localparam IQ_BC_WB5 = 13;
localparam IQ_BC_N = 14;

// Register file ports
localparam IQ_INT_WP = 7;
localparam IQ_FP_WP = 3;
localparam IQ_WP_P0 = 0;
localparam IQ_WP_P1 = 1;
localparam IQ_WP_P2 = 2;
localparam IQ_WP_P3 = 3;
localparam IQ_WP_LD4 = 4;
localparam IQ_WP_LD5 = 5;
localparam IQ_WP_P6 = 6;
localparam IQ_FWP_P6 = 0;
localparam IQ_FWP_LD4 = 1;
localparam IQ_FWP_LD5 = 2;
localparam IQ_TRC_N = COMMIT_W;

// Kind of a P5 micro-op at the LSU
localparam IQ_LK_W = 2;
localparam [IQ_LK_W-1:0] IQ_LK_LOAD = 2'd0;
localparam [IQ_LK_W-1:0] IQ_LK_ADDR = 2'd1;
localparam [IQ_LK_W-1:0] IQ_LK_DATA = 2'd2;

// Entry kinds
localparam IQ_KIND_W = 2;
localparam [IQ_KIND_W-1:0] KA_ALU = 2'd0;
localparam [IQ_KIND_W-1:0] KA_MUL = 2'd1;
localparam [IQ_KIND_W-1:0] KA_BRU = 2'd2;
localparam [IQ_KIND_W-1:0] KB_ALU = 2'd0;
localparam [IQ_KIND_W-1:0] KB_DIV = 2'd1;
localparam [IQ_KIND_W-1:0] KB_HEAD = 2'd2;
localparam [IQ_KIND_W-1:0] KM_LOAD = 2'd0;
localparam [IQ_KIND_W-1:0] KM_ADDR = 2'd1;
localparam [IQ_KIND_W-1:0] KM_DATA = 2'd2;
localparam [IQ_KIND_W-1:0] KF_FPU = 2'd0;
localparam [IQ_KIND_W-1:0] KF_FDIV = 2'd1;

// Queue A payload
localparam PA_OP_LSB = 0;
localparam PA_WORD_BIT = PA_OP_LSB + OP_W;
localparam PA_USE_IMM_BIT = PA_WORD_BIT + 1;
localparam PA_IMM_LSB = PA_USE_IMM_BIT + 1;
localparam PA_PC_LSB = PA_IMM_LSB + DU_IMM_W;
localparam PA_RVC_BIT = PA_PC_LSB + PC_W;
localparam PA_PTAKEN_BIT = PA_RVC_BIT + 1;
localparam PA_PTARGET_LSB = PA_PTAKEN_BIT + 1;
localparam PA_BPQ_LSB = PA_PTARGET_LSB + PC_W;
localparam PA_CALL_BIT = PA_BPQ_LSB + BPQ_IDX_W;
localparam PA_RET_BIT = PA_CALL_BIT + 1;
localparam PA_BRTAG_LSB = PA_RET_BIT + 1;
localparam PA_W = PA_BRTAG_LSB + BR_TAG_W;

// Queue B payload
localparam PB_OP_LSB = 0;
localparam PB_WORD_BIT = PB_OP_LSB + OP_W;
localparam PB_USE_IMM_BIT = PB_WORD_BIT + 1;
localparam PB_IMM_LSB = PB_USE_IMM_BIT + 1;
localparam PB_PC_LSB = PB_IMM_LSB + DU_IMM_W;
localparam PB_W = PB_PC_LSB + PC_W;

// Memory queue payload
localparam PM_OP_LSB = 0;
localparam PM_WORD_BIT = PM_OP_LSB + OP_W;
localparam PM_AMO_BIT = PM_WORD_BIT + 1;
localparam PM_IMM_LSB = PM_AMO_BIT + 1;
localparam PM_LQ_LSB = PM_IMM_LSB + DU_IMM_W;
localparam PM_SQ_LSB = PM_LQ_LSB + LQ_IDX_W;
localparam PM_W = PM_SQ_LSB + SQ_IDX_W;

// FP queue payload
localparam PF_OP_LSB = 0;
localparam PF_FMT_BIT = PF_OP_LSB + OP_W;
localparam PF_RM_LSB = PF_FMT_BIT + 1;
localparam PF_CVT_LSB = PF_RM_LSB + DU_RM_W;
localparam PF_W = PF_CVT_LSB + DU_CVT_W;
