// Branch predictor

module jc_bp (
    clk_i,
    rst_ni,
    f1_valid_i,
    f1_hart_i,
    f1_pc_i,
    f2_taken_o,
    f2_target_o,
    f3_valid_i,
    f3_pd_cond_i,
    f3_pd_jump_i,
    f3_pd_call_i,
    f3_pd_ret_i,
    f3_taken_o,
    f3_pos_o,
    f3_npc_o,
    f3_redirect_o,
    f3_stall_o,
    f3_bpq_o,
    ex_valid_i,
    ex_hart_i,
    ex_bpq_i,
    brk_valid_i,
    brk_mispredict_i,
    flush_valid_i,
    flush_hart_i,
    rs_hart_i,
    rs_bpq_i,
    rs_taken_i,
    rs_kind_i,
    cm_valid_i,
    cm_hart_i,
    cm_bpq_i,
    cm_taken_i,
    cm_target_i,
    cm_kind_i,
    cm_train_i,
    ra_checkpoint_i,
    ra_restore_i
);

  `include "jc_params.vh"
  `include "jc_bp_defs.vh"

  parameter NUM_HARTS = 2;

  localparam QRAM_N = NUM_HARTS * BP_BPQ_N;
  localparam QRAM_AW = $clog2(QRAM_N);
  localparam IDX_ALL_W = BP_TAGE_N * BP_TAGE_IDX_W;
  localparam TAG_ALL_W = BP_TAGE_N * BP_TAGE_TAG_W;
  localparam ROWS_ALL_W = BP_TAGE_N * BP_TROW_W;
  localparam [BP_INIT_W-1:0] INIT_LAST = {BP_INIT_W{1'b1}};
  localparam [PC_W-1:0] HALFWORD = 2;

  input wire clk_i;
  input wire rst_ni;

  // F1 lookup
  input wire f1_valid_i;
  input wire [HART_W-1:0] f1_hart_i;
  input wire [PC_W-1:1] f1_pc_i;

  // F2 prediction
  output wire f2_taken_o;
  output wire [PC_W-1:0] f2_target_o;

  // F3 predecode and prediction
  input wire f3_valid_i;
  input wire [BP_POS_N-1:0] f3_pd_cond_i;
  input wire [BP_POS_N-1:0] f3_pd_jump_i;
  input wire [BP_POS_N-1:0] f3_pd_call_i;
  input wire [BP_POS_N-1:0] f3_pd_ret_i;
  output wire f3_taken_o;
  output wire [BP_POS_W-1:0] f3_pos_o;
  output wire [PC_W-1:0] f3_npc_o;
  output wire f3_redirect_o;
  output wire f3_stall_o;
  output wire [BPQ_IDX_W-1:0] f3_bpq_o;

  // Branch in EX, resolved in the next cycle
  input wire ex_valid_i;
  input wire [HART_W-1:0] ex_hart_i;
  input wire [BPQ_IDX_W-1:0] ex_bpq_i;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Resolved branch, with brk_valid_i
  input wire [HART_W-1:0] rs_hart_i;
  input wire [BPQ_IDX_W-1:0] rs_bpq_i;
  input wire rs_taken_i;
  input wire [BR_KIND_W-1:0] rs_kind_i;

  // Committed branch
  input wire cm_valid_i;
  input wire [HART_W-1:0] cm_hart_i;
  input wire [BPQ_IDX_W-1:0] cm_bpq_i;
  input wire cm_taken_i;
  input wire [PC_W-1:0] cm_target_i;
  input wire [BR_KIND_W-1:0] cm_kind_i;
  input wire cm_train_i;

  // Runahead checkpoint and restore
  input wire [NUM_HARTS-1:0] ra_checkpoint_i;
  input wire [NUM_HARTS-1:0] ra_restore_i;

  integer hart_index;

  // Table initialization sweep after reset
  reg bp_init_q;
  reg [BP_INIT_W-1:0] bp_init_addr_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp_init_q <= 1'b1;
      bp_init_addr_q <= {BP_INIT_W{1'b0}};
    end else if (bp_init_q) begin
      bp_init_addr_q <= bp_init_addr_q + 1'b1;
      if (bp_init_addr_q == INIT_LAST) begin
        bp_init_q <= 1'b0;
      end
    end
  end

  // Per-hart state
  wire [NUM_HARTS*BP_HIST_W-1:0] bp_hist_spec;
  wire [NUM_HARTS*PC_W-1:0] bp_ras_top;
  wire [NUM_HARTS*BP_RAS_PTR_W-1:0] bp_ras_ptr;
  wire [NUM_HARTS*BPQ_IDX_W-1:0] bp_tail;
  wire [NUM_HARTS-1:0] bp_stall;
  wire [NUM_HARTS*BP_POS_W-1:0] bp_ex_rank;
  wire [NUM_HARTS*BP_POS_W-1:0] bp_rs_pos_all;
  wire [NUM_HARTS*BP_POS_W-1:0] bp_rs_ncond_all;
  wire [NUM_HARTS*BP_POS_W-1:0] bp_cm_rank;
  wire [NUM_HARTS*BP_POS_W-1:0] bp_cm_pos;

  // F1 history, without the hart's blocks in F2 and F3
  wire [BP_BLK_W-1:0] bp_blk_f1 = f1_pc_i[PC_W-1:4];
  wire [NUM_HARTS*BP_HIST_W-1:0] bp_hist_lookup;
  reg [BP_HIST_W-1:0] bp_hist_f1;
  reg bp_live_f2;
  reg bp_live_f3;
  reg [HART_W-1:0] bp_hart_f2;
  reg [HART_W-1:0] bp_hart_f3;
  wire [1:0] bp_lag_f1 = {1'b0, bp_live_f2 && (bp_hart_f2 == f1_hart_i)} +
      {1'b0, bp_live_f3 && (bp_hart_f3 == f1_hart_i)};

  always @(*) begin
    bp_hist_f1 = {BP_HIST_W{1'b0}};
    for (hart_index = 0; hart_index < NUM_HARTS; hart_index = hart_index + 1) begin
      if (f1_hart_i == hart_index[HART_W-1:0]) begin
        bp_hist_f1 = bp_hist_lookup[hart_index*BP_HIST_W+:BP_HIST_W];
      end
    end
  end

  // F1 to F2
  reg bp_valid_f2;
  reg [BP_BLK_W-1:0] bp_blk_f2;
  reg [BP_POS_W-1:0] bp_off_f2;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp_valid_f2 <= 1'b0;
    end else begin
      bp_valid_f2 <= f1_valid_i;
    end
  end

  always @(posedge clk_i) begin
    if (f1_valid_i) begin
      bp_hart_f2 <= f1_hart_i;
      bp_blk_f2  <= bp_blk_f1;
      bp_off_f2  <= f1_pc_i[3:1];
    end
  end

  // Tables
  wire [BP_BTB_WAYS-1:0] bp_bvalid_f2;
  wire [BP_BTB_WAYS-1:0] bp_bhit_f2;
  wire [BP_BTB_WAYS*BP_POS_W-1:0] bp_bpos_f2;
  wire [BP_BTB_WAYS*BR_KIND_W-1:0] bp_bkind_f2;
  wire [BP_BTB_WAYS*PC_W-1:0] bp_btarget_f2;
  wire bp_tok_f2;
  wire [IDX_ALL_W-1:0] bp_tidx_f2;
  wire [TAG_ALL_W-1:0] bp_ttag_f2;
  wire [ROWS_ALL_W-1:0] bp_trows_f2;
  wire [BP_BIM_ROW_W-1:0] bp_brow_f2;
  wire [BP_POS_N-1:0] bp_pred_f2;
  wire [BP_POS_N-1:0] bp_bim_taken_f2;

  // Training stage
  reg bp_valid_c1;
  reg [BP_POS_W-1:0] bp_pos_c1;
  reg bp_taken_c1;
  reg [PC_W-1:0] bp_target_c1;
  reg [BR_KIND_W-1:0] bp_kind_c1;
  reg bp_train_c1;
  wire [BP_TR_W-1:0] bp_trec_c1;
  wire bp_tr_ok_c1 = bp_valid_c1 && bp_train_c1 && bp_trec_c1[BP_TR_OK_BIT];
  wire [BP_BLK_W-1:0] bp_tr_blk_c1 = bp_trec_c1[BP_TR_BLK_LSB+:BP_BLK_W];

  jc_bp_btb u_btb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_i     (bp_init_q),
      .init_addr_i(bp_init_addr_q[BP_BTB_SET_W-1:0]),
      .lk_en_i    (f1_valid_i),
      .lk_blk_i   (bp_blk_f1),
      .lk_valid_o (bp_bvalid_f2),
      .lk_hit_o   (bp_bhit_f2),
      .lk_pos_o   (bp_bpos_f2),
      .lk_kind_o  (bp_bkind_f2),
      .lk_target_o(bp_btarget_f2),
      .tr_en_i    (bp_tr_ok_c1 && bp_taken_c1),
      .tr_blk_i   (bp_tr_blk_c1),
      .tr_pos_i   (bp_pos_c1),
      .tr_kind_i  (bp_kind_c1),
      .tr_target_i(bp_target_c1),
      .tr_hit_i   (bp_trec_c1[BP_TR_BHIT_LSB+:BP_BTB_WAYS]),
      .tr_valid_i (bp_trec_c1[BP_TR_BVALID_LSB+:BP_BTB_WAYS]),
      .tr_wpos_i  (bp_trec_c1[BP_TR_BPOS_LSB+:BP_BTB_WAYS*BP_POS_W])
  );

  jc_bp_tage u_tage (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_i        (bp_init_q),
      .init_addr_i   (bp_init_addr_q),
      .lk_en_i       (f1_valid_i),
      .lk_blk_i      (bp_blk_f1[BP_TAGE_BLK_W-1:0]),
      .lk_hist_i     (bp_hist_f1),
      .lk_ok_o       (bp_tok_f2),
      .lk_idx_o      (bp_tidx_f2),
      .lk_tag_o      (bp_ttag_f2),
      .lk_rows_o     (bp_trows_f2),
      .lk_brow_o     (bp_brow_f2),
      .lk_pred_o     (bp_pred_f2),
      .lk_bim_taken_o(bp_bim_taken_f2),
      .tr_en_i       (bp_tr_ok_c1 && (bp_kind_c1 == BR_KIND_COND)),
      .tr_blk_i      (bp_tr_blk_c1[BP_BIM_BLK_W-1:0]),
      .tr_pos_i      (bp_pos_c1),
      .tr_taken_i    (bp_taken_c1),
      .tr_idx_i      (bp_trec_c1[BP_TR_IDX_LSB+:IDX_ALL_W]),
      .tr_tag_i      (bp_trec_c1[BP_TR_TAG_LSB+:TAG_ALL_W]),
      .tr_rows_i     (bp_trec_c1[BP_TR_ROWS_LSB+:ROWS_ALL_W]),
      .tr_brow_i     (bp_trec_c1[BP_TR_BROW_LSB+:BP_BIM_ROW_W])
  );

  // F2: target buffer and bimodal prediction
  reg [PC_W-1:0] bp_ras_top_f2;

  always @(*) begin
    bp_ras_top_f2 = {PC_W{1'b0}};
    for (hart_index = 0; hart_index < NUM_HARTS; hart_index = hart_index + 1) begin
      if (bp_hart_f2 == hart_index[HART_W-1:0]) begin
        bp_ras_top_f2 = bp_ras_top[hart_index*PC_W+:PC_W];
      end
    end
  end

  wire bp_taken_f2;
  wire [PC_W-1:0] bp_target_f2;

  jc_bp_f2 u_f2 (
      .off_i      (bp_off_f2),
      .hit_i      (bp_bhit_f2),
      .pos_i      (bp_bpos_f2),
      .kind_i     (bp_bkind_f2),
      .target_i   (bp_btarget_f2),
      .bim_taken_i(bp_bim_taken_f2),
      .ras_top_i  (bp_ras_top_f2),
      .taken_o    (bp_taken_f2),
      .target_o   (bp_target_f2)
  );

  assign f2_taken_o  = bp_valid_f2 && bp_taken_f2;
  assign f2_target_o = bp_target_f2;

  // F2 to F3
  reg bp_valid_f3;
  reg [BP_BLK_W-1:0] bp_blk_f3;
  reg [BP_POS_W-1:0] bp_off_f3;
  reg [BP_BTB_WAYS-1:0] bp_bhit_f3;
  reg [BP_BTB_WAYS*BP_POS_W-1:0] bp_bpos_f3;
  reg [BP_BTB_WAYS*PC_W-1:0] bp_btarget_f3;
  reg [BP_POS_N-1:0] bp_pred_f3;
  reg bp_f2_taken_f3;
  reg [PC_W-1:0] bp_f2_target_f3;
  reg [BP_TR_W-1:0] bp_trec_f3;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp_valid_f3 <= 1'b0;
    end else begin
      bp_valid_f3 <= bp_valid_f2;
    end
  end

  always @(posedge clk_i) begin
    if (bp_valid_f2) begin
      bp_hart_f3 <= bp_hart_f2;
      bp_blk_f3 <= bp_blk_f2;
      bp_off_f3 <= bp_off_f2;
      bp_bhit_f3 <= bp_bhit_f2;
      bp_bpos_f3 <= bp_bpos_f2;
      bp_btarget_f3 <= bp_btarget_f2;
      bp_pred_f3 <= bp_pred_f2;
      bp_f2_taken_f3 <= bp_taken_f2;
      bp_f2_target_f3 <= bp_target_f2;
      bp_trec_f3 <= {
        bp_bpos_f2,
        bp_bhit_f2,
        bp_bvalid_f2,
        bp_brow_f2,
        bp_trows_f2,
        bp_ttag_f2,
        bp_tidx_f2,
        bp_tok_f2,
        bp_blk_f2
      };
    end
  end

  // F3: state of the block's hart
  reg [PC_W-1:0] bp_ras_top_f3;
  reg [BP_RAS_PTR_W-1:0] bp_ras_ptr_f3;
  reg [BP_HIST_W-1:0] bp_hist_f3;
  reg [BPQ_IDX_W-1:0] bp_tail_f3;
  reg bp_stall_f3;

  always @(*) begin
    bp_ras_top_f3 = {PC_W{1'b0}};
    bp_ras_ptr_f3 = {BP_RAS_PTR_W{1'b0}};
    bp_hist_f3 = {BP_HIST_W{1'b0}};
    bp_tail_f3 = {BPQ_IDX_W{1'b0}};
    bp_stall_f3 = 1'b0;
    for (hart_index = 0; hart_index < NUM_HARTS; hart_index = hart_index + 1) begin
      if (bp_hart_f3 == hart_index[HART_W-1:0]) begin
        bp_ras_top_f3 = bp_ras_top[hart_index*PC_W+:PC_W];
        bp_ras_ptr_f3 = bp_ras_ptr[hart_index*BP_RAS_PTR_W+:BP_RAS_PTR_W];
        bp_hist_f3 = bp_hist_spec[hart_index*BP_HIST_W+:BP_HIST_W];
        bp_tail_f3 = bp_tail[hart_index*BPQ_IDX_W+:BPQ_IDX_W];
        bp_stall_f3 = bp_stall[hart_index];
      end
    end
  end

  wire bp_taken_f3;
  wire [BP_POS_W-1:0] bp_pos_f3;
  wire [PC_W-1:0] bp_npc_f3;
  wire bp_redirect_f3;
  wire [BP_CNT_W-1:0] bp_cnt_f3;
  wire [BP_CNT_W-1:0] bp_ncond_f3;
  wire bp_hbit_f3;
  wire bp_push_f3;
  wire bp_pop_f3;
  wire [PC_W-1:0] bp_push_value_f3;
  wire [BP_POS_N*BP_QE_W-1:0] bp_rank_data_f3;

  jc_bp_f3 u_f3 (
      .blk_i       (bp_blk_f3),
      .off_i       (bp_off_f3),
      .hit_i       (bp_bhit_f3),
      .wpos_i      (bp_bpos_f3),
      .target_i    (bp_btarget_f3),
      .pred_i      (bp_pred_f3),
      .pd_cond_i   (f3_pd_cond_i),
      .pd_jump_i   (f3_pd_jump_i),
      .pd_call_i   (f3_pd_call_i),
      .pd_ret_i    (f3_pd_ret_i),
      .ras_top_i   (bp_ras_top_f3),
      .f2_taken_i  (bp_f2_taken_f3),
      .f2_target_i (bp_f2_target_f3),
      .taken_o     (bp_taken_f3),
      .pos_o       (bp_pos_f3),
      .npc_o       (bp_npc_f3),
      .redirect_o  (bp_redirect_f3),
      .cnt_o       (bp_cnt_f3),
      .ncond_o     (bp_ncond_f3),
      .hbit_o      (bp_hbit_f3),
      .push_o      (bp_push_f3),
      .pop_o       (bp_pop_f3),
      .push_value_o(bp_push_value_f3),
      .rank_data_o (bp_rank_data_f3)
  );

  // Delivery
  wire bp_mispredict = brk_valid_i && brk_mispredict_i;
  wire bp_kill_f3 = (bp_mispredict && (rs_hart_i == bp_hart_f3)) ||
      (flush_valid_i && (flush_hart_i == bp_hart_f3));
  wire bp_fire_f3 = bp_valid_f3 && f3_valid_i && !bp_stall_f3 && !bp_kill_f3;

  // Live blocks in F2 and F3
  wire bp_kill_f2 = (bp_mispredict && (rs_hart_i == bp_hart_f2)) || (flush_valid_i && (flush_hart_i == bp_hart_f2));
  wire bp_kill_f1 = (bp_mispredict && (rs_hart_i == f1_hart_i)) || (flush_valid_i && (flush_hart_i == f1_hart_i));
  wire bp_drop_f3 = bp_live_f3 && (!bp_fire_f3 || bp_redirect_f3);
  wire bp_drop_f2 = bp_live_f2 && bp_taken_f2;
  wire bp_live_f1_next = f1_valid_i && !bp_kill_f1 && !(bp_drop_f3 && (bp_hart_f3 == f1_hart_i)) &&
      !(bp_drop_f2 && (bp_hart_f2 == f1_hart_i));
  wire bp_live_f2_next = bp_live_f2 && !bp_kill_f2 && !(bp_drop_f3 && (bp_hart_f3 == bp_hart_f2));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp_live_f2 <= 1'b0;
      bp_live_f3 <= 1'b0;
    end else begin
      bp_live_f2 <= bp_live_f1_next;
      bp_live_f3 <= bp_live_f2_next;
    end
  end

  assign f3_taken_o = bp_valid_f3 && bp_taken_f3;
  assign f3_pos_o = bp_pos_f3;
  assign f3_npc_o = bp_npc_f3;
  assign f3_redirect_o = bp_valid_f3 && bp_redirect_f3;
  assign f3_stall_o = bp_valid_f3 && bp_stall_f3;
  assign f3_bpq_o = bp_tail_f3;

  // F3 to F4: queue records of a block with branches
  reg bp_alloc_f4;
  reg [HART_W-1:0] bp_hart_f4;
  reg [BPQ_IDX_W-1:0] bp_base_f4;
  reg [BP_CNT_W-1:0] bp_cnt_f4;
  reg [BP_POS_N*BP_QE_W-1:0] bp_rank_data_f4;
  reg [BP_RR_W-1:0] bp_rrec_f4;
  reg [BP_TR_W-1:0] bp_trec_f4;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp_alloc_f4 <= 1'b0;
    end else begin
      bp_alloc_f4 <= bp_fire_f3 && (bp_cnt_f3 != {BP_CNT_W{1'b0}});
    end
  end

  always @(posedge clk_i) begin
    if (bp_fire_f3) begin
      bp_hart_f4 <= bp_hart_f3;
      bp_base_f4 <= bp_tail_f3;
      bp_cnt_f4 <= bp_cnt_f3;
      bp_rank_data_f4 <= bp_rank_data_f3;
      bp_rrec_f4 <= {bp_blk_f3, bp_ras_ptr_f3, bp_ras_top_f3, bp_hist_f3};
      bp_trec_f4 <= bp_trec_f3;
    end
  end

  // EX: read the repair record of the branch's block
  reg [BP_POS_W-1:0] bp_ex_rank_sel;

  always @(*) begin
    bp_ex_rank_sel = {BP_POS_W{1'b0}};
    for (hart_index = 0; hart_index < NUM_HARTS; hart_index = hart_index + 1) begin
      if (ex_hart_i == hart_index[HART_W-1:0]) begin
        bp_ex_rank_sel = bp_ex_rank[hart_index*BP_POS_W+:BP_POS_W];
      end
    end
  end

  wire [BPQ_IDX_W-1:0] bp_ex_block = ex_bpq_i - {{(BPQ_IDX_W - BP_POS_W) {1'b0}}, bp_ex_rank_sel};

  // Commit: read the training record of the branch's block
  reg  [ BP_POS_W-1:0] bp_cm_rank_sel;
  reg  [ BP_POS_W-1:0] bp_cm_pos_sel;

  always @(*) begin
    bp_cm_rank_sel = {BP_POS_W{1'b0}};
    bp_cm_pos_sel  = {BP_POS_W{1'b0}};
    for (hart_index = 0; hart_index < NUM_HARTS; hart_index = hart_index + 1) begin
      if (cm_hart_i == hart_index[HART_W-1:0]) begin
        bp_cm_rank_sel = bp_cm_rank[hart_index*BP_POS_W+:BP_POS_W];
        bp_cm_pos_sel  = bp_cm_pos[hart_index*BP_POS_W+:BP_POS_W];
      end
    end
  end

  wire [BPQ_IDX_W-1:0] bp_cm_block = cm_bpq_i - {{(BPQ_IDX_W - BP_POS_W) {1'b0}}, bp_cm_rank_sel};

  // Record RAM addresses
  wire [  QRAM_AW-1:0] bp_waddr_f4;
  wire [  QRAM_AW-1:0] bp_raddr_ex;
  wire [  QRAM_AW-1:0] bp_raddr_c0;

  generate
    if (NUM_HARTS > 1) begin : g_addr_harts
      assign bp_waddr_f4 = {bp_hart_f4, bp_base_f4};
      assign bp_raddr_ex = {ex_hart_i, bp_ex_block};
      assign bp_raddr_c0 = {cm_hart_i, bp_cm_block};
    end else begin : g_addr_single
      assign bp_waddr_f4 = bp_base_f4;
      assign bp_raddr_ex = bp_ex_block;
      assign bp_raddr_c0 = bp_cm_block;
    end
  endgenerate

  wire [BP_RR_W-1:0] bp_rrec_rs;

  jc_ram_1r1w #(
      .DEPTH(QRAM_N),
      .WIDTH(BP_RR_W)
  ) u_repair_ram (
      .clk_i  (clk_i),
      .re_i   (ex_valid_i),
      .raddr_i(bp_raddr_ex),
      .rdata_o(bp_rrec_rs),
      .we_i   (bp_alloc_f4),
      .waddr_i(bp_waddr_f4),
      .wdata_i(bp_rrec_f4)
  );

  jc_ram_1r1w #(
      .DEPTH(QRAM_N),
      .WIDTH(BP_TR_W)
  ) u_train_ram (
      .clk_i  (clk_i),
      .re_i   (cm_valid_i),
      .raddr_i(bp_raddr_c0),
      .rdata_o(bp_trec_c1),
      .we_i   (bp_alloc_f4),
      .waddr_i(bp_waddr_f4),
      .wdata_i(bp_trec_f4)
  );

  // Repair
  reg [BP_POS_W-1:0] bp_rs_pos;
  reg [BP_POS_W-1:0] bp_rs_ncond;

  always @(*) begin
    bp_rs_pos   = {BP_POS_W{1'b0}};
    bp_rs_ncond = {BP_POS_W{1'b0}};
    for (hart_index = 0; hart_index < NUM_HARTS; hart_index = hart_index + 1) begin
      if (rs_hart_i == hart_index[HART_W-1:0]) begin
        bp_rs_pos   = bp_rs_pos_all[hart_index*BP_POS_W+:BP_POS_W];
        bp_rs_ncond = bp_rs_ncond_all[hart_index*BP_POS_W+:BP_POS_W];
      end
    end
  end

  wire bp_rs_cond = (rs_kind_i == BR_KIND_COND);
  wire [BP_CNT_W-1:0] bp_rs_shift = {1'b0, bp_rs_ncond} + {{(BP_CNT_W - 1) {1'b0}}, bp_rs_cond};
  wire [PC_W-1:0] bp_rs_return = {bp_rrec_rs[BP_RR_BLK_LSB+:BP_BLK_W], bp_rs_pos, 1'b0} + HALFWORD;

  // Commit stage
  reg [HART_W-1:0] bp_hart_c1;
  reg bp_cancel_c1;
  reg bp_cancel_c0;

  always @(*) begin
    bp_cancel_c0 = 1'b0;
    for (hart_index = 0; hart_index < NUM_HARTS; hart_index = hart_index + 1) begin
      if (cm_hart_i == hart_index[HART_W-1:0]) begin
        bp_cancel_c0 = ra_restore_i[hart_index];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp_valid_c1 <= 1'b0;
    end else begin
      bp_valid_c1 <= cm_valid_i;
    end
  end

  always @(posedge clk_i) begin
    if (cm_valid_i) begin
      bp_hart_c1 <= cm_hart_i;
      bp_pos_c1 <= bp_cm_pos_sel;
      bp_taken_c1 <= cm_taken_i;
      bp_target_c1 <= cm_target_i;
      bp_kind_c1 <= cm_kind_i;
      bp_train_c1 <= cm_train_i;
      bp_cancel_c1 <= bp_cancel_c0;
    end
  end

  wire [PC_W-1:0] bp_cm_return = {bp_tr_blk_c1, bp_pos_c1, 1'b0} + HALFWORD;

  // Copy the committed return stack one cycle after a flush, when the commit stage has pushed
  reg [NUM_HARTS-1:0] bp_flush_ras_q;
  reg [NUM_HARTS-1:0] bp_flush_now;

  always @(*) begin
    for (hart_index = 0; hart_index < NUM_HARTS; hart_index = hart_index + 1) begin
      bp_flush_now[hart_index] = flush_valid_i && (flush_hart_i == hart_index[HART_W-1:0]);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bp_flush_ras_q <= {NUM_HARTS{1'b0}};
    end else begin
      bp_flush_ras_q <= bp_flush_now;
    end
  end

  // Per-hart history, return stack and queue
  genvar hart;
  generate
    for (hart = 0; hart < NUM_HARTS; hart = hart + 1) begin : g_hart
      wire f3_mine = bp_fire_f3 && (bp_hart_f3 == hart);
      wire rs_mine = bp_mispredict && (rs_hart_i == hart);
      wire cm_mine = cm_valid_i && (cm_hart_i == hart);
      wire c1_mine = bp_valid_c1 && !bp_cancel_c1 && (bp_hart_c1 == hart);

      jc_bp_hist u_hist (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .spec_o     (bp_hist_spec[hart*BP_HIST_W+:BP_HIST_W]),
          .lag_i      (bp_lag_f1),
          .lookup_o   (bp_hist_lookup[hart*BP_HIST_W+:BP_HIST_W]),
          .f3_en_i    (f3_mine),
          .f3_shift_i (bp_ncond_f3),
          .f3_bit_i   (bp_hbit_f3),
          .rep_en_i   (rs_mine),
          .rep_hist_i (bp_rrec_rs[BP_RR_HIST_LSB+:BP_HIST_W]),
          .rep_shift_i(bp_rs_shift),
          .rep_bit_i  (bp_rs_cond && rs_taken_i),
          .flush_i    (bp_flush_now[hart]),
          .cm_en_i    (cm_mine && (cm_kind_i == BR_KIND_COND)),
          .cm_bit_i   (cm_taken_i),
          .ckpt_i     (ra_checkpoint_i[hart]),
          .restore_i  (ra_restore_i[hart])
      );

      jc_bp_ras u_ras (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .top_o      (bp_ras_top[hart*PC_W+:PC_W]),
          .ptr_o      (bp_ras_ptr[hart*BP_RAS_PTR_W+:BP_RAS_PTR_W]),
          .f3_push_i  (f3_mine && bp_push_f3),
          .f3_pop_i   (f3_mine && bp_pop_f3),
          .f3_value_i (bp_push_value_f3),
          .rep_en_i   (rs_mine),
          .rep_ptr_i  (bp_rrec_rs[BP_RR_PTR_LSB+:BP_RAS_PTR_W]),
          .rep_top_i  (bp_rrec_rs[BP_RR_TOP_LSB+:PC_W]),
          .rep_push_i (rs_kind_i == BR_KIND_CALL),
          .rep_pop_i  (rs_kind_i == BR_KIND_RET),
          .rep_value_i(bp_rs_return),
          .flush_i    (bp_flush_ras_q[hart]),
          .cm_push_i  (c1_mine && (bp_kind_c1 == BR_KIND_CALL)),
          .cm_pop_i   (c1_mine && (bp_kind_c1 == BR_KIND_RET)),
          .cm_value_i (bp_cm_return),
          .ckpt_i     (ra_checkpoint_i[hart]),
          .restore_i  (ra_restore_i[hart])
      );

      jc_bp_bpq u_bpq (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .tail_o    (bp_tail[hart*BPQ_IDX_W+:BPQ_IDX_W]),
          .stall_o   (bp_stall[hart]),
          .al_en_i   (f3_mine),
          .al_cnt_i  (bp_cnt_f3),
          .wr_en_i   (bp_alloc_f4 && (bp_hart_f4 == hart)),
          .wr_base_i (bp_base_f4),
          .wr_cnt_i  (bp_cnt_f4),
          .wr_data_i (bp_rank_data_f4),
          .rep_en_i  (rs_mine),
          .rep_idx_i (rs_bpq_i),
          .flush_i   (bp_flush_now[hart]),
          .cm_en_i   (cm_mine),
          .ex_idx_i  (ex_bpq_i),
          .ex_rank_o (bp_ex_rank[hart*BP_POS_W+:BP_POS_W]),
          .rs_idx_i  (rs_bpq_i),
          .rs_pos_o  (bp_rs_pos_all[hart*BP_POS_W+:BP_POS_W]),
          .rs_ncond_o(bp_rs_ncond_all[hart*BP_POS_W+:BP_POS_W]),
          .cm_idx_i  (cm_bpq_i),
          .cm_rank_o (bp_cm_rank[hart*BP_POS_W+:BP_POS_W]),
          .cm_pos_o  (bp_cm_pos[hart*BP_POS_W+:BP_POS_W])
      );
    end
  endgenerate

endmodule
