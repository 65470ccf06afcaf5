// jc_ra testbench for one hart count

module jc_ra_harness #(
    parameter int NUM_HARTS = 2,
    parameter int CYCLES = 30000,
    parameter int SEED = 1
) (
    input  logic clk_i,
    output logic done_o,
    output int   checks_o,
    output int   errors_o
);

  `include "jc_params.vh"

  localparam int H = NUM_HARTS;
  localparam int LIM_W = 16;
  localparam int CAP_W = 5;
  localparam int YIELD_W = 4;
  localparam int EVT_W = 2;
  localparam int LANES = DECODE_W;
  localparam int PIPES = 2;
  localparam int CNT_MAX = 65535;
  localparam int TRACE_DELAY = 3;
  localparam string NAME = (NUM_HARTS == 2) ? "smt2" : "st1";

  // Episode phases of a hart
  localparam int PH_IDLE = 0;
  localparam int PH_LOAD = 1;
  localparam int PH_DONE = 2;
  localparam int PH_RA = 3;
  localparam int PH_RAX = 4;
  localparam int PH_TRAP = 5;
  localparam int PH_HANDLER = 6;
  localparam int PH_REFETCH = 7;

  // Episode kinds: a cacheable load that misses, a head load without a miss (I/O, LR,
  // AMO, a forwarding stall), and a new load in an entry that still holds a stale mark
  localparam int EK_MISS = 0;
  localparam int EK_NOMARK = 1;
  localparam int EK_STALE = 2;

  // How the blocking MSHR fills
  localparam int FM_LAT = 0;
  localparam int FM_DECISION = 1;
  localparam int FM_ENTRY = 2;
  localparam int FM_RACE = 3;

  // Exit cause asked for in a period
  localparam int XM_FILL = 0;
  localparam int XM_IRQ = 1;
  localparam int XM_DISABLE = 2;

  // Model outcomes of an entry decision
  localparam int OC_NONE = -1;
  localparam int OC_QUIET = 0;
  localparam int OC_ENTER = 1;
  localparam int OC_SHORT = 2;
  localparam int OC_OVERLAP = 3;
  localparam int OC_USELESS = 4;

  // ---------------------------------------------------------------- design ports
  logic rst_ni;
  logic [H-1:0] ra_en_i, ra_short_en_i, ra_overlap_en_i, ra_useless_en_i;
  logic [H*LIM_W-1:0] ra_threshold_i, ra_short_limit_i;
  logic [YIELD_W-1:0] smt_ra_yield_i;
  logic [CAP_W-1:0] smt_pf_cap_i;
  logic flush_valid_i;
  logic [HART_W-1:0] flush_hart_i;
  logic flush_ra_exit_i;
  logic [H-1:0] ra_head_valid_i;
  logic [H*LQ_IDX_W-1:0] ra_head_lq_i;
  logic [H*PC_W-1:0] ra_head_pc_i;
  logic [H-1:0] ra_head_dst_we_i, ra_head_dst_fp_i;
  logic [H*PREG_W-1:0] ra_head_dst_preg_i;
  logic [H-1:0] irq_pending_i;
  // Commit lanes of jc_rob, read by the bound checker and the model but not by jc_ra
  logic [COMMIT_W-1:0] cm_valid_i, cm_ra_i;
  logic [COMMIT_W*HART_W-1:0] cm_hart_i;
  logic [LANES-1:0] ds_valid_i, ds_lq_i;
  logic [LANES*LQ_IDX_W-1:0] ds_lq_idx_i;
  logic [PIPES-1:0] ld_res_valid_i, ld_res_miss_i;
  logic [PIPES*HART_W-1:0] ld_res_hart_i;
  logic [PIPES*LQ_IDX_W-1:0] ld_res_lq_idx_i;
  logic [PIPES*MSHR_IDX_W-1:0] ld_res_mshr_i;
  logic [MSHR_N-1:0] mshr_alloc_i;
  logic [H*MSHR_N-1:0] mshr_alloc_pf_i;
  logic fill_valid_i;
  logic [MSHR_IDX_W-1:0] fill_mshr_i;
  logic dc_fill_valid_i, dc_fill_last_i, dc_fill_err_i;
  logic [CAP_W-1:0] mshr_busy_i, pf_busy_i;
  logic [H-1:0] mshr_kept_i;
  int kept_left[H];
  logic [H*EVT_W-1:0] pf_issued_i, pf_dropped_i;
  wire [H-1:0] ra_enter_o, ra_active_o, ra_exit_o, ra_dst_valid_o, ra_dst_fp_o;
  wire [H*PREG_W-1:0] ra_dst_preg_o;
  wire [H-1:0] ra_exit_req_o;
  wire [H*PC_W-1:0] ra_exit_pc_o;
  wire [H-1:0] ra_blk_err_o;
  wire [H-1:0] fetch_stop_o, hart_yield_o;
  wire [H-1:0] evt_ra_entered_o, evt_ra_flt_short_o, evt_ra_flt_overlap_o, evt_ra_flt_useless_o;
  wire [H*EVT_W-1:0] evt_pf_issued_o, evt_pf_dropped_o;

  // Other units' events that the guarantee checker watches
  logic [COMMIT_W-1:0] obs_trc_valid, obs_cm_store;
  logic [COMMIT_W*HART_W-1:0] obs_trc_hart;
  logic obs_drain_valid;
  logic [HART_W-1:0] obs_drain_hart;
  logic [H-1:0] obs_csr_we;
  logic obs_lk_accept;
  logic [HART_W-1:0] obs_lk_hart;

  jc_ra #(
      .NUM_HARTS(NUM_HARTS)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ra_en_i             (ra_en_i),
      .ra_short_en_i       (ra_short_en_i),
      .ra_overlap_en_i     (ra_overlap_en_i),
      .ra_useless_en_i     (ra_useless_en_i),
      .ra_threshold_i      (ra_threshold_i),
      .ra_short_limit_i    (ra_short_limit_i),
      .smt_ra_yield_i      (smt_ra_yield_i),
      .smt_pf_cap_i        (smt_pf_cap_i),
      .flush_valid_i       (flush_valid_i),
      .flush_hart_i        (flush_hart_i),
      .flush_ra_exit_i     (flush_ra_exit_i),
      .ra_head_valid_i     (ra_head_valid_i),
      .ra_head_lq_i        (ra_head_lq_i),
      .ra_head_pc_i        (ra_head_pc_i),
      .ra_head_dst_we_i    (ra_head_dst_we_i),
      .ra_head_dst_fp_i    (ra_head_dst_fp_i),
      .ra_head_dst_preg_i  (ra_head_dst_preg_i),
      .irq_pending_i       (irq_pending_i),
      .ds_valid_i          (ds_valid_i),
      .ds_lq_i             (ds_lq_i),
      .ds_lq_idx_i         (ds_lq_idx_i),
      .ld_res_valid_i      (ld_res_valid_i),
      .ld_res_miss_i       (ld_res_miss_i),
      .ld_res_hart_i       (ld_res_hart_i),
      .ld_res_lq_idx_i     (ld_res_lq_idx_i),
      .ld_res_mshr_i       (ld_res_mshr_i),
      .mshr_alloc_i        (mshr_alloc_i),
      .mshr_alloc_pf_i     (mshr_alloc_pf_i),
      .fill_valid_i        (fill_valid_i),
      .fill_mshr_i         (fill_mshr_i),
      .dc_fill_valid_i     (dc_fill_valid_i),
      .dc_fill_last_i      (dc_fill_last_i),
      .dc_fill_err_i       (dc_fill_err_i),
      .mshr_busy_i         (mshr_busy_i),
      .mshr_kept_i         (mshr_kept_i),
      .pf_busy_i           (pf_busy_i),
      .pf_issued_i         (pf_issued_i),
      .pf_dropped_i        (pf_dropped_i),
      .ra_enter_o          (ra_enter_o),
      .ra_active_o         (ra_active_o),
      .ra_exit_o           (ra_exit_o),
      .ra_dst_valid_o      (ra_dst_valid_o),
      .ra_dst_fp_o         (ra_dst_fp_o),
      .ra_dst_preg_o       (ra_dst_preg_o),
      .ra_exit_req_o       (ra_exit_req_o),
      .ra_exit_pc_o        (ra_exit_pc_o),
      .ra_blk_err_o        (ra_blk_err_o),
      .fetch_stop_o        (fetch_stop_o),
      .hart_yield_o        (hart_yield_o),
      .evt_ra_entered_o    (evt_ra_entered_o),
      .evt_ra_flt_short_o  (evt_ra_flt_short_o),
      .evt_ra_flt_overlap_o(evt_ra_flt_overlap_o),
      .evt_ra_flt_useless_o(evt_ra_flt_useless_o),
      .evt_pf_issued_o     (evt_pf_issued_o),
      .evt_pf_dropped_o    (evt_pf_dropped_o)
  );

  // ---------------------------------------------------------------- random numbers
  // One generator per harness keeps both simulators on the same stimulus
  longint unsigned rstate;

  function automatic int unsigned rnd32();
    rstate = rstate ^ (rstate << 13);
    rstate = rstate ^ (rstate >> 7);
    rstate = rstate ^ (rstate << 17);
    return rstate[42:11];
  endfunction

  function automatic int rnd(int n);
    if (n <= 1) return 0;
    return int'(rnd32() % 32'(n));
  endfunction

  // A second generator for the fill beats leaves the sequence of the first unchanged
  longint unsigned fstate;

  function automatic bit fchance(int permille);
    fstate = fstate ^ (fstate << 13);
    fstate = fstate ^ (fstate >> 7);
    fstate = fstate ^ (fstate << 17);
    return (fstate[42:11] % 1000) < 32'(permille);
  endfunction

  // A third generator for MSHRs kept from a hart
  longint unsigned kstate;

  function automatic int kchance_len(int permille, int n);
    kstate = kstate ^ (kstate << 13);
    kstate = kstate ^ (kstate >> 7);
    kstate = kstate ^ (kstate << 17);
    return ((kstate[42:11] % 1000) < 32'(permille)) ? 1 + int'(kstate[63:44] % 32'(n)) : 0;
  endfunction

  // Probability in tenths of a percent
  function automatic bit chance(int permille);
    return rnd(1000) < permille;
  endfunction

  // ---------------------------------------------------------------- bookkeeping
  longint cyc;
  int checks;
  int errors;
  int plant;
  bit planted;
  bit debug;

  // Coverage of the scenarios the test must reach
  localparam int CV_DECISION = 0;
  localparam int CV_ENTER = 1;
  localparam int CV_SHORT = 2;
  localparam int CV_OVERLAP = 3;
  localparam int CV_USELESS = 4;
  localparam int CV_EIGHTH = 5;
  localparam int CV_QUIET_FILL = 6;
  localparam int CV_QUIET_EN = 7;
  localparam int CV_FILL_AT_ENTRY = 8;
  localparam int CV_EXIT_FILL = 9;
  localparam int CV_EXIT_IRQ = 10;
  localparam int CV_EXIT_DISABLE = 11;
  localparam int CV_USE_UP = 12;
  localparam int CV_USE_DOWN = 13;
  localparam int CV_USE_NO_ROOM = 14;
  localparam int CV_SHORT_OVER_USELESS = 15;
  localparam int CV_OVL_OVER_USELESS = 16;
  localparam int CV_BOTH_ACTIVE = 17;
  localparam int CV_BOTH_FULL = 18;
  localparam int CV_NOMARK_HEAD = 19;
  localparam int CV_STALE_HEAD = 20;
  localparam int CV_FETCH_STOP = 21;
  localparam int CV_YIELD = 22;
  localparam int CV_RESET_MID = 23;
  localparam int CV_THRESHOLD0 = 24;
  localparam int CV_OVL_CLEARED = 25;
  localparam int CV_IRQ_NORMAL = 26;
  localparam int CV_DISABLE_BOUND = 27;
  localparam int CV_EDGE_LIMIT = 28;
  localparam int CV_EDGE_OVERLAP = 29;
  localparam int CV_IRQ_AT_DECISION = 30;
  localparam int CV_RESULT_FILL = 31;
  localparam int CV_OVL_LATE = 32;
  localparam int CV_BLK_REALLOC = 33;
  localparam int CV_BLK_FILL_IRQ = 34;
  localparam int CV_KEPT_STOP = 35;
  localparam int CV_USE_KEPT = 36;
  localparam int CV_N = 37;
  int seen[CV_N];
  string seen_name[CV_N];
  int seen_need[CV_N];

  task automatic mismatch(string what, int h, longint got, longint want);
    errors++;
    if (errors <= 20) begin
      $display("tb_jc_ra %s: cycle %0d hart %0d: %s is %0h, expected %0h", NAME, cyc, h, what, got,
               want);
    end
  endtask

  task automatic expect_eq(string what, int h, longint got, longint want);
    checks++;
    if (got != want) mismatch(what, h, got, want);
  endtask

  // ---------------------------------------------------------------- configuration
  // Written by the test sequence at the rising edge, applied by the world at the falling one
  bit cfg_en[H], cfg_short_en[H], cfg_ovl_en[H], cfg_use_en[H];
  int cfg_threshold[H], cfg_limit[H];
  int cfg_yield, cfg_pf_cap;
  bit cfg_random_eps;
  bit cfg_fill_all;
  int cfg_irq_rate;
  int cfg_edge_rate;
  int cfg_edge_pc = -1;
  int cfg_realloc_rate;
  int realloc_mshr;
  int cfg_irq_decision;
  int reset_req;

  // Episode requests from the sequence
  localparam int SPEC_N = 64;
  int sp_kind[H][SPEC_N], sp_pcsel[H][SPEC_N], sp_fill[H][SPEC_N], sp_lat[H][SPEC_N];
  int sp_merge[H][SPEC_N], sp_exit[H][SPEC_N], sp_k[H][SPEC_N], sp_pf[H][SPEC_N];
  int sp_head[H], sp_tail[H];

  function automatic longint pc_of(int sel);
    // Entries 0 to 11; 10 and 11 alias entries 2 and 3 of the useless table
    longint base;
    base = 64'h80_0000_1000;
    if (sel >= 10) return base + 64'h4000 + longint'((sel - 8) * 2);
    return base + longint'(sel * 2) + longint'(sel * 64'h100);
  endfunction

  task automatic push_spec(int h, int kind, int pcsel, int fill, int lat, int merge, int ex, int k,
                           int pf);
    int t;
    t = sp_tail[h] % SPEC_N;
    sp_kind[h][t] = kind;
    sp_pcsel[h][t] = pcsel;
    sp_fill[h][t] = fill;
    sp_lat[h][t] = lat;
    sp_merge[h][t] = merge;
    sp_exit[h][t] = ex;
    sp_k[h][t] = k;
    sp_pf[h][t] = pf;
    sp_tail[h]++;
  endtask

  // ---------------------------------------------------------------- world: MSHRs
  localparam int MS_FREE = 0;
  localparam int MS_OUT = 1;
  localparam int MS_INST = 2;
  int ms_state[MSHR_N];
  bit ms_pf[MSHR_N];
  longint ms_fill_at[MSHR_N];
  bit ms_exact[MSHR_N];
  longint ms_free_at[MSHR_N];
  bit ms_hold[MSHR_N];
  int ms_gen[MSHR_N];

  // ---------------------------------------------------------------- world: load queue
  localparam int LQ_FREE = -1;
  localparam int LQ_BG = 7;
  int lq_owner[LQ_N];
  longint lq_res_at[LQ_N];
  longint lq_free_at[LQ_N];

  // ---------------------------------------------------------------- world: harts
  int ph[H];
  int ep_kind[H], ep_lq[H], ep_mshr[H], ep_fill[H], ep_exit[H], ep_k[H], ep_pf[H];
  int ep_pcsel[H];
  int ep_gen[H];
  longint ep_pc[H];
  bit ep_we[H], ep_fp[H];
  int ep_preg[H];
  bit ep_disp[H], ep_res[H], ep_head[H], ep_served[H], ep_again[H];
  longint ep_alloc_at[H], ep_res_at[H], ep_head_at[H], ep_done_at[H], ep_t[H];
  longint ep_ra_at[H], ep_en_off_at[H], ep_en_on_at[H];
  bit ep_irq_exit[H];
  bit ep_en_forced_off[H];
  bit ep_want_entry_fill[H];
  longint ep_entry_fill_at[H];
  int st_pend[H];
  bit hold_commits[H];
  bit edge_ovl[H];
  int edge_k[H];
  int edge_pf[H];
  bit irq_line[H];
  longint irq_since[H];
  int pf_now[H];
  int pf_next[H];
  bit trc_pipe_v[TRACE_DELAY][COMMIT_W];
  int trc_pipe_h[TRACE_DELAY][COMMIT_W];

  // ---------------------------------------------------------------- reference model
  bit md_out[MSHR_N];
  longint md_alloc[MSHR_N];
  bit mk_wait[LQ_N];
  int mk_hart[LQ_N], mk_mshr[LQ_N];
  bit mk_dec[LQ_N];
  // Blocking fill followed past the exit, its error, and the decision kept for the refetch
  bit bf_trk[H], x_berr[H], keep[H], kept_now[H];
  bit fe_now;
  int n_kept[H], n_berr[H];
  bit rn_on[H];
  int rn_len[H];
  int ms_mode[H];
  int pr_blk[H], pr_idx[H], pr_ret[H];
  longint pr_pc[H];
  bit pr_pf[H], pr_room[H], pr_kept[H];
  bit ov_mark[H][MSHR_N];
  bit ov_pf[H][MSHR_N];
  int ut_ctr[H][64], ut_blk[H][64];
  bit x_enter[H], x_dstv[H], x_dstfp[H], x_stop[H], x_yield[H];
  int x_dstp[H];
  bit x_ent[H], x_short[H], x_ovl[H], x_use[H];
  int x_pfi[H], x_pfd[H];
  longint x_pc[H];
  int ypos;
  longint ra_since[H];
  longint en_off_since[H];

  function automatic int sat(int v);
    return (v > CNT_MAX) ? CNT_MAX : v;
  endfunction

  function automatic bit flush_of(int h);
    return flush_valid_i && (int'(flush_hart_i) == h);
  endfunction

  function automatic int thr(int h);
    return int'(ra_threshold_i[h*LIM_W+:LIM_W]);
  endfunction

  function automatic int lim(int h);
    return int'(ra_short_limit_i[h*LIM_W+:LIM_W]);
  endfunction

  function automatic int pfi(int h);
    return int'(pf_issued_i[h*EVT_W+:EVT_W]);
  endfunction

  function automatic int lanes_of(int h, bit ra);
    int n;
    n = 0;
    for (int l = 0; l < COMMIT_W; l++) begin
      if (cm_valid_i[l] && int'(cm_hart_i[l*HART_W+:HART_W]) == h && cm_ra_i[l] == ra) n++;
    end
    return n;
  endfunction

  // The head load shown to the design in this cycle
  function automatic int head_e(int h);
    return int'(ra_head_lq_i[h*LQ_IDX_W+:LQ_IDX_W]);
  endfunction

  function automatic longint head_pc(int h);
    return longint'(ra_head_pc_i[h*PC_W+:PC_W]);
  endfunction

  // The head load waits on a miss of its hart, and nothing takes the hart away this cycle
  function automatic bit head_waits(int h);
    int e;
    e = head_e(h);
    return ra_head_valid_i[h] && mk_wait[e] && mk_hart[e] == h && (ms_mode[h] == 0) &&
        !irq_pending_i[h] && !flush_of(
        h
    );
  endfunction

  function automatic int use_idx(longint pc);
    return int'((pc >> 1) & 63);
  endfunction

  // Outcome of the entry decision of hart h in this cycle, or OC_NONE without one
  function automatic int m_outcome(int h, bit see_fill, output bit eighth);
    int e;
    int waited;
    int age;
    int idx;
    bit low;
    eighth = 0;
    e = head_e(h);
    waited = rn_on[h] ? rn_len[h] : 0;
    if (!head_waits(h) || mk_dec[e] || kept_now[h] || waited < thr(h)) return OC_NONE;
    if (!ra_en_i[h]) return OC_QUIET;
    if (see_fill && fill_valid_i && int'(fill_mshr_i) == mk_mshr[e]) return OC_QUIET;
    age = sat(int'(cyc - md_alloc[mk_mshr[e]]));
    if (ra_short_en_i[h] && age > lim(h)) return OC_SHORT;
    if (ra_overlap_en_i[h] && ov_mark[h][mk_mshr[e]]) return OC_OVERLAP;
    idx = use_idx(head_pc(h));
    low = ra_useless_en_i[h] && ut_ctr[h][idx] < 2;
    if (low && ut_blk[h][idx] != 7) return OC_USELESS;
    eighth = low;
    return OC_ENTER;
  endfunction

  task automatic model_reset();
    for (int m = 0; m < MSHR_N; m++) begin
      md_out[m]   = 0;
      md_alloc[m] = 0;
    end
    for (int e = 0; e < LQ_N; e++) begin
      mk_wait[e] = 0;
      mk_hart[e] = 0;
      mk_mshr[e] = 0;
      mk_dec[e]  = 0;
    end
    for (int h = 0; h < H; h++) begin
      rn_on[h] = 0;
      rn_len[h] = 0;
      ms_mode[h] = 0;
      pr_ret[h] = 0;
      pr_pf[h] = 0;
      pr_room[h] = 0;
      for (int m = 0; m < MSHR_N; m++) begin
        ov_mark[h][m] = 0;
        ov_pf[h][m] = 0;
      end
      for (int i = 0; i < 64; i++) begin
        ut_ctr[h][i] = 2;
        ut_blk[h][i] = 0;
      end
      x_enter[h] = 0;
      x_dstv[h] = 0;
      x_stop[h] = 0;
      x_yield[h] = 0;
      x_ent[h] = 0;
      x_short[h] = 0;
      x_ovl[h] = 0;
      x_use[h] = 0;
      x_pfi[h] = 0;
      x_pfd[h] = 0;
      x_pc[h] = 0;
      bf_trk[h] = 0;
      x_berr[h] = 0;
      keep[h] = 0;
    end
    fe_now = 0;
    ypos = 0;
  endtask

  // Compare every output in this cycle, then step the model over the clock edge
  task automatic model_cycle();
    int oc[H];
    bit eighth[H];
    int e;
    int n_yield;
    int ypos_next;
    int fm;

    // Expected outputs
    for (int h = 0; h < H; h++) begin
      bit exit_now;
      exit_now = flush_of(h) && flush_ra_exit_i;
      expect_eq("ra_active_o", h, ra_active_o[h], ms_mode[h] != 0);
      expect_eq("ra_exit_req_o", h, ra_exit_req_o[h], ms_mode[h] == 2);
      expect_eq("ra_exit_o", h, ra_exit_o[h], exit_now);
      expect_eq("ra_enter_o", h, ra_enter_o[h], x_enter[h]);
      expect_eq("ra_dst_valid_o", h, ra_dst_valid_o[h], x_dstv[h]);
      if (x_dstv[h]) begin
        expect_eq("ra_dst_fp_o", h, ra_dst_fp_o[h], x_dstfp[h]);
        expect_eq("ra_dst_preg_o", h, ra_dst_preg_o[h*PREG_W+:PREG_W], x_dstp[h]);
      end
      if (ms_mode[h] != 0) begin
        expect_eq("ra_exit_pc_o", h, ra_exit_pc_o[h*PC_W+:PC_W], x_pc[h]);
      end
      expect_eq("ra_blk_err_o", h, ra_blk_err_o[h], x_berr[h]);
      expect_eq("fetch_stop_o", h, fetch_stop_o[h], x_stop[h]);
      expect_eq("hart_yield_o", h, hart_yield_o[h], x_yield[h]);
      expect_eq("evt_ra_entered_o", h, evt_ra_entered_o[h], x_ent[h]);
      expect_eq("evt_ra_flt_short_o", h, evt_ra_flt_short_o[h], x_short[h]);
      expect_eq("evt_ra_flt_overlap_o", h, evt_ra_flt_overlap_o[h], x_ovl[h]);
      expect_eq("evt_ra_flt_useless_o", h, evt_ra_flt_useless_o[h], x_use[h]);
      expect_eq("evt_pf_issued_o", h, evt_pf_issued_o[h*EVT_W+:EVT_W], x_pfi[h]);
      expect_eq("evt_pf_dropped_o", h, evt_pf_dropped_o[h*EVT_W+:EVT_W], x_pfd[h]);
      if (x_stop[h]) seen[CV_FETCH_STOP]++;
      if (x_yield[h]) seen[CV_YIELD]++;
    end
    if (H == 2 && ms_mode[0] != 0 && ms_mode[H-1] != 0) begin
      seen[CV_BOTH_ACTIVE]++;
      if (mshr_busy_i == 16) seen[CV_BOTH_FULL]++;
    end

    // The first head load after an exit flush keeps the decision if it is the blocking load
    for (int h = 0; h < H; h++) begin
      kept_now[h] = keep[h] && ra_head_valid_i[h] && head_pc(h) == x_pc[h];
      if (kept_now[h]) n_kept[h]++;
    end

    // Entry decisions
    for (int h = 0; h < H; h++) begin
      oc[h] = m_outcome(h, 1, eighth[h]);
      if (oc[h] != OC_NONE) begin
        seen[CV_DECISION]++;
        if (thr(h) == 0) seen[CV_THRESHOLD0]++;
        if (debug) $display("tb_jc_ra %s: cycle %0d hart %0d decision %0d", NAME, cyc, h, oc[h]);
      end
      if (oc[h] == OC_QUIET) begin
        if (ra_en_i[h]) seen[CV_QUIET_FILL]++;
        else seen[CV_QUIET_EN]++;
      end
      if (oc[h] == OC_ENTER) seen[CV_ENTER]++;
      if (oc[h] == OC_SHORT) begin
        seen[CV_SHORT]++;
        if (ra_useless_en_i[h] && ut_ctr[h][use_idx(head_pc(h))] < 2) seen[CV_SHORT_OVER_USELESS]++;
      end
      if (oc[h] == OC_OVERLAP) begin
        seen[CV_OVERLAP]++;
        if (ra_useless_en_i[h] && ut_ctr[h][use_idx(head_pc(h))] < 2) seen[CV_OVL_OVER_USELESS]++;
      end
      if (oc[h] == OC_USELESS) seen[CV_USELESS]++;
      if (oc[h] != OC_NONE && oc[h] != OC_QUIET && oc[h] != OC_SHORT && ra_overlap_en_i[h] &&
          ov_pf[h][mk_mshr[head_e(h)]] && !ov_mark[h][mk_mshr[head_e(h)]])
        seen[CV_OVL_LATE]++;
      if (eighth[h]) seen[CV_EIGHTH]++;
    end

    // Decision results, registered for the next cycle
    n_yield   = (smt_ra_yield_i == 0) ? 1 : int'(smt_ra_yield_i);
    ypos_next = (ypos >= n_yield - 1) ? 0 : ypos + 1;
    for (int h = 0; h < H; h++) begin
      int idx;
      int mode_next;
      bit counting;
      int waited;
      e = head_e(h);
      idx = use_idx(head_pc(h));
      x_enter[h] = (oc[h] == OC_ENTER);
      x_dstv[h] = (oc[h] == OC_ENTER) && ra_head_dst_we_i[h];
      x_ent[h] = (oc[h] == OC_ENTER);
      x_short[h] = (oc[h] == OC_SHORT);
      x_ovl[h] = (oc[h] == OC_OVERLAP);
      x_use[h] = (oc[h] == OC_USELESS);
      x_pfi[h] = pfi(h);
      x_pfd[h] = int'(pf_dropped_i[h*EVT_W+:EVT_W]);
      if (oc[h] == OC_ENTER) begin
        x_dstfp[h] = ra_head_dst_fp_i[h];
        x_dstp[h] = int'(ra_head_dst_preg_i[h*PREG_W+:PREG_W]);
        x_pc[h] = head_pc(h);
      end

      // Blocked count of a low entry reached by the decision
      if ((oc[h] == OC_ENTER || oc[h] == OC_USELESS) && ra_useless_en_i[h] && ut_ctr[h][idx] < 2) begin
        ut_blk[h][idx] = (oc[h] == OC_USELESS) ? ut_blk[h][idx] + 1 : 0;
      end

      // Wait run of the head load
      counting = head_waits(h);
      waited = rn_on[h] ? rn_len[h] : 0;
      rn_on[h] = counting;
      rn_len[h] = sat(waited + 1);

      // Blocking fill and its error, followed from the entry up to the fill
      if (oc[h] == OC_ENTER) begin
        bf_trk[h] = 1;
        x_berr[h] = 0;
      end else if (bf_trk[h] && fill_valid_i && int'(fill_mshr_i) == pr_blk[h]) begin
        bf_trk[h] = 0;
        x_berr[h] = fe_now;
        if (fe_now) n_berr[h]++;
      end
      if (flush_of(h) && flush_ra_exit_i) keep[h] = 1;
      else if (flush_of(h) || ra_head_valid_i[h]) keep[h] = 0;

      // Period
      mode_next = ms_mode[h];
      // Outside the running period every allocation report clears the hart's mark
      if (ms_mode[h] != 1) begin
        for (int m = 0; m < MSHR_N; m++) begin
          if (mshr_alloc_i[m]) begin
            ov_mark[h][m] = 0;
            ov_pf[h][m] = 0;
          end
        end
      end
      if (ms_mode[h] == 0) begin
        if (oc[h] == OC_ENTER) begin
          for (int m = 0; m < MSHR_N; m++) begin
            ov_mark[h][m] = 0;
            ov_pf[h][m] = 0;
          end
          mode_next = 1;
          pr_blk[h] = mk_mshr[e];
          pr_idx[h] = idx;
          pr_pc[h] = head_pc(h);
          pr_ret[h] = 0;
          pr_pf[h] = 0;
          pr_room[h] = 0;
          pr_kept[h] = 0;
        end
      end else begin
        bit blk_fill;
        bit marked;
        pr_ret[h] = sat(pr_ret[h] + lanes_of(h, 1));
        if (pfi(h) != 0) pr_pf[h] = 1;
        if (ms_mode[h] == 1 && mshr_busy_i < 16 && pf_busy_i < smt_pf_cap_i) begin
          if (mshr_kept_i[h]) pr_kept[h] = 1;
          else pr_room[h] = 1;
        end
        blk_fill = fill_valid_i && int'(fill_mshr_i) == pr_blk[h];
        if (ms_mode[h] == 1) begin
          bit cause;
          int half;
          marked = 0;
          for (int m = 0; m < MSHR_N; m++) marked |= ov_mark[h][m];
          cause = blk_fill || irq_pending_i[h] || !ra_en_i[h];
          half = sat(int'(cyc - md_alloc[pr_blk[h]])) / 2;
          for (int m = 0; m < MSHR_N; m++) begin
            int age;
            age = sat(int'(cyc - md_alloc[m]));
            if (mshr_alloc_i[m]) begin
              ov_mark[h][m] = mshr_alloc_pf_i[h*MSHR_N+m] && !cause;
              ov_pf[h][m] = mshr_alloc_pf_i[h*MSHR_N+m] && !cause;
            end else if (cause && ov_mark[h][m]) begin
              if (!blk_fill) seen[CV_OVL_CLEARED]++;
              if (blk_fill && (age == half || age + 1 == half)) seen[CV_EDGE_OVERLAP]++;
              ov_mark[h][m] = blk_fill && age >= half;
              if (!blk_fill) ov_pf[h][m] = 0;
            end
          end
        end
        if (ms_mode[h] == 1 && (blk_fill || irq_pending_i[h] || !ra_en_i[h])) begin
          mode_next = 2;
          if (blk_fill) seen[CV_EXIT_FILL]++;
          else if (irq_pending_i[h]) seen[CV_EXIT_IRQ]++;
          else seen[CV_EXIT_DISABLE]++;
          if (blk_fill && cyc == ra_since[h]) seen[CV_FILL_AT_ENTRY]++;
          if (blk_fill && mshr_alloc_i[pr_blk[h]] && marked) seen[CV_BLK_REALLOC]++;
          if (blk_fill && (irq_pending_i[h] || !ra_en_i[h])) seen[CV_BLK_FILL_IRQ]++;
        end
        if (ms_mode[h] == 2 && flush_of(h) && flush_ra_exit_i) begin
          mode_next = 0;
          if (pr_pf[h]) begin
            if (ut_ctr[h][pr_idx[h]] < 3) ut_ctr[h][pr_idx[h]]++;
            seen[CV_USE_UP]++;
          end else if (pr_room[h]) begin
            if (ut_ctr[h][pr_idx[h]] > 0) ut_ctr[h][pr_idx[h]]--;
            seen[CV_USE_DOWN]++;
          end else begin
            seen[CV_USE_NO_ROOM]++;
            if (pr_kept[h]) seen[CV_USE_KEPT]++;
          end
        end
      end
      if (mode_next != 0 && ms_mode[h] == 0) ra_since[h] = cyc + 1;
      ms_mode[h] = mode_next;
      x_stop[h]  = (mode_next != 0) && (pf_busy_i >= smt_pf_cap_i || mshr_kept_i[h]);
      if (x_stop[h] && pf_busy_i < smt_pf_cap_i) seen[CV_KEPT_STOP]++;
      x_yield[h] = (mode_next != 0) && (ypos_next != 0);
    end
    ypos = ypos_next;
    fe_now = dc_fill_valid_i && dc_fill_last_i && dc_fill_err_i;

    // Marks of the load queue entries
    for (int idx = 0; idx < LQ_N; idx++) begin
      bit disp;
      int res;
      disp = 0;
      res  = -1;
      for (int l = 0; l < LANES; l++) begin
        if (ds_valid_i[l] && ds_lq_i[l] && int'(ds_lq_idx_i[l*LQ_IDX_W+:LQ_IDX_W]) == idx) disp = 1;
      end
      for (int p = 0; p < PIPES; p++) begin
        if (ld_res_valid_i[p] && int'(ld_res_lq_idx_i[p*LQ_IDX_W+:LQ_IDX_W]) == idx) res = p;
      end
      if (disp) begin
        mk_wait[idx] = 0;
        mk_dec[idx]  = 0;
      end else begin
        if (res >= 0) begin
          fm = int'(ld_res_mshr_i[res*MSHR_IDX_W+:MSHR_IDX_W]);
          mk_wait[idx] = ld_res_miss_i[res] && (md_out[fm] || mshr_alloc_i[fm]) &&
              !(fill_valid_i && int'(fill_mshr_i) == fm);
          mk_hart[idx] = int'(ld_res_hart_i[res*HART_W+:HART_W]);
          mk_mshr[idx] = fm;
        end else if (fill_valid_i && int'(fill_mshr_i) == mk_mshr[idx]) begin
          mk_wait[idx] = 0;
        end
        for (int h = 0; h < H; h++) begin
          if ((oc[h] != OC_NONE || kept_now[h]) && head_e(h) == idx) mk_dec[idx] = 1;
        end
      end
    end

    // Outstanding MSHRs
    for (int m = 0; m < MSHR_N; m++) begin
      if (mshr_alloc_i[m]) begin
        md_out[m]   = 1;
        md_alloc[m] = cyc;
      end else if (fill_valid_i && int'(fill_mshr_i) == m) begin
        md_out[m] = 0;
      end
    end

  endtask

  // ---------------------------------------------------------------- world helpers
  int lanes_used;
  int pipes_used;
  int res_pipe_used;

  function automatic int free_mshr();
    int start;
    start = rnd(MSHR_N);
    for (int i = 0; i < MSHR_N; i++) begin
      int m;
      m = (start + i) % MSHR_N;
      if (ms_state[m] == MS_FREE && !mshr_alloc_i[m]) return m;
    end
    return -1;
  endfunction

  function automatic int out_mshr(bit old_only);
    int start;
    start = rnd(MSHR_N);
    for (int i = 0; i < MSHR_N; i++) begin
      int m;
      m = (start + i) % MSHR_N;
      if (ms_state[m] == MS_OUT && !ms_exact[m] && ms_fill_at[m] > cyc + 20 &&
          (!old_only || md_alloc[m] + 150 < cyc))
        return m;
    end
    return -1;
  endfunction

  // The episode's MSHR still holds the episode's line
  function automatic bit ep_live(int h);
    return ep_mshr[h] >= 0 && ep_mshr[h] < MSHR_N && ms_state[ep_mshr[h]] == MS_OUT &&
        ms_gen[ep_mshr[h]] == ep_gen[h];
  endfunction

  // An outstanding prefetch of the hart's last period, the timed one if asked for
  function automatic int join_pf(int h, bit timed);
    int start;
    if (timed) begin
      if (edge_pf[h] >= 0 && ms_state[edge_pf[h]] == MS_OUT && ms_fill_at[edge_pf[h]] > cyc + 30)
        return edge_pf[h];
      return -1;
    end
    // Prefer a prefetch that the last exit kept marked, so that the overlap filter is reached
    start = rnd(MSHR_N);
    for (int i = 0; i < MSHR_N; i++) begin
      int m;
      m = (start + i) % MSHR_N;
      if (ms_state[m] == MS_OUT && !ms_exact[m] && ms_fill_at[m] > cyc + 30 && ov_mark[h][m]) return m;
    end
    for (int i = 0; i < MSHR_N; i++) begin
      int m;
      m = (start + i) % MSHR_N;
      if (ms_state[m] == MS_OUT && !ms_exact[m] && ms_fill_at[m] > cyc + 30 && ov_pf[h][m]) return m;
    end
    return -1;
  endfunction

  task automatic alloc_mshr(int m, bit pf, int lat);
    mshr_alloc_i[m] = 1'b1;
    ms_state[m] = MS_OUT;
    ms_pf[m] = pf;
    ms_fill_at[m] = cyc + lat;
    ms_exact[m] = 0;
    ms_hold[m] = 0;
    ms_gen[m]++;
  endtask

  function automatic int free_lq(bit want_stale);
    int start;
    start = rnd(LQ_N);
    for (int i = 0; i < LQ_N; i++) begin
      int e;
      e = (start + i) % LQ_N;
      if (lq_owner[e] == LQ_FREE && (!want_stale || mk_wait[e])) return e;
    end
    return -1;
  endfunction

  task automatic dispatch(int e);
    ds_valid_i[lanes_used] = 1'b1;
    ds_lq_i[lanes_used] = 1'b1;
    ds_lq_idx_i[lanes_used*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'(e);
    lanes_used++;
  endtask

  task automatic result(int e, int h, bit miss, int m);
    ld_res_valid_i[pipes_used] = 1'b1;
    ld_res_miss_i[pipes_used] = miss;
    ld_res_hart_i[pipes_used*HART_W+:HART_W] = HART_W'(h);
    ld_res_lq_idx_i[pipes_used*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'(e);
    ld_res_mshr_i[pipes_used*MSHR_IDX_W+:MSHR_IDX_W] = MSHR_IDX_W'(m);
    pipes_used++;
  endtask

  int cm_used;
  task automatic commit_lane(int h, bit ra, bit store);
    if (cm_used >= COMMIT_W) return;
    cm_valid_i[cm_used] = 1'b1;
    cm_ra_i[cm_used] = ra;
    cm_hart_i[cm_used*HART_W+:HART_W] = HART_W'(h);
    obs_cm_store[cm_used] = store;
    if (!ra && store) st_pend[h]++;
    cm_used++;
  endtask

  // Start the next episode of hart h from its requests or at random
  task automatic start_episode(int h);
    int s;
    if (sp_head[h] != sp_tail[h]) begin
      s = sp_head[h] % SPEC_N;
      ep_kind[h] = sp_kind[h][s];
      ep_pcsel[h] = sp_pcsel[h][s];
      ep_fill[h] = sp_fill[h][s];
      ep_t[h] = sp_lat[h][s];
      ep_mshr[h] = sp_merge[h][s];
      ep_exit[h] = sp_exit[h][s];
      ep_k[h] = sp_k[h][s];
      ep_pf[h] = sp_pf[h][s];
      sp_head[h]++;
    end else if (cfg_random_eps && chance(40)) begin
      int r;
      r = rnd(100);
      ep_kind[h] = (r < 80) ? EK_MISS : (r < 90) ? EK_NOMARK : EK_STALE;
      ep_pcsel[h] = rnd(12);
      r = rnd(100);
      ep_fill[h] = (r < 82) ? FM_LAT : (r < 90) ? FM_DECISION : (r < 97) ? FM_ENTRY : FM_RACE;
      ep_t[h] = 20 + rnd(380);
      r = rnd(100);
      ep_mshr[h] = (r < 70) ? 0 : (r < 90) ? 1 : 3;
      r = rnd(100);
      ep_exit[h] = (r < 76) ? XM_FILL : (r < 88) ? XM_IRQ : XM_DISABLE;
      ep_k[h] = 1 + rnd(60);
      ep_pf[h] = rnd(3);
    end else begin
      return;
    end
    ep_pc[h] = pc_of(ep_pcsel[h]);
    ep_we[h] = chance(900);
    ep_fp[h] = chance(200);
    ep_preg[h] = rnd(PREG_INT_N);
    ep_lq[h] = -1;
    ep_disp[h] = 0;
    ep_again[h] = 0;
    ep_res[h] = 0;
    ep_head[h] = 0;
    ep_served[h] = 0;
    ep_irq_exit[h] = 0;
    ep_want_entry_fill[h] = 0;
    ph[h] = PH_LOAD;
    if (debug)
      $display(
          "tb_jc_ra %s: cycle %0d hart %0d episode kind %0d pc %0h fill %0d exit %0d",
          NAME,
          cyc,
          h,
          ep_kind[h],
          ep_pc[h],
          ep_fill[h],
          ep_exit[h]
      );
  endtask

  // Dispatch the episode load, or the same load again after a flush
  task automatic dispatch_episode(int h, bit again);
    int e;
    e = free_lq(ep_kind[h] == EK_STALE && !again);
    if (e < 0) e = free_lq(0);
    if (e < 0 || lanes_used >= LANES) return;
    if (ep_kind[h] == EK_STALE && !again && mk_wait[e]) seen[CV_STALE_HEAD]++;
    lq_owner[e] = h;
    ep_lq[h] = e;
    dispatch(e);
    ep_disp[h] = 1;
    ep_res[h] = 0;
    ep_served[h] = 0;
    ep_head[h] = 0;
    ep_head_at[h] = (ep_fill[h] == FM_RACE) ? cyc + 1 : cyc + 1 + rnd(12);
    if (ep_kind[h] == EK_MISS) begin
      if (again) begin
        // The refetched load joins its MSHR if it is still out, else it hits
        ep_res_at[h]   = cyc + 2 + rnd(4);
        ep_alloc_at[h] = -1;
      end else if (ep_mshr[h] >= 3 && join_pf(h, ep_mshr[h] == 4) >= 0) begin
        ep_mshr[h] = join_pf(h, ep_mshr[h] == 4);
        ep_gen[h] = ms_gen[ep_mshr[h]];
        ep_alloc_at[h] = -1;
        ep_res_at[h] = cyc + 2 + rnd(6);
      end else if (ep_mshr[h] >= 1 && ep_mshr[h] <= 2 && out_mshr(ep_mshr[h] == 2 || chance(600)) >= 0) begin
        ep_mshr[h] = out_mshr(ep_mshr[h] == 2 || chance(600));
        ep_gen[h] = ms_gen[ep_mshr[h]];
        ep_alloc_at[h] = -1;
        ep_res_at[h] = cyc + 2 + rnd(6);
      end else begin
        ep_mshr[h] = -1;
        ep_alloc_at[h] = cyc + 1 + rnd(3);
        ep_res_at[h] = ep_alloc_at[h] + 2;
      end
    end else begin
      ep_res_at[h]  = chance(500) ? cyc + 2 + rnd(6) : -1;
      ep_done_at[h] = ep_head_at[h] + 40 + rnd(200);
    end
  endtask

  // ---------------------------------------------------------------- world: one cycle of inputs
  task automatic world_drive();
    bit want_flush[H];
    bit flush_exit[H];

    // Idle values, with noise in the fields that valid bits qualify
    ra_head_valid_i = '0;
    ra_head_lq_i = H * LQ_IDX_W'(rnd32());
    ra_head_pc_i = {H{PC_W'(rnd32())}};
    ra_head_dst_we_i = H'(rnd32());
    ra_head_dst_fp_i = H'(rnd32());
    ra_head_dst_preg_i = H * PREG_W'(rnd32());
    cm_valid_i = '0;
    cm_ra_i = COMMIT_W'(rnd32());
    cm_hart_i = COMMIT_W * HART_W'(rnd32());
    ds_valid_i = '0;
    ds_lq_i = '0;
    ds_lq_idx_i = LANES * LQ_IDX_W'(rnd32());
    ld_res_valid_i = '0;
    ld_res_miss_i = PIPES'(rnd32());
    ld_res_hart_i = PIPES * HART_W'(rnd32());
    ld_res_lq_idx_i = PIPES * LQ_IDX_W'(rnd32());
    ld_res_mshr_i = PIPES * MSHR_IDX_W'(rnd32());
    mshr_alloc_i = '0;
    mshr_alloc_pf_i = '0;
    fill_valid_i = 1'b0;
    fill_mshr_i = MSHR_IDX_W'(rnd32());
    // Beats of L1D fills: the error of a last beat belongs to the fill reported one cycle later
    dc_fill_valid_i = fchance(700);
    dc_fill_last_i = fchance(700);
    dc_fill_err_i = fchance(200);
    flush_valid_i = 1'b0;
    flush_hart_i = HART_W'(rnd32());
    flush_ra_exit_i = 1'b0;
    obs_cm_store = '0;
    obs_drain_valid = 1'b0;
    obs_drain_hart = '0;
    obs_csr_we = '0;
    obs_lk_accept = 1'b0;
    obs_lk_hart = '0;
    lanes_used = 0;
    pipes_used = 0;
    cm_used = 0;

    // Controls
    for (int h = 0; h < H; h++) begin
      ra_en_i[h] = cfg_en[h] && !ep_en_forced_off[h];
      ra_short_en_i[h] = cfg_short_en[h];
      ra_overlap_en_i[h] = cfg_ovl_en[h];
      ra_useless_en_i[h] = cfg_use_en[h];
      ra_threshold_i[h*LIM_W+:LIM_W] = LIM_W'(cfg_threshold[h]);
      ra_short_limit_i[h*LIM_W+:LIM_W] = LIM_W'(cfg_limit[h]);
    end
    smt_ra_yield_i = YIELD_W'(cfg_yield);
    smt_pf_cap_i   = CAP_W'(cfg_pf_cap);

    // MSHR counts seen this cycle
    begin
      int busy, pfb;
      busy = 0;
      pfb  = 0;
      for (int m = 0; m < MSHR_N; m++) begin
        if (ms_state[m] != MS_FREE) busy++;
        if (ms_state[m] != MS_FREE && ms_pf[m]) pfb++;
      end
      mshr_busy_i = CAP_W'(busy);
      pf_busy_i   = CAP_W'(pfb);
      // Keep free MSHRs from a hart now and then, as jc_dc does for the other hart's share
      for (int h = 0; h < H; h++) begin
        if (kept_left[h] > 0) kept_left[h]--;
        else if (H == 2) kept_left[h] = kchance_len(4, 300);
        mshr_kept_i[h] = (H == 2) && kept_left[h] > 0 && busy < MSHR_N && !(kept_left[1-h] > 0);
      end
    end
    for (int h = 0; h < H; h++) begin
      pf_issued_i[h*EVT_W+:EVT_W] = EVT_W'(pf_next[h]);
      pf_dropped_i[h*EVT_W+:EVT_W] = (ph[h] == PH_RA && chance(30)) ? EVT_W'(rnd(4)) : '0;
      pf_next[h] = 0;
    end

    // Trace slots of commits made TRACE_DELAY cycles ago
    obs_trc_valid = '0;
    obs_trc_hart  = '0;
    for (int l = 0; l < COMMIT_W; l++) begin
      obs_trc_valid[l] = trc_pipe_v[TRACE_DELAY-1][l];
      obs_trc_hart[l*HART_W+:HART_W] = HART_W'(trc_pipe_h[TRACE_DELAY-1][l]);
    end

    // Phase changes that the design's registered outputs start
    for (int h = 0; h < H; h++) begin
      if (ra_enter_o[h] && ph[h] != PH_RA) begin
        hold_commits[h] = 0;
        ph[h] = PH_RA;
        ep_ra_at[h] = cyc;
        ep_head_at[h] = cyc + rnd(3);
        if (ep_exit[h] == XM_IRQ) ep_t[h] = cyc + ep_k[h];
        if (ep_exit[h] == XM_DISABLE) ep_en_off_at[h] = cyc + ep_k[h];
        edge_ovl[h] = chance(cfg_edge_rate) && ep_exit[h] == XM_FILL;
        edge_k[h] = rnd(2);
        // A directed join takes a prefetch a few cycles older than half, which stays marked
        if (cfg_edge_pc >= 0) edge_k[h] = -4;
        edge_pf[h] = -1;
      end
      if (ra_exit_req_o[h] && ph[h] == PH_RA) begin
        ph[h]   = PH_RAX;
        ep_t[h] = cyc + rnd(7);
      end
    end

    // Hart activity
    for (int h = 0; h < H; h++) begin
      want_flush[h] = 0;
      flush_exit[h] = 0;
      case (ph[h])
        PH_IDLE: begin
          if (edge_ovl[h]) begin
            // The next load joins the prefetch timed at half the blocking age
            edge_ovl[h] = 0;
            if (edge_pf[h] >= 0)
              push_spec(h, EK_MISS, (cfg_edge_pc >= 0) ? cfg_edge_pc : rnd(12), FM_LAT, 100 + rnd(200), 4,
                        XM_FILL, 0, rnd(3));
            if (irq_line[h] == 0) start_episode(h);
          end else begin
            if (irq_line[h] == 0) start_episode(h);
            if (chance(300)) commit_lane(h, 0, chance(300));
            if (chance(150)) commit_lane(h, 0, 0);
          end
          if (chance(10)) obs_csr_we[h] = 1'b1;
          if (chance(5)) begin
            obs_lk_accept = 1'b1;
            obs_lk_hart   = HART_W'(h);
          end
        end
        PH_LOAD: begin
          if (!ep_disp[h]) begin
            dispatch_episode(h, ep_again[h]);
          end else begin
            // MSHR allocation and the load's result
            if (ep_kind[h] == EK_MISS && ep_alloc_at[h] == cyc) begin
              int m;
              m = free_mshr();
              if (m < 0) begin
                m = out_mshr(0);
                ep_res_at[h] = cyc + 2;
              end else begin
                alloc_mshr(m, 0, (ep_t[h] < 20) ? 20 + rnd(200) : int'(ep_t[h]));
                if (ep_fill[h] != FM_LAT || ep_exit[h] != XM_FILL) ms_hold[m] = 1;
              end
              ep_mshr[h] = m;
              if (m >= 0) ep_gen[h] = ms_gen[m];
            end
            if (!ep_res[h] && ep_res_at[h] >= 0 && cyc >= ep_res_at[h] && pipes_used < PIPES) begin
              if (ep_kind[h] == EK_MISS && ep_live(h)) begin
                result(ep_lq[h], h, 1, ep_mshr[h]);
              end else begin
                result(ep_lq[h], h, 0, rnd(MSHR_N));
                if (ep_kind[h] == EK_MISS) begin
                  ep_served[h]  = 1;
                  ep_done_at[h] = cyc + 1 + rnd(3);
                end
              end
              ep_res[h] = 1;
            end
            if (ep_kind[h] == EK_MISS && ep_mshr[h] < 0 && ep_alloc_at[h] < 0 && !ep_served[h]) begin
              ep_served[h]  = 1;
              ep_done_at[h] = cyc + 1;
            end

            // At the head until the load completes
            if (cyc >= ep_head_at[h]) begin
              ep_head[h] = 1;
              ra_head_valid_i[h] = 1'b1;
              ra_head_lq_i[h*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'(ep_lq[h]);
              ra_head_pc_i[h*PC_W+:PC_W] = PC_W'(ep_pc[h]);
              ra_head_dst_we_i[h] = ep_we[h];
              ra_head_dst_fp_i[h] = ep_fp[h];
              ra_head_dst_preg_i[h*PREG_W+:PREG_W] = PREG_W'(ep_preg[h]);
              if (ep_kind[h] != EK_MISS) seen[CV_NOMARK_HEAD] += (ep_kind[h] == EK_NOMARK);
            end else if (!hold_commits[h] && chance(200)) begin
              commit_lane(h, 0, chance(200));
            end
            if ((ep_served[h] || ep_kind[h] != EK_MISS) && cyc >= ep_done_at[h] && ep_head[h]) begin
              ph[h] = PH_DONE;
              ra_head_valid_i[h] = 1'b0;
            end

            // An interrupt taken at the head kills the load
            if (ph[h] == PH_LOAD && cfg_irq_rate > 0 && chance(cfg_irq_rate)) begin
              irq_line[h] = 1;
              irq_since[h] = cyc;
              ra_head_valid_i[h] = 1'b0;
              ph[h] = PH_TRAP;
              ep_t[h] = cyc + 2;
              seen[CV_IRQ_NORMAL]++;
            end
          end
        end
        PH_DONE: begin
          hold_commits[h] = 0;
          commit_lane(h, 0, 0);
          if (ep_lq[h] >= 0) lq_owner[ep_lq[h]] = LQ_FREE;
          ep_lq[h] = -1;
          ph[h] = PH_IDLE;
        end
        PH_RA, PH_RAX: begin
          if (cyc < ep_head_at[h]) begin
            ra_head_valid_i[h] = 1'b1;
            ra_head_lq_i[h*LQ_IDX_W+:LQ_IDX_W] = LQ_IDX_W'(ep_lq[h]);
          end
          if (chance(600)) commit_lane(h, 1, 0);
          if (chance(400)) commit_lane(h, 1, 0);
          if (ep_pf[h] != 0 && chance(ep_pf[h] == 1 ? 40 : 150)) begin
            int m;
            m = free_mshr();
            if (m >= 0 && int'(pf_busy_i) < cfg_pf_cap) begin
              alloc_mshr(m, 1, 30 + rnd(250));
              mshr_alloc_pf_i[h*MSHR_N+m] = 1'b1;
              pf_next[h]++;
            end
          end
          // A prefetch timed to be half as old as the blocking MSHR, or one cycle less, when
          // the blocking fill comes
          if (edge_ovl[h] && edge_pf[h] < 0 && ph[h] == PH_RA && ep_live(h) && !ms_hold[ep_mshr[h]] &&
              cyc == ms_fill_at[ep_mshr[h]] - (ms_fill_at[ep_mshr[h]] - md_alloc[ep_mshr[h]]) / 2 +
              edge_k[h]) begin
            int m;
            m = free_mshr();
            if (m >= 0 && int'(pf_busy_i) < cfg_pf_cap) begin
              alloc_mshr(m, 1, 400);
              mshr_alloc_pf_i[h*MSHR_N+m] = 1'b1;
              pf_next[h]++;
              edge_pf[h] = m;
            end
          end
          if (ph[h] == PH_RA && ep_exit[h] == XM_IRQ && cyc >= ep_t[h] && !irq_line[h]) begin
            irq_line[h] = 1;
            irq_since[h] = cyc;
            ep_irq_exit[h] = 1;
          end
          if (ph[h] == PH_RA && ep_exit[h] == XM_DISABLE && cyc >= ep_en_off_at[h] &&
              !ep_en_forced_off[h]) begin
            ep_en_forced_off[h] = 1;
            ra_en_i[h] = 1'b0;
            en_off_since[h] = cyc;
          end
          if (ph[h] == PH_RAX && cyc >= ep_t[h]) begin
            want_flush[h] = 1;
            flush_exit[h] = 1;
          end
        end
        PH_TRAP: begin
          if (cyc >= ep_t[h]) want_flush[h] = 1;
        end
        PH_HANDLER: begin
          if (chance(500)) commit_lane(h, 0, chance(200));
          if (cyc >= ep_t[h]) begin
            ph[h] = PH_LOAD;
            ep_disp[h] = 0;
            ep_again[h] = 1;
          end
        end
        PH_REFETCH: begin
          if (cyc >= ep_t[h]) begin
            ph[h] = PH_LOAD;
            ep_disp[h] = 0;
            ep_again[h] = 1;
          end
        end
        default: ;
      endcase
    end

    // One hart flush a cycle
    begin
      int first;
      first = rnd(H);
      for (int i = 0; i < H; i++) begin
        int h;
        h = (first + i) % H;
        if (want_flush[h] && !flush_valid_i) begin
          flush_valid_i = 1'b1;
          flush_hart_i = HART_W'(h);
          flush_ra_exit_i = flush_exit[h];
          for (int e = 0; e < LQ_N; e++) if (lq_owner[e] == h) lq_owner[e] = LQ_FREE;
          if (flush_exit[h]) begin
            if (ep_en_forced_off[h]) begin
              if (cyc - en_off_since[h] > 16)
                mismatch("exit after RA_CTRL.EN cleared", h, cyc - en_off_since[h], 16);
              else seen[CV_DISABLE_BOUND]++;
            end
            ep_en_forced_off[h] = 0;
            if (ep_irq_exit[h]) begin
              ph[h]   = PH_TRAP;
              ep_t[h] = cyc + 2 + rnd(3);
            end else begin
              ph[h]   = PH_REFETCH;
              ep_t[h] = cyc + 5 + rnd(15);
            end
          end else begin
            irq_line[h] = 0;
            hold_commits[h] = 0;
            ph[h] = PH_HANDLER;
            ep_t[h] = cyc + 10 + rnd(40);
          end
          ep_irq_exit[h] = 0;
        end
      end
    end
    irq_pending_i = '0;
    for (int h = 0; h < H; h++) irq_pending_i[h] = irq_line[h];

    // Committed stores drain, in runahead too
    begin
      int h;
      h = rnd(H);
      if (st_pend[h] > 0 && chance(300)) begin
        obs_drain_valid = 1'b1;
        obs_drain_hart  = HART_W'(h);
        st_pend[h]--;
      end
    end

    // Background loads and misses
    for (int e = 0; e < LQ_N; e++) begin
      if (lq_owner[e] == LQ_BG && lq_res_at[e] == cyc && pipes_used < PIPES) begin
        int m;
        m = out_mshr(0);
        if (m >= 0 && chance(600)) result(e, rnd(H), 1, m);
        else result(e, rnd(H), 0, rnd(MSHR_N));
      end
      if (lq_owner[e] == LQ_BG && lq_free_at[e] <= cyc) lq_owner[e] = LQ_FREE;
    end
    if (lanes_used < LANES && chance(150)) begin
      int e;
      e = free_lq(0);
      if (e >= 0) begin
        int busy;
        busy = 0;
        for (int i = 0; i < LQ_N; i++) if (lq_owner[i] == LQ_BG) busy++;
        if (busy < 12) begin
          lq_owner[e]   = LQ_BG;
          lq_res_at[e]  = cyc + 2 + rnd(8);
          lq_free_at[e] = cyc + 5 + rnd(200);
          dispatch(e);
        end
      end
    end
    while (lanes_used < LANES && chance(
        200
    )) begin
      ds_valid_i[lanes_used] = 1'b1;
      lanes_used++;
    end
    if (cfg_fill_all) begin
      for (int m = 0; m < MSHR_N; m++) if (ms_state[m] == MS_FREE) alloc_mshr(m, 0, 200 + rnd(300));
    end else if (chance(40)) begin
      int m;
      m = free_mshr();
      if (m >= 0) alloc_mshr(m, 0, 20 + rnd(480));
    end
  endtask

  // Fill of this cycle: a fill the episode asks for now, else the oldest due one
  task automatic world_fill();
    int pick;
    pick = -1;

    // Raise an interrupt, or put the MSHR age at the short limit, in a decision cycle
    for (int h = 0; h < H; h++) begin
      bit eighth;
      if (ph[h] == PH_LOAD && m_outcome(h, 0, eighth) != OC_NONE) begin
        if (chance(cfg_irq_decision)) begin
          // The head stays shown in this cycle, so only the interrupt stops the decision
          irq_line[h] = 1;
          irq_pending_i[h] = 1'b1;
          irq_since[h] = cyc;
          ph[h] = PH_TRAP;
          ep_t[h] = cyc + 2;
          seen[CV_IRQ_AT_DECISION]++;
        end else if (chance(cfg_edge_rate)) begin
          int age;
          age = sat(int'(cyc - md_alloc[mk_mshr[head_e(h)]]));
          ra_short_limit_i[h*LIM_W+:LIM_W] = LIM_W'(age - rnd(2));
          seen[CV_EDGE_LIMIT]++;
        end
      end
    end

    for (int h = 0; h < H; h++) begin
      bit eighth;
      int oc;
      if (ph[h] == PH_LOAD && ep_kind[h] == EK_MISS && ep_live(h)) begin
        oc = m_outcome(h, 0, eighth);
        if (oc != OC_NONE) begin
          if (ep_fill[h] == FM_DECISION && pick < 0) begin
            pick = ep_mshr[h];
          end else if (ep_fill[h] == FM_ENTRY && oc == OC_ENTER && !ep_want_entry_fill[h]) begin
            ep_want_entry_fill[h] = 1;
            ms_fill_at[ep_mshr[h]] = cyc + 1;
            ms_exact[ep_mshr[h]] = 1;
            ms_hold[ep_mshr[h]] = 0;
          end else if (!(oc == OC_ENTER && ep_exit[h] != XM_FILL)) begin
            // No period will end this fill: let it come
            ms_hold[ep_mshr[h]] = 0;
          end
        end
      end
      if ((ph[h] == PH_REFETCH || ph[h] == PH_HANDLER || ph[h] == PH_TRAP || ph[h] == PH_IDLE) &&
          ep_live(
              h
          ) && ms_hold[ep_mshr[h]])
        ms_hold[ep_mshr[h]] = 0;
    end
    for (int m = 0; m < MSHR_N; m++) begin
      if (ms_hold[m] && ms_fill_at[m] + 3000 < cyc) ms_hold[m] = 0;
    end
    for (int h = 0; h < H; h++) begin
      for (int p = 0; p < PIPES; p++) begin
        if (pick < 0 && ph[h] == PH_LOAD && ep_fill[h] == FM_RACE && ep_live(
                h
            ) && ld_res_valid_i[p] && ld_res_miss_i[p] &&
                int'(ld_res_lq_idx_i[p*LQ_IDX_W+:LQ_IDX_W]) == ep_lq[h]) begin
          pick = ep_mshr[h];
          seen[CV_RESULT_FILL]++;
        end
      end
    end
    for (int p = 0; p < PIPES; p++) begin
      int m;
      m = int'(ld_res_mshr_i[p*MSHR_IDX_W+:MSHR_IDX_W]);
      if (pick < 0 && ld_res_valid_i[p] && ld_res_miss_i[p] && ms_state[m] == MS_OUT &&
          !ms_hold[m] && !ms_exact[m] && chance(
              60
          )) begin
        pick = m;
        seen[CV_RESULT_FILL]++;
      end
    end
    if (pick < 0) begin
      for (int m = 0; m < MSHR_N; m++) begin
        if (ms_state[m] == MS_OUT && ms_exact[m] && ms_fill_at[m] <= cyc) pick = m;
      end
    end
    if (pick < 0) begin
      longint best;
      best = cyc + 1;
      for (int m = 0; m < MSHR_N; m++) begin
        if (ms_state[m] == MS_OUT && !ms_hold[m] && ms_fill_at[m] < best) begin
          best = ms_fill_at[m];
          pick = m;
        end
      end
    end
    if (pick >= 0) begin
      fill_valid_i = 1'b1;
      fill_mshr_i  = MSHR_IDX_W'(pick);
    end

    // Hand the blocking MSHR to a new demand miss in the cycle of its fill
    realloc_mshr = -1;
    for (int h = 0; h < H; h++) begin
      if (cfg_realloc_rate > 0 && pick >= 0 && realloc_mshr < 0 && ms_mode[h] == 1 &&
          pr_blk[h] == pick && chance(cfg_realloc_rate)) begin
        mshr_alloc_i[pick] = 1'b1;
        realloc_mshr = pick;
      end
    end
  endtask

  // World state over the clock edge
  task automatic world_post();
    // Trace pipe
    for (int d = TRACE_DELAY - 1; d > 0; d--) begin
      trc_pipe_v[d] = trc_pipe_v[d-1];
      trc_pipe_h[d] = trc_pipe_h[d-1];
    end
    for (int l = 0; l < COMMIT_W; l++) begin
      trc_pipe_v[0][l] = cm_valid_i[l] && !cm_ra_i[l];
      trc_pipe_h[0][l] = int'(cm_hart_i[l*HART_W+:HART_W]);
    end

    // MSHR life: outstanding, installing, free
    for (int m = 0; m < MSHR_N; m++) begin
      if (ms_state[m] == MS_INST && ms_free_at[m] <= cyc + 1) begin
        ms_state[m] = MS_FREE;
        if (cfg_fill_all) begin
          // Keep every MSHR taken: the freed one is allocated again at once
          ms_state[m]   = MS_INST;
          ms_free_at[m] = cyc + 2;
        end
      end
    end
    if (fill_valid_i) begin
      int m;
      m = int'(fill_mshr_i);
      ms_state[m] = MS_INST;
      ms_exact[m] = 0;
      ms_hold[m] = 0;
      ms_free_at[m] = cyc + 1 + rnd(4);
      for (int h = 0; h < H; h++) begin
        if (ph[h] == PH_LOAD && ep_kind[h] == EK_MISS && ep_mshr[h] == m && ms_gen[m] == ep_gen[h] &&
            ep_res[h] && !ep_served[h]) begin
          ep_served[h]  = 1;
          ep_done_at[h] = cyc + 1 + rnd(4);
        end
      end
    end
    if (realloc_mshr >= 0) alloc_mshr(realloc_mshr, 0, 20 + rnd(300));
    for (int h = 0; h < H; h++) begin
      if (ep_en_forced_off[h] && ra_active_o[h] && cyc - en_off_since[h] > 16) begin
        mismatch("exit bound after RA_CTRL.EN cleared", h, cyc - en_off_since[h], 16);
      end
    end
  endtask

  // ---------------------------------------------------------------- reset of the world
  task automatic world_reset();
    for (int h = 0; h < H; h++) kept_left[h] = 0;
    for (int m = 0; m < MSHR_N; m++) begin
      ms_state[m] = MS_FREE;
      ms_pf[m] = 0;
      ms_exact[m] = 0;
      ms_hold[m] = 0;
      ms_fill_at[m] = 0;
      ms_gen[m] = 0;
    end
    for (int e = 0; e < LQ_N; e++) begin
      lq_owner[e]   = LQ_FREE;
      lq_res_at[e]  = -1;
      lq_free_at[e] = 0;
    end
    for (int h = 0; h < H; h++) begin
      ph[h] = PH_IDLE;
      ep_lq[h] = -1;
      ep_mshr[h] = -1;
      ep_disp[h] = 0;
      ep_again[h] = 0;
      ep_en_forced_off[h] = 0;
      ep_irq_exit[h] = 0;
      irq_line[h] = 0;
      st_pend[h] = 0;
      pf_next[h] = 0;
      edge_ovl[h] = 0;
      edge_pf[h] = -1;
      hold_commits[h] = 0;
      sp_head[h] = sp_tail[h];
    end
    for (int d = 0; d < TRACE_DELAY; d++) begin
      for (int l = 0; l < COMMIT_W; l++) begin
        trc_pipe_v[d][l] = 0;
        trc_pipe_h[d][l] = 0;
      end
    end
  endtask

  // Inputs held in reset: random, which the design must ignore
  task automatic drive_in_reset();
    ra_head_valid_i = H'(rnd32());
    ra_head_lq_i = H * LQ_IDX_W'(rnd32());
    cm_valid_i = COMMIT_W'(rnd32());
    ds_valid_i = LANES'(rnd32());
    ds_lq_i = LANES'(rnd32());
    ld_res_valid_i = PIPES'(rnd32());
    mshr_alloc_i = MSHR_N'(rnd32());
    mshr_alloc_pf_i = {H{MSHR_N'(rnd32())}};
    fill_valid_i = 1'(rnd32());
    flush_valid_i = 1'(rnd32());
    flush_ra_exit_i = 1'(rnd32());
    irq_pending_i = H'(rnd32());
    pf_issued_i = H * EVT_W'(rnd32());
    pf_dropped_i = H * EVT_W'(rnd32());
    obs_trc_valid = '0;
    obs_cm_store = '0;
    obs_drain_valid = 1'b0;
    obs_csr_we = '0;
    obs_lk_accept = 1'b0;
  endtask

  task automatic check_in_reset();
    expect_eq("outputs in reset", 0, longint'({
              ra_enter_o,
              ra_active_o,
              ra_exit_req_o,
              ra_dst_valid_o,
              fetch_stop_o,
              hart_yield_o,
              evt_ra_entered_o,
              evt_ra_flt_short_o,
              evt_ra_flt_overlap_o,
              evt_ra_flt_useless_o,
              evt_pf_issued_o,
              evt_pf_dropped_o
              }), 0);
  endtask

  // Break one guarantee in a period so that the checker must fire (negative runs only)
  task automatic plant_violation();
    for (int h = 0; h < H; h++) begin
      if (!planted && ra_active_o[h] && cyc - ep_ra_at[h] > 8 && ph[h] == PH_RA) begin
        planted = 1;
        $display("tb_jc_ra %s: cycle %0d planting violation %0d on hart %0d", NAME, cyc, plant, h);
        case (plant)
          1: begin
            cm_valid_i[0] = 1'b1;
            cm_ra_i[0] = 1'b0;
            cm_hart_i[0+:HART_W] = HART_W'(h);
          end
          2: begin
            obs_trc_valid[0] = 1'b1;
            obs_trc_hart[0+:HART_W] = HART_W'(h);
          end
          3: obs_csr_we[h] = 1'b1;
          4: begin
            flush_valid_i = 1'b1;
            flush_hart_i = HART_W'(h);
            flush_ra_exit_i = 1'b0;
          end
          5: begin
            st_pend[h] = 0;
            obs_drain_valid = 1'b1;
            obs_drain_hart = HART_W'(h);
          end
          6: begin
            obs_lk_accept = 1'b1;
            obs_lk_hart   = HART_W'(h);
          end
          default: ;
        endcase
      end
    end
  endtask

  // ---------------------------------------------------------------- cycle loop
  bit running;
  int reset_left;

  always @(negedge clk_i) begin
    if (running) begin
      if (reset_req > 0) begin
        reset_left = reset_req;
        reset_req = 0;
        rst_ni = 1'b0;
      end
      // Release at a falling edge, so the first edge out of reset sees traffic
      if (!rst_ni && reset_left <= 0) rst_ni = 1'b1;
      if (!rst_ni) begin
        drive_in_reset();
        #1;
        check_in_reset();
        model_reset();
        world_reset();
        reset_left--;
      end else begin
        world_drive();
        world_fill();
        if (plant != 0) plant_violation();
        #1;
        model_cycle();
        world_post();
      end
      cyc++;
    end else if (done_o) begin
      // Quiet inputs once this harness has finished
      ra_head_valid_i = '0;
      cm_valid_i = '0;
      ds_valid_i = '0;
      ld_res_valid_i = '0;
      mshr_alloc_i = '0;
      fill_valid_i = 1'b0;
      flush_valid_i = 1'b0;
      irq_pending_i = '0;
      pf_issued_i = '0;
      pf_dropped_i = '0;
      obs_trc_valid = '0;
      obs_cm_store = '0;
      obs_drain_valid = 1'b0;
      obs_csr_we = '0;
      obs_lk_accept = 1'b0;
    end
  end

  // ---------------------------------------------------------------- sequence
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk_i);
  endtask

  task automatic wait_idle(int h, int limit);
    int n;
    n = 0;
    while ((sp_head[h] != sp_tail[h] || ph[h] != PH_IDLE) && n < limit) begin
      @(posedge clk_i);
      n++;
    end
    if (n >= limit) begin
      errors++;
      $display("tb_jc_ra %s: hart %0d did not finish its episodes within %0d cycles", NAME, h,
               limit);
      $display(
          "tb_jc_ra %s: phase %0d kind %0d lq %0d mshr %0d live %0d disp %0d res %0d served %0d",
          NAME, ph[h], ep_kind[h], ep_lq[h], ep_mshr[h], ep_live(h), ep_disp[h], ep_res[h],
          ep_served[h]);
    end
  endtask

  task automatic cfg_default();
    for (int h = 0; h < H; h++) begin
      cfg_en[h] = 1;
      cfg_short_en[h] = 1;
      cfg_ovl_en[h] = 1;
      cfg_use_en[h] = 1;
      cfg_threshold[h] = 32;
      cfg_limit[h] = 200;
    end
    cfg_yield = 2;
    cfg_pf_cap = 12;
    cfg_irq_rate = 0;
    cfg_edge_rate = 0;
    cfg_realloc_rate = 0;
    cfg_irq_decision = 0;
    cfg_fill_all = 0;
    cfg_random_eps = 0;
  endtask

  task automatic cfg_random();
    int r;
    for (int h = 0; h < H; h++) begin
      cfg_en[h] = chance(950);
      cfg_short_en[h] = chance(800);
      cfg_ovl_en[h] = chance(800);
      cfg_use_en[h] = chance(850);
      r = rnd(8);
      cfg_threshold[h] = (r == 0) ? 0 : (r == 1) ? 1 : (r == 2) ? 3 : (r < 6) ? 8 + rnd(40) : 32;
      r = rnd(6);
      cfg_limit[h] = (r == 0) ? CNT_MAX : (r == 1) ? rnd(60) : 60 + rnd(400);
    end
    cfg_yield = rnd(16);
    cfg_pf_cap = rnd(6) == 0 ? rnd(4) : 4 + rnd(14);
    cfg_irq_rate = rnd(3);
    cfg_edge_rate = 100 + rnd(300);
    cfg_irq_decision = 20 + rnd(40);
  endtask

  // Directed sequences
  task automatic seq_basic();
    $display("tb_jc_ra %s: entry, fill, interrupt and disable exits", NAME);
    for (int h = 0; h < H; h++) begin
      cfg_limit[h]  = 1000;
      cfg_ovl_en[h] = 0;
      cfg_use_en[h] = 0;
      push_spec(h, EK_MISS, 0, FM_LAT, 180, 0, XM_FILL, 0, 2);
      push_spec(h, EK_MISS, 1, FM_DECISION, 300, 0, XM_FILL, 0, 0);
      push_spec(h, EK_MISS, 2, FM_ENTRY, 300, 0, XM_FILL, 0, 2);
      push_spec(h, EK_MISS, 3, FM_LAT, 400, 0, XM_IRQ, 20, 2);
      push_spec(h, EK_MISS, 4, FM_LAT, 400, 0, XM_DISABLE, 15, 2);
      push_spec(h, EK_NOMARK, 5, FM_LAT, 0, 0, XM_FILL, 0, 0);
      push_spec(h, EK_STALE, 6, FM_LAT, 0, 0, XM_FILL, 0, 0);
    end
    for (int h = 0; h < H; h++) wait_idle(h, 20000);
    // A decision while EN is clear counts nothing, and is not taken again when EN returns
    for (int h = 0; h < H; h++) begin
      cfg_en[h] = 0;
      push_spec(h, EK_MISS, 5, FM_LAT, 150, 0, XM_FILL, 0, 0);
    end
    wait_cycles(60);
    for (int h = 0; h < H; h++) cfg_en[h] = 1;
    for (int h = 0; h < H; h++) wait_idle(h, 20000);
    // Decisions at the first waiting cycle, and a miss result that meets its fill
    for (int h = 0; h < H; h++) begin
      cfg_threshold[h] = 0;
      push_spec(h, EK_MISS, 1, FM_LAT, 150, 0, XM_FILL, 0, 1);
      push_spec(h, EK_MISS, 2, FM_DECISION, 150, 0, XM_FILL, 0, 1);
      repeat (4) push_spec(h, EK_MISS, 3, FM_RACE, 150, 0, XM_FILL, 0, 0);
    end
    for (int h = 0; h < H; h++) wait_idle(h, 20000);
    // An interrupt raised in the decision cycle stops the decision
    cfg_irq_decision = 1000;
    for (int h = 0; h < H; h++) repeat (2) push_spec(h, EK_MISS, 4, FM_LAT, 150, 0, XM_FILL, 0, 0);
    for (int h = 0; h < H; h++) wait_idle(h, 20000);
    cfg_irq_decision = 0;
    for (int h = 0; h < H; h++) wait_idle(h, 20000);
    for (int h = 0; h < H; h++) begin
      cfg_threshold[h] = 32;
      cfg_ovl_en[h] = 1;
      cfg_use_en[h] = 1;
    end
  endtask

  // Counter of one entry driven down, the eighth decision, recovery, and no lowering without room
  task automatic seq_useless(int h);
    $display("tb_jc_ra %s: useless filter on hart %0d", NAME, h);
    cfg_short_en[h] = 0;
    cfg_ovl_en[h] = 0;
    cfg_threshold[h] = 4;
    // A period without a prefetch but with room lowers the counter to 1, then one blocked
    push_spec(h, EK_MISS, 7, FM_LAT, 120, 0, XM_FILL, 0, 0);
    push_spec(h, EK_MISS, 7, FM_LAT, 120, 0, XM_FILL, 0, 0);
    // Six more blocked, the eighth runs and prefetches (2), then entries with prefetches (3)
    repeat (8) push_spec(h, EK_MISS, 7, FM_LAT, 80, 0, XM_FILL, 0, 2);
    // Two periods without a prefetch (2, 1), then seven blocked and the eighth runs (2)
    push_spec(h, EK_MISS, 7, FM_LAT, 120, 0, XM_FILL, 0, 0);
    push_spec(h, EK_MISS, 7, FM_LAT, 120, 0, XM_FILL, 0, 0);
    wait_idle(h, 40000);
    repeat (8) push_spec(h, EK_MISS, 7, FM_LAT, 80, 0, XM_FILL, 0, 2);
    wait_idle(h, 40000);
    // No room in the whole period: the counter stays, so the next one enters
    cfg_fill_all = 1;
    push_spec(h, EK_MISS, 7, FM_LAT, 150, 0, XM_FILL, 0, 0);
    wait_idle(h, 20000);
    cfg_fill_all = 0;
    push_spec(h, EK_MISS, 7, FM_LAT, 150, 0, XM_FILL, 0, 0);
    push_spec(h, EK_MISS, 7, FM_LAT, 150, 0, XM_FILL, 0, 0);
    wait_idle(h, 20000);
    cfg_short_en[h] = 1;
    cfg_ovl_en[h]   = 1;
  endtask

  // Short and overlap filters, and only the first blocking filter counted
  task automatic seq_filters(int h);
    $display("tb_jc_ra %s: short and overlap filters on hart %0d", NAME, h);
    cfg_threshold[h] = 8;
    cfg_limit[h] = 100;
    // A period without prefetches lowers entry 8, then a load merged into an old MSHR is
    // blocked by short, which is counted although useless would block too
    push_spec(h, EK_MISS, 8, FM_LAT, 300, 0, XM_FILL, 0, 0);
    push_spec(h, EK_MISS, 8, FM_LAT, 0, 2, XM_FILL, 0, 0);
    // A period with prefetches marks its early ones, and a load of entry 8 that joins one is
    // blocked by overlap before useless
    repeat (2) begin
      push_spec(h, EK_MISS, 9, FM_LAT, 250, 0, XM_FILL, 0, 2);
      push_spec(h, EK_MISS, 8, FM_LAT, 250, 3, XM_FILL, 0, 0);
    end
    push_spec(h, EK_MISS, 9, FM_LAT, 250, 0, XM_FILL, 0, 0);
    wait_idle(h, 20000);
    // The same with a timed prefetch that stays marked, joined by a load of entry 8
    cfg_edge_rate = 1000;
    cfg_edge_pc = 8;
    repeat (2) begin
      push_spec(h, EK_MISS, 9, FM_LAT, 250, 0, XM_FILL, 0, 0);
      wait_idle(h, 20000);
      // Let the joining load run before the next period
      wait_cycles(3);
      wait_idle(h, 20000);
    end
    cfg_edge_rate = 0;
    cfg_edge_pc = -1;
    // Loads decided with the age at the short limit, and loads that join a prefetch timed at
    // half the blocking age at the exit
    cfg_edge_rate = 1000;
    cfg_use_en[h] = 0;
    for (int i = 0; i < 6; i++) begin
      push_spec(h, EK_MISS, 9, FM_LAT, 200, 0, XM_FILL, 0, 2);
      wait_idle(h, 20000);
    end
    cfg_edge_rate = 0;
    cfg_use_en[h] = 1;
  endtask

  // The blocking MSHR allocated again in the cycle of its fill, with a prefetch timed at half
  // the blocking age, so the marks must be compared with the age of the allocation filled
  task automatic seq_realloc(int h);
    $display("tb_jc_ra %s: blocking MSHR allocated again at its fill on hart %0d", NAME, h);
    cfg_threshold[h] = 8;
    cfg_limit[h] = 1000;
    cfg_use_en[h] = 0;
    cfg_edge_rate = 1000;
    cfg_realloc_rate = 1000;
    for (int i = 0; i < 6; i++) begin
      push_spec(h, EK_MISS, 9, FM_LAT, 200, 0, XM_FILL, 0, 2);
      wait_idle(h, 20000);
    end
    cfg_edge_rate = 0;
    cfg_realloc_rate = 0;
    cfg_use_en[h] = 1;
  endtask

  // Both harts in runahead while every MSHR is taken
  task automatic seq_both_full();
    $display("tb_jc_ra %s: both harts in runahead with all 16 MSHRs taken", NAME);
    for (int h = 0; h < H; h++) begin
      cfg_threshold[h] = 10;
      cfg_limit[h] = 1000;
      cfg_ovl_en[h] = 0;
      cfg_use_en[h] = 0;
    end
    cfg_fill_all = 1;
    wait_cycles(5);
    push_spec(0, EK_MISS, 11, FM_LAT, 0, 1, XM_FILL, 0, 2);
    push_spec(1, EK_MISS, 10, FM_LAT, 0, 1, XM_FILL, 0, 2);
    wait_idle(0, 20000);
    wait_idle(1, 20000);
    cfg_fill_all = 0;
    for (int h = 0; h < H; h++) begin
      cfg_ovl_en[h] = 1;
      cfg_use_en[h] = 1;
    end
  endtask

  initial begin
    int seed;
    rst_ni = 1'b0;
    running = 0;
    done_o = 0;
    checks = 0;
    errors = 0;
    cyc = 0;
    planted = 0;
    reset_req = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("plant=%d", plant)) plant = 0;
    debug  = $test$plusargs("debug");
    rstate = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 1_000_003 ^ longint'(SEED) << 20;
    fstate = rstate ^ 64'h5851_F42D_4C95_7F2D;
    kstate = rstate ^ 64'h2545_F491_4F6C_DD1D;
    for (int i = 0; i < CV_N; i++) begin
      seen[i] = 0;
      seen_need[i] = 1;
    end
    seen_name[CV_DECISION] = "entry decisions";
    seen_name[CV_ENTER] = "periods entered";
    seen_name[CV_SHORT] = "blocked by short";
    seen_name[CV_OVERLAP] = "blocked by overlap";
    seen_name[CV_USELESS] = "blocked by useless";
    seen_name[CV_EIGHTH] = "eighth blocked decision runs";
    seen_name[CV_QUIET_FILL] = "fill in the decision cycle";
    seen_name[CV_QUIET_EN] = "decision with EN clear";
    seen_name[CV_FILL_AT_ENTRY] = "fill in the entry cycle";
    seen_name[CV_EXIT_FILL] = "exits on the fill";
    seen_name[CV_EXIT_IRQ] = "exits on an interrupt";
    seen_name[CV_EXIT_DISABLE] = "exits on EN cleared";
    seen_name[CV_USE_UP] = "useless counter raised";
    seen_name[CV_USE_DOWN] = "useless counter lowered";
    seen_name[CV_USE_NO_ROOM] = "period without room, kept";
    seen_name[CV_SHORT_OVER_USELESS] = "short counted over useless";
    seen_name[CV_OVL_OVER_USELESS] = "overlap counted over useless";
    seen_name[CV_BOTH_ACTIVE] = "cycles both harts in runahead";
    seen_name[CV_BOTH_FULL] = "cycles both in runahead, 16 MSHRs";
    seen_name[CV_NOMARK_HEAD] = "cycles of unmarked head loads";
    seen_name[CV_STALE_HEAD] = "new loads in stale entries";
    seen_name[CV_FETCH_STOP] = "cycles of fetch stop";
    seen_name[CV_YIELD] = "cycles of yield";
    seen_name[CV_RESET_MID] = "resets in traffic";
    seen_name[CV_THRESHOLD0] = "decisions at threshold 0";
    seen_name[CV_OVL_CLEARED] = "overlap marks dropped by an exit";
    seen_name[CV_IRQ_NORMAL] = "interrupts at a waiting head";
    seen_name[CV_DISABLE_BOUND] = "exit after EN cleared, in bound";
    seen_name[CV_EDGE_LIMIT] = "decisions with age at the limit";
    seen_name[CV_EDGE_OVERLAP] = "prefetch at half the blocking age at exit";
    seen_name[CV_IRQ_AT_DECISION] = "interrupts in the decision cycle";
    seen_name[CV_RESULT_FILL] = "miss results with their fill";
    seen_name[CV_OVL_LATE] = "decisions on a late prefetch, unmarked";
    seen_name[CV_BLK_REALLOC] = "blocking fill with its MSHR allocated again";
    seen_name[CV_BLK_FILL_IRQ] = "blocking fill with an interrupt or EN clear";
    seen_name[CV_KEPT_STOP] = "cycles of fetch stop below the cap, MSHRs kept";
    seen_name[CV_USE_KEPT] = "period whose only room was kept, counter kept";
    // Not driven on purpose yet, so only counted
    seen_need[CV_BLK_FILL_IRQ] = 0;
    if (H == 1) begin
      seen_need[CV_BOTH_ACTIVE] = 0;
      seen_need[CV_BOTH_FULL]   = 0;
      seen_need[CV_KEPT_STOP]   = 0;
      seen_need[CV_USE_KEPT]    = 0;
    end
    for (int h = 0; h < H; h++) begin
      sp_head[h] = 0;
      sp_tail[h] = 0;
    end
    cfg_default();
    world_reset();
    model_reset();
    reset_req = 4;
    running   = 1;
    wait_cycles(8);

    seq_basic();
    for (int h = 0; h < H; h++) seq_useless(h);
    for (int h = 0; h < H; h++) seq_filters(h);
    if (H == 2) seq_both_full();
    $display("tb_jc_ra %s: directed part done at cycle %0d, %0d checks, %0d errors", NAME, cyc,
             checks, errors);

    // Random traffic with configuration changes and a reset in the middle
    cfg_random_eps = 1;
    for (int epoch = 0; epoch < 12; epoch++) begin
      cfg_random();
      if (epoch == 6) begin
        reset_req = 3;
        seen[CV_RESET_MID]++;
      end
      if (epoch == 9) cfg_fill_all = 1;
      wait_cycles(CYCLES / 12);
      cfg_fill_all = 0;
      $display("tb_jc_ra %s: cycle %0d, %0d checks, %0d errors", NAME, cyc, checks, errors);
    end
    cfg_random_eps = 0;
    cfg_irq_rate   = 0;
    for (int h = 0; h < H; h++) wait_idle(h, 20000);

    // Run after the random part, so that part keeps its own random sequence
    cfg_default();
    for (int h = 0; h < H; h++) seq_realloc(h);

    for (int i = 0; i < CV_N; i++) begin
      $display("tb_jc_ra %s: %s: %0d", NAME, seen_name[i], seen[i]);
      if (seen[i] < seen_need[i]) begin
        errors++;
        $display("tb_jc_ra %s: scenario never reached: %s", NAME, seen_name[i]);
      end
    end
    for (int h = 0; h < H; h++) begin
      $display("tb_jc_ra %s: hart %0d: refetched loads that kept the decision: %0d", NAME, h,
               n_kept[h]);
      $display("tb_jc_ra %s: hart %0d: blocking fills with an error: %0d", NAME, h, n_berr[h]);
      if (n_kept[h] == 0 || n_berr[h] == 0) begin
        errors++;
        $display("tb_jc_ra %s: hart %0d: refetch or blocking error never reached", NAME, h);
      end
    end
    running  = 0;
    checks_o = checks;
    errors_o = errors;
    done_o   = 1;
  end

endmodule
