// INV micro-op completion

module jc_iq_inv (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    p1_ex_valid_i,
    p1_ex_inv_i,
    p1_ex_hart_i,
    p1_ex_mask_i,
    p1_ex_br_tag_i,
    p1_ex_rob_id_i,
    p1_ex_rd_we_i,
    p1_ex_pdst_i,
    p1_ex_kind_i,
    p3_ex_valid_i,
    p3_ex_inv_i,
    p3_ex_hart_i,
    p3_ex_mask_i,
    p3_ex_rob_id_i,
    p3_ex_rd_we_i,
    p3_ex_pdst_i,
    p3_ex_kind_i,
    p6_ex_valid_i,
    p6_ex_inv_i,
    p6_ex_hart_i,
    p6_ex_mask_i,
    p6_ex_rob_id_i,
    p6_ex_rd_fp_i,
    p6_ex_rd_we_i,
    p6_ex_pdst_i,
    iq_inv_valid_o,
    iq_inv_hart_o,
    iq_inv_rob_id_o,
    fq_inv_valid_o,
    fq_inv_hart_o,
    fq_inv_rob_id_o,
    brc_valid_o,
    brc_tag_o,
    iv1_we_o,
    iv1_pdst_o,
    iv3_we_o,
    iv3_pdst_o,
    fv_int_we_o,
    fv_fp_we_o,
    fv_pdst_o,
    fv_bc_valid_o,
    fv_bc_fp_o,
    fv_bc_preg_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_iq_defs.vh"

  localparam KW = IQ_KIND_W;

  genvar k;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // P1, P3 and P6 in EX
  input wire p1_ex_valid_i;
  input wire p1_ex_inv_i;
  input wire [HART_W-1:0] p1_ex_hart_i;
  input wire [BR_MASK_W-1:0] p1_ex_mask_i;
  input wire [BR_TAG_W-1:0] p1_ex_br_tag_i;
  input wire [ROB_ID_W-1:0] p1_ex_rob_id_i;
  input wire p1_ex_rd_we_i;
  input wire [PREG_W-1:0] p1_ex_pdst_i;
  input wire [KW-1:0] p1_ex_kind_i;
  input wire p3_ex_valid_i;
  input wire p3_ex_inv_i;
  input wire [HART_W-1:0] p3_ex_hart_i;
  input wire [BR_MASK_W-1:0] p3_ex_mask_i;
  input wire [ROB_ID_W-1:0] p3_ex_rob_id_i;
  input wire p3_ex_rd_we_i;
  input wire [PREG_W-1:0] p3_ex_pdst_i;
  input wire [KW-1:0] p3_ex_kind_i;
  input wire p6_ex_valid_i;
  input wire p6_ex_inv_i;
  input wire [HART_W-1:0] p6_ex_hart_i;
  input wire [BR_MASK_W-1:0] p6_ex_mask_i;
  input wire [ROB_ID_W-1:0] p6_ex_rob_id_i;
  input wire p6_ex_rd_fp_i;
  input wire p6_ex_rd_we_i;
  input wire [PREG_W-1:0] p6_ex_pdst_i;

  // Completions and resolutions
  output wire [1:0] iq_inv_valid_o;
  output wire [2*HART_W-1:0] iq_inv_hart_o;
  output wire [2*ROB_ID_W-1:0] iq_inv_rob_id_o;
  output wire fq_inv_valid_o;
  output wire [HART_W-1:0] fq_inv_hart_o;
  output wire [ROB_ID_W-1:0] fq_inv_rob_id_o;
  output wire brc_valid_o;
  output wire [BR_TAG_W-1:0] brc_tag_o;

  // Register writes and the FP wakeup
  output wire iv1_we_o;
  output wire [PREG_W-1:0] iv1_pdst_o;
  output wire iv3_we_o;
  output wire [PREG_W-1:0] iv3_pdst_o;
  output wire fv_int_we_o;
  output wire fv_fp_we_o;
  output wire [PREG_W-1:0] fv_pdst_o;
  output wire fv_bc_valid_o;
  output wire fv_bc_fp_o;
  output wire [PREG_W-1:0] fv_bc_preg_o;

  // INV micro-ops of queues A and B complete in the write-back cycle of their slot
  localparam IV_W = BR_TAG_W + ROB_ID_W + 1 + PREG_W + KW;

  wire iv1_valid;
  wire [HART_W-1:0] iv1_hart;
  wire [BR_MASK_W-1:0] iv1_mask;
  wire [IV_W-1:0] iv1_pay;
  wire iv3_valid;
  wire [HART_W-1:0] iv3_hart;
  wire [BR_MASK_W-1:0] iv3_mask;
  wire [IV_W-1:0] iv3_pay;

  jc_iq_dly #(
      .PW(IV_W)
  ) u_iv1 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (p1_ex_valid_i && p1_ex_inv_i),
      .hart_i          (p1_ex_hart_i),
      .mask_i          (p1_ex_mask_i),
      .pay_i           ({p1_ex_br_tag_i, p1_ex_rob_id_i, p1_ex_rd_we_i, p1_ex_pdst_i, p1_ex_kind_i}),
      .valid_o         (iv1_valid),
      .hart_o          (iv1_hart),
      .mask_o          (iv1_mask),
      .pay_o           (iv1_pay)
  );

  jc_iq_dly #(
      .PW(IV_W)
  ) u_iv3 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (p3_ex_valid_i && p3_ex_inv_i),
      .hart_i          (p3_ex_hart_i),
      .mask_i          (p3_ex_mask_i),
      .pay_i           ({{BR_TAG_W{1'b0}}, p3_ex_rob_id_i, p3_ex_rd_we_i, p3_ex_pdst_i, p3_ex_kind_i}),
      .valid_o         (iv3_valid),
      .hart_o          (iv3_hart),
      .mask_o          (iv3_mask),
      .pay_o           (iv3_pay)
  );

  // Both kills apply once more in the write-back cycle
  wire iv1_kill;
  wire iv3_kill;
  wire [BR_MASK_W-1:0] iv1_mask_unused;
  wire [BR_MASK_W-1:0] iv3_mask_unused;

  jc_iq_kill u_iv1_kill (
      .mask_i          (iv1_mask),
      .hart_i          (iv1_hart),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .kill_o          (iv1_kill),
      .mask_o          (iv1_mask_unused)
  );

  jc_iq_kill u_iv3_kill (
      .mask_i          (iv3_mask),
      .hart_i          (iv3_hart),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .kill_o          (iv3_kill),
      .mask_o          (iv3_mask_unused)
  );

  wire iv1_done = iv1_valid && !iv1_kill;
  wire iv3_done = iv3_valid && !iv3_kill;
  assign iv1_we_o = iv1_done && iv1_pay[KW+PREG_W];
  assign iv3_we_o = iv3_done && iv3_pay[KW+PREG_W];
  assign iv1_pdst_o = iv1_pay[KW+:PREG_W];
  assign iv3_pdst_o = iv3_pay[KW+:PREG_W];

  assign iq_inv_valid_o = {iv3_done, iv1_done};
  assign iq_inv_hart_o = {iv3_hart, iv1_hart};
  assign iq_inv_rob_id_o = {iv3_pay[KW+PREG_W+1+:ROB_ID_W], iv1_pay[KW+PREG_W+1+:ROB_ID_W]};

  // An INV branch resolves as predicted. Only a flush drops it here, because this
  // resolution is itself part of the kill bus and no other branch resolves in its cycle.
  assign brc_valid_o = iv1_valid && (iv1_pay[KW-1:0] == KA_BRU) &&
      !(flush_valid_i && (flush_hart_i == iv1_hart));
  assign brc_tag_o = iv1_pay[KW+PREG_W+1+ROB_ID_W+:BR_TAG_W];

  wire iv3_tag_unused = ^iv3_pay[KW+PREG_W+1+ROB_ID_W+:BR_TAG_W];

  // INV micro-ops of the FP queue wake their dependents two cycles before the write-back
  // cycle of the P6 slot, five cycles after EX
  localparam FV_W = ROB_ID_W + 2 + PREG_W;
  localparam FV_N = 5;

  wire [FV_N:0] fv_valid;
  wire [(FV_N+1)*HART_W-1:0] fv_hart;
  wire [(FV_N+1)*BR_MASK_W-1:0] fv_mask;
  wire [(FV_N+1)*FV_W-1:0] fv_pay;

  assign fv_valid[0] = p6_ex_valid_i && p6_ex_inv_i;
  assign fv_hart[0+:HART_W] = p6_ex_hart_i;
  assign fv_mask[0+:BR_MASK_W] = p6_ex_mask_i;
  assign fv_pay[0+:FV_W] = {p6_ex_rob_id_i, p6_ex_rd_fp_i, p6_ex_rd_we_i, p6_ex_pdst_i};

  generate
    for (k = 0; k < FV_N; k = k + 1) begin : g_fv
      jc_iq_dly #(
          .PW(FV_W)
      ) u_stage (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .brk_valid_i     (brk_valid_i),
          .brk_mispredict_i(brk_mispredict_i),
          .brk_tag_i       (brk_tag_i),
          .flush_valid_i   (flush_valid_i),
          .flush_hart_i    (flush_hart_i),
          .valid_i         (fv_valid[k]),
          .hart_i          (fv_hart[k*HART_W+:HART_W]),
          .mask_i          (fv_mask[k*BR_MASK_W+:BR_MASK_W]),
          .pay_i           (fv_pay[k*FV_W+:FV_W]),
          .valid_o         (fv_valid[k+1]),
          .hart_o          (fv_hart[(k+1)*HART_W+:HART_W]),
          .mask_o          (fv_mask[(k+1)*BR_MASK_W+:BR_MASK_W]),
          .pay_o           (fv_pay[(k+1)*FV_W+:FV_W])
      );
    end
  endgenerate

  wire [FV_W-1:0] fv_bc = fv_pay[3*FV_W+:FV_W];
  wire [FV_W-1:0] fv_wb = fv_pay[FV_N*FV_W+:FV_W];
  wire [HART_W-1:0] fv_wb_hart = fv_hart[FV_N*HART_W+:HART_W];
  wire fv_kill;
  wire [BR_MASK_W-1:0] fv_mask_unused;

  jc_iq_kill u_fv_kill (
      .mask_i          (fv_mask[FV_N*BR_MASK_W+:BR_MASK_W]),
      .hart_i          (fv_wb_hart),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .kill_o          (fv_kill),
      .mask_o          (fv_mask_unused)
  );

  wire fv_done = fv_valid[FV_N] && !fv_kill;
  assign fv_pdst_o = fv_wb[PREG_W-1:0];
  assign fv_int_we_o = fv_done && fv_wb[PREG_W] && !fv_wb[PREG_W+1];
  assign fv_fp_we_o = fv_done && fv_wb[PREG_W] && fv_wb[PREG_W+1];

  assign fq_inv_valid_o = fv_done;
  assign fq_inv_hart_o = fv_wb_hart;
  assign fq_inv_rob_id_o = fv_wb[PREG_W+2+:ROB_ID_W];

  wire fv_unused = ^{fv_bc[PREG_W+2+:ROB_ID_W]};


  // FP INV wakeup, two cycles before the write-back
  assign fv_bc_valid_o = fv_valid[3] && fv_bc[PREG_W];
  assign fv_bc_fp_o = fv_bc[PREG_W+1];
  assign fv_bc_preg_o = fv_bc[PREG_W-1:0];

  wire inv_unused = ^{fv_mask_unused, iv1_mask_unused, iv3_mask_unused, iv3_tag_unused, fv_unused};

endmodule
