// Integer execute unit

module jc_ex (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    p0_valid_i,
    p0_fu_i,
    p0_op_i,
    p0_word_i,
    p0_rs1_i,
    p0_rs2_i,
    p0_imm_i,
    p0_use_imm_i,
    p0_pc_i,
    p0_prd_i,
    p0_rd_we_i,
    p0_rob_id_i,
    p0_hart_i,
    p0_br_mask_i,
    p1_valid_i,
    p1_op_i,
    p1_rs1_i,
    p1_rs2_i,
    p1_imm_i,
    p1_pc_i,
    p1_rvc_i,
    p1_pred_taken_i,
    p1_pred_target_i,
    p1_bpq_i,
    p1_call_i,
    p1_ret_i,
    p1_prd_i,
    p1_rd_we_i,
    p1_rob_id_i,
    p1_hart_i,
    p1_br_mask_i,
    p1_br_tag_i,
    p2_valid_i,
    p2_fu_i,
    p2_op_i,
    p2_word_i,
    p2_rs1_i,
    p2_rs2_i,
    p2_imm_i,
    p2_use_imm_i,
    p2_pc_i,
    p2_prd_i,
    p2_rd_we_i,
    p2_rob_id_i,
    p2_hart_i,
    p2_br_mask_i,
    p3_valid_i,
    p3_op_i,
    p3_word_i,
    p3_rs1_i,
    p3_rs2_i,
    p3_imm_i,
    p3_use_imm_i,
    p3_pc_i,
    p3_prd_i,
    p3_rd_we_i,
    p3_rob_id_i,
    p3_hart_i,
    p3_br_mask_i,
    p0_wb_valid_o,
    p0_wb_prd_o,
    p0_wb_data_o,
    p0_cmp_valid_o,
    p0_rob_id_o,
    p0_hart_o,
    p1_wb_valid_o,
    p1_wb_prd_o,
    p1_wb_data_o,
    p1_cmp_valid_o,
    p1_rob_id_o,
    p1_hart_o,
    p2_wb_valid_o,
    p2_wb_prd_o,
    p2_wb_data_o,
    p2_cmp_valid_o,
    p2_rob_id_o,
    p2_hart_o,
    p3_wb_valid_o,
    p3_wb_prd_o,
    p3_wb_data_o,
    p3_cmp_valid_o,
    p3_rob_id_o,
    p3_hart_o,
    res_valid_o,
    res_mispredict_o,
    res_tag_o,
    res_hart_o,
    res_rob_id_o,
    res_redirect_pc_o,
    res_taken_o,
    res_target_o,
    res_address_o,
    res_bpq_o,
    res_call_o,
    res_ret_o,
    res_kind_o,
    mul_wkup_valid_o,
    mul_wkup_prd_o,
    div_busy_o,
    div_wb_req_o,
    div_wkup_valid_o,
    div_wkup_prd_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  input wire clk_i;
  input wire rst_ni;

  // Kills
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // P0 issue (ALU and multiplier)
  input wire p0_valid_i;
  input wire [FU_W-1:0] p0_fu_i;
  input wire [OP_W-1:0] p0_op_i;
  input wire p0_word_i;
  input wire [XLEN-1:0] p0_rs1_i;
  input wire [XLEN-1:0] p0_rs2_i;
  input wire [DU_IMM_W-1:0] p0_imm_i;
  input wire p0_use_imm_i;
  input wire [PC_W-1:0] p0_pc_i;
  input wire [PREG_W-1:0] p0_prd_i;
  input wire p0_rd_we_i;
  input wire [ROB_ID_W-1:0] p0_rob_id_i;
  input wire [HART_W-1:0] p0_hart_i;
  input wire [BR_MASK_W-1:0] p0_br_mask_i;

  // P1 issue (branch unit)
  input wire p1_valid_i;
  input wire [OP_W-1:0] p1_op_i;
  input wire [XLEN-1:0] p1_rs1_i;
  input wire [XLEN-1:0] p1_rs2_i;
  input wire [DU_IMM_W-1:0] p1_imm_i;
  input wire [PC_W-1:0] p1_pc_i;
  input wire p1_rvc_i;
  input wire p1_pred_taken_i;
  input wire [PC_W-1:0] p1_pred_target_i;
  input wire [BPQ_IDX_W-1:0] p1_bpq_i;
  input wire p1_call_i;
  input wire p1_ret_i;
  input wire [PREG_W-1:0] p1_prd_i;
  input wire p1_rd_we_i;
  input wire [ROB_ID_W-1:0] p1_rob_id_i;
  input wire [HART_W-1:0] p1_hart_i;
  input wire [BR_MASK_W-1:0] p1_br_mask_i;
  input wire [BR_TAG_W-1:0] p1_br_tag_i;

  // P2 issue (ALU and divider)
  input wire p2_valid_i;
  input wire [FU_W-1:0] p2_fu_i;
  input wire [OP_W-1:0] p2_op_i;
  input wire p2_word_i;
  input wire [XLEN-1:0] p2_rs1_i;
  input wire [XLEN-1:0] p2_rs2_i;
  input wire [DU_IMM_W-1:0] p2_imm_i;
  input wire p2_use_imm_i;
  input wire [PC_W-1:0] p2_pc_i;
  input wire [PREG_W-1:0] p2_prd_i;
  input wire p2_rd_we_i;
  input wire [ROB_ID_W-1:0] p2_rob_id_i;
  input wire [HART_W-1:0] p2_hart_i;
  input wire [BR_MASK_W-1:0] p2_br_mask_i;

  // P3 issue (ALU)
  input wire p3_valid_i;
  input wire [OP_W-1:0] p3_op_i;
  input wire p3_word_i;
  input wire [XLEN-1:0] p3_rs1_i;
  input wire [XLEN-1:0] p3_rs2_i;
  input wire [DU_IMM_W-1:0] p3_imm_i;
  input wire p3_use_imm_i;
  input wire [PC_W-1:0] p3_pc_i;
  input wire [PREG_W-1:0] p3_prd_i;
  input wire p3_rd_we_i;
  input wire [ROB_ID_W-1:0] p3_rob_id_i;
  input wire [HART_W-1:0] p3_hart_i;
  input wire [BR_MASK_W-1:0] p3_br_mask_i;

  // P0 write-back and completion
  output wire p0_wb_valid_o;
  output wire [PREG_W-1:0] p0_wb_prd_o;
  output wire [XLEN-1:0] p0_wb_data_o;
  output wire p0_cmp_valid_o;
  output wire [ROB_ID_W-1:0] p0_rob_id_o;
  output wire [HART_W-1:0] p0_hart_o;

  // P1 write-back and completion
  output wire p1_wb_valid_o;
  output wire [PREG_W-1:0] p1_wb_prd_o;
  output wire [XLEN-1:0] p1_wb_data_o;
  output wire p1_cmp_valid_o;
  output wire [ROB_ID_W-1:0] p1_rob_id_o;
  output wire [HART_W-1:0] p1_hart_o;

  // P2 write-back and completion
  output wire p2_wb_valid_o;
  output wire [PREG_W-1:0] p2_wb_prd_o;
  output wire [XLEN-1:0] p2_wb_data_o;
  output wire p2_cmp_valid_o;
  output wire [ROB_ID_W-1:0] p2_rob_id_o;
  output wire [HART_W-1:0] p2_hart_o;

  // P3 write-back and completion
  output wire p3_wb_valid_o;
  output wire [PREG_W-1:0] p3_wb_prd_o;
  output wire [XLEN-1:0] p3_wb_data_o;
  output wire p3_cmp_valid_o;
  output wire [ROB_ID_W-1:0] p3_rob_id_o;
  output wire [HART_W-1:0] p3_hart_o;

  // Branch resolution
  output wire res_valid_o;
  output wire res_mispredict_o;
  output wire [BR_TAG_W-1:0] res_tag_o;
  output wire [HART_W-1:0] res_hart_o;
  output wire [ROB_ID_W-1:0] res_rob_id_o;
  output wire [PC_W-1:0] res_redirect_pc_o;
  output wire res_taken_o;
  output wire [PC_W-1:0] res_target_o;
  output wire [XLEN-1:0] res_address_o;
  output wire [BPQ_IDX_W-1:0] res_bpq_o;
  output wire res_call_o;
  output wire res_ret_o;
  output wire [BR_KIND_W-1:0] res_kind_o;

  // Multiplier slot and wakeup
  output wire mul_wkup_valid_o;
  output wire [PREG_W-1:0] mul_wkup_prd_o;

  // Divider handshake, slot and wakeup
  output wire div_busy_o;
  output wire div_wb_req_o;
  output wire div_wkup_valid_o;
  output wire [PREG_W-1:0] div_wkup_prd_o;

  // Bit of the resolved branch, cleared from masks
  wire [BR_MASK_W-1:0] ex_brk_clear = brk_valid_i ?
      ({{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i) : {BR_MASK_W{1'b0}};

  // Kill checks in EX
  wire ex_p0_alive_ex;
  wire [BR_MASK_W-1:0] ex_p0_mask_ex = p0_br_mask_i & ~ex_brk_clear;
  wire ex_p1_alive_ex;
  wire [BR_MASK_W-1:0] ex_p1_mask_ex = p1_br_mask_i & ~ex_brk_clear;
  wire ex_p2_alive_ex;
  wire [BR_MASK_W-1:0] ex_p2_mask_ex = p2_br_mask_i & ~ex_brk_clear;
  wire ex_p3_alive_ex;
  wire [BR_MASK_W-1:0] ex_p3_mask_ex = p3_br_mask_i & ~ex_brk_clear;

  jc_ex_kill u_kill_p0 (
      .valid_i         (p0_valid_i),
      .mask_i          (p0_br_mask_i),
      .hart_i          (p0_hart_i),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (ex_p0_alive_ex)
  );

  jc_ex_kill u_kill_p1 (
      .valid_i         (p1_valid_i),
      .mask_i          (p1_br_mask_i),
      .hart_i          (p1_hart_i),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (ex_p1_alive_ex)
  );

  jc_ex_kill u_kill_p2 (
      .valid_i         (p2_valid_i),
      .mask_i          (p2_br_mask_i),
      .hart_i          (p2_hart_i),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (ex_p2_alive_ex)
  );

  jc_ex_kill u_kill_p3 (
      .valid_i         (p3_valid_i),
      .mask_i          (p3_br_mask_i),
      .hart_i          (p3_hart_i),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .alive_o         (ex_p3_alive_ex)
  );
  // P0: ALU and multiplier
  wire ex_p0_mul_ex = (p0_fu_i == FU_MUL);
  wire [XLEN-1:0] ex_p0_result_ex;
  wire ex_mul_done_m3;
  wire [XLEN-1:0] ex_mul_result_m3;
  wire [PREG_W-1:0] ex_mul_prd_m3;
  wire ex_mul_rd_we_m3;
  wire [ROB_ID_W-1:0] ex_mul_rob_id_m3;
  wire [HART_W-1:0] ex_mul_hart_m3;
  wire [BR_MASK_W-1:0] ex_mul_mask_m3;

  jc_ex_alu u_alu0 (
      .op_i     (p0_op_i),
      .word_i   (p0_word_i),
      .rs1_i    (p0_rs1_i),
      .rs2_i    (p0_rs2_i),
      .imm_i    (p0_imm_i),
      .use_imm_i(p0_use_imm_i),
      .pc_i     (p0_pc_i),
      .result_o (ex_p0_result_ex)
  );

  jc_ex_mul u_mul (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (ex_p0_alive_ex && ex_p0_mul_ex),
      .op_i            (p0_op_i),
      .word_i          (p0_word_i),
      .rs1_i           (p0_rs1_i),
      .rs2_i           (p0_rs2_i),
      .prd_i           (p0_prd_i),
      .rd_we_i         (p0_rd_we_i),
      .rob_id_i        (p0_rob_id_i),
      .hart_i          (p0_hart_i),
      .mask_i          (ex_p0_mask_ex),
      .wkup_valid_o    (mul_wkup_valid_o),
      .wkup_prd_o      (mul_wkup_prd_o),
      .done_o          (ex_mul_done_m3),
      .result_o        (ex_mul_result_m3),
      .prd_o           (ex_mul_prd_m3),
      .rd_we_o         (ex_mul_rd_we_m3),
      .rob_id_o        (ex_mul_rob_id_m3),
      .hart_o          (ex_mul_hart_m3),
      .mask_o          (ex_mul_mask_m3)
  );

  // The select keeps this slot free, so a multiply in M3 always owns it
  jc_ex_wb u_wb0 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (ex_mul_done_m3 || (ex_p0_alive_ex && !ex_p0_mul_ex)),
      .rd_we_i         (ex_mul_done_m3 ? ex_mul_rd_we_m3 : p0_rd_we_i),
      .prd_i           (ex_mul_done_m3 ? ex_mul_prd_m3 : p0_prd_i),
      .data_i          (ex_mul_done_m3 ? ex_mul_result_m3 : ex_p0_result_ex),
      .rob_id_i        (ex_mul_done_m3 ? ex_mul_rob_id_m3 : p0_rob_id_i),
      .hart_i          (ex_mul_done_m3 ? ex_mul_hart_m3 : p0_hart_i),
      .mask_i          (ex_mul_done_m3 ? ex_mul_mask_m3 : ex_p0_mask_ex),
      .cmp_valid_o     (p0_cmp_valid_o),
      .wb_valid_o      (p0_wb_valid_o),
      .wb_prd_o        (p0_wb_prd_o),
      .wb_data_o       (p0_wb_data_o),
      .rob_id_o        (p0_rob_id_o),
      .hart_o          (p0_hart_o)
  );

  // P1: branch unit
  wire ex_taken_ex;
  wire [PC_W-1:0] ex_target_ex;
  wire [XLEN-1:0] ex_address_ex;
  wire [XLEN-1:0] ex_link_ex;
  wire [PC_W-1:0] ex_redirect_pc_ex;
  wire ex_mispredict_ex;

  jc_ex_bru u_bru (
      .op_i         (p1_op_i),
      .rs1_i        (p1_rs1_i),
      .rs2_i        (p1_rs2_i),
      .imm_i        (p1_imm_i),
      .pc_i         (p1_pc_i),
      .rvc_i        (p1_rvc_i),
      .pred_taken_i (p1_pred_taken_i),
      .pred_target_i(p1_pred_target_i),
      .taken_o      (ex_taken_ex),
      .target_o     (ex_target_ex),
      .address_o    (ex_address_ex),
      .link_o       (ex_link_ex),
      .redirect_pc_o(ex_redirect_pc_ex),
      .mispredict_o (ex_mispredict_ex)
  );

  jc_ex_wb u_wb1 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (ex_p1_alive_ex),
      .rd_we_i         (p1_rd_we_i),
      .prd_i           (p1_prd_i),
      .data_i          (ex_link_ex),
      .rob_id_i        (p1_rob_id_i),
      .hart_i          (p1_hart_i),
      .mask_i          (ex_p1_mask_ex),
      .cmp_valid_o     (p1_cmp_valid_o),
      .wb_valid_o      (p1_wb_valid_o),
      .wb_prd_o        (p1_wb_prd_o),
      .wb_data_o       (p1_wb_data_o),
      .rob_id_o        (p1_rob_id_o),
      .hart_o          (p1_hart_o)
  );

  // Resolution register
  reg ex_res_valid_wb;
  reg ex_res_mispredict_wb;
  reg [BR_TAG_W-1:0] ex_res_tag_wb;
  reg [HART_W-1:0] ex_res_hart_wb;
  reg [ROB_ID_W-1:0] ex_res_rob_id_wb;
  reg [PC_W-1:0] ex_res_redirect_pc_wb;
  reg ex_res_taken_wb;
  reg [PC_W-1:0] ex_res_target_wb;
  reg [XLEN-1:0] ex_res_address_wb;
  reg [BPQ_IDX_W-1:0] ex_res_bpq_wb;
  reg ex_res_call_wb;
  reg ex_res_ret_wb;
  reg [BR_KIND_W-1:0] ex_res_kind_wb;

  // Classify for the predictor; a jump that is both a call and a return counts as a call
  wire ex_jump_ex = (p1_op_i == OP_BR_JAL) || (p1_op_i == OP_BR_JALR);
  wire [BR_KIND_W-1:0] ex_kind_ex = !ex_jump_ex ? BR_KIND_COND : p1_call_i ? BR_KIND_CALL :
      p1_ret_i ? BR_KIND_RET : BR_KIND_JUMP;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_res_valid_wb <= 1'b0;
    end else begin
      ex_res_valid_wb <= ex_p1_alive_ex;
    end
  end

  always @(posedge clk_i) begin
    if (ex_p1_alive_ex) begin
      ex_res_mispredict_wb <= ex_mispredict_ex;
      ex_res_tag_wb <= p1_br_tag_i;
      ex_res_hart_wb <= p1_hart_i;
      ex_res_rob_id_wb <= p1_rob_id_i;
      ex_res_redirect_pc_wb <= ex_redirect_pc_ex;
      ex_res_taken_wb <= ex_taken_ex;
      ex_res_target_wb <= ex_target_ex;
      ex_res_address_wb <= ex_address_ex;
      ex_res_bpq_wb <= p1_bpq_i;
      ex_res_call_wb <= p1_call_i;
      ex_res_ret_wb <= p1_ret_i;
      ex_res_kind_wb <= ex_kind_ex;
    end
  end

  // Drop a resolution whose hart is flushed in the same cycle, so that the flush alone recovers it
  assign res_valid_o = ex_res_valid_wb && !(flush_valid_i && (flush_hart_i == ex_res_hart_wb));
  assign res_mispredict_o = ex_res_mispredict_wb;
  assign res_tag_o = ex_res_tag_wb;
  assign res_hart_o = ex_res_hart_wb;
  assign res_rob_id_o = ex_res_rob_id_wb;
  assign res_redirect_pc_o = ex_res_redirect_pc_wb;
  assign res_taken_o = ex_res_taken_wb;
  assign res_target_o = ex_res_target_wb;
  assign res_address_o = ex_res_address_wb;
  assign res_bpq_o = ex_res_bpq_wb;
  assign res_call_o = ex_res_call_wb;
  assign res_ret_o = ex_res_ret_wb;
  assign res_kind_o = ex_res_kind_wb;

  // P2: ALU and divider
  wire ex_p2_div_ex = (p2_fu_i == FU_DIV);
  wire [XLEN-1:0] ex_p2_result_ex;
  wire ex_div_done_dv;
  wire [XLEN-1:0] ex_div_result_dv;
  wire [PREG_W-1:0] ex_div_prd_dv;
  wire ex_div_rd_we_dv;
  wire [ROB_ID_W-1:0] ex_div_rob_id_dv;
  wire [HART_W-1:0] ex_div_hart_dv;
  wire [BR_MASK_W-1:0] ex_div_mask_dv;

  jc_ex_alu u_alu2 (
      .op_i     (p2_op_i),
      .word_i   (p2_word_i),
      .rs1_i    (p2_rs1_i),
      .rs2_i    (p2_rs2_i),
      .imm_i    (p2_imm_i),
      .use_imm_i(p2_use_imm_i),
      .pc_i     (p2_pc_i),
      .result_o (ex_p2_result_ex)
  );

  jc_ex_div u_div (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (ex_p2_alive_ex && ex_p2_div_ex),
      .op_i            (p2_op_i),
      .word_i          (p2_word_i),
      .rs1_i           (p2_rs1_i),
      .rs2_i           (p2_rs2_i),
      .prd_i           (p2_prd_i),
      .rd_we_i         (p2_rd_we_i),
      .rob_id_i        (p2_rob_id_i),
      .hart_i          (p2_hart_i),
      .mask_i          (ex_p2_mask_ex),
      .busy_o          (div_busy_o),
      .wb_req_o        (div_wb_req_o),
      .wkup_valid_o    (div_wkup_valid_o),
      .wkup_prd_o      (div_wkup_prd_o),
      .done_o          (ex_div_done_dv),
      .result_o        (ex_div_result_dv),
      .prd_o           (ex_div_prd_dv),
      .rd_we_o         (ex_div_rd_we_dv),
      .rob_id_o        (ex_div_rob_id_dv),
      .hart_o          (ex_div_hart_dv),
      .mask_o          (ex_div_mask_dv)
  );

  jc_ex_wb u_wb2 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (ex_div_done_dv || (ex_p2_alive_ex && !ex_p2_div_ex)),
      .rd_we_i         (ex_div_done_dv ? ex_div_rd_we_dv : p2_rd_we_i),
      .prd_i           (ex_div_done_dv ? ex_div_prd_dv : p2_prd_i),
      .data_i          (ex_div_done_dv ? ex_div_result_dv : ex_p2_result_ex),
      .rob_id_i        (ex_div_done_dv ? ex_div_rob_id_dv : p2_rob_id_i),
      .hart_i          (ex_div_done_dv ? ex_div_hart_dv : p2_hart_i),
      .mask_i          (ex_div_done_dv ? ex_div_mask_dv : ex_p2_mask_ex),
      .cmp_valid_o     (p2_cmp_valid_o),
      .wb_valid_o      (p2_wb_valid_o),
      .wb_prd_o        (p2_wb_prd_o),
      .wb_data_o       (p2_wb_data_o),
      .rob_id_o        (p2_rob_id_o),
      .hart_o          (p2_hart_o)
  );

  // P3: ALU
  wire [XLEN-1:0] ex_p3_result_ex;

  jc_ex_alu u_alu3 (
      .op_i     (p3_op_i),
      .word_i   (p3_word_i),
      .rs1_i    (p3_rs1_i),
      .rs2_i    (p3_rs2_i),
      .imm_i    (p3_imm_i),
      .use_imm_i(p3_use_imm_i),
      .pc_i     (p3_pc_i),
      .result_o (ex_p3_result_ex)
  );

  jc_ex_wb u_wb3 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .valid_i         (ex_p3_alive_ex),
      .rd_we_i         (p3_rd_we_i),
      .prd_i           (p3_prd_i),
      .data_i          (ex_p3_result_ex),
      .rob_id_i        (p3_rob_id_i),
      .hart_i          (p3_hart_i),
      .mask_i          (ex_p3_mask_ex),
      .cmp_valid_o     (p3_cmp_valid_o),
      .wb_valid_o      (p3_wb_valid_o),
      .wb_prd_o        (p3_wb_prd_o),
      .wb_data_o       (p3_wb_data_o),
      .rob_id_o        (p3_rob_id_o),
      .hart_o          (p3_hart_o)
  );

endmodule
