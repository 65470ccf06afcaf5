// Reorder buffer constants

// Slot kinds; bit 3 marks operations that act at the head
localparam ROB_KIND_W = 4;
localparam [ROB_KIND_W-1:0] KIND_PLAIN = 4'b0000;
localparam [ROB_KIND_W-1:0] KIND_BRANCH = 4'b0001;
localparam [ROB_KIND_W-1:0] KIND_LOAD = 4'b0010;
localparam [ROB_KIND_W-1:0] KIND_CSR = 4'b1000;
localparam [ROB_KIND_W-1:0] KIND_MRET = 4'b1001;
localparam [ROB_KIND_W-1:0] KIND_WFI = 4'b1010;
localparam [ROB_KIND_W-1:0] KIND_FENCE = 4'b1011;
localparam [ROB_KIND_W-1:0] KIND_FENCE_I = 4'b1100;
localparam [ROB_KIND_W-1:0] KIND_SFENCE = 4'b1101;
localparam [ROB_KIND_W-1:0] KIND_SRET = 4'b1110;
localparam KIND_SERIAL_BIT = 3;

// Sources of the trap value
localparam TSRC_W = 2;
localparam [TSRC_W-1:0] TSRC_ZERO = 2'd0;
localparam [TSRC_W-1:0] TSRC_PC = 2'd1;
localparam [TSRC_W-1:0] TSRC_INSN = 2'd2;
localparam [TSRC_W-1:0] TSRC_MEM = 2'd3;

// Row sequence numbers, row counts and caps
localparam ROB_SEQ_W = 6;
localparam ROB_CNT_W = 6;
localparam ROB_CAP_W = 3;
localparam ROB_LANE_CNT_W = 3;
localparam FFLAGS_W = 5;

// Payload of one slot, kept in the payload RAM
localparam PL_PC_LSB = 0;
localparam PL_INSN_LSB = PL_PC_LSB + PC_W;
localparam PL_RVC_BIT = PL_INSN_LSB + INSN_W;
localparam PL_RD_LSB = PL_RVC_BIT + 1;
localparam PL_PWE_BIT = PL_RD_LSB + AREG_W;
localparam PL_RFP_BIT = PL_PWE_BIT + 1;
localparam PL_PDST_LSB = PL_RFP_BIT + 1;
localparam PL_POLD_LSB = PL_PDST_LSB + PREG_W;
localparam PL_LQ_BIT = PL_POLD_LSB + PREG_W;
localparam PL_LQ_IDX_LSB = PL_LQ_BIT + 1;
localparam PL_SQ_BIT = PL_LQ_IDX_LSB + LQ_IDX_W;
localparam PL_SQ_IDX_LSB = PL_SQ_BIT + 1;
localparam PL_BPQ_LSB = PL_SQ_IDX_LSB + SQ_IDX_W;
localparam PL_BK_LSB = PL_BPQ_LSB + BPQ_IDX_W;
localparam PL_W = PL_BK_LSB + BR_KIND_W;
localparam PL_ROW_W = ROB_SLOTS * PL_W;

// Head actions of one hart in one cycle
localparam ACT_W = 3;
localparam [ACT_W-1:0] ACT_NONE = 3'd0;
localparam [ACT_W-1:0] ACT_RUN = 3'd1;
localparam [ACT_W-1:0] ACT_TRAP = 3'd2;
localparam [ACT_W-1:0] ACT_INTR = 3'd3;
localparam [ACT_W-1:0] ACT_REPLAY = 3'd4;
localparam [ACT_W-1:0] ACT_SERIAL = 3'd5;
localparam [ACT_W-1:0] ACT_START = 3'd6;
localparam [ACT_W-1:0] ACT_EXIT = 3'd7;

// Redirect of a hart flush
localparam FL_W = 3;
localparam [FL_W-1:0] FL_VECTOR = 3'd0;
localparam [FL_W-1:0] FL_SELF = 3'd1;
localparam [FL_W-1:0] FL_NEXT = 3'd2;
localparam [FL_W-1:0] FL_MEPC = 3'd3;
localparam [FL_W-1:0] FL_RA = 3'd4;
localparam [FL_W-1:0] FL_SEPC = 3'd5;

// Serial engine phases
localparam ENG_W = 3;
localparam [ENG_W-1:0] ENG_IDLE = 3'd0;
localparam [ENG_W-1:0] ENG_DRAIN = 3'd1;
localparam [ENG_W-1:0] ENG_CLEAN = 3'd2;
localparam [ENG_W-1:0] ENG_INVAL = 3'd3;
localparam [ENG_W-1:0] ENG_TLB = 3'd4;
localparam [ENG_W-1:0] ENG_DONE = 3'd5;

// Machine status fields
localparam MS_SIE = 1;
localparam MS_MIE = 3;
localparam MS_SPIE = 5;
localparam MS_MPIE = 7;
localparam MS_SPP = 8;
localparam MS_MPP_LSB = 11;
localparam MS_FS_LSB = 13;
localparam MS_MPRV = 17;
localparam MS_SUM = 18;
localparam MS_MXR = 19;
localparam MS_TVM = 20;
localparam MS_TW = 21;
localparam MS_TSR = 22;
localparam MS_UXL_LSB = 32;
localparam MS_SXL_LSB = 34;
localparam MS_SD = 63;
localparam [1:0] PRIV_RESERVED = 2'd2;
localparam [1:0] FS_OFF = 2'd0;
localparam [1:0] FS_DIRTY = 2'd3;

// Interrupt bits of mip and mie
localparam IRQ_BITS_W = 12;
localparam [IRQ_BITS_W-1:0] MIE_MASK = 12'hAAA;
localparam [IRQ_BITS_W-1:0] MIP_SW_MASK = 12'h222;
localparam [IRQ_BITS_W-1:0] MIDELEG_MASK = 12'h222;
localparam [15:0] MEDELEG_MASK = 16'hB3FE;
localparam [31:0] COUNTEREN_MASK = 32'h7;
localparam [2:0] INHIBIT_MASK = 3'b101;
localparam IRQ_SSI_BIT = 1;

// satp fields and the translation modes kept
localparam SATP_MODE_LSB = 60;
localparam SATP_ASID_LSB = 44;
localparam [3:0] SATP_MODE_BARE = 4'd0;
localparam [3:0] SATP_MODE_SV39 = 4'd8;

// CSR numbers beyond the shared list
localparam [CSR_W-1:0] CSR_PMPADDR15 = 12'h3BF;
localparam [CSR_W-1:0] CSR_PMPCFG15 = 12'h3AF;
localparam [CSR_W-1:0] CSR_PMPADDR63 = 12'h3EF;
localparam [CSR_W-1:0] CSR_MCOUNTINHIBIT = 12'h320;
localparam [CSR_W-1:0] CSR_SENVCFG = 12'h10A;
localparam [CSR_W-1:0] CSR_MCONFIGPTR = 12'hF15;

// misa: RV64 with A, C, D, F, I, M, S and U
localparam [XLEN-1:0] MISA_VALUE = 64'h8000_0000_0014_112D;

// Counter and event CSR ranges that read as zero
localparam [CSR_W-1:0] CSR_HPM_BASE = 12'hC00;
localparam [CSR_W-1:0] CSR_MHPM_BASE = 12'hB00;
localparam [CSR_W-1:0] CSR_MHPMEV_BASE = 12'h320;
localparam CSR_RANGE_LSB = 5;
