// Rename bookkeeping proof harness

module jc_ren_formal #(
    parameter int PREG_N = 8,
    parameter int PREG_W = 3,
    parameter int AREG_N = 3,
    parameter int AREG_W = 2,
    parameter int FIRST_AREG = 1
) (
    input logic clk_i,
    input logic req_i,
    input logic req_hart_i,
    input logic [1:0] req_lane_i,
    input logic [2*AREG_W-1:0] req_rd_i,
    input logic [1:0] req_branch_i,
    input logic brk_valid_i,
    input logic brk_mispredict_i,
    input logic brk_tag_i,
    input logic flush_valid_i,
    input logic flush_hart_i,
    input logic [1:0] cm_valid_i,
    input logic [1:0] cm_hart_i,
    input logic [2*AREG_W-1:0] cm_rd_i,
    input logic [2*PREG_W-1:0] cm_preg_i,
    input logic [2*PREG_W-1:0] cm_old_i,
    input logic [1:0] ra_enter_i,
    input logic [1:0] ra_exit_i
);

  localparam int HARTS = 2;
  localparam int LANES = 2;
  localparam int SNAPS = 2;
  localparam int TAKES = 2;
  localparam int COMMITS = 2;
  localparam int MAP_W = AREG_N * PREG_W;
  localparam int POOL_N = 4;
  localparam int POOL_PTR_W = 2;

  // Reset for the first cycle only
  logic rst_ni = 1'b0;
  always_ff @(posedge clk_i) rst_ni <= 1'b1;

  // Top-level control, as in the rename unit
  logic [HARTS-1:0] ra_active_q;
  logic [HARTS-1:0] flush;
  logic [HARTS-1:0] ra_exit;
  logic [HARTS-1:0] ra_enter;
  logic [HARTS-1:0] hart_stop;
  always_comb begin
    for (int h = 0; h < HARTS; h++) begin
      flush[h] = flush_valid_i && flush_hart_i == h[0];
    end
    ra_exit   = ra_exit_i & ra_active_q;
    ra_enter  = ra_enter_i & ~ra_active_q;
    hart_stop = flush | ra_exit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ra_active_q <= '0;
    else ra_active_q <= (ra_active_q | ra_enter) & ~ra_exit;
  end

  logic [TAKES-1:0] pick_valid;
  logic [TAKES-1:0] pick_tag;
  logic [TAKES-1:0] take_valid;
  logic [SNAPS-1:0] live;
  logic [SNAPS-1:0] snap_hart;
  logic [HARTS*SNAPS-1:0] hart_mask;
  logic [HARTS*6-1:0] used;
  logic [5:0] snap_free;
  logic [SNAPS-1:0] clear;
  logic rec_valid;
  logic rec_hart;

  jc_ren_snap #(
      .NUM_HARTS(HARTS),
      .HART_W(1),
      .SNAP_N(SNAPS),
      .SNAP_W(1),
      .TAKES(TAKES),
      .CNT_W(6)
  ) u_snap (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pick_valid_o(pick_valid),
      .pick_tag_o(pick_tag),
      .take_fire_i(take_valid),
      .take_hart_i(req_hart_i),
      .brk_valid_i(brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .brk_tag_i(brk_tag_i),
      .kill_i(hart_stop),
      .live_o(live),
      .hart_o(snap_hart),
      .hart_mask_o(hart_mask),
      .used_o(used),
      .free_o(snap_free),
      .clear_o(clear),
      .rec_valid_o(rec_valid),
      .rec_hart_o(rec_hart)
  );

  // Commits name an architectural register of the file
  logic [COMMITS-1:0] cm_valid;
  always_comb begin
    for (int c = 0; c < COMMITS; c++)
    cm_valid[c] = cm_valid_i[c] && cm_rd_i[c*AREG_W+:AREG_W] < AREG_N;
  end

  // Group of lanes with a renamed destination, and up to two branch lanes
  logic [1:0] lane;
  logic [1:0] branch_n;
  logic [TAKES-1:0] take_lane;
  always_comb begin
    for (int k = 0; k < LANES; k++)
    lane[k] = req_lane_i[k] && req_rd_i[k*AREG_W+:AREG_W] >= FIRST_AREG &&
        req_rd_i[k*AREG_W+:AREG_W] < AREG_N;
    branch_n = {1'b0, req_branch_i[0]} + {1'b0, req_branch_i[1]};
    take_lane[0] = req_branch_i[0] ? 1'b0 : 1'b1;
    take_lane[1] = 1'b1;
  end

  logic alloc_ready;
  logic alloc_fire;
  logic [LANES*PREG_W-1:0] alloc_preg;
  logic [HARTS*MAP_W-1:0] spec_map;
  logic req_kill;
  logic go;
  always_comb begin
    req_kill = (rec_valid && rec_hart == req_hart_i) || hart_stop[req_hart_i];
    go = rst_ni && req_i && !req_kill && alloc_ready &&
        ({1'b0, branch_n} <= {1'b0, pick_valid[0]} + {1'b0, pick_valid[1]});
    take_valid[0] = go && branch_n != 2'd0;
    take_valid[1] = go && branch_n == 2'd2;
  end

  jc_ren_file #(
      .NUM_HARTS(HARTS),
      .HART_W(1),
      .PREG_N(PREG_N),
      .PREG_W(PREG_W),
      .AREG_N(AREG_N),
      .AREG_W(AREG_W),
      .FIRST_AREG(FIRST_AREG),
      .SNAP_N(SNAPS),
      .SNAP_W(1),
      .LANES(LANES),
      .LANE_W(1),
      .TAKES(TAKES),
      .COMMIT_N(COMMITS),
      .POOL_N(POOL_N),
      .BANKS(2)
  ) u_file (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_i(go),
      .alloc_hart_i(req_hart_i),
      .alloc_lane_i(lane),
      .alloc_rd_i(req_rd_i),
      .alloc_ready_o(alloc_ready),
      .alloc_fire_o(alloc_fire),
      .alloc_preg_o(alloc_preg),
      .take_valid_i(take_valid),
      .take_tag_i(pick_tag),
      .take_lane_i(take_lane),
      .snap_live_i(live),
      .snap_hart_i(snap_hart),
      .rec_valid_i(rec_valid),
      .rec_hart_i(rec_hart),
      .rec_tag_i(brk_tag_i),
      .flush_i(flush & ~ra_exit),
      .enter_i(ra_enter),
      .exit_i(ra_exit),
      .ra_active_i(ra_active_q),
      .cm_valid_i(cm_valid),
      .cm_hart_i(cm_hart_i),
      .cm_rd_i(cm_rd_i),
      .cm_preg_i(cm_preg_i),
      .cm_old_i(cm_old_i),
      .spec_map_o(spec_map)
  );

  // Design state under proof
  logic [PREG_N-1:0] free_q;
  logic [HARTS*PREG_N-1:0] owned_q;
  logic [HARTS*PREG_N-1:0] ckpt_hold_q;
  logic [SNAPS*PREG_N-1:0] salloc_q;
  logic [HARTS*MAP_W-1:0] cmap_q;
  logic [HARTS*MAP_W-1:0] ckpt_q;
  logic [SNAPS*MAP_W-1:0] snap_q;
  logic [POOL_N*PREG_W-1:0] pool_ent;
  logic [POOL_PTR_W-1:0] pool_head;
  logic [POOL_PTR_W:0] pool_count;
  assign free_q = u_file.u_free.free_q;
  assign owned_q = u_file.u_free.owned_q;
  assign ckpt_hold_q = u_file.u_free.ckpt_hold_q;
  assign salloc_q = u_file.u_free.salloc_q;
  assign cmap_q = u_file.u_map.cmap_q;
  assign ckpt_q = u_file.u_map.ckpt_q;
  assign snap_q = u_file.u_map.snap_q;
  assign pool_ent = u_file.u_free.u_pool.ent_q;
  assign pool_head = u_file.u_free.u_pool.head_q;
  assign pool_count = u_file.u_free.u_pool.count_q;

  function automatic logic [PREG_N-1:0] decode(input logic [MAP_W-1:0] map);
    decode = '0;
    for (int a = FIRST_AREG; a < AREG_N; a++) decode[map[a*PREG_W+:PREG_W]] = 1'b1;
  endfunction

  function automatic logic [PREG_N-1:0] onehot(input logic [PREG_W-1:0] preg);
    onehot = '0;
    onehot[preg] = 1'b1;
  endfunction

  function automatic logic [MAP_W-1:0] reset_map(input int hart);
    reset_map = '0;
    for (int a = FIRST_AREG; a < AREG_N; a++)
    reset_map[a*PREG_W+:PREG_W] = PREG_W'(hart * AREG_N + a);
  endfunction

  // Registers in the pool
  logic [PREG_N-1:0] pooled;
  logic pool_distinct;
  always_comb begin
    pooled = '0;
    pool_distinct = 1'b1;
    for (int i = 0; i < POOL_N; i++) begin
      if (i < pool_count) begin
        if (pooled[pool_ent[(POOL_PTR_W'(pool_head+i))*PREG_W+:PREG_W]]) pool_distinct = 1'b0;
        pooled[pool_ent[(POOL_PTR_W'(pool_head+i))*PREG_W+:PREG_W]] = 1'b1;
      end
    end
  end

  localparam logic [PREG_N-1:0] RESERVED = PREG_N'((1 << FIRST_AREG) - 1);

  // Ghost model of the maps, snapshots and allocation records
  logic [HARTS*MAP_W-1:0] g_spec;
  logic [HARTS*MAP_W-1:0] g_cmap;
  logic [HARTS*MAP_W-1:0] g_ckpt;
  logic [SNAPS-1:0] g_live;
  logic [SNAPS-1:0] g_hart;
  logic [SNAPS*SNAPS-1:0] g_older;
  logic [SNAPS*MAP_W-1:0] g_smap;
  logic [SNAPS*PREG_N-1:0] g_rec;

  logic [HARTS*MAP_W-1:0] m_cmap_next;
  logic [MAP_W-1:0] m_group;
  logic [TAKES*MAP_W-1:0] m_take_map;
  logic [TAKES*PREG_N-1:0] m_take_rec;
  logic [PREG_N-1:0] m_alloc;
  logic m_rec;
  logic [HARTS*PREG_N-1:0] m_cm_old;
  always_comb begin
    m_cmap_next = g_cmap;
    m_cm_old = '0;
    for (int c = 0; c < COMMITS; c++) begin
      if (cm_valid[c]) begin
        m_cmap_next[cm_hart_i[c]*MAP_W+cm_rd_i[c*AREG_W+:AREG_W]*PREG_W+:PREG_W] =
            cm_preg_i[c*PREG_W+:PREG_W];
        m_cm_old[cm_hart_i[c]*PREG_N+:PREG_N] |= onehot(cm_old_i[c*PREG_W+:PREG_W]);
      end
    end
    for (int h = 0; h < HARTS; h++) begin
      for (int a = 0; a < FIRST_AREG; a++) m_cmap_next[h*MAP_W+a*PREG_W+:PREG_W] = '0;
    end
    m_group = g_spec[req_hart_i*MAP_W+:MAP_W];
    m_alloc = '0;
    for (int t = 0; t < TAKES; t++) begin
      m_take_map[t*MAP_W+:MAP_W]   = g_spec[req_hart_i*MAP_W+:MAP_W];
      m_take_rec[t*PREG_N+:PREG_N] = '0;
    end
    for (int k = 0; k < LANES; k++) begin
      if (lane[k]) begin
        m_group[req_rd_i[k*AREG_W+:AREG_W]*PREG_W+:PREG_W] = alloc_preg[k*PREG_W+:PREG_W];
        m_alloc |= onehot(alloc_preg[k*PREG_W+:PREG_W]);
        for (int t = 0; t < TAKES; t++) begin
          if (k <= take_lane[t]) begin
            m_take_map[t*MAP_W+req_rd_i[k*AREG_W+:AREG_W]*PREG_W+:PREG_W] =
                alloc_preg[k*PREG_W+:PREG_W];
          end else begin
            m_take_rec[t*PREG_N+:PREG_N] |= onehot(alloc_preg[k*PREG_W+:PREG_W]);
          end
        end
      end
    end
    for (int a = 0; a < FIRST_AREG; a++) begin
      m_group[a*PREG_W+:PREG_W] = '0;
      for (int t = 0; t < TAKES; t++) m_take_map[t*MAP_W+a*PREG_W+:PREG_W] = '0;
    end
    m_rec = brk_valid_i && brk_mispredict_i && g_live[brk_tag_i];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int h = 0; h < HARTS; h++) begin
        g_spec[h*MAP_W+:MAP_W] <= reset_map(h);
        g_cmap[h*MAP_W+:MAP_W] <= reset_map(h);
        g_ckpt[h*MAP_W+:MAP_W] <= reset_map(h);
      end
      g_live <= '0;
    end else begin
      for (int h = 0; h < HARTS; h++) begin
        g_cmap[h*MAP_W+:MAP_W] <= ra_exit[h] ? g_ckpt[h*MAP_W+:MAP_W] : m_cmap_next[h*MAP_W+:MAP_W];
        if (ra_enter[h]) g_ckpt[h*MAP_W+:MAP_W] <= m_cmap_next[h*MAP_W+:MAP_W];
        if (ra_exit[h]) g_spec[h*MAP_W+:MAP_W] <= g_ckpt[h*MAP_W+:MAP_W];
        else if (flush[h]) g_spec[h*MAP_W+:MAP_W] <= m_cmap_next[h*MAP_W+:MAP_W];
        else if (m_rec && g_hart[brk_tag_i] == h[0])
          g_spec[h*MAP_W+:MAP_W] <= g_smap[brk_tag_i*MAP_W+:MAP_W];
        else if (go && req_hart_i == h[0]) g_spec[h*MAP_W+:MAP_W] <= m_group;
      end
      for (int s = 0; s < SNAPS; s++) begin
        if (brk_valid_i && g_live[brk_tag_i] && brk_tag_i == s[0]) g_live[s] <= 1'b0;
        if (m_rec && g_older[s*SNAPS+brk_tag_i]) g_live[s] <= 1'b0;
        if (brk_valid_i && !brk_mispredict_i && g_live[brk_tag_i])
          g_older[s*SNAPS+brk_tag_i] <= 1'b0;
        if (hart_stop[g_hart[s]]) g_live[s] <= 1'b0;
        if (go && g_live[s] && g_hart[s] == req_hart_i)
          g_rec[s*PREG_N+:PREG_N] <= g_rec[s*PREG_N+:PREG_N] | m_alloc;
      end
      for (int t = 0; t < TAKES; t++) begin
        if (take_valid[t]) begin
          g_live[pick_tag[t]] <= 1'b1;
          g_hart[pick_tag[t]] <= req_hart_i;
          g_smap[pick_tag[t]*MAP_W+:MAP_W] <= m_take_map[t*MAP_W+:MAP_W];
          g_rec[pick_tag[t]*PREG_N+:PREG_N] <= m_take_rec[t*PREG_N+:PREG_N];
          for (int s = 0; s < SNAPS; s++) begin
            g_older[pick_tag[t]*SNAPS+s] <= (g_live[s] && g_hart[s] == req_hart_i &&
                !(brk_valid_i && !brk_mispredict_i && brk_tag_i == s[0])) ||
                (t == 1 && pick_tag[0] == s[0]);
          end
        end
      end
    end
  end

  // Past values for the transition properties
  logic [HARTS-1:0] past_active;
  logic [HARTS-1:0] past_exit;
  logic [HARTS-1:0] past_flush;
  logic [HARTS*PREG_N-1:0] past_keep;
  logic past_rec;
  logic past_rec_hart;
  logic [PREG_N-1:0] past_rec_vec;
  logic [PREG_N-1:0] past_rec_keep;
  logic past_valid = 1'b0;
  always_ff @(posedge clk_i) begin
    past_valid <= rst_ni;
    past_active <= ra_active_q;
    past_exit <= ra_exit;
    past_flush <= flush & ~ra_exit;
    past_rec <= m_rec && !hart_stop[g_hart[brk_tag_i]];
    past_rec_hart <= g_hart[brk_tag_i];
    past_rec_vec <= g_rec[brk_tag_i*PREG_N+:PREG_N] &
        ~(ra_active_q[g_hart[brk_tag_i]] ? ckpt_hold_q[g_hart[brk_tag_i]*PREG_N+:PREG_N] : '0);
    past_rec_keep <= owned_q[g_hart[brk_tag_i]*PREG_N+:PREG_N] & ~g_rec[brk_tag_i*PREG_N+:PREG_N] &
        ~m_cm_old[g_hart[brk_tag_i]*PREG_N+:PREG_N];
    for (int h = 0; h < HARTS; h++) begin
      past_keep[h*PREG_N+:PREG_N] <= ra_active_q[h] ? owned_q[h*PREG_N+:PREG_N] &
          ckpt_hold_q[h*PREG_N+:PREG_N] : '0;
    end
  end

  // Properties
  logic [PREG_N-1:0] own0;
  logic [PREG_N-1:0] own1;
  assign own0 = owned_q[0+:PREG_N];
  assign own1 = owned_q[PREG_N+:PREG_N];

  always_comb begin
    if (rst_ni) begin
      // Exclusive ownership, no register free and owned, owned twice or pooled twice
      assert ((own0 & own1) == '0);
      assert (((free_q | pooled) & (own0 | own1)) == '0);
      assert ((free_q & pooled) == '0);
      assert (pool_distinct);
      assert (pool_count <= POOL_N);

      // Conservation, every register other than the reserved ones is free, pooled or owned
      assert ((free_q | pooled | own0 | own1) == ~RESERVED);

      // Snapshots are taken only from free tags
      assert (!take_valid[0] || !g_live[pick_tag[0]]);
      assert (!take_valid[1] || (!g_live[pick_tag[1]] && pick_tag[1] != pick_tag[0]));

      // A register is handed out only from the pool, once
      assert (!alloc_fire || !lane[0] || !lane[1] ||
              alloc_preg[0+:PREG_W] != alloc_preg[PREG_W+:PREG_W]);
      assert (!alloc_fire || (m_alloc & ~pooled) == '0);

      // Maps follow the model, so every recovery, flush and exit restores the right map
      assert (cmap_q == g_cmap);
      assert (spec_map == g_spec);
      for (int h = 0; h < HARTS; h++) begin
        for (int a = 0; a < FIRST_AREG; a++) begin
          assert (g_spec[h*MAP_W+a*PREG_W+:PREG_W] == '0);
          assert (g_cmap[h*MAP_W+a*PREG_W+:PREG_W] == '0);
          assert (g_ckpt[h*MAP_W+a*PREG_W+:PREG_W] == '0);
        end
      end
      assert (u_snap.live_q == g_live);
      for (int s = 0; s < SNAPS; s++) begin
        if (g_live[s]) begin
          assert (u_snap.hart_q[s] == g_hart[s]);
          assert (snap_q[s*MAP_W+:MAP_W] == g_smap[s*MAP_W+:MAP_W]);
          for (int a = 0; a < FIRST_AREG; a++) assert (g_smap[s*MAP_W+a*PREG_W+:PREG_W] == '0);
          assert (salloc_q[s*PREG_N+:PREG_N] == g_rec[s*PREG_N+:PREG_N]);
          for (int o = 0; o < SNAPS; o++) begin
            if (g_live[o]) begin
              assert (u_snap.mask_q[s*SNAPS+o] == g_older[s*SNAPS+o]);
            end else begin
              assert (!u_snap.mask_q[s*SNAPS+o] && !g_older[s*SNAPS+o]);
            end
            if (g_older[s*SNAPS+o]) begin
              assert (g_hart[o] == g_hart[s]);
            end
          end
          assert (!u_snap.mask_q[s*SNAPS+s]);
        end
      end

      // Checkpoint held while the hart runs ahead, and what its hold vector decodes
      for (int h = 0; h < HARTS; h++) begin
        if (ra_active_q[h]) begin
          assert (ckpt_q[h*MAP_W+:MAP_W] == g_ckpt[h*MAP_W+:MAP_W]);
          assert (ckpt_hold_q[h*PREG_N+:PREG_N] == decode(g_ckpt[h*MAP_W+:MAP_W]));
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && past_valid) begin
      for (int h = 0; h < HARTS; h++) begin
        // No register the checkpoint holds is freed during the period
        assert ((past_keep[h*PREG_N+:PREG_N] & ~owned_q[h*PREG_N+:PREG_N]) == '0);

        // Exit leaves both maps at the checkpoint, and the hart keeps only what it holds
        if (past_exit[h]) begin
          assert (spec_map[h*MAP_W+:MAP_W] == g_ckpt[h*MAP_W+:MAP_W]);
          assert (cmap_q[h*MAP_W+:MAP_W] == g_ckpt[h*MAP_W+:MAP_W]);
          assert ((owned_q[h*PREG_N+:PREG_N] & ~decode(g_ckpt[h*MAP_W+:MAP_W])) == '0);
        end

        // Flush leaves the hart only what its committed map (and a checkpoint) holds
        if (past_flush[h]) begin
          assert (spec_map[h*MAP_W+:MAP_W] == g_cmap[h*MAP_W+:MAP_W]);
          assert ((owned_q[h*PREG_N+:PREG_N] & ~decode(
              g_cmap[h*MAP_W+:MAP_W]
          ) & ~(past_active[h] ? decode(
              g_ckpt[h*MAP_W+:MAP_W]
          ) : '0)) == '0);
        end
      end

      // Mispredict frees the registers recorded after the branch, and no other
      if (past_rec) begin
        assert ((owned_q[past_rec_hart*PREG_N+:PREG_N] & past_rec_vec) == '0);
        assert ((past_rec_keep & ~owned_q[past_rec_hart*PREG_N+:PREG_N]) == '0);
      end
    end
  end

endmodule
