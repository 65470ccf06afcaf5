// APB register map

// Hart blocks
localparam [11:0] APB_HART_BASE_OFS = 12'h100;
localparam [11:0] APB_HART_STRIDE = 12'h100;

// Core registers
localparam [11:0] APB_ID_OFS = 12'h000;
localparam [11:0] APB_HWCFG_OFS = 12'h004;
localparam [11:0] APB_SMT_CTRL_OFS = 12'h010;
localparam [11:0] APB_ERR_STATUS_OFS = 12'h020;
localparam [11:0] APB_ERR_LOG_OFS = 12'h024;
localparam [11:0] APB_ERR_ADDR_LO_OFS = 12'h028;
localparam [11:0] APB_ERR_ADDR_HI_OFS = 12'h02C;
localparam [11:0] APB_ERR_INJ_OFS = 12'h030;

// Core counters
localparam [11:0] APB_MSHR_OCC_LO_OFS = 12'h080;
localparam [11:0] APB_MSHR_OCC_HI_OFS = 12'h084;
localparam [11:0] APB_MSHR_FULL_LO_OFS = 12'h088;
localparam [11:0] APB_MSHR_FULL_HI_OFS = 12'h08C;
localparam [11:0] APB_BUS_ERR_LO_OFS = 12'h090;
localparam [11:0] APB_BUS_ERR_HI_OFS = 12'h094;

// Hart registers, offsets within a hart block
localparam [11:0] APB_RA_CTRL_OFS = 12'h000;
localparam [11:0] APB_RA_ENTRY_OFS = 12'h004;
localparam [11:0] APB_RA_SHORT_OFS = 12'h008;
localparam [11:0] APB_CAP_A_OFS = 12'h010;
localparam [11:0] APB_CAP_B_OFS = 12'h014;
localparam [11:0] APB_CAP_C_OFS = 12'h018;

// Hart counters, offsets within a hart block
localparam [11:0] APB_CYCLE_LO_OFS = 12'h040;
localparam [11:0] APB_CYCLE_HI_OFS = 12'h044;
localparam [11:0] APB_INSTRET_LO_OFS = 12'h048;
localparam [11:0] APB_INSTRET_HI_OFS = 12'h04C;
localparam [11:0] APB_RA_ENTERED_LO_OFS = 12'h050;
localparam [11:0] APB_RA_ENTERED_HI_OFS = 12'h054;
localparam [11:0] APB_RA_FLT_SHORT_LO_OFS = 12'h058;
localparam [11:0] APB_RA_FLT_SHORT_HI_OFS = 12'h05C;
localparam [11:0] APB_RA_FLT_OVERLAP_LO_OFS = 12'h060;
localparam [11:0] APB_RA_FLT_OVERLAP_HI_OFS = 12'h064;
localparam [11:0] APB_RA_FLT_USELESS_LO_OFS = 12'h068;
localparam [11:0] APB_RA_FLT_USELESS_HI_OFS = 12'h06C;
localparam [11:0] APB_RA_CYCLES_LO_OFS = 12'h070;
localparam [11:0] APB_RA_CYCLES_HI_OFS = 12'h074;
localparam [11:0] APB_PF_ISSUED_LO_OFS = 12'h078;
localparam [11:0] APB_PF_ISSUED_HI_OFS = 12'h07C;
localparam [11:0] APB_PF_DROPPED_LO_OFS = 12'h080;
localparam [11:0] APB_PF_DROPPED_HI_OFS = 12'h084;

// ID fields
localparam [15:0] APB_ID_VALUE = 16'h4A43;
localparam integer APB_ID_VALUE_LSB = 16;
localparam integer APB_ID_MAJOR_LSB = 8;
localparam integer APB_ID_MINOR_LSB = 0;
localparam [31:0] APB_ID_RST = 32'h4A43_0100;

// HWCFG fields
localparam integer APB_HWCFG_HARTS_LSB = 0;
localparam integer APB_HWCFG_HARTS_W = 4;
localparam integer APB_HWCFG_MSHRS_LSB = 8;
localparam integer APB_HWCFG_MSHRS_W = 8;
localparam [31:0] APB_HWCFG_RST_SMT2 = 32'h0000_1002;
localparam [31:0] APB_HWCFG_RST_ST1 = 32'h0000_1001;

// SMT_CTRL fields
localparam integer APB_SMT_CTRL_RA_YIELD_LSB = 0;
localparam integer APB_SMT_CTRL_RA_YIELD_W = 4;
localparam integer APB_SMT_CTRL_PF_CAP_LSB = 8;
localparam integer APB_SMT_CTRL_PF_CAP_W = 5;
localparam [31:0] APB_SMT_CTRL_WMASK = 32'h0000_1F0F;
localparam [31:0] APB_SMT_CTRL_RST = 32'h0000_0C0F;

// Error events, one ERR_STATUS bit each
localparam integer APB_ERR_EVT_W = 4;
localparam [3:0] APB_ERR_EVT_NONE = 4'd0;
localparam [3:0] APB_ERR_EVT_CORRECTED = 4'd1;
localparam [3:0] APB_ERR_EVT_REFETCHED = 4'd2;
localparam [3:0] APB_ERR_EVT_POISON_TRAP = 4'd3;
localparam [3:0] APB_ERR_EVT_WB_POISON = 4'd4;
localparam [3:0] APB_ERR_EVT_TAG_LOSS = 4'd5;
localparam [3:0] APB_ERR_EVT_BUS_WB = 4'd6;
localparam [3:0] APB_ERR_EVT_BUS_IO_ST = 4'd7;
localparam [3:0] APB_ERR_EVT_BUS_ST_FILL = 4'd8;
localparam [3:0] APB_ERR_EVT_BUS_FAULT = 4'd9;
localparam [3:0] APB_ERR_EVT_BUS_PF = 4'd10;

// ERR_STATUS masks
localparam [31:0] APB_ERR_STATUS_WMASK = 32'h0000_07FE;
localparam [31:0] APB_ERR_STATUS_IRQ_MASK = 32'h0000_01F0;
localparam [31:0] APB_ERR_STATUS_RST = 32'h0000_0000;

// Array codes for ERR_LOG and ERR_INJ
localparam integer APB_ARRAY_W = 3;
localparam [2:0] APB_ARRAY_L1I_TAG = 3'd0;
localparam [2:0] APB_ARRAY_L1I_DATA = 3'd1;
localparam [2:0] APB_ARRAY_L1D_TAG = 3'd2;
localparam [2:0] APB_ARRAY_L1D_DATA = 3'd3;
localparam [2:0] APB_ARRAY_ITLB = 3'd4;
localparam [2:0] APB_ARRAY_DTLB = 3'd5;
localparam [2:0] APB_ARRAY_L2TLB = 3'd6;
localparam [2:0] APB_ARRAY_NONE = 3'd7;

// ERR_LOG fields
localparam integer APB_ERR_LOG_VALID_BIT = 0;
localparam integer APB_ERR_LOG_OVERFLOW_BIT = 1;
localparam integer APB_ERR_LOG_EVENT_LSB = 4;
localparam integer APB_ERR_LOG_ARRAY_LSB = 8;
localparam integer APB_ERR_LOG_HART_BIT = 12;
localparam [31:0] APB_ERR_LOG_W1C_MASK = 32'h0000_0003;
localparam [31:0] APB_ERR_LOG_RST = 32'h0000_0000;

// ERR_ADDR fields
localparam integer APB_ERR_ADDR_HI_W = 8;
localparam [31:0] APB_ERR_ADDR_LO_RST = 32'h0000_0000;
localparam [31:0] APB_ERR_ADDR_HI_RST = 32'h0000_0000;

// ERR_INJ fields
localparam integer APB_ERR_INJ_ARM_BIT = 0;
localparam integer APB_ERR_INJ_DOUBLE_BIT = 1;
localparam integer APB_ERR_INJ_TARGET_LSB = 4;
localparam integer APB_ERR_INJ_BIT0_LSB = 8;
localparam integer APB_ERR_INJ_BIT1_LSB = 16;
localparam integer APB_ERR_INJ_POS_W = 8;
localparam [31:0] APB_ERR_INJ_WMASK = 32'h00FF_FF73;
localparam [31:0] APB_ERR_INJ_RST = 32'h0000_0000;

// RA_CTRL fields
localparam integer APB_RA_CTRL_EN_BIT = 0;
localparam integer APB_RA_CTRL_SHORT_EN_BIT = 1;
localparam integer APB_RA_CTRL_OVERLAP_EN_BIT = 2;
localparam integer APB_RA_CTRL_USELESS_EN_BIT = 3;
localparam integer APB_RA_CTRL_ACTIVE_BIT = 8;
localparam [31:0] APB_RA_CTRL_WMASK = 32'h0000_000F;
localparam [31:0] APB_RA_CTRL_RST = 32'h0000_000F;

// RA_ENTRY and RA_SHORT fields
localparam integer APB_RA_LIMIT_W = 16;
localparam [31:0] APB_RA_ENTRY_WMASK = 32'h0000_FFFF;
localparam [31:0] APB_RA_ENTRY_RST = 32'h0000_0020;
localparam [31:0] APB_RA_SHORT_WMASK = 32'h0000_FFFF;
localparam [31:0] APB_RA_SHORT_RST = 32'h0000_00C8;

// CAP_A fields
localparam integer APB_CAP_A_ROB_LSB = 0;
localparam integer APB_CAP_A_ROB_W = 6;
localparam integer APB_CAP_A_LQ_LSB = 8;
localparam integer APB_CAP_A_LQ_W = 6;
localparam integer APB_CAP_A_SQ_LSB = 16;
localparam integer APB_CAP_A_SQ_W = 5;
localparam integer APB_CAP_A_SNAP_LSB = 24;
localparam integer APB_CAP_A_SNAP_W = 5;
localparam [31:0] APB_CAP_A_WMASK = 32'h1F1F_3F3F;
localparam [31:0] APB_CAP_A_RST_SMT2 = 32'h0C12_1818;
localparam [31:0] APB_CAP_A_RST_ST1 = 32'h1018_2020;

// CAP_B fields
localparam integer APB_CAP_B_IQ_A_LSB = 0;
localparam integer APB_CAP_B_IQ_B_LSB = 8;
localparam integer APB_CAP_B_IQ_MEM_LSB = 16;
localparam integer APB_CAP_B_IQ_FP_LSB = 24;
localparam integer APB_CAP_B_IQ_W = 5;
localparam [31:0] APB_CAP_B_WMASK = 32'h1F1F_1F1F;
localparam [31:0] APB_CAP_B_RST_SMT2 = 32'h0F12_0F0F;
localparam [31:0] APB_CAP_B_RST_ST1 = 32'h1418_1414;

// CAP_C fields
localparam integer APB_CAP_C_COMMIT_LSB = 0;
localparam integer APB_CAP_C_COMMIT_W = 3;
localparam [31:0] APB_CAP_C_WMASK = 32'h0000_0007;
localparam [31:0] APB_CAP_C_RST_SMT2 = 32'h0000_0003;
localparam [31:0] APB_CAP_C_RST_ST1 = 32'h0000_0004;

// Counter reset value
localparam [63:0] APB_CNT_RST = 64'd0;

// Transfer bound
localparam integer APB_MAX_WAIT = 8;
