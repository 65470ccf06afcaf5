// L1 data cache

module jc_dc #(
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
    sleep_i,
    pf_cap_i,
    ld_valid_i,
    ld_hart_i,
    ld_br_mask_i,
    ld_lq_idx_i,
    ld_paddr_i,
    ld_size_i,
    ld_unsigned_i,
    ld_ra_i,
    ld_fwd_mask_i,
    ld_fwd_data_i,
    ld_fwd_stall_i,
    ld_lw_ok_o,
    ld_lw_hit_o,
    ld_res_valid_o,
    ld_res_status_o,
    ld_res_data_o,
    ld_res_miss_o,
    ld_res_hart_o,
    ld_res_lq_idx_o,
    ld_res_mshr_o,
    fl_valid_o,
    fl_ready_i,
    fl_lq_idx_o,
    fl_data_o,
    fl_err_o,
    fl_poison_o,
    fl_noinst_o,
    lev_valid_o,
    lev_kind_o,
    lev_hart_o,
    lev_line_o,
    dr_valid_i,
    dr_ready_o,
    dr_hart_i,
    dr_sq_idx_i,
    dr_paddr_i,
    dr_mask_i,
    dr_data_i,
    dr_done_valid_o,
    dr_done_sq_idx_o,
    dr_fill_wait_o,
    lk_req_valid_i,
    lk_req_ready_o,
    lk_req_hart_i,
    lk_req_kind_i,
    lk_req_paddr_i,
    lk_rsp_valid_o,
    lk_rsp_data_o,
    lk_rsp_err_o,
    lk_rsp_poison_o,
    lk_rsp_resv_o,
    lk_wr_valid_i,
    lk_wr_data_i,
    lk_wr_mask_i,
    ptw_req_valid_i,
    ptw_req_ready_o,
    ptw_req_id_i,
    ptw_req_hart_i,
    ptw_req_paddr_i,
    ptw_req_nomiss_i,
    ptw_req_ra_i,
    ptw_rsp_valid_o,
    ptw_rsp_id_o,
    ptw_rsp_data_o,
    ptw_rsp_err_o,
    ptw_rsp_miss_o,
    ptw_rsp_poison_o,
    clean_req_i,
    clean_hart_i,
    clean_done_o,
    fill_valid_o,
    fill_mshr_o,
    mshr_alloc_o,
    mshr_alloc_pf_o,
    mshr_busy_o,
    mshr_kept_o,
    pf_busy_o,
    evt_pf_issued_o,
    evt_pf_dropped_o,
    dc_rd_req_valid_o,
    dc_rd_req_ready_i,
    dc_rd_req_mshr_o,
    dc_rd_req_line_o,
    dc_rd_req_pf_o,
    dc_fill_valid_i,
    dc_fill_ready_o,
    dc_fill_mshr_i,
    dc_fill_beat_i,
    dc_fill_last_i,
    dc_fill_data_i,
    dc_fill_err_i,
    dc_wb_req_valid_o,
    dc_wb_req_ready_i,
    dc_wb_req_idx_o,
    dc_wb_req_line_o,
    dc_wb_req_data_o,
    dc_wb_done_valid_i,
    dc_wb_done_ready_o,
    dc_wb_done_idx_i,
    bi_inv_valid_i,
    bi_inv_slot_i,
    bi_inv_line_i,
    bi_inv_fly_i,
    bi_dc_done_valid_o,
    bi_dc_done_slot_o,
    err_evt_valid_o,
    err_evt_code_o,
    err_evt_array_o,
    err_evt_hart_o,
    err_evt_addr_o,
    inj_arm_i,
    inj_double_i,
    inj_target_i,
    inj_bit0_i,
    inj_bit1_i,
    inj_done_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_apb.vh"
  `include "jc_dc_defs.vh"

  localparam CNT_W = 5;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Runahead state, harts asleep in WFI in the next cycle and prefetch cap
  input wire [NUM_HARTS-1:0] ra_active_i;
  input wire [NUM_HARTS-1:0] ra_enter_i;
  input wire [NUM_HARTS-1:0] sleep_i;
  input wire [CNT_W-1:0] pf_cap_i;

  // Loads in TG, P4 in slice 0 and P5 in slice 1
  input wire [1:0] ld_valid_i;
  input wire [2*HART_W-1:0] ld_hart_i;
  input wire [2*BR_MASK_W-1:0] ld_br_mask_i;
  input wire [2*LQ_IDX_W-1:0] ld_lq_idx_i;
  input wire [2*PADDR_W-1:0] ld_paddr_i;
  input wire [2*DC_SIZE_W-1:0] ld_size_i;
  input wire [1:0] ld_unsigned_i;
  input wire [1:0] ld_ra_i;

  // Forwarding in DA
  input wire [2*DC_WORD_BYTES-1:0] ld_fwd_mask_i;
  input wire [2*XLEN-1:0] ld_fwd_data_i;
  input wire [1:0] ld_fwd_stall_i;

  // Early outcome in LW and results the cycle after
  output wire [1:0] ld_lw_ok_o;
  output wire [1:0] ld_lw_hit_o;
  output wire [1:0] ld_res_valid_o;
  output wire [2*DC_LD_ST_W-1:0] ld_res_status_o;
  output wire [2*XLEN-1:0] ld_res_data_o;
  output wire [1:0] ld_res_miss_o;
  output wire [2*HART_W-1:0] ld_res_hart_o;
  output wire [2*LQ_IDX_W-1:0] ld_res_lq_idx_o;
  output wire [2*MSHR_IDX_W-1:0] ld_res_mshr_o;

  // Loads served by fills
  output wire fl_valid_o;
  input wire fl_ready_i;
  output wire [LQ_IDX_W-1:0] fl_lq_idx_o;
  output wire [XLEN-1:0] fl_data_o;
  output wire fl_err_o;
  output wire fl_poison_o;
  output wire fl_noinst_o;

  // Lines that left the cache (slot 0) or took a write (slot 1)
  output wire [1:0] lev_valid_o;
  output wire [1:0] lev_kind_o;
  output wire [2*HART_W-1:0] lev_hart_o;
  output wire [2*LINE_ADDR_W-1:0] lev_line_o;

  // Committed stores
  input wire dr_valid_i;
  output wire [NUM_HARTS-1:0] dr_ready_o;
  input wire [HART_W-1:0] dr_hart_i;
  input wire [SQ_IDX_W-1:0] dr_sq_idx_i;
  input wire [PADDR_W-1:3] dr_paddr_i;
  input wire [DC_WORD_BYTES-1:0] dr_mask_i;
  input wire [XLEN-1:0] dr_data_i;
  output wire dr_done_valid_o;
  output wire [SQ_IDX_W-1:0] dr_done_sq_idx_o;
  output wire [NUM_HARTS-1:0] dr_fill_wait_o;

  // LR, SC and AMOs
  input wire lk_req_valid_i;
  output wire lk_req_ready_o;
  input wire [HART_W-1:0] lk_req_hart_i;
  input wire [DC_LK_W-1:0] lk_req_kind_i;
  input wire [PADDR_W-1:0] lk_req_paddr_i;
  output wire lk_rsp_valid_o;
  output wire [XLEN-1:0] lk_rsp_data_o;
  output wire lk_rsp_err_o;
  output wire lk_rsp_poison_o;
  output wire lk_rsp_resv_o;
  input wire lk_wr_valid_i;
  input wire [XLEN-1:0] lk_wr_data_i;
  input wire [DC_WORD_BYTES-1:0] lk_wr_mask_i;

  // Page-table walks
  input wire ptw_req_valid_i;
  output wire ptw_req_ready_o;
  input wire [0:0] ptw_req_id_i;
  input wire [HART_W-1:0] ptw_req_hart_i;
  input wire [PADDR_W-1:3] ptw_req_paddr_i;
  input wire ptw_req_nomiss_i;
  input wire ptw_req_ra_i;
  output wire ptw_rsp_valid_o;
  output wire [0:0] ptw_rsp_id_o;
  output wire [XLEN-1:0] ptw_rsp_data_o;
  output wire ptw_rsp_err_o;
  output wire ptw_rsp_miss_o;
  output wire ptw_rsp_poison_o;

  // FENCE.I clean
  input wire clean_req_i;
  input wire [HART_W-1:0] clean_hart_i;
  output wire clean_done_o;

  // MSHR view for jc_ra and the counters
  output wire fill_valid_o;
  output wire [MSHR_IDX_W-1:0] fill_mshr_o;
  output wire [MSHR_N-1:0] mshr_alloc_o;
  output wire [NUM_HARTS*MSHR_N-1:0] mshr_alloc_pf_o;
  output wire [CNT_W-1:0] mshr_busy_o;
  output wire [NUM_HARTS-1:0] mshr_kept_o;
  output wire [CNT_W-1:0] pf_busy_o;
  output wire [NUM_HARTS*2-1:0] evt_pf_issued_o;
  output wire [NUM_HARTS*2-1:0] evt_pf_dropped_o;

  // jc_biu: line reads and fills
  output wire dc_rd_req_valid_o;
  input wire dc_rd_req_ready_i;
  output wire [MSHR_IDX_W-1:0] dc_rd_req_mshr_o;
  output wire [LINE_ADDR_W-1:0] dc_rd_req_line_o;
  output wire dc_rd_req_pf_o;
  input wire dc_fill_valid_i;
  output wire dc_fill_ready_o;
  input wire [MSHR_IDX_W-1:0] dc_fill_mshr_i;
  input wire [DC_BEAT_W-1:0] dc_fill_beat_i;
  input wire dc_fill_last_i;
  input wire [DC_BEAT_DATA_W-1:0] dc_fill_data_i;
  input wire dc_fill_err_i;

  // jc_biu: write-backs
  output wire dc_wb_req_valid_o;
  input wire dc_wb_req_ready_i;
  output wire [WBB_IDX_W-1:0] dc_wb_req_idx_o;
  output wire [LINE_ADDR_W-1:0] dc_wb_req_line_o;
  output wire [DC_LINE_DATA_W-1:0] dc_wb_req_data_o;
  input wire dc_wb_done_valid_i;
  output wire dc_wb_done_ready_o;
  input wire [WBB_IDX_W-1:0] dc_wb_done_idx_i;

  // jc_biu: back-invalidates
  input wire bi_inv_valid_i;
  input wire [DC_BI_IDX_W-1:0] bi_inv_slot_i;
  input wire [LINE_ADDR_W-1:0] bi_inv_line_i;
  input wire [MSHR_N-1:0] bi_inv_fly_i;
  output wire bi_dc_done_valid_o;
  output wire [DC_BI_IDX_W-1:0] bi_dc_done_slot_o;

  // jc_biu: errors and injection
  output wire err_evt_valid_o;
  output wire [APB_ERR_EVT_W-1:0] err_evt_code_o;
  output wire [APB_ARRAY_W-1:0] err_evt_array_o;
  output wire [HART_W-1:0] err_evt_hart_o;
  output wire [PADDR_W-1:0] err_evt_addr_o;
  input wire inj_arm_i;
  input wire inj_double_i;
  input wire [APB_ARRAY_W-1:0] inj_target_i;
  input wire [APB_ERR_INJ_POS_W-1:0] inj_bit0_i;
  input wire [APB_ERR_INJ_POS_W-1:0] inj_bit1_i;
  output wire inj_done_o;

  // ---------------------------------------------------------------- hart vectors
  wire [MAX_HARTS-1:0] ra_now;
  wire [MAX_HARTS-1:0] ra_enter;

  generate
    if (NUM_HARTS < MAX_HARTS) begin : g_pad
      assign ra_now   = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, ra_active_i | ra_enter_i};
      assign ra_enter = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, ra_enter_i};
    end else begin : g_full
      assign ra_now   = ra_active_i | ra_enter_i;
      assign ra_enter = ra_enter_i;
    end
  endgenerate

  // ---------------------------------------------------------------- nets
  wire [2*L1D_SET_W-1:0] tg_set;
  wire [2*L1D_WAYS*DC_TAG_WORD_W-1:0] tg_tags;
  wire [2*L1D_WAYS-1:0] tg_lines_valid;
  wire [2*L1D_WAYS-1:0] tg_lines_dirty;
  wire [L1D_BANKS-1:0] busy_next;
  wire [2*L1D_BANKS-1:0] tg_busy;
  wire [1:0] da_re;
  wire [2*L1D_BANK_W-1:0] da_bank;
  wire [2*DC_ROW_W-1:0] da_row;
  wire [1:0] da_touch;
  wire [1:0] mreq_valid;
  wire [2*DC_MK_W-1:0] mreq_kind;
  wire [2*LINE_ADDR_W-1:0] mreq_line;
  wire [2*HART_W-1:0] mreq_hart;
  wire [2*LQ_IDX_W-1:0] mreq_lq_idx;
  wire [2*BR_MASK_W-1:0] mreq_br_mask;
  wire [2*LINE_OFF_W-1:0] mreq_offset;
  wire [2*DC_SIZE_W-1:0] mreq_size;
  wire [1:0] mreq_unsigned;
  wire [3*DC_MO_W-1:0] m_outcome;
  wire [3*MSHR_IDX_W-1:0] m_idx;
  wire [1:0] da_rep_valid;
  wire [2*L1D_SET_W-1:0] da_rep_set;
  wire [1:0] lw_rep_valid;
  wire [2*DC_RK_W-1:0] lw_rep_kind;
  wire [2*L1D_SET_W-1:0] lw_rep_set;
  wire [2*DC_WAY_W-1:0] lw_rep_way;
  wire [2*L1D_BANK_W-1:0] lw_rep_bank;
  wire [2*LINE_ADDR_W-1:0] lw_rep_line;
  wire [L1D_BANKS*ECC_WORD_W-1:0] bank_rdata;

  // Main pipe nets
  wire [DC_REQ_N-1:0] grant;
  wire [L1D_SET_W-1:0] mp_set;
  wire [L1D_WAYS*DC_TAG_WORD_W-1:0] mp_tags;
  wire [L1D_WAYS-1:0] mp_valid;
  wire [L1D_WAYS-1:0] mp_dirty;
  wire [DC_PLRU_W-1:0] mp_plru;
  wire tag_we;
  wire [DC_WAY_W-1:0] tag_way;
  wire [L1D_TAG_W-1:0] tag_data;
  wire tag_install;
  wire line_we;
  wire [L1D_SET_W-1:0] line_set;
  wire [DC_WAY_W-1:0] line_way;
  wire line_valid;
  wire line_dirty;
  wire dirty_we;
  wire [L1D_SET_W-1:0] dirty_set;
  wire [DC_WAY_W-1:0] dirty_way;
  wire mp_touch;
  wire [L1D_SET_W-1:0] mp_touch_set;
  wire [DC_WAY_W-1:0] mp_touch_way;
  wire [L1D_SETS-1:0] dirty_sets;
  wire lock_set_valid;
  wire [L1D_SET_W-1:0] lock_set_set;
  wire [DC_WAY_W-1:0] lock_set_way;
  wire lock_valid;
  wire [L1D_SET_W-1:0] lock_set;
  wire [DC_WAY_W-1:0] lock_way;
  wire [MAX_HARTS-1:0] rx_valid;
  wire [MAX_HARTS*L1D_SET_W-1:0] rx_set;
  wire [MAX_HARTS*DC_WAY_W-1:0] rx_way;
  wire mm_valid;
  wire [DC_MK_W-1:0] mm_kind;
  wire [LINE_ADDR_W-1:0] mm_line;
  wire [HART_W-1:0] mm_hart;
  wire mm_ra;
  wire [L1D_BANK_W-1:0] mm_word;
  wire [DC_WORD_BYTES-1:0] mm_mask;
  wire [XLEN-1:0] mm_data;
  wire [MSHR_IDX_W-1:0] inst_rd_idx;
  wire [DC_LINE_DATA_W-1:0] inst_data;
  wire [L1D_BANKS-1:0] rd_banks;
  wire [DC_ROW_W-1:0] rd_row;
  wire [L1D_BANKS-1:0] wr_banks;
  wire [DC_ROW_W-1:0] wr_row;
  wire [L1D_BANKS*ECC_WORD_W-1:0] wr_data;
  wire rpt_valid;
  wire [DC_OP_W-1:0] rpt_op;
  wire [3:0] rpt_ref;
  wire [DC_OC_W-1:0] rpt_outcome;
  wire [XLEN-1:0] rpt_data;
  wire [MSHR_IDX_W-1:0] rpt_mshr;
  wire rpt_aborted;
  wire rq_valid;
  wire [DC_RK_W-1:0] rq_kind;
  wire [L1D_SET_W-1:0] rq_set;
  wire [DC_WAY_W-1:0] rq_way;
  wire [L1D_BANK_W-1:0] rq_bank;
  wire [LINE_ADDR_W-1:0] rq_line;
  wire rc_line_valid;
  wire [LINE_ADDR_W-1:0] rc_line;
  wire rc_sw_valid;
  wire [L1D_SET_W-1:0] rc_sw_set;
  wire [DC_WAY_W-1:0] rc_sw_way;
  wire rc_store_valid;
  wire [HART_W-1:0] rc_store_hart;
  wire [LINE_ADDR_W-1:0] rc_store_line;
  wire e0_valid;
  wire [APB_ERR_EVT_W-1:0] e0_code;
  wire [APB_ARRAY_W-1:0] e0_array;
  wire [LINE_ADDR_W-1:0] e0_line;
  wire e2_valid;
  wire [APB_ERR_EVT_W-1:0] e2_code;
  wire [LINE_ADDR_W-1:0] e2_line;

  // Requesters
  wire inst_valid;
  wire [MSHR_IDX_W-1:0] inst_idx;
  wire [LINE_ADDR_W-1:0] inst_line;
  wire rep_valid;
  wire [DC_RK_W-1:0] rep_kind;
  wire [L1D_SET_W-1:0] rep_set;
  wire [DC_WAY_W-1:0] rep_way;
  wire [L1D_BANK_W-1:0] rep_bank;
  wire [LINE_ADDR_W-1:0] rep_line;
  wire bq_valid;
  wire [DC_BI_IDX_W-1:0] bq_slot;
  wire [LINE_ADDR_W-1:0] bq_line;
  wire bq_served;
  wire bi_served;
  wire [MSHR_N-1:0] bi_except;
  wire [2*MAX_HARTS-1:0] prot_valid;
  wire [2*MAX_HARTS*LINE_ADDR_W-1:0] prot_lines;
  wire [2*MAX_HARTS-1:0] prot_pause;
  wire [MSHR_N-1:0] wk_hold;
  wire [NUM_HARTS-1:0] wk_harts;
  wire [MSHR_IDX_W-1:0] wk_rd_idx;
  wire [L1D_BANK_W-1:0] wk_rd_word;
  wire [XLEN-1:0] wk_rd_data;
  wire mm_lock;
  wire lm_valid;
  wire lm_write;
  wire lm_flag;
  wire [HART_W-1:0] lm_hart;
  wire [PADDR_W-1:3] lm_paddr;
  wire [DC_WAY_W-1:0] lm_way;
  wire [XLEN-1:0] lm_data;
  wire cl_valid;
  wire [L1D_SET_W-1:0] cl_set;
  wire dq_valid;
  wire [DC_DQ_IDX_W-1:0] dq_idx;
  wire [HART_W-1:0] dq_hart;
  wire [PADDR_W-1:3] dq_addr;
  wire [DC_WORD_BYTES-1:0] dq_mask;
  wire [XLEN-1:0] dq_data;
  wire wk_valid;
  wire [0:0] wk_id;
  wire [HART_W-1:0] wk_hart;
  wire [PADDR_W-1:3] wk_paddr;
  wire wk_nomiss;
  wire wk_ra;
  wire wk_starved;

  // MSHRs, waiters and write-back buffer
  wire [MSHR_N-1:0] has_waiter;
  wire [NUM_HARTS*MSHR_N-1:0] det;
  wire [NUM_HARTS*MSHR_N-1:0] err_wait;
  wire em_wr_valid;
  wire [LINE_ADDR_W-1:0] em_wr_line;
  wire [NUM_HARTS-1:0] em_wr_harts;
  wire [1:0] em_table_hit;
  wire [1:0] em_mshr_hit;
  wire [1:0] em_hit;
  wire [MSHR_N-1:0] serveable;
  wire [MSHR_N-1:0] mshr_mark;
  wire [MSHR_N-1:0] mshr_err;
  wire [MSHR_IDX_W-1:0] srv_idx;
  wire [DC_BEAT_W-1:0] srv_beat;
  wire [DC_BEAT_DATA_W-1:0] srv_data;
  wire [MSHR_N-1:0] done_vec;
  wire [MSHR_N-1:0] done_err_vec;
  wire [MSHR_N-1:0] done_bi_vec;
  wire [MSHR_N-1:0] store_pend;
  wire [NUM_HARTS*MSHR_N-1:0] store_hart;
  wire [MSHR_N-1:0] store_seen;
  wire [MSHR_N-1:0] has_store;
  wire fevt_valid;
  wire [APB_ERR_EVT_W-1:0] fevt_code;
  wire [HART_W-1:0] fevt_hart;
  wire [LINE_ADDR_W-1:0] fevt_line;
  wire [3:0] wbb_free;
  wire [WBB_IDX_W-1:0] wbb_alloc_idx;
  wire wbb_alloc;
  wire [LINE_ADDR_W-1:0] wbb_alloc_line;
  wire wbb_data_valid;
  wire [WBB_IDX_W-1:0] wbb_data_idx;
  wire [DC_LINE_DATA_W-1:0] wbb_data;
  wire [WBB_N-1:0] wbb_busy;
  wire [WBB_N-1:0] wbb_unsent;
  wire [WBB_N*LINE_ADDR_W-1:0] wbb_lines;
  wire [WBB_N-1:0] wbb_freed;
  wire [DC_BI_N-1:0] bi_pend;
  wire [DC_BI_N*LINE_ADDR_W-1:0] bi_pend_lines;
  wire inj_tag_done;
  wire inj_data_done;

  // ---------------------------------------------------------------- arrays
  jc_dc_tags u_tags (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ld_set_i(tg_set),
      .ld_tags_o(tg_tags),
      .ld_valid_o(tg_lines_valid),
      .ld_dirty_o(tg_lines_dirty),
      .mp_set_i(mp_set),
      .mp_tags_o(mp_tags),
      .mp_valid_o(mp_valid),
      .mp_dirty_o(mp_dirty),
      .mp_plru_o(mp_plru),
      .tag_we_i(tag_we),
      .tag_set_i(mp_set),
      .tag_way_i(tag_way),
      .tag_data_i(tag_data),
      .tag_install_i(tag_install),
      .line_we_i(line_we),
      .line_set_i(line_set),
      .line_way_i(line_way),
      .line_valid_i(line_valid),
      .line_dirty_i(line_dirty),
      .dirty_we_i(dirty_we),
      .dirty_set_i(dirty_set),
      .dirty_way_i(dirty_way),
      .touch_valid_i({mp_touch, da_touch[0], da_touch[1]}),
      .touch_set_i({
        mp_touch_set, da_row[DC_WAY_W+:L1D_SET_W], da_row[DC_ROW_W+DC_WAY_W+:L1D_SET_W]
      }),
      .touch_way_i({mp_touch_way, da_row[0+:DC_WAY_W], da_row[DC_ROW_W+:DC_WAY_W]}),
      .dirty_sets_o(dirty_sets),
      .inj_arm_i(inj_arm_i),
      .inj_double_i(inj_double_i),
      .inj_target_i(inj_target_i),
      .inj_bit0_i(inj_bit0_i),
      .inj_bit1_i(inj_bit1_i),
      .inj_done_o(inj_tag_done)
  );

  jc_dc_banks u_banks (
      .clk_i        (clk_i),
      .mp_rd_banks_i(rd_banks),
      .mp_rd_row_i  (rd_row),
      .mp_wr_banks_i(wr_banks),
      .mp_wr_row_i  (wr_row),
      .mp_wr_data_i (wr_data),
      .ld_re_i      (da_re),
      .ld_bank_i    (da_bank),
      .ld_row_i     (da_row),
      .rdata_o      (bank_rdata),
      .inj_arm_i    (inj_arm_i),
      .inj_double_i (inj_double_i),
      .inj_target_i (inj_target_i),
      .inj_bit0_i   (inj_bit0_i),
      .inj_bit1_i   (inj_bit1_i),
      .inj_done_o   (inj_data_done)
  );

  assign inj_done_o = inj_tag_done || inj_data_done;

  // ---------------------------------------------------------------- load pipes
  // P5 also loses its bank to a P4 load of another line
  wire p4_bank_clash = ld_valid_i[0] && (ld_paddr_i[3+:L1D_BANK_W] == ld_paddr_i[PADDR_W+3+:L1D_BANK_W]) &&
      (ld_paddr_i[LINE_OFF_W+:LINE_ADDR_W] != ld_paddr_i[PADDR_W+LINE_OFF_W+:LINE_ADDR_W]);
  // A load also replays when the main pipe changes the tags of its set in the same cycle
  wire tag_change = tag_we || (line_we && !line_valid);
  // A load of a set whose line is locked replays, because jc_lsu may already have
  // completed the locked access whose write is still to come
  wire [1:0] set_clash = {
    (tag_change && (tg_set[L1D_SET_W+:L1D_SET_W] == mp_set)) ||
        (lock_valid && (tg_set[L1D_SET_W+:L1D_SET_W] == lock_set)),
    (tag_change && (tg_set[0+:L1D_SET_W] == mp_set)) ||
        (lock_valid && (tg_set[0+:L1D_SET_W] == lock_set))
  };
  assign tg_busy = {
    set_clash[1] ? {L1D_BANKS{1'b1}} :
        (busy_next | ({{(L1D_BANKS - 1) {1'b0}}, p4_bank_clash} << ld_paddr_i[PADDR_W+3+:L1D_BANK_W])),
    set_clash[0] ? {L1D_BANKS{1'b1}} : busy_next
  };

  genvar pipe;
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_pipe
      jc_dc_ldpipe u_pipe (
          .clk_i             (clk_i),
          .rst_ni            (rst_ni),
          .brk_valid_i       (brk_valid_i),
          .brk_mispredict_i  (brk_mispredict_i),
          .brk_tag_i         (brk_tag_i),
          .flush_valid_i     (flush_valid_i),
          .flush_hart_i      (flush_hart_i),
          .ra_now_i          (ra_now),
          .tg_valid_i        (ld_valid_i[pipe]),
          .tg_hart_i         (ld_hart_i[pipe*HART_W+:HART_W]),
          .tg_br_mask_i      (ld_br_mask_i[pipe*BR_MASK_W+:BR_MASK_W]),
          .tg_lq_idx_i       (ld_lq_idx_i[pipe*LQ_IDX_W+:LQ_IDX_W]),
          .tg_paddr_i        (ld_paddr_i[pipe*PADDR_W+:PADDR_W]),
          .tg_size_i         (ld_size_i[pipe*DC_SIZE_W+:DC_SIZE_W]),
          .tg_unsigned_i     (ld_unsigned_i[pipe]),
          .tg_ra_i           (ld_ra_i[pipe]),
          .tg_set_o          (tg_set[pipe*L1D_SET_W+:L1D_SET_W]),
          .tg_tags_i         (tg_tags[pipe*L1D_WAYS*DC_TAG_WORD_W+:L1D_WAYS*DC_TAG_WORD_W]),
          .tg_lines_valid_i  (tg_lines_valid[pipe*L1D_WAYS+:L1D_WAYS]),
          .tg_lines_dirty_i  (tg_lines_dirty[pipe*L1D_WAYS+:L1D_WAYS]),
          .tg_busy_i         (tg_busy[pipe*L1D_BANKS+:L1D_BANKS]),
          .da_fwd_mask_i     (ld_fwd_mask_i[pipe*DC_WORD_BYTES+:DC_WORD_BYTES]),
          .da_fwd_data_i     (ld_fwd_data_i[pipe*XLEN+:XLEN]),
          .da_fwd_stall_i    (ld_fwd_stall_i[pipe]),
          .da_re_o           (da_re[pipe]),
          .da_bank_o         (da_bank[pipe*L1D_BANK_W+:L1D_BANK_W]),
          .da_row_o          (da_row[pipe*DC_ROW_W+:DC_ROW_W]),
          .da_touch_o        (da_touch[pipe]),
          .da_mreq_valid_o   (mreq_valid[pipe]),
          .da_mreq_kind_o    (mreq_kind[pipe*DC_MK_W+:DC_MK_W]),
          .da_mreq_line_o    (mreq_line[pipe*LINE_ADDR_W+:LINE_ADDR_W]),
          .da_mreq_hart_o    (mreq_hart[pipe*HART_W+:HART_W]),
          .da_mreq_lq_idx_o  (mreq_lq_idx[pipe*LQ_IDX_W+:LQ_IDX_W]),
          .da_mreq_br_mask_o (mreq_br_mask[pipe*BR_MASK_W+:BR_MASK_W]),
          .da_mreq_offset_o  (mreq_offset[pipe*LINE_OFF_W+:LINE_OFF_W]),
          .da_mreq_size_o    (mreq_size[pipe*DC_SIZE_W+:DC_SIZE_W]),
          .da_mreq_unsigned_o(mreq_unsigned[pipe]),
          .da_mrsp_outcome_i (m_outcome[(pipe+1)*DC_MO_W+:DC_MO_W]),
          .da_mrsp_idx_i     (m_idx[(pipe+1)*MSHR_IDX_W+:MSHR_IDX_W]),
          .da_emark_i        (em_hit[pipe]),
          .da_rep_valid_o    (da_rep_valid[pipe]),
          .da_rep_set_o      (da_rep_set[pipe*L1D_SET_W+:L1D_SET_W]),
          .lw_rdata_i        (bank_rdata),
          .lw_rep_valid_o    (lw_rep_valid[pipe]),
          .lw_rep_kind_o     (lw_rep_kind[pipe*DC_RK_W+:DC_RK_W]),
          .lw_rep_set_o      (lw_rep_set[pipe*L1D_SET_W+:L1D_SET_W]),
          .lw_rep_way_o      (lw_rep_way[pipe*DC_WAY_W+:DC_WAY_W]),
          .lw_rep_bank_o     (lw_rep_bank[pipe*L1D_BANK_W+:L1D_BANK_W]),
          .lw_rep_line_o     (lw_rep_line[pipe*LINE_ADDR_W+:LINE_ADDR_W]),
          .lw_ok_o           (ld_lw_ok_o[pipe]),
          .lw_hit_o          (ld_lw_hit_o[pipe]),
          .res_valid_o       (ld_res_valid_o[pipe]),
          .res_hart_o        (ld_res_hart_o[pipe*HART_W+:HART_W]),
          .res_lq_idx_o      (ld_res_lq_idx_o[pipe*LQ_IDX_W+:LQ_IDX_W]),
          .res_status_o      (ld_res_status_o[pipe*DC_LD_ST_W+:DC_LD_ST_W]),
          .res_data_o        (ld_res_data_o[pipe*XLEN+:XLEN]),
          .res_mshr_o        (ld_res_mshr_o[pipe*MSHR_IDX_W+:MSHR_IDX_W])
      );
      // The load waits on the MSHR named with it (for jc_ra's miss marks)
      assign ld_res_miss_o[pipe] = ld_res_valid_o[pipe] &&
          (ld_res_status_o[pipe*DC_LD_ST_W+:DC_LD_ST_W] == DC_LD_MISS);
    end
  endgenerate

  // ---------------------------------------------------------------- MSHRs and waiters
  // Detached waiters of a hart end with a flush of the hart outside runahead
  reg [NUM_HARTS-1:0] det_clear;
  integer det_hart;

  always @(*) begin
    for (det_hart = 0; det_hart < NUM_HARTS; det_hart = det_hart + 1) begin
      det_clear[det_hart] = flush_valid_i && (flush_hart_i == det_hart[HART_W-1:0]) && !ra_active_i[det_hart];
    end
  end

  jc_dc_errmark #(
      .NUM_HARTS(NUM_HARTS)
  ) u_errmark (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (det_clear),
      .wr_valid_i(em_wr_valid),
      .wr_line_i (em_wr_line),
      .wr_harts_i(em_wr_harts),
      .lk_line_i (mreq_line),
      .lk_hart_i (mreq_hart),
      .lk_hit_o  (em_table_hit)
  );

  assign em_hit = em_table_hit | em_mshr_hit;

  // Drains performed, by hart, and harts whose drains wait for an MSHR
  wire [HART_W-1:0] rpt_dr_hart = rpt_ref[DC_DQ_IDX_W+:HART_W];
  wire [NUM_HARTS-1:0] dr_park;
  reg [NUM_HARTS-1:0] dr_prog;
  integer prog_h;

  always @(*) begin
    for (prog_h = 0; prog_h < NUM_HARTS; prog_h = prog_h + 1) begin
      dr_prog[prog_h] = rpt_valid && (rpt_op == DC_OP_DRAIN) && (rpt_outcome != DC_OC_RETRY) &&
          (rpt_dr_hart == prog_h[HART_W-1:0]);
    end
  end

  wire [1:0] ins_valid;
  assign ins_valid[0] = mreq_valid[0] && (mreq_kind[0+:DC_MK_W] == DC_MK_LOAD) &&
      (m_outcome[DC_MO_W+:DC_MO_W] == DC_MO_OK);
  assign ins_valid[1] = mreq_valid[1] && (mreq_kind[DC_MK_W+:DC_MK_W] == DC_MK_LOAD) &&
      (m_outcome[2*DC_MO_W+:DC_MO_W] == DC_MO_OK);

  jc_dc_mshr #(
      .NUM_HARTS(NUM_HARTS)
  ) u_mshr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      ({mreq_valid, mm_valid}),
      .req_kind_i       ({mreq_kind, mm_kind}),
      .req_line_i       ({mreq_line, mm_line}),
      .req_hart_i       ({mreq_hart, mm_hart}),
      .req_ra_i         (mm_ra),
      .req_lock_i       (mm_lock),
      .dr_prog_i        (dr_prog),
      .lk_prog_i        (rpt_valid && (rpt_op == DC_OP_LOCKRD) && (rpt_outcome != DC_OC_RETRY)),
      .st_word_i        (mm_word),
      .st_mask_i        (mm_mask),
      .st_data_i        (mm_data),
      .rsp_outcome_o    (m_outcome),
      .rsp_idx_o        (m_idx),
      .pf_cap_i         (pf_cap_i),
      .sleep_i          (sleep_i),
      .walk_i           (wk_harts),
      .wbb_busy_i       (wbb_busy),
      .wbb_lines_i      (wbb_lines),
      .wbb_free_i       (wbb_freed),
      .bi_valid_i       (bi_inv_valid_i),
      .bi_line_i        (bi_inv_line_i),
      .bi_fly_i         (bi_inv_fly_i),
      .bi_served_o      (bi_served),
      .bi_except_o      (bi_except),
      .has_waiter_i     (has_waiter),
      .wk_hold_i        (wk_hold),
      .det_i            (det),
      .wait_i           (err_wait),
      .det_clear_i      (det_clear),
      .em_wr_valid_o    (em_wr_valid),
      .em_wr_line_o     (em_wr_line),
      .em_wr_harts_o    (em_wr_harts),
      .em_lk_line_i     (mreq_line),
      .em_lk_hart_i     (mreq_hart),
      .em_lk_hit_o      (em_mshr_hit),
      .inst_req_valid_o (inst_valid),
      .inst_req_idx_o   (inst_idx),
      .inst_req_line_o  (inst_line),
      .inst_grant_i     (grant[DC_OP_INSTALL]),
      .inst_end_valid_i (rpt_valid && (rpt_op == DC_OP_INSTALL)),
      .inst_end_idx_i   (rpt_ref),
      .inst_end_done_i  (rpt_outcome == DC_OC_DONE),
      .inst_rd_idx_i    (inst_rd_idx),
      .inst_rd_data_o   (inst_data),
      .srv_idx_i        (srv_idx),
      .srv_beat_i       (srv_beat),
      .srv_data_o       (srv_data),
      .serveable_o      (serveable),
      .wk_rd_idx_i      (wk_rd_idx),
      .wk_rd_word_i     (wk_rd_word),
      .wk_rd_data_o     (wk_rd_data),
      .mark_o           (mshr_mark),
      .err_o            (mshr_err),
      .dc_rd_req_valid_o(dc_rd_req_valid_o),
      .dc_rd_req_ready_i(dc_rd_req_ready_i),
      .dc_rd_req_mshr_o (dc_rd_req_mshr_o),
      .dc_rd_req_line_o (dc_rd_req_line_o),
      .dc_rd_req_pf_o   (dc_rd_req_pf_o),
      .dc_fill_valid_i  (dc_fill_valid_i),
      .dc_fill_ready_o  (dc_fill_ready_o),
      .dc_fill_mshr_i   (dc_fill_mshr_i),
      .dc_fill_beat_i   (dc_fill_beat_i),
      .dc_fill_last_i   (dc_fill_last_i),
      .dc_fill_data_i   (dc_fill_data_i),
      .dc_fill_err_i    (dc_fill_err_i),
      .fill_valid_o     (fill_valid_o),
      .fill_mshr_o      (fill_mshr_o),
      .done_vec_o       (done_vec),
      .done_err_vec_o   (done_err_vec),
      .done_bi_vec_o    (done_bi_vec),
      .busy_count_o     (mshr_busy_o),
      .kept_o           (mshr_kept_o),
      .park_o           (dr_park),
      .pf_busy_o        (pf_busy_o),
      .alloc_vec_o      (mshr_alloc_o),
      .alloc_pf_o       (mshr_alloc_pf_o),
      .store_pend_o     (store_pend),
      .store_hart_o     (store_hart),
      .store_seen_o     (store_seen),
      .has_store_o      (has_store),
      .fill_wait_o      (dr_fill_wait_o),
      .pf_issued_o      (evt_pf_issued_o),
      .pf_dropped_o     (evt_pf_dropped_o),
      .fevt_valid_o     (fevt_valid),
      .fevt_code_o      (fevt_code),
      .fevt_hart_o      (fevt_hart),
      .fevt_line_o      (fevt_line)
  );

  jc_dc_waiters #(
      .NUM_HARTS(NUM_HARTS)
  ) u_waiters (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .ra_enter_i      (ra_enter),
      .ins_valid_i     (ins_valid),
      .ins_lq_idx_i    (mreq_lq_idx),
      .ins_mshr_i      ({m_idx[2*MSHR_IDX_W+:MSHR_IDX_W], m_idx[MSHR_IDX_W+:MSHR_IDX_W]}),
      .ins_hart_i      (mreq_hart),
      .ins_br_mask_i   (mreq_br_mask),
      .ins_offset_i    (mreq_offset),
      .ins_size_i      (mreq_size),
      .ins_unsigned_i  (mreq_unsigned),
      .has_waiter_o    (has_waiter),
      .det_o           (det),
      .wait_o          (err_wait),
      .serveable_i     (serveable),
      .mark_i          (mshr_mark),
      .err_i           (mshr_err),
      .srv_idx_o       (srv_idx),
      .srv_beat_o      (srv_beat),
      .srv_data_i      (srv_data),
      .fl_valid_o      (fl_valid_o),
      .fl_ready_i      (fl_ready_i),
      .fl_lq_idx_o     (fl_lq_idx_o),
      .fl_data_o       (fl_data_o),
      .fl_err_o        (fl_err_o),
      .fl_noinst_o     (fl_noinst_o)
  );

  // A line buffer holds no check bits, so a fill response is never poisoned
  assign fl_poison_o = 1'b0;

  jc_dc_wbb u_wbb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (wbb_alloc),
      .alloc_line_i      (wbb_alloc_line),
      .alloc_idx_o       (wbb_alloc_idx),
      .free_count_o      (wbb_free),
      .data_valid_i      (wbb_data_valid),
      .data_idx_i        (wbb_data_idx),
      .data_i            (wbb_data),
      .busy_o            (wbb_busy),
      .unsent_o          (wbb_unsent),
      .lines_o           (wbb_lines),
      .freed_o           (wbb_freed),
      .dc_wb_req_valid_o (dc_wb_req_valid_o),
      .dc_wb_req_ready_i (dc_wb_req_ready_i),
      .dc_wb_req_idx_o   (dc_wb_req_idx_o),
      .dc_wb_req_line_o  (dc_wb_req_line_o),
      .dc_wb_req_data_o  (dc_wb_req_data_o),
      .dc_wb_done_valid_i(dc_wb_done_valid_i),
      .dc_wb_done_ready_o(dc_wb_done_ready_o),
      .dc_wb_done_idx_i  (dc_wb_done_idx_i)
  );

  // ---------------------------------------------------------------- main pipe
  jc_dc_mpipe u_mpipe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .inst_valid_i    (inst_valid),
      .inst_idx_i      (inst_idx),
      .inst_line_i     (inst_line),
      .inst_has_store_i(has_store),
      .rep_valid_i     (rep_valid),
      .rep_kind_i      (rep_kind),
      .rep_set_i       (rep_set),
      .rep_way_i       (rep_way),
      .rep_bank_i      (rep_bank),
      .rep_line_i      (rep_line),
      .bi_valid_i      (bq_valid),
      .bi_slot_i       (bq_slot),
      .bi_line_i       (bq_line),
      .bi_served_i     (bq_served),
      .lk_valid_i      (lm_valid),
      .lk_write_i      (lm_write),
      .lk_rewrite_i    (lm_flag),
      .lk_hart_i       (lm_hart),
      .lk_paddr_i      (lm_paddr),
      .lk_way_i        (lm_way),
      .lk_data_i       (lm_data),
      .cl_valid_i      (cl_valid),
      .cl_set_i        (cl_set),
      .dr_valid_i      (dq_valid),
      .dr_idx_i        (dq_idx),
      .dr_hart_i       (dq_hart),
      .dr_addr_i       (dq_addr),
      .dr_mask_i       (dq_mask),
      .dr_data_i       (dq_data),
      .wk_valid_i      (wk_valid),
      .wk_id_i         (wk_id),
      .wk_hart_i       (wk_hart),
      .wk_paddr_i      (wk_paddr),
      .wk_nomiss_i     (wk_nomiss),
      .wk_ra_i         (wk_ra),
      .wk_starved_i    (wk_starved),
      .grant_o         (grant),
      .bi_arr_valid_i  (bi_inv_valid_i),
      .bi_arr_line_i   (bi_inv_line_i),
      .lock_valid_i    (lock_valid),
      .lock_set_i      (lock_set),
      .lock_way_i      (lock_way),
      .rx_valid_i      (rx_valid),
      .rx_set_i        (rx_set),
      .rx_way_i        (rx_way),
      .ld_tg_valid_i   (ld_valid_i),
      .ld_tg_bank_i    ({ld_paddr_i[PADDR_W+3+:L1D_BANK_W], ld_paddr_i[3+:L1D_BANK_W]}),
      .busy_next_o     (busy_next),
      .wbb_free_i      (wbb_free),
      .wbb_unsent_i    (wbb_unsent),
      .wbb_lines_i     (wbb_lines),
      .wbb_alloc_idx_i (wbb_alloc_idx),
      .wbb_alloc_o     (wbb_alloc),
      .wbb_alloc_line_o(wbb_alloc_line),
      .wbb_data_valid_o(wbb_data_valid),
      .wbb_data_idx_o  (wbb_data_idx),
      .wbb_data_o      (wbb_data),
      .tag_set_o       (mp_set),
      .tag_words_i     (mp_tags),
      .tag_valid_i     (mp_valid),
      .tag_dirty_i     (mp_dirty),
      .tag_plru_i      (mp_plru),
      .tag_we_o        (tag_we),
      .tag_way_o       (tag_way),
      .tag_data_o      (tag_data),
      .tag_install_o   (tag_install),
      .line_we_o       (line_we),
      .line_set_o      (line_set),
      .line_way_o      (line_way),
      .line_valid_o    (line_valid),
      .line_dirty_o    (line_dirty),
      .dirty_we_o      (dirty_we),
      .dirty_set_o     (dirty_set),
      .dirty_way_o     (dirty_way),
      .touch_valid_o   (mp_touch),
      .touch_set_o     (mp_touch_set),
      .touch_way_o     (mp_touch_way),
      .lock_set_valid_o(lock_set_valid),
      .lock_set_set_o  (lock_set_set),
      .lock_set_way_o  (lock_set_way),
      .m_valid_o       (mm_valid),
      .m_kind_o        (mm_kind),
      .m_line_o        (mm_line),
      .m_hart_o        (mm_hart),
      .m_ra_o          (mm_ra),
      .m_lock_o        (mm_lock),
      .m_word_o        (mm_word),
      .m_mask_o        (mm_mask),
      .m_data_o        (mm_data),
      .m_outcome_i     (m_outcome[0+:DC_MO_W]),
      .m_idx_i         (m_idx[0+:MSHR_IDX_W]),
      .inst_rd_idx_o   (inst_rd_idx),
      .inst_data_i     (inst_data),
      .rd_banks_o      (rd_banks),
      .rd_row_o        (rd_row),
      .wr_banks_o      (wr_banks),
      .wr_row_o        (wr_row),
      .wr_data_o       (wr_data),
      .rdata_i         (bank_rdata),
      .rpt_valid_o     (rpt_valid),
      .rpt_op_o        (rpt_op),
      .rpt_ref_o       (rpt_ref),
      .rpt_outcome_o   (rpt_outcome),
      .rpt_data_o      (rpt_data),
      .rpt_mshr_o      (rpt_mshr),
      .rpt_aborted_o   (rpt_aborted),
      .rq_valid_o      (rq_valid),
      .rq_kind_o       (rq_kind),
      .rq_set_o        (rq_set),
      .rq_way_o        (rq_way),
      .rq_bank_o       (rq_bank),
      .rq_line_o       (rq_line),
      .rc_line_valid_o (rc_line_valid),
      .rc_line_o       (rc_line),
      .rc_sw_valid_o   (rc_sw_valid),
      .rc_sw_set_o     (rc_sw_set),
      .rc_sw_way_o     (rc_sw_way),
      .rc_store_valid_o(rc_store_valid),
      .rc_store_hart_o (rc_store_hart),
      .rc_store_line_o (rc_store_line),
      .lev_valid_o     (lev_valid_o),
      .lev_kind_o      (lev_kind_o),
      .lev_hart_o      (lev_hart_o),
      .lev_line_o      (lev_line_o),
      .e0_valid_o      (e0_valid),
      .e0_code_o       (e0_code),
      .e0_array_o      (e0_array),
      .e0_line_o       (e0_line),
      .e2_valid_o      (e2_valid),
      .e2_code_o       (e2_code),
      .e2_line_o       (e2_line)
  );

  // ---------------------------------------------------------------- requesters
  jc_dc_repair u_repair (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i({da_rep_valid[1], da_rep_valid[0], lw_rep_valid[1], lw_rep_valid[0], rq_valid}),
      .in_kind_i({
        DC_RK_TAGCHK, DC_RK_TAGCHK, lw_rep_kind[DC_RK_W+:DC_RK_W], lw_rep_kind[0+:DC_RK_W], rq_kind
      }),
      .in_set_i({
        da_rep_set[L1D_SET_W+:L1D_SET_W],
        da_rep_set[0+:L1D_SET_W],
        lw_rep_set[L1D_SET_W+:L1D_SET_W],
        lw_rep_set[0+:L1D_SET_W],
        rq_set
      }),
      .in_way_i({{(2 * DC_WAY_W) {1'b0}}, lw_rep_way, rq_way}),
      .in_bank_i({{(2 * L1D_BANK_W) {1'b0}}, lw_rep_bank, rq_bank}),
      .in_line_i({mreq_line, lw_rep_line, rq_line}),
      .rep_valid_o(rep_valid),
      .rep_kind_o(rep_kind),
      .rep_set_o(rep_set),
      .rep_way_o(rep_way),
      .rep_bank_o(rep_bank),
      .rep_line_o(rep_line),
      .grant_i(grant[DC_OP_REPAIR]),
      .rpt_valid_i(rpt_valid && (rpt_op == DC_OP_REPAIR)),
      .rpt_outcome_i(rpt_outcome)
  );

  jc_dc_bi u_bi (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .bi_inv_valid_i    (bi_inv_valid_i),
      .bi_inv_slot_i     (bi_inv_slot_i),
      .bi_inv_line_i     (bi_inv_line_i),
      .bi_inv_served_i   (bi_served),
      .bi_inv_except_i   (bi_except),
      .done_vec_i        (done_vec),
      .prot_valid_i      (prot_valid),
      .prot_lines_i      (prot_lines),
      .prot_pause_i      (prot_pause),
      .bq_valid_o        (bq_valid),
      .bq_slot_o         (bq_slot),
      .bq_line_o         (bq_line),
      .bq_served_o       (bq_served),
      .grant_i           (grant[DC_OP_BI]),
      .rpt_valid_i       (rpt_valid && (rpt_op == DC_OP_BI)),
      .rpt_slot_i        (rpt_ref[DC_BI_IDX_W-1:0]),
      .rpt_retry_i       (rpt_outcome == DC_OC_RETRY),
      .wbb_unsent_i      (wbb_unsent),
      .wbb_lines_i       (wbb_lines),
      .bi_dc_done_valid_o(bi_dc_done_valid_o),
      .bi_dc_done_slot_o (bi_dc_done_slot_o),
      .pend_o            (bi_pend),
      .pend_lines_o      (bi_pend_lines)
  );

  jc_dc_lock #(
      .NUM_HARTS(NUM_HARTS)
  ) u_lock (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ra_active_i     (ra_active_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .lk_req_valid_i  (lk_req_valid_i),
      .lk_req_ready_o  (lk_req_ready_o),
      .lk_req_hart_i   (lk_req_hart_i),
      .lk_req_kind_i   (lk_req_kind_i),
      .lk_req_paddr_i  (lk_req_paddr_i),
      .lk_rsp_valid_o  (lk_rsp_valid_o),
      .lk_rsp_data_o   (lk_rsp_data_o),
      .lk_rsp_err_o    (lk_rsp_err_o),
      .lk_rsp_poison_o (lk_rsp_poison_o),
      .lk_rsp_resv_o   (lk_rsp_resv_o),
      .lk_wr_valid_i   (lk_wr_valid_i),
      .lk_wr_data_i    (lk_wr_data_i),
      .lk_wr_mask_i    (lk_wr_mask_i),
      .mp_valid_o      (lm_valid),
      .mp_write_o      (lm_write),
      .mp_flag_o       (lm_flag),
      .mp_hart_o       (lm_hart),
      .mp_paddr_o      (lm_paddr),
      .mp_way_o        (lm_way),
      .mp_data_o       (lm_data),
      .grant_i         (grant[DC_OP_LOCKRD] || grant[DC_OP_LOCKWR]),
      .rpt_valid_i     (rpt_valid && ((rpt_op == DC_OP_LOCKRD) || (rpt_op == DC_OP_LOCKWR))),
      .rpt_outcome_i   (rpt_outcome),
      .rpt_data_i      (rpt_data),
      .rpt_mshr_i      (rpt_mshr),
      .lock_set_valid_i(lock_set_valid),
      .lock_set_set_i  (lock_set_set),
      .lock_set_way_i  (lock_set_way),
      .lock_valid_o    (lock_valid),
      .lock_set_o      (lock_set),
      .lock_way_o      (lock_way),
      .done_vec_i      (done_vec),
      .done_err_vec_i  (done_err_vec),
      .done_bi_vec_i   (done_bi_vec),
      .bi_pend_i       (bi_pend),
      .bi_pend_lines_i (bi_pend_lines),
      .rc_line_valid_i (rc_line_valid),
      .rc_line_i       (rc_line),
      .rc_sw_valid_i   (rc_sw_valid),
      .rc_sw_set_i     (rc_sw_set),
      .rc_sw_way_i     (rc_sw_way),
      .rc_store_valid_i(rc_store_valid),
      .rc_store_hart_i (rc_store_hart),
      .rc_store_line_i (rc_store_line),
      .rx_valid_o      (rx_valid),
      .rx_set_o        (rx_set),
      .rx_way_o        (rx_way),
      .prot_valid_o    (prot_valid),
      .prot_lines_o    (prot_lines),
      .prot_pause_o    (prot_pause)
  );

  // Store MSHRs that the clean waits for: those of the fencing hart, and those of either hart
  // whose line has arrived, as a load of the fencing hart may have read their stores. The
  // other hart's reads still waiting for memory do not hold the clean.
  reg [MSHR_N-1:0] clean_pend;
  integer clean_h;
  always @(*) begin
    clean_pend = store_seen;
    for (clean_h = 0; clean_h < NUM_HARTS; clean_h = clean_h + 1) begin
      if (clean_hart_i == clean_h[HART_W-1:0]) begin
        clean_pend = clean_pend | (store_pend & store_hart[clean_h*MSHR_N+:MSHR_N]);
      end
    end
  end

  jc_dc_clean u_clean (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clean_req_i  (clean_req_i),
      .clean_done_o (clean_done_o),
      .store_pend_i (clean_pend),
      .dirty_sets_i (dirty_sets),
      .wbb_unsent_i (wbb_unsent),
      .cl_valid_o   (cl_valid),
      .cl_set_o     (cl_set),
      .grant_i      (grant[DC_OP_CLEAN]),
      .rpt_valid_i  (rpt_valid && (rpt_op == DC_OP_CLEAN)),
      .rpt_outcome_i(rpt_outcome)
  );

  jc_dc_drainq #(
      .NUM_HARTS(NUM_HARTS)
  ) u_drainq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .st_valid_i      (dr_valid_i),
      .st_ready_o      (dr_ready_o),
      .st_hart_i       (dr_hart_i),
      .st_sq_idx_i     (dr_sq_idx_i),
      .st_addr_i       (dr_paddr_i),
      .st_mask_i       (dr_mask_i),
      .st_data_i       (dr_data_i),
      .dr_valid_o      (dq_valid),
      .dr_idx_o        (dq_idx),
      .dr_hart_o       (dq_hart),
      .dr_addr_o       (dq_addr),
      .dr_mask_o       (dq_mask),
      .dr_data_o       (dq_data),
      .grant_i         (grant[DC_OP_DRAIN]),
      .rpt_valid_i     (rpt_valid && (rpt_op == DC_OP_DRAIN)),
      .rpt_retry_i     (rpt_outcome == DC_OC_RETRY),
      .rpt_hart_i      (rpt_dr_hart),
      .park_i          (dr_park),
      .st_done_valid_o (dr_done_valid_o),
      .st_done_sq_idx_o(dr_done_sq_idx_o)
  );

  jc_dc_walk #(
      .NUM_HARTS(NUM_HARTS)
  ) u_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ptw_req_valid_i (ptw_req_valid_i),
      .ptw_req_ready_o (ptw_req_ready_o),
      .ptw_req_id_i    (ptw_req_id_i),
      .ptw_req_hart_i  (ptw_req_hart_i),
      .ptw_req_paddr_i (ptw_req_paddr_i),
      .ptw_req_nomiss_i(ptw_req_nomiss_i),
      .ptw_req_ra_i    (ptw_req_ra_i),
      .ptw_rsp_valid_o (ptw_rsp_valid_o),
      .ptw_rsp_id_o    (ptw_rsp_id_o),
      .ptw_rsp_data_o  (ptw_rsp_data_o),
      .ptw_rsp_err_o   (ptw_rsp_err_o),
      .ptw_rsp_miss_o  (ptw_rsp_miss_o),
      .ptw_rsp_poison_o(ptw_rsp_poison_o),
      .wk_valid_o      (wk_valid),
      .wk_id_o         (wk_id),
      .wk_hart_o       (wk_hart),
      .wk_paddr_o      (wk_paddr),
      .wk_nomiss_o     (wk_nomiss),
      .wk_ra_o         (wk_ra),
      .wk_starved_o    (wk_starved),
      .grant_i         (grant[DC_OP_WALK]),
      .rpt_valid_i     (rpt_valid && (rpt_op == DC_OP_WALK)),
      .rpt_id_i        (rpt_ref[0]),
      .rpt_outcome_i   (rpt_outcome),
      .rpt_data_i      (rpt_data),
      .rpt_mshr_i      (rpt_mshr),
      .rpt_aborted_i   (rpt_aborted),
      .done_vec_i      (done_vec),
      .done_err_vec_i  (done_err_vec),
      .done_bi_vec_i   (done_bi_vec),
      .wk_hold_o       (wk_hold),
      .wk_harts_o      (wk_harts),
      .wk_rd_idx_o     (wk_rd_idx),
      .wk_rd_word_o    (wk_rd_word),
      .wk_rd_data_i    (wk_rd_data)
  );

  jc_dc_err u_err (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .e0_valid_i     (e0_valid),
      .e0_code_i      (e0_code),
      .e0_array_i     (e0_array),
      .e0_line_i      (e0_line),
      .e2_valid_i     (e2_valid),
      .e2_code_i      (e2_code),
      .e2_line_i      (e2_line),
      .ef_valid_i     (fevt_valid),
      .ef_code_i      (fevt_code),
      .ef_hart_i      (fevt_hart),
      .ef_line_i      (fevt_line),
      .err_evt_valid_o(err_evt_valid_o),
      .err_evt_code_o (err_evt_code_o),
      .err_evt_array_o(err_evt_array_o),
      .err_evt_hart_o (err_evt_hart_o),
      .err_evt_addr_o (err_evt_addr_o)
  );

endmodule
