// ISA constants shared by the units

// Privilege levels
localparam PRIV_U = 2'd0;
localparam PRIV_S = 2'd1;
localparam PRIV_M = 2'd3;

// Exception causes
localparam CAUSE_W = 6;
localparam CAUSE_INSN_MISALIGNED = 6'd0;
localparam CAUSE_INSN_ACCESS = 6'd1;
localparam CAUSE_ILLEGAL = 6'd2;
localparam CAUSE_BREAKPOINT = 6'd3;
localparam CAUSE_LOAD_MISALIGNED = 6'd4;
localparam CAUSE_LOAD_ACCESS = 6'd5;
localparam CAUSE_STORE_MISALIGNED = 6'd6;
localparam CAUSE_STORE_ACCESS = 6'd7;
localparam CAUSE_ECALL_U = 6'd8;
localparam CAUSE_ECALL_S = 6'd9;
localparam CAUSE_ECALL_M = 6'd11;
localparam CAUSE_INSN_PAGE = 6'd12;
localparam CAUSE_LOAD_PAGE = 6'd13;
localparam CAUSE_STORE_PAGE = 6'd15;
localparam CAUSE_LOAD_ECC = 6'd24;

// Interrupt causes
localparam IRQ_SSI = 6'd1;
localparam IRQ_MSI = 6'd3;
localparam IRQ_STI = 6'd5;
localparam IRQ_MTI = 6'd7;
localparam IRQ_SEI = 6'd9;
localparam IRQ_MEI = 6'd11;

// CSR addresses
localparam CSR_W = 12;
localparam CSR_FFLAGS = 12'h001;
localparam CSR_FRM = 12'h002;
localparam CSR_FCSR = 12'h003;
localparam CSR_CYCLE = 12'hC00;
localparam CSR_TIME = 12'hC01;
localparam CSR_INSTRET = 12'hC02;
localparam CSR_SSTATUS = 12'h100;
localparam CSR_SIE = 12'h104;
localparam CSR_STVEC = 12'h105;
localparam CSR_SCOUNTEREN = 12'h106;
localparam CSR_SSCRATCH = 12'h140;
localparam CSR_SEPC = 12'h141;
localparam CSR_SCAUSE = 12'h142;
localparam CSR_STVAL = 12'h143;
localparam CSR_SIP = 12'h144;
localparam CSR_SATP = 12'h180;
localparam CSR_MSTATUS = 12'h300;
localparam CSR_MISA = 12'h301;
localparam CSR_MEDELEG = 12'h302;
localparam CSR_MIDELEG = 12'h303;
localparam CSR_MIE = 12'h304;
localparam CSR_MTVEC = 12'h305;
localparam CSR_MCOUNTEREN = 12'h306;
localparam CSR_MENVCFG = 12'h30A;
localparam CSR_MSCRATCH = 12'h340;
localparam CSR_MEPC = 12'h341;
localparam CSR_MCAUSE = 12'h342;
localparam CSR_MTVAL = 12'h343;
localparam CSR_MIP = 12'h344;
localparam CSR_PMPCFG0 = 12'h3A0;
localparam CSR_PMPCFG2 = 12'h3A2;
localparam CSR_PMPADDR0 = 12'h3B0;
localparam CSR_MCYCLE = 12'hB00;
localparam CSR_MINSTRET = 12'hB02;
localparam CSR_MVENDORID = 12'hF11;
localparam CSR_MARCHID = 12'hF12;
localparam CSR_MIMPID = 12'hF13;
localparam CSR_MHARTID = 12'hF14;

// Floating-point rounding modes
localparam RM_RNE = 3'd0;
localparam RM_RTZ = 3'd1;
localparam RM_RDN = 3'd2;
localparam RM_RUP = 3'd3;
localparam RM_RMM = 3'd4;
localparam RM_DYN = 3'd7;

// satp fields
localparam SATP_PPN_W = 44;
