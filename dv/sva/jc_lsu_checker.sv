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
    input logic dr_ready_i,
    input logic [4:0] dr_sq_idx_o,
    input logic [0:0] dr_hart_o,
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dr_valid_o && !dr_ready_i |=> dr_valid_o && $stable(dr_sq_idx_o) && $stable(dr_hart_o));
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
