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
