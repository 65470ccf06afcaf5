// Effects of the commit choice

module jc_rob_act #(
    parameter NUM_HARTS = 2
) (
    act_i,
    mask_i,
    first_i,
    lanes_i,
    fl_used_i,
    br_used_i,
    start_i,
    fpf_i,
    nonempty_i,
    any_row_i,
    hd_live_i,
    hd_kind_i,
    hd_fflags_i,
    hd_fps_i,
    hd_pwe_i,
    hd_rfp_i,
    hd_taken_i,
    hd_cause_i,
    hd_tsrc_i,
    pay_i,
    ra_mode_i,
    pend_we_i,
    csr_fence_i,
    irq_cause_i,
    ra_exit_pc_i,
    sf_rs1_i,
    sf_rs2_i,
    c_trap_o,
    c_trap_hart_o,
    c_trap_intr_o,
    c_trap_cause_o,
    c_trap_tsrc_o,
    c_trap_empty_o,
    c_fl_o,
    c_fl_hart_o,
    c_fl_kind_o,
    c_fl_wfi_o,
    c_fl_ra_pc_o,
    c_br_o,
    c_br_hart_o,
    c_br_slot_o,
    c_br_taken_o,
    c_start_o,
    c_start_hart_o,
    c_start_kind_o,
    c_start_vaddr_o,
    c_start_asid_o,
    c_start_all_addr_o,
    c_start_all_asid_o,
    c_start_satp_o,
    c_eng_commit_o,
    c_abort_o,
    c_arch_o,
    clear_mask_o,
    free_head_o,
    mret_now_o,
    sret_now_o,
    csr_now_o,
    fs_now_o,
    count_now_o,
    fflags_now_o,
    fflags_i,
    fflags_slot_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_rob_defs.vh"

  localparam NH = NUM_HARTS;
  localparam SL = ROB_SLOTS;
  localparam KW = ROB_SLOTS * ROB_KIND_W;

  // Choice and head rows
  input wire [NH*ACT_W-1:0] act_i;
  input wire [NH*SL-1:0] mask_i;
  input wire [NH*ROB_SLOT_W-1:0] first_i;
  input wire [NH*ROB_LANE_CNT_W-1:0] lanes_i;
  input wire [NH-1:0] fl_used_i;
  input wire [NH-1:0] br_used_i;
  input wire [NH-1:0] start_i;
  input wire [NH-1:0] fpf_i;
  input wire [NH-1:0] nonempty_i;
  input wire [NH-1:0] any_row_i;
  input wire [NH*SL-1:0] hd_live_i;
  input wire [NH*KW-1:0] hd_kind_i;
  input wire [NH*SL*FFLAGS_W-1:0] hd_fflags_i;
  input wire [NH*SL-1:0] hd_fps_i;
  input wire [NH*SL-1:0] hd_pwe_i;
  input wire [NH*SL-1:0] hd_rfp_i;
  input wire [NH*SL-1:0] hd_taken_i;
  input wire [NH*SL*CAUSE_W-1:0] hd_cause_i;
  input wire [NH*SL*TSRC_W-1:0] hd_tsrc_i;
  input wire [NH*PL_ROW_W-1:0] pay_i;
  input wire [NH-1:0] ra_mode_i;
  input wire [NH-1:0] pend_we_i;
  input wire [NH-1:0] csr_fence_i;
  input wire [NH*CAUSE_W-1:0] irq_cause_i;
  input wire [NH*PC_W-1:0] ra_exit_pc_i;
  input wire [NH*XLEN-1:0] sf_rs1_i;
  input wire [NH*XLEN-1:0] sf_rs2_i;

  // Slots that leave, trap entry, flush, branch, fence start and CSR updates
  output reg c_trap_o;
  output reg [HART_W-1:0] c_trap_hart_o;
  output reg c_trap_intr_o;
  output reg [CAUSE_W-1:0] c_trap_cause_o;
  output reg [TSRC_W-1:0] c_trap_tsrc_o;
  output reg c_trap_empty_o;
  output reg c_fl_o;
  output reg [HART_W-1:0] c_fl_hart_o;
  output reg [FL_W-1:0] c_fl_kind_o;
  output reg c_fl_wfi_o;
  output reg [PC_W-1:0] c_fl_ra_pc_o;
  output reg c_br_o;
  output reg [HART_W-1:0] c_br_hart_o;
  output reg [ROB_SLOT_W-1:0] c_br_slot_o;
  output reg c_br_taken_o;
  output reg c_start_o;
  output reg [HART_W-1:0] c_start_hart_o;
  output reg [ROB_KIND_W-1:0] c_start_kind_o;
  output reg [XLEN-1:0] c_start_vaddr_o;
  output reg [ASID_W-1:0] c_start_asid_o;
  output reg c_start_all_addr_o;
  output reg c_start_all_asid_o;
  output reg c_start_satp_o;
  output reg c_eng_commit_o;
  output reg [NH-1:0] c_abort_o;
  output reg [NH-1:0] c_arch_o;
  output reg [NH*SL-1:0] clear_mask_o;
  output reg [NH-1:0] free_head_o;
  output reg [NH-1:0] mret_now_o;
  output reg [NH-1:0] sret_now_o;
  output reg [NH-1:0] csr_now_o;
  output reg [NH-1:0] fs_now_o;
  output reg [NH*ROB_LANE_CNT_W-1:0] count_now_o;
  output reg [NH*FFLAGS_W-1:0] fflags_now_o;

  // Accrued flags after each slot, for the commit trace
  input wire [NH*FFLAGS_W-1:0] fflags_i;
  output reg [NH*SL*FFLAGS_W-1:0] fflags_slot_o;

  integer h;
  integer s;
  reg [ACT_W-1:0] a;
  reg [SL-1:0] m;
  reg [ROB_SLOT_W-1:0] f;
  reg [ROB_KIND_W-1:0] fk;
  reg [4:0] f_rs1;
  reg [4:0] f_rs2;
  reg rowed;
  always @* begin
    c_trap_o = 1'b0;
    c_trap_hart_o = {HART_W{1'b0}};
    c_trap_intr_o = 1'b0;
    c_trap_cause_o = {CAUSE_W{1'b0}};
    c_trap_tsrc_o = TSRC_ZERO;
    c_trap_empty_o = 1'b0;
    c_fl_o = 1'b0;
    c_fl_hart_o = {HART_W{1'b0}};
    c_fl_kind_o = FL_VECTOR;
    c_fl_wfi_o = 1'b0;
    c_fl_ra_pc_o = {PC_W{1'b0}};
    c_br_o = 1'b0;
    c_br_hart_o = {HART_W{1'b0}};
    c_br_slot_o = {ROB_SLOT_W{1'b0}};
    c_br_taken_o = 1'b0;
    c_start_o = 1'b0;
    c_start_hart_o = {HART_W{1'b0}};
    c_start_kind_o = KIND_FENCE;
    c_start_vaddr_o = {XLEN{1'b0}};
    c_start_asid_o = {ASID_W{1'b0}};
    c_start_all_addr_o = 1'b0;
    c_start_all_asid_o = 1'b0;
    c_start_satp_o = 1'b0;
    c_eng_commit_o = 1'b0;
    for (h = 0; h < NH; h = h + 1) begin
      a = act_i[h*ACT_W+:ACT_W];
      m = mask_i[h*SL+:SL];
      f = first_i[h*ROB_SLOT_W+:ROB_SLOT_W];
      fk = hd_kind_i[h*KW+f*ROB_KIND_W+:ROB_KIND_W];
      f_rs1 = pay_i[h*PL_ROW_W+f*PL_W+PL_INSN_LSB+15+:5];
      f_rs2 = pay_i[h*PL_ROW_W+f*PL_W+PL_INSN_LSB+20+:5];
      rowed = (a == ACT_RUN) || (a == ACT_SERIAL);

      // Slots leaving the ROB and rows freed
      clear_mask_o[h*SL+:SL] = rowed ? m : {SL{1'b0}};
      free_head_o[h] = nonempty_i[h] && rowed && ((hd_live_i[h*SL+:SL] & ~m) == {SL{1'b0}});
      c_arch_o[h] = rowed && !ra_mode_i[h] && (m != {SL{1'b0}});
      c_abort_o[h] = fl_used_i[h] && (a != ACT_SERIAL);

      // CSR file updates at commit
      count_now_o[h*ROB_LANE_CNT_W+:ROB_LANE_CNT_W] = c_arch_o[h] ? lanes_i[h*ROB_LANE_CNT_W+:ROB_LANE_CNT_W] :
          {ROB_LANE_CNT_W{1'b0}};
      fflags_now_o[h*FFLAGS_W+:FFLAGS_W] = {FFLAGS_W{1'b0}};
      fs_now_o[h] = 1'b0;
      for (s = 0; s < SL; s = s + 1) begin
        if (c_arch_o[h] && m[s]) begin
          fflags_now_o[h*FFLAGS_W+:FFLAGS_W] = fflags_now_o[h*FFLAGS_W+:FFLAGS_W] | hd_fflags_i[(h*SL+s)*FFLAGS_W+:FFLAGS_W];
          if ((hd_pwe_i[h*SL+s] && hd_rfp_i[h*SL+s]) ||
              (hd_fflags_i[(h*SL+s)*FFLAGS_W+:FFLAGS_W] != {FFLAGS_W{1'b0}})) begin
            fs_now_o[h] = 1'b1;
          end
        end
      end
      csr_now_o[h]  = (a == ACT_SERIAL) && (fk == KIND_CSR) && pend_we_i[h];
      mret_now_o[h] = (a == ACT_SERIAL) && (fk == KIND_MRET);
      sret_now_o[h] = (a == ACT_SERIAL) && (fk == KIND_SRET);

      // Trap entry
      if ((a == ACT_TRAP) || (a == ACT_INTR)) begin
        c_trap_o = 1'b1;
        c_trap_hart_o = h[HART_W-1:0];
        c_trap_intr_o = (a == ACT_INTR);
        c_trap_empty_o = (a == ACT_INTR) && !any_row_i[h];
        if (a == ACT_INTR) begin
          c_trap_cause_o = irq_cause_i[h*CAUSE_W+:CAUSE_W];
          c_trap_tsrc_o  = TSRC_ZERO;
        end else if (fpf_i[h]) begin
          c_trap_cause_o = CAUSE_ILLEGAL;
          c_trap_tsrc_o  = TSRC_INSN;
        end else begin
          c_trap_cause_o = hd_cause_i[h*SL*CAUSE_W+f*CAUSE_W+:CAUSE_W];
          c_trap_tsrc_o  = hd_tsrc_i[h*SL*TSRC_W+f*TSRC_W+:TSRC_W];
        end
      end

      // Flush and its redirect
      if (fl_used_i[h]) begin
        c_fl_o = 1'b1;
        c_fl_hart_o = h[HART_W-1:0];
        c_fl_ra_pc_o = ra_exit_pc_i[h*PC_W+:PC_W];
        c_fl_wfi_o = (a == ACT_SERIAL) && (fk == KIND_WFI);
        case (a)
          ACT_REPLAY: c_fl_kind_o = FL_SELF;
          ACT_EXIT: c_fl_kind_o = FL_RA;
          ACT_SERIAL: begin
            if (fk == KIND_MRET) begin
              c_fl_kind_o = FL_MEPC;
            end else if (fk == KIND_SRET) begin
              c_fl_kind_o = FL_SEPC;
            end else begin
              c_fl_kind_o = FL_NEXT;
            end
          end
          default: c_fl_kind_o = FL_VECTOR;
        endcase
      end

      // Branch sent to the predictor
      if (br_used_i[h]) begin
        c_br_o = 1'b1;
        c_br_hart_o = h[HART_W-1:0];
        for (s = SL - 1; s >= 0; s = s - 1) begin
          if (m[s] && (hd_kind_i[(h*SL+s)*ROB_KIND_W+:ROB_KIND_W] == KIND_BRANCH)) begin
            c_br_slot_o  = s[ROB_SLOT_W-1:0];
            c_br_taken_o = hd_taken_i[h*SL+s];
          end
        end
      end

      // Fence sequencer; a satp write runs as an SFENCE.VMA of every address and ASID
      if (start_i[h]) begin
        c_start_o = 1'b1;
        c_start_hart_o = h[HART_W-1:0];
        c_start_kind_o = (fk == KIND_CSR) ? KIND_SFENCE : fk;
        c_start_vaddr_o = sf_rs1_i[h*XLEN+:XLEN];
        c_start_asid_o = sf_rs2_i[h*XLEN+:ASID_W];
        c_start_all_addr_o = (f_rs1 == 5'd0) || (fk == KIND_CSR);
        c_start_all_asid_o = (f_rs2 == 5'd0) || (fk == KIND_CSR);
        c_start_satp_o = (fk == KIND_CSR);
      end
      if ((a == ACT_SERIAL) && ((fk == KIND_FENCE) || (fk == KIND_FENCE_I) ||
          (fk == KIND_SFENCE) || ((fk == KIND_CSR) && csr_fence_i[h]))) begin
        c_eng_commit_o = 1'b1;
      end
    end
  end

  // Accrue the flags of the hart's earlier slots of this cycle onto fflags. A write of
  // fflags or fcsr commits alone, so fflags_i already holds every older instruction's flags.
  integer j;
  integer k;
  reg [FFLAGS_W-1:0] acc;
  always @* begin
    for (j = 0; j < NH; j = j + 1) begin
      acc = fflags_i[j*FFLAGS_W+:FFLAGS_W];
      for (k = 0; k < SL; k = k + 1) begin
        if (clear_mask_o[j*SL+k]) begin
          acc = acc | hd_fflags_i[(j*SL+k)*FFLAGS_W+:FFLAGS_W];
        end
        fflags_slot_o[(j*SL+k)*FFLAGS_W+:FFLAGS_W] = hd_fps_i[j*SL+k] ? acc : {FFLAGS_W{1'b0}};
      end
    end
  end

endmodule
