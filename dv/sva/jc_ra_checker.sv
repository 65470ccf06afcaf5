// jc_ra period and guarantee checkers

// Port-level rules of the runahead controller, and what a hart in runahead never does.
// The obs_* inputs watch other units; tie them low where they are not observed.
module jc_ra_checker #(
    parameter int NUM_HARTS = 2,
    parameter int COMMIT_N = 4,
    parameter int HART_W = 1,
    parameter int PC_W = 41,
    parameter int CAP_W = 5,
    // Cycles from a commit choice to its commit lane and to its trace slot
    parameter int CM_LAG = 3,
    parameter int TRC_LAG = 6,
    parameter int EXIT_BOUND = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_HARTS-1:0] ra_en_i,
    input logic [NUM_HARTS-1:0] irq_pending_i,
    input logic flush_valid_i,
    input logic [HART_W-1:0] flush_hart_i,
    input logic flush_ra_exit_i,
    input logic [CAP_W-1:0] smt_pf_cap_i,
    input logic [CAP_W-1:0] pf_busy_i,
    input logic [NUM_HARTS-1:0] mshr_kept_i,
    input logic [COMMIT_N-1:0] cm_valid_i,
    input logic [COMMIT_N*HART_W-1:0] cm_hart_i,
    input logic [COMMIT_N-1:0] cm_ra_i,
    input logic [NUM_HARTS-1:0] ra_enter_o,
    input logic [NUM_HARTS-1:0] ra_active_o,
    input logic [NUM_HARTS-1:0] ra_exit_o,
    input logic [NUM_HARTS-1:0] ra_exit_req_o,
    input logic [NUM_HARTS*PC_W-1:0] ra_exit_pc_o,
    input logic [NUM_HARTS-1:0] ra_dst_valid_o,
    input logic [NUM_HARTS-1:0] fetch_stop_o,
    input logic [NUM_HARTS-1:0] hart_yield_o,
    input logic [NUM_HARTS-1:0] evt_ra_entered_o,
    input logic [NUM_HARTS-1:0] evt_ra_flt_short_o,
    input logic [NUM_HARTS-1:0] evt_ra_flt_overlap_o,
    input logic [NUM_HARTS-1:0] evt_ra_flt_useless_o,
    input logic [COMMIT_N-1:0] obs_trc_valid_i,
    input logic [COMMIT_N*HART_W-1:0] obs_trc_hart_i,
    input logic [COMMIT_N-1:0] obs_cm_store_i,
    input logic obs_drain_valid_i,
    input logic [HART_W-1:0] obs_drain_hart_i,
    input logic [NUM_HARTS-1:0] obs_csr_we_i,
    input logic obs_lk_accept_i,
    input logic [HART_W-1:0] obs_lk_hart_i
);

  // Cycles since reset, and the outputs of earlier cycles
  localparam int HIST = (TRC_LAG > CM_LAG) ? TRC_LAG : CM_LAG;
  int unsigned since_reset;
  logic [NUM_HARTS-1:0] active_hist[HIST+1];
  logic [NUM_HARTS-1:0] exit_d1;
  logic [NUM_HARTS*PC_W-1:0] exit_pc_d1;
  logic [NUM_HARTS-1:0] capped_d1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset <= 0;
      for (int d = 1; d <= HIST; d++) active_hist[d] <= '0;
      exit_d1 <= '0;
      exit_pc_d1 <= '0;
      capped_d1 <= '0;
    end else begin
      if (since_reset < 1000) since_reset <= since_reset + 1;
      active_hist[1] <= ra_active_o;
      for (int d = 2; d <= HIST; d++) active_hist[d] <= active_hist[d-1];
      exit_d1 <= ra_exit_o;
      exit_pc_d1 <= ra_exit_pc_o;
      capped_d1 <= {NUM_HARTS{pf_busy_i >= smt_pf_cap_i}} | mshr_kept_i;
    end
  end

  // Committed stores of each hart not drained yet
  int pend_store[NUM_HARTS];
  int store_now [NUM_HARTS];
  always_comb begin
    for (int h = 0; h < NUM_HARTS; h++) begin
      store_now[h] = 0;
      for (int l = 0; l < COMMIT_N; l++) begin
        if (cm_valid_i[l] && !cm_ra_i[l] && obs_cm_store_i[l] && cm_hart_i[l*HART_W+:HART_W] == h)
          store_now[h]++;
      end
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < NUM_HARTS; h++) pend_store[h] <= 0;
    end else begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        pend_store[h] <= pend_store[h] + store_now[h] -
            ((obs_drain_valid_i && obs_drain_hart_i == h) ? 1 : 0);
      end
    end
  end

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    wire flush_here = flush_valid_i && (flush_hart_i == h);
    wire exit_flush = flush_here && flush_ra_exit_i;
    wire settled = since_reset > HIST;
    wire was_active = active_hist[1][h];
    wire long_cm = ra_active_o[h] && active_hist[CM_LAG][h] && settled;
    wire long_trc = ra_active_o[h] && active_hist[TRC_LAG][h] && settled;
    wire [PC_W-1:0] exit_pc = ra_exit_pc_o[h*PC_W+:PC_W];
    wire [PC_W-1:0] exit_pc_before = exit_pc_d1[h*PC_W+:PC_W];
    wire [3:0] outcomes = {
      evt_ra_entered_o[h], evt_ra_flt_short_o[h], evt_ra_flt_overlap_o[h], evt_ra_flt_useless_o[h]
    };

    // Period boundaries
    a_enter_starts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_enter_o[h] |-> ra_active_o[h] && !was_active);
    a_active_rise :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_active_o[h] && !was_active |-> ra_enter_o[h]);
    a_active_fall :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ra_active_o[h] && was_active |-> exit_d1[h]);
    a_exit_on_flush :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_exit_o[h] |-> exit_flush && ra_exit_req_o[h] && ra_active_o[h]);
    a_exit_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) exit_flush |-> ra_exit_req_o[h]);
    a_exit_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_exit_req_o[h] && exit_flush |-> ra_exit_o[h]);
    a_req_in_period :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ra_exit_req_o[h] |-> ra_active_o[h]);
    a_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_exit_req_o[h] && !ra_exit_o[h] |=> ra_exit_req_o[h]);
    a_exit_pc_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_active_o[h] && was_active |-> exit_pc == exit_pc_before);

    // Exit causes
    a_disable_exits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_active_o[h] && !ra_exit_req_o[h] && !ra_en_i[h] |=> ra_exit_req_o[h]);
    a_irq_exits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_active_o[h] && !ra_exit_req_o[h] && irq_pending_i[h] |=> ra_exit_req_o[h]);
    a_disable_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_active_o[h] && !ra_en_i[h] |-> ##[0:EXIT_BOUND] !ra_active_o[h]);

    // Decision events
    a_one_outcome :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(outcomes));
    a_entered_is_enter :
    assert property (@(posedge clk_i) disable iff (!rst_ni) evt_ra_entered_o[h] == ra_enter_o[h]);
    a_dst_with_enter :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ra_dst_valid_o[h] |-> ra_enter_o[h]);
    a_no_block_in_period :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        evt_ra_flt_short_o[h] || evt_ra_flt_overlap_o[h] || evt_ra_flt_useless_o[h] |->
        !ra_active_o[h]);

    // Fetch stop and yield belong to a period
    a_stop_at_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fetch_stop_o[h] == (ra_active_o[h] && capped_d1[h]));
    a_yield_in_period :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hart_yield_o[h] |-> ra_active_o[h]);

    // Guarantees: no commit, trace, CSR write, trap, store drain or locked access in a period
    for (genvar l = 0; l < COMMIT_N; l++) begin : g_lane
      a_no_commit :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          cm_valid_i[l] && !cm_ra_i[l] && cm_hart_i[l*HART_W+:HART_W] == h |-> !long_cm);
      a_no_trace :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          obs_trc_valid_i[l] && obs_trc_hart_i[l*HART_W+:HART_W] == h |-> !long_trc);
    end
    a_no_csr :
    assert property (@(posedge clk_i) disable iff (!rst_ni) obs_csr_we_i[h] |-> !long_cm);
    a_no_trap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_here && ra_active_o[h] |-> flush_ra_exit_i);
    a_no_drain :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        obs_drain_valid_i && obs_drain_hart_i == h |-> pend_store[h] + store_now[h] > 0);
    a_no_locked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        obs_lk_accept_i && obs_lk_hart_i == h |-> !ra_active_o[h]);
  end

endmodule

// State rules inside one hart's controller
module jc_ra_hart_checker #(
    parameter int HART   = 0,
    parameter int ST_W   = 2,
    parameter int MSHR_W = 4,
    parameter int LQ_W   = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [ST_W-1:0] state_q,
    input logic [MSHR_W-1:0] blk_mshr_q,
    input logic [MSHR_W-1:0] head_mshr_i,
    input logic fill_valid_i,
    input logic [MSHR_W-1:0] fill_mshr_i,
    input logic irq_pending_i,
    input logic en_i,
    input logic enter,
    input logic decide,
    input logic [LQ_W-1:0] dec_lq_o
);

  localparam logic [ST_W-1:0] IDLE = 0;
  localparam logic [ST_W-1:0] RUN = 1;
  localparam logic [ST_W-1:0] EXIT = 2;

  // Decision and blocking MSHR of the cycle before
  logic decide_d1;
  logic enter_d1;
  logic [LQ_W-1:0] dec_lq_d1;
  logic [MSHR_W-1:0] blk_d1;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_d1 <= 1'b0;
      enter_d1 <= 1'b0;
      dec_lq_d1 <= '0;
      blk_d1 <= '0;
    end else begin
      decide_d1 <= decide;
      enter_d1 <= enter;
      dec_lq_d1 <= dec_lq_o;
      blk_d1 <= blk_mshr_q;
    end
  end

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q inside {IDLE, RUN, EXIT});
  a_enter_from_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enter |-> state_q == IDLE);
  a_decide_in_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide |-> state_q == IDLE);
  a_no_enter_on_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enter |-> !(fill_valid_i && fill_mshr_i == head_mshr_i));
  a_fill_exits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RUN && fill_valid_i && fill_mshr_i == blk_mshr_q |=> state_q == EXIT);
  a_cause_exits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == RUN && (irq_pending_i || !en_i) |=> state_q == EXIT);
  a_decide_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide && decide_d1 |-> dec_lq_o != dec_lq_d1);
  a_blk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != IDLE && !enter_d1 |-> blk_mshr_q == blk_d1);

endmodule
