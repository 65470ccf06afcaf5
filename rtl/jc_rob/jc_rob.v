// Reorder buffer, commit, traps and CSRs

module jc_rob #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    boot_addr_i,
    hart_id_base_i,
    irq_mtip_i,
    irq_msip_i,
    irq_meip_i,
    irq_seip_i,
    mtime_i,
    cap_commit_i,
    rob_row_valid_o,
    rob_row_o,
    rob_used_o,
    ds_rob_alloc_i,
    ds_hart_i,
    ds_rob_row_i,
    ds_valid_i,
    ds_uop_i,
    ds_pdst_we_i,
    ds_pdst_i,
    ds_pdst_old_i,
    ds_done_i,
    ds_inv_i,
    ds_lq_i,
    ds_lq_idx_i,
    ds_sq_i,
    ds_sq_idx_i,
    head_valid_o,
    head_id_o,
    ex_cmp_valid_i,
    ex_cmp_hart_i,
    ex_cmp_rob_id_i,
    mem_cmp_valid_i,
    mem_cmp_hart_i,
    mem_cmp_rob_id_i,
    mem_cmp_exc_i,
    mem_cmp_cause_i,
    mem_cmp_tval_i,
    mem_cmp_line_i,
    mem_cmp_inv_i,
    mem_cmp_replay_i,
    fp_cmp_valid_i,
    fp_cmp_hart_i,
    fp_cmp_rob_id_i,
    fp_cmp_exc_i,
    fp_cmp_fflags_i,
    iq_inv_valid_i,
    iq_inv_hart_i,
    iq_inv_rob_id_i,
    fq_inv_valid_i,
    fq_inv_hart_i,
    fq_inv_rob_id_i,
    hx_valid_i,
    hx_hart_i,
    hx_rob_id_i,
    hx_rd_we_i,
    hx_prd_i,
    hx_rs1_i,
    hx_rs2_i,
    hx_wb_valid_o,
    hx_wb_prd_o,
    hx_wb_data_o,
    hx_wb_inv_o,
    brk_valid_i,
    brk_mispredict_i,
    res_hart_i,
    res_rob_id_i,
    res_taken_i,
    res_address_i,
    flush_valid_o,
    flush_hart_o,
    flush_pc_o,
    flush_ra_exit_o,
    cm_valid_o,
    cm_hart_o,
    cm_ra_o,
    cm_pdst_we_o,
    cm_fp_o,
    cm_rd_o,
    cm_pdst_o,
    cm_pdst_old_o,
    cm_lq_o,
    cm_lq_idx_o,
    cm_sq_o,
    cm_sq_idx_o,
    cm_br_valid_o,
    cm_br_hart_o,
    cm_br_bpq_o,
    cm_br_taken_o,
    cm_br_target_o,
    cm_br_kind_o,
    cm_br_train_o,
    rf_rd_valid_o,
    rf_rd_fp_o,
    rf_rd_preg_o,
    rf_rd_data_i,
    sq_lk_valid_o,
    sq_lk_idx_o,
    sq_lk_store_i,
    sq_lk_addr_i,
    sq_lk_mask_i,
    sq_lk_data_i,
    lsu_hold_req_i,
    hold_ack_o,
    drain_req_o,
    drain_done_i,
    dc_clean_req_o,
    dc_clean_hart_o,
    dc_clean_done_i,
    ic_inval_req_o,
    ic_inval_done_i,
    sfence_req_o,
    sfence_hart_o,
    sfence_vaddr_o,
    sfence_asid_o,
    sfence_all_addr_o,
    sfence_all_asid_o,
    sfence_done_i,
    sleep_o,
    sleep_next_o,
    wfi_stop_o,
    frm_o,
    csr_priv_o,
    csr_mprv_o,
    csr_mpp_o,
    csr_sum_o,
    csr_mxr_o,
    csr_satp_sv39_o,
    csr_satp_asid_o,
    csr_satp_ppn_o,
    pmp_wr_valid_o,
    pmp_wr_hart_o,
    pmp_wr_addr_o,
    pmp_wr_data_o,
    pmp_rd_hart_o,
    pmp_rd_addr_o,
    pmp_rd_data_i,
    err_evt_valid_o,
    err_evt_code_o,
    err_evt_array_o,
    err_evt_hart_o,
    err_evt_addr_o,
    fetch_fault_line_i,
    ra_mode_i,
    ra_exit_req_i,
    ra_exit_pc_i,
    ra_head_valid_o,
    ra_head_id_o,
    ra_head_pc_o,
    ra_head_lq_o,
    ra_head_dst_we_o,
    ra_head_dst_fp_o,
    ra_head_dst_preg_o,
    irq_pending_o,
    trc_valid_o,
    trc_hart_o,
    trc_pc_o,
    trc_insn_o,
    trc_trap_o,
    trc_intr_o,
    trc_cause_o,
    trc_tval_o,
    trc_rd_we_o,
    trc_rd_fp_o,
    trc_rd_o,
    trc_rd_data_o,
    trc_st_valid_o,
    trc_st_addr_o,
    trc_st_mask_o,
    trc_st_data_o,
    trc_fflags_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_apb.vh"
  `include "jc_rob_defs.vh"

  localparam NH = NUM_HARTS;
  localparam SL = ROB_SLOTS;
  localparam LN = COMMIT_W;
  localparam KW = ROB_SLOTS * ROB_KIND_W;

  input wire clk_i;
  input wire rst_ni;

  // Configuration, interrupts and timer
  input wire [NH*PADDR_W-1:0] boot_addr_i;
  input wire [XLEN-1:0] hart_id_base_i;
  input wire [NH-1:0] irq_mtip_i;
  input wire [NH-1:0] irq_msip_i;
  input wire [NH-1:0] irq_meip_i;
  input wire [NH-1:0] irq_seip_i;
  input wire [XLEN-1:0] mtime_i;
  input wire [NH*ROB_CAP_W-1:0] cap_commit_i;

  // Rows for rename
  output wire rob_row_valid_o;
  output wire [ROB_ROW_W-1:0] rob_row_o;
  output wire [NH*ROB_CNT_W-1:0] rob_used_o;

  // Dispatch of one row
  input wire ds_rob_alloc_i;
  input wire [HART_W-1:0] ds_hart_i;
  input wire [ROB_ROW_W-1:0] ds_rob_row_i;
  input wire [SL-1:0] ds_valid_i;
  input wire [SL*DU_W-1:0] ds_uop_i;
  input wire [SL-1:0] ds_pdst_we_i;
  input wire [SL*PREG_W-1:0] ds_pdst_i;
  input wire [SL*PREG_W-1:0] ds_pdst_old_i;
  input wire [SL-1:0] ds_done_i;
  input wire [SL-1:0] ds_inv_i;
  input wire [SL-1:0] ds_lq_i;
  input wire [SL*LQ_IDX_W-1:0] ds_lq_idx_i;
  input wire [SL-1:0] ds_sq_i;
  input wire [SL*SQ_IDX_W-1:0] ds_sq_idx_i;

  // Oldest instruction of each hart
  output wire [NH-1:0] head_valid_o;
  output wire [NH*ROB_ID_W-1:0] head_id_o;

  // Completions
  input wire [3:0] ex_cmp_valid_i;
  input wire [4*HART_W-1:0] ex_cmp_hart_i;
  input wire [4*ROB_ID_W-1:0] ex_cmp_rob_id_i;
  input wire [1:0] mem_cmp_valid_i;
  input wire [2*HART_W-1:0] mem_cmp_hart_i;
  input wire [2*ROB_ID_W-1:0] mem_cmp_rob_id_i;
  input wire [1:0] mem_cmp_exc_i;
  input wire [2*CAUSE_W-1:0] mem_cmp_cause_i;
  input wire [2*XLEN-1:0] mem_cmp_tval_i;
  input wire [2*LINE_ADDR_W-1:0] mem_cmp_line_i;
  input wire [1:0] mem_cmp_inv_i;
  input wire [1:0] mem_cmp_replay_i;
  input wire [1:0] fp_cmp_valid_i;
  input wire [2*HART_W-1:0] fp_cmp_hart_i;
  input wire [2*ROB_ID_W-1:0] fp_cmp_rob_id_i;
  input wire [1:0] fp_cmp_exc_i;
  input wire [2*FFLAGS_W-1:0] fp_cmp_fflags_i;
  input wire [1:0] iq_inv_valid_i;
  input wire [2*HART_W-1:0] iq_inv_hart_i;
  input wire [2*ROB_ID_W-1:0] iq_inv_rob_id_i;
  input wire fq_inv_valid_i;
  input wire [HART_W-1:0] fq_inv_hart_i;
  input wire [ROB_ID_W-1:0] fq_inv_rob_id_i;

  // Head operations (CSR and SYS) from the issue queue
  input wire hx_valid_i;
  input wire [HART_W-1:0] hx_hart_i;
  input wire [ROB_ID_W-1:0] hx_rob_id_i;
  input wire hx_rd_we_i;
  input wire [PREG_W-1:0] hx_prd_i;
  input wire [XLEN-1:0] hx_rs1_i;
  input wire [XLEN-1:0] hx_rs2_i;
  output reg hx_wb_valid_o;
  output reg [PREG_W-1:0] hx_wb_prd_o;
  output reg [XLEN-1:0] hx_wb_data_o;
  output reg hx_wb_inv_o;

  // Branch resolution and the kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [HART_W-1:0] res_hart_i;
  input wire [ROB_ID_W-1:0] res_rob_id_i;
  input wire res_taken_i;
  input wire [XLEN-1:0] res_address_i;
  output wire flush_valid_o;
  output wire [HART_W-1:0] flush_hart_o;
  output wire [PC_W-1:0] flush_pc_o;
  output wire flush_ra_exit_o;

  // Commit lanes
  output wire [LN-1:0] cm_valid_o;
  output wire [LN*HART_W-1:0] cm_hart_o;
  output wire [LN-1:0] cm_ra_o;
  output wire [LN-1:0] cm_pdst_we_o;
  output wire [LN-1:0] cm_fp_o;
  output wire [LN*AREG_W-1:0] cm_rd_o;
  output wire [LN*PREG_W-1:0] cm_pdst_o;
  output wire [LN*PREG_W-1:0] cm_pdst_old_o;
  output wire [LN-1:0] cm_lq_o;
  output wire [LN*LQ_IDX_W-1:0] cm_lq_idx_o;
  output wire [LN-1:0] cm_sq_o;
  output wire [LN*SQ_IDX_W-1:0] cm_sq_idx_o;
  output wire cm_br_valid_o;
  output wire [HART_W-1:0] cm_br_hart_o;
  output wire [BPQ_IDX_W-1:0] cm_br_bpq_o;
  output wire cm_br_taken_o;
  output wire [PC_W-1:0] cm_br_target_o;
  output wire [BR_KIND_W-1:0] cm_br_kind_o;
  output wire cm_br_train_o;

  // Trace reads of the register files and the store queue
  output wire [LN-1:0] rf_rd_valid_o;
  output wire [LN-1:0] rf_rd_fp_o;
  output wire [LN*PREG_W-1:0] rf_rd_preg_o;
  input wire [LN*XLEN-1:0] rf_rd_data_i;
  output wire [LN-1:0] sq_lk_valid_o;
  output wire [LN*SQ_IDX_W-1:0] sq_lk_idx_o;
  input wire [LN-1:0] sq_lk_store_i;
  input wire [LN*XLEN-1:0] sq_lk_addr_i;
  input wire [LN*8-1:0] sq_lk_mask_i;
  input wire [LN*XLEN-1:0] sq_lk_data_i;

  // Interrupt hold for I/O loads and atomics
  input wire [NH-1:0] lsu_hold_req_i;
  output wire [NH-1:0] hold_ack_o;

  // Fences
  output wire [NH-1:0] drain_req_o;
  input wire [NH-1:0] drain_done_i;
  output wire dc_clean_req_o;
  output wire [HART_W-1:0] dc_clean_hart_o;
  input wire dc_clean_done_i;
  output wire ic_inval_req_o;
  input wire ic_inval_done_i;
  output wire sfence_req_o;
  output wire [HART_W-1:0] sfence_hart_o;
  output wire [XLEN-1:0] sfence_vaddr_o;
  output wire [ASID_W-1:0] sfence_asid_o;
  output wire sfence_all_addr_o;
  output wire sfence_all_asid_o;
  input wire sfence_done_i;

  // Hart state for the front end and the FP unit
  output wire [NH-1:0] sleep_o;
  output wire [NH-1:0] sleep_next_o;
  output wire [NH-1:0] wfi_stop_o;
  output wire [NH*3-1:0] frm_o;

  // Translation and PMP state for jc_mmu and jc_fe
  output wire [NH*2-1:0] csr_priv_o;
  output wire [NH-1:0] csr_mprv_o;
  output wire [NH*2-1:0] csr_mpp_o;
  output wire [NH-1:0] csr_sum_o;
  output wire [NH-1:0] csr_mxr_o;
  output wire [NH-1:0] csr_satp_sv39_o;
  output wire [NH*ASID_W-1:0] csr_satp_asid_o;
  output wire [NH*SATP_PPN_W-1:0] csr_satp_ppn_o;
  output wire pmp_wr_valid_o;
  output wire [HART_W-1:0] pmp_wr_hart_o;
  output wire [CSR_W-1:0] pmp_wr_addr_o;
  output wire [XLEN-1:0] pmp_wr_data_o;
  output wire [HART_W-1:0] pmp_rd_hart_o;
  output wire [CSR_W-1:0] pmp_rd_addr_o;
  input wire [XLEN-1:0] pmp_rd_data_i;

  // Error event of a poisoned load's trap
  output wire err_evt_valid_o;
  output wire [APB_ERR_EVT_W-1:0] err_evt_code_o;
  output wire [APB_ARRAY_W-1:0] err_evt_array_o;
  output wire [HART_W-1:0] err_evt_hart_o;
  output wire [PADDR_W-1:0] err_evt_addr_o;

  // Line of the PTE that failed each hart's last fetch walk, from jc_fe
  input wire [NH*LINE_ADDR_W-1:0] fetch_fault_line_i;

  // Runahead
  input wire [NH-1:0] ra_mode_i;
  input wire [NH-1:0] ra_exit_req_i;
  input wire [NH*PC_W-1:0] ra_exit_pc_i;
  output wire [NH-1:0] ra_head_valid_o;
  output wire [NH*ROB_ID_W-1:0] ra_head_id_o;
  output wire [NH*PC_W-1:0] ra_head_pc_o;
  output wire [NH*LQ_IDX_W-1:0] ra_head_lq_o;
  output wire [NH-1:0] ra_head_dst_we_o;
  output wire [NH-1:0] ra_head_dst_fp_o;
  output wire [NH*PREG_W-1:0] ra_head_dst_preg_o;
  output wire [NH-1:0] irq_pending_o;

  // Commit trace
  output wire [LN-1:0] trc_valid_o;
  output wire [LN-1:0] trc_hart_o;
  output wire [LN*XLEN-1:0] trc_pc_o;
  output wire [LN*INSN_W-1:0] trc_insn_o;
  output wire [LN-1:0] trc_trap_o;
  output wire [LN-1:0] trc_intr_o;
  output wire [LN*CAUSE_W-1:0] trc_cause_o;
  output wire [LN*XLEN-1:0] trc_tval_o;
  output wire [LN-1:0] trc_rd_we_o;
  output wire [LN-1:0] trc_rd_fp_o;
  output wire [LN*AREG_W-1:0] trc_rd_o;
  output wire [LN*XLEN-1:0] trc_rd_data_o;
  output wire [LN-1:0] trc_st_valid_o;
  output wire [LN*XLEN-1:0] trc_st_addr_o;
  output wire [LN*8-1:0] trc_st_mask_o;
  output wire [LN*XLEN-1:0] trc_st_data_o;
  output wire [LN*FFLAGS_W-1:0] trc_fflags_o;

  genvar g;
  integer h;
  integer s;

  // Interrupt lines and the timer, registered once
  reg [NH-1:0] mtip_q;
  reg [NH-1:0] msip_q;
  reg [NH-1:0] meip_q;
  reg [NH-1:0] seip_q;
  reg [XLEN-1:0] mtime_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtip_q  <= {NH{1'b0}};
      msip_q  <= {NH{1'b0}};
      meip_q  <= {NH{1'b0}};
      seip_q  <= {NH{1'b0}};
      mtime_q <= {XLEN{1'b0}};
    end else begin
      mtip_q  <= irq_mtip_i;
      msip_q  <= irq_msip_i;
      meip_q  <= irq_meip_i;
      seip_q  <= irq_seip_i;
      mtime_q <= mtime_i;
    end
  end

  // Hart IDs, registered so that mhartid reads do not start at the input
  reg [NH*XLEN-1:0] hart_id_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hart_id_q <= {NH * XLEN{1'b0}};
    end else begin
      for (h = 0; h < NH; h = h + 1) begin
        hart_id_q[h*XLEN+:XLEN] <= hart_id_base_i + {{(XLEN - HART_W) {1'b0}}, h[HART_W-1:0]};
      end
    end
  end

  // Shared state declared ahead of its producers
  wire [NH-1:0] fl_out;
  reg [NH-1:0] flush_pend_q;
  wire [NH*ACT_W-1:0] act;
  wire [NH*SL-1:0] mask;
  wire [NH-1:0] any_row;
  wire [NH-1:0] ra_mode = ra_mode_i;
  wire [NH*PL_ROW_W-1:0] pay;
  wire [NH*2-1:0] priv;
  wire [NH-1:0] tvm;
  wire [NH-1:0] tw;
  wire [NH-1:0] tsr;

  // Kill of younger instructions by a mispredict
  wire [ROB_ROW_W-1:0] res_row = res_rob_id_i[ROB_ID_W-1:ROB_SLOT_W];
  wire trunc;

  // Row lists
  wire alloc_ok;
  wire [ROB_ROWS-1:0] row_valid;
  wire [ROB_ROWS*HART_W-1:0] row_hart;
  wire [ROB_ROWS*ROB_SEQ_W-1:0] row_seq;
  wire [ROB_ROWS-1:0] row_kill;
  wire [NH*ROB_ROW_W-1:0] head_row;
  wire [NH*ROB_SEQ_W-1:0] head_seq;
  wire [NH-1:0] nonempty;
  wire [NH-1:0] free_head;

  jc_rob_rows #(
      .NUM_HARTS(NUM_HARTS)
  ) u_rows (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .offer_valid_o(rob_row_valid_o),
      .offer_row_o  (rob_row_o),
      .alloc_i      (ds_rob_alloc_i),
      .alloc_hart_i (ds_hart_i),
      .alloc_row_i  (ds_rob_row_i),
      .alloc_ok_o   (alloc_ok),
      .free_head_i  (free_head),
      .trunc_i      (trunc),
      .trunc_hart_i (res_hart_i),
      .trunc_row_i  (res_row),
      .flush_i      (fl_out),
      .row_valid_o  (row_valid),
      .row_hart_o   (row_hart),
      .row_seq_o    (row_seq),
      .row_kill_o   (row_kill),
      .head_row_o   (head_row),
      .head_seq_o   (head_seq),
      .nonempty_o   (nonempty),
      .used_o       (rob_used_o)
  );

  assign trunc = brk_valid_i && brk_mispredict_i && row_valid[res_row] &&
      (row_hart[res_row*HART_W+:HART_W] == res_hart_i);

  // Slot state and payload of the dispatched row
  wire [SL-1:0] al_cmp;
  wire [SL-1:0] al_exc;
  wire [SL*CAUSE_W-1:0] al_cause;
  wire [SL*TSRC_W-1:0] al_tsrc;
  wire [SL*ROB_KIND_W-1:0] al_kind;
  wire [SL-1:0] al_fps;
  wire [SL-1:0] al_dyn;
  wire [SL-1:0] ds_rfp;
  wire [SL*PL_W-1:0] al_pay;
  reg [1:0] al_priv;
  reg al_tvm;
  reg al_tw;
  reg al_tsr;
  always @* begin
    al_priv = 2'd0;
    al_tvm = 1'b0;
    al_tw = 1'b0;
    al_tsr = 1'b0;
    for (h = 0; h < NH; h = h + 1) begin
      if (ds_hart_i == h[HART_W-1:0]) begin
        al_priv = priv[h*2+:2];
        al_tvm = tvm[h];
        al_tw = tw[h];
        al_tsr = tsr[h];
      end
    end
  end

  jc_rob_alloc u_alloc (
      .ds_uop_i     (ds_uop_i),
      .ds_pdst_we_i (ds_pdst_we_i),
      .ds_pdst_i    (ds_pdst_i),
      .ds_pdst_old_i(ds_pdst_old_i),
      .ds_done_i    (ds_done_i),
      .ds_lq_i      (ds_lq_i),
      .ds_lq_idx_i  (ds_lq_idx_i),
      .ds_sq_i      (ds_sq_i),
      .ds_sq_idx_i  (ds_sq_idx_i),
      .priv_i       (al_priv),
      .tvm_i        (al_tvm),
      .tw_i         (al_tw),
      .tsr_i        (al_tsr),
      .al_cmp_o     (al_cmp),
      .al_exc_o     (al_exc),
      .al_cause_o   (al_cause),
      .al_tsrc_o    (al_tsrc),
      .al_kind_o    (al_kind),
      .al_fps_o     (al_fps),
      .al_dyn_o     (al_dyn),
      .al_rfp_o     (ds_rfp),
      .al_pay_o     (al_pay)
  );

  // Payload RAM, one copy per hart so that both head rows are read every cycle
  generate
    for (g = 0; g < NH; g = g + 1) begin : g_pay
      jc_ram_1r1w #(
          .DEPTH(ROB_ROWS),
          .WIDTH(PL_ROW_W)
      ) u_pay (
          .clk_i  (clk_i),
          .re_i   (1'b1),
          .raddr_i(head_row[g*ROB_ROW_W+:ROB_ROW_W]),
          .rdata_o(pay[g*PL_ROW_W+:PL_ROW_W]),
          .we_i   (alloc_ok),
          .waddr_i(ds_rob_row_i),
          .wdata_i(al_pay)
      );
    end
  endgenerate

  // Head operation of the issue queue: CSR execution
  wire [NH*SL-1:0] hd_valid;
  wire [NH*SL-1:0] hd_cmp;
  wire [NH*SL-1:0] hd_exc;
  wire [NH*SL-1:0] hd_replay;
  wire [NH*SL-1:0] hd_inv;
  wire [NH*KW-1:0] hd_kind;
  wire [NH*SL-1:0] hd_fps;
  wire [NH*SL-1:0] hd_dyn;
  wire [NH*SL-1:0] hd_pwe;
  wire [NH*SL-1:0] hd_rfp;
  wire [NH*SL-1:0] hd_taken;
  wire [NH*SL*FFLAGS_W-1:0] hd_fflags;
  wire [NH*SL*CAUSE_W-1:0] hd_cause;
  wire [NH*SL*TSRC_W-1:0] hd_tsrc;

  wire [ROB_SLOT_W-1:0] hx_slot = hx_rob_id_i[ROB_SLOT_W-1:0];
  wire hx_live = hx_valid_i && row_valid[hx_rob_id_i[ROB_ID_W-1:ROB_SLOT_W]] &&
      (row_hart[hx_rob_id_i[ROB_ID_W-1:ROB_SLOT_W]*HART_W+:HART_W] == hx_hart_i);
  wire [NH*XLEN-1:0] ex_rdata;
  wire [NH-1:0] ex_illegal;
  wire [NH-1:0] ex_we;
  wire [NH*XLEN-1:0] ex_wdata;
  wire [NH-1:0] ex_flush;
  wire [NH-1:0] ex_satp;

  // Kind, mode and CSR result of the hart of the head operation
  reg [ROB_KIND_W-1:0] hx_kind;
  reg hx_ra;
  reg [XLEN-1:0] hx_rdata;
  reg hx_bad;
  always @* begin
    hx_kind = KIND_PLAIN;
    hx_ra = 1'b0;
    hx_rdata = {XLEN{1'b0}};
    hx_bad = 1'b0;
    for (h = 0; h < NH; h = h + 1) begin
      if (hx_hart_i == h[HART_W-1:0]) begin
        hx_kind = hd_kind[h*KW+hx_slot*ROB_KIND_W+:ROB_KIND_W];
        hx_ra = ra_mode[h];
        hx_rdata = ex_rdata[h*XLEN+:XLEN];
        hx_bad = ex_illegal[h];
      end
    end
  end

  wire hx_csr = hx_live && (hx_kind == KIND_CSR) && !hx_ra;
  wire hx_illegal = hx_csr && hx_bad;

  // CSR write waiting for its instruction to commit
  reg [NH-1:0] pend_we_q;
  reg [NH-1:0] pend_flush_q;
  reg [NH-1:0] pend_satp_q;
  reg [NH*CSR_W-1:0] pend_addr_q;
  reg [NH*XLEN-1:0] pend_data_q;
  reg [NH*XLEN-1:0] sf_rs1_q;
  reg [NH*XLEN-1:0] sf_rs2_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_we_q <= {NH{1'b0}};
      pend_flush_q <= {NH{1'b0}};
      pend_satp_q <= {NH{1'b0}};
      hx_wb_valid_o <= 1'b0;
      hx_wb_inv_o <= 1'b0;
    end else begin
      for (h = 0; h < NH; h = h + 1) begin
        if (fl_out[h]) begin
          pend_we_q[h] <= 1'b0;
        end else if (hx_csr && (hx_hart_i == h[HART_W-1:0])) begin
          pend_we_q[h] <= ex_we[h];
          pend_flush_q[h] <= ex_flush[h];
          pend_satp_q[h] <= ex_satp[h];
        end
      end
      hx_wb_valid_o <= hx_live && hx_rd_we_i;
      hx_wb_inv_o   <= hx_ra;
    end
  end

  always @(posedge clk_i) begin
    for (h = 0; h < NH; h = h + 1) begin
      if (hx_csr && (hx_hart_i == h[HART_W-1:0])) begin
        pend_addr_q[h*CSR_W+:CSR_W] <= pay[h*PL_ROW_W+hx_slot*PL_W+PL_INSN_LSB+20+:CSR_W];
        pend_data_q[h*XLEN+:XLEN]   <= ex_wdata[h*XLEN+:XLEN];
      end
      if (hx_live && (hx_kind == KIND_SFENCE) && (hx_hart_i == h[HART_W-1:0])) begin
        sf_rs1_q[h*XLEN+:XLEN] <= hx_rs1_i;
        sf_rs2_q[h*XLEN+:XLEN] <= hx_rs2_i;
      end
    end
    hx_wb_prd_o  <= hx_prd_i;
    hx_wb_data_o <= (hx_csr && !hx_illegal) ? hx_rdata : {XLEN{1'b0}};
  end

  // Slot state
  wire [NH*SL-1:0] cm_clear;

  jc_rob_slots #(
      .NUM_HARTS(NUM_HARTS)
  ) u_slots (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .row_valid_i     (row_valid),
      .row_hart_i      (row_hart),
      .row_kill_i      (row_kill),
      .head_row_i      (head_row),
      .al_valid_i      (alloc_ok),
      .al_row_i        (ds_rob_row_i),
      .al_slot_i       (ds_valid_i),
      .al_cmp_i        (al_cmp),
      .al_inv_i        (ds_inv_i),
      .al_exc_i        (al_exc),
      .al_cause_i      (al_cause),
      .al_tsrc_i       (al_tsrc),
      .al_kind_i       (al_kind),
      .al_fps_i        (al_fps),
      .al_dyn_i        (al_dyn),
      .al_pwe_i        (ds_pdst_we_i),
      .al_rfp_i        (ds_rfp),
      .ex_valid_i      (ex_cmp_valid_i),
      .ex_hart_i       (ex_cmp_hart_i),
      .ex_rob_id_i     (ex_cmp_rob_id_i),
      .mem_valid_i     (mem_cmp_valid_i),
      .mem_hart_i      (mem_cmp_hart_i),
      .mem_rob_id_i    (mem_cmp_rob_id_i),
      .mem_exc_i       (mem_cmp_exc_i),
      .mem_cause_i     (mem_cmp_cause_i),
      .mem_inv_i       (mem_cmp_inv_i),
      .mem_replay_i    (mem_cmp_replay_i),
      .fp_valid_i      (fp_cmp_valid_i),
      .fp_hart_i       (fp_cmp_hart_i),
      .fp_rob_id_i     (fp_cmp_rob_id_i),
      .fp_exc_i        (fp_cmp_exc_i),
      .fp_fflags_i     (fp_cmp_fflags_i),
      .iq_valid_i      ({fq_inv_valid_i, iq_inv_valid_i}),
      .iq_hart_i       ({fq_inv_hart_i, iq_inv_hart_i}),
      .iq_rob_id_i     ({fq_inv_rob_id_i, iq_inv_rob_id_i}),
      .hx_valid_i      (hx_valid_i),
      .hx_hart_i       (hx_hart_i),
      .hx_rob_id_i     (hx_rob_id_i),
      .hx_illegal_i    (hx_illegal),
      .hx_inv_i        (hx_ra),
      .res_valid_i     (brk_valid_i),
      .res_mispredict_i(brk_mispredict_i),
      .res_hart_i      (res_hart_i),
      .res_rob_id_i    (res_rob_id_i),
      .res_taken_i     (res_taken_i),
      .cm_mask_i       (cm_clear),
      .hd_valid_o      (hd_valid),
      .hd_cmp_o        (hd_cmp),
      .hd_exc_o        (hd_exc),
      .hd_replay_o     (hd_replay),
      .hd_inv_o        (hd_inv),
      .hd_kind_o       (hd_kind),
      .hd_fps_o        (hd_fps),
      .hd_dyn_o        (hd_dyn),
      .hd_pwe_o        (hd_pwe),
      .hd_rfp_o        (hd_rfp),
      .hd_taken_o      (hd_taken),
      .hd_fflags_o     (hd_fflags),
      .hd_cause_o      (hd_cause),
      .hd_tsrc_o       (hd_tsrc)
  );

  // Whole branch target addresses, written at resolution and read when the branch commits
  wire tgt_re;
  wire [ROB_ID_W-1:0] tgt_raddr;
  wire [XLEN-1:0] tgt_rdata;

  jc_ram_1r1w #(
      .DEPTH(ROB_ROWS * ROB_SLOTS),
      .WIDTH(XLEN)
  ) u_target (
      .clk_i  (clk_i),
      .re_i   (tgt_re),
      .raddr_i(tgt_raddr),
      .rdata_o(tgt_rdata),
      .we_i   (brk_valid_i),
      .waddr_i(res_rob_id_i),
      .wdata_i(res_address_i)
  );

  // Oldest memory exception of each hart
  wire [NH*XLEN-1:0] rec_tval;
  wire [NH*LINE_ADDR_W-1:0] rec_line;

  jc_rob_exc #(
      .NUM_HARTS(NUM_HARTS)
  ) u_exc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .row_valid_i   (row_valid),
      .row_hart_i    (row_hart),
      .row_seq_i     (row_seq),
      .head_seq_i    (head_seq),
      .mem_valid_i   (mem_cmp_valid_i),
      .mem_hart_i    (mem_cmp_hart_i),
      .mem_rob_id_i  (mem_cmp_rob_id_i),
      .mem_exc_i     (mem_cmp_exc_i),
      .mem_tval_i    (mem_cmp_tval_i),
      .mem_line_i    (mem_cmp_line_i),
      .trunc_i       (trunc),
      .trunc_hart_i  (res_hart_i),
      .trunc_rob_id_i(res_rob_id_i),
      .flush_i       (fl_out),
      .rec_tval_o    (rec_tval),
      .rec_line_o    (rec_line)
  );

  // CSR files
  wire [NH*ROB_LANE_CNT_W-1:0] cm_count;
  wire [NH*FFLAGS_W-1:0] cm_fflags;
  wire [NH*FFLAGS_W-1:0] csr_fflags;
  wire [NH-1:0] cm_fs_dirty;
  wire [NH-1:0] csr_wr;
  wire [NH-1:0] csr_mret;
  wire [NH-1:0] csr_sret;
  wire [NH-1:0] satp_wr;
  wire trap;
  wire trap_s;
  wire [HART_W-1:0] trap_hart;
  wire trap_intr;
  wire [CAUSE_W-1:0] trap_cause;
  wire [XLEN-1:0] trap_epc;
  wire [XLEN-1:0] trap_tval;
  wire trap_mem;
  wire [NH-1:0] fs_off;
  wire [NH-1:0] frm_bad;
  wire [NH*XLEN-1:0] mtvec;
  wire [NH*XLEN-1:0] mepc;
  wire [NH*XLEN-1:0] stvec;
  wire [NH*XLEN-1:0] sepc;
  wire [NH*16-1:0] medeleg;
  wire [NH*IRQ_BITS_W-1:0] mideleg;
  wire [NH-1:0] irq_take;
  wire [NH*CAUSE_W-1:0] irq_cause;
  wire [NH-1:0] wake;

  generate
    for (g = 0; g < NH; g = g + 1) begin : g_csr
      localparam [HART_W-1:0] ME = g;

      jc_rob_csr u_csr (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .hart_id_i    (hart_id_q[g*XLEN+:XLEN]),
          .mtime_i      (mtime_q),
          .irq_meip_i   (meip_q[g]),
          .irq_mtip_i   (mtip_q[g]),
          .irq_msip_i   (msip_q[g]),
          .irq_seip_i   (seip_q[g]),
          .ex_addr_i    (pay[g*PL_ROW_W+hx_slot*PL_W+PL_INSN_LSB+20+:CSR_W]),
          .ex_funct3_i  (pay[g*PL_ROW_W+hx_slot*PL_W+PL_INSN_LSB+12+:3]),
          .ex_field_i   (pay[g*PL_ROW_W+hx_slot*PL_W+PL_INSN_LSB+15+:5]),
          .ex_rs1_i     (hx_rs1_i),
          .ex_pmp_i     (pmp_rd_data_i),
          .ex_rdata_o   (ex_rdata[g*XLEN+:XLEN]),
          .ex_illegal_o (ex_illegal[g]),
          .ex_we_o      (ex_we[g]),
          .ex_wdata_o   (ex_wdata[g*XLEN+:XLEN]),
          .ex_flush_o   (ex_flush[g]),
          .ex_satp_o    (ex_satp[g]),
          .cm_count_i   (cm_count[g*ROB_LANE_CNT_W+:ROB_LANE_CNT_W]),
          .cm_fflags_i  (cm_fflags[g*FFLAGS_W+:FFLAGS_W]),
          .cm_fs_dirty_i(cm_fs_dirty[g]),
          .wr_valid_i   (csr_wr[g]),
          .wr_addr_i    (pend_addr_q[g*CSR_W+:CSR_W]),
          .wr_data_i    (pend_data_q[g*XLEN+:XLEN]),
          .satp_wr_i    (satp_wr[g]),
          .mret_i       (csr_mret[g]),
          .sret_i       (csr_sret[g]),
          .trap_i       (trap && (trap_hart == ME)),
          .trap_s_i     (trap_s),
          .trap_intr_i  (trap_intr),
          .trap_cause_i (trap_cause),
          .trap_epc_i   (trap_epc),
          .trap_tval_i  (trap_tval),
          .priv_o       (priv[g*2+:2]),
          .mprv_o       (csr_mprv_o[g]),
          .mpp_o        (csr_mpp_o[g*2+:2]),
          .sum_o        (csr_sum_o[g]),
          .mxr_o        (csr_mxr_o[g]),
          .tvm_o        (tvm[g]),
          .tw_o         (tw[g]),
          .tsr_o        (tsr[g]),
          .satp_sv39_o  (csr_satp_sv39_o[g]),
          .satp_asid_o  (csr_satp_asid_o[g*ASID_W+:ASID_W]),
          .satp_ppn_o   (csr_satp_ppn_o[g*SATP_PPN_W+:SATP_PPN_W]),
          .medeleg_o    (medeleg[g*16+:16]),
          .mideleg_o    (mideleg[g*IRQ_BITS_W+:IRQ_BITS_W]),
          .fs_off_o     (fs_off[g]),
          .frm_o        (frm_o[g*3+:3]),
          .fflags_o     (csr_fflags[g*FFLAGS_W+:FFLAGS_W]),
          .frm_bad_o    (frm_bad[g]),
          .mtvec_o      (mtvec[g*XLEN+:XLEN]),
          .mepc_o       (mepc[g*XLEN+:XLEN]),
          .stvec_o      (stvec[g*XLEN+:XLEN]),
          .sepc_o       (sepc[g*XLEN+:XLEN]),
          .irq_take_o   (irq_take[g]),
          .irq_cause_o  (irq_cause[g*CAUSE_W+:CAUSE_W]),
          .wake_o       (wake[g])
      );
    end
  endgenerate

  // Serial engine state
  wire eng_idle;
  wire [NH-1:0] eng_done;
  wire [NH-1:0] eng_locked;

  // Pipeline state from the commit stages
  wire [NH-1:0] cm_busy;
  wire [NH-1:0] next_pc_ok;

  // Hold of interrupts, runahead head and priority
  reg [NH-1:0] hold_ack_q;
  reg [NH-1:0] ra_head_q;
  reg [HART_W-1:0] prio_q;

  // Slots of each head row; the row of an empty hart may belong to the other hart
  reg [NH*SL-1:0] hd_live;
  always @* begin
    for (h = 0; h < NH; h = h + 1) begin
      hd_live[h*SL+:SL] = nonempty[h] ? hd_valid[h*SL+:SL] : {SL{1'b0}};
    end
  end

  // First valid slot of each head row
  reg [NH*ROB_SLOT_W-1:0] first_slot;
  reg [NH-1:0] row_has;
  always @* begin
    for (h = 0; h < NH; h = h + 1) begin
      first_slot[h*ROB_SLOT_W+:ROB_SLOT_W] = {ROB_SLOT_W{1'b0}};
      for (s = SL - 1; s >= 0; s = s - 1) begin
        if (hd_live[h*SL+s]) begin
          first_slot[h*ROB_SLOT_W+:ROB_SLOT_W] = s[ROB_SLOT_W-1:0];
        end
      end
      row_has[h] = (hd_live[h*SL+:SL] != {SL{1'b0}});
    end
  end
  assign any_row = row_has;

  // Head slot is a load still waiting
  reg [NH-1:0] first_load;
  always @* begin
    for (h = 0; h < NH; h = h + 1) begin
      first_load[h] = 1'b0;
      for (s = SL - 1; s >= 0; s = s - 1) begin
        if (hd_live[h*SL+s]) begin
          first_load[h] = (hd_kind[(h*SL+s)*ROB_KIND_W+:ROB_KIND_W] == KIND_LOAD) &&
              !hd_cmp[h*SL+s];
        end
      end
    end
  end

  // Inputs of the commit choice
  reg [NH-1:0] irq_ok;
  reg [NH-1:0] irq_empty;
  reg [NH-1:0] csr_flush;
  reg [NH-1:0] csr_fence;
  always @* begin
    for (h = 0; h < NH; h = h + 1) begin
      csr_fence[h] = pend_we_q[h] && pend_satp_q[h];
      irq_ok[h] = irq_take[h] && !hold_ack_q[h] && !ra_head_q[h] && !eng_locked[h];
      irq_empty[h] = !nonempty[h] && next_pc_ok[h] && !cm_busy[h];
      csr_flush[h] = pend_we_q[h] && pend_flush_q[h];
    end
  end

  wire [NH*ROB_LANE_CNT_W-1:0] lanes;
  wire [NH-1:0] br_used;
  wire [NH-1:0] fl_used;
  wire [NH-1:0] start;
  wire [NH-1:0] fence_wait;
  wire [NH*ROB_SLOT_W-1:0] first;
  wire [NH-1:0] fpf;

  // A fence starts from its second cycle at the head, when drain_done_i covers the store
  // committed just before it
  reg [NH-1:0] fence_wait_q;
  wire [NH-1:0] fence_drained = fence_wait_q & drain_done_i;

  jc_rob_sel #(
      .NUM_HARTS(NUM_HARTS)
  ) u_sel (
      .prio_i     (prio_q),
      .any_i      (any_row),
      .valid_i    (hd_live),
      .cmp_i      (hd_cmp),
      .exc_i      (hd_exc),
      .replay_i   (hd_replay),
      .inv_i      (hd_inv),
      .kind_i     (hd_kind),
      .fps_i      (hd_fps),
      .dyn_i      (hd_dyn),
      .ra_i       (ra_mode),
      .fs_off_i   (fs_off),
      .frm_bad_i  (frm_bad),
      .blocked_i  (flush_pend_q),
      .irq_i      (irq_ok),
      .irq_empty_i(irq_empty),
      .eng_idle_i (eng_idle),
      .eng_done_i (eng_done),
      .drained_i  (fence_drained),
      .csr_flush_i(csr_flush),
      .csr_fence_i(csr_fence),
      .exit_i     (ra_exit_req_i),
      .cap_i      (cap_commit_i),
      .act_o      (act),
      .mask_o     (mask),
      .lanes_o    (lanes),
      .br_o       (br_used),
      .flush_o    (fl_used),
      .start_o    (start),
      .wait_o     (fence_wait),
      .first_o    (first),
      .fpf_o      (fpf)
  );

  // Effects of the choice
  wire c_trap;
  wire [HART_W-1:0] c_trap_hart;
  wire c_trap_intr;
  wire [CAUSE_W-1:0] c_trap_cause;
  wire [TSRC_W-1:0] c_trap_tsrc;
  wire c_trap_empty;
  wire c_fl;
  wire [HART_W-1:0] c_fl_hart;
  wire [FL_W-1:0] c_fl_kind;
  wire c_fl_wfi;
  wire [NH*SL*FFLAGS_W-1:0] c_fflags;
  wire [PC_W-1:0] c_fl_ra_pc;
  wire c_br;
  wire [HART_W-1:0] c_br_hart;
  wire [ROB_SLOT_W-1:0] c_br_slot;
  wire c_br_taken;
  wire c_start;
  wire [HART_W-1:0] c_start_hart;
  wire [ROB_KIND_W-1:0] c_start_kind;
  wire [XLEN-1:0] c_start_vaddr;
  wire [ASID_W-1:0] c_start_asid;
  wire c_start_all_addr;
  wire c_start_all_asid;
  wire c_start_satp;
  wire c_eng_commit;
  wire [NH-1:0] c_abort;
  wire [NH-1:0] c_arch;

  jc_rob_act #(
      .NUM_HARTS(NUM_HARTS)
  ) u_act (
      .act_i(act),
      .mask_i(mask),
      .first_i(first),
      .lanes_i(lanes),
      .fl_used_i(fl_used),
      .br_used_i(br_used),
      .start_i(start),
      .fpf_i(fpf),
      .nonempty_i(nonempty),
      .any_row_i(any_row),
      .hd_live_i(hd_live),
      .hd_kind_i(hd_kind),
      .hd_fflags_i(hd_fflags),
      .hd_fps_i(hd_fps),
      .hd_pwe_i(hd_pwe),
      .hd_rfp_i(hd_rfp),
      .hd_taken_i(hd_taken),
      .hd_cause_i(hd_cause),
      .hd_tsrc_i(hd_tsrc),
      .pay_i(pay),
      .ra_mode_i(ra_mode),
      .pend_we_i(pend_we_q),
      .csr_fence_i(csr_fence),
      .irq_cause_i(irq_cause),
      .ra_exit_pc_i(ra_exit_pc_i),
      .sf_rs1_i(sf_rs1_q),
      .sf_rs2_i(sf_rs2_q),
      .c_trap_o(c_trap),
      .c_trap_hart_o(c_trap_hart),
      .c_trap_intr_o(c_trap_intr),
      .c_trap_cause_o(c_trap_cause),
      .c_trap_tsrc_o(c_trap_tsrc),
      .c_trap_empty_o(c_trap_empty),
      .c_fl_o(c_fl),
      .c_fl_hart_o(c_fl_hart),
      .c_fl_kind_o(c_fl_kind),
      .c_fl_wfi_o(c_fl_wfi),
      .c_fl_ra_pc_o(c_fl_ra_pc),
      .c_br_o(c_br),
      .c_br_hart_o(c_br_hart),
      .c_br_slot_o(c_br_slot),
      .c_br_taken_o(c_br_taken),
      .c_start_o(c_start),
      .c_start_hart_o(c_start_hart),
      .c_start_kind_o(c_start_kind),
      .c_start_vaddr_o(c_start_vaddr),
      .c_start_asid_o(c_start_asid),
      .c_start_all_addr_o(c_start_all_addr),
      .c_start_all_asid_o(c_start_all_asid),
      .c_start_satp_o(c_start_satp),
      .c_eng_commit_o(c_eng_commit),
      .c_abort_o(c_abort),
      .c_arch_o(c_arch),
      .clear_mask_o(cm_clear),
      .free_head_o(free_head),
      .mret_now_o(csr_mret),
      .sret_now_o(csr_sret),
      .csr_now_o(csr_wr),
      .fs_now_o(cm_fs_dirty),
      .count_now_o(cm_count),
      .fflags_now_o(cm_fflags),
      .fflags_i(csr_fflags),
      .fflags_slot_o(c_fflags)
  );

  // Traps taken below M mode go to S mode when medeleg or mideleg delegates them
  reg c_trap_s;
  reg [15:0] deleg;
  always @* begin
    c_trap_s = 1'b0;
    deleg = 16'd0;
    for (h = 0; h < NH; h = h + 1) begin
      if (c_trap_hart == h[HART_W-1:0]) begin
        deleg = c_trap_intr ? {{(16 - IRQ_BITS_W) {1'b0}}, mideleg[h*IRQ_BITS_W+:IRQ_BITS_W]} :
            medeleg[h*16+:16];
        c_trap_s = (priv[h*2+:2] != PRIV_M) && (c_trap_cause[CAUSE_W-1:4] == 2'd0) &&
            deleg[c_trap_cause[3:0]];
      end
    end
  end

  // Flush pending, hold, runahead head and priority
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pend_q <= {NH{1'b0}};
      fence_wait_q <= {NH{1'b0}};
      hold_ack_q <= {NH{1'b0}};
      ra_head_q <= {NH{1'b0}};
      prio_q <= {HART_W{1'b0}};
    end else begin
      fence_wait_q <= fence_wait;
      for (h = 0; h < NH; h = h + 1) begin
        flush_pend_q[h] <= (flush_pend_q[h] || fl_used[h]) && !fl_out[h];
        // Grant a hold only in a cycle that decides no flush of the hart
        hold_ack_q[h] <= (hold_ack_q[h] || (lsu_hold_req_i[h] && !flush_pend_q[h] && !ra_mode[h])) &&
            !c_arch[h] && !fl_used[h] && !fl_out[h];
        ra_head_q[h] <= row_has[h] && !flush_pend_q[h] && !fl_used[h] && !irq_take[h] &&
            first_load[h];
      end
      if (NH > 1) begin
        prio_q <= ~prio_q;
      end
    end
  end

  // Head load for the runahead controller
  reg [NH*ROB_ID_W-1:0] ra_id_q;
  reg [NH-1:0] irq_pend_q;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_pend_q <= {NH{1'b0}};
      ra_id_q <= {(NH * ROB_ID_W) {1'b0}};
    end else begin
      irq_pend_q <= irq_take;
      for (h = 0; h < NH; h = h + 1) begin
        ra_id_q[h*ROB_ID_W+:ROB_ID_W] <= {
          head_row[h*ROB_ROW_W+:ROB_ROW_W], first_slot[h*ROB_SLOT_W+:ROB_SLOT_W]
        };
      end
    end
  end

  generate
    for (g = 0; g < NH; g = g + 1) begin : g_head
      wire [ROB_SLOT_W-1:0] ra_slot = ra_id_q[g*ROB_ID_W+:ROB_SLOT_W];
      assign ra_head_pc_o[g*PC_W+:PC_W] = pay[g*PL_ROW_W+ra_slot*PL_W+PL_PC_LSB+:PC_W];
      assign ra_head_lq_o[g*LQ_IDX_W+:LQ_IDX_W] =
          pay[g*PL_ROW_W+ra_slot*PL_W+PL_LQ_IDX_LSB+:LQ_IDX_W];
      // Qualify the write enable, because the row memory holds no reset value
      assign ra_head_dst_we_o[g] = ra_head_q[g] && pay[g*PL_ROW_W+ra_slot*PL_W+PL_PWE_BIT];
      assign ra_head_dst_fp_o[g] = pay[g*PL_ROW_W+ra_slot*PL_W+PL_RFP_BIT];
      assign ra_head_dst_preg_o[g*PREG_W+:PREG_W] = pay[g*PL_ROW_W+ra_slot*PL_W+PL_PDST_LSB+:PREG_W];
      assign head_valid_o[g] = row_has[g] && !flush_pend_q[g];
      assign head_id_o[g*ROB_ID_W+:ROB_ID_W] = {
        head_row[g*ROB_ROW_W+:ROB_ROW_W], first_slot[g*ROB_SLOT_W+:ROB_SLOT_W]
      };
    end
  endgenerate

  assign ra_head_valid_o = ra_head_q;
  assign ra_head_id_o = ra_id_q;
  assign irq_pending_o = irq_pend_q;
  assign hold_ack_o = hold_ack_q;

  // Sleep after WFI until an interrupt is pending
  wire [NH-1:0] sleep_set;
  reg  [NH-1:0] sleep_q;
  wire [NH-1:0] sleep_next = (sleep_q | sleep_set) & ~wake;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sleep_q <= {NH{1'b0}};
    end else begin
      sleep_q <= sleep_next;
    end
  end
  assign sleep_o = sleep_q;

  // Give jc_dc the next sleep state, so that its own flop for the MSHR share equals sleep_q
  assign sleep_next_o = sleep_next;

  // Stop fetch from the WFI flush on. The flush redirects fetch in the cycle before sleep_q
  // rises, so a block fetched then would be dispatched into a sleeping hart.
  assign wfi_stop_o = sleep_q | sleep_set;

  // Fence sequencer
  jc_rob_eng #(
      .NUM_HARTS(NUM_HARTS)
  ) u_eng (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (c_start),
      .start_hart_i     (c_start_hart),
      .start_kind_i     (c_start_kind),
      .start_vaddr_i    (c_start_vaddr),
      .start_asid_i     (c_start_asid),
      .start_all_addr_i (c_start_all_addr),
      .start_all_asid_i (c_start_all_asid),
      .start_satp_i     (c_start_satp),
      .abort_i          (c_abort),
      .commit_i         (c_eng_commit),
      .idle_o           (eng_idle),
      .done_o           (eng_done),
      .locked_o         (eng_locked),
      .satp_wr_o        (satp_wr),
      .drain_req_o      (drain_req_o),
      .drain_done_i     (drain_done_i),
      .dc_clean_req_o   (dc_clean_req_o),
      .dc_clean_hart_o  (dc_clean_hart_o),
      .dc_clean_done_i  (dc_clean_done_i),
      .ic_inval_req_o   (ic_inval_req_o),
      .ic_inval_done_i  (ic_inval_done_i),
      .sfence_req_o     (sfence_req_o),
      .sfence_hart_o    (sfence_hart_o),
      .sfence_vaddr_o   (sfence_vaddr_o),
      .sfence_asid_o    (sfence_asid_o),
      .sfence_all_addr_o(sfence_all_addr_o),
      .sfence_all_asid_o(sfence_all_asid_o),
      .sfence_done_i    (sfence_done_i)
  );

  // Commit stages
  wire [LN-1:0] tr_valid;
  wire [LN*HART_W-1:0] tr_hart;
  wire [LN*XLEN-1:0] tr_pc;
  wire [LN*INSN_W-1:0] tr_insn;
  wire [LN-1:0] tr_trap;
  wire [LN-1:0] tr_intr;
  wire [LN*CAUSE_W-1:0] tr_cause;
  wire [LN*XLEN-1:0] tr_tval;
  wire [LN-1:0] tr_rd_we;
  wire [LN-1:0] tr_rd_fp;
  wire [LN*AREG_W-1:0] tr_rd;
  wire [LN-1:0] tr_st;
  wire [LN*FFLAGS_W-1:0] tr_fflags;

  jc_rob_cm #(
      .NUM_HARTS(NUM_HARTS)
  ) u_cm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .boot_addr_i    (boot_addr_i),
      .c_act_i        (act),
      .c_mask_i       (cm_clear),
      .c_first_i      (first),
      .c_row_i        (head_row),
      .c_ra_i         (ra_mode),
      .c_prio_i       (prio_q),
      .c_trap_i       (c_trap),
      .c_trap_hart_i  (c_trap_hart),
      .c_trap_intr_i  (c_trap_intr),
      .c_trap_s_i     (c_trap_s),
      .c_trap_cause_i (c_trap_cause),
      .c_trap_tsrc_i  (c_trap_tsrc),
      .c_trap_empty_i (c_trap_empty),
      .c_fl_i         (c_fl),
      .c_fl_hart_i    (c_fl_hart),
      .c_fl_kind_i    (c_fl_kind),
      .c_fl_wfi_i     (c_fl_wfi),
      .c_fl_ra_pc_i   (c_fl_ra_pc),
      .c_br_i         (c_br),
      .c_br_hart_i    (c_br_hart),
      .c_br_slot_i    (c_br_slot),
      .c_br_taken_i   (c_br_taken),
      .c_fflags_i     (c_fflags),
      .pay_i          (pay),
      .mtvec_i        (mtvec),
      .mepc_i         (mepc),
      .stvec_i        (stvec),
      .sepc_i         (sepc),
      .tgt_re_o       (tgt_re),
      .tgt_raddr_o    (tgt_raddr),
      .tgt_rdata_i    (tgt_rdata),
      .exc_tval_i     (rec_tval),
      .busy_o         (cm_busy),
      .next_pc_ok_o   (next_pc_ok),
      .cm_valid_o     (cm_valid_o),
      .cm_hart_o      (cm_hart_o),
      .cm_ra_o        (cm_ra_o),
      .cm_pdst_we_o   (cm_pdst_we_o),
      .cm_fp_o        (cm_fp_o),
      .cm_rd_o        (cm_rd_o),
      .cm_pdst_o      (cm_pdst_o),
      .cm_pdst_old_o  (cm_pdst_old_o),
      .cm_lq_o        (cm_lq_o),
      .cm_lq_idx_o    (cm_lq_idx_o),
      .cm_sq_o        (cm_sq_o),
      .cm_sq_idx_o    (cm_sq_idx_o),
      .cm_br_valid_o  (cm_br_valid_o),
      .cm_br_hart_o   (cm_br_hart_o),
      .cm_br_bpq_o    (cm_br_bpq_o),
      .cm_br_taken_o  (cm_br_taken_o),
      .cm_br_target_o (cm_br_target_o),
      .cm_br_kind_o   (cm_br_kind_o),
      .cm_br_train_o  (cm_br_train_o),
      .flush_valid_o  (flush_valid_o),
      .flush_hart_o   (flush_hart_o),
      .flush_pc_o     (flush_pc_o),
      .flush_ra_exit_o(flush_ra_exit_o),
      .sleep_set_o    (sleep_set),
      .trap_o         (trap),
      .trap_hart_o    (trap_hart),
      .trap_intr_o    (trap_intr),
      .trap_s_o       (trap_s),
      .trap_cause_o   (trap_cause),
      .trap_epc_o     (trap_epc),
      .trap_tval_o    (trap_tval),
      .trap_mem_o     (trap_mem),
      .rf_rd_valid_o  (rf_rd_valid_o),
      .rf_rd_fp_o     (rf_rd_fp_o),
      .rf_rd_preg_o   (rf_rd_preg_o),
      .sq_lk_valid_o  (sq_lk_valid_o),
      .sq_lk_idx_o    (sq_lk_idx_o),
      .tr_valid_o     (tr_valid),
      .tr_hart_o      (tr_hart),
      .tr_pc_o        (tr_pc),
      .tr_insn_o      (tr_insn),
      .tr_trap_o      (tr_trap),
      .tr_intr_o      (tr_intr),
      .tr_cause_o     (tr_cause),
      .tr_tval_o      (tr_tval),
      .tr_rd_we_o     (tr_rd_we),
      .tr_rd_fp_o     (tr_rd_fp),
      .tr_rd_o        (tr_rd),
      .tr_st_o        (tr_st),
      .tr_fflags_o    (tr_fflags)
  );

  generate
    for (g = 0; g < NH; g = g + 1) begin : g_flush
      localparam [HART_W-1:0] ME = g;
      assign fl_out[g] = flush_valid_o && (flush_hart_o == ME);
    end
  endgenerate

  // Trace registers
  jc_rob_trc u_trc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tr_valid_i    (tr_valid),
      .tr_hart_i     (tr_hart),
      .tr_pc_i       (tr_pc),
      .tr_insn_i     (tr_insn),
      .tr_trap_i     (tr_trap),
      .tr_intr_i     (tr_intr),
      .tr_cause_i    (tr_cause),
      .tr_tval_i     (tr_tval),
      .tr_rd_we_i    (tr_rd_we),
      .tr_rd_fp_i    (tr_rd_fp),
      .tr_rd_i       (tr_rd),
      .tr_st_i       (tr_st),
      .tr_fflags_i   (tr_fflags),
      .rf_rd_data_i  (rf_rd_data_i),
      .sq_lk_store_i (sq_lk_store_i),
      .sq_lk_addr_i  (sq_lk_addr_i),
      .sq_lk_mask_i  (sq_lk_mask_i),
      .sq_lk_data_i  (sq_lk_data_i),
      .trc_valid_o   (trc_valid_o),
      .trc_hart_o    (trc_hart_o),
      .trc_pc_o      (trc_pc_o),
      .trc_insn_o    (trc_insn_o),
      .trc_trap_o    (trc_trap_o),
      .trc_intr_o    (trc_intr_o),
      .trc_cause_o   (trc_cause_o),
      .trc_tval_o    (trc_tval_o),
      .trc_rd_we_o   (trc_rd_we_o),
      .trc_rd_fp_o   (trc_rd_fp_o),
      .trc_rd_o      (trc_rd_o),
      .trc_rd_data_o (trc_rd_data_o),
      .trc_st_valid_o(trc_st_valid_o),
      .trc_st_addr_o (trc_st_addr_o),
      .trc_st_mask_o (trc_st_mask_o),
      .trc_st_data_o (trc_st_data_o),
      .trc_fflags_o  (trc_fflags_o)
  );

  assign csr_priv_o = priv;

  // PMP reads for the head CSR instruction, and writes when it commits. A PMP write
  // flushes its hart, and only one hart flushes in a cycle, so one write port serves both.
  reg pmp_wr_valid;
  reg [HART_W-1:0] pmp_wr_hart;
  reg [CSR_W-1:0] pmp_wr_addr;
  reg [XLEN-1:0] pmp_wr_data;
  reg [CSR_W-1:0] pmp_rd_addr;
  reg [CSR_W-1:0] wr_addr;
  always @* begin
    pmp_wr_valid = 1'b0;
    pmp_wr_hart = {HART_W{1'b0}};
    pmp_wr_addr = {CSR_W{1'b0}};
    pmp_wr_data = {XLEN{1'b0}};
    pmp_rd_addr = {CSR_W{1'b0}};
    for (h = 0; h < NH; h = h + 1) begin
      wr_addr = pend_addr_q[h*CSR_W+:CSR_W];
      if (csr_wr[h] && (((wr_addr >= CSR_PMPADDR0) && (wr_addr <= CSR_PMPADDR15)) ||
                        (wr_addr == CSR_PMPCFG0) || (wr_addr == CSR_PMPCFG2))) begin
        pmp_wr_valid = 1'b1;
        pmp_wr_hart = h[HART_W-1:0];
        pmp_wr_addr = wr_addr;
        pmp_wr_data = pend_data_q[h*XLEN+:XLEN];
      end
      if (hx_hart_i == h[HART_W-1:0]) begin
        pmp_rd_addr = pay[h*PL_ROW_W+hx_slot*PL_W+PL_INSN_LSB+20+:CSR_W];
      end
    end
  end

  assign pmp_wr_valid_o = pmp_wr_valid;
  assign pmp_wr_hart_o = pmp_wr_hart;
  assign pmp_wr_addr_o = pmp_wr_addr;
  assign pmp_wr_data_o = pmp_wr_data;
  assign pmp_rd_hart_o = hx_hart_i;
  assign pmp_rd_addr_o = pmp_rd_addr;

  // Report a poisoned load's trap
  reg evt_valid_q;
  reg [HART_W-1:0] evt_hart_q;
  reg [PADDR_W-1:0] evt_addr_q;

  // A cause 24 from a load, store or AMO names the line that its completion gave, the word's
  // or its walk's PTE's, and one from a fetch the PTE's line that jc_fe kept for the hart
  reg [LINE_ADDR_W-1:0] poison_line;
  integer wp;
  always @(*) begin
    poison_line = {LINE_ADDR_W{1'b0}};
    for (wp = 0; wp < NH; wp = wp + 1) begin
      if (trap_hart == wp[HART_W-1:0]) begin
        poison_line = trap_mem ? rec_line[wp*LINE_ADDR_W+:LINE_ADDR_W] :
            fetch_fault_line_i[wp*LINE_ADDR_W+:LINE_ADDR_W];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_hart_q  <= {HART_W{1'b0}};
      evt_addr_q  <= {PADDR_W{1'b0}};
    end else begin
      evt_valid_q <= trap && !trap_intr && (trap_cause == CAUSE_LOAD_ECC);
      evt_hart_q  <= trap_hart;
      evt_addr_q  <= {poison_line, {LINE_OFF_W{1'b0}}};
    end
  end

  assign err_evt_valid_o = evt_valid_q;
  assign err_evt_code_o = APB_ERR_EVT_POISON_TRAP;
  assign err_evt_array_o = APB_ARRAY_L1D_DATA;
  assign err_evt_hart_o = evt_hart_q;
  assign err_evt_addr_o = evt_addr_q;

endmodule
