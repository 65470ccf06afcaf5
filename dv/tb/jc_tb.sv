// Jicin-SMT top-level testbench

`ifndef JC_TB_NUM_HARTS
`define JC_TB_NUM_HARTS 2
`endif

module tb
  import jc_tb_pkg::*;
  import jc_dpi_pkg::*;
#(
    parameter int NUM_HARTS = `JC_TB_NUM_HARTS
);

  `include "jc_apb.vh"

  localparam int SLOTS = 4;
  localparam int HALF_PERIOD = 5;
  localparam int APB_WRITES_MAX = 16;
  localparam longint unsigned COUNTER_LAG = 8;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #HALF_PERIOD clk = ~clk;

  // Configuration
  logic [NUM_HARTS*PADDR_W-1:0] boot_addr;
  logic [63:0] hart_id_base;

  // Interrupts
  logic [NUM_HARTS-1:0] irq_mtip;
  logic [NUM_HARTS-1:0] irq_msip;
  logic [NUM_HARTS-1:0] irq_meip;
  logic [NUM_HARTS-1:0] irq_seip;
  logic [63:0] mtime;
  logic err_irq;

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

  // APB
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  // Commit trace
  logic [SLOTS-1:0] trc_valid;
  logic [SLOTS-1:0] trc_hart;
  logic [SLOTS*64-1:0] trc_pc;
  logic [SLOTS*32-1:0] trc_insn;
  logic [SLOTS-1:0] trc_trap;
  logic [SLOTS-1:0] trc_intr;
  logic [SLOTS*6-1:0] trc_cause;
  logic [SLOTS*64-1:0] trc_tval;
  logic [SLOTS-1:0] trc_rd_we;
  logic [SLOTS-1:0] trc_rd_fp;
  logic [SLOTS*5-1:0] trc_rd;
  logic [SLOTS*64-1:0] trc_rd_data;
  logic [SLOTS-1:0] trc_st_valid;
  logic [SLOTS*64-1:0] trc_st_addr;
  logic [SLOTS*8-1:0] trc_st_mask;
  logic [SLOTS*64-1:0] trc_st_data;
  logic [SLOTS*5-1:0] trc_fflags;

  jc_core #(
      .NUM_HARTS(NUM_HARTS)
  ) u_core (
      .clk_i(clk),
      .rst_ni(rst_n),
      .boot_addr_i(boot_addr),
      .hart_id_base_i(hart_id_base),
      .irq_mtip_i(irq_mtip),
      .irq_msip_i(irq_msip),
      .irq_meip_i(irq_meip),
      .irq_seip_i(irq_seip),
      .mtime_i(mtime),
      .err_irq_o(err_irq),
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
      .bi_rsp_ready_i(bi_rsp_ready),
      .apb_psel_i(apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i(apb_pwrite),
      .apb_paddr_i(apb_paddr),
      .apb_pwdata_i(apb_pwdata),
      .apb_prdata_o(apb_prdata),
      .apb_pready_o(apb_pready),
      .apb_pslverr_o(apb_pslverr),
      .trc_valid_o(trc_valid),
      .trc_hart_o(trc_hart),
      .trc_pc_o(trc_pc),
      .trc_insn_o(trc_insn),
      .trc_trap_o(trc_trap),
      .trc_intr_o(trc_intr),
      .trc_cause_o(trc_cause),
      .trc_tval_o(trc_tval),
      .trc_rd_we_o(trc_rd_we),
      .trc_rd_fp_o(trc_rd_fp),
      .trc_rd_o(trc_rd),
      .trc_rd_data_o(trc_rd_data),
      .trc_st_valid_o(trc_st_valid),
      .trc_st_addr_o(trc_st_addr),
      .trc_st_mask_o(trc_st_mask),
      .trc_st_data_o(trc_st_data),
      .trc_fflags_o(trc_fflags)
  );

  jc_axi_mem #(
      .NUM_HARTS(NUM_HARTS)
  ) u_mem (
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

  jc_fence_check u_fence (
      .clk_i(clk),
      .rst_ni(rst_n),
      .axi_arid_i(axi_arid),
      .axi_araddr_i(axi_araddr),
      .axi_arprot_i(axi_arprot),
      .axi_arvalid_i(axi_arvalid),
      .axi_arready_i(axi_arready),
      .axi_rid_i(axi_rid),
      .axi_rresp_i(axi_rresp),
      .axi_rlast_i(axi_rlast),
      .axi_rvalid_i(axi_rvalid),
      .axi_rready_i(axi_rready),
      .axi_awaddr_i(axi_awaddr),
      .axi_awvalid_i(axi_awvalid),
      .axi_awready_i(axi_awready),
      .bi_req_valid_i(bi_req_valid),
      .bi_req_addr_i(bi_req_addr),
      .bi_req_ready_i(bi_req_ready),
      .bi_rsp_valid_i(bi_rsp_valid),
      .bi_rsp_addr_i(bi_rsp_addr),
      .bi_rsp_ready_i(bi_rsp_ready)
  );

  jc_fence_iso #(
      .NUM_HARTS(NUM_HARTS),
      .SLOTS(SLOTS)
  ) u_fence_iso (
      .clk_i(clk),
      .rst_ni(rst_n),
      .trc_valid_i(trc_valid),
      .trc_hart_i(trc_hart),
      .trc_insn_i(trc_insn),
      .trc_trap_i(trc_trap),
      .trc_intr_i(trc_intr),
      .trc_cause_i(trc_cause),
      .trc_st_valid_i(trc_st_valid),
      .trc_st_addr_i(trc_st_addr),
      .trc_st_data_i(trc_st_data),
      .axi_arid_i(axi_arid),
      .axi_araddr_i(axi_araddr),
      .axi_arprot_i(axi_arprot),
      .axi_arvalid_i(axi_arvalid),
      .axi_arready_i(axi_arready),
      .axi_rid_i(axi_rid),
      .axi_rlast_i(axi_rlast),
      .axi_rvalid_i(axi_rvalid),
      .axi_rready_i(axi_rready),
      .irq_mtip_i(irq_mtip)
  );

  jc_irq_source #(
      .NUM_HARTS(NUM_HARTS)
  ) u_irq (
      .clk_i(clk),
      .irq_mtip_o(irq_mtip),
      .irq_msip_o(irq_msip),
      .irq_meip_o(irq_meip),
      .irq_seip_o(irq_seip),
      .mtime_o(mtime)
  );

  jc_apb_driver u_apb (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_psel_o(apb_psel),
      .apb_penable_o(apb_penable),
      .apb_pwrite_o(apb_pwrite),
      .apb_paddr_o(apb_paddr),
      .apb_pwdata_o(apb_pwdata),
      .apb_prdata_i(apb_prdata),
      .apb_pready_i(apb_pready),
      .apb_pslverr_i(apb_pslverr)
  );

  jc_trace_monitor #(
      .NUM_HARTS(NUM_HARTS),
      .SLOTS(SLOTS)
  ) u_trace (
      .clk_i(clk),
      .rst_ni(rst_n),
      .trc_valid_i(trc_valid),
      .trc_hart_i(trc_hart),
      .trc_pc_i(trc_pc),
      .trc_insn_i(trc_insn),
      .trc_trap_i(trc_trap),
      .trc_intr_i(trc_intr),
      .trc_cause_i(trc_cause),
      .trc_tval_i(trc_tval),
      .trc_rd_we_i(trc_rd_we),
      .trc_rd_fp_i(trc_rd_fp),
      .trc_rd_i(trc_rd),
      .trc_rd_data_i(trc_rd_data),
      .trc_st_valid_i(trc_st_valid),
      .trc_st_addr_i(trc_st_addr),
      .trc_st_mask_i(trc_st_mask),
      .trc_st_data_i(trc_st_data),
      .trc_fflags_i(trc_fflags)
  );

  // Settings
  longint unsigned seed;
  longint unsigned max_cycles;
  longint unsigned stall_cycles;
  longint unsigned reset_cycles;
  longint unsigned reset_at;
  longint unsigned reset_idle;
  longint unsigned reset_idle_gap;
  longint unsigned idle_resets;
  longint unsigned drain_cycles;
  bit flush_check;
  bit bi_on_evict;
  bit err_irq_ok;
  longint unsigned err_irq_expect;
  longint unsigned expect_wb_after_wb;
  longint unsigned expect_flipped;
  bit reset_traffic;
  longint unsigned reset_traffic_from;
  longint unsigned reset_traffic_limit;
  string elf[NUM_HARTS];

  // Counters read through APB when each hart ends, and the core's when every hart has ended
  typedef struct {
    bit read;
    longint unsigned at;
    longint unsigned cycle;
    longint unsigned instret;
    longint unsigned ra_entered;
    longint unsigned ra_short;
    longint unsigned ra_overlap;
    longint unsigned ra_useless;
    longint unsigned ra_cycles;
    longint unsigned pf_issued;
    longint unsigned pf_dropped;
  } hart_counters_t;
  hart_counters_t hart_counters[NUM_HARTS];
  bit core_counters_read;
  longint unsigned mshr_occ;
  longint unsigned mshr_full;
  longint unsigned bus_err;
  longint unsigned core_counters_at;
  longint unsigned bus_err_low;
  longint unsigned bus_err_high;

  // Error responses of the L2 model in the last cycles, to compare with the lagging BUS_ERR
  localparam int ERR_HISTORY = 64;
  longint unsigned err_history[ERR_HISTORY];

  // State
  longint unsigned cycle;
  longint unsigned resets;
  longint unsigned err_irq_events;
  int errors;

  // Counts events on the error interrupt, which is low in reset from the first edge that samples
  // rst_ni low
  logic err_irq_before = 1'b0;
  logic rst_n_last_edge = 1'b1;
  int released = 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) released <= 0;
    else if (released < 3) released <= released + 1;
  end

  always @(posedge clk) begin
    cycle++;
    err_history[cycle%ERR_HISTORY] = u_mem.stat_err_since_reset;
    err_irq_before <= rst_n && err_irq === 1'b1;
    rst_n_last_edge <= rst_n;
    if (!rst_n || released < 3) begin
      if (cycle > 1 && err_irq !== 1'b0 && !(rst_n_last_edge && !rst_n)) begin
        $error("tb: err_irq %b in reset at cycle %0d", err_irq, cycle);
        errors++;
      end
    end else begin
      if ($isunknown(err_irq)) begin
        $error("tb: err_irq unknown at cycle %0d", cycle);
        errors++;
      end else if (err_irq && !err_irq_before) begin
        err_irq_events++;
        $display("tb: err_irq asserted at cycle %0d", cycle);
        if (!err_irq_ok) begin
          $error("tb: err_irq asserted at cycle %0d without +err_irq_ok", cycle);
          errors++;
        end
      end
    end
  end

  // Reads of the window +irq_rd_lo to +irq_rd_hi time the read-timed interrupt pulses
  logic [AXI_ADDR_W-1:0] irq_rd_lo = AXI_ADDR_W'(plus_hex("irq_rd_lo", 0));
  logic [AXI_ADDR_W-1:0] irq_rd_hi = AXI_ADDR_W'(plus_hex("irq_rd_hi", 0));
  always @(posedge clk)
    if (rst_n && axi_arvalid && axi_arready && axi_araddr >= irq_rd_lo && axi_araddr < irq_rd_hi)
      u_irq.read_sent();

  // Commits of +irq_pc by hart +irq_pc_hart time the PC-timed interrupt pulses
  logic [63:0] irq_pc = plus_hex("irq_pc", 0);
  int irq_pc_hart = int'(plus_dec("irq_pc_hart", 0));
  always @(posedge clk)
    if (rst_n && irq_pc != 0)
      for (int s = 0; s < SLOTS; s++)
      if (trc_valid[s] && !trc_trap[s] && int'(trc_hart[s]) == irq_pc_hart && trc_pc[64*s+:64] == irq_pc)
        u_irq.pc_seen();

  // Commits of one PC while a read of the L2 model's fixed-latency region is open, to show that a
  // fence met a walk in flight
  logic [63:0] across_pc;
  longint unsigned expect_across;

  // The exact number of L1D reads of the slow region that must be open at once at most
  bit lat_peak_set;
  longint unsigned lat_peak;
  longint unsigned across_hits = 0;
  always @(posedge clk)
    if (rst_n && expect_across != 0)
      for (int s = 0; s < SLOTS; s++)
      if (trc_valid[s] && !trc_trap[s] && trc_pc[64*s+:64] == across_pc && u_mem.fixlat_open > 0) begin
        across_hits++;
        $display("tb: pc %h committed at cycle %0d with %0d reads of the slow region open", across_pc,
                 u_trace.cycle, u_mem.fixlat_open);
      end

  // Reads that the access to a line taken back after each read needed, counted when the
  // program's I/O store to its mark address (+bi_read_mark<h>) reaches the bus
  localparam int TAKE_HARTS = 2;
  logic [PADDR_W-1:0] take_line_addr[TAKE_HARTS];
  logic [PADDR_W-1:0] take_mark[TAKE_HARTS];
  bit take_set[TAKE_HARTS];
  bit take_marked[TAKE_HARTS];
  longint unsigned take_reads[TAKE_HARTS];
  longint unsigned take_bound;
  bit take_at_wb;
  bit take_mark_last;
  bit take_open_at_mark[TAKE_HARTS];
  initial begin
    take_bound = plus_dec("bi_read_bound", 2);
    take_at_wb = $test$plusargs("bi_read_at_wb");
    take_mark_last = $test$plusargs("bi_read_mark_last");
    for (int h = 0; h < TAKE_HARTS; h++) begin
      take_line_addr[h] = PADDR_W'(plus_hex($sformatf("bi_read_line%0d", h), 0));
      take_mark[h] = PADDR_W'(plus_hex($sformatf("bi_read_mark%0d", h), 0));
      take_set[h] = take_line_addr[h] != 0;
      take_marked[h] = 1'b0;
      take_reads[h] = 0;
    end
  end

  function automatic string take_point();
    if (take_at_wb) return "first write-back";
    return "mark";
  endfunction

  // A committed store counts as done at the first write-back of its line, which only an
  // install with its bytes merged can make in these programs, because the core may send the
  // mark while the store waits in an MSHR
  always @(posedge clk)
    if (rst_n && axi_awvalid && axi_awready)
      for (int h = 0; h < TAKE_HARTS; h++)
      if (take_set[h] && !take_marked[h] && (take_at_wb ? !is_io(PADDR_W'(axi_awaddr)) &&
          line_of(PADDR_W'(axi_awaddr)) == line_of(take_line_addr[h]) : PADDR_W'(axi_awaddr) == take_mark[h])) begin
        longint unsigned line;
        line = longint'(line_of(take_line_addr[h]));
        take_marked[h] = 1'b1;
        take_reads[h] = u_bi.read_count.exists(line) ? u_bi.read_count[line] : 0;
        take_open_at_mark[h] = u_bi.rd_open.exists(line);
        $display("tb: %s of line %h at cycle %0d: the access read the line %0d times (bound %0d)", take_point(),
                 take_line_addr[h], u_trace.cycle, take_reads[h], take_bound);
      end

  // Every access reached its mark within the bound
  function automatic int take_check();
    int missed;
    missed = 0;
    for (int h = 0; h < TAKE_HARTS; h++) begin
      if (!take_set[h]) continue;
      if (!take_marked[h]) begin
        $error("tb: the access to line %h never reached its %s", take_line_addr[h], take_point());
        missed++;
      end else if (take_reads[h] > take_bound) begin
        $error("tb: the access to line %h read it %0d times before its %s, bound %0d", take_line_addr[h],
               take_reads[h], take_point(), take_bound);
        missed++;
      end

      // A store before a FENCE has its line granted before a later I/O write reaches the bus,
      // so with nothing else touching the line no read of it is open at the mark or follows it
      if (take_mark_last && take_marked[h]) begin
        longint unsigned line;
        longint unsigned total;
        line  = longint'(line_of(take_line_addr[h]));
        total = u_bi.read_count.exists(line) ? u_bi.read_count[line] : 0;
        $display("tb: line %h read %0d times in all, %0d before the mark, a read open at the mark %0d",
                 take_line_addr[h], total, take_reads[h], take_open_at_mark[h]);
        if (take_open_at_mark[h] || total > take_reads[h]) begin
          $error("tb: the mark after the store to line %h reached the bus before the line was granted (%0d reads after it, a read open at it %0d)",
                 take_line_addr[h], total - take_reads[h], take_open_at_mark[h]);
          missed++;
        end
      end
    end
    return missed;
  endfunction

  // Single-bit error injection, one flip armed at a time
  longint unsigned ra_disable_times;
  longint unsigned ra_disable_fill_lead;
  longint unsigned ra_disable_fill_n;
  longint unsigned ra_disable_gap;
  longint unsigned inj_every;
  longint unsigned inj_targets;
  longint unsigned inj_armed;
  longint unsigned inj_events[8][16];
  bit inj_seen_ecc_single;
  bit inj_seen_tag_single;
  bit inj_seen_parity_l1i;
  bit inj_seen_parity_tlb;

  // Bits of the word that each target's flip lands in
  function automatic int inj_width(int target);
    case (target)
      APB_ARRAY_L1I_TAG: return 28;
      APB_ARRAY_L1I_DATA: return 132;
      APB_ARRAY_L1D_TAG: return 35;
      APB_ARRAY_L1D_DATA: return 72;
      default: return 64;
    endcase
  endfunction

  // Takes the event ERR_LOG holds, then clears VALID so that the next one is captured
  task automatic inj_take_log();
    logic [APB_DATA_W-1:0] log_word;
    bit slverr;
    bit done;
    int event_code;
    int array;
    u_apb.read(APB_ERR_LOG_OFS, log_word, slverr, done);
    if (!done || slverr || !log_word[APB_ERR_LOG_VALID_BIT]) return;
    event_code = int'(log_word[APB_ERR_LOG_EVENT_LSB+:APB_ERR_EVT_W]);
    array = int'(log_word[APB_ERR_LOG_ARRAY_LSB+:APB_ARRAY_W]);
    inj_events[array][event_code]++;
    $display("tb: error event %0d in array %0d at cycle %0d", event_code, array, cycle);
    inj_seen_ecc_single = array == APB_ARRAY_L1D_DATA && event_code == APB_ERR_EVT_CORRECTED;
    inj_seen_tag_single = array == APB_ARRAY_L1D_TAG && event_code == APB_ERR_EVT_CORRECTED;
    inj_seen_parity_l1i = (array == APB_ARRAY_L1I_TAG || array == APB_ARRAY_L1I_DATA) &&
        event_code == APB_ERR_EVT_REFETCHED;
    inj_seen_parity_tlb = array >= APB_ARRAY_ITLB && array <= APB_ARRAY_L2TLB &&
        event_code == APB_ERR_EVT_REFETCHED;
    apb_write_checked(APB_ERR_LOG_OFS, 32'(1) << APB_ERR_LOG_VALID_BIT);
  endtask

  // Arms a flip of one random bit in a random target of +inj_targets every +inj_every cycles,
  // unless the last one still waits for a write to its array
  task automatic inject_errors();
    jc_rng rng;
    int targets[$];
    rng = new(seed, 64'h1A5);
    for (int t = 0; t < 7; t++) if (inj_targets[t]) targets.push_back(t);
    if (targets.size() == 0) $fatal(1, "tb: +inj_targets=%h names no array", inj_targets);
    while (!u_trace.all_done()) begin
      logic [APB_DATA_W-1:0] value;
      bit slverr;
      bit done;
      int target;
      repeat (int'(inj_every)) @(posedge clk);
      inj_seen_ecc_single = 1'b0;
      inj_seen_tag_single = 1'b0;
      inj_seen_parity_l1i = 1'b0;
      inj_seen_parity_tlb = 1'b0;
      if (!rst_n || u_trace.all_done()) continue;
      inj_take_log();
      u_apb.read(APB_ERR_INJ_OFS, value, slverr, done);
      if (!done || slverr) begin
        $error("tb: ERR_INJ read failed (done %0d slverr %0d)", done, slverr);
        errors++;
        continue;
      end
      if (value[APB_ERR_INJ_ARM_BIT]) continue;
      target = targets[rng.below(targets.size())];
      value = '0;
      value[APB_ERR_INJ_ARM_BIT] = 1'b1;
      value[APB_ERR_INJ_TARGET_LSB+:APB_ARRAY_W] = APB_ARRAY_W'(target);
      value[APB_ERR_INJ_BIT0_LSB+:APB_ERR_INJ_POS_W] = APB_ERR_INJ_POS_W'(rng.below(inj_width(target)));
      apb_write_checked(APB_ERR_INJ_OFS, value);
      inj_armed++;
    end
  endtask

  // A single-bit flip is always recovered, so only CORRECTED and REFETCHED may be logged
  task automatic inj_check();
    logic [APB_DATA_W-1:0] status;
    bit slverr;
    bit done;
    int recovered;
    inj_take_log();
    u_apb.read(APB_ERR_STATUS_OFS, status, slverr, done);
    recovered = 0;
    for (int a = 0; a < 8; a++)
      recovered += int'(inj_events[a][APB_ERR_EVT_CORRECTED] + inj_events[a][APB_ERR_EVT_REFETCHED]);
    $display("tb: %0d single-bit flips armed, %0d recovered events logged, ERR_STATUS %h", inj_armed,
             recovered, status);
    if (inj_armed == 0) begin
      $error("tb: +inj_every is set, but no flip was armed");
      errors++;
    end
    if (!done || slverr || (status & ~(32'(1) << APB_ERR_EVT_CORRECTED) & ~(32'(1) << APB_ERR_EVT_REFETCHED) &
        ~(32'(1) << APB_ERR_EVT_BUS_FAULT) & ~(32'(1) << APB_ERR_EVT_BUS_PF)) != 0) begin
      $error("tb: ERR_STATUS %h after single-bit flips (done %0d slverr %0d)", status, done, slverr);
      errors++;
    end
  endtask

  cp_ecc_single :
  cover property (@(posedge clk) inj_seen_ecc_single);

  cp_tag_single :
  cover property (@(posedge clk) inj_seen_tag_single);

  cp_parity_l1i :
  cover property (@(posedge clk) inj_seen_parity_l1i);

  cp_parity_tlb :
  cover property (@(posedge clk) inj_seen_parity_tlb);


  // One injection at a chosen cycle (+inj_word, +inj_at) or on the program's request through an
  // I/O mailbox (+inj_mailbox), each logged error event with its address, and err_irq cleared as
  // software would clear it (+err_clear)
  localparam longint unsigned MAILBOX_ACK_OFS = 16;
  localparam int ERR_POLL_CYCLES = 8;
  localparam int ERR_CLEAR_CYCLES = 4;

  typedef struct {
    int code;
    int array;
    int hart;
    logic [PADDR_W-1:0] addr;
    longint unsigned cycle;
  } err_event_t;

  bit err_watch;
  bit err_clear;
  bit poison_ok;
  logic [APB_DATA_W-1:0] inj_word;
  longint unsigned inj_at;
  longint unsigned inj_mailbox;
  longint unsigned inj_acks;
  bit inj_pending;
  logic [APB_DATA_W-1:0] inj_current;
  logic [APB_DATA_W-1:0] inj_history[$];
  err_event_t err_events[$];
  err_event_t err_read_due[$];
  logic [63:0] err_expected[$];
  logic [APB_DATA_W-1:0] err_seen_status;
  longint unsigned err_overflows;
  longint unsigned err_clears;
  bit wb_poison_line[longint unsigned];
  logic [15:0] seen_event[8];
  bit [3:0] seen_walk_poison = '0;
  bit seen_poison_moved = 1'b0;
  bit seen_poison_after_walk = 1'b0;
  bit tag_loss_line[longint unsigned];

  function automatic string err_event_name(int code);
    case (code)
      1: return "CORRECTED";
      2: return "REFETCHED";
      3: return "POISON_TRAP";
      4: return "WB_POISON";
      5: return "TAG_LOSS";
      6: return "BUS_WB";
      7: return "BUS_IO_ST";
      8: return "BUS_ST_FILL";
      9: return "BUS_FAULT";
      10: return "BUS_PF";
      default: return $sformatf("event%0d", code);
    endcase
  endfunction

  // Arms ERR_INJ with a value and reads it back
  task automatic inj_arm(logic [APB_DATA_W-1:0] value);
    inj_current = value;
    inj_history.push_back(value);
    apb_write_checked(APB_ERR_INJ_OFS, value);
    inj_pending = value[APB_ERR_INJ_ARM_BIT];
    $display("tb: injection ERR_INJ %h armed at cycle %0d", value, u_trace.cycle);
  endtask

  // Clears every ERR_STATUS bit that is set, as a handler of err_irq would, and checks that
  // err_irq falls unless a new interrupting event came in between
  task automatic err_irq_clear();
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] after;
    bit slverr;
    bit done;
    u_apb.read(APB_ERR_STATUS_OFS, status, slverr, done);
    if (!done || slverr) begin
      $error("tb: ERR_STATUS read failed (done %0d slverr %0d)", done, slverr);
      errors++;
      return;
    end
    err_seen_status |= status;
    apb_write_checked(APB_ERR_STATUS_OFS, status);
    repeat (ERR_CLEAR_CYCLES) @(posedge clk);
    u_apb.read(APB_ERR_STATUS_OFS, after, slverr, done);
    err_seen_status |= after;
    if ((after & APB_ERR_STATUS_IRQ_MASK) == 0 && err_irq !== 1'b0) begin
      $error("tb: err_irq still high %0d cycles after ERR_STATUS %h was cleared", ERR_CLEAR_CYCLES, status);
      errors++;
    end else if ((status & APB_ERR_STATUS_IRQ_MASK) != 0) begin
      err_clears++;
      $display("tb: ERR_STATUS %h cleared at cycle %0d, now %h, err_irq %b", status, u_trace.cycle, after,
               err_irq);
    end
  endtask

  // Takes the event that ERR_LOG holds with its address, sees whether the armed flip was applied,
  // and clears err_irq
  task automatic err_poll();
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W-1:0] low;
    logic [APB_DATA_W-1:0] high;
    bit slverr;
    bit done;
    u_apb.read(APB_ERR_LOG_OFS, value, slverr, done);
    if (!done || slverr) begin
      $error("tb: ERR_LOG read failed (done %0d slverr %0d)", done, slverr);
      errors++;
      return;
    end
    if (value[APB_ERR_LOG_VALID_BIT]) begin
      err_event_t e;
      u_apb.read(APB_ERR_ADDR_LO_OFS, low, slverr, done);
      u_apb.read(APB_ERR_ADDR_HI_OFS, high, slverr, done);
      e.code = int'(value[APB_ERR_LOG_EVENT_LSB+:APB_ERR_EVT_W]);
      e.array = int'(value[APB_ERR_LOG_ARRAY_LSB+:APB_ARRAY_W]);
      e.hart = int'(value[APB_ERR_LOG_HART_BIT]);
      e.addr = {high[APB_ERR_ADDR_HI_W-1:0], low};
      e.cycle = u_trace.cycle;
      err_events.push_back(e);
      err_seen_status[e.code] = 1'b1;
      if (value[APB_ERR_LOG_OVERFLOW_BIT]) err_overflows++;
      $display("tb: error event %s array %0d hart %0d address %h at cycle %0d%s", err_event_name(e.code),
               e.array, e.hart, e.addr, e.cycle, value[APB_ERR_LOG_OVERFLOW_BIT] ? " (overflow)" : "");
      seen_event[e.array][e.code] = 1'b1;
      inj_seen_ecc_single = seen_event[APB_ARRAY_L1D_DATA][APB_ERR_EVT_CORRECTED];
      inj_seen_tag_single = seen_event[APB_ARRAY_L1D_TAG][APB_ERR_EVT_CORRECTED];
      inj_seen_parity_l1i = seen_event[APB_ARRAY_L1I_TAG][APB_ERR_EVT_REFETCHED] ||
          seen_event[APB_ARRAY_L1I_DATA][APB_ERR_EVT_REFETCHED];
      inj_seen_parity_tlb = seen_event[APB_ARRAY_ITLB][APB_ERR_EVT_REFETCHED] ||
          seen_event[APB_ARRAY_DTLB][APB_ERR_EVT_REFETCHED] || seen_event[APB_ARRAY_L2TLB][APB_ERR_EVT_REFETCHED];
      // The access that found a cache error may read its line only after the repair, so the
      // line is checked at the end of the run
      if (e.array <= APB_ARRAY_L1D_DATA) err_read_due.push_back(e);
      if (e.code == APB_ERR_EVT_WB_POISON) wb_poison_line[longint'(line_of(e.addr))] = 1'b1;
      if (e.code == APB_ERR_EVT_POISON_TRAP && u_trace.poison_line_moved.exists(longint'(line_of(e.addr)))) begin
        seen_poison_moved = 1'b1;
        if (seen_walk_poison != 0) seen_poison_after_walk = 1'b1;
      end
      if (e.code == APB_ERR_EVT_POISON_TRAP && u_trace.walk_poison_line.exists(longint'(line_of(e.addr))))
        seen_walk_poison[u_trace.walk_poison_line[longint'(line_of(e.addr))]] = 1'b1;
      if (e.code == APB_ERR_EVT_TAG_LOSS) tag_loss_line[longint'(line_of(e.addr))] = 1'b1;
      apb_write_checked(APB_ERR_LOG_OFS, APB_ERR_LOG_W1C_MASK);
    end
    if (inj_pending) begin
      u_apb.read(APB_ERR_INJ_OFS, value, slverr, done);
      if (done && !slverr && !value[APB_ERR_INJ_ARM_BIT]) begin
        inj_pending = 1'b0;
        $display("tb: injection ERR_INJ %h applied by cycle %0d", inj_current, u_trace.cycle);
      end
    end
    if (err_clear && err_irq === 1'b1) err_irq_clear();
  endtask

  // Requests of the program through the mailbox: offset 0 arms ERR_INJ, 8 names an event that
  // must be logged (code in bits 51:48, array in 54:52, address below, bit 55 set to name it in
  // order), 24 is a command of the L2
  // and its second agent (operation in bits 63:56, flags in 55:48, address below) with its data
  // at 32, and 16 answers with the number of arms and commands served
  localparam int MBOX_ARM = 0;
  localparam int MBOX_EXPECT = 8;
  localparam int MBOX_CMD = 24;
  localparam int MBOX_DATA = 32;
  localparam int MBOX_BYTES = 40;
  localparam int CMD_BI_ADD = 1;
  localparam int CMD_BI_SEND = 2;
  localparam int CMD_BI_AGENT_WRITE = 3;
  localparam int CMD_AGENT_READ = 4;
  localparam int CMD_AGENT_TAKE = 5;
  localparam int CMD_FLAG_DIRTY = 0;
  localparam int CMD_FLAG_READ = 1;
  localparam int CMD_FLAG_WAIT_READ = 2;
  localparam int CMD_WAIT_CYCLES = 5000;
  logic [63:0] mbox_value;
  logic [63:0] bi_batch[$];
  longint unsigned cmd_count;

  task automatic mbox_ack();
    inj_acks++;
    jc_mem_write64(longint'(inj_mailbox + MAILBOX_ACK_OFS), longint'(inj_acks), 8'hFF);
  endtask

  // Back-invalidates a line and waits for its response
  task automatic bi_and_wait(longint unsigned line, output bit met_read, output bit wb_after);
    int unsigned responses;
    responses = u_bi.rsp_count.exists(line) ? u_bi.rsp_count[line] : 0;
    u_bi.force_line(line);
    while (!(u_bi.rsp_count.exists(line) && u_bi.rsp_count[line] > responses)) @(posedge clk);
    met_read = u_bi.last_met_read[line];
    wb_after = u_bi.last_wb_after[line];
  endtask

  // The batch leaves together, and each line's response must show what the program said of it
  task automatic bi_send(logic [63:0] batch[$]);
    foreach (batch[i])
      fork
        automatic logic [63:0] cmd = batch[i];
        begin
          longint unsigned line;
          bit met_read;
          bit wb_after;
          line = longint'(line_of(cmd[PADDR_W-1:0]));
          bi_and_wait(line, met_read, wb_after);
          $display("tb: back-invalidate of line %h answered at cycle %0d, read open at acceptance %0d, write-back before the response %0d",
                   line << LINE_OFF_W, u_trace.cycle, met_read, wb_after);
          if (cmd[48+CMD_FLAG_DIRTY] && !wb_after) begin
            $error("tb: back-invalidate of dirty line %h answered without a write-back", line << LINE_OFF_W);
            errors++;
          end
          if (cmd[48+CMD_FLAG_READ] && !met_read) begin
            $error("tb: back-invalidate of line %h met no read in flight, which the program asked for",
                   line << LINE_OFF_W);
            errors++;
          end
        end
      join_none
  endtask

  task automatic mbox_command(logic [63:0] cmd, logic [63:0] data);
    longint unsigned line;
    bit met_read;
    bit wb_after;
    line = longint'(line_of(cmd[PADDR_W-1:0]));
    cmd_count++;
    $display("tb: mailbox command %0d for %h data %h at cycle %0d", cmd[63:56], cmd[PADDR_W-1:0], data, u_trace.cycle);
    case (int'(cmd[63:56]))
      CMD_BI_ADD: bi_batch.push_back(cmd);
      CMD_BI_SEND: begin
        bi_send(bi_batch);
        bi_batch.delete();
      end
      CMD_BI_AGENT_WRITE: begin
        u_bi.agent_addr[line] = cmd[PADDR_W-1:0];
        u_bi.agent_data[line] = data;
        if (cmd[48+CMD_FLAG_WAIT_READ])
          fork
            automatic logic [63:0] held = cmd;
            automatic longint unsigned held_line = line;
            begin
              int waited;
              waited = 0;
              while (!u_bi.rd_open.exists(held_line) && waited < CMD_WAIT_CYCLES) begin
                @(posedge clk);
                waited++;
              end
              bi_send('{held});
            end
          join_none
        else bi_send('{cmd});
      end
      CMD_AGENT_READ: begin
        logic [63:0] value;
        bi_and_wait(line, met_read, wb_after);
        value = jc_mem_read64(longint'(cmd[PADDR_W-1:0]));
        $display("tb: the second agent reads %h at %h after the response (write-back before it %0d)", value,
                 cmd[PADDR_W-1:0], wb_after);
        if (value != data) begin
          $error("tb: the second agent read %h at %h, the core stored %h", value, cmd[PADDR_W-1:0], data);
          errors++;
        end
        if (cmd[48+CMD_FLAG_DIRTY] && !wb_after) begin
          $error("tb: back-invalidate of dirty line %h answered without a write-back", line << LINE_OFF_W);
          errors++;
        end
      end
      CMD_AGENT_TAKE: begin
        bi_and_wait(line, met_read, wb_after);
        u_mem.agent_word[line] = data;
        u_mem.agent_addr[line] = cmd[PADDR_W-1:0];
        $display("tb: the second agent holds line %h and writes %h at %h", line << LINE_OFF_W, data,
                 cmd[PADDR_W-1:0]);
      end
      default: begin
        $error("tb: mailbox command %h is not known", cmd);
        errors++;
      end
    endcase
  endtask

  task automatic err_mailbox();
    logic [PADDR_W-1:0] addr;
    logic [63:0] value;
    while (u_mem.mbox_addr.size() != 0) begin
      addr  = u_mem.mbox_addr.pop_front();
      value = u_mem.mbox_data.pop_front();
      case (int'(addr - PADDR_W'(inj_mailbox)))
        MBOX_ARM: begin
          inj_arm(value[APB_DATA_W-1:0]);
          mbox_ack();
        end
        MBOX_EXPECT: err_expected.push_back(value);
        MBOX_DATA: mbox_value = value;
        MBOX_CMD: begin
          mbox_command(value, mbox_value);
          mbox_ack();
        end
        default: ;
      endcase
    end
  endtask

  task automatic err_watch_loop();
    bit armed;
    armed = 1'b0;
    while (!u_trace.all_done()) begin
      @(posedge clk);
      if (!rst_n || released < 3) continue;
      if (inj_mailbox != 0) err_mailbox();
      if (!armed && inj_at != 0 && u_trace.cycle >= inj_at) begin
        armed = 1'b1;
        inj_arm(inj_word);
      end
      if (u_trace.cycle % ERR_POLL_CYCLES == 0) err_poll();
    end
  endtask

  // Events named in order (bit 55 of the mailbox word) are the first logged events of their
  // code, one for one, so each names the access that raised it and no later one. With bit 56
  // set they are counted among the events of the hart in bit 57 alone, whose HART must match.
  task automatic err_order_check();
    int taken[16][3];
    foreach (taken[c, h]) taken[c][h] = 0;
    foreach (err_expected[i])
    if (err_expected[i][55]) begin
      int code;
      int array;
      int hart;
      int seen;
      int index;
      code  = int'(err_expected[i][51:48]);
      array = int'(err_expected[i][54:52]);
      hart  = err_expected[i][56] ? int'(err_expected[i][57]) : 2;
      seen = 0;
      index = -1;
      foreach (err_events[k])
      if (err_events[k].code == code && (hart == 2 || err_events[k].hart == hart)) begin
        if (seen == taken[code][hart]) index = k;
        seen++;
      end
      taken[code][hart]++;
      if (index < 0) begin
        $error("tb: expected %s number %0d%s at array %0d address %h, only %0d logged (%0d overflows)",
               err_event_name(code), taken[code][hart], hart == 2 ? "" : $sformatf(" of hart %0d", hart), array,
               err_expected[i][PADDR_W-1:0], seen, err_overflows);
        errors++;
      end else if (err_events[index].array != array ||
                   line_of(err_events[index].addr) != line_of(err_expected[i][PADDR_W-1:0])) begin
        $error("tb: %s number %0d%s named array %0d hart %0d address %h at cycle %0d, expected array %0d line %h",
               err_event_name(code), taken[code][hart], hart == 2 ? "" : $sformatf(" of hart %0d", hart),
               err_events[index].array, err_events[index].hart, err_events[index].addr, err_events[index].cycle,
               array, longint'(line_of(err_expected[i][PADDR_W-1:0])) << LINE_OFF_W);
        errors++;
      end else
        $display("tb: %s number %0d%s names array %0d hart %0d address %h as expected", err_event_name(code),
                 taken[code][hart], hart == 2 ? "" : $sformatf(" of hart %0d", hart), array, err_events[index].hart,
                 err_events[index].addr);
    end
  endtask

  // Every named event was logged, and every POISON_TRAP names the line of a load that took cause 24
  task automatic err_final_check();
    longint unsigned poison_events;
    if (inj_pending) $display("tb: injection ERR_INJ %h not applied by the end", inj_current);
    foreach (err_expected[i]) begin
      int code;
      int array;
      bit found;
      code  = int'(err_expected[i][51:48]);
      array = int'(err_expected[i][54:52]);
      found = 1'b0;
      foreach (err_events[k])
      if (err_events[k].code == code && err_events[k].array == array &&
          (!err_expected[i][56] || err_events[k].hart == int'(err_expected[i][57])) &&
          (array >= APB_ARRAY_ITLB && array <= APB_ARRAY_L2TLB ?
           err_events[k].addr[38:12] == err_expected[i][38:12] :
           line_of(err_events[k].addr) == line_of(err_expected[i][PADDR_W-1:0])))
        found = 1'b1;
      if (found) $display("tb: expected event %s array %0d address %h logged", err_event_name(code), array,
                          err_expected[i][PADDR_W-1:0]);
      else begin
        $error("tb: expected event %s array %0d address %h was not logged", err_event_name(code), array,
               err_expected[i][PADDR_W-1:0]);
        errors++;
      end
    end
    err_order_check();
    foreach (err_events[k])
    if (err_events[k].code == APB_ERR_EVT_POISON_TRAP && !u_trace.poison_line.exists(
            longint'(line_of(err_events[k].addr))) && !u_trace.walk_poison_line.exists(
            longint'(line_of(err_events[k].addr)))) begin
      $error("tb: POISON_TRAP names line %h, where no load or walk took cause 24", err_events[k].addr);
      errors++;
    end
    // A load of a hart in runahead raises nothing, so there is no POISON_TRAP without a trap
    poison_events = 0;
    foreach (err_events[k]) if (err_events[k].code == APB_ERR_EVT_POISON_TRAP) poison_events++;
    if (poison_events > u_trace.poison_traps) begin
      $error("tb: %0d POISON_TRAP events logged for %0d loads that took cause 24", poison_events,
             u_trace.poison_traps);
      errors++;
    end
    if (u_trace.poison_traps != 0 && !err_seen_status[APB_ERR_EVT_POISON_TRAP]) begin
      $error("tb: %0d loads took cause 24 and no POISON_TRAP was logged", u_trace.poison_traps);
      errors++;
    end
    foreach (tag_loss_line[line]) begin
      bit dirty;
      dirty = 1'b0;
      for (int h = 0; h < NUM_HARTS; h++)
      for (int b = 0; b < LINE_BYTES; b++) if (u_trace.stored[h].exists((line << LINE_OFF_W) + b)) dirty = 1'b1;
      if (!dirty) begin
        $error("tb: TAG_LOSS names line %h, which no committed store wrote", line << LINE_OFF_W);
        errors++;
      end
    end
    $display("tb: error events seen %h, %0d logged, %0d overflows, %0d err_irq clears, %0d loads took cause 24",
             err_seen_status, err_events.size(), err_overflows, err_clears, u_trace.poison_traps);
  endtask

  cp_ecc_double_clean :
  cover property (@(posedge clk) seen_event[APB_ARRAY_L1D_DATA][APB_ERR_EVT_REFETCHED]);

  // POISON_TRAP logged with the PTE line of a fetch, load and store walk that took cause 24
  cp_walk_poison_fetch :
  cover property (@(posedge clk) seen_walk_poison[1]);

  cp_walk_poison_load :
  cover property (@(posedge clk) seen_walk_poison[2]);

  cp_walk_poison_store :
  cover property (@(posedge clk) seen_walk_poison[3]);

  // POISON_TRAP logged with the data line of a load through a virtual page other than its
  // physical page, and such an event after one logged with a walk's PTE line
  cp_poison_trap_translated :
  cover property (@(posedge clk) seen_poison_moved);

  cp_poison_data_after_walk :
  cover property (@(posedge clk) seen_poison_after_walk);

  cp_ecc_poison_trap :
  cover property (@(posedge clk) seen_event[APB_ARRAY_L1D_DATA][APB_ERR_EVT_POISON_TRAP]);

  cp_ecc_poison_wb :
  cover property (@(posedge clk) seen_event[APB_ARRAY_L1D_DATA][APB_ERR_EVT_WB_POISON]);

  cp_tag_double_clean :
  cover property (@(posedge clk) seen_event[APB_ARRAY_L1D_TAG][APB_ERR_EVT_REFETCHED]);

  cp_tag_double_dirty :
  cover property (@(posedge clk) seen_event[APB_ARRAY_L1D_TAG][APB_ERR_EVT_TAG_LOSS]);

  // Bus events that name their transaction kind, logged with array 7
  cp_bus_err_pf :
  cover property (@(posedge clk) seen_event[APB_ARRAY_NONE][APB_ERR_EVT_BUS_PF]);

  cp_bus_err_wb :
  cover property (@(posedge clk) seen_event[APB_ARRAY_NONE][APB_ERR_EVT_BUS_WB]);

  cp_bus_err_io_st :
  cover property (@(posedge clk) seen_event[APB_ARRAY_NONE][APB_ERR_EVT_BUS_IO_ST]);

  cp_bus_err_st_fill :
  cover property (@(posedge clk) seen_event[APB_ARRAY_NONE][APB_ERR_EVT_BUS_ST_FILL]);

  // Data bits that the armed L1D data flips invert
  function automatic logic [63:0] inj_data_mask();
    logic [63:0] mask;
    mask = '0;
    foreach (inj_history[i])
    if (inj_history[i][APB_ERR_INJ_TARGET_LSB+:APB_ARRAY_W] == APB_ARRAY_L1D_DATA) begin
      int bit0;
      int bit1;
      bit0 = int'(inj_history[i][APB_ERR_INJ_BIT0_LSB+:APB_ERR_INJ_POS_W]);
      bit1 = int'(inj_history[i][APB_ERR_INJ_BIT1_LSB+:APB_ERR_INJ_POS_W]);
      if (bit0 < 64) mask[bit0] = 1'b1;
      if (inj_history[i][APB_ERR_INJ_DOUBLE_BIT] && bit1 < 64) mask[bit1] = 1'b1;
    end
    return mask;
  endfunction

  // Prints the error registers in one line for the scripts that read the log
  task automatic print_error_registers();
    logic [APB_DATA_W-1:0] value[5];
    logic [APB_ADDR_W-1:0] addr[5];
    bit slverr;
    bit done;
    addr = '{APB_ERR_INJ_OFS, APB_ERR_STATUS_OFS, APB_ERR_LOG_OFS, APB_ERR_ADDR_LO_OFS,
             APB_ERR_ADDR_HI_OFS};
    foreach (addr[i]) begin
      u_apb.read(addr[i], value[i], slverr, done);
      if (!done || slverr) begin
        $error("tb: APB read %h failed (done %0d slverr %0d)", addr[i], done, slverr);
        errors++;
      end
    end
    $display("tb: error registers ERR_INJ %h ERR_STATUS %h ERR_LOG %h ERR_ADDR %h%h", value[0], value[1],
             value[2], value[4], value[3]);
  endtask

  // Loads every hart's program and resets its reference
  task automatic load_programs();
    for (int h = 0; h < NUM_HARTS; h++) begin
      longint entry;
      longint sym;
      if (jc_mem_load_elf(elf[h], entry) != 0) $fatal(1, "tb: cannot load %s", elf[h]);
      sym = jc_elf_symbol(elf[h], "tohost");
      if (sym == -1) $fatal(1, "tb: %s has no tohost symbol", elf[h]);
      boot_addr[h*PADDR_W+:PADDR_W] = PADDR_W'(entry);
      u_trace.elf_name[h] = elf[h];
      u_trace.tohost[h] = sym;
      u_mem.watch_addr[h] = PADDR_W'(sym);
      u_mem.watch_seen[h] = 1'b0;
      jc_ref_reset_hart(h, entry);
      u_irq.refresh();
      $display("tb: hart %0d runs %s from %h, tohost at %h", h, elf[h], entry, sym);
    end
  endtask

  task automatic apb_write_checked(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    bit slverr;
    bit done;
    u_apb.write(addr, data, slverr, done);
    if (!done || slverr) begin
      $error("tb: APB write %h of %h failed (done %0d slverr %0d)", addr, data, done, slverr);
      errors++;
    end
  endtask

  longint unsigned low_setup_edge;

  task automatic apb_read64(logic [APB_ADDR_W-1:0] addr, output longint unsigned value);
    logic [APB_DATA_W-1:0] lo;
    logic [APB_DATA_W-1:0] hi;
    bit slverr;
    bit done;
    u_apb.read(addr, lo, slverr, done);
    low_setup_edge = u_apb.setup_edge;
    if (done && !slverr) u_apb.read(addr + 4, hi, slverr, done);
    if (!done || slverr) begin
      $error("tb: APB read %h failed (done %0d slverr %0d)", addr, done, slverr);
      errors++;
    end
    value = {hi, lo};
  endtask

  // Settings through APB, given as +apbw<n>=ADDR:DATA in hex, then +ra_ctrl=HEX for every hart
  task automatic program_settings();
    string text;
    int addr;
    int data;
    repeat (int'(plus_dec("apbw_delay", 0))) @(posedge clk);
    for (int n = 0; n < APB_WRITES_MAX; n++)
      if ($value$plusargs($sformatf("apbw%0d=%%s", n), text)) begin
        if ($sscanf(text, "%h:%h", addr, data) != 2) $fatal(1, "tb: bad +apbw%0d=%s", n, text);
        apb_write_checked(APB_ADDR_W'(addr), data);
      end
    if ($value$plusargs("ra_ctrl=%h", data)) begin
      for (int h = 0; h < NUM_HARTS; h++)
        apb_write_checked(APB_HART_BASE_OFS + APB_HART_STRIDE * h + APB_RA_CTRL_OFS, data);
      $display("tb: RA_CTRL of every hart written with %h by cycle %0d", data, u_mem.cycle);
    end
  endtask

  // Starts an access on every slave port in the first cycle after reset
  task automatic after_reset();
    logic [APB_DATA_W-1:0] id;
    bit slverr;
    bit done;
    u_apb.read(APB_ID_OFS, id, slverr, done);
    if (!done || slverr || id != APB_ID_RST) begin
      $error("tb: ID register read %h after reset (done %0d slverr %0d), expected %h", id, done,
             slverr, APB_ID_RST);
      errors++;
    end
    program_settings();
  endtask

  // Asserts reset between clock edges, then releases it. The APB read of the ID register
  // starts in reset and stays open through it, so it can end in the first cycle after reset.
  task automatic apply_reset(bit reload);
    #(1 + (reload ? seed % (2 * HALF_PERIOD - 1) : 0));
    rst_n = 1'b0;
    resets++;
    fork
      after_reset();
    join_none
    repeat (int'(reset_cycles)) @(posedge clk);
    if (reload) load_programs();
    #(HALF_PERIOD / 2 + 1);
    rst_n = 1'b1;
    $display("tb: reset %0d released at cycle %0d", resets, cycle);
  endtask

  // Flushes the L1s by back-invalidates and compares memory with the committed stores
  task automatic final_memory_check();
    longint unsigned lines[$];
    int round;
    int bad;
    int lost;
    int flipped;
    logic [63:0] poison_mask;
    repeat (int'(drain_cycles)) @(posedge clk);
    u_bi.pause(1'b1);
    foreach (u_bi.ever_read[line]) lines.push_back(line);
    for (round = 0; round < 4 && lines.size() != 0; round++) begin
      u_bi.mark();
      foreach (lines[i]) u_bi.force_line(lines[i]);
      $display("tb: flush round %0d, %0d lines", round, lines.size());
      while (u_bi.busy() != 0) @(posedge clk);
      repeat (int'(drain_cycles)) @(posedge clk);
      lines.delete();
      foreach (u_bi.read_since_mark[line])
      for (int h = 0; h < NUM_HARTS; h++)
      for (int b = 0; b < LINE_BYTES; b++)
      if (u_trace.stored[h].exists((line << LINE_OFF_W) + b)) begin
        lines.push_back(line);
        b = LINE_BYTES;
        h = NUM_HARTS;
      end
    end
    if (lines.size() != 0) begin
      $error("tb: stored lines still read again after %0d flush rounds", round);
      errors++;
    end
    if (err_watch) err_poll();
    poison_mask = inj_data_mask();
    bad = 0;
    lost = 0;
    flipped = 0;
    for (int h = 0; h < NUM_HARTS; h++)
      foreach (u_trace.stored[h][addr]) begin
        logic [63:0] word;
        logic [7:0] value;
        bit match;
        if (is_io(PADDR_W'(addr)) || u_mem.write_fails(PADDR_W'(addr))) continue;
        word  = jc_mem_read64(addr & ~longint'(7));
        value = word[8*(addr%8)+:8];
        if (jc_ref_final_byte(addr, int'(value)) != 0) begin
          $error("tb: %s", jc_ref_last_error());
          bad++;
        end
        match = 1'b0;
        for (int g = 0; g < NUM_HARTS; g++)
        if (u_trace.stored[g].exists(addr) && u_trace.stored[g][addr] == value) match = 1'b1;

        // A dirty line lost to a tag error, and a poisoned word written back as read
        if (!match && tag_loss_line.exists(addr >> LINE_OFF_W)) begin
          lost++;
          continue;
        end
        if (!match && wb_poison_line.exists(addr >> LINE_OFF_W) &&
            (value ^ u_trace.stored[h][addr]) == poison_mask[8*(addr%8)+:8]) begin
          flipped++;
          continue;
        end
        if (!match) begin
          if (bad < 8)
            $error(
                "tb: memory byte %h holds %h after the flush, hart %0d stored %h",
                addr,
                value,
                h,
                u_trace.stored[h][addr]
            );
          bad++;
        end
      end
    if (bad != 0) errors++;
    $display("tb: final memory check of %0d stored bytes, %0d wrong", u_trace.stored[0].num(), bad);
    if (flipped < expect_flipped) begin
      $error("tb: %0d written-back bytes differ by the injected bits, expected at least %0d", flipped,
             expect_flipped);
      errors++;
    end
    if (lost != 0 || flipped != 0)
      $display("tb: %0d stored bytes lost with a tag, %0d differ by the injected bits of a poisoned write-back",
               lost, flipped);
  endtask

  // Trace cycle, or testbench cycle less the counter lag, in which the last low-word read began
  function automatic longint unsigned apb_started(bit tb_cycle);
    longint unsigned ago;
    ago = u_apb.edges - low_setup_edge;
    if (tb_cycle) return cycle > ago + COUNTER_LAG + 2 ? cycle - ago - COUNTER_LAG - 2 : 0;
    return u_trace.cycle > ago ? u_trace.cycle - ago : 0;
  endfunction

  // Reads the counters of hart h as the hart ends
  task automatic read_hart_counters(int h);
    logic [APB_ADDR_W-1:0] base;
    hart_counters_t c;
    longint unsigned low;
    longint unsigned high;
    longint unsigned cycle_at;
    base = APB_HART_BASE_OFS + APB_HART_STRIDE * h;

    // INSTRET counts the hart's commit slots since reset, up to 8 cycles late
    apb_read64(base + APB_INSTRET_LO_OFS, c.instret);
    c.at = apb_started(0);
    low  = u_trace.instret_at(h, c.at > COUNTER_LAG + 2 ? c.at - COUNTER_LAG - 2 : 0);
    high = u_trace.instret[h];
    if (c.instret < low || c.instret > high) begin
      $error("tb: hart %0d INSTRET %0d, the trace shows between %0d and %0d commits", h, c.instret,
             low, high);
      errors++;
    end

    // CYCLE counts every cycle after reset, up to 8 cycles late
    apb_read64(base + APB_CYCLE_LO_OFS, c.cycle);
    cycle_at = apb_started(0);
    if (c.cycle + COUNTER_LAG + 2 < cycle_at || c.cycle > u_trace.cycle) begin
      $error("tb: hart %0d CYCLE %0d, read between cycles %0d and %0d after reset", h, c.cycle,
             cycle_at, u_trace.cycle);
      errors++;
    end
    apb_read64(base + APB_RA_ENTERED_LO_OFS, c.ra_entered);
    apb_read64(base + APB_RA_FLT_SHORT_LO_OFS, c.ra_short);
    apb_read64(base + APB_RA_FLT_OVERLAP_LO_OFS, c.ra_overlap);
    apb_read64(base + APB_RA_FLT_USELESS_LO_OFS, c.ra_useless);
    apb_read64(base + APB_RA_CYCLES_LO_OFS, c.ra_cycles);
    apb_read64(base + APB_PF_ISSUED_LO_OFS, c.pf_issued);
    apb_read64(base + APB_PF_DROPPED_LO_OFS, c.pf_dropped);
    c.read = 1'b1;
    hart_counters[h] = c;
  endtask

  task automatic read_core_counters();
    core_counters_at = u_trace.cycle;
    apb_read64(APB_MSHR_OCC_LO_OFS, mshr_occ);
    apb_read64(APB_MSHR_FULL_LO_OFS, mshr_full);
    apb_read64(APB_BUS_ERR_LO_OFS, bus_err);
    bus_err_low = err_history[apb_started(1) % ERR_HISTORY];
    bus_err_high = u_mem.stat_err_since_reset;
    core_counters_read = 1'b1;
  endtask

  // Prints the outcome counts a program keeps between its jc_counts and jc_counts_end symbols
  task automatic print_counts(int h);
    longint first;
    longint last;
    string text;
    first = jc_elf_symbol(elf[h], "jc_counts");
    last  = jc_elf_symbol(elf[h], "jc_counts_end");
    if (first == -1 || last == -1) return;
    text = "";
    for (longint addr = first; addr < last; addr += 8)
      text = {text, $sformatf(" %0d", jc_ref_read64(addr))};
    $display("tb: hart %0d counts:%s", h, text);
  endtask

  // Prints the report from the counters, and the trace's own figures beside them
  task automatic final_report();
    longint unsigned cycles;
    while (!core_counters_read) @(posedge clk);
    for (int h = 0; h < NUM_HARTS; h++) while (!hart_counters[h].read) @(posedge clk);
    if (NUM_HARTS > 1 || u_bi.fill_take.num() != 0) $display("tb: %s", jc_ref_memory_order_summary());
    for (int h = 0; h < NUM_HARTS; h++) print_counts(h);
    for (int h = 0; h < NUM_HARTS; h++) begin
      hart_counters_t c;
      longint unsigned slots;
      c = hart_counters[h];
      $display("tb: hart %0d program %s", h, elf[h]);
      $display("tb: hart %0d counters: cycles %0d instructions %0d ipc %0.3f", h, c.cycle, c.instret,
               c.cycle == 0 ? 0.0 : real'(c.instret) / real'(c.cycle));
      $display(
          "tb: hart %0d runahead: periods entered %0d, filtered %0d (short %0d, overlapping %0d, useless %0d), cycles %0d",
          h, c.ra_entered, c.ra_short + c.ra_overlap + c.ra_useless, c.ra_short, c.ra_overlap,
          c.ra_useless, c.ra_cycles);
      $display("tb: hart %0d prefetches issued %0d dropped %0d", h, c.pf_issued, c.pf_dropped);
      cycles = u_trace.done_cycle[h];
      $display("tb: hart %0d trace: cycles %0d instructions %0d ipc %0.3f traps %0d interrupts %0d",
               h, cycles, u_trace.done_instret[h],
               cycles == 0 ? 0.0 : real'(u_trace.done_instret[h]) / real'(cycles), u_trace.traps[h],
               u_trace.interrupts[h]);
      slots = 0;
      for (int k = 0; k <= SLOTS; k++) slots += u_trace.commit_hist[h][k] * (SLOTS - k);
      $display(
          "tb: hart %0d commit slots: cycles with 0 1 2 3 4 commits %0d %0d %0d %0d %0d, slots lost %0d of %0d (%0.1f%%)",
          h, u_trace.commit_hist[h][0], u_trace.commit_hist[h][1], u_trace.commit_hist[h][2],
          u_trace.commit_hist[h][3], u_trace.commit_hist[h][4], slots, SLOTS * cycles,
          cycles == 0 ? 0.0 : 100.0 * real'(slots) / real'(SLOTS * cycles));
    end

    // BUS_ERR counts the error responses the L2 model sent since reset
    if (bus_err < bus_err_low || bus_err > bus_err_high) begin
      $error("tb: BUS_ERR %0d, the L2 model had sent between %0d and %0d error responses", bus_err,
             bus_err_low, bus_err_high);
      errors++;
    end
    if (err_irq_events != 0) begin
      logic [APB_DATA_W-1:0] status;
      logic [APB_DATA_W-1:0] log_word;
      bit slverr;
      bit done;
      u_apb.read(APB_ERR_STATUS_OFS, status, slverr, done);
      u_apb.read(APB_ERR_LOG_OFS, log_word, slverr, done);
      $display("tb: ERR_STATUS %h ERR_LOG %h", status, log_word);
    end
    cycles = core_counters_at;
    $display(
        "tb: MSHR occupancy %0d MSHR-cycles over %0d cycles, %0.2f on average, all 16 in use for %0d cycles",
        mshr_occ, cycles, cycles == 0 ? 0.0 : real'(mshr_occ) / real'(cycles), mshr_full);
    $display(
        "tb: AXI reads %0d (L2 hits %0d, misses %0d) writes %0d, back-invalidates %0d, err_irq events %0d",
        u_mem.stat_reads, u_mem.stat_l2_hits, u_mem.stat_l2_misses, u_mem.stat_writes,
        u_bi.stat_responses, err_irq_events);
  endtask

  task automatic finish_test();
    int failed;
    failed = 0;
    u_fence_iso.report();
    for (int h = 0; h < NUM_HARTS; h++) begin
      logic [63:0] value;
      value = u_trace.tohost_word[h];
      if (!u_trace.done[h]) begin
        $error("tb: hart %0d did not finish", h);
        failed++;
      end else if (value != 1) begin
        if (value[0]) $error("tb: hart %0d failed with code %0d", h, value >> 1);
        else $error("tb: hart %0d wrote tohost %h, which is not an exit", h, value);
        failed++;
      end
    end
    failed += u_core.u_mmu_monitor.check();
    foreach (err_read_due[i])
    if (!u_bi.ever_read.exists(longint'(line_of(err_read_due[i].addr)))) begin
      $error("tb: %s of array %0d names line %h, which the core never read", err_event_name(err_read_due[i].code),
             err_read_due[i].array, err_read_due[i].addr);
      failed++;
    end
    failed += u_core.u_mem_cover_checker.check();
    failed += u_core.u_wake_share_checker.check();
    failed += u_core.u_wake_edge_checker.check();
    failed += u_core.u_sleep_walk_checker.check();
    failed += u_core.u_fault_monitor.check();
    failed += take_check();
    failed += u_fence.finish_check();
    failed += u_fence_iso.finish_check();
    if (across_hits < expect_across) begin
      $error("tb: pc %h committed %0d times with a slow read open, expected at least %0d", across_pc,
             across_hits, expect_across);
      failed++;
    end
    if (u_mem.fixlat_hi > u_mem.fixlat_lo)
      $display("tb: slow region: at most %0d L1D line reads open at once, first at cycle %0d",
               u_mem.fixlat_data_peak, u_mem.fixlat_data_peak_cycle);
    if (lat_peak_set && longint'(u_mem.fixlat_data_peak) != lat_peak) begin
      $error("tb: at most %0d L1D line reads of the slow region were open at once, expected exactly %0d",
             u_mem.fixlat_data_peak, lat_peak);
      failed++;
    end
    if (u_mem.stat_wb_after_held_b < expect_wb_after_wb) begin
      $error("tb: %0d write-backs followed a held B of their line at once, expected at least %0d",
             u_mem.stat_wb_after_held_b, expect_wb_after_wb);
      failed++;
    end
    if (err_irq_events < err_irq_expect) begin
      $error("tb: err_irq rose %0d times, expected at least %0d", err_irq_events, err_irq_expect);
      failed++;
    end
    if (u_trace.all_done() && io_reads.size() != 0) begin
      $error("tb: %0d AXI I/O reads served no committed load", io_reads.size());
      failed++;
    end
    if (reset_traffic && resets < 2) begin
      $error("tb: the reset in traffic did not happen");
      failed++;
    end
    if (hold_resets < reset_hold) begin
      $error("tb: %0d of the %0d resets between edges with PREADY and err_irq high happened", hold_resets,
             reset_hold);
      failed++;
    end
    if (idle_resets < reset_idle) begin
      $error("tb: %0d of the %0d resets with idle ports happened", idle_resets, reset_idle);
      failed++;
    end
    if (reset_traffic && u_apb.stat_through_reset == 0) begin
      $error("tb: no APB transfer stayed open through the reset in traffic");
      failed++;
    end
    failed += errors + int'(u_mem.stat_contract_errors) + int'(u_bi.stat_errors) +
        int'(jc_sva_pkg::failures) + int'(u_trace.mismatch);
    if (failed == 0) $display("tb: PASS seed %0d", seed);
    else $display("tb: FAIL seed %0d, %0d errors", seed, failed);
    $finish;
  endtask

  // Resets the core once reads, writes, a back-invalidate and an APB access are all in flight
  task automatic reset_in_traffic();
    logic [APB_DATA_W-1:0] value;
    bit slverr;
    bit done;
    bit started;
    started = 1'b0;
    while (cycle < reset_traffic_limit) begin
      @(posedge clk);
      if (cycle < reset_traffic_from || u_mem.rd_count == 0 || u_mem.wr_count == 0 ||
          u_bi.bi_open.num() == 0)
        continue;

      // RA_ENTRY of hart 0, read through the reset, returns its reset value
      fork
        begin
          u_apb.read(APB_HART_BASE_OFS + APB_RA_ENTRY_OFS, value, slverr, done);
          if (!done || slverr || value != 32'h20) begin
            $error("tb: RA_ENTRY read through reset returned %h (done %0d slverr %0d), expected 20",
                   value, done, slverr);
            errors++;
          end
        end
      join_none

      // Reset falls inside the access phase, before the edge that could complete it
      @(u_apb.access_phase);
      $display(
          "tb: reset in traffic at cycle %0d: %0d reads and %0d writes open, %0d back-invalidates open, APB access phase",
          cycle, u_mem.rd_count, u_mem.wr_count, u_bi.bi_open.num());
      started = 1'b1;
      apply_reset(1'b1);
      break;
    end
    if (!started) begin
      $error("tb: reset in traffic: reads, writes and a back-invalidate were never open together by cycle %0d",
             reset_traffic_limit);
      errors++;
    end
  endtask

  // Clears RA_CTRL.EN of hart 0 while the hart runs ahead, then sets it again after a while
  task automatic ra_disable_mid(longint unsigned times);
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] value;
    bit slverr;
    bit done;
    longint unsigned cleared;
    addr = APB_HART_BASE_OFS + APB_RA_CTRL_OFS;
    cleared = 0;
    while (cleared < times && !u_trace.all_done()) begin
      @(posedge clk);
      if (!rst_n) continue;
      u_apb.read(addr, value, slverr, done);
      if (!done || slverr || !value[APB_RA_CTRL_ACTIVE_BIT]) continue;
      apb_write_checked(addr, value & APB_RA_CTRL_WMASK & ~(32'(1) << APB_RA_CTRL_EN_BIT));
      cleared++;
      $display("tb: RA_CTRL.EN of hart 0 cleared in runahead at cycle %0d", cycle);
      repeat (int'(ra_disable_gap)) @(posedge clk);
      apb_write_checked(addr, value & APB_RA_CTRL_WMASK);
    end
    if (cleared < times) begin
      $error("tb: RA_CTRL.EN was cleared in runahead %0d times of %0d", cleared, times);
      errors++;
    end
  endtask

  // Clears RA_CTRL.EN of hart 0 a set number of cycles before the fill of each read in the
  // fixed-latency window is due, one cycle earlier for every line, and sets it again after a
  // while (+ra_disable_fill=LEAD,+ra_disable_fill_n=COUNT). Only the first read of each line
  // counts. The exit then comes just before the
  // blocking fill, so the refetched load looks the line up about when the last beat arrives.
  task automatic ra_disable_fill(longint unsigned first_lead, longint unsigned count);
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] value;
    bit slverr;
    bit done;
    longint unsigned cleared;
    longint unsigned lead;
    bit seen[longint unsigned];
    addr = APB_HART_BASE_OFS + APB_RA_CTRL_OFS;
    cleared = 0;
    do begin
      @(posedge clk);
      u_apb.read(addr, value, slverr, done);
    end while (!done || slverr);
    for (longint unsigned i = 0; i < count && !u_trace.all_done(); i++) begin
      do @(posedge clk);
      while (!(rst_n && axi_arvalid && axi_arready && axi_araddr >= u_mem.fixlat_lo && axi_araddr < u_mem.fixlat_hi &&
               !seen.exists(longint'(axi_araddr) >> 6)) && !u_trace.all_done());
      if (u_trace.all_done()) break;
      seen[longint'(axi_araddr) >> 6] = 1'b1;
      lead = first_lead + i;
      $display("tb: read of %h accepted at cycle %0d, RA_CTRL.EN cleared %0d cycles before it is due",
               axi_araddr, cycle, lead);
      repeat (int'(u_mem.fixlat - lead)) @(posedge clk);
      apb_write_checked(addr, value & APB_RA_CTRL_WMASK & ~(32'(1) << APB_RA_CTRL_EN_BIT));
      cleared++;
      repeat (int'(ra_disable_gap)) @(posedge clk);
      apb_write_checked(addr, value & APB_RA_CTRL_WMASK);
    end
    if (cleared < count) begin
      $error("tb: RA_CTRL.EN was cleared before %0d fills of %0d", cleared, count);
      errors++;
    end
  endtask

  // Resets that fall between two edges while PREADY of an APB read and err_irq_o are high
  // (+reset_hold=N). PREADY, PSLVERR, PRDATA and err_irq_o must keep their values until the
  // next rising edge and show their reset values after it. The read stays open through the
  // reset and must then complete against the reset values, and the first AXI read after reset
  // must find ARREADY high.
  localparam int HOLD_OFFSETS = 3;
  localparam int HOLD_LAST_SAMPLE = 2 * HALF_PERIOD - 1;
  localparam int HOLD_OFFSET_STEP = 3;
  longint unsigned reset_hold;
  longint unsigned hold_resets = 0;
  longint unsigned hold_first_ar = 0;
  bit hold_seen = 1'b0;

  cp_reset_hold_apb_irq :
  cover property (@(posedge clk) hold_seen);

  task automatic hold_compare(string when, logic [APB_DATA_W+2:0] held);
    logic [APB_DATA_W+2:0] sampled;
    sampled = {apb_pready, apb_pslverr, err_irq, apb_prdata};
    if (sampled !== held) begin
      $error("tb: reset %0d: %s, PREADY PSLVERR err_irq PRDATA %b %b %b %h, before the fall %b %b %b %h", resets,
             when, sampled[APB_DATA_W+2], sampled[APB_DATA_W+1], sampled[APB_DATA_W], sampled[APB_DATA_W-1:0],
             held[APB_DATA_W+2], held[APB_DATA_W+1], held[APB_DATA_W], held[APB_DATA_W-1:0]);
      errors++;
    end
  endtask

  task automatic reset_hold_one(int offset);
    logic [APB_DATA_W-1:0] value;
    logic [APB_DATA_W+2:0] held;
    bit slverr;
    bit done;
    bit read_over;
    longint unsigned read_cycle;

    // Read ERR_STATUS once err_irq is high, and wait for the cycle in which PREADY ends it
    while (!(rst_n && released >= 3 && err_irq === 1'b1)) @(posedge clk);
    read_over = 1'b0;
    read_cycle = 0;
    fork
      begin
        u_apb.read(APB_ERR_STATUS_OFS, value, slverr, done);
        read_cycle = u_trace.cycle;
        read_over  = 1'b1;
      end
    join_none
    forever begin
      @(posedge clk);
      #1;
      if (apb_psel && apb_penable && !apb_pwrite && apb_paddr == APB_ERR_STATUS_OFS && apb_pready === 1'b1) break;
    end

    // Fall at the offset after the edge, then sample just after it and just before the next edge
    held = {apb_pready, apb_pslverr, err_irq, apb_prdata};
    #(offset - 1);
    rst_n = 1'b0;
    resets++;
    hold_seen = err_irq === 1'b1;
    $display("tb: reset %0d falls %0d after the edge at cycle %0d, PREADY %b err_irq %b PRDATA %h", resets, offset,
             cycle, apb_pready, err_irq, apb_prdata);
    fork
      after_reset();
    join_none
    #1;
    hold_compare("just after the fall", held);
    if (offset + 1 < HOLD_LAST_SAMPLE) #(HOLD_LAST_SAMPLE - offset - 1);
    hold_compare("just before the next edge", held);
    @(posedge clk);
    #1;
    if (apb_pready !== 1'b0 || apb_pslverr !== 1'b0 || apb_prdata !== '0 || err_irq !== 1'b0) begin
      $error("tb: reset %0d: after the edge PREADY %b PSLVERR %b PRDATA %h err_irq %b, expected reset values",
             resets, apb_pready, apb_pslverr, apb_prdata, err_irq);
      errors++;
    end

    // The rest of the reset, as apply_reset does it
    repeat (int'(reset_cycles) - 1) @(posedge clk);
    load_programs();
    #(HALF_PERIOD / 2 + 1);
    rst_n = 1'b1;
    $display("tb: reset %0d released at cycle %0d", resets, cycle);

    // The read open through reset ends against the reset values within the APB bound
    hold_first_ar = 0;
    while (!read_over) @(posedge clk);
    if (!done || slverr || value != APB_ERR_STATUS_RST || read_cycle > APB_MAX_WAIT + 1) begin
      $error("tb: reset %0d: ERR_STATUS read open through reset returned %h in cycle %0d after reset (done %0d slverr %0d)",
             resets, value, read_cycle, done, slverr);
      errors++;
    end
    while (hold_first_ar == 0) @(posedge clk);
    hold_resets++;
    $display("tb: reset %0d: APB read ended in cycle %0d after reset, first AXI read accepted in cycle %0d",
             resets, read_cycle, hold_first_ar);
  endtask

  // The first AXI read after reset is accepted in the first cycle that offers it
  always @(posedge clk)
    if (rst_n && released >= 3 && axi_arvalid === 1'b1 && hold_first_ar == 0 && reset_hold != 0) begin
      hold_first_ar = u_trace.cycle;
      if (axi_arready !== 1'b1) begin
        $error("tb: first AXI read after reset %0d offered in cycle %0d with ARREADY low", resets, u_trace.cycle);
        errors++;
      end
    end

  task automatic reset_hold_loop(longint unsigned times);
    for (int i = 0; i < int'(times); i++)
      reset_hold_one(2 + HOLD_OFFSET_STEP * int'((longint'(i) + seed) % HOLD_OFFSETS));
  endtask

  // No AXI, back-invalidate or APB transfer open or offered
  localparam int IDLE_BEFORE_RESET = 16;
  function automatic bit ports_idle();
    return rst_n && u_mem.rd_count == 0 && u_mem.wr_count == 0 && u_bi.bi_open.num() == 0 &&
        !axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rvalid && !axi_bvalid &&
        !bi_req_valid && !bi_rsp_valid && !apb_psel;
  endfunction

  // Watches for the end of the test, a hang and the mid-run resets
  task automatic watch();
    longint unsigned since_reset;
    longint unsigned idle_cycles;
    bit reading[NUM_HARTS];
    since_reset = 0;
    idle_cycles = 0;
    for (int h = 0; h < NUM_HARTS; h++) reading[h] = 1'b0;
    if (reset_traffic)
      fork
        reset_in_traffic();
      join_none
    if (inj_every != 0)
      fork
        inject_errors();
      join_none
    else if (err_watch)
      fork
        err_watch_loop();
      join_none
    if (ra_disable_times != 0)
      fork
        ra_disable_mid(ra_disable_times);
      join_none
    if (ra_disable_fill_n != 0)
      fork
        ra_disable_fill(ra_disable_fill_lead, ra_disable_fill_n);
      join_none
    if (reset_hold != 0)
      fork
        reset_hold_loop(reset_hold);
      join_none
    forever begin
      @(posedge clk);
      since_reset++;
      for (int h = 0; h < NUM_HARTS; h++)
      if (u_mem.watch_seen[h]) u_trace.finish_hart(h, u_mem.watch_data[h], "bus");

      // Counters of a hart are read as it ends
      for (int h = 0; h < NUM_HARTS; h++)
      if (u_trace.done[h] && !reading[h]) begin
        reading[h] = 1'b1;
        fork
          automatic int hart = h;
          read_hart_counters(hart);
        join_none
      end

      // The inclusive L2 back-invalidates what it evicts
      while (u_mem.evicted.size() != 0) begin
        longint unsigned line;
        line = u_mem.evicted.pop_front();
        if (bi_on_evict && u_bi.ever_read.exists(line)) u_bi.force_line(line);
      end
      if (u_trace.all_done()) break;
      if (cycle >= max_cycles) begin
        $error("tb: watchdog, %0d cycles without the end of every program", max_cycles);
        errors++;
        break;
      end
      if (rst_n && since_reset > stall_cycles && u_trace.cycle - u_trace.last_commit_cycle > stall_cycles)
      begin
        $error("tb: no commit for %0d cycles at cycle %0d, last commit at pc %h after %0d instructions",
               stall_cycles, cycle, u_trace.last_pc[0], u_trace.instret[0]);
        for (int h = 1; h < NUM_HARTS; h++)
          $display("tb: hart %0d last committed pc %h after %0d instructions", h, u_trace.last_pc[h],
                   u_trace.instret[h]);
        errors++;
        break;
      end
      if (!rst_n) begin
        since_reset = 0;
        for (int h = 0; h < NUM_HARTS; h++) reading[h] = 1'b0;
      end
      if (reset_at != 0 && cycle == reset_at) begin
        apply_reset(1'b1);
        since_reset = 0;
      end

      // Resets with every port idle, held over two edges and over 20 in turn. Two edges are the
      // fewest that always cover the full cycle the specification asks for.
      if (ports_idle()) idle_cycles++;
      else idle_cycles = 0;
      if (idle_resets < reset_idle && since_reset > reset_idle_gap && idle_cycles >= IDLE_BEFORE_RESET)
      begin
        $display("tb: reset %0d of %0d with every port idle at cycle %0d", idle_resets + 1, reset_idle,
                 cycle);
        reset_cycles = idle_resets % 2 == 0 ? 2 : 20;
        idle_resets++;
        apply_reset(1'b1);
        since_reset = 0;
        idle_cycles = 0;
      end
    end
  endtask

  initial begin
    string text;
    cycle = 0;
    resets = 0;
    errors = 0;
    err_irq_events = 0;
    seed = plus_seed();
    max_cycles = plus_dec("max_cycles", 2_000_000);
    stall_cycles = plus_dec("stall_cycles", 20_000);
    reset_cycles = plus_dec("reset_cycles", 8);
    drain_cycles = plus_dec("drain_cycles", 2_000);
    flush_check = plus_dec("flush_check", 1) != 0;
    bi_on_evict = plus_dec("bi_on_evict", 1) != 0;
    err_irq_expect = plus_dec("err_irq_expect", 0);
    expect_wb_after_wb = plus_dec("expect_wb_after_wb", 0);
    expect_flipped = plus_dec("expect_flipped", 0);
    across_pc = plus_hex("across_pc", 0);
    expect_across = plus_dec("expect_across", 0);
    lat_peak_set = $test$plusargs("axi_lat_peak=");
    lat_peak = plus_dec("axi_lat_peak", 0);
    foreach (seen_event[a]) seen_event[a] = '0;
    err_irq_ok = $test$plusargs("err_irq_ok") || err_irq_expect != 0;
    hart_id_base = plus_hex("hart_id_base", 0);
    reset_at = plus_dec("reset_at", 0);
    reset_idle = plus_dec("reset_idle", 0);
    reset_idle_gap = plus_dec("reset_idle_gap", 2_000);
    reset_hold = plus_dec("reset_hold", 0);
    idle_resets = 0;
    inj_word = APB_DATA_W'(plus_hex("inj_word", 0));
    inj_at = plus_dec("inj_at", 0);
    inj_mailbox = plus_hex("inj_mailbox", 0);
    inj_acks = 0;
    inj_pending = 1'b0;
    inj_current = '0;
    err_seen_status = '0;
    err_overflows = 0;
    err_clears = 0;
    err_clear = $test$plusargs("err_clear");
    poison_ok = $test$plusargs("poison_ok");
    err_watch = inj_at != 0 || inj_mailbox != 0 || err_clear || $test$plusargs("err_watch");
    ra_disable_times = plus_dec("ra_disable_mid", 0);
    ra_disable_gap = plus_dec("ra_disable_gap", 300);
    ra_disable_fill_lead = plus_dec("ra_disable_fill", 0);
    ra_disable_fill_n = plus_dec("ra_disable_fill_n", 0);
    inj_every = plus_dec("inj_every", 0);
    inj_targets = plus_hex("inj_targets", 'hF);
    inj_armed = 0;
    inj_seen_ecc_single = 1'b0;
    inj_seen_tag_single = 1'b0;
    inj_seen_parity_l1i = 1'b0;
    inj_seen_parity_tlb = 1'b0;
    foreach (inj_events[a, e]) inj_events[a][e] = 0;
    reset_traffic = $test$plusargs("reset_traffic");
    reset_traffic_from = plus_dec("reset_traffic_from", 500);
    reset_traffic_limit = plus_dec("reset_traffic_limit", 200_000);
    core_counters_read = 1'b0;
    for (int h = 0; h < NUM_HARTS; h++) hart_counters[h].read = 1'b0;
    if ($test$plusargs("reset_rand")) begin
      jc_rng rng;
      rng = new(seed, 64'h7E5);
      reset_at = rng.range(int'(plus_dec("reset_rand_lo", 2_000)),
                           int'(plus_dec("reset_rand_hi", 20_000)));
    end
    for (int h = 0; h < NUM_HARTS; h++)
    if (!$value$plusargs($sformatf("elf%0d=%%s", h), elf[h]))
      $fatal(1, "tb: +elf%0d= is required with %0d harts", h, NUM_HARTS);
    $display("tb: %0d harts, seed %0d, watchdog %0d cycles, reset at %0d", NUM_HARTS, seed,
             max_cycles, reset_at);

    jc_ref_init(NUM_HARTS, hart_id_base);
    if (poison_ok) jc_ref_accept_poison(1);
    if ($test$plusargs("bi_fill_line0") || $test$plusargs("bi_fill_line1")) jc_ref_accept_agent(1);
    cmd_count = 0;
    if (inj_mailbox != 0) begin
      u_mem.mbox_lo = PADDR_W'(inj_mailbox);
      u_mem.mbox_hi = PADDR_W'(inj_mailbox + MBOX_BYTES);
    end

    // Error regions make access faults that only the bus decides
    if (u_mem.slverr_hi > u_mem.slverr_lo || u_mem.decerr_hi > u_mem.decerr_lo || u_mem.once_hi > u_mem.once_lo)
      jc_ref_accept_bus_faults(1);
    if (u_mem.slverr_hi > u_mem.slverr_lo)
      jc_ref_read_error_window(longint'(u_mem.slverr_lo), longint'(u_mem.slverr_hi));
    if (u_mem.decerr_hi > u_mem.decerr_lo)
      jc_ref_read_error_window(longint'(u_mem.decerr_lo), longint'(u_mem.decerr_hi));
    load_programs();
    apply_reset(1'b0);
    watch();
    if (u_trace.all_done()) begin
      if (inj_every != 0) inj_check();
      if (err_watch) err_poll();
      print_error_registers();
      read_core_counters();
      if (errors == 0 && flush_check && u_trace.physical_stores) final_memory_check();
      if (err_watch) err_final_check();
      final_report();
    end
    finish_test();
  end

endmodule
