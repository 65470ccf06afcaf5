// Reorder buffer unit testbench

package tb_jc_rob_pkg;

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  // Outside world of the reorder buffer: rename, execution units, LSU, issue queue and a model
  class rob_env #(
      parameter int NH = 2
  );

    localparam int LN = 4;
    localparam int SL = 4;
    localparam int PLW = PC_W;
    localparam int ERROR_LIMIT = 20;
    localparam int PROGRESS_LIMIT = 6000;
    // Cycles from the commit decision to its trace slot
    localparam int TRACE_LAG = 3;

    // Instruction kinds of the testbench
    localparam int K_ALU = 0;
    localparam int K_BR = 1;
    localparam int K_LOAD = 2;
    localparam int K_STORE = 3;
    localparam int K_AMO = 4;
    localparam int K_IOLD = 5;
    localparam int K_FP = 6;
    localparam int K_FPLD = 7;
    localparam int K_FPST = 8;
    localparam int K_CSR = 9;
    localparam int K_ECALL = 10;
    localparam int K_EBREAK = 11;
    localparam int K_MRET = 12;
    localparam int K_SRET = 13;
    localparam int K_WFI = 14;
    localparam int K_FENCE = 15;
    localparam int K_FENCEI = 16;
    localparam int K_SFENCE = 17;
    localparam int K_ILL = 18;
    localparam int K_FETCHF = 19;
    localparam int K_N = 20;

    // Event kinds of the expected trace
    localparam int EV_COMMIT = 0;
    localparam int EV_FLUSH = 1;

    // Cycles from an interrupt becoming pending and enabled, with nothing holding it off, to its trap slot
    localparam int IRQ_BOUND = 100;

    // Counted events
    localparam int C_COMMIT = 0;
    localparam int C_TRAP = 1;
    localparam int C_INTR = 2;
    localparam int C_INTR_EMPTY = 3;
    localparam int C_MISPRED = 4;
    localparam int C_REPLAY = 5;
    localparam int C_CSR = 6;
    localparam int C_CSR_ILL = 7;
    localparam int C_MRET = 8;
    localparam int C_WFI = 9;
    localparam int C_FENCE = 10;
    localparam int C_RA = 11;
    localparam int C_PSEUDO = 12;
    localparam int C_HOLD = 13;
    localparam int C_HOLD_IRQ = 14;
    localparam int C_BOTH = 15;
    localparam int C_FPF = 16;
    localparam int C_STORE = 17;
    localparam int C_CAPPED = 18;
    localparam int C_RESET = 19;
    localparam int C_INTR_AFTER_CM = 20;
    localparam int C_MEXC_OOO = 21;
    localparam int C_HOLD_RACE = 22;
    localparam int C_FENCE_IRQ = 23;
    localparam int C_MRET_LOW = 24;
    localparam int C_TRAP_LOW = 25;
    localparam int C_SRET = 26;
    localparam int C_TRAP_S = 27;
    localparam int C_WIDE = 28;
    localparam int C_TRACE_FFLAGS = 29;
    localparam int C_POISON_LOG = 30;
    localparam int C_POISON_FETCH = 31;
    localparam int C_N = 32;

    // Script tags: the empty scene's mstatus write and its last instruction
    localparam int TAG_SCENE_CSR = 1;
    localparam int TAG_SCENE_LAST = 2;


    bit debug;
    string name = "tb_jc_rob";

    // Copies of the unit's ports, exchanged once a cycle
    logic [NH*PADDR_W-1:0] boot_addr_i;
    logic [XLEN-1:0] hart_id_base_i;
    logic [NH-1:0] irq_mtip_i;
    logic [NH-1:0] irq_msip_i;
    logic [NH-1:0] irq_meip_i;
    logic [NH-1:0] irq_seip_i;
    logic [XLEN-1:0] mtime_i;
    logic [NH*3-1:0] cap_commit_i;
    logic rob_row_valid_o;
    logic [ROB_ROW_W-1:0] rob_row_o;
    logic [NH*6-1:0] rob_used_o;
    logic ds_rob_alloc_i;
    logic [HART_W-1:0] ds_hart_i;
    logic [ROB_ROW_W-1:0] ds_rob_row_i;
    logic [SL-1:0] ds_valid_i;
    logic [SL*DU_W-1:0] ds_uop_i;
    logic [SL-1:0] ds_pdst_we_i;
    logic [SL*PREG_W-1:0] ds_pdst_i;
    logic [SL*PREG_W-1:0] ds_pdst_old_i;
    logic [SL-1:0] ds_done_i;
    logic [SL-1:0] ds_inv_i;
    logic [SL-1:0] ds_lq_i;
    logic [SL-1:0] ds_sq_i;
    logic [SL*LQ_IDX_W-1:0] ds_lq_idx_i;
    logic [SL*SQ_IDX_W-1:0] ds_sq_idx_i;
    logic [NH-1:0] head_valid_o;
    logic [NH*ROB_ID_W-1:0] head_id_o;
    logic [3:0] ex_cmp_valid_i;
    logic [4*HART_W-1:0] ex_cmp_hart_i;
    logic [4*ROB_ID_W-1:0] ex_cmp_rob_id_i;
    logic [1:0] mem_cmp_valid_i;
    logic [1:0] mem_cmp_exc_i;
    logic [1:0] mem_cmp_inv_i;
    logic [1:0] mem_cmp_replay_i;
    logic [2*HART_W-1:0] mem_cmp_hart_i;
    logic [2*ROB_ID_W-1:0] mem_cmp_rob_id_i;
    logic [2*CAUSE_W-1:0] mem_cmp_cause_i;
    logic [2*XLEN-1:0] mem_cmp_tval_i;
    logic [2*LINE_ADDR_W-1:0] mem_cmp_line_i;
    logic [NH*LINE_ADDR_W-1:0] fetch_fault_line_i;
    logic [1:0] fp_cmp_valid_i;
    logic [1:0] fp_cmp_exc_i;
    logic [2*HART_W-1:0] fp_cmp_hart_i;
    logic [2*ROB_ID_W-1:0] fp_cmp_rob_id_i;
    logic [2*5-1:0] fp_cmp_fflags_i;
    logic [1:0] iq_inv_valid_i;
    logic [2*HART_W-1:0] iq_inv_hart_i;
    logic [2*ROB_ID_W-1:0] iq_inv_rob_id_i;
    logic fq_inv_valid_i;
    logic [HART_W-1:0] fq_inv_hart_i;
    logic [ROB_ID_W-1:0] fq_inv_rob_id_i;
    logic [NH-1:0] ra_head_dst_we_o;
    logic [NH-1:0] ra_head_dst_fp_o;
    logic [NH*PREG_W-1:0] ra_head_dst_preg_o;
    logic hx_valid_i;
    logic hx_rd_we_i;
    logic [HART_W-1:0] hx_hart_i;
    logic [ROB_ID_W-1:0] hx_rob_id_i;
    logic [PREG_W-1:0] hx_prd_i;
    logic [XLEN-1:0] hx_rs1_i;
    logic [XLEN-1:0] hx_rs2_i;
    logic hx_wb_valid_o;
    logic hx_wb_inv_o;
    logic [PREG_W-1:0] hx_wb_prd_o;
    logic [XLEN-1:0] hx_wb_data_o;
    logic brk_valid_i;
    logic brk_mispredict_i;
    logic res_taken_i;
    logic [HART_W-1:0] res_hart_i;
    logic [ROB_ID_W-1:0] res_rob_id_i;
    logic [XLEN-1:0] res_address_i;
    logic flush_valid_o;
    logic flush_ra_exit_o;
    logic [HART_W-1:0] flush_hart_o;
    logic [PC_W-1:0] flush_pc_o;
    logic [LN-1:0] cm_valid_o;
    logic [LN-1:0] cm_ra_o;
    logic [LN-1:0] cm_pdst_we_o;
    logic [LN-1:0] cm_fp_o;
    logic [LN-1:0] cm_lq_o;
    logic [LN-1:0] cm_sq_o;
    logic [LN*HART_W-1:0] cm_hart_o;
    logic [LN*AREG_W-1:0] cm_rd_o;
    logic [LN*PREG_W-1:0] cm_pdst_o;
    logic [LN*PREG_W-1:0] cm_pdst_old_o;
    logic [LN*LQ_IDX_W-1:0] cm_lq_idx_o;
    logic [LN*SQ_IDX_W-1:0] cm_sq_idx_o;
    logic cm_br_valid_o;
    logic cm_br_taken_o;
    logic cm_br_train_o;
    logic [HART_W-1:0] cm_br_hart_o;
    logic [BPQ_IDX_W-1:0] cm_br_bpq_o;
    logic [PC_W-1:0] cm_br_target_o;
    logic [1:0] cm_br_kind_o;
    logic [LN-1:0] rf_rd_valid_o;
    logic [LN-1:0] rf_rd_fp_o;
    logic [LN*PREG_W-1:0] rf_rd_preg_o;
    logic [LN*XLEN-1:0] rf_rd_data_i;
    logic [LN-1:0] sq_lk_valid_o;
    logic [LN-1:0] sq_lk_store_i;
    logic [LN*SQ_IDX_W-1:0] sq_lk_idx_o;
    logic [LN*XLEN-1:0] sq_lk_addr_i;
    logic [LN*XLEN-1:0] sq_lk_data_i;
    logic [LN*8-1:0] sq_lk_mask_i;
    logic [NH-1:0] lsu_hold_req_i;
    logic [NH-1:0] hold_ack_o;
    logic [NH-1:0] drain_req_o;
    logic [NH-1:0] drain_done_i;
    logic dc_clean_req_o;
    logic [HART_W-1:0] dc_clean_hart_o;
    logic dc_clean_done_i;
    logic ic_inval_req_o;
    logic ic_inval_done_i;
    logic sfence_req_o;
    logic sfence_all_addr_o;
    logic sfence_all_asid_o;
    logic sfence_done_i;
    logic [HART_W-1:0] sfence_hart_o;
    logic [XLEN-1:0] sfence_vaddr_o;
    logic [ASID_W-1:0] sfence_asid_o;
    logic [NH-1:0] sleep_o;
    logic [NH-1:0] wfi_stop_o;
    logic [NH*3-1:0] frm_o;
    logic [NH*2-1:0] csr_priv_o;
    logic [NH-1:0] csr_mprv_o;
    logic [NH*2-1:0] csr_mpp_o;
    logic [NH-1:0] csr_sum_o;
    logic [NH-1:0] csr_mxr_o;
    logic [NH-1:0] csr_satp_sv39_o;
    logic [NH*ASID_W-1:0] csr_satp_asid_o;
    logic [NH*SATP_PPN_W-1:0] csr_satp_ppn_o;
    logic pmp_wr_valid_o;
    logic [HART_W-1:0] pmp_wr_hart_o;
    logic [CSR_W-1:0] pmp_wr_addr_o;
    logic [XLEN-1:0] pmp_wr_data_o;
    logic [NH-1:0] ra_mode_i;
    logic [NH-1:0] ra_exit_req_i;
    logic [NH*PC_W-1:0] ra_exit_pc_i;
    logic [NH-1:0] ra_head_valid_o;
    logic [NH*ROB_ID_W-1:0] ra_head_id_o;
    logic [NH*PC_W-1:0] ra_head_pc_o;
    logic [NH*LQ_IDX_W-1:0] ra_head_lq_o;
    logic [NH-1:0] irq_pending_o;
    logic err_evt_valid_o;
    logic [3:0] err_evt_code_o;
    logic [2:0] err_evt_array_o;
    logic [HART_W-1:0] err_evt_hart_o;
    logic [PADDR_W-1:0] err_evt_addr_o;

    // POISON_TRAP events expected from the trace and seen on err_evt_*, as hart and address
    bit [PADDR_W:0] evt_expected[$];
    bit [PADDR_W:0] evt_seen[$];
    logic [LN-1:0] trc_valid_o;
    logic [LN-1:0] trc_hart_o;
    logic [LN-1:0] trc_trap_o;
    logic [LN-1:0] trc_intr_o;
    logic [LN-1:0] trc_rd_we_o;
    logic [LN-1:0] trc_rd_fp_o;
    logic [LN-1:0] trc_st_valid_o;
    logic [LN*XLEN-1:0] trc_pc_o;
    logic [LN*XLEN-1:0] trc_tval_o;
    logic [LN*XLEN-1:0] trc_rd_data_o;
    logic [LN*XLEN-1:0] trc_st_addr_o;
    logic [LN*XLEN-1:0] trc_st_data_o;
    logic [LN*5-1:0] trc_fflags_o;
    logic [LN*INSN_W-1:0] trc_insn_o;
    logic [LN*CAUSE_W-1:0] trc_cause_o;
    logic [LN*AREG_W-1:0] trc_rd_o;
    logic [LN*8-1:0] trc_st_mask_o;

    // ---------------------------------------------------------------- random numbers
    longint unsigned rng;
    function longint unsigned rnd64();
      rng = rng ^ (rng << 13);
      rng = rng ^ (rng >> 7);
      rng = rng ^ (rng << 17);
      return rng;
    endfunction
    function int rnd(int n);
      longint unsigned m;
      if (n <= 1) return 0;
      m = longint'(n);
      return int'(rnd64() % m);
    endfunction
    function bit chance(int permille);
      return rnd(1000) < permille;
    endfunction

    // Second stream for the fetch poison stimulus, which leaves the draws of the first unchanged
    longint unsigned side_rng;
    function longint unsigned side_rnd64();
      side_rng = side_rng ^ (side_rng << 13);
      side_rng = side_rng ^ (side_rng >> 7);
      side_rng = side_rng ^ (side_rng << 17);
      return side_rng;
    endfunction

    // ---------------------------------------------------------------- bookkeeping
    int errors;
    longint cyc;
    // State that several steps share
    longint last_cm[NH];
    bit [40:0] ra_pc[NH];
    bit last_flush_exp;
    bit [40:0] last_flush_pc;
    int sfence_uid[NH];
    longint wake_wait[NH];
    int count[C_N];
    string count_name[C_N];

    function void fail(string msg);
      errors++;
      $display("%s: ERROR cycle %0d: %s", name, cyc, msg);
      if (errors > ERROR_LIMIT) $fatal(1, "%s: too many errors", name);
    endfunction

    // Scripted instructions: prologue after reset, handler entries and directed sequences
    typedef struct {
      int kind;
      bit [11:0] csr;
      bit [2:0] f3;
      bit [63:0] val;
      int tag;
    } script_t;

    // Instruction record
    typedef struct {
      int uid;
      int hart;
      int kind;
      bit [40:0] pc;
      bit rvc;
      bit [31:0] insn;
      bit [3:0] fu;
      bit [4:0] op;
      bit [2:0] rm;
      bit rd_we;
      bit rd_fp;
      bit [4:0] rd;
      int pdst;
      int pold;
      bit lq;
      int lq_idx;
      bit sq;
      int sq_idx;
      bit [5:0] bpq;
      bit call;
      bit ret;
      bit taken;
      bit [40:0] target;
      bit [63:0] address;
      bit mispredict;
      bit [40:0] next_pc;
      bit wrong;
      bit ds_done;
      bit ds_inv;
      longint cmp_at;
      bit completed;
      bit resolved;
      bit exc;
      int cause;
      bit [63:0] tval;
      bit [63:0] line;
      bit replay;
      bit inv;
      bit [63:0] value;
      bit st_perf;
      bit [63:0] st_addr;
      bit [7:0] st_mask;
      bit [63:0] st_data;
      bit [4:0] fflags;
      bit [63:0] rs1;
      bit [63:0] rs2;
      int row;
      int slot;
      longint head_at;
      bit hx_sent;
      longint hx_at;
      bit perf;
      bit ra;
      bit committed;
      bit [3:0] steps;
      bit scripted;
      script_t sc;
    } ins_t;

    typedef struct {
      int kind;
      int uid;
      bit flushed;
      bit [40:0] flush_pc;
      longint at;
      bit empty;
    } ev_t;

    ins_t db[int];
    int uid_next;
    int infl[NH][$];
    ev_t evq[NH][$];
    int slot_uid[128];

    // Architectural model of each hart
    typedef struct {
      bit [1:0] priv;
      bit [1:0] mpp;
      bit spp;
      bit mie;
      bit mpie;
      bit sie;
      bit spie;
      bit mprv;
      bit sum;
      bit mxr;
      bit tvm;
      bit tw;
      bit tsr;
      bit [63:0] stvec;
      bit [31:0] scounteren;
      bit [63:0] sscratch;
      bit [63:0] sepc;
      bit [63:0] scause;
      bit [63:0] stval;
      bit [63:0] satp;
      bit [2:0] inhibit;
      bit [17:0][63:0] pmp;
      bit [1:0] fs;
      bit [15:0] medeleg;
      bit [11:0] mideleg;
      bit [11:0] mie_r;
      bit [11:0] mip_sw;
      bit [63:0] mtvec;
      bit [31:0] mcounteren;
      bit [63:0] mscratch;
      bit [63:0] mepc;
      bit [63:0] mcause;
      bit [63:0] mtval;
      bit [63:0] minstret;
      bit [4:0] fflags;
      bit [2:0] frm;
      bit [63:0] mcycle_val;
      bit mcycle_known;
      longint mcycle_at;
      bit [40:0] next_pc;
      bit [63:0] next_full;
      bit after_commit;
    } arch_t;
    arch_t arch[NH];

    // Front end, rename maps and free registers
    bit [40:0] gen_pc[NH];
    bit gen_wrong[NH];
    bit [40:0] gen_wrong_pc[NH];
    bit [40:0] gen_fault_pc[NH];
    bit [63:0] fetch_line[NH];
    int spec_map[NH][2][32];
    int cmt_map[NH][2][32];
    int ckpt_map[NH][2][32];
    bit owned[NH][2][256];
    int free_regs[2][$];
    int lq_free[$];
    int sq_free[$];
    bit [63:0] rf[2][256];

    // Runahead, hold, engine and WFI state of the testbench's outside world
    bit ra_on[NH];
    int ra_uid[NH];
    longint ra_until[NH];
    bit ra_hist[longint][NH];
    int hold_uid[NH];
    bit hold_req[NH];
    int hold_delay[NH];
    int eng_wait;
    bit eng_seen_drain;
    bit eng_seen_clean;
    bit eng_seen_inval;
    bit eng_seen_tlb;
    int drain_wait[NH];
    bit clean_pulse;
    bit inval_pulse;
    bit tlb_pulse;
    longint sleep_since[NH];

    // Interrupt lines, timer and cap history
    bit [3:0] irq_line[NH];
    bit [3:0] line_hist[longint][NH];
    bit [63:0] xl_hist[longint][NH];
    bit [63:0] ppn_hist[longint][NH];
    bit [63:0] pmp_wq_data[NH][$];
    bit [11:0] pmp_wq_addr[NH][$];
    bit [63:0] mtime_hist[longint];
    int cap_hist[longint][NH];
    int cap_now[NH];
    int row_cap[NH];
    longint irq_wait[NH];

    // Requests waiting for their answer in the next cycle
    bit rf_pend_v[LN];
    bit rf_pend_fp[LN];
    int rf_pend_p[LN];
    bit [63:0] rf_pend_val[LN];
    bit sq_pend_v[LN];
    int sq_pend_uid[LN];
    int sq_free_later[$];
    int hx_pend_uid;

    // Phase knobs
    int p_csr;
    int p_sys;
    int p_exc;
    int p_mexc;
    int p_irq;
    int p_io;
    int p_ra;
    int p_fp;
    int p_mispred;
    int p_long;
    int p_mie;
    int p_mret;
    int p_mst;
    int p_handler;
    int p_hold_irq;
    int p_hold_race;
    int p_fence_irq;
    int p_mipsw;
    int p_scene;
    int p_stall;
    int p_wide;
    longint stall_until[NH];
    bit empty_hist[longint][NH];
    bit stall_irq[NH];
    bit stall_scene[NH];
    bit scene_flush[NH];
    int p_stall_irq;
    int hold_irq_uid[NH];

    int p_fson;
    bit gen_on;
    longint reset_at;
    longint prio_ref;
    longint last_trace[NH];

    // ---------------------------------------------------------------- helpers
    function bit [63:0] sext(bit [40:0] pc);
      return {{23{pc[40]}}, pc};
    endfunction

    // Whole address of a PC of the hart: a marker PC takes the upper bits of the next address
    function bit [63:0] full_of(int h, bit [40:0] pc);
      if (pc[40:39] == 2'b10) return {arch[h].next_full[63:39], pc[38:0]};
      return sext(pc);
    endfunction

    function bit [40:0] to_pc(bit [63:0] a);
      if (a[63:40] == {24{a[40]}}) return a[40:0];
      return {2'b10, a[38:0]};
    endfunction

    function int rob_id(int row, int slot);
      return row * 4 + slot;
    endfunction

    function int ffs12(bit [11:0] v);
      int order[6] = '{11, 3, 7, 9, 1, 5};
      for (int i = 0; i < 6; i++) if (v[order[i]]) return order[i];
      return -1;
    endfunction

    function bit is_serial(int k);
      return k == K_CSR || k == K_MRET || k == K_SRET || k == K_WFI || k == K_FENCE ||
          k == K_FENCEI || k == K_SFENCE;
    endfunction

    function bit is_sys(int k);
      return k == K_ECALL || k == K_EBREAK || k == K_MRET || k == K_SRET || k == K_WFI ||
          k == K_FENCE || k == K_FENCEI || k == K_SFENCE;
    endfunction

    // Machine interrupts are enabled below M mode, and in M mode by mstatus.MIE
    function bit m_on(int h);
      return arch[h].mie || (arch[h].priv != 2'd3);
    endfunction

    // Supervisor interrupts are enabled in U mode, and in S mode by sstatus.SIE
    function bit s_on(int h);
      return (arch[h].priv == 2'd0) || (arch[h].priv == 2'd1 && arch[h].sie);
    endfunction

    // Interrupts the hart takes now, machine level ahead of supervisor level
    function bit [11:0] irq_taken(int h, bit [11:0] mip);
      bit [11:0] m_pend = mip & arch[h].mie_r & ~arch[h].mideleg;
      bit [11:0] s_pend = mip & arch[h].mie_r & arch[h].mideleg;
      if (m_on(h) && m_pend != 0) return m_pend;
      if (s_on(h) && s_pend != 0) return s_pend;
      return 0;
    endfunction

    // System instructions that trap at dispatch in the hart's mode
    function bit traps_at_ds(int h, ins_t x);
      bit s_mode = (arch[h].priv == 2'd1);
      bit u_mode = (arch[h].priv == 2'd0);
      if (x.kind == K_ECALL || x.kind == K_EBREAK) return 1;
      if (x.kind == K_MRET) return arch[h].priv != 2'd3;
      if (x.kind == K_SRET) return u_mode || (s_mode && arch[h].tsr);
      if (x.kind == K_WFI) return u_mode || (s_mode && arch[h].tw);
      if (x.kind == K_SFENCE) return u_mode || (s_mode && arch[h].tvm);
      return 0;
    endfunction

    // Every PMP CSR that RV64 names; the ones past the 16 entries read zero
    function bit pmp_any(bit [11:0] a);
      return (a >= CSR_PMPCFG0 && a <= 12'h3AF && !a[0]) || (a >= CSR_PMPADDR0 && a <= 12'h3EF);
    endfunction

    // PMP CSRs that hold entries: pmpaddr0 to 15 at 0 to 15, pmpcfg0 at 16 and pmpcfg2 at 17
    function int pmp_index(bit [11:0] a);
      if (a >= CSR_PMPADDR0 && a <= CSR_PMPADDR0 + 12'd15) return int'(a - CSR_PMPADDR0);
      if (a == CSR_PMPCFG0) return 16;
      if (a == CSR_PMPCFG2) return 17;
      return -1;
    endfunction

    // Access rules of a CSR instruction in the hart's mode
    function bit csr_legal(int h, bit [11:0] a, bit writes);
      bit counter = (a >= 12'hC00 && a <= 12'hC1F);
      bit counter_en = (arch[h].priv == 2'd3) || (arch[h].mcounteren[a[4:0]] &&
          (arch[h].priv == 2'd1 || arch[h].scounteren[a[4:0]]));
      if (!csr_exists(a)) return 0;
      if (a[9:8] > arch[h].priv) return 0;
      if (writes && a[11:10] == 2'b11) return 0;
      if ((a == CSR_FFLAGS || a == CSR_FRM || a == CSR_FCSR) && arch[h].fs == 0) return 0;
      if (counter && !counter_en) return 0;
      if (a == CSR_SATP && arch[h].priv == 2'd1 && arch[h].tvm) return 0;
      return 1;
    endfunction

    // Translation state that jc_mmu and jc_fe see
    function bit [63:0] xl_of(int h);
      bit [63:0] v = 0;
      v[23:0] = {arch[h].satp[63:60] == 4'd8, arch[h].satp[59:44], arch[h].priv, arch[h].mprv,
                 arch[h].mpp, arch[h].sum, arch[h].mxr};
      return v;
    endfunction

    function bit [63:0] xl_seen(int h);
      bit [63:0] v = 0;
      v[23:0] = {csr_satp_sv39_o[h], csr_satp_asid_o[h*ASID_W+:ASID_W], csr_priv_o[h*2+:2],
                 csr_mprv_o[h], csr_mpp_o[h*2+:2], csr_sum_o[h], csr_mxr_o[h]};
      return v;
    endfunction

    function bit is_mem(int k);
      return k == K_LOAD || k == K_STORE || k == K_AMO || k == K_IOLD || k == K_FPLD || k == K_FPST;
    endfunction

    function bit uses_fp(int k);
      return k == K_FP || k == K_FPLD || k == K_FPST;
    endfunction

    // ---------------------------------------------------------------- CSR model
    function bit csr_exists(bit [11:0] a);
      case (a)
        CSR_FFLAGS, CSR_FRM, CSR_FCSR, CSR_CYCLE, CSR_TIME, CSR_INSTRET, CSR_MSTATUS, CSR_MISA,
        CSR_MEDELEG, CSR_MIDELEG, CSR_MIE, CSR_MTVEC, CSR_MCOUNTEREN, CSR_MSCRATCH, CSR_MEPC,
        CSR_MCAUSE, CSR_MTVAL, CSR_MIP, CSR_MCYCLE, CSR_MINSTRET, CSR_MVENDORID, CSR_MARCHID,
        CSR_MIMPID, CSR_MHARTID, CSR_SSTATUS, CSR_SIE, CSR_STVEC, CSR_SCOUNTEREN, CSR_SSCRATCH,
        CSR_SEPC, CSR_SCAUSE, CSR_STVAL, CSR_SIP, CSR_SATP:
        return 1;
        default: ;
      endcase
      if (a >= 12'hB03 && a <= 12'hB1F) return 1;
      if (a >= 12'h323 && a <= 12'h33F) return 1;
      if (pmp_any(a)) return 1;
      if (a == 12'h320 || a == CSR_MENVCFG || a == 12'h10A || a == 12'hF15) return 1;
      return 0;
    endfunction

    function bit [63:0] mstatus_of(int h);
      bit [63:0] v = 0;
      v[1] = arch[h].sie;
      v[3] = arch[h].mie;
      v[5] = arch[h].spie;
      v[7] = arch[h].mpie;
      v[8] = arch[h].spp;
      v[12:11] = arch[h].mpp;
      v[17] = arch[h].mprv;
      v[18] = arch[h].sum;
      v[19] = arch[h].mxr;
      v[20] = arch[h].tvm;
      v[21] = arch[h].tw;
      v[22] = arch[h].tsr;
      v[14:13] = arch[h].fs;
      v[33:32] = 2'b10;
      v[35:34] = 2'b10;
      v[63] = (arch[h].fs == 2'b11);
      return v;
    endfunction

    function bit [63:0] sstatus_of(int h);
      return mstatus_of(h) & 64'h8000_0003_000D_E122;
    endfunction

    // Value read by a CSR instruction; fuzzy reads return a window instead
    function void csr_read(int h, bit [11:0] a, longint at, output bit [63:0] v, output bit fuzzy,
                           output bit [63:0] lo, output bit [63:0] hi, output bit [63:0] mask);
      fuzzy = 0;
      lo = 0;
      hi = 0;
      mask = '1;
      v = 0;
      case (a)
        CSR_FFLAGS: v = {59'd0, arch[h].fflags};
        CSR_FRM: v = {61'd0, arch[h].frm};
        CSR_FCSR: v = {56'd0, arch[h].frm, arch[h].fflags};
        CSR_CYCLE, CSR_MCYCLE: begin
          fuzzy = 1;
          lo = arch[h].mcycle_known ? arch[h].mcycle_val + 64'(at - arch[h].mcycle_at) - 4 : 64'd0;
          hi = arch[h].mcycle_known ? arch[h].mcycle_val + 64'(at - arch[h].mcycle_at) + 4 : '1;
        end
        CSR_TIME: begin
          fuzzy = 1;
          lo = mtime_hist.exists(at - 4) ? mtime_hist[at-4] : 0;
          hi = mtime_hist.exists(at) ? mtime_hist[at] : '1;
        end
        CSR_INSTRET, CSR_MINSTRET: v = arch[h].minstret;
        CSR_MSTATUS: v = mstatus_of(h);
        CSR_MISA: v = 64'h8000_0000_0014_112D;
        CSR_MEDELEG: v = {48'd0, arch[h].medeleg};
        CSR_MIDELEG: v = {52'd0, arch[h].mideleg};
        CSR_MIE: v = {52'd0, arch[h].mie_r};
        CSR_MTVEC: v = arch[h].mtvec;
        CSR_MCOUNTEREN: v = {32'd0, arch[h].mcounteren};
        CSR_MSCRATCH: v = arch[h].mscratch;
        CSR_MEPC: v = arch[h].mepc;
        CSR_MCAUSE: v = arch[h].mcause;
        CSR_MTVAL: v = arch[h].mtval;
        CSR_MIP: begin
          v = {52'd0, arch[h].mip_sw};
          mask = ~64'h0A88;
        end
        CSR_MHARTID: v = 64'h0000_0012_3400_0000 + 64'(h);
        CSR_SSTATUS: v = sstatus_of(h);
        CSR_SIE: v = {52'd0, arch[h].mie_r & arch[h].mideleg};
        CSR_STVEC: v = arch[h].stvec;
        CSR_SCOUNTEREN: v = {32'd0, arch[h].scounteren};
        CSR_SSCRATCH: v = arch[h].sscratch;
        CSR_SEPC: v = arch[h].sepc;
        CSR_SCAUSE: v = arch[h].scause;
        CSR_STVAL: v = arch[h].stval;
        CSR_SIP: begin
          v = {52'd0, arch[h].mip_sw & arch[h].mideleg};
          mask = ~64'h0200;
        end
        CSR_SATP: v = arch[h].satp;
        12'h320: v = {61'd0, arch[h].inhibit};
        default: v = (pmp_index(a) >= 0) ? arch[h].pmp[pmp_index(a)] : 64'd0;
      endcase
    endfunction

    // ---------------------------------------------------------------- register maps
    function void maps_reset();
      free_regs[0].delete();
      free_regs[1].delete();
      for (int f = 0; f < 2; f++) begin
        for (int p = 0; p < 256; p++) rf[f][p] = 0;
        for (int h = 0; h < NH; h++) for (int p = 0; p < 256; p++) owned[h][f][p] = 0;
      end
      for (int h = 0; h < NH; h++) begin
        for (int r = 0; r < 32; r++) begin
          spec_map[h][0][r] = h * 32 + r;
          spec_map[h][1][r] = h * 32 + r;
          cmt_map[h][0][r] = h * 32 + r;
          cmt_map[h][1][r] = h * 32 + r;
          owned[h][0][h*32+r] = 1;
          owned[h][1][h*32+r] = 1;
        end
      end
      for (int p = NH * 32; p < PREG_INT_N; p++) free_regs[0].push_back(p);
      for (int p = NH * 32; p < PREG_FP_N; p++) free_regs[1].push_back(p);
      lq_free.delete();
      sq_free.delete();
      for (int i = 0; i < LQ_N; i++) lq_free.push_back(i);
      for (int i = 0; i < SQ_N; i++) sq_free.push_back(i);
    endfunction

    function bit held_by(int h, int f, int p, bit use_ckpt);
      for (int r = 0; r < 32; r++) begin
        if (use_ckpt ? (ckpt_map[h][f][r] == p) : (cmt_map[h][f][r] == p)) return 1;
      end
      return 0;
    endfunction

    function void free_reg(int h, int f, int p);
      if (!owned[h][f][p]) return;
      owned[h][f][p] = 0;
      free_regs[f].push_back(p);
    endfunction

    // Rebuild the speculative map from the committed map and the surviving instructions
    function void rebuild_spec(int h);
      for (int f = 0; f < 2; f++) for (int r = 0; r < 32; r++) spec_map[h][f][r] = cmt_map[h][f][r];
      foreach (infl[h][i]) begin
        ins_t x = db[infl[h][i]];
        if (x.rd_we) spec_map[h][x.rd_fp][x.rd] = x.pdst;
      end
    endfunction

    // Drop an instruction that a kill removed
    function void drop(int uid);
      ins_t x = db[uid];
      if (x.perf && !x.committed)
        fail($sformatf("uid %0d performed its I/O or atomic access and was killed", uid));
      if (x.rd_we) free_reg(x.hart, x.rd_fp, x.pdst);
      if (x.lq) lq_free.push_back(x.lq_idx);
      if (x.sq) sq_free.push_back(x.sq_idx);
      if (slot_uid[rob_id(x.row, x.slot)] == uid) slot_uid[rob_id(x.row, x.slot)] = -1;
      if (hold_uid[x.hart] == uid) begin
        hold_uid[x.hart] = -1;
        hold_req[x.hart] = 0;
      end
      db.delete(uid);
    endfunction

    // ---------------------------------------------------------------- instruction generation
    function bit [31:0] csr_insn(bit [11:0] a, bit [2:0] f3, bit [4:0] src, bit [4:0] rd);
      return {a, src, f3, rd, 7'b1110011};
    endfunction

    function bit [11:0] pick_csr(int h);
      int roll = rnd(100);
      if (roll < 8) return CSR_MSCRATCH;
      if (roll < 14) return CSR_MSTATUS;
      if (roll < 20) return CSR_MIE;
      if (roll < 25) return CSR_MIP;
      if (roll < 30) return CSR_MTVEC;
      if (roll < 34) return CSR_MEPC;
      if (roll < 37) return CSR_MCAUSE;
      if (roll < 40) return CSR_MTVAL;
      if (roll < 44) return CSR_FFLAGS;
      if (roll < 48) return CSR_FRM;
      if (roll < 51) return CSR_FCSR;
      if (roll < 54) return CSR_MINSTRET;
      if (roll < 57) return CSR_INSTRET;
      if (roll < 60) return CSR_MCYCLE;
      if (roll < 62) return CSR_CYCLE;
      if (roll < 64) return CSR_TIME;
      if (roll < 67) return CSR_MIDELEG;
      if (roll < 70) return CSR_MEDELEG;
      if (roll < 72) return CSR_MCOUNTEREN;
      if (roll < 75) return CSR_MHARTID;
      if (roll < 77) return CSR_MISA;
      if (roll < 79) return CSR_MVENDORID;
      if (roll < 81) return 12'hC05;
      if (roll < 83) return 12'hB07;
      if (roll < 85) return 12'h325;
      if (roll < 88) return CSR_SATP;
      if (roll < 91) return CSR_SSTATUS;
      if (roll < 92) return (rnd(2) == 0) ? CSR_PMPCFG0 : CSR_PMPCFG2;
      if (roll < 93) return CSR_PMPADDR0 + 12'(rnd(16));
      if (roll < 94) begin
        case (rnd(7))
          0: return 12'h7C0;
          1: return 12'h3A1;
          2: return 12'h3A4;
          3: return 12'h3C0 + 12'(rnd(48));
          4: return 12'h320;
          5: return (rnd(2) == 0) ? 12'h10A : 12'hF15;
          default: return 12'h3A0 + 12'(rnd(16));
        endcase
      end
      if (roll < 95) return CSR_MENVCFG;
      if (roll < 96) return (rnd(2) == 0) ? CSR_SIE : CSR_SIP;
      if (roll < 97) return (rnd(2) == 0) ? CSR_STVEC : CSR_SEPC;
      if (roll < 98) return (rnd(2) == 0) ? CSR_SCAUSE : CSR_STVAL;
      if (roll < 99) return (rnd(2) == 0) ? CSR_SSCRATCH : CSR_SCOUNTEREN;
      return 12'h321;
    endfunction

    // Operand of a CSR write, shaped for the CSR
    function bit [63:0] csr_operand(bit [11:0] a);
      bit [63:0] v = rnd64();
      case (a)
        CSR_MSTATUS: begin
          v = 0;
          v[3] = chance(p_mie);
          v[7] = chance(p_mie);
          v[14:13] = chance(p_fson) ? 2'd3 : 2'(rnd(3));
          v[12:11] = 2'(rnd(4));
          v[1] = rnd(2);
          v[5] = rnd(2);
          v[8] = rnd(2);
          v[17] = chance(200);
          v[18] = rnd(2);
          v[19] = rnd(2);
          v[20] = chance(200);
          v[21] = chance(200);
          v[22] = chance(200);
        end
        CSR_SSTATUS: begin
          v = rnd64() & 64'h000C_0122;
          v[14:13] = chance(p_fson) ? 2'd3 : 2'(rnd(3));
        end
        CSR_SATP: begin
          case (rnd(3))
            0: v[63:60] = 4'd0;
            1: v[63:60] = 4'd8;
            default: ;
          endcase
        end
        CSR_MEDELEG: v = chance(300) ? 64'(rnd(65536)) : 0;
        12'h320: v = 0;
        CSR_MCOUNTEREN: v = chance(500) ? 64'hFFFF_FFFF : 64'(rnd(8));
        CSR_STVEC: v = {rnd64()} & 64'h0000_00FF_FFFF_FFFF | 64'h80_0000_0000;
        CSR_SIE: v = 64'(rnd(4096));
        CSR_MIE: v = 64'h888 | (64'(rnd(4096)) & 64'hAAA);
        CSR_MIP: v = chance(p_mipsw) ? 64'(rnd(4096)) : 64'h0;
        CSR_MTVEC: v = {rnd64()} & 64'h0000_00FF_FFFF_FFFF | 64'h80_0000_0000;
        CSR_FRM: v = 64'(rnd(8));
        CSR_FCSR: v = 64'(rnd(256));
        CSR_FFLAGS: v = 64'(rnd(32));
        CSR_MIDELEG: v = chance(300) ? 64'(rnd(4096)) : 0;
        CSR_MCYCLE: v = 64'(rnd(1 << 20));
        default: ;
      endcase
      return v;
    endfunction

    // Scripts of each hart
    script_t script[NH][$];
    bit quiet[NH];
    longint quiet_since[NH];

    function void push_csr(int h, bit [11:0] a, bit [2:0] f3, bit [63:0] v);
      script_t e = '{kind: K_CSR, csr: a, f3: f3, val: v, tag: 0};
      script[h].push_back(e);
    endfunction

    function void push_kind(int h, int k);
      script_t e = '{kind: k, csr: 0, f3: 0, val: 0, tag: 0};
      script[h].push_back(e);
    endfunction

    function void prologue(int h);
      script[h].delete();
      quiet[h] = 0;
      scene_flush[h] = 0;
      stall_scene[h] = 0;
      stall_irq[h] = 0;
      stall_until[h] = 0;
      hold_delay[h] = 0;
      push_csr(h, CSR_MIE, 3'b010, 64'h888 | (64'(rnd(4096)) & 64'hAAA));
      push_csr(h, CSR_MSTATUS, 3'b010, 64'h6000);
      push_csr(h, CSR_MTVEC, 3'b001, csr_operand(CSR_MTVEC));
    endfunction

    // Delegate some traps, drop to S or U mode with MRET, work there, then try SRET and ECALL
    function void mode_scene(int h);
      push_csr(h, CSR_MEDELEG, 3'b001, chance(900) ? 64'h0304 | (64'hB3FF & rnd64()) : 64'h0);
      push_csr(h, CSR_MIDELEG, 3'b001, chance(500) ? 64'h222 : 64'h0);
      push_csr(h, CSR_STVEC, 3'b001, csr_operand(CSR_STVEC));
      push_csr(h, CSR_MCOUNTEREN, 3'b001, 64'(rnd(8)));
      push_csr(h, CSR_SCOUNTEREN, 3'b001, 64'(rnd(8)));
      push_csr(h, CSR_MSTATUS, 3'b011, 64'h1800);
      if (chance(500)) push_csr(h, CSR_MSTATUS, 3'b010, 64'h0800);
      push_kind(h, K_MRET);
      push_kind(h, K_ALU);
      begin
        bit [11:0] a = pick_csr(h);
        push_csr(h, a, 3'(1 + rnd(3)), csr_operand(a));
      end
      push_csr(h, 12'hC00 + 12'(rnd(4)), 3'b010, 64'h0);
      push_kind(h, K_ALU);
      push_kind(h, chance(500) ? K_SRET : K_ECALL);
      push_kind(h, K_ALU);
    endfunction

    // An I/O load or atomic with interrupts enabled, then more work
    function void hold_scene(int h);
      quiet[h] = 1;
      push_csr(h, CSR_MIP, 3'b001, 64'h0);
      push_csr(h, CSR_MSTATUS, 3'b010, 64'h6088);
      push_csr(h, CSR_MIE, 3'b010, 64'h888);
      push_kind(h, K_ALU);
      push_kind(h, chance(500) ? K_IOLD : K_AMO);
      push_kind(h, K_ALU);
      push_kind(h, K_ALU);
    endfunction

    // Interrupts on, some work, then the front end stalls and an interrupt finds the hart empty
    function void empty_scene(int h);
      quiet[h] = 1;
      push_csr(h, CSR_MIP, 3'b001, 64'h0);
      push_csr(h, CSR_MSTATUS, 3'b010, 64'h6088);
      script[h][$].tag = TAG_SCENE_CSR;
      scene_flush[h]   = 1;
      if (debug) $display("%s %0d: empty scene h%0d", name, cyc, h);
    endfunction

    // Interrupts on, then a fence whose cache or TLB step meets an interrupt line
    function void fence_scene(int h);
      quiet[h] = 1;
      push_csr(h, CSR_MIP, 3'b001, 64'h0);
      push_csr(h, CSR_MSTATUS, 3'b010, 64'h6088);
      push_csr(h, CSR_MIE, 3'b010, 64'h888);
      push_kind(h, chance(500) ? K_FENCEI : K_SFENCE);
      push_kind(h, K_ALU);
    endfunction

    // FP instructions with the FP state off, then on again
    function void fs_scene(int h);
      push_csr(h, CSR_MSTATUS, 3'b011, 64'h6000);
      push_kind(h, K_FP);
      push_kind(h, K_FPLD);
      push_csr(h, CSR_FFLAGS, 3'b010, 64'h0);
      push_csr(h, CSR_MSTATUS, 3'b010, 64'h6000);
      push_kind(h, K_FP);
    endfunction

    // Build one instruction of hart h at the generator's PC
    function int gen_ins(int h);
      ins_t x;
      int roll;
      int kroll;
      bit scripted;
      script_t sc;
      x = '{default: 0};
      x.uid = uid_next++;
      x.hart = h;
      x.wrong = gen_wrong[h];
      x.pc = gen_wrong[h] ? gen_wrong_pc[h] : gen_pc[h];
      x.rvc = chance(300) || ((script[h].size() != 0) && chance(500));
      x.insn = x.rvc ? {16'd0, 16'(rnd64()) | 16'h0001} : 32'(rnd64()) | 32'h3;
      x.row = -1;
      x.slot = -1;
      x.ra = ra_on[h];

      kroll = rnd(1000);
      scripted = (script[h].size() != 0) && !gen_wrong[h] && !ra_on[h];
      if (!gen_wrong[h] && x.pc == gen_fault_pc[h]) begin
        x.kind = K_FETCHF;
        gen_fault_pc[h] = '1;
      end else if (scripted) begin
        sc = script[h].pop_front();
        x.kind = sc.kind;
        x.scripted = 1;
        x.sc = sc;
      end else if (kroll < p_csr) x.kind = K_CSR;
      else if (kroll < p_csr + p_sys) begin
        case (rnd(
            9
        ))
          0: x.kind = K_ECALL;
          1: x.kind = K_EBREAK;
          2: x.kind = K_MRET;
          3: x.kind = K_SRET;
          4: x.kind = chance(500) ? K_WFI : K_FENCE;
          5: x.kind = K_FENCE;
          6: x.kind = K_FENCEI;
          7: x.kind = K_SFENCE;
          default: x.kind = K_MRET;
        endcase
      end else if (kroll < p_csr + p_sys + p_exc) x.kind = chance(500) ? K_ILL : K_FETCHF;
      else if (kroll < p_csr + p_sys + p_exc + p_io) x.kind = chance(500) ? K_IOLD : K_AMO;
      else if (kroll < p_csr + p_sys + p_exc + p_io + p_fp) begin
        roll   = rnd(3);
        x.kind = roll == 0 ? K_FP : (roll == 1 ? K_FPLD : K_FPST);
      end else begin
        roll = rnd(100);
        if (roll < 40) x.kind = K_ALU;
        else if (roll < 62) x.kind = K_BR;
        else if (roll < 84) x.kind = K_LOAD;
        else x.kind = K_STORE;
      end

      // Compressed encodings only where they exist
      if (x.kind == K_CSR || x.kind == K_MRET || x.kind == K_SRET || x.kind == K_WFI ||
          x.kind == K_ECALL || x.kind == K_FENCE || x.kind == K_FENCEI || x.kind == K_SFENCE ||
          x.kind == K_AMO || x.kind == K_IOLD) begin
        x.rvc = 0;
      end
      if (x.rvc) x.insn = {16'd0, x.insn[15:0]};
      else x.insn[1:0] = 2'b11;

      x.rd = 5'(rnd(32));
      x.value = rnd64();
      case (x.kind)
        K_ALU: begin
          x.fu = rnd(4) == 0 ? FU_MUL : FU_ALU;
          x.rd_we = x.rd != 0;
        end
        K_BR: begin
          x.fu = FU_BRU;
          roll = rnd(10);
          x.op = roll < 6 ? OP_BR_EQ : (roll < 8 ? OP_BR_JAL : OP_BR_JALR);
          x.call = (x.op != OP_BR_EQ) && chance(300);
          x.ret = (x.op == OP_BR_JALR) && !x.call && chance(400);
          x.rd = (x.op == OP_BR_EQ) ? 5'd0 : (x.call ? 5'd1 : x.rd);
          x.rd_we = x.rd != 0;
          x.taken = (x.op != OP_BR_EQ) || chance(500);
          x.target = {rnd64()} & 41'h0FF_FFFF_FFFE;
          x.address = sext(x.target);
          x.bpq = 6'(rnd(64));
          x.mispredict = !x.wrong && !gen_wrong[h] && chance(p_mispred);
          // A jump to an address that no PC can hold; the next instruction faults there
          if (x.op == OP_BR_JALR && !x.wrong && !gen_wrong[h] && !ra_on[h] && chance(p_wide)) begin
            x.address = {25'h0AB_CDEF ^ 25'(rnd(1 << 20)), 38'(rnd64()), 1'b0};
            x.address[63] = 1'b0;
            x.address[40] = 1'b1;
            x.target = to_pc(x.address);
            gen_fault_pc[h] = x.target;
          end
        end
        K_LOAD, K_IOLD: begin
          x.fu = FU_LOAD;
          x.op = 5'(rnd(8));
          x.rd_we = x.rd != 0;
          x.lq = 1;
        end
        K_FPLD: begin
          x.fu = FU_LOAD;
          x.op = 5'(2 + rnd(2));
          x.rd_fp = 1;
          x.rd_we = 1;
          x.lq = 1;
        end
        K_STORE, K_FPST: begin
          x.fu = FU_STORE;
          x.op = 5'(rnd(4));
          x.sq = 1;
          x.rd = 0;
          x.st_perf = 1;
        end
        K_AMO: begin
          x.fu = FU_AMO;
          x.op = 5'(rnd(11));
          x.rd_we = x.rd != 0;
          x.lq = 1;
          x.sq = 1;
          x.st_perf = (x.op != OP_AMO_LR) && ((x.op != OP_AMO_SC) || chance(600));
        end
        K_FP: begin
          x.fu = rnd(6) == 0 ? FU_FDIV : FU_FPU;
          x.op = x.fu == FU_FDIV ? 5'(rnd(2)) : 5'(rnd(21));
          x.rm = chance(400) ? RM_DYN : 3'(rnd(5));
          if (x.fu == FU_FPU && (x.op >= OP_FP_SGNJ && x.op <= OP_FP_MV_F_X)) x.rm = 0;
          x.rd_fp = !(x.fu == FU_FPU && (x.op == OP_FP_EQ || x.op == OP_FP_LT || x.op == OP_FP_LE ||
                                         x.op == OP_FP_CLASS || x.op == OP_FP_MV_X_F));
          x.rd_we = x.rd_fp || x.rd != 0;
          x.fflags = chance(300) ? 5'(rnd(32)) : 5'd0;
        end
        K_CSR: begin
          bit [11:0] a = pick_csr(h);
          bit [ 2:0] f3 = 3'(1 + rnd(3)) | (chance(300) ? 3'b100 : 3'b000);
          bit [ 4:0] src = chance(250) ? 5'd0 : 5'(1 + rnd(31));
          x.fu = FU_CSR;
          x.op = 5'(f3[1:0]);
          x.rd = chance(200) ? 5'd0 : x.rd;
          x.rd_we = x.rd != 0;
          x.insn = csr_insn(a, f3, src, x.rd);
          x.rs1 = csr_operand(a);
          // Keep the machine interrupt enables, so that WFI can wake
          if (a == CSR_MIE) begin
            f3 = chance(500) ? 3'b010 : 3'b001;
            src = 5'd7;
            x.insn = csr_insn(a, f3, src, x.rd);
            x.op = 5'(f3[1:0]);
          end
          if (a == CSR_MSTATUS && f3[1:0] == 2'b11 && chance(p_mie)) x.rs1 = x.rs1 & ~64'h88;
          if (scripted) begin
            a = sc.csr;
            f3 = sc.f3;
            x.rs1 = sc.val;
            // A set or clear of nothing is a plain read
            x.insn = csr_insn(a, f3, (f3[1:0] != 2'b01 && sc.val == 0) ? 5'd0 : 5'd6, x.rd);
            x.op = 5'(f3[1:0]);
          end
        end
        K_ECALL: begin
          x.fu   = FU_SYS;
          x.op   = OP_SYS_ECALL;
          x.insn = 32'h0000_0073;
          x.rd   = 0;
        end
        K_EBREAK: begin
          x.fu   = FU_SYS;
          x.op   = OP_SYS_EBREAK;
          x.insn = x.rvc ? 32'h0000_9002 : 32'h0010_0073;
          x.rd   = 0;
        end
        K_MRET: begin
          x.fu   = FU_SYS;
          x.op   = OP_SYS_MRET;
          x.insn = 32'h3020_0073;
          x.rd   = 0;
        end
        K_SRET: begin
          x.fu   = FU_SYS;
          x.op   = OP_SYS_SRET;
          x.insn = 32'h1020_0073;
          x.rd   = 0;
        end
        K_WFI: begin
          x.fu   = FU_SYS;
          x.op   = OP_SYS_WFI;
          x.insn = 32'h1050_0073;
          x.rd   = 0;
        end
        K_FENCE: begin
          x.fu   = FU_SYS;
          x.op   = OP_SYS_FENCE;
          x.insn = 32'h0ff0_000f;
          x.rd   = 0;
        end
        K_FENCEI: begin
          x.fu   = FU_SYS;
          x.op   = OP_SYS_FENCE_I;
          x.insn = 32'h0000_100f;
          x.rd   = 0;
        end
        K_SFENCE: begin
          bit [4:0] r1 = chance(300) ? 5'd0 : 5'(1 + rnd(31));
          bit [4:0] r2 = chance(300) ? 5'd0 : 5'(1 + rnd(31));
          x.fu   = FU_SYS;
          x.op   = OP_SYS_SFENCE_VMA;
          x.insn = {7'b0001001, r2, r1, 3'b000, 5'd0, 7'b1110011};
          x.rd   = 0;
          x.rs1  = rnd64();
          x.rs2  = rnd64();
        end
        K_ILL: begin
          x.fu = FU_NONE;
          x.exc = 1;
          x.cause = CAUSE_ILLEGAL;
          x.rd = 0;
        end
        K_FETCHF: begin
          x.fu = FU_NONE;
          x.exc = 1;
          x.cause = (chance(500) || x.pc[40:39] == 2'b10) ? CAUSE_INSN_ACCESS :
              (side_rnd64() % 10 < 3) ? CAUSE_LOAD_ECC : CAUSE_INSN_PAGE;
          x.rd = 0;
          // The front end puts the offset of the faulting half in the instruction field
          x.insn = chance(300) ? 32'd2 : 32'd0;
        end
        default: ;
      endcase
      if (!x.rd_we) x.rd = (x.kind == K_FP && x.rd_fp) ? x.rd : x.rd;

      // Unit exceptions, replays and store data
      if (is_mem(x.kind) && x.kind != K_IOLD && !scripted && chance(p_mexc)) begin
        int causes[9] = '{4, 5, 6, 7, 13, 15, 24, 24, 24};
        x.exc   = 1;
        x.cause = causes[rnd(9)];
        x.tval  = rnd64();
        x.line  = rnd64();
      end
      if ((x.kind == K_LOAD || x.kind == K_FPLD) && !x.exc && !scripted && chance(20)) x.replay = 1;
      if (x.kind == K_FP && !scripted && chance(5)) begin
        x.exc   = 1;
        x.cause = CAUSE_ILLEGAL;
      end
      if (x.st_perf) begin
        x.st_addr = rnd64();
        x.st_mask = 8'(rnd(255) + 1);
        x.st_data = rnd64();
      end

      // Latency: most short, some long misses
      x.cmp_at = cyc + 1 + rnd(12);
      if ((x.kind == K_LOAD || x.kind == K_FPLD) && chance(p_long)) x.cmp_at = cyc + 40 + rnd(260);
      if (x.kind == K_FP || x.kind == K_ALU && x.fu == FU_MUL) x.cmp_at = cyc + 3 + rnd(20);

      // Next PC in program order
      x.next_pc = x.pc + (x.rvc ? 41'd2 : 41'd4);
      if (x.kind == K_BR && x.taken) x.next_pc = x.target;
      if (x.wrong) begin
        gen_wrong_pc[h] = x.next_pc;
      end else if (x.mispredict) begin
        gen_wrong[h] = 1;
        gen_wrong_pc[h] = x.taken ? x.pc + (x.rvc ? 41'd2 : 41'd4) : x.target;
        gen_pc[h] = x.next_pc;
      end else begin
        gen_pc[h] = x.next_pc;
      end

      db[x.uid] = x;
      return x.uid;
    endfunction

    // Decoded micro-op of an instruction
    function bit [DU_W-1:0] uop_of(ins_t x);
      bit [DU_W-1:0] u = '0;
      u[DU_FU_LSB+:DU_FU_W] = x.fu;
      u[DU_OP_LSB+:DU_OP_W] = x.op;
      u[DU_RM_LSB+:DU_RM_W] = x.rm;
      u[DU_RD_LSB+:AREG_W] = x.rd_we ? x.rd : 5'd0;
      u[DU_RD_WE_BIT] = x.rd_we;
      u[DU_RD_FP_BIT] = x.rd_fp;
      u[DU_RS2_FP_BIT] = (x.kind == K_FPST);
      u[DU_RVC_BIT] = x.rvc;
      u[DU_PC_LSB+:PC_W] = x.pc;
      u[DU_INSN_LSB+:INSN_W] = x.insn;
      u[DU_EXC_BIT] = (x.kind == K_ILL || x.kind == K_FETCHF);
      u[DU_CAUSE_LSB+:CAUSE_W] = (x.kind == K_ILL || x.kind == K_FETCHF) ? 6'(x.cause) : 6'd0;
      u[DU_BPQ_LSB+:BPQ_IDX_W] = x.bpq;
      u[DU_CALL_BIT] = x.call;
      u[DU_RET_BIT] = x.ret;
      return u;
    endfunction

    // ---------------------------------------------------------------- stimulus state per cycle
    bit [NH-1:0] flushed_now;
    bit [NH-1:0] wfi_flush_now;
    bit [NH-1:0] mispred_now;
    bit [3:0] ex_busy;
    bit [1:0] mem_busy;
    bit fp_busy;
    bit res_busy;

    function void drive_idle();
      ds_rob_alloc_i = 0;
      ds_hart_i = 0;
      ds_rob_row_i = 0;
      ds_valid_i = 0;
      ds_uop_i = '0;
      ds_pdst_we_i = 0;
      ds_pdst_i = '0;
      ds_pdst_old_i = '0;
      ds_done_i = 0;
      ds_inv_i = 0;
      ds_lq_i = 0;
      ds_lq_idx_i = '0;
      ds_sq_i = 0;
      ds_sq_idx_i = '0;
      ex_cmp_valid_i = 0;
      ex_cmp_hart_i = '0;
      ex_cmp_rob_id_i = '0;
      mem_cmp_valid_i = 0;
      mem_cmp_hart_i = '0;
      mem_cmp_rob_id_i = '0;
      mem_cmp_exc_i = 0;
      mem_cmp_cause_i = '0;
      mem_cmp_tval_i = '0;
      mem_cmp_line_i = '0;
      for (int h = 0; h < NH; h++)
        fetch_fault_line_i[h*LINE_ADDR_W+:LINE_ADDR_W] = fetch_line[h][LINE_ADDR_W-1:0];
      mem_cmp_inv_i = 0;
      mem_cmp_replay_i = 0;
      fp_cmp_valid_i = 0;
      fp_cmp_hart_i = '0;
      fp_cmp_rob_id_i = '0;
      fp_cmp_exc_i = 0;
      fp_cmp_fflags_i = '0;
      iq_inv_valid_i = 0;
      iq_inv_hart_i = '0;
      iq_inv_rob_id_i = '0;
      fq_inv_valid_i = 0;
      fq_inv_hart_i = '0;
      fq_inv_rob_id_i = '0;
      hx_valid_i = 0;
      hx_hart_i = '0;
      hx_rob_id_i = '0;
      hx_rd_we_i = 0;
      hx_prd_i = '0;
      hx_rs1_i = '0;
      hx_rs2_i = '0;
      brk_valid_i = 0;
      brk_mispredict_i = 0;
      res_hart_i = '0;
      res_rob_id_i = '0;
      res_taken_i = 0;
      res_address_i = '0;
    endfunction

    // ---------------------------------------------------------------- commit lanes (C2)
    function void check_lanes();
      int per_hart[NH];
      int first_hart;
      bit mixed;
      int lane_hart_seen;
      int br_seen;
      ins_t br_rec;
      longint dec = cyc - 2;
      for (int h = 0; h < NH; h++) per_hart[h] = 0;
      first_hart = -1;
      mixed = 0;
      lane_hart_seen = -1;
      br_seen = -1;
      for (int j = 0; j < LN; j++) begin
        int   h;
        int   uid;
        ins_t x;
        bit   ra_lane;
        if (!cm_valid_o[j]) continue;
        h = int'(cm_hart_o[j*HART_W+:HART_W]);
        if (h >= NH) begin
          fail("commit lane of a hart that does not exist");
          continue;
        end
        if (first_hart < 0) first_hart = h;
        if (lane_hart_seen >= 0 && lane_hart_seen != h) begin
          if (mixed) fail("commit lanes of one hart are not contiguous");
          mixed = 1;
        end
        lane_hart_seen = h;
        per_hart[h]++;
        if (infl[h].size() == 0) begin
          fail($sformatf("hart %0d commits lane %0d with nothing in flight", h, j));
          continue;
        end
        uid = infl[h].pop_front();
        x   = db[uid];
        if (debug)
          $display("%s %0d: cm lane %0d h%0d uid %0d ra %0d", name, cyc, j, h, uid, cm_ra_o[j]);
        ra_lane = ra_hist.exists(dec) ? ra_hist[dec][h] : 0;
        if (cm_ra_o[j] != ra_lane)
          fail($sformatf("uid %0d commit lane runahead flag %0d", uid, cm_ra_o[j]));
        if (x.wrong && !cm_ra_o[j]) fail($sformatf("uid %0d on a wrong path committed", uid));
        if (!x.completed && !x.ds_done && !x.exc && !traps_at_ds(h, x))
          fail($sformatf("uid %0d committed before it completed", uid));
        if (!cm_ra_o[j] && (x.replay || x.inv))
          fail($sformatf("uid %0d committed with a replay or INV mark", uid));
        if (!cm_ra_o[j] && x.exc)
          fail($sformatf("uid %0d committed although it has an exception", uid));
        if (!cm_ra_o[j] && traps_at_ds(h, x))
          fail($sformatf("uid %0d committed a trapping system instruction", uid));
        if (cm_pdst_we_o[j] != x.rd_we)
          fail($sformatf("uid %0d pdst_we %0d", uid, cm_pdst_we_o[j]));
        if (x.rd_we) begin
          if (cm_fp_o[j] != x.rd_fp || cm_rd_o[j*AREG_W+:AREG_W] != x.rd ||
              int'(cm_pdst_o[j*PREG_W+:PREG_W]) != x.pdst || int'(cm_pdst_old_o[j*PREG_W+:PREG_W]) != x.pold)
            fail($sformatf("uid %0d commit lane register fields", uid));
        end
        if (cm_lq_o[j] != x.lq || (x.lq && int'(cm_lq_idx_o[j*LQ_IDX_W+:LQ_IDX_W]) != x.lq_idx))
          fail($sformatf("uid %0d load queue commit", uid));
        if (cm_sq_o[j] != x.sq || (x.sq && int'(cm_sq_idx_o[j*SQ_IDX_W+:SQ_IDX_W]) != x.sq_idx))
          fail($sformatf("uid %0d store queue commit", uid));
        if (x.kind == K_BR) begin
          if (br_seen >= 0) fail("two branches committed in one cycle");
          br_seen = uid;
          br_rec  = x;
        end
        if (hold_uid[h] == uid) begin
          hold_uid[h] = -1;
          hold_req[h] = 0;
        end

        // Registers and queue entries leave
        x.committed = 1;
        if (cm_ra_o[j]) begin
          count[C_PSEUDO]++;
          if (x.rd_we) begin
            int old = cmt_map[h][x.rd_fp][x.rd];
            cmt_map[h][x.rd_fp][x.rd] = x.pdst;
            if (!held_by(h, x.rd_fp, old, 1)) free_reg(h, x.rd_fp, old);
          end
          if (x.lq) lq_free.push_back(x.lq_idx);
          if (x.sq) sq_free.push_back(x.sq_idx);
          if (slot_uid[rob_id(x.row, x.slot)] == uid) slot_uid[rob_id(x.row, x.slot)] = -1;
          db.delete(uid);
        end else begin
          ev_t e;
          count[C_COMMIT]++;
          if (x.rd_we) begin
            int old = cmt_map[h][x.rd_fp][x.rd];
            cmt_map[h][x.rd_fp][x.rd] = x.pdst;
            free_reg(h, x.rd_fp, old);
          end
          if (x.lq) lq_free.push_back(x.lq_idx);
          if (x.sq) sq_free_later.push_back(x.sq_idx);
          if (slot_uid[rob_id(x.row, x.slot)] == uid) slot_uid[rob_id(x.row, x.slot)] = -1;
          db[uid] = x;
          e = '{kind: EV_COMMIT, uid: uid, flushed: 0, flush_pc: 0, at: cyc, empty: 0};
          evq[h].push_back(e);
        end
      end

      // Caps, width and priority
      for (int h = 0; h < NH; h++) begin
        int cap = cap_hist.exists(dec) ? cap_hist[dec][h] : 4;
        if (cap == 0 || cap > 4) cap = 4;
        if (per_hart[h] > cap)
          fail($sformatf("hart %0d committed %0d over its cap %0d", h, per_hart[h], cap));
        if (per_hart[h] == cap && cap < 4) count[C_CAPPED]++;
      end
      if (mixed) begin
        count[C_BOTH]++;
        if (prio_ref < 0) begin
          prio_ref = (dec + longint'(first_hart)) & 1;
        end else if (first_hart != int'((dec + prio_ref) & 1)) begin
          fail($sformatf(
               "lanes start with hart %0d, the priority hart alternates every cycle", first_hart));
        end
      end

      // Predictor commit port
      if (cm_br_valid_o != (br_seen >= 0))
        fail("predictor commit port and committed branches differ");
      if (cm_br_valid_o && br_seen >= 0) begin
        bit [1:0] kind = br_rec.call ? 2'd2 : (br_rec.ret ? 2'd3 :
            ((br_rec.op == OP_BR_JAL || br_rec.op == OP_BR_JALR) ? 2'd1 : 2'd0));
        if (int'(cm_br_hart_o) != br_rec.hart || cm_br_bpq_o != br_rec.bpq || cm_br_kind_o != kind)
          fail($sformatf("uid %0d predictor commit fields", br_seen));
        if (cm_br_train_o != !(ra_hist.exists(dec) && ra_hist[dec][br_rec.hart]))
          fail($sformatf("uid %0d predictor training flag", br_seen));
        if (br_rec.resolved && (cm_br_taken_o != br_rec.taken || cm_br_target_o != br_rec.target))
          fail($sformatf("uid %0d predictor taken or target", br_seen));
      end
    endfunction

    // ---------------------------------------------------------------- flush (C2)
    function void handle_flush();
      int  h;
      int  cand;
      ev_t e;
      flushed_now = '0;
      wfi_flush_now = '0;
      if (!flush_valid_o) return;
      h = int'(flush_hart_o);
      flushed_now[h] = 1;
      cand = -1;
      if (debug)
        $display(
            "%s %0d: flush h%0d pc %0h ra %0d front %0d",
            name,
            cyc,
            h,
            flush_pc_o,
            flush_ra_exit_o,
            infl[h].size() != 0 ? infl[h][0] : -1
        );

      if (flush_ra_exit_o) begin
        if (!ra_on[h]) fail($sformatf("runahead exit flush of hart %0d outside runahead", h));
        else if (flush_pc_o != ra_pc[h])
          fail("runahead exit flush does not restart at the blocking load");
      end else if (ra_on[h]) begin
        fail($sformatf("hart %0d flushed in runahead for another reason", h));
      end

      // A serial instruction that committed in this cycle owns the flush
      if (!flush_ra_exit_o && evq[h].size() != 0 && evq[h][$].kind == EV_COMMIT && db.exists(
              evq[h][$].uid
          ) && is_serial(
              db[evq[h][$].uid].kind
          ) && !evq[h][$].flushed && last_cm[h] == cyc) begin
        evq[h][$].flushed  = 1;
        evq[h][$].flush_pc = flush_pc_o;
        wfi_flush_now[h] = (db[evq[h][$].uid].kind == K_WFI);
        // The empty scene: after its mstatus write, two plain instructions, then a stall
        if (db[evq[h][$].uid].scripted && db[evq[h][$].uid].sc.tag == TAG_SCENE_CSR) begin
          scene_flush[h] = 0;
          push_kind(h, K_ALU);
          push_kind(h, K_ALU);
          script[h][$].tag = TAG_SCENE_LAST;
          if (debug) $display("%s %0d: scene flush h%0d", name, cyc, h);
        end
      end else if (!flush_ra_exit_o) begin
        // A trap or replay ends a scene that waited for its own flush
        scene_flush[h] = 0;
        cand = (infl[h].size() != 0) ? infl[h][0] : -1;
        e = '{
            kind: EV_FLUSH,
            uid: cand,
            flushed: 1,
            flush_pc: flush_pc_o,
            at: cyc,
            empty: empty_hist.exists(cyc - 3) && empty_hist[cyc-3][h]
        };
        evq[h].push_back(e);
      end

      // Everything else of the hart leaves; the trap candidate stays for the trace
      while (infl[h].size() != 0) begin
        int uid = infl[h].pop_back();
        if (uid == cand) begin
          ins_t x = db[uid];
          if (x.perf && !x.exc)
            fail($sformatf("uid %0d performed its access and was flushed without its own trap", uid
                 ));
          x.perf = 0;
          x.committed = 1;
          db[uid] = x;
          if (x.rd_we) free_reg(h, x.rd_fp, x.pdst);
          if (x.lq) lq_free.push_back(x.lq_idx);
          if (x.sq) sq_free.push_back(x.sq_idx);
          if (slot_uid[rob_id(x.row, x.slot)] == uid) slot_uid[rob_id(x.row, x.slot)] = -1;
        end else begin
          // A killed scripted instruction is fetched again
          if (db.exists(uid) && db[uid].scripted && !db[uid].wrong)
            script[h].push_front(db[uid].sc);
          drop(uid);
        end
      end

      // Register maps return to the committed state
      if (flush_ra_exit_o) begin
        for (int f = 0; f < 2; f++)
        for (int r = 0; r < 32; r++) cmt_map[h][f][r] = ckpt_map[h][f][r];
        ra_on[h] = 0;
        ra_exit_req_i[h] = 0;
        count[C_RA]++;
      end
      for (int f = 0; f < 2; f++) begin
        for (int p = 0; p < 256; p++) begin
          if (owned[h][f][p] && !held_by(h, f, p, 0)) free_reg(h, f, p);
        end
      end
      rebuild_spec(h);
      gen_pc[h] = flush_pc_o;
      gen_wrong[h] = 0;
      hold_req[h] = 0;
      hold_uid[h] = -1;
      if (cand >= 0 && chance(p_handler) && script[h].size() == 0)
        push_csr(h, CSR_MSTATUS, 3'b010, 64'h6088);
    endfunction


    // ---------------------------------------------------------------- trace and model
    function void model_commit(int h, ins_t x, int j);
      bit [63:0] rd_exp;
      bit check_rd = 1;
      bit flush_exp = 0;
      bit [40:0] flush_pc = 0;
      bit wrote_instret = 0;
      bit wrote_cycle = 0;
      bit [2:0] inhibit_before = arch[h].inhibit;
      bit [63:0] mepc_before = arch[h].mepc;
      bit [63:0] sepc_before = arch[h].sepc;

      // Translation state seen by jc_mmu and jc_fe when the instruction committed
      if (!is_serial(x.kind) && xl_hist.exists(cyc - TRACE_LAG)) begin
        bit [63:0] xl_got = xl_hist[cyc-TRACE_LAG][h];
        bit [63:0] ppn_got = ppn_hist[cyc-TRACE_LAG][h];
        bit [63:0] xl_exp = xl_of(h);
        bit [63:0] ppn_exp = {20'd0, arch[h].satp[43:0]};
        if (xl_got != xl_exp || ppn_got != ppn_exp)
          fail($sformatf("uid %0d: translation state %0h %0h, expected %0h %0h", x.uid, xl_got,
                         ppn_got, xl_exp, ppn_exp));
      end

      if (x.kind == K_CSR) begin
        bit [11:0] a = x.insn[31:20];
        bit [2:0] f3 = x.insn[14:12];
        bit [4:0] src_f = x.insn[19:15];
        bit [63:0] src = f3[2] ? {59'd0, src_f} : x.rs1;
        bit writes = (f3[1:0] == 2'b01) || (src_f != 0);
        bit legal;
        bit fuzzy;
        bit [63:0] v, lo, hi, mask, base, nv;
        legal = csr_legal(h, a, writes);
        if (!legal) fail($sformatf("uid %0d: illegal CSR access 0x%03h committed", x.uid, a));
        count[C_CSR]++;
        csr_read(h, a, x.hx_at, v, fuzzy, lo, hi, mask);
        if (x.rd_we && trc_rd_we_o[j]) begin
          bit [63:0] got = trc_rd_data_o[j*XLEN+:XLEN];
          if (fuzzy) begin
            if (got < lo || got > hi)
              fail($sformatf(
                   "uid %0d: CSR 0x%03h read %0h outside [%0h, %0h]", x.uid, a, got, lo, hi));
          end else if ((got & mask) != (v & mask)) begin
            fail($sformatf("uid %0d: CSR 0x%03h read %0h, expected %0h", x.uid, a, got, v));
          end
        end
        check_rd = 0;
        base = (a == CSR_MIP) ? {52'd0, arch[h].mip_sw} : v;
        if (fuzzy) base = trc_rd_we_o[j] ? trc_rd_data_o[j*XLEN+:XLEN] : lo;
        case (f3[1:0])
          2'b10:   nv = base | src;
          2'b11:   nv = base & ~src;
          default: nv = src;
        endcase
        if (writes && legal) begin
          case (a)
            CSR_MSTATUS: begin
              arch[h].sie = nv[1];
              arch[h].mie = nv[3];
              arch[h].spie = nv[5];
              arch[h].mpie = nv[7];
              arch[h].spp = nv[8];
              if (nv[12:11] != 2'd2) arch[h].mpp = nv[12:11];
              arch[h].fs = nv[14:13];
              arch[h].mprv = nv[17];
              arch[h].sum = nv[18];
              arch[h].mxr = nv[19];
              arch[h].tvm = nv[20];
              arch[h].tw = nv[21];
              arch[h].tsr = nv[22];
              flush_exp = 1;
            end
            CSR_SSTATUS: begin
              arch[h].sie = nv[1];
              arch[h].spie = nv[5];
              arch[h].spp = nv[8];
              arch[h].fs = nv[14:13];
              arch[h].sum = nv[18];
              arch[h].mxr = nv[19];
              flush_exp = 1;
            end
            CSR_SIE: begin
              bit [11:0] m = arch[h].mideleg & 12'hAAA;
              arch[h].mie_r = (arch[h].mie_r & ~m) | (nv[11:0] & m);
            end
            CSR_SIP: if (arch[h].mideleg[1]) arch[h].mip_sw[1] = nv[1];
            CSR_STVEC: arch[h].stvec = nv & ~64'h2;
            CSR_SEPC: arch[h].sepc = nv & ~64'h1;
            CSR_SCAUSE: arch[h].scause = nv;
            CSR_STVAL: arch[h].stval = nv;
            CSR_SSCRATCH: arch[h].sscratch = nv;
            CSR_SCOUNTEREN: arch[h].scounteren = nv[31:0] & 32'h7;
            CSR_SATP: begin
              if (nv[63:60] == 4'd0 || nv[63:60] == 4'd8) arch[h].satp = nv;
              if (x.steps != 4'b1001)
                fail($sformatf("uid %0d: satp write committed after steps %04b", x.uid, x.steps));
              flush_exp = 1;
            end
            CSR_MEDELEG: arch[h].medeleg = nv[15:0] & 16'hB3FE;
            CSR_MIDELEG: arch[h].mideleg = nv[11:0] & 12'h222;
            CSR_MIE: arch[h].mie_r = nv[11:0] & 12'hAAA;
            CSR_MTVEC: arch[h].mtvec = nv & ~64'h2;
            CSR_MCOUNTEREN: arch[h].mcounteren = nv[31:0] & 32'h7;
            CSR_MSCRATCH: arch[h].mscratch = nv;
            CSR_MEPC: arch[h].mepc = nv & ~64'h1;
            CSR_MCAUSE: arch[h].mcause = nv;
            CSR_MTVAL: arch[h].mtval = nv;
            CSR_MIP: arch[h].mip_sw = nv[11:0] & 12'h222;
            CSR_FFLAGS: begin
              arch[h].fflags = nv[4:0];
              arch[h].fs = 3;
            end
            CSR_FRM: begin
              arch[h].frm = nv[2:0];
              arch[h].fs  = 3;
              flush_exp   = 1;
            end
            CSR_FCSR: begin
              arch[h].fflags = nv[4:0];
              arch[h].frm = nv[7:5];
              arch[h].fs = 3;
              flush_exp = 1;
            end
            CSR_MINSTRET: begin
              arch[h].minstret = nv;
              wrote_instret = 1;
            end
            CSR_MCYCLE: begin
              // A set or clear from an unseen counter value leaves the counter unknown
              arch[h].mcycle_known = (!fuzzy || (f3[1:0] == 2'b01) || trc_rd_we_o[j]) &&
                  !arch[h].inhibit[0];
              arch[h].mcycle_val = nv;
              arch[h].mcycle_at = cyc - TRACE_LAG;
              wrote_cycle = 1;
            end
            12'h320: begin
              arch[h].inhibit = nv[2:0] & 3'b101;
              // A stopped cycle counter is no longer followed
              if (arch[h].inhibit[0]) arch[h].mcycle_known = 0;
            end
            default: begin
              if (pmp_any(a)) flush_exp = 1;
              if (pmp_index(a) >= 0) begin
                arch[h].pmp[pmp_index(a)] = nv;
                flush_exp = 1;
                if (pmp_wq_addr[h].size() == 0) begin
                  fail($sformatf("uid %0d: PMP CSR 0x%03h committed without a PMP write", x.uid, a));
                end else begin
                  bit [11:0] wa = pmp_wq_addr[h].pop_front();
                  bit [63:0] wd = pmp_wq_data[h].pop_front();
                  if (wa != a || wd != nv)
                    fail($sformatf("uid %0d: PMP write %03h %0h, expected %03h %0h", x.uid, wa, wd,
                                   a, nv));
                end
              end
            end
          endcase
        end
        if (flush_exp) flush_pc = x.pc + 41'd4;
      end else if (x.kind == K_MRET) begin
        count[C_MRET]++;
        flush_exp = 1;
        flush_pc = to_pc(arch[h].mepc);
        arch[h].mie = arch[h].mpie;
        arch[h].mpie = 1;
        if (arch[h].mpp != 2'd3) begin
          count[C_MRET_LOW]++;
          arch[h].mprv = 0;
        end
        arch[h].priv = arch[h].mpp;
        arch[h].mpp = 2'd0;
      end else if (x.kind == K_SRET) begin
        count[C_SRET]++;
        flush_exp = 1;
        flush_pc = to_pc(arch[h].sepc);
        arch[h].sie = arch[h].spie;
        arch[h].spie = 1;
        arch[h].priv = {1'b0, arch[h].spp};
        arch[h].spp = 0;
        arch[h].mprv = 0;
      end else if (x.kind == K_WFI || x.kind == K_FENCE || x.kind == K_FENCEI || x.kind == K_SFENCE) begin
        bit [3:0] need = (x.kind == K_FENCE) ? 4'b0001 : (x.kind == K_FENCEI) ? 4'b0111 :
            (x.kind == K_SFENCE) ? 4'b1001 : 4'b0000;
        if (x.steps != need)
          fail($sformatf(
               "uid %0d: fence committed after steps %04b, expected %04b", x.uid, x.steps, need));
        flush_exp = 1;
        flush_pc  = x.pc + 41'd4;
        if (x.kind == K_WFI) count[C_WFI]++;
        else count[C_FENCE]++;
      end

      // Instructions that must have trapped instead
      if (uses_fp(x.kind) && arch[h].fs == 0)
        fail($sformatf("uid %0d: FP instruction committed with FS off", x.uid));
      if (x.kind == K_FP && x.rm == RM_DYN && arch[h].frm > 4)
        fail($sformatf("uid %0d: dynamic rounding committed with frm %0d", x.uid, arch[h].frm));

      // Trace fields
      if (trc_pc_o[j*XLEN+:XLEN] != sext(x.pc))
        fail($sformatf("uid %0d: trace pc %0h", x.uid, trc_pc_o[j*XLEN+:XLEN]));
      if (trc_insn_o[j*INSN_W+:INSN_W] != x.insn) fail($sformatf("uid %0d: trace insn", x.uid));
      if (trc_rd_we_o[j] != x.rd_we)
        fail($sformatf("uid %0d: trace rd_we %0d", x.uid, trc_rd_we_o[j]));
      if (x.rd_we && (trc_rd_fp_o[j] != x.rd_fp || trc_rd_o[j*AREG_W+:AREG_W] != x.rd))
        fail($sformatf("uid %0d: trace rd", x.uid));
      if (check_rd && x.rd_we && trc_rd_data_o[j*XLEN+:XLEN] != x.value)
        fail(
            $sformatf(
            "uid %0d: trace rd value %0h, expected %0h", x.uid, trc_rd_data_o[j*XLEN+:XLEN], x.value
            ));
      if (trc_st_valid_o[j] != x.st_perf)
        fail($sformatf("uid %0d: trace store valid %0d", x.uid, trc_st_valid_o[j]));
      if (x.st_perf) begin
        count[C_STORE]++;
        if (trc_st_addr_o[j*XLEN+:XLEN] != x.st_addr || trc_st_mask_o[j*8+:8] != x.st_mask ||
            trc_st_data_o[j*XLEN+:XLEN] != x.st_data)
          fail($sformatf("uid %0d: trace store fields", x.uid));
      end
      begin
        // Accrued flags after an FP instruction, zero after any other
        bit [4:0] flags_exp = uses_fp(x.kind) ? (arch[h].fflags | x.fflags) : 5'd0;
        if (trc_fflags_o[j*5+:5] != flags_exp)
          fail($sformatf("uid %0d: trace fflags %02h, expected %02h", x.uid, trc_fflags_o[j*5+:5], flags_exp));
        if (uses_fp(x.kind) && x.fflags != 0) count[C_TRACE_FFLAGS]++;
      end

      // State after the commit
      if (!wrote_instret && !inhibit_before[2]) arch[h].minstret++;
      if ((x.rd_we && x.rd_fp) || x.fflags != 0) arch[h].fs = 3;
      arch[h].fflags |= x.fflags;
      arch[h].next_pc = flush_exp ? flush_pc : x.next_pc;
      if (!flush_exp) arch[h].next_full = (x.kind == K_BR && x.taken) ? x.address : sext(x.next_pc);
      else if (x.kind == K_MRET) arch[h].next_full = mepc_before;
      else if (x.kind == K_SRET) arch[h].next_full = sepc_before;
      else arch[h].next_full = sext(flush_pc);
      arch[h].after_commit = !flush_exp;
      last_flush_exp = flush_exp;
      last_flush_pc = flush_pc;
    endfunction


    // Trap cause the model expects for an instruction at the head
    function void expect_trap(int h, ins_t x, output bit trap, output int cause,
                              output bit [63:0] tval);
      trap  = 1;
      tval  = 0;
      cause = 0;
      if (x.kind == K_ILL) begin
        cause = CAUSE_ILLEGAL;
        tval  = {32'd0, x.insn};
      end else if (x.kind == K_FETCHF) begin
        cause = x.cause;
        tval  = full_of(h, x.pc + 41'(x.insn[1] ? 2 : 0));
      end else if (x.kind == K_ECALL) begin
        cause = CAUSE_ECALL_U + int'(arch[h].priv);
      end else if (x.kind == K_EBREAK) begin
        cause = CAUSE_BREAKPOINT;
        tval  = sext(x.pc);
      end else if (x.kind == K_SRET || traps_at_ds(h, x)) begin
        cause = CAUSE_ILLEGAL;
        tval  = {32'd0, x.insn};
      end else if (x.replay) begin
        trap = 0;
      end else if (uses_fp(x.kind) && arch[h].fs == 0) begin
        cause = CAUSE_ILLEGAL;
        tval  = {32'd0, x.insn};
      end else if (x.kind == K_FP && x.rm == RM_DYN && arch[h].frm > 4) begin
        cause = CAUSE_ILLEGAL;
        tval  = {32'd0, x.insn};
      end else if (x.exc) begin
        cause = x.cause;
        tval  = (x.kind == K_FP) ? {32'd0, x.insn} : x.tval;
      end else if (x.kind == K_CSR) begin
        bit [11:0] a = x.insn[31:20];
        bit [2:0] f3 = x.insn[14:12];
        bit writes = (f3[1:0] == 2'b01) || (x.insn[19:15] != 0);
        bit legal = csr_legal(h, a, writes);
        trap  = !legal;
        cause = CAUSE_ILLEGAL;
        tval  = {32'd0, x.insn};
      end else begin
        trap = 0;
      end
    endfunction

    function bit [63:0] vector_full(int h, bit intr, int cause, bit to_s);
      bit [63:0] tvec = to_s ? arch[h].stvec : arch[h].mtvec;
      bit [63:0] base = tvec & ~64'h3;
      if (intr && tvec[0]) base = base + 64'(cause * 4);
      return base;
    endfunction

    function bit [40:0] vector_of(int h, bit intr, int cause, bit to_s);
      return to_pc(vector_full(h, intr, cause, to_s));
    endfunction

    // A trap below M mode goes to S mode when mideleg or medeleg delegates it
    function bit trap_to_s(int h, bit intr, int cause);
      if (arch[h].priv == 2'd3 || cause > 15) return 0;
      return intr ? arch[h].mideleg[cause] : arch[h].medeleg[cause];
    endfunction

    function void model_trap(int h, int j, ev_t e);
      bit intr = trc_intr_o[j];
      int cause = int'(trc_cause_o[j*CAUSE_W+:CAUSE_W]);
      bit [63:0] tval = trc_tval_o[j*XLEN+:XLEN];
      bit [40:0] pc;
      bit to_s;
      ins_t x;
      bit has_x = (e.uid >= 0) && db.exists(e.uid);
      if (has_x) x = db[e.uid];
      pc = arch[h].next_pc;
      if (trc_pc_o[j*XLEN+:XLEN] != full_of(h, pc))
        fail($sformatf("hart %0d: trap at pc %0h, expected the next pc %0h", h,
                       trc_pc_o[j*XLEN+:XLEN], full_of(h, pc)));
      if (has_x && x.pc != pc)
        fail($sformatf("hart %0d: trapping instruction uid %0d not at the next pc", h, e.uid));
      if (trc_rd_we_o[j] || trc_st_valid_o[j]) fail("trap slot writes a register or stores");
      if (intr) begin
        longint dec = cyc - TRACE_LAG;
        bit [3:0] lines = line_hist.exists(dec - 1) ? line_hist[dec-1][h] : 4'd0;
        bit [11:0] mip = arch[h].mip_sw | {lines[0], 1'b0, lines[1], 1'b0, lines[2], 3'd0, lines[3], 3'd0};
        bit [11:0] pend = irq_taken(h, mip);
        count[C_INTR]++;
        if (e.empty) count[C_INTR_EMPTY]++;
        if (e.empty && arch[h].after_commit) count[C_INTR_AFTER_CM]++;
        if (debug)
          $display(
              "%s %0d: interrupt h%0d cause %0d empty %0d after_commit %0d",
              name,
              cyc,
              h,
              cause,
              e.empty,
              arch[h].after_commit
          );
        if (chance(p_handler)) begin
          if (cause == 11) irq_line[h][0] = 1'b0;
          if (cause == 9) irq_line[h][1] = 1'b0;
          if (cause == 7) irq_line[h][2] = 1'b0;
          if (cause == 3) irq_line[h][3] = 1'b0;
        end
        if (pend == 0) fail($sformatf("hart %0d: interrupt taken with none pending and enabled", h));
        if (ffs12(pend) != cause)
          fail($sformatf("hart %0d: interrupt cause %0d, pending and enabled %03h", h, cause, pend
               ));
        if (tval != 0) fail("interrupt with a nonzero tval");
        if (trc_insn_o[j*INSN_W+:INSN_W] != 0) fail("interrupt slot shows instruction bits");
        if (has_x && x.perf)
          fail($sformatf("hart %0d: interrupt taken during the hold of uid %0d", h, e.uid));
      end else begin
        bit t;
        int c;
        bit [63:0] v;
        count[C_TRAP]++;
        if (!has_x) begin
          fail($sformatf("hart %0d: exception trap with no instruction", h));
        end else begin
          expect_trap(h, x, t, c, v);
          if (!t)
            fail($sformatf(
                 "uid %0d: trapped with cause %0d, the model expects a commit", e.uid, cause));
          else if (c != cause || v != tval)
            fail($sformatf(
                 "uid %0d: trap cause %0d tval %0h, expected %0d %0h", e.uid, cause, tval, c, v));
          if (x.kind == K_CSR) count[C_CSR_ILL]++;
          // A fetch's cause 24 logs the line that the front end gives for the hart, and a
          // memory access's the line of its completion
          if (cause == CAUSE_LOAD_ECC && x.kind == K_FETCHF) count[C_POISON_FETCH]++;
          if (cause == CAUSE_LOAD_ECC)
            evt_expected.push_back({1'(h), (x.kind == K_FETCHF) ?
                                    {fetch_line[h][LINE_ADDR_W-1:0], {LINE_OFF_W{1'b0}}} :
                                    {x.line[LINE_ADDR_W-1:0], {LINE_OFF_W{1'b0}}}});
          if (uses_fp(x.kind) && !x.exc && !x.replay) count[C_FPF]++;
          if (trc_insn_o[j*INSN_W+:INSN_W] != ((x.kind == K_FETCHF) ? 32'd0 : x.insn))
            fail($sformatf("uid %0d: trap slot instruction bits", e.uid));
        end
      end
      to_s = trap_to_s(h, intr, cause);
      if (e.flush_pc != vector_of(h, intr, cause, to_s))
        fail($sformatf("hart %0d: trap redirect %0h, vector %0h", h, e.flush_pc,
                       vector_of(h, intr, cause, to_s)));
      if (arch[h].priv != 2'd3) count[C_TRAP_LOW]++;
      if (to_s) begin
        count[C_TRAP_S]++;
        arch[h].sepc = full_of(h, pc);
        arch[h].scause = {intr, 57'd0, 6'(cause)};
        arch[h].stval = tval;
        arch[h].spie = arch[h].sie;
        arch[h].sie = 0;
        arch[h].spp = arch[h].priv[0];
        arch[h].priv = 2'd1;
      end else begin
        arch[h].mepc = full_of(h, pc);
        arch[h].mcause = {intr, 57'd0, 6'(cause)};
        arch[h].mtval = tval;
        arch[h].mpie = arch[h].mie;
        arch[h].mie = 0;
        arch[h].mpp = arch[h].priv;
        arch[h].priv = 2'd3;
      end
      if (pc[40:39] == 2'b10) count[C_WIDE]++;
      arch[h].next_pc = e.flush_pc;
      arch[h].next_full = vector_full(h, intr, cause, to_s);
      arch[h].after_commit = 0;
      if (has_x) db.delete(e.uid);
    endfunction

    // A flush that shows nothing on the trace must be a replay
    function void silent_flush(int h, ev_t e);
      ins_t x;
      if (e.uid < 0 || !db.exists(e.uid)) begin
        fail($sformatf("hart %0d: silent flush with no instruction", h));
        return;
      end
      x = db[e.uid];
      if (!(x.replay || (x.inv && !x.ra))) begin
        fail($sformatf("uid %0d: flushed without a trap and without a replay mark", e.uid));
      end else begin
        count[C_REPLAY]++;
        if (e.flush_pc != x.pc)
          fail($sformatf("uid %0d: replay restarts at %0h", e.uid, e.flush_pc));
      end
      db.delete(e.uid);
    endfunction

    function void check_trace();
      bit [NH-1:0] trapped;
      trapped = '0;
      for (int j = 0; j < LN; j++) begin
        int h;
        if (!trc_valid_o[j]) continue;
        h = int'(trc_hart_o[j]);
        last_trace[h] = cyc;
        if (trapped[h]) fail($sformatf("hart %0d has a slot after its trap slot", h));
        // Silent flushes ahead of this slot
        while (evq[h].size() != 0 && evq[h][0].kind == EV_FLUSH && !trc_trap_o[j]) begin
          silent_flush(h, evq[h].pop_front());
        end
        if (evq[h].size() == 0) begin
          fail($sformatf("hart %0d: trace slot %0d with nothing expected", h, j));
          continue;
        end
        if (trc_trap_o[j]) begin
          ev_t e;
          trapped[h] = 1;
          // A replay flush may precede an interrupt flush of the same instruction
          while (evq[h].size() > 1 && evq[h][0].kind == EV_FLUSH && db.exists(
              evq[h][0].uid
          ) && db[evq[h][0].uid].replay && evq[h][1].kind == EV_FLUSH) begin
            silent_flush(h, evq[h].pop_front());
          end
          e = evq[h].pop_front();
          if (e.kind != EV_FLUSH) begin
            fail($sformatf("hart %0d: trap slot where uid %0d should commit", h, e.uid));
            continue;
          end
          model_trap(h, j, e);
        end else begin
          ev_t  e = evq[h].pop_front();
          ins_t x;
          if (!db.exists(e.uid)) begin
            fail($sformatf("hart %0d: commit of an unknown instruction", h));
            continue;
          end
          x = db[e.uid];
          if (arch[h].next_pc != x.pc)
            fail($sformatf(
                 "uid %0d: committed at %0h, the next pc is %0h", e.uid, x.pc, arch[h].next_pc));
          model_commit(h, x, j);
          if (last_flush_exp != e.flushed) begin
            fail($sformatf(
                 "uid %0d: flush after commit %0d, expected %0d", e.uid, e.flushed, last_flush_exp
                 ));
          end else if (e.flushed && e.flush_pc != last_flush_pc) begin
            fail($sformatf("uid %0d: redirect %0h, expected %0h", e.uid, e.flush_pc, last_flush_pc
                 ));
          end
          db.delete(e.uid);
        end
      end
    endfunction

    // ---------------------------------------------------------------- reads for the trace
    function void answer_reads();
      // The ROB passes the read data straight to the trace of the next cycle, and the
      // outputs of that cycle are sampled before its inputs are driven. So the data is
      // driven in the cycle of the request and held through the sample point of the next.
      while (sq_free_later.size() != 0) sq_free.push_back(sq_free_later.pop_front());
      for (int j = 0; j < LN; j++) begin
        rf_pend_v[j]   = rf_rd_valid_o[j];
        rf_pend_fp[j]  = rf_rd_fp_o[j];
        rf_pend_p[j]   = int'(rf_rd_preg_o[j*PREG_W+:PREG_W]);
        rf_pend_val[j] = rf[rf_pend_fp[j]][rf_pend_p[j]];
        sq_pend_v[j]   = 0;
        if (sq_lk_valid_o[j]) begin
          int h = int'(cm_hart_o[j*HART_W+:HART_W]);
          sq_pend_v[j]   = 1;
          sq_pend_uid[j] = -1;
          // The lane's instruction is the newest commit event of its hart with this index
          for (int i = evq[h].size() - 1; i >= 0; i--) begin
            if (evq[h][i].kind == EV_COMMIT && db.exists(
                    evq[h][i].uid
                ) && db[evq[h][i].uid].sq_idx == int'(sq_lk_idx_o[j*SQ_IDX_W+:SQ_IDX_W]) &&
                    db[evq[h][i].uid].sq) begin
              sq_pend_uid[j] = evq[h][i].uid;
              break;
            end
          end
          if (sq_pend_uid[j] < 0) fail("store lookup of an index that no committed store holds");
        end
      end
      for (int j = 0; j < LN; j++) begin
        rf_rd_data_i[j*XLEN+:XLEN] = rf_pend_v[j] ? rf_pend_val[j] : rnd64();
        if (sq_pend_v[j] && db.exists(sq_pend_uid[j])) begin
          ins_t x = db[sq_pend_uid[j]];
          sq_lk_store_i[j] = x.st_perf;
          sq_lk_addr_i[j*XLEN+:XLEN] = x.st_addr;
          sq_lk_mask_i[j*8+:8] = x.st_mask;
          sq_lk_data_i[j*XLEN+:XLEN] = x.st_data;
        end else begin
          sq_lk_store_i[j] = rnd(2);
          sq_lk_addr_i[j*XLEN+:XLEN] = rnd64();
          sq_lk_mask_i[j*8+:8] = 8'(rnd(256));
          sq_lk_data_i[j*XLEN+:XLEN] = rnd64();
        end
      end
    endfunction

    // ---------------------------------------------------------------- head operations
    function void hx_wb_check();
      if (hx_wb_valid_o) begin
        if (hx_pend_uid < 0) begin
          fail("head operation write-back without an operation");
        end else if (db.exists(hx_pend_uid)) begin
          ins_t x = db[hx_pend_uid];
          if (int'(hx_wb_prd_o) != x.pdst || !x.rd_we) fail("head operation write-back register");
          if (hx_wb_inv_o != ra_on[x.hart]) fail("head operation INV flag");
          if (!hx_wb_inv_o) rf[0][x.pdst] = hx_wb_data_o;
        end
      end else if (hx_pend_uid >= 0 && db.exists(hx_pend_uid) && db[hx_pend_uid].rd_we) begin
        fail($sformatf("uid %0d: head operation without its write-back", hx_pend_uid));
      end
      hx_pend_uid = -1;
    endfunction

    function void drive_hx();
      int order[NH];
      for (int i = 0; i < NH; i++) order[i] = i;
      if (NH > 1 && rnd(2) == 1) begin
        order[0] = 1;
        order[1] = 0;
      end
      for (int i = 0; i < NH; i++) begin
        int   h = order[i];
        int   uid;
        ins_t x;
        if (!head_valid_o[h] || flushed_now[h]) continue;
        uid = slot_uid[int'(head_id_o[h*ROB_ID_W+:ROB_ID_W])];
        if (uid < 0 || !db.exists(uid)) continue;
        x = db[uid];
        if (!(x.kind == K_CSR || is_sys(x.kind)) || x.hx_sent || x.ds_done) continue;
        if (x.head_at < 0) begin
          x.head_at = cyc;
          db[uid]   = x;
          continue;
        end
        if (!chance(600)) continue;
        x.hx_sent = 1;
        x.hx_at = cyc;
        x.completed = 1;
        db[uid] = x;
        hx_valid_i = 1;
        hx_hart_i = HART_W'(h);
        hx_rob_id_i = ROB_ID_W'(rob_id(x.row, x.slot));
        hx_rd_we_i = x.rd_we;
        hx_prd_i = PREG_W'(x.pdst);
        hx_rs1_i = x.rs1;
        hx_rs2_i = x.rs2;
        hx_pend_uid = x.rd_we ? uid : -1;
        if (x.kind == K_SFENCE || (x.kind == K_CSR && x.insn[31:20] == CSR_SATP)) sfence_uid[h] = uid;
        return;
      end
    endfunction


    // ---------------------------------------------------------------- I/O hold
    // Raise an enabled interrupt line that is low, if interrupts are on and none is pending
    function bit raise_line(int h);
      int lbit[4] = '{11, 9, 7, 3};
      bit [3:0] l = irq_line[h];
      bit [11:0] mip = arch[h].mip_sw | {l[0], 1'b0, l[1], 1'b0, l[2], 3'd0, l[3], 3'd0};
      int pick = -1;
      if (!m_on(h) || (mip & arch[h].mie_r & ~arch[h].mideleg) != 0) return 0;
      for (int k = 0; k < 4; k++)
      if (!l[k] && arch[h].mie_r[lbit[k]] && !arch[h].mideleg[lbit[k]]) pick = k;
      if (pick < 0) return 0;
      irq_line[h][pick] = 1'b1;
      quiet[h] = 0;
      return 1;
    endfunction

    function void hold_control();
      for (int h = 0; h < NH; h++) begin
        int uid;
        if (hold_uid[h] >= 0 && db.exists(hold_uid[h])) begin
          ins_t x = db[hold_uid[h]];
          if (hold_req[h] && hold_ack_o[h]) begin
            hold_req[h] = 0;
            x.perf = 1;
            x.cmp_at = cyc + 2 + rnd(40) + (chance(p_hold_irq) ? 30 : 0);
            db[hold_uid[h]] = x;
            count[C_HOLD]++;
            if (quiet[h] || chance(p_hold_irq)) irq_line[h][0] = 1'b1;
            quiet[h] = 0;
            if (debug)
              $display(
                  "%s %0d: hold ack h%0d uid %0d mie %0d mie_r %h line %h",
                  name,
                  cyc,
                  h,
                  x.uid,
                  arch[h].mie,
                  arch[h].mie_r,
                  irq_line[h]
              );
          end
        end
        // A request raised a few cycles after an interrupt line races the interrupt
        if (hold_uid[h] >= 0 && !hold_req[h] && hold_delay[h] > 0) begin
          hold_delay[h]--;
          hold_req[h] = (hold_delay[h] == 0);
        end
        if (hold_uid[h] < 0 && head_valid_o[h] && !flushed_now[h] && !ra_on[h]) begin
          uid = slot_uid[int'(head_id_o[h*ROB_ID_W+:ROB_ID_W])];
          if (uid >= 0 && db.exists(
                  uid
              ) && (db[uid].kind == K_IOLD || db[uid].kind == K_AMO) && !db[uid].perf &&
                  !db[uid].completed && !db[uid].ds_done) begin
            hold_uid[h]   = uid;
            hold_delay[h] = 0;
            // Half of the hold scenes, and some other holds, race an interrupt line
            if (chance(quiet[h] ? 500 : p_hold_race) && raise_line(h)) begin
              hold_delay[h] = rnd(3);
              count[C_HOLD_RACE]++;
            end
            hold_req[h] = (hold_delay[h] == 0);
          end
        end
        lsu_hold_req_i[h] = hold_req[h];
      end
    endfunction

    // ---------------------------------------------------------------- fence handshakes
    // Steps of a fence: bit 0 drained, 1 cleaned, 2 invalidated, 3 TLB fenced, each after the last
    int eng_owner;

    function void fence_step(int step, bit done);
      ins_t x;
      if (eng_owner < 0 || !db.exists(eng_owner)) return;
      x = db[eng_owner];
      if (step > 0 && !x.steps[0])
        fail($sformatf("uid %0d: cache or TLB step before the drain", x.uid));
      if (step == 2 && !x.steps[1])
        fail($sformatf("uid %0d: L1I invalidate before the L1D clean", x.uid));
      if (done) x.steps[step] = 1;
      db[eng_owner] = x;
    endfunction

    function void engine_control();
      dc_clean_done_i = 0;
      ic_inval_done_i = 0;
      sfence_done_i   = 0;
      // The fence at the head of the hart whose stores drain owns the sequence
      for (int h = 0; h < NH; h++) begin
        if (drain_req_o[h] && head_valid_o[h]) begin
          int uid = slot_uid[int'(head_id_o[h*ROB_ID_W+:ROB_ID_W])];
          if (uid >= 0 && db.exists(
                  uid
              ) &&
                  (db[uid].kind == K_FENCE || db[uid].kind == K_FENCEI || db[uid].kind == K_SFENCE ||
                   (db[uid].kind == K_CSR && db[uid].insn[31:20] == CSR_SATP)))
            eng_owner = uid;
          else fail($sformatf("hart %0d: store drain requested without a fence at the head", h));
        end
      end
      for (int h = 0; h < NH; h++) begin
        if (drain_req_o[h]) begin
          if (drain_wait[h] < 0) drain_wait[h] = rnd(20);
          else if (drain_wait[h] > 0) drain_wait[h]--;
          drain_done_i[h] = (drain_wait[h] == 0);
          if (drain_done_i[h]) fence_step(0, 1);
        end else begin
          drain_wait[h]   = -1;
          drain_done_i[h] = chance(500);
        end
      end
      if (dc_clean_req_o || ic_inval_req_o || sfence_req_o) begin
        if ((dc_clean_req_o ? 1 : 0) + (ic_inval_req_o ? 1 : 0) + (sfence_req_o ? 1 : 0) > 1)
          fail("two fence requests at once");
        if (eng_wait < 0) begin
          eng_wait = rnd(30);
          // An interrupt that arrives while the fence owns the caches or TLBs waits for it
          if (eng_owner >= 0 && db.exists(
                  eng_owner
              ) && chance(
                  quiet[db[eng_owner].hart] ? 1000 : p_fence_irq
              ) && raise_line(
                  db[eng_owner].hart
              ))
            count[C_FENCE_IRQ]++;
        end else if (eng_wait > 0) eng_wait--;
        if (dc_clean_req_o) fence_step(1, 0);
        if (dc_clean_req_o && eng_owner >= 0 && db.exists(eng_owner) && int'(dc_clean_hart_o) != db[eng_owner].hart)
          fail($sformatf("uid %0d: L1D clean names hart %0d", eng_owner, dc_clean_hart_o));
        if (ic_inval_req_o) fence_step(2, 0);
        if (sfence_req_o) fence_step(3, 0);
        if (eng_wait == 0) begin
          dc_clean_done_i = dc_clean_req_o;
          ic_inval_done_i = ic_inval_req_o;
          sfence_done_i   = sfence_req_o;
          if (dc_clean_req_o) fence_step(1, 1);
          if (ic_inval_req_o) fence_step(2, 1);
          if (sfence_req_o) fence_step(3, 1);
          eng_wait = -1;
        end
        if (sfence_req_o && int'(sfence_hart_o) < NH && sfence_uid[sfence_hart_o] >= 0 && db.exists(
                sfence_uid[sfence_hart_o]
            )) begin
          ins_t x = db[sfence_uid[sfence_hart_o]];
          bit satp = (x.kind == K_CSR);
          if (int'(sfence_hart_o) != x.hart ||
              (!satp && (sfence_vaddr_o != x.rs1 || sfence_asid_o != x.rs2[15:0])) ||
              sfence_all_addr_o != (satp || x.insn[19:15] == 0) ||
              sfence_all_asid_o != (satp || x.insn[24:20] == 0))
            fail($sformatf(
                 "SFENCE.VMA request fields: hart %0d/%0d vaddr %0h/%0h asid %0h/%0h all %0d%0d/%0d%0d",
                 sfence_hart_o,
                 x.hart,
                 sfence_vaddr_o,
                 x.rs1,
                 sfence_asid_o,
                 x.rs2[15:0],
                 sfence_all_addr_o,
                 sfence_all_asid_o,
                 x.insn[19:15] == 0,
                 x.insn[24:20] == 0
                 ));
        end
      end else begin
        eng_wait = -1;
      end
    endfunction

    // ---------------------------------------------------------------- completions and resolution
    function void complete(int uid, int port_kind, int port);
      ins_t x = db[uid];
      int   id = rob_id(x.row, x.slot);
      // jc_fp never completes INV, because INV micro-ops leave the FP queue on its INV port
      bit   inv = ra_on[x.hart] && (x.inv || chance(100)) && port_kind != 2;
      x.completed = 1;
      if (x.rd_we && !inv) rf[x.rd_fp][x.pdst] = x.value;
      case (port_kind)
        0: begin
          ex_cmp_valid_i[port] = 1;
          ex_cmp_hart_i[port*HART_W+:HART_W] = HART_W'(x.hart);
          ex_cmp_rob_id_i[port*ROB_ID_W+:ROB_ID_W] = ROB_ID_W'(id);
        end
        1: begin
          mem_cmp_valid_i[port] = 1;
          mem_cmp_hart_i[port*HART_W+:HART_W] = HART_W'(x.hart);
          mem_cmp_rob_id_i[port*ROB_ID_W+:ROB_ID_W] = ROB_ID_W'(id);
          mem_cmp_exc_i[port] = x.exc && !inv;
          // Out of order: a younger memory exception of the hart already completed
          if (x.exc && !inv) begin
            bit after = 0;
            bit seen = 0;
            foreach (infl[x.hart][k]) begin
              int u = infl[x.hart][k];
              if (after && db.exists(u) && db[u].completed && db[u].exc && is_mem(db[u].kind))
                seen = 1;
              if (u == uid) after = 1;
            end
            if (seen) count[C_MEXC_OOO]++;
          end
          mem_cmp_cause_i[port*CAUSE_W+:CAUSE_W] = 6'(x.cause);
          mem_cmp_tval_i[port*XLEN+:XLEN] = x.tval;
          mem_cmp_line_i[port*LINE_ADDR_W+:LINE_ADDR_W] = x.line[LINE_ADDR_W-1:0];
          mem_cmp_inv_i[port] = inv;
          mem_cmp_replay_i[port] = x.replay && !inv;
          if (inv) begin
            x.exc = 0;
            x.replay = 0;
            x.inv = 1;
          end
        end
        2: begin
          fp_cmp_valid_i[port] = 1;
          fp_cmp_hart_i[port*HART_W+:HART_W] = HART_W'(x.hart);
          fp_cmp_rob_id_i[port*ROB_ID_W+:ROB_ID_W] = ROB_ID_W'(id);
          fp_cmp_exc_i[port] = x.exc;
          fp_cmp_fflags_i[port*5+:5] = x.fflags;
        end
        4: begin
          fq_inv_valid_i = 1;
          fq_inv_hart_i = HART_W'(x.hart);
          fq_inv_rob_id_i = ROB_ID_W'(id);
          x.inv = 1;
          x.exc = 0;
          x.fflags = 0;
        end
        default: begin
          iq_inv_valid_i[port] = 1;
          iq_inv_hart_i[port*HART_W+:HART_W] = HART_W'(x.hart);
          iq_inv_rob_id_i[port*ROB_ID_W+:ROB_ID_W] = ROB_ID_W'(id);
          x.inv = 1;
          x.exc = 0;
          x.replay = 0;
        end
      endcase
      db[uid] = x;
    endfunction

    // Resolve one branch, killing the younger instructions on a mispredict
    function void resolve();
      int cand = -1;
      int cand_h = -1;
      int start = rnd(NH);
      for (int k = 0; k < NH && cand < 0; k++) begin
        int h = (start + k) % NH;
        if (flushed_now[h]) continue;
        foreach (infl[h][i]) begin
          ins_t x = db[infl[h][i]];
          if (x.kind == K_BR && !x.completed && !x.ds_done && x.cmp_at <= cyc && !(ra_on[h] && x.inv)) begin
            cand   = x.uid;
            cand_h = h;
            break;
          end
        end
      end
      if (cand < 0) return;
      begin
        ins_t x = db[cand];
        int   id = rob_id(x.row, x.slot);
        bit   mis = x.mispredict && !x.wrong;
        x.completed = 1;
        x.resolved  = 1;
        if (x.rd_we) rf[0][x.pdst] = x.value;
        db[cand] = x;
        brk_valid_i = 1;
        brk_mispredict_i = mis;
        res_hart_i = HART_W'(cand_h);
        res_rob_id_i = ROB_ID_W'(id);
        res_taken_i = x.taken;
        res_address_i = x.address;
        ex_cmp_valid_i[1] = 1;
        ex_cmp_hart_i[HART_W+:HART_W] = HART_W'(cand_h);
        ex_cmp_rob_id_i[ROB_ID_W+:ROB_ID_W] = ROB_ID_W'(id);
        if (mis) begin
          int pos = -1;
          count[C_MISPRED]++;
          mispred_now[cand_h] = 1;
          foreach (infl[cand_h][i]) if (infl[cand_h][i] == cand) pos = i;
          while (infl[cand_h].size() > pos + 1) drop(infl[cand_h].pop_back());
          rebuild_spec(cand_h);
          gen_wrong[cand_h] = 0;
          gen_pc[cand_h] = x.next_pc;
        end
      end
    endfunction

    function void drive_completions();
      int ex_ports[3] = '{0, 2, 3};
      int n_ex = 0;
      int n_mem = 0;
      bit [1:0] fp_used = 2'b00;
      bit fq_used = 0;
      int n_iq = 0;
      int start = rnd(NH);
      for (int k = 0; k < NH; k++) begin
        int h = (start + k) % NH;
        if (flushed_now[h]) continue;
        foreach (infl[h][i]) begin
          int   uid = infl[h][i];
          ins_t x = db[uid];
          if (x.completed || x.ds_done || x.cmp_at > cyc) continue;
          if (x.kind == K_CSR || is_sys(x.kind) || x.kind == K_BR) continue;
          if ((x.kind == K_IOLD || x.kind == K_AMO) && !ra_on[h] && !x.perf) continue;
          if (ra_on[h] && !x.wrong && x.kind == K_FP && chance(60) && !fq_used) begin
            complete(uid, 4, 0);
            fq_used = 1;
            continue;
          end
          if (ra_on[h] && !x.wrong && x.kind != K_FP && chance(60) && n_iq < 2) begin
            complete(uid, 3, n_iq);
            n_iq++;
            continue;
          end
          if (x.kind == K_ALU && n_ex < 3) begin
            complete(uid, 0, ex_ports[n_ex]);
            n_ex++;
          end else if (is_mem(x.kind) && n_mem < 2) begin
            complete(uid, 1, n_mem);
            n_mem++;
          end else if (x.kind == K_FP && !fp_used[x.rd_fp?0 : 1]) begin
            complete(uid, 2, x.rd_fp ? 0 : 1);
            fp_used[x.rd_fp?0 : 1] = 1;
          end
        end
      end
    endfunction

    // ---------------------------------------------------------------- rename
    function void drive_rename();
      int h;
      int lanes;
      bit holes;
      if (!gen_on || !rob_row_valid_o || chance(150)) return;
      h = rnd(NH);
      if (flushed_now[h] || mispred_now[h] || wfi_stop_o[h] || cyc < stall_until[h]) return;
      if (int'(rob_used_o[h*6+:6]) >= row_cap[h]) return;
      lanes = 1 + rnd(4);
      holes = chance(60);
      ds_hart_i = HART_W'(h);
      ds_rob_row_i = rob_row_o;
      for (int s = 0; s < lanes; s++) begin
        int   uid;
        ins_t x;
        if (holes && s != 0 && chance(300)) continue;
        if (free_regs[0].size() < 8 || free_regs[1].size() < 8 || lq_free.size() < 2 || sq_free.size() < 2)
          break;
        uid = gen_ins(h);
        x = db[uid];
        x.row = int'(rob_row_o);
        x.slot = s;
        x.head_at = -1;
        x.hx_at = -1;
        if (x.rd_we) begin
          x.pold = spec_map[h][x.rd_fp][x.rd];
          x.pdst = free_regs[x.rd_fp].pop_back();
          owned[h][x.rd_fp][x.pdst] = 1;
          spec_map[h][x.rd_fp][x.rd] = x.pdst;
        end
        if (x.lq) x.lq_idx = lq_free.pop_front();
        if (x.sq) x.sq_idx = sq_free.pop_front();
        // Done at dispatch: faults, and in runahead the operations that change nothing
        x.ds_done = (x.kind == K_ILL || x.kind == K_FETCHF);
        if (ra_on[h] && (x.kind == K_CSR || is_sys(
                x.kind
            ) || x.kind == K_AMO || x.ds_done || chance(
                80
            ))) begin
          x.ds_done = 1;
          x.ds_inv = 1;
          x.inv = 1;
        end
        db[uid] = x;
        infl[h].push_back(uid);
        slot_uid[rob_id(x.row, s)] = uid;
        if (debug)
          $display(
              "%s %0d: ds h%0d uid %0d row %0d slot %0d kind %0d pc %0h wrong %0d done %0d exc %0d",
              name,
              cyc,
              h,
              uid,
              x.row,
              s,
              x.kind,
              x.pc,
              x.wrong,
              x.ds_done,
              x.exc
          );
        ds_valid_i[s] = 1;
        ds_uop_i[s*DU_W+:DU_W] = uop_of(x);
        ds_pdst_we_i[s] = x.rd_we;
        ds_pdst_i[s*PREG_W+:PREG_W] = PREG_W'(x.rd_we ? x.pdst : 0);
        ds_pdst_old_i[s*PREG_W+:PREG_W] = PREG_W'(x.rd_we ? x.pold : 0);
        ds_done_i[s] = x.ds_done;
        ds_inv_i[s] = x.ds_inv;
        ds_lq_i[s] = x.lq;
        ds_lq_idx_i[s*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'(x.lq_idx);
        ds_sq_i[s] = x.sq;
        ds_sq_idx_i[s*SQ_IDX_W+:SQ_IDX_W] = SQ_IDX_W'(x.sq_idx);
        // The empty scene: the front end stalls after its last instruction, and the lines stay
        // quiet until the hart has drained through commits
        if (x.scripted && x.sc.tag == TAG_SCENE_LAST) begin
          stall_until[h] = cyc + 30 + rnd(40);
          stall_irq[h]   = 1;
          stall_scene[h] = 1;
          if (debug) $display("%s %0d: scene stall h%0d", name, cyc, h);
          break;
        end
      end
      ds_rob_alloc_i = (ds_valid_i != 0);
    endfunction

    // ---------------------------------------------------------------- runahead control
    function void ra_control();
      for (int h = 0; h < NH; h++) begin
        if (!ra_on[h]) begin
          if (ra_head_valid_o[h] && !flushed_now[h] && chance(p_ra)) begin
            int uid = slot_uid[int'(ra_head_id_o[h*ROB_ID_W+:ROB_ID_W])];
            if (uid >= 0 && db.exists(
                    uid
                ) && db[uid].kind == K_LOAD && !db[uid].completed && db[uid].cmp_at > cyc + 10 &&
                    !db[uid].wrong) begin
              ins_t x = db[uid];
              if (ra_head_pc_o[h*PC_W+:PC_W] != x.pc || int'(ra_head_lq_o[h*LQ_IDX_W+:LQ_IDX_W]) != x.lq_idx ||
                  ra_head_dst_we_o[h] != x.rd_we ||
                  (x.rd_we && (ra_head_dst_fp_o[h] != x.rd_fp || int'(ra_head_dst_preg_o[h*PREG_W+:PREG_W]) != x.pdst)))
                fail($sformatf("hart %0d: runahead head load information", h));
              ra_on[h] = 1;
              ra_uid[h] = uid;
              ra_pc[h] = x.pc;
              ra_until[h] = cyc + 20 + rnd(200);
              for (int f = 0; f < 2; f++)
              for (int r = 0; r < 32; r++) ckpt_map[h][f][r] = cmt_map[h][f][r];
              // Every waiting load of the hart completes INV soon
              foreach (infl[h][i]) begin
                ins_t y = db[infl[h][i]];
                if ((y.kind == K_LOAD || y.kind == K_FPLD || y.kind == K_IOLD || y.kind == K_AMO) && !y.completed) begin
                  y.inv = 1;
                  y.cmp_at = cyc + 1 + rnd(4);
                  db[infl[h][i]] = y;
                end
              end
            end
          end
        end else if (!ra_exit_req_i[h] && (cyc >= ra_until[h] || irq_pending_o[h])) begin
          ra_exit_req_i[h] = 1;
          ra_exit_pc_i[h*PC_W+:PC_W] = ra_pc[h];
        end
        ra_mode_i[h] = ra_on[h];
      end
    endfunction

    // ---------------------------------------------------------------- interrupts, timer and caps
    function void drive_irq();
      for (int h = 0; h < NH; h++) begin
        // Lines: bit 0 MEIP, 1 SEIP, 2 MTIP, 3 MSIP; quiet while a hold scene starts
        int bit_n = rnd(4);
        if (chance(p_irq)) irq_line[h][bit_n] ^= 1'b1;
        if (irq_line[h] != 0 && chance(8)) irq_line[h] = 0;
        if (quiet[h]) begin
          irq_line[h] = 0;
          if (quiet_since[h] < 0) quiet_since[h] = cyc;
          if (cyc - quiet_since[h] > 300) quiet[h] = 0;
        end else begin
          quiet_since[h] = -1;
        end
        if (sleep_o[h]) begin
          if (sleep_since[h] < 0) sleep_since[h] = cyc;
          if (cyc - sleep_since[h] > 150) irq_line[h] = 4'b1111;
        end else begin
          sleep_since[h] = -1;
        end
        irq_meip_i[h] = irq_line[h][0];
        irq_seip_i[h] = irq_line[h][1];
        irq_mtip_i[h] = irq_line[h][2];
        irq_msip_i[h] = irq_line[h][3];
        line_hist[cyc][h] = irq_line[h];
      end
      mtime_i = mtime_i + 64'(rnd(3));
      mtime_hist[cyc] = mtime_i;
      if (cyc % 400 == 0) begin
        for (int h = 0; h < NH; h++) begin
          cap_now[h] = rnd(8);
          row_cap[h] = chance(300) ? 8 + rnd(24) : 32;
        end
      end
      for (int h = 0; h < NH; h++) begin
        cap_commit_i[h*3+:3] = 3'(cap_now[h]);
        cap_hist[cyc][h] = cap_now[h];
        ra_hist[cyc][h] = ra_on[h];
      end
    endfunction

    // Interrupt progress: a pending and enabled interrupt is taken in time
    function void irq_watch();
      for (int h = 0; h < NH; h++) begin
        bit [3:0] l = irq_line[h];
        bit [11:0] mip = arch[h].mip_sw | {l[0], 1'b0, l[1], 1'b0, l[2], 3'd0, l[3], 3'd0};
        bit pend = (irq_taken(h, mip) != 0);
        // Count holds that an enabled interrupt met
        if (pend && hold_uid[h] >= 0 && db.exists(
                hold_uid[h]
            ) && db[hold_uid[h]].perf && hold_irq_uid[h] != hold_uid[h]) begin
          hold_irq_uid[h] = hold_uid[h];
          count[C_HOLD_IRQ]++;
        end
        if (pend && !ra_on[h] && hold_uid[h] < 0 && !dc_clean_req_o && !ic_inval_req_o && !sfence_req_o) begin
          if (irq_wait[h] < 0) irq_wait[h] = cyc;
          else if (cyc - irq_wait[h] > IRQ_BOUND)
            fail($sformatf("hart %0d: interrupt pending and enabled for %0d cycles", h, IRQ_BOUND));
        end else begin
          irq_wait[h] = -1;
        end
      end
    endfunction

    // ---------------------------------------------------------------- WFI
    bit [NH-1:0] sleep_prev;
    bit [NH-1:0] wfi_stop_prev;
    function void sleep_check();
      for (int h = 0; h < NH; h++) begin
        // Fetch stops from the WFI flush on and while the hart sleeps
        if (wfi_stop_o[h] != (sleep_o[h] || wfi_flush_now[h]))
          fail($sformatf("hart %0d: WFI fetch stop %0d with sleep %0d and WFI flush %0d", h, wfi_stop_o[h],
                         sleep_o[h], wfi_flush_now[h]));
        if (!sleep_prev[h] && sleep_o[h] && !wfi_stop_prev[h])
          fail($sformatf("hart %0d sleeps without a fetch stop in the cycle of its WFI flush", h));
        wfi_stop_prev[h] = wfi_stop_o[h];
        if (sleep_prev[h] && !sleep_o[h]) begin
          bit [ 3:0] l = line_hist.exists(cyc - 2) ? line_hist[cyc-2][h] : 4'd0;
          bit [11:0] mip = arch[h].mip_sw | {l[0], 1'b0, l[1], 1'b0, l[2], 3'd0, l[3], 3'd0};
          if ((mip & arch[h].mie_r) == 0)
            fail($sformatf("hart %0d woke from WFI with nothing pending", h));
        end
        sleep_prev[h] = sleep_o[h];
        // A sleeping hart wakes soon once an enabled interrupt is pending, whatever mstatus.MIE
        begin
          bit [ 3:0] l = irq_line[h];
          bit [11:0] mip = arch[h].mip_sw | {l[0], 1'b0, l[1], 1'b0, l[2], 3'd0, l[3], 3'd0};
          if (sleep_o[h] && ((mip & arch[h].mie_r) != 0)) begin
            if (wake_wait[h] < 0) wake_wait[h] = cyc;
            else if (cyc - wake_wait[h] > 16)
              fail($sformatf("hart %0d sleeps with an enabled interrupt pending", h));
          end else begin
            wake_wait[h] = -1;
          end
        end
      end
    endfunction

    // ---------------------------------------------------------------- state reset
    function void tb_reset();
      db.delete();
      evt_expected.delete();
      evt_seen.delete();
      for (int h = 0; h < NH; h++) begin
        infl[h].delete();
        evq[h].delete();
        arch[h] = '{default: 0};
        arch[h].priv = 2'd3;
        pmp_wq_addr[h].delete();
        pmp_wq_data[h].delete();
        arch[h].next_pc = {1'b0, boot_addr_i[h*PADDR_W+:PADDR_W]};
        arch[h].next_full = {24'd0, boot_addr_i[h*PADDR_W+:PADDR_W]};
        gen_fault_pc[h] = '1;
        fetch_line[h] = side_rnd64();
        arch[h].mcycle_at = 0;
        gen_pc[h] = {1'b0, boot_addr_i[h*PADDR_W+:PADDR_W]};
        gen_wrong[h] = 0;
        ra_on[h] = 0;
        ra_uid[h] = -1;
        hold_uid[h] = -1;
        hold_req[h] = 0;
        drain_wait[h] = -1;
        sleep_since[h] = -1;
        wake_wait[h] = -1;
        irq_line[h] = 0;
        irq_wait[h] = -1;
        cap_now[h] = 0;
        row_cap[h] = 32;
        last_cm[h] = -10;
        last_trace[h] = 0;
      end
      for (int i = 0; i < 128; i++) slot_uid[i] = -1;
      for (int j = 0; j < LN; j++) begin
        rf_pend_v[j] = 0;
        sq_pend_v[j] = 0;
      end
      sq_free_later.delete();
      hx_pend_uid = -1;
      for (int h = 0; h < NH; h++) sfence_uid[h] = -1;
      eng_wait   = -1;
      eng_owner  = -1;
      sleep_prev = '0;
      wfi_stop_prev = '0;
      maps_reset();
      lsu_hold_req_i = '0;
      drain_done_i = '0;
      dc_clean_done_i = 0;
      ic_inval_done_i = 0;
      sfence_done_i = 0;
      ra_mode_i = '0;
      ra_exit_req_i = '0;
      ra_exit_pc_i = '0;
      irq_mtip_i = '0;
      irq_msip_i = '0;
      irq_meip_i = '0;
      irq_seip_i = '0;
      rf_rd_data_i = '0;
      sq_lk_store_i = '0;
      sq_lk_addr_i = '0;
      sq_lk_mask_i = '0;
      sq_lk_data_i = '0;
      drive_idle();
    endfunction

    // Outputs that must be quiet in reset
    function bit any_output();
      return trc_valid_o != 0 || cm_valid_o != 0 || flush_valid_o || cm_br_valid_o || hx_wb_valid_o ||
          drain_req_o != 0 || dc_clean_req_o || ic_inval_req_o || sfence_req_o || head_valid_o != 0 ||
          rf_rd_valid_o != 0 || sq_lk_valid_o != 0 || hold_ack_o != 0 || sleep_o != 0 || wfi_stop_o != 0 ||
          rob_used_o != 0;
    endfunction


    // Every POISON_TRAP names the hart and the line of its trap, in trap order
    function void check_poison_log();
      if (err_evt_valid_o) begin
        if (err_evt_code_o != 4'd3 || err_evt_array_o != 3'd3)
          fail($sformatf("error event code %0d array %0d, expected POISON_TRAP of L1D data",
                         err_evt_code_o, err_evt_array_o));
        evt_seen.push_back({1'(err_evt_hart_o), err_evt_addr_o});
      end
      while (evt_expected.size() != 0 && evt_seen.size() != 0) begin
        bit [PADDR_W:0] want = evt_expected.pop_front();
        bit [PADDR_W:0] got = evt_seen.pop_front();
        count[C_POISON_LOG]++;
        if (want != got)
          fail($sformatf("POISON_TRAP hart %0d address %0h, expected hart %0d address %0h",
                         got[PADDR_W], got[PADDR_W-1:0], want[PADDR_W], want[PADDR_W-1:0]));
      end
      if (evt_expected.size() > 4 || evt_seen.size() > 4)
        fail($sformatf("%0d cause 24 traps and %0d POISON_TRAP events unmatched",
                       evt_expected.size(), evt_seen.size()));
    endfunction

    // Start of a run
    function void start(int seed);
      count_name = '{
          "commits",
          "traps",
          "interrupts",
          "interrupts with an empty ROB",
          "mispredicts",
          "replays",
          "CSR commits",
          "illegal CSR traps",
          "MRET",
          "WFI",
          "fences",
          "runahead periods",
          "pseudo-retirements",
          "I/O and atomic holds",
          "holds met by an enabled interrupt",
          "cycles with both harts",
          "FP traps",
          "stores",
          "capped commits",
          "resets",
          "interrupts with an empty ROB after a commit",
          "memory exceptions completed before a younger one",
          "hold requests raced by an interrupt line",
          "interrupt lines during fence cache or TLB steps",
          "MRET to S or U mode",
          "traps taken from S or U mode",
          "SRET",
          "traps taken to S mode",
          "traps at an address that no PC can hold",
          "FP commits that raise flags",
          "POISON_TRAP events checked",
          "fetch traps with cause 24"
      };
      rng = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) << 21) ^ 64'(seed);
      repeat (8) void'(rnd64());
      side_rng = 64'hd1b5_4a32_d192_ed03 ^ (64'(seed) << 17) ^ 64'(seed);
      errors = 0;
      cyc = 0;
      uid_next = 0;
      reset_at = -1;
      for (int i = 0; i < C_N; i++) count[i] = 0;
      for (int h = 0; h < NH; h++)
      boot_addr_i[h*PADDR_W+:PADDR_W] = 40'h80_0000_0000 + 40'(h * 40'h1000);
      hart_id_base_i = 64'h0000_0012_3400_0000;
      mtime_i = 64'h1000;
      cap_commit_i = '0;
      gen_on = 1;
      set_phase(0);
      tb_reset();
    endfunction

    // First cycle after a reset
    function void after_reset();
      reset_at = cyc + 1;
      prio_ref = -1;
      cyc++;
      for (int h = 0; h < NH; h++) begin
        arch[h].mcycle_at = reset_at;
        arch[h].mcycle_known = 1;
        last_trace[h] = reset_at;
        prologue(h);
      end
    endfunction

    function int passed();
      return (errors == 0) ? count[C_COMMIT] + count[C_TRAP] + count[C_INTR] : 0;
    endfunction

    // Counts and the closing line
    function void report();
      int need[C_N];
      for (int i = 0; i < C_N; i++) $display("%s: %-36s %0d", name, count_name[i], count[i]);
      // Every feature must have been exercised
      for (int i = 0; i < C_N; i++) need[i] = 1;
      need[C_COMMIT] = 1000;
      need[C_TRAP] = 20;
      need[C_INTR] = 10;
      need[C_INTR_EMPTY] = 0;
      need[C_BOTH] = (NH > 1) ? 20 : 0;
      for (int i = 0; i < C_N; i++)
      if (count[i] < need[i])
        fail($sformatf("only %0d %s, need %0d", count[i], count_name[i], need[i]));
      if (jc_sva_pkg::failures != 0)
        fail($sformatf("%0d assertion failures", jc_sva_pkg::failures));
      $display("%s: %0d passed, %0d failed", name,
               errors == 0 ? count[C_COMMIT] + count[C_TRAP] + count[C_INTR] : 0, errors);
      if (errors != 0) $fatal(1, "%s: %0d errors", name, errors);
    endfunction

    // One cycle of the outside world, between two clock edges
    function void cycle();
      // Translation state and PMP writes of this cycle
      for (int h = 0; h < NH; h++) begin
        xl_hist[cyc][h]  = xl_seen(h);
        ppn_hist[cyc][h] = {20'd0, csr_satp_ppn_o[h*SATP_PPN_W+:SATP_PPN_W]};
      end
      if (xl_hist.exists(cyc - 16)) xl_hist.delete(cyc - 16);
      if (ppn_hist.exists(cyc - 16)) ppn_hist.delete(cyc - 16);
      if (pmp_wr_valid_o) begin
        if (int'(pmp_wr_hart_o) >= NH) begin
          fail($sformatf("PMP write for hart %0d", pmp_wr_hart_o));
        end else begin
          pmp_wq_addr[pmp_wr_hart_o].push_back(pmp_wr_addr_o);
          pmp_wq_data[pmp_wr_hart_o].push_back(pmp_wr_data_o);
        end
      end

      // Commit lanes first, then the flush of the same cycle
      for (int j = 0; j < LN; j++)
      if (cm_valid_o[j] && !cm_ra_o[j]) last_cm[int'(cm_hart_o[j*HART_W+:HART_W])] = cyc;
      check_lanes();
      handle_flush();
      check_trace();
      check_poison_log();
      sleep_check();
      answer_reads();
      hx_wb_check();
      drive_idle();
      mispred_now = '0;
      engine_control();
      hold_control();
      ra_control();
      resolve();
      drive_completions();
      drive_hx();
      drive_rename();
      drive_irq();
      irq_watch();
      for (int h = 0; h < NH; h++) empty_hist[cyc][h] = (infl[h].size() == 0);
      if (empty_hist.exists(cyc - 16)) empty_hist.delete(cyc - 16);
      for (int h = 0; h < NH; h++) begin
        // Front-end stalls leave the hart's ROB empty for a while
        if (cyc >= stall_until[h] && (chance(p_stall))) begin
          stall_until[h] = cyc + 30 + rnd(40);
          stall_irq[h]   = chance(p_stall_irq);
          stall_scene[h] = 0;
        end
        // Once the stalled hart has drained, with interrupts enabled, an interrupt line rises
        if (stall_irq[h] && cyc < stall_until[h] && infl[h].size() == 0 && evq[h].size() == 0 &&
            m_on(h) && irq_line[h] == 0 && (!quiet[h] || stall_scene[h])) begin
          irq_line[h][2] = 1'b1;
          stall_irq[h] = 0;
          stall_scene[h] = 0;
          quiet[h] = 0;
          if (debug)
            $display(
                "%s %0d: stall line h%0d after_commit %0d next %0h",
                name,
                cyc,
                h,
                arch[h].after_commit,
                arch[h].next_pc
            );
        end
        if (script[h].size() == 0 && !scene_flush[h] && gen_on && chance(p_scene)) begin
          case (rnd(
              7
          ))
            0: hold_scene(h);
            1: fs_scene(h);
            2: push_kind(h, K_WFI);
            3: fence_scene(h);
            4, 5: mode_scene(h);
            default: empty_scene(h);
          endcase
        end
      end
      for (int h = 0; h < NH; h++) begin
        if (cyc - last_trace[h] > PROGRESS_LIMIT && !sleep_o[h])
          fail($sformatf("hart %0d: no trace for %0d cycles", h, PROGRESS_LIMIT));
        if (cyc - last_trace[h] > PROGRESS_LIMIT) last_trace[h] = cyc;
      end
      cyc++;
    endfunction

    // Drain: stop new instructions and let the harts empty
    function void drain_begin();
      gen_on = 0;
      p_irq  = 0;
      for (int h = 0; h < NH; h++) begin
        irq_line[h] = 0;
        if (ra_on[h]) ra_until[h] = cyc;
      end
    endfunction

    // A flush whose trap slot is not on the trace some cycles later showed nothing
    function bit drain_busy();
      for (int h = 0; h < NH; h++) begin
        if (infl[h].size() != 0 || ra_on[h]) return 1;
        foreach (evq[h][i]) if (evq[h][i].kind == EV_COMMIT || cyc - evq[h][i].at < 8) return 1;
      end
      return 0;
    endfunction

    function void drain_end();
      for (int h = 0; h < NH; h++) begin
        if (infl[h].size() != 0)
          fail($sformatf("hart %0d: %0d instructions left after the drain", h, infl[h].size()));
        while (evq[h].size() != 0 && evq[h][0].kind == EV_FLUSH)
        silent_flush(h, evq[h].pop_front());
        if (evq[h].size() != 0)
          fail($sformatf("hart %0d: %0d commits never reached the trace", h, evq[h].size()));
      end
    endfunction

    function void drain_rows();
      for (int h = 0; h < NH; h++)
      if (rob_used_o[h*6+:6] != 0) fail($sformatf("hart %0d still holds rows", h));
      gen_on = 1;
    endfunction

    function void set_phase(int phase);
      p_csr = 30;
      p_sys = 15;
      p_exc = 10;
      p_mexc = 10;
      p_irq = 4;
      p_io = 15;
      p_ra = 0;
      p_fp = 60;
      p_mispred = 60;
      p_long = 30;
      p_mie = 300;
      p_mret = 0;
      p_mst = 0;
      p_handler = 0;
      p_hold_irq = 100;
      p_hold_race = 500;
      p_fence_irq = 300;
      p_mipsw = 1000;
      p_scene = 2;
      p_stall = 2;
      p_stall_irq = 0;
      p_fson = 850;
      p_wide = 80;
      case (phase)
        1: begin
          p_csr   = 120;
          p_sys   = 40;
          p_fson  = 500;
          p_mexc  = 150;
          p_scene = 4;
        end
        2: begin
          p_irq = 60;
          p_io = 60;
          p_mie = 950;
          p_handler = 900;
          p_hold_irq = 700;
          p_hold_race = 600;
          p_mipsw = 100;
          p_scene = 16;
          p_stall = 15;
          p_stall_irq = 600;
          p_io = 40;
          p_csr = 80;
          p_mst = 500;
          p_sys = 20;
          p_mret = 700;
          p_exc = 2;
          p_mexc = 2;
          p_fson = 1000;
        end
        3: begin
          p_ra   = 150;
          p_long = 250;
          p_io   = 20;
        end
        4: begin
          p_csr = 5;
          p_sys = 2;
          p_exc = 2;
          p_mexc = 2;
          p_irq = 1;
          p_io = 2;
          p_mispred = 20;
        end
        default: ;
      endcase
    endfunction


  endclass

endpackage

module tb_jc_rob #(
    parameter int NUM_HARTS = 2
);

  import tb_jc_rob_pkg::*;

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam int NH = NUM_HARTS;
  localparam int LN = 4;
  localparam int SL = 4;

  // ---------------------------------------------------------------- ports
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  always #5 clk_i = ~clk_i;

  logic [NH*PADDR_W-1:0] boot_addr_i;
  logic [XLEN-1:0] hart_id_base_i;
  logic [NH-1:0] irq_mtip_i, irq_msip_i, irq_meip_i, irq_seip_i;
  logic [XLEN-1:0] mtime_i;
  logic [NH*3-1:0] cap_commit_i;
  logic rob_row_valid_o;
  logic [ROB_ROW_W-1:0] rob_row_o;
  logic [NH*6-1:0] rob_used_o;
  logic ds_rob_alloc_i;
  logic [HART_W-1:0] ds_hart_i;
  logic [ROB_ROW_W-1:0] ds_rob_row_i;
  logic [SL-1:0] ds_valid_i;
  logic [SL*DU_W-1:0] ds_uop_i;
  logic [SL-1:0] ds_pdst_we_i;
  logic [SL*PREG_W-1:0] ds_pdst_i, ds_pdst_old_i;
  logic [SL-1:0] ds_done_i, ds_inv_i, ds_lq_i, ds_sq_i;
  logic [SL*LQ_IDX_W-1:0] ds_lq_idx_i;
  logic [SL*SQ_IDX_W-1:0] ds_sq_idx_i;
  logic [NH-1:0] head_valid_o;
  logic [NH*ROB_ID_W-1:0] head_id_o;
  logic [3:0] ex_cmp_valid_i;
  logic [4*HART_W-1:0] ex_cmp_hart_i;
  logic [4*ROB_ID_W-1:0] ex_cmp_rob_id_i;
  logic [1:0] mem_cmp_valid_i, mem_cmp_exc_i, mem_cmp_inv_i, mem_cmp_replay_i;
  logic [2*HART_W-1:0] mem_cmp_hart_i;
  logic [2*ROB_ID_W-1:0] mem_cmp_rob_id_i;
  logic [2*CAUSE_W-1:0] mem_cmp_cause_i;
  logic [2*XLEN-1:0] mem_cmp_tval_i;
  logic [2*LINE_ADDR_W-1:0] mem_cmp_line_i;
  logic [NH*LINE_ADDR_W-1:0] fetch_fault_line_i;
  logic [1:0] fp_cmp_valid_i, fp_cmp_exc_i;
  logic [2*HART_W-1:0] fp_cmp_hart_i;
  logic [2*ROB_ID_W-1:0] fp_cmp_rob_id_i;
  logic [2*5-1:0] fp_cmp_fflags_i;
  logic [1:0] iq_inv_valid_i;
  logic [2*HART_W-1:0] iq_inv_hart_i;
  logic [2*ROB_ID_W-1:0] iq_inv_rob_id_i;
  logic fq_inv_valid_i;
  logic [HART_W-1:0] fq_inv_hart_i;
  logic [ROB_ID_W-1:0] fq_inv_rob_id_i;
  logic [NH-1:0] ra_head_dst_we_o;
  logic [NH-1:0] ra_head_dst_fp_o;
  logic [NH*PREG_W-1:0] ra_head_dst_preg_o;
  logic hx_valid_i, hx_rd_we_i;
  logic [  HART_W-1:0] hx_hart_i;
  logic [ROB_ID_W-1:0] hx_rob_id_i;
  logic [  PREG_W-1:0] hx_prd_i;
  logic [XLEN-1:0] hx_rs1_i, hx_rs2_i;
  logic hx_wb_valid_o, hx_wb_inv_o;
  logic [PREG_W-1:0] hx_wb_prd_o;
  logic [  XLEN-1:0] hx_wb_data_o;
  logic brk_valid_i, brk_mispredict_i, res_taken_i;
  logic [HART_W-1:0] res_hart_i;
  logic [ROB_ID_W-1:0] res_rob_id_i;
  logic [XLEN-1:0] res_address_i;
  logic flush_valid_o, flush_ra_exit_o;
  logic [HART_W-1:0] flush_hart_o;
  logic [  PC_W-1:0] flush_pc_o;
  logic [LN-1:0] cm_valid_o, cm_ra_o, cm_pdst_we_o, cm_fp_o, cm_lq_o, cm_sq_o;
  logic [LN*HART_W-1:0] cm_hart_o;
  logic [LN*AREG_W-1:0] cm_rd_o;
  logic [LN*PREG_W-1:0] cm_pdst_o, cm_pdst_old_o;
  logic [LN*LQ_IDX_W-1:0] cm_lq_idx_o;
  logic [LN*SQ_IDX_W-1:0] cm_sq_idx_o;
  logic cm_br_valid_o, cm_br_taken_o, cm_br_train_o;
  logic [HART_W-1:0] cm_br_hart_o;
  logic [BPQ_IDX_W-1:0] cm_br_bpq_o;
  logic [PC_W-1:0] cm_br_target_o;
  logic [1:0] cm_br_kind_o;
  logic [LN-1:0] rf_rd_valid_o, rf_rd_fp_o;
  logic [LN*PREG_W-1:0] rf_rd_preg_o;
  logic [  LN*XLEN-1:0] rf_rd_data_i;
  logic [LN-1:0] sq_lk_valid_o, sq_lk_store_i;
  logic [LN*SQ_IDX_W-1:0] sq_lk_idx_o;
  logic [LN*XLEN-1:0] sq_lk_addr_i, sq_lk_data_i;
  logic [LN*8-1:0] sq_lk_mask_i;
  logic [NH-1:0] lsu_hold_req_i, hold_ack_o, drain_req_o, drain_done_i;
  logic dc_clean_req_o, dc_clean_done_i, ic_inval_req_o, ic_inval_done_i;
  logic sfence_req_o, sfence_all_addr_o, sfence_all_asid_o, sfence_done_i;
  logic [HART_W-1:0] sfence_hart_o;
  logic [HART_W-1:0] dc_clean_hart_o;
  logic [XLEN-1:0] sfence_vaddr_o;
  logic [ASID_W-1:0] sfence_asid_o;
  logic [NH-1:0] sleep_o;
  logic [NH-1:0] wfi_stop_o;
  logic [NH*3-1:0] frm_o;
  logic [NH*2-1:0] csr_priv_o, csr_mpp_o;
  logic [NH-1:0] csr_mprv_o, csr_sum_o, csr_mxr_o, csr_satp_sv39_o;
  logic [NH*ASID_W-1:0] csr_satp_asid_o;
  logic [NH*SATP_PPN_W-1:0] csr_satp_ppn_o;
  logic pmp_wr_valid_o;
  logic [HART_W-1:0] pmp_wr_hart_o, pmp_rd_hart_o;
  logic [CSR_W-1:0] pmp_wr_addr_o, pmp_rd_addr_o;
  logic [XLEN-1:0] pmp_wr_data_o, pmp_rd_data_i;
  logic [NH-1:0] ra_mode_i, ra_exit_req_i;
  logic [NH*PC_W-1:0] ra_exit_pc_i;
  logic [NH-1:0] ra_head_valid_o;
  logic [NH*ROB_ID_W-1:0] ra_head_id_o;
  logic [NH*PC_W-1:0] ra_head_pc_o;
  logic [NH*LQ_IDX_W-1:0] ra_head_lq_o;
  logic [NH-1:0] irq_pending_o;
  logic err_evt_valid_o;
  logic [3:0] err_evt_code_o;
  logic [2:0] err_evt_array_o;
  logic [HART_W-1:0] err_evt_hart_o;
  logic [PADDR_W-1:0] err_evt_addr_o;
  logic [LN-1:0] trc_valid_o, trc_hart_o, trc_trap_o, trc_intr_o, trc_rd_we_o, trc_rd_fp_o;
  logic [LN-1:0] trc_st_valid_o;
  logic [LN*XLEN-1:0] trc_pc_o, trc_tval_o, trc_rd_data_o, trc_st_addr_o, trc_st_data_o;
  logic [LN*INSN_W-1:0] trc_insn_o;
  logic [LN*CAUSE_W-1:0] trc_cause_o;
  logic [LN*AREG_W-1:0] trc_rd_o;
  logic [LN*8-1:0] trc_st_mask_o;
  logic [LN*5-1:0] trc_fflags_o;

  jc_rob #(
      .NUM_HARTS(NUM_HARTS)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .boot_addr_i(boot_addr_i),
      .hart_id_base_i(hart_id_base_i),
      .irq_mtip_i(irq_mtip_i),
      .irq_msip_i(irq_msip_i),
      .irq_meip_i(irq_meip_i),
      .irq_seip_i(irq_seip_i),
      .mtime_i(mtime_i),
      .cap_commit_i(cap_commit_i),
      .rob_row_valid_o(rob_row_valid_o),
      .rob_row_o(rob_row_o),
      .rob_used_o(rob_used_o),
      .ds_rob_alloc_i(ds_rob_alloc_i),
      .ds_hart_i(ds_hart_i),
      .ds_rob_row_i(ds_rob_row_i),
      .ds_valid_i(ds_valid_i),
      .ds_uop_i(ds_uop_i),
      .ds_pdst_we_i(ds_pdst_we_i),
      .ds_pdst_i(ds_pdst_i),
      .ds_pdst_old_i(ds_pdst_old_i),
      .ds_done_i(ds_done_i),
      .ds_inv_i(ds_inv_i),
      .ds_lq_i(ds_lq_i),
      .ds_lq_idx_i(ds_lq_idx_i),
      .ds_sq_i(ds_sq_i),
      .ds_sq_idx_i(ds_sq_idx_i),
      .head_valid_o(head_valid_o),
      .head_id_o(head_id_o),
      .ex_cmp_valid_i(ex_cmp_valid_i),
      .ex_cmp_hart_i(ex_cmp_hart_i),
      .ex_cmp_rob_id_i(ex_cmp_rob_id_i),
      .mem_cmp_valid_i(mem_cmp_valid_i),
      .mem_cmp_hart_i(mem_cmp_hart_i),
      .mem_cmp_rob_id_i(mem_cmp_rob_id_i),
      .mem_cmp_exc_i(mem_cmp_exc_i),
      .mem_cmp_cause_i(mem_cmp_cause_i),
      .mem_cmp_tval_i(mem_cmp_tval_i),
      .mem_cmp_line_i(mem_cmp_line_i),
      .mem_cmp_inv_i(mem_cmp_inv_i),
      .mem_cmp_replay_i(mem_cmp_replay_i),
      .fetch_fault_line_i(fetch_fault_line_i),
      .fp_cmp_valid_i(fp_cmp_valid_i),
      .fp_cmp_hart_i(fp_cmp_hart_i),
      .fp_cmp_rob_id_i(fp_cmp_rob_id_i),
      .fp_cmp_exc_i(fp_cmp_exc_i),
      .fp_cmp_fflags_i(fp_cmp_fflags_i),
      .iq_inv_valid_i(iq_inv_valid_i),
      .iq_inv_hart_i(iq_inv_hart_i),
      .iq_inv_rob_id_i(iq_inv_rob_id_i),
      .fq_inv_valid_i(fq_inv_valid_i),
      .fq_inv_hart_i(fq_inv_hart_i),
      .fq_inv_rob_id_i(fq_inv_rob_id_i),
      .hx_valid_i(hx_valid_i),
      .hx_hart_i(hx_hart_i),
      .hx_rob_id_i(hx_rob_id_i),
      .hx_rd_we_i(hx_rd_we_i),
      .hx_prd_i(hx_prd_i),
      .hx_rs1_i(hx_rs1_i),
      .hx_rs2_i(hx_rs2_i),
      .hx_wb_valid_o(hx_wb_valid_o),
      .hx_wb_prd_o(hx_wb_prd_o),
      .hx_wb_data_o(hx_wb_data_o),
      .hx_wb_inv_o(hx_wb_inv_o),
      .brk_valid_i(brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .res_hart_i(res_hart_i),
      .res_rob_id_i(res_rob_id_i),
      .res_taken_i(res_taken_i),
      .res_address_i(res_address_i),
      .flush_valid_o(flush_valid_o),
      .flush_hart_o(flush_hart_o),
      .flush_pc_o(flush_pc_o),
      .flush_ra_exit_o(flush_ra_exit_o),
      .cm_valid_o(cm_valid_o),
      .cm_hart_o(cm_hart_o),
      .cm_ra_o(cm_ra_o),
      .cm_pdst_we_o(cm_pdst_we_o),
      .cm_fp_o(cm_fp_o),
      .cm_rd_o(cm_rd_o),
      .cm_pdst_o(cm_pdst_o),
      .cm_pdst_old_o(cm_pdst_old_o),
      .cm_lq_o(cm_lq_o),
      .cm_lq_idx_o(cm_lq_idx_o),
      .cm_sq_o(cm_sq_o),
      .cm_sq_idx_o(cm_sq_idx_o),
      .cm_br_valid_o(cm_br_valid_o),
      .cm_br_hart_o(cm_br_hart_o),
      .cm_br_bpq_o(cm_br_bpq_o),
      .cm_br_taken_o(cm_br_taken_o),
      .cm_br_target_o(cm_br_target_o),
      .cm_br_kind_o(cm_br_kind_o),
      .cm_br_train_o(cm_br_train_o),
      .rf_rd_valid_o(rf_rd_valid_o),
      .rf_rd_fp_o(rf_rd_fp_o),
      .rf_rd_preg_o(rf_rd_preg_o),
      .rf_rd_data_i(rf_rd_data_i),
      .sq_lk_valid_o(sq_lk_valid_o),
      .sq_lk_idx_o(sq_lk_idx_o),
      .sq_lk_store_i(sq_lk_store_i),
      .sq_lk_addr_i(sq_lk_addr_i),
      .sq_lk_mask_i(sq_lk_mask_i),
      .sq_lk_data_i(sq_lk_data_i),
      .lsu_hold_req_i(lsu_hold_req_i),
      .hold_ack_o(hold_ack_o),
      .drain_req_o(drain_req_o),
      .drain_done_i(drain_done_i),
      .dc_clean_req_o(dc_clean_req_o),
      .dc_clean_hart_o(dc_clean_hart_o),
      .dc_clean_done_i(dc_clean_done_i),
      .ic_inval_req_o(ic_inval_req_o),
      .ic_inval_done_i(ic_inval_done_i),
      .sfence_req_o(sfence_req_o),
      .sfence_hart_o(sfence_hart_o),
      .sfence_vaddr_o(sfence_vaddr_o),
      .sfence_asid_o(sfence_asid_o),
      .sfence_all_addr_o(sfence_all_addr_o),
      .sfence_all_asid_o(sfence_all_asid_o),
      .sfence_done_i(sfence_done_i),
      .sleep_o(sleep_o),
      .wfi_stop_o(wfi_stop_o),
      .frm_o(frm_o),
      .csr_priv_o(csr_priv_o),
      .csr_mprv_o(csr_mprv_o),
      .csr_mpp_o(csr_mpp_o),
      .csr_sum_o(csr_sum_o),
      .csr_mxr_o(csr_mxr_o),
      .csr_satp_sv39_o(csr_satp_sv39_o),
      .csr_satp_asid_o(csr_satp_asid_o),
      .csr_satp_ppn_o(csr_satp_ppn_o),
      .pmp_wr_valid_o(pmp_wr_valid_o),
      .pmp_wr_hart_o(pmp_wr_hart_o),
      .pmp_wr_addr_o(pmp_wr_addr_o),
      .pmp_wr_data_o(pmp_wr_data_o),
      .pmp_rd_hart_o(pmp_rd_hart_o),
      .pmp_rd_addr_o(pmp_rd_addr_o),
      .pmp_rd_data_i(pmp_rd_data_i),
      .ra_mode_i(ra_mode_i),
      .ra_exit_req_i(ra_exit_req_i),
      .ra_exit_pc_i(ra_exit_pc_i),
      .ra_head_valid_o(ra_head_valid_o),
      .ra_head_id_o(ra_head_id_o),
      .ra_head_pc_o(ra_head_pc_o),
      .ra_head_lq_o(ra_head_lq_o),
      .ra_head_dst_we_o(ra_head_dst_we_o),
      .ra_head_dst_fp_o(ra_head_dst_fp_o),
      .ra_head_dst_preg_o(ra_head_dst_preg_o),
      .irq_pending_o(irq_pending_o),
      .err_evt_valid_o(err_evt_valid_o),
      .err_evt_code_o(err_evt_code_o),
      .err_evt_array_o(err_evt_array_o),
      .err_evt_hart_o(err_evt_hart_o),
      .err_evt_addr_o(err_evt_addr_o),
      .trc_valid_o(trc_valid_o),
      .trc_hart_o(trc_hart_o),
      .trc_pc_o(trc_pc_o),
      .trc_insn_o(trc_insn_o),
      .trc_trap_o(trc_trap_o),
      .trc_intr_o(trc_intr_o),
      .trc_cause_o(trc_cause_o),
      .trc_tval_o(trc_tval_o),
      .trc_rd_we_o(trc_rd_we_o),
      .trc_rd_fp_o(trc_rd_fp_o),
      .trc_rd_o(trc_rd_o),
      .trc_rd_data_o(trc_rd_data_o),
      .trc_st_valid_o(trc_st_valid_o),
      .trc_st_addr_o(trc_st_addr_o),
      .trc_st_mask_o(trc_st_mask_o),
      .trc_st_data_o(trc_st_data_o),
      .trc_fflags_o(trc_fflags_o)
  );

  rob_env #(NUM_HARTS) env;
  bit done = 0;

  // PMP CSRs as jc_mmu keeps them, written through the write port and read at once
  logic [XLEN-1:0] pmp_regs[NH][18];
  int pmp_rd_index;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < NH; h++) for (int i = 0; i < 18; i++) pmp_regs[h][i] <= '0;
    end else if (pmp_wr_valid_o && int'(pmp_wr_hart_o) < NH && env.pmp_index(pmp_wr_addr_o) >= 0) begin
      pmp_regs[pmp_wr_hart_o][env.pmp_index(pmp_wr_addr_o)] <= pmp_wr_data_o;
    end
  end
  always_comb begin
    pmp_rd_index  = env.pmp_index(pmp_rd_addr_o);
    pmp_rd_data_i = (int'(pmp_rd_hart_o) < NH && pmp_rd_index >= 0) ?
        pmp_regs[pmp_rd_hart_o][pmp_rd_index] : '0;
  end

  // Hand the outputs to the environment and take its inputs
  function automatic void take_outputs();
    env.rob_row_valid_o = rob_row_valid_o;
    env.rob_row_o = rob_row_o;
    env.rob_used_o = rob_used_o;
    env.head_valid_o = head_valid_o;
    env.head_id_o = head_id_o;
    env.hx_wb_valid_o = hx_wb_valid_o;
    env.hx_wb_inv_o = hx_wb_inv_o;
    env.hx_wb_prd_o = hx_wb_prd_o;
    env.hx_wb_data_o = hx_wb_data_o;
    env.flush_valid_o = flush_valid_o;
    env.flush_ra_exit_o = flush_ra_exit_o;
    env.flush_hart_o = flush_hart_o;
    env.flush_pc_o = flush_pc_o;
    env.cm_valid_o = cm_valid_o;
    env.cm_ra_o = cm_ra_o;
    env.cm_pdst_we_o = cm_pdst_we_o;
    env.cm_fp_o = cm_fp_o;
    env.cm_lq_o = cm_lq_o;
    env.cm_sq_o = cm_sq_o;
    env.cm_hart_o = cm_hart_o;
    env.cm_rd_o = cm_rd_o;
    env.cm_pdst_o = cm_pdst_o;
    env.cm_pdst_old_o = cm_pdst_old_o;
    env.cm_lq_idx_o = cm_lq_idx_o;
    env.cm_sq_idx_o = cm_sq_idx_o;
    env.cm_br_valid_o = cm_br_valid_o;
    env.cm_br_taken_o = cm_br_taken_o;
    env.cm_br_train_o = cm_br_train_o;
    env.cm_br_hart_o = cm_br_hart_o;
    env.cm_br_bpq_o = cm_br_bpq_o;
    env.cm_br_target_o = cm_br_target_o;
    env.cm_br_kind_o = cm_br_kind_o;
    env.rf_rd_valid_o = rf_rd_valid_o;
    env.rf_rd_fp_o = rf_rd_fp_o;
    env.rf_rd_preg_o = rf_rd_preg_o;
    env.sq_lk_valid_o = sq_lk_valid_o;
    env.sq_lk_idx_o = sq_lk_idx_o;
    env.hold_ack_o = hold_ack_o;
    env.drain_req_o = drain_req_o;
    env.dc_clean_req_o = dc_clean_req_o;
    env.dc_clean_hart_o = dc_clean_hart_o;
    env.ic_inval_req_o = ic_inval_req_o;
    env.sfence_req_o = sfence_req_o;
    env.sfence_all_addr_o = sfence_all_addr_o;
    env.sfence_all_asid_o = sfence_all_asid_o;
    env.sfence_hart_o = sfence_hart_o;
    env.sfence_vaddr_o = sfence_vaddr_o;
    env.sfence_asid_o = sfence_asid_o;
    env.sleep_o = sleep_o;
    env.wfi_stop_o = wfi_stop_o;
    env.frm_o = frm_o;
    env.csr_priv_o = csr_priv_o;
    env.csr_mprv_o = csr_mprv_o;
    env.csr_mpp_o = csr_mpp_o;
    env.csr_sum_o = csr_sum_o;
    env.csr_mxr_o = csr_mxr_o;
    env.csr_satp_sv39_o = csr_satp_sv39_o;
    env.csr_satp_asid_o = csr_satp_asid_o;
    env.csr_satp_ppn_o = csr_satp_ppn_o;
    env.pmp_wr_valid_o = pmp_wr_valid_o;
    env.pmp_wr_hart_o = pmp_wr_hart_o;
    env.pmp_wr_addr_o = pmp_wr_addr_o;
    env.pmp_wr_data_o = pmp_wr_data_o;
    env.ra_head_valid_o = ra_head_valid_o;
    env.ra_head_id_o = ra_head_id_o;
    env.ra_head_pc_o = ra_head_pc_o;
    env.ra_head_lq_o = ra_head_lq_o;
    env.ra_head_dst_we_o = ra_head_dst_we_o;
    env.ra_head_dst_fp_o = ra_head_dst_fp_o;
    env.ra_head_dst_preg_o = ra_head_dst_preg_o;
    env.irq_pending_o = irq_pending_o;
    env.trc_valid_o = trc_valid_o;
    env.trc_hart_o = trc_hart_o;
    env.trc_trap_o = trc_trap_o;
    env.trc_intr_o = trc_intr_o;
    env.trc_rd_we_o = trc_rd_we_o;
    env.trc_rd_fp_o = trc_rd_fp_o;
    env.trc_st_valid_o = trc_st_valid_o;
    env.trc_pc_o = trc_pc_o;
    env.trc_tval_o = trc_tval_o;
    env.trc_rd_data_o = trc_rd_data_o;
    env.trc_st_addr_o = trc_st_addr_o;
    env.trc_st_data_o = trc_st_data_o;
    env.trc_fflags_o = trc_fflags_o;
    env.trc_insn_o = trc_insn_o;
    env.trc_cause_o = trc_cause_o;
    env.trc_rd_o = trc_rd_o;
    env.trc_st_mask_o = trc_st_mask_o;
    env.err_evt_valid_o = err_evt_valid_o;
    env.err_evt_code_o = err_evt_code_o;
    env.err_evt_array_o = err_evt_array_o;
    env.err_evt_hart_o = err_evt_hart_o;
    env.err_evt_addr_o = err_evt_addr_o;
  endfunction

  function automatic void give_inputs();
    boot_addr_i = env.boot_addr_i;
    hart_id_base_i = env.hart_id_base_i;
    irq_mtip_i = env.irq_mtip_i;
    irq_msip_i = env.irq_msip_i;
    irq_meip_i = env.irq_meip_i;
    irq_seip_i = env.irq_seip_i;
    mtime_i = env.mtime_i;
    cap_commit_i = env.cap_commit_i;
    ds_rob_alloc_i = env.ds_rob_alloc_i;
    ds_hart_i = env.ds_hart_i;
    ds_rob_row_i = env.ds_rob_row_i;
    ds_valid_i = env.ds_valid_i;
    ds_uop_i = env.ds_uop_i;
    ds_pdst_we_i = env.ds_pdst_we_i;
    ds_pdst_i = env.ds_pdst_i;
    ds_pdst_old_i = env.ds_pdst_old_i;
    ds_done_i = env.ds_done_i;
    ds_inv_i = env.ds_inv_i;
    ds_lq_i = env.ds_lq_i;
    ds_sq_i = env.ds_sq_i;
    ds_lq_idx_i = env.ds_lq_idx_i;
    ds_sq_idx_i = env.ds_sq_idx_i;
    ex_cmp_valid_i = env.ex_cmp_valid_i;
    ex_cmp_hart_i = env.ex_cmp_hart_i;
    ex_cmp_rob_id_i = env.ex_cmp_rob_id_i;
    mem_cmp_valid_i = env.mem_cmp_valid_i;
    mem_cmp_exc_i = env.mem_cmp_exc_i;
    mem_cmp_inv_i = env.mem_cmp_inv_i;
    mem_cmp_replay_i = env.mem_cmp_replay_i;
    mem_cmp_hart_i = env.mem_cmp_hart_i;
    mem_cmp_rob_id_i = env.mem_cmp_rob_id_i;
    mem_cmp_cause_i = env.mem_cmp_cause_i;
    mem_cmp_tval_i = env.mem_cmp_tval_i;
    fetch_fault_line_i = env.fetch_fault_line_i;
    mem_cmp_line_i = env.mem_cmp_line_i;
    fp_cmp_valid_i = env.fp_cmp_valid_i;
    fp_cmp_exc_i = env.fp_cmp_exc_i;
    fp_cmp_hart_i = env.fp_cmp_hart_i;
    fp_cmp_rob_id_i = env.fp_cmp_rob_id_i;
    fp_cmp_fflags_i = env.fp_cmp_fflags_i;
    iq_inv_valid_i = env.iq_inv_valid_i;
    iq_inv_hart_i = env.iq_inv_hart_i;
    iq_inv_rob_id_i = env.iq_inv_rob_id_i;
    fq_inv_valid_i = env.fq_inv_valid_i;
    fq_inv_hart_i = env.fq_inv_hart_i;
    fq_inv_rob_id_i = env.fq_inv_rob_id_i;
    hx_valid_i = env.hx_valid_i;
    hx_rd_we_i = env.hx_rd_we_i;
    hx_hart_i = env.hx_hart_i;
    hx_rob_id_i = env.hx_rob_id_i;
    hx_prd_i = env.hx_prd_i;
    hx_rs1_i = env.hx_rs1_i;
    hx_rs2_i = env.hx_rs2_i;
    brk_valid_i = env.brk_valid_i;
    brk_mispredict_i = env.brk_mispredict_i;
    res_taken_i = env.res_taken_i;
    res_hart_i = env.res_hart_i;
    res_rob_id_i = env.res_rob_id_i;
    res_address_i = env.res_address_i;
    rf_rd_data_i = env.rf_rd_data_i;
    sq_lk_store_i = env.sq_lk_store_i;
    sq_lk_addr_i = env.sq_lk_addr_i;
    sq_lk_data_i = env.sq_lk_data_i;
    sq_lk_mask_i = env.sq_lk_mask_i;
    lsu_hold_req_i = env.lsu_hold_req_i;
    drain_done_i = env.drain_done_i;
    dc_clean_done_i = env.dc_clean_done_i;
    ic_inval_done_i = env.ic_inval_done_i;
    sfence_done_i = env.sfence_done_i;
    ra_mode_i = env.ra_mode_i;
    ra_exit_req_i = env.ra_exit_req_i;
    ra_exit_pc_i = env.ra_exit_pc_i;
  endfunction

  task automatic step();
    @(negedge clk_i);
    take_outputs();
    env.cycle();
    give_inputs();
  endtask

  task automatic drain();
    int guard = 0;
    env.drain_begin();
    while (guard < 3000 && env.drain_busy()) begin
      step();
      guard++;
    end
    env.drain_end();
    repeat (8) step();
    env.drain_rows();
  endtask

  task automatic do_reset(int cycles);
    #1 rst_ni = 0;
    repeat (cycles) begin
      @(negedge clk_i);
      take_outputs();
      if (env.any_output()) env.fail("output active in reset");
    end
    env.tb_reset();
    give_inputs();
    @(negedge clk_i);
    rst_ni = 1;
    env.after_reset();
  endtask
  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // ---------------------------------------------------------------- main
  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 16000;
    env = new();
    env.debug = $test$plusargs("debug");
    env.start(seed);
    env.name = $sformatf("tb_jc_rob[%0d]", NH);
    $display("%s: %0d harts, seed %0d, %0d cycles", env.name, NH, seed, cycles);
    give_inputs();
    boot_addr_i = env.boot_addr_i;
    do_reset(4);

    for (int phase = 0; phase < 5; phase++) begin
      env.set_phase(phase);
      $display("%s: phase %0d at cycle %0d", env.name, phase, env.cyc);
      run(cycles / 5);
      if (phase == 2) begin
        // Reset in mid-traffic
        env.count[env.C_RESET]++;
        do_reset(3);
        $display("%s: reset in traffic at cycle %0d", env.name, env.cyc);
      end else begin
        drain();
      end
    end
    drain();
    env.report();
    done = 1;
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 200000;
    repeat (limit) @(posedge clk_i);
    $fatal(1, "tb_jc_rob: watchdog expired after %0d cycles", limit);
  end

endmodule

// Both hart counts in one run
module tb_jc_rob_all;

  tb_jc_rob #(.NUM_HARTS(1)) u_st1 ();
  tb_jc_rob #(.NUM_HARTS(2)) u_smt2 ();

  initial begin
    wait (u_st1.done && u_smt2.done);
    $display("tb_jc_rob: %0d passed, 0 failed", u_st1.env.passed() + u_smt2.env.passed());
    $finish;
  end

endmodule
