// Two-hart checker: caps, WFI and isolation events

module jc_smt_checker #(
    parameter int NUM_HARTS = 2,
    parameter int SLOTS = 4,
    parameter int USE_W = 6,
    parameter int COMMIT_CAP_W = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_HARTS*USE_W-1:0] cap_rob_i,
    input logic [NUM_HARTS*USE_W-1:0] cap_iqa_i,
    input logic [NUM_HARTS*USE_W-1:0] cap_iqb_i,
    input logic [NUM_HARTS*USE_W-1:0] cap_iqm_i,
    input logic [NUM_HARTS*USE_W-1:0] cap_iqf_i,
    input logic [NUM_HARTS*USE_W-1:0] cap_lq_i,
    input logic [NUM_HARTS*USE_W-1:0] cap_sq_i,
    input logic [NUM_HARTS*COMMIT_CAP_W-1:0] cap_commit_i,
    input logic [NUM_HARTS*USE_W-1:0] rob_used_i,
    input logic [NUM_HARTS*USE_W-1:0] iqa_used_i,
    input logic [NUM_HARTS*USE_W-1:0] iqb_used_i,
    input logic [NUM_HARTS*USE_W-1:0] iqm_used_i,
    input logic [NUM_HARTS*USE_W-1:0] iqf_used_i,
    input logic [NUM_HARTS*USE_W-1:0] lq_used_i,
    input logic [NUM_HARTS*USE_W-1:0] sq_used_i,
    input logic [SLOTS-1:0] trc_valid_i,
    input logic [SLOTS-1:0] trc_hart_i,
    input logic [SLOTS-1:0] trc_trap_i,
    input logic [SLOTS-1:0] trc_intr_i,
    input logic [NUM_HARTS-1:0] sleep_i,
    input logic [NUM_HARTS-1:0] ra_active_i,
    input logic [NUM_HARTS-1:0] irq_mtip_i,
    input logic flush_valid_i,
    input logic flush_hart_i
);

  // Structures, and the most one group can take when the hart holds none. A store, AMO,
  // LR or SC takes two memory queue entries.
  localparam int RESOURCES = 7;
  localparam int ROB = 0;
  localparam int IQA = 1;
  localparam int IQB = 2;
  localparam int IQM = 3;
  localparam int IQF = 4;
  localparam int LQ = 5;
  localparam int SQ = 6;
  localparam int SIZE[RESOURCES] = '{32, 20, 20, 24, 20, 32, 24};
  localparam int GROUP[RESOURCES] = '{1, 4, 4, 8, 4, 4, 4};
  localparam int COMMIT_SIZE = 4;
  localparam int SETTLE = 4;

  function automatic int effective(int cap, int size);
    return (cap == 0 || cap > size) ? size : cap;
  endfunction

  logic [USE_W-1:0] cap[NUM_HARTS][RESOURCES];
  logic [USE_W-1:0] used[NUM_HARTS][RESOURCES];
  always_comb
    for (int h = 0; h < NUM_HARTS; h++) begin
      cap[h][ROB] = cap_rob_i[h*USE_W+:USE_W];
      cap[h][IQA] = cap_iqa_i[h*USE_W+:USE_W];
      cap[h][IQB] = cap_iqb_i[h*USE_W+:USE_W];
      cap[h][IQM] = cap_iqm_i[h*USE_W+:USE_W];
      cap[h][IQF] = cap_iqf_i[h*USE_W+:USE_W];
      cap[h][LQ] = cap_lq_i[h*USE_W+:USE_W];
      cap[h][SQ] = cap_sq_i[h*USE_W+:USE_W];
      used[h][ROB] = rob_used_i[h*USE_W+:USE_W];
      used[h][IQA] = iqa_used_i[h*USE_W+:USE_W];
      used[h][IQB] = iqb_used_i[h*USE_W+:USE_W];
      used[h][IQM] = iqm_used_i[h*USE_W+:USE_W];
      used[h][IQF] = iqf_used_i[h*USE_W+:USE_W];
      used[h][LQ] = lq_used_i[h*USE_W+:USE_W];
      used[h][SQ] = sq_used_i[h*USE_W+:USE_W];
    end

  // Cycles since a cap last changed; a group admitted under the old cap may still arrive
  int settled[NUM_HARTS][RESOURCES];
  logic [USE_W-1:0] used_q[NUM_HARTS][RESOURCES];
  logic [USE_W-1:0] cap_q[NUM_HARTS][RESOURCES];
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) begin
      for (int h = 0; h < NUM_HARTS; h++)
      for (int r = 0; r < RESOURCES; r++) begin
        settled[h][r] <= 0;
        used_q[h][r]  <= '0;
        cap_q[h][r]   <= '0;
      end
    end else begin
      for (int h = 0; h < NUM_HARTS; h++)
      for (int r = 0; r < RESOURCES; r++) begin
        settled[h][r] <= cap[h][r] != cap_q[h][r] ? 0 : (settled[h][r] < SETTLE ? settled[h][r] + 1 : SETTLE);
        used_q[h][r]  <= used[h][r];
        cap_q[h][r]   <= cap[h][r];
      end
    end

  // Count commits of each hart in a cycle
  function automatic int commits(int h);
    int n;
    n = 0;
    for (int s = 0; s < SLOTS; s++) if (trc_valid_i[s] && int'(trc_hart_i[s]) == h) n++;
    return n;
  endfunction

  int at_cap_cycles[NUM_HARTS][RESOURCES];
  int commit_at_cap_cycles[NUM_HARTS];
  int other_above_cycles[NUM_HARTS];

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    for (genvar r = 0; r < RESOURCES; r++) begin : g_resource
      // A hart grows a resource only up to its cap, or by one group from holding none
      a_within_cap :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        settled[h][r] == SETTLE && used[h][r] > used_q[h][r] |->
          int'(used[h][r]) <= effective(int'(cap[h][r]), SIZE[r]) ||
          (used_q[h][r] == 0 && int'(used[h][r]) <= GROUP[r]))
      else
        $error("jc_smt_checker: hart %0d resource %0d grew from %0d to %0d past its cap %0d", h, r,
               used_q[h][r], used[h][r], cap[h][r]);

      c_at_small_cap :
      cover property (@(posedge clk_i) disable iff (!rst_ni)
        effective(int'(cap[h][r]), SIZE[r]) < SIZE[r] / 2 && int'(used[h][r]) >= effective(int'(cap[h][r]), SIZE[r]));
    end

    // Commits of a hart in one cycle stay within its commit cap
    a_commit_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      commits(h) <= effective(int'(cap_commit_i[h*COMMIT_CAP_W+:COMMIT_CAP_W]), COMMIT_SIZE))
    else
      $error("jc_smt_checker: hart %0d committed %0d in one cycle, cap %0d", h, commits(h),
             cap_commit_i[h*COMMIT_CAP_W+:COMMIT_CAP_W]);

    c_commit_at_cap :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      commits(h) == effective(int'(cap_commit_i[h*COMMIT_CAP_W+:COMMIT_CAP_W]), COMMIT_SIZE) &&
      effective(int'(cap_commit_i[h*COMMIT_CAP_W+:COMMIT_CAP_W]), COMMIT_SIZE) < COMMIT_SIZE);
  end

  // A hart in WFI holds no ROB rows, queue entries or LQ entries once its flush has passed,
  // and takes no SQ entry (committed stores may still drain)
  logic [NUM_HARTS-1:0] sleep_q;
  logic [NUM_HARTS-1:0] sleep_qq;
  logic [NUM_HARTS-1:0] mtip_q;
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) begin
      sleep_q  <= '0;
      sleep_qq <= '0;
      mtip_q   <= '0;
    end else begin
      sleep_q  <= sleep_i;
      sleep_qq <= sleep_q;
      mtip_q   <= irq_mtip_i;
    end

  bit sleep_check;
  initial sleep_check = !$test$plusargs("no_wfi_hold_check");

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_sleep
    a_sleep_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sleep_check && sleep_i[h] && sleep_q[h] && sleep_qq[h] |->
        used[h][ROB] == 0 && used[h][IQA] == 0 && used[h][IQB] == 0 && used[h][IQM] == 0 &&
        used[h][IQF] == 0 && used[h][LQ] == 0 && used[h][SQ] <= used_q[h][SQ])
    else
      $error("jc_smt_checker: hart %0d in WFI holds rob %0d iq %0d %0d %0d %0d lq %0d sq %0d (was %0d)", h,
             used[h][ROB], used[h][IQA], used[h][IQB], used[h][IQM], used[h][IQF], used[h][LQ],
             used[h][SQ], used_q[h][SQ]);
  end

  // Longest wait between two commits of a hart outside WFI, bounded by +commit_gap_max
  longint unsigned gap[NUM_HARTS];
  longint unsigned gap_max[NUM_HARTS];
  longint unsigned gap_bound;
  initial if (!$value$plusargs("commit_gap_max=%d", gap_bound)) gap_bound = 0;
  always @(posedge clk_i)
    if (!rst_ni) for (int h = 0; h < NUM_HARTS; h++) gap[h] <= 0;
    else
      for (int h = 0; h < NUM_HARTS; h++)
      if (commits(h) != 0 || sleep_i[h]) gap[h] <= 0;
      else begin
        gap[h] <= gap[h] + 1;
        if (gap[h] + 1 > gap_max[h]) gap_max[h] <= gap[h] + 1;
      end

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_gap
    a_commit_gap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gap_bound == 0 || gap[h] <= gap_bound)
    else $error("jc_smt_checker: hart %0d has not committed for %0d cycles, bound %0d", h, gap[h], gap_bound);
  end

  // Events of the isolation tests
  int both_mtip_rise;
  int wake_other_ra[NUM_HARTS];
  int sleep_cycles[NUM_HARTS];
  int interrupts[NUM_HARTS];
  int flushes[NUM_HARTS];
  int flushes_other_commits[NUM_HARTS];
  always @(posedge clk_i)
    if (rst_ni) begin
      if (flush_valid_i) begin
        flushes[int'(flush_hart_i)] <= flushes[int'(flush_hart_i)] + 1;
        if (NUM_HARTS > 1 && commits(NUM_HARTS - 1 - int'(flush_hart_i)) != 0)
          flushes_other_commits[int'(flush_hart_i)] <= flushes_other_commits[int'(flush_hart_i)] + 1;
      end
      if (NUM_HARTS > 1 && &(irq_mtip_i & ~mtip_q)) both_mtip_rise <= both_mtip_rise + 1;
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (sleep_i[h]) sleep_cycles[h] <= sleep_cycles[h] + 1;
        if (NUM_HARTS > 1 && sleep_q[h] && !sleep_i[h] && ra_active_i[1-h])
          wake_other_ra[h] <= wake_other_ra[h] + 1;
        for (int s = 0; s < SLOTS; s++)
        if (trc_valid_i[s] && int'(trc_hart_i[s]) == h && trc_trap_i[s] && trc_intr_i[s])
          interrupts[h] <= interrupts[h] + 1;
      end
    end

  c_both_mtip_rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni) NUM_HARTS > 1 && &(irq_mtip_i & ~mtip_q));

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_wake
    c_wake_other_in_runahead :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      NUM_HARTS > 1 && sleep_q[h] && !sleep_i[h] && ra_active_i[NUM_HARTS-1-h]);
  end

  // Cycles at a cap below half its structure, reported at the end as evidence of the case
  always @(posedge clk_i)
    if (rst_ni)
      for (int h = 0; h < NUM_HARTS; h++) begin
        for (int r = 0; r < RESOURCES; r++)
        if (effective(int'(cap[h][r]), SIZE[r]) < SIZE[r] / 2 &&
            int'(used[h][r]) >= effective(int'(cap[h][r]), SIZE[r]))
          at_cap_cycles[h][r] <= at_cap_cycles[h][r] + 1;
        if (effective(int'(cap_commit_i[h*COMMIT_CAP_W+:COMMIT_CAP_W]), COMMIT_SIZE) < COMMIT_SIZE &&
            commits(h) == effective(int'(cap_commit_i[h*COMMIT_CAP_W+:COMMIT_CAP_W]), COMMIT_SIZE))
          commit_at_cap_cycles[h] <= commit_at_cap_cycles[h] + 1;
        if (NUM_HARTS > 1 && int'(used[1-h][ROB]) > effective(int'(cap[h][ROB]), SIZE[ROB]))
          other_above_cycles[h] <= other_above_cycles[h] + 1;
      end

  initial begin
    both_mtip_rise = 0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      gap_max[h] = 0;
      wake_other_ra[h] = 0;
      sleep_cycles[h] = 0;
      interrupts[h] = 0;
      flushes[h] = 0;
      flushes_other_commits[h] = 0;
    end
    for (int h = 0; h < NUM_HARTS; h++) begin
      for (int r = 0; r < RESOURCES; r++) at_cap_cycles[h][r] = 0;
      commit_at_cap_cycles[h] = 0;
      other_above_cycles[h] = 0;
    end
  end

  final begin
    $display("jc_smt_checker: cycles in which MTIP of both harts rose %0d", both_mtip_rise);
    for (int h = 0; h < NUM_HARTS; h++)
      $display(
          "jc_smt_checker: hart %0d interrupts %0d, flushes %0d (%0d while the other hart committed), longest commit gap %0d, WFI cycles %0d, wakes from WFI while the other hart ran ahead %0d",
          h, interrupts[h], flushes[h], flushes_other_commits[h], gap_max[h], sleep_cycles[h], wake_other_ra[h]);
    for (int h = 0; h < NUM_HARTS; h++)
      $display(
          "jc_smt_checker: hart %0d cycles at a small cap: rob %0d iqa %0d iqb %0d iqm %0d iqf %0d lq %0d sq %0d commit %0d, other hart above its rob cap %0d",
          h, at_cap_cycles[h][ROB], at_cap_cycles[h][IQA], at_cap_cycles[h][IQB], at_cap_cycles[h][IQM],
          at_cap_cycles[h][IQF], at_cap_cycles[h][LQ], at_cap_cycles[h][SQ], commit_at_cap_cycles[h],
          other_above_cycles[h]);
  end

endmodule

// Snapshot caps of both harts, read from the snapshot counts inside jc_ren
module jc_smt_snap_checker #(
    parameter int NUM_HARTS = 2,
    parameter int USE_W = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_HARTS*USE_W-1:0] cap_snap_i,
    input logic [NUM_HARTS*USE_W-1:0] snap_used_i
);

  // 16 snapshots, and a group takes at most two (jc_ren document, Caps)
  localparam int SIZE = 16;
  localparam int GROUP = 2;
  localparam int SETTLE = 4;

  logic [USE_W-1:0] cap[NUM_HARTS];
  logic [USE_W-1:0] used[NUM_HARTS];
  logic [USE_W-1:0] limit[NUM_HARTS];
  always_comb
    for (int h = 0; h < NUM_HARTS; h++) begin
      cap[h]   = cap_snap_i[h*USE_W+:USE_W];
      used[h]  = snap_used_i[h*USE_W+:USE_W];
      limit[h] = (cap[h] == '0 || cap[h] > USE_W'(SIZE)) ? USE_W'(SIZE) : cap[h];
    end

  // Cycles since the cap last changed; a group admitted under the old cap may still arrive
  logic [2:0] settled[NUM_HARTS];
  logic [USE_W-1:0] used_q[NUM_HARTS];
  logic [USE_W-1:0] cap_q[NUM_HARTS];
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        settled[h] <= '0;
        used_q[h]  <= '0;
        cap_q[h]   <= '0;
      end
    end else begin
      for (int h = 0; h < NUM_HARTS; h++) begin
        settled[h] <= cap[h] != cap_q[h] ? 3'd0 : (settled[h] < 3'(SETTLE) ? settled[h] + 3'd1 : 3'(SETTLE));
        used_q[h]  <= used[h];
        cap_q[h]   <= cap[h];
      end
    end

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    // A hart takes snapshots only up to its cap, or one group's from holding none
    a_snap_within_cap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      settled[h] == 3'(SETTLE) && used[h] > used_q[h] |->
        used[h] <= limit[h] || (used_q[h] == '0 && used[h] <= USE_W'(GROUP)))
    else begin
      jc_sva_pkg::failures++;
      $error("jc_smt_snap_checker: hart %0d snapshots grew from %0d to %0d past its cap %0d", h, used_q[h],
             used[h], cap[h]);
    end

    c_snap_at_cap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) limit[h] < USE_W'(SIZE) && used[h] >= limit[h]);
  end

endmodule
