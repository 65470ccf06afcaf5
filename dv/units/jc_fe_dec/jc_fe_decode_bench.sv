// Decode stage and instruction queue bench

module jc_fe_decode_bench #(
    parameter int NUM_HARTS = 2,
    parameter int CYCLES = 20000
) (
    input logic start_i,
    input logic [63:0] seed_i,
    output logic done_o,
    output int checks_o,
    output int errors_o
);

  import jc_fe_dec_tb_pkg::*;

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam int CINSN_W = 16;
  localparam int COUNT_W = $clog2(INSTQ_N + 1);
  localparam int POP_W = $clog2(DECODE_W + 1);
  localparam int MODEL_N = 64;

  logic clk;
  logic rst_n;
  logic [DECODE_W-1:0] de_valid;
  logic [HART_W-1:0] de_hart;
  logic [DECODE_W*INSN_W-1:0] de_insn;
  logic [DECODE_W-1:0] de_rvc;
  logic [DECODE_W*CINSN_W-1:0] de_cinsn;
  logic [DECODE_W*PC_W-1:0] de_pc;
  logic [DECODE_W-1:0] de_exc;
  logic [DECODE_W*CAUSE_W-1:0] de_cause;
  logic [DECODE_W-1:0] de_pred_taken;
  logic [DECODE_W*PC_W-1:0] de_pred_target;
  logic [DECODE_W*BPQ_IDX_W-1:0] de_bpq;
  logic [NUM_HARTS-1:0] de_ready;
  logic redirect_valid;
  logic [HART_W-1:0] redirect_hart;
  logic flush_valid;
  logic [HART_W-1:0] flush_hart;
  logic [NUM_HARTS*COUNT_W-1:0] iq_count;
  logic [NUM_HARTS-1:0] iq_full;
  logic [NUM_HARTS*DECODE_W-1:0] iq_valid;
  logic [NUM_HARTS*DECODE_W*DU_W-1:0] iq_uop;
  logic [HART_W-1:0] ren_pop_hart;
  logic [POP_W-1:0] ren_pop_count;

  jc_fe_decode #(
      .NUM_HARTS(NUM_HARTS)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .de_valid_i      (de_valid),
      .de_hart_i       (de_hart),
      .de_insn_i       (de_insn),
      .de_rvc_i        (de_rvc),
      .de_cinsn_i      (de_cinsn),
      .de_pc_i         (de_pc),
      .de_exc_i        (de_exc),
      .de_cause_i      (de_cause),
      .de_pred_taken_i (de_pred_taken),
      .de_pred_target_i(de_pred_target),
      .de_bpq_i        (de_bpq),
      .de_ready_o      (de_ready),
      .redirect_valid_i(redirect_valid),
      .redirect_hart_i (redirect_hart),
      .flush_valid_i   (flush_valid),
      .flush_hart_i    (flush_hart),
      .iq_count_o      (iq_count),
      .iq_full_o       (iq_full),
      .iq_valid_o      (iq_valid),
      .iq_uop_o        (iq_uop),
      .ren_pop_hart_i  (ren_pop_hart),
      .ren_pop_count_i (ren_pop_count)
  );

  // Reference queues
  logic [DU_W-1:0] model_mem[NUM_HARTS][MODEL_N];
  int model_head[NUM_HARTS];
  int model_count[NUM_HARTS];
  logic model_live;

  logic [63:0] state;
  int cycle;
  int phase_pop_percent;
  int errors;
  int checks;
  int failed_checks;

  // Events the run must reach
  int seen_full;
  int seen_stall;
  int seen_kill_push;
  int seen_pop4;
  int seen_push4;
  int seen_reset;
  int seen_flush;
  int seen_redirect;
  int seen_both_harts;
  int pushed;
  int popped;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Ready rises with the first clock edge out of reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_live <= 1'b0;
    else model_live <= 1'b1;
  end

  function automatic int rand_below(int limit);
    logic [63:0] value;
    value = next_random(state);
    return int'(value % 64'(limit));
  endfunction

  // Compare every registered output with the model; each hart's flags and each entry are one check
  task automatic check_outputs();
    string where;
    int errors_before;
    for (int hart = 0; hart < NUM_HARTS; hart++) begin
      where = $sformatf("harts=%0d cycle %0d hart %0d", NUM_HARTS, cycle, hart);
      errors_before = errors;
      checks++;
      if (int'(iq_count[hart*COUNT_W+:COUNT_W]) != model_count[hart]) begin
        $display("tb_jc_fe_dec: %s: count %0d, expected %0d", where,
                 iq_count[hart*COUNT_W+:COUNT_W], model_count[hart]);
        errors++;
      end
      if (iq_full[hart] !== (model_count[hart] == INSTQ_N)) begin
        $display("tb_jc_fe_dec: %s: full %b with %0d entries", where, iq_full[hart],
                 model_count[hart]);
        errors++;
      end
      if (de_ready[hart] !== (model_live && model_count[hart] <= INSTQ_N - DECODE_W)) begin
        $display("tb_jc_fe_dec: %s: ready %b with %0d entries", where, de_ready[hart],
                 model_count[hart]);
        errors++;
      end
      for (int slot = 0; slot < DECODE_W; slot++) begin
        if (iq_valid[hart*DECODE_W+slot] !== (model_count[hart] > slot)) begin
          $display("tb_jc_fe_dec: %s: slot %0d valid %b with %0d entries", where, slot,
                   iq_valid[hart*DECODE_W+slot], model_count[hart]);
          errors++;
        end
      end
      if (errors != errors_before) failed_checks++;
      for (int slot = 0; slot < DECODE_W && slot < model_count[hart]; slot++) begin
        checks++;
        if (report_uop(
                $sformatf(
                    "%s slot %0d", where, slot
                ),
                iq_uop[(hart*DECODE_W+slot)*DU_W+:DU_W],
                model_mem[hart][(model_head[hart]+slot)%MODEL_N]
            ) != 0) begin
          errors++;
          failed_checks++;
        end
      end
    end
  endtask

  // Drive one fetch group of random vectors
  task automatic drive_group(int hart, int size, output logic [DU_W-1:0] uops[DECODE_W]);
    int row;
    de_valid = '0;
    de_hart  = HART_W'(hart);
    for (int slot = 0; slot < DECODE_W; slot++) begin
      row = rand_below(vec_count);
      de_valid[slot] = (slot < size);
      de_rvc[slot] = vec(row, COL_IS16) [0];
      de_insn[slot*INSN_W+:INSN_W] = vec(row, COL_IS16) [0] ? vec(row, COL_EXPAND) [INSN_W-1:0] :
          vec(row, COL_ENC) [INSN_W-1:0];
      de_cinsn[slot*CINSN_W+:CINSN_W] = vec(row, COL_IS16) [0] ? vec(row, COL_ENC) [CINSN_W-1:0] :
          vec(row, COL_JUNK) [CINSN_W-1:0];
      de_pc[slot*PC_W+:PC_W] = vec(row, COL_PC) [PC_W-1:0];
      de_exc[slot] = vec(row, COL_EXC) [0];
      de_cause[slot*CAUSE_W+:CAUSE_W] = vec(row, COL_CAUSE) [CAUSE_W-1:0];
      de_pred_taken[slot] = vec(row, COL_PRED_TAKEN) [0];
      de_pred_target[slot*PC_W+:PC_W] = vec(row, COL_PRED_TARGET) [PC_W-1:0];
      de_bpq[slot*BPQ_IDX_W+:BPQ_IDX_W] = vec(row, COL_BPQ) [BPQ_IDX_W-1:0];
      uops[slot] = expected_uop(row);
    end
  endtask

  task automatic model_clear(int hart);
    model_head[hart]  = 0;
    model_count[hart] = 0;
  endtask

  initial begin
    logic [DU_W-1:0] uops[DECODE_W];
    int group_hart;
    int group_size;
    int pop_hart;
    int pop_count;
    int reset_cycles;
    logic [NUM_HARTS-1:0] kill;
    logic group_valid;
    logic ready;

    done_o = 1'b0;
    errors = 0;
    checks = 0;
    failed_checks = 0;
    {seen_full, seen_stall, seen_kill_push, seen_pop4, seen_push4} = '0;
    {seen_reset, seen_flush, seen_redirect, seen_both_harts, pushed, popped} = '0;
    rst_n = 1'b0;
    de_valid = '0;
    de_hart = '0;
    de_insn = '0;
    de_rvc = '0;
    de_cinsn = '0;
    de_pc = '0;
    de_exc = '0;
    de_cause = '0;
    de_pred_taken = '0;
    de_pred_target = '0;
    de_bpq = '0;
    redirect_valid = 1'b0;
    redirect_hart = '0;
    flush_valid = 1'b0;
    flush_hart = '0;
    ren_pop_hart = '0;
    ren_pop_count = '0;
    for (int hart = 0; hart < NUM_HARTS; hart++) model_clear(hart);
    reset_cycles = 3;
    phase_pop_percent = 50;

    wait (start_i);
    state = seed_i ^ 64'(NUM_HARTS * 1000003);
    if (state == 0) state = 1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs();

      // Reset alone, then in mid-traffic now and then
      // Traffic starts in the cycle reset ends, where ready is still low
      if (reset_cycles > 0) begin
        reset_cycles--;
        rst_n = (reset_cycles == 0);
        if (!rst_n) begin
          de_valid = '0;
          ren_pop_count = '0;
          flush_valid = 1'b0;
          redirect_valid = 1'b0;
          continue;
        end
      end else if (rand_below(2500) == 0) begin
        rst_n = 1'b0;
        reset_cycles = 1 + rand_below(3);
        seen_reset++;
        for (int hart = 0; hart < NUM_HARTS; hart++) model_clear(hart);
        continue;
      end

      // Alternate filling and draining
      if (cycle % 300 == 0) phase_pop_percent = 10 + rand_below(90);

      group_valid = (rand_below(100) < 75);
      group_hart  = rand_below(NUM_HARTS);
      group_size  = 1 + rand_below(DECODE_W);
      drive_group(group_hart, group_size, uops);
      if (!group_valid) de_valid = '0;

      pop_hart  = rand_below(NUM_HARTS);
      pop_count = 0;
      if (rand_below(100) < phase_pop_percent) begin
        pop_count =
            rand_below(((model_count[pop_hart] < DECODE_W) ? model_count[pop_hart] : DECODE_W) + 1);
      end
      ren_pop_hart  = HART_W'(pop_hart);
      ren_pop_count = POP_W'(pop_count);

      flush_valid   = (rand_below(100) < 2);
      flush_hart    = HART_W'(rand_below(NUM_HARTS));
      redirect_valid = (rand_below(100) < 2);
      redirect_hart = HART_W'(rand_below(NUM_HARTS));

      // Next state of the reference queues
      for (int hart = 0; hart < NUM_HARTS; hart++) begin
        kill[hart] = (flush_valid && flush_hart == HART_W'(hart)) ||
            (redirect_valid && redirect_hart == HART_W'(hart));
      end
      for (int hart = 0; hart < NUM_HARTS; hart++) begin
        if (model_count[hart] == INSTQ_N) seen_full++;
        if (kill[hart]) begin
          if (group_valid && group_hart == hart) seen_kill_push++;
          if (flush_valid && flush_hart == HART_W'(hart)) seen_flush++;
          if (redirect_valid && redirect_hart == HART_W'(hart)) seen_redirect++;
          model_clear(hart);
          continue;
        end
        ready = model_live && (model_count[hart] <= INSTQ_N - DECODE_W);
        if (pop_hart == hart) begin
          model_head[hart] = (model_head[hart] + pop_count) % MODEL_N;
          model_count[hart] -= pop_count;
          popped += pop_count;
          if (pop_count == DECODE_W) seen_pop4++;
        end
        if (group_valid && group_hart == hart) begin
          if (!ready) begin
            seen_stall++;
          end else begin
            for (int slot = 0; slot < group_size; slot++) begin
              model_mem[hart][(model_head[hart]+model_count[hart])%MODEL_N] = uops[slot];
              model_count[hart]++;
            end
            pushed += group_size;
            if (group_size == DECODE_W) seen_push4++;
          end
        end
      end
      if (NUM_HARTS > 1 && model_count[0] > 0 && model_count[NUM_HARTS-1] > 0) seen_both_harts++;
    end

    // Every event a queue must meet was reached
    if (seen_full == 0 || seen_stall == 0 || seen_kill_push == 0 || seen_pop4 == 0 ||
        seen_push4 == 0 || seen_reset == 0 || seen_flush == 0 || seen_redirect == 0 ||
        (NUM_HARTS > 1 && seen_both_harts == 0)) begin
      $display(
          "tb_jc_fe_dec: harts=%0d: an event was never reached: full %0d, stall %0d, kill %0d, pop4 %0d, push4 %0d, reset %0d, flush %0d, redirect %0d, both harts %0d",
          NUM_HARTS, seen_full, seen_stall, seen_kill_push, seen_pop4, seen_push4, seen_reset,
          seen_flush, seen_redirect, seen_both_harts);
      errors++;
      failed_checks++;
    end
    $display(
        "tb_jc_fe_dec: queues, harts=%0d: %0d cycles, %0d pushed, %0d popped, %0d full, %0d stalls, %0d resets, %0d flushes, %0d redirects, %0d checks, %0d failed",
        NUM_HARTS, CYCLES, pushed, popped, seen_full, seen_stall, seen_reset, seen_flush,
        seen_redirect, checks, failed_checks);
    checks_o = checks;
    errors_o = failed_checks;
    done_o   = 1'b1;
  end

endmodule
