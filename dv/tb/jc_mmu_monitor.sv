// Walk and TLB counts at the ports of jc_mmu

module jc_mmu_monitor #(
    parameter int NUM_HARTS = 2,
    parameter int PIPES = 2,
    parameter int STATUS_W = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [PIPES-1:0] dtlb_valid_i,
    input logic [PIPES*STATUS_W-1:0] dtlb_status_i,
    input logic ptw_req_valid_i,
    input logic ptw_req_ready_i,
    input logic ptw_req_id_i,
    input logic ptw_req_hart_i,
    input logic ptw_rsp_valid_i,
    input logic ptw_rsp_id_i,
    input logic itw_req_valid_i,
    input logic itw_req_ready_i,
    input logic itw_rsp_valid_i,
    input logic dans_valid_i,
    input logic [1:0] dans_kind_i
);

  localparam logic [STATUS_W-1:0] STATUS_WAIT = 2;
  localparam logic [1:0] ANSWER_RETRY = 0;

  // A walk answers its waiters in the cycles after its leaf PTE arrives, so a RETRY answer with
  // no PTE response in this many cycles before it was served by the L2 TLB
  localparam int QUIET_CYCLES = 16;

  // What the test expects to see, from plusargs
  bit expect_l2tlb_hits;
  bit expect_two_walks;
  bit expect_fetch_data;
  bit expect_two_harts;

  longint unsigned waits = 0;
  longint unsigned quiet_answers = 0;
  int since_response;
  longint unsigned pte_reads = 0;
  longint unsigned two_walk_cycles = 0;
  longint unsigned two_hart_cycles = 0;
  longint unsigned fetch_data_cycles = 0;
  logic [PIPES-1:0] valid_q;
  logic [1:0] busy;
  logic [1:0] busy_hart;
  int fetch_open;
  bit two_walks;
  bit two_harts;
  bit fetch_data;

  initial begin
    expect_l2tlb_hits = $test$plusargs("expect_l2tlb_hits");
    expect_two_walks = $test$plusargs("expect_two_walks");
    expect_fetch_data = $test$plusargs("expect_fetch_data_walks");
    expect_two_harts = $test$plusargs("expect_two_hart_walks");
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      since_response = QUIET_CYCLES;
      busy <= '0;
      busy_hart <= '0;
      fetch_open <= 0;
    end else begin
      valid_q <= dtlb_valid_i;
      for (int p = 0; p < PIPES; p++)
      if (valid_q[p] && dtlb_status_i[STATUS_W*p+:STATUS_W] == STATUS_WAIT) waits++;

      // RETRY answers far from any PTE response
      if (dans_valid_i && dans_kind_i == ANSWER_RETRY && since_response >= QUIET_CYCLES) quiet_answers++;
      since_response = ptw_rsp_valid_i ? 0 : (since_response < QUIET_CYCLES ? since_response + 1 : since_response);

      // Each walker has one PTE read outstanding at a time
      if (ptw_req_valid_i && ptw_req_ready_i) begin
        pte_reads++;
        busy[ptw_req_id_i] <= 1'b1;
        busy_hart[ptw_req_id_i] <= ptw_req_hart_i;
      end
      if (ptw_rsp_valid_i && !(ptw_req_valid_i && ptw_req_ready_i && ptw_req_id_i == ptw_rsp_id_i))
        busy[ptw_rsp_id_i] <= 1'b0;

      // A fetch walk is open from its request to its answer
      fetch_open <= fetch_open + int'(itw_req_valid_i && itw_req_ready_i) - int'(itw_rsp_valid_i);
      two_walks = busy == 2'b11;
      two_harts = two_walks && busy_hart[0] != busy_hart[1];
      fetch_data = two_walks && fetch_open > 0;
      two_walk_cycles += longint'(two_walks);
      two_hart_cycles += longint'(two_harts);
      fetch_data_cycles += longint'(fetch_data);
    end
  end

  cp_two_walks :
  cover property (@(posedge clk_i) two_walks);

  cp_walks_two_harts :
  cover property (@(posedge clk_i) two_harts);

  cp_fetch_data_walks :
  cover property (@(posedge clk_i) fetch_data);

  // Prints the counts, and returns the number of expectations that were not met
  function automatic int check();
    int missed;
    missed = 0;
    $display("jc_mmu_monitor: %0d DTLB results WAIT, %0d RETRY answers with no PTE response in the %0d cycles before, %0d PTE reads, %0d cycles with both walkers reading, %0d of them for both harts, %0d with a fetch walk open",
             waits, quiet_answers, QUIET_CYCLES, pte_reads, two_walk_cycles, two_hart_cycles, fetch_data_cycles);
    if (expect_l2tlb_hits && quiet_answers == 0) begin
      $error("jc_mmu_monitor: no DTLB miss was answered without a PTE response just before it");
      missed++;
    end
    if (expect_two_walks && two_walk_cycles == 0) begin
      $error("jc_mmu_monitor: the two walkers never read at once");
      missed++;
    end
    if (expect_fetch_data && fetch_data_cycles == 0) begin
      $error("jc_mmu_monitor: no fetch walk was open while both walkers read");
      missed++;
    end
    if (expect_two_harts && two_hart_cycles == 0) begin
      $error("jc_mmu_monitor: the walkers never read for both harts at once");
      missed++;
    end
    return missed;
  endfunction

endmodule

bind jc_core jc_mmu_monitor #(
    .NUM_HARTS(NUM_HARTS)
) u_mmu_monitor (
    .clk_i(clk_i),
    .rst_ni(core_rst_n),
    .dtlb_valid_i(lsu_dtlb_valid),
    .dtlb_status_i(mmu_dtlb_status),
    .ptw_req_valid_i(mmu_ptw_req_valid),
    .ptw_req_ready_i(dc_ptw_req_ready),
    .ptw_req_id_i(mmu_ptw_req_id),
    .ptw_req_hart_i(mmu_ptw_req_hart),
    .ptw_rsp_valid_i(dc_ptw_rsp_valid),
    .ptw_rsp_id_i(dc_ptw_rsp_id),
    .itw_req_valid_i(fe_itw_req_valid),
    .itw_req_ready_i(mmu_itw_req_ready),
    .itw_rsp_valid_i(mmu_itw_rsp_valid),
    .dans_valid_i(mmu_dans_valid),
    .dans_kind_i(mmu_dans_kind)
);
