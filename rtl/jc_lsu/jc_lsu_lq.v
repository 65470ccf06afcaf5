// Load queue: entries, states, ordering marks and replay candidates

module jc_lsu_lq #(
    parameter NUM_HARTS = 2
) (
    clk_i,
    rst_ni,
    brk_valid_i,
    brk_mispredict_i,
    brk_tag_i,
    flush_valid_i,
    flush_hart_i,
    ra_active_i,
    ra_enter_i,
    ra_exit_i,
    ra_blk_err_i,
    head_valid_i,
    head_id_i,
    al_valid_i,
    al_idx_i,
    al_hart_i,
    al_rob_i,
    al_mask_i,
    al_prd_i,
    al_we_i,
    al_rdfp_i,
    al_size_i,
    al_uns_i,
    al_box_i,
    al_amo_i,
    al_ssidx_i,
    al_osq_i,
    al_ra_i,
    sq_alloc_i,
    ssd_valid_i,
    ssd_lq_i,
    ssd_sq_i,
    tg_valid_i,
    tg_idx_i,
    tg_out_i,
    tg_cause_i,
    tg_va_i,
    tg_pa_i,
    tg_bm_i,
    tg_fwd_i,
    tg_fsq_i,
    tg_wk_i,
    tg_widx_i,
    tg_mark_i,
    res_valid_i,
    res_idx_i,
    res_out_i,
    sta_valid_i,
    sta_sq_i,
    sta_pa_i,
    sta_bm_i,
    sq_old_i,
    lev_valid_i,
    lev_kind_i,
    lev_hart_i,
    lev_line_i,
    dans_valid_i,
    dans_hart_i,
    dans_rob_i,
    dans_kind_i,
    dans_cause_i,
    dans_line_i,
    fl_take_i,
    fl_idx_i,
    fl_err_i,
    fl_poison_i,
    fl_noinst_i,
    en_done_i,
    en_idx_i,
    en_exc_i,
    en_cause_i,
    rp_take_i,
    cmp_clr_i,
    wp_clr_i,
    mk_clr_i,
    cm_free_i,
    sq_v_i,
    sq_av_i,
    sq_dv_i,
    sq_atom_i,
    atom_exc_i,
    v_o,
    hart_o,
    rob_o,
    prd_o,
    we_o,
    pa_o,
    mask_o,
    kill_o,
    rdfp_o,
    box_o,
    size_o,
    uns_o,
    osq_o,
    ssdv_o,
    ssd_o,
    va_o,
    st_o,
    cpend_o,
    cexc_o,
    ccause_o,
    cinv_o,
    mark_o,
    wpend_o,
    blk_err_o,
    rp_cand_o,
    io_cand_o,
    mk_valid_o,
    mk_idx_o,
    tr_valid_o,
    tr_ssidx_o,
    tr_sq_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam N = LQ_N;
  localparam W = LQ_IDX_W;
  localparam P = LSU_PIPES;
  localparam L = LSU_LANES;
  localparam NH = NUM_HARTS;

  input wire clk_i;
  input wire rst_ni;

  // Kill bus
  input wire brk_valid_i;
  input wire brk_mispredict_i;
  input wire [BR_TAG_W-1:0] brk_tag_i;
  input wire flush_valid_i;
  input wire [HART_W-1:0] flush_hart_i;

  // Runahead and ROB heads
  input wire [NH-1:0] ra_active_i;
  input wire [NH-1:0] ra_enter_i;
  input wire [NH-1:0] ra_exit_i;
  input wire [NH-1:0] ra_blk_err_i;
  input wire [NH-1:0] head_valid_i;
  input wire [NH*ROB_ID_W-1:0] head_id_i;

  // Allocation at dispatch
  input wire [L-1:0] al_valid_i;
  input wire [L*W-1:0] al_idx_i;
  input wire [HART_W-1:0] al_hart_i;
  input wire [L*ROB_ID_W-1:0] al_rob_i;
  input wire [L*BR_MASK_W-1:0] al_mask_i;
  input wire [L*PREG_W-1:0] al_prd_i;
  input wire [L-1:0] al_we_i;
  input wire [L-1:0] al_rdfp_i;
  input wire [L*SIZE_W-1:0] al_size_i;
  input wire [L-1:0] al_uns_i;
  input wire [L-1:0] al_box_i;
  input wire [L-1:0] al_amo_i;
  input wire [L*SSIT_W-1:0] al_ssidx_i;
  input wire [L*SQ_N-1:0] al_osq_i;
  input wire al_ra_i;
  input wire [SQ_N-1:0] sq_alloc_i;

  // Store-set dependences, one cycle after dispatch
  input wire [L-1:0] ssd_valid_i;
  input wire [L*W-1:0] ssd_lq_i;
  input wire [L*SQ_IDX_W-1:0] ssd_sq_i;

  // TG outcome of each pipe
  input wire [P-1:0] tg_valid_i;
  input wire [P*W-1:0] tg_idx_i;
  input wire [P*TO_W-1:0] tg_out_i;
  input wire [P*CAUSE_W-1:0] tg_cause_i;
  input wire [P*XLEN-1:0] tg_va_i;
  input wire [P*GRAN_W-1:0] tg_pa_i;
  input wire [P*BYTES_W-1:0] tg_bm_i;
  input wire [P-1:0] tg_fwd_i;
  input wire [P*SQ_IDX_W-1:0] tg_fsq_i;
  input wire [P*WK_W-1:0] tg_wk_i;
  input wire [P*SQ_IDX_W-1:0] tg_widx_i;
  input wire [P-1:0] tg_mark_i;

  // Result-stage outcome of each pipe
  input wire [P-1:0] res_valid_i;
  input wire [P*W-1:0] res_idx_i;
  input wire [P*RO_W-1:0] res_out_i;

  // Store address in TG, checked against younger executed loads
  input wire sta_valid_i;
  input wire [SQ_IDX_W-1:0] sta_sq_i;
  input wire [GRAN_W-1:0] sta_pa_i;
  input wire [BYTES_W-1:0] sta_bm_i;
  input wire [SQ_N*SQ_N-1:0] sq_old_i;

  // Lines that leave the L1D or take the other hart's store
  input wire [LEV_N-1:0] lev_valid_i;
  input wire [LEV_N-1:0] lev_kind_i;
  input wire [LEV_N*HART_W-1:0] lev_hart_i;
  input wire [LEV_N*LINE_ADDR_W-1:0] lev_line_i;

  // Walk answers
  input wire dans_valid_i;
  input wire [HART_W-1:0] dans_hart_i;
  input wire [ROB_ID_W-1:0] dans_rob_i;
  input wire [ANS_W-1:0] dans_kind_i;
  input wire [CAUSE_W-1:0] dans_cause_i;
  input wire [LINE_ADDR_W-1:0] dans_line_i;

  // Fill-served loads
  input wire fl_take_i;
  input wire [W-1:0] fl_idx_i;
  input wire fl_err_i;
  input wire fl_poison_i;
  input wire fl_noinst_i;

  // I/O load result of the head engine
  input wire en_done_i;
  input wire [W-1:0] en_idx_i;
  input wire en_exc_i;
  input wire [CAUSE_W-1:0] en_cause_i;

  // Picks made by the unit
  input wire [N-1:0] rp_take_i;
  input wire [N-1:0] cmp_clr_i;
  input wire [N-1:0] wp_clr_i;
  input wire [N-1:0] mk_clr_i;
  input wire [N-1:0] cm_free_i;

  // Store queue state
  input wire [SQ_N-1:0] sq_v_i;
  input wire [SQ_N-1:0] sq_av_i;
  input wire [SQ_N-1:0] sq_dv_i;
  input wire [SQ_N-1:0] sq_atom_i;

  // Atomics whose SQ half has completed with an exception, by LQ entry
  input wire [N-1:0] atom_exc_i;

  // Entry state
  output wire [N-1:0] v_o;
  output wire [N*HART_W-1:0] hart_o;
  output wire [N*ROB_ID_W-1:0] rob_o;
  output wire [N*PREG_W-1:0] prd_o;
  output wire [N-1:0] we_o;
  output wire [N*GRAN_W-1:0] pa_o;
  output wire [N*BR_MASK_W-1:0] mask_o;
  output wire [N-1:0] kill_o;
  output wire [N-1:0] rdfp_o;
  output wire [N-1:0] box_o;
  output wire [N*SIZE_W-1:0] size_o;
  output wire [N-1:0] uns_o;
  output wire [N*SQ_N-1:0] osq_o;
  output wire [N-1:0] ssdv_o;
  output wire [N*SQ_IDX_W-1:0] ssd_o;
  output wire [N*XLEN-1:0] va_o;
  output wire [N*LS_W-1:0] st_o;
  output wire [N-1:0] cpend_o;
  output wire [N-1:0] cexc_o;
  output wire [N*CAUSE_W-1:0] ccause_o;
  output wire [N-1:0] cinv_o;
  output wire [N-1:0] mark_o;
  output wire [N-1:0] wpend_o;
  output wire [N-1:0] blk_err_o;
  output wire [N-1:0] rp_cand_o;
  output wire [N-1:0] io_cand_o;

  // Oldest marked load of each hart not yet reported
  output wire [NH-1:0] mk_valid_o;
  output wire [NH*W-1:0] mk_idx_o;

  // Store-set training by a store address
  output wire tr_valid_o;
  output wire [SSIT_W-1:0] tr_ssidx_o;
  output wire [SQ_IDX_W-1:0] tr_sq_o;

  // Per-hart inputs padded to the largest hart count, so that a hart selects in range
  wire [MAX_HARTS*(1)-1:0] ra_active_i_all = {{(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, ra_active_i};
  wire [MAX_HARTS*(1)-1:0] ra_enter_i_all = {{(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, ra_enter_i};

  // Reads by a store index see 32 entries; the eight past the SQ read as zero
  wire [31:0] sq_v_pad = {8'd0, sq_v_i};

  // Control state
  reg [N-1:0] lq_v_q;
  reg [N*LS_W-1:0] lq_st_q;
  reg [N-1:0] lq_exe_q;
  reg [N-1:0] lq_twait_q;
  reg [N-1:0] lq_mark_q;
  reg [N-1:0] lq_msent_q;
  reg [N-1:0] lq_cpend_q;
  reg [N-1:0] lq_wpend_q;
  reg [N-1:0] lq_ssdv_q;
  reg [N*BR_MASK_W-1:0] lq_mask_q;
  reg [N-1:0] lq_blk_q;

  // Payload
  reg [N*HART_W-1:0] lq_hart_q;
  reg [N*ROB_ID_W-1:0] lq_rob_q;
  reg [N*PREG_W-1:0] lq_prd_q;
  reg [N-1:0] lq_we_q;
  reg [N-1:0] lq_rdfp_q;
  reg [N*SIZE_W-1:0] lq_size_q;
  reg [N-1:0] lq_uns_q;
  reg [N-1:0] lq_box_q;
  reg [N-1:0] lq_amo_q;
  reg [N-1:0] lq_ra_q;
  reg [N*SSIT_W-1:0] lq_ssidx_q;
  reg [N*SQ_N-1:0] lq_osq_q;
  reg [N*SQ_IDX_W-1:0] lq_ssd_q;
  reg [N*XLEN-1:0] lq_va_q;
  reg [N*GRAN_W-1:0] lq_pa_q;
  reg [N*BYTES_W-1:0] lq_bm_q;
  reg [N-1:0] lq_fwd_q;
  reg [N*SQ_IDX_W-1:0] lq_fsq_q;
  reg [N*WK_W-1:0] lq_wk_q;
  reg [N*SQ_IDX_W-1:0] lq_widx_q;
  reg [N-1:0] lq_cexc_q;
  reg [N*CAUSE_W-1:0] lq_ccause_q;
  reg [N-1:0] lq_cinv_q;

  function [N-1:0] one_hot;
    input [W-1:0] idx;
    begin
      one_hot = {{(N - 1) {1'b0}}, 1'b1} << idx;
    end
  endfunction

  // Age matrix
  reg [L*N-1:0] al_onehot;
  reg [N-1:0] al_any;
  reg [N-1:0] al_same;
  wire [N*N-1:0] lq_old;
  integer e;
  integer k;

  always @* begin
    al_onehot = {L * N{1'b0}};
    for (k = 0; k < L; k = k + 1) begin
      if (al_valid_i[k]) begin
        al_onehot[k*N+:N] = one_hot(al_idx_i[k*W+:W]);
      end
    end
    al_any = {N{1'b0}};
    for (k = 0; k < L; k = k + 1) begin
      al_any = al_any | al_onehot[k*N+:N];
    end
    for (e = 0; e < N; e = e + 1) begin
      al_same[e] = lq_v_q[e] && (lq_hart_q[e*HART_W+:HART_W] == al_hart_i);
    end
  end

  jc_lsu_age #(
      .N    (N),
      .LANES(L)
  ) u_age (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .same_i (al_same),
      .alloc_i(al_onehot),
      .older_o(lq_old)
  );

  // Events of each entry
  wire [BR_MASK_W-1:0] brk_bit = {{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i;
  wire [N-1:0] kill;
  wire [N-1:0] at_head;
  wire [N-1:0] ord_hit;
  wire [N-1:0] dans_hit;

  jc_lsu_lq_ev #(
      .NUM_HARTS(NUM_HARTS)
  ) u_ev (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i       (brk_tag_i),
      .flush_valid_i   (flush_valid_i),
      .flush_hart_i    (flush_hart_i),
      .ra_active_i     (ra_active_i),
      .head_valid_i    (head_valid_i),
      .head_id_i       (head_id_i),
      .sta_valid_i     (sta_valid_i),
      .sta_sq_i        (sta_sq_i),
      .sta_pa_i        (sta_pa_i),
      .sta_bm_i        (sta_bm_i),
      .sq_old_i        (sq_old_i),
      .lev_valid_i     (lev_valid_i),
      .lev_kind_i      (lev_kind_i),
      .lev_hart_i      (lev_hart_i),
      .lev_line_i      (lev_line_i),
      .dans_valid_i    (dans_valid_i),
      .dans_hart_i     (dans_hart_i),
      .dans_rob_i      (dans_rob_i),
      .sq_v_i          (sq_v_i),
      .sq_av_i         (sq_av_i),
      .sq_dv_i         (sq_dv_i),
      .sq_atom_i       (sq_atom_i),
      .lq_v_i          (lq_v_q),
      .lq_hart_i       (lq_hart_q),
      .lq_rob_i        (lq_rob_q),
      .lq_st_i         (lq_st_q),
      .lq_exe_i        (lq_exe_q),
      .lq_twait_i      (lq_twait_q),
      .lq_mark_i       (lq_mark_q),
      .lq_msent_i      (lq_msent_q),
      .lq_wpend_i      (lq_wpend_q),
      .lq_mask_i       (lq_mask_q),
      .lq_ra_i         (lq_ra_q),
      .lq_amo_i        (lq_amo_q),
      .lq_pa_i         (lq_pa_q),
      .lq_bm_i         (lq_bm_q),
      .lq_fwd_i        (lq_fwd_q),
      .lq_fsq_i        (lq_fsq_q),
      .lq_osq_i        (lq_osq_q),
      .lq_wk_i         (lq_wk_q),
      .lq_widx_i       (lq_widx_q),
      .lq_ssidx_i      (lq_ssidx_q),
      .lq_old_i        (lq_old),
      .kill_o          (kill),
      .at_head_o       (at_head),
      .ord_hit_o       (ord_hit),
      .tr_valid_o      (tr_valid_o),
      .tr_ssidx_o      (tr_ssidx_o),
      .tr_sq_o         (tr_sq_o),
      .dans_hit_o      (dans_hit),
      .rp_cand_o       (rp_cand_o),
      .io_cand_o       (io_cand_o),
      .mk_valid_o      (mk_valid_o),
      .mk_idx_o        (mk_idx_o)
  );

  // Loads that finish INV for runahead; a MISS result in the entry cycle belongs to a detached load
  reg [N-1:0] detach;
  reg [HART_W-1:0] dh;
  reg res_miss;
  integer r;
  always @* begin
    for (e = 0; e < N; e = e + 1) begin
      dh = lq_hart_q[e*HART_W+:HART_W];
      res_miss = 1'b0;
      for (r = 0; r < P; r = r + 1) begin
        if (res_valid_i[r] && (res_idx_i[r*W+:W] == e[W-1:0]) && (res_out_i[r*RO_W+:RO_W] == RO_MISS)) begin
          res_miss = 1'b1;
        end
      end
      detach[e] = lq_v_q[e] &&
          ((ra_enter_i_all[dh] && (lq_st_q[e*LS_W+:LS_W] == LS_MISS)) ||
           ((ra_enter_i_all[dh] || ra_active_i_all[dh]) &&
            ((lq_st_q[e*LS_W+:LS_W] == LS_IOW) || res_miss)));
    end
  end

  // The first entry a hart takes after a runahead exit holds the blocking load refetched. It
  // takes the error of the blocking fill in TG, so that it does not read the line again.
  reg [NH-1:0] refetch_q;
  reg [NH-1:0] blk_err_q;
  wire [MAX_HARTS-1:0] refetch_all = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, refetch_q};
  wire [MAX_HARTS-1:0] blk_err_all = {{(MAX_HARTS - NUM_HARTS) {1'b0}}, blk_err_q};
  reg [N-1:0] blk_take;
  reg blk_first;
  always @* begin
    blk_take  = {N{1'b0}};
    blk_first = 1'b1;
    for (k = 0; k < L; k = k + 1) begin
      if (al_valid_i[k] && blk_first) begin
        blk_first = 1'b0;
        blk_take  = al_onehot[k*N+:N] & {N{refetch_all[al_hart_i]}};
      end
    end
  end

  integer h;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refetch_q <= {NH{1'b0}};
      blk_err_q <= {NH{1'b0}};
    end else begin
      blk_err_q <= ra_blk_err_i;
      for (h = 0; h < NH; h = h + 1) begin
        if (ra_exit_i[h]) begin
          refetch_q[h] <= 1'b1;
        end else if ((flush_valid_i && (flush_hart_i == h[HART_W-1:0])) ||
                     ((al_valid_i != {L{1'b0}}) && (al_hart_i == h[HART_W-1:0]))) begin
          refetch_q[h] <= 1'b0;
        end
      end
    end
  end

  reg [N-1:0] blk_err;
  always @* begin
    for (e = 0; e < N; e = e + 1) begin
      blk_err[e] = lq_blk_q[e] && blk_err_all[lq_hart_q[e*HART_W+:HART_W]];
    end
  end

  // Decoded single-entry events
  reg [P*N-1:0] tg_hit;
  reg [P*N-1:0] res_hit;
  reg [L*N-1:0] ssd_hit;
  reg [N-1:0] fl_hit;
  reg [N-1:0] en_hit;
  integer p;
  always @* begin
    tg_hit  = {P * N{1'b0}};
    res_hit = {P * N{1'b0}};
    for (p = 0; p < P; p = p + 1) begin
      if (tg_valid_i[p]) begin
        tg_hit[p*N+:N] = one_hot(tg_idx_i[p*W+:W]);
      end
      if (res_valid_i[p]) begin
        res_hit[p*N+:N] = one_hot(res_idx_i[p*W+:W]);
      end
    end
    ssd_hit = {L * N{1'b0}};
    for (k = 0; k < L; k = k + 1) begin
      if (ssd_valid_i[k]) begin
        ssd_hit[k*N+:N] = one_hot(ssd_lq_i[k*W+:W]);
      end
    end
    fl_hit = {N{1'b0}};
    if (fl_take_i) begin
      fl_hit[fl_idx_i] = 1'b1;
    end
    en_hit = {N{1'b0}};
    if (en_done_i) begin
      en_hit[en_idx_i] = 1'b1;
    end
  end

  // Next control state
  reg [N-1:0] v_nx;
  reg [N*LS_W-1:0] st_nx;
  reg [N-1:0] exe_nx;
  reg [N-1:0] twait_nx;
  reg [N-1:0] mark_nx;
  reg [N-1:0] msent_nx;
  reg [N-1:0] cpend_nx;
  reg [N-1:0] wpend_nx;
  reg [N-1:0] ssdv_nx;
  reg [N*BR_MASK_W-1:0] mask_nx;
  reg [LS_W-1:0] st;
  reg [HART_W-1:0] nh;
  reg ra_now;
  reg [TO_W-1:0] to;
  always @* begin
    v_nx = lq_v_q;
    st_nx = lq_st_q;
    exe_nx = lq_exe_q;
    twait_nx = lq_twait_q;
    mark_nx = lq_mark_q;
    msent_nx = lq_msent_q;
    // An INV result completes once its register is written
    cpend_nx = (lq_cpend_q & ~cmp_clr_i) | (wp_clr_i & lq_v_q);
    wpend_nx = lq_wpend_q & ~wp_clr_i;
    ssdv_nx = lq_ssdv_q;
    mask_nx = lq_mask_q;
    for (e = 0; e < N; e = e + 1) begin
      st = lq_st_q[e*LS_W+:LS_W];
      nh = lq_hart_q[e*HART_W+:HART_W];
      ra_now = ra_active_i_all[nh];
      if (brk_valid_i && !brk_mispredict_i) begin
        mask_nx[e*BR_MASK_W+:BR_MASK_W] = lq_mask_q[e*BR_MASK_W+:BR_MASK_W] & ~brk_bit;
      end
      if (mk_clr_i[e]) begin
        msent_nx[e] = 1'b1;
      end
      if (rp_take_i[e]) begin
        st_nx[e*LS_W+:LS_W] = LS_IDLE;
      end

      // Marks
      if (ord_hit[e]) begin
        mark_nx[e] = 1'b1;
      end

      // Store-set dependence
      for (k = 0; k < L; k = k + 1) begin
        if (ssd_hit[k*N+e]) begin
          ssdv_nx[e] = 1'b1;
        end
      end

      // TG outcome
      for (p = 0; p < P; p = p + 1) begin
        if (tg_hit[p*N+e]) begin
          to = tg_out_i[p*TO_W+:TO_W];
          exe_nx[e] = (to == TO_CACHE);
          if (to == TO_CACHE && tg_mark_i[p]) begin
            mark_nx[e] = 1'b1;
          end
          case (to)
            TO_EXC: begin
              st_nx[e*LS_W+:LS_W] = LS_DONE;
              cpend_nx[e] = 1'b1;
            end
            TO_RPL: begin
              st_nx[e*LS_W+:LS_W] = LS_RPL;
              twait_nx[e] = (tg_wk_i[p*WK_W+:WK_W] == WK_TLB);
            end
            TO_IOW:  st_nx[e*LS_W+:LS_W] = LS_IOW;
            TO_INV: begin
              st_nx[e*LS_W+:LS_W] = LS_DONE;
              wpend_nx[e] = 1'b1;
            end
            default: st_nx[e*LS_W+:LS_W] = LS_IDLE;
          endcase
        end
      end

      // Result-stage outcome
      for (p = 0; p < P; p = p + 1) begin
        if (res_hit[p*N+e]) begin
          case (res_out_i[p*RO_W+:RO_W])
            RO_MISS: st_nx[e*LS_W+:LS_W] = LS_MISS;
            RO_LATE: begin
              st_nx[e*LS_W+:LS_W] = LS_DONE;
              cpend_nx[e] = 1'b1;
              mark_nx[e] = 1'b1;
            end
            RO_RPL: begin
              st_nx[e*LS_W+:LS_W] = LS_RPL;
              exe_nx[e] = 1'b0;
              if (!lq_msent_q[e]) begin
                mark_nx[e] = 1'b0;
              end
            end
            default: begin
              st_nx[e*LS_W+:LS_W] = LS_DONE;
              cpend_nx[e] = 1'b1;
            end
          endcase
        end
      end

      // Walk answers
      if (dans_hit[e]) begin
        twait_nx[e] = 1'b0;
        if (dans_kind_i != ANS_RETRY) begin
          st_nx[e*LS_W+:LS_W] = LS_DONE;
          cpend_nx[e] = (dans_kind_i != ANS_INV);
          wpend_nx[e] = (dans_kind_i == ANS_INV);
        end
      end

      // Fill-served load, marked if the fill is not installed and it is not at the head
      if (fl_hit[e] && lq_v_q[e] && (st == LS_MISS)) begin
        st_nx[e*LS_W+:LS_W] = LS_DONE;
        cpend_nx[e] = 1'b1;
        if (fl_noinst_i && !at_head[e] && !lq_ra_q[e]) begin
          mark_nx[e] = 1'b1;
        end
      end

      // I/O load performed
      if (en_hit[e]) begin
        st_nx[e*LS_W+:LS_W] = LS_DONE;
        cpend_nx[e] = 1'b1;
      end

      // Runahead: detach from MSHRs at entry, finish I/O loads and atomics INV
      if (detach[e]) begin
        st_nx[e*LS_W+:LS_W] = LS_DONE;
        cpend_nx[e] = 1'b0;
        wpend_nx[e] = 1'b1;
      end
      if (lq_v_q[e] && lq_amo_q[e] && ra_now && (st == LS_IDLE) && !atom_exc_i[e]) begin
        st_nx[e*LS_W+:LS_W] = LS_DONE;
        wpend_nx[e] = 1'b1;
      end

      // Free at commit or kill, allocate at dispatch
      if (cm_free_i[e] || kill[e]) begin
        v_nx[e] = 1'b0;
      end
      if (al_any[e]) begin
        v_nx[e] = 1'b1;
        st_nx[e*LS_W+:LS_W] = LS_IDLE;
        exe_nx[e] = 1'b0;
        twait_nx[e] = 1'b0;
        mark_nx[e] = 1'b0;
        msent_nx[e] = 1'b0;
        cpend_nx[e] = 1'b0;
        wpend_nx[e] = 1'b0;
        ssdv_nx[e] = 1'b0;
      end
    end
    for (k = 0; k < L; k = k + 1) begin
      for (e = 0; e < N; e = e + 1) begin
        if (al_onehot[k*N+e]) begin
          mask_nx[e*BR_MASK_W+:BR_MASK_W] = al_mask_i[k*BR_MASK_W+:BR_MASK_W] &
              ~((brk_valid_i && !brk_mispredict_i) ? brk_bit : {BR_MASK_W{1'b0}});
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_v_q <= {N{1'b0}};
      lq_st_q <= {N * LS_W{1'b0}};
      lq_exe_q <= {N{1'b0}};
      lq_twait_q <= {N{1'b0}};
      lq_mark_q <= {N{1'b0}};
      lq_msent_q <= {N{1'b0}};
      lq_cpend_q <= {N{1'b0}};
      lq_wpend_q <= {N{1'b0}};
      lq_ssdv_q <= {N{1'b0}};
      lq_mask_q <= {N * BR_MASK_W{1'b0}};
      lq_blk_q <= {N{1'b0}};
    end else begin
      lq_v_q <= v_nx;
      lq_st_q <= st_nx;
      lq_exe_q <= exe_nx;
      lq_twait_q <= twait_nx;
      lq_mark_q <= mark_nx;
      lq_msent_q <= msent_nx;
      lq_cpend_q <= cpend_nx;
      lq_wpend_q <= wpend_nx;
      lq_ssdv_q <= ssdv_nx;
      lq_mask_q <= mask_nx;
      lq_blk_q <= (lq_blk_q & ~al_any) | blk_take;
    end
  end

  // Payload writes
  always @(posedge clk_i) begin
    for (k = 0; k < L; k = k + 1) begin
      for (e = 0; e < N; e = e + 1) begin
        if (al_onehot[k*N+e]) begin
          lq_hart_q[e*HART_W+:HART_W] <= al_hart_i;
          lq_rob_q[e*ROB_ID_W+:ROB_ID_W] <= al_rob_i[k*ROB_ID_W+:ROB_ID_W];
          lq_prd_q[e*PREG_W+:PREG_W] <= al_prd_i[k*PREG_W+:PREG_W];
          lq_we_q[e] <= al_we_i[k];
          lq_rdfp_q[e] <= al_rdfp_i[k];
          lq_size_q[e*SIZE_W+:SIZE_W] <= al_size_i[k*SIZE_W+:SIZE_W];
          lq_uns_q[e] <= al_uns_i[k];
          lq_box_q[e] <= al_box_i[k];
          lq_amo_q[e] <= al_amo_i[k];
          lq_ra_q[e] <= al_ra_i;
          lq_ssidx_q[e*SSIT_W+:SSIT_W] <= al_ssidx_i[k*SSIT_W+:SSIT_W];
          lq_fwd_q[e] <= 1'b0;
          lq_wk_q[e*WK_W+:WK_W] <= WK_NONE;
          lq_cexc_q[e] <= 1'b0;
          lq_cinv_q[e] <= 1'b0;
        end
      end
    end

    // A load that took data from a store that has left the SQ took it from a committed store,
    // which is older than any store whose address is still to come, so it loses that exemption
    for (e = 0; e < N; e = e + 1) begin
      if (!sq_v_pad[lq_fsq_q[e*SQ_IDX_W+:SQ_IDX_W]]) begin
        lq_fwd_q[e] <= 1'b0;
      end
    end

    // A new store is younger than every load already in the queue
    for (e = 0; e < N; e = e + 1) begin
      if (!al_any[e]) begin
        lq_osq_q[e*SQ_N+:SQ_N] <= lq_osq_q[e*SQ_N+:SQ_N] & ~sq_alloc_i;
      end
    end
    for (k = 0; k < L; k = k + 1) begin
      for (e = 0; e < N; e = e + 1) begin
        if (al_onehot[k*N+e]) begin
          lq_osq_q[e*SQ_N+:SQ_N] <= al_osq_i[k*SQ_N+:SQ_N];
        end
        if (ssd_hit[k*N+e]) begin
          lq_ssd_q[e*SQ_IDX_W+:SQ_IDX_W] <= ssd_sq_i[k*SQ_IDX_W+:SQ_IDX_W];
        end
      end
    end

    for (p = 0; p < P; p = p + 1) begin
      for (e = 0; e < N; e = e + 1) begin
        if (tg_hit[p*N+e]) begin
          lq_va_q[e*XLEN+:XLEN] <= tg_va_i[p*XLEN+:XLEN];
          lq_pa_q[e*GRAN_W+:GRAN_W] <= tg_pa_i[p*GRAN_W+:GRAN_W];
          lq_bm_q[e*BYTES_W+:BYTES_W] <= tg_bm_i[p*BYTES_W+:BYTES_W];
          lq_fwd_q[e] <= tg_fwd_i[p] && (tg_out_i[p*TO_W+:TO_W] == TO_CACHE);
          lq_fsq_q[e*SQ_IDX_W+:SQ_IDX_W] <= tg_fsq_i[p*SQ_IDX_W+:SQ_IDX_W];
          lq_wk_q[e*WK_W+:WK_W] <= tg_wk_i[p*WK_W+:WK_W];
          lq_widx_q[e*SQ_IDX_W+:SQ_IDX_W] <= tg_widx_i[p*SQ_IDX_W+:SQ_IDX_W];
          lq_cexc_q[e] <= (tg_out_i[p*TO_W+:TO_W] == TO_EXC);
          lq_ccause_q[e*CAUSE_W+:CAUSE_W] <= tg_cause_i[p*CAUSE_W+:CAUSE_W];
          lq_cinv_q[e] <= (tg_out_i[p*TO_W+:TO_W] == TO_INV);
        end
        if (res_hit[p*N+e]) begin
          lq_cexc_q[e] <= (res_out_i[p*RO_W+:RO_W] == RO_POISON) || (res_out_i[p*RO_W+:RO_W] == RO_ERR);
          lq_ccause_q[e*CAUSE_W+:CAUSE_W] <= (res_out_i[p*RO_W+:RO_W] == RO_ERR) ? CAUSE_LOAD_ACCESS :
              CAUSE_LOAD_ECC;
          lq_cinv_q[e] <= (res_out_i[p*RO_W+:RO_W] == RO_INV);
          if (res_out_i[p*RO_W+:RO_W] == RO_RPL) begin
            lq_fwd_q[e] <= 1'b0;
          end
        end
      end
    end

    for (e = 0; e < N; e = e + 1) begin
      if (dans_hit[e]) begin
        lq_cexc_q[e] <= (dans_kind_i == ANS_FAULT);
        lq_ccause_q[e*CAUSE_W+:CAUSE_W] <= dans_cause_i;
        lq_cinv_q[e] <= (dans_kind_i == ANS_INV);
        // Name the failed PTE's line in place of the address that never translated
        if (dans_kind_i == ANS_FAULT) begin
          lq_pa_q[e*GRAN_W+:GRAN_W] <= {dans_line_i, {(LINE_OFF_W - 3) {1'b0}}};
        end
      end
      if (fl_hit[e] && (lq_st_q[e*LS_W+:LS_W] == LS_MISS)) begin
        lq_cexc_q[e] <= fl_err_i || fl_poison_i;
        lq_ccause_q[e*CAUSE_W+:CAUSE_W] <= fl_poison_i ? CAUSE_LOAD_ECC : CAUSE_LOAD_ACCESS;
        lq_cinv_q[e] <= 1'b0;
      end
      if (en_hit[e]) begin
        lq_cexc_q[e] <= en_exc_i;
        lq_ccause_q[e*CAUSE_W+:CAUSE_W] <= en_cause_i;
        lq_cinv_q[e] <= 1'b0;
      end
      if (detach[e] || (lq_v_q[e] && lq_amo_q[e] && ra_active_i_all[lq_hart_q[e*HART_W+:HART_W]] &&
                        (lq_st_q[e*LS_W+:LS_W] == LS_IDLE) && !atom_exc_i[e])) begin
        lq_cexc_q[e] <= 1'b0;
        lq_cinv_q[e] <= 1'b1;
      end
    end
  end

  // Entry state out
  assign v_o = lq_v_q;
  assign hart_o = lq_hart_q;
  assign rob_o = lq_rob_q;
  assign prd_o = lq_prd_q;
  assign we_o = lq_we_q;
  assign pa_o = lq_pa_q;
  assign mask_o = lq_mask_q;
  assign kill_o = kill;
  assign rdfp_o = lq_rdfp_q;
  assign box_o = lq_box_q;
  assign size_o = lq_size_q;
  assign uns_o = lq_uns_q;
  assign osq_o = lq_osq_q;
  assign ssdv_o = lq_ssdv_q;
  assign ssd_o = lq_ssd_q;
  assign va_o = lq_va_q;
  assign st_o = lq_st_q;
  assign cpend_o = lq_cpend_q;
  assign cexc_o = lq_cexc_q;
  assign ccause_o = lq_ccause_q;
  assign cinv_o = lq_cinv_q;
  assign mark_o = lq_mark_q;
  assign wpend_o = lq_wpend_q;
  assign blk_err_o = blk_err;

endmodule
