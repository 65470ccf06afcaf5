// Load/store unit

module jc_lsu #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    ra_active_i,
    ra_enter_i,
    ra_exit_i,
    ra_blk_err_i,
    ds_valid_i,
    ds_hart_i,
    ds_rob_row_i,
    ds_uop_i,
    ds_mask_i,
    ds_pdst_we_i,
    ds_pdst_i,
    ds_lq_i,
    ds_lq_idx_i,
    ds_sq_i,
    ds_sq_idx_i,
    lq_free_cnt_o,
    lq_free_idx_o,
    sq_free_cnt_o,
    sq_free_idx_o,
    lq_used_o,
    sq_used_o,
    p4_valid_i,
    p4_src_inv_i,
    p4_hart_i,
    p4_rob_id_i,
    p4_br_mask_i,
    p4_lq_idx_i,
    p4_rs1_i,
    p4_imm_i,
    p5_valid_i,
    p5_src_inv_i,
    p5_kind_i,
    p5_hart_i,
    p5_rob_id_i,
    p5_br_mask_i,
    p5_lq_idx_i,
    p5_sq_idx_i,
    p5_rs1_i,
    p5_imm_i,
    p5_rs2_i,
    slot_req_o,
    ld_cancel_o,
    wb_valid_o,
    wb_fp_o,
    wb_prd_o,
    wb_data_o,
    wb_inv_o,
    dtlb_valid_o,
    dtlb_hart_o,
    dtlb_vpage_o,
    dtlb_addr_o,
    dtlb_size_o,
    dtlb_store_o,
    dtlb_rob_id_o,
    dtlb_br_mask_o,
    dtlb_status_i,
    dtlb_cause_i,
    dtlb_paddr_i,
    dans_valid_i,
    dans_hart_i,
    dans_rob_id_i,
    dans_kind_i,
    dans_cause_i,
    dans_line_i,
    dc_tg_valid_o,
    dc_tg_hart_o,
    dc_tg_rob_id_o,
    dc_tg_br_mask_o,
    dc_tg_lq_idx_o,
    dc_tg_paddr_o,
    dc_tg_size_o,
    dc_tg_unsigned_o,
    dc_tg_ra_o,
    dc_da_fwd_mask_o,
    dc_da_fwd_data_o,
    dc_da_fwd_stall_o,
    dc_lw_ok_i,
    dc_lw_hit_i,
    dc_res_valid_i,
    dc_res_status_i,
    dc_res_data_i,
    fl_valid_i,
    fl_ready_o,
    fl_lq_idx_i,
    fl_data_i,
    fl_err_i,
    fl_poison_i,
    fl_noinst_i,
    lev_valid_i,
    lev_kind_i,
    lev_hart_i,
    lev_line_i,
    dr_valid_o,
    dr_ready_i,
    dr_hart_o,
    dr_sq_idx_o,
    dr_paddr_o,
    dr_mask_o,
    dr_data_o,
    dr_done_valid_i,
    dr_done_sq_idx_i,
    io_rd_req_valid_o,
    io_rd_req_ready_i,
    io_rd_req_hart_o,
    io_rd_req_addr_o,
    io_rd_req_size_o,
    io_rd_rsp_valid_i,
    io_rd_rsp_data_i,
    io_rd_rsp_err_i,
    io_wr_req_valid_o,
    io_wr_req_ready_i,
    io_wr_req_hart_o,
    io_wr_req_addr_o,
    io_wr_req_size_o,
    io_wr_req_data_o,
    io_wr_req_strb_o,
    io_wr_rsp_valid_i,
    io_wr_rsp_hart_i,
    lk_req_valid_o,
    lk_req_ready_i,
    lk_req_hart_o,
    lk_req_kind_o,
    lk_req_paddr_o,
    lk_req_size_o,
    lk_rsp_valid_i,
    lk_rsp_data_i,
    lk_rsp_err_i,
    lk_rsp_poison_i,
    lk_rsp_resv_i,
    lk_wr_valid_o,
    lk_wr_data_o,
    lk_wr_mask_o,
    head_valid_i,
    head_id_i,
    cm_valid_i,
    cm_hart_i,
    cm_ra_i,
    cm_lq_i,
    cm_lq_idx_i,
    cm_sq_i,
    cm_sq_idx_i,
    mem_cmp_valid_o,
    mem_cmp_hart_o,
    mem_cmp_rob_id_o,
    mem_cmp_exc_o,
    mem_cmp_cause_o,
    mem_cmp_tval_o,
    mem_cmp_line_o,
    mem_cmp_inv_o,
    mem_cmp_replay_o,
    sq_lk_valid_i,
    sq_lk_idx_i,
    sq_lk_store_o,
    sq_lk_addr_o,
    sq_lk_mask_o,
    sq_lk_data_o,
    lsu_hold_req_o,
    hold_ack_i,
    dr_fill_wait_i,
    drain_done_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam NH = NUM_HARTS;
  localparam L = LSU_LANES;
  localparam P = LSU_PIPES;
  localparam CW = COMMIT_W;
  localparam USED_W = 6;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Runahead mode of each hart, from jc_ra
  input wire [NH-1:0] ra_active_i;
  input wire [NH-1:0] ra_enter_i;
  input wire [NH-1:0] ra_exit_i;
  input wire [NH-1:0] ra_blk_err_i;

  // Dispatch from jc_ren
  input wire [L-1:0] ds_valid_i;
  input wire [HART_W-1:0] ds_hart_i;
  input wire [ROB_ROW_W-1:0] ds_rob_row_i;
  input wire [L*DU_W-1:0] ds_uop_i;
  input wire [L*BR_MASK_W-1:0] ds_mask_i;
  input wire [L-1:0] ds_pdst_we_i;
  input wire [L*PREG_W-1:0] ds_pdst_i;
  input wire [L-1:0] ds_lq_i;
  input wire [L*LQ_IDX_W-1:0] ds_lq_idx_i;
  input wire [L-1:0] ds_sq_i;
  input wire [L*SQ_IDX_W-1:0] ds_sq_idx_i;

  // Offers and use, registered
  output wire [LSU_OFFER_CNT_W-1:0] lq_free_cnt_o;
  output wire [LSU_OFFERS*LQ_IDX_W-1:0] lq_free_idx_o;
  output wire [LSU_OFFER_CNT_W-1:0] sq_free_cnt_o;
  output wire [LSU_OFFERS*SQ_IDX_W-1:0] sq_free_idx_o;
  output wire [NH*USED_W-1:0] lq_used_o;
  output wire [NH*USED_W-1:0] sq_used_o;

  // Issue of P4 (loads) and P5 (loads, store addresses, store data) in EX, INV source flags
  input wire p4_valid_i;
  input wire p4_src_inv_i;
  input wire [HART_W-1:0] p4_hart_i;
  input wire [ROB_ID_W-1:0] p4_rob_id_i;
  input wire [BR_MASK_W-1:0] p4_br_mask_i;
  input wire [LQ_IDX_W-1:0] p4_lq_idx_i;
  input wire [XLEN-1:0] p4_rs1_i;
  input wire [DU_IMM_W-1:0] p4_imm_i;
  input wire p5_valid_i;
  input wire p5_src_inv_i;
  input wire [LSU_KIND_W-1:0] p5_kind_i;
  input wire [HART_W-1:0] p5_hart_i;
  input wire [ROB_ID_W-1:0] p5_rob_id_i;
  input wire [BR_MASK_W-1:0] p5_br_mask_i;
  input wire [LQ_IDX_W-1:0] p5_lq_idx_i;
  input wire [SQ_IDX_W-1:0] p5_sq_idx_i;
  input wire [XLEN-1:0] p5_rs1_i;
  input wire [DU_IMM_W-1:0] p5_imm_i;
  input wire [XLEN-1:0] p5_rs2_i;

  // Issue slots taken for replays, load cancels in LW and register writes
  output wire [P-1:0] slot_req_o;
  output wire [P-1:0] ld_cancel_o;
  output wire [P-1:0] wb_valid_o;
  output wire [P-1:0] wb_fp_o;
  output wire [P*PREG_W-1:0] wb_prd_o;
  output wire [P*XLEN-1:0] wb_data_o;
  output wire [P-1:0] wb_inv_o;

  // DTLB ports of jc_mmu and walk answers
  output wire [P-1:0] dtlb_valid_o;
  output wire [P*HART_W-1:0] dtlb_hart_o;
  output wire [P*VPAGE_W-1:0] dtlb_vpage_o;
  output wire [P*PC_W-1:0] dtlb_addr_o;
  output wire [P*SIZE_W-1:0] dtlb_size_o;
  output wire [P-1:0] dtlb_store_o;
  output wire [P*ROB_ID_W-1:0] dtlb_rob_id_o;
  output wire [P*BR_MASK_W-1:0] dtlb_br_mask_o;
  input wire [P*DST_W-1:0] dtlb_status_i;
  input wire [P*CAUSE_W-1:0] dtlb_cause_i;
  input wire [P*PADDR_W-1:0] dtlb_paddr_i;
  input wire dans_valid_i;
  input wire [HART_W-1:0] dans_hart_i;
  input wire [ROB_ID_W-1:0] dans_rob_id_i;
  input wire [ANS_W-1:0] dans_kind_i;
  input wire [CAUSE_W-1:0] dans_cause_i;
  input wire [LINE_ADDR_W-1:0] dans_line_i;

  // Load pipes of jc_dc: request in TG, forwarding in DA, early outcome in LW, result in RES
  output wire [P-1:0] dc_tg_valid_o;
  output wire [P*HART_W-1:0] dc_tg_hart_o;
  output wire [P*ROB_ID_W-1:0] dc_tg_rob_id_o;
  output wire [P*BR_MASK_W-1:0] dc_tg_br_mask_o;
  output wire [P*LQ_IDX_W-1:0] dc_tg_lq_idx_o;
  output wire [P*PADDR_W-1:0] dc_tg_paddr_o;
  output wire [P*SIZE_W-1:0] dc_tg_size_o;
  output wire [P-1:0] dc_tg_unsigned_o;
  output wire [P-1:0] dc_tg_ra_o;
  output wire [P*BYTES_W-1:0] dc_da_fwd_mask_o;
  output wire [P*XLEN-1:0] dc_da_fwd_data_o;
  output wire [P-1:0] dc_da_fwd_stall_o;
  input wire [P-1:0] dc_lw_ok_i;
  input wire [P-1:0] dc_lw_hit_i;
  input wire [P-1:0] dc_res_valid_i;
  input wire [P*DCS_W-1:0] dc_res_status_i;
  input wire [P*XLEN-1:0] dc_res_data_i;

  // Loads served by fills
  input wire fl_valid_i;
  output wire fl_ready_o;
  input wire [LQ_IDX_W-1:0] fl_lq_idx_i;
  input wire [XLEN-1:0] fl_data_i;
  input wire fl_err_i;
  input wire fl_poison_i;
  input wire fl_noinst_i;

  // Line events of jc_dc
  input wire [LEV_N-1:0] lev_valid_i;
  input wire [LEV_N-1:0] lev_kind_i;
  input wire [LEV_N*HART_W-1:0] lev_hart_i;
  input wire [LEV_N*LINE_ADDR_W-1:0] lev_line_i;

  // Store drain port of jc_dc
  output wire dr_valid_o;
  input wire [NH-1:0] dr_ready_i;
  output wire [HART_W-1:0] dr_hart_o;
  output wire [SQ_IDX_W-1:0] dr_sq_idx_o;
  output wire [GRAN_W-1:0] dr_paddr_o;
  output wire [BYTES_W-1:0] dr_mask_o;
  output wire [XLEN-1:0] dr_data_o;
  input wire dr_done_valid_i;
  input wire [SQ_IDX_W-1:0] dr_done_sq_idx_i;

  // I/O read and write channels
  output wire io_rd_req_valid_o;
  input wire io_rd_req_ready_i;
  output wire [HART_W-1:0] io_rd_req_hart_o;
  output wire [PADDR_W-1:0] io_rd_req_addr_o;
  output wire [SIZE_W-1:0] io_rd_req_size_o;
  input wire io_rd_rsp_valid_i;
  input wire [XLEN-1:0] io_rd_rsp_data_i;
  input wire io_rd_rsp_err_i;
  output wire io_wr_req_valid_o;
  input wire io_wr_req_ready_i;
  output wire [HART_W-1:0] io_wr_req_hart_o;
  output wire [PADDR_W-1:0] io_wr_req_addr_o;
  output wire [SIZE_W-1:0] io_wr_req_size_o;
  output wire [XLEN-1:0] io_wr_req_data_o;
  output wire [BYTES_W-1:0] io_wr_req_strb_o;
  input wire io_wr_rsp_valid_i;
  input wire [HART_W-1:0] io_wr_rsp_hart_i;

  // Locked read-modify-write path of jc_dc
  output wire lk_req_valid_o;
  input wire lk_req_ready_i;
  output wire [HART_W-1:0] lk_req_hart_o;
  output wire [LKK_W-1:0] lk_req_kind_o;
  output wire [PADDR_W-1:0] lk_req_paddr_o;
  output wire [SIZE_W-1:0] lk_req_size_o;
  input wire lk_rsp_valid_i;
  input wire [XLEN-1:0] lk_rsp_data_i;
  input wire lk_rsp_err_i;
  input wire lk_rsp_poison_i;
  input wire lk_rsp_resv_i;
  output wire lk_wr_valid_o;
  output wire [XLEN-1:0] lk_wr_data_o;
  output wire [BYTES_W-1:0] lk_wr_mask_o;

  // jc_rob: heads, commit, completion, trace lookup, interrupt hold and drain
  input wire [NH-1:0] head_valid_i;
  input wire [NH*ROB_ID_W-1:0] head_id_i;
  input wire [CW-1:0] cm_valid_i;
  input wire [CW*HART_W-1:0] cm_hart_i;
  input wire [CW-1:0] cm_ra_i;
  input wire [CW-1:0] cm_lq_i;
  input wire [CW*LQ_IDX_W-1:0] cm_lq_idx_i;
  input wire [CW-1:0] cm_sq_i;
  input wire [CW*SQ_IDX_W-1:0] cm_sq_idx_i;
  output wire [CMP_PORTS-1:0] mem_cmp_valid_o;
  output wire [CMP_PORTS*HART_W-1:0] mem_cmp_hart_o;
  output wire [CMP_PORTS*ROB_ID_W-1:0] mem_cmp_rob_id_o;
  output wire [CMP_PORTS-1:0] mem_cmp_exc_o;
  output wire [CMP_PORTS*CAUSE_W-1:0] mem_cmp_cause_o;
  output wire [CMP_PORTS*XLEN-1:0] mem_cmp_tval_o;
  output wire [CMP_PORTS*LINE_ADDR_W-1:0] mem_cmp_line_o;
  output wire [CMP_PORTS-1:0] mem_cmp_inv_o;
  output wire [CMP_PORTS-1:0] mem_cmp_replay_o;
  input wire [CW-1:0] sq_lk_valid_i;
  input wire [CW*SQ_IDX_W-1:0] sq_lk_idx_i;
  output wire [CW-1:0] sq_lk_store_o;
  output wire [CW*XLEN-1:0] sq_lk_addr_o;
  output wire [CW*BYTES_W-1:0] sq_lk_mask_o;
  output wire [CW*XLEN-1:0] sq_lk_data_o;
  output wire [NH-1:0] lsu_hold_req_o;
  input wire [NH-1:0] hold_ack_i;
  input wire [NH-1:0] dr_fill_wait_i;
  output wire [NH-1:0] drain_done_o;

  // ---------------------------------------------------------------- dispatch
  wire [L-1:0] lq_al;
  wire [L-1:0] sq_al;
  wire ds_ra;
  wire [L-1:0] ds_amo;
  wire [L*ROB_ID_W-1:0] ds_rob;
  wire [L*SIZE_W-1:0] ds_size;
  wire [L-1:0] ds_uns;
  wire [L-1:0] ds_box;
  wire [L-1:0] ds_rdfp;
  wire [L-1:0] ds_word;
  wire [L*OP_W-1:0] ds_op;
  wire [L*SK_W-1:0] ds_skind;
  wire [L*SSIT_W-1:0] ds_ssidx;
  wire [L*SQ_N-1:0] ds_osq;
  wire [SQ_N-1:0] sq_alloc_vec;
  wire [LSU_OFFER_CNT_W-1:0] lq_take;
  wire [LSU_OFFER_CNT_W-1:0] sq_take;
  wire [L-1:0] d1_valid;
  wire [L-1:0] d1_load;
  wire [L-1:0] d1_store;
  wire [HART_W-1:0] d1_hart;
  wire [L*SSIT_W-1:0] d1_ssidx;
  wire [L*LQ_IDX_W-1:0] d1_lq;
  wire [L*SQ_IDX_W-1:0] d1_sq;
  wire [LQ_N-1:0] lq_v;
  wire [LQ_N*HART_W-1:0] lq_hart;
  wire [SQ_N-1:0] sq_v;
  wire [SQ_N*HART_W-1:0] sq_hart;

  jc_lsu_disp #(
      .NUM_HARTS(NUM_HARTS)
  ) u_disp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .ra_active_i     (ra_active_i),
      .ds_valid_i      (ds_valid_i),
      .ds_hart_i       (ds_hart_i),
      .ds_rob_row_i    (ds_rob_row_i),
      .ds_uop_i        (ds_uop_i),
      .ds_mask_i       (ds_mask_i),
      .ds_lq_i         (ds_lq_i),
      .ds_lq_idx_i     (ds_lq_idx_i),
      .ds_sq_i         (ds_sq_i),
      .ds_sq_idx_i     (ds_sq_idx_i),
      .lq_v_i          (lq_v),
      .lq_hart_i       (lq_hart),
      .sq_v_i          (sq_v),
      .sq_hart_i       (sq_hart),
      .lq_al_o         (lq_al),
      .sq_al_o         (sq_al),
      .ds_ra_o         (ds_ra),
      .ds_amo_o        (ds_amo),
      .ds_rob_o        (ds_rob),
      .ds_size_o       (ds_size),
      .ds_uns_o        (ds_uns),
      .ds_box_o        (ds_box),
      .ds_rdfp_o       (ds_rdfp),
      .ds_word_o       (ds_word),
      .ds_op_o         (ds_op),
      .ds_skind_o      (ds_skind),
      .ds_ssidx_o      (ds_ssidx),
      .ds_osq_o        (ds_osq),
      .sq_alloc_o      (sq_alloc_vec),
      .lq_take_o       (lq_take),
      .sq_take_o       (sq_take),
      .lq_used_o       (lq_used_o),
      .sq_used_o       (sq_used_o),
      .d1_valid_o      (d1_valid),
      .d1_load_o       (d1_load),
      .d1_store_o      (d1_store),
      .d1_hart_o       (d1_hart),
      .d1_ssidx_o      (d1_ssidx),
      .d1_lq_o         (d1_lq),
      .d1_sq_o         (d1_sq)
  );

  jc_lsu_offer #(
      .N    (LQ_N),
      .IDX_W(LQ_IDX_W)
  ) u_lq_offer (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .free_i(~lq_v),
      .take_i(lq_take),
      .cnt_o (lq_free_cnt_o),
      .idx_o (lq_free_idx_o)
  );

  jc_lsu_offer #(
      .N    (SQ_N),
      .IDX_W(SQ_IDX_W)
  ) u_sq_offer (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .free_i(~sq_v),
      .take_i(sq_take),
      .cnt_o (sq_free_cnt_o),
      .idx_o (sq_free_idx_o)
  );

  // ---------------------------------------------------------------- pipe results used across the unit
  wire [P-1:0] tgw_valid;
  wire [P*LQ_IDX_W-1:0] tgw_idx;
  wire [P*TO_W-1:0] tgw_out;
  wire [P*CAUSE_W-1:0] tgw_cause;
  wire [P*XLEN-1:0] tgw_va;
  wire [P*GRAN_W-1:0] tgw_pa;
  wire [P*BYTES_W-1:0] tgw_bm;
  wire [P-1:0] tgw_fwd;
  wire [P*SQ_IDX_W-1:0] tgw_fsq;
  wire [P*WK_W-1:0] tgw_wk;
  wire [P*SQ_IDX_W-1:0] tgw_widx;
  wire [P-1:0] tgw_mark;
  wire [P-1:0] staw_valid;
  wire [P*SQ_IDX_W-1:0] staw_idx;
  wire [P*TO_W-1:0] staw_out;
  wire [P*CAUSE_W-1:0] staw_cause;
  wire [P-1:0] staw_twait;
  wire [P*HART_W-1:0] staw_hart;
  wire [P*XLEN-1:0] staw_va;
  wire [P*GRAN_W-1:0] staw_pa;
  wire [P*BYTES_W-1:0] staw_bm;
  wire [P-1:0] staw_io;
  wire [P-1:0] stdw_valid;
  wire [P-1:0] stdw_inv;
  wire [P*SQ_IDX_W-1:0] stdw_idx;
  wire [P*XLEN-1:0] stdw_data;
  wire [P-1:0] stdw_aligned;
  wire [P-1:0] resw_valid;
  wire [P*LQ_IDX_W-1:0] resw_idx;
  wire [P*RO_W-1:0] resw_out;
  wire [P-1:0] pw_claim;
  wire [P-1:0] pw_valid;
  wire [P*PREG_W-1:0] pw_prd;
  wire [P-1:0] pw_fp;
  wire [P*XLEN-1:0] pw_data;
  wire [P-1:0] pw_inv;

  // Pipe 0 carries no store micro-ops
  wire p0_store_unused = ^{staw_valid[0], staw_idx[0+:SQ_IDX_W], staw_out[0+:TO_W],
                           staw_cause[0+:CAUSE_W], staw_twait[0], staw_hart[0+:HART_W],
                           staw_va[0+:XLEN], staw_pa[0+:GRAN_W], staw_bm[0+:BYTES_W], staw_io[0],
                           stdw_valid[0], stdw_inv[0], stdw_idx[0+:SQ_IDX_W], stdw_data[0+:XLEN],
                           stdw_aligned[0]};

  // Store address of pipe 1 in TG
  wire sta_any = staw_valid[1];
  wire sta_ok = staw_valid[1] && (staw_out[TO_W+:TO_W] == TO_CACHE);
  wire [HART_W-1:0] sta_hart = staw_hart[HART_W+:HART_W];
  wire [SQ_IDX_W-1:0] sta_idx = staw_idx[SQ_IDX_W+:SQ_IDX_W];
  wire [GRAN_W-1:0] sta_pa = staw_pa[GRAN_W+:GRAN_W];
  wire [BYTES_W-1:0] sta_bm = staw_bm[BYTES_W+:BYTES_W];

  // ---------------------------------------------------------------- queues
  wire [LQ_N*ROB_ID_W-1:0] lq_rob;
  wire [LQ_N*PREG_W-1:0] lq_prd;
  wire [LQ_N-1:0] lq_we;
  wire [LQ_N*GRAN_W-1:0] lq_pa;
  wire [LQ_N*BR_MASK_W-1:0] lq_mask;
  wire [LQ_N-1:0] lq_kill;
  wire [LQ_N-1:0] lq_rdfp;
  wire [LQ_N-1:0] lq_box;
  wire [LQ_N*SIZE_W-1:0] lq_size;
  wire [LQ_N-1:0] lq_uns;
  wire [LQ_N*SQ_N-1:0] lq_osq;
  wire [LQ_N-1:0] lq_ssdv;
  wire [LQ_N*SQ_IDX_W-1:0] lq_ssd;
  wire [LQ_N*XLEN-1:0] lq_va;
  wire [LQ_N*LS_W-1:0] lq_st;
  wire [LQ_N-1:0] lq_cpend;
  wire [LQ_N-1:0] lq_cexc;
  wire [LQ_N*CAUSE_W-1:0] lq_ccause;
  wire [LQ_N-1:0] lq_cinv;
  wire [LQ_N-1:0] lq_mark;
  wire [LQ_N-1:0] lq_wpend;
  wire [LQ_N-1:0] lq_blk_err;
  wire [LQ_N-1:0] lq_rp_cand;
  wire [LQ_N-1:0] lq_io_cand;
  wire [NH-1:0] mk_valid;
  wire [NH*LQ_IDX_W-1:0] mk_idx;
  wire tr_valid;
  wire [SSIT_W-1:0] tr_load;
  wire [SQ_IDX_W-1:0] tr_sq;
  wire [SQ_N*ROB_ID_W-1:0] sq_rob;
  wire [SQ_N*BR_MASK_W-1:0] sq_mask;
  wire [SQ_N*SK_W-1:0] sq_kind;
  wire [SQ_N*OP_W-1:0] sq_aop;
  wire [SQ_N-1:0] sq_word;
  wire [SQ_N*SIZE_W-1:0] sq_size;
  wire [SQ_N*LQ_IDX_W-1:0] sq_lqi;
  wire [SQ_N*SSIT_W-1:0] sq_ssidx;
  wire [SQ_N-1:0] sq_av;
  wire [SQ_N-1:0] sq_dv;
  wire [SQ_N*GRAN_W-1:0] sq_pa;
  wire [SQ_N*BYTES_W-1:0] sq_bm;
  wire [SQ_N-1:0] sq_io;
  wire [SQ_N*XLEN-1:0] sq_va;
  wire [SQ_N*XLEN-1:0] sq_data;
  wire [SQ_N*SQ_N-1:0] sq_old;
  wire [SQ_N-1:0] sq_atom;
  wire [SQ_N-1:0] sq_cpend;
  wire [SQ_N-1:0] sq_cexc;
  wire [SQ_N*CAUSE_W-1:0] sq_ccause;
  wire [SQ_N-1:0] sq_cinv;
  wire [SQ_N-1:0] sq_kill;
  wire [SQ_N-1:0] sq_rp_cand;
  wire [SQ_N-1:0] sq_at_cand;
  wire [NH*SQ_N-1:0] dr_cand;
  wire [NH-1:0] io_free;
  wire [NH-1:0] io_out;
  wire [NH-1:0] sq_drain_done;

  // Picks and clears
  wire [LQ_N-1:0] lq_rp_take;
  wire [SQ_N-1:0] sq_rp_take;
  wire [LQ_N-1:0] lq_cmp_clr;
  wire [SQ_N-1:0] sq_cmp_clr;
  wire [LQ_N-1:0] mk_clr;
  wire [LQ_N-1:0] wp_clr;
  wire [LQ_N-1:0] lq_cm_free;
  wire [SQ_N-1:0] sq_cm_commit;
  wire [SQ_N-1:0] sq_cm_free;
  wire [SQ_N-1:0] dr_stage;
  wire [SQ_N-1:0] dr_sent;
  wire [SQ_N-1:0] dr_free;
  wire fl_take = fl_valid_i && fl_ready_o;

  // Head engine results
  wire hd_lq_done;
  wire [LQ_IDX_W-1:0] hd_lq_idx;
  wire hd_sq_done;
  wire [SQ_IDX_W-1:0] hd_sq_idx;
  wire hd_exc;
  wire [CAUSE_W-1:0] hd_cause;
  wire [XLEN-1:0] hd_data;
  wire hd_scok;

  wire [L-1:0] ssd_valid;
  wire [L*LQ_IDX_W-1:0] ssd_lq;
  wire [L*SQ_IDX_W-1:0] ssd_sq;

  // Train the store-set predictor with the store of the checked store address
  wire [32*(HART_W)-1:0] sq_hart_pad = {{(8 * (HART_W)) {1'b0}}, sq_hart};
  wire [32*(SSIT_W)-1:0] sq_ssidx_pad = {{(8 * (SSIT_W)) {1'b0}}, sq_ssidx};

  jc_lsu_ssp #(
      .NUM_HARTS(NUM_HARTS)
  ) u_ssp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ds_valid_i (d1_valid),
      .ds_load_i  (d1_load),
      .ds_store_i (d1_store),
      .ds_hart_i  (d1_hart),
      .ds_ssidx_i (d1_ssidx),
      .ds_lq_i    (d1_lq),
      .ds_sq_i    (d1_sq),
      .tr_valid_i (tr_valid),
      .tr_hart_i  (sq_hart_pad[tr_sq*HART_W+:HART_W]),
      .tr_load_i  (tr_load),
      .tr_store_i (sq_ssidx_pad[tr_sq*SSIT_W+:SSIT_W]),
      .ssd_valid_o(ssd_valid),
      .ssd_lq_o   (ssd_lq),
      .ssd_sq_o   (ssd_sq)
  );

  // Mark the LQ entry of every atomic whose SQ half completed with an exception, so that
  // runahead entry does not finish it again with an INV write
  reg [LQ_N-1:0] lq_atom_exc;
  integer ae;
  always @* begin
    lq_atom_exc = {LQ_N{1'b0}};
    for (ae = 0; ae < SQ_N; ae = ae + 1) begin
      if (sq_v[ae] && sq_atom[ae] && sq_cexc[ae]) begin
        lq_atom_exc[sq_lqi[ae*LQ_IDX_W+:LQ_IDX_W]] = 1'b1;
      end
    end
  end

  jc_lsu_lq #(
      .NUM_HARTS(NUM_HARTS)
  ) u_lq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .ra_active_i     (ra_active_i),
      .ra_enter_i      (ra_enter_i),
      .ra_exit_i       (ra_exit_i),
      .ra_blk_err_i    (ra_blk_err_i),
      .head_valid_i    (head_valid_i),
      .head_id_i       (head_id_i),
      .al_valid_i      (lq_al),
      .al_idx_i        (ds_lq_idx_i),
      .al_hart_i       (ds_hart_i),
      .al_rob_i        (ds_rob),
      .al_mask_i       (ds_mask_i),
      .al_prd_i        (ds_pdst_i),
      .al_we_i         (ds_pdst_we_i),
      .al_rdfp_i       (ds_rdfp),
      .al_size_i       (ds_size),
      .al_uns_i        (ds_uns),
      .al_box_i        (ds_box),
      .al_amo_i        (ds_amo),
      .al_ssidx_i      (ds_ssidx),
      .al_osq_i        (ds_osq),
      .al_ra_i         (ds_ra),
      .sq_alloc_i      (sq_alloc_vec),
      .ssd_valid_i     (ssd_valid),
      .ssd_lq_i        (ssd_lq),
      .ssd_sq_i        (ssd_sq),
      .tg_valid_i      (tgw_valid),
      .tg_idx_i        (tgw_idx),
      .tg_out_i        (tgw_out),
      .tg_cause_i      (tgw_cause),
      .tg_va_i         (tgw_va),
      .tg_pa_i         (tgw_pa),
      .tg_bm_i         (tgw_bm),
      .tg_fwd_i        (tgw_fwd),
      .tg_fsq_i        (tgw_fsq),
      .tg_wk_i         (tgw_wk),
      .tg_widx_i       (tgw_widx),
      .tg_mark_i       (tgw_mark),
      .res_valid_i     (resw_valid),
      .res_idx_i       (resw_idx),
      .res_out_i       (resw_out),
      .sta_valid_i     (sta_ok),
      .sta_sq_i        (sta_idx),
      .sta_pa_i        (sta_pa),
      .sta_bm_i        (sta_bm),
      .sq_old_i        (sq_old),
      .lev_valid_i     (lev_valid_i),
      .lev_kind_i      (lev_kind_i),
      .lev_hart_i      (lev_hart_i),
      .lev_line_i      (lev_line_i),
      .dans_valid_i    (dans_valid_i),
      .dans_hart_i     (dans_hart_i),
      .dans_rob_i      (dans_rob_id_i),
      .dans_kind_i     (dans_kind_i),
      .dans_cause_i    (dans_cause_i),
      .dans_line_i     (dans_line_i),
      .fl_take_i       (fl_take),
      .fl_idx_i        (fl_lq_idx_i),
      .fl_err_i        (fl_err_i),
      .fl_poison_i     (fl_poison_i),
      .fl_noinst_i     (fl_noinst_i),
      .en_done_i       (hd_lq_done),
      .en_idx_i        (hd_lq_idx),
      .en_exc_i        (hd_exc),
      .en_cause_i      (hd_cause),
      .rp_take_i       (lq_rp_take),
      .cmp_clr_i       (lq_cmp_clr),
      .wp_clr_i        (wp_clr),
      .mk_clr_i        (mk_clr),
      .cm_free_i       (lq_cm_free),
      .sq_v_i          (sq_v),
      .sq_av_i         (sq_av),
      .sq_dv_i         (sq_dv),
      .sq_atom_i       (sq_atom),
      .atom_exc_i      (lq_atom_exc),
      .v_o             (lq_v),
      .hart_o          (lq_hart),
      .rob_o           (lq_rob),
      .prd_o           (lq_prd),
      .we_o            (lq_we),
      .pa_o            (lq_pa),
      .mask_o          (lq_mask),
      .kill_o          (lq_kill),
      .rdfp_o          (lq_rdfp),
      .box_o           (lq_box),
      .size_o          (lq_size),
      .uns_o           (lq_uns),
      .osq_o           (lq_osq),
      .ssdv_o          (lq_ssdv),
      .ssd_o           (lq_ssd),
      .va_o            (lq_va),
      .st_o            (lq_st),
      .cpend_o         (lq_cpend),
      .cexc_o          (lq_cexc),
      .ccause_o        (lq_ccause),
      .cinv_o          (lq_cinv),
      .mark_o          (lq_mark),
      .wpend_o         (lq_wpend),
      .blk_err_o       (lq_blk_err),
      .rp_cand_o       (lq_rp_cand),
      .io_cand_o       (lq_io_cand),
      .mk_valid_o      (mk_valid),
      .mk_idx_o        (mk_idx),
      .tr_valid_o      (tr_valid),
      .tr_ssidx_o      (tr_load),
      .tr_sq_o         (tr_sq)
  );

  jc_lsu_sq #(
      .NUM_HARTS(NUM_HARTS)
  ) u_sq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .ra_active_i     (ra_active_i),
      .head_valid_i    (head_valid_i),
      .head_id_i       (head_id_i),
      .al_valid_i      (sq_al),
      .al_idx_i        (ds_sq_idx_i),
      .al_hart_i       (ds_hart_i),
      .al_rob_i        (ds_rob),
      .al_mask_i       (ds_mask_i),
      .al_kind_i       (ds_skind),
      .al_aop_i        (ds_op),
      .al_word_i       (ds_word),
      .al_size_i       (ds_size),
      .al_lqi_i        (ds_lq_idx_i),
      .al_ssidx_i      (ds_ssidx),
      .sta_valid_i     (staw_valid[1]),
      .sta_idx_i       (sta_idx),
      .sta_out_i       (staw_out[TO_W+:TO_W]),
      .sta_cause_i     (staw_cause[CAUSE_W+:CAUSE_W]),
      .sta_twait_i     (staw_twait[1]),
      .sta_va_i        (staw_va[XLEN+:XLEN]),
      .sta_pa_i        (sta_pa),
      .sta_bm_i        (sta_bm),
      .sta_io_i        (staw_io[1]),
      .std_valid_i     (stdw_valid[1]),
      .std_inv_i       (stdw_inv[1]),
      .std_idx_i       (stdw_idx[SQ_IDX_W+:SQ_IDX_W]),
      .std_data_i      (stdw_data[XLEN+:XLEN]),
      .std_aligned_i   (stdw_aligned[1]),
      .dans_valid_i    (dans_valid_i),
      .dans_hart_i     (dans_hart_i),
      .dans_rob_i      (dans_rob_id_i),
      .dans_kind_i     (dans_kind_i),
      .dans_cause_i    (dans_cause_i),
      .dans_line_i     (dans_line_i),
      .en_done_i       (hd_sq_done),
      .en_idx_i        (hd_sq_idx),
      .en_exc_i        (hd_exc),
      .en_cause_i      (hd_cause),
      .en_data_i       (hd_data),
      .en_scok_i       (hd_scok),
      .rp_take_i       (sq_rp_take),
      .cmp_clr_i       (sq_cmp_clr),
      .cm_commit_i     (sq_cm_commit),
      .cm_free_i       (sq_cm_free),
      .dr_stage_i      (dr_stage),
      .dr_sent_i       (dr_sent),
      .dr_free_i       (dr_free),
      .io_out_i        (io_out),
      .lk_valid_i      (sq_lk_valid_i),
      .lk_idx_i        (sq_lk_idx_i),
      .lk_store_o      (sq_lk_store_o),
      .lk_addr_o       (sq_lk_addr_o),
      .lk_mask_o       (sq_lk_mask_o),
      .lk_data_o       (sq_lk_data_o),
      .v_o             (sq_v),
      .hart_o          (sq_hart),
      .rob_o           (sq_rob),
      .mask_o          (sq_mask),
      .kind_o          (sq_kind),
      .aop_o           (sq_aop),
      .word_o          (sq_word),
      .size_o          (sq_size),
      .lqi_o           (sq_lqi),
      .ssidx_o         (sq_ssidx),
      .av_o            (sq_av),
      .dv_o            (sq_dv),
      .pa_o            (sq_pa),
      .bm_o            (sq_bm),
      .io_o            (sq_io),
      .va_o            (sq_va),
      .data_o          (sq_data),
      .old_o           (sq_old),
      .atom_o          (sq_atom),
      .cpend_o         (sq_cpend),
      .cexc_o          (sq_cexc),
      .ccause_o        (sq_ccause),
      .cinv_o          (sq_cinv),
      .rp_cand_o       (sq_rp_cand),
      .at_cand_o       (sq_at_cand),
      .dr_cand_o       (dr_cand),
      .io_free_o       (io_free),
      .drain_done_o    (sq_drain_done),
      .kill_o          (sq_kill)
  );

  // Hold a fence while a merged store of the hart still waits for its line in jc_dc
  assign drain_done_o = sq_drain_done & ~dr_fill_wait_i;

  // ---------------------------------------------------------------- replays
  // An entry leaves by a kill or by commit; a pick made in that cycle is dropped
  wire [LQ_N-1:0] lq_gone = lq_kill | lq_cm_free;
  wire [SQ_N-1:0] sq_gone = sq_kill | sq_cm_free;

  wire [P-1:0] in_valid;
  wire [P*LSU_KIND_W-1:0] in_kind;
  wire [P*HART_W-1:0] in_hart;
  wire [P*ROB_ID_W-1:0] in_rob;
  wire [P*BR_MASK_W-1:0] in_mask;
  wire [P*XLEN-1:0] in_va;
  wire [P*LQ_IDX_W-1:0] in_lq;
  wire [SQ_IDX_W-1:0] in_sq;

  jc_lsu_rpl #(
      .NUM_HARTS(NUM_HARTS)
  ) u_rpl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lq_rp_cand_i(lq_rp_cand),
      .sq_rp_cand_i(sq_rp_cand),
      .lq_kill_i   (lq_gone),
      .sq_kill_i   (sq_gone),
      .lq_v_i      (lq_v),
      .lq_hart_i   (lq_hart),
      .lq_rob_i    (lq_rob),
      .lq_mask_i   (lq_mask),
      .lq_va_i     (lq_va),
      .sq_v_i      (sq_v),
      .sq_hart_i   (sq_hart),
      .sq_rob_i    (sq_rob),
      .sq_mask_i   (sq_mask),
      .sq_va_i     (sq_va),
      .lq_rp_take_o(lq_rp_take),
      .sq_rp_take_o(sq_rp_take),
      .slot_req_o  (slot_req_o),
      .in_valid_o  (in_valid),
      .in_kind_o   (in_kind),
      .in_hart_o   (in_hart),
      .in_rob_o    (in_rob),
      .in_mask_o   (in_mask),
      .in_va_o     (in_va),
      .in_lq_o     (in_lq),
      .in_sq_o     (in_sq)
  );

  // ---------------------------------------------------------------- pipes
  wire [P*RAC_IDX_W-1:0] rac_idx;
  wire [P-1:0] rac_valid;
  wire [P*HART_W-1:0] rac_hart;
  wire [P*BYTES_W-1:0] rac_bv;
  wire [P*BYTES_W-1:0] rac_binv;
  wire [P*XLEN-1:0] rac_data;
  wire [P*RAC_TAG_W-1:0] rac_tag;

  // Runahead cache writes of this cycle and of the cycle before, for the pipes in TG
  wire [CW-1:0] rw_valid;
  wire [CW*HART_W-1:0] rw_hart;
  wire [CW*GRAN_W-1:0] rw_pa;
  wire [CW*BYTES_W-1:0] rw_bm;
  wire [CW-1:0] rw_inv;
  wire [CW*XLEN-1:0] rw_data;
  wire [CW-1:0] rw_live;
  reg [CW-1:0] rw_prev_valid_q;
  reg [CW*HART_W-1:0] rw_prev_hart_q;
  reg [CW*GRAN_W-1:0] rw_prev_pa_q;
  reg [CW*BYTES_W-1:0] rw_prev_bm_q;
  reg [CW-1:0] rw_prev_inv_q;
  reg [CW*XLEN-1:0] rw_prev_data_q;

  // A pseudo-retirement that reaches the array after its hart's exit would outlive the clear
  wire [MAX_HARTS-1:0] rw_active_all = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, ra_active_i};
  genvar rl;
  generate
    for (rl = 0; rl < CW; rl = rl + 1) begin : g_rw_live
      assign rw_live[rl] = rw_valid[rl] && rw_active_all[rw_hart[rl*HART_W+:HART_W]];
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rw_prev_valid_q <= {CW{1'b0}};
    end else begin
      rw_prev_valid_q <= rw_live;
    end
  end

  always @(posedge clk_i) begin
    rw_prev_hart_q <= rw_hart;
    rw_prev_pa_q   <= rw_pa;
    rw_prev_bm_q   <= rw_bm;
    rw_prev_inv_q  <= rw_inv;
    rw_prev_data_q <= rw_data;
  end

  wire [P-1:0] is_valid = {p5_valid_i, p4_valid_i};
  wire [P-1:0] is_inv = {p5_src_inv_i, p4_src_inv_i};
  wire [P*LSU_KIND_W-1:0] is_kind = {p5_kind_i, LK_LOAD};
  wire [P*HART_W-1:0] is_hart = {p5_hart_i, p4_hart_i};
  wire [P*ROB_ID_W-1:0] is_rob = {p5_rob_id_i, p4_rob_id_i};
  wire [P*BR_MASK_W-1:0] is_mask = {p5_br_mask_i, p4_br_mask_i};
  wire [P*LQ_IDX_W-1:0] is_lq = {p5_lq_idx_i, p4_lq_idx_i};
  wire [P*SQ_IDX_W-1:0] is_sq = {p5_sq_idx_i, {SQ_IDX_W{1'b0}}};
  wire [P*XLEN-1:0] is_rs1 = {p5_rs1_i, p4_rs1_i};
  wire [P*DU_IMM_W-1:0] is_imm = {p5_imm_i, p4_imm_i};
  wire [P*XLEN-1:0] is_rs2 = {p5_rs2_i, {XLEN{1'b0}}};

  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_pipe
      jc_lsu_pipe #(
          .NUM_HARTS(NUM_HARTS),
          .PIPE     (g)
      ) u_pipe (
          .clk_i            (clk_i),
          .rst_ni           (rst_ni),
          .brk_valid_i      (brk_valid_i),
          .brk_mispredict_i (brk_mispredict_i),
          .brk_tag_i        (brk_tag_i),
          .flush_valid_i    (flush_valid_i),
          .flush_hart_i     (flush_hart_i),
          .ra_active_i      (ra_active_i),
          .is_valid_i       (is_valid[g]),
          .is_inv_i         (is_inv[g]),
          .is_kind_i        (is_kind[g*LSU_KIND_W+:LSU_KIND_W]),
          .is_hart_i        (is_hart[g*HART_W+:HART_W]),
          .is_rob_i         (is_rob[g*ROB_ID_W+:ROB_ID_W]),
          .is_mask_i        (is_mask[g*BR_MASK_W+:BR_MASK_W]),
          .is_lq_i          (is_lq[g*LQ_IDX_W+:LQ_IDX_W]),
          .is_sq_i          (is_sq[g*SQ_IDX_W+:SQ_IDX_W]),
          .is_rs1_i         (is_rs1[g*XLEN+:XLEN]),
          .is_imm_i         (is_imm[g*DU_IMM_W+:DU_IMM_W]),
          .is_rs2_i         (is_rs2[g*XLEN+:XLEN]),
          .in_valid_i       (in_valid[g]),
          .in_kind_i        (in_kind[g*LSU_KIND_W+:LSU_KIND_W]),
          .in_lq_i          (in_lq[g*LQ_IDX_W+:LQ_IDX_W]),
          .in_sq_i          (in_sq),
          .in_hart_i        (in_hart[g*HART_W+:HART_W]),
          .in_rob_i         (in_rob[g*ROB_ID_W+:ROB_ID_W]),
          .in_mask_i        (in_mask[g*BR_MASK_W+:BR_MASK_W]),
          .in_va_i          (in_va[g*XLEN+:XLEN]),
          .lq_size_i        (lq_size),
          .lq_uns_i         (lq_uns),
          .lq_osq_i         (lq_osq),
          .lq_ssdv_i        (lq_ssdv),
          .lq_ssd_i         (lq_ssd),
          .lq_prd_i         (lq_prd),
          .lq_rdfp_i        (lq_rdfp),
          .lq_box_i         (lq_box & lq_we),
          .lq_blk_err_i     (lq_blk_err),
          .sq_v_i           (sq_v),
          .sq_av_i          (sq_av),
          .sq_dv_i          (sq_dv),
          .sq_pa_i          (sq_pa),
          .sq_bm_i          (sq_bm),
          .sq_data_i        (sq_data),
          .sq_old_i         (sq_old),
          .sq_atom_i        (sq_atom),
          .sq_kind_i        (sq_kind),
          .sq_size_i        (sq_size),
          .sq_va_i          (sq_va),
          .sta_any_i        (sta_any),
          .sta_ok_i         (sta_ok),
          .sta_hart_i       (sta_hart),
          .sta_idx_i        (sta_idx),
          .sta_pa_i         (sta_pa),
          .sta_bm_i         (sta_bm),
          .sta_off_i        (staw_va[XLEN+:3]),
          .rac_idx_o        (rac_idx[g*RAC_IDX_W+:RAC_IDX_W]),
          .rac_valid_i      (rac_valid[g]),
          .rac_hart_i       (rac_hart[g*HART_W+:HART_W]),
          .rw_valid_i       ({rw_live, rw_prev_valid_q}),
          .rw_hart_i        ({rw_hart, rw_prev_hart_q}),
          .rw_pa_i          ({rw_pa, rw_prev_pa_q}),
          .rw_bm_i          ({rw_bm, rw_prev_bm_q}),
          .rw_inv_i         ({rw_inv, rw_prev_inv_q}),
          .rw_data_i        ({rw_data, rw_prev_data_q}),
          .rac_bv_i         (rac_bv[g*BYTES_W+:BYTES_W]),
          .rac_binv_i       (rac_binv[g*BYTES_W+:BYTES_W]),
          .rac_data_i       (rac_data[g*XLEN+:XLEN]),
          .rac_tag_i        (rac_tag[g*RAC_TAG_W+:RAC_TAG_W]),
          .lev_valid_i      (lev_valid_i),
          .lev_kind_i       (lev_kind_i),
          .lev_hart_i       (lev_hart_i),
          .lev_line_i       (lev_line_i),
          .dtlb_valid_o     (dtlb_valid_o[g]),
          .dtlb_hart_o      (dtlb_hart_o[g*HART_W+:HART_W]),
          .dtlb_vpage_o     (dtlb_vpage_o[g*VPAGE_W+:VPAGE_W]),
          .dtlb_addr_o      (dtlb_addr_o[g*PC_W+:PC_W]),
          .dtlb_size_o      (dtlb_size_o[g*SIZE_W+:SIZE_W]),
          .dtlb_store_o     (dtlb_store_o[g]),
          .dtlb_rob_id_o    (dtlb_rob_id_o[g*ROB_ID_W+:ROB_ID_W]),
          .dtlb_br_mask_o   (dtlb_br_mask_o[g*BR_MASK_W+:BR_MASK_W]),
          .dtlb_status_i    (dtlb_status_i[g*DST_W+:DST_W]),
          .dtlb_cause_i     (dtlb_cause_i[g*CAUSE_W+:CAUSE_W]),
          .dtlb_paddr_i     (dtlb_paddr_i[g*PADDR_W+:PADDR_W]),
          .dc_tg_valid_o    (dc_tg_valid_o[g]),
          .dc_tg_hart_o     (dc_tg_hart_o[g*HART_W+:HART_W]),
          .dc_tg_rob_id_o   (dc_tg_rob_id_o[g*ROB_ID_W+:ROB_ID_W]),
          .dc_tg_br_mask_o  (dc_tg_br_mask_o[g*BR_MASK_W+:BR_MASK_W]),
          .dc_tg_lq_idx_o   (dc_tg_lq_idx_o[g*LQ_IDX_W+:LQ_IDX_W]),
          .dc_tg_paddr_o    (dc_tg_paddr_o[g*PADDR_W+:PADDR_W]),
          .dc_tg_size_o     (dc_tg_size_o[g*SIZE_W+:SIZE_W]),
          .dc_tg_unsigned_o (dc_tg_unsigned_o[g]),
          .dc_tg_ra_o       (dc_tg_ra_o[g]),
          .dc_da_fwd_mask_o (dc_da_fwd_mask_o[g*BYTES_W+:BYTES_W]),
          .dc_da_fwd_data_o (dc_da_fwd_data_o[g*XLEN+:XLEN]),
          .dc_da_fwd_stall_o(dc_da_fwd_stall_o[g]),
          .dc_lw_ok_i       (dc_lw_ok_i[g]),
          .dc_lw_hit_i      (dc_lw_hit_i[g]),
          .dc_res_valid_i   (dc_res_valid_i[g]),
          .dc_res_status_i  (dc_res_status_i[g*DCS_W+:DCS_W]),
          .dc_res_data_i    (dc_res_data_i[g*XLEN+:XLEN]),
          .tgw_valid_o      (tgw_valid[g]),
          .tgw_idx_o        (tgw_idx[g*LQ_IDX_W+:LQ_IDX_W]),
          .tgw_out_o        (tgw_out[g*TO_W+:TO_W]),
          .tgw_cause_o      (tgw_cause[g*CAUSE_W+:CAUSE_W]),
          .tgw_va_o         (tgw_va[g*XLEN+:XLEN]),
          .tgw_pa_o         (tgw_pa[g*GRAN_W+:GRAN_W]),
          .tgw_bm_o         (tgw_bm[g*BYTES_W+:BYTES_W]),
          .tgw_fwd_o        (tgw_fwd[g]),
          .tgw_fsq_o        (tgw_fsq[g*SQ_IDX_W+:SQ_IDX_W]),
          .tgw_wk_o         (tgw_wk[g*WK_W+:WK_W]),
          .tgw_widx_o       (tgw_widx[g*SQ_IDX_W+:SQ_IDX_W]),
          .tgw_mark_o       (tgw_mark[g]),
          .staw_valid_o     (staw_valid[g]),
          .staw_idx_o       (staw_idx[g*SQ_IDX_W+:SQ_IDX_W]),
          .staw_out_o       (staw_out[g*TO_W+:TO_W]),
          .staw_cause_o     (staw_cause[g*CAUSE_W+:CAUSE_W]),
          .staw_twait_o     (staw_twait[g]),
          .staw_hart_o      (staw_hart[g*HART_W+:HART_W]),
          .staw_va_o        (staw_va[g*XLEN+:XLEN]),
          .staw_pa_o        (staw_pa[g*GRAN_W+:GRAN_W]),
          .staw_bm_o        (staw_bm[g*BYTES_W+:BYTES_W]),
          .staw_io_o        (staw_io[g]),
          .stdw_valid_o     (stdw_valid[g]),
          .stdw_inv_o       (stdw_inv[g]),
          .stdw_idx_o       (stdw_idx[g*SQ_IDX_W+:SQ_IDX_W]),
          .stdw_data_o      (stdw_data[g*XLEN+:XLEN]),
          .stdw_aligned_o   (stdw_aligned[g]),
          .resw_valid_o     (resw_valid[g]),
          .resw_idx_o       (resw_idx[g*LQ_IDX_W+:LQ_IDX_W]),
          .resw_out_o       (resw_out[g*RO_W+:RO_W]),
          .wb_claim_o       (pw_claim[g]),
          .wb_valid_o       (pw_valid[g]),
          .wb_prd_o         (pw_prd[g*PREG_W+:PREG_W]),
          .wb_fp_o          (pw_fp[g]),
          .wb_data_o        (pw_data[g*XLEN+:XLEN]),
          .wb_inv_o         (pw_inv[g]),
          .cancel_o         (ld_cancel_o[g])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- commit and runahead cache
  jc_lsu_cm #(
      .NUM_HARTS(NUM_HARTS)
  ) u_cm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cm_valid_i (cm_valid_i),
      .cm_hart_i  (cm_hart_i),
      .cm_ra_i    (cm_ra_i),
      .cm_lq_i    (cm_lq_i),
      .cm_lq_idx_i(cm_lq_idx_i),
      .cm_sq_i    (cm_sq_i),
      .cm_sq_idx_i(cm_sq_idx_i),
      .sq_v_i     (sq_v),
      .sq_av_i    (sq_av),
      .sq_dv_i    (sq_dv),
      .sq_atom_i  (sq_atom),
      .sq_io_i    (sq_io),
      .sq_pa_i    (sq_pa),
      .sq_bm_i    (sq_bm),
      .sq_data_i  (sq_data),
      .lq_free_o  (lq_cm_free),
      .sq_commit_o(sq_cm_commit),
      .sq_free_o  (sq_cm_free),
      .rw_valid_o (rw_valid),
      .rw_hart_o  (rw_hart),
      .rw_pa_o    (rw_pa),
      .rw_bm_o    (rw_bm),
      .rw_inv_o   (rw_inv),
      .rw_data_o  (rw_data)
  );

  jc_lsu_rac #(
      .NUM_HARTS(NUM_HARTS)
  ) u_rac (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rd_idx_i  (rac_idx),
      .rd_valid_o(rac_valid),
      .rd_hart_o (rac_hart),
      .rd_bv_o   (rac_bv),
      .rd_binv_o (rac_binv),
      .rd_data_o (rac_data),
      .rd_tag_o  (rac_tag),
      .wr_valid_i(rw_live),
      .wr_hart_i (rw_hart),
      .wr_pa_i   (rw_pa),
      .wr_bm_i   (rw_bm),
      .wr_inv_i  (rw_inv),
      .wr_data_i (rw_data),
      .clear_i   (ra_exit_i)
  );

  // ---------------------------------------------------------------- head, drain, completion
  wire hq_valid;
  wire hq_kill;
  wire [PREG_W-1:0] hq_prd;
  wire hq_fp;
  wire [XLEN-1:0] hq_data;
  wire hq_take;

  // Hold an I/O load at the head while an older I/O store of its hart is in the SQ, because
  // jc_rob shows the load as head before the commit of that store arrives
  reg [LQ_N-1:0] lq_io_ready;
  integer io_e;
  integer io_s;
  always @* begin
    for (io_e = 0; io_e < LQ_N; io_e = io_e + 1) begin
      lq_io_ready[io_e] = 1'b1;
      for (io_s = 0; io_s < SQ_N; io_s = io_s + 1) begin
        if (lq_osq[io_e*SQ_N+io_s] && sq_v[io_s] && sq_io[io_s] &&
            (sq_hart[io_s*HART_W+:HART_W] == lq_hart[io_e*HART_W+:HART_W])) begin
          lq_io_ready[io_e] = 1'b0;
        end
      end
    end
  end

  jc_lsu_head #(
      .NUM_HARTS(NUM_HARTS)
  ) u_head (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .brk_valid_i      (brk_valid_i),
      .brk_mispredict_i (brk_mispredict_i),
      .brk_tag_i        (brk_tag_i),
      .flush_valid_i    (flush_valid_i),
      .flush_hart_i     (flush_hart_i),
      .io_cand_i        (lq_io_cand & lq_io_ready),
      .at_cand_i        (sq_at_cand),
      .lq_kill_i        (lq_gone),
      .sq_kill_i        (sq_gone),
      .io_free_i        (io_free),
      .io_out_i         (io_out),
      .drain_done_i     (drain_done_o),
      .lq_hart_i        (lq_hart),
      .lq_mask_i        (lq_mask),
      .lq_va_i          (lq_va),
      .lq_pa_i          (lq_pa),
      .lq_size_i        (lq_size),
      .lq_uns_i         (lq_uns),
      .lq_box_i         (lq_box),
      .lq_prd_i         (lq_prd),
      .lq_rdfp_i        (lq_rdfp),
      .lq_we_i          (lq_we),
      .sq_hart_i        (sq_hart),
      .sq_mask_i        (sq_mask),
      .sq_kind_i        (sq_kind),
      .sq_aop_i         (sq_aop),
      .sq_word_i        (sq_word),
      .sq_size_i        (sq_size),
      .sq_va_i          (sq_va),
      .sq_pa_i          (sq_pa),
      .sq_bm_i          (sq_bm),
      .sq_data_i        (sq_data),
      .sq_lqi_i         (sq_lqi),
      .hold_req_o       (lsu_hold_req_o),
      .hold_ack_i       (hold_ack_i),
      .io_rd_req_valid_o(io_rd_req_valid_o),
      .io_rd_req_ready_i(io_rd_req_ready_i),
      .io_rd_req_hart_o (io_rd_req_hart_o),
      .io_rd_req_addr_o (io_rd_req_addr_o),
      .io_rd_req_size_o (io_rd_req_size_o),
      .io_rd_rsp_valid_i(io_rd_rsp_valid_i),
      .io_rd_rsp_data_i (io_rd_rsp_data_i),
      .io_rd_rsp_err_i  (io_rd_rsp_err_i),
      .lk_req_valid_o   (lk_req_valid_o),
      .lk_req_ready_i   (lk_req_ready_i),
      .lk_req_hart_o    (lk_req_hart_o),
      .lk_req_kind_o    (lk_req_kind_o),
      .lk_req_paddr_o   (lk_req_paddr_o),
      .lk_req_size_o    (lk_req_size_o),
      .lk_rsp_valid_i   (lk_rsp_valid_i),
      .lk_rsp_data_i    (lk_rsp_data_i),
      .lk_rsp_err_i     (lk_rsp_err_i),
      .lk_rsp_poison_i  (lk_rsp_poison_i),
      .lk_rsp_resv_i    (lk_rsp_resv_i),
      .lk_wr_valid_o    (lk_wr_valid_o),
      .lk_wr_data_o     (lk_wr_data_o),
      .lk_wr_mask_o     (lk_wr_mask_o),
      .wbq_valid_o      (hq_valid),
      .wbq_kill_o       (hq_kill),
      .wbq_prd_o        (hq_prd),
      .wbq_fp_o         (hq_fp),
      .wbq_data_o       (hq_data),
      .wbq_take_i       (hq_take),
      .lqd_valid_o      (hd_lq_done),
      .lqd_idx_o        (hd_lq_idx),
      .sqd_valid_o      (hd_sq_done),
      .sqd_idx_o        (hd_sq_idx),
      .hd_exc_o         (hd_exc),
      .hd_cause_o       (hd_cause),
      .hd_data_o        (hd_data),
      .hd_scok_o        (hd_scok)
  );

  jc_lsu_drain #(
      .NUM_HARTS(NUM_HARTS)
  ) u_drain (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dr_cand_i        (dr_cand),
      .sq_io_i          (sq_io),
      .sq_pa_i          (sq_pa),
      .sq_bm_i          (sq_bm),
      .sq_data_i        (sq_data),
      .sq_va_i          (sq_va),
      .sq_size_i        (sq_size),
      .dr_valid_o       (dr_valid_o),
      .dr_ready_i       (dr_ready_i),
      .dr_hart_o        (dr_hart_o),
      .dr_sq_idx_o      (dr_sq_idx_o),
      .dr_paddr_o       (dr_paddr_o),
      .dr_mask_o        (dr_mask_o),
      .dr_data_o        (dr_data_o),
      .dr_done_valid_i  (dr_done_valid_i),
      .dr_done_sq_idx_i (dr_done_sq_idx_i),
      .io_wr_req_valid_o(io_wr_req_valid_o),
      .io_wr_req_ready_i(io_wr_req_ready_i),
      .io_wr_req_hart_o (io_wr_req_hart_o),
      .io_wr_req_addr_o (io_wr_req_addr_o),
      .io_wr_req_size_o (io_wr_req_size_o),
      .io_wr_req_data_o (io_wr_req_data_o),
      .io_wr_req_strb_o (io_wr_req_strb_o),
      .io_wr_rsp_valid_i(io_wr_rsp_valid_i),
      .io_wr_rsp_hart_i (io_wr_rsp_hart_i),
      .dr_stage_o       (dr_stage),
      .dr_sent_o        (dr_sent),
      .dr_free_o        (dr_free),
      .io_out_o         (io_out)
  );

  // Register write of a pipe only for a load with a destination
  reg [P-1:0] pw_we;
  integer n;
  always @* begin
    for (n = 0; n < P; n = n + 1) begin
      pw_we[n] = lq_we[resw_idx[n*LQ_IDX_W+:LQ_IDX_W]];
    end
  end

  jc_lsu_out #(
      .NUM_HARTS(NUM_HARTS)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lq_v_i          (lq_v),
      .lq_kill_i       (lq_kill),
      .lq_commit_i     (lq_cm_free),
      .lq_hart_i       (lq_hart),
      .lq_rob_i        (lq_rob),
      .lq_cpend_i      (lq_cpend),
      .lq_cexc_i       (lq_cexc),
      .lq_ccause_i     (lq_ccause),
      .lq_cinv_i       (lq_cinv),
      .lq_mark_i       (lq_mark),
      .lq_va_i         (lq_va),
      .lq_pa_i         (lq_pa),
      .lq_wpend_i      (lq_wpend),
      .lq_prd_i        (lq_prd),
      .lq_rdfp_i       (lq_rdfp),
      .lq_we_i         (lq_we),
      .lq_box_i        (lq_box),
      .lq_st_i         (lq_st),
      .sq_v_i          (sq_v),
      .sq_kill_i       (sq_kill),
      .sq_hart_i       (sq_hart),
      .sq_rob_i        (sq_rob),
      .sq_cpend_i      (sq_cpend),
      .sq_cexc_i       (sq_cexc),
      .sq_ccause_i     (sq_ccause),
      .sq_cinv_i       (sq_cinv),
      .sq_va_i         (sq_va),
      .sq_pa_i         (sq_pa),
      .mk_valid_i      (mk_valid),
      .mk_idx_i        (mk_idx),
      .pw_claim_i      (pw_claim),
      .pw_valid_i      (pw_valid & pw_we),
      .pw_prd_i        (pw_prd),
      .pw_fp_i         (pw_fp),
      .pw_data_i       (pw_data),
      .pw_inv_i        (pw_inv),
      .hq_valid_i      (hq_valid),
      .hq_kill_i       (hq_kill),
      .hq_prd_i        (hq_prd),
      .hq_fp_i         (hq_fp),
      .hq_data_i       (hq_data),
      .hq_take_o       (hq_take),
      .fl_valid_i      (fl_valid_i),
      .fl_ready_o      (fl_ready_o),
      .fl_lq_idx_i     (fl_lq_idx_i),
      .fl_data_i       (fl_data_i),
      .fl_err_i        (fl_err_i),
      .fl_poison_i     (fl_poison_i),
      .lq_cmp_clr_o    (lq_cmp_clr),
      .sq_cmp_clr_o    (sq_cmp_clr),
      .mk_clr_o        (mk_clr),
      .wp_clr_o        (wp_clr),
      .mem_cmp_valid_o (mem_cmp_valid_o),
      .mem_cmp_hart_o  (mem_cmp_hart_o),
      .mem_cmp_rob_id_o(mem_cmp_rob_id_o),
      .mem_cmp_exc_o   (mem_cmp_exc_o),
      .mem_cmp_cause_o (mem_cmp_cause_o),
      .mem_cmp_tval_o  (mem_cmp_tval_o),
      .mem_cmp_line_o  (mem_cmp_line_o),
      .mem_cmp_inv_o   (mem_cmp_inv_o),
      .mem_cmp_replay_o(mem_cmp_replay_o),
      .wb_valid_o      (wb_valid_o),
      .wb_prd_o        (wb_prd_o),
      .wb_fp_o         (wb_fp_o),
      .wb_data_o       (wb_data_o),
      .wb_inv_o        (wb_inv_o)
  );

endmodule
