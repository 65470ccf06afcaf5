// jc_bp unit testbench: one and two harts

module tb_jc_bp;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  bit done_one;
  bit done_two;
  int passed_one;
  int failed_one;
  int passed_two;
  int failed_two;

  jc_bp_env #(
      .NUM_HARTS(1),
      .SEED(11)
  ) u_env_one (
      .clk   (clk),
      .done  (done_one),
      .passed(passed_one),
      .failed(failed_one)
  );

  jc_bp_env #(
      .NUM_HARTS(2),
      .SEED(22)
  ) u_env_two (
      .clk   (clk),
      .done  (done_two),
      .passed(passed_two),
      .failed(failed_two)
  );

  // Checkers on every predictor and every queue
  bind jc_bp jc_bp_checker #(
      .NUM_HARTS(NUM_HARTS)
  ) u_checker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .f1_valid_i      (f1_valid_i),
      .f2_taken_o      (f2_taken_o),
      .f3_valid_i      (f3_valid_i),
      .f3_pd_cond_i    (f3_pd_cond_i),
      .f3_pd_jump_i    (f3_pd_jump_i),
      .f3_pd_call_i    (f3_pd_call_i),
      .f3_pd_ret_i     (f3_pd_ret_i),
      .f3_stall_o      (f3_stall_o),
      .ex_valid_i      (ex_valid_i),
      .ex_hart_i       (ex_hart_i),
      .ex_bpq_i        (ex_bpq_i),
      .brk_valid_i     (brk_valid_i),
      .brk_mispredict_i(brk_mispredict_i),
      .rs_hart_i       (rs_hart_i),
      .rs_bpq_i        (rs_bpq_i),
      .bp_valid_f3     (bp_valid_f3),
      .bp_fire_f3      (bp_fire_f3),
      .bp_stall_f3     (bp_stall_f3),
      .bp_init_q       (bp_init_q),
      .bp_init_addr_q  (bp_init_addr_q)
  );

  bind jc_bp_bpq jc_bp_bpq_checker u_bpq_checker (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .bq_head_q(bq_head_q),
      .bq_tail_q(bq_tail_q),
      .al_en_i  (al_en_i),
      .al_cnt_i (al_cnt_i),
      .wr_en_i  (wr_en_i),
      .wr_base_i(wr_base_i),
      .wr_cnt_i (wr_cnt_i),
      .rep_en_i (rep_en_i),
      .rep_idx_i(rep_idx_i),
      .flush_i  (flush_i),
      .cm_en_i  (cm_en_i),
      .cm_idx_i (cm_idx_i),
      .stall_o  (stall_o)
  );

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("tb_jc_bp: 0 passed, 1 failed (cycle watchdog)");
    $fatal(1, "tb_jc_bp: watchdog");
  end

  // Wait past the environments' own start, which clears the done flags
  initial begin
    @(posedge clk);
    wait (done_one && done_two);
    if (failed_one + failed_two == 0 && jc_sva_pkg::failures == 0) begin
      $display("tb_jc_bp: %0d passed, 0 failed", passed_one + passed_two);
      $finish;
    end else begin
      $display("tb_jc_bp: %0d passed, %0d failed", passed_one + passed_two,
               failed_one + failed_two + (jc_sva_pkg::failures != 0));
      $fatal(1, "tb_jc_bp: failures");
    end
  end

endmodule
