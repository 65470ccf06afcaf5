// jc_iq unit testbench

module tb_jc_iq;

  parameter int CYCLES = 20000;
  parameter bit [1:0] BENCHES = 2'b11;

  logic clk;
  logic done_smt2;
  logic done_st1;
  int passed_smt2;
  int failed_smt2;
  int passed_st1;
  int failed_st1;
  longint unsigned ticks;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // One bench per hart count, each with its own unit and model. BENCHES selects them: 3 runs
  // both, 2 the smt2 bench alone and 1 the st1 bench alone, so that two builds can run in parallel.
  if (BENCHES[1]) begin : g_smt2
    jc_iq_bench #(
        .NUM_HARTS(2),
        .CYCLES   (CYCLES),
        .SEED_SALT(0)
    ) u_smt2 (
        .clk_i   (clk),
        .done_o  (done_smt2),
        .passed_o(passed_smt2),
        .failed_o(failed_smt2)
    );
  end else begin : g_no_smt2
    assign done_smt2 = 1'b1;
    assign passed_smt2 = 0;
    assign failed_smt2 = 0;
  end

  if (BENCHES[0]) begin : g_st1
    jc_iq_bench #(
        .NUM_HARTS(1),
        .CYCLES   (CYCLES),
        .SEED_SALT(1)
    ) u_st1 (
        .clk_i   (clk),
        .done_o  (done_st1),
        .passed_o(passed_st1),
        .failed_o(failed_st1)
    );
  end else begin : g_no_st1
    assign done_st1 = 1'b1;
    assign passed_st1 = 0;
    assign failed_st1 = 0;
  end

  // Report once both benches are done. Wait for the first edge, because a random initial value
  // of a done flag must not end the run before the bench clears it.
  initial begin
    @(posedge clk);
    wait (done_smt2 === 1'b1 && done_st1 === 1'b1);
    $display("tb_jc_iq: %0d passed, %0d failed", passed_smt2 + passed_st1, failed_smt2 + failed_st1);
    if (failed_smt2 + failed_st1 != 0) $error("tb_jc_iq: failed");
    $finish;
  end

  // Cycle watchdog
  initial ticks = 0;
  always @(posedge clk) begin
    ticks <= ticks + 1;
    if (ticks == 64'(CYCLES) + 20000) begin
      $display("tb_jc_iq: watchdog expired after %0d cycles", ticks);
      $display("tb_jc_iq: %0d passed, %0d failed", passed_smt2 + passed_st1, failed_smt2 + failed_st1 + 1);
      $error("tb_jc_iq: watchdog");
      $finish;
    end
  end

endmodule
