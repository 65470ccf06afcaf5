// Memory management unit

module jc_mmu #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    csr_priv_i,
    csr_mprv_i,
    csr_mpp_i,
    csr_sum_i,
    csr_mxr_i,
    csr_satp_sv39_i,
    csr_satp_asid_i,
    csr_satp_ppn_i,
    ra_active_i,
    sfence_valid_i,
    sfence_hart_i,
    sfence_addr_valid_i,
    sfence_vpn_i,
    sfence_asid_valid_i,
    sfence_asid_i,
    sfence_done_o,
    pmp_wr_valid_i,
    pmp_wr_hart_i,
    pmp_wr_addr_i,
    pmp_wr_data_i,
    pmp_rd_hart_i,
    pmp_rd_addr_i,
    pmp_rd_data_o,
    dtlb_valid_i,
    dtlb_hart_i,
    dtlb_vpage_i,
    dtlb_addr_i,
    dtlb_size_i,
    dtlb_store_i,
    dtlb_rob_id_i,
    dtlb_br_mask_i,
    dtlb_status_o,
    dtlb_cause_o,
    dtlb_paddr_o,
    dtlb_io_o,
    dtlb_cross_o,
    dans_valid_o,
    dans_hart_o,
    dans_rob_id_o,
    dans_kind_o,
    dans_cause_o,
    dans_line_o,
    itw_req_valid_i,
    itw_req_ready_o,
    itw_req_hart_i,
    itw_req_vpn_i,
    itw_cancel_i,
    itw_rsp_valid_o,
    itw_rsp_hart_o,
    itw_rsp_fault_o,
    itw_rsp_cause_o,
    itw_rsp_line_o,
    itlb_fill_valid_o,
    itlb_fill_entry_o,
    fe_pmp_hart_i,
    fe_pmp_block_i,
    fe_pmp_ok_o,
    ptw_req_valid_o,
    ptw_req_ready_i,
    ptw_req_id_o,
    ptw_req_hart_o,
    ptw_req_paddr_o,
    ptw_req_nomiss_o,
    ptw_req_ra_o,
    ptw_rsp_valid_i,
    ptw_rsp_id_i,
    ptw_rsp_data_i,
    ptw_rsp_err_i,
    ptw_rsp_miss_i,
    ptw_rsp_poison_i,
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
  `include "jc_apb.vh"
  `include "jc_mmu_defs.vh"

  localparam DPORTS = 2;
  localparam SIZE_W = 2;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Translation CSRs of every hart, from jc_rob
  input wire [NUM_HARTS*2-1:0] csr_priv_i;
  input wire [NUM_HARTS-1:0] csr_mprv_i;
  input wire [NUM_HARTS*2-1:0] csr_mpp_i;
  input wire [NUM_HARTS-1:0] csr_sum_i;
  input wire [NUM_HARTS-1:0] csr_mxr_i;
  input wire [NUM_HARTS-1:0] csr_satp_sv39_i;
  input wire [NUM_HARTS*ASID_W-1:0] csr_satp_asid_i;
  input wire [NUM_HARTS*PTE_PPN_W-1:0] csr_satp_ppn_i;

  // Harts in runahead, from jc_ra
  input wire [NUM_HARTS-1:0] ra_active_i;

  // SFENCE.VMA and satp writes, from jc_rob
  input wire sfence_valid_i;
  input wire [HART_W-1:0] sfence_hart_i;
  input wire sfence_addr_valid_i;
  input wire [VPN_W-1:0] sfence_vpn_i;
  input wire sfence_asid_valid_i;
  input wire [ASID_W-1:0] sfence_asid_i;
  output reg sfence_done_o;

  // PMP CSRs, from jc_rob
  input wire pmp_wr_valid_i;
  input wire [HART_W-1:0] pmp_wr_hart_i;
  input wire [CSR_W-1:0] pmp_wr_addr_i;
  input wire [XLEN-1:0] pmp_wr_data_i;
  input wire [HART_W-1:0] pmp_rd_hart_i;
  input wire [CSR_W-1:0] pmp_rd_addr_i;
  output wire [XLEN-1:0] pmp_rd_data_o;

  // DTLB lookups in EX, from jc_lsu
  input wire [DPORTS-1:0] dtlb_valid_i;
  input wire [DPORTS*HART_W-1:0] dtlb_hart_i;
  input wire [DPORTS*VPAGE_W-1:0] dtlb_vpage_i;
  input wire [DPORTS*PC_W-1:0] dtlb_addr_i;
  input wire [DPORTS*SIZE_W-1:0] dtlb_size_i;
  input wire [DPORTS-1:0] dtlb_store_i;
  input wire [DPORTS*ROB_ID_W-1:0] dtlb_rob_id_i;
  input wire [DPORTS*BR_MASK_W-1:0] dtlb_br_mask_i;

  // DTLB results in TG
  output wire [DPORTS*DST_W-1:0] dtlb_status_o;
  output wire [DPORTS*CAUSE_W-1:0] dtlb_cause_o;
  output wire [DPORTS*PADDR_W-1:0] dtlb_paddr_o;
  output wire [DPORTS-1:0] dtlb_io_o;
  output wire [DPORTS-1:0] dtlb_cross_o;

  // Answers to waiting loads and stores
  output wire dans_valid_o;
  output wire [HART_W-1:0] dans_hart_o;
  output wire [ROB_ID_W-1:0] dans_rob_id_o;
  output wire [ANS_W-1:0] dans_kind_o;
  output wire [CAUSE_W-1:0] dans_cause_o;
  output wire [LINE_ADDR_W-1:0] dans_line_o;

  // ITLB misses and answers, jc_fe
  input wire itw_req_valid_i;
  output wire itw_req_ready_o;
  input wire [HART_W-1:0] itw_req_hart_i;
  input wire [VPN_W-1:0] itw_req_vpn_i;
  input wire [NUM_HARTS-1:0] itw_cancel_i;
  output wire itw_rsp_valid_o;
  output wire [HART_W-1:0] itw_rsp_hart_o;
  output wire itw_rsp_fault_o;
  output wire [CAUSE_W-1:0] itw_rsp_cause_o;
  output wire [LINE_ADDR_W-1:0] itw_rsp_line_o;
  output wire itlb_fill_valid_o;
  output wire [TE_DATA_W-1:0] itlb_fill_entry_o;

  // Fetch PMP and PMA check, combinational
  input wire [HART_W-1:0] fe_pmp_hart_i;
  input wire [BLOCK_ADDR_W-1:0] fe_pmp_block_i;
  output wire [PMP_WORDS-1:0] fe_pmp_ok_o;

  // PTE reads through jc_dc's third port
  output wire ptw_req_valid_o;
  input wire ptw_req_ready_i;
  output wire [WALKER_W-1:0] ptw_req_id_o;
  output wire [HART_W-1:0] ptw_req_hart_o;
  output wire [PADDR_W-1:0] ptw_req_paddr_o;
  output wire ptw_req_nomiss_o;
  output wire ptw_req_ra_o;
  input wire ptw_rsp_valid_i;
  input wire [WALKER_W-1:0] ptw_rsp_id_i;
  input wire [PTE_W-1:0] ptw_rsp_data_i;
  input wire ptw_rsp_err_i;
  input wire ptw_rsp_miss_i;
  input wire ptw_rsp_poison_i;

  // Error event to jc_biu
  output reg err_evt_valid_o;
  output reg [APB_ERR_EVT_W-1:0] err_evt_code_o;
  output reg [APB_ARRAY_W-1:0] err_evt_array_o;
  output reg [HART_W-1:0] err_evt_hart_o;
  output reg [PADDR_W-1:0] err_evt_addr_o;

  // Error injection from jc_biu
  input wire inj_arm_i;
  input wire inj_double_i;
  input wire [APB_ARRAY_W-1:0] inj_target_i;
  input wire [APB_ERR_INJ_POS_W-1:0] inj_bit0_i;
  input wire [APB_ERR_INJ_POS_W-1:0] inj_bit1_i;
  output wire inj_done_o;

  // Per-hart inputs padded to the largest hart count, so that a hart selects in range
  wire [MAX_HARTS*ASID_W-1:0] satp_asid_all = {
    {(MAX_HARTS - NUM_HARTS) * ASID_W{1'b0}}, csr_satp_asid_i
  };
  wire [MAX_HARTS*PTE_PPN_W-1:0] satp_ppn_all = {
    {(MAX_HARTS - NUM_HARTS) * PTE_PPN_W{1'b0}}, csr_satp_ppn_i
  };
  wire [MAX_HARTS*2-1:0] priv_all = {{(MAX_HARTS - NUM_HARTS) * 2{1'b0}}, csr_priv_i};

  // Data privilege after MPRV
  reg [NUM_HARTS*2-1:0] dpriv;
  integer h;

  always @(*) begin
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      dpriv[h*2+:2] = (csr_priv_i[h*2+:2] == PRIV_M && csr_mprv_i[h]) ? csr_mpp_i[h*2+:2] :
          csr_priv_i[h*2+:2];
    end
  end

  // PMP registers
  wire [NUM_HARTS*PMP_HART_W-1:0] pmp_state;

  jc_mmu_pmp #(
      .NUM_HARTS(NUM_HARTS)
  ) u_pmp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(pmp_wr_valid_i),
      .wr_hart_i (pmp_wr_hart_i),
      .wr_addr_i (pmp_wr_addr_i),
      .wr_data_i (pmp_wr_data_i),
      .rd_hart_i (pmp_rd_hart_i),
      .rd_addr_i (pmp_rd_addr_i),
      .rd_data_o (pmp_rd_data_o),
      .state_o   (pmp_state)
  );

  // DTLB lookup in EX
  wire [DPORTS-1:0] tlb_hit;
  wire [DPORTS-1:0] tlb_miss;
  wire [DPORTS-1:0] tlb_pfault;
  wire [DPORTS-1:0] tlb_afault;
  wire [DPORTS*PPN_W-1:0] tlb_ppn;
  wire [DPORTS-1:0] tlb_perr;
  wire [DPORTS-1:0] tlb_valid_unused;
  wire dtlb_fill_valid;
  wire [TE_DATA_W-1:0] dtlb_fill_entry;
  wire dtlb_inj_done;
  wire [DPORTS*ACC_W-1:0] dtlb_acc;
  wire [L1_IDX_W-1:0] dtlb_fill_idx;
  wire [L1TLB_N-1:0] dtlb_pin;
  wire [DPORTS-1:0] dtlb_hold;
  reg [DPORTS-1:0] dtlb_held_q;
  genvar g;

  generate
    for (g = 0; g < DPORTS; g = g + 1) begin : g_acc
      assign dtlb_acc[g*ACC_W+:ACC_W] = dtlb_store_i[g] ? ACC_STORE : ACC_LOAD;
    end
  endgenerate

  jc_mmu_tlb #(
      .NUM_HARTS(NUM_HARTS),
      .PORTS    (DPORTS),
      .ENTRIES  (L1TLB_N)
  ) u_dtlb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .csr_priv_i     (dpriv),
      .csr_sum_i      (csr_sum_i),
      .csr_mxr_i      (csr_mxr_i),
      .csr_sv39_i     (csr_satp_sv39_i),
      .csr_asid_i     (csr_satp_asid_i),
      .lk_valid_i     (dtlb_valid_i),
      .lk_hart_i      (dtlb_hart_i),
      .lk_vpage_i     (dtlb_vpage_i),
      .lk_acc_i       (dtlb_acc),
      .rs_valid_o     (tlb_valid_unused),
      .rs_hit_o       (tlb_hit),
      .rs_miss_o      (tlb_miss),
      .rs_pfault_o    (tlb_pfault),
      .rs_afault_o    (tlb_afault),
      .rs_ppn_o       (tlb_ppn),
      .rs_perr_o      (tlb_perr),
      .perr_hold_i    (dtlb_hold),
      .fill_valid_i   (dtlb_fill_valid),
      .fill_entry_i   (dtlb_fill_entry),
      .fill_idx_o     (dtlb_fill_idx),
      .pin_i          (dtlb_pin),
      .sf_valid_i     (sfence_valid_i),
      .sf_hart_i      (sfence_hart_i),
      .sf_addr_valid_i(sfence_addr_valid_i),
      .sf_vpn_i       (sfence_vpn_i),
      .sf_asid_valid_i(sfence_asid_valid_i),
      .sf_asid_i      (sfence_asid_i),
      .inj_arm_i      (inj_arm_i && inj_target_i == APB_ARRAY_DTLB),
      .inj_double_i   (inj_double_i),
      .inj_bit0_i     (inj_bit0_i),
      .inj_bit1_i     (inj_bit1_i),
      .inj_done_o     (dtlb_inj_done)
  );

  // TG: PMA, PMP and miss hand-off
  wire [DPORTS-1:0] al_valid;
  wire [DPORTS*HART_W-1:0] al_hart;
  wire [DPORTS*VPN_W-1:0] al_vpn;
  wire [DPORTS-1:0] al_store;
  wire [DPORTS*ROB_ID_W-1:0] al_rob_id;
  wire [DPORTS*BR_MASK_W-1:0] al_br_mask;
  wire [DPORTS-1:0] al_ok;
  wire [DPORTS-1:0] dtlb_perr;
  wire [DPORTS*HART_W-1:0] dtlb_perr_hart;
  wire [DPORTS*VPN_W-1:0] dtlb_perr_vpn;
  wire [DPORTS-1:0] tg_seen;

  jc_mmu_dtg #(
      .NUM_HARTS(NUM_HARTS)
  ) u_dtg (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .dpriv_i         (dpriv),
      .pmp_state_i     (pmp_state),
      .ex_valid_i      (dtlb_valid_i),
      .ex_hart_i       (dtlb_hart_i),
      .ex_vpage_i      (dtlb_vpage_i),
      .ex_addr_i       (dtlb_addr_i),
      .ex_size_i       (dtlb_size_i),
      .ex_store_i      (dtlb_store_i),
      .ex_rob_id_i     (dtlb_rob_id_i),
      .ex_br_mask_i    (dtlb_br_mask_i),
      .tlb_hit_i       (tlb_hit),
      .tlb_miss_i      (tlb_miss),
      .tlb_pfault_i    (tlb_pfault),
      .tlb_afault_i    (tlb_afault),
      .tlb_ppn_i       (tlb_ppn),
      .tlb_perr_i      (tlb_perr),
      .perr_held_i     (dtlb_held_q),
      .al_valid_o      (al_valid),
      .al_hart_o       (al_hart),
      .al_vpn_o        (al_vpn),
      .al_store_o      (al_store),
      .al_rob_id_o     (al_rob_id),
      .al_br_mask_o    (al_br_mask),
      .al_ok_i         (al_ok),
      .tg_status_o     (dtlb_status_o),
      .tg_cause_o      (dtlb_cause_o),
      .tg_paddr_o      (dtlb_paddr_o),
      .tg_io_o         (dtlb_io_o),
      .tg_cross_o      (dtlb_cross_o),
      .tg_seen_o       (tg_seen),
      .perr_o          (dtlb_perr),
      .perr_hart_o     (dtlb_perr_hart),
      .perr_vpn_o      (dtlb_perr_vpn)
  );

  // Waiting requesters
  wire wt_lk_valid;
  wire wt_lk_ready;
  wire [WAIT_IDX_W-1:0] wt_lk_idx;
  wire [HART_W-1:0] wt_lk_hart;
  wire [VPN_W-1:0] wt_lk_vpn;
  wire wt_lk_fetch;
  wire res_ok;
  reg res_go;
  reg [WS_W-1:0] res_state;
  reg [WALKER_W-1:0] res_walker;
  wire [WALKERS-1:0] wk_busy;
  wire [WALKERS*HART_W-1:0] wk_hart;
  wire [WALKERS*VPN_W-1:0] wk_vpn;
  wire [WALKERS*ASID_W-1:0] wk_asid;
  wire [WALKERS-1:0] wk_stale;
  wire [WALKERS-1:0] wk_missed;
  wire [WALKERS-1:0] wk_done;
  wire [WALKERS*FK_W-1:0] wk_fk;
  wire [WALKERS-1:0] wk_done_stale;
  wire [WALKERS*LINE_ADDR_W-1:0] wk_line;
  wire [WALKERS-1:0] wk_live_fetch;
  wire lk_take = wt_lk_valid && wt_lk_ready;
  reg l2p_valid_q;
  reg [WAIT_IDX_W-1:0] l2p_idx_q;
  reg l2p_fetch_q;
  reg [HART_W-1:0] l2p_hart_q;
  reg [VPN_W-1:0] l2p_vpn_q;
  reg [ASID_W-1:0] l2p_asid_q;
  reg [PTE_PPN_W-1:0] l2p_root_q;
  wire dtlb_fill_go;

  jc_mmu_wait #(
      .NUM_HARTS(NUM_HARTS)
  ) u_wait (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .brk_valid_i        (brk_valid_i),
      .brk_mispredict_i   (brk_mispredict_i),
      .brk_tag_i          (brk_tag_i),
      .flush_valid_i      (flush_valid_i),
      .flush_hart_i       (flush_hart_i),
      .ra_active_i        (ra_active_i),
      .al_valid_i         (al_valid),
      .al_hart_i          (al_hart),
      .al_vpn_i           (al_vpn),
      .al_store_i         (al_store),
      .al_rob_id_i        (al_rob_id),
      .al_br_mask_i       (al_br_mask),
      .al_ok_o            (al_ok),
      .tg_seen_i          (tg_seen),
      .itw_req_valid_i    (itw_req_valid_i),
      .itw_req_ready_o    (itw_req_ready_o),
      .itw_req_hart_i     (itw_req_hart_i),
      .itw_req_vpn_i      (itw_req_vpn_i),
      .itw_cancel_i       (itw_cancel_i),
      .lk_valid_o         (wt_lk_valid),
      .lk_ready_i         (wt_lk_ready),
      .lk_idx_o           (wt_lk_idx),
      .lk_hart_o          (wt_lk_hart),
      .lk_vpn_o           (wt_lk_vpn),
      .lk_fetch_o         (wt_lk_fetch),
      .res_idx_i          (l2p_idx_q),
      .res_ok_o           (res_ok),
      .res_go_i           (res_go),
      .res_state_i        (res_state),
      .res_walker_i       (res_walker),
      .walker_idle_i      (!(&wk_busy)),
      .walker_missed_i    (wk_missed),
      .walker_done_i      (wk_done),
      .walker_fk_i        (wk_fk),
      .walker_stale_i     (wk_done_stale),
      .walker_line_i      (wk_line),
      .walker_live_fetch_o(wk_live_fetch),
      .fill_dtlb_i        (dtlb_fill_go),
      .fill_idx_i         (dtlb_fill_idx),
      .pin_o              (dtlb_pin),
      .ans_valid_o        (dans_valid_o),
      .ans_hart_o         (dans_hart_o),
      .ans_rob_id_o       (dans_rob_id_o),
      .ans_kind_o         (dans_kind_o),
      .ans_cause_o        (dans_cause_o),
      .ans_line_o         (dans_line_o),
      .itw_rsp_valid_o    (itw_rsp_valid_o),
      .itw_rsp_hart_o     (itw_rsp_hart_o),
      .itw_rsp_fault_o    (itw_rsp_fault_o),
      .itw_rsp_cause_o    (itw_rsp_cause_o),
      .itw_rsp_line_o     (itw_rsp_line_o)
  );

  // L2 TLB lookup pipe: the waiter and the hart's context at issue
  wire [ASID_W-1:0] lk_asid = wt_lk_hart[0] ? satp_asid_all[ASID_W+:ASID_W] : satp_asid_all[0+:ASID_W];
  wire [PTE_PPN_W-1:0] lk_root = wt_lk_hart[0] ? satp_ppn_all[PTE_PPN_W+:PTE_PPN_W] :
      satp_ppn_all[0+:PTE_PPN_W];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2p_valid_q <= 1'b0;
      l2p_idx_q   <= {WAIT_IDX_W{1'b0}};
      l2p_fetch_q <= 1'b0;
      l2p_hart_q  <= {HART_W{1'b0}};
      l2p_vpn_q   <= {VPN_W{1'b0}};
      l2p_asid_q  <= {ASID_W{1'b0}};
      l2p_root_q  <= {PTE_PPN_W{1'b0}};
    end else begin
      l2p_valid_q <= lk_take;
      if (lk_take) begin
        l2p_idx_q   <= wt_lk_idx;
        l2p_fetch_q <= wt_lk_fetch;
        l2p_hart_q  <= wt_lk_hart;
        l2p_vpn_q   <= wt_lk_vpn;
        l2p_asid_q  <= lk_asid;
        l2p_root_q  <= lk_root;
      end
    end
  end

  // L2 TLB
  wire l2_hit;
  wire l2_valid_unused;
  wire [TE_DATA_W-1:0] l2_entry;
  wire l2_perr;
  wire l2_wr_valid;
  wire [TE_DATA_W-1:0] l2_wr_entry;
  wire l2_inj_done;
  wire l2_hold;

  jc_mmu_l2tlb #(
      .NUM_HARTS(NUM_HARTS)
  ) u_l2tlb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_valid_i     (wt_lk_valid),
      .lk_ready_o     (wt_lk_ready),
      .lk_hart_i      (wt_lk_hart),
      .lk_vpn_i       (wt_lk_vpn),
      .lk_asid_i      (lk_asid),
      .rs_valid_o     (l2_valid_unused),
      .rs_hit_o       (l2_hit),
      .rs_entry_o     (l2_entry),
      .rs_perr_o      (l2_perr),
      .perr_hold_i    (l2_hold),
      .wr_valid_i     (l2_wr_valid),
      .wr_entry_i     (l2_wr_entry),
      .sf_valid_i     (sfence_valid_i),
      .sf_hart_i      (sfence_hart_i),
      .sf_addr_valid_i(sfence_addr_valid_i),
      .sf_vpn_i       (sfence_vpn_i),
      .sf_asid_valid_i(sfence_asid_valid_i),
      .inj_arm_i      (inj_arm_i && inj_target_i == APB_ARRAY_L2TLB),
      .inj_double_i   (inj_double_i),
      .inj_bit0_i     (inj_bit0_i),
      .inj_bit1_i     (inj_bit1_i),
      .inj_done_o     (l2_inj_done)
  );

  // Walk cache lookup beside the L2 result
  wire wc_hit;
  wire [LEVEL_W-1:0] wc_level;
  wire [PPN_W-1:0] wc_ppn;
  wire wc_g;

  // L2 result: fill, join a walk, start a walk, or wait for a walker
  // A fence in the read cycle already cleared the valid bits the result uses
  wire l2p_stale = sfence_valid_i && sfence_hart_i == l2p_hart_q;
  wire l2p_live = l2p_valid_q && res_ok;
  wire l2_fill_now = l2p_live && !l2p_stale && l2_hit;
  reg [WALKERS-1:0] wk_join;
  reg [WALKERS-1:0] wk_start;
  reg join_found;
  reg idle_found;
  reg [WALKER_W-1:0] join_idx;
  reg [WALKER_W-1:0] idle_idx;
  integer w;

  always @(*) begin
    join_found = 1'b0;
    idle_found = 1'b0;
    join_idx   = {WALKER_W{1'b0}};
    idle_idx   = {WALKER_W{1'b0}};
    for (w = WALKERS - 1; w >= 0; w = w - 1) begin
      if (wk_busy[w] && !wk_done[w] && !wk_stale[w] &&
          wk_hart[w*HART_W+:HART_W] == l2p_hart_q && wk_vpn[w*VPN_W+:VPN_W] == l2p_vpn_q &&
          wk_asid[w*ASID_W+:ASID_W] == l2p_asid_q) begin
        join_found = 1'b1;
        join_idx   = w[WALKER_W-1:0];
      end
      if (!wk_busy[w]) begin
        idle_found = 1'b1;
        idle_idx   = w[WALKER_W-1:0];
      end
    end

    res_go = l2p_live;
    res_walker = join_found ? join_idx : idle_idx;
    wk_join = {WALKERS{1'b0}};
    wk_start = {WALKERS{1'b0}};
    if (l2p_stale || (l2_perr && l2_hold && !l2_hit)) begin
      res_state = WS_LOOK;
    end else if (l2_hit) begin
      res_state = WS_ANS;
    end else if (join_found) begin
      res_state = WS_WALK;
      wk_join[join_idx] = l2p_live;
    end else if (idle_found) begin
      res_state = WS_WALK;
      wk_start[idle_idx] = l2p_live;
    end else begin
      res_state = WS_WAITW;
    end
  end

  // Walkers
  wire [WALKERS-1:0] wk_fill_req;
  wire [WALKERS*TE_DATA_W-1:0] wk_fill_entry;
  wire [WALKERS-1:0] wk_fill_itlb;
  wire [WALKERS-1:0] wk_fill_dtlb;
  reg [WALKERS-1:0] wk_fill_grant;

  jc_mmu_ptw #(
      .NUM_HARTS(NUM_HARTS)
  ) u_ptw (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ra_active_i     (ra_active_i),
      .pmp_state_i     (pmp_state),
      .sf_valid_i      (sfence_valid_i),
      .sf_hart_i       (sfence_hart_i),
      .sf_asid_valid_i (sfence_asid_valid_i),
      .sf_asid_i       (sfence_asid_i),
      .wc_hart_i       (l2p_hart_q),
      .wc_asid_i       (l2p_asid_q),
      .wc_key_i        (l2p_vpn_q[VPN_W-1:VPN_PART_W]),
      .wc_hit_o        (wc_hit),
      .wc_level_o      (wc_level),
      .wc_ppn_o        (wc_ppn),
      .wc_g_o          (wc_g),
      .start_i         (wk_start),
      .start_hart_i    (l2p_hart_q),
      .start_vpn_i     (l2p_vpn_q),
      .start_asid_i    (l2p_asid_q),
      .start_level_i   (wc_hit ? wc_level : LEVEL_1G),
      .start_ppn_i     (wc_hit ? {{(PTE_PPN_W - PPN_W) {1'b0}}, wc_ppn} : l2p_root_q),
      .start_g_i       (wc_hit && wc_g),
      .start_fetch_i   (l2p_fetch_q),
      .join_i          (wk_join),
      .join_fetch_i    (l2p_fetch_q),
      .live_fetch_i    (wk_live_fetch),
      .busy_o          (wk_busy),
      .hart_o          (wk_hart),
      .vpn_o           (wk_vpn),
      .asid_o          (wk_asid),
      .stale_o         (wk_stale),
      .missed_o        (wk_missed),
      .ptw_req_valid_o (ptw_req_valid_o),
      .ptw_req_ready_i (ptw_req_ready_i),
      .ptw_req_id_o    (ptw_req_id_o),
      .ptw_req_hart_o  (ptw_req_hart_o),
      .ptw_req_paddr_o (ptw_req_paddr_o),
      .ptw_req_nomiss_o(ptw_req_nomiss_o),
      .ptw_req_ra_o    (ptw_req_ra_o),
      .ptw_rsp_valid_i (ptw_rsp_valid_i),
      .ptw_rsp_id_i    (ptw_rsp_id_i),
      .ptw_rsp_data_i  (ptw_rsp_data_i),
      .ptw_rsp_err_i   (ptw_rsp_err_i),
      .ptw_rsp_miss_i  (ptw_rsp_miss_i),
      .ptw_rsp_poison_i(ptw_rsp_poison_i),
      .fill_req_o      (wk_fill_req),
      .fill_entry_o    (wk_fill_entry),
      .fill_itlb_o     (wk_fill_itlb),
      .fill_dtlb_o     (wk_fill_dtlb),
      .fill_grant_i    (wk_fill_grant),
      .done_o          (wk_done),
      .done_fk_o       (wk_fk),
      .done_stale_o    (wk_done_stale),
      .done_line_o     (wk_line)
  );

  // Fills: an L2 hit first, then one walker, alternating
  reg fill_turn_q;
  wire fill_pick = wk_fill_req[1] && (!wk_fill_req[0] || fill_turn_q);
  wire wk_fill_go = (|wk_fill_req) && !l2_fill_now;
  wire [TE_DATA_W-1:0] wk_entry = wk_fill_entry[fill_pick*TE_DATA_W+:TE_DATA_W];

  always @(*) begin
    wk_fill_grant = {WALKERS{1'b0}};
    if (wk_fill_go) wk_fill_grant[fill_pick] = 1'b1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_turn_q <= 1'b0;
    end else if (wk_fill_go) begin
      fill_turn_q <= !fill_pick;
    end
  end

  // The ITLB takes a walk's leaf only while a fetch still waits for it, so that its own pin
  // of the hart's last fill belongs to that fetch
  assign dtlb_fill_valid = (l2_fill_now && !l2p_fetch_q) || (wk_fill_go && wk_fill_dtlb[fill_pick]);
  assign dtlb_fill_entry = l2_fill_now ? l2_entry : wk_entry;
  assign dtlb_fill_go = dtlb_fill_valid &&
      !(sfence_valid_i && sfence_hart_i == dtlb_fill_entry[TE_HART_LSB+:HART_W]);
  assign itlb_fill_valid_o = (l2_fill_now && l2p_fetch_q) ||
      (wk_fill_go && wk_fill_itlb[fill_pick] && wk_live_fetch[fill_pick]);
  assign itlb_fill_entry_o = l2_fill_now ? l2_entry : wk_entry;
  assign l2_wr_valid = wk_fill_go;
  assign l2_wr_entry = wk_entry;

  // Fetch PMP and PMA
  wire [MAX_HARTS*PMP_HART_W-1:0] pmp_state_all = {
    {(MAX_HARTS - NUM_HARTS) * PMP_HART_W{1'b0}}, pmp_state
  };
  wire [PMP_HART_W-1:0] fe_pmp_state = fe_pmp_hart_i[0] ? pmp_state_all[PMP_HART_W+:PMP_HART_W] :
      pmp_state_all[0+:PMP_HART_W];
  wire [1:0] fe_priv = fe_pmp_hart_i[0] ? priv_all[3:2] : priv_all[1:0];
  wire [PMP_WORDS-1:0] fe_word_ok;
  wire fe_ok_unused;

  jc_mmu_pmp_chk u_fe_pmp (
      .state_i  (fe_pmp_state),
      .priv_i   (fe_priv),
      .acc_i    (ACC_FETCH),
      .block_i  (fe_pmp_block_i),
      .words_i  ({PMP_WORDS{1'b1}}),
      .word_ok_o(fe_word_ok),
      .ok_o     (fe_ok_unused)
  );

  assign fe_pmp_ok_o = fe_word_ok & {PMP_WORDS{({fe_pmp_block_i, 4'b0000} >= IO_LIMIT)}};

  // Parity event sources: L2 TLB, DTLB port 0, DTLB port 1
  localparam PERR_SRC_N = 3;
  wire [PERR_SRC_N-1:0] perr_new = {dtlb_perr[1], dtlb_perr[0], l2_perr && !l2_hold};
  wire [PERR_SRC_N*HART_W-1:0] perr_new_hart = {dtlb_perr_hart, l2p_hart_q};
  wire [PERR_SRC_N*VPN_W-1:0] perr_new_vpn = {dtlb_perr_vpn, l2p_vpn_q};
  reg [PERR_SRC_N-1:0] perr_wait_q;
  reg [PERR_SRC_N*HART_W-1:0] perr_hart_q;
  reg [PERR_SRC_N*VPN_W-1:0] perr_vpn_q;

  // Pick waiting events before new ones. A source whose register is full holds its next error
  // instead, so the bad entry stays and the access looks it up again later.
  wire perr_any_wait = |perr_wait_q;
  wire [PERR_SRC_N-1:0] perr_pool = perr_any_wait ? perr_wait_q : perr_new;
  reg [PERR_SRC_N-1:0] perr_pick;
  reg [HART_W-1:0] perr_pick_hart;
  reg [VPN_W-1:0] perr_pick_vpn;
  reg [PERR_SRC_N-1:0] perr_wait_d;
  reg [PERR_SRC_N*HART_W-1:0] perr_hart_d;
  reg [PERR_SRC_N*VPN_W-1:0] perr_vpn_d;
  integer e;

  always @(*) begin
    perr_pick = {PERR_SRC_N{1'b0}};
    perr_pick_hart = {HART_W{1'b0}};
    perr_pick_vpn = {VPN_W{1'b0}};
    for (e = PERR_SRC_N - 1; e >= 0; e = e - 1) begin
      if (perr_pool[e]) begin
        perr_pick = {PERR_SRC_N{1'b0}};
        perr_pick[e] = 1'b1;
        perr_pick_hart = perr_any_wait ? perr_hart_q[e*HART_W+:HART_W] :
            perr_new_hart[e*HART_W+:HART_W];
        perr_pick_vpn = perr_any_wait ? perr_vpn_q[e*VPN_W+:VPN_W] : perr_new_vpn[e*VPN_W+:VPN_W];
      end
    end

    // Hold every event not reported now
    perr_wait_d = (perr_wait_q | perr_new) & ~perr_pick;
    perr_hart_d = perr_hart_q;
    perr_vpn_d  = perr_vpn_q;
    for (e = 0; e < PERR_SRC_N; e = e + 1) begin
      if (perr_new[e]) begin
        perr_hart_d[e*HART_W+:HART_W] = perr_new_hart[e*HART_W+:HART_W];
        perr_vpn_d[e*VPN_W+:VPN_W] = perr_new_vpn[e*VPN_W+:VPN_W];
      end
    end
  end

  // Hold the L2 TLB while its register is full, and a DTLB port when its register will be full
  // in the cycle its lookup reaches TG
  assign l2_hold   = perr_wait_q[0];
  assign dtlb_hold = perr_wait_d[PERR_SRC_N-1:1];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perr_wait_q <= {PERR_SRC_N{1'b0}};
      perr_hart_q <= {PERR_SRC_N * HART_W{1'b0}};
      perr_vpn_q  <= {PERR_SRC_N * VPN_W{1'b0}};
      dtlb_held_q <= {DPORTS{1'b0}};
    end else begin
      perr_wait_q <= perr_wait_d;
      perr_hart_q <= perr_hart_d;
      perr_vpn_q  <= perr_vpn_d;
      dtlb_held_q <= dtlb_hold;
    end
  end

  // Report one event a cycle
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_evt_valid_o <= 1'b0;
      err_evt_code_o  <= APB_ERR_EVT_NONE;
      err_evt_array_o <= APB_ARRAY_NONE;
      err_evt_hart_o  <= {HART_W{1'b0}};
      err_evt_addr_o  <= {PADDR_W{1'b0}};
    end else begin
      err_evt_valid_o <= |perr_pool;
      err_evt_code_o <= APB_ERR_EVT_REFETCHED;
      err_evt_array_o <= perr_pick[0] ? APB_ARRAY_L2TLB : APB_ARRAY_DTLB;
      err_evt_hart_o <= perr_pick_hart;
      err_evt_addr_o <= {
        {(PADDR_W - VPN_W - PAGE_OFF_W) {1'b0}}, perr_pick_vpn, {PAGE_OFF_W{1'b0}}
      };
    end
  end

  assign inj_done_o = dtlb_inj_done || l2_inj_done;

  // Answer a fence in the next cycle, when every array has taken it
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sfence_done_o <= 1'b0;
    end else begin
      sfence_done_o <= sfence_valid_i && !sfence_done_o;
    end
  end

endmodule
