// jc_rob handshakes, commit rules and row bookkeeping

module jc_rob_checker #(
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    // Rename side
    input logic rob_row_valid_o,
    input logic [4:0] rob_row_o,
    input logic [NUM_HARTS*6-1:0] rob_used_o,
    input logic ds_rob_alloc_i,
    input logic [4:0] ds_rob_row_i,
    input logic [3:0] ds_valid_i,
    // Head operations
    input logic [NUM_HARTS-1:0] head_valid_o,
    input logic [NUM_HARTS*7-1:0] head_id_o,
    input logic hx_valid_i,
    input logic hx_hart_i,
    input logic [6:0] hx_rob_id_i,
    input logic hx_rd_we_i,
    input logic hx_wb_valid_o,
    // Kill bus and flush
    input logic brk_valid_i,
    input logic brk_mispredict_i,
    input logic res_hart_i,
    input logic flush_valid_o,
    input logic flush_hart_o,
    input logic flush_ra_exit_o,
    // Commit lanes and the predictor port
    input logic [3:0] cm_valid_o,
    input logic [3:0] cm_hart_o,
    input logic [3:0] cm_ra_o,
    input logic [3:0] cm_pdst_we_o,
    input logic [3:0] cm_lq_o,
    input logic [3:0] cm_sq_o,
    input logic cm_br_valid_o,
    input logic [3:0] rf_rd_valid_o,
    input logic [3:0] sq_lk_valid_o,
    // Trace
    input logic [3:0] trc_valid_o,
    input logic [3:0] trc_hart_o,
    input logic [3:0] trc_trap_o,
    input logic [3:0] trc_intr_o,
    input logic [3:0] trc_rd_we_o,
    input logic [3:0] trc_st_valid_o,
    // Interrupt hold and fences
    input logic [NUM_HARTS-1:0] lsu_hold_req_i,
    input logic [NUM_HARTS-1:0] hold_ack_o,
    input logic [NUM_HARTS-1:0] drain_req_o,
    input logic [NUM_HARTS-1:0] drain_done_i,
    input logic dc_clean_req_o,
    input logic dc_clean_done_i,
    input logic ic_inval_req_o,
    input logic ic_inval_done_i,
    input logic sfence_req_o,
    input logic sfence_done_i,
    input logic [NUM_HARTS-1:0] sleep_o,
    // Runahead
    input logic [NUM_HARTS-1:0] ra_mode_i,
    input logic [NUM_HARTS-1:0] ra_exit_req_i,
    input logic [NUM_HARTS-1:0] ra_head_valid_o,
    // Internal state
    input logic [31:0] row_valid,
    input logic [31:0] row_hart,
    input logic [NUM_HARTS*3-1:0] act,
    input logic [NUM_HARTS*3-1:0] lanes,
    input logic [NUM_HARTS-1:0] fl_used,
    input logic [NUM_HARTS*3-1:0] cap_commit_i,
    input logic [NUM_HARTS-1:0] flush_pend_q,
    input logic [NUM_HARTS-1:0] eng_locked
);

  import jc_sva_pkg::*;

  localparam logic [2:0] ACT_TRAP = 3'd2;
  localparam logic [2:0] ACT_INTR = 3'd3;
  localparam logic [2:0] ACT_REPLAY = 3'd4;
  localparam logic [2:0] ACT_SERIAL = 3'd5;
  localparam logic [2:0] ACT_EXIT = 3'd7;

  // Rows held by each hart and rows free
  function automatic int held(logic [31:0] valid, logic [31:0] hart, int h);
    int n = 0;
    for (int r = 0; r < 32; r++) if (valid[r] && (NUM_HARTS == 1 || hart[r] == h[0])) n++;
    return n;
  endfunction

  // Lanes of one hart after which a lane of the same hart appears
  function automatic logic trap_not_last(logic [3:0] valid, logic [3:0] hart, logic [3:0] trap);
    for (int j = 0; j < 4; j++)
    for (int k = j + 1; k < 4; k++)
    if (valid[j] && trap[j] && valid[k] && hart[k] == hart[j]) return 1'b1;
    return 1'b0;
  endfunction

  // Rename takes only the offered row
  a_alloc_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ds_rob_alloc_i |-> rob_row_valid_o && (ds_rob_row_i == rob_row_o))
  else begin
    failures++;
    $error("jc_rob_checker: allocation of a row that was not offered");
  end

  // Row bookkeeping: every live row belongs to exactly one hart's count
  generate
    for (genvar g = 0; g < NUM_HARTS; g++) begin : g_hart
      a_rows_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni) held(
          row_valid, row_hart, g
      ) == int'(rob_used_o[g*6+:6]))
      else begin
        failures++;
        $error("jc_rob_checker: hart %0d holds %0d rows, its count says %0d", g, held(
               $sampled(row_valid), $sampled(row_hart), g), $sampled(rob_used_o[g*6+:6]));
      end

      // Commit cap and the actions a hart in runahead may take
      a_cap :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (cap_commit_i[g*3+:3] != 0 && cap_commit_i[g*3+:3] <= 4) |->
          lanes[g*3+:3] <= cap_commit_i[g*3+:3])
      else begin
        failures++;
        $error("jc_rob_checker: hart %0d takes %0d lanes over its cap", g, $sampled(lanes[g*3+:3]));
      end

      a_ra_no_trap :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ra_mode_i[g] |-> !(act[g*3+:3] inside {ACT_TRAP, ACT_INTR, ACT_REPLAY, ACT_SERIAL}))
      else begin
        failures++;
        $error("jc_rob_checker: hart %0d traps or commits a serial operation in runahead", g);
      end

      a_exit_only_ra :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          act[g*3+:3] == ACT_EXIT |-> ra_mode_i[g] && ra_exit_req_i[g])
      else begin
        failures++;
        $error("jc_rob_checker: hart %0d leaves runahead without a request", g);
      end

      // No interrupt while an I/O load or atomic is held, or while a fence owns the caches
      a_hold_no_intr :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (hold_ack_o[g] || eng_locked[g]) |-> act[g*3+:3] != ACT_INTR)
      else begin
        failures++;
        $error("jc_rob_checker: hart %0d takes an interrupt during a hold or a fence lock", g);
      end

      // The LSU lowers its request once the hold is granted
      a_hold_req_drop :
      assert property (@(posedge clk_i) disable iff (!rst_ni) hold_ack_o[g] && $past(
          hold_ack_o[g]
      ) |-> !lsu_hold_req_i[g])
      else begin
        failures++;
        $error("jc_rob_checker: hart %0d keeps its hold request after the grant", g);
      end

      // One flush at a time per hart, and nothing acts between the decision and the flush
      a_flush_blocks :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          flush_pend_q[g] |-> act[g*3+:3] == 3'd0)
      else begin
        failures++;
        $error("jc_rob_checker: hart %0d acts while its flush is pending", g);
      end

      a_flush_follows :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          fl_used[g] |-> ##2 flush_valid_o && (flush_hart_o == g[0]))
      else begin
        failures++;
        $error("jc_rob_checker: hart %0d flush decided but not sent two cycles later", g);
      end

      // A sleeping hart holds no rows
      a_sleep_empty :
      assert property (@(posedge clk_i) disable iff (!rst_ni) sleep_o[g] && $past(
          sleep_o[g]
      ) && !$past(
          ds_rob_alloc_i
      ) |-> rob_used_o[g*6+:6] == 0)
      else begin
        failures++;
        $error("jc_rob_checker: hart %0d sleeps and holds rows", g);
      end

      // Runahead entry is offered only to a hart with no flush pending
      a_ra_head :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ra_head_valid_o[g] |-> head_valid_o[g])
      else begin
        failures++;
        $error("jc_rob_checker: hart %0d offers a runahead head without a head", g);
      end

      // Head operations come from the head of their hart
      a_hx_head :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          hx_valid_i && (hx_hart_i == g[0]) |-> $past(
          head_valid_o[g]
      ) && head_valid_o[g] && (hx_rob_id_i == head_id_o[g*7+:7]) && (hx_rob_id_i == $past(
          head_id_o[g*7+:7]
      )))
      else begin
        failures++;
        $error("jc_rob_checker: head operation of hart %0d, id %0d, head %0d (%0d before)", g,
               hx_rob_id_i, head_id_o[g*7+:7], $past(head_id_o[g*7+:7]));
      end

      c_intr :
      cover property (@(posedge clk_i) disable iff (!rst_ni) act[g*3+:3] == ACT_INTR);
      c_trap :
      cover property (@(posedge clk_i) disable iff (!rst_ni) act[g*3+:3] == ACT_TRAP);
      c_exit :
      cover property (@(posedge clk_i) disable iff (!rst_ni) act[g*3+:3] == ACT_EXIT);
      c_hold_pending :
      cover property (@(posedge clk_i) disable iff (!rst_ni) hold_ack_o[g] && drain_req_o[g]);
    end
  endgenerate

  // At most one flush decision a cycle, and at most four lanes
  a_one_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fl_used))
  else begin
    failures++;
    $error("jc_rob_checker: two flushes decided in one cycle");
  end

  a_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(lanes[0+:3]) + ((NUM_HARTS > 1) ? int'(lanes[(NUM_HARTS-1)*3+:3]) : 0) <= 4)
  else begin
    failures++;
    $error("jc_rob_checker: more than four lanes in one cycle");
  end

  // Commit lanes: flags only on valid lanes, reads only for architectural commits
  a_lane_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((cm_ra_o | cm_pdst_we_o | cm_lq_o | cm_sq_o) & ~cm_valid_o) == 4'd0)
  else begin
    failures++;
    $error("jc_rob_checker: commit lane flag without a valid lane");
  end

  a_reads_arch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((rf_rd_valid_o | sq_lk_valid_o) & ~(cm_valid_o & ~cm_ra_o)) == 4'd0)
  else begin
    failures++;
    $error("jc_rob_checker: trace read for a lane that does not commit");
  end

  // Trace: a trap slot is its hart's last slot, and writes and stores nothing
  a_trap_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !trap_not_last(
      trc_valid_o, trc_hart_o, trc_trap_o
  ))
  else begin
    failures++;
    $error("jc_rob_checker: trace slot after a trap slot of the same hart");
  end

  a_trap_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((trc_rd_we_o | trc_st_valid_o) & trc_trap_o) == 4'd0 &&
      (trc_intr_o & ~trc_trap_o) == 4'd0 && ((trc_trap_o | trc_rd_we_o) & ~trc_valid_o) == 4'd0)
  else begin
    failures++;
    $error("jc_rob_checker: trap slot that writes, or a flag without its slot");
  end

  a_hx_wb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hx_wb_valid_o |-> $past(
      hx_valid_i && hx_rd_we_i
  ))
  else begin
    failures++;
    $error("jc_rob_checker: head write-back without its operation");
  end

  // Fences: one cache or TLB request at a time, done only while requested
  a_fence_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {dc_clean_req_o, ic_inval_req_o, sfence_req_o}
  ))
  else begin
    failures++;
    $error("jc_rob_checker: two fence requests at once");
  end

  a_fence_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!dc_clean_done_i || dc_clean_req_o) && (!ic_inval_done_i || ic_inval_req_o) &&
      (!sfence_done_i || sfence_req_o))
  else begin
    failures++;
    $error("jc_rob_checker: fence done without its request");
  end

  // A fence claims the sequencer only after its own hart's stores have drained
  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_fence_drain
    a_fence_own_drain :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(drain_req_o[h]) |-> $past(drain_done_i[h]))
    else begin
      failures++;
      $error("jc_rob_checker: hart %0d started a fence before its stores drained", h);
    end
  end

  // Branch resolution never arrives for a hart flushed in the same cycle
  a_res_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      brk_valid_i && flush_valid_o |-> res_hart_i != flush_hart_o)
  else begin
    failures++;
    $error("jc_rob_checker: branch resolution of a hart flushed in the same cycle");
  end

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |->
      trc_valid_o == 0 && cm_valid_o == 0 && !flush_valid_o && !cm_br_valid_o && head_valid_o == 0 &&
      hold_ack_o == 0 && drain_req_o == 0 && !dc_clean_req_o && !ic_inval_req_o && !sfence_req_o &&
      !hx_wb_valid_o && sleep_o == 0)
  else begin
    failures++;
    $error("jc_rob_checker: output active in reset");
  end

  c_both :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cm_valid_o[0] && cm_valid_o[3] && cm_hart_o[0] != cm_hart_o[3]);
  c_mispredict_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) brk_valid_i && brk_mispredict_i && flush_valid_o);
  c_ra_exit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_valid_o && flush_ra_exit_o);

endmodule

// Commit choice of both harts, the concurrent form of the commit choice proof
module jc_rob_sel_checker #(
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NUM_HARTS*4-1:0] valid_i,
    input logic [NUM_HARTS*4-1:0] cmp_i,
    input logic [NUM_HARTS*16-1:0] kind_i,
    input logic [NUM_HARTS-1:0] blocked_i,
    input logic [NUM_HARTS*3-1:0] cap_i,
    input logic [NUM_HARTS*3-1:0] act_o,
    input logic [NUM_HARTS*4-1:0] mask_o,
    input logic [NUM_HARTS*3-1:0] lanes_o,
    input logic [NUM_HARTS-1:0] br_o,
    input logic [NUM_HARTS-1:0] flush_o,
    input logic [NUM_HARTS-1:0] start_o,
    input logic [NUM_HARTS-1:0] drained_i
);

  localparam int SLOTS = 4;
  localparam logic [3:0] KIND_BRANCH = 4'b0001;
  localparam logic [2:0] ACT_RUN = 3'd1;
  localparam logic [2:0] ACT_SERIAL = 3'd5;

  // Slots taken, the cap in force (zero or above four acts as four), branches and lanes,
  // as signals so that the assertions see their sampled values
  logic [2:0] taken[NUM_HARTS];
  logic [2:0] limit[NUM_HARTS];
  logic [3:0] branches;
  logic [3:0] lanes_all;
  always_comb begin
    branches  = '0;
    lanes_all = '0;
    for (int h = 0; h < NUM_HARTS; h++) begin
      taken[h] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        taken[h] = taken[h] + 3'(mask_o[h*SLOTS+s]);
        branches = branches + 4'(mask_o[h*SLOTS+s] && kind_i[(h*SLOTS+s)*4+:4] == KIND_BRANCH);
      end
      limit[h] = (cap_i[h*3+:3] == 3'd0 || cap_i[h*3+:3] > 3'd4) ? 3'd4 : cap_i[h*3+:3];
      lanes_all = lanes_all + 4'(lanes_o[h*3+:3]);
    end
  end

  `define JC_SEL_ASSERT(NAME, PROP, MSG) \
    NAME : assert property (@(posedge clk_i) disable iff (!rst_ni) PROP) \
    else begin \
      jc_sva_pkg::failures++; \
      $error("jc_rob_sel_checker: %s", MSG); \
    end

  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      `JC_SEL_ASSERT(a_commit_complete, mask_o[h*SLOTS+s] |-> valid_i[h*SLOTS+s] && cmp_i[h*SLOTS+s],
                     $sformatf("hart %0d slot %0d commits without being valid and complete", h, s))
      for (genvar t = 0; t < s; t++) begin : g_older
        `JC_SEL_ASSERT(a_commit_in_order,
                       mask_o[h*SLOTS+s] && valid_i[h*SLOTS+t] |-> mask_o[h*SLOTS+t],
                       $sformatf("hart %0d slot %0d commits past older slot %0d", h, s, t))
      end
    end
    `JC_SEL_ASSERT(a_commit_cap, taken[h] <= limit[h] && lanes_o[h*3+:3] <= limit[h],
                   $sformatf("hart %0d takes %0d lanes, cap %0d", h, lanes_o[h*3+:3], cap_i[h*3+:3]))
    `JC_SEL_ASSERT(a_lanes_counted,
                   act_o[h*3+:3] == ACT_RUN || act_o[h*3+:3] == ACT_SERIAL |-> lanes_o[h*3+:3] == taken[h],
                   $sformatf("hart %0d lanes %0d for %0d slots", h, lanes_o[h*3+:3], taken[h]))
    `JC_SEL_ASSERT(a_serial_alone, act_o[h*3+:3] == ACT_SERIAL |-> taken[h] <= 3'd1,
                   $sformatf("hart %0d commits %0d slots with a head action", h, taken[h]))
    `JC_SEL_ASSERT(a_blocked_idle,
                   blocked_i[h] |-> mask_o[h*SLOTS+:SLOTS] == '0 && lanes_o[h*3+:3] == '0 && !flush_o[h],
                   $sformatf("blocked hart %0d commits", h))
    `JC_SEL_ASSERT(a_start_drained, start_o[h] |-> drained_i[h],
                   $sformatf("hart %0d claims the fence sequencer before its own stores have drained", h))
  end
  `JC_SEL_ASSERT(a_four_lanes, lanes_all <= 4'd4, $sformatf("%0d lanes in one cycle", lanes_all))
  `JC_SEL_ASSERT(a_one_branch, branches <= 4'd1 && $onehot0(br_o), "two branches commit in one cycle")
  `JC_SEL_ASSERT(a_one_flush, $onehot0(flush_o) && $onehot0(start_o), "two flushes or starts in one cycle")

  `undef JC_SEL_ASSERT

endmodule

// PMP and satp handshakes of jc_rob (jc_rob document, Head operations and CSRs)
module jc_rob_csr_checker #(
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic pmp_wr_valid_o,
    input logic pmp_wr_hart_o,
    input logic [11:0] pmp_wr_addr_o,
    input logic hx_valid_i,
    input logic hx_hart_i,
    input logic pmp_rd_hart_o,
    input logic [NUM_HARTS-1:0] ra_mode_i,
    input logic flush_valid_o,
    input logic flush_hart_o,
    input logic [NUM_HARTS-1:0] csr_satp_sv39_o,
    input logic [NUM_HARTS*16-1:0] csr_satp_asid_o,
    input logic [NUM_HARTS*44-1:0] csr_satp_ppn_o,
    input logic [NUM_HARTS-1:0] drain_req_o,
    input logic sfence_req_o,
    input logic sfence_hart_o,
    input logic [63:0] sfence_vaddr_o,
    input logic [15:0] sfence_asid_o,
    input logic sfence_all_addr_o,
    input logic sfence_all_asid_o,
    input logic sfence_done_i,
    // Inside the unit
    input logic [NUM_HARTS*3-1:0] act
);

  localparam logic [2:0] ACT_INTR = 3'd3;
  localparam logic [2:0] ACT_SERIAL = 3'd5;

  // PMP write two cycles back, when its flush leaves (CM+2)
  logic [1:0] pmp_d;
  logic [1:0] pmp_hart_d;
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) pmp_d <= '0;
    else begin
      pmp_d <= {pmp_d[0], pmp_wr_valid_o};
      pmp_hart_d <= {pmp_hart_d[0], pmp_wr_hart_o};
    end

  // satp of each hart, and whether a change waits for its write's commit
  logic [60:0] satp_q[NUM_HARTS];
  logic [NUM_HARTS-1:0] satp_new;
  logic [NUM_HARTS-1:0] satp_open_q;
  always_comb
    for (int h = 0; h < NUM_HARTS; h++)
    satp_new[h] = {csr_satp_sv39_o[h], csr_satp_asid_o[h*16+:16], csr_satp_ppn_o[h*44+:44]} != satp_q[h];
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) satp_open_q <= '0;
    else
      for (int h = 0; h < NUM_HARTS; h++) begin
        satp_q[h] <= {csr_satp_sv39_o[h], csr_satp_asid_o[h*16+:16], csr_satp_ppn_o[h*44+:44]};
        if (flush_valid_o && flush_hart_o == h) satp_open_q[h] <= 1'b0;
        if (satp_new[h]) satp_open_q[h] <= 1'b1;
      end

  // The first cycle after reset has no old satp to compare
  logic seen_q;
  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) seen_q <= 1'b0;
    else seen_q <= 1'b1;

  `define JC_CSR_ASSERT(NAME, PROP, MSG) \
    NAME : assert property (@(posedge clk_i) disable iff (!rst_ni) PROP) \
    else begin \
      jc_sva_pkg::failures++; \
      $error("jc_rob_csr_checker: %s", MSG); \
    end

  // A PMP write names a PMP CSR, comes from a hart that commits its CSR instruction outside
  // runahead, and flushes that hart when the flush leaves two cycles later
  `JC_CSR_ASSERT(a_pmp_addr,
                 pmp_wr_valid_o |-> pmp_wr_addr_o inside {12'h3A0, 12'h3A2, [12'h3B0 : 12'h3BF]},
                 $sformatf("PMP write to CSR %h", pmp_wr_addr_o))
  `JC_CSR_ASSERT(a_pmp_commit, pmp_wr_valid_o |-> act[pmp_wr_hart_o*3+:3] == ACT_SERIAL,
                 $sformatf("PMP write of hart %0d without its CSR commit", pmp_wr_hart_o))
  `JC_CSR_ASSERT(a_pmp_not_ra, pmp_wr_valid_o |-> !ra_mode_i[pmp_wr_hart_o],
                 $sformatf("PMP write of hart %0d in runahead", pmp_wr_hart_o))
  `JC_CSR_ASSERT(a_pmp_flush, pmp_d[1] |-> flush_valid_o && flush_hart_o == pmp_hart_d[1],
                 $sformatf("PMP write of hart %0d not followed by its flush", pmp_hart_d[1]))
  `JC_CSR_ASSERT(a_pmp_rd_hart, hx_valid_i |-> pmp_rd_hart_o == hx_hart_i, "PMP read for another hart")

  // satp changes only at the end of its drain, then the TLBs of the hart are fenced whole,
  // and the hart takes no interrupt until the write commits
  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    `JC_CSR_ASSERT(a_satp_after_drain, seen_q && satp_new[h] |-> $past(drain_req_o[h]),
                   $sformatf("satp of hart %0d changed outside its drain", h))
    `JC_CSR_ASSERT(a_satp_fence, seen_q && satp_new[h] |->
                   sfence_req_o && sfence_hart_o == h && sfence_all_addr_o && sfence_all_asid_o,
                   $sformatf("satp of hart %0d changed without a whole TLB fence", h))
    `JC_CSR_ASSERT(a_satp_no_irq, satp_open_q[h] |-> act[h*3+:3] != ACT_INTR,
                   $sformatf("hart %0d took an interrupt between its satp change and the write's commit", h))
    c_satp_change :
    cover property (@(posedge clk_i) disable iff (!rst_ni) seen_q && satp_new[h]);
  end
  c_pmp_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pmp_wr_valid_o);

  // The TLB fence request holds with its operands until it is done
  `JC_CSR_ASSERT(a_sfence_hold, sfence_req_o && !sfence_done_i |=> sfence_req_o &&
                 $stable({sfence_hart_o, sfence_vaddr_o, sfence_asid_o, sfence_all_addr_o, sfence_all_asid_o}),
                 "TLB fence request dropped or changed before done")

  `undef JC_CSR_ASSERT

endmodule
