// Front end

module jc_fe #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    boot_pc_i,
    be_icount_i,
    ra_active_i,
    ra_fetch_stop_i,
    wfi_stop_i,
    smt_ra_yield_i,
    brk_valid_i,
    brk_mispredict_i,
    rs_hart_i,
    rs_pc_i,
    flush_valid_i,
    flush_hart_i,
    flush_pc_i,
    fencei_req_i,
    fencei_done_o,
    bp_f1_valid_o,
    bp_f1_hart_o,
    bp_f1_pc_o,
    bp_f2_taken_i,
    bp_f2_target_i,
    bp_f3_valid_o,
    bp_f3_pd_cond_o,
    bp_f3_pd_jump_o,
    bp_f3_pd_call_o,
    bp_f3_pd_ret_o,
    bp_f3_taken_i,
    bp_f3_pos_i,
    bp_f3_npc_i,
    bp_f3_redirect_i,
    bp_f3_stall_i,
    bp_f3_bpq_i,
    iq_count_o,
    iq_full_o,
    iq_valid_o,
    iq_uop_o,
    ren_pop_hart_i,
    ren_pop_count_i,
    fe_rd_req_valid_o,
    fe_rd_req_ready_i,
    fe_rd_req_hart_o,
    fe_rd_req_line_o,
    fe_fill_valid_i,
    fe_fill_ready_o,
    fe_fill_hart_i,
    fe_fill_beat_i,
    fe_fill_last_i,
    fe_fill_data_i,
    fe_fill_err_i,
    bi_inv_valid_i,
    bi_inv_slot_i,
    bi_inv_line_i,
    bi_fe_done_valid_o,
    bi_fe_done_slot_o,
    inj_arm_i,
    inj_double_i,
    inj_target_i,
    inj_bit0_i,
    inj_bit1_i,
    inj_done_o,
    err_evt_valid_o,
    err_evt_code_o,
    err_evt_array_o,
    err_evt_hart_o,
    err_evt_addr_o,
    csr_priv_i,
    csr_sum_i,
    csr_mxr_i,
    csr_sv39_i,
    csr_asid_i,
    itlb_fill_valid_i,
    itlb_fill_entry_i,
    sf_valid_i,
    sf_hart_i,
    sf_addr_valid_i,
    sf_vpn_i,
    sf_asid_valid_i,
    sf_asid_i,
    itw_req_valid_o,
    itw_req_ready_i,
    itw_req_hart_o,
    itw_req_vpn_o,
    itw_cancel_o,
    itw_rsp_valid_i,
    itw_rsp_hart_i,
    itw_rsp_fault_i,
    itw_rsp_cause_i,
    itw_rsp_line_i,
    fault_line_o,
    fe_pmp_hart_o,
    fe_pmp_block_o,
    fe_pmp_ok_i
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_mmu_defs.vh"
  `include "jc_fe_defs.vh"

  localparam CINSN_W = 16;
  localparam POP_W = 3;
  localparam SLOT_W = 2;

  input wire clk_i;
  input wire rst_ni;

  // Configuration and SMT policy
  input wire [NUM_HARTS*PC_W-1:0] boot_pc_i;
  input wire [NUM_HARTS*ICOUNT_W-1:0] be_icount_i;
  input wire [NUM_HARTS-1:0] ra_active_i;
  input wire [NUM_HARTS-1:0] ra_fetch_stop_i;
  input wire [NUM_HARTS-1:0] wfi_stop_i;
  input wire [YIELD_W-1:0] smt_ra_yield_i;

  // Kills and redirects
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [HART_W-1:0] rs_hart_i;
  input wire [PC_W-1:0] rs_pc_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;
  input wire [PC_W-1:0] flush_pc_i;

  // FENCE.I from jc_rob
  input wire fencei_req_i;
  output reg fencei_done_o;

  // Branch predictor
  output wire bp_f1_valid_o;
  output wire [HART_W-1:0] bp_f1_hart_o;
  output wire [PC_W-1:1] bp_f1_pc_o;
  input wire bp_f2_taken_i;
  input wire [PC_W-1:0] bp_f2_target_i;
  output wire bp_f3_valid_o;
  output wire [HW_N-1:0] bp_f3_pd_cond_o;
  output wire [HW_N-1:0] bp_f3_pd_jump_o;
  output wire [HW_N-1:0] bp_f3_pd_call_o;
  output wire [HW_N-1:0] bp_f3_pd_ret_o;
  input wire bp_f3_taken_i;
  input wire [HW_W-1:0] bp_f3_pos_i;
  input wire [PC_W-1:0] bp_f3_npc_i;
  input wire bp_f3_redirect_i;
  input wire bp_f3_stall_i;
  input wire [BPQ_IDX_W-1:0] bp_f3_bpq_i;

  // Instruction queues to rename
  output wire [NUM_HARTS*IQ_COUNT_W-1:0] iq_count_o;
  output wire [NUM_HARTS-1:0] iq_full_o;
  output wire [NUM_HARTS*DECODE_W-1:0] iq_valid_o;
  output wire [NUM_HARTS*DECODE_W*DU_W-1:0] iq_uop_o;
  input wire [HART_W-1:0] ren_pop_hart_i;
  input wire [POP_W-1:0] ren_pop_count_i;

  // L1I misses through jc_biu
  output wire fe_rd_req_valid_o;
  input wire fe_rd_req_ready_i;
  output wire [HART_W-1:0] fe_rd_req_hart_o;
  output wire [LINE_ADDR_W-1:0] fe_rd_req_line_o;
  input wire fe_fill_valid_i;
  output wire fe_fill_ready_o;
  input wire [HART_W-1:0] fe_fill_hart_i;
  input wire [L1I_BEAT_W-1:0] fe_fill_beat_i;
  input wire fe_fill_last_i;
  input wire [BLOCK_BITS-1:0] fe_fill_data_i;
  input wire fe_fill_err_i;

  // Back-invalidates
  input wire bi_inv_valid_i;
  input wire [SLOT_W-1:0] bi_inv_slot_i;
  input wire [LINE_ADDR_W-1:0] bi_inv_line_i;
  output reg bi_fe_done_valid_o;
  output reg [SLOT_W-1:0] bi_fe_done_slot_o;

  // Error injection and events
  input wire inj_arm_i;
  input wire inj_double_i;
  input wire [2:0] inj_target_i;
  input wire [INJ_POS_W-1:0] inj_bit0_i;
  input wire [INJ_POS_W-1:0] inj_bit1_i;
  output wire inj_done_o;
  output reg err_evt_valid_o;
  output reg [EVT_CODE_W-1:0] err_evt_code_o;
  output reg [EVT_ARRAY_W-1:0] err_evt_array_o;
  output reg [HART_W-1:0] err_evt_hart_o;
  output reg [PADDR_W-1:0] err_evt_addr_o;

  // Translation state and ITLB fills
  input wire [NUM_HARTS*2-1:0] csr_priv_i;
  input wire [NUM_HARTS-1:0] csr_sum_i;
  input wire [NUM_HARTS-1:0] csr_mxr_i;
  input wire [NUM_HARTS-1:0] csr_sv39_i;
  input wire [NUM_HARTS*ASID_W-1:0] csr_asid_i;
  input wire itlb_fill_valid_i;
  input wire [TE_DATA_W-1:0] itlb_fill_entry_i;
  input wire sf_valid_i;
  input wire [HART_W-1:0] sf_hart_i;
  input wire sf_addr_valid_i;
  input wire [VPN_W-1:0] sf_vpn_i;
  input wire sf_asid_valid_i;
  input wire [ASID_W-1:0] sf_asid_i;

  // ITLB misses to jc_mmu
  output reg itw_req_valid_o;
  input wire itw_req_ready_i;
  output reg [HART_W-1:0] itw_req_hart_o;
  output reg [VPN_W-1:0] itw_req_vpn_o;
  output wire [NUM_HARTS-1:0] itw_cancel_o;
  input wire itw_rsp_valid_i;
  input wire [HART_W-1:0] itw_rsp_hart_i;
  input wire itw_rsp_fault_i;
  input wire [CAUSE_W-1:0] itw_rsp_cause_i;
  input wire [LINE_ADDR_W-1:0] itw_rsp_line_i;

  // Line of the PTE that failed each hart's last fetch walk, for the trap's error record
  output wire [NUM_HARTS*LINE_ADDR_W-1:0] fault_line_o;

  // Fetch PMP check in jc_mmu
  output wire [HART_W-1:0] fe_pmp_hart_o;
  output wire [BLOCK_ADDR_W-1:0] fe_pmp_block_o;
  input wire [PMP_WORDS-1:0] fe_pmp_ok_i;

  genvar g;

  // Kills by hart
  wire [NUM_HARTS-1:0] kill;
  wire [NUM_HARTS-1:0] flush_h;
  wire [NUM_HARTS-1:0] mp_h;
  wire [NUM_HARTS-1:0] err_use;
  wire [NUM_HARTS-1:0] miss_busy;

  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_kill
      assign flush_h[g] = flush_valid_i && flush_hart_i == g;
      assign mp_h[g] = brk_valid_i && brk_mispredict_i && rs_hart_i == g;
      assign kill[g] = flush_h[g] || mp_h[g];
    end
  endgenerate

  // F1 registers from F0
  wire f1_valid;
  wire [HART_W-1:0] f1_hart;
  wire [PC_W-1:0] f1_pc;
  wire [L1I_SET_W-1:0] f1_set;

  // F2 and F3 registers
  reg f2_valid_q;
  reg [HART_W-1:0] f2_hart_q;
  reg [PC_W-1:0] f2_pc_q;
  reg [L1I_SET_W-1:0] f2_set_q;
  reg f3_valid_q;
  reg f3_srv_q;
  reg [HART_W-1:0] f3_hart_q;
  reg [PC_W-1:0] f3_pc_q;
  reg [BLOCK_BITS-1:0] f3_data_q;
  reg [HW_N-1:0] f3_hwfault_q;
  reg [CAUSE_W-1:0] f3_cause_q;

  // Translation wait state per hart, padded to two harts
  reg [NUM_HARTS-1:0] itlb_wait_q;
  reg [NUM_HARTS-1:0] itw_pend_q;
  reg [NUM_HARTS-1:0] itw_sent_q;
  reg [NUM_HARTS-1:0] itw_dead_q;
  reg [NUM_HARTS-1:0] pend_fault_q;
  reg [CAUSE_W-1:0] pend_cause_q[0:NUM_HARTS-1];
  reg [LINE_ADDR_W-1:0] pend_line_q[0:NUM_HARTS-1];
  reg [VPN_W-1:0] itw_vpn_q[0:NUM_HARTS-1];

  // ITLB, one lookup port in F1
  wire tlb_valid;
  wire tlb_hit;
  wire tlb_miss;
  wire tlb_pfault;
  wire tlb_afault;
  wire [PPN_W-1:0] tlb_ppn;
  wire tlb_perr;
  wire tlb_inj_done;
  wire [$clog2(L1TLB_N)-1:0] unused_tlb_fill_idx;

  jc_mmu_tlb #(
      .NUM_HARTS(NUM_HARTS),
      .PORTS(1),
      .ENTRIES(L1TLB_N)
  ) u_itlb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .csr_priv_i     (csr_priv_i),
      .csr_sum_i      (csr_sum_i),
      .csr_mxr_i      (csr_mxr_i),
      .csr_sv39_i     (csr_sv39_i),
      .csr_asid_i     (csr_asid_i),
      .lk_valid_i     (f1_valid),
      .lk_hart_i      (f1_hart),
      .lk_vpage_i     (f1_pc[PC_W-1:PAGE_OFF_W]),
      .lk_acc_i       (ACC_FETCH),
      .rs_valid_o     (tlb_valid),
      .rs_hit_o       (tlb_hit),
      .rs_miss_o      (tlb_miss),
      .rs_pfault_o    (tlb_pfault),
      .rs_afault_o    (tlb_afault),
      .rs_ppn_o       (tlb_ppn),
      .rs_perr_o      (tlb_perr),
      .perr_hold_i    (1'b0),
      .fill_valid_i   (itlb_fill_valid_i),
      .fill_entry_i   (itlb_fill_entry_i),
      .fill_idx_o     (unused_tlb_fill_idx),
      .pin_i          ({L1TLB_N{1'b0}}),
      .sf_valid_i     (sf_valid_i),
      .sf_hart_i      (sf_hart_i),
      .sf_addr_valid_i(sf_addr_valid_i),
      .sf_vpn_i       (sf_vpn_i),
      .sf_asid_valid_i(sf_asid_valid_i),
      .sf_asid_i      (sf_asid_i),
      .inj_arm_i      (inj_arm_i && inj_target_i == INJ_ITLB),
      .inj_double_i   (inj_double_i),
      .inj_bit0_i     (inj_bit0_i),
      .inj_bit1_i     (inj_bit1_i),
      .inj_done_o     (tlb_inj_done)
  );

  // L1I arrays
  wire [L1I_WAYS*L1I_ROW_BITS-1:0] way_data;
  wire [L1I_WAYS*L1I_TAGW_BITS-1:0] set_tags;
  wire [L1I_WAYS-1:0] set_valid;
  wire pinv_valid;
  wire [L1I_WAYS-1:0] pinv_ways;
  wire wr_en;
  wire wr_first;
  wire [L1I_WAY_W-1:0] wr_way;
  wire [L1I_ROW_W-1:0] wr_row;
  wire [BLOCK_BITS-1:0] wr_data;
  wire ins_valid;
  wire [L1I_SET_W-1:0] ins_set;
  wire [L1I_WAY_W-1:0] ins_way;
  wire [L1I_TAG_W-1:0] ins_tag;
  wire [L1I_WAYS-1:0] vic_excl;
  wire [L1I_WAY_W-1:0] vic_way;
  wire miss_start;
  wire [PADDR_W-1:0] f2_paddr;
  wire l1i_inj_done;

  jc_fe_l1i u_l1i (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_en_i     (f1_valid),
      .rd_row_i    ({f1_set, f1_pc[LINE_OFF_W-1:BLOCK_OFF_W]}),
      .rd_data_o   (way_data),
      .lk_set_i    (f2_set_q),
      .lk_tag_o    (set_tags),
      .lk_valid_o  (set_valid),
      .pinv_valid_i(pinv_valid),
      .pinv_set_i  (f2_set_q),
      .pinv_ways_i (pinv_ways),
      .wr_en_i     (wr_en),
      .wr_first_i  (wr_first),
      .wr_way_i    (wr_way),
      .wr_row_i    (wr_row),
      .wr_data_i   (wr_data),
      .ins_valid_i (ins_valid),
      .ins_set_i   (ins_set),
      .ins_way_i   (ins_way),
      .ins_tag_i   (ins_tag),
      .bi_valid_i  (bi_inv_valid_i),
      .bi_line_i   (bi_inv_line_i),
      .fencei_i    (fencei_req_i),
      .vic_set_i   (f2_paddr[LINE_OFF_W+L1I_SET_W-1:LINE_OFF_W]),
      .vic_excl_i  (vic_excl),
      .vic_take_i  (miss_start),
      .vic_way_o   (vic_way),
      .inj_arm_i   (inj_arm_i),
      .inj_double_i(inj_double_i),
      .inj_target_i(inj_target_i),
      .inj_bit0_i  (inj_bit0_i),
      .inj_bit1_i  (inj_bit1_i),
      .inj_done_o  (l1i_inj_done)
  );

  assign inj_done_o = l1i_inj_done || tlb_inj_done;

  // F2 checks
  wire [NUM_HARTS-1:0] err_valid;
  wire [NUM_HARTS*LINE_ADDR_W-1:0] err_line;
  wire [NUM_HARTS*CAUSE_W-1:0] pend_cause;
  wire f2_tlb_wait;
  wire f2_fault;
  wire f2_pend_use;
  wire f2_err_use;
  wire f2_index_bad;
  wire f2_parity;
  wire f2_hit;
  wire f2_miss;
  wire [BLOCK_BITS-1:0] f2_data;
  wire f2_srv_hit;
  wire [NUM_HARTS-1:0] srv_valid;
  wire [NUM_HARTS*L1I_BEAT_W-1:0] srv_block;
  wire [NUM_HARTS*BLOCK_BITS-1:0] srv_data;
  wire [NUM_HARTS-1:0] srv_take;
  wire [NUM_HARTS*LINE_ADDR_W-1:0] miss_line;
  wire [HW_N-1:0] f2_hwfault;
  wire [CAUSE_W-1:0] f2_cause;
  wire f2_evt_valid;
  wire [EVT_ARRAY_W-1:0] f2_evt_array;

  // A hart fetches nothing past a fault that it delivered until its next kill, so no younger
  // walk of the hart replaces the line before the fault's trap reads it
  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_pend
      assign pend_cause[g*CAUSE_W+:CAUSE_W] = pend_cause_q[g];
      assign fault_line_o[g*LINE_ADDR_W+:LINE_ADDR_W] = pend_line_q[g];
    end
  endgenerate

  jc_fe_f2 #(
      .NUM_HARTS(NUM_HARTS)
  ) u_f2 (
      .f2_valid_i  (f2_valid_q && tlb_valid),
      .f2_hart_i   (f2_hart_q),
      .f2_poff_i   (f2_pc_q[PAGE_OFF_W-1:0]),
      .f2_set_i    (f2_set_q),
      .tlb_hit_i   (tlb_hit),
      .tlb_miss_i  (tlb_miss),
      .tlb_pfault_i(tlb_pfault),
      .tlb_afault_i(tlb_afault),
      .tlb_ppn_i   (tlb_ppn),
      .tlb_perr_i  (tlb_perr),
      .tag_i       (set_tags),
      .valid_i     (set_valid),
      .data_i      (way_data),
      .pmp_ok_i    (fe_pmp_ok_i),
      .err_valid_i (err_valid),
      .err_line_i  (err_line),
      .pend_fault_i(pend_fault_q),
      .pend_cause_i(pend_cause),
      .srv_valid_i (srv_valid),
      .srv_line_i  (miss_line),
      .srv_block_i (srv_block),
      .srv_data_i  (srv_data),
      .paddr_o     (f2_paddr),
      .tlb_wait_o  (f2_tlb_wait),
      .fault_o     (f2_fault),
      .pend_use_o  (f2_pend_use),
      .err_use_o   (f2_err_use),
      .index_bad_o (f2_index_bad),
      .parity_o    (f2_parity),
      .pinv_ways_o (pinv_ways),
      .hit_o       (f2_hit),
      .miss_o      (f2_miss),
      .srv_hit_o   (f2_srv_hit),
      .data_o      (f2_data),
      .hwfault_o   (f2_hwfault),
      .cause_o     (f2_cause),
      .evt_valid_o (f2_evt_valid),
      .evt_array_o (f2_evt_array)
  );

  assign fe_pmp_hart_o = f2_hart_q;
  assign fe_pmp_block_o = f2_paddr[PADDR_W-1:BLOCK_OFF_W];
  assign pinv_valid = f2_parity;

  // F3 outcome
  wire f3_drop;
  wire [PC_W-1:0] f3_drop_pc;
  wire f3_stop;
  wire f3_deliver;

  // Blocks still wanted in F2 and F1
  reg f2_kill;
  reg f1_kill;
  reg f2_busy;

  always @(*) begin : b_f2_kill
    integer h;
    f2_kill = 1'b0;
    f1_kill = 1'b0;
    f2_busy = 1'b0;
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (f2_hart_q == h[HART_W-1:0]) f2_kill = kill[h];
      if (f2_hart_q == h[HART_W-1:0]) f2_busy = miss_busy[h];
      if (f1_hart == h[HART_W-1:0]) f1_kill = kill[h];
    end
  end

  wire f3_drop_f2 = f3_drop && f3_hart_q == f2_hart_q;
  wire f2_live = f2_valid_q && !f2_kill && !f3_drop_f2;
  wire f2_replay = f2_live && (f2_tlb_wait || f2_index_bad || f2_parity || f2_miss);
  wire f2_next = f2_live && (f2_hit || f2_fault);
  wire f2_taken = f2_next && bp_f2_taken_i;
  wire f1_live = f1_valid && !f1_kill && !(f3_drop && f3_hart_q == f1_hart) &&
      !((f2_replay || f2_taken) && f2_hart_q == f1_hart);

  // Miss start and victim
  wire [NUM_HARTS*L1I_WAY_W-1:0] miss_way;
  reg [L1I_WAYS-1:0] excl;

  assign miss_start = f2_live && f2_miss && !f2_busy;

  always @(*) begin : b_excl
    integer h;
    excl = {L1I_WAYS{1'b0}};
    for (h = 0; h < NUM_HARTS; h = h + 1) begin
      if (miss_busy[h] && h[HART_W-1:0] != f2_hart_q &&
          miss_line[h*LINE_ADDR_W+:L1I_SET_W] == f2_paddr[LINE_OFF_W+:L1I_SET_W]) begin
        excl[miss_way[h*L1I_WAY_W+:L1I_WAY_W]] = 1'b1;
      end
    end
  end

  assign vic_excl = excl;

  jc_fe_miss #(
      .NUM_HARTS(NUM_HARTS)
  ) u_miss (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (miss_start),
      .start_hart_i     (f2_hart_q),
      .start_line_i     (f2_paddr[PADDR_W-1:LINE_OFF_W]),
      .start_way_i      (vic_way),
      .start_block_i    (f2_paddr[LINE_OFF_W-1:BLOCK_OFF_W]),
      .busy_o           (miss_busy),
      .line_o           (miss_line),
      .way_o            (miss_way),
      .fe_rd_req_valid_o(fe_rd_req_valid_o),
      .fe_rd_req_ready_i(fe_rd_req_ready_i),
      .fe_rd_req_hart_o (fe_rd_req_hart_o),
      .fe_rd_req_line_o (fe_rd_req_line_o),
      .fe_fill_valid_i  (fe_fill_valid_i),
      .fe_fill_ready_o  (fe_fill_ready_o),
      .fe_fill_hart_i   (fe_fill_hart_i),
      .fe_fill_beat_i   (fe_fill_beat_i),
      .fe_fill_last_i   (fe_fill_last_i),
      .fe_fill_data_i   (fe_fill_data_i),
      .fe_fill_err_i    (fe_fill_err_i),
      .bi_valid_i       (bi_inv_valid_i),
      .bi_line_i        (bi_inv_line_i),
      .fencei_i         (fencei_req_i),
      .kill_i           (kill),
      .err_use_i        (err_use),
      .err_valid_o      (err_valid),
      .err_line_o       (err_line),
      .srv_take_i       (srv_take),
      .srv_valid_o      (srv_valid),
      .srv_block_o      (srv_block),
      .srv_data_o       (srv_data),
      .wr_en_o          (wr_en),
      .wr_first_o       (wr_first),
      .wr_way_o         (wr_way),
      .wr_row_o         (wr_row),
      .wr_data_o        (wr_data),
      .ins_valid_o      (ins_valid),
      .ins_set_o        (ins_set),
      .ins_way_o        (ins_way),
      .ins_tag_o        (ins_tag)
  );

  // Redirects, holds and stops by hart
  wire [NUM_HARTS-1:0] redir_valid;
  wire [NUM_HARTS*PC_W-1:0] redir_pc;
  wire [NUM_HARTS-1:0] hold;
  wire [NUM_HARTS-1:0] stop_set;

  generate
    for (g = 0; g < NUM_HARTS; g = g + 1) begin : g_redir
      wire f3_this = f3_drop && f3_hart_q == g;
      wire f2_this = (f2_replay || f2_taken) && f2_hart_q == g;

      assign redir_valid[g] = kill[g] || f3_this || f2_this;
      assign redir_pc[g*PC_W+:PC_W] = flush_h[g] ? flush_pc_i : mp_h[g] ? rs_pc_i :
          f3_this ? f3_drop_pc : f2_replay ? f2_pc_q : bp_f2_target_i;
      assign stop_set[g] = f3_stop && f3_hart_q == g;
      assign hold[g] = stop_set[g] || (f2_replay && f2_hart_q == g);
      assign err_use[g] = f2_live && f2_err_use && f2_hart_q == g;
      assign srv_take[g] = f3_valid_q && f3_srv_q && f3_deliver && f3_hart_q == g;
      assign itw_cancel_o[g] = itw_sent_q[g] && (kill[g] || itw_dead_q[g]);
    end
  endgenerate

  // F0 and the F1 registers
  jc_fe_f0 #(
      .NUM_HARTS(NUM_HARTS)
  ) u_f0 (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .boot_pc_i      (boot_pc_i),
      .iq_count_i     (iq_count_o),
      .be_icount_i    (be_icount_i),
      .ra_active_i    (ra_active_i),
      .ra_fetch_stop_i(ra_fetch_stop_i),
      .wfi_stop_i     (wfi_stop_i),
      .smt_ra_yield_i (smt_ra_yield_i),
      .redir_valid_i  (redir_valid),
      .redir_pc_i     (redir_pc),
      .hold_i         (hold),
      .kill_i         (kill),
      .stop_set_i     (stop_set),
      .busy_i         (miss_busy),
      .itlb_wait_i    (itlb_wait_q | itw_dead_q),
      .fill_busy_i    (fe_fill_valid_i),
      .hint_valid_i   (f2_valid_q && tlb_hit),
      .hint_hart_i    (f2_hart_q),
      .hint_vpage_i   (f2_pc_q[PC_W-1:PAGE_OFF_W]),
      .hint_flip_i    (f2_paddr[PAGE_OFF_W] ^ f2_pc_q[PAGE_OFF_W]),
      .tb_valid_i     (f2_next),
      .tb_taken_i     (bp_f2_taken_i),
      .tb_hart_i      (f2_hart_q),
      .tb_block_i     (f2_pc_q[PC_W-1:BLOCK_OFF_W]),
      .f1_valid_o     (f1_valid),
      .f1_hart_o      (f1_hart),
      .f1_pc_o        (f1_pc),
      .f1_set_o       (f1_set)
  );

  assign bp_f1_valid_o = f1_valid;
  assign bp_f1_hart_o = f1_hart;
  assign bp_f1_pc_o = f1_pc[PC_W-1:1];

  // F3 alignment and delivery
  wire [DECODE_W-1:0] de_valid;
  wire [HART_W-1:0] de_hart;
  wire [DECODE_W*INSN_W-1:0] de_insn;
  wire [DECODE_W-1:0] de_rvc;
  wire [DECODE_W*CINSN_W-1:0] de_cinsn;
  wire [DECODE_W*PC_W-1:0] de_pc;
  wire [DECODE_W-1:0] de_exc;
  wire [DECODE_W*CAUSE_W-1:0] de_cause;
  wire [DECODE_W-1:0] de_pred_taken;
  wire [DECODE_W*PC_W-1:0] de_pred_target;
  wire [DECODE_W*BPQ_IDX_W-1:0] de_bpq;
  // Every group in DE fits, so decode's ready is not needed
  wire [NUM_HARTS-1:0] unused_de_ready;

  jc_fe_f3 #(
      .NUM_HARTS(NUM_HARTS)
  ) u_f3 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .f3_valid_i      (f3_valid_q),
      .f3_hart_i       (f3_hart_q),
      .f3_pc_i         (f3_pc_q),
      .f3_data_i       (f3_data_q),
      .f3_hwfault_i    (f3_hwfault_q),
      .f3_cause_i      (f3_cause_q),
      .kill_i          (kill),
      .iq_count_i      (iq_count_o),
      .bp_valid_o      (bp_f3_valid_o),
      .bp_pd_cond_o    (bp_f3_pd_cond_o),
      .bp_pd_jump_o    (bp_f3_pd_jump_o),
      .bp_pd_call_o    (bp_f3_pd_call_o),
      .bp_pd_ret_o     (bp_f3_pd_ret_o),
      .bp_taken_i      (bp_f3_taken_i),
      .bp_pos_i        (bp_f3_pos_i),
      .bp_npc_i        (bp_f3_npc_i),
      .bp_redirect_i   (bp_f3_redirect_i),
      .bp_stall_i      (bp_f3_stall_i),
      .bp_bpq_i        (bp_f3_bpq_i),
      .drop_o          (f3_drop),
      .drop_pc_o       (f3_drop_pc),
      .stop_o          (f3_stop),
      .deliver_o       (f3_deliver),
      .de_valid_o      (de_valid),
      .de_hart_o       (de_hart),
      .de_insn_o       (de_insn),
      .de_rvc_o        (de_rvc),
      .de_cinsn_o      (de_cinsn),
      .de_pc_o         (de_pc),
      .de_exc_o        (de_exc),
      .de_cause_o      (de_cause),
      .de_pred_taken_o (de_pred_taken),
      .de_pred_target_o(de_pred_target),
      .de_bpq_o        (de_bpq)
  );

  // Decode and instruction queues
  jc_fe_decode #(
      .NUM_HARTS(NUM_HARTS)
  ) u_decode (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .de_valid_i      (de_valid),
      .de_hart_i       (de_hart),
      .de_insn_i       (de_insn),
      .de_rvc_i        (de_rvc),
      .de_cinsn_i      (de_cinsn),
      .de_pc_i         (de_pc),
      .de_exc_i        (de_exc),
      .de_cause_i      (de_cause),
      .de_pred_taken_i (de_pred_taken),
      .de_pred_target_i(de_pred_target),
      .de_bpq_i        (de_bpq),
      .de_ready_o      (unused_de_ready),
      .redirect_valid_i(brk_valid_i && brk_mispredict_i),
      .redirect_hart_i (rs_hart_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .iq_count_o      (iq_count_o),
      .iq_full_o       (iq_full_o),
      .iq_valid_o      (iq_valid_o),
      .iq_uop_o        (iq_uop_o),
      .ren_pop_hart_i  (ren_pop_hart_i),
      .ren_pop_count_i (ren_pop_count_i)
  );

  // Next ITLB miss request, lowest hart first
  reg itw_load;
  reg [HART_W-1:0] itw_load_hart;
  reg [VPN_W-1:0] itw_load_vpn;

  always @(*) begin : b_itw_load
    integer h;
    itw_load = 1'b0;
    itw_load_hart = {HART_W{1'b0}};
    itw_load_vpn = {VPN_W{1'b0}};
    for (h = NUM_HARTS - 1; h >= 0; h = h - 1) begin
      if (itw_pend_q[h] && !kill[h]) begin
        itw_load = !itw_req_valid_o || itw_req_ready_i;
        itw_load_hart = h[HART_W-1:0];
        itw_load_vpn = itw_vpn_q[h];
      end
    end
  end

  wire itlb_start = f2_live && f2_tlb_wait;
  wire itw_take = itw_req_valid_o && itw_req_ready_i;

  // Pipeline, translation wait and completion registers
  always @(posedge clk_i or negedge rst_ni) begin : b_pipe
    integer h;
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_hart_q <= {HART_W{1'b0}};
      f2_pc_q <= {PC_W{1'b0}};
      f2_set_q <= {L1I_SET_W{1'b0}};
      f3_valid_q <= 1'b0;
      f3_hart_q <= {HART_W{1'b0}};
      f3_pc_q <= {PC_W{1'b0}};
      f3_hwfault_q <= {HW_N{1'b0}};
      f3_cause_q <= {CAUSE_W{1'b0}};
      f3_srv_q <= 1'b0;
      itlb_wait_q <= {NUM_HARTS{1'b0}};
      itw_pend_q <= {NUM_HARTS{1'b0}};
      itw_sent_q <= {NUM_HARTS{1'b0}};
      itw_dead_q <= {NUM_HARTS{1'b0}};
      pend_fault_q <= {NUM_HARTS{1'b0}};
      itw_req_valid_o <= 1'b0;
      itw_req_hart_o <= {HART_W{1'b0}};
      itw_req_vpn_o <= {VPN_W{1'b0}};
      fencei_done_o <= 1'b0;
      bi_fe_done_valid_o <= 1'b0;
      bi_fe_done_slot_o <= {SLOT_W{1'b0}};
      err_evt_valid_o <= 1'b0;
      err_evt_code_o <= {EVT_CODE_W{1'b0}};
      err_evt_array_o <= {EVT_ARRAY_W{1'b0}};
      err_evt_hart_o <= {HART_W{1'b0}};
      err_evt_addr_o <= {PADDR_W{1'b0}};
      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        pend_cause_q[h] <= {CAUSE_W{1'b0}};
        pend_line_q[h] <= {LINE_ADDR_W{1'b0}};
        itw_vpn_q[h] <= {VPN_W{1'b0}};
      end
    end else begin
      // F2
      f2_valid_q <= f1_live;
      if (f1_valid) begin
        f2_hart_q <= f1_hart;
        f2_pc_q   <= f1_pc;
        f2_set_q  <= f1_set;
      end

      // F3
      f3_valid_q <= f2_next;
      if (f2_next) begin
        f3_hart_q <= f2_hart_q;
        f3_pc_q <= f2_pc_q;
        f3_hwfault_q <= f2_fault ? {HW_N{1'b1}} : f2_hwfault;
        f3_cause_q <= f2_cause;
        f3_srv_q <= f2_srv_hit;
      end

      // ITLB miss request register
      if (itw_load) begin
        itw_req_valid_o <= 1'b1;
        itw_req_hart_o  <= itw_load_hart;
        itw_req_vpn_o   <= itw_load_vpn;
      end else if (itw_req_ready_i) begin
        itw_req_valid_o <= 1'b0;
      end

      for (h = 0; h < NUM_HARTS; h = h + 1) begin
        if (itw_load && itw_load_hart == h[HART_W-1:0]) itw_pend_q[h] <= 1'b0;
        if (itw_take && itw_req_hart_o == h[HART_W-1:0]) itw_sent_q[h] <= 1'b1;

        // Translation answer
        if (itw_rsp_valid_i && itw_rsp_hart_i == h[HART_W-1:0]) begin
          itlb_wait_q[h] <= 1'b0;
          itw_sent_q[h]  <= 1'b0;
          if (itw_rsp_fault_i && !kill[h]) begin
            pend_fault_q[h] <= 1'b1;
            pend_cause_q[h] <= itw_rsp_cause_i;
            pend_line_q[h]  <= itw_rsp_line_i;
          end
        end

        // Drop the wait on a kill, because a cancelled walk is never answered. A request
        // still in the request register cannot be withdrawn, so it is cancelled once taken,
        // and the hart stays stopped until then.
        if (kill[h]) begin
          itlb_wait_q[h]  <= 1'b0;
          itw_pend_q[h]   <= 1'b0;
          pend_fault_q[h] <= 1'b0;
          if (itw_req_valid_o && itw_req_hart_o == h[HART_W-1:0]) itw_dead_q[h] <= 1'b1;
        end
        if (itw_cancel_o[h]) begin
          itw_sent_q[h] <= 1'b0;
          itw_dead_q[h] <= 1'b0;
        end
        if (f2_live && f2_pend_use && f2_hart_q == h[HART_W-1:0]) pend_fault_q[h] <= 1'b0;

        // Translation miss
        if (itlb_start && f2_hart_q == h[HART_W-1:0]) begin
          itlb_wait_q[h] <= 1'b1;
          itw_pend_q[h]  <= 1'b1;
          itw_vpn_q[h]   <= f2_pc_q[PAGE_OFF_W+:VPN_W];
        end
      end

      // Completions
      fencei_done_o <= fencei_req_i;
      bi_fe_done_valid_o <= bi_inv_valid_i;
      if (bi_inv_valid_i) bi_fe_done_slot_o <= bi_inv_slot_i;

      // Parity events
      err_evt_valid_o <= f2_evt_valid;
      if (f2_evt_valid) begin
        err_evt_code_o <= EVT_REFETCHED;
        err_evt_array_o <= f2_evt_array;
        err_evt_hart_o <= f2_hart_q;
        err_evt_addr_o  <= f2_evt_array == INJ_ITLB ?
            {f2_pc_q[PADDR_W-1:PAGE_OFF_W], {PAGE_OFF_W{1'b0}}} :
            {f2_paddr[PADDR_W-1:LINE_OFF_W], {LINE_OFF_W{1'b0}}};
      end
    end
  end

  // Block data needs no reset
  always @(posedge clk_i) begin
    if (f2_next) f3_data_q <= f2_data;
  end

endmodule
