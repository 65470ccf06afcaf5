// Load/store unit checker: queue conservation, offers, drain order, handshakes

module jc_lsu_checker #(
    parameter NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [3:0] ds_lq_al,
    input logic [3:0] ds_sq_al,
    input logic [4*5-1:0] ds_lq_idx_i,
    input logic [4*5-1:0] ds_sq_idx_i,
    input logic [2:0] lq_free_cnt_o,
    input logic [4*5-1:0] lq_free_idx_o,
    input logic [2:0] sq_free_cnt_o,
    input logic [4*5-1:0] sq_free_idx_o,
    input logic [31:0] lq_v,
    input logic [23:0] sq_v,
    input logic [23:0] sq_sent,
    input logic [23:0] sq_cm,
    input logic [24*24-1:0] sq_old,
    input logic [23:0] sq_hart,
    input logic dr_valid_o,
    input logic [NUM_HARTS-1:0] dr_ready_i,
    input logic [4:0] dr_sq_idx_o,
    input logic [0:0] dr_hart_o,
    input logic [NUM_HARTS-1:0] dr_staged,
    input logic [NUM_HARTS*5-1:0] dr_staged_idx,
    input logic io_wr_req_valid_o,
    input logic io_wr_req_ready_i,
    input logic [NUM_HARTS-1:0] ra_active_i,
    input logic lk_req_valid_o,
    input logic lk_req_ready_i,
    input logic [0:0] lk_req_hart_o,
    input logic io_rd_req_valid_o,
    input logic io_rd_req_ready_i,
    input logic [0:0] io_rd_req_hart_o,
    input logic [NUM_HARTS-1:0] hold_ack_i,
    input logic [NUM_HARTS-1:0] lsu_hold_req_o
);

  // Offers name distinct free entries
  function automatic logic offers_ok(input logic [2:0] cnt, input logic [19:0] idx,
                                     input logic [31:0] valid);
    for (int j = 0; j < 4; j++) begin
      if (j < cnt) begin
        if (valid[idx[j*5+:5]]) return 0;
        for (int k = 0; k < j; k++) if (idx[k*5+:5] == idx[j*5+:5]) return 0;
      end
    end
    return 1;
  endfunction

  // The j-th lane that takes an entry takes offer j
  function automatic logic takes_ok(input logic [3:0] al, input logic [19:0] lane_idx,
                                    input logic [2:0] cnt, input logic [19:0] offer);
    int j;
    j = 0;
    for (int k = 0; k < 4; k++) begin
      if (al[k]) begin
        if (j >= cnt || lane_idx[k*5+:5] != offer[j*5+:5]) return 0;
        j++;
      end
    end
    return 1;
  endfunction

  a_lq_offers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offers_ok(
      lq_free_cnt_o, lq_free_idx_o, lq_v
  ));
  a_sq_offers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offers_ok(
      sq_free_cnt_o, sq_free_idx_o, {8'hFF, sq_v}
  ));
  a_lq_takes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) takes_ok(
      ds_lq_al, ds_lq_idx_i, lq_free_cnt_o, lq_free_idx_o
  ));
  a_sq_takes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) takes_ok(
      ds_sq_al, ds_sq_idx_i, sq_free_cnt_o, sq_free_idx_o
  ));

  // An allocated entry becomes valid and stays valid until it is freed
  for (genvar k = 0; k < 4; k++) begin : g_lane
    a_lq_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ds_lq_al[k] |-> !lq_v[ds_lq_idx_i[k*5+:5]] ##1 lq_v[$past(
        ds_lq_idx_i[k*5+:5]
    )]);
    a_sq_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ds_sq_al[k] |-> !sq_v[ds_sq_idx_i[k*5+:5]] ##1 sq_v[$past(
        ds_sq_idx_i[k*5+:5]
    )]);
  end

  // Drain: a committed store, sent once, the oldest unsent of its hart
  function automatic logic oldest_unsent(input logic [4:0] idx, input logic [23:0] v,
                                         input logic [23:0] sent, input logic [24*24-1:0] old);
    for (int j = 0; j < 24; j++) if (old[idx*24+j] && v[j] && !sent[j]) return 0;
    return 1;
  endfunction

  a_drain_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dr_valid_o |-> sq_v[dr_sq_idx_o] && sq_cm[dr_sq_idx_o] && !sq_sent[dr_sq_idx_o] &&
                   (sq_hart[dr_sq_idx_o] == dr_hart_o));
  a_drain_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dr_valid_o |-> oldest_unsent(
      dr_sq_idx_o, sq_v, sq_sent, sq_old
  ));
  a_drain_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dr_valid_o && !dr_ready_i[dr_hart_o] |=> dr_valid_o);

  // Each hart's staged store stays until taken, and a hart that jc_dc would take is not kept
  // waiting behind the other hart's store
  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_stage
    a_stage_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dr_staged[h] && !(dr_valid_o && dr_ready_i[h] && dr_hart_o == h) |=>
        dr_staged[h] && $stable(dr_staged_idx[h*5+:5]));
    a_stage_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dr_valid_o && dr_hart_o == h |-> dr_staged[h] && dr_sq_idx_o == dr_staged_idx[h*5+:5]);
    a_stage_pass :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dr_staged[h] && dr_ready_i[h] |-> dr_valid_o && dr_ready_i[dr_hart_o]);
    c_stage_pass :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      NUM_HARTS == 2 && dr_staged[h] && !dr_ready_i[h] && dr_valid_o && dr_hart_o != h && dr_ready_i[dr_hart_o]);
  end
  a_iow_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    io_wr_req_valid_o && !io_wr_req_ready_i |=> io_wr_req_valid_o);

  // The locked path and I/O reads: never for a hart in runahead, only under a granted hold
  a_lk_ra :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lk_req_valid_o |-> !ra_active_i[lk_req_hart_o] && hold_ack_i[lk_req_hart_o]);
  a_io_ra :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    io_rd_req_valid_o |-> !ra_active_i[io_rd_req_hart_o] && hold_ack_i[io_rd_req_hart_o]);
  a_lk_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lk_req_valid_o && !lk_req_ready_i |=> lk_req_valid_o);
  a_io_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    io_rd_req_valid_o && !io_rd_req_ready_i |=> io_rd_req_valid_o);
  a_one_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lsu_hold_req_o));

endmodule

// Store queue drain in program order, the concurrent form of the store queue proof
module jc_lsu_sq_checker #(
    parameter int N = 24,
    parameter int LANES = 4,
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [LANES-1:0] al_valid,
    input logic [LANES*5-1:0] al_idx,
    input logic al_hart,
    input logic [N-1:0] sq_v,
    input logic [N-1:0] sq_hart,
    input logic [N-1:0] sq_cm,
    input logic [N-1:0] sq_atom,
    input logic [N*N-1:0] sq_old,
    input logic [NUM_HARTS-1:0] d_stage,
    input logic [NUM_HARTS*5-1:0] d_idx,
    input logic i_stage,
    input logic [4:0] i_idx,
    input logic dr_valid_o,
    input logic [NUM_HARTS-1:0] dr_ready_i,
    input logic [0:0] dr_hart_o,
    input logic [4:0] dr_sq_idx_o,
    input logic io_wr_req_valid_o,
    input logic io_wr_req_ready_i,
    input logic [4:0] io_idx
);

  // Program order from the allocation order: a new entry is younger than every valid entry
  // of its hart and than the entries of earlier lanes
  logic [N-1:0] ref_old[N];
  logic [N-1:0] al_any;
  always_comb begin
    al_any = '0;
    for (int k = 0; k < LANES; k++) if (al_valid[k]) al_any[al_idx[k*5+:5]] = 1'b1;
  end
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) begin
      for (int i = 0; i < N; i++) ref_old[i] <= '0;
    end else begin
      logic [N-1:0] prior;
      logic [N-1:0] same;
      for (int j = 0; j < N; j++) same[j] = sq_v[j] && sq_hart[j] == al_hart;
      for (int i = 0; i < N; i++) if (!al_any[i]) ref_old[i] <= ref_old[i] & ~al_any;
      prior = '0;
      for (int k = 0; k < LANES; k++) begin
        if (al_valid[k]) begin
          ref_old[al_idx[k*5+:5]] <= (same | prior) & ~(N'(1) << al_idx[k*5+:5]);
          prior[al_idx[k*5+:5]] = 1'b1;
        end
      end
    end

  // Entries staged on a channel and handed over since their allocation
  logic [N-1:0] staged_q;
  logic [N-1:0] sent_q;
  logic d_go;
  logic i_go;
  logic [N-1:0] d_staged_now;
  assign d_go = dr_valid_o && dr_ready_i[dr_hart_o];
  assign i_go = io_wr_req_valid_o && io_wr_req_ready_i;
  always_comb begin
    d_staged_now = '0;
    for (int h = 0; h < NUM_HARTS; h++) if (d_stage[h]) d_staged_now[d_idx[h*5+:5]] = 1'b1;
  end
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) begin
      staged_q <= '0;
      sent_q   <= '0;
    end else begin
      staged_q <= (staged_q & ~al_any) | d_staged_now | (i_stage ? N'(1) << i_idx : '0);
      sent_q <= (sent_q & ~al_any) | (d_go ? N'(1) << dr_sq_idx_o : '0) | (i_go ? N'(1) << io_idx : '0);
    end

  // Entries with an older store of their hart still waiting to be staged or handed over
  logic [N-1:0] older_unstaged;
  logic [N-1:0] older_unsent;
  always_comb
    for (int i = 0; i < N; i++) begin
      older_unstaged[i] = |(ref_old[i] & sq_v & ~staged_q);
      older_unsent[i]   = |(ref_old[i] & sq_v & ~sent_q);
    end

  `define JC_SQ_ASSERT(NAME, PROP, MSG) \
    NAME : assert property (@(posedge clk_i) disable iff (!rst_ni) PROP) \
    else $error("jc_lsu_sq_checker: %s", MSG);

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    `JC_SQ_ASSERT(a_stage_order, d_stage[h] |-> !older_unstaged[d_idx[h*5+:5]],
                  $sformatf("SQ entry %0d staged before an older store of its hart", d_idx[h*5+:5]))
    `JC_SQ_ASSERT(a_stage_once, d_stage[h] |-> !staged_q[d_idx[h*5+:5]] && sq_v[d_idx[h*5+:5]] &&
                  sq_cm[d_idx[h*5+:5]] && !sq_atom[d_idx[h*5+:5]] && sq_hart[d_idx[h*5+:5]] == h,
                  $sformatf("SQ entry %0d staged twice, uncommitted or for the other hart", d_idx[h*5+:5]))
  end
  `JC_SQ_ASSERT(a_stage_order_io, i_stage |-> !older_unstaged[i_idx],
                $sformatf("I/O store of SQ entry %0d staged before an older store of its hart", i_idx))
  `JC_SQ_ASSERT(a_send_order, d_go |-> !older_unsent[dr_sq_idx_o],
                $sformatf("SQ entry %0d drained before an older store of its hart", dr_sq_idx_o))
  `JC_SQ_ASSERT(a_send_order_io, i_go |-> !older_unsent[io_idx],
                $sformatf("I/O store of SQ entry %0d written before an older store of its hart", io_idx))
  `JC_SQ_ASSERT(a_stage_once_io, i_stage |-> !staged_q[i_idx] && sq_v[i_idx] && sq_cm[i_idx] && !sq_atom[i_idx],
                $sformatf("I/O store of SQ entry %0d staged twice or uncommitted", i_idx))
  `JC_SQ_ASSERT(a_send_once, d_go |-> !sent_q[dr_sq_idx_o], $sformatf("SQ entry %0d drained twice", dr_sq_idx_o))
  `JC_SQ_ASSERT(a_send_once_io, i_go |-> !sent_q[io_idx], $sformatf("I/O store of SQ entry %0d written twice", io_idx))
  for (genvar i = 0; i < N; i++) begin : g_entry
    `JC_SQ_ASSERT(a_committed_kept, sq_v[i] && sq_cm[i] && !(sent_q[i] || (d_go && dr_sq_idx_o == i) ||
                                                         (i_go && io_idx == i)) |=> sq_v[i],
                  $sformatf("committed SQ entry %0d left before it was drained", i))
    for (genvar j = 0; j < N; j++) begin : g_other
      if (i != j) begin : g_pair
        `JC_SQ_ASSERT(a_age_order, sq_v[i] && sq_v[j] && sq_hart[i] == sq_hart[j] |-> sq_old[i*N+j] == ref_old[i][j],
                      $sformatf("SQ age of %0d against %0d disagrees with the allocation order", i, j))
      end
    end
  end

  `undef JC_SQ_ASSERT

endmodule
