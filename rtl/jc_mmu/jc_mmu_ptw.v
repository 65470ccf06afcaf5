// Two page-table walkers with their walk cache, PMP check and PTE port

module jc_mmu_ptw #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    ra_active_i,
    pmp_state_i,
    sf_valid_i,
    sf_hart_i,
    sf_asid_valid_i,
    sf_asid_i,
    wc_hart_i,
    wc_asid_i,
    wc_key_i,
    wc_hit_o,
    wc_level_o,
    wc_ppn_o,
    wc_g_o,
    start_i,
    start_hart_i,
    start_vpn_i,
    start_asid_i,
    start_level_i,
    start_ppn_i,
    start_g_i,
    start_fetch_i,
    join_i,
    join_fetch_i,
    live_fetch_i,
    busy_o,
    hart_o,
    vpn_o,
    asid_o,
    stale_o,
    missed_o,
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
    fill_req_o,
    fill_entry_o,
    fill_itlb_o,
    fill_dtlb_o,
    fill_grant_i,
    done_o,
    done_fk_o,
    done_stale_o,
    done_line_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_mmu_defs.vh"

  input wire clk_i;
  input wire rst_ni;

  input wire [NUM_HARTS-1:0] ra_active_i;
  input wire [NUM_HARTS*PMP_HART_W-1:0] pmp_state_i;

  // SFENCE.VMA of one hart
  input wire sf_valid_i;
  input wire [HART_W-1:0] sf_hart_i;
  input wire sf_asid_valid_i;
  input wire [ASID_W-1:0] sf_asid_i;

  // Walk cache lookup for a walk about to start
  input wire [HART_W-1:0] wc_hart_i;
  input wire [ASID_W-1:0] wc_asid_i;
  input wire [WC_KEY_W-1:0] wc_key_i;
  output wire wc_hit_o;
  output wire [LEVEL_W-1:0] wc_level_o;
  output wire [PPN_W-1:0] wc_ppn_o;
  output wire wc_g_o;

  // Start and join, one-hot per walker
  input wire [WALKERS-1:0] start_i;
  input wire [HART_W-1:0] start_hart_i;
  input wire [VPN_W-1:0] start_vpn_i;
  input wire [ASID_W-1:0] start_asid_i;
  input wire [LEVEL_W-1:0] start_level_i;
  input wire [PTE_PPN_W-1:0] start_ppn_i;
  input wire start_g_i;
  input wire start_fetch_i;
  input wire [WALKERS-1:0] join_i;
  input wire join_fetch_i;
  input wire [WALKERS-1:0] live_fetch_i;

  // Walker state
  output wire [WALKERS-1:0] busy_o;
  output wire [WALKERS*HART_W-1:0] hart_o;
  output wire [WALKERS*VPN_W-1:0] vpn_o;
  output wire [WALKERS*ASID_W-1:0] asid_o;
  output wire [WALKERS-1:0] stale_o;
  output wire [WALKERS-1:0] missed_o;

  // PTE reads through the L1D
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

  // Leaf fills
  output wire [WALKERS-1:0] fill_req_o;
  output wire [WALKERS*TE_DATA_W-1:0] fill_entry_o;
  output wire [WALKERS-1:0] fill_itlb_o;
  output wire [WALKERS-1:0] fill_dtlb_o;
  input wire [WALKERS-1:0] fill_grant_i;

  // Walk ends
  output wire [WALKERS-1:0] done_o;
  output wire [WALKERS*FK_W-1:0] done_fk_o;
  output wire [WALKERS-1:0] done_stale_o;
  output wire [WALKERS*LINE_ADDR_W-1:0] done_line_o;

  wire [WALKERS-1:0] chk_req;
  wire [WALKERS-1:0] chk_grant;
  wire [WALKERS*PADDR_W-1:0] pte_addr;
  wire [WALKERS-1:0] req_valid;
  wire [WALKERS-1:0] req_grant;
  wire [WALKERS-1:0] wc_ins_valid;
  wire [WALKERS-1:0] wc_ins_g;
  wire [WALKERS-1:0] wc_ins_mid;
  wire [WALKERS*WC_KEY_W-1:0] wc_ins_key;
  wire [WALKERS*PPN_W-1:0] wc_ins_ppn;
  wire chk_ok;

  genvar g;
  generate
    for (g = 0; g < WALKERS; g = g + 1) begin : g_walker
      jc_mmu_walker u_walker (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .start_i       (start_i[g]),
          .start_hart_i  (start_hart_i),
          .start_vpn_i   (start_vpn_i),
          .start_asid_i  (start_asid_i),
          .start_level_i (start_level_i),
          .start_ppn_i   (start_ppn_i),
          .start_g_i     (start_g_i),
          .start_fetch_i (start_fetch_i),
          .join_i        (join_i[g]),
          .join_fetch_i  (join_fetch_i),
          .sf_valid_i    (sf_valid_i),
          .sf_hart_i     (sf_hart_i),
          .busy_o        (busy_o[g]),
          .hart_o        (hart_o[g*HART_W+:HART_W]),
          .vpn_o         (vpn_o[g*VPN_W+:VPN_W]),
          .asid_o        (asid_o[g*ASID_W+:ASID_W]),
          .stale_o       (stale_o[g]),
          .missed_o      (missed_o[g]),
          .chk_req_o     (chk_req[g]),
          .chk_grant_i   (chk_grant[g]),
          .chk_ok_i      (chk_ok),
          .pte_addr_o    (pte_addr[g*PADDR_W+:PADDR_W]),
          .req_valid_o   (req_valid[g]),
          .req_grant_i   (req_grant[g]),
          .rsp_valid_i   (ptw_rsp_valid_i && ptw_rsp_id_i == g),
          .rsp_data_i    (ptw_rsp_data_i),
          .rsp_err_i     (ptw_rsp_err_i),
          .rsp_miss_i    (ptw_rsp_miss_i),
          .rsp_poison_i  (ptw_rsp_poison_i),
          .wc_ins_valid_o(wc_ins_valid[g]),
          .wc_ins_g_o    (wc_ins_g[g]),
          .wc_ins_mid_o  (wc_ins_mid[g]),
          .wc_ins_key_o  (wc_ins_key[g*WC_KEY_W+:WC_KEY_W]),
          .wc_ins_ppn_o  (wc_ins_ppn[g*PPN_W+:PPN_W]),
          .fill_req_o    (fill_req_o[g]),
          .fill_entry_o  (fill_entry_o[g*TE_DATA_W+:TE_DATA_W]),
          .fill_itlb_o   (fill_itlb_o[g]),
          .fill_dtlb_o   (fill_dtlb_o[g]),
          .fill_grant_i  (fill_grant_i[g]),
          .done_o        (done_o[g]),
          .done_fk_o     (done_fk_o[g*FK_W+:FK_W]),
          .done_stale_o  (done_stale_o[g])
      );
    end
  endgenerate

  // Per-hart inputs padded to the largest hart count
  wire [MAX_HARTS-1:0] ra_all = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, ra_active_i};
  wire [MAX_HARTS*PMP_HART_W-1:0] pmp_state_all = {
    {(MAX_HARTS - NUM_HARTS) * PMP_HART_W{1'b0}}, pmp_state_i
  };

  // Shared PMP check of PTE addresses, alternating between walkers
  reg chk_turn_q;
  wire chk_pick = chk_req[1] && (!chk_req[0] || chk_turn_q);
  assign chk_grant = chk_req & (chk_pick ? 2'b10 : 2'b01);
  wire [BLOCK_ADDR_W-1:0] chk_block = pte_addr[chk_pick*PADDR_W+4+:BLOCK_ADDR_W];
  wire chk_upper = pte_addr[chk_pick*PADDR_W+3];
  wire [HART_W-1:0] chk_hart = hart_o[chk_pick*HART_W+:HART_W];
  wire [PMP_WORDS-1:0] chk_word_ok_unused;
  wire [PMP_HART_W-1:0] chk_state = chk_hart[0] ? pmp_state_all[PMP_HART_W+:PMP_HART_W] :
      pmp_state_all[0+:PMP_HART_W];

  jc_mmu_pmp_chk u_pmp (
      .state_i  (chk_state),
      .priv_i   (PRIV_S),
      .acc_i    (ACC_LOAD),
      .block_i  (chk_block),
      .words_i  (chk_upper ? 4'b1100 : 4'b0011),
      .word_ok_o(chk_word_ok_unused),
      .ok_o     (chk_ok)
  );

  // PTE read port, held to one walker until taken
  reg req_lock_q;
  reg req_owner_q;
  reg req_turn_q;
  reg req_nomiss_q;
  reg req_ra_q;
  wire req_pick_free = req_valid[1] && (!req_valid[0] || req_turn_q);
  wire req_pick = req_lock_q ? req_owner_q : req_pick_free;
  wire [HART_W-1:0] req_hart = hart_o[req_pick*HART_W+:HART_W];
  wire req_ra_now = ra_all[req_hart] && !live_fetch_i[req_pick];
  wire req_nomiss_now = req_ra_now && !missed_o[req_pick];

  assign ptw_req_valid_o = |req_valid;
  assign ptw_req_id_o = req_pick;
  assign ptw_req_hart_o = req_hart;
  assign ptw_req_paddr_o = pte_addr[req_pick*PADDR_W+:PADDR_W];
  assign ptw_req_nomiss_o = req_lock_q ? req_nomiss_q : req_nomiss_now;
  assign ptw_req_ra_o = req_lock_q ? req_ra_q : req_ra_now;
  assign req_grant = (ptw_req_valid_o && ptw_req_ready_i) ? (req_pick ? 2'b10 : 2'b01) : 2'b00;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_turn_q <= 1'b0;
      req_lock_q <= 1'b0;
      req_owner_q <= 1'b0;
      req_turn_q <= 1'b0;
      req_nomiss_q <= 1'b0;
      req_ra_q <= 1'b0;
    end else begin
      if (|chk_req) chk_turn_q <= !chk_pick;
      req_lock_q <= ptw_req_valid_o && !ptw_req_ready_i;
      req_owner_q <= req_pick;
      req_nomiss_q <= ptw_req_nomiss_o;
      req_ra_q <= ptw_req_ra_o;
      if (ptw_req_valid_o && ptw_req_ready_i) req_turn_q <= !req_pick;
    end
  end

  // Walk cache, one insert a cycle
  wire wc_pick = !wc_ins_valid[0];

  jc_mmu_wcache #(
      .NUM_HARTS(NUM_HARTS)
  ) u_wcache (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lk_hart_i      (wc_hart_i),
      .lk_asid_i      (wc_asid_i),
      .lk_key_i       (wc_key_i),
      .lk_hit_o       (wc_hit_o),
      .lk_level_o     (wc_level_o),
      .lk_ppn_o       (wc_ppn_o),
      .lk_g_o         (wc_g_o),
      .ins_valid_i    (|wc_ins_valid),
      .ins_hart_i     (hart_o[wc_pick*HART_W+:HART_W]),
      .ins_asid_i     (asid_o[wc_pick*ASID_W+:ASID_W]),
      .ins_g_i        (wc_ins_g[wc_pick]),
      .ins_mid_i      (wc_ins_mid[wc_pick]),
      .ins_key_i      (wc_ins_key[wc_pick*WC_KEY_W+:WC_KEY_W]),
      .ins_ppn_i      (wc_ins_ppn[wc_pick*PPN_W+:PPN_W]),
      .sf_valid_i     (sf_valid_i),
      .sf_hart_i      (sf_hart_i),
      .sf_asid_valid_i(sf_asid_valid_i),
      .sf_asid_i      (sf_asid_i)
  );

  // Line of the PTE that each walker read last
  genvar dl;
  generate
    for (dl = 0; dl < WALKERS; dl = dl + 1) begin : g_done_line
      assign done_line_o[dl*LINE_ADDR_W+:LINE_ADDR_W] = pte_addr[dl*PADDR_W+LINE_OFF_W+:LINE_ADDR_W];
    end
  endgenerate

endmodule
