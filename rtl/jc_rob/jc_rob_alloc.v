// Slot state and payload of a dispatched row

module jc_rob_alloc (
    ds_uop_i,
    ds_pdst_we_i,
    ds_pdst_i,
    ds_pdst_old_i,
    ds_done_i,
    ds_lq_i,
    ds_lq_idx_i,
    ds_sq_i,
    ds_sq_idx_i,
    priv_i,
    tvm_i,
    tw_i,
    tsr_i,
    al_cmp_o,
    al_exc_o,
    al_cause_o,
    al_tsrc_o,
    al_kind_o,
    al_fps_o,
    al_dyn_o,
    al_rfp_o,
    al_pay_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_rob_defs.vh"

  localparam SL = ROB_SLOTS;

  // Dispatched row and the privilege of its hart
  input wire [SL*DU_W-1:0] ds_uop_i;
  input wire [SL-1:0] ds_pdst_we_i;
  input wire [SL*PREG_W-1:0] ds_pdst_i;
  input wire [SL*PREG_W-1:0] ds_pdst_old_i;
  input wire [SL-1:0] ds_done_i;
  input wire [SL-1:0] ds_lq_i;
  input wire [SL*LQ_IDX_W-1:0] ds_lq_idx_i;
  input wire [SL-1:0] ds_sq_i;
  input wire [SL*SQ_IDX_W-1:0] ds_sq_idx_i;
  input wire [1:0] priv_i;
  input wire tvm_i;
  input wire tw_i;
  input wire tsr_i;

  // Slot state and payload
  output reg [SL-1:0] al_cmp_o;
  output reg [SL-1:0] al_exc_o;
  output reg [SL*CAUSE_W-1:0] al_cause_o;
  output reg [SL*TSRC_W-1:0] al_tsrc_o;
  output reg [SL*ROB_KIND_W-1:0] al_kind_o;
  output reg [SL-1:0] al_fps_o;
  output reg [SL-1:0] al_dyn_o;
  output reg [SL-1:0] al_rfp_o;
  output reg [SL*PL_W-1:0] al_pay_o;

  reg [DU_W-1:0] uop;
  reg [FU_W-1:0] fu;
  reg [OP_W-1:0] op;
  reg sys_trap;
  reg [CAUSE_W-1:0] sys_cause;
  reg [TSRC_W-1:0] sys_tsrc;
  reg [ROB_KIND_W-1:0] kind;
  reg [BR_KIND_W-1:0] bkind;
  integer s;
  always @* begin
    for (s = 0; s < SL; s = s + 1) begin
      uop = ds_uop_i[s*DU_W+:DU_W];
      fu = uop[DU_FU_LSB+:DU_FU_W];
      op = uop[DU_OP_LSB+:DU_OP_W];

      // ECALL, EBREAK and system instructions that the hart's mode or mstatus forbids trap
      // at the head
      sys_trap = 1'b0;
      sys_cause = CAUSE_ILLEGAL;
      sys_tsrc = TSRC_INSN;
      kind = KIND_PLAIN;
      case (fu)
        FU_BRU:  kind = KIND_BRANCH;
        FU_LOAD: kind = KIND_LOAD;
        FU_CSR:  kind = KIND_CSR;
        FU_SYS: begin
          case (op)
            OP_SYS_ECALL: begin
              sys_trap  = 1'b1;
              sys_cause = CAUSE_ECALL_U + {4'd0, priv_i};
              sys_tsrc  = TSRC_ZERO;
            end
            OP_SYS_EBREAK: begin
              sys_trap  = 1'b1;
              sys_cause = CAUSE_BREAKPOINT;
              sys_tsrc  = TSRC_PC;
            end
            OP_SYS_MRET: begin
              kind = KIND_MRET;
              sys_trap = (priv_i != PRIV_M);
            end
            OP_SYS_SRET: begin
              kind = KIND_SRET;
              sys_trap = (priv_i == PRIV_U) || ((priv_i == PRIV_S) && tsr_i);
            end
            OP_SYS_WFI: begin
              kind = KIND_WFI;
              sys_trap = (priv_i == PRIV_U) || ((priv_i == PRIV_S) && tw_i);
            end
            OP_SYS_FENCE: kind = KIND_FENCE;
            OP_SYS_FENCE_I: kind = KIND_FENCE_I;
            OP_SYS_SFENCE_VMA: begin
              kind = KIND_SFENCE;
              sys_trap = (priv_i == PRIV_U) || ((priv_i == PRIV_S) && tvm_i);
            end
            default: sys_trap = 1'b1;
          endcase
        end
        default: kind = KIND_PLAIN;
      endcase
      if (uop[DU_EXC_BIT]) begin
        kind = KIND_PLAIN;
        sys_trap = 1'b0;
      end else if (sys_trap) begin
        kind = KIND_PLAIN;
      end

      al_kind_o[s*ROB_KIND_W+:ROB_KIND_W] = kind;
      al_cmp_o[s] = ds_done_i[s] || sys_trap;
      al_exc_o[s] = uop[DU_EXC_BIT] || sys_trap;
      al_cause_o[s*CAUSE_W+:CAUSE_W] = uop[DU_EXC_BIT] ? uop[DU_CAUSE_LSB+:CAUSE_W] : sys_cause;
      al_tsrc_o[s*TSRC_W+:TSRC_W] = !uop[DU_EXC_BIT] ? sys_tsrc :
          ((uop[DU_CAUSE_LSB+:CAUSE_W] == CAUSE_ILLEGAL) ? TSRC_INSN : TSRC_PC);
      al_fps_o[s] = !uop[DU_EXC_BIT] && ((fu == FU_FPU) || (fu == FU_FDIV) ||
          ((fu == FU_LOAD) && uop[DU_RD_FP_BIT]) || ((fu == FU_STORE) && uop[DU_RS2_FP_BIT]));
      al_dyn_o[s] = !uop[DU_EXC_BIT] && ((fu == FU_FPU) || (fu == FU_FDIV)) &&
          (uop[DU_RM_LSB+:DU_RM_W] == RM_DYN);

      // Predictor kind of a branch
      if (uop[DU_CALL_BIT]) begin
        bkind = BR_KIND_CALL;
      end else if (uop[DU_RET_BIT]) begin
        bkind = BR_KIND_RET;
      end else if ((op == OP_BR_JAL) || (op == OP_BR_JALR)) begin
        bkind = BR_KIND_JUMP;
      end else begin
        bkind = BR_KIND_COND;
      end

      // Payload
      al_pay_o[s*PL_W+PL_PC_LSB+:PC_W] = uop[DU_PC_LSB+:PC_W];
      al_pay_o[s*PL_W+PL_INSN_LSB+:INSN_W] = uop[DU_INSN_LSB+:INSN_W];
      al_pay_o[s*PL_W+PL_RVC_BIT] = uop[DU_RVC_BIT];
      al_pay_o[s*PL_W+PL_RD_LSB+:AREG_W] = uop[DU_RD_LSB+:AREG_W];
      al_pay_o[s*PL_W+PL_PWE_BIT] = ds_pdst_we_i[s];
      al_pay_o[s*PL_W+PL_RFP_BIT] = uop[DU_RD_FP_BIT];
      al_pay_o[s*PL_W+PL_PDST_LSB+:PREG_W] = ds_pdst_i[s*PREG_W+:PREG_W];
      al_pay_o[s*PL_W+PL_POLD_LSB+:PREG_W] = ds_pdst_old_i[s*PREG_W+:PREG_W];
      al_pay_o[s*PL_W+PL_LQ_BIT] = ds_lq_i[s];
      al_pay_o[s*PL_W+PL_LQ_IDX_LSB+:LQ_IDX_W] = ds_lq_idx_i[s*LQ_IDX_W+:LQ_IDX_W];
      al_pay_o[s*PL_W+PL_SQ_BIT] = ds_sq_i[s];
      al_pay_o[s*PL_W+PL_SQ_IDX_LSB+:SQ_IDX_W] = ds_sq_idx_i[s*SQ_IDX_W+:SQ_IDX_W];
      al_pay_o[s*PL_W+PL_BPQ_LSB+:BPQ_IDX_W] = uop[DU_BPQ_LSB+:BPQ_IDX_W];
      al_pay_o[s*PL_W+PL_BK_LSB+:BR_KIND_W] = bkind;
    end
  end

  // FP destination flag of each lane
  always @* begin
    for (s = 0; s < SL; s = s + 1) begin
      al_rfp_o[s] = ds_uop_i[s*DU_W+DU_RD_FP_BIT];
    end
  end

endmodule
