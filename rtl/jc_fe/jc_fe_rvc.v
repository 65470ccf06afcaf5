// RVC expander

module jc_fe_rvc (
    cinsn_i,
    insn_o,
    illegal_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam CINSN_W = 16;

  // Major opcodes
  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_STORE = 7'b0100011;
  localparam [6:0] OPC_STORE_FP = 7'b0100111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_BRANCH = 7'b1100011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;

  // Expanded forms
  localparam [INSN_W-1:0] INSN_EBREAK = 32'h0010_0073;
  localparam [INSN_W-1:0] INSN_NONE = 32'h0000_0000;

  // Quadrants
  localparam [1:0] QUAD_0 = 2'b00;
  localparam [1:0] QUAD_1 = 2'b01;
  localparam [1:0] QUAD_2 = 2'b10;

  localparam [4:0] REG_ZERO = 5'd0;
  localparam [4:0] REG_RA = 5'd1;
  localparam [4:0] REG_SP = 5'd2;

  input wire [CINSN_W-1:0] cinsn_i;
  output reg [INSN_W-1:0] insn_o;
  output reg illegal_o;

  function [INSN_W-1:0] enc_i;
    input [11:0] imm;
    input [4:0] rs1;
    input [2:0] funct3;
    input [4:0] rd;
    input [6:0] opcode;
    begin
      enc_i = {imm, rs1, funct3, rd, opcode};
    end
  endfunction

  function [INSN_W-1:0] enc_s;
    input [11:0] imm;
    input [4:0] rs2;
    input [4:0] rs1;
    input [2:0] funct3;
    input [6:0] opcode;
    begin
      enc_s = {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
    end
  endfunction

  function [INSN_W-1:0] enc_r;
    input [6:0] funct7;
    input [4:0] rs2;
    input [4:0] rs1;
    input [2:0] funct3;
    input [4:0] rd;
    input [6:0] opcode;
    begin
      enc_r = {funct7, rs2, rs1, funct3, rd, opcode};
    end
  endfunction

  function [INSN_W-1:0] enc_b;
    input [12:1] imm;
    input [4:0] rs1;
    input [2:0] funct3;
    begin
      enc_b = {imm[12], imm[10:5], REG_ZERO, rs1, funct3, imm[4:1], imm[11], OPC_BRANCH};
    end
  endfunction

  function [INSN_W-1:0] enc_j;
    input [20:1] imm;
    begin
      enc_j = {imm[20], imm[10:1], imm[11], imm[19:12], REG_ZERO, OPC_JAL};
    end
  endfunction

  // Fields
  wire [1:0] quadrant = cinsn_i[1:0];
  wire [2:0] funct3 = cinsn_i[15:13];
  wire [4:0] rd = cinsn_i[11:7];
  wire [4:0] rs2 = cinsn_i[6:2];
  wire [4:0] low_reg = {2'b01, cinsn_i[4:2]};
  wire [4:0] high_reg = {2'b01, cinsn_i[9:7]};
  wire [5:0] shamt = {cinsn_i[12], cinsn_i[6:2]};

  // Immediates
  wire [11:0] imm_addi4spn = {2'b00, cinsn_i[10:7], cinsn_i[12:11], cinsn_i[5], cinsn_i[6], 2'b00};
  wire [11:0] imm_lw = {5'b00000, cinsn_i[5], cinsn_i[12:10], cinsn_i[6], 2'b00};
  wire [11:0] imm_ld = {4'b0000, cinsn_i[6:5], cinsn_i[12:10], 3'b000};
  wire [11:0] imm_ci = {{7{cinsn_i[12]}}, cinsn_i[6:2]};
  wire [11:0] imm_addi16sp = {
    {3{cinsn_i[12]}}, cinsn_i[4:3], cinsn_i[5], cinsn_i[2], cinsn_i[6], 4'b0000
  };
  wire [19:0] imm_lui = {{15{cinsn_i[12]}}, cinsn_i[6:2]};
  wire [20:1] imm_j = {
    {10{cinsn_i[12]}},
    cinsn_i[8],
    cinsn_i[10:9],
    cinsn_i[6],
    cinsn_i[7],
    cinsn_i[2],
    cinsn_i[11],
    cinsn_i[5:3]
  };
  wire [12:1] imm_b = {{5{cinsn_i[12]}}, cinsn_i[6:5], cinsn_i[2], cinsn_i[11:10], cinsn_i[4:3]};
  wire [11:0] imm_lwsp = {4'b0000, cinsn_i[3:2], cinsn_i[12], cinsn_i[6:4], 2'b00};
  wire [11:0] imm_ldsp = {3'b000, cinsn_i[4:2], cinsn_i[12], cinsn_i[6:5], 3'b000};
  wire [11:0] imm_swsp = {4'b0000, cinsn_i[8:7], cinsn_i[12:9], 2'b00};
  wire [11:0] imm_sdsp = {3'b000, cinsn_i[9:7], cinsn_i[12:10], 3'b000};

  // Reserved immediates and registers
  wire addi4spn_zero = (imm_addi4spn == 12'd0);
  wire ci_zero = (shamt == 6'd0);
  wire rd_zero = (rd == REG_ZERO);
  wire rs2_zero = (rs2 == REG_ZERO);

  reg [INSN_W-1:0] expand;
  reg reserved;

  // Expand by quadrant and funct3
  always @(*) begin
    expand   = INSN_NONE;
    reserved = 1'b0;
    case (quadrant)
      QUAD_0: begin
        case (funct3)
          3'b000: begin
            expand   = enc_i(imm_addi4spn, REG_SP, 3'b000, low_reg, OPC_OP_IMM);
            reserved = addi4spn_zero;
          end
          3'b001:  expand = enc_i(imm_ld, high_reg, 3'b011, low_reg, OPC_LOAD_FP);
          3'b010:  expand = enc_i(imm_lw, high_reg, 3'b010, low_reg, OPC_LOAD);
          3'b011:  expand = enc_i(imm_ld, high_reg, 3'b011, low_reg, OPC_LOAD);
          3'b101:  expand = enc_s(imm_ld, low_reg, high_reg, 3'b011, OPC_STORE_FP);
          3'b110:  expand = enc_s(imm_lw, low_reg, high_reg, 3'b010, OPC_STORE);
          3'b111:  expand = enc_s(imm_ld, low_reg, high_reg, 3'b011, OPC_STORE);
          default: reserved = 1'b1;
        endcase
      end

      QUAD_1: begin
        case (funct3)
          3'b000:  expand = enc_i(imm_ci, rd, 3'b000, rd, OPC_OP_IMM);
          3'b001: begin
            expand   = enc_i(imm_ci, rd, 3'b000, rd, OPC_OP_IMM_32);
            reserved = rd_zero;
          end
          3'b010:  expand = enc_i(imm_ci, REG_ZERO, 3'b000, rd, OPC_OP_IMM);
          3'b011: begin
            // rd x2 selects C.ADDI16SP, every other rd C.LUI
            if (rd == REG_SP) begin
              expand = enc_i(imm_addi16sp, REG_SP, 3'b000, REG_SP, OPC_OP_IMM);
            end else begin
              expand = {imm_lui, rd, OPC_LUI};
            end
            reserved = ci_zero;
          end
          3'b100: begin
            case (cinsn_i[11:10])
              2'b00: expand = enc_i({6'b000000, shamt}, high_reg, 3'b101, high_reg, OPC_OP_IMM);
              2'b01: expand = enc_i({6'b010000, shamt}, high_reg, 3'b101, high_reg, OPC_OP_IMM);
              2'b10: expand = enc_i(imm_ci, high_reg, 3'b111, high_reg, OPC_OP_IMM);
              default: begin
                case ({
                  cinsn_i[12], cinsn_i[6:5]
                })
                  3'b000: expand = enc_r(7'b0100000, low_reg, high_reg, 3'b000, high_reg, OPC_OP);
                  3'b001: expand = enc_r(7'b0000000, low_reg, high_reg, 3'b100, high_reg, OPC_OP);
                  3'b010: expand = enc_r(7'b0000000, low_reg, high_reg, 3'b110, high_reg, OPC_OP);
                  3'b011: expand = enc_r(7'b0000000, low_reg, high_reg, 3'b111, high_reg, OPC_OP);
                  3'b100:
                  expand = enc_r(7'b0100000, low_reg, high_reg, 3'b000, high_reg, OPC_OP_32);
                  3'b101:
                  expand = enc_r(7'b0000000, low_reg, high_reg, 3'b000, high_reg, OPC_OP_32);
                  default: reserved = 1'b1;
                endcase
              end
            endcase
          end
          3'b101:  expand = enc_j(imm_j);
          3'b110:  expand = enc_b(imm_b, high_reg, 3'b000);
          default: expand = enc_b(imm_b, high_reg, 3'b001);
        endcase
      end

      QUAD_2: begin
        case (funct3)
          3'b000:  expand = enc_i({6'b000000, shamt}, rd, 3'b001, rd, OPC_OP_IMM);
          3'b001:  expand = enc_i(imm_ldsp, REG_SP, 3'b011, rd, OPC_LOAD_FP);
          3'b010: begin
            expand   = enc_i(imm_lwsp, REG_SP, 3'b010, rd, OPC_LOAD);
            reserved = rd_zero;
          end
          3'b011: begin
            expand   = enc_i(imm_ldsp, REG_SP, 3'b011, rd, OPC_LOAD);
            reserved = rd_zero;
          end
          3'b100: begin
            if (!cinsn_i[12]) begin
              if (rs2_zero) begin
                expand   = enc_i(12'd0, rd, 3'b000, REG_ZERO, OPC_JALR);
                reserved = rd_zero;
              end else begin
                expand = enc_r(7'b0000000, rs2, REG_ZERO, 3'b000, rd, OPC_OP);
              end
            end else if (rs2_zero) begin
              if (rd_zero) begin
                expand = INSN_EBREAK;
              end else begin
                expand = enc_i(12'd0, rd, 3'b000, REG_RA, OPC_JALR);
              end
            end else begin
              expand = enc_r(7'b0000000, rs2, rd, 3'b000, rd, OPC_OP);
            end
          end
          3'b101:  expand = enc_s(imm_sdsp, rs2, REG_SP, 3'b011, OPC_STORE_FP);
          3'b110:  expand = enc_s(imm_swsp, rs2, REG_SP, 3'b010, OPC_STORE);
          default: expand = enc_s(imm_sdsp, rs2, REG_SP, 3'b011, OPC_STORE);
        endcase
      end

      // Not a compressed parcel
      default: reserved = 1'b1;
    endcase
  end

  // Give an illegal parcel the all-zero word, which the decoder rejects
  always @(*) begin
    illegal_o = reserved;
    insn_o = reserved ? INSN_NONE : expand;
  end

endmodule
