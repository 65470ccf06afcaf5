// jc_ex unit testbench

module jc_ex_tb;

  import jc_ex_ref_pkg::*;
  import jc_ex_env_pkg::*;

  // Clock, reset and DUT ports
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic brk_valid_i;
  logic brk_mispredict_i;
  logic [3:0] brk_tag_i;
  logic flush_valid_i;
  logic [0:0] flush_hart_i;

  logic p0_valid_i;
  logic [3:0] p0_fu_i;
  logic [4:0] p0_op_i;
  logic p0_word_i;
  logic [63:0] p0_rs1_i;
  logic [63:0] p0_rs2_i;
  logic [31:0] p0_imm_i;
  logic p0_use_imm_i;
  logic [40:0] p0_pc_i;
  logic [7:0] p0_prd_i;
  logic p0_rd_we_i;
  logic [6:0] p0_rob_id_i;
  logic [0:0] p0_hart_i;
  logic [15:0] p0_br_mask_i;

  logic p1_valid_i;
  logic [4:0] p1_op_i;
  logic [63:0] p1_rs1_i;
  logic [63:0] p1_rs2_i;
  logic [31:0] p1_imm_i;
  logic [40:0] p1_pc_i;
  logic p1_rvc_i;
  logic p1_pred_taken_i;
  logic [40:0] p1_pred_target_i;
  logic [5:0] p1_bpq_i;
  logic p1_call_i;
  logic p1_ret_i;
  logic [7:0] p1_prd_i;
  logic p1_rd_we_i;
  logic [6:0] p1_rob_id_i;
  logic [0:0] p1_hart_i;
  logic [15:0] p1_br_mask_i;
  logic [3:0] p1_br_tag_i;

  logic p2_valid_i;
  logic [3:0] p2_fu_i;
  logic [4:0] p2_op_i;
  logic p2_word_i;
  logic [63:0] p2_rs1_i;
  logic [63:0] p2_rs2_i;
  logic [31:0] p2_imm_i;
  logic p2_use_imm_i;
  logic [40:0] p2_pc_i;
  logic [7:0] p2_prd_i;
  logic p2_rd_we_i;
  logic [6:0] p2_rob_id_i;
  logic [0:0] p2_hart_i;
  logic [15:0] p2_br_mask_i;

  logic p3_valid_i;
  logic [4:0] p3_op_i;
  logic p3_word_i;
  logic [63:0] p3_rs1_i;
  logic [63:0] p3_rs2_i;
  logic [31:0] p3_imm_i;
  logic p3_use_imm_i;
  logic [40:0] p3_pc_i;
  logic [7:0] p3_prd_i;
  logic p3_rd_we_i;
  logic [6:0] p3_rob_id_i;
  logic [0:0] p3_hart_i;
  logic [15:0] p3_br_mask_i;

  logic p0_wb_valid_o;
  logic [7:0] p0_wb_prd_o;
  logic [63:0] p0_wb_data_o;
  logic p0_cmp_valid_o;
  logic [6:0] p0_rob_id_o;
  logic [0:0] p0_hart_o;
  logic p1_wb_valid_o;
  logic [7:0] p1_wb_prd_o;
  logic [63:0] p1_wb_data_o;
  logic p1_cmp_valid_o;
  logic [6:0] p1_rob_id_o;
  logic [0:0] p1_hart_o;
  logic p2_wb_valid_o;
  logic [7:0] p2_wb_prd_o;
  logic [63:0] p2_wb_data_o;
  logic p2_cmp_valid_o;
  logic [6:0] p2_rob_id_o;
  logic [0:0] p2_hart_o;
  logic p3_wb_valid_o;
  logic [7:0] p3_wb_prd_o;
  logic [63:0] p3_wb_data_o;
  logic p3_cmp_valid_o;
  logic [6:0] p3_rob_id_o;
  logic [0:0] p3_hart_o;

  logic res_valid_o;
  logic res_mispredict_o;
  logic [3:0] res_tag_o;
  logic [0:0] res_hart_o;
  logic [6:0] res_rob_id_o;
  logic [40:0] res_redirect_pc_o;
  logic res_taken_o;
  logic [40:0] res_target_o;
  logic [63:0] res_address_o;
  logic [5:0] res_bpq_o;
  logic res_call_o;
  logic res_ret_o;
  logic [1:0] res_kind_o;

  logic mul_wkup_valid_o;
  logic [7:0] mul_wkup_prd_o;
  logic div_busy_o;
  logic div_wb_req_o;
  logic div_wkup_valid_o;
  logic [7:0] div_wkup_prd_o;

  jc_ex u_dut (.*);

  bind jc_ex jc_ex_checker u_jc_ex_checker (.*);

  // The resolution drives the kill bus, as in the core
  assign brk_valid_i = res_valid_o;
  assign brk_mispredict_i = res_mispredict_o;
  assign brk_tag_i = res_tag_o;

  always #5 clk_i = ~clk_i;

  jc_ex_env env;

  // Drive one port from an issued operation
  task automatic drive(input int port, input uop_t uop);
    case (port)
      0: begin
        p0_valid_i = uop.valid;
        p0_fu_i = uop.fu;
        p0_op_i = uop.op;
        p0_word_i = uop.word;
        p0_rs1_i = uop.rs1;
        p0_rs2_i = uop.rs2;
        p0_imm_i = uop.imm;
        p0_use_imm_i = uop.use_imm;
        p0_pc_i = uop.pc;
        p0_prd_i = uop.prd;
        p0_rd_we_i = uop.rd_we;
        p0_rob_id_i = uop.rob_id;
        p0_hart_i = uop.hart;
        p0_br_mask_i = uop.mask;
      end
      1: begin
        p1_valid_i = uop.valid;
        p1_op_i = uop.op;
        p1_rs1_i = uop.rs1;
        p1_rs2_i = uop.rs2;
        p1_imm_i = uop.imm;
        p1_pc_i = uop.pc;
        p1_rvc_i = uop.rvc;
        p1_pred_taken_i = uop.pred_taken;
        p1_pred_target_i = uop.pred_target;
        p1_bpq_i = uop.bpq;
        p1_call_i = uop.call;
        p1_ret_i = uop.ret;
        p1_prd_i = uop.prd;
        p1_rd_we_i = uop.rd_we;
        p1_rob_id_i = uop.rob_id;
        p1_hart_i = uop.hart;
        p1_br_mask_i = uop.mask;
        p1_br_tag_i = uop.tag;
      end
      2: begin
        p2_valid_i = uop.valid;
        p2_fu_i = uop.fu;
        p2_op_i = uop.op;
        p2_word_i = uop.word;
        p2_rs1_i = uop.rs1;
        p2_rs2_i = uop.rs2;
        p2_imm_i = uop.imm;
        p2_use_imm_i = uop.use_imm;
        p2_pc_i = uop.pc;
        p2_prd_i = uop.prd;
        p2_rd_we_i = uop.rd_we;
        p2_rob_id_i = uop.rob_id;
        p2_hart_i = uop.hart;
        p2_br_mask_i = uop.mask;
      end
      default: begin
        p3_valid_i = uop.valid;
        p3_op_i = uop.op;
        p3_word_i = uop.word;
        p3_rs1_i = uop.rs1;
        p3_rs2_i = uop.rs2;
        p3_imm_i = uop.imm;
        p3_use_imm_i = uop.use_imm;
        p3_pc_i = uop.pc;
        p3_prd_i = uop.prd;
        p3_rd_we_i = uop.rd_we;
        p3_rob_id_i = uop.rob_id;
        p3_hart_i = uop.hart;
        p3_br_mask_i = uop.mask;
      end
    endcase
  endtask

  task automatic drive_idle();
    for (int port = 0; port < PORTS; port++) drive(port, no_uop());
    flush_valid_i = 1'b0;
    flush_hart_i  = 1'b0;
  endtask

  // Sample the outputs and the kill bus of this cycle
  function automatic sample_t sample ();
    sample_t o;
    o.cmp_valid = '{p0_cmp_valid_o, p1_cmp_valid_o, p2_cmp_valid_o, p3_cmp_valid_o};
    o.wb_valid = '{p0_wb_valid_o, p1_wb_valid_o, p2_wb_valid_o, p3_wb_valid_o};
    o.wb_prd = '{p0_wb_prd_o, p1_wb_prd_o, p2_wb_prd_o, p3_wb_prd_o};
    o.wb_data = '{p0_wb_data_o, p1_wb_data_o, p2_wb_data_o, p3_wb_data_o};
    o.rob_id = '{p0_rob_id_o, p1_rob_id_o, p2_rob_id_o, p3_rob_id_o};
    o.hart = '{p0_hart_o, p1_hart_o, p2_hart_o, p3_hart_o};
    o.res_valid = res_valid_o;
    o.res_mispredict = res_mispredict_o;
    o.res_tag = res_tag_o;
    o.res_hart = res_hart_o;
    o.res_rob_id = res_rob_id_o;
    o.res_redirect_pc = res_redirect_pc_o;
    o.res_taken = res_taken_o;
    o.res_target = res_target_o;
    o.res_bpq = res_bpq_o;
    o.res_call = res_call_o;
    o.res_ret = res_ret_o;
    o.res_kind = res_kind_o;
    o.mul_wkup_valid = mul_wkup_valid_o;
    o.mul_wkup_prd = mul_wkup_prd_o;
    o.div_busy = div_busy_o;
    o.div_wb_req = div_wb_req_o;
    o.div_wkup_valid = div_wkup_valid_o;
    o.div_wkup_prd = div_wkup_prd_o;
    o.brk_valid = brk_valid_i;
    o.brk_mispredict = brk_mispredict_i;
    o.brk_tag = brk_tag_i;
    o.flush_valid = flush_valid_i;
    o.flush_hart = flush_hart_i;
    return o;
  endfunction

  function automatic bit any_output();
    return p0_cmp_valid_o || p1_cmp_valid_o || p2_cmp_valid_o || p3_cmp_valid_o ||
        res_valid_o || div_busy_o || div_wb_req_o || mul_wkup_valid_o || div_wkup_valid_o;
  endfunction

  // One clock cycle: drive EX, then model and check the cycle
  task automatic step();
    @(negedge clk_i);
    env.cycle++;
    for (int port = 0; port < PORTS; port++) drive(port, env.stage_ex[port]);
    flush_valid_i = env.kills_on && (env.rnd(1000) < env.flush_permille);
    flush_hart_i  = 1'(env.rnd(HARTS_N));
    #1;
    env.cycle_end(sample ());
  endtask

  // Reset in mid-traffic, then issue on every port in the first cycle after it
  task automatic reset_in_traffic();
    uop_t given;
    @(negedge clk_i);
    #2 rst_ni = 1'b0;
    env.resets++;
    #1;
    if (any_output()) env.fail("output active right after reset assertion");
    env.clear();
    drive_idle();
    repeat (3) begin
      @(negedge clk_i);
      env.cycle++;
      if (any_output()) env.fail("output active in reset");
    end
    env.allocate_tags();
    env.allocate_tags();
    env.select_ops(sample ());
    env.select_ops(sample ());
    // A multiply and a divide arrive with the ALU operations
    env.stage_ex[0] = env.new_mul(1'b0, given);
    env.stage_ex[2] = env.new_div(1'b0, given);
    env.div_sel_ex  = 1'b1;
    env.stage_rr[2] = env.new_alu();
    env.div_sel_rr  = 1'b0;
    @(posedge clk_i);
    #2 rst_ni = 1'b1;
  endtask

  task automatic run(input int cycles);
    for (int count = 0; count < cycles; count++) begin
      step();
      if (env.errors > ERROR_LIMIT) $fatal(1, "jc_ex_tb: too many errors");
    end
  endtask

  // Run until the model holds nothing
  task automatic drain();
    env.issue_on = 1'b0;
    for (int count = 0; count < 200 && env.pending(); count++) step();
    env.issue_on = 1'b1;
  endtask

  initial begin
    int seed;
    int cycles;
    env = new();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    env.rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) << 17) ^ 64'(seed);
    for (int warm = 0; warm < 8; warm++) void'(env.rnd64());
    $display("jc_ex_tb: seed %0d, %0d random cycles", seed, cycles);

    env.cycle = 0;
    env.errors = 0;
    env.kills_on = 1'b0;
    env.issue_on = 1'b1;
    env.flush_permille = 0;
    env.clear();
    env.build_directed();
    drive_idle();
    #1 rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;

    // Directed corners without kills
    $display("jc_ex_tb: directed phase, %0d multiplies and %0d divides queued",
             env.directed_mul.size(), env.directed_div.size());
    while (env.directed_mul.size() != 0 || env.directed_div.size() != 0) run(1);
    drain();
    $display(
        "jc_ex_tb: directed phase done at cycle %0d, %0d ALU, %0d branch, %0d multiply, %0d divide checked",
        env.cycle, env.checked[KIND_ALU], env.checked[KIND_BRU], env.checked[KIND_MUL],
        env.checked[KIND_DIV]);

    // Random traffic with branch kills, hart flushes and resets
    env.kills_on = 1'b1;
    env.flush_permille = 8;
    run(cycles / 2);
    reset_in_traffic();
    run(cycles / 4);
    reset_in_traffic();
    run(cycles / 4);
    drain();
    if (env.pending()) env.fail("operations still in flight after the drain");

    env.summary();
    $display("jc_ex_tb: %0d passed, %0d failed", env.errors == 0 ? env.passed() : 0, env.errors);
    if (env.errors != 0) $fatal(1, "jc_ex_tb: %0d errors", env.errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    int limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 400000;
    repeat (limit) @(posedge clk_i);
    $fatal(1, "jc_ex_tb: watchdog expired after %0d cycles", limit);
  end

endmodule
