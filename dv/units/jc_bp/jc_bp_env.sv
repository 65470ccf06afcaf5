// jc_bp test environment for one hart count

module jc_bp_env #(
    parameter int NUM_HARTS = 2,
    parameter bit [63:0] SEED = 1
) (
    input  logic clk,
    output bit   done,
    output int   passed,
    output int   failed
);

  import jc_bp_tb_pkg::*;

  localparam int ERROR_LIMIT = 20;

  // DUT ports
  logic rst_n;
  logic f1_valid;
  logic f1_hart;
  logic [40:1] f1_pc;
  logic f2_taken;
  logic [40:0] f2_target;
  logic f3_valid;
  logic [7:0] pd_cond;
  logic [7:0] pd_jump;
  logic [7:0] pd_call;
  logic [7:0] pd_ret;
  logic f3_taken;
  logic [2:0] f3_pos;
  logic [40:0] f3_npc;
  logic f3_redirect;
  logic f3_stall;
  logic [5:0] f3_bpq;
  logic ex_valid;
  logic ex_hart;
  logic [5:0] ex_bpq;
  logic brk_valid;
  logic brk_mispredict;
  logic flush_valid;
  logic flush_hart;
  logic rs_hart;
  logic [5:0] rs_bpq;
  logic rs_taken;
  logic [1:0] rs_kind;
  logic cm_valid;
  logic cm_hart;
  logic [5:0] cm_bpq;
  logic cm_taken;
  logic [40:0] cm_target;
  logic [1:0] cm_kind;
  logic cm_train;
  logic [NUM_HARTS-1:0] ra_checkpoint;
  logic [NUM_HARTS-1:0] ra_restore;

  jc_bp #(
      .NUM_HARTS(NUM_HARTS)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .f1_valid_i      (f1_valid),
      .f1_hart_i       (f1_hart),
      .f1_pc_i         (f1_pc),
      .f2_taken_o      (f2_taken),
      .f2_target_o     (f2_target),
      .f3_valid_i      (f3_valid),
      .f3_pd_cond_i    (pd_cond),
      .f3_pd_jump_i    (pd_jump),
      .f3_pd_call_i    (pd_call),
      .f3_pd_ret_i     (pd_ret),
      .f3_taken_o      (f3_taken),
      .f3_pos_o        (f3_pos),
      .f3_npc_o        (f3_npc),
      .f3_redirect_o   (f3_redirect),
      .f3_stall_o      (f3_stall),
      .f3_bpq_o        (f3_bpq),
      .ex_valid_i      (ex_valid),
      .ex_hart_i       (ex_hart),
      .ex_bpq_i        (ex_bpq),
      .brk_valid_i     (brk_valid),
      .brk_mispredict_i(brk_mispredict),
      .flush_valid_i   (flush_valid),
      .flush_hart_i    (flush_hart),
      .rs_hart_i       (rs_hart),
      .rs_bpq_i        (rs_bpq),
      .rs_taken_i      (rs_taken),
      .rs_kind_i       (rs_kind),
      .cm_valid_i      (cm_valid),
      .cm_hart_i       (cm_hart),
      .cm_bpq_i        (cm_bpq),
      .cm_taken_i      (cm_taken),
      .cm_target_i     (cm_target),
      .cm_kind_i       (cm_kind),
      .cm_train_i      (cm_train),
      .ra_checkpoint_i (ra_checkpoint),
      .ra_restore_i    (ra_restore)
  );

  // Histories seen inside the design, for the history checks
  hist_t peek_spec[2];
  hist_t peek_comm[2];
  logic [6:0] peek_head[2];
  logic [6:0] peek_tail[2];

  genvar gh;
  generate
    for (gh = 0; gh < NUM_HARTS; gh++) begin : g_peek
      assign peek_spec[gh] = dut.g_hart[gh].u_hist.hi_spec_q;
      assign peek_comm[gh] = dut.g_hart[gh].u_hist.hi_comm_q;
      assign peek_head[gh] = dut.g_hart[gh].u_bpq.bq_head_q;
      assign peek_tail[gh] = dut.g_hart[gh].u_bpq.bq_tail_q;
    end
  endgenerate

  bp_prog prog;
  int region_of[2];


  // A branch between delivery and commit
  typedef struct {
    int hart;
    int idx;
    int kind;
    bit real_path;
    bit pred_taken;
    pc_t pred_target;
    bit act_taken;
    pc_t act_target;
    pc_t act_npc;
    bit mispredict;
    int ready;
    bit in_ex;
    bit resolved;
    int commit_at;
    int id;
    arch_state post;
  } flight_t;

  // Fetch pipeline slot
  typedef struct {
    bit  valid;
    bit  alive;
    int  hart;
    pc_t pc;
    bit  f2_taken;
  } slot_t;

  jc_bp_ref model;
  prng rnd;

  arch_state arch[2];
  arch_state arch_comm[2];
  arch_state arch_ckpt[2];
  bit wrong[2];
  bit in_period[2];
  int period_end[2];
  flight_t fl[2][$];
  pc_t next_pc[2];
  bit fetch_on[2];
  slot_t s1;
  slot_t s2;
  slot_t s3;
  int cycle;
  int errors;
  int checks;

  // EX stage of the back end
  bit ex_busy;
  int ex_h;
  int ex_i;

  // Pending post-edge history checks
  bit hist_check[2];
  hist_t hist_expect[2];
  string hist_what[2];

  // Scenario knobs
  int p_flush;
  int p_ra;
  int p_drop;
  int p_idle;
  int p_train;
  int p_ex;
  int p_both;
  int ex_delay_min;
  int ex_delay_span;
  int watch_id[2];
  int watch_warm;
  int watch_n[2];
  int watch_tage_ok[2];
  int watch_bim_ok[2];
  bit check_f2_used;
  int f2_used_n;
  int f2_used_ok;
  bit check_ras;
  int ras_n;
  int ras_ok;
  int ras_rand_n;
  int ras_rand_ok;
  int btb_n;
  int btb_ok;
  int mispredicts;
  int repairs_checked;
  int flushes_checked;
  int restores;
  int commits;
  bit wp_follow;
  bit f3_stall_seen = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= ERROR_LIMIT)
      $display("jc_bp_env[%0d] cycle %0d: ERROR %s", NUM_HARTS, cycle, msg);
  endfunction

  function automatic void expect_eq(string what, logic [63:0] got, logic [63:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got %h, expected %h", what, got, want));
  endfunction

  function automatic bit cond_outcome(br_t br, arch_state a);
    int n = a.occ[br.id];
    case (br.pat)
      PAT_ALWAYS: return 1;
      PAT_NEVER: return 0;
      PAT_RANDOM: return mix(br.id, n, SEED);
      PAT_LOOP: return (n % br.period) != (br.period - 1);
      PAT_XOR2: return a.hist[0] ^ a.hist[1];
      default:
      return mix(br.id, n, SEED + 7) || mix(br.id, n, SEED + 9) || mix(br.id, n, SEED + 11);
    endcase
  endfunction

  function automatic void arch_reset(int h);
    arch[h] = new(prog.block_pc(region_of[h], 0, 0));
    arch_comm[h] = arch[h].clone();
    arch_ckpt[h] = arch_comm[h];
    wrong[h] = 0;
    in_period[h] = 0;
    next_pc[h] = arch[h].pc;
    fl[h].delete();
  endfunction

  // Inputs of the current cycle
  in_t in;

  function automatic void drive_idle();
    in = '{default: 0};
    f1_valid = 0;
    f1_hart = 0;
    f1_pc = 0;
    f3_valid = 0;
    pd_cond = 0;
    pd_jump = 0;
    pd_call = 0;
    pd_ret = 0;
    ex_valid = 0;
    ex_hart = 0;
    ex_bpq = 0;
    brk_valid = 0;
    brk_mispredict = 0;
    flush_valid = 0;
    flush_hart = 0;
    rs_hart = 0;
    rs_bpq = 0;
    rs_taken = 0;
    rs_kind = 0;
    cm_valid = 0;
    cm_hart = 0;
    cm_bpq = 0;
    cm_taken = 0;
    cm_target = 0;
    cm_kind = 0;
    cm_train = 0;
    ra_checkpoint = 0;
    ra_restore = 0;
  endfunction

  function automatic void kill_fetch(int h);
    if (s1.valid && s1.hart == h) s1.alive = 0;
    if (s2.valid && s2.hart == h) s2.alive = 0;
    if (s3.valid && s3.hart == h) s3.alive = 0;
  endfunction

  function automatic int find(int h, int idx);
    for (int i = 0; i < fl[h].size(); i++) if (fl[h][i].idx == idx) return i;
    return -1;
  endfunction

  // Reset the design and every test structure
  task automatic do_reset(int cycles_low);
    @(negedge clk);
    #2;
    rst_n = 0;
    drive_idle();
    repeat (cycles_low) @(negedge clk);
    @(posedge clk);
    #2;
    rst_n = 1;
    model.reset();
    for (int h = 0; h < NUM_HARTS; h++) arch_reset(h);
    s1 = '{default: 0};
    s2 = '{default: 0};
    s3 = '{default: 0};
    ex_busy = 0;
    hist_check[0] = 0;
    hist_check[1] = 0;
  endtask

  // Deliver the F3 block: each branch enters the back end with its real outcome
  function automatic void deliver(int h, pc_t pc, int base);
    blk_t blk = pc[40:4];
    int   off = pc[3:1];
    bit   on_path = !wrong[h];
    int   k = 0;
    bit   block_taken = 0;
    if (on_path && pc != arch[h].pc) begin
      fail($sformatf("hart %0d fetched %h on its path, expected %h", h, pc, arch[h].pc));
      on_path = 0;
    end
    for (int q = off; q <= f3_pos; q++) begin
      br_t br = prog.branch_at(region_of[h], blk, q);
      flight_t f;
      pc_t fall = {blk, 3'(q), 1'b0} + 41'd2;
      if (br.kind == NONE) continue;
      f.real_path = 0;
      f.act_taken = 0;
      f.act_target = 0;
      f.mispredict = 0;
      f.in_ex = 0;
      f.resolved = 0;
      f.commit_at = 0;
      f.post = null;
      f.hart = h;
      f.idx = (base + k) % BPQ_N;
      f.kind = br.kind;
      f.id = br.id;
      f.pred_taken = f3_taken && (q == f3_pos);
      f.pred_target = f.pred_taken ? f3_npc : fall;
      f.ready = cycle + ex_delay_min + rnd.below(ex_delay_span);
      k++;
      if (on_path) begin
        arch_state a = arch[h];
        bit t;
        pc_t tgt = br.target;
        if (br.kind == KIND_COND) t = cond_outcome(br, a);
        else t = 1;
        if (br.kind == KIND_RET) begin
          if (a.depth > 0) tgt = a.stack[(a.depth-1)%ARCH_STACK_N];
          // Independent return check: exact up to the stack depth
          if (f.pred_taken && a.depth > 0 && a.depth <= RAS_N) begin
            if (check_ras) begin
              ras_n++;
              if (f.pred_target == tgt) ras_ok++;
              else
                fail($sformatf("return at %h predicted %h, returns to %h", fall, f.pred_target, tgt
                     ));
            end else begin
              ras_rand_n++;
              if (f.pred_target == tgt) ras_rand_ok++;
            end
          end
          if (a.depth > 0) a.depth--;
        end
        if (br.kind == KIND_CALL) begin
          a.stack[a.depth%ARCH_STACK_N] = fall;
          a.depth++;
        end
        if (br.kind == KIND_COND) begin
          if (br.id == watch_id[h] && a.occ[br.id] >= watch_warm) begin
            watch_n[h]++;
            if (f.pred_taken == t) watch_tage_ok[h]++;
            if (s3.f2_taken == t) watch_bim_ok[h]++;
          end
          a.occ[br.id]++;
          a.hist = {a.hist[62:0], t};
        end
        f.act_taken = t;
        f.act_target = tgt;
        f.act_npc = t ? tgt : fall;
        f.mispredict = (f.pred_taken != t) || (t && f.pred_target != tgt);
        f.real_path = 1;
        a.pc = f.act_npc;
        f.post = a.clone();
        if (t) block_taken = 1;
        if (f.mispredict) begin
          on_path  = 0;
          wrong[h] = 1;
        end
      end else if (wp_follow) begin
        f.act_taken = f.pred_taken;
        f.act_target = f.pred_target;
        f.act_npc = f.pred_target;
        f.mispredict = 0;
        f.real_path = 0;
      end else begin
        f.act_taken = rnd.chance(1, 2);
        f.act_target = prog.block_pc(region_of[h], rnd.below(RANDOM_BLOCKS), rnd.below(POS_N));
        f.act_npc = f.act_taken ? f.act_target : fall;
        f.mispredict = (f.pred_taken != f.act_taken) || (f.act_taken && f.pred_target != f.act_target);
        f.real_path = 0;
      end
      fl[h].push_back(f);
      if (f.pred_taken) break;
    end
    if (on_path && !block_taken) arch[h].pc = {blk + 37'd1, 4'b0};
  endfunction

  // Raw stimulus: lookups of blocks whose tagged rows coincide, with the history pinned by runahead restores
  bit raw_mode = 0;
  int raw_state;
  int raw_k;
  bit raw_x;
  int raw_idx;
  int raw_n;
  bit raw_toggle[32];
  int raw_pos;
  int raw_round;
  int raw_active;

  function automatic pc_t raw_block(int k);
    blk_t b = 37'h0800_0000 ^ 37'(k * 12'h201);
    return {b, 4'b0};
  endfunction

  function automatic void raw_drive();
    case (raw_state)
      15: if (!model.init_busy()) ra_checkpoint[0] = 1;
      0: begin
        ra_restore[0] = 1;
        flush_valid = 1;
        flush_hart = 0;
        // Blocks join one at a time, eight rounds each, so each entry is hit again and becomes useful
        // before the next one competes for the row; each block alternates, so its bimodal counter is
        // always wrong
        raw_k = raw_pos;
        raw_pos++;
        if (raw_pos == raw_active) begin
          raw_pos = 0;
          raw_round++;
          if (raw_round == 8) begin
            raw_round = 0;
            if (raw_active < 12) raw_active++;
          end
        end
        raw_toggle[raw_k] = !raw_toggle[raw_k];
        raw_x = raw_toggle[raw_k];
      end
      1, 8: begin
        f1_valid = 1;
        f1_hart = 0;
        f1_pc = (raw_state == 1) ? 40'h00_4000_0100 : raw_block(raw_k) >> 1;
      end
      3, 10: begin
        f3_valid = 1;
        pd_cond  = 8'h01;
      end
      6, 13: begin
        cm_valid = 1;
        cm_hart = 0;
        cm_bpq = raw_idx;
        cm_taken = raw_x;
        cm_target = raw_block(raw_k);
        cm_kind = KIND_COND;
        cm_train = 1;
      end
      7: begin
        flush_valid = 1;
        flush_hart  = 0;
      end
      default: ;
    endcase
  endfunction

  function automatic void raw_after();
    if (raw_state == 3 || raw_state == 10) raw_idx = f3_bpq;
    if (raw_state == 15) raw_state = ra_checkpoint[0] ? 0 : 15;
    else raw_state = (raw_state == 14) ? 0 : raw_state + 1;
    if (raw_state == 0) raw_n++;
  endfunction

  // One cycle: drive, compare with the model, apply the back end and fetch effects
  task automatic step();
    out_t exp;
    int fh;
    int cm_h = -1;
    int res_h = -1;
    int res_i = -1;
    int flush_h = -1;
    bit any_ckpt[2];
    bit any_rest[2];
    flight_t fx;

    @(negedge clk);
    drive_idle();
    if (raw_mode) raw_drive();
    else begin
      any_ckpt[0] = 0;
      any_ckpt[1] = 0;
      any_rest[0] = 0;
      any_rest[1] = 0;

      // Resolution of the branch that was in EX
      if (ex_busy) begin
        int i = find(ex_h, ex_i);
        ex_busy = 0;
        if (i >= 0) begin
          res_h = ex_h;
          res_i = i;
          fx = fl[ex_h][i];
          brk_valid = 1;
          brk_mispredict = fx.mispredict;
          rs_hart = ex_h;
          rs_bpq = fx.idx;
          rs_taken = fx.act_taken;
          rs_kind = fx.kind;
        end
      end

      // Flush now and then, and runahead periods
      if (rnd.chance(p_flush, 1000)) flush_h = rnd.below(NUM_HARTS);
      for (int h = 0; h < NUM_HARTS; h++) begin
        if (!in_period[h] && flush_h != h && rnd.chance(p_ra, 1000)) begin
          ra_checkpoint[h] = 1;
          any_ckpt[h] = 1;
          in_period[h] = 1;
          period_end[h] = cycle + 40 + rnd.below(200);
        end else if (in_period[h] && cycle >= period_end[h] && !any_rest[0] && !any_rest[1]) begin
          ra_restore[h] = 1;
          any_rest[h] = 1;
          in_period[h] = 0;
          flush_h = h;
        end
      end
      if (flush_h >= 0) begin
        flush_valid = 1;
        flush_hart  = flush_h;
      end
      // The branch unit drops a resolution whose hart is flushed; now and then it arrives anyway and the flush wins
      if (res_h >= 0 && flush_h == res_h) begin
        if (!rnd.chance(p_both, 100)) begin
          brk_valid = 0;
          brk_mispredict = 0;
        end
        res_h = -1;
      end

      // Branch into EX: any ready branch of any hart
      begin
        int cand_h[$];
        int cand_i[$];
        for (int h = 0; h < NUM_HARTS; h++)
        for (int i = 0; i < fl[h].size(); i++)
        if (!fl[h][i].resolved && !fl[h][i].in_ex && fl[h][i].ready <= cycle) begin
          cand_h.push_back(h);
          cand_i.push_back(i);
        end
        if (cand_h.size() > 0 && rnd.chance(p_ex, 100)) begin
          int c = rnd.below(cand_h.size());
          ex_busy = 1;
          ex_h = cand_h[c];
          ex_i = fl[ex_h][cand_i[c]].idx;
          fl[ex_h][cand_i[c]].in_ex = 1;
          ex_valid = 1;
          ex_hart = ex_h;
          ex_bpq = ex_i;
        end
      end

      // Commit of one resolved branch at a queue head
      begin
        int order = rnd.below(2);
        for (int n = 0; n < NUM_HARTS && cm_h < 0; n++) begin
          int h = (n + order) % NUM_HARTS;
          if (fl[h].size() > 0 && fl[h][0].resolved && fl[h][0].commit_at <= cycle &&
              !(res_h == h && res_i == 0))
            cm_h = h;
        end
        if (cm_h >= 0) begin
          flight_t c = fl[cm_h][0];
          if (!c.real_path) fail("branch off the real path reached commit");
          cm_valid = 1;
          cm_hart = cm_h;
          cm_bpq = c.idx;
          cm_taken = c.act_taken;
          cm_target = c.act_target;
          cm_kind = c.kind;
          cm_train = rnd.chance(p_train, 100);
        end
      end

      // Fetch request
      s1 = '{default: 0};
      if (!rnd.chance(p_idle, 100)) begin
        int start = rnd.below(NUM_HARTS);
        for (int n = 0; n < NUM_HARTS && !s1.valid; n++) begin
          int h = (start + n) % NUM_HARTS;
          if (fetch_on[h]) begin
            s1.valid = 1;
            s1.alive = 1;
            s1.hart = h;
            s1.pc = next_pc[h];
            next_pc[h] = {next_pc[h][40:4] + 37'd1, 4'b0};
          end
        end
      end
      f1_valid = s1.valid;
      f1_hart = s1.valid ? s1.hart : 0;
      f1_pc = s1.valid ? s1.pc[40:1] : 0;

      // Predecode of the F3 block, with ignored bits below the offset now and then
      if (s3.valid && s3.alive) begin
        blk_t blk = s3.pc[40:4];
        for (int q = 0; q < POS_N; q++) begin
          br_t br = prog.branch_at(region_of[s3.hart], blk, q);
          if (q < s3.pc[3:1] && !rnd.chance(1, 4)) continue;
          if (br.kind == KIND_COND) pd_cond[q] = 1;
          if (br.kind == KIND_JUMP) pd_jump[q] = 1;
          if (br.kind == KIND_CALL) pd_call[q] = 1;
          if (br.kind == KIND_RET) pd_ret[q] = 1;
        end
        f3_valid = !rnd.chance(p_drop, 100);
      end
    end

    // Same inputs for the model
    in.f1_valid = f1_valid;
    in.f1_hart = f1_hart;
    in.f1_pc = {f1_pc, 1'b0};
    in.f3_valid = f3_valid;
    in.pd_cond = pd_cond;
    in.pd_jump = pd_jump;
    in.pd_call = pd_call;
    in.pd_ret = pd_ret;
    in.ex_valid = ex_valid;
    in.ex_hart = ex_hart;
    in.ex_bpq = ex_bpq;
    in.brk_valid = brk_valid;
    in.brk_mispredict = brk_mispredict;
    in.flush_valid = flush_valid;
    in.flush_hart = flush_hart;
    in.rs_hart = rs_hart;
    in.rs_bpq = rs_bpq;
    in.rs_taken = rs_taken;
    in.rs_kind = rs_kind;
    in.cm_valid = cm_valid;
    in.cm_hart = cm_hart;
    in.cm_bpq = cm_bpq;
    in.cm_taken = cm_taken;
    in.cm_target = cm_target;
    in.cm_kind = cm_kind;
    in.cm_train = cm_train;
    for (int h = 0; h < 2; h++) begin
      in.ra_checkpoint[h] = (h < NUM_HARTS) ? ra_checkpoint[h] : 0;
      in.ra_restore[h] = (h < NUM_HARTS) ? ra_restore[h] : 0;
    end

    // Compare every output that matters
    #1;
    exp = model.eval(in);
    expect_eq("f2_taken", f2_taken, exp.f2_taken);
    if (exp.f2_taken) expect_eq("f2_target", f2_target, exp.f2_target);
    expect_eq("f3_taken", f3_taken, exp.f3_taken);
    expect_eq("f3_redirect", f3_redirect, exp.f3_redirect);
    expect_eq("f3_stall", f3_stall, exp.f3_stall);
    if (f3_stall) f3_stall_seen = 1;
    if (exp.f3_active) begin
      expect_eq("f3_pos", f3_pos, exp.f3_pos);
      expect_eq("f3_npc", f3_npc, exp.f3_npc);
      expect_eq("f3_bpq", f3_bpq, exp.f3_bpq);
    end
    for (int h = 0; h < NUM_HARTS; h++) begin
      expect_eq($sformatf("spec history %0d", h), peek_spec[h], model.h_spec[h]);
      expect_eq($sformatf("committed history %0d", h), peek_comm[h], model.h_comm[h]);
      expect_eq($sformatf("queue head %0d", h), peek_head[h], model.head[h]);
      expect_eq($sformatf("queue tail %0d", h), peek_tail[h], model.tail[h]);
      if (!raw_mode)
        expect_eq($sformatf("committed history %0d, real path", h), peek_comm[h],
                  arch_comm[h].hist);
      if (hist_check[h]) begin
        expect_eq($sformatf("history %0d after %s", h, hist_what[h]), peek_spec[h], hist_expect[h]);
        hist_check[h] = 0;
      end
    end

    if (raw_mode) raw_after();
    else begin
      // Independent target buffer check: trained blocks hit in F2
      if (s2.valid && s2.alive && check_f2_used) begin
        br_t br = '{default: 0};
        int  bpos = -1;
        for (int q = s2.pc[3:1]; q < POS_N && bpos < 0; q++) begin
          br = prog.branch_at(region_of[s2.hart], s2.pc[40:4], q);
          if (br.kind != NONE) bpos = q;
        end
        if (bpos >= 0 && (br.kind == KIND_JUMP || br.kind == KIND_CALL || (br.kind == KIND_COND && br.pat == PAT_ALWAYS)) &&
            arch[s2.hart].occ[0] > 20 && !wrong[s2.hart]) begin
          btb_n++;
          if (f2_taken && f2_target == br.target) btb_ok++;
          else
            fail($sformatf(
                 "F2 at %h: taken %0b target %h, trained target %h",
                 s2.pc,
                 f2_taken,
                 f2_target,
                 br.target
                 ));
        end
      end
      if (s3.valid && s3.alive && check_f2_used && arch[s3.hart].occ[0] > 20 && !wrong[s3.hart]) begin
        f2_used_n++;
        if (!f3_redirect) f2_used_ok++;
        else fail($sformatf("F3 redirect at %h after warm-up", s3.pc));
      end

      // Effects at the edge, the kills first
      if (cm_h >= 0) begin
        flight_t c = fl[cm_h].pop_front();
        if (any_ckpt[cm_h]) arch_ckpt[cm_h] = arch_comm[cm_h];
        arch_comm[cm_h] = c.post;
        commits++;
        any_ckpt[cm_h] = 0;
        if (res_h == cm_h) res_i--;
      end
      for (int h = 0; h < NUM_HARTS; h++) if (any_ckpt[h]) arch_ckpt[h] = arch_comm[h];

      if (res_h >= 0) begin
        fx = fl[res_h][res_i];
        if (fx.mispredict) begin
          mispredicts++;
          while (fl[res_h].size() > res_i + 1) void'(fl[res_h].pop_back());
          kill_fetch(res_h);
          next_pc[res_h] = fx.act_npc;
          if (fx.real_path) begin
            wrong[res_h] = 0;
            hist_check[res_h] = 1;
            hist_expect[res_h] = arch[res_h].hist;
            hist_what[res_h] = "mispredict repair";
            repairs_checked++;
          end
          if (ex_busy && ex_h == res_h && find(ex_h, ex_i) < 0) ex_busy = 0;
        end
        fl[res_h][res_i].resolved = 1;
        fl[res_h][res_i].in_ex = 0;
        fl[res_h][res_i].commit_at = cycle + 1 + rnd.below(6);
      end

      if (flush_h >= 0) begin
        fl[flush_h].delete();
        kill_fetch(flush_h);
        if (any_rest[flush_h]) begin
          arch_comm[flush_h] = arch_ckpt[flush_h];
          restores++;
        end
        arch[flush_h] = arch_comm[flush_h].clone();
        wrong[flush_h] = 0;
        next_pc[flush_h] = arch[flush_h].pc;
        hist_check[flush_h] = 1;
        hist_expect[flush_h] = arch[flush_h].hist;
        hist_what[flush_h] = any_rest[flush_h] ? "runahead restore" : "flush";
        flushes_checked++;
        if (ex_busy && ex_h == flush_h) ex_busy = 0;
      end

      // F3: deliver, redirect, or refetch
      if (s3.valid && s3.alive) begin
        fh = s3.hart;
        if (exp.f3_fire) begin
          deliver(fh, s3.pc, f3_bpq);
          if (f3_redirect) begin
            kill_fetch(fh);
            next_pc[fh] = f3_npc;
          end
        end else begin
          kill_fetch(fh);
          next_pc[fh] = s3.pc;
        end
      end

      // F2: a taken prediction redirects the next fetch
      if (s2.valid && s2.alive) begin
        s2.f2_taken = f2_taken;
        if (f2_taken) begin
          if (s1.valid && s1.hart == s2.hart) s1.alive = 0;
          next_pc[s2.hart] = f2_target;
        end
      end
    end

    model.update(in);
    s3 = s2;
    s2 = s1;
    cycle++;
  endtask

  function automatic void defaults();
    p_flush = 2;
    p_ra = 1;
    p_drop = 3;
    p_idle = 8;
    p_train = 95;
    p_ex = 80;
    p_both = 30;
    ex_delay_min = 4;
    ex_delay_span = 14;
    watch_id[0] = -1;
    watch_id[1] = -1;
    watch_warm = 0;
    check_f2_used = 0;
    check_ras = 0;
    wp_follow = 0;
    for (int h = 0; h < 2; h++) begin
      region_of[h] = h;
      fetch_on[h] = (h < NUM_HARTS);
      watch_n[h] = 0;
      watch_tage_ok[h] = 0;
      watch_bim_ok[h] = 0;
    end
  endfunction

  // Quiet scenario: no flush, runahead or dropped block
  function automatic void quiet();
    p_flush = 0;
    p_ra = 0;
    p_drop = 0;
    p_idle = 0;
    p_train = 100;
  endfunction

  function automatic void report(string name, int before_errors);
    int e = errors - before_errors;
    if (e == 0) passed++;
    else failed++;
    $display("jc_bp_env[%0d] %s: %s (%0d errors so far, %0d checks)", NUM_HARTS, name,
             e == 0 ? "pass" : "FAIL", errors, checks);
  endfunction

  function automatic real pct(int ok, int n);
    return n == 0 ? 0.0 : 100.0 * ok / n;
  endfunction

  // Scenario phases, in order
  localparam int PH_RANDOM = 0;
  localparam int PH_RESET = 1;
  localparam int PH_FULL_FILL = 2;
  localparam int PH_FULL_DRAIN = 3;
  localparam int PH_SHARED = 4;
  localparam int PH_BTB_WARM = 5;
  localparam int PH_BTB = 6;
  localparam int PH_RAS_WARM = 7;
  localparam int PH_RAS = 8;
  localparam int PH_THRASH = 9;
  localparam int PH_PRESSURE = 10;
  localparam int PH_AGING = 11;
  localparam int PH_ACC_LOOP = 12;
  localparam int PH_ACC_XOR = 13;
  localparam int PH_ACC_NEAR = 14;
  localparam int PH_N = 15;

  int e0;
  int ra_age0;
  int fill_round;
  int rand_round;

  // Reset cycles before a phase, 0 for none
  function automatic int phase_reset(int ph);
    case (ph)
      PH_RANDOM: return (rand_round == 0) ? 3 : 0;
      PH_RESET: return 2;
      PH_FULL_FILL, PH_FULL_DRAIN: return (ph == PH_FULL_FILL && fill_round == 0) ? 1 : 0;
      PH_BTB, PH_RAS: return 0;
      default: return 1;
    endcase
  endfunction

  // Program and knobs of a phase; returns its length in cycles
  function automatic int phase_setup(int ph);
    case (ph)
      PH_RANDOM: begin
        // New code every round, over predictor contents trained on the old code
        if (rand_round == 0) e0 = errors;
        for (int h = 0; h < NUM_HARTS; h++) prog.random_region(h, (rand_round * 2 + h) * 100, rnd);
        if (rand_round == 0) for (int h = 0; h < NUM_HARTS; h++) arch_reset(h);
        return 5000;
      end
      PH_RESET: begin
        e0 = errors;
        return 5000;
      end
      PH_FULL_FILL: begin
        if (fill_round == 0) begin
          e0 = errors;
          for (int h = 0; h < NUM_HARTS; h++) prog.dense_region(h);
          for (int h = 0; h < NUM_HARTS; h++) arch_reset(h);
        end
        f3_stall_seen = 0;
        p_ex = 0;
        return (fill_round == 0) ? INIT_CYCLES + 300 : 300;
      end
      PH_FULL_DRAIN: begin
        if (!f3_stall_seen) fail("queue never reached its stall level");
        p_ex = 80;
        return 600;
      end
      PH_SHARED: begin
        e0 = errors;
        region_of[1] = 0;
        for (int h = 0; h < NUM_HARTS; h++) arch_reset(h);
        p_flush = 4;
        ex_delay_min = 2;
        ex_delay_span = 4;
        return 6000;
      end
      PH_BTB_WARM: begin
        e0 = errors;
        quiet();
        prog.btb_region(0);
        fetch_on[1] = 0;
        arch_reset(0);
        return INIT_CYCLES + 40;
      end
      PH_BTB: begin
        check_f2_used = 1;
        return 1500;
      end
      PH_RAS_WARM: begin
        e0 = errors;
        quiet();
        prog.ras_region(0);
        fetch_on[1] = 0;
        arch_reset(0);
        ex_delay_min = 4;
        ex_delay_span = 8;
        wp_follow = 1;
        return INIT_CYCLES + 1500;
      end
      PH_RAS: begin
        check_ras = 1;
        return 5000;
      end
      PH_THRASH, PH_PRESSURE: begin
        e0 = errors;
        quiet();
        p_flush = 1;
        for (int h = 0; h < NUM_HARTS; h++) begin
          if (ph == PH_THRASH) prog.thrash_region(h);
          else prog.pressure_region(h);
        end
        for (int h = 0; h < NUM_HARTS; h++) arch_reset(h);
        for (int h = 0; h < NUM_HARTS; h++)
        next_pc[h] = prog.block_pc(region_of[h], ph == PH_THRASH ? 0 : 16, 0);
        for (int h = 0; h < NUM_HARTS; h++) arch[h].pc = next_pc[h];
        for (int h = 0; h < NUM_HARTS; h++) arch_comm[h].pc = next_pc[h];
        ex_delay_min  = 2;
        ex_delay_span = 6;
        return INIT_CYCLES + (ph == PH_THRASH ? 4000 : 12000);
      end
      PH_AGING: begin
        // The checkpoint holds the empty history of the first cycle after reset
        e0 = errors;
        raw_mode = 1;
        raw_state = 15;
        raw_n = 0;
        raw_pos = 0;
        raw_round = 0;
        raw_active = 1;
        ra_age0 = model.n_age;
        return INIT_CYCLES + 12000;
      end
      PH_ACC_LOOP, PH_ACC_XOR, PH_ACC_NEAR: begin
        e0 = errors;
        quiet();
        if (ph == PH_ACC_LOOP) begin
          // The loop on hart 0, and with two harts the correlated branch on hart 1 at the same time
          prog.loop7_region(0, 100);
          watch_id[0] = 100;
          if (NUM_HARTS == 2) begin
            prog.xor_region(1, 110, 2);
            watch_id[1] = 112;
          end
        end else begin
          prog.xor_region(0, 110, ph == PH_ACC_XOR ? 2 : 0);
          watch_id[0] = 112;
          fetch_on[1] = 0;
        end
        for (int h = 0; h < NUM_HARTS; h++) arch_reset(h);
        watch_warm = 600;
        ex_delay_min = 2;
        ex_delay_span = 3;
        return INIT_CYCLES + 8000;
      end
      default: return 0;
    endcase
  endfunction

  // Whether an accuracy phase needs more samples
  function automatic bit phase_more(int ph, int extra);
    if (ph != PH_ACC_LOOP && ph != PH_ACC_XOR && ph != PH_ACC_NEAR) return 0;
    if (extra >= 60000) return 0;
    for (int h = 0; h < NUM_HARTS; h++) if (watch_id[h] >= 0 && watch_n[h] < 800) return 1;
    return 0;
  endfunction

  // Results of a phase
  function automatic void phase_end(int ph);
    case (ph)
      PH_RANDOM: begin
        rand_round++;
        if (rand_round < 4) return;
        $display(
            "jc_bp_env[%0d] random: %0d commits, %0d mispredicts, %0d repairs and %0d flushes checked, %0d restores",
            NUM_HARTS, commits, mispredicts, repairs_checked, flushes_checked, restores);
        $display("jc_bp_env[%0d] random: returns exact %0d of %0d (%0.1f%%)", NUM_HARTS,
                 ras_rand_ok, ras_rand_n, pct(ras_rand_ok, ras_rand_n));
        report("random traffic", e0);
      end
      PH_RESET: report("reset in traffic", e0);
      PH_FULL_DRAIN: begin
        fill_round++;
        if (fill_round == 3) begin
          report("queue full", e0);
          defaults();
        end
      end
      PH_SHARED: begin
        report("shared code, short resolution", e0);
        defaults();
      end
      PH_BTB: begin
        check_f2_used = 0;
        $display(
            "jc_bp_env[%0d] btb: F2 hits with the trained target %0d of %0d, F2 kept by F3 %0d of %0d",
            NUM_HARTS, btb_ok, btb_n, f2_used_ok, f2_used_n);
        if (btb_n < 100 || f2_used_n < 100) fail("too few target buffer checks");
        report("target buffer and F2", e0);
        defaults();
      end
      PH_RAS: begin
        check_ras = 0;
        $display("jc_bp_env[%0d] ras: returns exact %0d of %0d, %0d mispredicts", NUM_HARTS,
                 ras_ok, ras_n, mispredicts);
        if (ras_n < 200) fail("too few return checks");
        report("return stack", e0);
        defaults();
      end
      PH_AGING: begin
        raw_mode = 0;
        $display("jc_bp_env[%0d] aging: %0d trainings, %0d failed allocations aged the rows",
                 NUM_HARTS, raw_n, model.n_age - ra_age0);
        if (model.n_age == ra_age0) fail("no failed allocation");
        report("tagged row aging", e0);
        defaults();
      end
      PH_THRASH: begin
        report("target buffer set thrash", e0);
        defaults();
      end
      PH_PRESSURE: begin
        report("tagged table pressure", e0);
        defaults();
      end
      PH_ACC_LOOP, PH_ACC_XOR, PH_ACC_NEAR: begin
        for (int h = 0; h < NUM_HARTS; h++) begin
          string what;
          real   tage;
          real   bim;
          if (watch_id[h] < 0) continue;
          what = (watch_id[h] == 100) ? "loop of period 7" :
              (ph == PH_ACC_NEAR ? "xor of the two preceding blocks, measured only" :
               "xor of two branches two blocks earlier");
          tage = pct(watch_tage_ok[h], watch_n[h]);
          bim = pct(watch_bim_ok[h], watch_n[h]);
          $display("jc_bp_env[%0d] accuracy hart %0d, %s: TAGE %0.1f%%, bimodal %0.1f%% over %0d",
                   NUM_HARTS, h, what, tage, bim, watch_n[h]);
          if (ph != PH_ACC_NEAR) begin
            if (watch_n[h] < 800) fail("too few accuracy samples");
            if (tage < 95.0) fail($sformatf("TAGE accuracy %0.1f%% below 95%%", tage));
            if (bim >= 95.0) fail($sformatf("bimodal accuracy %0.1f%% reaches 95%%", bim));
          end
        end
        report(ph == PH_ACC_NEAR ? "accuracy run, preceding blocks" : "accuracy", e0);
        defaults();
      end
      default:  ;
    endcase
  endfunction

  // Phase order: the queue phases repeat three times
  function automatic int next_phase(int ph);
    if (ph == PH_RANDOM && rand_round < 4) return PH_RANDOM;
    if (ph == PH_FULL_DRAIN && fill_round < 3) return PH_FULL_FILL;
    if (ph == PH_ACC_LOOP && NUM_HARTS == 2) return PH_ACC_NEAR;
    return ph + 1;
  endfunction

  initial begin
    int ph;
    int len;
    int extra;
    done = 0;
    passed = 0;
    failed = 0;
    errors = 0;
    checks = 0;
    cycle = 0;
    mispredicts = 0;
    repairs_checked = 0;
    flushes_checked = 0;
    restores = 0;
    commits = 0;
    ras_n = 0;
    ras_ok = 0;
    ras_rand_n = 0;
    ras_rand_ok = 0;
    btb_n = 0;
    btb_ok = 0;
    f2_used_n = 0;
    f2_used_ok = 0;
    fill_round = 0;
    rand_round = 0;
    model = new(NUM_HARTS);
    rnd = new(SEED * 1000 + NUM_HARTS);
    prog = new();
    defaults();
    rst_n = 0;
    drive_idle();

    // Every phase, with traffic from the first cycle after each reset
    ph = 0;
    while (ph < PH_N) begin
      if (phase_reset(ph) != 0) do_reset(phase_reset(ph));
      len   = phase_setup(ph);
      extra = 0;
      while (len > 0 || phase_more(
          ph, extra
      )) begin
        step();
        if (jc_sva_pkg::failures != 0 && errors == 0) fail("a bound checker failed");
        if (len > 0) len--;
        else extra++;
      end
      phase_end(ph);
      ph = next_phase(ph);
    end

    // Park the design in reset while the other environment runs on
    @(negedge clk);
    drive_idle();
    rst_n = 0;
    if (jc_sva_pkg::failures != 0) fail($sformatf("%0d checker failures", jc_sva_pkg::failures));
    $display(
        "jc_bp_env[%0d] events: %0d tagged allocations, %0d agings, %0d target allocations, %0d recent-allocation hits, %0d row bypasses",
        NUM_HARTS, model.n_alloc, model.n_age, model.n_btb_alloc, model.n_btb_filter,
        model.n_bypass);
    $display("jc_bp_env[%0d]: %0d checks, %0d errors", NUM_HARTS, checks, errors);
    if (errors != 0 && failed == 0) failed = 1;
    done = 1;
  end

endmodule
