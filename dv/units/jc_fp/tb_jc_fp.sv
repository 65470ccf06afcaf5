// jc_fp unit testbench

module tb_jc_fp;

  localparam int NUM_HARTS = 2;
  localparam int PIPE_LAT = 5;
  localparam int TAGS = 16;
  localparam int CATS = 24;
  localparam longint WATCHDOG = 400000;
  localparam int REPORT_EVERY = 5000;
  localparam int MAX_PRINT = 20;

  // Operation codes of the vectors, from the shared include
  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  // Clock, reset and DUT ports
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic brk_valid_i;
  logic brk_mispredict_i;
  logic [3:0] brk_tag_i;
  logic flush_valid_i;
  logic [0:0] flush_hart_i;
  logic [NUM_HARTS*3-1:0] frm_i;
  logic p6_valid_i;
  logic [3:0] p6_fu_i;
  logic [4:0] p6_op_i;
  logic p6_fmt_i;
  logic [2:0] p6_rm_i;
  logic [1:0] p6_cvt_i;
  logic [63:0] p6_rs1_i;
  logic [63:0] p6_rs2_i;
  logic [63:0] p6_rs3_i;
  logic [7:0] p6_prd_i;
  logic p6_rd_we_i;
  logic [6:0] p6_rob_id_i;
  logic [0:0] p6_hart_i;
  logic [15:0] p6_br_mask_i;
  logic p6_fp_cmp_valid_o;
  logic p6_fp_wb_valid_o;
  logic [7:0] p6_fp_wb_prd_o;
  logic [63:0] p6_fp_wb_data_o;
  logic [4:0] p6_fp_fflags_o;
  logic p6_fp_illegal_o;
  logic [6:0] p6_fp_rob_id_o;
  logic [0:0] p6_fp_hart_o;
  logic p6_int_cmp_valid_o;
  logic p6_int_wb_valid_o;
  logic [7:0] p6_int_wb_prd_o;
  logic [63:0] p6_int_wb_data_o;
  logic [4:0] p6_int_fflags_o;
  logic p6_int_illegal_o;
  logic [6:0] p6_int_rob_id_o;
  logic [0:0] p6_int_hart_o;
  logic pipe_fp_wkup_valid_o;
  logic pipe_int_wkup_valid_o;
  logic [7:0] pipe_wkup_prd_o;
  logic int_wb_req_o;
  logic fdiv_busy_o;
  logic fdiv_wb_req_o;
  logic fdiv_wkup_valid_o;
  logic [7:0] fdiv_wkup_prd_o;

  jc_fp #(.NUM_HARTS(NUM_HARTS)) u_dut (.*);

  bind jc_fp jc_fp_checker u_jc_fp_checker (.*);

  always #5 clk_i = !clk_i;

  // Vectors
  int unsigned n_vec;
  logic [3:0] v_fu[$];
  logic [4:0] v_op[$];
  logic v_fmt[$];
  logic [2:0] v_rm[$];
  logic [1:0] v_cvt[$];
  logic [2:0] v_frm[$];
  logic [63:0] v_rs1[$];
  logic [63:0] v_rs2[$];
  logic [63:0] v_rs3[$];
  logic [63:0] v_res[$];
  logic [4:0] v_flags[$];
  logic v_int[$];
  logic v_ill[$];
  int v_cat[$];
  string cat_name[CATS];

  // Operations in flight
  typedef struct {
    int vec;
    int rob;
    int hart;
    logic [15:0] mask;
    longint e;
    longint w;
    bit div;
    bit int_dest;
    bit rd_we;
    logic [7:0] prd;
    bit killed;
    longint killed_at;
  } op_t;

  op_t inflight[$];
  int pipe_q[$];
  int div_q[$];

  // Counters
  longint cyc = 0;
  int pass_cat[CATS];
  int fail_cat[CATS];
  int passed = 0;
  int failed = 0;
  int printed = 0;
  int kills = 0;
  int issued = 0;
  int next_rob = 0;
  int resets_done = 0;
  longint reset_at[2];

  // Issue-rule history
  bit req_hist[2];
  bit busy_hist[2];
  bit div_hist[2];

  // Branch tags: live ones may be in masks; resolving frees them
  bit tag_live[TAGS];

  // Random numbers, identical on every simulator
  longint unsigned rng_state;

  function automatic longint unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int rnd_below(int limit);
    return int'(rnd() % longint'(limit));
  endfunction

  function automatic bit chance(int per_mille);
    return rnd_below(1000) < per_mille;
  endfunction

  task automatic fail(string text);
    failed++;
    if (printed < MAX_PRINT) begin
      $display("tb_jc_fp: MISMATCH cycle %0d: %s", cyc, text);
      printed++;
    end
  endtask

  // Vector file
  task automatic load(string path, string cats);
    int fd;
    int got;
    logic [3:0] fu;
    logic [4:0] op;
    logic fmt;
    logic [2:0] rm;
    logic [1:0] cvt;
    logic [2:0] frm;
    logic [63:0] rs1, rs2, rs3, res;
    logic [7:0] flags;
    logic intd, ill;
    logic [7:0] cat;
    fd = $fopen(cats, "r");
    if (fd == 0) $fatal(1, "tb_jc_fp: cannot open %s", cats);
    for (int i = 0; i < CATS; i++) begin
      got = $fscanf(fd, "%s", cat_name[i]);
      if (got != 1) $fatal(1, "tb_jc_fp: short category list in %s", cats);
    end
    $fclose(fd);
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_jc_fp: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          fu,
          op,
          fmt,
          rm,
          cvt,
          frm,
          rs1,
          rs2,
          rs3,
          res,
          flags,
          intd,
          ill,
          cat
      );
      if (got == 14) begin
        v_fu.push_back(fu);
        v_op.push_back(op);
        v_fmt.push_back(fmt);
        v_rm.push_back(rm);
        v_cvt.push_back(cvt);
        v_frm.push_back(frm);
        v_rs1.push_back(rs1);
        v_rs2.push_back(rs2);
        v_rs3.push_back(rs3);
        v_res.push_back(res);
        v_flags.push_back(flags[4:0]);
        v_int.push_back(intd);
        v_ill.push_back(ill);
        v_cat.push_back(int'(cat));
      end else if (got > 0) begin
        $fatal(1, "tb_jc_fp: unparsed line %0d in %s", v_fu.size() + 1, path);
      end
    end
    $fclose(fd);
    n_vec = v_fu.size();
    if (n_vec == 0) $fatal(1, "tb_jc_fp: no vectors in %s", path);
  endtask

  function automatic int div_latency(int vec);
    int iters;
    if (!v_fmt[vec]) iters = 13;
    else if (v_op[vec] == OP_FDIV_SQRT) iters = 28;
    else iters = 27;
    return iters + 5;
  endfunction

  function automatic void requeue(int vec);
    if (v_fu[vec] == FU_FDIV) div_q.push_back(vec);
    else pipe_q.push_back(vec);
  endfunction

  // Kill bus for this cycle, applied to the model
  task automatic drive_kills();
    int live[$];
    brk_valid_i = 1'b0;
    brk_mispredict_i = 1'b0;
    brk_tag_i = '0;
    flush_valid_i = 1'b0;
    flush_hart_i = '0;
    for (int t = 0; t < TAGS; t++) if (tag_live[t]) live.push_back(t);
    if (live.size() > 0 && chance(60)) begin
      brk_valid_i = 1'b1;
      brk_mispredict_i = chance(250);
      brk_tag_i = 4'(live[rnd_below(live.size())]);
    end
    if (chance(4)) begin
      flush_valid_i = 1'b1;
      flush_hart_i  = 1'(rnd_below(NUM_HARTS));
    end
  endtask

  function automatic bit hit(logic [15:0] mask, int hart);
    return (brk_valid_i && brk_mispredict_i && mask[brk_tag_i]) ||
        (flush_valid_i && (flush_hart_i == 1'(hart)));
  endfunction

  task automatic apply_kills();
    foreach (inflight[i]) begin
      if (!inflight[i].killed && inflight[i].w >= cyc && hit(
              inflight[i].mask, inflight[i].hart
          )) begin
        inflight[i].killed = 1'b1;
        inflight[i].killed_at = cyc;
        kills++;
        requeue(inflight[i].vec);
      end
      if (brk_valid_i && !brk_mispredict_i) inflight[i].mask[brk_tag_i] = 1'b0;
    end
  endtask

  // Issue one operation or none, under the select rules
  task automatic drive_issue(bit force_issue);
    int  vec = -1;
    bit  div_ok = !busy_hist[1] && !div_hist[0] && !div_hist[1];
    op_t op;
    p6_valid_i = 1'b0;
    p6_fu_i = 4'(rnd());
    p6_op_i = 5'(rnd());
    p6_fmt_i = 1'(rnd());
    p6_rm_i = 3'(rnd());
    p6_cvt_i = 2'(rnd());
    p6_rs1_i = rnd();
    p6_rs2_i = rnd();
    p6_rs3_i = rnd();
    p6_prd_i = 8'(rnd());
    p6_rd_we_i = 1'(rnd());
    p6_rob_id_i = 7'(rnd());
    p6_hart_i = 1'(rnd());
    p6_br_mask_i = 16'(rnd());
    frm_i = 6'(rnd());
    if (!force_issue && chance(100)) return;
    if (div_ok && div_q.size() > 0 && chance(900)) begin
      vec = div_q.pop_front();
    end else if (pipe_q.size() > 0) begin
      if (v_int[pipe_q[0]] || !req_hist[1]) vec = pipe_q.pop_front();
    end
    if (vec < 0) return;
    op.vec   = vec;
    op.rob   = next_rob;
    next_rob = (next_rob + 1) % 128;
    op.hart  = rnd_below(NUM_HARTS);
    op.mask  = '0;
    for (int t = 0; t < TAGS; t++) if (tag_live[t] && chance(400)) op.mask[t] = 1'b1;
    op.div = (v_fu[vec] == FU_FDIV);
    op.e = cyc;
    op.w = cyc + (op.div ? div_latency(vec) : PIPE_LAT);
    op.int_dest = v_int[vec];
    op.rd_we = op.int_dest ? chance(900) : chance(970);
    op.prd = 8'(rnd());
    op.killed = 1'b0;
    op.killed_at = 0;
    p6_valid_i = 1'b1;
    p6_fu_i = v_fu[vec];
    p6_op_i = v_op[vec];
    p6_fmt_i = v_fmt[vec];
    p6_rm_i = v_rm[vec];
    p6_cvt_i = v_cvt[vec];
    p6_rs1_i = v_rs1[vec];
    p6_rs2_i = v_rs2[vec];
    p6_rs3_i = v_rs3[vec];
    p6_prd_i = op.prd;
    p6_rd_we_i = op.rd_we;
    p6_rob_id_i = 7'(op.rob);
    p6_hart_i = 1'(op.hart);
    p6_br_mask_i = op.mask;
    frm_i[op.hart*3+:3] = v_frm[vec];
    issued++;
    if (hit(op.mask, op.hart)) begin
      op.killed = 1'b1;
      op.killed_at = cyc;
      kills++;
      requeue(vec);
    end
    if (brk_valid_i && !brk_mispredict_i) op.mask[brk_tag_i] = 1'b0;
    inflight.push_back(op);
  endtask

  // Tags resolved now are free from the next cycle, or at once taken by a new branch,
  // so that operations still carrying a stale bit meet a new mispredict of that tag
  task automatic update_tags();
    if (brk_valid_i) tag_live[brk_tag_i] = !brk_mispredict_i && chance(500);
    if (chance(200)) begin
      int t = rnd_below(TAGS);
      if (!tag_live[t] && !(brk_valid_i && brk_tag_i == 4'(t))) tag_live[t] = 1'b1;
    end
  endtask

  // Expected outputs of this cycle
  task automatic check_outputs();
    bit exp_fp = 0, exp_int = 0, exp_fwk = 0, exp_iwk = 0, exp_ireq = 0, exp_dreq = 0;
    bit exp_dwk = 0, exp_busy = 0;
    int fp_i = -1, int_i = -1;
    logic [7:0] fwk_prd = 'x, iwk_prd = 'x, dwk_prd = 'x;
    foreach (inflight[i]) begin
      op_t op = inflight[i];
      bit  alive_now = !op.killed;
      bit  alive_before = !op.killed || (op.killed_at >= cyc);
      if (alive_now && op.w == cyc) begin
        if (op.int_dest) begin
          if (exp_int) fail("two integer completions expected in one cycle");
          exp_int = 1;
          int_i   = i;
        end else begin
          if (exp_fp) fail("two FP completions expected in one cycle");
          exp_fp = 1;
          fp_i   = i;
        end
      end
      if (!op.div && alive_now && op.rd_we && op.w - 2 == cyc) begin
        if (op.int_dest) begin
          exp_iwk = 1;
          iwk_prd = op.prd;
        end else begin
          exp_fwk = 1;
          fwk_prd = op.prd;
        end
      end
      if (!op.div && op.int_dest && alive_before && op.w - 3 == cyc) exp_ireq = 1;
      if (op.div && alive_before && op.w - 7 == cyc) exp_dreq = 1;
      if (op.div && alive_now && op.rd_we && op.w - 2 == cyc) begin
        exp_dwk = 1;
        dwk_prd = op.prd;
      end
      if (op.div && alive_before && cyc >= op.e + 1 && cyc <= op.w - 4) exp_busy = 1;
    end

    check_port(0, exp_fp, fp_i, p6_fp_cmp_valid_o, p6_fp_wb_valid_o, p6_fp_wb_prd_o,
               p6_fp_wb_data_o, p6_fp_fflags_o, p6_fp_illegal_o, p6_fp_rob_id_o, p6_fp_hart_o);
    check_port(1, exp_int, int_i, p6_int_cmp_valid_o, p6_int_wb_valid_o, p6_int_wb_prd_o,
               p6_int_wb_data_o, p6_int_fflags_o, p6_int_illegal_o, p6_int_rob_id_o, p6_int_hart_o);
    if (pipe_fp_wkup_valid_o !== exp_fwk || (exp_fwk && pipe_wkup_prd_o !== fwk_prd))
      fail($sformatf(
           "pipe FP wakeup %b/%h, expected %b/%h",
           pipe_fp_wkup_valid_o,
           pipe_wkup_prd_o,
           exp_fwk,
           fwk_prd
           ));
    if (pipe_int_wkup_valid_o !== exp_iwk || (exp_iwk && pipe_wkup_prd_o !== iwk_prd))
      fail($sformatf(
           "pipe integer wakeup %b/%h, expected %b/%h",
           pipe_int_wkup_valid_o,
           pipe_wkup_prd_o,
           exp_iwk,
           iwk_prd
           ));
    if (int_wb_req_o !== exp_ireq)
      fail($sformatf("int_wb_req_o %b, expected %b", int_wb_req_o, exp_ireq));
    if (fdiv_wb_req_o !== exp_dreq)
      fail($sformatf("fdiv_wb_req_o %b, expected %b", fdiv_wb_req_o, exp_dreq));
    if (fdiv_wkup_valid_o !== exp_dwk || (exp_dwk && fdiv_wkup_prd_o !== dwk_prd))
      fail($sformatf(
           "divide wakeup %b/%h, expected %b/%h",
           fdiv_wkup_valid_o,
           fdiv_wkup_prd_o,
           exp_dwk,
           dwk_prd
           ));
    if (fdiv_busy_o !== exp_busy)
      fail($sformatf("fdiv_busy_o %b, expected %b", fdiv_busy_o, exp_busy));
  endtask

  task automatic check_port(bit is_int, bit expected, int idx, logic cmp, logic wb, logic [7:0] prd,
                            logic [63:0] data, logic [4:0] flags, logic ill, logic [6:0] rob,
                            logic [0:0] hart);
    string port = is_int ? "integer" : "FP";
    op_t op;
    int vec;
    bit ok = 1;
    if (!expected) begin
      if (cmp !== 1'b0 || wb !== 1'b0)
        fail($sformatf(
             "%s completion %b (write %b) with none expected, ROB ID %0d", port, cmp, wb, rob));
      return;
    end
    op  = inflight[idx];
    vec = op.vec;
    if (cmp !== 1'b1 || rob !== 7'(op.rob) || hart !== 1'(op.hart) || wb !== op.rd_we ||
        (op.rd_we && prd !== op.prd) || ill !== v_ill[vec])
      ok = 0;
    if (!v_ill[vec] && (data !== v_res[vec] || flags !== v_flags[vec])) ok = 0;
    if (ok) begin
      passed++;
      pass_cat[v_cat[vec]]++;
      if (passed % REPORT_EVERY == 0)
        $display("tb_jc_fp: %0d of %0d vectors passed, cycle %0d", passed, n_vec, cyc);
    end else begin
      fail_cat[v_cat[vec]]++;
      fail($sformatf(
           {
             "%s port, %s fmt %0d rm %0d frm %0d cvt %0d rs1 %h rs2 %h rs3 %h: ",
             "got cmp %b rob %0d wb %b prd %h data %h flags %b illegal %b, ",
             "expected rob %0d wb %b prd %h data %h flags %b illegal %b"
           },
           port,
           cat_name[v_cat[vec]],
           v_fmt[vec],
           v_rm[vec],
           v_frm[vec],
           v_cvt[vec],
           v_rs1[vec],
           v_rs2[vec],
           v_rs3[vec],
           cmp,
           rob,
           wb,
           prd,
           data,
           flags,
           ill,
           op.rob,
           op.rd_we,
           op.prd,
           v_res[vec],
           v_flags[vec],
           v_ill[vec]
           ));
    end
  endtask

  // Drop finished operations
  task automatic retire();
    op_t keep[$];
    foreach (inflight[i]) if (inflight[i].w > cyc) keep.push_back(inflight[i]);
    inflight = keep;
  endtask

  // Reset in mid-traffic: every operation in flight is lost and issued again
  task automatic do_reset();
    rst_ni = 1'b0;
    foreach (inflight[i]) if (!inflight[i].killed) requeue(inflight[i].vec);
    inflight.delete();
    for (int t = 0; t < TAGS; t++) tag_live[t] = 1'b0;
    p6_valid_i = 1'b0;
    brk_valid_i = 1'b0;
    flush_valid_i = 1'b0;
    repeat (3) begin
      @(negedge clk_i);
      #1;
      if (p6_fp_cmp_valid_o !== 1'b0 || p6_int_cmp_valid_o !== 1'b0 || fdiv_busy_o !== 1'b0 ||
          fdiv_wb_req_o !== 1'b0 || int_wb_req_o !== 1'b0)
        fail("output active in reset");
    end
    rst_ni = 1'b1;
    req_hist = '{0, 0};
    busy_hist = '{0, 0};
    div_hist = '{0, 0};
    resets_done++;
    $display("tb_jc_fp: reset %0d in mid-traffic at cycle %0d", resets_done, cyc);
  endtask

  always @(posedge clk_i) cyc <= cyc + 1;

  initial begin
    string path;
    string cats;
    longint unsigned seed = 1;
    bit after_reset;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "tb_jc_fp: +vectors= missing");
    if (!$value$plusargs("categories=%s", cats)) $fatal(1, "tb_jc_fp: +categories= missing");
    void'($value$plusargs("seed=%d", seed));
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (seed * 64'h0000_0100_0000_01b3);
    if (rng_state == 0) rng_state = 1;
    load(path, cats);
    for (int i = 0; i < int'(n_vec); i++) requeue(i);
    reset_at[0] = longint'(n_vec / 3);
    reset_at[1] = longint'(2 * n_vec / 3);
    $display("tb_jc_fp: %0d vectors from %s, seed %0d", n_vec, path, seed);

    p6_valid_i = 1'b0;
    brk_valid_i = 1'b0;
    brk_mispredict_i = 1'b0;
    brk_tag_i = '0;
    flush_valid_i = 1'b0;
    flush_hart_i = '0;
    frm_i = '0;
    #1 rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    after_reset = 1;

    while (pipe_q.size() > 0 || div_q.size() > 0 || inflight.size() > 0) begin
      @(negedge clk_i);
      if (cyc > WATCHDOG) $fatal(1, "tb_jc_fp: watchdog at cycle %0d", cyc);
      if (resets_done < 2 && cyc >= reset_at[resets_done]) begin
        do_reset();
        after_reset = 1;
        continue;
      end
      drive_kills();
      apply_kills();
      drive_issue(after_reset);
      after_reset = 0;
      update_tags();
      #1;
      check_outputs();
      retire();
      req_hist[1]  = req_hist[0];
      req_hist[0]  = fdiv_wb_req_o;
      busy_hist[1] = busy_hist[0];
      busy_hist[0] = fdiv_busy_o;
      div_hist[1]  = div_hist[0];
      div_hist[0]  = p6_valid_i && (p6_fu_i == FU_FDIV);
    end

    for (int c = 0; c < CATS; c++)
    $display("tb_jc_fp: %-10s %6d passed, %0d failed", cat_name[c], pass_cat[c], fail_cat[c]);
    $display("tb_jc_fp: %0d issued, %0d killed, %0d resets, %0d cycles", issued, kills,
             resets_done, cyc);
    if (passed < int'(n_vec)) fail($sformatf("only %0d of %0d vectors completed", passed, n_vec));
    $display("tb_jc_fp: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_jc_fp: %0d mismatches", failed);
    $finish;
  end

endmodule
