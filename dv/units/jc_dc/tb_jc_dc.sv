// Data cache unit test: both variants side by side

module tb_jc_dc;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic done_smt2;
  logic done_st1;
  int unsigned checks_smt2;
  int unsigned checks_st1;
  int unsigned errors_smt2;
  int unsigned errors_st1;

  jc_dc_bench #(
      .NUM_HARTS(2),
      .SEED(31),
      .NAME("tb_jc_dc smt2")
  ) u_smt2 (
      .clk     (clk),
      .done_o  (done_smt2),
      .checks_o(checks_smt2),
      .errors_o(errors_smt2)
  );

  jc_dc_bench #(
      .NUM_HARTS(1),
      .SEED(47),
      .NAME("tb_jc_dc st1")
  ) u_st1 (
      .clk     (clk),
      .done_o  (done_st1),
      .checks_o(checks_st1),
      .errors_o(errors_st1)
  );

  // Cycle watchdog
  initial begin
    automatic longint unsigned limit = 150000;
    for (longint unsigned c = 0; c < limit; c++) begin
      @(posedge clk);
      if (done_smt2 === 1'b1 && done_st1 === 1'b1) break;
    end
    begin
      automatic int unsigned failed = errors_smt2 + errors_st1 + jc_sva_pkg::failures;
      automatic int unsigned passed = checks_smt2 + checks_st1;
      if (!(done_smt2 === 1'b1 && done_st1 === 1'b1)) begin
        $display("tb_jc_dc: cycle watchdog expired after %0d cycles", limit);
        failed++;
      end
      $display("tb_jc_dc: %0d assertion failures", jc_sva_pkg::failures);
      $display("tb_jc_dc: %0d passed, %0d failed", passed, failed);
      $fflush();
      if (failed != 0) $fatal(1, "tb_jc_dc: failed");
      $finish;
    end
  end

endmodule
