// jc_bp reference model

package jc_bp_tb_pkg;

  // Geometry and rules from the unit specification
  localparam int POS_N = 8;
  localparam int TAGE_N = 4;
  localparam int TAGE_ROWS = 512;
  localparam int BIM_BLOCKS = 512;
  localparam int BTB_SETS = 256;
  localparam int BTB_WAYS = 4;
  localparam int FILTER_N = 4;
  localparam int RAS_N = 16;
  localparam int BPQ_N = 64;
  localparam int INIT_CYCLES = 512;
  localparam int STALL_COUNT = 56;

  localparam int KIND_COND = 0;
  localparam int KIND_JUMP = 1;
  localparam int KIND_CALL = 2;
  localparam int KIND_RET = 3;

  typedef logic [40:0] pc_t;
  typedef logic [36:0] blk_t;
  typedef logic [63:0] hist_t;

  typedef struct packed {
    bit v;
    bit [9:0] tag;
    bit [2:0] pos;
    bit [2:0] ctr;
    bit [1:0] u;
  } te_t;

  typedef struct packed {
    bit v;
    bit [11:0] tag;
    bit [2:0] pos;
    bit [1:0] kind;
    pc_t tgt;
  } be_t;

  // What one lookup read
  typedef struct {
    bit ok;
    int hart;
    blk_t blk;
    bit [2:0] off;
    be_t ways[BTB_WAYS];
    te_t rows[TAGE_N][2];
    bit [8:0] idx[TAGE_N];
    bit [9:0] tag[TAGE_N];
    bit [1:0] brow[4][POS_N];
  } look_t;

  typedef struct {
    hist_t hist;
    pc_t top;
    int ptr;
    blk_t blk;
  } rrec_t;

  // Inputs of one cycle
  typedef struct {
    bit f1_valid;
    int f1_hart;
    pc_t f1_pc;
    bit f3_valid;
    bit [7:0] pd_cond;
    bit [7:0] pd_jump;
    bit [7:0] pd_call;
    bit [7:0] pd_ret;
    bit ex_valid;
    int ex_hart;
    int ex_bpq;
    bit brk_valid;
    bit brk_mispredict;
    bit flush_valid;
    int flush_hart;
    int rs_hart;
    int rs_bpq;
    bit rs_taken;
    int rs_kind;
    bit cm_valid;
    int cm_hart;
    int cm_bpq;
    bit cm_taken;
    pc_t cm_target;
    int cm_kind;
    bit cm_train;
    bit ra_checkpoint[2];
    bit ra_restore[2];
  } in_t;

  // Outputs of one cycle
  typedef struct {
    bit  f2_taken;
    pc_t f2_target;
    bit  f3_active;
    bit  f3_taken;
    int  f3_pos;
    pc_t f3_npc;
    bit  f3_redirect;
    bit  f3_stall;
    int  f3_bpq;
    bit  f3_fire;
    int  f3_cnt;
  } out_t;

  // Small deterministic generator, the same sequence on every simulator
  class prng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[47:16];
    endfunction

    // Uniform in [0, n)
    function int below(int n);
      return int'(next() % n);
    endfunction

    // True with probability num/den
    function bit chance(int num, int den);
      return below(den) < num;
    endfunction
  endclass

  function automatic bit [8:0] fold9(hist_t h, int len);
    bit [8:0] r = 0;
    for (int i = 0; i < len; i++) r[i%9] ^= h[i];
    return r;
  endfunction

  function automatic bit [9:0] fold10(hist_t h, int len);
    bit [9:0] r = 0;
    for (int i = 0; i < len; i++) r[i%10] ^= h[i];
    return r;
  endfunction

  function automatic int hist_len(int t);
    case (t)
      0: return 8;
      1: return 16;
      2: return 32;
      default: return 64;
    endcase
  endfunction

  function automatic bit [11:0] btb_tag(blk_t b);
    return b[19:8] ^ b[31:20] ^ {7'b0, b[36:32]};
  endfunction

  function automatic hist_t shift_hist(hist_t h, int n, bit b);
    hist_t r = h << n;
    r[0] = r[0] | b;
    return r;
  endfunction

  // Reference model of the predictor, one call of eval and update per cycle
  class jc_bp_ref;
    int nh;

    // Tables
    be_t btb[BTB_SETS][BTB_WAYS];
    te_t tg[TAGE_N][TAGE_ROWS][2];
    bit [1:0] bim[BIM_BLOCKS][POS_N];

    // Last training write of each table
    bit lw_ok[TAGE_N];
    bit [8:0] lw_idx[TAGE_N];
    te_t lw_row[TAGE_N][2];
    bit lw_bok;
    bit [6:0] lw_bidx;
    bit [1:0] lw_brow[4][POS_N];

    // Writes waiting for the next edge
    bit pw_t[TAGE_N];
    bit pw_b;
    bit pw_btb;
    bit [7:0] pw_set;
    int pw_way;
    be_t pw_entry;

    // Recent target buffer allocations, newest first, and the round-robin way
    bit f_v[FILTER_N];
    bit [7:0] f_set[FILTER_N];
    bit [11:0] f_tag[FILTER_N];
    bit [2:0] f_pos[FILTER_N];
    int f_way[FILTER_N];
    int rr;

    int edges;

    // Event counts for the coverage report
    int n_alloc;
    int n_age;
    int n_btb_alloc;
    int n_btb_filter;
    int n_bypass;

    // Per-hart state
    hist_t h_spec[2];
    hist_t h_prev1[2];
    hist_t h_prev2[2];
    hist_t h_comm[2];
    hist_t h_ckpt[2];
    pc_t r_spec[2][RAS_N];
    pc_t r_comm[2][RAS_N];
    pc_t r_ckpt[2][RAS_N];
    int rp_spec[2];
    int rp_comm[2];
    int rp_ckpt[2];
    bit flush_pend[2];
    int head[2];
    int tail[2];
    int q_rank[2][BPQ_N];
    int q_pos[2][BPQ_N];
    int q_ncond[2][BPQ_N];
    rrec_t rrec[2][BPQ_N];
    look_t trec[2][BPQ_N];

    // Pipeline, with the blocks still on their way to delivery
    bit live2;
    bit live3;
    bit f2_v;
    look_t f2;
    bit f3_v;
    look_t f3;
    bit f3_f2_taken;
    pc_t f3_f2_tgt;
    rrec_t ex_rec;
    bit f4_v;
    int f4_hart;
    int f4_base;
    int f4_cnt;
    int f4_rank[POS_N];
    int f4_pos[POS_N];
    int f4_ncond[POS_N];
    rrec_t f4_rrec;
    look_t f4_trec;
    bit c1_v;
    int c1_hart;
    int c1_pos;
    bit c1_taken;
    pc_t c1_tgt;
    int c1_kind;
    bit c1_train;
    bit c1_cancel;
    look_t c1_rec;

    // Results of the last eval, used by update
    out_t last;
    hist_t f3_hist_before;
    pc_t f3_top_before;
    int f3_ptr_before;
    int f3_ncond;
    bit f3_hbit;
    bit f3_push;
    bit f3_pop;
    pc_t f3_push_value;
    int f3_rank_pos[POS_N];
    int f3_rank_ncond[POS_N];

    function new(int harts);
      nh = harts;
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < BTB_SETS; s++) for (int w = 0; w < BTB_WAYS; w++) btb[s][w] = '0;
      for (int t = 0; t < TAGE_N; t++)
      for (int r = 0; r < TAGE_ROWS; r++) begin
        tg[t][r][0] = '0;
        tg[t][r][1] = '0;
      end
      for (int b = 0; b < BIM_BLOCKS; b++) for (int p = 0; p < POS_N; p++) bim[b][p] = 2'b01;
      for (int t = 0; t < TAGE_N; t++) begin
        lw_ok[t] = 0;
        pw_t[t]  = 0;
      end
      lw_bok = 0;
      pw_b   = 0;
      pw_btb = 0;
      for (int i = 0; i < FILTER_N; i++) f_v[i] = 0;
      rr = 0;
      edges = 0;
      for (int h = 0; h < 2; h++) begin
        h_spec[h]  = 0;
        h_prev1[h] = 0;
        h_prev2[h] = 0;
        h_comm[h]  = 0;
        h_ckpt[h]  = 0;
        for (int i = 0; i < RAS_N; i++) begin
          r_spec[h][i] = 0;
          r_comm[h][i] = 0;
          r_ckpt[h][i] = 0;
        end
        rp_spec[h] = 0;
        rp_comm[h] = 0;
        rp_ckpt[h] = 0;
        flush_pend[h] = 0;
        head[h] = 0;
        tail[h] = 0;
      end
      live2 = 0;
      live3 = 0;
      f2_v  = 0;
      f3_v  = 0;
      f4_v  = 0;
      c1_v  = 0;
    endfunction

    function int count(int h);
      return (tail[h] - head[h] + 128) % 128;
    endfunction

    function bit init_busy();
      return edges < INIT_CYCLES;
    endfunction

    // Read the tables for a fetch block
    function look_t lookup(int hart, pc_t pc);
      look_t l;
      int lag = ((live2 && f2.hart == hart) ? 1 : 0) + ((live3 && f3.hart == hart) ? 1 : 0);
      hist_t h = (lag == 2) ? h_spec[hart] : ((lag == 1) ? h_prev1[hart] : h_prev2[hart]);
      l.ok   = !init_busy();
      l.hart = hart;
      l.blk  = pc[40:4];
      l.off  = pc[3:1];
      for (int w = 0; w < BTB_WAYS; w++) l.ways[w] = l.ok ? btb[l.blk[7:0]][w] : '0;
      for (int t = 0; t < TAGE_N; t++) begin
        bit [8:0] f9 = fold9(h, hist_len(t));
        l.idx[t] = l.blk[8:0] ^ l.blk[17:9] ^ f9;
        l.tag[t] = l.blk[18:9] ^ fold10(h, hist_len(t)) ^ {f9, 1'b0};
        l.rows[t][0] = l.ok ? tg[t][l.idx[t]][0] : '0;
        l.rows[t][1] = l.ok ? tg[t][l.idx[t]][1] : '0;
      end
      for (int s = 0; s < 4; s++)
      for (int p = 0; p < POS_N; p++) l.brow[s][p] = l.ok ? bim[{l.blk[8:2], 2'(s)}][p] : 2'b01;
      return l;
    endfunction

    function bit btb_hit(look_t l, int w);
      return l.ways[w].v && (l.ways[w].tag == btb_tag(l.blk));
    endfunction

    // Tagged selection: provider table (1..4, 0 for none), its way, and the predictions
    function void select(input te_t rows[TAGE_N][2], input bit [9:0] tags[TAGE_N], input int pos,
                         input bit base_taken, output int prov, output int way[TAGE_N],
                         output bit pred, output bit prov_pred, output bit alt_pred);
      int alt = 0;
      bit hit[TAGE_N];
      prov = 0;
      for (int t = 0; t < TAGE_N; t++) begin
        hit[t] = 0;
        way[t] = 0;
        for (int w = 1; w >= 0; w--) begin
          if (rows[t][w].v && rows[t][w].tag == tags[t] && rows[t][w].pos == pos) begin
            hit[t] = 1;
            way[t] = w;
          end
        end
      end
      for (int t = 0; t < TAGE_N; t++) begin
        if (hit[t]) begin
          alt  = prov;
          prov = t + 1;
        end
      end
      alt_pred = (alt == 0) ? base_taken : rows[alt-1][way[alt-1]].ctr[2];
      if (prov == 0) begin
        prov_pred = base_taken;
        pred = base_taken;
      end else begin
        te_t e = rows[prov-1][way[prov-1]];
        prov_pred = e.ctr[2];
        if ((e.ctr == 3 || e.ctr == 4) && e.u == 0) pred = alt_pred;
        else pred = prov_pred;
      end
    endfunction

    function bit tage_pred(look_t l, int pos);
      int prov;
      int way  [TAGE_N];
      bit pred;
      bit pp;
      bit ap;
      select(l.rows, l.tag, pos, l.brow[l.blk[1:0]][pos][1], prov, way, pred, pp, ap);
      return pred;
    endfunction

    // Outputs for this cycle's inputs
    function out_t eval(in_t in);
      out_t o;
      o = '{default: 0};

      // F2
      if (f2_v) begin
        int best_pos = 99;
        for (int w = 0; w < BTB_WAYS; w++) begin
          be_t e = f2.ways[w];
          if (btb_hit(
                  f2, w
              ) && e.pos >= f2.off && (e.kind != KIND_COND || f2.brow[f2.blk[1:0]][e.pos][1]) &&
                  e.pos < best_pos) begin
            best_pos = e.pos;
            o.f2_taken = 1;
            o.f2_target = (e.kind == KIND_RET) ? r_spec[f2.hart][rp_spec[f2.hart]] : e.tgt;
          end
        end
      end

      // F3, with the hart state before the block's own update
      if (f3_v) begin
        bit [7:0] call = in.pd_call;
        bit [7:0] ret = in.pd_ret & ~in.pd_call;
        bit [7:0] jump = in.pd_jump & ~in.pd_call & ~in.pd_ret;
        bit [7:0] cond = in.pd_cond & ~in.pd_call & ~in.pd_ret & ~in.pd_jump;
        bit known[POS_N];
        pc_t tgt[POS_N];
        int first = -1;
        pc_t seq = {f3.blk + 37'd1, 4'b0};
        pc_t f2npc = f3_f2_taken ? f3_f2_tgt : seq;
        int h = f3.hart;
        f3_hist_before = h_spec[h];
        f3_top_before  = r_spec[h][rp_spec[h]];
        f3_ptr_before  = rp_spec[h];
        for (int q = 0; q < POS_N; q++) begin
          known[q] = 0;
          tgt[q]   = 0;
          for (int w = BTB_WAYS - 1; w >= 0; w--) begin
            if (btb_hit(f3, w) && f3.ways[w].pos == q) begin
              known[q] = 1;
              tgt[q]   = f3.ways[w].tgt;
            end
          end
        end
        for (int q = POS_N - 1; q >= 0; q--) begin
          if (q >= f3.off && (ret[q] || ((jump[q] || call[q]) && known[q]) ||
                              (cond[q] && known[q] && tage_pred(
                  f3, q
              ))))
            first = q;
        end
        o.f3_active = 1;
        o.f3_taken = (first >= 0);
        o.f3_pos = o.f3_taken ? first : 7;
        o.f3_npc = !o.f3_taken ? seq : (ret[first] ? r_spec[h][rp_spec[h]] : tgt[first]);
        o.f3_redirect = (o.f3_npc != f2npc);
        o.f3_stall = count(h) > STALL_COUNT;
        o.f3_bpq = tail[h] % BPQ_N;
        o.f3_fire = in.f3_valid && !o.f3_stall &&
            !(in.brk_valid && in.brk_mispredict && in.rs_hart == h) &&
            !(in.flush_valid && in.flush_hart == h);
        f3_ncond = 0;
        o.f3_cnt = 0;
        for (int q = 0; q < POS_N; q++) begin
          if (q >= f3.off && q <= o.f3_pos && (call[q] || ret[q] || jump[q] || cond[q])) begin
            f3_rank_pos[o.f3_cnt]   = q;
            f3_rank_ncond[o.f3_cnt] = f3_ncond;
            o.f3_cnt++;
            if (cond[q]) f3_ncond++;
          end
        end
        f3_hbit = o.f3_taken && cond[first];
        f3_push = o.f3_taken && call[first];
        f3_pop = o.f3_taken && ret[first];
        f3_push_value = {f3.blk, 3'(o.f3_pos), 1'b0} + 41'd2;
      end
      last = o;
      return o;
    endfunction

    // Target buffer training
    function void train_btb(look_t rec, int pos, int kind, pc_t target);
      bit [7:0] set = rec.blk[7:0];
      bit [11:0] tag = btb_tag(rec.blk);
      int way = -1;
      bit alloc = 0;
      bit use_rr = 0;
      bit keep[FILTER_N];
      for (int w = 0; w < BTB_WAYS && way < 0; w++)
      if (btb_hit(rec, w) && rec.ways[w].pos == pos) way = w;
      if (way < 0) begin
        for (int i = 0; i < FILTER_N && way < 0; i++)
        if (f_v[i] && f_set[i] == set && f_tag[i] == tag && f_pos[i] == pos) way = f_way[i];
        if (way >= 0) n_btb_filter++;
        if (way < 0) begin
          alloc = 1;
          for (int w = 0; w < BTB_WAYS && way < 0; w++) if (!rec.ways[w].v) way = w;
          if (way < 0) begin
            way = rr;
            use_rr = 1;
          end
        end
      end
      pw_btb   = 1;
      pw_set   = set;
      pw_way   = way;
      pw_entry = '{v: 1, tag: tag, pos: pos, kind: kind, tgt: target};
      for (int i = 0; i < FILTER_N; i++)
      keep[i] = f_v[i] && !(f_set[i] == set && f_way[i] == way && (f_tag[i] != tag || f_pos[i] != pos));
      if (alloc) begin
        n_btb_alloc++;
        for (int i = FILTER_N - 1; i > 0; i--) begin
          f_v[i]   = keep[i-1];
          f_set[i] = f_set[i-1];
          f_tag[i] = f_tag[i-1];
          f_pos[i] = f_pos[i-1];
          f_way[i] = f_way[i-1];
        end
        f_v[0]   = 1;
        f_set[0] = set;
        f_tag[0] = tag;
        f_pos[0] = pos;
        f_way[0] = way;
      end else begin
        for (int i = 0; i < FILTER_N; i++) f_v[i] = keep[i];
      end
      if (use_rr) rr = (rr + 1) % BTB_WAYS;
    endfunction

    // Direction training of a conditional branch
    function void train_dir(look_t rec, int pos, bit taken);
      te_t view[TAGE_N][2];
      te_t nrow[TAGE_N][2];
      bit [1:0] bview[4][POS_N];
      bit [1:0] bnew[4][POS_N];
      bit [1:0] bctr;
      int prov;
      int way[TAGE_N];
      bit pred;
      bit pp;
      bit ap;
      bit done = 0;
      bit free_t[TAGE_N];
      bit [6:0] brow_idx = rec.blk[8:2];
      int slot = rec.blk[1:0];

      for (int t = 0; t < TAGE_N; t++) begin
        if (lw_ok[t] && lw_idx[t] == rec.idx[t]) n_bypass++;
        for (int w = 0; w < 2; w++)
        view[t][w] = (lw_ok[t] && lw_idx[t] == rec.idx[t]) ? lw_row[t][w] : rec.rows[t][w];
      end
      for (int s = 0; s < 4; s++)
      for (int p = 0; p < POS_N; p++)
      bview[s][p] = (lw_bok && lw_bidx == brow_idx) ? lw_brow[s][p] : rec.brow[s][p];
      bctr = bview[slot][pos];
      select(view, rec.tag, pos, bctr[1], prov, way, pred, pp, ap);
      nrow = view;

      // Provider counter, and usefulness when provider and alternate disagree
      if (prov != 0) begin
        te_t e = view[prov-1][way[prov-1]];
        if (taken && e.ctr != 7) e.ctr++;
        if (!taken && e.ctr != 0) e.ctr--;
        if (pp != ap) begin
          if (pp == taken && e.u != 3) e.u++;
          if (pp != taken && e.u != 0) e.u--;
        end
        nrow[prov-1][way[prov-1]] = e;
      end

      // Allocation after a wrong tagged prediction
      if (pred != taken && prov < TAGE_N) begin
        for (int t = prov; t < TAGE_N; t++) begin
          free_t[t] = !view[t][0].v || view[t][0].u == 0 || !view[t][1].v || view[t][1].u == 0;
          if (free_t[t] && !done) begin
            te_t ne = '{v: 1, tag: rec.tag[t], pos: pos, ctr: taken ? 3'd4 : 3'd3, u: 0};
            int  w;
            if (!view[t][0].v) w = 0;
            else if (!view[t][1].v) w = 1;
            else if (view[t][0].u == 0) w = 0;
            else w = 1;
            nrow[t][w] = ne;
            done = 1;
            n_alloc++;
          end
        end
        if (!done) begin
          n_age++;
          for (int t = prov; t < TAGE_N; t++)
          for (int w = 0; w < 2; w++) if (nrow[t][w].u != 0) nrow[t][w].u--;
        end
      end

      // Bimodal counter
      bnew = bview;
      if (taken && bctr != 3) bnew[slot][pos] = bctr + 1;
      if (!taken && bctr != 0) bnew[slot][pos] = bctr - 1;

      // Record changed rows as the last writes
      for (int t = 0; t < TAGE_N; t++) begin
        if (nrow[t][0] != view[t][0] || nrow[t][1] != view[t][1]) begin
          pw_t[t]   = 1;
          lw_ok[t]  = 1;
          lw_idx[t] = rec.idx[t];
          lw_row[t] = nrow[t];
        end
      end
      if (bnew != bview) begin
        pw_b = 1;
        lw_bok = 1;
        lw_bidx = brow_idx;
        lw_brow = bnew;
      end
    endfunction

    // State change at the clock edge that ends the cycle of these inputs
    function void update(in_t in);
      out_t o = last;
      look_t new_f2;
      look_t c0_rec;
      int c0_pos;
      bit old_pw_t[TAGE_N];
      bit old_pw_b;
      bit old_pw_btb;
      bit [8:0] old_idx[TAGE_N];
      te_t old_row[TAGE_N][2];
      bit [6:0] old_bidx;
      bit [1:0] old_brow[4][POS_N];
      bit [7:0] old_set;
      int old_way;
      be_t old_entry;
      bit busy = init_busy();
      rrec_t ex_next = ex_rec;

      // Reads at this edge see the tables before its writes
      if (in.f1_valid) new_f2 = lookup(in.f1_hart, in.f1_pc);
      if (in.cm_valid) begin
        int b = (in.cm_bpq - q_rank[in.cm_hart][in.cm_bpq] + BPQ_N) % BPQ_N;
        c0_rec = trec[in.cm_hart][b];
        c0_pos = q_pos[in.cm_hart][in.cm_bpq];
      end
      if (in.ex_valid) begin
        int b = (in.ex_bpq - q_rank[in.ex_hart][in.ex_bpq] + BPQ_N) % BPQ_N;
        ex_next = rrec[in.ex_hart][b];
      end

      // Writes decided one cycle ago land at this edge
      old_pw_t = pw_t;
      old_pw_b = pw_b;
      old_pw_btb = pw_btb;
      old_idx = lw_idx;
      old_row = lw_row;
      old_bidx = lw_bidx;
      old_brow = lw_brow;
      old_set = pw_set;
      old_way = pw_way;
      old_entry = pw_entry;
      for (int t = 0; t < TAGE_N; t++) pw_t[t] = 0;
      pw_b   = 0;
      pw_btb = 0;

      // Commit stage: table training
      if (c1_v && c1_train && c1_rec.ok && !busy) begin
        if (c1_taken) train_btb(c1_rec, c1_pos, c1_kind, c1_tgt);
        if (c1_kind == KIND_COND) train_dir(c1_rec, c1_pos, c1_taken);
      end

      for (int t = 0; t < TAGE_N; t++) if (old_pw_t[t]) tg[t][old_idx[t]] = old_row[t];
      if (old_pw_b) for (int s = 0; s < 4; s++) bim[{old_bidx, 2'(s)}] = old_brow[s];
      if (old_pw_btb) btb[old_set][old_way] = old_entry;

      // Per-hart state
      for (int h = 0; h < nh; h++) begin
        bit mis = in.brk_valid && in.brk_mispredict && in.rs_hart == h;
        bit flush = in.flush_valid && in.flush_hart == h;
        bit cm = in.cm_valid && in.cm_hart == h;
        bit c1 = c1_v && !c1_cancel && c1_hart == h;
        bit fire = f3_v && o.f3_fire && f3.hart == h;
        hist_t comm_next = (cm && in.cm_kind == KIND_COND) ? {h_comm[h][62:0], in.cm_taken} : h_comm[h];
        pc_t rc_next[RAS_N] = r_comm[h];
        int rpc_next = rp_comm[h];
        int head_next = (head[h] + (cm ? 1 : 0)) % 128;

        // History, and the two before it for lookups
        if (in.ra_restore[h]) begin
          h_spec[h]  = h_ckpt[h];
          h_prev1[h] = h_ckpt[h];
          h_prev2[h] = h_ckpt[h];
        end else if (flush) begin
          h_spec[h]  = comm_next;
          h_prev1[h] = comm_next;
          h_prev2[h] = comm_next;
        end else if (mis) begin
          bit cond = (in.rs_kind == KIND_COND);
          h_spec[h] =
              shift_hist(ex_rec.hist, q_ncond[h][in.rs_bpq] + (cond ? 1 : 0), cond && in.rs_taken);
          h_prev1[h] = h_spec[h];
          h_prev2[h] = h_spec[h];
        end else if (fire) begin
          h_prev2[h] = h_prev1[h];
          h_prev1[h] = h_spec[h];
          h_spec[h]  = shift_hist(h_spec[h], f3_ncond, f3_hbit);
        end
        if (in.ra_checkpoint[h]) h_ckpt[h] = h_comm[h];
        h_comm[h] = in.ra_restore[h] ? h_ckpt[h] : comm_next;

        // Return stacks
        if (c1 && c1_kind == KIND_CALL) begin
          rpc_next = (rpc_next + 1) % RAS_N;
          rc_next[rpc_next] = {c1_rec.blk, 3'(c1_pos), 1'b0} + 41'd2;
        end
        if (c1 && c1_kind == KIND_RET) rpc_next = (rpc_next + RAS_N - 1) % RAS_N;
        if (in.ra_restore[h]) begin
          r_spec[h]  = r_ckpt[h];
          rp_spec[h] = rp_ckpt[h];
        end else if (flush_pend[h]) begin
          r_spec[h]  = rc_next;
          rp_spec[h] = rpc_next;
        end else if (mis) begin
          rp_spec[h] = ex_rec.ptr;
          r_spec[h][ex_rec.ptr] = ex_rec.top;
          if (in.rs_kind == KIND_CALL) begin
            rp_spec[h] = (rp_spec[h] + 1) % RAS_N;
            r_spec[h][rp_spec[h]] = {ex_rec.blk, 3'(q_pos[h][in.rs_bpq]), 1'b0} + 41'd2;
          end
          if (in.rs_kind == KIND_RET) rp_spec[h] = (rp_spec[h] + RAS_N - 1) % RAS_N;
        end else if (fire) begin
          if (f3_push) begin
            rp_spec[h] = (rp_spec[h] + 1) % RAS_N;
            r_spec[h][rp_spec[h]] = f3_push_value;
          end
          if (f3_pop) rp_spec[h] = (rp_spec[h] + RAS_N - 1) % RAS_N;
        end
        if (in.ra_checkpoint[h]) begin
          r_ckpt[h]  = rc_next;
          rp_ckpt[h] = rpc_next;
        end
        if (in.ra_restore[h]) begin
          r_comm[h]  = r_ckpt[h];
          rp_comm[h] = rp_ckpt[h];
        end else begin
          r_comm[h]  = rc_next;
          rp_comm[h] = rpc_next;
        end
        flush_pend[h] = flush;

        // Queue pointers
        if (flush) tail[h] = head_next;
        else if (mis) tail[h] = (head[h] + ((in.rs_bpq - head[h] + 2 * BPQ_N) % BPQ_N) + 1) % 128;
        else if (fire) tail[h] = (tail[h] + o.f3_cnt) % 128;
        head[h] = head_next;
      end

      // Queue records written one cycle after allocation
      if (f4_v) begin
        rrec[f4_hart][f4_base] = f4_rrec;
        trec[f4_hart][f4_base] = f4_trec;
        for (int k = 0; k < f4_cnt; k++) begin
          int e = (f4_base + k) % BPQ_N;
          q_rank[f4_hart][e]  = k;
          q_pos[f4_hart][e]   = f4_pos[k];
          q_ncond[f4_hart][e] = f4_ncond[k];
        end
      end
      f4_v = f3_v && o.f3_fire && o.f3_cnt != 0;
      if (f3_v && o.f3_fire) begin
        int h = f3.hart;
        f4_hart  = h;
        f4_base  = o.f3_bpq;
        f4_cnt   = o.f3_cnt;
        f4_pos   = f3_rank_pos;
        f4_ncond = f3_rank_ncond;
        f4_trec  = f3;
        f4_rrec  = '{hist: f3_hist_before, top: f3_top_before, ptr: f3_ptr_before, blk: f3.blk};
      end

      // Blocks still on their way to delivery
      begin
        bit drop3 = live3 && (!o.f3_fire || o.f3_redirect);
        bit drop2 = live2 && o.f2_taken;
        bit kill1 = (in.brk_valid && in.brk_mispredict && in.rs_hart == in.f1_hart) ||
            (in.flush_valid && in.flush_hart == in.f1_hart);
        bit kill2 = (in.brk_valid && in.brk_mispredict && in.rs_hart == f2.hart) ||
            (in.flush_valid && in.flush_hart == f2.hart);
        bit n2 = in.f1_valid && !kill1 && !(drop3 && f3.hart == in.f1_hart) && !(drop2 && f2.hart == in.f1_hart);
        bit n3 = live2 && !kill2 && !(drop3 && f3.hart == f2.hart);
        live2 = n2;
        live3 = n3;
      end

      // Pipeline
      ex_rec = ex_next;
      c1_v   = in.cm_valid;
      if (in.cm_valid) begin
        c1_hart = in.cm_hart;
        c1_pos = c0_pos;
        c1_taken = in.cm_taken;
        c1_tgt = in.cm_target;
        c1_kind = in.cm_kind;
        c1_train = in.cm_train;
        c1_cancel = in.ra_restore[in.cm_hart];
        c1_rec = c0_rec;
      end
      if (f2_v) begin
        f3 = f2;
        f3_f2_taken = o.f2_taken;
        f3_f2_tgt = o.f2_target;
      end
      f3_v = f2_v;
      if (in.f1_valid) f2 = new_f2;
      f2_v = in.f1_valid;
      edges++;
    endfunction

  endclass

  // Test programs: branches by region, block and end position
  localparam int REGION_BLOCKS = 2048;
  localparam int RANDOM_BLOCKS = 128;
  localparam int BR_IDS = 256;
  localparam int NONE = -1;

  // Conditional behaviours
  localparam int PAT_ALWAYS = 0;
  localparam int PAT_NEVER = 1;
  localparam int PAT_RANDOM = 2;
  localparam int PAT_LOOP = 3;
  localparam int PAT_XOR2 = 4;
  localparam int PAT_BIASED = 5;

  typedef struct {
    int  kind;
    pc_t target;
    int  pat;
    int  period;
    int  id;
  } br_t;

  function automatic bit mix(int id, int n, bit [63:0] salt);
    bit [63:0] x = {32'(id), 32'(n)} ^ salt;
    x ^= x >> 29;
    x *= 64'hBF58_476D_1CE4_E5B9;
    x ^= x >> 32;
    return x[17];
  endfunction

  // Architectural state of a hart along its real path
  localparam int ARCH_STACK_N = 48;

  class arch_state;
    pc_t pc;
    pc_t stack[ARCH_STACK_N];
    int depth;
    int occ[BR_IDS];
    hist_t hist;

    function new(pc_t start);
      pc = start;
      depth = 0;
      hist = 0;
      foreach (stack[i]) stack[i] = 0;
      foreach (occ[i]) occ[i] = 0;
    endfunction

    function arch_state clone();
      arch_state c = new(pc);
      c.stack = stack;
      c.depth = depth;
      c.occ   = occ;
      c.hist  = hist;
      return c;
    endfunction
  endclass

  class bp_prog;
    br_t code[2][REGION_BLOCKS][POS_N];
    pc_t region_base[2];

    function new();
      region_base[0] = 41'h0_8000_0000;
      region_base[1] = 41'h0_9000_0000;
      clear_region(0);
      clear_region(1);
    endfunction

    function pc_t block_pc(int region, int block, int off);
      return region_base[region] + pc_t'(block * 16 + off * 2);
    endfunction

    // Branch at a fetch address, if the address is in the region
    function br_t branch_at(int r, blk_t blk, int pos);
      br_t none;
      pc_t a = {blk, 4'b0};
      none.kind = NONE;
      if (a >= region_base[r] && a < region_base[r] + REGION_BLOCKS * 16)
        return code[r][(a-region_base[r])>>4][pos];
      return none;
    endfunction

    function void clear_region(int r);
      for (int b = 0; b < REGION_BLOCKS; b++)
      for (int p = 0; p < POS_N; p++) begin
        code[r][b][p].kind = NONE;
        code[r][b][p].target = 0;
        code[r][b][p].pat = PAT_ALWAYS;
        code[r][b][p].period = 1;
        code[r][b][p].id = 0;
      end
    endfunction

    function void put(int r, int block, int pos, int kind, pc_t target, int pat, int period,
                      int id);
      code[r][block][pos].kind = kind;
      code[r][block][pos].target = target;
      code[r][block][pos].pat = pat;
      code[r][block][pos].period = period;
      code[r][block][pos].id = id;
    endfunction

    // Random program: a few branches a block, targets inside the region, a jump at its end
    function void random_region(int r, int id_base, prng rnd);
      int id = id_base;
      clear_region(r);
      for (int b = 0; b < RANDOM_BLOCKS - 1; b++) begin
        int n = rnd.below(3);
        for (int k = 0; k < n; k++) begin
          int pos = rnd.below(POS_N);
          int roll = rnd.below(100);
          int kind = roll < 55 ? KIND_COND : (roll < 68 ? KIND_JUMP : (roll < 84 ? KIND_CALL : KIND_RET));
          int pr = rnd.below(100);
          int pat = pr < 35 ? PAT_RANDOM : (pr < 55 ? PAT_BIASED : (pr < 75 ? PAT_LOOP : (pr < 85 ? PAT_XOR2 :
                    (pr < 95 ? PAT_ALWAYS : PAT_NEVER))));
          pc_t t = block_pc(r, rnd.below(RANDOM_BLOCKS - 1), rnd.below(POS_N));
          if (code[r][b][pos].kind == NONE)
            put(r, b, pos, kind, t, pat, 2 + rnd.below(9), id % BR_IDS);
          id++;
        end
      end
      put(r, RANDOM_BLOCKS - 1, 7, KIND_JUMP, block_pc(r, 0, 0), PAT_ALWAYS, 1, id % BR_IDS);
    endfunction

    // Eight branches in one target buffer set: a loop in block 0 and jumps 256 blocks apart
    function void thrash_region(int r);
      clear_region(r);
      put(r, 0, 2, KIND_COND, block_pc(r, 0, 0), PAT_LOOP, 5, 0);
      put(r, 1, 0, KIND_JUMP, block_pc(r, 256, 0), PAT_ALWAYS, 1, 1);
      for (int k = 1; k < 8; k++)
      put(r, 256 * k, k, KIND_JUMP, block_pc(r, (k == 7) ? 0 : 256 * (k + 1), 0), PAT_ALWAYS, 1,
          1 + k);
    endfunction

    // Random conditionals in blocks whose tagged rows coincide, to fill the tagged tables
    function void pressure_region(int r);
      clear_region(r);
      for (int k = 0; k < 4; k++) begin
        int b = 16 + (k * 12'h201);
        put(r, b, 1, KIND_COND, block_pc(r, b, 4), PAT_RANDOM, 1, 10 + 2 * k);
        put(r, b, 5, KIND_JUMP, block_pc(r, (k == 3) ? 16 : 16 + ((k + 1) * 12'h201), 0),
            PAT_ALWAYS, 1, 11 + 2 * k);
      end
    endfunction

    // Three never-taken conditionals a block, to fill the queue
    function void dense_region(int r);
      clear_region(r);
      for (int b = 0; b < RANDOM_BLOCKS - 1; b++) begin
        put(r, b, 1, KIND_COND, block_pc(r, b + 1, 0), PAT_NEVER, 1, 200 + b % 50);
        put(r, b, 3, KIND_COND, block_pc(r, b + 1, 0), PAT_NEVER, 1, 200 + b % 50);
        put(r, b, 6, KIND_COND, block_pc(r, b + 1, 0), PAT_NEVER, 1, 200 + b % 50);
      end
      put(r, RANDOM_BLOCKS - 1, 7, KIND_JUMP, block_pc(r, 0, 0), PAT_ALWAYS, 1, 250);
    endfunction

    // Loop branch of period seven: one block taken back to itself six times in seven
    function void loop7_region(int r, int id);
      clear_region(r);
      put(r, 0, 5, KIND_COND, block_pc(r, 0, 0), PAT_LOOP, 7, id);
      put(r, 1, 1, KIND_JUMP, block_pc(r, 0, 0), PAT_ALWAYS, 1, id + 1);
    endfunction

    // Branch equal to the exclusive or of two random branches two blocks before it
    function void xor_region(int r, int id, int fillers);
      clear_region(r);
      put(r, 0, 2, KIND_COND, block_pc(r, 1, 0), PAT_RANDOM, 1, id);
      put(r, 1, 3, KIND_COND, block_pc(r, 2, 0), PAT_RANDOM, 1, id + 1);
      put(r, 2 + fillers, 4, KIND_COND, block_pc(r, 3 + fillers, 0), PAT_XOR2, 1, id + 2);
      put(r, 3 + fillers, 0, KIND_JUMP, block_pc(r, 0, 0), PAT_ALWAYS, 1, id + 3);
    endfunction

    // Trained targets: jumps, calls, returns and always-taken conditionals in distinct sets
    function void btb_region(int r);
      clear_region(r);
      put(r, 0, 6, KIND_COND, block_pc(r, 3, 2), PAT_ALWAYS, 1, 0);
      put(r, 3, 4, KIND_CALL, block_pc(r, 9, 0), PAT_ALWAYS, 1, 1);
      put(r, 9, 1, KIND_JUMP, block_pc(r, 17, 0), PAT_ALWAYS, 1, 2);
      put(r, 17, 7, KIND_RET, 0, PAT_ALWAYS, 1, 3);
      put(r, 4, 0, KIND_CALL, block_pc(r, 20, 4), PAT_ALWAYS, 1, 4);
      put(r, 20, 5, KIND_COND, block_pc(r, 30, 0), PAT_ALWAYS, 1, 5);
      put(r, 30, 3, KIND_RET, 0, PAT_ALWAYS, 1, 6);
      put(r, 4, 6, KIND_JUMP, block_pc(r, 0, 0), PAT_ALWAYS, 1, 7);
    endfunction

    // Calls nested sixteen deep and their returns; a mispredicted conditional in the deepest call
    function void ras_region(int r);
      clear_region(r);
      // Block 0: call level 1, then a jump back to block 0 after the return
      put(r, 0, 3, KIND_CALL, block_pc(r, 2, 0), PAT_ALWAYS, 1, 0);
      put(r, 0, 6, KIND_JUMP, block_pc(r, 0, 0), PAT_ALWAYS, 1, 1);
      // Level k in block 2k calls level k+1 and returns after the call; level 16 only returns
      for (int lvl = 1; lvl < RAS_N; lvl++) begin
        put(r, 2 * lvl, 2, KIND_CALL, block_pc(r, 2 * lvl + 2, 0), PAT_ALWAYS, 1, 2 * lvl);
        put(r, 2 * lvl, 5, KIND_RET, 0, PAT_ALWAYS, 1, 2 * lvl + 1);
      end
      put(r, 2 * RAS_N, 1, KIND_RET, 0, PAT_ALWAYS, 1, 41);
      // Level 4: a random conditional after its call, whose taken side returns early
      put(r, 8, 3, KIND_COND, block_pc(r, 2 * RAS_N + 1, 0), PAT_RANDOM, 1, 40);
      put(r, 2 * RAS_N + 1, 0, KIND_RET, 0, PAT_ALWAYS, 1, 42);
      // Levels 3 and 15 call a leaf after their callee returns, so a wrong path pops and pushes
      put(r, 6, 4, KIND_CALL, block_pc(r, 2 * RAS_N + 2, 0), PAT_ALWAYS, 1, 43);
      put(r, 30, 4, KIND_CALL, block_pc(r, 2 * RAS_N + 2, 0), PAT_ALWAYS, 1, 45);
      put(r, 2 * RAS_N + 2, 0, KIND_RET, 0, PAT_ALWAYS, 1, 44);
    endfunction
  endclass

endpackage
