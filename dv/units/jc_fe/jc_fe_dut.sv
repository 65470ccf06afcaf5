// jc_fe unit benches: front end with the predictor beside it

module jc_fe_dut #(
    parameter int NUM_HARTS = 2
) (
    clk,
    rst_n,
    boot_pc,
    be_icount,
    ra_active,
    ra_fetch_stop,
    wfi_stop,
    smt_ra_yield,
    brk_valid,
    brk_mispredict,
    rs_hart,
    rs_pc,
    rs_bpq,
    rs_taken,
    rs_kind,
    ex_valid,
    ex_hart,
    ex_bpq,
    flush_valid,
    flush_hart,
    flush_pc,
    fencei_req,
    fencei_done,
    cm_valid,
    cm_hart,
    cm_bpq,
    cm_taken,
    cm_target,
    cm_kind,
    iq_count,
    iq_full,
    iq_valid,
    iq_uop,
    pop_hart,
    pop_count,
    rd_req_valid,
    rd_req_ready,
    rd_req_hart,
    rd_req_line,
    fill_valid,
    fill_ready,
    fill_hart,
    fill_beat,
    fill_last,
    fill_data,
    fill_err,
    bi_valid,
    bi_slot,
    bi_line,
    bi_done_valid,
    bi_done_slot,
    inj_arm,
    inj_double,
    inj_target,
    inj_bit0,
    inj_bit1,
    inj_done,
    evt_valid,
    evt_code,
    evt_array,
    evt_hart,
    evt_addr,
    csr_priv,
    csr_sv39,
    csr_asid,
    itlb_fill_valid,
    itlb_fill_entry,
    itw_req_valid,
    itw_req_ready,
    itw_req_hart,
    itw_req_vpn,
    itw_cancel,
    itw_rsp_valid,
    itw_rsp_hart,
    pmp_hart,
    pmp_block,
    pmp_ok
);


  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_mmu_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_HARTS*PC_W-1:0] boot_pc;
  input logic [NUM_HARTS*7-1:0] be_icount;
  input logic [NUM_HARTS-1:0] ra_active;
  input logic [NUM_HARTS-1:0] ra_fetch_stop;
  input logic [NUM_HARTS-1:0] wfi_stop;
  input logic [3:0] smt_ra_yield;

  // Kill bus, resolutions and commits
  input logic brk_valid;
  input logic brk_mispredict;
  input logic [HART_W-1:0] rs_hart;
  input logic [PC_W-1:0] rs_pc;
  input logic [BPQ_IDX_W-1:0] rs_bpq;
  input logic rs_taken;
  input logic [1:0] rs_kind;
  input logic ex_valid;
  input logic [HART_W-1:0] ex_hart;
  input logic [BPQ_IDX_W-1:0] ex_bpq;
  input logic flush_valid;
  input logic [HART_W-1:0] flush_hart;
  input logic [PC_W-1:0] flush_pc;
  input logic fencei_req;
  output logic fencei_done;
  input logic cm_valid;
  input logic [HART_W-1:0] cm_hart;
  input logic [BPQ_IDX_W-1:0] cm_bpq;
  input logic cm_taken;
  input logic [PC_W-1:0] cm_target;
  input logic [1:0] cm_kind;

  // Instruction queues
  output logic [NUM_HARTS*6-1:0] iq_count;
  output logic [NUM_HARTS-1:0] iq_full;
  output logic [NUM_HARTS*DECODE_W-1:0] iq_valid;
  output logic [NUM_HARTS*DECODE_W*DU_W-1:0] iq_uop;
  input logic [HART_W-1:0] pop_hart;
  input logic [2:0] pop_count;

  // L1I misses, fills and back-invalidates
  output logic rd_req_valid;
  input logic rd_req_ready;
  output logic [HART_W-1:0] rd_req_hart;
  output logic [LINE_ADDR_W-1:0] rd_req_line;
  input logic fill_valid;
  output logic fill_ready;
  input logic [HART_W-1:0] fill_hart;
  input logic [1:0] fill_beat;
  input logic fill_last;
  input logic [127:0] fill_data;
  input logic fill_err;
  input logic bi_valid;
  input logic [1:0] bi_slot;
  input logic [LINE_ADDR_W-1:0] bi_line;
  output logic bi_done_valid;
  output logic [1:0] bi_done_slot;

  // Error injection and events
  input logic inj_arm;
  input logic inj_double;
  input logic [2:0] inj_target;
  input logic [7:0] inj_bit0;
  input logic [7:0] inj_bit1;
  output logic inj_done;
  output logic evt_valid;
  output logic [3:0] evt_code;
  output logic [2:0] evt_array;
  output logic [HART_W-1:0] evt_hart;
  output logic [PADDR_W-1:0] evt_addr;

  // Translation and PMP
  input logic [NUM_HARTS*2-1:0] csr_priv;
  input logic [NUM_HARTS-1:0] csr_sv39;
  input logic [NUM_HARTS*ASID_W-1:0] csr_asid;
  input logic itlb_fill_valid;
  input logic [TE_DATA_W-1:0] itlb_fill_entry;
  output logic itw_req_valid;
  input logic itw_req_ready;
  output logic [HART_W-1:0] itw_req_hart;
  output logic [VPN_W-1:0] itw_req_vpn;
  output logic [NUM_HARTS-1:0] itw_cancel;
  input logic itw_rsp_valid;
  input logic [HART_W-1:0] itw_rsp_hart;
  output logic [HART_W-1:0] pmp_hart;
  output logic [BLOCK_ADDR_W-1:0] pmp_block;
  input logic [PMP_WORDS-1:0] pmp_ok;


  // Fetch and predictor handshakes
  logic bp_f1_valid;
  logic [HART_W-1:0] bp_f1_hart;
  logic [PC_W-1:1] bp_f1_pc;
  logic bp_f2_taken;
  logic [PC_W-1:0] bp_f2_target;
  logic bp_f3_valid;
  logic [7:0] bp_pd_cond;
  logic [7:0] bp_pd_jump;
  logic [7:0] bp_pd_call;
  logic [7:0] bp_pd_ret;
  logic bp_f3_taken;
  logic [2:0] bp_f3_pos;
  logic [PC_W-1:0] bp_f3_npc;
  logic bp_f3_redirect;
  logic bp_f3_stall;
  logic [BPQ_IDX_W-1:0] bp_f3_bpq;

  jc_fe #(
      .NUM_HARTS(NUM_HARTS)
  ) u_fe (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .boot_pc_i         (boot_pc),
      .be_icount_i       (be_icount),
      .ra_active_i       (ra_active),
      .ra_fetch_stop_i   (ra_fetch_stop),
      .wfi_stop_i        (wfi_stop),
      .smt_ra_yield_i    (smt_ra_yield),
      .brk_valid_i       (brk_valid),
      .brk_mispredict_i  (brk_mispredict),
      .rs_hart_i         (rs_hart),
      .rs_pc_i           (rs_pc),
      .flush_valid_i     (flush_valid),
      .flush_hart_i      (flush_hart),
      .flush_pc_i        (flush_pc),
      .fencei_req_i      (fencei_req),
      .fencei_done_o     (fencei_done),
      .bp_f1_valid_o     (bp_f1_valid),
      .bp_f1_hart_o      (bp_f1_hart),
      .bp_f1_pc_o        (bp_f1_pc),
      .bp_f2_taken_i     (bp_f2_taken),
      .bp_f2_target_i    (bp_f2_target),
      .bp_f3_valid_o     (bp_f3_valid),
      .bp_f3_pd_cond_o   (bp_pd_cond),
      .bp_f3_pd_jump_o   (bp_pd_jump),
      .bp_f3_pd_call_o   (bp_pd_call),
      .bp_f3_pd_ret_o    (bp_pd_ret),
      .bp_f3_taken_i     (bp_f3_taken),
      .bp_f3_pos_i       (bp_f3_pos),
      .bp_f3_npc_i       (bp_f3_npc),
      .bp_f3_redirect_i  (bp_f3_redirect),
      .bp_f3_stall_i     (bp_f3_stall),
      .bp_f3_bpq_i       (bp_f3_bpq),
      .iq_count_o        (iq_count),
      .iq_full_o         (iq_full),
      .iq_valid_o        (iq_valid),
      .iq_uop_o          (iq_uop),
      .ren_pop_hart_i    (pop_hart),
      .ren_pop_count_i   (pop_count),
      .fe_rd_req_valid_o (rd_req_valid),
      .fe_rd_req_ready_i (rd_req_ready),
      .fe_rd_req_hart_o  (rd_req_hart),
      .fe_rd_req_line_o  (rd_req_line),
      .fe_fill_valid_i   (fill_valid),
      .fe_fill_ready_o   (fill_ready),
      .fe_fill_hart_i    (fill_hart),
      .fe_fill_beat_i    (fill_beat),
      .fe_fill_last_i    (fill_last),
      .fe_fill_data_i    (fill_data),
      .fe_fill_err_i     (fill_err),
      .bi_inv_valid_i    (bi_valid),
      .bi_inv_slot_i     (bi_slot),
      .bi_inv_line_i     (bi_line),
      .bi_fe_done_valid_o(bi_done_valid),
      .bi_fe_done_slot_o (bi_done_slot),
      .inj_arm_i         (inj_arm),
      .inj_double_i      (inj_double),
      .inj_target_i      (inj_target),
      .inj_bit0_i        (inj_bit0),
      .inj_bit1_i        (inj_bit1),
      .inj_done_o        (inj_done),
      .err_evt_valid_o   (evt_valid),
      .err_evt_code_o    (evt_code),
      .err_evt_array_o   (evt_array),
      .err_evt_hart_o    (evt_hart),
      .err_evt_addr_o    (evt_addr),
      .csr_priv_i        (csr_priv),
      .csr_sum_i         ('0),
      .csr_mxr_i         ('0),
      .csr_sv39_i        (csr_sv39),
      .csr_asid_i        (csr_asid),
      .itlb_fill_valid_i (itlb_fill_valid),
      .itlb_fill_entry_i (itlb_fill_entry),
      .sf_valid_i        (1'b0),
      .sf_hart_i         ('0),
      .sf_addr_valid_i   (1'b0),
      .sf_vpn_i          ('0),
      .sf_asid_valid_i   (1'b0),
      .sf_asid_i         ('0),
      .itw_req_valid_o   (itw_req_valid),
      .itw_req_ready_i   (itw_req_ready),
      .itw_req_hart_o    (itw_req_hart),
      .itw_req_vpn_o     (itw_req_vpn),
      .itw_cancel_o      (itw_cancel),
      .itw_rsp_valid_i   (itw_rsp_valid),
      .itw_rsp_hart_i    (itw_rsp_hart),
      .itw_rsp_fault_i   (1'b0),
      .itw_rsp_cause_i   ('0),
      .itw_rsp_line_i    ('0),
      .fault_line_o      (),
      .fe_pmp_hart_o     (pmp_hart),
      .fe_pmp_block_o    (pmp_block),
      .fe_pmp_ok_i       (pmp_ok)
  );

  jc_bp #(
      .NUM_HARTS(NUM_HARTS)
  ) u_bp (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .f1_valid_i      (bp_f1_valid),
      .f1_hart_i       (bp_f1_hart),
      .f1_pc_i         (bp_f1_pc),
      .f2_taken_o      (bp_f2_taken),
      .f2_target_o     (bp_f2_target),
      .f3_valid_i      (bp_f3_valid),
      .f3_pd_cond_i    (bp_pd_cond),
      .f3_pd_jump_i    (bp_pd_jump),
      .f3_pd_call_i    (bp_pd_call),
      .f3_pd_ret_i     (bp_pd_ret),
      .f3_taken_o      (bp_f3_taken),
      .f3_pos_o        (bp_f3_pos),
      .f3_npc_o        (bp_f3_npc),
      .f3_redirect_o   (bp_f3_redirect),
      .f3_stall_o      (bp_f3_stall),
      .f3_bpq_o        (bp_f3_bpq),
      .ex_valid_i      (ex_valid),
      .ex_hart_i       (ex_hart),
      .ex_bpq_i        (ex_bpq),
      .brk_valid_i     (brk_valid),
      .brk_mispredict_i(brk_mispredict),
      .flush_valid_i   (flush_valid),
      .flush_hart_i    (flush_hart),
      .rs_hart_i       (rs_hart),
      .rs_bpq_i        (rs_bpq),
      .rs_taken_i      (rs_taken),
      .rs_kind_i       (rs_kind),
      .cm_valid_i      (cm_valid),
      .cm_hart_i       (cm_hart),
      .cm_bpq_i        (cm_bpq),
      .cm_taken_i      (cm_taken),
      .cm_target_i     (cm_target),
      .cm_kind_i       (cm_kind),
      .cm_train_i      (1'b1),
      .ra_checkpoint_i ('0),
      .ra_restore_i    ('0)
  );

endmodule
