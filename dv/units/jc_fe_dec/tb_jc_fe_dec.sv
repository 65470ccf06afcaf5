// Decoder and instruction queue testbench

module tb_jc_fe_dec;

  import jc_fe_dec_tb_pkg::*;

  `include "jc_params.vh"
  `include "jc_isa.vh"
  `include "jc_uop.vh"

  localparam int CINSN_W = 16;
  localparam int QUEUE_CYCLES = 20000;

  logic [CINSN_W-1:0] rvc_cinsn;
  logic [INSN_W-1:0] rvc_insn;
  logic rvc_illegal;
  logic [INSN_W-1:0] dec_insn;
  logic dec_rvc;
  logic [CINSN_W-1:0] dec_cinsn;
  logic [PC_W-1:0] dec_pc;
  logic dec_exc;
  logic [CAUSE_W-1:0] dec_cause;
  logic dec_pred_taken;
  logic [PC_W-1:0] dec_pred_target;
  logic [BPQ_IDX_W-1:0] dec_bpq;
  logic [DU_W-1:0] dec_uop;

  jc_fe_rvc u_rvc (
      .cinsn_i  (rvc_cinsn),
      .insn_o   (rvc_insn),
      .illegal_o(rvc_illegal)
  );

  jc_fe_dec u_dec (
      .insn_i       (dec_insn),
      .rvc_i        (dec_rvc),
      .cinsn_i      (dec_cinsn),
      .pc_i         (dec_pc),
      .exc_i        (dec_exc),
      .cause_i      (dec_cause),
      .pred_taken_i (dec_pred_taken),
      .pred_target_i(dec_pred_target),
      .bpq_i        (dec_bpq),
      .uop_o        (dec_uop)
  );

  // Queue benches for both variants
  logic start;
  logic [63:0] seed;
  logic done_two;
  logic done_one;
  int checks_two;
  int checks_one;
  int errors_two;
  int errors_one;

  jc_fe_decode_bench #(
      .NUM_HARTS(2),
      .CYCLES   (QUEUE_CYCLES)
  ) u_bench_two (
      .start_i (start),
      .seed_i  (seed),
      .done_o  (done_two),
      .checks_o(checks_two),
      .errors_o(errors_two)
  );

  jc_fe_decode_bench #(
      .NUM_HARTS(1),
      .CYCLES   (QUEUE_CYCLES)
  ) u_bench_one (
      .start_i (start),
      .seed_i  (seed),
      .done_o  (done_one),
      .checks_o(checks_one),
      .errors_o(errors_one)
  );

  bind jc_fe_decode jc_fe_decode_checker #(.NUM_HARTS(NUM_HARTS)) u_checker (.*);

  initial begin
    string path;
    int passed;
    int failed;
    int errors;
    int expanded;
    int rvc_illegal_count;
    int dec_illegal_count;
    logic [DU_W-1:0] want;

    start = 1'b0;
    seed  = 64'd1;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "tb_jc_fe_dec: give +vectors=FILE");
    end
    void'($value$plusargs("seed=%d", seed));
    load_vectors(path);
    $display("tb_jc_fe_dec: %0d vectors from %s", vec_count, path);

    // Expander and decoder, one vector at a time
    passed = 0;
    failed = 0;
    expanded = 0;
    rvc_illegal_count = 0;
    dec_illegal_count = 0;
    for (int row = 0; row < vec_count; row++) begin
      errors = 0;
      rvc_cinsn = vec(row, COL_ENC) [CINSN_W-1:0];
      #1;
      if (vec(row, COL_IS16) [0]) begin
        expanded++;
        if (rvc_illegal !== vec(row, COL_CILL) [0]) begin
          $display("tb_jc_fe_dec: vector %0d parcel %h: illegal %b, expected %b", row, rvc_cinsn,
                   rvc_illegal, vec(row, COL_CILL) [0]);
          errors++;
        end
        if (rvc_insn !== vec(row, COL_EXPAND) [INSN_W-1:0]) begin
          $display("tb_jc_fe_dec: vector %0d parcel %h: expansion %h, expected %h", row, rvc_cinsn,
                   rvc_insn, vec(row, COL_EXPAND) [INSN_W-1:0]);
          errors++;
        end
        rvc_illegal_count += int'(vec(row, COL_CILL) [0]);
      end
      dec_insn = vec(row, COL_IS16) [0] ? rvc_insn : vec(row, COL_ENC) [INSN_W-1:0];
      dec_rvc = vec(row, COL_IS16) [0];
      dec_cinsn = vec(row, COL_IS16) [0] ? vec(row, COL_ENC) [CINSN_W-1:0] :
          vec(row, COL_JUNK) [CINSN_W-1:0];
      dec_pc = vec(row, COL_PC) [PC_W-1:0];
      dec_exc = vec(row, COL_EXC) [0];
      dec_cause = vec(row, COL_CAUSE) [CAUSE_W-1:0];
      dec_pred_taken = vec(row, COL_PRED_TAKEN) [0];
      dec_pred_target = vec(row, COL_PRED_TARGET) [PC_W-1:0];
      dec_bpq = vec(row, COL_BPQ) [BPQ_IDX_W-1:0];
      #1;
      want = expected_uop(row);
      errors += report_uop($sformatf("vector %0d insn %h", row, dec_insn), dec_uop, want);
      if (want[DU_EXC_BIT] && want[DU_CAUSE_LSB+:CAUSE_W] == CAUSE_ILLEGAL) dec_illegal_count++;
      if (errors == 0) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 20) begin
          $display("tb_jc_fe_dec: vector %0d failed (see its line in decode_vectors.names)", row);
        end
      end
      if ((row + 1) % 20000 == 0) begin
        $display("tb_jc_fe_dec: %0d of %0d vectors, %0d failed", row + 1, vec_count, failed);
      end
    end
    $display(
        "tb_jc_fe_dec: decode: %0d vectors (%0d compressed, %0d illegal parcels, %0d illegal instructions), %0d passed, %0d failed",
        vec_count, expanded, rvc_illegal_count, dec_illegal_count, passed, failed);

    // Instruction queues
    start = 1'b1;

    // Wait past the benches' own start, which clears the done flags
    #1;
    wait (done_two && done_one);
    passed += checks_two + checks_one - errors_two - errors_one;
    failed += errors_two + errors_one;
    $display("tb_jc_fe_dec: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("tb_jc_fe_dec: %0d failures", failed);
    end
    $finish;
  end

endmodule
