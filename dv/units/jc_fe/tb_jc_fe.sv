// jc_fe unit testbench: one and two harts

module tb_jc_fe;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  bit done_one;
  bit done_two;
  int passed_one;
  int failed_one;
  int passed_two;
  int failed_two;
  bit done_itw_one;
  bit done_itw_two;
  int passed_itw_one;
  int failed_itw_one;
  int passed_itw_two;
  int failed_itw_two;

  jc_fe_env #(
      .NUM_HARTS(1),
      .SEED(31),
      .RUN_CYCLES(80000)
  ) u_env_one (
      .clk   (clk),
      .done  (done_one),
      .passed(passed_one),
      .failed(failed_one)
  );

  jc_fe_env #(
      .NUM_HARTS(2),
      .SEED(42)
  ) u_env_two (
      .clk   (clk),
      .done  (done_two),
      .passed(passed_two),
      .failed(failed_two)
  );

  // Kills of a hart that waits for a fetch walk, under Sv39
  jc_fe_itw_env #(
      .NUM_HARTS(1)
  ) u_itw_one (
      .clk   (clk),
      .done  (done_itw_one),
      .passed(passed_itw_one),
      .failed(failed_itw_one)
  );

  jc_fe_itw_env #(
      .NUM_HARTS(2)
  ) u_itw_two (
      .clk   (clk),
      .done  (done_itw_two),
      .passed(passed_itw_two),
      .failed(failed_itw_two)
  );

  // Checkers on the front end, its queues and the predictor beside it
  bind jc_fe jc_fe_checker #(
      .NUM_HARTS(NUM_HARTS)
  ) u_fe_checker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fe_rd_req_valid_o (fe_rd_req_valid_o),
      .fe_rd_req_ready_i (fe_rd_req_ready_i),
      .fe_rd_req_hart_o  (fe_rd_req_hart_o),
      .fe_rd_req_line_o  (fe_rd_req_line_o),
      .fe_fill_valid_i   (fe_fill_valid_i),
      .fe_fill_hart_i    (fe_fill_hart_i),
      .fe_fill_last_i    (fe_fill_last_i),
      .bi_inv_valid_i    (bi_inv_valid_i),
      .bi_inv_slot_i     (bi_inv_slot_i),
      .bi_inv_line_i     (bi_inv_line_i),
      .bi_fe_done_valid_o(bi_fe_done_valid_o),
      .bi_fe_done_slot_o (bi_fe_done_slot_o),
      .fencei_req_i      (fencei_req_i),
      .fencei_done_o     (fencei_done_o),
      .itw_req_valid_o   (itw_req_valid_o),
      .itw_req_ready_i   (itw_req_ready_i),
      .itw_req_hart_o    (itw_req_hart_o),
      .itw_req_vpn_o     (itw_req_vpn_o),
      .ra_fetch_stop_i   (ra_fetch_stop_i),
      .wfi_stop_i        (wfi_stop_i),
      .bp_f1_valid_o     (bp_f1_valid_o),
      .bp_f1_hart_o      (bp_f1_hart_o),
      .bp_f3_valid_o     (bp_f3_valid_o),
      .f3_valid_q        (f3_valid_q),
      .f3_pc_q           (f3_pc_q),
      .strad_in          (u_f3.strad_in),
      .de_valid          (de_valid),
      .miss_busy         (miss_busy),
      .miss_start        (miss_start),
      .f2_hart_q         (f2_hart_q),
      .f2_live           (f2_live),
      .f2_hit            (f2_hit),
      .f2_srv_hit        (f2_srv_hit),
      .srv_valid         (srv_valid),
      .srv_take          (srv_take),
      .way_hit           (u_f2.way_hit),
      .l1i_rd_en         (f1_valid),
      .l1i_wr_en         (wr_en),
      .l1i_valid_q       (u_l1i.valid_q),
      .ins_valid         (ins_valid),
      .ins_go            (u_l1i.ins_go),
      .fill_noins        (u_miss.fill_noins),
      .fill_v_q          (u_miss.fill_v_q),
      .fill_hart_q       (u_miss.fill_hart_q),
      .f0_elig           (u_f0.elig),
      .f0_go             (u_f0.go),
      .f0_pick           (u_f0.pick),
      .f0_yield_now      (u_f0.yield_now),
      .f2_next           (f2_next),
      .bp_f2_taken_i     (bp_f2_taken_i),
      .f2_pc_q           (f2_pc_q),
      .bp_f1_pc_o        (bp_f1_pc_o),
      .ra_active_i       (ra_active_i),
      .iq_count_o        (iq_count_o),
      .be_icount_i       (be_icount_i),
      .miss_line         (miss_line),
      .miss_way          (miss_way),
      .de_ready          (unused_de_ready),
      .de_hart           (de_hart),
      .kill              (kill)
  );

  bind jc_fe_decode jc_fe_decode_checker #(.NUM_HARTS(NUM_HARTS)) u_checker (.*);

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

  // Count blocks that joined a leftover group, and blocks refetched behind one
  int n_joined;
  int n_behind;
  always @(posedge clk) begin
    if (u_env_one.u_dut.u_fe.u_f3.left_v_q && u_env_one.u_dut.u_fe.u_f3.f3_valid_i) begin
      if (u_env_one.u_dut.u_fe.u_f3.deliver) n_joined++;
      else n_behind++;
    end
    if (u_env_two.u_dut.u_fe.u_f3.left_v_q && u_env_two.u_dut.u_fe.u_f3.f3_valid_i) begin
      if (u_env_two.u_dut.u_fe.u_f3.deliver) n_joined++;
      else n_behind++;
    end
  end

  // Report both environments
  initial begin
    int failed;
    int env_passed;
    int env_failed;

    // Wait past the environments' own start, which clears the done flags
    @(posedge clk);
    wait (done_one && done_two && done_itw_one && done_itw_two);
    failed = failed_one + failed_two + failed_itw_one + failed_itw_two;
    $display("tb_jc_fe: blocks joined to a leftover %0d, refetched behind one %0d", n_joined,
             n_behind);
    if (n_joined == 0 || n_behind == 0) begin
      $display("tb_jc_fe: ERROR a block joining a leftover and one refetched behind it were not both reached");
      failed++;
    end

    // Fault kinds reached by either environment
    if (u_env_one.n_flt_bus + u_env_two.n_flt_bus == 0 ||
        u_env_one.n_flt_bus_late + u_env_two.n_flt_bus_late == 0) begin
      $display("tb_jc_fe: ERROR bus error faults on both halves not reached");
      failed++;
    end
    if (u_env_one.n_flt_pmp + u_env_two.n_flt_pmp == 0 ||
        u_env_one.n_flt_pmp_late + u_env_two.n_flt_pmp_late == 0) begin
      $display("tb_jc_fe: ERROR PMP faults on both halves not reached");
      failed++;
    end
    env_passed = passed_one + passed_two + passed_itw_one + passed_itw_two;
    env_failed = failed_one + failed_two + failed_itw_one + failed_itw_two;
    $display("tb_jc_fe: %0d passed, %0d failed", env_passed + 2 - (failed - env_failed), failed);
    if (failed != 0) $fatal(1, "tb_jc_fe: failures");
    $finish;
  end

endmodule
