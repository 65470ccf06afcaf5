// Store queue: entries, address and data writes, commit, drain order and trace lookup

module jc_lsu_sq #(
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
    head_valid_i,
    head_id_i,
    al_valid_i,
    al_idx_i,
    al_hart_i,
    al_rob_i,
    al_mask_i,
    al_kind_i,
    al_aop_i,
    al_word_i,
    al_size_i,
    al_lqi_i,
    al_ssidx_i,
    sta_valid_i,
    sta_idx_i,
    sta_out_i,
    sta_cause_i,
    sta_twait_i,
    sta_va_i,
    sta_pa_i,
    sta_bm_i,
    sta_io_i,
    std_valid_i,
    std_inv_i,
    std_idx_i,
    std_data_i,
    std_aligned_i,
    dans_valid_i,
    dans_hart_i,
    dans_rob_i,
    dans_kind_i,
    dans_cause_i,
    dans_line_i,
    en_done_i,
    en_idx_i,
    en_exc_i,
    en_cause_i,
    en_data_i,
    en_scok_i,
    rp_take_i,
    cmp_clr_i,
    cm_commit_i,
    cm_free_i,
    dr_stage_i,
    dr_sent_i,
    dr_free_i,
    io_out_i,
    lk_valid_i,
    lk_idx_i,
    lk_store_o,
    lk_addr_o,
    lk_mask_o,
    lk_data_o,
    v_o,
    hart_o,
    rob_o,
    mask_o,
    kind_o,
    aop_o,
    word_o,
    size_o,
    lqi_o,
    ssidx_o,
    av_o,
    dv_o,
    pa_o,
    bm_o,
    io_o,
    va_o,
    data_o,
    old_o,
    atom_o,
    cpend_o,
    cexc_o,
    ccause_o,
    cinv_o,
    rp_cand_o,
    at_cand_o,
    dr_cand_o,
    io_free_o,
    drain_done_o,
    kill_o
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam N = SQ_N;
  localparam W = SQ_IDX_W;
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
  input wire [NH-1:0] head_valid_i;
  input wire [NH*ROB_ID_W-1:0] head_id_i;

  // Allocation at dispatch
  input wire [L-1:0] al_valid_i;
  input wire [L*W-1:0] al_idx_i;
  input wire [HART_W-1:0] al_hart_i;
  input wire [L*ROB_ID_W-1:0] al_rob_i;
  input wire [L*BR_MASK_W-1:0] al_mask_i;
  input wire [L*SK_W-1:0] al_kind_i;
  input wire [L*OP_W-1:0] al_aop_i;
  input wire [L-1:0] al_word_i;
  input wire [L*SIZE_W-1:0] al_size_i;
  input wire [L*LQ_IDX_W-1:0] al_lqi_i;
  input wire [L*SSIT_W-1:0] al_ssidx_i;

  // Store address outcome in TG
  input wire sta_valid_i;
  input wire [W-1:0] sta_idx_i;
  input wire [TO_W-1:0] sta_out_i;
  input wire [CAUSE_W-1:0] sta_cause_i;
  input wire sta_twait_i;
  input wire [XLEN-1:0] sta_va_i;
  input wire [GRAN_W-1:0] sta_pa_i;
  input wire [BYTES_W-1:0] sta_bm_i;
  input wire sta_io_i;

  // Store data in EX, aligned when its address is known
  input wire std_valid_i;
  input wire std_inv_i;
  input wire [W-1:0] std_idx_i;
  input wire [XLEN-1:0] std_data_i;
  input wire std_aligned_i;

  // Walk answers
  input wire dans_valid_i;
  input wire [HART_W-1:0] dans_hart_i;
  input wire [ROB_ID_W-1:0] dans_rob_i;
  input wire [ANS_W-1:0] dans_kind_i;
  input wire [CAUSE_W-1:0] dans_cause_i;
  input wire [LINE_ADDR_W-1:0] dans_line_i;

  // Atomic performed by the head engine
  input wire en_done_i;
  input wire [W-1:0] en_idx_i;
  input wire en_exc_i;
  input wire [CAUSE_W-1:0] en_cause_i;
  input wire [XLEN-1:0] en_data_i;
  input wire en_scok_i;

  // Picks, commits and drains
  input wire [N-1:0] rp_take_i;
  input wire [N-1:0] cmp_clr_i;
  input wire [N-1:0] cm_commit_i;
  input wire [N-1:0] cm_free_i;
  input wire [N-1:0] dr_stage_i;
  input wire [N-1:0] dr_sent_i;
  input wire [N-1:0] dr_free_i;
  input wire [NH-1:0] io_out_i;

  // Trace lookup at commit, answered in the next cycle
  input wire [COMMIT_W-1:0] lk_valid_i;
  input wire [COMMIT_W*W-1:0] lk_idx_i;
  output reg [COMMIT_W-1:0] lk_store_o;
  output reg [COMMIT_W*XLEN-1:0] lk_addr_o;
  output reg [COMMIT_W*BYTES_W-1:0] lk_mask_o;
  output reg [COMMIT_W*XLEN-1:0] lk_data_o;

  // Entry state
  output wire [N-1:0] v_o;
  output wire [N*HART_W-1:0] hart_o;
  output wire [N*ROB_ID_W-1:0] rob_o;
  output wire [N*BR_MASK_W-1:0] mask_o;
  output wire [N*SK_W-1:0] kind_o;
  output wire [N*OP_W-1:0] aop_o;
  output wire [N-1:0] word_o;
  output wire [N*SIZE_W-1:0] size_o;
  output wire [N*LQ_IDX_W-1:0] lqi_o;
  output wire [N*SSIT_W-1:0] ssidx_o;
  output wire [N-1:0] av_o;
  output wire [N-1:0] dv_o;
  output wire [N*GRAN_W-1:0] pa_o;
  output wire [N*BYTES_W-1:0] bm_o;
  output wire [N-1:0] io_o;
  output wire [N*XLEN-1:0] va_o;
  output wire [N*XLEN-1:0] data_o;
  output wire [N*N-1:0] old_o;
  output wire [N-1:0] atom_o;
  output wire [N-1:0] cpend_o;
  output wire [N-1:0] cexc_o;
  output wire [N*CAUSE_W-1:0] ccause_o;
  output wire [N-1:0] cinv_o;

  // Replay, atomic and drain candidates
  output reg [N-1:0] rp_cand_o;
  output reg [N-1:0] at_cand_o;
  output reg [NH*N-1:0] dr_cand_o;
  output reg [NH-1:0] io_free_o;
  output reg [NH-1:0] drain_done_o;
  output wire [N-1:0] kill_o;

  // Per-hart inputs padded to the largest hart count, so that a hart selects in range
  wire [MAX_HARTS*(1)-1:0] head_valid_i_all = {
    {(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, head_valid_i
  };
  wire [MAX_HARTS*(ROB_ID_W)-1:0] head_id_i_all = {
    {(MAX_HARTS - NUM_HARTS) * (ROB_ID_W) {1'b0}}, head_id_i
  };
  wire [MAX_HARTS*(1)-1:0] ra_active_i_all = {{(MAX_HARTS - NUM_HARTS) * (1) {1'b0}}, ra_active_i};

  // Control state
  reg [N-1:0] sq_v_q;
  reg [N-1:0] sq_av_q;
  reg [N-1:0] sq_dv_q;
  reg [N-1:0] sq_raw_q;
  reg [N-1:0] sq_dinv_q;
  reg [N-1:0] sq_twait_q;
  reg [N-1:0] sq_rpl_q;
  reg [N-1:0] sq_cm_q;
  reg [N-1:0] sq_sent_q;
  reg [N-1:0] sq_perf_q;
  reg [N-1:0] sq_cpend_q;
  reg [N-1:0] sq_cdone_q;
  reg [N*BR_MASK_W-1:0] sq_mask_q;

  // Payload
  reg [N*HART_W-1:0] sq_hart_q;
  reg [N*ROB_ID_W-1:0] sq_rob_q;
  reg [N*SK_W-1:0] sq_kind_q;
  reg [N*OP_W-1:0] sq_aop_q;
  reg [N-1:0] sq_word_q;
  reg [N*SIZE_W-1:0] sq_size_q;
  reg [N*LQ_IDX_W-1:0] sq_lqi_q;
  reg [N*SSIT_W-1:0] sq_ssidx_q;
  reg [N*GRAN_W-1:0] sq_pa_q;
  reg [N*BYTES_W-1:0] sq_bm_q;
  reg [N-1:0] sq_io_q;
  reg [N*XLEN-1:0] sq_va_q;
  reg [N*XLEN-1:0] sq_data_q;
  reg [N-1:0] sq_cexc_q;
  reg [N*CAUSE_W-1:0] sq_ccause_q;
  reg [N-1:0] sq_cinv_q;
  reg [N-1:0] sq_scok_q;

  // Age matrix
  reg [L*N-1:0] al_onehot;
  reg [N-1:0] al_any;
  reg [N-1:0] al_same;
  wire [N*N-1:0] sq_old;
  integer ai;
  integer ak;

  always @* begin
    al_onehot = {L * N{1'b0}};
    for (ak = 0; ak < L; ak = ak + 1) begin
      if (al_valid_i[ak]) begin
        al_onehot[ak*N+:N] = {{(N - 1) {1'b0}}, 1'b1} << al_idx_i[ak*W+:W];
      end
    end
    al_any = {N{1'b0}};
    for (ak = 0; ak < L; ak = ak + 1) begin
      al_any = al_any | al_onehot[ak*N+:N];
    end
    for (ai = 0; ai < N; ai = ai + 1) begin
      al_same[ai] = sq_v_q[ai] && (sq_hart_q[ai*HART_W+:HART_W] == al_hart_i);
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
      .older_o(sq_old)
  );

  // Kill: a committed store is never killed
  wire [BR_MASK_W-1:0] brk_bit = {{(BR_MASK_W - 1) {1'b0}}, 1'b1} << brk_tag_i;
  reg [N-1:0] kill;
  integer ki;
  always @* begin
    for (ki = 0; ki < N; ki = ki + 1) begin
      kill[ki] = !sq_cm_q[ki] && !cm_commit_i[ki] &&
          ((brk_valid_i && brk_mispredict_i &&
            ((sq_mask_q[ki*BR_MASK_W+:BR_MASK_W] & brk_bit) != 0)) ||
           (flush_valid_i && (flush_hart_i == sq_hart_q[ki*HART_W+:HART_W])));
    end
  end

  // Atomics and I/O stores
  reg [N-1:0] atom;
  reg [N-1:0] at_head;
  reg [HART_W-1:0] ch;
  integer ci;
  always @* begin
    for (ci = 0; ci < N; ci = ci + 1) begin
      atom[ci] = (sq_kind_q[ci*SK_W+:SK_W] != SK_STORE);
      ch = sq_hart_q[ci*HART_W+:HART_W];
      at_head[ci] = head_valid_i_all[ch] &&
          (head_id_i_all[ch*ROB_ID_W+:ROB_ID_W] == sq_rob_q[ci*ROB_ID_W+:ROB_ID_W]);
    end
  end

  // Drain candidates: the oldest store of each hart not yet sent, once committed
  reg [N-1:0] unsent;
  integer dh;
  integer di;

  // Count a store as committed from the cycle its commit arrives
  wire [N-1:0] cm_seen = sq_cm_q | cm_commit_i;

  always @* begin
    unsent = sq_v_q & ~sq_sent_q & ~dr_stage_i;
    dr_cand_o = {NH * N{1'b0}};
    io_free_o = {NH{1'b0}};
    drain_done_o = {NH{1'b0}};
    for (dh = 0; dh < NH; dh = dh + 1) begin
      io_free_o[dh] = 1'b1;
      drain_done_o[dh] = !io_out_i[dh];
      for (di = 0; di < N; di = di + 1) begin
        if (sq_v_q[di] && (sq_hart_q[di*HART_W+:HART_W] == dh[HART_W-1:0])) begin
          if (sq_cm_q[di] && !atom[di] && !sq_sent_q[di] && !dr_stage_i[di] &&
              ((sq_old[di*N+:N] & unsent) == {N{1'b0}})) begin
            dr_cand_o[dh*N+di] = 1'b1;
          end
          if (cm_seen[di] && !atom[di]) begin
            drain_done_o[dh] = 1'b0;
            if (sq_io_q[di]) begin
              io_free_o[dh] = 1'b0;
            end
          end
        end
      end
    end
  end

  // Replay and atomic candidates. An atomic also waits while an older store of its hart is
  // in the SQ, because jc_rob shows the atomic as head before the commit of that store arrives.
  integer ri;
  integer rj;
  reg [HART_W-1:0] rh;
  reg [N-1:0] older_live;
  always @* begin
    for (ri = 0; ri < N; ri = ri + 1) begin
      rh = sq_hart_q[ri*HART_W+:HART_W];
      for (rj = 0; rj < N; rj = rj + 1) begin
        older_live[rj] = sq_old[ri*N+rj] && sq_v_q[rj] && (sq_hart_q[rj*HART_W+:HART_W] == rh);
      end
      rp_cand_o[ri] = sq_v_q[ri] && sq_rpl_q[ri] && !sq_twait_q[ri];
      at_cand_o[ri] = sq_v_q[ri] && atom[ri] && sq_av_q[ri] && sq_dv_q[ri] &&
          !sq_cdone_q[ri] && !sq_perf_q[ri] && at_head[ri] && !ra_active_i_all[rh] &&
          (older_live == {N{1'b0}});
    end
  end

  // Walk answers to store addresses
  reg [N-1:0] dans_hit;
  integer wi;
  always @* begin
    for (wi = 0; wi < N; wi = wi + 1) begin
      dans_hit[wi] = dans_valid_i && sq_v_q[wi] && sq_twait_q[wi] &&
          (sq_hart_q[wi*HART_W+:HART_W] == dans_hart_i) &&
          (sq_rob_q[wi*ROB_ID_W+:ROB_ID_W] == dans_rob_i);
    end
  end

  // Next control state
  reg [N-1:0] v_nx;
  reg [N-1:0] av_nx;
  reg [N-1:0] dv_nx;
  reg [N-1:0] raw_nx;
  reg [N-1:0] dinv_nx;
  reg [N-1:0] twait_nx;
  reg [N-1:0] rpl_nx;
  reg [N-1:0] cm_nx;
  reg [N-1:0] sent_nx;
  reg [N-1:0] perf_nx;
  reg [N-1:0] cpend_nx;
  reg [N-1:0] cdone_nx;
  reg [N*BR_MASK_W-1:0] mask_nx;
  reg sta_e;
  reg std_e;
  reg ra_e;
  integer ni;
  integer nk;
  always @* begin
    v_nx = sq_v_q;
    av_nx = sq_av_q;
    dv_nx = sq_dv_q;
    raw_nx = sq_raw_q;
    dinv_nx = sq_dinv_q;
    twait_nx = sq_twait_q;
    rpl_nx = sq_rpl_q & ~rp_take_i;
    cm_nx = sq_cm_q | cm_commit_i;
    sent_nx = sq_sent_q | dr_sent_i;
    perf_nx = sq_perf_q;
    cpend_nx = sq_cpend_q & ~cmp_clr_i;
    cdone_nx = sq_cdone_q;
    mask_nx = sq_mask_q;
    for (ni = 0; ni < N; ni = ni + 1) begin
      sta_e = sta_valid_i && (sta_idx_i == ni[W-1:0]);
      std_e = std_valid_i && (std_idx_i == ni[W-1:0]);
      ra_e  = ra_active_i_all[sq_hart_q[ni*HART_W+:HART_W]];
      if (brk_valid_i && !brk_mispredict_i) begin
        mask_nx[ni*BR_MASK_W+:BR_MASK_W] = sq_mask_q[ni*BR_MASK_W+:BR_MASK_W] & ~brk_bit;
      end

      // Address outcome
      if (sta_e) begin
        case (sta_out_i)
          TO_CACHE: av_nx[ni] = 1'b1;
          TO_RPL: begin
            rpl_nx[ni]   = 1'b1;
            twait_nx[ni] = sta_twait_i;
          end
          default: begin
            cpend_nx[ni] = !sq_cdone_q[ni];
            cdone_nx[ni] = 1'b1;
          end
        endcase
        if ((sta_out_i == TO_CACHE) && sq_dv_q[ni] && sq_raw_q[ni]) begin
          raw_nx[ni] = 1'b0;
        end
      end

      // Data
      if (std_e) begin
        dv_nx[ni]   = 1'b1;
        raw_nx[ni]  = !std_aligned_i;
        dinv_nx[ni] = std_inv_i;
      end

      // A store completes once both halves are in, the cycle after its address at the earliest, so
      // that the ordering check of that address marks younger loads before the store can commit;
      // an atomic completes at the head
      if (!cdone_nx[ni] && sq_v_q[ni] && !atom[ni] && sq_av_q[ni] && dv_nx[ni]) begin
        cpend_nx[ni] = 1'b1;
        cdone_nx[ni] = 1'b1;
      end
      // An atomic of a hart in runahead completes INV from its LQ entry
      if (sq_v_q[ni] && atom[ni] && ra_e) begin
        cdone_nx[ni] = 1'b1;
      end

      // Walk answers
      if (dans_hit[ni]) begin
        twait_nx[ni] = 1'b0;
        if (dans_kind_i != ANS_RETRY) begin
          rpl_nx[ni]   = 1'b0;
          cpend_nx[ni] = !sq_cdone_q[ni];
          cdone_nx[ni] = 1'b1;
        end
      end

      // Atomic performed
      if (en_done_i && (en_idx_i == ni[W-1:0])) begin
        perf_nx[ni]  = 1'b1;
        cpend_nx[ni] = 1'b1;
        cdone_nx[ni] = 1'b1;
      end

      // Free after drain, at commit of an atomic or pseudo-retirement, or by a kill
      if (dr_free_i[ni] || cm_free_i[ni] || kill[ni]) begin
        v_nx[ni] = 1'b0;
      end
      if (al_any[ni]) begin
        v_nx[ni] = 1'b1;
        av_nx[ni] = 1'b0;
        dv_nx[ni] = 1'b0;
        raw_nx[ni] = 1'b0;
        dinv_nx[ni] = 1'b0;
        twait_nx[ni] = 1'b0;
        rpl_nx[ni] = 1'b0;
        cm_nx[ni] = 1'b0;
        sent_nx[ni] = 1'b0;
        perf_nx[ni] = 1'b0;
        cpend_nx[ni] = 1'b0;
        cdone_nx[ni] = 1'b0;
      end
    end
    for (nk = 0; nk < L; nk = nk + 1) begin
      for (ni = 0; ni < N; ni = ni + 1) begin
        if (al_onehot[nk*N+ni]) begin
          mask_nx[ni*BR_MASK_W+:BR_MASK_W] = al_mask_i[nk*BR_MASK_W+:BR_MASK_W] &
              ~((brk_valid_i && !brk_mispredict_i) ? brk_bit : {BR_MASK_W{1'b0}});
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_v_q <= {N{1'b0}};
      sq_av_q <= {N{1'b0}};
      sq_dv_q <= {N{1'b0}};
      sq_raw_q <= {N{1'b0}};
      sq_dinv_q <= {N{1'b0}};
      sq_twait_q <= {N{1'b0}};
      sq_rpl_q <= {N{1'b0}};
      sq_cm_q <= {N{1'b0}};
      sq_sent_q <= {N{1'b0}};
      sq_perf_q <= {N{1'b0}};
      sq_cpend_q <= {N{1'b0}};
      sq_cdone_q <= {N{1'b0}};
      sq_mask_q <= {N * BR_MASK_W{1'b0}};
    end else begin
      sq_v_q <= v_nx;
      sq_av_q <= av_nx;
      sq_dv_q <= dv_nx;
      sq_raw_q <= raw_nx;
      sq_dinv_q <= dinv_nx;
      sq_twait_q <= twait_nx;
      sq_rpl_q <= rpl_nx;
      sq_cm_q <= cm_nx;
      sq_sent_q <= sent_nx;
      sq_perf_q <= perf_nx;
      sq_cpend_q <= cpend_nx;
      sq_cdone_q <= cdone_nx;
      sq_mask_q <= mask_nx;
    end
  end

  // Realign data written before the address: shift by the address offset
  wire [32*XLEN-1:0] data_pad = {{(8 * XLEN) {1'b0}}, sq_data_q};
  reg [XLEN-1:0] realigned;
  always @* begin
    realigned = data_pad[sta_idx_i*XLEN+:XLEN] << {sta_va_i[2:0], 3'b000};
  end

  // Payload writes
  integer pi;
  integer pk;
  always @(posedge clk_i) begin
    for (pk = 0; pk < L; pk = pk + 1) begin
      for (pi = 0; pi < N; pi = pi + 1) begin
        if (al_onehot[pk*N+pi]) begin
          sq_hart_q[pi*HART_W+:HART_W] <= al_hart_i;
          sq_rob_q[pi*ROB_ID_W+:ROB_ID_W] <= al_rob_i[pk*ROB_ID_W+:ROB_ID_W];
          sq_kind_q[pi*SK_W+:SK_W] <= al_kind_i[pk*SK_W+:SK_W];
          sq_aop_q[pi*OP_W+:OP_W] <= al_aop_i[pk*OP_W+:OP_W];
          sq_word_q[pi] <= al_word_i[pk];
          sq_size_q[pi*SIZE_W+:SIZE_W] <= al_size_i[pk*SIZE_W+:SIZE_W];
          sq_lqi_q[pi*LQ_IDX_W+:LQ_IDX_W] <= al_lqi_i[pk*LQ_IDX_W+:LQ_IDX_W];
          sq_ssidx_q[pi*SSIT_W+:SSIT_W] <= al_ssidx_i[pk*SSIT_W+:SSIT_W];
          sq_cexc_q[pi] <= 1'b0;
          sq_cinv_q[pi] <= 1'b0;
          sq_scok_q[pi] <= 1'b0;
          sq_io_q[pi] <= 1'b0;
        end
      end
    end
    for (pi = 0; pi < N; pi = pi + 1) begin
      if (sta_valid_i && (sta_idx_i == pi[W-1:0])) begin
        sq_va_q[pi*XLEN+:XLEN] <= sta_va_i;
        sq_pa_q[pi*GRAN_W+:GRAN_W] <= sta_pa_i;
        sq_bm_q[pi*BYTES_W+:BYTES_W] <= sta_bm_i;
        sq_io_q[pi] <= sta_io_i && (sta_out_i != TO_RPL);
        sq_cexc_q[pi] <= (sta_out_i == TO_EXC);
        sq_ccause_q[pi*CAUSE_W+:CAUSE_W] <= sta_cause_i;
        sq_cinv_q[pi] <= (sta_out_i == TO_INV);
        if ((sta_out_i == TO_CACHE) && sq_dv_q[pi] && sq_raw_q[pi]) begin
          sq_data_q[pi*XLEN+:XLEN] <= realigned;
        end
      end
      if (std_valid_i && (std_idx_i == pi[W-1:0])) begin
        sq_data_q[pi*XLEN+:XLEN] <= std_data_i;
      end
      if (dans_hit[pi]) begin
        sq_cexc_q[pi] <= (dans_kind_i == ANS_FAULT);
        sq_ccause_q[pi*CAUSE_W+:CAUSE_W] <= dans_cause_i;
        sq_cinv_q[pi] <= (dans_kind_i == ANS_INV);
        // Name the failed PTE's line in place of the address that never translated
        if (dans_kind_i == ANS_FAULT) begin
          sq_pa_q[pi*GRAN_W+:GRAN_W] <= {dans_line_i, {(LINE_OFF_W - 3) {1'b0}}};
        end
      end
      if (!sq_cdone_q[pi] && atom[pi] && ra_active_i_all[sq_hart_q[pi*HART_W+:HART_W]]) begin
        sq_cexc_q[pi] <= 1'b0;
        sq_cinv_q[pi] <= 1'b1;
      end
      if (en_done_i && (en_idx_i == pi[W-1:0])) begin
        sq_cexc_q[pi] <= en_exc_i;
        sq_ccause_q[pi*CAUSE_W+:CAUSE_W] <= en_cause_i;
        sq_data_q[pi*XLEN+:XLEN] <= en_data_i;
        sq_scok_q[pi] <= en_scok_i;
      end
    end
  end

  // Trace lookup: address, mask and data of the committing store
  wire [32*SK_W-1:0] kind_pad = {{(8 * SK_W) {1'b0}}, sq_kind_q};
  wire [31:0] scok_pad = {8'd0, sq_scok_q};
  wire [32*XLEN-1:0] va_pad = {{(8 * XLEN) {1'b0}}, sq_va_q};
  wire [32*BYTES_W-1:0] bm_pad = {{(8 * BYTES_W) {1'b0}}, sq_bm_q};
  reg [W-1:0] li;
  reg [SK_W-1:0] lkind;
  reg [COMMIT_W-1:0] lk_store;
  reg [COMMIT_W*XLEN-1:0] lk_addr;
  reg [COMMIT_W*BYTES_W-1:0] lk_mask;
  reg [COMMIT_W*XLEN-1:0] lk_data;
  integer lj;
  always @* begin
    for (lj = 0; lj < COMMIT_W; lj = lj + 1) begin
      li = lk_idx_i[lj*W+:W];
      lkind = kind_pad[li*SK_W+:SK_W];
      lk_store[lj] = lk_valid_i[lj] && ((lkind == SK_STORE) || (lkind == SK_AMO) ||
                                        ((lkind == SK_SC) && scok_pad[li]));
      lk_addr[lj*XLEN+:XLEN] = va_pad[li*XLEN+:XLEN];
      lk_mask[lj*BYTES_W+:BYTES_W] = bm_pad[li*BYTES_W+:BYTES_W];
      lk_data[lj*XLEN+:XLEN] = data_pad[li*XLEN+:XLEN];
    end
  end

  always @(posedge clk_i) begin
    lk_store_o <= lk_store;
    lk_addr_o  <= lk_addr;
    lk_mask_o  <= lk_mask;
    lk_data_o  <= lk_data;
  end

  // Entry state out
  assign v_o = sq_v_q;
  assign hart_o = sq_hart_q;
  assign rob_o = sq_rob_q;
  assign mask_o = sq_mask_q;
  assign kind_o = sq_kind_q;
  assign aop_o = sq_aop_q;
  assign word_o = sq_word_q;
  assign size_o = sq_size_q;
  assign lqi_o = sq_lqi_q;
  assign ssidx_o = sq_ssidx_q;
  assign av_o = sq_av_q;
  assign dv_o = sq_dv_q & ~sq_raw_q & ~sq_dinv_q;
  assign kill_o = kill;
  assign pa_o = sq_pa_q;
  assign bm_o = sq_bm_q;
  assign io_o = sq_io_q;
  assign va_o = sq_va_q;
  assign data_o = sq_data_q;
  assign old_o = sq_old;
  assign atom_o = atom;
  assign cpend_o = sq_cpend_q;
  assign cexc_o = sq_cexc_q;
  assign ccause_o = sq_ccause_q;
  assign cinv_o = sq_cinv_q;

endmodule
