// Commit lanes, flush and trap entry

module jc_rob_cm #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    boot_addr_i,
    c_act_i,
    c_mask_i,
    c_first_i,
    c_row_i,
    c_ra_i,
    c_prio_i,
    c_trap_i,
    c_trap_hart_i,
    c_trap_intr_i,
    c_trap_s_i,
    c_trap_cause_i,
    c_trap_tsrc_i,
    c_trap_empty_i,
    c_fl_i,
    c_fl_hart_i,
    c_fl_kind_i,
    c_fl_wfi_i,
    c_fl_ra_pc_i,
    c_br_i,
    c_br_hart_i,
    c_br_slot_i,
    c_br_taken_i,
    c_fflags_i,
    pay_i,
    mtvec_i,
    mepc_i,
    stvec_i,
    sepc_i,
    tgt_re_o,
    tgt_raddr_o,
    tgt_rdata_i,
    exc_tval_i,
    busy_o,
    next_pc_ok_o,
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
    flush_valid_o,
    flush_hart_o,
    flush_pc_o,
    flush_ra_exit_o,
    sleep_set_o,
    trap_o,
    trap_hart_o,
    trap_intr_o,
    trap_s_o,
    trap_cause_o,
    trap_epc_o,
    trap_tval_o,
    trap_mem_o,
    rf_rd_valid_o,
    rf_rd_fp_o,
    rf_rd_preg_o,
    sq_lk_valid_o,
    sq_lk_idx_o,
    tr_valid_o,
    tr_hart_o,
    tr_pc_o,
    tr_insn_o,
    tr_trap_o,
    tr_intr_o,
    tr_cause_o,
    tr_tval_o,
    tr_rd_we_o,
    tr_rd_fp_o,
    tr_rd_o,
    tr_st_o,
    tr_fflags_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_rob_defs.vh"

  localparam NH = NUM_HARTS;
  localparam SL = ROB_SLOTS;
  localparam LN = COMMIT_W;
  localparam CAND_N = NUM_HARTS * ROB_SLOTS;
  localparam CAND_W = (CAND_N > 4) ? 3 : 2;
  localparam [PC_W-1:0] LEN_RVC = 2;
  localparam [PC_W-1:0] LEN_FULL = 4;
  localparam HI_W = XLEN - PC_W + 2;

  input wire clk_i;
  input wire rst_ni;
  input wire [NH*PADDR_W-1:0] boot_addr_i;

  // Choice of this cycle (CM)
  input wire [NH*ACT_W-1:0] c_act_i;
  input wire [NH*SL-1:0] c_mask_i;
  input wire [NH*ROB_SLOT_W-1:0] c_first_i;
  input wire [NH*ROB_ROW_W-1:0] c_row_i;
  input wire [NH-1:0] c_ra_i;
  input wire [HART_W-1:0] c_prio_i;
  input wire c_trap_i;
  input wire [HART_W-1:0] c_trap_hart_i;
  input wire c_trap_intr_i;
  input wire c_trap_s_i;
  input wire [CAUSE_W-1:0] c_trap_cause_i;
  input wire [TSRC_W-1:0] c_trap_tsrc_i;
  input wire c_trap_empty_i;
  input wire c_fl_i;
  input wire [HART_W-1:0] c_fl_hart_i;
  input wire [FL_W-1:0] c_fl_kind_i;
  input wire c_fl_wfi_i;
  input wire [PC_W-1:0] c_fl_ra_pc_i;
  input wire c_br_i;
  input wire [HART_W-1:0] c_br_hart_i;
  input wire [ROB_SLOT_W-1:0] c_br_slot_i;
  input wire c_br_taken_i;
  input wire [NH*SL*FFLAGS_W-1:0] c_fflags_i;

  // Payload of the head rows and CSRs (C1)
  input wire [NH*PL_ROW_W-1:0] pay_i;
  input wire [NH*XLEN-1:0] mtvec_i;
  input wire [NH*XLEN-1:0] mepc_i;
  input wire [NH*XLEN-1:0] stvec_i;
  input wire [NH*XLEN-1:0] sepc_i;

  // Branch target RAM and memory trap values
  output wire tgt_re_o;
  output wire [ROB_ID_W-1:0] tgt_raddr_o;
  input wire [XLEN-1:0] tgt_rdata_i;
  input wire [NH*XLEN-1:0] exc_tval_i;

  // Pipeline state seen by the choice
  output wire [NH-1:0] busy_o;
  output wire [NH-1:0] next_pc_ok_o;

  // Commit lanes (C2)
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

  // Flush and trap entry (C2)
  output wire flush_valid_o;
  output wire [HART_W-1:0] flush_hart_o;
  output wire [PC_W-1:0] flush_pc_o;
  output wire flush_ra_exit_o;
  output wire [NH-1:0] sleep_set_o;
  output wire trap_o;
  output wire [HART_W-1:0] trap_hart_o;
  output wire trap_intr_o;
  output wire trap_s_o;
  output wire [CAUSE_W-1:0] trap_cause_o;
  output wire [XLEN-1:0] trap_epc_o;
  output wire [XLEN-1:0] trap_tval_o;
  output wire trap_mem_o;

  // Register and store reads for the trace (C2)
  output wire [LN-1:0] rf_rd_valid_o;
  output wire [LN-1:0] rf_rd_fp_o;
  output wire [LN*PREG_W-1:0] rf_rd_preg_o;
  output wire [LN-1:0] sq_lk_valid_o;
  output wire [LN*SQ_IDX_W-1:0] sq_lk_idx_o;

  // Trace lanes (C2)
  output wire [LN-1:0] tr_valid_o;
  output wire [LN*HART_W-1:0] tr_hart_o;
  output wire [LN*XLEN-1:0] tr_pc_o;
  output wire [LN*INSN_W-1:0] tr_insn_o;
  output wire [LN-1:0] tr_trap_o;
  output wire [LN-1:0] tr_intr_o;
  output wire [LN*CAUSE_W-1:0] tr_cause_o;
  output wire [LN*XLEN-1:0] tr_tval_o;
  output wire [LN-1:0] tr_rd_we_o;
  output wire [LN-1:0] tr_rd_fp_o;
  output wire [LN*AREG_W-1:0] tr_rd_o;
  output wire [LN-1:0] tr_st_o;
  output wire [LN*FFLAGS_W-1:0] tr_fflags_o;

  // Sign extension of a PC and the PC of an address
  function [XLEN-1:0] pc_ext;
    input [PC_W-1:0] pc;
    begin
      pc_ext = {{(XLEN - PC_W) {pc[PC_W-1]}}, pc};
    end
  endfunction

  function [PC_W-1:0] to_pc;
    input [XLEN-1:0] addr;
    begin
      if (addr[XLEN-1:PC_W-1] == {(XLEN - PC_W + 1) {addr[PC_W-1]}}) begin
        to_pc = addr[PC_W-1:0];
      end else begin
        to_pc = {2'b10, addr[PC_W-3:0]};
      end
    end
  endfunction

  // Address bits above a marker PC's low bits, for a PC given by its top two bits
  function [HI_W-1:0] hi_of_pc;
    input [1:0] pc_top;
    begin
      hi_of_pc = {{(HI_W - 2) {pc_top[1]}}, pc_top};
    end
  endfunction

  // Full address of a PC: a marker PC takes its upper bits from the address it came from
  function [XLEN-1:0] full_of;
    input [PC_W-1:0] pc;
    input [HI_W-1:0] hi;
    begin
      if (pc[PC_W-1:PC_W-2] == 2'b10) begin
        full_of = {hi, pc[PC_W-3:0]};
      end else begin
        full_of = pc_ext(pc);
      end
    end
  endfunction

  // C1 registers
  reg [NH*ACT_W-1:0] c1_act_q;
  reg [NH*SL-1:0] c1_mask_q;
  reg [NH*ROB_SLOT_W-1:0] c1_first_q;
  reg [NH*ROB_ROW_W-1:0] c1_row_q;
  reg [NH-1:0] c1_ra_q;
  reg [HART_W-1:0] c1_prio_q;
  reg c1_trap_q;
  reg [HART_W-1:0] c1_trap_hart_q;
  reg c1_trap_intr_q;
  reg c1_trap_s_q;
  reg [CAUSE_W-1:0] c1_trap_cause_q;
  reg [TSRC_W-1:0] c1_trap_tsrc_q;
  reg c1_trap_empty_q;
  reg c1_fl_q;
  reg [HART_W-1:0] c1_fl_hart_q;
  reg [FL_W-1:0] c1_fl_kind_q;
  reg c1_fl_wfi_q;
  reg [PC_W-1:0] c1_fl_ra_pc_q;
  reg c1_br_q;
  reg [HART_W-1:0] c1_br_hart_q;
  reg [ROB_SLOT_W-1:0] c1_br_slot_q;
  reg c1_br_taken_q;
  reg [NH*SL*FFLAGS_W-1:0] c1_fflags_q;

  integer h;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_act_q  <= {NH * ACT_W{1'b0}};
      c1_mask_q <= {NH * SL{1'b0}};
      c1_ra_q   <= {NH{1'b0}};
      c1_trap_q <= 1'b0;
      c1_fl_q   <= 1'b0;
      c1_br_q   <= 1'b0;
    end else begin
      c1_act_q  <= c_act_i;
      c1_mask_q <= c_mask_i;
      c1_ra_q   <= c_ra_i;
      c1_trap_q <= c_trap_i;
      c1_fl_q   <= c_fl_i;
      c1_br_q   <= c_br_i;
    end
  end

  always @(posedge clk_i) begin
    c1_first_q <= c_first_i;
    c1_row_q <= c_row_i;
    c1_prio_q <= c_prio_i;
    c1_trap_hart_q <= c_trap_hart_i;
    c1_trap_intr_q <= c_trap_intr_i;
    c1_trap_s_q <= c_trap_s_i;
    c1_trap_cause_q <= c_trap_cause_i;
    c1_trap_tsrc_q <= c_trap_tsrc_i;
    c1_trap_empty_q <= c_trap_empty_i;
    c1_fl_hart_q <= c_fl_hart_i;
    c1_fl_kind_q <= c_fl_kind_i;
    c1_fl_wfi_q <= c_fl_wfi_i;
    c1_fl_ra_pc_q <= c_fl_ra_pc_i;
    c1_br_hart_q <= c_br_hart_i;
    c1_br_slot_q <= c_br_slot_i;
    c1_br_taken_q <= c_br_taken_i;
    c1_fflags_q <= c_fflags_i;
  end

  // Harts with a commit, trap or flush in C1; a run that takes no slot changes nothing
  reg [NH-1:0] c1_busy;
  always @* begin
    for (h = 0; h < NH; h = h + 1) begin
      c1_busy[h] = (c1_act_q[h*ACT_W+:ACT_W] != ACT_NONE) &&
          !((c1_act_q[h*ACT_W+:ACT_W] == ACT_RUN) && (c1_mask_q[h*SL+:SL] == {SL{1'b0}}));
    end
  end

  // Next PC of each hart, loaded from the boot address after reset. The upper address bits
  // are kept beside it, so that a fetch fault at an address that no PC can hold reports the
  // whole address, taken from the committed jump or the redirect that led there.
  reg [NH*PC_W-1:0] next_pc_q;
  reg [NH*HI_W-1:0] next_hi_q;
  wire [PC_W-1:0] tgt_pc = to_pc(tgt_rdata_i);
  reg [NH-1:0] next_pc_ok_q;

  // Candidates in lane order: priority hart first, slots in order
  reg [CAND_N-1:0] cand_sel;
  reg [CAND_N-1:0] cand_trap;
  reg [CAND_N*HART_W-1:0] cand_hart;
  reg [CAND_N*PL_W-1:0] cand_pay;
  reg [CAND_N-1:0] cand_ra;
  reg [CAND_N*FFLAGS_W-1:0] cand_fflags;
  reg [HART_W-1:0] ch;
  reg [ROB_SLOT_W-1:0] cs;
  integer k;
  always @* begin
    for (k = 0; k < CAND_N; k = k + 1) begin
      ch = c1_prio_q ^ k[ROB_SLOT_W+HART_W-1:ROB_SLOT_W];
      if (NH == 1) begin
        ch = {HART_W{1'b0}};
      end
      cs = k[ROB_SLOT_W-1:0];
      cand_hart[k*HART_W+:HART_W] = ch;
      cand_pay[k*PL_W+:PL_W] = pay_i[ch*SL*PL_W+cs*PL_W+:PL_W];
      cand_ra[k] = c1_ra_q[ch];
      cand_fflags[k*FFLAGS_W+:FFLAGS_W] = c1_fflags_q[(ch*SL+cs)*FFLAGS_W+:FFLAGS_W];
      cand_trap[k] = c1_trap_q && (c1_trap_hart_q == ch) &&
          (cs == (c1_trap_empty_q ? {ROB_SLOT_W{1'b0}} : c1_first_q[ch*ROB_SLOT_W+:ROB_SLOT_W]));
      cand_sel[k] = c1_mask_q[ch*SL+cs] || cand_trap[k];
    end
  end

  // Pack the chosen candidates into the lanes
  reg [LN-1:0] lane_any;
  reg [LN*CAND_W-1:0] lane_src;
  reg [CAND_W:0] rank;
  integer j;
  always @* begin
    lane_any = {LN{1'b0}};
    lane_src = {LN * CAND_W{1'b0}};
    rank = {(CAND_W + 1) {1'b0}};
    for (k = 0; k < CAND_N; k = k + 1) begin
      for (j = 0; j < LN; j = j + 1) begin
        if (cand_sel[k] && (rank == j[CAND_W:0])) begin
          lane_any[j] = 1'b1;
          lane_src[j*CAND_W+:CAND_W] = k[CAND_W-1:0];
        end
      end
      rank = rank + {{CAND_W{1'b0}}, cand_sel[k]};
    end
  end

  // Per-hart values of the flush, trap and branch harts
  reg [ROB_SLOT_W-1:0] fl_slot;
  reg [PL_W-1:0] fl_pay;
  reg [XLEN-1:0] fl_mtvec;
  reg [XLEN-1:0] fl_mepc;
  reg [XLEN-1:0] fl_stvec;
  reg [XLEN-1:0] fl_sepc;
  reg [PC_W-1:0] trap_next_pc;
  reg [ROB_ROW_W-1:0] br_row;
  reg br_ra;
  reg [BPQ_IDX_W-1:0] br_bpq;
  reg [BR_KIND_W-1:0] br_kind;
  always @* begin
    fl_slot = {ROB_SLOT_W{1'b0}};
    fl_pay = {PL_W{1'b0}};
    fl_mtvec = {XLEN{1'b0}};
    fl_mepc = {XLEN{1'b0}};
    fl_stvec = {XLEN{1'b0}};
    fl_sepc = {XLEN{1'b0}};
    trap_next_pc = {PC_W{1'b0}};
    br_row = {ROB_ROW_W{1'b0}};
    br_ra = 1'b0;
    br_bpq = {BPQ_IDX_W{1'b0}};
    br_kind = BR_KIND_COND;
    for (h = 0; h < NH; h = h + 1) begin
      if (c1_fl_hart_q == h[HART_W-1:0]) begin
        fl_slot  = c1_first_q[h*ROB_SLOT_W+:ROB_SLOT_W];
        fl_pay   = pay_i[h*SL*PL_W+fl_slot*PL_W+:PL_W];
        fl_mtvec = mtvec_i[h*XLEN+:XLEN];
        fl_mepc  = mepc_i[h*XLEN+:XLEN];
        fl_stvec = stvec_i[h*XLEN+:XLEN];
        fl_sepc  = sepc_i[h*XLEN+:XLEN];
      end
      if (c1_trap_hart_q == h[HART_W-1:0]) begin
        trap_next_pc = next_pc_q[h*PC_W+:PC_W];
      end
      if (c1_br_hart_q == h[HART_W-1:0]) begin
        br_row  = c1_row_q[h*ROB_ROW_W+:ROB_ROW_W];
        br_ra   = c1_ra_q[h];
        br_bpq  = pay_i[h*SL*PL_W+c1_br_slot_q*PL_W+PL_BPQ_LSB+:BPQ_IDX_W];
        br_kind = pay_i[h*SL*PL_W+c1_br_slot_q*PL_W+PL_BK_LSB+:BR_KIND_W];
      end
    end
  end

  wire [PC_W-1:0] fl_pc = fl_pay[PL_PC_LSB+:PC_W];
  wire [INSN_W-1:0] fl_insn = fl_pay[PL_INSN_LSB+:INSN_W];
  wire [PC_W-1:0] fl_len = fl_pay[PL_RVC_BIT] ? LEN_RVC : LEN_FULL;
  wire [PC_W-1:0] trap_pc = c1_trap_empty_q ? trap_next_pc : fl_pc;
  // A fetch whose walk read a poisoned PTE takes cause 24 with its value from the PC
  wire fetch_fault = (c1_trap_cause_q == CAUSE_INSN_ACCESS) || (c1_trap_cause_q == CAUSE_INSN_PAGE) ||
      ((c1_trap_cause_q == CAUSE_LOAD_ECC) && (c1_trap_tsrc_q == TSRC_PC));
  wire show_insn = !(c1_trap_intr_q || fetch_fault);

  // Trap vector of the mode that takes the trap, vectored only for interrupts
  wire [XLEN-1:0] fl_tvec = c1_trap_s_q ? fl_stvec : fl_mtvec;
  wire [XLEN-1:0] vec_base = fl_tvec & ~{{(XLEN - 2) {1'b0}}, 2'b11};
  wire [XLEN-1:0] vec_off = {{(XLEN - CAUSE_W - 2) {1'b0}}, c1_trap_cause_q, 2'b00};
  wire [XLEN-1:0] vector = (c1_trap_intr_q && fl_tvec[0]) ? vec_base + vec_off : vec_base;

  reg [PC_W-1:0] redirect;
  reg [HI_W-1:0] redirect_hi;
  always @* begin
    case (c1_fl_kind_q)
      FL_VECTOR: redirect = to_pc(vector);
      FL_SELF:   redirect = fl_pc;
      FL_NEXT:   redirect = fl_pc + fl_len;
      FL_MEPC:   redirect = to_pc(fl_mepc);
      FL_SEPC:   redirect = to_pc(fl_sepc);
      default:   redirect = c1_fl_ra_pc_q;
    endcase
    case (c1_fl_kind_q)
      FL_VECTOR: redirect_hi = vector[XLEN-1:PC_W-2];
      FL_MEPC:   redirect_hi = fl_mepc[XLEN-1:PC_W-2];
      FL_SEPC:   redirect_hi = fl_sepc[XLEN-1:PC_W-2];
      default:   redirect_hi = hi_of_pc(redirect[PC_W-1:PC_W-2]);
    endcase
  end

  // A fetch fault carries the offset of its faulting half in the instruction field
  wire [PC_W-1:0] fetch_part = {{(PC_W - 2) {1'b0}}, !c1_trap_intr_q && fetch_fault && fl_insn[1], 1'b0};

  // Trap value known at C1
  reg [XLEN-1:0] tval_pre;
  always @* begin
    case (c1_trap_tsrc_q)
      TSRC_INSN: tval_pre = {{(XLEN - INSN_W) {1'b0}}, fl_insn};
      default:   tval_pre = {XLEN{1'b0}};
    endcase
  end

  // Last architectural commit of each hart, for its next PC
  reg [NH-1:0] npc_valid;
  reg [NH*PC_W-1:0] npc;
  reg [NH-1:0] npc_tgt;
  reg [PL_W-1:0] last_pay;
  reg [ROB_SLOT_W-1:0] last_slot;
  integer s;
  always @* begin
    for (h = 0; h < NH; h = h + 1) begin
      last_slot = {ROB_SLOT_W{1'b0}};
      for (s = 0; s < SL; s = s + 1) begin
        if (c1_mask_q[h*SL+s]) begin
          last_slot = s[ROB_SLOT_W-1:0];
        end
      end
      last_pay = pay_i[h*SL*PL_W+last_slot*PL_W+:PL_W];
      npc_valid[h] = !c1_ra_q[h] && (c1_mask_q[h*SL+:SL] != {SL{1'b0}});
      npc[h*PC_W+:PC_W] = last_pay[PL_PC_LSB+:PC_W] + (last_pay[PL_RVC_BIT] ? LEN_RVC : LEN_FULL);
      npc_tgt[h] = c1_br_q && c1_br_taken_q && (c1_br_hart_q == h[HART_W-1:0]) &&
          (c1_br_slot_q == last_slot);
    end
  end

  // C2 registers
  reg [LN-1:0] l_commit_q;
  reg [LN-1:0] l_trap_q;
  reg [LN*HART_W-1:0] l_hart_q;
  reg [LN-1:0] l_ra_q;
  reg [LN*PC_W-1:0] l_pc_q;
  reg [LN*INSN_W-1:0] l_insn_q;
  reg [LN-1:0] l_pwe_q;
  reg [LN-1:0] l_rfp_q;
  reg [LN*AREG_W-1:0] l_rd_q;
  reg [LN*PREG_W-1:0] l_pdst_q;
  reg [LN*PREG_W-1:0] l_pold_q;
  reg [LN-1:0] l_lq_q;
  reg [LN*LQ_IDX_W-1:0] l_lqi_q;
  reg [LN-1:0] l_sq_q;
  reg [LN*SQ_IDX_W-1:0] l_sqi_q;
  reg [LN*FFLAGS_W-1:0] l_fflags_q;
  reg c2_fl_q;
  reg [HART_W-1:0] c2_fl_hart_q;
  reg [PC_W-1:0] c2_fl_pc_q;
  reg c2_fl_exit_q;
  reg c2_fl_wfi_q;
  reg c2_trap_q;
  reg [HART_W-1:0] c2_trap_hart_q;
  reg c2_trap_intr_q;
  reg c2_trap_s_q;
  reg [CAUSE_W-1:0] c2_trap_cause_q;
  reg [PC_W-1:0] c2_trap_pc_q;
  reg [PC_W-1:0] c2_tval_pc_q;
  reg c2_tval_at_pc_q;
  reg [XLEN-1:0] c2_tval_pre_q;
  reg [HI_W-1:0] c2_fl_hi_q;
  reg c2_tval_mem_q;
  reg c2_br_q;
  reg [HART_W-1:0] c2_br_hart_q;
  reg [BPQ_IDX_W-1:0] c2_br_bpq_q;
  reg [BR_KIND_W-1:0] c2_br_kind_q;
  reg c2_br_taken_q;
  reg c2_br_train_q;
  reg [NH-1:0] c2_busy_q;
  reg [NH-1:0] c2_npc_valid_q;
  reg [NH*PC_W-1:0] c2_npc_q;
  reg [NH-1:0] c2_npc_tgt_q;

  // Lane contents
  reg [LN-1:0] l_commit_d;
  reg [LN-1:0] l_trap_d;
  reg [LN*HART_W-1:0] l_hart_d;
  reg [LN-1:0] l_ra_d;
  reg [LN*PC_W-1:0] l_pc_d;
  reg [LN*INSN_W-1:0] l_insn_d;
  reg [LN*PL_W-1:0] l_pay_d;
  reg [LN*FFLAGS_W-1:0] l_fflags_d;
  reg [PL_W-1:0] lp;
  reg [CAND_W-1:0] src;
  reg [HART_W-1:0] lh;
  always @* begin
    for (j = 0; j < LN; j = j + 1) begin
      src = lane_src[j*CAND_W+:CAND_W];
      lp = cand_pay[src*PL_W+:PL_W];
      l_pay_d[j*PL_W+:PL_W] = lp;
      lh = cand_hart[src*HART_W+:HART_W];
      l_trap_d[j] = lane_any[j] && cand_trap[src];
      l_commit_d[j] = lane_any[j] && !cand_trap[src];
      l_hart_d[j*HART_W+:HART_W] = lh;
      l_ra_d[j] = cand_ra[src];
      l_fflags_d[j*FFLAGS_W+:FFLAGS_W] = cand_fflags[src*FFLAGS_W+:FFLAGS_W];
      l_pc_d[j*PC_W+:PC_W] = cand_trap[src] ? trap_pc : lp[PL_PC_LSB+:PC_W];
      l_insn_d[j*INSN_W+:INSN_W] =
          (cand_trap[src] && (!show_insn || c1_trap_empty_q)) ? {INSN_W{1'b0}} :
          lp[PL_INSN_LSB+:INSN_W];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_commit_q <= {LN{1'b0}};
      l_trap_q <= {LN{1'b0}};
      l_pwe_q <= {LN{1'b0}};
      l_lq_q <= {LN{1'b0}};
      l_sq_q <= {LN{1'b0}};
      c2_fl_q <= 1'b0;
      c2_trap_q <= 1'b0;
      c2_br_q <= 1'b0;
      c2_busy_q <= {NH{1'b0}};
      c2_npc_valid_q <= {NH{1'b0}};
    end else begin
      l_commit_q <= l_commit_d;
      l_trap_q   <= l_trap_d;
      for (j = 0; j < LN; j = j + 1) begin
        l_pwe_q[j] <= l_commit_d[j] && l_pay_d[j*PL_W+PL_PWE_BIT];
        l_lq_q[j]  <= l_commit_d[j] && l_pay_d[j*PL_W+PL_LQ_BIT];
        l_sq_q[j]  <= l_commit_d[j] && l_pay_d[j*PL_W+PL_SQ_BIT];
      end
      c2_fl_q   <= c1_fl_q;
      c2_trap_q <= c1_trap_q;
      c2_br_q   <= c1_br_q;
      for (h = 0; h < NH; h = h + 1) begin
        c2_busy_q[h] <= c1_busy[h];
      end
      c2_npc_valid_q <= npc_valid;
    end
  end


  always @(posedge clk_i) begin
    l_hart_q <= l_hart_d;
    l_ra_q   <= l_ra_d;
    l_pc_q   <= l_pc_d;
    l_insn_q <= l_insn_d;
    l_fflags_q <= l_fflags_d;
    for (j = 0; j < LN; j = j + 1) begin
      l_rfp_q[j] <= l_pay_d[j*PL_W+PL_RFP_BIT];
      l_rd_q[j*AREG_W+:AREG_W] <= l_pay_d[j*PL_W+PL_RD_LSB+:AREG_W];
      l_pdst_q[j*PREG_W+:PREG_W] <= l_pay_d[j*PL_W+PL_PDST_LSB+:PREG_W];
      l_pold_q[j*PREG_W+:PREG_W] <= l_pay_d[j*PL_W+PL_POLD_LSB+:PREG_W];
      l_lqi_q[j*LQ_IDX_W+:LQ_IDX_W] <= l_pay_d[j*PL_W+PL_LQ_IDX_LSB+:LQ_IDX_W];
      l_sqi_q[j*SQ_IDX_W+:SQ_IDX_W] <= l_pay_d[j*PL_W+PL_SQ_IDX_LSB+:SQ_IDX_W];
    end
    c2_fl_hart_q <= c1_fl_hart_q;
    c2_fl_pc_q <= redirect;
    c2_fl_hi_q <= redirect_hi;
    c2_fl_exit_q <= (c1_fl_kind_q == FL_RA);
    c2_fl_wfi_q <= c1_fl_wfi_q;
    c2_trap_hart_q <= c1_trap_hart_q;
    c2_trap_intr_q <= c1_trap_intr_q;
    c2_trap_s_q <= c1_trap_s_q;
    c2_trap_cause_q <= c1_trap_cause_q;
    c2_trap_pc_q <= trap_pc;
    c2_tval_pc_q <= fl_pc + fetch_part;
    c2_tval_at_pc_q <= (c1_trap_tsrc_q == TSRC_PC);
    c2_tval_pre_q <= tval_pre;
    c2_tval_mem_q <= (c1_trap_tsrc_q == TSRC_MEM);
    c2_br_hart_q <= c1_br_hart_q;
    c2_br_bpq_q <= br_bpq;
    c2_br_kind_q <= br_kind;
    c2_br_taken_q <= c1_br_taken_q;
    c2_br_train_q <= !br_ra;
    c2_npc_q <= npc;
    c2_npc_tgt_q <= npc_tgt;
  end

  // Next PC after the commits and flushes that leave C2
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_pc_ok_q <= {NH{1'b0}};
    end else begin
      next_pc_ok_q <= {NH{1'b1}};
    end
  end

  always @(posedge clk_i) begin
    for (h = 0; h < NH; h = h + 1) begin
      if (!next_pc_ok_q[h]) begin
        next_pc_q[h*PC_W+:PC_W] <= {1'b0, boot_addr_i[h*PADDR_W+:PADDR_W]};
        next_hi_q[h*HI_W+:HI_W] <= {HI_W{1'b0}};
      end else if (c2_fl_q && (c2_fl_hart_q == h[HART_W-1:0])) begin
        next_pc_q[h*PC_W+:PC_W] <= c2_fl_pc_q;
        next_hi_q[h*HI_W+:HI_W] <= c2_fl_hi_q;
      end else if (c2_npc_valid_q[h] && c2_npc_tgt_q[h]) begin
        next_pc_q[h*PC_W+:PC_W] <= tgt_pc;
        next_hi_q[h*HI_W+:HI_W] <= tgt_rdata_i[XLEN-1:PC_W-2];
      end else if (c2_npc_valid_q[h]) begin
        next_pc_q[h*PC_W+:PC_W] <= c2_npc_q[h*PC_W+:PC_W];
        next_hi_q[h*HI_W+:HI_W] <= hi_of_pc(c2_npc_q[h*PC_W+PC_W-2+:2]);
      end
    end
  end

  // Memory trap value from the hart's exception record
  reg [XLEN-1:0] mem_tval;
  always @* begin
    mem_tval = {XLEN{1'b0}};
    for (h = 0; h < NH; h = h + 1) begin
      if (c2_trap_hart_q == h[HART_W-1:0]) begin
        mem_tval = exc_tval_i[h*XLEN+:XLEN];
      end
    end
  end

  // Whole trap PC and the trap value taken from it
  reg [HI_W-1:0] trap_hi;
  always @* begin
    trap_hi = {HI_W{1'b0}};
    for (h = 0; h < NH; h = h + 1) begin
      if (c2_trap_hart_q == h[HART_W-1:0]) begin
        trap_hi = next_hi_q[h*HI_W+:HI_W];
      end
    end
  end

  wire [XLEN-1:0] trap_epc = full_of(c2_trap_pc_q, trap_hi);
  wire [XLEN-1:0] trap_tval = c2_tval_mem_q ? mem_tval :
      c2_tval_at_pc_q ? full_of(c2_tval_pc_q, trap_hi) : c2_tval_pre_q;

  // Outputs
  genvar g;
  generate
    for (g = 0; g < NH; g = g + 1) begin : g_hart
      localparam [HART_W-1:0] ME = g;
      assign busy_o[g] = c1_busy[g] || c2_busy_q[g];
      assign sleep_set_o[g] = c2_fl_q && c2_fl_wfi_q && (c2_fl_hart_q == ME);
    end
    for (g = 0; g < LN; g = g + 1) begin : g_lane
      wire arch = l_commit_q[g] && !l_ra_q[g];
      assign rf_rd_valid_o[g] = arch && l_pwe_q[g];
      assign sq_lk_valid_o[g] = arch && l_sq_q[g];
      assign tr_valid_o[g] = arch || l_trap_q[g];
      assign tr_pc_o[g*XLEN+:XLEN] = l_trap_q[g] ? trap_epc : pc_ext(l_pc_q[g*PC_W+:PC_W]);
      assign tr_tval_o[g*XLEN+:XLEN] = l_trap_q[g] ? trap_tval : {XLEN{1'b0}};
      assign tr_cause_o[g*CAUSE_W+:CAUSE_W] = l_trap_q[g] ? c2_trap_cause_q : {CAUSE_W{1'b0}};
      assign tr_intr_o[g] = l_trap_q[g] && c2_trap_intr_q;
      assign tr_st_o[g] = arch && l_sq_q[g];
      assign tr_rd_we_o[g] = arch && l_pwe_q[g];
      assign tr_fflags_o[g*FFLAGS_W+:FFLAGS_W] = arch ? l_fflags_q[g*FFLAGS_W+:FFLAGS_W] :
          {FFLAGS_W{1'b0}};
    end
  endgenerate

  assign next_pc_ok_o = next_pc_ok_q;
  assign tgt_re_o = c1_br_q;
  assign tgt_raddr_o = {br_row, c1_br_slot_q};

  assign cm_valid_o = l_commit_q;
  assign cm_hart_o = l_hart_q;
  assign cm_ra_o = l_ra_q & l_commit_q;
  assign cm_pdst_we_o = l_pwe_q;
  assign cm_fp_o = l_rfp_q;
  assign cm_rd_o = l_rd_q;
  assign cm_pdst_o = l_pdst_q;
  assign cm_pdst_old_o = l_pold_q;
  assign cm_lq_o = l_lq_q;
  assign cm_lq_idx_o = l_lqi_q;
  assign cm_sq_o = l_sq_q;
  assign cm_sq_idx_o = l_sqi_q;

  assign cm_br_valid_o = c2_br_q;
  assign cm_br_hart_o = c2_br_hart_q;
  assign cm_br_bpq_o = c2_br_bpq_q;
  assign cm_br_taken_o = c2_br_taken_q;
  assign cm_br_target_o = tgt_pc;
  assign cm_br_kind_o = c2_br_kind_q;
  assign cm_br_train_o = c2_br_train_q;

  assign flush_valid_o = c2_fl_q;
  assign flush_hart_o = c2_fl_hart_q;
  assign flush_pc_o = c2_fl_pc_q;
  assign flush_ra_exit_o = c2_fl_exit_q;

  assign trap_o = c2_trap_q;
  assign trap_hart_o = c2_trap_hart_q;
  assign trap_intr_o = c2_trap_intr_q;
  assign trap_s_o = c2_trap_s_q;
  assign trap_cause_o = c2_trap_cause_q;
  assign trap_epc_o = trap_epc;
  assign trap_tval_o = trap_tval;
  assign trap_mem_o = c2_tval_mem_q;

  assign rf_rd_fp_o = l_rfp_q;
  assign rf_rd_preg_o = l_pdst_q;
  assign sq_lk_idx_o = l_sqi_q;

  assign tr_hart_o = l_hart_q;
  assign tr_insn_o = l_insn_q;
  assign tr_trap_o = l_trap_q;
  assign tr_rd_fp_o = l_rfp_q;
  assign tr_rd_o = l_rd_q;

endmodule
