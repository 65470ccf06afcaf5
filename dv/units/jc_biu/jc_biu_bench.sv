// One jc_biu with its requesters, L2 model, APB driver and scoreboards

module jc_biu_bench
  import jc_biu_tb_pkg::*;
#(
    parameter int NUM_HARTS = 2,
    parameter longint unsigned SEED = 1,
    parameter string NAME = "smt2"
) (
    input logic clk,
    output logic done_o,
    output int unsigned checks_o,
    output int unsigned errors_o,
    output int unsigned max_reads_o
);

  localparam int ST1 = (NUM_HARTS == 1);

  // -------------------------------------------------------------------------------------------
  // DUT ports

  logic rst_n;
  logic rst_sync_n;
  logic [3:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [3:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic bi_req_valid;
  logic [33:0] bi_req_addr;
  logic bi_req_ready;
  logic bi_rsp_valid;
  logic [33:0] bi_rsp_addr;
  logic bi_rsp_ready;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic err_irq;
  logic dc_rd_valid;
  logic dc_rd_ready;
  logic [3:0] dc_rd_mshr;
  logic [33:0] dc_rd_line;
  logic dc_rd_pf;
  logic dc_fill_valid;
  logic dc_fill_ready;
  logic [3:0] dc_fill_mshr;
  logic [1:0] dc_fill_beat;
  logic dc_fill_last;
  logic [127:0] dc_fill_data;
  logic dc_fill_err;
  logic wb_valid;
  logic wb_ready;
  logic [2:0] wb_idx;
  logic [33:0] wb_line;
  logic [511:0] wb_data;
  logic wb_done_valid;
  logic wb_done_ready;
  logic [2:0] wb_done_idx;
  logic wb_done_err;
  logic iord_valid;
  logic iord_ready;
  logic iord_hart;
  logic [39:0] iord_addr;
  logic [1:0] iord_size;
  logic iord_rsp_valid;
  logic iord_rsp_ready;
  logic iord_rsp_hart;
  logic [63:0] iord_rsp_data;
  logic iord_rsp_err;
  logic iowr_valid;
  logic iowr_ready;
  logic iowr_hart;
  logic [39:0] iowr_addr;
  logic [1:0] iowr_size;
  logic [63:0] iowr_data;
  logic [7:0] iowr_strb;
  logic iowr_rsp_valid;
  logic iowr_rsp_ready;
  logic iowr_rsp_hart;
  logic iowr_rsp_err;
  logic fe_rd_valid;
  logic fe_rd_ready;
  logic fe_rd_hart;
  logic [33:0] fe_rd_line;
  logic fe_fill_valid;
  logic fe_fill_ready;
  logic fe_fill_hart;
  logic [1:0] fe_fill_beat;
  logic fe_fill_last;
  logic [127:0] fe_fill_data;
  logic fe_fill_err;
  logic bi_inv_valid;
  logic [1:0] bi_inv_slot;
  logic [33:0] bi_inv_line;
  logic bi_dc_done_valid;
  logic [1:0] bi_dc_done_slot;
  logic bi_fe_done_valid;
  logic [1:0] bi_fe_done_slot;
  logic [3:0] evt_valid;
  logic [15:0] evt_code;
  logic [11:0] evt_array;
  logic [3:0] evt_hart;
  logic [159:0] evt_addr;
  logic inj_done;
  logic inj_arm;
  logic inj_double;
  logic [2:0] inj_target;
  logic [7:0] inj_bit0;
  logic [7:0] inj_bit1;
  logic [3:0] smt_ra_yield;
  logic [4:0] smt_pf_cap;
  logic [NUM_HARTS-1:0] ra_en;
  logic [NUM_HARTS-1:0] ra_short_en;
  logic [NUM_HARTS-1:0] ra_overlap_en;
  logic [NUM_HARTS-1:0] ra_useless_en;
  logic [NUM_HARTS*16-1:0] ra_threshold;
  logic [NUM_HARTS*16-1:0] ra_short_limit;
  logic [NUM_HARTS*6-1:0] cap_rob;
  logic [NUM_HARTS*6-1:0] cap_lq;
  logic [NUM_HARTS*5-1:0] cap_sq;
  logic [NUM_HARTS*5-1:0] cap_snap;
  logic [NUM_HARTS*5-1:0] cap_iq_a;
  logic [NUM_HARTS*5-1:0] cap_iq_b;
  logic [NUM_HARTS*5-1:0] cap_iq_mem;
  logic [NUM_HARTS*5-1:0] cap_iq_fp;
  logic [NUM_HARTS*3-1:0] cap_commit;
  logic [4:0] mshr_busy;
  logic [NUM_HARTS-1:0] ra_active;
  logic [NUM_HARTS*3-1:0] ev_instret;
  logic [NUM_HARTS-1:0] ev_entered;
  logic [NUM_HARTS-1:0] ev_short;
  logic [NUM_HARTS-1:0] ev_overlap;
  logic [NUM_HARTS-1:0] ev_useless;
  logic [NUM_HARTS*2-1:0] ev_pf_issued;
  logic [NUM_HARTS*2-1:0] ev_pf_dropped;

  // The core releases its reset through the synchronizer, and the port checkers expect that timing
  jc_rst_sync u_rst_sync (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_sync_no(rst_sync_n)
  );

  jc_biu #(
      .NUM_HARTS(NUM_HARTS)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_sync_n),
      .axi_awid_o          (awid),
      .axi_awaddr_o        (awaddr),
      .axi_awlen_o         (awlen),
      .axi_awsize_o        (awsize),
      .axi_awburst_o       (awburst),
      .axi_awlock_o        (awlock),
      .axi_awcache_o       (awcache),
      .axi_awprot_o        (awprot),
      .axi_awvalid_o       (awvalid),
      .axi_awready_i       (awready),
      .axi_wdata_o         (wdata),
      .axi_wstrb_o         (wstrb),
      .axi_wlast_o         (wlast),
      .axi_wvalid_o        (wvalid),
      .axi_wready_i        (wready),
      .axi_bid_i           (bid),
      .axi_bresp_i         (bresp),
      .axi_bvalid_i        (bvalid),
      .axi_bready_o        (bready),
      .axi_arid_o          (arid),
      .axi_araddr_o        (araddr),
      .axi_arlen_o         (arlen),
      .axi_arsize_o        (arsize),
      .axi_arburst_o       (arburst),
      .axi_arlock_o        (arlock),
      .axi_arcache_o       (arcache),
      .axi_arprot_o        (arprot),
      .axi_arvalid_o       (arvalid),
      .axi_arready_i       (arready),
      .axi_rid_i           (rid),
      .axi_rdata_i         (rdata),
      .axi_rresp_i         (rresp),
      .axi_rlast_i         (rlast),
      .axi_rvalid_i        (rvalid),
      .axi_rready_o        (rready),
      .bi_req_valid_i      (bi_req_valid),
      .bi_req_addr_i       (bi_req_addr),
      .bi_req_ready_o      (bi_req_ready),
      .bi_rsp_valid_o      (bi_rsp_valid),
      .bi_rsp_addr_o       (bi_rsp_addr),
      .bi_rsp_ready_i      (bi_rsp_ready),
      .apb_psel_i          (psel),
      .apb_penable_i       (penable),
      .apb_pwrite_i        (pwrite),
      .apb_paddr_i         (paddr),
      .apb_pwdata_i        (pwdata),
      .apb_prdata_o        (prdata),
      .apb_pready_o        (pready),
      .apb_pslverr_o       (pslverr),
      .err_irq_o           (err_irq),
      .dc_rd_req_valid_i   (dc_rd_valid),
      .dc_rd_req_ready_o   (dc_rd_ready),
      .dc_rd_req_mshr_i    (dc_rd_mshr),
      .dc_rd_req_line_i    (dc_rd_line),
      .dc_rd_req_pf_i      (dc_rd_pf),
      .dc_fill_valid_o     (dc_fill_valid),
      .dc_fill_ready_i     (dc_fill_ready),
      .dc_fill_mshr_o      (dc_fill_mshr),
      .dc_fill_beat_o      (dc_fill_beat),
      .dc_fill_last_o      (dc_fill_last),
      .dc_fill_data_o      (dc_fill_data),
      .dc_fill_err_o       (dc_fill_err),
      .dc_wb_req_valid_i   (wb_valid),
      .dc_wb_req_ready_o   (wb_ready),
      .dc_wb_req_idx_i     (wb_idx),
      .dc_wb_req_line_i    (wb_line),
      .dc_wb_req_data_i    (wb_data),
      .dc_wb_done_valid_o  (wb_done_valid),
      .dc_wb_done_ready_i  (wb_done_ready),
      .dc_wb_done_idx_o    (wb_done_idx),
      .dc_wb_done_err_o    (wb_done_err),
      .dc_io_rd_req_valid_i(iord_valid),
      .dc_io_rd_req_ready_o(iord_ready),
      .dc_io_rd_req_hart_i (iord_hart),
      .dc_io_rd_req_addr_i (iord_addr),
      .dc_io_rd_req_size_i (iord_size),
      .dc_io_rd_rsp_valid_o(iord_rsp_valid),
      .dc_io_rd_rsp_ready_i(iord_rsp_ready),
      .dc_io_rd_rsp_hart_o (iord_rsp_hart),
      .dc_io_rd_rsp_data_o (iord_rsp_data),
      .dc_io_rd_rsp_err_o  (iord_rsp_err),
      .dc_io_wr_req_valid_i(iowr_valid),
      .dc_io_wr_req_ready_o(iowr_ready),
      .dc_io_wr_req_hart_i (iowr_hart),
      .dc_io_wr_req_addr_i (iowr_addr),
      .dc_io_wr_req_size_i (iowr_size),
      .dc_io_wr_req_data_i (iowr_data),
      .dc_io_wr_req_strb_i (iowr_strb),
      .dc_io_wr_rsp_valid_o(iowr_rsp_valid),
      .dc_io_wr_rsp_ready_i(iowr_rsp_ready),
      .dc_io_wr_rsp_hart_o (iowr_rsp_hart),
      .dc_io_wr_rsp_err_o  (iowr_rsp_err),
      .fe_rd_req_valid_i   (fe_rd_valid),
      .fe_rd_req_ready_o   (fe_rd_ready),
      .fe_rd_req_hart_i    (fe_rd_hart),
      .fe_rd_req_line_i    (fe_rd_line),
      .fe_fill_valid_o     (fe_fill_valid),
      .fe_fill_ready_i     (fe_fill_ready),
      .fe_fill_hart_o      (fe_fill_hart),
      .fe_fill_beat_o      (fe_fill_beat),
      .fe_fill_last_o      (fe_fill_last),
      .fe_fill_data_o      (fe_fill_data),
      .fe_fill_err_o       (fe_fill_err),
      .bi_inv_valid_o      (bi_inv_valid),
      .bi_inv_slot_o       (bi_inv_slot),
      .bi_inv_line_o       (bi_inv_line),
      .bi_dc_done_valid_i  (bi_dc_done_valid),
      .bi_dc_done_slot_i   (bi_dc_done_slot),
      .bi_fe_done_valid_i  (bi_fe_done_valid),
      .bi_fe_done_slot_i   (bi_fe_done_slot),
      .err_evt_valid_i     (evt_valid),
      .err_evt_code_i      (evt_code),
      .err_evt_array_i     (evt_array),
      .err_evt_hart_i      (evt_hart),
      .err_evt_addr_i      (evt_addr),
      .inj_done_i          (inj_done),
      .inj_arm_o           (inj_arm),
      .inj_double_o        (inj_double),
      .inj_target_o        (inj_target),
      .inj_bit0_o          (inj_bit0),
      .inj_bit1_o          (inj_bit1),
      .smt_ra_yield_o      (smt_ra_yield),
      .smt_pf_cap_o        (smt_pf_cap),
      .ra_en_o             (ra_en),
      .ra_short_en_o       (ra_short_en),
      .ra_overlap_en_o     (ra_overlap_en),
      .ra_useless_en_o     (ra_useless_en),
      .ra_threshold_o      (ra_threshold),
      .ra_short_limit_o    (ra_short_limit),
      .cap_rob_o           (cap_rob),
      .cap_lq_o            (cap_lq),
      .cap_sq_o            (cap_sq),
      .cap_snap_o          (cap_snap),
      .cap_iq_a_o          (cap_iq_a),
      .cap_iq_b_o          (cap_iq_b),
      .cap_iq_mem_o        (cap_iq_mem),
      .cap_iq_fp_o         (cap_iq_fp),
      .cap_commit_o        (cap_commit),
      .mshr_busy_i         (mshr_busy),
      .ra_active_i         (ra_active),
      .evt_instret_i       (ev_instret),
      .evt_ra_entered_i    (ev_entered),
      .evt_ra_flt_short_i  (ev_short),
      .evt_ra_flt_overlap_i(ev_overlap),
      .evt_ra_flt_useless_i(ev_useless),
      .evt_pf_issued_i     (ev_pf_issued),
      .evt_pf_dropped_i    (ev_pf_dropped)
  );

  // -------------------------------------------------------------------------------------------
  // L2 model and knobs

  int unsigned lat_min = 4;
  int unsigned lat_max = 40;
  int unsigned bp_pct = 20;
  int unsigned gap_pct = 10;
  int unsigned slave_errors;

  jc_biu_axi_slave u_l2 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .seed_i       (SEED),
      .lat_min_i    (lat_min),
      .lat_max_i    (lat_max),
      .bp_pct_i     (bp_pct),
      .gap_pct_i    (gap_pct),
      .axi_awid_i   (awid),
      .axi_awaddr_i (awaddr),
      .axi_awlen_i  (awlen),
      .axi_awsize_i (awsize),
      .axi_awburst_i(awburst),
      .axi_awvalid_i(awvalid),
      .axi_awready_o(awready),
      .axi_wdata_i  (wdata),
      .axi_wstrb_i  (wstrb),
      .axi_wlast_i  (wlast),
      .axi_wvalid_i (wvalid),
      .axi_wready_o (wready),
      .axi_bid_o    (bid),
      .axi_bresp_o  (bresp),
      .axi_bvalid_o (bvalid),
      .axi_bready_i (bready),
      .axi_arid_i   (arid),
      .axi_araddr_i (araddr),
      .axi_arlen_i  (arlen),
      .axi_arsize_i (arsize),
      .axi_arburst_i(arburst),
      .axi_arvalid_i(arvalid),
      .axi_arready_o(arready),
      .axi_rid_o    (rid),
      .axi_rdata_o  (rdata),
      .axi_rresp_o  (rresp),
      .axi_rlast_o  (rlast),
      .axi_rvalid_o (rvalid),
      .axi_rready_i (rready),
      .errors_o     (slave_errors)
  );

  // Traffic knobs of the requesters
  bit traffic_en = 0;
  bit bi_en = 0;
  bit io_en = 1;
  bit iowr_en = 1;
  bit wb_en = 1;
  logic [1:0] ra_active_force = 0;
  int unsigned busy_force = 0;
  int unsigned rd_pct = 40;
  int unsigned fe_pct = 30;
  int unsigned wb_pct = 20;
  int unsigned io_pct = 10;
  int unsigned bi_pct = 5;
  int unsigned ready_bp_pct = 15;
  bit counters_en = 0;

  // Directed knobs: held readies, one forced line, a cap on L1D reads in flight
  bit dc_ready_hold = 0;
  bit wb_done_hold = 0;
  bit bi_rsp_hold = 0;
  int unsigned dc_max_out = 16;
  bit dc_force_en = 0;
  logic [33:0] dc_force_line = 0;
  bit bi_force_req = 0;
  logic [33:0] bi_force_line = 0;

  jc_biu_rng rng;
  initial rng = new(SEED);

  int unsigned checks;
  int unsigned errors;
  longint unsigned cycle;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $display("%s: FAIL at cycle %0d: %s", NAME, cycle, what);
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;
  initial cycle = 0;

  // -------------------------------------------------------------------------------------------
  // Port monitors: reads in flight, write-backs waiting for B, back-invalidates in progress

  int unsigned reads_inflight;
  int unsigned reads_inflight_max;
  int unsigned data_inflight;
  int unsigned insn_inflight;
  int unsigned io_inflight;
  int unsigned max_data;
  int unsigned max_insn;
  int unsigned max_io;
  int unsigned port_fails;
  int unsigned port_fail_bus_fault;
  int unsigned port_fail_wb;
  int unsigned port_fail_io_st;
  bit r_err_id[16];
  int unsigned ar_count[logic [33:0]];
  int unsigned fill_count[logic [33:0]];
  int unsigned wb_open[logic [33:0]];
  bit bi_open[logic [33:0]];
  logic [33:0] aw_line_of[16];
  int rd_kind_q[16][$];
  logic [39:0] rd_addr_q[16][$];
  logic [39:0] io_aw_q[$];
  logic [43:0] fail_events[$];

  function automatic int unsigned count_of(int unsigned arr[logic [33:0]], logic [33:0] key);
    return arr.exists(key) ? arr[key] : 0;
  endfunction

  // AW/W pairing of the write monitor
  typedef struct {
    logic [3:0] id;
    logic [39:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
    logic lock;
  } aw_mon_t;

  typedef struct {
    logic [127:0] data[4];
    logic [15:0] strb[4];
    int beats;
  } wburst_t;

  aw_mon_t aw_mon_q[$];
  wburst_t w_mon_q[$];
  wburst_t w_cur;
  int unsigned aw_presented;
  int unsigned w_bursts;

  // Expected writes
  typedef struct {
    logic [39:0] addr;
    logic [1:0] size;
    logic [63:0] data;
    logic [7:0] strb;
    logic hart;
  } iow_t;

  iow_t io_axi_q[$];
  iow_t io_rsp_q[$];

  typedef struct {
    bit busy;
    bit presented;
    bit accepted;
    bit written;
    bit b_seen;
    bit dirty_bi;
    logic [1:0] bresp;
    logic [33:0] line;
    logic [511:0] data;
  } wbe_t;

  wbe_t wbe[8];

  task automatic match_write();
    while (aw_mon_q.size() != 0 && w_mon_q.size() != 0) begin
      automatic aw_mon_t a = aw_mon_q.pop_front();
      automatic wburst_t w = w_mon_q.pop_front();
      check(a.burst == 2'b01 && a.lock == 1'b0 && a.prot == 3'b000, "AW burst, lock or prot");
      check(w.beats == int'(a.len) + 1, $sformatf("W beats %0d for AWLEN %0d", w.beats, a.len));
      if (a.id < 8) begin
        automatic int e = int'(a.id);
        check(wbe[e].accepted && !wbe[e].written, $sformatf("write-back AWID %0d not expected", e));
        check(a.addr == {wbe[e].line, 6'd0}, $sformatf("write-back AWID %0d address %h", e, a.addr
              ));
        check(a.len == 8'd3 && a.size == 3'd4 && a.cache == 4'b1111, "write-back shape");
        for (int b = 0; b < 4 && b < w.beats; b++) begin
          check(w.data[b] == wbe[e].data[128*b+:128], $sformatf("write-back %0d beat %0d data", e, b
                ));
          check(w.strb[b] == 16'hFFFF, "write-back strobes");
        end
        wbe[e].written = 1;
      end else if (a.id == 8) begin
        check(io_axi_q.size() != 0, "I/O write not expected");
        if (io_axi_q.size() != 0) begin
          automatic iow_t x = io_axi_q.pop_front();
          automatic logic [15:0] lanes = x.addr[3] ? {x.strb, 8'h00} : {8'h00, x.strb};
          check(a.addr == x.addr && a.size == {1'b0, x.size} && a.len == 0 && a.cache == 4'b0000,
                $sformatf("I/O write order or shape: %h expected %h", a.addr, x.addr));
          check(w.strb[0] == lanes, "I/O write strobes");
          for (int k = 0; k < 16; k++) begin
            if (lanes[k]) check(w.data[0][8*k+:8] == x.data[8*(k%8)+:8], "I/O write data lane");
          end
        end
      end else begin
        check(0, $sformatf("AWID %0d is never used", a.id));
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_inflight = 0;
      data_inflight = 0;
      insn_inflight = 0;
      io_inflight = 0;
      port_fails = 0;
      port_fail_bus_fault = 0;
      port_fail_wb = 0;
      port_fail_io_st = 0;
      ar_count.delete();
      fill_count.delete();
      wb_open.delete();
      aw_mon_q.delete();
      w_mon_q.delete();
      w_cur.beats = 0;
      aw_presented = 0;
      w_bursts = 0;
      for (int i = 0; i < 16; i++) begin
        r_err_id[i] = 0;
        rd_kind_q[i].delete();
        rd_addr_q[i].delete();
      end
      io_aw_q.delete();
      fail_events.delete();
    end else begin
      // Read address rules
      if (arvalid) begin
        automatic logic [33:0] l = araddr[39:6];
        automatic bit mem = araddr >= 40'h00_8000_0000;
        if (mem) begin
          check(arlen == 3 && arsize == 4 && arburst == 1 && arcache == 4'hF && araddr[5:0] == 0,
                "line read shape");
          check(arprot == 3'b000 || arprot == 3'b100, "line read prot");
          check(count_of(wb_open, l) == 0, $sformatf(
                "read of line %h while its write-back waits for B", l));
        end else begin
          check(arlen == 0 && arsize <= 3 && arburst == 1 && arcache == 4'h0 && arprot == 0,
                "I/O read shape");
          check((araddr & ((40'd1 << arsize) - 1)) == 0, "I/O read alignment");
        end
        check(!bi_open.exists(l), $sformatf("read of line %h during its back-invalidate", l));
      end
      if (arvalid && arready) begin
        automatic logic [33:0] l = araddr[39:6];
        automatic int kind = (araddr < 40'h00_8000_0000) ? 2 : (arprot[2] ? 1 : 0);
        reads_inflight++;
        if (kind == 0) data_inflight++;
        if (kind == 1) insn_inflight++;
        if (kind == 2) io_inflight++;
        rd_kind_q[arid].push_back(kind);
        rd_addr_q[arid].push_back(araddr);
        if (kind != 2) ar_count[l] = count_of(ar_count, l) + 1;
        if (reads_inflight > reads_inflight_max) reads_inflight_max = reads_inflight;
        if (data_inflight > max_data) max_data = data_inflight;
        if (insn_inflight > max_insn) max_insn = insn_inflight;
        if (io_inflight > max_io) max_io = io_inflight;
        check(reads_inflight <= 19, "more than 19 reads outstanding");
      end
      if (rvalid && rready) begin
        if (rresp[1]) r_err_id[rid] = 1;
        if (rlast) begin
          automatic int kind = (rd_kind_q[rid].size() != 0) ? rd_kind_q[rid].pop_front() : -1;
          automatic
          logic [39:0]
          addr = (rd_addr_q[rid].size() != 0) ? rd_addr_q[rid].pop_front() : 0;
          check(kind >= 0, $sformatf("R beat for idle RID %0d", rid));
          reads_inflight--;
          if (kind == 0) data_inflight--;
          if (kind == 1) insn_inflight--;
          if (kind == 2) io_inflight--;
          if (r_err_id[rid]) begin
            port_fails++;
            if (kind != 0) begin
              port_fail_bus_fault++;
              fail_events.push_back({4'd9, addr});
            end
          end
          r_err_id[rid] = 0;
        end
      end

      // Write address and data
      if (wvalid) check(w_bursts < aw_presented + (awvalid ? 1 : 0), "W beat ahead of its AW");
      if (awvalid && awready) begin
        automatic aw_mon_t a;
        a.id = awid;
        a.addr = awaddr;
        a.len = awlen;
        a.size = awsize;
        a.burst = awburst;
        a.cache = awcache;
        a.prot = awprot;
        a.lock = awlock;
        aw_mon_q.push_back(a);
        aw_presented++;
        if (awid == 8) io_aw_q.push_back(awaddr);
        if (awid < 8) begin
          automatic logic [33:0] l = awaddr[39:6];
          check(count_of(wb_open, l) == 0, $sformatf("second write-back of line %h before B", l));
          wb_open[l] = count_of(wb_open, l) + 1;
          aw_line_of[awid] = l;
        end
      end
      if (wvalid && wready) begin
        if (w_cur.beats < 4) begin
          w_cur.data[w_cur.beats] = wdata;
          w_cur.strb[w_cur.beats] = wstrb;
        end
        w_cur.beats++;
        if (wlast) begin
          w_mon_q.push_back(w_cur);
          w_cur.beats = 0;
          w_bursts++;
        end
      end
      match_write();

      // Write responses
      if (bvalid && bready) begin
        if (bid < 8) begin
          automatic logic [33:0] l = aw_line_of[bid];
          check(wbe[bid].written && !wbe[bid].b_seen, $sformatf("B for AWID %0d not expected", bid
                ));
          wbe[bid].b_seen = 1;
          wbe[bid].bresp  = bresp;
          if (count_of(wb_open, l) != 0) wb_open[l] = wb_open[l] - 1;
          if (bresp[1]) begin
            port_fail_wb++;
            fail_events.push_back({4'd6, l, 6'd0});
          end
        end else begin
          automatic logic [39:0] a = (io_aw_q.size() != 0) ? io_aw_q.pop_front() : 0;
          if (bresp[1]) begin
            port_fail_io_st++;
            fail_events.push_back({4'd7, a});
          end
        end
        if (bresp[1]) port_fails++;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // MSHR line reads

  typedef struct {
    bit busy;
    bit accepted;
    logic [33:0] line;
    int next_beat;
    int delay;
  } rd_t;

  rd_t mshr[16];
  rd_t fe[2];
  int unsigned dc_fills_done;
  int unsigned fe_fills_done;

  function automatic bit line_in_mshr(logic [33:0] l);
    for (int m = 0; m < 16; m++) if (mshr[m].busy && mshr[m].line == l) return 1;
    return 0;
  endfunction

  task automatic check_fill(bit is_fe, int idx, int beat, bit last, logic [127:0] data, bit err,
                            string who);
    automatic rd_t r = is_fe ? fe[idx] : mshr[idx];
    automatic int  eb = rd_err_beat(r.line);
    check(r.busy && r.accepted, $sformatf("%s: fill without a read", who));
    check(beat == r.next_beat, $sformatf("%s: beat %0d, expected %0d", who, beat, r.next_beat));
    check(data == beat_data({r.line, 6'd0}, r.next_beat), $sformatf(
          "%s: data of beat %0d", who, beat));
    check(err == (eb >= 0 && r.next_beat >= eb), $sformatf("%s: error flag of beat %0d", who, beat
          ));
    check(last == (r.next_beat == 3), $sformatf("%s: last flag", who));
    r.next_beat++;
    if (last || r.next_beat == 4) begin
      fill_count[r.line] = count_of(fill_count, r.line) + 1;
      r.busy = 0;
      r.accepted = 0;
      r.delay = rng.below(6);
    end
    if (is_fe) fe[idx] = r;
    else mshr[idx] = r;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int m = 0; m < 16; m++) mshr[m] = '{default: 0};
      dc_rd_valid <= 0;
      dc_rd_mshr <= 0;
      dc_rd_line <= 0;
      dc_rd_pf <= 0;
      dc_fill_ready <= 0;
    end else begin
      if (dc_rd_valid && dc_rd_ready) mshr[dc_rd_mshr].accepted = 1;
      if (dc_fill_valid && dc_fill_ready) begin
        check_fill(0, int'(dc_fill_mshr), int'(dc_fill_beat), dc_fill_last, dc_fill_data,
                   dc_fill_err, $sformatf("MSHR %0d", dc_fill_mshr));
        if (dc_fill_last) dc_fills_done++;
      end
      for (int m = 0; m < 16; m++) if (!mshr[m].busy && mshr[m].delay > 0) mshr[m].delay--;
      if (!dc_rd_valid || dc_rd_ready) begin
        automatic int m = rng.below(16);
        automatic int unsigned out = 0;
        for (int k = 0; k < 16; k++) out += mshr[k].busy;
        dc_rd_valid <= 0;
        if (traffic_en && rng.chance(
                rd_pct
            ) && !mshr[m].busy && mshr[m].delay == 0 && out < dc_max_out) begin
          automatic logic [33:0] l = dc_force_en ? dc_force_line : mem_line(rng.below(MEM_LINES));
          if (!line_in_mshr(l)) begin
            mshr[m].busy = 1;
            mshr[m].line = l;
            mshr[m].next_beat = 0;
            dc_rd_valid <= 1;
            dc_rd_mshr <= 4'(m);
            dc_rd_line <= l;
            dc_rd_pf <= rng.chance(30);
          end
        end
      end
      dc_fill_ready <= !dc_ready_hold && !rng.chance(ready_bp_pct);
    end
  end

  // L1I line reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < 2; h++) fe[h] = '{default: 0};
      fe_rd_valid <= 0;
      fe_rd_hart <= 0;
      fe_rd_line <= 0;
      fe_fill_ready <= 0;
    end else begin
      if (fe_rd_valid && fe_rd_ready) fe[fe_rd_hart].accepted = 1;
      if (fe_fill_valid && fe_fill_ready) begin
        check(int'(fe_fill_hart) < NUM_HARTS, "L1I fill for a hart that does not exist");
        check_fill(1, int'(fe_fill_hart), int'(fe_fill_beat), fe_fill_last, fe_fill_data,
                   fe_fill_err, $sformatf("L1I hart %0d", fe_fill_hart));
        if (fe_fill_last) fe_fills_done++;
      end
      for (int h = 0; h < 2; h++) if (!fe[h].busy && fe[h].delay > 0) fe[h].delay--;
      if (!fe_rd_valid || fe_rd_ready) begin
        automatic int h = rng.below(NUM_HARTS);
        fe_rd_valid <= 0;
        if (traffic_en && rng.chance(fe_pct) && !fe[h].busy && fe[h].delay == 0) begin
          automatic logic [33:0] l = mem_line(rng.below(MEM_LINES));
          fe[h].busy = 1;
          fe[h].line = l;
          fe[h].next_beat = 0;
          fe_rd_valid <= 1;
          fe_rd_hart  <= 1'(h);
          fe_rd_line  <= l;
        end
      end
      fe_fill_ready <= !rng.chance(ready_bp_pct);
    end
  end

  // -------------------------------------------------------------------------------------------
  // I/O reads and writes

  bit io_rd_busy;
  bit io_rd_accepted;
  logic [39:0] io_rd_addr;
  logic io_rd_hart_q;
  int unsigned io_wr_out;
  bit io_rd_want;
  int unsigned io_reads_done;
  int unsigned io_writes_done;

  function automatic logic [39:0] io_addr_pick(int size);
    logic [39:0] a;
    a = IO_BASE + 40'(rng.below(1 << 14));
    a = a & ~((40'd1 << size) - 1);
    return a;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_rd_busy = 0;
      io_rd_accepted = 0;
      io_rd_want = 0;
      iord_valid <= 0;
      iord_hart <= 0;
      iord_addr <= 0;
      iord_size <= 0;
      iord_rsp_ready <= 0;
    end else begin
      if (iord_valid && iord_ready) begin
        io_rd_accepted = 1;
        iord_valid <= 0;
      end
      if (iord_rsp_valid && iord_rsp_ready) begin
        automatic logic [127:0] beat = beat_data({io_rd_addr[39:4], 4'd0}, 0);
        check(io_rd_busy && io_rd_accepted, "I/O read response without a read");
        check(iord_rsp_hart == io_rd_hart_q, "I/O read response hart");
        check(iord_rsp_data == beat[64*io_rd_addr[3]+:64], "I/O read data");
        check(iord_rsp_err == (io_resp(io_rd_addr) != 0), "I/O read error flag");
        io_rd_busy = 0;
        io_rd_accepted = 0;
        io_reads_done++;
      end
      if (!io_rd_busy && traffic_en && io_en && rng.chance(io_pct)) io_rd_want = 1;
      // Send an I/O read only once no I/O write is outstanding
      if (io_rd_want && !io_rd_busy && io_wr_out == 0 && !iowr_valid) begin
        automatic int size = rng.below(4);
        automatic logic [39:0] a = io_addr_pick(size);
        io_rd_want   = 0;
        io_rd_busy   = 1;
        io_rd_addr   = a;
        io_rd_hart_q = 1'(rng.below(NUM_HARTS));
        iord_valid <= 1;
        iord_addr  <= a;
        iord_size  <= 2'(size);
        iord_hart  <= io_rd_hart_q;
      end
      iord_rsp_ready <= !rng.chance(ready_bp_pct);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_wr_out = 0;
      io_axi_q.delete();
      io_rsp_q.delete();
      iowr_valid <= 0;
      iowr_hart <= 0;
      iowr_addr <= 0;
      iowr_size <= 0;
      iowr_data <= 0;
      iowr_strb <= 0;
      iowr_rsp_ready <= 0;
    end else begin
      if (iowr_valid && iowr_ready) begin
        automatic iow_t x;
        x.addr = iowr_addr;
        x.size = iowr_size;
        x.data = iowr_data;
        x.strb = iowr_strb;
        x.hart = iowr_hart;
        io_axi_q.push_back(x);
        io_rsp_q.push_back(x);
        io_wr_out++;
      end
      if (iowr_rsp_valid && iowr_rsp_ready) begin
        check(io_rsp_q.size() != 0, "I/O write response without a write");
        if (io_rsp_q.size() != 0) begin
          automatic iow_t x = io_rsp_q.pop_front();
          check(iowr_rsp_hart == x.hart, "I/O write response hart or order");
          check(iowr_rsp_err == (io_resp(x.addr) != 0), "I/O write error flag");
          io_wr_out--;
          io_writes_done++;
        end
      end
      if (!iowr_valid || iowr_ready) begin
        iowr_valid <= 0;
        if (traffic_en && iowr_en && !io_rd_want && !io_rd_busy && rng.chance(io_pct)) begin
          automatic int size = rng.below(4);
          automatic logic [39:0] a = io_addr_pick(size);
          automatic logic [7:0] m = 8'((16'd1 << (1 << size)) - 1) << a[2:0];
          iowr_valid <= 1;
          iowr_addr  <= a;
          iowr_size  <= 2'(size);
          iowr_data  <= {rng.next()};
          iowr_strb  <= m;
          iowr_hart  <= 1'(rng.below(NUM_HARTS));
        end
      end
      iowr_rsp_ready <= !rng.chance(ready_bp_pct);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Write-backs, and dirty lines that a back-invalidate writes back

  logic [33:0] dirty_q[$];
  int wb_cur;
  int unsigned wb_done_count;

  function automatic bit line_wb_waiting(logic [33:0] l);
    for (int e = 0; e < 8; e++) if (wbe[e].busy && !wbe[e].accepted && wbe[e].line == l) return 1;
    return 0;
  endfunction

  function automatic bit bi_line_busy(logic [33:0] l);
    return bi_open.exists(l) || (bi_req_valid && bi_req_addr == l);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < 8; e++) wbe[e] = '{default: 0};
      dirty_q.delete();
      wb_cur = -1;
      wb_valid <= 0;
      wb_idx <= 0;
      wb_line <= 0;
      wb_data <= 0;
      wb_done_ready <= 0;
    end else begin
      if (wb_valid && wb_ready) begin
        wbe[wb_cur].accepted = 1;
        wb_cur = -1;
      end
      if (wb_done_valid && wb_done_ready) begin
        automatic int e = int'(wb_done_idx);
        check(wbe[e].accepted && wbe[e].written && wbe[e].b_seen, $sformatf(
              "write-back %0d done too early", e));
        check(wb_done_err == (wb_resp(wbe[e].line) != 0), $sformatf(
              "write-back %0d error flag %0d, line %h, B %0d",
              e,
              wb_done_err,
              wbe[e].line,
              wbe[e].bresp
              ));
        wbe[e] = '{default: 0};
        wb_done_count++;
      end
      if (wb_cur < 0) begin
        automatic int e = rng.below(8);
        wb_valid <= 0;
        if (!wbe[e].busy && (dirty_q.size() != 0 || (traffic_en && wb_en && rng.chance(
                wb_pct
            )))) begin
          automatic bit dirty = dirty_q.size() != 0;
          automatic logic [33:0] l = dirty ? dirty_q.pop_front() : mem_line(rng.below(MEM_LINES));
          if (dirty || !bi_line_busy(l)) begin
            wbe[e].busy = 1;
            wbe[e].line = l;
            wbe[e].dirty_bi = dirty;
            for (int k = 0; k < 8; k++) wbe[e].data[64*k+:64] = rng.next();
            wb_cur = e;
            wb_valid <= 1;
            wb_idx   <= 3'(e);
            wb_line  <= l;
            wb_data  <= wbe[e].data;
          end
        end
      end
      wb_done_ready <= !wb_done_hold && !rng.chance(ready_bp_pct);
    end
  end

  // -------------------------------------------------------------------------------------------
  // Back-invalidates: the L2 side and the L1 side

  typedef struct {
    bit used;
    logic [33:0] line;
    bit dc_sent;
    bit fe_sent;
    bit dirty;
    bit dirty_queued;
    longint unsigned dc_due;
    longint unsigned fe_due;
  } slot_t;

  slot_t slot[4];
  int unsigned bi_accepted;
  int unsigned bi_answered;
  int unsigned bi_with_reads;
  int unsigned bi_with_wb;
  int unsigned bi_outstanding_max;
  int unsigned bi_req_wait;

  bit first_bi_pending = 0;
  logic [33:0] first_bi_line;

  function automatic bit line_in_dirty_q(logic [33:0] l);
    foreach (dirty_q[i]) if (dirty_q[i] == l) return 1;
    return 0;
  endfunction

  function automatic int slot_of(logic [33:0] l);
    for (int s = 0; s < 4; s++) if (slot[s].used && slot[s].line == l) return s;
    return -1;
  endfunction

  function automatic bit wb_of_line_pending(logic [33:0] l);
    for (int e = 0; e < 8; e++) if (wbe[e].accepted && !wbe[e].b_seen && wbe[e].line == l) return 1;
    return 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bi_open.delete();
      for (int s = 0; s < 4; s++) slot[s] = '{default: 0};
      bi_req_wait = 0;
      bi_req_valid <= 0;
      bi_req_addr <= 0;
      bi_rsp_ready <= 0;
      bi_dc_done_valid <= 0;
      bi_dc_done_slot <= 0;
      bi_fe_done_valid <= 0;
      bi_fe_done_slot <= 0;
    end else begin
      // L2: responses
      if (bi_rsp_valid && bi_rsp_ready) begin
        automatic logic [33:0] l = bi_rsp_addr;
        automatic int s = slot_of(l);
        check(bi_open.exists(l), $sformatf("back-invalidate response for line %h not requested", l
              ));
        check(s >= 0 && slot[s].dc_sent && slot[s].fe_sent, $sformatf(
              "back-invalidate %h answered before both L1s finished", l));
        check(count_of(ar_count, l) == count_of(fill_count, l), $sformatf(
              "back-invalidate %h answered before the fill of a read issued earlier", l));
        check(!wb_of_line_pending(l) && count_of(wb_open, l) == 0, $sformatf(
              "back-invalidate %h answered before its write-back's B", l));
        bi_open.delete(l);
        if (first_bi_pending && l == first_bi_line) first_bi_pending = 0;
        if (s >= 0) slot[s] = '{default: 0};
        bi_answered++;
      end

      // L2: requests, held until accepted
      if (bi_req_valid && bi_req_ready) begin
        automatic logic [33:0] l = bi_req_addr;
        check(!bi_open.exists(l), "two back-invalidates of one line");
        bi_open[l] = 1;
        bi_accepted++;
        if (count_of(ar_count, l) != count_of(fill_count, l)) bi_with_reads++;
        if (wb_of_line_pending(l) || line_wb_waiting(l)) bi_with_wb++;
        if (bi_open.size() > bi_outstanding_max) bi_outstanding_max = bi_open.size();
        bi_req_valid <= 0;
        bi_req_wait = 0;
      end else if (bi_req_valid) begin
        bi_req_wait++;
        check(bi_req_wait < 5000, "back-invalidate request never accepted");
      end
      if ((!bi_req_valid || bi_req_ready) && bi_force_req) begin
        bi_req_valid <= 1;
        bi_req_addr  <= bi_force_line;
        bi_force_req = 0;
      end else if (!bi_req_valid || bi_req_ready) begin
        if (bi_en && rng.chance(bi_pct)) begin
          automatic
          logic [33:0]
          l = rng.chance(
              90
          ) ? mem_line(
              rng.below(MEM_LINES)
          ) : {IO_BASE[39:6] + 34'(rng.below(
              64
          ))};
          if (!bi_open.exists(l) && !(bi_req_valid && bi_req_addr == l)) begin
            bi_req_valid <= 1;
            bi_req_addr  <= l;
          end
        end
      end
      bi_rsp_ready <= !bi_rsp_hold && !rng.chance(ready_bp_pct);

      // L1s: requests from the DUT
      if (bi_inv_valid) begin
        automatic int s = int'(bi_inv_slot);
        check(!slot[s].used, "back-invalidate slot reused while busy");
        check(bi_open.exists(bi_inv_line) && slot_of(bi_inv_line) < 0,
              "internal back-invalidate line");
        slot[s].used = 1;
        slot[s].line = bi_inv_line;
        slot[s].dc_sent = 0;
        slot[s].fe_sent = 0;
        // Only cacheable lines can be dirty
        slot[s].dirty = (bi_inv_line >= MEM_LINE_BASE) && rng.chance(35);
        slot[s].dirty_queued = 0;
        slot[s].dc_due = cycle + rng.below(30);
        slot[s].fe_due = cycle + rng.below(30);
      end

      // jc_dc: write back a dirty copy first, then report the line gone
      bi_dc_done_valid <= 0;
      for (int s = 0; s < 4; s++) begin
        if (slot[s].used && !slot[s].dc_sent && cycle >= slot[s].dc_due) begin
          if (slot[s].dirty && !slot[s].dirty_queued) begin
            dirty_q.push_back(slot[s].line);
            slot[s].dirty_queued = 1;
          end else if (!line_wb_waiting(slot[s].line) && !line_in_dirty_q(slot[s].line)) begin
            bi_dc_done_valid <= 1;
            bi_dc_done_slot  <= 2'(s);
            slot[s].dc_sent = 1;
            break;
          end
        end
      end

      // jc_fe: report the line gone
      bi_fe_done_valid <= 0;
      for (int s = 0; s < 4; s++) begin
        if (slot[s].used && !slot[s].fe_sent && cycle >= slot[s].fe_due) begin
          bi_fe_done_valid <= 1;
          bi_fe_done_slot  <= 2'(s);
          slot[s].fe_sent = 1;
          break;
        end
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Counter events

  longint unsigned sum_occ;
  longint unsigned sum_full;
  longint unsigned sum_hart [2][9];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !rst_sync_n) begin
      sum_occ  = 0;
      sum_full = 0;
      for (int h = 0; h < 2; h++) for (int c = 0; c < 9; c++) sum_hart[h][c] = 0;
      mshr_busy <= 0;
      ra_active <= 0;
      ev_instret <= 0;
      ev_entered <= 0;
      ev_short <= 0;
      ev_overlap <= 0;
      ev_useless <= 0;
      ev_pf_issued <= 0;
      ev_pf_dropped <= 0;
    end else begin
      // Count what the DUT samples at this edge
      sum_occ += mshr_busy;
      if (mshr_busy == 16) sum_full++;
      for (int h = 0; h < NUM_HARTS; h++) begin
        sum_hart[h][0]++;
        sum_hart[h][1] += ev_instret[3*h+:3];
        sum_hart[h][2] += ev_entered[h];
        sum_hart[h][3] += ev_short[h];
        sum_hart[h][4] += ev_overlap[h];
        sum_hart[h][5] += ev_useless[h];
        sum_hart[h][6] += ra_active[h];
        sum_hart[h][7] += ev_pf_issued[2*h+:2];
        sum_hart[h][8] += ev_pf_dropped[2*h+:2];
      end
      if (counters_en) begin
        mshr_busy <= rng.chance(20) ? 5'd16 : 5'(rng.below(17));
        for (int h = 0; h < NUM_HARTS; h++) begin
          ra_active[h] <= rng.chance(40);
          ev_instret[3*h+:3] <= 3'(rng.below(5));
          ev_entered[h] <= rng.chance(10);
          ev_short[h] <= rng.chance(10);
          ev_overlap[h] <= rng.chance(10);
          ev_useless[h] <= rng.chance(10);
          ev_pf_issued[2*h+:2] <= 2'(rng.below(3));
          ev_pf_dropped[2*h+:2] <= 2'(rng.below(4));
        end
      end else begin
        mshr_busy <= 5'(busy_force);
        ra_active <= ra_active_force[NUM_HARTS-1:0];
        ev_instret <= 0;
        ev_entered <= 0;
        ev_short <= 0;
        ev_overlap <= 0;
        ev_useless <= 0;
        ev_pf_issued <= 0;
        ev_pf_dropped <= 0;
      end
    end
  end

  `include "jc_biu_bench_apb.svh"

  assign checks_o = checks;
  assign errors_o = errors + slave_errors;
  assign max_reads_o = reads_inflight_max;

endmodule
