// RAM wrapper test

module tb_ram;

  localparam CYCLES = 20000;

  reg clk = 1'b0;
  always #5 clk = ~clk;

  integer seed = 1;
  integer errors = 0;
  integer checks = 0;

  // Single-port instances: macro tiles and flops
  `define SP_DUT(NAME, D, W) \
    reg            NAME``_en; \
    reg            NAME``_we; \
    reg  [$clog2(D)-1:0] NAME``_addr; \
    reg  [W-1:0]   NAME``_wdata; \
    wire [W-1:0]   NAME``_rdata; \
    reg  [W-1:0]   NAME``_model [0:D-1]; \
    reg  [W-1:0]   NAME``_expect; \
    reg            NAME``_check; \
    reg            NAME``_prev; \
    reg  [W-1:0]   NAME``_expect_prev; \
    jc_ram_sp #(.DEPTH(D), .WIDTH(W)) u_``NAME ( \
        .clk_i  (clk), \
        .en_i   (NAME``_en), \
        .we_i   (NAME``_we), \
        .addr_i (NAME``_addr), \
        .wdata_i(NAME``_wdata), \
        .rdata_o(NAME``_rdata) \
    );

  `SP_DUT(sp_l1d, 512, 72)
  `SP_DUT(sp_l1i, 512, 132)
  `SP_DUT(sp_small, 64, 32)
  `SP_DUT(sp_deep, 4096, 20)

  // One-read one-write instances
  `define RW_DUT(NAME, D, W) \
    reg            NAME``_re; \
    reg  [$clog2(D)-1:0] NAME``_raddr; \
    wire [W-1:0]   NAME``_rdata; \
    reg            NAME``_we; \
    reg  [$clog2(D)-1:0] NAME``_waddr; \
    reg  [W-1:0]   NAME``_wdata; \
    reg  [W-1:0]   NAME``_model [0:D-1]; \
    reg  [W-1:0]   NAME``_expect; \
    reg            NAME``_check; \
    reg            NAME``_prev; \
    reg  [W-1:0]   NAME``_expect_prev; \
    jc_ram_1r1w #(.DEPTH(D), .WIDTH(W)) u_``NAME ( \
        .clk_i  (clk), \
        .re_i   (NAME``_re), \
        .raddr_i(NAME``_raddr), \
        .rdata_o(NAME``_rdata), \
        .we_i   (NAME``_we), \
        .waddr_i(NAME``_waddr), \
        .wdata_i(NAME``_wdata) \
    );

  `RW_DUT(rw_tage, 1024, 12)
  `RW_DUT(rw_btb, 256, 100)
  `RW_DUT(rw_small, 32, 64)

  function automatic [255:0] rand256();
    rand256 = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // Drive one single-port step: write, read or idle
  `define CHECK(NAME) \
    if (NAME``_prev) begin \
      checks = checks + 1; \
      if (NAME``_rdata !== NAME``_expect_prev) begin \
        errors = errors + 1; \
        if (errors < 10) $display("tb_ram: %s cycle %0d expected %h seen %h", `"NAME`", cycle, NAME``_expect_prev, NAME``_rdata); \
      end \
    end \

  `define SP_STEP(NAME, D, W) \
    NAME``_check = 1'b0; \
    NAME``_en    = ($urandom % 4) != 0; \
    NAME``_we    = ($urandom % 2) != 0; \
    NAME``_addr  = (cycle < D) ? cycle[$clog2(D)-1:0] : $urandom % D; \
    if (cycle < D) begin NAME``_en = 1'b1; NAME``_we = 1'b1; end \
    NAME``_wdata = rand256(); \
    if (NAME``_en && NAME``_we) NAME``_model[NAME``_addr] = NAME``_wdata; \
    if (NAME``_en && !NAME``_we) begin NAME``_expect = NAME``_model[NAME``_addr]; NAME``_check = 1'b1; end

  `define RW_STEP(NAME, D, W) \
    NAME``_check = 1'b0; \
    NAME``_we    = (cycle < D) || (($urandom % 2) != 0); \
    NAME``_waddr = (cycle < D) ? cycle[$clog2(D)-1:0] : $urandom % D; \
    NAME``_wdata = rand256(); \
    NAME``_re    = (cycle >= D) && (($urandom % 3) != 0); \
    NAME``_raddr = ($urandom % 4 == 0) ? NAME``_waddr : $urandom % D; \
    if (NAME``_re) begin NAME``_expect = NAME``_model[NAME``_raddr]; NAME``_check = 1'b1; end \
    if (NAME``_we) NAME``_model[NAME``_waddr] = NAME``_wdata;

  integer cycle;
  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));
    sp_l1d_check = 1'b0;
    sp_l1i_check = 1'b0;
    sp_small_check = 1'b0;
    sp_deep_check = 1'b0;
    rw_tage_check = 1'b0;
    rw_btb_check = 1'b0;
    rw_small_check = 1'b0;
    $display("tb_ram: %0d cycles, seed %0d", CYCLES, seed);
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      // Drive the next access, then check the previous read against it
      sp_l1d_prev = sp_l1d_check;
      sp_l1i_prev = sp_l1i_check;
      sp_small_prev = sp_small_check;
      sp_deep_prev = sp_deep_check;
      rw_tage_prev = rw_tage_check;
      rw_btb_prev = rw_btb_check;
      rw_small_prev = rw_small_check;
      sp_l1d_expect_prev = sp_l1d_expect;
      sp_l1i_expect_prev = sp_l1i_expect;
      sp_small_expect_prev = sp_small_expect;
      sp_deep_expect_prev = sp_deep_expect;
      rw_tage_expect_prev = rw_tage_expect;
      rw_btb_expect_prev = rw_btb_expect;
      rw_small_expect_prev = rw_small_expect;
      `SP_STEP(sp_l1d, 512, 72)
      `SP_STEP(sp_l1i, 512, 132)
      `SP_STEP(sp_small, 64, 32)
      `SP_STEP(sp_deep, 4096, 20)
      `RW_STEP(rw_tage, 1024, 12)
      `RW_STEP(rw_btb, 256, 100)
      `RW_STEP(rw_small, 32, 64)
      #1;
      `CHECK(sp_l1d)
      `CHECK(sp_l1i)
      `CHECK(sp_small)
      `CHECK(sp_deep)
      `CHECK(rw_tage)
      `CHECK(rw_btb)
      `CHECK(rw_small)
    end
    @(negedge clk);
    $display("tb_ram: %0d reads checked", checks);
    if (errors != 0 || checks < CYCLES) begin
      $display("tb_ram: 0 passed, 1 failed");
      $error("tb_ram: %0d mismatches", errors);
    end else begin
      $display("tb_ram: 1 passed, 0 failed");
    end
    $finish;
  end

endmodule
