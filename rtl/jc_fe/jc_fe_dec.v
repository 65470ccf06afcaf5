// Instruction decoder

module jc_fe_dec (
    insn_i,
    rvc_i,
    cinsn_i,
    pc_i,
    exc_i,
    cause_i,
    pred_taken_i,
    pred_target_i,
    bpq_i,
    uop_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam CINSN_W = 16;

  // Major opcodes
  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_AUIPC = 7'b0010111;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_AMO = 7'b0101111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_MADD = 7'b1000011;
  localparam [6:0] OPC_MSUB = 7'b1000111;
  localparam [6:0] OPC_NMSUB = 7'b1001011;
  localparam [6:0] OPC_NMADD = 7'b1001111;
  localparam [6:0] OPC_OP_FP = 7'b1010011;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [6:0] OPC_SYSTEM = 7'b1110011;

  // Funct7 values
  localparam [6:0] F7_BASE = 7'b0000000;
  localparam [6:0] F7_ALT = 7'b0100000;
  localparam [6:0] F7_MULDIV = 7'b0000001;
  localparam [6:0] F7_SFENCE_VMA = 7'b0001001;

  // AMO funct5 values
  localparam [4:0] AMO5_ADD = 5'b00000;
  localparam [4:0] AMO5_SWAP = 5'b00001;
  localparam [4:0] AMO5_LR = 5'b00010;
  localparam [4:0] AMO5_SC = 5'b00011;
  localparam [4:0] AMO5_XOR = 5'b00100;
  localparam [4:0] AMO5_OR = 5'b01000;
  localparam [4:0] AMO5_AND = 5'b01100;
  localparam [4:0] AMO5_MIN = 5'b10000;
  localparam [4:0] AMO5_MAX = 5'b10100;
  localparam [4:0] AMO5_MINU = 5'b11000;
  localparam [4:0] AMO5_MAXU = 5'b11100;

  // OP-FP funct5 values
  localparam [4:0] FP5_ADD = 5'b00000;
  localparam [4:0] FP5_SUB = 5'b00001;
  localparam [4:0] FP5_MUL = 5'b00010;
  localparam [4:0] FP5_DIV = 5'b00011;
  localparam [4:0] FP5_SGNJ = 5'b00100;
  localparam [4:0] FP5_MINMAX = 5'b00101;
  localparam [4:0] FP5_CVT_F_F = 5'b01000;
  localparam [4:0] FP5_SQRT = 5'b01011;
  localparam [4:0] FP5_CMP = 5'b10100;
  localparam [4:0] FP5_CVT_I_F = 5'b11000;
  localparam [4:0] FP5_CVT_F_I = 5'b11010;
  localparam [4:0] FP5_MV_X_F = 5'b11100;
  localparam [4:0] FP5_MV_F_X = 5'b11110;

  // Fixed SYSTEM encodings
  localparam [INSN_W-1:0] INSN_ECALL = 32'h0000_0073;
  localparam [INSN_W-1:0] INSN_EBREAK = 32'h0010_0073;
  localparam [INSN_W-1:0] INSN_SRET = 32'h1020_0073;
  localparam [INSN_W-1:0] INSN_MRET = 32'h3020_0073;
  localparam [INSN_W-1:0] INSN_WFI = 32'h1050_0073;

  localparam [4:0] REG_ZERO = 5'd0;
  localparam [4:0] REG_RA = 5'd1;
  localparam [4:0] REG_T0 = 5'd5;

  input wire [INSN_W-1:0] insn_i;
  input wire rvc_i;
  input wire [CINSN_W-1:0] cinsn_i;
  input wire [PC_W-1:0] pc_i;
  input wire exc_i;
  input wire [CAUSE_W-1:0] cause_i;
  input wire pred_taken_i;
  input wire [PC_W-1:0] pred_target_i;
  input wire [BPQ_IDX_W-1:0] bpq_i;
  output wire [DU_W-1:0] uop_o;

  // Fields
  wire [6:0] opcode = insn_i[6:0];
  wire [4:0] rd = insn_i[11:7];
  wire [2:0] funct3 = insn_i[14:12];
  wire [4:0] rs1 = insn_i[19:15];
  wire [4:0] rs2 = insn_i[24:20];
  wire [4:0] rs3 = insn_i[31:27];
  wire [6:0] funct7 = insn_i[31:25];
  wire [4:0] funct5 = insn_i[31:27];
  wire [5:0] funct6 = insn_i[31:26];

  // Immediates
  wire [DU_IMM_W-1:0] imm_i = {{20{insn_i[31]}}, insn_i[31:20]};
  wire [DU_IMM_W-1:0] imm_s = {{20{insn_i[31]}}, insn_i[31:25], insn_i[11:7]};
  wire [DU_IMM_W-1:0] imm_b = {{20{insn_i[31]}}, insn_i[7], insn_i[30:25], insn_i[11:8], 1'b0};
  wire [DU_IMM_W-1:0] imm_u = {insn_i[31:12], 12'h000};
  wire [DU_IMM_W-1:0] imm_j = {{12{insn_i[31]}}, insn_i[19:12], insn_i[20], insn_i[30:21], 1'b0};
  wire [DU_IMM_W-1:0] imm_upper12 = {20'h00000, insn_i[31:20]};
  wire [DU_IMM_W-1:0] imm_shamt = {26'd0, insn_i[25:20]};
  wire [DU_IMM_W-1:0] imm_amo = {30'd0, insn_i[26:25]};

  // Common conditions
  wire fmt_ok = !insn_i[26];
  wire rm_ok = (funct3 != 3'b101) && (funct3 != 3'b110);
  wire rs2_zero = (rs2 == REG_ZERO);
  wire rd_link = (rd == REG_RA) || (rd == REG_T0);
  wire rs1_link = (rs1 == REG_RA) || (rs1 == REG_T0);

  reg legal;
  reg [FU_W-1:0] fu;
  reg [OP_W-1:0] op;
  reg word;
  reg fmt;
  reg rm_used;
  reg cvt_used;
  reg use_imm;
  reg [DU_IMM_W-1:0] imm;
  reg rd_we;
  reg rd_fp;
  reg rs1_en;
  reg rs1_fp;
  reg zimm;
  reg rs2_en;
  reg rs2_fp;
  reg rs3_en;
  reg call;
  reg ret;

  // Decode by opcode
  always @(*) begin
    legal = 1'b0;
    fu = FU_NONE;
    op = {OP_W{1'b0}};
    word = 1'b0;
    fmt = 1'b0;
    rm_used = 1'b0;
    cvt_used = 1'b0;
    use_imm = 1'b0;
    imm = {DU_IMM_W{1'b0}};
    rd_we = 1'b0;
    rd_fp = 1'b0;
    rs1_en = 1'b0;
    rs1_fp = 1'b0;
    zimm = 1'b0;
    rs2_en = 1'b0;
    rs2_fp = 1'b0;
    rs3_en = 1'b0;
    call = 1'b0;
    ret = 1'b0;

    case (opcode)
      OPC_LUI, OPC_AUIPC: begin
        legal = 1'b1;
        fu = FU_ALU;
        op = (opcode == OPC_LUI) ? OP_ALU_LUI : OP_ALU_AUIPC;
        use_imm = 1'b1;
        imm = imm_u;
        rd_we = 1'b1;
      end

      OPC_JAL: begin
        legal = 1'b1;
        fu = FU_BRU;
        op = OP_BR_JAL;
        use_imm = 1'b1;
        imm = imm_j;
        rd_we = 1'b1;
        call = rd_link;
      end

      OPC_JALR: begin
        legal = (funct3 == 3'b000);
        fu = FU_BRU;
        op = OP_BR_JALR;
        use_imm = 1'b1;
        imm = imm_i;
        rd_we = 1'b1;
        rs1_en = 1'b1;
        call = rd_link;
        ret = rs1_link && !(rd_link && (rd == rs1));
      end

      OPC_BRANCH: begin
        legal = (funct3[2:1] != 2'b01);
        fu = FU_BRU;
        op = {2'b00, funct3};
        imm = imm_b;
        rs1_en = 1'b1;
        rs2_en = 1'b1;
      end

      OPC_LOAD: begin
        legal = (funct3 != 3'b111);
        fu = FU_LOAD;
        op = {2'b00, funct3};
        use_imm = 1'b1;
        imm = imm_i;
        rd_we = 1'b1;
        rs1_en = 1'b1;
      end

      OPC_LOAD_FP: begin
        legal = (funct3[2:1] == 2'b01);
        fu = FU_LOAD;
        op = {2'b00, funct3};
        fmt = funct3[0];
        use_imm = 1'b1;
        imm = imm_i;
        rd_we = 1'b1;
        rd_fp = 1'b1;
        rs1_en = 1'b1;
      end

      OPC_STORE: begin
        legal = !funct3[2];
        fu = FU_STORE;
        op = {2'b00, funct3};
        use_imm = 1'b1;
        imm = imm_s;
        rs1_en = 1'b1;
        rs2_en = 1'b1;
      end

      OPC_STORE_FP: begin
        legal = (funct3[2:1] == 2'b01);
        fu = FU_STORE;
        op = {2'b00, funct3};
        fmt = funct3[0];
        use_imm = 1'b1;
        imm = imm_s;
        rs1_en = 1'b1;
        rs2_en = 1'b1;
        rs2_fp = 1'b1;
      end

      OPC_MISC_MEM: begin
        // Reserved fence fields are ignored, as the ISA asks
        legal = (funct3[2:1] == 2'b00);
        fu = FU_SYS;
        op = funct3[0] ? OP_SYS_FENCE_I : OP_SYS_FENCE;
        imm = funct3[0] ? {DU_IMM_W{1'b0}} : imm_upper12;
      end

      OPC_OP_IMM, OPC_OP_IMM_32: begin
        word = (opcode == OPC_OP_IMM_32);
        fu = FU_ALU;
        use_imm = 1'b1;
        imm = imm_i;
        rd_we = 1'b1;
        rs1_en = 1'b1;
        case (funct3)
          3'b000: begin
            legal = 1'b1;
            op = OP_ALU_ADD;
          end
          3'b001: begin
            legal = (funct6 == 6'b000000) && !(word && insn_i[25]);
            op = OP_ALU_SLL;
            imm = imm_shamt;
          end
          3'b010: begin
            legal = !word;
            op = OP_ALU_SLT;
          end
          3'b011: begin
            legal = !word;
            op = OP_ALU_SLTU;
          end
          3'b100: begin
            legal = !word;
            op = OP_ALU_XOR;
          end
          3'b101: begin
            legal = ((funct6 == 6'b000000) || (funct6 == 6'b010000)) && !(word && insn_i[25]);
            op = insn_i[30] ? OP_ALU_SRA : OP_ALU_SRL;
            imm = imm_shamt;
          end
          3'b110: begin
            legal = !word;
            op = OP_ALU_OR;
          end
          default: begin
            legal = !word;
            op = OP_ALU_AND;
          end
        endcase
      end

      OPC_OP, OPC_OP_32: begin
        word = (opcode == OPC_OP_32);
        fu = FU_ALU;
        rd_we = 1'b1;
        rs1_en = 1'b1;
        rs2_en = 1'b1;
        case (funct7)
          F7_BASE: begin
            legal = !word || (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b101);
            case (funct3)
              3'b000:  op = OP_ALU_ADD;
              3'b001:  op = OP_ALU_SLL;
              3'b010:  op = OP_ALU_SLT;
              3'b011:  op = OP_ALU_SLTU;
              3'b100:  op = OP_ALU_XOR;
              3'b101:  op = OP_ALU_SRL;
              3'b110:  op = OP_ALU_OR;
              default: op = OP_ALU_AND;
            endcase
          end
          F7_ALT: begin
            legal = (funct3 == 3'b000) || (funct3 == 3'b101);
            op = funct3[2] ? OP_ALU_SRA : OP_ALU_SUB;
          end
          F7_MULDIV: begin
            legal = !word || (funct3 == 3'b000) || funct3[2];
            fu = funct3[2] ? FU_DIV : FU_MUL;
            op = {3'b000, funct3[1:0]};
          end
          default: legal = 1'b0;
        endcase
      end

      OPC_AMO: begin
        word = !funct3[0];
        fu = FU_AMO;
        imm = imm_amo;
        rd_we = 1'b1;
        rs1_en = 1'b1;
        rs2_en = 1'b1;
        legal = (funct3[2:1] == 2'b01);
        case (funct5)
          AMO5_LR: begin
            op = OP_AMO_LR;
            rs2_en = 1'b0;
            legal = legal && rs2_zero;
          end
          AMO5_SC:   op = OP_AMO_SC;
          AMO5_SWAP: op = OP_AMO_SWAP;
          AMO5_ADD:  op = OP_AMO_ADD;
          AMO5_XOR:  op = OP_AMO_XOR;
          AMO5_AND:  op = OP_AMO_AND;
          AMO5_OR:   op = OP_AMO_OR;
          AMO5_MIN:  op = OP_AMO_MIN;
          AMO5_MAX:  op = OP_AMO_MAX;
          AMO5_MINU: op = OP_AMO_MINU;
          AMO5_MAXU: op = OP_AMO_MAXU;
          default:   legal = 1'b0;
        endcase
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        legal = fmt_ok && rm_ok;
        fu = FU_FPU;
        op = {3'b000, opcode[3:2]};
        fmt = insn_i[25];
        rm_used = 1'b1;
        rd_we = 1'b1;
        rd_fp = 1'b1;
        rs1_en = 1'b1;
        rs1_fp = 1'b1;
        rs2_en = 1'b1;
        rs2_fp = 1'b1;
        rs3_en = 1'b1;
      end

      OPC_OP_FP: begin
        fu = FU_FPU;
        fmt = insn_i[25];
        rd_we = 1'b1;
        rd_fp = 1'b1;
        rs1_en = 1'b1;
        rs1_fp = 1'b1;
        case (funct5)
          FP5_ADD, FP5_SUB, FP5_MUL: begin
            legal = fmt_ok && rm_ok;
            op = (funct5 == FP5_ADD) ? OP_FP_ADD : (funct5 == FP5_SUB) ? OP_FP_SUB : OP_FP_MUL;
            rm_used = 1'b1;
            rs2_en = 1'b1;
            rs2_fp = 1'b1;
          end
          FP5_DIV: begin
            legal = fmt_ok && rm_ok;
            fu = FU_FDIV;
            op = OP_FDIV_DIV;
            rm_used = 1'b1;
            rs2_en = 1'b1;
            rs2_fp = 1'b1;
          end
          FP5_SQRT: begin
            legal = fmt_ok && rm_ok && rs2_zero;
            fu = FU_FDIV;
            op = OP_FDIV_SQRT;
            rm_used = 1'b1;
          end
          FP5_SGNJ: begin
            legal = fmt_ok && !funct3[2] && (funct3[1:0] != 2'b11);
            op = (funct3 == 3'b000) ? OP_FP_SGNJ : (funct3 == 3'b001) ? OP_FP_SGNJN : OP_FP_SGNJX;
            rs2_en = 1'b1;
            rs2_fp = 1'b1;
          end
          FP5_MINMAX: begin
            legal = fmt_ok && (funct3[2:1] == 2'b00);
            op = funct3[0] ? OP_FP_MAX : OP_FP_MIN;
            rs2_en = 1'b1;
            rs2_fp = 1'b1;
          end
          FP5_CVT_F_F: begin
            // Only S from D and D from S exist
            legal = fmt_ok && rm_ok && (rs2[4:1] == 4'b0000) && (rs2[0] != insn_i[25]);
            op = OP_FP_CVT_F_F;
            rm_used = 1'b1;
          end
          FP5_CMP: begin
            legal = fmt_ok && (funct3[2] == 1'b0) && (funct3 != 3'b011);
            op = (funct3 == 3'b010) ? OP_FP_EQ : (funct3 == 3'b001) ? OP_FP_LT : OP_FP_LE;
            rd_fp = 1'b0;
            rs2_en = 1'b1;
            rs2_fp = 1'b1;
          end
          FP5_CVT_I_F: begin
            legal = fmt_ok && rm_ok && (rs2[4:2] == 3'b000);
            op = OP_FP_CVT_I_F;
            rm_used = 1'b1;
            cvt_used = 1'b1;
            rd_fp = 1'b0;
          end
          FP5_CVT_F_I: begin
            legal = fmt_ok && rm_ok && (rs2[4:2] == 3'b000);
            op = OP_FP_CVT_F_I;
            rm_used = 1'b1;
            cvt_used = 1'b1;
            rs1_fp = 1'b0;
          end
          FP5_MV_X_F: begin
            legal = fmt_ok && rs2_zero && (funct3[2:1] == 2'b00);
            op = funct3[0] ? OP_FP_CLASS : OP_FP_MV_X_F;
            rd_fp = 1'b0;
          end
          FP5_MV_F_X: begin
            legal = fmt_ok && rs2_zero && (funct3 == 3'b000);
            op = OP_FP_MV_F_X;
            rs1_fp = 1'b0;
          end
          default: legal = 1'b0;
        endcase
      end

      OPC_SYSTEM: begin
        case (funct3)
          3'b000: begin
            fu = FU_SYS;
            legal = 1'b1;
            case (insn_i)
              INSN_ECALL: op = OP_SYS_ECALL;
              INSN_EBREAK: op = OP_SYS_EBREAK;
              INSN_SRET: op = OP_SYS_SRET;
              INSN_MRET: op = OP_SYS_MRET;
              INSN_WFI: op = OP_SYS_WFI;
              default: begin
                legal = (funct7 == F7_SFENCE_VMA) && (rd == REG_ZERO);
                op = OP_SYS_SFENCE_VMA;
                rs1_en = 1'b1;
                rs2_en = 1'b1;
              end
            endcase
          end
          3'b100: legal = 1'b0;
          default: begin
            legal = 1'b1;
            fu = FU_CSR;
            op = {3'b000, funct3[1:0]};
            use_imm = funct3[2];
            imm = imm_upper12;
            rd_we = 1'b1;
            rs1_en = !funct3[2];
            zimm = funct3[2];
          end
        endcase
      end

      default: legal = 1'b0;
    endcase
  end

  // Reject non-32-bit encodings, then let a fetch exception win
  wire valid_enc = legal && (insn_i[1:0] == 2'b11);
  wire take = valid_enc && !exc_i;
  wire rd_write = take && rd_we && (rd_fp || (rd != REG_ZERO));

  reg uop_exc;
  reg [CAUSE_W-1:0] uop_cause;

  always @(*) begin
    uop_exc   = exc_i || !valid_enc;
    uop_cause = exc_i ? cause_i : (valid_enc ? {CAUSE_W{1'b0}} : CAUSE_ILLEGAL);
  end

  // Pack the micro-op
  assign uop_o[DU_FU_LSB+:DU_FU_W] = take ? fu : FU_NONE;
  assign uop_o[DU_OP_LSB+:DU_OP_W] = take ? op : {OP_W{1'b0}};
  assign uop_o[DU_WORD_BIT] = take && word;
  assign uop_o[DU_FMT_BIT] = take && fmt;
  assign uop_o[DU_RM_LSB+:DU_RM_W] = (take && rm_used) ? funct3 : {DU_RM_W{1'b0}};
  assign uop_o[DU_CVT_LSB+:DU_CVT_W] = (take && cvt_used) ? rs2[1:0] : {DU_CVT_W{1'b0}};
  assign uop_o[DU_USE_IMM_BIT] = take && use_imm;
  assign uop_o[DU_IMM_LSB+:DU_IMM_W] = take ? imm : {DU_IMM_W{1'b0}};
  assign uop_o[DU_RD_LSB+:AREG_W] = rd_write ? rd : REG_ZERO;
  assign uop_o[DU_RD_WE_BIT] = rd_write;
  assign uop_o[DU_RD_FP_BIT] = rd_write && rd_fp;
  assign uop_o[DU_RS1_LSB+:AREG_W] = (take && (rs1_en || zimm)) ? rs1 : REG_ZERO;
  assign uop_o[DU_RS1_EN_BIT] = take && rs1_en;
  assign uop_o[DU_RS1_FP_BIT] = take && rs1_en && rs1_fp;
  assign uop_o[DU_RS2_LSB+:AREG_W] = (take && rs2_en) ? rs2 : REG_ZERO;
  assign uop_o[DU_RS2_EN_BIT] = take && rs2_en;
  assign uop_o[DU_RS2_FP_BIT] = take && rs2_en && rs2_fp;
  assign uop_o[DU_RS3_LSB+:AREG_W] = (take && rs3_en) ? rs3 : REG_ZERO;
  assign uop_o[DU_RS3_EN_BIT] = take && rs3_en;
  assign uop_o[DU_RVC_BIT] = rvc_i;
  assign uop_o[DU_PC_LSB+:PC_W] = pc_i;
  assign uop_o[DU_INSN_LSB+:INSN_W] = rvc_i ? {16'h0000, cinsn_i} : insn_i;
  assign uop_o[DU_EXC_BIT] = uop_exc;
  assign uop_o[DU_CAUSE_LSB+:CAUSE_W] = uop_cause;
  assign uop_o[DU_PRED_TAKEN_BIT] = pred_taken_i;
  assign uop_o[DU_PRED_TARGET_LSB+:PC_W] = pred_target_i;
  assign uop_o[DU_BPQ_LSB+:BPQ_IDX_W] = bpq_i;
  assign uop_o[DU_CALL_BIT] = take && call;
  assign uop_o[DU_RET_BIT] = take && ret;

endmodule
