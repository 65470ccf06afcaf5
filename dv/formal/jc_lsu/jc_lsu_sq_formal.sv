// Store queue drain order proof harness

module jc_lsu_sq_formal (
    clk_i,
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
    lk_valid_i,
    lk_idx_i,
    dr_ready_i,
    dr_done_valid_i,
    dr_done_sq_idx_i,
    io_wr_req_ready_i,
    io_wr_rsp_valid_i,
    io_wr_rsp_hart_i
);

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"
  `include "jc_lsu_defs.vh"

  localparam NUM_HARTS = 2;
  localparam N = SQ_N;
  localparam W = SQ_IDX_W;
  localparam L = LSU_LANES;
  localparam NH = NUM_HARTS;
  // Entries that dispatch may allocate in this proof, a small size of the 24
  localparam USED = 4;

  input logic clk_i;
  input logic brk_valid_i;
  input logic brk_mispredict_i;
  input logic [BR_TAG_W-1:0] brk_tag_i;
  input logic flush_valid_i;
  input logic [HART_W-1:0] flush_hart_i;
  input logic [NH-1:0] ra_active_i;
  input logic [NH-1:0] head_valid_i;
  input logic [NH*ROB_ID_W-1:0] head_id_i;
  input logic [L-1:0] al_valid_i;
  input logic [L*W-1:0] al_idx_i;
  input logic [HART_W-1:0] al_hart_i;
  input logic [L*ROB_ID_W-1:0] al_rob_i;
  input logic [L*BR_MASK_W-1:0] al_mask_i;
  input logic [L*SK_W-1:0] al_kind_i;
  input logic [L*OP_W-1:0] al_aop_i;
  input logic [L-1:0] al_word_i;
  input logic [L*SIZE_W-1:0] al_size_i;
  input logic [L*LQ_IDX_W-1:0] al_lqi_i;
  input logic [L*SSIT_W-1:0] al_ssidx_i;
  input logic sta_valid_i;
  input logic [W-1:0] sta_idx_i;
  input logic [TO_W-1:0] sta_out_i;
  input logic [CAUSE_W-1:0] sta_cause_i;
  input logic sta_twait_i;
  input logic [XLEN-1:0] sta_va_i;
  input logic [GRAN_W-1:0] sta_pa_i;
  input logic [BYTES_W-1:0] sta_bm_i;
  input logic sta_io_i;
  input logic std_valid_i;
  input logic std_inv_i;
  input logic [W-1:0] std_idx_i;
  input logic [XLEN-1:0] std_data_i;
  input logic std_aligned_i;
  input logic dans_valid_i;
  input logic [HART_W-1:0] dans_hart_i;
  input logic [ROB_ID_W-1:0] dans_rob_i;
  input logic [ANS_W-1:0] dans_kind_i;
  input logic [CAUSE_W-1:0] dans_cause_i;
  input logic en_done_i;
  input logic [W-1:0] en_idx_i;
  input logic en_exc_i;
  input logic [CAUSE_W-1:0] en_cause_i;
  input logic [XLEN-1:0] en_data_i;
  input logic en_scok_i;
  input logic [N-1:0] rp_take_i;
  input logic [N-1:0] cmp_clr_i;
  input logic [N-1:0] cm_commit_i;
  input logic [N-1:0] cm_free_i;
  input logic [COMMIT_W-1:0] lk_valid_i;
  input logic [COMMIT_W*W-1:0] lk_idx_i;
  input logic [NH-1:0] dr_ready_i;
  input logic dr_done_valid_i;
  input logic [SQ_IDX_W-1:0] dr_done_sq_idx_i;
  input logic io_wr_req_ready_i;
  input logic io_wr_rsp_valid_i;
  input logic [HART_W-1:0] io_wr_rsp_hart_i;

  // Reset for the first cycle only
  logic rst_ni = 1'b0;
  always_ff @(posedge clk_i) rst_ni <= 1'b1;

  // Outputs of the store queue and the drain
  logic [COMMIT_W-1:0] lk_store_o;
  logic [COMMIT_W*XLEN-1:0] lk_addr_o;
  logic [COMMIT_W*BYTES_W-1:0] lk_mask_o;
  logic [COMMIT_W*XLEN-1:0] lk_data_o;
  logic [N-1:0] v_o;
  logic [N*HART_W-1:0] hart_o;
  logic [N*ROB_ID_W-1:0] rob_o;
  logic [N*BR_MASK_W-1:0] mask_o;
  logic [N*SK_W-1:0] kind_o;
  logic [N*OP_W-1:0] aop_o;
  logic [N-1:0] word_o;
  logic [N*SIZE_W-1:0] size_o;
  logic [N*LQ_IDX_W-1:0] lqi_o;
  logic [N*SSIT_W-1:0] ssidx_o;
  logic [N-1:0] av_o;
  logic [N-1:0] dv_o;
  logic [N*GRAN_W-1:0] pa_o;
  logic [N*BYTES_W-1:0] bm_o;
  logic [N-1:0] io_o;
  logic [N*XLEN-1:0] va_o;
  logic [N*XLEN-1:0] data_o;
  logic [N*N-1:0] old_o;
  logic [N-1:0] atom_o;
  logic [N-1:0] cpend_o;
  logic [N-1:0] cexc_o;
  logic [N*CAUSE_W-1:0] ccause_o;
  logic [N-1:0] cinv_o;
  logic [N-1:0] rp_cand_o;
  logic [N-1:0] at_cand_o;
  logic [NH*N-1:0] dr_cand_o;
  logic [NH-1:0] io_free_o;
  logic [NH-1:0] drain_done_o;
  logic [N-1:0] kill_o;
  logic dr_valid_o;
  logic [HART_W-1:0] dr_hart_o;
  logic [SQ_IDX_W-1:0] dr_sq_idx_o;
  logic [GRAN_W-1:0] dr_paddr_o;
  logic [BYTES_W-1:0] dr_mask_o;
  logic [XLEN-1:0] dr_data_o;
  logic io_wr_req_valid_o;
  logic [HART_W-1:0] io_wr_req_hart_o;
  logic [PADDR_W-1:0] io_wr_req_addr_o;
  logic [SIZE_W-1:0] io_wr_req_size_o;
  logic [XLEN-1:0] io_wr_req_data_o;
  logic [BYTES_W-1:0] io_wr_req_strb_o;
  logic [N-1:0] dr_stage;
  logic [N-1:0] dr_sent;
  logic [N-1:0] dr_free;
  logic [NH-1:0] io_out;

  jc_lsu_sq #(
      .NUM_HARTS(NUM_HARTS)
  ) u_sq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .brk_valid_i(brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i(brk_tag_i),
      .flush_valid_i(flush_valid_i),
      .flush_hart_i(flush_hart_i),
      .ra_active_i(ra_active_i),
      .head_valid_i(head_valid_i),
      .head_id_i(head_id_i),
      .al_valid_i(al_valid_i),
      .al_idx_i(al_idx_i),
      .al_hart_i(al_hart_i),
      .al_rob_i(al_rob_i),
      .al_mask_i(al_mask_i),
      .al_kind_i(al_kind_i),
      .al_aop_i(al_aop_i),
      .al_word_i(al_word_i),
      .al_size_i(al_size_i),
      .al_lqi_i(al_lqi_i),
      .al_ssidx_i(al_ssidx_i),
      .sta_valid_i(sta_valid_i),
      .sta_idx_i(sta_idx_i),
      .sta_out_i(sta_out_i),
      .sta_cause_i(sta_cause_i),
      .sta_twait_i(sta_twait_i),
      .sta_va_i(sta_va_i),
      .sta_pa_i(sta_pa_i),
      .sta_bm_i(sta_bm_i),
      .sta_io_i(sta_io_i),
      .std_valid_i(std_valid_i),
      .std_inv_i(std_inv_i),
      .std_idx_i(std_idx_i),
      .std_data_i(std_data_i),
      .std_aligned_i(std_aligned_i),
      .dans_valid_i(dans_valid_i),
      .dans_hart_i(dans_hart_i),
      .dans_rob_i(dans_rob_i),
      .dans_kind_i(dans_kind_i),
      .dans_cause_i(dans_cause_i),
      .en_done_i(en_done_i),
      .en_idx_i(en_idx_i),
      .en_exc_i(en_exc_i),
      .en_cause_i(en_cause_i),
      .en_data_i(en_data_i),
      .en_scok_i(en_scok_i),
      .rp_take_i(rp_take_i),
      .cmp_clr_i(cmp_clr_i),
      .cm_commit_i(cm_commit_i),
      .cm_free_i(cm_free_i),
      .dr_stage_i(dr_stage),
      .dr_sent_i(dr_sent),
      .dr_free_i(dr_free),
      .io_out_i(io_out),
      .lk_valid_i(lk_valid_i),
      .lk_idx_i(lk_idx_i),
      .lk_store_o(lk_store_o),
      .lk_addr_o(lk_addr_o),
      .lk_mask_o(lk_mask_o),
      .lk_data_o(lk_data_o),
      .v_o(v_o),
      .hart_o(hart_o),
      .rob_o(rob_o),
      .mask_o(mask_o),
      .kind_o(kind_o),
      .aop_o(aop_o),
      .word_o(word_o),
      .size_o(size_o),
      .lqi_o(lqi_o),
      .ssidx_o(ssidx_o),
      .av_o(av_o),
      .dv_o(dv_o),
      .pa_o(pa_o),
      .bm_o(bm_o),
      .io_o(io_o),
      .va_o(va_o),
      .data_o(data_o),
      .old_o(old_o),
      .atom_o(atom_o),
      .cpend_o(cpend_o),
      .cexc_o(cexc_o),
      .ccause_o(ccause_o),
      .cinv_o(cinv_o),
      .rp_cand_o(rp_cand_o),
      .at_cand_o(at_cand_o),
      .dr_cand_o(dr_cand_o),
      .io_free_o(io_free_o),
      .drain_done_o(drain_done_o),
      .kill_o(kill_o)
  );

  jc_lsu_drain #(
      .NUM_HARTS(NUM_HARTS)
  ) u_drain (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dr_cand_i(dr_cand_o),
      .sq_io_i(io_o),
      .sq_pa_i(pa_o),
      .sq_bm_i(bm_o),
      .sq_data_i(data_o),
      .sq_va_i(va_o),
      .sq_size_i(size_o),
      .dr_valid_o(dr_valid_o),
      .dr_ready_i(dr_ready_i),
      .dr_hart_o(dr_hart_o),
      .dr_sq_idx_o(dr_sq_idx_o),
      .dr_paddr_o(dr_paddr_o),
      .dr_mask_o(dr_mask_o),
      .dr_data_o(dr_data_o),
      .dr_done_valid_i(dr_done_valid_i),
      .dr_done_sq_idx_i(dr_done_sq_idx_i),
      .io_wr_req_valid_o(io_wr_req_valid_o),
      .io_wr_req_ready_i(io_wr_req_ready_i),
      .io_wr_req_hart_o(io_wr_req_hart_o),
      .io_wr_req_addr_o(io_wr_req_addr_o),
      .io_wr_req_size_o(io_wr_req_size_o),
      .io_wr_req_data_o(io_wr_req_data_o),
      .io_wr_req_strb_o(io_wr_req_strb_o),
      .io_wr_rsp_valid_i(io_wr_rsp_valid_i),
      .io_wr_rsp_hart_i(io_wr_rsp_hart_i),
      .dr_stage_o(dr_stage),
      .dr_sent_o(dr_sent),
      .dr_free_o(dr_free),
      .io_out_o(io_out)
  );

  // Program order of the stores of each hart, from the allocation order: a new entry is
  // younger than every valid entry of its hart and than earlier lanes (jc_lsu document)
  logic [N-1:0] ref_old[N];
  logic [N-1:0] al_vec[L];
  logic [N-1:0] al_any;
  logic [N-1:0] same;
  always_comb begin
    al_any = '0;
    for (int k = 0; k < L; k++) begin
      al_vec[k] = '0;
      if (al_valid_i[k]) al_vec[k][al_idx_i[k*W+:W]] = 1'b1;
      al_any = al_any | al_vec[k];
    end
    for (int j = 0; j < N; j++) same[j] = v_o[j] && hart_o[j] == al_hart_i;
  end
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < N; i++) ref_old[i] <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (al_any[i]) begin
          logic [N-1:0] prior;
          prior = '0;
          for (int k = 0; k < L; k++) begin
            if (al_vec[k][i]) ref_old[i] <= (same | prior) & ~(N'(1) << i);
            prior = prior | al_vec[k];
          end
        end else begin
          ref_old[i] <= ref_old[i] & ~al_any;
        end
      end
    end
  end

  // Environment: dispatch allocates free entries of one hart, one per lane; commits and
  // runahead frees come in program order per hart and only for live, uncommitted entries;
  // jc_dc answers each drained store once and the I/O channel each I/O write once
  logic [N-1:0] cm_q;
  assign cm_q = u_sq.sq_cm_q;
  logic [N-1:0] sent_q;
  logic [N-1:0] done_wait_q;
  logic [3:0] io_wait_q[NH];
  always_comb begin
    for (int k = 0; k < L; k++) begin
      if (al_valid_i[k]) assume (!v_o[al_idx_i[k*W+:W]] && al_idx_i[k*W+:W] < USED);
      for (int m = 0; m < k; m++) begin
        if (al_valid_i[k] && al_valid_i[m]) assume (al_idx_i[k*W+:W] != al_idx_i[m*W+:W]);
      end
    end
    for (int i = 0; i < N; i++) begin
      if (cm_commit_i[i] || cm_free_i[i]) begin
        assume (v_o[i] && !cm_q[i] && !(cm_commit_i[i] && cm_free_i[i]));
        for (int j = 0; j < N; j++) begin
          if (ref_old[i][j] && v_o[j]) assume (cm_q[j] || cm_commit_i[j] || cm_free_i[j]);
        end
      end
      if (cm_commit_i[i]) assume (!atom_o[i]);
    end
    if (dr_done_valid_i) assume (dr_done_sq_idx_i < N && done_wait_q[dr_done_sq_idx_i]);
    if (io_wr_rsp_valid_i) assume (io_wait_q[io_wr_rsp_hart_i] != 4'd0);
  end

  // Drain events, with one cached stage per hart
  logic [NH-1:0] d_stage;
  logic i_stage;
  logic [NH*W-1:0] d_idx;
  logic [W-1:0] i_idx;
  logic d_go;
  logic i_go;
  assign d_stage = u_drain.d_load;
  assign i_stage = u_drain.i_free && u_drain.i_found;
  assign d_idx = u_drain.c_idx;
  assign i_idx = u_drain.i_idx;
  assign d_go = dr_valid_o && dr_ready_i[dr_hart_o];
  assign i_go = io_wr_req_valid_o && io_wr_req_ready_i;

  // Entries staged and handed over since their allocation
  logic [N-1:0] staged_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      staged_q <= '0;
      sent_q <= '0;
      done_wait_q <= '0;
      for (int h = 0; h < NH; h++) io_wait_q[h] <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (al_any[i]) begin
          staged_q[i] <= 1'b0;
          sent_q[i] <= 1'b0;
        end
        for (int h = 0; h < NH; h++) if (d_stage[h] && d_idx[h*W+:W] == i) staged_q[i] <= 1'b1;
        if (i_stage && i_idx == i) staged_q[i] <= 1'b1;
        if (d_go && dr_sq_idx_o == i) begin
          sent_q[i] <= 1'b1;
          done_wait_q[i] <= 1'b1;
        end
        if (i_go && u_drain.iq_idx_q == i) sent_q[i] <= 1'b1;
        if (dr_done_valid_i && dr_done_sq_idx_i == i) done_wait_q[i] <= 1'b0;
      end
      for (int h = 0; h < NH; h++) begin
        io_wait_q[h] <= io_wait_q[h] + {3'd0, i_go && io_wr_req_hart_o == h} -
            {3'd0, io_wr_rsp_valid_i && io_wr_rsp_hart_i == h};
      end
    end
  end

  // Valid entries of the cycle before, to see which left
  logic [N-1:0] v_past;
  logic [N-1:0] cm_past;
  logic [N-1:0] sent_past;
  logic past_valid = 1'b0;
  always_ff @(posedge clk_i) begin
    past_valid <= rst_ni;
    v_past <= v_o;
    cm_past <= cm_q;
    sent_past <= sent_q | (d_go ? (N'(1) << dr_sq_idx_o) : '0) |
        (i_go ? (N'(1) << u_drain.iq_idx_q) : '0);
  end

  // Entries of the same hart as each entry
  logic [N-1:0] hv;
  always_comb for (int j = 0; j < N; j++) hv[j] = hart_o[j];

  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < N; i++) begin
        // Stores leave in program order: none is staged or handed over while an older
        // store of its hart is still waiting in the queue
        for (int h = 0; h < NH; h++) if (d_stage[h] && d_idx[h*W+:W] == i) assert ((ref_old[i] & v_o & ~staged_q) == '0);
        if (i_stage && i_idx == i) assert ((ref_old[i] & v_o & ~staged_q) == '0);
        if (d_go && dr_sq_idx_o == i) assert ((ref_old[i] & v_o & ~sent_q) == '0);
        if (i_go && u_drain.iq_idx_q == i) assert ((ref_old[i] & v_o & ~sent_q) == '0);
        // Each store is staged and handed over once, and only when committed
        for (int h = 0; h < NH; h++)
          if (d_stage[h] && d_idx[h*W+:W] == i) assert (!staged_q[i] && v_o[i] && cm_q[i] && !atom_o[i] && hart_o[i] == h);
        if (i_stage && i_idx == i) assert (!staged_q[i] && v_o[i] && cm_q[i] && !atom_o[i]);
        if (d_go && dr_sq_idx_o == i) assert (!sent_q[i] && staged_q[i]);
        if (i_go && u_drain.iq_idx_q == i) assert (!sent_q[i] && staged_q[i]);
        // The unit's age matrix agrees with program order
        if (v_o[i]) assert (((old_o[i*N+:N] ^ ref_old[i]) & v_o & (hart_o[i] ? hv : ~hv)) == '0);

        // Invariants that the induction needs
        // The commit and sent marks of the unit hold until the entry is allocated again, and
        // count only while it is valid
        assert (!(staged_q[i] && v_o[i]) || cm_q[i]);
        assert (!sent_q[i] || staged_q[i]);
        assert (!v_o[i] || staged_q[i] == (dr_stage[i] || u_sq.sq_sent_q[i]));
        assert (!v_o[i] || u_sq.sq_sent_q[i] == sent_q[i]);
        assert (!done_wait_q[i] || (v_o[i] && sent_q[i]));
        assert (!(sent_q[i] && v_o[i]) || done_wait_q[i]);
        assert (!dr_stage[i] || v_o[i]);
        assert (!v_o[i] || !ref_old[i][i]);
        // Entries past the proof's size stay free
        if (i >= USED) assert (!v_o[i] && !staged_q[i] && !sent_q[i] && !done_wait_q[i]);
        if (v_o[i]) begin
          // Older entries of the hart are in the same hart, and program order is total and
          // antisymmetric among the valid entries of a hart
          assert ((ref_old[i] & v_o & ~(hart_o[i] ? hv : ~hv)) == '0);
          for (int j = 0; j < N; j++) begin
            if (j != i && v_o[j] && hart_o[j] == hart_o[i]) assert (ref_old[i][j] != ref_old[j][i]);
          end
          // Commits, staging and handing over follow program order
          if (cm_q[i]) assert ((ref_old[i] & v_o & ~cm_q) == '0);
          if (staged_q[i]) assert ((ref_old[i] & v_o & ~staged_q) == '0);
          if (sent_q[i]) assert ((ref_old[i] & v_o & ~sent_q) == '0);
        end
      end
      if (dr_valid_o) assert (staged_q[dr_sq_idx_o] && !sent_q[dr_sq_idx_o] && dr_sq_idx_o < N && v_o[dr_sq_idx_o]);
      if (io_wr_req_valid_o) assert (staged_q[u_drain.iq_idx_q] && !sent_q[u_drain.iq_idx_q] && u_drain.iq_idx_q < N &&
                                     v_o[u_drain.iq_idx_q]);
      for (int h = 0; h < NH; h++) assert (io_wait_q[h] == u_drain.ioc_q[h*4+:4]);
      // A hart has at most one staged store not yet taken, so the channels keep its order
      for (int h = 0; h < NH; h++) begin
        if (u_drain.dq_v_q[h]) begin
          assert (staged_q[u_drain.dq_idx_q[h*W+:W]] && !sent_q[u_drain.dq_idx_q[h*W+:W]] &&
                  u_drain.dq_idx_q[h*W+:W] < N && v_o[u_drain.dq_idx_q[h*W+:W]]);
          assert (hart_o[u_drain.dq_idx_q[h*W+:W]] == h);
          assert (!(io_wr_req_valid_o && io_wr_req_hart_o == h));
        end
      end
      if (dr_valid_o) assert (u_drain.dq_v_q[dr_hart_o] && dr_sq_idx_o == u_drain.dq_idx_q[dr_hart_o*W+:W]);
      if (dr_valid_o) assert (dr_hart_o == hart_o[dr_sq_idx_o]);
      if (io_wr_req_valid_o) assert (io_wr_req_hart_o == hart_o[u_drain.iq_idx_q]);
    end
    if (past_valid) begin
      // Reachable: a store drained behind an older store of its hart that waits for its
      // answer, an I/O write, and a drained store freed by its answer
      cover (d_go && (ref_old[dr_sq_idx_o] & v_o & sent_q) != '0);
      cover (i_go);
      cover (dr_done_valid_i && (v_o & cm_q & ~(N'(1) << dr_done_sq_idx_i)) != '0);
      for (int i = 0; i < N; i++) begin
        // None lost: a committed store leaves only after it was handed over
        if (v_past[i] && cm_past[i] && !v_o[i]) assert (sent_past[i]);
      end
    end
  end

endmodule
