// Runahead controller testbench

module tb_jc_ra #(
    parameter int CYCLES = 30000
);

  logic clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  logic done_h2, done_h1;
  int checks_h2, checks_h1, errors_h2, errors_h1;

  // Both shipped hart counts side by side
  jc_ra_harness #(
      .NUM_HARTS(2),
      .CYCLES(CYCLES),
      .SEED(2)
  ) u_smt2 (
      .clk_i   (clk_i),
      .done_o  (done_h2),
      .checks_o(checks_h2),
      .errors_o(errors_h2)
  );

  jc_ra_harness #(
      .NUM_HARTS(1),
      .CYCLES(CYCLES),
      .SEED(1)
  ) u_st1 (
      .clk_i   (clk_i),
      .done_o  (done_h1),
      .checks_o(checks_h1),
      .errors_o(errors_h1)
  );

  // Cycle watchdog, started after the harnesses have set their outputs
  initial begin
    int limit;
    limit = 40 * CYCLES + 400000;
    @(posedge clk_i);
    for (int n = 0; n < limit && !(done_h2 === 1'b1 && done_h1 === 1'b1); n++) @(posedge clk_i);
    if (!(done_h2 === 1'b1 && done_h1 === 1'b1)) begin
      $display("tb_jc_ra: watchdog expired after %0d cycles", limit);
      $display("tb_jc_ra: 0 passed, 1 failed");
      $fatal(1, "tb_jc_ra: watchdog");
    end
    $display("tb_jc_ra: smt2 %0d checks, %0d errors; st1 %0d checks, %0d errors", checks_h2,
             errors_h2, checks_h1, errors_h1);
    if (errors_h2 + errors_h1 != 0 || checks_h2 == 0 || checks_h1 == 0) begin
      $display("tb_jc_ra: %0d passed, %0d failed", checks_h2 + checks_h1 - errors_h2 - errors_h1,
               errors_h2 + errors_h1 + (checks_h2 == 0) + (checks_h1 == 0));
      $fatal(1, "tb_jc_ra: mismatches or no checks");
    end
    $display("tb_jc_ra: %0d passed, 0 failed", checks_h2 + checks_h1);
    $finish;
  end

endmodule
