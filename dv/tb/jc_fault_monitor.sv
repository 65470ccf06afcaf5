// Runahead bus error, translation and walk cover points

module jc_fault_monitor #(
    parameter int NUM_HARTS = 2,
    parameter int PC_W = 41,
    parameter int ID_W = 4,
    parameter int PIPES = 2,
    parameter int STATUS_W = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Runahead periods
    input logic [NUM_HARTS-1:0] ra_active_i,
    input logic [NUM_HARTS-1:0] ra_exit_i,
    input logic [NUM_HARTS*PC_W-1:0] ra_exit_pc_i,

    // AXI reads at the ports
    input logic axi_arvalid_i,
    input logic axi_arready_i,
    input logic [ID_W-1:0] axi_arid_i,
    input logic [3:0] axi_arcache_i,
    input logic [2:0] axi_arprot_i,
    input logic axi_rvalid_i,
    input logic axi_rready_i,
    input logic [ID_W-1:0] axi_rid_i,
    input logic [1:0] axi_rresp_i,
    input logic axi_rlast_i,

    // Back-invalidate requests
    input logic bi_req_valid_i,
    input logic bi_req_ready_i,

    // DTLB results, one cycle after each request
    input logic [PIPES-1:0] dtlb_valid_i,
    input logic [PIPES*STATUS_W-1:0] dtlb_status_i,

    // PTE reads of the data walkers
    input logic ptw_req_valid_i,
    input logic ptw_req_ready_i,
    input logic ptw_req_id_i,
    input logic ptw_req_hart_i,
    input logic ptw_rsp_valid_i,
    input logic ptw_rsp_id_i
);

  localparam int EXIT_CYCLES = 16;
  localparam logic [STATUS_W-1:0] STATUS_REPLAY = 3;
  localparam logic [3:0] CACHE_LINE = 4'b1111;
  localparam int IDS = 1 << ID_W;

  // Settings: the PCs of each hart's loads that block the head on a failing line, and the most
  // periods that may end at them on both harts
  longint unsigned block_pc_lo[2] = '{default: 0};
  longint unsigned block_pc_hi[2] = '{default: 0};
  longint unsigned block_periods_max = 0;
  bit block_check = 1'b0;
  initial begin
    void'($value$plusargs("ra_block_pc_lo=%h", block_pc_lo[0]));
    void'($value$plusargs("ra_block_pc_hi=%h", block_pc_hi[0]));
    void'($value$plusargs("ra_block1_pc_lo=%h", block_pc_lo[1]));
    void'($value$plusargs("ra_block1_pc_hi=%h", block_pc_hi[1]));
    block_check = $value$plusargs("ra_block_periods_max=%d", block_periods_max);
  end

  // Data line reads in flight per ID, oldest first, whether a beat failed, and whether the read
  // was sent while no hart ran ahead
  bit data_read[IDS][$];
  bit read_before[IDS][$];
  bit beat_failed[IDS];
  int since_err_fill;
  int since_exit;
  logic err_fill_detached;
  logic err_fill_after_exit;
  longint unsigned err_fills = 0;
  longint unsigned block_periods = 0;
  longint unsigned err_exits = 0;
  logic [NUM_HARTS-1:0] exit_after_err;

  // Failed data fills that end in a period and end none, and those just before an entry
  localparam int ENTRY_CYCLES = 32;
  int since_err_any;
  int err_in_period;
  logic [NUM_HARTS-1:0] ra_active_q;
  logic err_fill_in_period;
  logic err_fill_before_entry;

  // DTLB results REPLAY. With no parity error injected, every waiter slot was taken.
  logic [PIPES-1:0] dtlb_valid_q;
  logic no_waiter;
  longint unsigned no_waiter_results = 0;

  // Walkers with a PTE read outstanding, and the hart of each
  logic [1:0] walk_busy;
  logic [1:0] walk_hart;
  logic bi_walks_two_harts;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < IDS; i++) begin
        data_read[i].delete();
        read_before[i].delete();
        beat_failed[i] = 1'b0;
      end
      since_err_fill = EXIT_CYCLES + 1;
      since_exit = EXIT_CYCLES + 1;
      err_fill_detached = 1'b0;
      err_fill_after_exit = 1'b0;
      exit_after_err = '0;
      since_err_any = ENTRY_CYCLES + 1;
      err_in_period = -1;
      ra_active_q <= '0;
      err_fill_in_period = 1'b0;
      err_fill_before_entry = 1'b0;
      walk_busy <= '0;
      walk_hart <= '0;
      bi_walks_two_harts = 1'b0;
      dtlb_valid_q <= '0;
      no_waiter = 1'b0;
    end else begin
      dtlb_valid_q <= dtlb_valid_i;
      no_waiter = 1'b0;
      for (int p = 0; p < PIPES; p++)
      if (dtlb_valid_q[p] && dtlb_status_i[STATUS_W*p+:STATUS_W] == STATUS_REPLAY) no_waiter = 1'b1;
      if (no_waiter) no_waiter_results++;

      if (since_err_fill <= EXIT_CYCLES) since_err_fill++;
      if (since_err_any <= ENTRY_CYCLES) since_err_any++;
      if (since_exit <= EXIT_CYCLES) since_exit++;
      if (|ra_exit_i) since_exit = 0;
      err_fill_in_period = 1'b0;
      err_fill_detached = 1'b0;
      err_fill_after_exit = 1'b0;
      if (err_in_period >= 0) begin
        if (|ra_exit_i) err_in_period = -1;
        else if (err_in_period == EXIT_CYCLES) begin
          err_fill_in_period = 1'b1;
          err_in_period = -1;
        end else err_in_period++;
      end
      if (axi_arvalid_i && axi_arready_i) begin
        data_read[axi_arid_i].push_back(axi_arcache_i == CACHE_LINE && !axi_arprot_i[2]);
        read_before[axi_arid_i].push_back(ra_active_i == '0);
      end
      if (axi_rvalid_i && axi_rready_i) begin
        if (axi_rresp_i[1]) beat_failed[axi_rid_i] = 1'b1;
        if (axi_rlast_i && data_read[axi_rid_i].size() != 0) begin
          bit sent_before;
          sent_before = read_before[axi_rid_i].pop_front();
          if (data_read[axi_rid_i].pop_front() && beat_failed[axi_rid_i]) begin
            since_err_fill = 0;
            since_err_any = 0;
            if (|ra_active_i) err_in_period = 0;
            err_fills++;
            err_fill_detached = sent_before && ra_active_i != '0;
            err_fill_after_exit = since_exit <= EXIT_CYCLES;
          end
          beat_failed[axi_rid_i] = 1'b0;
        end
      end

      ra_active_q <= ra_active_i;
      err_fill_before_entry = |(ra_active_i & ~ra_active_q) && since_err_any <= ENTRY_CYCLES;

      // Exits soon after a failed data fill, and those at the blocking loads named
      for (int h = 0; h < NUM_HARTS; h++) begin
        longint unsigned pc;
        pc = longint'(ra_exit_pc_i[h*PC_W+:PC_W]);
        exit_after_err[h] = ra_exit_i[h] && since_err_fill <= EXIT_CYCLES;
        if (exit_after_err[h]) err_exits++;
        if (ra_exit_i[h] && pc >= block_pc_lo[h%2] && pc < block_pc_hi[h%2]) block_periods++;
      end

      // PTE reads of both harts open while a back-invalidate is accepted
      bi_walks_two_harts = bi_req_valid_i && bi_req_ready_i && walk_busy == 2'b11 && walk_hart[0] != walk_hart[1];
      if (ptw_req_valid_i && ptw_req_ready_i) begin
        walk_busy[ptw_req_id_i] <= 1'b1;
        walk_hart[ptw_req_id_i] <= ptw_req_hart_i;
      end
      if (ptw_rsp_valid_i && !(ptw_req_valid_i && ptw_req_ready_i && ptw_req_id_i == ptw_rsp_id_i))
        walk_busy[ptw_rsp_id_i] <= 1'b0;
    end
  end

  cp_ra_exit_bus_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |exit_after_err);

  cp_ra_err_fill_in_period :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_fill_in_period);

  cp_ra_err_fill_before_entry :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_fill_before_entry);

  // A read sent before a period fails inside it, so the loads waiting on it were detached
  cp_ra_err_fill_detached :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_fill_detached);

  // A failed fill comes soon after an exit, so the refetched load may meet it
  cp_ra_err_fill_after_exit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_fill_after_exit);

  cp_bi_walks_two_harts :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bi_walks_two_harts);

  cp_dtlb_no_waiter :
  cover property (@(posedge clk_i) disable iff (!rst_ni) no_waiter);

  // Prints the counts, and returns 1 when more periods ended at the blocking loads than allowed
  function automatic int check();
    $display("jc_fault_monitor: %0d data fills with an error response, %0d runahead exits within %0d cycles of one, %0d periods ended at the blocking loads, %0d cycles with a DTLB result REPLAY",
             err_fills, err_exits, EXIT_CYCLES, block_periods, no_waiter_results);
    if (block_check && block_periods > block_periods_max) begin
      $error("jc_fault_monitor: %0d runahead periods ended at the blocking loads, at most %0d allowed",
             block_periods, block_periods_max);
      return 1;
    end
    return 0;
  endfunction

endmodule

bind jc_core jc_fault_monitor #(
    .NUM_HARTS(NUM_HARTS)
) u_fault_monitor (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
    .ra_active_i(ra_active),
    .ra_exit_i(ra_exit),
    .ra_exit_pc_i(ra_exit_pc),
    .axi_arvalid_i(axi_arvalid_o),
    .axi_arready_i(axi_arready_i),
    .axi_arid_i(axi_arid_o),
    .axi_arcache_i(axi_arcache_o),
    .axi_arprot_i(axi_arprot_o),
    .axi_rvalid_i(axi_rvalid_i),
    .axi_rready_i(axi_rready_o),
    .axi_rid_i(axi_rid_i),
    .axi_rresp_i(axi_rresp_i),
    .axi_rlast_i(axi_rlast_i),
    .bi_req_valid_i(bi_req_valid_i),
    .bi_req_ready_i(bi_req_ready_o),
    .dtlb_valid_i(lsu_dtlb_valid),
    .dtlb_status_i(mmu_dtlb_status),
    .ptw_req_valid_i(mmu_ptw_req_valid),
    .ptw_req_ready_i(dc_ptw_req_ready),
    .ptw_req_id_i(mmu_ptw_req_id),
    .ptw_req_hart_i(mmu_ptw_req_hart),
    .ptw_rsp_valid_i(dc_ptw_rsp_valid),
    .ptw_rsp_id_i(dc_ptw_rsp_id)
);
