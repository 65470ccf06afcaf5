// Rename unit testbench

module tb_jc_ren #(
    parameter int NUM_HARTS = 2,
    parameter int CYCLES = 30000
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  // Port shapes from the unit's port table
  localparam int LANES = 4;
  localparam int POP_W = 3;
  localparam int CNT_W = 6;
  localparam int ICOUNT_W = 8;
  localparam int OFFER_W = 3;
  localparam int OPNDS = LANES * 3;
  localparam int HC = NUM_HARTS * CNT_W;
  localparam int NFILE = 2;
  localparam int PMAX = PREG_INT_N;
  localparam int SNAPS = BR_SNAP_N;
  localparam int IDS = 4096;
  localparam int QCAP_A = IQ_INT_N;
  localparam int QCAP_B = IQ_INT_N;
  localparam int QCAP_M = IQ_MEM_N;
  localparam int QCAP_F = IQ_FP_N;

  // Queue of an operation
  localparam int Q_NONE = 0;
  localparam int Q_A = 1;
  localparam int Q_B = 2;
  localparam int Q_M = 3;
  localparam int Q_F = 4;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  // Design ports
  logic [NUM_HARTS*LANES-1:0] inq_valid_i;
  logic [NUM_HARTS*LANES*DU_W-1:0] inq_uop_i;
  logic [NUM_HARTS*POP_W-1:0] inq_pop_o;
  logic [NUM_HARTS*ICOUNT_W-1:0] icount_i;
  logic [NUM_HARTS-1:0] hart_yield_i;
  logic [HC-1:0]
      cap_rob_i, cap_iqa_i, cap_iqb_i, cap_iqm_i, cap_iqf_i, cap_lq_i, cap_sq_i, cap_snap_i;
  logic [HC-1:0] rob_used_i, iqa_used_i, iqb_used_i, iqm_used_i, iqf_used_i, lq_used_i, sq_used_i;
  logic rob_row_valid_i;
  logic [ROB_ROW_W-1:0] rob_row_i;
  logic [CNT_W-1:0] iqa_free_i, iqb_free_i, iqm_free_i, iqf_free_i;
  logic [OFFER_W-1:0] lq_free_cnt_i, sq_free_cnt_i;
  logic [LANES*LQ_IDX_W-1:0] lq_free_idx_i;
  logic [LANES*SQ_IDX_W-1:0] sq_free_idx_i;
  logic ds_rob_alloc_o;
  logic [HART_W-1:0] ds_hart_o;
  logic [ROB_ROW_W-1:0] ds_rob_row_o;
  logic [LANES-1:0] ds_valid_o;
  logic [LANES*DU_W-1:0] ds_uop_o;
  logic [LANES*BR_MASK_W-1:0] ds_mask_o;
  logic [LANES-1:0] ds_br_snap_o;
  logic [LANES*BR_TAG_W-1:0] ds_br_tag_o;
  logic [LANES-1:0] ds_pdst_we_o;
  logic [LANES*PREG_W-1:0] ds_pdst_o, ds_pdst_old_o;
  logic [OPNDS*PREG_W-1:0] ds_psrc_o;
  logic [OPNDS-1:0] ds_src_ready_o, ds_src_inv_o;
  logic [LANES-1:0] ds_done_o, ds_inv_o, ds_iqa_o, ds_iqb_o, ds_iqm_o, ds_iqf_o, ds_lq_o, ds_sq_o;
  logic [LANES*LQ_IDX_W-1:0] ds_lq_idx_o;
  logic [LANES*SQ_IDX_W-1:0] ds_sq_idx_o;
  logic [INT_WB_PORTS-1:0] wb_int_valid_i, wb_int_inv_i;
  logic [INT_WB_PORTS*PREG_W-1:0] wb_int_preg_i;
  logic [FP_WB_PORTS-1:0] wb_fp_valid_i, wb_fp_inv_i;
  logic [FP_WB_PORTS*PREG_W-1:0] wb_fp_preg_i;
  logic [COMMIT_W-1:0] cm_valid_i, cm_fp_i;
  logic [COMMIT_W*HART_W-1:0] cm_hart_i;
  logic [COMMIT_W*AREG_W-1:0] cm_rd_i;
  logic [COMMIT_W*PREG_W-1:0] cm_pdst_i, cm_pdst_old_i;
  logic brk_valid_i, brk_mispredict_i;
  logic [BR_TAG_W-1:0] brk_tag_i;
  logic flush_valid_i;
  logic [HART_W-1:0] flush_hart_i;
  logic [NUM_HARTS-1:0] ra_enter_i, ra_exit_i, ra_dst_valid_i, ra_dst_fp_i;
  logic [NUM_HARTS*PREG_W-1:0] ra_dst_preg_i;

  jc_ren #(
      .NUM_HARTS(NUM_HARTS)
  ) dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .inq_valid_i(inq_valid_i),
      .inq_uop_i(inq_uop_i),
      .inq_pop_o(inq_pop_o),
      .icount_i(icount_i),
      .hart_yield_i(hart_yield_i),
      .cap_rob_i(cap_rob_i),
      .cap_iqa_i(cap_iqa_i),
      .cap_iqb_i(cap_iqb_i),
      .cap_iqm_i(cap_iqm_i),
      .cap_iqf_i(cap_iqf_i),
      .cap_lq_i(cap_lq_i),
      .cap_sq_i(cap_sq_i),
      .cap_snap_i(cap_snap_i),
      .rob_used_i(rob_used_i),
      .iqa_used_i(iqa_used_i),
      .iqb_used_i(iqb_used_i),
      .iqm_used_i(iqm_used_i),
      .iqf_used_i(iqf_used_i),
      .lq_used_i(lq_used_i),
      .sq_used_i(sq_used_i),
      .rob_row_valid_i(rob_row_valid_i),
      .rob_row_i(rob_row_i),
      .iqa_free_i(iqa_free_i),
      .iqb_free_i(iqb_free_i),
      .iqm_free_i(iqm_free_i),
      .iqf_free_i(iqf_free_i),
      .lq_free_cnt_i(lq_free_cnt_i),
      .lq_free_idx_i(lq_free_idx_i),
      .sq_free_cnt_i(sq_free_cnt_i),
      .sq_free_idx_i(sq_free_idx_i),
      .ds_rob_alloc_o(ds_rob_alloc_o),
      .ds_hart_o(ds_hart_o),
      .ds_rob_row_o(ds_rob_row_o),
      .ds_valid_o(ds_valid_o),
      .ds_uop_o(ds_uop_o),
      .ds_mask_o(ds_mask_o),
      .ds_br_snap_o(ds_br_snap_o),
      .ds_br_tag_o(ds_br_tag_o),
      .ds_pdst_we_o(ds_pdst_we_o),
      .ds_pdst_o(ds_pdst_o),
      .ds_pdst_old_o(ds_pdst_old_o),
      .ds_psrc_o(ds_psrc_o),
      .ds_src_ready_o(ds_src_ready_o),
      .ds_src_inv_o(ds_src_inv_o),
      .ds_done_o(ds_done_o),
      .ds_inv_o(ds_inv_o),
      .ds_iqa_o(ds_iqa_o),
      .ds_iqb_o(ds_iqb_o),
      .ds_iqm_o(ds_iqm_o),
      .ds_iqf_o(ds_iqf_o),
      .ds_lq_o(ds_lq_o),
      .ds_lq_idx_o(ds_lq_idx_o),
      .ds_sq_o(ds_sq_o),
      .ds_sq_idx_o(ds_sq_idx_o),
      .wb_int_valid_i(wb_int_valid_i),
      .wb_int_preg_i(wb_int_preg_i),
      .wb_int_inv_i(wb_int_inv_i),
      .wb_fp_valid_i(wb_fp_valid_i),
      .wb_fp_preg_i(wb_fp_preg_i),
      .wb_fp_inv_i(wb_fp_inv_i),
      .cm_valid_i(cm_valid_i),
      .cm_hart_i(cm_hart_i),
      .cm_fp_i(cm_fp_i),
      .cm_rd_i(cm_rd_i),
      .cm_pdst_i(cm_pdst_i),
      .cm_pdst_old_i(cm_pdst_old_i),
      .brk_valid_i(brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i(brk_tag_i),
      .flush_valid_i(flush_valid_i),
      .flush_hart_i(flush_hart_i),
      .ra_enter_i(ra_enter_i),
      .ra_exit_i(ra_exit_i),
      .ra_dst_valid_i(ra_dst_valid_i),
      .ra_dst_fp_i(ra_dst_fp_i),
      .ra_dst_preg_i(ra_dst_preg_i)
  );

  // Draw from one generator of our own, so that both simulators see the same stream

  longint unsigned rng_state;
  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0];
  endfunction
  function automatic int below(int n);
    return (n <= 1) ? 0 : int'(rnd() % n);
  endfunction
  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  // Bookkeeping of operations, indexed by an ID

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  task automatic fail(string what);
    failed++;
    if (failed <= 20) $display("tb_jc_ren: FAIL cycle %0d: %s", cycle, what);
  endtask

  logic [DU_W-1:0] op_uop[IDS];
  int op_hart[IDS];
  longint op_pop[IDS];
  bit op_dest[IDS];
  bit op_fp[IDS];
  int op_rd[IDS];
  int op_pdst[IDS];
  int op_old[IDS];
  logic [15:0] op_mask[IDS];
  bit op_snap[IDS];
  int op_tag[IDS];
  bit op_misp[IDS];
  longint op_resolve[IDS];
  bit op_done[IDS];
  bit op_inv[IDS];
  longint op_wb[IDS];
  bit op_wb_inv[IDS];
  int op_queue[IDS];
  int op_qn[IDS];
  longint op_issue[IDS];
  bit op_lq[IDS];
  int op_lq_idx[IDS];
  bit op_sq[IDS];
  int op_sq_idx[IDS];
  int op_row[IDS];
  int next_id = 0;
  int seq[2];

  logic [DU_W-1:0] fq[2][$];
  int fq_id[2][$];
  int ren_q[2][$];
  int group_q[2][$];
  int rob_q[2][$];

  // Reference model state
  int m_spec[2][NFILE][AREG_N];
  int m_cmap[2][NFILE][AREG_N];
  int m_ckpt[2][NFILE][AREG_N];
  bit m_ra[2];
  longint m_ra_since[2];
  int m_owner[NFILE][PMAX];
  bit m_ready[NFILE][PMAX];
  bit m_inv[NFILE][PMAX];
  longint m_inv_at[NFILE][PMAX];
  bit s_live[SNAPS];
  int s_hart[SNAPS];
  int s_map[SNAPS][NFILE][AREG_N];
  bit s_rec[SNAPS][NFILE][PMAX];
  bit s_older[SNAPS][SNAPS];
  int s_id[SNAPS];

  // Queues, LQ, SQ and ROB occupancy
  int occ_rob[2], occ_a[2], occ_b[2], occ_m[2], occ_f[2], occ_lq[2], occ_sq[2];
  bit lq_busy[LQ_N];
  bit sq_busy[SQ_N];
  bit row_busy[ROB_ROWS];
  int row_left[ROB_ROWS];
  int row_hart[ROB_ROWS];
  // Caps by resource: ROB, queue A, queue B, memory queue, FP queue, LQ, SQ, snapshots
  localparam int RES_N = 8;
  int caps[2][RES_N];

  // Coverage
  int
      cov_groups,
      cov_ops,
      cov_misp,
      cov_nested,
      cov_cross,
      cov_correct,
      cov_flush,
      cov_enter,
      cov_exit,
      cov_inv_done,
      cov_commit,
      cov_in_group,
      cov_capped,
      cov_split_cap,
      cov_reset,
      cov_ra_dispatch;
  int cov_pseudo;

  // Registers freed by a younger recovery of a hart, for the nested scenario
  bit freed_by_young[2][NFILE][PMAX];

  function automatic int npreg(int file);
    return file ? PREG_FP_N : PREG_INT_N;
  endfunction

  // Decoded micro-op fields

  function automatic int f_fu(logic [DU_W-1:0] u);
    return int'(u[DU_FU_LSB+:DU_FU_W]);
  endfunction
  function automatic bit f_exc(logic [DU_W-1:0] u);
    return u[DU_EXC_BIT];
  endfunction
  function automatic bit f_known(logic [DU_W-1:0] u);
    int fu = f_fu(u);
    return fu <= FU_SYS;
  endfunction
  function automatic bit f_dest(logic [DU_W-1:0] u);
    return u[DU_RD_WE_BIT] && !f_exc(u) && f_known(u) &&
        (u[DU_RD_FP_BIT] || u[DU_RD_LSB+:AREG_W] != 0);
  endfunction
  function automatic bit f_branch(logic [DU_W-1:0] u);
    return !f_exc(u) && f_fu(u) == FU_BRU;
  endfunction
  function automatic bit f_supp(logic [DU_W-1:0] u);
    int fu = f_fu(u);
    return f_exc(u) || fu == FU_CSR || fu == FU_SYS || fu == FU_AMO;
  endfunction
  function automatic bit f_src_en(logic [DU_W-1:0] u, int s);
    case (s)
      0: return u[DU_RS1_EN_BIT];
      1: return u[DU_RS2_EN_BIT];
      default: return u[DU_RS3_EN_BIT];
    endcase
  endfunction
  function automatic int f_src_fp(logic [DU_W-1:0] u, int s);
    case (s)
      0: return u[DU_RS1_FP_BIT];
      1: return u[DU_RS2_FP_BIT];
      default: return 1;
    endcase
  endfunction
  function automatic int f_src(logic [DU_W-1:0] u, int s);
    case (s)
      0: return int'(u[DU_RS1_LSB+:AREG_W]);
      1: return int'(u[DU_RS2_LSB+:AREG_W]);
      default: return int'(u[DU_RS3_LSB+:AREG_W]);
    endcase
  endfunction
  function automatic int f_queue(logic [DU_W-1:0] u);
    if (f_exc(u)) return Q_NONE;
    case (f_fu(
        u
    ))
      FU_ALU: return Q_A;
      FU_BRU, FU_MUL: return Q_A;
      FU_DIV, FU_CSR, FU_SYS: return Q_B;
      FU_LOAD, FU_STORE, FU_AMO: return Q_M;
      FU_FPU, FU_FDIV: return Q_F;
      default: return Q_NONE;
    endcase
  endfunction

  // Random operations

  function automatic int pick_reg();
    return chance(60) ? below(8) : below(32);
  endfunction

  function automatic logic [DU_W-1:0] make_uop(int hart);
    logic [DU_W-1:0] u = '0;
    int r = below(100);
    int fu;
    bit rd_we = 1'b0, rd_fp = 1'b0, s1 = 1'b0, s1fp = 1'b0, s2 = 1'b0, s2fp = 1'b0, s3 = 1'b0;
    if (r < 34) begin
      fu = FU_ALU;
      rd_we = 1;
      s1 = 1;
      s2 = chance(60);
    end else if (r < 50) begin
      fu = FU_BRU;
      rd_we = chance(25);
      s1 = 1;
      s2 = !rd_we;
    end else if (r < 54) begin
      fu = FU_MUL;
      rd_we = 1;
      s1 = 1;
      s2 = 1;
    end else if (r < 56) begin
      fu = FU_DIV;
      rd_we = 1;
      s1 = 1;
      s2 = 1;
    end else if (r < 70) begin
      fu = FU_LOAD;
      rd_we = 1;
      rd_fp = chance(20);
      s1 = 1;
    end else if (r < 80) begin
      fu   = FU_STORE;
      s1   = 1;
      s2   = 1;
      s2fp = chance(20);
    end else if (r < 82) begin
      fu = FU_AMO;
      rd_we = 1;
      s1 = 1;
      s2 = 1;
    end else if (r < 91) begin
      fu = FU_FPU;
      rd_we = 1;
      rd_fp = chance(80);
      s1 = 1;
      s1fp = chance(80);
      s2 = chance(70);
      s2fp = 1;
      s3 = chance(30);
    end else if (r < 93) begin
      fu = FU_FDIV;
      rd_we = 1;
      rd_fp = 1;
      s1 = 1;
      s1fp = 1;
      s2 = 1;
      s2fp = 1;
    end else if (r < 96) begin
      fu = FU_CSR;
      rd_we = 1;
      s1 = chance(70);
    end else if (r < 98) begin
      fu = FU_SYS;
      s1 = chance(20);
    end else begin
      fu = FU_NONE;
      rd_we = chance(50);
    end
    u[DU_FU_LSB+:DU_FU_W] = fu[DU_FU_W-1:0];
    u[DU_RD_WE_BIT] = rd_we;
    u[DU_RD_FP_BIT] = rd_fp;
    u[DU_RD_LSB+:AREG_W] = AREG_W'(pick_reg());
    u[DU_RS1_EN_BIT] = s1;
    u[DU_RS1_FP_BIT] = s1fp;
    u[DU_RS1_LSB+:AREG_W] = AREG_W'(pick_reg());
    u[DU_RS2_EN_BIT] = s2;
    u[DU_RS2_FP_BIT] = s2fp;
    u[DU_RS2_LSB+:AREG_W] = AREG_W'(pick_reg());
    u[DU_RS3_EN_BIT] = s3;
    u[DU_RS3_LSB+:AREG_W] = AREG_W'(pick_reg());
    u[DU_EXC_BIT] = chance(1);
    u[DU_IMM_LSB+:DU_IMM_W] = rnd();
    u[DU_PC_LSB+:PC_W] = {9'd0, rnd()};
    u[DU_INSN_LSB+:INSN_W] = {hart[0], seq[hart][30:0]};
    seq[hart]++;
    return u;
  endfunction

  // Model reset

  task automatic model_reset();
    for (int h = 0; h < 2; h++) begin
      for (int f = 0; f < NFILE; f++) begin
        for (int a = 0; a < AREG_N; a++) begin
          m_spec[h][f][a] = (f == 0 && a == 0) ? 0 : h * AREG_N + a;
          m_cmap[h][f][a] = m_spec[h][f][a];
          m_ckpt[h][f][a] = m_spec[h][f][a];
        end
      end
      m_ra[h] = 1'b0;
      fq[h].delete();
      fq_id[h].delete();
      ren_q[h].delete();
      group_q[h].delete();
      rob_q[h].delete();
      occ_rob[h] = 0;
      occ_a[h]   = 0;
      occ_b[h]   = 0;
      occ_m[h]   = 0;
      occ_f[h]   = 0;
      occ_lq[h]  = 0;
      occ_sq[h]  = 0;
    end
    for (int f = 0; f < NFILE; f++) begin
      for (int p = 0; p < PMAX; p++) begin
        m_owner[f][p] = (p < npreg(f)) ? -1 : -2;
        m_ready[f][p] = 1'b1;
        m_inv[f][p] = 1'b0;
        m_inv_at[f][p] = 0;
        freed_by_young[0][f][p] = 0;
        freed_by_young[1][f][p] = 0;
      end
      if (f == 0) m_owner[0][0] = -2;
      for (int h = 0; h < NUM_HARTS; h++) begin
        for (int a = (f == 0) ? 1 : 0; a < AREG_N; a++) m_owner[f][h*AREG_N+a] = h;
      end
    end
    for (int s = 0; s < SNAPS; s++) s_live[s] = 1'b0;
    for (int i = 0; i < LQ_N; i++) lq_busy[i] = 1'b0;
    for (int i = 0; i < SQ_N; i++) sq_busy[i] = 1'b0;
    for (int i = 0; i < ROB_ROWS; i++) row_busy[i] = 1'b0;
  endtask

  // Kills in the model and the surrounding units

  task automatic release_op(int id);
    int h = op_hart[id];
    case (op_queue[id])
      Q_A: occ_a[h]--;
      Q_B: occ_b[h]--;
      Q_M: occ_m[h] -= op_qn[id];
      Q_F: occ_f[h]--;
      default: ;
    endcase
    op_queue[id] = Q_NONE;
    if (op_lq[id]) begin
      lq_busy[op_lq_idx[id]] = 1'b0;
      occ_lq[h]--;
      op_lq[id] = 1'b0;
    end
    if (op_sq[id]) begin
      sq_busy[op_sq_idx[id]] = 1'b0;
      occ_sq[h]--;
      op_sq[id] = 1'b0;
    end
    row_left[op_row[id]]--;
    if (row_left[op_row[id]] == 0) begin
      row_busy[op_row[id]] = 1'b0;
      occ_rob[row_hart[op_row[id]]]--;
    end
  endtask

  // Remove the hart's operations selected by a mask bit, or all of them
  task automatic kill_ops(int h, bit all, int tag);
    int keep[$];
    keep.delete();
    for (int i = 0; i < rob_q[h].size(); i++) begin
      int id = rob_q[h][i];
      if (all || op_mask[id][tag]) release_op(id);
      else keep.push_back(id);
    end
    rob_q[h] = keep;
    ren_q[h].delete();
    group_q[h].delete();
    fq[h].delete();
    fq_id[h].delete();
  endtask

  task automatic model_free(int h, int f, int p);
    if (m_owner[f][p] == h) m_owner[f][p] = -1;
  endtask

  function automatic bit ckpt_holds(int h, int f, int p);
    if (!m_ra[h]) return 1'b0;
    for (int a = (f == 0) ? 1 : 0; a < AREG_N; a++) if (m_ckpt[h][f][a] == p) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit map_holds(int h, int f, int p);
    for (int a = (f == 0) ? 1 : 0; a < AREG_N; a++) if (m_cmap[h][f][a] == p) return 1'b1;
    return 1'b0;
  endfunction

  task automatic release_snaps(int h);
    for (int s = 0; s < SNAPS; s++) if (s_live[s] && s_hart[s] == h) s_live[s] = 1'b0;
  endtask

  // Restore a flushed hart from its committed map and free what that map does not hold
  task automatic model_flush(int h);
    for (int f = 0; f < NFILE; f++) begin
      for (int p = 0; p < npreg(f); p++) begin
        if (m_owner[f][p] == h && !map_holds(h, f, p) && !ckpt_holds(h, f, p)) m_owner[f][p] = -1;
      end
      for (int a = 0; a < AREG_N; a++) m_spec[h][f][a] = m_cmap[h][f][a];
    end
    release_snaps(h);
    kill_ops(h, 1'b1, 0);
  endtask

  // Restore an exiting hart from its checkpoint and free everything else
  task automatic model_exit(int h);
    for (int f = 0; f < NFILE; f++) begin
      for (int p = 0; p < npreg(f); p++) begin
        if (m_owner[f][p] == h && !ckpt_holds(h, f, p)) m_owner[f][p] = -1;
      end
      for (int a = 0; a < AREG_N; a++) begin
        m_spec[h][f][a] = m_ckpt[h][f][a];
        m_cmap[h][f][a] = m_ckpt[h][f][a];
      end
    end
    m_ra[h] = 1'b0;
    release_snaps(h);
    kill_ops(h, 1'b1, 0);
  endtask

  // Restore from the snapshot and free the recorded registers the hart still owns
  task automatic model_recover(int t);
    int h = s_hart[t];
    for (int f = 0; f < NFILE; f++) begin
      for (int p = 0; p < npreg(f); p++) begin
        if (s_rec[t][f][p] && m_owner[f][p] != h && freed_by_young[h][f][p] && m_owner[f][p] >= 0)
          cov_cross++;
        if (s_rec[t][f][p] && m_owner[f][p] == h && !ckpt_holds(h, f, p)) begin
          m_owner[f][p] = -1;
          freed_by_young[h][f][p] = 1'b1;
        end
      end
      for (int a = 0; a < AREG_N; a++) m_spec[h][f][a] = s_map[t][f][a];
    end
    for (int s = 0; s < SNAPS; s++) begin
      if (s_live[s] && s_older[s][t]) begin
        s_live[s] = 1'b0;
        cov_nested++;
      end
    end
    s_live[t] = 1'b0;
    kill_ops(h, 1'b0, t);
  endtask

  // Inputs of one cycle, chosen from the model state

  int cm_ids[$];
  int wb_ids[$];
  int brk_id;
  int flush_h;
  int exit_h[2];
  int enter_h[2];
  int enter_id[2];
  int yield_pct;
  int row_pick;

  task automatic choose_caps();
    for (int h = 0; h < 2; h++) begin
      if (chance(30)) begin
        caps[h][0] = 2 + below(6);
        caps[h][1] = 2 + below(8);
        caps[h][2] = 2 + below(8);
        caps[h][3] = 3 + below(8);
        caps[h][4] = 2 + below(8);
        caps[h][5] = 2 + below(10);
        caps[h][6] = 2 + below(8);
        caps[h][7] = 1 + below(4);

        // Often leave one integer queue wide open, so that the split must keep to the other cap
        if (chance(50)) caps[h][1+below(2)] = 15;
      end else begin
        caps[h][0] = 24;
        caps[h][1] = 15;
        caps[h][2] = 15;
        caps[h][3] = 18;
        caps[h][4] = 15;
        caps[h][5] = 24;
        caps[h][6] = 18;
        caps[h][7] = 12;
      end
    end
  endtask

  task automatic drive_inputs();
    int slots;
    int n_int, n_fp;
    int lq_n, sq_n;
    int first;
    int h0;
    logic [LANES*LQ_IDX_W-1:0] lq_idx;
    logic [LANES*SQ_IDX_W-1:0] sq_idx;

    cm_ids.delete();
    wb_ids.delete();
    brk_id   = -1;
    flush_h  = -1;
    exit_h   = '{0, 0};
    enter_h  = '{0, 0};
    enter_id = '{-1, -1};

    // Refill the instruction queues
    for (int h = 0; h < NUM_HARTS; h++) begin
      while (fq[h].size() < 8) begin
        fq[h].push_back(make_uop(h));
        fq_id[h].push_back(0);
      end
    end

    // Runahead entry and exit
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (!m_ra[h] && rob_q[h].size() > 0 && !op_done[rob_q[h][0]] && chance(1)) begin
        enter_h[h]  = 1;
        enter_id[h] = rob_q[h][0];
      end else if (m_ra[h] && cycle - m_ra_since[h] > 20 && chance(3)) begin
        exit_h[h] = 1;
      end
    end

    // One branch resolution
    begin
      int cand[$];
      for (int h = 0; h < NUM_HARTS; h++) begin
        for (int i = 0; i < rob_q[h].size(); i++) begin
          int id = rob_q[h][i];
          if (op_snap[id] && op_resolve[id] <= cycle) cand.push_back(id);
        end
      end
      if (cand.size() > 0 && chance(60)) brk_id = cand[below(cand.size())];
    end

    // Hart flush at the head
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (flush_h < 0 && !exit_h[h] && rob_q[h].size() > 0 && chance(1) && chance(40)) flush_h = h;
    end
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (exit_h[h] && flush_h < 0 && chance(80)) flush_h = h;
    end

    // Commit up to four, in order within each hart, with alternating priority
    slots = COMMIT_W;
    h0 = int'(cycle % NUM_HARTS);
    for (int j = 0; j < NUM_HARTS; j++) begin
      int h = (h0 + j) % NUM_HARTS;
      int limit = 1 + below(4);
      for (int i = 0; i < rob_q[h].size() && slots > 0 && limit > 0; i++) begin
        int id = rob_q[h][i];
        if (!op_done[id] || op_snap[id] || enter_h[h] || exit_h[h]) break;
        if (flush_h == h && chance(50)) break;
        cm_ids.push_back(id);
        slots--;
        limit--;
      end
    end

    // Writebacks of live operations, none of them killed this cycle
    n_int = 0;
    n_fp  = 0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      for (int i = 0; i < rob_q[h].size(); i++) begin
        int id = rob_q[h][i];
        bit killed = (flush_h == h) || exit_h[h] || (enter_h[h] && id == enter_id[h]);
        if (brk_id >= 0 && op_misp[brk_id] && op_hart[brk_id] == h && op_mask[id][op_tag[brk_id]])
          killed = 1'b1;
        if (!op_done[id] && op_wb[id] >= 0 && op_wb[id] <= cycle && !killed) begin
          if (op_dest[id] && !op_fp[id] && n_int < INT_WB_PORTS) begin
            wb_ids.push_back(id);
            n_int++;
          end else if (op_dest[id] && op_fp[id] && n_fp < FP_WB_PORTS) begin
            wb_ids.push_back(id);
            n_fp++;
          end else if (!op_dest[id]) begin
            wb_ids.push_back(id);
          end
        end
      end
    end

    // Drive the instruction queues
    inq_valid_i <= '0;
    inq_uop_i   <= '0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      int shown = chance(10) ? below(4) : 4;
      for (int k = 0; k < LANES && k < fq[h].size() && k < shown; k++) begin
        inq_valid_i[h*LANES+k] <= 1'b1;
        inq_uop_i[(h*LANES+k)*DU_W+:DU_W] <= fq[h][k];
      end
      icount_i[h*ICOUNT_W+:ICOUNT_W] <= ICOUNT_W'(rob_q[h].size() + ren_q[h].size() + below(8));
      hart_yield_i[h] <= chance(yield_pct);
    end

    // Caps and usage
    for (int h = 0; h < NUM_HARTS; h++) begin
      cap_rob_i[h*CNT_W+:CNT_W]  <= CNT_W'(caps[h][0]);
      cap_iqa_i[h*CNT_W+:CNT_W]  <= CNT_W'(caps[h][1]);
      cap_iqb_i[h*CNT_W+:CNT_W]  <= CNT_W'(caps[h][2]);
      cap_iqm_i[h*CNT_W+:CNT_W]  <= CNT_W'(caps[h][3]);
      cap_iqf_i[h*CNT_W+:CNT_W]  <= CNT_W'(caps[h][4]);
      cap_lq_i[h*CNT_W+:CNT_W]   <= CNT_W'(caps[h][5]);
      cap_sq_i[h*CNT_W+:CNT_W]   <= CNT_W'(caps[h][6]);
      cap_snap_i[h*CNT_W+:CNT_W] <= CNT_W'(caps[h][7]);
      rob_used_i[h*CNT_W+:CNT_W] <= CNT_W'(occ_rob[h]);
      iqa_used_i[h*CNT_W+:CNT_W] <= CNT_W'(occ_a[h]);
      iqb_used_i[h*CNT_W+:CNT_W] <= CNT_W'(occ_b[h]);
      iqm_used_i[h*CNT_W+:CNT_W] <= CNT_W'(occ_m[h]);
      iqf_used_i[h*CNT_W+:CNT_W] <= CNT_W'(occ_f[h]);
      lq_used_i[h*CNT_W+:CNT_W]  <= CNT_W'(occ_lq[h]);
      sq_used_i[h*CNT_W+:CNT_W]  <= CNT_W'(occ_sq[h]);
    end

    // Free space, sometimes withheld
    begin
      int ta = 0, tb = 0, tm = 0, tf = 0;
      for (int h = 0; h < NUM_HARTS; h++) begin
        ta += occ_a[h];
        tb += occ_b[h];
        tm += occ_m[h];
        tf += occ_f[h];
      end
      iqa_free_i <= CNT_W'(chance(5) ? 0 : QCAP_A - ta);
      iqb_free_i <= CNT_W'(chance(5) ? 0 : QCAP_B - tb);
      iqm_free_i <= CNT_W'(chance(5) ? 0 : QCAP_M - tm);
      iqf_free_i <= CNT_W'(chance(5) ? 0 : QCAP_F - tf);
    end
    lq_n   = 0;
    lq_idx = '0;
    first  = below(LQ_N);
    for (int i = 0; i < LQ_N && lq_n < LANES; i++) begin
      int e = (first + i) % LQ_N;
      if (!lq_busy[e]) begin
        lq_idx[lq_n*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'(e);
        lq_n++;
      end
    end
    sq_n   = 0;
    sq_idx = '0;
    first  = below(SQ_N);
    for (int i = 0; i < SQ_N && sq_n < LANES; i++) begin
      int e = (first + i) % SQ_N;
      if (!sq_busy[e]) begin
        sq_idx[sq_n*SQ_IDX_W+:SQ_IDX_W] = SQ_IDX_W'(e);
        sq_n++;
      end
    end
    lq_free_cnt_i <= OFFER_W'(chance(5) ? below(lq_n + 1) : lq_n);
    sq_free_cnt_i <= OFFER_W'(chance(5) ? below(sq_n + 1) : sq_n);
    lq_free_idx_i <= lq_idx;
    sq_free_idx_i <= sq_idx;
    row_pick = -1;
    first = below(ROB_ROWS);
    for (int i = 0; i < ROB_ROWS; i++) begin
      if (row_pick < 0 && !row_busy[(first+i)%ROB_ROWS]) row_pick = (first + i) % ROB_ROWS;
    end
    rob_row_valid_i <= (row_pick >= 0) && !chance(5);
    rob_row_i <= ROB_ROW_W'((row_pick >= 0) ? row_pick : 0);

    // Writeback ports
    wb_int_valid_i <= '0;
    wb_int_inv_i <= '0;
    wb_int_preg_i <= '0;
    wb_fp_valid_i <= '0;
    wb_fp_inv_i <= '0;
    wb_fp_preg_i <= '0;
    n_int = 0;
    n_fp  = 0;
    foreach (wb_ids[i]) begin
      int id = wb_ids[i];
      if (!op_dest[id]) continue;
      if (op_fp[id]) begin
        wb_fp_valid_i[n_fp] <= 1'b1;
        wb_fp_inv_i[n_fp] <= op_wb_inv[id];
        wb_fp_preg_i[n_fp*PREG_W+:PREG_W] <= PREG_W'(op_pdst[id]);
        n_fp++;
      end else begin
        wb_int_valid_i[n_int] <= 1'b1;
        wb_int_inv_i[n_int] <= op_wb_inv[id];
        wb_int_preg_i[n_int*PREG_W+:PREG_W] <= PREG_W'(op_pdst[id]);
        n_int++;
      end
    end

    // Give a commit slot to each operation that renamed a destination
    cm_valid_i <= '0;
    cm_fp_i <= '0;
    cm_hart_i <= '0;
    cm_rd_i <= '0;
    cm_pdst_i <= '0;
    cm_pdst_old_i <= '0;
    begin
      int c = 0;
      foreach (cm_ids[i]) begin
        int id = cm_ids[i];
        if (op_dest[id]) begin
          cm_valid_i[c] <= 1'b1;
          cm_fp_i[c] <= op_fp[id];
          cm_hart_i[c*HART_W+:HART_W] <= HART_W'(op_hart[id]);
          cm_rd_i[c*AREG_W+:AREG_W] <= AREG_W'(op_rd[id]);
          cm_pdst_i[c*PREG_W+:PREG_W] <= PREG_W'(op_pdst[id]);
          cm_pdst_old_i[c*PREG_W+:PREG_W] <= PREG_W'(op_old[id]);
        end
        c++;
      end
    end

    // Kill bus and runahead
    brk_valid_i <= brk_id >= 0;
    brk_mispredict_i <= (brk_id >= 0) ? op_misp[brk_id] : chance(50);
    brk_tag_i <= BR_TAG_W'((brk_id >= 0) ? op_tag[brk_id] : below(SNAPS));
    flush_valid_i <= flush_h >= 0;
    flush_hart_i <= HART_W'((flush_h >= 0) ? flush_h : below(NUM_HARTS));
    for (int h = 0; h < NUM_HARTS; h++) begin
      ra_enter_i[h] <= enter_h[h];
      ra_exit_i[h] <= exit_h[h];
      ra_dst_valid_i[h] <= enter_h[h] && op_dest[enter_id[h]];
      ra_dst_fp_i[h] <= enter_h[h] && op_fp[enter_id[h]];
      ra_dst_preg_i[h*PREG_W+:PREG_W] <= PREG_W'(enter_h[h] ? op_pdst[enter_id[h]] : 0);
    end
  endtask

  // Checks of the design state against the model, once a cycle

  bit spec_due[2];
  longint caps_since;
  longint last_dispatch;
  bit draining;

  // Registers the DS stage holds, allocated before the model sees them
  function automatic bit in_ds(int f, int p, int h);
    if (!dut.u_ds.ds_valid_q || int'(dut.u_ds.hart_q) != h) return 1'b0;
    for (int k = 0; k < LANES; k++) begin
      logic [DU_W-1:0] u = dut.u_ds.uop_q[k*DU_W+:DU_W];
      if (dut.u_ds.lane_q[k] && f_dest(
              u
          ) && int'(u[DU_RD_FP_BIT]) == f && int'(dut.u_ds.pdst_q[k*PREG_W+:PREG_W]) == p)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_file(int f);
    logic [PMAX-1:0] free_v, pooled, own[2], ready_v, inv_v;
    logic [NUM_HARTS*AREG_N*PREG_W-1:0] spec, cmap, ckpt;
    int ent, head, count, n;
    bit ok = 1'b1;
    free_v  = '0;
    pooled  = '0;
    own[0]  = '0;
    own[1]  = '0;
    ready_v = '0;
    inv_v   = '0;
    if (f == 0) begin
      free_v[PREG_INT_N-1:0] = dut.u_int.u_free.free_q;
      for (int h = 0; h < NUM_HARTS; h++)
      own[h][PREG_INT_N-1:0] = dut.u_int.u_free.owned_q[h*PREG_INT_N+:PREG_INT_N];
      head  = int'(dut.u_int.u_free.u_pool.head_q);
      count = int'(dut.u_int.u_free.u_pool.count_q);
      for (int i = 0; i < count; i++) begin
        ent = int'(dut.u_int.u_free.u_pool.ent_q[((head+i)%16)*PREG_W+:PREG_W]);
        if (pooled[ent]) begin
          ok = 1'b0;
          fail($sformatf("int p%0d pooled twice", ent));
        end
        pooled[ent] = 1'b1;
      end
      spec = dut.u_int.u_map.spec_q;
      cmap = dut.u_int.u_map.cmap_q;
      ckpt = dut.u_int.u_map.ckpt_q;
      ready_v[PREG_INT_N-1:0] = dut.u_int_busy.ready_q;
      inv_v[PREG_INT_N-1:0] = dut.u_int_busy.inv_q;
    end else begin
      free_v[PREG_FP_N-1:0] = dut.u_fp.u_free.free_q;
      for (int h = 0; h < NUM_HARTS; h++)
      own[h][PREG_FP_N-1:0] = dut.u_fp.u_free.owned_q[h*PREG_FP_N+:PREG_FP_N];
      head  = int'(dut.u_fp.u_free.u_pool.head_q);
      count = int'(dut.u_fp.u_free.u_pool.count_q);
      for (int i = 0; i < count; i++) begin
        ent = int'(dut.u_fp.u_free.u_pool.ent_q[((head+i)%16)*PREG_W+:PREG_W]);
        if (pooled[ent]) begin
          ok = 1'b0;
          fail($sformatf("fp p%0d pooled twice", ent));
        end
        pooled[ent] = 1'b1;
      end
      spec = dut.u_fp.u_map.spec_q;
      cmap = dut.u_fp.u_map.cmap_q;
      ckpt = dut.u_fp.u_map.ckpt_q;
      ready_v[PREG_FP_N-1:0] = dut.u_fp_busy.ready_q;
      inv_v[PREG_FP_N-1:0] = dut.u_fp_busy.inv_q;
    end

    // Check that each register is free, pooled or owned by one hart, never two of them
    for (int p = 0; p < npreg(f); p++) begin
      n = int'(free_v[p]) + int'(pooled[p]) + int'(own[0][p]) + int'(own[1][p]);
      if (m_owner[f][p] == -2) begin
        if (n != 0) begin
          ok = 1'b0;
          fail($sformatf("file %0d reserved p%0d is in use", f, p));
        end
      end else if (n != 1) begin
        ok = 1'b0;
        fail($sformatf(
             "file %0d p%0d: free %0d pooled %0d owned %0d/%0d",
             f,
             p,
             free_v[p],
             pooled[p],
             own[0][p],
             own[1][p]
             ));
      end

      // Ownership against the model
      if (m_owner[f][p] >= 0 && !own[m_owner[f][p]][p]) begin
        ok = 1'b0;
        fail($sformatf(
             "file %0d p%0d: model gives it to hart %0d, design does not", f, p, m_owner[f][p]));
      end
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (own[h][p] && m_owner[f][p] != h && !(m_owner[f][p] == -1 && in_ds(f, p, h))) begin
          ok = 1'b0;
          fail($sformatf(
               "file %0d p%0d: design gives it to hart %0d, model to %0d", f, p, h, m_owner[f][p]));
        end
      end
      if ((free_v[p] || pooled[p]) && m_owner[f][p] != -1) begin
        ok = 1'b0;
        fail($sformatf(
             "file %0d p%0d free in the design, owned by %0d in the model", f, p, m_owner[f][p]));
      end

      // Ready and INV of registers the model holds
      if (m_owner[f][p] >= 0 && !(f == 0 && p == 0)) begin
        if (ready_v[p] != m_ready[f][p] || inv_v[p] != m_inv[f][p]) begin
          ok = 1'b0;
          fail($sformatf(
               "file %0d p%0d ready/INV %0d/%0d, model %0d/%0d",
               f,
               p,
               ready_v[p],
               inv_v[p],
               m_ready[f][p],
               m_inv[f][p]
               ));
        end
      end
    end

    // Maps
    for (int h = 0; h < NUM_HARTS; h++) begin
      bit spec_now = !(dut.u_ds.ds_valid_q && int'(dut.u_ds.hart_q) == h);
      for (int a = (f == 0) ? 1 : 0; a < AREG_N; a++) begin
        if (int'(cmap[(h*AREG_N+a)*PREG_W+:PREG_W]) != m_cmap[h][f][a]) begin
          ok = 1'b0;
          fail($sformatf(
               "hart %0d file %0d committed map x%0d: p%0d, model p%0d",
               h,
               f,
               a,
               cmap[(h*AREG_N+a)*PREG_W+:PREG_W],
               m_cmap[h][f][a]
               ));
        end
        if (m_ra[h] && int'(ckpt[(h*AREG_N+a)*PREG_W+:PREG_W]) != m_ckpt[h][f][a]) begin
          ok = 1'b0;
          fail($sformatf(
               "hart %0d file %0d checkpoint x%0d: p%0d, model p%0d",
               h,
               f,
               a,
               ckpt[(h*AREG_N+a)*PREG_W+:PREG_W],
               m_ckpt[h][f][a]
               ));
        end
        if ((spec_now || spec_due[h]) &&
            int'(spec[(h*AREG_N+a)*PREG_W+:PREG_W]) != m_spec[h][f][a]) begin
          ok = 1'b0;
          fail($sformatf(
               "hart %0d file %0d map x%0d: p%0d, model p%0d%s",
               h,
               f,
               a,
               spec[(h*AREG_N+a)*PREG_W+:PREG_W],
               m_spec[h][f][a],
               spec_due[h] ? " after a recovery" : ""
               ));
        end
      end
    end
    if (ok) passed++;
  endtask

  // Follow the events of one cycle in the model and check every output

  task automatic check_pops(bit [1:0] killed);
    int popped = 0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      int n = int'(inq_pop_o[h*POP_W+:POP_W]);
      int shown = 0, cut = 0, br = 0;
      for (int k = 0; k < LANES; k++) if (inq_valid_i[h*LANES+k]) shown++;
      for (int k = 0; k < shown; k++) begin
        if (f_branch(fq[h][k])) begin
          if (br == 2) break;
          br++;
        end
        cut++;
      end
      if (n == 0) continue;
      popped++;
      if (n != cut) fail($sformatf("hart %0d popped %0d of %0d, group is %0d", h, n, shown, cut));
      if (killed[h]) fail($sformatf("hart %0d popped in its kill cycle", h));
      group_q[h].push_back(n);
      for (int k = 0; k < n; k++) begin
        int id = next_id;
        next_id = (next_id + 1) % IDS;
        op_uop[id] = fq[h].pop_front();
        void'(fq_id[h].pop_front());
        op_hart[id] = h;
        op_pop[id]  = cycle;
        ren_q[h].push_back(id);
      end
    end
    if (popped > 1) fail("two harts popped in one cycle");
  endtask

  task automatic check_dispatch();
    int h = int'(ds_hart_o);
    int n = 0;
    int row = int'(ds_rob_row_o);
    logic [15:0] live_mask = '0;
    logic [15:0] group_tags = '0;
    int need[RES_N];
    int occ[RES_N];
    int lq_j = 0, sq_j = 0;
    bit ok = 1'b1;

    for (int k = 0; k < LANES; k++) if (ds_valid_o[k]) n = k + 1;
    for (int k = 0; k < n; k++) if (!ds_valid_o[k]) fail("dispatch lanes are not a prefix");
    if (group_q[h].size() == 0 || group_q[h][0] != n) begin
      fail($sformatf(
           "hart %0d dispatched %0d lanes, popped group has %0d",
           h,
           n,
           group_q[h].size() ? group_q[h][0] : -1
           ));
      return;
    end
    void'(group_q[h].pop_front());
    if (!rob_row_valid_i || row != int'(rob_row_i)) fail("ROB row not the one offered");
    cov_groups++;
    last_dispatch = cycle;

    for (int s = 0; s < SNAPS; s++) if (s_live[s] && s_hart[s] == h) live_mask[s] = 1'b1;

    // Check that a group fits the hart's caps, unless the hart held none of the resource
    for (int r = 0; r < RES_N; r++) need[r] = 0;
    need[0] = 1;
    for (int k = 0; k < n; k++) begin
      need[1] += int'(ds_iqa_o[k]);
      need[2] += int'(ds_iqb_o[k]);
      need[3] += ds_iqm_o[k] ? ((f_fu(op_uop[ren_q[h][k]]) == FU_LOAD) ? 1 : 2) : 0;
      need[4] += int'(ds_iqf_o[k]);
      need[5] += int'(ds_lq_o[k]);
      need[6] += int'(ds_sq_o[k]);
      need[7] += int'(ds_br_snap_o[k]);
    end
    occ[0] = occ_rob[h];
    occ[1] = occ_a[h];
    occ[2] = occ_b[h];
    occ[3] = occ_m[h];
    occ[4] = occ_f[h];
    occ[5] = occ_lq[h];
    occ[6] = occ_sq[h];
    occ[7] = $countones(live_mask);
    if (cycle - caps_since > 8) begin
      for (int r = 0; r < RES_N; r++) begin
        if (occ[r] != 0 && occ[r] + need[r] > caps[h][r]) begin
          fail($sformatf(
               "hart %0d resource %0d: held %0d + %0d over cap %0d",
               h,
               r,
               occ[r],
               need[r],
               caps[h][r]
               ));
        end
        if (occ[r] + need[r] >= caps[h][r]) cov_capped++;
      end

      // Count groups that fill one integer queue to its cap while the other has room
      if ((occ[1] + need[1] == caps[h][1] && need[1] != 0 && occ[2] + need[2] < caps[h][2]) ||
          (occ[2] + need[2] == caps[h][2] && need[2] != 0 && occ[1] + need[1] < caps[h][1])) begin
        cov_split_cap++;
      end
    end

    // Space in the queues, LQ and SQ
    if ($countones(
            ds_iqa_o
        ) > int'(iqa_free_i) || $countones(
            ds_iqb_o
        ) > int'(iqb_free_i) || need[3] > int'(iqm_free_i) || $countones(
            ds_iqf_o
        ) > int'(iqf_free_i) || need[5] > int'(lq_free_cnt_i) ||
            need[6] > int'(sq_free_cnt_i)) begin
      fail("dispatch beyond the space offered");
    end

    row_busy[row] = 1'b1;
    row_left[row] = n;
    row_hart[row] = h;
    occ_rob[h]++;

    for (int k = 0; k < n; k++) begin
      int id = ren_q[h].pop_front();
      logic [DU_W-1:0] u = op_uop[id];
      bit dest = f_dest(u);
      int df = int'(u[DU_RD_FP_BIT]);
      int rd = int'(u[DU_RD_LSB+:AREG_W]);
      bit certain = 1'b0, possible = 1'b0;
      int q = f_queue(u);
      int p;
      cov_ops++;

      if (ds_uop_o[k*DU_W+:DU_W] !== u) fail($sformatf("lane %0d carries another micro-op", k));
      if (ds_pdst_we_o[k] != dest)
        fail($sformatf("lane %0d destination rename %0d, expected %0d", k, ds_pdst_we_o[k], dest));

      // Sources against the model map, with ready and INV bits
      for (int s = 0; s < 3; s++) begin
        int sf = f_src_fp(u, s);
        int a = f_src(u, s);
        int got = int'(ds_psrc_o[(k*3+s)*PREG_W+:PREG_W]);
        bit rdy = ds_src_ready_o[k*3+s];
        bit inv = ds_src_inv_o[k*3+s];
        if (!f_src_en(u, s)) begin
          if (!rdy || inv) fail($sformatf("lane %0d unused source %0d not ready", k, s));
          continue;
        end
        p = (sf == 0 && a == 0) ? 0 : m_spec[h][sf][a];
        if (got != p) begin
          fail($sformatf(
               "hart %0d lane %0d source %0d (%s%0d) p%0d, model p%0d",
               h,
               k,
               s,
               sf ? "f" : "x",
               a,
               got,
               p
               ));
          continue;
        end
        if (sf == 0 && p == 0) begin
          if (!rdy || inv) fail("x0 source not ready");
          continue;
        end
        if (rdy != m_ready[sf][p] || inv != m_inv[sf][p]) begin
          fail($sformatf(
               "hart %0d lane %0d source p%0d ready/INV %0d/%0d, model %0d/%0d",
               h,
               k,
               p,
               rdy,
               inv,
               m_ready[sf][p],
               m_inv[sf][p]
               ));
        end
        if (m_inv[sf][p]) begin
          possible = 1'b1;
          if (m_inv_at[sf][p] <= op_pop[id] + 1) begin
            certain = 1'b1;
            if (!ds_inv_o[k])
              $display(
                  "tb_jc_ren: source %0d file %0d p%0d INV since %0d", s, sf, p, m_inv_at[sf][p]
              );
          end
        end
      end
      if (dest && int'(ds_pdst_old_o[k*PREG_W+:PREG_W]) != m_spec[h][df][rd]) begin
        fail($sformatf(
             "lane %0d previous mapping p%0d, model p%0d",
             k,
             ds_pdst_old_o[k*PREG_W+:PREG_W],
             m_spec[h][df][rd]
             ));
      end

      // Runahead never performs these
      if (m_ra[h] && f_supp(u)) begin
        possible = 1'b1;
        if (m_ra_since[h] <= op_pop[id] + 1) certain = 1'b1;
      end
      if (certain && !ds_inv_o[k]) begin
        fail($sformatf(
             "hart %0d lane %0d should complete INV (popped %0d, runahead since %0d, fu %0d)",
             h,
             k,
             op_pop[id],
             m_ra[h] ? m_ra_since[h] : -1,
             f_fu(
                 u
             )
             ));
      end
      if (!possible && ds_inv_o[k]) fail($sformatf("lane %0d completes INV without cause", k));
      if (ds_inv_o[k]) cov_inv_done++;
      if (m_ra[h]) cov_ra_dispatch++;
      if (ds_done_o[k] != (ds_inv_o[k] || f_exc(u) || !f_known(u))) begin
        fail($sformatf("lane %0d completion %0d", k, ds_done_o[k]));
      end

      // Queue, LQ and SQ
      if (ds_done_o[k]) q = Q_NONE;
      if ((q == Q_A && f_fu(
              u
          ) == FU_ALU) ? !(ds_iqa_o[k] ^ ds_iqb_o[k]) :
              (ds_iqa_o[k] != (q == Q_A) || ds_iqb_o[k] != (q == Q_B)))
        fail("integer queue choice");
      if (ds_iqm_o[k] != (q == Q_M) || ds_iqf_o[k] != (q == Q_F)) fail("queue choice");
      if (ds_lq_o[k] != (q == Q_M && (f_fu(u) == FU_LOAD || f_fu(u) == FU_AMO))) fail("LQ lane");
      if (ds_sq_o[k] != (q == Q_M && (f_fu(u) == FU_STORE || f_fu(u) == FU_AMO))) fail("SQ lane");
      op_lq[id] = ds_lq_o[k];
      op_sq[id] = ds_sq_o[k];
      if (ds_lq_o[k]) begin
        op_lq_idx[id] = int'(ds_lq_idx_o[k*LQ_IDX_W+:LQ_IDX_W]);
        if (op_lq_idx[id] != int'(lq_free_idx_i[lq_j*LQ_IDX_W+:LQ_IDX_W])) fail("LQ index order");
        lq_busy[op_lq_idx[id]] = 1'b1;
        occ_lq[h]++;
        lq_j++;
      end
      if (ds_sq_o[k]) begin
        op_sq_idx[id] = int'(ds_sq_idx_o[k*SQ_IDX_W+:SQ_IDX_W]);
        if (op_sq_idx[id] != int'(sq_free_idx_i[sq_j*SQ_IDX_W+:SQ_IDX_W])) fail("SQ index order");
        sq_busy[op_sq_idx[id]] = 1'b1;
        occ_sq[h]++;
        sq_j++;
      end
      op_queue[id] = ds_iqa_o[k] ? Q_A : ds_iqb_o[k] ? Q_B : ds_iqm_o[k] ? Q_M :
          ds_iqf_o[k] ? Q_F : Q_NONE;
      op_qn[id] = (op_queue[id] == Q_M && f_fu(u) != FU_LOAD) ? 2 : 1;
      op_issue[id] = cycle + 1 + below(12);
      case (op_queue[id])
        Q_A: occ_a[h]++;
        Q_B: occ_b[h]++;
        Q_M: occ_m[h] += op_qn[id];
        Q_F: occ_f[h]++;
        default: ;
      endcase

      // Branch mask and snapshot
      if (ds_mask_o[k*BR_MASK_W+:BR_MASK_W] != (live_mask | group_tags)) begin
        fail($sformatf(
             "hart %0d lane %0d mask %h, model %h",
             h,
             k,
             ds_mask_o[k*BR_MASK_W+:BR_MASK_W],
             live_mask | group_tags
             ));
      end
      op_mask[id] = ds_mask_o[k*BR_MASK_W+:BR_MASK_W];
      op_snap[id] = ds_br_snap_o[k];
      if (ds_br_snap_o[k] != (f_branch(u) && !ds_inv_o[k])) fail("snapshot of a branch");

      // Destination
      op_dest[id] = dest;
      op_fp[id]   = df;
      op_rd[id]   = rd;
      op_old[id]  = int'(ds_pdst_old_o[k*PREG_W+:PREG_W]);
      op_pdst[id] = int'(ds_pdst_o[k*PREG_W+:PREG_W]);
      if (dest) begin
        p = op_pdst[id];
        if (p >= npreg(df) || m_owner[df][p] != -1) begin
          fail($sformatf(
               "hart %0d lane %0d given file %0d p%0d, model owner %0d",
               h,
               k,
               df,
               p,
               (p < npreg(
                   df
               )) ? m_owner[df][p] : -3
               ));
        end else begin
          m_owner[df][p] = h;
          freed_by_young[h][df][p] = 1'b0;
          for (int s = 0; s < SNAPS; s++) if (s_live[s] && s_hart[s] == h) s_rec[s][df][p] = 1'b1;
          m_spec[h][df][rd] = p;
          m_ready[df][p] = ds_inv_o[k];
          m_inv[df][p] = ds_inv_o[k];
          m_inv_at[df][p] = -1;
        end
        for (int j = k + 1; j < n; j++) begin
          logic [DU_W-1:0] v = op_uop[ren_q[h][j-k-1]];
          for (int s = 0; s < 3; s++) begin
            if (f_src_en(v, s) && f_src_fp(v, s) == df && f_src(v, s) == rd) cov_in_group++;
          end
        end
      end
      if (ds_br_snap_o[k]) begin
        int t = int'(ds_br_tag_o[k*BR_TAG_W+:BR_TAG_W]);
        if (s_live[t]) fail($sformatf("snapshot tag %0d is still live", t));
        s_live[t] = 1'b1;
        s_hart[t] = h;
        s_id[t]   = id;
        for (int f = 0; f < NFILE; f++) begin
          for (int a = 0; a < AREG_N; a++) s_map[t][f][a] = m_spec[h][f][a];
          for (int q2 = 0; q2 < PMAX; q2++) s_rec[t][f][q2] = 1'b0;
        end
        for (int o = 0; o < SNAPS; o++) s_older[t][o] = live_mask[o] || group_tags[o];
        group_tags[t] = 1'b1;
        op_tag[id] = t;
        op_misp[id] = chance(15);
        op_resolve[id] = cycle + 2 + below(30);
      end

      // Completion
      op_done[id] = ds_done_o[k];
      op_inv[id] = ds_inv_o[k];
      op_wb[id] = -1;
      op_wb_inv[id] = 1'b0;
      if (!ds_done_o[k] && (dest || !ds_br_snap_o[k])) begin
        op_wb[id] = cycle + 2 + below(14);
        op_wb_inv[id] = m_ra[h] &&
            ((f_fu(u) == FU_LOAD && chance(50)) || (ds_src_inv_o[k*3+:3] != 0));
      end
      op_row[id] = row;
      rob_q[h].push_back(id);
    end
    passed++;
  endtask

  task automatic process_cycle();
    bit [1:0] killed = '0;
    int clr = -1;

    // Writebacks
    foreach (wb_ids[i]) begin
      int id = wb_ids[i];
      if (op_dest[id]) begin
        m_ready[op_fp[id]][op_pdst[id]] = 1'b1;
        // R2 sees an INV writeback from the next cycle on, DS in the same cycle
        if (op_wb_inv[id]) begin
          m_inv[op_fp[id]][op_pdst[id]] = 1'b1;
          m_inv_at[op_fp[id]][op_pdst[id]] = cycle + 1;
        end
      end
      if (!op_snap[id]) op_done[id] = 1'b1;
      op_wb[id] = -1;
    end

    // Harts killed this cycle
    if (brk_id >= 0 && op_misp[brk_id]) killed[op_hart[brk_id]] = 1'b1;
    if (flush_h >= 0) killed[flush_h] = 1'b1;
    for (int h = 0; h < NUM_HARTS; h++) if (exit_h[h]) killed[h] = 1'b1;

    // Correct resolution clears the bit before the dispatch sees it
    if (brk_id >= 0 && !op_misp[brk_id]) begin
      clr = op_tag[brk_id];
      s_live[clr] = 1'b0;
      for (int s = 0; s < SNAPS; s++) s_older[s][clr] = 1'b0;
      for (int h = 0; h < NUM_HARTS; h++)
      for (int i = 0; i < rob_q[h].size(); i++) op_mask[rob_q[h][i]][clr] = 1'b0;
      op_snap[brk_id] = 1'b0;
      if (op_wb[brk_id] < 0) op_done[brk_id] = 1'b1;
      cov_correct++;
    end

    check_pops(killed);
    if (ds_rob_alloc_o) check_dispatch();
    else if (ds_valid_o != 0) fail("lanes valid without a ROB row");

    // Commits and pseudo-retirements
    foreach (cm_ids[i]) begin
      int id = cm_ids[i];
      int h = op_hart[id];
      if (rob_q[h].size() == 0 || rob_q[h][0] != id) begin
        fail("commit out of order in the testbench");
        continue;
      end
      void'(rob_q[h].pop_front());
      if (op_dest[id]) begin
        m_cmap[h][op_fp[id]][op_rd[id]] = op_pdst[id];
        if (m_owner[op_fp[id]][op_old[id]] == h && !ckpt_holds(h, op_fp[id], op_old[id])) begin
          m_owner[op_fp[id]][op_old[id]] = -1;
        end
      end
      release_op(id);
      if (m_ra[h]) cov_pseudo++;
      else cov_commit++;
    end

    // Mispredict
    if (brk_id >= 0 && op_misp[brk_id]) begin
      int t = op_tag[brk_id];
      int h = op_hart[brk_id];
      model_recover(t);
      op_snap[brk_id] = 1'b0;
      if (op_wb[brk_id] < 0) op_done[brk_id] = 1'b1;
      spec_due[h] = 1'b1;
      cov_misp++;
    end

    // Runahead exit, hart flush
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (exit_h[h]) begin
        model_exit(h);
        spec_due[h] = 1'b1;
        cov_exit++;
      end
    end
    if (flush_h >= 0 && !exit_h[flush_h]) begin
      model_flush(flush_h);
      spec_due[flush_h] = 1'b1;
      cov_flush++;
    end

    // Checkpoint the committed map at runahead entry and mark the blocking destination INV
    for (int h = 0; h < NUM_HARTS; h++) begin
      if (enter_h[h]) begin
        int id = enter_id[h];
        m_ra[h] = 1'b1;
        m_ra_since[h] = cycle;
        for (int f = 0; f < NFILE; f++)
        for (int a = 0; a < AREG_N; a++) m_ckpt[h][f][a] = m_cmap[h][f][a];
        if (op_dest[id]) begin
          m_inv[op_fp[id]][op_pdst[id]] = 1'b1;
          m_ready[op_fp[id]][op_pdst[id]] = 1'b1;
          m_inv_at[op_fp[id]][op_pdst[id]] = cycle + 1;
        end
        op_done[id] = 1'b1;
        op_wb[id]   = -1;
        cov_enter++;
      end
    end

    // Issue frees queue entries
    for (int h = 0; h < NUM_HARTS; h++) begin
      for (int i = 0; i < rob_q[h].size(); i++) begin
        int id = rob_q[h][i];
        if (op_queue[id] != Q_NONE && op_issue[id] == cycle) begin
          case (op_queue[id])
            Q_A: occ_a[h]--;
            Q_B: occ_b[h]--;
            Q_M: occ_m[h] -= op_qn[id];
            Q_F: occ_f[h]--;
            default: ;
          endcase
          op_queue[id] = Q_NONE;
        end
      end
    end
  endtask

  // Test sequence

  task automatic idle_inputs();
    inq_valid_i <= '0;
    inq_uop_i <= '0;
    icount_i <= '0;
    hart_yield_i <= '0;
    cap_rob_i <= '0;
    cap_iqa_i <= '0;
    cap_iqb_i <= '0;
    cap_iqm_i <= '0;
    cap_iqf_i <= '0;
    cap_lq_i <= '0;
    cap_sq_i <= '0;
    cap_snap_i <= '0;
    rob_used_i <= '0;
    iqa_used_i <= '0;
    iqb_used_i <= '0;
    iqm_used_i <= '0;
    iqf_used_i <= '0;
    lq_used_i <= '0;
    sq_used_i <= '0;
    rob_row_valid_i <= 1'b0;
    rob_row_i <= '0;
    iqa_free_i <= '0;
    iqb_free_i <= '0;
    iqm_free_i <= '0;
    iqf_free_i <= '0;
    lq_free_cnt_i <= '0;
    sq_free_cnt_i <= '0;
    lq_free_idx_i <= '0;
    sq_free_idx_i <= '0;
    wb_int_valid_i <= '0;
    wb_int_inv_i <= '0;
    wb_int_preg_i <= '0;
    wb_fp_valid_i <= '0;
    wb_fp_inv_i <= '0;
    wb_fp_preg_i <= '0;
    cm_valid_i <= '0;
    cm_fp_i <= '0;
    cm_hart_i <= '0;
    cm_rd_i <= '0;
    cm_pdst_i <= '0;
    cm_pdst_old_i <= '0;
    brk_valid_i <= 1'b0;
    brk_mispredict_i <= 1'b0;
    brk_tag_i <= '0;
    flush_valid_i <= 1'b0;
    flush_hart_i <= '0;
    ra_enter_i <= '0;
    ra_exit_i <= '0;
    ra_dst_valid_i <= '0;
    ra_dst_fp_i <= '0;
    ra_dst_preg_i <= '0;
  endtask

  // At rest nothing is in flight, so the next state check compares every register exactly
  task automatic check_rest();
    int busy = 0;
    for (int h = 0; h < NUM_HARTS; h++) busy += rob_q[h].size() + ren_q[h].size();
    if (busy != 0 || dut.u_ds.ds_valid_q || dut.u_r2.r2_valid_q) begin
      fail($sformatf("drain left %0d operations in flight", busy));
    end
  endtask

  // Take one step per clock edge. Check the state, follow the cycle that ended, drive the next one.
  // Inputs change by nonblocking assignment at the edge, so the design samples the old ones.

  bit started = 1'b0;
  bit finished = 1'b0;
  int boot = 0;
  int hold = 0;
  int phase = 0;
  int phase_left = 0;

  function automatic int phase_length(int ph);
    return (ph == 0 || ph == 3) ? CYCLES / 2 : (ph == 2) ? 500 : 400;
  endfunction

  task automatic step();
    bit drain = (phase == 1 || phase == 4);
    if (boot == 0) idle_inputs();
    if (boot < 3 || hold > 0) begin
      if (boot < 3) boot++;
      else hold--;
      if (boot < 3 || hold > 0) return;
      rst_ni <= 1'b1;
      phase_left = phase_length(phase);
    end else begin
      for (int f = 0; f < NFILE; f++) check_file(f);
      spec_due = '{0, 0};
      process_cycle();
      if (cycle - last_dispatch > 3000 && !drain) begin
        fail("no dispatch for 3000 cycles");
        last_dispatch = cycle;
      end
      if (cycle % 5000 == 0) begin
        $display("tb_jc_ren: cycle %0d, %0d groups, %0d mispredicts, %0d flushes, %0d exits",
                 cycle, cov_groups, cov_misp, cov_flush, cov_exit);
      end
      cycle++;
      phase_left--;
      if (phase_left == 0) begin
        if (drain) check_rest();
        phase++;
        drain = (phase == 1 || phase == 4);
        phase_left = phase_length(phase);
        if (phase == 5) begin
          finished = 1'b1;
          return;
        end
        if (phase == 3) begin
          // Reset in mid-traffic, and traffic again in the first cycle after it
          rst_ni <= 1'b0;
          idle_inputs();
          model_reset();
          hold = 2;
          cycle = 0;
          last_dispatch = 0;
          cov_reset++;
          return;
        end
      end
    end

    if (!drain && cycle % 2000 == 0) begin
      choose_caps();
      caps_since = cycle;
      yield_pct  = below(4) * 25;
    end
    drive_inputs();
    if (drain) begin
      inq_valid_i <= '0;
      ra_enter_i <= '0;
      ra_dst_valid_i <= '0;
      enter_h = '{0, 0};
      if (flush_h >= 0 && !exit_h[flush_h]) begin
        flush_valid_i <= 1'b0;
        flush_h = -1;
      end
    end
  endtask

  always @(posedge clk_i) if (started && !finished) step();

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ {32'd0, seed};
    void'(rnd());
    yield_pct = 0;
    caps_since = 0;
    last_dispatch = 0;
    seq = '{0, 0};
    spec_due = '{0, 0};
    {cov_groups, cov_ops, cov_misp, cov_nested, cov_cross, cov_correct, cov_flush, cov_enter} = '0;
    {cov_exit, cov_inv_done, cov_commit, cov_in_group, cov_capped, cov_reset, cov_ra_dispatch} = '0;
    cov_pseudo = 0;
    cov_split_cap = 0;
    $display("tb_jc_ren: NUM_HARTS=%0d seed %0d, %0d cycles", NUM_HARTS, seed, CYCLES);
    model_reset();
    choose_caps();
    started = 1'b1;

    wait (finished);

    $display("tb_jc_ren: %0d groups, %0d operations, %0d in-group dependences", cov_groups,
             cov_ops, cov_in_group);
    $display(
        "tb_jc_ren: %0d mispredicts, %0d younger snapshots dropped, %0d re-owned by the other hart",
        cov_misp, cov_nested, cov_cross);
    $display("tb_jc_ren: %0d correct resolutions, %0d flushes, %0d entries, %0d exits, %0d resets",
             cov_correct, cov_flush, cov_enter, cov_exit, cov_reset);
    $display("tb_jc_ren: %0d commits, %0d pseudo-retirements, %0d INV completions, %0d at caps",
             cov_commit, cov_pseudo, cov_inv_done, cov_capped);
    $display("tb_jc_ren: %0d groups filled one integer queue to its cap with room in the other",
             cov_split_cap);

    // Every scenario must have happened
    if (cov_misp == 0 || cov_nested == 0 || cov_correct == 0 || cov_flush == 0 || cov_enter == 0 ||
        cov_exit == 0 || cov_inv_done == 0 || cov_commit == 0 || cov_pseudo == 0 ||
        cov_capped == 0 || cov_split_cap == 0 || cov_in_group == 0 || (NUM_HARTS == 2 && cov_cross == 0)) begin
      fail("a scenario was never reached");
    end
    $display("tb_jc_ren: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_jc_ren: %0d checks failed", failed);
    $finish;
  end

endmodule
