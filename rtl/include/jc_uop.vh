// Micro-op classes, operations and the decoded micro-op layout

// Functional unit classes
localparam FU_W = 4;
localparam FU_ALU = 4'd0;
localparam FU_BRU = 4'd1;
localparam FU_MUL = 4'd2;
localparam FU_DIV = 4'd3;
localparam FU_LOAD = 4'd4;
localparam FU_STORE = 4'd5;
localparam FU_AMO = 4'd6;
localparam FU_FPU = 4'd7;
localparam FU_FDIV = 4'd8;
localparam FU_CSR = 4'd9;
localparam FU_SYS = 4'd10;
localparam FU_NONE = 4'd15;

// Operations, one space per class
localparam OP_W = 5;

// ALU (word forms set DU_WORD)
localparam OP_ALU_ADD = 5'd0;
localparam OP_ALU_SUB = 5'd1;
localparam OP_ALU_SLL = 5'd2;
localparam OP_ALU_SLT = 5'd3;
localparam OP_ALU_SLTU = 5'd4;
localparam OP_ALU_XOR = 5'd5;
localparam OP_ALU_SRL = 5'd6;
localparam OP_ALU_SRA = 5'd7;
localparam OP_ALU_OR = 5'd8;
localparam OP_ALU_AND = 5'd9;
localparam OP_ALU_LUI = 5'd10;
localparam OP_ALU_AUIPC = 5'd11;

// Branch unit
localparam OP_BR_EQ = 5'd0;
localparam OP_BR_NE = 5'd1;
localparam OP_BR_LT = 5'd4;
localparam OP_BR_GE = 5'd5;
localparam OP_BR_LTU = 5'd6;
localparam OP_BR_GEU = 5'd7;
localparam OP_BR_JAL = 5'd8;
localparam OP_BR_JALR = 5'd9;

// Multiplier (MULW sets DU_WORD)
localparam OP_MUL_MUL = 5'd0;
localparam OP_MUL_MULH = 5'd1;
localparam OP_MUL_MULHSU = 5'd2;
localparam OP_MUL_MULHU = 5'd3;

// Divider (word forms set DU_WORD)
localparam OP_DIV_DIV = 5'd0;
localparam OP_DIV_DIVU = 5'd1;
localparam OP_DIV_REM = 5'd2;
localparam OP_DIV_REMU = 5'd3;

// Loads and stores: bit 2 unsigned, bits 1:0 log2 of the size
localparam MEM_SIZE_B = 2'd0;
localparam MEM_SIZE_H = 2'd1;
localparam MEM_SIZE_W = 2'd2;
localparam MEM_SIZE_D = 2'd3;
localparam OP_MEM_UNSIGNED_BIT = 2;

// Atomics (.W forms set DU_WORD; DU_IMM bit 1 is aq, bit 0 is rl)
localparam OP_AMO_LR = 5'd0;
localparam OP_AMO_SC = 5'd1;
localparam OP_AMO_SWAP = 5'd2;
localparam OP_AMO_ADD = 5'd3;
localparam OP_AMO_XOR = 5'd4;
localparam OP_AMO_AND = 5'd5;
localparam OP_AMO_OR = 5'd6;
localparam OP_AMO_MIN = 5'd7;
localparam OP_AMO_MAX = 5'd8;
localparam OP_AMO_MINU = 5'd9;
localparam OP_AMO_MAXU = 5'd10;
localparam AMO_AQ_BIT = 1;
localparam AMO_RL_BIT = 0;

// CSR access (immediate forms set DU_USE_IMM; the zimm sits in DU_RS1; DU_IMM holds the CSR address)
localparam OP_CSR_RW = 5'd1;
localparam OP_CSR_RS = 5'd2;
localparam OP_CSR_RC = 5'd3;

// System operations, executed at the ROB head (FENCE keeps fm, pred and succ in DU_IMM[11:0])
localparam OP_SYS_ECALL = 5'd0;
localparam OP_SYS_EBREAK = 5'd1;
localparam OP_SYS_MRET = 5'd2;
localparam OP_SYS_SRET = 5'd3;
localparam OP_SYS_WFI = 5'd4;
localparam OP_SYS_FENCE = 5'd5;
localparam OP_SYS_FENCE_I = 5'd6;
localparam OP_SYS_SFENCE_VMA = 5'd7;

// FP pipe (DU_FMT: 0 single, 1 double; for FCVT_F_F it names the result format)
localparam OP_FP_MADD = 5'd0;
localparam OP_FP_MSUB = 5'd1;
localparam OP_FP_NMSUB = 5'd2;
localparam OP_FP_NMADD = 5'd3;
localparam OP_FP_ADD = 5'd4;
localparam OP_FP_SUB = 5'd5;
localparam OP_FP_MUL = 5'd6;
localparam OP_FP_SGNJ = 5'd7;
localparam OP_FP_SGNJN = 5'd8;
localparam OP_FP_SGNJX = 5'd9;
localparam OP_FP_MIN = 5'd10;
localparam OP_FP_MAX = 5'd11;
localparam OP_FP_EQ = 5'd12;
localparam OP_FP_LT = 5'd13;
localparam OP_FP_LE = 5'd14;
localparam OP_FP_CLASS = 5'd15;
localparam OP_FP_MV_X_F = 5'd16;
localparam OP_FP_MV_F_X = 5'd17;
localparam OP_FP_CVT_F_F = 5'd18;
localparam OP_FP_CVT_I_F = 5'd19;
localparam OP_FP_CVT_F_I = 5'd20;

// FP divide unit
localparam OP_FDIV_DIV = 5'd0;
localparam OP_FDIV_SQRT = 5'd1;

// Integer side of a conversion (DU_CVT)
localparam CVT_W = 2'd0;
localparam CVT_WU = 2'd1;
localparam CVT_L = 2'd2;
localparam CVT_LU = 2'd3;

// Decoded micro-op layout, from jc_fe to jc_ren
// DU_FMT picks the format of FP loads, stores and moves (FMV.X.W or FMV.X.D); for FCVT_F_F it names the
// result and the source is the other format.
// DU_USE_IMM is set for OP-IMM, OP-IMM-32, LUI, AUIPC, JAL, JALR, loads, stores and the CSR immediate
// forms. A shift by an immediate keeps only the shift amount in DU_IMM. Source enables stay set for x0.
// DU_CALL and DU_RET follow the return-address hints of the ISA; both set means pop, then push.
localparam DU_FU_LSB = 0;
localparam DU_FU_W = FU_W;
localparam DU_OP_LSB = DU_FU_LSB + DU_FU_W;
localparam DU_OP_W = OP_W;
localparam DU_WORD_BIT = DU_OP_LSB + DU_OP_W;
localparam DU_FMT_BIT = DU_WORD_BIT + 1;
localparam DU_RM_LSB = DU_FMT_BIT + 1;
localparam DU_RM_W = 3;
localparam DU_CVT_LSB = DU_RM_LSB + DU_RM_W;
localparam DU_CVT_W = 2;
localparam DU_USE_IMM_BIT = DU_CVT_LSB + DU_CVT_W;
localparam DU_IMM_LSB = DU_USE_IMM_BIT + 1;
localparam DU_IMM_W = 32;
localparam DU_RD_LSB = DU_IMM_LSB + DU_IMM_W;
localparam DU_RD_WE_BIT = DU_RD_LSB + AREG_W;
localparam DU_RD_FP_BIT = DU_RD_WE_BIT + 1;
localparam DU_RS1_LSB = DU_RD_FP_BIT + 1;
localparam DU_RS1_EN_BIT = DU_RS1_LSB + AREG_W;
localparam DU_RS1_FP_BIT = DU_RS1_EN_BIT + 1;
localparam DU_RS2_LSB = DU_RS1_FP_BIT + 1;
localparam DU_RS2_EN_BIT = DU_RS2_LSB + AREG_W;
localparam DU_RS2_FP_BIT = DU_RS2_EN_BIT + 1;
localparam DU_RS3_LSB = DU_RS2_FP_BIT + 1;
localparam DU_RS3_EN_BIT = DU_RS3_LSB + AREG_W;
localparam DU_RVC_BIT = DU_RS3_EN_BIT + 1;
localparam DU_PC_LSB = DU_RVC_BIT + 1;
localparam DU_INSN_LSB = DU_PC_LSB + PC_W;
localparam DU_EXC_BIT = DU_INSN_LSB + INSN_W;
localparam DU_CAUSE_LSB = DU_EXC_BIT + 1;
localparam DU_PRED_TAKEN_BIT = DU_CAUSE_LSB + CAUSE_W;
localparam DU_PRED_TARGET_LSB = DU_PRED_TAKEN_BIT + 1;
localparam DU_BPQ_LSB = DU_PRED_TARGET_LSB + PC_W;
localparam DU_CALL_BIT = DU_BPQ_LSB + BPQ_IDX_W;
localparam DU_RET_BIT = DU_CALL_BIT + 1;
localparam DU_W = DU_RET_BIT + 1;
