// jc_ex reference arithmetic, written from the RISC-V unprivileged ISA

package jc_ex_ref_pkg;

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  typedef logic [63:0] xword_t;
  typedef logic [40:0] pc_t;

  localparam xword_t MIN64 = 64'h8000_0000_0000_0000;
  localparam xword_t ONES64 = 64'hffff_ffff_ffff_ffff;

  function automatic xword_t sext32(input logic [31:0] value);

    return {{32{value[31]}}, value};
  endfunction

  function automatic xword_t sext_imm(input logic [31:0] imm);

    return {{32{imm[31]}}, imm};
  endfunction

  function automatic xword_t pc_to_addr(input pc_t pc);

    return {{23{pc[40]}}, pc};
  endfunction

  // The PC that jc_ex reports for a 64-bit address (unit specification)
  function automatic pc_t addr_to_pc(input xword_t address);

    if ($signed(address) == $signed(address[40:0])) return address[40:0];
    return {2'b10, address[38:0]};
  endfunction

  // Register-register, register-immediate and upper-immediate operations
  function automatic xword_t ref_alu(input logic [4:0] op, input bit word, input xword_t rs1,
                                     input xword_t rs2, input logic [31:0] imm, input bit use_imm,
                                     input pc_t pc);

    xword_t operand;
    logic [31:0] low;
    operand = use_imm ? sext_imm(imm) : rs2;
    if (op == OP_ALU_LUI) return sext_imm(imm);
    if (op == OP_ALU_AUIPC) return pc_to_addr(pc) + sext_imm(imm);
    if (word) begin
      case (op)
        OP_ALU_ADD: low = rs1[31:0] + operand[31:0];
        OP_ALU_SUB: low = rs1[31:0] - operand[31:0];
        OP_ALU_SLL: low = rs1[31:0] << operand[4:0];
        OP_ALU_SRL: low = rs1[31:0] >> operand[4:0];
        OP_ALU_SRA: low = $signed(rs1[31:0]) >>> operand[4:0];
        default: low = 32'hdead_beef;
      endcase
      return sext32(low);
    end
    case (op)
      OP_ALU_ADD: return rs1 + operand;
      OP_ALU_SUB: return rs1 - operand;
      OP_ALU_SLL: return rs1 << operand[5:0];
      OP_ALU_SLT: return ($signed(rs1) < $signed(operand)) ? 64'd1 : 64'd0;
      OP_ALU_SLTU: return (rs1 < operand) ? 64'd1 : 64'd0;
      OP_ALU_XOR: return rs1 ^ operand;
      OP_ALU_SRL: return rs1 >> operand[5:0];
      OP_ALU_SRA: return $signed(rs1) >>> operand[5:0];
      OP_ALU_OR: return rs1 | operand;
      OP_ALU_AND: return rs1 & operand;
      default: return 64'hdead_beef_dead_beef;
    endcase
  endfunction

  // M extension multiplies
  function automatic xword_t ref_mul(input logic [4:0] op, input bit word, input xword_t rs1,
                                     input xword_t rs2);

    logic [127:0] product;
    logic [ 31:0] low;
    if (word) begin
      low = rs1[31:0] * rs2[31:0];
      return sext32(low);
    end
    case (op)
      OP_MUL_MUL: begin
        product = {64'd0, rs1} * {64'd0, rs2};
        return product[63:0];
      end
      OP_MUL_MULH: product = {{64{rs1[63]}}, rs1} * {{64{rs2[63]}}, rs2};
      OP_MUL_MULHSU: product = {{64{rs1[63]}}, rs1} * {64'd0, rs2};
      default: product = {64'd0, rs1} * {64'd0, rs2};
    endcase
    return product[127:64];
  endfunction

  // M extension divides, with the results the ISA defines for a zero divisor and overflow
  function automatic xword_t ref_div(input logic [4:0] op, input bit word, input xword_t rs1,
                                     input xword_t rs2);

    logic [31:0] a32;
    logic [31:0] b32;
    if (word) begin
      a32 = rs1[31:0];
      b32 = rs2[31:0];
      case (op)
        OP_DIV_DIV: begin
          if (b32 == 0) return ONES64;
          if (a32 == 32'h8000_0000 && b32 == 32'hffff_ffff) return sext32(a32);
          return sext32($signed(a32) / $signed(b32));
        end
        OP_DIV_DIVU: return (b32 == 0) ? ONES64 : sext32(a32 / b32);
        OP_DIV_REM: begin
          if (b32 == 0) return sext32(a32);
          if (a32 == 32'h8000_0000 && b32 == 32'hffff_ffff) return 64'd0;
          return sext32($signed(a32) % $signed(b32));
        end
        default: return (b32 == 0) ? sext32(a32) : sext32(a32 % b32);
      endcase
    end
    case (op)
      OP_DIV_DIV: begin
        if (rs2 == 0) return ONES64;
        if (rs1 == MIN64 && rs2 == ONES64) return MIN64;
        return $signed(rs1) / $signed(rs2);
      end
      OP_DIV_DIVU: return (rs2 == 0) ? ONES64 : rs1 / rs2;
      OP_DIV_REM: begin
        if (rs2 == 0) return rs1;
        if (rs1 == MIN64 && rs2 == ONES64) return 64'd0;
        return $signed(rs1) % $signed(rs2);
      end
      default: return (rs2 == 0) ? rs1 : rs1 % rs2;
    endcase
  endfunction

  // Divide latency from EX to write-back (unit specification)
  function automatic int ref_div_latency(input logic [4:0] op, input bit word, input xword_t rs1,
                                         input xword_t rs2);

    xword_t magnitude;
    bit is_signed;
    if (word) return 19;
    is_signed = (op == OP_DIV_DIV) || (op == OP_DIV_REM);
    magnitude = (is_signed && rs1[63]) ? -rs1 : rs1;
    return (magnitude < 64'h1_0000_0000 && rs2 != 0) ? 19 : 35;
  endfunction

  // Conditional branches and jumps
  typedef struct {
    bit taken;
    bit [40:0] target;
    bit [63:0] link;
    bit [40:0] redirect;
    bit mispredict;
    bit narrowed;
  } branch_t;

  function automatic branch_t ref_branch(input logic [4:0] op, input xword_t rs1, input xword_t rs2,
                                         input logic [31:0] imm, input pc_t pc, input bit rvc,
                                         input bit pred_taken, input pc_t pred_target);

    branch_t result;
    xword_t  address;
    case (op)
      OP_BR_EQ:  result.taken = (rs1 == rs2);
      OP_BR_NE:  result.taken = (rs1 != rs2);
      OP_BR_LT:  result.taken = ($signed(rs1) < $signed(rs2));
      OP_BR_GE:  result.taken = ($signed(rs1) >= $signed(rs2));
      OP_BR_LTU: result.taken = (rs1 < rs2);
      OP_BR_GEU: result.taken = (rs1 >= rs2);
      default:   result.taken = 1'b1;
    endcase
    if (op == OP_BR_JALR) address = (rs1 + sext_imm(imm)) & ~64'd1;
    else address = (pc_to_addr(pc) + sext_imm(imm)) & ~64'd1;
    result.target = addr_to_pc(address);
    result.narrowed = (pc_to_addr(result.target) != address);
    result.link = pc_to_addr(pc) + (rvc ? 64'd2 : 64'd4);
    result.redirect = result.taken ? result.target : addr_to_pc(result.link);
    result.mispredict = (result.taken != pred_taken) ||
        (result.taken && (result.target != pred_target));
    return result;
  endfunction

endpackage
