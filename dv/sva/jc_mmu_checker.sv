// Translation unit checker

module jc_mmu_checker #(
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic brk_valid_i,
    input logic brk_mispredict_i,
    input logic [3:0] brk_tag_i,
    input logic flush_valid_i,
    input logic flush_hart_i,
    input logic [NUM_HARTS-1:0] ra_active_i,
    input logic sfence_valid_i,
    input logic sfence_hart_i,
    input logic ptw_req_valid_o,
    input logic ptw_req_ready_i,
    input logic ptw_req_id_o,
    input logic ptw_req_hart_o,
    input logic [39:0] ptw_req_paddr_o,
    input logic ptw_req_nomiss_o,
    input logic ptw_req_ra_o,
    input logic ptw_rsp_valid_i,
    input logic ptw_rsp_id_i,
    input logic ptw_rsp_miss_i,
    input logic dans_valid_o,
    input logic dans_hart_o,
    input logic [1:0] dans_kind_o,
    input logic [5:0] dans_cause_o,
    input logic itw_req_valid_i,
    input logic itw_req_ready_o,
    input logic itw_req_hart_i,
    input logic [NUM_HARTS-1:0] itw_cancel_i,
    input logic itw_rsp_valid_o,
    input logic itw_rsp_hart_o,
    input logic itw_rsp_fault_o,
    input logic [5:0] itw_rsp_cause_o,
    input logic itlb_fill_valid_o,
    input logic [81:0] itlb_fill_entry_o,
    input logic dtlb_fill_valid,
    input logic [81:0] dtlb_fill_entry,
    input logic l2_wr_valid,
    input logic [81:0] l2_wr_entry,
    input logic [15:0] ans_mask,
    input logic [31:0] dtlb_valid,
    input logic [31:0] dtlb_perr,
    input logic [63:0] dtlb_cmp,
    input logic dtlb_fill_go,
    input logic [4:0] dtlb_victim,
    input logic [31:0] dtlb_pinned,
    input logic [31:0] dtlb_conflict,
    input logic [2:0] perr_new,
    input logic [2:0] perr_wait,
    input logic [8+NUM_HARTS-1:0] wait_busy,
    input logic inj_arm_i,
    input logic [2:0] inj_target_i,
    input logic inj_done_o,
    input logic err_evt_valid_o,
    input logic [3:0] err_evt_code_o,
    input logic [2:0] err_evt_array_o
);

  localparam int WAIT_N = 8 + NUM_HARTS;
  localparam int HART_BIT = 71;
  localparam int PROGRESS_LIMIT = 6000;

  `define JC_MMU_ASSERT(NAME, PROP, MSG) \
    NAME: assert property (@(posedge clk_i) disable iff (!rst_ni) PROP) else begin \
      jc_sva_pkg::failures++; \
      $error("jc_mmu_checker: %s", MSG); \
    end

  // PTE read port
  `JC_MMU_ASSERT(a_ptw_hold,
                 ptw_req_valid_o && !ptw_req_ready_i |=> ptw_req_valid_o && $stable
                 ({ptw_req_id_o, ptw_req_hart_o, ptw_req_paddr_o, ptw_req_nomiss_o, ptw_req_ra_o}),
                 "PTE read changed before ready")
  `JC_MMU_ASSERT(a_ptw_nomiss, ptw_req_valid_o && ptw_req_nomiss_o |-> ptw_req_ra_o,
                 "no-miss PTE read not marked as runahead")
  `JC_MMU_ASSERT(
      a_ptw_aligned,
      ptw_req_valid_o |-> ptw_req_paddr_o[2:0] == 3'd0 && ptw_req_paddr_o >= 40'h00_8000_0000,
      "PTE read misaligned or in the I/O region")

  logic [1:0] ptw_out_q;
  logic [1:0] ptw_nomiss_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptw_out_q <= 2'b00;
      ptw_nomiss_q <= 2'b00;
    end else begin
      automatic logic [1:0] o = ptw_out_q;
      if (ptw_rsp_valid_i) o[ptw_rsp_id_i] = 1'b0;
      if (ptw_req_valid_o && ptw_req_ready_i) begin
        o[ptw_req_id_o] = 1'b1;
        ptw_nomiss_q[ptw_req_id_o] <= ptw_req_nomiss_o;
      end
      ptw_out_q <= o;
    end
  end

  `JC_MMU_ASSERT(a_ptw_one, ptw_req_valid_o |-> !ptw_out_q[ptw_req_id_o],
                 "second PTE read of one walker")
  `JC_MMU_ASSERT(a_ptw_rsp, ptw_rsp_valid_i |-> ptw_out_q[ptw_rsp_id_i],
                 "PTE response without a read")
  `JC_MMU_ASSERT(a_ptw_miss, ptw_rsp_valid_i && ptw_rsp_miss_i |-> ptw_nomiss_q[ptw_rsp_id_i],
                 "would-miss answer to a read that may miss")

  // Answers to data requesters
  wire ans_killed = (flush_valid_i && flush_hart_i == dans_hart_o) ||
      (brk_valid_i && brk_mispredict_i && ans_mask[brk_tag_i]);
  `JC_MMU_ASSERT(a_ans_alive, dans_valid_o |-> !ans_killed, "answer to a killed requester")
  `JC_MMU_ASSERT(a_ans_kind, dans_valid_o |-> dans_kind_o != 2'd3, "answer of an unknown kind")
  `JC_MMU_ASSERT(
      a_ans_cause,
      dans_valid_o && dans_kind_o == 2'd1 |-> dans_cause_o inside {6'd5, 6'd7, 6'd13, 6'd15, 6'd24},
      "data walk fault with a wrong cause")
  `JC_MMU_ASSERT(a_ans_inv, dans_valid_o && dans_kind_o == 2'd2 |-> ra_active_i[dans_hart_o],
                 "INV answer outside runahead")

  // Answers to the front end: only to a hart that still waits
  logic [NUM_HARTS-1:0] itw_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itw_wait_q <= '0;
    end else begin
      automatic logic [NUM_HARTS-1:0] w = itw_wait_q & ~itw_cancel_i;
      if (flush_valid_i) w[flush_hart_i] = 1'b0;
      if (itw_rsp_valid_o) w[itw_rsp_hart_o] = 1'b0;
      if (itw_req_valid_i && itw_req_ready_o) w[itw_req_hart_i] = 1'b1;
      itw_wait_q <= w;
    end
  end

  `JC_MMU_ASSERT(
      a_itw_rsp,
      itw_rsp_valid_o |-> itw_wait_q[itw_rsp_hart_o] && !itw_cancel_i[itw_rsp_hart_o] && !(flush_valid_i && flush_hart_i == itw_rsp_hart_o),
      "fetch walk answer to a hart that does not wait")
  `JC_MMU_ASSERT(a_itw_cause,
                 itw_rsp_valid_o && itw_rsp_fault_o |-> itw_rsp_cause_o inside {6'd1, 6'd12, 6'd24},
                 "fetch walk fault with a wrong cause")
  `JC_MMU_ASSERT(a_itw_one, itw_req_valid_i && itw_req_ready_o |-> !itw_wait_q[itw_req_hart_i],
                 "second fetch walk request of a hart taken")

  // No fill of a hart in the cycle of its fence
  `JC_MMU_ASSERT(
      a_fill_itlb,
      itlb_fill_valid_o |-> !(sfence_valid_i && sfence_hart_i == itlb_fill_entry_o[HART_BIT]),
      "ITLB fill in its hart's fence")
  `JC_MMU_ASSERT(
      a_fill_dtlb,
      dtlb_fill_valid |-> !(sfence_valid_i && sfence_hart_i == dtlb_fill_entry[HART_BIT]),
      "DTLB fill in its hart's fence")
  `JC_MMU_ASSERT(a_fill_l2,
                 l2_wr_valid |-> !(sfence_valid_i && sfence_hart_i == l2_wr_entry[HART_BIT]),
                 "L2 TLB write in its hart's fence")

  // No two good DTLB entries answer one lookup
  `JC_MMU_ASSERT(a_dtlb_unique, $onehot0(dtlb_valid & dtlb_cmp[31:0] & ~dtlb_perr) && $onehot0
                 (dtlb_valid & dtlb_cmp[63:32] & ~dtlb_perr), "two DTLB entries answer one lookup")

  // A fill never evicts a pinned entry of another translation
  `JC_MMU_ASSERT(
      a_dtlb_pin,
      dtlb_fill_go && !(|dtlb_conflict) && dtlb_valid[dtlb_victim] |-> !dtlb_pinned[dtlb_victim],
      "DTLB fill evicted a pinned entry")

  // Injection and error events
  `JC_MMU_ASSERT(a_inj, inj_done_o |-> inj_arm_i && inj_target_i inside {3'd5, 3'd6},
                 "injection applied while not armed for the unit")
  `JC_MMU_ASSERT(a_evt_kept, (perr_new & perr_wait) == 3'b000,
                 "parity error found while its source's event waits")
  `JC_MMU_ASSERT(a_evt,
                 err_evt_valid_o |-> err_evt_code_o == 4'd2 && err_evt_array_o inside {3'd5, 3'd6},
                 "error event of a wrong kind")

  // Every waiter leaves the table within a bound
  int unsigned age_q[WAIT_N];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < WAIT_N; k++) age_q[k] <= 0;
    end else begin
      for (int k = 0; k < WAIT_N; k++) age_q[k] <= wait_busy[k] ? age_q[k] + 1 : 0;
    end
  end

  logic stuck;
  always_comb begin
    stuck = 1'b0;
    for (int k = 0; k < WAIT_N; k++) if (age_q[k] > PROGRESS_LIMIT) stuck = 1'b1;
  end

  `JC_MMU_ASSERT(a_progress, !stuck, "a waiter stayed longer than the bound")

  // Nothing is answered or read in the first cycle after reset
  logic first_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) first_q <= 1'b1;
    else first_q <= 1'b0;
  end

  `JC_MMU_ASSERT(
      a_reset,
      first_q |-> !dans_valid_o && !itw_rsp_valid_o && !ptw_req_valid_o && !itlb_fill_valid_o && !err_evt_valid_o,
      "output valid in the first cycle after reset")

  `undef JC_MMU_ASSERT

endmodule
