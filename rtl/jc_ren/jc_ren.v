// Rename unit

module jc_ren #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    inq_valid_i,
    inq_uop_i,
    inq_pop_o,
    icount_i,
    hart_yield_i,
    cap_rob_i,
    cap_iqa_i,
    cap_iqb_i,
    cap_iqm_i,
    cap_iqf_i,
    cap_lq_i,
    cap_sq_i,
    cap_snap_i,
    rob_used_i,
    iqa_used_i,
    iqb_used_i,
    iqm_used_i,
    iqf_used_i,
    lq_used_i,
    sq_used_i,
    rob_row_valid_i,
    rob_row_i,
    iqa_free_i,
    iqb_free_i,
    iqm_free_i,
    iqf_free_i,
    lq_free_cnt_i,
    lq_free_idx_i,
    sq_free_cnt_i,
    sq_free_idx_i,
    ds_rob_alloc_o,
    ds_hart_o,
    ds_rob_row_o,
    ds_valid_o,
    ds_uop_o,
    ds_mask_o,
    ds_br_snap_o,
    ds_br_tag_o,
    ds_pdst_we_o,
    ds_pdst_o,
    ds_pdst_old_o,
    ds_psrc_o,
    ds_src_ready_o,
    ds_src_inv_o,
    ds_done_o,
    ds_inv_o,
    ds_iqa_o,
    ds_iqb_o,
    ds_iqm_o,
    ds_iqf_o,
    ds_lq_o,
    ds_lq_idx_o,
    ds_sq_o,
    ds_sq_idx_o,
    wb_int_valid_i,
    wb_int_preg_i,
    wb_int_inv_i,
    wb_fp_valid_i,
    wb_fp_preg_i,
    wb_fp_inv_i,
    cm_valid_i,
    cm_hart_i,
    cm_fp_i,
    cm_rd_i,
    cm_pdst_i,
    cm_pdst_old_i,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    ra_enter_i,
    ra_exit_i,
    ra_dst_valid_i,
    ra_dst_fp_i,
    ra_dst_preg_i
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_ren_defs.vh"

  localparam LANES = REN_LANES;
  localparam SRCS = LANES * REN_SRC_N;
  localparam OPNDS = LANES * REN_OPND_N;
  localparam NEED_REC_W = REN_RES_N * REN_NEED_W;
  localparam CNT_REC_W = REN_RES_N * REN_CNT_W;
  localparam MAP_W = AREG_N * PREG_W;
  localparam OFFER_W = REN_LANE_W + 1;
  localparam HART_CNT_W = NUM_HARTS * REN_CNT_W;

  // Instruction queues and hart choice
  input wire clk_i;
  input wire rst_ni;
  input wire [NUM_HARTS*LANES-1:0] inq_valid_i;
  input wire [NUM_HARTS*LANES*DU_W-1:0] inq_uop_i;
  output wire [NUM_HARTS*REN_POP_W-1:0] inq_pop_o;
  input wire [NUM_HARTS*REN_ICOUNT_W-1:0] icount_i;
  input wire [NUM_HARTS-1:0] hart_yield_i;

  // Per-hart caps and usage
  input wire [HART_CNT_W-1:0] cap_rob_i;
  input wire [HART_CNT_W-1:0] cap_iqa_i;
  input wire [HART_CNT_W-1:0] cap_iqb_i;
  input wire [HART_CNT_W-1:0] cap_iqm_i;
  input wire [HART_CNT_W-1:0] cap_iqf_i;
  input wire [HART_CNT_W-1:0] cap_lq_i;
  input wire [HART_CNT_W-1:0] cap_sq_i;
  input wire [HART_CNT_W-1:0] cap_snap_i;
  input wire [HART_CNT_W-1:0] rob_used_i;
  input wire [HART_CNT_W-1:0] iqa_used_i;
  input wire [HART_CNT_W-1:0] iqb_used_i;
  input wire [HART_CNT_W-1:0] iqm_used_i;
  input wire [HART_CNT_W-1:0] iqf_used_i;
  input wire [HART_CNT_W-1:0] lq_used_i;
  input wire [HART_CNT_W-1:0] sq_used_i;

  // Free space
  input wire rob_row_valid_i;
  input wire [ROB_ROW_W-1:0] rob_row_i;
  input wire [REN_CNT_W-1:0] iqa_free_i;
  input wire [REN_CNT_W-1:0] iqb_free_i;
  input wire [REN_CNT_W-1:0] iqm_free_i;
  input wire [REN_CNT_W-1:0] iqf_free_i;
  input wire [OFFER_W-1:0] lq_free_cnt_i;
  input wire [LANES*LQ_IDX_W-1:0] lq_free_idx_i;
  input wire [OFFER_W-1:0] sq_free_cnt_i;
  input wire [LANES*SQ_IDX_W-1:0] sq_free_idx_i;

  // Dispatch
  output wire ds_rob_alloc_o;
  output wire [HART_W-1:0] ds_hart_o;
  output wire [ROB_ROW_W-1:0] ds_rob_row_o;
  output wire [LANES-1:0] ds_valid_o;
  output wire [LANES*DU_W-1:0] ds_uop_o;
  output wire [LANES*BR_MASK_W-1:0] ds_mask_o;
  output wire [LANES-1:0] ds_br_snap_o;
  output wire [LANES*BR_TAG_W-1:0] ds_br_tag_o;
  output wire [LANES-1:0] ds_pdst_we_o;
  output wire [LANES*PREG_W-1:0] ds_pdst_o;
  output wire [LANES*PREG_W-1:0] ds_pdst_old_o;
  output wire [OPNDS*PREG_W-1:0] ds_psrc_o;
  output wire [OPNDS-1:0] ds_src_ready_o;
  output wire [OPNDS-1:0] ds_src_inv_o;
  output wire [LANES-1:0] ds_done_o;
  output wire [LANES-1:0] ds_inv_o;
  output wire [LANES-1:0] ds_iqa_o;
  output wire [LANES-1:0] ds_iqb_o;
  output wire [LANES-1:0] ds_iqm_o;
  output wire [LANES-1:0] ds_iqf_o;
  output wire [LANES-1:0] ds_lq_o;
  output wire [LANES*LQ_IDX_W-1:0] ds_lq_idx_o;
  output wire [LANES-1:0] ds_sq_o;
  output wire [LANES*SQ_IDX_W-1:0] ds_sq_idx_o;

  // Writeback
  input wire [INT_WB_PORTS-1:0] wb_int_valid_i;
  input wire [INT_WB_PORTS*PREG_W-1:0] wb_int_preg_i;
  input wire [INT_WB_PORTS-1:0] wb_int_inv_i;
  input wire [FP_WB_PORTS-1:0] wb_fp_valid_i;
  input wire [FP_WB_PORTS*PREG_W-1:0] wb_fp_preg_i;
  input wire [FP_WB_PORTS-1:0] wb_fp_inv_i;

  // Commit and pseudo-retirement
  input wire [COMMIT_W-1:0] cm_valid_i;
  input wire [COMMIT_W*HART_W-1:0] cm_hart_i;
  input wire [COMMIT_W-1:0] cm_fp_i;
  input wire [COMMIT_W*AREG_W-1:0] cm_rd_i;
  input wire [COMMIT_W*PREG_W-1:0] cm_pdst_i;
  input wire [COMMIT_W*PREG_W-1:0] cm_pdst_old_i;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Runahead
  input wire [NUM_HARTS-1:0] ra_enter_i;
  input wire [NUM_HARTS-1:0] ra_exit_i;
  input wire [NUM_HARTS-1:0] ra_dst_valid_i;
  input wire [NUM_HARTS-1:0] ra_dst_fp_i;
  input wire [NUM_HARTS*PREG_W-1:0] ra_dst_preg_i;

  // Runahead state, flushes and exits
  reg [NUM_HARTS-1:0] ra_active_q;
  reg [NUM_HARTS-1:0] flush;
  integer h;
  always @* begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      flush[h] = flush_valid_i && flush_hart_i == h[HART_W-1:0];
    end
  end

  wire [NUM_HARTS-1:0] ra_exit = ra_exit_i & ra_active_q;
  wire [NUM_HARTS-1:0] ra_enter = ra_enter_i & ~ra_active_q;
  wire [NUM_HARTS-1:0] ra_mode = ra_active_q | ra_enter;
  wire [NUM_HARTS-1:0] hart_stop = flush | ra_exit;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ra_active_q <= {NUM_HARTS{1'b0}};
    end else begin
      ra_active_q <= (ra_active_q | ra_enter) & ~ra_exit;
    end
  end

  // Snapshot tags
  wire [REN_TAKES-1:0] pick_valid;
  wire [REN_TAKES*BR_TAG_W-1:0] pick_tag;
  wire [REN_TAKES-1:0] take_valid;
  wire [REN_TAKES*REN_LANE_W-1:0] take_lane;
  wire [BR_SNAP_N-1:0] snap_live;
  wire [BR_SNAP_N*HART_W-1:0] snap_hart;
  wire [NUM_HARTS*BR_MASK_W-1:0] hart_mask;
  wire [HART_CNT_W-1:0] snap_used;
  wire [REN_CNT_W-1:0] snap_free;
  wire [BR_MASK_W-1:0] clear;
  wire rec_valid;
  wire [HART_W-1:0] rec_hart;
  wire r2_go;
  wire [HART_W-1:0] r2_hart;

  jc_ren_snap #(
      .NUM_HARTS(NUM_HARTS),
      .HART_W   (HART_W),
      .SNAP_N   (BR_SNAP_N),
      .SNAP_W   (BR_TAG_W),
      .TAKES    (REN_TAKES),
      .CNT_W    (REN_CNT_W)
  ) u_snap (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pick_valid_o    (pick_valid),
      .pick_tag_o      (pick_tag),
      .take_fire_i     (take_valid),
      .take_hart_i     (r2_hart),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .kill_i          (hart_stop),
      .live_o          (snap_live),
      .hart_o          (snap_hart),
      .hart_mask_o     (hart_mask),
      .used_o          (snap_used),
      .free_o          (snap_free),
      .clear_o         (clear),
      .rec_valid_o     (rec_valid),
      .rec_hart_o      (rec_hart)
  );

  reg [NUM_HARTS-1:0] hart_kill;
  always @* begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      hart_kill[h] = hart_stop[h] || (rec_valid && rec_hart == h[HART_W-1:0]);
    end
  end

  // Commits per register file
  wire [COMMIT_W-1:0] cm_int = cm_valid_i & ~cm_fp_i;
  wire [COMMIT_W-1:0] cm_fp = cm_valid_i & cm_fp_i;

  // Register files
  wire [LANES-1:0] int_lane;
  wire [LANES-1:0] fp_lane;
  wire [LANES*AREG_W-1:0] r2_rd;
  wire int_ready;
  wire int_fire;
  wire [LANES*PREG_W-1:0] int_preg;
  wire fp_ready;
  wire fp_fire;
  wire [LANES*PREG_W-1:0] fp_preg;
  wire [NUM_HARTS*MAP_W-1:0] int_map;
  wire [NUM_HARTS*MAP_W-1:0] fp_map;

  jc_ren_file #(
      .NUM_HARTS (NUM_HARTS),
      .HART_W    (HART_W),
      .PREG_N    (PREG_INT_N),
      .PREG_W    (PREG_W),
      .AREG_N    (AREG_N),
      .AREG_W    (AREG_W),
      .FIRST_AREG(1),
      .SNAP_N    (BR_SNAP_N),
      .SNAP_W    (BR_TAG_W),
      .LANES     (LANES),
      .LANE_W    (REN_LANE_W),
      .TAKES     (REN_TAKES),
      .COMMIT_N  (COMMIT_W),
      .POOL_N    (REN_POOL_N),
      .BANKS     (REN_POOL_BANKS)
  ) u_int (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(r2_go),
      .alloc_hart_i (r2_hart),
      .alloc_lane_i (int_lane),
      .alloc_rd_i   (r2_rd),
      .alloc_ready_o(int_ready),
      .alloc_fire_o (int_fire),
      .alloc_preg_o (int_preg),
      .take_valid_i (take_valid),
      .take_tag_i   (pick_tag),
      .take_lane_i  (take_lane),
      .snap_live_i  (snap_live),
      .snap_hart_i  (snap_hart),
      .rec_valid_i  (rec_valid),
      .rec_hart_i   (rec_hart),
      .rec_tag_i    (brk_tag_i),
      .flush_i      (flush & ~ra_exit),
      .enter_i      (ra_enter),
      .exit_i       (ra_exit),
      .ra_active_i  (ra_active_q),
      .cm_valid_i   (cm_int),
      .cm_hart_i    (cm_hart_i),
      .cm_rd_i      (cm_rd_i),
      .cm_preg_i    (cm_pdst_i),
      .cm_old_i     (cm_pdst_old_i),
      .spec_map_o   (int_map)
  );

  jc_ren_file #(
      .NUM_HARTS (NUM_HARTS),
      .HART_W    (HART_W),
      .PREG_N    (PREG_FP_N),
      .PREG_W    (PREG_W),
      .AREG_N    (AREG_N),
      .AREG_W    (AREG_W),
      .FIRST_AREG(0),
      .SNAP_N    (BR_SNAP_N),
      .SNAP_W    (BR_TAG_W),
      .LANES     (LANES),
      .LANE_W    (REN_LANE_W),
      .TAKES     (REN_TAKES),
      .COMMIT_N  (COMMIT_W),
      .POOL_N    (REN_POOL_N),
      .BANKS     (REN_POOL_BANKS)
  ) u_fp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(r2_go),
      .alloc_hart_i (r2_hart),
      .alloc_lane_i (fp_lane),
      .alloc_rd_i   (r2_rd),
      .alloc_ready_o(fp_ready),
      .alloc_fire_o (fp_fire),
      .alloc_preg_o (fp_preg),
      .take_valid_i (take_valid),
      .take_tag_i   (pick_tag),
      .take_lane_i  (take_lane),
      .snap_live_i  (snap_live),
      .snap_hart_i  (snap_hart),
      .rec_valid_i  (rec_valid),
      .rec_hart_i   (rec_hart),
      .rec_tag_i    (brk_tag_i),
      .flush_i      (flush & ~ra_exit),
      .enter_i      (ra_enter),
      .exit_i       (ra_exit),
      .ra_active_i  (ra_active_q),
      .cm_valid_i   (cm_fp),
      .cm_hart_i    (cm_hart_i),
      .cm_rd_i      (cm_rd_i),
      .cm_preg_i    (cm_pdst_i),
      .cm_old_i     (cm_pdst_old_i),
      .spec_map_o   (fp_map)
  );

  // Clear ready and INV on allocation, set both for an INV completion in the same edge
  wire [LANES-1:0] n2_inv_dest;
  wire [LANES-1:0] set_int = (int_fire ? int_lane : {LANES{1'b0}}) & n2_inv_dest;
  wire [LANES-1:0] set_fp = (fp_fire ? fp_lane : {LANES{1'b0}}) & n2_inv_dest;
  wire [LANES*PREG_W-1:0] ds_pdst;
  wire [PREG_INT_N-1:0] int_busy;
  wire [PREG_INT_N-1:0] int_inv;
  wire [PREG_FP_N-1:0] fp_busy;
  wire [PREG_FP_N-1:0] fp_inv;

  jc_ren_busy #(
      .PREG_N    (PREG_INT_N),
      .PREG_W    (PREG_W),
      .FIRST_PREG(1),
      .WB_N      (INT_WB_PORTS),
      .SET_N     (LANES + NUM_HARTS),
      .CLR_N     (LANES)
  ) u_int_busy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wb_valid_i (wb_int_valid_i),
      .wb_preg_i  (wb_int_preg_i),
      .wb_inv_i   (wb_int_inv_i),
      .set_valid_i({ra_enter & ra_dst_valid_i & ~ra_dst_fp_i, set_int}),
      .set_preg_i ({ra_dst_preg_i, int_preg}),
      .clr_valid_i(int_fire ? int_lane : {LANES{1'b0}}),
      .clr_preg_i (int_preg),
      .ready_o    (int_busy),
      .inv_o      (int_inv)
  );

  jc_ren_busy #(
      .PREG_N    (PREG_FP_N),
      .PREG_W    (PREG_W),
      .FIRST_PREG(0),
      .WB_N      (FP_WB_PORTS),
      .SET_N     (LANES + NUM_HARTS),
      .CLR_N     (LANES)
  ) u_fp_busy (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wb_valid_i (wb_fp_valid_i),
      .wb_preg_i  (wb_fp_preg_i),
      .wb_inv_i   (wb_fp_inv_i),
      .set_valid_i({ra_enter & ra_dst_valid_i & ra_dst_fp_i, set_fp}),
      .set_preg_i ({ra_dst_preg_i, fp_preg}),
      .clr_valid_i(fp_fire ? fp_lane : {LANES{1'b0}}),
      .clr_preg_i (fp_preg),
      .ready_o    (fp_busy),
      .inv_o      (fp_inv)
  );

  // Caps and usage of each hart, by resource
  reg [NUM_HARTS*CNT_REC_W-1:0] cap;
  reg [NUM_HARTS*CNT_REC_W-1:0] used;
  always @* begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      cap[(h*REN_RES_N+REN_RES_ROB)*REN_CNT_W+:REN_CNT_W] = cap_rob_i[h*REN_CNT_W+:REN_CNT_W];
      cap[(h*REN_RES_N+REN_RES_IQA)*REN_CNT_W+:REN_CNT_W] = cap_iqa_i[h*REN_CNT_W+:REN_CNT_W];
      cap[(h*REN_RES_N+REN_RES_IQB)*REN_CNT_W+:REN_CNT_W] = cap_iqb_i[h*REN_CNT_W+:REN_CNT_W];
      cap[(h*REN_RES_N+REN_RES_IQM)*REN_CNT_W+:REN_CNT_W] = cap_iqm_i[h*REN_CNT_W+:REN_CNT_W];
      cap[(h*REN_RES_N+REN_RES_IQF)*REN_CNT_W+:REN_CNT_W] = cap_iqf_i[h*REN_CNT_W+:REN_CNT_W];
      cap[(h*REN_RES_N+REN_RES_LQ)*REN_CNT_W+:REN_CNT_W] = cap_lq_i[h*REN_CNT_W+:REN_CNT_W];
      cap[(h*REN_RES_N+REN_RES_SQ)*REN_CNT_W+:REN_CNT_W] = cap_sq_i[h*REN_CNT_W+:REN_CNT_W];
      cap[(h*REN_RES_N+REN_RES_SNAP)*REN_CNT_W+:REN_CNT_W] = cap_snap_i[h*REN_CNT_W+:REN_CNT_W];
      used[(h*REN_RES_N+REN_RES_ROB)*REN_CNT_W+:REN_CNT_W] = rob_used_i[h*REN_CNT_W+:REN_CNT_W];
      used[(h*REN_RES_N+REN_RES_IQA)*REN_CNT_W+:REN_CNT_W] = iqa_used_i[h*REN_CNT_W+:REN_CNT_W];
      used[(h*REN_RES_N+REN_RES_IQB)*REN_CNT_W+:REN_CNT_W] = iqb_used_i[h*REN_CNT_W+:REN_CNT_W];
      used[(h*REN_RES_N+REN_RES_IQM)*REN_CNT_W+:REN_CNT_W] = iqm_used_i[h*REN_CNT_W+:REN_CNT_W];
      used[(h*REN_RES_N+REN_RES_IQF)*REN_CNT_W+:REN_CNT_W] = iqf_used_i[h*REN_CNT_W+:REN_CNT_W];
      used[(h*REN_RES_N+REN_RES_LQ)*REN_CNT_W+:REN_CNT_W] = lq_used_i[h*REN_CNT_W+:REN_CNT_W];
      used[(h*REN_RES_N+REN_RES_SQ)*REN_CNT_W+:REN_CNT_W] = sq_used_i[h*REN_CNT_W+:REN_CNT_W];
      used[(h*REN_RES_N+REN_RES_SNAP)*REN_CNT_W+:REN_CNT_W] = snap_used[h*REN_CNT_W+:REN_CNT_W];
    end
  end

  // R1
  wire r2_ready;
  wire r2_valid;
  wire [LANES-1:0] r2_lane;
  wire [LANES*REN_CL_W-1:0] r2_class;
  wire [NEED_REC_W-1:0] r2_need;
  wire ds_ready;
  wire ds_held;
  wire [HART_W-1:0] ds_hart;
  wire [NEED_REC_W-1:0] ds_need;
  wire r1_go;
  wire [HART_W-1:0] r1_hart;
  wire [LANES-1:0] r1_lane;
  wire [LANES*DU_W-1:0] r1_uop;
  wire [LANES*REN_CL_W-1:0] r1_class;
  wire [NEED_REC_W-1:0] r1_need;
  wire [REN_NEED_W-1:0] r1_to_a;
  wire [SRCS-1:0] r1_src_en;
  wire [SRCS-1:0] r1_src_fp;
  wire [SRCS*PREG_W-1:0] r1_src_map;
  wire [SRCS-1:0] r1_in_hit;
  wire [SRCS*REN_LANE_W-1:0] r1_in_lane;
  wire [SRCS-1:0] r1_prev_hit;
  wire [SRCS*REN_LANE_W-1:0] r1_prev_lane;

  jc_ren_r1 #(
      .NUM_HARTS(NUM_HARTS)
  ) u_r1 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .inq_valid_i   (inq_valid_i),
      .inq_uop_i     (inq_uop_i),
      .inq_pop_o     (inq_pop_o),
      .icount_i      (icount_i),
      .hart_yield_i  (hart_yield_i),
      .hart_kill_i   (hart_kill),
      .cap_i         (cap),
      .used_i        (used),
      .snap_free_i   (snap_free),
      .iqa_free_i    (iqa_free_i),
      .iqb_free_i    (iqb_free_i),
      .r2_ready_i    (r2_ready),
      .r2_valid_i    (r2_valid),
      .r2_hart_i     (r2_hart),
      .r2_lane_i     (r2_lane),
      .r2_class_i    (r2_class),
      .r2_rd_i       (r2_rd),
      .r2_need_i     (r2_need),
      .ds_valid_i    (ds_held),
      .ds_hart_i     (ds_hart),
      .ds_need_i     (ds_need),
      .int_map_i     (int_map),
      .fp_map_i      (fp_map),
      .r1_go_o       (r1_go),
      .r1_hart_o     (r1_hart),
      .r1_lane_o     (r1_lane),
      .r1_uop_o      (r1_uop),
      .r1_class_o    (r1_class),
      .r1_need_o     (r1_need),
      .r1_to_a_o     (r1_to_a),
      .r1_src_en_o   (r1_src_en),
      .r1_src_fp_o   (r1_src_fp),
      .r1_src_map_o  (r1_src_map),
      .r1_in_hit_o   (r1_in_hit),
      .r1_in_lane_o  (r1_in_lane),
      .r1_prev_hit_o (r1_prev_hit),
      .r1_prev_lane_o(r1_prev_lane)
  );

  // R2
  wire [LANES-1:0] n2_lane;
  wire [LANES*DU_W-1:0] n2_uop;
  wire [LANES*REN_CL_W-1:0] n2_class;
  wire [LANES*PREG_W-1:0] n2_pdst;
  wire [SRCS*PREG_W-1:0] n2_psrc;
  wire [OPNDS-1:0] n2_ready;
  wire [OPNDS-1:0] n2_inv;
  wire [LANES*BR_MASK_W-1:0] n2_mask;
  wire [LANES*BR_TAG_W-1:0] n2_tag;
  wire [LANES-1:0] n2_snap;
  wire [LANES-1:0] n2_done;
  wire [LANES-1:0] n2_inv_done;
  wire [LANES-1:0] n2_iqa;
  wire [LANES-1:0] n2_iqb;
  wire [LANES-1:0] n2_iqm;
  wire [LANES-1:0] n2_iqf;
  wire [LANES-1:0] n2_lq;
  wire [LANES-1:0] n2_sq;
  wire [LANES*REN_LANE_W-1:0] n2_lq_ord;
  wire [LANES*REN_LANE_W-1:0] n2_sq_ord;
  wire [NEED_REC_W-1:0] n2_need;
  wire [4*REN_NEED_W-1:0] n2_iq_need;

  jc_ren_r2 #(
      .NUM_HARTS(NUM_HARTS)
  ) u_r2 (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .r1_go_i       (r1_go),
      .r1_hart_i     (r1_hart),
      .r1_lane_i     (r1_lane),
      .r1_uop_i      (r1_uop),
      .r1_class_i    (r1_class),
      .r1_need_i     (r1_need),
      .r1_to_a_i     (r1_to_a),
      .r1_src_en_i   (r1_src_en),
      .r1_src_fp_i   (r1_src_fp),
      .r1_src_map_i  (r1_src_map),
      .r1_in_hit_i   (r1_in_hit),
      .r1_in_lane_i  (r1_in_lane),
      .r1_prev_hit_i (r1_prev_hit),
      .r1_prev_lane_i(r1_prev_lane),
      .rec_valid_i   (rec_valid),
      .rec_hart_i    (rec_hart),
      .hart_kill_i   (hart_stop),
      .ra_mode_i     (ra_mode),
      .ds_ready_i    (ds_ready),
      .ds_pdst_i     (ds_pdst),
      .int_ready_i   (int_ready),
      .int_preg_i    (int_preg),
      .fp_ready_i    (fp_ready),
      .fp_preg_i     (fp_preg),
      .pick_valid_i  (pick_valid),
      .pick_tag_i    (pick_tag),
      .hart_mask_i   (hart_mask),
      .clear_i       (clear),
      .int_busy_i    (int_busy),
      .int_inv_i     (int_inv),
      .fp_busy_i     (fp_busy),
      .fp_inv_i      (fp_inv),
      .r2_ready_o    (r2_ready),
      .r2_go_o       (r2_go),
      .r2_valid_o    (r2_valid),
      .r2_hart_o     (r2_hart),
      .r2_lane_o     (r2_lane),
      .r2_class_o    (r2_class),
      .r2_rd_o       (r2_rd),
      .r2_need_o     (r2_need),
      .int_lane_o    (int_lane),
      .fp_lane_o     (fp_lane),
      .take_valid_o  (take_valid),
      .take_lane_o   (take_lane),
      .n2_lane_o     (n2_lane),
      .n2_uop_o      (n2_uop),
      .n2_class_o    (n2_class),
      .n2_pdst_o     (n2_pdst),
      .n2_psrc_o     (n2_psrc),
      .n2_ready_o    (n2_ready),
      .n2_inv_o      (n2_inv),
      .n2_mask_o     (n2_mask),
      .n2_tag_o      (n2_tag),
      .n2_snap_o     (n2_snap),
      .n2_done_o     (n2_done),
      .n2_inv_done_o (n2_inv_done),
      .n2_inv_dest_o (n2_inv_dest),
      .n2_iqa_o      (n2_iqa),
      .n2_iqb_o      (n2_iqb),
      .n2_iqm_o      (n2_iqm),
      .n2_iqf_o      (n2_iqf),
      .n2_lq_o       (n2_lq),
      .n2_sq_o       (n2_sq),
      .n2_lq_ord_o   (n2_lq_ord),
      .n2_sq_ord_o   (n2_sq_ord),
      .n2_need_o     (n2_need),
      .n2_iq_need_o  (n2_iq_need)
  );

  // DS
  jc_ren_ds #(
      .NUM_HARTS(NUM_HARTS)
  ) u_ds (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .r2_go_i        (r2_go),
      .r2_hart_i      (r2_hart),
      .n2_lane_i      (n2_lane),
      .n2_uop_i       (n2_uop),
      .n2_class_i     (n2_class),
      .n2_pdst_i      (n2_pdst),
      .n2_psrc_i      (n2_psrc),
      .n2_ready_i     (n2_ready),
      .n2_inv_i       (n2_inv),
      .n2_mask_i      (n2_mask),
      .n2_tag_i       (n2_tag),
      .n2_snap_i      (n2_snap),
      .n2_done_i      (n2_done),
      .n2_inv_done_i  (n2_inv_done),
      .n2_iqa_i       (n2_iqa),
      .n2_iqb_i       (n2_iqb),
      .n2_iqm_i       (n2_iqm),
      .n2_iqf_i       (n2_iqf),
      .n2_lq_i        (n2_lq),
      .n2_sq_i        (n2_sq),
      .n2_lq_ord_i    (n2_lq_ord),
      .n2_sq_ord_i    (n2_sq_ord),
      .n2_need_i      (n2_need),
      .n2_iq_need_i   (n2_iq_need),
      .rec_valid_i    (rec_valid),
      .rec_tag_i      (brk_tag_i),
      .hart_kill_i    (hart_stop),
      .clear_i        (clear),
      .int_busy_i     (int_busy),
      .int_inv_i      (int_inv),
      .fp_busy_i      (fp_busy),
      .fp_inv_i       (fp_inv),
      .wb_int_valid_i (wb_int_valid_i),
      .wb_int_preg_i  (wb_int_preg_i),
      .wb_int_inv_i   (wb_int_inv_i),
      .wb_fp_valid_i  (wb_fp_valid_i),
      .wb_fp_preg_i   (wb_fp_preg_i),
      .wb_fp_inv_i    (wb_fp_inv_i),
      .rob_row_valid_i(rob_row_valid_i),
      .rob_row_i      (rob_row_i),
      .iqa_free_i     (iqa_free_i),
      .iqb_free_i     (iqb_free_i),
      .iqm_free_i     (iqm_free_i),
      .iqf_free_i     (iqf_free_i),
      .lq_free_cnt_i  (lq_free_cnt_i),
      .lq_free_idx_i  (lq_free_idx_i),
      .sq_free_cnt_i  (sq_free_cnt_i),
      .sq_free_idx_i  (sq_free_idx_i),
      .ds_ready_o     (ds_ready),
      .ds_held_o      (ds_held),
      .ds_hart_o      (ds_hart),
      .ds_need_o      (ds_need),
      .ds_pdst_o      (ds_pdst),
      .ds_rob_alloc_o (ds_rob_alloc_o),
      .ds_rob_row_o   (ds_rob_row_o),
      .ds_valid_o     (ds_valid_o),
      .ds_uop_o       (ds_uop_o),
      .ds_mask_o      (ds_mask_o),
      .ds_br_snap_o   (ds_br_snap_o),
      .ds_br_tag_o    (ds_br_tag_o),
      .ds_pdst_we_o   (ds_pdst_we_o),
      .ds_pdst_old_o  (ds_pdst_old_o),
      .ds_psrc_o      (ds_psrc_o),
      .ds_src_ready_o (ds_src_ready_o),
      .ds_src_inv_o   (ds_src_inv_o),
      .ds_done_o      (ds_done_o),
      .ds_inv_o       (ds_inv_o),
      .ds_iqa_o       (ds_iqa_o),
      .ds_iqb_o       (ds_iqb_o),
      .ds_iqm_o       (ds_iqm_o),
      .ds_iqf_o       (ds_iqf_o),
      .ds_lq_o        (ds_lq_o),
      .ds_lq_idx_o    (ds_lq_idx_o),
      .ds_sq_o        (ds_sq_o),
      .ds_sq_idx_o    (ds_sq_idx_o)
  );

  assign ds_hart_o = ds_hart;
  assign ds_pdst_o = ds_pdst;

endmodule
