// Main pipe: fills, drains, repairs, back-invalidates, cleans, locked accesses and walks

module jc_dc_mpipe (
    clk_i,
    rst_ni,
    inst_valid_i,
    inst_idx_i,
    inst_line_i,
    inst_has_store_i,
    rep_valid_i,
    rep_kind_i,
    rep_set_i,
    rep_way_i,
    rep_bank_i,
    rep_line_i,
    bi_valid_i,
    bi_slot_i,
    bi_line_i,
    bi_served_i,
    lk_valid_i,
    lk_write_i,
    lk_rewrite_i,
    lk_hart_i,
    lk_paddr_i,
    lk_way_i,
    lk_data_i,
    cl_valid_i,
    cl_set_i,
    dr_valid_i,
    dr_idx_i,
    dr_hart_i,
    dr_addr_i,
    dr_mask_i,
    dr_data_i,
    wk_valid_i,
    wk_id_i,
    wk_hart_i,
    wk_paddr_i,
    wk_nomiss_i,
    wk_ra_i,
    wk_starved_i,
    grant_o,
    bi_arr_valid_i,
    bi_arr_line_i,
    lock_valid_i,
    lock_set_i,
    lock_way_i,
    rx_valid_i,
    rx_set_i,
    rx_way_i,
    ld_tg_valid_i,
    ld_tg_bank_i,
    busy_next_o,
    wbb_free_i,
    wbb_unsent_i,
    wbb_lines_i,
    wbb_alloc_idx_i,
    wbb_alloc_o,
    wbb_alloc_line_o,
    wbb_data_valid_o,
    wbb_data_idx_o,
    wbb_data_o,
    tag_set_o,
    tag_words_i,
    tag_valid_i,
    tag_dirty_i,
    tag_plru_i,
    tag_we_o,
    tag_way_o,
    tag_data_o,
    tag_install_o,
    line_we_o,
    line_set_o,
    line_way_o,
    line_valid_o,
    line_dirty_o,
    dirty_we_o,
    dirty_set_o,
    dirty_way_o,
    touch_valid_o,
    touch_set_o,
    touch_way_o,
    lock_set_valid_o,
    lock_set_set_o,
    lock_set_way_o,
    m_valid_o,
    m_kind_o,
    m_line_o,
    m_hart_o,
    m_ra_o,
    m_lock_o,
    m_word_o,
    m_mask_o,
    m_data_o,
    m_outcome_i,
    m_idx_i,
    inst_rd_idx_o,
    inst_data_i,
    rd_banks_o,
    rd_row_o,
    wr_banks_o,
    wr_row_o,
    wr_data_o,
    rdata_i,
    rpt_valid_o,
    rpt_op_o,
    rpt_ref_o,
    rpt_outcome_o,
    rpt_data_o,
    rpt_mshr_o,
    rpt_aborted_o,
    rq_valid_o,
    rq_kind_o,
    rq_set_o,
    rq_way_o,
    rq_bank_o,
    rq_line_o,
    rc_line_valid_o,
    rc_line_o,
    rc_sw_valid_o,
    rc_sw_set_o,
    rc_sw_way_o,
    rc_store_valid_o,
    rc_store_hart_o,
    rc_store_line_o,
    lev_valid_o,
    lev_kind_o,
    lev_hart_o,
    lev_line_o,
    e0_valid_o,
    e0_code_o,
    e0_array_o,
    e0_line_o,
    e2_valid_o,
    e2_code_o,
    e2_line_o
);

  `include "jc_params.vh"
  `include "jc_apb.vh"
  `include "jc_dc_defs.vh"

  localparam CNT_W = 4;
  localparam REF_W = 4;
  localparam [L1D_BANKS-1:0] NO_BANKS = {L1D_BANKS{1'b0}};
  localparam [L1D_BANKS-1:0] ALL_BANKS = {L1D_BANKS{1'b1}};

  input wire clk_i;
  input wire rst_ni;

  // Requesters
  input wire inst_valid_i;
  input wire [MSHR_IDX_W-1:0] inst_idx_i;
  input wire [LINE_ADDR_W-1:0] inst_line_i;
  input wire [MSHR_N-1:0] inst_has_store_i;
  input wire rep_valid_i;
  input wire [DC_RK_W-1:0] rep_kind_i;
  input wire [L1D_SET_W-1:0] rep_set_i;
  input wire [DC_WAY_W-1:0] rep_way_i;
  input wire [L1D_BANK_W-1:0] rep_bank_i;
  input wire [LINE_ADDR_W-1:0] rep_line_i;
  input wire bi_valid_i;
  input wire [DC_BI_IDX_W-1:0] bi_slot_i;
  input wire [LINE_ADDR_W-1:0] bi_line_i;
  input wire bi_served_i;
  input wire lk_valid_i;
  input wire lk_write_i;
  input wire lk_rewrite_i;
  input wire [HART_W-1:0] lk_hart_i;
  input wire [PADDR_W-1:3] lk_paddr_i;
  input wire [DC_WAY_W-1:0] lk_way_i;
  input wire [XLEN-1:0] lk_data_i;
  input wire cl_valid_i;
  input wire [L1D_SET_W-1:0] cl_set_i;
  input wire dr_valid_i;
  input wire [DC_DQ_IDX_W-1:0] dr_idx_i;
  input wire [HART_W-1:0] dr_hart_i;
  input wire [PADDR_W-1:3] dr_addr_i;
  input wire [DC_WORD_BYTES-1:0] dr_mask_i;
  input wire [XLEN-1:0] dr_data_i;
  input wire wk_valid_i;
  input wire [0:0] wk_id_i;
  input wire [HART_W-1:0] wk_hart_i;
  input wire [PADDR_W-1:3] wk_paddr_i;
  input wire wk_nomiss_i;
  input wire wk_ra_i;
  input wire wk_starved_i;
  output wire [DC_REQ_N-1:0] grant_o;

  // Conditions from outside the pipe
  input wire bi_arr_valid_i;
  input wire [LINE_ADDR_W-1:0] bi_arr_line_i;
  input wire lock_valid_i;
  input wire [L1D_SET_W-1:0] lock_set_i;
  input wire [DC_WAY_W-1:0] lock_way_i;
  input wire [MAX_HARTS-1:0] rx_valid_i;
  input wire [MAX_HARTS*L1D_SET_W-1:0] rx_set_i;
  input wire [MAX_HARTS*DC_WAY_W-1:0] rx_way_i;
  input wire [1:0] ld_tg_valid_i;
  input wire [2*L1D_BANK_W-1:0] ld_tg_bank_i;
  output wire [L1D_BANKS-1:0] busy_next_o;

  // Write-back buffer
  input wire [CNT_W-1:0] wbb_free_i;
  input wire [WBB_N-1:0] wbb_unsent_i;
  input wire [WBB_N*LINE_ADDR_W-1:0] wbb_lines_i;
  input wire [WBB_IDX_W-1:0] wbb_alloc_idx_i;
  output wire wbb_alloc_o;
  output wire [LINE_ADDR_W-1:0] wbb_alloc_line_o;
  output wire wbb_data_valid_o;
  output wire [WBB_IDX_W-1:0] wbb_data_idx_o;
  output wire [DC_LINE_DATA_W-1:0] wbb_data_o;

  // Tag port
  output wire [L1D_SET_W-1:0] tag_set_o;
  input wire [L1D_WAYS*DC_TAG_WORD_W-1:0] tag_words_i;
  input wire [L1D_WAYS-1:0] tag_valid_i;
  input wire [L1D_WAYS-1:0] tag_dirty_i;
  input wire [DC_PLRU_W-1:0] tag_plru_i;
  output wire tag_we_o;
  output wire [DC_WAY_W-1:0] tag_way_o;
  output wire [L1D_TAG_W-1:0] tag_data_o;
  output wire tag_install_o;
  output wire line_we_o;
  output wire [L1D_SET_W-1:0] line_set_o;
  output wire [DC_WAY_W-1:0] line_way_o;
  output wire line_valid_o;
  output wire line_dirty_o;
  output wire dirty_we_o;
  output wire [L1D_SET_W-1:0] dirty_set_o;
  output wire [DC_WAY_W-1:0] dirty_way_o;
  output wire touch_valid_o;
  output wire [L1D_SET_W-1:0] touch_set_o;
  output wire [DC_WAY_W-1:0] touch_way_o;
  output wire lock_set_valid_o;
  output wire [L1D_SET_W-1:0] lock_set_set_o;
  output wire [DC_WAY_W-1:0] lock_set_way_o;

  // MSHR request in MP1 and fill data in MP2
  output wire m_valid_o;
  output wire [DC_MK_W-1:0] m_kind_o;
  output wire [LINE_ADDR_W-1:0] m_line_o;
  output wire [HART_W-1:0] m_hart_o;
  output wire m_ra_o;
  output wire m_lock_o;
  output wire [L1D_BANK_W-1:0] m_word_o;
  output wire [DC_WORD_BYTES-1:0] m_mask_o;
  output wire [XLEN-1:0] m_data_o;
  input wire [DC_MO_W-1:0] m_outcome_i;
  input wire [MSHR_IDX_W-1:0] m_idx_i;
  output wire [MSHR_IDX_W-1:0] inst_rd_idx_o;
  input wire [DC_LINE_DATA_W-1:0] inst_data_i;

  // Banks
  output wire [L1D_BANKS-1:0] rd_banks_o;
  output wire [DC_ROW_W-1:0] rd_row_o;
  output wire [L1D_BANKS-1:0] wr_banks_o;
  output wire [DC_ROW_W-1:0] wr_row_o;
  output wire [L1D_BANKS*ECC_WORD_W-1:0] wr_data_o;
  input wire [L1D_BANKS*ECC_WORD_W-1:0] rdata_i;

  // Report in MP2
  output wire rpt_valid_o;
  output wire [DC_OP_W-1:0] rpt_op_o;
  output wire [REF_W-1:0] rpt_ref_o;
  output wire [DC_OC_W-1:0] rpt_outcome_o;
  output wire [XLEN-1:0] rpt_data_o;
  output wire [MSHR_IDX_W-1:0] rpt_mshr_o;
  output wire rpt_aborted_o;

  // Repair request from MP2
  output wire rq_valid_o;
  output wire [DC_RK_W-1:0] rq_kind_o;
  output wire [L1D_SET_W-1:0] rq_set_o;
  output wire [DC_WAY_W-1:0] rq_way_o;
  output wire [L1D_BANK_W-1:0] rq_bank_o;
  output wire [LINE_ADDR_W-1:0] rq_line_o;

  // Reservation clears
  output wire rc_line_valid_o;
  output wire [LINE_ADDR_W-1:0] rc_line_o;
  output wire rc_sw_valid_o;
  output wire [L1D_SET_W-1:0] rc_sw_set_o;
  output wire [DC_WAY_W-1:0] rc_sw_way_o;
  output wire rc_store_valid_o;
  output wire [HART_W-1:0] rc_store_hart_o;
  output wire [LINE_ADDR_W-1:0] rc_store_line_o;

  // Line events and error events
  output reg [1:0] lev_valid_o;
  output wire [1:0] lev_kind_o;
  output reg [2*HART_W-1:0] lev_hart_o;
  output reg [2*LINE_ADDR_W-1:0] lev_line_o;
  output wire e0_valid_o;
  output wire [APB_ERR_EVT_W-1:0] e0_code_o;
  output wire [APB_ARRAY_W-1:0] e0_array_o;
  output wire [LINE_ADDR_W-1:0] e0_line_o;
  output wire e2_valid_o;
  output wire [APB_ERR_EVT_W-1:0] e2_code_o;
  output wire [LINE_ADDR_W-1:0] e2_line_o;

  // ---------------------------------------------------------------- requests
  function [L1D_BANKS-1:0] bank_bit;
    input [L1D_BANK_W-1:0] bank;
    begin
      bank_bit = {{(L1D_BANKS - 1) {1'b0}}, 1'b1} << bank;
    end
  endfunction

  wire rep_scrub = (rep_kind_i == DC_RK_SCRUB);
  wire [L1D_BANK_W-1:0] lk_bank = lk_paddr_i[LINE_OFF_W-1:3];
  wire [L1D_SET_W-1:0] lk_set = lk_paddr_i[LINE_OFF_W+:L1D_SET_W];
  wire [L1D_BANK_W-1:0] dr_bank = dr_addr_i[LINE_OFF_W-1:3];
  wire [L1D_SET_W-1:0] dr_set = dr_addr_i[LINE_OFF_W+:L1D_SET_W];
  wire [L1D_BANK_W-1:0] wk_bank = wk_paddr_i[LINE_OFF_W-1:3];
  wire [L1D_SET_W-1:0] wk_set = wk_paddr_i[LINE_OFF_W+:L1D_SET_W];

  wire [DC_REQ_N-1:0] req_valid = {
    wk_valid_i,
    dr_valid_i,
    cl_valid_i,
    lk_valid_i && lk_write_i,
    lk_valid_i && !lk_write_i,
    bi_valid_i,
    rep_valid_i,
    inst_valid_i
  };
  wire [DC_REQ_N*L1D_SET_W-1:0] req_set = {
    wk_set,
    dr_set,
    cl_set_i,
    lk_set,
    lk_set,
    bi_line_i[L1D_SET_W-1:0],
    rep_set_i,
    inst_line_i[L1D_SET_W-1:0]
  };
  wire [DC_REQ_N*L1D_BANKS-1:0] req_rd = {
    bank_bit(wk_bank),
    bank_bit(dr_bank),
    ALL_BANKS,
    NO_BANKS,
    bank_bit(lk_bank),
    ALL_BANKS,
    rep_scrub ? bank_bit(rep_bank_i) : NO_BANKS,
    ALL_BANKS
  };
  wire [DC_REQ_N-1:0] req_exact = {
    1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, rep_kind_i == DC_RK_INVAL, 1'b1
  };
  wire [DC_REQ_N-1:0] req_wbb = {1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1};

  // Sets that hold an unsent write-back, so that a line has at most one unsent write-back
  reg [DC_REQ_N-1:0] req_wbset;
  integer req_index;
  integer wbb_index;

  always @(*) begin
    for (req_index = 0; req_index < DC_REQ_N; req_index = req_index + 1) begin
      req_wbset[req_index] = 1'b0;
      for (wbb_index = 0; wbb_index < WBB_N; wbb_index = wbb_index + 1) begin
        if (req_wbb[req_index] && wbb_unsent_i[wbb_index] &&
            (wbb_lines_i[wbb_index*LINE_ADDR_W+:L1D_SET_W] == req_set[req_index*L1D_SET_W+:L1D_SET_W])) begin
          req_wbset[req_index] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- stage registers
  reg mp0_v;
  reg [DC_OP_W-1:0] mp0_op;
  reg [1:0] mp0_sub;
  reg [LINE_ADDR_W-1:0] mp0_line;
  reg [L1D_SET_W-1:0] mp0_set;
  reg [L1D_BANK_W-1:0] mp0_bank;
  reg [DC_WAY_W-1:0] mp0_way;
  reg [REF_W-1:0] mp0_ref;
  reg [HART_W-1:0] mp0_hart;
  reg [DC_WORD_BYTES-1:0] mp0_mask;
  reg [XLEN-1:0] mp0_data;
  reg mp0_flag;
  reg mp0_cancel;
  reg [L1D_BANKS-1:0] mp0_wr_res;

  reg mp1_v;
  reg [DC_OP_W-1:0] mp1_op;
  reg [1:0] mp1_sub;
  reg [LINE_ADDR_W-1:0] mp1_line;
  reg [L1D_SET_W-1:0] mp1_set;
  reg [L1D_BANK_W-1:0] mp1_bank;
  reg [DC_WAY_W-1:0] mp1_way;
  reg [REF_W-1:0] mp1_ref;
  reg [HART_W-1:0] mp1_hart;
  reg [DC_WORD_BYTES-1:0] mp1_mask;
  reg [XLEN-1:0] mp1_data;
  reg mp1_flag;
  reg mp1_cancel;
  reg mp1_retry;
  reg mp1_hit;
  reg mp1_dirty;
  reg mp1_miss_mshr;
  reg [DC_OC_W-1:0] mp1_oc;
  reg [LINE_ADDR_W-1:0] mp1_vict_line;
  reg mp1_wb;
  reg [WBB_IDX_W-1:0] mp1_wbb_idx;
  reg mp1_aborted;
  reg [L1D_BANKS-1:0] mp1_rd;
  reg [L1D_BANKS-1:0] mp1_wr;

  reg mp2_v;
  reg [DC_OP_W-1:0] mp2_op;
  reg [1:0] mp2_sub;
  reg [LINE_ADDR_W-1:0] mp2_line;
  reg [L1D_SET_W-1:0] mp2_set;
  reg [L1D_BANK_W-1:0] mp2_bank;
  reg [DC_WAY_W-1:0] mp2_way;
  reg [REF_W-1:0] mp2_ref;
  reg [HART_W-1:0] mp2_hart;
  reg [DC_WORD_BYTES-1:0] mp2_mask;
  reg [XLEN-1:0] mp2_data;
  reg mp2_flag;
  reg mp2_cancel;
  reg mp2_retry;
  reg mp2_hit;
  reg mp2_dirty;
  reg [DC_OC_W-1:0] mp2_oc;
  reg [LINE_ADDR_W-1:0] mp2_vict_line;
  reg mp2_wb;
  reg [WBB_IDX_W-1:0] mp2_wbb_idx;
  reg mp2_aborted;
  reg [L1D_BANKS-1:0] mp2_wr;
  reg [DC_MO_W-1:0] mp2_m_outcome;
  reg [MSHR_IDX_W-1:0] mp2_m_idx;

  // ---------------------------------------------------------------- arbiter
  wire mp0_writer = (mp0_op == DC_OP_DRAIN) || (mp0_op == DC_OP_LOCKWR);
  wire mp1_writer = (mp1_op == DC_OP_DRAIN) || (mp1_op == DC_OP_LOCKWR);
  wire mp0_needs_wbb = (mp0_op == DC_OP_INSTALL) || (mp0_op == DC_OP_BI) || (mp0_op == DC_OP_CLEAN);

  jc_dc_mparb u_arb (
      .req_valid_i (req_valid),
      .req_set_i   (req_set),
      .req_rd_i    (req_rd),
      .req_exact_i (req_exact),
      .req_wbb_i   (req_wbb),
      .req_wbset_i (req_wbset),
      .inst_bi_i   (bi_arr_valid_i && (bi_arr_line_i == inst_line_i)),
      .mp0_valid_i (mp0_v),
      .mp0_set_i   (mp0_set),
      .mp0_wr_i    (mp0_wr_res),
      .mp0_writer_i(mp0_writer),
      .mp0_wbb_i   (mp0_needs_wbb),
      .mp1_valid_i (mp1_v),
      .mp1_set_i   (mp1_set),
      .mp1_writer_i(mp1_writer),
      .wbb_free_i  (wbb_free_i),
      .grant_o     (grant_o)
  );

  // Operation entering MP0
  reg [DC_OP_W-1:0] g_op;
  reg [1:0] g_sub;
  reg [LINE_ADDR_W-1:0] g_line;
  reg [L1D_SET_W-1:0] g_set;
  reg [L1D_BANK_W-1:0] g_bank;
  reg [DC_WAY_W-1:0] g_way;
  reg [REF_W-1:0] g_ref;
  reg [HART_W-1:0] g_hart;
  reg [DC_WORD_BYTES-1:0] g_mask;
  reg [XLEN-1:0] g_data;
  reg g_flag;
  reg [L1D_BANKS-1:0] g_rd;
  reg [L1D_BANKS-1:0] g_wr;

  always @(*) begin
    g_op   = DC_OP_INSTALL;
    g_sub  = 2'd0;
    g_line = inst_line_i;
    g_set  = inst_line_i[L1D_SET_W-1:0];
    g_bank = {L1D_BANK_W{1'b0}};
    g_way  = {DC_WAY_W{1'b0}};
    g_ref  = inst_idx_i;
    g_hart = {HART_W{1'b0}};
    g_mask = {DC_WORD_BYTES{1'b0}};
    g_data = {XLEN{1'b0}};
    g_flag = 1'b0;
    g_rd   = ALL_BANKS;
    g_wr   = ALL_BANKS;
    if (grant_o[DC_OP_REPAIR]) begin
      g_op   = DC_OP_REPAIR;
      g_sub  = rep_kind_i;
      g_line = rep_line_i;
      g_set  = rep_set_i;
      g_bank = rep_bank_i;
      g_way  = rep_way_i;
      g_ref  = {REF_W{1'b0}};
      g_flag = 1'b0;
      g_rd   = rep_scrub ? bank_bit(rep_bank_i) : NO_BANKS;
      g_wr   = g_rd;
    end else if (grant_o[DC_OP_BI]) begin
      g_op   = DC_OP_BI;
      g_line = bi_line_i;
      g_set  = bi_line_i[L1D_SET_W-1:0];
      g_ref  = {{(REF_W - DC_BI_IDX_W) {1'b0}}, bi_slot_i};
      g_flag = bi_served_i;
      g_wr   = NO_BANKS;
    end else if (grant_o[DC_OP_LOCKRD] || grant_o[DC_OP_LOCKWR]) begin
      g_op   = lk_write_i ? DC_OP_LOCKWR : DC_OP_LOCKRD;
      g_line = lk_paddr_i[PADDR_W-1:LINE_OFF_W];
      g_set  = lk_set;
      g_bank = lk_bank;
      g_way  = lk_way_i;
      g_ref  = {REF_W{1'b0}};
      g_hart = lk_hart_i;
      g_data = lk_data_i;
      g_flag = lk_rewrite_i;
      g_rd   = lk_write_i ? NO_BANKS : bank_bit(lk_bank);
      g_wr   = lk_write_i ? bank_bit(lk_bank) : NO_BANKS;
    end else if (grant_o[DC_OP_CLEAN]) begin
      g_op   = DC_OP_CLEAN;
      g_line = {{(LINE_ADDR_W - L1D_SET_W) {1'b0}}, cl_set_i};
      g_set  = cl_set_i;
      g_ref  = {REF_W{1'b0}};
      g_flag = 1'b0;
      g_wr   = NO_BANKS;
    end else if (grant_o[DC_OP_DRAIN]) begin
      g_op   = DC_OP_DRAIN;
      g_line = dr_addr_i[PADDR_W-1:LINE_OFF_W];
      g_set  = dr_set;
      g_bank = dr_bank;
      g_ref  = {{(REF_W - HART_W - DC_DQ_IDX_W) {1'b0}}, dr_hart_i, dr_idx_i};
      g_hart = dr_hart_i;
      g_mask = dr_mask_i;
      g_data = dr_data_i;
      g_flag = 1'b0;
      g_rd   = bank_bit(dr_bank);
      g_wr   = bank_bit(dr_bank);
    end else if (grant_o[DC_OP_WALK]) begin
      g_op   = DC_OP_WALK;
      g_sub  = {wk_ra_i, wk_nomiss_i};
      g_hart = wk_hart_i;
      g_line = wk_paddr_i[PADDR_W-1:LINE_OFF_W];
      g_set  = wk_set;
      g_bank = wk_bank;
      g_ref  = {{(REF_W - 1) {1'b0}}, wk_id_i};
      g_flag = wk_starved_i;
      g_rd   = bank_bit(wk_bank);
      g_wr   = NO_BANKS;
    end
  end

  // ---------------------------------------------------------------- MP0 lookup
  wire d_retry;
  wire d_hit;
  wire d_dirty;
  wire [DC_WAY_W-1:0] d_way;
  wire d_miss_mshr;
  wire [DC_OC_W-1:0] d_oc;
  wire [LINE_ADDR_W-1:0] d_vict_line;
  wire d_wb;
  wire d_evict;
  wire d_aborted;
  wire d_lock;
  wire d_touch;
  wire [L1D_BANKS-1:0] d_rd;
  wire [L1D_BANKS-1:0] d_wr;
  wire [DC_WAY_W-1:0] hit_way;
  wire [DC_WAY_W-1:0] vict_way;

  assign tag_set_o = mp0_set;

  jc_dc_mp0 u_mp0 (
      .mp0_v_i         (mp0_v),
      .mp0_cancel_i    (mp0_cancel),
      .mp0_op_i        (mp0_op),
      .mp0_sub_i       (mp0_sub),
      .mp0_line_i      (mp0_line),
      .mp0_set_i       (mp0_set),
      .mp0_bank_i      (mp0_bank),
      .mp0_way_i       (mp0_way),
      .mp0_ref_i       (mp0_ref),
      .mp0_flag_i      (mp0_flag),
      .inst_has_store_i(inst_has_store_i),
      .tag_words_i     (tag_words_i),
      .tag_valid_i     (tag_valid_i),
      .tag_dirty_i     (tag_dirty_i),
      .tag_plru_i      (tag_plru_i),
      .lock_valid_i    (lock_valid_i),
      .lock_set_i      (lock_set_i),
      .lock_way_i      (lock_way_i),
      .rx_valid_i      (rx_valid_i),
      .rx_set_i        (rx_set_i),
      .rx_way_i        (rx_way_i),
      .ld_tg_valid_i   (ld_tg_valid_i),
      .ld_tg_bank_i    (ld_tg_bank_i),
      .d_retry_o       (d_retry),
      .d_hit_o         (d_hit),
      .d_dirty_o       (d_dirty),
      .d_way_o         (d_way),
      .d_miss_mshr_o   (d_miss_mshr),
      .d_oc_o          (d_oc),
      .d_vict_line_o   (d_vict_line),
      .d_wb_o          (d_wb),
      .d_evict_o       (d_evict),
      .d_aborted_o     (d_aborted),
      .d_lock_o        (d_lock),
      .d_touch_o       (d_touch),
      .d_rd_o          (d_rd),
      .d_wr_o          (d_wr),
      .tag_we_o        (tag_we_o),
      .tag_way_o       (tag_way_o),
      .tag_data_o      (tag_data_o),
      .tag_install_o   (tag_install_o),
      .line_we_o       (line_we_o),
      .line_way_o      (line_way_o),
      .line_valid_o    (line_valid_o),
      .line_dirty_o    (line_dirty_o),
      .rc_line_valid_o (rc_line_valid_o),
      .rc_line_o       (rc_line_o),
      .rc_sw_valid_o   (rc_sw_valid_o),
      .rc_sw_way_o     (rc_sw_way_o),
      .e0_valid_o      (e0_valid_o),
      .e0_code_o       (e0_code_o),
      .e0_array_o      (e0_array_o),
      .e0_line_o       (e0_line_o),
      .hit_way_o       (hit_way),
      .vict_way_o      (vict_way)
  );

  assign line_set_o = mp0_set;
  assign rc_sw_set_o = mp0_set;
  assign touch_valid_o = d_touch;
  assign touch_set_o = mp0_set;
  assign touch_way_o = vict_way;
  assign lock_set_valid_o = d_lock;
  assign lock_set_set_o = mp0_set;
  assign lock_set_way_o = hit_way;
  assign wbb_alloc_o = d_wb;
  assign wbb_alloc_line_o = d_vict_line;

  // Loads lose the banks that the main pipe uses next cycle
  assign busy_next_o = d_rd | (mp1_v ? mp1_wr : NO_BANKS);

  // ---------------------------------------------------------------- MP1
  assign rd_banks_o = mp1_v ? mp1_rd : NO_BANKS;
  assign rd_row_o = {mp1_set, mp1_way};

  // Defer a miss drain behind a drain of its hart that may retry in this cycle: a hit, whose word
  // check comes too late, or a retry or a failed merge. Merged bytes would show to loads before the
  // older store. The harts' stores need no order between them.
  wire mp2_drain_unsure = mp2_v && (mp2_op == DC_OP_DRAIN) && !mp2_cancel &&
      (mp2_hit || mp2_retry || (mp2_m_outcome != DC_MO_OK));
  wire mp1_defer = (mp1_op == DC_OP_DRAIN) && mp1_miss_mshr && mp2_drain_unsure && (mp1_hart == mp2_hart);

  assign m_valid_o = mp1_v && mp1_miss_mshr && !mp1_retry && !mp1_cancel && !mp1_defer;
  assign m_kind_o  = (mp1_op == DC_OP_DRAIN) ? DC_MK_STORE : DC_MK_TOUCH;
  assign m_line_o  = mp1_line;
  assign m_hart_o  = mp1_hart;
  assign m_ra_o    = (mp1_op == DC_OP_WALK) && mp1_sub[1];
  assign m_lock_o  = (mp1_op == DC_OP_LOCKRD);
  assign m_word_o  = mp1_bank;
  assign m_mask_o  = mp1_mask;
  assign m_data_o  = mp1_data;

  // ---------------------------------------------------------------- MP2
  wire [DC_LINE_DATA_W-1:0] fixed;
  wire [XLEN-1:0] word_fixed;
  wire w_write;
  wire w_dirty;
  wire w_store;
  wire drain_retry;

  assign inst_rd_idx_o = mp2_ref;

  jc_dc_mp2 u_mp2 (
      .mp2_v_i        (mp2_v),
      .mp2_retry_i    (mp2_retry),
      .mp2_cancel_i   (mp2_cancel),
      .mp2_op_i       (mp2_op),
      .mp2_sub_i      (mp2_sub),
      .mp2_line_i     (mp2_line),
      .mp2_vict_line_i(mp2_vict_line),
      .mp2_bank_i     (mp2_bank),
      .mp2_mask_i     (mp2_mask),
      .mp2_data_i     (mp2_data),
      .mp2_flag_i     (mp2_flag),
      .mp2_hit_i      (mp2_hit),
      .mp2_dirty_i    (mp2_dirty),
      .mp2_oc_i       (mp2_oc),
      .mp2_wb_i       (mp2_wb),
      .mp2_m_outcome_i(mp2_m_outcome),
      .rdata_i        (rdata_i),
      .fill_data_i    (inst_data_i),
      .fixed_o        (fixed),
      .word_fixed_o   (word_fixed),
      .wdata_o        (wr_data_o),
      .rpt_outcome_o  (rpt_outcome_o),
      .rq_valid_o     (rq_valid_o),
      .rq_kind_o      (rq_kind_o),
      .e2_valid_o     (e2_valid_o),
      .e2_code_o      (e2_code_o),
      .e2_line_o      (e2_line_o),
      .w_write_o      (w_write),
      .w_dirty_o      (w_dirty),
      .w_store_o      (w_store),
      .drain_retry_o  (drain_retry)
  );

  assign wr_banks_o = w_write ? mp2_wr : NO_BANKS;
  assign wr_row_o = {mp2_set, mp2_way};
  assign dirty_we_o = w_dirty;
  assign dirty_set_o = mp2_set;
  assign dirty_way_o = mp2_way;
  assign wbb_data_valid_o = mp2_v && mp2_wb && !mp2_retry;
  assign wbb_data_idx_o = mp2_wbb_idx;
  assign wbb_data_o = fixed;
  assign rc_store_valid_o = w_store;
  assign rc_store_hart_o = mp2_hart;
  assign rc_store_line_o = mp2_line;

  assign rq_set_o = mp2_set;
  assign rq_way_o = mp2_way;
  assign rq_bank_o = mp2_bank;
  assign rq_line_o = mp2_line;

  assign rpt_valid_o = mp2_v && !mp2_cancel;
  assign rpt_op_o = mp2_op;
  assign rpt_ref_o = mp2_ref;
  assign rpt_data_o = word_fixed;
  assign rpt_mshr_o = mp2_m_idx;
  assign rpt_aborted_o = mp2_aborted;

  // ---------------------------------------------------------------- stage flops
  wire grant_any = |grant_o;
  wire g_is_drain = grant_o[DC_OP_DRAIN];

  // A drain retry cancels every younger drain of its hart in the pipe
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mp0_v <= 1'b0;
      mp1_v <= 1'b0;
      mp2_v <= 1'b0;
      mp0_op <= DC_OP_INSTALL;
      mp1_op <= DC_OP_INSTALL;
      mp2_op <= DC_OP_INSTALL;
      mp0_cancel <= 1'b0;
      mp1_cancel <= 1'b0;
      mp2_cancel <= 1'b0;
      mp0_set <= {L1D_SET_W{1'b0}};
      mp1_set <= {L1D_SET_W{1'b0}};
      mp0_wr_res <= NO_BANKS;
      mp1_rd <= NO_BANKS;
      mp1_wr <= NO_BANKS;
      mp0_flag <= 1'b0;
    end else begin
      mp0_v <= grant_any;
      mp1_v <= mp0_v;
      mp2_v <= mp1_v;
      mp0_op <= g_op;
      mp1_op <= mp0_op;
      mp2_op <= mp1_op;
      mp0_cancel <= g_is_drain && drain_retry && (g_hart == mp2_hart);
      mp1_cancel <= mp0_cancel || ((mp0_op == DC_OP_DRAIN) && drain_retry && (mp0_hart == mp2_hart));
      mp2_cancel <= mp1_cancel || ((mp1_op == DC_OP_DRAIN) && drain_retry && (mp1_hart == mp2_hart));
      mp0_set <= g_set;
      mp1_set <= mp0_set;
      mp0_wr_res <= grant_any ? g_wr : NO_BANKS;
      mp1_rd <= d_rd;
      mp1_wr <= d_wr;
      mp0_flag <= g_flag;
    end
  end

  always @(posedge clk_i) begin
    mp0_sub <= g_sub;
    mp0_line <= g_line;
    mp0_bank <= g_bank;
    mp0_way <= g_way;
    mp0_ref <= g_ref;
    mp0_hart <= g_hart;
    mp0_mask <= g_mask;
    mp0_data <= g_data;

    mp1_sub <= mp0_sub;
    mp1_line <= mp0_line;
    mp1_bank <= mp0_bank;
    mp1_way <= d_way;
    mp1_ref <= mp0_ref;
    mp1_hart <= mp0_hart;
    mp1_mask <= mp0_mask;
    mp1_data <= mp0_data;
    mp1_flag <= mp0_flag;
    mp1_retry <= d_retry;
    mp1_hit <= d_hit;
    mp1_dirty <= d_dirty;
    mp1_miss_mshr <= d_miss_mshr;
    mp1_oc <= d_oc;
    mp1_vict_line <= d_vict_line;
    mp1_wb <= d_wb;
    mp1_wbb_idx <= wbb_alloc_idx_i;
    mp1_aborted <= d_aborted;

    mp2_sub <= mp1_sub;
    mp2_line <= mp1_line;
    mp2_set <= mp1_set;
    mp2_bank <= mp1_bank;
    mp2_way <= mp1_way;
    mp2_ref <= mp1_ref;
    mp2_hart <= mp1_hart;
    mp2_mask <= mp1_mask;
    mp2_data <= mp1_data;
    mp2_flag <= mp1_flag;
    mp2_retry <= mp1_retry || mp1_defer;
    mp2_hit <= mp1_hit;
    mp2_dirty <= mp1_dirty;
    mp2_oc <= mp1_oc;
    mp2_vict_line <= mp1_vict_line;
    mp2_wb <= mp1_wb;
    mp2_wbb_idx <= mp1_wbb_idx;
    mp2_aborted <= mp1_aborted;
    mp2_wr <= mp1_wr;
    mp2_m_outcome <= m_outcome_i;
    mp2_m_idx <= m_idx_i;
  end

  // Line events: lines that leave in MP0, writes in MP2
  assign lev_kind_o = {DC_LEV_STORE, DC_LEV_EVICT};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lev_valid_o <= 2'b00;
      lev_hart_o  <= {(2 * HART_W) {1'b0}};
      lev_line_o  <= {(2 * LINE_ADDR_W) {1'b0}};
    end else begin
      lev_valid_o <= {w_store, d_evict};
      lev_hart_o  <= {mp2_hart, {HART_W{1'b0}}};
      lev_line_o  <= {mp2_line, d_vict_line};
    end
  end

endmodule
