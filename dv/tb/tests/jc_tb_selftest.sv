// Self-test of the testbench models and checkers

module jc_tb_selftest;

  import jc_tb_pkg::*;
  import jc_dpi_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int HARTS = 2;
  localparam int IRQ_LINES = 4 * HARTS;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #HALF_PERIOD clk = ~clk;

  // AXI
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [AXI_LEN_W-1:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic axi_awlock;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_arlock;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;

  // Back-invalidate
  logic bi_req_valid;
  logic [LINE_ADDR_BITS-1:0] bi_req_addr;
  logic bi_req_ready;
  logic bi_rsp_valid;
  logic [LINE_ADDR_BITS-1:0] bi_rsp_addr;
  logic bi_rsp_ready;

  // APB, from the driver or from the test when it breaks the protocol
  logic drv_psel;
  logic drv_penable;
  logic drv_pwrite;
  logic [APB_ADDR_W-1:0] drv_paddr;
  logic [APB_DATA_W-1:0] drv_pwdata;
  logic brk_apb;
  logic brk_psel;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  assign apb_psel = brk_apb ? brk_psel : drv_psel;
  assign apb_penable = brk_apb ? 1'b0 : drv_penable;
  assign apb_pwrite = drv_pwrite;
  assign apb_paddr = drv_paddr;
  assign apb_pwdata = drv_pwdata;

  // Interrupts
  logic [HARTS-1:0] irq_mtip;
  logic [HARTS-1:0] irq_msip;
  logic [HARTS-1:0] irq_meip;
  logic [HARTS-1:0] irq_seip;
  logic [63:0] mtime;

  jc_selftest_master u_master (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axi_awid_o(axi_awid),
      .axi_awaddr_o(axi_awaddr),
      .axi_awlen_o(axi_awlen),
      .axi_awsize_o(axi_awsize),
      .axi_awburst_o(axi_awburst),
      .axi_awlock_o(axi_awlock),
      .axi_awcache_o(axi_awcache),
      .axi_awprot_o(axi_awprot),
      .axi_awvalid_o(axi_awvalid),
      .axi_awready_i(axi_awready),
      .axi_wdata_o(axi_wdata),
      .axi_wstrb_o(axi_wstrb),
      .axi_wlast_o(axi_wlast),
      .axi_wvalid_o(axi_wvalid),
      .axi_wready_i(axi_wready),
      .axi_bid_i(axi_bid),
      .axi_bresp_i(axi_bresp),
      .axi_bvalid_i(axi_bvalid),
      .axi_bready_o(axi_bready),
      .axi_arid_o(axi_arid),
      .axi_araddr_o(axi_araddr),
      .axi_arlen_o(axi_arlen),
      .axi_arsize_o(axi_arsize),
      .axi_arburst_o(axi_arburst),
      .axi_arlock_o(axi_arlock),
      .axi_arcache_o(axi_arcache),
      .axi_arprot_o(axi_arprot),
      .axi_arvalid_o(axi_arvalid),
      .axi_arready_i(axi_arready),
      .axi_rid_i(axi_rid),
      .axi_rdata_i(axi_rdata),
      .axi_rresp_i(axi_rresp),
      .axi_rlast_i(axi_rlast),
      .axi_rvalid_i(axi_rvalid),
      .axi_rready_o(axi_rready),
      .bi_req_valid_i(bi_req_valid),
      .bi_req_addr_i(bi_req_addr),
      .bi_req_ready_o(bi_req_ready),
      .bi_rsp_valid_o(bi_rsp_valid),
      .bi_rsp_addr_o(bi_rsp_addr),
      .bi_rsp_ready_i(bi_rsp_ready)
  );

  jc_axi_mem u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axi_awid_i(axi_awid),
      .axi_awaddr_i(axi_awaddr),
      .axi_awlen_i(axi_awlen),
      .axi_awsize_i(axi_awsize),
      .axi_awburst_i(axi_awburst),
      .axi_awlock_i(axi_awlock),
      .axi_awcache_i(axi_awcache),
      .axi_awprot_i(axi_awprot),
      .axi_awvalid_i(axi_awvalid),
      .axi_awready_o(axi_awready),
      .axi_wdata_i(axi_wdata),
      .axi_wstrb_i(axi_wstrb),
      .axi_wlast_i(axi_wlast),
      .axi_wvalid_i(axi_wvalid),
      .axi_wready_o(axi_wready),
      .axi_bid_o(axi_bid),
      .axi_bresp_o(axi_bresp),
      .axi_bvalid_o(axi_bvalid),
      .axi_bready_i(axi_bready),
      .axi_arid_i(axi_arid),
      .axi_araddr_i(axi_araddr),
      .axi_arlen_i(axi_arlen),
      .axi_arsize_i(axi_arsize),
      .axi_arburst_i(axi_arburst),
      .axi_arlock_i(axi_arlock),
      .axi_arcache_i(axi_arcache),
      .axi_arprot_i(axi_arprot),
      .axi_arvalid_i(axi_arvalid),
      .axi_arready_o(axi_arready),
      .axi_rid_o(axi_rid),
      .axi_rdata_o(axi_rdata),
      .axi_rresp_o(axi_rresp),
      .axi_rlast_o(axi_rlast),
      .axi_rvalid_o(axi_rvalid),
      .axi_rready_i(axi_rready)
  );

  jc_bi_source u_bi (
      .clk_i(clk),
      .rst_ni(rst_n),
      .bi_req_valid_o(bi_req_valid),
      .bi_req_addr_o(bi_req_addr),
      .bi_req_ready_i(bi_req_ready),
      .bi_rsp_valid_i(bi_rsp_valid),
      .bi_rsp_addr_i(bi_rsp_addr),
      .bi_rsp_ready_o(bi_rsp_ready),
      .axi_arid_i(axi_arid),
      .axi_araddr_i(axi_araddr),
      .axi_arvalid_i(axi_arvalid),
      .axi_arready_i(axi_arready),
      .axi_rid_i(axi_rid),
      .axi_rlast_i(axi_rlast),
      .axi_rvalid_i(axi_rvalid),
      .axi_rready_i(axi_rready),
      .axi_awid_i(axi_awid),
      .axi_awaddr_i(axi_awaddr),
      .axi_awvalid_i(axi_awvalid),
      .axi_awready_i(axi_awready),
      .axi_bid_i(axi_bid),
      .axi_bvalid_i(axi_bvalid),
      .axi_bready_i(axi_bready)
  );

  jc_apb_driver u_apb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_psel_o(drv_psel),
      .apb_penable_o(drv_penable),
      .apb_pwrite_o(drv_pwrite),
      .apb_paddr_o(drv_paddr),
      .apb_pwdata_o(drv_pwdata),
      .apb_prdata_i(apb_prdata),
      .apb_pready_i(apb_pready),
      .apb_pslverr_i(apb_pslverr)
  );

  jc_selftest_apb_slave u_apb_slave (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_psel_i(apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i(apb_pwrite),
      .apb_paddr_i(apb_paddr),
      .apb_pwdata_i(apb_pwdata),
      .apb_prdata_o(apb_prdata),
      .apb_pready_o(apb_pready),
      .apb_pslverr_o(apb_pslverr)
  );

  jc_irq_source #(
      .NUM_HARTS(HARTS)
  ) u_irq (
      .clk_i(clk),
      .irq_mtip_o(irq_mtip),
      .irq_msip_o(irq_msip),
      .irq_meip_o(irq_meip),
      .irq_seip_o(irq_seip),
      .mtime_o(mtime)
  );

  // Settings and results
  longint unsigned seed;
  longint unsigned max_cycles;
  longint unsigned reset_at;
  longint unsigned irq_width;
  string brk;
  longint unsigned cycle;
  int errors;
  int checks;
  int apb_checks;
  int resets;
  logic [APB_DATA_W-1:0] apb_model[64];

  function automatic void expect_that(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("jc_tb_selftest: %s", what);
    end
  endfunction

  // Interrupt pulse widths and mtime steps
  logic [IRQ_LINES-1:0] irq_now;
  logic [IRQ_LINES-1:0] irq_before;
  longint unsigned irq_high[IRQ_LINES];
  longint unsigned irq_pulses;
  logic [63:0] mtime_before;
  assign irq_now = {irq_seip, irq_meip, irq_msip, irq_mtip};

  always @(posedge clk) begin
    cycle++;
    if (cycle > 2) begin
      expect_that(mtime == mtime_before + 1, $sformatf(
                  "mtime stepped from %0d to %0d", mtime_before, mtime));
      for (int k = 0; k < IRQ_LINES; k++) begin
        if (irq_now[k]) irq_high[k]++;
        if (!irq_now[k] && irq_before[k]) begin
          irq_pulses++;
          expect_that(irq_high[k] >= irq_width / 2 && irq_high[k] <= irq_width + 1, $sformatf(
                      "interrupt line %0d high for %0d cycles", k, irq_high[k]));
          irq_high[k] = 0;
        end
      end
    end
    irq_before   <= irq_now;
    mtime_before <= mtime;
  end

  // APB traffic against a model of the register file
  task automatic apb_check(int transfers);
    for (int n = 0; n < transfers; n++) begin
      logic [APB_ADDR_W-1:0] addr;
      logic [APB_DATA_W-1:0] data;
      bit slverr;
      bit done;
      addr = APB_ADDR_W'($urandom_range(0, 79) * 4);
      if ($urandom_range(0, 1) == 0) begin
        data = $urandom;
        u_apb.write(addr, data, slverr, done);
        if (!done) return;
        if (addr < 256) apb_model[addr[7:2]] = data;
      end else begin
        u_apb.read(addr, data, slverr, done);
        if (!done) return;
        if (addr < 256)
          expect_that(data == apb_model[addr[7:2]], $sformatf(
                      "APB read %h gave %h, expected %h", addr, data, apb_model[addr[7:2]]));
      end
      expect_that(slverr == (addr >= 256), $sformatf("APB %h PSLVERR %0d", addr, slverr));
      apb_checks++;
    end
  endtask

  // Asserts reset between clock edges. APB transfers start in reset and stay open through it.
  task automatic apply_reset(int cycles);
    #(1 + (resets == 0 ? 0 : seed % (2 * HALF_PERIOD - 1)));
    rst_n = 1'b0;
    resets++;
    for (int i = 0; i < 64; i++) apb_model[i] = '0;
    fork
      apb_check(40);
    join_none
    repeat (cycles) @(posedge clk);
    #(HALF_PERIOD / 2 + 1);
    rst_n = 1'b1;
    $display("jc_tb_selftest: reset %0d released at cycle %0d", resets, cycle);
  endtask

  task automatic break_apb();
    @(posedge clk);
    brk_apb  <= 1'b1;
    brk_psel <= 1'b1;
    @(posedge clk);
    brk_psel <= 1'b0;
    @(posedge clk);
    brk_apb <= 1'b0;
    $display("jc_tb_selftest: broke 'apb_setup' at cycle %0d", cycle);
  endtask

  // Memory compared with the master's scoreboard by the back door
  task automatic compare_memory();
    for (int i = 0; i < u_master.MEM_LINES + u_master.ERR_LINES; i++)
      for (int b = 0; b < AXI_BEATS_PER_LINE; b++) begin
        logic [AXI_DATA_W-1:0] mem;
        logic [PADDR_W-1:0] addr;
        addr = u_master.line_addr(i) + PADDR_W'(16 * b);
        mem  = {jc_mem_read64(addr + 8), jc_mem_read64(addr)};
        expect_that(mem == u_master.sb_line[i][b], $sformatf(
                    "memory at %h holds %h, expected %h", addr, mem, u_master.sb_line[i][b]));
      end
    for (int w = 0; w < u_master.IO_WORDS + u_master.ERR_WORDS; w++)
      expect_that(jc_mem_read64(u_master.word_addr(w)) == u_master.sb_word[w], $sformatf(
                  "memory at %h holds %h, expected %h",
                  u_master.word_addr(
                      w
                  ),
                  jc_mem_read64(
                      u_master.word_addr(w)
                  ),
                  u_master.sb_word[w]
                  ));
  endtask

  task automatic summary();
    int total;
    $display("jc_tb_selftest: reads %0d writes %0d error responses %0d", u_master.reads_done,
             u_master.writes_done, u_master.err_resps);
    $display(
        "jc_tb_selftest: L2 hits %0d misses %0d, reordered %0d, interleaved beats %0d, stalls %0d",
        u_mem.stat_l2_hits, u_mem.stat_l2_misses, u_mem.stat_reorders, u_mem.stat_interleaves,
        u_mem.stat_stalls);
    $display("jc_tb_selftest: back-invalidates %0d answered, up to %0d open, %0d reads after reset",
             u_bi.stat_responses, u_bi.stat_max_open, u_master.reads_after_reset);
    $display("jc_tb_selftest: APB transfers %0d with %0d wait states, interrupt pulses %0d",
             u_apb.stat_transfers, u_apb.stat_wait_states, irq_pulses);
    total = errors + u_master.errors + int'(u_mem.stat_contract_errors) + int'(u_bi.stat_errors) +
        int'(jc_sva_pkg::failures);
    $display(
        "jc_tb_selftest: %0d checks, %0d errors (test %0d, master %0d, contract %0d, back-invalidate %0d, assertions %0d)",
        checks, total, errors, u_master.errors, u_mem.stat_contract_errors, u_bi.stat_errors,
        jc_sva_pkg::failures);
    if (total != 0) $fatal(1, "jc_tb_selftest: FAIL seed %0d", seed);
    $display("jc_tb_selftest: PASS seed %0d", seed);
  endtask

  initial begin
    longint unsigned idle_since;
    seed = plus_seed();
    max_cycles = plus_dec("max_cycles", 200_000);
    reset_at = plus_dec("reset_at", 0);
    irq_width = plus_dec("irq_width", 500);
    if (!$value$plusargs("break=%s", brk)) brk = "";
    void'($urandom(32'(seed)));
    cycle = 0;
    errors = 0;
    checks = 0;
    apb_checks = 0;
    resets = 0;
    irq_pulses = 0;
    brk_apb = 1'b0;
    brk_psel = 1'b0;
    for (int k = 0; k < IRQ_LINES; k++) irq_high[k] = 0;
    jc_ref_init(HARTS, 0);
    for (int h = 0; h < HARTS; h++) jc_ref_reset_hart(h, 64'h8000_0000);
    apply_reset(5);

    // Traffic, with a reset in its middle when asked
    idle_since = 0;
    while (cycle < max_cycles) begin
      @(posedge clk);
      if (reset_at != 0 && cycle == reset_at) apply_reset(3);
      if (brk == "apb_setup" && cycle == plus_dec("break_at", 400)) begin
        break_apb();
        idle_since = cycle;
      end
      if (brk != "" && u_master.brk_done && idle_since == 0) idle_since = cycle;
      if (brk != "" && idle_since != 0 && cycle > idle_since + 200) break;
      if (brk == "" && u_master.idle && u_apb.busy == 1'b0) break;
    end
    if (brk != "") begin
      $display("jc_tb_selftest: expected failure case '%s' ran to cycle %0d", brk, cycle);
      expect_that(u_master.brk_done || brk == "apb_setup", $sformatf("break '%s' not applied", brk
                  ));
      summary();
      $finish;
    end
    expect_that(cycle < max_cycles, $sformatf("traffic not done after %0d cycles", max_cycles));

    // Let the open back-invalidates finish
    u_bi.pause(1'b1);
    repeat (10000) begin
      @(posedge clk);
      if (u_bi.busy() == 0 && u_master.idle) break;
    end
    expect_that(u_bi.busy() == 0 && u_master.idle, "back-invalidates still open at the end");

    compare_memory();

    // The models must have shown what they are for
    expect_that(u_master.reads_done > 500, "too few reads");
    expect_that(u_master.writes_done > 200, "too few writes");
    expect_that(u_mem.stat_l2_hits > 0 && u_mem.stat_l2_misses > 0,
                "L2 hits and misses not both seen");
    expect_that(u_master.hits_seen == u_mem.stat_l2_hits, $sformatf(
                "master counted %0d L2 hits, model %0d", u_master.hits_seen, u_mem.stat_l2_hits));
    expect_that(u_mem.stat_reorders > 0, "no read overtook another");
    expect_that(u_mem.stat_interleaves > 0, "no R beats interleaved");
    expect_that(u_mem.stat_stalls > 0, "no backpressure");
    expect_that(u_master.err_resps > 0, "no error responses");
    expect_that(u_bi.stat_responses > 10, "too few back-invalidates");
    expect_that(u_bi.stat_max_open > 1, "never more than one back-invalidate open");
    expect_that(apb_checks > 20 && u_apb.stat_wait_states > 0, "APB traffic without wait states");
    expect_that(irq_pulses > 0, "no interrupt pulses");
    if (reset_at != 0)
      expect_that(resets == 2 && u_master.reads_after_reset > 100,
                  "traffic did not go on after reset");
    summary();
    $finish;
  end

endmodule
