// Bus interface unit test: both variants side by side

module tb_jc_biu;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  longint unsigned seed = 1;
  logic done_smt2;
  logic done_st1;
  int unsigned checks_smt2;
  int unsigned checks_st1;
  int unsigned errors_smt2;
  int unsigned errors_st1;
  int unsigned reads_smt2;
  int unsigned reads_st1;

  jc_biu_bench #(
      .NUM_HARTS(2),
      .SEED(11),
      .NAME("tb_jc_biu smt2")
  ) u_smt2 (
      .clk        (clk),
      .done_o     (done_smt2),
      .checks_o   (checks_smt2),
      .errors_o   (errors_smt2),
      .max_reads_o(reads_smt2)
  );

  jc_biu_bench #(
      .NUM_HARTS(1),
      .SEED(23),
      .NAME("tb_jc_biu st1")
  ) u_st1 (
      .clk        (clk),
      .done_o     (done_st1),
      .checks_o   (checks_st1),
      .errors_o   (errors_st1),
      .max_reads_o(reads_st1)
  );

  // Cycle watchdog
  initial begin
    automatic longint unsigned limit = 400000;
    for (longint unsigned c = 0; c < limit; c++) begin
      @(posedge clk);
      if (done_smt2 === 1'b1 && done_st1 === 1'b1) break;
    end
    begin
      automatic int unsigned failed = errors_smt2 + errors_st1 + jc_sva_pkg::failures;
      automatic int unsigned passed = checks_smt2 + checks_st1 - (errors_smt2 + errors_st1);
      if (!(done_smt2 === 1'b1 && done_st1 === 1'b1)) begin
        $display("tb_jc_biu: cycle watchdog expired after %0d cycles", limit);
        failed++;
      end
      $display("tb_jc_biu: reads in flight at most %0d (smt2) and %0d (st1)", reads_smt2,
               reads_st1);
      $display("tb_jc_biu: %0d assertion failures", jc_sva_pkg::failures);
      $display("tb_jc_biu: %0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_jc_biu: failed");
      $finish;
    end
  end

endmodule
