// Integer ALU

module jc_ex_alu (
    op_i,
    word_i,
    rs1_i,
    rs2_i,
    imm_i,
    use_imm_i,
    pc_i,
    result_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam WORD_W = 32;
  localparam SHAMT_W = 6;

  input wire [OP_W-1:0] op_i;
  input wire word_i;
  input wire [XLEN-1:0] rs1_i;
  input wire [XLEN-1:0] rs2_i;
  input wire [DU_IMM_W-1:0] imm_i;
  input wire use_imm_i;
  input wire [PC_W-1:0] pc_i;
  output wire [XLEN-1:0] result_o;

  // Operands
  wire ex_upper = (op_i == OP_ALU_LUI) || (op_i == OP_ALU_AUIPC);
  wire [XLEN-1:0] ex_imm = {{(XLEN - DU_IMM_W) {imm_i[DU_IMM_W-1]}}, imm_i};
  wire [XLEN-1:0] ex_pc = {{(XLEN - PC_W) {pc_i[PC_W-1]}}, pc_i};
  wire [XLEN-1:0] ex_opa = (op_i == OP_ALU_AUIPC) ? ex_pc : rs1_i;
  wire [XLEN-1:0] ex_opb = (use_imm_i || ex_upper) ? ex_imm : rs2_i;

  // Add, subtract and compare apart, so that each is one carry tree from the operands
  wire [XLEN-1:0] ex_add = ex_opa + ex_opb;
  wire [XLEN-1:0] ex_diff = ex_opa - ex_opb;
  wire ex_below = (ex_opa < ex_opb);
  wire ex_less = ((op_i == OP_ALU_SLT) && (ex_opa[XLEN-1] != ex_opb[XLEN-1])) ? ex_opa[XLEN-1] : ex_below;

  // Shifts
  wire ex_arith = (op_i == OP_ALU_SRA);
  wire [SHAMT_W-1:0] ex_shamt = {ex_opb[SHAMT_W-1] && !word_i, ex_opb[SHAMT_W-2:0]};
  wire [XLEN-1:0] ex_shift_in = word_i ?
      {{WORD_W{ex_arith && ex_opa[WORD_W-1]}}, ex_opa[WORD_W-1:0]} : ex_opa;
  wire ex_fill = ex_arith && ex_shift_in[XLEN-1];
  wire [XLEN-1:0] ex_fill_mask = ~({XLEN{1'b1}} >> ex_shamt);
  wire [XLEN-1:0] ex_shr = (ex_shift_in >> ex_shamt) | ({XLEN{ex_fill}} & ex_fill_mask);
  wire [XLEN-1:0] ex_shl = ex_opa << ex_shamt;

  // Select result
  reg [XLEN-1:0] ex_result;
  always @* begin
    case (op_i)
      OP_ALU_SLT, OP_ALU_SLTU: ex_result = {{(XLEN - 1) {1'b0}}, ex_less};
      OP_ALU_XOR: ex_result = ex_opa ^ ex_opb;
      OP_ALU_OR: ex_result = ex_opa | ex_opb;
      OP_ALU_AND: ex_result = ex_opa & ex_opb;
      OP_ALU_SLL: ex_result = ex_shl;
      OP_ALU_SRL, OP_ALU_SRA: ex_result = ex_shr;
      OP_ALU_LUI: ex_result = ex_imm;
      OP_ALU_SUB: ex_result = ex_diff;
      default: ex_result = ex_add;
    endcase
  end

  // Sign-extend word forms
  assign result_o = word_i ? {{WORD_W{ex_result[WORD_W-1]}}, ex_result[WORD_W-1:0]} : ex_result;

endmodule
