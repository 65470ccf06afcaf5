// Dispatch: steering of the lanes into the queues and wakeup of their sources

module jc_iq_ds (
    clk_i,
    rst_ni,
    cancel_i,
    bc_valid_i,
    bc_fp_i,
    bc_preg_i,
    bc_inv_i,
    bc_dcur_i,
    bc_dnext_i,
    ds_rob_row_i,
    ds_valid_i,
    ds_uop_i,
    ds_mask_i,
    ds_br_tag_i,
    ds_pdst_we_i,
    ds_pdst_i,
    ds_psrc_i,
    ds_src_ready_i,
    ds_src_inv_i,
    ds_iqa_i,
    ds_iqb_i,
    ds_iqm_i,
    ds_iqf_i,
    ds_lq_idx_i,
    ds_sq_idx_i,
    ln_rob_id_o,
    ln_rd_fp_o,
    src_fp_o,
    src_ready_o,
    src_inv_o,
    src_spec_o,
    a_valid_o,
    a_kind_o,
    a_pay_o,
    b_valid_o,
    b_kind_o,
    b_pay_o,
    f_valid_o,
    f_kind_o,
    f_pay_o,
    m_valid_o,
    m_kind_o,
    m_pay_o,
    m_rob_id_o,
    m_mask_o,
    m_pdst_o,
    m_rd_we_o,
    m_rd_fp_o,
    m_tag_o,
    m_sfp_o,
    m_ready_o,
    m_inv_o,
    m_spec_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_iq_defs.vh"

  localparam L = IQ_LANES;
  localparam O = IQ_OPNDS;
  localparam KW = IQ_KIND_W;
  localparam DW = IQ_DEP_W;
  localparam NB = IQ_BC_N;
  localparam NE = IQ_BC_EARLY;
  localparam NBL = NB + NE;
  localparam MW = IQ_MEM_WR;

  input wire clk_i;
  input wire rst_ni;
  input wire [DW-1:0] cancel_i;

  // Broadcast bus of this cycle
  input wire [NB-1:0] bc_valid_i;
  input wire [NB-1:0] bc_fp_i;
  input wire [NB*PREG_W-1:0] bc_preg_i;
  input wire [NB-1:0] bc_inv_i;
  input wire [NB*DW-1:0] bc_dcur_i;
  input wire [NB*DW-1:0] bc_dnext_i;

  // Dispatch from rename
  input wire [ROB_ROW_W-1:0] ds_rob_row_i;
  input wire [L-1:0] ds_valid_i;
  input wire [L*DU_W-1:0] ds_uop_i;
  input wire [L*BR_MASK_W-1:0] ds_mask_i;
  input wire [L*BR_TAG_W-1:0] ds_br_tag_i;
  input wire [L-1:0] ds_pdst_we_i;
  input wire [L*PREG_W-1:0] ds_pdst_i;
  input wire [L*O*PREG_W-1:0] ds_psrc_i;
  input wire [L*O-1:0] ds_src_ready_i;
  input wire [L*O-1:0] ds_src_inv_i;
  input wire [L-1:0] ds_iqa_i;
  input wire [L-1:0] ds_iqb_i;
  input wire [L-1:0] ds_iqm_i;
  input wire [L-1:0] ds_iqf_i;
  input wire [L*LQ_IDX_W-1:0] ds_lq_idx_i;
  input wire [L*SQ_IDX_W-1:0] ds_sq_idx_i;

  // Lane fields and source states for the queues
  output wire [L*ROB_ID_W-1:0] ln_rob_id_o;
  output wire [L-1:0] ln_rd_fp_o;
  output wire [L*O-1:0] src_fp_o;
  output wire [L*O-1:0] src_ready_o;
  output wire [L*O-1:0] src_inv_o;
  output wire [L*O*DW-1:0] src_spec_o;

  // Integer queues A and B, FP queue
  output wire [L-1:0] a_valid_o;
  output wire [L*KW-1:0] a_kind_o;
  output wire [L*PA_W-1:0] a_pay_o;
  output wire [L-1:0] b_valid_o;
  output wire [L*KW-1:0] b_kind_o;
  output wire [L*PB_W-1:0] b_pay_o;
  output wire [L-1:0] f_valid_o;
  output wire [L*KW-1:0] f_kind_o;
  output wire [L*PF_W-1:0] f_pay_o;

  // Memory queue: write 2k is lane k's load or address part, write 2k+1 its data part
  output wire [MW-1:0] m_valid_o;
  output wire [MW*KW-1:0] m_kind_o;
  output wire [MW*PM_W-1:0] m_pay_o;
  output wire [MW*ROB_ID_W-1:0] m_rob_id_o;
  output wire [MW*BR_MASK_W-1:0] m_mask_o;
  output wire [MW*PREG_W-1:0] m_pdst_o;
  output wire [MW-1:0] m_rd_we_o;
  output wire [MW-1:0] m_rd_fp_o;
  output wire [MW*PREG_W-1:0] m_tag_o;
  output wire [MW-1:0] m_sfp_o;
  output wire [MW-1:0] m_ready_o;
  output wire [MW-1:0] m_inv_o;
  output wire [MW*DW-1:0] m_spec_o;

  // Early broadcasts of the previous cycle; their write-back still lies ahead
  reg [NE-1:0] iq_pv_valid_q;
  reg [NE-1:0] iq_pv_fp_q;
  reg [NE*PREG_W-1:0] iq_pv_preg_q;
  reg [NE-1:0] iq_pv_inv_q;
  reg [NE*DW-1:0] iq_pv_dcur_q;
  reg [NE-1:0] iq_pv_next;
  integer b;

  always @* begin
    for (b = 0; b < NE; b = b + 1) begin
      iq_pv_next[b] = bc_valid_i[b] && ((bc_dcur_i[b*DW+:DW] & cancel_i) == {DW{1'b0}});
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_pv_valid_q <= {NE{1'b0}};
    end else begin
      iq_pv_valid_q <= iq_pv_next;
    end
  end

  always @(posedge clk_i) begin
    iq_pv_fp_q <= bc_fp_i[NE-1:0];
    iq_pv_preg_q <= bc_preg_i[NE*PREG_W-1:0];
    iq_pv_inv_q <= bc_inv_i[NE-1:0];
    iq_pv_dcur_q <= bc_dnext_i[NE*DW-1:0];
  end

  wire [NBL-1:0] iq_lb_valid = {iq_pv_valid_q, bc_valid_i};
  wire [NBL-1:0] iq_lb_fp = {iq_pv_fp_q, bc_fp_i};
  wire [NBL*PREG_W-1:0] iq_lb_preg = {iq_pv_preg_q, bc_preg_i};
  wire [NBL-1:0] iq_lb_inv = {iq_pv_inv_q, bc_inv_i};
  wire [NBL*DW-1:0] iq_lb_dcur = {iq_pv_dcur_q, bc_dcur_i};
  wire [NBL*DW-1:0] iq_lb_dnext = {{NE * DW{1'b0}}, bc_dnext_i};

  wire bc_unused = ^bc_dnext_i[NB*DW-1:NE*DW];

  genvar k;
  genvar s;

  generate
    for (k = 0; k < L; k = k + 1) begin : g_lane
      wire [DU_W-1:0] uop = ds_uop_i[k*DU_W+:DU_W];
      wire [FU_W-1:0] fu = uop[DU_FU_LSB+:FU_W];
      wire [OP_W-1:0] op = uop[DU_OP_LSB+:OP_W];
      wire [O-1:0] sfp = {1'b1, uop[DU_RS2_FP_BIT], uop[DU_RS1_FP_BIT]};
      wire [ROB_ID_W-1:0] rob_id = {ds_rob_row_i, k[ROB_SLOT_W-1:0]};

      assign ln_rob_id_o[k*ROB_ID_W+:ROB_ID_W] = rob_id;
      assign ln_rd_fp_o[k] = uop[DU_RD_FP_BIT];
      assign src_fp_o[k*O+:O] = sfp;

      // Sources catch broadcasts of this and the previous cycle
      for (s = 0; s < O; s = s + 1) begin : g_src
        localparam IS = k * O + s;
        wire now_ready_unused;
        wire now_inv_unused;
        wire [DW-1:0] now_dcur_unused;
        wire [DW-1:0] now_dnext_unused;

        jc_iq_src #(
            .NB(NBL)
        ) u_src (
            .tag_i     (ds_psrc_i[IS*PREG_W+:PREG_W]),
            .fp_i      (sfp[s]),
            .ready_i   (ds_src_ready_i[IS]),
            .inv_i     (ds_src_inv_i[IS]),
            .spec_i    ({DW{1'b0}}),
            .cancel_i  (cancel_i),
            .bc_valid_i(iq_lb_valid),
            .bc_fp_i   (iq_lb_fp),
            .bc_preg_i (iq_lb_preg),
            .bc_inv_i  (iq_lb_inv),
            .bc_dcur_i (iq_lb_dcur),
            .bc_dnext_i(iq_lb_dnext),
            .ready_o   (now_ready_unused),
            .inv_o     (now_inv_unused),
            .dcur_o    (now_dcur_unused),
            .dnext_o   (now_dnext_unused),
            .ready_nx_o(src_ready_o[IS]),
            .inv_nx_o  (src_inv_o[IS]),
            .spec_nx_o (src_spec_o[IS*DW+:DW])
        );
      end

      // Queue A
      assign a_valid_o[k] = ds_valid_i[k] && ds_iqa_i[k];
      assign a_kind_o[k*KW+:KW] = (fu == FU_MUL) ? KA_MUL : (fu == FU_BRU) ? KA_BRU : KA_ALU;
      assign a_pay_o[k*PA_W+:PA_W] = {
        ds_br_tag_i[k*BR_TAG_W+:BR_TAG_W],
        uop[DU_RET_BIT],
        uop[DU_CALL_BIT],
        uop[DU_BPQ_LSB+:BPQ_IDX_W],
        uop[DU_PRED_TARGET_LSB+:PC_W],
        uop[DU_PRED_TAKEN_BIT],
        uop[DU_RVC_BIT],
        uop[DU_PC_LSB+:PC_W],
        uop[DU_IMM_LSB+:DU_IMM_W],
        uop[DU_USE_IMM_BIT],
        uop[DU_WORD_BIT],
        op
      };

      // Queue B
      assign b_valid_o[k] = ds_valid_i[k] && ds_iqb_i[k];
      assign b_kind_o[k*KW+:KW] = (fu == FU_DIV) ? KB_DIV :
          ((fu == FU_CSR) || (fu == FU_SYS)) ? KB_HEAD : KB_ALU;
      assign b_pay_o[k*PB_W+:PB_W] = {
        uop[DU_PC_LSB+:PC_W], uop[DU_IMM_LSB+:DU_IMM_W], uop[DU_USE_IMM_BIT], uop[DU_WORD_BIT], op
      };

      // FP queue
      assign f_valid_o[k] = ds_valid_i[k] && ds_iqf_i[k];
      assign f_kind_o[k*KW+:KW] = (fu == FU_FDIV) ? KF_FDIV : KF_FPU;
      assign f_pay_o[k*PF_W+:PF_W] = {
        uop[DU_CVT_LSB+:DU_CVT_W], uop[DU_RM_LSB+:DU_RM_W], uop[DU_FMT_BIT], op
      };

      // Memory queue: a store or an AMO takes a second entry for its data
      wire mem = ds_valid_i[k] && ds_iqm_i[k];
      wire two = (fu == FU_STORE) || (fu == FU_AMO);
      wire [PM_W-1:0] mpay = {
        ds_sq_idx_i[k*SQ_IDX_W+:SQ_IDX_W],
        ds_lq_idx_i[k*LQ_IDX_W+:LQ_IDX_W],
        uop[DU_IMM_LSB+:DU_IMM_W],
        (fu == FU_AMO),
        uop[DU_WORD_BIT],
        op
      };

      assign m_valid_o[2*k] = mem;
      assign m_valid_o[2*k+1] = mem && two;
      assign m_kind_o[2*k*KW+:KW] = (fu == FU_LOAD) ? KM_LOAD : KM_ADDR;
      assign m_kind_o[(2*k+1)*KW+:KW] = KM_DATA;
      assign m_pay_o[2*k*PM_W+:PM_W] = mpay;
      assign m_pay_o[(2*k+1)*PM_W+:PM_W] = mpay;
      assign m_rob_id_o[2*k*ROB_ID_W+:ROB_ID_W] = rob_id;
      assign m_rob_id_o[(2*k+1)*ROB_ID_W+:ROB_ID_W] = rob_id;
      assign m_mask_o[2*k*BR_MASK_W+:BR_MASK_W] = ds_mask_i[k*BR_MASK_W+:BR_MASK_W];
      assign m_mask_o[(2*k+1)*BR_MASK_W+:BR_MASK_W] = ds_mask_i[k*BR_MASK_W+:BR_MASK_W];
      assign m_pdst_o[2*k*PREG_W+:PREG_W] = ds_pdst_i[k*PREG_W+:PREG_W];
      assign m_pdst_o[(2*k+1)*PREG_W+:PREG_W] = ds_pdst_i[k*PREG_W+:PREG_W];
      assign m_rd_we_o[2*k] = ds_pdst_we_i[k];
      assign m_rd_we_o[2*k+1] = 1'b0;
      assign m_rd_fp_o[2*k] = uop[DU_RD_FP_BIT];
      assign m_rd_fp_o[2*k+1] = 1'b0;
      assign m_tag_o[2*k*PREG_W+:PREG_W] = ds_psrc_i[k*O*PREG_W+:PREG_W];
      assign m_tag_o[(2*k+1)*PREG_W+:PREG_W] = ds_psrc_i[(k*O+1)*PREG_W+:PREG_W];
      assign m_sfp_o[2*k] = 1'b0;
      assign m_sfp_o[2*k+1] = sfp[1];
      assign m_ready_o[2*k] = src_ready_o[k*O];
      assign m_ready_o[2*k+1] = src_ready_o[k*O+1];
      assign m_inv_o[2*k] = src_inv_o[k*O];
      assign m_inv_o[2*k+1] = src_inv_o[k*O+1];
      assign m_spec_o[2*k*DW+:DW] = src_spec_o[k*O*DW+:DW];
      assign m_spec_o[(2*k+1)*DW+:DW] = src_spec_o[(k*O+1)*DW+:DW];

      // Decoded fields that no queue keeps
      wire uop_unused = ^{
        uop[DU_INSN_LSB+:INSN_W],
        uop[DU_EXC_BIT],
        uop[DU_CAUSE_LSB+:CAUSE_W],
        uop[DU_RD_LSB+:AREG_W],
        uop[DU_RD_WE_BIT],
        uop[DU_RS1_LSB+:AREG_W],
        uop[DU_RS1_EN_BIT],
        uop[DU_RS2_LSB+:AREG_W],
        uop[DU_RS2_EN_BIT],
        uop[DU_RS3_LSB+:AREG_W],
        uop[DU_RS3_EN_BIT]
      };
    end
  endgenerate

endmodule
