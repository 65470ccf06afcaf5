// jc_ren register bookkeeping and dispatch checkers

// Conservation, ownership, checkpoint and restores of one register file
module jc_ren_file_checker #(
    parameter int NUM_HARTS = 2,
    parameter int PREG_N = 192,
    parameter int PREG_W = 8,
    parameter int AREG_N = 32,
    parameter int AREG_W = 5,
    parameter int FIRST_AREG = 1,
    parameter int POOL_N = 16,
    parameter int LANES = 4,
    parameter int COMMIT_N = 4,
    parameter int SNAP_N = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [PREG_N-1:0] free_q,
    input logic [NUM_HARTS*PREG_N-1:0] owned_q,
    input logic [NUM_HARTS*PREG_N-1:0] ckpt_hold_q,
    input logic [POOL_N*PREG_W-1:0] pool_ent_q,
    input logic [$clog2(POOL_N)-1:0] pool_head_q,
    input logic [$clog2(POOL_N+1)-1:0] pool_count_q,
    input logic alloc_go,
    input logic [LANES-1:0] alloc_lane,
    input logic [LANES*PREG_W-1:0] alloc_preg,
    input logic [NUM_HARTS*AREG_N*PREG_W-1:0] spec_q,
    input logic [NUM_HARTS*AREG_N*PREG_W-1:0] cmap_q,
    input logic [NUM_HARTS*AREG_N*PREG_W-1:0] ckpt_q,
    input logic [SNAP_N*AREG_N*PREG_W-1:0] snap_q,
    input logic [SNAP_N*PREG_N-1:0] salloc_q,
    input logic rec_valid_i,
    input logic [$clog2(SNAP_N)-1:0] rec_tag_i,
    input logic rec_hart_i,
    input logic [NUM_HARTS-1:0] flush_i,
    input logic [NUM_HARTS-1:0] enter_i,
    input logic [NUM_HARTS-1:0] exit_i,
    input logic [NUM_HARTS-1:0] ra_active_i,
    input logic [COMMIT_N-1:0] cm_valid_i,
    input logic [COMMIT_N-1:0] cm_hart_i,
    input logic [COMMIT_N*AREG_W-1:0] cm_rd_i,
    input logic [COMMIT_N*PREG_W-1:0] cm_preg_i,
    input logic [COMMIT_N*PREG_W-1:0] cm_old_i
);

  localparam int MAP_W = AREG_N * PREG_W;
  localparam logic [PREG_N-1:0] RESERVED = PREG_N'((1 << FIRST_AREG) - 1);

  // Committed maps after this cycle's commits, and the registers they hold
  logic [ NUM_HARTS*MAP_W-1:0] cmap_next;
  logic [NUM_HARTS*PREG_N-1:0] cmap_hold;
  always_comb begin
    cmap_next = cmap_q;
    for (int c = 0; c < COMMIT_N; c++) begin
      if (cm_valid_i[c] && cm_rd_i[c*AREG_W+:AREG_W] >= FIRST_AREG) begin
        cmap_next[cm_hart_i[c]*MAP_W+cm_rd_i[c*AREG_W+:AREG_W]*PREG_W+:PREG_W] = cm_preg_i[c*PREG_W+:PREG_W];
      end
    end
    cmap_hold = '0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      for (int a = FIRST_AREG; a < AREG_N; a++) begin
        cmap_hold[h*PREG_N+cmap_next[h*MAP_W+a*PREG_W+:PREG_W]] = 1'b1;
      end
    end
  end

  // Snapshot being restored
  logic [ MAP_W-1:0] rec_map;
  logic [PREG_N-1:0] rec_vec;
  assign rec_map = snap_q[rec_tag_i*MAP_W+:MAP_W];
  assign rec_vec = salloc_q[rec_tag_i*PREG_N+:PREG_N];

  // Pool contents
  logic [PREG_N-1:0] pooled;
  logic pool_distinct;
  always_comb begin
    pooled = '0;
    pool_distinct = 1'b1;
    for (int i = 0; i < POOL_N; i++) begin
      if (i < pool_count_q) begin
        logic [PREG_W-1:0] ent;
        ent = pool_ent_q[((pool_head_q+i)%POOL_N)*PREG_W+:PREG_W];
        if (pooled[ent]) pool_distinct = 1'b0;
        pooled[ent] = 1'b1;
      end
    end
  end

  // Registers owned by any hart, and by two of them
  logic [PREG_N-1:0] owned_any;
  logic [PREG_N-1:0] owned_twice;
  always_comb begin
    owned_any   = '0;
    owned_twice = '0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      owned_twice |= owned_any & owned_q[h*PREG_N+:PREG_N];
      owned_any |= owned_q[h*PREG_N+:PREG_N];
    end
  end

  // Registers handed out this cycle
  logic [PREG_N-1:0] alloc_vec;
  int alloc_n;
  always_comb begin
    alloc_vec = '0;
    alloc_n   = 0;
    for (int k = 0; k < LANES; k++) begin
      if (alloc_lane[k]) begin
        alloc_vec[alloc_preg[k*PREG_W+:PREG_W]] = 1'b1;
        alloc_n++;
      end
    end
  end

  a_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owned_twice == '0 && ((free_q | pooled) & owned_any) == '0 && (free_q & pooled) == '0)
  else $error("jc_ren_file_checker: a register is owned twice, or free and owned");

  a_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_distinct && pool_count_q <= POOL_N)
  else $error("jc_ren_file_checker: the pool holds a register twice or overflows");

  a_conserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_q | pooled | owned_any) == ~RESERVED)
  else $error("jc_ren_file_checker: a register was lost or a reserved one is in use");

  a_alloc_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_go |-> (alloc_vec & ~pooled) == '0 && $countones(
      alloc_vec
  ) == alloc_n)
  else $error("jc_ren_file_checker: a register handed out twice or not from the pool");

  // Per hart. Values of the previous cycle are kept in registers here rather than with $past,
  // because Verilator mixes up $past operands of different generate iterations
  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    logic [PREG_N-1:0] owned;
    logic [PREG_N-1:0] hold;
    logic [PREG_N-1:0] guard;
    logic [PREG_N-1:0] cm_old;
    logic [PREG_N-1:0] next_hold;
    logic [ MAP_W-1:0] spec;
    logic [ MAP_W-1:0] cmap;
    logic [ MAP_W-1:0] ckpt;
    logic [ MAP_W-1:0] next;
    assign owned = owned_q[h*PREG_N+:PREG_N];
    assign hold = ckpt_hold_q[h*PREG_N+:PREG_N];
    assign guard = ra_active_i[h] ? hold : '0;
    assign next_hold = cmap_hold[h*PREG_N+:PREG_N];
    assign spec = spec_q[h*MAP_W+:MAP_W];
    assign cmap = cmap_q[h*MAP_W+:MAP_W];
    assign ckpt = ckpt_q[h*MAP_W+:MAP_W];
    assign next = cmap_next[h*MAP_W+:MAP_W];
    always_comb begin
      cm_old = '0;
      for (int c = 0; c < COMMIT_N; c++) begin
        if (cm_valid_i[c] && cm_hart_i[c] == h[0]) cm_old[cm_old_i[c*PREG_W+:PREG_W]] = 1'b1;
      end
    end

    logic [ MAP_W-1:0] was_next;
    logic [ MAP_W-1:0] was_ckpt;
    logic [ MAP_W-1:0] was_rec_map;
    logic [PREG_N-1:0] was_next_hold;
    logic [PREG_N-1:0] was_hold;
    logic [PREG_N-1:0] was_keep;
    logic [PREG_N-1:0] was_guard;
    logic [PREG_N-1:0] was_rec_free;
    logic [PREG_N-1:0] was_rec_keep;
    always_ff @(posedge clk_i) begin
      was_next <= next;
      was_ckpt <= ckpt;
      was_rec_map <= rec_map;
      was_next_hold <= next_hold;
      was_hold <= hold;
      was_keep <= owned & hold;
      was_guard <= guard;
      was_rec_free <= rec_vec & ~guard;
      was_rec_keep <= owned & ~rec_vec & ~cm_old;
    end

    // Checkpoint taken from the committed map, kept and never freed during the period
    a_enter :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enter_i[h] && !exit_i[h] |=> ckpt == was_next && hold == was_next_hold)
    else $error("jc_ren_file_checker: hart %0d checkpoint is not its committed map", h);

    a_ckpt_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_active_i[h] && !enter_i[h] |=> ckpt == was_ckpt && hold == was_hold)
    else $error("jc_ren_file_checker: hart %0d checkpoint changed during the period", h);

    a_ckpt_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ra_active_i[h] |=> (was_keep & ~owned) == '0)
    else $error("jc_ren_file_checker: hart %0d freed a register its checkpoint holds", h);

    // Exit restores both maps from the checkpoint and frees every other register
    a_exit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        exit_i[h] |=> spec == was_ckpt && cmap == was_ckpt && (owned & ~hold) == '0)
    else $error("jc_ren_file_checker: hart %0d exit did not restore its checkpoint", h);

    // Flush restores the committed map and keeps only what it (or a checkpoint) holds
    a_flush :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_i[h] |=> spec == was_next && (owned & ~was_next_hold & ~was_guard) == '0)
    else $error("jc_ren_file_checker: hart %0d flush kept a register or the wrong map", h);

    // A whole period seen by these checks
    logic period_open;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) period_open <= 1'b0;
      else if (enter_i[h]) period_open <= 1'b1;
      else if (exit_i[h]) period_open <= 1'b0;
    end

    cp_ren_ra_period :
    cover property (@(posedge clk_i) disable iff (!rst_ni) exit_i[h] && period_open);

    // Mispredict restores the snapshot and frees the recorded registers and no other
    a_recover :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rec_valid_i && rec_hart_i == h[0] && !flush_i[h] && !exit_i[h] |=>
        spec == was_rec_map && (owned & was_rec_free) == '0 && (was_rec_keep & ~owned) == '0)
    else $error("jc_ren_file_checker: hart %0d recovery restored or freed the wrong registers", h);
  end

endmodule

// Unit ports and stage hand-offs
module jc_ren_checker #(
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_HARTS*4-1:0] inq_valid_i,
    input logic [NUM_HARTS*3-1:0] inq_pop_o,
    input logic [NUM_HARTS-1:0] hart_kill,
    input logic ds_rob_alloc_o,
    input logic rob_row_valid_i,
    input logic ds_hart_o,
    input logic [3:0] ds_valid_o,
    input logic [4*16-1:0] ds_mask_o,
    input logic [3:0] ds_br_snap_o,
    input logic [4*4-1:0] ds_br_tag_o,
    input logic [3:0] ds_done_o,
    input logic [3:0] ds_inv_o,
    input logic [3:0] ds_iqa_o,
    input logic [3:0] ds_iqb_o,
    input logic [3:0] ds_iqm_o,
    input logic [3:0] ds_iqf_o,
    input logic [3:0] ds_lq_o,
    input logic [3:0] ds_sq_o,
    input logic [2:0] lq_free_cnt_i,
    input logic [2:0] sq_free_cnt_i,
    input logic brk_valid_i,
    input logic brk_mispredict_i,
    input logic [3:0] brk_tag_i,
    input logic flush_valid_i,
    input logic flush_hart_i,
    input logic [NUM_HARTS-1:0] ra_exit,
    input logic r2_go,
    input logic int_fire,
    input logic fp_fire,
    input logic [1:0] take_valid,
    input logic [2*4-1:0] pick_tag,
    input logic [15:0] snap_live,
    input logic [15:0] snap_hart,
    input logic [16*16-1:0] snap_mask
);

  // Pop one hart, never more than shown, never a hart killed this cycle
  logic [NUM_HARTS-1:0] popping;
  logic pop_over;
  always_comb begin
    pop_over = 1'b0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      popping[h] = inq_pop_o[h*3+:3] != 3'd0;
      if (inq_pop_o[h*3+:3] > 3'($countones(inq_valid_i[h*4+:4]))) pop_over = 1'b1;
    end
  end

  a_pop_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(popping) <= 1 && !pop_over)
  else $error("jc_ren_checker: pop from two harts or beyond the valid entries");

  a_pop_alive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (popping & hart_kill) == '0)
  else $error("jc_ren_checker: pop from a hart killed this cycle");

  // Dispatch a prefix of lanes with a ROB row, each to at most one queue
  logic lanes_ok;
  always_comb begin
    lanes_ok = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (k > 0 && ds_valid_o[k] && !ds_valid_o[k-1]) lanes_ok = 1'b0;
      if (int'(ds_iqa_o[k]) + int'(ds_iqb_o[k]) + int'(ds_iqm_o[k]) + int'(ds_iqf_o[k]) >
          (ds_done_o[k] ? 0 : 1))
        lanes_ok = 1'b0;
      if ((ds_iqa_o[k] || ds_iqb_o[k] || ds_iqm_o[k] || ds_iqf_o[k] || ds_lq_o[k] ||
           ds_sq_o[k] || ds_br_snap_o[k] || ds_done_o[k]) && !ds_valid_o[k])
        lanes_ok = 1'b0;
      if (ds_inv_o[k] && !ds_done_o[k]) lanes_ok = 1'b0;
      if (ds_br_snap_o[k] && ds_mask_o[k*16+ds_br_tag_o[k*4+:4]]) lanes_ok = 1'b0;
    end
  end

  a_dispatch_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ds_valid_o != '0) == ds_rob_alloc_o && (!ds_rob_alloc_o || (rob_row_valid_i && ds_valid_o[0])))
  else $error("jc_ren_checker: dispatch without a ROB row");

  a_dispatch_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lanes_ok)
  else $error("jc_ren_checker: dispatch lanes inconsistent");

  a_lsq_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      ds_lq_o
  ) <= lq_free_cnt_i && $countones(
      ds_sq_o
  ) <= sq_free_cnt_i)
  else $error("jc_ren_checker: LQ or SQ entries taken beyond the offer");

  // Killed groups never dispatch, and resolved bits never leave
  logic killed;
  always_comb begin
    killed = (flush_valid_i && flush_hart_i == ds_hart_o) ||
        (brk_valid_i && brk_mispredict_i && ds_mask_o[brk_tag_i]);
    for (int h = 0; h < NUM_HARTS; h++) if (ra_exit[h] && ds_hart_o == h[0]) killed = 1'b1;
  end

  a_dispatch_alive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ds_rob_alloc_o |-> !killed)
  else $error("jc_ren_checker: a killed group was dispatched");

  a_mask_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ds_rob_alloc_o && brk_valid_i && !brk_mispredict_i |->
      !ds_mask_o[brk_tag_i] && !ds_mask_o[16+brk_tag_i] && !ds_mask_o[32+brk_tag_i] &&
      !ds_mask_o[48+brk_tag_i])
  else $error("jc_ren_checker: a resolved snapshot bit left in a dispatched mask");

  // Both register files allocate exactly when R2 advances
  a_alloc_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int_fire == r2_go && fp_fire == r2_go)
  else $error("jc_ren_checker: register files disagree on the allocation");

  // Take only free snapshot tags, and name only older live snapshots of the hart in masks
  logic snap_ok;
  always_comb begin
    snap_ok = 1'b1;
    for (int t = 0; t < 2; t++) if (take_valid[t] && snap_live[pick_tag[t*4+:4]]) snap_ok = 1'b0;
    if (take_valid[1] && pick_tag[0+:4] == pick_tag[4+:4]) snap_ok = 1'b0;
    for (int s = 0; s < 16; s++) begin
      for (int o = 0; o < 16; o++) begin
        if (snap_live[s] && snap_mask[s*16+o] && (!snap_live[o] || snap_hart[o] != snap_hart[s] ||
                                                  o == s))
          snap_ok = 1'b0;
      end
    end
  end

  a_snapshots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_ok)
  else $error("jc_ren_checker: snapshot tags or masks inconsistent");

endmodule
