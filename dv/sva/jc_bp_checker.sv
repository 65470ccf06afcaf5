// jc_bp interface and prediction queue checkers

// Bound to jc_bp: the contract with the fetch, branch and commit sides, and the table sweep
module jc_bp_checker #(
    parameter int NUM_HARTS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic f1_valid_i,
    input logic f2_taken_o,
    input logic f3_valid_i,
    input logic [7:0] f3_pd_cond_i,
    input logic [7:0] f3_pd_jump_i,
    input logic [7:0] f3_pd_call_i,
    input logic [7:0] f3_pd_ret_i,
    input logic f3_stall_o,
    input logic ex_valid_i,
    input logic ex_hart_i,
    input logic [5:0] ex_bpq_i,
    input logic brk_valid_i,
    input logic brk_mispredict_i,
    input logic rs_hart_i,
    input logic [5:0] rs_bpq_i,
    input logic bp_valid_f3,
    input logic bp_fire_f3,
    input logic bp_stall_f3,
    input logic bp_init_q,
    input logic [8:0] bp_init_addr_q
);

  // A predecoded position holds one kind; a call may also be marked as a return
  a_predecode_one_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      f3_valid_i |-> ((f3_pd_cond_i & f3_pd_jump_i) == 0) && ((f3_pd_cond_i & (f3_pd_call_i | f3_pd_ret_i)) == 0) &&
      ((f3_pd_jump_i & (f3_pd_call_i | f3_pd_ret_i)) == 0))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_checker: two kinds predecoded at one position");
  end

  // Only a block requested two cycles earlier is delivered
  a_f3_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f3_valid_i |-> bp_valid_f3)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_checker: F3 valid without an F1 request two cycles earlier");
  end

  // An F2 prediction belongs to an F1 request
  a_f2_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) f2_taken_o |-> $past(f1_valid_i))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_checker: F2 prediction without a request");
  end

  // A stalled block never changes state
  a_no_fire_on_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bp_fire_f3 |-> !bp_stall_f3 && !f3_stall_o)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_checker: block delivered while the queue stalls");
  end

  // The mispredicted branch was in EX one cycle earlier
  a_ex_before_resolution :
  assert property (@(posedge clk_i) disable iff (!rst_ni) brk_valid_i && brk_mispredict_i |-> $past(
      ex_valid_i
  ) && ($past(
      ex_hart_i
  ) == rs_hart_i) && ($past(
      ex_bpq_i
  ) == rs_bpq_i))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_checker: mispredict without the same branch in EX one cycle earlier");
  end

  // The sweep ends after its last row and never restarts without a reset
  a_init_ends_at_last_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      bp_init_q
  ) |-> $past(
      bp_init_addr_q
  ) == 9'd511)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_checker: table sweep ended early");
  end

  a_init_stays_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bp_init_q |=> !bp_init_q)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_checker: table sweep restarted");
  end

  // Sweep progress is covered
  c_init_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(bp_init_q));

endmodule

// Bound to jc_bp_bpq: pointer invariants of one hart's prediction queue
module jc_bp_bpq_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic [6:0] bq_head_q,
    input logic [6:0] bq_tail_q,
    input logic al_en_i,
    input logic [3:0] al_cnt_i,
    input logic wr_en_i,
    input logic [5:0] wr_base_i,
    input logic [3:0] wr_cnt_i,
    input logic rep_en_i,
    input logic [5:0] rep_idx_i,
    input logic flush_i,
    input logic cm_en_i,
    input logic [5:0] cm_idx_i,
    input logic stall_o
);

  wire [6:0] count = bq_tail_q - bq_head_q;
  wire [5:0] rep_dist = rep_idx_i - bq_head_q[5:0];

  // Never more entries than the queue holds
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= 7'd64)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_bpq_checker: %0d entries", count);
  end

  // Allocation only while at least eight entries are free
  a_alloc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) al_en_i |-> !stall_o && (count + al_cnt_i <= 7'd64))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_bpq_checker: allocation of %0d with %0d entries held", al_cnt_i, count);
  end

  // Records are written one cycle after their allocation, at the old tail
  a_write_follows_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> $past(
      al_en_i
  ) && (wr_base_i == $past(
      bq_tail_q[5:0]
  )) && (wr_cnt_i == $past(
      al_cnt_i
  )) && (wr_cnt_i != 0))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_bpq_checker: record write without its allocation");
  end

  // Commit in order from the head of a non-empty queue
  a_commit_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cm_en_i |-> (count != 0) && (cm_idx_i == bq_head_q[5:0]))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_bpq_checker: commit of entry %0d, head %0d, %0d held", cm_idx_i, bq_head_q[5:0],
           count);
  end

  // A mispredicted branch is held, and the queue ends after it
  a_repair_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rep_en_i && !flush_i |-> {1'b0, rep_dist} < count)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_bpq_checker: repair of entry %0d not held", rep_idx_i);
  end

  a_repair_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rep_en_i && !flush_i |=> bq_tail_q == $past(
      bq_head_q + {1'b0, rep_dist} + 7'd1
  ))
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_bpq_checker: tail not after the repaired branch");
  end

  // A flush empties the queue
  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> bq_tail_q == bq_head_q)
  else begin
    jc_sva_pkg::failures++;
    $error("jc_bp_bpq_checker: queue not empty after a flush");
  end

  c_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall_o);

endmodule
