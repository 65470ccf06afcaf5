// Branch unit

module jc_ex_bru (
    op_i,
    rs1_i,
    rs2_i,
    imm_i,
    pc_i,
    rvc_i,
    pred_taken_i,
    pred_target_i,
    taken_o,
    target_o,
    address_o,
    link_o,
    redirect_pc_o,
    mispredict_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam [XLEN-1:0] LEN_RVC = 2;
  localparam [XLEN-1:0] LEN_FULL = 4;
  localparam UPPER_W = XLEN - PC_W + 1;

  input wire [OP_W-1:0] op_i;
  input wire [XLEN-1:0] rs1_i;
  input wire [XLEN-1:0] rs2_i;
  input wire [DU_IMM_W-1:0] imm_i;
  input wire [PC_W-1:0] pc_i;
  input wire rvc_i;
  input wire pred_taken_i;
  input wire [PC_W-1:0] pred_target_i;
  output reg taken_o;
  output wire [PC_W-1:0] target_o;
  output wire [XLEN-1:0] address_o;
  output wire [XLEN-1:0] link_o;
  output wire [PC_W-1:0] redirect_pc_o;
  output wire mispredict_o;

  // Narrow a 64-bit address to a PC. An address that neither a bare nor an
  // Sv39 PC can hold becomes one that both modes reject, so fetch faults.
  function [PC_W-1:0] narrow_pc;
    input [XLEN-1:0] address;
    begin
      if (address[XLEN-1:PC_W-1] == {UPPER_W{1'b0}}) begin
        narrow_pc = {1'b0, address[PC_W-2:0]};
      end else if (address[XLEN-1:PC_W-1] == {UPPER_W{1'b1}}) begin
        narrow_pc = {1'b1, address[PC_W-2:0]};
      end else begin
        narrow_pc = {2'b10, address[PC_W-3:0]};
      end
    end
  endfunction

  wire [XLEN-1:0] ex_pc = {{(XLEN - PC_W) {pc_i[PC_W-1]}}, pc_i};
  wire [XLEN-1:0] ex_imm = {{(XLEN - DU_IMM_W) {imm_i[DU_IMM_W-1]}}, imm_i};

  // Compare operands
  wire ex_signed = (op_i == OP_BR_LT) || (op_i == OP_BR_GE);
  wire ex_equal = (rs1_i == rs2_i);
  wire ex_less = $signed(
      {ex_signed && rs1_i[XLEN-1], rs1_i}
  ) < $signed(
      {ex_signed && rs2_i[XLEN-1], rs2_i}
  );

  always @* begin
    case (op_i)
      OP_BR_EQ: taken_o = ex_equal;
      OP_BR_NE: taken_o = !ex_equal;
      OP_BR_LT, OP_BR_LTU: taken_o = ex_less;
      OP_BR_GE, OP_BR_GEU: taken_o = !ex_less;
      default: taken_o = 1'b1;
    endcase
  end

  // Add the offset with bit 0 cleared
  wire [XLEN-1:0] ex_base = (op_i == OP_BR_JALR) ? rs1_i : ex_pc;
  wire [XLEN-2:0] ex_target_hi = ex_base[XLEN-1:1] + ex_imm[XLEN-1:1] +
      {{(XLEN - 2) {1'b0}}, ex_base[0] && ex_imm[0]};

  assign address_o = {ex_target_hi, 1'b0};
  assign target_o = narrow_pc(address_o);
  assign link_o = ex_pc + (rvc_i ? LEN_RVC : LEN_FULL);
  assign redirect_pc_o = taken_o ? target_o : narrow_pc(link_o);
  assign mispredict_o = (taken_o != pred_taken_i) || (taken_o && (target_o != pred_target_i));

endmodule
