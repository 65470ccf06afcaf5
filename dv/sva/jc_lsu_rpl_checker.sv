// Replay pick bound checker

module jc_lsu_rpl_checker #(
    parameter LQ_N = 32,
    parameter SQ_N = 24
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [LQ_N-1:0] lq_rp_cand_i,
    input logic [SQ_N-1:0] sq_rp_cand_i,
    input logic [LQ_N-1:0] lq_rp_take_o,
    input logic [SQ_N-1:0] sq_rp_take_o
);

  // Count the cycles each entry has been ready and not picked
  int unsigned lq_wait[LQ_N];
  int unsigned sq_wait[SQ_N];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < LQ_N; e++) lq_wait[e] <= 0;
      for (int e = 0; e < SQ_N; e++) sq_wait[e] <= 0;
    end else begin
      for (int e = 0; e < LQ_N; e++) lq_wait[e] <= (lq_rp_cand_i[e] && !lq_rp_take_o[e]) ? lq_wait[e] + 1 : 0;
      for (int e = 0; e < SQ_N; e++) sq_wait[e] <= (sq_rp_cand_i[e] && !sq_rp_take_o[e]) ? sq_wait[e] + 1 : 0;
    end
  end

  // A ready entry is picked within one turn of its queue
  for (genvar e = 0; e < LQ_N; e++) begin : g_lq
    a_lq_pick_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lq_wait[e] < LQ_N);
  end
  for (genvar e = 0; e < SQ_N; e++) begin : g_sq
    a_sq_pick_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sq_wait[e] < SQ_N);
  end

endmodule
